// AXI4-Stream sink with programmable backpressure
typedef enum {
  ReadyAlways,
  ReadyRandom,
  ReadyStalls
} nbf_ready_e;

class nbf_axis_sink;
  virtual nbf_axis_if vif;
  nbf_rng rng;
  nbf_scoreboard sb;
  nbf_ready_e mode = ReadyAlways;
  int ready_percent = 75;
  int stall_len = 40;
  int stall_every = 300;
  longint cycle;
  longint stalls;
  int fd = 0;
  nbf_adc_driver adc;
  int stall_first = -1;
  int stall_last = -2;
  bit verbose;
  bit ready_q;
  // Plan index windows with their own ready percentage, 0 for a stall
  int window_first[$];
  int window_last[$];
  int window_percent[$];

  function new(virtual nbf_axis_if vif, nbf_rng rng, nbf_scoreboard sb);
    this.vif = vif;
    this.rng = rng;
    this.sb  = sb;
  endfunction

  // Beats in the shared text format
  function void record(bit [63:0] data, bit [7:0] user, bit last);
    if (fd == 0 || sb.head >= sb.lines.size()) return;
    if (!last) begin
      $fwrite(fd, "D %0d %0d", sb.lines[sb.head].line_no, sb.lines[sb.head].beats_seen);
      for (int b = 0; b < 4; b++) $fwrite(fd, " %0d", int'(shortint'(data[16*b+:16])));
      $fwrite(fd, " %0d\n", user);
    end else begin
      $fwrite(fd, "E %0d %0d %04h\n", data[15:0], data[30:16], data[47:32]);
    end
  endfunction

  function int window_at(int index);
    foreach (window_first[k])
    if (index >= window_first[k] && index <= window_last[k]) return window_percent[k];
    return -1;
  endfunction

  task run();
    forever begin
      @(vif.cb);
      cycle++;
      if (!vif.rst_n) begin
        ready_q = 1'b0;
        vif.cb.tready <= 1'b0;
        continue;
      end

      if (vif.cb.tvalid === 1'b1) begin
        if (ready_q) begin
          if (verbose && vif.cb.tlast)
            nbf_log::info($sformatf("end of line 0x%016h", vif.cb.tdata));
          record(vif.cb.tdata, vif.cb.tuser, vif.cb.tlast);
          sb.put(vif.cb.tdata, vif.cb.tuser, vif.cb.tlast);
        end else begin
          stalls++;
        end
      end
      sb.check_deadline(cycle, stalls);

      if (adc != null && adc.started && adc.index() >= stall_first && adc.index() <= stall_last)
        ready_q = 1'b0;
      else if (adc != null && adc.started && window_at(adc.index()) >= 0)
        ready_q = rng.chance(window_at(adc.index()));
      else
        case (mode)
          ReadyAlways: ready_q = 1'b1;
          ReadyRandom: ready_q = rng.chance(ready_percent);
          default: ready_q = (cycle % longint'(stall_every)) >= longint'(stall_len);
        endcase
      vif.cb.tready <= ready_q;
    end
  endtask
endclass
