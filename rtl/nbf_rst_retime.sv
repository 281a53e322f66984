// Reset retiming stage at the entry of a unit
// Every unit takes the synchronized reset of the top through one flop of its
// own, which asserts and releases on the clock edge after its input changes.
// All units change on the same edge, the third after rst_ni of the top changes,
// and each unit's recovery paths start at a flop beside it, so the layout can
// build a local reset tree instead of driving the unit's flops from the
// synchronizer across the die. ASYNC_ASSERT clears the flop at once from its
// input instead, behind a synchronizer of the same kind.
module nbf_rst_retime #(
    parameter logic ASYNC_ASSERT = 1'b0
) (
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

  if (ASYNC_ASSERT) begin : g_async_assert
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
  end else begin : g_sync_assert
    (* keep *)
    always_ff @(posedge clk_i) begin
      rst_q <= rst_ni;
    end

    // Simulation starts the flop at a random value, so we hold the output low
    // until the flop has taken its input once
`ifdef SYNTHESIS
    assign rst_no = rst_q;
`else
    logic filled_q;
    initial filled_q = 1'b0;
    always @(posedge clk_i) filled_q <= 1'b1;
    assign rst_no = rst_q & filled_q;
`endif
  end

  // Release on the first edge after rst_ni rises, never earlier or later.
  // The checks sample rst_ni on the clock on purpose, to time the release.
  /* verilator lint_off SYNCASYNCNET */
  `NBF_ASSERT(NoEarlyRelease, !rst_ni ##1 rst_ni |-> !rst_no, clk_i, 1'b1)
  `NBF_ASSERT(NoLateRelease, !rst_ni ##1 rst_ni [* 2] |-> rst_no, clk_i, 1'b1)
  `NBF_ASSERT(HeldWhileInReset, !rst_ni |=> !rst_no, clk_i, 1'b1)
  if (!ASYNC_ASSERT) begin : g_sync_checks
    `NBF_ASSERT(NoEarlyAssertion, rst_ni |=> rst_no, clk_i, 1'b1)
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
