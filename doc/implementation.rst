Gresik-SCL synthesis and layout
===============================

We implement Gresik-SCL on ASAP7 with the stock OpenROAD flow and one clock
at 575 MHz (1,739 ps). ``make synth`` synthesizes and times the full-size
design, ``make pnr`` lays out every unit, and ``make gl`` simulates a
synthesized netlist. None of the three runs in CI. Every figure below names
the tree (commit) it was measured on. We keep the latest figure of each unit
and each kind of run, and figures of older runs only where a known issue
still rests on them.

Synthesis
---------

``make synth`` runs the flow's synthesis and times the netlist with OpenSTA
at the slow corner, with an ideal clock and no wires, before placement. The
decoder core is synthesized once in its own run. The ``gsk_top`` run keeps
both core instances as black boxes, and OpenSTA links the two netlists, so
the paths through the core ports are timed as in a flat netlist. The timing
run fails on any path from an input other than the clock and ``rst_ni`` to
an output. Reset nets are unbuffered before placement, so this run times
data pins only, and the clear pins of flops (recovery and removal) are
timed in the layouts alone. A flat run of the large ``gsk_top``, which synthesizes the same
core twice, had not finished after 3 h 45 min at a peak of 9.8 GB.

``make synth`` covers the large build and ``make synth GSK_SYN_BUILD=small``
the small one. The three steps can also be run one by one (``make -C syn
core``, ``netlist`` and ``sta``). A unit is synthesized alone with ``make -C
syn synth GSK_SYN_TOP=<unit>``, and ``GSK_SYN_BUILD=reduced`` selects the
reduced configuration.

.. list-table:: Synthesis at the slow corner, 575 MHz
   :header-rows: 1

   * - top
     - build
     - cells
     - flops
     - worst slack
     - tree
   * - ``gsk_top`` with both cores linked
     - large
     - 3,018,883
     - 247,507
     - +83.4 ps
     - 6545e36
   * - ``gsk_top`` with its core linked
     - small
     - 538,824
     - 59,943
     - +225.3 ps
     - top 4604ae2, core 3f6b4bc
   * - ``gsk_core``
     - large
     - 1,312,735
     - 101,937
     - +133.4 ps
     - 953d164
   * - ``gsk_core``
     - small
     - 266,417
     - 26,872
     - +245.2 ps
     - 3f6b4bc
   * - ``gsk_host``
     - large
     - 39,838
     -
     - +238.4 ps
     - 9eb3764
   * - ``gsk_sched_jobs``
     - large
     -
     -
     - +263.9 ps
     - b5cdf2f
   * - ``gsk_sched_cands``
     - large
     -
     -
     - +335.8 ps
     - b5cdf2f
   * - ``gsk_cand_buf``
     - large
     - 14,507
     - 2,400
     - +246.2 ps
     - 42e56b8
   * - ``gsk_cand_buf``
     - small
     - 10,588
     - 1,799
     - +233.0 ps
     - f46f7ed
   * - ``gsk_rate_recovery``
     - large
     - 94,597
     - 10,012
     - +186.4 ps
     - 447290a
   * - ``gsk_enc``
     - large
     - 102,917
     - 7,924
     - +295.1 ps
     - e6bcdcd
   * - ``gsk_enc``
     - small
     - 76,094
     - 5,857
     - +322.9 ps
     - e6bcdcd
   * - ``gsk_enc_front``
     - reduced
     - 37,728
     - 2,981
     - +396.0 ps
     - 46c4c19
   * - ``gsk_planner``
     - large
     - 49,654
     - 5,875
     - +705.1 ps
     - e8864d5
   * - ``gsk_dma``
     - large
     - 7,974
     - 1,164
     - +183.5 ps
     - 094c30d

Cell and flop counts are OpenSTA's leaf instances and registers, with the RAM
macros among them. The small ``gsk_top`` counts include its core. A unit run
gives each port a third of the period, and the timing run also reports the
worst path between flops. The ``gsk_dma`` and ``gsk_planner`` rows were run
on working copies, and their tree is the last commit of the unit's files
before the figures were first given, at 70be510. The rows of the encoder front and the
scheduler's parts give no counts, because only their slack was taken.

Notes on the rows:

- Both ``gsk_top`` rows were timed on the registered ports, and OpenSTA
  found no path from an input other than the clock and ``rst_ni`` to an
  output in either build. The small row is of the release RTL: its core of
  3f6b4bc has the core RTL of 4604ae2. The large row is of this tree's RTL,
  with the bank tables inside the step engine and the partial sums, so
  their allocation path at L=8 is among the paths it times.
- The worst path of the large ``gsk_top`` runs from the core's sequencer
  (``node_size_log2_o``) to the node unit (``base_o``, +83.4 ps), and no
  path misses. At 2dca894 with the core of ea813fb it was rate recovery's
  scale sum (+128.7 ps). The stream's ``tready``, the worst path of both
  builds before the port was registered, now leaves a flop.
