# Grid placement of RAM macros

# Keep every name local, because the flow sources this file inside its own
# macro placement script and reads halo_x and halo_y after it
namespace eval macro_grid {
  proc snap_up {value step} {
    return [expr {(($value + $step - 1) / $step) * $step}]
  }

  proc snap_down {value step} {
    return [expr {($value / $step) * $step}]
  }

  proc place {} {
    set block [ord::get_db_block]
    set core [$block getCoreArea]
    set dbu [$block getDbUnitsPerMicron]
    lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
    set halo_x [expr {round($halo_x * $dbu)}]
    set halo_y [expr {round($halo_y * $dbu)}]

    # Snap x to the site and M5 pitches and y to the row and M4 pitches, so the
    # macro pins on M4 sit on routing tracks
    set x_step [expr {round(0.432 * $dbu)}]
    set y_step [expr {round(2.160 * $dbu)}]

    # Order the macros tallest first, then by name
    set macros {}
    foreach inst [$block getInsts] {
      set master [$inst getMaster]
      if {[$master isBlock]} {
        lappend macros [list [$master getHeight] [$inst getName] $inst]
      }
    }
    set macros [lsort -integer -decreasing -index 0 [lsort -index 1 $macros]]
    puts "macro_grid: placing [llength $macros] macros in rows from the top of the core"

    # Fill rows from the top edge down, two halos apart
    set x_first [snap_up [expr {[$core xMin] + $halo_x}] $x_step]
    set x $x_first
    set row_top [expr {[$core yMax] - $halo_y}]
    set row_bottom $row_top
    set row_count 0
    foreach entry $macros {
      lassign $entry height name inst
      set width [[$inst getMaster] getWidth]
      if {$x != $x_first && $x + $width + $halo_x > [$core xMax]} {
        set x $x_first
        set row_top [expr {$row_bottom - 2 * $halo_y}]
        set row_bottom $row_top
        incr row_count
      }
      set y [snap_down [expr {$row_top - $height}] $y_step]
      if {$y - $halo_y < [$core yMin] || $x + $width + $halo_x > [$core xMax]} {
        error "macro_grid: $name does not fit in the core"
      }
      $inst setOrient R0
      $inst setLocation $x $y
      $inst setPlacementStatus FIRM
      set row_bottom [expr {min($row_bottom, $y)}]
      set x [snap_up [expr {$x + $width + 2 * $halo_x}] $x_step]
    }
    puts [format "macro_grid: %d rows, lowest macro edge %.2f um above the core" [expr {$row_count + 1}] \
      [expr {double($row_bottom - [$core yMin]) / $dbu}]]
  }
}

macro_grid::place
