# Gresik-SCL

Gresik-SCL is a 5G NR polar codec block in SystemVerilog. It decodes PDCCH
candidates with a CRC-aided successive-cancellation list decoder (list size up
to 8) with blind candidate search and early termination, and it encodes uplink
control information with a polar encoder and rate matcher. Polar coding, rate
matching and CRCs follow TS 38.212 as py3gpp implements them.

```
              AXI4-Lite                              AXI4 manager (128-bit)
                 |                                        |
   +-------------v-------------+   descriptors   +--------v--------+
   | host interface, rings,    |<--------------->| DMA engine      |
   | job tracker, error log    |   records       +--------^--------+
   +------+--------------^-----+                          | payloads
          | jobs         | candidate records, job done    |
   +------v--------------+-----+  encode jobs    +--------+--------+
   | blind-search scheduler    |---------------->| encoder and     |--> m_axis_cw
   | recovery controller       |                 | rate matcher    |
   +--+--------+---------+-----+                 +-----------------+
      | plan   | recover | tasks, cancels, results
   +--v----+ +-v-------+ |     +-----------------------------------+
   |planner| |  rate   | +---->| decoder core (x2 large, x1 small) |
   |       | |recovery |------>|  SCL datapath, sequencer          |
   +-------+ +-^-------+ LLRs  |  path manager, bank tables        |
      plans    |               |  CRC check and selection          |
       --------+-------------->+-----------------------------------+
   +-----------+---------------+
s_axis_llr --> LLR ingest and candidate buffer (SECDED, scrubber)
   +---------------------------+
```

## Features

- Two builds from one configuration struct (`gsk_pkg::gsk_cfg_t`):

  | build | L | cores | elements per path | N_MAX | candidate buffer |
  |---|---|---|---|---|---|
  | large (default) | 8 | 2 | 64 | 1,024 | 2,048 words |
  | small (`GSK_BUILD_SMALL`) | 4 | 1 | 16 | 512 | 512 words |

- AXI4-Lite registers, two job rings (urgent and normal) with completion rings
  and one level interrupt each, descriptor validation with error records,
  and an 8-entry error log of bus, stream, memory and watchdog errors. Each
  ring has its own dispatch stage, so a job waiting for the scheduler or the
  encoder never holds the other ring.
- AXI4 128-bit manager with 8 reads outstanding and bursts that never cross 4 KiB.
- AXI4-Stream LLR input with CORESET regions (1 to 3 symbols, interleaved or
  not), occasion tags, SECDED candidate buffer with background scrubbing
  (passes counted in `CNT_SCRUB_PASSES`) and error injection at any bit of the
  code word.
- Occasion release across both rings: a ring mask per region, a closing job
  per ring of the mask (which may carry no candidate), overlapping regions
  refused, occasion counters that survive the engine soft reset, and a FORCE
  that names the occasion it releases. Jobs posted in the order of their
  occasions' last CCEs on the stream never wait on each other.
- Blind search over candidates and payload sizes, shared rate recovery and
  planning, least-loaded dispatch to the cores, withdrawal after a detection.
- Min-sum SCL with rate-0, repetition, rate-1 and SPC nodes, lock-step
  copy-on-write stage banks, pipelined 2L-to-L selection, CRC bits checked
  against their expected values with RNTI masks, and an early-termination
  limit that scales with the sum of the candidate's recovered LLR magnitudes
  and rises along the decode (`BASE_FACTOR`, `SLOPE_FACTOR`), with a CRC gate
  on the same scale beside it (`GATE_FACTOR`) on the CRC bits before the
  last payload bit, one setting for every level, code length and payload
  size.
- Polar encoder and rate matcher: CRC6 or CRC11 with parity-check bits and
  optional coded-bit interleaving for uplink control, CRC24C with RNTI
  scrambling and input interleaving for downlink loopback, N from 32 to N_MAX,
  E up to 8,192, and a 64-bit codeword stream whose open packet is closed
  with an abort flag on a ring abort or an engine reset.

The interface is specified in `doc/interface.rst`, the arithmetic and
microarchitecture in `doc/architecture.rst`, the test plan in
`doc/test_plan.rst` and the design review in `doc/design_review.rst`. Software
sees the block through `sw/include/gsk_regs.h`. The recommended values of
`BASE_FACTOR`, `SLOPE_FACTOR` and `GATE_FACTOR` are in the decode descriptor section of the
interface specification.

## Running

The checks run on a Debian machine with Verilator 5.052, slang, Yosys with
`read_slang`, SymbiYosys and eqy on the path, and the OpenROAD flow, whose
`flow` directory `FLOW_HOME` must name. Python
packages are pinned in `dv/requirements.txt`. `.ci/run` installs what it
needs and runs every check of CI.

