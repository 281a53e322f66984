// Types shared by the model, the drivers and the tests

// One stream beat
typedef struct {
  bit [63:0] data;
  bit [7:0] user;
  bit last;
} nbf_flow_beat_t;

// One expected output beat and the output line it belongs to
typedef struct {
  bit [63:0] data;
  bit [7:0] user;
  bit last;
  int line;
} nbf_flow_out_t;

// One output line as the model records it
typedef struct {
  int index;
  bit kind;
  bit [15:0] number;
  bit [15:0] count;
  bit [15:0] up_flags;
  bit [15:0] flags;
  longint in_eol;
  longint out_eol;
} nbf_flow_line_rec_t;

// Committed or shadow frame settings with the FIR bank
class nbf_flow_cfg;
  int beams = 4;
  int decim = 4;
  int demod = 0;
  int iq_lines = 1;
  int packets = 0;
  int ensemble = 8;
  int wall_taps = 2;
  int wall_coef = 'h071;
  int flow_start = 0;
  int flow_length = 256;
  int range_avg = 1;
  int threshold = 0;
  int invalid_mask = 'h20DF;
  int origin = 0;
  int coef[64];

  function nbf_flow_cfg copy();
    nbf_flow_cfg c = new();
    c.beams = beams;
    c.decim = decim;
    c.demod = demod;
    c.iq_lines = iq_lines;
    c.packets = packets;
    c.ensemble = ensemble;
    c.wall_taps = wall_taps;
    c.wall_coef = wall_coef;
    c.flow_start = flow_start;
    c.flow_length = flow_length;
    c.range_avg = range_avg;
    c.threshold = threshold;
    c.invalid_mask = invalid_mask;
    c.origin = origin;
    c.coef = coef;
    return c;
  endfunction

  function int frame_size();
    return iq_lines + packets * ensemble;
  endfunction

  // Wall filter tap k, 0 at or above WALL_TAPS
  function int wall(int k);
    bit [2:0] raw = 3'(wall_coef >> (4 * k));
    if (k >= wall_taps) return 0;
    return int'($signed(raw));
  endfunction

  function int range_log2();
    case (range_avg)
      2: return 1;
      4: return 2;
      8: return 3;
      default: return 0;
    endcase
  endfunction

  function int fir(int k);
    return int'($signed(16'(coef[k])));
  endfunction

  function string describe();
    return $sformatf(
        "B=%0d D=%0d demod=%0d iq=%0d packets=%0d E=%0d taps=%0d coef=%03h start=%0d length=%0d W=%0d thr=%0d mask=%04h origin=%0d",
        beams,
        decim,
        demod,
        iq_lines,
        packets,
        ensemble,
        wall_taps,
        wall_coef,
        flow_start,
        flow_length,
        range_avg,
        threshold,
        invalid_mask,
        origin
    );
  endfunction
endclass
