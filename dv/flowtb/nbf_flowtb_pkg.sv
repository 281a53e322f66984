// Flow testbench classes
`include "nbf_flowtb_defs.svh"

package nbf_flowtb_pkg;
  import nbf_flow_pkg::*;

  localparam int NBEAM = `NBF_FLOWTB_NBEAM;

  `include "nbf_flow_log.sv"
  `include "nbf_flow_rng.sv"
  `include "nbf_flow_types.sv"
  `include "nbf_flow_dsp.sv"
  `include "nbf_flow_regs_model.sv"
  `include "nbf_flow_model.sv"
  `include "nbf_flow_stim.sv"
  `include "nbf_flow_scoreboard.sv"
  `include "nbf_flow_monitor.sv"
  `include "nbf_flow_apb_driver.sv"
  `include "nbf_flow_source.sv"
  `include "nbf_flow_sink.sv"
  `include "nbf_flow_env.sv"
  `include "nbf_flow_tests.sv"
  `include "nbf_flow_tests_stream.sv"
  `include "nbf_flow_tests_ctrl.sv"
  `include "nbf_flow_tests_findings.sv"
  `include "nbf_flow_tests_campaign.sv"
  `include "nbf_flow_tests_last.sv"
endpackage
