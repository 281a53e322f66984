// Receive beamformer feeding the I/Q and color-flow processor
`timescale 1ns / 1ps
`include "nbf_tb_defs.svh"
`include "nbf_flowtb_defs.svh"

module nbf_flowpair_tb;
  import nbf_pkg::*;
  import nbf_tb_pkg::*;
  import nbf_flowtb_pkg::*;
  import nbf_flowpair_pkg::*;

  localparam int unsigned RxNch = `NBF_TB_NCH;
  localparam int unsigned RxNbeam = `NBF_TB_NBEAM;
  localparam int unsigned FlowNbeam = `NBF_FLOWTB_NBEAM;

  // 96 MHz
  logic clk = 1'b0;
  always #5.208 clk = ~clk;

  nbf_ctl_if ctl (clk);
  nbf_adc_if adc (clk);
  nbf_apb_if rx_apb (
      clk,
      ctl.block_rst_n
  );
  nbf_axi_if rx_axi (
      clk,
      ctl.block_rst_n
  );
  nbf_probe_if probe (clk);

  // The receive environment's own sink sits on a stream that never carries a beat, because the
  // processor holds tready of the link
  nbf_axis_if spare (
      clk,
      ctl.block_rst_n
  );

  // Link and processor ports. The test drives the processor's rst_ni, which follows the receive
  // block's except when one of them is reset alone.
  nbf_flow_if bus (clk);
  nbf_edge_if rx_edges (clk);
  nbf_edge_if flow_edges (clk);

  assign spare.tvalid = 1'b0;
  assign spare.tdata = '0;
  assign spare.tuser = '0;
  assign spare.tlast = 1'b0;
  assign probe.lane_tau = '0;
  assign probe.commit = 1'b0;
  assign probe.activate = 1'b0;
  assign probe.fetch_start = 1'b0;
  assign probe.fetch_addr = '0;
  assign probe.line_queue_count = '0;

  nbf_top #(
      .NCH  (RxNch),
      .NBEAM(RxNbeam)
  ) u_rx (
      .clk_i          (clk),
      .rst_ni         (ctl.rst_n),
      .adc_data_i     (adc.adc_data),
      .adc_valid_i    (adc.adc_valid),
      .trig_i         (adc.trig),
      .trig_skip_i    (adc.trig_skip),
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
      .m_axis_tvalid_o(bus.s_tvalid),
      .m_axis_tready_i(bus.s_tready),
      .m_axis_tdata_o (bus.s_tdata),
      .m_axis_tuser_o (bus.s_tuser),
      .m_axis_tlast_o (bus.s_tlast)
  );

  nbf_flow_top #(
      .NBEAM(FlowNbeam)
  ) u_flow (
      .clk_i          (clk),
      .rst_ni         (bus.rst_n),
      .s_axis_tvalid_i(bus.s_tvalid),
      .s_axis_tready_o(bus.s_tready),
      .s_axis_tdata_i (bus.s_tdata),
      .s_axis_tuser_i (bus.s_tuser),
      .s_axis_tlast_i (bus.s_tlast),
      .m_axis_tvalid_o(bus.m_tvalid),
      .m_axis_tready_i(bus.m_tready),
      .m_axis_tdata_o (bus.m_tdata),
      .m_axis_tuser_o (bus.m_tuser),
      .m_axis_tlast_o (bus.m_tlast),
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
      .pslverr_o      (bus.pslverr)
  );

  // Every output of both blocks that clocked logic samples, against the clock edges. APB read
  // data and pslverr follow the APB inputs.
  assign rx_edges.watched = 256'({
    bus.s_tvalid,
    bus.s_tdata,
    bus.s_tuser,
    bus.s_tlast,
    rx_apb.prdata,
    rx_apb.pready,
    rx_apb.pslverr,
    rx_apb.irq,
    rx_axi.araddr,
    rx_axi.arlen,
    rx_axi.arsize,
    rx_axi.arburst,
    rx_axi.arid,
    rx_axi.arvalid,
    rx_axi.rready
  });
  assign rx_edges.inputs = 64'({
    rx_apb.psel, rx_apb.penable, rx_apb.pwrite, rx_apb.paddr, rx_apb.pstrb, rx_apb.pprot
  });
  assign flow_edges.watched = 256'({
    bus.s_tready,
    bus.m_tvalid,
    bus.m_tdata,
    bus.m_tuser,
    bus.m_tlast,
    bus.prdata,
    bus.pready,
    bus.pslverr,
    bus.irq
  });
  assign flow_edges.inputs = 64'({bus.psel, bus.penable, bus.pwrite, bus.paddr, bus.pstrb, bus.pprot});

  // The edge checks start once both blocks have left the reset of time 0
  initial begin
    rx_edges.name = "receive block";
    flow_edges.name = "processor";
    rx_edges.on = 1'b0;
    flow_edges.on = 1'b0;
    @(posedge clk);
    wait (ctl.block_rst_n === 1'b1 && bus.block_rst_n === 1'b1);
    rx_edges.on = 1'b1;
    flow_edges.on = 1'b1;
  end

  // No beat crosses the link while either block is in reset
  a_link_source_reset :
  assert property (@(posedge clk) disable iff (!bus.checks_on) !ctl.block_rst_n |-> !bus.s_tvalid)
  else nbf_log::error("link: tvalid high while the receive block is in reset");
  a_link_sink_reset :
  assert property (@(posedge clk) disable iff (!bus.checks_on) !bus.block_rst_n |-> !bus.s_tready)
  else nbf_log::error("link: tready high while the processor is in reset");

  // Receive stream rules on the link
  a_link_known :
  assert property (@(posedge clk) disable iff (!ctl.block_rst_n) !$isunknown(
      {bus.s_tvalid, bus.s_tready}
  ))
  else nbf_log::error("link: tvalid or tready unknown");
  a_link_payload_known :
  assert property (@(posedge clk) disable iff (!ctl.block_rst_n) bus.s_tvalid |-> !$isunknown(
      {bus.s_tdata, bus.s_tuser, bus.s_tlast}
  ))
  else nbf_log::error("link: beat with unknown bits");
  a_link_hold :
  assert property (@(posedge clk) disable iff (!ctl.block_rst_n)
    bus.s_tvalid && !bus.s_tready |=> bus.s_tvalid && $stable(
      {bus.s_tdata, bus.s_tuser, bus.s_tlast}
  ))
  else nbf_log::error("link: beat dropped or changed before tready");
  a_link_last :
  assert property (@(posedge clk) disable iff (!ctl.block_rst_n)
    bus.s_tvalid |-> bus.s_tlast == bus.s_tuser[0])
  else nbf_log::error("link: tlast and tuser bit 0 disagree");

  initial ctl.cycle = 0;

  initial begin
    string test;
    int seed;
    nbf_flowpair_test tests;
    if (!$value$plusargs("TEST=%s", test)) test = "iq_frame";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    nbf_log::test = test;
    nbf_log::seed = seed;
    nbf_flow_log::test = test;
    nbf_flow_log::seed = seed;
    void'($value$plusargs("ERROR_LIMIT=%d", nbf_log::limit));
    nbf_flow_log::limit = nbf_log::limit;
    $display("Running %s seed %0d, receive %0d channels %0d beams, processor %0d beams", test,
             seed, RxNch, RxNbeam, FlowNbeam);
    tests = new(ctl, adc, rx_apb, rx_axi, spare, probe, bus, rx_edges, flow_edges, test, seed);
    if ($test$plusargs("VERBOSE")) tests.verbose = 1'b1;
    tests.plant = $test$plusargs("PLANT");
    tests.run();
  end
endmodule
