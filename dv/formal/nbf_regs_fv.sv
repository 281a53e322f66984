// Proof harness of nbf_regs, with the property group chosen by a define in each .sby file
module nbf_regs_fv
  import nbf_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        rst_pre_ni,
    input logic                        psel_i,
    input logic                        penable_i,
    input logic                        pwrite_i,
    input logic         [ApbAddrW-1:0] paddr_i,
    input logic         [ApbDataW-1:0] pwdata_i,
    input logic         [         3:0] pstrb_i,
    input logic         [         2:0] pprot_i,
    input logic                        activate_i,
    input logic                        locked_i,
    input logic                        frame_active_i,
    input logic                        busy_i,
    input logic                        fetch_busy_i,
    input fetch_state_e                fetch_state_i,
    input logic         [   LineW-1:0] next_line_i,
    input logic                        last_valid_i,
    input logic         [        15:0] last_sat_i,
    input logic         [        15:0] last_stuck_i,
    input logic         [        15:0] last_mis_i,
    input logic         [        15:0] last_excl_i,
    input logic                        eol_fire_i,
    input logic         [OutDataW-1:0] eol_word_i
);

  localparam int unsigned Channels = 16;
  localparam int unsigned CountW = 32;
  localparam int unsigned LostW = 16;
  localparam int unsigned FlagCount = 14;
  localparam int unsigned IrqCount = 7;
  localparam logic [CountW-1:0] CountMax = '1;
  localparam logic [LostW-1:0] LostMax = '1;

  // Interrupt bits
  localparam int unsigned IrqLineDone = 0;
  localparam int unsigned IrqLineDamaged = 1;
  localparam int unsigned IrqTableError = 2;
  localparam int unsigned IrqMissingTrigger = 3;
  localparam int unsigned IrqTruncated = 4;
  localparam int unsigned IrqCounterSat = 6;

  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic enable;
  logic commit;
  logic stop;
  frame_t frame;
  logic [15:0] stuck_run;
  logic [23:0] watchdog;
  logic [ShiftW-1:0] out_shift;
  logic [63:0] ch_enable;
  logic [NumCoefs*CoefW-1:0] coef;

  nbf_regs #(
      .NCH(Channels)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_pre_ni),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .prdata_o      (prdata),
      .pready_o      (pready),
      .pslverr_o     (pslverr),
      .irq_o         (irq),
      .enable_o      (enable),
      .commit_o      (commit),
      .stop_o        (stop),
      .frame_o       (frame),
      .stuck_run_o   (stuck_run),
      .watchdog_o    (watchdog),
      .out_shift_o   (out_shift),
      .ch_enable_o   (ch_enable),
      .coef_o        (coef),
      .activate_i    (activate_i),
      .locked_i      (locked_i),
      .frame_active_i(frame_active_i),
      .busy_i        (busy_i),
      .fetch_busy_i  (fetch_busy_i),
      .fetch_state_i (fetch_state_i),
      .next_line_i   (next_line_i),
      .last_valid_i  (last_valid_i),
      .last_sat_i    (last_sat_i),
      .last_stuck_i  (last_stuck_i),
      .last_mis_i    (last_mis_i),
      .last_excl_i   (last_excl_i),
      .eol_fire_i    (eol_fire_i),
      .eol_word_i    (eol_word_i)
  );

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // The unit retimes its reset by one flop, so it takes rst_pre_ni one cycle ahead
  // and rst_ni is the reset inside it, from which the checks below start
  always_comb assume (rst_ni == u_regs.rst_n);

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // APB protocol of the requester, with wait states while pready is low. Every property
  // group needs it, because the register file decodes the address in the setup phase.
  logic setup_q;
  logic waiting_q;
  logic [ApbAddrW-1:0] before_addr_q;
  logic before_write_q;
  logic [ApbDataW-1:0] before_data_q;
  logic [3:0] before_strobe_q;

  always_ff @(posedge clk_i) begin
    setup_q         <= psel_i && !penable_i;
    waiting_q       <= psel_i && penable_i && !pready;
    before_addr_q   <= paddr_i;
    before_write_q  <= pwrite_i;
    before_data_q   <= pwdata_i;
    before_strobe_q <= pstrb_i;
  end

  always_comb begin
    if (penable_i) begin
      assume (psel_i && (setup_q || waiting_q));
      assume (paddr_i == before_addr_q && pwrite_i == before_write_q);
      assume (pwdata_i == before_data_q && pstrb_i == before_strobe_q);
    end
  end

  // Writes as the ports give them
  logic write;
  logic [ApbAddrW-1:2] word_addr;

  assign write = rst_ni && psel_i && penable_i && pwrite_i;
  assign word_addr = paddr_i[ApbAddrW-1:2];

  function automatic logic hits(logic [ApbAddrW-1:0] offset);
    return write && word_addr == offset[ApbAddrW-1:2];
  endfunction

  // End-of-line beat, registered as the register file takes it
  logic beat_q;
  logic [FlagCount-1:0] beat_flags_q;

  always_ff @(posedge clk_i) begin
    beat_q       <= rst_ni && eol_fire_i;
    beat_flags_q <= eol_word_i[32+:FlagCount];
  end

  // History of one cycle
  logic was_running_q;

  always_ff @(posedge clk_i) was_running_q <= rst_ni;

