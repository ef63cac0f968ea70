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
