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
     - ``gsk_llr_ingest``, ``gsk_cand_buf``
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
   * - metric threshold (descriptor)
     - 24-bit unsigned
     -
   * - CRC gate (descriptor)
     - 8-bit unsigned
     - 0 to 255
   * - threshold ramp (descriptor)
     - 16-bit unsigned, sixteenths of a metric unit per leaf
     - 0 to 65,535
   * - threshold limit
     - signed, sixteenths of a metric unit
     - -67,042,305 to 268,435,440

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
(fewest ones in its binary index) among the K most reliable ones. The parity-check values come from
the cyclic 5-bit register of section 5.3.1.2.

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
     - N/32 + n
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
  below, applied to lambda, gives b and any extra cost.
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
  applied to the leaf LLR lambda, gives the bit and any cost.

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
is within the threshold limit of the pass (threshold profile below).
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
#. at a CRC bit, the CRC rule below may add abs(lambda) with sat16, or kill;
#. a path whose absolute metric is not within the threshold limit of the pass
   is killed.

Kills always come before any clone.

Threshold profile
~~~~~~~~~~~~~~~~~

For a pass whose last leaf is j (0 to N - 1) the threshold limit, in
sixteenths of a metric unit, is

  limit(j) = 16 THRESHOLD - THRESHOLD_RAMP (N - 1 - j).

An absolute metric A = sat24(offset + metric) is within the limit when 16 A
<= limit(j). The comparison is exact, in signed integers wide enough for both
sides, so a negative limit kills every path. The limit reaches THRESHOLD at
the last leaf. With THRESHOLD_RAMP = 0 it is THRESHOLD at every pass, and a
THRESHOLD of 0xFFFFFF then disables the kill in effect.

The threshold kill is no longer exact. With a ramp, a path that is above the
limit at leaf j can still end at or below THRESHOLD, because the limit rises
by THRESHOLD_RAMP / 16 per leaf and the path's metric may rise more slowly.
Such a correct path is lost. Only with THRESHOLD_RAMP = 0 is the kill exact,
since metrics never decrease and a killed path could never be reported. The
BLER run below measures what the ramp costs.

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
decision LLR) and the hard decision d = hd(lambda). The expected bit is s_j
(bit 23 - j of s) for j < 8. For j >= 8, RNTI r expects s_j XOR bit 15 - (j -
8) of RNTI r, and only the RNTIs in the path's 4-bit mask count.

- **j < 8.** If d equals s_j nothing changes. Otherwise the path takes s_j
  and adds abs(lambda) to its metric if abs(lambda) < CRC_GATE, and is killed
  if not.
- **j >= 8.** If at least one RNTI in the mask expects d, the mask keeps
  exactly those RNTIs and nothing else changes. Otherwise every RNTI left
  expects 1 - d, and the path takes 1 - d with its mask unchanged and adds
  abs(lambda) if abs(lambda) < CRC_GATE, and is killed if not.

The bit the path takes is its decision for the leaf. It goes into the partial
sums (and the REP codeword), so the rest of the decode sees it. A survivor's
decided CRC bits therefore always equal the CRC of its decided payload for
some RNTI of its mask. CRC_GATE = 0 gives the hard rule, under which every
mismatch kills. A gate above 127 would never kill, since abs(lambda) is at
most 127, and the host rejects it.

At L = 1 the core takes CRC_GATE as 0. Under the hard rule a path that
mismatches a CRC bit is one whose final CRC check would fail, so the single
path stops there with the same outcome as SC decoding with the CRC checked at
the end. A gated path would instead take the expected bit and decide the rest
of the code differently from SC.

CRC bits are never forked. A fork at a CRC bit would let one fork of every
parent match, so a noise-only candidate would pass all 24 checks. The gate
keeps one branch only, the one the CRC asks for, and charges for it as a fork
would.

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

