// Proof harness of nbf_tx_fetch with a free AXI slave and slots in order
module nbf_tx_fetch_fv
  import nbf_tx_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  rst_pre_ni,
    input logic                  frame_start_i,
    input logic                  flush_i,
    input logic                  slot_i,
    input logic [  TxFrameW-1:0] slot_frame_i,
    input logic [  TxEventW-1:0] slot_event_i,
    input tx_frame_t             frame_i,
    input logic                  m_axi_arready_i,
    input logic [TxAxiDataW-1:0] m_axi_rdata_i,
    input logic [           1:0] m_axi_rresp_i,
    input logic                  m_axi_rlast_i,
    input logic                  m_axi_rid_i,
    input logic                  m_axi_rvalid_i
);

  localparam int unsigned Nch = 2;

  logic [TxAxiAddrW-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arid;
  logic arvalid;
  logic rready;
  logic head_valid;
  tx_desc_info_t head;
  tx_element_t [Nch-1:0] head_elements;
  tx_wave_t head_wave;
  logic busy;

  nbf_tx_fetch #(
      .NCH(Nch)
  ) u_fetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_pre_ni),
      .frame_start_i  (frame_start_i),
      .flush_i        (flush_i),
      .slot_i         (slot_i),
      .slot_frame_i   (slot_frame_i),
      .slot_event_i   (slot_event_i),
      .frame_i        (frame_i),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arid_o   (arid),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (rready),
      .head_valid_o   (head_valid),
      .head_o         (head),
      .head_elements_o(head_elements),
      .head_wave_o    (head_wave),
      .busy_o         (busy)
  );

  nbf_tx_fetch_props u_props (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .frame_start_i  (frame_start_i),
      .flush_i        (flush_i),
      .slot_i         (slot_i),
      .slot_frame_i   (slot_frame_i),
      .slot_event_i   (slot_event_i),
      .frame_i        (frame_i),
      .m_axi_araddr_o (araddr),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (rready),
      .head_valid_o   (head_valid),
      .head_o         (head),
      .check_beat_i   (u_fetch.own_beat),
      .check_index_i  (u_fetch.beat_q)
  );

  // Sequencer side: a frame runs from its start to a flush or past its last slot
  logic started_q = 1'b0;
  logic running_q;
  tx_frame_t frame_q;
  logic last_slot;

  assign last_slot = (frame_i.repeats != '0) && (slot_frame_i + 1'b1 == frame_i.repeats) &&
                     (slot_event_i + 1'b1 == frame_i.events || frame_i.events == '0);

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    frame_q   <= frame_i;
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else if (frame_start_i) begin
      running_q <= 1'b1;
    end else if (flush_i || (slot_i && last_slot)) begin
      running_q <= 1'b0;
    end
  end

  // The unit retimes its reset by one flop, so it takes rst_pre_ni one cycle ahead
  // and rst_ni is the reset inside it, from which the properties start
  always_comb assume (rst_ni == u_fetch.rst_n);

  // Reset first, then frames at base 0 and stride 256 that change only at a frame start, and
  // slots in order while a frame runs
  always_comb begin
    assume (rst_ni == started_q);
    assume (!(frame_start_i && flush_i));
    assume (frame_i.base == '0);
    assume (frame_i.stride == (TxAxiAddrW - 8)'(1));
    if (started_q && !frame_start_i) begin
      assume (frame_i == frame_q);
    end
    if (slot_i) begin
      assume (running_q && !frame_start_i);
      assume ({slot_frame_i, slot_event_i} == u_props.next_slot_q);
    end
    assume (!m_axi_rvalid_i || !m_axi_rid_i);
  end

  // Helper invariants
  // The fetch's buffer, fetch position and burst are stated in terms of the shadow state of the
  // properties, which makes the properties inductive. The frame settings of the harness, the
  // properties and the fetch agree from a frame start to the next flush.
  localparam int unsigned PosW = TxFrameW + TxEventW;

  function automatic logic [TxEventW-1:0] last_of(tx_frame_t frame);
    return (frame.events == '0) ? '0 : frame.events - 1'b1;
  endfunction

  function automatic logic [PosW-1:0] next_of(logic [PosW-1:0] position, tx_frame_t frame);
    if (position[TxEventW-1:0] == last_of(frame)) begin
      return {position[PosW-1:TxEventW] + 1'b1, TxEventW'(0)};
    end
    return position + 1'b1;
  endfunction

  function automatic logic inside_of(logic [PosW-1:0] position, tx_frame_t frame);
    return ((frame.repeats == '0) || (position[PosW-1:TxEventW] < frame.repeats)) &&
           (position[TxEventW-1:0] <= last_of(frame));
  endfunction

  tx_frame_t settings;
  logic [1:0] count;
  logic fill;
  logic [PosW-1:0] entry[2];
  logic [PosW-1:0] fill_entry;
  logic [PosW-1:0] fetch_pos;
  logic [PosW-1:0] next_slot;
  logic [PosW-1:0] after_slot;
  logic [PosW-1:0] third_slot;
  logic [PosW-1:0] last_fetch;
  logic framed;
  logic fetch_start;
  logic fetched;
  logic [TxBeatW-1:0] beat_index;
  logic [1:0] done_valid;
  logic [PosW-1:0] done_pos[2];
  logic [1:0] done_age[2];
  logic [1:0] done_complete;

  assign settings = u_props.frame_q;
  assign count = u_fetch.count_q;
  assign fill = u_fetch.fill_index_q;
  assign entry[0] = {u_fetch.info_q[0].frame, u_fetch.info_q[0].event_no};
  assign entry[1] = {u_fetch.info_q[1].frame, u_fetch.info_q[1].event_no};
  assign fill_entry = entry[fill];
  assign fetch_pos = u_fetch.fetch_q;
  assign next_slot = u_props.next_slot_q;
  assign after_slot = next_of(next_slot, settings);
  assign third_slot = next_of(after_slot, settings);
  assign last_fetch = u_props.last_fetch_q;
  assign framed = running_q || u_props.active_q || u_fetch.active_q || (count != '0);
  assign fetch_start = arvalid && !u_props.arvalid_q;
  assign fetched = u_props.fetched_q;
  assign beat_index = (u_props.beats_q > TxBeatW'(TxDescWords)) ? TxBeatW'(TxDescWords) :
                      u_props.beats_q;

  for (genvar i = 0; i < 2; i++) begin : g_done
    assign done_valid[i] = u_props.done_valid_q[i];
    assign done_pos[i] = u_props.done_pos_q[i];
    assign done_age[i] = u_props.done_age_q[i];
    assign done_complete[i] = done_valid[i] && (done_age[i] >= 2'd2);
  end

  always_comb begin
    if (rst_ni) begin
      // Frame settings
      assert (!framed || (frame_q == settings));
      assert (!framed || (u_fetch.last_event_q == last_of(settings)));
      assert (!framed || (u_fetch.last_frame_q == settings.repeats - 1'b1));
      assert (!framed || (u_fetch.forever_q == (settings.repeats == '0)));
      assert (!running_q || u_props.active_q);
      assert (!running_q || inside_of(next_slot, settings));
      assert (!framed || (next_slot[TxEventW-1:0] <= last_of(settings)));

      // Slots
      assert (u_fetch.next_slot_q == next_slot);
      assert (!framed || (u_fetch.after_slot_q == after_slot));

      // Buffer
      assert (count <= 2'd2);
      assert ((count == '0) || (entry[0] == next_slot));
      assert ((count != 2'd2) || (entry[1] == after_slot));
      assert ((count == '0) || inside_of(entry[0], settings));
      assert ((count != 2'd2) || inside_of(entry[1], settings));
      assert (!u_fetch.complete_q[0] || (count != '0));
      assert (!u_fetch.complete_q[1] || (count == 2'd2));
      assert (!u_fetch.attached_q || ((count != '0) && (2'(fill) == count - 1'b1)));
      assert (!u_fetch.finish_q || ((2'(fill) < count) && !u_fetch.attached_q));
      assert (!(u_fetch.attached_q || u_fetch.finish_q) || !u_fetch.complete_q[fill]);
      assert (head_valid == ((count != '0) && u_fetch.complete_q[0]));

      // Fetch position
      assert (u_fetch.fetch_addr_q == (TxAxiAddrW - 8)'(fetch_pos[TxEventW-1:0]));
      assert (!u_fetch.active_q || u_props.active_q);
      assert (!u_props.active_q || (u_fetch.active_q == inside_of(fetch_pos, settings)));
      assert (!u_props.active_q || ((count == '0) && (fetch_pos == next_slot)) ||
              ((count == 2'd1) && (fetch_pos == after_slot)) ||
              ((count == 2'd2) && (fetch_pos == third_slot)));
      assert (!u_props.active_q || fetch_start || (fetch_pos == u_props.expected));
      assert (!(framed && fetched) || (last_fetch == next_slot) || (last_fetch == after_slot));
      assert (!u_props.active_q || fetch_start || ((count == '0) == !fetched));
      assert (!u_props.active_q || fetch_start || (count != 2'd1) || (last_fetch == next_slot));
      assert (!u_props.active_q || fetch_start || (count != 2'd2) || (last_fetch == after_slot));
      assert (!fetch_start || (u_props.active_q && u_fetch.attached_q));
      assert (!fetch_start || (fill_entry == u_props.expected));
      assert (!fetch_start || (u_fetch.araddr_q == (TxAxiAddrW - 8)'(fill_entry[TxEventW-1:0])));
      assert ((u_props.waiting_q == '0) || ((u_props.waiting_q == 2'd1) && arvalid));

      // Burst
      assert (!(arvalid && u_fetch.outstanding_q));
      assert (u_fetch.outstanding_q == u_props.outstanding_q);
      assert (u_props.ar_held_q == (u_props.arvalid_q && arvalid));
      assert (!u_props.ar_held_q || (araddr == u_props.araddr_q));
      assert (u_props.live_q == (u_fetch.attached_q && !fetch_start));
      assert (!u_fetch.attached_q || arvalid || u_fetch.outstanding_q);
      assert (!u_fetch.attached_q || fetch_start || (fill_entry == u_props.burst_q));
      assert (!(u_fetch.attached_q && u_fetch.outstanding_q) || (u_fetch.beat_q == beat_index));
      assert (!u_fetch.attached_q || u_fetch.outstanding_q || (u_fetch.beat_q == '0));

      // Complete descriptors
      for (int i = 0; i < 2; i++) begin
        assert (!done_valid[i] || ((count != '0) && (done_pos[i] == entry[0])) ||
                ((count == 2'd2) && (done_pos[i] == entry[1])));
        assert (!done_valid[i] || (done_age[i] != '0));
        assert (!done_valid[i] || (done_age[i] != 2'd1) ||
                (u_fetch.finish_q && (done_pos[i] == fill_entry)));
        assert (!done_complete[i] || ((done_pos[i] == entry[0]) && u_fetch.complete_q[0]) ||
                ((count == 2'd2) && (done_pos[i] == entry[1]) && u_fetch.complete_q[1]));
      end
      assert (!done_valid[1] || done_valid[0]);
      assert (!(done_valid[0] && done_valid[1]) ||
              ((count == 2'd2) && (done_pos[1] == entry[0]) && (done_pos[0] == entry[1])));
      assert (!u_fetch.finish_q ||
              (done_valid[0] && (done_age[0] == 2'd1) && (done_pos[0] == fill_entry)));
      assert (!u_fetch.complete_q[0] || (done_complete[0] && (done_pos[0] == entry[0])) ||
              (done_complete[1] && (done_pos[1] == entry[0])));
      assert (!u_fetch.complete_q[1] || (done_complete[0] && (done_pos[0] == entry[1])) ||
              (done_complete[1] && (done_pos[1] == entry[1])));
    end
  end

endmodule
