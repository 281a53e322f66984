// Line control fetch schedule: table pick, start, cancel and result
//
// We pick the next table one cycle before its start, taking the queued line at
// the fetch pointer or else the next untriggered line of the frame, and work the
// pick out for the state after each tick so that no run of triggers holds it
// back. A started fetch of an untriggered line keeps its descriptor in one of
// four slots until the line's trigger or retirement. One fetch runs at a time,
// its result is matched by tag, and a good table waits here for its swap.
module nbf_line_fetch
  import nbf_pkg::*;
#(
    parameter int unsigned LAG = Lag,
    parameter int unsigned GAP = Gap
) (
    input  logic                         clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion macro samples the reset synchronously in disable iff
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         commit_i,
    input  logic                         stop_i,
    input  logic                         phase_i,
    input  logic                         frame_active_i,
    input  logic                         frame_active_next_i,
    input  line_cfg_t                    frame_cfg_i,
    input  line_cfg_t                    frame_cfg_next_i,
    input  logic          [AxiAddrW-1:3] table_addr_i,
    input  logic          [AxiAddrW-1:3] table_addr_next_i,
    input  logic          [AxiAddrW-1:3] table_addr_step_i,
    input  logic                         table_step_i,
    input  logic          [   LineW-1:0] next_line_i,
    input  logic                         queued_i,
    input  logic                         queued_open_i,
    input  logic          [   LineW-1:0] queued_line_i,
    input  line_cfg_t                    queued_cfg_i,
    input  logic          [AxiAddrW-1:3] queued_addr_i,
    input  logic                         activate_i,
    input  logic                         swap_i,
    input  logic          [   LineW-1:0] swap_line_i,
    input  logic                         fetch_at_swap_i,
    input  logic                         trig_i,
    input  logic                         line_cut_i,
    input  logic          [    LenW-1:0] cut_length_i,
    input  logic                         line_empty_i,
    input  logic          [   LineW-1:0] empty_line_i,
    input  logic                         fetch_at_cut_i,
    input  logic                         retire_i,
    input  logic                         retire_at_tail_i,
    input  logic                         tf_hdr_seen_i,
    input  logic          [  WordsW-1:0] tf_remaining_i,
    input  logic                         tf_result_valid_i,
    input  fetch_result_t                tf_result_i,
    output logic                         result_match_o,
    output logic                         swap_good_o,
    output logic          [         1:0] push_open_o,
    output pending_t                     pend_head_o,
    output logic                         table_take_o,
    output logic                         running_o,
    output logic                         tf_start_o,
    output logic          [AxiAddrW-1:0] tf_addr_o,
    output line_cfg_t                    tf_cfg_o,
    output logic          [   LineW-1:0] tf_tag_o,
    output logic                         tf_cancel_o
);

  `include "nbf_assert.svh"

  localparam int unsigned AddrLsb = 3;
  // Each rejected table of an untriggered line holds a descriptor until its trigger, so the
  // fetch can run at most this many lines ahead and then waits for a trigger or retirement
  localparam int unsigned PendDepth = 4;
  localparam int unsigned PendCountW = $clog2(PendDepth + 1);
  // Table words that can still arrive before the swap, CancelWords of the package
  localparam int unsigned CancelLimit = 2 * (LAG - GAP);

  typedef logic [AxiAddrW-1:AddrLsb] table_addr_t;

  typedef struct packed {
    logic valid;
    logic untriggered;
    logic [PendCountW-1:0] slot;
    logic [LineW-1:0] tag;
    line_cfg_t cfg;
    table_addr_t addr;
  } pick_t;

  // What a cycle does to the descriptors and the running fetch
  typedef struct packed {
    logic running;
    logic good_valid;
    logic [LineW-1:0] good_tag;
    logic cancel;
    logic swap_good;
    logic early_cancel;
    logic push_open;
    pending_t pend_head;
  } outcome_t;

  // Pick and untriggered lines
  pending_t pend_q[PendDepth];
  pending_t pend_d[PendDepth];
  pending_t pend_head;
  logic [PendCountW-1:0] pend_count;
  logic pend_full;
  pick_t pick_now;
  pick_t pick_q, pick_d;
  pick_t pick_untriggered;
  pick_t pick_pushed;
  logic pick_stale;
  logic [PendCountW-1:0] pend_count_shifted;
  logic [PendCountW-1:0] pend_count_next;
  logic pend_full_next;
  logic take_frame;
  logic start;
  logic advance;

  // Running fetch and good table
  logic result_match;
  logic swap_good;
  logic running_q, running_d;
  logic [LineW-1:0] tag_q, tag_d;
  logic [1:0] age_q, age_d;
  logic good_valid_q, good_valid_d;
  logic [LineW-1:0] good_tag_q, good_tag_d;
  logic tf_start_q;
  logic [AxiAddrW-1:0] tf_addr_q;
  line_cfg_t tf_cfg_q;
  logic [LineW-1:0] tf_tag_q;
  logic tf_cancel_q, tf_cancel_d;

  // Both outcomes of the fetch result
  // The cycle is worked out without [0] and with [1] a result for the running fetch, from the
  // registers and the other inputs, and the tag match of the result only selects one. This
  // keeps the tag compare out of the pick and the pointer updates of line control.
  outcome_t outcome[2];
  pending_t pend_outcome[2][PendDepth];
  pick_t pick_outcome[2];

  assign result_match = tf_result_valid_i && running_q && (tf_result_i.tag == tag_q);
  assign advance = phase_i && (trig_i || retire_i);

  always_comb begin
    pend_count = '0;
    for (int i = 0; i < PendDepth; i++) begin
      pend_count += PendCountW'(pend_q[i].valid);
    end
  end
  assign pend_full = pend_q[PendDepth-1].valid;

  // Fetch start, never in a cycle that changes the queue or the frame
  assign start = pick_q.valid && !running_q && !good_valid_q && !commit_i && !stop_i &&
                 !(phase_i && (swap_i || trig_i || retire_i || activate_i));

  // Descriptors and running fetch for each outcome
  // The steps follow the order of the queue side: result, commit or stop, activation, swap,
  // then the trigger or retirement, and the start last. The result comes first, because a
  // commit, trigger or retirement in the same cycle reads it. A start never comes in a cycle
  // with any of them.
  always_comb begin
    outcome_t step;
    pending_t pend[PendDepth];
    logic pend_good;

    for (int r = 0; r < 2; r++) begin
      step            = '0;
      step.running    = running_q;
      step.good_valid = good_valid_q;
      step.good_tag   = good_tag_q;
      pend            = pend_q;
      pend_good       = 1'b0;

      // Result, whose tag is tag_q
      if (r == 1) begin
        step.running = 1'b0;
        if (tf_result_i.good) begin
          step.good_valid = 1'b1;
          step.good_tag   = tag_q;
        end
        if (!queued_i) begin
          for (int i = 0; i < PendDepth; i++) begin
            if (pend_q[i].valid && !pend_q[i].decided) begin
              pend[i].decided    = 1'b1;
              pend[i].err_crc    = tf_result_i.err_crc;
              pend[i].err_axi    = tf_result_i.err_axi;
              pend[i].err_format = tf_result_i.err_format;
            end
          end
        end
      end

      for (int i = 0; i < PendDepth; i++) begin
        pend_good |= pend[i].valid && pend[i].decided &&
                     !(pend[i].err_crc || pend[i].err_axi || pend[i].err_format);
      end

      // Commit and stop drop the tables of the untriggered lines
      // A good table that is given up is cancelled as well, so the fetch unit leaves its good
      // state.
      if (commit_i || stop_i) begin
        pend = '{default: '0};
        if (step.running && !queued_i) begin
          step.running = 1'b0;
          step.cancel  = 1'b1;
        end
        if (pend_good) begin
          step.good_valid = 1'b0;
          step.cancel     = 1'b1;
        end
      end
      step.pend_head = pend[0];

      if (phase_i) begin
        if (activate_i) begin
          step.good_valid = 1'b0;
        end

        if (swap_i) begin
          step.swap_good = step.good_valid && (step.good_tag == swap_line_i);
          if (!step.swap_good && step.running && (tag_q == swap_line_i)) begin
            step.running = 1'b0;
            step.cancel  = 1'b1;
          end
        end

        if (trig_i) begin
          // An empty line gives up its table
          if (line_empty_i) begin
            if (step.running && (tag_q == empty_line_i)) begin
              step.running = 1'b0;
              step.cancel  = 1'b1;
            end
            if (step.good_valid && (step.good_tag == empty_line_i)) begin
              step.good_valid = 1'b0;
              step.cancel     = 1'b1;
            end
          end

          // Too little time left before the swap to finish the fetch
          step.early_cancel = step.pend_head.valid && !step.pend_head.decided && step.running &&
                              (age_q == 2'd3) && tf_hdr_seen_i &&
                              (tf_remaining_i > WordsW'(CancelLimit));
          if (step.early_cancel) begin
            step.running = 1'b0;
            step.cancel  = 1'b1;
          end
        end else if (retire_i && step.pend_head.valid) begin
          if (!step.pend_head.decided && step.running && retire_at_tail_i) begin
            step.running = 1'b0;
            step.cancel  = 1'b1;
          end
          if (step.good_valid && (step.good_tag == next_line_i)) begin
            step.good_valid = 1'b0;
            step.cancel     = 1'b1;
          end
        end
      end

      // Whether a trigger pushes its line with the table still open
      step.push_open = !step.pend_head.valid || (!step.pend_head.decided && !step.early_cancel);

      if (advance) begin
        for (int i = 0; i < PendDepth - 1; i++) begin
          pend[i] = pend[i+1];
        end
        pend[PendDepth-1] = '0;
      end

      if (start && pick_q.untriggered) begin
        for (int i = 0; i < PendDepth; i++) begin
          if (PendCountW'(i) == pick_q.slot) begin
            pend[i]       = '0;
            pend[i].valid = 1'b1;
            pend[i].cfg   = pick_q.cfg;
            pend[i].addr  = pick_q.addr;
          end
        end
      end

      outcome[r]      = step;
      pend_outcome[r] = pend;
    end
  end

  // The tag match selects the outcome
  always_comb begin
    pend_d       = pend_outcome[result_match];
    pend_head    = outcome[result_match].pend_head;
    good_valid_d = outcome[result_match].good_valid;
    good_tag_d   = outcome[result_match].good_tag;
    tf_cancel_d  = outcome[result_match].cancel;
    swap_good    = outcome[result_match].swap_good;
    pick_d       = pick_outcome[result_match];

    running_d = outcome[result_match].running;
    tag_d     = tag_q;
    age_d     = age_q;
    if (start) begin
      running_d = 1'b1;
      tag_d     = pick_q.tag;
      age_d     = '0;
    end else if (running_q && (age_q != 2'd3)) begin
      age_d = age_q + 1'b1;
    end
  end

  // Pick from the registered state
  // The pick keeps the queue lookup out of the start decision. A tick changes it in a few known
  // ways only, so it is worked out here for the state after the tick, and a start can follow in
  // the next cycle however often triggers and retirements come. After a start, a result of a
  // queued line or a swap of the line at the fetch pointer the pick is taken again from the new
  // state, and the start waits one cycle.
  always_comb begin
    pick_now = '0;
    if (queued_i) begin
      pick_now.valid = queued_open_i;
      pick_now.tag   = queued_line_i;
      pick_now.cfg   = queued_cfg_i;
      pick_now.addr  = queued_addr_i;
    end else begin
      // Rejected untriggered lines keep their descriptors, so this line's number is past them
      pick_now.valid       = frame_active_i && !pend_full;
      pick_now.untriggered = 1'b1;
      pick_now.slot        = pend_count;
      pick_now.tag         = next_line_i + LineW'(pend_count);
      pick_now.cfg         = frame_cfg_i;
      pick_now.addr        = table_step_i ? table_addr_step_i : table_addr_i;
    end
  end

  // Descriptors after a commit or stop, then after the trigger or retirement
  always_comb begin
    pend_count_shifted = '0;
    for (int i = 1; i < PendDepth; i++) begin
      pend_count_shifted += PendCountW'(pend_q[i].valid);
    end
  end
  assign pend_count_next = (commit_i || stop_i) ? '0 : advance ? pend_count_shifted : pend_count;
  assign pend_full_next = pend_full && !commit_i && !stop_i && !advance;

  // A trigger or retirement without a descriptor takes the frame's next table
  // A result changes only the verdict of a descriptor, so the pick reads the head descriptor's
  // valid bit, settings and address from the outcome without a result.
  assign take_frame = advance && !outcome[0].pend_head.valid;

  // Next untriggered line after this cycle
  always_comb begin
    pick_untriggered = '0;
    pick_untriggered.valid = frame_active_next_i && !pend_full_next;
    pick_untriggered.untriggered = 1'b1;
    pick_untriggered.slot = pend_count_next;
    pick_untriggered.tag = next_line_i + LineW'(advance) + LineW'(pend_count_next);
    pick_untriggered.cfg = frame_cfg_next_i;
    if (take_frame || (table_step_i && !commit_i)) begin
      pick_untriggered.addr = table_addr_step_i;
    end else begin
      pick_untriggered.addr = table_addr_next_i;
    end
  end

  // Line that a trigger pushes with its table still open
  always_comb begin
    pick_pushed       = '0;
    pick_pushed.valid = 1'b1;
    pick_pushed.tag   = next_line_i;
    if (outcome[0].pend_head.valid) begin
      pick_pushed.cfg  = outcome[0].pend_head.cfg;
      pick_pushed.addr = outcome[0].pend_head.addr;
    end else begin
      pick_pushed.cfg  = frame_cfg_next_i;
      pick_pushed.addr = table_addr_next_i;
    end
  end

  // A retirement never takes a table while a step is pending (NoStepOnStep). Should it ever, the
  // pick is dropped, because its stepped address would be one table short. A result of a queued
  // line drops the pick as well.
  assign pick_stale = start || (phase_i && swap_i && fetch_at_swap_i) ||
                      (take_frame && table_step_i);

  // The queued line keeps the pick unless a trigger empties it, and then the trigger's line
  // takes its place, as it does when nothing was queued
  always_comb begin
    for (int r = 0; r < 2; r++) begin
      if (queued_i && !(line_empty_i && fetch_at_cut_i)) begin
        pick_outcome[r] = pick_now;
        if (line_cut_i && fetch_at_cut_i) begin
          pick_outcome[r].cfg.length = cut_length_i;
        end
      end else if (phase_i && trig_i && outcome[r].push_open) begin
        pick_outcome[r] = pick_pushed;
      end else begin
        pick_outcome[r] = pick_untriggered;
      end
      if (pick_stale || ((r == 1) && queued_i)) begin
        pick_outcome[r].valid = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q       <= '{default: '0};
      pick_q       <= '0;
      running_q    <= 1'b0;
      tag_q        <= '0;
      age_q        <= '0;
      good_valid_q <= 1'b0;
      good_tag_q   <= '0;
      tf_start_q   <= 1'b0;
      tf_addr_q    <= '0;
      tf_cfg_q     <= '0;
      tf_tag_q     <= '0;
      tf_cancel_q  <= 1'b0;
    end else begin
      pend_q       <= pend_d;
      pick_q       <= pick_d;
      running_q    <= running_d;
      tag_q        <= tag_d;
      age_q        <= age_d;
      good_valid_q <= good_valid_d;
      good_tag_q   <= good_tag_d;
      tf_start_q   <= start;
      tf_cancel_q  <= tf_cancel_d;
      if (start) begin
        tf_addr_q <= {pick_q.addr, AddrLsb'(0)};
        tf_cfg_q  <= pick_q.cfg;
        tf_tag_q  <= pick_q.tag;
      end
    end
  end

  assign result_match_o = result_match;
  assign swap_good_o    = swap_good;
  assign push_open_o    = {outcome[1].push_open, outcome[0].push_open};
  assign pend_head_o    = pend_head;
  assign table_take_o   = start && pick_q.untriggered;
  assign running_o      = running_q;
  assign tf_start_o     = tf_start_q;
  assign tf_addr_o      = tf_addr_q;
  assign tf_cfg_o       = tf_cfg_q;
  assign tf_tag_o       = tf_tag_q;
  assign tf_cancel_o    = tf_cancel_q;

`ifndef SYNTHESIS
  // A table that can be fetched waits at most two cycles for its start: one for a new pick
  // and one for a tick with a trigger, retirement or swap
  logic fetch_ready;
  logic [1:0] start_wait_q;
  assign fetch_ready = pick_now.valid && !running_q && !good_valid_q && !commit_i && !stop_i;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_wait_q <= '0;
    end else if (fetch_ready && !start) begin
      if (start_wait_q != '1) begin
        start_wait_q <= start_wait_q + 1'b1;
      end
    end else begin
      start_wait_q <= '0;
    end
  end
  `NBF_ASSERT(StartNotHeldBack, start_wait_q <= 2'd2)
`endif

  `NBF_ASSERT(OneTablePending, !(running_q && good_valid_q))
  `NBF_ASSERT(GoneGoodCancelled,
              !(good_valid_q && !good_valid_d && !(phase_i && activate_i)) || tf_cancel_d)
  `NBF_ASSERT(FetchOwnsEntry,
              !(running_q && queued_i) || (queued_open_i && (queued_line_i == tag_q)))
  `NBF_ASSERT(PendingHeldAtTail, (pend_count == '0) || !queued_i)
  `NBF_ASSERT(PickCurrent, !pick_q.valid || (pick_q == pick_now))
  `NBF_ASSERT(NoTakeWhenFull, !(table_take_o && pend_full))
  `NBF_ASSERT(StartNotWithCancel, !(tf_start_q && tf_cancel_q))
  `NBF_ASSERT(NoStartAfterCommit, commit_i |=> !tf_start_q)

  for (genvar i = 0; i < PendDepth; i++) begin : g_pend_check
    `NBF_ASSERT(PendingFetchRuns,
                !(pend_q[i].valid && !pend_q[i].decided) || (running_q && !queued_i && (tag_q == next_line_i + LineW'(i))))
    if (i + 1 < PendDepth) begin : g_older
      // Only the newest descriptor can be open or good, the older ones were rejected
      `NBF_ASSERT(PendingCompact, !pend_q[i+1].valid || pend_q[i].valid)
      `NBF_ASSERT(PendingOlderRejected,
                  !pend_q[i+1].valid || (pend_q[i].decided && (pend_q[i].err_crc || pend_q[i].err_axi || pend_q[i].err_format)))
    end
  end

endmodule