Threshold limit in the path manager
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The path manager keeps the limit of the last accepted pass as a running value
in sixteenths. It starts at 16 THRESHOLD - THRESHOLD_RAMP N, the limit of the
leaf before leaf 0. A pass of the node list covers 2^k leaves (a node, or one
leaf inside a rate-1 or SPC node), so its limit is the running value plus
THRESHOLD_RAMP shifted left by k. The NMaxLog2 + 1 shifted sums are registered
ahead of the pass. In the cycle that accepts the pass, the offset is
subtracted from every sum in parallel and the pass picks one by its step, so
the fork and plain stages compare against one registered headroom as they did
before the ramp, and no pass takes an extra cycle.

A pass that does not advance by a power of two is held with ``pass_ready``
low until a three-stage pipeline has multiplied out the limit of its leaf.
Only the path-manager testbench issues such passes. With THRESHOLD_RAMP = 0
the limit is constant and no pass is held.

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
- **Threshold profile.** Each task leaves the scheduler with its job's
  THRESHOLD and THRESHOLD_RAMP, or with THRESHOLD_HIGH and
  THRESHOLD_RAMP_HIGH when HIGH_LEVEL is not 0 and the candidate's level is
  at or above it. The choice is made when the task is sent to a core, from
  the level already held in its channel key.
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

The core's measured cycle count replaces these estimates in the README once
the latency test runs.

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
- **Partial sums.** A left-child codeword is written into its bank one cycle
  after the bank table allocates the bank, from registered bank numbers. No
  combine level reads the banks in that cycle, which an assertion checks.

``make synth`` synthesizes the core once in its own run and ``gsk_top`` with
both cores as black boxes, then links the two netlists and times them with
OpenSTA before placement. The README lists the results.

Early termination
-----------------

A noise-only candidate stops at its first pass without survivors. The CRC
bits alone stop it late, since they fall at information indices 20, 34, 41
and 43 to 63 (leaves 445 to 511 of the target code, past 45 % of the decode
cycles). Early termination therefore rests on the threshold profile.

The metric of a correct path grows mostly over the frozen part of the code,
where rate-0 sums charge every disagreeing LLR, and little over the
information bits at the end. The best path of a noise-only candidate grows at
a similar rate in the frozen part, only a little faster, and keeps growing
over the information bits. A flat threshold has to clear the final metric of
correct decodes, which noise reaches only near the end. A limit that rises
linearly along the leaves ends at the same THRESHOLD but lies lower over the
frozen part, where most noise-only candidates now cross it.

We chose the values in these steps, all at an LLR scale of 4:

- We traced the winner's metric at every pass of correct decodes in the model
  (3,460 at AL4 between -4.5 and -4.0 dB, on seeds apart from the BLER run).
  For each ramp we took the THRESHOLD that about 999 in 1,000 winners meet at
  every pass, and kept the ramp with the lowest noise-only cycle fraction at
  that THRESHOLD. A ramp of 12 sixteenths per leaf with THRESHOLD 490 loses 3
  of the 3,460 AL4 winners. This step ran on model traces outside the
  repository and no make target repeats it.
- We then measured the AL4 settings in the table below with the BLER run.
- AL8 LLRs are not punctured, so AL8 metrics run about 20 % higher and AL8
  takes a profile of its own. We swept THRESHOLD and THRESHOLD_RAMP at AL8
  with ``dv/bler/sweep.py`` on frames apart from the BLER run (seed tag 1),
  first the noise-only fraction at -7.0 dB alone and then the BLER near the
  crossing for the settings that stop noise early enough. We then counted
  the errors of the best of them past the crossing, from -6.0 to -4.0 dB.
  Every setting that met the noise-only target there lost 1 to 2 % of correct
  AL8 frames. We chose (565, 8, 12), which stays below 1 % there, and it
  misses the AL8 noise-only target (measured results below).

