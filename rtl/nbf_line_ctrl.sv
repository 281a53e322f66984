// Line control: line queue, swap decisions and table fetch schedule
//
// Every counted trigger takes the next line number and enters a 32-entry queue
// in trigger order. Retired and empty lines are folded into the runs of the
// entry before them, so only non-empty lines need entries of their own. We swap
// each non-empty line at w0 + LAG - GAP, and after its window has closed we
// fold the channel masks into its flags and hand it to the records. The fetch
// schedule in nbf_line_fetch fetches one table at a time, always for the
// oldest line whose table is still open, and matches results to lines by tag.
module nbf_line_ctrl
  import nbf_pkg::*;
#(
    parameter int unsigned NCH         = 64,
    /* verilator lint_off UNUSEDPARAM */
    // Line control does not depend on the beam count
    parameter int unsigned NBEAM       = 4,
    /* verilator lint_on UNUSEDPARAM */
    // Line timing and queue depth, the package values unless a proof sets smaller ones. The
    // queue depth must be a power of two.
    parameter int unsigned LAG         = Lag,
    parameter int unsigned GAP         = Gap,
    parameter int unsigned MAX_LEN     = MaxLen,
    parameter int unsigned QUEUE_DEPTH = LineQueueDepth
) (
    input  logic                         clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion macro samples the reset synchronously in disable iff
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         enable_i,
    input  logic                         commit_i,
    input  logic                         stop_i,
    input  frame_t                       frame_i,
    input  logic          [        23:0] watchdog_i,
    input  logic          [  ShiftW-1:0] out_shift_i,
    input  logic                         locked_i,
    input  logic                         phase_i,
    input  logic          [   WidxW-1:0] period_i,
    input  logic                         trig_i,
    input  logic                         trig_skip_i,
    input  logic                         tf_busy_i,
    input  logic                         tf_hdr_seen_i,
    input  logic          [  WordsW-1:0] tf_remaining_i,
    input  logic                         tf_result_valid_i,
    input  fetch_result_t                tf_result_i,
    output logic                         tf_start_o,
    output logic          [AxiAddrW-1:0] tf_addr_o,
    output line_cfg_t                    tf_cfg_o,
    output logic          [   LineW-1:0] tf_tag_o,
    output logic                         tf_cancel_o,
    output logic                         tf_activate_o,
    input  logic                         clamp_i,
    input  logic          [     NCH-1:0] excluded_i,
    input  logic          [     NCH-1:0] mask_sat_i,
    input  logic          [     NCH-1:0] mask_stuck_i,
    input  logic          [     NCH-1:0] mask_mis_i,
    output logic                         health_swap_o,
    output logic                         mask_query_o,
    output logic          [    AgeW-1:0] mask_age_o,
    output line_timing_t                 lt_o,
    output line_cfg_t                    act_cfg_o,
    output token_t                       tok_o,
    output logic                         busy_o,
    output logic                         frame_active_o,
    output logic          [   LineW-1:0] next_line_o,
    output logic                         last_valid_o,
    output logic          [     NCH-1:0] last_sat_o,
    output logic          [     NCH-1:0] last_stuck_o,
    output logic          [     NCH-1:0] last_mis_o,
    output logic          [     NCH-1:0] last_excl_o
);

  // Reset, retimed at the entry of the unit
  logic rst_n;

  nbf_rst_retime u_rst_retime (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  `include "nbf_assert.svh"

  localparam int unsigned QueueIdxW = $clog2(QUEUE_DEPTH);
  localparam int unsigned QueuePtrW = QueueIdxW + 1;
  localparam int unsigned RepW = 15;
  localparam logic [WidxW-1:0] SwapLead = WidxW'(LAG - GAP - 1);
  localparam logic [RepW-1:0] RepMax = '1;
  // A non-empty line leaves at most LAG - GAP + 2 periods after the next trigger, and those
  // triggers are at least GAP + 1 periods apart, so at most this many entries are ever in use
  localparam int unsigned QueueBound = 2 + (LAG - GAP + 2) / (GAP + 1);

  typedef logic [QueuePtrW-1:0] queue_ptr_t;
  typedef logic [QueueIdxW-1:0] queue_idx_t;
  typedef logic [AxiAddrW-1:3] table_addr_t;

  // Table flags of a retired line whose table was rejected before the retirement
  typedef struct packed {
    logic crc;
    logic axi;
    logic format;
  } table_errors_t;

  // What the records of an entry are made of: its own flags, then the retired run and the empty run.
  // The empty run has one TX_SKIPPED for all its lines, set when any of their triggers had the
  // skip qualifier.
  typedef struct packed {
    logic [RepW-1:0] missing_run;
    table_errors_t missing_errors;
    logic [RepW-1:0] empty_run;
    logic empty_skipped;
    line_flags_t flags;
  } entry_status_t;

  typedef struct packed {
    logic [LineW-1:0] line_no;
    logic [WidxW-1:0] w0;
    line_cfg_t cfg;
    table_addr_t addr;
    entry_status_t status;
    logic swap_pending;
    logic table_open;
    logic done;
  } entry_t;

  // Frame, triggers and watchdog
  logic frame_active;
  logic frame_active_next;
  line_cfg_t frame_cfg;
  line_cfg_t frame_cfg_next;
  table_addr_t table_addr;
  table_addr_t table_addr_next;
  table_addr_t table_addr_step;
  logic table_step;
  logic table_take;
  logic retire_room;

  // Write index of the tick
  // The ingest holds the index through both phases of a sample period, so the tick works from
  // the copy registered in phase 0. This keeps the input budget of period_i out of the queue.
  logic [WidxW-1:0] period_q;

  // Cut of the newest triggered line at the next tick
  typedef struct packed {
    logic early;
    logic empty;
    logic [LenW-1:0] length;
  } cut_t;
  cut_t cut_q, cut_d;

  // Swap test of every entry
  // Entries change their w0 and swap flag only at a tick, so each entry's swap test is made
  // in phase 0 and registered. The tick then selects one bit by swap_ptr_q instead of muxing
  // w0 into a subtractor on the way to the fetch start. A pending line swaps at the tick of
  // age LAG - GAP - 1 and is never older, so the test compares w0 with the one w0 that swaps
  // now, which takes one subtractor instead of one per entry (SwapReadyAtTick checks it
  // against the age test at every tick). That w0 is registered in the cycle before, one
  // higher at a locked tick where the ingest steps the index, so the input budget of period_i
  // stays out of the compare of every entry (SwapW0Current).
  logic [QUEUE_DEPTH-1:0] swap_ready_q, swap_ready_d;
  logic [WidxW-1:0] swap_w0_q, swap_w0_d;

  // Line queue
  entry_t queue_q[QUEUE_DEPTH];
  entry_t queue_d[QUEUE_DEPTH];
  queue_ptr_t head_q, head_d;
  queue_ptr_t tail_q, tail_d;
  queue_ptr_t swap_ptr_q, swap_ptr_d;
  queue_ptr_t fetch_ptr_q, fetch_ptr_d;
  // Fetch pointer without [0] and with [1] a result for the running fetch, which steps it when
  // the fetch is for a queued line. Both are carried through the pointer updates and the tag
  // match of the result selects one at the end, which keeps the tag compare off the pointer
  // compare chain.
  queue_ptr_t fetch_next[2];
  logic last_trig_valid_q, last_trig_valid_d;
  // Pointer of the newest triggered line, which is always the newest entry while it is valid
  // (LastTriggerAtTail), so its reads come from the newest entry
  queue_ptr_t last_trig_ptr_q, last_trig_ptr_d;
  logic [LineW-1:0] next_line;

  // Table fetch
  /* verilator lint_off UNUSEDSIGNAL */
  // The verdict of the head descriptor comes in through fetch_push_open
  pending_t pend_head;
  /* verilator lint_on UNUSEDSIGNAL */
  // Whether a trigger pushes its line with the table still open, for the same two outcomes
  logic [1:0] fetch_push_open;
  logic fetch_take;
  logic fetch_running;
  queue_ptr_t retire_fetch_ptr;

  // Records
  logic head_ready;
  line_flags_t head_missing_flags;
  logic head_pop;
  logic stage_valid;
  status_rec_t stage_rec;

  // Cycle decisions
  logic trig_event;
  logic trig_skip;
  logic retire_event;
  logic swap_due;
  logic swap_good;
  logic line_cut;
  logic result_match;
  logic line_empty;
  logic empty_merge;
  // What a trigger at this tick would do to the newest line, from registers only
  logic cut_early;
  logic merge_ready;
  queue_ptr_t trig_ptr;
  logic retire_merge;
  logic push_open;
  logic result_write;
  logic swap_rejected;
  table_errors_t retire_errors;
  logic [WidxW-1:0] since_trigger;
  logic [LenW+1:0] cut_limit;
  logic [QueuePtrW-1:0] queue_count;
  queue_ptr_t push_ptr;
  queue_idx_t head_idx;
  queue_idx_t tail_idx;
  queue_idx_t tail_last_idx;
  queue_idx_t tail_prev_idx;
  queue_idx_t swap_idx;
  queue_idx_t fetch_idx;
  queue_idx_t cut_idx;
  // One read port for the head entry in phase 0 and the newest entry at the tick, selected by
  // the phase of the next cycle as registered here (PhaseCopyMatches)
  logic tick_q;
  queue_idx_t near_idx;
  logic [LineW-1:0] near_line;
  logic near_done;
  entry_status_t near_status;
  logic [LineW-1:0] swap_line;
  logic [WidxW-1:0] swap_w0;
  line_cfg_t swap_cfg;
  logic swap_table_error;
  logic swap_pending;
  // The swapping line and the running line share a read port
  queue_idx_t line_idx;
  logic [LineW-1:0] cut_line;
  // Copies of the newest triggered line's w0 and length, written at its push, keep the
  // queue mux out of the cut arithmetic
  logic [WidxW-1:0] cut_w0_q;
  logic [LenW-1:0] cut_length_q;
  // and of its skip qualifier, which an empty line hands on to the empty run it joins
  logic cut_skip_q;
  logic cut_folded;
  logic cut_done;
  entry_t new_entry;

  // Timing and window close
  queue_idx_t run_slot;
  logic timing_busy;
  logic window_done;
  queue_idx_t window_slot;
  logic window_valid_line;
  logic window_clamped;
  logic window_channel_sat;
  logic window_channel_fault;

  assign queue_count = tail_q - head_q;
  assign head_idx = head_q[QueueIdxW-1:0];
  assign tail_idx = tail_q[QueueIdxW-1:0];
  assign tail_last_idx = tail_idx - 1'b1;
  assign tail_prev_idx = tail_idx - QueueIdxW'(2);
  assign swap_idx = swap_ptr_q[QueueIdxW-1:0];
  assign fetch_idx = fetch_ptr_q[QueueIdxW-1:0];
  assign cut_idx = last_trig_ptr_q[QueueIdxW-1:0];
  assign swap_pending = queue_q[swap_idx].swap_pending;

  // Swapping and running line share a read port
  // The running line's last compute comes at the latest in the period before the next line's
  // swap period, so at a tick with a swap no run goes on into the next period and line timing
  // has no use for the running line's length (SwapEndsRun). The port serves the swapping line
  // at such a tick and the running line otherwise. The select is the swap test of the tick
  // without the phase, which line timing reads only at the tick.
  assign line_idx   = ((swap_ptr_q != tail_q) && swap_ready_q[swap_idx]) ? swap_idx : run_slot;
  assign swap_line  = queue_q[line_idx].line_no;
  assign swap_w0    = queue_q[line_idx].w0;
  assign swap_cfg   = queue_q[line_idx].cfg;
  assign swap_table_error = queue_q[line_idx].status.flags.table_crc ||
                            queue_q[line_idx].status.flags.table_axi ||
                            queue_q[line_idx].status.flags.table_format;

  // Head and newest entry share a read port
  // The records read the head entry in phase 0 only. The retirement, the cut and the empty line
  // read the newest entry at the tick only, so the port serves the head in phase 0 and the
  // newest entry in phase 1. The select comes from tick_q, which loads the inverse of phase_i
  // and so equals it in every cycle but the first one of a lock, where the ingest holds phase
  // 0 for a second cycle. The queue is empty then, so neither side reads an entry, and the
  // input budget of phase_i stays out of the port. The record, the retired run and the empty
  // run, which move line numbers, also wait for tick_q to show their side of the port, which
  // changes nothing while it equals phase_i and keeps the line numbers right when it does not.
  assign near_idx = tick_q ? tail_last_idx : head_idx;
  assign near_line = queue_q[near_idx].line_no;
  assign near_done = queue_q[near_idx].done;
  assign near_status = queue_q[near_idx].status;

  assign cut_line = near_line;
  assign cut_done = near_done;

  // The newest line has no runs until a retirement or a later empty line joins it
  assign cut_folded = |{near_status.missing_run, near_status.empty_run};

  // Retirements wait while there is neither a run to join nor a free entry
  assign retire_merge = tick_q && (queue_count != '0) && (near_status.empty_run == '0) &&
                        (near_status.missing_run != RepMax);
  assign retire_room = retire_merge || (queue_count < QueuePtrW'(QUEUE_DEPTH));

  // Events that the fetch schedule reads as well
  assign swap_due = phase_i && (swap_ptr_q != tail_q) && swap_ready_q[swap_idx];
  assign line_empty = phase_i && trig_event && cut_early && cut_q.empty;
  assign line_cut = phase_i && trig_event && cut_early && !cut_q.empty;

  // A trigger's cut, empty line and entry, worked out ahead of the trigger
  // All of it comes from registers, so the trigger, which depends on the late ENABLE, lock,
  // commit and stop inputs, only gates the writes at the end.
  assign cut_early = last_trig_valid_q && !cut_done && cut_q.early;
  assign merge_ready = tick_q && (last_trig_ptr_q == tail_q - 1'b1) && cut_early && cut_q.empty &&
                       !cut_folded && (queue_count >= QueuePtrW'(2)) &&
                       (queue_q[tail_prev_idx].status.empty_run != RepMax);
  assign trig_ptr = merge_ready ? tail_q - 1'b1 : tail_q;

  // A table result for the swapping line in the same cycle counts as its flags at the swap
  assign result_write = result_match && (fetch_ptr_q != tail_q);
  assign swap_rejected = (result_write && (fetch_idx == swap_idx)) ?
      (tf_result_i.err_crc || tf_result_i.err_axi || tf_result_i.err_format) :
      swap_table_error;

  // A retirement cancels an untriggered fetch only while the fetch pointer, after a swap in the
  // same cycle, is at the tail
  assign retire_fetch_ptr = (swap_due && (fetch_ptr_q == swap_ptr_q)) ? swap_ptr_q + 1'b1 :
                                                                        fetch_ptr_q;

  always_comb begin
    table_take        = 1'b0;
    queue_d           = queue_q;
    head_d            = head_q;
    tail_d            = tail_q;
    swap_ptr_d        = swap_ptr_q;
    fetch_next        = '{fetch_ptr_q, (fetch_ptr_q != tail_q) ? fetch_ptr_q + 1'b1 : fetch_ptr_q};
    last_trig_valid_d = last_trig_valid_q;
    last_trig_ptr_d   = last_trig_ptr_q;
    empty_merge       = 1'b0;
    push_open         = 1'b0;
    retire_errors     = '0;
    push_ptr          = tail_q;
    new_entry         = '0;

    // Channel flags of a closed window
    if (window_done) begin
      queue_d[window_slot].status.flags.channel_sat   = window_channel_sat;
      queue_d[window_slot].status.flags.channel_fault = window_channel_fault;
      // The cut marked its line ABORTED, which holds only for a line with output
      if (window_valid_line) begin
        queue_d[window_slot].status.flags.delay_clamped = window_clamped;
      end else begin
        queue_d[window_slot].status.flags.aborted = 1'b0;
      end
      queue_d[window_slot].done = 1'b1;
      if (last_trig_valid_q && (cut_idx == window_slot)) begin
        last_trig_valid_d = 1'b0;
      end
    end

    // Queue head to the records
    if (head_pop) begin
      head_d = head_q + 1'b1;
    end

    // Fetch result of a queued line
    if (result_write) begin
      queue_d[fetch_idx].table_open                = 1'b0;
      queue_d[fetch_idx].status.flags.table_crc    = tf_result_i.err_crc;
      queue_d[fetch_idx].status.flags.table_axi    = tf_result_i.err_axi;
      queue_d[fetch_idx].status.flags.table_format = tf_result_i.err_format;
    end

    if (phase_i) begin
      // Swap of the oldest unswapped line in the next period
      if (swap_due) begin
        queue_d[swap_idx].swap_pending = 1'b0;
        queue_d[swap_idx].table_open   = 1'b0;
        if (!swap_good && !swap_rejected) begin
          queue_d[swap_idx].status.flags.table_not_ready = 1'b1;
        end
        for (int k = 0; k < 2; k++) begin
          if (fetch_next[k] == swap_ptr_q) begin
            fetch_next[k] = swap_ptr_q + 1'b1;
          end
        end
        swap_ptr_d = swap_ptr_q + 1'b1;
      end

      // Trigger
      if (trig_event) begin
        // Cut the newest triggered line
        push_ptr = trig_ptr;
        if (line_cut) begin
          queue_d[cut_idx].cfg.length           = cut_q.length;
          queue_d[cut_idx].status.flags.aborted = 1'b1;
        end

        // An empty line joins the entry before it
        if (line_empty) begin
          empty_merge = merge_ready;
          if (empty_merge) begin
            queue_d[tail_prev_idx].status.empty_run = queue_q[tail_prev_idx].status.empty_run + 1'b1;
            queue_d[tail_prev_idx].status.empty_skipped = queue_q[tail_prev_idx].status.empty_skipped |
                                                          cut_skip_q;
            if (swap_ptr_d == tail_q) begin
              swap_ptr_d = push_ptr;
            end
            for (int k = 0; k < 2; k++) begin
              if (fetch_next[k] == tail_q) begin
                fetch_next[k] = push_ptr;
              end
            end
          end else begin
            queue_d[cut_idx].status.flags.empty           = 1'b1;
            queue_d[cut_idx].status.flags.aborted         = 1'b1;
            queue_d[cut_idx].status.flags.table_crc       = 1'b0;
            queue_d[cut_idx].status.flags.table_axi       = 1'b0;
            queue_d[cut_idx].status.flags.table_format    = 1'b0;
            queue_d[cut_idx].status.flags.table_not_ready = 1'b0;
            queue_d[cut_idx].swap_pending                 = 1'b0;
            queue_d[cut_idx].table_open                   = 1'b0;
            queue_d[cut_idx].done                         = 1'b1;
            for (int k = 0; k < 2; k++) begin
              if (fetch_next[k] == last_trig_ptr_q) begin
                fetch_next[k] = last_trig_ptr_q + 1'b1;
              end
            end
          end
        end

        // New line from the oldest pending descriptor, or from the frame
        new_entry.line_no      = next_line;
        new_entry.w0           = period_q;
        new_entry.swap_pending = 1'b1;
        // The qualifier belongs to the new line, never to the line it cuts or empties
        new_entry.status.flags.tx_skipped = trig_skip;
        if (pend_head.valid) begin
          new_entry.cfg                       = pend_head.cfg;
          new_entry.addr                      = pend_head.addr;
          new_entry.status.flags.table_crc    = pend_head.err_crc;
          new_entry.status.flags.table_axi    = pend_head.err_axi;
          new_entry.status.flags.table_format = pend_head.err_format;
        end else begin
          new_entry.cfg  = frame_cfg_next;
          new_entry.addr = table_addr_next;
          table_take     = 1'b1;
        end

        // The table stays open unless it was rejected or too little time is left before the
        // swap to finish the fetch
        push_open = result_match ? fetch_push_open[1] : fetch_push_open[0];
        new_entry.table_open = push_open;
        queue_d[push_ptr[QueueIdxW-1:0]] = new_entry;
        tail_d = push_ptr + 1'b1;
        for (int k = 0; k < 2; k++) begin
          if (!fetch_push_open[k] && (fetch_next[k] == push_ptr)) begin
            fetch_next[k] = push_ptr + 1'b1;
          end
        end
        last_trig_valid_d = 1'b1;
        last_trig_ptr_d   = push_ptr;
      end else if (retire_event) begin
        // Retirement of the oldest untriggered line
        if (!pend_head.valid) begin
          table_take = 1'b1;
        end

        // A table rejected by now keeps its flags on the retired line
        retire_errors.crc    = pend_head.err_crc;
        retire_errors.axi    = pend_head.err_axi;
        retire_errors.format = pend_head.err_format;

        // A run has one set of table flags, so it keeps only those that all its lines share
        if (retire_merge) begin
          queue_d[tail_last_idx].status.missing_run = near_status.missing_run + 1'b1;
          if (near_status.missing_run == '0) begin
            queue_d[tail_last_idx].status.missing_errors = retire_errors;
          end else begin
            queue_d[tail_last_idx].status.missing_errors = near_status.missing_errors & retire_errors;
          end
        end else begin
          new_entry.line_no                      = next_line;
          new_entry.status.flags.missing_trigger = 1'b1;
          new_entry.status.flags.table_crc       = retire_errors.crc;
          new_entry.status.flags.table_axi       = retire_errors.axi;
          new_entry.status.flags.table_format    = retire_errors.format;
          new_entry.done                         = 1'b1;
          queue_d[tail_idx]                      = new_entry;
          tail_d                                 = tail_q + 1'b1;
          for (int k = 0; k < 2; k++) begin
            if (fetch_next[k] == tail_q) begin
              fetch_next[k] = tail_q + 1'b1;
            end
          end
        end
      end
    end

    // Step the swap and fetch pointers over entries that need nothing
    if (!(phase_i && (trig_event || retire_event))) begin
      if ((swap_ptr_d == swap_ptr_q) && (swap_ptr_q != tail_q) && !swap_pending) begin
        swap_ptr_d = swap_ptr_q + 1'b1;
      end
      for (int k = 0; k < 2; k++) begin
        if ((fetch_next[k] == fetch_ptr_q) && (fetch_ptr_q != tail_q) &&
            !queue_q[fetch_idx].table_open) begin
          fetch_next[k] = fetch_ptr_q + 1'b1;
        end
      end
    end
    fetch_ptr_d = result_match ? fetch_next[1] : fetch_next[0];
  end

  assign swap_w0_d = (locked_i && phase_i) ? period_i - SwapLead + 1'b1 : period_i - SwapLead;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      swap_ready_d[i] = queue_q[i].swap_pending && (queue_q[i].w0 == swap_w0_q);
    end
  end

  // Cut arithmetic
  // The newest triggered line and its w0 only change at a tick, and the ingest holds period_i
  // through the sample period, so the cut is worked out in phase 0 and registered for the tick.
  always_comb begin
    since_trigger = period_i - cut_w0_q;
    cut_limit     = (LenW + 2)'(cut_length_q) + (LenW + 2)'(GAP);
    cut_d.early   = (LenW + 2)'(since_trigger) < cut_limit;
    cut_d.empty   = since_trigger <= WidxW'(GAP);
    cut_d.length  = LenW'(since_trigger - WidxW'(GAP));
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      period_q          <= '0;
      swap_w0_q         <= -SwapLead;
      swap_ready_q      <= '0;
      cut_w0_q          <= '0;
      cut_length_q      <= '0;
      cut_skip_q        <= 1'b0;
      tick_q            <= 1'b0;
      cut_q             <= '0;
      queue_q           <= '{default: '0};
      head_q            <= '0;
      tail_q            <= '0;
      swap_ptr_q        <= '0;
      fetch_ptr_q       <= '0;
      last_trig_valid_q <= 1'b0;
      last_trig_ptr_q   <= '0;
    end else begin
      period_q          <= period_i;
      swap_w0_q         <= swap_w0_d;
      swap_ready_q      <= swap_ready_d;
      if (phase_i && trig_event) begin
        cut_w0_q     <= period_q;
        cut_length_q <= new_entry.cfg.length;
        cut_skip_q   <= trig_skip;
      end
      cut_q             <= cut_d;
      tick_q            <= !phase_i;
      queue_q           <= queue_d;
      head_q            <= head_d;
      tail_q            <= tail_d;
      swap_ptr_q        <= swap_ptr_d;
      fetch_ptr_q       <= fetch_ptr_d;
      last_trig_valid_q <= last_trig_valid_d;
      last_trig_ptr_q   <= last_trig_ptr_d;
    end
  end

  nbf_line_trigger #(
      .GAP    (GAP),
      .MAX_LEN(MAX_LEN)
  ) u_trigger (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .enable_i           (enable_i),
      .commit_i           (commit_i),
      .stop_i             (stop_i),
      .frame_i            (frame_i),
      .watchdog_i         (watchdog_i),
      .locked_i           (locked_i),
      .phase_i            (phase_i),
      .period_i           (period_i),
      .trig_i             (trig_i),
      .trig_skip_i        (trig_skip_i),
      .retire_room_i      (retire_room),
      .table_take_i       (table_take || fetch_take),
      .frame_active_o     (frame_active),
      .frame_active_next_o(frame_active_next),
      .frame_cfg_o        (frame_cfg),
      .frame_cfg_next_o   (frame_cfg_next),
      .table_addr_o       (table_addr),
      .table_addr_next_o  (table_addr_next),
      .table_addr_step_o  (table_addr_step),
      .table_step_o       (table_step),
      .trig_event_o       (trig_event),
      .trig_skip_o        (trig_skip),
      .retire_event_o     (retire_event),
      .next_line_o        (next_line)
  );

  nbf_line_fetch #(
      .LAG(LAG),
      .GAP(GAP)
  ) u_fetch (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .commit_i           (commit_i),
      .stop_i             (stop_i),
      .phase_i            (phase_i),
      .frame_active_i     (frame_active),
      .frame_active_next_i(frame_active_next),
      .frame_cfg_i        (frame_cfg),
      .frame_cfg_next_i   (frame_cfg_next),
      .table_addr_i       (table_addr),
      .table_addr_next_i  (table_addr_next),
      .table_addr_step_i  (table_addr_step),
      .table_step_i       (table_step),
      .next_line_i        (next_line),
      .queued_i           (fetch_ptr_q != tail_q),
      .queued_open_i      (queue_q[fetch_idx].table_open),
      .queued_line_i      (queue_q[fetch_idx].line_no),
      .queued_cfg_i       (queue_q[fetch_idx].cfg),
      .queued_addr_i      (queue_q[fetch_idx].addr),
      .activate_i         (lt_o.activate),
      .swap_i             (swap_due),
      .swap_line_i        (swap_line),
      .fetch_at_swap_i    (fetch_ptr_q == swap_ptr_q),
      .trig_i             (trig_event),
      .line_cut_i         (line_cut),
      .cut_length_i       (cut_q.length),
      .line_empty_i       (line_empty),
      .empty_line_i       (cut_line),
      .fetch_at_cut_i     (fetch_ptr_q == last_trig_ptr_q),
      .retire_i           (retire_event),
      .retire_at_tail_i   (retire_fetch_ptr == tail_q),
      .tf_hdr_seen_i      (tf_hdr_seen_i),
      .tf_remaining_i     (tf_remaining_i),
      .tf_result_valid_i  (tf_result_valid_i),
      .tf_result_i        (tf_result_i),
      .result_match_o     (result_match),
      .swap_good_o        (swap_good),
      .push_open_o        (fetch_push_open),
      .pend_head_o        (pend_head),
      .table_take_o       (fetch_take),
      .running_o          (fetch_running),
      .tf_start_o         (tf_start_o),
      .tf_addr_o          (tf_addr_o),
      .tf_cfg_o           (tf_cfg_o),
      .tf_tag_o           (tf_tag_o),
      .tf_cancel_o        (tf_cancel_o)
  );

  // The records take the head entry in phase 0, when the shared port serves it
  assign head_ready = (head_q != tail_q) && !tick_q && near_done;

  always_comb begin
    head_missing_flags              = '0;
    head_missing_flags.table_crc    = near_status.missing_errors.crc;
    head_missing_flags.table_axi    = near_status.missing_errors.axi;
    head_missing_flags.table_format = near_status.missing_errors.format;
  end

  nbf_line_records #(
      .RepW(RepW)
  ) u_records (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .phase_i             (phase_i),
      .head_ready_i        (head_ready),
      .head_line_i         (near_line),
      .head_flags_i        (near_status.flags),
      .head_missing_i      (near_status.missing_run),
      .head_missing_flags_i(head_missing_flags),
      .head_empty_i        (near_status.empty_run),
      .head_empty_skipped_i(near_status.empty_skipped),
      .queue_empty_i       (head_q == tail_q),
      .next_line_i         (next_line),
      .pop_o               (head_pop),
      .rec_valid_o         (stage_valid),
      .rec_o               (stage_rec)
  );

  nbf_line_timing #(
      .NCH    (NCH),
      .SlotW  (QueueIdxW),
      .LAG    (LAG),
      .GAP    (GAP),
      .MAX_LEN(MAX_LEN)
  ) u_timing (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .phase_i             (phase_i),
      .out_shift_i         (out_shift_i),
      .clamp_i             (clamp_i),
      .excluded_i          (excluded_i),
      .swap_i              (swap_due),
      .swap_good_i         (swap_good),
      .swap_slot_i         (swap_idx),
      .swap_line_i         (swap_line),
      .swap_w0_i           (swap_w0),
      .swap_cfg_i          (swap_cfg),
      .run_slot_o          (run_slot),
      .run_length_i        (swap_cfg.length),
      .rec_valid_i         (stage_valid),
      .rec_i               (stage_rec),
      .lt_o                (lt_o),
      .act_cfg_o           (act_cfg_o),
      .tok_o               (tok_o),
      .health_swap_o       (health_swap_o),
      .tf_activate_o       (tf_activate_o),
      .mask_sat_i          (mask_sat_i),
      .mask_stuck_i        (mask_stuck_i),
      .mask_mis_i          (mask_mis_i),
      .mask_query_o        (mask_query_o),
      .mask_age_o          (mask_age_o),
      .done_o              (window_done),
      .done_slot_o         (window_slot),
      .done_valid_line_o   (window_valid_line),
      .done_clamped_o      (window_clamped),
      .done_channel_sat_o  (window_channel_sat),
      .done_channel_fault_o(window_channel_fault),
      .last_valid_o        (last_valid_o),
      .last_sat_o          (last_sat_o),
      .last_stuck_o        (last_stuck_o),
      .last_mis_o          (last_mis_o),
      .last_excl_o         (last_excl_o),
      .busy_o              (timing_busy)
  );

  assign frame_active_o = frame_active;
  assign next_line_o = next_line;
  assign busy_o = (head_q != tail_q) || stage_valid || fetch_running || tf_busy_i || timing_busy;

`ifndef SYNTHESIS
  // Bookkeeping for the swap order check
  // Any number of empty or retired lines can lie between two swaps, so the difference of two
  // swapping line numbers does not give their order. We count how far the last swapped line lies
  // behind the next line number, saturating, and a later swap must be closer. A swapping line is
  // at most LAG - GAP numbers behind, because a tick takes one number at most.
  logic [LineW-1:0] swap_behind_q;
  logic swap_seen_q;
  logic [LineW-1:0] swap_age;
  logic line_taken;
  assign swap_age   = next_line - swap_line;
  assign line_taken = trig_event || retire_event;
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      swap_behind_q <= '0;
      swap_seen_q   <= 1'b0;
    end else if (phase_i && swap_due) begin
      swap_behind_q <= swap_age + LineW'(line_taken);
      swap_seen_q   <= 1'b1;
    end else if (line_taken && (swap_behind_q != '1)) begin
      swap_behind_q <= swap_behind_q + 1'b1;
    end
  end

  `NBF_ASSERT(SwapsInOrder,
              !(phase_i && swap_due) ||
              ((swap_age != '0) && (swap_age <= LineW'(LAG - GAP)) &&
               (!swap_seen_q || (swap_age < swap_behind_q))))
  `NBF_ASSERT(SwapOnTime, !(phase_i && swap_due) || ((period_i - swap_w0) == SwapLead))
`endif

  `NBF_ASSERT(PeriodHeldAtTick, !(phase_i && locked_i) || (period_q == period_i))
  `NBF_ASSERT(SwapW0Current, !locked_i || (swap_w0_q == period_i - SwapLead))
  `NBF_ASSERT(SwapReadyAtTick,
              !(phase_i && (swap_ptr_q != tail_q)) ||
              (swap_ready_q[swap_idx] == (swap_pending && ((period_q - queue_q[swap_idx].w0) >= SwapLead))))
  `NBF_ASSERT(CutCopyMatches,
              !last_trig_valid_q ||
              ((cut_w0_q == queue_q[cut_idx].w0) && (cut_length_q == queue_q[cut_idx].cfg.length) &&
               (cut_skip_q == queue_q[cut_idx].status.flags.tx_skipped)))
  `NBF_ASSERT(CutHeldAtTick, !(phase_i && locked_i && last_trig_valid_q) || (cut_q == cut_d))
  `NBF_ASSERT(QueueNoOverflow, queue_count <= QueuePtrW'(QUEUE_DEPTH))
  `NBF_ASSERT(QueueWithinBound, queue_count <= QueuePtrW'(QueueBound))
  `NBF_ASSERT(SwapPtrInQueue, (swap_ptr_q - head_q) <= queue_count)
  `NBF_ASSERT(FetchPtrInQueue, (fetch_ptr_q - head_q) <= queue_count)

`ifndef SYNTHESIS
  // Each queued line leaves as its record by w0 + L + LAG + 2, and the second record of a
  // split entry one period later. A retired entry has no w0 and leaves in the next period.
  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_line_age
    logic queued;
    logic [WidxW:0] age;
    logic [WidxW:0] age_limit;
    assign queued = {1'b0, queue_idx_t'(QueueIdxW'(i) - head_idx)} < queue_count;
    assign age = {1'b0, period_i - queue_q[i].w0};
    assign age_limit = (WidxW + 1)'(LAG + 2) + (WidxW + 1)'(queue_q[i].cfg.length) +
                       (WidxW + 1)'(u_records.split_q && (queue_idx_t'(i) == head_idx));
    `NBF_ASSERT(LineRecordInTime,
                (queued && !queue_q[i].status.flags.missing_trigger) |-> (age <= age_limit))
  end
`endif

  `NBF_ASSERT(
      RunErrorsNeedRun,
      (head_q == tail_q) || !queue_q[head_idx].done || (queue_q[head_idx].status.missing_run != '0) || (queue_q[head_idx].status.missing_errors == '0))
  `NBF_ASSERT(EmptySkipNeedsRun,
              (head_q == tail_q) || !queue_q[head_idx].done || (queue_q[head_idx].status.empty_run != '0) || !queue_q[head_idx].status.empty_skipped)
  `NBF_ASSERT(LastTriggerAtTail, !last_trig_valid_q || (last_trig_ptr_q == tail_q - 1'b1))
  `NBF_ASSERT(PhaseCopyMatches, (head_q == tail_q) || (tick_q == phase_i))
  `NBF_ASSERT(TailRunsEmptyFree,
              (queue_count == '0) || (queue_q[tail_last_idx].status.empty_run == '0))

endmodule
