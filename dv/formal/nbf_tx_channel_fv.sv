// Proof harness of nbf_tx_channel: output interlock and no drive outside an event
module nbf_tx_channel_fv
  import nbf_tx_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           cut_i,
    input logic                           start_i,
    input tx_element_t                    element_i,
    input tx_step_t    [     TxSteps-1:0] wave_i,
    input logic        [  TxStepIdxW-1:0] last_step_i,
    input logic                           abort_i,
    input logic        [    TxClampW-1:0] abort_clamp_i
);

  localparam int unsigned SinceW = TxDelayW + 1;
  localparam int unsigned SumW = SinceW + 1;
  localparam int unsigned AbortW = TxClampW + 1;

  logic pos;
  logic neg;
  logic clamp;
  logic clamp_pending;
  logic busy_next;
  logic pulser_rst_ni;

  nbf_tx_channel u_channel (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pulser_rst_ni  (pulser_rst_ni),
      .start_i        (start_i),
      .element_i      (element_i),
      .wave_i         (wave_i),
      .last_step_i    (last_step_i),
      .abort_i        (abort_i),
      .abort_clamp_i  (abort_clamp_i),
      .tx_pos_o       (pos),
      .tx_neg_o       (neg),
      .tx_clamp_o     (clamp),
      .clamp_pending_o(clamp_pending),
      .busy_next_o    (busy_next)
  );

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // The pulser flops are cleared whenever the channel is, and also from any cycle before it,
  // as a fall of rst_ni of the top does. Once cleared they leave reset only with the channel.
  logic cut_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_q <= 1'b0;
    end else if (cut_i) begin
      cut_q <= 1'b1;
    end
  end

  assign pulser_rst_ni = rst_ni && !cut_i && !cut_q;

  // Input history since the last start
  // An abort wins over a start in the same cycle, and only the first abort after a
  // start times the clamp.
  logic armed_q;
  logic aborted_q;
  logic [TxDelayW-1:0] start_delay_q;
  logic [SinceW-1:0] since_start_q;
  logic [AbortW-1:0] since_abort_q;
  logic [TxClampW-1:0] clamp_limit_q;
  logic pos_q;
  logic neg_q;
  logic clamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q       <= 1'b0;
      aborted_q     <= 1'b0;
      start_delay_q <= '0;
      since_start_q <= '0;
      since_abort_q <= '0;
      clamp_limit_q <= '0;
      pos_q         <= 1'b0;
      neg_q         <= 1'b0;
      clamp_q       <= 1'b0;
    end else begin
      if (since_start_q != '1) begin
        since_start_q <= since_start_q + 1'b1;
      end
      if (since_abort_q != '1) begin
        since_abort_q <= since_abort_q + 1'b1;
      end
      if (abort_i) begin
        aborted_q <= 1'b1;
        if (!aborted_q) begin
          since_abort_q <= '0;
          clamp_limit_q <= abort_clamp_i;
        end
      end else if (start_i) begin
        armed_q       <= element_i.enable;
        aborted_q     <= 1'b0;
        start_delay_q <= element_i.delay;
        since_start_q <= '0;
      end
      pos_q   <= pos;
      neg_q   <= neg;
      clamp_q <= clamp;
    end
  end

  logic drive;
  logic [SumW-1:0] level_from;

  assign drive = pos || neg || clamp;
  assign level_from = SumW'(start_delay_q) + SumW'(TxFireLatency - 1);

  // Interlock and drive window
  always_comb begin
    if (rst_ni && started_q) begin
      assert (!(pos && neg) && !(pos && clamp) && !(neg && clamp));
      assert (!(pos_q && neg));
      assert (!(neg_q && pos));
      assert (armed_q || !drive);
      assert (!aborted_q || (!pos && !neg));
      assert (!aborted_q || (since_abort_q < AbortW'(clamp_limit_q)) || !drive);
      assert (!aborted_q || (since_abort_q == '0) || clamp_q || !clamp);
      assert (!armed_q || aborted_q || (SumW'(since_start_q) >= level_from) || !drive);
    end
  end

  // Channel state against the input history, for the induction
  always_comb begin
    if (rst_ni && started_q) begin
      assert (wave_out_or_clamp() || !drive);
      assert (!u_channel.abort_clamp_q || ((clamp || !pulser_rst_ni) && !pos && !neg));
      assert (armed_q || !(u_channel.delay_on_q || u_channel.play_q || u_channel.level_on_q ||
                           u_channel.wave_out_q || u_channel.abort_clamp_q));
      assert (!aborted_q || !(u_channel.delay_on_q || u_channel.play_q || u_channel.level_on_q ||
                              u_channel.wave_out_q));
      assert (aborted_q || !u_channel.abort_clamp_q);
      assert (!u_channel.abort_clamp_q || (since_abort_q < AbortW'(clamp_limit_q)));
      assert (!aborted_q || !u_channel.abort_clamp_q ||
              (since_abort_q + AbortW'(u_channel.clamp_left_q) + 1'b1 == AbortW'(clamp_limit_q)));
      assert (!u_channel.delay_on_q ||
              (SumW'(since_start_q) + SumW'(u_channel.delay_q) == SumW'(start_delay_q)));
      assert (!u_channel.play_q || (SumW'(since_start_q) >= SumW'(start_delay_q) + 1'b1));
      assert (!u_channel.level_on_q || (SumW'(since_start_q) >= SumW'(start_delay_q) + 2'd2));
      assert (!u_channel.wave_out_q || (SumW'(since_start_q) >= level_from));
    end
  end

  function automatic logic wave_out_or_clamp();
    return u_channel.wave_out_q || u_channel.abort_clamp_q;
  endfunction

endmodule
