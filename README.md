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
  and one level interrupt each, descriptor validation with error records.
- AXI4 128-bit manager with 8 reads outstanding and bursts that never cross 4 KiB.
- AXI4-Stream LLR input with CORESET regions (1 to 3 symbols, interleaved or
  not), occasion tags, SECDED candidate buffer with background scrubbing and
  error injection at any bit of the code word.
- Blind search over candidates and payload sizes, shared rate recovery and
  planning, least-loaded dispatch to the cores, withdrawal after a detection.
- Min-sum SCL with rate-0, repetition, rate-1 and SPC nodes, lock-step
  copy-on-write stage banks, pipelined 2L-to-L selection, CRC bits checked
  against their expected values with RNTI masks, a reliability gate on CRC
  mismatches (`CRC_GATE`) and a metric threshold that rises along the decode
  (`THRESHOLD_RAMP`) for early termination, with a second threshold profile
  for the higher aggregation levels of a job (`HIGH_LEVEL`).
- Polar encoder and rate matcher: CRC6 or CRC11 with parity-check bits and
  optional coded-bit interleaving for uplink control, CRC24C with RNTI
  scrambling and input interleaving for downlink loopback, N from 32 to N_MAX,
  E up to 8,192, and a 64-bit codeword stream whose open packet is closed
  with an abort flag on a ring abort or an engine reset.

The interface is specified in `doc/interface.rst`, the arithmetic and
microarchitecture in `doc/architecture.rst`, the test plan in
`doc/test_plan.rst` and the design review in `doc/design_review.rst`. Software
sees the block through `sw/include/gsk_regs.h`. The recommended values of
`THRESHOLD`, `CRC_GATE`, `THRESHOLD_RAMP` and the second profile are in the
decode descriptor section of the interface specification.

## Running

The checks run on a Debian machine with Verilator 5.052, slang, Yosys with
`read_slang`, SymbiYosys, eqy and the OpenROAD flow on the path. Python
packages are pinned in `dv/requirements.txt`.

