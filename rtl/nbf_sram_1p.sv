// Single-port SRAM wrapper, read data in the cycle after the access
module nbf_sram_1p #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

`ifdef NBF_SRAM_MACRO

  localparam int unsigned AddrW = $clog2(DEPTH);

  // A_DLY must be tied high. Reads are disabled during a write, so rdata_o
  // keeps the last read word like the behavioral model does.
  if (DEPTH == 1024 && WIDTH == 64) begin : g_1024x64
    RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (en_i),
        .A_WEN      (we_i),
        .A_REN      (~we_i),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       ({WIDTH{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR({AddrW{1'b0}}),
        .A_BIST_DIN ({WIDTH{1'b0}}),
        .A_BIST_BM  ({WIDTH{1'b0}})
    );
  end else if (DEPTH == 1024 && WIDTH == 16) begin : g_1024x16
    RM_IHPSG13_1P_1024x16_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (en_i),
        .A_WEN      (we_i),
        .A_REN      (~we_i),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       ({WIDTH{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR({AddrW{1'b0}}),
        .A_BIST_DIN ({WIDTH{1'b0}}),
        .A_BIST_BM  ({WIDTH{1'b0}})
    );
  end else if (DEPTH == 256 && WIDTH == 64) begin : g_256x64
    RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (en_i),
        .A_WEN      (we_i),
        .A_REN      (~we_i),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       ({WIDTH{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR({AddrW{1'b0}}),
        .A_BIST_DIN ({WIDTH{1'b0}}),
        .A_BIST_BM  ({WIDTH{1'b0}})
    );
  end else if (DEPTH == 512 && WIDTH == 64) begin : g_512x64
    RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (en_i),
        .A_WEN      (we_i),
        .A_REN      (~we_i),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (rdata_o),
        .A_BM       ({WIDTH{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR({AddrW{1'b0}}),
        .A_BIST_DIN ({WIDTH{1'b0}}),
        .A_BIST_BM  ({WIDTH{1'b0}})
    );
  end else begin : g_no_macro
    $fatal(1, "nbf_sram_1p: no SG13G2 macro for %0d x %0d", DEPTH, WIDTH);
  end

`else

  // Behavioral model
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (we_i) begin
        mem[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem[addr_i];
      end
    end
  end

`endif

  // Checks
  `include "nbf_assert.svh"

  `NBF_ASSERT_KNOWN(EnableKnown, en_i, clk_i, 1'b1)
  `NBF_ASSERT(AccessKnown, en_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)
  `NBF_ASSERT(AddrInRange, en_i |-> 32'(addr_i) < DEPTH, clk_i, 1'b1)

endmodule