- The worst path of the small ``gsk_top`` is now rate recovery's scale sum
  (+225.3 ps), as in the large build. At c27a172 it was the core's
  sequencer to the node unit (+128.6 ps), which the core of 3f6b4bc maps
  faster.
- A split of the path controller that moved the early-termination limit
  into a module of its own (06704e7) made the small core miss timing from
  the sequencer's node size into the limit's ``head_q``, because the path
  crossed the new module boundary twice and hierarchical synthesis kept the
  boundary. The split was taken back (c27a172).
- The split of 3f6b4bc keeps the accept cycle in ``gsk_path_ctrl`` and
  moves only the registered limit terms into ``gsk_limit_terms``. Its small
  core gives +245.2 ps, against +128.6 ps for the netlist of c27a172 timed
  the same way. The worst path that ends at a flop of the path controller
  (``head_q``) goes from +232.4 to +247.0 ps, and the worst path that
  starts or ends at a moved register from +562.8 to +617.3 ps. The worst
  core path and the ``head_q`` path both start at the sequencer's node
  size, and the sequencer, whose RTL did not change, was mapped 70 ps
  faster in the second run. Part of the gain is therefore run-to-run
  variation of the mapping. Inside the path controller the ``head_q`` path
  now takes 864 ps from ``pass_leaf_i`` against 808 ps, with no module
  boundary on it. The large core of 6545e36 has the split.
- The scheduler's parts, with their outputs now registered (b5cdf2f), give
  +263.9 ps (``gsk_sched_jobs``, ``occasion_i`` to ``release_o``) and
  +335.8 ps (``gsk_sched_cands``), with a third of the period on each port.
- The encoder front's worst path at c6482f1 ran from the payload chunk
  into the CRC (+286.7 ps), which lost about 300 ps in layout. With the
  chunk and its one-hot bit select loaded a cycle ahead (46c4c19) the CRC
  path has +680.1 ps, and the unit's worst path (+396.0 ps) lies in the
  frozen-set walk, whose RTL did not change.

Run times and peak memory were taken with ``/usr/bin/time -v`` on a shared
8-core machine, so they vary with the load.

.. list-table:: Synthesis run times
   :header-rows: 1

   * - run
     - large
     - small
   * - ``gsk_core`` synthesis
     - 1 h 23 min, 4.3 GB (6545e36, beside four layouts)
     - 20 min, 0.9 GB (3f6b4bc)
   * - timing of ``gsk_core`` alone
     - 4 min, 5.1 GB (953d164)
     - 1 min, 1.2 GB (3f6b4bc)
   * - ``gsk_top`` synthesis without the cores
     - 31 min, 2.9 GB (6545e36)
     - 25 min, 2.5 GB (4604ae2, beside CI)
   * - timing of the linked netlists
     - 8 min, 11.6 GB (6545e36)
     - 1 min, 2.3 GB (top 4604ae2, core 3f6b4bc)

Core by submodule
~~~~~~~~~~~~~~~~~

The large core at d21233b, from the Yosys statistics of its hierarchical
netlist (modules under 1,000 gates are counted in their parent):

.. list-table::
   :header-rows: 1

   * - submodule
     - cells
     - share
     - flops
   * - stage LLR banks of stages 6 to 9 (32 ``gsk_regarray``)
     - 482,152
     - 36.7 %
     - 61,560
   * - step engine (``gsk_step_engine``, without its stage memory)
     - 243,633
     - 18.5 %
     - 14,240
   * - stage select, bank crossbar and stages 0 to 5 (``gsk_stage_mem``)
     - 203,673
     - 15.5 %
     - 4,080
   * - partial sums (``gsk_psum``)
     - 139,356
     - 10.6 %
     - 8,286
   * - node unit (``gsk_node_unit``)
     - 123,394
     - 9.4 %
     - 2,821
   * - path controller (``gsk_path_ctrl``)
     - 41,763
     - 3.2 %
     - 2,984
   * - bank tables (2 ``gsk_bank_table``)
     - 36,293
     - 2.8 %
     - 1,296
   * - partial-sum banks of stage 9 (8 ``gsk_regarray``)
     - 21,416
     - 1.6 %
     - 4,104
   * - sorter (``gsk_sorter``)
     - 10,229
     - 0.8 %
     - 682
   * - path selection and assignment
     - 6,911
     - 0.5 %
     - 620
   * - task slots and small units (``gsk_core``)
     - 4,947
     - 0.4 %
     - 1,154
   * - sequencer (``gsk_sequencer``)
     - 862
     - 0.1 %
     - 85
   * - channel and plan slots (3 ``gsk_ram_1r1w``, 31 macros)
     - 539
     - 0.0 %
     - 5
   * - total
     - 1,315,168
     -
     - 101,917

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

Neither has been made.

Layout
------

