// Receive triggers, pulser activity, the stream's end-of-line beats and the timed sync and inhibit
// levels

typedef struct {
  longint at;
  bit sync;
  bit level;
} nbf_pair_level_t;

class nbf_pair_monitor;
  virtual nbf_pair_if pair;
  virtual nbf_axis_if axis;
  longint cycle;
  event tick;
  int sample_parity = -1;

  longint pulse_at[$];
  bit pulse_skip[$];
  longint drive_at[$];

  // End-of-line words with the data beats seen since the previous one
  bit [63:0] eol_word[$];
  int eol_data[$];
  longint eol_at[$];

  // Every stream beat in order, for the receive model
  bit [63:0] beat_data[$];
  bit [7:0] beat_user[$];
  bit beat_last[$];
  longint stream_cycle;
  int data_beats;
  bit ready_q;

  nbf_pair_level_t levels[$];
  longint sync_edges;
  bit verbose;

  function new(virtual nbf_pair_if pair, virtual nbf_axis_if axis);
    this.pair = pair;
    this.axis = axis;
  endfunction

  function void drive(longint at, bit sync, bit level);
    nbf_pair_level_t l;
    if (at <= cycle) nbf_log::error($sformatf("pair: level planned for cycle %0d at %0d", at, cycle));
    l.at = at;
    l.sync = sync;
    l.level = level;
    levels.push_back(l);
  endfunction

  // A sync edge in cycle at, held for eight cycles
  function void sync_edge(longint at);
    drive(at, 1'b1, 1'b1);
    drive(at + 8, 1'b1, 1'b0);
  endfunction

  // Cycle in which sample_i is high at or after c
  function longint on_sample(longint c);
    if (sample_parity < 0 || int'(c % 2) == sample_parity) return c;
    return c + 1;
  endfunction

  task run();
    fork
      run_link();
      run_stream();
    join_none
  endtask

  // Cycle c is the one that begins with the edge at which cycle becomes c, so the values sampled
  // at that edge belong to cycle c - 1 and a level driven there changes in cycle c.
  task run_link();
    pair.cb.sync <= 1'b0;
    pair.cb.inhibit <= 1'b0;
    forever begin
      @(pair.cb);
      cycle++;
      if (pair.cb.rst_n !== 1'b1) begin
        ->tick;
        continue;
      end
      if (pair.cb.rx_trig === 1'b1) begin
        pulse_at.push_back(cycle - 1);
        pulse_skip.push_back(pair.cb.rx_skip === 1'b1);
        if (verbose)
          nbf_log::info($sformatf("trigger %0d in cycle %0d, skip %0b", pulse_at.size() - 1,
                                  cycle - 1, pair.cb.rx_skip));
      end
      if (pair.cb.drive === 1'b1) drive_at.push_back(cycle - 1);
      if (pair.cb.sample === 1'b1) begin
        int p = int'((cycle - 1) % 2);
        if (sample_parity >= 0 && p != sample_parity)
          nbf_log::error($sformatf("pair: sample_i high in cycle %0d, off its phase", cycle - 1));
        sample_parity = p;
      end

      for (int k = 0; k < levels.size(); k++) begin
        if (levels[k].at != cycle) continue;
        if (levels[k].sync) begin
          pair.cb.sync <= levels[k].level;
          if (levels[k].level) sync_edges++;
        end else begin
          pair.cb.inhibit <= levels[k].level;
        end
        levels.delete(k);
        k--;
      end
      ->tick;
    end
  endtask

  task run_stream();
    axis.cb.tready <= 1'b0;
    forever begin
      @(axis.cb);
      stream_cycle++;
      if (!axis.rst_n) begin
        ready_q = 1'b0;
        axis.cb.tready <= 1'b0;
        continue;
      end
      if (axis.cb.tvalid === 1'b1 && ready_q) begin
        beat_data.push_back(axis.cb.tdata);
        beat_user.push_back(axis.cb.tuser);
        beat_last.push_back(axis.cb.tlast === 1'b1);
        if (axis.cb.tlast === 1'b1) begin
          eol_word.push_back(axis.cb.tdata);
          eol_data.push_back(data_beats);
          eol_at.push_back(stream_cycle - 1);
          if (verbose) nbf_log::info($sformatf("end of line 0x%016h", axis.cb.tdata));
          data_beats = 0;
        end else begin
          data_beats++;
        end
      end
      ready_q = 1'b1;
      axis.cb.tready <= 1'b1;
    end
  endtask
endclass
