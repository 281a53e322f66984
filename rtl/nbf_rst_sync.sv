// Reset synchronizer
//
// Two flops take rst_ni on the clock, so the reset both asserts and releases on
// the second edge after rst_ni changes, and the units behind it go into reset
// together right after one edge while a neighbour keeps running. The clock must
// run while rst_ni is low. ASYNC_ASSERT clears both flops at once from rst_ni
// instead, for outputs that must go low without a clock, and then only the
// release is synchronized.
module nbf_rst_sync #(
    parameter logic ASYNC_ASSERT = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  `include "nbf_assert.svh"

  // Every unit gates its assertions with this reset, which lint counts as a
  // synchronous use of the synchronizer flops.
  /* verilator lint_off SYNCASYNCNET */
  logic [1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  if (ASYNC_ASSERT) begin : g_async_assert
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sync_q <= '0;
      end else begin
        sync_q <= {sync_q[0], 1'b1};
      end
    end

    assign rst_no = sync_q[1];
  end else begin : g_sync_assert
    always_ff @(posedge clk_i) begin
      sync_q <= {sync_q[0], rst_ni};
    end

    // Simulation starts the flops at random values, and silicon is undefined
    // too until the flops have taken rst_ni twice. We hold the output low until
    // then, so that no unit runs its assertions on random state.
`ifdef SYNTHESIS
    assign rst_no = sync_q[1];
`else
    logic [1:0] filled_q;
    initial filled_q = '0;
    always @(posedge clk_i) filled_q <= {filled_q[0], 1'b1};
    assign rst_no = sync_q[1] & filled_q[1];
`endif
  end

  // Release on the second edge after rst_ni rises, never earlier or later.
  // The checks sample rst_ni on the clock on purpose, to time the release.
  /* verilator lint_off SYNCASYNCNET */
  `NBF_ASSERT(NoEarlyRelease, !rst_ni ##1 rst_ni [* 2] |-> !rst_no, clk_i, 1'b1)
  `NBF_ASSERT(NoLateRelease, !rst_ni ##1 rst_ni [* 3] |-> rst_no, clk_i, 1'b1)
  if (ASYNC_ASSERT) begin : g_async_checks
    `NBF_ASSERT(HeldWhileInReset, !rst_ni |=> !rst_no, clk_i, 1'b1)
  end else begin : g_sync_checks
    // Assertion on the second edge after rst_ni falls as well
    `NBF_ASSERT(NoEarlyAssertion, rst_ni [* 2] ##1 !rst_ni |-> rst_no ##1 rst_no, clk_i, 1'b1)
    `NBF_ASSERT(NoLateAssertion, !rst_ni |-> ##2 !rst_no, clk_i, 1'b1)
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
