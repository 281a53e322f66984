// Nagoya-BF I/Q and color-flow processor widths, constants and types
package nbf_flow_pkg;

  // Not every unit uses every constant, so unused ones are expected here
  /* verilator lint_off UNUSEDPARAM */

  // Streams
  localparam int unsigned FlowDataW = 64;
  localparam int unsigned FlowTuserW = 8;
  localparam int unsigned FlowSampleW = 16;
  localparam int unsigned FlowLineW = 16;
  localparam int unsigned FlowFlagsW = 16;
  localparam int unsigned FlowCountW = 16;
  localparam int unsigned FlowMaxBeats = 16384;
  localparam int unsigned FlowBeatIdxW = 15;
  localparam int unsigned FlowInFifoDepth = 8;
  localparam int unsigned FlowOutFifoDepth = 64;
  localparam int unsigned FlowOweW = 7;
  localparam int unsigned FlowMaxOwe = 17;

  // Timing in cycles
  localparam int unsigned FlowBeatSpacing = 2;
  localparam int unsigned FlowLineGap = 32;
  localparam int unsigned FlowApplyAfterEol = 8;
  localparam int unsigned FlowRemBudget = 24;
  localparam int unsigned FlowMixLat = 4;
  localparam int unsigned FlowDecLat = 6;
  localparam int unsigned FlowTailFirst = 2;
  localparam int unsigned FlowTailSpacing = 4;
  localparam int unsigned FlowMaxTail = 4;
  localparam int unsigned FlowCorrLat = 8;
  localparam int unsigned FlowEstLat = 28;
  localparam int unsigned FlowIqDelay = FlowCorrLat + FlowEstLat;
  localparam int unsigned FlowIdleDelay = 64;

  // Mixer
  localparam int unsigned FlowNcoW = 24;
  localparam int unsigned FlowSinIdxW = 12;
  localparam int unsigned FlowSinQuarter = 1024;
  localparam int unsigned FlowSinScale = 32767;
  localparam int unsigned FlowMixShift = 15;

  // Decimator
  localparam int unsigned FlowNumCoefs = 64;
  localparam int unsigned FlowCoefW = 16;
  localparam int unsigned FlowCoefIdxW = 6;
  localparam int unsigned FlowTapsPerDecim = 8;
  localparam int unsigned FlowAccsInFlight = 8;
  localparam int unsigned FlowDecAccW = 37;
  localparam int unsigned FlowDecShift = 15;
  localparam int unsigned FlowSampleIdxW = 13;
  localparam int unsigned FlowMaxSamples = 8192;

  // Frame
  localparam int unsigned FlowIqLinesW = 12;
  localparam int unsigned FlowPacketsW = 8;
  localparam int unsigned FlowEnsembleW = 5;
  localparam int unsigned FlowMemberW = 4;
  localparam int unsigned FlowPosW = 13;
  localparam int unsigned FlowMinEnsemble = 2;
  localparam int unsigned FlowMaxEnsemble = 16;

  // Window and ensemble memory
  localparam int unsigned FlowStartW = 13;
  localparam int unsigned FlowLengthW = 10;
  localparam int unsigned FlowDepthW = 9;
  localparam int unsigned FlowMaxLength = 512;
  localparam int unsigned FlowWindowEnd = 8192;
  localparam int unsigned FlowEntryW = 256;
  localparam int unsigned FlowMemDepth = 512;
  localparam int unsigned FlowMemWidth = 64;
  localparam int unsigned FlowMemMacros = 4;

  // Wall filter and sums
  localparam int unsigned FlowWallTapsW = 2;
  localparam int unsigned FlowWallCoefW = 3;
  localparam int unsigned FlowWallSumMax = 4;
  localparam int unsigned FlowYW = 19;
  localparam int unsigned FlowR0W = 40;
  localparam int unsigned FlowR1W = 40;

  // Estimator
  localparam int unsigned FlowRangeLog2W = 2;
  localparam int unsigned FlowAvgW = 43;
  localparam int unsigned FlowNormBit = 21;
  localparam int unsigned FlowCordicInW = 24;
  localparam int unsigned FlowCordicW = 26;
  localparam int unsigned FlowCordicIters = 14;
  localparam int unsigned FlowAngleW = 20;
  localparam int unsigned FlowPhaseW = 16;
  localparam int unsigned FlowLogW = 16;
  localparam int unsigned FlowLogFracBits = 6;
  localparam int unsigned FlowCordicGainLog = 184;

  // atan(2^-i) in 2^-20 turns, rounded
  localparam logic [FlowAngleW-1:0] FlowAtan[FlowCordicIters] = '{
      20'd131072,
      20'd77376,
      20'd40884,
      20'd20753,
      20'd10417,
      20'd5213,
      20'd2607,
      20'd1304,
      20'd652,
      20'd326,
      20'd163,
      20'd81,
      20'd41,
      20'd20
  };

  // 256 * log2(1 + f/64), rounded
  localparam logic [7:0] FlowLogFrac[64] = '{
      8'd0,
      8'd6,
      8'd11,
      8'd17,
      8'd22,
      8'd28,
      8'd33,
      8'd38,
      8'd44,
      8'd49,
      8'd54,
      8'd59,
      8'd63,
      8'd68,
      8'd73,
      8'd78,
      8'd82,
      8'd87,
      8'd92,
      8'd96,
      8'd100,
      8'd105,
      8'd109,
      8'd113,
      8'd118,
      8'd122,
      8'd126,
      8'd130,
      8'd134,
      8'd138,
      8'd142,
      8'd146,
      8'd150,
      8'd154,
      8'd157,
      8'd161,
      8'd165,
      8'd169,
      8'd172,
      8'd176,
      8'd179,
      8'd183,
      8'd186,
      8'd190,
      8'd193,
      8'd197,
      8'd200,
      8'd203,
      8'd207,
      8'd210,
      8'd213,
      8'd216,
      8'd220,
      8'd223,
      8'd226,
      8'd229,
      8'd232,
      8'd235,
      8'd238,
      8'd241,
      8'd244,
      8'd247,
      8'd250,
      8'd253
  };

  // Registers
  localparam int unsigned FlowApbAddrW = 12;
  localparam int unsigned FlowApbDataW = 32;
  localparam logic [31:0] FlowIdValue = 32'h4E42_464C;
  localparam logic [31:0] FlowVersionValue = 32'h0001_0000;
  localparam int unsigned FlowLogDepth = 8;
  localparam int unsigned FlowNumCounters = 8;
  localparam int unsigned FlowNumIrqs = 9;

  // Register offsets
  localparam logic [11:0] FlowRegId = 12'h000;
  localparam logic [11:0] FlowRegVersion = 12'h004;
  localparam logic [11:0] FlowRegCtrl = 12'h008;
  localparam logic [11:0] FlowRegStatus = 12'h00C;
  localparam logic [11:0] FlowRegBeams = 12'h010;
  localparam logic [11:0] FlowRegDecimation = 12'h014;
  localparam logic [11:0] FlowRegDemodFreq = 12'h018;
  localparam logic [11:0] FlowRegIqLines = 12'h01C;
  localparam logic [11:0] FlowRegPackets = 12'h020;
  localparam logic [11:0] FlowRegEnsemble = 12'h024;
  localparam logic [11:0] FlowRegWallTaps = 12'h028;
  localparam logic [11:0] FlowRegWallCoef = 12'h02C;
  localparam logic [11:0] FlowRegFlowStart = 12'h030;
  localparam logic [11:0] FlowRegFlowLength = 12'h034;
  localparam logic [11:0] FlowRegRangeAvg = 12'h038;
  localparam logic [11:0] FlowRegFlowThreshold = 12'h03C;
  localparam logic [11:0] FlowRegInvalidMask = 12'h040;
  localparam logic [11:0] FlowRegFrameOrigin = 12'h044;
  localparam logic [11:0] FlowRegIrqStatus = 12'h050;
  localparam logic [11:0] FlowRegIrqEnable = 12'h054;
  localparam logic [11:0] FlowRegLastLine = 12'h060;
  localparam logic [11:0] FlowRegLastFlags = 12'h064;
  localparam logic [11:0] FlowRegLastInfo = 12'h068;
  localparam logic [11:0] FlowRegCurrent = 12'h06C;
  localparam logic [11:0] FlowRegErrLogHead = 12'h080;
  localparam logic [11:0] FlowRegErrLogPop = 12'h084;
  localparam logic [11:0] FlowRegErrLogStatus = 12'h088;
  localparam logic [11:0] FlowRegCounterClear = 12'h08C;
  localparam logic [11:0] FlowRegCntBase = 12'h090;
  localparam logic [11:0] FlowRegCoefBase = 12'h100;

  // Reset values that are not zero
  localparam logic [31:0] FlowCtrlReset = 32'h0000_0004;
  localparam logic [31:0] FlowStatusReset = 32'h0000_0001;
  localparam logic [31:0] FlowDecimationReset = 32'd4;
  localparam logic [31:0] FlowIqLinesReset = 32'd1;
  localparam logic [31:0] FlowEnsembleReset = 32'd8;
  localparam logic [31:0] FlowWallTapsReset = 32'd2;
  localparam logic [31:0] FlowWallCoefReset = 32'h0000_0071;
  localparam logic [31:0] FlowFlowLengthReset = 32'd256;
  localparam logic [31:0] FlowRangeAvgReset = 32'd1;
  localparam logic [31:0] FlowInvalidMaskReset = 32'h0000_20DF;

  // CTRL bits
  localparam int unsigned FlowCtrlEnable = 0;
  localparam int unsigned FlowCtrlCommit = 1;
  localparam int unsigned FlowCtrlCheckNumbers = 2;

  // STATUS bits
  localparam int unsigned FlowStatusIdle = 0;
  localparam int unsigned FlowStatusRunning = 1;
  localparam int unsigned FlowStatusCommitPending = 2;
  localparam int unsigned FlowStatusAligned = 3;
  localparam int unsigned FlowStatusCommitError = 4;

  // Stream TUSER bits
  localparam int unsigned FlowTuserEol = 0;
  localparam int unsigned FlowTuserKind = 1;

  // Counter order from CNT_INPUT_LINES at 0x090
  typedef enum logic [2:0] {
    CntInputLines = 3'd0,
    CntIqLines = 3'd1,
    CntFlowLines = 3'd2,
    CntDamaged = 3'd3,
    CntGaps = 3'd4,
    CntDiscarded = 3'd5,
    CntLostPackets = 3'd6,
    CntRejected = 3'd7
  } flow_counter_e;

  // Interrupt bits of IRQ_STATUS
  typedef enum logic [3:0] {
    IrqLineDone = 4'd0,
    IrqLineDamaged = 4'd1,
    IrqLineGap = 4'd2,
    IrqPacketLost = 4'd3,
    IrqCommitApplied = 4'd4,
    IrqCommitRejected = 4'd5,
    IrqIdle = 4'd6,
    IrqLogOverflow = 4'd7,
    IrqCounterSat = 4'd8
  } flow_irq_e;

  // Role of a processed line
  typedef enum logic {
    RoleIq   = 1'b0,
    RoleFlow = 1'b1
  } flow_role_e;

  // Block flags, bits 63:48 of an output end-of-line beat, bit 0 first
  typedef struct packed {
    logic [8:0] reserved;
    logic packet_damaged;
    logic short_member;
    logic member_invalid;
    logic flow_sat;
    logic iq_sat;
    logic long_line;
    logic line_gap;
  } flow_flags_t;

  // Depth flags, bits 63:48 of a flow data beat
  typedef struct packed {
    logic [13:0] reserved;
    logic sat;
    logic below_threshold;
  } flow_depth_flags_t;

  // Datapath settings in force for one line, effective values
  typedef struct packed {
    logic [1:0] beams_log2;
    logic [1:0] decim_log2;
    logic [FlowNcoW-1:0] demod_freq;
    logic [FlowStartW-1:0] flow_start;
    logic [FlowLengthW-1:0] flow_length;
    logic [FlowWallTapsW-1:0] wall_taps;
    logic [2:0][FlowWallCoefW-1:0] wall_coef;
    logic [FlowRangeLog2W-1:0] range_log2;
    logic [FlowLogW-1:0] threshold;
  } flow_cfg_t;

  // Committed set as the framer uses it
  typedef struct packed {
    flow_cfg_t cfg;
    logic [FlowIqLinesW-1:0] iq_lines;
    logic [FlowPacketsW-1:0] packets;
    logic [FlowEnsembleW-1:0] ensemble;
    logic [FlowFlagsW-1:0] invalid_mask;
    logic [FlowLineW-1:0] origin;
  } flow_frame_t;

  // Line descriptor, passed down with the start of every processed line
  typedef struct packed {
    flow_role_e role;
    logic [FlowMemberW-1:0] member;
    logic [FlowMemberW-1:0] proc;
    logic fresh;
    logic last;
    logic [FlowLengthW-1:0] limit;
    flow_cfg_t cfg;
  } flow_line_t;

  // End-of-line token, passed down behind the last sample of a line
  typedef struct packed {
    logic [FlowLineW-1:0] line_no;
    logic [FlowFlagsW-1:0] up_flags;
    flow_flags_t flags;
  } flow_eol_t;

  // One complex sample of one beam, I in the low half
  typedef struct packed {
    logic signed [FlowSampleW-1:0] q;
    logic signed [FlowSampleW-1:0] i;
  } flow_iq_t;

  // Ensemble memory entry of one depth and beam, bit 0 last
  typedef struct packed {
    logic [32:0] reserved;
    logic sat;
    logic signed [FlowR1W-1:0] r1_im;
    logic signed [FlowR1W-1:0] r1_re;
    logic [FlowR0W-1:0] r0;
    logic signed [FlowYW-1:0] y1_q;
    logic signed [FlowYW-1:0] y1_i;
    flow_iq_t x2;
    flow_iq_t x1;
  } flow_entry_t;

  // Final sums of one depth and beam
  typedef struct packed {
    logic sat;
    logic [FlowR0W-1:0] r0;
    logic signed [FlowR1W-1:0] r1_re;
    logic signed [FlowR1W-1:0] r1_im;
  } flow_sums_t;

  // Estimate of one depth and beam, laid out as its output beat
  typedef struct packed {
    flow_depth_flags_t flags;
    logic [FlowLogW-1:0] log_r1;
    logic [FlowLogW-1:0] log_r0;
    logic signed [FlowPhaseW-1:0] phase;
  } flow_est_t;

  // Output line as the register file records it
  typedef struct packed {
    flow_role_e kind;
    logic [FlowLineW-1:0] line_no;
    logic [FlowCountW-1:0] count;
    logic [FlowFlagsW-1:0] up_flags;
    flow_flags_t flags;
  } flow_status_t;

  // Framer events, one-cycle pulses
  typedef struct packed {
    logic input_line;
    logic discarded;
    logic gap;
    logic lost_packet;
  } flow_events_t;

  // Framer state for STATUS and CURRENT
  typedef struct packed {
    logic idle;
    logic running;
    logic aligned;
    logic [FlowPosW-1:0] position;
    logic [FlowLineW-1:0] last_no;
  } flow_state_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
