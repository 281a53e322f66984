// Proof harness of the sample memory under legal line timing
module nbf_sample_mem_formal
  import nbf_pkg::*;
#(
    parameter int unsigned NCH   = 1,
    parameter int unsigned NBEAM = 4
) (
    input logic clk_i,

    // Free choices of the environment
    input logic [    NCH*SampleW-1:0] smp_data_i,
    input logic [ NCH*NBEAM*TauW-1:0] lane_tau_i,
    input logic [NCH*NBEAM*StepW-1:0] lane_step_i,
    input logic [          WidxW-1:0] junk_w0_i,
    input logic                       start_i,
    input logic                       stop_i
);

  localparam int unsigned Lanes = NCH * NBEAM;
  localparam int unsigned PairIdxW = WidxW - 1;
  localparam int unsigned StartOffset = Lag - Gap + 1;
  localparam int unsigned StartToCompute = Lag - StartOffset;
  localparam int unsigned MaxDelta = 8;
  localparam int unsigned SteadyAge = Lag - 3;
  localparam int unsigned FullAfter = 6;
  localparam int unsigned Lookahead = 4;
  localparam logic [4:0] IdleMax = 5'd31;
  localparam int unsigned MaxBehind = RingPairs - 2;
  localparam int unsigned PadW = PairW - 2 * SampleW;

  typedef enum logic [1:0] {
    LineIdle,
    LineWait,
    LineCompute
  } line_state_e;

  // Time base. We start 16 periods before the write index wraps, so every
  // line of the proof runs across the wrap.
  logic             first_q = 1'b1;
  logic             phase_q = 1'b0;
  logic [WidxW-1:0] period_q = '1 - WidxW'(15);

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    phase_q <= ~phase_q;
    if (phase_q) begin
      period_q <= period_q + WidxW'(1);
    end
  end

  // Line sequence, decided at the end of each period
  line_state_e             state_q = LineIdle;
  logic                    start_q = 1'b0;
  logic        [      4:0] wait_q;
  logic        [      4:0] idle_q;
  logic        [WidxW-1:0] w0_q;

  always_ff @(posedge clk_i) begin
    if (phase_q) begin
      start_q <= 1'b0;
      if (state_q == LineCompute && stop_i) begin
        idle_q <= '0;
      end else if ((state_q == LineIdle || start_q) && idle_q != IdleMax) begin
        idle_q <= idle_q + 5'd1;
      end
      unique case (state_q)
        LineIdle: begin
          if (start_i) begin
            state_q <= LineWait;
            start_q <= 1'b1;
            wait_q  <= 5'(StartToCompute);
            w0_q    <= period_q + WidxW'(1) - WidxW'(StartOffset);
          end
        end
        LineWait: begin
          wait_q <= wait_q - 5'd1;
          if (wait_q == 5'd1) begin
            state_q <= LineCompute;
          end
        end
        default: begin
          if (stop_i) begin
            state_q <= LineIdle;
          end
        end
      endcase
    end
  end

  line_timing_t lt;

  always_comb begin
    lt         = '0;
    lt.start   = start_q;
    lt.compute = state_q == LineCompute;
    lt.w0      = (lt.start || lt.compute) ? w0_q : junk_w0_i;
  end

  // Samples, one per period in phase 0
  logic             smp_valid;
  logic [WidxW-1:0] smp_idx;

  assign smp_valid = ~phase_q;
  assign smp_idx   = period_q - WidxW'(1);

  nbf_sample_mem #(
      .NCH  (NCH),
      .NBEAM(NBEAM)
  ) dut (
      .clk_i      (clk_i),
      .rst_ni     (1'b1),
      .phase_i    (phase_q),
      .period_i   (period_q),
      .smp_valid_i(smp_valid),
      .smp_idx_i  (smp_idx),
      .smp_data_i (smp_data_i),
      .lt_i       (lt),
      .lane_tau_i (lane_tau_i),
      .lane_step_i(lane_step_i),
      .taps_o     ()
  );

  // Legal delays. At the start tick a lane takes any delay up to TAU_MAX. At
  // each compute tick the tau input carries the delay of the next output,
  // which differs by at most two units of four sixteenths, and the step is
  // the change of its coarse part plus one.
  logic [TauW-1:0] tau_q[Lanes];

  for (genvar l = 0; l < Lanes; l++) begin : g_delay
    logic [TauW-1:0] tau;
    logic [StepW-1:0] step;
    logic [TauW:0] rise;
    logic [TauW:0] fall;

    assign tau  = lane_tau_i[l*TauW+:TauW];
    assign step = lane_step_i[l*StepW+:StepW];
    assign rise = (TauW + 1)'(tau) - (TauW + 1)'(tau_q[l]);
    assign fall = (TauW + 1)'(tau_q[l]) - (TauW + 1)'(tau);

    always_comb begin
      if (lt.start) begin
        assume (tau <= TauW'(TauMax));
      end
      if (lt.compute && phase_q) begin
        assume (tau <= TauW'(TauMax));
        assume (tau >= tau_q[l] ? rise <= (TauW + 1)'(MaxDelta) : fall <= (TauW + 1)'(MaxDelta));
        assume ((TauW + 1)'(step) + (TauW + 1)'(tau_q[l][TauW-1:PhaseW])
                == (TauW + 1)'(tau[TauW-1:PhaseW]) + (TauW + 1)'(1));
      end
    end

    always_ff @(posedge clk_i) begin
      if ((lt.start || lt.compute) && phase_q) begin
        tau_q[l] <= tau;
      end
    end
  end

  // Pairs as they should reach the ring
  logic                expect_q = 1'b0;
  logic                known_q = 1'b0;
  logic                even_seen_q = 1'b0;
  logic [PairIdxW-1:0] expect_pair_q;
  logic [PairIdxW-1:0] stored_pair_q;
  logic [ SampleW-1:0] even_q             [NCH];
  logic [   PairW-1:0] expect_word_q      [NCH];

  always_ff @(posedge clk_i) begin
    expect_q <= smp_valid & smp_idx[0];
    if (smp_valid && !smp_idx[0]) begin
      even_seen_q <= 1'b1;
    end
    if (smp_valid && smp_idx[0]) begin
      expect_pair_q <= smp_idx[WidxW-1:1];
      known_q       <= even_seen_q;
    end
    if (expect_q) begin
      stored_pair_q <= expect_pair_q;
    end
  end

  for (genvar c = 0; c < NCH; c++) begin : g_word
    always_ff @(posedge clk_i) begin
      if (smp_valid && !smp_idx[0]) begin
        even_q[c] <= smp_data_i[c*SampleW+:SampleW];
      end
      if (smp_valid && smp_idx[0]) begin
        expect_word_q[c] <= {PadW'(0), smp_data_i[c*SampleW+:SampleW], even_q[c]};
      end
    end
  end

  // Start state: the ring has been written for longer than it is deep, and
  // no lane has started. Reset would need over 500 periods to get here.
  logic [PairIdxW-1:0] written_at_start;

  assign written_at_start = PairIdxW'((period_q - WidxW'(1)) >> 1);

  always_comb begin
    if (first_q) begin
      // Out of reset from the start, as rst_ni stays high: the retiming flop too
      assume (dut.rst_n);
      assume (dut.written_q == written_at_start);
      assume (dut.wr_pair_q == written_at_start - PairIdxW'(1));
      assume (!dut.wr_en_q);
      assume (stored_pair_q == written_at_start - PairIdxW'(1));
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_idle
    always_comb begin
      if (first_q) begin
        assume (!dut.g_chan[l%NCH].g_lane[l/NCH].u_lane.running_q);
      end
    end
  end

  // Writes: every completed pair in its own slot, nothing else
  for (genvar c = 0; c < NCH; c++) begin : g_write_check
    always_comb begin
      if (!first_q) begin
        if (expect_q) begin
          assert (dut.g_chan[c].u_ring.a_en_i && dut.g_chan[c].u_ring.a_we_i);
          assert (dut.g_chan[c].u_ring.a_addr_i == expect_pair_q[PairAddrW-1:0]);
          if (known_q) begin
            assert (dut.g_chan[c].u_ring.a_wdata_i == expect_word_q[c]);
          end
        end else begin
          assert (!(dut.g_chan[c].u_ring.a_en_i && dut.g_chan[c].u_ring.a_we_i));
        end
        assert (!dut.g_chan[c].u_ring.b_we_i);
      end
    end
  end

  // Reads: only pairs already written and not yet overwritten
  for (genvar l = 0; l < Lanes; l++) begin : g_read_check
    localparam int unsigned Channel = l % NCH;
    localparam int unsigned Beam = l / NCH;

    logic [PairIdxW-1:0] behind;

    assign behind = stored_pair_q - dut.g_chan[Channel].pair[Beam];

    always_comb begin
      if (!first_q) begin
        if (dut.g_chan[Channel].req[Beam]) begin
          assert (behind <= PairIdxW'(MaxBehind));
        end
      end
    end
  end

  // Lane invariants. Each lane's target is the sample after the last tap
  // its window must hold once the steps so far are taken. The age of a lane,
  // period minus target plus coarse delay, is LAG - 3 during its line and
  // grows by one per idle period after it.
  logic [Lanes-1:0] started_q = '0;
  logic [WidxW-1:0] target_q[Lanes];

  for (genvar l = 0; l < Lanes; l++) begin : g_target
    always_ff @(posedge clk_i) begin
      if (lt.start && phase_q) begin
        started_q[l] <= 1'b1;
        target_q[l]  <= w0_q + WidxW'(g_delay[l].tau[TauW-1:PhaseW]) + WidxW'(NumTaps - 1);
      end else if (lt.compute && phase_q) begin
        target_q[l] <= target_q[l] + WidxW'(g_delay[l].step);
      end
    end
  end

  // Slot pattern of the sample memory, restated
  function automatic logic [NBEAM-1:0] slot_owner(input logic [3:0] cycle, input logic port_b);
    logic [2:0] index;
    logic used;
    logic [$clog2(NBEAM)-1:0] beam;
    used = 1'b1;
    unique case ({
      port_b, cycle[1:0]
    })
      3'b000:  index = 3'd0;
      3'b001: begin
        index = 3'd0;
        used  = 1'b0;
      end
      3'b010:  index = 3'd3;
      3'b011:  index = 3'd5;
      3'b100:  index = 3'd1;
      3'b101:  index = 3'd2;
      3'b110:  index = 3'd4;
      default: index = 3'd6;
    endcase
    beam = $bits(beam)'(5'd7 * 5'(cycle[3:2]) + 5'(index));
    slot_owner = '0;
    if (used) begin
      slot_owner[beam] = 1'b1;
    end
  endfunction

  logic [3:0] cycle;

  assign cycle = {period_q[2:0], phase_q};

  always_comb begin
    if (first_q) begin
      assume (dut.grant_a_q == slot_owner(cycle, 1'b0));
      assume (dut.grant_b_q == slot_owner(cycle, 1'b1));
    end else begin
      assert (dut.grant_a_q == slot_owner(cycle, 1'b0));
      assert (dut.grant_b_q == slot_owner(cycle, 1'b1));
      assert (dut.written_q == written_at_start);
      assert (stored_pair_q + PairIdxW'(1) == dut.written_q);
      assert (dut.wr_en_q == expect_q);
      assert (expect_q == (phase_q && !period_q[0]));
      assert (!expect_q || dut.wr_pair_q == expect_pair_q);
      assert (!expect_q || expect_pair_q == written_at_start);
      assert (state_q != 2'd3);
      assert (state_q != LineWait || (wait_q >= 5'd1 && wait_q <= 5'(StartToCompute)));
      assert (state_q != LineWait || period_q == w0_q + WidxW'(Lag) - WidxW'(wait_q));
      assert (state_q != LineCompute || !start_q);
      assert (!start_q || (state_q == LineWait && wait_q == 5'(StartToCompute)));
      assert (!start_q || idle_q != '0);
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_lane_check
    localparam int unsigned Channel = l % NCH;
    localparam int unsigned Beam = l / NCH;

    logic [PairIdxW-1:0] pair;
    logic [         2:0] count;
    logic                fetch1;
    logic                fetch2;
    logic                half;
    logic [         2:0] deficit;
    logic [   WidxW-1:0] position;
    logic [   WidxW-1:0] age;
    logic [         3:0] occupancy;
    logic                in_line;

    assign pair      = dut.g_chan[Channel].g_lane[Beam].u_lane.pair_q;
    assign count     = 3'(dut.g_chan[Channel].g_lane[Beam].u_lane.count_q);
    assign fetch1    = dut.g_chan[Channel].g_lane[Beam].u_lane.fetch1_q;
    assign fetch2    = dut.g_chan[Channel].g_lane[Beam].u_lane.fetch2_q;
    assign half      = dut.g_chan[Channel].g_lane[Beam].u_lane.half_q;
    assign deficit   = 3'(dut.g_chan[Channel].g_lane[Beam].u_lane.deficit_q);
    assign occupancy = 4'(count) + 4'(fetch1) + 4'(fetch2);
    assign position  = {pair - PairIdxW'(occupancy), 1'b0} + WidxW'(half) + WidxW'(deficit);
    assign age       = period_q - target_q[l] + WidxW'(tau_q[l][TauW-1:PhaseW]);
    assign in_line   = (state_q == LineWait && !start_q) || state_q == LineCompute;

    always_comb begin
      if (!first_q) begin
        assert (dut.g_chan[Channel].g_lane[Beam].u_lane.running_q == started_q[l]);
        if (started_q[l]) begin
          assert (position == target_q[l]);
          assert (occupancy <= 4'(Lookahead));
          assert (deficit <= 3'(NumTaps));
          assert (tau_q[l] <= TauW'(TauMax));
          if (state_q == LineWait && !start_q) begin
            assert (age == WidxW'(SteadyAge) - WidxW'(wait_q));
          end
          if (state_q == LineCompute) begin
            assert (age == WidxW'(SteadyAge));
          end
          if (!in_line && idle_q != IdleMax) begin
            assert (age == WidxW'(SteadyAge) + WidxW'(idle_q));
          end
          if (!in_line && idle_q >= 5'(FullAfter)) begin
            assert (occupancy == 4'(Lookahead) && deficit == '0);
          end
        end
      end
    end
  end

endmodule
