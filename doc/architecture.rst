Gresik-SCL microarchitecture
============================

Gresik-SCL decodes PDCCH candidates with a CRC-aided successive-cancellation
list (CA-SCL) decoder and encodes uplink control information with a polar
encoder and rate matcher. Both builds come from ``gsk_pkg::gsk_cfg_t`` and run
on one clock near 575 MHz. This note fixes the arithmetic of every unit that
makes a decision, so that the Python model in ``dv/model`` can be written from
it alone and agree with the RTL bit for bit. Ports, registers and records are
in the interface specification, and we do not repeat them here.

.. list-table:: Builds
   :header-rows: 1

   * - field
     - ``GskCfgLarge``
     - ``GskCfgSmall``
   * - list size L (``NumPaths``)
     - 8
     - 4
   * - decoder cores (``NumCores``)
     - 2
     - 1
   * - processing elements per path P (``NumPe``)
     - 64
     - 16
   * - N_MAX (``1 << NMaxLog2``)
     - 1,024
     - 512
   * - candidate buffer (``BufWords``)
     - 2,048 words
     - 512 words

A descriptor may ask for list size 1, 2, 4 or 8 up to the build's L. In this
note L is the descriptor's list size and path indices run from 0 to L - 1.

Units
-----

The units below pass the shared types of ``gsk_pkg``. Each arrow of the block
diagram in the README is one of these bundles.

.. list-table::
   :header-rows: 1

   * - unit
     - module
     - takes
     - produces
   * - host interface, rings, job tracker
     - ``gsk_host``
     - AXI4-Lite, descriptors through the DMA client port
     - ``gsk_dec_job_t`` per ring, job records
   * - LLR ingest and candidate buffer
     - ``gsk_llr_slice``, ``gsk_llr_ingest``, ``gsk_cand_buf``, ``gsk_occasions``
     - ``s_axis_llr`` with ``gsk_llr_user_t``, ``gsk_region_cfg_t``
     - slot valid bits, occasion counters, ``gsk_buf_rd_rsp_t``
   * - blind-search scheduler
     - ``gsk_sched``
     - ``gsk_dec_job_t``
     - ``gsk_plan_req_t``, ``gsk_rr_req_t``, ``gsk_task_t``, cancels, ``gsk_cand_rec_t``
   * - rate recovery
     - ``gsk_rate_recovery``
     - ``gsk_rr_req_t``, buffer words
     - channel-slot rows of 2P recovered LLRs, ``gsk_rr_rsp_t``
   * - frozen-set and node planner
     - ``gsk_planner``
     - ``gsk_plan_req_t``
     - ``gsk_plan_wr_t`` (``gsk_plan_hdr_t``, ``gsk_node_t``, ``gsk_info_t``)
   * - decoder core (datapath, path manager, CRC and selection)
     - ``gsk_core``
     - ``gsk_task_t``, plan and channel-slot writes, cancels
     - ``gsk_task_result_t``
   * - polar encoder and rate matcher
     - ``gsk_enc``
     - encode jobs, payload through the DMA client port
     - ``m_axis_cw``
   * - DMA engine
     - ``gsk_dma``
     - ``gsk_dma_req_t`` from two clients
     - ``gsk_axi_req_t``
   * - error and recovery controller
     - ``gsk_err_ctrl``
     - watchdog, parity and ECC events
     - cancels, retries, engine reset

Inside a core the SCL datapath and the path manager meet at one pass
interface. The datapath computes, for one pass, each path's hard decision and
two penalties (``pass_base`` for the hard-decision choice and ``pass_flip``,
the extra cost of the other bit). The path manager (``gsk_path_ctrl``) answers
with the parent and decided bit of every new path index, and the bank pointer
tables (``gsk_bank_table``) follow the clones. A pass is one of three kinds.

.. list-table::
   :header-rows: 1

   * - pass kind
     - used for
     - fork
   * - ``PassFrozen``
     - a rate-0 node, or the frozen first leaf of an SPC node
     - no
   * - ``PassInfo``
     - an information leaf, a REP node whose last leaf is a payload bit, each
       information leaf of a rate-1 or SPC node
     - yes
   * - ``PassCrc``
     - a CRC leaf, or a REP node whose last leaf is a CRC bit
     - no

Fixed-point formats
-------------------

.. list-table::
   :header-rows: 1

   * - quantity
     - format
     - range
   * - stream LLR
     - 8-bit signed
     - -128 to +127
   * - channel LLR (candidate buffer)
     - 6-bit signed, symmetric saturation on ingest
     - -31 to +31
   * - recovered LLR (channel slot)
     - 7-bit signed
     - -63 to +63
   * - stage LLR
     - 8-bit signed, symmetric
     - -127 to +127 (-128 is never produced)
   * - penalty sum
     - 17-bit unsigned
     -
   * - path metric
     - 16-bit unsigned, saturating
     - 0 to 65,535
   * - per-task offset and absolute metric
     - 24-bit unsigned, saturating
     - 0 to 0xFFFFFF
   * - LLR scale S (per task)
     - 16-bit unsigned
     - 0 to 63 N
   * - BASE_FACTOR, SLOPE_FACTOR (descriptor)
     - 8-bit unsigned, 1/256 of S
     - 0 to 255
   * - limit start, S x BASE_FACTOR
     - 24-bit unsigned, 1/256 metric unit
     - 0 to 16,450,560
   * - limit step, (S x SLOPE_FACTOR) >> log2 N
     - 14-bit unsigned, 1/256 metric unit per leaf
     - 0 to 16,065
   * - limit
     - 25-bit unsigned, 1/256 metric unit
     - 0 to 32,901,120

A positive LLR favours bit 0 everywhere. Channel-slot values are
sign-extended into stage LLRs. We write sat127(x) for min(max(x, -127), 127),
sat63 likewise, and sat16, sat24 for min(x, 65,535) and min(x, 0xFFFFFF).

The absolute metric of a path is sat24(offset + metric).

Code construction
-----------------

Polar coding, rate matching and the CRCs follow TS 38.212 as py3gpp
implements them. Where py3gpp has no implementation (N below 2^n_max,
puncturing, shortening, parity-check bits, coded-bit interleaving) we follow
TS 38.212 directly.

Code length and mode
~~~~~~~~~~~~~~~~~~~~

N = 2^n with n from TS 38.212 section 5.3.1.2:

- n1 = ceil(log2 E) - 1 if 8E <= 9 * 2^(ceil(log2 E) - 1) and 16K < 9E, else
  n1 = ceil(log2 E);
- n2 = ceil(log2 8K);
- n = max(min(n1, n2, n_max), 5).

A decode job has n_max = 9, or 10 when its descriptor asks for it on a build
whose N_MAX is 1,024. The rate-matching mode is repetition when E >= N,
puncturing when 16K <= 7E, and shortening otherwise. ``gsk_pkg`` carries both
rules as ``polar_n_log2`` and ``polar_rm_mode``.

Frozen set
~~~~~~~~~~

The reliability sequence is Table 5.3.1.2-1 of TS 38.212, Q_0 (least
reliable) to Q_1023. For a code of length N we keep its entries below N in
their order. J(n) = P(floor(32n/N)) * N/32 + (n mod N/32) is the sub-block
interleaver of section 5.4.1.1 with the pattern P of Table 5.4.1.1-1.

Pre-freezing follows TS 38.212 section 5.4.1.1 when E < N:

- puncturing freezes J(0) to J(N - E - 1), and also every index below
  ceil(3N/4 - E/2) when 4E >= 3N, or below ceil(9N/16 - E/4) otherwise;
- shortening freezes J(E) to J(N - 1).

The K + n_PC most reliable indices that are not pre-frozen form the
information set. For uplink payloads of 12 to 19 bits, n_PC = 3 parity-check
bits take the n_PC - n_PC_wm least reliable of these indices, and n_PC_wm = 1
(when E - K + 3 > 192) takes the most reliable index of minimum row weight
(fewest ones in its binary index) among the K most reliable ones.

The parity-check values come from the cyclic 5-bit register y_0 to y_4 of
section 5.3.1.2, which rotates by one at every index n. A data position takes
u_n = c'_k and sets y_0 = y_0 XOR u_n. A parity-check position takes
u_n = y_0 and leaves the register unchanged. A parity-check bit is therefore
the XOR of every data bit at a lower index with the same index mod 5, and the
data bits below an earlier parity-check position of that class count too.
For A = 12 and E = 90 (K = 18, n_PC_wm = 0, N = 128, puncturing) the
information set is u62, u63, u93 to u95, u103, u107, u109 to u111, u115,
u117 to u119 and u121 to u127. The parity-check bits are u62, u93 and u103,
and c_0 is placed at u63, so u93 = u103 = c_0.

For the target code (A = 40, K = 64, aggregation level 4, E = 432, N = 512,
puncturing) the information set is u247, u251, u253 to u255, u351, u367,
u375, u379, u381 to u383, u415, u431, u438, u439, u441 to u447, u461 to u463,
u467, u469 to u471, u473 to u479, u483, u485 to u487 and u489 to u511.

CRC and input interleaving
~~~~~~~~~~~~~~~~~~~~~~~~~~

A DCI carries K = A + 24 bits c_0 .. c_(K-1): the payload a_0 .. a_(A-1)
followed by CRC bits p_0 .. p_23. The CRC is CRC24C of TS 38.212 section 5.1
over 24 ones followed by the payload. The last 16 CRC bits are XORed with the
RNTI, its most significant bit onto p_8. The interleaver of section 5.3.1.1
(I_IL = 1, Table 5.3.1.1-1 with K_IL_max = 164) gives c'_k = c_(Pi(k)), where
Pi lists the table entries at or above 164 - K, minus 164 - K, in table
order. Information leaf k in increasing index order carries c'_k.

The decoder checks the CRC incrementally. The CRC of the 24 ones followed by
a payload is linear in the payload:

- ``crc_init`` is the CRC of 24 ones followed by A zeros;
- the check row G_i of payload bit a_i is x^(24 + A - 1 - i) mod g(x);
- the CRC of a payload is ``crc_init`` XOR the rows of its one bits.

Rows and states are 24-bit words with p_0 in bit 23. For A = 40,
``crc_init`` is 0x2F11FD. The interleaver places every CRC bit after all
payload bits that its row depends on, and the planner checks this.

Uplink control uses CRC6 (A of 12 to 19) or CRC11 (A of 20 to 1,012), no
input interleaving and n_max = 10. Coded-bit interleaving follows section
5.4.1.3: the smallest T with T(T + 1)/2 >= E, a triangle filled row by row
and read column by column, skipping empty cells. Payloads that need
code-block segmentation are refused.

Encoder
-------

The encoder builds u from the information set and the interleaved or plain
bits, computes x = u G_N with G_N the n-fold Kronecker power of [[1, 0], [1,
1]], then y_n = x_(J(n)) and selects E bits:

- repetition: e_k = y_(k mod N);
- puncturing: e_k = y_(k + N - E);
- shortening: e_k = y_k.

The uplink mode then applies coded-bit interleaving when the descriptor asks
for it. Downlink loopback runs the DCI chain above with n_max = 9 and without
coded-bit interleaving.

Encoder pipeline
~~~~~~~~~~~~~~~~

``gsk_enc`` holds up to three encode jobs at once, one in each stage below,
and hands a job on only when the next stage is free. Every stage keeps the
job's ring, sequence number and tag with it, so packets and completions
leave in dispatch order.

