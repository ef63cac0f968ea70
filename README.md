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
  (`THRESHOLD_RAMP`) for early termination.
- Polar encoder and rate matcher: CRC6 or CRC11 with parity-check bits and
  optional coded-bit interleaving for uplink control, CRC24C with RNTI
  scrambling and input interleaving for downlink loopback, N from 32 to N_MAX,
  E up to 8,192, and a 64-bit codeword stream whose open packet is closed
  with an abort flag on a ring abort or an engine reset.

The interface is specified in `doc/interface.rst`, the arithmetic and
microarchitecture in `doc/architecture.rst`, the test plan in
`doc/test_plan.rst` and the design review in `doc/design_review.rst`. Software
sees the block through `sw/include/gsk_regs.h`. The recommended values of
`THRESHOLD`, `CRC_GATE` and `THRESHOLD_RAMP` are in the decode descriptor
section of the interface specification.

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
| `make mutants` | 30 deliberate one-line RTL faults (`dv/mutants/mutants.tsv`), each applied to its own copy of the tree, which builds one testbench and runs only the tests named in its row |
| `make formal` | SymbiYosys proofs of the bank tables, the path manager and the job tracker |
| `make bler` | fixed-point model against a floating-point CA-SCL at the recommended descriptor values (outside CI) |
| `make synth` | ASAP7 synthesis with the OpenROAD flow and OpenSTA timing (outside CI) |

## Measured results

Every figure below was measured by the make target named with it. Cycle
counts come from Verilator simulation of the RTL.

| figure | large | small | requirement | target |
|---|---|---|---|---|
| target code (N=512, K=64, AL4), last LLR beat of the candidate to its record write, worst of three | 828 cycles | 929 cycles | 900 / 1,500 | `make test` (`test_top_latency`) |
| same code, decoder core alone, task to result | 680 cycles | 781 cycles | | `make test` (`test_latency_target`) |
| noise-only mean cycles over a full decode at the recommended values, one / four RNTIs | 0.549 / 0.462 | 0.566 / 0.506 | at most 0.60 | `make test` (`test_noise_fraction`) |
| same, CRC bits only, one / four RNTIs | 0.805 / 0.814 | 0.755 / 0.782 | reported | `make test` (`test_noise_fraction`) |
| busy fraction of the cores, 64-candidate blind set, mixed aggregation levels | 0.918 | 0.971 (one core) | at least 0.85 | `make test` (`test_top_busy_fraction`) |
| fixed-point model against floating-point CA-SCL at BLER 1e-2, AL4 / AL8 | 0.12 / 0.15 dB | | at most 0.3 dB | `make bler` |

`test_noise_fraction` decodes 24 noise-only candidates a row. The BLER run
decodes 2,000 frames a point at fixed seeds (N=512, K=64, L=8, QPSK over
AWGN, one RNTI) and took 2,344 s on a shared 8-core machine. The same run
decodes 2,000 noise-only AL4 candidates with one and with four RNTIs. None
was falsely detected, and the estimate from the measured per-bit kill
probability at the CRC bits is 1.9e-5 with one RNTI and 7.5e-5 with four,
against 1.9e-6 for the floating-point CA-SCL.

Synthesis on ASAP7 (`make synth`, the OpenROAD flow's synthesis, timed with
OpenSTA at the slow corner at 575 MHz, ideal clock and no wires, before
placement). The tree column says which version of the design each row was
measured on.

| top | build | cells | flops | worst slack | tree |
|---|---|---|---|---|---|
| `gsk_core` | large | 1,281,847 | 101,213 | -563.0 ps | before the core pipeline changes below |
| `gsk_rate_recovery` | large | 85,815 | 9,896 | +159.5 ps | with the row-organized staging array |
| `gsk_rate_recovery` | large | 128,383 | 9,954 | +184.4 ps | before the staging array was rebuilt |
| `gsk_host` | large | 31,721 | 5,025 | +234.5 ps | before the encoder, the CRC rule fields and the release counting |
| `gsk_planner` | large | 49,654 | 5,875 | +705.1 ps | current (unchanged since) |
| `gsk_cand_buf` | large | 13,512 | 2,291 | -270.2 ps | before the error-injection and logging changes |
| `gsk_dma` | large | 7,974 | 1,164 | +183.5 ps | current (unchanged since) |

