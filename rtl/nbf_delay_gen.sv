// Lane delay generator. Every lane keeps a next-line parameter set written by
// the table fetch and a 13-bit delay accumulator that loads its initial delay
// at the activate tick. Per beam we read segment entries ahead and compare the
// head boundary in phase 1, then add and clamp all lanes of a matching beam in
// phase 0 of the compute period and derive the read step in phase 1.
module nbf_delay_gen
  import nbf_pkg::*;
#(
    parameter int unsigned NCH   = 64,
    parameter int unsigned NBEAM = 4
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               phase_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // We read only the timing flags and n of lt_i and the beam count of cfg_i
    input  line_timing_t                       lt_i,
    input  line_cfg_t                          cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               lp_clear_i,
    input  logic                               lp_wr_i,
    input  logic         [          NBEAM-1:0] lp_beams_i,
    input  logic         [                5:0] lp_chan_i,
    input  logic         [          NBEAM-1:0] lp_mbeams_i,
    input  logic         [                5:0] lp_mchan_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Weight and start belong to the interpolator
    input  lane_param_t                        lp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [        SegCntW-1:0] seg_count_i,
    output logic         [          NBEAM-1:0] seg_rd_o,
    output logic         [  NBEAM*SegIdxW-1:0] seg_idx_o,
    input  logic         [          NBEAM-1:0] seg_valid_i,
    input  logic         [     NBEAM*BndW-1:0] seg_bnd_i,
    input  logic         [NBEAM*CodeW*NCH-1:0] seg_codes_i,
    output logic         [ NCH*NBEAM*TauW-1:0] lane_tau_o,
    output logic         [NCH*NBEAM*StepW-1:0] lane_step_o,
    output logic                               clamp_o
);

  // Reset, retimed at the entry of the unit
  logic rst_n;

  nbf_rst_retime u_rst_retime (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  `include "nbf_assert.svh"

  localparam int unsigned NL = NCH * NBEAM;
  localparam int unsigned CodesW = CodeW * NCH;
  localparam int unsigned TargetW = BndW + 1;
  localparam int unsigned ChanW = 6;

  // Period events
  logic                    activate;
  logic                    advance;
  logic                    evaluate;
  logic                    run_d;
  logic                    run_q;
  logic [     TargetW-1:0] target;

  // Per beam
  logic [       NBEAM-1:0] update;
  logic [NBEAM*CodesW-1:0] codes;
  logic [       NBEAM-1:0] beam_in_use;
  logic [       NBEAM-1:0] beam_clamp;

  // Per lane
  logic [          NL-1:0] lane_write;
  logic [          NL-1:0] lane_clamp;

  logic                    clamp_d;
  logic                    clamp_q;

  assign activate = phase_i & lt_i.activate;
  assign advance  = phase_i & lt_i.compute;
  assign evaluate = !phase_i;

  // Line in progress
  always_comb begin
    run_d = run_q;
    if (activate) begin
      run_d = 1'b1;
    end else if (advance && lt_i.last) begin
      run_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= run_d;
    end
  end

  // Boundary that the next compute would use
  // Outside compute periods the next compute is output 0, whose boundary is 1.
  assign target = lt_i.compute ? TargetW'(lt_i.n) + TargetW'(2) : TargetW'(1);

  // Beams
  for (genvar b = 0; b < NBEAM; b++) begin : g_beam
    nbf_delay_beam #(
        .NCH(NCH)
    ) u_beam (
        .clk_i      (clk_i),
        .rst_ni     (rst_n),
        .phase_i    (phase_i),
        .activate_i (activate),
        .run_i      (run_q & beam_in_use[b]),
        .compute_i  (lt_i.compute),
        .last_i     (lt_i.last),
        .target_i   (target),
        .seg_count_i(seg_count_i),
        .seg_rd_o   (seg_rd_o[b]),
        .seg_idx_o  (seg_idx_o[b*SegIdxW+:SegIdxW]),
        .seg_valid_i(seg_valid_i[b]),
        .seg_bnd_i  (seg_bnd_i[b*BndW+:BndW]),
        .seg_codes_i(seg_codes_i[b*CodesW+:CodesW]),
        .update_o   (update[b]),
        .codes_o    (codes[b*CodesW+:CodesW])
    );

    assign beam_in_use[b] = b < (1 << cfg_i.beams_log2);
    assign beam_clamp[b]  = beam_in_use[b] & (|lane_clamp[b*NCH+:NCH]);

    // Lanes
    for (genvar c = 0; c < NCH; c++) begin : g_lane
      localparam int unsigned Lane = b * NCH + c;

      assign lane_write[Lane] = lp_wr_i & ((lp_beams_i[b] & (lp_chan_i == ChanW'(c)))
                                      | (lp_mbeams_i[b] & (lp_mchan_i == ChanW'(c))));

      nbf_delay_lane u_lane (
          .clk_i     (clk_i),
          .rst_ni    (rst_n),
          .clear_i   (lp_clear_i),
          .write_i   (lane_write[Lane]),
          .tau0_i    (lp_i.tau0),
          .unit_i    (lp_i.unit),
          .dir_i     (lp_i.dir),
          .activate_i(activate),
          .evaluate_i(evaluate),
          .update_i  (update[b]),
          .advance_i (advance),
          .code_i    (codes[b*CodesW+c*CodeW+:CodeW]),
          .tau_o     (lane_tau_o[Lane*TauW+:TauW]),
          .step_o    (lane_step_o[Lane*StepW+:StepW]),
          .clamp_o   (lane_clamp[Lane])
      );
    end
  end

  // Clamp pulse
  // Lane clamp flags settle at the end of phase 0, so we reduce them in phase 1
  // and send one pulse at the tick.
  assign clamp_d = phase_i & (|beam_clamp);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      clamp_q <= 1'b0;
    end else begin
      clamp_q <= clamp_d;
    end
  end

  assign clamp_o = clamp_q;

  // Checks
  // The disable clause samples rst_ni, which lint reports as a mixed
  // synchronous and asynchronous use.
  /* verilator lint_off SYNCASYNCNET */
  `NBF_ASSERT(
      LaneWriteInRange,
      lp_wr_i |-> (lp_beams_i == '0 || 32'(lp_chan_i) < NCH) && (lp_mbeams_i == '0 || 32'(lp_mchan_i) < NCH))
  `NBF_ASSERT(ClampPulse, clamp_o |=> !clamp_o)
  `NBF_ASSERT(TickEventsExclusive, !(lt_i.activate && lt_i.compute))
  `NBF_ASSERT_KNOWN(SegReadKnown, seg_rd_o)
  `NBF_ASSERT_KNOWN(ClampKnown, clamp_o)
  /* verilator lint_on SYNCASYNCNET */

endmodule
