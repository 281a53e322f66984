# Size and timing of the synthesized Nagoya-BF netlist
set results $::env(NBF_SYN_RESULTS)
set summary_file $::env(NBF_SYN_SUMMARY)
set report_root [file rootname $summary_file]
set path_count 10

# Progress lines in the log, because the product size takes hours here
proc step {name} {
  utl::report "sta: [clock format [clock seconds] -format %H:%M:%S] $name"
}

# Libraries and netlist
define_corners slow fast
foreach lib $::env(NBF_SYN_SLOW_LIBS) {
  read_liberty -corner slow $lib
}
foreach lib $::env(NBF_SYN_FAST_LIBS) {
  read_liberty -corner fast $lib
}
step "reading the netlist"
read_db $results/1_synth.odb
read_sdc $results/1_synth.sdc

# Cell count and area
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]

proc cell_totals {block dbu} {
  set totals [dict create std_count 0 std_area 0.0 macro_count 0 macro_area 0.0 \
    buffer_count 0]
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
    if {[$master isBlock]} {
      dict incr totals macro_count
      dict set totals macro_area [expr {[dict get $totals macro_area] + $area}]
    } else {
      dict incr totals std_count
      dict set totals std_area [expr {[dict get $totals std_area] + $area}]
      if {[string match sg13g2_buf_* [$master getName]]} {
        dict incr totals buffer_count
      }
    }
  }
  return $totals
}

set synthesized [cell_totals $block $dbu]

# Registers per unit, from the instance names that synthesis keeps
set unit_registers [dict create]
foreach inst [$block getInsts] {
  if {[string match sg13g2_*df* [[$inst getMaster] getName]]} {
    set unit [lindex [split [$inst getName] .] 0]
    if {![string match u_* $unit]} {
      set unit nbf_top
    }
    dict incr unit_registers $unit
  }
}

# Slack as synthesized
set raw_wns [worst_slack -max -corner slow]
set raw_tns [total_negative_slack -max -corner slow]

# Fanout repair
# The reset and phase nets drive thousands of pins straight from a flop, and
# abc leaves a buffer after most gates. We remove those buffers and build
# fanout trees before timing, as the flow does around placement, so the slack
# shows the logic rather than the fanout.
step "removing buffers"
remove_buffers
step "repairing fanout"
repair_design -pre_placement
step "timing"
set repaired [cell_totals $block $dbu]

# Logic depth
# We count the cells after the launch point, leaving out buffers, so a
# register-to-register path through one inverter has depth 1.
proc logic_depth {path_end} {
  set points [get_property $path_end points]
  set start_pin [get_property [lindex $points 0] pin]
  set launch ""
  if {![get_property $start_pin is_port]} {
    set launch [get_full_name [get_cells -of_objects $start_pin]]
  }
  set depth 0
  foreach point $points {
    set pin [get_property $point pin]
    if {[get_property $pin is_port] || [get_property $pin direction] ne "output"} {
      continue
    }
    set cell [get_cells -of_objects $pin]
    if {[get_full_name $cell] ne $launch
        && ![string match sg13g2_buf_* [get_property $cell ref_name]]} {
      incr depth
    }
  }
  return $depth
}

# Register behind an endpoint with its pin, cell suffix and indices removed,
# so every bit and every channel or lane copy falls into one group
proc register_name {pin} {
  set name [get_full_name $pin]
  regsub {/[^/]+$} $name {} name
  regsub {\$_[A-Z0-9_]+_$} $name {} name
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return $name
}

