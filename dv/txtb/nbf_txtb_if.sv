// Port signals of the transmit block with their clocking blocks and protocol checks
`include "nbf_txtb_defs.svh"

interface nbf_tx_if (
    input logic clk
);
  localparam int unsigned NCH = `NBF_TXTB_NCH;

  longint cycle;
  logic rst_n;
  logic block_rst_n;
  logic [2:0] rst_sync;

  // APB4
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // AXI4 read
  logic [31:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arid;
  logic arvalid;
  logic arready;
  logic [63:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rid;
  logic rvalid;
  logic rready;

  // Pulsers, trigger and timing inputs
  logic sync;
  logic inhibit;
  logic sample;
  logic [NCH-1:0] tx_pos;
  logic [NCH-1:0] tx_neg;
  logic [NCH-1:0] tx_clamp;
  logic rx_trig;
  logic rx_skip;

  // The checks of the pulser outputs start at the first edge, because an internal
  // reset flop that starts low never sees the fall of rst_n as an edge in simulation
  bit checks_on;

  initial cycle = 0;
  always @(posedge clk) checks_on <= 1'b1;
  always @(posedge clk) cycle <= cycle + 1;

  // The block enters and leaves reset on the third rising edge after rst_n falls
  // or rises: two edges in the synchronizer of the top and one in the retiming
  // flop of every unit. Only the pulser outputs follow the fall of rst_n at once.
  initial rst_sync = 3'b000;
  always @(posedge clk) rst_sync <= {rst_sync[1:0], rst_n === 1'b1};
  assign block_rst_n = rst_sync[2];

  clocking apb_cb @(posedge clk);
    default input #1step output #1;
    input cycle;
    output psel, penable, pwrite, paddr, pwdata, pstrb, pprot;
    input prdata, pready, pslverr;
  endclocking

  clocking axi_cb @(posedge clk);
    default input #1step output #1;
    input cycle, block_rst_n;
    input araddr, arvalid, rready;
    output arready, rdata, rresp, rlast, rid, rvalid;
  endclocking

  clocking pin_cb @(posedge clk);
    default input #1step output #1;
    input cycle;
    output sync, inhibit, sample;
  endclocking

  clocking mon @(posedge clk);
    default input #1step;
    input cycle, rst_n, block_rst_n;
    input psel, penable, pwrite, paddr, pwdata, pstrb, prdata, pready, pslverr, irq;
    input araddr, arlen, arsize, arburst, arid, arvalid, arready, rdata, rresp, rlast, rid, rvalid,
        rready;
    input sync, inhibit, sample, tx_pos, tx_neg, tx_clamp, rx_trig, rx_skip;
  endclocking

  // APB
  a_pready_known :
  assert property (@(posedge clk) disable iff (!block_rst_n) psel |-> !$isunknown(pready))
  else nbf_txtb_pkg::nbf_tx_log::error("apb: pready unknown");
  a_pready_first :
  assert property (@(posedge clk) disable iff (!block_rst_n) psel && penable |-> pready)
  else nbf_txtb_pkg::nbf_tx_log::error("apb: access not completed in its first access phase");
  a_read_known :
  assert property (@(posedge clk) disable iff (!block_rst_n)
    psel && penable && pready |-> !$isunknown({prdata, pslverr}))
  else nbf_txtb_pkg::nbf_tx_log::error("apb: read data or pslverr unknown");
  a_irq_known :
  assert property (@(posedge clk) disable iff (!block_rst_n) !$isunknown(irq))
  else nbf_txtb_pkg::nbf_tx_log::error("irq_o unknown");
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (!checks_on) !block_rst_n |-> !pready && !arvalid && !rready && !irq &&
    !rx_trig && !rx_skip && tx_pos == '0 && tx_neg == '0 && tx_clamp == '0)
  else nbf_txtb_pkg::nbf_tx_log::error("output high during reset");
  a_pulsers_off :
  assert property (@(posedge clk) disable iff (!checks_on)
    !rst_n |-> tx_pos == '0 && tx_neg == '0 && tx_clamp == '0)
  else nbf_txtb_pkg::nbf_tx_log::error("pulser output high with rst_ni low");

  // The pulser outputs go low at the fall of rst_n itself, before any clock edge
  always @(negedge rst_n) begin
    #0.001;
    if (checks_on && (tx_pos != '0 || tx_neg != '0 || tx_clamp != '0))
      nbf_txtb_pkg::nbf_tx_log::error("pulser output still high after the fall of rst_ni");
  end

  // AXI address channel
  a_arvalid_known :
  assert property (@(posedge clk) disable iff (!block_rst_n) !$isunknown({arvalid, rready}))
  else nbf_txtb_pkg::nbf_tx_log::error("axi: arvalid or rready unknown");
  a_ar_known :
  assert property (@(posedge clk) disable iff (!block_rst_n)
    arvalid |-> !$isunknown({araddr, arlen, arsize, arburst, arid}))
  else nbf_txtb_pkg::nbf_tx_log::error("axi: AR payload unknown");
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!block_rst_n)
    arvalid && !arready |=> arvalid && $stable({araddr, arlen, arsize, arburst, arid}))
  else nbf_txtb_pkg::nbf_tx_log::error("axi: AR dropped or changed before arready");
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!block_rst_n)
    arvalid |-> arlen == 8'd21 && arsize == 3'd3 && arburst == 2'b01 && arid == 1'b0)
  else nbf_txtb_pkg::nbf_tx_log::error("axi: AR is not one INCR burst of 22 8-byte beats");
  a_ar_4k :
  assert property (@(posedge clk) disable iff (!block_rst_n)
    arvalid |-> araddr[7:0] == 8'd0)
  else nbf_txtb_pkg::nbf_tx_log::error("axi: araddr not on a 256-byte boundary");
  a_rready_high :
  assert property (@(posedge clk) disable iff (!block_rst_n) rready)
  else nbf_txtb_pkg::nbf_tx_log::error("axi: rready low out of reset");

  // AXI read channel as the slave drives it
  a_r_hold :
  assert property (@(posedge clk) disable iff (!block_rst_n)
    rvalid && !rready |=> rvalid && $stable({rdata, rresp, rlast}))
  else nbf_txtb_pkg::nbf_tx_log::error("axi: slave changed a beat before rready");

  // Pulser outputs
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!block_rst_n)
    !$isunknown({tx_pos, tx_neg, tx_clamp, rx_trig, rx_skip}))
  else nbf_txtb_pkg::nbf_tx_log::error("pulser or trigger output unknown");
  a_one_level :
  assert property (@(posedge clk) disable iff (!checks_on)
    (tx_pos & tx_neg) == '0 && (tx_pos & tx_clamp) == '0 && (tx_neg & tx_clamp) == '0)
  else nbf_txtb_pkg::nbf_tx_log::error("element with two pulser controls high");
  a_no_reversal :
  assert property (@(posedge clk) disable iff (!block_rst_n)
    ($past(tx_pos) & tx_neg) == '0 && ($past(tx_neg) & tx_pos) == '0)
  else nbf_txtb_pkg::nbf_tx_log::error("element went from one polarity straight to the other");
  a_skip_with_trig :
  assert property (@(posedge clk) disable iff (!block_rst_n) rx_skip |-> rx_trig)
  else nbf_txtb_pkg::nbf_tx_log::error("rx_skip_o without rx_trig_o");
endinterface
