// Nagoya-BF shared widths, constants and types
package nbf_pkg;

  // Not every unit uses every constant, so unused ones are expected here
  /* verilator lint_off UNUSEDPARAM */

  // Sizes
  localparam int unsigned SampleW = 14;
  localparam int unsigned AdcW = 16;
  localparam int unsigned RingSamples = 512;
  localparam int unsigned RingPairs = RingSamples / 2;
  localparam int unsigned PairAddrW = 8;
  localparam int unsigned PairW = 32;

  // Line timing
  localparam int unsigned Lag = 504;
  localparam int unsigned Gap = 16;
  localparam int unsigned WidxW = 16;
  localparam int unsigned IdxW = 14;
  localparam int unsigned LenW = 15;
  localparam int unsigned MaxLen = 16384;
  localparam int unsigned AgeW = 15;
  localparam int unsigned LineW = 16;

  // Delays
  localparam int unsigned TauW = 13;
  localparam int unsigned TauMax = 7695;
  localparam int unsigned PhaseW = 4;
  localparam int unsigned UnitW = 3;
  localparam int unsigned StepW = 2;

  // Tables
  localparam int unsigned MaxSegs = 512;
  localparam int unsigned SegCntW = 10;
  localparam int unsigned SegIdxW = 9;
  localparam int unsigned BndW = 14;
  localparam int unsigned CodeW = 2;
  localparam int unsigned MaxWords = 4900;
  localparam int unsigned WordsW = 13;
  localparam logic [15:0] TableTag = 16'h4246;
  localparam int unsigned CancelWords = 2 * (Lag - Gap);
  localparam int unsigned AxiAddrW = 32;
  localparam int unsigned AxiDataW = 64;
  localparam int unsigned BurstBeats = 64;
  localparam int unsigned MaxOutstanding = 4;

  // Datapath
  localparam int unsigned CoefW = 14;
  localparam int unsigned CoefFrac = 12;
  localparam int unsigned NumPhases = 16;
  localparam int unsigned NumTaps = 4;
  localparam int unsigned NumCoefs = NumPhases * NumTaps;
  localparam int unsigned WeightW = 12;
  localparam int unsigned InterpW = 15;
  localparam int unsigned ContribW = 20;
  localparam int unsigned ShiftW = 4;
  localparam int unsigned RecipW = 17;
  localparam int unsigned BeatW = 16;
  localparam int unsigned OutDataW = 64;

  // Output
  localparam int unsigned TuserW = 8;
  localparam int unsigned FlagsW = 16;
  localparam int unsigned OutFifoDepth = 32;
  localparam int unsigned StatusQueueDepth = 8;
  localparam int unsigned LineQueueDepth = 32;

  // Registers
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam logic [31:0] IdValue = 32'h4E42_4631;
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam int unsigned ErrLogDepth = 16;

  // Register offsets
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegFrameBase = 12'h010;
  localparam logic [11:0] RegFrameStride = 12'h014;
  localparam logic [11:0] RegFrameLines = 12'h018;
  localparam logic [11:0] RegFrameMode = 12'h01C;
  localparam logic [11:0] RegFrameLength = 12'h020;
  localparam logic [11:0] RegStuckRun = 12'h024;
  localparam logic [11:0] RegWatchdog = 12'h028;
  localparam logic [11:0] RegOutShift = 12'h02C;
  localparam logic [11:0] RegChEnableLo = 12'h030;
  localparam logic [11:0] RegChEnableHi = 12'h034;
  localparam logic [11:0] RegIrqStatus = 12'h040;
  localparam logic [11:0] RegIrqEnable = 12'h044;
  localparam logic [11:0] RegLastStatus = 12'h050;
  localparam logic [11:0] RegLastInfo = 12'h054;
  localparam logic [11:0] RegLastSatLo = 12'h060;
  localparam logic [11:0] RegLastSatHi = 12'h064;
  localparam logic [11:0] RegLastStuckLo = 12'h068;
  localparam logic [11:0] RegLastStuckHi = 12'h06C;
  localparam logic [11:0] RegLastMisLo = 12'h070;
  localparam logic [11:0] RegLastMisHi = 12'h074;
  localparam logic [11:0] RegLastExclLo = 12'h078;
  localparam logic [11:0] RegLastExclHi = 12'h07C;
  localparam logic [11:0] RegErrLogPop = 12'h080;
  localparam logic [11:0] RegErrLogStatus = 12'h084;
  localparam logic [11:0] RegCurrent = 12'h088;
  localparam logic [11:0] RegCounterClear = 12'h08C;
  localparam logic [11:0] RegCntBase = 12'h090;
  localparam int unsigned NumCounters = 16;
  localparam logic [11:0] RegCoefBase = 12'h100;

  // Segment code
  typedef enum logic [CodeW-1:0] {
    CodeHold = 2'd0,
    CodeStep1 = 2'd1,
    CodeStep2 = 2'd2,
    CodeInvalid = 2'd3
  } code_e;

  // Fetch state as seen in CURRENT
  typedef enum logic [2:0] {
    FetchIdle = 3'd0,
    FetchBusy = 3'd1,
    FetchGood = 3'd2,
    FetchDrain = 3'd3
  } fetch_state_e;

  // Line flags, bit 0 first in the status word
  typedef struct packed {
    logic [1:0] reserved;
    logic tx_skipped;
    logic channel_fault;
    logic channel_sat;
    logic no_channels;
    logic output_sat;
    logic delay_clamped;
    logic truncated;
    logic empty;
    logic aborted;
    logic missing_trigger;
    logic table_not_ready;
    logic table_format;
    logic table_axi;
    logic table_crc;
  } line_flags_t;

  // Line settings taken from the active frame
  typedef struct packed {
    logic [1:0] beams_log2;
    logic half;
    logic [5:0] first;
    logic [6:0] width;
    logic [LenW-1:0] length;
  } line_cfg_t;

  // Frame settings as committed
  typedef struct packed {
    logic [AxiAddrW-1:0] base;
    logic [AxiAddrW-1:0] stride;
    logic [15:0] lines;
    line_cfg_t cfg;
  } frame_t;

  // Per-lane parameters from a table parameter word
  typedef struct packed {
    logic [TauW-1:0] tau0;
    logic [UnitW-1:0] unit;
    logic dir;
    logic [WeightW-1:0] weight;
    logic [IdxW-1:0] start;
  } lane_param_t;

  // Table header, word 0
  typedef struct packed {
    logic [7:0] reserved_hi;
    logic [WordsW-1:0] words;
    logic [SegCntW-1:0] segs;
    logic [6:0] width;
    logic [5:0] first;
    logic reserved_lo;
    logic half;
    logic [1:0] beams_log2;
    logic [15:0] tag;
  } table_hdr_t;

  // End-of-line record; rep_count more lines follow with rep_flags
  typedef struct packed {
    logic [LineW-1:0] line_no;
    line_flags_t flags;
    logic [LenW-1:0] delivered;
    logic [LineW-1:0] rep_count;
    line_flags_t rep_flags;
  } status_rec_t;

  // Per-period broadcast of line timing, registered, valid in both cycles
  typedef struct packed {
    logic swap;
    logic activate;
    logic start;
    logic compute;
    logic first;
    logic last;
    logic [IdxW-1:0] n;
    logic [WidxW-1:0] w0;
    logic [LineW-1:0] line_no;
  } line_timing_t;

  // Token that travels with the data from compute to the stream output
  typedef struct packed {
    logic data_valid;
    logic last;
    logic [IdxW-1:0] n;
    logic [LineW-1:0] line_no;
    logic [1:0] beams_log2;
    logic [ShiftW-1:0] out_shift;
    logic rec_valid;
    status_rec_t rec;
  } token_t;

  // Fetch result, one pulse per finished or rejected table
  typedef struct packed {
    logic [LineW-1:0] tag;
    logic good;
    logic err_crc;
    logic err_axi;
    logic err_format;
  } fetch_result_t;

  // Untriggered line whose table fetch has started
  typedef struct packed {
    logic valid;
    logic decided;
    logic err_crc;
    logic err_axi;
    logic err_format;
    line_cfg_t cfg;
    logic [AxiAddrW-1:3] addr;
  } pending_t;

  // TUSER bits
  localparam int unsigned TuserEol = 0;
  localparam int unsigned TuserSat = 1;
  localparam int unsigned TuserNoch = 2;

  /* verilator lint_on UNUSEDPARAM */

endpackage
