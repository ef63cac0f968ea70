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
     - ``test_limit_terminates_noise_early`` (model), path manager
       ``limit_kill``, core ``test_noise_fraction``, ``make bler``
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
     - ingest ``malformed_cces``; top ``test_top_malformed_cce``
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
       synthesis and layout note, Units and sizes)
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
noise-only runs use fixed seeds apart from the BLER run. Several tests named
in this table were later merged or renamed, and the table of rows E1 to E11
and L1 to L12 under the scaled limit gives their current names.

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
     - Fixed for mixed jobs by a second threshold profile from HIGH_LEVEL
       (decode descriptor words 12 and 13), so AL4 candidates of a mixed job
       run at the AL4 values. ``make bler`` adds AL8 noise-only candidates
       near the AL8 crossing. The AL8 values (565, 8, 12) still miss the
       target (0.647 and 0.683), which is listed among the known issues.
     - ``test_noise_cycles_al4_in_mixed_job`` (model, passes through the
       level selection), ``test_noise_cycles_al8_values`` (model, expected
       failure), ``test_noise_cycles_al4_values``, core
       ``test_noise_fraction_al8``, top ``test_top_limit_mixed_levels`` (carried over from the profile test); the
       2,000-candidate runs were outside the make targets
   * - E2
     - CRC_GATE of 128 or more never kills, and the descriptor accepts any
       value. With THRESHOLD 0xFFFFFF and THRESHOLD_RAMP 0, each of four
       noise-only AL4 candidates (four RNTIs, L = 8) is reported with a
       random payload whose CRC checks, which is the fault of DR1 again.
     - minor
     - Fixed. Validation rejects a CRC_GATE above 127 with BAD_TERMINATION,
       and the interface states that any gate above 0 needs its own
       false-detection run.
     - ``test_wide_gate_noise_not_detected`` (model, now through
       validation), host ``illegal_fields_in_order``, top
       ``test_top_limit_word3_ends`` (carried over)
   * - E3
     - At L = 1 with CRC_GATE above 0, a CRC bit whose hard decision
       disagrees below the gate takes the expected bit and the decode goes
       on, where SC keeps the hard decision. Of 6,000 AL8 frames between -9
       and -5 dB, 33 were reported with the sent payload at CRC_GATE 8 and
       not detected at CRC_GATE 0 (SC with the CRC check). The requirements
       and the specification both say that L = 1 decides as SC.
     - minor
     - Fixed. The core takes CRC_GATE as 0 at L = 1. The threshold profile
       still applies at L = 1 (row L6).
     - ``test_list1_crc_leaf_decides_as_sc``,
       ``test_list1_frame_decides_as_sc`` (model), core
       ``test_single_path_rule``, top ``test_top_limit_word3_ends`` (both carried over)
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
       E1 removes the case, since a mixed job now decodes AL4 candidates at
       the AL4 values.
     - ``test_noise_candidate_at_mixed_level_values`` (model, through the
       level selection), ``test_noise_candidate_at_al4_values``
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

Review of the per-level threshold profile
-----------------------------------------

The second threshold profile (HIGH_LEVEL, THRESHOLD_HIGH and
THRESHOLD_RAMP_HIGH), the BAD_TERMINATION check and the hard CRC rule at L = 1
were reviewed after they were written into the specification, independently
of their choice. We worked the cases below through the model at the values
recommended for a job that mixes AL4 and AL8 (THRESHOLD 490, THRESHOLD_RAMP
12, CRC_GATE 8, HIGH_LEVEL 8, THRESHOLD_HIGH 555, THRESHOLD_RAMP_HIGH 13),
with L = 8, four RNTIs and A = 40 unless a row says otherwise. Some runs were
made at the former AL8 values (560, 8, 12), and their rows say so. Expected
CRCs and the leaf of every payload and CRC bit come from py3gpp, and expected
L = 1 decisions from a separate leaf-by-leaf SC written for the review, with
the CRC checked at the end.

Noise-only candidates are taken at the Es/N0 where the level's fixed-point
BLER is near 1e-2 (AL1 +3.0 dB, AL2 -1.0 dB, AL4 -4.25 dB, AL8 -7.0 dB, AL16
-10.5 dB), at the total power of signal plus noise. The AL1, AL2 and AL16
points come from our own runs of 400 frames a point with one RNTI. All runs
use fixed seeds apart from the BLER run, and cycle fractions come from the
budget model of the specification. Settings are written (THRESHOLD,
CRC_GATE, THRESHOLD_RAMP). Runs of more than 200 candidates or frames were
made outside the make targets, and the tests repeat each case on fewer.

Eight faults could be shown (L1 to L8). Every other case held. Because of
L1, the AL8 values were changed to (565, 8, 12) after this review, which
keeps the AL8 BLER of ``make bler`` at 0.80 % from -5.0 to -3.0 dB but
misses the AL8 noise-only target. The AL8 and AL16 frames of the L1 test
were then found again at these values (seeds (6248, 67) and (6116, 363),
killed at leaf 351 with final metrics 521 and 519 without the threshold).
Several tests named in the table below were later merged or renamed, and
the table of rows E1 to E11 and L1 to L12 under the scaled limit gives
their current names.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 27 32

   * - id
     - failing case
     - severity
     - fix or reason for none
     - covering test or run
   * - L1
     - Above the crossing the ramp kills correct paths whose metric would
       end below THRESHOLD, so the BLER stops falling and rises again. Over
       2,000 frames a point with one RNTI, the AL8 BLER at (555, 8, 13) is
       1.15, 1.60, 1.80, 1.90 and 0.70 % at -6.0, -5.0, -4.0, -3.0 and
       -2.0 dB, against 0.05 % at -6.0 dB and none elsewhere without the
       threshold. AL16 under the AL8 values loses 50 frames (2.50 %) at
       -8.0 dB, and AL4 at (490, 8, 12) loses 14 (0.70 %) at -2.0 dB and 8
       (0.40 %) at -1.0 dB, with none lost without the threshold. Of the 214
       lost frames, 7 are also lost with a flat threshold of the same value,
       and the others end at or below THRESHOLD. At (560, 8, 12) the losses
       were 10 (0.50 %) at AL8 and -5.0 dB and 30 (1.50 %) at AL16 and
       -8.0 dB. The fixed-point AL8 curve thus stays above 1e-2 from -6.0
       to -3.0 dB, about 4.5 dB above the floating-point crossing, and the
       BLER run cannot see it because its AL8 grid ends at -6.5 dB. The AL8
       frame of seed (6248, 4) at -4.0 dB ends at metric 478 and is killed
       at leaf 415. The two AL4 points share their seeds. On fresh seeds
       the AL4 BLER is 0.70 % at -3.0 dB (0.10 % without the threshold) and
       0.40 % at -1.0 dB (none without it).
     - serious
     - The ramp was tuned on winners' traces near the crossing, while the
       metric of a correct path grows with the LLR scale. The values must
       be checked over the whole Es/N0 range of each level, or the limit
       must follow the LLR scale. Not fixed.
     - ``test_above_crossing_profile_keeps_path`` (expected failure, AL4,
       AL8 and AL16), ``test_above_crossing_flat_threshold_keeps_path``.
       The 2,000-frame runs were outside the make targets.
   * - L2
     - A job with N_MAX 10 and a payload size above 40 bits gives its AL8 and
       AL16 candidates N = 1,024. The first node is a rate-0 node over
       leaves 0 to 255, and the limit of that pass is 16 x 555 - 13 x 768 =
       -1,104 sixteenths at (555, 13) and -1,376 at (490, 12). A noiseless
       AL8 or AL16 codeword with A = 100 at metric 0 is killed at leaf 255,
       so no such candidate is ever detected. A flat 555 and no threshold
       both report it at metric 0.
     - serious
     - The ramp is counted per leaf, so one pair of values fits one code
       length. Either the ramp is scaled by 512 / N (a shift by n - 9) and
       THRESHOLD is chosen per N, or the interface states that the
       recommended values hold for N = 512 only and that a job with N_MAX 10
       needs values of its own. Not fixed.
     - ``test_n1024_first_pass_limit``,
       ``test_n1024_clean_codeword_high_profile`` (expected failure),
       ``test_n1024_clean_codeword_without_ramp``
   * - L3
     - AL4 noise-only candidates at (490, 8, 12) below the AL4 crossing.
       Over 400 candidates each, the budget is 0.484 (large) and 0.536
       (small) at -4.25 dB, 0.823 and 0.842 at -5.5 dB, and 0.826 and
       0.844 at -7.0 dB (0.825 and 0.844 over 40,000). In a mixed job whose
       channel sits at the AL8 crossing, every AL4 candidate that carries no
       DCI therefore costs about 0.83 of a full decode. The limit is an
       absolute metric, and the metric of a noise path falls with the LLR
       scale. Payload sizes move the tuned point in the same way. An AL4
       noise-only task with A = 100 budgets 0.905 (large) and 0.911 (small)
       over 200 candidates at -4.25 dB, so a job with sizes of 40 and 100
       bits spends that on the second task of every such candidate. At the
       A = 100 crossing near -1.0 dB the large figure is 0.296 (150
       candidates), and at A = 12 and -4.25 dB it is 0.211 (200).
     - serious
     - The noise-only target holds only near the Es/N0 and payload size at
       which each profile was tuned. The specification should state that point, or
       the host should pick the values from its own SNR estimate. Not
       fixed.
     - ``test_noise_cycles_al4_at_al8_point``,
       ``test_noise_cycles_al4_large_payload`` (expected failures, 100 and
       60 candidates), ``test_noise_cycles_al4_at_al4_point``
   * - L4
     - AL1 (N = 128, shortening) and AL2 (N = 256, puncturing) candidates
       take the AL4 values in a mixed job. Noise-only candidates at their
       crossings budget 0.760 and 0.766 (large), 0.763 and 0.777 (small)
       over 400 candidates each (AL1 0.763 and 0.765 over 20,000). The ramp
       over a short code leaves the limit of the first node at 406 and 346,
       against 202 at N = 512. No correct decode was lost in 400 frames at
       each of +1.0, +2.0, +3.0, +4.0, +6.0 and +9.0 dB (AL1) and -2.0,
       -1.0, 0.0, +1.0, +3.0 and +6.0 dB (AL2).
     - serious
     - HIGH_LEVEL gives two profiles, so a search space with AL1, AL2 and
       AL4 candidates cannot give each level its own values. A profile per
       level or per N is needed, or one job per level. Not fixed.
     - ``test_noise_cycles_low_levels`` (expected failure, 100
       candidates), ``test_other_levels_keep_correct_paths``
   * - L5
     - AL16 candidates take the AL8 values under HIGH_LEVEL 8. AL16
       noise-only candidates at -10.5 dB budget 0.793 (large) and 0.815
       (small) over 400 candidates at (555, 8, 13), and 0.807 and 0.828
       over 20,000 at (560, 8, 12), where 99.6 % of them reach p_0.
     - serious
     - As L4. Not fixed.
     - ``test_noise_cycles_al16_at_high_profile`` (expected failure, 100
       candidates)
   * - L6
     - At L = 1 the ramp kills a single path whose metric would end below
       THRESHOLD. The AL8 frame of seed (5900, 320) with one RNTI stops at
       leaf 319 at (555, 8, 13) and at leaf 351 at (560, 8, 12). SC with the
       CRC checked at the end reports the sent payload, and a flat 555
       gives exactly the SC result at metric 532. The interface says that
       an L = 1 decode equals SC decoding with the CRC checked at the end.
     - minor
     - The payload is lost, never wrong. The interface now states that the
       equality holds with THRESHOLD_RAMP = 0, with THRESHOLD applied to the
       final metric. Taking the ramp as 0 at L = 1 in the core, as the gate
       is, was not done.
     - ``test_list1_ramp_equals_sc`` (expected failure),
       ``test_list1_flat_threshold_equals_sc``
   * - L7
     - CRC_GATE 127 passes validation, yet a mismatching CRC bit kills only
       at abs(lambda) = 127. With THRESHOLD 0xFFFFFF and no ramp, each of
       four AL4 noise-only candidates is reported with a random payload
       whose CRC checks, as at 128 (E2). A gate of 127 keeps a path at
       abs(lambda) 126 and kills it at 127.
     - minor
     - Rejecting values above 127 removes only the gate that can never
       kill. The interface already says that a gate other than the
       recommended one needs its own false-detection run, so no change.
     - ``test_gate_127_noise_not_detected`` (expected failure),
       ``test_gate_127_kills_only_at_127``
   * - L8
     - A descriptor with CRC_GATE 128 and HIGH_LEVEL 3 over a candidate table
       with AGG_LEVEL 3. The interface says that the lowest failing code is
       reported, which is BAD_AGG_LEVEL (0x1E), and also that the table is
       read only when the descriptor passes, which gives BAD_TERMINATION
       (0x22). Before 0x22 every descriptor code lay below every table code.
     - minor
     - Fixed in the interface text, which now says that the lowest failing
       descriptor code is reported, and the lowest table code only when the
       descriptor passes. The model and the RTL report BAD_TERMINATION with
       INFO word 7.
     - ``test_termination_outranks_table_codes``
   * - L9
     - The noise-only budget of AL8 candidates at the recommended AL8 values,
       recomputed at -7.0 dB with four RNTIs. At (555, 8, 13) it is 0.541
       (large) and 0.587 (small) over 40,000 candidates (et_index / N
       0.895), against 0.60. At the former (560, 8, 12) it was 0.606 and
       0.647 over 40,000 (E1).
     - none
     - The target held at the crossing, with a margin of 0.013 on the small
       build. L3 shows how it moves with Es/N0.
     - ``test_noise_cycles_al8_at_high_profile`` (200 candidates). The
       40,000-candidate runs were outside the make targets.
   * - L10
     - False detections of noise-only candidates with four RNTIs in a mixed
       job. AL4 candidates keep (490, 8, 12), so the count of E5 (none of
       40,000 at -4.25 dB) stands. At (555, 8, 13) none of 40,000 AL8
       candidates at -7.0 dB was detected (62.1 % reach p_0, mean kill
       probability 0.392 at the CRC bits, estimate 9.7e-5), and at
       (560, 8, 12) none of another 40,000 (77.2 %, 0.392, 1.2e-4). With
       the channel at the AL8 crossing, none of 40,000 AL4 candidates at
       (490, 8, 12) was detected (100 % reach p_0, mean kill probability
       0.363, estimate 4.4e-4).
       None of 20,000 AL16 candidates at -10.5 dB and (560, 8, 12) (99.6 %
       reach p_0, 0.385, 2.0e-4) and none of 20,000 AL1 candidates at
       +3.0 dB and (490, 8, 12) (100 %, 0.402, 1.2e-4) was detected. The
       kill probabilities at the CRC bits come from 1,000 or 2,000
       candidates of each run decoded with no threshold and a gate that
       never kills. None in 40,000 bounds a rate below 7.5e-5 (95 %), and
       none in 20,000 below 1.5e-4, under the estimates, because the
       estimate ignores the threshold, which stops most noise paths that
       pass the CRC bits. The figures are per task, and a candidate runs
       one task per payload size.
     - none
     - The rule held. The floating-point CA-SCL's L R 2^-24 of 1.9e-6 is
       too small for runs of this size to resolve.
     - ``test_mixed_job_noise_not_detected`` (150 candidates a level). The
       longer runs were outside the make targets.
   * - L11
     - Candidates on equal CCEs at different levels. An AL8 codeword at CCE
       0 of a two-symbol region, decoded in one job with AL4, AL8 and AL16
       candidates at CCE 0 and an AL8 candidate at CCE 8, two payload sizes
       each, at HIGH_LEVEL 0, 4, 8 and 16. THRESHOLD 100 with the ramp
       kills at the first node, so every task shows which values it ran.
       Every task of a candidate runs the values of the candidate's level,
       the sent payload is reported only where AL8 takes THRESHOLD_HIGH, and
       two jobs over the same candidate keep their own values. Tasks share
       a channel slot only with equal aggregation levels, so they never
       need different values.
     - none
     - The rule held. The scheduler's choice from the channel key was not
       run in RTL by this review.
     - ``test_nested_candidates_take_their_own_profile``,
       ``test_jobs_sharing_a_candidate_keep_their_profiles``
   * - L12
     - L = 1 with CRC_GATE 8 and 127 against the separate SC, 24 AL8 frames
       each from -9 to -5 dB with one to four RNTIs and no threshold.
       Detection, decisions, payload, RNTI index and et_index (the first
       CRC leaf that no listed RNTI agrees with) match. At the REP node at
       u488, whose last leaf is p_2, decision LLRs of 0, 4 and 6 against
       the expected bit stop one path at leaf 489 as SC's CRC check fails,
       while two paths take the expected bit below the gate and report the
       sent payload.
     - none
     - The rule held.
     - ``test_list1_equals_sc_then_crc``,
       ``test_list1_rep_crc_bit_below_gate``

