# OWN LOGIC OF A MODULE
# The parts named in GSK_SHELL_PARTS are laid out in their own runs, so here they are cut
# out and each of their pins becomes a port of the module. A port whose net holds no cell of
# the module, as it joins two parts or a part to a port, or carries a constant, is dropped,
# so the layout holds exactly the cells that no other run holds.
set top $::env(DESIGN_NAME)

proc port_list {args} {
  set names {}
  foreach line [split [tee -q -s result.string select -list {*}$args] "\n"] {
    if {$line ne ""} {
      lappend names [lindex [split $line /] end]
    }
  }
  return $names
}

# A module named in GSK_SHELL_OPEN is dissolved into the top first, so that its own logic is
# laid out here and its parts can be cut out.
if {[info exists ::env(GSK_SHELL_OPEN)] && $::env(GSK_SHELL_OPEN) ne ""} {
  setattr -mod -set keep_hierarchy 1 *
  foreach module $::env(GSK_SHELL_OPEN) {
    setattr -mod -unset keep_hierarchy $module $module\$*
  }
  flatten $top
  setattr -mod -unset keep_hierarchy *
}

# CUT OUT THE PARTS
set parts {}
set count 0
foreach part $::env(GSK_SHELL_PARTS) {
  set found [port_list $top/t:$part $top/t:$part\$*]
  if {[llength $found] == 0} {
    error "no instance of $part in $top"
  }
  incr count [llength $found]
  lappend parts $top/t:$part $top/t:$part\$*
}
expose -evert -sep __ {*}$parts
hierarchy -top $top

# Pin names of the flow keep to letters, digits and underscores.
set ports [port_list $top/x:*]
yosys cd $top
foreach port $ports {
  set plain [regsub -all {[^A-Za-z0-9_]} $port _]
  if {$plain ne $port} {
    yosys rename $port $plain
  }
}
yosys cd ..

# FEEDTHROUGHS
# Purging merges each internal name into the port it drives or reads, and every remaining
# join of two names gets a buffer, so an output is kept when a cell of the module drives it
# or a buffer joins it to such an output, and an input when any cell reads it.
opt_clean -purge
insbuf $top
set logic [list $top/o:* %ci1 $top/c:* %i $top/t:\$_BUF_ %d %co1 $top/o:* %i]
set driven [port_list {*}$logic]
lappend driven {*}[port_list {*}$logic %co1:+\$_BUF_\[A\] $top/t:\$_BUF_ %i %co1 $top/o:* %i]
set dropped 0
foreach port [port_list $top/o:*] {
  if {[lsearch -exact $driven $port] < 0} {
    delete -port $top/$port
    incr dropped
  }
}
opt_clean -purge
insbuf $top
set loaded [port_list $top/i:* %co1 $top/c:* %i %ci1 $top/i:* %i]
foreach port [port_list $top/i:*] {
  if {[lsearch -exact $loaded $port] < 0} {
    delete -port $top/$port
    incr dropped
  }
}
opt_clean -purge
puts "shell: $count part instances cut out, $dropped ports without logic dropped"
