# CLOCKS
# Times are in picoseconds, the unit of the ASAP7 libraries.
set fabric_period 2604.0    ;# 384 MHz
set endpoint_period 1876.0  ;# 533 MHz

# Ports named base or base[i]. A pattern such as base[*] is avoided because
# some readers fail on it when the port is a single bit.
proc ports_of {base} {
  set found [list]
  foreach port [get_ports -quiet ${base}*] {
    set name [get_full_name $port]
    if {$name eq $base || ([regexp {^(.*)\[\d+\]$} $name -> stem] && $stem eq $base)} {
      lappend found $port
    }
  }
  return $found
}

create_clock -name clk -period $fabric_period [get_ports clk_i]

# The router has no endpoint clock, the tile has one ep_clk_i and the top
# one ep_clk_i[t] a tile.
set endpoint_clocks {}
foreach port [ports_of ep_clk_i] {
  set port_name [get_full_name $port]
  if {[regexp {\[(\d+)\]} $port_name -> tile]} {
    set clock_name ep_clk_$tile
  } else {
    set clock_name ep_clk
  }
  create_clock -name $clock_name -period $endpoint_period $port
  lappend endpoint_clocks $clock_name
}

# Setup uncertainty is 30 ps of period jitter of the clock source and 20 ps
# for the on-chip variation that timing at one corner without derates leaves
# out. Jitter does not shift the edge that a hold check compares with, so
# hold keeps only the 20 ps.
set setup_uncertainty 50.0
set hold_uncertainty 20.0
set_clock_uncertainty -setup $setup_uncertainty [all_clocks]
set_clock_uncertainty -hold $hold_uncertainty [all_clocks]

# PORT DELAYS
# Share of the period used outside the block
set input_max_share 0.40
set input_min_share 0.05
set output_max_share 0.40
# The receiving block takes an input to hold for input_min_share of the
# period after the edge, which covers its hold time and the skew between the
# two clock trees. An output must give it that time, so its minimum delay is
# the negative of that share.
set output_min_share [expr {-$input_min_share}]

# Inputs whose driver is known get the share that driver takes. The router
# drives the tile's local port, its credits, the domain register and the dead
# flag straight from registers (local_ctrl_q and local_flit_q of the local
# output unit, local_credit_q of the local input unit, dr_q and
# router_dead_q of the fault manager), and the tile passes them on to the
# NIs as wires (ej_i, inj_credit_i). Their share covers the clock to output
# delay of the register and the wire from the router to the tile.
# Inside the tile the NIs take their AXI side from the clock crossing, whose
# request and response words leave the read multiplexer of a crossing FIFO
# of eight entries, and whose handshake bits come from its empty and full
# compares, a few gates after the pointer registers.
set input_max_share_of [dict create \
  local_out_i       0.10 \
  local_in_credit_i 0.10 \
  ej_i              0.10 \
  inj_credit_i      0.10 \
  dr_i              0.10 \
  local_dead_i      0.10 \
  axi_req_i         0.15 \
  axi_rsp_i         0.15]

# Endpoint-side ports are the endpoint resets and the AXI ports of the NIs
# (ini64_req_i, tgt256_rsp_i and the like). The tile has one endpoint clock.
# The top has one a tile, indexed by tile on the resets, while its AXI ports
# come in one array for each width. The entry of such a port bit is its index
# over the entry width, and the table below gives the tile of each entry under
# the default configuration.
set axi_port_pattern {^(ini|tgt)(64|128|256)_(req|rsp)_[io]$}
set group_tiles [dict create \
  ini64  {0 1 2 3} \
  ini128 {4 5 6 7 8 9 10 11} \
  ini256 {12 13 14 15} \
  tgt64  {0 3 12 15} \
  tgt128 {1 2 5 6 9 10 13 14} \
  tgt256 {4 7 8 11}]

set clock_port_names [list]
foreach port [concat [ports_of clk_i] [ports_of ep_clk_i]] {
  lappend clock_port_names [get_full_name $port]
}

proc port_base {port_name} {
  regsub {\[\d+\]$} $port_name {} base
  return $base
}

# Bits of each AXI port array, for the entry width
set axi_port_bits [dict create]
foreach port [concat [all_inputs] [all_outputs]] {
  set base [port_base [get_full_name $port]]
  if {[regexp $axi_port_pattern $base]} {
    dict incr axi_port_bits $base
  }
}

set ports_by_clock [dict create]
foreach port [concat [all_inputs] [all_outputs]] {
  set port_name [get_full_name $port]
  if {[lsearch -exact $clock_port_names $port_name] >= 0} {
    continue
  }
  set base [port_base $port_name]
  set clock_name clk
  if {[llength $endpoint_clocks] == 1 && ($base eq "ep_rst_ni" || [regexp $axi_port_pattern $base])} {
    set clock_name [lindex $endpoint_clocks 0]
  } elseif {[llength $endpoint_clocks] > 1 && $base eq "ep_rst_ni"} {
    regexp {\[(\d+)\]$} $port_name -> tile
    set clock_name ep_clk_$tile
  } elseif {[llength $endpoint_clocks] > 1 && [regexp $axi_port_pattern $base -> side width]} {
    set tiles [dict get $group_tiles $side$width]
    set entry_bits [expr {[dict get $axi_port_bits $base] / [llength $tiles]}]
    set bit 0
    regexp {\[(\d+)\]$} $port_name -> bit
    set clock_name ep_clk_[lindex $tiles [expr {$bit / $entry_bits}]]
  }
  dict lappend ports_by_clock $clock_name $port
}

