// Ping-pong segment buffers of the table fetch
//
// Each buffer holds per beam a 1024 x NCH code memory (two rows per segment)
// and a 256 x 64 boundary memory that keeps the table's boundary words as
// they are, four boundaries to a row. The fill buffer takes code entries
// shifted to absolute channels, with the half-table mirror applied, and the
// active buffer answers the delay generator four cycles after each request.
module nbf_tf_buffers
  import nbf_pkg::*;
#(
    parameter int unsigned NCH   = 64,
    parameter int unsigned NBEAM = 4
) (
    input logic clk_i,
    // Lint counts disable iff in the assertion macros as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Control
    input  logic       flush_i,
    input  logic       activate_i,
    input  logic [1:0] beams_log2_i,
    input  logic       half_i,
    input  logic [5:0] first_i,
    input  logic [6:0] width_i,
    output logic       busy_o,

    // Code entries, aperture-relative
    input logic                  code_valid_i,
    input logic [           1:0] code_beam_i,
    input logic [   SegIdxW-1:0] code_seg_i,
    input logic [2*AxiDataW-1:0] code_relative_i,

    // Boundary words
    input logic               bnd_valid_i,
    input logic [        1:0] bnd_beam_i,
    input logic [SegIdxW-3:0] bnd_word_i,
    input logic [ 4*BndW-1:0] bnd_fields_i,

    // Segment reads
    input  logic [          NBEAM-1:0] seg_rd_i,
    input  logic [  NBEAM*SegIdxW-1:0] seg_idx_i,
    output logic [          NBEAM-1:0] seg_valid_o,
    output logic [     NBEAM*BndW-1:0] seg_bnd_o,
    output logic [NBEAM*CodeW*NCH-1:0] seg_codes_o
);

  `include "nbf_assert.svh"

  localparam int unsigned TableChannels = 2 * AxiDataW / CodeW;
  localparam int unsigned RelativeW = CodeW * TableChannels;
  localparam int unsigned EntryW = CodeW * NCH;
  localparam int unsigned RowW = EntryW / 2;
  localparam int unsigned CodeRows = 2 * MaxSegs;
  localparam int unsigned CodeRowW = $clog2(CodeRows);
  localparam int unsigned FieldsPerRow = 4;
  localparam int unsigned FieldW = 16;
  localparam int unsigned FieldSelW = $clog2(FieldsPerRow);
  localparam int unsigned BoundWordW = SegIdxW - FieldSelW;
  // The narrowest 64-bit macro has 256 rows. We use the lower 128 of them.
  localparam int unsigned BoundRows = 256;
  localparam int unsigned BoundRowW = $clog2(BoundRows);
  localparam int unsigned BoundMemW = FieldsPerRow * FieldW;
  localparam int unsigned NumBuffers = 2;

  // Line settings
  logic       single_half_q;
  logic       mirror_on_q;
  logic [1:0] mirror_xor_q;
  logic [6:0] mirror_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      single_half_q <= 1'b0;
      mirror_on_q <= 1'b0;
      mirror_xor_q <= '0;
      mirror_shift_q <= '0;
    end else begin
      single_half_q <= half_i && beams_log2_i == 2'd0;
      mirror_on_q <= half_i && beams_log2_i != 2'd0;
      mirror_xor_q <= 2'((3'd1 << beams_log2_i) - 3'd1);
      mirror_shift_q <= (width_i <= 7'(TableChannels)) ? 7'(TableChannels) - width_i : '0;
    end
  end

  function automatic logic [NBEAM-1:0] beam_bit(logic [1:0] beam);
    return NBEAM'(1) << beam;
  endfunction

  // Code stage 1: mirror within the aperture
  logic                 code1_valid_q;
  logic [RelativeW-1:0] code1_relative_q;
  logic [          1:0] code1_beam_q;
  logic [  SegIdxW-1:0] code1_seg_q;
  logic [RelativeW-1:0] code1_reversed;
  logic [RelativeW-1:0] code1_mirrored;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code1_valid_q <= 1'b0;
    end else begin
      code1_valid_q <= code_valid_i && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (code_valid_i) begin
      code1_relative_q <= code_relative_i;
      code1_beam_q <= code_beam_i;
      code1_seg_q <= code_seg_i;
    end
  end

  // Relative channel i of the mirror takes channel A-1-i
  always_comb begin
    for (int channel = 0; channel < TableChannels; channel++) begin
      code1_reversed[CodeW*channel+:CodeW] = code1_relative_q[CodeW*(TableChannels-1-channel)+:CodeW];
    end
  end

  assign code1_mirrored = code1_reversed >> (CodeW * mirror_shift_q);

  // Code stage 2: move to absolute channels
  logic                 code2_valid_q;
  logic [RelativeW-1:0] code2_direct_q;
  logic [RelativeW-1:0] code2_mirror_q;
  logic [    NBEAM-1:0] code2_direct_beams_q;
  logic [    NBEAM-1:0] code2_mirror_beams_q;
  logic [  SegIdxW-1:0] code2_seg_q;
  logic [   EntryW-1:0] code2_direct_shifted;
  logic [   EntryW-1:0] code2_mirror_shifted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code2_valid_q <= 1'b0;
    end else begin
      code2_valid_q <= code1_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (code1_valid_q) begin
      code2_direct_q <= single_half_q ? (code1_relative_q | code1_mirrored) : code1_relative_q;
      code2_mirror_q <= code1_mirrored;
      code2_direct_beams_q <= beam_bit(code1_beam_q);
      code2_mirror_beams_q <= mirror_on_q ? beam_bit(code1_beam_q ^ mirror_xor_q) : '0;
      code2_seg_q <= code1_seg_q;
    end
  end

  assign code2_direct_shifted = EntryW'(code2_direct_q << (CodeW * first_i));
  assign code2_mirror_shifted = EntryW'(code2_mirror_q << (CodeW * first_i));

  // Code stage 3: two row writes per entry
  logic               code3_low_q;
  logic               code3_high_q;
  logic [ EntryW-1:0] code3_direct_q;
  logic [ EntryW-1:0] code3_mirror_q;
  logic [  NBEAM-1:0] code3_direct_beams_q;
  logic [  NBEAM-1:0] code3_mirror_beams_q;
  logic [SegIdxW-1:0] code3_seg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code3_low_q  <= 1'b0;
      code3_high_q <= 1'b0;
    end else begin
      code3_low_q  <= code2_valid_q && !flush_i;
      code3_high_q <= code3_low_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (code2_valid_q) begin
      code3_direct_q <= code2_direct_shifted;
      code3_mirror_q <= code2_mirror_shifted;
      code3_direct_beams_q <= code2_direct_beams_q;
      code3_mirror_beams_q <= code2_mirror_beams_q;
      code3_seg_q <= code2_seg_q;
    end
  end

  logic [   NBEAM-1:0] code_wr;
  logic [CodeRowW-1:0] code_wr_row;
  logic [    RowW-1:0] code_wr_data[NBEAM];

  assign code_wr_row = {code3_seg_q, code3_high_q};

  always_comb begin
    for (int beam = 0; beam < NBEAM; beam++) begin
      code_wr[beam] = (code3_low_q || code3_high_q) &&
                      (code3_direct_beams_q[beam] || code3_mirror_beams_q[beam]);
      if (code3_direct_beams_q[beam]) begin
        code_wr_data[beam] = code3_high_q ? code3_direct_q[EntryW-1:RowW] : code3_direct_q[RowW-1:0];
      end else begin
        code_wr_data[beam] = code3_high_q ? code3_mirror_q[EntryW-1:RowW] : code3_mirror_q[RowW-1:0];
      end
    end
  end

  // Boundary words
  logic                  bound1_valid_q;
  logic [ BoundMemW-1:0] bound1_row_data_q;
  logic [BoundWordW-1:0] bound1_word_q;
  logic [     NBEAM-1:0] bound1_beams_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound1_valid_q <= 1'b0;
    end else begin
      bound1_valid_q <= bnd_valid_i && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bnd_valid_i) begin
      for (int k = 0; k < FieldsPerRow; k++) begin
        bound1_row_data_q[FieldW*k+:FieldW] <= FieldW'(bnd_fields_i[BndW*k+:BndW]);
      end
      bound1_word_q  <= bnd_word_i;
      bound1_beams_q <= beam_bit(bnd_beam_i) | (half_i ? beam_bit(bnd_beam_i ^ mirror_xor_q) : '0);
    end
  end

  // Buffer roles
  logic fill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= 1'b0;
    end else if (activate_i) begin
      fill_q <= ~fill_q;
    end
  end

  // Read pipeline, the buffer is chosen at the request
  logic [    NBEAM-1:0] rd1_q;
  logic [    NBEAM-1:0] rd2_q;
  logic [    NBEAM-1:0] rd3_q;
  logic                 rd_buffer1_q;
  logic                 rd_buffer2_q;
  logic                 rd_buffer3_q;
  logic [  SegIdxW-1:0] idx1_q       [NBEAM];
  logic [  SegIdxW-1:0] idx2_q       [NBEAM];
  logic [FieldSelW-1:0] field3_q     [NBEAM];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd1_q <= '0;
      rd2_q <= '0;
      rd3_q <= '0;
      rd_buffer1_q <= 1'b0;
      rd_buffer2_q <= 1'b0;
      rd_buffer3_q <= 1'b0;
    end else begin
      rd1_q <= seg_rd_i;
      rd2_q <= rd1_q;
      rd3_q <= rd2_q;
      rd_buffer1_q <= ~fill_q;
      rd_buffer2_q <= rd_buffer1_q;
      rd_buffer3_q <= rd_buffer2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int beam = 0; beam < NBEAM; beam++) begin
      idx1_q[beam]   <= seg_idx_i[SegIdxW*beam+:SegIdxW];
      idx2_q[beam]   <= idx1_q[beam];
      field3_q[beam] <= idx2_q[beam][FieldSelW-1:0];
    end
  end

  // Memories
  logic [     RowW-1:0] codes_rdata[NumBuffers][NBEAM];
  logic [BoundMemW-1:0] bound_rdata[NumBuffers][NBEAM];

  for (genvar buffer = 0; buffer < NumBuffers; buffer++) begin : g_buffer
    for (genvar beam = 0; beam < NBEAM; beam++) begin : g_beam
      logic                codes_rd;
      logic                codes_wr;
      logic [CodeRowW-1:0] codes_rd_row;
      logic                bound_rd;
      logic                bound_wr_here;

      assign codes_rd = (rd1_q[beam] && rd_buffer1_q == 1'(buffer)) ||
                        (rd2_q[beam] && rd_buffer2_q == 1'(buffer));
      assign codes_wr = code_wr[beam] && fill_q == 1'(buffer);
      assign codes_rd_row = rd1_q[beam] ? {idx1_q[beam], 1'b0} : {idx2_q[beam], 1'b1};
      assign bound_rd = rd1_q[beam] && rd_buffer1_q == 1'(buffer);
      assign bound_wr_here = bound1_valid_q && bound1_beams_q[beam] && fill_q == 1'(buffer);

      nbf_sram_1p #(
          .DEPTH(CodeRows),
          .WIDTH(RowW)
      ) u_codes (
          .clk_i  (clk_i),
          .en_i   (codes_rd || codes_wr),
          .we_i   (codes_wr),
          .addr_i (codes_wr ? code_wr_row : codes_rd_row),
          .wdata_i(code_wr_data[beam]),
          .rdata_o(codes_rdata[buffer][beam])
      );

      nbf_sram_1p #(
          .DEPTH(BoundRows),
          .WIDTH(BoundMemW)
      ) u_bounds (
          .clk_i  (clk_i),
          .en_i   (bound_rd || bound_wr_here),
          .we_i   (bound_wr_here),
          .addr_i (BoundRowW'(bound_wr_here ? bound1_word_q : idx1_q[beam][SegIdxW-1:FieldSelW])),
          .wdata_i(bound1_row_data_q),
          .rdata_o(bound_rdata[buffer][beam])
      );

      `NBF_ASSERT(CodesOneAccess, !(codes_rd && codes_wr))
      `NBF_ASSERT(BoundsOneAccess, !(bound_rd && bound_wr_here))
    end
  end

  // Read data, registered at both macro outputs
  logic [RowW-1:0] codes_low_q[NBEAM];
  logic [BndW-1:0] bound_row_q[NBEAM] [FieldsPerRow];

  always_ff @(posedge clk_i) begin
    for (int beam = 0; beam < NBEAM; beam++) begin
      if (rd2_q[beam]) begin
        codes_low_q[beam] <= codes_rdata[rd_buffer2_q][beam];
        for (int k = 0; k < FieldsPerRow; k++) begin
          bound_row_q[beam][k] <= bound_rdata[rd_buffer2_q][beam][FieldW*k+:BndW];
        end
      end
      if (rd3_q[beam]) begin
        seg_codes_o[EntryW*beam+:EntryW] <= {codes_rdata[rd_buffer3_q][beam], codes_low_q[beam]};
        seg_bnd_o[BndW*beam+:BndW] <= bound_row_q[beam][field3_q[beam]];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_valid_o <= '0;
    end else begin
      seg_valid_o <= rd3_q;
    end
  end

  assign busy_o = code1_valid_q || code2_valid_q || code3_low_q || code3_high_q || bound1_valid_q;

  // Checks
  for (genvar beam = 0; beam < NBEAM; beam++) begin : g_check
    `NBF_ASSERT(OneRequestPerPeriod, seg_rd_i[beam] |=> !seg_rd_i[beam])
    `NBF_ASSERT(ValidFourCyclesLater, seg_rd_i[beam] |-> ##4 seg_valid_o[beam])
    `NBF_ASSERT(ValidOnlyOnRequest, seg_valid_o[beam] |-> $past(seg_rd_i[beam], 4))
  end

  `NBF_ASSERT(EntrySpacing, !(code2_valid_q && code3_low_q))
  `NBF_ASSERT(NoActivateWhileWriting, activate_i |-> !(busy_o || code_valid_i || bnd_valid_i))

endmodule
