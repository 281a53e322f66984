// Pipelined adder tree, registered after every second level and at the root
`include "nbf_assert.svh"

module nbf_sum_tree
  import nbf_pkg::*;
#(
    parameter  int unsigned NIN     = 64,
    parameter  int unsigned IW      = ContribW,
    parameter  int unsigned LATENCY = 3,
    localparam int unsigned OW      = IW + $clog2(NIN)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic        [NIN*IW-1:0] data_i,
    output logic signed [    OW-1:0] sum_o
);

  localparam int unsigned Levels = $clog2(NIN);
  localparam int unsigned Leaves = 1 << Levels;

  if (NIN < 2 || LATENCY != (Levels + 1) / 2) begin : gen_check
    $error("nbf_sum_tree needs NIN >= 2 and LATENCY = %0d", (Levels + 1) / 2);
  end

  // Levels, leaves padded with zeros
  for (genvar level = 0; level <= Levels; level++) begin : gen_level
    localparam int unsigned Nodes = Leaves >> level;
    localparam int unsigned NodeW = IW + level;

    logic signed [NodeW-1:0] node[Nodes];

    if (level == 0) begin : gen_leaves
      for (genvar i = 0; i < Nodes; i++) begin : gen_leaf
        if (i < NIN) begin : gen_input
          assign node[i] = data_i[i*IW+:IW];
        end else begin : gen_pad
          assign node[i] = '0;
        end
      end
    end else begin : gen_adders
      logic signed [NodeW-1:0] sum[Nodes];

      for (genvar i = 0; i < Nodes; i++) begin : gen_adder
        assign sum[i] = NodeW'(gen_level[level-1].node[2*i]) +
                        NodeW'(gen_level[level-1].node[2*i+1]);
      end

      if (level % 2 == 0 || level == Levels) begin : gen_register
        always_ff @(posedge clk_i) begin
          node <= sum;
        end
      end else begin : gen_wire
        assign node = sum;
      end
    end
  end

  assign sum_o = gen_level[Levels].node[0];

  // Assertions
`ifndef SYNTHESIS
  logic signed [OW-1:0] reference;

  always_comb begin
    reference = '0;
    for (int i = 0; i < NIN; i++) begin
      reference = reference + OW'($signed(data_i[i*IW+:IW]));
    end
  end

  // The disable clause samples rst_ni, which lint reports as a mixed
  // synchronous and asynchronous use.
  /* verilator lint_off SYNCASYNCNET */
  `NBF_ASSERT(SumMatchesInputs, $past(rst_ni, LATENCY) |-> sum_o == $past(reference, LATENCY))
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
