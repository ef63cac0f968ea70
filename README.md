# Gresik-SCL

Gresik-SCL is a 5G NR polar codec block in SystemVerilog. It searches PDCCH
candidates blindly with a CRC-aided successive-cancellation list decoder (list
size up to 8) with early termination, and it encodes uplink control
information with rate matching. Polar coding, rate matching and CRCs follow
TS 38.212 as py3gpp implements them. The documents are in `doc/`:
`interface.rst` (the specification), `architecture.rst`, `test_plan.rst`,
`design_review.rst` and `implementation.rst` (synthesis and layout).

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
- AXI4-Lite registers (`sw/include/gsk_regs.h`), two job rings (urgent and
  normal) with completion rings, one level interrupt and a dispatch stage
  each, so a job waiting for the scheduler or the encoder never holds the
  other ring. Descriptor validation with error records, an 8-entry error log
  of bus, stream, memory and watchdog errors, and an AXI4 128-bit manager
  whose bursts never cross 4 KiB. Its read side takes 8 reads on 8 IDs, but
  the block keeps at most 2 outstanding (known issues).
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
  not) and occasion tags at one beat a cycle in any CCE order, as a CCE's
  hold-off is decided in one cycle at the head of the input slice and shown
  in STATUS. SECDED candidate buffer with background scrubbing
  (`CNT_SCRUB_PASSES`) and error injection at any bit of the code word.
- Occasion release across both rings: a ring mask per region, a closing job
  per ring of the mask (which may carry no candidate), overlapping regions
  refused, occasion counters that survive the engine soft reset, and a FORCE
  that names the occasion it releases. Jobs posted in the order of their
  occasions' last CCEs on the stream never wait on each other.
- Blind search over candidates and payload sizes, shared rate recovery and
  planning, least-loaded dispatch to the cores, withdrawal after a detection.
  Min-sum SCL with rate-0, repetition, rate-1 and SPC nodes, lock-step
  copy-on-write stage banks, pipelined 2L-to-L selection and CRC bits checked
  against their expected values with RNTI masks.
- Early termination by a limit that scales with the sum of the candidate's
  recovered LLR magnitudes and rises along the decode (`BASE_FACTOR`,
  `SLOPE_FACTOR`), and a CRC gate on that scale (`GATE_FACTOR`) on the CRC
  bits before the last payload bit, one recommended setting for every level,
  code length and payload size (interface specification, Decode descriptor).
- Polar encoder and rate matcher: CRC6 or CRC11 with parity-check bits and
  optional coded-bit interleaving for uplink control, CRC24C with RNTI
  scrambling and input interleaving for downlink loopback, N from 32 to N_MAX,
  E up to 8,192, and a 64-bit codeword stream whose open packet is closed
  with an abort flag on a ring abort or an engine reset.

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
- The AXI4-Lite master, the AXI4 subordinate and the codeword receiver are
  reset with the block, and the demapper is reset with it or resumes at the
  first beat of a CCE. At `rst_ni` the beats in the stream's input slice and
  a write with only one of its AW and W handshakes done are lost, and an
  open codeword packet is cut without `tlast` (interface specification,
  Ports and Resets).
- SCRUB_INTERVAL resets to 0x1000, at which a pass over the candidate buffer
  takes 8,390,656 cycles on the large build and 2,097,664 on the small one,
  longer than any occasion. Software that wants live slots scrubbed writes a
  smaller interval (interface specification, Scrubbing).

## Running

The checks need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys
and eqy, and the OpenROAD flow, whose `flow` directory `FLOW_HOME` names.
`.ci/run` installs what it needs on Debian and runs every check of CI.

