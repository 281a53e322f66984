// APB4 register file. Every access completes in its first access phase once
// out of reset. Besides the control and shadow registers we keep the two
// coefficient banks, the end-of-line statistics (counters, error log, last
// status) and the interrupt status, all fed from the end-of-line beats that
// leave the block.
module nbf_regs
  import nbf_pkg::*;
#(
    parameter int unsigned NCH = 64
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              psel_i,
    input  logic                              penable_i,
    input  logic                              pwrite_i,
    // Address bits 1:0 are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [      ApbAddrW-1:0] paddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [      ApbDataW-1:0] pwdata_i,
    input  logic         [               3:0] pstrb_i,
    // APB4 protection is not used by the block
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [               2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [      ApbDataW-1:0] prdata_o,
    output logic                              pready_o,
    output logic                              pslverr_o,
    output logic                              irq_o,
    output logic                              enable_o,
    output logic                              commit_o,
    output logic                              stop_o,
    output frame_t                            frame_o,
    output logic         [              15:0] stuck_run_o,
    output logic         [              23:0] watchdog_o,
    output logic         [        ShiftW-1:0] out_shift_o,
    output logic         [              63:0] ch_enable_o,
    output logic         [NumCoefs*CoefW-1:0] coef_o,
    input  logic                              activate_i,
    input  logic                              locked_i,
    input  logic                              frame_active_i,
    input  logic                              busy_i,
    input  logic                              fetch_busy_i,
    input  fetch_state_e                      fetch_state_i,
    input  logic         [         LineW-1:0] next_line_i,
    input  logic                              last_valid_i,
    input  logic         [           NCH-1:0] last_sat_i,
    input  logic         [           NCH-1:0] last_stuck_i,
    input  logic         [           NCH-1:0] last_mis_i,
    input  logic         [           NCH-1:0] last_excl_i,
    input  logic                              eol_fire_i,
    // Bits 31 and 63:48 of the status word are always zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [      OutDataW-1:0] eol_word_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Reset, retimed at the entry of the unit
  logic rst_n;

  nbf_rst_retime u_rst_retime (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  `include "nbf_assert.svh"

  localparam int unsigned NumFlags = 14;
  localparam int unsigned NumIrq = 7;
  localparam int unsigned CntW = 32;
  localparam int unsigned CntIdxW = $clog2(NumCounters);
  localparam int unsigned LogPtrW = $clog2(ErrLogDepth);
  localparam int unsigned LogCountW = $clog2(ErrLogDepth + 1);
  localparam int unsigned LostW = 16;
  localparam int unsigned CoefIdxW = $clog2(NumCoefs);
  localparam logic [11:0] RegCntLast = RegCntBase + 12'(4 * (NumCounters - 1));
  localparam logic [CntW-1:0] CntMax = '1;
  localparam logic [LostW-1:0] LostMax = '1;
  localparam logic [CoefW-1:0] CoefUnity = CoefW'(1 << CoefFrac);

  // Counter slots
  localparam int unsigned CntLines = 0;
  localparam int unsigned CntDamaged = 1;
  localparam int unsigned CntFlagBase = 2;

  // Interrupt bits
  localparam int unsigned IrqLineDone = 0;
  localparam int unsigned IrqLineDamaged = 1;
  localparam int unsigned IrqTableError = 2;
  localparam int unsigned IrqMissingTrigger = 3;
  localparam int unsigned IrqTruncated = 4;
  localparam int unsigned IrqLogOverflow = 5;
  localparam int unsigned IrqCounterSat = 6;

  // Line flag bits that raise interrupts
  localparam int unsigned FlagMissingTrigger = 4;
  localparam int unsigned FlagTruncated = 7;

  typedef struct packed {
    logic [NumFlags-1:0] flags;
    logic [LineW-1:0]    line_no;
  } log_entry_t;

  // Write targets of the decoded address, at most one set
  typedef struct packed {
    logic ctrl;
    logic frame_base;
    logic frame_stride;
    logic frame_lines;
    logic frame_mode;
    logic frame_length;
    logic stuck_run;
    logic watchdog;
    logic out_shift;
    logic ch_enable_lo;
    logic ch_enable_hi;
    logic irq_status;
    logic irq_enable;
    logic counter_clear;
    logic coef;
  } target_t;

  // APB access
  logic                                    ready;
  logic                                    access;
  logic                                    write_access;
  logic                                    read_access;
  logic       [           11:0]            reg_addr;
  logic                                    mapped;
  logic                                    writable;
  target_t                                 write_target;
  logic                                    pop_select;
  logic       [   ApbDataW-1:0]            read_data;
  logic       [   ApbDataW-1:0]            read_data_q;
  logic                                    mapped_q;
  logic                                    writable_q;
  target_t                                 write_target_q;
  logic                                    pop_select_q;
  logic       [    CntIdxW-1:0]            cnt_index;
  logic       [   CoefIdxW-1:0]            coef_index;
  logic       [   CoefIdxW-1:0]            coef_index_q;
  logic                                    strobe_low;
  logic                                    ctrl_write;

  // Control
  logic                                    enable_q;
  logic                                    commit_q;
  logic                                    stop_q;
  logic                                    coef_commit;
  logic                                    coef_pending_q;

  // Frame shadow
  logic       [   AxiAddrW-1:0]            frame_base_q;
  logic       [   AxiAddrW-1:0]            frame_stride_q;
  logic       [           15:0]            frame_lines_q;
  logic       [            1:0]            mode_beams_q;
  logic                                    mode_half_q;
  logic       [            5:0]            mode_first_q;
  logic       [            6:0]            mode_width_q;
  logic       [       LenW-1:0]            frame_length_q;
  logic       [   ApbDataW-1:0]            frame_mode;

  // Settings
  logic       [           15:0]            stuck_run_q;
  logic       [           23:0]            watchdog_q;
  logic       [     ShiftW-1:0]            out_shift_q;
  logic       [           63:0]            ch_enable_q;

  // Coefficients
  logic       [   NumCoefs-1:0][CoefW-1:0] coef_shadow_q;
  logic       [   NumCoefs-1:0][CoefW-1:0] coef_active_q;

  // End-of-line beat
  logic                                    eol_valid_q;
  logic       [      LineW-1:0]            eol_line_q;
  logic       [       LenW-1:0]            eol_delivered_q;
  logic       [     FlagsW-1:0]            eol_flags_q;
  logic                                    eol_damaged;

  // Last line
  logic       [      LineW-1:0]            last_line_q;
  logic       [     FlagsW-1:0]            last_flags_q;
  logic       [       LenW-1:0]            last_delivered_q;
  logic       [           63:0]            last_sat_q;
  logic       [           63:0]            last_stuck_q;
  logic       [           63:0]            last_mis_q;
  logic       [           63:0]            last_excl_q;

  // Counters
  logic       [NumCounters-1:0][ CntW-1:0] cnt_q;
  logic       [NumCounters-1:0]            cnt_inc;
  logic       [NumCounters-1:0]            cnt_reach_max;
  logic                                    cnt_clear;

  // Error log
  log_entry_t [ErrLogDepth-1:0]            log_mem_q;
  logic       [    LogPtrW-1:0]            log_head_q;
  logic       [    LogPtrW-1:0]            log_tail_q;
  logic       [  LogCountW-1:0]            log_count_q;
  logic       [  LogCountW-1:0]            log_count_kept;
  logic                                    log_overflow_q;
  logic       [      LostW-1:0]            log_lost_q;
  logic                                    log_clear;
  logic                                    log_push;
  logic                                    log_pop;
  logic                                    log_lose;
  logic       [    LogPtrW-1:0]            log_write_ptr;
  log_entry_t                              log_head;

  // Interrupts
  logic       [     NumIrq-1:0]            irq_status_q;
  logic       [     NumIrq-1:0]            irq_status_d;
  logic       [     NumIrq-1:0]            irq_enable_q;
  logic       [     NumIrq-1:0]            irq_enable_d;
  logic       [     NumIrq-1:0]            irq_event;
  logic       [     NumIrq-1:0]            irq_clear;
  logic                                    irq_q;

  function automatic logic [ApbDataW-1:0] strobed(
      input logic [ApbDataW-1:0] current, input logic [ApbDataW-1:0] wdata, input logic [3:0] strb);
    for (int b = 0; b < 4; b++) begin
      strobed[8*b+:8] = strb[b] ? wdata[8*b+:8] : current[8*b+:8];
    end
  endfunction

  // Ready follows the synchronized reset itself, so an access held across the
  // release completes in the first cycle out of reset
  assign ready        = rst_n;

  assign access       = psel_i && penable_i && ready;
  assign write_access = access && pwrite_i;
  assign read_access  = access && !pwrite_i;
  assign reg_addr     = {paddr_i[ApbAddrW-1:2], 2'b00};
  assign strobe_low   = pstrb_i[0];
  assign cnt_index    = CntIdxW'((reg_addr - RegCntBase) >> 2);
  assign coef_index   = reg_addr[CoefIdxW+1:2];

  assign frame_mode   = {9'b0, mode_width_q, 2'b0, mode_first_q, 5'b0, mode_half_q, mode_beams_q};

  // Address decode and read mux
  always_comb begin
    mapped       = 1'b1;
    write_target = '0;
    pop_select   = 1'b0;
    read_data    = '0;
    unique case (reg_addr)
      RegId: read_data = IdValue;
      RegVersion: read_data = VersionValue;
      RegCtrl: begin
        write_target.ctrl = 1'b1;
        read_data = 32'(enable_q);
      end
      RegStatus: read_data = 32'({coef_pending_q, fetch_busy_i, busy_i, frame_active_i, locked_i});
      RegFrameBase: begin
        write_target.frame_base = 1'b1;
        read_data = frame_base_q;
      end
      RegFrameStride: begin
        write_target.frame_stride = 1'b1;
        read_data = frame_stride_q;
      end
      RegFrameLines: begin
        write_target.frame_lines = 1'b1;
        read_data = 32'(frame_lines_q);
      end
      RegFrameMode: begin
        write_target.frame_mode = 1'b1;
        read_data = frame_mode;
      end
      RegFrameLength: begin
        write_target.frame_length = 1'b1;
        read_data = 32'(frame_length_q);
      end
      RegStuckRun: begin
        write_target.stuck_run = 1'b1;
        read_data = 32'(stuck_run_q);
      end
      RegWatchdog: begin
        write_target.watchdog = 1'b1;
        read_data = 32'(watchdog_q);
      end
      RegOutShift: begin
        write_target.out_shift = 1'b1;
        read_data = 32'(out_shift_q);
      end
      RegChEnableLo: begin
        write_target.ch_enable_lo = 1'b1;
        read_data = ch_enable_q[31:0];
      end
      RegChEnableHi: begin
        write_target.ch_enable_hi = 1'b1;
        read_data = ch_enable_q[63:32];
      end
      RegIrqStatus: begin
        write_target.irq_status = 1'b1;
        read_data = 32'(irq_status_q);
      end
      RegIrqEnable: begin
        write_target.irq_enable = 1'b1;
        read_data = 32'(irq_enable_q);
      end
      RegLastStatus: read_data = {last_flags_q, last_line_q};
      RegLastInfo: read_data = 32'(last_delivered_q);
      RegLastSatLo: read_data = last_sat_q[31:0];
      RegLastSatHi: read_data = last_sat_q[63:32];
      RegLastStuckLo: read_data = last_stuck_q[31:0];
      RegLastStuckHi: read_data = last_stuck_q[63:32];
      RegLastMisLo: read_data = last_mis_q[31:0];
      RegLastMisHi: read_data = last_mis_q[63:32];
      RegLastExclLo: read_data = last_excl_q[31:0];
      RegLastExclHi: read_data = last_excl_q[63:32];
      RegErrLogPop: begin
        pop_select = 1'b1;
        if (log_count_q != '0) begin
          read_data = {1'b1, 1'b0, log_head.flags, log_head.line_no};
        end
      end
      RegErrLogStatus: read_data = {log_lost_q, 7'b0, log_overflow_q, 3'b0, log_count_q};
      RegCurrent: read_data = 32'({fetch_state_i, next_line_i});
      RegCounterClear: write_target.counter_clear = 1'b1;
      default: begin
        if (reg_addr >= RegCntBase && reg_addr <= RegCntLast) begin
          read_data = cnt_q[cnt_index];
        end else if (reg_addr[11:8] == RegCoefBase[11:8]) begin
          write_target.coef = 1'b1;
          read_data = 32'(coef_shadow_q[coef_index]);
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  assign writable = |write_target;

  // Registered decode
  // The decode and read mux are registered in every cycle, and the access phase
  // works from the copy of the cycle before it, when paddr_i is already stable.
  // This keeps paddr_i out of the read data and the write enables. The
  // registers have no reset, so an access held across the release of reset
  // still has its decode and returns the reset values of the block.
  always_ff @(posedge clk_i) begin
    read_data_q    <= read_data;
    mapped_q       <= mapped;
    writable_q     <= writable;
    write_target_q <= write_target;
    pop_select_q   <= pop_select;
    coef_index_q   <= coef_index;
  end

  // Read response
  assign prdata_o = read_access ? read_data_q : '0;
  assign pready_o = ready;
  assign pslverr_o = access && (!mapped_q || (pwrite_i && !writable_q));

  // Control
  // COEF_COMMIT acts in its own access cycle. When it meets activate_i in the
  // same cycle, the activate still takes the bank of an earlier commit and the
  // new commit stays pending for the next activate.
  assign ctrl_write = write_access && write_target_q.ctrl && strobe_low;
  assign coef_commit = ctrl_write && pwdata_i[3];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      enable_q       <= 1'b0;
      commit_q       <= 1'b0;
      stop_q         <= 1'b0;
      coef_pending_q <= 1'b0;
    end else begin
      commit_q <= 1'b0;
      stop_q   <= 1'b0;
      if (ctrl_write) begin
        enable_q <= pwdata_i[0];
        commit_q <= pwdata_i[1];
        stop_q   <= pwdata_i[2];
      end
      coef_pending_q <= coef_commit || (coef_pending_q && !activate_i);
    end
  end

  // Frame shadow and settings
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      frame_base_q   <= '0;
      frame_stride_q <= '0;
      frame_lines_q  <= 16'd1;
      mode_beams_q   <= 2'd2;
      mode_half_q    <= 1'b0;
      mode_first_q   <= 6'd0;
      mode_width_q   <= 7'd64;
      frame_length_q <= LenW'(1024);
      stuck_run_q    <= 16'd256;
      watchdog_q     <= 24'h01_0000;
      out_shift_q    <= ShiftW'(4);
      ch_enable_q    <= '1;
    end else if (write_access) begin
      if (write_target_q.frame_base) begin
        frame_base_q <= strobed(frame_base_q, pwdata_i, pstrb_i);
      end
      if (write_target_q.frame_stride) begin
        frame_stride_q <= strobed(frame_stride_q, pwdata_i, pstrb_i);
      end
      if (write_target_q.frame_lines) begin
        frame_lines_q <= 16'(strobed(32'(frame_lines_q), pwdata_i, pstrb_i));
      end
      if (write_target_q.frame_mode) begin
        if (pstrb_i[0]) begin
          mode_beams_q <= pwdata_i[1:0];
          mode_half_q  <= pwdata_i[2];
        end
        if (pstrb_i[1]) begin
          mode_first_q <= pwdata_i[13:8];
        end
        if (pstrb_i[2]) begin
          mode_width_q <= pwdata_i[22:16];
        end
      end
      if (write_target_q.frame_length) begin
        frame_length_q <= LenW'(strobed(32'(frame_length_q), pwdata_i, pstrb_i));
      end
      if (write_target_q.stuck_run) begin
        stuck_run_q <= 16'(strobed(32'(stuck_run_q), pwdata_i, pstrb_i));
      end
      if (write_target_q.watchdog) begin
        watchdog_q <= 24'(strobed(32'(watchdog_q), pwdata_i, pstrb_i));
      end
      if (write_target_q.out_shift) begin
        out_shift_q <= ShiftW'(strobed(32'(out_shift_q), pwdata_i, pstrb_i));
      end
      if (write_target_q.ch_enable_lo) begin
        ch_enable_q[31:0] <= strobed(ch_enable_q[31:0], pwdata_i, pstrb_i);
      end
      if (write_target_q.ch_enable_hi) begin
        ch_enable_q[63:32] <= strobed(ch_enable_q[63:32], pwdata_i, pstrb_i);
      end
    end
  end

  // Coefficient banks
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NumCoefs; i++) begin
        coef_shadow_q[i] <= (i % NumTaps == 1) ? CoefUnity : '0;
        coef_active_q[i] <= (i % NumTaps == 1) ? CoefUnity : '0;
      end
    end else begin
      if (activate_i && coef_pending_q) begin
        coef_active_q <= coef_shadow_q;
      end
      if (write_access && write_target_q.coef) begin
        coef_shadow_q[coef_index_q] <=
            CoefW'(strobed(32'(coef_shadow_q[coef_index_q]), pwdata_i, pstrb_i));
      end
    end
  end

  // End-of-line beat
  // The beat is registered first to keep the stream handshake off the counter
  // paths.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      eol_valid_q     <= 1'b0;
      eol_line_q      <= '0;
      eol_delivered_q <= '0;
      eol_flags_q     <= '0;
    end else begin
      eol_valid_q <= eol_fire_i;
      if (eol_fire_i) begin
        eol_line_q      <= eol_word_i[15:0];
        eol_delivered_q <= eol_word_i[30:16];
        eol_flags_q     <= eol_word_i[47:32];
      end
    end
  end

  assign eol_damaged = eol_valid_q && (eol_flags_q[NumFlags-1:0] != '0);

  // Last line
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      last_line_q      <= '0;
      last_flags_q     <= '0;
      last_delivered_q <= '0;
      last_sat_q       <= '0;
      last_stuck_q     <= '0;
      last_mis_q       <= '0;
      last_excl_q      <= '0;
    end else begin
      if (eol_valid_q) begin
        last_line_q      <= eol_line_q;
        last_flags_q     <= eol_flags_q;
        last_delivered_q <= eol_delivered_q;
      end
      if (last_valid_i) begin
        last_sat_q   <= 64'(last_sat_i);
        last_stuck_q <= 64'(last_stuck_i);
        last_mis_q   <= 64'(last_mis_i);
        last_excl_q  <= 64'(last_excl_i);
      end
    end
  end

  // Counters
  // A clear in the same cycle as an event keeps the event, so the counter
  // restarts at one.
  assign cnt_clear = write_access && write_target_q.counter_clear && strobe_low && pwdata_i[0];

  always_comb begin
    cnt_inc[CntLines]   = eol_valid_q;
    cnt_inc[CntDamaged] = eol_damaged;
    for (int b = 0; b < NumFlags; b++) begin
      cnt_inc[CntFlagBase+b] = eol_valid_q && eol_flags_q[b];
    end
  end

  for (genvar i = 0; i < NumCounters; i++) begin : g_cnt
    assign cnt_reach_max[i] = cnt_inc[i] && !cnt_clear && (cnt_q[i] == CntMax - 1'b1);

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        cnt_q[i] <= '0;
      end else if (cnt_clear) begin
        cnt_q[i] <= CntW'(cnt_inc[i]);
      end else if (cnt_inc[i] && cnt_q[i] != CntMax) begin
        cnt_q[i] <= cnt_q[i] + 1'b1;
      end
    end
  end

  // Error log
  // A pop and a push in the same cycle are taken pop first, so a full log
  // still accepts the entry. A clear with a push leaves just the new entry.
  assign log_clear = write_access && write_target_q.counter_clear && strobe_low && pwdata_i[1];
  // The pop follows the valid bit of the entry returned, because a push in
  // the setup phase of an empty log must not be taken by this read.
  assign log_pop = read_access && pop_select_q && read_data_q[ApbDataW-1] && log_count_q != '0;
  assign log_head = log_mem_q[log_head_q];
  assign log_count_kept = log_count_q - LogCountW'(log_pop);
  assign log_push = eol_damaged && (log_clear || log_count_kept != LogCountW'(ErrLogDepth));
  assign log_lose = eol_damaged && !log_clear && log_count_kept == LogCountW'(ErrLogDepth);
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
      log_mem_q[log_write_ptr] <= '{flags: eol_flags_q[NumFlags-1:0], line_no: eol_line_q};
    end
  end

  // Interrupts
  // A status bit that is cleared and set in the same cycle stays set.
  always_comb begin
    irq_event                    = '0;
    irq_event[IrqLineDone]       = eol_valid_q;
    irq_event[IrqLineDamaged]    = eol_damaged;
    irq_event[IrqTableError]     = eol_valid_q && (eol_flags_q[2:0] != '0);
    irq_event[IrqMissingTrigger] = eol_valid_q && eol_flags_q[FlagMissingTrigger];
    irq_event[IrqTruncated]      = eol_valid_q && eol_flags_q[FlagTruncated];
    irq_event[IrqLogOverflow]    = log_lose;
    irq_event[IrqCounterSat]     = |cnt_reach_max;
  end

  assign irq_clear = (write_access && write_target_q.irq_status && strobe_low) ?
      pwdata_i[NumIrq-1:0] : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_event;
  assign irq_enable_d = (write_access && write_target_q.irq_enable && strobe_low) ?
      pwdata_i[NumIrq-1:0] : irq_enable_q;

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
  assign irq_o                  = irq_q && rst_n;
  assign enable_o               = enable_q;
  assign commit_o               = commit_q;
  assign stop_o                 = stop_q;
  assign frame_o.base           = frame_base_q;
  assign frame_o.stride         = frame_stride_q;
  assign frame_o.lines          = frame_lines_q;
  assign frame_o.cfg.beams_log2 = mode_beams_q;
  assign frame_o.cfg.half       = mode_half_q;
  assign frame_o.cfg.first      = mode_first_q;
  assign frame_o.cfg.width      = mode_width_q;
  assign frame_o.cfg.length     = frame_length_q;
  assign stuck_run_o            = stuck_run_q;
  assign watchdog_o             = watchdog_q;
  assign out_shift_o            = out_shift_q;
  assign ch_enable_o            = ch_enable_q;
  assign coef_o                 = coef_active_q;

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
  `NBF_ASSERT(CoefIndexHeld, psel_i && penable_i |-> coef_index_q == coef_index)
  `NBF_ASSERT(CommitIsPulse, commit_q |=> !commit_q)
  `NBF_ASSERT(StopIsPulse, stop_q |=> !stop_q)
  `NBF_ASSERT(LogCountBounded, log_count_q <= LogCountW'(ErrLogDepth))
  `NBF_ASSERT(LogPointersAgree, log_count_q[LogPtrW-1:0] == log_tail_q - log_head_q)
  `NBF_ASSERT(LogPopNeedsEntry, log_pop |-> log_count_q != '0)
  `NBF_ASSERT(IrqMatchesStatus, irq_q == |(irq_status_q & irq_enable_q))
  `NBF_ASSERT(CoefPendingClears, activate_i && !coef_commit |=> !coef_pending_q)
  `NBF_ASSERT(CommitFrameSteady, commit_q |-> $stable(frame_o))
  `NBF_ASSERT(CoefTaken, activate_i && coef_pending_q |=> coef_active_q == $past(coef_shadow_q))
  `NBF_ASSERT(CoefKeptOtherwise, !(activate_i && coef_pending_q) |=> $stable(coef_active_q))
  `NBF_ASSERT(CoefCommitStaysPending, coef_commit |=> coef_pending_q)
  `NBF_ASSERT(LostSaturates, log_lost_q == LostMax && !log_clear |=> log_lost_q == LostMax)
  for (genvar i = 0; i < NumCounters; i++) begin : g_cnt_check
    `NBF_ASSERT(CounterNeverDecreases, !cnt_clear |=> cnt_q[i] >= $past(cnt_q[i]))
    `NBF_ASSERT(CounterStepsByOne, !cnt_clear |=> cnt_q[i] - $past(cnt_q[i]) <= CntW'(1))
    `NBF_ASSERT(CounterSaturates, cnt_q[i] == CntMax && !cnt_clear |=> cnt_q[i] == CntMax)
  end
  for (genvar i = 0; i < NumIrq; i++) begin : g_irq_check
    `NBF_ASSERT(IrqEventWins, irq_event[i] |=> irq_status_q[i])
    `NBF_ASSERT(IrqClearDrops, irq_clear[i] && !irq_event[i] |=> !irq_status_q[i])
  end
  `NBF_ASSERT_KNOWN(IrqKnown, irq_q)
  `NBF_ASSERT_KNOWN(SlaveErrorKnown, pslverr_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
