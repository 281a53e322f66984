// Signals of the delay generator under test
interface tb_delay_gen_if
  import nbf_pkg::*;
#(
    parameter int unsigned NCH   = 8,
    parameter int unsigned NBEAM = 4
) (
    input logic clk_i
);

  logic                               rst_ni;
  logic                               phase_i;
  line_timing_t                       lt_i;
  line_cfg_t                          cfg_i;
  logic                               lp_clear_i;
  logic                               lp_wr_i;
  logic         [          NBEAM-1:0] lp_beams_i;
  logic         [                5:0] lp_chan_i;
  logic         [          NBEAM-1:0] lp_mbeams_i;
  logic         [                5:0] lp_mchan_i;
  lane_param_t                        lp_i;
  logic         [        SegCntW-1:0] seg_count_i;
  logic         [          NBEAM-1:0] seg_rd_o;
  logic         [  NBEAM*SegIdxW-1:0] seg_idx_o;
  logic         [          NBEAM-1:0] seg_valid_i;
  logic         [     NBEAM*BndW-1:0] seg_bnd_i;
  logic         [NBEAM*CodeW*NCH-1:0] seg_codes_i;
  logic         [ NCH*NBEAM*TauW-1:0] lane_tau_o;
  logic         [NCH*NBEAM*StepW-1:0] lane_step_o;
  logic                               clamp_o;

endinterface
