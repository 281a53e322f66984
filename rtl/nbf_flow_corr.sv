// Nagoya-BF color-flow autocorrelator
//
// Every flow member runs the depths of its window through the wall filter and
// adds them into the lag-zero and lag-one sums of its packet, which the
// ensemble memory keeps per depth and beam. The beams of a sample take the
// shared datapath one per cycle: each reads its entry, writes the sample
// history back two cycles later and the sums six cycles later. During the last
// member of a packet nothing is written, and the final sums go to the
// estimator instead.
module nbf_flow_corr
  import nbf_flow_pkg::*;
#(
    parameter int unsigned NBEAM = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Decimated lines
    input logic                            start_i,
    input flow_line_t                      line_i,
    input logic                            sample_valid_i,
    input flow_iq_t   [         NBEAM-1:0] sample_i,
    input logic       [FlowSampleIdxW-1:0] sample_index_i,
    input logic                            eol_i,
    input flow_eol_t                       eol_info_i,

    // Final sums of the last member
    output logic                        start_o,
    output flow_line_t                  line_o,
    output logic                        sum_valid_o,
    output flow_sums_t                  sum_o,
    output logic       [           1:0] sum_beam_o,
    output logic       [FlowDepthW-1:0] sum_depth_o,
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
  localparam int unsigned OffsetW = FlowSampleIdxW + 1;
  localparam int unsigned WallW = FlowYW + 2;
  localparam int unsigned ProdW = 2 * FlowYW;
  localparam int unsigned PowerW = ProdW;
  localparam int unsigned CrossW = ProdW + 1;
  localparam int unsigned MinSpacing = 4;
  localparam logic [FlowR0W-1:0] R0Max = '1;
  localparam logic signed [FlowR1W-1:0] R1Max = {1'b0, {(FlowR1W - 1) {1'b1}}};
  localparam logic signed [FlowR1W-1:0] R1Min = {1'b1, {(FlowR1W - 1) {1'b0}}};

  typedef logic signed [FlowWallCoefW-1:0] coef_t;
  typedef logic signed [FlowYW-1:0] y_t;
  typedef logic signed [ProdW-1:0] prod_t;

  // Wall filter of one part, exact for every legal coefficient set
  function automatic logic signed [WallW-1:0] wall_filter(
      input coef_t c0, input coef_t c1, input coef_t c2, input logic signed [FlowSampleW-1:0] x0,
      input logic signed [FlowSampleW-1:0] x1, input logic signed [FlowSampleW-1:0] x2);
    wall_filter = WallW'(c0) * WallW'(x0) + WallW'(c1) * WallW'(x1) + WallW'(c2) * WallW'(x2);
  endfunction

  function automatic prod_t product(input y_t a, input y_t b);
    product = ProdW'(a) * ProdW'(b);
  endfunction

  // Line descriptor, held from start to the next start
  flow_line_t line_q;
  logic       line_open_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      line_q <= '0;
      line_open_q <= 1'b0;
    end else begin
      if (start_i) begin
        line_q <= line_i;
        line_open_q <= 1'b1;
      end else if (eol_i) begin
        line_open_q <= 1'b0;
      end
    end
  end

  logic              flow_line;
  logic  [BeamW-1:0] last_beam;
  coef_t             coef      [3];
  logic              power_on;
  logic              cross_on;

  assign flow_line = line_q.role == RoleFlow;
  assign last_beam = BeamW'((1 << line_q.cfg.beams_log2) - 1);
  assign power_on  = 32'(line_q.proc) + 1 >= 32'(line_q.cfg.wall_taps);
  assign cross_on  = 32'(line_q.proc) >= 32'(line_q.cfg.wall_taps);

  for (genvar k = 0; k < 3; k++) begin : g_coef
    assign coef[k] = (32'(k) < 32'(line_q.cfg.wall_taps)) ? coef_t'(line_q.cfg.wall_coef[k]) : '0;
  end

  // Window decode
  logic [OffsetW-1:0] offset;
  logic               hit;

  assign offset = {1'b0, sample_index_i} - {1'b0, line_q.cfg.flow_start};
  assign hit = sample_valid_i && flow_line && !offset[OffsetW-1] &&
               (offset[OffsetW-2:0] < FlowSampleIdxW'(line_q.cfg.flow_length));

  // Beam issue, one beam per cycle from the cycle after the sample
  logic                      issue_q;
  logic     [     BeamW-1:0] issue_beam_q;
  logic     [FlowDepthW-1:0] issue_depth_q;
  flow_iq_t [     NBEAM-1:0] samples_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
      issue_beam_q <= '0;
    end else if (hit) begin
      issue_q <= 1'b1;
      issue_beam_q <= '0;
    end else if (issue_q) begin
      if (issue_beam_q == last_beam) begin
        issue_q <= 1'b0;
      end else begin
        issue_beam_q <= issue_beam_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hit) begin
      issue_depth_q <= offset[FlowDepthW-1:0];
      samples_q <= sample_i;
    end
  end

  // Ensemble memory ports
  logic        [       NBEAM-1:0]                 read_req;
  logic        [       NBEAM-1:0]                 write_history;
  logic        [       NBEAM-1:0]                 write_sums;
  logic        [       NBEAM-1:0][FlowEntryW-1:0] rdata;
  logic        [  FlowDepthW-1:0]                 history_addr;
  logic        [  FlowDepthW-1:0]                 sums_addr;
  logic        [FlowMemWidth-1:0]                 history_wdata;
  flow_entry_t                                    sums_wdata;
  flow_iq_t                                       issue_x;

  for (genvar b = 0; b < NBEAM; b++) begin : g_read
    assign read_req[b] = issue_q && (issue_beam_q == BeamW'(b)) && !line_q.fresh;
  end

  always_comb begin
    issue_x = '0;
    for (int b = 0; b < NBEAM; b++) begin
      if (issue_beam_q == BeamW'(b)) begin
        issue_x = samples_q[b];
      end
    end
  end

  // Read stage
  logic                         rd_valid_q;
  logic        [     BeamW-1:0] rd_beam_q;
  logic        [FlowDepthW-1:0] rd_depth_q;
  flow_iq_t                     rd_x_q;
  flow_entry_t                  entry_read;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= issue_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_q) begin
      rd_beam_q  <= issue_beam_q;
      rd_depth_q <= issue_depth_q;
      rd_x_q     <= issue_x;
    end
  end

  // A fresh member starts from an all-zero entry and reads nothing
  always_comb begin
    entry_read = '0;
    for (int b = 0; b < NBEAM; b++) begin
      if (!line_q.fresh && rd_beam_q == BeamW'(b)) begin
        entry_read = flow_entry_t'(rdata[b]);
      end
    end
  end

  // Wall filter stage
  logic                         wf_valid_q;
  logic        [     BeamW-1:0] wf_beam_q;
  logic        [FlowDepthW-1:0] wf_depth_q;
  flow_iq_t                     wf_x_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The reserved bits of an entry are read back but never used
  flow_entry_t                  wf_entry_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [     WallW-1:0] wf_y_i;
  logic signed [     WallW-1:0] wf_y_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      wf_valid_q <= 1'b0;
    end else begin
      wf_valid_q <= rd_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_q) begin
      wf_beam_q  <= rd_beam_q;
      wf_depth_q <= rd_depth_q;
      wf_x_q     <= rd_x_q;
      wf_entry_q <= entry_read;
    end
  end

  assign wf_y_i = wall_filter(
      coef[0], coef[1], coef[2], wf_x_q.i, wf_entry_q.x1.i, wf_entry_q.x2.i
  );
  assign wf_y_q = wall_filter(
      coef[0], coef[1], coef[2], wf_x_q.q, wf_entry_q.x1.q, wf_entry_q.x2.q
  );

  // The sample history is written back from here, two cycles after its read
  assign history_addr = wf_depth_q;

  // New x2 and x1
  assign history_wdata = {wf_entry_q.x1, wf_x_q};

  for (genvar b = 0; b < NBEAM; b++) begin : g_write_history
    assign write_history[b] = wf_valid_q && !line_q.last && (wf_beam_q == BeamW'(b));
  end

  // Product stage
  logic                         pr_valid_q;
  logic        [     BeamW-1:0] pr_beam_q;
  logic        [FlowDepthW-1:0] pr_depth_q;
  y_t                           pr_y_i_q;
  y_t                           pr_y_q_q;
  y_t                           pr_y1_i_q;
  y_t                           pr_y1_q_q;
  logic                         pr_sat_q;
  logic        [   FlowR0W-1:0] pr_r0_q;
  logic signed [   FlowR1W-1:0] pr_r1_re_q;
  logic signed [   FlowR1W-1:0] pr_r1_im_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pr_valid_q <= 1'b0;
    end else begin
      pr_valid_q <= wf_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wf_valid_q) begin
      pr_beam_q  <= wf_beam_q;
      pr_depth_q <= wf_depth_q;
      pr_y_i_q   <= y_t'(wf_y_i);
      pr_y_q_q   <= y_t'(wf_y_q);
      pr_y1_i_q  <= wf_entry_q.y1_i;
      pr_y1_q_q  <= wf_entry_q.y1_q;
      pr_sat_q   <= wf_entry_q.sat;
      pr_r0_q    <= wf_entry_q.r0;
      pr_r1_re_q <= wf_entry_q.r1_re;
      pr_r1_im_q <= wf_entry_q.r1_im;
    end
  end

  // Increment stage, six products in
  logic                         in_valid_q;
  logic        [     BeamW-1:0] in_beam_q;
  logic        [FlowDepthW-1:0] in_depth_q;
  y_t                           in_y_i_q;
  y_t                           in_y_q_q;
  prod_t                        in_ii_q;
  prod_t                        in_qq_q;
  prod_t                        in_i_i1_q;
  prod_t                        in_q_q1_q;
  prod_t                        in_q_i1_q;
  prod_t                        in_i_q1_q;
  logic                         in_sat_q;
  logic        [   FlowR0W-1:0] in_r0_q;
  logic signed [   FlowR1W-1:0] in_r1_re_q;
  logic signed [   FlowR1W-1:0] in_r1_im_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= pr_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pr_valid_q) begin
      in_beam_q  <= pr_beam_q;
      in_depth_q <= pr_depth_q;
      in_y_i_q   <= pr_y_i_q;
      in_y_q_q   <= pr_y_q_q;
      in_ii_q    <= product(pr_y_i_q, pr_y_i_q);
      in_qq_q    <= product(pr_y_q_q, pr_y_q_q);
      in_i_i1_q  <= product(pr_y_i_q, pr_y1_i_q);
      in_q_q1_q  <= product(pr_y_q_q, pr_y1_q_q);
      in_q_i1_q  <= product(pr_y_q_q, pr_y1_i_q);
      in_i_q1_q  <= product(pr_y_i_q, pr_y1_q_q);
      in_sat_q   <= pr_sat_q;
      in_r0_q    <= pr_r0_q;
      in_r1_re_q <= pr_r1_re_q;
      in_r1_im_q <= pr_r1_im_q;
    end
  end

  // Accumulate stage, increments in. Members before the wall filter has its
  // taps filled add nothing.
  logic                         ac_valid_q;
  logic        [     BeamW-1:0] ac_beam_q;
  logic        [FlowDepthW-1:0] ac_depth_q;
  y_t                           ac_y_i_q;
  y_t                           ac_y_q_q;
  logic        [    PowerW-1:0] ac_power_q;
  logic signed [    CrossW-1:0] ac_cross_re_q;
  logic signed [    CrossW-1:0] ac_cross_im_q;
  logic                         ac_sat_q;
  logic        [   FlowR0W-1:0] ac_r0_q;
  logic signed [   FlowR1W-1:0] ac_r1_re_q;
  logic signed [   FlowR1W-1:0] ac_r1_im_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ac_valid_q <= 1'b0;
    end else begin
      ac_valid_q <= in_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      ac_beam_q     <= in_beam_q;
      ac_depth_q    <= in_depth_q;
      ac_y_i_q      <= in_y_i_q;
      ac_y_q_q      <= in_y_q_q;
      ac_power_q    <= power_on ? PowerW'(in_ii_q) + PowerW'(in_qq_q) : '0;
      ac_cross_re_q <= cross_on ? CrossW'(in_i_i1_q) + CrossW'(in_q_q1_q) : '0;
      ac_cross_im_q <= cross_on ? CrossW'(in_q_i1_q) - CrossW'(in_i_q1_q) : '0;
      ac_sat_q      <= in_sat_q;
      ac_r0_q       <= in_r0_q;
      ac_r1_re_q    <= in_r1_re_q;
      ac_r1_im_q    <= in_r1_im_q;
    end
  end

  // Saturating sums
  logic        [  FlowR0W:0] r0_full;
  logic signed [  FlowR1W:0] r1_re_full;
  logic signed [  FlowR1W:0] r1_im_full;
  logic                      r0_over;
  logic                      r1_re_over;
  logic                      r1_im_over;
  logic        [FlowR0W-1:0] r0_next;
  logic signed [FlowR1W-1:0] r1_re_next;
  logic signed [FlowR1W-1:0] r1_im_next;

  assign r0_full = (FlowR0W + 1)'(ac_r0_q) + (FlowR0W + 1)'(ac_power_q);
  assign r1_re_full = (FlowR1W + 1)'(ac_r1_re_q) + (FlowR1W + 1)'(ac_cross_re_q);
  assign r1_im_full = (FlowR1W + 1)'(ac_r1_im_q) + (FlowR1W + 1)'(ac_cross_im_q);
  assign r0_over = r0_full[FlowR0W];
  assign r1_re_over = r1_re_full[FlowR1W] != r1_re_full[FlowR1W-1];
  assign r1_im_over = r1_im_full[FlowR1W] != r1_im_full[FlowR1W-1];
  assign r0_next = r0_over ? R0Max : r0_full[FlowR0W-1:0];
  assign r1_re_next = !r1_re_over ? r1_re_full[FlowR1W-1:0] : r1_re_full[FlowR1W] ? R1Min : R1Max;
  assign r1_im_next = !r1_im_over ? r1_im_full[FlowR1W-1:0] : r1_im_full[FlowR1W] ? R1Min : R1Max;

  // New sums, written back from here six cycles after the read
  logic                         nw_valid_q;
  logic        [     BeamW-1:0] nw_beam_q;
  logic        [FlowDepthW-1:0] nw_depth_q;
  y_t                           nw_y_i_q;
  y_t                           nw_y_q_q;
  logic                         nw_sat_q;
  logic        [   FlowR0W-1:0] nw_r0_q;
  logic signed [   FlowR1W-1:0] nw_r1_re_q;
  logic signed [   FlowR1W-1:0] nw_r1_im_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      nw_valid_q <= 1'b0;
    end else begin
      nw_valid_q <= ac_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ac_valid_q) begin
      nw_beam_q  <= ac_beam_q;
      nw_depth_q <= ac_depth_q;
      nw_y_i_q   <= ac_y_i_q;
      nw_y_q_q   <= ac_y_q_q;
      nw_sat_q   <= ac_sat_q | r0_over | r1_re_over | r1_im_over;
      nw_r0_q    <= r0_next;
      nw_r1_re_q <= r1_re_next;
      nw_r1_im_q <= r1_im_next;
    end
  end

  // Output stage, also the one-cycle write deferral
  logic                         out_valid_q;
  logic        [     BeamW-1:0] out_beam_q;
  logic        [FlowDepthW-1:0] out_depth_q;
  y_t                           out_y_i_q;
  y_t                           out_y_q_q;
  logic                         out_sat_q;
  logic        [   FlowR0W-1:0] out_r0_q;
  logic signed [   FlowR1W-1:0] out_r1_re_q;
  logic signed [   FlowR1W-1:0] out_r1_im_q;
  logic                         defer_q;
  logic                         sums_due;
  logic                         defer;

  // The sums of a sample go back six cycles after its read, so they meet the
  // read of the next sample when samples come exactly six cycles apart. The
  // read wins and the sums go one cycle later from the output stage, where
  // the next read is at least three cycles away.
  always_comb begin
    defer = 1'b0;
    for (int b = 0; b < NBEAM; b++) begin
      defer = defer | (read_req[b] && nw_beam_q == BeamW'(b));
    end
    defer = defer && sums_due;
  end

  assign sums_due = nw_valid_q && !line_q.last;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      defer_q <= 1'b0;
    end else begin
      out_valid_q <= nw_valid_q;
      defer_q <= defer;
    end
  end

  always_ff @(posedge clk_i) begin
    if (nw_valid_q) begin
      out_beam_q  <= nw_beam_q;
      out_depth_q <= nw_depth_q;
      out_y_i_q   <= nw_y_i_q;
      out_y_q_q   <= nw_y_q_q;
      out_sat_q   <= nw_sat_q;
      out_r0_q    <= nw_r0_q;
      out_r1_re_q <= nw_r1_re_q;
      out_r1_im_q <= nw_r1_im_q;
    end
  end

  for (genvar b = 0; b < NBEAM; b++) begin : g_write_sums
    assign write_sums[b] = (sums_due && !read_req[b] && (nw_beam_q == BeamW'(b))) ||
                           (defer_q && (out_beam_q == BeamW'(b)));
  end

  assign sums_addr = defer_q ? out_depth_q : nw_depth_q;

  always_comb begin
    sums_wdata = '0;
    if (defer_q) begin
      sums_wdata.y1_i  = out_y_i_q;
      sums_wdata.y1_q  = out_y_q_q;
      sums_wdata.r0    = out_r0_q;
      sums_wdata.r1_re = out_r1_re_q;
      sums_wdata.r1_im = out_r1_im_q;
      sums_wdata.sat   = out_sat_q;
    end else begin
      sums_wdata.y1_i  = nw_y_i_q;
      sums_wdata.y1_q  = nw_y_q_q;
      sums_wdata.r0    = nw_r0_q;
      sums_wdata.r1_re = nw_r1_re_q;
      sums_wdata.r1_im = nw_r1_im_q;
      sums_wdata.sat   = nw_sat_q;
    end
  end

  // Memories, macro 0 holds the sample history and macros 1 to 3 the sums
  for (genvar b = 0; b < NBEAM; b++) begin : g_beam
    for (genvar q = 0; q < FlowMemMacros; q++) begin : g_macro
      logic                    write;
      logic                    en;
      logic [  FlowDepthW-1:0] addr;
      logic [FlowMemWidth-1:0] wdata;

      assign write = (q == 0) ? write_history[b] : write_sums[b];
      assign en = read_req[b] | write;
      assign addr = write ? ((q == 0) ? history_addr : sums_addr) : issue_depth_q;
      assign wdata = (q == 0) ? history_wdata : sums_wdata[q*FlowMemWidth+:FlowMemWidth];

      nbf_sram_1p #(
          .DEPTH(FlowMemDepth),
          .WIDTH(FlowMemWidth)
      ) u_sram (
          .clk_i  (clk_i),
          .en_i   (en),
          .we_i   (write),
          .addr_i (addr),
          .wdata_i(wdata),
          .rdata_o(rdata[b][q*FlowMemWidth+:FlowMemWidth])
      );

      `NBF_ASSERT(NoPortCollision, !(read_req[b] && write))
    end
  end

  // Sums of the last member
  logic out_send;

  assign out_send = out_valid_q && line_q.last && ({1'b0, out_depth_q} < line_q.limit);

  assign sum_valid_o = out_send;
  assign sum_o = '{sat: out_sat_q, r0: out_r0_q, r1_re: out_r1_re_q, r1_im: out_r1_im_q};
  assign sum_beam_o = out_beam_q;
  assign sum_depth_o = out_depth_q;

  // Packet saturation from the decimator, restarted by a fresh member
  logic pkt_iq_sat_q;
  logic pkt_iq_sat;

  assign pkt_iq_sat = (pkt_iq_sat_q && !line_q.fresh) || eol_info_i.flags.iq_sat;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pkt_iq_sat_q <= 1'b0;
    end else if (eol_i && flow_line) begin
      pkt_iq_sat_q <= pkt_iq_sat;
    end
  end

  // Line events of the last member. Lines start at least 32 cycles apart
  // and end at least 16 apart, so one held copy of each covers the delay.
  logic      [FlowCorrLat-1:0] start_delay_q;
  logic      [FlowCorrLat-1:0] eol_delay_q;
  flow_eol_t                   eol_info_q;
  flow_eol_t                   eol_info;
  logic                        last_start;
  logic                        last_eol;

  always_comb begin
    eol_info = eol_info_i;
    eol_info.flags.iq_sat = pkt_iq_sat;
  end

  assign last_start = start_i && (line_i.role == RoleFlow) && line_i.last;
  assign last_eol   = eol_i && flow_line && line_q.last;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      start_delay_q <= '0;
      eol_delay_q <= '0;
      eol_info_q <= '0;
    end else begin
      start_delay_q <= {start_delay_q[FlowCorrLat-2:0], last_start};
      eol_delay_q   <= {eol_delay_q[FlowCorrLat-2:0], last_eol};
      if (last_eol) begin
        eol_info_q <= eol_info;
      end
    end
  end

  assign start_o = start_delay_q[FlowCorrLat-1];
  assign line_o = line_q;
  assign eol_o = eol_delay_q[FlowCorrLat-1];
  assign eol_info_o = eol_info_q;

  // Line events
  logic flow_start;
  logic pipeline_busy;

  assign flow_start = start_i && line_i.role == RoleFlow;
  assign pipeline_busy = issue_q || rd_valid_q || wf_valid_q || pr_valid_q || in_valid_q ||
                         ac_valid_q || nw_valid_q || defer_q;

  `NBF_ASSERT_KNOWN(StartKnown, start_i)
  `NBF_ASSERT_KNOWN(SampleValidKnown, sample_valid_i)
  `NBF_ASSERT_KNOWN(EolKnown, eol_i)
  `NBF_ASSERT(OneEventPerCycle, $onehot0({start_i, sample_valid_i, eol_i}))
  `NBF_ASSERT(StartBetweenLines, start_i |-> !line_open_q)
  `NBF_ASSERT(SampleInsideLine, sample_valid_i |-> line_open_q)
  `NBF_ASSERT(EolInsideLine, eol_i |-> line_open_q)
  `NBF_ASSERT(SampleSpacing, sample_valid_i |=> !sample_valid_i [* MinSpacing - 1])
  `NBF_ASSERT(SampleKnown, hit |-> !$isunknown(sample_i))
  `NBF_ASSERT(StartOneInFlight, start_i |-> start_delay_q == '0)
  `NBF_ASSERT(EolOneInFlight, eol_i |-> eol_delay_q == '0)

  // Settings of a flow line
  `NBF_ASSERT(BeamsFit, flow_start |-> (32'd1 << line_i.cfg.beams_log2) <= NBEAM)
  `NBF_ASSERT(TapsLegal, flow_start |-> line_i.cfg.wall_taps != '0)
  `NBF_ASSERT(
      LengthLegal,
      flow_start |-> line_i.cfg.flow_length != '0 && 32'(line_i.cfg.flow_length) <= FlowMaxLength)
  `NBF_ASSERT(LimitLegal, flow_start |-> line_i.limit <= line_i.cfg.flow_length)
  `NBF_ASSERT(FreshFirst, flow_start |-> line_i.fresh == (line_i.proc == '0))

  // Datapath
  `NBF_ASSERT(IssueDone, hit |-> !issue_q || issue_beam_q == last_beam)
  // A depth that no earlier member of the packet covered reads an entry left
  // by an older packet, or one never written, and is never sent
  `NBF_ASSERT(WallInRange, wf_valid_q && !$isunknown({wf_x_q, wf_entry_q.x1, wf_entry_q.x2})
                           |-> wf_y_i == WallW'(y_t'(wf_y_i)) && wf_y_q == WallW'(y_t'(wf_y_q)))

  // A new line finds every write of the previous one done, which is the line
  // start rule seen from here
  `NBF_ASSERT(StartOnEmptyPipeline, start_i |-> !pipeline_busy)

  // A deferred write holds the write data, so the sums behind it wait as well
  `NBF_ASSERT(OneSumsWriter, defer_q && sums_due |-> defer)

  // An entry whose write is still in flight is never read
  for (genvar b = 0; b < NBEAM; b++) begin : g_hazard
    logic [6:0] pending;

    assign pending = {
      rd_valid_q && rd_beam_q == BeamW'(b) && rd_depth_q == issue_depth_q,
      wf_valid_q && wf_beam_q == BeamW'(b) && wf_depth_q == issue_depth_q,
      pr_valid_q && pr_beam_q == BeamW'(b) && pr_depth_q == issue_depth_q,
      in_valid_q && in_beam_q == BeamW'(b) && in_depth_q == issue_depth_q,
      ac_valid_q && ac_beam_q == BeamW'(b) && ac_depth_q == issue_depth_q,
      nw_valid_q && nw_beam_q == BeamW'(b) && nw_depth_q == issue_depth_q,
      defer_q && out_beam_q == BeamW'(b) && out_depth_q == issue_depth_q
    };

    `NBF_ASSERT(NoReadInFlight, read_req[b] |-> pending == '0)
  end

  `NBF_COVER(DeferredWrite, defer)
  `NBF_COVER(FreshLastMember, start_i && line_i.fresh && line_i.last)

endmodule
