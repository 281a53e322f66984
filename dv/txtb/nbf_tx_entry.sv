// One taken entry of the descriptor buffer in the model
class nbf_tx_entry;
  longint seq;
  bit [31:0] addr;
  longint started;
  bit arrived;
  longint rlast_at;
  bit drained;
  nbf_tx_desc_info info;
endclass
