# Macro placement of the table fetch (MACRO_PLACEMENT_TCL)
#
# The eight 1P macros have every signal pin on their lower edge (Metal2), and
# their supply rails run vertically on Metal4, so they may be mirrored but not
# turned. With automatic macro placement, global routing congestion next to
# the macros reached 1.77 at a placement density of 0.40, where the cells that
# drive and tie the pins (about 200 tie-offs per boundary memory) crowd the
# lower edge of each macro.
#
# Here the macros sit in one row along the top edge of the core (R0, pins
# down) and one along the bottom edge (MX, pins up), so every pin edge faces
# the logic in the band between the rows. Each row holds two boundary
# memories (256 x 64) at its ends and two code memories (1024 x 16) in the
# middle, with a routing channel between neighbours. The core is sized in
# syn/config.mk so that the band between the code memories stays about 200 um
# high, and the I/O pins stay off the top and bottom edges.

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

set codes [list]
set bounds [list]
foreach inst [$block getInsts] {
  set master [[$inst getMaster] getName]
  if {[string match {RM_IHPSG13_1P_1024x16_*} $master]} {
    lappend codes $inst
  } elseif {[string match {RM_IHPSG13_1P_256x64_*} $master]} {
    lappend bounds $inst
  } elseif {[$inst getMaster] ne "" && [[$inst getMaster] isBlock]} {
    utl::error FLW 1 "tf_macros.tcl: unexpected macro $master"
  }
}
if {[llength $codes] != 4 || [llength $bounds] != 4} {
  utl::error FLW 1 "tf_macros.tcl: expected 4 code and 4 boundary macros, found\
    [llength $codes] and [llength $bounds]"
}

proc by_name {a b} {
  string compare [$a getName] [$b getName]
}
set codes [lsort -command by_name $codes]
set bounds [lsort -command by_name $bounds]

proc width_um {inst dbu} {
  expr {double([[$inst getMaster] getWidth]) / $dbu}
}
proc height_um {inst dbu} {
  expr {double([[$inst getMaster] getHeight]) / $dbu}
}
proc snap {value step} {
  expr {floor($value / $step + 1e-9) * $step}
}

# One row: boundary, code, code, boundary, with equal channels between them
proc place_row {insts orient top} {
  upvar dbu dbu core_lx core_lx core_ux core_ux core_ly core_ly core_uy core_uy
  upvar site_w site_w row_h row_h
  set total 0.0
  foreach inst $insts {
    set total [expr {$total + [width_um $inst $dbu]}]
  }
  set gap [expr {($core_ux - $core_lx - $total) / ([llength $insts] - 1)}]
  set x $core_lx
  foreach inst $insts {
    set w [width_um $inst $dbu]
    set h [height_um $inst $dbu]
    if {$top} {
      set y [expr {$core_ly + [snap [expr {$core_uy - $h - $core_ly}] $row_h]}]
    } else {
      set y $core_ly
    }
    set xs [expr {$core_lx + [snap [expr {$x - $core_lx}] $site_w]}]
    puts "tf_macros: [$inst getName] at $xs $y $orient"
    place_macro -macro_name [$inst getName] -location [list $xs $y] -orientation $orient
    set x [expr {$x + $w + $gap}]
  }
}

# Names sort by buffer, then beam. Top row: buffer 0, pins facing down. Bottom
# row: buffer 1, mirrored so its pins face up.
place_row [list [lindex $bounds 0] [lindex $codes 0] [lindex $codes 1] [lindex $bounds 1]] R0 1
place_row [list [lindex $bounds 2] [lindex $codes 2] [lindex $codes 3] [lindex $bounds 3]] MX 0