proc path_fields {path_end} {
  return [list \
    [get_property $path_end slack] \
    [logic_depth $path_end] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}

# Setup at the slow corner
# Path ends from one search are freed by the next, so each list is read out
# before the next find_timing_paths.
set setup_wns [worst_slack -max -corner slow]
set setup_tns [total_negative_slack -max -corner slow]

set setup_paths {}
foreach path_end [find_timing_paths -path_delay max -corner slow -sort_by_slack \
                    -group_path_count 1000000] {
  lappend setup_paths [list [get_property $path_end slack] $path_end]
}
set setup_failing 0
set worst_paths {}
set group_order {}
set group_count [dict create]
set group_path [dict create]
foreach entry [lsort -real -index 0 $setup_paths] {
  lassign $entry slack path_end
  if {$slack < 0} {
    incr setup_failing
  }
  if {[llength $worst_paths] < $path_count} {
    lappend worst_paths [path_fields $path_end]
  }
  set key [register_name [get_property $path_end endpoint]]
  if {[dict exists $group_count $key]} {
    dict incr group_count $key
  } else {
    dict set group_count $key 1
    if {[llength $group_order] < $path_count} {
      lappend group_order $key
      dict set group_path $key [path_fields $path_end]
    }
  }
}

step "hold"
# Hold at the fast corner
set hold_wns [worst_slack -min -corner fast]
set hold_tns [total_negative_slack -min -corner fast]
set hold_failing [llength [find_timing_paths -path_delay min -corner fast \
                             -group_path_count 1000000 -slack_max 0]]

# Summary
proc row {label value} {
  return [format "%-40s %s" $label $value]
}

set lines {}
lappend lines "Nagoya-BF synthesis, $::env(NBF_SYN_CONFIG)"
lappend lines ""
lappend lines [row "Synthesis run time" "$::env(NBF_SYN_SECONDS) s"]
lappend lines [row "Standard cells" [dict get $synthesized std_count]]
lappend lines [row "  of which buffers" [dict get $synthesized buffer_count]]
lappend lines [row "SRAM macros" [dict get $synthesized macro_count]]
lappend lines [row "Standard cell area" \
  [format "%.0f um2" [dict get $synthesized std_area]]]
lappend lines [row "SRAM macro area" \
  [format "%.0f um2" [dict get $synthesized macro_area]]]
lappend lines [row "Standard cells after fanout repair" [dict get $repaired std_count]]
lappend lines [row "Standard cell area after fanout repair" \
  [format "%.0f um2" [dict get $repaired std_area]]]
lappend lines ""
lappend lines [row "Setup WNS as synthesized, slow" [format "%.3f ns" $raw_wns]]
lappend lines [row "Setup TNS as synthesized, slow" [format "%.3f ns" $raw_tns]]
lappend lines [row "Setup WNS, slow 1p08V 125C" [format "%.3f ns" $setup_wns]]
lappend lines [row "Setup TNS, slow 1p08V 125C" [format "%.3f ns" $setup_tns]]
lappend lines [row "Failing setup endpoints" $setup_failing]
lappend lines [row "Hold WNS, fast 1p32V" [format "%.3f ns" $hold_wns]]
lappend lines [row "Hold TNS, fast 1p32V" [format "%.3f ns" $hold_tns]]
lappend lines [row "Failing hold endpoints" $hold_failing]
lappend lines ""
lappend lines "Registers per unit"
foreach {unit count} [lsort -stride 2 -index 1 -integer -decreasing $unit_registers] {
  lappend lines [format "%8d  %s" $count $unit]
}
lappend lines ""
lappend lines "Worst setup paths at the slow corner, one per endpoint"
lappend lines [format "%8s %5s  %s" "slack" "depth" "start -> end"]
foreach fields $worst_paths {
  lassign $fields slack depth start end
  lappend lines [format "%8.3f %5d  %s -> %s" $slack $depth $start $end]
}
lappend lines ""
lappend lines "Worst setup path per register group"
lappend lines [format "%8s %5s %6s  %s" "slack" "depth" "ends" "start -> end"]
foreach key $group_order {
  lassign [dict get $group_path $key] slack depth start end
  lappend lines [format "%8.3f %5d %6d  %s -> %s" \
    $slack $depth [dict get $group_count $key] $start $end]
}

set summary [open $summary_file w]
puts $summary [join $lines "\n"]
close $summary

step "path reports"
# Full path reports
report_checks -path_delay max -corner slow -group_path_count $path_count \
  -fields {fanout cap slew} -digits 3 > ${report_root}_setup.rpt
report_checks -path_delay min -corner fast -group_path_count $path_count \
  -digits 3 > ${report_root}_hold.rpt
