// Unit testbench of nbf_sample_mem
module tb_sample_mem #(
    parameter int NCH   = 4,
    parameter int NBEAM = 4
);

  import nbf_pkg::*;
  import sample_mem_tb_pkg::*;

  localparam int NumLanes = NCH * NBEAM;
  localparam int TapsW = NumTaps * SampleW;
  localparam int ResetCycles = 4;
  localparam int TailPeriods = 8;
  localparam int LineLengths[12] = '{1100, 257, 1, 2, 17, 1024, 600, 63, 1100, 3, 400, 1100};
  localparam int EarlyLength = 300;
  localparam int EarlyStart = 400;

  logic                              clk;
  logic                              rst_n;
  logic                              phase;
  logic         [         WidxW-1:0] period;
  logic                              smp_valid;
  logic         [         WidxW-1:0] smp_idx;
  logic         [   NCH*SampleW-1:0] smp_data;
  line_timing_t                      lt;
  logic         [ NumLanes*TauW-1:0] lane_tau;
  logic         [NumLanes*StepW-1:0] lane_step;
  logic         [NumLanes*TapsW-1:0] taps;

  nbf_sample_mem #(
      .NCH  (NCH),
      .NBEAM(NBEAM)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .phase_i    (phase),
      .period_i   (period),
      .smp_valid_i(smp_valid),
      .smp_idx_i  (smp_idx),
      .smp_data_i (smp_data),
      .lt_i       (lt),
      .lane_tau_i (lane_tau),
      .lane_step_i(lane_step),
      .taps_o     (taps)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  Rng        rng;
  Scoreboard sb;
  Line       lines               [$];
  int        seed;
  int        first_period;
  int        stream_start;
  int        end_period;
  int        cycle_limit;

  // Coverage of the scenarios the test is meant to reach
  int        seen_tau_zero;
  int        seen_tau_max;
  int        seen_step0;
  int        seen_step2;
  int        seen_index_wrap;
  int        seen_slot_offsets   [8];
  int        seen_skip_full;
  int        seen_skip_unwritten;

  function automatic Line line_at(int p);
    Line found;
    found = null;
    foreach (lines[i]) begin
      if (lines[i].start_period() <= p) found = lines[i];
    end
    return found;
  endfunction

  function automatic logic [TapsW-1:0] expected_taps(int channel, int first_index);
    logic [TapsW-1:0] value;
    for (int t = 0; t < NumTaps; t++) begin
      value[t*SampleW+:SampleW] = sample_value(channel, first_index + t);
    end
    return value;
  endfunction

  // Plan of back-to-back lines, each starting exactly GAP after the last
  // output of the one before
  task automatic plan_lines();
    int  w0;
    Line line;
    w0 = stream_start + 24 + rng.range(0, 15);
    foreach (LineLengths[i]) begin
      line = new(w0, LineLengths[i], i, NumLanes, 3 * i, rng);
      lines.push_back(line);
      seen_slot_offsets[line.start_period()%8]++;
      w0 += LineLengths[i] + Gap;
    end

    // Legal timing never lets a lane catch up with the writes, so one extra
    // line starts early to make the lanes with long delays wait for them. It
    // follows a longer gap to leave the line before it alone.
    w0 += StartOffset - EarlyStart;
    line = new(w0, EarlyLength, $size(LineLengths), NumLanes, 1, rng);
    line.start_offset = EarlyStart;
    lines.push_back(line);

    end_period = lines[$].first_compute() + lines[$].len + TailPeriods;
  endtask

  // Inputs of one cycle, driven at the falling edge
  task automatic drive(int p, bit ph);
    Line current;

    phase = ph;
    period = WidxW'(p);

    smp_valid = 1'b0;
    smp_idx = WidxW'(rng.next());
    smp_data = '0;
    if (!ph && p - 1 >= stream_start) begin
      smp_valid = 1'b1;
      smp_idx   = WidxW'(p - 1);
    end
    for (int c = 0; c < NCH; c++) begin
      smp_data[c*SampleW+:SampleW] = smp_valid ? sample_value(c, p - 1) : SampleW'(rng.next());
    end

    // Fields that do not apply this period carry junk
    lt         = '0;
    lt.w0      = WidxW'(rng.next());
    lt.n       = IdxW'(rng.next());
    lt.line_no = LineW'(rng.next());
    foreach (lines[i]) begin
      if (p == lines[i].swap_period()) begin
        lt.swap     = 1'b1;
        lt.activate = 1'b1;
      end
      if (p == lines[i].start_period()) begin
        lt.start = 1'b1;
      end
      if (lines[i].computes(p)) begin
        lt.compute = 1'b1;
        lt.n       = IdxW'(p - lines[i].first_compute());
        lt.first   = lt.n == 0;
        lt.last    = int'(lt.n) == lines[i].len - 1;
      end
      if (p == lines[i].swap_period() || p == lines[i].start_period() || lines[i].computes(p)) begin
        lt.w0      = WidxW'(lines[i].w0);
        lt.line_no = LineW'(lines[i].line_no);
      end
    end

    current = line_at(p);
    for (int l = 0; l < NumLanes; l++) begin
      int n;
      lane_tau[l*TauW+:TauW]    = '0;
      lane_step[l*StepW+:StepW] = StepW'(rng.next());
      if (current != null) begin
        n = p - current.first_compute();
        if (n < 0) n = 0;
        if (n > current.len) n = current.len;
        lane_tau[l*TauW+:TauW] = TauW'(current.lanes[l].tau[n]);
        if (ph && current.computes(p)) begin
          lane_step[l*StepW+:StepW] = StepW'(current.lanes[l].step(n));
        end
      end
    end
  endtask

  // Taps of every lane against the delay rule
  task automatic check_taps(int p, bit ph);
    Line current;
    int  n;
    current = line_at(p);
    if (current == null || !current.computes(p)) return;
    n = p - current.first_compute();

    for (int l = 0; l < NumLanes; l++) begin
      int channel;
      int first_index;
      int tau;
      channel     = l % NCH;
      tau         = current.lanes[l].tau[n];
      first_index = current.first_tap(l, n);
      sb.check($sformatf("line %0d n %0d phase %0d", current.line_no, n, ph), l, p,
               64'(taps[l*TapsW+:TapsW]), 64'(expected_taps(channel, first_index)));

      if (ph) begin
        if (tau == 0) seen_tau_zero++;
        if (tau == TauMax) seen_tau_max++;
        if (current.lanes[l].step(n) == 0) seen_step0++;
        if (current.lanes[l].step(n) == 2) seen_step2++;
        if ((first_index & IndexMask) > ((first_index + NumTaps - 1) & IndexMask)) begin
          seen_index_wrap++;
        end
      end
    end
  endtask

  initial begin
    int cycle;
    int offsets_seen;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng = new(seed);
    sb = new();

    // Start close to the end of the write index range so the lines cross the wrap
    first_period = (1 << WidxW) - 1200 + rng.range(0, 7);
    stream_start = first_period + 4 + ((first_period + 4) % 2);
    plan_lines();
    cycle_limit = 2 * (end_period - first_period) + 100;

    rst_n = 1'b0;
    drive(first_period, 1'b0);

    for (cycle = 0; 2 * first_period + cycle < 2 * end_period; cycle++) begin
      int p;
      bit ph;
      @(negedge clk);
      p  = first_period + cycle / 2;
      ph = cycle[0];
      if (cycle == ResetCycles) rst_n = 1'b1;
      if (rst_n) check_taps(p, ph);
      drive(p, ph);
    end

    sb.require("compute at tau 0", seen_tau_zero);
    sb.require("compute at tau TAU_MAX", seen_tau_max);
    sb.require("step 0", seen_step0);
    sb.require("step 2", seen_step2);
    sb.require("taps across index wrap", seen_index_wrap);
    sb.require("slot skipped, lookahead full", seen_skip_full);
    sb.require("slot skipped, pair unwritten", seen_skip_unwritten);
    offsets_seen = 0;
    foreach (seen_slot_offsets[i]) offsets_seen += seen_slot_offsets[i] > 0;
    sb.require("start slot offsets (of 8)", offsets_seen >= 4 ? offsets_seen : 0);

    $display("sample_mem NCH=%0d NBEAM=%0d seed=%0d: %0d passed, %0d failed", NCH, NBEAM, seed,
             sb.passed, sb.failed);
    if (sb.failed == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "sample_mem: %0d checks failed", sb.failed);
    end
  end

  // Slots a lane gave up, seen inside the lane readers
  for (genvar c = 0; c < NCH; c++) begin : g_cover_chan
    for (genvar b = 0; b < NBEAM; b++) begin : g_cover_lane
      always @(posedge clk) begin
        if (rst_n && dut.g_chan[c].g_lane[b].u_lane.running_q &&
            (dut.g_chan[c].g_lane[b].u_lane.slot_a_i || dut.g_chan[c].g_lane[b].u_lane.slot_b_i)) begin
          if (!dut.g_chan[c].g_lane[b].u_lane.credit) seen_skip_full++;
          else if (!dut.g_chan[c].g_lane[b].u_lane.pair_ready) seen_skip_unwritten++;
        end
      end
    end
  end

  // Watchdog
  initial begin
    #1;
    repeat (cycle_limit) @(posedge clk);
    $display("TEST FAILED");
    $fatal(1, "sample_mem: watchdog after %0d cycles", cycle_limit);
  end

endmodule
