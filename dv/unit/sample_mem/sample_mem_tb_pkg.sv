// Stimulus, delay trajectories and reference model for the sample memory testbench
package sample_mem_tb_pkg;

  import nbf_pkg::*;

  localparam int SwapOffset = Lag - Gap;
  localparam int StartOffset = SwapOffset + 1;
  localparam int IndexMask = (1 << WidxW) - 1;
  localparam int MaxDelta = 8;

  // Fixed-seed xorshift generator, cheap enough for per-cycle use
  class Rng;
    int unsigned state;

    function new(int unsigned seed);
      state = seed ^ 32'h9E37_79B9;
      if (state == 0) state = 32'h1;
      repeat (4) void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    // Uniform in lo..hi
    function int range(int lo, int hi);
      return lo + int'(next() % int'(hi - lo + 1));
    endfunction
  endclass

  // Known sample value for every channel and write index
  function automatic logic [SampleW-1:0] sample_value(int channel, int index);
    int unsigned x;
    x = (int'(index) & IndexMask) * 32'h9E37_79B1;
    x ^= (channel + 1) * 32'h85EB_CA77;
    x ^= x >> 15;
    x *= 32'h2C1B_3C6D;
    x ^= x >> 12;
    return x[SampleW-1:0];
  endfunction

  typedef enum int {
    KindRandom,
    KindZero,
    KindMax,
    KindAdvance,
    KindRetreat,
    KindHold,
    KindWrap,
    KindAdvanceToMax,
    NumKinds
  } kind_e;

  // Delay of one lane for outputs 0..len, one more than the line needs so
  // that the step of the last compute is defined
  class Trajectory;
    kind_e kind;
    int    tau[];

    function new(kind_e kind, int len, Rng rng);
      int value;
      this.kind = kind;
      tau = new[len + 1];

      unique case (kind)
        KindZero: value = 0;
        KindMax: value = TauMax;
        KindAdvance: value = rng.range(0, 15);
        KindAdvanceToMax: value = TauMax - MaxDelta * len / 2 + rng.range(0, 15);
        KindRetreat: value = TauMax - rng.range(0, 15);
        KindWrap: value = 16 * rng.range(1, TauMax / 16 - 1) - 1;
        default: value = rng.range(0, TauMax);
      endcase
      value = clamp(value);

      for (int n = 0; n <= len; n++) begin
        tau[n] = value;
        unique case (kind)
          KindZero, KindMax, KindHold: ;
          KindAdvance, KindAdvanceToMax: value = clamp(value + MaxDelta);
          KindRetreat: value = clamp(value - MaxDelta);
          // Cross a multiple of 16 on every output, so every coarse step
          // lands on a phase wrap
          KindWrap: value = (value % 16 == 15) ? value + 1 : value - 1;
          default: begin
            if (rng.range(0, 3) == 0) begin
              value = clamp(value + (rng.range(0, 1) ? MaxDelta : -MaxDelta));
            end else begin
              value = clamp(value + rng.range(-MaxDelta, MaxDelta));
            end
          end
        endcase
      end
    endfunction

    static function int clamp(int value);
      if (value < 0) return 0;
      if (value > TauMax) return TauMax;
      return value;
    endfunction

    function int step(int n);
      return 1 + tau[n+1] / 16 - tau[n] / 16;
    endfunction
  endclass

  class Line;
    int        w0;
    int        len;
    int        line_no;
    int        start_offset;
    Trajectory lanes        [];

    function new(int w0, int len, int line_no, int num_lanes, int kind_offset, Rng rng);
      kind_e kind;
      this.w0      = w0;
      this.len     = len;
      this.line_no = line_no;
      start_offset = StartOffset;
      lanes        = new[num_lanes];
      for (int l = 0; l < num_lanes; l++) begin
        kind     = kind_e'((l + kind_offset) % int'(NumKinds));
        lanes[l] = new(kind, len, rng);
      end
    endfunction

    function int swap_period();
      return w0 + SwapOffset;
    endfunction

    function int start_period();
      return w0 + start_offset;
    endfunction

    function int first_compute();
      return w0 + Lag;
    endfunction

    function bit computes(int period);
      return period >= first_compute() && period < first_compute() + len;
    endfunction

    // First tap index k - 1 of output n on a lane
    function int first_tap(int lane, int n);
      return w0 + n + lanes[lane].tau[n] / 16 - 1;
    endfunction
  endclass

  class Scoreboard;
    int passed;
    int failed;
    int reported;

    function void check(string what, int lane, int period, logic [63:0] got, logic [63:0] expected);
      if (got === expected) begin
        passed++;
      end else begin
        failed++;
        if (reported < 20) begin
          reported++;
          $display("MISMATCH %s lane %0d period %0d: got %h expected %h", what, lane, period, got,
                   expected);
        end
      end
    endfunction

    // A scenario the test must have reached, or the run fails
    function void require(string what, int count);
      if (count > 0) begin
        passed++;
        $display("covered %-28s %0d", what, count);
      end else begin
        failed++;
        $display("MISSING %s", what);
      end
    endfunction
  endclass

endpackage