`ifdef NBF_FV_COUNTERS
  logic [NumCounters-1:0] expected_inc;
  logic [NumCounters-1:0][CountW-1:0] count_q;
  logic [NumCounters-1:0] inc_q;
  logic clear_q;
  logic [LostW-1:0] lost_q;
  logic lose_q;
  logic log_clear_q;

  always_comb begin
    expected_inc[0] = beat_q;
    expected_inc[1] = beat_q && (beat_flags_q != '0);
    for (int flag = 0; flag < FlagCount; flag++) begin
      expected_inc[2+flag] = beat_q && beat_flags_q[flag];
    end
  end

  always_ff @(posedge clk_i) begin
    count_q     <= u_regs.cnt_q;
    inc_q       <= u_regs.cnt_inc;
    clear_q     <= u_regs.cnt_clear;
    lost_q      <= u_regs.log_lost_q;
    lose_q      <= u_regs.log_lose;
    log_clear_q <= u_regs.log_clear;
  end

  // Event counters
  always_comb begin
    if (rst_ni && was_running_q) begin
      assert (u_regs.cnt_inc == expected_inc);
      assert (u_regs.cnt_clear == (hits(RegCounterClear) && pstrb_i[0] && pwdata_i[0]));
      for (int index = 0; index < NumCounters; index++) begin
        if (!clear_q && count_q[index] == CountMax) begin
          assert (u_regs.cnt_q[index] == CountMax);
        end
        if (!clear_q) begin
          assert (u_regs.cnt_q[index] >= count_q[index]);
          assert (u_regs.cnt_q[index] - count_q[index] <= CountW'(inc_q[index]));
        end
        if (!clear_q && inc_q[index] && count_q[index] != CountMax) begin
          assert (u_regs.cnt_q[index] == count_q[index] + 1'b1);
        end
        if (clear_q) begin
          assert (u_regs.cnt_q[index] == CountW'(inc_q[index]));
        end
        if (!clear_q && inc_q[index] && count_q[index] == CountMax - 1'b1) begin
          assert (u_regs.irq_status_q[IrqCounterSat]);
        end
      end
    end
  end

  // Lost entries of the error log
  always_comb begin
    if (rst_ni && was_running_q) begin
      assert (u_regs.log_clear == (hits(RegCounterClear) && pstrb_i[0] && pwdata_i[1]));
      if (!log_clear_q && lost_q == LostMax) begin
        assert (u_regs.log_lost_q == LostMax);
      end
      if (!log_clear_q) begin
        assert (u_regs.log_lost_q >= lost_q);
        assert (u_regs.log_lost_q - lost_q <= LostW'(lose_q));
      end
      if (log_clear_q) begin
        assert (u_regs.log_lost_q == '0);
      end
    end
  end
`endif

`ifdef NBF_FV_IRQ
  logic [IrqCount-1:0] expected_event;
  logic [IrqCount-1:0] expected_clear;
  logic [IrqCount-1:0] status_q;
  logic [IrqCount-1:0] event_q;
  logic [IrqCount-1:0] clear_q;

  always_comb begin
    expected_event                    = u_regs.irq_event;
    expected_event[IrqLineDone]       = beat_q;
    expected_event[IrqLineDamaged]    = beat_q && (beat_flags_q != '0);
    expected_event[IrqTableError]     = beat_q && (beat_flags_q[2:0] != '0);
    expected_event[IrqMissingTrigger] = beat_q && beat_flags_q[4];
    expected_event[IrqTruncated]      = beat_q && beat_flags_q[7];
  end

  assign expected_clear = (hits(RegIrqStatus) && pstrb_i[0]) ? pwdata_i[IrqCount-1:0] : '0;

  always_ff @(posedge clk_i) begin
    status_q <= u_regs.irq_status_q;
    event_q  <= u_regs.irq_event;
    clear_q  <= u_regs.irq_clear;
  end

  always_comb begin
    if (rst_ni && was_running_q) begin
      assert (u_regs.irq_event == expected_event);
      assert (u_regs.irq_clear == expected_clear);
      assert (u_regs.irq_event[5] == u_regs.log_lose);
      assert (u_regs.irq_event[IrqCounterSat] == |u_regs.cnt_reach_max);
      for (int bit_index = 0; bit_index < IrqCount; bit_index++) begin
        if (event_q[bit_index]) begin
          assert (u_regs.irq_status_q[bit_index]);
        end
        if (clear_q[bit_index] && !event_q[bit_index]) begin
          assert (!u_regs.irq_status_q[bit_index]);
        end
        if (!clear_q[bit_index] && !event_q[bit_index]) begin
          assert (u_regs.irq_status_q[bit_index] == status_q[bit_index]);
        end
      end
      assert (irq == |(u_regs.irq_status_q & u_regs.irq_enable_q));
    end
  end
`endif

