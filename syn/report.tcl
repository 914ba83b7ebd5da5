# Timing and size summary

# Named register paths of each top, one per line: top label from to
proc qph_read_paths {file top} {
  set paths {}
  set handle [open $file r]
  while {[gets $handle line] >= 0} {
    set line [string trim [regsub {#.*} $line {}]]
    if {$line eq ""} {
      continue
    }
    if {[llength $line] != 4} {
      error "$file: cannot read '$line'"
    }
    lassign $line path_top label from to
    if {$path_top eq $top} {
      lappend paths [list $label $from $to]
    }
  }
  close $handle
  return $paths
}

proc qph_path_line {kind scene label path} {
  if {$path eq ""} {
    return "$kind $scene $label none"
  }
  set slack [format %.1f [get_property $path slack]]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  return "$kind $scene $label $slack $start $end"
}

# Write the summary lines and the full path reports
proc qph_report {summary_file report_file scenes paths {extra {}}} {
  set summary [open $summary_file w]
  close [open $report_file w]
  puts $summary "top [current_design]"

  # Count logic cells and their area, leaving out physical-only cells
  set cells 0
  set area 0.0
  foreach inst [get_cells *] {
    set lib_cell [get_lib_cells -quiet -of_objects $inst]
    if {$lib_cell eq "" || $lib_cell eq "NULL"} {
      continue
    }
    set name [get_name $lib_cell]
    if {[string match FILLER* $name] || [string match DECAP* $name] || [string match TAPCELL* $name]} {
      continue
    }
    incr cells
    set area [expr {$area + [get_property $lib_cell area]}]
  }
  puts $summary "cells $cells"
  puts $summary [format "area %.1f" $area]

  foreach clock [all_clocks] {
    puts $summary [format "clock %s %.1f" [get_name $clock] [get_property $clock period]]
  }

  foreach scene $scenes {
    foreach clock [all_clocks] {
      set group [get_name $clock]
      foreach {kind delay} {setup max hold min} {
        set found [find_timing_paths -scenes $scene -path_delay $delay -path_group $group \
          -group_path_count 1]
        puts $summary [qph_path_line $kind $scene $group [lindex $found 0]]
        if {[llength $found] > 0} {
          qph_append $report_file "\n$kind, scene $scene, clock $group"
          report_checks -scenes $scene -path_delay $delay -path_group $group \
            -format full -fields {fanout input_pin} >> $report_file
        }
      }
    }

    # Recovery and removal checks at asynchronous resets
    foreach {kind delay} {recovery max removal min} {
      set found [find_timing_paths -scenes $scene -path_delay $delay -path_group asynchronous \
        -group_path_count 1]
      puts $summary [qph_path_line $kind $scene reset [lindex $found 0]]
      if {[llength $found] > 0} {
        qph_append $report_file "\n$kind, scene $scene"
        report_checks -scenes $scene -path_delay $delay -path_group asynchronous \
          -format full -fields {fanout input_pin} >> $report_file
      }
    }

    foreach path $paths {
      lassign $path label from to
      set from_cells [get_cells -quiet $from]
      set to_cells [get_cells -quiet $to]
      if {[llength $from_cells] == 0 || [llength $to_cells] == 0} {
        error "path $label: no register matches $from or $to"
      }
      set found [find_timing_paths -scenes $scene -path_delay max -from $from_cells \
        -to $to_cells -group_path_count 1]
      puts $summary [qph_path_line path $scene $label [lindex $found 0]]
      qph_append $report_file "\npath $label, scene $scene, $from to $to"
      report_checks -scenes $scene -path_delay max -from $from_cells -to $to_cells \
        -format full -fields {fanout input_pin} >> $report_file
    }
  }

  foreach line $extra {
    puts $summary $line
  }
  puts $summary "end"
  close $summary
}

proc qph_append {file text} {
  set handle [open $file a]
  puts $handle $text
  close $handle
}
