// Trigger pulses at plan sample indices, in either cycle of the sample period, with the skip
// qualifier that goes with each trigger and qualifier pulses of their own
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

  // Cycle of trigger k
  function longint trig_at(int k);
    return adc.base + 2 * longint'(adc.stim.trig_index[k]) + longint'(adc.stim.trig_phase[k]);
  endfunction

  // The other cycle of trigger k's sample period, where SkipOther puts the qualifier
  function longint other_at(int k);
    return adc.base + 2 * longint'(adc.stim.trig_index[k]) + longint'(!adc.stim.trig_phase[k]);
  endfunction

  function bit skip_other(int k);
    return k >= 0 && k < adc.stim.trig_skip.size() && adc.stim.trig_skip[k] == SkipOther;
  endfunction

  // The loop waits on the clocking block itself and counts its own edges. A
  // clocking-block drive from a process woken by any other event is dropped by
  // the simulator after the first one.
  task run();
    int next = 0;
    int high = 0;
    int skip_high = 0;
    int snext = 0;
    bit skip;
    forever begin
      @(vif.cb);
      cycle++;
      skip = 1'b0;
      if (adc.started && adc.stim != null) begin
        // The qualifier alone in the other cycle of the period of the trigger before or after
        if (skip_other(next - 1) && cycle == other_at(next - 1)) skip = 1'b1;
        if (next < adc.stim.trig_index.size() && skip_other(next) && cycle == other_at(next))
          skip = 1'b1;

        if (next < adc.stim.trig_index.size()) begin
          longint at = trig_at(next);
          if (cycle == at) begin
            nbf_skip_e mode = next < adc.stim.trig_skip.size() ? adc.stim.trig_skip[next] : SkipNone;
            high = width_of.exists(next) ? width_of[next] : width;
            skip_high = mode == SkipWith ? high : 0;
            if (split_of.exists(next))
              fork
                glitch();
              join_none
            if (verbose)
              nbf_log::info($sformatf(
                            "trigger %0d at index %0d phase %0d%s",
                            next,
                            adc.stim.trig_index[next],
                            adc.stim.trig_phase[next],
                            mode == SkipWith ? " with skip" : mode == SkipOther ? " with skip in the other cycle" : ""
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

        // Qualifier pulses with no trigger
        if (snext < adc.stim.skip_index.size()) begin
          longint at = adc.base + 2 * longint'(adc.stim.skip_index[snext])
                       + longint'(adc.stim.skip_phase[snext]);
          if (cycle == at) begin
            skip = 1'b1;
            if (verbose)
              nbf_log::info($sformatf(
                            "skip pulse %0d at index %0d phase %0d",
                            snext,
                            adc.stim.skip_index[snext],
                            adc.stim.skip_phase[snext]
                            ));
            snext++;
          end else if (cycle > at) begin
            nbf_log::error($sformatf(
                           "skip pulse %0d at index %0d was scheduled in the past",
                           snext,
                           adc.stim.skip_index[snext]
                           ));
            snext++;
          end
        end
      end
      vif.cb.trig <= high > 0;
      vif.cb.trig_skip <= skip || skip_high > 0;
      if (high > 0) high--;
      if (skip_high > 0) skip_high--;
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
