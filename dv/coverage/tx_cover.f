dv/formal/nbf_tx_seq_props.sv
dv/formal/nbf_tx_fetch_props.sv
dv/coverage/nbf_tx_cover.sv
dv/coverage/nbf_tx_bind.sv
