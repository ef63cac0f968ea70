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
| `make synth` | ASAP7 synthesis with the OpenROAD flow and OpenSTA timing (outside CI) |
| `make pnr` | layout of every unit with the OpenROAD flow, one at a time, each checked by `syn/pnr_check.py` (outside CI); `make pnr-gsk_dma` runs one unit |
| `make gl` | gate-level tests of the synthesized `gsk_top` at the reduced configuration, in Verilator and in Icarus from X (outside CI) |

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
placement). The tree column says which version of the design each row was
measured on.

| top | build | cells | flops | worst slack | tree |
|---|---|---|---|---|---|
| `gsk_top` | small | 525,793 | 58,341 | +3.4 ps | current except the decoder core's task-accept fix |
| `gsk_top` | small | 518,901 | 57,636 | -691.3 ps | before the encoder and ingest timing fixes and the per-level profile |
| `gsk_enc` | large | 104,352 | 7,833 | +119.3 ps | current (unchanged since) |
| `gsk_enc` | large | 100,687 | 7,522 | -990.8 ps | before the encoder timing fixes |
| `gsk_enc` | small | 75,209 | 5,767 | +74.3 ps | current (unchanged since) |
| `gsk_enc` | small | 72,686 | 5,456 | -895.4 ps | before the encoder timing fixes |
| `gsk_cand_buf` | large | 14,398 | 2,408 | +24.4 ps | current (unchanged since) |
| `gsk_cand_buf` | large | 13,906 | 2,324 | -209.2 ps | before the region ranges were registered in the ingest |
| `gsk_cand_buf` | small | 10,669 | 1,797 | -6.3 ps | current (unchanged since) |
| `gsk_core` | large | 1,281,847 | 101,213 | -563.0 ps | before the core pipeline changes |
| `gsk_rate_recovery` | large | 85,815 | 9,896 | +159.5 ps | with the row-organized staging array |
| `gsk_host` | large | 31,721 | 5,025 | +234.5 ps | before the encoder, the CRC rule fields and the release counting |
| `gsk_planner` | large | 49,654 | 5,875 | +705.1 ps | current (unchanged since) |
| `gsk_dma` | large | 7,974 | 1,164 | +183.5 ps | current (unchanged since) |

The current small `gsk_top` run took 52 minutes with a peak of 3.2 GB, and
its worst path lies in rate recovery's output order. The run before the
encoder fixes missed by 691.3 ps in the encoder's frozen-set walk and output
registers and by 16.2 ps in the path controller, and nothing else failed.
The encoder's walk now shifts its masks by one group a placement step and
picks its minimum-weight row with a tree, and the candidate buffer keeps a
registered copy of each region's slot range.

