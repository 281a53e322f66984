// ADC ingest. When ENABLE is set we count the valids of the enabled channels in
// even and odd cycles for 16 cycles and lock phase 0 to the busier parity. The
// lock is kept while ENABLE is set or the block still has work in flight, and
// only a new ENABLE starts a new window. Once locked, every sample period checks
// each channel's alignment, saturation and stuck run, hands the written sample
// on in the next phase 0 and keeps the age of the latest event of each kind plus
// the health mask sampled at each swap.
module nbf_ingest
  import nbf_pkg::*;
#(
    parameter int unsigned NCH = 64
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   enable_i,
    input  logic                   hold_i,
    input  logic [   NCH*AdcW-1:0] adc_data_i,
    input  logic [        NCH-1:0] adc_valid_i,
    input  logic [        NCH-1:0] ch_enable_i,
    input  logic [           15:0] stuck_run_i,
    input  logic                   swap_i,
    input  logic                   query_i,
    input  logic [       AgeW-1:0] query_age_i,
    output logic                   locked_o,
    output logic                   phase_o,
    output logic [      WidxW-1:0] period_o,
    output logic                   smp_valid_o,
    output logic [      WidxW-1:0] smp_idx_o,
    output logic [NCH*SampleW-1:0] smp_data_o,
    output logic [        NCH-1:0] excluded_o,
    output logic [        NCH-1:0] mask_sat_o,
    output logic [        NCH-1:0] mask_stuck_o,
    output logic [        NCH-1:0] mask_mis_o
);

  // Reset, retimed at the entry of the unit
  logic rst_n;

  nbf_rst_retime u_rst_retime (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  `include "nbf_assert.svh"

  localparam int unsigned LockCycles = 16;
  localparam int unsigned WindowW = $clog2(LockCycles);
  localparam int unsigned GroupSize = 16;
  localparam int unsigned NumGroups = (NCH + GroupSize - 1) / GroupSize;
  localparam int unsigned GroupCountW = $clog2(GroupSize + 1);
  localparam int unsigned SumW = $clog2(NCH * LockCycles / 2 + 1);
  localparam int unsigned RunW = 16;
  localparam int unsigned OverRangeBit = 14;
  localparam logic [SampleW-1:0] FullScalePos = 14'h1FFF;
  localparam logic [SampleW-1:0] FullScaleNeg = 14'h2000;
  localparam logic [AgeW-1:0] AgeMax = '1;
  localparam logic [RunW-1:0] RunMax = '1;

  typedef enum logic [2:0] {
    LockIdle,
    LockCount,
    LockSettle,
    LockDecide,
    LockHeld
  } lock_state_e;

  // Input registers
  logic        [                NCH-1:0]                  valid_q;
  logic        [                NCH-1:0]                  valid_prev_q;
  logic        [                NCH-1:0]                  sample_over_q;
  logic        [        NCH*SampleW-1:0]                  sample_raw_q;
  logic                                                   capture;

  // Phase lock
  logic                                                   enable_q;
  logic                                                   lock_start;
  logic                                                   lock_keep;
  lock_state_e                                            lock_state_q;
  lock_state_e                                            lock_state_d;
  logic        [            WindowW-1:0]                  window_q;
  logic                                                   parity_q;
  logic        [NumGroups*GroupSize-1:0]                  counted;
  logic        [          NumGroups-1:0][GroupCountW-1:0] group_count_d;
  logic        [          NumGroups-1:0][GroupCountW-1:0] group_count_q;
  logic                                                   group_valid_q;
  logic                                                   group_odd_q;
  logic        [               SumW-1:0]                  group_total;
  logic        [               SumW-1:0]                  even_sum_q;
  logic        [               SumW-1:0]                  odd_sum_q;
  logic                                                   odd_wins;
  logic                                                   lock_now;

  // Sample period
  logic                                                   locked_q;
  logic                                                   phase_q;
  logic        [              WidxW-1:0]                  period_q;
  logic                                                   sample_tick;

  // Stuck limit
  logic                                                   stuck_check_q;
  logic        [               RunW-1:0]                  stuck_limit_q;

  // Per-channel results
  logic        [        NCH*SampleW-1:0]                  written;
  logic        [                NCH-1:0]                  event_sat;
  logic        [                NCH-1:0]                  event_stuck;
  logic        [                NCH-1:0]                  event_mis;

  // Output stage
  logic                                                   smp_valid_q;
  logic        [              WidxW-1:0]                  smp_idx_q;
  logic        [        NCH*SampleW-1:0]                  smp_data_q;
  logic        [                NCH-1:0]                  event_sat_q;
  logic        [                NCH-1:0]                  event_stuck_q;
  logic        [                NCH-1:0]                  event_mis_q;

  // Health
  logic        [                NCH-1:0]                  stuck_since_q;
  logic        [                NCH-1:0]                  mis_since_q;
  logic        [                NCH-1:0]                  excluded_q;
  logic        [                NCH-1:0]                  mask_sat_q;
  logic        [                NCH-1:0]                  mask_stuck_q;
  logic        [                NCH-1:0]                  mask_mis_q;

  // Input registers
  // The sample register only loads in the cycle before phase 0, so it holds
  // the phase 0 word through the whole period. It loads every cycle while
  // unlocked, which covers the first locked period.
  assign capture = !locked_q || phase_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      valid_q      <= '0;
      valid_prev_q <= '0;
    end else begin
      valid_q      <= adc_valid_i;
      valid_prev_q <= valid_q;
    end
  end

  for (genvar c = 0; c < NCH; c++) begin : g_capture
    always_ff @(posedge clk_i) begin
      if (capture) begin
        sample_raw_q[c*SampleW+:SampleW] <= adc_data_i[c*AdcW+:SampleW];
        sample_over_q[c]                 <= adc_data_i[c*AdcW+OverRangeBit];
      end
    end
  end

  // Valid counts per group of channels
  assign counted = {{(NumGroups * GroupSize - NCH) {1'b0}}, valid_q & ch_enable_i};

  // Balanced adder trees, two levels of four
  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      logic [3:0][GroupCountW-1:0] quad;
      logic [3:0] bits;
      for (int q = 0; q < 4; q++) begin
        bits = counted[g*GroupSize+4*q+:4];
        quad[q] = (GroupCountW'(bits[0]) + GroupCountW'(bits[1]))
                + (GroupCountW'(bits[2]) + GroupCountW'(bits[3]));
      end
      group_count_d[g] = (quad[0] + quad[1]) + (quad[2] + quad[3]);
    end
  end

  always_comb begin
    group_total = '0;
    for (int g = 0; g < NumGroups; g++) begin
      group_total += SumW'(group_count_q[g]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      group_count_q <= '0;
      group_valid_q <= 1'b0;
      group_odd_q   <= 1'b0;
    end else begin
      group_count_q <= group_count_d;
      group_valid_q <= (lock_state_q == LockCount);
      group_odd_q   <= parity_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      even_sum_q <= '0;
      odd_sum_q  <= '0;
    end else if (lock_state_q == LockIdle) begin
      even_sum_q <= '0;
      odd_sum_q  <= '0;
    end else if (group_valid_q) begin
      if (group_odd_q) begin
        odd_sum_q <= odd_sum_q + group_total;
      end else begin
        even_sum_q <= even_sum_q + group_total;
      end
    end
  end

  // Lock state
  // A window starts only in the first cycle of ENABLE and needs ENABLE to the
  // end. hold_i keeps a lock that exists but never starts or finishes one, so
  // lines, beats or a table fetch left over from a clear cannot lock the
  // ingest without the write.
  // A tie goes to the even cycles. The lock waits in LockDecide until the
  // next cycle has the winning parity, so that cycle is phase 0.
  assign lock_start = enable_i && !enable_q;
  assign lock_keep  = enable_i || hold_i;
  assign odd_wins   = odd_sum_q > even_sum_q;
  assign lock_now   = (lock_state_q == LockDecide) && enable_i && (parity_q != odd_wins);

  always_comb begin
    lock_state_d = lock_state_q;
    unique case (lock_state_q)
      LockIdle:   if (lock_start) lock_state_d = LockCount;
      LockCount:  if (window_q == WindowW'(LockCycles - 1)) lock_state_d = LockSettle;
      LockSettle: lock_state_d = LockDecide;
      LockDecide: if (lock_now) lock_state_d = LockHeld;
      LockHeld:   lock_state_d = LockHeld;
      default:    lock_state_d = LockIdle;
    endcase
    if ((lock_state_q == LockHeld) ? !lock_keep : !enable_i) begin
      lock_state_d = LockIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      enable_q     <= 1'b0;
      lock_state_q <= LockIdle;
      window_q     <= '0;
      parity_q     <= 1'b0;
    end else begin
      enable_q     <= enable_i;
      lock_state_q <= lock_state_d;
      window_q     <= (lock_state_q == LockCount) ? window_q + 1'b1 : '0;
      parity_q     <= !parity_q;
    end
  end

  // Sample period
  // Before the lock phase_o keeps toggling. It holds for one cycle at the lock
  // when the lock cycle falls on the same phase as the cycle before.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
      phase_q  <= 1'b0;
      period_q <= '0;
    end else begin
      locked_q <= (lock_state_d == LockHeld);
      if (lock_now) begin
        phase_q <= 1'b0;
      end else begin
        phase_q <= !phase_q;
      end
      if (!lock_keep || !locked_q) begin
        period_q <= '0;
      end else if (phase_q) begin
        period_q <= period_q + 1'b1;
      end
    end
  end

  assign sample_tick = locked_q && phase_q && lock_keep;

  // Stuck limit
  // We compare the old run with STUCK_RUN - 1 so the increment and the compare
  // run in parallel.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      stuck_check_q <= 1'b0;
      stuck_limit_q <= '0;
    end else begin
      stuck_check_q <= |stuck_run_i;
      stuck_limit_q <= stuck_run_i - 1'b1;
    end
  end

  // Channel checks
  for (genvar c = 0; c < NCH; c++) begin : g_chan
    logic [SampleW-1:0] raw;
    logic [SampleW-1:0] previous;
    logic               aligned;
    logic               saturated;
    logic               same;
    logic               run_continues;
    logic [   RunW-1:0] run_q;
    logic [   AgeW-1:0] age_sat_q;
    logic [   AgeW-1:0] age_stuck_q;
    logic [   AgeW-1:0] age_mis_q;

    assign raw = sample_raw_q[c*SampleW+:SampleW];
    assign previous = smp_data_q[c*SampleW+:SampleW];
    assign aligned = valid_prev_q[c] && !valid_q[c];

    assign written[c*SampleW+:SampleW] = aligned ? raw : '0;

    assign saturated = aligned && (sample_over_q[c] || raw == FullScalePos || raw == FullScaleNeg);
    assign same = (written[c*SampleW+:SampleW] == previous);
    assign run_continues = aligned && !saturated && same;

    assign event_sat[c] = saturated;
    assign event_mis[c] = !aligned;
    assign event_stuck[c] = stuck_check_q && run_continues && (run_q >= stuck_limit_q);

    // Stuck run
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        run_q <= '0;
      end else if (lock_now) begin
        run_q <= '0;
      end else if (sample_tick) begin
        if (!run_continues) begin
          run_q <= '0;
        end else if (run_q != RunMax) begin
          run_q <= run_q + 1'b1;
        end
      end
    end

    // Event ages
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        age_sat_q   <= AgeMax;
        age_stuck_q <= AgeMax;
        age_mis_q   <= AgeMax;
      end else if (lock_now) begin
        age_sat_q   <= AgeMax;
        age_stuck_q <= AgeMax;
        age_mis_q   <= AgeMax;
      end else if (smp_valid_q) begin
        if (event_sat_q[c]) begin
          age_sat_q <= '0;
        end else if (age_sat_q != AgeMax) begin
          age_sat_q <= age_sat_q + 1'b1;
        end
        if (event_stuck_q[c]) begin
          age_stuck_q <= '0;
        end else if (age_stuck_q != AgeMax) begin
          age_stuck_q <= age_stuck_q + 1'b1;
        end
        if (event_mis_q[c]) begin
          age_mis_q <= '0;
        end else if (age_mis_q != AgeMax) begin
          age_mis_q <= age_mis_q + 1'b1;
        end
      end
    end

    // Age query
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        mask_sat_q[c]   <= 1'b0;
        mask_stuck_q[c] <= 1'b0;
        mask_mis_q[c]   <= 1'b0;
      end else if (query_i) begin
        mask_sat_q[c]   <= (age_sat_q <= query_age_i);
        mask_stuck_q[c] <= (age_stuck_q <= query_age_i);
        mask_mis_q[c]   <= (age_mis_q <= query_age_i);
      end
    end
  end

  // Output stage
  // smp_data_q doubles as the previous written sample of the stuck check, so
  // it restarts at zero with the lock.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      smp_valid_q   <= 1'b0;
      smp_idx_q     <= '0;
      smp_data_q    <= '0;
      event_sat_q   <= '0;
      event_stuck_q <= '0;
      event_mis_q   <= '0;
    end else begin
      smp_valid_q <= sample_tick;
      if (lock_now) begin
        smp_data_q <= '0;
      end else if (sample_tick) begin
        smp_idx_q     <= period_q;
        smp_data_q    <= written;
        event_sat_q   <= event_sat;
        event_stuck_q <= event_stuck;
        event_mis_q   <= event_mis;
      end
    end
  end

  // Health mask
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      stuck_since_q <= '0;
      mis_since_q   <= '0;
      excluded_q    <= '0;
    end else begin
      if (lock_now) begin
        stuck_since_q <= '0;
        mis_since_q   <= '0;
      end else begin
        stuck_since_q <= (swap_i ? '0 : stuck_since_q) | (smp_valid_q ? event_stuck_q : '0);
        mis_since_q   <= (swap_i ? '0 : mis_since_q) | (smp_valid_q ? event_mis_q : '0);
      end
      if (swap_i) begin
        excluded_q <= ~ch_enable_i | stuck_since_q | mis_since_q;
      end
    end
  end

  assign locked_o     = locked_q;
  assign phase_o      = phase_q;
  assign period_o     = period_q;
  assign smp_valid_o  = smp_valid_q;
  assign smp_idx_o    = smp_idx_q;
  assign smp_data_o   = smp_data_q;
  assign excluded_o   = excluded_q;
  assign mask_sat_o   = mask_sat_q;
  assign mask_stuck_o = mask_stuck_q;
  assign mask_mis_o   = mask_mis_q;

  // Assertions
  // The sampled-value functions flop rst_ni through the disable clause, which
  // lint reports as a mixed sync and async use.
  /* verilator lint_off SYNCASYNCNET */
  `NBF_ASSERT(SampleInPhase0, smp_valid_q |-> locked_q && !phase_q)
  `NBF_ASSERT(QueryInPhase1, query_i |-> locked_q && phase_q)
  `NBF_ASSERT(SwapInPhase1, swap_i |-> locked_q && phase_q)
  `NBF_ASSERT(LockInPhase0, $rose(locked_q) |-> !phase_q && period_q == '0)
  `NBF_ASSERT(PhaseAlternates, locked_q && $past(locked_q) |-> phase_q != $past(phase_q))
  // verilog_format: off
  `NBF_ASSERT(PeriodSteps,
              locked_q && !phase_q && $past(locked_q) |-> period_q == $past(period_q + 1'b1))
  // verilog_format: on
  `NBF_ASSERT(PeriodHolds, locked_q && phase_q |-> period_q == $past(period_q))
  `NBF_ASSERT(PeriodZeroUnlocked, !locked_q |-> period_q == '0)
  `NBF_ASSERT(SampleIndex, smp_valid_q |-> smp_idx_q + 1'b1 == period_q)
  // Phase lock
  // verilog_format: off
  `NBF_ASSERT(WindowFromEnableWrite,
              lock_state_q != LockIdle && $past(lock_state_q == LockIdle)
              |-> $past(enable_i) && !$past(enable_i, 2))
  `NBF_ASSERT(WindowNeedsEnable,
              lock_state_q != LockIdle && lock_state_q != LockHeld |-> $past(enable_i))
  `NBF_ASSERT(LockNeedsEnable,
              lock_state_q == LockHeld && $past(lock_state_q != LockHeld) |-> $past(enable_i))
  `NBF_ASSERT(HoldOnlyKeeps,
              lock_state_q == LockHeld && $past(lock_state_q == LockHeld)
              |-> $past(enable_i || hold_i))
  // verilog_format: on
  `NBF_ASSERT(ReleaseWhenIdle, locked_q && !enable_i && !hold_i |=> !locked_q)
  `NBF_ASSERT(LockedMatchesState, locked_q == (lock_state_q == LockHeld))
  `NBF_ASSERT(SumsBounded,
              even_sum_q <= SumW'(NCH * LockCycles / 2) && odd_sum_q <= SumW'(NCH * LockCycles / 2))
  `NBF_ASSERT_KNOWN(SampleValidKnown, smp_valid_q)
  `NBF_ASSERT_KNOWN(LockedKnown, locked_q)
  /* verilator lint_on SYNCASYNCNET */

endmodule
