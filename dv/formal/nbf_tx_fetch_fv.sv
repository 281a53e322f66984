// Proof harness of nbf_tx_fetch with a free AXI slave and slots in order
module nbf_tx_fetch_fv
  import nbf_tx_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  rst_pre_ni,
    input logic                  frame_start_i,
    input logic                  flush_i,
    input logic                  slot_i,
    input logic [  TxFrameW-1:0] slot_frame_i,
    input logic [  TxEventW-1:0] slot_event_i,
    input tx_frame_t             frame_i,
    input logic                  m_axi_arready_i,
    input logic [TxAxiDataW-1:0] m_axi_rdata_i,
    input logic [           1:0] m_axi_rresp_i,
    input logic                  m_axi_rlast_i,
    input logic                  m_axi_rid_i,
    input logic                  m_axi_rvalid_i
);

  localparam int unsigned Nch = 2;
  localparam int unsigned MaxEvents = 3;
  localparam int unsigned MaxRepeats = 2;

  logic [TxAxiAddrW-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arid;
  logic arvalid;
  logic rready;
  logic head_valid;
  tx_desc_info_t head;
  tx_element_t [Nch-1:0] head_elements;
  tx_wave_t head_wave;
  logic busy;

  nbf_tx_fetch #(
      .NCH(Nch)
  ) u_fetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_pre_ni),
      .frame_start_i  (frame_start_i),
      .flush_i        (flush_i),
      .slot_i         (slot_i),
      .slot_frame_i   (slot_frame_i),
      .slot_event_i   (slot_event_i),
      .frame_i        (frame_i),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arid_o   (arid),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (rready),
      .head_valid_o   (head_valid),
      .head_o         (head),
      .head_elements_o(head_elements),
      .head_wave_o    (head_wave),
      .busy_o         (busy)
  );

  nbf_tx_fetch_props u_props (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .frame_start_i  (frame_start_i),
      .flush_i        (flush_i),
      .slot_i         (slot_i),
      .slot_frame_i   (slot_frame_i),
      .slot_event_i   (slot_event_i),
      .frame_i        (frame_i),
      .m_axi_araddr_o (araddr),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (rready),
      .head_valid_o   (head_valid),
      .head_o         (head),
      .check_beat_i   (u_fetch.own_beat),
      .check_index_i  (u_fetch.beat_q)
  );

  // Sequencer side: a frame runs from its start to a flush or past its last slot
  logic started_q = 1'b0;
  logic running_q;
  tx_frame_t frame_q;
  logic last_slot;

  assign last_slot = (frame_i.repeats != '0) && (slot_frame_i + 1'b1 == frame_i.repeats) &&
                     (slot_event_i + 1'b1 == frame_i.events || frame_i.events == '0);

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    frame_q   <= frame_i;
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else if (frame_start_i) begin
      running_q <= 1'b1;
    end else if (flush_i || (slot_i && last_slot)) begin
      running_q <= 1'b0;
    end
  end

  // The unit retimes its reset by one flop, so it takes rst_pre_ni one cycle ahead
  // and rst_ni is the reset inside it, from which the properties start
  always_comb assume (rst_ni == u_fetch.rst_n);

  // Reset first, then small frames at base 0 and stride 256 that change only at a frame start,
  // and slots in order while a frame runs
  always_comb begin
    assume (rst_ni == started_q);
    assume (!(frame_start_i && flush_i));
    assume (frame_i.base == '0);
    assume (frame_i.stride == (TxAxiAddrW - 8)'(1));
    assume (frame_i.events <= TxEventW'(MaxEvents));
    assume (frame_i.repeats <= TxFrameW'(MaxRepeats));
    if (started_q && !frame_start_i) begin
      assume (frame_i == frame_q);
    end
    if (slot_i) begin
      assume (running_q && !frame_start_i);
      assume ({slot_frame_i, slot_event_i} == u_props.next_slot_q);
    end
    assume (!m_axi_rvalid_i || !m_axi_rid_i);
  end

  // The fetch's own buffer bounds
  always_comb begin
    if (rst_ni) begin
      assert (u_fetch.count_q <= 2'd2);
      assert (!head_valid || ((u_fetch.count_q != '0) && u_fetch.complete_q[0]));
    end
  end

endmodule
