# Synthesis of one top, with its reports

# Arguments
lassign $argv top out_dir sdc_file parameters liberty_files sources

set dont_use_cells {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# File lists are expanded here, because read_rtl takes plain files.
proc expand_sources {words} {
  set files {}
  foreach word $words {
    if {[string match *.f $word]} {
      set channel [open $word r]
      set text [read $channel]
      close $channel
      set list_words {}
      foreach line [split $text \n] {
        regsub {//.*$} $line {} line
        lappend list_words {*}$line
      }
      for {set i 0} {$i < [llength $list_words]} {incr i} {
        set item [lindex $list_words $i]
        if {$item eq "-f"} {
          incr i
          lappend files {*}[expand_sources [list [lindex $list_words $i]]]
        } else {
          lappend files $item
        }
      }
    } else {
      lappend files $word
    }
  }
  return $files
}

proc write_file {name text} {
  set channel [open $name w]
  puts $channel $text
  close $channel
}

# Libraries and design
if {[info exists env(SYNTH_THREADS)]} {
  set_thread_count $env(SYNTH_THREADS)
}
foreach liberty $liberty_files {
  read_liberty -dont_use $dont_use_cells $liberty
}
set_design_rules -same_polarity

# A larger limit builds big arrays from flops, to time a unit that the flow would refuse.
if {[info exists env(SYNTH_MEMORY_LIMIT)]} {
  set_memory_limit $env(SYNTH_MEMORY_LIMIT)
}

set read_options [list -top $top]
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
read_rtl {*}$read_options {*}[expand_sources $sources]
foreach constraints $sdc_file {
  read_sdc $constraints
}

# Inner stages guide the equivalence check of the layout's netlist.
if {[info exists env(SYNTH_STAGES)]} {
  synthesize -stages $env(SYNTH_STAGES)
} else {
  synthesize
}

# Reports
report_results > $out_dir/results.txt
report_cell_usage -flat > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 10 > $out_dir/paths.txt
report_checks -path_count 200 -format end > $out_dir/endpoints.txt
write_netlist $out_dir/netlist.v

# Summary line
# The netlist's own slack has no layout buffers on wide nets, so it reads lower than FLOW-040.
proc read_lines {name} {
  set channel [open $name r]
  set lines [split [read $channel] \n]
  close $channel
  return $lines
}

array set result {cells - registers - area - slack -}
foreach line [read_lines $out_dir/results.txt] {
  regexp {^cells (\S+)} $line -> result(cells)
  regexp {^registers (\S+)} $line -> result(registers)
  regexp {^area (\S+)} $line -> result(area)
  regexp {^worst slack (\S+)} $line -> result(slack)
}

set startpoint -
set endpoint -
foreach line [read_lines $out_dir/paths.txt] {
  if {$endpoint eq "-"} {
    regexp {^Endpoint (\S+), slack} $line -> endpoint
  }
  if {$startpoint eq "-"} {
    regexp {^Startpoint (\S+),} $line -> startpoint
  }
}

set latches [llength [all_registers -cells -level_sensitive]]
set macros 0
foreach cell [get_cells *] {
  if {[get_property $cell is_macro]} {
    incr macros
  }
}

write_file $out_dir/summary.txt [format "%s cells=%s flops=%s latches=%d macros=%d area=%s netlist_slack=%s netlist_path=%s->%s" \
  $top $result(cells) $result(registers) $latches $macros $result(area) $result(slack) $startpoint $endpoint]
