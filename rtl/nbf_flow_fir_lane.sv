// One beam lane of the decimation filter
//
// The eight multipliers take the lane's I sample in the first cycle of a slot
// and its Q sample in the second, and one set of adders adds their products to
// the I or the Q chain of accumulators. A chain shifts down by one when a
// block of D samples is complete, so accumulator j always collects the output
// that multiplier j feeds, and accumulator 0 leaves as the finished output.
module nbf_flow_fir_lane
  import nbf_flow_pkg::*;
(
    input logic clk_i,
    // Lint counts disable iff in the assertion macros as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Coefficients of the slot, shared by the lanes
    input logic [FlowAccsInFlight-1:0][FlowCoefW-1:0] coef_i,

    // Sample in, then the I and Q products
    input logic     load_i,
    input flow_iq_t sample_i,
    input logic     multiply_i,
    input logic     second_i,

    // Accumulator chains
    input logic       clear_i,
    input logic       add_i,
    input logic       shift_i,
    input logic       component_i,
    input logic       finish_i,
    input logic       tail_i,
    input logic [1:0] tail_index_i,
    input logic       tail_shift_i,

    // Rounding and output
    input  logic     hold_i,
    input  logic     out_i,
    output flow_iq_t sample_o,
    output logic     sat_o
);

  `include "nbf_assert.svh"

  localparam int unsigned Taps = FlowAccsInFlight;
  localparam int unsigned ProductW = FlowCoefW + FlowSampleW;
  localparam int unsigned AccW = FlowDecAccW;
  localparam int unsigned RoundW = AccW - FlowDecShift;

  localparam logic signed [AccW-1:0] Half = AccW'(1 << (FlowDecShift - 1));
  localparam logic signed [RoundW-1:0] SampleMax = RoundW'((1 << (FlowSampleW - 1)) - 1);
  localparam logic signed [RoundW-1:0] SampleMin = -RoundW'(1 << (FlowSampleW - 1));

  // Multiplier operand, I then Q
  logic signed [FlowSampleW-1:0] operand_q;
  logic signed [FlowSampleW-1:0] quadrature_q;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      operand_q <= sample_i.i;
      quadrature_q <= sample_i.q;
    end else if (second_i) begin
      operand_q <= quadrature_q;
    end
  end

  // Products
  logic signed [ProductW-1:0] product_q[Taps];

  always_ff @(posedge clk_i) begin
    if (multiply_i) begin
      for (int tap = 0; tap < Taps; tap++) begin
        product_q[tap] <= $signed(coef_i[tap]) * operand_q;
      end
    end
  end

  // Accumulate and shift
  logic signed [AccW-1:0] acc_i_q[Taps];
  logic signed [AccW-1:0] acc_q_q[Taps];
  logic signed [AccW-1:0] chain [Taps];
  logic signed [AccW-1:0] sum   [Taps];
  logic signed [AccW-1:0] next  [Taps];

  always_comb begin
    for (int tap = 0; tap < Taps; tap++) begin
      chain[tap] = component_i ? acc_q_q[tap] : acc_i_q[tap];
      sum[tap]   = chain[tap] + AccW'(product_q[tap]);
    end
    for (int tap = 0; tap < Taps - 1; tap++) begin
      next[tap] = shift_i ? sum[tap+1] : sum[tap];
    end
    next[Taps-1] = shift_i ? '0 : sum[Taps-1];
  end

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      for (int tap = 0; tap < Taps; tap++) begin
        acc_i_q[tap] <= '0;
        acc_q_q[tap] <= '0;
      end
    end else if (add_i) begin
      for (int tap = 0; tap < Taps; tap++) begin
        if (component_i) begin
          acc_q_q[tap] <= next[tap];
        end else begin
          acc_i_q[tap] <= next[tap];
        end
      end
    end else if (tail_shift_i) begin
      for (int tap = 0; tap < Taps - 1; tap++) begin
        acc_i_q[tap] <= acc_i_q[tap+1];
        acc_q_q[tap] <= acc_q_q[tap+1];
      end
      acc_i_q[Taps-1] <= '0;
      acc_q_q[Taps-1] <= '0;
    end
  end

  // Finished output, I in one cycle and Q in the next
  logic signed [AccW-1:0] finished_q;

  always_ff @(posedge clk_i) begin
    if (add_i && finish_i) begin
      finished_q <= sum[0];
    end else if (tail_i) begin
      finished_q <= chain[{1'b0, tail_index_i}];
    end
  end

  // Round, then saturate
  logic signed [     RoundW-1:0] rounded_q;
  logic signed [FlowSampleW-1:0] clipped;
  logic                          clip;

  always_ff @(posedge clk_i) begin
    rounded_q <= RoundW'((finished_q + Half) >>> FlowDecShift);
  end

  always_comb begin
    clip = 1'b1;
    if (rounded_q > SampleMax) begin
      clipped = SampleMax[FlowSampleW-1:0];
    end else if (rounded_q < SampleMin) begin
      clipped = SampleMin[FlowSampleW-1:0];
    end else begin
      clipped = rounded_q[FlowSampleW-1:0];
      clip    = 1'b0;
    end
  end

  logic signed [FlowSampleW-1:0] held_i_q;
  logic                          held_clip_q;
  flow_iq_t                      sample_out_q;
  logic                          sat_q;

  always_ff @(posedge clk_i) begin
    if (hold_i) begin
      held_i_q    <= clipped;
      held_clip_q <= clip;
    end
    if (out_i) begin
      sample_out_q.i <= held_i_q;
      sample_out_q.q <= clipped;
      sat_q          <= held_clip_q || clip;
    end
  end

  assign sample_o = sample_out_q;
  assign sat_o = sat_q;

  // The sums of full-scale samples fit the accumulator exactly
  for (genvar tap = 0; tap < Taps; tap++) begin : gen_check
    `NBF_ASSERT(
        AccExact,
        add_i |-> (AccW + 1)'(chain[tap]) + (AccW + 1)'(product_q[tap]) == (AccW + 1)'(sum[tap]))
  end

  // Commands never meet
  `NBF_ASSERT(LoadNotWithSecond, !(load_i && second_i))
  `NBF_ASSERT(AddNotWithTail, !(add_i && (tail_i || tail_shift_i || clear_i)))
  `NBF_ASSERT(FinishOnShift, finish_i |-> add_i && shift_i)
  `NBF_ASSERT(TailShiftAfterQ, tail_shift_i |-> tail_i && component_i)
  `NBF_ASSERT(HoldAfterRound, hold_i |=> out_i)

endmodule
