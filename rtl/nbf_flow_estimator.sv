// Nagoya-BF color-flow estimator
//
// The final sums of a packet come one depth and beam per cycle. We add the
// sums of the last W depths of the beam, take log2 of the lag-zero sum and
// normalize the lag-one sum so that its larger part has its leading one at
// bit 21. A CORDIC then gives the phase and the magnitude of the lag-one sum,
// and the log2 of the magnitude gets the shift and the CORDIC gain taken back
// out. Every result leaves exactly FlowEstLat cycles after its sums.
module nbf_flow_estimator
  import nbf_flow_pkg::*;
#(
    parameter int unsigned NBEAM = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Final sums of the last member
    input logic                        start_i,
    input flow_line_t                  line_i,
    input logic                        sum_valid_i,
    input flow_sums_t                  sum_i,
    input logic       [           1:0] sum_beam_i,
    input logic       [FlowDepthW-1:0] sum_depth_i,
    input logic                        eol_i,
    input flow_eol_t                   eol_info_i,

    // Estimates
    output logic                        start_o,
    output flow_line_t                  line_o,
    output logic                        est_valid_o,
    output flow_est_t                   est_o,
    output logic       [           1:0] est_beam_o,
    output logic       [FlowDepthW-1:0] est_depth_o,
    output logic                        eol_o,
    output flow_eol_t                   eol_info_o
);

  // Reset, retimed at the entry of the unit
  logic rst_n;

  nbf_rst_retime u_rst_retime (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  `include "nbf_assert.svh"

  localparam int unsigned BeamW = 2;
  // W of 1, 2, 4 or 8
  localparam int unsigned RangeMax = 8;
  localparam int unsigned HistoryDepth = RangeMax - 1;
  localparam int unsigned PairW = FlowR0W + 1;
  localparam int unsigned LeadW = $clog2(FlowAvgW);
  localparam int unsigned ShiftW = LeadW + 1;
  localparam int unsigned LogCalcW = FlowLogW + 2;
  localparam int unsigned LogLat = 2;
  localparam int unsigned CordicLat = FlowCordicIters + 1;
  // One stage at the entry, two for the average and three for the
  // normalization, then the CORDIC, log2 of the magnitude and one for the
  // final arithmetic. The result is held in the first of the output stages.
  localparam int unsigned CordicStage = 6;
  localparam int unsigned SideStages = CordicLat + LogLat + 1;
  localparam int unsigned ResultStage = CordicStage + SideStages;
  localparam int unsigned OutStages = FlowEstLat - ResultStage + 1;
  localparam int unsigned EolQueue = 2;
  localparam logic [LeadW-1:0] NormLead = LeadW'(FlowNormBit);
  localparam int unsigned PhaseDrop = FlowAngleW - FlowPhaseW;
  localparam int unsigned PhaseHalf = 1 << (PhaseDrop - 1);
  localparam logic signed [LogCalcW-1:0] GainLog = LogCalcW'(FlowCordicGainLog);

  typedef logic signed [PairW-1:0] pair_t;
  typedef logic signed [FlowAvgW-1:0] avg_t;

  // Both shifts are exact, because the larger part ends up in 2^21 .. 2^22
  function automatic logic signed [FlowCordicInW-1:0] normalize(input avg_t value,
                                                                input logic [LeadW-1:0] lead);
    if (lead > NormLead) begin
      normalize = FlowCordicInW'(value >>> (lead - NormLead));
    end else begin
      normalize = FlowCordicInW'(value) <<< (NormLead - lead);
    end
  endfunction

  function automatic logic [FlowLogW-1:0] clamp_log(input logic signed [LogCalcW-1:0] value);
    clamp_log = (value < 0) ? '0 : FlowLogW'(value);
  endfunction

  // Line descriptor
  flow_line_t                line_q;
  logic       [RangeMax-1:0] range_mask;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      line_q <= '0;
    end else if (start_i) begin
      line_q <= line_i;
    end
  end

  for (genvar k = 0; k < RangeMax; k++) begin : g_mask
    assign range_mask[k] = k < (1 << line_q.cfg.range_log2);
  end

  // Sums and line start, registered at the entry
  // The history and the first stage see them one cycle late but read the line
  // descriptor as it is, which is safe because a start never comes in the
  // same cycle as a sum.
  logic                  entry_start_q;
  logic                  entry_valid_q;
  flow_sums_t            entry_sum_q;
  logic [     BeamW-1:0] entry_beam_q;
  logic [FlowDepthW-1:0] entry_depth_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      entry_start_q <= 1'b0;
      entry_valid_q <= 1'b0;
    end else begin
      entry_start_q <= start_i;
      entry_valid_q <= sum_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_valid_i) begin
      entry_sum_q   <= sum_i;
      entry_beam_q  <= sum_beam_i;
      entry_depth_q <= sum_depth_i;
    end
  end

  // Sums of the previous depths of each beam, newest first
  flow_sums_t history_q[       NBEAM] [HistoryDepth];
  flow_sums_t history  [HistoryDepth];
  flow_sums_t term     [    RangeMax];

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < NBEAM; b++) begin
      if (entry_start_q) begin
        for (int k = 0; k < HistoryDepth; k++) begin
          history_q[b][k] <= '0;
        end
      end else if (entry_valid_q && entry_beam_q == BeamW'(b)) begin
        history_q[b][0] <= entry_sum_q;
        for (int k = 1; k < HistoryDepth; k++) begin
          history_q[b][k] <= history_q[b][k-1];
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < HistoryDepth; k++) begin
      history[k] = '0;
      for (int b = 0; b < NBEAM; b++) begin
        if (entry_beam_q == BeamW'(b)) begin
          history[k] = history_q[b][k];
        end
      end
    end
    term[0] = entry_sum_q;
    for (int k = 1; k < RangeMax; k++) begin
      term[k] = range_mask[k] ? history[k-1] : '0;
    end
  end

  // Range average, pairs first
  logic                       av1_valid_q;
  logic  [         BeamW-1:0] av1_beam_q;
  logic  [    FlowDepthW-1:0] av1_depth_q;
  logic  [FlowRangeLog2W-1:0] av1_range_q;
  logic  [      FlowLogW-1:0] av1_threshold_q;
  logic                       av1_sat_q;
  logic  [         PairW-1:0] av1_r0_q        [RangeMax/2];
  pair_t                      av1_r1_re_q     [RangeMax/2];
  pair_t                      av1_r1_im_q     [RangeMax/2];
  logic                       term_sat;

  always_comb begin
    term_sat = 1'b0;
    for (int k = 0; k < RangeMax; k++) begin
      term_sat = term_sat | term[k].sat;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      av1_valid_q <= 1'b0;
    end else begin
      av1_valid_q <= entry_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (entry_valid_q) begin
      av1_beam_q <= entry_beam_q;
      av1_depth_q <= entry_depth_q;
      av1_range_q <= line_q.cfg.range_log2;
      av1_threshold_q <= line_q.cfg.threshold;
      av1_sat_q <= term_sat;
      for (int k = 0; k < RangeMax / 2; k++) begin
        av1_r0_q[k] <= PairW'(term[2*k].r0) + PairW'(term[2*k+1].r0);
        av1_r1_re_q[k] <= pair_t'(term[2*k].r1_re) + pair_t'(term[2*k+1].r1_re);
        av1_r1_im_q[k] <= pair_t'(term[2*k].r1_im) + pair_t'(term[2*k+1].r1_im);
      end
    end
  end

  // Range average, totals
  logic                      av2_valid_q;
  logic [         BeamW-1:0] av2_beam_q;
  logic [    FlowDepthW-1:0] av2_depth_q;
  logic [FlowRangeLog2W-1:0] av2_range_q;
  logic [      FlowLogW-1:0] av2_threshold_q;
  logic                      av2_sat_q;
  logic [      FlowAvgW-1:0] av2_r0_q;
  avg_t                      av2_r1_re_q;
  avg_t                      av2_r1_im_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      av2_valid_q <= 1'b0;
    end else begin
      av2_valid_q <= av1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (av1_valid_q) begin
      av2_beam_q <= av1_beam_q;
      av2_depth_q <= av1_depth_q;
      av2_range_q <= av1_range_q;
      av2_threshold_q <= av1_threshold_q;
      av2_sat_q <= av1_sat_q;
      av2_r0_q <= (FlowAvgW'(av1_r0_q[0]) + FlowAvgW'(av1_r0_q[1])) +
                  (FlowAvgW'(av1_r0_q[2]) + FlowAvgW'(av1_r0_q[3]));
      av2_r1_re_q <= (avg_t'(av1_r1_re_q[0]) + avg_t'(av1_r1_re_q[1])) +
                     (avg_t'(av1_r1_re_q[2]) + avg_t'(av1_r1_re_q[3]));
      av2_r1_im_q <= (avg_t'(av1_r1_im_q[0]) + avg_t'(av1_r1_im_q[1])) +
                     (avg_t'(av1_r1_im_q[2]) + avg_t'(av1_r1_im_q[3]));
    end
  end

  // Log2 of the lag-zero sum, ready for the shift stage
  logic [FlowLogW-1:0] log_r0_raw;

  nbf_flow_log2 #(
      .WIDTH(FlowAvgW)
  ) u_log_r0 (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .value_i(av2_r0_q),
      .log_o  (log_r0_raw)
  );

  // Magnitudes of the lag-one parts
  logic                      nm1_valid_q;
  logic [         BeamW-1:0] nm1_beam_q;
  logic [    FlowDepthW-1:0] nm1_depth_q;
  logic [FlowRangeLog2W-1:0] nm1_range_q;
  logic [      FlowLogW-1:0] nm1_threshold_q;
  logic                      nm1_sat_q;
  avg_t                      nm1_r1_re_q;
  avg_t                      nm1_r1_im_q;
  logic [      FlowAvgW-1:0] nm1_abs_re_q;
  logic [      FlowAvgW-1:0] nm1_abs_im_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      nm1_valid_q <= 1'b0;
    end else begin
      nm1_valid_q <= av2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (av2_valid_q) begin
      nm1_beam_q <= av2_beam_q;
      nm1_depth_q <= av2_depth_q;
      nm1_range_q <= av2_range_q;
      nm1_threshold_q <= av2_threshold_q;
      nm1_sat_q <= av2_sat_q;
      nm1_r1_re_q <= av2_r1_re_q;
      nm1_r1_im_q <= av2_r1_im_q;
      nm1_abs_re_q <= (av2_r1_re_q < 0) ? FlowAvgW'(-av2_r1_re_q) : FlowAvgW'(av2_r1_re_q);
      nm1_abs_im_q <= (av2_r1_im_q < 0) ? FlowAvgW'(-av2_r1_im_q) : FlowAvgW'(av2_r1_im_q);
    end
  end

  // Leading one of the larger part, which is the leading one of both ORed
  logic [      FlowAvgW-1:0] either;
  logic [         LeadW-1:0] lead;
  logic                      nm2_valid_q;
  logic [         BeamW-1:0] nm2_beam_q;
  logic [    FlowDepthW-1:0] nm2_depth_q;
  logic [FlowRangeLog2W-1:0] nm2_range_q;
  logic [      FlowLogW-1:0] nm2_threshold_q;
  logic                      nm2_sat_q;
  logic                      nm2_zero_q;
  logic [         LeadW-1:0] nm2_lead_q;
  avg_t                      nm2_r1_re_q;
  avg_t                      nm2_r1_im_q;

  assign either = nm1_abs_re_q | nm1_abs_im_q;

  always_comb begin
    lead = '0;
    for (int k = 0; k < FlowAvgW; k++) begin
      if (either[k]) begin
        lead = LeadW'(k);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      nm2_valid_q <= 1'b0;
    end else begin
      nm2_valid_q <= nm1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (nm1_valid_q) begin
      nm2_beam_q <= nm1_beam_q;
      nm2_depth_q <= nm1_depth_q;
      nm2_range_q <= nm1_range_q;
      nm2_threshold_q <= nm1_threshold_q;
      nm2_sat_q <= nm1_sat_q;
      nm2_zero_q <= either == '0;
      nm2_lead_q <= lead;
      nm2_r1_re_q <= nm1_r1_re_q;
      nm2_r1_im_q <= nm1_r1_im_q;
    end
  end

  // Shift of the lag-one sum, power and threshold
  typedef struct packed {
    logic [BeamW-1:0]         beam;
    logic [FlowDepthW-1:0]    depth;
    logic                     sat;
    logic                     below;
    logic                     zero;
    logic signed [ShiftW-1:0] scale;
    logic [FlowLogW-1:0]      log_r0;
  } side_t;

  logic signed [     LogCalcW-1:0] log_r0_wide;
  logic signed [     LogCalcW-1:0] range_log;
  logic signed [     LogCalcW-1:0] log_r0_calc;
  logic        [     FlowLogW-1:0] log_r0;
  side_t                           side_d;
  logic                            nm3_valid_q;
  logic signed [FlowCordicInW-1:0] nm3_x_q;
  logic signed [FlowCordicInW-1:0] nm3_y_q;

  assign log_r0_wide = LogCalcW'(log_r0_raw);
  assign range_log = LogCalcW'(nm2_range_q) << 8;
  assign log_r0_calc = log_r0_wide - range_log;
  assign log_r0 = clamp_log(log_r0_calc);

  always_comb begin
    side_d.beam = nm2_beam_q;
    side_d.depth = nm2_depth_q;
    side_d.sat = nm2_sat_q;
    side_d.below = log_r0 < nm2_threshold_q;
    side_d.zero = nm2_zero_q;
    side_d.scale = ShiftW'(nm2_lead_q) - ShiftW'(NormLead) - ShiftW'(nm2_range_q);
    side_d.log_r0 = log_r0;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      nm3_valid_q <= 1'b0;
    end else begin
      nm3_valid_q <= nm2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (nm2_valid_q) begin
      nm3_x_q <= normalize(nm2_r1_re_q, nm2_lead_q);
      nm3_y_q <= normalize(nm2_r1_im_q, nm2_lead_q);
    end
  end

  // Side data waits beside the CORDIC and log2 of the magnitude
  side_t side_q[SideStages];

  always_ff @(posedge clk_i) begin
    side_q[0] <= side_d;
    for (int k = 1; k < SideStages; k++) begin
      side_q[k] <= side_q[k-1];
    end
  end

  // Phase and magnitude
  logic                          cordic_valid;
  logic signed [FlowCordicW-1:0] cordic_x;
  logic        [ FlowAngleW-1:0] cordic_z;

  nbf_flow_cordic u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(nm3_valid_q && !side_q[0].zero),
      .x_i    (nm3_x_q),
      .y_i    (nm3_y_q),
      .valid_o(cordic_valid),
      .x_o    (cordic_x),
      .z_o    (cordic_z)
  );

  logic [FlowLogW-1:0] log_x;
  logic [FlowPhaseW-1:0] phase_round;
  logic [FlowPhaseW-1:0] phase_q[LogLat];

  nbf_flow_log2 #(
      .WIDTH(FlowCordicW)
  ) u_log_r1 (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .value_i(cordic_x),
      .log_o  (log_x)
  );

  // Phase rounded to 16 bits of a turn
  assign phase_round = FlowPhaseW'((cordic_z + FlowAngleW'(PhaseHalf)) >> PhaseDrop);

  always_ff @(posedge clk_i) begin
    phase_q[0] <= phase_round;
    for (int k = 1; k < LogLat; k++) begin
      phase_q[k] <= phase_q[k-1];
    end
  end

  // Magnitude log with the shift, the range and the CORDIC gain taken out
  side_t                      side_last;
  logic signed [LogCalcW-1:0] log_r1_calc;
  flow_est_t                  result;

  assign side_last = side_q[SideStages-1];
  logic signed [LogCalcW-1:0] log_x_wide;
  logic signed [LogCalcW-1:0] scale_log;

  assign log_x_wide  = LogCalcW'(log_x);
  assign scale_log   = LogCalcW'(side_last.scale) <<< 8;
  assign log_r1_calc = log_x_wide + scale_log - GainLog;

  always_comb begin
    result = '0;
    result.phase = side_last.zero ? '0 : phase_q[LogLat-1];
    result.log_r0 = side_last.log_r0;
    result.log_r1 = side_last.zero ? '0 : clamp_log(log_r1_calc);
    result.flags.below_threshold = side_last.below;
    result.flags.sat = side_last.sat;
  end

  // Results, delayed to the unit latency
  flow_est_t                  out_est_q  [OutStages];
  logic      [     BeamW-1:0] out_beam_q [OutStages];
  logic      [FlowDepthW-1:0] out_depth_q[OutStages];
  logic      [FlowEstLat-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[FlowEstLat-2:0], sum_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    out_est_q[0]   <= result;
    out_beam_q[0]  <= side_last.beam;
    out_depth_q[0] <= side_last.depth;
    for (int k = 1; k < OutStages; k++) begin
      out_est_q[k]   <= out_est_q[k-1];
      out_beam_q[k]  <= out_beam_q[k-1];
      out_depth_q[k] <= out_depth_q[k-1];
    end
  end

  assign est_valid_o = valid_q[FlowEstLat-1];
  assign est_o = out_est_q[OutStages-1];
  assign est_beam_o = out_beam_q[OutStages-1];
  assign est_depth_o = out_depth_q[OutStages-1];

  // Line saturation, from the sums themselves because each depth averages in
  // its own sums
  logic line_sat_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      line_sat_q <= 1'b0;
    end else if (start_i) begin
      line_sat_q <= 1'b0;
    end else if (sum_valid_i && sum_i.sat) begin
      line_sat_q <= 1'b1;
    end
  end

  // Line events. Lines start at least 32 cycles apart, so the held descriptor
  // covers the delay, but a short line can end 16 cycles after the one before.
  logic      [        FlowEstLat-1:0] start_delay_q;
  logic      [        FlowEstLat-1:0] eol_delay_q;
  flow_eol_t                          eol_push;
  flow_eol_t                          eol_head;
  flow_eol_t                          eol_info_q;
  logic                               eol_pop;
  logic                               eol_queue_full;
  logic                               eol_queue_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  // The queue count is only used by its own checks
  logic      [$clog2(EolQueue+1)-1:0] eol_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    eol_push = eol_info_i;
    eol_push.flags.flow_sat = eol_info_i.flags.flow_sat | line_sat_q;
  end

  assign eol_pop = eol_delay_q[FlowEstLat-2];

  nbf_fifo #(
      .WIDTH($bits(flow_eol_t)),
      .DEPTH(EolQueue)
  ) u_eol_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .push_i (eol_i),
      .data_i (eol_push),
      .pop_i  (eol_pop),
      .data_o (eol_head),
      .full_o (eol_queue_full),
      .empty_o(eol_queue_empty),
      .count_o(eol_queue_count)
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      start_delay_q <= '0;
      eol_delay_q <= '0;
      eol_info_q <= '0;
    end else begin
      start_delay_q <= {start_delay_q[FlowEstLat-2:0], start_i};
      eol_delay_q   <= {eol_delay_q[FlowEstLat-2:0], eol_i};
      if (eol_pop) begin
        eol_info_q <= eol_head;
      end
    end
  end

  assign start_o = start_delay_q[FlowEstLat-1];
  assign line_o = line_q;
  assign eol_o = eol_delay_q[FlowEstLat-1];
  assign eol_info_o = eol_info_q;

`ifndef SYNTHESIS
  // Expected depth of every beam, for the order check
  logic [FlowDepthW-1:0] next_depth_q[NBEAM];
  logic [FlowDepthW-1:0] expected_depth;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NBEAM; b++) begin
        next_depth_q[b] <= '0;
      end
    end else begin
      for (int b = 0; b < NBEAM; b++) begin
        if (start_i) begin
          next_depth_q[b] <= '0;
        end else if (sum_valid_i && sum_beam_i == BeamW'(b)) begin
          next_depth_q[b] <= sum_depth_i + 1'b1;
        end
      end
    end
  end

  always_comb begin
    expected_depth = '0;
    for (int b = 0; b < NBEAM; b++) begin
      if (sum_beam_i == BeamW'(b)) begin
        expected_depth = next_depth_q[b];
      end
    end
  end

  `NBF_ASSERT(SumDepthInOrder, sum_valid_i |-> sum_depth_i == expected_depth)
`endif

  if (OutStages < 2) begin : g_latency_check
    $error("nbf_flow_estimator: FlowEstLat %0d too short", FlowEstLat);
  end

  // Line events
  `NBF_ASSERT_KNOWN(StartKnown, start_i)
  `NBF_ASSERT_KNOWN(SumValidKnown, sum_valid_i)
  `NBF_ASSERT_KNOWN(EolKnown, eol_i)
  `NBF_ASSERT(OneEventPerCycle, $onehot0({start_i, sum_valid_i, eol_i}))
  `NBF_ASSERT(StartOneInFlight, start_i |-> start_delay_q == '0)
  `NBF_ASSERT(EolQueueRoom, eol_i |-> !eol_queue_full)
  `NBF_ASSERT(EolQueued, eol_pop |-> !eol_queue_empty)

  // Sums
  `NBF_ASSERT(SumKnown, sum_valid_i |-> !$isunknown({sum_i, sum_beam_i, sum_depth_i}))
  `NBF_ASSERT(SumBeamInRange, sum_valid_i |-> 32'(sum_beam_i) < NBEAM)

  // Stages line up with the valid chain
  `NBF_ASSERT(CordicAligned,
              cordic_valid |-> valid_q[CordicStage+CordicLat-1] && !side_q[CordicLat].zero)
  `NBF_ASSERT(ResultKnown, est_valid_o |-> !$isunknown({est_o, est_beam_o, est_depth_o}))

endmodule
