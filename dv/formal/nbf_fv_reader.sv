// Table fetch reader against an abstract in-order AXI4 read slave
module nbf_fv_reader
  import nbf_pkg::*;
#(
    parameter int unsigned BURST_BEATS = 4,
    parameter int unsigned OUTSTANDING = 4
) (
    input logic                clk_i,
    input logic                start_i,
    input logic [AxiAddrW-1:0] start_addr_i,
    input logic [  WordsW-1:0] start_min_words_i,
    input logic                header_ok_i,
    input logic                stop_i,
    input logic                arready_i,
    input logic                rvalid_i,
    input logic [  WordsW-1:0] rdata_words_i
);

  localparam int unsigned Slots = OUTSTANDING + 1;
  localparam int unsigned SlotW = $clog2(Slots + 1);
  localparam int unsigned LenW = $clog2(BURST_BEATS + 1);
  localparam int unsigned SumW = $clog2(Slots * BURST_BEATS + 1);

  // Reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_n = !init_q;

  // Design
  logic                idle;
  logic                draining;
  logic                beat;
  logic [  WordsW-1:0] beat_index;
  logic [  WordsW-1:0] words;
  logic [AxiAddrW-1:0] araddr;
  logic [         7:0] arlen;
  logic [         2:0] arsize;
  logic [         1:0] arburst;
  logic                arid;
  logic                arvalid;
  logic                rlast;
  logic                rready;

  nbf_tf_reader #(
      .BURST_BEATS(BURST_BEATS),
      .OUTSTANDING(OUTSTANDING)
  ) u_reader (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .start_i          (start_i),
      .start_addr_i     (start_addr_i),
      .start_min_words_i(start_min_words_i),
      .header_ok_i      (header_ok_i),
      .stop_i           (stop_i),
      .idle_o           (idle),
      .draining_o       (draining),
      .beat_o           (beat),
      .beat_index_o     (beat_index),
      .words_o          (words),
      .m_axi_araddr_o   (araddr),
      .m_axi_arlen_o    (arlen),
      .m_axi_arsize_o   (arsize),
      .m_axi_arburst_o  (arburst),
      .m_axi_arid_o     (arid),
      .m_axi_arvalid_o  (arvalid),
      .m_axi_arready_i  (arready_i),
      .m_axi_rvalid_i   (rvalid_i && rst_n),
      .m_axi_rlast_i    (rlast),
      .m_axi_rid_i      (1'b0),
      .m_axi_rready_o   (rready),
      .rdata_words_i    (rdata_words_i)
  );

  // Fetch events as the slave sees them
  logic              event_now;
  logic              live_q;
  logic [WordsW-1:0] min_words_q;
  logic              header_ok_q;
  logic [WordsW-1:0] header_words_q;
  logic [WordsW-1:0] issued_q;
  logic [WordsW-1:0] own_count_q;

  assign event_now = start_i || stop_i;

  // Address channel, a new request is one that was not held from the cycle before
  logic ar_held_q;
  logic ar_current_q;
  logic ar_new;
  logic ar_current;
  logic ar_fire;

  assign ar_new = arvalid && !ar_held_q;
  assign ar_current = ar_new ? live_q : ar_current_q;
  assign ar_fire = arvalid && arready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      ar_held_q <= 1'b0;
      ar_current_q <= 1'b0;
    end else begin
      ar_held_q <= arvalid && !arready_i;
      ar_current_q <= ar_current && !event_now;
    end
  end

  // Accepted bursts in order, each marked with whether it belongs to the running fetch
  logic [ LenW-1:0] slot_len     [Slots];
  logic [ LenW-1:0] slot_left    [Slots];
  logic             slot_current [Slots];
  logic [SlotW-1:0] count_q;
  logic             r_fire;
  logic             head_current;
  logic             head_last;

  assign r_fire = rvalid_i && rst_n && rready;
  assign head_current = slot_current[0];
  assign head_last = slot_left[0] == LenW'(1);
  assign rlast = head_last;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      count_q <= '0;
      for (int k = 0; k < Slots; k++) begin
        slot_len[k] <= '0;
        slot_left[k] <= '0;
        slot_current[k] <= 1'b0;
      end
    end else begin
      logic [SlotW-1:0] count;
      count = count_q;
      if (r_fire) begin
        slot_left[0] <= slot_left[0] - 1'b1;
      end
      if (r_fire && head_last) begin
        for (int k = 0; k < Slots - 1; k++) begin
          slot_len[k] <= slot_len[k+1];
          slot_left[k] <= slot_left[k+1];
          slot_current[k] <= slot_current[k+1] && !event_now;
        end
        count = count - 1'b1;
      end else if (event_now) begin
        for (int k = 0; k < Slots; k++) slot_current[k] <= 1'b0;
      end
      if (ar_fire && count < SlotW'(Slots)) begin
        slot_len[count] <= LenW'(arlen) + 1'b1;
        slot_left[count] <= LenW'(arlen) + 1'b1;
        slot_current[count] <= ar_current && !event_now;
        count = count + 1'b1;
      end
      count_q <= count;
    end
  end

  // Beats not yet delivered, of the running fetch and of stopped ones, the request on the
  // address channel included
  logic [SumW-1:0] beats_current;
  logic [SumW-1:0] beats_stale;

  always_comb begin
    beats_current = '0;
    beats_stale   = '0;
    if (arvalid) begin
      if (ar_current) beats_current = SumW'(arlen) + 1'b1;
      else beats_stale = SumW'(arlen) + 1'b1;
    end
    for (int k = 0; k < Slots; k++) begin
      if (SlotW'(k) < count_q) begin
        if (slot_current[k]) beats_current = beats_current + SumW'(slot_left[k]);
        else beats_stale = beats_stale + SumW'(slot_left[k]);
      end
    end
  end

  // Running fetch
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      live_q <= 1'b0;
      min_words_q <= '0;
      header_ok_q <= 1'b0;
      header_words_q <= '0;
      issued_q <= '0;
      own_count_q <= '0;
    end else if (start_i) begin
      live_q <= 1'b1;
      min_words_q <= start_min_words_i;
      header_ok_q <= 1'b0;
      issued_q <= '0;
      own_count_q <= '0;
    end else begin
      if (stop_i) live_q <= 1'b0;
      if (header_ok_i) header_ok_q <= 1'b1;
      if (ar_new && live_q && !stop_i) issued_q <= issued_q + WordsW'(arlen) + 1'b1;
      if (r_fire && head_current) begin
        own_count_q <= own_count_q + 1'b1;
        if (own_count_q == '0) header_words_q <= rdata_words_i;
      end
    end
  end

  // Slave and control rules
  always_comb begin
    if (rst_n) begin
      assume (!rvalid_i || count_q != '0);
      assume (!start_i || start_addr_i[2:0] == 3'd0);
      assume (!start_i || start_min_words_i != '0);
      assume (!header_ok_i || own_count_q != '0);
    end
  end

  // Properties
  logic [WordsW-1:0] allowed;
  logic [WordsW-1:0] issued;

  assign issued  = issued_q + ((ar_new && live_q) ? WordsW'(arlen) + 1'b1 : '0);

  assign allowed = (header_ok_q && header_words_q > min_words_q) ? header_words_q : min_words_q;

  always_comb begin
    if (rst_n) begin
      // At most four bursts, counted from the request to the last beat
      assert (32'(count_q) + 32'(arvalid) <= OUTSTANDING);
      assert (count_q < SlotW'(Slots) || !ar_fire);

      // Every beat goes to the running fetch exactly when its burst was requested by it
      assert (!r_fire || beat == head_current);
      assert (!beat || beat_index == own_count_q);

      // Beats of stopped fetches are counted as discards, and nothing is left when none is due
      assert (draining == (beats_stale != '0));
      assert (idle == (count_q == '0 && !arvalid));

      // Nothing requested past the smallest table until the header is accepted, nor past WORDS
      assert (!live_q || issued <= allowed);
      assert (!header_ok_q || own_count_q != '0);
      assert (!live_q || own_count_q <= issued);

      // The reader's own counters agree with the slave, which makes the proof inductive
      assert (32'(u_reader.bursts_q) == 32'(count_q) + 32'(arvalid));
      assert (32'(u_reader.own_beats_q) == 32'(beats_current));
      assert (32'(u_reader.discard_beats_q) == 32'(beats_stale));
      assert (u_reader.live_q == live_q);
      assert (u_reader.received_q == own_count_q);
      assert (!live_q || u_reader.issued_q == issued);
      assert (!live_q || u_reader.min_words_q == min_words_q);
      assert (!live_q || u_reader.words_known_q == header_ok_q);
      assert (!live_q || own_count_q == '0 || u_reader.words_q == header_words_q);
      assert (!arvalid || !ar_current || live_q);
      assert (live_q || beats_current == '0);
      assert (count_q <= SlotW'(OUTSTANDING));
      for (int k = 0; k < Slots; k++) begin
        if (SlotW'(k) < count_q) begin
          assert (slot_len[k] != '0 && slot_len[k] <= LenW'(BURST_BEATS));
          assert (slot_left[k] != '0 && slot_left[k] <= slot_len[k]);
          assert (k == 0 || slot_left[k] == slot_len[k]);
          assert (!slot_current[k] || live_q);
          if (k > 0 && slot_current[k-1]) begin
            assert (slot_current[k]);
          end
          if (k + 1 == int'(count_q) && slot_current[k] && arvalid) begin
            assert (ar_current);
          end
        end
      end
      assert (!live_q || issued == own_count_q + WordsW'(beats_current));
      assert (u_reader.next_addr_q[2:0] == 3'd0);

      // Bursts stay inside their aligned block
      assert (!arvalid || 32'(araddr[3+:$clog2(BURST_BEATS)]) + 32'(arlen) < BURST_BEATS);
      assert (!arvalid || araddr[2:0] == 3'd0);
    end
  end

endmodule
