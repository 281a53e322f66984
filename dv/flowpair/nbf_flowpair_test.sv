// Receive frames through the processor: I/Q frames, packets, a damaged member, output stalls and
// a reset of either block alone
class nbf_flowpair_test;
  localparam int FlowBeams = `NBF_FLOWTB_NBEAM;
  localparam int RxBeamsLog2 = 1;
  localparam int Amplitude = 6000;

  string name;
  int seed;
  bit verbose;
  bit plant;
  nbf_flow_rng rng;
  nbf_env rx;
  nbf_tests rx_tests;
  nbf_flow_env flow;
  nbf_flowpair_monitor mon;
  nbf_flowpair_map map;
  virtual nbf_edge_if rx_edges;
  virtual nbf_edge_if flow_edges;

  // Scenario
  nbf_flow_cfg cfg;
  nbf_frame frame;
  int length;
  int line_count;
  int trigger_at[$];
  int corrupt[$];
  bit truncation_ok;
  int stall_windows;
  longint enable_at = -1;
  longint limit_cycles = 1_500_000;
  longint drain_cycles = 300_000;
  bit finished;

  // Reset of one block alone: rst_ni of the processor (flow_reset) or of the receive block
  // (rx_reset) falls reset_ns after a clock edge once reset_beats data beats of link line
  // reset_line have crossed, and stays low for reset_cycles cycles. The receive block stays idle
  // after its reset, and the processor is set up again after its own.
  bit shared_reset = 1'b1;
  int reset_line;
  int reset_beats;
  real reset_ns;
  int reset_cycles;
  longint reset_fall = -1;
  longint reset_rise = -1;
  int quiet_checks;
  int offered_in_reset;

  function new(virtual nbf_ctl_if ctl, virtual nbf_adc_if adc, virtual nbf_apb_if rx_apb,
               virtual nbf_axi_if rx_axi, virtual nbf_axis_if spare, virtual nbf_probe_if probe,
               virtual nbf_flow_if bus, virtual nbf_edge_if rx_edges,
               virtual nbf_edge_if flow_edges, string name, int seed);
    this.name = name;
    this.rx_edges = rx_edges;
    this.flow_edges = flow_edges;
    this.seed = seed;
    rx = new(ctl, adc, rx_apb, rx_axi, spare, probe, name, seed);
    rx.taus.off = 1'b1;
    rx_tests = new(rx);
    rng = new(longint'(seed) + 303);
    flow = new(bus, name, seed, FlowBeams);
    mon = new(bus, rx.sb, rx.sink);
    map = new();
  endfunction

  // Processor settings

  // Windowed-sinc low-pass of 8D taps with a gain a little under one, and noise in the entries
  // from 8D up, which the processor must not use
  function void lowpass(nbf_flow_cfg c);
    real pi = 3.14159265358979323846;
    int taps = 8 * c.decim;
    real cutoff = 0.5 / real'(c.decim);
    real h[64];
    real sum = 0.0;
    for (int k = 0; k < taps; k++) begin
      real x = real'(k) - real'(taps - 1) / 2.0;
      real window = 0.54 - 0.46 * $cos(2.0 * pi * real'(k) / real'(taps - 1));
      h[k] = $sin(2.0 * pi * cutoff * x) / (pi * x) * window;
      sum += h[k];
    end
    for (int k = 0; k < 64; k++)
    c.coef[k] = k < taps ? int'(h[k] / sum * 30000.0) & 'hFFFF : rng.range(0, 'hFFFF);
  endfunction

  function nbf_flow_cfg new_cfg(int beams, int decim);
    nbf_flow_cfg c = new();
    c.beams = beams;
    c.decim = decim;
    c.demod = rng.range(800_000, 3_000_000);
    lowpass(c);
    return c;
  endfunction

  // On a third of the seeds the lines are so short that the end-of-line beat completes every
  // output
  function void iq_cfg();
    cfg = new_cfg(rng.one_of(1, 2), rng.one_of(2, 4, 8));
    length = rng.chance(33) ? rng.range(1, 40) : rng.range(150, 400);
    cfg.iq_lines = rng.range(4, 10);
    cfg.packets = 0;
    cfg.origin = rng.range(0, 65535);
  endfunction

  // Ensemble 4 and a color window that ends inside the line
  function void packet_cfg(int beams, int decim, int shortest = 200, int least_depths = 8);
    int outputs;
    cfg = new_cfg(beams, decim);
    length = rng.range(shortest, 320);
    outputs = (length + decim - 1) / decim;
    cfg.iq_lines = rng.range(1, 3);
    cfg.packets = rng.range(2, 3);
    cfg.ensemble = 4;
    cfg.wall_taps = rng.range(1, 3);
    case (cfg.wall_taps)
      1: cfg.wall_coef = 'h001;
      2: cfg.wall_coef = 'h071;
      default: cfg.wall_coef = 'h161;
    endcase
    cfg.flow_start = rng.range(0, 12);
    cfg.flow_length = rng.range(least_depths, outputs - cfg.flow_start);
    cfg.range_avg = rng.one_of(1, 2, 4);
    cfg.threshold = rng.range(0, 3000);
    cfg.origin = rng.range(0, cfg.frame_size() - 1);
  endfunction

  // Frame position of receive line k. Line 0 is discarded and aligns line 1, and from there the
  // position counter runs without looking at the numbers, which matters when F does not divide
  // 65536.
  function int position_of(int k);
    int first = ((1 + 65536 - cfg.origin) % 65536) % cfg.frame_size();
    return (first + k - 1) % cfg.frame_size();
  endfunction

  // Plans

  function void plan();
    case (name)
      "iq_frame": iq_cfg();
      "packet_frame", "damaged_member", "flow_reset", "rx_reset":
      packet_cfg(rng.one_of(1, 2), rng.one_of(2, 4, 8));
      // Flow lines of at least 80 beats, more than the output FIFO holds
      "output_backpressure": packet_cfg(2, rng.one_of(2, 4), 260, 40);
      default: begin
        nbf_log::error($sformatf("unknown test %s", name));
        return;
      end
    endcase
    line_count = 1 + 3 * cfg.frame_size() + rng.range(0, 3);

    // The reset falls inside a line of the second frame. The processor holds the link while it
    // is in reset and set up again, which may cut that receive line.
    if (name == "flow_reset" || name == "rx_reset") begin
      string block = name == "rx_reset" ? "receive" : "processor";
      reset_line = rng.range(cfg.frame_size() + 1, line_count - 2);
      reset_beats = rng.range(1, length / 2);
      if (rng.chance(50)) reset_ns = 1.5 + 0.25 * real'(rng.range(0, 12));
      else reset_ns = 6.0 + 0.25 * real'(rng.range(0, 14));
      reset_cycles = rng.range(4, 20);
      truncation_ok = name == "flow_reset";
      nbf_log::info($sformatf(
                    "%s rst_ni falls %0.2f ns after an edge, after %0d data beats of link line %0d, for %0d cycles",
                    block,
                    reset_ns,
                    reset_beats,
                    reset_line,
                    reset_cycles
                    ));
    end

    // A middle member of a packet in the second frame whose last member is in the run, and an
    // I/Q line of the first frame
    if (name == "damaged_member") begin
      int members[$];
      int iq[$];
      for (int k = cfg.frame_size() + 1; k <= 2 * cfg.frame_size(); k++) begin
        int p = position_of(k);
        int member = (p - cfg.iq_lines) % cfg.ensemble;
        if (p >= cfg.iq_lines && member >= 1 && member <= cfg.ensemble - 2 &&
            k + cfg.ensemble - 1 - member < line_count)
          members.push_back(k);
      end
      for (int k = 1; k <= cfg.frame_size(); k++)
      if (position_of(k) < cfg.iq_lines) iq.push_back(k);
      if (members.size() == 0 || iq.size() == 0) begin
        nbf_log::error("plan: no middle member or I/Q line to damage");
        return;
      end
      corrupt.push_back(members[rng.range(0, members.size()-1)]);
      corrupt.push_back(iq[rng.range(0, iq.size()-1)]);
    end

    // A stall that reaches the link makes the receive block drop the rest of its line
    if (name == "output_backpressure") begin
      flow.sink.ready_percent = rng.range(35, 60);
      stall_windows = 4;
      truncation_ok = 1'b1;
    end

    nbf_log::info($sformatf("processor: %s", cfg.describe()));
    nbf_log::info($sformatf("receive: %0d lines of %0d samples, 2 beams", line_count, length));
    foreach (corrupt[j])
    nbf_log::info($sformatf("receive line %0d: table fails its CRC", corrupt[j]));
    if (stall_windows > 0)
      nbf_log::info($sformatf(
                    "output ready %0d %%, %0d stall windows", flow.sink.ready_percent, stall_windows
                    ));
  endfunction

  // Processor first, committed while idle and then enabled, so the receive lines after the first
  // are all processed
  task configure_flow();
    bit [31:0] status;
    flow.write_cfg(cfg);
    flow.commit(1'b0, 1'b1);
    flow.read(FlowRegStatus, status);
    if (status[FlowStatusCommitError]) nbf_log::error("processor commit rejected");
    flow.ctrl(1'b1, 1'b0, 1'b1);
    if (enable_at < 0) enable_at = flow.apb.last_access;
  endtask

  task configure_rx();
    int segs = rng.range(4, 12);
    int w;
    int nper;
    int spacing;
    frame = rx_tests.new_frame(RxBeamsLog2, 1'b0, 0, nbf_tb_pkg::NCH, length);
    for (int k = 0; k < line_count; k++) frame.tables.push_back(rx_tests.random_table(frame, segs));

    // The next table is fetched from the swap of the line before, so short lines are spaced by
    // the fetch. A quarter of the lines come at the shortest spacing.
    spacing = length + Gap;
    foreach (frame.tables[k])
      if (rx_tests.fetch_periods(frame.tables[k]) > spacing)
        spacing = rx_tests.fetch_periods(frame.tables[k]);
    w = rx_tests.first_trigger(frame.tables[0]);
    for (int k = 0; k < line_count; k++) begin
      trigger_at.push_back(w);
      w += spacing + (rng.chance(25) ? 0 : rng.range(1, 60));
    end
    nper = trigger_at[$] + length + Lag + 700;

    rx.stim = new(nper);
    rx.place_frame(frame);
    foreach (corrupt[j]) begin
      bit [31:0] key = ((frame.base + frame.stride * 32'(corrupt[j])) >> 3) +
          32'(frame.tables[corrupt[j]].word_count() - 1);
      rx.mem.mem[key] ^= 64'h1;
    end
    rx.write_common();
    rx.write_frame(frame);
    rx.write_ctrl(1);
    rx.plan_commit(frame);
    rx.enable_and_lock();
    rx.stim.fill_noise(rx.rng, Amplitude);
    foreach (trigger_at[k]) void'(rx.plan_trigger(trigger_at[k]));

    // Receive expectations: clean lines, and TABLE_CRC without data on the corrupted ones
    rx.evaluate();
    foreach (rx.lines[j]) begin
      bit damaged = 1'b0;
      foreach (corrupt[i]) if (corrupt[i] == j) damaged = 1'b1;
      if (damaged ? rx.lines[j].valid || !rx.lines[j].exp_flags[FlagTableCrc] :
          !rx.lines[j].valid || rx.lines[j].exp_flags != 0)
        nbf_log::error($sformatf(
                       "plan: receive line %0d planned with flags 0x%04h, valid %0b",
                       j,
                       rx.lines[j].exp_flags,
                       rx.lines[j].valid
                       ));
      if (truncation_ok) rx.lines[j].dont_care[FlagTruncated] = 1'b1;
    end
  endtask

  // Output stalls. Half of them cover the whole output of a packet's last member, whose flow
  // line does not fit in the output FIFO, so the processor must hold the link. The others fall
  // anywhere in a line.
  task stalls();
    int heavy[$];
    int at[$];
    int cycles[$];
    if (stall_windows == 0) return;
    for (int k = 2; k < line_count; k++) begin
      int p = position_of(k);
      if (p >= cfg.iq_lines && (p - cfg.iq_lines) % cfg.ensemble == cfg.ensemble - 1)
        heavy.push_back(k);
    end
    for (int s = 0; s < stall_windows; s++) begin
      if (s % 2 == 0 && heavy.size() > 0) begin
        int k = heavy[(s/2)*heavy.size()/((stall_windows+1)/2)];
        at.push_back(trigger_at[k] + Lag);
        cycles.push_back(2 * length + rng.range(100, 600));
      end else begin
        int k = rng.range(1, line_count - 1);
        at.push_back(trigger_at[k] + Lag + rng.range(0, length));
        cycles.push_back(rng.range(300, 900));
      end
    end

    // In plan order
    while (at.size() > 0) begin
      int first = 0;
      foreach (at[j]) if (at[j] < at[first]) first = j;
      rx.adc.wait_index(at[first]);
      flow.sink.stall(flow.now() + 2, cycles[first]);
      nbf_log::info($sformatf(
                    "output stalled for %0d cycles from index %0d", cycles[first], at[first]));
      at.delete(first);
      cycles.delete(first);
    end
  endtask

  // Outputs of the block in reset in the middle of every cycle from the fall of its rst_ni to its
  // first cycle out of reset. It runs on until the third edge after the fall, and its outputs
  // are low from there to the third edge after the rise.
  task watch_reset(bit rx_alone);
    string block = rx_alone ? "receive" : "processor";
    forever begin
      longint c;
      longint k;
      bit in_reset;
      bit running;
      bit quiet;
      @(negedge flow.vif.clk);
      c = flow.vif.cycle;
      k = c - reset_fall;
      in_reset = k >= 3 && (reset_rise < 0 || c < reset_rise + 3);
      if (rx_alone) begin
        running = rx.apb.vif.pready === 1'b1 && rx.mem.vif.rready === 1'b1 &&
            rx.ctl.block_rst_n === 1'b1;
        quiet = flow.vif.s_tvalid === 1'b0 && rx.apb.vif.pready === 1'b0 &&
            rx.apb.vif.irq === 1'b0 && rx.mem.vif.arvalid === 1'b0 &&
            rx.mem.vif.rready === 1'b0 && rx.ctl.block_rst_n === 1'b0;
      end else begin
        running = flow.vif.pready === 1'b1 && flow.vif.block_rst_n === 1'b1;
        quiet = flow.vif.s_tready === 1'b0 && flow.vif.m_tvalid === 1'b0 &&
            flow.vif.pready === 1'b0 && flow.vif.irq === 1'b0 && flow.vif.block_rst_n === 1'b0;
      end
      if (in_reset && flow.vif.s_tvalid === 1'b1) offered_in_reset++;
      if (in_reset && !quiet)
        nbf_log::error($sformatf("%s block not quiet in cycle %0d after the fall of its rst_ni",
                                 block, k));
      else if (!in_reset && !running)
        nbf_log::error($sformatf("%s block not running in cycle %0d after the fall of its rst_ni",
                                 block, k));
      else quiet_checks++;
      if (reset_rise >= 0 && c >= reset_rise + 3) break;
    end
  endtask

  task reset_alone();
    bit rx_alone = name == "rx_reset";
    string block = rx_alone ? "receive" : "processor";
    while (mon.rx_lines.size() < reset_line ||
           (mon.rx_lines.size() == reset_line && mon.rx_beats < reset_beats))
      @(posedge flow.vif.clk);
    if (mon.rx_lines.size() != reset_line) begin
      nbf_log::error($sformatf("plan: link line %0d ended before the reset", reset_line));
      return;
    end
    @(posedge flow.vif.clk);
    #(reset_ns);
    reset_fall = flow.vif.cycle;
    shared_reset = 1'b0;
    if (rx_alone) rx.ctl.rst_n = 1'b0;
    else flow.vif.rst_n = 1'b0;
    nbf_log::info($sformatf("%s rst_ni falls in cycle %0d", block, reset_fall));
    fork
      watch_reset(rx_alone);
    join_none
    repeat (reset_cycles) @(posedge flow.vif.clk);
    #(reset_ns);
    reset_rise = flow.vif.cycle;
    if (rx_alone) rx.ctl.rst_n = 1'b1;
    else flow.vif.rst_n = 1'b1;
    repeat (4) @(posedge flow.vif.clk);
    shared_reset = 1'b1;

    // The line cut by the reset and the lines after it never end, because the receive block
    // stays idle. The processor is set up again as at the start.
    if (rx_alone) while (rx.sb.lines.size() > rx.sb.head) void'(rx.sb.lines.pop_back());
    else configure_flow();
  endtask

  // The processor takes the receive block's reset, except while one of them is reset alone
  task follow_reset();
    forever begin
      @(rx.ctl.rst_n);
      if (shared_reset) flow.vif.rst_n = rx.ctl.rst_n;
    end
  endtask

  task play();
    longint deadline;
    // A planted run flips one bit of the first beat the model compares
    if (plant) flow.sb.plant_at = 0;
    fork
      stalls();
    join_none
    if (name == "flow_reset" || name == "rx_reset") begin
      fork
        reset_alone();
      join_none
    end
    rx.run(1'b0);

    // Every receive line has crossed the link, so the model holds every beat still due
    rx.limit_cycles += drain_cycles + 2000;
    deadline = flow.now() + drain_cycles;
    while ((flow.model.expected.size() > 0 || flow.sb.seen.size() > 0) && flow.now() < deadline)
      @(flow.mon.stepped);
    if (flow.model.expected.size() > 0)
      nbf_log::error($sformatf(
                     "%0d expected output beats not sent %0d cycles after the last link line",
                     flow.model.expected.size(),
                     drain_cycles
                     ));
    flow.wait_cycles(700);
  endtask

  // Checks

  task check_counter(flow_counter_e counter, int expected, string what);
    bit [31:0] value;
    flow.read(12'(FlowRegCntBase + 4 * int'(counter)), value);
    if (value != 32'(expected))
      nbf_log::error($sformatf("%s reads %0d, the link lines give %0d", what, value, expected));
  endtask

  function int count_clean(bit kind);
    int n = 0;
    foreach (map.expected[j])
    if (j < mon.out_lines.size() && mon.out_lines[j].kind == kind && map.expected[j].kind == kind
        && mon.out_lines[j].up_flags == 0 && mon.out_lines[j].block == 0)
      n++;
    return n;
  endfunction

  task check();
    bit [31:0] status;
    int clean_iq, clean_flow;
    int link_lines = name == "rx_reset" ? reset_line : line_count;

    // A reset of the processor alone loses the lines in flight, which the line mapping does not
    // follow, so that test leaves the output lines to the processor model alone
    if (name == "flow_reset") begin
      check_flow_reset();
      return;
    end

    // Line mapping
    map.cfg = cfg;
    map.build(mon.rx_lines);
    if (plant && map.expected.size() > 0) begin
      int middle = map.expected.size() / 2;
      map.expected[middle].number = map.expected[middle].number ^ 16'h1;
    end
    map.compare(mon.out_lines);
    if (mon.rx_lines.size() != link_lines)
      nbf_log::error($sformatf(
                     "%0d receive lines on the link, %0d expected", mon.rx_lines.size(), link_lines
                     ));
    if (mon.rx_lines.size() == 0 || mon.rx_lines[0].at <= enable_at)
      nbf_log::error("the first receive line ended before the processor was enabled");
    foreach (mon.rx_lines[k])
      if (mon.rx_lines[k].beats != mon.rx_lines[k].delivered)
        nbf_log::error($sformatf(
                       "link line %0d: %0d data beats, the end-of-line beat reports %0d",
                       mon.rx_lines[k].number,
                       mon.rx_lines[k].beats,
                       mon.rx_lines[k].delivered
                       ));

    // Counters and status against the link
    check_counter(CntInputLines, map.input_lines, "CNT_INPUT_LINES");
    check_counter(CntIqLines, map.iq_lines, "CNT_IQ_LINES");
    check_counter(CntFlowLines, map.flow_lines, "CNT_FLOW_LINES");
    check_counter(CntGaps, map.gaps, "CNT_GAPS");
    check_counter(CntDiscarded, map.discarded, "CNT_DISCARDED");
    check_counter(CntLostPackets, map.lost_packets, "CNT_LOST_PACKETS");
    check_counter(CntRejected, 0, "CNT_REJECTED");
    flow.read(FlowRegStatus, status);
    if (!status[FlowStatusRunning] || !status[FlowStatusAligned] || status[FlowStatusCommitError])
      nbf_log::error($sformatf("processor STATUS 0x%02h at the end", status[4:0]));

    // What each test must have exercised
    clean_iq   = count_clean(1'b0);
    clean_flow = count_clean(1'b1);
    if (map.expected.size() == 0 || map.compared != map.expected.size())
      nbf_log::error($sformatf("%0d of %0d output lines mapped", map.compared, map.expected.size()
                     ));
    if (flow.sb.compared == 0 || flow.sb.lines_done == 0)
      nbf_log::error("no output beat compared with the processor model");
    case (name)
      "iq_frame":
      if (map.flow_lines != 0 || clean_iq < cfg.frame_size())
        nbf_log::error($sformatf("%0d clean I/Q lines and %0d flow lines", clean_iq, map.flow_lines
                       ));
      "packet_frame":
      if (clean_flow == 0 || clean_iq == 0)
        nbf_log::error($sformatf(
                       "%0d clean flow lines and %0d clean I/Q lines", clean_flow, clean_iq));
      "damaged_member": begin
        bit flow_hit = 1'b0;
        bit iq_hit = 1'b0;
        foreach (mon.out_lines[j]) begin
          nbf_flowpair_out_t o = mon.out_lines[j];
          if (o.kind && o.up_flags[FlagTableCrc] && o.block[BlockMemberInvalid]) flow_hit = 1'b1;
          if (!o.kind && o.up_flags == 16'(1 << FlagTableCrc) && o.beats == 0) iq_hit = 1'b1;
        end
        if (!flow_hit) nbf_log::error("no flow line with TABLE_CRC and MEMBER_INVALID");
        if (!iq_hit) nbf_log::error("no empty I/Q line with TABLE_CRC");
        if (clean_flow == 0) nbf_log::error("no clean flow line beside the damaged packet");
      end
      "output_backpressure":
      if (mon.out_stalled == 0 || mon.link_held == 0)
        nbf_log::error(
            $sformatf(
            "output stalled %0d cycles, link held %0d cycles", mon.out_stalled, mon.link_held));
      "rx_reset": check_reset_seen(rx_edges);
      default: ;
    endcase

    if (plant) $display("PLANT map=%0d model=%0d", map.mismatches, flow.sb.mismatches);
    nbf_log::info($sformatf(
                  "FLOWPAIR %0d link lines (%0d data beats), %0d output lines mapped (%0d I/Q, %0d flow, %0d clean I/Q, %0d clean flow), %0d beats against the model, output stalled %0d cycles, link held %0d cycles (longest %0d)",
                  mon.rx_lines.size(),
                  mon.link_beats - mon.rx_lines.size(),
                  map.compared,
                  map.iq_lines,
                  map.flow_lines,
                  clean_iq,
                  clean_flow,
                  flow.sb.compared,
                  mon.out_stalled,
                  mon.link_held,
                  mon.link_longest
                  ));
  endtask

  function void check_reset_seen(virtual nbf_edge_if edges);
    if (reset_fall < 0 || reset_rise < 0) nbf_log::error("the reset of one block never ran");
    if (quiet_checks == 0) nbf_log::error("no cycle of the reset checked");
    if (edges.changes == 0) nbf_log::error($sformatf("no %s output change seen", edges.name));
    nbf_log::info($sformatf(
                  "FLOWPAIR %s reset from cycle %0d to %0d, %0d cycles checked, %0d output changes, %0d between edges",
                  edges.name,
                  reset_fall,
                  reset_rise,
                  quiet_checks,
                  edges.changes,
                  edges.off_edge
                  ));
  endfunction

  // After a reset of the processor alone: every link line as the receive model has it, every
  // output beat as the processor model has it, and output lines again after the reset
  task check_flow_reset();
    bit [31:0] status;
    int after = 0;
    if (mon.rx_lines.size() != line_count)
      nbf_log::error($sformatf(
                     "%0d receive lines on the link, %0d triggered", mon.rx_lines.size(), line_count
                     ));
    foreach (mon.rx_lines[k])
      if (mon.rx_lines[k].beats != mon.rx_lines[k].delivered)
        nbf_log::error($sformatf(
                       "link line %0d: %0d data beats, the end-of-line beat reports %0d",
                       mon.rx_lines[k].number,
                       mon.rx_lines[k].beats,
                       mon.rx_lines[k].delivered
                       ));
    foreach (mon.out_lines[j]) if (mon.out_lines[j].at > reset_rise) after++;
    if (after == 0) nbf_log::error("no output line after the reset of the processor");
    if (flow.sb.compared == 0 || flow.sb.lines_done == 0)
      nbf_log::error("no output beat compared with the processor model");
    flow.read(FlowRegStatus, status);
    if (!status[FlowStatusRunning] || !status[FlowStatusAligned] || status[FlowStatusCommitError])
      nbf_log::error($sformatf("processor STATUS 0x%02h at the end", status[4:0]));
    check_reset_seen(flow_edges);
    if (offered_in_reset == 0)
      nbf_log::error("the receive block offered no beat while the processor was in reset");
    nbf_log::info($sformatf(
                  "FLOWPAIR %0d link lines, %0d output lines (%0d after the reset), %0d beats against the model, a beat offered in %0d cycles of the reset",
                  mon.rx_lines.size(),
                  mon.out_lines.size(),
                  after,
                  flow.sb.compared,
                  offered_in_reset
                  ));
  endtask

  task hang_watch();
    while (flow.now() < limit_cycles) @(flow.mon.stepped);
    nbf_log::error($sformatf("test still running after %0d cycles", limit_cycles));
    finish();
  endtask

  task run();
    fork
      follow_reset();
      flow.mon.run();
      flow.sink.run();
      flow.apb.idle();
      mon.run();
    join_none
    rx.start();
    fork
      hang_watch();
    join_none
    if (verbose) begin
      rx.verbose = 1'b1;
      flow.model.verbose = 1'b1;
      mon.verbose = 1'b1;
    end
    plan();
    if (nbf_log::errors == 0) begin
      configure_flow();
      configure_rx();
      play();
      check();
    end
    finish();
  endtask

  task finish();
    int errors;
    if (finished) return;
    finished = 1'b1;
    rx.sb.final_check();
    flow.sb.final_check();
    flow.summary();
    errors = nbf_log::errors + nbf_flow_log::errors;
    if (errors == 0) begin
      $display("TEST PASSED %s seed %0d", name, seed);
      $finish;
    end else begin
      $display("TEST FAILED %s seed %0d errors %0d", name, seed, errors);
      $fatal(1, "test failed");
    end
  endtask
endclass
