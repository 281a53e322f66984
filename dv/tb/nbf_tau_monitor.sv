// Lane delays of the delay generator against the model's accumulators
class nbf_tau_monitor;
  localparam int MaxOffset = 8;

  virtual nbf_probe_if vif;
  nbf_adc_driver adc;
  nbf_line lines[$];
  longint cycle;
  // The ports do not show where the block's own sample periods start, so we keep
  // every cycle offset that has matched so far and fail when none is left.
  bit [MaxOffset-1:0] alive = '1;
  int next_line[MaxOffset];
  longint checks[MaxOffset];
  string first_miss[MaxOffset];
  int last_dead = -1;
  bit off;

  function new(virtual nbf_probe_if vif, nbf_adc_driver adc);
    this.vif = vif;
    this.adc = adc;
  endfunction

  function void load(nbf_line expected[$]);
    lines.delete();
    if (off) return;
    foreach (expected[j])
    if (expected[j].valid && expected[j].len_eff > 0) lines.push_back(expected[j]);
  endfunction

  function void check(int d, longint at, const ref logic [NBEAM*NCH*13-1:0] taus);
    longint rel = at - adc.base - longint'(d);
    int r;
    nbf_line ln;
    int n;
    if (rel < 0) return;
    r = int'(rel >>> 1);
    while (next_line[d] < lines.size() && r >= lines[next_line[d]].w0 + Lag + lines[next_line[d]].len_eff)
    next_line[d]++;
    if (next_line[d] >= lines.size()) return;
    ln = lines[next_line[d]];
    n  = r - ln.w0 - Lag;
    if (n < 0) return;
    for (int b = 0; b < ln.num_beams(); b++) begin
      for (int c = ln.first; c < ln.first + ln.width; c++) begin
        int l = b * NCH + c;
        int expected;
        logic [12:0] seen;
        if (n < ln.table_seen.start[b][c]) continue;
        expected = int'(ln.tau_trace[l*ln.len_eff+n]);
        seen = taus[13*l+:13];
        checks[d]++;
        if (seen !== 13'(expected) || seen > 13'(TauMax)) begin
          alive[d] = 1'b0;
          last_dead = d;
          first_miss[d] = $sformatf(
              "line %0d index %0d beam %0d channel %0d: delay expected %0d seen %0d",
              ln.line_no,
              n,
              b,
              c,
              expected,
              seen
          );
          return;
        end
      end
    end
  endfunction

  task run();
    logic [NBEAM*NCH*13-1:0] taus;
    forever begin
      @(vif.cb);
      cycle++;
      if (!adc.started || alive == 0 || lines.size() == 0) continue;
      taus = vif.cb.lane_tau;
      for (int d = 0; d < MaxOffset; d++) if (alive[d]) check(d, cycle - 1, taus);
    end
  endtask

  function void final_check();
    if (lines.size() == 0) return;
    if (alive == 0) begin
      nbf_log::error($sformatf(
                     "lane delays match the model at no cycle offset, last offset %0d: %s",
                     last_dead,
                     first_miss[last_dead]
                     ));
      return;
    end
    for (int d = 0; d < MaxOffset; d++) begin
      if (alive[d]) begin
        if (checks[d] == 0) nbf_log::error("lane delays: no compute period was checked");
        else
          nbf_log::info($sformatf("lane delays: %0d lane periods match at offset %0d", checks[d], d
                        ));
        return;
      end
    end
  endfunction
endclass
