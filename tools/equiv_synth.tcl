# =============================================================================
# equiv_synth.tcl : synthesis of one piece for an equivalence check
# =============================================================================

lassign $argv top file_list sdc out_dir threads libraries dont_use parameters boxes

# -----------------------------------------------------------------------------
# File list reader
# -----------------------------------------------------------------------------

proc read_file_list {path options_name files_name} {
  upvar $options_name options
  upvar $files_name files

  set channel [open $path r]
  set words {}
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    lappend words {*}[regexp -all -inline {\S+} $line]
  }
  close $channel

  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {[string match +incdir+* $word]} {
      foreach folder [lrange [split $word +] 2 end] {
        if {$folder ne ""} { lappend options -include $folder }
      }
    } elseif {[string match +define+* $word]} {
      foreach macro [lrange [split $word +] 2 end] {
        if {$macro ne ""} { lappend options -define $macro }
      }
    } elseif {$word eq "-f"} {
      incr index
      read_file_list [lindex $words $index] options files
    } else {
      lappend files $word
    }
  }
}

# -----------------------------------------------------------------------------
# Libraries and design
# -----------------------------------------------------------------------------

foreach library $libraries {
  read_liberty $library
}
set_dont_use -quiet $dont_use

set options {}
set files {}
read_file_list $file_list options files
foreach parameter $parameters {
  lappend options -parameter $parameter
}

# Submodules of a split piece stay instances, one box for each set of
# parameters, named as the reference names them.
foreach box $boxes {
  lappend options -blackbox $box
}
read_rtl -top $top -boxes_by_parameters {*}$options {*}$files

set_design_rules -same_polarity
set_thread_count $threads
read_sdc $sdc

# -----------------------------------------------------------------------------
# Netlist and stages
# -----------------------------------------------------------------------------

synthesize -stages $out_dir/stages
report_results > $out_dir/results.rpt
write_netlist $out_dir/$top.v
