# Register-file macros stand in two columns, one against the left and one
# against the right edge of the core, with their pin edge towards the core.
# A macro keeps all its pins on M4 along one long edge, so no pin edge may
# face another macro or the die edge. The macros of one instance at the top
# level (one NI) stay together in one column.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {double([$core xMin]) / $dbu}]
set core_right [expr {double([$core xMax]) / $dbu}]
set core_bottom [expr {double([$core yMin]) / $dbu}]
set core_top [expr {double([$core yMax]) / $dbu}]

# Gap between macros in a column
set macro_gap 2.0

# Pins and their M4 tracks repeat at this pitch, so a macro origin on it puts
# every pin on a track.
set track_pitch 0.048

# The pin edge sits at the same place in the M3 and M5 tracks on both sides
# (x modulo 0.144 um, where both track grids repeat): the nearest M3 track
# 9 nm outside the pin edge on the left. An M4 wire that ends on that track
# overlaps the pin by 3 nm, so its corner stays 0.04 um from the corner of a
# supply stripe in line with the pin. On the right, with the edge on the M5
# track phase of the left, the nearest M3 track was 3 nm outside the edge and
# the routes left spacing faults at nearly every pin. The right edge takes
# the M3 phase of the left instead, and its nearest M5 track lies 18 nm
# outside.
set edge_pitch 0.144
set edge_phase [dict create left 0.072 right 0.126]

# M5 straps of the platform's power grid, a VSS and a VDD strap 0.12 um wide
# with 0.072 um between them, every 5.4 um from 0.3 um past the core edge
# (strap centre). A strap pair over the pin column would block every via
# from the pins up to M5, and its vias down to the macro's own M4 supply
# stripes would sit beside the pins, so a column moves away from the core
# edge until its pin edge is clear of the straps.
set strap_first [expr {$core_left + 0.300 - 0.060}]
set strap_pitch 5.4
set strap_pair 0.312
set strap_clearance 1.5

proc strap_distance {x_low x_high strap_first strap_pitch strap_pair} {
  set k [expr {floor(($x_low - $strap_first) / $strap_pitch)}]
  set distance 1e9
  foreach step {-1 0 1 2} {
    set low [expr {$strap_first + ($k + $step) * $strap_pitch}]
    set high [expr {$low + $strap_pair}]
    if {$x_high < $low} {
      set gap [expr {$low - $x_high}]
    } elseif {$x_low > $high} {
      set gap [expr {$x_low - $high}]
    } else {
      set gap 0.0
    }
    set distance [expr {min($distance, $gap)}]
  }
  return $distance
}

# The via from a pin up to M5 has an M4 pad 46 nm wide, which reaches to
# within 13 nm of the macro's own M4 supply stripes where these lie in line
# with the pin, and the M5 pads of one pin column stack on one track. A
# strip of M5 blockage over each pin edge, from inside the macro to past the
# pin, keeps these vias off the pins, so every pin is left on M4 first.
set m5 [[[ord::get_db] getTech] findLayer M5]
set strip_inside 0.1
set strip_outside 0.3

proc block_pin_strip {block layer dbu x_low x_high y_low y_high} {
  odb::dbObstruction_create $block $layer \
    [expr {round($x_low * $dbu)}] [expr {round($y_low * $dbu)}] \
    [expr {round($x_high * $dbu)}] [expr {round($y_high * $dbu)}]
}

# MACROS BY OWNER
set groups [dict create]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} {
    continue
  }
  set name [$inst getName]
  regexp {^([^./]+)} $name -> owner
  dict lappend groups $owner $inst
}

# COLUMNS
# Largest group first, each into the column with less height so far
set sized {}
dict for {owner insts} $groups {
  lappend sized [list $owner [llength $insts]]
}
set owners {}
foreach entry [lsort -integer -decreasing -index 1 [lsort -index 0 $sized]] {
  lappend owners [lindex $entry 0]
}

set column_insts [dict create left {} right {}]
set column_height [dict create left 0.0 right 0.0]
foreach owner $owners {
  set side [expr {[dict get $column_height left] <= [dict get $column_height right] ? "left" : "right"}]
  set by_name {}
  foreach inst [dict get $groups $owner] {
    lappend by_name [list [$inst getName] $inst]
  }
  foreach entry [lsort -index 0 $by_name] {
    set inst [lindex $entry 1]
    set master [$inst getMaster]
    set height [expr {double([$master getHeight]) / $dbu}]
    dict lappend column_insts $side $inst
    dict set column_height $side [expr {[dict get $column_height $side] + $height + $macro_gap}]
  }
}

# PLACEMENT
# Pins lie on the west edge in R0, so the left column is mirrored (MY).
foreach side {left right} {
  set insts [dict get $column_insts $side]
  if {[llength $insts] == 0} {
    continue
  }
  set height [expr {[dict get $column_height $side] - $macro_gap}]
  if {$height > $core_top - $core_bottom} {
    error "macro column $side is [format %.1f $height] um high, more than the core"
  }
  set y [expr {$core_bottom + ($core_top - $core_bottom - $height) / 2.0}]
  foreach inst $insts {
    set master [$inst getMaster]
    set width [expr {double([$master getWidth]) / $dbu}]
    set macro_height [expr {double([$master getHeight]) / $dbu}]
    set y_origin [expr {ceil($y / $track_pitch) * $track_pitch}]
    set phase [dict get $edge_phase $side]
    if {$side eq "left"} {
      set edge [expr {ceil(($core_left + $width - $phase) / $edge_pitch) * $edge_pitch + $phase}]
      set x_origin [expr {$edge - $width}]
      set orientation MY
      set step $edge_pitch
    } else {
      set x_origin [expr {floor(($core_right - $width - $phase) / $edge_pitch) * $edge_pitch + $phase}]
      set orientation R0
      set step [expr {-$edge_pitch}]
    }
    for {set tries 0} {$tries < 200} {incr tries} {
      set pin_edge [expr {$side eq "left" ? $x_origin + $width : $x_origin}]
      set clearance [strap_distance [expr {$pin_edge - 0.024}] [expr {$pin_edge + 0.024}] \
        $strap_first $strap_pitch $strap_pair]
      if {$clearance >= $strap_clearance} {
        break
      }
      set x_origin [expr {$x_origin + $step}]
    }
    puts "macro [$inst getName]: $orientation at [format {%.3f %.3f} $x_origin $y_origin]"
    place_macro -macro_name [$inst getName] -location [list $x_origin $y_origin] \
      -orientation $orientation -exact
    set y_top [expr {$y_origin + $macro_height}]
    if {$side eq "left"} {
      set pin_edge [expr {$x_origin + $width}]
      block_pin_strip $block $m5 $dbu [expr {$pin_edge - $strip_inside}] \
        [expr {$pin_edge + $strip_outside}] $y_origin $y_top
    } else {
      block_pin_strip $block $m5 $dbu [expr {$x_origin - $strip_outside}] \
        [expr {$x_origin + $strip_inside}] $y_origin $y_top
    }
    set y [expr {$y_origin + $macro_height + $macro_gap}]
  }
}
