// Testbench interfaces with their clocking blocks and protocol checks
`include "nbf_tb_defs.svh"

interface nbf_ctl_if (
    input logic clk
);
  logic rst_n;
  logic block_rst_n;
  logic [2:0] sync;
  longint cycle;

  always @(posedge clk) cycle <= cycle + 1;

  // The block enters and leaves reset on the third rising edge after rst_n
  // falls or rises: two edges in the synchronizer of the top and one in the
  // retiming flop at the entry of every unit. The block holds its reset from
  // time 0 until then, and so does the model.
  initial sync = 3'b000;
  always @(posedge clk) sync <= {sync[1:0], rst_n === 1'b1};
  assign block_rst_n = sync[2];

  clocking cb @(posedge clk);
    default input #1step;
    input cycle;
  endclocking
endinterface

interface nbf_adc_if (
    input logic clk
);
  localparam int unsigned NCH = `NBF_TB_NCH;

  logic [NCH*16-1:0] adc_data;
  logic [NCH-1:0] adc_valid;
  logic trig;
  logic trig_skip;

  clocking cb @(posedge clk);
    default input #1step output #1;
    output adc_data, adc_valid, trig, trig_skip;
  endclocking
endinterface

interface nbf_apb_if (
    input logic clk,
    input logic rst_n
);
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

  clocking cb @(posedge clk);
    default input #1step output #1;
    output psel, penable, pwrite, paddr, pwdata, pstrb, pprot;
    input prdata, pready, pslverr, irq;
  endclocking

  // Protocol
  a_pready_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> !$isunknown(pready))
  else nbf_tb_pkg::nbf_log::error("apb: pready unknown");
  a_prdata_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && pready && !pwrite |-> !$isunknown(
      {prdata, pslverr}
  ))
  else nbf_tb_pkg::nbf_log::error("apb: read data unknown");
  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq))
  else nbf_tb_pkg::nbf_log::error("apb: irq unknown");
endinterface

interface nbf_axi_if (
    input logic clk,
    input logic rst_n
);
  logic [31:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arid;
  logic arvalid;
  logic arready;
  logic [63:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rid;
  logic rvalid;
  logic rready;

  clocking cb @(posedge clk);
    default input #1step output #1;
    input araddr, arlen, arsize, arburst, arid, arvalid, rready;
    output arready, rdata, rresp, rlast, rid, rvalid;
  endclocking

  // Address channel handshake
  a_arvalid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(arvalid))
  else nbf_tb_pkg::nbf_log::error("axi: arvalid unknown");
  a_ar_known :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> !$isunknown(
      {araddr, arlen, arsize, arburst, arid}
  ))
  else nbf_tb_pkg::nbf_log::error("axi: AR payload unknown");
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {araddr, arlen, arsize, arburst, arid}
  ))
  else nbf_tb_pkg::nbf_log::error("axi: AR dropped or changed before arready");

  // The block takes every read beat once out of reset
  a_rready_high :
  assert property (@(posedge clk) disable iff (!rst_n) rready)
  else nbf_tb_pkg::nbf_log::error("axi: rready low out of reset");
endinterface

interface nbf_axis_if (
    input logic clk,
    input logic rst_n
);
  logic tvalid;
  logic tready;
  logic [63:0] tdata;
  logic [7:0] tuser;
  logic tlast;

  clocking cb @(posedge clk);
    default input #1step output #1;
    input tvalid, tdata, tuser, tlast;
    output tready;
  endclocking

  // Stream protocol
  a_tvalid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid))
  else nbf_tb_pkg::nbf_log::error("axis: tvalid unknown");
  a_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(
      {tdata, tuser, tlast}
  ))
  else nbf_tb_pkg::nbf_log::error("axis: payload unknown");
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      {tdata, tuser, tlast}
  ))
  else nbf_tb_pkg::nbf_log::error("axis: beat dropped or changed before tready");
  a_last_is_eol :
  assert property (@(posedge clk) disable iff (!rst_n)
    tvalid |-> tlast == tuser[0] && tuser[7:3] == 5'd0)
  else nbf_tb_pkg::nbf_log::error("axis: tlast and tuser disagree");
  a_eol_format :
  assert property (@(posedge clk) disable iff (!rst_n)
    tvalid && tlast |-> tdata[31] == 1'b0 && tdata[63:48] == 16'd0 && tdata[47:46] == 2'd0)
  else nbf_tb_pkg::nbf_log::error("axis: end-of-line word has bits set outside its fields");
endinterface

interface nbf_probe_if (
    input logic clk
);
  localparam int unsigned NCH = `NBF_TB_NCH;
  localparam int unsigned NBEAM = `NBF_TB_NBEAM;

  logic [NBEAM*NCH*13-1:0] lane_tau;
  logic commit;
  logic activate;
  logic fetch_start;
  logic [31:0] fetch_addr;
  logic [5:0] line_queue_count;

  clocking cb @(posedge clk);
    default input #1step;
    input lane_tau;
    input commit;
    input activate;
    input fetch_start;
    input fetch_addr;
    input line_queue_count;
  endclocking
endinterface

// Changes of a block's outputs, which must fall on a rising clock edge, or on a change of an
// input for the outputs that follow inputs through logic (APB read data follows psel). In a
// zero-delay simulation an output that follows an asynchronous reset changes between edges.
interface nbf_edge_if (
    input logic clk
);
  logic on;
  logic [255:0] watched;
  logic [63:0] inputs;
  string name = "block";
  int changes;
  int off_edge;
  realtime edge_at;
  realtime input_at[$];
  realtime changed_at[$];
  logic [255:0] changed_bits[$];
  logic [255:0] last_value;

  always @(inputs) input_at.push_back($realtime);
  always @(watched) begin
    if (on === 1'b1) begin
      changed_at.push_back($realtime);
      changed_bits.push_back(watched ^ last_value);
    end
    last_value = watched;
  end

  // A change is judged at the next edge, once every input change of its instant is recorded
  always @(posedge clk) begin
    foreach (changed_at[k]) begin
      bit excused;
      excused = changed_at[k] == $realtime || changed_at[k] == edge_at;
      foreach (input_at[j]) if (input_at[j] == changed_at[k]) excused = 1'b1;
      changes++;
      if (!excused) begin
        off_edge++;
        nbf_tb_pkg::nbf_log::error($sformatf(
                                   "%s: outputs 0x%0h changed at %0.3f ns, between the edges at %0.3f and %0.3f ns",
                                   name,
                                   changed_bits[k],
                                   changed_at[k],
                                   edge_at,
                                   $realtime
                                   ));
      end
    end
    changed_at.delete();
    changed_bits.delete();
    input_at.delete();
    edge_at = $realtime;
  end
endinterface
