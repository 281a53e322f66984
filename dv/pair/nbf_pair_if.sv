// Trigger link between the two blocks and the timing inputs of the transmit block
interface nbf_pair_if (
    input logic clk,
    input logic rst_n
);
  logic rx_trig;
  logic rx_skip;
  logic sample;
  logic sync;
  logic inhibit;
  // Some element at positive or negative, and some element clamped
  logic drive;
  logic clamp;

  clocking cb @(posedge clk);
    default input #1step output #1;
    input rst_n, rx_trig, rx_skip, sample, drive;
    output sync, inhibit;
  endclocking

  a_trig_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({rx_trig, rx_skip}))
  else nbf_tb_pkg::nbf_log::error("pair: rx_trig_o or rx_skip_o unknown");
  a_skip_with_trig :
  assert property (@(posedge clk) disable iff (!rst_n) rx_skip |-> rx_trig)
  else nbf_tb_pkg::nbf_log::error("pair: rx_skip_o high without rx_trig_o");
  a_trig_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) rx_trig |=> !rx_trig)
  else nbf_tb_pkg::nbf_log::error("pair: rx_trig_o high for more than one cycle");
endinterface
