// Output sink: tready high, random or low in scheduled stalls
class nbf_flow_sink;
  virtual nbf_flow_if vif;
  nbf_flow_rng rng;
  int ready_percent = 100;
  bit stalls[longint];
  longint stall_cycles;
  bit ready_q;

  // Output beats taken, and the beat (counted from 0) before which tready stays low
  // until the cycle release_at
  longint taken;
  longint hold_before = -1;
  longint release_at = -1;
  bit waiting;

  function new(virtual nbf_flow_if vif, nbf_flow_rng rng);
    this.vif = vif;
    this.rng = rng;
  endfunction

  // tready low from cycle at for length cycles
  function void stall(longint at, int length);
    for (longint c = at; c < at + length; c++) stalls[c] = 1'b1;
  endfunction

  task run();
    vif.m_tready = 1'b1;
    forever begin
      longint now;
      @(vif.sink_cb);
      now = vif.sink_cb.cycle + 1;
      if (ready_q && vif.sink_cb.m_tvalid === 1'b1) taken++;
      waiting = hold_before >= 0 && taken == hold_before && vif.sink_cb.m_tvalid === 1'b1;
      ready_q = 1'b1;
      if (hold_before >= 0 && taken >= hold_before && now != release_at) begin
        ready_q = 1'b0;
      end else if (hold_before >= 0 && now == release_at) begin
        hold_before = -1;
        release_at  = -1;
      end else if (stalls.exists(now)) begin
        ready_q = 1'b0;
        stalls.delete(now);
      end else if (ready_percent < 100) begin
        ready_q = rng.chance(ready_percent);
      end
      if (!ready_q) stall_cycles++;
      vif.sink_cb.m_tready <= ready_q;
    end
  endtask
endclass
