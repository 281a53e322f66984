// Random source, stimulus plan, tables and lines

class nbf_rng;
  local bit [63:0] state;

  function new(longint unsigned seed);
    state = seed ^ 64'h5DEE_CE66_D1CE_4E5B;
    void'(next());
  endfunction

  // splitmix64
  function bit [63:0] next();
    bit [63:0] z;
    state += 64'h9E37_79B9_7F4A_7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function int range(int lo, int hi);
    bit [63:0] span;
    span = 64'(hi - lo) + 64'd1;
    return lo + int'(next() % span);
  endfunction

  function bit chance(int percent);
    return range(0, 99) < percent;
  endfunction
endclass

// ADC valid pattern of one channel in one sample period
typedef enum byte {
  ValidNormal = 0,
  ValidMissing = 1,
  ValidOffPhase = 2,
  ValidBoth = 3
} nbf_valid_e;

// Level of trig_skip_i that goes with a trigger: none, high in the cycles of the trigger pulse, or
// high only in the other cycle of the trigger's sample period (one-cycle pulses only)
typedef enum byte {
  SkipNone  = 0,
  SkipWith  = 1,
  SkipOther = 2
} nbf_skip_e;

// Samples and triggers as the drivers play them, indexed by sample period
class nbf_stim;
  int nper;
  bit [15:0] word[];
  byte vmode[];
  int trig_index[$];
  bit trig_phase[$];
  nbf_skip_e trig_skip[$];
  // One-cycle trig_skip_i pulses with no trigger in their sample period
  int skip_index[$];
  bit skip_phase[$];

  function new(int nper);
    this.nper = nper;
    word = new[nper * NCH];
    vmode = new[nper * NCH];
    foreach (word[k]) begin
      word[k]  = '0;
      vmode[k] = ValidNormal;
    end
  endfunction

  function bit [15:0] get(int i, int c);
    return word[i*NCH+c];
  endfunction

  function void set(int i, int c, bit [15:0] value);
    word[i*NCH+c] = value;
  endfunction

  function void set_sample(int i, int c, int value);
    word[i*NCH+c] = {2'b00, 14'(value)};
  endfunction

  function void fill_noise(nbf_rng rng, int amplitude);
    for (int i = 0; i < nper; i++) begin
      for (int c = 0; c < NCH; c++) set_sample(i, c, rng.range(-amplitude, amplitude));
    end
  endfunction

  // Random samples that repeat every period samples
  function void fill_periodic(nbf_rng rng, int amplitude, int period);
    for (int i = 0; i < nper; i++) begin
      for (int c = 0; c < NCH; c++) begin
        if (i < period) set_sample(i, c, rng.range(-amplitude, amplitude));
        else word[i*NCH+c] = word[(i-period)*NCH+c];
      end
    end
  endfunction

  function void add_trigger(int i, bit phase = 1'b0, nbf_skip_e skip = SkipNone);
    trig_index.push_back(i);
    trig_phase.push_back(phase);
    trig_skip.push_back(skip);
  endfunction

  function void add_skip_pulse(int i, bit phase = 1'b0);
    skip_index.push_back(i);
    skip_phase.push_back(phase);
  endfunction

  // Fault injection
  function void set_valid(int c, int first, int last, nbf_valid_e mode);
    for (int i = first; i <= last; i++) vmode[i*NCH+c] = mode;
  endfunction

  function void set_stuck(int c, int first, int last, int value);
    for (int i = first; i <= last; i++) set_sample(i, c, value);
  endfunction

  function void set_overrange(int c, int first, int last);
    for (int i = first; i <= last; i++) word[i*NCH+c][14] = 1'b1;
  endfunction

  // Alternating full-scale samples, so the stuck run keeps restarting
  function void set_saturating(int c, int first, int last);
    for (int i = first; i <= last; i++) set_sample(i, c, i % 2 == 0 ? 8191 : -8192);
  endfunction
endclass

// Content of one delay table, indexed by stored beam and aperture-relative channel
class nbf_table_spec;
  int beams_log2;
  bit half;
  int first;
  int width;
  int segs;
  int tau0[4][64];
  int unit[4][64];
  bit dir[4][64];
  int weight[4][64];
  int start[4][64];
  int bnd[4][512];
  bit [1:0] code[4][512][64];

  function int num_beams();
    return 1 << beams_log2;
  endfunction

  function int stored_beams();
    return (half && beams_log2 > 0) ? num_beams() / 2 : num_beams();
  endfunction

  function int stored_width();
    return (half && beams_log2 == 0) ? width / 2 : width;
  endfunction

  function int first_stored();
    return (half && beams_log2 == 0) ? width / 2 : 0;
  endfunction

  function int word_count();
    return 2 + stored_beams() * (stored_width() + (segs + 3) / 4 + 2 * segs);
  endfunction

  function void clear();
    for (int sb = 0; sb < 4; sb++) begin
      for (int i = 0; i < 64; i++) begin
        tau0[sb][i] = 0;
        unit[sb][i] = 1;
        dir[sb][i] = 0;
        weight[sb][i] = 2048;
        start[sb][i] = 0;
      end
      for (int s = 0; s < 512; s++) begin
        bnd[sb][s] = 0;
        for (int i = 0; i < 64; i++) code[sb][s][i] = 2'd0;
      end
    end
  endfunction

  function new(int beams_log2 = 2, bit half = 0, int first = 0, int width = 64, int segs = 0);
    this.beams_log2 = beams_log2;
    this.half = half;
    this.first = first;
    this.width = width;
    this.segs = segs;
    clear();
  endfunction
endclass

// A table as the parser sees it, expanded to absolute lanes
class nbf_decoded;
  bit [15:0] flags;
  int fail_word;
  int words;
  int segs;
  bit used[4][64];
  int tau0[4][64];
  int unit[4][64];
  bit dir[4][64];
  int weight[4][64];
  int start[4][64];
  int bnd[4][512];
  bit [1:0] code[4][512][64];
endclass

// One triggered line with its expectation and what was seen of it
class nbf_line;
  int line_no;
  int w0;
  bit trig_phase;
  int beams_log2;
  bit half;
  int first;
  int width;
  int length;
  int table_index;
  bit [31:0] table_addr;

  // Taken at the swap
  int out_shift = 4;
  bit [63:0] ch_enable = '1;
  int coef[64];

  // Sequencing
  int len_eff;
  bit retired;
  // The trigger had trig_skip_i, so the line ends with TX_SKIPPED
  bit tx_skipped;
  bit aborted;
  bit empty;
  int swap;
  int window_end;
  bit [63:0] excluded;

  // Expectation
  bit table_not_ready;
  // A retired line whose table the plan rejects before the retirement
  bit table_rejected;
  bit [15:0] exp_flags;
  bit [15:0] dont_care;
  // The end-of-line record may be merged with its neighbours in the line status queue
  bit merge_ok;
  // Where the specification leaves the outcome open, the other expectation the line may meet.
  // Its first beat decides which one the scoreboard follows.
  nbf_line alt;
  bit valid;
  bit check_data;
  bit [63:0] exp_data[$];
  bit [7:0] exp_user[$];
  nbf_decoded table_seen;
  shortint tau_trace[];
  int deadline;

  // Observed
  bit [63:0] seen_data[$];
  int beats_seen;
  bit eol_seen;
  bit [15:0] seen_flags;
  int mismatches;

  function new();
    for (int k = 0; k < 64; k++) coef[k] = (k % 4 == 1) ? 4096 : 0;
  endfunction

  function int num_beams();
    return 1 << beams_log2;
  endfunction

  function int lane(int b, int c);
    return b * NCH + c;
  endfunction
endclass
