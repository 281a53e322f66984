// Line timing broadcast and tokens
//
// At every tick we load the timing of the next sample period: the swap that
// line control has decided, the start after an activation, and the compute
// index of the running line counted from its swap. The token carries the same
// compute index plus the record handed over by the queue. Window closes go to
// the window unit at the tick where they happen, and its answer is passed back
// to the queue.
module nbf_line_timing
  import nbf_pkg::*;
#(
    parameter int unsigned NCH     = 64,
    parameter int unsigned SlotW   = 5,
    parameter int unsigned LAG     = Lag,
    parameter int unsigned GAP     = Gap,
    parameter int unsigned MAX_LEN = MaxLen
) (
    input  logic                      clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion macro samples the reset synchronously in disable iff
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                      phase_i,
    input  logic         [ShiftW-1:0] out_shift_i,
    input  logic                      clamp_i,
    input  logic         [   NCH-1:0] excluded_i,
    input  logic                      swap_i,
    input  logic                      swap_good_i,
    input  logic         [ SlotW-1:0] swap_slot_i,
    input  logic         [ LineW-1:0] swap_line_i,
    input  logic         [ WidxW-1:0] swap_w0_i,
    input  line_cfg_t                 swap_cfg_i,
    output logic         [ SlotW-1:0] run_slot_o,
    input  logic         [  LenW-1:0] run_length_i,
    input  logic                      rec_valid_i,
    input  status_rec_t               rec_i,
    output line_timing_t              lt_o,
    output line_cfg_t                 act_cfg_o,
    output token_t                    tok_o,
    output logic                      health_swap_o,
    output logic                      tf_activate_o,
    input  logic         [   NCH-1:0] mask_sat_i,
    input  logic         [   NCH-1:0] mask_stuck_i,
    input  logic         [   NCH-1:0] mask_mis_i,
    output logic                      mask_query_o,
    output logic         [  AgeW-1:0] mask_age_o,
    output logic                      done_o,
    output logic         [ SlotW-1:0] done_slot_o,
    output logic                      done_valid_line_o,
    output logic                      done_clamped_o,
    output logic                      done_channel_sat_o,
    output logic                      done_channel_fault_o,
    output logic                      last_valid_o,
    output logic         [   NCH-1:0] last_sat_o,
    output logic         [   NCH-1:0] last_stuck_o,
    output logic         [   NCH-1:0] last_mis_o,
    output logic         [   NCH-1:0] last_excl_o,
    output logic                      busy_o
);

  `include "nbf_assert.svh"

  localparam int unsigned RunW = LenW + 1;
  localparam int unsigned DrainW = 6;
  localparam logic [AgeW-1:0] InvalidAge = AgeW'(LAG - GAP);

  line_timing_t lt_q, lt_d;
  logic [SlotW-1:0] swap_slot_q, swap_slot_d;
  line_cfg_t swap_cfg_q, swap_cfg_d;
  line_cfg_t act_cfg_q, act_cfg_d;
  logic run_valid_q, run_valid_d;
  logic [SlotW-1:0] run_slot_q, run_slot_d;
  logic [RunW-1:0] run_count_q, run_count_d;
  logic [ShiftW-1:0] run_shift_q, run_shift_d;
  logic run_clamp_q, run_clamp_d;
  logic [NCH-1:0] run_excl_q, run_excl_d;
  logic health_swap_q, health_swap_d;
  logic tf_activate_q, tf_activate_d;
  token_t tok_q, tok_d;
  logic [DrainW-1:0] drain_q, drain_d;
  logic [RunW-1:0] run_index;
  logic compute_next;

  // Window close of this tick
  logic close;
  logic close_valid_line;
  logic [SlotW-1:0] close_slot;
  logic [AgeW-1:0] close_age;
  logic [5:0] close_first;
  logic [6:0] close_width;
  logic close_clamped;

  always_comb begin
    lt_d             = lt_q;
    swap_slot_d      = swap_slot_q;
    swap_cfg_d       = swap_cfg_q;
    act_cfg_d        = act_cfg_q;
    run_valid_d      = run_valid_q;
    run_slot_d       = run_slot_q;
    run_count_d      = run_count_q;
    run_shift_d      = run_shift_q;
    run_clamp_d      = run_clamp_q;
    run_excl_d       = run_excl_q;
    health_swap_d    = 1'b0;
    tf_activate_d    = 1'b0;
    tok_d            = tok_q;
    drain_d          = (drain_q != '0) ? drain_q - 1'b1 : '0;
    close            = 1'b0;
    close_valid_line = 1'b0;
    close_slot       = '0;
    close_age        = '0;
    close_first      = '0;
    close_width      = '0;
    close_clamped    = 1'b0;
    run_index        = '0;
    compute_next     = 1'b0;

    // Clamps and exclusions of the running line
    // The update loaded at the tick of the last compute period is past the line, so its clamp is ignored.
    if (run_valid_q && clamp_i && !(phase_i && lt_q.compute && lt_q.last)) begin
      run_clamp_d = 1'b1;
    end
    if (!phase_i && lt_q.start) begin
      run_excl_d = excluded_i;
    end

    // Pulses in the tick of the swap period
    if (!phase_i) begin
      health_swap_d = lt_q.swap;
      tf_activate_d = lt_q.activate;
    end

    if (phase_i) begin
      // Line number and w0 change only at a swap, so they hold through the line
      lt_d         = '0;
      lt_d.w0      = lt_q.w0;
      lt_d.line_no = lt_q.line_no;
      tok_d        = '0;

      // Activation at the end of the swap period
      if (lt_q.activate) begin
        act_cfg_d   = swap_cfg_q;
        run_valid_d = 1'b1;
        run_slot_d  = swap_slot_q;
        run_shift_d = out_shift_i;
        run_clamp_d = 1'b0;
      end

      // Window of an invalid line ends at its swap
      if (lt_q.swap && !lt_q.activate) begin
        close       = 1'b1;
        close_slot  = swap_slot_q;
        close_age   = InvalidAge;
        close_first = swap_cfg_q.first;
        close_width = swap_cfg_q.width;
      end

      // Window of a valid line ends at its last compute
      if (lt_q.compute && lt_q.last) begin
        run_valid_d      = 1'b0;
        close            = 1'b1;
        close_valid_line = 1'b1;
        close_slot       = run_slot_q;
        close_age        = AgeW'(LAG) + AgeW'(lt_q.n);
        close_first      = act_cfg_q.first;
        close_width      = act_cfg_q.width;
        close_clamped    = run_clamp_q;
      end

      // Swap decided by the queue
      if (swap_i) begin
        swap_slot_d   = swap_slot_i;
        swap_cfg_d    = swap_cfg_i;
        lt_d.swap     = 1'b1;
        lt_d.activate = swap_good_i;
        lt_d.w0       = swap_w0_i;
        lt_d.line_no  = swap_line_i;
      end

      // Running line, counted in periods from its swap
      if (lt_q.activate) begin
        run_count_d = RunW'(1);
      end else if (run_valid_q) begin
        run_count_d = run_count_q + 1'b1;
      end
      run_index = run_count_d - RunW'(GAP);
      compute_next = run_valid_d && !lt_q.activate && (run_count_d >= RunW'(GAP)) &&
                     (run_index < RunW'(run_length_i));
      lt_d.start = lt_q.activate;
      if (compute_next) begin
        lt_d.compute = 1'b1;
        lt_d.n       = IdxW'(run_index);
        lt_d.first   = (run_index == '0);
        lt_d.last    = (run_index == RunW'(run_length_i) - 1'b1);
      end

      // Token for the next period
      tok_d.data_valid = compute_next;
      tok_d.last       = lt_d.last;
      tok_d.n          = lt_d.n;
      tok_d.line_no    = compute_next ? lt_d.line_no : '0;
      tok_d.beams_log2 = act_cfg_d.beams_log2;
      tok_d.out_shift  = run_shift_d;
      tok_d.rec_valid  = rec_valid_i;
      tok_d.rec        = rec_valid_i ? rec_i : '0;

      // Tokens in flight keep the block busy until the datapath has passed them on
      if (tok_d.data_valid || tok_d.rec_valid) begin
        drain_d = '1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lt_q          <= '0;
      swap_slot_q   <= '0;
      swap_cfg_q    <= '0;
      act_cfg_q     <= '0;
      run_valid_q   <= 1'b0;
      run_slot_q    <= '0;
      run_count_q   <= '0;
      run_shift_q   <= '0;
      run_clamp_q   <= 1'b0;
      run_excl_q    <= '0;
      health_swap_q <= 1'b0;
      tf_activate_q <= 1'b0;
      tok_q         <= '0;
      drain_q       <= '0;
    end else begin
      lt_q          <= lt_d;
      swap_slot_q   <= swap_slot_d;
      swap_cfg_q    <= swap_cfg_d;
      act_cfg_q     <= act_cfg_d;
      run_valid_q   <= run_valid_d;
      run_slot_q    <= run_slot_d;
      run_count_q   <= run_count_d;
      run_shift_q   <= run_shift_d;
      run_clamp_q   <= run_clamp_d;
      run_excl_q    <= run_excl_d;
      health_swap_q <= health_swap_d;
      tf_activate_q <= tf_activate_d;
      tok_q         <= tok_d;
      drain_q       <= drain_d;
    end
  end

  nbf_line_window #(
      .NCH    (NCH),
      .SlotW  (SlotW),
      .LAG    (LAG),
      .MAX_LEN(MAX_LEN)
  ) u_window (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .phase_i             (phase_i),
      .close_i             (close),
      .close_valid_line_i  (close_valid_line),
      .close_slot_i        (close_slot),
      .close_age_i         (close_age),
      .close_first_i       (close_first),
      .close_width_i       (close_width),
      .close_clamped_i     (close_clamped),
      .close_excluded_i    (run_excl_q),
      .excluded_i          (excluded_i),
      .mask_sat_i          (mask_sat_i),
      .mask_stuck_i        (mask_stuck_i),
      .mask_mis_i          (mask_mis_i),
      .mask_query_o        (mask_query_o),
      .mask_age_o          (mask_age_o),
      .done_o              (done_o),
      .done_slot_o         (done_slot_o),
      .done_valid_line_o   (done_valid_line_o),
      .done_clamped_o      (done_clamped_o),
      .done_channel_sat_o  (done_channel_sat_o),
      .done_channel_fault_o(done_channel_fault_o),
      .last_valid_o        (last_valid_o),
      .last_sat_o          (last_sat_o),
      .last_stuck_o        (last_stuck_o),
      .last_mis_o          (last_mis_o),
      .last_excl_o         (last_excl_o)
  );

  assign run_slot_o    = run_slot_q;
  assign lt_o          = lt_q;
  assign act_cfg_o     = act_cfg_q;
  assign tok_o         = tok_q;
  assign health_swap_o = health_swap_q;
  assign tf_activate_o = tf_activate_q;
  assign busy_o        = run_valid_q || (drain_q != '0);

`ifndef SYNTHESIS
  logic [LineW-1:0] act_line_q;
  logic act_seen_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_line_q <= '0;
      act_seen_q <= 1'b0;
    end else if (phase_i && lt_d.activate) begin
      act_line_q <= lt_d.line_no;
      act_seen_q <= 1'b1;
    end
  end
  `NBF_ASSERT(ComputeAfterActivate, !lt_q.compute || (act_seen_q && (lt_q.line_no == act_line_q)))
`endif

  `NBF_ASSERT(SwapAtTick, !swap_i || phase_i)
  `NBF_ASSERT(SwapNotWithCompute, !(lt_q.swap && (lt_q.compute || lt_q.start)))
  `NBF_ASSERT(NoSwapWhileStarting, !(swap_i && lt_q.activate))
  // Line control reads the swapping line on the port of the running line at a swap
  `NBF_ASSERT(SwapEndsRun, !(phase_i && swap_i && run_valid_d))
  `NBF_ASSERT(OneCloseAtATime,
              !(phase_i && lt_q.swap && !lt_q.activate && lt_q.compute && lt_q.last))
  `NBF_ASSERT(RecordBeforeData,
              !(tok_q.rec_valid && tok_q.data_valid) || (tok_q.rec.line_no != tok_q.line_no))
  `NBF_ASSERT_KNOWN(LtKnown, lt_q)
  `NBF_ASSERT_KNOWN(TokKnown, tok_q)

endmodule
