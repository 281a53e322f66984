// Table parser of the table fetch
//
// The parser follows each word of the running fetch through the table layout
// and drops the words past WORDS. It runs the CRC and the field checks, sends
// out lane parameters, code entries and boundary words, and hands a verdict per
// word to the fetch control one stage later.
module nbf_tf_parser
  import nbf_pkg::*;
#(
    parameter int unsigned NBEAM = 4
) (
    input logic clk_i,
    // Lint counts disable iff in the assertion macros as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Control
    input logic       start_i,
    input logic       kill_i,
    input logic [1:0] beams_log2_i,
    input logic       half_i,
    input logic [5:0] first_i,
    input logic [6:0] width_i,

    // Beats of the running fetch
    input logic                beat_i,
    input logic [  WordsW-1:0] beat_index_i,
    input logic [AxiDataW-1:0] beat_data_i,
    input logic                beat_error_i,
    input logic [  WordsW-1:0] words_i,

    // Word verdicts
    output logic               word_valid_o,
    output logic               word_header_o,
    output logic               word_last_o,
    output logic               word_err_crc_o,
    output logic               word_err_axi_o,
    output logic               word_err_format_o,
    output logic [SegCntW-1:0] segs_o,

    // Lane parameters
    output logic                    lp_wr_o,
    output logic        [NBEAM-1:0] lp_beams_o,
    output logic        [      5:0] lp_chan_o,
    output logic        [NBEAM-1:0] lp_mbeams_o,
    output logic        [      5:0] lp_mchan_o,
    output lane_param_t             lp_o,

    // Code entries, aperture-relative
    output logic                  code_valid_o,
    output logic [           1:0] code_beam_o,
    output logic [   SegIdxW-1:0] code_seg_o,
    output logic [2*AxiDataW-1:0] code_relative_o,

    // Boundary words
    output logic               bnd_valid_o,
    output logic [        1:0] bnd_beam_o,
    output logic [SegIdxW-3:0] bnd_word_o,
    output logic [ 4*BndW-1:0] bnd_fields_o
);

  `include "nbf_assert.svh"

  localparam int unsigned HalfCodes = AxiDataW / CodeW;
  localparam int unsigned TableChannels = 2 * HalfCodes;
  localparam int unsigned CountW = SegCntW + 1;
  localparam int unsigned FieldsPerWord = 4;
  localparam int unsigned FieldPitch = AxiDataW / FieldsPerWord;
  localparam int unsigned BeamWordsW = 12;
  localparam int unsigned ExpectedW = WordsW + 1;
  localparam int unsigned MaxUnit = 4;
  localparam int unsigned SegsLsb = 33;

  typedef enum logic [2:0] {
    KindHeader,
    KindParam,
    KindBound,
    KindCode,
    KindCrc
  } kind_e;

  // Settings derived from the line
  logic                     single_half_q;
  logic [              6:0] param_len_q;
  logic [              6:0] param_last_q;
  logic [              1:0] stored_log2_q;
  logic [              1:0] last_beam_q;
  logic [              1:0] mirror_xor_q;
  logic [              5:0] chan_base_q;
  logic [              5:0] mchan_base_q;
  logic [TableChannels-1:0] stored_q;

  logic                     single_half;
  logic [              6:0] param_base;
  logic [              1:0] stored_log2;

  assign single_half = half_i && beams_log2_i == 2'd0;
  assign param_base  = single_half ? (width_i >> 1) : 7'd0;
  assign stored_log2 = (half_i && beams_log2_i != 2'd0) ? beams_log2_i - 2'd1 : beams_log2_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      single_half_q <= 1'b0;
      param_len_q <= '0;
      param_last_q <= '0;
      stored_log2_q <= '0;
      last_beam_q <= '0;
      mirror_xor_q <= '0;
      chan_base_q <= '0;
      mchan_base_q <= '0;
      stored_q <= '0;
    end else begin
      single_half_q <= single_half;
      param_len_q   <= width_i - param_base;
      param_last_q  <= width_i - param_base - 7'd1;
      stored_log2_q <= stored_log2;
      last_beam_q   <= 2'((3'd1 << stored_log2) - 3'd1);
      mirror_xor_q  <= 2'((3'd1 << beams_log2_i) - 3'd1);
      chan_base_q   <= first_i + 6'(param_base);
      mchan_base_q  <= first_i + 6'(width_i - param_base - 7'd1);
      for (int channel = 0; channel < TableChannels; channel++) begin
        stored_q[channel] <= (7'(channel) >= param_base) && (7'(channel) < width_i);
      end
    end
  end

  // Stage 1: position in the table
  logic                 s1_valid_q;
  logic  [AxiDataW-1:0] s1_data_q;
  logic                 s1_error_q;
  logic  [  WordsW-1:0] s1_index_q;

  logic                 s1_header;
  logic                 s1_in_table;
  logic  [ SegCntW-1:0] s1_segs;

  kind_e                section_q;
  kind_e                section_d;
  logic  [         1:0] beam_q;
  logic  [         1:0] beam_d;
  logic  [  CountW-1:0] count_q;
  logic  [  CountW-1:0] count_d;
  logic  [ SegCntW-1:0] bnd_left_q;
  logic  [ SegCntW-1:0] bnd_left_d;
  logic  [ SegCntW-1:0] segs_q;
  logic  [  CountW-1:0] bnd_last_q;
  logic  [  CountW-1:0] code_last_q;
  logic                 beam_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= beat_i && !kill_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_i) begin
      s1_data_q  <= beat_data_i;
      s1_error_q <= beat_error_i;
      s1_index_q <= beat_index_i;
    end
  end

  assign s1_header = s1_index_q == '0;
  assign s1_in_table = s1_header || (s1_index_q < words_i);
  assign s1_segs = s1_data_q[SegsLsb+:SegCntW];

  always_comb begin
    section_d = section_q;
    beam_d = beam_q;
    count_d = count_q;
    bnd_left_d = bnd_left_q;
    beam_done = 1'b0;

    if (s1_valid_q && s1_header) begin
      beam_d = '0;
      count_d = '0;
      bnd_left_d = s1_segs;
      if (param_len_q != '0) begin
        section_d = KindParam;
      end else if (s1_segs != '0) begin
        section_d = KindBound;
      end else begin
        section_d = KindCrc;
      end
    end else if (s1_valid_q && s1_in_table) begin
      count_d = count_q + 1'b1;
      unique case (section_q)
        KindParam: begin
          if (count_q == CountW'(param_last_q)) begin
            count_d = '0;
            if (segs_q != '0) begin
              section_d = KindBound;
            end else begin
              beam_done = 1'b1;
            end
          end
        end
        KindBound: begin
          bnd_left_d = (bnd_left_q > SegCntW'(FieldsPerWord)) ?
                       bnd_left_q - SegCntW'(FieldsPerWord) : '0;
          if (count_q == bnd_last_q) begin
            count_d   = '0;
            section_d = KindCode;
          end
        end
        KindCode: begin
          if (count_q == code_last_q) begin
            count_d   = '0;
            beam_done = 1'b1;
          end
        end
        default: begin
          count_d = count_q;
        end
      endcase

      if (beam_done) begin
        bnd_left_d = segs_q;
        if (beam_q == last_beam_q) begin
          section_d = KindCrc;
        end else begin
          beam_d = beam_q + 2'd1;
          section_d = (param_len_q != '0) ? KindParam : KindBound;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      section_q <= KindCrc;
      beam_q <= '0;
      count_q <= '0;
      bnd_left_q <= '0;
      segs_q <= '0;
      bnd_last_q <= '0;
      code_last_q <= '0;
    end else begin
      section_q <= section_d;
      beam_q <= beam_d;
      count_q <= count_d;
      bnd_left_q <= bnd_left_d;
      if (s1_valid_q && s1_header) begin
        segs_q <= s1_segs;
        bnd_last_q <= ((CountW'(s1_segs) + CountW'(3)) >> 2) - 1'b1;
        code_last_q <= (CountW'(s1_segs) << 1) - 1'b1;
      end
    end
  end

  assign segs_o = segs_q;

  // Stage 2: checks and outputs
  logic                 s2_valid_q;
  kind_e                s2_kind_q;
  logic  [AxiDataW-1:0] s2_data_q;
  logic                 s2_error_q;
  logic  [         1:0] s2_beam_q;
  logic  [  CountW-1:0] s2_count_q;
  logic  [ SegCntW-1:0] s2_bnd_left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_kind_q  <= KindCrc;
    end else begin
      s2_valid_q <= s1_valid_q && s1_in_table && !kill_i;
      s2_kind_q  <= s1_header ? KindHeader : section_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_data_q <= s1_data_q;
    s2_error_q <= s1_error_q;
    s2_beam_q <= beam_q;
    s2_count_q <= count_q;
    s2_bnd_left_q <= bnd_left_q;
  end

  // Header checks
  // Reserved header bits are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  table_hdr_t                  hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [           8:0] bound_words;
  logic       [BeamWordsW-1:0] beam_words;
  logic       [ ExpectedW-1:0] expected_words;
  logic                        header_bad;

  assign hdr = table_hdr_t'(s2_data_q);
  assign bound_words = 9'(hdr.segs >> 2) + 9'(hdr.segs[1:0] != 2'd0);
  assign beam_words = BeamWordsW'(param_len_q) + BeamWordsW'(bound_words) +
                      (BeamWordsW'(hdr.segs) << 1);
  assign expected_words = (ExpectedW'(beam_words) << stored_log2_q) + ExpectedW'(2);
  assign header_bad = hdr.tag != TableTag ||
                      hdr.beams_log2 != beams_log2_i ||
                      hdr.half != half_i ||
                      hdr.first != first_i ||
                      hdr.width != width_i ||
                      hdr.segs > SegCntW'(MaxSegs) ||
                      ExpectedW'(hdr.words) != expected_words;

  // Parameter checks
  lane_param_t param;
  logic        param_bad;

  assign param = '{
          tau0: s2_data_q[12:0],
          unit: s2_data_q[18:16],
          dir: s2_data_q[19],
          weight: s2_data_q[31:20],
          start: s2_data_q[45:32]
      };
  assign param_bad = param.unit == '0 || param.unit > UnitW'(MaxUnit) || param.tau0 > TauW'(TauMax);

  // Boundary checks
  logic [         BndW-1:0] field            [FieldsPerWord];
  logic [FieldsPerWord-1:0] field_used;
  logic [         BndW-1:0] previous_bound_q;
  logic                     bound_bad;

  always_comb begin
    bound_bad = 1'b0;
    for (int k = 0; k < FieldsPerWord; k++) begin
      field[k] = s2_data_q[FieldPitch*k+:BndW];
      field_used[k] = s2_bnd_left_q > SegCntW'(k);
      if (field_used[k] && field[k] == '0) begin
        bound_bad = 1'b1;
      end
      if (k == 0) begin
        if (field_used[k] && s2_count_q != '0 && field[k] <= previous_bound_q) begin
          bound_bad = 1'b1;
        end
      end else if (field_used[k] && field[k] <= field[k-1]) begin
        bound_bad = 1'b1;
      end
    end
  end

  // Only a full word can be followed by more boundaries of the beam
  always_ff @(posedge clk_i) begin
    if (s2_valid_q && s2_kind_q == KindBound) begin
      previous_bound_q <= field[FieldsPerWord-1];
    end
  end

  // Code checks
  logic [HalfCodes-1:0] code_stored;
  logic [ AxiDataW-1:0] code_masked;
  logic                 code_bad;

  assign code_stored = s2_count_q[0] ? stored_q[TableChannels-1:HalfCodes] :
                                       stored_q[HalfCodes-1:0];

  always_comb begin
    code_bad = 1'b0;
    for (int k = 0; k < HalfCodes; k++) begin
      code_masked[CodeW*k+:CodeW] = code_stored[k] ? s2_data_q[CodeW*k+:CodeW] : CodeHold;
      if (code_stored[k] && s2_data_q[CodeW*k+:CodeW] == CodeInvalid) begin
        code_bad = 1'b1;
      end
    end
  end

  // CRC over every word before the last
  logic [31:0] crc_q;
  logic [31:0] crc_next;
  logic        crc_bad;
  logic        restart_q;

  nbf_crc32 u_crc32 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .crc_i (crc_q),
      .data_i(s2_data_q),
      .crc_o (crc_next)
  );

  // A start sets the CRC one cycle late, which keeps it off the CRC flops.
  // Its kill leaves stage 2 empty in that cycle, so no word is lost.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q <= 1'b0;
      crc_q <= '1;
    end else begin
      restart_q <= start_i;
      if (restart_q) begin
        crc_q <= '1;
      end else if (s2_valid_q && s2_kind_q != KindCrc) begin
        crc_q <= crc_next;
      end
    end
  end

  // The upper half of the CRC word must be zero, so a flip there counts as
  // corruption too
  assign crc_bad = s2_data_q != {32'd0, ~crc_q};

  // Stage 3: verdicts
  logic format_bad;

  always_comb begin
    unique case (s2_kind_q)
      KindHeader: format_bad = header_bad;
      KindParam:  format_bad = param_bad;
      KindBound:  format_bad = bound_bad;
      KindCode:   format_bad = code_bad;
      default:    format_bad = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_o <= 1'b0;
      word_header_o <= 1'b0;
      word_last_o <= 1'b0;
      word_err_crc_o <= 1'b0;
      word_err_axi_o <= 1'b0;
      word_err_format_o <= 1'b0;
    end else begin
      word_valid_o <= s2_valid_q && !kill_i;
      word_header_o <= s2_kind_q == KindHeader;
      word_last_o <= s2_kind_q == KindCrc;
      word_err_crc_o <= s2_kind_q == KindCrc && crc_bad;
      word_err_axi_o <= s2_error_q;
      word_err_format_o <= format_bad;
    end
  end

  // Lane parameter writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lp_wr_o <= 1'b0;
    end else begin
      lp_wr_o <= s2_valid_q && s2_kind_q == KindParam && !kill_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q && s2_kind_q == KindParam) begin
      lp_o <= param;
      lp_chan_o <= chan_base_q + s2_count_q[5:0];
      lp_mchan_o <= mchan_base_q - s2_count_q[5:0];
      lp_beams_o <= NBEAM'(1) << s2_beam_q;
      lp_mbeams_o <= half_i ? (NBEAM'(1) << (s2_beam_q ^ mirror_xor_q)) : '0;
    end
  end

  // Code entries, two words per segment
  logic [AxiDataW-1:0] code_low_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_valid_o <= 1'b0;
    end else begin
      code_valid_o <= s2_valid_q && s2_kind_q == KindCode && s2_count_q[0] && !kill_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q && s2_kind_q == KindCode) begin
      if (s2_count_q[0]) begin
        code_relative_o <= {code_masked, code_low_q};
        code_seg_o <= s2_count_q[SegIdxW:1];
        code_beam_o <= s2_beam_q;
      end else begin
        code_low_q <= code_masked;
      end
    end
  end

  // Boundary words
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bnd_valid_o <= 1'b0;
    end else begin
      bnd_valid_o <= s2_valid_q && s2_kind_q == KindBound && !kill_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q && s2_kind_q == KindBound) begin
      for (int k = 0; k < FieldsPerWord; k++) begin
        bnd_fields_o[BndW*k+:BndW] <= field[k];
      end
      bnd_word_o <= s2_count_q[SegIdxW-3:0];
      bnd_beam_o <= s2_beam_q;
    end
  end

  // Checks
  `NBF_ASSERT(StartKills, start_i |-> kill_i)
  `NBF_ASSERT(CodePairs, code_valid_o |=> !code_valid_o)
  `NBF_ASSERT(SectionInRange,
              s2_valid_q && s2_kind_q == KindParam |-> s2_count_q < CountW'(param_len_q))
  `NBF_ASSERT(BoundWordUsed, s2_valid_q && s2_kind_q == KindBound |-> s2_bnd_left_q != '0)
  `NBF_ASSERT(SingleHalfBeam,
              single_half_q && s2_valid_q && s2_kind_q != KindHeader |-> s2_beam_q == '0)

endmodule