- The front end (``gsk_enc_front``) reads the payload into a 1,024-bit
  register, runs the CRC 16 bits a cycle, compacts the DCI input interleaver
  16 table entries a cycle into c', places 32 u positions a cycle and then
  runs one butterfly stage of N/2 XORs a cycle in place. The reliability walk
  (``gsk_enc_walk``) runs beside the payload read and takes 16 sequence
  entries a cycle from the reliable end, so the encoder never waits for the
  decoder's planner. During placement the walk shifts its information and
  parity-check masks down 32 positions a cycle, so the placement always
  reads the lowest 32. The prefix counts of the placement and of the input
  interleaver are taken one cycle ahead, from the group that is in place in
  the next cycle, which costs no cycle because that group is known early.
  The data bits that a group takes from the payload or c' are registered,
  and the parity-check bits are added when the group is written in the next
  cycle. This keeps the shift of the source pointer and the parity-check
  chain in separate cycles, and it delays the butterflies by one cycle.
  The CRC update starts at flops. Each 16-bit chunk and a one-hot select of
  its bit count are loaded in the cycle before the chunk is used, and chunk
  0 is taken from the first payload beat as it arrives, so the CRC still
  takes ceil(A/16) cycles.
- The rate matcher (``gsk_enc_rm``) loads y = x permuted by J(n) in one
  cycle and writes the E output bits into one half of the output buffer.
  Without coded-bit interleaving it writes one 64-bit word a cycle. With it,
  each cycle takes up to 16 rows of one column of the triangle, reads their
  bits out of y and packs them into 64-bit words.
- The streamer (``gsk_enc_stream``) reads its packet's half of the buffer
  one word a cycle into the output stage, waits for the last beat to leave,
  frees the half and sends the completion.
- The output stage (``gsk_enc_out``) is a four-beat queue and the output
  register. It runs on the block reset and closes an open packet.

The output buffer is ``gsk_ram_1r1w`` of 256 words of 64 bits, two halves of
8,192 bits, so the rate matcher fills one half while the other streams. The
payload, u, the information and parity-check masks and y are flop registers
of 1,024 bits (512 in the small build).

.. list-table:: Cycles of one job, by construction
   :header-rows: 1

   * - stage
     - cycles
   * - payload read
     - DMA latency plus ceil(A/128) beats
   * - CRC
     - ceil(A/16)
   * - input interleaving (loopback)
     - 11
   * - reliability walk (beside the read)
     - at most 64 plus 6
   * - placement and butterflies
     - N/32 + n + 1
   * - rate matching without coded-bit interleaving
     - 2 + ceil(E/64)
   * - rate matching with coded-bit interleaving
     - 5 + the sum over the T columns of ceil(rows/16), about E/16 + T
   * - streaming
     - 3 + ceil(E/64) at full ``tready``

Each cycle of the triangle computes, for lane t, the row-major index i T -
i(i - 1)/2 + j of row i0 + t as the column's index at i0 plus t(T - i0) -
t(t - 1)/2, so only the step to the next group of 16 rows closes a loop.

Aborts and resets
~~~~~~~~~~~~~~~~~

Each stage compares its job's ring with the ring-abort levels. A front end
that is reading the payload raises the DMA client's ``orphan`` for one cycle,
so the read is drained inside the DMA engine, and every aborted stage passes
its job on as JOB_ABORTED without further work. The streamer stops its reads
and asks the output stage to close. The output stage then drops its queued
beats, lets the valid beat go and, if the packet is open, adds the closing
beat with the job's tag. A job whose completion reaches the tracker after
the abort keeps the tracker's ABORTED status.

During the engine soft reset the isolation input holds the client's
``orphan`` high and makes the output stage close an open packet in the same
way and ignore the streamer. Everything but the output stage is in the
engine reset, and the job port takes no job until one cycle after that reset
ends.

Unit testbench ports
~~~~~~~~~~~~~~~~~~~~

``dv/unit/enc/tb_gsk_enc.sv`` wraps ``gsk_enc`` and a DMA engine for one
build (``GSK_BUILD_SMALL`` selects the small one). The payload is read
through the DMA engine's AXI4 manager, so a memory model on ``m_axi`` serves
it, and the host client of the engine stays idle. The wrapper derives K,
n_PC, n and the rate-matching mode from the descriptor fields with the same
rules as the host, and shows them on its outputs. A test must drive only
jobs that pass the host's validation.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``clk_i``
     - in
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - block reset, active low, for the DMA engine and the output stage
   * - ``engine_rst_ni``
     - in
     - 1
     - engine reset, active low, for the rest of the encoder
   * - ``isolate_i``
     - in
     - 1
     - engine soft reset in progress, high from before ``engine_rst_ni``
       falls until after it rises
   * - ``job_valid_i``, ``job_ready_o``
     - in, out
     - 1
     - job handshake
   * - ``job_ring_i``, ``job_seq_i``, ``job_tag_i``
     - in
     - 1, 16, 16
     - ring, sequence number and JOB_TAG of the job
   * - ``job_loopback_i``, ``job_bit_interleave_i``
     - in
     - 1, 1
     - MODE and BIT_INTERLEAVE of the descriptor
   * - ``job_a_i``, ``job_e_i``, ``job_rnti_i``
     - in
     - 10, 14, 16
     - A, E and RNTI of the descriptor
   * - ``job_payload_addr_i``
     - in
     - 40
     - PAYLOAD_ADDR, 16-byte aligned
   * - ``ring_abort_i``
     - in
     - 2
     - ring abort in progress, one level per ring
   * - ``job_k_o``, ``job_n_pc_o``, ``job_n_log2_o``, ``job_mode_o``
     - out
     - 11, 2, 4, 2
     - K, n_PC, n and the mode (0 repetition, 1 puncturing, 2 shortening) as
       derived for the job on ``job_*_i``
   * - ``done_valid_o``, ``done_ready_i``
     - out, in
     - 1
     - completion handshake, one per job, in job order
   * - ``done_ring_o``, ``done_seq_o``
     - out
     - 1, 16
     - ring and sequence number of the completed job
   * - ``done_status_o``
     - out
     - 8
     - OK, PAYLOAD_READ_ERROR or JOB_ABORTED from the status table
   * - ``done_cycles_o``
     - out
     - 16
     - CYCLES of the job record
   * - ``log_valid_o``, ``log_ready_i``
     - out, in
     - 1
     - error-log event handshake
   * - ``log_code_o``, ``log_seq_valid_o``, ``log_ring_o``, ``log_seq_o``,
       ``log_info_o``
     - out
     - 8, 1, 1, 16, 32
     - error-log event (source 4)
   * - ``m_axis_cw_*``
     - out, in
     -
     - codeword stream as at the top level
   * - ``m_axi_*``
     - out, in
     -
     - AXI4 manager as at the top level, writes never issued

LLR ingest
----------

