// Reset release synchronizer
module nbf_rst_sync (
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

  // Release on the second edge after rst_ni rises, never earlier or later.
  // The checks sample rst_ni on the clock on purpose, to time the release.
  /* verilator lint_off SYNCASYNCNET */
  `NBF_ASSERT(NoEarlyRelease, !rst_ni ##1 rst_ni [* 2] |-> !rst_no, clk_i, 1'b1)
  `NBF_ASSERT(NoLateRelease, !rst_ni ##1 rst_ni [* 3] |-> rst_no, clk_i, 1'b1)
  `NBF_ASSERT(HeldWhileInReset, !rst_ni |=> !rst_no, clk_i, 1'b1)
  /* verilator lint_on SYNCASYNCNET */

endmodule
