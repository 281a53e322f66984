// Proof harness: line control sends one record per trigger or retirement, in line order
//
// The invariants are split by queue slot among the proofs line_records_0 to line_records_3.
// Each proof assumes that all invariants, its own and the other proofs', held in the cycle
// before, and checks its own share. Together they show that the invariants always hold: the
// first cycle in which one failed would follow a cycle in which all held, and the proof that
// checks that one shows that it cannot fail there. Each proof has a quarter of the induction
// step to solve, and the four run side by side.
module nbf_line_check
  import nbf_pkg::*;
#(
    // Queue slots whose invariants this proof checks, and whether it checks the invariants
    // that name no slot
    parameter int unsigned SLOT_LO    = 0,
    parameter int unsigned SLOT_HI    = LineQueueDepth - 1,
    parameter bit          CHECK_REST = 1'b1
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       rst_pre_ni,
    input logic                       enable_i,
    input logic                       commit_i,
    input logic                       stop_i,
    input frame_t                     frame_i,
    input logic          [      23:0] watchdog_i,
    input logic          [ShiftW-1:0] out_shift_i,
    input logic                       locked_i,
    input logic          [ WidxW-1:0] period_i,
    input logic                       trig_i,
    input logic                       trig_skip_i,
    input logic                       tf_busy_i,
    input logic                       tf_hdr_seen_i,
    input logic          [WordsW-1:0] tf_remaining_i,
    input logic                       tf_result_valid_i,
    input fetch_result_t              tf_result_i,
    input logic                       clamp_i,
    input logic          [      15:0] excluded_i,
    input logic          [      15:0] mask_sat_i,
    input logic          [      15:0] mask_stuck_i,
    input logic          [      15:0] mask_mis_i
);

  localparam int unsigned Nch = 16;
  localparam int unsigned QueueIdxW = $clog2(LineQueueDepth);
  localparam int unsigned QueuePtrW = QueueIdxW + 1;
  localparam int unsigned QueueBound = 30;

  logic phase_q = 1'b0;
  logic started_q = 1'b0;

  logic tf_start;
  logic [AxiAddrW-1:0] tf_addr;
  line_cfg_t tf_cfg;
  logic [LineW-1:0] tf_tag;
  logic tf_cancel;
  logic tf_activate;
  logic health_swap;
  logic mask_query;
  logic [AgeW-1:0] mask_age;
  line_timing_t lt;
  line_cfg_t act_cfg;
  token_t tok;
  logic busy;
  logic frame_active;
  logic [LineW-1:0] next_line;
  logic last_valid;
  logic [Nch-1:0] last_sat;
  logic [Nch-1:0] last_stuck;
  logic [Nch-1:0] last_mis;
  logic [Nch-1:0] last_excl;

  nbf_line_ctrl #(
      .NCH  (Nch),
      .NBEAM(2)
  ) u_line_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_pre_ni),
      .enable_i         (enable_i),
      .commit_i         (commit_i),
      .stop_i           (stop_i),
      .frame_i          (frame_i),
      .watchdog_i       (watchdog_i),
      .out_shift_i      (out_shift_i),
      .locked_i         (locked_i),
      .phase_i          (phase_q),
      .period_i         (period_i),
      .trig_i           (trig_i),
      .trig_skip_i      (trig_skip_i),
      .tf_busy_i        (tf_busy_i),
      .tf_hdr_seen_i    (tf_hdr_seen_i),
      .tf_remaining_i   (tf_remaining_i),
      .tf_result_valid_i(tf_result_valid_i),
      .tf_result_i      (tf_result_i),
      .tf_start_o       (tf_start),
      .tf_addr_o        (tf_addr),
      .tf_cfg_o         (tf_cfg),
      .tf_tag_o         (tf_tag),
      .tf_cancel_o      (tf_cancel),
      .tf_activate_o    (tf_activate),
      .clamp_i          (clamp_i),
      .excluded_i       (excluded_i),
      .mask_sat_i       (mask_sat_i),
      .mask_stuck_i     (mask_stuck_i),
      .mask_mis_i       (mask_mis_i),
      .health_swap_o    (health_swap),
      .mask_query_o     (mask_query),
      .mask_age_o       (mask_age),
      .lt_o             (lt),
      .act_cfg_o        (act_cfg),
      .tok_o            (tok),
      .busy_o           (busy),
      .frame_active_o   (frame_active),
      .next_line_o      (next_line),
      .last_valid_o     (last_valid),
      .last_sat_o       (last_sat),
      .last_stuck_o     (last_stuck),
      .last_mis_o       (last_mis),
      .last_excl_o      (last_excl)
  );

  // Next line number expected in a record
  logic rec_valid;
  status_rec_t rec;
  logic [LineW-1:0] expect_q;

  assign rec_valid = u_line_ctrl.stage_valid;
  assign rec       = u_line_ctrl.stage_rec;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!rst_ni) begin
      phase_q  <= 1'b0;
      expect_q <= '0;
    end else begin
      phase_q <= !phase_q;
      if (phase_q && rec_valid) begin
        expect_q <= rec.line_no + rec.rep_count + 1'b1;
      end
    end
  end

  // Environment: reset first, and the queue bound that line_queue is written to prove. Here the
  // period input and the timing outputs are free, so the bound has to be assumed.
  // The unit retimes its reset by one flop, so it takes rst_pre_ni one cycle ahead
  // and rst_ni is the reset inside it, from which the checks below start
  always_comb assume (rst_ni == u_line_ctrl.rst_n);

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    assume (u_line_ctrl.queue_count <= QueuePtrW'(QueueBound));
  end

  // Helper invariants: the record in the stage and the queued entries with their runs cover
  // the line numbers from the next expected record to the next free line number exactly once.
  // Neighbouring slots are compared one pair at a time, which keeps the induction step small.
  logic [QueuePtrW-1:0] count;
  logic [QueueIdxW-1:0] head_slot;
  logic [QueueIdxW-1:0] tail_last;
  logic split;
  logic [LineW-1:0] first_line;
  logic [LineW-1:0] entry_end[LineQueueDepth];
  logic [LineQueueDepth-1:0] linked;
  logic [QueueIdxW-1:0] rel;

  assign count     = u_line_ctrl.queue_count;
  assign head_slot = u_line_ctrl.head_q[QueueIdxW-1:0];
  assign tail_last = QueueIdxW'(u_line_ctrl.tail_q - 1'b1);
  assign split     = u_line_ctrl.u_records.split_q;

  always_comb begin
    first_line = rec_valid ? rec.line_no + rec.rep_count + 1'b1 : expect_q;
    for (int j = 0; j < LineQueueDepth; j++) begin
      entry_end[j] = u_line_ctrl.queue_q[j].line_no +
                     LineW'(u_line_ctrl.queue_q[j].status.missing_run) +
                     LineW'(u_line_ctrl.queue_q[j].status.empty_run) + 1'b1;
    end
    for (int j = 0; j < LineQueueDepth; j++) begin
      rel = QueueIdxW'(j) - head_slot;
      linked[j] = !((rel != '0) && ({1'b0, rel} < count)) ||
                  (u_line_ctrl.queue_q[j].line_no == entry_end[(j+LineQueueDepth-1)%LineQueueDepth]);
    end
  end

  // Invariants of each slot: linked to the slot before it, and as the newest entry or the head
  // of the queue. The head and the newest entry are named slot by slot, not read through an
  // index, which gives the solver one small case per slot.
  logic [LineQueueDepth-1:0] slot_ok;
  logic rest_ok;
  always_comb begin
    for (int j = 0; j < LineQueueDepth; j++) begin
      slot_ok[j] = linked[j];
      if ((count != '0) && (QueueIdxW'(j) == tail_last)) begin
        slot_ok[j] &= (entry_end[j] == next_line) &&
                      (u_line_ctrl.queue_q[j].status.empty_run == '0);
      end
      if ((count != '0) && (QueueIdxW'(j) == head_slot)) begin
        if (split) begin
          slot_ok[j] &= (u_line_ctrl.queue_q[j].line_no +
                         LineW'(u_line_ctrl.queue_q[j].status.missing_run) + 1'b1 == first_line) &&
                        u_line_ctrl.queue_q[j].done &&
                        (u_line_ctrl.queue_q[j].status.missing_run != '0) &&
                        (u_line_ctrl.queue_q[j].status.empty_run != '0);
        end else begin
          slot_ok[j] &= (u_line_ctrl.queue_q[j].line_no == first_line);
        end
      end
    end

    // Each record starts at the next expected line number, so no line is skipped or repeated
    rest_ok = ((count != '0) || (first_line == next_line)) && (!rec_valid || phase_q) &&
              (!split || (count != '0)) && (!(phase_q && rec_valid) || (rec.line_no == expect_q));
  end

  // All invariants in the cycle before, checked by this proof and the others
  logic all_ok_q = 1'b1;
  always_ff @(posedge clk_i) begin
    all_ok_q <= !(started_q && rst_ni) || ((&slot_ok) && rest_ok);
  end

  always_comb begin
    assume (all_ok_q);
    if (started_q && rst_ni) begin
      for (int j = SLOT_LO; j <= SLOT_HI; j++) begin
        assert (slot_ok[j]);
      end
      if (CHECK_REST) begin
        assert (rest_ok);
      end
    end
  end

endmodule
