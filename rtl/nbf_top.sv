// Nagoya-BF receive beamformer
//
// Ingest writes every channel into its sample ring, the delay generator and the
// lane readers follow the stair-step delays of the active table, the
// interpolators weight each lane and two shared trees sum the channels into one
// beat of four beam samples per sample period. Line control owns the line
// timing and the table fetch schedule, and the stream output orders data and
// end-of-line beats.
module nbf_top
  import nbf_pkg::*;
#(
  parameter int unsigned NCH = 64,
  parameter int unsigned NBEAM = 4
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,

  // ADC and trigger
  input  logic [NCH*AdcW-1:0]   adc_data_i,
  input  logic [NCH-1:0]        adc_valid_i,
  input  logic                  trig_i,
  input  logic                  trig_skip_i,

  // APB4
  input  logic                  psel_i,
  input  logic                  penable_i,
  input  logic                  pwrite_i,
  input  logic [ApbAddrW-1:0]   paddr_i,
  input  logic [ApbDataW-1:0]   pwdata_i,
  input  logic [3:0]            pstrb_i,
  input  logic [2:0]            pprot_i,
  output logic [ApbDataW-1:0]   prdata_o,
  output logic                  pready_o,
  output logic                  pslverr_o,
  output logic                  irq_o,

  // AXI4 read master
  output logic [AxiAddrW-1:0]   m_axi_araddr_o,
  output logic [7:0]            m_axi_arlen_o,
  output logic [2:0]            m_axi_arsize_o,
  output logic [1:0]            m_axi_arburst_o,
  output logic                  m_axi_arid_o,
  output logic                  m_axi_arvalid_o,
  input  logic                  m_axi_arready_i,
  input  logic [AxiDataW-1:0]   m_axi_rdata_i,
  input  logic [1:0]            m_axi_rresp_i,
  input  logic                  m_axi_rlast_i,
  input  logic                  m_axi_rid_i,
  input  logic                  m_axi_rvalid_i,
  output logic                  m_axi_rready_o,

  // AXI4-Stream beam output
  output logic                  m_axis_tvalid_o,
  input  logic                  m_axis_tready_i,
  output logic [OutDataW-1:0]   m_axis_tdata_o,
  output logic [TuserW-1:0]     m_axis_tuser_o,
  output logic                  m_axis_tlast_o
);

  localparam int unsigned NL = NCH * NBEAM;
  localparam int unsigned NENG = NBEAM / 2;

  `include "nbf_assert.svh"

  // Reset
  logic rst_n;

  // Registers
  logic                         reg_enable;
  logic                         reg_commit;
  logic                         reg_stop;
  frame_t                       reg_frame;
  logic [15:0]                  reg_stuck_run;
  logic [23:0]                  reg_watchdog;
  logic [ShiftW-1:0]            reg_out_shift;
  // The register is 64 bits wide at every size, so a reduced build leaves the
  // upper bits unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [63:0]                  reg_ch_enable;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumCoefs*CoefW-1:0]    coef;

  // Ingest
  logic                         locked;
  logic                         phase;
  logic [WidxW-1:0]             period;
  logic                         smp_valid;
  logic [WidxW-1:0]             smp_idx;
  logic [NCH*SampleW-1:0]       smp_data;
  logic [NCH-1:0]               excluded;
  logic [NCH-1:0]               mask_sat;
  logic [NCH-1:0]               mask_stuck;
  logic [NCH-1:0]               mask_mis;
  logic                         block_busy;

  // Line control
  line_timing_t                 lt;
  line_cfg_t                    act_cfg;
  token_t                       lc_tok;
  logic                         health_swap;
  logic                         mask_query;
  logic [AgeW-1:0]              mask_age;
  logic                         line_busy;
  logic                         frame_active;
  logic [LineW-1:0]             next_line;
  logic                         last_valid;
  logic [NCH-1:0]               last_sat;
  logic [NCH-1:0]               last_stuck;
  logic [NCH-1:0]               last_mis;
  logic [NCH-1:0]               last_excl;

  // Table fetch
  logic                         tf_start;
  logic [AxiAddrW-1:0]          tf_addr;
  line_cfg_t                    tf_cfg;
  logic [LineW-1:0]             tf_tag;
  logic                         tf_cancel;
  logic                         tf_activate;
  logic                         tf_busy;
  logic                         tf_hdr_seen;
  logic [WordsW-1:0]            tf_remaining;
  logic                         tf_result_valid;
  fetch_result_t                tf_result;
  fetch_state_e                 tf_state;
  logic                         lp_clear;
  logic                         lp_wr;
  logic [NBEAM-1:0]             lp_beams;
  logic [5:0]                   lp_chan;
  logic [NBEAM-1:0]             lp_mbeams;
  logic [5:0]                   lp_mchan;
  lane_param_t                  lp;
  logic [SegCntW-1:0]           seg_count;
  logic [NBEAM-1:0]             seg_rd;
  logic [NBEAM*SegIdxW-1:0]     seg_idx;
  logic [NBEAM-1:0]             seg_valid;
  logic [NBEAM*BndW-1:0]        seg_bnd;
  logic [NBEAM*CodeW*NCH-1:0]   seg_codes;

  // Delay generator
  logic [NL*TauW-1:0]           lane_tau;
  logic [NL*StepW-1:0]          lane_step;
  logic                         dg_clamp;

  // Sample memory
  logic [NL*NumTaps*SampleW-1:0] taps;

  // Interpolator
  logic                         eng_valid;
  logic                         eng_sel;
  logic [NENG*NCH*ContribW-1:0] eng_contrib;
  logic [NENG*NCH-1:0]          eng_active;
  logic [NENG*NCH-1:0]          eng_included;
  logic [NENG*NCH-1:0]          eng_sat;
  logic                         ip_tok_valid;
  token_t                       ip_tok;

  // Summation
  logic                         beat_valid;
  logic [OutDataW-1:0]          beat_data;
  logic                         beat_sat;
  logic                         beat_noch;
  logic                         sum_tok_valid;
  token_t                       sum_tok;

  // Stream output
  logic                         so_busy;
  logic                         eol_fire;

  nbf_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  assign block_busy = line_busy | so_busy;

  nbf_ingest #(
    .NCH(NCH)
  ) u_ingest (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .enable_i    (reg_enable),
    .hold_i      (block_busy),
    .adc_data_i  (adc_data_i),
    .adc_valid_i (adc_valid_i),
    .ch_enable_i (reg_ch_enable[NCH-1:0]),
    .stuck_run_i (reg_stuck_run),
    .swap_i      (health_swap),
    .query_i     (mask_query),
    .query_age_i (mask_age),
    .locked_o    (locked),
    .phase_o     (phase),
    .period_o    (period),
    .smp_valid_o (smp_valid),
    .smp_idx_o   (smp_idx),
    .smp_data_o  (smp_data),
    .excluded_o  (excluded),
    .mask_sat_o  (mask_sat),
    .mask_stuck_o(mask_stuck),
    .mask_mis_o  (mask_mis)
  );

  nbf_line_ctrl #(
    .NCH  (NCH),
    .NBEAM(NBEAM)
  ) u_line_ctrl (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .enable_i         (reg_enable),
    .commit_i         (reg_commit),
    .stop_i           (reg_stop),
    .frame_i          (reg_frame),
    .watchdog_i       (reg_watchdog),
    .out_shift_i      (reg_out_shift),
    .locked_i         (locked),
    .phase_i          (phase),
    .period_i         (period),
    .trig_i           (trig_i),
    .trig_skip_i      (trig_skip_i),
    .tf_busy_i        (tf_busy),
    .tf_hdr_seen_i    (tf_hdr_seen),
    .tf_remaining_i   (tf_remaining),
    .tf_result_valid_i(tf_result_valid),
    .tf_result_i      (tf_result),
    .tf_start_o       (tf_start),
    .tf_addr_o        (tf_addr),
    .tf_cfg_o         (tf_cfg),
    .tf_tag_o         (tf_tag),
    .tf_cancel_o      (tf_cancel),
    .tf_activate_o    (tf_activate),
    .clamp_i          (dg_clamp),
    .excluded_i       (excluded),
    .mask_sat_i       (mask_sat),
    .mask_stuck_i     (mask_stuck),
    .mask_mis_i       (mask_mis),
    .health_swap_o    (health_swap),
    .mask_query_o     (mask_query),
    .mask_age_o       (mask_age),
    .lt_o             (lt),
    .act_cfg_o        (act_cfg),
    .tok_o            (lc_tok),
    .busy_o           (line_busy),
    .frame_active_o   (frame_active),
    .next_line_o      (next_line),
    .last_valid_o     (last_valid),
    .last_sat_o       (last_sat),
    .last_stuck_o     (last_stuck),
    .last_mis_o       (last_mis),
    .last_excl_o      (last_excl)
  );

  nbf_table_fetch #(
    .NCH  (NCH),
    .NBEAM(NBEAM)
  ) u_table_fetch (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .start_i          (tf_start),
    .start_addr_i     (tf_addr),
    .start_cfg_i      (tf_cfg),
    .start_tag_i      (tf_tag),
    .cancel_i         (tf_cancel),
    .activate_i       (tf_activate),
    .busy_o           (tf_busy),
    .hdr_seen_o       (tf_hdr_seen),
    .remaining_o      (tf_remaining),
    .result_valid_o   (tf_result_valid),
    .result_o         (tf_result),
    .state_o          (tf_state),
    .m_axi_araddr_o   (m_axi_araddr_o),
    .m_axi_arlen_o    (m_axi_arlen_o),
    .m_axi_arsize_o   (m_axi_arsize_o),
    .m_axi_arburst_o  (m_axi_arburst_o),
    .m_axi_arid_o     (m_axi_arid_o),
    .m_axi_arvalid_o  (m_axi_arvalid_o),
    .m_axi_arready_i  (m_axi_arready_i),
    .m_axi_rdata_i    (m_axi_rdata_i),
    .m_axi_rresp_i    (m_axi_rresp_i),
    .m_axi_rlast_i    (m_axi_rlast_i),
    .m_axi_rid_i      (m_axi_rid_i),
    .m_axi_rvalid_i   (m_axi_rvalid_i),
    .m_axi_rready_o   (m_axi_rready_o),
    .lp_clear_o       (lp_clear),
    .lp_wr_o          (lp_wr),
    .lp_beams_o       (lp_beams),
    .lp_chan_o        (lp_chan),
    .lp_mbeams_o      (lp_mbeams),
    .lp_mchan_o       (lp_mchan),
    .lp_o             (lp),
    .seg_count_o      (seg_count),
    .seg_rd_i         (seg_rd),
    .seg_idx_i        (seg_idx),
    .seg_valid_o      (seg_valid),
    .seg_bnd_o        (seg_bnd),
    .seg_codes_o      (seg_codes)
  );

  nbf_delay_gen #(
    .NCH  (NCH),
    .NBEAM(NBEAM)
  ) u_delay_gen (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .phase_i    (phase),
    .lt_i       (lt),
    .cfg_i      (act_cfg),
    .lp_clear_i (lp_clear),
    .lp_wr_i    (lp_wr),
    .lp_beams_i (lp_beams),
    .lp_chan_i  (lp_chan),
    .lp_mbeams_i(lp_mbeams),
    .lp_mchan_i (lp_mchan),
    .lp_i       (lp),
    .seg_count_i(seg_count),
    .seg_rd_o   (seg_rd),
    .seg_idx_o  (seg_idx),
    .seg_valid_i(seg_valid),
    .seg_bnd_i  (seg_bnd),
    .seg_codes_i(seg_codes),
    .lane_tau_o (lane_tau),
    .lane_step_o(lane_step),
    .clamp_o    (dg_clamp)
  );

  nbf_sample_mem #(
    .NCH  (NCH),
    .NBEAM(NBEAM)
  ) u_sample_mem (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .phase_i    (phase),
    .period_i   (period),
    .smp_valid_i(smp_valid),
    .smp_idx_i  (smp_idx),
    .smp_data_i (smp_data),
    .lt_i       (lt),
    .lane_tau_i (lane_tau),
    .lane_step_i(lane_step),
    .taps_o     (taps)
  );

  nbf_interp #(
    .NCH  (NCH),
    .NBEAM(NBEAM)
  ) u_interp (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .phase_i     (phase),
    .lt_i        (lt),
    .cfg_i       (act_cfg),
    .excluded_i  (excluded),
    .coef_i      (coef),
    .lp_clear_i  (lp_clear),
    .lp_wr_i     (lp_wr),
    .lp_beams_i  (lp_beams),
    .lp_chan_i   (lp_chan),
    .lp_mbeams_i (lp_mbeams),
    .lp_mchan_i  (lp_mchan),
    .lp_i        (lp),
    .taps_i      (taps),
    .lane_tau_i  (lane_tau),
    .tok_i       (lc_tok),
    .eng_valid_o (eng_valid),
    .eng_sel_o   (eng_sel),
    .contrib_o   (eng_contrib),
    .active_o    (eng_active),
    .included_o  (eng_included),
    .sat_o       (eng_sat),
    .tok_valid_o (ip_tok_valid),
    .tok_o       (ip_tok)
  );

  nbf_sum #(
    .NCH  (NCH),
    .NBEAM(NBEAM)
  ) u_sum (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .eng_valid_i (eng_valid),
    .eng_sel_i   (eng_sel),
    .contrib_i   (eng_contrib),
    .active_i    (eng_active),
    .included_i  (eng_included),
    .sat_i       (eng_sat),
    .tok_valid_i (ip_tok_valid),
    .tok_i       (ip_tok),
    .beat_valid_o(beat_valid),
    .beat_data_o (beat_data),
    .beat_sat_o  (beat_sat),
    .beat_noch_o (beat_noch),
    .tok_valid_o (sum_tok_valid),
    .tok_o       (sum_tok)
  );

  nbf_stream_out u_stream_out (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .tok_valid_i    (sum_tok_valid),
    .tok_i          (sum_tok),
    .beat_valid_i   (beat_valid),
    .beat_data_i    (beat_data),
    .beat_sat_i     (beat_sat),
    .beat_noch_i    (beat_noch),
    .busy_o         (so_busy),
    .m_axis_tvalid_o(m_axis_tvalid_o),
    .m_axis_tready_i(m_axis_tready_i),
    .m_axis_tdata_o (m_axis_tdata_o),
    .m_axis_tuser_o (m_axis_tuser_o),
    .m_axis_tlast_o (m_axis_tlast_o)
  );

  assign eol_fire = m_axis_tvalid_o & m_axis_tready_i & m_axis_tlast_o;

  nbf_regs #(
    .NCH(NCH)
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
    .enable_o        (reg_enable),
    .commit_o        (reg_commit),
    .stop_o          (reg_stop),
    .frame_o         (reg_frame),
    .stuck_run_o     (reg_stuck_run),
    .watchdog_o      (reg_watchdog),
    .out_shift_o     (reg_out_shift),
    .ch_enable_o     (reg_ch_enable),
    .coef_o          (coef),
    .activate_i      (tf_activate),
    .locked_i        (locked),
    .frame_active_i  (frame_active),
    .busy_i          (block_busy),
    .fetch_busy_i    (tf_busy),
    .fetch_state_i   (tf_state),
    .next_line_i     (next_line),
    .last_valid_i    (last_valid),
    .last_sat_i      (last_sat),
    .last_stuck_i    (last_stuck),
    .last_mis_i      (last_mis),
    .last_excl_i     (last_excl),
    .eol_fire_i      (eol_fire),
    .eol_word_i      (m_axis_tdata_o)
  );

  // Phase lock
  // Only the write that sets ENABLE starts a lock, and the work left after a
  // clear only keeps one.
  `NBF_ASSERT(NoLockWithoutEnable, !locked && !reg_enable |=> !locked, clk_i, rst_n)
  `NBF_ASSERT(LockKeptWhileBusy, locked && (reg_enable || block_busy) |=> locked, clk_i, rst_n)

endmodule
