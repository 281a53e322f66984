// Nagoya-BF sample memory
//
// Every channel keeps its last 512 samples as 256 pairs in its own two-port
// SRAM. A pair period is four cycles, so the two ports give eight accesses per
// pair: one pair write and seven reads that rotate over the beam lanes of the
// channel in a fixed pattern. Each lane reader turns its reads into a tap window
// that follows the lane delay.
module nbf_sample_mem
  import nbf_pkg::*;
#(
    parameter int unsigned NCH   = 64,
    parameter int unsigned NBEAM = 4
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             phase_i,
    input logic [WidxW-1:0] period_i,

    // Samples from the ingest
    input logic                   smp_valid_i,
    input logic [      WidxW-1:0] smp_idx_i,
    input logic [NCH*SampleW-1:0] smp_data_i,

    // Line timing and lane delays
    /* verilator lint_off UNUSEDSIGNAL */
    // Only start, compute and w0 of the broadcast matter here
    input line_timing_t                       lt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [ NCH*NBEAM*TauW-1:0] lane_tau_i,
    input logic         [NCH*NBEAM*StepW-1:0] lane_step_i,

    output logic [NCH*NBEAM*NumTaps*SampleW-1:0] taps_o
);

  // Reset, retimed at the entry of the unit
  logic rst_n;

  nbf_rst_retime u_rst_retime (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  `include "nbf_assert.svh"

  localparam int unsigned PairIdxW = WidxW - 1;
  localparam int unsigned BeamW = $clog2(NBEAM);
  localparam int unsigned CycleW = 4;
  localparam int unsigned SlotW = 5;
  localparam int unsigned ReadsPerPair = 7;
  // Four pairs cover the worst legal pattern with a pair to spare. At 8
  // sixteenths per output the steps run 2, 1, 2, 1 (1.5 samples per period)
  // against 1.75 read, and a lane waits at most three cycles for its next slot
  // plus three for the data.
  localparam int unsigned LookaheadPairs = 4;
  localparam int unsigned PadW = PairW - 2 * SampleW;

  // Read slots of the rotation frame (four pair periods). Port A gives up
  // the second cycle of every pair period to the pair write, so a pair period
  // holds seven read slots, numbered here in issue order, and slot s belongs
  // to beam s mod NBEAM. Over a frame every beam gets 28 / NBEAM slots.
  function automatic logic [NBEAM-1:0] slot_owner(input logic [CycleW-1:0] cycle,
                                                  input logic port_b);
    logic [2:0] position;
    logic [2:0] index;
    logic used;
    logic [BeamW-1:0] beam;

    position = {port_b, cycle[1:0]};
    used = 1'b1;
    unique case (position)
      3'b000:  index = 3'd0;
      3'b001: begin
        index = 3'd0;
        used  = 1'b0;
      end
      3'b010:  index = 3'd3;
      3'b011:  index = 3'd5;
      3'b100:  index = 3'd1;
      3'b101:  index = 3'd2;
      3'b110:  index = 3'd4;
      default: index = 3'd6;
    endcase

    beam = BeamW'(SlotW'(ReadsPerPair) * SlotW'(cycle[CycleW-1:2]) + SlotW'(index));
    slot_owner = '0;
    if (used) begin
      slot_owner[beam] = 1'b1;
    end
  endfunction

  // Slot grants, decoded one cycle ahead
  logic [CycleW-1:0] cycle_next;
  logic [ NBEAM-1:0] grant_a_q;
  logic [ NBEAM-1:0] grant_b_q;

  assign cycle_next = {period_i[CycleW-2:0], phase_i} + CycleW'(1);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      grant_a_q <= '0;
      grant_b_q <= '0;
    end else begin
      grant_a_q <= slot_owner(cycle_next, 1'b0);
      grant_b_q <= slot_owner(cycle_next, 1'b1);
    end
  end

  // Tap 0 of a lane with zero delay, ready by the start tick because the line
  // timing holds for the whole period
  logic [WidxW-1:0] origin_q;

  always_ff @(posedge clk_i) begin
    origin_q <= lt_i.w0 - WidxW'(1);
  end

  // Pair assembly
  logic                odd_valid;
  logic                wr_en_q;
  logic [PairIdxW-1:0] wr_pair_q;
  logic [PairIdxW-1:0] written_q;
  logic [ SampleW-1:0] even_q    [NCH];
  logic [   PairW-1:0] wr_word_q [NCH];

  assign odd_valid = smp_valid_i & smp_idx_i[0];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_q   <= 1'b0;
      wr_pair_q <= '0;
      written_q <= '0;
    end else begin
      wr_en_q <= odd_valid;
      if (odd_valid) begin
        wr_pair_q <= smp_idx_i[WidxW-1:1];
      end
      if (wr_en_q) begin
        written_q <= wr_pair_q + PairIdxW'(1);
      end
    end
  end

  for (genvar c = 0; c < NCH; c++) begin : g_pair
    always_ff @(posedge clk_i) begin
      if (smp_valid_i && !smp_idx_i[0]) begin
        even_q[c] <= smp_data_i[c*SampleW+:SampleW];
      end
      if (odd_valid) begin
        wr_word_q[c] <= {PadW'(0), smp_data_i[c*SampleW+:SampleW], even_q[c]};
      end
    end
  end

`ifndef SYNTHESIS
  // Pairs written since the write index last restarted, for the read checks
  logic [PairAddrW:0] stored_q;
  logic [  WidxW-1:0] newest;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      stored_q <= '0;
    end else if (wr_en_q) begin
      if (wr_pair_q != written_q) begin
        stored_q <= (PairAddrW + 1)'(1);
      end else if (stored_q != (PairAddrW + 1)'(RingPairs)) begin
        stored_q <= stored_q + (PairAddrW + 1)'(1);
      end
    end
  end

  assign newest = {written_q, 1'b0} - WidxW'(1);
`endif

  // Channels
  for (genvar c = 0; c < NCH; c++) begin : g_chan
    logic [    NBEAM-1:0] req;
    logic [ PairIdxW-1:0] pair      [NBEAM];
    logic                 a_en;
    logic [PairAddrW-1:0] a_addr;
    logic                 b_en;
    logic [PairAddrW-1:0] b_addr;
    logic [    PairW-1:0] a_rdata;
    logic [    PairW-1:0] b_rdata;
    /* verilator lint_off UNUSEDSIGNAL */
    // The pad bits above the two samples are read back but never used
    logic [    PairW-1:0] a_rdata_q;
    logic [    PairW-1:0] b_rdata_q;
    /* verilator lint_on UNUSEDSIGNAL */

    // Port muxes
    always_comb begin
      a_en   = wr_en_q;
      a_addr = wr_en_q ? wr_pair_q[PairAddrW-1:0] : '0;
      b_en   = 1'b0;
      b_addr = '0;
      for (int b = 0; b < NBEAM; b++) begin
        a_en   = a_en | (grant_a_q[b] & req[b]);
        a_addr = a_addr | (grant_a_q[b] ? pair[b][PairAddrW-1:0] : '0);
        b_en   = b_en | (grant_b_q[b] & req[b]);
        b_addr = b_addr | (grant_b_q[b] ? pair[b][PairAddrW-1:0] : '0);
      end
    end

    nbf_sram_2p #(
        .DEPTH(RingPairs),
        .WIDTH(PairW)
    ) u_ring (
        .clk_i    (clk_i),
        .rst_ni   (rst_n),
        .a_en_i   (a_en),
        .a_we_i   (wr_en_q),
        .a_addr_i (a_addr),
        .a_wdata_i(wr_word_q[c]),
        .a_rdata_o(a_rdata),
        .b_en_i   (b_en),
        .b_we_i   (1'b0),
        .b_addr_i (b_addr),
        .b_wdata_i('0),
        .b_rdata_o(b_rdata)
    );

    // The macro output settles late in the cycle, so it goes straight into
    // flops with nothing in front of them.
    always_ff @(posedge clk_i) begin
      a_rdata_q <= a_rdata;
      b_rdata_q <= b_rdata;
    end

    for (genvar b = 0; b < NBEAM; b++) begin : g_lane
      localparam int unsigned Lane = b * NCH + c;

      nbf_lane_reader #(
          .LookaheadPairs(LookaheadPairs)
      ) u_lane (
          .clk_i    (clk_i),
          .rst_ni   (rst_n),
          .phase_i  (phase_i),
          .start_i  (lt_i.start),
          .compute_i(lt_i.compute),
          .origin_i (origin_q),
          .tau_i    (lane_tau_i[Lane*TauW+:TauW]),
          .step_i   (lane_step_i[Lane*StepW+:StepW]),
          .written_i(written_q),
          .slot_a_i (grant_a_q[b]),
          .slot_b_i (grant_b_q[b]),
          .req_o    (req[b]),
          .pair_o   (pair[b]),
          .rdata_a_i(a_rdata_q[2*SampleW-1:0]),
          .rdata_b_i(b_rdata_q[2*SampleW-1:0]),
          .taps_o   (taps_o[Lane*NumTaps*SampleW+:NumTaps*SampleW])
      );

`ifndef SYNTHESIS
      logic [WidxW-1:0] behind;

      assign behind = newest - {pair[b], 1'b0};

      /* verilator lint_off SYNCASYNCNET */
      `NBF_ASSERT(A_ReadWritten, req[b] |-> behind != '0 && behind < WidxW'({stored_q, 1'b0}))
      `NBF_ASSERT(A_ReadNotOverwritten, req[b] |-> behind <= WidxW'(RingSamples - 2))
      /* verilator lint_on SYNCASYNCNET */
`endif
    end

    // The pair write owns port A in its cycle
    /* verilator lint_off SYNCASYNCNET */
    `NBF_ASSERT(A_PairWriteOnPortA, wr_en_q |-> a_en && a_addr == wr_pair_q[PairAddrW-1:0])
    /* verilator lint_on SYNCASYNCNET */
  end

  if (NBEAM != 2 && NBEAM != 4) begin : g_bad_beams
    $fatal(1, "nbf_sample_mem: NBEAM must be 2 or 4");
  end

  // Ingest timing and slot pattern
  // The disable clause samples rst_ni, which lint reports as a mixed
  // synchronous and asynchronous use.
  /* verilator lint_off SYNCASYNCNET */
  `NBF_ASSERT(A_SampleInPhase0, smp_valid_i |-> !phase_i)
  `NBF_ASSERT(A_SampleIndex, smp_valid_i |-> smp_idx_i == period_i - WidxW'(1))
  `NBF_ASSERT(A_WriteInOwnSlot, wr_en_q |-> phase_i && !period_i[0])
  `NBF_ASSERT(A_PairWritten, odd_valid |=> wr_en_q && wr_pair_q == $past(smp_idx_i[WidxW-1:1]))
  `NBF_ASSERT(A_WriteOnlyForPair, wr_en_q |-> $past(odd_valid))
  `NBF_ASSERT(A_WriteSlotHasNoRead, wr_en_q |-> grant_a_q == '0)
  `NBF_ASSERT(A_GrantsOneHot, $onehot0(grant_a_q) && $onehot0(grant_b_q))
  `NBF_ASSERT(A_GrantsDisjoint, (grant_a_q & grant_b_q) == '0)
  /* verilator lint_on SYNCASYNCNET */

endmodule
