// Proof harness: line queue bound and the age of every queued line
module nbf_line_queue_check
  import nbf_pkg::*;
#(
    // Line timing and queue depth of line control, the product values unless the proof sets
    // smaller ones
    parameter int unsigned LAG         = Lag,
    parameter int unsigned GAP         = Gap,
    parameter int unsigned MAX_LEN     = MaxLen,
    parameter int unsigned QUEUE_DEPTH = LineQueueDepth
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
    input logic                       lock_take_i,
    input logic                       lock_drop_i,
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
  localparam int unsigned QueueIdxW = $clog2(QUEUE_DEPTH);
  localparam int unsigned QueuePtrW = QueueIdxW + 1;
  // A non-empty line's last output, or its swap when it is invalid, comes at most
  // LAG - GAP - 1 periods after the next trigger, the mask query takes two more periods and
  // the entry leaves in the third. The next triggers of successive non-empty lines are at
  // least GAP + 1 periods apart, so at most floor((LAG - GAP + 2) / (GAP + 1)) + 1 lines
  // whose next trigger has come are still queued, and the newest line makes one more.
  // That is 30 at the product values.
  localparam int unsigned QueueBound = 2 + (LAG - GAP + 2) / (GAP + 1);
  localparam int unsigned SpanW = WidxW + 1;
  localparam int unsigned QuietW = $clog2(GAP);
  localparam int unsigned QuietMin = GAP - 1;
  localparam logic [WidxW-1:0] SwapLead = WidxW'(LAG - GAP - 1);

  // Ages in sample periods since the trigger: swap, invalid close, and done of an invalid line
  localparam logic [SpanW-1:0] SwapAge = SpanW'(LAG - GAP);
  localparam logic [SpanW-1:0] InvalidClose = SpanW'(LAG - GAP + 1);
  localparam logic [SpanW-1:0] InvalidMasks = SpanW'(LAG - GAP + 2);
  localparam logic [SpanW-1:0] Spacing = SpanW'(GAP + 1);

  logic started_q = 1'b0;

  // Sample period as the ingest makes it: the write index counts while locked, and the lock
  // is lost only in a cycle in which the block is disabled and idle. A new lock takes at
  // least 16 cycles in the ingest, of which we keep only the first four.
  logic locked_q;
  logic phase_q;
  logic [WidxW-1:0] period_q;
  logic [1:0] unlocked_q;
  logic busy;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!rst_ni) begin
      locked_q   <= 1'b0;
      phase_q    <= 1'b0;
      period_q   <= '0;
      unlocked_q <= '0;
    end else begin
      phase_q <= !phase_q;
      if (!locked_q) begin
        period_q <= '0;
        if (unlocked_q != '1) begin
          unlocked_q <= unlocked_q + 1'b1;
        end
        if (lock_take_i && (unlocked_q == '1)) begin
          locked_q <= 1'b1;
          phase_q  <= 1'b0;
        end
      end else if (lock_drop_i && !enable_i && !busy) begin
        locked_q   <= 1'b0;
        period_q   <= '0;
        unlocked_q <= '0;
      end else if (phase_q) begin
        period_q <= period_q + 1'b1;
      end
    end
  end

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
  logic frame_active;
  logic [LineW-1:0] next_line;
  logic last_valid;
  logic [Nch-1:0] last_sat;
  logic [Nch-1:0] last_stuck;
  logic [Nch-1:0] last_mis;
  logic [Nch-1:0] last_excl;

  nbf_line_ctrl #(
      .NCH        (Nch),
      .NBEAM      (2),
      .LAG        (LAG),
      .GAP        (GAP),
      .MAX_LEN    (MAX_LEN),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_line_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_pre_ni),
      .enable_i         (enable_i),
      .commit_i         (commit_i),
      .stop_i           (stop_i),
      .frame_i          (frame_i),
      .watchdog_i       (watchdog_i),
      .out_shift_i      (out_shift_i),
      .locked_i         (locked_q),
      .phase_i          (phase_q),
      .period_i         (period_q),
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

  // The unit retimes its reset by one flop, so it takes rst_pre_ni one cycle ahead
  // and rst_ni is the reset inside it, from which the checks below start
  always_comb assume (rst_ni == u_line_ctrl.rst_n);

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Registered fetch pick, tick period and cut inside line control
  logic pick_valid;
  logic pick_untriggered;
  line_cfg_t pick_cfg;
  logic pick_current;
  logic [WidxW-1:0] tick_period;
  logic cut_current;

  assign pick_valid       = u_line_ctrl.u_fetch.pick_q.valid;
  assign pick_untriggered = u_line_ctrl.u_fetch.pick_q.untriggered;
  assign pick_cfg         = u_line_ctrl.u_fetch.pick_q.cfg;
  assign pick_current     = u_line_ctrl.u_fetch.pick_q == u_line_ctrl.u_fetch.pick_now;
  assign tick_period      = u_line_ctrl.period_q;
  assign cut_current      = u_line_ctrl.cut_q == u_line_ctrl.cut_d;

  // Queue view
  logic [QueuePtrW-1:0] count;
  logic [QueueIdxW-1:0] head_slot;
  logic [QueueIdxW-1:0] tail_last;
  logic [QueuePtrW-1:0] swap_rel;
  logic [QueuePtrW-1:0] fetch_rel;
  logic split;
  logic [QueueIdxW-1:0] rel[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] queued;
  logic [QUEUE_DEPTH-1:0] retired;
  logic [QUEUE_DEPTH-1:0] emptied;
  logic [QUEUE_DEPTH-1:0] triggered;
  logic [QUEUE_DEPTH-1:0] pending;
  logic [QUEUE_DEPTH-1:0] done;
  logic [SpanW-1:0] age[QUEUE_DEPTH];
  logic [SpanW-1:0] len[QUEUE_DEPTH];
  logic [SpanW-1:0] missing[QUEUE_DEPTH];
  logic [SpanW-1:0] empties[QUEUE_DEPTH];

  assign count     = u_line_ctrl.queue_count;
  assign head_slot = u_line_ctrl.head_q[QueueIdxW-1:0];
  assign tail_last = QueueIdxW'(u_line_ctrl.tail_q - 1'b1);
  assign swap_rel  = u_line_ctrl.swap_ptr_q - u_line_ctrl.head_q;
  assign fetch_rel = u_line_ctrl.fetch_ptr_q - u_line_ctrl.head_q;
  assign split     = u_line_ctrl.u_records.split_q;

  always_comb begin
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      rel[j]       = QueueIdxW'(j) - head_slot;
      queued[j]    = {1'b0, rel[j]} < count;
      retired[j]   = u_line_ctrl.queue_q[j].status.flags.missing_trigger;
      emptied[j]   = u_line_ctrl.queue_q[j].status.flags.empty;
      triggered[j] = !retired[j] && !emptied[j];
      pending[j]   = u_line_ctrl.queue_q[j].swap_pending;
      done[j]      = u_line_ctrl.queue_q[j].done;
      age[j]       = SpanW'(WidxW'(period_q - u_line_ctrl.queue_q[j].w0));
      len[j]       = SpanW'(u_line_ctrl.queue_q[j].cfg.length);
      missing[j]   = SpanW'(u_line_ctrl.queue_q[j].status.missing_run);
      empties[j]   = SpanW'(u_line_ctrl.queue_q[j].status.empty_run);
    end
  end

  // Line timing view
  logic lt_swap;
  logic lt_activate;
  logic lt_compute;
  logic lt_last;
  logic [IdxW-1:0] lt_n;
  logic [QueueIdxW-1:0] swap_slot;
  logic run_valid;
  logic [QueueIdxW-1:0] run_slot;
  logic [WidxW-1:0] run_count;
  logic close_pending;
  logic [QueueIdxW-1:0] close_slot;
  logic query;
  logic masks_valid;
  logic [QueueIdxW-1:0] query_slot;

  assign lt_swap       = u_line_ctrl.u_timing.lt_q.swap;
  assign lt_activate   = u_line_ctrl.u_timing.lt_q.activate;
  assign lt_compute    = u_line_ctrl.u_timing.lt_q.compute;
  assign lt_last       = u_line_ctrl.u_timing.lt_q.last;
  assign lt_n          = u_line_ctrl.u_timing.lt_q.n;
  assign swap_slot     = u_line_ctrl.u_timing.swap_slot_q;
  assign run_valid     = u_line_ctrl.u_timing.run_valid_q;
  assign run_slot      = u_line_ctrl.u_timing.run_slot_q;
  assign run_count     = WidxW'(u_line_ctrl.u_timing.run_count_q);
  assign close_pending = u_line_ctrl.u_timing.u_window.close_pending_q;
  assign close_slot    = u_line_ctrl.u_timing.u_window.close_q.slot;
  assign query         = u_line_ctrl.u_timing.u_window.mask_query_q;
  assign masks_valid   = u_line_ctrl.u_timing.u_window.masks_valid_q;
  assign query_slot    = u_line_ctrl.u_timing.u_window.query_q.slot;

  // A triggered line that has swapped and is not done yet is in exactly one stage of line
  // timing: its swap period, its run, the close request, the mask query or the masks
  logic [QUEUE_DEPTH-1:0] staged;
  always_comb begin
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      staged[j] = (lt_swap && (swap_slot == QueueIdxW'(j))) ||
                  (run_valid && (run_slot == QueueIdxW'(j))) ||
                  (close_pending && (close_slot == QueueIdxW'(j))) ||
                  (query && (query_slot == QueueIdxW'(j))) ||
                  (masks_valid && (query_slot == QueueIdxW'(j)));
    end
  end

  // Ages at which a stage can hold line j: the invalid case first, then the valid one
  function automatic logic closing_at(input logic [SpanW-1:0] a, input logic [SpanW-1:0] l,
                                      input logic [SpanW-1:0] invalid_age,
                                      input int unsigned extra);
    return (a == invalid_age) || (a == SpanW'(LAG + extra) + l);
  endfunction

  logic [SpanW-1:0] done_wait;
  assign done_wait = SpanW'(!phase_q) + SpanW'(split);

  logic in_bound;
  logic [SpanW-1:0] newest_age;
  assign newest_age = age[tail_last];

  always_comb begin
    in_bound = count <= QueuePtrW'(QueueBound);
    if (started_q && rst_ni) begin

      // The bound
      assert (in_bound);

      // Unlocked only while the queue holds no triggered line
      if (!locked_q) begin
        assert ((period_q == '0) && !u_line_ctrl.last_trig_valid_q &&
                ((count == '0) || ((count == QueuePtrW'(1)) && retired[head_slot] &&
                                   (unlocked_q == '0))));
        assert (!u_line_ctrl.stage_valid || (unlocked_q <= 2'd1));
      end

      // Entry kinds: a retired line or a line made empty keeps an entry of its own only at the
      // head and only for the cycle before it leaves
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if (queued[j]) begin
          if (retired[j]) begin
            assert (!emptied[j] && done[j] && !pending[j] && (count == QueuePtrW'(1)) && !phase_q &&
                    (missing[j] == '0) && (empties[j] == '0));
          end
          if (emptied[j]) begin
            assert (done[j] && !pending[j] && (rel[j] == '0) && (count == QueuePtrW'(2)) && !phase_q &&
                    (missing[j] == '0) && (empties[j] == '0));
            assert (triggered[(j+1)%QUEUE_DEPTH] && pending[(j+1)%QUEUE_DEPTH] &&
                    (age[(j+1)%QUEUE_DEPTH] == SpanW'(1)));
          end
        end
      end

      // Triggered lines: length, age and runs
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if (queued[j] && triggered[j]) begin
          assert ((len[j] != '0) && (len[j] <= SpanW'(MAX_LEN)));
          assert (age[j] != '0);
          assert ((missing[j] == '0) || (age[j] >= missing[j] + SpanW'(GAP)));
          assert ((empties[j] == '0) || (age[j] >= empties[j] + Spacing));
          if (pending[j]) begin
            assert (!done[j] && (age[j] <= SwapAge - 1'b1));
            assert ({1'b0, rel[j]} >= swap_rel);
          end else begin
            assert (age[j] >= SwapAge);
            assert ({1'b0, rel[j]} < swap_rel);
          end
          if (!pending[j] && !done[j]) begin
            assert (staged[j]);
          end
          // A done line is the head and leaves in the next phase 0, or one period later as a split
          // entry. No line ever waits behind another done line.
          if (done[j]) begin
            assert (rel[j] == '0);
            assert ((age[j] == InvalidMasks + done_wait) ||
                    (age[j] == SpanW'(LAG + 1) + len[j] + done_wait));
          end

          // Queue position: every triggered line is at least GAP + 1 periods older than the next
          assert (age[j] >= Spacing * SpanW'(count - 1'b1 - QueuePtrW'(rel[j])) + 1'b1);
        end
      end

      // Neighbours: trigger spacing, done and swap order. A line that is not older than the
      // next one by its length plus GAP is an invalid line that was done before the next
      // trigger could cut it, and it is named by the age of its masks rather than by a bound
      // on its age, which at small GAP would also admit a valid line of length 1
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if (queued[j] && ({1'b0, rel[j]} + 1'b1 < count) && triggered[j] &&
            triggered[(j+1)%QUEUE_DEPTH]) begin
          assert (age[j] >= age[(j+1)%QUEUE_DEPTH] + Spacing);
          assert ((age[j] >= age[(j+1)%QUEUE_DEPTH] + len[j] + SpanW'(GAP) + empties[j]) ||
                  (done[j] && (age[j] == InvalidMasks + done_wait)));
          assert (done[j] || !done[(j+1)%QUEUE_DEPTH]);
          if (rel[j] == '0) begin
            assert (age[(j+1)%QUEUE_DEPTH] <= SpanW'(LAG - GAP + 3));
          end
        end
      end

      // Line timing holds only lines that are queued, swapped and not done, at their ages
      if (lt_swap) begin
        assert (queued[swap_slot] && triggered[swap_slot] && !pending[swap_slot] && !done[swap_slot] &&
                (age[swap_slot] == SwapAge) && !run_valid);
      end
      if (lt_activate) begin
        assert (lt_swap);
      end
      if (run_valid) begin
        assert (queued[run_slot] && triggered[run_slot] && !pending[run_slot] && !done[run_slot] &&
                (age[run_slot] == SwapAge + SpanW'(run_count)) && (run_count != '0) &&
                (age[run_slot] <= SpanW'(LAG - 1) + len[run_slot]));
        assert (lt_compute == (run_count >= WidxW'(GAP)));
        if (lt_compute) begin
          assert (lt_n == IdxW'(run_count - WidxW'(GAP)));
          assert (lt_last == (SpanW'(run_count - WidxW'(GAP)) + 1'b1 == len[run_slot]));
        end
        assert (!(close_pending && (close_slot == run_slot)));
        assert (!((query || masks_valid) && (query_slot == run_slot)));
      end else begin
        assert (!lt_compute);
      end
      if (close_pending) begin
        assert (!phase_q && queued[close_slot] && triggered[close_slot] && !pending[close_slot] &&
                !done[close_slot] && closing_at(age[close_slot], len[close_slot], InvalidClose, 0));
      end
      if (query) begin
        assert (phase_q && queued[query_slot] && triggered[query_slot] && !pending[query_slot] &&
                !done[query_slot] && closing_at(age[query_slot], len[query_slot], InvalidClose, 0));
      end
      if (masks_valid) begin
        assert (!phase_q && queued[query_slot] && triggered[query_slot] && !pending[query_slot] &&
                !done[query_slot] && closing_at(age[query_slot], len[query_slot], InvalidMasks, 1));
      end

      // Fetch pointer: in the queue, never behind the swap pointer, and past every done line.
      // An open table belongs to a line before its swap. The pick after a tick relies on these.
      assert ((fetch_rel <= count) && (fetch_rel >= swap_rel));
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if (queued[j] && done[j]) begin
          assert ({1'b0, rel[j]} < fetch_rel);
        end
        if (queued[j] && u_line_ctrl.queue_q[j].table_open) begin
          assert (pending[j]);
        end
      end

      // Swap pointer: only a line that leaves at this edge can stand before the pending ones
      assert (swap_rel <= count);
      if ((swap_rel != count) && !pending[u_line_ctrl.swap_idx]) begin
        assert (!phase_q && !triggered[u_line_ctrl.swap_idx]);
      end

      // Newest triggered line and the quiet time after it
      assert ((count == '0) || (empties[tail_last] == '0));
      if (u_line_ctrl.last_trig_valid_q) begin
        assert ((count != '0) && (u_line_ctrl.last_trig_ptr_q == u_line_ctrl.tail_q - 1'b1) &&
                triggered[tail_last] && !done[tail_last]);
      end else if (count != '0) begin
        assert (done[tail_last]);
      end
      if (u_line_ctrl.u_trigger.quiet_q != QuietW'(QuietMin)) begin
        assert (u_line_ctrl.last_trig_valid_q &&
                (newest_age == SpanW'(u_line_ctrl.u_trigger.quiet_q) + 1'b1));
      end else if (u_line_ctrl.last_trig_valid_q) begin
        assert (newest_age >= SpanW'(GAP));
      end

      // Lengths that new lines take
      if (u_line_ctrl.u_trigger.frame_active_q) begin
        assert ((u_line_ctrl.u_trigger.frame_q.cfg.length != '0) &&
                (u_line_ctrl.u_trigger.frame_q.cfg.length <= LenW'(MAX_LEN)));
      end
      for (int i = 0; i < 4; i++) begin
        if (u_line_ctrl.u_fetch.pend_q[i].valid) begin
          assert ((u_line_ctrl.u_fetch.pend_q[i].cfg.length != '0) &&
                  (u_line_ctrl.u_fetch.pend_q[i].cfg.length <= LenW'(MAX_LEN)));
        end
      end

      // The tick uses the write index and the cut registered in phase 0
      if (locked_q && phase_q) begin
        assert (tick_period == period_q);
        assert (cut_current);
      end

      // The cut works from copies of the newest triggered line's w0 and length
      if (u_line_ctrl.last_trig_valid_q) begin
        assert (u_line_ctrl.cut_w0_q == u_line_ctrl.queue_q[u_line_ctrl.cut_idx].w0);
        assert (u_line_ctrl.cut_length_q == u_line_ctrl.queue_q[u_line_ctrl.cut_idx].cfg.length);
      end

      // The swap test of every entry, registered in phase 0, matches the entry and the period at
      // the tick, since entries change their w0 and swap flag only at a tick. The w0 it compares
      // with is registered a cycle ahead and follows the period while locked.
      if (locked_q) begin
        assert (u_line_ctrl.swap_w0_q == period_q - SwapLead);
      end
      if (locked_q && phase_q) begin
        for (int j = 0; j < QUEUE_DEPTH; j++) begin
          assert (u_line_ctrl.swap_ready_q[j] == (pending[j] && (age[j] == SpanW'(SwapLead))));
        end
      end

      // The trigger permission registered in phase 0 holds at the tick, and the first period
      // after a lock starts over
      if (locked_q && phase_q) begin
        assert (u_line_ctrl.u_trigger.index_ok_q ==
                ((period_q != '0) || u_line_ctrl.u_trigger.past_first_q));
      end
      if (!locked_q && (unlocked_q != '0)) begin
        assert (!u_line_ctrl.u_trigger.past_first_q);
      end

      // The shared read ports follow the phase while the queue holds an entry
      assert ((count == '0) || (u_line_ctrl.tick_q == phase_q));

      // A valid pick is what the pick logic gives for the state now, so a descriptor that an
      // untriggered fetch start writes has the frame's legal length
      if (pick_valid) begin
        assert (pick_current);
        if (pick_untriggered) begin
          assert (u_line_ctrl.u_trigger.frame_active_q &&
                  (pick_cfg == u_line_ctrl.u_trigger.frame_q.cfg));
        end
      end

      // Records
      assert (!u_line_ctrl.stage_valid || phase_q);
      if (split) begin
        assert ((count != '0) && done[head_slot] && triggered[head_slot] && (missing[head_slot] != '0) &&
                (empties[head_slot] != '0));
      end

      // Age of every queued line: its own record is sent by w0 + L + LAG + 2, and the second
      // record of a split entry one period later
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if (queued[j] && !retired[j]) begin
          if (split && (rel[j] == '0)) begin
            assert (age[j] <= SpanW'(LAG + 3) + len[j]);
          end else begin
            assert (age[j] <= SpanW'(LAG + 2) + len[j]);
          end
        end
      end
    end
  end

endmodule