The stream enters through ``gsk_llr_slice``, a register slice of two beats
whose ready is a flop. The slice sits on ``rst_ni`` and the ingest behind it
on the engine reset. The ready flop is cleared in the cycle before edge 1 of
the engine soft reset (the host's occasion advance) and while the clamp is
set or the zero fill runs, and the ingest takes no beat from the slice while
the clamp is set or the fill runs. Beats held in the slice at edge 1
therefore wait through the engine reset and meet a fresh ingest.

The slice keeps its own tlast count and stores with every beat whether it
is the first of a CCE. After an engine reset that cut a CCE, the fresh
ingest sees the rest of that CCE start with a beat that the slice marks as
a later one. The ingest treats such a beat as a first beat with the count
reason already set, so the remainder is never held, writes nothing and
ends as one malformed CCE.

The ingest works on the beat at the head of the slice. For a first beat it
computes the slot BASE_SLOT + CCE from the region's registered range, reads
that slot's valid bit and compares the tag with the region's counter, all in
the cycle in which the beat is at the head:

- the beat is held when its region is legal, its index in range, the beat
  well formed (no tlast, tkeep 0xFFFF, marked first by the slice), and its
  tag newer or current with the slot valid;
- the valid bits are the ingest's own claim bits, set when a well-formed
  current CCE's last beat is taken. Every earlier CCE has passed the same
  stage when a first beat is at the head, so no CCE in flight is missing
  from them and no mark or slow look-up is needed;
- a held beat stays in the slice and is checked again in the next cycle, so
  the release's step, which moves the counter and clears the claim bits at
  the same edge, lets it pass in the following cycle.

The path runs from the head flops through the region select, an 8-bit add
and a 256-to-1 select to the slice's pop, its ready flop and the enables of
its data flops. Nothing of it reaches a port, so it has the whole period.
The input side runs from the port only into the slice's valid and data
flops, and ``tready`` leaves from a flop.

Beats after the first beat of a CCE pass without a check. The classification
in the same stage (written, stale or malformed) calls every CCE of an
illegal region malformed whatever its tag, as well as a CCE at or above
CCE_COUNT. The host keeps a registered legal flag per region, which applies
every rule of the interface specification (OVERLAP among them) and also
rejects descriptors with BAD_REGION. The ingest gives a region whose flag is
clear an empty slot range in its own flops. The flag is registered once more
than the slot fields, so in the cycle in which the ingest already has a new
BASE_SLOT and CCE_COUNT it may still use the old flag. To avoid naming a
slot past the buffer in that cycle, the range stays clipped at the buffer
end.

The events leave in the cycle their tlast beat is taken. A malformed or stale
tlast beat never commits and is never held off, so it can only wait for a
full write slice. The event outputs therefore skip the commit hold. A tlast
on a first beat is always malformed, so ``stale_o`` looks only at a CCE past
its first beat.

The CCE and ECC events wait for the error log in two short queues in
``gsk_top``. They sit on ``rst_ni`` with only their inputs clamped, so an
event that the ingest gives in the cycle before edge 1 is logged during the
engine soft reset, as it is counted.

The ingest registers the reason why the head waits (STATUS.STREAM_HOLD) with
the ``tuser`` of a held first beat. The register resets to RESET, which it
also shows while the clamp is set or the fill runs, and the host reads it
without a further flop.

Candidate gather
----------------

A CORESET region of D symbols (1 to 3) holds 6 * CCE_COUNT REGs. REGs are
numbered time first (TS 38.211 section 7.3.2.2), so REG r lies in resource
block r div D and symbol r mod D. A REG bundle of size B holds REGs iB to iB
+ B - 1. B is 6 in a non-interleaved region. CCE j consists of bundles f(6j/B
+ i) for i = 0 to 6/B - 1. Without interleaving f(x) = x. With interleaving
and interleaver size R, C = 6 * CCE_COUNT / (B R), x = cR + r with r < R, and
f(x) = (rC + c + n_shift) mod (6 * CCE_COUNT / B).

Stream order
~~~~~~~~~~~~

A CCE arrives as 108 LLRs. Its six REGs are sent symbol by symbol, the first
symbol first. Within one symbol the REGs follow the CCE's bundles in the
order i = 0 to 6/B - 1, then resource blocks in increasing order within the
bundle. Each REG gives 18 LLRs, which are its 9 data resource elements in
increasing subcarrier order with the LLR of b(2i) before that of b(2i + 1).
The REG at position q (0 to 5) of this order therefore occupies stream LLRs
18q to 18q + 17 of its CCE, and stream LLR s sits in element s mod 16 of
buffer word s div 16 of the CCE's slot.

Gather order
~~~~~~~~~~~~

Rate recovery reads a candidate's E = 108 AL LLRs in the order of TS 38.211
section 7.3.2.5, frequency first: for each symbol l = 0 to D - 1, the
candidate's REGs of symbol l in increasing resource-block order, 18 LLRs
each. For an interleaved region this sorts the candidate's bundles by their
frequency position, which can interleave the REGs of different CCEs.

As an example take a non-interleaved region of two symbols and a candidate of
CCEs 0 and 1. CCE 0 covers resource blocks 0 to 2 and CCE 1 resource blocks 3
to 5. The gather reads stream positions q = 0, 1, 2 of CCE 0, then q = 0, 1,
2 of CCE 1 (symbol 0), then q = 3, 4, 5 of CCE 0 and q = 3, 4, 5 of CCE 1
(symbol 1).

A second example is an interleaved region of three symbols with two CCEs, B
= 3, R = 2 and n_shift = 0. CCE 0 holds resource blocks 0 and 2, and CCE 1
holds resource blocks 1 and 3. For each symbol the gather reads CCE 0, CCE 1,
CCE 0, CCE 1, each time at the next stream position of that symbol.

Rate recovery
-------------

Rate recovery builds y_0 .. y_(N-1) from the E channel LLRs e_k in gather
order:

- repetition: y_k = e_k for k < N, then for k = N to E - 1 in increasing
  order y_(k mod N) = sat63(y_(k mod N) + e_k), saturating after every
  addition;
- puncturing: y_n = 0 for n < N - E, and y_n = e_(n - N + E) above;
- shortening: y_n = e_n for n < E, and y_n = +63 above.

Sub-block deinterleaving then gives the recovered LLRs d_(J(n)) = y_n, which
are the root LLRs of the decoder. The order of the saturating additions
matters: the sequence +31, +31, +31, -31 on one position ends at 32, not at
62.

We keep the staging array in code order (y), as N_MAX/16 rows of 16 LLRs in
flops, because the gather already delivers y in aligned rows of 16
positions (with a lane mask for the first and last rows). Each cycle one row
is read, its 16 lanes pass through 16 saturating lane adders and the row is
written back, all in the same cycle. A row that returns in the next cycle
(repetition at N = 32) therefore reads the new sums, and no two writes ever
meet in one row, so nothing is serialized and the gather's 16 LLRs a cycle
are taken without a stall. Punctured positions stay at the 0 of the clear at
task start, and the gather sends the shortened positions as rows of +63.

The copy applies the sub-block deinterleaving. Channel row k holds d_(2Pk)
to d_(2Pk + 2P - 1), and lane j of it reads y at the code position of
d_(2Pk + j). For each N that position is a constant, so every lane chooses
among one stage entry per code size and row (17 entries in the large build,
31 in the small one), and the copy still writes one row of 2P LLRs a cycle.
Lanes at or beyond N in the single row of a code shorter than 2P read 0.

The copy also forms the LLR scale S of the task. An adder tree sums the
magnitudes of the 2P lanes written in a cycle, with the lanes of shortening
fills and the lanes at or beyond N masked to 0, into a 16-bit accumulator
that is cleared at the first row. A lane is a fill when it holds +63 in
shortening mode. Channel LLRs stay within 31 and shortening never combines, so
no other recovered LLR of a shortened code reaches +63, and the copy needs no
comparison with E. The accumulator is final in the cycle after the last row
and is stored with the channel-slot tag, so S costs no cycle. The tree has
2P inputs of 6 bits (128 in the large build, 32 in the small one) and is
registered once, after its 16-lane sums, to keep the copy at one row a cycle.

Planner
-------

Every leaf u_i is frozen, a payload bit or a CRC bit. The planner classifies
each subtree of the standard SC tree bottom-up, and the first class that
matches wins:

#. rate-0: every leaf frozen, any size including 1;
#. REP: every leaf frozen except the last, which is a payload or CRC bit,
   size 2 or more;
#. rate-1: every leaf a payload bit, size 2 or 4;
#. SPC: the first leaf frozen and every other leaf a payload bit, size 4;
#. leaf: size 1, a payload bit (``NodeInfo``) or a CRC bit (``NodeCrc``).

Every other subtree is descended. This covers rate-1 and SPC nodes above size
4 and any node of size 2 or 4 that holds a CRC leaf and is not REP. The node
list holds the largest classified subtrees in decoding order (depth first,
left first). A ``gsk_node_t`` gives the kind, ``rep_crc`` for a REP whose last
leaf is a CRC bit, the size, the first leaf, the decoding-order index of the
node's first information bit and ``last`` on the final node. One
``gsk_info_t`` per information bit, in decoding order, gives whether it is a
CRC bit, its payload index i or CRC index j, and the check row G_i of a
payload bit.

The target code gives 56 nodes: 9 rate-0, 11 REP (one of them the size-2 REP
at u488 whose last leaf is p_2), 3 rate-1 of size 2, 7 SPC, 3 information
leaves and 23 CRC leaves. In decoding order they are rate-0 of 128, 64, 32
and 16 at u0, u128, u192 and u224, REP 8 at u240, REP 4 at u248, SPC at u252,
rate-0 64 at u256, REP 32, 16, 8 and 4 at u320, u352, u368 and u376, SPC at
u380, REP 32 and 16 at u384 and u416, rate-0 4 and 2 at u432 and u436, rate-1
at u438, SPC at u440, information leaf u444, CRC leaf u445, rate-1 at u446,
rate-0 8 and 4 at u448 and u456, SPC at u460, REP 4 at u464, SPC at u468 and
u472, information leaf u476, CRC leaf u477, rate-1 at u478, REP 4 at u480,
SPC at u484, REP 2 at u488, information leaf u490 and CRC leaves u491 to
u511. The CRC bits fall at information indices 20, 34, 41 and 43 to 63 (p_0
at u445, p_1 at u477, p_2 at u489, p_3 to p_23 at u491 to u511).

List decoding
-------------

Tree
~~~~

A node of size n with input LLRs alpha_0 .. alpha_(n-1) hands its left child
f(alpha_i, alpha_(i + n/2)) and, once the left child has returned its
codeword beta_left, its right child g(alpha_i, alpha_(i + n/2),
beta_left_i). The node's codeword is beta_i = beta_left_i XOR beta_right_i and
beta_(i + n/2) = beta_right_i.

- f(a, b) = sign(a) sign(b) min(abs(a), abs(b)), which is 0 when either input is 0;
- g(a, b, 0) = sat127(b + a) and g(a, b, 1) = sat127(b - a);
- hd(x) = 1 when x < 0, else 0, so an LLR of 0 decides 0.

A task starts with path 0 active at metric 0, offset 0, CRC state
``crc_init`` and an RNTI mask equal to the descriptor's RNTI_VALID. Every
other path index is inactive. The root LLRs are the recovered LLRs d_0 ..
d_(N-1) sign-extended to 8 bits.

Node rules
~~~~~~~~~~

Every rule below runs on all active paths in lock-step, each path on its own
node input alpha.

- **Rate-0.** No fork. Each path adds the sum of abs(alpha_i) over negative
  alpha_i. The codeword is all zeros.
- **REP, size n.** The decision LLR lambda is SC's own saturating g-tree with
  zero partial sums: h = alpha, then h_i = sat127(h_i + h_(i + m)) for m =
  n/2, n/4, .. 1, and lambda = h_0. With hd = hd(lambda), base is the sum of
  abs(alpha_i) over the alpha_i that disagree with hd (negative when hd = 0,
  positive when hd = 1). The fork with bit b costs base when b = hd and base
  + abs(lambda) otherwise, and its codeword is n copies of b. A REP whose last
  leaf is a CRC bit does not fork. Its penalty is base, and the CRC rule
  below, applied to lambda, gives b = hd or kills the path.
- **Rate-1 (size 2 or 4) and SPC (size 4).** An exact SC inside the node,
  leaf by leaf, with the same f and saturating g. A frozen leaf (the first
  leaf of an SPC) decides 0 and costs abs(lambda) when lambda < 0, with no fork.
  Each information leaf is one fork pass in which hd(lambda) costs 0 and the
  other bit costs abs(lambda). Forks, kills and clones happen between the leaves
  of the node, and each surviving path continues with its own decided bits.
  The node's internal f and g are combinational.
- **Information leaf.** One fork pass: hd(lambda) costs 0 and the other bit
  costs abs(lambda).
- **CRC leaf.** No fork and no penalty of its own. The CRC rule below,
  applied to the leaf LLR lambda, keeps hd(lambda) or kills the path.

At L = 1 every rule decides exactly as leaf-by-leaf SC with the same f and
g. The model checks this exhaustively for rate-1 of size 2 and 4, SPC and REP
of size 2 and 4 over the LLR alphabet {-127, -64, -2, -1, 0, 1, 3, 64, 127}.

As a worked example of the REP rule take L = 2, a REP of size 2, path 0 with
alpha = (10, -9) and path 1 with alpha = (1, 0), both at metric 0. Path 0 has
lambda = 1 and base 9, so its forks cost 9 (bit 0) and 10 (bit 1). Path 1 has
lambda = 1 and base 0, so its forks cost 0 and 1. Both forks of path 1
survive and path 0 is retired. Path 1 keeps its index for bit 0 and its bit-1
fork takes index 0.

Fork pass
~~~~~~~~~

The fork metric is sat16(parent metric + penalty). A fork is eligible when
its parent is active and its absolute fork metric sat24(offset + fork metric)
is within the limit of the pass (early-termination limit below).
Eligible forks are ordered by (fork metric, parent index, bit), lower first,
and the first min(L, eligible count) are kept. When no more than L forks are eligible, every one of them is kept and
the sort can be skipped.

Indices are then assigned in this order:

#. a parent with no surviving fork is retired, and its index is free;
#. a parent with one surviving fork passes its index to that fork, whichever
   bit it carries;
#. a parent with both forks surviving keeps its index for the bit-0 fork;
#. the bit-1 forks of such parents take the lowest free index, parents served
   in increasing index order.

A clone copies the metric, CRC state, RNTI mask, decided bits and the stage
pointers of its parent. No LLR or partial-sum data is copied.

Other passes
~~~~~~~~~~~~

A pass without a fork runs these steps on every active path, in this order:

#. the penalty is added with sat16 (a rate-0 sum, a frozen leaf, the base of a
   REP whose last leaf is a CRC bit, or 0 for a CRC leaf);
#. at a CRC bit, the CRC rule below may kill;
#. a path whose absolute metric is not within the limit of the pass is
   killed.

Kills always come before any clone.

Early-termination limit
~~~~~~~~~~~~~~~~~~~~~~~

The limit of a pass and the test of a path against it are defined with the
decode descriptor in the interface specification. The core receives the
task's S, LIMIT_ENABLE, BASE_FACTOR and SLOPE_FACTOR, and its list size. With
LIMIT_ENABLE clear or L = 1 every path is within the limit.

Each limit is start + step (j + 1) for a pass whose last leaf is j, in 1/256
metric units, with start = S x BASE_FACTOR and step = (S x SLOPE_FACTOR) >>
log2 N. Every term is unsigned, so the limit is never negative, and a clean
codeword at metric 0 survives every setting. The comparison 256 A <= limit is
exact in 33 bits, which is the same as A <= limit >> 8.

A metric is kept from the LLR scale rather than given in metric units because
min-sum f and g are homogeneous of degree one. Scaling every recovered LLR
scales every path metric by the same factor, so the limit follows the
demapper's scaling (and the aggregation level's repetition gain) up to
saturation. The kill is not exact, since a path above the limit at leaf j
could end below the limit of the last leaf, and such a correct path is lost.
The BLER runs below measure the loss.

Normalization
~~~~~~~~~~~~~

After every pass, fork or not, m is the smallest metric among the surviving
paths. Every surviving metric drops by m and the offset becomes sat24(offset
+ m). When no path survives nothing changes.

CRC rule
~~~~~~~~

Each path holds a 24-bit CRC state s, ``crc_init`` at the start. A decided
payload bit a_i = 1 XORs G_i into s, after the pass that decided it. At CRC
bit p_j each path has a decision LLR lambda (the leaf LLR, or the REP
decision LLR) and takes its hard decision d = hd(lambda). The expected bit is
s_j (bit 23 - j of s) for j < 8. For j >= 8, RNTI r expects s_j XOR bit 15 -
(j - 8) of RNTI r, and only the RNTIs in the path's 4-bit mask count.