Review of the per-ring dispatch stage
-------------------------------------

The per-ring dispatch stage (Ring priority) was reviewed after it was written
into the specification and the RTL. We worked the cases below through the
rule and the host, tracker and scheduler RTL, and ran the failing ones at the
top level on the small build and the others in the host testbench. Two faults
could be shown (R1 and R2). The last rows list the cases that held. A
descriptor read error or an illegal descriptor on one ring while the other
dispatches, an urgent encode job against a streaming normal one, interrupts
and an access in the first cycle after reset were worked through in the RTL
only, and no new test runs them.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 27 32

   * - id
     - failing case
     - severity
     - fix or reason for none
     - covering test or run
   * - R1
     - Regions 0 and 1, one AL4 candidate a job. Ring 1 posts two jobs of
       region 1 occasion 1, which take its two scheduler slots and wait for
       the occasion, then the LAST_OF_OCCASION job of region 0 occasion 0.
       Ring 0 posts two jobs of region 0 occasion 1, then the LAST_OF_OCCASION
       job of region 1 occasion 0. Each ring posts every region in occasion
       order, as Release asks. Each closing job waits in its stage for a slot
       of its own ring, those slots wait for the other region's release, and
       that release waits for the other ring's closing job. With every CCE of
       occasion 0 in the buffer, neither region is released in 60,000
       cycles, the occasion 1 stream is held off and six accepted jobs wait
       for REGION_RELEASE.FORCE. The urgent closing job thus waits behind a
       normal-ring job that waits for capacity. One shared stage had the same
       cycle.
     - serious
     - Fixed by the posting rule of Release (row OR1 below). Each ring stays
       in order, so more stages or slots could not break the cycle. Software
       posts jobs in the order of their occasions' last CCEs on the stream,
       which this case breaks, so it now waits until REGION_RELEASE.FORCE and
       then gives every job one record in ring order.
     - top ``test_top_occasion_posting_rule`` for the rule, and
       ``test_top_ring_crossed_occasions`` for this case, with FORCE written
       after a cycle limit and every record checked against the model
   * - R2
     - An urgent job is posted while a ring 1 job of the same region waits in
       its stage. For one cycle both stages present a decode job, which the
       specification allows, and the top-level assertion
       ``one_ring_on_job_bus_a`` (at most one ring's job valid) stops the
       simulation at 2,395 ns. No top-level test had both stages full, so it
       had not fired.
     - minor
     - Fixed. The assertion is removed. The scheduler checks that each port
       carries a job of its own ring.
     - top ``test_top_ring_stage_holds_release`` (stopped on the assertion
       before the fix)
   * - R3
     - A ring 1 job of region 0 occasion 0 waits in its stage, because ring
       1's slots hold two jobs of region 1 whose CCEs are not yet sent. The
       urgent LAST_OF_OCCASION job of the occasion passes it and completes.
       REGION_OCCASION stays 0 until the waiting job has decoded occasion 0,
       and every record matches the model.
     - none
     - The rule held.
     - top ``test_top_ring_stage_holds_release``
   * - R4
     - Both stages hold a decode job. ENABLE is cleared on ring 1, so BUSY
       stays set and a DESC_CONS write is ignored. Ring 0 is aborted, and its
       stage job gets JOB_ABORTED and is never dispatched while ring 1's stage
       job is kept and completes with ENABLE clear. With both stages full
       again, the engine soft reset gives both stage jobs ENGINE_RESET, and
       jobs posted afterwards run.
     - none
     - The rule held.
     - host ``stage_jobs_under_abort_and_reset``

Rows E1 to E11 and L1 to L12 under the scaled limit
---------------------------------------------------

The rule reviewed above was replaced by the limit that scales with the LLR
scale S (BASE_FACTOR, SLOPE_FACTOR, LIMIT_ENABLE in decode descriptor word 3)
with a CRC gate on the same scale (GATE_FACTOR), which runs only beside the
limit, and neither limit nor gate at L = 1. CRC_GATE, THRESHOLD_RAMP and the
per-level profile are gone, and BAD_TERMINATION is no longer raised. Each
case above was carried over to the new rule in the model, first at (13, 61)
with the hard CRC rule and then at the recommended (11, 56, 32). The new
rule's own review follows this table.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - rows
     - status under the scaled limit
     - covering model test
   * - E1, L3, L4, L5, L9
     - Open. At the recommended setting the noise-only target is missed at
       AL1, AL2 and AL4 near their crossings and for payload sizes of 100
       bits (0.66 to 0.92 of a full decode in the model), and met at AL8 and
       AL16 with A = 40.
     - ``test_noise_cycles_al4``, ``test_noise_cycles_al4_in_mixed_job``,
       ``test_noise_cycles_al8``, ``test_noise_cycles_al4_at_al8_point``,
       ``test_noise_cycles_al4_at_al4_point``,
       ``test_noise_cycles_al4_large_payload``,
       ``test_noise_cycles_low_levels`` (expected failures),
       ``test_noise_cycles_al8``, ``test_noise_cycles_al16``
   * - E2, L7, L8
     - Reopened in part by the gate (row N1). With LIMIT_ENABLE clear the
       gate is off and no descriptor value lets a CRC mismatch through. With
       the limit on, a mismatch below the gate passes at its cost. No value
       of word 3 is rejected, and the table codes are reported whatever it
       holds.
     - ``test_loosest_setting_noise_not_detected`` (both files),
       ``test_mismatch_kills_at_every_magnitude``,
       ``test_limit_fields_never_outrank_table_codes``
   * - E3, L6, L12
     - Fixed. At L = 1 neither a gate nor the limit applies, so the decode
       equals SC with the CRC checked at the end for every accepted value.
       The REP case of L12 is decoded at L = 2 at the recommended setting,
       where the gate takes p_2. With the limit off the hard rule kills that
       path.
     - ``test_list1_crc_leaf_decides_as_sc``,
       ``test_list1_frame_decides_as_sc``,
       ``test_list1_recommended_limit_equals_sc``,
       ``test_list1_equals_sc_then_crc``,
       ``test_list1_rep_crc_bit_small_lambda``,
       ``test_list2_rep_crc_bit_small_lambda``
   * - E4, E5, L10
     - Held in counts (no false detection in the model runs at the
       recommended setting). The estimate of the architecture specification
       (4.3e-5 with four RNTIs at L = 8, mean of AL4 with A = 12 to 140) is
       above the floating-point CA-SCL's 1.9e-6 by the cost of killing at
       the interleaved CRC bits, which the specification states.
     - ``test_noise_candidate_at_recommended_values``,
       ``test_noise_candidate_in_mixed_job``,
       ``test_noise_false_detections_four_rntis``,
       ``test_mixed_job_noise_not_detected``
   * - E6, E7, E11
     - Held. At or above the gate a mismatch kills, and both RNTI paths of
       the case are killed at p_9.
     - ``test_rntis_split_then_last_disagrees``,
       ``test_listed_rntis_split_in_decode``, ``test_kill_at_last_crc_bit``,
       ``test_last_crc_bit_listed_rnti_survives``,
       ``test_rep_crc_bit_kill_at_l1``,
       ``test_rep_crc_bit_wrong_list_result_checks``,
       ``test_rep_crc_leaf_at_l1``
   * - E8, L2
     - Fixed. The limit is unsigned, so a clean codeword survives every
       setting, and at N = 1,024 the recommended limit keeps it.
     - ``test_limit_at_13_61``, ``test_clean_codeword_survives_every_setting``,
       ``test_n1024_first_pass_limit``,
       ``test_n1024_clean_codeword_recommended``,
       ``test_n1024_clean_codeword_without_limit``
   * - E9, E10
     - Held. Survivors hold CRC leaves that check for a listed RNTI, and a
       mismatch on a near-saturated metric kills the path.
     - ``test_list1_against_independent_sc``,
       ``test_survivors_report_checking_payloads``,
       ``test_mismatch_near_saturated_metric``
   * - L1
     - Held in the model sweep (no correct frame lost in 4,140 from each
       crossing to 3 dB above it), and in the tests above the crossing. The
       BLER floor run of ``make bler`` was not run.
     - ``test_above_crossing_limit_keeps_path``,
       ``test_above_crossing_without_limit_keeps_path``,
       ``test_other_levels_keep_correct_paths``
   * - L11
     - Held. Every task runs the job's limit with the S of its own
       recovery, and two jobs over one candidate keep their own limits.
     - ``test_nested_candidates_take_their_own_scale``,
       ``test_jobs_sharing_a_candidate_keep_their_limits``

Review of the scaled limit and the scaled CRC gate
--------------------------------------------------

The limit that scales with S (decode descriptor word 3) and the CRC gate that
scales with S (GATE_FACTOR in word 3 [31:24], as the model has it) were
reviewed in the model against the requirements and the specifications. We
worked AL1 to AL16 with their own N and E, payload sizes from 40 to 140 bits,
N_MAX 9 and 10, stream LLR scales from 0.25 (most LLRs 0) to 64 (every LLR at
the rail), L = 1, 2, 4 and 8, and the ends of every word 3 field. Two faults
could be shown, both in the gate. Noise-only candidates use four RNTIs, L = 8
and AL4 with A = 40 at -4.25 dB unless a row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 27 32

   * - id
     - failing case
     - severity
     - fix or reason for none
     - covering test or run
   * - N1
     - Every GATE_FACTOR is accepted, and the gate can let a noise path
       through every CRC bit. With GATE_FACTOR 255 (gate about 61) and
       LIMIT_ENABLE 0, 3 of 40 and 10 of 150 noise-only candidates are
       reported detected, against 0 under the hard rule. With the limit at
       (13, 61) none of 1,500 was counted, but the estimate of N2 counting
       the gate rises from 1.2e-5 (hard rule) to 1.9e-5, 3.2e-5, 8.5e-5 and
       8.7e-4 at GATE_FACTOR 32, 64, 128 and 255, against 1.9e-6 for the
       floating-point CA-SCL. This reopens E2.
     - serious
     - Fixed in the model and the specifications. The gate is 0 while
       LIMIT_ENABLE is clear, so the detections without the limit are gone.
       The gate may spend at most one bit of the CRC, that is, the corrected
       estimate (N2) at the recommended setting may be at most twice that
       of GATE_FACTOR 0 at the same limit. With the gate on every CRC bit
       it was 3.35, 3.39 and 3.00 times at L = 8, 4 and 2, so the CRC bits
       after the last payload bit now keep the hard rule, and it is 1.10,
       1.13 and 1.25 times. The path controller still gates those bits
       until its RTL follows.
     - ``test_gate_without_limit_noise_not_detected``,
       ``test_hard_rule_same_noise_not_detected``,
       ``test_gate_stops_at_tail``, ``test_masked_bit_keeps_hard_rule``,
       ``test_tail_follows_last_payload_bit``, ``python3
       dv/bler/run_bler.py --parts false --false-frames 1000 --workers 2``
       at e84ce7b and 203578d
   * - N2
     - The false-detection estimate weighs every tail bit 1/2 and ignores
       the gate. A tail bit whose abs(lambda) is below the gate passes
       whatever the expected bit, so it should weigh 1. Over 40 noise-only
       candidates at GATE_FACTOR 255 without the limit the estimate is
       1.5e-5 while 3 are counted (0.075). The survey of ``make bler`` also
       decodes without the gate.
     - serious
     - Fixed. The survey decodes with the task's gate and, at a gated tail
       bit, follows both values at half the weight each, the flipped one
       with its gate cost, every branch meeting the limit on its own. With
       a limit that never kills and GATE_FACTOR 255 applied to the tail as
       well, the estimate over the 40 candidates is 0.28 and 3 are counted
       (0.075). The estimate is a union bound over paths and RNTIs, so it
       lies above the count. Since the tail now keeps the hard rule, the
       survey of the specified rule no longer branches.
     - ``test_estimate_counts_gate_flips``, ``test_estimate_of_hard_tail``,
       ``make bler`` (false part)
   * - N3
     - Cases that held. Shortening fills are exactly the positions left out
       of S at AL1 and AL2. At S = 63 N and factors of 255 start, step and
       limit fit 24, 14 and 25 bits for N = 32, 512 and 1,024, the gate is
       127, and a saturated absolute metric is killed against the largest
       limit. L = 1 at N = 1,024 decides the same for every word 3 value.
       No correct frame was lost to the limit at stream scales 0.25, 0.5, 4
       and 64 (AL4, AL8, AL16 and AL1, 40 to 60 frames a point, 0.75 to
       4.25 dB above each crossing). The gate lost no correct frame and added no
       wrong payload in 150 AL4 frames at -4.5 dB.
     - none
     - The rule held.
     - ``test_scale_masks_exactly_the_shortening_fills``,
       ``test_limit_and_gate_widths_at_largest_scale``,
       ``test_saturated_metric_against_largest_limit``,
       ``test_list1_ignores_word3_at_n1024``,
       ``test_limit_keeps_correct_frames_at_scale_extremes``

Not covered by this review: the BLER gap with the gate at 2,000 frames a
point, direct false-detection counts with the limit on (the rates are too
low to count in the time), the noise-only cycle figures (E1 stays open) and
the gate's interaction with normalization beyond the existing tests.

Review of the occasion rules
----------------------------

A reviewer with no part in the per-ring dispatch stage or the scaled limit
read the requirements, the plan and the Occasions and Release sections of
the interface specification. The aim was a hang, a lost record or a lost
decode under a proposed posting rule in which each ring posts its jobs in
the stream order of their occasions. Rows OR1 to OR4 and OR6 changed the
Occasions, Release, Rings and Resets sections of the interface
specification, and OR5 the CRC gate. The covering tests are named as they
are written beside the RTL change, and no result is claimed for them here.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 27 28

   * - id
     - failing case
     - severity
     - fix or reason for none
     - covering test or run
   * - OR1
     - Regions A and B on one ring, stream B0 CCE0, A0 CCE0, A0 CCE1, A1
       CCE0, B0 CCE1. Two B0 jobs take the ring's slots and wait for B0
       CCE1. That CCE sits behind A1 CCE0, which is held off until A0 is
       released, and A0's closing job waits behind the B0 jobs. Nothing
       moves until FORCE. CCEs of different regions interleave, so the
       stream gives no single order of occasions.
     - serious
     - Jobs are posted in the order of their occasions' last CCEs on the
       stream, across regions. Release states the rule and why no release
       then waits on itself, and the doorbell comment of the register
       header repeats the rule.
     - top ``test_top_occasion_posting_rule`` (four regions, interleaved
       CCEs, random orders across the rings, no FORCE),
       ``test_top_occasion_or1_stream``
   * - OR2
     - Ring 0 holds A0's closing job, ring 1 holds jobs of A0, B0, A1 and
       B1. Ring 0 is aborted while the closing job's descriptor is read, so
       A0 is never released, A1 CCE0 blocks the stream and ring 1's A1 and
       B1 jobs never get a record. A fatal stop, or a read error on the
       closing job, does the same.
     - serious
     - A ring abort or fatal stop closes the ring's part of every current
       occasion. A read error on a closing job is recovered by FORCE, and
       the specification says what software reads to know it. The couplings
       that remain (a ring of the mask left disabled, or with a full
       completion ring) are stated.
     - top ``test_top_occasion_abort_closing_ring``
   * - OR3
     - The urgent ring posts A0's closing job while the normal ring's A0 job
       of 16 candidates is not yet accepted (its completion ring is full, or
       its descriptor read is slow). A0 is released when the urgent job
       resolves, and the normal job, accepted later, ends STALE_OCCASION
       with none of its CCEs decoded. One flag per occasion cannot serve two
       rings.
     - serious
     - Each region has a ring mask (REGION_RINGS). Every ring of the mask
       closes its part with its own LAST_OF_OCCASION job, which may carry no
       candidate, and the release waits for all of them and for every
       accepted job of the occasion. A job on a ring outside the mask ends
       BAD_RING.
     - top ``test_top_occasion_split_full_cpl``,
       ``test_top_occasion_empty_closing_job`` (on each ring)
   * - OR4
     - Region counter 37, next demapper tag 6 (occasion 38). The engine soft
       reset zeroes the counters, so tag 6 reads as newer and is held off,
       and a job for occasion 38 waits for a counter that never moves. The
       stream hangs after a reset under traffic.
     - serious
     - Counters and ring masks stay out of the engine reset, and every
       region advances by one at the reset, as its valid bits are lost.
       Late CCEs of the lost occasion are stale, and jobs naming it end
       STALE_OCCASION.
     - top ``test_top_occasion_engine_reset`` (reset mid-occasion at a
       counter above 15, then the next occasion decodes with the tags the
       demapper sends)
   * - OR5
     - The criterion that the gate costs no false detection against gate 0
       cannot be met by any gate in the CRC tail. Each tail bit passed
       through the gate doubles its path's weight, and the recorded estimate
       rose from 1.2e-5 to 1.9e-5 with GATE_FACTOR 32. The estimate also
       misses gated tail flips (row N2).
     - serious
     - The gate may spend at most one CRC bit, that is its corrected
       estimate is at most twice that of gate 0 at the same limit, per list
       size. Otherwise the gate is kept out of the tail and the BLER gap is
       measured again. The price of killing at the interleaved CRC bits
       (2^(24-t) at L = 8) is given per list size.
     - the corrected false-detection estimate at the recommended setting and
       at GATE_FACTOR 0, L = 8, 4 and 2, and the gap part of ``make bler``
   * - OR6
     - Not worked through. Nothing refused two regions that overlap in the
       buffer, so a B0 job could dispatch on A0's valid slots and decode A's
       LLRs.
     - to check
     - Of two overlapping regions the higher-numbered one is refused
       (REGION_RINGS.OVERLAP). Jobs naming it end BAD_REGION and its CCEs
       are discarded as malformed.
     - top ``test_top_region_overlap``

Review of the occasion release specification
--------------------------------------------

The specification written for rows OR1 to OR6 (REGION_RINGS, closing jobs
per ring, abort closing, the engine reset advance and the posting order) was
reviewed before its RTL by a reviewer with no part in it, from the
requirements and the changed interface specification. Every case was worked
by hand. Seven faults could be shown, and each fix below is now in the
interface specification.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 27 28

   * - id
     - failing case
     - severity
     - fix or reason for none
     - covering test or run
   * - RV1
     - Region A with both rings in its mask. Ring 0's closing job of A5
       has one candidate, and its table read gets an error response, so it
       ends TABLE_READ_ERROR and never reaches the scheduler. The text named
       only a descriptor read error as leaving a ring's part open, so
       software waits for a release that never comes, and A6 CCE0 stalls
       the stream for both rings. Whether the watchdog times a closing job
       that waits for a newer occasion was not stated either.
     - serious
     - A closing job closes its ring's part when it resolves in the
       scheduler while its occasion is current, whatever its status, and
       one whose tasks end early waits in its slot until its occasion is
       current. A closing job that never reaches the scheduler (validation
       error, TABLE_READ_ERROR, DESC_READ_ERROR) closes nothing, and
       software recovers with FORCE, as Release states. The watchdog times
       a job only while it holds tasks queued or running.
     - top ``test_top_occasion_closing_job_errors``
   * - RV2
     - Ring 1 has closed A5. Ring 0 posts its empty closing job of A5 and
       then an A5 job with four candidates. The closing job resolves at
       once and A5 is released before the second job is accepted, so that
       job ends STALE_OCCASION with its CCEs never decoded. Both orders
       obeyed the posting rule.
     - serious
     - A ring posts its closing job after its other jobs of the occasion. A
       job posted after it counts only if accepted before the release, and
       otherwise ends STALE_OCCASION.
     - top ``test_top_occasion_job_after_closing_job``
   * - RV3
     - Region 1 (slots 16 to 31) has a validated job waiting. Software
       writes the idle region 0 to slots 16 to 23, which the old rule
       allowed. Region 1 turns refused, but its waiting job is dispatched
       on region 0's CCE in slot 16 and can report a payload from the wrong
       CORESET.
     - serious
     - A task of a region whose OVERLAP reads 1 is never dispatched, and
       its candidates read WITHDRAWN at the release. A write that makes two
       regions overlap changes both, so software makes it only while no job
       names either region.
     - top ``test_top_region_overlap_under_traffic``
   * - RV4
     - The counter is 255 and jobs name occasion 0, the next one. The
       8-bit compare of a job's occasion with the counter had no window, so
       a reading as plain numbers ends these jobs STALE_OCCASION once every
       256 occasions.
     - serious
     - The compare is modulo 256: 0 current, 1 to 127 newer, 128 to 255
       older.
     - top ``test_top_occasion_counter_wrap``
   * - RV5
     - The demapper skips A5. Its empty closing job has no last CCE to be
       ordered by, and placed just ahead of A6's jobs it waits behind B3's
       jobs, whose last CCE is held off behind A6 CCE0. The argument also
       assumed that a region's occasions reach the stream in order.
     - minor
     - The premises of the argument are stated, and a skipped occasion is
       placed at the first CCE of the region's next occasion.
     - top ``test_top_occasion_skipped_by_demapper``
   * - RV6
     - Software reads REGION_OCCASION 7 and writes FORCE, while A7 is
       released normally one cycle before the write is taken. The FORCE
       releases A8, whose valid CCEs are cleared and whose candidates read
       WITHDRAWN.
     - minor
     - REGION_RELEASE carries OCCASION [15:8], and FORCE acts only when it
       equals the counter both before and after the edge that takes the
       write. Its release edge is the one after that edge.
     - top ``test_top_force_race``, and the first-beat hold-off in
       ``test_top_stream_holdoff_*``
   * - RV7
     - The recovery for a ring left disabled clears its RING_MASK bit while
       the other ring's jobs name the region, which the rule for region
       writes forbade.
     - minor
     - A RING_MASK bit may be cleared while jobs name the region and takes
       effect for the release from the next cycle. A bit is set only while
       no job names the region.
     - top ``test_top_ring_mask_recovery``, ``test_top_release_ring_mask_edge``

Review of the CRC gate kept out of the tail
-------------------------------------------

The corrected false-detection estimate put the gate on every CRC bit at 3.0
to 3.4 times the estimate of GATE_FACTOR 0, so the gate was kept out of the
CRC bits after the last payload bit. That rule was reviewed before its RTL
by a reviewer with no part in it, from the requirements, the changed
specifications and the model. The tail was checked against the TS 38.212
input interleaver for every K from 36 to 164 (p_3 to p_23 for A up to 98,
p_7 to p_23 above), over 1,924 plans of n_max 9 and 10, and the estimate's
figures against the code.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 27 28

   * - id
     - failing case
     - severity
     - fix or reason for none
     - covering test or run
   * - G1
     - The recommended word 3 (11, 56, 32) was chosen while the gate acted
       on the tail. With the tail on the hard rule it loses 5.25 % of frames
       against 3.50 % at the first AL4 point, so the text that called it the
       setting that holds the BLER no longer held.
     - serious
     - The interface specification called the values provisional. A second
       attempt with looser limits lost the same frames, so the gap stays a
       listed miss. The values are no longer provisional, because the
       decoder is within 0.14 dB of a floating-point decoder with the same
       hard CRC rule at every level (Review of a forked tail, FT2).
     - ``make bler`` gap part at 203578d and at f9f4b17, and the sweep of
       three looser limits (microarchitecture specification)
   * - G2
     - No directed test set a mismatch below the gate on both sides of the
       tail boundary, so the path controller, which still gated the tail,
       passed every gate test.
     - serious
     - The path controller counts payload passes against A and forces the
       gate to 0 once all are decided, which equals the tail by
       construction.
     - path manager ``crc_gate_tail`` and core ``test_crc_gate_tail`` (A =
       12, 98, 99 and 140), both failing on the old path controller
   * - G3
     - A sentence of this document still said that word 3 lists GATE_FACTOR
       as reserved.
     - minor
     - Removed.
     - none (text)

Review of a forked tail
-----------------------

With the hard tail the BLER gap was missed, and a rule was proposed in which
the CRC bits after the last payload bit become fork passes, a fork that
contradicts its path's expected bit is kept as a failed list member that is
never reported, and the task ends when no clean path remains. One reviewer
who had no part in it read the requirements and the interface and
microarchitecture specifications and worked the cases below by hand. The
rule was rejected, and no RNTI-scrambled CRC bit is flipped, forked or gated
(CRC and selection).

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 27 28

   * - id
     - failing case
     - severity
     - fix or reason for none
     - covering test or run
   * - FT1
     - L = 8, A = 40, noise only. The limit and p_2 leave one path before
       the last payload bit, so the tail starts with two. p_3 and p_4 offer
       4 and 8 forks, all kept, and each clean path keeps its matching fork,
       so two clean paths of eight remain after two bits. A limit kill
       inside the tail refills the list the same way, and the
       false-detection figure ends four times that of the hard tail.
     - serious
     - None needed, since the rule was rejected. A later tail rule must keep
       at most as many forks as it had parents, so the list never grows in
       the tail.
     - none (rule not built)
   * - FT2
     - Listed RNTI a, and a good DCI for b = a XOR 0x8000 on the channel.
       RNTI bit 15 scrambles p_8. The transmitted path fails at p_8, its
       other fork takes a's bit, stays clean through p_9 to p_23, where a
       and b agree, and wins, so b's payload is reported under a. Rescuing
       a frame at p_8 and reporting a neighbour's DCI are one event with
       the roles swapped.
     - serious
     - No scrambled CRC bit is flipped, forked or gated. The BLER target
       stays measured against the floating-point CA-SCL and is a listed miss
       (0.32 to 0.55 dB at AL2 to AL16). A second gap, against a
       floating-point decoder with the product's hard CRC rule, measures the
       arithmetic's own loss and is at most 0.14 dB with no floor. The
       CA-SCL reported a one-bit neighbour's DCI as a's in up to 85 of 3,200
       frames at a level, the product in none.
     - ``make bler`` gap, floor and neighbour parts (f9f4b17, d02ff43), top
       ``test_top_rnti_neighbours_one`` and ``_four`` on both builds

Review of the abort's closing of occasions
------------------------------------------

Building the occasion release showed that a region whose RING_MASK holds
only an aborted ring was released every few cycles for as long as ABORT read
1, because each release carried the ring's closed part into the next
occasion, so its counter ran far ahead of the demapper's tags. The changed
rule (the carry only beside a ring that is not aborting) was reviewed before
its RTL by a reviewer with no part in it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 27 28

   * - id
     - failing case
     - severity
     - fix or reason for none
     - covering test or run
   * - AB1
     - Region on both rings. The urgent ring posts an empty closing job for
       each of occasions 5 to 21 and the normal ring aborts at 5 with its
       completion ring full. Each release carries the normal ring's closed
       part to the next occasion and each empty job resolves at once, so the
       counter reaches 21 while the stream is at tag 6, which then reads as
       newer and is held off.
     - serious
     - An abort closes the ring's part of the occasions current when it
       starts and of no later one. A later occasion waits for the ring's
       closing job after re-enable, or for FORCE.
     - scheduler unit test ``abort_closes_ring`` (one release for an abort
       that outlasts it), model tests of the abort, top
       ``test_top_occasion_abort_closing_ring`` against the model, and the
       assertion ``abort_release_once_a``
   * - AB2
     - An engine soft reset during the abort advanced the region and the
       abort then closed the new occasion again, two steps for one abort.
     - minor
     - The abort start is one event, taken on the block reset, and an abort
       that starts while the engine soft reset runs closes nothing.
     - assertion ``abort_release_once_a`` in ``gsk_sched_release``; no test
       starts an abort during the engine reset
   * - AB3
     - An abort that starts in the cycle of a release left it open which
       occasion's part it closes.
     - minor
     - It closes the part of the occasion current after that step.
     - top ``test_top_release_abort_edge``
   * - AB4
     - A release in the cycle in which ABORT clears left the carry open.
     - minor
     - No carry is left (AB1).
     - none
   * - AB5
     - A failed record write during the ring's own abort counted as a new
       start and released a single-ring region a second time.
     - minor
     - The abort level stays high through it, so no new start is seen.
     - none
   * - AB6
     - Abort and re-enable still said the part is closed while ABORT reads 1.
     - minor
     - Ring priority, Abort and re-enable and Fatal stop now say when the
       abort starts.
     - none (text)

Review of the first-beat hold-off
---------------------------------

The ingest now decides the hold-off of a CCE before it takes the CCE's first
beat (LLR ingest in the microarchitecture note). The rule itself did not
change, so the structure was built first and reviewed afterwards, from the
requirements and the specifications only, by a reviewer who had no part in
it. Two faults that it found in the region rules (R1, R2) led to a change of
the specification, which a second reviewer with no part in it read before any
RTL for it was written (rows S1 to S9 below).

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 27 28

   * - id
     - failing case
     - severity
     - fix or reason for none
     - covering test or run
   * - R1
     - A region illegal for another reason than an overlap or CCE_COUNT 0
       (past the buffer end, a bad DURATION) had its CCEs sorted by tag. A
       newer one was held for ever, because jobs naming the region end
       BAD_REGION and close nothing, and a region past the buffer end could
       name another region's slot.
     - serious
     - Every CCE of an illegal region is malformed whatever its tag. The
       host registers the full legality of each region, and the ingest gives
       an illegal region an empty slot range, one cycle after OVERLAP
       follows the write (Occasions).
     - top ``test_top_region_past_end``, ``test_top_region_bad_duration``
       and ``test_top_region_beyond_end``, ingest
       ``illegal_region_any_tag``, ``past_end_region_malformed`` and
       ``legal_flag_from_its_cycle``, model
       ``test_cces_of_an_illegal_region_are_malformed_whatever_their_tag``
   * - R2
     - Region 0 with valid slots 0 to 7 and no job is moved to slot 64, and
       region 1 is set to slots 0 to 7. Region 1's job dispatches at once on
       region 0's LLRs.
     - serious
     - Software releases the region with FORCE before it changes BASE_SLOT,
       CCE_COUNT or REGION_MAP. A hardware clear on the write was specified
       first and withdrawn after review (S1, S2, S4, S5).
     - top ``test_top_region_moved`` and
       ``test_top_region_refused_after_valid`` (FORCE before the move), model
       ``test_moved_region_keeps_its_slots_until_its_release``
   * - R3
     - The stated rate of one beat a cycle ignored the buffer's one port,
       which rate recovery's reads and scrub corrections share.
     - minor
     - The specification says that ``tready`` can drop while they use it.
     - none: the rate under contention is not measured
   * - R4
     - After a region write with a slot valid, the look-up of every first
       beat lasts until the buffer is empty, which steady traffic of other
       regions can put off indefinitely.
     - minor
     - The port was registered later and every first beat is now decided
       in one cycle at the head of the slice, so the look-up mode is gone
       (Review of the registered stream port).
     - ingest ``current_cces_full_rate``, top
       ``test_top_ingest_region_write_full_rate``
   * - R5
     - The overview, row RV6 and the test plan still described the beats taken
       early.
     - minor
     - Updated.
     - none (text)
   * - R6
     - No register shows why the stream is held or which tuser waits.
     - minor
     - STATUS.STREAM_HOLD and the held beat's REGION, CCE and OCCASION,
       added with the registered port (IP8).
     - ingest ``hold_off_from_first_beat``
   * - A1
     - A take that raises a region's mark in the cycle that the mark is
       cleared left the order open.
     - to check
     - The mark is the largest index taken with a current tag since the
       last clear, and a take in the cycle of a clear by an empty buffer
       raises it after the clear. A region's release clears it last.
     - top ``test_top_region_repeat_out_of_order`` (CCEs 5, 2, 4 and 5 again)
   * - A2
     - A copy of a CCE right behind it could pass the look-up before the
       first copy's valid bit is set.
     - to check
     - The look-up waits until no beat of an earlier CCE is ahead of the
       valid-bit update.
     - top ``test_top_region_repeat_back_to_back``
   * - A3
     - A CCE whose last beat is taken in the cycle of its region's release
       left open whether it is valid for the next occasion.
     - to check
     - The commit checks that the tag still matches the counter, so it sets
       no valid bit.
     - none: no test places the last beat in the release cycle
   * - A4
     - The interface and the microarchitecture note stated different
       conditions for the slow look-up.
     - minor
     - The interface now states the note's conditions.
     - none (text)
   * - S1
     - With the hardware clear, a move of a region that still had valid
       CCEs of its current occasion left its jobs waiting for ever, and its
       next CCE held the stream until FORCE.
     - serious
     - The hardware clear was withdrawn in favour of the software rule (R2).
     - none: the rule is not in the design
   * - S2
     - With the hardware clear, rewriting REGION_SLOTS with the same values
       cleared the CCEs that a waiting job needed.
     - serious
     - As S1.
     - none: the rule is not in the design
   * - S3
     - Nothing said whether a malformed CCE writes buffer words, so a CCE
       malformed by its index could overwrite another region's valid slot.
     - serious
     - The ingest writes only current, in-range CCEs of legal regions into
       slots that are not valid, and the specification now says so.
     - assertion ``write_to_free_slot_a`` in every test,
       ``test_top_stream_overlap_*``
   * - S4
     - With the hardware clear, a CCE inside the ingest at the write set its
       valid bit after the clear.
     - minor
     - As S1.
     - none: the rule is not in the design
   * - S5
     - With the hardware clear, "its slots" could be read as the range after
       the write and clear another region's CCEs.
     - minor
     - As S1.
     - none: the rule is not in the design
   * - S6
     - A release of a refused region could be read as clearing the slots of
       the region that refused it.
     - minor
     - A release clears the slots that the region's own CCEs set.
     - none (text, as built)
   * - S7
     - A REGION_MAP change with valid CCEs and a recovered channel slot left
       the record of a later job open.
     - minor
     - The software rule of R2 covers REGION_MAP.
     - none
   * - S8
     - A task of a region made illegal by a REGION_MAP write is dispatched,
       because only OVERLAP is checked at dispatch.
     - minor
     - The software rule of R2 forbids the write while a job names the
       region.
     - none
   * - S9
     - The microarchitecture note still named only overlapping regions and
       indices out of range as malformed.
     - minor
     - The note describes the ingest as built, with the legality flag of
       R1.
     - none (text)

Review of the discarded descriptor read
---------------------------------------

Software that clears ENABLE, moves DESC_CONS and sets ENABLE again while a
descriptor read is outstanding had the old entry accepted under the new
index, and the entry it moved to was never run. The specification now
discards such a read (Rings, Normal operation). The change was written first
and read, from the requirements and the specification only, by a reviewer
who had no part in it, before its RTL was written. Every row below was fixed
in the specification before the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 27 28

   * - id
     - failing case
     - severity
     - fix or reason for none
     - covering test or run
   * - F1
     - The read is requested while all read IDs are busy or ``arready`` is
       low, ENABLE is cleared, DESC_CONS moved and ENABLE set before the
       address handshake. Counted from the handshake, ENABLE read 1 all the
       time, so the old entry was accepted under the new index again.
     - serious
     - A read is issued when the descriptor reader requests it from the DMA
       engine, and is outstanding from then. An issued read is never
       withdrawn, so it still completes on ``m_axi`` and is discarded.
     - top ``test_top_fetch_cons_moved_address_held``,
       ``test_top_fetch_base_moved_address_held``, host
       ``discard_on_enable_toggle``
   * - F2
     - The row of Where requests meet on ENABLE = 0 and a last beat in the
       same cycle accepted a descriptor whose ENABLE had been cleared and set
       again earlier in its read.
     - minor
     - A second row covers ENABLE cleared while a read is outstanding. The
       row of the last beat leaves the outcome free for a write within three
       cycles of the last beat on ``m_axi``, because the block sees the beat
       some cycles after the port. That window was set when the first
       top-level test of the cycle found the descriptor discarded.
     - top ``test_top_fetch_disable_on_last_beat`` (a sweep of the write
       from 6 cycles before to 6 after the last beat),
       ``test_top_fetch_reenable_reads_twice``, host
       ``enable_clear_at_last_beat``
   * - F3
     - The new text let software move DESC_CONS while ENABLE is clear, but
       the register takes the write only while BUSY is clear too.
     - minor
     - The text says DESC_CONS moves once BUSY reads 0 as well.
     - top ``test_top_fetch_cons_moved_reenabled``
   * - F4
     - After an abort of a ring with no accepted job, or a fatal stop, with
       a read outstanding, the text did not say whether the next read may go
       out before the old one ends.
     - minor
     - The discard and the wait hold for every way ENABLE clears.
     - host ``discard_on_fatal_stop`` and the abort case of
       ``discarded_read_error_logs_nothing``
   * - F5
     - Whether the other ring may be read while a discarded read is
       outstanding was open, so two designs would differ at ``m_axi``.
     - to check
     - The descriptor reader stays with a discarded read to its last beat,
       so neither ring is read meanwhile.
     - top ``test_top_fetch_pending``
   * - F6
     - An error response on a discarded read was not covered. Software could
       see a DESC_READ_ERROR entry for a read it had withdrawn.
     - minor
     - A discarded read writes no record and logs nothing, whatever its
       responses.
     - top ``test_top_fetch_discarded_read_error``, host
       ``discarded_read_error_logs_nothing``
   * - F7
     - Nothing showed a discarded read that was still outstanding, so
       software could move DESC_BASE and unmap the old ring while the block
       still read it.
     - to check
     - RING_STATUS.FETCH_PENDING reads 1 while a read of the ring is
       outstanding, and software keeps the old entries readable until it
       reads 0.
     - top ``test_top_fetch_pending``, host ``fetch_pending_follows_read``

Review of a CRC gate at the weakest tail bit
--------------------------------------------

The floor of the recommended setting comes from the hard kill of the
transmitted path at the least reliable CRC bit of the tail (p_8 at leaf 240
of 256 at AL2, leaf 496 of 512 at AL4 and AL8). We proposed that this one
bit take the gate as the bits before the tail do. Here the weakest tail bit
is the tail bit whose position comes first in the reliability sequence
restricted to N, which the planner would mark in the plan. A reviewer who had
no part in the proposal read it with the requirements and the
specifications, and checked its claims in the model. The proposal was not
adopted, because of T1 and T10, and no RTL was written for it. The model
study itself (a default-off option of the decoder model and its script) was
not kept in the tree.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 27 28

   * - id
     - failing case
     - severity
     - fix or reason for none
     - covering test or run
   * - T1
     - AL1, A = 40 (N = 128, weakest tail bit p_13 in a REP node), one
       RNTI, 1,000 noise-only candidates: the false-detection estimate is
       2.46 times that of GATE_FACTOR 0 at L = 2 and 1.94 at L = 4, above
       the factor of 2 that the architecture allows. The study had run AL4
       only, where the highest cell was 1.93 (L = 2, A = 140).
     - serious
     - Not adopted. A halved gate at that bit gave 2.05 at AL1, L = 2.
     - model study of the proposal, AL1 and AL4 false-detection cells
   * - T2
     - The proposal bounded the tail gate alone by 2, but the limit is on
       the whole gate against gate 0, and the gate before the tail already
       costs up to 1.65 at AL1, so the bound allowed 3.3.
     - serious (text)
     - Not adopted. Only the measured ratio of the whole gate counts.
     - as T1
   * - T3
     - Two gated tail bits with one flip a path let a noise path pass both
       bits with chance 3/4, so the tail alone can reach a factor of 3.
     - minor
     - Not adopted.
     - as T1
   * - T4
     - The second gate register was to be loaded from the product before
       the zeroing at L = 1 and with the limit off, and before the clamp at
       127, so L = 1 would not have been SC.
     - minor
     - Not adopted. A later proposal loads it from the gate value.
     - none
   * - T5
     - The planner's second walk takes up to 8 groups of 16 over the
       sequence restricted to N (15 over the whole table), against the 5 the
       proposal gave. The target code needs one.
     - minor
     - Not adopted.
     - scan of all 1,178 decode codes in the model
   * - T6
     - The termination index of a task can stay at the same leaf or land
       on a rate-0 leaf, and result values change, against the proposal's
       claim that the records do not change.
     - minor (text)
     - Not adopted.
     - none
   * - T7
     - Bit 17 of word 3 is set as a reserved bit by
       ``test_top_limit_word3_ends`` and by the host tests of word 3, which
       would turn the gate on.
     - minor
     - Not adopted.
     - none
   * - T8
     - With the tail gate, wrong paths of a signal frame have one CRC bit
       fewer to match, and the floor part does not count wrong payloads on
       their own.
     - to check
     - Not adopted.
     - none
   * - T9
     - The four-RNTI check of the study multiplied each branch by its RNTI
       count, so it could not fail.
     - minor
     - Not presented as a check.
     - none
   * - T10
     - AL4 at -3.25 dB, the first 5,000 frames: the recommended setting
       loses 19, the gate at the weakest bit 8, while the floating-point
       decoder 0.3 dB lower loses 6 in 10,000. Seven of the 18 frames killed
       at p_8 have the transmitted path's abs(lambda) at 9 to 21, at or
       above the gate, so no gate within the factor of 2 recovers them.
     - serious
     - Not adopted. The floor stays a listed finding (known issues).
     - model study of the proposal, AL4 floor sample

Review of the error-log entries of read errors
----------------------------------------------

The error log had no entry for a descriptor or candidate-table read that
ended in an error response, although the log table listed read errors. The
specification now says what each entry holds and when it is made (Error
log). The change was written first and read, from the requirements and the
specification only, by a reviewer who had no part in it, before its RTL was
written. Every row below was fixed in the specification before the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 27 28

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - EL1
     - A DESC_READ_ERROR job behind a waiting decode job is aborted, so its
       record reads JOB_ABORTED. One design logs the read error at
       acceptance, another logs nothing. The same split follows
       ENGINE_RESET.START or a fatal stop.
     - serious
     - The entry is made when the block sees the read's last beat and stays
       whatever status the record gets later.
     - host ``read_error_against_withdrawal``, top
       ``test_top_errlog_table_error_withdrawn``
   * - EL2
     - A table read is held, ABORT is written, and its later beats get
       SLVERR. Nothing said whether that logs TABLE_READ_ERROR, nor the
       same for a payload read drained after an abort.
     - serious
     - A table or payload read whose ring aborts or stops, or that meets an
       engine soft reset, by its last beat logs nothing.
     - host ``read_error_against_withdrawal``, top
       ``test_top_errlog_payload_error_withdrawn``,
       ``test_top_errlog_table_error_withdrawn``
   * - EL3
     - With COUNT 8, ERRLOG_POP and a read error in one cycle, the drop rule
       loses the event and the hold rule logs it. Two events with COUNT 7
       and a pop end either at COUNT 8 or with OVERFLOW.
     - serious
     - The log takes one event a cycle, the waiting one of the lowest
       SOURCE. The event taken when the log is full is dropped and sets
       OVERFLOW. The hold sentence is gone.
     - top ``test_top_errlog_full``, ``test_top_errlog_pop_meets_event``
   * - EL4
     - JOB_WRITE_ERROR, DESC_READ_ERROR and a MALFORMED_CCE in one cycle
       could be logged in three orders.
     - minor
     - By SOURCE each cycle, and within the host the JOB_WRITE_ERROR first.
     - host ``read_and_record_errors_meet``, top
       ``test_top_errlog_order_by_source`` (the CCE entry's place is
       recorded, not checked)
   * - EL5
     - A descriptor's last beat two cycles before the B response that stops
       its ring had no stated outcome.
     - minor
     - A row in Where requests meet: within 4 cycles the read may be
       discarded or accepted, and an accepted job is withdrawn without a
       record.
     - top ``test_top_errlog_desc_fatal_on_last_beat``
   * - EL6
     - "In one cycle" named an internal cycle that cannot be seen at the
       ports.
     - to check
     - The order is free within 4 cycles on ``m_axi`` and follows the
       responses further apart.
     - top ``test_top_errlog_meets_write_error``, host
       ``read_and_record_errors_meet``
   * - EL7
     - The SOURCE of 0x28 and 0x29 was not stated.
     - minor
     - The log table and the new list give SOURCE 0 for descriptor and
       table read errors and 4 for payload read errors.
     - top ``test_top_errlog_desc_read_error``,
       ``test_top_errlog_table_read_error``,
       ``test_top_errlog_payload_read_error``
   * - EL8
     - The INFO of JOB_WRITE_ERROR, "completion-ring index", could be read
       as CPL_PROD or as its entry number once CPL_PROD passes the ring's
       size.
     - minor
     - INFO holds the value of CPL_PROD, which the failed write does not
       advance.
     - top ``test_top_errlog_meets_write_error``
   * - EL9
     - A table read split at a 4 KiB boundary with an error in its first
       burst could be logged at either burst.
     - minor
     - One entry, at the last beat of the whole read.
     - top ``test_top_errlog_table_read_error``
   * - EL10
     - A payload read's last beat with SLVERR at the start of an engine
       soft reset could be logged or lost.
     - minor
     - A row in Where requests meet: within 4 cycles of ENGINE_RESET.START
       either, earlier logged, later not.
     - top ``test_top_errlog_payload_error_withdrawn``
   * - EL11
     - ERRLOG_POP on an empty log in the cycle a read error arrives left
       COUNT at 1 or 0.
     - minor
     - A pop acts on the entries held at the start of its cycle and is
       ignored on an empty log.
     - top ``test_top_errlog_pop_meets_event``

Three contradictions outside the change were fixed with it: the
one-record rule against the fatal stop (Normal operation), the INFO and SEQ
of JOB_WRITE_ERROR in Fatal stop against the log table, and ENABLE cleared
"at the end of" a fatal stop in the register map.

Review of the registered stream port
------------------------------------

The stream port gained a two-beat register slice, so that ``tready`` leaves
from a flop, and the hold-off moved to the first beat at the head of the
slice (LLR stream, Hold-off at the port). A held CCE now has its first one
or two beats in the slice. The specification was changed first and read by
a reviewer who had no part in it, and the RTL was written after the fixes
below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 27 28

   * - id
     - failing case
     - severity
     - fix or reason for none
     - covering test or run
   * - IP1
     - The rest of a CCE cut by the engine soft reset reached the fresh
       ingest as a first beat. With an older tag that the advance made
       newer, it was held and stopped the stream for every region.
     - serious
     - The slice counts tlast itself and marks first beats. A beat that the
       ingest takes as first while the slice marks it as later starts a
       CCE malformed by its count, never held and writing nothing. The
       demapper must be reset with the block.
     - ingest ``cut_cce_after_engine_reset``, top
       ``test_top_engine_reset_mid_cce`` and ``test_top_ingest_rst_slice``
   * - IP2
     - A scrub write-back pending behind stream writes could land on a
       word that the stream had written since.
     - serious
     - The buffer already drops a write-back when a stream write to its
       word is served after the scrub read. Where requests meet now says
       so.
     - ingest ``scrub_races_stream_writes``, top
       ``test_top_scrub_writeback_meets_stream``
   * - IP3
     - An older CCE that is also malformed by its count or tkeep could be
       counted as stale or as malformed.
     - to check
     - Malformed outranks stale for every reason, as built.
     - ingest ``cut_cce_after_engine_reset``, top
       ``test_top_ingest_malformed_first_beat``
   * - IP4
     - The test plan still forbade the beats that the slice takes.
     - minor
     - The rows of the hold-off tests and of ``test_top_force_race`` allow
       exactly the first two beats.
     - top ``test_top_stream_holdoff_*``, ``test_top_force_race``,
       ``test_top_ingest_hold_newer``, ``test_top_ingest_hold_valid_slot``
       and ``test_top_ingest_hold_second_late``
   * - IP5
     - The register header lacked the new fields and reset value.
     - minor
     - Added.
     - top ``test_top_ingest_rst_slice`` (STATUS after ``rst_ni``)
   * - IP6
     - "tready is low only while the slice is full" contradicted the
       resets, when the slice may be empty.
     - minor
     - Reworded.
     - top ``test_top_engine_reset_mid_cce`` and
       ``test_top_ingest_rst_slice``
   * - IP7
     - The status example assumed the first beat at the head in the cycle
       after its transfer.
     - minor
     - The example counts from the first cycle in which the beat is at the
       head and held.
     - top ``test_top_stream_hold_status``
   * - IP8
     - STREAM_HOLD and HOLD_REGION did not say which CCE or tag waits.
     - minor
     - HOLD_CCE and HOLD_OCCASION added.
     - ingest ``hold_off_from_first_beat``, top
       ``test_top_stream_hold_status``

Review of the registered port outputs
-------------------------------------

The AXI4-Lite readies were decoded from the valids in the cycle of the take,
so an input of ``gsk_top`` reached an output within a cycle. The
specification now says that every output is driven by a flop or a constant
through wiring only, and gives the rules of the registered readies (Ports).
The change was written first and read, from the requirements and the
specification only, by a reviewer who had no part in it, before its RTL was
written.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 27 28

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - PR1
     - CCE 1 of the current occasion follows CCE 0 back to back, and a CCE
       of a newer occasion follows CCE 1. The LLR stream text takes the
       first beat of CCE 1 in the cycle it is offered and holds the newer
       one, which a ``tready`` fixed at the edge before cannot both do.
     - serious
     - The rule is kept for ``tready``. The registered stream port
       (Review of the registered stream port) lands with this change and
       rewrites the LLR stream text, so the two no longer conflict.
     - ``make elab``, both builds
   * - PR2
     - In the cycle after ``rst_ni`` rises nothing waits and BVALID and
       RVALID are low, so the ready rules called for high readies, while
       the reset table kept them low up to the first edge.
     - minor
     - The rules hold from the first rising edge after ``rst_ni`` rises,
       and every ready is low before it.
     - host ``first_cycle_after_reset``, top
       ``test_top_first_cycle_access``
   * - PR3
     - The fixed AXI fields (SIZE, BURST, LOCK) are constants, which the
       rule as written forbade.
     - minor
     - Outputs may be driven by a flop or a constant.
     - ``make elab``, both builds
   * - PR4
     - An AW is taken alone, ``rst_ni`` falls and rises, and a master that
       was not reset offers the W. It would pair with the next write's
       address, and every later write would be one behind.
     - minor
     - The master must be reset with the block, and a write with one of
       its two handshakes done when ``rst_ni`` falls is lost without a
       response.
     - host ``write_half_lost_in_reset``

Review of the FORCE release timing
----------------------------------

A FORCE released its region one edge later than the interface specification
said, because the region registers register the occasion compare on the edge
that takes the write and the counter steps on the next edge
(``test_top_port_cce_meets_force``). The RTL was kept, and the specification
now defines the edge and the cycle of a release once and gives a FORCE's edge
as the one after its write. The change was read against the requirements, the
specification and the RTL of the region, occasion, release, ingest and
AXI4-Lite logic by a reviewer who had no part in it. We found no case in which
a FORCE releases the next occasion, and no CCE that is lost other than as the
specification states. Software that follows Posting order and Abort and
re-enable is not affected, because its next write is taken on the edge after
the FORCE's release at the earliest. Each row names the test in the suite that now
checks it, and one row stays open.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 27 28

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - FR1
     - ``test_top_port_cce_meets_force``, the only test of the FORCE edge,
       still counts the CCE stale when its last beat enters after the write
       edge w, and it is a strict expected failure on both builds. It stays
       green while nothing checks the stated edge, and its test plan row and
       results say the same.
     - serious
     - The CCE is stale exactly when its last beat enters after the cycle
       that ends with edge w + 1, offsets -1 to +2 are required, each round
       reads REGION_OCCASION on w, w + 1 or w + 2, and the expected-failure
       marks go. The test plan row and results follow.
     - top ``test_top_port_cce_meets_force``, which passes on both builds
       with the new edge
   * - FR2
     - The FORCE edge was given in Release, in Outcomes outside normal
       posting and in the CCE row of Where requests meet, and the advanced
       value of REGION_OCCASION was restated for the FORCE and the engine
       soft reset. "Otherwise the write is ignored" read as the alternative
       to the merge.
     - minor
     - The edge is given once, in Outcomes outside normal posting, and
       Release points to it and to Resets. The restatements are gone, and
       the sentence follows the condition.
     - Text only. The edge is checked by ``test_top_port_cce_meets_force``.
   * - FR3
     - Three sentences had no anchor on the new edge. Abort and re-enable
       said "accepted before that occasion's release" against "before the
       cycle of the release" in Release. The withdrawal of waiting jobs and
       STALE_OCCASION for later ones had no reference point. A job accepted
       in the cycle of the release was said to end STALE_OCCASION even when
       validation rejects it.
     - minor
     - Abort and re-enable says "before the cycle of that occasion's
       release", and a job accepted later ends STALE_OCCASION "when it
       reaches the scheduler". A job that the scheduler has taken by
       the edge of the release gets WITHDRAWN for its candidates not yet
       decoded, and one taken later ends STALE_OCCASION.
     - Open. Acceptance and the scheduler's take cannot be seen at the ports
       to the cycle, and no scheduler unit test offers a job in the cycle of
       a counter step and in the cycle after.
   * - FR4
     - An abort that starts on the edge of a release closes the new
       occasion, and one that starts on the edge before closes only the old
       one. The rule is now exact, but no test places an abort on either edge
       (AB3), so a slip of one cycle in the closing bits passes every test.
     - minor
     - None to the text. An ABORT write is taken two edges from a FORCE
       write at the closest, so its case follows from the abort rule.
     - top ``test_top_release_abort_edge`` (abort taken two and one edges
       before a closing-job release, on it and one after, and two edges
       before and after a FORCE). No scheduler unit test places the abort
       start in the cycle of a release.
   * - FR5
     - Under a FORCE the held first beat enters in the cycle that ends with
       edge w + 2 at the earliest, and the third beat is transferred on
       w + 3. The hold-off tests only bound the entry against REGION_OCCASION
       reads around a closing-job release, so a beat decided on the step
       itself passes them.
     - minor
     - None to the text.
     - top ``test_top_release_held_beat_force``
   * - FR6
     - A cleared RING_MASK bit "takes effect on the second edge after the
       write" read as exact after "decided in that cycle at the earliest",
       and no test checks the edge.
     - minor
     - "At the earliest" is added.
     - top ``test_top_release_ring_mask_edge``
   * - FR7
     - The microarchitecture note did not say why a FORCE steps the counter
       on the edge after its write, and RV6 still gave the old condition.
     - minor
     - The note describes the registered compare in ``gsk_host_regions`` and
       the drop when the counter has moved, and RV6 gives the condition on
       both sides of the write edge and the release edge.
     - Text only.
   * - FR8
     - The condition on both sides of the write edge has no port test.
       ``test_top_force_race`` writes FORCE only after a read has returned
       the next occasion, and ``force_meets_release`` drives the FORCE past
       the host's registered compare. Without the compare of the registered
       occasion, a FORCE taken on the edge of a closing-job release releases
       the next occasion (RV6), and no test in the suite fails.
     - minor
     - None to the text.
     - top ``test_top_release_force_meets_closing_job``, which also failed
       in its first round on a copy of the small build with the registered
       compare removed

Review of the scrub pacing
--------------------------

The specification said that a SCRUB_INTERVAL of 0 scrubs on every idle
cycle, but the scrubber keeps one word in flight and reads at most every
third cycle. The pacing is now specified as built (Global registers,
Scrubbing), and the RTL is unchanged. A reviewer who had no part in the
change read it from the requirements and the specification and worked every
rule of the new text through the RTL. The idle cycles, the count and its
saturation, the three-cycle floor, the write-back gate, the cycles at which
SCRUB_INTERVAL and SCRUB_ENABLE take effect, the spacing table and the
CNT_SCRUB_PASSES example all held. The example also agrees with the delay
that ``test_top_scrub_writeback_meets_stream`` measures (word 24 read 73
cycles after SCRUB_ENABLE).

We also asked whether the rate suits a buffer that holds a slot for at most
an occasion. It does not at the reset value. On an idle port a pass then
takes 8,390,656 cycles on the large build and 2,097,664 on the small build
(14.6 ms and 3.6 ms at 575 MHz), which is longer than a slot of any
numerology. A word that a decode reads is therefore scrubbed during its life
with a chance of at most 0.07 (large) and 0.27 (small) for a 1 ms slot. At
this value the scrubber finds faulty words between uses and does not guard
the LLRs of a live slot. A second upset in one word within one occasion is
rare at any rate, so the gap is stated rather than closed. The reset value
is kept, and the usage rules in the README tell software that wants live
slots scrubbed to write a smaller interval.

The port tests of the scrubber (``test_top_port_scrub_*``) were written
afterwards from the text and pass on both builds (test plan, Port outcome
tests). We reran three of them on the small build and applied mutant rows 39
and 40, which came with the change, to copies of the tree. SC5 stays open.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 27 28

   * - id
     - failing case
     - severity
     - fix or reason for none
     - test or run
   * - SC1
     - At the reset value 0x1000 a pass outlasts every occasion, so a word
       that holds a slot is almost never scrubbed while it is read. The
       text gave neither the pass time nor what the rate is for.
     - serious
     - The pass time at the reset value and the rule W max(n + 1, 3) <= T
       for a pass within T cycles are stated. The reset value is kept,
       and the usage rules in the README give the smaller interval to
       software that wants live slots scrubbed.
     - top ``test_top_port_scrub_reset_interval`` (small build, run with
       ``GSK_LONG=1`` outside CI, 2.1 million cycles)
   * - SC2
     - No test checked the pacing. The scrub tests check only that the
       stream never stalls and that newer stream data wins, so a scrubber
       that read every fourth cycle or applied a new interval a cycle late
       would pass them.
     - serious
     - Port tests written from the text find the AR handshake at which
       CNT_SCRUB_PASSES steps and compare it with the formula or a cycle
       model of the scrub conditions.
     - top ``test_top_port_scrub_pacing`` (n = 0, 1 and 4),
       ``test_top_port_scrub_corrected_word`` (0, 2 and 3),
       ``test_top_port_scrub_interval_change``,
       ``test_top_port_scrub_enable_pause``. Each round restarts the walk
       with the engine soft reset, and no test restarts it with
       ``rst_ni``
   * - SC3
     - Rows 39 (no write-back) and 40 (the walk wraps to word 1) survive
       ``test_top_scrub_writeback_meets_stream`` on the small build. Every
       attempt restarts the walk with the engine soft reset and needs word
       24 of the first pass only, so the wrap is never reached, and a
       missing write-back changes neither the records nor
       CNT_ECC_CORRECTED. Both faults were chosen by hand, outside the
       operator list.
     - minor
     - Both rows moved to a table of their own for faults placed by hand,
       apart from the drawn rows. Row 40 now names
       ``test_top_port_scrub_pacing`` and row 39
       ``test_top_port_scrub_corrected_word``.
     - Both runs passed the old test (small), whose rounds never reach the
       scrubber's wrap (0 of 8,477 reads). On the small build row 40 fails
       ``test_top_port_scrub_pacing`` and row 39 fails
       ``test_top_port_scrub_corrected_word`` and
       ``test_top_port_scrub_word0_wrap``, all three of which pass without
       them. Row 39 also fails ingest ``scrub_enable_and_interval`` and
       ``scrub_under_full_traffic``
   * - SC4
     - A word with a double-bit error is never written back, so every pass
       reports it again. At n = 0 on the large build that is one
       ECC_UNCORRECTABLE entry every 6,144 cycles, which fills the
       8-entry log within about 49,000 cycles and drops every later event
       of every source.
     - minor
     - The text states that the word is reported on every pass until a
       stream write or the zero fill rewrites it.
     - top ``test_top_port_scrub_uncorrectable_word``
   * - SC5
     - The pass pulse and the scrub's ECC events are gated by the isolation
       of the engine soft reset, which is set at edge 1 while the scrubber
       runs to edge 3, but the text counted every pass.
     - minor
     - The text states that such events are neither counted nor logged.
       A pass is lost when the read of word W - 1 is issued after edge 0,
       and a report when its read is issued after edge -2.
     - none, open (ENGINE_RESET.START timed one cycle before the read of
       word W - 1)
   * - SC6
     - The pass time was given for an idle port only, and busy cycles
       could not be counted from the ports.
     - minor
     - The text states that every busy cycle serves one stream write or
       rate-recovery read, and that for n of 3 or more each busy cycle
       between two reads delays the second by one cycle.
     - top ``test_top_port_scrub_busy_wait``
   * - SC7
     - The new sentence on busy cycles does not hold in the zero fill,
       whose cycles are not idle and serve neither the stream nor rate
       recovery.
     - minor (text)
     - The sentence applies from the end of the zero fill.
     - text only

Review of the path controller split
-----------------------------------

The path controller had grown past 600 lines of logic. Its registered limit
terms now sit in ``gsk_limit_terms``, a module inside it, with no change at
its ports (microarchitecture, Limit in the path manager). The first split of
the limit was taken back after the small core missed its clock by 66.1 ps
on a path from the sequencer's node size into the limit's ``head_q``, which
left the new module and entered it again (c27a172). A reviewer who had no
part in the change read the text against the requirements, the
specifications, the RTL of the path controller and of the split that was
taken back, and the first cut of the new RTL, before that was committed.

We checked the boundary with a Yosys selection on the RTL (``read_slang
--keep-hierarchy`` and ``proc``, no synthesis). Within ``gsk_path_ctrl`` it
takes the combinational fan-in of every input of ``gsk_limit_terms``,
stopped at flops and at the module itself, and looks for the module's
outputs in it, and within the module it looks for inputs in the fan-in of
its outputs. On the first cut only the fan-in of ``pass_accept`` held
outputs (the step ends and open flags, the pipeline's leaf and valid, and
``setup_done``), which is SP1. On 3f6b4bc both directions are empty on both
builds. We also reran the equivalence proof of SP2 with its own configuration
against 3f6b4bc and got the same result.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 27 28

   * - id
     - failing case
     - severity
     - fix or reason for none
     - test or run
   * - SP1
     - ``step_end_q`` leaves ``gsk_limit_terms``, is matched against
       ``pass_leaf`` in ``gsk_path_ctrl``, and through ``pass_ready`` and
       ``pass_accept`` enters the module again at ``step_open_q``. The path
       shares its last gates with the core's latest path, from the
       sequencer's node size, which is the shape that failed in the split
       that was taken back.
     - serious
     - The step ends, their open flags and their adders stay in
       ``gsk_path_ctrl``, so ``pass_accept`` no longer enters the module.
       The text states the rule in both directions (3f6b4bc, 9fc5899).
     - boundary selection on both builds, empty both ways on 3f6b4bc and
       not on the first cut (rerun here); small ``gsk_core`` timing (SP3)
   * - SP2
     - No proof of equality was named, and no test compares the accept
       cycle with a reference. A split that held each pass a cycle longer,
       made the setup four cycles or loaded ``n_log2_q`` on a start beside
       a cancel would pass every listed test.
     - serious
     - The text names an eqy proof of the old and new ``gsk_path_ctrl`` on
       both builds, with every input free, every partition proved and
       every old signal matched.
     - eqy against 825c9cf, large 661 and small 508 partitions proved,
       129 of 129 signals matched, the same when rerun here. A run with
       ``n_log2_q`` and ``limit_on_q`` loaded on ``start_i`` alone fails.
       Core ``test_latency_target`` gives 680 and 781 cycles, as before.
       The proof ran once, outside the make targets
   * - SP3
     - The split that was taken back passed every simulation and failed
       only in the core's timing run, and the text gave no run or
       criterion.
     - serious
     - The small core is synthesized and timed, and neither its worst
       slack nor that of the paths ending at path-controller flops may
       fall. The large core was not synthesized for this change.
     - small ``gsk_core`` at 3f6b4bc against the netlist of c27a172 timed
       the same way: worst slack +245.2 ps (was +128.6), ``head_q``
       +247.0 ps (was +232.4). Part of the gain is a faster mapping of the
       sequencer, and the ``head_q`` path inside the path controller took
       56 ps more. Open for the large core
   * - SP4
     - ``setup_formula_a`` and ``gate_formula_a`` read registers that are
       not outputs of the new module, and the text neither placed them nor
       named the file lists that take the new file.
     - minor
     - Every assertion is kept, those on the setup at the end of
       ``gsk_limit_terms``, and the text names the file lists.
     - the 26 assertion labels of the old module present in the two files
       (checked here); path manager tests on both builds, ``make formal``
       (path manager, bmc depth 20 and pdr), ``make lint``, ``make elab``
       and mutant row 20's proof, all passing at 3f6b4bc

Review of candidates that meet a release
----------------------------------------

A candidate whose task was dropped by dispatch at a FORCE release got the
record of no decode at all, STATUS OK with DETECTED clear
(``test_top_force_dispatch_at_release``). Dispatch now gives such a task a
WITHDRAWN result, and the interface specification (Outcomes outside normal
posting) states the outcome of every candidate of a released occasion. The
change was read against the requirements, the rest of the specification and
the RTL of the job cursors, dispatch, the candidate table, the ingest and the
tracker by a reviewer who had no part in it. The review found that a task
still gathering its LLRs at the release decoded the next occasion's words.
A job of the released occasion is now withdrawn whenever it holds an open
task, so every candidate whose decode has not ended by the release reads
WITHDRAWN. The runs named below passed on both builds.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 27 28

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - WD1
     - A task whose rate recovery was queued or running at the edge of a
       FORCE release kept its core entry, because its job had passed its
       last candidate and was not withdrawn. The gather then read words that
       the next occasion's held CCEs had rewritten, and the candidate
       reported the next occasion's payload, a record of mixed LLRs or a
       false miss.
     - serious
     - ``gsk_sched_jobs`` withdraws a job of the released occasion while any
       of its tasks is open, also past its last candidate, so every open
       task reads WITHDRAWN.
     - ``test_top_force_gather_meets_next_occasion`` and the scheduler test
       ``force_at_dispatch`` pass, and every forced round of the first reads
       WITHDRAWN.
   * - WD2
     - The new rule let a decode running at the edge keep its result, while
       the sentence before it, the status table ("never decoded") and three
       other sentences withdrew every candidate not yet decoded. A test
       written from one of them fails the design on the other.
     - serious
     - The rule is given once, at candidate level, in Outcomes outside
       normal posting. WITHDRAWN now means that the decode did not finish
       before the release, and Abort and re-enable and the paragraph on
       rings posted out of the rule and on a closing job that never reaches
       the scheduler point to the rule.
     - ``test_top_force_running`` now requires WITHDRAWN for the decode
       running at the edge. The freed sweep still accepts either record in
       the rounds where a decode may end near the edge.
   * - WD3
     - In a job withdrawn at the release, a candidate that a lower size had
       already decided read WITHDRAWN while its higher-size task was still
       being cancelled, against the rule that the first deciding size gives
       the record.
     - minor
     - The text states this outcome, and the candidate table is kept as it
       is.
     - Open. No scheduler test places the release in the cancel of a
       higher size.
   * - WD4
     - The rule said that a candidate reads no record other than WITHDRAWN
       or the model's, which excluded LLR_ERROR, PARITY_ERROR, TIMEOUT and
       the job codes of a later abort or engine soft reset.
     - minor
     - An error, the watchdog, an abort and the engine soft reset are named
       as outcomes that can reach the candidate first.
     - Text only.
   * - WD5
     - A task dropped by dispatch at size 1 gave a WITHDRAWN record with
       SIZE_INDEX 1, although an error record has every field but STATUS
       and PATH_METRIC at 0, as the withdrawn job's records and the model
       have. LLR_ERROR and PARITY_ERROR above size 0 did the same.
     - minor
     - ``gsk_host_tracker`` writes SIZE_INDEX, ET_INDEX and CYCLES as 0 in
       every error record.
     - Open. No test decides an error record at a size above 0.
   * - WD6
     - The rule was given in internal states (a decode running or waiting
       for a core, a candidate that the scheduler has not started), which
       the ports do not show.
     - minor
     - The port condition is given. A candidate whose CCEs were not all
       valid at the edge reads WITHDRAWN.
     - Open. No test holds a candidate's CCEs back past the edge while
       another candidate of its job is decoded and then requires WITHDRAWN
       for both.
   * - WD7
     - The text keeps a record "complete before the edge" and lets a decode
       that ends "in the first cycles after the edge" keep its own. The
       design keeps a record whose last result reaches the scheduler in the
       cycle of the release or earlier, however late it is written, and
       withdraws every later one. Read as written, the record of an earlier
       decode that waits behind m_axi backpressure must read WITHDRAWN.
     - minor
     - The text keeps a record when the result that decides it reaches the
       scheduler by the cycle of the release, however late the record is
       written, and the first cycles after the edge are gone.
     - Open. ``force_at_dispatch`` accepts either outcome at every edge. It
       should require WITHDRAWN exactly when the last result is taken after
       the cycle of the release.
   * - WD8
     - The text says that every candidate of a released occasion reads a
       record, but a job taken after the edge ends STALE_OCCASION and writes
       no candidate record, which the specification does not state.
     - minor
     - The sentence names the candidates of jobs taken by the edge, and a
       job that ends STALE_OCCASION writes no candidate record.
     - ``test_top_force_not_taken`` (result area never written)

Review of the parity-check rule and the reset release
-----------------------------------------------------

Two changes were read against the requirements by a reviewer who had no
part in either. The first states the parity-check register of TS 38.212
section 5.3.1.2 step by step, since the encoder and the model had cleared a
class at each parity-check position. The reviewer computed the worked code
(A = 12, E = 90) from the standard, and compared the rule of the class mod
5 with the standard's loop on every parity-check bit of 9,132 codewords,
three random payloads of every legal code with A = 12 to 19 and E = 21 to
399, 500, 1,000, 2,000, 4,000 or 8,192. No fault was found in it. The
second drops the false path of ``rst_ni``, so that the release of both
resets is timed as recovery and removal in the unit layouts. Its rows
follow.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 27 28

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - RT1
     - Each unit layout assumes that the release reaches its port within a
       third of the period. The nets that deliver it, ``rst_ni`` from the
       port of ``gsk_top`` to every unit and the engine reset from its
       synchronizer in the host to the engine units, lie in no layout, and
       ``make synth`` times no clear pin. In the large build they reach
       every flop of both cores. If the release arrives late, a flop leaves
       reset an edge late, and a request held from the release can be taken
       by a register still in reset.
     - serious
     - Not mended in the RTL. A release flop per unit would make the net a
       data path that ``make synth`` times, and would delay the readies
       after ``rst_ni`` by a cycle. The nets are budgeted like every other
       net between units, and the gap is a known issue.
     - None. Listed in the known issues.
   * - RT2
     - Flops that no layout holds get no recovery or removal check: the
       isolation flop and event queues of ``gsk_top``, and the encoder's and
       the core's own logic.
     - minor
     - Mended by the own-logic runs of the layout partition (LP2).
     - ``make pnr-gsk_core``, ``pnr-gsk_enc`` and ``pnr-gsk_top``.
   * - RT3
     - Units laid out at the reduced configuration have about a quarter of
       their large reset fanout, so their recovery slack does not bound the
       large build.
     - to check
     - Stated in the synthesis and layout note (Units and sizes).
     - None.
   * - RT4
     - The documents still gave ``rst_ni`` its false path and listed setup
       and hold only as pass criteria, and results from before the check
       stood as passes.
     - minor
     - The Layout section gives the new criteria, and the results table
       marks the runs made before the check.
     - ``make pnr-check`` fails a report without recovery and removal.
   * - RT5
     - A unit with no clear pins would report no recovery path and fail as
       missing.
     - to check
     - Such a unit reports the checks as unused and passes them. A unit with
       clear pins and no timed path still fails.
     - The layouts of this change.
   * - RT6
     - The specification gave ``rst_ni`` no arrival window, while sign-off
       assumes one.
     - minor
     - The ``rst_ni`` row gives the window, 20 ps to a third of the period.
     - None (documentation).

Review of the layout partition
------------------------------

``make pnr`` failed on ``gsk_cand_buf``, and the logic outside the laid-out
parts of the core, the encoder and ``gsk_top`` was in no layout. Two changes
were read by reviewers who had built neither. The first lays that logic out
in runs of its own and places the macros of those runs and of the candidate
buffer by script. The second moves each bank table into the unit that owns
its memory. One reviewer compared, with Yosys on the RTL at the large
build, the cells of each whole module against those of its own-logic run
and its parts. No cell was missing, extra or held twice (core 87,620 cells
before the table move, encoder 59,646, ``gsk_top`` 306,404, each with only
never-loaded cells apart), and every one of the 454 modules under
``gsk_top`` lies in a laid-out unit or in an own-logic run.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 27 28

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - LP1
     - The automatic macro placer set the candidate buffer's three RAM
       macros back to back with a 2 um halo. Every pin of such a macro lies
       on one long edge, so two pin edges faced the back of a neighbour
       across a 4 um channel. Detailed routing left thousands of violations
       and grew past the machine's memory.
     - serious
     - ``syn/macro_place.tcl`` places the macros in rows with their pins
       facing open channels, and no pins are placed on the left edge of the
       die.
     - ``make pnr-gsk_cand_buf`` (synthesis and layout note, Results).
   * - LP2
     - The core's channel slots, plan RAMs and bank tables, the encoder's
       buffer, stream and output register, and the occasion counters, event
       queues and gather slice of ``gsk_top`` were in no layout (RT2).
     - serious
     - Runs of their own, with the laid-out parts cut out by
       ``syn/shell.tcl`` (synthesis and layout note, Units and sizes).
     - ``make pnr-gsk_core``, ``pnr-gsk_enc`` and ``pnr-gsk_top``, and the
       cell comparison above.
   * - LP3
     - The bank tables answer an allocation request within the cycle, on a
       path that leaves the step engine or the partial sums, passes the
       table and returns. Cut at the table, the core's own logic failed 48
       input-to-output endpoints before placement, the worst at -441 ps,
       and its input-to-flop paths into the tables met by 3 ps.
     - serious
     - Each table is instantiated in its only user, with the same inputs and
       cycle behaviour (architecture, Path storage).
     - The core, datapath and path-manager tests (72 passed, 8 expected
       failures with figures equal to those before), the layouts of
       ``gsk_step_engine`` and ``gsk_psum``, and ``make synth``, which times
       the whole path at the large build before placement (worst slack of
       the linked ``gsk_top`` +83.4 ps).
   * - LP4
     - After LP3 the whole request path at L = 8 lies only in the large
       step engine and partial sums, which are laid out at the reduced
       configuration, so it is timed at the large build only before
       placement.
     - serious
     - Not mended. Listed in the known issues.
     - ``make synth`` (+83.4 ps worst slack, before placement only).
   * - LP5
     - The partial sums' ``init_i`` is the start of a task, while the table
       is cleared at a start or a cancel. A table on ``init_i`` would change
       its state in a cancel cycle.
     - minor
     - The partial sums take the core's restart as ``flush_i`` for the
       table.
     - The core tests, which cancel tasks. No test aims a cancel at a
       partial-sum write.
   * - LP6
     - ``read_mapped_a`` compared the step engine's lookup stage with the
       signal it is assigned from once the table moved inside.
     - minor
     - The assertion keeps its stage range check only.
     - ``make lint`` and the core tests.
   * - LP7
     - Ports between units that are combinational on both sides, such as
       the step engine's command handshake with the sequencer and the
       partial sums' load inputs, and the input-to-output paths of the
       own-logic runs (1 in the encoder, at least 12 in ``gsk_top``), each
       get a third of the period outside in every layout, so no layout
       times the whole path.
     - minor
     - Not mended. Stated in the synthesis and layout note and listed in the
       known issues. ``make synth`` times these paths before placement.
     - ``make synth``.
   * - LP8
     - An output of the module that carries its logic but joins another
       output could be dropped as a port without logic.
     - minor
     - Every remaining join of two names gets a buffer before the ports are
       judged, so an output joined to a driven one is kept.
     - A module with two outputs from one flop and a part, read through
       ``syn/shell.tcl`` with Yosys, keeps both outputs (not kept as a
       test, as build scripts have none).
   * - LP9
     - An own-logic run and a whole-module run of the same module shared one
       work folder and could reuse each other's netlist.
     - minor
     - Own-logic runs are named ``<module>_own_<build>``.
     - The folders of the three runs.
   * - LP10
     - The macro script did not check that its row fits, turned only macros
       with pins on a side edge, and sorted names as strings.
     - minor
     - It stops the run when a macro does not fit or has pins off the side
       edges, sorts names as numbers, and fills rows upwards.
     - ``make pnr-gsk_core`` places 31 register files in four rows.
   * - LP11
     - The sign-off check passed a layout with a port lacking its minimum or
       maximum delay, a changed or extra clock, unclocked or unconstrained
       pins, an untimed corner, router markers left in the final layout,
       an open clock net or a stale report.
     - minor
     - The report gives each of them, and ``syn/pnr_check.py`` fails a run
       on any of them or on a missing or unreadable line.
     - ``make pnr-gsk_err_ctrl`` passes. Copies of its report and
       constraints with one fault each failed (not kept).
   * - LP12
     - The register files of the core's own logic take their data straight
       from its ports, whose minimum delay is 20 ps against a 50 ps hold
       time. Hold repair needed more buffers than the resizer's default cap
       of a fifth of the cells, and the run stopped in the clock-tree step.
     - minor
     - The cap is lifted for that run (``syn/hold_buffers.tcl``).
     - ``make pnr-gsk_core``.
