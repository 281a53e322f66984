# Structural checks of the whole design at product size
read_slang -f rtl/nbf.f --top nbf_top -D SYNTHESIS
hierarchy -check -top nbf_top
proc
opt_clean
check -assert -noinit
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
