// Table fetch line tags against an abstract in-order AXI4 read slave
module nbf_fv_fetch
  import nbf_pkg::*;
#(
    parameter int unsigned NCH         = 16,
    parameter int unsigned NBEAM       = 1,
    parameter int unsigned BURST_BEATS = 2,
    parameter int unsigned OUTSTANDING = 2
) (
    input logic                          clk_i,
    input logic                          rst_pre_ni,
    input logic                          start_i,
    input logic      [     AxiAddrW-1:0] start_addr_i,
    input line_cfg_t                     start_cfg_i,
    input logic      [        LineW-1:0] start_tag_i,
    input logic                          cancel_i,
    input logic                          activate_i,
    input logic                          arready_i,
    input logic                          rvalid_i,
    input logic      [     AxiDataW-1:0] rdata_i,
    input logic      [              1:0] rresp_i,
    input logic      [        NBEAM-1:0] seg_rd_i,
    input logic      [NBEAM*SegIdxW-1:0] seg_idx_i
);

  localparam int unsigned Slots = OUTSTANDING + 1;
  localparam int unsigned SlotW = $clog2(Slots + 1);
  localparam int unsigned LenW = $clog2(BURST_BEATS + 1);
  localparam int unsigned WordsLsb = 43;

  // Reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_n = !init_q;

  // The unit retimes its reset by one flop, so it takes rst_pre_ni one cycle
  // ahead, and the reset inside it is rst_n
  always_comb assume (rst_n == u_fetch.rst_n);

  // Design
  logic                                busy;
  logic                                hdr_seen;
  logic          [         WordsW-1:0] remaining;
  logic                                result_valid;
  fetch_result_t                       result;
  fetch_state_e                        state;
  logic          [       AxiAddrW-1:0] araddr;
  logic          [                7:0] arlen;
  logic          [                2:0] arsize;
  logic          [                1:0] arburst;
  logic                                arid;
  logic                                arvalid;
  logic                                rlast;
  logic                                rready;
  logic                                lp_clear;
  logic                                lp_wr;
  logic          [          NBEAM-1:0] lp_beams;
  logic          [                5:0] lp_chan;
  logic          [          NBEAM-1:0] lp_mbeams;
  logic          [                5:0] lp_mchan;
  lane_param_t                         lp;
  logic          [        SegCntW-1:0] seg_count;
  logic          [          NBEAM-1:0] seg_valid;
  logic          [     NBEAM*BndW-1:0] seg_bnd;
  logic          [NBEAM*CodeW*NCH-1:0] seg_codes;

  nbf_table_fetch #(
      .NCH        (NCH),
      .NBEAM      (NBEAM),
      .BURST_BEATS(BURST_BEATS),
      .OUTSTANDING(OUTSTANDING)
  ) u_fetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_pre_ni),
      .start_i        (start_i),
      .start_addr_i   (start_addr_i),
      .start_cfg_i    (start_cfg_i),
      .start_tag_i    (start_tag_i),
      .cancel_i       (cancel_i),
      .activate_i     (activate_i),
      .busy_o         (busy),
      .hdr_seen_o     (hdr_seen),
      .remaining_o    (remaining),
      .result_valid_o (result_valid),
      .result_o       (result),
      .state_o        (state),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arid_o   (arid),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready_i),
      .m_axi_rdata_i  (rdata_i),
      .m_axi_rresp_i  (rresp_i),
      .m_axi_rlast_i  (rlast),
      .m_axi_rid_i    (1'b0),
      .m_axi_rvalid_i (rvalid_i && rst_n),
      .m_axi_rready_o (rready),
      .lp_clear_o     (lp_clear),
      .lp_wr_o        (lp_wr),
      .lp_beams_o     (lp_beams),
      .lp_chan_o      (lp_chan),
      .lp_mbeams_o    (lp_mbeams),
      .lp_mchan_o     (lp_mchan),
      .lp_o           (lp),
      .seg_count_o    (seg_count),
      .seg_rd_i       (seg_rd_i),
      .seg_idx_i      (seg_idx_i),
      .seg_valid_o    (seg_valid),
      .seg_bnd_o      (seg_bnd),
      .seg_codes_o    (seg_codes)
  );

  // Bursts in order, each marked with whether the latest started fetch requested it
  logic             ar_held_q;
  logic             ar_current_q;
  logic             ar_new;
  logic             ar_current;
  logic             ar_fire;
  logic             r_fire;
  logic [ LenW-1:0] slot_left    [Slots];
  logic             slot_current [Slots];
  logic [SlotW-1:0] count_q;

  assign ar_new = arvalid && !ar_held_q;
  assign ar_current = ar_new ? 1'b1 : ar_current_q;
  assign ar_fire = arvalid && arready_i;
  assign r_fire = rvalid_i && rst_n && rready;
  assign rlast = slot_left[0] == LenW'(1);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      ar_held_q <= 1'b0;
      ar_current_q <= 1'b0;
      count_q <= '0;
      for (int k = 0; k < Slots; k++) begin
        slot_left[k] <= '0;
        slot_current[k] <= 1'b0;
      end
    end else begin
      logic [SlotW-1:0] count;
      count = count_q;
      ar_held_q <= arvalid && !arready_i;
      ar_current_q <= ar_current && !start_i;
      if (r_fire) begin
        slot_left[0] <= slot_left[0] - 1'b1;
      end
      if (r_fire && rlast) begin
        for (int k = 0; k < Slots - 1; k++) begin
          slot_left[k] <= slot_left[k+1];
          slot_current[k] <= slot_current[k+1] && !start_i;
        end
        count = count - 1'b1;
      end else if (start_i) begin
        for (int k = 0; k < Slots; k++) slot_current[k] <= 1'b0;
      end
      if (ar_fire && count < SlotW'(Slots)) begin
        slot_left[count] <= LenW'(arlen) + 1'b1;
        slot_current[count] <= ar_current && !start_i;
        count = count + 1'b1;
      end
      count_q <= count;
    end
  end

  // Latest started fetch: its tag, whether it was cancelled or answered, its table words
  logic [ LineW-1:0] tag_q;
  logic              cancelled_q;
  logic              answered_q;
  logic              good_q;
  logic              error_q;
  logic [WordsW-1:0] index_q;
  logic [WordsW-1:0] words_q;
  logic              in_table;

  assign in_table = index_q == '0 || index_q < words_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      tag_q <= '0;
      cancelled_q <= 1'b0;
      answered_q <= 1'b0;
      good_q <= 1'b0;
      error_q <= 1'b0;
      index_q <= '0;
      words_q <= '0;
    end else if (start_i) begin
      tag_q <= start_tag_i;
      cancelled_q <= 1'b0;
      answered_q <= 1'b0;
      good_q <= 1'b0;
      error_q <= 1'b0;
      index_q <= '0;
    end else begin
      if (cancel_i) cancelled_q <= 1'b1;
      if (result_valid) answered_q <= 1'b1;
      if (result_valid && result.good) good_q <= 1'b1;
      else if (cancel_i || activate_i) good_q <= 1'b0;
      if (r_fire && slot_current[0]) begin
        index_q <= index_q + 1'b1;
        if (index_q == '0) words_q <= rdata_i[WordsLsb+:WordsW];
        if (rresp_i[1] && in_table) error_q <= 1'b1;
      end
    end
  end

  // Beats of the latest fetch, followed for the three cycles up to a lane parameter write
  logic stop_event;
  logic own_1_q;
  logic own_2_q;
  logic own_3_q;

  assign stop_event = start_i || cancel_i || result_valid;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      own_1_q <= 1'b0;
      own_2_q <= 1'b0;
      own_3_q <= 1'b0;
    end else begin
      own_1_q <= r_fire && slot_current[0] && !answered_q && !cancelled_q && !stop_event;
      own_2_q <= own_1_q && !stop_event;
      own_3_q <= own_2_q && !stop_event;
    end
  end

  // A fetch started while the cancelled one before it still had every burst in flight
  logic restart_full_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      restart_full_q <= 1'b0;
    end else if (start_i) begin
      restart_full_q <= (cancelled_q || cancel_i) && 32'(count_q) + 32'(arvalid) == OUTSTANDING;
    end
  end

  always_comb begin
    if (rst_n) cover (result_valid && result.good && restart_full_q);
  end

  // Line control and slave rules
  always_comb begin
    if (rst_n) begin
      assume (!rvalid_i || count_q != '0);
      assume (!start_i || start_addr_i[2:0] == 3'd0);
      assume (!start_i || start_cfg_i.beams_log2 == 2'd0);
      assume (!activate_i || state == FetchGood);
      assume (!(activate_i && (cancel_i || start_i)));
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      // A result carries the tag of the latest fetch and comes once
      assert (!result_valid || result.tag == tag_q);
      assert (!result_valid || !answered_q);

      // Good only without a cancel or an error response in the table, with no beat left behind
      assert (!(result_valid && result.good) || !cancelled_q);
      assert (!(result_valid && result.good) || !error_q);
      assert (!(result_valid && result.good) || (count_q == '0 && !arvalid));

      // The good mark belongs to the latest fetch and drops at a cancel
      assert (state != FetchGood || good_q || (result_valid && result.good));

      // Lane parameters come only from beats of the latest fetch before it was stopped
      assert (!lp_wr || own_3_q);
      assert (!(lp_wr && lp_clear));

      // At most four bursts
      assert (32'(count_q) + 32'(arvalid) <= OUTSTANDING);
    end
  end

endmodule