```
python3 -m pip install -r dv/requirements.txt
make lint test elab formal mutants
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | model, unit, core-level and top-level tests on both builds |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | 30 deliberate one-line RTL faults (`dv/mutants/mutants.tsv`), each applied to its own copy of the tree, which builds one testbench and runs only the tests named in its row, or proves the copy equivalent (`make mutant-proofs` and `make mutant-runs` are its two halves) |
| `make formal` | SymbiYosys proofs of the bank tables, the path manager and the job tracker |
| `make bler` | fixed-point model against a floating-point CA-SCL at the recommended descriptor values (outside CI) |
| `make synth` | ASAP7 synthesis with the OpenROAD flow, the core once and `gsk_top` with its cores as black boxes, and OpenSTA timing of the linked netlists (outside CI) |

## Measured results

Every figure below was measured by the make target named with it. Cycle
counts come from Verilator simulation of the RTL.

| figure | large | small | requirement | target |
|---|---|---|---|---|
| target code (N=512, K=64, AL4), last LLR beat of the candidate to its record write, worst of three | 828 cycles | 929 cycles | 900 / 1,500 | `make test` (`test_top_latency`) |
| same code, decoder core alone, task to result | 680 cycles | 781 cycles | | `make test` (`test_latency_target`) |
| AL4 noise-only mean cycles over a full decode at the AL4 values, one / four RNTIs | 0.549 / 0.462 | 0.566 / 0.506 | at most 0.60 | `make test` (`test_noise_fraction`) |
| same, CRC bits only, one / four RNTIs | 0.805 / 0.814 | 0.755 / 0.782 | reported | `make test` (`test_noise_fraction`) |
| AL8 noise-only mean cycles at the AL8 values, one / four RNTIs | 0.597 / 0.638 | 0.603 / 0.624 | at most 0.60 | `make test` (`test_noise_fraction_al8`, expected failure) |
| same, CRC bits only, one / four RNTIs | 0.807 / 0.811 | 0.759 / 0.793 | reported | `make test` (`test_noise_fraction_al8`) |
| busy fraction of the cores, 64-candidate blind set, mixed aggregation levels at the per-level values | 0.908 | 0.969 (one core) | at least 0.85 | `make test` (`test_top_busy_fraction`) |
| fixed-point model against floating-point CA-SCL at BLER 1e-2, AL4 / AL8, first and last crossing | 0.12 / 0.14 dB | | at most 0.3 dB | `make bler` |
| noise-only budgeted cycles in the model, 2,000 candidates, AL4 / AL8 | 0.488 / 0.647 | 0.539 / 0.683 | at most 0.60 | `make bler` |

The noise-fraction tests decode 24 noise-only candidates a row, AL4 at
-4.25 dB and AL8 at -7.0 dB (near each level's BLER 1e-2 point), and the
small build runs them at L=4. The BLER run decodes 2,000 frames a point at
fixed seeds (N=512, K=64, L=8, QPSK over AWGN, one RNTI) from the crossing
up to -2.0 dB, at the recommended values (490, 8, 12) for AL4 and
(565, 8, 12) for AL8, written (THRESHOLD, CRC_GATE, THRESHOLD_RAMP). Its
AL4 part took 772 s and its AL8 part 190 s (floating-point results taken
from the cache) on a shared 8-core machine. The fixed-point curves flatten
below 1e-2, at 0.50 to 0.90 % for AL4 and 0.80 % for AL8 from -5.0 to
-3.0 dB, where the floating-point decoder makes no error. None of the 2,000
noise-only candidates of each level was falsely detected. The estimate from
the measured per-bit kill probability at the CRC bits is 7.5e-5 (AL4) and
1.3e-4 (AL8) with four RNTIs, against 1.9e-6 for the floating-point CA-SCL.

Synthesis on ASAP7 (`make synth`, the OpenROAD flow's synthesis, timed with
OpenSTA at the slow corner at 575 MHz, ideal clock and no wires, before
placement). The decoder core is synthesized once in its own run, the
`gsk_top` run keeps both core instances as black boxes, and OpenSTA links the
two netlists, so the paths through the core ports are timed as in a flat
netlist. `make synth` does this for the large build, and
`make synth GSK_SYN_BUILD=small` for the small one. The tree column says which
version of the design each row was measured on.

| top | build | cells | flops | worst slack | tree |
|---|---|---|---|---|---|
| `gsk_top` | large | 2,981,851 | 245,849 | -99.6 ps | current except the encoder's CRC update |
| `gsk_top` | small | 523,574 | 58,304 | -84.6 ps | current |
| `gsk_core` | large | 1,316,273 | 101,964 | -99.6 ps | current |
| `gsk_core` | small | 265,473 | 26,858 | -84.6 ps | current |
| `gsk_enc` | large | 104,352 | 7,833 | +119.3 ps | before the CRC update and the prefix-counter change |
| `gsk_enc` | small | 74,572 | 5,747 | +216.8 ps | current |
| `gsk_cand_buf` | large | 14,071 | 2,411 | +181.3 ps | current |
| `gsk_cand_buf` | small | 10,588 | 1,799 | +233.0 ps | current |
| `gsk_rate_recovery` | large | 85,815 | 9,896 | +159.5 ps | with the row-organized staging array |
| `gsk_host` | large | 31,721 | 5,025 | +234.5 ps | before the encoder, the CRC rule fields and the release counting |
| `gsk_planner` | large | 49,654 | 5,875 | +705.1 ps | before the prefix-counter change |
| `gsk_dma` | large | 7,974 | 1,164 | +183.5 ps | current (unchanged since) |

Cell and flop counts are OpenSTA's leaf instances and registers, with the RAM
macros among them. The counts of `gsk_top` include both cores. Run times and
peak memory were taken with `/usr/bin/time -v` on a shared 8-core machine.

| run | large | small |
|---|---|---|
| `gsk_core` synthesis | 1 h 15 min, 4.4 GB | 12 min, 0.9 GB |
| `gsk_top` synthesis without the cores | 23 min, 2.8 GB | 17 min, 2.5 GB |
| timing of the linked netlists | 5 min, 10.5 GB | 1 min, 2.0 GB |

A flat large `gsk_top` run had not finished after 3 h 45 min at a peak of
9.8 GB, because it synthesized the same core twice. The flat small run took
52 minutes.

Three groups of paths fail, none of them between the core and the rest of
the design:

| start | end | large | small |
|---|---|---|---|
| `u_sequencer/node_size_log2_o` | `u_path_ctrl/head_q[23:26]` (threshold headroom) | -99.6 ps | -84.6 ps |
| `u_sched.u_dispatch/retry_valid_q[3]` | `u_sched.u_cands/rec_q` (candidate records) | -42.8 ps | met |
| `u_rate_recovery.u_order/emit_index_q[1]` | `u_rate_recovery.u_order/emit_index_q[5]`, through `u_gather` | -14.7 ps | met |

The large core by submodule, from the Yosys statistics of its hierarchical
netlist (modules under 1,000 gates are counted in their parent):

| submodule | cells | share | flops |
|---|---|---|---|
| stage LLR banks of stages 6 to 9 (32 `gsk_regarray`) | 482,152 | 36.6 % | 61,560 |
| step engine (`gsk_step_engine`, without its stage memory) | 242,701 | 18.4 % | 14,240 |
| stage select, bank crossbar and stages 0 to 5 (`gsk_stage_mem`) | 202,100 | 15.4 % | 4,080 |
| partial sums (`gsk_psum`) | 140,469 | 10.7 % | 8,286 |
| node unit (`gsk_node_unit`) | 126,315 | 9.6 % | 2,613 |
| path controller (`gsk_path_ctrl`) | 41,145 | 3.1 % | 3,194 |
| bank tables (2 `gsk_bank_table`) | 36,331 | 2.8 % | 1,296 |
| partial-sum banks of stage 9 (8 `gsk_regarray`) | 21,416 | 1.6 % | 4,104 |
| sorter (`gsk_sorter`) | 10,081 | 0.8 % | 682 |
| path selection and assignment | 6,781 | 0.5 % | 620 |
| task slots and small units (`gsk_core`) | 5,336 | 0.4 % | 1,168 |
| sequencer (`gsk_sequencer`) | 853 | 0.1 % | 85 |
| channel and plan slots (3 `gsk_ram_1r1w`, 31 macros) | 539 | 0.0 % | 5 |
| total | 1,316,219 | | 101,933 |

The stage LLR memory is half of the core. The banks, the stage select and the
crossbar that lets every path read any of the eight banks of a stage take
684,252 cells (52 %). A stored bit costs its flop, a hold multiplexer (the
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

`make formal` proves the job tracker's exactly-once, in-order completion
(k-induction, depth 12), the bank tables' reference counts (k-induction, depth
4, at L=4 and three stages) and the path manager's active-path count with the
bank table (PDR, unbounded, cancel held off), each with a bounded check beside
it. All six passed in the CI run below.

CI (`.ci/run` on a clean clone with an empty HOME) took 16.0 minutes on
8 cores, with two syntheses running beside it. The tests took 13.3 minutes
(555 passed, 23 expected failures from the reviews of the early-termination
rule), with lint, elab, `make formal` and the four mutant proofs beside them,
and the other 26 mutant runs 2.7 minutes after them (29 of 30 killed, proved
equivalent or waived, 1 known survivor). It used 5,851 s of CPU time, against
7,470 s before testbench builds went through ccache and the mutant proofs were
cut down.

A run of `.ci/run` on two cores (`taskset -c 0,1`, so that `nproc` gives 2,
pytest runs two workers and make runs three jobs) was started on the same
commit. After 33 minutes it had finished lint, elab, `make formal` and the
mutant proofs and 68 of the 132 simulation tests, and it was not waited
for. At the CPU time above, two cores need at least 49 minutes.

## Known issues

- AL8 misses the noise-only target. At the AL8 values (565, 8, 12) AL8
  noise-only candidates stop at 0.597 to 0.638 (large) and 0.603 to 0.624
  (small) of a full decode in the core test (`test_noise_fraction_al8`, an
  expected failure) and at 0.647 (large) and 0.683 (small) in the budget
  model over 2,000 candidates. AL8 values that
  meet 0.60, such as (555, 8, 13), keep the AL8 BLER above 1e-2 from -6.0 to
  -3.0 dB, and so do the former (560, 8, 12) values on the frames of
  `make bler` (design review L1). The architecture document has the
  trade-off table.
- The ramped threshold kills correct paths whose final metric would meet
  `THRESHOLD`, because the metric of a correct path grows with the LLR scale.
  The fixed-point BLER curves flatten at 0.50 to 0.90 % (AL4) and 0.80 % (AL8)
  above the crossing, where the floating-point CA-SCL makes no error, and
  AL16 candidates at the AL8 values lose 1.5 % or more at -8.0 dB (L1). The
  BLER target is met with little margin.
- The recommended values hold for N=512 only. With N_MAX 10 a candidate with
  N=1,024 starts below a negative limit, so even a clean codeword is never
  detected (L2).
- The noise-only target holds only near the Es/N0 and payload size at which
  each profile was chosen. AL4 noise-only candidates at -5.5 to -7.0 dB
  budget about 0.83 of a full decode, an AL4 task with A=100 about 0.91, AL1
  and AL2 candidates at the AL4 values 0.76 to 0.78 and AL16 candidates at the
  AL8 values about 0.80 (L3 to L5). Two profiles a job cannot give AL1, AL2,
  AL4, AL8 and AL16 values of their own.
- At L=1 the threshold ramp can kill a path whose final metric meets
  `THRESHOLD`, so L=1 equals SC decoding only with `THRESHOLD_RAMP` 0 (L6).
- `CRC_GATE` 127 is accepted but kills only at abs(lambda) 127 (L7).
- At `CRC_GATE` 8 the false-detection estimates for four RNTIs are 7.5e-5
  (AL4) and 1.3e-4 (AL8), 40 to 70 times the floating-point CA-SCL's 1.9e-6.
  None was counted in 2,000 noise-only candidates of each level, nor in the
  review's 40,000-candidate runs.
- The review's failing model cases stay in
  `dv/model/tests/test_model_rule_review.py` and
  `dv/model/tests/test_model_level_review.py` as expected failures.
- No test shows bits 21 to 23 of `THRESHOLD_HIGH`, because no ramp can bring
  such a limit down to the metrics of a decode.
- The design misses 575 MHz before placement on three groups of paths, in
  the path controller's threshold headroom (-99.6 ps large, -84.6 ps small),
  the scheduler's candidate records (-42.8 ps large) and rate recovery's
  output order (-14.7 ps large). The synthesis section lists them.
- In the candidate buffer a region register write and a scrub-interval
  write take effect one cycle later, because both are registered ahead of
  their checks.
- The path-manager testbench drives no CRC pass with a nonzero gate or ramp.
  The gate and the ramp are tested in the core-level and top-level tests.
- Within one ring, software must post the jobs of one region in occasion
  order. Otherwise the release waits until REGION_RELEASE.FORCE is written.
- A `rst_ni` with AXI bursts outstanding expects the memory system to be reset
  with the block. Responses that arrive after the reset are not defined by the
  specification.
- The planner takes 131 cycles for the target code, because the plan-slot
  write port takes one entry a cycle. It is hidden behind rate recovery only
  in part.
- One of the 30 mutants survives its test and is listed as an open row in the
  table (`make mutants`): row 34 (the encoder's puncturing pre-freeze bound
  made strict, which gives the same set at 4E = 3N for every N, not proved
  equivalent). It is reported but does not fail the target.
- The recovery-controller bench keeps every signal public, because with only
  its ports public an assertion (`watchdog_only_for_active_a`) fires before
  reset from a random initial state.
- CI takes 16 minutes on 8 cores, against the ten minutes aimed at. The
  top-level tests of both builds and the proof behind mutant row 20 (about
  9 minutes) set the length.The time of a whole run on two cores was
  not measured (more than 33 minutes for less than the test phase).
- Coverage is not measured yet, and no layout has been run.
