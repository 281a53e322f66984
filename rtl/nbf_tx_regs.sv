// APB4 register file of the transmit beamformer. CTRL and the frame settings
// are written here, and a commit copies the settings with their effective
// values into the committed set that the sequencer starts frames from. The
// records, early syncs and frame ends coming back from the sequencer feed the
// last record, the counters, the error log and the interrupts.
module nbf_tx_regs
  import nbf_tx_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        psel_i,
    input  logic                        penable_i,
    input  logic                        pwrite_i,
    // Address bits 1:0 are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [TxApbAddrW-1:0] paddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [TxApbDataW-1:0] pwdata_i,
    input  logic       [           3:0] pstrb_i,
    // APB4 protection is not used by the block
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [           2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [TxApbDataW-1:0] prdata_o,
    output logic                        pready_o,
    output logic                        pslverr_o,
    output logic                        irq_o,
    output logic                        enable_o,
    output logic                        commit_o,
    output logic                        stop_o,
    output logic                        abort_o,
    output tx_frame_t                   committed_o,
    input  logic                        record_valid_i,
    input  tx_record_t                  record_i,
    input  logic                        sync_early_i,
    input  logic                        frame_done_i,
    input  tx_status_t                  status_i,
    input  logic       [  TxFrameW-1:0] current_frame_i,
    input  logic       [  TxEventW-1:0] current_event_i
);

  // Reset, retimed at the entry of the unit
  logic rst_n;

  nbf_rst_retime u_rst_retime (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  `include "nbf_assert.svh"

  localparam int unsigned CntW = 32;
  localparam int unsigned LogPtrW = $clog2(TxLogDepth);
  localparam int unsigned LogCountW = $clog2(TxLogDepth + 1);
  localparam int unsigned LostW = 16;
  localparam int unsigned AddrHighW = TxAxiAddrW - 8;
  localparam logic [CntW-1:0] CntMax = '1;
  localparam logic [LostW-1:0] LostMax = '1;
  localparam logic [LogCountW-1:0] LogFull = LogCountW'(TxLogDepth);
  localparam logic [TxIntervalW-1:0] IntervalFloor = TxIntervalW'(TxMinInterval);
  localparam logic [TxIntervalW-1:0] TriggerMargin = TxIntervalW'(TxFireLatency + 1);

  // COUNTER_CLEAR bits
  localparam int unsigned ClearCounters = 0;
  localparam int unsigned ClearLog = 1;

  // Shadow values out of reset, held in the committed set's own layout
  localparam tx_frame_t ShadowReset = '{
      external: 1'b0,
      align: 1'b0,
      base: '0,
      stride: AddrHighW'(1),
      events: TxEventW'(1),
      repeats: TxFrameW'(1),
      t0_offset: '0,
      dead_time: TxDeadW'(1),
      max_on: TxMaxOnW'(2047),
      abort_clamp: TxClampW'(8),
      fallback: TxIntervalW'(4096),
      sync_timeout: TxIntervalW'(24'h01_0000),
      rx_trig_default: 1'b1
  };

  typedef struct packed {
    logic [TxFrameW-1:0] frame;
    logic [TxEventW-1:0] event_no;
    logic                fired;
    tx_flags_t           flags;
  } log_entry_t;

  // Write targets of the decoded address, at most one set
  typedef struct packed {
    logic ctrl;
    logic frame_base;
    logic frame_stride;
    logic frame_events;
    logic frame_repeat;
    logic t0_offset;
    logic dead_time;
    logic max_on;
    logic abort_clamp;
    logic fallback;
    logic sync_timeout;
    logic rx_trig_default;
    logic irq_status;
    logic irq_enable;
    logic counter_clear;
  } target_t;

  // Effective values of a set of settings
  function automatic tx_frame_t effective(input tx_frame_t raw);
    logic [TxIntervalW-1:0] floor;
    effective = raw;
    if (raw.events == '0) begin
      effective.events = TxEventW'(1);
    end
    if (raw.dead_time == '0) begin
      effective.dead_time = TxDeadW'(1);
    end
    if (raw.sync_timeout == '0) begin
      effective.sync_timeout = TxIntervalW'(1);
    end
    floor = TxIntervalW'(raw.t0_offset) + TriggerMargin;
    if (floor < IntervalFloor) begin
      floor = IntervalFloor;
    end
    if (raw.fallback < floor) begin
      effective.fallback = floor;
    end
  endfunction

  function automatic logic [TxApbDataW-1:0] strobed(input logic [TxApbDataW-1:0] current,
                                                    input logic [TxApbDataW-1:0] wdata,
                                                    input logic [3:0] strb);
    for (int b = 0; b < 4; b++) begin
      strobed[8*b+:8] = strb[b] ? wdata[8*b+:8] : current[8*b+:8];
    end
  endfunction

  // APB access
  logic                                     ready;
  logic                                     access;
  logic                                     write_access;
  logic                                     read_access;
  logic       [             11:0]           reg_addr;
  logic                                     mapped;
  logic                                     writable;
  target_t                                  write_target;
  logic                                     pop_select;
  logic       [TxNumCounters-1:0]           cnt_select;
  logic       [         CntW-1:0]           cnt_data;
  logic       [   TxApbDataW-1:0]           reg_data;
  logic       [   TxApbDataW-1:0]           read_data;
  logic                                     mapped_q;
  logic                                     writable_q;
  target_t                                  write_target_q;
  logic                                     pop_select_q;
  logic       [   TxApbDataW-1:0]           read_data_q;

  // Control
  logic                                     ctrl_write;
  logic                                     commit_request;
  logic                                     stop_request;
  logic                                     abort_request;
  logic                                     enable_q;
  logic                                     commit_q;
  logic                                     stop_q;
  logic                                     abort_q;
  tx_frame_t                                shadow_q;
  tx_frame_t                                effective_q;
  tx_frame_t                                commit_settings;
  tx_frame_t                                committed_q;

  // Last record
  logic                                     last_valid_q;
  tx_record_t                               last_q;
  logic                                     flagged;

  // Counters
  logic       [TxNumCounters-1:0]           cnt_inc;
  logic       [TxNumCounters-1:0]           cnt_step_max;
  logic       [TxNumCounters-1:0][CntW-1:0] cnt_value;
  logic                                     cnt_clear;

  // Error log
  log_entry_t [   TxLogDepth-1:0]           log_mem_q;
  logic       [      LogPtrW-1:0]           log_head_q;
  logic       [      LogPtrW-1:0]           log_tail_q;
  logic       [    LogCountW-1:0]           log_count_q;
  logic       [    LogCountW-1:0]           log_count_kept;
  logic                                     log_overflow_q;
  logic       [        LostW-1:0]           log_lost_q;
  logic                                     log_held;
  logic                                     log_full;
  logic                                     log_clear;
  logic                                     log_push;
  logic                                     log_pop;
  logic                                     log_lose;
  logic       [      LogPtrW-1:0]           log_write_ptr;
  log_entry_t                               log_head;

  // Interrupts
  logic                                     inhibit_q;
  logic       [    TxNumIrqs-1:0]           irq_event;
  logic       [    TxNumIrqs-1:0]           irq_clear;
  logic       [    TxNumIrqs-1:0]           irq_status_q;
  logic       [    TxNumIrqs-1:0]           irq_status_d;
  logic       [    TxNumIrqs-1:0]           irq_enable_q;
  logic       [    TxNumIrqs-1:0]           irq_enable_d;
  logic                                     irq_q;

  // Ready follows the reset itself, so an access held across the release
  // completes in the first cycle out of reset
  assign ready        = rst_n;

  assign access       = psel_i && penable_i && ready;
  assign write_access = access && pwrite_i;
  assign read_access  = access && !pwrite_i;
  assign reg_addr     = {paddr_i[TxApbAddrW-1:2], 2'b00};
  assign log_held     = log_count_q != '0;
  assign log_head     = log_mem_q[log_head_q];

  // Counter selects
  // Every counter has its own address compare and the read is an AND-OR of
  // them, which is shallower than an index taken from the address.
  for (genvar i = 0; i < TxNumCounters; i++) begin : g_cnt_select
    assign cnt_select[i] = reg_addr == TxRegCntBase + 12'(4 * i);
  end

  always_comb begin
    cnt_data = '0;
    for (int i = 0; i < TxNumCounters; i++) begin
      cnt_data |= cnt_select[i] ? cnt_value[i] : '0;
    end
  end

  // Address decode and read mux
  always_comb begin
    mapped       = 1'b1;
    write_target = '0;
    pop_select   = 1'b0;
    reg_data     = '0;
    unique case (reg_addr)
      TxRegId: reg_data = TxIdValue;
      TxRegVersion: reg_data = TxVersionValue;
      TxRegCtrl: begin
        write_target.ctrl = 1'b1;
        reg_data[TxCtrlEnable] = enable_q;
        reg_data[TxCtrlExternal] = shadow_q.external;
        reg_data[TxCtrlAlign] = shadow_q.align;
      end
      TxRegStatus: reg_data = TxApbDataW'(status_i);
      TxRegFrameBase: begin
        write_target.frame_base = 1'b1;
        reg_data = {shadow_q.base, 8'h00};
      end
      TxRegFrameStride: begin
        write_target.frame_stride = 1'b1;
        reg_data = {shadow_q.stride, 8'h00};
      end
      TxRegFrameEvents: begin
        write_target.frame_events = 1'b1;
        reg_data = TxApbDataW'(shadow_q.events);
      end
      TxRegFrameRepeat: begin
        write_target.frame_repeat = 1'b1;
        reg_data = TxApbDataW'(shadow_q.repeats);
      end
      TxRegT0Offset: begin
        write_target.t0_offset = 1'b1;
        reg_data = TxApbDataW'(shadow_q.t0_offset);
      end
      TxRegDeadTime: begin
        write_target.dead_time = 1'b1;
        reg_data = TxApbDataW'(shadow_q.dead_time);
      end
      TxRegMaxOn: begin
        write_target.max_on = 1'b1;
        reg_data = TxApbDataW'(shadow_q.max_on);
      end
      TxRegAbortClamp: begin
        write_target.abort_clamp = 1'b1;
        reg_data = TxApbDataW'(shadow_q.abort_clamp);
      end
      TxRegFallback: begin
        write_target.fallback = 1'b1;
        reg_data = TxApbDataW'(shadow_q.fallback);
      end
      TxRegSyncTimeout: begin
        write_target.sync_timeout = 1'b1;
        reg_data = TxApbDataW'(shadow_q.sync_timeout);
      end
      TxRegRxTrigDefault: begin
        write_target.rx_trig_default = 1'b1;
        reg_data = TxApbDataW'(shadow_q.rx_trig_default);
      end
      TxRegIrqStatus: begin
        write_target.irq_status = 1'b1;
        reg_data = TxApbDataW'(irq_status_q);
      end
      TxRegIrqEnable: begin
        write_target.irq_enable = 1'b1;
        reg_data = TxApbDataW'(irq_enable_q);
      end
      TxRegLastStatus: begin
        reg_data = {last_valid_q, 21'b0, last_q.rx_trig, last_q.fired, last_q.flags};
      end
      TxRegLastEvent: reg_data = {last_q.frame, last_q.event_no};
      TxRegCurrent: reg_data = {current_frame_i, current_event_i};
      TxRegErrLogHead: begin
        if (log_held) begin
          reg_data = {log_head.frame, log_head.event_no};
        end
      end
      TxRegErrLogPop: begin
        pop_select = 1'b1;
        if (log_held) begin
          reg_data = {1'b1, 22'b0, log_head.fired, log_head.flags};
        end
      end
      TxRegErrLogStatus: reg_data = {log_lost_q, 7'b0, log_overflow_q, 3'b0, log_count_q};
      TxRegCounterClear: write_target.counter_clear = 1'b1;
      default: begin
        if (cnt_select == '0) begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // Each term is zero outside its own addresses, so an OR joins them without a mux
  assign read_data = reg_data | cnt_data;
  assign writable  = |write_target;

  // Registered decode
  // The decode and the read mux are registered in the setup phase, when
  // paddr_i is already stable, so the read data and the write enables of the
  // access phase start from flops. These flops have no reset because an
  // access held across the release of reset must see the decode of its own
  // address.
  always_ff @(posedge clk_i) begin
    read_data_q    <= read_data;
    mapped_q       <= mapped;
    writable_q     <= writable;
    write_target_q <= write_target;
    pop_select_q   <= pop_select;
  end

  // Read response
  assign prdata_o = read_access ? read_data_q : '0;
  assign pready_o = ready;
  assign pslverr_o = access && (!mapped_q || (pwrite_i && !writable_q));

  // CTRL pulses
  // Clearing ENABLE is an abort. ABORT wins over STOP and STOP over COMMIT,
  // while the commit's settings are copied in any case.
  assign ctrl_write = write_access && write_target_q.ctrl && pstrb_i[0];
  assign commit_request = ctrl_write && pwdata_i[TxCtrlCommit];
  assign abort_request = ctrl_write &&
      (pwdata_i[TxCtrlAbort] || (enable_q && !pwdata_i[TxCtrlEnable]));
  assign stop_request = ctrl_write && pwdata_i[TxCtrlStop];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      commit_q <= 1'b0;
      stop_q   <= 1'b0;
      abort_q  <= 1'b0;
    end else begin
      if (ctrl_write) begin
        enable_q <= pwdata_i[TxCtrlEnable];
      end
      abort_q  <= abort_request;
      stop_q   <= stop_request && !abort_request;
      commit_q <= commit_request && !abort_request && !stop_request;
    end
  end

  // Shadow settings
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= ShadowReset;
    end else if (write_access) begin
      if (write_target_q.ctrl && pstrb_i[0]) begin
        shadow_q.external <= pwdata_i[TxCtrlExternal];
        shadow_q.align    <= pwdata_i[TxCtrlAlign];
      end
      if (write_target_q.frame_base) begin
        shadow_q.base <= AddrHighW'(strobed({shadow_q.base, 8'h00}, pwdata_i, pstrb_i) >> 8);
      end
      if (write_target_q.frame_stride) begin
        shadow_q.stride <= AddrHighW'(strobed({shadow_q.stride, 8'h00}, pwdata_i, pstrb_i) >> 8);
      end
      if (write_target_q.frame_events) begin
        shadow_q.events <= TxEventW'(strobed(32'(shadow_q.events), pwdata_i, pstrb_i));
      end
      if (write_target_q.frame_repeat) begin
        shadow_q.repeats <= TxFrameW'(strobed(32'(shadow_q.repeats), pwdata_i, pstrb_i));
      end
      if (write_target_q.t0_offset) begin
        shadow_q.t0_offset <= TxT0W'(strobed(32'(shadow_q.t0_offset), pwdata_i, pstrb_i));
      end
      if (write_target_q.dead_time) begin
        shadow_q.dead_time <= TxDeadW'(strobed(32'(shadow_q.dead_time), pwdata_i, pstrb_i));
      end
      if (write_target_q.max_on) begin
        shadow_q.max_on <= TxMaxOnW'(strobed(32'(shadow_q.max_on), pwdata_i, pstrb_i));
      end
      if (write_target_q.abort_clamp) begin
        shadow_q.abort_clamp <= TxClampW'(strobed(32'(shadow_q.abort_clamp), pwdata_i, pstrb_i));
      end
      if (write_target_q.fallback) begin
        shadow_q.fallback <= TxIntervalW'(strobed(32'(shadow_q.fallback), pwdata_i, pstrb_i));
      end
      if (write_target_q.sync_timeout) begin
        shadow_q.sync_timeout <=
            TxIntervalW'(strobed(32'(shadow_q.sync_timeout), pwdata_i, pstrb_i));
      end
      if (write_target_q.rx_trig_default && pstrb_i[0]) begin
        shadow_q.rx_trig_default <= pwdata_i[0];
      end
    end
  end

  // Committed set
  // The effective values trail the shadow by a cycle to keep the fallback
  // comparisons off the commit path. Access phases are at least two cycles
  // apart, so they are current at every commit. EXTERNAL and ALIGN are taken
  // as the commit's own write leaves them.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      effective_q <= effective(ShadowReset);
    end else begin
      effective_q <= effective(shadow_q);
    end
  end

  always_comb begin
    commit_settings          = effective_q;
    commit_settings.external = pwdata_i[TxCtrlExternal];
    commit_settings.align    = pwdata_i[TxCtrlAlign];
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      committed_q <= effective(ShadowReset);
    end else if (commit_request) begin
      committed_q <= commit_settings;
    end
  end

  // Last record
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_q       <= '0;
    end else if (record_valid_i) begin
      last_valid_q <= 1'b1;
      last_q       <= record_i;
    end
  end

  assign flagged = record_valid_i && (record_i.flags != '0);

  // Counters
  // A clear in the same cycle as a count keeps the count, so the counter
  // restarts at one.
  assign cnt_clear = write_access && write_target_q.counter_clear && pstrb_i[0] &&
      pwdata_i[ClearCounters];

  always_comb begin
    cnt_inc               = '0;
    cnt_inc[CntFired]     = record_valid_i && record_i.fired;
    cnt_inc[CntSkipped]   = record_valid_i && !record_i.fired;
    cnt_inc[CntSyncEarly] = sync_early_i;
    for (int b = 0; b < $bits(tx_flags_t); b++) begin
      cnt_inc[int'(CntNotReady)+b] = record_valid_i && record_i.flags[b];
    end
  end

  for (genvar i = 0; i < TxNumCounters; i++) begin : g_counter
    logic [CntW-1:0] count_q;

    assign cnt_step_max[i] = cnt_inc[i] && !cnt_clear && count_q == CntMax - 1'b1;
    assign cnt_value[i]    = count_q;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (cnt_clear) begin
        count_q <= CntW'(cnt_inc[i]);
      end else if (cnt_inc[i] && count_q != CntMax) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  // Error log
  // A pop is taken before a push in the same cycle, so a full log still
  // accepts the entry, and a clear with a push leaves just the new entry.
  assign log_clear = write_access && write_target_q.counter_clear && pstrb_i[0] &&
      pwdata_i[ClearLog];
  // The pop follows the valid bit of the word returned, so an entry pushed
  // into an empty log during the setup phase is not taken by this read.
  assign log_pop = read_access && pop_select_q && read_data_q[TxApbDataW-1] && log_held;
  assign log_full = log_count_q == LogFull;
  assign log_count_kept = log_count_q - LogCountW'(log_pop);
  assign log_push = flagged && (log_clear || log_pop || !log_full);
  assign log_lose = flagged && !log_clear && !log_pop && log_full;
  assign log_write_ptr = log_clear ? '0 : log_tail_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      log_head_q     <= '0;
      log_tail_q     <= '0;
      log_count_q    <= '0;
      log_overflow_q <= 1'b0;
      log_lost_q     <= '0;
    end else if (log_clear) begin
      log_head_q     <= '0;
      log_tail_q     <= LogPtrW'(log_push);
      log_count_q    <= LogCountW'(log_push);
      log_overflow_q <= 1'b0;
      log_lost_q     <= '0;
    end else begin
      if (log_pop) begin
        log_head_q <= log_head_q + 1'b1;
      end
      if (log_push) begin
        log_tail_q <= log_tail_q + 1'b1;
      end
      log_count_q <= log_count_kept + LogCountW'(log_push);
      if (log_lose) begin
        log_overflow_q <= 1'b1;
        if (log_lost_q != LostMax) begin
          log_lost_q <= log_lost_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (log_push) begin
      log_mem_q[log_write_ptr] <= '{
          frame: record_i.frame,
          event_no: record_i.event_no,
          fired: record_i.fired,
          flags: record_i.flags
      };
    end
  end

  // Inhibit edge
  // The synchronizer resets low like this flop, so STATUS.INHIBIT reads 0 out of reset and
  // an inhibit held high through reset raises INHIBIT once it has passed the synchronizer.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      inhibit_q <= 1'b0;
    end else begin
      inhibit_q <= status_i.inhibit;
    end
  end

  // Interrupts
  // A status bit that is cleared and set in the same cycle stays set.
  always_comb begin
    irq_event = '0;
    irq_event[IrqFrameDone] = frame_done_i;
    irq_event[IrqSkipped] = record_valid_i && !record_i.fired;
    irq_event[IrqDescError]   = record_valid_i &&
        (record_i.flags.crc || record_i.flags.axi || record_i.flags.format);
    irq_event[IrqAborted] = record_valid_i && record_i.flags.aborted;
    irq_event[IrqSyncEarly] = sync_early_i;
    irq_event[IrqInhibit] = status_i.inhibit && !inhibit_q;
    irq_event[IrqLogOverflow] = log_lose;
    irq_event[IrqCounterSat] = |cnt_step_max;
  end

  assign irq_clear = (write_access && write_target_q.irq_status && pstrb_i[0]) ?
      pwdata_i[TxNumIrqs-1:0] : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_event;
  assign irq_enable_d = (write_access && write_target_q.irq_enable && pstrb_i[0]) ?
      pwdata_i[TxNumIrqs-1:0] : irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(irq_status_d & irq_enable_d);
    end
  end

  // Outputs
  // Gated with the reset flop like pready_o, so that it falls on the clock edge
  // of the reset through a timed path rather than through the clear pin of irq_q
  assign irq_o       = irq_q && rst_n;
  assign enable_o    = enable_q;
  assign commit_o    = commit_q;
  assign stop_o      = stop_q;
  assign abort_o     = abort_q;
  assign committed_o = committed_q;

  // Assertions
  // The sampled-value functions flop rst_ni through the disable clause, which
  // lint reports as a mixed sync and async use.
  /* verilator lint_off SYNCASYNCNET */
  `NBF_ASSERT(PenableNeedsPsel, penable_i |-> psel_i)
  `NBF_ASSERT(AccessNeedsSetup, psel_i && penable_i |-> $past(psel_i))
  `NBF_ASSERT(SetupAfterDone, psel_i && penable_i |-> !$past(penable_i && pready_o))
  `NBF_ASSERT(AddressStable, psel_i && penable_i |-> $stable(paddr_i) && $stable(pwrite_i))
  `NBF_ASSERT(WriteDataStable, psel_i && penable_i && pwrite_i |-> $stable({pwdata_i, pstrb_i}))
  `NBF_ASSERT(TargetHeld,
              psel_i && penable_i |-> {write_target_q, pop_select_q} == {write_target, pop_select})
  `NBF_ASSERT(ReadDataOnlyInRead, !read_access |-> prdata_o == '0)
  `NBF_ASSERT(ErrorOnlyInAccess, pslverr_o |-> access)

  `NBF_ASSERT(CommitIsPulse, commit_q |=> !commit_q)
  `NBF_ASSERT(StopIsPulse, stop_q |=> !stop_q)
  `NBF_ASSERT(AbortIsPulse, abort_q |=> !abort_q)
  `NBF_ASSERT(OneActionPerWrite, $onehot0({commit_q, stop_q, abort_q}))
  `NBF_ASSERT(PulseNeedsCtrlWrite, commit_q || stop_q || abort_q |-> $past(ctrl_write))
  // Only a write that takes ENABLE from 1 to 0 counts as clearing it
  `NBF_ASSERT(AbortNeedsCause, abort_q |-> $fell(enable_q) || $past(pwdata_i[TxCtrlAbort]))
  `NBF_ASSERT(CommittedOnlyAtCommit, !$past(commit_request) |-> $stable(committed_q))
  `NBF_ASSERT(CommitTakesWrittenMode,
              $past(commit_request)
              |-> committed_q.external == shadow_q.external && committed_q.align == shadow_q.align)
  `NBF_ASSERT(EffectiveCurrentAtCommit, commit_request |-> effective_q == effective(shadow_q))
  `NBF_ASSERT(CommitAlwaysCopies, $past(commit_request) |-> committed_q == $past(commit_settings))
  `NBF_ASSERT(
      EffectiveNonZero,
      committed_q.events != '0 && committed_q.dead_time != '0 && committed_q.sync_timeout != '0)
  `NBF_ASSERT(FallbackAboveFloor, committed_q.fallback >= IntervalFloor)
  `NBF_ASSERT(FallbackAboveTrigger,
              committed_q.fallback >= TxIntervalW'(committed_q.t0_offset) + TriggerMargin)

  `NBF_ASSERT(RecordFiredMatchesFlags,
              record_valid_i |-> record_i.fired == !(record_i.flags.not_ready ||
              record_i.flags.crc || record_i.flags.axi || record_i.flags.format ||
              record_i.flags.busy || record_i.flags.sync_missing ||
              (record_i.flags.inhibited && !record_i.flags.aborted)))
  `NBF_ASSERT(InhibitedFireAborted,
              record_valid_i && record_i.fired && record_i.flags.inhibited |->
              record_i.flags.aborted)
  `NBF_ASSERT(LastRecordTaken, record_valid_i |=> last_valid_q && last_q == $past(record_i))

  `NBF_ASSERT(LogCountBounded, log_count_q <= LogFull)
  `NBF_ASSERT(LogPointersAgree, log_count_q[LogPtrW-1:0] == log_tail_q - log_head_q)
  `NBF_ASSERT(LogPopNeedsEntry, log_pop |-> log_held)
  `NBF_ASSERT(LogPushOrLose, flagged |-> log_push != log_lose)
  `NBF_ASSERT(LogLoseWhenFull, log_lose |-> log_count_q == LogFull)
  `NBF_ASSERT(LogOverflowWithLoss, log_overflow_q == (log_lost_q != '0))
  `NBF_ASSERT(LogClearKeepsPush, log_clear |=> log_count_q == LogCountW'($past(log_push)))
  `NBF_ASSERT(LostSaturates, log_lost_q == LostMax && !log_clear |=> log_lost_q == LostMax)
  // An empty log reads 0 in ERRLOG_HEAD as well as in ERRLOG_POP
  `NBF_ASSERT(
      EmptyLogReadsZero,
      !log_held && (reg_addr == TxRegErrLogHead || reg_addr == TxRegErrLogPop) |-> read_data == '0)

  for (genvar i = 0; i < TxNumCounters; i++) begin : g_counter_check
    `NBF_ASSERT(CounterNeverDecreases, !cnt_clear |=> cnt_value[i] >= $past(cnt_value[i]))
    `NBF_ASSERT(CounterStepsByOne, !cnt_clear |=> cnt_value[i] - $past(cnt_value[i]) <= CntW'(1))
    `NBF_ASSERT(CounterCounts,
                cnt_inc[i] && !cnt_clear && cnt_value[i] != CntMax |=> $changed(cnt_value[i]))
    `NBF_ASSERT(CounterSaturates, cnt_value[i] == CntMax && !cnt_clear |=> cnt_value[i] == CntMax)
    `NBF_ASSERT(CounterClearKeepsCount, cnt_clear |=> cnt_value[i] == CntW'($past(cnt_inc[i])))
  end
  for (genvar i = 0; i < TxNumIrqs; i++) begin : g_irq_check
    `NBF_ASSERT(IrqEventWins, irq_event[i] |=> irq_status_q[i])
    `NBF_ASSERT(IrqClearDrops, irq_clear[i] && !irq_event[i] |=> !irq_status_q[i])
    `NBF_ASSERT(IrqHolds, !irq_clear[i] && irq_status_q[i] |=> irq_status_q[i])
  end
  `NBF_ASSERT(IrqMatchesStatus, irq_q == |(irq_status_q & irq_enable_q))
  `NBF_ASSERT_KNOWN(IrqKnown, irq_q)
  `NBF_ASSERT_KNOWN(SlaveErrorKnown, pslverr_o)
  `NBF_ASSERT_KNOWN(PulsesKnown, {commit_q, stop_q, abort_q, enable_q})
  /* verilator lint_on SYNCASYNCNET */

endmodule
