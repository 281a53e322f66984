// Nagoya-BF top-level testbench
`timescale 1ns / 1ps
`include "nbf_tb_defs.svh"

module nbf_tb;
  import nbf_pkg::*;
  import nbf_tb_pkg::*;

  localparam int unsigned TbNch = `NBF_TB_NCH;
  localparam int unsigned TbNbeam = `NBF_TB_NBEAM;

  // 96 MHz
  logic clk = 1'b0;
  always #5.208 clk = ~clk;

  nbf_ctl_if ctl (clk);
  nbf_adc_if adc (clk);
  nbf_apb_if apb (
      clk,
      ctl.block_rst_n
  );
  nbf_axi_if axi (
      clk,
      ctl.block_rst_n
  );
  nbf_axis_if axis (
      clk,
      ctl.block_rst_n
  );
  nbf_probe_if probe (clk);

`ifdef NBF_GLS
  // The synthesized netlist has its sizes built in
  nbf_top dut (
`else
  nbf_top #(
      .NCH  (TbNch),
      .NBEAM(TbNbeam)
  ) dut (
`endif
      .clk_i          (clk),
      .rst_ni         (ctl.rst_n),
      .adc_data_i     (adc.adc_data),
      .adc_valid_i    (adc.adc_valid),
      .trig_i         (adc.trig),
      .trig_skip_i    (adc.trig_skip),
      .psel_i         (apb.psel),
      .penable_i      (apb.penable),
      .pwrite_i       (apb.pwrite),
      .paddr_i        (apb.paddr),
      .pwdata_i       (apb.pwdata),
      .pstrb_i        (apb.pstrb),
      .pprot_i        (apb.pprot),
      .prdata_o       (apb.prdata),
      .pready_o       (apb.pready),
      .pslverr_o      (apb.pslverr),
      .irq_o          (apb.irq),
      .m_axi_araddr_o (axi.araddr),
      .m_axi_arlen_o  (axi.arlen),
      .m_axi_arsize_o (axi.arsize),
      .m_axi_arburst_o(axi.arburst),
      .m_axi_arid_o   (axi.arid),
      .m_axi_arvalid_o(axi.arvalid),
      .m_axi_arready_i(axi.arready),
      .m_axi_rdata_i  (axi.rdata),
      .m_axi_rresp_i  (axi.rresp),
      .m_axi_rlast_i  (axi.rlast),
      .m_axi_rid_i    (axi.rid),
      .m_axi_rvalid_i (axi.rvalid),
      .m_axi_rready_o (axi.rready),
      .m_axis_tvalid_o(axis.tvalid),
      .m_axis_tready_i(axis.tready),
      .m_axis_tdata_o (axis.tdata),
      .m_axis_tuser_o (axis.tuser),
      .m_axis_tlast_o (axis.tlast)
  );

  nbf_cover u_cover (
      .clk (clk),
      .adc (adc),
      .apb (apb),
      .axi (axi),
      .axis(axis)
  );

  // Lane delays of the delay generator
  // The netlist is flattened, so at gate level the lane delay check is off and
  // only the scoreboard checks the output.
`ifdef NBF_GLS
  assign probe.lane_tau = '0;
`else
  assign probe.lane_tau = dut.u_delay_gen.lane_tau_o;
`endif

  // Frame commit against the fetch start, and entries held in the line queue.
  // The tests that read these probes do not run at gate level.
`ifdef NBF_GLS
  assign probe.commit = 1'b0;
  assign probe.activate = 1'b0;
  assign probe.fetch_start = 1'b0;
  assign probe.fetch_addr = '0;
  assign probe.line_queue_count = '0;
`else
  assign probe.commit = dut.reg_commit;
  assign probe.activate = dut.tf_activate;
  assign probe.fetch_start = dut.tf_start;
  assign probe.fetch_addr = dut.tf_addr;
  assign probe.line_queue_count = dut.u_line_ctrl.queue_count;
`endif

  // Edges from the release of rst_ni to the first rready, for the log
  initial begin
    int edges = 0;
    @(negedge ctl.rst_n);
    @(posedge ctl.rst_n);
    do begin
      @(posedge clk);
      edges++;
      @(negedge clk);
    end while (axi.rready !== 1'b1 && edges < 100);
    $display("rready high from rising edge %0d after the release of rst_ni", edges);
  end

  initial ctl.cycle = 0;

  initial begin
    string test;
    int seed;
    nbf_env env;
    nbf_tests_edges tests;
    if (!$value$plusargs("TEST=%s", test)) test = "clean_b4";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    nbf_log::test = test;
    nbf_log::seed = seed;
    env = new(ctl, adc, apb, axi, axis, probe, test, seed);
    u_cover.env = env;
`ifdef NBF_GLS
    env.taus.off = 1'b1;
    nbf_log::info("gate-level netlist, lane delay check off");
`endif
    if (!$value$plusargs("MODEL_ONLY=%d", env.model_only)) env.model_only = 1'b0;
    if (env.model_only && test != "case") void'($value$plusargs("OUT=%s", env.out_file));
    $display("Running %s seed %0d with %0d channels and %0d beams", test, seed, TbNch, TbNbeam);
    if ($test$plusargs("VERBOSE")) begin
      env.trig.verbose = 1'b1;
      env.sink.verbose = 1'b1;
      env.mem.verbose  = 1'b1;
      env.verbose      = 1'b1;
    end
    void'($value$plusargs("ERROR_LIMIT=%d", nbf_log::limit));
    if ($value$plusargs("TRIG_PHASE=%d", env.force_phase)) env.phase_forced = 1'b1;
    tests = new(env);
    tests.run(test);
  end
endmodule
