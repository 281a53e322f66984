// Reset retiming stage at the entry of a unit
// Every unit takes the synchronized reset of the top through one flop of its
// own, asserted asynchronously and released on the clock edge after its input
// releases. All units release on the same edge, the third after rst_ni of the
// top rises, and each unit's recovery paths start at a flop beside it, so the
// layout can build a local reset tree instead of driving the unit's flops from
// the synchronizer across the die.
module nbf_rst_retime (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  `include "nbf_assert.svh"

  // One flop per unit. Synthesis must not merge the copies of the units into
  // one, or the reset would again fan out from a single flop.
  /* verilator lint_off SYNCASYNCNET */
  (* keep *) logic rst_q;
  /* verilator lint_on SYNCASYNCNET */

  // The attribute on the net alone does not stop a flattened netlist from
  // sharing one flop, so the process carries it too.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_q <= 1'b0;
    end else begin
      rst_q <= 1'b1;
    end
  end

  // A simulator starts the flop at a random value and models its reset on the
  // falling edge only, so when rst_ni is already low at time 0 the flop would
  // stay released until the first clock edge. The silicon flop is held while
  // rst_ni is low, which the gate restores for simulation. Synthesis takes the
  // flop alone, so rst_ni reaches nothing but its reset pin.
`ifdef SYNTHESIS
  assign rst_no = rst_q;
`else
  /* verilator lint_off SYNCASYNCNET */
  assign rst_no = rst_q & rst_ni;
  /* verilator lint_on SYNCASYNCNET */
`endif

  // Release on the first edge after rst_ni rises, never earlier or later.
  // The checks sample rst_ni on the clock on purpose, to time the release.
  /* verilator lint_off SYNCASYNCNET */
  `NBF_ASSERT(NoEarlyRelease, !rst_ni ##1 rst_ni |-> !rst_no, clk_i, 1'b1)
  `NBF_ASSERT(NoLateRelease, !rst_ni ##1 rst_ni [* 2] |-> rst_no, clk_i, 1'b1)
  `NBF_ASSERT(HeldWhileInReset, !rst_ni |=> !rst_no, clk_i, 1'b1)
  /* verilator lint_on SYNCASYNCNET */

endmodule
