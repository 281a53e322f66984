// End-of-line records from the head of the line queue
//
// An entry stands for its own line, then a run of retired lines and then a run
// of empty lines. Once the head entry is done we send it in phase 0 as one
// record, or as two when it has both runs, because a record carries one set of
// repeat flags. The lines of the empty run share one TX_SKIPPED. The record is
// held for the token that line timing loads at the tick.
module nbf_line_records
  import nbf_pkg::*;
#(
    parameter int unsigned RepW = 15
) (
    input  logic                    clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion macro samples the reset synchronously in disable iff
    input  logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                    phase_i,
    input  logic                    head_ready_i,
    input  logic        [LineW-1:0] head_line_i,
    input  line_flags_t             head_flags_i,
    input  logic        [ RepW-1:0] head_missing_i,
    input  line_flags_t             head_missing_flags_i,
    input  logic        [ RepW-1:0] head_empty_i,
    input  logic                    head_empty_skipped_i,
    input  logic                    queue_empty_i,
    input  logic        [LineW-1:0] next_line_i,
    output logic                    pop_o,
    output logic                    rec_valid_o,
    output status_rec_t             rec_o
);

  `include "nbf_assert.svh"

  logic split_q, split_d;
  logic stage_valid_q, stage_valid_d;
  status_rec_t stage_rec_q, stage_rec_d;
  line_flags_t empty_flags;

  always_comb begin
    empty_flags            = '0;
    empty_flags.aborted    = 1'b1;
    empty_flags.empty      = 1'b1;
    empty_flags.tx_skipped = head_empty_skipped_i;
  end

  always_comb begin
    split_d       = split_q;
    stage_valid_d = stage_valid_q;
    stage_rec_d   = stage_rec_q;
    pop_o         = 1'b0;

    if (phase_i) begin
      stage_valid_d = 1'b0;
    end else if (head_ready_i) begin
      stage_valid_d = 1'b1;
      stage_rec_d   = '0;
      if (!split_q) begin
        // Own line with the retired run, or with the empty run when nothing was retired
        stage_rec_d.line_no = head_line_i;
        stage_rec_d.flags   = head_flags_i;
        if (head_missing_i != '0) begin
          stage_rec_d.rep_count = LineW'(head_missing_i);
          stage_rec_d.rep_flags = head_missing_flags_i;
          stage_rec_d.rep_flags.missing_trigger = 1'b1;
        end else if (head_empty_i != '0) begin
          stage_rec_d.rep_count = LineW'(head_empty_i);
          stage_rec_d.rep_flags = empty_flags;
        end
        split_d = (head_missing_i != '0) && (head_empty_i != '0);
        pop_o   = !split_d;
      end else begin
        // Empty run after the retired run
        stage_rec_d.line_no   = head_line_i + LineW'(head_missing_i) + 1'b1;
        stage_rec_d.flags     = empty_flags;
        stage_rec_d.rep_count = LineW'(head_empty_i - 1'b1);
        if (head_empty_i != RepW'(1)) begin
          stage_rec_d.rep_flags = empty_flags;
        end
        split_d = 1'b0;
        pop_o   = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_q       <= 1'b0;
      stage_valid_q <= 1'b0;
      stage_rec_q   <= '0;
    end else begin
      split_q       <= split_d;
      stage_valid_q <= stage_valid_d;
      stage_rec_q   <= stage_rec_d;
    end
  end

  assign rec_valid_o = stage_valid_q;
  assign rec_o       = stage_rec_q;

`ifndef SYNTHESIS
  // Every line number leaves in exactly one record, in order
  logic [LineW-1:0] rec_expect_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_expect_q <= '0;
    end else if (phase_i && stage_valid_q) begin
      rec_expect_q <= rec_expect_q + stage_rec_q.rep_count + 1'b1;
    end
  end

  `NBF_ASSERT(RecordInOrder, !(phase_i && stage_valid_q) || (stage_rec_q.line_no == rec_expect_q))
  `NBF_ASSERT(EveryLineRecorded,
              !(queue_empty_i && !stage_valid_q) || (rec_expect_q == next_line_i))
`endif

  `NBF_ASSERT(StageConsumed, !(!phase_i && stage_valid_q))
  // Line control shows the head entry in phase 0 only
  `NBF_ASSERT(SplitHasRuns, !split_q || phase_i || ((head_missing_i != '0) && (head_empty_i != '0)))
  `NBF_ASSERT(SplitHeadWaits, !split_q || phase_i || head_ready_i)

endmodule
