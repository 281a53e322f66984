// Port signals of the flow block with their clocking blocks and protocol checks
`include "nbf_flowtb_defs.svh"

interface nbf_flow_if (
    input logic clk
);
  longint cycle;
  logic rst_n;
  logic block_rst_n;
  logic [2:0] rst_sync;

  // Input stream
  logic s_tvalid;
  logic s_tready;
  logic [63:0] s_tdata;
  logic [7:0] s_tuser;
  logic s_tlast;

  // Output stream
  logic m_tvalid;
  logic m_tready;
  logic [63:0] m_tdata;
  logic [7:0] m_tuser;
  logic m_tlast;

  // APB4 and interrupt
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  bit checks_on;

  initial cycle = 0;
  always @(posedge clk) checks_on <= 1'b1;
  always @(posedge clk) cycle <= cycle + 1;

  // The block enters and leaves reset on the third rising edge after rst_n
  // falls or rises
  initial rst_sync = 3'b000;
  always @(posedge clk) rst_sync <= {rst_sync[1:0], rst_n === 1'b1};
  assign block_rst_n = rst_sync[2];

  clocking src_cb @(posedge clk);
    default input #1step output #1;
    input cycle, s_tready;
    output s_tvalid, s_tdata, s_tuser, s_tlast;
  endclocking

  clocking sink_cb @(posedge clk);
    default input #1step output #1;
    input cycle, m_tvalid;
    output m_tready;
  endclocking

  clocking apb_cb @(posedge clk);
    default input #1step output #1;
    input cycle, block_rst_n;
    output psel, penable, pwrite, paddr, pwdata, pstrb, pprot;
    input prdata, pready, pslverr;
  endclocking

  clocking mon @(posedge clk);
    default input #1step;
    input cycle, rst_n, block_rst_n;
    input s_tvalid, s_tready, s_tdata, s_tuser, s_tlast;
    input m_tvalid, m_tready, m_tdata, m_tuser, m_tlast;
    input psel, penable, pwrite, paddr, pwdata, pstrb, prdata, pready, pslverr, irq;
  endclocking

  // Output stream
  a_out_known :
  assert property (@(posedge clk) disable iff (!block_rst_n) !$isunknown({m_tvalid, s_tready}))
  else nbf_flowtb_pkg::nbf_flow_log::error("m_axis_tvalid_o or s_axis_tready_o unknown");
  a_out_payload_known :
  assert property (@(posedge clk) disable iff (!block_rst_n) m_tvalid |-> !$isunknown(
      {m_tdata, m_tuser, m_tlast}
  ))
  else nbf_flowtb_pkg::nbf_flow_log::error("output beat with unknown bits");
  a_out_hold :
  assert property (@(posedge clk) disable iff (!block_rst_n)
    m_tvalid && !m_tready |=> m_tvalid && $stable(
      {m_tdata, m_tuser, m_tlast}
  ))
  else nbf_flowtb_pkg::nbf_flow_log::error("output beat dropped or changed before tready");
  a_out_idle_low :
  assert property (@(posedge clk) disable iff (!checks_on)
    !m_tvalid |-> !m_tlast && m_tuser == 8'd0)
  else nbf_flowtb_pkg::nbf_flow_log::error("m_axis_tlast_o or tuser high without tvalid");
  a_out_user :
  assert property (@(posedge clk) disable iff (!block_rst_n)
    m_tvalid |-> m_tuser[7:2] == 6'd0 && m_tlast == m_tuser[0])
  else
    nbf_flowtb_pkg::nbf_flow_log::error(
        "output tuser bits 7:2 set or tlast not on the end-of-line beat");

  // APB
  a_pready_first :
  assert property (@(posedge clk) disable iff (!block_rst_n) psel && penable |-> pready === 1'b1)
  else nbf_flowtb_pkg::nbf_flow_log::error("apb: access not completed in its first access phase");
  a_read_known :
  assert property (@(posedge clk) disable iff (!block_rst_n)
    psel && penable && pready |-> !$isunknown(
      {prdata, pslverr}
  ))
  else nbf_flowtb_pkg::nbf_flow_log::error("apb: read data or pslverr unknown");
  a_irq_known :
  assert property (@(posedge clk) disable iff (!block_rst_n) !$isunknown(irq))
  else nbf_flowtb_pkg::nbf_flow_log::error("irq_o unknown");

  // Internal reset
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (!checks_on)
    !block_rst_n |-> s_tready !== 1'b1 && m_tvalid !== 1'b1 && pready !== 1'b1 && irq !== 1'b1)
  else
    nbf_flowtb_pkg::nbf_flow_log::error(
        "s_axis_tready_o, m_axis_tvalid_o, pready_o or irq_o high in reset");
endinterface
