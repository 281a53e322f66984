// Reference model alone: tables and arithmetic against known values, frame rules on
// directed cases, and a stimulus file played into a dump for the NumPy reference
`timescale 1ns / 1ps

module nbf_flow_selftest;
  import nbf_flow_pkg::*;
  import nbf_flowtb_pkg::*;

  int checks;

  function automatic void same(longint seen, longint expected, string what);
    checks++;
    if (seen != expected)
      nbf_flow_log::error($sformatf("%s: %0d, expected %0d", what, seen, expected));
  endfunction

  // Tables, mixer and estimator, with expected values from flow_numpy.py
  function automatic void arithmetic();
    int atan_spec[14] = '{
        131072,
        77376,
        40884,
        20753,
        10417,
        5213,
        2607,
        1304,
        652,
        326,
        163,
        81,
        41,
        20
    };
    int xs[4] = '{1000, -20000, 32767, -32768};
    int i_want[4] = '{1000, -15861, 8497, 12539};
    int q_want[4] = '{0, 12183, -31645, 30273};
    bit [63:0] e;
    nbf_flow_dsp::build();
    same(nbf_flow_dsp::sine[0], 0, "S[0]");
    same(nbf_flow_dsp::sine[256], 12539, "S[256]");
    same(nbf_flow_dsp::sine[512], 23170, "S[512]");
    same(nbf_flow_dsp::sine[1024], 32767, "S[1024]");
    foreach (atan_spec[i])
    same(nbf_flow_dsp::atan_turn[i], atan_spec[i], $sformatf("ATAN[%0d]", i));
    foreach (FlowLogFrac[f])
    same(nbf_flow_dsp::log_frac[f], FlowLogFrac[f], $sformatf("G[%0d]", f));
    same(nbf_flow_dsp::gain_log, 184, "CORDIC gain log");
    same(nbf_flow_dsp::log_fix(0), 0, "LOG(0)");
    same(nbf_flow_dsp::log_fix(1), 0, "LOG(1)");
    same(nbf_flow_dsp::log_fix(3), 406, "LOG(3)");
    same(nbf_flow_dsp::log_fix(100), 1701, "LOG(100)");
    same(nbf_flow_dsp::log_fix(64'd1 << 42), 10752, "LOG(2^42)");
    same(nbf_flow_dsp::log_fix((64'd1 << 40) - 1), 10237, "LOG(2^40-1)");
    foreach (xs[k]) begin
      int mi, mq;
      nbf_flow_dsp::mix(xs[k], k, 1747627, mi, mq);
      same(mi, i_want[k], $sformatf("I of sample %0d", k));
      same(mq, q_want[k], $sformatf("Q of sample %0d", k));
    end
    e = nbf_flow_dsp::estimate(0, 5, 0, 0, 0);
    same(e[15:0], 1, "phase of 5");
    same(e[47:32], 590, "log_r1 of 5");
    e = nbf_flow_dsp::estimate(0, 0, 5, 0, 0);
    same(e[15:0], 16383, "phase of 5j");
    e = nbf_flow_dsp::estimate(0, -5, 0, 0, 0);
    same(e[15:0], 32769, "phase of -5");
    e = nbf_flow_dsp::estimate(0, 0, -7, 0, 0);
    same(e[15:0], 49153, "phase of -7j");
    same(e[47:32], 718, "log_r1 of -7j");
    e = nbf_flow_dsp::estimate(4, 3, 3, 1, 0);
    same(e[15:0], 8192, "phase of 3+3j");
    same(e[31:16], 256, "log_r0 of 4 over 2");
    same(e[47:32], 275, "log_r1 of 3+3j over 2");
    e = nbf_flow_dsp::estimate(64'd1 << 40, -(64'sd1 <<< 38), (64'sd1 <<< 37) + 12345, 3, 9472);
    same(e[15:0], 27932, "phase of a large sum");
    same(e[31:16], 9472, "log_r0 of 2^40 over 8");
    same(e[47:32], 8999, "log_r1 of a large sum");
    same(e[48], 0, "threshold equal to log_r0");
    e = nbf_flow_dsp::estimate(123456789, 987654, -123456, 2, 6368);
    same(e[15:0], 64238, "phase of a small sum");
    same(e[31:16], 6367, "log_r0 of a small sum");
    same(e[47:32], 4589, "log_r1 of a small sum");
    same(e[48], 1, "threshold one above log_r0");
  endfunction

  // Model driven directly, one beat every other cycle
  class driver;
    nbf_flow_model m;
    longint c = 10;

    function new(nbf_flow_model m);
      this.m = m;
    endfunction

    function void step(int n = 1);
      repeat (n) begin
        m.tick(c);
        m.regs.step(c);
        c++;
      end
    endfunction

    function void write(bit [11:0] addr, bit [31:0] data);
      m.apb(c, 1'b1, addr, data, 4'hF);
      step(2);
    endfunction

    function void line(int beats, bit [15:0] number, bit [15:0] up = 0);
      for (int i = 0; i < beats; i++) begin
        m.input_beat(c, {16'(i * 3), 16'(-i), 16'(i * 7), 16'(1000 - i)}, 8'h00);
        step(2);
      end
      m.input_beat(c, {16'd0, up, 16'd0, number}, 8'h01);
      step(40);
    endfunction

    // Output lines the model gave, taken as seen
    function void drain();
      while (m.expected.size() > 0) begin
        nbf_flow_out_t o = m.expected.pop_front();
        if (o.last) begin
          foreach (m.lines[i]) if (m.lines[i].index == o.line) m.regs.post_line(c + 1, m.lines[i]);
        end
      end
      step(100);
    endfunction
  endclass

  function automatic nbf_flow_line_rec_t line_no(nbf_flow_model m, int number);
    foreach (m.lines[i]) if (m.lines[i].number == 16'(number)) return m.lines[i];
    nbf_flow_log::error($sformatf("no output line numbered %0d", number));
    return m.lines[0];
  endfunction

  // Two packets A and B of 4 members in a frame without I/Q lines
  function automatic nbf_flow_model packets_ab(int lost_from, int lost_to);
    nbf_flow_model m = new(4);
    driver d = new(m);
    d.write(FlowRegIqLines, 0);
    d.write(FlowRegPackets, 2);
    d.write(FlowRegEnsemble, 4);
    d.write(FlowRegFlowLength, 16);
    d.write(FlowRegFrameOrigin, 0);
    d.write(FlowRegCtrl, 32'h6);
    d.line(3, 16'hFFFF);
    d.write(FlowRegCtrl, 32'h5);
    for (int n = 0; n < 16; n++) if (n < lost_from || n > lost_to) d.line(40, 16'(n));
    d.drain();
    return m;
  endfunction

  function automatic void frame_rules();
    nbf_flow_model m;
    nbf_flow_line_rec_t r;

    // Line 3 lost: line 4 ends packet A, line 5 starts packet B afresh at member 1
    m = packets_ab(3, 3);
    r = line_no(m, 4);
    same(r.kind, 1, "A gives a flow line with line 4");
    same(r.flags, 16'h0061, "A flags LINE_GAP, SHORT_MEMBER, PACKET_DAMAGED");
    same(r.count, 4 * 10, "A carries 10 depths of 4 beams");
    r = line_no(m, 7);
    same(r.flags, 16'h0060, "B flags SHORT_MEMBER and PACKET_DAMAGED");
    same(m.lost_packets, 0, "no packet lost");
    same(m.lines.size(), 4, "flow lines of A, B and the next frame");
    r = line_no(m, 11);
    same(r.flags, 16'h0020, "next frame's A is clean but for its short window");
    same(m.regs.counters[CntGaps], 1, "one gap counted");

    // Lines 2 to 5 lost: A is lost, B has only its last member
    m = packets_ab(2, 5);
    same(m.lost_packets, 1, "A lost");
    same(m.regs.counters[CntLostPackets], 1, "A counted");
    r = line_no(m, 7);
    same(r.flags, 16'h0060, "B from its last member alone");
    same(r.count, 40, "B keeps the depths of its one member");
    same(m.lines.size(), 3, "flow lines of B and the next frame");
  endfunction

  initial begin
    string stim_path, dump_path;
    nbf_flow_log::test = "selftest";
    arithmetic();
    frame_rules();
    if ($value$plusargs("STIM=%s", stim_path) && $value$plusargs("DUMP=%s", dump_path)) begin
      nbf_flow_stim stim = new();
      nbf_flow_model m = new(`NBF_FLOWTB_NBEAM);
      driver d = new(m);
      int fd;
      m.verbose = $test$plusargs("VERBOSE");
      if (stim.load(stim_path)) begin
        $display("selftest: %0d stimulus items", stim.items.size());
        fd = $fopen(dump_path, "w");
        foreach (stim.items[i]) begin
          nbf_flow_stim_item_t it;
          it = stim.items[i];
          case (it.kind)
            "W": d.write(it.addr, it.data[31:0]);
            "D": begin
              m.input_beat(d.c, it.data, 8'h00);
              d.step(2);
            end
            "E": begin
              m.input_beat(d.c, it.data, 8'h01);
              d.step(2);
            end
            "I": d.step(it.cycles);
            default: ;
          endcase
          while (m.expected.size() > 0) begin
            nbf_flow_out_t o;
            o = m.expected.pop_front();
            $fdisplay(fd, "%02h %0d %016h", o.user, o.last, o.data);
          end
        end
        $fclose(fd);
        checks++;
      end
    end
    $display("selftest: %0d checks, %0d errors", checks, nbf_flow_log::errors);
    if (nbf_flow_log::errors == 0) $display("TEST PASSED selftest");
    else $display("TEST FAILED selftest");
    $finish;
  end
endmodule
