# =============================================================================
# synth_read.tcl : file lists, libraries and sources of a synthesis run
# =============================================================================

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
# Libraries and sources
# -----------------------------------------------------------------------------

# Reads the libraries, and returns the source options and files of the file
# list with the parameters added as options.
proc read_inputs {libraries dont_use file_list parameters} {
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
  return [list $options $files]
}