The gate of the task is 0 at L = 1 or with LIMIT_ENABLE clear, and otherwise
min(127, (S x GATE_FACTOR) >> (log2 N + 4)). The core forms it with the
limit's products when the task starts. The gate runs only beside the limit,
because a noise path can pass every gated CRC bit through a wide gate, and
only the limit then stops it.

The gate applies only before the tail, the CRC bits that follow the last
payload bit in decoding order. The tail is p_3 to p_23 for A up to 98 and
p_7 to p_23 for A from 99 to 140, whatever N and E, so only unmasked bits
are ever gated.

The path controller finds the tail by counting, not from a table. It counts
the payload passes of the task and clears its gate register after the A-th,
which is the last payload bit for every K and plan. The gate compare of the
CRC stage therefore still starts at flops. The clear takes effect two cycles
after that pass is accepted, well before the next CRC pass, which waits for
the fork response.

- **j < 8.** If d equals s_j nothing changes. Otherwise, before the tail and
  with abs(lambda) below the gate, the path takes s_j and adds abs(lambda)
  (sat16). In the tail, or at or above the gate, it is killed.
- **j >= 8.** If some RNTI of the mask expects d, the mask keeps exactly
  those RNTIs. Otherwise the path is killed.

The bit the path takes goes into the partial sums (and the REP codeword). A
survivor's decided CRC bits therefore equal the CRC of its decided payload
for every RNTI of its mask. At L = 1 the gate is 0, and a path that
mismatches is one whose final CRC check would fail, so the single path stops
there with the outcome of SC decoding with the CRC checked at the end.

CRC bits are never forked. A fork at a CRC bit would let one fork of every
parent match, so a noise-only candidate would pass all 24 checks. The gate
is the bounded form of that. It spares a correct path whose decision at a
CRC bit is wrong but weak, and a noise path passes a CRC bit through it only
when abs(lambda) is below the gate. Before the tail a later fork can still
refill the list, but no path forks in the tail, so a gated tail bit passes
both of its values and spends one of the t bits that are left for detection.
We measured this (false detection below) and keep the tail on the hard rule.
GATE_FACTOR 0 is the hard rule at every CRC bit.

The RNTI-scrambled bits p_8 to p_23 have a second reason to stay hard, and
they are never flipped, forked or gated. A path that takes the other value
at p_j to match listed RNTI a carries the payload and CRC that are sent to
b = a XOR 2^(23 - j), the RNTI one bit away. When b is another UE of the
same search space, a decoder that lets that path through reports b's DCI
as a's, which is a wrong payload for a listed RNTI. The floating-point
CA-SCL forks every CRC bit and checks the CRC at the end, so it does this.
With b's DCI on the channel and only a listed, it reported a at p_8 in 8.5
to 20 % of the frames at the crossings of AL2 to AL16 and in 17 to 43 % at
3 dB above them. At AL1 it did so at p_13 to p_20, at most 3 frames of 200
at any bit. The fixed-point decoder and a floating-point decoder with the
hard rule reported none (neighbour part of ``make bler``, measured results
below).

The hard tail is also the whole of the loss against the CA-SCL. A
floating-point decoder with the same rule is 0.10 to 0.49 dB behind the
CA-SCL at BLER 1e-2, and the fixed-point decoder is within 0.14 dB of it.
A frame is lost where the transmitted path's decision at a tail bit has the
wrong sign, which no limit or arithmetic change can recover.

Early termination and result
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When no path survives a pass the task stops. Its ``et_index`` is the last
leaf covered by that pass (the node's last leaf for a rate-0 or REP node, the
leaf itself otherwise). A task that runs to the end reports ``et_index`` = N.

At the end the surviving path of lowest metric wins, with ties to the lower
index. Every survivor has a non-empty mask. Payload bit a_i of the result is
the winner's decision at the leaf that carries a_i, which undoes the input
interleaving.

.. list-table:: Task result (``gsk_task_result_t``)
   :header-rows: 1

   * - field
     - detected
     - not detected
   * - ``detected``
     - 1, at least one survivor
     - 0
   * - ``payload``
     - a_0 .. a_(A-1) of the winner, a_0 in bit 0
     - 0
   * - ``rnti_index``
     - lowest set bit of the winner's mask
     - 0
   * - ``metric``
     - absolute metric of the winner
     - 0
   * - ``path_metrics[p]``
     - absolute metric of path p, 0xFFFFFF if inactive or p >= L
     - 0xFFFFFF for every p
   * - ``selected_path``
     - index of the winner
     - 0
   * - ``et_index``
     - N
     - the leaf of the last pass
   * - ``cycles``
     - from the core, not part of the model
     -

Limit in the path manager
~~~~~~~~~~~~~~~~~~~~~~~~~

When a task starts, the path manager registers S and the factors. In the
next cycle it multiplies S by BASE_FACTOR, SLOPE_FACTOR and GATE_FACTOR (16 x 8
bits each, registered), and in the cycle after it shifts the products, which
gives start, step and the CRC gate. Every pass offered before these are valid
is held with ``pass_ready`` low, whatever LIMIT_ENABLE and L, so the hold
lasts three cycles from the start. The first pass of a task follows the f
steps that descend from the root, so the hold costs no cycle on the node
lists of the cycle budget. The path manager then keeps the
limit of the last accepted pass as a running 25-bit value that begins at
start, the limit of the leaf before leaf 0. A pass of the node list covers
2^k leaves (a node, or one leaf inside a rate-1 or SPC node), so its limit
is the running value plus step << k. The NMaxLog2 + 1 shifted sums are
registered ahead of the pass. In the cycle that accepts the pass, 256 times
the offset is subtracted from every sum in parallel and the pass picks one by
its step, so the fork and plain stages compare against one registered
headroom, and no pass takes an extra cycle. A headroom below 0 kills every
path of the pass.

A pass that does not advance by a power of two is held with ``pass_ready``
low until a three-stage pipeline has multiplied out start + step (j + 1).
Only the path-manager testbench issues such passes. With LIMIT_ENABLE clear
or L = 1 no pass waits for this pipeline and no path is killed by the limit.

The terms of the limit are registered in ``gsk_limit_terms``, a module inside
the path controller. The flow synthesizes every module on its own, and a
path that leaves a module and enters it again cannot be restructured. We
therefore keep the whole accept cycle in ``gsk_path_ctrl`` and move only
what is registered ahead of it.

.. list-table:: Limit logic by module
   :header-rows: 1

   * - module
     - holds
   * - ``gsk_limit_terms``
     - ``limit_on_q`` (LIMIT_ENABLE and L > 1), S and the factors, the three
       products, start, step, ``n_log2_q``, the payload count and the CRC
       gate, the NMaxLog2 + 1 step sums, and the three-stage pipeline
   * - ``gsk_path_ctrl``
     - the running limit (``limit_q``, ``next_leaf_q``), the step ends and
       their open flags, the match of ``pass_leaf`` against them,
       ``pass_ready``, the pick of the headroom and its register ``head_q``

Every output of ``gsk_limit_terms`` is a flop of that module, except the
tail flag, which compares two of its flops and is read only by assertions.

.. list-table:: Outputs of ``gsk_limit_terms``
   :header-rows: 1

   * - output
     - flop
     - read by
   * - ``limit_on_o``
     - ``limit_on_q``
     - ``pass_ready``, the headroom, the loads of ``limit_q`` and ``head_q``
   * - ``setup_last_o``
     - ``setup_q[1]``
     - the loads of ``limit_q``, ``next_leaf_q`` and ``head_q``, the open
       flags
   * - ``setup_done_o``
     - ``setup_done_q``
     - ``pass_ready``
   * - ``base_product_o``
     - ``base_product_q``
     - ``limit_q`` at the end of the setup
   * - ``gate_o``
     - ``gate_q``
     - the CRC checks of the plain stage
   * - ``step_limit_o``
     - ``step_limit_q``
     - the pick of the headroom and the limit
   * - ``pre_valid_o``, ``pre_leaf_o``, ``pre_limit_o``
     - ``pre_valid_q[2]``, ``pre_leaf_q[2]``, ``pre_limit_q``
     - the pipeline match and the pick
   * - ``start_o``, ``step_o``
     - ``start_q``, ``step_q``
     - assertions
   * - ``tail_o``
     - none (``payload_count_q`` equal to ``payload_end_q``)
     - assertions

Its inputs are the task start and cancel, three flops of the path
controller (``running_q``, ``fork_start_q`` and ``limit_q``) and
``pass_leaf``, which ends at ``pre_leaf_q`` and ``pre_span_q``. No
combinational path runs from an input of ``gsk_limit_terms`` to one of its
outputs, or from one of its outputs through ``gsk_path_ctrl`` back to one
of its inputs, so no register-to-register path crosses the boundary twice.
The step ends and open flags stay in ``gsk_path_ctrl`` for this reason,
because ``step_open_q`` takes ``pass_accept``, which follows from the step
match.

Each register keeps its width, enable and reset, so the setup still holds
passes for three cycles and a pass still picks its limit in the cycle that
accepts it. Every assertion is kept. Those on the setup (``scale_bound_a``,
``setup_formula_a`` and ``gate_formula_a``) are placed at the end of
``gsk_limit_terms``. The file lists, the path-manager proof and testbench,
and the black boxes of the equivalence proof of mutant row 20 name the new
file.

We check the split in three ways:

- eqy compares ``gsk_path_ctrl`` before and after the split at the large and
  small configurations, read with ``SYNTHESIS`` defined. Both sides are
  flattened, ``gsk_sorter``, ``gsk_path_assign``, ``gsk_crc_check`` and
  ``gsk_path_select`` are black boxes, every input is free, and the
  registers of ``gsk_limit_terms`` are matched to the old ones across the
  instance prefix. Every partition must be proved, with every signal of the
  old module matched.
- A Yosys selection on the RTL of both builds looks for outputs of
  ``gsk_limit_terms`` in the combinational fan-in of its inputs within
  ``gsk_path_ctrl``, and for its inputs in the fan-in of its outputs. Both
  must be empty.
- The small core is synthesized and timed as in the synthesis notes. Its
  worst slack, and that of the paths that end at flops of the path
  controller (``head_q`` is the latest of them), must be no worse than
  before the split.

Path storage
------------

Stage LLRs and partial sums live in L banks per stage. A per-stage pointer
table maps each active path to a bank, a reference count per bank equals the
number of active paths mapped to it, and a bank is free when its count is 0.
``gsk_bank_table`` keeps one such table per banked memory.

- At the start of a task path 0 maps to bank 0 of every stage and every
  other bank is free.
- After a pass, new path l takes every stage pointer of its parent, and a
  killed or retired path drops its pointers. Counts follow.
- When the active paths write a stage in lock-step, each group of paths that
  share a bank is split. The lowest-index path of the group keeps the bank,
  and the other writers of all groups take distinct free banks of that stage
  by a prefix count over the free bitmap: the k-th such writer in increasing
  path index takes the k-th lowest free bank. Tables and counts update in the
  same cycle.

Demand (active paths minus distinct banks in use) never exceeds the free
banks, because the stage has L banks and at most L paths. Stage LLRs are
recomputed whole, so a split moves no data. The model's ``BankTable`` class
follows these rules, and a decode can log the tables after every clone, kill
and stage write.

