# DECODER CORES
# Both core instances are the same module, which its own run synthesizes, so only their ports
# stay here, under the plain name gsk_core.
set cores [tee -q -s result.string select -list-mod {gsk_core$*}]
if { [llength $cores] == 0 } {
  error "no decoder core instance found in $::env(DESIGN_NAME)"
}
blackbox {gsk_core$*}
yosys rename [lindex $cores 0] gsk_core
chtype -set gsk_core {t:gsk_core$*}
hierarchy -top $::env(DESIGN_NAME)

# The hierarchy pass of the flow needs a size for every black box it meets.
rtlil::set_attr -mod -uint gsk_core gate_cost_equivalent 1
