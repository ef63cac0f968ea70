Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who saw only the requirements and the plan. They worked concrete cases
through it and kept only the faults they could show. A second review of the
plan added four cases (R1 to R4). The plan was fixed as the table says, and
each row names the test or run that covers it. Test names are pytest or cocotb
test names under ``dv/``.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 27 32

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - DR1
     - CRC bits are forked and checked afterwards. Once a kill leaves fewer
       than L paths every fork is kept, one fork of each parent always
       matches, and a noise-only candidate with a listed RNTI is reported
       with a random payload.
     - serious
     - CRC bits are never forked. Each path takes its hard decision, compares
       it with its expected bit (RNTI mask for the last 16) and is killed on
       a mismatch before any clone.
     - ``test_every_path_killed_at_first_crc_bit``,
       ``test_wrong_rnti_and_unlisted_rnti`` (model); core ``test_noise_only``
       with one and four RNTIs, every record field against the model
   * - DR2
     - CRC bits alone cannot end a noise-only decode early enough, because
       for K = 64 they sit at information indices 20, 34, 41 and 43 to 63.
     - serious
     - A path whose absolute metric exceeds the descriptor threshold is
       killed. With a threshold ramp the limit rises along the leaves, so the
       kill is no longer exact, and ``make bler`` measures its cost.
     - ``test_threshold_terminates_noise_early`` (model), path manager
       ``threshold_kill``, core ``test_noise_fraction``, ``make bler``
   * - DR3
     - Slot valid bits cannot tell one monitoring occasion from the next. A
       second job on the same CORESET decodes the previous slot's LLRs, and
       an equal channel-slot key reuses last slot's recovered LLRs.
     - serious
     - Per-region occasion counter named by the descriptor, release once the
       flagged job and every other job of the occasion have resolved, the
       occasion in the channel-slot key, tags cleared on release, and a
       forced-release register.
     - scheduler ``release_two_jobs``, ``occasion_hold``,
       ``forced_release_withdraws``; ingest ``release_and_hold_off``; top
       ``test_top_back_to_back_occasions``, ``test_top_fault_release_race``
       (a job accepted but not yet scheduled when the flagged job resolves)
   * - DR4
     - Candidate LLRs are in the wrong order for multi-symbol and interleaved
       CORESETs, because TS 38.211 maps a candidate frequency first across
       all its REGs.
     - serious
     - Region registers hold the duration and CCE-to-REG mapping. Rate
       recovery gathers symbol by symbol over the candidate's REGs and orders
       interleaved REG bundles by frequency.
     - ``test_two_symbols_non_interleaved``, ``test_three_symbols_interleaved``
       (model); ``test_rate_recovery`` (every duration, both mappings); top
       ``test_top_coreset_mappings``
   * - DR5
     - Node rules are not SC-exact at L = 1. A rate-1 node with alpha =
       (0, -3) and a REP node with clipping sums decide differently from
       leaf-by-leaf SC.
     - serious
     - REP uses SC's own saturating g-tree. Rate-1 and SPC up to size 4 run
       an exact in-node SC with one fork per information bit.
     - ``test_node_rules_exhaustive_at_l1``, ``test_l1_equals_sc_random``,
       ``test_l1_equals_sc_crafted``, ``test_l1_clipping_rep_sums`` (model);
       core ``test_list_sizes`` at L = 1
   * - DR6
     - Copy on write over-allocates in lock-step. After a split both paths
       share bank 0, write stage 0 in the same cycle and take the same free
       bank.
     - serious
     - In each sharing group the lowest-index path keeps the bank and the
       others take distinct free banks by a prefix count, updated in the same
       cycle.
     - path manager ``split_then_write_l2_l8`` and ``random_passes`` (every
       pointer, count and free bit against the model);
       ``dv/formal/path_mgr/bank_table.sby`` (k-induction)
   * - DR7
     - A CCE with an extra beat sets its valid bit, and the extra beat is
       held off against its own slot, stalling the stream.
     - serious
     - Valid only for a well-formed CCE ending in ``tlast``, the hold-off
       decided on the first beat, malformed CCEs drained and logged.
     - ingest ``malformed_cces``; top ``test_top_malformed_cce`` (fails on a
       counter, see the README)
   * - DR8
     - A failed candidate-record write leaves an old record in its slot, and
       a failed job-record write advances the index over a stale entry.
     - serious
     - The job record counts failed candidate writes and becomes an error
       record. A failed job-record write stops the ring with a logged fatal
       error and the index is not advanced.
     - host ``candidate_record_write_error``, ``job_record_write_error``; top
       ``test_top_record_write_errors``
   * - DR9
     - The engine soft reset cuts a codeword packet, and the next job's beats
       continue it.
     - serious
     - The codeword output stage stays out of the engine reset and closes the
       packet with ``tlast`` and the abort flag.
     - encoder unit ``engine_reset_mid_packet``; top
       ``test_top_encode_engine_reset``
   * - DR10
     - The latency budget was under-counted and reached 920 cycles against
       900.
     - serious
     - Forwarded f and g on flop stages, in-node SC for small nodes, no forks
       at CRC bits, and a budget from the real node list.
     - core ``test_latency_target``; top ``test_top_latency``
   * - DR11
     - Stage memories mapped onto RAM words need 64 macros per core at 4.7 %
       occupancy.
     - serious
     - Every stage bank is at most 4,096 bits and sits in flops behind the
       register-array wrapper. Only channel slots, plan slots and the
       candidate buffer use RAM.
     - ``make synth`` of one core per build (macro and flop counts in the
       README)
   * - DR12
     - The small-build budget added 64 fork passes wrongly.
     - minor
     - Budget rewritten from the node list.
     - core ``test_latency_target`` on the small build
   * - DR13
     - Channel-slot writes of 16 scattered LLRs with read-add-write cannot
       keep one word a cycle on a one-port RAM.
     - minor
     - Rate recovery combines into a staging array in flops and copies rows
       at 2P LLRs a cycle.
     - ``test_rate_recovery`` (AL16 repetition with saturation, E = 1,728)
   * - DR14
     - The scrubber was both an idle-cycle user and a round-robin requester.
     - minor
     - Scrubbing uses idle cycles only.
     - ingest ``scrub_under_full_traffic``; top
       ``test_top_scrub_under_traffic``
   * - DR15
     - An untagged cancel that arrives as a core switches to its queued task
       kills the wrong task, which then never reports.
     - minor
     - Cancels carry their task tag and are ignored on a mismatch.
     - core ``test_cancel_running``, ``test_cancel_queued``,
       ``test_cancel_mismatch``; scheduler ``cancel_while_switching``
   * - R1
     - LLRs left over from one occasion become valid for the next one,
       because ``tuser`` carries only CORESET and CCE. A candidate then
       decodes the old DCI with a good CRC, and the real CCE lands an
       occasion late.
     - serious
     - ``tuser`` carries a 4-bit occasion tag. An older CCE is drained and
       counted as stale, a newer one is held off, and the valid bit is set
       only if the tag still matches on the last beat.
     - ingest ``occasion_tags``; top ``test_top_stale_llrs``
   * - R2
     - A REP node adds only ``|lambda|`` to the disagreeing fork and omits the
       penalties of its frozen leaves, so pruning keeps the wrong forks (L =
       2, size-2 REP, alpha = (10, -9) and (1, 0)).
     - serious
     - Both forks first add the sum of ``|alpha|`` that disagrees with the
       hard-decision codeword, then ``|lambda|`` goes to the other fork. SPC
       frozen leaves add their penalty.
     - ``test_rep_worked_example``, ``test_rep_penalties_hard_decision_one``
       (model); core tests compare every path metric with the model
   * - R3
     - A payload read that outlives an engine reset or an abort is routed by
       ID to the encoder and feeds the next encode job.
     - serious
     - The DMA engine marks the client's outstanding reads as orphaned,
       drains and discards their beats, and frees each ID after its last
       beat.
     - DMA ``orphaned_reads``; encoder unit ``abort_slow_payload_read``; top
       ``test_top_encode_abort_slow_read``
   * - R4
     - Asserting the engine reset sends untimed transitions from flops that
       clear at different times into the units that stay alive.
     - serious
     - The engine's outputs are clamped to idle by a registered isolation
       signal before the reset asserts, and the clamp is removed only after
       the release.
     - host ``engine_soft_reset`` (edge timing of clamp and reset); top
       ``test_top_engine_reset``, ``test_top_fault_engine_reset_busy`` (every
       core decoding, a job accepted during the sequence)
