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
- Registered ports: every output of `gsk_top` leaves a flop or is a constant,
  and no input reaches an output in the same cycle (`make elab` checks both,
  `make synth` checks the second on the netlist):

  | outputs | driven by |
  |---|---|
  | `s_axil_awready`, `wready`, `arready`, `bvalid`, `bresp`, `rvalid`, `rresp`, `rdata` | flops of the AXI4-Lite port (`gsk_host_axil`) |
  | `m_axi` AW and W channels, `bready` | register slices of the write side (`gsk_dma_wr`) |
  | `m_axi` AR channel, `rready` | register slices of the read side (`gsk_dma_rd`) |
  | `m_axi_awlock`, `m_axi_arlock` | constant 0 (`gsk_top`) |
  | `m_axis_cw_*` | output register of the codeword stream (`gsk_enc_out`) |
  | `s_axis_llr_tready` | two-beat input slice of the LLR stream (`gsk_llr_slice`) |
  | `irq_o` | interrupt flops of the register file (`gsk_host_regs`) |
- AXI4-Stream LLR input with CORESET regions (1 to 3 symbols, interleaved or
  not), occasion tags, SECDED candidate buffer with background scrubbing
  (passes counted in `CNT_SCRUB_PASSES`) and error injection at any bit of the
  code word. A CCE's hold-off is decided in one cycle at the head of the input
  slice, so the stream runs at one beat a cycle in any CCE order, and STATUS
  shows why the stream is held and which CCE waits.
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
`doc/test_plan.rst` and the design review in `doc/design_review.rst`.
Synthesis, layout, gate-level and error-rate runs are described in the
synthesis and layout note, `doc/implementation.rst`. Software sees the block
through `sw/include/gsk_regs.h`. The recommended values of `BASE_FACTOR`,
`SLOPE_FACTOR` and `GATE_FACTOR` are in the decode descriptor section of the
interface specification.

## Usage rules

- Each ring posts its decode jobs in the order in which the last CCEs of
  their occasions arrive on the LLR stream, across regions as well as within
  one. Every ring of a region's RING_MASK closes its part of each occasion
  with a job flagged LAST_OF_OCCASION, posted after its other jobs of that
  occasion (interface specification, Release and Posting order).
- A ring abort closes the ring's part of the occasions current when it
  starts and of no later one. Closing jobs of later occasions that the abort
  withdrew are posted again, in posting order, or the region waits for
  FORCE (interface specification, Abort and re-enable).
- The AXI4-Lite master is reset with the block, and the demapper is reset
  with it or resumes at the first beat of a CCE. At `rst_ni` the beats in
  the stream's input slice and a write with only one of its AW and W
  handshakes done are lost (interface specification, Ports and Resets).

## Running

The checks run on a Debian machine with Verilator 5.052, slang, Yosys with
`read_slang`, SymbiYosys and eqy on the path, and the OpenROAD flow, whose
`flow` directory `FLOW_HOME` must name. Python packages are pinned in
`dv/requirements.txt`. `.ci/run` installs what it needs and runs every check
of CI.