```
python3 -m pip install -r dv/requirements.txt
make lint test coverage elab formal mutants
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | model, unit, core-level and top-level tests on both builds, every testbench built with coverage counters |
| `make coverage` | line, branch and cover-point coverage of `rtl/` from the data that the last `make test` left, per build and in total (`dv/coverage`) |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs of the bank tables, the path manager and the job tracker |
| `make mutants` | 30 deliberate one-line RTL faults (`dv/mutants/mutants.tsv`), each applied to its own copy of the tree, which builds one testbench and runs only the tests named in its row, or proves the copy equivalent (`make mutant-proofs` and `make mutant-runs` are its two halves) |
| `make bler` | fixed-point model against a floating-point CA-SCL, BLER floor, noise-only cycles and false-detection estimate at the recommended setting (outside CI) |
| `make synth` | ASAP7 synthesis with the OpenROAD flow, the core once and `gsk_top` with its cores as black boxes, and OpenSTA timing of the linked netlists (outside CI) |
| `make pnr` | layout of every unit with the OpenROAD flow, one at a time, each checked by `syn/pnr_check.py` (outside CI); `make pnr-gsk_dma` runs one unit |
| `make gl` | gate-level tests of the synthesized `gsk_top` at the reduced configuration, in Verilator and in Icarus from X (outside CI) |

## Measured results

Every figure below was measured by the make target or command named with
it. Cycle
counts come from Verilator simulation of the RTL, at the recommended setting
(BASE_FACTOR 11, SLOPE_FACTOR 56, GATE_FACTOR 32), with the CRC gate kept out
of the CRC bits after the last payload bit. The RTL rows are those of the CI
run at commit d00d8a2, and the coverage rows those of the CI run at 8f8604c
(see CI below).

| figure | large | small | requirement | target |
|---|---|---|---|---|
| target code (N=512, K=64, AL4), last LLR beat of the candidate to its record write, worst of three | 829 cycles | 930 cycles | 900 / 1,500 | `make test` (`test_top_latency`) |
| same code, decoder core alone, task to result | 680 cycles | 781 cycles | | `make test` (`test_latency_target`) |
| noise-only mean cycles over a full decode, A=40, one / four RNTIs, AL1 | 0.747 / 0.727 | 0.749 / 0.714 | at most 0.60 | `make test` (`test_noise_fraction_al1`, expected failure) |
| same, AL2 | 0.740 / 0.745 | 0.672 / 0.715 | at most 0.60 | `make test` (`test_noise_fraction_al2`, expected failure) |
| same, AL4 | 0.706 / 0.674 | 0.672 / 0.664 | at most 0.60 | `make test` (`test_noise_fraction`, expected failure) |
| same, AL8 | 0.335 / 0.319 | 0.403 / 0.376 | at most 0.60 | `make test` (`test_noise_fraction_al8`) |
| same, AL16 | 0.310 / 0.317 | 0.375 / 0.380 | at most 0.60 | `make test` (`test_noise_fraction_al16`) |
| same, AL4 with A=100 | 0.894 / 0.914 | 0.863 / 0.876 | at most 0.60 | `make test` (`test_noise_fraction_a100`, expected failure) |
| AL4 noise-only with CRC kills only, one / four RNTIs (other levels in the test plan) | 0.805 / 0.814 | 0.755 / 0.782 | reported | `make test` (`test_noise_fraction`) |
| noise-only over full mean CYCLES, mixed 64-candidate blind set, one RNTI | 0.638 (397.1 / 622.9) | 0.621 (424.7 / 683.5) | reported beside the per-level rows | `make test` (`test_top_noise_mixed`) |
| busy fraction of the cores, 64-candidate blind set, mixed aggregation levels | 0.984 | 1.000 (one core) | at least 0.85 | `make test` (`test_top_busy_fraction`) |
| fixed-point model against floating-point CA-SCL at BLER 1e-2, AL4 / AL8 | 0.38 / more than 0.55 dB | | at most 0.3 dB | `dv/bler/sweep.py --parts gap` (the gap part of `make bler`) |
| RTL line coverage after exclusions | 99.8 % | 99.9 % | at least 90 % | `make coverage` |
| same, both builds together | 99.9 % | | at least 90 % | `make coverage` |
| RTL branch coverage after exclusions | 98.2 % | 98.2 % | at least 90 % | `make coverage` |
| same, both builds together | 98.4 % | | at least 90 % | `make coverage` |
| test-plan cover points hit | 30 of 30 | 28 of 28 | every point | `make coverage` |

The noise-fraction tests decode 24 noise-only candidates a row near each
level's crossing, and the small build runs them at L=4. The blind-set row
gives the mean CYCLES of its noise-only candidates over the mean CYCLES of
full decodes of the same candidates, with both means in parentheses and
each level's noise at its crossing. It does not replace the per-level rows.
The test plan
gives its method and its split by level from an earlier run at b13e062
(0.641 large, 0.624 small).

The gap row comes from `python3 dv/bler/sweep.py --parts gap --gap-frames
2000 --setting 11,56,32 --workers 2` at 203578d (N=512, K=64, L=8, QPSK
over AWGN, one RNTI, 2,000 frames a point), which runs the first part of
`make bler`, with the CRC gate kept out of the CRC bits after the last
payload bit. At AL8 the fixed-point BLER is still 1.00 % at -6.75 dB, the
last point of the grid, so only a bound is given. With the gate on every
CRC bit the same run gave 0.14 / 0.22 dB, and with the gate off and the
limit at (13, 61) 0.38 / 0.52 dB. Against the earlier CI run with the gate
on every CRC bit, the RTL's noise-only rows moved by at most 0.018. The
top-level latency rose by one cycle with the buffer of issued tasks in the
scheduler.

Noiseless AL8 and AL16 codewords at N=1,024 (A=84 and 140) were all
detected (`python3 dv/bler/run_bler.py --parts clean`, 20 each, at 817660b,
where the recommended limit was still (13, 61) without the gate). The model
test `test_n1024_clean_codeword_recommended` detects one such codeword with
A=100 at each level at the current recommended limit. The other figures of
the model (noise-only cycles over every level, payload size, N and LLR
scale, and the false-detection estimate) are in the microarchitecture
specification, with what was and was not run.

### BLER floor

The floor part of `make bler` (10,000 frames a point, fixed point against
floating point 0.3 dB lower) finds no floor at AL1. At AL2, AL4, AL8 and
AL16 it finds these points above the floating-point BLER (frame errors,
fixed against float):

| level | Es/N0 (dB) | errors | tree |
|---|---|---|---|
| AL2 | 0.0 / 1.0 / 1.5 | 18 / 12, 3 / 0, 2 / 0 | 203578d |
| AL4 | -3.75 / -3.25 / -2.75 / -2.25 / -1.75 | 77 / 48, 29 / 6, 17 / 1, 6 / 0, 2 / 0 | 5817b23 |
| AL8 | -7.25 / -6.75 / -6.25 / -5.75 | 214 / 198, 78 / 30, 30 / 8, 13 / 0 | 5817b23 |
| AL8 | -5.25 / -4.75 / -4.25 | 4 / 0, 2 / 0, 1 / 0 | 1ff48c7 |
| AL16 | -10.25 / -9.75 / -9.25 / -8.75 / -8.25 / -7.75 | 222 / 166, 75 / 39, 30 / 7, 10 / 1, 5 / 0, 1 / 0 | 1ff48c7 |

The decoder model is the same at all three trees. AL4 is below at its
crossing (209 against 210) and at -1.25 dB (0 and 0). Every AL8 point is
above, its crossing included, and every AL16 point but the last (-7.25 dB,
0 and 0). With these the floor part has run at every level.

Of the noise part of `make bler` (500 candidates a condition), the 69
conditions of L=8 ran at 5817b23, where the mean cycles of a noise-only
candidate range from 0.11 of a full decode (AL16, A=12) to 0.94 (AL16,
A=140, N=1,024, four RNTIs). The 57 of L=4, 44 at 5817b23 and the other 13
at 1ff48c7, range from 0.18 (AL16, A=12) to 0.85 (A=84 at AL4, AL8 and
AL16). The part's summary was not printed, because the part ran in pieces.

Nearly every lost frame that the floating-point decoder keeps is lost by
the kill at the least reliable CRC bit after the last payload bit, p_8
(leaf 240 of 256 at AL2, 496 of 512 at AL4 and AL8), where the
transmitted path's hard decision has the wrong sign
(`run_bler.py --floor-causes` at AL2, 66b7e3d, and a trace of AL4 and AL8
samples). Two rules have been tried against it. The CRC gate on every tail
bit removed the loss but raised the false-detection estimate 3.0 to 3.4
times. The gate at the weakest tail bit only, studied in the model,
removed the AL2 floor, but its false-detection estimate is 2.46 times that
of GATE_FACTOR 0 at AL1 with L=2, above the factor of 2 that the
architecture allows, and at AL4 it leaves frames whose decision there has
a magnitude at or above the gate (design review, rows T1 to T10). Neither
was adopted, and no rule that spends at most one CRC bit is known that
removes the floor.

### Synthesis

We synthesize on ASAP7 with `make synth`, which runs the OpenROAD flow's
synthesis and times the netlist with OpenSTA at the slow corner at 575 MHz,
with an ideal clock and no wires, before placement. The decoder core is synthesized once in its own run, the
`gsk_top` run keeps both core instances as black boxes, and OpenSTA links the
two netlists, so the paths through the core ports are timed as in a flat
netlist. `make synth` does this for the large build, and
`make synth GSK_SYN_BUILD=small` for the small one. We ran the three steps of
the small build one by one (`make -C syn core`, `netlist` and `sta` with
`GSK_SYN_BUILD=small`). The tree column gives the commit each row was
measured on. The latest runs took both cores at 953d164 and the tops at
4ce2a19, which has the scheduler and ingest changes below but not the
discarded descriptor read of the host, synthesized on its own at a42523f.
The core RTL is the same from 953d164 to this tree. The large `gsk_top`
was timed linked with both its cores for the first time since f46f7ed. The
small `gsk_top` was run again at 7e457b5, which has every RTL change of
this tree, the host's read-error log entries included. The large one was
not, because its timing takes 11.5 GB, which the layouts left no room for.

| top | build | cells | flops | worst slack | tree |
|---|---|---|---|---|---|
| `gsk_top` with the small core linked | small | 528,250 | 59,803 | +95.3 ps | 7e457b5 |
| `gsk_host` | large | 39,499 | 6,595 | +229.4 ps | 34f7f27 |
| `gsk_top` with the small core linked | small | 527,313 | 59,703 | +30.4 ps | top 4ce2a19, core 953d164 |
| `gsk_top` with both large cores linked | large | 2,986,132 | 247,256 | +27.4 ps | top 4ce2a19, core 953d164 |
| `gsk_core` | large | 1,312,735 | 101,937 | +133.4 ps | 953d164 |
| `gsk_core` | small | 265,904 | 26,872 | +128.6 ps | 953d164 |
| `gsk_sched` | large | | | +164.7 ps, +234.6 ps between flops | d6adf1f |
| `gsk_host` | large | 38,985 | 6,536 | +216.6 ps | a42523f |
| `gsk_cand_buf` with the registered stream port | large | 14,507 | 2,400 | +246.2 ps | 42e56b8 |
| `gsk_llr_ingest` | large | 9,597 | 1,485 | +90.5 ps | d2275f7 |
| `gsk_cand_buf` | large | 14,941 | 2,433 | +52.0 ps | d2275f7 |
| `gsk_top` with the small core linked | small | 532,607 | 59,667 | -68.4 ps | top 78244ec, core d21233b |
| `gsk_core` | large | 1,315,222 | 101,948 | +166.3 ps | d21233b |
| `gsk_core` | small | 265,805 | 26,882 | +117.4 ps | d21233b |
| `gsk_top` without the cores | large | 363,254 | 43,295 | +77.5 ps | 991d184 (host fetch fix, before the ingest change) |
| `gsk_top` without the cores | large | 364,014 | 43,336 | -110.3 ps | 03ebdfe (ingest change, before the host fetch fix) |
| `gsk_top` without the cores | large | 364,771 | 43,266 | -59.0 ps | 78880e5 |
| `gsk_top` | small | 531,691 | 59,609 | +102.2 ps | 78880e5 |
| `gsk_core` | large | 1,328,232 | 102,004 | +120.1 ps | 16bb41c |
| `gsk_core` | large | 1,328,232 | 102,004 | +120.1 ps | d932aed (scaled limit and gate) |
| `gsk_core` | large | 1,316,273 | 101,964 | -99.6 ps | b2e1ecd |
| `gsk_core` | small | 266,949 | 26,902 | +102.2 ps | 16bb41c |
| `gsk_sched` | large | 54,225 | 9,312 | -228.0 ps, +26.4 ps between flops | 78880e5 |
| `gsk_rate_recovery` | large | 94,597 | 10,012 | +186.4 ps | 447290a |
| `gsk_enc` | large | 104,352 | 7,833 | +119.3 ps | ba3a433 |
| `gsk_enc` | small | 74,572 | 5,747 | +216.8 ps | 4fef2f5 |
| `gsk_cand_buf` | large | 14,071 | 2,411 | +181.3 ps | f46f7ed |
| `gsk_cand_buf` | small | 10,588 | 1,799 | +233.0 ps | f46f7ed |
| `gsk_host` | large | 31,721 | 5,025 | +234.5 ps | 7d9a461 |
| `gsk_planner` | large | 49,654 | 5,875 | +705.1 ps | e8864d5 |
| `gsk_dma` | large | 7,974 | 1,164 | +183.5 ps | 094c30d |

The `gsk_dma`, `gsk_host` and `gsk_planner` rows were run on working copies
during development. Their tree is the last commit of the unit's files
before the figures were first given at 70be510. The `gsk_enc` large row
was run on the encoder files of ba3a433, which did not change until the
figures were first given at db334fd.

Cell and flop counts are OpenSTA's leaf instances and registers, with the RAM
macros among them. The small `gsk_top` counts include its core. A unit run
gives each port a third of the period, and the timing run also reports the
worst path between flops. The scheduler's unit run misses only on paths from
its input ports, the worst from `occasion_i` through the job cursors into the
candidate table. In `gsk_top` these ports are driven from inside the design,
and the 78880e5 runs of `gsk_top` had no failing path in the scheduler.

Run times and peak memory were taken with `/usr/bin/time -v` on a shared
8-core machine. The 78880e5 runs shared it with another core synthesis, the
unit tests and a BLER sweep, at a load average of 12 to 18, so the small
core took 32 minutes where it had taken 12.

| run | large | small |
|---|---|---|
| `gsk_core` synthesis | 2 h 13 min, 4.3 GB (953d164, at a load of 15 to 25) | 24 min, 0.9 GB (953d164) |
| timing of `gsk_core` alone | 4 min, 5.1 GB (953d164) | 2 min, 1.2 GB (953d164) |
| `gsk_top` synthesis without the cores | 31 min, 2.9 GB (4ce2a19) | 23 min, 2.5 GB (4ce2a19) |
| timing of the linked netlists | 8 min, 11.5 GB (4ce2a19) | 2 min, 2.2 GB (4ce2a19) |
| timing of `gsk_top` with the cores as black boxes | 1 min, 1.6 GB | |
| `gsk_sched` synthesis | 4 min, 0.2 GB | |
| `gsk_rate_recovery` synthesis | 10 min, 0.3 GB | |

A flat large `gsk_top` run had not finished after 3 h 45 min at a peak of
9.8 GB, because it synthesized the same core twice. The flat small run took
52 minutes.

Three groups of paths failed at f46f7ed. The path controller's limit
headroom went with the scaled limit, which keeps the headroom in 1/256 metric
units. The other two were fixed as follows:

- The scheduler's candidate records (`u_sched.u_dispatch/retry_valid_q` to
  `u_sched.u_cands/rec_q`, -42.8 ps large). Tasks from the job cursors now
  wait in a two-entry buffer in the dispatch stage, so its issue ready comes
  from a flop, and the buffered tasks are counted against the room. An
  allocation in the candidate table marks the entry fresh and no longer
  writes the wide record, so it drives no record enable. The buffer adds one
  cycle between a job cursor and a core entry.
- Rate recovery's output order (`u_rate_recovery.u_order/emit_index_q`
  through `u_gather`, -14.7 ps large). The bundle order registers each run
  before the gather sees it, which adds one cycle before the first run of a
  candidate.

The scale sum that rate recovery forms during its channel-slot copy is the
worst path of its unit run (`u_stage/copy_row_q` to `u_stage/group_sum_q`,
+186.4 ps). In both small runs the worst path goes from the sequencer's node
size to the sequencer's state (+102.2 ps).

The small `gsk_top` at 78244ec failed on 77 endpoints. Seventy-six were in
the scheduler's candidate table (`u_sched.u_cands`), reached from a job's
active flag (`u_sched.u_jobs/job_active_o`) through a candidate-table
look-up, the job cursors and the allocation in one cycle (-68.4 ps), and the
large `gsk_top` without its cores missed by 110.3 ps on the same path at
03ebdfe. The job cursors now register the allocation and pick the free entry
themselves, each job keeps registered occasion flags, and the CCE check forms
every job's slot index beside its pick (Scheduler timing in the
microarchitecture note). The change was made at d6adf1f and merged at
4ce2a19, and the scheduler's RTL has not changed since. No cycle at the
scheduler's ports moved, and at d6adf1f the top-level latency and busy
fraction were unchanged (829 and 930 cycles, 0.984 and 1.000). The
scheduler alone went from -261.5 to +164.7 ps at d6adf1f (`make -C syn
synth GSK_SYN_TOP=gsk_sched`), and its parts `gsk_sched_jobs` from -606.3
to +76.6 ps and `gsk_sched_cands` from +235.6 to +47.7 ps with a third of
the period on each port, which leaves those two thin for layout.
The other failing endpoint was the stream's `tready`, decided from `tuser`
in the same cycle (-22.6 ps from `s_axis_llr_tuser[8]`). The ingest now
compares each region's mark with the CCE index side by side and selects
the result by region, and the unit run went from +31.5 to +90.5 ps.
At 4ce2a19 both `gsk_top` builds meet 575 MHz linked with their cores. The
stream's `tready` is the worst path of each (+30.4 ps small from
`s_axis_llr_tuser[5]`, +27.4 ps large from `s_axis_llr_tuser[4]`, a third
of the period on each side of the port), and the core's sequencer to node
unit is the worst path between flops (+133.4 ps large). At 7e457b5, with the
ingest's shorter first-beat check of d2275f7, the small `gsk_top` meets it
with +95.3 ps on the same `tready` path (from `s_axis_llr_tuser[5]`) and
+128.6 ps between flops. Its top took 25 minutes (2.5 GB), its core 18
minutes (0.9 GB) and the linked timing 2 minutes (2.2 GB), beside the
layouts and CI.

The large `gsk_top` without its cores failed at 78880e5 on the host fetch's
descriptor check (-59.0 ps), which now reads the fetch's own copy of the
descriptor words (+533.0 ps on those endpoints at 991d184).

The large core by submodule at d21233b, from the Yosys statistics of its
hierarchical netlist (modules under 1,000 gates are counted in their parent):

| submodule | cells | share | flops |
|---|---|---|---|
| stage LLR banks of stages 6 to 9 (32 `gsk_regarray`) | 482,152 | 36.7 % | 61,560 |
| step engine (`gsk_step_engine`, without its stage memory) | 243,633 | 18.5 % | 14,240 |
| stage select, bank crossbar and stages 0 to 5 (`gsk_stage_mem`) | 203,673 | 15.5 % | 4,080 |
| partial sums (`gsk_psum`) | 139,356 | 10.6 % | 8,286 |
| node unit (`gsk_node_unit`) | 123,394 | 9.4 % | 2,821 |
| path controller (`gsk_path_ctrl`) | 41,763 | 3.2 % | 2,984 |
| bank tables (2 `gsk_bank_table`) | 36,293 | 2.8 % | 1,296 |
| partial-sum banks of stage 9 (8 `gsk_regarray`) | 21,416 | 1.6 % | 4,104 |
| sorter (`gsk_sorter`) | 10,229 | 0.8 % | 682 |
| path selection and assignment | 6,911 | 0.5 % | 620 |
| task slots and small units (`gsk_core`) | 4,947 | 0.4 % | 1,154 |
| sequencer (`gsk_sequencer`) | 862 | 0.1 % | 85 |
| channel and plan slots (3 `gsk_ram_1r1w`, 31 macros) | 539 | 0.0 % | 5 |
| total | 1,315,168 | | 101,917 |

The stage LLR memory is half of the core. The banks, the stage select and the
crossbar that lets every path read any of the eight banks of a stage take
685,825 cells (52 %). A stored bit costs its flop, a hold multiplexer (the
library has no enable flop) and its share of the two read multiplexers of its
bank. The crossbar grows with L squared times 2P and the stage select with L
times 2P times the number of stages, so both shrink only with fewer paths,
fewer elements per path or fewer stages in flops. Two changes would cut the
banks themselves:

- gating the clock of each bank word through a clock-gate wrapper, which
  removes the hold multiplexers, roughly one cell in eight of the banks;
- placing stages 8 and 9 (4 and 8 words of 512 bits per bank) in 1R1W
  register-file macros, which moves their read multiplexers into the macros.
  A step reads two words of a bank at once, so a bank would be split in two,
  and at the platform's widths of 46 or 64 bits a bank of stage 9 takes 16
  macros of 4 words. That is the low occupancy that the design review turned
  down for RAM macros.

### Layout

`make pnr` takes each unit through the stock OpenROAD flow on ASAP7 with one
configuration (`syn/config.mk`) and one constraint file (`syn/gsk.sdc`) at
575 MHz (1,739 ps), one unit at a time on four threads. `syn/pnr_check.py`
reads the flow's reports of a run and passes it only when every signal net is
routed, the detailed router reports no DRC violation, and neither setup nor
hold slack is negative at the slow (WC) or the fast (BC) corner. A missing
report or section fails the run. `make pnr-<unit>` lays out one unit and
`make pnr-check-<unit>` checks a finished run again.

Every port has separate minimum (20 ps) and maximum (a third of the period)
input and output delays. They are referenced to the clock pin of one of the
unit's own flops (`-reference_pin`), because the neighbouring flops share its
insertion delay. Before the clock tree is built that reference is zero, as in
synthesis. Afterwards it follows the unit's own tree at each corner, which
one source latency on a virtual clock could not do for both corners. The
runs up to 16bb41c used such a virtual clock at 120 ps for every unit. That
left the outputs of `gsk_cand_buf` 264 ps too tight at the slow corner,
where its tree reaches 384 ps. `rst_ni` keeps its false path. The sign-off
report gives the shortest and longest insertion delay of each corner, and
the check fails without them.

Every unit is placed at 40 % core utilization and a placement density of
0.55, except `gsk_rate_recovery`, `gsk_sched_dispatch`, `gsk_sched_cands`
and `gsk_cand_buf` at 30 % and 0.45. The reorder and gather multiplexers of
rate recovery left 2,763 violations in detailed routing at the common
setting. The first runs of the other three were left with hundreds to
thousands of violations in detailed routing (410, 826 and 1,676 in the
table below). Their second runs were made at the lower density.
`gsk_cand_buf` is routed on two threads, because its detailed routing
passed 10 GB on four.

Units up to 40,000 cells are laid out whole at the large build. Larger units
are laid out at the reduced configuration (`gsk_pkg::GskCfgReduced`: L=2,
one core, 4 elements per path, N_MAX 128, a 128-word candidate buffer), which
keeps every structure of a unit at smaller widths and depths. The scheduler,
the encoder and the core stay past 40,000 cells even there (42,687, 54,988
and 62,779 cells in the reduced `gsk_top` at 7f20641), so we lay out their submodules
one by one. The encoder's own logic and buffer (4,118 cells) and the core's
own logic, channel slots, plan RAMs and bank tables (16,592 cells) are not
laid out on their own. Synthesis flattened the scheduler's top module into
`gsk_top`, so its three submodules hold all of its cells.

| unit | laid out | cells in synthesis |
|---|---|---|
| `gsk_err_ctrl` | whole, large | 1,400 (reduced, 7f20641) |
| `gsk_dma` | whole, large | 7,974 (094c30d) |
| `gsk_cand_buf` | whole, large, with its fakeram macros | 14,941 (d2275f7) |
| `gsk_rate_recovery` | whole, reduced | 22,754 (reduced, 7f20641), 94,597 large (447290a) |
| `gsk_planner` | whole, reduced | 24,440 (reduced, 7f20641), 49,654 large (e8864d5) |
| `gsk_host` | whole, large | 38,985 (a42523f) |
| `gsk_sched` | by submodule, large: `gsk_sched_dispatch`, `gsk_sched_cands`, `gsk_sched_jobs` | 42,687 (reduced, 7f20641) |
| `gsk_enc` | by submodule, reduced: `gsk_enc_rm`, `gsk_enc_front` | 54,988 (reduced, 7f20641), 104,352 large (ba3a433) |
| `gsk_core` | by submodule, reduced: `gsk_sequencer`, `gsk_psum`, `gsk_node_unit`, `gsk_path_ctrl`, `gsk_step_engine` | 62,779 (reduced, 7f20641), 1,312,735 large (953d164) |

The reduced figures come from the hierarchy of the first reduced `gsk_top`
synthesis (`make gl`) on the RTL of 7f20641, which did not change until
those figures were given. The others are the latest rows of the `make
synth` table above. The
reduced configuration accepts N up to 128 only, so it decodes AL1
candidates and no more, and it is not a product build.

Results of `make pnr` so far. Run time is the sum of the flow's steps and
peak memory the largest of any step, both from the flow's logs, on a shared
8-core machine with other builds running beside it.

| unit | build | cells | cell area (um2) | WC setup / hold slack (ps) | BC setup / hold slack (ps) | clock tree WC / BC (ps) | DRC | unrouted | run time | peak memory | result | tree |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `gsk_dma` | large | 8,779 | 1,103.6 | +190.0 / +24.2 | +384.8 / +3.7 | not recorded | 0 | 0 | 36.6 min | 3.46 GB | pass | 5206641 |
| `gsk_err_ctrl` | large | 2,010 | 235.0 | +607.5 / +35.2 | +821.6 / +15.1 | not recorded | 0 | 0 | 5.8 min | 1.86 GB | pass (second run) | 6b6cc55 |
| `gsk_err_ctrl` | large | 1,934 | 229.5 | +606.4 / +22.9 | +821.3 / -10.8 | not recorded | 0 | 0 | 12.9 min | 1.84 GB | fail (first run) | 5206641 |
| `gsk_cand_buf` | large | 23,125 and 3 macros, after global route | 12,799.5 with the macros | -110.1 setup after global route | not reached | up to 384 / not recorded | not reached | not reached | 40.8 min to the kill | 10.5 GB | fail (first run) | 6b6cc55 |
| `gsk_planner` | reduced | 24,622 | 3,048.7 | +374.2 / +63.6 | +898.9 / +21.8 | not recorded | 0 | 0 | 48.0 min | 7.86 GB | pass | f814cc6 |
| `gsk_rate_recovery` | reduced | 22,348, after global route | 2,834.8 | +4.2 setup, +25.2 hold after global route (worst corner) | not reached | not recorded | not reached | not reached | 35.2 min when stopped | 7.13 GB | stopped in detailed routing (first run) | 6b6cc55 |
| `gsk_rate_recovery` | reduced | 22,276 | 2,804.4 | +61.8 / +57.1 | +588.1 / +22.4 | 167 to 195 / 98 to 118 | 0 | 0 | 79.4 min | 7.85 GB | pass (second run, 30 % utilization) | c0bc8f9 |
| `gsk_sequencer` | reduced | 1,179 | 122.9 | +93.5 / +49.5 | +327.7 / +14.7 | 86 to 96 / 43 to 48 | 0 | 0 | 19.0 min | 1.58 GB | pass, port clock at 120 ps | 16bb41c |
| `gsk_psum` | reduced | 3,750 | 479.3 | +350.5 / +50.7 | +478.0 / +24.1 | 132 to 151 / 66 to 77 | 0 | 0 | 24.0 min | 2.38 GB | pass | 758e591 |
| `gsk_node_unit` | reduced | 6,911, after global route | 754.6 | -198.5 setup, +30.7 hold after global route (worst corner) | not reached | not recorded | not reached | not reached | 37.5 min when stopped | 2.92 GB | fail, stopped in detailed routing | 758e591 |
| `gsk_node_unit` | reduced | 6,061 | 706.5 | +161.0 / +60.4 | +357.6 / +26.7 | 125 to 143 / 64 to 74 | 0 | 0 | 118.3 min | 2.32 GB | pass (second run, pass fields registered) | d21233b |
| `gsk_sched_dispatch` | large | 13,426, after global route | 1,671.7 | +49.7 / +39.1 after global route | +340.7 / +25.1 after global route | 162 to 192 / 93 to 115 | 410 left at 50 % of the third pass | not reached | about 117 min when taken | 3.98 GB | not finished (first run) | 5817b23 |
| `gsk_sched_cands` | large | 18,257, after global route | 2,785.4 | +46.6 / +64.1 after global route | +301.5 / +29.2 after global route | 192 to 227 / 115 to 138 | 826 left at 30 % of the first pass | not reached | 125.8 min when stopped | 4.84 GB | stopped in detailed routing (first run) | 5817b23 |
| `gsk_sched_jobs` | large | 28,987, after placement | 3,613.1 | -527.7 setup after detailed placement | not reached | not reached | not reached | not reached | 26.3 min when stopped | 0.72 GB | fail, stopped before the clock tree (first run) | 5817b23 |
| `gsk_host` | large | 42,136, after global route | 5,642 | +39.2 setup after global route (WC) | not reached | 283 to 329 / not recorded | 0 at 10 % of the first pass | not reached | about 100 min when stopped | 4.2 GB | stopped in detailed routing (first run) | 991d184 |
| `gsk_path_ctrl` | reduced | 15,925, after global route | 2,118.5 | +1.8 setup, +25.7 hold after global route (worst corner) | not reached | not recorded | 1,702 left at 70 % of the second pass | not reached | about 160 min when stopped | 4.84 GB | stopped in detailed routing (first run) | d21233b |
| `gsk_step_engine` | reduced | 22,726, after the clock tree | 2,939.0 | +16.7 setup, +25.0 hold after the clock tree | not reached | not recorded | not reached | not reached | about 39 min when stopped | 0.64 GB | stopped in global routing (first run) | d21233b |
| `gsk_path_ctrl` | reduced | 15,997 | 2,115.9 | +32.7 / +51.4 | +295.4 / +22.6 | 152 to 190 / 86 to 109 | 0 | 0 | 159.0 min | 4.93 GB | pass (second run) | 953d164 |
| `gsk_enc_rm` | reduced | 13,213 | 1,417.5 | +130.0 / +61.9 | +394.0 / +23.5 | 118 to 147 / 68 to 88 | 0 | 0 | 157.7 min | 4.05 GB | pass (first run) | 953d164 |
| `gsk_host` | large | after global route | | +15.4 setup after global route (WC), +57.4 after the clock tree | not reached | not recorded | 1,983 at 30 % of the first pass | not reached | about 154 min when stopped | 4.5 GB | stopped in detailed routing (second run) | 953d164 |
| `gsk_step_engine` | reduced | after global route | | +0.4 setup after global route (WC), +16.7 after the clock tree | not reached | not recorded | 5,152 after the first pass | not reached | about 143 min when stopped | 6.5 GB | stopped in detailed routing (second run) | 953d164 |
| `gsk_cand_buf` | large | 20,858 and 3 macros, after global route | | -109.2 setup, +25.5 hold after global route (WC) | not reached | 475 to the worst port path's reference flop (WC) | 0 at 20 % of the first pass | not reached | 75 min when stopped | 8.8 GB | fail, stopped in detailed routing (second run, 30 %) | 467d1ef |
| `gsk_sched_jobs` | large | 28,886, after global route | | -23.0 setup, +25.1 hold after global route (WC) | not reached | not recorded | 1,118 at 40 % of the first pass | not reached | 111 min when stopped | 6.4 GB | fail, stopped in detailed routing (second run) | 467d1ef |
| `gsk_sched_cands` | large | 16,501, after global route | | -7.0 setup, +25.5 hold after global route (WC) | not reached | not recorded | 3,480 at 90 % of the first pass | not reached | 111 min when stopped | 6.8 GB | fail, stopped in detailed routing (second run, 30 %) | 467d1ef |
| `gsk_enc_front` | reduced | 39,748, after global route | | -8.9 setup, +25.3 hold after global route (WC) | not reached | not recorded | 0 at 10 % of the first pass | not reached | 127 min when stopped | about 6.5 GB | fail, stopped in detailed routing (first run) | 467d1ef |
| `gsk_sched_dispatch` | large | 14,286 | 1,752.7 | +151.3 / +33.6 | +375.7 / +18.6 | 158 to 185 / 88 to 107 | 0 | 0 | 133.8 min | 4.82 GB | pass (second run, 30 %) | 467d1ef |

The first `gsk_err_ctrl` run missed hold at the fast corner by 10.8 ps on
the output `log_valid_o`. Hold had been repaired to +0.8 ps on estimated
wires and lost the rest after routing and extraction, so hold is now
repaired with a 25 ps margin (`HOLD_SLACK_MARGIN`), and the second run
passed. The `gsk_cand_buf` run was killed by the system in its first
detailed-routing pass at 10.5 GB, with 1,676 violations left at 70 % of that
pass, so it has no final figures. After global routing it missed setup by
110.1 ps at the slow corner from the ingest's input slice to the output
`malformed_o`. That unit's clock tree reaches the flop with 384 ps of
latency at the slow corner, against the 120 ps of the port clock, which takes
264 ps from every output path. The port delays now follow each unit's own
tree, and the unit has not been laid out again since.

The first `gsk_rate_recovery` run was stopped in its second detailed-routing
pass, with 2,763 violations left at 60 % of it, so it has no final figures.
The `gsk_planner` run at the reduced configuration passed on the tree with
the scaled limit, on four threads pinned away from a CI run. The
`gsk_sequencer` run passed with the port clock still at 120 ps. Its
sign-off report already came from the report script of 758e591, which only
adds the tree's insertion delay. `gsk_psum` is the first unit laid out with
the port delays on its own flop, and it passed.

The first `gsk_node_unit` run missed setup on its pass outputs (`flip_o`,
`base_o`) at the slow corner, by 198.5 ps after global routing. The path ran
from `alpha_q` through both levels of the in-node SC, the leaf multiplexer
and the magnitude to the port. The path controller registered those fields
at its input, so that register was moved into the node unit, where it is
loaded when the path controller takes the pass. No cycle changed, and the
second run passed.

The scheduler's submodules were laid out one by one for the first time, on
a machine at a load of 20 to 28, where detailed routing took about two hours
per submodule. `gsk_sched_jobs` fails on paths that run from its input
ports through job eligibility and task selection to its allocation outputs
(`occasion_i` to `alloc_o` at -606 ps in its synthesis) and from
`occasion_i` into the job cursors (-289 ps). Inside `gsk_sched` these paths
go from one submodule through another into a third, and a third of the
period on each side of each boundary leaves too little for them. They met
575 MHz in the run of the large `gsk_top` without its cores at 991d184,
where the scheduler held the worst path (+77.5 ps). Registering `occasion_i` or the allocation interface
would add a cycle at the scheduler's ports, and laying `gsk_sched` out whole
would take it past 40,000 cells. Neither has been done. One path between
flops also fails after placement (`job_q[2]` to `check_index_q[7]`,
-49.2 ps), where the CCE check picks a job before it adds the base slot.
`gsk_sched_cands` was stopped in detailed routing to free memory, and
`gsk_sched_dispatch` had not finished routing when these figures were
taken.

The second `gsk_rate_recovery` run, at 30 % utilization, passed. Global
routing had no overflow (28 % of M2 used), and detailed routing went from
4,631 violations after its first pass (mostly M2 end-of-line keep-out) to
500, 183 and 2 after the next three, and none at its end. Its setup slack was +5.2 ps after
global routing and +61.8 ps in the final layout.

The first runs of `gsk_host` and `gsk_path_ctrl` were in detailed routing
and that of `gsk_step_engine` in global routing when they were stopped. The
path controller's tightest path was `pass_leaf_i` to
`pass_ready_o`, which has since been shortened (a registered flag per limit
step). The encoder's rate matcher kept the ring abort on its buffer write
data, a port-to-port path at +16.4 ps in its synthesis. Only the write
enable now reads the abort (+311.4 ps at 06cd5f9, `make -C syn synth
GSK_SYN_TOP=gsk_enc_rm GSK_SYN_BUILD=reduced`), and `gsk_enc_front`
synthesizes at +222.1 ps (d21233b). The rate matcher was laid out
afterwards (below), and `gsk_enc_front` has not been.

The second runs of `gsk_path_ctrl`, `gsk_host` and `gsk_step_engine` and
the first of `gsk_enc_rm` ran side by side at 953d164, on two threads each,
beside the core syntheses and the tests at a load of 15 to 25. The path
controller passed with +32.7 ps, its registered limit-step flag having taken
the tightest path off `pass_ready_o` (+2.5 ps after global routing). The
rate matcher passed. `gsk_host` and `gsk_step_engine` were stopped in their
first detailed-routing pass to free memory, when the machine had none left
and the system had already killed a gate-level build. Both had met setup
after global routing with little to spare (+15.4 and +0.4 ps), so their
second runs leave them without final figures, and the host's fetch has
changed since (the discarded read, +216.6 ps in its own synthesis).

The second runs of `gsk_cand_buf` and the scheduler's three parts and the
first of `gsk_enc_front` ran side by side at 467d1ef, on two threads each,
beside the gate-level runs, the syntheses, the tests and CI at a load of 15
to 27. Four of them missed setup after global routing and were stopped in
detailed routing, three of them when the machine had under 2 GB left, the
fourth (`gsk_enc_front`) because its first detailed-routing pass would not
have ended in the time left:

- `gsk_cand_buf` misses by 109.2 ps on the stream's `tready`, from
  `occasion_tag_i` through the ingest's first-beat check, the path on which
  both `gsk_top` builds have their thinnest margin in synthesis. The port
  delays follow the unit's own clock tree now (475 ps of insertion delay at
  the slow corner), so the miss is in the path's own logic and wires, which
  take 630 ps against the third of the period left between the two ports.
- `gsk_sched_jobs` misses by 23.0 ps from `open_stop_i` to `close_mask_o`,
  and `gsk_sched_cands` by 7.0 ps from `alloc_i` to `job_busy_o`. Both are
  port-to-port paths inside `gsk_sched`, which the unit's constraint gives a
  third of the period, against the whole period in `gsk_top`.
- `gsk_enc_front` misses by 8.9 ps between flops, from the output buffer's
  pointer `ptr_q` into `out_x_o`.

`gsk_sched_dispatch` passed at 30 % utilization, where its first run had
410 violations left in its third pass. Its detailed routing went from 2,630
violations in the first pass to none.

Each of these units has now had two runs, except `gsk_enc_front`, whose
second run is still to be made (`make pnr-gsk_enc_front`). `gsk_host` and
`gsk_step_engine` (`make pnr-gsk_host`, `make pnr-gsk_step_engine`) have had
two runs, both stopped in detailed routing. On a machine shared with other
work, a unit of 15,000 to 40,000 cells took two to three hours on two
threads.

### Gate-level checks

`make gl` synthesizes `gsk_top` at the reduced configuration with the flow's
synthesis (`build/gl`) and runs the cocotb tests of `dv/gl` on it. The
small `gsk_top` (527,313 cells linked with its core, top 4ce2a19 and core
953d164) is too large to simulate at gate level here. The top keeps the
core as a black box, so the core is synthesized in its own run and both
netlists are simulated together. At 7e457b5 the top took 19 minutes
(2.4 GB) beside four layouts and CI, and the two netlists linked have
264,913 cells and 34,842 flops (264,217 and 34,784 at a449ee4). At the slow
corner before placement they meet 575 MHz with +81.1 ps at both trees, on
the path from `s_axis_llr_tuser[3]` to `s_axis_llr_tready` with a third of
the period on each side, and +176.4 ps between flops (a node size of the
sequencer into a base penalty of the node unit). The reduced build is not a
product build. The fakeram macros have behavioural models in `dv/gl`
(`fakeram_256x128`, `fakeregfile_128x64`, the two that the reduced build
uses), which spoil their contents when an enable or address is unknown.

| test | simulator | what it checks | result at 7e457b5 | result at a449ee4 |
|---|---|---|---|---|
| `test_gl_decode` | Verilator, RTL at the reduced configuration | BUILD registers, one AL1 decode against the model | pass | pass |
| `test_gl_decode` | Verilator, netlist with the ASAP7 cell models and the flop models of `dv/gl` | same | pass (`GSK_CXX_OPT=-O0`, 38 min with the RTL run) | pass (`GSK_CXX_OPT=-O0`, build near 5 GB) |
| `test_gl_decode` | Icarus, netlist from X | same | pass (3 min) | pass |
| `test_gl_from_x` | Icarus, netlist from X | control outputs known through bring-up, the first fetches and the LLR stream of the candidate (553 cycles checked, 16 CCEs taken) | pass (3 min) | pass (2 min) |

At a449ee4 `make gl GSK_CXX_OPT=-O0` ran all four in 91 minutes, of which
the three decode runs took 51 minutes, beside five layouts. At 7e457b5,
which adds the host's read-error log entries and the engine reset held with
`rst_ni`, the same four ran as `make gl-x`, then `dv/gl/gl_runs.py -k
icarus` and, once the layouts had ended, the two Verilator runs beside CI.

`test_gl_decode` reuses the top-level bench of `dv/top`: it brings the block
up, reads BUILD0 and BUILD1 against the reduced configuration, and decodes
one clean AL1 candidate (A=12, N=128, L=2) whose job and candidate records
must match the model. It runs once on the netlist with the ASAP7 cell models
and once on the RTL at the same configuration, so that a netlist fault can
be told from an RTL one. `test_gl_from_x` starts the netlist in Icarus with
every flop and memory unknown (`*RVT*.v` and `empty.v` of the platform's cell
models), releases reset, and checks at every cycle that each valid, ready and
interrupt output is known, and that the AXI control fields, the response
codes and the read data are known while their valid is asserted, through the
bring-up register accesses, the BUILD reads, one descriptor fetch, the
candidate-table read that follows it and the candidate's LLR stream. Every
CCE must be taken whole, and neither the malformed nor the stale counter may
move. The same monitor, given `m_axi_wdata` as well, fails at the ninth
cycle after reset, so it does see unknown values in this netlist.

The Icarus run of `test_gl_decode` starts from X as well. Two unknown values
stopped it, and the test plan (Gate-level checks) gives the chain of each.
`s_axis_llr_tready` turned unknown because Icarus 13 misreads `$isunknown` on
some concatenations of known bits, so the macro models spoiled every access.
The models now test each input on its own. Behind it, `m_axi_awvalid` turned
unknown from bit 15 of a penalty sum in `gsk_node_unit`, which the RTL
overwrites at the first write of a node but the netlist keeps through two
gates that cancel. The sums are now reset (e4eb77d). Every run made since
has passed, on the netlists of 953d164, a449ee4 and 7e457b5.

In Verilator the netlist takes its two flop cells (`DFFHQx4`, `DFFASRHQNx1`)
from models in `dv/gl`, and every other cell from the platform. Verilator
updates the platform's sequential UDPs before other flops and the RAM models
sample the same edge. With them, a two-flop test read the new value instead
of the old one, and `test_gl_decode` on the netlist ended after 300 cycles
with an LLR error on the candidate, where the RTL detects it. Icarus keeps
the platform's models, as the check from X asks. With the flop models the
netlist detects the candidate with the model's records and ends at the same
simulated time as the RTL (1,735 ns at 16bb41c, where the RTL and the Icarus
run of 953d164 end at 1,739 ns). With the macro models of 38d8b05 and
the netlists of 16bb41c, that build and run passed in 54 minutes with a peak
of 5.1 GB, with `GSK_CXX_OPT=-O0 GSK_BUILD_JOBS=2` on the shared machine
(`make gl` compiles at -O1 with two jobs unless these are set).

### Proofs, mutants and CI

`make formal` proves the job tracker's exactly-once, in-order completion
(k-induction, depth 12), the bank tables' reference counts (k-induction, depth
4, at L=4 and three stages) and the path manager's active-path count with the
bank table (PDR, unbounded, cancel held off), each with a bounded check beside
it. `make mutants` applies the 30 deliberate test bugs of
`dv/mutants/mutants.tsv`: 25 are killed by their tests, 3 are proved
equivalent (rows 21, 31 and 34, the last two by SymbiYosys miters of the
original and the mutated unit), and 2 are waived with their reasons (rows 20
and 26, each proved equal by eqy with the mutated register left unmatched).
Row 2 left the table when the region registers moved into their own module,
and row 38 was drawn from the host files in its place.

CI (`.ci/run` on a clean clone with an empty HOME) passed on 8 cores at
commit 8f8604c in 28.4 minutes, beside a gate-level run. In that run 2,113
tests passed with 22 expected failures, and lint, elab and the six proofs
passed. Coverage reached 99.9 % of lines and 98.4 % of branches over both
builds, with every cover point hit, and all 30 mutant rows were killed,
proved equivalent or waived. The run used 11,366 s of CPU time. A two-core
run was not made. Runs on two cores have taken about half the CPU time in
minutes, which puts this one near 95 minutes. The run before it, at
1d7192e, failed only because mutant row 7 no longer found its line, which
the scheduler's task-choice change had renamed. The row now names the
renamed line, with the same fault, and its test kills it.

## Release status

This tree is not release 1.0. These stand between it and the release:

- the BLER floor of the recommended setting at AL2, AL4, AL8 and AL16, a
  serious finding of the rule, for which two rules have been tried
  (known issues);
- the layout runs of `gsk_cand_buf`, `gsk_host`, `gsk_step_engine`,
  `gsk_enc_front`, `gsk_sched_jobs` and `gsk_sched_cands`, which have not
  passed `make pnr` (Layout).

The noise-only cycle target and the BLER gap target are missed and stay
listed with their best figures, which a release allows.

## Known issues

- The noise-only cycle target is missed at the recommended setting for AL1,
  AL2 and AL4 with A=40 (0.66 to 0.75 of a full decode in the core tests) and
  for AL4 with A=100 (0.86 to 0.91), on both builds. The core tests
  `test_noise_fraction`, `_al1`, `_al2` and `_a100` are expected failures,
  and so are the model tests `test_noise_cycles_al4`, `_al4_in_mixed_job`,
  `_al4_at_al4_point`, `_al4_at_al8_point`, `_al4_large_payload` and
  `_low_levels`. AL8 and AL16 meet it (0.31 to 0.40). The best noise-only
  path and the correct path near a level's crossing follow similar courses
  when both are divided by the LLR scale, so a limit that keeps the BLER
  stops noise late.
- Since the CRC gate was kept out of the CRC bits after the last payload
  bit, the BLER gap is 0.38 dB at AL4 and more than 0.55 dB at AL8, which
  misses the target of 0.3 dB (gap part of `make bler`, at 203578d). With
  the gate on those bits the gap was 0.14 / 0.22 dB, but the
  false-detection estimate was 3.0 to 3.4 times that of GATE_FACTOR 0 at
  L=8, 4 and 2, above the factor of 2 that the architecture allows. A
  second attempt with three looser limits lost exactly the same frames at
  every AL4 point it ran, so the loss comes from the hard tail and not from
  the limit. The recommended word 3 (11, 56, 32) was chosen with the gate
  on the tail and is kept as provisional (interface specification, decode
  descriptor).
- The recommended setting has a BLER floor at AL2, AL4, AL8 and AL16, a
  serious finding of the rule (BLER floor). Nearly every frame that the
  floating-point decoder keeps and the fixed-point decoder loses there is
  killed at the least reliable CRC bit after the last payload bit. Two rules
  have been tried against it, the CRC gate on every tail bit and the gate at
  the weakest tail bit only. Neither was adopted, because each raised the
  false-detection estimate above the factor of 2 that the architecture
  allows.
- The false-detection estimate is above the floating-point CA-SCL's by up
  to 2^(24-t), where t is the number of CRC bits after the last payload bit
  (21 for A up to 98, 17 above). This is the cost of killing at the
  interleaved CRC bits. At the recommended setting with one RNTI at L=8 it
  is 4.2e-7, 3.6e-6 and 3.9e-5 for A=40, 84 and 140 (AL4), against 4.8e-7,
  and four RNTIs give four times that (`python3 dv/bler/run_bler.py --parts
  false --false-frames 1000 --workers 2` at 203578d). No false detection was
  counted at the recommended setting.
- An abort closes the ring's part only of the occasions current when it
  starts. Closing jobs of later occasions that the abort withdrew must be
  posted again after re-enable, or the region waits for FORCE.
- The large `gsk_top` was last timed linked with its cores at 4ce2a19
  (+27.4 ps on the stream's `tready`, which the first-beat check decides
  from `tuser` in the same cycle). The ingest's shorter check, the host's
  discarded descriptor read and its read-error log entries came later. The
  small `gsk_top` has them all and meets 575 MHz with +95.3 ps at 7e457b5.
- Only `gsk_dma`, `gsk_err_ctrl` and `gsk_sched_dispatch` at the large
  build and `gsk_planner`, `gsk_rate_recovery`, `gsk_sequencer`,
  `gsk_psum`, `gsk_node_unit`, `gsk_path_ctrl` and `gsk_enc_rm` at the
  reduced configuration have passed `make pnr`, each at the tree given in
  the Layout table. `gsk_dma`
  (5206641), `gsk_err_ctrl` (6b6cc55), `gsk_planner` (f814cc6) and
  `gsk_sequencer` (16bb41c) passed with the port clock at 120 ps, before the
  port delays followed the unit's own clock tree. The RTL of `gsk_err_ctrl`
  has changed since its run (e16d6be), and so has that of
  `gsk_rate_recovery` since its run at c0bc8f9 (da5e2a2). None of these has
  been laid out again. After two runs each, these miss, with their best
  figures (Layout):
  - `gsk_cand_buf`, -109.2 ps setup after global routing on the stream's
    `tready` (467d1ef);
  - `gsk_sched_jobs`, -23.0 ps from `open_stop_i` to `close_mask_o`, and
    `gsk_sched_cands`, -7.0 ps from `alloc_i` to `job_busy_o`, after global
    routing (467d1ef);
  - `gsk_host` and `gsk_step_engine`, stopped in detailed routing in both
    runs, +15.4 and +0.4 ps after global routing (953d164). The host has
    changed since.

  `gsk_enc_front` has had one run, which missed by 8.9 ps after global
  routing between flops (467d1ef).
- The engine reset is made inside the block and can start low from a
  random initial state, with no falling edge. Verilator resets an
  asynchronous flop only on an edge, so the top-level bench writes the
  internal net `engine_rst_n` high before the first evaluation, beside
  `rst_ni`, and the reset then always falls before the first clock edge.
  Without it the address assertions of the RAM wrappers, which have no
  reset, failed at the first edge from the start states 0, 10 and 18 of
  the large build (`GSK_STATE_SEED`). This is a workaround in the bench for the simulator. Giving
  those assertions the engine reset would remove it and has not been done.
- In Verilator the gate-level netlist passes only with the models of its two
  flop cells in `dv/gl`, because the platform's sequential UDPs race.
- A `rst_ni` with AXI bursts outstanding expects the memory system to be reset
  with the block. Responses that arrive after the reset are not defined by the
  specification.
- The planner takes 131 cycles for the target code, because the plan-slot
  write port takes one entry a cycle. It is hidden behind rate recovery only
  in part.
- CI takes 28.4 minutes on 8 cores and 11,366 s of CPU time (8f8604c). On
  two cores it was not measured, and the CPU time puts it near 95 minutes,
  inside the 120-minute limit with little to spare.
- Coverage leaves the encoder's abort in the cycle a job is handed over
  uncovered. In `gsk_top` the host withdraws an encode job's valid in the
  cycle its ring's abort starts, so only a unit bench of the encoder could
  reach that arm, and none does. The default read arm of the fully mapped
  region block cannot be entered. The top-level abort tests
  (`dv/top/top_abort_tests.py`) reach the other arms that the last CI run
  left uncovered (the test plan lists them).
- The walk counter of the encoder's frozen-set walk still repeats the
  planner's, although both now share one pre-frozen function.