``make pnr`` takes each unit through the OpenROAD flow with one configuration
(``syn/config.mk``) and one constraint file (``syn/gsk.sdc``), one unit at a
time on four threads. ``syn/pnr_report.tcl`` writes a sign-off report at the
end of the flow, and ``syn/pnr_check.py`` passes a run only when all of the
following hold:

- every net but the supply nets is routed, clock nets included;
- detailed routing left no violation, counted both in the route step's
  metrics and from the markers it leaves in the final layout, and a layout
  without those markers fails because detailed routing did not finish;
- no setup, hold, recovery or removal slack is negative at the slow (WC) or
  the fast (BC) corner, and each corner has a timed setup and hold path;
- the final constraints hold exactly one clock, ``clk`` on ``clk_i``, at the
  period of the constraint file;
- every input but the clock and every output carries a clocked minimum and
  maximum delay for both edges, checked on the constraints as the report
  writes them back;
- OpenSTA's ``check_setup`` finds no unclocked register pin, unconstrained
  endpoint or combinational loop.

A missing or unreadable line, or a report older than the final layout,
fails the run, and a unit without clear pins reports recovery and removal as
unused. ``make pnr-<unit>`` lays out one unit and ``make pnr-check-<unit>``
checks a finished run again.

Units and sizes
~~~~~~~~~~~~~~~

Units up to 40,000 cells are laid out whole at the large build. Larger units
are laid out at the reduced configuration (``gsk_pkg::GskCfgReduced``: L=2,
one core, 4 elements per path, N_MAX 128, a 128-word candidate buffer), which
keeps every structure of a unit at smaller widths and depths. The reduced
configuration accepts N up to 128 only, so it decodes AL1 candidates and no
more, and it is not a product build. The scheduler, the encoder and the core
stay past 40,000 cells even there, so we lay out their submodules one by one.
A unit laid out at the reduced configuration has a smaller reset tree than
at the large build, so its recovery slack does not bound the large build's.

The logic that a module holds outside its laid-out parts is laid out in a run
of its own, named after the module (``make pnr-gsk_core``, in
``build/pnr/gsk_core_own_large``). The flow reads the module whole, and
``syn/shell.tcl`` then removes every instance of the parts listed for it in
``syn/config.mk`` and turns each pin of a removed instance into a port of the
module. A port whose net holds no cell of the module, because it joins two
parts, joins a part to a port of the module or carries a constant, is
dropped. What remains is exactly the logic that no other run holds, and its
ports take the same delays as those of every unit. There are three such
runs, all at the large build:

- ``gsk_core``: the core's channel slots, result queue and plan RAMs,
  without the sequencer, partial sums, node unit, path controller and step
  engine;
- ``gsk_enc``: the encoder's buffer, codeword stream and output register,
  without the encoder front and the rate matcher;
- ``gsk_top``: the occasion counters, the event queues and the gather slice
  of ``gsk_top``, with the scheduler's own few gates, which are dissolved into
  it first (``GSK_SHELL_OPEN``), and without every unit above.

Between them the units and these three runs hold every cell of the design
once, with the parts of the core and the encoder at the reduced
configuration, so those parts' large-build logic is timed only by ``make
synth``. The nets that only join two units hold no cell and are in no
layout. A run with parts cut out can hold a path from one of its input ports
to one of its output ports, and such a path joins two parts through the
module's own logic. Its layout gives it the third of the period that every
port leaves outside, while neither part registers its side, so only ``make
synth`` times the whole path.

The core's two bank tables sit inside the step engine and the partial sums
(architecture, Path storage). When they were part of the core's own logic,
the run above failed on the allocation request, which leaves the step engine,
passes the table and returns within one cycle. Its 48 failing endpoints were
all input-to-output paths, the worst at -441 ps before placement.

.. list-table::
   :header-rows: 1

   * - unit
     - laid out
     - cells in synthesis
   * - ``gsk_err_ctrl``
     - whole, large
     - 1,400 (reduced, 7f20641)
   * - ``gsk_dma``
     - whole, large
     - 7,974 (094c30d)
   * - ``gsk_cand_buf``
     - whole, large, with its fakeram macros
     - 14,507 (42e56b8)
   * - ``gsk_rate_recovery``
     - whole, reduced
     - 22,754 (reduced, 7f20641), 94,597 large (447290a)
   * - ``gsk_planner``
     - whole, reduced
     - 24,440 (reduced, 7f20641), 49,654 large (e8864d5)
   * - ``gsk_host``
     - whole, large
     - 39,838 (9eb3764)
   * - ``gsk_sched``
     - by submodule, large: ``gsk_sched_dispatch``, ``gsk_sched_cands``,
       ``gsk_sched_jobs``, and its own gates in the run of ``gsk_top``
     - 42,687 (reduced, 7f20641)
   * - ``gsk_enc``
     - by submodule, reduced: ``gsk_enc_rm``, ``gsk_enc_front``, and its
       own logic at the large build
     - 54,988 (reduced, 7f20641), 102,917 large (e6bcdcd)
   * - ``gsk_core``
     - by submodule, reduced: ``gsk_sequencer``, ``gsk_psum``,
       ``gsk_node_unit``, ``gsk_path_ctrl``, ``gsk_step_engine``, and its
       own logic at the large build
     - 62,779 (reduced, 7f20641), 1,312,735 large (953d164)

