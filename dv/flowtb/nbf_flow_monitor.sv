// Samples the ports every cycle and steps the model and the scoreboard
class nbf_flow_monitor;
  virtual nbf_flow_if vif;
  nbf_flow_model model;
  nbf_flow_scoreboard sb;
  longint now;
  event stepped;
  bit rst_seen;
  bit prev_irq;
  bit trace;

  // Input hold: cycles with a beat offered and not taken while the block is out of reset
  longint hold_cycles;
  longint hold_cycles_ready;
  longint longest_hold;
  longint hold_run;
  longint in_beats;
  longint out_beats;
  longint last_out_stall = -1_000_000;

  // Ideal input FIFO that follows the stated rules exactly, for the allowed hold
  typedef struct {
    longint entered;
    bit first_proc;
    bit eol;
  } ideal_beat_t;
  ideal_beat_t ideal[$];
  longint ideal_last_take = -10;
  longint ideal_last_eol = -100;
  longint ideal_hold;
  bit ideal_on;
  bit ideal_full;
  int ideal_latency = 1;

  function new(virtual nbf_flow_if vif, nbf_flow_model model, nbf_flow_scoreboard sb);
    this.vif = vif;
    this.model = model;
    this.sb = sb;
    trace = $test$plusargs("TRACE_IN");
    void'($value$plusargs("IDEAL_LATENCY=%d", ideal_latency));
  endfunction

  task run();
    forever begin
      longint c;
      bit rst_n, block_rst_n;
      @(vif.mon);
      c = vif.mon.cycle;
      rst_n = vif.mon.rst_n === 1'b1;
      block_rst_n = vif.mon.block_rst_n === 1'b1;

      // The internal reset takes hold in this cycle, the third after the fall of rst_ni
      if (!block_rst_n && !rst_seen) begin
        sb.reset(c);
        model.reset(c);
        ideal.delete();
        rst_seen = 1'b1;
      end
      if (block_rst_n) rst_seen = 1'b0;

      if (trace && vif.mon.psel === 1'b1)
        $display(
            "APB %0d rst_n %b block %b penable %b pready %b s_tready %b m_tvalid %b",
            c,
            rst_n,
            block_rst_n,
            vif.mon.penable,
            vif.mon.pready,
            vif.mon.s_tready,
            vif.mon.m_tvalid
        );

      // APB access phase
      if (vif.mon.psel === 1'b1 && vif.mon.penable === 1'b1 && vif.mon.pready === 1'b1 &&
          block_rst_n) begin
        sb.check_access(c, vif.mon.pwrite === 1'b1, vif.mon.paddr, vif.mon.prdata, vif.mon.pslverr,
                        prev_irq);
        begin
          bit enable_before = model.regs.enable;
          int applied_before = model.applied_commits;
          model.apb(c, vif.mon.pwrite === 1'b1, vif.mon.paddr, vif.mon.pwdata, vif.mon.pstrb);
          if (vif.mon.pwrite === 1'b1 && {vif.mon.paddr[11:2], 2'b00} == 12'h008) sb.activity(c);

          // A line may begin 32 cycles after an ENABLE change or an idle commit
          if ((model.regs.enable != enable_before || model.applied_commits != applied_before) &&
              ideal_last_eol < c + 1)
            ideal_last_eol = c + 1;
        end
      end

      ideal_full = ideal.size() >= FlowInFifoDepth;

      // Input beat. The streams count only out of reset: the reset checks of the
      // interface report a handshake in reset, and before the first edge the
      // block's flops hold their random start values.
      if (vif.mon.s_tvalid === 1'b1 && vif.mon.s_tready === 1'b1 && block_rst_n) begin
        bit was_open = model.line_open;
        if (trace)
          $display(
              "IN %0d %s %s", c, vif.mon.s_tuser[0] ? "eol" : "data", !was_open ? "first" : ""
          );
        in_beats++;
        model.input_beat(c, vif.mon.s_tdata, vif.mon.s_tuser);
        sb.input_taken(c);
        if (ideal_on) begin
          ideal_beat_t b;
          b.entered = c;
          b.first_proc = !was_open && model.line_proc;
          b.eol = vif.mon.s_tuser[0];
          ideal.push_back(b);
        end
      end
      if (vif.mon.s_tvalid === 1'b1 && vif.mon.s_tready !== 1'b1 && block_rst_n) begin
        hold_cycles++;
        if (c - last_out_stall > 200) hold_cycles_ready++;
        hold_run++;
        if (hold_run > longest_hold) longest_hold = hold_run;
      end else begin
        hold_run = 0;
      end
      if (ideal_on) ideal_step(c, vif.mon.s_tvalid === 1'b1);
      else ideal.delete();
      if (trace && ideal_on)
        $display(
            "CYC %0d valid %b ready %b ideal %0d",
            c,
            vif.mon.s_tvalid,
            vif.mon.s_tready,
            ideal.size()
        );

      // Output beat
      if (vif.mon.m_tready !== 1'b1) last_out_stall = c;
      if (vif.mon.m_tvalid === 1'b1 && vif.mon.m_tready === 1'b1 && block_rst_n) begin
        nbf_flow_beat_t b;
        b.data = vif.mon.m_tdata;
        b.user = vif.mon.m_tuser;
        b.last = vif.mon.m_tlast;
        out_beats++;
        sb.output_beat(c, b);
      end
      sb.last_out_stall = last_out_stall;

      model.tick(c);
      model.regs.step(c);
      sb.cycle_check(c, vif.mon.irq, block_rst_n);
      prev_irq = vif.mon.irq === 1'b1;
      now = c + 1;
      ->stepped;
    end
  endtask

  // One take at most every 2 cycles, from the cycle after entry, and the first beat
  // of a processed line no earlier than 32 cycles after the previous end-of-line take.
  // A beat offered while the FIFO was full at the start of the cycle is held.
  function void ideal_step(longint c, bit offered);
    if (ideal.size() > 0 && c >= ideal[0].entered + ideal_latency && c >= ideal_last_take + 2 &&
        (!ideal[0].first_proc || c >= ideal_last_eol + 32)) begin
      if (ideal[0].eol) ideal_last_eol = c;
      ideal_last_take = c;
      void'(ideal.pop_front());
    end
    if (offered && ideal_full) ideal_hold++;
  endfunction
endclass
