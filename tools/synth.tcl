# ARGUMENTS
# -lib, -lef, -define and -parameter name one file, macro or NAME=VALUE each and may be repeated
set settings [dict create top {} list {} sdc {} out {} threads 1 effort medium goal balanced \
  stages {}]
set libs {}
set lefs {}
set defines {}
set parameters {}

if {[llength $argv] % 2 != 0} {
  puts stderr "synth.tcl: words must come in pairs: $argv"
  exit 2
}
foreach {key value} $argv {
  switch -- $key {
    -lib {lappend libs $value}
    -lef {lappend lefs $value}
    -define {lappend defines $value}
    -parameter {lappend parameters $value}
    -top - -list - -sdc - -out - -threads - -effort - -goal - -stages {
      dict set settings [string range $key 1 end] $value
    }
    default {
      puts stderr "synth.tcl: unknown word $key"
      exit 2
    }
  }
}
foreach key {top list sdc out} {
  if {[dict get $settings $key] eq {}} {
    puts stderr "synth.tcl: -$key is missing"
    exit 2
  }
}
if {[llength $libs] == 0} {
  puts stderr "synth.tcl: no -lib given"
  exit 2
}

set top [dict get $settings top]
set out [dict get $settings out]
file mkdir $out

# LIBRARIES
# The first library sets the units, so synth.mk names the standard cells
# before the SRAM macros
foreach lib $libs {
  read_liberty $lib
}
if {[llength $lefs] > 0} {
  read_lef {*}$lefs
}

# DESIGN
set_thread_count [dict get $settings threads]

# Registers keep the polarity of the text, so equivalence checks pair them
set_design_rules -same_polarity

# A file list holds sources, +incdir+ folders and nested -F lists, with paths
# counted from the folder of the list, as Verilator reads it under -F
proc read_file_list {list_file} {
  set base [file dirname $list_file]
  set sources {}
  set includes {}
  set handle [open $list_file r]
  set text [read $handle]
  close $handle
  set words {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    lappend words {*}$line
  }
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-F"} {
      incr index
      set nested_list [file join $base [lindex $words $index]]
      lassign [read_file_list $nested_list] nested_sources nested_includes
      lappend sources {*}$nested_sources
      lappend includes {*}$nested_includes
    } elseif {[string match "+incdir+*" $word]} {
      foreach folder [lrange [split $word +] 2 end] {
        if {$folder ne {}} {
          lappend includes [file join $base $folder]
        }
      }
    } elseif {[string index $word 0] in {- +}} {
      error "synth.tcl: $list_file: option $word is not understood"
    } else {
      lappend sources [file join $base $word]
    }
  }
  return [list $sources $includes]
}

lassign [read_file_list [dict get $settings list]] sources includes

set rtl_options [list -top $top]
foreach folder [lsort -unique $includes] {
  lappend rtl_options -include $folder
}
foreach name $defines {
  lappend rtl_options -define $name
}
foreach setting $parameters {
  lappend rtl_options -parameter $setting
}
read_rtl {*}$rtl_options {*}$sources

read_sdc [dict get $settings sdc]

# The clocks as the constraints give them, before a goal of speed frees them
set handle [open $out/clocks.txt w]
foreach clock [all_clocks] {
  puts $handle "[get_name $clock] [get_property $clock period]"
}
close $handle

# BUILD
# The inner stages guide eqcheck and leave the netlist as it is
set build_options [list -effort [dict get $settings effort] -goal [dict get $settings goal]]
if {[dict get $settings stages] ne {}} {
  lappend build_options -stages [dict get $settings stages]
}
synthesize {*}$build_options

write_netlist $out/$top.v
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_estimate > $out/estimate.txt
report_checks -as_given -path_count 10 -digits 3 > $out/timing.rpt