The own logic of ``gsk_top`` is laid out in a run of its own at the large
build, as above.

The reduced figures come from the hierarchy of the first reduced ``gsk_top``
synthesis (``make gl``) on the RTL of 7f20641, which did not change until
those figures were given. The others are rows of the synthesis table.

Port delays
~~~~~~~~~~~

Every port has separate minimum (20 ps) and maximum (a third of the period)
input and output delays. They are referenced to the clock pin of one of the
unit's own flops (``-reference_pin``), because the neighbouring flops share
its insertion delay. Before the clock tree is built that reference is zero,
as in synthesis. Afterwards it follows the unit's own tree at each corner,
which one source latency on a virtual clock could not do for both corners.
``rst_ni`` takes the same delays. It is released synchronously to the
clock, and a unit whose reset in ``gsk_top`` is the engine reset receives
it on that port from the synchronizer's output flop, so recovery and
removal are checked at every flop that either reset clears. The sign-off
report gives them per corner beside setup and hold, and the shortest and
longest insertion delay of each corner, and the check fails without any of
them. The engine reset's wire from its synchronizer to the units is part of
``gsk_top``, which is not laid out whole, so it is covered only by the third
of the period that each unit's port leaves outside.

The runs up to 16bb41c used a virtual port clock at 120 ps for every unit.
That left the outputs of ``gsk_cand_buf`` too tight at the slow corner,
where its own tree is far longer, and it is the reason for the reference
pin.

Placement and routing settings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every unit is placed at 40 % core utilization and a placement density of
0.55. Seven units are spread at 30 % and 0.45, because detailed routing left
them with violations at the common setting:

- ``gsk_rate_recovery``, in its reorder and gather multiplexers;
- ``gsk_sched_dispatch``, ``gsk_sched_cands`` and ``gsk_cand_buf``, in
  their first runs;
- ``gsk_step_engine``, in its read multiplexers;
- ``gsk_enc_front``, which had 2,492 violations at 30 % of its first
  detailed-routing pass (c6482f1);
- ``gsk_host``, which had 1,983 violations at 30 % of its first
  detailed-routing pass (953d164). At the lower density on the RTL of this
  tree its detailed routing had no violation at 20 % of the first pass, at
  13.7 GB on three threads, when it was stopped to free memory.

Hold is repaired on estimated wires with a 25 ps margin
(``HOLD_SLACK_MARGIN``). Without it, the first ``gsk_err_ctrl`` run lost
its repaired hold slack after routing and extraction and missed at the fast
corner on ``log_valid_o``.

RAM macros have every pin on one long edge. The automatic macro placer set
the candidate buffer's three macros back to back with a halo of 2 um, so
two of the pin edges faced the back of a neighbour across a 4 um channel,
and detailed routing left thousands of violations and passed 11 GB. The
encoder's own logic showed the same with its two register files. In the
candidate buffer and in the runs of the encoder's and the core's own logic
the macros are therefore placed by ``syn/macro_place.tcl`` in rows from the
lower left corner of the core. Each macro is turned so that its pins face
right, with a channel of standard cells of ``GSK_MACRO_CHANNEL`` before the
next macro (15 um in the candidate buffer, 12 um elsewhere), and a row that
is full continues 10 um above. The script stops the run when a macro does
not fit or has pins on a top or bottom edge.

Detailed routing needs about 0.3 GB for each 1,000 um2 of these sparse
cores, so each core is kept no larger than its macros and pins need:

- ``gsk_cand_buf`` has a fixed core of 117.8 by 173.9 um, just larger than
  its row of three macros 166.6 um tall, and no pins on its left edge;
- the encoder's own logic takes the common 40 % utilization, with no pins
  on its left edge;
- the core's own logic holds 31 register files and about 3,200 ports, so it
  is placed at 22 % utilization with pins on every edge and a 12 um channel
  behind its first column of macros.

The register files of the core's own logic take their write data straight
from its ports, whose minimum delay is 20 ps against a 50 ps hold time at
each macro pin. Hold repair there needs more buffers than the resizer's
default cap of a fifth of the cells, so ``syn/hold_buffers.tcl`` lifts the
cap for that run. ``gsk_cand_buf`` is routed on two threads.

Results
~~~~~~~

Run time is the sum of the flow's steps and peak memory the largest of any
step, both from the flow's logs. The runs below were made two to five side
by side on two threads each, on an 8-core machine of 23 GB. Every run in the
first table used the RTL, configuration, constraints and sign-off check of
960e8c0, whose later commits change documents and comments and move one
layout setting to another block with the same value, and passed every rule
above.

