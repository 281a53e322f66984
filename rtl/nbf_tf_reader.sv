// AXI4 burst reader of the table fetch
//
// We issue INCR bursts of 64-bit beats that end on 512-byte boundaries, with
// at most four bursts in flight. Until the parser has accepted the header we
// request only the smallest table the line's settings allow, and afterwards
// nothing past WORDS, so a good table leaves no beat behind. When a fetch stops
// early, its beats still in flight are counted as discards, and a new fetch
// takes its own beats right behind them.
module nbf_tf_reader
  import nbf_pkg::*;
#(
    parameter int unsigned BURST_BEATS = BurstBeats,
    parameter int unsigned OUTSTANDING = MaxOutstanding
) (
    input logic clk_i,
    // Lint counts disable iff in the assertion macros as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Control
    input  logic                start_i,
    input  logic [AxiAddrW-1:0] start_addr_i,
    input  logic [  WordsW-1:0] start_min_words_i,
    input  logic                header_ok_i,
    input  logic                stop_i,
    output logic                idle_o,
    output logic                draining_o,

    // Beats of the running fetch
    output logic              beat_o,
    output logic [WordsW-1:0] beat_index_o,
    output logic [WordsW-1:0] words_o,

    // AXI4 read master
    output logic [AxiAddrW-1:0] m_axi_araddr_o,
    output logic [         7:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o,
    output logic                m_axi_arid_o,
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,
    input  logic                m_axi_rvalid_i,
    input  logic                m_axi_rlast_i,
    input  logic                m_axi_rid_i,
    output logic                m_axi_rready_o,

    // WORDS field of the beat on the bus
    input logic [WordsW-1:0] rdata_words_i
);

  `include "nbf_assert.svh"

  localparam int unsigned BeatBytesLog2 = 3;
  localparam int unsigned BurstLog2 = $clog2(BURST_BEATS);
  localparam int unsigned BeatCountW = $clog2(OUTSTANDING * BURST_BEATS + 1);
  localparam int unsigned BurstCountW = $clog2(OUTSTANDING + 1);
  localparam int unsigned BurstLenW = BurstLog2 + 1;
  localparam logic [1:0] BurstIncr = 2'b01;

  logic                   live_q;
  logic [   AxiAddrW-1:0] next_addr_q;
  logic [     WordsW-1:0] issued_q;
  logic [     WordsW-1:0] received_q;
  logic [     WordsW-1:0] words_q;
  logic [     WordsW-1:0] min_words_q;
  logic                   words_known_q;
  logic [ BeatCountW-1:0] own_beats_q;
  logic [ BeatCountW-1:0] discard_beats_q;
  logic [BurstCountW-1:0] bursts_q;
  logic                   arvalid_q;
  logic [   AxiAddrW-1:0] araddr_q;
  logic [            7:0] arlen_q;

  logic                   beat_fire;
  logic                   own_beat;
  logic                   discard_beat;
  logic                   burst_done;
  logic [     WordsW-1:0] limit;
  logic [     WordsW-1:0] words_left;
  logic [  BurstLenW-1:0] to_boundary;
  logic [  BurstLenW-1:0] burst_beats;
  logic                   issue_ready;
  logic                   issue;
  logic                   flush;
  logic [ BeatCountW-1:0] own_beats_run;
  logic [ BeatCountW-1:0] own_beats_kept;
  logic [ BeatCountW-1:0] discard_beats_kept;
  logic [ BeatCountW-1:0] own_beats_d;
  logic [ BeatCountW-1:0] discard_beats_d;

  // Beat classification
  assign beat_fire = m_axi_rvalid_i & m_axi_rready_o;
  assign discard_beat = beat_fire & (discard_beats_q != '0);
  assign own_beat = beat_fire & (discard_beats_q == '0);
  assign burst_done = beat_fire & m_axi_rlast_i;

  // Next burst
  assign limit = words_known_q ? words_q : min_words_q;
  assign words_left = limit - issued_q;
  assign to_boundary = BurstLenW'(BURST_BEATS) - BurstLenW'(next_addr_q[BeatBytesLog2+:BurstLog2]);
  assign burst_beats = (words_left < WordsW'(to_boundary)) ? BurstLenW'(words_left) : to_boundary;

  // A start or a stop from the line controller arrives late in the cycle, so
  // it only picks between counts made without it: the running fetch's, where
  // a burst may issue, and the flushed one's, where none does.
  assign issue_ready = live_q && (!arvalid_q || m_axi_arready_i) &&
                       (bursts_q < BurstCountW'(OUTSTANDING)) && (issued_q < limit);
  assign flush = start_i || stop_i;
  assign issue = issue_ready && !flush;

  // Outstanding beats
  assign own_beats_kept = own_beats_q - BeatCountW'(own_beat);
  assign discard_beats_kept = discard_beats_q - BeatCountW'(discard_beat);
  assign own_beats_run = own_beats_kept + (issue_ready ? BeatCountW'(burst_beats) : '0);

  always_comb begin
    if (flush) begin
      own_beats_d = '0;
      discard_beats_d = discard_beats_kept + own_beats_kept;
    end else begin
      own_beats_d = own_beats_run;
      discard_beats_d = discard_beats_kept;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_beats_q <= '0;
      discard_beats_q <= '0;
      bursts_q <= '0;
    end else begin
      own_beats_q <= own_beats_d;
      discard_beats_q <= discard_beats_d;
      bursts_q <= flush ? bursts_q - BurstCountW'(burst_done) :
                          bursts_q + BurstCountW'(issue_ready) - BurstCountW'(burst_done);
    end
  end

  // Fetch progress
  // The address and the issued count advance for every ready burst, even in
  // the cycle of a stop that keeps it from issuing, so the stop stays off
  // them. Nothing reads them while no fetch is live, and a start reloads both.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      next_addr_q <= '0;
      issued_q <= '0;
      received_q <= '0;
      min_words_q <= '0;
      words_known_q <= 1'b0;
    end else if (start_i) begin
      live_q <= 1'b1;
      next_addr_q <= start_addr_i;
      issued_q <= '0;
      received_q <= '0;
      min_words_q <= start_min_words_i;
      words_known_q <= 1'b0;
    end else begin
      if (stop_i) begin
        live_q <= 1'b0;
      end
      if (issue_ready) begin
        next_addr_q <= next_addr_q + (AxiAddrW'(burst_beats) << BeatBytesLog2);
        issued_q <= issued_q + WordsW'(burst_beats);
      end
      if (own_beat) begin
        received_q <= received_q + 1'b1;
      end
      if (header_ok_i) begin
        words_known_q <= 1'b1;
      end
    end
  end

  // WORDS of the table, from its first beat
  // A start leaves it alone. A first beat in the cycle of a start belongs to
  // the old fetch, and the new fetch's own first beat replaces it before the
  // header is accepted.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_q <= '0;
    end else if (own_beat && received_q == '0) begin
      words_q <= rdata_words_i;
    end
  end

  // Address channel
  // Address and length load for every ready burst, and only ARVALID waits
  // for the start or stop. Their value while ARVALID is low does not matter.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arvalid_q <= 1'b0;
    end else if (issue) begin
      arvalid_q <= 1'b1;
    end else if (m_axi_arready_i) begin
      arvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      araddr_q <= '0;
      arlen_q  <= '0;
    end else if (issue_ready) begin
      araddr_q <= next_addr_q;
      arlen_q  <= 8'(burst_beats - 1'b1);
    end
  end

  assign m_axi_araddr_o = araddr_q;
  assign m_axi_arlen_o = arlen_q;
  assign m_axi_arsize_o = 3'(BeatBytesLog2);
  assign m_axi_arburst_o = BurstIncr;
  assign m_axi_arid_o = 1'b0;
  // Gated with the reset flop, so that it falls on the clock edge of the reset
  // through a timed path rather than through the clear pin of arvalid_q
  assign m_axi_arvalid_o = arvalid_q && rst_ni;
  // Ready follows the synchronized reset itself, so it is high from the very
  // first cycle out of reset and never waits for a flop
  assign m_axi_rready_o = rst_ni;

  assign beat_o = own_beat;
  assign beat_index_o = received_q;
  assign words_o = words_q;
  assign idle_o = bursts_q == '0;
  assign draining_o = discard_beats_q != '0;

  // AXI rules we drive
  `NBF_ASSERT(ArHeld, arvalid_q && !m_axi_arready_i |=> arvalid_q && $stable({araddr_q, arlen_q}))
  `NBF_ASSERT(ArLenMax, arvalid_q |-> arlen_q < 8'(BURST_BEATS))
  `NBF_ASSERT(ArNo4k, arvalid_q |-> 32'(araddr_q[11:0]) + ((32'(arlen_q) + 1) << 3) <= 32'd4096)
  `NBF_ASSERT(ArAligned, arvalid_q |-> araddr_q[BeatBytesLog2-1:0] == '0)
  `NBF_ASSERT(StartAligned, start_i |-> start_addr_i[BeatBytesLog2-1:0] == '0)

  // Outstanding counters
  `NBF_ASSERT(NoBeatUnderflow, beat_fire |-> (own_beats_q != '0 || discard_beats_q != '0))
  `NBF_ASSERT(NoBeatOverflow, 32'(own_beats_q) + 32'(discard_beats_q) <= OUTSTANDING * BURST_BEATS)
  `NBF_ASSERT(NoBurstUnderflow, burst_done |-> bursts_q != '0)
  `NBF_ASSERT(NoBurstOverflow, bursts_q <= BurstCountW'(OUTSTANDING))
  `NBF_ASSERT(BeatsMatchBursts, (bursts_q == '0) == (own_beats_q == '0 && discard_beats_q == '0))
  `NBF_ASSERT(
      BeatsWithinBursts,
      32'(own_beats_q) + 32'(discard_beats_q) >= 32'(bursts_q) && 32'(own_beats_q) + 32'(discard_beats_q) <= 32'(bursts_q) * BURST_BEATS)
  `NBF_ASSERT(ReadIdZero, m_axi_rvalid_i |-> m_axi_rid_i == 1'b0)

endmodule
