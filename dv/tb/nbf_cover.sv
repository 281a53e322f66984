// Cover points of the test plan
`timescale 1ns / 1ps
`include "nbf_tb_defs.svh"

module nbf_cover
  import nbf_pkg::*;
  import nbf_tb_pkg::*;
(
    input logic       clk,
          nbf_adc_if  adc,
          nbf_apb_if  apb,
          nbf_axi_if  axi,
          nbf_axis_if axis
);

  typedef enum int {
    CpBeams1,
    CpBeams2,
    CpBeams4,
    CpFullTable,
    CpHalfTable,
    CpHalfBeams1,
    CpHalfMirrorBeams,
    CpWidth16First0,
    CpWidth16FirstLow,
    CpWidth16FirstHigh,
    CpWidthBetweenFirst0,
    CpWidthBetweenFirstOther,
    CpWidth64,
    CpLength1,
    CpLengthShort,
    CpLengthLong,
    CpLengthMax,
    CpFlagTableCrc,
    CpFlagTableAxi,
    CpFlagTableFormat,
    CpFlagNotReady,
    CpFlagMissingTrigger,
    CpFlagAborted,
    CpFlagEmpty,
    CpFlagTruncated,
    CpFlagDelayClamped,
    CpFlagOutputSat,
    CpFlagNoChannels,
    CpFlagChannelSat,
    CpFlagChannelFault,
    CpFlagTxSkipped,
    CpBeatSat,
    CpBeatNoch,
    CpIrqLineDone,
    CpIrqLineDamaged,
    CpIrqTableError,
    CpIrqMissingTrigger,
    CpIrqTruncated,
    CpIrqLogOverflow,
    CpIrqCounterSat,
    CpIrqPin,
    CpConsecutiveBoundaries,
    CpCoarseStepAtPhaseWrap,
    CpTriggerDuringCrc,
    CpAllChannelsExcluded,
    CpSteeredOuterGrow,
    CpCrcBeforeSwapClean,
    CpCrcAfterSwapNotReady,
    CpLateFirstTrigger,
    CpStatusQueueMerge,
    CpNoChannelStarted,
    CpLargestTableUnaligned,
    CpCancelledFetch,
    CpCancelNextTableKept,
    CpOutputSatNoWrap,
    CpMidLineMisalign,
    CpLongClip,
    CpCommitBetweenLines,
    CpTriggerPhase1,
    CpTruncatedNoBeat,
    CpSwDisabledGain,
    CpLockMajority,
    CpTxSkippedCut,
    CpTxSkippedExact,
    NumPoints
  } point_e;

  `define NBF_TB_COVER(name) C_``name: cover property (@(posedge clk) hit_q[Cp``name]);

  localparam int LargestTable = 4866;
  localparam int LateTrigger = 4000;
  localparam int MergeBurst = 9;
  localparam int LongStall = 64;

  typedef struct {
    bit [31:0] addr;
    int beats;
  } burst_t;

  nbf_env env;

  logic [NumPoints-1:0] hit_q = '0;
  logic [NumPoints-1:0] hit_d;

  // Port history in plan indices
  burst_t bursts[$];
  int beat;
  int arrivals[bit [31:0]][$];
  int requests[bit [31:0]][$];
  bit [31:0] frame_base;
  bit [31:0] committed_base;
  int commit_index = -1;
  int stall_cycles;
  int last_stall;
  int eol_run;
  longint cycle;
  longint last_eol_cycle = -10;
  bit seen_eol[int];

  function automatic int now();
    return env == null ? -1 : env.adc.index();
  endfunction

  function automatic void mark(point_e p);
    hit_d[p] = 1'b1;
  endfunction

  // An arrival of addr within lo .. hi, or -1
  function automatic int arrival_in(bit [31:0] addr, int lo, int hi);
    if (!arrivals.exists(addr)) return -1;
    foreach (arrivals[addr][k]) begin
      if (arrivals[addr][k] >= lo && arrivals[addr][k] <= hi) return arrivals[addr][k];
    end
    return -1;
  endfunction

  function automatic bit arrived_near(bit [31:0] addr, int index, int span);
    return arrival_in(addr, index - span, index + span) >= 0;
  endfunction

  function automatic bit requested_in(bit [31:0] addr, int lo, int hi);
    if (!requests.exists(addr)) return 1'b0;
    foreach (requests[addr][k]) begin
      if (requests[addr][k] >= lo && requests[addr][k] <= hi) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Plan line of an end-of-line beat
  function automatic int plan_line(int line_no);
    if (env == null) return -1;
    foreach (env.sb.lines[j]) begin
      if ((env.sb.lines[j].line_no & 'hFFFF) == line_no && !seen_eol.exists(j)) return j;
    end
    return -1;
  endfunction

  function automatic bit [31:0] crc_addr(nbf_line ln);
    int words = ln.table_seen == null ? 1 : ln.table_seen.words;
    if (words < 1) words = 1;
    return ln.table_addr + 32'(8 * (words - 1));
  endfunction

  function automatic bit is_clean(nbf_line ln, bit [15:0] flags, int delivered);
    return ln.valid && ln.check_data && flags == '0 && delivered == ln.len_eff;
  endfunction

  // Settings of a clean line
  function automatic void cover_settings(nbf_line ln);
    int beams = ln.num_beams();
    if (beams == 1) mark(CpBeams1);
    if (beams == 2) mark(CpBeams2);
    if (beams == 4) mark(CpBeams4);
    if (ln.half) mark(CpHalfTable);
    else mark(CpFullTable);
    if (ln.half && beams == 1) mark(CpHalfBeams1);
    if (ln.half && beams > 1) mark(CpHalfMirrorBeams);

    if (ln.width == 16) begin
      if (ln.first == 0) mark(CpWidth16First0);
      else if (ln.first < 32) mark(CpWidth16FirstLow);
      else mark(CpWidth16FirstHigh);
    end else if (ln.width == 64) begin
      mark(CpWidth64);
    end else if (ln.first == 0) begin
      mark(CpWidthBetweenFirst0);
    end else begin
      mark(CpWidthBetweenFirstOther);
    end

    if (ln.len_eff == 1) mark(CpLength1);
    else if (ln.len_eff <= 64) mark(CpLengthShort);
    else if (ln.len_eff == 16384) mark(CpLengthMax);
    else if (ln.len_eff >= 1024) mark(CpLengthLong);
  endfunction

  function automatic int tau_at(nbf_line ln, int b, int c, int n);
    return int'(ln.tau_trace[(b*NCH+c)*ln.len_eff+n]);
  endfunction

  // Delay shapes of a clean line, from the decoded table and the delay trace
  function automatic void cover_delays(nbf_line ln);
    nbf_decoded d = ln.table_seen;
    int last = ln.first + ln.width - 1;
    if (d == null || ln.tau_trace.size() == 0) return;

    for (int b = 0; b < ln.num_beams(); b++) begin
      for (int s = 0; s + 1 < d.segs; s++) begin
        if (d.bnd[b][s+1] == d.bnd[b][s] + 1 && d.bnd[b][s+1] < ln.len_eff) begin
          bit moved0 = 1'b0;
          bit moved1 = 1'b0;
          for (int c = ln.first; c <= last; c++) begin
            if (d.code[b][s][c] != 0) moved0 = 1'b1;
            if (d.code[b][s+1][c] != 0) moved1 = 1'b1;
          end
          if (moved0 && moved1) mark(CpConsecutiveBoundaries);
        end
      end

      for (int c = ln.first; c <= last; c++) begin
        for (int n = 1; n < ln.len_eff; n++) begin
          int earlier = tau_at(ln, b, c, n - 1);
          int later = tau_at(ln, b, c, n);
          if (earlier / 16 != later / 16 && (earlier % 16 > later % 16) == (later > earlier)) begin
            mark(CpCoarseStepAtPhaseWrap);
            break;
          end
        end
      end

      // Steered means the two ends of the aperture start from different delays
      begin
        int end_n = ln.len_eff - 1;
        int low_start = tau_at(ln, b, ln.first, 0);
        int high_start = tau_at(ln, b, last, 0);
        int low_end = tau_at(ln, b, ln.first, end_n);
        int high_end = tau_at(ln, b, last, end_n);
        if (low_start != high_start && low_end > low_start && high_end > high_start)
          mark(CpSteeredOuterGrow);
      end
    end
  endfunction

  function automatic void cover_flags(bit [15:0] flags);
    point_e names[14] = '{
        CpFlagTableCrc,
        CpFlagTableAxi,
        CpFlagTableFormat,
        CpFlagNotReady,
        CpFlagMissingTrigger,
        CpFlagAborted,
        CpFlagEmpty,
        CpFlagTruncated,
        CpFlagDelayClamped,
        CpFlagOutputSat,
        CpFlagNoChannels,
        CpFlagChannelSat,
        CpFlagChannelFault,
        CpFlagTxSkipped
    };
    foreach (names[k]) if (flags[k]) mark(names[k]);
  endfunction

  // Scenarios that need the line before or after
  function automatic void cover_scenarios(int j, bit [15:0] flags, int delivered);
    nbf_line ln = env.sb.lines[j];
    nbf_line prev = j > 0 ? env.sb.lines[j-1] : null;
    int swap = ln.w0 + int'(Lag) - int'(Gap);
    bit clean = is_clean(ln, flags, delivered);
    bit prev_crc_seen = prev != null && arrived_near(crc_addr(prev), prev.w0, Lag);

    if (clean) begin
      cover_settings(ln);
      cover_delays(ln);
      if (ln.trig_phase) mark(CpTriggerPhase1);
      if (arrival_in(crc_addr(ln), swap - 8, swap - 1) >= 0) mark(CpCrcBeforeSwapClean);
      if (ln.table_seen != null && ln.table_seen.words >= LargestTable && ln.table_addr[8:0] != 0)
        mark(CpLargestTableUnaligned);
      if ((~ln.ch_enable & ((64'(1) << ln.width) - 1) << ln.first) != 0) mark(CpSwDisabledGain);
      if ((ln.excluded & env.adc.lead_off_phase) != 0) mark(CpLockMajority);
      if (ln.table_seen != null) begin
        int earliest = 1 << 30;
        for (int b = 0; b < ln.num_beams(); b++) begin
          for (int c = ln.first; c < ln.first + ln.width; c++) begin
            if (ln.table_seen.start[b][c] < earliest) earliest = ln.table_seen.start[b][c];
          end
        end
        if (earliest > 0 && earliest < ln.len_eff) mark(CpNoChannelStarted);
      end
      if (commit_index >= 0 && ln.w0 - commit_index >= LateTrigger &&
          (prev == null || prev.w0 < commit_index))
        mark(CpLateFirstTrigger);
    end

    if (flags[FlagNotReady] && ln.table_seen != null && ln.table_seen.flags == 0) begin
      if (arrival_in(crc_addr(ln), swap, ln.w0 + int'(Lag)) >= 0) mark(CpCrcAfterSwapNotReady);
    end

    if (flags[FlagNoChannels] && NCH == 64 && ln.width == 64 && (ln.ch_enable & ~ln.excluded) == 0)
      mark(CpAllChannelsExcluded);

    if (flags[FlagTruncated] && delivered == 0 && ln.valid) mark(CpTruncatedNoBeat);

    // A skipped transmit event: its line is still computed and checked bit-exact, and when its
    // trigger cuts the line before, that line is ABORTED without TX_SKIPPED
    if (flags == 16'(1 << FlagTxSkipped) && ln.valid && ln.check_data && delivered == ln.len_eff)
      mark(CpTxSkippedExact);
    if (flags[FlagTxSkipped] && prev != null && prev.eol_seen && !prev.retired &&
        prev.seen_flags[FlagAborted] && !prev.seen_flags[FlagTxSkipped] &&
        ln.w0 < prev.w0 + prev.length + int'(Gap))
      mark(CpTxSkippedCut);

    // The line before this one ran when a commit came, and this one took the new frame
    if (clean && prev != null && prev.valid) begin
      bit during = commit_index > prev.w0 && commit_index < prev.window_end;
      bit new_table = ln.table_addr == committed_base;
      bit fetched = requested_in(ln.table_addr, commit_index, swap);
      if (during && ln.w0 > commit_index && new_table && fetched) mark(CpCommitBetweenLines);
    end

    // The line before was empty and cut in the CRC check of its own table
    if (clean && prev != null && prev.empty && ln.w0 == prev.w0 + 1) begin
      if (arrival_in(crc_addr(prev), prev.w0 - 2, prev.w0 + 2) >= 0) mark(CpTriggerDuringCrc);
    end

    // This line is clean after the line before lost its fetch at its trigger. A
    // CRC word that arrives late, up to the first output, is a late table and
    // not a cancel.
    if (clean && prev != null && prev.table_not_ready && !prev.empty &&
        ln.table_addr != prev.table_addr && !prev_crc_seen) begin
      mark(CpCancelledFetch);
      if (requested_in(ln.table_addr, prev.w0, prev.w0 + int'(Lag) - int'(Gap)))
        mark(CpCancelNextTableKept);
    end

    // Channel events inside the window, from the sample plan
    if (ln.valid && env.stim != null && (flags[FlagChannelFault] || flags[FlagChannelSat])) begin
      for (int c = ln.first; c < ln.first + ln.width; c++) begin
        int run = 0;
        for (int p = ln.w0; p <= ln.window_end && p < env.stim.nper; p++) begin
          nbf_valid_e mode = nbf_valid_e'(env.stim.vmode[p*NCH+c]);
          bit [15:0] word = env.stim.get(p, c);
          bit sat = word[14] || word[13:0] == 14'h1FFF || word[13:0] == 14'h2000;
          if (flags[FlagChannelFault] && mode != ValidNormal && p > swap) mark(CpMidLineMisalign);
          run = sat ? run + 1 : 0;
          if (run > env.stuck_run && env.stuck_run > 0 && flags[FlagChannelSat] &&
              !flags[FlagChannelFault])
            mark(CpLongClip);
        end
      end
    end
  endfunction

  // Beats leaving the stream
  task automatic on_beat();
    bit [63:0] data = axis.tdata;
    if (!axis.tlast) begin
      if (axis.tuser[1]) begin
        mark(CpBeatSat);
        for (int b = 0; b < NBEAM; b++) begin
          if (data[16*b+:16] == 16'h7FFF || data[16*b+:16] == 16'h8000) mark(CpOutputSatNoWrap);
        end
      end
      if (axis.tuser[2]) mark(CpBeatNoch);
      eol_run = 0;
    end else begin
      int line_no = int'(data[15:0]);
      int delivered = int'(data[30:16]);
      bit [15:0] flags = data[47:32];
      int j;
      cover_flags(flags);
      eol_run = (cycle == last_eol_cycle + 1) ? eol_run + 1 : 1;
      last_eol_cycle = cycle;
      if (eol_run >= MergeBurst && last_stall >= LongStall) mark(CpStatusQueueMerge);
      j = plan_line(line_no);
      if (j >= 0) begin
        seen_eol[j] = 1'b1;
        cover_scenarios(j, flags, delivered);
      end
    end
  endtask

  // Register accesses, at the completing edge
  task automatic on_apb();
    if (apb.pwrite) begin
      if (apb.paddr == RegFrameBase) frame_base = apb.pwdata;
      if (apb.paddr == RegCtrl && apb.pwdata[1]) begin
        committed_base = frame_base;
        commit_index   = now() < 0 ? 0 : now();
      end
    end else begin
      if (apb.paddr == RegIrqStatus) begin
        point_e names[7] = '{
            CpIrqLineDone,
            CpIrqLineDamaged,
            CpIrqTableError,
            CpIrqMissingTrigger,
            CpIrqTruncated,
            CpIrqLogOverflow,
            CpIrqCounterSat
        };
        foreach (names[k]) if (apb.prdata[k]) mark(names[k]);
      end
    end
  endtask

  // Table reads
  task automatic on_axi();
    if (axi.arvalid && axi.arready) begin
      burst_t b;
      b.addr  = axi.araddr;
      b.beats = int'(axi.arlen) + 1;
      bursts.push_back(b);
      requests[b.addr].push_back(now());
    end
    if (axi.rvalid && axi.rready && bursts.size() > 0) begin
      arrivals[bursts[0].addr+32'(8*beat)].push_back(now());
      beat++;
      if (beat == bursts[0].beats) begin
        void'(bursts.pop_front());
        beat = 0;
      end
    end
  endtask

  always @(posedge clk) begin
    hit_d = '0;
    cycle++;
    if (!axi.rst_n) begin
      bursts.delete();
      beat = 0;
    end else begin
      on_axi();
      if (apb.psel && apb.penable && apb.pready) on_apb();
      if (axis.tvalid && axis.tready) on_beat();
      if (axis.tvalid && !axis.tready) begin
        stall_cycles++;
      end else if (axis.tvalid) begin
        if (stall_cycles > 0) last_stall = stall_cycles;
        stall_cycles = 0;
      end
      if (apb.irq) mark(CpIrqPin);
    end
    hit_q <= hit_d;
  end

  // One cover property per point
  `NBF_TB_COVER(Beams1)
  `NBF_TB_COVER(Beams2)
  `NBF_TB_COVER(Beams4)
  `NBF_TB_COVER(FullTable)
  `NBF_TB_COVER(HalfTable)
  `NBF_TB_COVER(HalfBeams1)
  `NBF_TB_COVER(HalfMirrorBeams)
  `NBF_TB_COVER(Width16First0)
  `NBF_TB_COVER(Width16FirstLow)
  `NBF_TB_COVER(Width16FirstHigh)
  `NBF_TB_COVER(WidthBetweenFirst0)
  `NBF_TB_COVER(WidthBetweenFirstOther)
  `NBF_TB_COVER(Width64)
  `NBF_TB_COVER(Length1)
  `NBF_TB_COVER(LengthShort)
  `NBF_TB_COVER(LengthLong)
  `NBF_TB_COVER(LengthMax)
  `NBF_TB_COVER(FlagTableCrc)
  `NBF_TB_COVER(FlagTableAxi)
  `NBF_TB_COVER(FlagTableFormat)
  `NBF_TB_COVER(FlagNotReady)
  `NBF_TB_COVER(FlagMissingTrigger)
  `NBF_TB_COVER(FlagAborted)
  `NBF_TB_COVER(FlagEmpty)
  `NBF_TB_COVER(FlagTruncated)
  `NBF_TB_COVER(FlagDelayClamped)
  `NBF_TB_COVER(FlagOutputSat)
  `NBF_TB_COVER(FlagNoChannels)
  `NBF_TB_COVER(FlagChannelSat)
  `NBF_TB_COVER(FlagChannelFault)
  `NBF_TB_COVER(FlagTxSkipped)
  `NBF_TB_COVER(BeatSat)
  `NBF_TB_COVER(BeatNoch)
  `NBF_TB_COVER(IrqLineDone)
  `NBF_TB_COVER(IrqLineDamaged)
  `NBF_TB_COVER(IrqTableError)
  `NBF_TB_COVER(IrqMissingTrigger)
  `NBF_TB_COVER(IrqTruncated)
  `NBF_TB_COVER(IrqLogOverflow)
  `NBF_TB_COVER(IrqCounterSat)
  `NBF_TB_COVER(IrqPin)
  `NBF_TB_COVER(ConsecutiveBoundaries)
  `NBF_TB_COVER(CoarseStepAtPhaseWrap)
  `NBF_TB_COVER(TriggerDuringCrc)
  `NBF_TB_COVER(AllChannelsExcluded)
  `NBF_TB_COVER(SteeredOuterGrow)
  `NBF_TB_COVER(CrcBeforeSwapClean)
  `NBF_TB_COVER(CrcAfterSwapNotReady)
  `NBF_TB_COVER(LateFirstTrigger)
  `NBF_TB_COVER(StatusQueueMerge)
  `NBF_TB_COVER(NoChannelStarted)
  `NBF_TB_COVER(LargestTableUnaligned)
  `NBF_TB_COVER(CancelledFetch)
  `NBF_TB_COVER(CancelNextTableKept)
  `NBF_TB_COVER(OutputSatNoWrap)
  `NBF_TB_COVER(MidLineMisalign)
  `NBF_TB_COVER(LongClip)
  `NBF_TB_COVER(CommitBetweenLines)
  `NBF_TB_COVER(TriggerPhase1)
  `NBF_TB_COVER(TruncatedNoBeat)
  `NBF_TB_COVER(SwDisabledGain)
  `NBF_TB_COVER(LockMajority)
  `NBF_TB_COVER(TxSkippedCut)
  `NBF_TB_COVER(TxSkippedExact)

endmodule