One profile cannot serve both levels. At the AL8 values, AL4 noise-only
candidates stop late, and a threshold low enough for AL4 kills many correct
AL8 paths (measured results below). A job that mixes AL4 and AL8
candidates therefore sets HIGH_LEVEL = 8, and its AL8 candidates run with
THRESHOLD_HIGH and THRESHOLD_RAMP_HIGH.

The gate trades BLER against false detections. A correct path whose hard
decision at a CRC bit is wrong usually has a small abs(lambda), and below the
gate it survives at a cost of abs(lambda), as it would in a forked decoder.
A noise path also survives a mismatching CRC bit when abs(lambda) is below
the gate, so each CRC bit kills it with a probability below 1/2.

We estimate the false-detection rate of a noise-only candidate as

  P(a path reaches p_0) x L x R x product over j of (1 - k_j),

with R listed RNTIs and k_j the measured probability that a noise path is
killed at CRC bit p_j with one RNTI. An RNTI leaves a path's mask at least as
often as a one-RNTI path is killed, so the same k_j serve for four RNTIs. The
estimate assumes that the CRC bits of a noise path act independently and
ignores the threshold, which stops most noise-only candidates that pass the
CRC bits before the end. For the floating-point CA-SCL, which checks L paths
and R RNTIs at the end, the same reasoning gives L R 2^-24, 1.9e-6 for L = 8
and four RNTIs.

For budget purposes the model converts an ``et_index`` into a share of the
decode cycles by charging every node up to the one that holds it with the
costs above (rate recovery, selection and read-out left out). The core-level
test measures the real cycles.

Measured results
----------------

``make bler`` runs ``dv/bler/run_bler.py`` at the recommended values. It
decodes the same noisy frames at fixed seeds with the fixed-point model and
with a floating-point CA-SCL with exact LLR updates (log-domain f and path
metric). The floating-point decoder forks every information bit, CRC bits
included, has no threshold, checks the CRC on all L paths at the end and
returns the most likely path that passes. Its result for every frame is
cached under ``build/bler``, so the fixed-point side can be rerun alone.
``dv/bler/sweep.py`` runs the same evaluation for a list of settings.

