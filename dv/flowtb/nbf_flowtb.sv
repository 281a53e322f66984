// I/Q and color-flow processor top-level testbench
`timescale 1ns / 1ps
`include "nbf_flowtb_defs.svh"

module nbf_flowtb;
  import nbf_flow_pkg::*;
  import nbf_flowtb_pkg::*;

  localparam int unsigned TbNbeam = `NBF_FLOWTB_NBEAM;

  // 96 MHz
  logic clk = 1'b0;
  always #5.208 clk = ~clk;

  nbf_flow_if bus (clk);

  nbf_flow_top #(
      .NBEAM(TbNbeam)
  ) dut (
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

  initial begin
    string test;
    int seed;
    nbf_flow_env env;
    nbf_flow_tests_last tests;
    if (!$value$plusargs("TEST=%s", test)) test = "bmode_frames";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    nbf_flow_log::test = test;
    nbf_flow_log::seed = seed;
    void'($value$plusargs("ERROR_LIMIT=%d", nbf_flow_log::limit));
    $display("Running %s seed %0d with %0d beams", test, seed, TbNbeam);
    env = new(bus, test, seed, TbNbeam);
    if ($test$plusargs("VERBOSE")) begin
      env.model.verbose = 1'b1;
      env.verbose = 1'b1;
    end
    tests = new(env);
    tests.run(test);
  end
endmodule
