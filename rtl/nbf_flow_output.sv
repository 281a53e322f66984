// Output formatter and stream of the I/Q and color-flow processor
//
// I/Q lines come straight from the decimator and wait in a fixed delay equal
// to the flow branch, so both branches reach the formatter in the order their
// lines left the decimator. The formatter turns every event into beats, at
// most one per cycle, and pushes them into the output FIFO. The framer has
// reserved room for every one of them, so nothing here ever waits.
module nbf_flow_output
  import nbf_flow_pkg::*;
#(
    parameter int unsigned NBEAM = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // I/Q branch from the decimator, only the role and beam count are used
    input logic                            dec_start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input flow_line_t                      dec_line_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            dec_sample_valid_i,
    input flow_iq_t   [         NBEAM-1:0] dec_sample_i,
    input logic       [FlowSampleIdxW-1:0] dec_sample_index_i,
    input logic                            dec_eol_i,
    input flow_eol_t                       dec_eol_info_i,

    // Flow branch from the estimator
    input logic                        est_start_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input flow_line_t                  est_line_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        est_valid_i,
    input flow_est_t                   est_i,
    input logic       [           1:0] est_beam_i,
    input logic       [FlowDepthW-1:0] est_depth_i,
    input logic                        est_eol_i,
    input flow_eol_t                   est_eol_info_i,

    // Output stream
    output logic                  m_axis_tvalid_o,
    input  logic                  m_axis_tready_i,
    output logic [ FlowDataW-1:0] m_axis_tdata_o,
    output logic [FlowTuserW-1:0] m_axis_tuser_o,
    output logic                  m_axis_tlast_o,

    // Credits to the framer
    output logic                push_o,
    output logic [FlowOweW-1:0] fifo_count_o,

    // Line taken at m_axis, combinational
    output logic         line_done_o,
    output flow_status_t line_status_o
);

  // Reset, retimed at the entry of the unit
  logic rst_n;

  nbf_rst_retime u_rst_retime (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  `include "nbf_assert.svh"

  localparam int unsigned Lanes = FlowDataW / FlowSampleW;
  localparam int unsigned PairW = 2 * $bits(flow_iq_t);
  localparam int unsigned SamplesW = NBEAM * $bits(flow_iq_t);
  localparam int unsigned PayloadW = (SamplesW > $bits(flow_eol_t)) ? SamplesW : $bits(flow_eol_t);
  // Samples are 4 cycles apart, so at most 10 events are in the delay at once
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned OutW = FlowDataW + 2;

  typedef struct packed {
    logic eol;
    logic [1:0] beams_log2;
    logic [PayloadW-1:0] payload;
  } delay_entry_t;

  typedef struct packed {
    logic kind;
    logic eol;
    logic [FlowDataW-1:0] data;
  } out_beat_t;

  // I/Q branch delay
  logic                           iq_line_q;
  logic         [            1:0] iq_beams_q;
  logic                           iq_line_now;
  logic         [            1:0] iq_beams_now;
  logic                           delay_push;
  delay_entry_t                   delay_in;
  logic         [FlowIqDelay-1:0] delay_q;
  logic                           delay_out;
  delay_entry_t                   delay_head;
  logic                           queue_full;
  logic                           queue_empty;
  logic         [QueueCountW-1:0] queue_count;

  // Formatter
  flow_iq_t     [      Lanes-1:0] lanes;
  logic                           second_q;
  logic         [      PairW-1:0] second_data_q;
  logic                           push_q;
  out_beat_t                      beat_q;
  logic         [ FlowCountW-1:0] count_q;
  out_beat_t                      beat_d;
  logic                           push_d;
  logic                           second_d;
  logic                           format_data;
  logic                           format_eol;

  // Output FIFO
  logic                           fifo_full;
  logic                           fifo_empty;
  logic                           fifo_pop;
  out_beat_t                      fifo_head;

  // Role of the decimator's line, also when its start shares the cycle
  assign iq_line_now  = dec_start_i ? dec_line_i.role == RoleIq : iq_line_q;
  assign iq_beams_now = dec_start_i ? dec_line_i.cfg.beams_log2 : iq_beams_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      iq_line_q  <= 1'b0;
      iq_beams_q <= '0;
    end else if (dec_start_i) begin
      iq_line_q  <= iq_line_now;
      iq_beams_q <= iq_beams_now;
    end
  end

  // Flow lines leave the decimator here as well and are dropped on entry
  always_comb begin
    delay_in = '0;
    delay_in.eol = dec_eol_i;
    delay_in.beams_log2 = iq_beams_now;
    if (dec_eol_i) begin
      delay_in.payload = PayloadW'(dec_eol_info_i);
    end else begin
      delay_in.payload = PayloadW'(dec_sample_i);
    end
  end

  assign delay_push = iq_line_now && (dec_sample_valid_i || dec_eol_i);

  // Valid bits run through the delay, payloads wait in a queue beside it
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      delay_q <= '0;
    end else begin
      delay_q <= {delay_q[FlowIqDelay-2:0], delay_push};
    end
  end

  assign delay_out = delay_q[FlowIqDelay-1];

  nbf_fifo #(
      .WIDTH($bits(delay_entry_t)),
      .DEPTH(QueueDepth)
  ) u_delay_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .push_i (delay_push),
      .data_i (delay_in),
      .pop_i  (delay_out),
      .data_o (delay_head),
      .full_o (queue_full),
      .empty_o(queue_empty),
      .count_o(queue_count)
  );

  // Beam pairs of the delayed sample, lanes above the beam count as zero
  always_comb begin
    lanes = '0;
    for (int lane = 0; lane < NBEAM; lane++) begin
      if (lane < (1 << delay_head.beams_log2)) begin
        lanes[lane] = delay_head.payload[lane*$bits(flow_iq_t)+:$bits(flow_iq_t)];
      end
    end
  end

  // Formatter, one beat per cycle
  always_comb begin
    beat_d = '0;
    push_d = 1'b0;
    second_d = 1'b0;
    format_data = 1'b0;
    format_eol = 1'b0;
    if (second_q) begin
      beat_d.kind = RoleIq;
      beat_d.data = FlowDataW'(second_data_q);
      push_d = 1'b1;
      format_data = 1'b1;
    end else if (delay_out && !delay_head.eol) begin
      beat_d.kind = RoleIq;
      beat_d.data = {lanes[1], lanes[0]};
      push_d = 1'b1;
      second_d = delay_head.beams_log2 == 2'd2;
      format_data = 1'b1;
    end else if (delay_out) begin
      beat_d.kind = RoleIq;
      beat_d.eol = 1'b1;
      beat_d.data = end_of_line(flow_eol_t'(delay_head.payload[$bits(flow_eol_t)-1:0]), count_q);
      push_d = 1'b1;
      format_eol = 1'b1;
    end else if (est_valid_i) begin
      beat_d.kind = RoleFlow;
      beat_d.data = est_i;
      push_d = 1'b1;
      format_data = 1'b1;
    end else if (est_eol_i) begin
      beat_d.kind = RoleFlow;
      beat_d.eol = 1'b1;
      beat_d.data = end_of_line(est_eol_info_i, count_q);
      push_d = 1'b1;
      format_eol = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      second_q <= 1'b0;
      second_data_q <= '0;
      push_q <= 1'b0;
      beat_q <= '0;
      count_q <= '0;
    end else begin
      second_q <= second_d;
      if (second_d) begin
        second_data_q <= {lanes[3], lanes[2]};
      end
      push_q <= push_d;
      if (push_d) begin
        beat_q <= beat_d;
      end
      if (format_eol) begin
        count_q <= '0;
      end else if (format_data) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  // Output FIFO
  assign fifo_pop = m_axis_tvalid_o && m_axis_tready_i;

  nbf_fifo #(
      .WIDTH(OutW),
      .DEPTH(FlowOutFifoDepth)
  ) u_out_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .push_i (push_q),
      .data_i (beat_q),
      .pop_i  (fifo_pop),
      .data_o (fifo_head),
      .full_o (fifo_full),
      .empty_o(fifo_empty),
      .count_o(fifo_count_o)
  );

  assign push_o = push_q;

  // Valid is gated with the reset flop of the unit, so that it falls on the clock
  // edge of the reset through a timed path rather than through the clear pins of
  // the FIFO counters, while the receiving block keeps running
  assign m_axis_tvalid_o = rst_n && !fifo_empty;
  assign m_axis_tdata_o = fifo_head.data;
  assign m_axis_tuser_o = m_axis_tvalid_o ? FlowTuserW'({fifo_head.kind, fifo_head.eol}) : '0;
  assign m_axis_tlast_o = m_axis_tvalid_o && fifo_head.eol;

  // Line status from the end-of-line beat at the head
  assign line_done_o = fifo_pop && fifo_head.eol;
  assign line_status_o.kind = flow_role_e'(fifo_head.kind);
  assign line_status_o.line_no = fifo_head.data[15:0];
  assign line_status_o.count = fifo_head.data[31:16];
  assign line_status_o.up_flags = fifo_head.data[47:32];
  assign line_status_o.flags = fifo_head.data[63:48];

  function automatic logic [FlowDataW-1:0] end_of_line(flow_eol_t info,
                                                       logic [FlowCountW-1:0] count);
    return {info.flags, info.up_flags, count, info.line_no};
  endfunction

  // Nothing is dropped or lost on the way to m_axis
  `NBF_ASSERT(NoFifoOverflow, push_q |-> !fifo_full || fifo_pop)
  `NBF_ASSERT(NoQueueOverflow, delay_push |-> !queue_full)
  `NBF_ASSERT(DelayFindsPayload, delay_out |-> !queue_empty)
  `NBF_ASSERT(QueueHoldsDelay, $countones(delay_q) == 32'(queue_count))
  `NBF_ASSERT(NoFormatterCollision, $onehot0({second_q, delay_out, est_valid_i, est_eol_i}))
  `NBF_ASSERT(AxisHeld, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable
                        (fifo_head))
  `NBF_ASSERT_KNOWN(TvalidKnown, m_axis_tvalid_o)
  `NBF_ASSERT_KNOWN(PushKnown, push_q)

  // Branch events
  `NBF_ASSERT(DecEventsApart, $onehot0({dec_sample_valid_i, dec_eol_i}))
  `NBF_ASSERT(DecSamplesApart, dec_sample_valid_i |=> !dec_sample_valid_i [* 3])
  `NBF_ASSERT(DecIndexInRange, dec_sample_valid_i |-> 32'(dec_sample_index_i) < FlowMaxSamples)
  `NBF_ASSERT(EstEventsApart, $onehot0({est_start_i, est_valid_i, est_eol_i}))
  `NBF_ASSERT(EstFlowOnly, est_start_i |-> est_line_i.role == RoleFlow && est_line_i.last)
  `NBF_ASSERT(EstReservedZero, est_valid_i |-> est_i.flags.reserved == '0)
  `NBF_ASSERT(EstBeamInRange, est_valid_i |-> 32'(est_beam_i) < NBEAM)
  `NBF_ASSERT(EstDepthInRange, est_valid_i |-> 32'(est_depth_i) < FlowMaxLength)

endmodule
