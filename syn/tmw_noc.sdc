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

if {[llength $endpoint_clocks] > 0} {
  set groups [list -group [get_clocks clk]]
  foreach clock_name $endpoint_clocks {
    lappend groups -group [get_clocks $clock_name]
  }
  set_clock_groups -asynchronous {*}$groups
}

# PORT DELAYS
# Share of the period used outside the block
set input_max_share 0.40
set input_min_share 0.05
set output_max_share 0.40
set output_min_share 0.05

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

# EXCEPTIONS
# Resets are asserted asynchronously and released through the reset
# synchronizers, so the raw reset ports carry no timed path.
set reset_ports [concat [ports_of rst_ni] [ports_of ep_rst_ni]]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
