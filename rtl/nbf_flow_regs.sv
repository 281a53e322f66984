// APB4 register file of the I/Q and color-flow processor. Software writes the
// frame settings and the FIR bank into shadow registers, and a COMMIT checks
// them at once against the commit rules. A legal commit stays pending, with
// the shadow locked, until the framer's apply copies it into the committed set.
// The framer's events and the end-of-line beats leaving the block feed the
// counters, the error log, the last line and the interrupts.
module nbf_flow_regs
  import nbf_flow_pkg::*;
#(
    parameter int unsigned NBEAM = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    // Address bits 1:0 are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [FlowApbAddrW-1:0] paddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [FlowApbDataW-1:0] pwdata_i,
    input  logic [             3:0] pstrb_i,
    // APB4 protection is not used by the block
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [             2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [FlowApbDataW-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,
    output logic                    irq_o,

    // Settings
    output flow_frame_t                                   frame_o,
    output logic        [FlowNumCoefs-1:0][FlowCoefW-1:0] coef_o,
    output logic                                          enable_o,
    output logic                                          check_numbers_o,
    output logic                                          commit_pending_o,

    // Framer
    input logic         apply_i,
    input flow_events_t events_i,
    input flow_state_t  state_i,

    // Output
    input logic         line_done_i,
    input flow_status_t line_status_i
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
  localparam int unsigned CntIdxW = $clog2(FlowNumCounters);
  localparam int unsigned LogPtrW = $clog2(FlowLogDepth);
  localparam int unsigned LogCountW = $clog2(FlowLogDepth + 1);
  localparam int unsigned LostW = 16;
  localparam int unsigned LogFlagsW = 7;
  localparam int unsigned NumTaps = 3;
  localparam int unsigned WindowW = FlowStartW + 1;
  localparam logic [11:0] RegCntLast = FlowRegCntBase + 12'(4 * (FlowNumCounters - 1));
  localparam logic [CntW-1:0] CntMax = '1;
  localparam logic [LostW-1:0] LostMax = '1;
  localparam logic [LogCountW-1:0] LogFull = LogCountW'(FlowLogDepth);

  // COUNTER_CLEAR bits
  localparam int unsigned ClearCounters = 0;
  localparam int unsigned ClearLog = 1;

  // Shadow settings as the registers hold them
  typedef struct packed {
    logic [2:0]                            beams;
    logic [3:0]                            decimation;
    logic [FlowNcoW-1:0]                   demod_freq;
    logic [FlowIqLinesW-1:0]               iq_lines;
    logic [FlowPacketsW-1:0]               packets;
    logic [FlowEnsembleW-1:0]              ensemble;
    logic [FlowWallTapsW-1:0]              wall_taps;
    logic [NumTaps-1:0][FlowWallCoefW-1:0] wall_coef;
    logic [FlowStartW-1:0]                 flow_start;
    logic [FlowLengthW-1:0]                flow_length;
    logic [3:0]                            range_avg;
    logic [FlowLogW-1:0]                   threshold;
    logic [FlowFlagsW-1:0]                 invalid_mask;
    logic [FlowLineW-1:0]                  origin;
  } shadow_t;

  localparam shadow_t ShadowReset = '{
      beams: 3'(NBEAM),
      decimation: 4'(FlowDecimationReset),
      demod_freq: '0,
      iq_lines: FlowIqLinesW'(FlowIqLinesReset),
      packets: '0,
      ensemble: FlowEnsembleW'(FlowEnsembleReset),
      wall_taps: FlowWallTapsW'(FlowWallTapsReset),
      wall_coef: '{FlowWallCoefReset[10:8], FlowWallCoefReset[6:4], FlowWallCoefReset[2:0]},
      flow_start: '0,
      flow_length: FlowLengthW'(FlowFlowLengthReset),
      range_avg: 4'(FlowRangeAvgReset),
      threshold: '0,
      invalid_mask: FlowFlagsW'(FlowInvalidMaskReset),
      origin: '0
  };

  // Registers whose access has a side effect
  typedef enum logic [4:0] {
    SelOther,
    SelCtrl,
    SelBeams,
    SelDecimation,
    SelDemodFreq,
    SelIqLines,
    SelPackets,
    SelEnsemble,
    SelWallTaps,
    SelWallCoef,
    SelFlowStart,
    SelFlowLength,
    SelRangeAvg,
    SelFlowThreshold,
    SelInvalidMask,
    SelFrameOrigin,
    SelIrqStatus,
    SelIrqEnable,
    SelErrLogPop,
    SelCounterClear,
    SelCoef
  } reg_sel_e;

  localparam flow_state_t StateReset = '{
      idle: FlowStatusReset[FlowStatusIdle],
      running: FlowStatusReset[FlowStatusRunning],
      aligned: FlowStatusReset[FlowStatusAligned],
      position: '0,
      last_no: '0
  };

  typedef struct packed {
    flow_role_e            kind;
    logic [FlowLineW-1:0]  line_no;
    logic [FlowFlagsW-1:0] up_flags;
    logic [LogFlagsW-1:0]  flags;
  } log_entry_t;

  function automatic logic [FlowApbDataW-1:0] strobed(input logic [FlowApbDataW-1:0] current,
                                                      input logic [FlowApbDataW-1:0] wdata,
                                                      input logic [3:0] strb);
    for (int b = 0; b < 4; b++) begin
      strobed[8*b+:8] = strb[b] ? wdata[8*b+:8] : current[8*b+:8];
    end
  endfunction

  function automatic logic [FlowApbDataW-1:0] wall_coef_word(
      input logic [NumTaps-1:0][FlowWallCoefW-1:0] coef);
    wall_coef_word = '0;
    for (int k = 0; k < NumTaps; k++) begin
      wall_coef_word[4*k+:FlowWallCoefW] = coef[k];
    end
  endfunction

  function automatic logic [FlowWallCoefW-1:0] magnitude(input logic [FlowWallCoefW-1:0] coef);
    magnitude = coef[FlowWallCoefW-1] ? -coef : coef;
  endfunction

  // Commit rules
  // The rules look at the frame fields only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic legal(input shadow_t raw);
    logic [3:0] wall_sum;
    logic [WindowW-1:0] window_end;
    wall_sum = '0;
    for (int k = 0; k < NumTaps; k++) begin
      if (k < int'(raw.wall_taps)) begin
        wall_sum = wall_sum + 4'(magnitude(raw.wall_coef[k]));
      end
    end
    window_end = WindowW'(raw.flow_start) + WindowW'(raw.flow_length);
    legal = raw.beams inside {3'd1, 3'd2, 3'd4} && int'(raw.beams) <= NBEAM &&
        raw.decimation inside {4'd2, 4'd4, 4'd8} &&
        raw.ensemble >= FlowEnsembleW'(FlowMinEnsemble) &&
        raw.ensemble <= FlowEnsembleW'(FlowMaxEnsemble) &&
        raw.ensemble > FlowEnsembleW'(raw.wall_taps) && raw.wall_taps != '0 &&
        wall_sum <= 4'(FlowWallSumMax) && raw.flow_length != '0 &&
        raw.flow_length <= FlowLengthW'(FlowMaxLength) &&
        window_end <= WindowW'(FlowWindowEnd) && raw.range_avg inside {4'd1, 4'd2, 4'd4, 4'd8} &&
        (raw.iq_lines != '0 || (raw.packets != '0 && raw.ensemble != '0));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Effective values of a legal set, log2 fields and unused wall taps at zero
  function automatic flow_frame_t effective(input shadow_t raw);
    effective.cfg.beams_log2  = raw.beams[2] ? 2'd2 : raw.beams[1] ? 2'd1 : 2'd0;
    effective.cfg.decim_log2  = raw.decimation[3] ? 2'd3 : raw.decimation[2] ? 2'd2 : 2'd1;
    effective.cfg.demod_freq  = raw.demod_freq;
    effective.cfg.flow_start  = raw.flow_start;
    effective.cfg.flow_length = raw.flow_length;
    effective.cfg.wall_taps   = raw.wall_taps;
    for (int k = 0; k < NumTaps; k++) begin
      effective.cfg.wall_coef[k] = (k < int'(raw.wall_taps)) ? raw.wall_coef[k] : '0;
    end
    effective.cfg.range_log2 = raw.range_avg[3] ? 2'd3 :
        raw.range_avg[2] ? 2'd2 : raw.range_avg[1] ? 2'd1 : 2'd0;
    effective.cfg.threshold = raw.threshold;
    effective.iq_lines = raw.iq_lines;
    effective.packets = raw.packets;
    effective.ensemble = raw.ensemble;
    effective.invalid_mask = raw.invalid_mask;
    effective.origin = raw.origin;
  endfunction

  // APB access
  logic                                              ready;
  logic                                              access;
  logic                                              write_access;
  logic                                              read_access;
  logic         [               11:0]                reg_addr;
  logic         [        CntIdxW-1:0]                cnt_index;
  logic         [   FlowCoefIdxW-1:0]                coef_index;
  reg_sel_e                                          sel;
  logic                                              mapped;
  logic                                              writable;
  logic                                              shadowed;
  logic         [   FlowApbDataW-1:0]                read_data;
  reg_sel_e                                          sel_q;
  logic         [   FlowCoefIdxW-1:0]                coef_index_q;
  logic                                              mapped_q;
  logic                                              writable_q;
  logic                                              shadowed_q;
  logic         [   FlowApbDataW-1:0]                read_data_q;
  logic                                              refused;
  logic         [   FlowApbDataW-1:0]                wall_coef_written;
  logic                                              write_hit;

  // Control and commit
  logic                                              ctrl_write;
  logic                                              commit_request;
  logic                                              commit_accept;
  logic                                              commit_reject;
  logic                                              apply;
  logic                                              enable_q;
  logic                                              check_numbers_q;
  logic                                              pending_q;
  logic                                              error_q;
  logic                                              legal_q;
  shadow_t                                           shadow_q;
  flow_frame_t                                       frame_q;
  logic         [   FlowNumCoefs-1:0][FlowCoefW-1:0] coef_shadow_q;
  logic         [   FlowNumCoefs-1:0][FlowCoefW-1:0] coef_q;

  // Framer state and output lines
  flow_state_t                                       state_q;
  logic                                              line_done_q;
  flow_status_t                                      line_q;
  logic                                              damaged;
  logic                                              last_valid_q;
  flow_status_t                                      last_q;

  // Counters
  logic         [FlowNumCounters-1:0]                cnt_inc;
  logic         [FlowNumCounters-1:0]                cnt_step_max;
  logic         [FlowNumCounters-1:0][     CntW-1:0] cnt_value;
  logic                                              cnt_clear;

  // Error log
  log_entry_t   [   FlowLogDepth-1:0]                log_mem_q;
  logic         [        LogPtrW-1:0]                log_head_q;
  logic         [        LogPtrW-1:0]                log_tail_q;
  logic         [      LogCountW-1:0]                log_count_q;
  logic         [      LogCountW-1:0]                log_count_kept;
  logic                                              log_overflow_q;
  logic         [          LostW-1:0]                log_lost_q;
  logic                                              log_held;
  logic                                              log_clear;
  logic                                              log_push;
  logic                                              log_pop;
  logic                                              log_lose;
  logic         [        LogPtrW-1:0]                log_write_ptr;
  log_entry_t                                        log_head;

  // Interrupts
  logic         [    FlowNumIrqs-1:0]                irq_event;
  logic         [    FlowNumIrqs-1:0]                irq_clear;
  logic         [    FlowNumIrqs-1:0]                irq_write_mask;
  logic         [    FlowNumIrqs-1:0]                irq_status_q;
  logic         [    FlowNumIrqs-1:0]                irq_status_d;
  logic         [    FlowNumIrqs-1:0]                irq_enable_q;
  logic         [    FlowNumIrqs-1:0]                irq_enable_d;
  logic                                              irq_q;

  // Ready follows the reset itself, so an access held across the release
  // completes in the first cycle out of reset
  assign ready        = rst_n;

  assign access       = psel_i && penable_i && ready;
  assign write_access = access && pwrite_i;
  assign read_access  = access && !pwrite_i;
  assign reg_addr     = {paddr_i[FlowApbAddrW-1:2], 2'b00};
  assign cnt_index    = CntIdxW'((reg_addr - FlowRegCntBase) >> 2);
  assign coef_index   = reg_addr[FlowCoefIdxW+1:2];
  assign log_held     = log_count_q != '0;
  assign log_head     = log_mem_q[log_head_q];

  // Address decode and read mux
  always_comb begin
    sel       = SelOther;
    mapped    = 1'b1;
    writable  = 1'b0;
    shadowed  = 1'b0;
    read_data = '0;
    unique case (reg_addr)
      FlowRegId:           read_data = FlowIdValue;
      FlowRegVersion:      read_data = FlowVersionValue;
      FlowRegCtrl: begin
        sel = SelCtrl;
        writable = 1'b1;
        read_data[FlowCtrlEnable] = enable_q;
        read_data[FlowCtrlCheckNumbers] = check_numbers_q;
      end
      FlowRegStatus: begin
        read_data[FlowStatusIdle] = state_q.idle;
        read_data[FlowStatusRunning] = state_q.running;
        read_data[FlowStatusCommitPending] = pending_q;
        read_data[FlowStatusAligned] = state_q.aligned;
        read_data[FlowStatusCommitError] = error_q;
      end
      FlowRegBeams: begin
        sel       = SelBeams;
        read_data = FlowApbDataW'(shadow_q.beams);
      end
      FlowRegDecimation: begin
        sel       = SelDecimation;
        read_data = FlowApbDataW'(shadow_q.decimation);
      end
      FlowRegDemodFreq: begin
        sel       = SelDemodFreq;
        read_data = FlowApbDataW'(shadow_q.demod_freq);
      end
      FlowRegIqLines: begin
        sel       = SelIqLines;
        read_data = FlowApbDataW'(shadow_q.iq_lines);
      end
      FlowRegPackets: begin
        sel       = SelPackets;
        read_data = FlowApbDataW'(shadow_q.packets);
      end
      FlowRegEnsemble: begin
        sel       = SelEnsemble;
        read_data = FlowApbDataW'(shadow_q.ensemble);
      end
      FlowRegWallTaps: begin
        sel       = SelWallTaps;
        read_data = FlowApbDataW'(shadow_q.wall_taps);
      end
      FlowRegWallCoef: begin
        sel       = SelWallCoef;
        read_data = wall_coef_word(shadow_q.wall_coef);
      end
      FlowRegFlowStart: begin
        sel       = SelFlowStart;
        read_data = FlowApbDataW'(shadow_q.flow_start);
      end
      FlowRegFlowLength: begin
        sel       = SelFlowLength;
        read_data = FlowApbDataW'(shadow_q.flow_length);
      end
      FlowRegRangeAvg: begin
        sel       = SelRangeAvg;
        read_data = FlowApbDataW'(shadow_q.range_avg);
      end
      FlowRegFlowThreshold: begin
        sel       = SelFlowThreshold;
        read_data = FlowApbDataW'(shadow_q.threshold);
      end
      FlowRegInvalidMask: begin
        sel       = SelInvalidMask;
        read_data = FlowApbDataW'(shadow_q.invalid_mask);
      end
      FlowRegFrameOrigin: begin
        sel       = SelFrameOrigin;
        read_data = FlowApbDataW'(shadow_q.origin);
      end
      FlowRegIrqStatus: begin
        sel       = SelIrqStatus;
        writable  = 1'b1;
        read_data = FlowApbDataW'(irq_status_q);
      end
      FlowRegIrqEnable: begin
        sel       = SelIrqEnable;
        writable  = 1'b1;
        read_data = FlowApbDataW'(irq_enable_q);
      end
      FlowRegLastLine:     read_data = {last_q.count, last_q.line_no};
      FlowRegLastFlags:    read_data = {last_q.flags, last_q.up_flags};
      FlowRegLastInfo:     read_data = {last_valid_q, 30'b0, last_q.kind};
      FlowRegCurrent:      read_data = {state_q.last_no, 3'b0, state_q.position};
      FlowRegErrLogHead: begin
        if (log_held) begin
          read_data = {1'b1, 14'b0, log_head.kind, log_head.line_no};
        end
      end
      FlowRegErrLogPop: begin
        sel = SelErrLogPop;
        if (log_held) begin
          read_data = {1'b1, 8'b0, log_head.flags, log_head.up_flags};
        end
      end
      FlowRegErrLogStatus: read_data = {log_lost_q, 7'b0, log_overflow_q, 4'b0, log_count_q};
      FlowRegCounterClear: begin
        sel      = SelCounterClear;
        writable = 1'b1;
      end
      default: begin
        if (reg_addr >= FlowRegCntBase && reg_addr <= RegCntLast) begin
          read_data = cnt_value[cnt_index];
        end else if (reg_addr[11:8] == FlowRegCoefBase[11:8]) begin
          sel       = SelCoef;
          read_data = FlowApbDataW'(coef_shadow_q[coef_index]);
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
    if (sel inside {[SelBeams : SelFrameOrigin], SelCoef}) begin
      writable = 1'b1;
      shadowed = 1'b1;
    end
  end

  // Registered decode
  // The decode and the read mux are taken from paddr_i in every cycle, so the
  // access phase reads and writes from the flops of its setup phase and
  // paddr_i reaches no register but these. They have no reset because an
  // access held across the release of reset must see the decode of its own
  // address.
  always_ff @(posedge clk_i) begin
    sel_q        <= sel;
    coef_index_q <= coef_index;
    mapped_q     <= mapped;
    writable_q   <= writable;
    shadowed_q   <= shadowed;
    read_data_q  <= read_data;
  end

  assign refused = shadowed_q && pending_q;
  assign write_hit = write_access && writable_q && !refused;
  assign prdata_o = read_access ? read_data_q : '0;
  assign pready_o = ready;
  assign pslverr_o = access && (!mapped_q || (pwrite_i && (!writable_q || refused)));

  // Control and commit
  // A COMMIT is checked against legal_q, which trails the shadow by a cycle to
  // keep the rules off the APB path. Access phases are at least two cycles
  // apart, so it is current at every commit.
  assign ctrl_write = write_hit && sel_q == SelCtrl && pstrb_i[0];
  assign commit_request = ctrl_write && pwdata_i[FlowCtrlCommit] && !pending_q;
  assign commit_accept = commit_request && legal_q;
  assign commit_reject = commit_request && !legal_q;
  assign apply = apply_i && pending_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      enable_q        <= FlowCtrlReset[FlowCtrlEnable];
      check_numbers_q <= FlowCtrlReset[FlowCtrlCheckNumbers];
      pending_q       <= 1'b0;
      error_q         <= 1'b0;
      legal_q         <= legal(ShadowReset);
    end else begin
      if (ctrl_write) begin
        enable_q        <= pwdata_i[FlowCtrlEnable];
        check_numbers_q <= pwdata_i[FlowCtrlCheckNumbers];
      end
      if (commit_accept) begin
        pending_q <= 1'b1;
        error_q   <= 1'b0;
      end else if (commit_reject) begin
        error_q <= 1'b1;
      end else if (apply) begin
        pending_q <= 1'b0;
      end
      legal_q <= legal(shadow_q);
    end
  end

  // Shadow settings
  assign wall_coef_written = strobed(wall_coef_word(shadow_q.wall_coef), pwdata_i, pstrb_i);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= ShadowReset;
    end else if (write_hit) begin
      unique case (sel_q)
        SelBeams: shadow_q.beams <= 3'(strobed(32'(shadow_q.beams), pwdata_i, pstrb_i));
        SelDecimation: begin
          shadow_q.decimation <= 4'(strobed(32'(shadow_q.decimation), pwdata_i, pstrb_i));
        end
        SelDemodFreq: begin
          shadow_q.demod_freq <= FlowNcoW'(strobed(32'(shadow_q.demod_freq), pwdata_i, pstrb_i));
        end
        SelIqLines: begin
          shadow_q.iq_lines <= FlowIqLinesW'(strobed(32'(shadow_q.iq_lines), pwdata_i, pstrb_i));
        end
        SelPackets: begin
          shadow_q.packets <= FlowPacketsW'(strobed(32'(shadow_q.packets), pwdata_i, pstrb_i));
        end
        SelEnsemble: begin
          shadow_q.ensemble <= FlowEnsembleW'(strobed(32'(shadow_q.ensemble), pwdata_i, pstrb_i));
        end
        SelWallTaps: begin
          shadow_q.wall_taps <= FlowWallTapsW'(strobed(32'(shadow_q.wall_taps), pwdata_i, pstrb_i));
        end
        SelWallCoef: begin
          for (int k = 0; k < NumTaps; k++) begin
            shadow_q.wall_coef[k] <= wall_coef_written[4*k+:FlowWallCoefW];
          end
        end
        SelFlowStart: begin
          shadow_q.flow_start <= FlowStartW'(strobed(32'(shadow_q.flow_start), pwdata_i, pstrb_i));
        end
        SelFlowLength: begin
          shadow_q.flow_length <=
              FlowLengthW'(strobed(32'(shadow_q.flow_length), pwdata_i, pstrb_i));
        end
        SelRangeAvg: begin
          shadow_q.range_avg <= 4'(strobed(32'(shadow_q.range_avg), pwdata_i, pstrb_i));
        end
        SelFlowThreshold: begin
          shadow_q.threshold <= FlowLogW'(strobed(32'(shadow_q.threshold), pwdata_i, pstrb_i));
        end
        SelInvalidMask: begin
          shadow_q.invalid_mask <=
              FlowFlagsW'(strobed(32'(shadow_q.invalid_mask), pwdata_i, pstrb_i));
        end
        SelFrameOrigin: begin
          shadow_q.origin <= FlowLineW'(strobed(32'(shadow_q.origin), pwdata_i, pstrb_i));
        end
        default:  ;
      endcase
    end
  end

  // FIR bank
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      coef_shadow_q <= '0;
    end else if (write_hit && sel_q == SelCoef) begin
      coef_shadow_q[coef_index_q] <=
          FlowCoefW'(strobed(32'(coef_shadow_q[coef_index_q]), pwdata_i, pstrb_i));
    end
  end

  // Committed set
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= effective(ShadowReset);
      coef_q  <= '0;
    end else if (apply) begin
      frame_q <= effective(shadow_q);
      coef_q  <= coef_shadow_q;
    end
  end

  // Framer state
  // STATUS and CURRENT read the state a cycle after the framer shows it, the
  // same delay its events take through the counters.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StateReset;
    end else begin
      state_q <= state_i;
    end
  end

  // Output lines
  // The end-of-line beat is registered at its handshake and acted on in the
  // next cycle, which keeps the stream handshake off the counter paths.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      line_done_q  <= 1'b0;
      line_q       <= '0;
      last_valid_q <= 1'b0;
      last_q       <= '0;
    end else begin
      line_done_q <= line_done_i;
      if (line_done_i) begin
        line_q <= line_status_i;
      end
      if (line_done_q) begin
        last_valid_q <= 1'b1;
        last_q       <= line_q;
      end
    end
  end

  assign damaged = line_done_q && (line_q.up_flags != '0 || line_q.flags != '0);

  // Counters
  // A clear in the same cycle as a count keeps the count, so the counter
  // restarts at one.
  assign cnt_clear = write_hit && sel_q == SelCounterClear && pstrb_i[0] && pwdata_i[ClearCounters];

  always_comb begin
    cnt_inc                 = '0;
    cnt_inc[CntInputLines]  = events_i.input_line;
    cnt_inc[CntIqLines]     = line_done_q && line_q.kind == RoleIq;
    cnt_inc[CntFlowLines]   = line_done_q && line_q.kind == RoleFlow;
    cnt_inc[CntDamaged]     = damaged;
    cnt_inc[CntGaps]        = events_i.gap;
    cnt_inc[CntDiscarded]   = events_i.discarded;
    cnt_inc[CntLostPackets] = events_i.lost_packet;
    cnt_inc[CntRejected]    = commit_reject;
  end

  for (genvar i = 0; i < FlowNumCounters; i++) begin : g_counter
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
  assign log_clear = write_hit && sel_q == SelCounterClear && pstrb_i[0] && pwdata_i[ClearLog];
  // The pop follows the valid bit of the word returned, so an entry pushed
  // into an empty log during the setup phase is not taken by this read.
  assign log_pop = read_access && sel_q == SelErrLogPop && read_data_q[FlowApbDataW-1] && log_held;
  assign log_count_kept = log_count_q - LogCountW'(log_pop);
  assign log_push = damaged && (log_clear || log_count_kept != LogFull);
  assign log_lose = damaged && !log_clear && log_count_kept == LogFull;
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
          kind: line_q.kind,
          line_no: line_q.line_no,
          up_flags: line_q.up_flags,
          flags: line_q.flags[LogFlagsW-1:0]
      };
    end
  end

  // Interrupts
  // A status bit that is cleared and set in the same cycle stays set. IDLE
  // rises in the cycle STATUS.IDLE does.
  always_comb begin
    irq_event                    = '0;
    irq_event[IrqLineDone]       = line_done_q;
    irq_event[IrqLineDamaged]    = damaged;
    irq_event[IrqLineGap]        = events_i.gap;
    irq_event[IrqPacketLost]     = events_i.lost_packet;
    irq_event[IrqCommitApplied]  = apply;
    irq_event[IrqCommitRejected] = commit_reject;
    irq_event[IrqIdle]           = state_i.idle && !state_q.idle;
    irq_event[IrqLogOverflow]    = log_lose;
    irq_event[IrqCounterSat]     = |cnt_step_max;
  end

  // Bits 8 and up sit in the second byte lane
  always_comb begin
    for (int i = 0; i < FlowNumIrqs; i++) begin
      irq_write_mask[i] = pstrb_i[i/8];
    end
  end

  assign irq_clear = (write_hit && sel_q == SelIrqStatus) ?
      pwdata_i[FlowNumIrqs-1:0] & irq_write_mask : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_event;
  assign irq_enable_d = (write_hit && sel_q == SelIrqEnable) ? FlowNumIrqs'(strobed(
      32'(irq_enable_q), pwdata_i, pstrb_i
  )) : irq_enable_q;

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
  assign irq_o            = irq_q && rst_n;
  assign frame_o          = frame_q;
  assign coef_o           = coef_q;
  assign enable_o         = enable_q;
  assign check_numbers_o  = check_numbers_q;
  assign commit_pending_o = pending_q;

  // Assertions
  if (!(NBEAM inside {1, 2, 4})) begin : g_bad_nbeam
    $fatal(1, "nbf_flow_regs: NBEAM must be 1, 2 or 4");
  end

  `NBF_ASSERT(PenableNeedsPsel, penable_i |-> psel_i)
  `NBF_ASSERT(AccessNeedsSetup, psel_i && penable_i |-> $past(psel_i))
  `NBF_ASSERT(SetupAfterDone, psel_i && penable_i |-> !$past(penable_i && pready_o))
  `NBF_ASSERT(AddressStable, psel_i && penable_i |-> $stable(paddr_i) && $stable(pwrite_i))
  `NBF_ASSERT(WriteDataStable, psel_i && penable_i && pwrite_i |-> $stable({pwdata_i, pstrb_i}))
  `NBF_ASSERT(
      DecodeOfSetup,
      psel_i && penable_i |-> sel_q == sel && coef_index_q == coef_index && {mapped_q, writable_q, shadowed_q} == {mapped, writable, shadowed})
  `NBF_ASSERT(ReadDataOnlyInRead, !read_access |-> prdata_o == '0)
  `NBF_ASSERT(ErrorOnlyInAccess, pslverr_o |-> access)
  `NBF_ASSERT(ShadowIsWritable, shadowed |-> writable && mapped)
  `NBF_ASSERT(
      EmptyLogReadsZero,
      !log_held && (reg_addr == FlowRegErrLogHead || reg_addr == FlowRegErrLogPop) |-> read_data == '0)

  // Commit
  `NBF_ASSERT(LegalCurrentAtCommit, commit_request |-> legal_q == legal(shadow_q))
  `NBF_ASSERT(ApplyNeedsPending, apply_i |-> pending_q)
  `NBF_ASSERT(AcceptSetsPending, commit_accept |=> pending_q && !error_q)
  `NBF_ASSERT(RejectKeepsSettings, commit_reject |=> error_q && !pending_q && $stable(frame_q)
                                   && $stable(coef_q))
  `NBF_ASSERT(PendingXorError, !(pending_q && error_q))
  `NBF_ASSERT(PendingLocksShadow, pending_q |=> $stable(shadow_q) && $stable(coef_shadow_q))
  `NBF_ASSERT(RefusedWriteErrs, write_access && refused |-> pslverr_o)
  `NBF_ASSERT(CommittedOnlyAtApply, !$past(apply) |-> $stable(frame_q) && $stable(coef_q))
  `NBF_ASSERT(ApplyCopies, $past(apply) |-> frame_q == $past(effective(shadow_q))
                           && coef_q == $past(coef_shadow_q) && !pending_q)
  `NBF_ASSERT(
      CommittedLegal,
      frame_q.cfg.beams_log2 <= 2'd2 && (1 << frame_q.cfg.beams_log2) <= NBEAM && frame_q.cfg.decim_log2 != '0 && frame_q.ensemble >= FlowEnsembleW'(FlowMinEnsemble) && frame_q.ensemble <= FlowEnsembleW'(FlowMaxEnsemble) && frame_q.cfg.wall_taps != '0 && frame_q.ensemble > FlowEnsembleW'(frame_q.cfg.wall_taps) && frame_q.cfg.flow_length != '0 && frame_q.cfg.flow_length <= FlowLengthW'(FlowMaxLength) && WindowW'(frame_q.cfg.flow_start) + WindowW'(frame_q.cfg.flow_length) <= WindowW'(FlowWindowEnd) && (frame_q.iq_lines != '0 || frame_q.packets != '0))
  `NBF_ASSERT(IdleNotRunning, state_q.idle |-> !state_q.running)

  // Log
  `NBF_ASSERT(LogCountBounded, log_count_q <= LogFull)
  `NBF_ASSERT(LogPointersAgree, log_count_q[LogPtrW-1:0] == log_tail_q - log_head_q)
  `NBF_ASSERT(LogPopNeedsEntry, log_pop |-> log_held)
  `NBF_ASSERT(LogPushOrLose, damaged |-> log_push != log_lose)
  `NBF_ASSERT(LogLoseWhenFull, log_lose |-> log_count_q == LogFull)
  `NBF_ASSERT(LogOverflowWithLoss, log_overflow_q == (log_lost_q != '0))
  `NBF_ASSERT(LogClearKeepsPush, log_clear |=> log_count_q == LogCountW'($past(log_push)))
  `NBF_ASSERT(LostSaturates, log_lost_q == LostMax && !log_clear |=> log_lost_q == LostMax)
  `NBF_ASSERT(LastLineTaken, line_done_q |=> last_valid_q && last_q == $past(line_q))

  // Counters and interrupts
  for (genvar i = 0; i < FlowNumCounters; i++) begin : g_counter_check
    `NBF_ASSERT(CounterNeverDecreases, !cnt_clear |=> cnt_value[i] >= $past(cnt_value[i]))
    `NBF_ASSERT(CounterStepsByOne, !cnt_clear |=> cnt_value[i] - $past(cnt_value[i]) <= CntW'(1))
    `NBF_ASSERT(CounterCounts,
                cnt_inc[i] && !cnt_clear && cnt_value[i] != CntMax |=> $changed(cnt_value[i]))
    `NBF_ASSERT(CounterSaturates, cnt_value[i] == CntMax && !cnt_clear |=> cnt_value[i] == CntMax)
    `NBF_ASSERT(CounterClearKeepsCount, cnt_clear |=> cnt_value[i] == CntW'($past(cnt_inc[i])))
  end
  for (genvar i = 0; i < FlowNumIrqs; i++) begin : g_irq_check
    `NBF_ASSERT(IrqEventWins, irq_event[i] |=> irq_status_q[i])
    `NBF_ASSERT(IrqClearDrops, irq_clear[i] && !irq_event[i] |=> !irq_status_q[i])
    `NBF_ASSERT(IrqHolds, !irq_clear[i] && irq_status_q[i] |=> irq_status_q[i])
  end
  `NBF_ASSERT(IrqMatchesStatus, irq_q == |(irq_status_q & irq_enable_q))
  `NBF_ASSERT_KNOWN(IrqKnown, irq_q)
  `NBF_ASSERT_KNOWN(SlaveErrorKnown, pslverr_o)
  `NBF_ASSERT_KNOWN(InputsKnown, {apply_i, events_i, line_done_i})
  `NBF_ASSERT_KNOWN(SettingsKnown, {enable_q, check_numbers_q, pending_q})

endmodule
