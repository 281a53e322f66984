// Proof harness: the FIFO returns every pushed word once and in order
module nbf_fifo_check (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       push_i,
    input logic [3:0] data_i,
    input logic       pop_i,
    input logic [3:0] watch_i
);

  localparam int unsigned Width = 4;
  localparam int unsigned Depth = 4;
  localparam int unsigned CountW = 3;
  localparam int unsigned SeqW = 4;

  logic [Width-1:0] data;
  logic full;
  logic empty;
  logic [CountW-1:0] count;

  nbf_fifo #(
      .WIDTH(Width),
      .DEPTH(Depth)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .data_i (data_i),
      .pop_i  (pop_i),
      .data_o (data),
      .full_o (full),
      .empty_o(empty),
      .count_o(count)
  );

  // Harness state starts from reset, so it may use initial values
  logic started_q = 1'b0;
  logic [SeqW-1:0] watch_q;
  logic [SeqW-1:0] pushed_q;
  logic [SeqW-1:0] popped_q;
  logic [Width-1:0] watched_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    watch_q   <= watch_i;
    if (!rst_ni) begin
      pushed_q <= '0;
      popped_q <= '0;
    end else begin
      if (push_i) begin
        pushed_q <= pushed_q + 1'b1;
      end
      if (pop_i) begin
        popped_q <= popped_q + 1'b1;
      end
      if (push_i && (pushed_q == watch_i)) begin
        watched_q <= data_i;
      end
    end
  end

  // Environment: reset first, one watched sequence number, the handshake rules of the users
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (watch_i == watch_q);
    end
    assume (!(push_i && full));
    assume (!(pop_i && empty));
  end

  // Helper invariants for induction: pointers follow the sequence numbers, and the watched
  // word sits in its slot while it is in flight
  logic watch_inside;
  assign watch_inside = SeqW'(watch_i - popped_q) < SeqW'(pushed_q - popped_q);

  always_comb begin
    if (started_q && rst_ni) begin
      assert (u_fifo.wr_ptr_q == pushed_q[1:0]);
      assert (u_fifo.rd_ptr_q == popped_q[1:0]);
      if (watch_inside) begin
        assert (u_fifo.mem_q[watch_i[1:0]] == watched_q);
      end
    end
  end

  // Count matches the words in flight, and the watched word leaves unchanged
  always_comb begin
    if (started_q && rst_ni) begin
      assert (SeqW'(pushed_q - popped_q) == SeqW'(count));
      assert (count <= CountW'(Depth));
      if (pop_i && (popped_q == watch_i)) begin
        assert (data == watched_q);
      end
    end
  end

endmodule
