set report [open $::env(REPORTS_DIR)/6_gsk_signoff.rpt w]

# CLOCKS
foreach clock [all_clocks] {
  set sources {}
  foreach source [get_property $clock sources] {
    lappend sources [get_full_name $source]
  }
  set period [get_property $clock period]
  puts $report [format "clock %s %.2f %s" [get_property $clock name] $period $sources]
}

# PORT DELAYS
# OpenSTA has no query for the delays on a port, and check_setup accepts a port with
# either one of min and max, so the constraints are written out and read back. A port
# needs a clocked delay for each edge at both min and max.
set constraints $::env(REPORTS_DIR)/6_gsk_signoff.sdc
write_sdc -no_timestamp $constraints
set delays [dict create]
set file [open $constraints]
foreach line [split [read $file] "\n"] {
  if {![regexp {^set_(?:input|output)_delay .* -clock .*\[get_ports \{([^\}]+)\}\]$} $line -> port]} {
    continue
  }
  set edges {rise fall}
  regexp { -(rise|fall) } $line -> edges
  set limits {min max}
  regexp { -(min|max) } $line -> limits
  foreach edge $edges {
    foreach limit $limits {
      dict set delays $port "$edge $limit" 1
    }
  }
}
close $file
file delete $constraints
set ports [concat [all_inputs -no_clocks] [all_outputs]]
set incomplete 0
foreach port $ports {
  set name [get_full_name $port]
  if {![dict exists $delays $name] || [dict size [dict get $delays $name]] != 4} {
    puts "port $name lacks a clocked min or max delay"
    incr incomplete
  }
}
puts $report "ports [llength $ports] $incomplete"

# UNCLOCKED AND UNCONSTRAINED
# A count that check_setup prints in a form not matched here is written as unread.
foreach {name flag} {unclocked -no_clock unconstrained -unconstrained_endpoints loops -loops} {
  with_output_to_variable text [list check_setup -verbose $flag]
  puts -nonewline $text
  set count 0
  if {[string trim $text] ne "" && ![regexp {There (?:is|are) (\d+) } $text -> count]} {
    set count unread
  }
  puts $report "check $name $count"
}

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    set slack [sta::worst_slack -corner $corner -$check]
    puts $report [format "slack %s %s %.2f" $corner $check $slack]
  }
}

# RECOVERY AND REMOVAL
# The slack above includes the checks at the clear pins of flops, which are also given
# apart here. A unit without clear pins reports them as unused. A unit whose clear pins
# have no timed path reports none, and the check fails it.
set clear_pins [all_registers -async_pins]
foreach corner $::env(CORNERS) {
  foreach {check name} {max recovery min removal} {
    if {[llength $clear_pins] == 0} {
      puts $report "$name $corner unused"
      continue
    }
    set paths [find_timing_paths -to $clear_pins -path_delay $check -corner $corner]
    if {[llength $paths] == 0} {
      puts $report "$name $corner none"
    } else {
      puts $report [format "%s %s %.2f" $name $corner [get_property [lindex $paths 0] slack]]
    }
  }
}

# CLOCK TREE
# Shortest and longest insertion delay per corner, from the rising edge, which is reported first.
foreach corner $::env(CORNERS) {
  with_output_to_variable tree [list report_clock_latency -clocks clk -scenes $corner]
  foreach line [split $tree "\n"] {
    if {[regexp {^\s*([-0-9.]+)\s+([-0-9.]+) latency$} $line -> shortest longest]} {
      puts $report [format "latency %s %.2f %.2f" $corner $shortest $longest]
      break
    }
  }
}

# ROUTER DRC
# Detailed routing leaves its last violations as markers in the layout, so they are
# counted from the final database. No marker category means it never finished.
set markers [[ord::get_db_block] findMarkerCategory DRC]
puts $report "drc [expr {$markers eq "NULL" ? "none" : [$markers getMarkerCount]}]"

# UNROUTED NETS
# A net with two or more pins and no wire is open. Clock nets are typed CLOCK after
# the tree is built, so only supply nets are left out.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"
close $report
