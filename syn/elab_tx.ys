# Structural checks of the transmit beamformer at product size
read_slang -f rtl/nbf_tx.f --top nbf_tx_top -D SYNTHESIS
hierarchy -check -top nbf_tx_top
proc
opt_clean
check -assert -noinit
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
