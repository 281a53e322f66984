// Transmit testbench classes
`include "nbf_txtb_defs.svh"

package nbf_txtb_pkg;
  import nbf_tx_pkg::*;

  localparam int NCH = `NBF_TXTB_NCH;

  // STATUS bits
  localparam int TxStatusRunning = 0;
  localparam int TxStatusFetchBusy = 1;
  localparam int TxStatusArrayBusy = 2;
  localparam int TxStatusInhibit = 3;
  localparam int TxStatusCommitPending = 4;
  localparam int TxStatusWaiting = 5;

  `include "nbf_tx_log.sv"
  `include "nbf_tx_rng.sv"
  `include "nbf_tx_crc.sv"
  `include "nbf_tx_desc.sv"
  `include "nbf_tx_types.sv"
  `include "nbf_tx_desc_info.sv"
  `include "nbf_tx_entry.sv"
  `include "nbf_tx_axi_mem.sv"
  `include "nbf_tx_regs_model.sv"
  `include "nbf_tx_array_model.sv"
  `include "nbf_tx_model.sv"
  `include "nbf_tx_scoreboard.sv"
  `include "nbf_tx_monitor.sv"
  `include "nbf_tx_apb_driver.sv"
  `include "nbf_tx_pin_driver.sv"
  `include "nbf_tx_env.sv"
  `include "nbf_tx_tests.sv"
  `include "nbf_tx_tests_desc.sv"
  `include "nbf_tx_tests_timing.sv"
  `include "nbf_tx_tests_abort.sv"
  `include "nbf_tx_tests_regs.sv"
  `include "nbf_tx_tests_faults.sv"
  `include "nbf_tx_tests_apb.sv"
  `include "nbf_tx_tests_edges.sv"
  `include "nbf_tx_tests_clamp.sv"
endpackage
