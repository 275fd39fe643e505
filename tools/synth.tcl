# usage: gatesyn tools/synth.tcl TOP OUT_DIR FILES.. [-Gname=value..] [-yDIR..] [-bMODULE..]
# FILES are file lists (.f) or sources; modules that they lack are taken from DIR/NAME.sv; each
# MODULE is left a black box, named by its parameters
# liberty files come in $env(SYNTH_LIBS), macros last; constraints in $env(SYNTH_SDC)

set top [lindex $argv 0]
set out [lindex $argv 1]
set lists {}
set sources {}
set params {}
set library_dirs {}
set boxes {}
foreach word [lrange $argv 2 end] {
  if {[string match "-G*" $word]} {
    lappend params [string range $word 2 end]
  } elseif {[string match "-y*" $word]} {
    lappend library_dirs [string range $word 2 end]
  } elseif {[string match "-b*" $word]} {
    lappend boxes [string range $word 2 end]
  } elseif {[string match "*.f" $word]} {
    lappend lists $word
  } else {
    lappend sources $word
  }
}

# file lists, nested ones included
set files {}
set includes {}
set defines {}
proc read_list {list} {
  global files includes defines
  set handle [open $list]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    } elseif {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      read_list $nested
    } elseif {[regexp {^\+incdir\+(.*)$} $line -> dir]} {
      lappend includes [string trimright $dir +]
    } elseif {[regexp {^\+define\+(.*)$} $line -> name]} {
      lappend defines [string trimright $name +]
    } else {
      lappend files $line
    }
  }
  close $handle
}
foreach list $lists {
  read_list $list
}
lappend files {*}$sources

file mkdir $out
set_thread_count $env(SYNTH_THREADS)
foreach lib $env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_design_rules -same_polarity
set_reset_inputs rst_ni

set options [list -top $top]
foreach dir $includes { lappend options -include $dir }
foreach name $defines { lappend options -define $name }
foreach param $params { lappend options -parameter $param }
foreach dir $library_dirs { lappend options -library_dir $dir }
foreach box $boxes { lappend options -blackbox $box }
if {$boxes ne ""} { lappend options -boxes_by_parameters }
read_rtl {*}$options {*}$files
link_design $top
read_sdc $env(SYNTH_SDC)

synthesize -stages $out/stages
write_netlist $out/$top.v

report_results
report_checks -path_count 5 > $out/paths.rpt
report_estimate -path_count 4 > $out/estimate.rpt

# the estimate counts the buffers that layout adds; the netlist alone is timed before any repair
set estimate {}
set handle [open $out/estimate.rpt]
foreach line [split [read $handle] "\n"] {
  if {[regexp {^Path from .* slack (-?[0-9.]+)$} $line -> slack]} {
    lappend estimate $slack
  }
}
close $handle
if {$estimate eq ""} {
  error "no timed path in $out/estimate.rpt"
}
puts [format "worst setup slack %.1f ps by the layout estimate, %.1f ps on the netlist before repair" \
  [tcl::mathfunc::min {*}$estimate] [worst_slack -max]]
