// Descriptor fetch properties: fetch order, one burst, beat accounting and ready head
//
// We follow the fetch from its ports and the beats it hands to the checker. The
// next slot, the last descriptor fetched, the outstanding burst and the bursts
// that ended with their rlast beat are kept here, and every fetch start, beat
// and head entry is checked against them. The proof harness and the transmit
// testbench both bind this module, with NBF_FORMAL selecting the immediate
// assertions that the proof tools take. The proof keeps base 0 and stride 256,
// so there the address holds the event index alone.
module nbf_tx_fetch_props
  import nbf_tx_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  frame_start_i,
    input logic                  flush_i,
    input logic                  slot_i,
    input logic [  TxFrameW-1:0] slot_frame_i,
    input logic [  TxEventW-1:0] slot_event_i,
    input tx_frame_t             frame_i,
    input logic [TxAxiAddrW-1:0] m_axi_araddr_o,
    input logic                  m_axi_arvalid_o,
    input logic                  m_axi_arready_i,
    input logic                  m_axi_rlast_i,
    input logic                  m_axi_rvalid_i,
    input logic                  m_axi_rready_o,
    input logic                  head_valid_o,
    input tx_desc_info_t         head_o,
    input logic                  check_beat_i,
    input logic [   TxBeatW-1:0] check_index_i
);

  localparam int unsigned PosW = TxFrameW + TxEventW;
  localparam int unsigned AgeW = 2;

  logic [TxEventW-1:0] last_event;
  logic [PosW-1:0] slot;

  // A fetch that starts in the cycle of a frame start was decided in the old frame, so
  // fetch starts are checked against the settings of the cycle before
  tx_frame_t frame_q;
  logic [TxEventW-1:0] fetch_last_event;

  assign last_event = (frame_i.events == '0) ? '0 : frame_i.events - 1'b1;
  assign fetch_last_event = (frame_q.events == '0) ? '0 : frame_q.events - 1'b1;
  assign slot = {slot_frame_i, slot_event_i};

  function automatic logic [PosW-1:0] successor(logic [PosW-1:0] position,
                                                logic [TxEventW-1:0] last);
    if (position[TxEventW-1:0] == last) begin
      return {position[PosW-1:TxEventW] + 1'b1, TxEventW'(0)};
    end
    return position + 1'b1;
  endfunction

  // Fetch position
  logic [PosW-1:0] next_slot_q;
  logic [PosW-1:0] last_fetch_q;
  logic fetched_q;
  logic [PosW-1:0] expected;
  logic [PosW-1:0] after_slot;
  logic [PosW-1:0] after_fetch;

  assign after_slot = successor(next_slot_q, fetch_last_event);
  assign after_fetch = successor(last_fetch_q, fetch_last_event);
  assign expected = fetched_q ? after_fetch : next_slot_q;

  // Burst state
  logic arvalid_q;
  logic ar_held_q;
  logic [TxAxiAddrW-1:0] araddr_q;
  logic fetch_start;
  logic ar_done;
  logic beat;
  logic outstanding_q;
  logic live_q;
  logic [PosW-1:0] burst_q;
  logic [TxBeatW-1:0] beats_q;
  logic [TxBeatW-1:0] index;
  logic drop;
  logic done_push;

  assign fetch_start = m_axi_arvalid_o && !arvalid_q;
  assign ar_done = m_axi_arvalid_o && m_axi_arready_i;
  assign beat = m_axi_rvalid_i && m_axi_rready_o;
  assign index = (beats_q > TxBeatW'(TxDescWords)) ? TxBeatW'(TxDescWords) : beats_q;
  assign drop = frame_start_i || flush_i;
  assign done_push = beat && m_axi_rlast_i && outstanding_q && live_q;

  // Cycles in which the next descriptor could be fetched but its fetch has not started
  logic active_q;
  logic [1:0] waiting_q;
  logic can_fetch;

  // Descriptors whose rlast beat was taken, newest first
  logic [1:0] done_valid_q;
  logic [1:0][PosW-1:0] done_pos_q;
  logic [1:0][AgeW-1:0] done_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q       <= '0;
      next_slot_q   <= '0;
      last_fetch_q  <= '0;
      fetched_q     <= 1'b0;
      arvalid_q     <= 1'b0;
      ar_held_q     <= 1'b0;
      araddr_q      <= '0;
      outstanding_q <= 1'b0;
      live_q        <= 1'b0;
      burst_q       <= '0;
      beats_q       <= '0;
      done_valid_q  <= '0;
      done_pos_q    <= '0;
      done_age_q    <= '0;
      active_q      <= 1'b0;
      waiting_q     <= '0;
    end else begin
      frame_q   <= frame_i;
      arvalid_q <= m_axi_arvalid_o;
      ar_held_q <= m_axi_arvalid_o && !m_axi_arready_i;
      araddr_q  <= m_axi_araddr_o;

      // Slots and fetch starts
      // The last fetch counts only until its slot begins. Positions are compared for equality
      // and never for order, because the frame number wraps in a frame that repeats forever.
      if (frame_start_i) begin
        next_slot_q <= '0;
        fetched_q   <= 1'b0;
      end else if (slot_i) begin
        next_slot_q <= successor(slot, last_event);
        if (slot == last_fetch_q) begin
          fetched_q <= 1'b0;
        end
      end
      if (fetch_start && !frame_start_i) begin
        last_fetch_q <= expected;
        fetched_q    <= !(slot_i && (slot == expected));
      end

      // The burst lives from its fetch start to a frame start, a flush or its own slot
      if (fetch_start) begin
        burst_q <= expected;
        live_q  <= 1'b1;
      end
      if (drop || (slot_i && (slot == (fetch_start ? expected : burst_q)))) begin
        live_q <= 1'b0;
      end
      if (ar_done) begin
        outstanding_q <= 1'b1;
        beats_q       <= '0;
      end else if (beat && outstanding_q) begin
        if (m_axi_rlast_i) begin
          outstanding_q <= 1'b0;
          live_q        <= 1'b0;
        end
        if (beats_q != '1) begin
          beats_q <= beats_q + 1'b1;
        end
      end

      // Fetch progress
      if (frame_start_i) begin
        active_q <= 1'b1;
      end else if (flush_i) begin
        active_q <= 1'b0;
      end
      if (frame_start_i || slot_i || !can_fetch) begin
        waiting_q <= '0;
      end else if (waiting_q != '1) begin
        waiting_q <= waiting_q + 1'b1;
      end

      // Complete descriptors, each until its slot begins
      for (int i = 0; i < 2; i++) begin
        if (done_age_q[i] != '1) begin
          done_age_q[i] <= done_age_q[i] + 1'b1;
        end
        if (slot_i && (slot == done_pos_q[i])) begin
          done_valid_q[i] <= 1'b0;
        end
      end
      if (done_push) begin
        done_valid_q[1] <= done_valid_q[0] && !(slot_i && (slot == done_pos_q[0]));
        done_pos_q[1]   <= done_pos_q[0];
        done_age_q[1]   <= (done_age_q[0] == '1) ? done_age_q[0] : done_age_q[0] + 1'b1;
        done_valid_q[0] <= !(slot_i && (slot == burst_q));
        done_pos_q[0]   <= burst_q;
        done_age_q[0]   <= AgeW'(1);
      end
      if (drop) begin
        done_valid_q <= '0;
      end
    end
  end

  logic [PosW-1:0] head;
  logic [PosW-1:0] fetch_pos;
  logic head_done;
  logic next_done;
  logic in_frame;

  assign head = {head_o.frame, head_o.event_no};
  assign head_done = (done_valid_q[0] && (done_pos_q[0] == head) && (done_age_q[0] >= AgeW'(2))) ||
                     (done_valid_q[1] && (done_pos_q[1] == head) && (done_age_q[1] >= AgeW'(2)));
  assign next_done = (done_valid_q[0] && (done_pos_q[0] == next_slot_q) &&
                      (done_age_q[0] >= AgeW'(2))) ||
                     (done_valid_q[1] && (done_pos_q[1] == next_slot_q) &&
                      (done_age_q[1] >= AgeW'(2)));
  assign in_frame = (frame_q.repeats == '0) || (expected[PosW-1:TxEventW] < frame_q.repeats);

  // An entry is free, the last burst has ended, and the frame has the next descriptor
  assign can_fetch = active_q && !flush_i && !(fetched_q && (last_fetch_q == after_slot)) &&
                     !outstanding_q && !m_axi_arvalid_o && in_frame;

`ifdef NBF_FORMAL
  assign fetch_pos = {expected[PosW-1:TxEventW], TxEventW'(m_axi_araddr_o[TxAxiAddrW-1:8])};
`else
  assign fetch_pos = (m_axi_araddr_o[TxAxiAddrW-1:8] ==
                      frame_q.base + (TxAxiAddrW - 8)'(expected[TxEventW-1:0]) * frame_q.stride) ?
                     expected : ~expected;
`endif

`ifdef NBF_FORMAL
  always_comb begin
    if (rst_ni) begin
      // Fetch order, at most once, within two entries and not after the slot began
      assert (!fetch_start || (fetch_pos == expected));
      assert (!fetch_start || (expected == next_slot_q) || (expected == after_slot));
      assert (!fetch_start || in_frame);
      assert (!can_fetch || (waiting_q < 2'd2));

      // One burst, held address
      assert (!ar_done || !outstanding_q);
      assert (!ar_held_q || (m_axi_arvalid_o && (m_axi_araddr_o == araddr_q)));
      assert (m_axi_rready_o);

      // Beats of the live burst reach the checker, at their own index, and no other beat does
      assert (check_beat_i == (beat && outstanding_q && live_q));
      assert (!check_beat_i || (check_index_i == index));

      // Ready head
      assert (!head_valid_o || (head == next_slot_q));
      assert (!head_valid_o || head_done);
      assert (!next_done || head_valid_o);
    end
  end
`else
  FetchInOrder: assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_start |-> fetch_pos == expected);
  FetchTwoAhead: assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_start |-> expected == next_slot_q || expected == after_slot);
  FetchInFrame: assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_start |-> in_frame);
  FetchWithinTwo: assert property (@(posedge clk_i) disable iff (!rst_ni)
      can_fetch |-> waiting_q < 2'd2);
  OneBurst: assert property (@(posedge clk_i) disable iff (!rst_ni) ar_done |-> !outstanding_q);
  ArHeld: assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_held_q |-> m_axi_arvalid_o && m_axi_araddr_o == araddr_q);
  ReadyOutOfReset: assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_rready_o);
  BeatsAccounted: assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_beat_i == (beat && outstanding_q && live_q));
  BeatIndex: assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_beat_i |-> check_index_i == index);
  HeadIsNextSlot: assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid_o |-> head == next_slot_q);
  HeadComplete: assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid_o |-> head_done);
  HeadReady: assert property (@(posedge clk_i) disable iff (!rst_ni) next_done |-> head_valid_o);
`endif

endmodule