.. list-table:: ``make pnr`` runs on this tree, 575 MHz
   :header-rows: 1

   * - unit
     - build
     - cells
     - cell area (um2)
     - WC setup / hold slack (ps)
     - BC setup / hold slack (ps)
     - WC recovery / removal slack (ps)
     - BC recovery / removal slack (ps)
     - clock tree WC / BC (ps)
     - DRC
     - unrouted
     - run time
     - peak memory
     - result
     - tree
   * - ``gsk_err_ctrl``
     - large
     - 1,941
     - 229.0
     - +613.8 / +55.0
     - +886.9 / +22.1
     - +832.2 / +55.0
     - +977.7 / +27.8
     - 101.8 to 119.0 / 49.9 to 58.6
     - 0
     - 0
     - 11.9 min
     - 1.54 GB
     - pass
     - 960e8c0
   * - ``gsk_dma``
     - large
     - 9,062
     - 1,125.1
     - +188.2 / +42.1
     - +379.9 / +18.9
     - +722.3 / +63.4
     - +928.0 / +25.4
     - 117.0 to 141.1 / 63.5 to 79.8
     - 0
     - 0
     - 36.5 min
     - 3.49 GB
     - pass
     - 960e8c0
   * - ``gsk_cand_buf``
     - large
     - 20,385 and 3 macros
     - 12,520.6
     - +139.5 / +59.2
     - +349.9 / +11.5
     - +649.3 / +97.6
     - +852.5 / +38.5
     - 268.3 to 325.7 / 155.9 to 199.0
     - 0
     - 0
     - 93.2 min
     - 7.35 GB
     - pass
     - 960e8c0
   * - ``gsk_sched_dispatch``
     - large
     - 14,141
     - 1,728.8
     - +99.9 / +32.2
     - +365.6 / +20.8
     - +835.3 / +38.5
     - +955.9 / +27.5
     - 155.5 to 183.3 / 86.2 to 104.7
     - 0
     - 0
     - 64.2 min
     - 4.99 GB
     - pass
     - 960e8c0
   * - ``gsk_sequencer``
     - reduced
     - 1,167
     - 122.2
     - +91.4 / +42.9
     - +327.5 / +23.9
     - +924.0 / +42.9
     - +1,023.9 / +23.9
     - 85.7 to 94.8 / 42.5 to 46.9
     - 0
     - 0
     - 9.1 min
     - 1.24 GB
     - pass
     - 960e8c0
   * - ``gsk_psum``
     - reduced
     - 4,491
     - 565.1
     - +249.3 / +49.7
     - +721.1 / +25.0
     - +939.2 / +66.5
     - +1,026.8 / +31.0
     - 138.9 to 162.3 / 68.8 to 83.3
     - 0
     - 0
     - 27.4 min
     - 4.82 GB
     - pass
     - 960e8c0
   * - ``gsk_node_unit``
     - reduced
     - 6,063
     - 707.4
     - +158.4 / +44.1
     - +357.4 / +24.4
     - +904.4 / +48.5
     - +1,015.2 / +27.8
     - 124.2 to 142.9 / 63.3 to 74.2
     - 0
     - 0
     - 26.2 min
     - 2.34 GB
     - pass
     - 960e8c0
   * - ``gsk_enc_rm``
     - reduced
     - 13,223
     - 1,419.9
     - +125.5 / +61.9
     - +394.0 / +22.8
     - +733.2 / +61.9
     - +905.4 / +32.5
     - 117.9 to 141.8 / 67.5 to 83.1
     - 0
     - 0
     - 60.1 min
     - 4.03 GB
     - pass
     - 960e8c0
   * - ``gsk_step_engine``
     - reduced
     - 23,869
     - 3,062.5
     - +42.0 / +37.7
     - +315.8 / +20.4
     - +892.9 / +87.5
     - +1,006.6 / +32.9
     - 172.3 to 205.0 / 103.0 to 124.5
     - 0
     - 0
     - 88.6 min
     - 7.83 GB
     - pass
     - 960e8c0
   * - ``gsk_enc`` own logic
     - large
     - 6,073 and 2 macros
     - 1,229.4
     - +433.8 / +37.6
     - +486.6 / +15.1
     - +893.1 / +54.6
     - +997.1 / +31.1
     - 135.3 to 173.4 / 74.9 to 103.0
     - 0
     - 0
     - 29.5 min
     - 3.20 GB
     - pass
     - 960e8c0
   * - ``gsk_core`` own logic
     - large
     - 24,100 and 31 macros
     - 6,962.2
     - +129.8 / +29.9
     - +352.7 / +11.2
     - +959.6 / +85.6
     - +1,030.7 / +35.1
     - 221.7 to 302.8 / 135.0 to 189.6
     - 0
     - 0
     - 81.3 min
     - 10.86 GB
     - pass
     - 960e8c0
   * - ``gsk_top`` own logic
     - large
     - 1,678
     - 179.0
     - +230.7 / +37.6
     - +394.0 / +20.2
     - +988.2 / +43.3
     - +1,055.8 / +20.2
     - 107.4 to 125.9 / 50.6 to 60.0
     - 0
     - 0
     - 12.0 min
     - 1.13 GB
     - pass
     - 960e8c0
   * - ``gsk_path_ctrl``
     - reduced
     - 16,993
     - 2,223.7
     - +32.0 / +45.7
     - +295.8 / +22.2
     - +801.9 / +46.8
     - +947.1 / +32.2
     - 153.4 to 194.9 / 86.1 to 112.3
     - 0
     - 0
     - 87.5 min
     - 5.52 GB
     - pass
     - 960e8c0

