// Receive lines on the link and output lines of the processor, with the stalls of both streams
class nbf_flowpair_monitor;
  virtual nbf_flow_if vif;
  nbf_scoreboard rx_sb;
  nbf_axis_sink rx_sink;
  bit verbose;
  longint cycle;

  nbf_flowpair_rx_t rx_lines[$];
  nbf_flowpair_out_t out_lines[$];

  // Line in progress on each stream
  int rx_beats;
  int out_beats;
  int out_flow_beats;

  // Beats and stall cycles
  longint link_beats;
  longint link_held;
  longint link_longest;
  longint link_run;
  longint out_stalled;

  function new(virtual nbf_flow_if vif, nbf_scoreboard rx_sb, nbf_axis_sink rx_sink);
    this.vif = vif;
    this.rx_sb = rx_sb;
    this.rx_sink = rx_sink;
  endfunction

  function void link_beat(longint c, bit [63:0] data, bit [7:0] user, bit last);
    link_beats++;
    rx_sb.put(data, user, last);
    if (!user[0]) begin
      rx_beats++;
      return;
    end
    begin
      nbf_flowpair_rx_t r;
      r.number = data[15:0];
      r.flags = data[47:32];
      r.beats = rx_beats;
      r.delivered = int'(data[30:16]);
      r.at = c;
      rx_lines.push_back(r);
      if (verbose)
        nbf_log::info($sformatf(
                      "link: line %0d with %0d data beats, flags 0x%04h", r.number, r.beats, r.flags
                      ));
    end
    rx_beats = 0;
  endfunction

  function void out_beat(longint c, bit [63:0] data, bit [7:0] user, bit last);
    if (!user[0]) begin
      out_beats++;
      if (user[1]) out_flow_beats++;
      return;
    end
    begin
      nbf_flowpair_out_t o;
      o.kind = user[1];
      o.number = data[15:0];
      o.count = int'(data[31:16]);
      o.up_flags = data[47:32];
      o.block = data[63:48];
      o.beats = out_beats;
      o.wrong_kind = o.kind ? out_beats - out_flow_beats : out_flow_beats;
      o.at = c;
      out_lines.push_back(o);
      if (verbose)
        nbf_log::info($sformatf(
                      "output: %s line %0d with %0d data beats, flags 0x%04h 0x%04h",
                      o.kind ? "flow" : "I/Q",
                      o.number,
                      o.beats,
                      o.up_flags,
                      o.block
                      ));
    end
    out_beats = 0;
    out_flow_beats = 0;
  endfunction

  task run();
    forever begin
      @(vif.mon);
      cycle = vif.mon.cycle;

      // No beat crosses the link while the processor is in reset, and a link line in progress
      // goes on after a reset of the processor alone
      if (vif.mon.block_rst_n !== 1'b1) begin
        out_beats = 0;
        out_flow_beats = 0;
        link_run = 0;
        continue;
      end

      // Link. The receive environment's sink never sees a beat, so the cycles in which the
      // processor holds the link are added to its stall count, which moves the end-of-line
      // deadlines of its scoreboard.
      if (vif.mon.s_tvalid === 1'b1 && vif.mon.s_tready === 1'b1) begin
        link_beat(cycle, vif.mon.s_tdata, vif.mon.s_tuser, vif.mon.s_tlast === 1'b1);
        link_run = 0;
      end else if (vif.mon.s_tvalid === 1'b1) begin
        link_held++;
        rx_sink.stalls++;
        link_run++;
        if (link_run > link_longest) link_longest = link_run;
      end else begin
        link_run = 0;
      end

      // Processor output
      if (vif.mon.m_tvalid === 1'b1 && vif.mon.m_tready === 1'b1)
        out_beat(cycle, vif.mon.m_tdata, vif.mon.m_tuser, vif.mon.m_tlast === 1'b1);
      else if (vif.mon.m_tvalid === 1'b1) out_stalled++;
    end
  endtask
endclass
