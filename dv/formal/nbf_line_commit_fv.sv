// Proof harness of the commit against a fetch start in nbf_line_ctrl, every input free
module nbf_line_commit_fv
  import nbf_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       rst_pre_ni,
    input logic                       enable_i,
    input logic                       commit_i,
    input logic                       stop_i,
    input frame_t                     frame_i,
    input logic          [      23:0] watchdog_i,
    input logic          [ShiftW-1:0] out_shift_i,
    input logic                       locked_i,
    input logic                       phase_i,
    input logic          [ WidxW-1:0] period_i,
    input logic                       trig_i,
    input logic                       trig_skip_i,
    input logic                       tf_busy_i,
    input logic                       tf_hdr_seen_i,
    input logic          [WordsW-1:0] tf_remaining_i,
    input logic                       tf_result_valid_i,
    input fetch_result_t              tf_result_i,
    input logic                       clamp_i,
    input logic          [      15:0] excluded_i,
    input logic          [      15:0] mask_sat_i,
    input logic          [      15:0] mask_stuck_i,
    input logic          [      15:0] mask_mis_i
);

  localparam int unsigned Channels = 16;

  logic tf_start;
  logic [AxiAddrW-1:0] tf_addr;
  line_cfg_t tf_cfg;
  logic [LineW-1:0] tf_tag;
  logic tf_cancel;
  logic tf_activate;
  logic health_swap;
  logic mask_query;
  logic [AgeW-1:0] mask_age;
  line_timing_t line_timing;
  line_cfg_t act_cfg;
  token_t token;
  logic busy;
  logic frame_active;
  logic [LineW-1:0] next_line;
  logic last_valid;
  logic [Channels-1:0] last_sat;
  logic [Channels-1:0] last_stuck;
  logic [Channels-1:0] last_mis;
  logic [Channels-1:0] last_excl;

  nbf_line_ctrl #(
      .NCH  (Channels),
      .NBEAM(2)
  ) u_line_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_pre_ni),
      .enable_i         (enable_i),
      .commit_i         (commit_i),
      .stop_i           (stop_i),
      .frame_i          (frame_i),
      .watchdog_i       (watchdog_i),
      .out_shift_i      (out_shift_i),
      .locked_i         (locked_i),
      .phase_i          (phase_i),
      .period_i         (period_i),
      .trig_i           (trig_i),
      .trig_skip_i      (trig_skip_i),
      .tf_busy_i        (tf_busy_i),
      .tf_hdr_seen_i    (tf_hdr_seen_i),
      .tf_remaining_i   (tf_remaining_i),
      .tf_result_valid_i(tf_result_valid_i),
      .tf_result_i      (tf_result_i),
      .tf_start_o       (tf_start),
      .tf_addr_o        (tf_addr),
      .tf_cfg_o         (tf_cfg),
      .tf_tag_o         (tf_tag),
      .tf_cancel_o      (tf_cancel),
      .tf_activate_o    (tf_activate),
      .clamp_i          (clamp_i),
      .excluded_i       (excluded_i),
      .mask_sat_i       (mask_sat_i),
      .mask_stuck_i     (mask_stuck_i),
      .mask_mis_i       (mask_mis_i),
      .health_swap_o    (health_swap),
      .mask_query_o     (mask_query),
      .mask_age_o       (mask_age),
      .lt_o             (line_timing),
      .act_cfg_o        (act_cfg),
      .tok_o            (token),
      .busy_o           (busy),
      .frame_active_o   (frame_active),
      .next_line_o      (next_line),
      .last_valid_o     (last_valid),
      .last_sat_o       (last_sat),
      .last_stuck_o     (last_stuck),
      .last_mis_o       (last_mis),
      .last_excl_o      (last_excl)
  );

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // The unit retimes its reset by one flop, so it takes rst_pre_ni one cycle ahead
  // and rst_ni is the reset inside it, from which the checks below start
  always_comb assume (rst_ni == u_line_ctrl.rst_n);

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Commit of the previous cycle
  logic running_q;
  logic commit_q;

  always_ff @(posedge clk_i) begin
    running_q <= rst_ni;
    commit_q  <= commit_i;
  end

  // A fetch start of the commit cycle is held back, so no start leaves
  // line control in the cycle after a commit
  always_comb begin
    if (rst_ni && running_q && commit_q) begin
      assert (!tf_start);
    end
  end

endmodule