The candidate buffer passes for the first time. With its macros in a row
and its core just larger than the row (20,488 um2 against 40,624 um2 at
30 % utilization), detailed routing went from 3,321 violations after the
first pass to none, at a peak of 7.35 GB. Its earlier runs with the
automatic macro placement were stopped above 11 GB, and a run of this
session with 30 um channels in the larger core was stopped by the memory
limit at 12.8 GB, with 2,029 violations at 80 % of its first pass. It was
laid out in a working copy whose RTL, constraints and settings for the unit
are those that 960e8c0 took over, and its final report was written again
with this tree's check. Its macro placement is the one that
``syn/macro_place.tcl`` of 960e8c0 gives.

The own logic of the encoder and of ``gsk_top`` passed at its first run.
The core's own logic passed at 22 % utilization after a run at 15 % was
stopped by the memory limit at 12 GB in detailed routing. The step engine
and the partial sums pass with their bank tables inside. The runs of the
core's own logic, the step engine and ``gsk_path_ctrl`` were stopped by the
memory limit in detailed routing and resumed from their global routing,
and their run time counts the resumed step only.

The units in the next table were not laid out again on this tree, for lack
of time beside the runs above. Their RTL, configuration and constraints
equal this tree's, but their reports predate the clock, port, constraint
and marker lines of the sign-off check, so ``make pnr-check`` fails them as
lacking those lines until they run again. ``gsk_host`` has no passing run.
Its run of this session had no violation at 20 % of its first
detailed-routing pass, at 13.7 GB on three threads, when it was stopped to
free memory for the others.

.. list-table:: Latest earlier runs, recovery and removal timed, sign-off lines of that check only
   :header-rows: 1

   * - unit
     - build
     - cells
     - cell area (um2)
     - WC setup / hold slack (ps)
     - BC setup / hold slack (ps)
     - WC recovery / removal slack (ps)
     - BC recovery / removal slack (ps)
     - clock tree WC / BC (ps)
     - DRC
     - unrouted
     - run time
     - peak memory
     - result
     - tree
   * - ``gsk_planner``
     - reduced
     - 24,531
     - 3,038.5
     - +408.4 / +54.0
     - +933.8 / +19.9
     - +813.2 / +81.0
     - +942.4 / +37.4
     - 161.6 to 188.6 / 93.4 to 113.3
     - 0
     - 0
     - 54.4 min
     - 7.13 GB
     - pass
     - 7375340
   * - ``gsk_sched_jobs``
     - large
     - 29,032
     - 3,605.7
     - +46.4 / +41.9
     - +352.8 / +20.0
     - +776.3 / +54.9
     - +945.3 / +24.4
     - 173.4 to 205.5 / 101.2 to 124.8
     - 0
     - 0
     - 57.4 min
     - 7.98 GB
     - pass
     - b1eacb8
   * - ``gsk_enc_front``
     - reduced
     - 39,193
     - 4,697.3
     - +56.1 / +48.1
     - +438.4 / +18.7
     - +642.8 / +48.1
     - +865.1 / +28.8
     - 210.8 to 246.9 / 126.0 to 150.0
     - 0
     - 0
     - 68.0 min
     - 12.68 GB
     - pass
     - e6bcdcd
   * - ``gsk_sched_cands``
     - large
     - 17,680
     - 2,751.1
     - +50.5 / +44.2
     - +576.6 / +20.7
     - +715.3 / +56.9
     - +928.5 / +28.3
     - 173.7 to 204.7 / 100.7 to 123.9
     - 0
     - 0
     - 47.7 min
     - 7.00 GB
     - pass
     - e6bcdcd
   * - ``gsk_rate_recovery``
     - reduced
     - 22,141
     - 2,802.0
     - +320.3 / +68.4
     - +798.3 / +22.0
     - +826.0 / +75.9
     - +973.0 / +30.5
     - 174.1 to 201.7 / 102.6 to 122.9
     - 0
     - 0
     - 44.4 min
     - 7.27 GB
     - pass
     - e6bcdcd

Gate-level checks
-----------------

``make gl`` synthesizes ``gsk_top`` at the reduced configuration with the
flow's synthesis (``build/gl``) and runs the cocotb tests of ``dv/gl`` on it.
The test plan (Gate-level checks) describes the tests. The small ``gsk_top``
(543,138 cells linked with its core) is too large to simulate at gate level
here. The top keeps the core as a black box, so the core is synthesized in
its own run and both netlists are simulated together.

