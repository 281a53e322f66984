// Register file of the model: shadow and committed settings, status, counters, log, interrupts

// Values of the registers that change without an APB write, as they stand in one cycle
typedef struct {
  bit [31:0] status;
  bit [31:0] irq_status;
  bit irq;
  bit [31:0] last_line;
  bit [31:0] last_flags;
  bit [31:0] last_info;
  bit [31:0] current;
  bit [31:0] errlog_head;
  bit [31:0] errlog_pop;
  bit [31:0] errlog_status;
  bit [31:0] counters[8];
  bit running;
} nbf_flow_view_t;

// A change of the register file's inputs, applied in its event cycle
typedef enum int {
  EvInputLine,
  EvDiscarded,
  EvGap,
  EvLostPacket,
  EvAligned,
  EvCurrent,
  EvRunning,
  EvIdle,
  EvPending,
  EvApply,
  EvOutLine
} nbf_flow_event_e;

typedef struct {
  nbf_flow_event_e kind;
  longint at;
  int value;
  int number;
  nbf_flow_line_rec_t rec;
} nbf_flow_event_t;

class nbf_flow_regs_model;
  localparam int RingSize = 8192;

  int nbeam;

  // APB-written state
  bit [31:0] shadow[int];
  bit [15:0] coef_shadow[64];
  bit enable;
  bit check_numbers;
  bit [8:0] irq_enable;

  // Committed set and commit state
  nbf_flow_cfg committed;
  nbf_flow_cfg pending_cfg;
  bit pending;
  bit commit_error;

  // State behind the views
  bit idle;
  bit running;
  bit aligned;
  int position;
  bit [15:0] last_no;
  bit [31:0] counters[8];
  bit [8:0] irq_status;
  bit [31:0] last_line;
  bit [31:0] last_flags;
  bit [31:0] last_info;
  nbf_flow_line_rec_t log[$];
  bit overflow;
  bit [15:0] lost;

  nbf_flow_event_t events[$];
  nbf_flow_view_t ring[RingSize];
  longint ring_at[RingSize];

  // Totals since the start of the test, never cleared
  int total_events[nbf_flow_event_e];

  function new(int nbeam);
    this.nbeam = nbeam;
    reset();
  endfunction

  static function int field_mask(int addr);
    case (addr)
      'h010:   return 'h7;
      'h014:   return 'hF;
      'h018:   return 'hFF_FFFF;
      'h01C:   return 'hFFF;
      'h020:   return 'hFF;
      'h024:   return 'h1F;
      'h028:   return 'h3;
      'h02C:   return 'h777;
      'h030:   return 'h1FFF;
      'h034:   return 'h3FF;
      'h038:   return 'hF;
      'h03C:   return 'hFFFF;
      'h040:   return 'hFFFF;
      'h044:   return 'hFFFF;
      default: return 0;
    endcase
  endfunction

  // 0 unmapped, 1 read-only, 2 read-write or write-only, 3 shadow, 4 FIR bank
  static function int kind(bit [11:0] addr);
    int a = int'({addr[11:2], 2'b00});
    if (a >= 'h100 && a <= 'h1FC) return 4;
    if (a >= 'h010 && a <= 'h044) return 3;
    if (a >= 'h090 && a <= 'h0AC) return 1;
    case (a)
      'h000, 'h004, 'h00C, 'h060, 'h064, 'h068, 'h06C, 'h080, 'h084, 'h088: return 1;
      'h008, 'h050, 'h054, 'h08C: return 2;
      default: return 0;
    endcase
  endfunction

  function void reset();
    nbf_flow_view_t v;
    shadow.delete();
    shadow['h010] = 32'(nbeam);
    shadow['h014] = 4;
    shadow['h018] = 0;
    shadow['h01C] = 1;
    shadow['h020] = 0;
    shadow['h024] = 8;
    shadow['h028] = 2;
    shadow['h02C] = 'h071;
    shadow['h030] = 0;
    shadow['h034] = 256;
    shadow['h038] = 1;
    shadow['h03C] = 0;
    shadow['h040] = 'h20DF;
    shadow['h044] = 0;
    foreach (coef_shadow[k]) coef_shadow[k] = 0;
    enable = 0;
    check_numbers = 1;
    irq_enable = 0;
    committed = shadow_cfg();
    pending_cfg = null;
    pending = 0;
    commit_error = 0;
    idle = 1;
    running = 0;
    aligned = 0;
    position = 0;
    last_no = 0;
    foreach (counters[i]) counters[i] = 0;
    irq_status = 0;
    last_line  = 0;
    last_flags = 0;
    last_info  = 0;
    log.delete();
    overflow = 0;
    lost = 0;
    events.delete();
    foreach (ring_at[i]) ring_at[i] = -1;
  endfunction

  function nbf_flow_cfg shadow_cfg();
    nbf_flow_cfg c = new();
    c.beams = int'(shadow['h010]);
    c.decim = int'(shadow['h014]);
    c.demod = int'(shadow['h018]);
    c.iq_lines = int'(shadow['h01C]);
    c.packets = int'(shadow['h020]);
    c.ensemble = int'(shadow['h024]);
    c.wall_taps = int'(shadow['h028]);
    c.wall_coef = int'(shadow['h02C]);
    c.flow_start = int'(shadow['h030]);
    c.flow_length = int'(shadow['h034]);
    c.range_avg = int'(shadow['h038]);
    c.threshold = int'(shadow['h03C]);
    c.invalid_mask = int'(shadow['h040]);
    c.origin = int'(shadow['h044]);
    foreach (coef_shadow[k]) c.coef[k] = int'(coef_shadow[k]);
    return c;
  endfunction

  // Commit rules, with the reason of the first rule broken
  function bit legal(nbf_flow_cfg c, output string why);
    int sum = 0;
    why = "";
    if (!(c.beams inside {1, 2, 4}) || c.beams > nbeam) why = "BEAMS";
    else if (!(c.decim inside {2, 4, 8})) why = "DECIMATION";
    else if (c.wall_taps < 1 || c.wall_taps > 3) why = "WALL_TAPS";
    else if (c.ensemble < 2 || c.ensemble > 16 || c.ensemble < c.wall_taps + 1) why = "ENSEMBLE";
    else if (c.flow_length < 1 || c.flow_length > 512) why = "FLOW_LENGTH";
    else if (c.flow_start + c.flow_length > 8192) why = "FLOW_START";
    else if (!(c.range_avg inside {1, 2, 4, 8})) why = "RANGE_AVG";
    else if (c.frame_size() < 1) why = "frame size";
    if (why == "") begin
      for (int k = 0; k < c.wall_taps; k++) sum += c.wall(k) < 0 ? -c.wall(k) : c.wall(k);
      if (sum > 4) why = "WALL_COEF";
    end
    return why == "";
  endfunction

  function void post(nbf_flow_event_e kind, longint at, int value = 0, int number = 0);
    nbf_flow_event_t e;
    e.kind = kind;
    e.at = at;
    e.value = value;
    e.number = number;
    events.push_back(e);
  endfunction

  function void post_line(longint at, nbf_flow_line_rec_t rec);
    nbf_flow_event_t e;
    e.kind = EvOutLine;
    e.at   = at;
    e.rec  = rec;
    events.push_back(e);
  endfunction

  function void count(int i);
    if (counters[i] == 32'hFFFF_FFFF) return;
    counters[i]++;
    if (counters[i] == 32'hFFFF_FFFF) irq_status[IrqCounterSat] = 1'b1;
  endfunction

  // Pslverr of an access, by the state of its access phase
  function bit access_error(bit write, bit [11:0] addr);
    int k = kind(addr);
    if (k == 0) return 1'b1;
    if (!write) return 1'b0;
    if (k == 1) return 1'b1;
    if ((k == 3 || k == 4) && pending) return 1'b1;
    return 1'b0;
  endfunction

  static function bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strb);
    bit [31:0] v = old;
    for (int b = 0; b < 4; b++) if (strb[b]) v[8*b+:8] = data[8*b+:8];
    return v;
  endfunction

  // Shadow, FIR bank, IRQ_ENABLE and CTRL bits other than COMMIT. The caller
  // handles COMMIT and ENABLE, which need the framer.
  function void write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    int a = int'({addr[11:2], 2'b00});
    int k = kind(addr);
    if (access_error(1'b1, addr)) return;
    if (k == 3) begin
      shadow[a] = merge(shadow[a], data, strb) & 32'(field_mask(a));
    end else if (k == 4) begin
      coef_shadow[(a-'h100)/4] = 16'(merge(32'(coef_shadow[(a-'h100)/4]), data, strb));
    end else if (a == 'h054) begin
      irq_enable = 9'(merge(32'(irq_enable), data, strb));
    end else if (a == 'h050) begin
      bit [31:0] clear = merge(0, data, strb);
      irq_status &= ~clear[8:0];
    end else if (a == 'h08C && strb[0]) begin
      if (data[0]) foreach (counters[i]) counters[i] = 0;
      if (data[1]) begin
        log.delete();
        overflow = 0;
        lost = 0;
      end
    end else if (a == 'h008 && strb[0]) begin
      check_numbers = data[2];
    end
  endfunction

  // A legal or illegal COMMIT in its access phase
  function bit commit(output string why);
    nbf_flow_cfg s = shadow_cfg();
    if (pending) begin
      why = "ignored, a commit is pending";
      return 1'b0;
    end
    if (!legal(s, why)) begin
      commit_error = 1'b1;
      count(CntRejected);
      irq_status[IrqCommitRejected] = 1'b1;
      return 1'b0;
    end
    commit_error = 1'b0;
    pending = 1'b1;
    pending_cfg = s;
    return 1'b1;
  endfunction

  function void pop();
    if (log.size() > 0) void'(log.pop_front());
  endfunction

  // Events of cycle c, after the APB effects of c
  function void step(longint c);
    nbf_flow_event_t rest[$];
    foreach (events[i]) begin
      if (events[i].at > c) begin
        rest.push_back(events[i]);
        continue;
      end
      apply(events[i]);
    end
    events = rest;
    snapshot(c + 1);
  endfunction

  function void apply(nbf_flow_event_t e);
    if (total_events.exists(e.kind)) total_events[e.kind]++;
    else total_events[e.kind] = 1;
    case (e.kind)
      EvInputLine: count(CntInputLines);
      EvDiscarded: count(CntDiscarded);
      EvGap: begin
        count(CntGaps);
        irq_status[IrqLineGap] = 1'b1;
      end
      EvLostPacket: begin
        count(CntLostPackets);
        irq_status[IrqPacketLost] = 1'b1;
      end
      EvAligned: aligned = 1'b1;
      EvCurrent: begin
        position = e.value;
        last_no  = 16'(e.number);
      end
      EvRunning: running = e.value != 0;
      EvIdle: begin
        if (e.value != 0 && !idle) irq_status[IrqIdle] = 1'b1;
        idle = e.value != 0;
      end
      EvPending: pending = e.value != 0;
      EvApply: begin
        pending = 1'b0;
        irq_status[IrqCommitApplied] = 1'b1;
      end
      EvOutLine: out_line(e.rec);
      default: ;
    endcase
  endfunction

  function void out_line(nbf_flow_line_rec_t r);
    bit damaged = r.up_flags != 0 || r.flags != 0;
    last_line  = {r.count, r.number};
    last_flags = {r.flags, r.up_flags};
    last_info  = {1'b1, 30'd0, r.kind};
    count(r.kind ? CntFlowLines : CntIqLines);
    irq_status[IrqLineDone] = 1'b1;
    if (damaged) begin
      count(CntDamaged);
      irq_status[IrqLineDamaged] = 1'b1;
      if (log.size() < FlowLogDepth) begin
        log.push_back(r);
      end else begin
        overflow = 1'b1;
        if (lost != 16'hFFFF) lost++;
        irq_status[IrqLogOverflow] = 1'b1;
      end
    end
  endfunction

  function nbf_flow_view_t view_now();
    nbf_flow_view_t v;
    v.status = {27'd0, commit_error, aligned, pending, running, idle};
    v.irq_status = {23'd0, irq_status};
    v.irq = |(irq_status & irq_enable);
    v.last_line = last_line;
    v.last_flags = last_flags;
    v.last_info = last_info;
    v.current = {last_no, 3'd0, 13'(position)};
    if (log.size() > 0) begin
      v.errlog_head = {1'b1, 14'd0, log[0].kind, log[0].number};
      v.errlog_pop  = {1'b1, 8'd0, log[0].flags[6:0], log[0].up_flags};
    end else begin
      v.errlog_head = 0;
      v.errlog_pop  = 0;
    end
    v.errlog_status = {lost, 7'd0, overflow, 4'd0, 4'(log.size())};
    v.counters = counters;
    v.running = running;
    return v;
  endfunction

  function void snapshot(longint c);
    int i = int'(c % RingSize);
    ring[i] = view_now();
    ring_at[i] = c;
  endfunction

  function bit view_at(longint c, output nbf_flow_view_t v);
    int i = int'(c % RingSize);
    if (c < 0 || ring_at[i] != c) return 1'b0;
    v = ring[i];
    return 1'b1;
  endfunction

  // Register value in a view; registers that only APB writes change come from the state
  function bit [31:0] value(nbf_flow_view_t v, bit [11:0] addr);
    int a = int'({addr[11:2], 2'b00});
    int k = kind(addr);
    if (k == 3) return shadow[a];
    if (k == 4) return 32'(coef_shadow[(a-'h100)/4]);
    if (a >= 'h090 && a <= 'h0AC) return v.counters[(a-'h090)/4];
    case (a)
      'h000:   return FlowIdValue;
      'h004:   return FlowVersionValue;
      'h008:   return {29'd0, check_numbers, 1'b0, enable};
      'h00C:   return v.status;
      'h050:   return v.irq_status;
      'h054:   return 32'(irq_enable);
      'h060:   return v.last_line;
      'h064:   return v.last_flags;
      'h068:   return v.last_info;
      'h06C:   return v.current;
      'h080:   return v.errlog_head;
      'h084:   return v.errlog_pop;
      'h088:   return v.errlog_status;
      default: return 0;
    endcase
  endfunction

  // Fields of the input side that may each trail by their own amount: a bit of
  // STATUS or IRQ_STATUS, the line number and the position in CURRENT, a counter
  static function void in_groups(bit [11:0] addr, bit [31:0] in_mask, ref bit [31:0] groups[$]);
    int a = int'({addr[11:2], 2'b00});
    groups.delete();
    if (a == 'h06C) begin
      groups.push_back(in_mask & 32'hFFFF_0000);
      groups.push_back(in_mask & 32'h0000_FFFF);
    end else if (a == 'h00C || a == 'h050) begin
      for (int b = 0; b < 32; b++) if (in_mask[b]) groups.push_back(32'd1 << b);
    end else begin
      groups.push_back(in_mask);
    end
  endfunction

  // Bits compared in the setup cycle, bits that follow the input side with a lag,
  // bits compared only once the block has settled, and bits never compared. The
  // position in CURRENT is open while the block is stopped, because the next line's
  // position is only found at the next alignment.
  static function void masks(bit [11:0] addr, bit running, output bit [31:0] in_mask,
                             output bit [31:0] loose_mask, output bit [31:0] open_mask);
    int a = int'({addr[11:2], 2'b00});
    in_mask = 0;
    loose_mask = 0;
    open_mask = 0;
    case (a)
      'h00C: begin
        in_mask = 32'h0C;
        loose_mask = 32'h03;
      end
      'h050: begin
        in_mask = 32'h1C;
        loose_mask = 32'h40;
      end
      'h06C: begin
        in_mask = 32'hFFFF_1FFF;
        if (!running) open_mask = 32'h0000_1FFF;
      end
      'h090, 'h0A0, 'h0A4, 'h0A8: in_mask = 32'hFFFF_FFFF;
      default: ;
    endcase
    in_mask &= ~(loose_mask | open_mask);
    loose_mask &= ~open_mask;
  endfunction
endclass
