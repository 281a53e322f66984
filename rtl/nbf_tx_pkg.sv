// Nagoya-BF transmit beamformer widths, constants and types
package nbf_tx_pkg;

  // Sizes
  localparam int unsigned TxSlots = 64;
  localparam int unsigned TxDelayW = 13;
  localparam int unsigned TxSteps = 32;
  localparam int unsigned TxStepIdxW = 5;
  localparam int unsigned TxStepCntW = 6;
  localparam int unsigned TxHoldW = 6;
  localparam int unsigned TxWaveLenW = 11;
  localparam int unsigned TxSpanW = 14;
  localparam int unsigned TxIntervalW = 24;
  localparam int unsigned TxMinInterval = 256;
  localparam int unsigned TxEventW = 16;
  localparam int unsigned TxFrameW = 16;
  localparam int unsigned TxT0W = 16;
  localparam int unsigned TxDeadW = 4;
  localparam int unsigned TxMaxOnW = 11;
  localparam int unsigned TxClampW = 6;

  // Timing seen at the ports, in cycles
  localparam int unsigned TxFireLatency = 4;
  localparam int unsigned TxSyncLatency = 3;
  localparam int unsigned TxInhibitLatency = 4;
  localparam int unsigned TxEndMargin = 16;

  // Descriptor
  localparam int unsigned TxDescWords = 22;
  localparam int unsigned TxBeatW = 5;
  localparam int unsigned TxWaveWord = 1;
  localparam int unsigned TxElementWord = 5;
  localparam int unsigned TxCrcWord = 21;
  localparam logic [15:0] TxTag = 16'h5854;
  localparam int unsigned TxAxiAddrW = 32;
  localparam int unsigned TxAxiDataW = 64;

  // Registers
  localparam int unsigned TxApbAddrW = 12;
  localparam int unsigned TxApbDataW = 32;
  localparam logic [31:0] TxIdValue = 32'h4E42_5458;
  localparam logic [31:0] TxVersionValue = 32'h0001_0000;
  localparam int unsigned TxLogDepth = 16;
  localparam int unsigned TxNumCounters = 11;
  localparam int unsigned TxNumIrqs = 8;

  // Register offsets
  localparam logic [11:0] TxRegId = 12'h000;
  localparam logic [11:0] TxRegVersion = 12'h004;
  localparam logic [11:0] TxRegCtrl = 12'h008;
  localparam logic [11:0] TxRegStatus = 12'h00C;
  localparam logic [11:0] TxRegFrameBase = 12'h010;
  localparam logic [11:0] TxRegFrameStride = 12'h014;
  localparam logic [11:0] TxRegFrameEvents = 12'h018;
  localparam logic [11:0] TxRegFrameRepeat = 12'h01C;
  localparam logic [11:0] TxRegT0Offset = 12'h020;
  localparam logic [11:0] TxRegDeadTime = 12'h024;
  localparam logic [11:0] TxRegMaxOn = 12'h028;
  localparam logic [11:0] TxRegAbortClamp = 12'h02C;
  localparam logic [11:0] TxRegFallback = 12'h030;
  localparam logic [11:0] TxRegSyncTimeout = 12'h034;
  localparam logic [11:0] TxRegRxTrigDefault = 12'h038;
  localparam logic [11:0] TxRegIrqStatus = 12'h040;
  localparam logic [11:0] TxRegIrqEnable = 12'h044;
  localparam logic [11:0] TxRegLastStatus = 12'h050;
  localparam logic [11:0] TxRegLastEvent = 12'h054;
  localparam logic [11:0] TxRegCurrent = 12'h058;
  localparam logic [11:0] TxRegErrLogHead = 12'h080;
  localparam logic [11:0] TxRegErrLogPop = 12'h084;
  localparam logic [11:0] TxRegErrLogStatus = 12'h088;
  localparam logic [11:0] TxRegCounterClear = 12'h08C;
  localparam logic [11:0] TxRegCntBase = 12'h090;

  // CTRL bits
  localparam int unsigned TxCtrlEnable = 0;
  localparam int unsigned TxCtrlCommit = 1;
  localparam int unsigned TxCtrlStop = 2;
  localparam int unsigned TxCtrlAbort = 3;
  localparam int unsigned TxCtrlExternal = 4;
  localparam int unsigned TxCtrlAlign = 5;

  // Counter order from CNT_FIRED at 0x090
  typedef enum logic [3:0] {
    CntFired = 4'd0,
    CntSkipped = 4'd1,
    CntNotReady = 4'd2,
    CntCrc = 4'd3,
    CntAxi = 4'd4,
    CntFormat = 4'd5,
    CntInhibited = 4'd6,
    CntBusy = 4'd7,
    CntSyncMissing = 4'd8,
    CntAborted = 4'd9,
    CntSyncEarly = 4'd10
  } tx_counter_e;

  // Interrupt bits of IRQ_STATUS
  typedef enum logic [2:0] {
    IrqFrameDone = 3'd0,
    IrqSkipped = 3'd1,
    IrqDescError = 3'd2,
    IrqAborted = 3'd3,
    IrqSyncEarly = 3'd4,
    IrqInhibit = 3'd5,
    IrqLogOverflow = 3'd6,
    IrqCounterSat = 3'd7
  } tx_irq_e;

  // Output level of one waveform step
  typedef enum logic [1:0] {
    LevelOff = 2'd0,
    LevelPos = 2'd1,
    LevelNeg = 2'd2,
    LevelClamp = 2'd3
  } tx_level_e;

  // Waveform step, one byte of words 1 to 4
  typedef struct packed {
    tx_level_e level;
    logic [TxHoldW-1:0] hold;
  } tx_step_t;

  // Element slot, 16 bits of words 5 to 20
  typedef struct packed {
    logic enable;
    logic [1:0] reserved;
    logic [TxDelayW-1:0] delay;
  } tx_element_t;

  // Descriptor word 0
  typedef struct packed {
    logic [TxIntervalW-1:0] interval;
    logic rx_trig;
    logic invert;
    logic [TxStepCntW-1:0] steps;
    logic [TxEventW-1:0] index;
    logic [15:0] tag;
  } tx_header_t;

  // Outcome of a descriptor fetch
  typedef enum logic [1:0] {
    DescGood = 2'd0,
    DescCrc = 2'd1,
    DescAxi = 2'd2,
    DescFormat = 2'd3
  } tx_desc_status_e;

  // Event flags, bit 0 first in LAST_STATUS and the error log
  typedef struct packed {
    logic aborted;
    logic sync_missing;
    logic busy;
    logic inhibited;
    logic format;
    logic axi;
    logic crc;
    logic not_ready;
  } tx_flags_t;

  // One record per slot, in slot order
  typedef struct packed {
    logic [TxFrameW-1:0] frame;
    logic [TxEventW-1:0] event_no;
    logic fired;
    logic rx_trig;
    tx_flags_t flags;
  } tx_record_t;

  // Frame settings, effective values as taken at a commit
  typedef struct packed {
    logic external;
    logic align;
    logic [TxAxiAddrW-1:8] base;
    logic [TxAxiAddrW-1:8] stride;
    logic [TxEventW-1:0] events;
    logic [TxFrameW-1:0] repeats;
    logic [TxT0W-1:0] t0_offset;
    logic [TxDeadW-1:0] dead_time;
    logic [TxMaxOnW-1:0] max_on;
    logic [TxClampW-1:0] abort_clamp;
    logic [TxIntervalW-1:0] fallback;
    logic [TxIntervalW-1:0] sync_timeout;
    logic rx_trig_default;
  } tx_frame_t;

  // Head entry of the descriptor buffer as the sequencer sees it. The span
  // is FireLatency + largest enabled delay + waveform length, the cycles from
  // a fire to the end of the event.
  typedef struct packed {
    tx_desc_status_e status;
    logic [TxFrameW-1:0] frame;
    logic [TxEventW-1:0] event_no;
    logic [TxIntervalW-1:0] interval;
    logic rx_trig;
    logic [TxSpanW-1:0] span;
  } tx_desc_info_t;

  // Waveform of the head entry as the array takes it at a fire
  typedef struct packed {
    logic invert;
    logic [TxStepCntW-1:0] steps;
    tx_step_t [TxSteps-1:0] wave;
  } tx_wave_t;

  // Register file status inputs
  typedef struct packed {
    logic waiting;
    logic commit_pending;
    logic inhibit;
    logic array_busy;
    logic fetch_busy;
    logic running;
  } tx_status_t;

endpackage
