// Segment entries and boundary compare of one beam. We keep up to three
// entries ready or in flight and request the next one in the same phase 0 in
// which the head is used, so a run of consecutive boundaries never waits for
// the four-cycle read. The boundary of the head is compared in phase 1 against
// the index of the next compute, and the registered result drives the lane
// updates in the following phase 0.
module nbf_delay_beam
  import nbf_pkg::*;
#(
    parameter int unsigned NCH = 64
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 phase_i,
    input  logic                 activate_i,
    input  logic                 run_i,
    input  logic                 compute_i,
    input  logic                 last_i,
    input  logic [       BndW:0] target_i,
    input  logic [  SegCntW-1:0] seg_count_i,
    output logic                 seg_rd_o,
    output logic [  SegIdxW-1:0] seg_idx_o,
    input  logic                 seg_valid_i,
    input  logic [     BndW-1:0] seg_bnd_i,
    input  logic [CodeW*NCH-1:0] seg_codes_i,
    output logic                 update_o,
    output logic [CodeW*NCH-1:0] codes_o
);

  `include "nbf_assert.svh"

  localparam int unsigned Slots = 3;
  localparam int unsigned CountW = 2;
  localparam int unsigned Latency = 4;
  localparam int unsigned CodesW = CodeW * NCH;

  // Request and fill state
  logic [SegCntW-1:0] rd_idx_d;
  logic [SegCntW-1:0] rd_idx_q;
  logic [ CountW-1:0] held_d;
  logic [ CountW-1:0] held_q;
  logic [ CountW-1:0] ready_d;
  logic [ CountW-1:0] ready_q;
  logic [ CountW-1:0] fill;
  logic [Latency-1:0] pending_d;
  logic [Latency-1:0] pending_q;
  logic [Latency-1:0] stale_d;
  logic [Latency-1:0] stale_q;
  logic               more_d;
  logic               more_q;
  logic               consume;
  logic               request;
  logic               arrive;

  // Entry slots, head at 0
  logic [   BndW-1:0] bnd_d     [Slots];
  logic [   BndW-1:0] bnd_q     [Slots];
  logic [ CodesW-1:0] codes_d   [Slots];
  logic [ CodesW-1:0] codes_q   [Slots];

  // Boundary compare
  logic               hit_d;
  logic               hit_q;

  // Use and refill
  assign consume = !phase_i & compute_i & !last_i & hit_q;
  assign request = !phase_i & run_i & more_q & ((held_q < CountW'(Slots)) | consume);
  assign arrive  = seg_valid_i & pending_q[Latency-1];
  assign fill    = ready_q - CountW'(consume);

  // The read index only moves in phase 0, so we compare it with the segment
  // count in phase 1 and keep the request path short. The count is stale in
  // the activate period, which delays the first read by one period.
  assign more_d = !activate_i & (rd_idx_q < seg_count_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      more_q <= 1'b0;
    end else if (phase_i) begin
      more_q <= more_d;
    end
  end

  always_comb begin
    rd_idx_d  = request ? rd_idx_q + SegCntW'(1) : rd_idx_q;
    held_d    = held_q - CountW'(consume) + CountW'(request);
    ready_d   = fill + CountW'(arrive);
    pending_d = {pending_q[Latency-2:0], request};
    stale_d   = {stale_q[Latency-2:0], 1'b0};

    // Reads still in flight at the activate tick belong to the old table
    if (activate_i) begin
      rd_idx_d  = '0;
      held_d    = '0;
      ready_d   = '0;
      stale_d   = stale_d | pending_d;
      pending_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_idx_q  <= '0;
      held_q    <= '0;
      ready_q   <= '0;
      pending_q <= '0;
      stale_q   <= '0;
    end else begin
      rd_idx_q  <= rd_idx_d;
      held_q    <= held_d;
      ready_q   <= ready_d;
      pending_q <= pending_d;
      stale_q   <= stale_d;
    end
  end

  // Shift out the used head, then write the arriving entry behind the rest
  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      bnd_d[slot]   = bnd_q[slot];
      codes_d[slot] = codes_q[slot];
      if (consume && slot + 1 < Slots) begin
        bnd_d[slot]   = bnd_q[slot+1];
        codes_d[slot] = codes_q[slot+1];
      end
      if (arrive && fill == CountW'(slot)) begin
        bnd_d[slot]   = seg_bnd_i;
        codes_d[slot] = seg_codes_i;
      end
    end
  end

  // Entry payload is qualified by the ready count, so it carries no reset
  always_ff @(posedge clk_i) begin
    bnd_q   <= bnd_d;
    codes_q <= codes_d;
  end

  // Compare for the next compute
  assign hit_d = !activate_i & (ready_q != '0) & ({1'b0, bnd_q[0]} == target_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q <= 1'b0;
    end else if (phase_i) begin
      hit_q <= hit_d;
    end
  end

  assign seg_rd_o  = request;
  assign seg_idx_o = rd_idx_q[SegIdxW-1:0];
  assign update_o  = consume;
  assign codes_o   = codes_q[0];

  // The disable clause samples rst_ni, which lint reports as a mixed
  // synchronous and asynchronous use.
  /* verilator lint_off SYNCASYNCNET */

  // Read port
  `NBF_ASSERT(ReadInPhase0, seg_rd_o |-> !phase_i)
  `NBF_ASSERT(ReadOncePerPeriod, seg_rd_o |=> !seg_rd_o)
  `NBF_ASSERT(ReturnAsRequested, seg_valid_i == (pending_q[Latency-1] | stale_q[Latency-1]))
  `NBF_ASSERT(ReturnInPhase0, seg_valid_i |-> !phase_i)

  // Slot bookkeeping
  `NBF_ASSERT(ReadyBound, ready_q <= held_q)
  `NBF_ASSERT(ArriveHasRoom, arrive |-> fill < CountW'(Slots))
  `NBF_ASSERT(ConsumeHasEntry, consume |-> ready_q != '0)

  // Entries are never late
  `NBF_ASSERT(
      EntryReady,
      !phase_i && compute_i && !last_i && run_i && (held_q != '0 || rd_idx_q < seg_count_i)
      |-> ready_q != '0)
  `NBF_ASSERT(BoundaryAhead,
              phase_i && compute_i && !last_i && ready_q != '0 |-> {1'b0, bnd_q[0]} >= target_i)
  /* verilator lint_on SYNCASYNCNET */

endmodule
