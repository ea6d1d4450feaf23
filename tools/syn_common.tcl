# ============================================================================
# syn_common.tcl : file list and report helpers of the synthesis scripts
# ============================================================================

# Words of a .f file list, with nested -f lists expanded
proc syn_list_files {list_file} {
  set files {}
  set handle [open $list_file]
  set words [regsub -all -line {//.*$|#.*$} [read $handle] ""]
  close $handle
  set words [split [string trim $words] " \t\n"]
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq ""} {
      continue
    }
    if {$word eq "-f" || $word eq "-F"} {
      incr index
      lappend files {*}[syn_list_files [lindex $words $index]]
    } else {
      lappend files $word
    }
  }
  return $files
}

# Source files of all lists, each once, in list order
proc syn_source_files {lists extra} {
  set files {}
  foreach list_file $lists {
    foreach file [syn_list_files $list_file] {
      if {[lsearch -exact $files $file] < 0} {
        lappend files $file
      }
    }
  }
  foreach file $extra {
    if {[lsearch -exact $files $file] < 0} {
      lappend files $file
    }
  }
  return $files
}

proc syn_read {path} {
  set handle [open $path]
  set text [read $handle]
  close $handle
  return $text
}

# Cell count of a report_cell_usage report
proc syn_cell_count {report} {
  if {![regexp -line {^\s*([0-9]+)\s+[0-9.]+\s+cells$} [syn_read $report] -> count]} {
    return -1
  }
  return $count
}
