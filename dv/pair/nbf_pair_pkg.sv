// Classes of the pairing testbench
`include "nbf_tb_defs.svh"

package nbf_pair_pkg;
  import nbf_pkg::*;
  import nbf_tb_pkg::*;

  // Transmit registers
  localparam bit [11:0] TxId = 12'h000;
  localparam bit [11:0] TxCtrl = 12'h008;
  localparam bit [11:0] TxStatus = 12'h00C;
  localparam bit [11:0] TxFrameBase = 12'h010;
  localparam bit [11:0] TxFrameStride = 12'h014;
  localparam bit [11:0] TxFrameEvents = 12'h018;
  localparam bit [11:0] TxFrameRepeat = 12'h01C;
  localparam bit [11:0] TxT0Offset = 12'h020;
  localparam bit [11:0] TxAbortClamp = 12'h02C;
  localparam bit [11:0] TxFallback = 12'h030;
  localparam bit [11:0] TxSyncTimeout = 12'h034;
  localparam bit [11:0] TxRxTrigDefault = 12'h038;
  localparam bit [11:0] TxIrqStatus = 12'h040;
  localparam bit [11:0] TxErrLogHead = 12'h080;
  localparam bit [11:0] TxErrLogPop = 12'h084;
  localparam bit [11:0] TxErrLogStatus = 12'h088;
  localparam bit [11:0] TxCntBase = 12'h090;

  // Transmit event flags, and the counters after CNT_FIRED and CNT_SKIPPED in the same order
  localparam int TxFlagNotReady = 0;
  localparam int TxFlagCrc = 1;
  localparam int TxFlagAxi = 2;
  localparam int TxFlagFormat = 3;
  localparam int TxFlagInhibited = 4;
  localparam int TxFlagBusy = 5;
  localparam int TxFlagSyncMissing = 6;
  localparam int TxFlagAborted = 7;
  localparam int TxCounters = 11;
  localparam int TxCntSyncEarly = 10;

  // Cycles from a slot start to the first level of an element with delay 0
  localparam int FireLatency = 4;

  // Receive line flag of a trigger whose transmit slot did not fire
  localparam int LineFlagTxSkipped = 13;

  localparam bit [31:0] TxIdValue = 32'h4E42_5458;
  localparam bit [31:0] RxIdValue = 32'h4E42_4631;

  `include "nbf_pair_event.sv"
  `include "nbf_pair_monitor.sv"
  `include "nbf_pair_test.sv"
endpackage
