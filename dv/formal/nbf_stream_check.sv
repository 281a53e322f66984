// Proof harness: every line of every record leaves the status queue and merge counter once, in order
module nbf_stream_check
  import nbf_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  rst_pre_ni,
    input logic                  tok_valid_i,
    input token_t                tok_i,
    input logic                  beat_valid_i,
    input logic   [OutDataW-1:0] beat_data_i,
    input logic                  beat_sat_i,
    input logic                  beat_noch_i,
    input logic                  tready_i
);

  localparam int unsigned QueueIdxW = $clog2(StatusQueueDepth);
  localparam logic [23:0] MergeLimit = 24'h80_0000;

  logic busy;
  logic tvalid;
  logic [OutDataW-1:0] tdata;
  logic [TuserW-1:0] tuser;
  logic tlast;

  nbf_stream_out u_stream (
      .clk_i          (clk_i),
      .rst_ni         (rst_pre_ni),
      .tok_valid_i    (tok_valid_i),
      .tok_i          (tok_i),
      .beat_valid_i   (beat_valid_i),
      .beat_data_i    (beat_data_i),
      .beat_sat_i     (beat_sat_i),
      .beat_noch_i    (beat_noch_i),
      .busy_o         (busy),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready_i),
      .m_axis_tdata_o (tdata),
      .m_axis_tuser_o (tuser),
      .m_axis_tlast_o (tlast)
  );

  // Next line expected in a record, and next line expected in an end-of-line beat
  logic started_q = 1'b0;
  logic [LineW-1:0] next_in_q;
  logic [LineW-1:0] next_out_q;
  logic rec_in;
  logic eol_push;
  logic [LineW-1:0] eol_line;

  assign rec_in   = tok_valid_i && tok_i.rec_valid;
  assign eol_push = u_stream.fifo_push && u_stream.fifo_in.eol;
  assign eol_line = u_stream.fifo_in.data[LineW-1:0];

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!rst_ni) begin
      next_in_q  <= '0;
      next_out_q <= '0;
    end else begin
      if (rec_in) begin
        next_in_q <= tok_i.rec.line_no + tok_i.rec.rep_count + 1'b1;
      end
      if (eol_push) begin
        next_out_q <= eol_line + 1'b1;
      end
    end
  end

  // Environment: reset first, records in line order as line control sends them, a beat with
  // every data token, and fewer than 2^23 lines waiting in the merge counter
  // The unit retimes its reset by one flop, so it takes rst_pre_ni one cycle ahead
  // and rst_ni is the reset inside it, from which the checks below start
  always_comb assume (rst_ni == u_stream.rst_n);

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    assume (beat_valid_i == (tok_valid_i && tok_i.data_valid));
    if (rec_in) begin
      assume (tok_i.rec.line_no == next_in_q);
    end
    assume (u_stream.merge_count_q < MergeLimit);
  end

  // Helper invariants: the queued records, the merge counter and the registered record cover
  // the waiting lines exactly, without gap or overlap, from the next end-of-line line to the
  // next record line
  logic [LineW-1:0] chain;
  logic chain_ok;
  logic [QueueIdxW-1:0] slot;
  status_rec_t entry;

  always_comb begin
    chain    = next_out_q;
    chain_ok = 1'b1;
    slot     = u_stream.u_status_queue.rd_ptr_q;
    entry    = '0;
    for (int i = 0; i < StatusQueueDepth; i++) begin
      if (i < int'(u_stream.u_status_queue.count_q)) begin
        entry = u_stream.u_status_queue.mem_q[slot];
        if (i == 0) begin
          chain_ok = chain_ok && (entry.line_no + u_stream.expand_q == chain) &&
                     (u_stream.expand_q <= entry.rep_count);
        end else begin
          chain_ok = chain_ok && (entry.line_no == chain);
        end
        chain = entry.line_no + entry.rep_count + 1'b1;
        slot  = slot + 1'b1;
      end
    end
    if (u_stream.merge_valid_q) begin
      chain_ok = chain_ok && (u_stream.merge_first_q == chain) && (u_stream.merge_count_q != '0);
      chain    = chain + LineW'(u_stream.merge_count_q);
    end
    if (u_stream.rec_in) begin
      chain_ok = chain_ok && (u_stream.tok_q.rec.line_no == chain);
      chain    = chain + u_stream.tok_q.rec.rep_count + 1'b1;
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      assert (u_stream.u_status_queue.count_q <= 4'(StatusQueueDepth));
      assert (u_stream.u_status_queue.wr_ptr_q ==
              QueueIdxW'(u_stream.u_status_queue.rd_ptr_q + u_stream.u_status_queue.count_q));
      assert ((u_stream.u_status_queue.count_q != '0) || (u_stream.expand_q == '0));
      assert (chain_ok);
      assert (chain == next_in_q);

      // Each end-of-line beat carries the next line number, so none is lost or sent twice
      if (eol_push) begin
        assert (eol_line == next_out_q);
      end
    end
  end

endmodule
