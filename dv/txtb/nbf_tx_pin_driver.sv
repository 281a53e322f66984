// Sample grid, sync and inhibit, each change placed in a chosen cycle
class nbf_tx_pin_driver;
  virtual nbf_tx_if vif;
  bit phase;
  bit sync_level[longint];
  bit inhibit_level[longint];
  longint now;

  function new(virtual nbf_tx_if vif, bit phase);
    this.vif = vif;
    this.phase = phase;
  endfunction

  // High in cycle at, low from at + width
  function void sync_pulse(longint at, int width = 2);
    sync_level[at] = 1'b1;
    sync_level[at+width] = 1'b0;
  endfunction

  function void inhibit_pulse(longint at, int width);
    inhibit_level[at] = 1'b1;
    inhibit_level[at+width] = 1'b0;
  endfunction

  function void inhibit_set(longint at, bit value);
    inhibit_level[at] = value;
  endfunction

  // Drive from members that hold still until the next edge, because the
  // simulator may read the right-hand side of a clocking drive only at the skew
  bit sync_q;
  bit inhibit_q;
  bit sample_q;

  task run();
    vif.sync = 1'b0;
    vif.inhibit = 1'b0;
    vif.sample = 1'b0;
    forever begin
      @(vif.pin_cb);
      now = vif.pin_cb.cycle + 1;
      sample_q = 1'(now + phase);
      if (sync_level.exists(now)) begin
        sync_q = sync_level[now];
        sync_level.delete(now);
      end
      if (inhibit_level.exists(now)) begin
        inhibit_q = inhibit_level[now];
        inhibit_level.delete(now);
      end
      vif.pin_cb.sample <= sample_q;
      vif.pin_cb.sync <= sync_q;
      vif.pin_cb.inhibit <= inhibit_q;
    end
  endtask
endclass
