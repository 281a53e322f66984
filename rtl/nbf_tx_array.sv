// Transmit channel array: one delay counter and waveform player per element
//
// At a fire we take one copy of the head entry's 32 steps, already inverted when the
// descriptor asks for it, and every channel loads its own enable and delay. The
// channels select their current step from that shared copy. An abort reaches every
// channel in the cycle it is raised, so the outputs are forced from the next one.
module nbf_tx_array
  import nbf_tx_pkg::*;
#(
    parameter int unsigned NCH = 64
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             pulser_rst_ni,
    input  logic                             fire_i,
    input  tx_element_t [       NCH-1:0]     elements_i,
    input  tx_wave_t                         wave_i,
    input  logic                             abort_i,
    input  logic        [  TxClampW-1:0]     abort_clamp_i,
    output logic        [       NCH-1:0]     tx_pos_o,
    output logic        [       NCH-1:0]     tx_neg_o,
    output logic        [       NCH-1:0]     tx_clamp_o,
    output logic                             clamp_pending_o,
    output logic                             busy_o
);

  // Resets, retimed at the entry of the unit
  logic rst_n;
  logic pulser_rst_n;

  nbf_rst_retime u_rst_retime (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  nbf_rst_retime #(
      .ASYNC_ASSERT(1'b1)
  ) u_pulser_rst_retime (
      .clk_i (clk_i),
      .rst_ni(pulser_rst_ni),
      .rst_no(pulser_rst_n)
  );

  `include "nbf_assert.svh"

  tx_step_t [TxSteps-1:0] wave_q;
  logic [TxStepIdxW-1:0] last_step_q;
  logic [NCH-1:0] pending;
  logic [NCH-1:0] busy_next;
  logic busy_q;

  // Shared step copy
  // Inverting a level swaps its two code bits, which leaves off and clamp as they are.
  always_ff @(posedge clk_i) begin
    if (fire_i) begin
      for (int index = 0; index < TxSteps; index++) begin
        wave_q[index].hold  <= wave_i.wave[index].hold;
        wave_q[index].level <= wave_i.invert ?
            tx_level_e'({wave_i.wave[index].level[0], wave_i.wave[index].level[1]}) :
            wave_i.wave[index].level;
      end
      last_step_q <= TxStepIdxW'(wave_i.steps - 1'b1);
    end
  end

  // Channels
  for (genvar e = 0; e < NCH; e++) begin : g_channel
    nbf_tx_channel u_channel (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .pulser_rst_ni  (pulser_rst_n),
        .start_i        (fire_i),
        .element_i      (elements_i[e]),
        .wave_i         (wave_q),
        .last_step_i    (last_step_q),
        .abort_i        (abort_i),
        .abort_clamp_i  (abort_clamp_i),
        .tx_pos_o       (tx_pos_o[e]),
        .tx_neg_o       (tx_neg_o[e]),
        .tx_clamp_o     (tx_clamp_o[e]),
        .clamp_pending_o(pending[e]),
        .busy_next_o    (busy_next[e])
    );
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= |busy_next;
    end
  end

  assign clamp_pending_o = |pending;
  assign busy_o          = busy_q;

  // Entries that passed the format check
  `NBF_ASSERT(FireStepCount,
              fire_i |-> (wave_i.steps != '0) && (wave_i.steps <= TxStepCntW'(TxSteps)))
  for (genvar index = 0; index < TxSteps; index++) begin : g_hold_check
    `NBF_ASSERT(FireHoldNonZero,
                fire_i && (TxStepCntW'(index) < wave_i.steps) |-> wave_i.wave[index].hold != '0)
  end
  for (genvar e = 0; e < NCH; e++) begin : g_element_check
    `NBF_ASSERT(FireReservedClear, fire_i |-> elements_i[e].reserved == '0)
  end

  // Every driven cycle counts as busy
  `NBF_ASSERT(DriveIsBusy, |(tx_pos_o | tx_neg_o | tx_clamp_o) |-> busy_o)

  // The sequencer skips a slot while a clamp is pending
  `NBF_ASSERT(NoFireWhileClamping, fire_i |-> !clamp_pending_o)

  `NBF_ASSERT_KNOWN(PendingKnown, clamp_pending_o)
  `NBF_ASSERT_KNOWN(BusyKnown, busy_o)

endmodule
