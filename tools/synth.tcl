# ============================================================================
# synth.tcl : gatesyn synthesis and timing at one corner
# ============================================================================

# Run by synth.sh. The inputs come from the SYN_* variables that the Makefile
# passes in the environment. A run that cannot produce every number of its
# summary exits 1.

proc fail {text} {
  puts stderr "synth: $text"
  exit 1
}

# A setting without a default must be given
proc setting {name args} {
  if {[info exists ::env($name)] && [string trim $::env($name)] ne ""} {
    return [string trim $::env($name)]
  }
  if {[llength $args] == 0} {
    fail "$name is not set"
  }
  return [lindex $args 0]
}

# ----------------------------------------------------------------------------
# File lists
# ----------------------------------------------------------------------------

# Takes +incdir+, -f and file names. Any other word stops the run.
proc read_file_list {path} {
  global rtl_files rtl_incdirs
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    regsub {//.*$} $line "" line
    regsub {#.*$} $line "" line
    set words [regexp -all -inline {\S+} $line]
    for {set index 0} {$index < [llength $words]} {incr index} {
      set word [lindex $words $index]
      if {[string match "+incdir+*" $word]} {
        foreach folder [split [string range $word 8 end] "+"] {
          if {$folder ne ""} {
            lappend rtl_incdirs $folder
          }
        }
      } elseif {$word eq "-f"} {
        incr index
        read_file_list [lindex $words $index]
      } elseif {[regexp {\.s?v$} $word]} {
        lappend rtl_files $word
      } else {
        fail "$path: cannot read the word '$word'"
      }
    }
  }
}

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------

set top [setting SYN_TOP]
set out [setting SYN_OUT]
set sdc [setting SYN_SDC]
set libs [setting SYN_LIBS]
set lefs [setting SYN_LEFS]
set dont_use [setting SYN_DONT_USE]
set effort [setting SYN_EFFORT medium]
set threads [setting SYN_THREADS 1]
set memory_bits [setting SYN_MEMORY_MAX_BITS 4096]
set stages [setting SYN_STAGES {}]

set rtl_files {}
set rtl_incdirs [setting SYN_INCDIRS {}]
set rtl_libdirs [setting SYN_LIBDIRS {}]
set file_list [setting SYN_FILELIST {}]
if {$file_list ne ""} {
  read_file_list $file_list
}
lappend rtl_files {*}[setting SYN_SOURCES {}]
if {[llength $rtl_files] == 0} {
  fail "no source files for $top"
}

file mkdir $out

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------

# The first Liberty file sets the units, so the macros come last.
foreach lib $libs {
  read_liberty $lib
}
set_dont_use $dont_use

read_lef -tech [lindex $lefs 0]
foreach lef [lrange $lefs 1 end] {
  read_lef $lef
}

# ----------------------------------------------------------------------------
# Design and constraints
# ----------------------------------------------------------------------------

set read_words [list -top $top -define SYNTHESIS]
foreach folder $rtl_incdirs {
  lappend read_words -include $folder
}
foreach folder $rtl_libdirs {
  lappend read_words -library_dir $folder
}
read_rtl {*}$read_words {*}$rtl_files
set_memory_limit $memory_bits

read_sdc $sdc

set_thread_count $threads

# The inner stages guide the equivalence check and leave the netlist as it is
set build_words [list -effort $effort]
if {$stages ne ""} {
  file mkdir $stages
  lappend build_words -stages $stages
}
synthesize {*}$build_words

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------

report_results > $out/results.txt
report_estimate -path_count 1 > $out/estimate.txt
report_checks -path_count 5 > $out/paths.txt
report_checks -format end -path_count 50 > $out/endpoints.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
write_netlist $out/$top.v

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

proc file_text {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

set results [file_text $out/results.txt]
foreach key {cells registers area} {
  if {![regexp -line "^$key (\\S+)" $results -> value]} {
    fail "results.txt has no line '$key'"
  }
  set summary($key) $value
}
set summary(macros) [llength [get_cells -quiet -filter {is_macro == true} *]]

# Slack of the netlist under ideal clocks, before any repair
if {![regexp -line {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$} \
    [file_text $out/endpoints.txt] -> netlist_to netlist_slack netlist_from]} {
  fail "endpoints.txt holds no timed endpoint"
}

set channel [open $out/summary.txt w]
foreach {key value} [list \
    top            $top \
    cells          $summary(cells) \
    registers      $summary(registers) \
    macros         $summary(macros) \
    area_um2       $summary(area) \
    netlist_slack  $netlist_slack \
    netlist_from   $netlist_from \
    netlist_to     $netlist_to] {
  puts $channel [format "%-16s %s" $key $value]
}
close $channel
puts [file_text $out/summary.txt]
