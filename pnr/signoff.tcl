# =============================================================================
# signoff.tcl : routed figures of one unit at each corner
# =============================================================================

set signoff_path [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set signoff_out  [open $signoff_path w]

# cells, macros and area
set block       [ord::get_db_block]
set logic_cells 0
set macros      0
set logic_area  0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [string match TAPCELL* [$master getName]]} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  }
  incr logic_cells
  set logic_area [expr {$logic_area + [ord::dbu_to_microns [$master getWidth]] \
                                    * [ord::dbu_to_microns [$master getHeight]]}]
}
puts $signoff_out [format "cells %d" $logic_cells]
puts $signoff_out [format "macros %d" $macros]
puts $signoff_out [format "area %.1f" $logic_area]

# die, core and utilization
set die_box   [$block getDieArea]
set core_box  [$block getCoreArea]
set die_area  [expr {[ord::dbu_to_microns [$die_box dx]] * [ord::dbu_to_microns [$die_box dy]]}]
set core_area [expr {[ord::dbu_to_microns [$core_box dx]] * [ord::dbu_to_microns [$core_box dy]]}]
puts $signoff_out [format "die_width %.2f" [ord::dbu_to_microns [$die_box dx]]]
puts $signoff_out [format "die_height %.2f" [ord::dbu_to_microns [$die_box dy]]]
puts $signoff_out [format "die_area %.1f" $die_area]
puts $signoff_out [format "utilization %.1f" [expr {100.0 * $logic_area / $core_area}]]

# setup and hold slack at each corner, summed over failing endpoints
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner \
                 -group_path_count 100000 -endpoint_path_count 1 -sort_by_slack]
    set worst ""
    set total 0.0
    foreach path $paths {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
      if {$slack < 0} {
        set total [expr {$total + $slack}]
      }
    }
    if {$worst eq ""} {
      error "signoff: no $check path at corner $corner"
    }
    puts $signoff_out [format "%s_wns %s %.1f" $check $corner [expr {min($worst, 0.0)}]]
    puts $signoff_out [format "%s_tns %s %.1f" $check $corner $total]
    puts $signoff_out [format "%s_worst %s %.1f" $check $corner $worst]
  }
}

# nets with pins on several instances but no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff_out [format "unrouted %d" $unrouted]

close $signoff_out
