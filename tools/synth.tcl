# Synthesis of one top for flow.mk, given as name=value words with comma-separated lists

# words
array set word {params "" defines "" lefs "" dont_use "" keep "" threads 2 stages ""}
foreach item $argv {
  set split [string first = $item]
  if {$split < 1} {
    error "synth.tcl: '$item' is not name=value"
  }
  set word([string range $item 0 [expr {$split - 1}]]) [string range $item [expr {$split + 1}] end]
}
foreach needed {top out lists libs sdc} {
  if {![info exists word($needed)] || $word($needed) eq ""} {
    error "synth.tcl: no $needed= given"
  }
}
proc items {text} {
  return [lsearch -all -inline -not -exact [split $text ,] ""]
}

# file lists, as the simulators read them: -f, -v, +incdir+ and +define+
set sources {}
set includes {}
set list_defines {}
proc read_list {path} {
  global sources includes list_defines
  set handle [open $path r]
  set text [read $handle]
  close $handle
  set words {}
  foreach line [split $text \n] {
    set comment [string first // $line]
    if {$comment >= 0} {
      set line [string range $line 0 [expr {$comment - 1}]]
    }
    lappend words {*}$line
  }
  for {set i 0} {$i < [llength $words]} {incr i} {
    set item [lindex $words $i]
    if {$item eq "-f" || $item eq "-F"} {
      incr i
      read_list [lindex $words $i]
    } elseif {$item eq "-v"} {
      incr i
      lappend sources [lindex $words $i]
    } elseif {[string match +incdir+* $item]} {
      lappend includes {*}[items [string map {+ ,} [string range $item 8 end]]]
    } elseif {[string match +define+* $item]} {
      lappend list_defines {*}[items [string map {+ ,} [string range $item 8 end]]]
    } elseif {[string index $item 0] ni {+ -}} {
      lappend sources $item
    } else {
      error "synth.tcl: $path: '$item' is not understood"
    }
  }
}
foreach path [items $word(lists)] {
  read_list $path
}

# Unit modules stay apart so that area and paths can be told per unit. Without keep=, they are the modules that the
# top's own text instantiates.
set keep [items $word(keep)]
if {$keep eq ""} {
  foreach path $sources {
    set handle [open $path r]
    set text [read $handle]
    close $handle
    if {![regexp "(?s)\\mmodule\\s+$word(top)\\M(.*?)\\mendmodule\\M" $text -> body]} {
      continue
    }
    foreach {match name} [regexp -all -inline -line {^\s*(erf_\w+)\s*(?:#|\w+\s*\()} $body] {
      if {$name ni $keep} {
        lappend keep $name
      }
    }
  }
}

# libraries: the standard cells come first, since the first file sets the units
foreach path [items $word(libs)] {
  read_liberty $path
}
foreach path [items $word(lefs)] {
  read_lef $path
}
if {$word(dont_use) ne ""} {
  set_dont_use [split $word(dont_use) ,]
}
set_thread_count $word(threads)
if {$keep ne ""} {
  set_keep_hierarchy {*}$keep
}

# design
set options [list -top $word(top)]
foreach path $includes {
  lappend options -include $path
}
foreach name [concat $list_defines [items $word(defines)]] {
  lappend options -define $name
}
foreach value [items $word(params)] {
  lappend options -parameter $value
}
read_rtl {*}$options {*}$sources
read_sdc $word(sdc)
# stages= keeps the intermediate netlists that equivalence checking takes as hints
if {$word(stages) ne ""} {
  synthesize -stages $word(stages)
} else {
  synthesize
}

# reports
set out $word(out)
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks > $out/worst_path.txt

set units {}
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set split [string first / $name]
  if {$split > 0 && [set unit [string range $name 0 [expr {$split - 1}]]] ni $units} {
    lappend units $unit
  }
}
set handle [open $out/paths.txt w]
puts $handle "# worst endpoints of the design, then inside each unit instance"
puts $handle "=== (all)"
close $handle
report_checks -path_count 3 -format end >> $out/paths.txt
foreach unit [lsort $units] {
  set handle [open $out/paths.txt a]
  puts $handle "=== $unit"
  close $handle
  report_checks -to [get_cells $unit/*] -path_count 3 -format end >> $out/paths.txt
}

write_netlist $out/netlist.v
