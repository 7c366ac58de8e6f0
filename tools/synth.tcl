proc usage {message} {
  puts stderr "synth.tcl: $message"
  puts stderr "usage: gatesyn tools/synth.tcl -top NAME -f LIST -sdc FILE -out DIR -lib FILE..\
 \[-define NAME\].. \[-dont_use PATTERN\].. \[-threads N\] \[-effort LEVEL\]"
  exit 2
}

# arguments
set top ""
set lists {}
set sdc ""
set out ""
set defines {}
set libs {}
set dont_use {}
set threads 1
set effort medium
set options [dict create -top top -sdc sdc -out out -threads threads -effort effort]
set repeats [dict create -f lists -define defines -lib libs -dont_use dont_use]
for {set i 0} {$i < [llength $argv]} {incr i} {
  set word [lindex $argv $i]
  if {$i + 1 >= [llength $argv]} {
    usage "$word needs a value"
  }
  set value [lindex $argv [incr i]]
  if {[dict exists $options $word]} {
    set [dict get $options $word] $value
  } elseif {[dict exists $repeats $word]} {
    lappend [dict get $repeats $word] $value
  } else {
    usage "unknown option $word"
  }
}
foreach name {top sdc out} {
  if {[set $name] eq ""} {
    usage "-$name is required"
  }
}
if {[llength $lists] == 0 || [llength $libs] == 0} {
  usage "-f and -lib are required"
}

# file lists: sources, +incdir+, -f and -v, with $NAME from the environment
proc expand_list {path} {
  global env
  set sources {}
  set includes {}
  set library_files {}
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set words {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line {
      regsub -all {\$\{(\w+)\}} $word {$env(\1)} word
      lappend words [subst -nocommands -nobackslashes $word]
    }
  }
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {[string match +incdir+* $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne ""} {
          lappend includes $dir
        }
      }
    } elseif {$word eq "-f"} {
      lassign [expand_list [lindex $words [incr i]]] more_sources more_includes more_files
      lappend sources {*}$more_sources
      lappend includes {*}$more_includes
      lappend library_files {*}$more_files
    } elseif {$word eq "-v"} {
      lappend library_files [lindex $words [incr i]]
    } elseif {[string match -* $word] || [string match +* $word]} {
      error "$path: option $word is not handled"
    } else {
      lappend sources $word
    }
  }
  return [list $sources $includes $library_files]
}

# no report of an earlier run may survive a failed one
file mkdir $out
file delete {*}[glob -nocomplain -directory $out *.rpt]
set_thread_count $threads

# libraries, macros last
read_liberty {*}$libs
if {[llength $dont_use] > 0} {
  set_dont_use $dont_use
}

# design
set sources {}
set rtl_options [list -top $top]
foreach list $lists {
  lassign [expand_list $list] list_sources list_includes list_files
  lappend sources {*}$list_sources
  foreach dir $list_includes {
    lappend rtl_options -include $dir
  }
  foreach file $list_files {
    lappend rtl_options -library_file $file
  }
}
foreach name $defines {
  lappend rtl_options -define $name
}
set_design_rules -same_polarity
read_rtl {*}$rtl_options {*}$sources
link_design
read_sdc $sdc

synthesize -effort $effort

# reports
report_results > $out/summary.rpt
report_checks -path_count 1000 -slack_max 0 > $out/paths.rpt
report_checks -path_count 1000000 -format end > $out/endpoints.rpt
report_estimate > $out/estimate.rpt
report_cell_usage -flat > $out/cells.rpt
report_memories > $out/memories.rpt

set macros [get_cells -hierarchical -filter "is_macro == true" *]
set channel [open $out/macros.rpt w]
puts $channel "macros [llength $macros]"
foreach cell $macros {
  puts $channel "[get_full_name $cell] [get_property $cell ref_name]"
}
close $channel

write_netlist $out/$top.v
