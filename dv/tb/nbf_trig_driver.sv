// Trigger pulses at plan sample indices, in either cycle of the sample period
class nbf_trig_driver;
  virtual nbf_adc_if vif;
  nbf_adc_driver adc;
  int width = 1;
  // Per-trigger pulse width, and triggers whose pulse is split in two by a low glitch
  int width_of[int];
  bit split_of[int];
  bit verbose;
  longint cycle;

  function new(virtual nbf_adc_if vif, nbf_adc_driver adc);
    this.vif = vif;
    this.adc = adc;
  endfunction

  // The loop waits on the clocking block itself and counts its own edges. A
  // clocking-block drive from a process woken by any other event is dropped by
  // the simulator after the first one.
  task run();
    int next = 0;
    int high = 0;
    forever begin
      @(vif.cb);
      cycle++;
      if (adc.started && adc.stim != null && next < adc.stim.trig_index.size()) begin
        longint at = adc.base + 2 * longint'(adc.stim.trig_index[next])
                     + longint'(adc.stim.trig_phase[next]);
        if (cycle == at) begin
          high = width_of.exists(next) ? width_of[next] : width;
          if (split_of.exists(next))
            fork
              glitch();
            join_none
          if (verbose)
            nbf_log::info($sformatf(
                          "trigger %0d at index %0d phase %0d",
                          next,
                          adc.stim.trig_index[next],
                          adc.stim.trig_phase[next]
                          ));
          next++;
        end else if (cycle > at) begin
          nbf_log::error(
              $sformatf(
              "trigger %0d at index %0d was scheduled in the past", next, adc.stim.trig_index[next]
              ));
          next++;
        end
      end
      vif.cb.trig <= high > 0;
      if (high > 0) high--;
    end
  endtask

  // Drop the level between the two sampling edges of a two-cycle pulse, so the pin
  // sees two pulses that the block samples as one high level
  task glitch();
    #3;
    vif.trig = 1'b0;
    #3;
    vif.trig = 1'b1;
  endtask
endclass
