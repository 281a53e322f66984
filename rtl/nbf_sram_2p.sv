// Two-port SRAM wrapper, behavioral model or SG13G2 macro
module nbf_sram_2p
  import nbf_pkg::*;
#(
    parameter  int unsigned DEPTH = 256,
    parameter  int unsigned WIDTH = 32,
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             a_en_i,
    input  logic             a_we_i,
    input  logic [AddrW-1:0] a_addr_i,
    input  logic [WIDTH-1:0] a_wdata_i,
    output logic [WIDTH-1:0] a_rdata_o,

    input  logic             b_en_i,
    input  logic             b_we_i,
    input  logic [AddrW-1:0] b_addr_i,
    input  logic [WIDTH-1:0] b_wdata_i,
    output logic [WIDTH-1:0] b_rdata_o
);

  `include "nbf_assert.svh"

  logic a_write;
  logic b_write;
  logic same_addr;

  assign a_write   = a_en_i & a_we_i;
  assign b_write   = b_en_i & b_we_i;
  assign same_addr = a_addr_i == b_addr_i;

`ifdef NBF_SRAM_MACRO

  // The datasheet requires DLY tied high. BIST is tied off, and every write
  // covers the whole word.
  if (DEPTH == 256 && WIDTH == 32) begin : g_macro
    RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (a_en_i),
        .A_WEN      (a_write),
        .A_REN      (a_en_i & ~a_we_i),
        .A_ADDR     (a_addr_i),
        .A_DIN      (a_wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (a_rdata_o),
        .A_BM       ({WIDTH{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0),
        .B_CLK      (clk_i),
        .B_MEN      (b_en_i),
        .B_WEN      (b_write),
        .B_REN      (b_en_i & ~b_we_i),
        .B_ADDR     (b_addr_i),
        .B_DIN      (b_wdata_i),
        .B_DLY      (1'b1),
        .B_DOUT     (b_rdata_o),
        .B_BM       ({WIDTH{1'b1}}),
        .B_BIST_CLK (1'b0),
        .B_BIST_EN  (1'b0),
        .B_BIST_MEN (1'b0),
        .B_BIST_WEN (1'b0),
        .B_BIST_REN (1'b0),
        .B_BIST_ADDR('0),
        .B_BIST_DIN ('0),
        .B_BIST_BM  ('0)
    );
  end else begin : g_no_macro
    $fatal(1, "nbf_sram_2p: no SG13G2 macro for DEPTH %0d x WIDTH %0d", DEPTH, WIDTH);
  end

`else

  logic [WIDTH-1:0] mem[DEPTH];

  // Array writes
  always_ff @(posedge clk_i) begin
    if (a_write) begin
      mem[a_addr_i] <= a_wdata_i;
    end
    if (b_write) begin
      mem[b_addr_i] <= b_wdata_i;
    end
  end

  // Read data, undefined after a write as on the macro
  always_ff @(posedge clk_i) begin
    if (a_en_i) begin
      a_rdata_o <= a_we_i ? 'x : mem[a_addr_i];
    end
    if (b_en_i) begin
      b_rdata_o <= b_we_i ? 'x : mem[b_addr_i];
    end
  end

`endif

  // Port conflicts
  `NBF_ASSERT(A_NoReadWriteCollision, a_en_i && b_en_i && (a_we_i != b_we_i) |-> !same_addr)
  `NBF_ASSERT(A_NoWriteWriteCollision, a_write && b_write |-> !same_addr)
  `NBF_ASSERT_KNOWN(A_PortAEnableKnown, a_en_i)
  `NBF_ASSERT_KNOWN(A_PortBEnableKnown, b_en_i)
  `NBF_ASSERT(A_PortAAccessKnown, a_en_i |-> !$isunknown({a_we_i, a_addr_i}))
  `NBF_ASSERT(A_PortBAccessKnown, b_en_i |-> !$isunknown({b_we_i, b_addr_i}))

endmodule
