// Channel sums and beam gain. Every engine's contributions go through an adder
// tree, and two more trees count its active and included lanes. We then apply
// the gain NA * R[NI] and the output shift in six stages and gather the even
// and odd beams of an output into one beat, with the token delayed to match.
`include "nbf_assert.svh"

module nbf_sum
  import nbf_pkg::*;
#(
    parameter  int unsigned NCH   = 64,
    parameter  int unsigned NBEAM = 4,
    localparam int unsigned NENG  = NBEAM / 2
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           eng_valid_i,
    input  logic                           eng_sel_i,
    input  logic   [NENG*NCH*ContribW-1:0] contrib_i,
    input  logic   [         NENG*NCH-1:0] active_i,
    input  logic   [         NENG*NCH-1:0] included_i,
    input  logic   [         NENG*NCH-1:0] sat_i,
    input  logic                           tok_valid_i,
    input  token_t                         tok_i,
    output logic                           beat_valid_o,
    output logic   [         OutDataW-1:0] beat_data_o,
    output logic                           beat_sat_o,
    output logic                           beat_noch_o,
    output logic                           tok_valid_o,
    output token_t                         tok_o
);

  // Reset, retimed at the entry of the unit
  logic rst_n;

  nbf_rst_retime u_rst_retime (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned Levels = $clog2(NCH);
  localparam int unsigned TreeLatency = (Levels + 1) / 2;
  localparam int unsigned GainLatency = 6;
  localparam int unsigned FlagStages = GainLatency - 1;
  localparam int unsigned CtrlDepth = TreeLatency + GainLatency;
  localparam int unsigned Latency = CtrlDepth + 2;

  localparam int unsigned SumW = ContribW + Levels;
  localparam int unsigned CountTreeW = 2 + Levels;
  localparam int unsigned CountW = $clog2(NCH + 1);
  localparam int unsigned GainW = CountW + RecipW;
  localparam int unsigned GainLowW = GainW / 2;
  localparam int unsigned GainHighW = GainW - GainLowW;
  localparam int unsigned PartW = SumW + GainHighW + 1;
  localparam int unsigned ProductW = SumW + GainW + 1;
  localparam int unsigned RoundShift = 19;
  localparam int unsigned ShiftedW = ProductW - RoundShift;

  localparam logic signed [ShiftedW-1:0] SampleMax = ShiftedW'((1 << (BeatW - 1)) - 1);
  localparam logic signed [ShiftedW-1:0] SampleMin = -ShiftedW'(1 << (BeatW - 1));
  localparam logic signed [ShiftedW-1:0] HalfLsb = ShiftedW'(1);

  // Reciprocal table
  // Entry k-1 holds R[k] = floor(65536/k + 1/2). The table is computed at
  // elaboration, so the divide never reaches the netlist.
  localparam int unsigned RecipEntries = 64;
  localparam int unsigned RecipIndexW = $clog2(RecipEntries);

  function automatic logic [RecipEntries*RecipW-1:0] recip_table();
    logic [RecipEntries*RecipW-1:0] entries;
    for (int k = 1; k <= RecipEntries; k++) begin
      entries[(k-1)*RecipW+:RecipW] = RecipW'((2 * 65536 + k) / (2 * k));
    end
    return entries;
  endfunction

  localparam logic [RecipEntries*RecipW-1:0] RecipTable = recip_table();

  // Control that travels with the data
  typedef struct packed {
    logic              valid;
    logic              sel;
    logic [ShiftW-1:0] out_shift;
    logic [1:0]        beams_log2;
  } ctrl_t;

  ctrl_t              ctrl_in;
  ctrl_t              ctrl_q       [CtrlDepth];
  logic  [ShiftW-1:0] out_shift_q;
  logic  [       1:0] beams_log2_q;

  always_comb begin
    ctrl_in.valid      = eng_valid_i;
    ctrl_in.sel        = eng_sel_i;
    ctrl_in.out_shift  = tok_valid_i ? tok_i.out_shift : out_shift_q;
    ctrl_in.beams_log2 = tok_valid_i ? tok_i.beams_log2 : beams_log2_q;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      out_shift_q  <= '0;
      beams_log2_q <= '0;
      for (int stage = 0; stage < CtrlDepth; stage++) begin
        ctrl_q[stage] <= '0;
      end
    end else begin
      out_shift_q  <= ctrl_in.out_shift;
      beams_log2_q <= ctrl_in.beams_log2;
      ctrl_q[0]    <= ctrl_in;
      for (int stage = 1; stage < CtrlDepth; stage++) begin
        ctrl_q[stage] <= ctrl_q[stage-1];
      end
    end
  end

  // Per-engine sums and gain
  logic [BeatW-1:0] sample[NENG];
  logic [NENG-1:0] sample_sat;
  logic [NENG-1:0] sample_noch;

  for (genvar e = 0; e < NENG; e++) begin : gen_engine
    logic        [     NCH*2-1:0] active_bits;
    logic        [     NCH*2-1:0] included_bits;
    logic signed [      SumW-1:0] tree_sum;
    // Counts are never negative, so the sign bit of the count trees is dropped.
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [CountTreeW-1:0] active_count;
    logic signed [CountTreeW-1:0] included_count;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                         lane_sat_q     [TreeLatency];

    for (genvar c = 0; c < NCH; c++) begin : gen_bits
      assign active_bits[2*c+:2]   = {1'b0, active_i[e*NCH+c]};
      assign included_bits[2*c+:2] = {1'b0, included_i[e*NCH+c]};
    end

    nbf_sum_tree #(
        .NIN    (NCH),
        .IW     (ContribW),
        .LATENCY(TreeLatency)
    ) u_contrib_tree (
        .clk_i (clk_i),
        .rst_ni(rst_n),
        .data_i(contrib_i[e*NCH*ContribW+:NCH*ContribW]),
        .sum_o (tree_sum)
    );

    nbf_sum_tree #(
        .NIN    (NCH),
        .IW     (2),
        .LATENCY(TreeLatency)
    ) u_active_tree (
        .clk_i (clk_i),
        .rst_ni(rst_n),
        .data_i(active_bits),
        .sum_o (active_count)
    );

    nbf_sum_tree #(
        .NIN    (NCH),
        .IW     (2),
        .LATENCY(TreeLatency)
    ) u_included_tree (
        .clk_i (clk_i),
        .rst_ni(rst_n),
        .data_i(included_bits),
        .sum_o (included_count)
    );

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        for (int stage = 0; stage < TreeLatency; stage++) begin
          lane_sat_q[stage] <= 1'b0;
        end
      end else begin
        lane_sat_q[0] <= |sat_i[e*NCH+:NCH];
        for (int stage = 1; stage < TreeLatency; stage++) begin
          lane_sat_q[stage] <= lane_sat_q[stage-1];
        end
      end
    end

    logic [CountW-1:0] num_active;
    logic [CountW-1:0] num_included;

    assign num_active   = active_count[CountW-1:0];
    assign num_included = included_count[CountW-1:0];

    // Reciprocal lookup
    logic        [RecipIndexW-1:0] recip_index;
    logic        [     RecipW-1:0] recip_q;
    logic        [     CountW-1:0] num_active_q;
    logic signed [       SumW-1:0] sum1_q;

    assign recip_index = RecipIndexW'(num_included - 1'b1);

    always_ff @(posedge clk_i) begin
      recip_q      <= RecipTable[recip_index*RecipW+:RecipW];
      num_active_q <= num_active;
      sum1_q       <= tree_sum;
    end

    // Gain
    logic        [GainW-1:0] gain_q;
    logic signed [ SumW-1:0] sum2_q;

    always_ff @(posedge clk_i) begin
      gain_q <= num_active_q * recip_q;
      sum2_q <= sum1_q;
    end

    // Split product
    logic signed [PartW-1:0] part_low_q;
    logic signed [PartW-1:0] part_high_q;

    always_ff @(posedge clk_i) begin
      part_low_q  <= sum2_q * $signed({1'b0, gain_q[GainLowW-1:0]});
      part_high_q <= sum2_q * $signed({1'b0, gain_q[GainW-1:GainLowW]});
    end

    // Product
    logic signed [ProductW-1:0] product_q;

    always_ff @(posedge clk_i) begin
      product_q <= (ProductW'(part_high_q) <<< GainLowW) + ProductW'(part_low_q);
    end

    // Output shift
    // We shift one place short of 20 + OUT_SHIFT here. Adding one and dropping
    // the last bit in the next stage then rounds half up exactly.
    logic        [         5:0] shift_amount;
    logic signed [ShiftedW-1:0] shifted_q;

    assign shift_amount = 6'(RoundShift) + 6'(ctrl_q[TreeLatency+3].out_shift);

    always_ff @(posedge clk_i) begin
      shifted_q <= ShiftedW'(product_q >>> shift_amount);
    end

    // Round, saturate and flag
    logic                       none_active_q    [FlagStages];
    logic                       none_included_q  [FlagStages];
    logic                       lane_sat_pipe_q  [FlagStages];
    logic signed [ShiftedW-1:0] rounded;
    logic                       round_sel;
    logic        [         1:0] round_beams_log2;
    logic                       beam_in_use;
    logic        [   BeatW-1:0] sample_q;
    logic                       sat_q;
    logic                       noch_q;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        for (int stage = 0; stage < FlagStages; stage++) begin
          none_active_q[stage]   <= 1'b0;
          none_included_q[stage] <= 1'b0;
          lane_sat_pipe_q[stage] <= 1'b0;
        end
      end else begin
        none_active_q[0]   <= num_active == '0;
        none_included_q[0] <= num_included == '0;
        lane_sat_pipe_q[0] <= lane_sat_q[TreeLatency-1];
        for (int stage = 1; stage < FlagStages; stage++) begin
          none_active_q[stage]   <= none_active_q[stage-1];
          none_included_q[stage] <= none_included_q[stage-1];
          lane_sat_pipe_q[stage] <= lane_sat_pipe_q[stage-1];
        end
      end
    end

    assign rounded          = (shifted_q + HalfLsb) >>> 1;
    assign round_sel        = ctrl_q[TreeLatency+FlagStages-1].sel;
    assign round_beams_log2 = ctrl_q[TreeLatency+FlagStages-1].beams_log2;
    assign beam_in_use      = (2 * e + 32'(round_sel)) < (1 << round_beams_log2);

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        sample_q <= '0;
        sat_q    <= 1'b0;
        noch_q   <= 1'b0;
      end else if (!beam_in_use || none_active_q[FlagStages-1]) begin
        sample_q <= '0;
        sat_q    <= 1'b0;
        noch_q   <= 1'b0;
      end else if (none_included_q[FlagStages-1]) begin
        sample_q <= '0;
        sat_q    <= 1'b0;
        noch_q   <= 1'b1;
      end else if (rounded > SampleMax) begin
        sample_q <= SampleMax[BeatW-1:0];
        sat_q    <= 1'b1;
        noch_q   <= 1'b0;
      end else if (rounded < SampleMin) begin
        sample_q <= SampleMin[BeatW-1:0];
        sat_q    <= 1'b1;
        noch_q   <= 1'b0;
      end else begin
        sample_q <= BeatW'(rounded);
        sat_q    <= lane_sat_pipe_q[FlagStages-1];
        noch_q   <= 1'b0;
      end
    end

    assign sample[e]      = sample_q;
    assign sample_sat[e]  = sat_q;
    assign sample_noch[e] = noch_q;
  end

  // Beat assembly
  // The even beams of an output arrive one cycle ahead of the odd beams.
  logic                   beat_in_valid;
  logic                   beat_in_sel;
  logic [NBEAM*BeatW-1:0] beat_q;
  logic                   beat_valid_q;
  logic                   even_sat_q;
  logic                   even_noch_q;
  logic                   beat_sat_q;
  logic                   beat_noch_q;

  assign beat_in_valid = ctrl_q[CtrlDepth-1].valid;
  assign beat_in_sel   = ctrl_q[CtrlDepth-1].sel;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      beat_q       <= '0;
      beat_valid_q <= 1'b0;
      even_sat_q   <= 1'b0;
      even_noch_q  <= 1'b0;
      beat_sat_q   <= 1'b0;
      beat_noch_q  <= 1'b0;
    end else begin
      beat_valid_q <= 1'b0;
      if (beat_in_valid && !beat_in_sel) begin
        for (int e = 0; e < NENG; e++) begin
          beat_q[2*e*BeatW+:BeatW] <= sample[e];
        end
        even_sat_q  <= |sample_sat;
        even_noch_q <= |sample_noch;
      end
      if (beat_in_valid && beat_in_sel) begin
        for (int e = 0; e < NENG; e++) begin
          beat_q[(2*e+1)*BeatW+:BeatW] <= sample[e];
        end
        beat_valid_q <= 1'b1;
        beat_sat_q   <= even_sat_q || (|sample_sat);
        beat_noch_q  <= even_noch_q || (|sample_noch);
      end
    end
  end

  assign beat_valid_o = beat_valid_q;
  assign beat_data_o  = OutDataW'(beat_q);
  assign beat_sat_o   = beat_sat_q;
  assign beat_noch_o  = beat_noch_q;

  // Token delay
  nbf_token_delay #(
      .LATENCY     (Latency),
      .token_type_t(token_t)
  ) u_token_delay (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .strobe_i(tok_valid_i),
      .tok_i   (tok_i),
      .strobe_o(tok_valid_o),
      .tok_o   (tok_o)
  );

  // Assertions
  // The disable clause samples rst_ni, which lint reports as a mixed
  // synchronous and asynchronous use.
  /* verilator lint_off SYNCASYNCNET */
  `NBF_ASSERT(TokenSpacing, tok_valid_i |=> !tok_valid_i)
  `NBF_ASSERT(EvenBeamsWithToken, eng_valid_i && !eng_sel_i |-> tok_valid_i)
  `NBF_ASSERT(OddFollowsEven, eng_valid_i && !eng_sel_i |=> eng_valid_i && eng_sel_i)
  `NBF_ASSERT(OddAfterEven, eng_valid_i && eng_sel_i |-> $past(eng_valid_i && !eng_sel_i))
  `NBF_ASSERT(BeatWithDataToken, beat_valid_o |-> tok_valid_o && tok_o.data_valid)
  `NBF_ASSERT(IncludedIsActive, (included_i & ~active_i) == '0)
  `NBF_ASSERT_KNOWN(BeatValidKnown, beat_valid_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
