// Line control token delayed to match a datapath latency
module nbf_token_delay #(
    parameter int unsigned LATENCY      = 2,
    parameter type         token_type_t = logic
) (
    input  logic        clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion macro samples the reset synchronously in disable iff
    input  logic        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic        strobe_i,
    input  token_type_t tok_i,
    output logic        strobe_o,
    output token_type_t tok_o
);

  `include "nbf_assert.svh"

  localparam int unsigned TokenStages = (LATENCY + 1) / 2;

  // The strobe comes at most once every two cycles, so each token register moves
  // its token on every second cycle and half as many registers as strobe stages
  // cover the latency. A strobe in two successive cycles would overwrite a token
  // before it moves on.
  logic strobe_q[LATENCY];
  token_type_t token_q[TokenStages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < LATENCY; stage++) begin
        strobe_q[stage] <= 1'b0;
      end
      for (int stage = 0; stage < TokenStages; stage++) begin
        token_q[stage] <= '0;
      end
    end else begin
      strobe_q[0] <= strobe_i;
      for (int stage = 1; stage < LATENCY; stage++) begin
        strobe_q[stage] <= strobe_q[stage-1];
      end
      if (strobe_i) begin
        token_q[0] <= tok_i;
      end
      for (int stage = 1; stage < TokenStages; stage++) begin
        if (strobe_q[2*stage-1]) begin
          token_q[stage] <= token_q[stage-1];
        end
      end
    end
  end

  assign strobe_o = strobe_q[LATENCY-1];
  assign tok_o    = token_q[TokenStages-1];

  `NBF_ASSERT(StrobeSpacing, strobe_i |=> !strobe_i)

endmodule
