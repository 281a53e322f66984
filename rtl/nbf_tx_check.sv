// Descriptor checker of the transmit fetch
//
// We follow the beats of one descriptor burst and reach its outcome in the
// cycle after the rlast beat. The CRC advances one word per beat, the element
// words feed a running maximum of the enabled delays, and the 32 steps are
// walked two per cycle from a copy of words 1 to 4 while the element words
// arrive. The final cycle only combines registered partial results.
module nbf_tx_check
  import nbf_tx_pkg::*;
#(
    parameter int unsigned NCH = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Settings of the running frame, of which we check against a few
    /* verilator lint_off UNUSEDSIGNAL */
    input tx_frame_t frame_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Burst control
    input logic                start_i,
    input logic [TxEventW-1:0] event_i,

    // Beats of the burst
    input logic                  beat_i,
    input logic [   TxBeatW-1:0] beat_index_i,
    input logic [TxAxiDataW-1:0] beat_data_i,
    input logic                  beat_error_i,
    input logic                  beat_last_i,

    // Outcome, one cycle after the rlast beat
    output logic                           done_o,
    output tx_desc_status_e                status_o,
    output logic            [ TxSpanW-1:0] span_o,
    output tx_header_t                     header_o
);

  `include "nbf_assert.svh"

  localparam int unsigned ElementsPerWord = TxAxiDataW / 16;
  localparam int unsigned EnableBit = 15;
  localparam int unsigned ElementWords = TxSlots / ElementsPerWord;
  localparam int unsigned LastElementWord = TxElementWord + ElementWords - 1;
  localparam int unsigned StepsPerWord = TxAxiDataW / 8;
  localparam int unsigned WaveWords = TxSteps / StepsPerWord;
  localparam int unsigned LastWaveWord = TxWaveWord + WaveWords - 1;
  localparam int unsigned StepsPerCycle = 2;
  localparam int unsigned WalkCycles = TxSteps / StepsPerCycle;
  localparam int unsigned WalkCountW = $clog2(WalkCycles + 1);
  localparam int unsigned MarginW = TxIntervalW + 1;
  localparam int unsigned SepW = TxDeadW;
  localparam logic [SepW-1:0] SepMax = '1;
  // The event must end 16 cycles before the next slot, and FireLatency
  // is folded in here so the last cycle adds only the largest delay
  localparam int unsigned SpanMargin = TxFireLatency + TxEndMargin;

  typedef struct packed {
    logic [TxWaveLenW-1:0] length;
    logic [TxWaveLenW-1:0] drive;
    tx_level_e             polarity;
    logic [SepW-1:0]       separation;
    logic                  hold_zero;
    logic                  dead_short;
  } walk_t;

  // Beat position
  logic is_header;
  logic is_wave;
  logic is_element;
  logic is_crc;
  logic in_crc;

  assign is_header = beat_i && beat_index_i == TxBeatW'(0);
  assign is_wave = beat_i && beat_index_i >= TxBeatW'(TxWaveWord) &&
                   beat_index_i <= TxBeatW'(LastWaveWord);
  assign is_element = beat_i && beat_index_i >= TxBeatW'(TxElementWord) &&
                      beat_index_i <= TxBeatW'(LastElementWord);
  assign is_crc = beat_i && beat_index_i == TxBeatW'(TxCrcWord);
  assign in_crc = beat_i && beat_index_i < TxBeatW'(TxCrcWord);

  // Effective dead time
  logic [TxDeadW-1:0] dead_time;

  assign dead_time = (frame_i.dead_time == '0) ? TxDeadW'(1) : frame_i.dead_time;

  // Header
  tx_header_t          header_q;
  logic [TxEventW-1:0] event_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      event_q <= event_i;
    end
    if (is_header) begin
      header_q <= beat_data_i;
    end
  end

  // CRC of words 0 to 20
  logic [31:0] crc_q;
  logic [31:0] crc_next;

  nbf_crc32 u_crc (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .crc_i (crc_q),
      .data_i(beat_data_i),
      .crc_o (crc_next)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= '1;
    end else if (start_i) begin
      crc_q <= '1;
    end else if (in_crc) begin
      crc_q <= crc_next;
    end
  end

  // Flags collected beat by beat
  logic axi_error_q;
  logic framing_q;
  logic crc_bad_q;
  logic reserved_q;
  logic last_q;
  logic reserved_beat;

  always_comb begin
    reserved_beat = 1'b0;
    if (is_element) begin
      for (int slot = 0; slot < ElementsPerWord; slot++) begin
        reserved_beat |= |beat_data_i[16*slot+13+:2];
      end
    end
    if (is_crc) begin
      reserved_beat |= |beat_data_i[TxAxiDataW-1:32];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_error_q <= 1'b0;
      framing_q <= 1'b0;
      crc_bad_q <= 1'b0;
      reserved_q <= 1'b0;
      last_q <= 1'b0;
    end else begin
      last_q <= beat_i && beat_last_i;
      if (start_i) begin
        axi_error_q <= 1'b0;
        framing_q <= 1'b0;
        crc_bad_q <= 1'b0;
        reserved_q <= 1'b0;
      end else if (beat_i) begin
        axi_error_q <= axi_error_q | beat_error_i;
        if (beat_last_i != (beat_index_i == TxBeatW'(TxCrcWord)) &&
            beat_index_i <= TxBeatW'(TxCrcWord)) begin
          framing_q <= 1'b1;
        end
        if (is_crc) begin
          crc_bad_q <= ~crc_q != beat_data_i[31:0];
        end
        reserved_q <= reserved_q | reserved_beat;
      end
    end
  end

  // Largest enabled delay: pair maxima in the beat cycle, then a three-way
  // merge with the running maximum
  logic [TxDelayW-1:0] candidate[ElementsPerWord];
  logic [1:0][TxDelayW-1:0] pair_max;
  logic [1:0][TxDelayW-1:0] pair_max_q;
  logic [TxDelayW-1:0] delay_max_q;
  logic [TxDelayW-1:0] delay_max_d;

  always_comb begin
    for (int slot = 0; slot < ElementsPerWord; slot++) begin
      candidate[slot] = '0;
      if (is_element && beat_data_i[16*slot+EnableBit] &&
          32'(beat_index_i - TxBeatW'(TxElementWord)) * ElementsPerWord + slot < NCH) begin
        candidate[slot] = beat_data_i[16*slot+:TxDelayW];
      end
    end
    for (int pair = 0; pair < 2; pair++) begin
      pair_max[pair] = (candidate[2*pair] > candidate[2*pair+1]) ? candidate[2*pair] :
                                                                   candidate[2*pair+1];
    end
  end

  // All three comparisons run side by side to keep the merge shallow
  always_comb begin
    logic keep_running;
    logic first_wins;
    keep_running = delay_max_q >= pair_max_q[0] && delay_max_q >= pair_max_q[1];
    first_wins = pair_max_q[0] >= pair_max_q[1];
    if (keep_running) begin
      delay_max_d = delay_max_q;
    end else if (first_wins) begin
      delay_max_d = pair_max_q[0];
    end else begin
      delay_max_d = pair_max_q[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_max_q  <= '0;
      delay_max_q <= '0;
    end else if (start_i) begin
      pair_max_q  <= '0;
      delay_max_q <= '0;
    end else begin
      pair_max_q  <= pair_max;
      delay_max_q <= delay_max_d;
    end
  end

  // Step walk
  function automatic walk_t walk_step(walk_t state, tx_step_t step, logic counted,
                                      logic [TxDeadW-1:0] dead);
    walk_t next;
    logic [SepW+TxHoldW-1:0] gap;
    next = state;
    gap  = (SepW + TxHoldW)'(state.separation) + (SepW + TxHoldW)'(step.hold);
    if (counted) begin
      next.length = state.length + TxWaveLenW'(step.hold);
      if (step.hold == '0) begin
        next.hold_zero = 1'b1;
      end
      if (step.level == LevelPos || step.level == LevelNeg) begin
        next.drive = state.drive + TxWaveLenW'(step.hold);
        if (state.polarity != LevelOff && state.polarity != step.level &&
            state.separation < dead) begin
          next.dead_short = 1'b1;
        end
        next.polarity   = step.level;
        next.separation = '0;
      end else begin
        next.separation = (gap > (SepW + TxHoldW)'(SepMax)) ? SepMax : SepW'(gap);
      end
    end
    return next;
  endfunction

  tx_step_t [TxSteps-1:0] steps_q;
  logic [WalkCountW-1:0] walk_count_q;
  logic walk_run_q;
  walk_t walk_q;
  walk_t walk_next;

  always_comb begin
    walk_next = walk_q;
    for (int step = 0; step < StepsPerCycle; step++) begin
      walk_next = walk_step(walk_next, steps_q[step],
                            TxStepCntW'(walk_count_q) * TxStepCntW'(StepsPerCycle) +
                            TxStepCntW'(step) < header_q.steps, dead_time);
    end
  end

  always_ff @(posedge clk_i) begin
    if (is_wave) begin
      steps_q[StepsPerWord*(32'(beat_index_i)-TxWaveWord)+:StepsPerWord] <= beat_data_i;
    end else if (walk_run_q) begin
      steps_q <= steps_q >> (StepsPerCycle * $bits(tx_step_t));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_run_q <= 1'b0;
      walk_count_q <= '0;
      walk_q <= '0;
    end else if (start_i) begin
      walk_run_q <= 1'b0;
      walk_count_q <= '0;
      walk_q <= '0;
    end else if (beat_i && beat_index_i == TxBeatW'(LastWaveWord)) begin
      walk_run_q <= 1'b1;
    end else if (walk_run_q) begin
      walk_q <= walk_next;
      walk_count_q <= walk_count_q + 1'b1;
      if (walk_count_q == WalkCountW'(WalkCycles - 1)) begin
        walk_run_q <= 1'b0;
      end
    end
  end

  // Rules settled well before the last beat
  logic header_bad_q;
  logic wave_bad_q;
  logic [MarginW-1:0] margin_q;
  logic [TxSpanW-1:0] span_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_bad_q <= 1'b0;
      wave_bad_q <= 1'b0;
      margin_q <= '0;
      span_base_q <= '0;
    end else begin
      header_bad_q <= header_q.tag != TxTag ||
                      header_q.index != event_q ||
                      header_q.steps == '0 ||
                      header_q.steps > TxStepCntW'(TxSteps) ||
                      header_q.interval < TxIntervalW'(TxMinInterval) ||
                      (frame_i.align && header_q.interval[0]) ||
                      TxIntervalW'(frame_i.t0_offset) + TxIntervalW'(TxFireLatency) >=
                      header_q.interval;
      wave_bad_q <= walk_q.hold_zero || walk_q.dead_short || walk_q.drive > frame_i.max_on;
      margin_q <= MarginW'(header_q.interval) - MarginW'(walk_q.length) - MarginW'(SpanMargin);
      span_base_q <= TxSpanW'(walk_q.length) + TxSpanW'(TxFireLatency);
    end
  end

  // Outcome
  logic span_bad;
  logic rules_bad;

  assign span_bad = margin_q[MarginW-1] || MarginW'(delay_max_q) > margin_q;
  assign rules_bad = header_bad_q || wave_bad_q || reserved_q || span_bad;

  always_comb begin
    if (axi_error_q) begin
      status_o = DescAxi;
    end else if (framing_q) begin
      status_o = DescFormat;
    end else if (crc_bad_q) begin
      status_o = DescCrc;
    end else if (rules_bad) begin
      status_o = DescFormat;
    end else begin
      status_o = DescGood;
    end
  end

  assign done_o = last_q;
  assign header_o = header_q;
  assign span_o = span_base_q + TxSpanW'(delay_max_q);

  // A good descriptor has had every partial result in place
  `NBF_ASSERT(WalkDoneAtGood, done_o && status_o == DescGood |-> !walk_run_q &&
              walk_count_q == WalkCountW'(WalkCycles))
  `NBF_ASSERT(NoBeatAtStart, start_i |-> !beat_i)
  `NBF_ASSERT(WaveBeforeWalk, is_wave |-> !walk_run_q)
  `NBF_ASSERT(BeatIndexInRange, beat_i |-> beat_index_i <= TxBeatW'(TxDescWords))
  `NBF_ASSERT_KNOWN(StatusKnown, done_o ? status_o : DescGood)

endmodule
