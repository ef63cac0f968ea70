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

Review of the CRC and early-termination rule
--------------------------------------------

The gated CRC rule and the threshold profile were reviewed after they were
written into the specification, independently of their choice. We worked the cases below through the model at the recommended values
(THRESHOLD 490 or 560, CRC_GATE 8, THRESHOLD_RAMP 12) unless a row says
otherwise. Expected CRCs come from py3gpp and expected decisions from a
separate leaf-by-leaf SC written for the review. Four faults could be shown
(E1 to E4). Every other case held, and the last rows list them. Cycle
fractions come from the budget model of the specification, and the
noise-only runs use fixed seeds apart from the BLER run.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 27 32

   * - id
     - failing case
     - severity
     - fix or reason for none
     - covering test or run
   * - E1
     - The noise-only cycle target is met only by AL4 candidates at the AL4
       values. AL4 noise-only candidates at -4.25 dB in a job that mixes AL4
       and AL8, decoded at the recommended (560, 8, 12), reach et_index / N
       0.962 and budget 0.812 (large) and 0.832 (small) of a full decode
       over 2,000 candidates. AL8 noise-only candidates near the AL8
       crossing (-7.0 dB) at the same values budget 0.604 and 0.645. The
       specification measures AL4 noise only.
     - serious
     - Jobs are split by aggregation level and the mixed-level
       recommendation is withdrawn, or THRESHOLD and THRESHOLD_RAMP are
       chosen per level in the candidate table. ``make bler`` adds AL8
       noise-only candidates near the AL8 crossing, and the target is listed
       among the known issues until AL8 meets it.
     - ``test_noise_cycles_al4_in_mixed_job``, ``test_noise_cycles_al8_values``
       (model, expected failures, 200 candidates each), and
       ``test_noise_cycles_al4_values``; the 2,000-candidate runs were
       outside the make targets
   * - E2
     - CRC_GATE of 128 or more never kills, and the descriptor accepts any
       value. With THRESHOLD 0xFFFFFF and THRESHOLD_RAMP 0, each of four
       noise-only AL4 candidates (four RNTIs, L = 8) is reported with a
       random payload whose CRC checks, which is the fault of DR1 again.
     - minor
     - Validation rejects a CRC_GATE above 127 with an error code. The
       interface states that the gate lets a noise path pass a CRC bit with
       a probability above 1/2, so a value other than the recommended one
       needs its own false-detection run.
     - ``test_wide_gate_noise_not_detected`` (model, expected failure)
   * - E3
     - At L = 1 with CRC_GATE above 0, a CRC bit whose hard decision
       disagrees below the gate takes the expected bit and the decode goes
       on, where SC keeps the hard decision. Of 6,000 AL8 frames between -9
       and -5 dB, 33 were reported with the sent payload at CRC_GATE 8 and
       not detected at CRC_GATE 0 (SC with the CRC check). The requirements
       and the specification both say that L = 1 decides as SC.
     - minor
     - The payload is correct and checks, so only the text is at fault. The
       specification should state that L = 1 equals SC only at CRC_GATE = 0
       and the deviation should be listed among the known issues, or
       descriptors with L = 1 should carry CRC_GATE = 0.
     - ``test_list1_crc_leaf_decides_as_sc``,
       ``test_list1_frame_decides_as_sc`` (model, expected failures)
   * - E4
     - The AL4 noise-only candidate of seed (2718, 3722) at -4.25 dB with
       four RNTIs is reported with a random payload at metric 540 at the
       mixed-level values (560, 8, 12). The AL4 values, the hard rule and
       the floating-point CA-SCL do not report it. It was the only detection
       in 40,000 candidates at these values (mean et_index / N 0.962).
     - minor
     - No change to the rule. One detection in 40,000 is below the AL4
       estimate of 7.5e-5, but the specification should give the
       false-detection figure of every recommended setting, and the fix of
       E1 removes the case.
     - ``test_noise_candidate_at_mixed_level_values`` (model, expected
       failure), ``test_noise_candidate_at_al4_values``
   * - E5
     - False detections of noise-only AL4 candidates at -4.25 dB with four
       RNTIs and L = 8, fixed seeds apart from the BLER run. At (490, 8, 12)
       none of 40,000 candidates was detected (mean et_index / N 0.881). The
       specification's estimate of 7.5e-5 predicts 3, and 0 of 40,000
       bounds the rate below 7.5e-5 (95 %), so the run agrees with the
       estimate. Without the threshold (THRESHOLD 0xFFFFFF, no ramp,
       CRC_GATE 8) 1 of 30,000 was detected,
       where the estimate without its factor of 0.526 for reaching p_0
       predicts about 4.
     - none
     - The rule held. The floating-point CA-SCL estimate of 1.9e-6 is too
       small for a run of this size to resolve, and the specification
       already states the gap.
     - ``test_noise_false_detections_four_rntis`` (300 candidates); the
       40,000-candidate run was outside the make targets
   * - E6
     - Two RNTIs that split at p_8 (0x8000 and 0x4000) and a second bit
       that the remaining RNTI rejects at abs(lambda) 5. CRC_GATE 0 and 5
       kill both paths, 6 and 8 take the expected bit at a cost of 5 with
       the mask unchanged. In a decode, an RNTI that leaves at p_8 is not
       reported.
     - none
     - The rule held.
     - ``test_rntis_split_then_last_disagrees``,
       ``test_listed_rntis_split_in_decode``
   * - E7
     - A clean AL8 codeword sent with RNTI 0x4B1D and decoded with RNTIs
       that fail only at p_23 (u511). The task is not detected with
       et_index 511, payload 0 and every path metric 0xFFFFFF. With 0x4B1D
       listed third the sent payload is reported with index 2.
     - none
     - The rule held.
     - ``test_kill_at_last_crc_bit``, ``test_last_crc_bit_listed_rnti_survives``
   * - E8
     - Threshold limits at (490, 12) with an offset of 50. At leaf 511 the
       limit is 7,840 sixteenths (490 kept, 491 killed), at leaf 500 it is
       7,708 (481 kept, 482 killed) and at leaf 0 it is 1,708 (106 kept, 107
       killed). At THRESHOLD 100 the limit of the first pass is negative, so
       a clean codeword stops at leaf 127.
     - none
     - The rule held.
     - ``test_recommended_limit``, ``test_negative_limit_at_start``
   * - E9
     - L = 1 against the separate SC with the rule as written, 24 AL8 frames
       at CRC_GATE 0 and 8 with one to four RNTIs. Decisions, et_index and
       RNTI index agree, at CRC_GATE 0 the decisions equal plain SC, and
       every reported payload checks with the reported RNTI.
     - none
     - The rule held.
     - ``test_list1_against_independent_sc``
   * - E10
     - Paths that took expected bits. With CRC_GATE 128 on 12 noise-only
       candidates every surviving path of L = 8 holds CRC leaves equal to
       the CRC of its own payload for a listed RNTI. A gated flip on a
       metric of 0xFFFC saturates at 0xFFFF before normalization.
     - none
     - The rule held.
     - ``test_flipped_survivors_report_checking_payloads``,
       ``test_gated_flip_saturates_metric``
   * - E11
     - The REP at u488 whose last leaf is p_2. A codeword with p_2 inverted
       is killed at L = 1 with et_index 489, and at L = 8 the reported
       payload is another codeword whose CRC checks. At CRC_GATE 127 the L =
       1 decisions equal the separate SC on 30 frames.
     - none
     - The rule held.
     - ``test_rep_crc_bit_kill_at_l1``,
       ``test_rep_crc_bit_wrong_list_result_checks``,
       ``test_rep_crc_leaf_gate_at_l1``
