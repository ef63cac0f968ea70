# HOLD REPAIR
# The register files of the core's own logic take their data straight from its ports, whose
# minimum delay is 20 ps against a 50 ps hold time at each macro pin. Repairing them needs more
# buffers than the resizer's default cap of a fifth of the cells, so the cap is lifted here.
rename repair_timing_helper repair_timing_helper_flow
proc repair_timing_helper {args} {
  repair_timing_helper_flow {*}$args -max_buffer_percent 100
}
