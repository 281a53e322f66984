// Lines seen on the link and at the processor output, and the lines the mapping expects

// A receive line as it crossed the link
typedef struct {
  bit [15:0] number;
  bit [15:0] flags;
  int beats;
  int delivered;
  longint at;
} nbf_flowpair_rx_t;

// An output line of the processor
typedef struct {
  bit kind;
  bit [15:0] number;
  int count;
  bit [15:0] up_flags;
  bit [15:0] block;
  int beats;
  int wrong_kind;
  longint at;
} nbf_flowpair_out_t;

// An output line that the receive lines call for, with the block flags the framing rules fix
typedef struct {
  bit kind;
  bit [15:0] number;
  int count;
  bit [15:0] up_flags;
  bit [15:0] block;
  bit [15:0] block_mask;
  int rx_index;
  int first_rx;
} nbf_flowpair_exp_t;
