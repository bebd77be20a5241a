# gatesyn tools/synth.tcl, settings from the environment (tools/tools.mk sets them)
foreach name {SYNTH_AIM SYNTH_CLOCK SYNTH_TOP SYNTH_SDC SYNTH_OUT SYNTH_THREADS SYNTH_FILES SYNTH_LIBS SYNTH_RESET SYNTH_APB_PORTS} {
  if {![info exists env($name)]} {
    error "synthesis: $name is not set"
  }
}
set top $env(SYNTH_TOP)
set out_dir $env(SYNTH_OUT)
set keep_modules [expr {[info exists env(SYNTH_KEEP)] ? $env(SYNTH_KEEP) : ""}]
set parameters [expr {[info exists env(SYNTH_PARAMS)] ? $env(SYNTH_PARAMS) : ""}]
set freeze_patterns [expr {[info exists env(SYNTH_FREEZE)] ? $env(SYNTH_FREEZE) : ""}]
set boxes [expr {[info exists env(SYNTH_BOXES)] ? $env(SYNTH_BOXES) : ""}]

file mkdir $out_dir
set_thread_count $env(SYNTH_THREADS)

# standard cells first, since the first library sets the time unit
foreach liberty $env(SYNTH_LIBS) {
  read_liberty $liberty
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Build for a share of the period (SYNTH_AIM). gatesyn spends all spare time
# on area, so a unit that meets the full period alone by a few ps misses once
# it sits in the larger die of the whole design.
set_layout_estimate -figures [list aim $env(SYNTH_AIM)]

# sources, defines and include folders from the file list and the lists it names
proc read_file_list {path sources_name options_name} {
  upvar 1 $sources_name sources $options_name options
  set list_handle [open $path]
  set words [list]
  foreach line [split [read $list_handle] "\n"] {
    set line [string trim $line]
    if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
      lappend words {*}$line
    }
  }
  close $list_handle

  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f" || $word eq "-F"} {
      incr index
      if {$index >= [llength $words]} {
        error "synthesis: $word without a file in $path"
      }
      set nested [lindex $words $index]
      if {$word eq "-F"} {
        set nested [file join [file dirname $path] $nested]
      }
      read_file_list $nested sources options
    } elseif {[string match "+define+*" $word]} {
      foreach define [lrange [split $word "+"] 2 end] {
        if {$define ne ""} {
          lappend options -define $define
        }
      }
    } elseif {[string match "+incdir+*" $word]} {
      foreach folder [lrange [split $word "+"] 2 end] {
        if {$folder ne ""} {
          lappend options -include $folder
        }
      }
    } elseif {[string match "-*" $word] || [string match "+*" $word]} {
      error "synthesis: option $word of $path is not understood"
    } else {
      lappend sources $word
    }
  }
}

set sources [list]
set read_options [list -top $top -define SYNTHESIS]
read_file_list $env(SYNTH_FILES) sources read_options
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}

# Boxed units stay instances. Their Liberty model, read with the libraries,
# times every pin as one flip-flop, which stands for the unit's own boundary
# registers.
foreach module $boxes {
  lappend read_options -blackbox $module
}

# units stay apart so that the reports can count them
set kept [list]
foreach module $keep_modules {
  if {$module ne $top && [lsearch -exact $boxes $module] < 0} {
    lappend kept $module
  }
}
# SYNTH_KEEP_APART=1 builds each kept unit once, alone, which bounds the memory of a run over many large units;
# SYNTH_APART names the kept units that are built so while the others stay in the whole
set apart [expr {[info exists env(SYNTH_APART)] ? $env(SYNTH_APART) : ""}]
if {[info exists env(SYNTH_KEEP_APART)] && $env(SYNTH_KEEP_APART) eq "1"} {
  set apart $kept
}
set apart_kept [list]
set whole_kept [list]
foreach module $kept {
  if {[lsearch -exact $apart $module] >= 0} {
    lappend apart_kept $module
  } else {
    lappend whole_kept $module
  }
}
if {[llength $apart_kept] > 0} {
  set_keep_hierarchy -ports {*}$apart_kept
}
if {[llength $whole_kept] > 0} {
  set_keep_hierarchy {*}$whole_kept
}
set_reset_inputs $env(SYNTH_RESET)
read_rtl {*}$read_options {*}$sources
read_sdc $env(SYNTH_SDC)

synthesize -removed $out_dir/removed.txt

# reports
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_checks -path_count 20 > $out_dir/paths.rpt

# Ports are split into the APB group and the rest. The reset port is left
# out: its gate on the stream outputs, PREADY and the interrupt is by design.
set apb_inputs [list]
set other_inputs [list]
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name eq $env(SYNTH_RESET) || $name eq $env(SYNTH_CLOCK)} {
    continue
  }
  regsub {\[[0-9]+\]$} $name "" bus
  set is_apb 0
  foreach pattern $env(SYNTH_APB_PORTS) {
    if {[string match $pattern $bus]} {
      set is_apb 1
    }
  }
  if {$is_apb} {
    lappend apb_inputs $port
  } else {
    lappend other_inputs $port
  }
}