`ifdef NBF_FV_COMMIT
  // Frame shadow as written
  frame_t shadow_q;
  logic commit_due_q;
  logic stop_due_q;
  frame_t frame_q;
  logic coef_commit_q;
  logic take_q;
  logic activate_q;
  logic [NumCoefs*CoefW-1:0] coef_q;
  logic [NumCoefs*CoefW-1:0] coef_shadow_q;

  function automatic logic [ApbDataW-1:0] merge(logic [ApbDataW-1:0] current);
    for (int lane = 0; lane < 4; lane++) begin
      if (pstrb_i[lane]) begin
        merge[8*lane+:8] = pwdata_i[8*lane+:8];
      end else begin
        merge[8*lane+:8] = current[8*lane+:8];
      end
    end
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q                <= '0;
      shadow_q.lines          <= 16'd1;
      shadow_q.cfg.beams_log2 <= 2'd2;
      shadow_q.cfg.width      <= 7'd64;
      shadow_q.cfg.length     <= LenW'(1024);
      commit_due_q            <= 1'b0;
      stop_due_q              <= 1'b0;
    end else begin
      if (hits(RegFrameBase)) begin
        shadow_q.base <= merge(shadow_q.base);
      end
      if (hits(RegFrameStride)) begin
        shadow_q.stride <= merge(shadow_q.stride);
      end
      if (hits(RegFrameLines)) begin
        shadow_q.lines <= merge(32'(shadow_q.lines)) [15:0];
      end
      if (hits(RegFrameMode)) begin
        if (pstrb_i[0]) begin
          shadow_q.cfg.beams_log2 <= pwdata_i[1:0];
          shadow_q.cfg.half       <= pwdata_i[2];
        end
        if (pstrb_i[1]) begin
          shadow_q.cfg.first <= pwdata_i[13:8];
        end
        if (pstrb_i[2]) begin
          shadow_q.cfg.width <= pwdata_i[22:16];
        end
      end
      if (hits(RegFrameLength)) begin
        shadow_q.cfg.length <= merge(32'(shadow_q.cfg.length)) [LenW-1:0];
      end
      commit_due_q <= hits(RegCtrl) && pstrb_i[0] && pwdata_i[1];
      stop_due_q   <= hits(RegCtrl) && pstrb_i[0] && pwdata_i[2];
    end
  end

  always_ff @(posedge clk_i) begin
    frame_q       <= frame;
    coef_commit_q <= hits(RegCtrl) && pstrb_i[0] && pwdata_i[3];
    take_q        <= activate_i && u_regs.coef_pending_q;
    activate_q    <= activate_i;
    coef_q        <= coef;
    coef_shadow_q <= u_regs.coef_shadow_q;
  end

  // Commit and stop pulses, and the frame they hand over
  always_comb begin
    if (rst_ni && was_running_q) begin
      assert (frame == shadow_q);
      assert (commit == commit_due_q);
      assert (stop == stop_due_q);
      if (commit) begin
        assert (frame == frame_q);
        assert (!(psel_i && penable_i));
      end
    end
  end

  // Coefficient bank against a free activate
  always_comb begin
    if (rst_ni && was_running_q) begin
      assert (u_regs.coef_commit == (hits(RegCtrl) && pstrb_i[0] && pwdata_i[3]));
      if (take_q) begin
        assert (coef == coef_shadow_q);
      end else begin
        assert (coef == coef_q);
      end
      if (coef_commit_q) begin
        assert (u_regs.coef_pending_q);
      end
      if (activate_q && !coef_commit_q) begin
        assert (!u_regs.coef_pending_q);
      end
    end
  end
`endif

endmodule
