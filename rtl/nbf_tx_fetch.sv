// Descriptor fetch of the transmit beamformer
//
// We read one descriptor per event with a single 22-beat burst, in event order
// across the frame repeats, into a buffer of two entries. Entry 0 is always the
// oldest, so the head outputs come straight from its flops, and entry 1 moves
// down when the head's slot begins. An entry is taken when its burst is issued,
// and a burst whose entry has gone is drained up to its rlast beat.
module nbf_tx_fetch
  import nbf_tx_pkg::*;
#(
    parameter int unsigned NCH = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Running frame and slots
    input logic                     frame_start_i,
    input logic                     flush_i,
    input logic                     slot_i,
    input logic      [TxFrameW-1:0] slot_frame_i,
    input logic      [TxEventW-1:0] slot_event_i,
    input tx_frame_t                frame_i,

    // AXI4 read master
    output logic [TxAxiAddrW-1:0] m_axi_araddr_o,
    output logic [           7:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic                  m_axi_arid_o,
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    input  logic [TxAxiDataW-1:0] m_axi_rdata_i,
    // Bit 1 alone tells SLVERR and DECERR from OKAY and EXOKAY
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           1:0] m_axi_rresp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  m_axi_rlast_i,
    input  logic                  m_axi_rid_i,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,

    // Head entry
    output logic                    head_valid_o,
    output tx_desc_info_t           head_o,
    output tx_element_t   [NCH-1:0] head_elements_o,
    output tx_wave_t                head_wave_o,
    output logic                    busy_o
);

  // Reset, retimed at the entry of the unit
  logic rst_n;

  nbf_rst_retime u_rst_retime (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  `include "nbf_assert.svh"

  localparam int unsigned Entries = 2;
  localparam int unsigned CountW = $clog2(Entries + 1);
  localparam int unsigned ElementsPerWord = TxAxiDataW / 16;
  localparam int unsigned StepsPerWord = TxAxiDataW / 8;
  localparam int unsigned LastWaveWord = TxWaveWord + TxSteps / StepsPerWord - 1;
  localparam int unsigned BaseW = TxAxiAddrW - 8;
  localparam int unsigned EnableBit = 15;
  localparam logic [2:0] BeatSize = 3'd3;
  localparam logic [1:0] BurstIncr = 2'b01;

  // Enable and delay of one element as the buffer holds them
  typedef struct packed {
    logic                enable;
    logic [TxDelayW-1:0] delay;
  } element_t;

  // Position in the frame
  typedef struct packed {
    logic [TxFrameW-1:0] frame;
    logic [TxEventW-1:0] event_no;
  } position_t;

  // Frame settings
  // The last event and frame are registered, which is early enough because
  // nothing is issued in the cycle of a frame start
  logic [TxEventW-1:0] last_event;
  logic [TxEventW-1:0] last_event_q;
  logic [TxFrameW-1:0] last_frame_q;
  logic                forever_q;

  assign last_event = (frame_i.events == '0) ? '0 : frame_i.events - 1'b1;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      last_event_q <= '0;
      last_frame_q <= '0;
      forever_q <= 1'b0;
    end else begin
      last_event_q <= last_event;
      last_frame_q <= frame_i.repeats - 1'b1;
      forever_q <= frame_i.repeats == '0;
    end
  end

  function automatic position_t successor(position_t position, logic [TxEventW-1:0] last);
    position_t next;
    if (position.event_no == last) begin
      next.frame = position.frame + 1'b1;
      next.event_no = '0;
    end else begin
      next.frame = position.frame;
      next.event_no = position.event_no + 1'b1;
    end
    return next;
  endfunction

  // Bus state
  logic               arvalid_q;
  logic [  BaseW-1:0] araddr_q;
  logic               outstanding_q;
  logic               attached_q;
  logic               finish_q;
  logic [TxBeatW-1:0] beat_q;

  logic               beat;
  logic               own_beat;
  logic               own_last;
  logic               ar_done;

  assign beat = m_axi_rvalid_i && m_axi_rready_o;
  assign ar_done = m_axi_arvalid_o && m_axi_arready_i;
  assign own_beat = beat && outstanding_q && attached_q;
  assign own_last = own_beat && m_axi_rlast_i;

  // Fetch position
  logic                                 active_q;
  position_t                            fetch_q;
  logic          [  BaseW-1:0]          fetch_addr_q;
  position_t                            next_slot_q;
  position_t                            slot;

  logic                                 slot_at_fetch;
  logic                                 issue;
  logic                                 advance;
  logic                                 frame_last;

  // Buffer
  logic          [ CountW-1:0]          count_q;
  logic          [Entries-1:0]          complete_q;
  logic                                 fill_index_q;
  tx_desc_info_t [Entries-1:0]          info_q;
  tx_wave_t      [Entries-1:0]          wave_q;
  element_t      [Entries-1:0][NCH-1:0] elements_q;

  logic          [ CountW-1:0]          count_d;
  logic          [Entries-1:0]          complete_d;
  tx_desc_info_t [Entries-1:0]          info_d;
  tx_wave_t      [Entries-1:0]          wave_d;
  element_t      [Entries-1:0][NCH-1:0] elements_d;
  logic                                 fill_index_d;

  logic                                 free_head;
  logic                                 fill_freed;
  logic          [ CountW-1:0]          count_left;
  logic                                 head_valid_d;

  assign slot = '{frame: slot_frame_i, event_no: slot_event_i};
  assign free_head = slot_i && count_q != '0 && slot == {info_q[0].frame, info_q[0].event_no};
  assign slot_at_fetch = slot_i && slot == fetch_q;
  assign count_left = count_q - CountW'(free_head);

  // The burst loses its entry when that entry is the head and its slot begins
  assign fill_freed = free_head && !fill_index_q;

  // Next fetch
  assign issue = active_q && !frame_start_i && !flush_i && !slot_at_fetch &&
                 count_q < CountW'(Entries) && !arvalid_q && !outstanding_q;
  assign advance = active_q && !frame_start_i && !flush_i && (issue || slot_at_fetch);
  assign frame_last = fetch_q.event_no == last_event_q && !forever_q &&
                      fetch_q.frame == last_frame_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      fetch_q <= '0;
      fetch_addr_q <= '0;
    end else if (frame_start_i) begin
      active_q <= 1'b1;
      fetch_q <= '0;
      fetch_addr_q <= frame_i.base;
    end else begin
      if (flush_i) begin
        active_q <= 1'b0;
      end
      if (advance) begin
        fetch_q <= successor(fetch_q, last_event_q);
        if (fetch_q.event_no == last_event_q) begin
          fetch_addr_q <= frame_i.base;
        end else begin
          fetch_addr_q <= fetch_addr_q + frame_i.stride;
        end
        if (frame_last) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  // Address channel
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      arvalid_q <= 1'b0;
      araddr_q  <= '0;
    end else if (issue) begin
      arvalid_q <= 1'b1;
      araddr_q  <= fetch_addr_q;
    end else if (m_axi_arready_i) begin
      arvalid_q <= 1'b0;
    end
  end

  assign m_axi_araddr_o = {araddr_q, 8'h00};
  assign m_axi_arlen_o = 8'(TxDescWords - 1);
  assign m_axi_arsize_o = BeatSize;
  assign m_axi_arburst_o = BurstIncr;
  assign m_axi_arid_o = 1'b0;
  // Gated with the reset flop, so that it falls on the clock edge of the reset
  // through a timed path rather than through the clear pin of arvalid_q
  assign m_axi_arvalid_o = arvalid_q && rst_n;
  // Ready follows the reset itself, so it is high from the first cycle out of
  // reset and stays high while a burst is drained
  assign m_axi_rready_o = rst_n;

  // Read channel
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
      attached_q <= 1'b0;
      finish_q <= 1'b0;
      beat_q <= '0;
      fill_index_q <= 1'b0;
      busy_o <= 1'b0;
    end else begin
      busy_o <= (arvalid_q && !m_axi_arready_i) || issue ||
                (outstanding_q && !(beat && m_axi_rlast_i)) || ar_done;
      if (ar_done) begin
        outstanding_q <= 1'b1;
      end else if (outstanding_q && beat && m_axi_rlast_i) begin
        outstanding_q <= 1'b0;
      end
      if (own_beat && beat_q != TxBeatW'(TxDescWords)) begin
        beat_q <= beat_q + 1'b1;
      end
      finish_q <= own_last && !fill_freed && !frame_start_i && !flush_i;
      fill_index_q <= fill_index_d;
      if (issue) begin
        attached_q <= 1'b1;
        beat_q <= '0;
      end else if (frame_start_i || flush_i || fill_freed || own_last) begin
        attached_q <= 1'b0;
      end
    end
  end

  // Checks
  logic                          check_done;
  tx_desc_status_e               check_status;
  logic            [TxSpanW-1:0] check_span;
  // Tag and event index stay with the checker
  /* verilator lint_off UNUSEDSIGNAL */
  tx_header_t                    check_header;
  /* verilator lint_on UNUSEDSIGNAL */

  nbf_tx_check #(
      .NCH(NCH)
  ) u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .frame_i     (frame_i),
      .start_i     (issue),
      .event_i     (fetch_q.event_no),
      .beat_i      (own_beat),
      .beat_index_i(beat_q),
      .beat_data_i (m_axi_rdata_i),
      .beat_error_i(m_axi_rresp_i[1]),
      .beat_last_i (m_axi_rlast_i),
      .done_o      (check_done),
      .status_o    (check_status),
      .span_o      (check_span),
      .header_o    (check_header)
  );

  // Buffer update: beats and the outcome land in the entry being filled, then
  // the head's slot moves entry 1 down, then a new burst takes its entry
  tx_desc_info_t [Entries-1:0] info_w;
  tx_wave_t [Entries-1:0] wave_w;
  element_t [Entries-1:0][NCH-1:0] elements_w;
  logic [Entries-1:0] complete_w;
  logic new_index;

  assign new_index = count_left[0];

  always_comb begin
    info_w = info_q;
    wave_w = wave_q;
    elements_w = elements_q;
    complete_w = complete_q;

    // Beat data
    if (own_beat) begin
      for (int word = TxWaveWord; word <= LastWaveWord; word++) begin
        if (beat_q == TxBeatW'(word)) begin
          wave_w[fill_index_q].wave[StepsPerWord*(word-TxWaveWord)+:StepsPerWord] = m_axi_rdata_i;
        end
      end
      for (int element = 0; element < NCH; element++) begin
        if (beat_q == TxBeatW'(TxElementWord + element / ElementsPerWord)) begin
          elements_w[fill_index_q][element].enable =
              m_axi_rdata_i[16*(element%ElementsPerWord)+EnableBit];
          elements_w[fill_index_q][element].delay =
              m_axi_rdata_i[16*(element%ElementsPerWord)+:TxDelayW];
        end
      end
    end

    // Outcome and the header fields the sequencer and array take
    if (finish_q) begin
      info_w[fill_index_q].status = check_status;
      info_w[fill_index_q].span = check_span;
      info_w[fill_index_q].interval = check_header.interval;
      info_w[fill_index_q].rx_trig = check_header.rx_trig;
      wave_w[fill_index_q].invert = check_header.invert;
      wave_w[fill_index_q].steps = check_header.steps;
      complete_w[fill_index_q] = 1'b1;
    end
  end

  always_comb begin
    info_d = info_w;
    wave_d = wave_w;
    elements_d = elements_w;
    complete_d = complete_w;
    fill_index_d = fill_index_q;

    // Head slot
    if (free_head) begin
      info_d[0] = info_w[1];
      wave_d[0] = wave_w[1];
      elements_d[0] = elements_w[1];
      complete_d[0] = complete_w[1];
      complete_d[1] = 1'b0;
      fill_index_d = 1'b0;
    end

    // New burst
    if (issue) begin
      info_d[new_index].frame = fetch_q.frame;
      info_d[new_index].event_no = fetch_q.event_no;
      complete_d[new_index] = 1'b0;
      fill_index_d = new_index;
    end

    // Frame start and flush
    count_d = count_left + CountW'(issue);
    if (frame_start_i || flush_i) begin
      count_d = '0;
      complete_d = '0;
    end
  end

  // Next slot and the one after it
  // Both are held so the head entry is compared from flops ahead of the slot
  position_t               after_slot_q;
  position_t               first_after;
  logic                    head_next;
  logic      [Entries-1:0] entry_after;

  assign first_after = (last_event == '0) ? '{frame: 1, event_no: 0} : '{frame: 0, event_no: 1};

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      next_slot_q  <= '0;
      after_slot_q <= '0;
    end else if (frame_start_i) begin
      next_slot_q  <= '0;
      after_slot_q <= first_after;
    end else if (slot_i) begin
      next_slot_q  <= after_slot_q;
      after_slot_q <= successor(after_slot_q, last_event_q);
    end
  end

  assign head_next = info_q[0].frame == next_slot_q.frame &&
                     info_q[0].event_no == next_slot_q.event_no;

  for (genvar entry = 0; entry < Entries; entry++) begin : g_match
    assign entry_after[entry] = info_q[entry].frame == after_slot_q.frame &&
                                info_q[entry].event_no == after_slot_q.event_no;
  end

  // Head is ready and belongs to the next slot
  // A new entry is never complete, so only the held entries need a match
  always_comb begin
    logic head_matches;
    if (free_head) begin
      head_matches = entry_after[1];
    end else if (slot_i) begin
      head_matches = entry_after[0];
    end else begin
      head_matches = head_next;
    end
    head_valid_d = count_d != '0 && complete_d[0] && head_matches;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      complete_q <= '0;
      info_q <= '0;
      head_valid_o <= 1'b0;
    end else begin
      count_q <= count_d;
      complete_q <= complete_d;
      info_q <= info_d;
      head_valid_o <= head_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    wave_q <= wave_d;
    elements_q <= elements_d;
  end

  // Head outputs
  assign head_o = info_q[0];
  assign head_wave_o = wave_q[0];
  for (genvar element = 0; element < NCH; element++) begin : g_head
    assign head_elements_o[element] = '{
            enable: elements_q[0][element].enable,
            reserved: 2'b00,
            delay: elements_q[0][element].delay
        };
  end

  // AXI rules we drive
  `NBF_ASSERT(ArHeld, m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable
                      (m_axi_araddr_o))
  `NBF_ASSERT(ArAligned, m_axi_arvalid_o |-> m_axi_araddr_o[7:0] == '0)
  `NBF_ASSERT(OneBurst, issue |-> !arvalid_q && !outstanding_q)
  `NBF_ASSERT(NoArWhileOutstanding, ar_done |-> !outstanding_q)
  `NBF_ASSERT(ReadyOutOfReset, m_axi_rready_o == rst_n)
  `NBF_ASSERT(ReadIdZero, m_axi_rvalid_i |-> m_axi_rid_i == 1'b0)
  `NBF_ASSERT(BusyMatchesBurst, busy_o == (arvalid_q || outstanding_q))

  // Buffer
  `NBF_ASSERT(AtMostTwo, count_q <= CountW'(Entries))
  `NBF_ASSERT(FillIsYoungest,
              attached_q |-> count_q != '0 && CountW'(fill_index_q) == count_q - 1'b1)
  `NBF_ASSERT(FinishHasEntry, finish_q |-> CountW'(fill_index_q) < count_q)
  `NBF_ASSERT(FinishMatchesCheck, finish_q |-> check_done)
  `NBF_ASSERT(CompleteHeld, complete_q[1] |-> count_q == CountW'(Entries))
  `NBF_ASSERT(BeatCountBound, own_beat |-> beat_q <= TxBeatW'(TxDescWords))

  // Head
  `NBF_ASSERT(HeadValidComplete, head_valid_o |-> count_q != '0 && complete_q[0])
  `NBF_ASSERT(
      HeadValidNextSlot,
      head_valid_o |-> info_q[0].frame == next_slot_q.frame && info_q[0].event_no == next_slot_q.event_no)
  `NBF_ASSERT(HeadStable,
              head_valid_o && !slot_i && !frame_start_i && !flush_i |=> head_valid_o && $stable
              (head_o) && $stable(head_elements_o) && $stable(head_wave_o))

  // Slots meet the head entry, or the fetch position when the buffer is empty
  `NBF_ASSERT(SlotKnown,
              slot_i && active_q && !frame_start_i |-> (count_q != '0) ? free_head : slot_at_fetch)
  `NBF_ASSERT(NoSlotAtFrameStart, frame_start_i |-> !slot_i)
  `NBF_ASSERT(SlotInOrder, slot_i |-> slot == next_slot_q)
  `NBF_ASSERT(AfterFollowsNext, active_q |-> after_slot_q == successor(next_slot_q, last_event_q))

  // A slot begun in the cycle a burst could be issued keeps its descriptor
  // from being fetched, and otherwise the burst goes out in the next cycle
  `NBF_ASSERT(NoFetchOfBegunSlot, slot_at_fetch |-> !issue)
  `NBF_ASSERT(
      IssuePrompt,
      active_q && count_q < CountW'(Entries) && !arvalid_q && !outstanding_q && !slot_i && !frame_start_i && !flush_i |=> m_axi_arvalid_o)
  `NBF_ASSERT(EntryFreedAtSlot, free_head && !frame_start_i && !flush_i |=> count_q == $past
                                (count_q) - 1'b1 + CountW'($past(issue)))

  // A frame start in the cycle of a flush wins, so the new frame is fetched
  `NBF_ASSERT(FrameStartWins, frame_start_i && flush_i |=> active_q)

endmodule
