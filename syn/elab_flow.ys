# Structural checks of the I/Q and color-flow processor at product size and
# at the reduced size of two beams
read_slang -f rtl/nbf_flow.f --top nbf_flow_top -D SYNTHESIS
hierarchy -check -top nbf_flow_top
proc
opt_clean
check -assert -noinit
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

design -reset
read_slang -f rtl/nbf_flow.f --top nbf_flow_top -D SYNTHESIS -G NBEAM=2
hierarchy -check -top nbf_flow_top
proc
opt_clean
check -assert -noinit
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
