// Types shared by the model, the monitor and the tests

// Everything seen at the block's ports in one cycle
typedef struct {
  bit rst_n;
  bit block_rst_n;
  bit psel;
  bit penable;
  bit pwrite;
  bit [11:0] paddr;
  bit [31:0] pwdata;
  bit [3:0] pstrb;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic arvalid;
  bit arready;
  logic [31:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arid;
  bit rvalid;
  logic rready;
  bit rlast;
  bit [1:0] rresp;
  bit [63:0] rdata;
  bit sync;
  bit inhibit;
  bit sample;
  logic [63:0] pos;
  logic [63:0] neg;
  logic [63:0] clamp;
  logic rx_trig;
  logic rx_skip;
} nbf_tx_sample_t;

// One slot record
typedef struct {
  bit [15:0] frame;
  bit [15:0] event_no;
  bit fired;
  bit rx;
  bit [7:0] flags;
  longint start;
  longint done;
  longint seq;
} nbf_tx_rec_t;

// Read-only register values and irq_o as they stand in one cycle
typedef struct {
  bit [31:0] status;
  bit [31:0] last_status;
  bit [31:0] last_event;
  bit [31:0] current;
  bit current_known;
  bit [31:0] errlog_head;
  bit [31:0] errlog_pop;
  bit [31:0] errlog_status;
  bit [31:0] irq_status;
  bit [31:0] counters[11];
  bit irq;
} nbf_tx_view_t;

// Frame settings as a test writes them
class nbf_tx_frame;
  bit [31:0] base = 32'h0001_0000;
  bit [31:0] stride = 32'h100;
  int events = 1;
  int repeats = 1;
  int t0_offset = 0;
  int dead_time = 1;
  int max_on = 2047;
  int abort_clamp = 8;
  int fallback = 4096;
  int sync_timeout = 'h10000;
  bit rx_trig_default = 1'b1;
  bit external;
  bit align;
  nbf_tx_desc descs[$];

  function bit [31:0] addr(int k);
    return base + 32'(k) * stride;
  endfunction
endclass
