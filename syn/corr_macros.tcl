# Macro placement of the flow autocorrelator (MACRO_PLACEMENT_TCL)
#
# The four 512 x 64 macros of one beam have every signal pin on their lower
# edge (Metal2) and vertical supply rails on Metal4, like those of the table
# fetch, so they may be mirrored but not turned. Two sit along the top edge of
# the core (R0, pins down) and two along the bottom edge (MX, pins up), so
# every pin edge faces the logic in the band between the rows. The core is
# sized in syn/config.mk, and the I/O pins stay off the top and bottom edges.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
set core_uy [expr {double([$core yMax]) / $dbu}]

# Placement grid: site width and row height of the platform
set site_w 0.48
set row_h 3.78

set macros [list]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  if {![string match {RM_IHPSG13_1P_512x64_*} [$master getName]]} {
    utl::error FLW 1 "corr_macros.tcl: unexpected macro [$master getName]"
  }
  lappend macros $inst
}
if {[llength $macros] != 4} {
  utl::error FLW 1 "corr_macros.tcl: expected 4 macros, found [llength $macros]"
}

proc by_name {a b} {
  string compare [$a getName] [$b getName]
}
set macros [lsort -command by_name $macros]

proc snap {value step} {
  expr {floor($value / $step + 1e-9) * $step}
}

# One row of two macros, one at each end of the core
proc place_row {insts orient top} {
  upvar dbu dbu core_lx core_lx core_ux core_ux core_ly core_ly core_uy core_uy
  upvar site_w site_w row_h row_h
  foreach inst $insts side {left right} {
    set w [expr {double([[$inst getMaster] getWidth]) / $dbu}]
    set h [expr {double([[$inst getMaster] getHeight]) / $dbu}]
    if {$side eq "left"} {
      set x $core_lx
    } else {
      set x [expr {$core_lx + [snap [expr {$core_ux - $w - $core_lx}] $site_w]}]
    }
    if {$top} {
      set y [expr {$core_ly + [snap [expr {$core_uy - $h - $core_ly}] $row_h]}]
    } else {
      set y $core_ly
    }
    puts "corr_macros: [$inst getName] at $x $y $orient"
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orient
  }
}

# Names sort by macro: the sample history and the first sums macro on top,
# the other two sums macros mirrored at the bottom
place_row [lrange $macros 0 1] R0 1
place_row [lrange $macros 2 3] MX 0