At e6bcdcd the two netlists linked meet 575 MHz at the slow corner before
placement with +125.9 ps (+176.4 ps at 3e0ceef), and OpenSTA finds no path
from an input to an output. They have 275,808 cells and 34,973 flops. The
top took 8.5 minutes (2.4 GB) beside three layouts.

.. list-table:: Gate-level tests
   :header-rows: 1

   * - test
     - simulator
     - what it checks
     - result
     - tree
   * - ``test_gl_decode``
     - Icarus, netlist from X
     - BUILD registers, one AL1 decode against the model
     - pass (1.9 min)
     - e6bcdcd
   * - ``test_gl_from_x``
     - Icarus, netlist from X
     - control outputs known through bring-up, the first fetches and the LLR
       stream of the candidate
     - pass (1.6 min)
     - e6bcdcd
   * - ``test_gl_decode``
     - Verilator, RTL at the reduced configuration
     - same as the Icarus run
     - pass
     - 3e0ceef
   * - ``test_gl_decode``
     - Verilator, netlist with the ASAP7 cell models and the flop models of
       ``dv/gl``
     - same
     - pass at 7e457b5 (``GSK_CXX_OPT=-O0``, 38 min with the RTL run). At
       3e0ceef its build was stopped after 28 minutes at 5.3 GB, beside two
       layouts, when the machine ran out of memory
     - 7e457b5

At 3e0ceef ``make gl`` ran whole (1 h 15 min) up to the stopped netlist
build. At e6bcdcd ``make gl-x`` and the Icarus run of ``test_gl_decode`` were
run, and the two Verilator runs were not. ``make gl`` compiles at -O1 with two jobs unless
``GSK_CXX_OPT`` and ``GSK_BUILD_JOBS`` are set.

Three measures keep the netlist runs meaningful:

- The fakeram macros have behavioural models in ``dv/gl``
  (``fakeram_256x128`` and ``fakeregfile_128x64``, the two that the reduced
  build uses), which spoil their contents when an enable or address is
  unknown. They test each input for unknown bits on its own, because Icarus
  13 misreads ``$isunknown`` on some concatenations of known bits.
- The node unit's penalty sums are reset (e4eb77d). The RTL overwrites them
  at the first write of a node, but the netlist kept an unknown start value
  through two gates that cancel, and it reached ``m_axi_awvalid``.
- In Verilator the netlist takes its two flop cells (``DFFHQx4``,
  ``DFFASRHQNx1``) from models in ``dv/gl`` and every other cell from the
  platform. Verilator updates the platform's sequential UDPs before other
  flops and the RAM models sample the same edge. With them a two-flop test
  read the new value instead of the old one, and ``test_gl_decode`` on the
  netlist ended with an LLR error where the RTL detects the candidate.
  Icarus keeps the platform's models, as the check from X asks.

The monitor of ``test_gl_from_x``, given ``m_axi_wdata`` as well, fails at
the ninth cycle after reset, so it does see unknown values in this netlist.

Error-rate runs
---------------

``make bler`` runs the fixed-point model at the recommended setting
(BASE_FACTOR 11, SLOPE_FACTOR 56, GATE_FACTOR 32) and with LIMIT_ENABLE
clear against two floating-point references, outside CI: a CA-SCL with exact
LLR updates, which forks every CRC bit and checks the CRC at the end, and a
min-sum list decoder with the product's hard CRC rule, which isolates the
loss of the fixed-point arithmetic. Its parts (``--parts`` of
``dv/bler/run_bler.py``) are the gap at BLER 1e-2, the BLER floor, the
RNTI-neighbour rate, the noise-only cycles, the false-detection estimate and
clean codewords. The microarchitecture specification (Measured results)
gives the tables of the gap, floor, neighbour and arithmetic runs of
f9f4b17 and d02ff43.

Gap
~~~

``python3 dv/bler/run_bler.py --parts gap --workers 3`` at f9f4b17 (N=512,
K=64, L=8, QPSK over AWGN, one RNTI, 2,000 frames a point, every level, 55
minutes) gives these gaps at BLER 1e-2 (recommended setting / LIMIT_ENABLE
clear):

.. list-table::
   :header-rows: 1

   * - reference
     - AL1
     - AL2
     - AL4
     - AL8
     - AL16
   * - floating-point CA-SCL
     - -0.11 / 0.11 dB
     - 0.32 / 0.32 dB
     - 0.38 / 0.38 dB
     - 0.55 / 0.52 dB
     - 0.41 / 0.37 dB
   * - floating point, hard CRC rule
     - -0.22 / 0.01 dB
     - 0.01 / 0.01 dB
     - 0.02 / 0.02 dB
     - 0.06 / 0.03 dB
     - 0.14 / 0.11 dB

