yosys -import

set top $::env(GSK_TOP)
set slang_args [list -f $::env(GSK_FLIST) --top $top]
if {$::env(GSK_DEFINE) ne ""} {
  lappend slang_args -D $::env(GSK_DEFINE)
}

read_slang {*}$slang_args
hierarchy -check -top $top
yosys proc

# LATCHES
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# UNDRIVEN, MULTIPLY DRIVEN AND LOOPS
flatten
opt_clean
check -assert

# PORT DISCIPLINE
# Every output must leave a flop through wiring only, and no input may reach an output
# within a cycle. Paths are traced over the flattened netlist at the width of a wire and
# stop only at flops, so an asynchronous memory read counts as logic. rst_ni and clk_i are
# traced like every other input, and reach an output only through the pins of a flop.
set flops {$dff $dffe $adff $adffe $aldff $aldffe $sdff $sdffe $sdffce $dffsr $dffsre $ff}
set stop [join $flops ,]
memory_nordff
splitnets -driver

proc selected {args} {
  set names {}
  foreach line [split [tee -q -s result.string select -list {*}$args] "\n"] {
    if {$line ne ""} {
      lappend names [lindex [split $line /] end]
    }
  }
  return [lsort $names]
}

set offences {}

foreach port [selected i:* %co*:-$stop o:* %i] {
  set inputs [selected o:$port %ci*:-$stop i:* %i]
  lappend offences "$port is reached from [join $inputs {, }] without a flop"
}

set logic [list o:* %ci*:-$stop c:* %i]
foreach type $flops {
  lappend logic t:$type %d
}
foreach port [selected {*}$logic %co*:-$stop o:* %i] {
  lappend offences "$port is driven through logic, not by a flop"
}

if {[llength $offences] > 0} {
  foreach offence $offences {
    puts "elab: $offence"
  }
  error "[llength $offences] port offences in $top"
}
