// Sequential restoring divider of the line framer
//
// We do two compare-subtract steps per cycle, so a 17-bit dividend takes nine
// cycles of steps and done_o comes ten cycles after start_i. A start while a
// division runs abandons it. The results hold until the next start.
module nbf_flow_remainder #(
    parameter int unsigned DIVIDEND_W = 17,
    parameter int unsigned DIVISOR_W  = 13
) (
    input logic clk_i,
    // Lint counts disable iff in the assertion macros as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic                  start_i,
    input  logic [DIVIDEND_W-1:0] dividend_i,
    input  logic [ DIVISOR_W-1:0] divisor_i,
    output logic                  busy_o,
    output logic                  done_o,
    output logic [DIVIDEND_W-1:0] quotient_o,
    output logic [ DIVISOR_W-1:0] remainder_o
);

  `include "nbf_assert.svh"

  localparam int unsigned StepsPerCycle = 2;
  localparam int unsigned Cycles = (DIVIDEND_W + StepsPerCycle - 1) / StepsPerCycle;
  localparam int unsigned Steps = Cycles * StepsPerCycle;
  localparam int unsigned CountW = $clog2(Cycles + 1);

  // The shift register starts with the dividend and ends with the quotient,
  // one dividend bit leaving at the top for every quotient bit entering below
  logic [    Steps-1:0] shift_q;
  logic [    Steps-1:0] shift_d;
  logic [DIVISOR_W-1:0] rem_q;
  logic [DIVISOR_W-1:0] rem_d;
  logic [DIVISOR_W-1:0] divisor_q;
  logic [   CountW-1:0] count_q;
  logic                 busy_q;
  logic                 done_q;

  // Two steps
  always_comb begin
    logic [DIVISOR_W:0] trial;
    shift_d = shift_q;
    rem_d   = rem_q;
    for (int step = 0; step < StepsPerCycle; step++) begin
      trial = {rem_d, shift_d[Steps-1]};
      if (trial >= {1'b0, divisor_q}) begin
        trial   = trial - {1'b0, divisor_q};
        shift_d = {shift_d[Steps-2:0], 1'b1};
      end else begin
        shift_d = {shift_d[Steps-2:0], 1'b0};
      end
      rem_d = trial[DIVISOR_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q <= '0;
      rem_q <= '0;
      divisor_q <= '0;
      count_q <= '0;
      busy_q <= 1'b0;
      done_q <= 1'b0;
    end else if (start_i) begin
      shift_q <= Steps'(dividend_i);
      rem_q <= '0;
      divisor_q <= divisor_i;
      count_q <= CountW'(Cycles);
      busy_q <= 1'b1;
      done_q <= 1'b0;
    end else if (busy_q) begin
      shift_q <= shift_d;
      rem_q   <= rem_d;
      count_q <= count_q - 1'b1;
      busy_q  <= count_q != CountW'(1);
      done_q  <= count_q == CountW'(1);
    end else begin
      done_q <= 1'b0;
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;
  assign quotient_o = shift_q[DIVIDEND_W-1:0];
  assign remainder_o = rem_q;

  `NBF_ASSERT(DivisorNonZero, start_i |-> divisor_i != '0)
  `NBF_ASSERT(RemainderBelowDivisor, busy_q |-> rem_q < divisor_q)
  `NBF_ASSERT(DoneAfterBusy, done_q |-> !busy_q)

endmodule
