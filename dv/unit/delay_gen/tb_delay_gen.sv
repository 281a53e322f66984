// Delay generator unit testbench at reduced size
module tb_delay_gen;
  import nbf_pkg::*;
  import tb_delay_gen_pkg::*;

  localparam int unsigned DefaultSeed = 1;
  localparam int unsigned DefaultLines = 60;
  localparam int unsigned DefaultMaxCycles = 400_000;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  tb_delay_gen_if #(
      .NCH  (NCH),
      .NBEAM(NBEAM)
  ) dg (
      .clk_i(clk)
  );

  nbf_delay_gen #(
      .NCH  (NCH),
      .NBEAM(NBEAM)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (dg.rst_ni),
      .phase_i    (dg.phase_i),
      .lt_i       (dg.lt_i),
      .cfg_i      (dg.cfg_i),
      .lp_clear_i (dg.lp_clear_i),
      .lp_wr_i    (dg.lp_wr_i),
      .lp_beams_i (dg.lp_beams_i),
      .lp_chan_i  (dg.lp_chan_i),
      .lp_mbeams_i(dg.lp_mbeams_i),
      .lp_mchan_i (dg.lp_mchan_i),
      .lp_i       (dg.lp_i),
      .seg_count_i(dg.seg_count_i),
      .seg_rd_o   (dg.seg_rd_o),
      .seg_idx_o  (dg.seg_idx_o),
      .seg_valid_i(dg.seg_valid_i),
      .seg_bnd_i  (dg.seg_bnd_i),
      .seg_codes_i(dg.seg_codes_i),
      .lane_tau_o (dg.lane_tau_o),
      .lane_step_o(dg.lane_step_o),
      .clamp_o    (dg.clamp_o)
  );

  // Watchdog
  initial begin
    int unsigned max_cycles;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = DefaultMaxCycles;
    repeat (max_cycles) @(posedge clk);
    $display("watchdog: no end after %0d cycles", max_cycles);
    $display("0 passed, 1 failed");
    $fatal(1, "watchdog");
  end

  initial begin
    int unsigned seed;
    int unsigned lines;
    int missing;
    dg_env env;

    if (!$value$plusargs("seed=%d", seed)) seed = DefaultSeed;
    if (!$value$plusargs("lines=%d", lines)) lines = DefaultLines;
    void'($urandom(seed));
    $display("seed %0d, %0d lines, NCH %0d, NBEAM %0d", seed, lines, NCH, NBEAM);

    env = new(dg, lines);
    env.run_lines();
    missing = env.coverage_failures();
    if (missing != 0) $display("FAIL coverage: %0d goals not reached", missing);

    $display("%0d passed, %0d failed", env.passed + int'(missing == 0),
             env.failed + int'(missing != 0));
    if (env.failed != 0 || missing != 0) $fatal(1, "delay generator test failed");
    $finish;
  end

endmodule
