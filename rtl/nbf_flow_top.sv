// Nagoya-BF I/Q and color-flow processor
//
// The framer decides the role of every input line and paces its beats into the
// mixer and the decimator. I/Q lines go from the decimator to the output through
// a fixed delay, while flow lines go through the autocorrelator and the
// estimator, so lines reach the output FIFO in input order. The register file
// holds the settings and collects the events of the framer and the output.
module nbf_flow_top
  import nbf_flow_pkg::*;
#(
    parameter int unsigned NBEAM = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Input stream
    input  logic                  s_axis_tvalid_i,
    output logic                  s_axis_tready_o,
    input  logic [ FlowDataW-1:0] s_axis_tdata_i,
    input  logic [FlowTuserW-1:0] s_axis_tuser_i,
    input  logic                  s_axis_tlast_i,

    // Output stream
    output logic                  m_axis_tvalid_o,
    input  logic                  m_axis_tready_i,
    output logic [ FlowDataW-1:0] m_axis_tdata_o,
    output logic [FlowTuserW-1:0] m_axis_tuser_o,
    output logic                  m_axis_tlast_o,

    // APB4
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [FlowApbAddrW-1:0] paddr_i,
    input  logic [FlowApbDataW-1:0] pwdata_i,
    input  logic [             3:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic [FlowApbDataW-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,
    output logic                    irq_o
);

  `include "nbf_assert.svh"

  // Reset
  logic                                             rst_n;

  // Register file
  flow_frame_t                                      reg_frame;
  logic         [  FlowNumCoefs-1:0][FlowCoefW-1:0] reg_coef;
  logic                                             reg_enable;
  logic                                             reg_check_numbers;
  logic                                             reg_commit_pending;

  // Framer
  logic                                             apply;
  flow_events_t                                     events;
  flow_state_t                                      state;
  logic                                             frm_start;
  flow_line_t                                       frm_line;
  logic                                             frm_data_valid;
  logic         [     FlowDataW-1:0]                frm_data;
  logic                                             frm_eol;
  flow_eol_t                                        frm_eol_info;

  // Mixer
  logic                                             mix_start;
  flow_line_t                                       mix_line;
  logic                                             mix_sample_valid;
  flow_iq_t     [         NBEAM-1:0]                mix_sample;
  logic                                             mix_eol;
  flow_eol_t                                        mix_eol_info;

  // Decimator
  logic                                             dec_start;
  flow_line_t                                       dec_line;
  logic                                             dec_sample_valid;
  flow_iq_t     [         NBEAM-1:0]                dec_sample;
  logic         [FlowSampleIdxW-1:0]                dec_sample_index;
  logic                                             dec_eol;
  flow_eol_t                                        dec_eol_info;

  // Autocorrelator
  logic                                             corr_start;
  flow_line_t                                       corr_line;
  logic                                             corr_sum_valid;
  flow_sums_t                                       corr_sum;
  logic         [               1:0]                corr_sum_beam;
  logic         [    FlowDepthW-1:0]                corr_sum_depth;
  logic                                             corr_eol;
  flow_eol_t                                        corr_eol_info;

  // Estimator
  logic                                             est_start;
  flow_line_t                                       est_line;
  logic                                             est_valid;
  flow_est_t                                        est_result;
  logic         [               1:0]                est_beam;
  logic         [    FlowDepthW-1:0]                est_depth;
  logic                                             est_eol;
  flow_eol_t                                        est_eol_info;

  // Output
  logic                                             push;
  logic         [      FlowOweW-1:0]                fifo_count;
  logic                                             line_done;
  flow_status_t                                     line_status;

  nbf_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  nbf_flow_regs #(
      .NBEAM(NBEAM)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .irq_o           (irq_o),
      .frame_o         (reg_frame),
      .coef_o          (reg_coef),
      .enable_o        (reg_enable),
      .check_numbers_o (reg_check_numbers),
      .commit_pending_o(reg_commit_pending),
      .apply_i         (apply),
      .events_i        (events),
      .state_i         (state),
      .line_done_i     (line_done),
      .line_status_i   (line_status)
  );

  nbf_flow_framer #(
      .NBEAM(NBEAM)
  ) u_framer (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .s_axis_tvalid_i (s_axis_tvalid_i),
      .s_axis_tready_o (s_axis_tready_o),
      .s_axis_tdata_i  (s_axis_tdata_i),
      .s_axis_tuser_i  (s_axis_tuser_i),
      .s_axis_tlast_i  (s_axis_tlast_i),
      .frame_i         (reg_frame),
      .enable_i        (reg_enable),
      .check_numbers_i (reg_check_numbers),
      .commit_pending_i(reg_commit_pending),
      .apply_o         (apply),
      .events_o        (events),
      .state_o         (state),
      .fifo_count_i    (fifo_count),
      .push_i          (push),
      .start_o         (frm_start),
      .line_o          (frm_line),
      .data_valid_o    (frm_data_valid),
      .data_o          (frm_data),
      .eol_o           (frm_eol),
      .eol_info_o      (frm_eol_info)
  );

  nbf_flow_mixer #(
      .NBEAM(NBEAM)
  ) u_mixer (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .start_i       (frm_start),
      .line_i        (frm_line),
      .data_valid_i  (frm_data_valid),
      .data_i        (frm_data),
      .eol_i         (frm_eol),
      .eol_info_i    (frm_eol_info),
      .start_o       (mix_start),
      .line_o        (mix_line),
      .sample_valid_o(mix_sample_valid),
      .sample_o      (mix_sample),
      .eol_o         (mix_eol),
      .eol_info_o    (mix_eol_info)
  );

  nbf_flow_decimator #(
      .NBEAM(NBEAM)
  ) u_decimator (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .coef_i        (reg_coef),
      .start_i       (mix_start),
      .line_i        (mix_line),
      .sample_valid_i(mix_sample_valid),
      .sample_i      (mix_sample),
      .eol_i         (mix_eol),
      .eol_info_i    (mix_eol_info),
      .start_o       (dec_start),
      .line_o        (dec_line),
      .sample_valid_o(dec_sample_valid),
      .sample_o      (dec_sample),
      .sample_index_o(dec_sample_index),
      .eol_o         (dec_eol),
      .eol_info_o    (dec_eol_info)
  );

  nbf_flow_corr #(
      .NBEAM(NBEAM)
  ) u_corr (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .start_i       (dec_start),
      .line_i        (dec_line),
      .sample_valid_i(dec_sample_valid),
      .sample_i      (dec_sample),
      .sample_index_i(dec_sample_index),
      .eol_i         (dec_eol),
      .eol_info_i    (dec_eol_info),
      .start_o       (corr_start),
      .line_o        (corr_line),
      .sum_valid_o   (corr_sum_valid),
      .sum_o         (corr_sum),
      .sum_beam_o    (corr_sum_beam),
      .sum_depth_o   (corr_sum_depth),
      .eol_o         (corr_eol),
      .eol_info_o    (corr_eol_info)
  );

  nbf_flow_estimator #(
      .NBEAM(NBEAM)
  ) u_estimator (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .start_i    (corr_start),
      .line_i     (corr_line),
      .sum_valid_i(corr_sum_valid),
      .sum_i      (corr_sum),
      .sum_beam_i (corr_sum_beam),
      .sum_depth_i(corr_sum_depth),
      .eol_i      (corr_eol),
      .eol_info_i (corr_eol_info),
      .start_o    (est_start),
      .line_o     (est_line),
      .est_valid_o(est_valid),
      .est_o      (est_result),
      .est_beam_o (est_beam),
      .est_depth_o(est_depth),
      .eol_o      (est_eol),
      .eol_info_o (est_eol_info)
  );

  nbf_flow_output #(
      .NBEAM(NBEAM)
  ) u_output (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .dec_start_i       (dec_start),
      .dec_line_i        (dec_line),
      .dec_sample_valid_i(dec_sample_valid),
      .dec_sample_i      (dec_sample),
      .dec_sample_index_i(dec_sample_index),
      .dec_eol_i         (dec_eol),
      .dec_eol_info_i    (dec_eol_info),
      .est_start_i       (est_start),
      .est_line_i        (est_line),
      .est_valid_i       (est_valid),
      .est_i             (est_result),
      .est_beam_i        (est_beam),
      .est_depth_i       (est_depth),
      .est_eol_i         (est_eol),
      .est_eol_info_i    (est_eol_info),
      .m_axis_tvalid_o   (m_axis_tvalid_o),
      .m_axis_tready_i   (m_axis_tready_i),
      .m_axis_tdata_o    (m_axis_tdata_o),
      .m_axis_tuser_o    (m_axis_tuser_o),
      .m_axis_tlast_o    (m_axis_tlast_o),
      .push_o            (push),
      .fifo_count_o      (fifo_count),
      .line_done_o       (line_done),
      .line_status_o     (line_status)
  );

  // Unit latencies
  // Every unit releases its reset on the same edge, and the line starts keep
  // the latencies of the design page, which the I/Q branch delay relies on.
  // Corr passes on the start of a last member only.
  /* verilator lint_off SYNCASYNCNET */
  `NBF_ASSERT(
      ResetsAligned,
      {u_framer.rst_n, u_mixer.rst_n, u_decimator.rst_n, u_corr.rst_n, u_estimator.rst_n, u_output.rst_n} == {6{u_regs.rst_n}},
      clk_i, 1'b1)
  `NBF_ASSERT(MixerLatency, frm_start |-> ##FlowMixLat mix_start, clk_i, rst_n)
  `NBF_ASSERT(DecimatorLatency, mix_start |-> ##FlowDecLat dec_start, clk_i, rst_n)
  `NBF_ASSERT(CorrLatency,
              dec_start && dec_line.role == RoleFlow && dec_line.last |-> ##FlowCorrLat corr_start,
              clk_i, rst_n)
  `NBF_ASSERT(EstimatorLatency, corr_start |-> ##FlowEstLat est_start, clk_i, rst_n)
  `NBF_ASSERT(ApplyOnlyPending, apply |-> reg_commit_pending, clk_i, rst_n)
  /* verilator lint_on SYNCASYNCNET */

`ifndef SYNTHESIS
  // Output lines owed
  // Every processed I/Q line and every processed last member owes one output
  // line. None may leave without its input line, none may be lost by the
  // time the block is idle, and no more can be in flight than the output FIFO
  // holds end-of-line beats, plus the lines inside the pipeline.
  localparam int unsigned LinesInFlightMax = FlowOutFifoDepth + 4;

  logic        frm_owes_q;
  logic        frm_owes;
  logic        owes_line;
  logic        line_taken;
  logic [31:0] lines_owed_q;

  assign frm_owes   = frm_start ? (frm_line.role == RoleIq || frm_line.last) : frm_owes_q;
  assign owes_line  = frm_eol && frm_owes;
  assign line_taken = m_axis_tvalid_o && m_axis_tready_i && m_axis_tuser_o[FlowTuserEol];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      frm_owes_q   <= 1'b0;
      lines_owed_q <= '0;
    end else begin
      frm_owes_q   <= frm_owes;
      lines_owed_q <= lines_owed_q + 32'(owes_line) - 32'(line_taken);
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  `NBF_ASSERT(NoLineWithoutInput, line_taken |-> lines_owed_q != '0 || owes_line, clk_i, rst_n)
  `NBF_ASSERT(LinesInFlightBounded, lines_owed_q <= LinesInFlightMax, clk_i, rst_n)
  `NBF_ASSERT(NoLineLostAtIdle,
              state.idle |-> lines_owed_q == '0 || (lines_owed_q == 1 && line_taken), clk_i,
              rst_n)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