dict for {clock_name ports} $ports_by_clock {
  if {[llength [get_clocks -quiet $clock_name]] == 0} {
    puts "Warning: no clock $clock_name for [llength $ports] ports such as [get_full_name [lindex $ports 0]]"
    continue
  }
  set period [get_property [get_clocks $clock_name] period]
  set inputs [list]
  set outputs [list]
  foreach port $ports {
    if {[get_property $port direction] eq "input"} {
      lappend inputs $port
    } else {
      lappend outputs $port
    }
  }
  if {[llength $inputs] > 0} {
    set_input_delay -clock $clock_name -min [expr {$input_min_share * $period}] $inputs
  }
  set inputs_by_share [dict create]
  foreach port $inputs {
    set base [port_base [get_full_name $port]]
    set share $input_max_share
    if {[dict exists $input_max_share_of $base]} {
      set share [dict get $input_max_share_of $base]
    }
    dict lappend inputs_by_share $share $port
  }
  dict for {share shared_inputs} $inputs_by_share {
    set_input_delay -clock $clock_name -max [expr {$share * $period}] $shared_inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock $clock_name -max [expr {$output_max_share * $period}] $outputs
    set_output_delay -clock $clock_name -min [expr {$output_min_share * $period}] $outputs
  }
}

# RESETS
# A reset port that feeds only its own reset synchronizer (rst_ni of the top,
# ep_rst_ni of a tile) is a false path into that synchronizer, which releases
# it on its clock. Where no synchronizer sits behind the port (rst_ni of the
# router, the mesh and the tile), the port reaches the asynchronous clears
# directly and its release is timed as an input with its port delays.
foreach {base synchronizer} {rst_ni u_rst_sync.* ep_rst_ni *u_ep_rst_sync.*} {
  set reset_ports [ports_of $base]
  set synchronizer_cells [get_cells -quiet $synchronizer]
  if {[llength $reset_ports] > 0 && [llength $synchronizer_cells] > 0} {
    set_false_path -from $reset_ports -to $synchronizer_cells
  }
}

# CLOCK CROSSINGS
# The clocks are asynchronous to each other. A path between two of them has
# no hold check, because no phase between the edges is fixed, and its setup
# check is replaced by a bound on the data path alone. By default a crossing
# path must settle within one period of the capturing clock. Besides the FIFO
# paths below, these are the handshake and reset lines into synchronizers,
# and the bound keeps the cycle counts of the Clock and width conversion
# note (Crossing latency).
set all_clock_names [list]
foreach clock [all_clocks] {
  lappend all_clock_names [get_name $clock]
}
foreach launch $all_clock_names {
  foreach capture $all_clock_names {
    if {$launch ne $capture} {
      set capture_period [get_property [get_clocks $capture] period]
      set_max_delay -ignore_clock_latency -from [get_clocks $launch] -to [get_clocks $capture] $capture_period
      set_false_path -hold -from [get_clocks $launch] -to [get_clocks $capture]
    }
  }
}

# Clock of a register, by its clock pin
proc register_clock {cell} {
  set names [list]
  foreach pin [get_pins -of_objects $cell -filter "is_register_clock"] {
    foreach clock [get_property $pin clocks] {
      lappend names [get_name $clock]
    }
  }
  if {[llength [lsort -unique $names]] != 1} {
    error "register [get_full_name $cell] has clocks <$names>, expected one"
  }
  return [lindex $names 0]
}

# Crossing FIFOs are found by their pointer synchronizers, and each is
# grouped by its source (write) and destination (read) clock.
set fifo_prefixes [dict create]
foreach cell [get_cells -quiet *g_ptr_sync*] {
  if {[regexp {^(.*)g_ptr_sync\[} [get_full_name $cell] -> prefix]} {
    dict set fifo_prefixes $prefix 1
  }
}
if {[llength $all_clock_names] > 1 && [dict size $fifo_prefixes] == 0} {
  error "no crossing FIFO found in a design with [llength $all_clock_names] clocks"
}

set fifo_storage [dict create]
set fifo_write_sync [dict create]
set fifo_read_sync [dict create]
foreach prefix [dict keys $fifo_prefixes] {
  set storage [get_cells ${prefix}storage*]
  set write_sync [get_cells ${prefix}g_ptr_sync*u_wptr_sync.meta*]
  set read_sync [get_cells ${prefix}g_ptr_sync*u_rptr_sync.meta*]
  set pair [list [register_clock [lindex $storage 0]] [register_clock [lindex $write_sync 0]]]
  dict lappend fifo_storage $pair {*}$storage
  dict lappend fifo_write_sync $pair {*}$write_sync
  dict lappend fifo_read_sync $pair {*}$read_sync
}

# A FIFO entry is offered only once the write pointer that covers it has
# passed both synchronizer flops of the destination, so the first
# destination edge that can take the entry comes more than one destination
# period after the source edge that wrote it. The read of the storage into
# the destination registers is bounded to that period.
# The gray pointers change one bit per source edge, and every bit is bounded
# to half the shorter period. The bits of one pointer then arrive within
# less than one source period of each other, so a synchronizer never takes
# a value that the pointer did not hold. The same holds for the read pointer
# on its way back.
dict for {pair storage} $fifo_storage {
  lassign $pair source destination
  set source_period [get_property [get_clocks $source] period]
  set destination_period [get_property [get_clocks $destination] period]
  set pointer_bound [expr {0.5 * min($source_period, $destination_period)}]
  set_max_delay -ignore_clock_latency -from $storage -to [get_clocks $destination] $destination_period
  set_max_delay -ignore_clock_latency -from [get_clocks $source] \
    -to [dict get $fifo_write_sync $pair] $pointer_bound
  set_max_delay -ignore_clock_latency -from [get_clocks $destination] \
    -to [dict get $fifo_read_sync $pair] $pointer_bound
}
