// Transmit beamformer top-level testbench
`timescale 1ns / 1ps
`include "nbf_txtb_defs.svh"

module nbf_txtb;
  import nbf_tx_pkg::*;
  import nbf_txtb_pkg::*;

  localparam int unsigned TbNch = `NBF_TXTB_NCH;

  // 96 MHz
  logic clk = 1'b0;
  always #5.208 clk = ~clk;

  nbf_tx_if bus (clk);

`ifdef NBF_GLS
  // The synthesized netlist has its size built in
  nbf_tx_top dut (
`else
  nbf_tx_top #(
      .NCH(TbNch)
  ) dut (
`endif
      .clk_i          (clk),
      .rst_ni         (bus.rst_n),
      .tx_pos_o       (bus.tx_pos),
      .tx_neg_o       (bus.tx_neg),
      .tx_clamp_o     (bus.tx_clamp),
      .rx_trig_o      (bus.rx_trig),
      .rx_skip_o      (bus.rx_skip),
      .sample_i       (bus.sample),
      .sync_i         (bus.sync),
      .inhibit_i      (bus.inhibit),
      .irq_o          (bus.irq),
      .psel_i         (bus.psel),
      .penable_i      (bus.penable),
      .pwrite_i       (bus.pwrite),
      .paddr_i        (bus.paddr),
      .pwdata_i       (bus.pwdata),
      .pstrb_i        (bus.pstrb),
      .pprot_i        (bus.pprot),
      .prdata_o       (bus.prdata),
      .pready_o       (bus.pready),
      .pslverr_o      (bus.pslverr),
      .m_axi_araddr_o (bus.araddr),
      .m_axi_arlen_o  (bus.arlen),
      .m_axi_arsize_o (bus.arsize),
      .m_axi_arburst_o(bus.arburst),
      .m_axi_arid_o   (bus.arid),
      .m_axi_arvalid_o(bus.arvalid),
      .m_axi_arready_i(bus.arready),
      .m_axi_rdata_i  (bus.rdata),
      .m_axi_rresp_i  (bus.rresp),
      .m_axi_rlast_i  (bus.rlast),
      .m_axi_rid_i    (bus.rid),
      .m_axi_rvalid_i (bus.rvalid),
      .m_axi_rready_o (bus.rready)
  );

  initial begin
    string test;
    int seed;
    nbf_tx_env env;
    nbf_tx_tests_clamp tests;
    if (!$value$plusargs("TEST=%s", test)) test = "normal_frame";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    nbf_tx_log::test = test;
    nbf_tx_log::seed = seed;
    void'($value$plusargs("ERROR_LIMIT=%d", nbf_tx_log::limit));
    if (!nbf_tx_crc::self_check()) nbf_tx_log::error("CRC-32 table fails its check value");
    $display("Running %s seed %0d with %0d elements", test, seed, TbNch);
    env = new(bus, test, seed, TbNch);
    if ($test$plusargs("VERBOSE")) begin
      env.model.verbose = 1'b1;
      env.mem.verbose = 1'b1;
      env.verbose = 1'b1;
    end
    tests = new(env);
    tests.run(test);
  end
endmodule
