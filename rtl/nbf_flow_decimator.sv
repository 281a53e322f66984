// Decimation filter of the I/Q and color-flow processor
//
// A transposed polyphase filter of 8 * D taps. Every input sample is
// multiplied by the eight coefficients of the outputs it feeds, one per open
// accumulator, and a block of D samples closes the oldest output. After the
// end of a line we send the outputs still open, one every four cycles, without
// feeding zeros through the multipliers, so the tail never reads the FIR bank.
module nbf_flow_decimator
  import nbf_flow_pkg::*;
#(
    parameter int unsigned NBEAM = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Committed FIR bank
    input logic [FlowNumCoefs-1:0][FlowCoefW-1:0] coef_i,

    // From the mixer
    input logic                   start_i,
    input flow_line_t             line_i,
    input logic                   sample_valid_i,
    input flow_iq_t   [NBEAM-1:0] sample_i,
    input logic                   eol_i,
    input flow_eol_t              eol_info_i,

    // To corr and the output
    output logic                            start_o,
    output flow_line_t                      line_o,
    output logic                            sample_valid_o,
    output flow_iq_t   [         NBEAM-1:0] sample_o,
    output logic       [FlowSampleIdxW-1:0] sample_index_o,
    output logic                            eol_o,
    output flow_eol_t                       eol_info_o
);

  // Reset, retimed at the entry of the unit
  logic rst_n;

  nbf_rst_retime u_rst_retime (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  `include "nbf_assert.svh"

  localparam int unsigned Taps = FlowAccsInFlight;
  localparam int unsigned PosW = 3;
  localparam int unsigned LeadW = 2;
  localparam int unsigned TailW = 3;
  localparam int unsigned OutStages = 4;

  // Output m closes with block m + 3, so three blocks pass before the first
  localparam logic [LeadW-1:0] Lead = LeadW'(3);

  localparam logic signed [FlowSampleW-1:0] SampleMin = {1'b1, {(FlowSampleW - 1) {1'b0}}};

  // Line descriptor
  flow_line_t       line_q;
  logic             line_open_q;
  logic       [1:0] decim_log2;

  assign decim_log2 = start_i ? line_i.cfg.decim_log2 : line_q.cfg.decim_log2;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      line_q      <= '0;
      line_open_q <= 1'b0;
    end else begin
      if (start_i) begin
        line_q <= line_i;
      end
      if (eol_i) begin
        line_open_q <= 1'b0;
      end else if (start_i) begin
        line_open_q <= 1'b1;
      end
    end
  end

  // Position in the block and blocks closed, counted up to the lead
  logic [ PosW-1:0] pos_q;
  logic [LeadW-1:0] blocks_q;
  logic [ PosW-1:0] pos;
  logic [LeadW-1:0] blocks;
  logic [ PosW-1:0] block_end;
  logic             closes;
  logic             takes;

  assign pos = start_i ? '0 : pos_q;
  assign blocks = start_i ? '0 : blocks_q;

  always_comb begin
    unique case (decim_log2)
      2'd1: block_end = 3'd1;
      2'd2: block_end = 3'd3;
      default: block_end = 3'd7;
    endcase
  end

  assign closes = pos == block_end;
  assign takes  = closes && blocks == Lead;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pos_q    <= '0;
      blocks_q <= '0;
    end else if (sample_valid_i) begin
      pos_q <= closes ? '0 : pos + 1'b1;
      if (closes && blocks != Lead) begin
        blocks_q <= blocks + 1'b1;
      end else begin
        blocks_q <= blocks;
      end
    end else if (start_i) begin
      pos_q    <= '0;
      blocks_q <= '0;
    end
  end

  // Shared coefficient reads. Sample n = a * D + r feeds output a - 3 + j
  // through tap (j + 1) * D - 1 - r, and D - 1 - r is r inverted in its
  // log2 D bits.
  logic [PosW-1:0] phase;
  logic [Taps-1:0][FlowCoefW-1:0] coef_sel;
  logic [Taps-1:0][FlowCoefW-1:0] coef_q;

  assign phase = ~pos;

  always_comb begin
    for (int tap = 0; tap < Taps; tap++) begin
      unique case (decim_log2)
        2'd1: coef_sel[tap] = coef_i[{2'b00, 3'(tap), phase[0]}];
        2'd2: coef_sel[tap] = coef_i[{1'b0, 3'(tap), phase[1:0]}];
        default: coef_sel[tap] = coef_i[{3'(tap), phase}];
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (sample_valid_i) begin
      coef_q <= coef_sel;
    end
  end

  // Slot stages: multiply I, multiply Q and add I, add Q
  logic [2:0] valid_q;
  logic [2:0] shift_q;
  logic [2:0] take_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      shift_q <= '0;
      take_q  <= '0;
    end else begin
      valid_q <= {valid_q[1:0], sample_valid_i};
      shift_q <= {shift_q[1:0], sample_valid_i && closes};
      take_q  <= {take_q[1:0], sample_valid_i && takes};
    end
  end

  // Tail. The first open output reads its I sum four cycles after the
  // end-of-line token, when the last sample's Q sums are settled, and the
  // others follow four cycles apart.
  logic             tail_busy_q;
  logic [      1:0] tick_q;
  logic [TailW-1:0] tail_left_q;
  logic [      1:0] tail_index_q;
  logic             tail_first_q;
  logic             tail_first;
  logic             tail_second;
  logic             tail_end;
  logic             partial;
  logic [TailW-1:0] tail_count;

  assign partial = pos != '0;
  assign tail_count = (blocks == Lead) ? TailW'(Lead) + TailW'(partial) :
                                         TailW'(blocks) + TailW'(partial);
  assign tail_first = tail_busy_q && tick_q == '0 && tail_left_q != '0;
  assign tail_second = tail_first_q;
  assign tail_end = tail_busy_q && tick_q == '0 && tail_left_q == '0;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      tail_busy_q  <= 1'b0;
      tick_q       <= '0;
      tail_left_q  <= '0;
      tail_index_q <= '0;
      tail_first_q <= 1'b0;
    end else begin
      tail_first_q <= tail_first;
      if (eol_i) begin
        tail_busy_q  <= 1'b1;
        tick_q       <= 2'd1;
        tail_left_q  <= tail_count;
        tail_index_q <= Lead - blocks;
      end else if (tail_busy_q) begin
        tick_q <= tick_q + 1'b1;
        if (tail_end) begin
          tail_busy_q <= 1'b0;
        end
        if (tail_second) begin
          tail_left_q <= tail_left_q - 1'b1;
        end
      end
    end
  end

  // Lanes
  logic                     multiply;
  logic                     add;
  logic                     shift;
  logic                     component;
  logic                     finish;
  logic     [OutStages-1:0] out_q;
  flow_iq_t [    NBEAM-1:0] lane_sample;
  logic     [    NBEAM-1:0] lane_sat;

  assign multiply = valid_q[0] || valid_q[1];
  assign add = valid_q[1] || valid_q[2];
  assign shift = (valid_q[1] && shift_q[1]) || (valid_q[2] && shift_q[2]);
  assign component = valid_q[2] || tail_second;
  assign finish = (valid_q[1] && take_q[1]) || (valid_q[2] && take_q[2]);

  for (genvar lane = 0; lane < NBEAM; lane++) begin : gen_lane
    nbf_flow_fir_lane u_lane (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .coef_i      (coef_q),
        .load_i      (sample_valid_i),
        .sample_i    (sample_i[lane]),
        .multiply_i  (multiply),
        .second_i    (valid_q[0]),
        .clear_i     (start_i),
        .add_i       (add),
        .shift_i     (shift),
        .component_i (component),
        .finish_i    (finish),
        .tail_i      (tail_first || tail_second),
        .tail_index_i(tail_index_q),
        .tail_shift_i(tail_second),
        .hold_i      (out_q[1]),
        .out_i       (out_q[2]),
        .sample_o    (lane_sample[lane]),
        .sat_o       (lane_sat[lane])
    );
  end

  // Output strobes, counted from the cycle an I sum is finished
  logic [OutStages-1:0] eol_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      out_q <= '0;
      eol_q <= '0;
    end else begin
      out_q <= {out_q[OutStages-2:0], (valid_q[1] && take_q[1]) || tail_first};
      eol_q <= {eol_q[OutStages-2:0], tail_end};
    end
  end

  // Output index and saturation
  logic [FlowSampleIdxW-1:0] count_q;
  logic [FlowSampleIdxW-1:0] index_q;
  logic [         NBEAM-1:0] lane_used;
  logic                      sat_seen_q;

  for (genvar lane = 0; lane < NBEAM; lane++) begin : gen_used
    assign lane_used[lane] = lane < (1 << line_q.cfg.beams_log2);
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      count_q    <= '0;
      index_q    <= '0;
      sat_seen_q <= 1'b0;
    end else if (start_i) begin
      count_q    <= '0;
      sat_seen_q <= 1'b0;
    end else begin
      if (out_q[2]) begin
        count_q <= count_q + 1'b1;
        index_q <= count_q;
      end
      if (out_q[OutStages-1] && (lane_sat & lane_used) != '0) begin
        sat_seen_q <= 1'b1;
      end
    end
  end

  // Start and end-of-line tokens
  logic      [FlowDecLat-1:0] start_pipe_q;
  flow_eol_t                  eol_info_q;
  flow_eol_t                  eol_out_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      start_pipe_q <= '0;
      eol_info_q   <= '0;
      eol_out_q    <= '0;
    end else begin
      start_pipe_q <= {start_pipe_q[FlowDecLat-2:0], start_i};
      if (eol_i) begin
        eol_info_q <= eol_info_i;
      end
      if (eol_q[OutStages-2]) begin
        eol_out_q <= eol_info_q;
        eol_out_q.flags.iq_sat <= eol_info_q.flags.iq_sat || sat_seen_q;
      end
    end
  end

  assign start_o = start_pipe_q[FlowDecLat-1];
  assign line_o = line_q;
  assign sample_valid_o = out_q[OutStages-1];
  assign sample_o = lane_sample;
  assign sample_index_o = index_q;
  assign eol_o = eol_q[OutStages-1];
  assign eol_info_o = eol_out_q;

  // Input events
  `NBF_ASSERT(SampleSpacing, sample_valid_i |=> !sample_valid_i)
  `NBF_ASSERT(SampleNotWithEol, !(sample_valid_i && eol_i))
  `NBF_ASSERT(SampleInLine, sample_valid_i |-> line_open_q || start_i)
  `NBF_ASSERT(EolInLine, eol_i |-> line_open_q || start_i)
  `NBF_ASSERT(DecimationLegal, start_i |-> line_i.cfg.decim_log2 != 2'd0)
  `NBF_ASSERT(BeamsLegal, start_i |-> line_i.cfg.beams_log2 <= 2'd2)

  // The previous line has left before the next starts, so the chains, the
  // counters and the held tokens are free
  `NBF_ASSERT(StartBetweenLines, start_i |-> !line_open_q && !tail_busy_q)
  `NBF_ASSERT(StartAfterDrain, start_i |-> valid_q == '0 && out_q == '0 && eol_q == '0)
  `NBF_ASSERT(StartNotInFlight, start_i |-> start_pipe_q == '0)

  // The mixer keeps its samples within 32767, which keeps the sums exact
  for (genvar lane = 0; lane < NBEAM; lane++) begin : gen_check
    `NBF_ASSERT(SampleInRange,
                sample_valid_i |-> sample_i[lane].i != SampleMin && sample_i[lane].q != SampleMin)
  end

  // Tail timing
  `NBF_ASSERT(TailAfterSums, tail_first |-> valid_q == '0 && !sample_valid_i)
  `NBF_ASSERT(TailAtMostFour, eol_i |-> tail_count <= TailW'(4))

  // Output spacing and order
  `NBF_ASSERT(OutputSpacing, sample_valid_o |=> !sample_valid_o [* 3])
  `NBF_ASSERT(EolAfterOutputs, sample_valid_o |=> !eol_o [* 3])
  `NBF_ASSERT(OutputInLine, sample_valid_o |-> line_open_q || tail_busy_q)
  `NBF_ASSERT_KNOWN(StartKnown, start_o)
  `NBF_ASSERT_KNOWN(SampleValidKnown, sample_valid_o)
  `NBF_ASSERT_KNOWN(EolKnown, eol_o)
  `NBF_ASSERT_KNOWN(SampleKnown, sample_valid_o ? sample_o : '0)
  `NBF_COVER(FullTail, eol_i && tail_count == TailW'(4))
  `NBF_COVER(Saturated, sample_valid_o && (lane_sat & lane_used) != '0)

endmodule
