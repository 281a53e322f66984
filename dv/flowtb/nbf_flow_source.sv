// Input stream source: lines of data beats and an end-of-line beat, with gaps and pauses

// One input line as the source plays it
class nbf_flow_src_line;
  bit [63:0] data[$];
  bit [63:0] eol;
  int gap_before;
  int spacing = 2;
  int pause_percent;
  int pause_max = 8;
endclass

class nbf_flow_source;
  virtual nbf_flow_if vif;
  nbf_flow_rng rng;
  nbf_flow_src_line lines[$];

  // Lines whose end-of-line beat was taken, and beats taken of the line being sent
  int lines_sent;
  int beats_sent;
  longint total_beats;
  longint last_take;
  bit noise = 1'b1;
  event taken;

  // Drive from members that hold still until the next edge, because the
  // simulator may read the right-hand side of a clocking drive only at the skew
  bit valid_q;
  bit [63:0] data_q;
  bit [7:0] user_q;
  bit last_q;
  bit eol_q;

  function new(virtual nbf_flow_if vif, nbf_flow_rng rng);
    this.vif = vif;
    this.rng = rng;
  endfunction

  function void add(nbf_flow_src_line l);
    lines.push_back(l);
  endfunction

  function bit busy();
    return valid_q || lines.size() > 0;
  endfunction

  task run();
    int pos = 0;
    bit started = 1'b0;
    longint next_at = 0;
    vif.s_tvalid = 1'b0;
    vif.s_tdata  = '0;
    vif.s_tuser  = '0;
    vif.s_tlast  = 1'b0;
    forever begin
      longint now;
      @(vif.src_cb);
      now = vif.src_cb.cycle + 1;
      if (valid_q && vif.src_cb.s_tready === 1'b1) begin
        valid_q = 1'b0;
        total_beats++;
        last_take = now - 1;
        if (eol_q) begin
          lines_sent++;
          beats_sent = 0;
          void'(lines.pop_front());
          pos = 0;
          started = 1'b0;
        end else begin
          beats_sent++;
          pos++;
        end
        next_at = now - 1 + (lines.size() > 0 ? lines[0].spacing : 2);
        ->taken;
      end
      if (!valid_q && lines.size() > 0) begin
        nbf_flow_src_line l = lines[0];
        if (!started) begin
          started = 1'b1;
          if (next_at < now) next_at = now;
          next_at += l.gap_before;
        end
        if (now >= next_at) begin
          if (l.pause_percent > 0 && rng.chance(l.pause_percent)) begin
            next_at = now + rng.range(1, l.pause_max);
          end else begin
            valid_q = 1'b1;
            eol_q   = pos >= l.data.size();
            data_q  = eol_q ? l.eol : l.data[pos];
            user_q  = {noise && rng.chance(20) ? 7'(rng.next()) : 7'd0, eol_q};
            last_q  = eol_q ? (!noise || !rng.chance(20)) : (noise && rng.chance(5));
          end
        end
      end
      vif.src_cb.s_tvalid <= valid_q;
      vif.src_cb.s_tdata  <= valid_q ? data_q : (noise ? rng.next() : 64'd0);
      vif.src_cb.s_tuser  <= valid_q ? user_q : 8'd0;
      vif.src_cb.s_tlast  <= valid_q ? last_q : 1'b0;
    end
  endtask

  // Wait until beat n (from 0, data beats only) of source line k has been taken
  task wait_beat(int k, int n);
    while (lines_sent < k || (lines_sent == k && beats_sent <= n)) @(taken);
  endtask

  task wait_lines(int k);
    while (lines_sent < k) @(taken);
  endtask
endclass