The large core run took 97 minutes with a peak of 4.5 GB. Its failing paths
were the stage-memory read address, the partial-sum bank writes, the parity
tree behind the stage-memory read and the node-size decode in front of the
node sums. Each of them has been moved behind a register since, without
adding a cycle, and the core has not been timed again. The small core and
`gsk_top` of either build have not been synthesized on the current tree.

`make formal` proves the job tracker's exactly-once, in-order completion
(k-induction, depth 12), the bank tables' reference counts (k-induction, depth
4, at L=4 and three stages) and the path manager's active-path count with the
bank table (PDR, unbounded, cancel held off), each with a bounded check beside
it. These passed on the tree before the encoder and the CRC rule fields were
added. Since then only the bounded check of the path manager (depth 20) has
been run, and it passed.

CI (`.ci/run` on a clean clone with an empty HOME) took 22.5 minutes on
8 cores: `make lint test elab` 9.5 minutes (480 tests passed, 8 expected
failures from the review of the CRC rule) and `make mutants` 13 minutes, most
of it one eqy proof of a waived mutant (28 of 30 killed, proved equivalent or
waived, 2 known survivors). It used 7,470 s of CPU time in all, so a 2-core
machine needs at least an hour. The run with two pytest workers has not been
timed.

## Known issues

- The large decoder core missed 575 MHz by 563 ps before placement, and the
  fixes for its failing paths have not been timed. `gsk_top` has not been
  synthesized on the current tree, nor has the encoder on its own.
- `gsk_cand_buf` misses 575 MHz by 270 ps on a combinational path from
  `region_cfg_i` to `malformed_o` through the LLR ingest. Registering the event
  outputs fixes the path but delays the malformed and stale counters by one
  cycle, which the top-level tests reject, so it was not taken.
- The recommended descriptor values kill some correct paths with the rising
  threshold, so the fixed-point BLER curves flatten near 1e-2 (AL4 is at
  exactly 1.00 % at -4.25 dB). One more error in the BLER run could move a
  crossing to the next grid point. The threshold kill is no longer exact once
  `THRESHOLD_RAMP` is not 0.
- At `CRC_GATE` 8 the false-detection estimate for four RNTIs is 7.5e-5,
  about 40 times the floating-point CA-SCL's 1.9e-6. None was counted in
  2,000 noise-only candidates.
- The noise-only target is met only for AL4 candidates decoded at the AL4
  values. In the budget model, AL4 noise-only candidates in a job that mixes
  AL4 and AL8 (decoded at the AL8 values) stop at 0.81 of a full decode on
  the large build, and AL8 noise-only candidates near their BLER 1e-2 point
  at 0.60 (large) and 0.65 (small), against 0.60 (design review E1). At the
  mixed-level values one of 40,000 AL4 noise-only candidates was reported
  with a random payload that checks (E4). One job per aggregation level, with
  AL8 values of their own, is the fix not yet made.
- The review's eight failing model cases for E1 to E4 stay in
  `dv/model/tests/test_model_rule_review.py` as expected failures.
- `CRC_GATE` above 127 never kills at a CRC bit, so with the threshold off a
  noise-only candidate can be reported with a random payload whose CRC
  checks. The descriptor accepts such a gate (design review E2).
- At L=1 with `CRC_GATE` above 0 the decoder does not equal SC decoding,
  because a CRC bit below the gate takes its expected value (design review
  E3). The reported payloads still check their CRC.
- The recommended values were evaluated only for N=512, K=64 at AL4 and AL8.
  The noise-only fractions of `test_noise_fraction` rest on 24 candidates a
  row.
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
- Two of the 30 mutants survive their tests and are listed as open rows in the
  table (`make mutants`): row 31 (a reset value in rate recovery's copy row
  counter, seen only on the channel write row while no write is valid, not
  proved equivalent) and row 34 (the encoder's puncturing pre-freeze bound
  made strict, which gives the same set at 4E = 3N for every N, not proved
  equivalent). They are reported but do not fail the target.
- The recovery-controller bench keeps every signal public, because with only
  its ports public an assertion (`watchdog_only_for_active_a`) fires before
  reset from a random initial state.
- CI takes about 22 minutes on 8 cores, against the ten minutes aimed at.
  The mutant target waits on the eqy proofs of the waived rows, and the
  top-level builds of both builds dominate the tests.
- Coverage is not measured yet, `make formal` is not part of CI, and no layout
  has been run.