The large `gsk_top` run was started on the tree before this round of
changes and had not finished after 3 h 45 min (still in ABC, on the second
core's step engine, at a peak of 9.8 GB), so the large build has no
whole-design figure. The large core's last figure is the -563.0 ps above,
from before its pipeline changes, while the same core RTL at the small
build's parameters meets 575 MHz in the small `gsk_top`.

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

## Layout

`make pnr` takes each unit through the stock OpenROAD flow on ASAP7 with one
configuration (`syn/config.mk`) and one constraint file (`syn/gsk.sdc`) at
575 MHz (1,739 ps), one unit at a time on four threads. `syn/pnr_check.py`
reads the flow's reports of a run and passes it only when every signal net is
routed, the detailed router reports no DRC violation, and neither setup nor
hold slack is negative at the slow (WC) or the fast (BC) corner. A missing
report or section fails the run. `make pnr-<unit>` lays out one unit and
`make pnr-check-<unit>` checks a finished run again.

Every port has separate minimum (20 ps) and maximum (a third of the period)
input and output delays. They refer to a virtual clock whose latency stands
for the clock tree insertion delay that the neighbouring flops share with the
unit's own. Synthesis keeps that latency at zero, where the clock is ideal.
The layout sets it to 120 ps (`PNR_IO_LATENCY`), which lies between the
insertion delays of `gsk_dma` at the fast corner (86 to 106 ps) and
at the slow corner (140 to 164 ps). Against a zero latency every input of
`gsk_dma` needed about 100 ps of hold buffering after the tree was built, and
the flow stopped at its buffer limit in the clock tree step. `rst_ni` keeps
its false path.

Units up to 40,000 cells are laid out whole at the large build. Larger units
are laid out at the reduced configuration (`gsk_pkg::GskCfgReduced`: L=2,
one core, 4 elements per path, N_MAX 128, a 128-word candidate buffer), which
keeps every structure of a unit at smaller widths and depths. The scheduler,
the encoder and the core stay past 40,000 cells even there (42,687, 54,988
and 62,779 cells in the reduced `gsk_top`), so we lay out their submodules
one by one. The encoder's own logic and buffer (4,118 cells) and the core's
own logic, channel slots, plan RAMs and bank tables (16,592 cells) are not
laid out on their own. Synthesis flattened the scheduler's top module into
`gsk_top`, so its three submodules hold all of its cells.

| unit | laid out | cells in synthesis |
|---|---|---|
| `gsk_err_ctrl` | whole, large | 1,400 (reduced) |
| `gsk_dma` | whole, large | 7,974 |
| `gsk_cand_buf` | whole, large, with its fakeram macros | 14,398 |
| `gsk_rate_recovery` | whole, reduced | 22,754 (85,815 large) |
| `gsk_planner` | whole, reduced | 24,440 (49,654 large) |
| `gsk_host` | whole, large | 31,721 |
| `gsk_sched` | by submodule, large: `gsk_sched_dispatch`, `gsk_sched_cands`, `gsk_sched_jobs` | 42,687 (reduced) |
| `gsk_enc` | by submodule, reduced: `gsk_enc_rm`, `gsk_enc_front` | 54,988 (reduced), 104,352 large |
| `gsk_core` | by submodule, reduced: `gsk_sequencer`, `gsk_psum`, `gsk_node_unit`, `gsk_path_ctrl`, `gsk_step_engine` | 62,779 (reduced), 1,281,847 large |

The reduced figures come from the hierarchy of the reduced `gsk_top`
synthesis (`make gl`), the others from the `make synth` table above. The
reduced configuration accepts N up to 128 only, so it decodes AL1
candidates and no more, and it is not a product build.

Results of `make pnr` so far. Run time is the sum of the flow's steps and
peak memory the largest of any step, both from the flow's logs, on a shared
8-core machine with other builds running beside it.

| unit | build | cells | cell area (um2) | WC setup / hold slack (ps) | BC setup / hold slack (ps) | DRC | unrouted | run time | peak memory | result | tree |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `gsk_dma` | large | 8,779 | 1,103.6 | +190.0 / +24.2 | +384.8 / +3.7 | 0 | 0 | 36.6 min | 3.46 GB | pass | 5206641 |
| `gsk_err_ctrl` | large | 2,010 | 235.0 | +607.5 / +35.2 | +821.6 / +15.1 | 0 | 0 | 5.8 min | 1.86 GB | pass (second run) | 6b6cc55 |
| `gsk_err_ctrl` | large | 1,934 | 229.5 | +606.4 / +22.9 | +821.3 / -10.8 | 0 | 0 | 12.9 min | 1.84 GB | fail (first run) | 5206641 |
| `gsk_cand_buf` | large | 23,125 and 3 macros, after global route | 12,799.5 with the macros | -110.1 setup after global route | not reached | not reached | not reached | 40.8 min to the kill | 10.5 GB | fail (first run) | 6b6cc55 |
| `gsk_rate_recovery` | reduced | 22,348, after global route | 2,834.8 | +4.2 setup, +25.2 hold after global route (worst corner) | not reached | not reached | not reached | 35.2 min when stopped | 7.13 GB | stopped in detailed routing | 6b6cc55 |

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
264 ps from every output path. The port latency therefore has to follow each
unit's own tree (for example set from the measured insertion delay after the
clock tree step), and until then output paths of the larger units are timed
too tight.

The `gsk_rate_recovery` run was stopped at the time limit of this round in
the second detailed-routing pass, with 2,763 violations left at 60 % of it,
so it has no final figures either.

Not laid out to the end yet, with the command for each: `make
pnr-gsk_cand_buf` (second run, with `PNR_CORES=2` to stay within memory),
`make pnr-gsk_rate_recovery`, `make pnr-gsk_planner`, `make pnr-gsk_host`, `make
pnr-gsk_sched_dispatch`, `make pnr-gsk_sched_cands`, `make
pnr-gsk_sched_jobs`, `make pnr-gsk_sequencer`, `make pnr-gsk_psum`, `make
pnr-gsk_node_unit`, `make pnr-gsk_enc_rm`, `make pnr-gsk_path_ctrl`, `make
pnr-gsk_enc_front` and `make pnr-gsk_step_engine`. `make pnr` runs them all.