```
python3 -m pip install -r dv/requirements.txt
make lint test coverage elab formal mutants
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | model, unit, core-level and top-level tests on both builds, every testbench built with coverage counters |
| `make coverage` | line, branch and cover-point coverage of `rtl/` from the data that the last `make test` left, per build and in total (`dv/coverage`) |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets, and that every output of `gsk_top` is driven by a flop or a constant through wiring only, with no input reaching an output, printing each port that breaks it |
| `make formal` | SymbiYosys proofs of the bank tables, the path manager and the job tracker |
| `make mutants` | 30 deliberate one-line RTL faults (`dv/mutants/mutants.tsv`), each applied to its own copy of the tree, which builds one testbench and runs only the tests named in its row, or proves the copy equivalent (`make mutant-proofs` and `make mutant-runs` are its two halves) |
| `make bler` | fixed-point model against a floating-point CA-SCL and a floating-point decoder with the product's hard CRC rule: gap, BLER floor, RNTI-neighbour rate, noise-only cycles and false-detection estimate at the recommended setting (outside CI) |
| `make synth` | ASAP7 synthesis with the OpenROAD flow, the core once and `gsk_top` with its cores as black boxes, and OpenSTA timing of the linked netlists, which fails on any path from an input other than the clock and `rst_ni` to an output (outside CI) |
| `make pnr` | layout of every unit with the OpenROAD flow, one at a time, each checked by `syn/pnr_check.py` (outside CI); `make pnr-gsk_dma` runs one unit |
| `make gl` | gate-level tests of the synthesized `gsk_top` at the reduced configuration, in Verilator and in Icarus from X (outside CI) |

`make pnr` lays out units up to 40,000 cells whole at the large build, and
larger units at the reduced configuration (`gsk_pkg::GskCfgReduced`: L=2,
one core, 4 elements per path, N_MAX 128), the scheduler, the encoder and the
core submodule by submodule. The synthesis and layout note (Units and sizes)
lists every unit and how it is laid out.

## Measured results

Each figure was measured by the make target or command in its row, on the
tree (commit) in its row. Cycle counts come from Verilator simulation of the
RTL at the recommended setting (BASE_FACTOR 11, SLOPE_FACTOR 56, GATE_FACTOR
32), with the CRC gate kept out of the CRC bits after the last payload bit.
Synthesis and layout are timed at 575 MHz. The synthesis and layout note
gives those runs, the gate-level runs and the error-rate runs in full.

| figure | large | small | target | make target | tree |
|---|---|---|---|---|---|
| target code (N=512, K=64, AL4), last LLR beat of the candidate to its record write, worst of three | 829 cycles | 930 cycles | at most 900 / 1,500 cycles | `make test` (`test_top_latency`) | c27a172 |
| same code, decoder core alone, task to result | 680 cycles | 781 cycles | reported | `make test` (`test_latency_target`) | c27a172 |
| noise-only mean cycles over a full decode, A=40, one / four RNTIs, AL1 | 0.747 / 0.727 | 0.749 / 0.714 | at most 0.60 | `make test` (`test_noise_fraction_al1`, expected failure) | c27a172 |
| same, AL2 | 0.740 / 0.745 | 0.672 / 0.715 | at most 0.60 | `make test` (`test_noise_fraction_al2`, expected failure) | c27a172 |
| same, AL4 | 0.706 / 0.674 | 0.672 / 0.664 | at most 0.60 | `make test` (`test_noise_fraction`, expected failure) | c27a172 |
| same, AL8 | 0.335 / 0.319 | 0.403 / 0.376 | at most 0.60 | `make test` (`test_noise_fraction_al8`) | c27a172 |
| same, AL16 | 0.310 / 0.317 | 0.375 / 0.380 | at most 0.60 | `make test` (`test_noise_fraction_al16`) | c27a172 |
| same, AL4 with A=100 | 0.894 / 0.914 | 0.863 / 0.876 | at most 0.60 | `make test` (`test_noise_fraction_a100`, expected failure) | c27a172 |
| AL4 noise-only with CRC kills only, one / four RNTIs | 0.805 / 0.814 | 0.755 / 0.782 | reported | `make test` (`test_noise_fraction`) | c27a172 |
| noise-only over full mean CYCLES, mixed 64-candidate blind set, one RNTI | 0.638 (397.1 / 622.9) | 0.621 (424.7 / 683.5) | reported | `make test` (`test_top_noise_mixed`) | c27a172 |
| busy fraction of the cores, 64-candidate blind set, mixed aggregation levels | 0.984 | 1.000 (one core) | at least 0.85 | `make test` (`test_top_busy_fraction`) | c27a172 |
| model noise-only mean cycles over a full decode, range over the noise part's conditions (69 at L=8, 57 at L=4) | 0.11 to 0.94 | 0.18 to 0.85 | at most 0.60 | noise part of `make bler` | 5817b23, 13 of the L=4 conditions at 1ff48c7 |
| fixed-point model against floating-point CA-SCL at BLER 1e-2, AL1 / AL2 / AL4 / AL8 / AL16, L=8 | -0.11 / 0.32 / 0.38 / 0.55 / 0.41 dB | | at most 0.3 dB | `python3 dv/bler/run_bler.py --parts gap --workers 3` (the gap part of `make bler`, 2,000 frames a point) | f9f4b17 |
| same, against a floating-point decoder with the product's hard CRC rule (the arithmetic's own loss) | -0.22 / 0.01 / 0.02 / 0.06 / 0.14 dB | | at most 0.3 dB | same run | f9f4b17 |
| model BLER floor, points with fixed-point errors above the reference 0.3 dB lower, AL1 to AL16 | 0 above the hard-rule float (4,000 frames a point at AL8 and AL16, 2,000 elsewhere), 14 above the CA-SCL at AL2 to AL16 | | no floor against the hard-rule float | `--parts floor --floor-frames 2000`, and `--levels 16,8 --floor-frames 4000` | f9f4b17, d02ff43 |
| one-bit RNTI neighbour's DCI reported as the listed RNTI's, every scrambled CRC bit, at each level's crossing / 3 dB above | 0 / 0 of 3,200 a level (CA-SCL 5 to 40 / 7 to 85) | | reported | `--parts neighbour --neighbour-frames 200` (200 frames a bit) | f9f4b17 |
| noiseless one-bit RNTI neighbours at the top level, one and four listed RNTIs | none reported, records equal to the model's | none reported, records equal to the model's | never reported | `make test` (`test_top_rnti_neighbours_one`, `_four`) | f185b86 |
| model false-detection estimate, one RNTI, AL4, A=40 / 84 / 140 | 4.2e-7 / 3.6e-6 / 3.9e-5 | | reported (floating-point CA-SCL 4.8e-7) | `python3 dv/bler/run_bler.py --parts false --false-frames 1000 --workers 2` (the false part of `make bler`) | 203578d |
| RTL line coverage after exclusions (both builds together 99.9 %) | 99.8 % | 99.9 % | at least 90 % | `make coverage` | c27a172 |
| RTL branch coverage after exclusions (both builds together 98.5 %) | 98.3 % | 98.3 % | at least 90 % | `make coverage` | c27a172 |
| test-plan cover points hit | 30 of 30 | 28 of 28 | every point | `make coverage` | c27a172 |
| mutant rows killed / proved equivalent / waived | 25 / 3 / 2 of 30 | | 30, at most 2 waived | `make mutants` | c27a172 |
| worst slack of `gsk_top` linked with its cores, slow corner before placement | +128.7 ps | +128.6 ps | 575 MHz met | `make synth` | top 2dca894, large core ea813fb, small core c27a172 |
| paths from an input to an output of the linked `gsk_top` | 0 | 0 | none | `make synth` | same |
| cells / flops of `gsk_top` linked with its cores | 2,995,823 / 247,459 | 543,138 / 59,895 | | `make synth` | same |
| units laid out that pass `make pnr` (large build or reduced configuration, per unit) | 11 of 16 | | every unit | `make pnr` | per unit, 5206641 to ea813fb |
| gate-level tests of the reduced `gsk_top` netlist in Icarus from X (`test_gl_from_x`, `test_gl_decode`) | 2 of 2 pass | | one top-level test, control outputs known from X | `make gl-x` and the Icarus run of `make gl-sim` | c27a172 |

The noise-fraction tests decode 24 noise-only candidates a row near each
level's crossing, and the small build runs them at L=4. The test plan gives
the CRC-kills-only figures of the other levels. The blind-set row divides the
mean CYCLES of its noise-only candidates by that of full decodes of the same
candidates (both means in parentheses), with each level's noise at its
crossing. The microarchitecture specification (Measured results) gives the
other figures of the model, with what was and was not run.

`make formal` proves the job tracker's exactly-once, in-order completion
(k-induction, depth 12), the bank tables' reference counts (k-induction,
depth 4, at L=4 and three stages) and the path manager's active-path count
with the bank table (PDR, unbounded, cancel held off), each with a bounded
check beside it. Mutant rows 21, 31 and 34 are proved equivalent, the last
two by SymbiYosys miters of the original and the mutated unit, and rows 20
and 26 are waived with their reasons, each proved equal by eqy with the
mutated register left unmatched.

## Release status

CI (`.ci/run` on a clean clone with an empty HOME) passed on 8 cores at
c27a172 in 24.6 minutes, beside a gate-level synthesis, using 8,917 s of CPU
time. In that run 2,159 tests passed with 22 expected failures, lint, elab
(with the port checks) and the six proofs passed, coverage met its targets,
and all 30 mutant rows were killed, proved equivalent or waived. A two-core
run was not made. The commits after c27a172 change documents, and one
model function shared by two model decoders, after which the model tests
passed.

This tree is not release 1.0. This stands between it and the release:

- the units that have not passed `make pnr` (known issues).

The noise-only cycle target and the BLER gap target are missed and stay
listed with their best figures, which a release allows.

## Known issues

- The noise-only cycle target is missed at the recommended setting for AL1,
  AL2 and AL4 with A=40 (0.66 to 0.75 of a full decode in the core tests) and
  for AL4 with A=100 (0.86 to 0.91), on both builds. AL8 and AL16 meet it
  (0.31 to 0.40). The core tests `test_noise_fraction`, `_al1`, `_al2` and
  `_a100` are expected failures, and so are the model tests
  `test_noise_cycles_al4`, `_al4_in_mixed_job`, `_al4_at_al4_point`,
  `_al4_at_al8_point`, `_al4_large_payload` and `_low_levels`. The best
  noise-only path and the correct path near a level's crossing follow similar
  courses when both are divided by the LLR scale, so a limit that keeps the
  BLER stops noise late.
- The BLER gap against the floating-point CA-SCL misses 0.3 dB at AL2,
  AL4, AL8 and AL16 (0.32, 0.38, 0.55 and 0.41 dB), and the fixed-point
  decoder has a floor above the CA-SCL there. Both are the cost of the hard
  rule at the RNTI-scrambled CRC bits, which the architecture keeps: a path
  that flips such a bit to match a listed RNTI is the codeword of the RNTI
  one bit away (design review, Review of a forked tail). A floating-point
  decoder with the same hard rule is 0.10 to 0.49 dB behind the CA-SCL, and
  the fixed-point decoder is within 0.14 dB of it at every level with no
  floor of its own. The floor part ran at 2,000 and 4,000 frames a point,
  not the 10,000 of its default.
- The false-detection estimate is above the floating-point CA-SCL's by up to
  2^(24-t), where t is the number of CRC bits after the last payload bit (21
  for A up to 98, 17 above), because the decoder kills at the interleaved CRC
  bits. Four RNTIs give four times the one-RNTI figures of the results table.
  No false detection was counted at the recommended setting.
- `make synth` timed both `gsk_top` builds on the registered ports, the top
  at 2dca894, which has this tree's top RTL. The large core was synthesized
  at ea813fb, whose core differs from this tree's only by the RAM wrappers'
  reset port, which only assertions read, and the small core at c27a172.
  The Verilator runs of `make gl` (the RTL and the netlist) last ran at
  7e457b5, before the registered ports. Both Icarus runs from X passed at
  c27a172.
- Eleven of the sixteen units of `make pnr` pass: `gsk_dma`,
  `gsk_err_ctrl` and `gsk_sched_dispatch` at the large build, and
  `gsk_planner`, `gsk_rate_recovery`, `gsk_sequencer`, `gsk_psum`,
  `gsk_node_unit`, `gsk_path_ctrl`, `gsk_enc_rm` and `gsk_step_engine` at
  the reduced configuration. `gsk_dma` (5206641), `gsk_err_ctrl` (6b6cc55),
  `gsk_planner` (f814cc6) and `gsk_sequencer` (16bb41c) passed with the port
  clock at 120 ps, before the port delays followed the unit's own clock
  tree. The RTL of `gsk_err_ctrl` (e16d6be) and `gsk_rate_recovery`
  (da5e2a2) has changed since its run. These have not passed, with their
  best figures (synthesis and layout note, Results):
  - `gsk_enc_front`, -8.9 ps (467d1ef) and -12.8 ps (c6482f1) setup after
    global routing in its two runs, the second on the CRC's 16-bit chunk
    update, which selects one of 16 intermediate states by the chunk's bit
    count. This is a miss after two attempts;
  - `gsk_cand_buf`, -109.2 ps on the stream's `tready` in two runs
    (467d1ef). The port is now registered (+246.2 ps in synthesis at
    42e56b8), and the third run met setup after global routing (+112.2 ps
    at 173e558) and was stopped before detailed routing;
  - `gsk_sched_jobs`, -23.0 ps from `open_stop_i` to `close_mask_o` in two
    runs (467d1ef). The output is now a flop (+263.9 ps in synthesis at
    b5cdf2f), and the third run met setup after global routing (+8.5 ps at
    173e558) and was stopped before detailed routing;
  - `gsk_sched_cands`, -7.0 ps from `alloc_i` to `job_busy_o` in two runs
    (467d1ef). With the output a flop, its third run met setup after global
    routing (+4.7 ps at 1b3cf1a) and was stopped before detailed routing;
  - `gsk_host`, stopped in detailed routing in two runs with thousands of
    violations (+15.4 ps after global routing at 953d164). It has changed
    since, and its third run, spread at 30 % (`syn/config.mk`), has not
    been made.
- At SCRUB_INTERVAL 0 the scrubber reads a word about every third idle cycle
  (a 512-word pass took 1,539 cycles on an idle small build), where the
  interface specification says that 0 scrubs on every idle cycle. Either the
  specification or the scrubber is to be changed, and no test checks the
  rate.
- In Verilator the gate-level netlist passes only with the models of its two
  flop cells in `dv/gl`, because the platform's sequential UDPs race.
- A `rst_ni` with AXI bursts outstanding expects the memory system to be
  reset with the block. Responses that arrive after the reset are not defined
  by the specification.
- The planner takes 131 cycles for the target code, because the plan-slot
  write port takes one entry a cycle. It is hidden behind rate recovery only
  in part.
- CI takes 24.6 minutes on 8 cores and 8,917 s of CPU time (c27a172). On two
  cores it was not measured. Earlier two-core runs took about half the CPU
  time in minutes, which puts it near 75 minutes, inside the 120-minute
  limit.
- Coverage leaves the encoder's abort in the cycle a job is handed over
  uncovered. In `gsk_top` the host withdraws an encode job's valid in the
  cycle its ring's abort starts, so only a unit bench of the encoder could
  reach that arm, and none does. The default read arm of the fully mapped
  region block cannot be entered. The top-level abort tests
  (`dv/top/top_abort_tests.py`) reach the other arms that the last CI run
  left uncovered (the test plan lists them).
- The walk counter of the encoder's frozen-set walk still repeats the
  planner's, although both now share one pre-frozen function.
