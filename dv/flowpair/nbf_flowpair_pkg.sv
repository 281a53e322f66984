// Classes of the receive and processor pairing testbench
`include "nbf_tb_defs.svh"
`include "nbf_flowtb_defs.svh"

package nbf_flowpair_pkg;
  import nbf_pkg::*;
  import nbf_tb_pkg::*;
  import nbf_flow_pkg::*;
  import nbf_flowtb_pkg::*;

  // Processor block flags
  localparam int BlockLineGap = 0;
  localparam int BlockLongLine = 1;
  localparam int BlockIqSat = 2;
  localparam int BlockFlowSat = 3;
  localparam int BlockMemberInvalid = 4;
  localparam int BlockShortMember = 5;
  localparam int BlockPacketDamaged = 6;

  `include "nbf_flowpair_types.sv"
  `include "nbf_flowpair_monitor.sv"
  `include "nbf_flowpair_map.sv"
  `include "nbf_flowpair_test.sv"
endpackage
