// Delay accumulator of one lane
module nbf_delay_lane
  import nbf_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic             write_i,
    input  logic [ TauW-1:0] tau0_i,
    input  logic [UnitW-1:0] unit_i,
    input  logic             dir_i,
    input  logic             activate_i,
    input  logic             evaluate_i,
    input  logic             update_i,
    input  logic             advance_i,
    input  logic [CodeW-1:0] code_i,
    output logic [ TauW-1:0] tau_o,
    output logic [StepW-1:0] step_o,
    output logic             clamp_o
);

  `include "nbf_assert.svh"

  localparam int unsigned MagW = UnitW + 1;
  localparam int unsigned IndexW = TauW - PhaseW;
  localparam logic [TauW-1:0] TauLimit = TauW'(TauMax);
  localparam logic [IndexW-1:0] IndexTop = TauLimit[TauW-1:PhaseW];

  // The top clamp compares the sample index only, which needs all phase bits
  // of TAU_MAX set
  if (TauLimit[PhaseW-1:0] != '1) begin : g_tau_max_check
    $error("TauMax must end in phase 15");
  end

  // Next-line set
  logic               next_used_d;
  logic               next_used_q;
  logic  [  TauW-1:0] next_tau0_q;
  logic  [ UnitW-1:0] next_unit_q;
  logic               next_dir_q;

  // Active set
  logic               used_q;
  logic  [ UnitW-1:0] unit_q;
  logic               dir_q;

  // Accumulator
  code_e              code;
  logic  [  MagW-1:0] magnitude;
  logic  [IndexW-1:0] index;
  logic  [IndexW-1:0] index_up;
  logic  [IndexW-1:0] index_down;
  logic               at_bottom;
  logic               at_top;
  logic  [  PhaseW:0] fraction;
  logic               carry;
  logic               under;
  logic               over;
  logic  [  TauW-1:0] limited;
  logic               apply;
  logic  [  TauW-1:0] tau_d;
  logic  [  TauW-1:0] tau_q;
  logic  [  TauW-1:0] tau_next_d;
  logic  [  TauW-1:0] tau_next_q;
  logic               clamp_d;
  logic               clamp_q;

  // Parameter writes
  always_comb begin
    next_used_d = next_used_q;
    if (clear_i) begin
      next_used_d = 1'b0;
    end
    if (write_i) begin
      next_used_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_used_q <= 1'b0;
      used_q      <= 1'b0;
    end else begin
      next_used_q <= next_used_d;
      if (activate_i) begin
        used_q <= next_used_q;
      end
    end
  end

  // Parameters are only read through the used flags, so they carry no reset
  always_ff @(posedge clk_i) begin
    if (write_i) begin
      next_tau0_q <= tau0_i;
      next_unit_q <= unit_i;
      next_dir_q  <= dir_i;
    end
    if (activate_i) begin
      unit_q <= next_unit_q;
      dir_q  <= next_dir_q;
    end
  end

  // Step size
  assign code = code_e'(code_i);

  always_comb begin
    unique case (code)
      CodeStep1: magnitude = {1'b0, unit_q};
      CodeStep2: magnitude = {unit_q, 1'b0};
      default:   magnitude = '0;
    endcase
  end

  // Add and clamp
  // A step is at most 8 sixteenths, so we add it into the phase nibble only and
  // pick the sample index, its increment or its decrement by the carry. The
  // index arithmetic then runs in parallel with the step decode.
  assign index      = tau_q[TauW-1:PhaseW];
  assign index_up   = index + IndexW'(1);
  assign index_down = index - IndexW'(1);
  assign at_bottom  = index == '0;
  assign at_top     = index == IndexTop;

  always_comb begin
    if (dir_q) begin
      fraction = {1'b0, tau_q[PhaseW-1:0]} - (PhaseW + 1)'(magnitude);
    end else begin
      fraction = {1'b0, tau_q[PhaseW-1:0]} + (PhaseW + 1)'(magnitude);
    end
    carry = fraction[PhaseW];
    under = dir_q & carry & at_bottom;
    over  = !dir_q & carry & at_top;
    if (under) begin
      limited = '0;
    end else if (over) begin
      limited = TauLimit;
    end else if (!carry) begin
      limited = {index, fraction[PhaseW-1:0]};
    end else if (dir_q) begin
      limited = {index_down, fraction[PhaseW-1:0]};
    end else begin
      limited = {index_up, fraction[PhaseW-1:0]};
    end
  end

  assign apply      = update_i & used_q;
  assign tau_next_d = apply ? limited : tau_q;
  assign clamp_d    = apply & (under | over);

  always_comb begin
    tau_d = tau_q;
    if (activate_i) begin
      tau_d = next_used_q ? next_tau0_q : '0;
    end else if (advance_i) begin
      tau_d = tau_next_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tau_q      <= '0;
      tau_next_q <= '0;
      clamp_q    <= 1'b0;
    end else begin
      tau_q <= tau_d;
      if (evaluate_i) begin
        tau_next_q <= tau_next_d;
        clamp_q    <= clamp_d;
      end
    end
  end

  // Step from the sample index bits
  // The two delays differ by less than one sample, so the low two bits of
  // floor(tau / 16) are enough and the borrow wraps correctly.
  assign step_o  = tau_next_q[PhaseW+:StepW] - tau_q[PhaseW+:StepW] + StepW'(1);
  assign tau_o   = tau_q;
  assign clamp_o = clamp_q;

  // Checks
  // The disable clause samples rst_ni, which lint reports as a mixed
  // synchronous and asynchronous use.
  /* verilator lint_off SYNCASYNCNET */
  `NBF_ASSERT(TauInRange, used_q |-> tau_q <= TauLimit)
  `NBF_ASSERT(StepInRange, advance_i |-> step_o <= StepW'(2))
  `NBF_ASSERT(CodeValid, apply |-> code != CodeInvalid)
  `NBF_ASSERT(ActivateNotAdvance, !(activate_i && advance_i))
  /* verilator lint_on SYNCASYNCNET */

endmodule