```
python3 -m pip install -r dv/requirements.txt
make lint test coverage elab formal mutants
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | model, unit, core-level and top-level tests on both builds, built with coverage counters |
| `make coverage` | line, branch and cover-point coverage of `rtl/` from the data of the last `make test` |
| `make elab` | Yosys checks for latches, loops, undriven and multiply driven nets, and prints every `gsk_top` output that is not a flop or constant or that an input reaches |
| `make formal` | SymbiYosys proofs of the bank tables, the path manager and the job tracker |
| `make mutants` | 30 drawn one-line RTL faults (`dv/mutants/mutants.tsv`) and 2 placed by hand on the scrubber (`directed.tsv`), deliberate test bugs each applied to its own copy and run against the tests of its row or proved equivalent |
| `make bler` | fixed-point model against two floating-point references (outside CI) |
| `make synth` | ASAP7 synthesis of the core and of `gsk_top`, and OpenSTA timing of the linked netlists (outside CI) |
| `make pnr` | layout of every unit and of the own logic of the core, the encoder and `gsk_top`, one at a time, each checked by `syn/pnr_check.py` (outside CI); `make pnr-gsk_dma` runs one unit |
| `make gl` | gate-level tests of the reduced `gsk_top` netlist in Verilator and in Icarus from X (outside CI) |

`make pnr` lays out units up to 40,000 cells whole at the large build, the
larger ones at the reduced configuration (`gsk_pkg::GskCfgReduced`), and the
scheduler, encoder and core by submodule. The logic that the core, the
encoder and `gsk_top` hold outside those parts is laid out at the large
build in runs of its own (`make pnr-gsk_core`), with the parts cut out, so
every cell of the design is in one layout (synthesis and layout note, Units
and sizes). A run fails on an open net, a router violation, a negative
setup, hold, recovery or removal slack at either corner, a clock other than
the stated one, a port without both delays, or an unclocked or
unconstrained pin.

## Measured results

Each figure was measured by the make target or command in its row, on the
tree (commit) in its row, at 575 MHz for synthesis and layout. Cycles come
from Verilator simulation of the RTL at the recommended setting (BASE_FACTOR
11, SLOPE_FACTOR 56, GATE_FACTOR 32). The test plan, the synthesis and
layout note and the microarchitecture specification (Measured results) give
the runs in full.

| figure | large | small | target | make target | tree |
|---|---|---|---|---|---|
| target code (N=512, K=64, AL4), last LLR beat of the candidate to its record write, worst of three | 829 cycles | 930 cycles | at most 900 / 1,500 cycles | `make test` (`test_top_latency`) | 0be814d |
| noise-only mean cycles over a full decode, A=40, one / four RNTIs, AL1 | 0.747 / 0.727 | 0.749 / 0.714 | at most 0.60 | `make test` (`test_noise_fraction_al1`, expected failure) | 0be814d |
| same, AL2 | 0.740 / 0.745 | 0.672 / 0.715 | at most 0.60 | `make test` (`test_noise_fraction_al2`, expected failure) | 0be814d |
| same, AL4 | 0.706 / 0.674 | 0.672 / 0.664 | at most 0.60 | `make test` (`test_noise_fraction`, expected failure) | 0be814d |
| same, AL8 | 0.335 / 0.319 | 0.403 / 0.376 | at most 0.60 | `make test` (`test_noise_fraction_al8`) | 0be814d |
| same, AL16 | 0.310 / 0.317 | 0.375 / 0.380 | at most 0.60 | `make test` (`test_noise_fraction_al16`) | 0be814d |
| same, AL4 with A=100 | 0.894 / 0.914 | 0.863 / 0.876 | at most 0.60 | `make test` (`test_noise_fraction_a100`, expected failure) | 0be814d |
| noise-only over full mean CYCLES, mixed 64-candidate blind set, one RNTI | 0.638 (397.1 / 622.9) | 0.621 (424.7 / 683.5) | reported | `make test` (`test_top_noise_mixed`) | 0be814d |
| most reads outstanding on `m_axi`, 12 encode / decode jobs a ring, read latency 300 to 400 cycles | 2 / 1 | 2 / 1 | 8 | `make test` (`test_top_read_depth`, `_decode`, expected failures) | 0be814d |
| busy fraction of the cores, 64-candidate blind set, mixed aggregation levels | 0.984 | 1.000 (one core) | at least 0.85 | `make test` (`test_top_busy_fraction`) | 0be814d |
| model noise-only mean cycles over a full decode, range over the noise part's conditions (69 at L=8, 57 at L=4) | 0.11 to 0.94 | 0.18 to 0.85 | at most 0.60 | noise part of `make bler` | 5817b23, 13 of the L=4 conditions at 1ff48c7 |
| fixed-point model against floating-point CA-SCL at BLER 1e-2, AL1 / AL2 / AL4 / AL8 / AL16, L=8 | -0.11 / 0.32 / 0.38 / 0.55 / 0.41 dB | | at most 0.3 dB | `python3 dv/bler/run_bler.py --parts gap --workers 3` (the gap part of `make bler`, 2,000 frames a point) | f9f4b17 |
| same, against a floating-point decoder with the product's hard CRC rule (the arithmetic's own loss) | -0.22 / 0.01 / 0.02 / 0.06 / 0.14 dB | | at most 0.3 dB | same run | f9f4b17 |
| model BLER floor, points with fixed-point errors above the reference 0.3 dB lower, AL1 to AL16 | 0 above the hard-rule float (4,000 frames a point at AL8 and AL16, 2,000 elsewhere), 14 above the CA-SCL at AL2 to AL16 | | no floor against the hard-rule float | `--parts floor --floor-frames 2000`, and `--levels 16,8 --floor-frames 4000` | f9f4b17, d02ff43 |
| noiseless one-bit RNTI neighbours at the top level, one and four listed RNTIs | none reported, records equal to the model's | none reported, records equal to the model's | never reported | `make test` (`test_top_rnti_neighbours_one`, `_four`) | 0be814d |
| model false-detection estimate, one RNTI, AL4, A=40 / 84 / 140 | 4.2e-7 / 3.6e-6 / 3.9e-5 | | reported (floating-point CA-SCL 4.8e-7) | `python3 dv/bler/run_bler.py --parts false --false-frames 1000 --workers 2` (the false part of `make bler`) | 203578d |
| RTL line / branch coverage after exclusions (both builds together 4,586 of 4,588 lines / 98.5 %) | 99.9 % / 98.3 % | 99.9 % / 98.3 % | at least 90 % | `make coverage` | 0be814d |
| test-plan cover points hit | 30 of 30 | 28 of 28 | every point | `make coverage` | 0be814d |
| mutant rows killed / proved equivalent / waived | 25 / 3 / 2 of 30 drawn, and 2 of 2 placed by hand killed | | 30, at most 2 waived | `make mutants` | 0be814d |
| worst slack of `gsk_top` linked with its cores, slow corner before placement | +83.4 ps | +225.3 ps | 575 MHz met | `make synth` (large), `make synth GSK_SYN_BUILD=small` | large: 6545e36; small: top 4604ae2, core 3f6b4bc (known issues) |
| paths from an input to an output of the linked `gsk_top` | 0 | 0 | none | `make synth` | same |
| cells / flops of `gsk_top` linked with its cores | 3,018,883 / 247,507 | 538,824 / 59,943 | | `make synth` | same |
| runs of `make pnr` that pass this tree's sign-off check (units and own-logic runs, large build or reduced configuration) | 13 of 19 | | every run | `make pnr` | 960e8c0 |
| gate-level tests of the reduced `gsk_top` netlist in Icarus from X (`test_gl_from_x`, `test_gl_decode`) | 2 of 2 pass | | one top-level test, control outputs known from X | `make gl-x` and the Icarus run of `make gl-sim` | e6bcdcd |

The model rows are of older trees and were not run again, as each takes
hours. The model's decoders changed after f9f4b17 only by sharing their
CRC-bit rule in one function, and 77,400 decodes of the same frames (fixed
and floating point, one and four RNTIs, signal and noise) gave identical
results before and after that change.

## Release status

Release 1.0 (tag `v1.0`) sends wrong parity-check bits in some uplink CRC6
codewords (A = 12 to 19 at N = 64 and 128, where a parity-check bit follows
another of its class). This tree mends that and is not tagged. On it
`.ci/run` (0be814d, clean clone, empty HOME, 8 cores, beside three to four
layouts) passed in 46.3 minutes and 13,149 s of CPU time: 2,245 tests passed
with 26 expected failures, lint, elab and the six proofs passed, coverage
gave the figures above, and all 32 mutant rows were killed, proved
equivalent or waived. The commits after that run change documents and
comments, and move the candidate buffer's macro channel into its own block
of the layout settings with the same value.

The misses are listed under Known issues with their best figures: the
noise-only cycle target at AL1, AL2 and AL4, the BLER gap at AL2 to AL16,
the reads outstanding on `m_axi`, the layout runs not made on this tree's
check, the reset nets between units, and the paths that no single layout
holds.

## Known issues

- The noise-only cycle target is missed for AL1, AL2 and AL4 with A=40
  (0.66 to 0.75 of a full decode in the core tests) and AL4 with A=100
  (0.86 to 0.91) on both builds, while AL8 and AL16 meet it (0.31 to 0.40).
  Near a level's crossing the best noise-only path follows the correct one
  once both are divided by the LLR scale, so a limit that keeps the BLER
  stops noise late.
- The BLER gap against the floating-point CA-SCL misses 0.3 dB at AL2 to
  AL16 (0.32, 0.38, 0.55 and 0.41 dB), with a floor above the CA-SCL. Both
  come from the hard rule at the RNTI-scrambled CRC bits (design review,
  Review of a forked tail). The fixed-point decoder is within 0.14 dB of a
  floating-point decoder with that rule and has no floor of its own.
- The false-detection estimate exceeds the floating-point CA-SCL's by up to
  2^(24-t) (t CRC bits after the last payload bit, 21 for A up to 98, 17
  above), as the decoder kills at the interleaved CRC bits. Four RNTIs give
  four times the figures above. None was counted at the recommended setting.
- The small `gsk_top` was last timed linked with its cores at 4604ae2
  (+225.3 ps), before the parity-check mend of the encoder front and the
  move of the bank tables into the step engine and partial sums. The
  synthesis of `gsk_enc` at e6bcdcd, whose encoder RTL this tree keeps,
  meets with +322.9 ps at the small build.
- 13 of the 19 runs of `make pnr` pass this tree's sign-off check on its
  RTL, among them the candidate buffer and the own logic of the core, the
  encoder and `gsk_top`. `gsk_rate_recovery`, `gsk_planner`,
  `gsk_sched_cands`, `gsk_sched_jobs` and `gsk_enc_front` were not laid out
  again for lack of time, as each needs 7 to 13 GB in detailed routing.
  Their RTL and settings are this tree's, and their last runs passed the
  former check (setup, hold, recovery, removal, router violations and open
  nets), but not yet the clock, port and constraint rules. `gsk_host` has
  no passing run. Its run on this tree had no violation at 20 % of its
  first detailed-routing pass, at 13.7 GB on three threads, when it was
  stopped to free memory (synthesis and layout note, Results). A full
  `make pnr` was therefore not run.
- The Verilator runs of `make gl` were not made on this tree, where the
  Icarus runs pass. The netlist run has not passed since 7e457b5, as its
  build was stopped for lack of memory beside layouts. It passes only with
  two flop cell models in `dv/gl`, as the platform's UDPs race.
- Review rows without a test: a FORCE in the cycle a job is taken (FR3), a
  release in the cancel of a higher size (WD3), an error record decided at
  a size above 0 (WD5), a candidate whose CCEs are held back past the
  release (WD6), the exact cycle that keeps a record at a release (WD7),
  and the scrub counts lost in the engine soft reset's isolation (SC5)
  (design review).
- The release of `rst_ni` and of the engine reset is timed as recovery and
  removal inside the layouts only. The nets that carry both resets between
  the units of `gsk_top`, which reach every flop of both cores, lie in no
  layout, and each unit's port leaves a third of the period for them
  (design review, RT1).
- Some ports between units are combinational on both sides, such as the
  step engine's command handshake with the sequencer and the partial sums'
  load inputs, and the own-logic runs hold input-to-output paths between
  their parts. Each layout gives such a port a third of the period outside,
  so the whole path is timed only by `make synth`, before placement. The
  same holds for the bank tables' allocation path at L=8, as the step
  engine and partial sums are laid out at the reduced configuration
  (design review, LP4 and LP7).
- The block keeps at most 2 reads outstanding on `m_axi`, where the
  requirements ask for 8. With 12 encode jobs queued on each ring and a
  read latency of 300 to 400 cycles it reaches 2 on both builds, and with
  decode jobs 1 (`test_top_read_depth`, `test_top_read_depth_decode`,
  expected failures). The one descriptor reader that both rings share waits
  for each descriptor and candidate table before it reads the next, and the
  encoder waits for its own payload, so only the DMA engine's unit test
  reaches 8.
- The planner takes 131 cycles for the target code, as the plan-slot write
  port takes one entry a cycle, and rate recovery hides it only in part.
- CI was not timed on two cores. The 0be814d run used 13,149 s of CPU time
  (user and system, `/usr/bin/time`) beside three to four layouts, against
  5,836 s for the c12ffc4 run beside two, so a two-core run may take from
  about 50 minutes to near the two hours that CI may take.
- The default read arm of the fully mapped region block cannot be entered
  (test plan, Coverage).
- The walk counter of the encoder's frozen-set walk still repeats the
  planner's, although both now share one pre-frozen function.
