// Testbench classes
`include "nbf_tb_defs.svh"

package nbf_tb_pkg;
  import nbf_pkg::*;

  localparam int NCH = `NBF_TB_NCH;
  localparam int NBEAM = `NBF_TB_NBEAM;

  // Line flag bits of the end-of-line status word
  localparam int FlagTableCrc = 0;
  localparam int FlagTableAxi = 1;
  localparam int FlagTableFormat = 2;
  localparam int FlagNotReady = 3;
  localparam int FlagMissingTrigger = 4;
  localparam int FlagAborted = 5;
  localparam int FlagEmpty = 6;
  localparam int FlagTruncated = 7;
  localparam int FlagDelayClamped = 8;
  localparam int FlagOutputSat = 9;
  localparam int FlagNoChannels = 10;
  localparam int FlagChannelSat = 11;
  localparam int FlagChannelFault = 12;
  localparam int FlagTxSkipped = 13;
  localparam bit [15:0] InvalidFlags = 16'h005F;

  `include "nbf_log.sv"
  `include "nbf_tb_types.sv"
  `include "nbf_model.sv"
  `include "nbf_adc_driver.sv"
  `include "nbf_trig_driver.sv"
  `include "nbf_apb_driver.sv"
  `include "nbf_axi_mem.sv"
  `include "nbf_scoreboard.sv"
  `include "nbf_axis_sink.sv"
  `include "nbf_tau_monitor.sv"
  `include "nbf_env.sv"
  `include "nbf_tests.sv"
  `include "nbf_tests_regs.sv"
  `include "nbf_tests_reset.sv"
  `include "nbf_tests_faults.sv"
  `include "nbf_tests_errors.sv"
  `include "nbf_tests_line.sv"
  `include "nbf_tests_fetch.sv"
  `include "nbf_tests_enable.sv"
  `include "nbf_tests_soak.sv"
  `include "nbf_tests_skip.sv"
  `include "nbf_tests_edges.sv"
  `include "nbf_tests_table_time.sv"
  `include "nbf_tests_control.sv"
endpackage
