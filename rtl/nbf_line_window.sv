// Window close of a line: channel mask query and line flags
//
// Line control reports a closed window at a tick. We issue the query in phase 1
// of the next period, take the masks in the cycle after, and hand the channel
// flags of the line's aperture back together with its queue slot. The last
// masks are kept for the register file.
module nbf_line_window
  import nbf_pkg::*;
#(
    parameter int unsigned NCH     = 64,
    parameter int unsigned SlotW   = 5,
    parameter int unsigned LAG     = Lag,
    parameter int unsigned MAX_LEN = MaxLen
) (
    input  logic             clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion macro samples the reset synchronously in disable iff
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             phase_i,
    input  logic             close_i,
    input  logic             close_valid_line_i,
    input  logic [SlotW-1:0] close_slot_i,
    input  logic [ AgeW-1:0] close_age_i,
    input  logic [      5:0] close_first_i,
    input  logic [      6:0] close_width_i,
    input  logic             close_clamped_i,
    input  logic [  NCH-1:0] close_excluded_i,
    input  logic [  NCH-1:0] excluded_i,
    input  logic [  NCH-1:0] mask_sat_i,
    input  logic [  NCH-1:0] mask_stuck_i,
    input  logic [  NCH-1:0] mask_mis_i,
    output logic             mask_query_o,
    output logic [ AgeW-1:0] mask_age_o,
    output logic             done_o,
    output logic [SlotW-1:0] done_slot_o,
    output logic             done_valid_line_o,
    output logic             done_clamped_o,
    output logic             done_channel_sat_o,
    output logic             done_channel_fault_o,
    output logic             last_valid_o,
    output logic [  NCH-1:0] last_sat_o,
    output logic [  NCH-1:0] last_stuck_o,
    output logic [  NCH-1:0] last_mis_o,
    output logic [  NCH-1:0] last_excl_o
);

  `include "nbf_assert.svh"

  localparam int unsigned ApertureW = 8;

  typedef struct packed {
    logic valid_line;
    logic [SlotW-1:0] slot;
    logic [AgeW-1:0] age;
    logic [5:0] first;
    logic [6:0] width;
    logic clamped;
    logic [NCH-1:0] excluded;
  } window_t;

  logic close_pending_q;
  window_t close_q;
  window_t query_q;
  logic mask_query_q;
  logic masks_valid_q;
  logic [NCH-1:0] aperture;
  logic last_valid_q;
  logic [NCH-1:0] last_sat_q;
  logic [NCH-1:0] last_stuck_q;
  logic [NCH-1:0] last_mis_q;
  logic [NCH-1:0] last_excl_q;

  // Request held from the tick to the next phase 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_pending_q <= 1'b0;
      close_q         <= '0;
    end else if (close_i) begin
      close_pending_q    <= 1'b1;
      close_q.valid_line <= close_valid_line_i;
      close_q.slot       <= close_slot_i;
      close_q.age        <= close_age_i;
      close_q.first      <= close_first_i;
      close_q.width      <= close_width_i;
      close_q.clamped    <= close_clamped_i;
      close_q.excluded   <= close_excluded_i;
    end else if (!phase_i) begin
      close_pending_q <= 1'b0;
    end
  end

  // Query in phase 1, masks in the following cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_query_q  <= 1'b0;
      masks_valid_q <= 1'b0;
      query_q       <= '0;
    end else begin
      mask_query_q  <= close_pending_q && !phase_i;
      masks_valid_q <= mask_query_q;
      if (close_pending_q && !phase_i) begin
        query_q <= close_q;
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NCH; c++) begin
      aperture[c] = (ApertureW'(c) >= ApertureW'(query_q.first)) &&
                    (ApertureW'(c) < ApertureW'(query_q.first) + ApertureW'(query_q.width));
    end
  end

  assign mask_query_o         = mask_query_q;
  assign mask_age_o           = query_q.age;
  assign done_o               = masks_valid_q;
  assign done_slot_o          = query_q.slot;
  assign done_valid_line_o    = query_q.valid_line;
  assign done_clamped_o       = query_q.clamped;
  assign done_channel_sat_o   = |(mask_sat_i & aperture);
  assign done_channel_fault_o = |((mask_stuck_i | mask_mis_i) & aperture);

  // Masks of the last closed window
  // An invalid line takes the live exclusion mask, which still belongs to it because the next swap is
  // at least GAP + 1 periods away. A valid line uses the mask captured in its start period.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_sat_q   <= '0;
      last_stuck_q <= '0;
      last_mis_q   <= '0;
      last_excl_q  <= '0;
    end else begin
      last_valid_q <= masks_valid_q;
      if (masks_valid_q) begin
        last_sat_q   <= mask_sat_i;
        last_stuck_q <= mask_stuck_i;
        last_mis_q   <= mask_mis_i;
        last_excl_q  <= query_q.valid_line ? query_q.excluded : excluded_i;
      end
    end
  end

  assign last_valid_o = last_valid_q;
  assign last_sat_o   = last_sat_q;
  assign last_stuck_o = last_stuck_q;
  assign last_mis_o   = last_mis_q;
  assign last_excl_o  = last_excl_q;

  `NBF_ASSERT(CloseAtTick, !close_i || phase_i)
  `NBF_ASSERT(CloseSlotFree, !(close_i && close_pending_q))
  `NBF_ASSERT(QueryInPhaseOne, !mask_query_q || phase_i)
  `NBF_ASSERT(AgeFitsWindow, !close_i || (close_age_i <= AgeW'(LAG + MAX_LEN - 1)))

endmodule