The tables belong to the path manager, whose clones they follow, but each
is instantiated inside the unit that owns its memory, the LLR table in the
step engine (``gsk_step_engine``) and the partial-sum table in
``gsk_psum``. A lookup selects the bank read in the cycle of the request,
and an allocation's answer is registered in the cycle of the request, so
each request and its answer form one combinational path through the unit
and its table. Both tables take the path controller's clones and are
cleared at the start and at the cancel of a task (the core's restart).

Blind search
------------

A decode job expands into tasks, candidate by payload size in that order, with
E = 108 AL and K = A + 24. A candidate's tasks wait until its region's
occasion counter equals the job's occasion and its CCEs are valid.

- **Dispatch.** A task goes to the least-loaded core with a free slot, where
  load is the sum of N over the tasks queued and running on the core. Tasks
  with the same region, occasion, start CCE, aggregation level, N and
  rate-matching mode share one rate recovery (the channel-slot key), and such
  a task goes to the core that holds the recovered LLRs while it has a free
  slot. A region's release clears every slot tag that names it. A plan slot
  is keyed by (N, K, A, E, mode), and an equal key skips planning.
- **Limit.** Every task of a job leaves the scheduler with the job's
  LIMIT_ENABLE, BASE_FACTOR and SLOPE_FACTOR, and with the LLR scale S that
  rate recovery stored beside the channel-slot tag. Tasks that share a
  channel slot share S.
- **Rings.** The urgent ring is served first at task boundaries. Up to two
  decode jobs per ring are active at once, so the next job fills the cores
  while the previous one drains.
- **Withdrawal.** A candidate's result is the lowest payload-size index that
  is detected. Once a task is detected, only the candidate's later tasks (higher
  size index) are withdrawn, from the queue or by a cancel. A detection at a
  higher index withdraws nothing below it, so the record waits for the lower
  tasks. Every cancel carries its task tag, and a core ignores a cancel that
  matches neither its running nor its queued task.
- **Record.** The candidate record is written when all of its tasks are
  resolved. It carries the result of the lowest detected size index. When no
  size is detected it carries the last size index, that task's ``et_index``
  and cycles, and zero payload, RNTI index, metric and selected path.
- **Retry.** A stage-memory parity error cancels the task and retries it once
  on the other core (on the same core in the small build). A second failure
  gives the candidate a PARITY_ERROR record. An uncorrectable ECC error while
  gathering gives LLR_ERROR, and the job goes on. A watchdog expiry cancels the
  job's tasks and ends the job with WATCHDOG.

Scheduler timing
~~~~~~~~~~~~~~~~

The scheduler is laid out part by part (``gsk_sched_jobs``,
``gsk_sched_cands`` and ``gsk_sched_dispatch``), and each part gives a third of
the period to every port. A path that leaves one part and enters another in
the same cycle must therefore stay short, and no path may run from one part
through a second into a third. We keep the choice of a task inside the job
cursors.

- The job cursors register the candidate-table allocation. The table reads
  the registered entry as if it had been written at the last edge, so every
  reader inside the table sees the same state as with a direct write.
- The table's valid, stop, job-busy and job-open outputs come from flops.
  The cursors read the entry that they allocated in the last cycle from
  their own allocation register, for its stop and for its job's open flag.
  The job-open flags are formed from the table's next state and lose no
  cycle.
- The job-busy flags follow the table one cycle late. A job that allocates
  holds its own open entry until the flags show the allocation, so the lag
  only delays the job's resolution.
- The cursors register the close mask, because the stop that they compare
  comes from the table. An entry therefore closes one cycle after its cursor
  moves on or its job is flushed.
- The cursors pick the free table entry themselves, from the table's valid
  bits and their own pending allocation.
- A killed job's entry is treated as exhausted from the job's own kill flag,
  in the cursors and in dispatch, and not through the table's stop value.
- Each job slot registers its occasion flags (current, older) against the
  counters of the last cycle, and a second pair for the next occasion. A
  counter moves by at most one a cycle, so in the cycle of a step the second
  pair is used. A larger jump, which only a testbench can make, is followed
  one cycle late.
- Task selection and the CCE check read the first pair alone, and no task is
  selected in a cycle in which a counter steps. A check picked against a
  stale flag has no effect, because a check only ends for a job whose
  occasion is still current.
- The CCE check forms the slot index of every job beside its pick, and the
  pick only selects one.

The occasion counters still reach ``release_o`` and ``region_clear_o`` of
``gsk_sched_jobs`` in the same cycle, through one 8-bit compare per region
and a gate. Registering them would move every release by a cycle, and with
it the window in which a FORCE drops a release, so they are kept that short
instead.

These registers move the following events at the scheduler's ports. The
orders that the interface specification guarantees still hold. Between
rings, where it leaves the order free, two job completions can trade places.
Along a chain of dependent events the shifts add up. In the scheduler's
random-traffic unit test (ten jobs over about 4,500 cycles) the last release
comes 7 cycles later than without the registers.

.. list-table:: Added cycles at the scheduler's ports
   :header-rows: 1

   * - event
     - added cycles
   * - candidate record, when the entry's close is the last thing it waits
       for (a detection that ends the candidate after its other tasks)
     - 1
   * - job completion, when its last entry closes last (as above, or a
       flushed job)
     - 1
   * - region release after the last job of the occasion resolves
     - 1, or 2 when that job's last entry closes last
   * - task chosen in the cycle of a counter step
     - 1
   * - first task of a job whose occasion has just become current, when its
       CCEs are already valid
     - 1

Occasion release
~~~~~~~~~~~~~~~~

The release state is split by reset domain, because the engine soft reset
must not lose an occasion count.

- ``gsk_occasions`` holds the 8-bit counters on ``rst_ni``. It adds one to a
  region for a release from the scheduler, a FORCE from the host or the
  engine-reset advance, merged into one step a cycle. The host's reset
  sequencer gives the advance in the cycle before edge 1.
- The host's region registers (``gsk_host_regions``) hold RING_MASK and
  compute the overlap and legality flags on ``rst_ni``. The descriptor check
  takes the job's ring with its region and raises BAD_RING.
- A FORCE write's occasion compare is registered in ``gsk_host_regions`` on
  the edge that takes the write, and the FORCE reaches ``gsk_occasions`` in
  the next cycle only if the counter has not moved. The counter therefore
  steps on the edge after the write, as the interface specification
  (Outcomes outside normal posting) states.
- ``gsk_sched_release``, inside ``gsk_sched_jobs``, keeps one closing bit per
  region and ring in the engine domain. A bit is set when a resolved
  LAST_OF_OCCASION job of that ring names the region's current occasion, and
  by the start of the ring's abort. A release clears the region's bits.
  Losing them at the engine reset is harmless, since the reset moves every
  region on.
- A region is released, one cycle after the condition, when every ring of
  its mask has its bit set and no job slot or host hold (reader or dispatch
  stage) has an unresolved job naming the current occasion. An empty mask
  never releases. The scheduler decides no release while the engine is
  clamped, and drops one decided against an occasion that FORCE or the
  advance has just ended.

The slot valid bits stay in ``gsk_llr_ingest`` in the engine domain. The
ingest reads the counters, and a region flagged as overlapping has an empty
slot range there, so its CCEs are treated as those of a region with no CCEs.
The scheduler issues no task of an overlapping region.

Cycle budget
------------

We budget one task of the target code from its real node list. The model's
planner gives 110 dependent f and g steps outside the nodes, 40 fork passes,
24 CRC passes (23 CRC leaves and the REP at u488) and 16 frozen passes (9
rate-0 nodes and 7 SPC first leaves).

.. list-table::
   :header-rows: 1

   * - cost model
     - cycles
   * - f or g step producing n LLRs per path
     - ceil(n/P) issue cycles plus the step latency (1 or 2)
   * - rate-0 or REP sum over n LLRs
     - ceil(n/2P) + 2
   * - fork pass
     - 6
   * - CRC or frozen pass
     - 3
   * - rate recovery and copy, overlapped with planning
     - 90 large, 100 small (estimate, not from the node list)
   * - selection and payload read-out
     - 15

.. list-table:: Target code, N = 512, K = 64, A = 40, AL4, E = 432, puncturing
   :header-rows: 1

   * - step
     - large (L = 8, P = 64)
     - small (L = 4, P = 16)
   * - rate recovery and copy
     - 90
     - 100
   * - f and g, 110 steps at latency 1 (issue cycles)
     - 230 (120)
     - 304 (194)
   * - rate-0 and REP sums
     - 60
     - 65
   * - 40 fork passes
     - 240
     - 240
   * - 24 CRC passes
     - 72
     - 72
   * - 16 frozen passes
     - 48
     - 48
   * - selection and read-out
     - 15
     - 15
   * - total at step latency 1
     - 755 (target 900)
     - 844 (target 1,500)
   * - total at step latency 2
     - 865
     - 954

The core's measured cycle count is given in the test plan (Results so far).

Core pipeline
-------------

Every register-to-register path of the core must fit one cycle of 1.739 ns
at the slow corner. We place the registers as follows, and none of them adds
a cycle to the budget above.

- **Step engine.** A step reads the stage banks in its issue cycle into the
  operand register, computes f or g into the result register, and writes the
  stage in the next cycle. The read address (stage, word and bank of every
  path) comes from the issue registers and the sequencer's stage register,
  never from the accept handshake.
- **Parity.** Every register-array word is checked against its parity bit
  straight from its flops, and a read only selects that result. The parity
  tree is therefore off the address path.
- **Node sums.** Rate-0 and REP nodes wider than one lane group take two
  cycles. The first cycle forms the per-group sums and the first half of the
  saturating g-tree, the second adds the group sums into the running total
  and finishes the tree. Both sums are balanced adder trees over masked lanes,
  and the lane mask is registered from the node size, which is set at least
  two cycles before the node's first result.
- **Pass fields.** The in-node SC of a small node, the leaf select and the
  penalty magnitude take most of a cycle, so the node unit registers the
  per-path decision and penalties of a pass when the path controller takes
  it, and the path controller reads them from there until the next pass.
  Every port between the two units then starts or ends at a flop.
- **Partial sums.** A left-child codeword is written into its bank one cycle
  after the bank table allocates the bank, from registered bank numbers. No
  combine level reads the banks in that cycle, which an assertion checks.

``make synth`` synthesizes the core once in its own run and ``gsk_top`` with
both cores as black boxes, then links the two netlists and times them with
OpenSTA before placement. The synthesis and layout note lists the results.

Early termination
-----------------

A noise-only candidate stops at its first pass without survivors. The CRC
bits alone stop it late, since they fall at information indices 20, 34, 41
and 43 to 63 (leaves 445 to 511 of the target code, past 45 % of the decode
cycles). Any earlier stop comes from the limit.

Scaling the limit with S makes the noise side independent of the LLR scale.
The best metric of a noise-only candidate, divided by S, follows the same
course at every Es/N0 from -10.5 to +3.5 dB, and it depends only on the code
(N, K, E and the rate-matching mode). The correct path does not scale the
same way. Its metric divided by S falls as Es/N0 rises, and near a level's
crossing its upper tail reaches the lower part of the noise candidates'
course. A limit that keeps every correct path therefore lies above most
noise-only candidates until late in the decode.

We chose the rule and the factors in these steps, all at an LLR scale of 4:

- We traced the absolute metric of the correct path at every pass of
  decodes without the limit (every level at its crossing and 1.5 and 3 dB
  above it, payload sizes from 12 to 140 bits, N_MAX 9 and 10, 200 frames
  each), and the best metric of noise-only candidates (100 each over the
  same codes at -10.5, -4.0 and +3.5 dB). This ran on model traces outside
  the repository, and no make target repeats it.
