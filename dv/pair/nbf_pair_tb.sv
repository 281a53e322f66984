// Transmit and receive beamformers linked by the receive trigger
`timescale 1ns / 1ps
`include "nbf_tb_defs.svh"

`ifndef NBF_PAIR_TX_NCH
`define NBF_PAIR_TX_NCH 16
`endif

module nbf_pair_tb;
  import nbf_pkg::*;
  import nbf_tb_pkg::*;
  import nbf_pair_pkg::*;

  localparam int unsigned RxNch = `NBF_TB_NCH;
  localparam int unsigned RxNbeam = `NBF_TB_NBEAM;
  localparam int unsigned TxNch = `NBF_PAIR_TX_NCH;

  // 96 MHz
  logic clk = 1'b0;
  always #5.208 clk = ~clk;

  // The transmit block has a reset of its own, which follows the receive block's except when
  // a test resets it alone. Its AXI memory is reset with it.
  nbf_ctl_if ctl (clk);
  nbf_ctl_if tx_ctl (clk);
  nbf_adc_if adc (clk);
  nbf_apb_if rx_apb (
      clk,
      ctl.block_rst_n
  );
  nbf_apb_if tx_apb (
      clk,
      tx_ctl.block_rst_n
  );
  nbf_axi_if rx_axi (
      clk,
      ctl.block_rst_n
  );
  nbf_axi_if tx_axi (
      clk,
      tx_ctl.block_rst_n
  );
  nbf_axis_if axis (
      clk,
      ctl.block_rst_n
  );
  nbf_pair_if pair (
      clk,
      ctl.block_rst_n
  );
  nbf_edge_if tx_edges (clk);

  logic [TxNch-1:0] tx_pos;
  logic [TxNch-1:0] tx_neg;
  logic [TxNch-1:0] tx_clamp;

  // The transmit block sees the receive block's sample grid
  assign pair.sample = adc.adc_valid[0];
  assign pair.drive  = |(tx_pos | tx_neg);
  assign pair.clamp  = |tx_clamp;

  // Every transmit output that clocked logic samples, against the clock edges. APB read data
  // and pslverr follow the APB inputs.
  assign tx_edges.watched = 256'({
    pair.rx_trig,
    pair.rx_skip,
    tx_apb.prdata,
    tx_apb.pready,
    tx_apb.pslverr,
    tx_apb.irq,
    tx_axi.araddr,
    tx_axi.arlen,
    tx_axi.arsize,
    tx_axi.arburst,
    tx_axi.arid,
    tx_axi.arvalid,
    tx_axi.rready
  });
  assign tx_edges.inputs = 64'({
    tx_apb.psel, tx_apb.penable, tx_apb.pwrite, tx_apb.paddr, tx_apb.pstrb, tx_apb.pprot
  });
  initial tx_edges.name = "transmit block";

  nbf_tx_top #(
      .NCH(TxNch)
  ) u_tx (
      .clk_i          (clk),
      .rst_ni         (tx_ctl.rst_n),
      .tx_pos_o       (tx_pos),
      .tx_neg_o       (tx_neg),
      .tx_clamp_o     (tx_clamp),
      .rx_trig_o      (pair.rx_trig),
      .rx_skip_o      (pair.rx_skip),
      .sample_i       (pair.sample),
      .sync_i         (pair.sync),
      .inhibit_i      (pair.inhibit),
      .psel_i         (tx_apb.psel),
      .penable_i      (tx_apb.penable),
      .pwrite_i       (tx_apb.pwrite),
      .paddr_i        (tx_apb.paddr),
      .pwdata_i       (tx_apb.pwdata),
      .pstrb_i        (tx_apb.pstrb),
      .pprot_i        (tx_apb.pprot),
      .prdata_o       (tx_apb.prdata),
      .pready_o       (tx_apb.pready),
      .pslverr_o      (tx_apb.pslverr),
      .irq_o          (tx_apb.irq),
      .m_axi_araddr_o (tx_axi.araddr),
      .m_axi_arlen_o  (tx_axi.arlen),
      .m_axi_arsize_o (tx_axi.arsize),
      .m_axi_arburst_o(tx_axi.arburst),
      .m_axi_arid_o   (tx_axi.arid),
      .m_axi_arvalid_o(tx_axi.arvalid),
      .m_axi_arready_i(tx_axi.arready),
      .m_axi_rdata_i  (tx_axi.rdata),
      .m_axi_rresp_i  (tx_axi.rresp),
      .m_axi_rlast_i  (tx_axi.rlast),
      .m_axi_rid_i    (tx_axi.rid),
      .m_axi_rvalid_i (tx_axi.rvalid),
      .m_axi_rready_o (tx_axi.rready)
  );

  nbf_top #(
      .NCH  (RxNch),
      .NBEAM(RxNbeam)
  ) u_rx (
      .clk_i          (clk),
      .rst_ni         (ctl.rst_n),
      .adc_data_i     (adc.adc_data),
      .adc_valid_i    (adc.adc_valid),
      .trig_i         (pair.rx_trig),
      .trig_skip_i    (pair.rx_skip),
      .psel_i         (rx_apb.psel),
      .penable_i      (rx_apb.penable),
      .pwrite_i       (rx_apb.pwrite),
      .paddr_i        (rx_apb.paddr),
      .pwdata_i       (rx_apb.pwdata),
      .pstrb_i        (rx_apb.pstrb),
      .pprot_i        (rx_apb.pprot),
      .prdata_o       (rx_apb.prdata),
      .pready_o       (rx_apb.pready),
      .pslverr_o      (rx_apb.pslverr),
      .irq_o          (rx_apb.irq),
      .m_axi_araddr_o (rx_axi.araddr),
      .m_axi_arlen_o  (rx_axi.arlen),
      .m_axi_arsize_o (rx_axi.arsize),
      .m_axi_arburst_o(rx_axi.arburst),
      .m_axi_arid_o   (rx_axi.arid),
      .m_axi_arvalid_o(rx_axi.arvalid),
      .m_axi_arready_i(rx_axi.arready),
      .m_axi_rdata_i  (rx_axi.rdata),
      .m_axi_rresp_i  (rx_axi.rresp),
      .m_axi_rlast_i  (rx_axi.rlast),
      .m_axi_rid_i    (rx_axi.rid),
      .m_axi_rvalid_i (rx_axi.rvalid),
      .m_axi_rready_o (rx_axi.rready),
      .m_axis_tvalid_o(axis.tvalid),
      .m_axis_tready_i(axis.tready),
      .m_axis_tdata_o (axis.tdata),
      .m_axis_tuser_o (axis.tuser),
      .m_axis_tlast_o (axis.tlast)
  );

  // Pulser interlock, from flops so checked on every edge
  a_polarity :
  assert property (@(posedge clk) disable iff (!ctl.block_rst_n) (tx_pos & tx_neg) == '0)
  else nbf_log::error("pair: an element drives both polarities");

  initial ctl.cycle = 0;
  initial tx_ctl.cycle = 0;

  // The edge check starts once both blocks have left the reset of time 0
  initial begin
    tx_edges.on = 1'b0;
    @(posedge clk);
    wait (ctl.block_rst_n === 1'b1 && tx_ctl.block_rst_n === 1'b1);
    tx_edges.on = 1'b1;
  end

  initial begin
    string test;
    int seed;
    nbf_pair_test tests;
    if (!$value$plusargs("TEST=%s", test)) test = "pair_frame";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    nbf_log::test = test;
    nbf_log::seed = seed;
    $display("Running %s seed %0d, receive %0d channels %0d beams, transmit %0d elements", test,
             seed, RxNch, RxNbeam, TxNch);
    tests = new(ctl, tx_ctl, adc, rx_apb, tx_apb, rx_axi, tx_axi, axis, pair, tx_edges, test, seed,
                TxNch);
    if ($test$plusargs("VERBOSE")) tests.mon.verbose = 1'b1;
    tests.plant = $test$plusargs("PLANT");
    void'($value$plusargs("ERROR_LIMIT=%d", nbf_log::limit));
    if (test != "pair_frame" && test != "tx_reset") begin
      nbf_log::error($sformatf("unknown test %s", test));
      tests.finish();
    end
    tests.run();
  end
endmodule
