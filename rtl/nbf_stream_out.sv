// Output stream of data and end-of-line beats
//
// Data beats of the running line go straight into the 32-beat output FIFO, and
// every end-of-line record waits in the line status queue until the FIFO has a
// free cycle, where it expands into one beat per line it covers. When the queue
// is full, records are folded into a merge counter that re-enters the queue as
// one record once there is room. A data beat that cannot be placed is dropped
// with the rest of its line, so the ADC side never waits for the stream. Token
// and beat are registered on entry and handled one cycle later.
module nbf_stream_out
  import nbf_pkg::*;
(
    input  logic                  clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion macro samples the reset synchronously in disable iff
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                  tok_valid_i,
    input  token_t                tok_i,
    input  logic                  beat_valid_i,
    input  logic   [OutDataW-1:0] beat_data_i,
    input  logic                  beat_sat_i,
    input  logic                  beat_noch_i,
    output logic                  busy_o,
    output logic                  m_axis_tvalid_o,
    input  logic                  m_axis_tready_i,
    output logic   [OutDataW-1:0] m_axis_tdata_o,
    output logic   [  TuserW-1:0] m_axis_tuser_o,
    output logic                  m_axis_tlast_o
);

  // Reset, retimed at the entry of the unit
  logic rst_n;

  nbf_rst_retime u_rst_retime (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  `include "nbf_assert.svh"

  localparam int unsigned MergeW = 24;
  localparam int unsigned RepSpan = 1 << LineW;
  localparam int unsigned QueueCountW = $clog2(StatusQueueDepth + 1);
  localparam int unsigned FifoCountW = $clog2(OutFifoDepth + 1);

  typedef struct packed {
    logic eol;
    logic sat;
    logic noch;
    logic [OutDataW-1:0] data;
  } out_beat_t;

  // Input registers
  logic tok_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Compute index, beam count and shift are for the datapath
  token_t tok_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic beat_valid_q;
  logic [OutDataW-1:0] beat_data_q;
  logic beat_sat_q;
  logic beat_noch_q;

  // Running data line
  logic cur_valid_q, cur_valid_d;
  logic [LineW-1:0] cur_line_q, cur_line_d;
  logic cur_sat_q, cur_sat_d;
  logic cur_noch_q, cur_noch_d;
  logic cur_trunc_q, cur_trunc_d;
  logic [LenW-1:0] cur_delivered_q, cur_delivered_d;

  // Merge counter
  logic merge_valid_q, merge_valid_d;
  logic [LineW-1:0] merge_first_q, merge_first_d;
  logic [MergeW-1:0] merge_count_q, merge_count_d;
  line_flags_t merge_flags_q, merge_flags_d;

  // Head record expansion
  logic [LineW-1:0] expand_q, expand_d;

  // Line status queue
  logic queue_push;
  status_rec_t queue_in;
  logic queue_pop;
  status_rec_t queue_head;
  logic queue_full;
  logic queue_empty;
  logic [QueueCountW-1:0] queue_count;

  // Output FIFO
  logic fifo_push;
  out_beat_t fifo_in;
  logic fifo_pop;
  out_beat_t fifo_head;
  logic fifo_full;
  logic fifo_empty;
  logic [FifoCountW-1:0] fifo_count;

  // Record and beat of this cycle
  logic rec_in;
  logic data_in;
  status_rec_t rec_full;
  line_flags_t rec_span_flags;
  logic [MergeW-1:0] rec_span;
  logic own_line;
  logic records_waiting;
  logic data_accept;
  logic [MergeW-1:0] merge_chunk;

  // Status word of an end-of-line beat
  function automatic logic [OutDataW-1:0] status_word(
      input logic [LineW-1:0] line_no, input logic [LenW-1:0] delivered, input line_flags_t flags);
    logic [OutDataW-1:0] word;
    word = '0;
    word[15:0] = line_no;
    word[30:16] = delivered;
    word[47:32] = flags;
    return word;
  endfunction

  // Input registers
  // A third of the period is budgeted outside each port, and the record logic
  // in front of the FIFO write enable needs most of a period. We therefore
  // register the token and beat before any use, and everything below sees them
  // one cycle late.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      tok_valid_q  <= 1'b0;
      tok_q        <= '0;
      beat_valid_q <= 1'b0;
      beat_data_q  <= '0;
      beat_sat_q   <= 1'b0;
      beat_noch_q  <= 1'b0;
    end else begin
      tok_valid_q  <= tok_valid_i;
      beat_valid_q <= beat_valid_i;
      if (tok_valid_i) begin
        tok_q <= tok_i;
      end
      if (beat_valid_i) begin
        beat_data_q <= beat_data_i;
        beat_sat_q  <= beat_sat_i;
        beat_noch_q <= beat_noch_i;
      end
    end
  end

  assign rec_in  = tok_valid_q && tok_q.rec_valid;
  assign data_in = tok_valid_q && tok_q.data_valid;

  always_comb begin
    cur_valid_d        = cur_valid_q;
    cur_line_d         = cur_line_q;
    cur_sat_d          = cur_sat_q;
    cur_noch_d         = cur_noch_q;
    cur_trunc_d        = cur_trunc_q;
    cur_delivered_d    = cur_delivered_q;
    merge_valid_d      = merge_valid_q;
    merge_first_d      = merge_first_q;
    merge_count_d      = merge_count_q;
    merge_flags_d      = merge_flags_q;
    expand_d           = expand_q;
    queue_push         = 1'b0;
    queue_in           = '0;
    queue_pop          = 1'b0;
    fifo_push          = 1'b0;
    fifo_in            = '0;
    data_accept        = 1'b0;

    // Complete the record with the line's own beat flags
    own_line           = cur_valid_q && (cur_line_q == tok_q.rec.line_no);
    rec_full           = tok_q.rec;
    rec_full.delivered = '0;
    if (own_line) begin
      rec_full.flags.truncated = tok_q.rec.flags.truncated | cur_trunc_q;
      rec_full.flags.output_sat = tok_q.rec.flags.output_sat | cur_sat_q;
      rec_full.flags.no_channels = tok_q.rec.flags.no_channels | cur_noch_q;
      rec_full.delivered = cur_delivered_q;
    end
    rec_span = MergeW'(tok_q.rec.rep_count) + 1'b1;
    rec_span_flags = rec_full.flags;
    if (tok_q.rec.rep_count != '0) begin
      rec_span_flags = rec_span_flags | tok_q.rec.rep_flags;
    end

    // Record into the queue, or into the merge counter behind earlier merges
    if (rec_in) begin
      if (own_line) begin
        cur_valid_d = 1'b0;
      end
      if (!queue_full && !merge_valid_q) begin
        queue_push = 1'b1;
        queue_in   = rec_full;
      end else if (!merge_valid_q) begin
        merge_valid_d = 1'b1;
        merge_first_d = tok_q.rec.line_no;
        merge_count_d = rec_span;
        merge_flags_d = rec_span_flags;
      end else begin
        // Saturate, so a stall past the counter's range loses only the lines past it
        merge_count_d = (merge_count_q > ~rec_span) ? '1 : merge_count_q + rec_span;
        merge_flags_d = merge_flags_q | rec_span_flags;
      end
    end

    // Merge counter back into the queue, at most one full line-number span at a time
    merge_chunk = (merge_count_q > MergeW'(RepSpan)) ? MergeW'(RepSpan) : merge_count_q;
    if (merge_valid_q && !rec_in && !queue_full) begin
      queue_push         = 1'b1;
      queue_in.line_no   = merge_first_q;
      queue_in.flags     = merge_flags_q;
      queue_in.delivered = '0;
      queue_in.rep_count = LineW'(merge_chunk - 1'b1);
      queue_in.rep_flags = merge_flags_q;
      merge_first_d      = merge_first_q + LineW'(merge_chunk);
      merge_count_d      = merge_count_q - merge_chunk;
      merge_valid_d      = (merge_count_q != merge_chunk);
    end

    // Data beat of the running line
    records_waiting = !queue_empty || merge_valid_q || rec_in;
    if (data_in) begin
      if (!cur_valid_d || (cur_line_d != tok_q.line_no)) begin
        cur_valid_d     = 1'b1;
        cur_line_d      = tok_q.line_no;
        cur_sat_d       = 1'b0;
        cur_noch_d      = 1'b0;
        cur_trunc_d     = 1'b0;
        cur_delivered_d = '0;
      end
      cur_sat_d  = cur_sat_d | beat_sat_q;
      cur_noch_d = cur_noch_d | beat_noch_q;
      if (!fifo_full && !records_waiting && !cur_trunc_d) begin
        data_accept     = 1'b1;
        cur_delivered_d = cur_delivered_d + 1'b1;
      end else begin
        cur_trunc_d = 1'b1;
      end
    end

    // Output FIFO takes a data beat, or else one end-of-line beat of the head record
    if (data_accept) begin
      fifo_push    = 1'b1;
      fifo_in.sat  = beat_sat_q;
      fifo_in.noch = beat_noch_q;
      fifo_in.data = beat_data_q;
    end else if (!fifo_full && !queue_empty) begin
      fifo_push   = 1'b1;
      fifo_in.eol = 1'b1;
      if (expand_q == '0) begin
        fifo_in.data = status_word(queue_head.line_no, queue_head.delivered, queue_head.flags);
      end else begin
        fifo_in.data = status_word(queue_head.line_no + expand_q, '0, queue_head.rep_flags);
      end
      if (expand_q == queue_head.rep_count) begin
        queue_pop = 1'b1;
        expand_d  = '0;
      end else begin
        expand_d = expand_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q     <= 1'b0;
      cur_line_q      <= '0;
      cur_sat_q       <= 1'b0;
      cur_noch_q      <= 1'b0;
      cur_trunc_q     <= 1'b0;
      cur_delivered_q <= '0;
      merge_valid_q   <= 1'b0;
      merge_first_q   <= '0;
      merge_count_q   <= '0;
      merge_flags_q   <= '0;
      expand_q        <= '0;
    end else begin
      cur_valid_q     <= cur_valid_d;
      cur_line_q      <= cur_line_d;
      cur_sat_q       <= cur_sat_d;
      cur_noch_q      <= cur_noch_d;
      cur_trunc_q     <= cur_trunc_d;
      cur_delivered_q <= cur_delivered_d;
      merge_valid_q   <= merge_valid_d;
      merge_first_q   <= merge_first_d;
      merge_count_q   <= merge_count_d;
      merge_flags_q   <= merge_flags_d;
      expand_q        <= expand_d;
    end
  end

  nbf_fifo #(
      .WIDTH($bits(status_rec_t)),
      .DEPTH(StatusQueueDepth)
  ) u_status_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .push_i (queue_push),
      .data_i (queue_in),
      .pop_i  (queue_pop),
      .data_o (queue_head),
      .full_o (queue_full),
      .empty_o(queue_empty),
      .count_o(queue_count)
  );

  nbf_fifo #(
      .WIDTH($bits(out_beat_t)),
      .DEPTH(OutFifoDepth)
  ) u_out_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .push_i (fifo_push),
      .data_i (fifo_in),
      .pop_i  (fifo_pop),
      .data_o (fifo_head),
      .full_o (fifo_full),
      .empty_o(fifo_empty),
      .count_o(fifo_count)
  );

  // AXI4-Stream
  // The FIFO storage has no reset, so we hold TLAST and TUSER low while no
  // beat is offered. Otherwise they leave reset unknown.
  // Valid is gated with the reset flop of the unit, so that it falls on the clock
  // edge of the reset through a timed path rather than through the clear pins of
  // the FIFO counters, while the receiving block keeps running
  assign m_axis_tvalid_o = rst_n && !fifo_empty;
  assign m_axis_tdata_o  = fifo_head.data;
  assign m_axis_tlast_o  = m_axis_tvalid_o && fifo_head.eol;
  always_comb begin
    m_axis_tuser_o            = '0;
    m_axis_tuser_o[TuserEol]  = m_axis_tvalid_o && fifo_head.eol;
    m_axis_tuser_o[TuserSat]  = m_axis_tvalid_o && fifo_head.sat;
    m_axis_tuser_o[TuserNoch] = m_axis_tvalid_o && fifo_head.noch;
  end
  assign fifo_pop = m_axis_tvalid_o && m_axis_tready_i;

  // Tokens with neither data nor record come every period while ingest runs,
  // and busy keeps ingest running, so we count only tokens that carry something.
  assign busy_o = !fifo_empty || !queue_empty || merge_valid_q || cur_valid_q || rec_in || data_in;

`ifndef SYNTHESIS
  // End-of-line beats must enter the FIFO with consecutive line numbers
  logic [LineW-1:0] eol_expect_q;
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      eol_expect_q <= '0;
    end else if (fifo_push && fifo_in.eol) begin
      eol_expect_q <= fifo_in.data[LineW-1:0] + 1'b1;
    end
  end
  `NBF_ASSERT(EolInOrder, !(fifo_push && fifo_in.eol) || (fifo_in.data[LineW-1:0] == eol_expect_q))
`endif

  `NBF_ASSERT(AxisHoldValid, (m_axis_tvalid_o && !m_axis_tready_i) |=> m_axis_tvalid_o)
  `NBF_ASSERT(AxisHoldData, (m_axis_tvalid_o && !m_axis_tready_i) |=> ($stable(m_axis_tdata_o)
                            && $stable(m_axis_tuser_o) && $stable(m_axis_tlast_o)))
  `NBF_ASSERT(BeatWithToken, beat_valid_i == (tok_valid_i && tok_i.data_valid))
  `NBF_ASSERT(BeatRegWithToken, beat_valid_q == data_in)
  `NBF_ASSERT(QueueBound, queue_count <= QueueCountW'(StatusQueueDepth))
  `NBF_ASSERT(FifoBound, fifo_count <= FifoCountW'(OutFifoDepth))
  `NBF_ASSERT(ExpandInRecord, queue_empty || (expand_q <= queue_head.rep_count))
  `NBF_ASSERT(MergeCountFits, !(rec_in && merge_valid_q) || (merge_count_q <= ('1 - rec_span)))
  `NBF_ASSERT_KNOWN(TokValidKnown, tok_valid_i)
  `NBF_ASSERT_KNOWN(TvalidKnown, m_axis_tvalid_o)

endmodule