- On these traces we compared S over the N recovered LLRs with the shortening
  fills counted as 0 (the rule), the same with the fills counted, S over the
  E channel LLRs before combining, and mixtures of the two, and progress in
  leaves against progress in frozen leaves. Counting the fills inflates S
  1.7 to 3.5 times at AL1 with A = 40. With a little loss allowed near the
  crossing, S over the channel LLRs suits AL4 (about 0.48 of a decode for
  A = 40) but leaves AL8 and AL16 at 0.82, and S over the recovered LLRs
  does the reverse (AL4 0.82, AL8 and AL16 0.52 to 0.56). With every traced
  correct path kept, the mean over the 81 noise cells stayed between 0.69
  and 0.72 for every combination, so we kept the recovered-LLR sum and the
  leaf count, which the path controller already follows.
- For each slope we took the smallest base that keeps every traced correct
  path, with a margin of 0.005 S. A slope of 0.24 S per N leaves needs a base
  of 0.047 S, and BASE_FACTOR 13 and SLOPE_FACTOR 61 (0.051 S and 0.238 S)
  cover it. Bases that keep correct paths down to half of the BLER near the
  crossing gain at AL8 and AL16 but not at AL4 (0.81).
- ``dv/bler/sweep.py`` then decoded the three settings below on fresh frames
  with the real decoder (measured results). All three lose no correct frame
  to the limit, and the hard CRC rule leaves the BLER gap above 0.3 dB.
- With the gate added we gave up the aim of keeping every correct path and
  tuned the three factors to the BLER target first. A scratch script outside
  the repository decoded the same frames as the ``gap`` part (300 a point at
  -4.25 and -4.0 dB for AL4, -7.25 and -7.0 dB for AL8) and 10 noise-only
  candidates in each of seven cells (A = 40 at AL4, AL8 and AL16 at their
  crossings, AL8 with A = 84, AL16 with A = 140 and N = 1,024, AL2 and AL1
  with A = 40), at L = 8. GATE_FACTOR 24 to 48 brought the BLER at these
  points down to that of the floating-point decoder within the counts, and
  32 was the smallest with the full gain at AL8. The noise-only fraction
  falls steeply as the base and slope shrink. At (13, 61) the mean over the
  seven cells was 0.82, at (11, 56) 0.67, at (10, 54) 0.60 and at (8, 50)
  0.48, while the fixed-point errors at AL8 -7.25 dB rose from 5 to 7, 14
  and 72 against the floating-point decoder's 6 of 300. Two cells (AL2 with
  A = 40 at +3.25 dB and AL8 with A = 84 at -4.25 dB) stayed at 0.83 for
  every setting above (8, 50), so no setting that holds the BLER meets the
  noise-only target in every cell.

The false-detection probability of a noise-only candidate is estimated by
following every way in which one of its paths can report a payload. After
the last payload leaf no path forks or clones, so each path meets the tail
(t CRC bits) and the limit on its own. The model decodes the candidate up to
the tail with the CRC rule, the gate and the limit as the hardware applies
them. In the tail every CRC bit is taken as a fair coin against the expected
bit of one RNTI:

- The path goes on with its hard decision at half its weight.
- Where the bit is gated, it also goes on with the other bit at half its
  weight and pays abs(lambda), as the core takes a mismatch there.
- Every branch decodes on and meets the limit at each pass on its own.

A branch alive at the end counts its weight times the number of RNTIs left
in its mask when the tail starts (a union bound over the RNTIs), and the
estimate is the mean of these sums over the candidates. A candidate with
more than 256 live branches has them thinned at random, and the weight of a
kept branch is divided by its chance of being kept, so the estimate stays
unbiased. With the tail on the hard rule nothing branches, and a path that
reaches the end weighs m 2^-t for m RNTIs. For K up to 122 (A up to 98) the
tail has 21 bits (p_3 to p_23), and above that 17 (p_7 to p_23).

Two bounds frame the figure. The floating-point CA-SCL checks all 24 CRC
bits on its L final paths, which gives L R 2^-24 for R RNTIs. A decoder that
kills at the interleaved CRC bits, as the requirements ask, has only the t
tail bits left for detection after its last fork, so its figure is L R 2^-t
when every path reaches the end, and lower by the share of paths that the
limit stops first. The factor of up to 2^(24 - t) between the two (8 for
A up to 98 and 128 above) is the cost of killing at the interleaved CRC
bits. It is not a fault of the fixed-point arithmetic or of the limit. At
L = 1 nothing refills, so the factor is 1.

The gate may spend at most one bit of the CRC's detection strength. We
require its figure at the recommended factors to be at most twice that of
GATE_FACTOR 0 at the same limit, with one and four RNTIs, at L = 8, 4 and
2. With the gate on every CRC bit it was not (table below, 3.0 to 3.4 times
over the payload sizes and 3.5 to 3.7 times at A = 140), because every gated
tail bit passes both of its values. The tail therefore keeps the hard rule
(CRC rule above), and the gate before the tail costs 1.10, 1.13 and 1.25
times at L = 8, 4 and 2 (1.31 at most in one cell). Four RNTIs give exactly
four times the one-RNTI figures, since every CRC bit before the tail is one
of p_0 to p_6, which the RNTI does not scramble.

.. list-table:: False-detection estimate, one RNTI, AL4 at -4.25 dB (N = 512), 1,000 noise-only candidates a cell
   :header-rows: 1

   * - L
     - A
     - floating point, L 2^-24
     - tail bound, L 2^-t
     - GATE_FACTOR 0
     - gate on every CRC bit
     - recommended, tail on the hard rule
   * - 8
     - 40
     - 4.8e-7
     - 3.8e-6
     - 3.9e-7
     - 5.4e-7 (1.37)
     - 4.2e-7 (1.07)
   * - 8
     - 84
     - 4.8e-7
     - 3.8e-6
     - 3.5e-6
     - 4.3e-6 (1.21)
     - 3.6e-6 (1.01)
   * - 8
     - 140
     - 4.8e-7
     - 6.1e-5
     - 3.6e-5
     - 1.3e-4 (3.58)
     - 3.9e-5 (1.11)
   * - 8
     - mean of 12, 40, 84, 140
     -
     -
     - 9.9e-6
     - 3.3e-5 (3.35)
     - 1.1e-5 (1.10)
   * - 4
     - 40
     - 2.4e-7
     - 1.9e-6
     - 1.9e-7
     - 2.5e-7 (1.31)
     - 2.0e-7 (1.07)
   * - 4
     - 84
     - 2.4e-7
     - 1.9e-6
     - 1.3e-6
     - 1.6e-6 (1.17)
     - 1.4e-6 (1.01)
   * - 4
     - 140
     - 2.4e-7
     - 3.1e-5
     - 9.6e-6
     - 3.6e-5 (3.74)
     - 1.1e-5 (1.14)
   * - 4
     - mean of 12, 40, 84, 140
     -
     -
     - 2.8e-6
     - 9.5e-6 (3.39)
     - 3.1e-6 (1.13)
   * - 2
     - 40
     - 1.2e-7
     - 9.5e-7
     - 5.5e-8
     - 7.6e-8 (1.38)
     - 6.0e-8 (1.10)
   * - 2
     - 84
     - 1.2e-7
     - 9.5e-7
     - 3.4e-7
     - 3.9e-7 (1.15)
     - 3.6e-7 (1.03)
   * - 2
     - 140
     - 1.2e-7
     - 1.5e-5
     - 1.4e-6
     - 5.0e-6 (3.51)
     - 1.9e-6 (1.31)
   * - 2
     - mean of 12, 40, 84, 140
     -
     -
     - 4.6e-7
     - 1.4e-6 (3.00)
     - 5.7e-7 (1.25)

The settings are (11, 56) with GATE_FACTOR 0 and 32, the ratio to GATE_FACTOR
0 in parentheses. The column with the gate on every CRC bit was measured by
``python3 dv/bler/run_bler.py --parts false --false-frames 1000 --workers 2``
at e84ce7b (925 s), the others by the same command at 203578d (728 s), where
the model keeps the tail on the hard rule. Both runs decode the same
candidates, and their GATE_FACTOR 0 figures agree exactly. With A = 12 no
path of the 1,000 candidates reached the end at any L, so every figure there
is 0. The standard error of a figure, from 1,000 resamplings of the
candidates, is 1 to 11 % of it, and the 5 to 95 % range of the recommended
ratio over the payload sizes is 1.08 to 1.12 at L = 8, 1.09 to 1.16 at L = 4
and 1.17 to 1.35 at L = 2 (1.20 to 1.45 for the highest cell).

The same command with ``--false-levels 16`` at 2a605a1 (AL16 at -10.25 dB,
N = 512, 959 s) gave ratios of 1.06, 1.09 and 1.24 at L = 8, 4 and 2 (1.28
at most, A = 140 at L = 2). Its figures for A = 84 and 140 are within 15 %
of those of AL4, and at A = 40 almost no path reached the end (2.4e-9 at
L = 8).

At L = 8 the recommended figure is 0.9, 7.5 and 83 times that of the
floating-point CA-SCL at A = 40, 84 and 140 (0.8, 5.7 and 46 at L = 4, and
0.5, 3.0 and 16 at L = 2). That factor is the cost of killing at the
interleaved CRC bits, which the requirements ask for. It stays below
2^(24 - t), and the limit lowers it where it stops noise paths before the
end, most at A = 40.

For budget purposes the model converts an ``et_index`` into a share of the
decode cycles by charging every node up to the one that holds it with the
costs above (rate recovery, selection and read-out left out). The core-level
test measures the real cycles.

Measured results
----------------

``make bler`` runs ``dv/bler/run_bler.py``, which has six parts at the
recommended setting, all at fixed seeds and with at most three worker
processes:

- ``gap``: the Es/N0 at BLER 1e-2 of the fixed-point model at the
  recommended setting and with LIMIT_ENABLE clear, and of two
  floating-point references, N = 512, K = 64 (A = 40), L = 8, one RNTI,
  QPSK over AWGN, every level, 2,000 frames a point on seven points from
  0.5 dB below to 1 dB above the level's floating-point crossing in 0.25 dB
  steps. It gives the gap of each fixed-point decoder to each reference.
- ``floor``: every level from its crossing to 3 dB above it in 0.5 dB steps,
  the fixed-point BLER of both settings against the BLER of each reference
  0.3 dB lower, 10,000 frames a point.
- ``neighbour``: a DCI scrambled by the unlisted RNTI b = a XOR 2^(23 - j)
  is decoded with only a listed, for each scrambled CRC bit p_j (j = 8 to
  23), at each level's floating-point crossing and 3 dB above it, 500
  frames a bit. It counts the frames reported as a's, by the fixed-point
  model at the recommended setting and by both references.
- ``noise``: noise-only candidates for every level, payload sizes 12, 40, 84
  and 140 bits where K fits E, N_MAX 9 and (large build) 10, at the LLR
  scales of the AL16, AL4 and AL1 crossings (-10.25, -4.25 and +3.25 dB),
  with one and four RNTIs, at L = 8 with the large build's cycle budget and
  L = 4 with the small build's. It reports the budgeted cycles, the
  false detections counted and the estimate above, 500 candidates a cell.
- ``false``: the estimate above at L = 8, 4 and 2 with one and four RNTIs,
  for the recommended setting and for GATE_FACTOR 0 at the same limit, on
  the same AL4 noise-only candidates at -4.25 dB with payload sizes 12, 40,
  84 and 140, 2,000 candidates a cell (``--false-frames``). It gives each
  figure with its spread over 1,000 resamplings of the candidates, and the
  ratio of the two settings with its 5 to 95 % range.
- ``clean``: noiseless AL8 and AL16 codewords with A = 84 and 140 at
  N_MAX 10 (N = 1,024), 20 each.

