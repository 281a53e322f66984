// Nagoya-BF lane reader
//
// Follows one lane through its channel's sample ring. At the start tick the
// lane takes the pair that holds its first tap, then reads pairs in order in
// its own read slots into a small lookahead FIFO, skipping a slot when the FIFO
// is full or the pair is not written yet. The four-sample tap window fills from
// the FIFO as soon as it has room and slides by the lane step at every compute
// tick, up to two samples per cycle.
module nbf_lane_reader
  import nbf_pkg::*;
#(
    parameter int unsigned LookaheadPairs = 4,
    localparam int unsigned PairIdxW = WidxW - 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Timing and delay
    input logic             phase_i,
    input logic             start_i,
    input logic             compute_i,
    input logic [WidxW-1:0] origin_i,
    input logic [ TauW-1:0] tau_i,
    input logic [StepW-1:0] step_i,

    // Ring access
    input  logic [ PairIdxW-1:0] written_i,
    input  logic                 slot_a_i,
    input  logic                 slot_b_i,
    output logic                 req_o,
    output logic [ PairIdxW-1:0] pair_o,
    input  logic [2*SampleW-1:0] rdata_a_i,
    input  logic [2*SampleW-1:0] rdata_b_i,

    // Tap window, tap 0 lowest
    output logic [NumTaps*SampleW-1:0] taps_o
);

  `include "nbf_assert.svh"

  localparam int unsigned PtrW = $clog2(LookaheadPairs);
  localparam int unsigned CountW = $clog2(LookaheadPairs + 1);
  localparam int unsigned NeedW = 3;
  localparam int unsigned AvailableW = CountW + 1;
  localparam int unsigned MaxTake = 2;

  typedef logic [SampleW-1:0] sample_t;
  typedef logic [2*SampleW-1:0] pair_t;

  // Control state
  logic                     running_q;
  logic    [  PairIdxW-1:0] pair_q;
  logic    [  PairIdxW-1:0] pair_d;
  logic                     half_q;
  logic                     half_d;
  logic    [     NeedW-1:0] deficit_q;
  logic    [     NeedW-1:0] deficit_d;
  logic    [      PtrW-1:0] head_q;
  logic    [      PtrW-1:0] head_d;
  logic    [      PtrW-1:0] tail_q;
  logic    [      PtrW-1:0] tail_d;
  logic    [    CountW-1:0] count_q;
  logic    [    CountW-1:0] count_d;
  logic                     fetch1_q;
  logic                     fetch1_port_q;
  logic                     fetch2_q;
  logic                     fetch2_port_q;

  // Datapath state
  pair_t                    fifo_q         [LookaheadPairs];
  sample_t                  window_q       [       NumTaps];
  sample_t                  window_d       [       NumTaps];

  // Decodes
  logic                     start_tick;
  logic                     compute_tick;
  logic    [     WidxW-1:0] start_position;
  logic    [  PairIdxW-1:0] lag_d;
  logic    [  PairIdxW-1:0] lag_q;
  logic                     restarted_q;
  logic    [  PairIdxW-1:0] pair_next;
  logic                     pair_ready;
  logic                     credit;
  logic    [     NeedW-1:0] need;
  logic    [AvailableW-1:0] available;
  logic    [AvailableW-1:0] usable;
  logic    [           1:0] take;
  logic                     pop;
  logic                     push;
  pair_t                    push_data;
  pair_t                    head_pair;
  sample_t                  sample0;
  sample_t                  sample1;

  assign start_tick = start_i & phase_i;
  assign compute_tick = compute_i & phase_i;
  assign start_position = origin_i + WidxW'(tau_i[TauW-1:PhaseW]);

  // Read issue
  // The lag behind the writes is registered to keep the subtractor out of the
  // slot path. It can be stale by the read issued in the last cycle and by
  // writes since, so a pair becomes readable at most one cycle late. The
  // cycle after a start has no valid lag and gives up its slot.
  assign lag_d = written_i - pair_q;
  assign pair_ready = ~restarted_q & ~lag_q[PairIdxW-1] & (lag_q > PairIdxW'(fetch1_q));
  assign credit     = (CountW + 1)'(count_q) + (CountW + 1)'(fetch1_q) + (CountW + 1)'(fetch2_q)
                      < (CountW + 1)'(LookaheadPairs);
  assign req_o = running_q & ~start_i & (slot_a_i | slot_b_i) & pair_ready & credit;
  assign pair_o = pair_q;

  // Read return, two cycles after the slot
  assign push = fetch2_q;
  assign push_data = fetch2_port_q ? rdata_b_i : rdata_a_i;

  // Window refill and slide
  assign need = deficit_q + (compute_tick ? NeedW'(step_i) : '0);
  // A start on an odd sample leaves half set before the first pair arrives
  assign available = count_q == '0 ? '0 : {count_q, 1'b0} - AvailableW'(half_q);

  assign usable = AvailableW'(need) < available ? AvailableW'(need) : available;
  assign take = usable < AvailableW'(MaxTake) ? 2'(usable) : 2'(MaxTake);

  assign head_pair = fifo_q[head_q];
  assign sample0 = half_q ? head_pair[SampleW+:SampleW] : head_pair[0+:SampleW];
  assign sample1 = half_q ? fifo_q[head_q+PtrW'(1)][0+:SampleW] : head_pair[SampleW+:SampleW];
  assign pop = (2'(half_q) + take) >= 2'(MaxTake);

  always_comb begin
    window_d = window_q;
    unique case (take)
      2'd1: begin
        for (int t = 0; t < NumTaps - 1; t++) begin
          window_d[t] = window_q[t+1];
        end
        window_d[NumTaps-1] = sample0;
      end
      2'd2: begin
        for (int t = 0; t < NumTaps - 2; t++) begin
          window_d[t] = window_q[t+2];
        end
        window_d[NumTaps-2] = sample0;
        window_d[NumTaps-1] = sample1;
      end
      default: ;
    endcase
  end

  // Next control state
  assign pair_next = pair_q + PairIdxW'(1);

  always_comb begin
    pair_d    = req_o ? pair_next : pair_q;
    half_d    = half_q ^ take[0];
    deficit_d = need - NeedW'(take);
    head_d    = head_q + PtrW'(pop);
    tail_d    = tail_q + PtrW'(push);
    count_d   = count_q + CountW'(push) - CountW'(pop);

    if (start_tick) begin
      pair_d    = start_position[WidxW-1:1];
      half_d    = start_position[0];
      deficit_d = NeedW'(NumTaps);
      head_d    = '0;
      tail_d    = '0;
      count_d   = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q     <= 1'b0;
      restarted_q   <= 1'b0;
      lag_q         <= '0;
      pair_q        <= '0;
      half_q        <= 1'b0;
      deficit_q     <= '0;
      head_q        <= '0;
      tail_q        <= '0;
      count_q       <= '0;
      fetch1_q      <= 1'b0;
      fetch1_port_q <= 1'b0;
      fetch2_q      <= 1'b0;
      fetch2_port_q <= 1'b0;
    end else begin
      running_q     <= running_q | start_tick;
      restarted_q   <= start_tick;
      lag_q         <= lag_d;
      pair_q        <= pair_d;
      half_q        <= half_d;
      deficit_q     <= deficit_d;
      head_q        <= head_d;
      tail_q        <= tail_d;
      count_q       <= count_d;
      fetch1_q      <= req_o;
      fetch1_port_q <= slot_b_i;
      fetch2_q      <= fetch1_q;
      fetch2_port_q <= fetch1_port_q;
    end
  end

  // Lookahead and window
  always_ff @(posedge clk_i) begin
    if (push) begin
      fifo_q[tail_q] <= push_data;
    end
    window_q <= window_d;
  end

  for (genvar t = 0; t < NumTaps; t++) begin : g_taps
    assign taps_o[t*SampleW+:SampleW] = window_q[t];
  end

  if (LookaheadPairs < 2 || (1 << PtrW) != LookaheadPairs) begin : g_bad_depth
    $fatal(1, "nbf_lane_reader: LookaheadPairs must be a power of two, at least 2");
  end

  // Window and lookahead invariants
  // The disable clause samples rst_ni, which lint reports as a mixed
  // synchronous and asynchronous use.
  /* verilator lint_off SYNCASYNCNET */
  `NBF_ASSERT(A_WindowFullAtCompute, compute_i |-> running_q && deficit_q == '0)
  `NBF_ASSERT(A_StepRange, compute_tick |-> step_i <= StepW'(MaxTake))
  `NBF_ASSERT(A_StartTauLegal, start_i |-> tau_i <= TauW'(TauMax))
  `NBF_ASSERT(A_StartNotCompute, !(start_i && compute_i))
  `NBF_ASSERT(A_FifoNoOverflow, push && !start_tick |-> count_q < CountW'(LookaheadPairs) || pop)
  `NBF_ASSERT(A_FifoCountBound, count_q <= CountW'(LookaheadPairs))
  `NBF_ASSERT(A_DeficitBound, deficit_q <= NeedW'(NumTaps))
  `NBF_ASSERT(A_NoReadInStart, start_i |-> !req_o)
  `NBF_ASSERT(A_TapsKnownAtCompute, compute_i |-> !$isunknown(taps_o))
  /* verilator lint_on SYNCASYNCNET */

endmodule