## Gate-level checks

`make gl` synthesizes `gsk_top` at the reduced configuration with the flow's
synthesis (`build/gl`) and runs the cocotb tests of `dv/gl` on it. The
small `gsk_top` (525,793 cells) is too large to simulate at gate level here,
while the reduced one has 259,388 cells. Its synthesis took 33 minutes with a
peak of 2.5 GB. At the slow corner before placement it misses 575 MHz by
79.3 ps, from the sequencer's node size to the path controller's `head_q`.
This path crosses from `gsk_sequencer` to `gsk_path_ctrl`, so the
submodule layouts of the core do not time it, and the reduced build is not a
product build. The fakeram macros have
behavioural models in `dv/gl` (`fakeram_256x128`, `fakeregfile_128x64`, the
two that the reduced build uses), which spoil their contents when an enable
or address is unknown.

| test | simulator | what it checks | result |
|---|---|---|---|
| `test_gl_decode` | Verilator, RTL at the reduced configuration | BUILD registers, one AL1 decode against the model | pass |
| `test_gl_decode` | Verilator, netlist with the ASAP7 cell models and the flop models of `dv/gl` | same | pass |
| `test_gl_decode` | Icarus, netlist from X | same | expected failure (known issues) |
| `test_gl_from_x` | Icarus, netlist from X | control outputs known through bring-up and the first fetches (427 cycles checked) | pass |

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
bring-up register accesses, the BUILD reads, one descriptor fetch and the
candidate-table read that follows it. The same monitor, given `m_axi_wdata`
as well, fails at the ninth cycle after reset, so it does see unknown values
in this netlist.

The Icarus run of `test_gl_decode` starts from X as well. It fails at cycle
220, when the first LLR beat is offered: `s_axis_llr_tready` turns unknown
and the bench cannot read it. The same happens with the flop models below in
place of the platform's, so it is X propagation and not a simulator race.
Whether a flop of the ingest path is left unset by reset and zero fill, or
the gate models are pessimistic, has not been found yet. The test stays in
as an expected failure.

In Verilator the netlist takes its two flop cells (`DFFHQx4`, `DFFASRHQNx1`)
from models in `dv/gl`, and every other cell from the platform. Verilator
updates the platform's sequential UDPs before other flops and the RAM models
sample the same edge. With them, a two-flop test read the new value instead
of the old one, and `test_gl_decode` on the netlist ended after 300 cycles
with an LLR error on the candidate, where the RTL detects it. Icarus keeps
the platform's models, as the check from X asks. With the flop models the
netlist detects the candidate with the model's records and ends at the same
simulated time as the RTL (1,735 ns). That build and run took 24 minutes
with a peak of 5.0 GB, with `GSK_CXX_OPT=-O0 GSK_BUILD_JOBS=3` on the shared
machine (`make gl` compiles at -O1 with two jobs unless these are set).

## Known issues

- In Icarus from X, `s_axis_llr_tready` of the reduced `gsk_top` netlist
  turns unknown when the first LLR beat is offered after reset
  (`dv/gl/gl_runs.py::test_decode_netlist_icarus`, an expected failure). The
  cause has not been analysed. The from-X check of `make gl`, which streams no
  LLRs, passes.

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
- The large `gsk_top` has no synthesis figure (its run did not finish), and
  the large core was last timed at -563.0 ps before its pipeline changes.
- The small `gsk_cand_buf` alone misses 575 MHz by 6.3 ps on a port-to-port
  path (`buf_req_valid_i` through the arbiter to `stale_o`). The large build
  meets it with +24.4 ps, and so does the small `gsk_top` above. A
  region register write and a scrub-interval write now take effect one cycle
  later.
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
- Coverage is not measured yet.
- Only `gsk_dma` and `gsk_err_ctrl` pass `make pnr`. The `gsk_cand_buf` run
  was killed at 10.5 GB in detailed routing and missed setup by 110.1 ps
  after global routing, the `gsk_rate_recovery` run was stopped in detailed
  routing, and the other units and submodules have not been laid out (see
  Layout for the commands).
- The port clock of the layout has one latency (120 ps) for every unit, while
  the clock trees range from about 50 ps (`gsk_err_ctrl`, fast corner) to
  384 ps (`gsk_cand_buf`, slow corner). Output paths of the larger units are
  timed too tight and input hold too loose until the latency follows each
  unit's own tree.
