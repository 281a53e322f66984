// Line framer of the I/Q and color-flow processor
//
// We take input beats from a small FIFO, at most one every two cycles, and
// decide at the first beat of every line whether it is processed or discarded.
// A processed line takes the frame position that the counter predicts, which
// gives its role, its packet and its member index, and the framer keeps the
// packet's flags and shortest member until its last member ends. A beat passes
// only when the output FIFO has room for every beat it can still cause, so the
// pipeline behind us never has to wait.
module nbf_flow_framer
  import nbf_flow_pkg::*;
#(
    parameter int unsigned NBEAM = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Input stream, tuser bit 0 marks the end-of-line beat
    input  logic                  s_axis_tvalid_i,
    output logic                  s_axis_tready_o,
    input  logic [ FlowDataW-1:0] s_axis_tdata_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [FlowTuserW-1:0] s_axis_tuser_i,
    input  logic                  s_axis_tlast_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Register file
    input  flow_frame_t  frame_i,
    input  logic         enable_i,
    input  logic         check_numbers_i,
    input  logic         commit_pending_i,
    output logic         apply_o,
    output flow_events_t events_o,
    output flow_state_t  state_o,

    // Output FIFO credits
    input logic [FlowOweW-1:0] fifo_count_i,
    input logic                push_i,

    // Line stream
    output logic                       start_o,
    output flow_line_t                 line_o,
    output logic                       data_valid_o,
    output logic       [FlowDataW-1:0] data_o,
    output logic                       eol_o,
    output flow_eol_t                  eol_info_o
);

  // Reset, retimed at the entry of the unit
  logic rst_n;

  nbf_rst_retime u_rst_retime (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  `include "nbf_assert.svh"

  localparam int unsigned InW = FlowDataW + 1;
  localparam int unsigned InCountW = $clog2(FlowInFifoDepth + 1);
  localparam int unsigned RoomW = FlowOweW + 1;
  localparam int unsigned OweW = $clog2(FlowMaxOwe + 1);
  localparam int unsigned GroupW = FlowBeatIdxW - 1;
  localparam int unsigned HoldW = $clog2(FlowLineGap + 1);
  localparam int unsigned AgeW = $clog2(FlowIdleDelay + 1);
  localparam int unsigned JobAgeW = $clog2(FlowRemBudget + 1);
  localparam int unsigned DividendW = FlowLineW + 1;
  localparam int unsigned Lanes = FlowDataW / FlowSampleW;
  localparam int unsigned TailMax = 4;
  // Output m completes with group m + 4, so the window test runs on groups
  localparam int unsigned GroupLead = 3;

  typedef enum logic [1:0] {
    ModeBetween,
    ModeProcess,
    ModeDiscard
  } mode_e;

  typedef enum logic [1:0] {
    JobIdle,
    JobLoad,
    JobPosition,
    JobMember
  } job_e;

  // Input FIFO
  logic                  in_push;
  logic                  in_pop;
  logic                  in_full;
  logic                  in_empty;
  logic [       InW-1:0] in_head;
  logic [  InCountW-1:0] in_count;
  logic                  head_eol;
  logic [ FlowDataW-1:0] head_data;
  logic [ FlowLineW-1:0] head_no;
  logic [FlowFlagsW-1:0] head_flags;

  // Control
  mode_e mode_q, mode_d;
  logic popped_q;
  logic aligned_q;
  logic running_q, running_d;
  logic                    enable_q;
  logic [       HoldW-1:0] hold_q;
  logic [        AgeW-1:0] age_q;
  logic [        AgeW-1:0] age_d;
  logic [   FlowLineW-1:0] last_no_q;
  logic                    idle_d;

  // Position of the next line
  logic [    FlowPosW-1:0] pos_q;
  logic [    FlowPosW-1:0] pos_d;
  logic [ FlowMemberW-1:0] member_q;
  logic [ FlowMemberW-1:0] member_d;
  logic [FlowPacketsW-1:0] packet_q;
  logic [FlowPacketsW-1:0] packet_d;

  // Open packet
  logic open_q, open_d;
  logic [FlowMemberW-1:0] proc_q, proc_d;
  logic [FlowLengthW-1:0] limit_q, limit_d;
  logic damaged_q, damaged_d;
  logic acc_gap_q, acc_gap_d;
  logic acc_long_q, acc_long_d;
  logic acc_invalid_q, acc_invalid_d;
  logic [FlowFlagsW-1:0] acc_up_q, acc_up_d;

  // Line in progress
  flow_line_t                    line_q;
  logic       [FlowBeatIdxW-1:0] beats_q;
  logic       [             2:0] sub_q;
  logic       [      GroupW-1:0] groups_q;
  logic                          long_q;
  logic       [      GroupW-1:0] win_lo_q;
  logic       [      GroupW-1:0] win_hi_q;

  // Credits
  logic       [        OweW-1:0] data_owe_q;
  logic       [        OweW-1:0] data_owe_d;
  logic       [        OweW-1:0] eol_owe_q;
  logic       [        OweW-1:0] eol_owe_d;
  logic       [ FlowLengthW-1:0] cover_q;
  logic       [ FlowLengthW-1:0] cover_d;
  logic       [        OweW-1:0] beams;
  logic       [        OweW-1:0] pairs;
  logic                          completes;
  logic                          extra;
  logic       [        OweW-1:0] tail;
  logic       [        OweW-1:0] in_window;
  logic       [      GroupW-1:0] outputs;
  logic       [    FlowOweW-1:0] owed_q;
  logic       [    FlowOweW-1:0] owed_d;
  logic       [       RoomW-1:0] room;

  // Gap follow-up and remainder jobs
  logic                          gap_pending_q;
  logic       [   FlowLineW-1:0] gap_count_q;
  logic                          gap_leave;
  job_e job_q, job_d;
  logic                          job_gap_q;
  logic       [     JobAgeW-1:0] job_age_q;
  logic                          rem_start;
  logic       [   DividendW-1:0] rem_dividend;
  logic       [    FlowPosW-1:0] rem_divisor;
  logic                          rem_busy;
  logic                          rem_done;
  // Only the packet index is taken from the quotient
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [   DividendW-1:0] rem_quotient;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [    FlowPosW-1:0] rem_remainder;
  logic       [    FlowPosW-1:0] frame_len;

  // Beat decision
  logic                          slot;
  logic                          hold_ok;
  logic                          pop;
  logic                          start;
  logic                          processed;
  logic                          pass_data;
  logic                          pass_eol;
  logic                          drop_eol;
  logic                          eol_pop;
  logic       [        OweW-1:0] first_owe;
  logic       [        OweW-1:0] owe;
  logic                          running_fall;
  logic                          frame_start;
  logic                          lost;
  logic                          align_trigger;
  logic                          gap_trigger;

  // Next line and end of line
  logic       [    FlowPosW-1:0] next_pos;
  logic       [ FlowMemberW-1:0] next_member;
  logic       [FlowPacketsW-1:0] next_packet;
  flow_line_t                    next_line;
  flow_line_t                    cur_line;
  logic       [    FlowPosW-1:0] cur_pos;
  logic       [ FlowMemberW-1:0] cur_member;
  logic       [FlowPacketsW-1:0] cur_packet;
  logic       [    FlowPosW-1:0] step_pos;
  logic       [ FlowMemberW-1:0] step_member;
  logic       [FlowPacketsW-1:0] step_packet;
  logic                          gap_now;
  logic       [   FlowLineW-1:0] gap_count;
  logic       [ FlowLengthW-1:0] limit_new;
  logic                          damaged_new;
  flow_eol_t                     eol_info;
  logic       [   FlowDataW-1:0] data_masked;

  // Input FIFO, ready follows the unit's reset so it is low while in reset
  assign s_axis_tready_o = rst_n & ~in_full;
  assign in_push = s_axis_tvalid_i & s_axis_tready_o;

  nbf_fifo #(
      .WIDTH(InW),
      .DEPTH(FlowInFifoDepth)
  ) u_in_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .push_i (in_push),
      .data_i ({s_axis_tuser_i[FlowTuserEol], s_axis_tdata_i}),
      .pop_i  (in_pop),
      .data_o (in_head),
      .full_o (in_full),
      .empty_o(in_empty),
      .count_o(in_count)
  );

  assign head_eol = in_head[FlowDataW];
  assign head_data = in_head[FlowDataW-1:0];
  assign head_no = head_data[FlowLineW-1:0];
  assign head_flags = head_data[32+:FlowFlagsW];

  // Frame length for the remainder unit
  assign frame_len = FlowPosW'(frame_i.iq_lines) +
                     FlowPosW'(frame_i.packets) * FlowPosW'(frame_i.ensemble);

  // Next line, aligned from zero when numbers are not checked
  always_comb begin
    next_pos = pos_q;
    next_member = member_q;
    next_packet = packet_q;
    if (!running_q && !check_numbers_i) begin
      next_pos = '0;
      next_member = '0;
      next_packet = '0;
    end

    next_line.role = (next_pos >= FlowPosW'(frame_i.iq_lines)) ? RoleFlow : RoleIq;
    next_line.member = (next_line.role == RoleFlow) ? next_member : '0;
    next_line.proc = open_q ? proc_q : '0;
    next_line.fresh = (next_line.role == RoleFlow) && !open_q;
    next_line.last = (next_line.role == RoleFlow) &&
                     (FlowEnsembleW'(next_member) == frame_i.ensemble - 1'b1);
    next_line.limit = open_q ? limit_q : frame_i.cfg.flow_length;
    next_line.cfg = frame_i.cfg;
  end

  // Beat decision
  assign room = RoomW'(FlowOutFifoDepth) - RoomW'(fifo_count_i) - RoomW'(owed_q);
  assign slot = !in_empty && !popped_q;
  assign hold_ok = (hold_q == HoldW'(FlowLineGap)) && (enable_i == enable_q);
  assign first_owe = (head_eol && (next_line.role == RoleIq || next_line.last)) ? OweW'(1) : '0;

  always_comb begin
    pop   = 1'b0;
    start = 1'b0;
    owe   = '0;
    unique case (mode_q)
      ModeBetween: begin
        if (!enable_i) begin
          pop = slot;
        end else if (hold_ok && job_q == JobIdle && !apply_o && room >= RoomW'(first_owe)) begin
          pop   = slot;
          start = slot;
          owe   = first_owe;
        end
      end
      ModeProcess: begin
        owe = head_eol ? eol_owe_q : data_owe_q;
        pop = slot && room >= RoomW'(owe);
      end
      default: begin
        pop = slot;
      end
    endcase
  end

  assign in_pop = pop;
  assign processed = start || mode_q == ModeProcess;
  assign pass_data = pop && processed && !head_eol && beats_q != FlowBeatIdxW'(FlowMaxBeats);
  assign pass_eol = pop && processed && head_eol;
  assign drop_eol = pop && !processed && head_eol;
  assign eol_pop = pop && head_eol;

  // Line in progress, or the one starting now
  assign cur_line = start ? next_line : line_q;
  assign cur_pos = start ? next_pos : pos_q;
  assign cur_member = start ? next_member : member_q;
  assign cur_packet = start ? next_packet : packet_q;

  // Position after a line without a gap
  always_comb begin
    step_pos = cur_pos + 1'b1;
    step_member = '0;
    step_packet = '0;
    if (cur_line.role == RoleIq) begin
      if (step_pos == FlowPosW'(frame_i.iq_lines) && frame_i.packets == '0) begin
        step_pos = '0;
      end
    end else if (!cur_line.last) begin
      step_member = cur_member + 1'b1;
      step_packet = cur_packet;
    end else if (cur_packet + 1'b1 != frame_i.packets) begin
      step_packet = cur_packet + 1'b1;
    end else begin
      step_pos = '0;
    end
  end

  // End-of-line checks and flags
  assign gap_now = check_numbers_i && head_no != last_no_q + 1'b1;
  assign gap_count = head_no - last_no_q - 1'b1;
  assign limit_new = (cover_q < cur_line.limit) ? cover_q : cur_line.limit;
  assign damaged_new = (!cur_line.fresh && damaged_q) || gap_now ||
                       (cur_line.fresh && cur_line.member != '0);

  always_comb begin
    eol_info = '0;
    eol_info.line_no = head_no;
    if (cur_line.role == RoleIq) begin
      eol_info.up_flags = head_flags;
      eol_info.flags.line_gap = gap_now;
      eol_info.flags.long_line = long_q;
    end else begin
      eol_info.up_flags = (cur_line.fresh ? '0 : acc_up_q) | head_flags;
      eol_info.flags.line_gap = (!cur_line.fresh && acc_gap_q) || gap_now;
      eol_info.flags.long_line = (!cur_line.fresh && acc_long_q) || long_q;
      eol_info.flags.member_invalid = (!cur_line.fresh && acc_invalid_q) ||
                                      (head_flags & frame_i.invalid_mask) != '0;
      eol_info.flags.short_member = limit_new < cur_line.cfg.flow_length;
      eol_info.flags.packet_damaged = damaged_new;
    end
  end

  // Lanes above the beam count carry zeros
  always_comb begin
    data_masked = head_data;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (lane >= NBEAM || lane >= (1 << cur_line.cfg.beams_log2)) begin
        data_masked[lane*FlowSampleW+:FlowSampleW] = '0;
      end
    end
  end

  // Running, stopping and lost packets
  assign running_fall = running_q && mode_q == ModeBetween && !enable_i;
  assign running_d = start || (running_q && !running_fall);
  assign gap_leave = gap_pending_q && DividendW'(line_q.member) + DividendW'(gap_count_q) + 1'b1 >=
                     DividendW'(frame_i.ensemble);
  assign lost = open_q && (gap_leave || running_fall);

  // A pending commit applies when idle, or at a frame start while running
  assign frame_start = running_q && enable_i && mode_q == ModeBetween && job_q == JobIdle &&
                       age_q >= AgeW'(FlowApplyAfterEol) && pos_q == '0;
  assign apply_o = commit_pending_i && (state_o.idle || frame_start);

  // Line mode
  always_comb begin
    mode_d = mode_q;
    if (eol_pop) begin
      mode_d = ModeBetween;
    end else if (pop && mode_q == ModeBetween) begin
      mode_d = start ? ModeProcess : ModeDiscard;
    end
  end

  // Owed beats and idle
  assign owed_d = owed_q + FlowOweW'(pop ? owe : '0) - FlowOweW'(push_i);
  assign age_d = pass_eol ? AgeW'(1) : (age_q == AgeW'(FlowIdleDelay)) ? age_q : age_q + 1'b1;
  assign idle_d = !running_d && owed_d == '0 && fifo_count_i == '0 && !push_i &&
                  age_d == AgeW'(FlowIdleDelay);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= ModeDiscard;
      popped_q <= 1'b0;
      aligned_q <= 1'b0;
      running_q <= 1'b0;
      enable_q <= 1'b0;
      hold_q <= HoldW'(FlowLineGap);
      age_q <= AgeW'(FlowIdleDelay);
      last_no_q <= '0;
      owed_q <= '0;
    end else begin
      mode_q <= mode_d;
      popped_q <= pop;
      running_q <= running_d;
      enable_q <= enable_i;
      age_q <= age_d;
      owed_q <= owed_d;
      if (eol_pop) begin
        aligned_q <= 1'b1;
        last_no_q <= head_no;
      end
      if (eol_pop || enable_i != enable_q || (apply_o && !running_q)) begin
        hold_q <= HoldW'(1);
      end else if (hold_q != HoldW'(FlowLineGap)) begin
        hold_q <= hold_q + 1'b1;
      end
    end
  end

  // Beat counts of the line in progress, cleared at every end of line
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      beats_q <= '0;
      sub_q <= '0;
      groups_q <= '0;
      long_q <= 1'b0;
    end else if (eol_pop) begin
      beats_q <= '0;
      sub_q <= '0;
      groups_q <= '0;
      long_q <= 1'b0;
    end else if (pass_data) begin
      beats_q <= beats_q + 1'b1;
      if (!start && sub_q == 3'((1 << line_q.cfg.decim_log2) - 1)) begin
        sub_q <= '0;
        groups_q <= groups_q + 1'b1;
      end else begin
        sub_q <= sub_q + 1'b1;
      end
    end else if (pop && processed && !head_eol) begin
      long_q <= 1'b1;
    end
  end

  // Line descriptor and window of the line in progress
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      line_q   <= '0;
      win_lo_q <= '0;
      win_hi_q <= '0;
    end else if (start) begin
      line_q <= next_line;
      win_lo_q <= GroupW'(next_line.cfg.flow_start) + GroupW'(GroupLead);
      win_hi_q <= GroupW'(next_line.cfg.flow_start) + GroupW'(next_line.limit) + GroupW'(GroupLead);
    end
  end

  // Beats owed by the next data beat and by the end-of-line beat, and the
  // depths the line covers. Beats are two cycles apart, so the values made
  // from the counts after one beat are ready for the next.
  always_comb begin
    beams = OweW'(1) << line_q.cfg.beams_log2;
    pairs = (line_q.cfg.beams_log2 == 2'd2) ? OweW'(2) : OweW'(1);
    completes = sub_q == 3'((1 << line_q.cfg.decim_log2) - 1) &&
                groups_q >= GroupW'(GroupLead) && beats_q != FlowBeatIdxW'(FlowMaxBeats);
    extra = sub_q != '0;
    tail = ((groups_q >= GroupW'(GroupLead)) ? OweW'(GroupLead) : OweW'(groups_q)) + OweW'(extra);

    // Tail outputs inside the window, output groups_q - 3 + u for tail slot u
    in_window = '0;
    for (int u = 0; u < TailMax; u++) begin
      if ((u < GroupLead || extra) && groups_q + GroupW'(u) >= win_lo_q &&
          groups_q + GroupW'(u) < win_hi_q) begin
        in_window = in_window + 1'b1;
      end
    end

    if (!completes) begin
      data_owe_d = '0;
    end else if (line_q.role == RoleIq) begin
      data_owe_d = pairs;
    end else if (line_q.last && groups_q >= win_lo_q && groups_q < win_hi_q) begin
      data_owe_d = beams;
    end else begin
      data_owe_d = '0;
    end

    if (line_q.role == RoleIq) begin
      eol_owe_d = OweW'(pairs * tail) + 1'b1;
    end else if (line_q.last) begin
      eol_owe_d = OweW'(beams * in_window) + 1'b1;
    end else begin
      eol_owe_d = '0;
    end

    outputs = groups_q + GroupW'(extra);
    if (outputs <= GroupW'(line_q.cfg.flow_start)) begin
      cover_d = '0;
    end else if (outputs - GroupW'(line_q.cfg.flow_start) >= GroupW'(line_q.cfg.flow_length)) begin
      cover_d = line_q.cfg.flow_length;
    end else begin
      cover_d = FlowLengthW'(outputs - GroupW'(line_q.cfg.flow_start));
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      data_owe_q <= '0;
      eol_owe_q  <= '0;
      cover_q    <= '0;
    end else begin
      data_owe_q <= data_owe_d;
      eol_owe_q  <= eol_owe_d;
      cover_q    <= cover_d;
    end
  end

  // Open packet
  always_comb begin
    open_d = open_q;
    proc_d = proc_q;
    limit_d = limit_q;
    damaged_d = damaged_q;
    acc_gap_d = acc_gap_q;
    acc_long_d = acc_long_q;
    acc_invalid_d = acc_invalid_q;
    acc_up_d = acc_up_q;
    if (pass_eol && cur_line.role == RoleFlow) begin
      open_d = !cur_line.last;
      proc_d = cur_line.proc + 1'b1;
      limit_d = limit_new;
      damaged_d = damaged_new;
      acc_gap_d = eol_info.flags.line_gap;
      acc_long_d = eol_info.flags.long_line;
      acc_invalid_d = eol_info.flags.member_invalid;
      acc_up_d = eol_info.up_flags;
    end else if (lost) begin
      open_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      proc_q <= '0;
      limit_q <= '0;
      damaged_q <= 1'b0;
      acc_gap_q <= 1'b0;
      acc_long_q <= 1'b0;
      acc_invalid_q <= 1'b0;
      acc_up_q <= '0;
      gap_pending_q <= 1'b0;
      gap_count_q <= '0;
    end else begin
      open_q <= open_d;
      proc_q <= proc_d;
      limit_q <= limit_d;
      damaged_q <= damaged_d;
      acc_gap_q <= acc_gap_d;
      acc_long_q <= acc_long_d;
      acc_invalid_q <= acc_invalid_d;
      acc_up_q <= acc_up_d;
      gap_pending_q <= pass_eol && gap_now && cur_line.role == RoleFlow && !cur_line.last;
      if (pass_eol) begin
        gap_count_q <= gap_count;
      end
    end
  end

  // Remainder jobs. An alignment takes the position from the last line
  // number and a gap moves it by the missing lines, then the member index and
  // packet follow from a second division by the ensemble.
  assign align_trigger = drop_eol || running_fall || (apply_o && !running_q);
  assign gap_trigger   = pass_eol && gap_now;

  always_comb begin
    job_d = job_q;
    rem_start = 1'b0;
    rem_dividend = '0;
    rem_divisor = frame_len;
    pos_d = pos_q;
    member_d = member_q;
    packet_d = packet_q;

    // Lines
    if (start) begin
      pos_d = next_pos;
      member_d = next_member;
      packet_d = next_packet;
    end
    if (pass_eol && !gap_now) begin
      pos_d = step_pos;
      member_d = step_member;
      packet_d = step_packet;
    end

    // Jobs
    unique case (job_q)
      JobLoad: begin
        rem_start = 1'b1;
        if (job_gap_q) begin
          rem_dividend = DividendW'(pos_q) + DividendW'(gap_count_q) + 1'b1;
        end else begin
          rem_dividend = DividendW'(FlowLineW'(last_no_q + 1'b1 - frame_i.origin));
        end
        job_d = JobPosition;
      end
      JobPosition: begin
        if (rem_done) begin
          pos_d = rem_remainder;
          member_d = '0;
          packet_d = '0;
          if (rem_remainder >= FlowPosW'(frame_i.iq_lines)) begin
            rem_start = 1'b1;
            rem_dividend = DividendW'(rem_remainder - FlowPosW'(frame_i.iq_lines));
            rem_divisor = FlowPosW'(frame_i.ensemble);
            job_d = JobMember;
          end else begin
            job_d = JobIdle;
          end
        end
      end
      JobMember: begin
        if (rem_done) begin
          member_d = FlowMemberW'(rem_remainder);
          packet_d = FlowPacketsW'(rem_quotient);
          job_d = JobIdle;
        end
      end
      default: ;
    endcase

    if (align_trigger || gap_trigger) begin
      job_d = JobLoad;
    end
  end

  nbf_flow_remainder #(
      .DIVIDEND_W(DividendW),
      .DIVISOR_W (FlowPosW)
  ) u_remainder (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .start_i    (rem_start),
      .dividend_i (rem_dividend),
      .divisor_i  (rem_divisor),
      .busy_o     (rem_busy),
      .done_o     (rem_done),
      .quotient_o (rem_quotient),
      .remainder_o(rem_remainder)
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pos_q <= '0;
      member_q <= '0;
      packet_q <= '0;
      job_q <= JobIdle;
      job_gap_q <= 1'b0;
      job_age_q <= '0;
    end else begin
      pos_q <= pos_d;
      member_q <= member_d;
      packet_q <= packet_d;
      job_q <= job_d;
      if (align_trigger || gap_trigger) begin
        job_gap_q <= gap_trigger && !align_trigger;
        job_age_q <= '0;
      end else if (job_q != JobIdle) begin
        job_age_q <= job_age_q + 1'b1;
      end
    end
  end

  // Outputs to the mixer and the register file
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      start_o <= 1'b0;
      data_valid_o <= 1'b0;
      data_o <= '0;
      eol_o <= 1'b0;
      eol_info_o <= '0;
      events_o <= '0;
      state_o <= '{idle: 1'b1, default: '0};
    end else begin
      start_o <= start;
      data_valid_o <= pass_data;
      if (pass_data) begin
        data_o <= data_masked;
      end
      eol_o <= pass_eol;
      if (pass_eol) begin
        eol_info_o <= eol_info;
      end
      events_o.input_line <= eol_pop;
      events_o.discarded <= drop_eol;
      events_o.gap <= gap_trigger;
      events_o.lost_packet <= lost;
      state_o.idle <= idle_d;
      state_o.running <= running_d;
      state_o.aligned <= aligned_q || eol_pop;
      state_o.position <= (running_d || check_numbers_i) ? pos_d : '0;
      state_o.last_no <= eol_pop ? head_no : last_no_q;
    end
  end

  assign line_o = line_q;

  // Stream rules
  `NBF_ASSERT(PopSpacing, pop |=> !pop)
  `NBF_ASSERT(PopNotEmpty, pop |-> !in_empty)
  `NBF_ASSERT(StartBetweenLines, start |-> mode_q == ModeBetween && enable_i && aligned_q)
  `NBF_ASSERT(StartAfterGap, start |-> hold_q == HoldW'(FlowLineGap))
  `NBF_ASSERT(StartWithBeat, start_o |-> data_valid_o || eol_o)
  `NBF_ASSERT(OneBeatPerCycle, !(data_valid_o && eol_o))
  `NBF_ASSERT(DiscardUnaligned, pop && !aligned_q |-> !processed)
  `NBF_ASSERT_KNOWN(StartKnown, start_o)
  `NBF_ASSERT_KNOWN(DataValidKnown, data_valid_o)
  `NBF_ASSERT_KNOWN(EolKnown, eol_o)
  `NBF_ASSERT_KNOWN(ApplyKnown, apply_o)

  // Credits
  `NBF_ASSERT(OweBounded, pop |-> owe <= OweW'(FlowMaxOwe))
  `NBF_ASSERT(CreditsCoverFifo, 32'(owed_q) + 32'(fifo_count_i) <= FlowOutFifoDepth)
  `NBF_ASSERT(PushWasOwed, push_i |-> owed_q != '0)
  `NBF_ASSERT(FifoCountInRange, 32'(fifo_count_i) <= FlowOutFifoDepth)
  `NBF_ASSERT(InFifoCountInRange, 32'(in_count) <= FlowInFifoDepth)

  // Commits
  `NBF_ASSERT(ApplyBetweenLines, apply_o |-> mode_q != ModeProcess && !start)
  `NBF_ASSERT(ApplyOnce, apply_o |=> !apply_o)

  // Frame position and packets
  `NBF_ASSERT(OpenPacketContinues,
              start && open_q |-> next_line.role == RoleFlow && next_member > line_q.member)
  `NBF_ASSERT(AlignWithoutPacket, start && !running_q |-> !open_q)
  `NBF_ASSERT(
      MemberInEnsemble,
      start && next_line.role == RoleFlow |-> FlowEnsembleW'(next_member) < frame_i.ensemble)
  `NBF_ASSERT(PositionInFrame, start |-> next_pos < frame_len)
  `NBF_ASSERT(JobWithinBudget, job_q != JobIdle |-> job_age_q < JobAgeW'(FlowRemBudget))
  `NBF_ASSERT(JobNeverHolds,
              mode_q == ModeBetween && slot && enable_i && hold_ok |-> job_q == JobIdle)
  `NBF_ASSERT(RemainderFollowsJob, rem_busy |-> job_q != JobIdle)

endmodule
