// Complex mixer of the I/Q and color-flow processor
//
// One phase accumulator serves every beam lane and restarts at phase 0 with a
// line's first data beat. We look the table up ahead of time, cosine in the
// cycle after a beat and sine in the cycles after that, so a beat only picks
// registered values. Each lane then has one multiplier, which forms x * cos in
// the first cycle of the beat's slot and x * (-sin) in the second.
module nbf_flow_mixer
  import nbf_flow_pkg::*;
#(
    parameter int unsigned NBEAM = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // From the framer
    input logic                       start_i,
    input flow_line_t                 line_i,
    input logic                       data_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // A reduced build leaves the upper lanes of a beat unread
    input logic       [FlowDataW-1:0] data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       eol_i,
    input flow_eol_t                  eol_info_i,

    // To the decimator
    output logic                   start_o,
    output flow_line_t             line_o,
    output logic                   sample_valid_o,
    output flow_iq_t   [NBEAM-1:0] sample_o,
    output logic                   eol_o,
    output flow_eol_t              eol_info_o
);

  // Reset, retimed at the entry of the unit
  logic rst_n;

  nbf_rst_retime u_rst_retime (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  `include "nbf_assert.svh"

  localparam int unsigned TableIdxW = $clog2(FlowSinQuarter + 1);
  localparam int unsigned TableW = FlowSampleW - 1;
  localparam int unsigned OffsetW = FlowSinIdxW - 2;
  localparam int unsigned ProductW = 2 * FlowSampleW;

  localparam logic [TableIdxW-1:0] Quarter = TableIdxW'(FlowSinQuarter);
  localparam logic signed [FlowSampleW-1:0] CosAtZero = FlowSampleW'(FlowSinScale);
  localparam logic signed [FlowSampleW-1:0] SampleMin = {1'b1, {(FlowSampleW - 1) {1'b0}}};
  localparam logic signed [ProductW-1:0] Half = ProductW'(1 << (FlowMixShift - 1));
  localparam logic signed [ProductW-1:0] MixMax = ProductW'(FlowSinScale);

  // Rounded table index of a phase, (phase + 2^11) >> 12
  function automatic logic [FlowSinIdxW-1:0] table_index(input logic [FlowNcoW-1:0] phase);
    return phase[FlowNcoW-1-:FlowSinIdxW] + FlowSinIdxW'(phase[FlowNcoW-FlowSinIdxW-1]);
  endfunction

  // Product rounded, (p + 2^14) >>> 15, at full width and cut to a sample
  function automatic logic signed [ProductW-1:0] round_wide(
      input logic signed [ProductW-1:0] product);
    return (product + Half) >>> FlowMixShift;
  endfunction

  function automatic logic signed [FlowSampleW-1:0] round_product(
      input logic signed [ProductW-1:0] product);
    return FlowSampleW'(round_wide(product));
  endfunction

  // Line descriptor
  flow_line_t                line_q;
  logic                      line_open_q;
  logic                      first_q;
  logic       [FlowNcoW-1:0] demod_freq;
  logic       [         1:0] beams_log2;
  logic                      first_beat;

  assign demod_freq = start_i ? line_i.cfg.demod_freq : line_q.cfg.demod_freq;
  assign beams_log2 = start_i ? line_i.cfg.beams_log2 : line_q.cfg.beams_log2;
  assign first_beat = data_valid_i && (start_i || first_q);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      line_q      <= '0;
      line_open_q <= 1'b0;
      first_q     <= 1'b0;
    end else begin
      if (start_i) begin
        line_q <= line_i;
      end
      if (eol_i) begin
        line_open_q <= 1'b0;
      end else if (start_i) begin
        line_open_q <= 1'b1;
      end
      if (data_valid_i) begin
        first_q <= 1'b0;
      end else if (start_i) begin
        first_q <= 1'b1;
      end
    end
  end

  // Phase accumulator, two beats ahead of the table index
  logic [   FlowNcoW-1:0] phase_q;
  logic [FlowSinIdxW-1:0] index_q;
  logic                   after_beat_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      phase_q      <= '0;
      index_q      <= '0;
      after_beat_q <= 1'b0;
    end else begin
      after_beat_q <= data_valid_i;
      if (first_beat) begin
        index_q <= table_index(demod_freq);
        phase_q <= demod_freq << 1;
      end else if (data_valid_i) begin
        index_q <= table_index(phase_q);
        phase_q <= phase_q + demod_freq;
      end
    end
  end

  // Table lookup for the next beat
  logic        [            1:0] quadrant;
  logic        [    OffsetW-1:0] offset;
  logic        [  TableIdxW-1:0] direct;
  logic        [  TableIdxW-1:0] mirror;
  logic        [  TableIdxW-1:0] table_addr;
  logic        [     TableW-1:0] table_value;
  logic signed [FlowSampleW-1:0] table_pos;
  logic signed [FlowSampleW-1:0] cos_lookup;
  logic signed [FlowSampleW-1:0] minus_sin_lookup;

  assign quadrant = index_q[FlowSinIdxW-1-:2];
  assign offset = index_q[OffsetW-1:0];
  assign direct = TableIdxW'(offset);
  assign mirror = Quarter - TableIdxW'(offset);
  assign table_addr = (after_beat_q ^ quadrant[0]) ? mirror : direct;

  nbf_flow_sincos u_sincos (
      .index_i(table_addr),
      .value_o(table_value)
  );

  assign table_pos = $signed({1'b0, table_value});
  assign cos_lookup = (quadrant[1] ^ quadrant[0]) ? -table_pos : table_pos;
  assign minus_sin_lookup = quadrant[1] ? table_pos : -table_pos;

  logic signed [FlowSampleW-1:0] next_cos_q;

  always_ff @(posedge clk_i) begin
    if (after_beat_q) begin
      next_cos_q <= cos_lookup;
    end
  end

  // Slot timing, one flag per stage after the beat
  logic [2:0] slot_q;
  logic       sample_valid_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      slot_q         <= '0;
      sample_valid_q <= 1'b0;
    end else begin
      slot_q         <= {slot_q[1:0], data_valid_i};
      sample_valid_q <= slot_q[2];
    end
  end

  // Multiplier operand, cosine then minus sine
  logic signed [FlowSampleW-1:0] factor_q;
  logic signed [FlowSampleW-1:0] minus_sin_q;

  always_ff @(posedge clk_i) begin
    if (first_beat) begin
      factor_q    <= CosAtZero;
      minus_sin_q <= '0;
    end else if (data_valid_i) begin
      factor_q    <= next_cos_q;
      minus_sin_q <= minus_sin_lookup;
    end else if (slot_q[0]) begin
      factor_q <= minus_sin_q;
    end
  end

  // Lanes
  logic [NBEAM-1:0] lane_used;
  flow_iq_t [NBEAM-1:0] sample_q;

  for (genvar lane = 0; lane < NBEAM; lane++) begin : gen_lane
    logic signed [FlowSampleW-1:0] x_q;
    logic signed [   ProductW-1:0] product_q;
    logic signed [FlowSampleW-1:0] i_q;

    assign lane_used[lane] = lane < (1 << beams_log2);

    always_ff @(posedge clk_i) begin
      if (data_valid_i) begin
        x_q <= lane_used[lane] ? $signed(data_i[lane*FlowSampleW+:FlowSampleW]) : '0;
      end
      if (slot_q[0] || slot_q[1]) begin
        product_q <= x_q * factor_q;
      end
      if (slot_q[1]) begin
        i_q <= round_product(product_q);
      end
      if (slot_q[2]) begin
        sample_q[lane].i <= i_q;
        sample_q[lane].q <= round_product(product_q);
      end
    end

    // The table stays within 32767, so the rounded products never saturate
    `NBF_ASSERT(MixInRange,
                (slot_q[1] || slot_q[2]) |-> round_wide(
                    product_q
                ) >= -MixMax && round_wide(
                    product_q
                ) <= MixMax)
    `NBF_ASSERT(MixSymmetric,
                sample_valid_q |-> sample_q[lane].i != SampleMin && sample_q[lane].q != SampleMin)
  end

  // Start and end-of-line strobes, their payload held from the input
  logic      [FlowMixLat-1:0] start_pipe_q;
  logic      [FlowMixLat-1:0] eol_pipe_q;
  flow_eol_t                  eol_info_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      start_pipe_q <= '0;
      eol_pipe_q   <= '0;
      eol_info_q   <= '0;
    end else begin
      start_pipe_q <= {start_pipe_q[FlowMixLat-2:0], start_i};
      eol_pipe_q   <= {eol_pipe_q[FlowMixLat-2:0], eol_i};
      if (eol_i) begin
        eol_info_q <= eol_info_i;
      end
    end
  end

  assign start_o = start_pipe_q[FlowMixLat-1];
  assign line_o = line_q;
  assign sample_valid_o = sample_valid_q;
  assign sample_o = sample_q;
  assign eol_o = eol_pipe_q[FlowMixLat-1];
  assign eol_info_o = eol_info_q;

  // Input events
  `NBF_ASSERT(BeatSpacing, data_valid_i |=> !data_valid_i)
  `NBF_ASSERT(DataNotWithEol, !(data_valid_i && eol_i))
  `NBF_ASSERT(StartBetweenLines, start_i |-> !line_open_q)
  `NBF_ASSERT(DataInLine, data_valid_i |-> line_open_q || start_i)
  `NBF_ASSERT(EolInLine, eol_i |-> line_open_q || start_i)
  `NBF_ASSERT(BeamsLegal, start_i |-> line_i.cfg.beams_log2 <= 2'd2)

  // Held payloads are read before the next event replaces them
  `NBF_ASSERT(StartNotInFlight, start_i |-> start_pipe_q == '0)
  `NBF_ASSERT(EolNotInFlight, eol_i |-> eol_pipe_q == '0)

  // Outputs keep the input order and spacing
  `NBF_ASSERT(SampleSpacing, sample_valid_o |=> !sample_valid_o)
  `NBF_ASSERT(SampleLatency, data_valid_i |-> ##FlowMixLat sample_valid_o)
  `NBF_ASSERT_KNOWN(StartKnown, start_o)
  `NBF_ASSERT_KNOWN(SampleValidKnown, sample_valid_o)
  `NBF_ASSERT_KNOWN(EolKnown, eol_o)
  `NBF_ASSERT_KNOWN(SampleKnown, sample_valid_o ? sample_o : '0)
  `NBF_COVER(FirstBeatWithStart, start_i && data_valid_i)
  `NBF_COVER(EmptyLine, start_i && eol_i)

endmodule
