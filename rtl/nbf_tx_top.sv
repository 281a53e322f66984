// Nagoya-BF transmit beamformer
//
// The register file hands the committed frame to the sequencer, which times the
// slots, decides in each slot start whether its event fires and sends the
// receive trigger. The fetch reads and checks one descriptor per event ahead of
// its slot, and the channel array plays the head entry's waveform on every
// enabled element when the sequencer fires it.
module nbf_tx_top
  import nbf_tx_pkg::*;
#(
    parameter int unsigned NCH = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Pulsers and receive trigger
    output logic [NCH-1:0] tx_pos_o,
    output logic [NCH-1:0] tx_neg_o,
    output logic [NCH-1:0] tx_clamp_o,
    output logic           rx_trig_o,
    output logic           rx_skip_o,

    // Timing inputs
    input logic sample_i,
    input logic sync_i,
    input logic inhibit_i,

    // APB4
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [TxApbAddrW-1:0] paddr_i,
    input  logic [TxApbDataW-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [TxApbDataW-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,
    output logic                  irq_o,

    // AXI4 read master
    output logic [TxAxiAddrW-1:0] m_axi_araddr_o,
    output logic [           7:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic                  m_axi_arid_o,
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    input  logic [TxAxiDataW-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic                  m_axi_rid_i,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o
);

  `include "nbf_assert.svh"

  // Reset and synchronizers
  logic                         rst_n;
  logic                         pulser_rst_n;
  logic                         pin_rst_n;
  logic                         sync_level;
  logic                         inhibit_level;

  // Register file
  logic                         reg_enable;
  logic                         reg_commit;
  logic                         reg_stop;
  logic                         reg_abort;
  tx_frame_t                    reg_committed;

  // Sequencer
  tx_frame_t                    frame;
  logic                         frame_start;
  logic                         flush;
  logic                         slot;
  logic          [TxFrameW-1:0] slot_frame;
  logic          [TxEventW-1:0] slot_event;
  logic                         fire;
  logic          [TxClampW-1:0] abort_clamp;
  logic                         array_abort;
  logic                         record_valid;
  tx_record_t                   record;
  logic                         sync_early;
  logic                         frame_done;
  tx_status_t                   seq_status;
  tx_status_t                   status;
  logic          [TxFrameW-1:0] current_frame;
  logic          [TxEventW-1:0] current_event;

  // Fetch
  logic                         head_valid;
  tx_desc_info_t                head;
  tx_element_t   [     NCH-1:0] head_elements;
  tx_wave_t                     head_wave;
  logic                         fetch_busy;

  // Array
  logic                         clamp_pending;
  logic                         array_busy;

  nbf_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // The pulser outputs go low as soon as rst_ni falls, without a clock, so the
  // flops that drive them take a reset of their own that asserts at once. It
  // releases on the same edge as rst_n.
  nbf_rst_sync #(
      .ASYNC_ASSERT(1'b1)
  ) u_pulser_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(pulser_rst_n)
  );

  // The pin synchronizers take a retiming flop of their own, so they leave
  // reset on the same edge as the units and hand over no level sampled while
  // the units were still held.
  nbf_rst_retime u_pin_rst_retime (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .rst_no(pin_rst_n)
  );

  nbf_sync u_sync_sync (
      .clk_i  (clk_i),
      .rst_ni (pin_rst_n),
      .async_i(sync_i),
      .sync_o (sync_level)
  );

  nbf_sync u_inhibit_sync (
      .clk_i  (clk_i),
      .rst_ni (pin_rst_n),
      .async_i(inhibit_i),
      .sync_o (inhibit_level)
  );

  nbf_tx_regs u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o),
      .irq_o          (irq_o),
      .enable_o       (reg_enable),
      .commit_o       (reg_commit),
      .stop_o         (reg_stop),
      .abort_o        (reg_abort),
      .committed_o    (reg_committed),
      .record_valid_i (record_valid),
      .record_i       (record),
      .sync_early_i   (sync_early),
      .frame_done_i   (frame_done),
      .status_i       (status),
      .current_frame_i(current_frame),
      .current_event_i(current_event)
  );

  nbf_tx_seq u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .enable_i       (reg_enable),
      .commit_i       (reg_commit),
      .stop_i         (reg_stop),
      .abort_i        (reg_abort),
      .committed_i    (reg_committed),
      .sample_i       (sample_i),
      .sync_i         (sync_level),
      .inhibit_i      (inhibit_level),
      .head_valid_i   (head_valid),
      .head_i         (head),
      .clamp_pending_i(clamp_pending),
      .frame_o        (frame),
      .frame_start_o  (frame_start),
      .flush_o        (flush),
      .slot_o         (slot),
      .slot_frame_o   (slot_frame),
      .slot_event_o   (slot_event),
      .fire_o         (fire),
      .abort_clamp_o  (abort_clamp),
      .array_abort_o  (array_abort),
      .rx_trig_o      (rx_trig_o),
      .rx_skip_o      (rx_skip_o),
      .record_valid_o (record_valid),
      .record_o       (record),
      .sync_early_o   (sync_early),
      .frame_done_o   (frame_done),
      .status_o       (seq_status),
      .current_frame_o(current_frame),
      .current_event_o(current_event)
  );

  always_comb begin
    status            = seq_status;
    status.fetch_busy = fetch_busy;
    status.array_busy = array_busy;
  end

  nbf_tx_fetch #(
      .NCH(NCH)
  ) u_fetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .frame_i        (frame),
      .frame_start_i  (frame_start),
      .flush_i        (flush),
      .slot_i         (slot),
      .slot_frame_i   (slot_frame),
      .slot_event_i   (slot_event),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o),
      .head_valid_o   (head_valid),
      .head_o         (head),
      .head_elements_o(head_elements),
      .head_wave_o    (head_wave),
      .busy_o         (fetch_busy)
  );

  nbf_tx_array #(
      .NCH(NCH)
  ) u_array (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .pulser_rst_ni  (pulser_rst_n),
      .fire_i         (fire),
      .elements_i     (head_elements),
      .wave_i         (head_wave),
      .abort_i        (array_abort),
      .abort_clamp_i  (abort_clamp),
      .tx_pos_o       (tx_pos_o),
      .tx_neg_o       (tx_neg_o),
      .tx_clamp_o     (tx_clamp_o),
      .clamp_pending_o(clamp_pending),
      .busy_o         (array_busy)
  );

  // Pin latencies
  // The sequencer takes the sync edge one cycle after the level and holds an abort on the array
  // one cycle before its outputs are forced.
  `NBF_ASSERT(SyncLatency, $rose(sync_i) |-> ##(TxSyncLatency - 1) $rose(sync_level),
              clk_i, pin_rst_n)
  `NBF_ASSERT(InhibitLatency, $rose(inhibit_i) |-> ##(TxInhibitLatency - 1) array_abort,
              clk_i, pin_rst_n)

endmodule
