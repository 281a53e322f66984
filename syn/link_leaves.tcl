# Join the netlists of the top and of the leaf modules into one database
foreach lef $::env(NBF_LINK_LEFS) {
  read_lef $lef
}
foreach lib $::env(NBF_LINK_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(NBF_LINK_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(NBF_LINK_TOP)
write_db $::env(NBF_LINK_DB)
