# Synthesis of one top at the slow corner, with the worst path of each clock.
set top $env(SYNTH_TOP)
set filelist $env(SYNTH_FILELIST)
set out_dir $env(SYNTH_OUT)

# FILE LIST
# Paths count from the folder make runs in. Nested lists, include folders and
# defines are taken, any other option is refused. A nested list whose first
# line is "// simulation only" holds models of macros, which synthesis takes
# from their libraries, and is skipped.
proc simulation_only {path} {
  set channel [open $path r]
  set first [gets $channel]
  close $channel
  return [regexp {^//\s*simulation only} $first]
}

proc read_filelist {path} {
  set sources {}
  set channel [open $path r]
  set text [read $channel]
  close $channel
  regsub -all {//[^\n]*} $text {} text
  set words [regexp -all -inline {\S+} $text]
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f"} {
      incr i
      set nested [lindex $words $i]
      if {![simulation_only $nested]} {
        lappend sources {*}[read_filelist $nested]
      }
    } elseif {[string match +incdir+* $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne ""} {
          read_rtl -include $dir
        }
      }
    } elseif {[string match +define+* $word]} {
      foreach definition [lrange [split $word +] 2 end] {
        if {$definition ne ""} {
          read_rtl -define $definition
        }
      }
    } elseif {[string match -* $word] || [string match +* $word]} {
      error "file list $path: unsupported word $word"
    } else {
      lappend sources $word
    }
  }
  return $sources
}

# READ
set_thread_count $env(SYNTH_THREADS)

# Registers keep the polarity of the source, so the equivalence check can
# pair them with the RTL.
set_design_rules -same_polarity

foreach lib $env(SYNTH_LIBS) {
  read_liberty -dont_use $env(SYNTH_DONT_USE) $lib
}
# SYNTH_PARAMS, when set, holds NAME=VALUE words for parameters of the top
if {[info exists env(SYNTH_PARAMS)]} {
  foreach parameter $env(SYNTH_PARAMS) {
    read_rtl -parameter $parameter
  }
}
read_rtl -top $top -blackbox $env(SYNTH_CLOCK_GATE) {*}[read_filelist $filelist]
# SYNTH_KEEP, when set, names modules that are built apart with their ports
if {[info exists env(SYNTH_KEEP)] && $env(SYNTH_KEEP) ne ""} {
  set_keep_hierarchy -ports {*}$env(SYNTH_KEEP)
}
set_reset_inputs $env(SYNTH_RESETS)
read_sdc $env(SYNTH_SDC)

# BUILD
# SYNTH_STAGES, when set, names a folder for the inner stages that guide the
# equivalence check of the layout.
set stage_options {}
if {[info exists env(SYNTH_STAGES)] && $env(SYNTH_STAGES) ne ""} {
  set stage_options [list -stages $env(SYNTH_STAGES)]
}
synthesize -effort medium {*}$stage_options
file mkdir $out_dir
write_netlist $out_dir/$top.v

# REPORTS
# The report script reads the lines marked TIMING and SUMMARY from the log.
foreach clock [all_clocks] {
  puts "TIMING clock [get_name $clock]"
  report_checks -to $clock -format full -digits 1
  puts "TIMING end"
}
puts "SUMMARY worst_slack [worst_slack]"
puts "SUMMARY total_negative_slack [total_negative_slack]"
report_cell_usage
