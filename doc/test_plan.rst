Gresik-SCL test plan
====================

We verify the block at two levels that share one Python library (``dv/tb``):
a core-level testbench of ``gsk_core`` and a top-level testbench of
``gsk_top``. Both run in cocotb with pyuvm on Verilator, with assertions on and
every flop and memory starting from random values. Every expected value comes
from the bit-exact model in ``dv/model`` or from py3gpp. The design is never
used as its own reference.

The testbench library contains:

- the packed layouts of ``gsk_pkg``, read from the package source, so that
  tasks, plan writes and results are packed exactly as the RTL declares them;
- register offsets, fields and codes, read from ``sw/include/gsk_regs.h``;
- the core environment (driver, monitor, scoreboard) and the top-level bench
  (AXI4-Lite manager, AXI4 memory with error injection and backpressure on
  every channel, LLR stream source, codeword sink, ring and record handling);
- a Verilator runner that builds each testbench once per build and runs each
  test in its own folder under ``build/tb``.

Running the tests
-----------------

``make test`` runs the core-level and the top-level tests on the large and the
small build, with the unit and model tests. Setting ``GSK_LONG=1`` lengthens
the random sweeps about tenfold. A test that cannot build or run fails.

Each test writes its measured figures and the cover points it hit to
``figures.json`` in its run folder, and the runner prints them.

Every testbench is built once per build and shared by all of its tests, and
pytest-xdist workers wait on a lock in the build folder instead of building
again. A stamp of the sources, defines and options decides whether a build is
still current. The workers take the first test of every testbench before any
other test, slowest testbench first, so that all builds start at once, and
they run the tests of the slowest testbenches (top level, core, datapath) last.
We compile the Verilated C++ at ``-O1`` rather than the default ``-Os``,
because the largest always blocks of the top level unroll into functions of
about 20,000 lines that gcc takes many minutes to compile at ``-Os``.
``GSK_BUILD_JOBS`` sets the parallel C++ jobs of one build (default 2).
Assertions stay on and X values stay randomized in every build.

Core-level testbench
--------------------

The testbench wraps ``gsk_core`` in ``tb_gsk_core``, which flattens the struct
ports and selects the build with ``GSK_BUILD_SMALL``. The wrapper holds the
core in reset until ``rst_ni`` has been driven low once, because the input
itself starts at a random value.

