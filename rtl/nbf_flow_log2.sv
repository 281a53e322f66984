// Unsigned 8.8 log2 from the leading one and a 64-entry fraction table
module nbf_flow_log2
  import nbf_flow_pkg::*;
#(
    parameter int unsigned WIDTH = 43
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion macro samples the reset synchronously in disable iff
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Result two cycles after the value
    input logic [WIDTH-1:0] value_i,
    output logic [FlowLogW-1:0] log_o
);

  `include "nbf_assert.svh"

  localparam int unsigned FracW = FlowLogFracBits;
  localparam int unsigned IntW = FlowLogW - 8;
  localparam int unsigned LeadW = $clog2(WIDTH);

  // Leading one and the six bits below it, zeros shifted in under a short value
  logic [LeadW-1:0] lead;
  logic [FracW-1:0] frac;
  logic             nonzero_q;
  logic [LeadW-1:0] lead_q;
  logic [FracW-1:0] frac_q;

  always_comb begin
    lead = '0;
    for (int k = 0; k < WIDTH; k++) begin
      if (value_i[k]) begin
        lead = LeadW'(k);
      end
    end
  end

  assign frac = FracW'({value_i, FracW'(0)} >> lead);

  always_ff @(posedge clk_i) begin
    nonzero_q <= value_i != '0;
    lead_q <= lead;
    frac_q <= frac;
  end

  // The table stays below 256, so the integer part is just placed above it
  always_ff @(posedge clk_i) begin
    log_o <= nonzero_q ? {IntW'(lead_q), FlowLogFrac[frac_q]} : '0;
  end

  if (WIDTH < FracW + 1 || WIDTH > (1 << IntW)) begin : g_width_check
    $error("nbf_flow_log2: WIDTH %0d out of range", WIDTH);
  end

  `NBF_ASSERT(IntegerInRange, 32'(log_o[FlowLogW-1:8]) < WIDTH)

endmodule