set port_handle [open $out_dir/ports.rpt w]
puts $port_handle "untimed inputs: $env(SYNTH_RESET)"
puts $port_handle "apb patterns: $env(SYNTH_APB_PORTS)"
puts $port_handle "from other inputs"
close $port_handle
if {[llength $other_inputs] > 0} {
  report_checks -from $other_inputs -to [all_outputs] -path_count 100000 >> $out_dir/ports.rpt
}
set port_handle [open $out_dir/ports.rpt a]
puts $port_handle "from apb inputs"
close $port_handle
if {[llength $apb_inputs] > 0} {
  report_checks -from $apb_inputs -to [all_outputs] -path_count 100000 >> $out_dir/ports.rpt
}

# freeze copies, each with the registers that its paths reach
if {[llength $freeze_patterns] > 0} {
  set copies [list]
  foreach pattern $freeze_patterns {
    set ports [get_ports -quiet $pattern]
    if {[llength $ports] > 0} {
      lappend copies {*}$ports
    } else {
      lappend copies {*}[get_cells -hierarchical -quiet $pattern]
    }
  }
  set freeze_handle [open $out_dir/freeze.rpt w]
  puts $freeze_handle "freeze copies: [llength $copies]"
  close $freeze_handle
  foreach copy $copies {
    set freeze_handle [open $out_dir/freeze.rpt a]
    puts $freeze_handle "copy [get_full_name $copy]"
    close $freeze_handle
    report_checks -from $copy -path_count 100000000 -format end >> $out_dir/freeze.rpt
  }
}

# worst path behind each input and ahead of each output, by port, for a unit
# that stands as a box in another run
if {[info exists env(SYNTH_EDGES)] && $env(SYNTH_EDGES) eq "1"} {
  set edge_handle [open $out_dir/edges.rpt w]
  puts $edge_handle "edges of $top"
  close $edge_handle
  foreach direction {input output} {
    set buses [list]
    foreach port [expr {$direction eq "input" ? [all_inputs] : [all_outputs]}] {
      regsub {\[[0-9]+\]$} [get_full_name $port] "" bus
      if {$bus ne $env(SYNTH_CLOCK) && [lsearch -exact $buses $bus] < 0} {
        lappend buses $bus
      }
    }
    foreach bus $buses {
      set ports [get_ports -quiet "$bus $bus\[*\]"]
      set edge_handle [open $out_dir/edges.rpt a]
      puts $edge_handle "port $bus $direction"
      close $edge_handle
      if {$direction eq "input"} {
        report_checks -from $ports -path_count 1 >> $out_dir/edges.rpt
      } else {
        report_checks -to $ports -path_count 1 >> $out_dir/edges.rpt
      }
    }
  }
}

# paths into and out of each box, by port, with every register or port at their other end
set box_handle [open $out_dir/boundary.rpt w]
puts $box_handle "boxes: $boxes"
close $box_handle
foreach module $boxes {
  set instances [get_cells -hierarchical -quiet -filter "ref_name == $module"]
  if {[llength $instances] == 0} {
    error "synthesis: no instance of the box $module is left"
  }
  foreach instance $instances {
    set name [get_full_name $instance]
    set ports [list]
    foreach pin [get_pins -of_objects $instance] {
      regsub {\[[0-9]+\]$} [get_full_name $pin] "" bus
      if {[lsearch -exact $ports $bus] < 0} {
        lappend ports $bus
        set directions($bus) [get_property $pin direction]
      }
    }
    foreach bus $ports {
      if {$bus eq "$name/$env(SYNTH_CLOCK)"} {
        continue
      }
      set pins [get_pins -quiet "$bus $bus\[*\]"]
      set box_handle [open $out_dir/boundary.rpt a]
      puts $box_handle "box $module pin $bus $directions($bus)"
      puts $box_handle "worst"
      close $box_handle
      if {$directions($bus) eq "input"} {
        report_checks -to $pins -path_count 1 >> $out_dir/boundary.rpt
      } else {
        report_checks -through $pins -path_count 1 >> $out_dir/boundary.rpt
      }
      set box_handle [open $out_dir/boundary.rpt a]
      puts $box_handle "all"
      close $box_handle
      if {$directions($bus) eq "input"} {
        report_checks -to $pins -path_count 100000000 -format end >> $out_dir/boundary.rpt
      } else {
        report_checks -through $pins -path_count 100000000 -format end >> $out_dir/boundary.rpt
      }
    }
  }
}

write_netlist $out_dir/$top.v