The floating-point decoder with the hard rule is itself 0.10 to 0.49 dB
behind the CA-SCL, so the hard tail is the whole of the miss against the
CA-SCL. Decoding the AL8 and AL16 frames again with 9-bit or unsaturated
stage LLRs, unsaturated repetition combining, or floating point on the 6-bit
or 8-bit entry LLRs moved no crossing (``--arithmetic``).

BLER floor
~~~~~~~~~~

At f9f4b17 the floor part ran at 2,000 frames a point instead of 10,000
(``--parts floor --floor-frames 2000``, 34 minutes), and at AL8 and AL16
again at 4,000 (``--levels 16,8 --floor-frames 4000`` at d02ff43, 16
minutes). Against the hard-rule float 0.3 dB lower, the fixed-point decoder
was above at one point in the 2,000-frame run (AL16 at -8.75 dB, 4 errors
against 1) and at none in the 4,000-frame run, so the arithmetic shows no
floor of its own. Against the CA-SCL it is above at 14 points of AL2 to AL16
(5 each at AL8 and AL16 in the 4,000-frame run), which is the cost of the
hard tail.

The earlier floor runs at 10,000 frames a point against the CA-SCL alone
found these points above it (frame errors, fixed against float):

.. list-table::
   :header-rows: 1

   * - level
     - Es/N0 (dB)
     - errors
     - tree
   * - AL2
     - 0.0 / 1.0 / 1.5
     - 18 / 12, 3 / 0, 2 / 0
     - 203578d
   * - AL4
     - -3.75 / -3.25 / -2.75 / -2.25 / -1.75
     - 77 / 48, 29 / 6, 17 / 1, 6 / 0, 2 / 0
     - 5817b23
   * - AL8
     - -7.25 / -6.75 / -6.25 / -5.75
     - 214 / 198, 78 / 30, 30 / 8, 13 / 0
     - 5817b23
   * - AL8
     - -5.25 / -4.75 / -4.25
     - 4 / 0, 2 / 0, 1 / 0
     - 1ff48c7
   * - AL16
     - -10.25 / -9.75 / -9.25 / -8.75 / -8.25 / -7.75
     - 222 / 166, 75 / 39, 30 / 7, 10 / 1, 5 / 0, 1 / 0
     - 1ff48c7

The fixed-point decoder model is the same at these three trees and at
f9f4b17. AL4 is below at its
crossing (209 against 210) and at -1.25 dB (0 and 0). Every AL8 point is
above, its crossing included, and every AL16 point but the last (-7.25 dB,
0 and 0).

Nearly every lost frame that the floating-point decoder keeps is lost by
the kill at the least reliable CRC bit after the last payload bit, p_8
(leaf 240 of 256 at AL2, 496 of 512 at AL4 and AL8), where the transmitted
path's hard decision has the wrong sign. This was found with ``run_bler.py
--floor-causes`` at AL2 (66b7e3d) and a trace of AL4 and AL8 samples. Two
rules have been tried against it:

- The CRC gate on every tail bit removed the loss but raised the
  false-detection estimate 3.0 to 3.4 times.
- The gate at the weakest tail bit only, studied in the model, removed the
  AL2 floor. Its false-detection estimate is 2.46 times that of GATE_FACTOR
  0 at AL1 with L=2, above the factor of 2 that the architecture allows, and
  at AL4 it leaves frames whose decision there has a magnitude at or above
  the gate (design review, rows T1 to T10).

Neither was adopted. A forked tail was rejected in review, because a path
that flips a scrambled CRC bit to match a listed RNTI is the codeword of the
RNTI one bit away (design review, Review of a forked tail). The CA-SCL
reported such a neighbour's DCI as the listed RNTI's in 17 to 85 of 3,200
frames at AL2 to AL16, all at p_8, and the fixed-point decoder in none
(``--parts neighbour --neighbour-frames 200`` at f9f4b17, 200 frames a bit
instead of 500).

Noise-only cycles
~~~~~~~~~~~~~~~~~

The noise part runs 500 candidates a condition. The 69 conditions of L=8 ran
at 5817b23, where the mean cycles of a noise-only candidate range from 0.11
of a full decode (AL16, A=12) to 0.94 (AL16, A=140, N=1,024, four RNTIs).
The 57 of L=4, 44 at 5817b23 and the other 13 at 1ff48c7, range from 0.18
(AL16, A=12) to 0.85 (A=84 at AL4, AL8 and AL16). The part's summary was not
printed, because the part ran in pieces.

Clean codewords at N=1,024
~~~~~~~~~~~~~~~~~~~~~~~~~~

The model test ``test_n1024_clean_codeword_recommended`` detects a noiseless
AL8 and an AL16 codeword at N=1,024 with A=100 at the recommended limit. The
last run of the clean part (``python3 dv/bler/run_bler.py --parts clean``)
predates the recommended limit, so its figures are not given here. The other
figures of the model (noise-only cycles over every level, payload size, N and
LLR scale, and the false-detection estimate) are in the microarchitecture
specification.