The first reference is a floating-point CA-SCL with exact LLR updates
(log-domain f and path metric). It forks every information bit, CRC bits
included, has no limit, and returns the most likely of its L paths that
passes the CRC. The second (``gsk_model.float_list``) is the product's
decoder in floating point: leaf-by-leaf min-sum SCL on the unsaturated
floating-point LLRs, with the fork order, path indices, selection and hard
kills at every CRC bit of the fixed-point decoder, and neither limit nor
gate. Its gap is the arithmetic's own loss. The model tests show that the
node rules give exactly the leaf-by-leaf list where nothing saturates, so
the fixed-point decoder with LIMIT_ENABLE clear differs from it only by
quantization and saturation. Every frame outcome is cached under
``build/bler`` (``--cache``), so the floor part reuses the gap's frames
where their points meet. ``--arithmetic`` adds to the gap part the
fixed-point model with wider stage LLRs (9 bits, unsaturated) and
unsaturated repetition combining, which are model options off by default,
the floating-point decoder on the integer LLRs with 6-bit and 8-bit
entry saturation, and the fixed-point model with stream LLRs at 8 units per
LLR instead of 4.

``python3 dv/bler/run_bler.py --parts noise --noise-frames 30`` or the like
runs one part. ``dv/bler/sweep.py`` runs the noise part and a count of
correct frames lost to the limit (frames decoded right without the limit and
lost with it, every level, the payload sizes above, at the crossing and 1.5
and 3 dB above it) for a list of settings.

Stream LLRs are 4 times the exact LLR, rounded and clipped to 8 bits.
Noise-only candidates are taken at the total power of signal plus noise.
Settings below are written (BASE_FACTOR, SLOPE_FACTOR) when GATE_FACTOR is
0, and (BASE_FACTOR, SLOPE_FACTOR, GATE_FACTOR) otherwise. The first three
tables were measured with the hard CRC rule, before the gate was added.

.. list-table:: ``python3 dv/bler/sweep.py --frames 60 --noise-frames 30 --setting 20,51,0 --setting 13,61,0 --setting 8,67,0``
   :header-rows: 1

   * - figure
     - (20, 51)
     - (13, 61)
     - (8, 67)
   * - frames decoded right without the limit and lost with it, of 4,140 (60 a point)
     - 1
     - 0
     - 0
   * - noise-only cells above 0.60 of a full decode, L = 8 (large)
     - 114 of 138
     - 118 of 138
     - 120 of 138
   * - worst cell, L = 8 (large)
     - 0.935
     - 0.937
     - 0.938
   * - noise-only cells above 0.60, L = 4 (small)
     - 92 of 114
     - 92 of 114
     - 92 of 114
   * - false-detection estimate, L = 8, one / four RNTIs, mean over cells
     - 1.0e-5 / 4.0e-5
     - 1.1e-5 / 4.3e-5
     - 1.1e-5 / 4.4e-5
   * - highest cell, L = 8, four RNTIs
     - 1.8e-4
     - 1.8e-4
     - 1.8e-4
   * - false-detection estimate, L = 4, one / four RNTIs, mean over cells
     - 2.6e-6 / 1.0e-5
     - 2.7e-6 / 1.1e-5
     - 2.7e-6 / 1.1e-5
   * - false detections counted, 8,280 decodes at L = 8 and 6,840 at L = 4
     - 0
     - 0
     - 0

That sweep took 17 minutes on a shared 8-core machine. Thirty candidates a
cell give the cycle fraction to about 0.03. The recommended setting is the
one of the three that loses no correct frame with the larger base. The
cycle fraction hardly moves between them, because it is set by where the
noise-only course crosses the limit late in the decode.

.. list-table:: Noise-only budgeted cycles at (13, 61) by level, one RNTI, from the sweep above
   :header-rows: 1

   * - level
     - cells, L = 8
     - L = 8 (large), lowest, mean, highest
     - L = 4 (small), lowest, mean, highest
   * - AL1
     - 9
     - 0.603, 0.690, 0.754
     - 0.583, 0.665, 0.737
   * - AL2
     - 12
     - 0.659, 0.753, 0.852
     - 0.631, 0.690, 0.763
   * - AL4
     - 12
     - 0.320, 0.719, 0.884
     - 0.398, 0.700, 0.856
   * - AL8
     - 18
     - 0.253, 0.760, 0.932
     - 0.331, 0.665, 0.831
   * - AL16
     - 18
     - 0.241, 0.718, 0.925
     - 0.320, 0.673, 0.848

Only A = 12 meets the target at AL4, AL8 and AL16 (0.24 to 0.44), and every
cell with A = 40 or more misses it, the worst being A = 140 with N = 1,024.
Four RNTIs add at most 0.007. The model tests give the same picture on their
own seeds at (13, 61): AL4 at -4.25 dB budgets 0.82 (large) and 0.84
(small), AL8 at -7.0 dB 0.77 and 0.80, AL16 at -10.5 dB 0.78 and 0.80, AL1
and AL2 at their crossings 0.75 to 0.79, and AL4 with A = 100 0.91 and 0.92.

.. list-table:: ``python3 dv/bler/sweep.py --parts gap --gap-frames 2000 --setting 13,61,0``, 2,000 frames a point
   :header-rows: 1

   * - figure
     - AL4
     - AL8
   * - Es/N0 points
     - -4.75, -4.5, -4.25, -4.0, -3.75 dB
     - -7.75, -7.5, -7.25, -7.0, -6.75 dB
   * - BLER of the floating-point CA-SCL
     - 3.50, 2.00, 0.90, 0.60, 0.20 %
     - 3.10, 1.60, 0.90, 0.35, 0.15 %
   * - BLER of the fixed-point model
     - 5.35, 3.65, 2.40, 1.25, 0.70 %
     - 5.15, 2.50, 2.15, 1.50, 0.95 %
   * - Es/N0 at BLER 1e-2, floating point and fixed point
     - -4.28 dB, -3.90 dB
     - -7.30 dB, -6.78 dB
   * - gap (target at most 0.3 dB)
     - 0.38 dB
     - 0.52 dB

The run took 649 s on a shared 8-core machine with four workers. Both gaps
miss the target. That sweep lost no correct frame to the limit, so the gap
comes from the hard CRC rule, which kills a correct path whose decision at a
CRC bit is wrong, where the floating-point decoder forks CRC bits and checks
them at the end.

With the gate on every CRC bit most of that loss was removed. The
recommended setting is (11, 56, 32), the one of the scratch search with the
lowest noise-only fraction whose error counts stayed at the floating-point
decoder's. Its gap figures with the gate on every CRC bit are below.

.. list-table:: ``python3 dv/bler/sweep.py --parts gap --gap-frames 2000 --setting 11,56,32 --setting 12,58,32 --setting 13,61,32``, 2,000 frames a point
   :header-rows: 1

   * - figure
     - AL4
     - AL8
   * - BLER of the floating-point CA-SCL
     - 3.50, 2.00, 0.90, 0.60, 0.20 %
     - 3.10, 1.60, 0.90, 0.35, 0.15 %
   * - BLER at (11, 56, 32), recommended
     - 3.90, 2.50, 1.40, 0.65, 0.50 %
     - 5.80, 2.90, 1.65, 0.80, 0.35 %
   * - BLER at (12, 58, 32)
     - 3.90, 2.50, 1.40, 0.65, 0.50 %
     - 4.10, 2.00, 1.10, 0.65, 0.30 %
   * - BLER at (13, 61, 32)
     - 3.90, 2.50, 1.40, 0.65, 0.50 %
     - 4.00, 1.90, 1.10, 0.65, 0.30 %
   * - gap at (11, 56, 32), (12, 58, 32) and (13, 61, 32), target at most 0.3 dB
     - 0.14, 0.14, 0.14 dB
     - 0.22, 0.09, 0.09 dB

The Es/N0 points are those of the table above. The run took 617 s on a
shared 8-core machine with four workers. Every setting meets the gap target
at both levels. At AL8 the recommended setting loses correct frames below
the crossing (5.80 % against 4.10 % at -7.75 dB), so its margin is smaller
than that of (12, 58, 32), which costs about 0.06 more of a decode on
noise-only candidates in the scratch search.

These figures no longer hold, because the tail now keeps the hard rule
(false detection above). The gap at the recommended setting with the tail on
the hard rule is below.

.. list-table:: ``python3 dv/bler/sweep.py --parts gap --gap-frames 2000 --setting 11,56,32 --workers 2`` at 203578d, tail on the hard rule, 2,000 frames a point
   :header-rows: 1

   * - figure
     - AL4
     - AL8
   * - BLER of the floating-point CA-SCL
     - 3.50, 2.00, 0.90, 0.60, 0.20 %
     - 3.10, 1.60, 0.90, 0.35, 0.15 %
   * - BLER at (11, 56, 32)
     - 5.25, 3.50, 2.35, 1.25, 0.70 %
     - 6.90, 3.50, 2.65, 1.65, 1.00 %
   * - Es/N0 at BLER 1e-2, floating point and fixed point
     - -4.28 dB, -3.90 dB
     - -7.30 dB, above -6.75 dB
   * - gap (target at most 0.3 dB)
     - 0.38 dB
     - more than 0.55 dB

The Es/N0 points are those of the tables above, and the run took about 17
minutes on the shared machine with two workers. Both gaps miss the target.
At AL8 the fixed-point BLER is still 1.00 % at -6.75 dB, the last point of
the grid, so the script reports no crossing, and the gap was not measured
beyond that bound. At AL4 the BLER is within three frames a point of the
hard rule at (13, 61), so the gain of the gate came almost entirely from the
tail, and the gate at p_0 to p_2 (A = 40) recovers little. At AL8 every point
is above the hard rule at (13, 61), as the lower base and slope lose correct
frames below the crossing (table above).

The noise-only figures of this paragraph come from the scratch search (10
candidates in each of seven cells at L = 8). The noise part of ``make bler``
ran later (below), and its false part gives the table under false detection
above. The mean budgeted cycles of the search were 0.66 (AL4, A = 40),
0.34 (AL8), 0.34 (AL16), 0.83 (AL8 with A = 84 at -4.25 dB), 0.93 (AL16
with A = 140 and N = 1,024), 0.83 (AL2 at +3.25 dB) and 0.77 (AL1), so the
target of 0.60 is met at AL8 and AL16 with A = 40 and missed in the other
cells. The model tests ``test_noise_cycles_al8`` and ``test_noise_cycles_al16``
now pass at the recommended setting, and the AL4, AL1 and AL2 noise tests
stay expected failures. The false-detection estimate of that search kept
the hard decision at a gated tail bit, so it undercounted, and the table
under false detection above replaces it. These cycle figures were measured
with the gate on every CRC bit.

The floor part ran at 203578d, with the tail on the hard rule, for AL1 and
AL2 (``python3 dv/bler/run_bler.py --parts floor --levels 1,2 --workers 2``,
10,000 frames a point, 7,400 s). Each point compares the fixed-point BLER
with the floating-point BLER 0.3 dB lower.

.. list-table:: Floor part, AL1 and AL2, frame errors of 10,000
   :header-rows: 1

   * - level
     - Es/N0 (dB)
     - fixed point
     - floating point 0.3 dB lower
   * - AL1
     - +3.25, +3.75, +4.25
     - 51, 12, 2
     - 127, 33, 6
   * - AL1
     - +4.75 to +6.25
     - 0 at every point
     - 0 at every point
   * - AL2
     - -1.00, -0.50
     - 221, 77
     - 319, 77
   * - AL2
     - +0.00, +0.50
     - 18, 4
     - 12, 4
   * - AL2
     - +1.00, +1.50, +2.00
     - 3, 2, 0
     - 0, 0, 0

AL1 shows no floor. AL2 is above the shifted floating-point BLER at three
points (+0.0, +1.0 and +1.5 dB), which by the floor criterion is a floor of
the rule, although the counts above +0.5 dB are 3 and 2 frames. On this
machine a level of the floor part takes one to two hours with two workers.

