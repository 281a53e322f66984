// Interpolators of all lanes. Every channel has NBEAM/2 engines, and engine e
// filters beam 2e in phase 0 and beam 2e+1 in phase 1 of a compute period.
// The results come out six cycles later, the even beams first, and the line
// control token of the period comes out together with the even beams.
`include "nbf_assert.svh"

module nbf_interp
  import nbf_pkg::*;
#(
    parameter  int unsigned NCH   = 64,
    parameter  int unsigned NBEAM = 4,
    localparam int unsigned NL    = NCH * NBEAM,
    localparam int unsigned NENG  = NBEAM / 2
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  phase_i,
    // We only use some fields of the shared buses and the phase bits of the
    // delays here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  line_timing_t                          lt_i,
    input  line_cfg_t                             cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [               NCH-1:0] excluded_i,
    input  logic         [    NumCoefs*CoefW-1:0] coef_i,
    input  logic                                  lp_clear_i,
    input  logic                                  lp_wr_i,
    input  logic         [             NBEAM-1:0] lp_beams_i,
    input  logic         [                   5:0] lp_chan_i,
    input  logic         [             NBEAM-1:0] lp_mbeams_i,
    input  logic         [                   5:0] lp_mchan_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  lane_param_t                           lp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [NL*NumTaps*SampleW-1:0] taps_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [           NL*TauW-1:0] lane_tau_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  token_t                                tok_i,
    output logic                                  eng_valid_o,
    output logic                                  eng_sel_o,
    output logic         [ NENG*NCH*ContribW-1:0] contrib_o,
    output logic         [          NENG*NCH-1:0] active_o,
    output logic         [          NENG*NCH-1:0] included_o,
    output logic         [          NENG*NCH-1:0] sat_o,
    output logic                                  tok_valid_o,
    output token_t                                tok_o
);

  // Reset, retimed at the entry of the unit
  logic rst_n;

  nbf_rst_retime u_rst_retime (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned EngineLatency = 6;
  localparam int unsigned TapsW = NumTaps * SampleW;

  // Period slots
  // A period starts at a phase 0 that follows a phase 1. The phase can hold for
  // a cycle when the ingest locks, and we must not take that cycle as a second
  // period.
  logic phase_q;
  logic period_start;
  logic period_start_q;
  logic slot_valid;
  logic activate;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      phase_q        <= 1'b0;
      period_start_q <= 1'b0;
    end else begin
      phase_q        <= phase_i;
      period_start_q <= period_start;
    end
  end

  assign period_start = !phase_i && phase_q;
  assign slot_valid   = lt_i.compute && (period_start || (phase_i && period_start_q));
  assign activate     = lt_i.activate && phase_i;

  // Output valid and beam select
  logic valid_q[EngineLatency];
  logic sel_q  [EngineLatency];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < EngineLatency; stage++) begin
        valid_q[stage] <= 1'b0;
        sel_q[stage]   <= 1'b0;
      end
    end else begin
      valid_q[0] <= slot_valid;
      sel_q[0]   <= phase_i;
      for (int stage = 1; stage < EngineLatency; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
        sel_q[stage]   <= sel_q[stage-1];
      end
    end
  end

  assign eng_valid_o = valid_q[EngineLatency-1];
  assign eng_sel_o   = sel_q[EngineLatency-1];

  // Token delay
  nbf_token_delay #(
      .LATENCY     (EngineLatency),
      .token_type_t(token_t)
  ) u_token_delay (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .strobe_i(period_start),
      .tok_i   (tok_i),
      .strobe_o(tok_valid_o),
      .tok_o   (tok_o)
  );

  // Aperture and beams in use
  // A channel below FIRST wraps to an offset far above any width.
  logic [  NCH-1:0] in_aperture;
  logic [NBEAM-1:0] beam_in_use;

  for (genvar c = 0; c < NCH; c++) begin : gen_aperture
    logic [7:0] offset;

    assign offset         = 8'(c) - 8'(cfg_i.first);
    assign in_aperture[c] = offset < 8'(cfg_i.width);
  end

  for (genvar b = 0; b < NBEAM; b++) begin : gen_beam_in_use
    assign beam_in_use[b] = b < (1 << cfg_i.beams_log2);
  end

  // Engines
  for (genvar c = 0; c < NCH; c++) begin : gen_channel
    logic chan_hit;
    logic mirror_hit;

    assign chan_hit   = lp_chan_i == 6'(c);
    assign mirror_hit = lp_mchan_i == 6'(c);

    for (genvar e = 0; e < NENG; e++) begin : gen_engine
      localparam int unsigned EvenLane = 2 * e * NCH + c;
      localparam int unsigned OddLane = (2 * e + 1) * NCH + c;
      localparam int unsigned Slot = e * NCH + c;

      logic [1:0] lane_wr;
      logic [1:0] lane_enable;

      for (genvar j = 0; j < 2; j++) begin : gen_lane
        assign lane_wr[j] = lp_wr_i && ((lp_beams_i[2*e+j] && chan_hit) ||
                                        (lp_mbeams_i[2*e+j] && mirror_hit));
        assign lane_enable[j] = in_aperture[c] && beam_in_use[2*e+j];
      end

      nbf_interp_engine u_engine (
          .clk_i        (clk_i),
          .rst_ni       (rst_n),
          .lp_clear_i   (lp_clear_i),
          .lp_wr_i      (lane_wr),
          .lp_weight_i  (lp_i.weight),
          .lp_start_i   (lp_i.start),
          .activate_i   (activate),
          .sel_i        (phase_i),
          .n_i          (lt_i.n),
          .lane_enable_i(lane_enable),
          .excluded_i   (excluded_i[c]),
          .coef_i       (coef_i),
          .taps_i       ({taps_i[OddLane*TapsW+:TapsW], taps_i[EvenLane*TapsW+:TapsW]}),
          .tau_phase_i  ({lane_tau_i[OddLane*TauW+:PhaseW], lane_tau_i[EvenLane*TauW+:PhaseW]}),
          .contrib_o    (contrib_o[Slot*ContribW+:ContribW]),
          .active_o     (active_o[Slot]),
          .included_o   (included_o[Slot]),
          .sat_o        (sat_o[Slot])
      );
    end
  end

  // Assertions
  // The disable clause samples rst_ni, which lint reports as a mixed
  // synchronous and asynchronous use.
  /* verilator lint_off SYNCASYNCNET */
  `NBF_ASSERT(ComputeHoldsForPeriod, period_start |=> lt_i.compute == $past(lt_i.compute))
  `NBF_ASSERT(NoActivateDuringCompute, !(lt_i.compute && lt_i.activate))
  `NBF_ASSERT(
      LaneWriteInRange,
      lp_wr_i |-> 7'(lp_chan_i) < 7'(NCH) && (lp_mbeams_i == '0 || 7'(lp_mchan_i) < 7'(NCH)))
  `NBF_ASSERT(TokenWithEvenBeams, eng_valid_o && !eng_sel_o |-> tok_valid_o)
  `NBF_ASSERT(OddBeamsFollow, eng_valid_o && !eng_sel_o |=> eng_valid_o && eng_sel_o)
  `NBF_ASSERT(TokenOncePerPeriod, tok_valid_o |=> !tok_valid_o)
  `NBF_ASSERT_KNOWN(ComputeKnown, lt_i.compute)
  /* verilator lint_on SYNCASYNCNET */

endmodule
