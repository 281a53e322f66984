// SG13G2 SRAM macros for gate-level simulation, built on the wrapper models
//
// The netlist instantiates the PDK macros by name, so each one is modelled
// here by the behavioral branch of nbf_sram_1p or nbf_sram_2p. BIST ports and
// the bit mask are tied off in the wrappers and are not modelled.

`define NBF_SRAM_1P_MODEL(name, depth, width) \
module name ( \
    input  logic                     A_CLK, \
    input  logic                     A_MEN, \
    input  logic                     A_WEN, \
    input  logic                     A_REN, \
    input  logic [$clog2(depth)-1:0] A_ADDR, \
    input  logic [        width-1:0] A_DIN, \
    input  logic                     A_DLY, \
    output logic [        width-1:0] A_DOUT, \
    input  logic [        width-1:0] A_BM, \
    input  logic                     A_BIST_CLK, \
    input  logic                     A_BIST_EN, \
    input  logic                     A_BIST_MEN, \
    input  logic                     A_BIST_WEN, \
    input  logic                     A_BIST_REN, \
    input  logic [$clog2(depth)-1:0] A_BIST_ADDR, \
    input  logic [        width-1:0] A_BIST_DIN, \
    input  logic [        width-1:0] A_BIST_BM \
); \
  nbf_sram_1p #( \
      .DEPTH(depth), \
      .WIDTH(width) \
  ) u_model ( \
      .clk_i  (A_CLK), \
      .en_i   (A_MEN & (A_WEN | A_REN)), \
      .we_i   (A_WEN), \
      .addr_i (A_ADDR), \
      .wdata_i(A_DIN), \
      .rdata_o(A_DOUT) \
  ); \
endmodule

/* verilator lint_off UNUSEDSIGNAL */
`NBF_SRAM_1P_MODEL(RM_IHPSG13_1P_1024x64_c2_bm_bist, 1024, 64)
`NBF_SRAM_1P_MODEL(RM_IHPSG13_1P_1024x16_c2_bm_bist, 1024, 16)
`NBF_SRAM_1P_MODEL(RM_IHPSG13_1P_256x64_c2_bm_bist, 256, 64)

module RM_IHPSG13_2P_256x32_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 7:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic [31:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 7:0] A_BIST_ADDR,
    input  logic [31:0] A_BIST_DIN,
    input  logic [31:0] A_BIST_BM,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 7:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT,
    input  logic [31:0] B_BM,
    input  logic        B_BIST_CLK,
    input  logic        B_BIST_EN,
    input  logic        B_BIST_MEN,
    input  logic        B_BIST_WEN,
    input  logic        B_BIST_REN,
    input  logic [ 7:0] B_BIST_ADDR,
    input  logic [31:0] B_BIST_DIN,
    input  logic [31:0] B_BIST_BM
);

  // Both ports share one clock in the wrapper, so the A clock drives the model
  nbf_sram_2p #(
      .DEPTH(256),
      .WIDTH(32)
  ) u_model (
      .clk_i    (A_CLK),
      .rst_ni   (1'b1),
      .a_en_i   (A_MEN & (A_WEN | A_REN)),
      .a_we_i   (A_WEN),
      .a_addr_i (A_ADDR),
      .a_wdata_i(A_DIN),
      .a_rdata_o(A_DOUT),
      .b_en_i   (B_MEN & (B_WEN | B_REN)),
      .b_we_i   (B_WEN),
      .b_addr_i (B_ADDR),
      .b_wdata_i(B_DIN),
      .b_rdata_o(B_DOUT)
  );

endmodule
/* verilator lint_on UNUSEDSIGNAL */