The driver takes a task, waits until no queued or running task references the
slots it needs, writes the plan slot (header, node list and one information
entry per information bit, all from the model's planner) and the channel slot
(the model's recovered LLRs, 2P per row) and then offers the task. The monitor
takes each result at its handshake and checks that a pending result stays
valid and unchanged. ``result_ready_i`` is driven with random backpressure in
the back-to-back test.

The scoreboard matches each result to its task by tag and compares these
fields bit for bit with the model's decoder: detected, payload, RNTI index,
winning metric, all eight path metrics, selected path and termination index.
Cycles are measured but not compared. A cancelled task must return the status
``TaskCancelled``. A result with no outstanding task, a second result for one
task, or a task without a result within 200,000 cycles is a failure.

Cover points are counted per completed task: code length, list size,
rate-matching mode, node kinds in the plan, number of listed RNTIs, threshold
on, outcome (detected, early termination, undetected at the end, cancelled)
and "every path killed at the first CRC bit". A test fails when it misses a
cover point that it lists.

.. list-table:: Core-level tests
   :header-rows: 1

   * - test
     - stimulus and checks
     - cover points
     - design review
   * - ``test_code_lengths``
     - N = 32 (no CRC), 64, 128, 256, 512 and N_MAX at every list size, with
       AWGN
     - n32 to N_MAX, list 1 and L
     - DR5
   * - ``test_list_sizes``
     - target code at each list size 1 to L, Es/N0 from -3 dB to 20 dB
     - every list size, detected, early termination
     - DR5
   * - ``test_rate_matching``
     - E giving repetition, puncturing and shortening
     - all three modes, every node kind
     - DR5
   * - ``test_random_dci``
     - random A, aggregation level, list size, n_max, one to four RNTIs and
       Es/N0 at a fixed seed (24 tasks, 300 with ``GSK_LONG``)
     -
     -
   * - ``test_noise_only``
     - noise-only inputs with one and with four RNTIs, bit-exact against the
       model, which also counts false detections
     - rntis1, rntis4, early termination
     - DR1
   * - ``test_n32``
     - N=32 without CRC, K = 1, 8, 16 and 32, clean, noisy and all-zero LLRs,
       every list size
     - n32, plain plan
     - DR5
   * - ``test_repetition_saturation``
     - AL16 repetition of a K=36 code, so that combining saturates at ±63
       (the test checks that it does)
     -
     -
   * - ``test_first_crc_kill``
     - noise inputs found with the model (by seed) in which every path dies
       at the first CRC bit, at each list size
     - killed_at_first_crc
     - DR1
   * - ``test_equal_fork_metrics``
     - zero LLRs, one magnitude everywhere and one magnitude with random
       signs, so forks tie and the lower parent index wins
     -
     - DR6
   * - ``test_cancel_running``
     - cancel of the running task after 1, 40 and 200 cycles, then a normal
       task on the same core
     - cancelled, detected
     - DR15
   * - ``test_cancel_queued``
     - cancel of the queued task while the running one continues
     - cancelled, detected
     - DR15
   * - ``test_cancel_mismatch``
     - two cancels with a tag that matches neither task, both tasks complete
     -
     - DR15
   * - ``test_back_to_back``
     - 20 tasks over both slots (200 with ``GSK_LONG``), two tasks sharing one
       plan slot, result backpressure of 50%
     -
     -
   * - ``test_latency_target``
     - target code on an idle core, measured from the task handshake to
       ``result_valid_o``
     -
     - DR10, DR12
   * - ``test_noise_fraction``
     - noise-only mean cycles over full-decode cycles of the target code,
       one and four RNTIs, at the BLER-run threshold and CRC only (40 tasks
       each, 300 with ``GSK_LONG``)
     - rntis1, rntis4, early termination
     - DR2

Measurements at the core
~~~~~~~~~~~~~~~~~~~~~~~~

The target code is N=512, K=64, A=40 at aggregation level 4 (E=432,
puncturing), with L=8 on the large build and L=4 on the small build. The
latency targets (900 and 1,500 cycles) are block-level, from LLRs ready to
payload. The core test therefore adds the budgeted rate-recovery cycles (90
cycles large, 100 small) to the core's own count and asserts that the sum is
within the target. Both numbers are printed. The top-level test measures the
same path end to end.

The noise-only fraction divides the mean cycles of noise-only tasks by the
mean cycles of full decodes of the same code, list size and RNTI list. The
noise has the total power of signal plus noise at the centre of the BLER run's
AL4 grid (Es/N0 = -4.125 dB), and both figures come from the BLER script, as
does the threshold (512 at an LLR scale of 4). The requirement (at most 60%)
is asserted at that threshold. The CRC-only figure is reported beside it and
not asserted, since CRC bits alone cannot reach 60% for this code. Both tests
fail when their target is missed.

Results so far
~~~~~~~~~~~~~~

Every core-level test except ``test_noise_fraction`` passes on both builds,
with all results bit-exact to the model. The measured figures are:

.. list-table::
   :header-rows: 1

   * - figure
     - large
     - small
   * - target code, core cycles (task to result)
     - 680
     - 781
   * - plus rate-recovery budget, against the target
     - 770 of 900
     - 881 of 1,500
   * - noise-only fraction at threshold 512, one RNTI
     - 0.759
     - 0.739
   * - noise-only fraction at threshold 512, four RNTIs
     - 0.716
     - 0.731
   * - noise-only fraction, CRC only, one and four RNTIs
     - 0.802, 0.811
     - 0.800, 0.744

The noise-only fraction misses the 60% requirement on both builds, so
``test_noise_fraction`` fails. It stays in the suite as an expected failure and
is listed among the known issues of the README. The core stops at exactly
the model's termination index (about 0.95 of the leaves on average at this
threshold and noise level), so the shortfall comes from the threshold and
noise setting, not from the core.

Top-level testbench
-------------------

The bench binds cocotbext-axi agents to the flat port prefixes: an
AxiLiteMaster on ``s_axil``, an AxiRam on ``m_axi`` with pause generators on
all five channels and SLVERR injection by address range, an AxiStreamSource on
``s_axis_llr`` and an AxiStreamSink on ``m_axis_cw``. pyuvm sequences program
the regions, post decode descriptors (candidate tables and result areas in
memory) on both rings, stream the CCEs of an occasion in the order of the
interface specification, wait for the ring interrupt and read back job and
candidate records.

Stimulus comes from the model's helpers: DCI encoding, QPSK over AWGN, 8-bit
quantization and placement of a candidate's LLRs onto the CCEs of its region.
Every CCE of a region carries noise unless a transmitted PDCCH covers it.
Expected candidate records come from the model's blind search and are compared
as 64-byte images with CYCLES masked. Job records are compared field by field
(sequence, tag, status, opcode, record counts, INFO) and words 4 to 15 must be
zero.

No legal decode descriptor gives N=32: with K at least 36 and E at least 108
the smallest code is N=128 (``test_top_codes.py`` checks this over every
payload size and aggregation level). N=32 decoding is covered by the core
test only.

.. list-table:: Top-level tests
   :header-rows: 1

   * - test
     - stimulus and checks
     - design review
   * - ``test_top_aggregation_levels``
     - one candidate at AL1, 2, 4, 8 and 16, one occasion each
     -
   * - ``test_top_coreset_mappings``
     - candidates in 2- and 3-symbol regions, interleaved with B = 2, 3 and
       6
     - DR4
   * - ``test_top_largest_n``
     - A=140 at AL16: N=1,024 with n_max 10 (large), N=512 (small)
     -
   * - ``test_top_list_sizes``
     - every list size up to L, one occasion each
     -
   * - ``test_top_rntis``
     - four RNTIs with PDCCHs scrambled by the third and fourth, a foreign
       RNTI, two payload sizes, then a sparse RNTI_VALID mask
     - DR1
   * - ``test_top_illegal_descriptors``
     - each illegal decode and encode field, combined faults (lowest code
       wins), descriptor and table read errors, in ring order, then a good
       job
     -
   * - ``test_top_malformed_cce``
     - short, long, bad ``tkeep``, tag change, CCE outside the region and an
       unprogrammed region, then good traffic; counter and log entries
     - DR7
   * - ``test_top_stale_llrs``
     - an occasion's CCEs sent again after its release are counted as stale
       and the next occasion decodes its own LLRs
     - DR3
   * - ``test_top_back_to_back_occasions``
     - two occasions on one region, jobs on both rings, an equal-key
       candidate with different payloads in each occasion
     - DR3
   * - ``test_top_scrub_under_traffic``
     - SCRUB_INTERVAL 1 under a full LLR stream, no stall cycle allowed,
       decodes checked
     - DR14
   * - ``test_top_reset_mid_traffic``
     - ``rst_ni`` during a decode, every port idle in reset, registers at
       their reset values, then a clean job
     -
   * - ``test_top_first_cycle_access``
     - AXI4-Lite read and write and LLR beats waiting as ``rst_ni`` rises,
       no transfer while in reset, then a decode
     -
   * - ``test_top_engine_reset``
     - ENGINE_RESET during decodes on both rings, exactly one record per
       accepted job (OK or ENGINE_RESET), occasion counters back to 0, then a
       clean job
     - DR9
   * - ``test_top_ring_abort``
     - urgent-ring abort while every core holds its tasks, records in order
       (OK or JOB_ABORTED), ring state after the abort, normal ring
       undisturbed, then re-enable
     -
   * - ``test_top_record_write_errors``
     - SLVERR on a candidate record (CAND_WRITE_ERROR, FAILED_WRITES 1) and
       on a job record (fatal stop, log entry with the sequence number,
       interrupt)
     - DR8
   * - ``test_top_latency``
     - target code, from the last LLR beat of the candidate to the candidate
       record write, at most 900 (large) or 1,500 (small) cycles
     - DR10, DR12
   * - ``test_top_busy_fraction``
     - 64 candidates at AL1 to AL16 over a 64-CCE region, busy fraction of
       the cores from the first to the last busy cycle, at least 85% on the
       large build (reported on the small build)
     -

Cases outside these testbenches
-------------------------------

- A double-bit ECC error mid-decode and the retry after a parity error are not
  exercised here yet. The bench can inject both through ECC_INJECT and
  PARITY_INJECT, and they belong in the top-level list once the recovery path
  is in the top.
- An encode job whose payload read is outstanding when an engine reset or an
  abort hits it must not feed its data to the next encode job (R3). The DMA
  part is checked by ``orphaned_reads`` in the DMA unit test. The end-to-end
  case joins the top-level list with the encoder.
- The encoder's codeword stream, including an abort mid-packet (DR9), is not
  checked by these testbenches. The bench has a codeword sink with
  backpressure ready for it.
- The copy-on-write case of DR6 and the rate-recovery case of DR13 are unit
  cases of the path manager and of rate recovery, outside this plan.

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to its own
copy of the tree under ``build/mutants`` and runs only the tests that the row
names. The ``test`` column holds pytest node ids, chosen as the cheapest test
that kills the row, so a copy builds one testbench once. A row is found at its
line number, or by its old text at the nearest line when other edits have
moved it. A row whose old text is no longer in its file leaves the table, with
its reason given in the commit that removes it.

A row counts as killed only when a test that it names fails. A copy that does
not build, a node id that collects nothing, a crash before any test ran or a
run past one hour fails the target, as does a survivor that is not listed as
open. Rows marked equivalent or waived are proved again with eqy on every run.
Rows whose test builds the core or the top level start first, so that they do
not end up at the tail.

Two unit tests were added for survivors:

- ``cce_checks_rotate`` (scheduler) holds three jobs, two on the normal ring
  and one urgent, whose candidates wait for their CCEs. It then makes the
  CCEs of one job valid and requires its load request within 100 cycles while
  the other two keep failing their CCE checks. Each of the three jobs takes
  that place once, after a reset. A scan that starts at the wrong end keeps
  returning to two of the three slots and starves the third.

Row 31 (the reset value of the copy counter in rate recovery) still survives
and stays open. The value reaches only ``chan_wr_row_o`` and the row read while
``chan_wr_valid_o`` is low, which the core ignores, and every copy start
reloads the counter, so no test at the ports can see it. eqy cannot prove it
either, because its partitions start unmatched registers from any state and
not from reset.

No test was removed to shorten the run. The rate-recovery, planner, scheduler
and recovery-controller tests were split into smaller items on one shared
build each, with every case and check kept.
