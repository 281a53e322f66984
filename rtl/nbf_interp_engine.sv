// Interpolation engine for one channel and two beams. We filter the even beam
// of the pair in phase 0 and the odd beam in phase 1, so both beams share the
// four tap multipliers and the apodization multiplier. A lane takes six
// register stages with its active and included flags alongside, and a lane
// that is not included leaves a zero contribution.
`include "nbf_assert.svh"

module nbf_interp_engine
  import nbf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lane parameters, index 0 is the even beam and 1 the odd beam
    input logic               lp_clear_i,
    input logic [        1:0] lp_wr_i,
    input logic [WeightW-1:0] lp_weight_i,
    input logic [   IdxW-1:0] lp_start_i,
    input logic               activate_i,

    // Per-cycle lane inputs
    input logic                         sel_i,
    input logic [             IdxW-1:0] n_i,
    input logic [                  1:0] lane_enable_i,
    input logic                         excluded_i,
    input logic [   NumCoefs*CoefW-1:0] coef_i,
    input logic [2*NumTaps*SampleW-1:0] taps_i,
    input logic [         2*PhaseW-1:0] tau_phase_i,

    output logic signed [ContribW-1:0] contrib_o,
    output logic                       active_o,
    output logic                       included_o,
    output logic                       sat_o
);

  localparam int unsigned Latency = 6;
  localparam int unsigned TapsW = NumTaps * SampleW;
  localparam int unsigned ProductW = CoefW + SampleW;
  localparam int unsigned PairSumW = ProductW + 1;
  localparam int unsigned AccW = ProductW + 2;
  localparam int unsigned ShiftedW = AccW - CoefFrac;
  localparam int unsigned ApodW = InterpW + WeightW + 1;
  localparam int unsigned ApodShift = 7;

  localparam logic signed [AccW-1:0] AccRound = AccW'(1 << (CoefFrac - 1));
  localparam logic signed [ApodW-1:0] ApodRound = ApodW'(1 << (ApodShift - 1));
  localparam logic signed [ShiftedW-1:0] InterpMax = ShiftedW'((1 << (InterpW - 1)) - 1);
  localparam logic signed [ShiftedW-1:0] InterpMin = -ShiftedW'(1 << (InterpW - 1));

  // Next-line and active parameter sets
  logic [        1:0] next_used_q;
  logic [WeightW-1:0] next_weight_q[2];
  logic [   IdxW-1:0] next_start_q [2];
  logic [        1:0] used_q;
  logic [WeightW-1:0] weight_q     [2];
  logic [   IdxW-1:0] start_q      [2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_used_q <= '0;
      used_q      <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (lp_wr_i[lane]) begin
          next_used_q[lane] <= 1'b1;
        end else if (lp_clear_i) begin
          next_used_q[lane] <= 1'b0;
        end
      end
      if (activate_i) begin
        used_q <= next_used_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (lp_wr_i[lane]) begin
        next_weight_q[lane] <= lp_weight_i;
        next_start_q[lane]  <= lp_start_i;
      end
    end
    if (activate_i) begin
      weight_q <= next_weight_q;
      start_q  <= next_start_q;
    end
  end

  // Lane select
  logic [  TapsW-1:0] lane_taps;
  logic [ PhaseW-1:0] lane_phase;
  logic [WeightW-1:0] lane_weight;
  logic               lane_active;
  logic               lane_included;

  assign lane_taps     = sel_i ? taps_i[TapsW+:TapsW] : taps_i[0+:TapsW];
  assign lane_phase    = sel_i ? tau_phase_i[PhaseW+:PhaseW] : tau_phase_i[0+:PhaseW];
  assign lane_weight   = weight_q[sel_i];
  assign lane_active   = used_q[sel_i] && lane_enable_i[sel_i] && (n_i >= start_q[sel_i]);
  assign lane_included = lane_active && !excluded_i;

  // Flag pipeline
  logic active_q  [Latency];
  logic included_q[Latency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < Latency; stage++) begin
        active_q[stage]   <= 1'b0;
        included_q[stage] <= 1'b0;
      end
    end else begin
      active_q[0]   <= lane_active;
      included_q[0] <= lane_included;
      for (int stage = 1; stage < Latency; stage++) begin
        active_q[stage]   <= active_q[stage-1];
        included_q[stage] <= included_q[stage-1];
      end
    end
  end

  // Coefficient and tap select
  logic signed [  CoefW-1:0] coef_q       [NumTaps];
  logic signed [SampleW-1:0] tap_q        [NumTaps];
  logic        [WeightW-1:0] weight_pipe_q[      4];

  always_ff @(posedge clk_i) begin
    for (int tap = 0; tap < NumTaps; tap++) begin
      coef_q[tap] <= coef_i[(NumTaps*lane_phase+tap)*CoefW+:CoefW];
      tap_q[tap]  <= lane_taps[tap*SampleW+:SampleW];
    end
    weight_pipe_q[0] <= lane_weight;
    for (int stage = 1; stage < 4; stage++) begin
      weight_pipe_q[stage] <= weight_pipe_q[stage-1];
    end
  end

  // Tap products
  logic signed [ProductW-1:0] product_q[NumTaps];

  always_ff @(posedge clk_i) begin
    for (int tap = 0; tap < NumTaps; tap++) begin
      product_q[tap] <= coef_q[tap] * tap_q[tap];
    end
  end

  // Pair sums
  logic signed [PairSumW-1:0] pair_sum_q[2];

  always_ff @(posedge clk_i) begin
    pair_sum_q[0] <= PairSumW'(product_q[0]) + PairSumW'(product_q[1]);
    pair_sum_q[1] <= PairSumW'(product_q[2]) + PairSumW'(product_q[3]);
  end

  // Round and saturate
  logic signed [    AccW-1:0] acc;
  logic signed [ShiftedW-1:0] acc_shifted;
  logic signed [ InterpW-1:0] interp_q;
  logic                       interp_sat_q;
  logic                       sat_pipe_q;

  assign acc         = AccW'(pair_sum_q[0]) + AccW'(pair_sum_q[1]) + AccRound;
  assign acc_shifted = ShiftedW'(acc >>> CoefFrac);

  always_ff @(posedge clk_i) begin
    if (acc_shifted > InterpMax) begin
      interp_q     <= InterpMax[InterpW-1:0];
      interp_sat_q <= 1'b1;
    end else if (acc_shifted < InterpMin) begin
      interp_q     <= InterpMin[InterpW-1:0];
      interp_sat_q <= 1'b1;
    end else begin
      interp_q     <= InterpW'(acc_shifted);
      interp_sat_q <= 1'b0;
    end
  end

  // Apodization
  logic signed [   ApodW-1:0] apod_q;
  logic signed [   ApodW-1:0] apod_rounded;
  logic signed [ContribW-1:0] contrib_q;
  logic                       sat_q;

  always_ff @(posedge clk_i) begin
    apod_q <= interp_q * $signed({1'b0, weight_pipe_q[3]});
  end

  assign apod_rounded = (apod_q + ApodRound) >>> ApodShift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_pipe_q <= 1'b0;
      sat_q      <= 1'b0;
    end else begin
      sat_pipe_q <= interp_sat_q && included_q[3];
      sat_q      <= sat_pipe_q;
    end
  end

  always_ff @(posedge clk_i) begin
    contrib_q <= included_q[4] ? ContribW'(apod_rounded) : '0;
  end

  assign contrib_o  = contrib_q;
  assign active_o   = active_q[Latency-1];
  assign included_o = included_q[Latency-1];
  assign sat_o      = sat_q;

  // Assertions
  // The disable clause samples rst_ni, which lint reports as a mixed
  // synchronous and asynchronous use.
  /* verilator lint_off SYNCASYNCNET */
  `NBF_ASSERT(IncludedIsActive, included_o |-> active_o)
  `NBF_ASSERT(SatOnlyIncluded, sat_o |-> included_o)
  `NBF_ASSERT(ZeroUnlessIncluded, !included_o |-> contrib_o == '0)
  `NBF_ASSERT(ContribFits, included_q[4] |-> apod_rounded == ApodW'(ContribW'(apod_rounded)))
  /* verilator lint_on SYNCASYNCNET */

endmodule
