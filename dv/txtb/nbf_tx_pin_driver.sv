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

  task run();
    vif.sync = 1'b0;
    vif.inhibit = 1'b0;
    vif.sample = 1'b0;
    forever begin
      @(vif.pin_cb);
      now = vif.pin_cb.cycle + 1;
      vif.pin_cb.sample <= 1'(now + phase);
      if (sync_level.exists(now)) begin
        vif.pin_cb.sync <= sync_level[now];
        sync_level.delete(now);
      end
      if (inhibit_level.exists(now)) begin
        vif.pin_cb.inhibit <= inhibit_level[now];
        inhibit_level.delete(now);
      end
    end
  endtask
endclass
