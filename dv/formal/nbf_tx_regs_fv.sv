// Proof harness of nbf_tx_regs: counters and the lost-entry count of the error log
module nbf_tx_regs_fv
  import nbf_tx_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        rst_pre_ni,
    input logic                        psel_i,
    input logic                        penable_i,
    input logic                        pwrite_i,
    input logic       [TxApbAddrW-1:0] paddr_i,
    input logic       [TxApbDataW-1:0] pwdata_i,
    input logic       [           3:0] pstrb_i,
    input logic       [           2:0] pprot_i,
    input logic                        record_valid_i,
    input tx_record_t                  record_i,
    input logic                        sync_early_i,
    input logic                        frame_done_i,
    input tx_status_t                  status_i,
    input logic       [  TxFrameW-1:0] current_frame_i,
    input logic       [  TxEventW-1:0] current_event_i
);

  localparam int unsigned CountW = 32;
  localparam int unsigned LostW = 16;
  localparam logic [CountW-1:0] CountMax = '1;
  localparam logic [LostW-1:0] LostMax = '1;

  logic [TxApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic enable;
  logic commit;
  logic stop;
  logic abort;
  tx_frame_t committed;

  nbf_tx_regs u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_pre_ni),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_o          (irq),
      .enable_o       (enable),
      .commit_o       (commit),
      .stop_o         (stop),
      .abort_o        (abort),
      .committed_o    (committed),
      .record_valid_i (record_valid_i),
      .record_i       (record_i),
      .sync_early_i   (sync_early_i),
      .frame_done_i   (frame_done_i),
      .status_i       (status_i),
      .current_frame_i(current_frame_i),
      .current_event_i(current_event_i)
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

  // APB: the address holds from the setup phase into the access phase. The
  // register file decodes it in the setup phase and takes the decode from a flop.
  logic [TxApbAddrW-1:0] before_addr_q;

  always_ff @(posedge clk_i) before_addr_q <= paddr_i;

  always_comb begin
    if (started_q && psel_i && penable_i) begin
      assume (paddr_i == before_addr_q);
    end
  end

  // Events and clears as the ports give them
  logic write;
  logic clear_write;
  logic counter_clear;
  logic log_clear;
  logic flagged;
  logic [TxNumCounters-1:0] counted;

  assign write = rst_ni && psel_i && penable_i && pwrite_i;
  assign clear_write = write && paddr_i[TxApbAddrW-1:2] == TxRegCounterClear[TxApbAddrW-1:2] &&
      pstrb_i[0];
  assign counter_clear = clear_write && pwdata_i[0];
  assign log_clear = clear_write && pwdata_i[1];
  assign flagged = record_valid_i && record_i.flags != '0;

  always_comb begin
    counted               = '0;
    counted[CntFired]     = record_valid_i && record_i.fired;
    counted[CntSkipped]   = record_valid_i && !record_i.fired;
    counted[CntSyncEarly] = sync_early_i;
    for (int flag = 0; flag < $bits(tx_flags_t); flag++) begin
      counted[int'(CntNotReady)+flag] = record_valid_i && record_i.flags[flag];
    end
  end

  // History of one cycle
  logic was_running_q;
  logic [TxNumCounters-1:0][CountW-1:0] count_q;
  logic [TxNumCounters-1:0] counted_q;
  logic counter_clear_q;
  logic to_top_q;
  logic [LostW-1:0] lost_q;
  logic lose_q;
  logic log_clear_q;
  logic [TxNumCounters-1:0] to_top;

  for (genvar index = 0; index < TxNumCounters; index++) begin : g_to_top
    assign to_top[index] = counted[index] && !counter_clear &&
        u_regs.cnt_value[index] == CountMax - 1'b1;
  end

  always_ff @(posedge clk_i) begin
    was_running_q   <= rst_ni;
    count_q         <= u_regs.cnt_value;
    counted_q       <= counted;
    counter_clear_q <= counter_clear;
    to_top_q        <= |to_top;
    lost_q          <= u_regs.log_lost_q;
    lose_q          <= u_regs.log_lose;
    log_clear_q     <= log_clear;
  end

  // Event counters
  // Each counter steps by one with its own event, holds at the top without
  // wrapping, and restarts at the count of the clear's own cycle. COUNTER_SAT is
  // raised exactly by a step to the top.
  always_comb begin
    if (rst_ni && was_running_q) begin
      assert (u_regs.cnt_inc == counted);
      assert (u_regs.cnt_clear == counter_clear);
      for (int index = 0; index < TxNumCounters; index++) begin
        if (!counter_clear_q && count_q[index] == CountMax) begin
          assert (u_regs.cnt_value[index] == CountMax);
        end
        if (!counter_clear_q) begin
          assert (u_regs.cnt_value[index] >= count_q[index]);
          assert (u_regs.cnt_value[index] - count_q[index] <= CountW'(counted_q[index]));
        end
        if (!counter_clear_q && counted_q[index] && count_q[index] != CountMax) begin
          assert (u_regs.cnt_value[index] == count_q[index] + 1'b1);
        end
        if (counter_clear_q) begin
          assert (u_regs.cnt_value[index] == CountW'(counted_q[index]));
        end
      end
      assert (u_regs.irq_event[IrqCounterSat] == |to_top);
      if (to_top_q) begin
        assert (u_regs.irq_status_q[IrqCounterSat]);
      end
    end
  end

  // Lost entries of the error log
  always_comb begin
    if (rst_ni && was_running_q) begin
      assert (u_regs.log_clear == log_clear);
      assert (!u_regs.log_lose || flagged);
      if (!log_clear_q && lost_q == LostMax) begin
        assert (u_regs.log_lost_q == LostMax);
      end
      if (!log_clear_q) begin
        assert (u_regs.log_lost_q >= lost_q);
        assert (u_regs.log_lost_q - lost_q <= LostW'(lose_q));
      end
      if (!log_clear_q && lose_q && lost_q != LostMax) begin
        assert (u_regs.log_lost_q == lost_q + 1'b1);
      end
      if (log_clear_q) begin
        assert (u_regs.log_lost_q == '0);
      end
    end
  end

endmodule
