// Delay generator testbench classes
package tb_delay_gen_pkg;
  import nbf_pkg::*;

  localparam int NCH = 8;
  localparam int NBEAM = 4;
  localparam int NL = NCH * NBEAM;
  localparam int CodesW = CodeW * NCH;
  localparam int ReadLatency = 4;
  localparam int SetupPeriods = Gap - 1;
  localparam int MaxBnd = 16383;
  localparam int TauTop = TauMax;
  localparam int MaxMessages = 8;

  typedef enum int {
    ProfileRun,
    ProfileEdges,
    ProfileClamp,
    ProfileShort,
    ProfileEmpty,
    ProfileRandom,
    ProfileTiny
  } profile_e;

  localparam int NumProfiles = 7;

  typedef struct {
    bit used;
    int tau0;
    int unit;
    bit dir;
  } lane_set_t;

  typedef struct {
    bit             clear;
    bit [NBEAM-1:0] beams;
    int             chan;
    bit [NBEAM-1:0] mbeams;
    int             mchan;
    lane_param_t    param;
  } lp_write_t;

  class dg_line;
    profile_e profile;
    int length;
    int beams_log2;
    int gap;
    int segs;
    int bnd[NBEAM][MaxSegs];
    bit [CodesW-1:0] codes[NBEAM][MaxSegs];
    int seg_at[NBEAM][int];
    lp_write_t writes[$];

    function new(profile_e profile);
      this.profile = profile;
      beams_log2   = $urandom_range(0, 2);
      gap          = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 6) : 0;
      if (profile == ProfileTiny && $urandom_range(0, 1) == 0) begin
        gap = $urandom_range(1, 12);
      end
      make_table();
      make_writes();
    endfunction

    // Length, segment count and boundaries
    function void make_table();
      int run_start;
      int run_len;
      bit edges;

      run_start = 0;
      run_len   = 0;
      edges     = 0;
      unique case (profile)
        ProfileRun: begin
          length    = $urandom_range(530, 800);
          segs      = MaxSegs;
          run_start = $urandom_range(1, 8);
          run_len   = MaxSegs;
        end
        ProfileEdges: begin
          length = $urandom_range(30, 300);
          segs   = $urandom_range(8, 80);
          edges  = 1;
        end
        ProfileClamp: begin
          length    = $urandom_range(200, 500);
          segs      = $urandom_range(150, 400);
          run_len   = $urandom_range(60, 140);
          run_start = $urandom_range(1, length - run_len);
        end
        ProfileShort: begin
          length = $urandom_range(1, 20);
          segs   = $urandom_range(0, 24);
          edges  = (length >= 3);
        end
        ProfileEmpty: begin
          length = $urandom_range(10, 120);
          segs   = 0;
        end
        ProfileTiny: begin
          length = $urandom_range(1, 2);
          segs   = $urandom_range(3, 40);
        end
        default: begin
          length = $urandom_range(1, 1400);
          segs   = $urandom_range(0, MaxSegs);
          if (segs >= 4 && length >= 8) begin
            run_len   = $urandom_range(2, (segs < length / 2 ? segs : length / 2) / 2 + 2);
            run_start = $urandom_range(1, length - run_len);
            edges     = 1'($urandom_range(0, 1));
          end
        end
      endcase
      if (edges && segs < run_len + 3) begin
        segs = run_len + 3;
      end

      for (int b = 0; b < NBEAM; b++) begin
        make_bounds(b, run_start, run_len, edges);
        make_codes(b);
      end
    endfunction

    // Strictly increasing boundaries of one beam, with the shared run and edges
    function void make_bounds(int b, int run_start, int run_len, bit edges);
      bit taken[int];
      int lowest;
      int near_limit;
      int value;
      int s;

      for (int i = 0; i < run_len && i < segs; i++) begin
        taken[run_start+i] = 1;
      end
      if (edges) begin
        if (length >= 2) begin
          taken[length-1] = 1;
        end
        taken[length]   = 1;
        taken[length+1] = 1;
      end

      // Tiny lines keep every boundary past the end, so no entry is ever used
      lowest     = (profile == ProfileTiny) ? length + 1 : 1;
      near_limit = length + 32;
      while (taken.num() < segs) begin
        if ($urandom_range(0, 9) < 8 && near_limit > 4 * segs) begin
          value = $urandom_range(lowest, near_limit);
        end else begin
          value = $urandom_range(lowest, MaxBnd);
        end
        taken[value] = 1;
      end

      s = 0;
      foreach (taken[key]) begin
        bnd[b][s]      = key;
        seg_at[b][key] = s;
        s++;
      end
    endfunction

    // Codes 0 to 2, biased toward steps when we want clamps
    function void make_codes(int b);
      int code;

      for (int s = 0; s < segs; s++) begin
        for (int c = 0; c < NCH; c++) begin
          if (profile == ProfileClamp) begin
            code = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 1) : 2;
          end else begin
            code = $urandom_range(0, 2);
          end
          codes[b][s][c*CodeW+:CodeW] = CodeW'(code);
        end
      end
    endfunction

    function lane_param_t random_param(bit legal);
      lane_param_t param;
      int kind;

      param.weight = WeightW'($urandom);
      param.start  = IdxW'($urandom);
      if (!legal) begin
        param.tau0 = TauW'($urandom);
        param.unit = UnitW'($urandom);
        param.dir  = 1'($urandom);
        return param;
      end

      kind = $urandom_range(0, 2);
      param.unit = UnitW'($urandom_range(1, 4));
      param.dir = 1'($urandom);
      unique case (kind)
        0: param.tau0 = TauW'($urandom_range(0, 24));
        1: param.tau0 = TauW'($urandom_range(TauTop - 24, TauTop));
        default: param.tau0 = TauW'($urandom_range(0, TauTop));
      endcase
      if (profile == ProfileClamp && kind != 2) begin
        param.dir = (kind == 0);
      end
      return param;
    endfunction

    function lp_write_t random_write(int chan, int beam, bit legal);
      lp_write_t wr;

      wr.clear  = 0;
      wr.chan   = chan;
      wr.beams  = NBEAM'(1 << beam);
      wr.mchan  = $urandom_range(0, NCH - 1);
      wr.mbeams = '0;
      if ($urandom_range(0, 2) == 0) begin
        wr.beams |= NBEAM'($urandom);
      end
      if ($urandom_range(0, 2) == 0) begin
        wr.mbeams = NBEAM'($urandom);
      end
      wr.param = random_param(legal);
      return wr;
    endfunction

    // Lane parameter bus traffic for this line's next-line set
    function void make_writes();
      lp_write_t wr;
      int order[NL];
      bit covered[NL];

      wr = '{default: 0};
      wr.clear = 1;
      writes.push_back(wr);

      // A rejected table leaves writes behind that the next clear removes
      if ($urandom_range(0, 3) == 0) begin
        int leftover;
        leftover = $urandom_range(1, 12);
        repeat (leftover) begin
          int chan;
          int beam;
          chan = $urandom_range(0, NCH - 1);
          beam = $urandom_range(0, NBEAM - 1);
          writes.push_back(random_write(chan, beam, 0));
        end
        writes.push_back(wr);
      end

      foreach (order[i]) begin
        order[i] = i;
      end
      order.shuffle();
      foreach (covered[i]) begin
        covered[i] = 0;
      end
      foreach (order[i]) begin
        int lane;
        lp_write_t lane_wr;

        lane = order[i];
        if (covered[lane] || $urandom_range(0, 6) == 0) begin
          continue;
        end
        lane_wr = random_write(lane % NCH, lane / NCH, 1);
        for (int b = 0; b < NBEAM; b++) begin
          if (lane_wr.beams[b]) covered[b*NCH+lane_wr.chan] = 1;
          if (lane_wr.mbeams[b]) covered[b*NCH+lane_wr.mchan] = 1;
        end
        writes.push_back(lane_wr);
      end
    endfunction
  endclass

  // Table-fetch segment read port with its four-cycle latency
  class dg_seg_port;
    typedef struct {
      int     due;
      int     idx;
      dg_line table_ref;
    } request_t;

    request_t queue  [NBEAM][$];
    dg_line   active;

    function void request(int cycle, int beam, int idx);
      request_t req;
      req.due       = cycle + ReadLatency;
      req.idx       = idx;
      req.table_ref = active;
      queue[beam].push_back(req);
    endfunction

    // Returns 1 and the entry when a read is due in this cycle
    function bit respond(int cycle, int beam, output int bnd, output bit [CodesW-1:0] codes);
      request_t req;

      bnd   = $urandom_range(0, MaxBnd);
      codes = CodesW'({$urandom, $urandom});
      if (queue[beam].size() == 0 || queue[beam][0].due != cycle) begin
        return 0;
      end
      req = queue[beam].pop_front();
      if (req.table_ref != null && req.idx < req.table_ref.segs) begin
        bnd   = req.table_ref.bnd[beam][req.idx];
        codes = req.table_ref.codes[beam][req.idx];
      end
      return 1;
    endfunction
  endclass

  typedef virtual tb_delay_gen_if #(
      .NCH  (NCH),
      .NBEAM(NBEAM)
  ) dg_vif_t;

  class dg_env;
    typedef enum int {
      StIdle,
      StSetup,
      StCompute,
      StGap
    } state_e;

    dg_vif_t vif;
    dg_seg_port port;
    dg_line lines[$];
    int num_lines;

    // Sequencing
    int cycle;
    bit phase;
    state_e state;
    int left;
    int n;
    int next_line;
    int cur;
    line_timing_t lt;
    line_cfg_t cfg;
    bit finished;
    int idle_periods;
    bit reads_allowed;

    // Lane parameter bus
    int send;
    int send_pos;
    int send_wait;
    bit wrote;
    lp_write_t driven;

    // Reference model
    lane_set_t next_set[NL];
    lane_set_t active_set[NL];
    int tau[NL];
    int tau_next[NL];
    int next_idx[NBEAM];

    // Results
    int errors;
    int messages;
    int clamps_seen;
    int clamps_expected;
    int passed;
    int failed;

    // Coverage
    int updates;
    int clamp_low;
    int clamp_high;
    int run;
    int longest_run;
    int edge_applied;
    int edge_skipped;
    int stale_returns;
    int tau_checks;
    int step_checks;
    int idle_checks;

    function new(dg_vif_t vif, int num_lines);
      this.vif       = vif;
      this.num_lines = num_lines;
      port           = new();
      for (int i = 0; i < num_lines; i++) begin
        profile_e profile;
        dg_line   line;
        profile = (i < NumProfiles) ? profile_e'(i) :
            profile_e'($urandom_range(0, NumProfiles - 1));
        line = new(profile);
        lines.push_back(line);
      end
      foreach (next_set[l]) begin
        next_set[l] = '{default: 0};
        active_set[l] = '{default: 0};
        tau[l] = 0;
        tau_next[l] = 0;
      end
      cur       = -1;
      next_line = 0;
      send      = 0;
      send_pos  = 0;
      send_wait = 3;
      state     = StIdle;
    endfunction

    function void error(string text);
      errors++;
      if (messages < MaxMessages) begin
        $display("ERROR cycle %0d line %0d: %s", cycle, cur, text);
      end
      messages++;
    endfunction

    // Idle values, with don't-care fields random
    function void drive_idle();
      vif.lp_clear_i  = 0;
      vif.lp_wr_i     = 0;
      vif.lp_beams_i  = NBEAM'($urandom);
      vif.lp_chan_i   = 6'($urandom);
      vif.lp_mbeams_i = NBEAM'($urandom);
      vif.lp_mchan_i  = 6'($urandom);
      vif.lp_i        = lane_param_t'($bits(lane_param_t)'({$urandom, $urandom}));
    endfunction

    task automatic reset();
      vif.rst_ni      = 0;
      vif.phase_i     = 0;
      vif.lt_i        = '0;
      vif.cfg_i       = '0;
      vif.seg_count_i = '0;
      vif.seg_valid_i = '0;
      vif.seg_bnd_i   = '0;
      vif.seg_codes_i = '0;
      drive_idle();
      repeat (5) @(negedge vif.clk_i);
      vif.rst_ni = 1;
    endtask

    // Line timing of the period that starts now
    function void start_period();
      lt          = line_timing_t'($bits(line_timing_t)'({$urandom, $urandom}));
      lt.swap     = 0;
      lt.activate = 0;
      lt.start    = 0;
      lt.compute  = 0;
      lt.first    = 0;
      lt.last     = 0;

      if (state == StSetup && left == 0) begin
        state = StCompute;
        n     = 0;
      end
      if (state == StCompute && n == lines[cur].length) begin
        state = StGap;
        left  = lines[cur].gap;
      end
      if (state == StGap && left == 0) begin
        state = StIdle;
      end

      unique case (state)
        StIdle: begin
          if (next_line < num_lines && send == next_line && send_pos == lines[send].writes.size()) begin
            lt.swap     = 1;
            lt.activate = 1;
            lt.line_no  = LineW'(next_line);
            state       = StSetup;
            left        = SetupPeriods;
          end else if (next_line == num_lines) begin
            idle_periods++;
            finished = (idle_periods > 24);
          end
        end
        StSetup: begin
          lt.start = (left == SetupPeriods);
          left--;
        end
        StCompute: begin
          lt.compute = 1;
          lt.n       = IdxW'(n);
          lt.first   = (n == 0);
          lt.last    = (n == lines[cur].length - 1);
          n++;
        end
        default: begin
          left--;
        end
      endcase
    endfunction

    function void drive();
      int bnd;
      bit [CodesW-1:0] codes;

      vif.phase_i = phase;
      vif.lt_i    = lt;
      vif.cfg_i   = cfg;
      vif.seg_count_i = (port.active == null) ? '0 : SegCntW'(port.active.segs);
      for (int b = 0; b < NBEAM; b++) begin
        vif.seg_valid_i[b] = port.respond(cycle, b, bnd, codes);
        vif.seg_bnd_i[b*BndW+:BndW] = BndW'(bnd);
        vif.seg_codes_i[b*CodesW+:CodesW] = codes;
      end

      wrote = 0;
      drive_idle();
      if (send < num_lines && send_pos < lines[send].writes.size()) begin
        if (send_wait > 0) begin
          send_wait--;
        end else begin
          driven         = lines[send].writes[send_pos];
          vif.lp_clear_i = driven.clear;
          vif.lp_wr_i    = !driven.clear;
          if (!driven.clear) begin
            vif.lp_beams_i  = driven.beams;
            vif.lp_chan_i   = 6'(driven.chan);
            vif.lp_mbeams_i = driven.mbeams;
            vif.lp_mchan_i  = 6'(driven.mchan);
            vif.lp_i        = driven.param;
          end
          wrote     = 1;
          send_wait = $urandom_range(0, 2);
        end
      end
    endfunction

    function string where();
      if (state == StCompute) return $sformatf("compute n=%0d", lt.n);
      return "outside compute";
    endfunction

    // Output checks in the settled cycle
    function void check();
      for (int l = 0; l < NL; l++) begin
        int got;
        // Lanes of beams beyond the line's beam count take no part in it
        if (cur >= 0 && l / NCH >= (1 << lines[cur].beams_log2)) continue;
        got = int'(vif.lane_tau_o[l*TauW+:TauW]);
        tau_checks += int'(cur >= 0);
        if (cur >= 0 && got != tau[l]) begin
          error($sformatf("lane %0d tau %0d, expected %0d (%s)", l, got, tau[l], where()));
        end
        if (cur >= 0 && phase && state == StCompute) begin
          int expected;
          expected = 1 + tau_next[l] / 16 - tau[l] / 16;
          got = int'(vif.lane_step_o[l*StepW+:StepW]);
          step_checks++;
          if (got != expected) begin
            error($sformatf("lane %0d step %0d, expected %0d at n=%0d", l, got, expected, lt.n));
          end
        end
      end

      if (vif.clamp_o) begin
        clamps_seen++;
      end

      // No reads between lines
      if (!reads_allowed) begin
        idle_checks++;
        if (vif.seg_rd_o != '0) begin
          error($sformatf("segment read %b outside a line", vif.seg_rd_o));
        end
      end

      for (int b = 0; b < NBEAM; b++) begin
        int idx;
        if (!vif.seg_rd_o[b]) continue;
        idx = int'(vif.seg_idx_o[b*SegIdxW+:SegIdxW]);
        if (phase) begin
          error($sformatf("beam %0d reads in phase 1", b));
        end
        if (port.active == null || idx >= port.active.segs) begin
          error($sformatf("beam %0d reads entry %0d past the segment count", b, idx));
        end
        if (idx != next_idx[b]) begin
          error($sformatf("beam %0d reads entry %0d, expected %0d", b, idx, next_idx[b]));
        end
        next_idx[b] = idx + 1;
        port.request(cycle, b, idx);
      end
    endfunction

    // Next delays of compute n, following the stair-step rule
    function void evaluate();
      dg_line line;
      int index;
      bit clamped;
      bit all_hit;

      line    = lines[cur];
      index   = int'(lt.n);
      clamped = 0;
      all_hit = 1;
      foreach (tau[l]) tau_next[l] = tau[l];

      // Boundaries at the length have no effect
      if (lt.last) begin
        for (int b = 0; b < NBEAM; b++) begin
          if (line.seg_at[b].exists(index + 1)) edge_skipped++;
        end
        run = 0;
        return;
      end

      for (int b = 0; b < NBEAM; b++) begin
        int s;
        if (!line.seg_at[b].exists(index + 1)) begin
          all_hit = 0;
          continue;
        end
        if (index + 1 == line.length - 1) edge_applied++;
        s = line.seg_at[b][index+1];
        for (int c = 0; c < NCH; c++) begin
          int l;
          int code;
          int value;
          l = b * NCH + c;
          if (!active_set[l].used) continue;
          code  = int'(line.codes[b][s][c*CodeW+:CodeW]);
          value = tau[l] + (active_set[l].dir ? -1 : 1) * code * active_set[l].unit;
          updates++;
          if (value < 0 || value > TauTop) begin
            if (b < (1 << line.beams_log2)) clamped = 1;
            if (value < 0) clamp_low++;
            else clamp_high++;
            value = (value < 0) ? 0 : TauTop;
          end
          tau_next[l] = value;
        end
      end
      clamps_expected += int'(clamped);
      run = all_hit ? run + 1 : 0;
      if (run > longest_run) longest_run = run;
    endfunction

    function void close_line();
      // Errors before the first activate belong to no line
      if (cur < 0) begin
        if (errors != 0) begin
          failed++;
          $display("FAIL before the first line: %0d errors", errors);
        end
        return;
      end
      if (clamps_seen != clamps_expected) begin
        error($sformatf("%0d clamp pulses, expected %0d", clamps_seen, clamps_expected));
      end
      if (errors == 0) begin
        passed++;
      end else begin
        failed++;
        $display("FAIL line %0d (profile %s, length %0d, %0d segments): %0d errors", cur,
                 lines[cur].profile.name(), lines[cur].length, lines[cur].segs, errors);
      end
    endfunction

    function void activate();
      close_line();
      cur = next_line;
      next_line++;
      errors          = 0;
      messages        = 0;
      clamps_seen     = 0;
      clamps_expected = 0;
      run             = 0;
      foreach (tau[l]) begin
        active_set[l] = next_set[l];
        tau[l] = next_set[l].used ? next_set[l].tau0 : 0;
      end
      foreach (next_idx[b]) next_idx[b] = 0;
      foreach (port.queue[b]) stale_returns += port.queue[b].size();
      port.active    = lines[cur];
      cfg            = line_cfg_t'($bits(line_cfg_t)'($urandom));
      cfg.beams_log2 = 2'(lines[cur].beams_log2);
      if (cur + 1 < num_lines) begin
        send      = cur + 1;
        send_pos  = 0;
        send_wait = $urandom_range(0, 8);
      end
    endfunction

    // Model updates at the clock edge that ends this cycle
    function void commit();
      if (wrote) begin
        if (driven.clear) begin
          foreach (next_set[l]) next_set[l].used = 0;
        end else begin
          for (int b = 0; b < NBEAM; b++) begin
            for (int c = 0; c < NCH; c++) begin
              if ((driven.beams[b] && driven.chan == c) || (driven.mbeams[b] && driven.mchan == c)) begin
                next_set[b*NCH+c] = '{
                    1,
                    int'(driven.param.tau0),
                    int'(driven.param.unit),
                    driven.param.dir
                };
              end
            end
          end
        end
        send_pos++;
      end

      if (!phase && lt.compute) begin
        evaluate();
      end
      if (phase && lt.activate) begin
        activate();
        reads_allowed = 1;
      end
      if (phase && lt.compute && lt.last) begin
        reads_allowed = 0;
      end
      if (phase && lt.compute) begin
        foreach (tau[l]) tau[l] = tau_next[l];
      end
    endfunction

    task automatic run_lines();
      reset();
      while (!finished) begin
        @(negedge vif.clk_i);
        if (!phase) start_period();
        drive();
        #1;
        check();
        commit();
        phase = !phase;
        cycle++;
      end
      close_line();
    endtask

    // Coverage goals that a passing run must reach
    function int coverage_failures();
      int missing;
      missing = 0;
      $display("coverage: %0d lane updates, %0d clamps low, %0d clamps high, longest run %0d",
               updates, clamp_low, clamp_high, longest_run);
      $display("coverage: %0d boundaries at the last index, %0d at the length, %0d stale returns",
               edge_applied, edge_skipped, stale_returns);
      $display("checks: %0d delays, %0d steps, %0d cycles between lines", tau_checks, step_checks,
               idle_checks);
      if (clamp_low == 0 || clamp_high == 0) missing++;
      if (longest_run < 256) missing++;
      if (edge_applied == 0 || edge_skipped == 0) missing++;
      if (passed + failed != num_lines) missing++;
      if (tau_checks == 0 || step_checks == 0 || idle_checks == 0) missing++;
      return missing;
    endfunction
  endclass

endpackage
