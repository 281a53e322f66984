// Cover points of the transmit test plan, bound into nbf_tx_top
module nbf_tx_cover
  import nbf_tx_pkg::*;
(
    input logic          clk_i,
    input logic          rst_n,
    input logic          enable,
    input logic          commit,
    input logic          stop,
    input logic          abort,
    input tx_frame_t     frame,
    input logic          slot,
    input logic [TxFrameW-1:0] slot_frame,
    input logic          fire,
    input logic          record_valid,
    input tx_record_t    record,
    input logic          head_valid,
    input logic          clamp_pending,
    input logic          inhibit,
    input logic          sync_early,
    input logic          frame_done,
    input logic          go,
    input logic          go_missing,
    input logic          go_deadline,
    input logic          defer,
    input logic          in_flight,
    input logic          switch_frame,
    input logic          running,
    input logic          desc_last,
    input logic          log_lose
);

  logic fire_q;
  logic inhibit_q;
  logic defer_q;
  logic clamp_q;
  logic [1:0] last_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      fire_q    <= 1'b0;
      inhibit_q <= 1'b0;
      defer_q   <= 1'b0;
      clamp_q   <= 1'b0;
      last_q    <= '0;
    end else begin
      fire_q    <= fire;
      inhibit_q <= inhibit;
      defer_q   <= defer;
      clamp_q   <= clamp_pending;
      last_q    <= {last_q[0], desc_last};
    end
  end

  logic record_fired;
  logic record_skipped;

  assign record_fired = record_valid && record.fired;
  assign record_skipped = record_valid && !record.fired;

  // Flags
  C_Fired: cover property (@(posedge clk_i) disable iff (!rst_n) record_fired);
  C_FlagNotReady: cover property (@(posedge clk_i) disable iff (!rst_n)
      record_skipped && record.flags.not_ready);
  C_FlagCrc: cover property (@(posedge clk_i) disable iff (!rst_n)
      record_skipped && record.flags.crc);
  C_FlagAxi: cover property (@(posedge clk_i) disable iff (!rst_n)
      record_skipped && record.flags.axi);
  C_FlagFormat: cover property (@(posedge clk_i) disable iff (!rst_n)
      record_skipped && record.flags.format);
  C_FlagInhibited: cover property (@(posedge clk_i) disable iff (!rst_n)
      record_skipped && record.flags.inhibited);
  C_FlagBusy: cover property (@(posedge clk_i) disable iff (!rst_n)
      record_skipped && record.flags.busy);
  C_FlagSyncMissing: cover property (@(posedge clk_i) disable iff (!rst_n)
      record_skipped && record.flags.sync_missing);
  C_FlagAbortedByAbort: cover property (@(posedge clk_i) disable iff (!rst_n)
      record_fired && record.flags.aborted && !record.flags.inhibited);
  C_FlagAbortedByInhibit: cover property (@(posedge clk_i) disable iff (!rst_n)
      record_fired && record.flags.aborted && record.flags.inhibited);

  // Meetings in one cycle
  C_StopAtSlot: cover property (@(posedge clk_i) disable iff (!rst_n) slot && stop);
  C_AbortAtSlot: cover property (@(posedge clk_i) disable iff (!rst_n) go && abort);
  C_CommitAtSlot: cover property (@(posedge clk_i) disable iff (!rst_n) slot && commit && enable);
  C_InhibitAtSlot: cover property (@(posedge clk_i) disable iff (!rst_n) slot && inhibit);
  C_InhibitRiseAfterFire: cover property (@(posedge clk_i) disable iff (!rst_n)
      fire_q && inhibit && !inhibit_q);
  C_DescReadyAtEdge: cover property (@(posedge clk_i) disable iff (!rst_n)
      slot && head_valid && last_q[1]);
  C_DescLateAtEdge: cover property (@(posedge clk_i) disable iff (!rst_n) slot && last_q[0]);

  // Slot timing
  C_SlotInternal: cover property (@(posedge clk_i) disable iff (!rst_n) slot && !frame.external);
  C_SlotExternal: cover property (@(posedge clk_i) disable iff (!rst_n)
      slot && frame.external && !go_missing && !go_deadline);
  C_SlotAlignDeferred: cover property (@(posedge clk_i) disable iff (!rst_n)
      slot && defer_q);
  C_SlotFirstDeadline: cover property (@(posedge clk_i) disable iff (!rst_n) slot && go_deadline);
  C_SyncEarly: cover property (@(posedge clk_i) disable iff (!rst_n) sync_early);

  // Inhibit and abort against the event in flight and the next slot
  C_InhibitMidEvent: cover property (@(posedge clk_i) disable iff (!rst_n)
      inhibit && !inhibit_q && in_flight);
  C_AbortMidEvent: cover property (@(posedge clk_i) disable iff (!rst_n) abort && in_flight);
  C_ClampAtNextSlot: cover property (@(posedge clk_i) disable iff (!rst_n) slot && clamp_pending);
  C_ClampEndsBeforeSlot: cover property (@(posedge clk_i) disable iff (!rst_n)
      slot && fire && clamp_q);

  // Frames
  C_FrameRepeat: cover property (@(posedge clk_i) disable iff (!rst_n)
      slot && (slot_frame != '0));
  C_FrameDone: cover property (@(posedge clk_i) disable iff (!rst_n) frame_done);
  C_FrameSwitch: cover property (@(posedge clk_i) disable iff (!rst_n) switch_frame);
  C_StopMidFrame: cover property (@(posedge clk_i) disable iff (!rst_n) stop && running);

  // Error log
  C_LogOverflow: cover property (@(posedge clk_i) disable iff (!rst_n) log_lose);

endmodule