Stream LLRs are 4 times the exact LLR, rounded and clipped to 8 bits. The
code is A = 40, K = 64, N = 512, L = 8, with one RNTI, QPSK over AWGN and
2,000 frames a point. The noise-only candidates are 2,000 AL4 candidates at
Es/N0 = -4.25 dB and 2,000 AL8 candidates at -7.0 dB (the total power of
signal plus noise, near each level's crossing), each decoded once with one
RNTI and once with four at its own level's values. Their cycle fractions
come from the budget model above. A further decode of each noise-only
candidate, with CRC_GATE = 255 and no threshold, lets every path reach every
CRC bit and gives the k_j of the false-detection estimate for any gate.

Each grid runs past its crossing (to -2.0 dB at both levels), and the run
reports two crossings of 1e-2, the first fall through it and the last one,
after which every point stays below. The AL4 figures below come from
``python3 dv/bler/run_bler.py --workers 3``, which is ``make bler`` with
three worker processes in place of four (the seeds and the figures do not
depend on the worker count). That run took 772 s on a shared 8-core machine.
The AL8 figures come from ``python3 dv/bler/run_bler.py --levels 8`` at the
recommended AL8 values, which took 190 s with the floating-point results
taken from the cache of the first run.

.. list-table:: Recommended values, ``make bler``, 2,000 frames a point
   :header-rows: 1

   * - figure
     - AL4 (490, 8, 12)
     - AL8 (565, 8, 12)
   * - Es/N0 points
     - -4.5, -4.25, -4.0, -3.75, -3.0, -2.0 dB
     - -7.5, -7.25, -7.0, -6.75, -6.5, -6.0, -5.0, -4.0, -3.0, -2.0 dB
   * - BLER of the floating-point CA-SCL
     - 1.90, 0.55, 0.25, 0.25, 0.00, 0.00 %
     - 2.05, 0.75, 0.40, 0.15, 0.00, 0.00, 0.00, 0.00, 0.00, 0.00 %
   * - BLER of the fixed-point model
     - 2.35, 1.00, 0.90, 0.70, 0.50, 0.85 %
     - 2.75, 1.25, 0.55, 0.70, 0.40, 0.50, 0.80, 0.80, 0.80, 0.10 %
   * - Es/N0 at BLER 1e-2, floating point
     - -4.37 dB
     - -7.32 dB
   * - fixed point, first crossing and gap (target at most 0.3 dB)
     - -4.25 dB, 0.12 dB
     - -7.18 dB, 0.14 dB
   * - fixed point, last crossing and gap
     - -4.25 dB, 0.12 dB
     - -7.18 dB, 0.14 dB

The settings are written (THRESHOLD, CRC_GATE, THRESHOLD_RAMP). AL4 meets the
target, with little margin, since the model reaches exactly 1.00 % at -4.25 dB
and stays between 0.50 and 0.90 % up to -2.0 dB. AL8 meets it at both
crossings, also with little margin. Both curves flatten instead of falling
with the floating-point ones, and AL8 stays at 0.80 % from -5.0 to -3.0 dB,
where the floating-point decoder makes no error. The floor comes mostly from
correct paths that the threshold profile kills. We decoded the same 2,000
frames of the -3.75 dB (AL4) and the -7.0 and -6.75 dB (AL8) points once more
with CRC_GATE = 8 and without the threshold, by a script outside the
repository. They had 7, 8 and 9 errors, against 14, 12 and 18 with the
AL4 values and the former AL8 values (560, 8, 12). The metric of a correct path need not fall as
Es/N0 rises, since the LLR scale grows with it.

.. list-table:: Noise-only candidates, ``make bler``, 2,000 candidates a level
   :header-rows: 1

   * - figure
     - AL4, one RNTI
     - AL4, four RNTIs
     - AL8, one RNTI
     - AL8, four RNTIs
   * - et_index / N
     - 0.881
     - 0.881
     - 0.923
     - 0.923
   * - budgeted cycles, large and small (target at most 0.60)
     - 0.488, 0.539
     - 0.488, 0.539
     - 0.647, 0.683
     - 0.647, 0.683
   * - candidates with a path alive at p_0
     - 52.6 %
     - 52.6 %
     - 83.5 %
     - 83.5 %
   * - mean CRC kill probability k_j
     - 0.395
     - 0.395
     - 0.393
     - 0.393
   * - false detections counted
     - 0
     - 0
     - 0
     - 0
   * - false-detection estimate
     - 1.9e-5
     - 7.5e-5
     - 3.1e-5
     - 1.3e-4
   * - floating-point CA-SCL, four RNTIs, false detections counted and estimate
     -
     - 0, 1.9e-6
     -
     - 0, 1.9e-6

AL8 misses the noise-only target on both builds. At CRC_GATE = 8 the kill
probability k_j of a noise path stays below the 0.5 of the hard rule, so the
estimates are 40 to 60 times the floating-point decoder's. Every count is 0
in 2,000 candidates, which bounds no rate below about 1.5e-3 (95 %). The
core-level test measures the real cycles on 24 candidates a row (test plan,
``test_noise_fraction``).

.. list-table:: Settings tried, (THRESHOLD, CRC_GATE, THRESHOLD_RAMP) at AL4 and AL8
   :header-rows: 1

   * - AL4, AL8
     - frames a point, noise-only candidates
     - AL4 gap
     - AL8 gap
     - AL4 noise-only budgeted cycles, large and small, one RNTI (four RNTIs)
     - AL4 false detections, four RNTIs
   * - (512, 0, 0), (640, 0, 0), the former rule
     - 500, 500
     - 0.33 dB
     - not run
     - 0.773, 0.797 (0.774, 0.799)
     - 0
   * - (512, 2, 0), (640, 2, 0)
     - 500, 500
     - 0.30 dB
     - not run
     - 0.773, 0.797 (0.775, 0.799)
     - 0
   * - (512, 4, 0), (640, 4, 0)
     - 500, 500
     - 0.22 dB
     - not run
     - 0.774, 0.798 (0.775, 0.799)
     - 0
   * - (512, 8, 0), (640, 8, 0)
     - 500, 500
     - 0.15 dB
     - not run
     - 0.774, 0.798 (0.776, 0.800)
     - 0
   * - (490, G, 11), (600, G, 12) for G = 0, 2, 4
     - 500, 500
     - no crossing, 1.0 % or more down to -3.75 dB
     - not run
     - 0.512, 0.561 (same)
     - 0
   * - (490, 8, 11), (600, 8, 12)
     - 500, 500
     - 0.47 dB
     - not run
     - 0.512, 0.561 (same)
     - 0
   * - (500, G, 14), (620, G, 16) for G = 0, 2, 4
     - 500, 500
     - no crossing, 1.0 % or more down to -3.75 dB
     - not run
     - 0.504, 0.553 (same)
     - 0
   * - (500, 8, 14), (620, 8, 16)
     - 500, 500
     - 0.47 dB
     - not run
     - 0.504, 0.553 (same)
     - 0
   * - (490, 8, 12), (560, 8, 12)
     - 2,000, 2,000
     - 0.12 dB
     - 0.15 dB at the first crossing, 4.40 dB at the last
     - 0.488, 0.539 (same)
     - 0
   * - (490, 8, 12), (565, 8, 12), recommended
     - 2,000, 2,000
     - 0.12 dB
     - 0.14 dB at both crossings
     - 0.488, 0.539 (same)
     - 0

The 500-frame rows come from ``python3 dv/bler/sweep.py`` (BLER) and
``python3 dv/bler/sweep.py --levels '' --frames 0`` (noise only). That run
was stopped after the first AL8 point, so it has no AL8 gaps, and its
floating-point crossing at AL4 was -4.40 dB. At 500 frames a crossing moves
by about 0.1 dB with one error, and the ramped rows at 500 frames show the
same floor as above. A 2,000-frame run of three settings was stopped after
its first point (AL4, -4.5 dB), where the BLER was 2.70 % with CRC_GATE = 4,
2.35 % with 8 and 3.45 % with the former rule, all with THRESHOLD_RAMP = 12 and
THRESHOLD 490 except the former rule (512, no ramp), against 1.90 % for the
floating-point decoder. We chose CRC_GATE = 8 over 4 for the BLER margin and
accept the higher false-detection estimate.

We swept the AL8 values with CRC_GATE kept at 8 and the AL4 values kept at
(490, 8, 12). Every row below ran on frames apart from the BLER run (seed tag
1): 400 AL8 noise-only candidates at -7.0 dB, and for the BLER 2,000 frames at
-7.5, -7.25 and -7.0 dB, where the floating-point CA-SCL crosses 1e-2 at
-7.35 dB. A gap above 0.35 dB shows as the fixed-point BLER at -7.0 dB, since
the curve had not crossed by then. No noise-only candidate was falsely
detected in any row, with one RNTI or with four.

.. list-table:: AL8 settings tried, (THRESHOLD, CRC_GATE, THRESHOLD_RAMP)
   :header-rows: 1

   * - AL8 setting
     - AL8 gap, or BLER where it had not crossed
     - budgeted cycles, large and small, one RNTI (four RNTIs)
     - false-detection estimate, four RNTIs
   * - (520, 8, 12)
     - 3.55 % at -7.0 dB
     - 0.351, 0.412 (same)
     - 2.2e-5
   * - (530, 8, 12)
     - 2.45 % at -7.0 dB
     - 0.395, 0.454 (same)
     - 4.0e-5
   * - (540, 8, 12)
     - 1.80 % at -7.0 dB
     - 0.449, 0.504 (same)
     - 6.0e-5
   * - (540, 8, 14)
     - 2.25 % at -7.0 dB
     - 0.399, 0.456 (same)
     - 4.1e-5
   * - (550, 8, 12)
     - 0.31 dB
     - 0.517, 0.565 (same)
     - 8.3e-5
   * - (550, 8, 13)
     - 1.00 % at -7.0 dB
     - 0.484, 0.535 (same)
     - 7.3e-5
   * - (550, 8, 14)
     - 1.50 % at -7.0 dB
     - 0.459, 0.511 (0.459, 0.512)
     - 6.1e-5
   * - (555, 8, 13)
     - 0.27 dB
     - 0.525, 0.573 (same)
     - 8.3e-5
   * - (560, 8, 12)
     - 0.22 dB
     - 0.596, 0.637 (0.597, 0.638)
     - 1.1e-4
   * - (560, 8, 14)
     - 0.27 dB
     - 0.536, 0.582 (same)
     - 8.3e-5
   * - (560, 8, 15)
     - 1.10 % at -7.0 dB
     - 0.500, 0.549 (same)
     - 7.4e-5
   * - (560, 8, 16)
     - 1.30 % at -7.0 dB
     - 0.469, 0.521 (0.470, 0.521)
     - 6.4e-5
   * - (565, 8, 14)
     - 0.22 dB
     - 0.581, 0.623 (0.581, 0.624)
     - 9.8e-5
   * - (565, 8, 15)
     - 0.27 dB
     - 0.546, 0.591 (0.546, 0.592)
     - 8.4e-5
   * - (565, 8, 16)
     - 1.05 % at -7.0 dB
     - 0.517, 0.564 (same)
     - 7.6e-5
   * - (570, 8, 16)
     - 0.27 dB
     - 0.559, 0.602 (0.559, 0.603)
     - 8.5e-5
   * - (570, 8, 17)
     - 1.00 % at -7.0 dB
     - 0.519, 0.566 (0.520, 0.566)
     - 7.6e-5
   * - (575, 8, 18)
     - 1.20 % at -7.0 dB
     - 0.521, 0.566 (0.521, 0.567)
     - 7.5e-5

The settings below ran for the noise-only fraction alone, because their
fraction misses the target or lies well inside it, where the kill of correct
paths raises the BLER (the 520 and 540 rows above).

.. list-table:: AL8 settings tried for the noise-only fraction only
   :header-rows: 1

   * - AL8 setting
     - budgeted cycles, large and small, one RNTI (four RNTIs)
     - false-detection estimate, four RNTIs
   * - (520, 8, 13)
     - 0.326, 0.387 (same)
     - 1.5e-5
   * - (520, 8, 14)
     - 0.299, 0.360 (same)
     - 8.6e-6
   * - (520, 8, 16)
     - 0.234, 0.291 (same)
     - 3.6e-6
   * - (540, 8, 13)
     - 0.419, 0.476 (same)
     - 4.8e-5
   * - (540, 8, 16)
     - 0.336, 0.395 (same)
     - 2.4e-5
   * - (560, 8, 13)
     - 0.570, 0.613 (0.570, 0.614)
     - 9.5e-5
   * - (565, 8, 12), recommended
     - 0.631, 0.669 (same)
     - 1.2e-4
   * - (570, 8, 12)
     - 0.670, 0.704 (0.670, 0.705)
     - 1.2e-4
   * - (580, 8, 12)
     - 0.726, 0.755 (0.727, 0.756)
     - 1.3e-4
   * - (580, 8, 13)
     - 0.707, 0.738 (0.708, 0.739)
     - 1.3e-4
   * - (580, 8, 14)
     - 0.689, 0.721 (0.690, 0.722)
     - 1.3e-4
   * - (580, 8, 16)
     - 0.643, 0.679 (0.643, 0.680)
     - 1.1e-4
   * - (600, 8, 12)
     - 0.791, 0.813 (0.792, 0.814)
     - 1.4e-4
   * - (600, 8, 13)
     - 0.784, 0.807 (0.785, 0.808)
     - 1.4e-4
   * - (600, 8, 14)
     - 0.776, 0.800 (0.777, 0.801)
     - 1.4e-4
   * - (600, 8, 16)
     - 0.757, 0.782 (0.758, 0.783)
     - 1.4e-4

Lowering THRESHOLD by 5 or raising THRESHOLD_RAMP by 1 lowers the noise-only
fraction by about 0.03 and raises the BLER at -7.0 dB by up to 0.5 percentage
points. These rows come from ``python3 dv/bler/sweep.py --levels 8
--noise-levels 8 --points=-7.5,-7.25,-7.0 --seed-tag 1`` with one
``--setting`` per row, and for the noise-only rows from ``--levels ''
--frames 0 --noise-frames 400``. The first BLER run also had the -6.75 and
-6.5 dB points in its grid and was stopped after -7.0 dB.

Near the crossing, (555, 8, 13) met both targets (0.27 dB, 0.573 on the small
build). Past the crossing it loses correct frames that the decode without a
threshold keeps, because the ramped limit is low over the first leaves,
where a correct path at high Es/N0 can pay for a few large LLRs at once. We
counted these losses on 2,000 AL8 frames a point, on seeds apart from the
BLER run, with a script outside the repository.

.. list-table:: AL8 errors past the crossing, 2,000 frames a point
   :header-rows: 1

   * - AL8 setting
     - -6.0 dB
     - -5.0 dB
     - -4.0 dB
   * - (555, 8, 13)
     - 23
     - 37
     - 30
   * - (560, 8, 12)
     - 15
     - 19
     - 15
   * - (560, 8, 13)
     - 21
     - 28
     - 24
   * - (565, 8, 12), recommended
     - 12
     - 14
     - 9
   * - (565, 8, 13)
     - 15
     - 21
     - 20
   * - (570, 8, 12)
     - 9
     - 10
     - 6
   * - (560, 8, 0), flat threshold
     - 4
     - 1
     - 0
   * - no threshold (CRC_GATE = 8)
     - 4
     - 1
     - 0

Every setting in this table that meets the AL8 noise-only target loses more
than 1 % at some point past the crossing. The settings that stay below 1 %
have a THRESHOLD of 560 or more with a ramp of 12, and they all miss the
noise-only target (0.637, 0.669 and 0.704 on the small build for THRESHOLD
560, 565 and 570). We chose (565, 8, 12). On the frames of ``make bler`` the
former (560, 8, 12) reaches 1.00 to 1.15 % from -5.0 to -3.0 dB, so its last
crossing of 1e-2 is 4.40 dB from the floating-point one, while (565, 8, 12)
stays at 0.80 % there (above). The AL8 noise-only target is missed at the
recommended values, by 0.047 on the large build and 0.083 on the small one.
A profile that is not linear in the leaf index, or a limit scaled to the
channel, might meet both targets, and either needs a change of the
specification.

With the AL8 values given to the AL4 candidates of a mixed job, as the single
profile did, AL4 noise-only candidates stop late. On the 2,000 AL4 noise-only
candidates of ``make bler`` (-4.25 dB), the budgeted cycles on the large and
small builds are 0.808 and 0.829 at (560, 8, 12), the former single profile,
and 0.799 and 0.820 at (555, 8, 13), with one RNTI. Four RNTIs add at most
0.002. These come from ``python3 dv/bler/sweep.py --levels '' --noise-levels
4 --frames 0 --noise-frames 2000`` with the two settings. The job-level model
test ``test_noise_cycles_al4_in_mixed_job`` decodes such candidates through
the level selection of a mixed job.
