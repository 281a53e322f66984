// Transmit channel: delay counter, waveform player and output stage of one element
//
// A start loads the element's delay, and when it has run out the player walks the
// shared steps, holding each for its count. The level it picks passes one register
// before the output flops, which apply the abort clamp and show off in place of a
// level that would directly follow the opposite polarity.
module nbf_tx_channel
  import nbf_tx_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           pulser_rst_ni,
    input  logic                           start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The reserved bits belong to the fetch's format check
    input  tx_element_t                    element_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tx_step_t    [     TxSteps-1:0] wave_i,
    input  logic        [  TxStepIdxW-1:0] last_step_i,
    input  logic                           abort_i,
    input  logic        [    TxClampW-1:0] abort_clamp_i,
    output logic                           tx_pos_o,
    output logic                           tx_neg_o,
    output logic                           tx_clamp_o,
    output logic                           clamp_pending_o,
    output logic                           busy_next_o
);

  `include "nbf_assert.svh"

  // Delay
  logic delay_on_q, delay_on_d;
  logic [TxDelayW-1:0] delay_q, delay_d;

  // Player
  logic play_q, play_d;
  logic [TxStepIdxW-1:0] step_q, step_d;
  logic [TxHoldW-1:0] hold_q, hold_d;
  tx_step_t step;
  logic step_done;

  // Level shown by the output flops in the next cycle
  logic level_on_q, level_on_d;
  tx_level_e level_q, level_d;

  // Output stage
  logic pos_q;
  logic neg_q;
  logic clamp_q;
  logic wave_out_q, wave_out_d;
  logic abort_clamp_q, abort_clamp_d;
  logic [TxClampW-1:0] clamp_left_q, clamp_left_d;
  logic clamp_running;
  tx_level_e request;
  tx_level_e out_d;

  // Step select from the shared copy
  // A step ends when its cycle count reaches the hold count, so only the current
  // step is selected. A hold count of 0 acts as 1.
  assign step      = wave_i[step_q];
  assign step_done = hold_q >= step.hold;

  always_comb begin
    delay_on_d = delay_on_q;
    delay_d    = delay_q;
    play_d     = play_q;
    step_d     = step_q;
    hold_d     = hold_q;
    level_on_d = play_q;
    level_d    = play_q ? step.level : LevelOff;

    // Delay count
    if (delay_on_q) begin
      if (delay_q == '0) begin
        delay_on_d = 1'b0;
        play_d     = 1'b1;
        step_d     = '0;
        hold_d     = TxHoldW'(1);
      end else begin
        delay_d = delay_q - 1'b1;
      end
    end

    // Step advance
    if (play_q) begin
      if (step_done) begin
        step_d = step_q + 1'b1;
        hold_d = TxHoldW'(1);
        if (step_q == last_step_i) begin
          play_d = 1'b0;
        end
      end else begin
        hold_d = hold_q + 1'b1;
      end
    end

    // Abort and restart
    if (abort_i) begin
      delay_on_d = 1'b0;
      play_d     = 1'b0;
      level_on_d = 1'b0;
      level_d    = LevelOff;
    end else if (start_i) begin
      delay_on_d = element_i.enable;
      delay_d    = element_i.delay;
      play_d     = 1'b0;
      level_on_d = 1'b0;
      level_d    = LevelOff;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_on_q <= 1'b0;
      delay_q    <= '0;
      play_q     <= 1'b0;
      step_q     <= '0;
      hold_q     <= '0;
      level_on_q <= 1'b0;
      level_q    <= LevelOff;
    end else begin
      delay_on_q <= delay_on_d;
      delay_q    <= delay_d;
      play_q     <= play_d;
      step_q     <= step_d;
      hold_q     <= hold_d;
      level_on_q <= level_on_d;
      level_q    <= level_d;
    end
  end

  // Output stage
  assign clamp_running = abort_clamp_q && (clamp_left_q != '0);
  assign request       = level_on_q ? level_q : LevelOff;

  always_comb begin
    out_d         = request;
    wave_out_d    = level_on_q;
    abort_clamp_d = 1'b0;
    clamp_left_d  = '0;

    // Interlock
    if (((request == LevelPos) && neg_q) || ((request == LevelNeg) && pos_q)) begin
      out_d = LevelOff;
    end

    // A running abort clamp keeps its own count through a held or repeated abort
    if (clamp_running && (abort_i || !start_i)) begin
      out_d         = LevelClamp;
      wave_out_d    = 1'b0;
      abort_clamp_d = 1'b1;
      clamp_left_d  = clamp_left_q - 1'b1;
    end else if (abort_i) begin
      out_d      = LevelOff;
      wave_out_d = 1'b0;
      if (level_on_q && (abort_clamp_i != '0)) begin
        out_d         = LevelClamp;
        abort_clamp_d = 1'b1;
        clamp_left_d  = abort_clamp_i - 1'b1;
      end
    end else if (start_i) begin
      out_d      = LevelOff;
      wave_out_d = 1'b0;
    end
  end

  // The pulser flops leave reset on the same edge as the rest of the channel, but
  // go low as soon as rst_ni of the top falls
  always_ff @(posedge clk_i or negedge pulser_rst_ni) begin
    if (!pulser_rst_ni) begin
      pos_q   <= 1'b0;
      neg_q   <= 1'b0;
      clamp_q <= 1'b0;
    end else begin
      pos_q   <= out_d == LevelPos;
      neg_q   <= out_d == LevelNeg;
      clamp_q <= out_d == LevelClamp;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wave_out_q    <= 1'b0;
      abort_clamp_q <= 1'b0;
      clamp_left_q  <= '0;
    end else begin
      wave_out_q    <= wave_out_d;
      abort_clamp_q <= abort_clamp_d;
      clamp_left_q  <= clamp_left_d;
    end
  end

  assign tx_pos_o        = pos_q;
  assign tx_neg_o        = neg_q;
  assign tx_clamp_o      = clamp_q;
  assign clamp_pending_o = abort_clamp_q || (abort_i && level_on_q && (abort_clamp_i != '0));
  assign busy_next_o     = delay_on_d || play_d || level_on_d || wave_out_d || abort_clamp_d;

  // Interlock
  `NBF_ASSERT(OneOutputHigh, $onehot0({pos_q, neg_q, clamp_q}))
  `NBF_ASSERT(NoPosThenNeg, pos_q |=> !neg_q)
  `NBF_ASSERT(NoNegThenPos, neg_q |=> !pos_q)
  `NBF_ASSERT(DriveInEvent, (pos_q || neg_q || clamp_q) |-> (wave_out_q || abort_clamp_q))
  // The pulser flops are cleared before the rest of the channel when rst_ni falls
  `NBF_ASSERT(AbortClampShown, abort_clamp_q |-> clamp_q, clk_i, (rst_ni && pulser_rst_ni))

  // Abort clamp from A exactly for an element that would show a waveform cycle in A,
  // whatever level that cycle has
  // The array takes the frame register's setting, which changes only after a frame start
  `NBF_ASSERT(ClampSettingHeld,
              abort_i && !clamp_running && level_on_q |=> $stable(abort_clamp_i))
  `NBF_ASSERT(ClampWhenInWave,
              abort_i && !clamp_running && level_on_q && (abort_clamp_i != '0) |=> abort_clamp_q)
  `NBF_ASSERT(OffWhenNotInWave,
              abort_i && !clamp_running && !level_on_q |=> !(pos_q || neg_q || clamp_q))
  `NBF_ASSERT(ClampCountKept,
              clamp_running && (abort_i || !start_i)
              |=> abort_clamp_q && (clamp_left_q == $past(clamp_left_q) - 1'b1))

  // The interlock shows off for one cycle in place of the opposite polarity
  `NBF_ASSERT(InterlockPosNeg,
              !abort_i && !start_i && !clamp_running && level_on_q && (level_q == LevelNeg) && pos_q
              |=> !(pos_q || neg_q || clamp_q))
  `NBF_ASSERT(InterlockNegPos,
              !abort_i && !start_i && !clamp_running && level_on_q && (level_q == LevelPos) && neg_q
              |=> !(pos_q || neg_q || clamp_q))

  // A pending clamp shows now or, when the abort is raised in this cycle, in the next one
  `NBF_ASSERT(PendingShowsClamp, clamp_pending_o && !abort_clamp_q |=> abort_clamp_q)
  `NBF_ASSERT(ClampIsPending, abort_clamp_q |-> clamp_pending_o)

  // Sequencer rules: a start comes to an idle channel, and a clamp never meets a waveform
  `NBF_ASSERT(StartWhenIdle,
              start_i |-> !(delay_on_q || play_q || level_on_q || wave_out_q || abort_clamp_q))
  `NBF_ASSERT(ClampApartFromWave, !(abort_clamp_q && (play_q || level_on_q || wave_out_q)))
  `NBF_ASSERT(PlayerExclusive, !(delay_on_q && play_q))
  `NBF_ASSERT(HoldNonZero, play_q |-> step.hold != '0)

  `NBF_ASSERT_KNOWN(PosKnown, tx_pos_o)
  `NBF_ASSERT_KNOWN(NegKnown, tx_neg_o)
  `NBF_ASSERT_KNOWN(ClampKnown, tx_clamp_o)
  `NBF_ASSERT_KNOWN(PendingKnown, clamp_pending_o)
  `NBF_ASSERT_KNOWN(BusyKnown, busy_next_o)

`ifndef SYNTHESIS
  // Event window seen from the inputs alone
  // A level may show from FireLatency + delay after a start for at most 32 steps of
  // 63 cycles, and an abort clamp for at most ABORT_CLAMP cycles after the abort.
  localparam int unsigned SinceW = TxDelayW + 2;
  localparam int unsigned WaveMax = TxSteps * ((1 << TxHoldW) - 1);

  logic armed_q;
  logic aborted_q;
  logic [TxDelayW-1:0] start_delay_q;
  logic [SinceW-1:0] since_start_q;
  logic [TxClampW:0] since_abort_q;
  logic [TxClampW-1:0] clamp_limit_q;
  logic drive;
  logic in_wave;
  logic in_clamp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q       <= 1'b0;
      aborted_q     <= 1'b0;
      start_delay_q <= '0;
      since_start_q <= '0;
      since_abort_q <= '0;
      clamp_limit_q <= '0;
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
    end
  end

  assign drive = pos_q || neg_q || clamp_q;
  assign in_wave = armed_q && !aborted_q &&
                   (since_start_q >= SinceW'(TxFireLatency - 1) + SinceW'(start_delay_q)) &&
                   (since_start_q < SinceW'(TxFireLatency - 1) + SinceW'(start_delay_q) +
                                    SinceW'(WaveMax));
  assign in_clamp = aborted_q && (since_abort_q < {1'b0, clamp_limit_q});

  `NBF_ASSERT(NoDriveOutsideEvent, drive |-> (in_wave || in_clamp))
  `NBF_ASSERT(OnlyClampAfterAbort, aborted_q |-> !(pos_q || neg_q))
`endif

endmodule
