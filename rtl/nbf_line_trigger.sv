// Line control front end: frame, table index, triggers, watchdog and line numbers
//
// We hold the active frame and the index of the next table, count the triggers
// that start lines and retire the pending line when the watchdog runs out. Each
// trigger or retirement takes the next line number. The skip qualifier is taken
// like the trigger and goes with the trigger it marks. The queue side tells us
// whether a retirement has room and when a line takes the table index.
module nbf_line_trigger
  import nbf_pkg::*;
#(
    parameter int unsigned GAP     = Gap,
    parameter int unsigned MAX_LEN = MaxLen
) (
    input  logic                     clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion macro samples the reset synchronously in disable iff
    input  logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                     enable_i,
    input  logic                     commit_i,
    input  logic                     stop_i,
    input  frame_t                   frame_i,
    input  logic      [        23:0] watchdog_i,
    input  logic                     locked_i,
    input  logic                     phase_i,
    input  logic      [   WidxW-1:0] period_i,
    input  logic                     trig_i,
    input  logic                     trig_skip_i,
    input  logic                     retire_room_i,
    input  logic                     table_take_i,
    output logic                     frame_active_o,
    output logic                     frame_active_next_o,
    output line_cfg_t                frame_cfg_o,
    output line_cfg_t                frame_cfg_next_o,
    output logic      [AxiAddrW-1:3] table_addr_o,
    output logic      [AxiAddrW-1:3] table_addr_next_o,
    output logic      [AxiAddrW-1:3] table_addr_step_o,
    output logic                     table_step_o,
    output logic                     trig_event_o,
    output logic                     trig_skip_o,
    output logic                     retire_event_o,
    output logic      [   LineW-1:0] next_line_o
);

  `include "nbf_assert.svh"

  localparam int unsigned AddrLsb = 3;
  localparam int unsigned WatchdogW = 24;
  localparam int unsigned QuietW = $clog2(GAP);
  localparam logic [QuietW-1:0] QuietMin = QuietW'(GAP - 1);

  typedef logic [AxiAddrW-1:AddrLsb] table_addr_t;

  typedef struct packed {
    logic [15:0] index;
    table_addr_t addr;
  } table_pos_t;

  // Frame
  logic frame_active_q, frame_active_d;
  frame_t frame_q, frame_d;
  logic [15:0] frame_last_q, frame_last_d;
  table_pos_t table_q, table_d;
  table_pos_t table_step_pos;
  logic table_step_q;

  // Triggers and watchdog
  // The ingest registers the ADC words once, so the trigger is registered
  // once too to keep it in the sample period of the words beside it
  logic trig_q;
  logic trig_prev_q;
  logic trig_seen_q, trig_seen_d;
  // Skip qualifier, registered like the trigger, and its level in phase 0
  logic trig_skip_q;
  logic skip_seen_q, skip_seen_d;
  logic past_first_q;
  logic [WatchdogW-1:0] watchdog_q, watchdog_d;
  logic [WatchdogW-1:0] watchdog_last_q;
  logic watchdog_on_q;
  logic [QuietW-1:0] quiet_q, quiet_d;
  logic [LineW-1:0] next_line_q;

  logic trig_rise;
  logic index_ok;
  logic index_ok_q;
  logic trig_allowed;
  logic trig_allowed_tick;
  logic trig_counted;
  logic trig_event;
  logic retire_event;

  // Table j + 1 by accumulation, wrapping to the base after the last table
  function automatic table_pos_t table_advance(input table_pos_t pos, input table_addr_t base,
                                               input table_addr_t stride, input logic [15:0] last);
    table_pos_t next;
    if (pos.index == last) begin
      next.index = '0;
      next.addr  = base;
    end else begin
      next.index = pos.index + 1'b1;
      next.addr  = pos.addr + stride;
    end
    return next;
  endfunction

  // Trigger permission
  // A trigger counts while enabled and locked, and not in write index 0 of a lock. The write
  // index part is also registered every cycle, and the tick takes it from the copy made in phase
  // 0, as it takes the cut and the swap test. The ingest holds period_i through the sample
  // period and past_first_q changes only at a tick or while unlocked, so the copy is exact at
  // the tick, and the input budget of period_i stays out of the trigger event and the queue.
  // ENABLE and the lock stay live: a CTRL write can land between phase 0 and the tick, and they
  // reach the tick at the depth of phase_i, commit_i and stop_i.
  assign trig_rise         = trig_q && !trig_prev_q;
  assign index_ok          = (period_i != '0) || past_first_q;
  assign trig_allowed      = enable_i && locked_i && index_ok;
  assign trig_allowed_tick = enable_i && locked_i && index_ok_q;
  assign trig_counted      = trig_rise && trig_allowed && frame_active_q;

  always_comb begin
    frame_active_d = frame_active_q;
    frame_d        = frame_q;
    frame_last_d   = frame_last_q;
    table_d        = table_q;
    trig_seen_d    = trig_seen_q;
    skip_seen_d    = skip_seen_q;
    watchdog_d     = watchdog_q;
    quiet_d        = quiet_q;
    trig_event     = 1'b0;
    retire_event   = 1'b0;

    // Table index consumed in the previous cycle
    // The step is taken one cycle late to keep the address adder out of the trigger and commit paths.
    // Triggers and retirements come at ticks only, so none of them takes an index while a step is
    // pending. A fetch start in that cycle reads the stepped address from the fetch pick.
    if (table_step_q) begin
      table_d = table_step_pos;
    end

    // Commit and stop
    if (commit_i || stop_i) begin
      watchdog_d = '0;
      if (commit_i) begin
        frame_active_d = 1'b1;
        frame_d        = frame_i;
        frame_last_d   = (frame_i.lines == '0) ? '0 : frame_i.lines - 1'b1;
        table_d.index  = '0;
        table_d.addr   = frame_i.base[AxiAddrW-1:AddrLsb];

        // A line of length 0 would never close its window and would hold the line queue for
        // good, so the length is clamped to the legal range
        if (frame_i.cfg.length == '0) begin
          frame_d.cfg.length = LenW'(1);
        end else if (frame_i.cfg.length > LenW'(MAX_LEN)) begin
          frame_d.cfg.length = LenW'(MAX_LEN);
        end
      end
      if (stop_i) begin
        frame_active_d = 1'b0;
      end
    end

    if (!phase_i) begin
      trig_seen_d = trig_counted;
      skip_seen_d = trig_skip_q;
    end else begin
      trig_seen_d = 1'b0;
      skip_seen_d = 1'b0;

      trig_event  = (trig_seen_q || trig_rise) && trig_allowed_tick && frame_active_d;
      if (trig_event) begin
        watchdog_d = '0;
        quiet_d    = '0;
      end else begin
        if (quiet_q != QuietMin) begin
          quiet_d = quiet_q + 1'b1;
        end

        // Watchdog retires the untriggered line
        // A retirement waits until GAP periods have passed since the last trigger. A trigger after
        // it then always leaves that line non-empty, so no empty line follows a retired one.
        if (frame_active_q && locked_i && enable_i && !commit_i && !stop_i) begin
          retire_event = watchdog_on_q && (watchdog_q >= watchdog_last_q) &&
                         (quiet_q == QuietMin) && retire_room_i;
          if (retire_event) begin
            watchdog_d = '0;
          end else if (watchdog_q != '1) begin
            watchdog_d = watchdog_q + 1'b1;
          end
        end
      end
    end

    // Watchdog restarts at every new lock
    if (!locked_i) begin
      watchdog_d = '0;
      quiet_d    = QuietMin;
    end
  end

  // Address of the table after the next one
  assign table_step_pos = table_advance(
      table_q, frame_q.base[AxiAddrW-1:AddrLsb], frame_q.stride[AxiAddrW-1:AddrLsb], frame_last_q
  );

  // Watchdog limit
  // WATCHDOG is taken from a register one cycle after a write, which keeps its subtraction and
  // the input budget out of the retirement and everything it moves.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watchdog_last_q <= '0;
      watchdog_on_q   <= 1'b0;
    end else begin
      watchdog_last_q <= watchdog_i - 1'b1;
      watchdog_on_q   <= watchdog_i != '0;
    end
  end

  // No trigger in period 0 after the lock, whose line would need a tap before the first sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_first_q <= 1'b0;
    end else if (!locked_i) begin
      past_first_q <= 1'b0;
    end else if (phase_i && (period_i != '0)) begin
      past_first_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_ok_q <= 1'b0;
    end else begin
      index_ok_q <= index_ok;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_active_q <= 1'b0;
      frame_q        <= '0;
      frame_last_q   <= '0;
      table_q        <= '0;
      table_step_q   <= 1'b0;
      trig_q         <= 1'b0;
      trig_prev_q    <= 1'b0;
      trig_seen_q    <= 1'b0;
      trig_skip_q    <= 1'b0;
      skip_seen_q    <= 1'b0;
      watchdog_q     <= '0;
      quiet_q        <= QuietMin;
      next_line_q    <= '0;
    end else begin
      frame_active_q <= frame_active_d;
      frame_q        <= frame_d;
      frame_last_q   <= frame_last_d;
      table_q        <= table_d;
      table_step_q   <= table_take_i;
      trig_q         <= trig_i;
      trig_prev_q    <= trig_q;
      trig_seen_q    <= trig_seen_d;
      trig_skip_q    <= trig_skip_i;
      skip_seen_q    <= skip_seen_d;
      watchdog_q     <= watchdog_d;
      quiet_q        <= quiet_d;
      if (trig_event || retire_event) begin
        next_line_q <= next_line_q + 1'b1;
      end
    end
  end

  assign frame_active_o      = frame_active_q;
  assign frame_active_next_o = frame_active_d;
  assign frame_cfg_o         = frame_q.cfg;
  assign frame_cfg_next_o    = frame_d.cfg;
  assign table_addr_o        = table_q.addr;
  assign table_addr_next_o   = commit_i ? frame_i.base[AxiAddrW-1:AddrLsb] : table_q.addr;
  assign table_addr_step_o   = table_step_pos.addr;
  assign table_step_o        = table_step_q;
  assign trig_event_o        = trig_event;
  // A high level in either cycle of the sample period marks the trigger counted at its tick
  assign trig_skip_o         = skip_seen_q || trig_skip_q;
  assign retire_event_o      = retire_event;
  assign next_line_o         = next_line_q;

  `NBF_ASSERT(
      FrameLengthLegal,
      !frame_active_q || ((frame_q.cfg.length != '0) && (frame_q.cfg.length <= LenW'(MAX_LEN))))
  `NBF_ASSERT(EventsAtTick, !(trig_event || retire_event) || phase_i)
  `NBF_ASSERT(IndexOkHeldAtTick, !(phase_i && locked_i) || (index_ok_q == index_ok))
  `NBF_ASSERT(OneEventPerTick, !(trig_event && retire_event))
  `NBF_ASSERT(NoStepOnStep,
              !(table_step_q && table_take_i && (trig_event || retire_event) && !commit_i))

endmodule
