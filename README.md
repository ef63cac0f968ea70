# Gresik-SCL

Gresik-SCL is a 5G NR polar codec block in SystemVerilog. It decodes PDCCH
candidates with a CRC-aided successive-cancellation list decoder (list size up
to 8) with blind candidate search and early termination. A polar encoder with
rate matching for uplink control is planned but not built yet. Polar coding,
rate matching and CRCs follow TS 38.212 as py3gpp implements them.

```
              AXI4-Lite                              AXI4 manager (128-bit)
                 |                                        |
   +-------------v-------------+   descriptors   +--------v--------+
   | host interface, rings,    |<--------------->| DMA engine      |
   | job tracker, error log    |   records       +-----------------+
   +------+--------------^-----+
          | jobs         | candidate records, job done
   +------v--------------+-----+                 +-----------------+
   | blind-search scheduler    |                 | encoder and     |--> m_axis_cw
   | recovery controller       |                 | rate matcher    |    (idle, not built)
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
  not), occasion tags, SECDED candidate buffer with background scrubbing.
- Blind search over candidates and payload sizes, shared rate recovery and
  planning, least-loaded dispatch to the cores, withdrawal after a detection.
- Min-sum SCL with rate-0, repetition, rate-1 and SPC nodes, lock-step
  copy-on-write stage banks, pipelined 2L-to-L selection, hard-decision CRC
  bits with RNTI masks, metric-threshold early termination.

The interface is specified in `doc/interface.rst`, the arithmetic and
microarchitecture in `doc/architecture.rst`, the test plan in
`doc/test_plan.rst` and the design review in `doc/design_review.rst`. Software
sees the block through `sw/include/gsk_regs.h`.

## Running

The checks run on a Debian machine with Verilator 5.052, slang, Yosys with
`read_slang`, SymbiYosys and the OpenROAD flow on the path. Python packages are
pinned in `dv/requirements.txt`.

```
python3 -m pip install -r dv/requirements.txt
make lint test elab mutants
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | model, unit, core-level and top-level tests on both builds |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | 28 deliberate one-line RTL faults (`dv/mutants/mutants.tsv`), each applied to a copy of the tree and run against its catching test |
| `make formal` | SymbiYosys proofs of the bank tables, the path manager and the job tracker (outside CI) |
| `make bler` | fixed-point model against a floating-point CA-SCL (outside CI) |
| `make synth` | ASAP7 synthesis with the OpenROAD flow and OpenSTA timing (outside CI) |

## Measured results

Every figure below was measured in this tree by the make target named with it.
Cycle counts come from Verilator simulation of the RTL.

| figure | large | small | requirement | target |
|---|---|---|---|---|
| target code (N=512, K=64, AL4), last LLR beat of the candidate to its record write, worst of three | 828 cycles | 929 cycles | 900 / 1,500 | `make test` (`test_top_latency`) |
| same code, decoder core alone, task to result | 680 cycles | 781 cycles | | `make test` (`test_latency_target`) |
| noise-only mean cycles over a full decode, threshold 512, one / four RNTIs | 0.759 / 0.716 | 0.739 / 0.731 | at most 0.60 | `make test` (`test_noise_fraction`) |
| same, CRC bits only, one / four RNTIs | 0.802 / 0.811 | 0.800 / 0.744 | reported | `make test` (`test_noise_fraction`) |
| busy fraction of the cores, 64-candidate blind set, mixed aggregation levels | 0.979 | 1.0 (one core) | at least 0.85 | `make test` (`test_top_busy_fraction`) |
| fixed-point model against floating-point CA-SCL at BLER 1e-2, AL4 / AL8 | 0.41 / 0.38 dB | | at most 0.3 dB | `make bler` |

The BLER run decodes 2,000 frames a point at fixed seeds (N=512, K=64, L=8,
QPSK over AWGN). The fixed-point model with the same hard-decision CRC rule as
the floating-point reference is 0.08 dB (AL4) and 0.03 dB (AL8) from it, so the
loss comes from the CRC rule and not from the arithmetic.

Synthesis on ASAP7 (`make synth`, the OpenROAD flow's synthesis, timed with
OpenSTA at the slow corner at 575 MHz, ideal clock and no wires, before
placement):

| top | build | cells | flops | worst slack |
|---|---|---|---|---|
| `gsk_core` | small | 247,596 | 26,213 | +28.9 ps |
| `gsk_core` | large | 1,249,384 | 99,280 | -3,128.7 ps |
| `gsk_top` | small | 448,581 | 51,238 | -118.6 ps |
| `gsk_host` | large | 31,721 | 5,025 | +234.5 ps |
| `gsk_planner` | large | 49,654 | 5,875 | +705.1 ps |
| `gsk_rate_recovery` | large | 127,806 | 9,925 | +177.4 ps |
| `gsk_cand_buf` | large | 13,300 | 2,232 | +86.3 ps |
| `gsk_dma` | large | 7,974 | 1,164 | +183.5 ps |

`make formal` proves the job tracker's exactly-once, in-order completion
(k-induction, depth 12), the bank tables' reference counts (k-induction, depth
4, at L=4 and three stages) and the path manager's active-path count with the
bank table (PDR, unbounded, cancel held off), each with a bounded check beside
it. All passed on this tree.

These synthesis runs were made on copies of the tree during its development. The large
core run predates the two-cycle node sums, and the small top run predates the
register slice on the gather requests, which cuts its failing path. Neither
has been repeated, and no layout has been run.

## Known issues

- The fixed-point decoder is 0.41 dB (AL4) and 0.38 dB (AL8) from the
  floating-point CA-SCL at BLER 1e-2, against 0.3 dB (`make bler`). A correct
  path whose hard decision at a CRC bit is wrong is killed, which the
  floating-point decoder does not do. The rule protects against false
  detections and is kept.
- Noise-only candidates stop at 0.72 to 0.76 of a full decode at the threshold
  of the BLER run, against 0.60 (`test_noise_fraction`, an expected failure).
- The large decoder core misses 575 MHz by 3.1 ns before placement, in the
  rate-0 and REP sums of `gsk_node_unit`. The small top missed by 119 ps on
  the gather path before the register slice was added, and has not been timed
  since.
- The encoder is not built. The codeword stream stays idle, and an encode
  descriptor that passes validation is never completed, so its ring stalls.
- A double-bit ECC error in the middle of a decode and the parity retry on the
  other core are tested in their units but not at the top level.
- The planner takes 131 cycles for the target code, because the plan-slot write
  port takes one entry a cycle. It is hidden behind rate recovery only in part.
- ECC_INJECT.BIT is ignored. An injection always flips data bit 0, or bits 0
  and 1, of the next stream word, and the register clears at once.
- The region release counts the jobs that the scheduler holds. A job that the
  host has accepted but not yet handed over is not counted, so a release can
  come before it and the job then finds its occasion passed.
- A `rst_ni` with AXI bursts outstanding expects the memory system to be reset
  with the block. Responses that arrive after the reset are not defined by the
  specification.
- Two of the 28 mutants survive their tests and are listed as open in the
  table (`make mutants`): row 31 (a reset value in rate recovery's copy
  counter, likely equivalent, no proof finished) and row 33 (a reversed
  CCE-check scan in the scheduler, which no test provokes). They are reported
  but do not fail the target. Of the rest, 23 are killed, one is proved
  equivalent by eqy and two are waived with eqy proofs of the synthesized
  logic.
- Coverage is not measured yet, and `make formal` is not part of CI.