The floor part ran later at AL4 and AL8 at 5817b23 and at the other AL8
points and AL16 at 1ff48c7, with the same decoder model. AL4, AL8 and AL16
have points above the floating-point BLER 0.3 dB lower, so the floor of the
rule exists at every level from AL2 to AL16. The measured results of the
overview give the points. The 500-candidate noise part ran in pieces over
its 126 conditions, the 69 of L = 8 and 44 of L = 4 at 5817b23 and the
other 13 of L = 4 at 1ff48c7. The mean cycles of a noise-only candidate
range from 0.11 to 0.94 of a full decode at L = 8 and from 0.18 to 0.85 at
L = 4, and the part's summary was not printed.

A second attempt at the gap target under the hard tail ran the gap part
with three looser limits, (14, 68, 32), (18, 86, 32) and (255, 255, 32)
(``python3 dv/bler/sweep.py --parts gap --gap-frames 2000 --setting ...``
at 203578d). It was stopped after the first four AL4 points, where all
three settings lost exactly the frames that (11, 56, 32) lost (105, 70, 47
and 25 of 2,000 from -4.75 to -4.0 dB). So the limit costs no frame there,
and the loss against the floating-point decoder comes from the hard rule at
the tail, which no limit setting can recover.

``python3 dv/bler/run_bler.py --parts clean`` detected all 20
noiseless codewords of each of AL8 and AL16 with A = 84 and 140 at
N = 1,024, and the model tests detect one with A = 100 at each level
(``test_n1024_clean_codeword_recommended``).

Gap to both floating-point references
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The gap part ran at f9f4b17 with both references and both settings at every
level (``python3 dv/bler/run_bler.py --parts gap --workers 3``, 2,000 frames
a point, 3,327 s on the shared machine). The CA-SCL columns at AL4 and AL8
repeat the earlier tables frame for frame, as the seeds are the same.

.. list-table:: Es/N0 at BLER 1e-2 and gaps, 2,000 frames a point, f9f4b17
   :header-rows: 1

   * - level
     - CA-SCL
     - float, hard CRC rule
     - fixed (11, 56, 32)
     - fixed, LIMIT_ENABLE clear
     - gap to CA-SCL, (11, 56, 32) / clear
     - gap to hard-rule float, (11, 56, 32) / clear
   * - AL1
     - +3.06 dB
     - +3.16 dB
     - +2.94 dB
     - +3.17 dB
     - -0.11 / 0.11 dB
     - -0.22 / 0.01 dB
   * - AL2
     - -0.97 dB
     - -0.66 dB
     - -0.65 dB
     - -0.65 dB
     - 0.32 / 0.32 dB
     - 0.01 / 0.01 dB
   * - AL4
     - -4.28 dB
     - -3.93 dB
     - -3.90 dB
     - -3.90 dB
     - 0.38 / 0.38 dB
     - 0.02 / 0.02 dB
   * - AL8
     - -7.30 dB
     - -6.81 dB
     - -6.75 dB
     - -6.78 dB
     - 0.55 / 0.52 dB
     - 0.06 / 0.03 dB
   * - AL16
     - -10.30 dB
     - -10.03 dB
     - -9.89 dB
     - -9.92 dB
     - 0.41 / 0.37 dB
     - 0.14 / 0.11 dB

The gap to the CA-SCL (the requirements' figure, target at most 0.3 dB) is
missed at AL2, AL4, AL8 and AL16 by both settings. The gap to the
floating-point decoder with the hard rule is at most 0.14 dB at every
level, so the fixed-point arithmetic costs little and the loss against the
CA-SCL is the hard CRC rule's own. The hard-rule float is 0.10, 0.31, 0.36,
0.49 and 0.27 dB behind the CA-SCL from AL1 to AL16. At AL1 the gate on p_0
to p_2 gains 0.23 dB over LIMIT_ENABLE clear, which puts the recommended
setting ahead of both references there. At AL8 and AL16 the limit loses
frames below the crossing (6.90 against 5.15 % at -7.75 dB and 6.40 against
4.40 % at -10.75 dB) but costs only 0.03 dB at 1e-2.

RNTI neighbours
~~~~~~~~~~~~~~~

The neighbour part ran at f9f4b17 (``python3 dv/bler/run_bler.py --parts
neighbour --neighbour-frames 200 --workers 3``, 200 frames a bit, 3,200 a
point, 820 s). The table gives the frames reported as the listed RNTI's,
of the 3,200 of each point, with the bits that gave them.

.. list-table:: DCI for b = a XOR 2^(23 - j) reported as a's, of 3,200 frames (200 a bit), f9f4b17
   :header-rows: 1

   * - level
     - Es/N0
     - CA-SCL
     - float, hard CRC rule
     - fixed (11, 56, 32)
   * - AL1
     - +3.25 / +6.25 dB
     - 5 (p_13 1, p_14 3, p_16 1) / 7 (p_14 3, p_16 3, p_20 1)
     - 0 / 0
     - 0 / 0
   * - AL2
     - -1.00 / +2.00 dB
     - 17 / 34, all at p_8
     - 0 / 0
     - 0 / 0
   * - AL4
     - -4.25 / -1.25 dB
     - 31 / 79, all at p_8
     - 0 / 0
     - 0 / 0
   * - AL8
     - -7.25 / -4.25 dB
     - 24 / 78, all at p_8
     - 0 / 0
     - 0 / 0
   * - AL16
     - -10.25 / -7.25 dB
     - 40 / 85, all at p_8
     - 0 / 0
     - 0 / 0

The rate of the CA-SCL rises with Es/N0, because the other paths of its
list fall further behind and the path that differs from the sent codeword
only at the weakest tail bit stays on it.

Floor against both references
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The floor part ran at f9f4b17 with 2,000 frames a point instead of 10,000
(``python3 dv/bler/run_bler.py --parts floor --floor-frames 2000 --workers
3``, 2,059 s), and its points at the crossing, +0.5 and +1.0 dB reuse the
frames of the gap part. Each entry gives the frame errors of the
fixed-point decoder at the point and of the reference 0.3 dB lower. The
two settings differ only up to 1 dB above the crossings, where the
recommended setting has 9, 1 and 0 errors at AL1, 47 at AL4, 53 and 20 at
AL8 and 51 and 13 at AL16, so the table gives LIMIT_ENABLE clear.

.. list-table:: Floor part, frame errors of 2,000, fixed point with LIMIT_ENABLE clear / hard-rule float / CA-SCL, f9f4b17
   :header-rows: 1

   * - level
     - crossing
     - +0.5 dB
     - +1.0 dB
     - +1.5 dB
     - +2.0 dB
     - +2.5 dB
     - +3.0 dB
   * - AL1
     - 15 / 35 / 18
     - 5 / 10 / 7
     - 1 / 6 / 1
     - 0 / 3 / 0
     - 0 / 0 / 0
     - 0 / 0 / 0
     - 0 / 0 / 0
   * - AL2
     - 38 / 62 / 59
     - 11 / 35 / 14
     - 2 / 13 / 6
     - 2 / 4 / 0
     - 0 / 0 / 0
     - 0 / 1 / 0
     - 0 / 0 / 0
   * - AL4
     - 48 / 70 / 41
     - 14 / 31 / 15
     - 9 / 12 / 1
     - 4 / 4 / 1
     - 2 / 4 / 0
     - 0 / 1 / 0
     - 0 / 0 / 0
   * - AL8
     - 43 / 68 / 31
     - 19 / 30 / 7
     - 7 / 9 / 1
     - 2 / 7 / 0
     - 0 / 1 / 0
     - 0 / 0 / 0
     - 0 / 1 / 0
   * - AL16
     - 40 / 73 / 35
     - 12 / 26 / 12
     - 4 / 10 / 3
     - 4 / 1 / 0
     - 1 / 1 / 0
     - 0 / 0 / 0
     - 0 / 1 / 0

Against the CA-SCL the recommended setting is above at 14 points (13 with
LIMIT_ENABLE clear) at AL2 to AL16, which is the floor of the hard rule
found before. Against the hard-rule float both settings are above at one
point, AL16 +1.5 dB (-8.75 dB), with 4 errors against 1.

Arithmetic of the fixed-point decoder
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We decoded the gap part's frames at AL8 and AL16 again with the model's
arithmetic changed one step at a time, all with LIMIT_ENABLE clear
(``python3 dv/bler/run_bler.py --parts gap --arithmetic --levels 16`` and
``--levels 8`` at f9f4b17, 549 s and 498 s, and the stream-scale row with
``--levels 16,8`` at d02ff43, 200 s, the other rows taken from the cache).

.. list-table:: Es/N0 at BLER 1e-2 with LIMIT_ENABLE clear, 2,000 frames a point
   :header-rows: 1

   * - decoder
     - AL8
     - AL16
   * - fixed point, as the core
     - -6.78 dB
     - -9.92 dB
   * - stage LLRs 9 bits
     - -6.78 dB
     - -9.92 dB
   * - stage LLRs unsaturated
     - -6.78 dB
     - -9.92 dB
   * - stage LLRs and repetition combining unsaturated
     - -6.78 dB
     - -9.92 dB
   * - float leaf-by-leaf on the same integer LLRs, 6-bit entry
     - -6.78 dB
     - -9.92 dB
   * - same with 8-bit entry (no entry saturation)
     - -6.78 dB
     - -9.92 dB
   * - fixed point as the core, stream LLRs at 8 units per LLR
     - -6.83 dB
     - -9.93 dB
   * - float hard CRC rule on exact LLRs
     - -6.81 dB
     - -10.03 dB

The 8-bit stage LLRs, the saturating g after a saturated operand, the 7-bit
repetition staging and the 6-bit entry saturation moved no crossing, and
the frame errors of the first six rows differ by at most one frame of
2,000 at any point. Doubling the stream scale gains 0.05 dB at AL8 and 0.01
dB at AL16. The 0.11 dB that remains at AL16 is not explained by any of
these steps. It comes from 10 to 38 % more lost frames at the four lowest
points (40 against 29 at -10.25 dB), which 2,000 frames a point only just
resolve. No change to the core's arithmetic is indicated.

The floor part ran again at AL8 and AL16 with 4,000 frames a point at
d02ff43 (``python3 dv/bler/run_bler.py --parts floor --levels 16,8
--floor-frames 4000 --workers 3``, 976 s), whose first 2,000 frames are
those above. The part's decoders are the same at both trees.

.. list-table:: Floor part, frame errors of 4,000, fixed point with LIMIT_ENABLE clear / hard-rule float / CA-SCL, d02ff43
   :header-rows: 1

   * - level
     - crossing
     - +0.5 dB
     - +1.0 dB
     - +1.5 dB
     - +2.0 dB
     - +2.5 dB
     - +3.0 dB
   * - AL8
     - 78 / 148 / 72
     - 35 / 45 / 14
     - 14 / 15 / 4
     - 5 / 10 / 0
     - 0 / 3 / 0
     - 0 / 0 / 0
     - 1 / 2 / 0
   * - AL16
     - 80 / 131 / 76
     - 36 / 50 / 21
     - 10 / 22 / 4
     - 5 / 10 / 0
     - 3 / 5 / 0
     - 0 / 1 / 0
     - 0 / 0 / 0

With 4,000 frames neither setting is above the hard-rule float 0.3 dB lower
at any point of AL8 or AL16, so the AL16 point above at 2,000 frames was
not a floor, and the fixed-point decoder shows no floor of its own where
the part ran. Against the CA-SCL both settings are above at every point
that lost a frame, which is the floor of the hard rule. AL1, AL2 and AL4
ran with 2,000 frames only.
