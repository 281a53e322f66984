// Table fetch
//
// A fetch reads one delay table over AXI4 into the fill buffer while the delay
// generator reads the active one. The parser checks every word as it arrives
// and we reject the table at the first bad beat. A table whose CRC matches
// waits as good until line control activates it at its swap, and then the two
// buffers change roles.
module nbf_table_fetch
  import nbf_pkg::*;
#(
    parameter int unsigned NCH         = 64,
    parameter int unsigned NBEAM       = 4,
    parameter int unsigned BURST_BEATS = BurstBeats,
    parameter int unsigned OUTSTANDING = MaxOutstanding
) (
    input logic clk_i,
    // Lint counts disable iff in the assertion macros as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Line control
    input  logic                         start_i,
    input  logic          [AxiAddrW-1:0] start_addr_i,
    // The line length plays no part in the table
    /* verilator lint_off UNUSEDSIGNAL */
    input  line_cfg_t                    start_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [   LineW-1:0] start_tag_i,
    input  logic                         cancel_i,
    input  logic                         activate_i,
    output logic                         busy_o,
    output logic                         hdr_seen_o,
    output logic          [  WordsW-1:0] remaining_o,
    output logic                         result_valid_o,
    output fetch_result_t                result_o,
    output fetch_state_e                 state_o,

    // AXI4 read master
    output logic [AxiAddrW-1:0] m_axi_araddr_o,
    output logic [         7:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o,
    output logic                m_axi_arid_o,
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,
    input  logic [AxiDataW-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,
    input  logic                m_axi_rid_i,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o,

    // Lane parameters
    output logic                    lp_clear_o,
    output logic                    lp_wr_o,
    output logic        [NBEAM-1:0] lp_beams_o,
    output logic        [      5:0] lp_chan_o,
    output logic        [NBEAM-1:0] lp_mbeams_o,
    output logic        [      5:0] lp_mchan_o,
    output lane_param_t             lp_o,

    // Segment reads
    output logic [        SegCntW-1:0] seg_count_o,
    input  logic [          NBEAM-1:0] seg_rd_i,
    input  logic [  NBEAM*SegIdxW-1:0] seg_idx_i,
    output logic [          NBEAM-1:0] seg_valid_o,
    output logic [     NBEAM*BndW-1:0] seg_bnd_o,
    output logic [NBEAM*CodeW*NCH-1:0] seg_codes_o
);

  // Reset, retimed at the entry of the unit
  logic rst_n;

  nbf_rst_retime u_rst_retime (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  `include "nbf_assert.svh"

  localparam int unsigned WordsLsb = 43;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  logic               busy_q;
  logic               good_q;
  logic               crc_ok_q;
  logic               hdr_seen_q;
  logic [        1:0] beams_log2_q;
  logic               half_q;
  logic [        5:0] first_q;
  logic [        6:0] width_q;
  logic [  LineW-1:0] tag_q;
  logic [SegCntW-1:0] good_segs_q;

  // Smallest table of the line's settings, a table with no segments
  logic               start_single_half;
  logic [        1:0] start_stored_log2;
  logic [        6:0] start_stored_width;
  logic [ WordsW-1:0] start_min_words;

  assign start_single_half = start_cfg_i.half && start_cfg_i.beams_log2 == 2'd0;
  assign start_stored_log2 = (start_cfg_i.half && start_cfg_i.beams_log2 != 2'd0) ?
                             start_cfg_i.beams_log2 - 2'd1 : start_cfg_i.beams_log2;
  assign start_stored_width = start_single_half ? start_cfg_i.width - (start_cfg_i.width >> 1) :
                                                  start_cfg_i.width;
  assign start_min_words = (WordsW'(start_stored_width) << start_stored_log2) + WordsW'(2);

  // Reader
  logic              reader_stop;
  logic              reader_idle;
  logic              header_ok;
  logic              draining;
  logic              beat;
  logic [WordsW-1:0] beat_index;
  logic [WordsW-1:0] words;

  nbf_tf_reader #(
      .BURST_BEATS(BURST_BEATS),
      .OUTSTANDING(OUTSTANDING)
  ) u_reader (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .start_i          (start_i),
      .start_addr_i     (start_addr_i),
      .start_min_words_i(start_min_words),
      .header_ok_i      (header_ok),
      .stop_i           (reader_stop),
      .idle_o           (reader_idle),
      .draining_o       (draining),
      .beat_o           (beat),
      .beat_index_o     (beat_index),
      .words_o          (words),
      .m_axi_araddr_o   (m_axi_araddr_o),
      .m_axi_arlen_o    (m_axi_arlen_o),
      .m_axi_arsize_o   (m_axi_arsize_o),
      .m_axi_arburst_o  (m_axi_arburst_o),
      .m_axi_arid_o     (m_axi_arid_o),
      .m_axi_arvalid_o  (m_axi_arvalid_o),
      .m_axi_arready_i  (m_axi_arready_i),
      .m_axi_rvalid_i   (m_axi_rvalid_i),
      .m_axi_rlast_i    (m_axi_rlast_i),
      .m_axi_rid_i      (m_axi_rid_i),
      .m_axi_rready_o   (m_axi_rready_o),
      .rdata_words_i    (m_axi_rdata_i[WordsLsb+:WordsW])
  );

  // Parser
  logic                  kill;
  logic                  word_valid;
  logic                  word_header;
  logic                  word_last;
  logic                  word_err_crc;
  logic                  word_err_axi;
  logic                  word_err_format;
  logic                  word_bad;
  logic [   SegCntW-1:0] segs;
  logic                  code_valid;
  logic [           1:0] code_beam;
  logic [   SegIdxW-1:0] code_seg;
  logic [2*AxiDataW-1:0] code_relative;
  logic                  bnd_valid;
  logic [           1:0] bnd_beam;
  logic [   SegIdxW-3:0] bnd_word;
  logic [    4*BndW-1:0] bnd_fields;

  nbf_tf_parser #(
      .NBEAM(NBEAM)
  ) u_parser (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .start_i          (start_i),
      .kill_i           (kill),
      .beams_log2_i     (beams_log2_q),
      .half_i           (half_q),
      .first_i          (first_q),
      .width_i          (width_q),
      .beat_i           (beat),
      .beat_index_i     (beat_index),
      .beat_data_i      (m_axi_rdata_i),
      .beat_error_i     (m_axi_rresp_i == RespSlvErr || m_axi_rresp_i == RespDecErr),
      .words_i          (words),
      .word_valid_o     (word_valid),
      .word_header_o    (word_header),
      .word_last_o      (word_last),
      .word_err_crc_o   (word_err_crc),
      .word_err_axi_o   (word_err_axi),
      .word_err_format_o(word_err_format),
      .segs_o           (segs),
      .lp_wr_o          (lp_wr_o),
      .lp_beams_o       (lp_beams_o),
      .lp_chan_o        (lp_chan_o),
      .lp_mbeams_o      (lp_mbeams_o),
      .lp_mchan_o       (lp_mchan_o),
      .lp_o             (lp_o),
      .code_valid_o     (code_valid),
      .code_beam_o      (code_beam),
      .code_seg_o       (code_seg),
      .code_relative_o  (code_relative),
      .bnd_valid_o      (bnd_valid),
      .bnd_beam_o       (bnd_beam),
      .bnd_word_o       (bnd_word),
      .bnd_fields_o     (bnd_fields)
  );

  // Buffers
  logic buffers_busy;
  logic writes_pending;

  nbf_tf_buffers #(
      .NCH  (NCH),
      .NBEAM(NBEAM)
  ) u_buffers (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .flush_i        (kill),
      .activate_i     (activate_i),
      .beams_log2_i   (beams_log2_q),
      .half_i         (half_q),
      .first_i        (first_q),
      .width_i        (width_q),
      .busy_o         (buffers_busy),
      .code_valid_i   (code_valid),
      .code_beam_i    (code_beam),
      .code_seg_i     (code_seg),
      .code_relative_i(code_relative),
      .bnd_valid_i    (bnd_valid),
      .bnd_beam_i     (bnd_beam),
      .bnd_word_i     (bnd_word),
      .bnd_fields_i   (bnd_fields),
      .seg_rd_i       (seg_rd_i),
      .seg_idx_i      (seg_idx_i),
      .seg_valid_o    (seg_valid_o),
      .seg_bnd_o      (seg_bnd_o),
      .seg_codes_o    (seg_codes_o)
  );

  assign writes_pending = buffers_busy || code_valid || bnd_valid;

  // Fetch control
  // A start or a cancel arrives late in the cycle, so the verdicts come from
  // registers alone and the two only gate them at the end. Where a start
  // overrides a verdict anyway or a cancel leaves it unread (the reader, the
  // flushes, the header and CRC flags, the result fields and the segment count
  // of a good table), it goes in ungated.
  logic abort;
  logic rejecting;
  logic finishing;
  logic reject;
  logic crc_pass;
  logic finish;

  assign abort = start_i || cancel_i;
  assign word_bad = word_err_crc || word_err_axi || word_err_format;
  assign rejecting = busy_q && word_valid && word_bad;
  assign reject = rejecting && !abort;
  assign crc_pass = busy_q && word_valid && word_last && !word_bad;

  // Good does not wait for the buffer writes. The last code entry leaves the
  // buffer pipeline two cycles after good, and line control activates a good
  // table three cycles after good at the earliest (result, swap, activation).
  assign finishing = busy_q && crc_ok_q;
  assign finish = finishing && !abort;

  assign header_ok = busy_q && word_valid && word_header && !word_bad;
  assign kill = abort || rejecting;
  assign reader_stop = cancel_i || rejecting || finishing;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      good_q <= 1'b0;
      crc_ok_q <= 1'b0;
      hdr_seen_q <= 1'b0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      good_q <= 1'b0;
      crc_ok_q <= 1'b0;
      hdr_seen_q <= 1'b0;
    end else begin
      if (cancel_i || rejecting || finishing) begin
        busy_q <= 1'b0;
      end
      if (cancel_i) begin
        good_q <= 1'b0;
      end else if (finishing) begin
        good_q <= 1'b1;
      end else if (activate_i) begin
        good_q <= 1'b0;
      end
      if (crc_pass) begin
        crc_ok_q <= 1'b1;
      end
      if (header_ok) begin
        hdr_seen_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      beams_log2_q <= '0;
      half_q <= 1'b0;
      first_q <= '0;
      width_q <= '0;
      tag_q <= '0;
    end else if (start_i) begin
      beams_log2_q <= start_cfg_i.beams_log2;
      half_q <= start_cfg_i.half;
      first_q <= start_cfg_i.first;
      width_q <= start_cfg_i.width;
      tag_q <= start_tag_i;
    end
  end

  // Results
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_o <= 1'b0;
      result_o <= '0;
    end else begin
      result_valid_o <= reject || finish;
      if (rejecting || finishing) begin
        result_o <= '{
            tag: tag_q,
            good: finishing,
            err_crc: rejecting && word_err_crc,
            err_axi: rejecting && word_err_axi,
            err_format: rejecting && word_err_format
        };
      end
    end
  end

  assign busy_o = busy_q;
  assign hdr_seen_o = busy_q && hdr_seen_q;
  assign remaining_o = (hdr_seen_o && words > beat_index) ? words - beat_index : '0;

  always_comb begin
    if (busy_q) begin
      state_o = FetchBusy;
    end else if (good_q) begin
      state_o = FetchGood;
    end else if (draining) begin
      state_o = FetchDrain;
    end else begin
      state_o = FetchIdle;
    end
  end

  // Lane parameter clear and segment count
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      lp_clear_o  <= 1'b0;
      good_segs_q <= '0;
      seg_count_o <= '0;
    end else begin
      lp_clear_o <= start_i;
      if (finishing) begin
        good_segs_q <= segs;
      end
      if (activate_i) begin
        seg_count_o <= good_segs_q;
      end
    end
  end

  // Checks
  `NBF_ASSERT(ActivateGood, activate_i |-> good_q)
  `NBF_ASSERT(ActivateNotCancel, !(activate_i && cancel_i))
  `NBF_ASSERT(ResultFromBusy, result_valid_o |-> $past(busy_q) && !busy_q)
  `NBF_ASSERT(GoodHasHeader, finish |-> hdr_seen_q)
  `NBF_ASSERT(BusyOrGood, !(busy_q && good_q))
  `NBF_ASSERT(NoLaneWriteAtClear, lp_clear_o |-> !lp_wr_o)
  `NBF_ASSERT(LaneWriteAfterHeader, lp_wr_o |-> busy_q && hdr_seen_q)
  `NBF_ASSERT(ResultTagOfFetch, result_valid_o |-> result_o.tag == tag_q)
  `NBF_ASSERT(GoodLeavesNoBeats, finish |-> reader_idle)
  `NBF_ASSERT(GoodWritesEnd, finish |-> ##3 !writes_pending)
  `NBF_ASSERT(CancelDropsGood, cancel_i |=> !good_q)
  `NBF_COVER(GoodCancelled, cancel_i && good_q)
  `NBF_ASSERT_KNOWN(StateKnown, {busy_q, good_q, draining})

endmodule
