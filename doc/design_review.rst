.. ============================================================================
.. design_review.rst : review findings, fixes and covering tests
.. ============================================================================

==========================
Design Review Findings
==========================

1. Findings
===========

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported only faults they could
show. A second reading of the plan added cases C1 to C3, the
acquisition study of the channel model added C4, and a review of the known
issues of the first complete design added C5 to C7. The PAM4 mode was
reviewed in the same way before its design work, against the requirements
and the released interface specification, and gave P1 to P6. The PAM4
channel model's check of the reset key added P7. Burst mode was reviewed in the
same way against the requirements, the plan and the interface specification
of release 1.1 and gave B1 to B8. Its first plan prefetched the next profile
into the shadow bank and held it armed until the burst flag. The first build
of burst mode missed the level fit's BER figure and the new transmitter's
acquisition bound, so the plan was changed to fit on the burst's preamble, to
set the level range against a nominal level, to train only from fitted
words and to take the acting flag from a register. That change was reviewed
in the same way and gave B9 to B14. Registering the reset once at the top,
so that its tree starts at a flip-flop, was reviewed in the same way and gave
R1 to R6. The following
table gives each finding with its severity, its fix and the test or run that
covers it. Section numbers in the table are those of the Erubescite-MLSE
Interface Specification. A figure in a failing case was worked out on the
plan before its fix, and no make target repeats it. A figure of a fix names
the target that measured it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Forward metrics 16,380 and 16,390 are stored as 16,380 and 6 with
       PM_W = 14. Their 15-bit sums with equal backward metrics pick the
       wrong state, and a modulo-2^14 compare of the sums also fails.
     - high
     - The merge takes each direction's metrics relative to state 0, modulo
       2^14 read as signed, and adds those in 15 bits (Section 4.5).
     - trellis unit test, wrap case (``make test``), and the merge proof
       at full size, every L (``merge``, ``make formal``)
   * - R2
     - Starting from equal metrics with B = 2,046 on the windows into state
       0's cone for three steps, the candidate spread reaches 8,184. A width
       sized from 3B alone is too small.
     - medium
     - PM_W is sized from the candidate spread 4B, which gives 14 bits
       (Section 4.4).
     - trellis unit test, cone case (``make test``), the proof of the
       compare leaf at PM_W = 14 (``compare``, ``make formal``), and the
       spread proof of every step (``make formal-spread``)
   * - R3
     - With ENABLE low or no input, a commit waits for a released word that
       never comes, and a following shadow write holds PREADY low for ever.
     - high
     - The bank pointer swaps in the serve cycle. The next word released
       carries the new bank, and the drain counts from the swap.
     - top-level cases for commit with ENABLE low and with valid low
       (``commit_enable_low``, ``commit_valid_low``, ``make test``), and
       the bound and shadow proofs at the reduced build (``reconf``,
       ``shadow``, ``make formal``)
   * - R4
     - A training load merges and divides for L = 5, an L change to 3 is
       served first, and L = 5 entries are loaded into an L = 3 table.
     - high
     - The trainer merges and divides only after its load is granted.
     - top-level cases with an L change during accumulation, in the cycle
       of the load request, after it and during the divide
       (``train_l_change_*``, ``make test``), and the proofs that the
       sequencer runs one operation at a time and that every bound holds
       with the load handshake (``shadow``, ``reconf``, ``make formal``)
   * - R5
     - An ADC stuck at a rail or a long run of zeros seeds the PRBS checker
       with zeros, a fixed point, so training locks on a dead link.
     - high
     - An all-zero seed is refused, lock needs a minimum number of ones,
       stuck-flagged words are excluded, and the monitor has the same guard.
     - top-level cases with the ADC stuck at each rail with each polarity
       and with long runs of zeros and ones during training and monitoring
       (``train_stuck_cold``, ``mon_stuck_runs``), and the trainer and
       monitor unit testbenches (``make test``)
   * - R6
     - The tracker's commit timer fires in the cycle of the host's first
       table write, so a table with one new entry goes live.
     - medium
     - The first host write cancels a pending tracker commit and suspends
       the tracker until the next commit that is not the tracker's, and the
       sequencer serves nothing in a cycle with a host shadow write.
     - top-level drift case with host writes in the cycle of a tracker
       commit request and one cycle apart (``track_drift_races``,
       ``make test``), and the shadow proof of staging and the port
       (``shadow``, ``make formal``)
   * - R7
     - The copy after each drain rewrote every entry and cleared the
       tracker's fractions, so small errors never moved an entry.
     - medium
     - The copy and the tracker's own writes keep fractions. Host writes,
       L changes and training loads clear them.
     - top-level case whose error per update is below one LSB after the
       shift, with the tables read back (``track_fractions``, ``make test``)
   * - R8
     - During an L change from 3 to 5, L = 3 words update shadow entries
       that name other patterns at L = 5.
     - medium
     - The shadow is locked from serve to unlock, and a tracker update is
       applied only for a word of the active epoch.
     - top-level case stepping L 5, 3, 5 with tracking on and gaps in the
       input (``track_l_steps``, ``make test``), and the shadow and epoch
       proofs (``shadow``, ``epoch``, ``make formal``)
   * - R9
     - A word followed by a gap of 24 cycles or more leaves later than 64
       cycles, and never leaves if input stops.
     - medium
     - A word whose successor has not arrived within HOLD_MAX = 23 cycles is
       released squelched (Section 5.1).
     - top-level gap cases of 1, 23 and 24 cycles and a stopped input
       (``gaps_and_hold``, ``make test``), and the egress proof that every
       accepted word leaves once and in order (``egress``, ``make formal``)
   * - R10
     - About a million flip-flops and several million cells. Full-size
       training does not fit a ten-minute test run.
     - medium
     - One registered bank mux per step position shared by eight trellises,
       short training counts at the top level.
     - unit synthesis report (``make synth``), and the build time and
       cycles per second that each top-level run of ``make test`` prints,
       which no document records
   * - R11
     - The trainer's sums and counts in one array, and a skew line as one
       array, exceed 4,096 bits.
     - low
     - Separate arrays under 4,096 bits, skew lines as shift registers.
     - elaboration check and synthesis report (``make elab``, ``make synth``)
   * - C1
     - The reset table keyed by b(k) aligns training so that patterns cover
       only earlier bits, and precursor ISI from dispersion is left as noise.
     - medium
     - The reset table is centred on b(k-2) (Section 3.4), and the
       float reference uses its best alignment.
     - alignment study of the float model (``make ber``), with the delay of
       each mode in Erubescite-MLSE Verification, Section 9.1
   * - C2
     - After lock, LOS or a disable slips the line against the trainer's
       generator, and the rest of the sums fall into the wrong bins.
     - high
     - The trainer keeps checking after lock, and any absent, LOS or stuck
       word or a failed check group discards the sums and starts a new lock
       (Section 8.2).
     - top-level cases with LOS and with a disable of 1,000 words halfway
       through accumulation, each returning with a three-symbol slip
       (``train_los_slip``, ``train_disable_slip``, ``make test``)
   * - C3
     - A training load or L change during host staging commits a table mixed
       from two sources.
     - high
     - An L change or training load writes every pattern from the active
       bank, sets STAGING_LOST and refuses host table writes and commits
       until it is cleared (Section 7.5).
     - top-level staging-lost cases for an L change and a training load
       (``staging_lost``, ``train_staging_lost``, ``make test``), and the
       shadow proof (``shadow``, ``make formal``)
   * - C4
     - With the reset table keyed by b(k-2) alone, about 25 % of the raw
       decisions are wrong at 12 and 15 km whatever the noise, fewer than
       one 31-bit seed window in a thousand is correct at 12 km and none at
       15 km, and a check group of 512 bits holds about 128 errors against
       ERR_MAX = 16, so cold training never locks on the links the block is
       meant for.
     - high
     - The reset table is keyed by b(k-1), b(k-2) and b(k-3) with four
       levels (Section 3.4), which leaves 3 % to 12 % raw errors,
       and ERR_MAX resets to 128 of 512 checked bits, well above that rate
       and far below the 50 % of a wrong seed.
     - acquisition study (``make acquire``), cold acquisition cases at 12
       and 15 km (``train_cold_12km``, ``train_cold_15km``, ``make test``)
   * - C5
     - A word is released at the hold limit, so its last decisions come from
       a zeroed tail. The next word is not squelched and has its tap at
       symbol 0 to 4, so its decided pattern holds up to five of those
       decisions, and the tracker updates that pattern and the monitor
       counts its tap metric.
     - low
     - The tap of such a word is unused. The tracker makes no update from it
       and the monitor adds nothing to its quality sum, window count or
       saturated count, while the tracker still counts the word towards
       INTERVAL (Section 8.1). The window marks the word, and the
       tracker and monitor skip its tap.
     - top-level cases with the tap at symbols 0 to 4 after a hold-limit
       release and at symbol 5 as the control, reading the shadow entry,
       MON_QUALITY, MON_SATURATED and the tracker commit
       (``hold_tap_p0`` to ``hold_tap_p5``), the window's tag in the edge
       unit testbench, and unused taps in the tracker and monitor unit
       testbenches (``make test``)
   * - C6
     - ENABLE is cleared and set again while a word is held, and the next
       word arrives within HOLD_MAX. The rule order of the latency section
       released the held word normally with the new word as its successor,
       while the enable section called for a flush.
     - medium
     - A clearing write ends the stream. The flush is the first release
       rule, a word accepted after the clearing write starts a new stream
       even when ENABLE is set again before the flush, and a clearing write
       in cycle c(N) + HOLD_MAX or later leaves the word to the hold limit
       (Sections 5.1, 5.2 and 9). The RTL already followed this
       reading.
     - top-level cases with the clearing write in c(N) + 1, HOLD_MAX - 1,
       HOLD_MAX, HOLD_MAX + 1 and the hold-limit release cycle, with a word
       in the clearing write's cycle, and with ENABLE set again before the
       flushed word's release (``enable_clear_in_hold``,
       ``enable_again_before_flush``), and the same edges in the edge unit
       testbench (``make test``)
   * - C7
     - A seed word with one wrong bit among bits 0 to 30 makes about 100
       prediction errors in the 512 bits of its check group, below
       ERR_MAX = 128, so the trainer locks on it, fails its first locked
       group and locks again.
     - low
     - None. The false lock always fails its first locked group, so its sums
       are discarded and never reach a load. It happens in 11 % to 37 % of
       acquisitions and costs a median of 9 to 63 and at most 112 words. A
       check group of eight words, a lower ERR_MAX or a check of the seed
       word's own later bits either costs more words than it saves or
       rejects good locks at 15 km with dirty noise. In burst mode, where
       every burst needs a new lock and a failed group would clear the sums
       of earlier bursts, the trainer's checker confirms a lock with a second
       check group, which such a seed fails in the lock state with the sums
       kept.
     - double-lock study (``make acquire``); in burst mode the trainer
       testbench's second-group scenario and the burst acquisition study
       (``make test``, ``make acquire``)
   * - P1
     - PAM4 at L_p = 2 runs the trellis of L = 4, whose NRZ rules count 32
       patterns. A training load then merges bins 2 and 3 into entry 1 and
       never trains entries 32 to 63, and an L_p change from 2 to 1
       collapses only patterns 0 to 7.
     - high
     - Every rule that counts patterns uses the pattern width P, L+1 in NRZ
       and 2 L_p + 2 in PAM4 (Sections 7.3, 8.3 and 14.1), and
       tags and banks carry the mode beside L.
     - top-level cases ``pam4_l_steps`` and ``mode_live_nrz_pam4`` (L_p 2, 1,
       2 with tracking, tables read back), training loads at L_p = 2 and 1
       (``pam4_train_cold_12km``, ``mode_retrain_pam4_l1``), the reconf unit
       test's collapse and expand by P and the train unit test's merge at
       P = 4 and 6 (``make test``)
   * - P2
     - One CTRL write sets L_CHANGE (NRZ to PAM4) and RETRAIN. The trainer
       locks and fills on NRZ words still in flight, and its load, served
       after the swap, writes NRZ averages into the PAM4 table and sets
       ACQUIRED.
     - high
     - The sequencer holds a target mode from the serve of a mode change, a
       run takes it at its start, words of another mode are unusable, and
       a mode change served while the trainer is not idle restarts it in
       the new mode and withdraws a waiting load request (Section 14.6).
     - top-level cases ``mode_retrain_with_change``,
       ``mode_retrain_during``, ``mode_at_retrain_start``,
       ``mode_in_lock``, ``mode_in_accumulate`` and ``mode_load_pending``,
       the train unit test (``make test``), and the restart pulse of the
       bound proof (``reconf``, ``make formal``)
   * - P3
     - A mode change into NRZ at L = 2 writes the raw L = 5 reset table,
       whose entries 0 to 7 are then keyed on the newest bit alone. About
       25 % of raw decisions are wrong and the PRBS lock times out. PAM4 at
       L_p = 1 has the same fault.
     - high
     - A reset table exists for every mode and L, the longest table of the
       mode collapsed by the L change rule, and a mode change writes the one
       of its target (Sections 14.3 and 14.5).
     - top-level cases ``mode_retrain_nrz_l2`` and ``mode_retrain_pam4_l1``,
       each a mode change followed by a retrain that locks and loads, and
       the reconf unit test's writes of all six reset tables
       (``make test``)
   * - P4
     - The idle symbol unit of a PAM4 step keeps its last metric under its
       clock gate, so the pair sum needs a select in the stage with 1 ps of
       estimated slack, and a stage added for it changes every depth
       figure.
     - high
     - The window places the PAM4 samples on the even bit position, the low
       unit's pattern select takes w mod 2^P, and the high unit's square
       registers are cleared for PAM4 words rather than gated (Section 14.2).
     - synthesis of the BMU step alone, 13 ps of slack at 2,572 ps, and the
       whole-path timing of the shipped top with the PAM4 mode
       (``make synth``, Erubescite-MLSE, Section 4.1), the bmu unit test
       with PAM4 words after NRZ words and the reverse, and the latency of
       41 cycles on every word of the PAM4 replay cases (``make test``)
   * - P5
     - COMMIT and L_CHANGE in one write, or a COMMIT waiting behind a
       drain, is served after the mode change and sets ACQUIRED on the
       untrained reset table, so PAM4 words leave unsquelched.
     - medium
     - A mode change cancels a pending host commit and clears ACQUIRED at
       its swap (Section 14.5).
     - top-level cases ``mode_commit_with_change`` and
       ``mode_commit_behind_drain``, the reconf unit test (COMMIT in the
       serve cycle and after it) (``make test``), and the mode properties of
       the bound proof (``reconf``, ``make formal``)
   * - P6
     - After a hold-limit release the NRZ rule marks the tap unused for
       T < 5, which for a PAM4 tap could be read as T < 5, 2T < 5 or T < 2.
     - low
     - The tap is unused when its pattern reaches into the previous word,
       which in PAM4 is T < 2 (Section 14.4).
     - top-level cases ``pam4_hold_tap_0``, ``pam4_hold_tap_1`` and
       ``pam4_hold_tap_2`` with tracking on, and the edge unit test
       (``make test``)
   * - P7
     - The PAM4 symbol is sampled at its leading boundary and its centre, as
       NRZ is. A reset table keyed on one symbol with equal entries in both
       phases models the boundary sample as one level although it sees two
       symbols, so 16 % to 19 % of the raw decisions are wrong and the PRBS
       lock from R(PAM4, 2) fails in up to nine of ten starts at 15 km.
     - high
     - The PAM4 reset table gives the phase-1 entry the level of the newest
       symbol and the phase-0 entry the mean of the levels of the newest and
       the previous symbol (Section 14.3). The raw decisions then
       have 0.6 % to 5.3 % bit errors and lock in every start
       (``make acquire``).
     - the lock of raw decisions from R(PAM4, 2) and R(PAM4, 1) at both
       fiber lengths and three noise levels in the model tests, and the
       top-level cases ``pam4_train_cold_12km``, ``pam4_train_cold_15km``
       and ``mode_retrain_pam4_l1`` (``make test``)
   * - B1
     - Transmitters send 10 us bursts in turn and each burst is announced
       just after the previous flag. The prefetch arms the shadow for the
       rest of the burst, so the level fit waits and is dropped, every
       tracker update is discarded, and a save taken at prefetch time holds
       none of the burst's refinements.
     - high
     - The prefetch fills a third, prefetch bank that no decoder reads and
       that locks neither the shadow nor the sequencer. The switch writes it
       into the shadow and swaps in one cycle, and the outgoing bank is
       saved during the switch's drain (Sections 15.3 to 15.5).
     - top-level case ``burst_save_reload`` with tracking on and early
       announcements, the saved table compared with the model, and the
       profile store's unit test (``make test``)
   * - B2
     - The MAC flags burst B and announces the next burst in the same cycle.
       The announcement reaches the sequencer before the flag and replaces
       B's profile, so B is decoded with the next transmitter's table and is
       not squelched.
     - high
     - Announcements are delayed by the ingress depth and handled after a
       flag of the same cycle, an announcement behind an unserved switch
       waits in a one-entry queue, and each flag latches its burst's
       profile, which decides the profile squelch (Sections 15.2, 15.3 and
       15.7).
     - top-level cases ``burst_announce_in_flag_cycle``,
       ``burst_announce_queued`` and ``burst_late_and_missing``, the edge
       unit test's profile squelch, and the profile store's unit test of
       the queue (``make test``)
   * - B3
     - A host COMMIT meant for transmitter X is served after the switch to
       Y's invalid profile, sets ACQUIRED on Y's reset table, and Y's words
       leave unsquelched. An L change meant for X is likewise served on Y.
     - high
     - A swapping switch cancels a pending host commit and a pending L or
       mode change, abandons an L or mode change before its swap with the
       CANCELLED event, and discards host staging (Section 15.4).
     - top-level cases ``burst_commit_l_change_pending``,
       ``burst_flag_in_l_change``, ``burst_flag_in_mode_change`` and
       ``burst_staging_across_switch``, and the reconf unit test
       (``make test``)
   * - B4
     - A host shadow write meets the shadow locked by a prefetch and waits
       with PREADY low. The shadow stays armed until a flag that may never
       come, so the APB is held and the host cannot clear ENABLE.
     - high
     - With the prefetch bank a prefetch never locks the shadow, so no host
       access waits longer than in release 1.1 (Section 15.3).
     - top-level cases ``burst_staging_across_switch`` and
       ``burst_profile_op_races`` (``make test``)
   * - B5
     - ENABLE is cleared while a prefetch waits behind a training load, which
       then arms the shadow for good. Or ENABLE is cleared while armed, the
       disarm copies the active bank, and the tracker still holds the other
       profile's estimates, which its next commit makes active.
     - high
     - No armed state remains. Clearing ENABLE drops the queue, the prefetch
       and a pending switch and leaves the banks alone, and at a switch's
       copy the tracker reloads every estimate from the new active bank
       (Sections 15.8 and 15.10).
     - top-level case ``burst_enable_clear``, the tracker unit test of the
       reload at a switch's copy, and the profile store's unit test of
       ENABLE cleared in every phase (``make test``)
   * - B6
     - A swap served in the cycle that releases the flagged word's
       predecessor first reaches the word after the flagged one, so the
       flagged word is squelched in every burst. After a guard gap the
       predecessor may have left at the hold limit, and that cycle never
       comes.
     - medium
     - The switch is served in the flag's arrival cycle c(N) + 2, which
       stamps the flagged word with the new bank and its predecessor with
       the old one in every case of Section 5.1 (Section 15.4).
     - top-level cases ``burst_four_transmitters`` (continuous input) and
       ``burst_stamp_hold_limit`` (a predecessor released at the hold
       limit), and the cover point ``c_burst_switch_in_time``
       (``make test``, ``make coverage``)
   * - B7
     - Words of a late or unannounced burst carry the old bank's profile
       tag, so a run for profile P takes another transmitter's samples.
       Every guard word clears the sums, so a run cannot span bursts, and a
       load waiting for its profile suspends the tracker of every profile.
     - medium
     - Profile-squelched words, words of another profile and guard words
       pause the run with its sums kept and count no timeout, the load is
       requested only while its profile is active, and the run suspends the
       tracker only then (Section 15.8).
     - top-level case ``burst_train_interleaved``, a new transmitter
       trained over interleaved bursts with a late burst among them, and
       the trainer unit test of every pause kind (``make test``)
   * - B8
     - With the shadow prefetch ranked below the training load, the
       announcement lead had to cover a second load, about 1,870 cycles.
     - low
     - With the prefetch bank the lead is the longest RAM use plus a
       prefetch, BURST_LEAD = 98 cycles, and a switch waits at most for a
       drain or a host profile operation (Section 15.11).
     - top-level case ``burst_least_spacing``, bursts at the least spacing
       with announcements at the least lead (``make test``)
   * - B9
     - A burst 3 dB above the nominal level at +8 codes is fitted, tracked
       and saved, and the next burst of that transmitter comes 3 dB below it
       at -8 codes, a step of 6 dB and 16 codes from the stored level, while
       the plan stated a range around the stored level only.
     - high
     - The range is set against a nominal level, 3 dB below the continuous
       mode's loading, for each burst alone, so two bursts may differ by
       6 dB and 16 codes, which the gain range of 0.5 to 2 covers
       (Section 15.6).
     - ``make burst-ber``, which fits a profile stored after tracking at one
       edge of the range to a burst at the opposite edge, both ways, in both
       modes
   * - B10
     - A burst ends at symbol 64 of its last word, which carries no LOS flag.
       Its dark half is decided as zeros, about 32 errors against PRBS31,
       which fail the trainer's check group and clear the sums of earlier
       bursts, or add a dark tap sample to the sums. The monitor counts the
       same errors.
     - high
     - The window marks the last word of a burst (the word before a
       LOS-flagged or burst-flagged word), and in burst mode that word
       pauses the trainer and is not checked by the monitor (Section 15.8).
     - top-level cases ``burst_train_word_ends_nrz`` and
       ``burst_train_word_ends_pam4``, the edge, trainer and monitor unit
       tests of the mark, and the bursts that start and end inside words in
       ``make acquire`` and ``make burst-ber``
   * - B11
     - A run gathers taps from two bursts at +8 codes and completes its load
       in a third at -8 codes, whose fit set the references. The table sits
       at +8 codes, its references at -8, and every later fit of the saved
       profile is 16 codes off.
     - high
     - The trainer adds the level references of each accumulated word's bank
       beside its sums, and the training install leaves their tap-weighted
       means, rounded to nearest, as the new bank's references
       (Section 8.3).
     - top-level cases ``burst_train_new_nrz`` and ``burst_train_new_pam4``
       (bursts of one transmitter at two levels, saved and fitted in the next
       burst), the trainer unit test of the level sums, and the burst study
       of ``make acquire``
   * - B12
     - The gain is truncated, so each fit scales the table about 0.2 % below
       what its new references claim. With every burst fitted and saved and
       no tracker to pull the entries back, the scale is 0.905 after 50
       bursts.
     - medium
     - The gain and every fitted entry are rounded to nearest, and a bank
       that only level fits have changed since its switch is not saved, so
       each burst is fitted afresh from the same stored entries
       (Sections 15.5 and 15.6).
     - the level fit unit test of the rounding, top-level cases
       ``burst_fit_not_saved`` and ``burst_track_saved`` (``make test``),
       and the chains of ``make burst-ber``, one transmitter over 1,000
       consecutive saved bursts with tracking off and on
   * - B13
     - A new transmitter's bursts are 600 words. Each burst's fit ends near
       word 163, the load is served then and needs about 780 more cycles to
       swap, and the next flag abandons it. This repeats in every burst, the
       profile never becomes valid, and nothing reports it.
     - medium
     - The merge and divide run in the trainer into a result buffer that no
       switch abandons, and the install writes the shadow and swaps in one
       sequencer cycle, requested only while the run's profile is active.
       The specification gives the least burst length and the bounds
       (Sections 8.3, 7.2 and 15.11).
     - top-level cases ``burst_flag_in_load`` and ``burst_flag_in_load_pam4``
       (an install waiting at a switch and completed in the next burst of
       its profile) and ``train_install_races_nrz`` and ``_pam4``, the bound
       proof with the install's bound at both builds (``make formal``), and
       the 256-word bursts of ``make acquire``
   * - B14
     - ENABLE is cleared by a write in the cycle a flagged word is accepted.
       The specification samples ENABLE at acceptance, so the flag acts,
       while the plan sampled it at the window, where it would not.
     - low
     - The acting flag is formed in the ingress from ENABLE at acceptance
       and leaves it from a register (Section 15.4).
     - top-level case ``burst_enable_clear_at_flag`` (``make test``)
   * - R1
     - A reset of one cycle ends, and the master starts an APB setup phase
       in the next cycle, in which ``i_rst_n`` is high but the units are
       still reset. The register file takes its address and its live flag
       from registers that this last reset edge clears, so the access phase
       waits one cycle, where the design before the change completed it at
       once.
     - medium
     - The register file gates the access with its registered reset alone,
       which is low in exactly the cycles that follow a reset edge at the
       port, and registers the address without reset (Section 10).
     - top-level cases ``reset_in_every_state`` and ``burst_reset_mid``
       and the reset test (``make test``), deliberate fault 147
       (``make mutants``)
   * - R2
     - A reset of one cycle in mid-traffic. The checks bound into the top
       take the port's reset, so they restart one cycle before the units
       and count words that the units' reset then discards.
     - low
     - Every check bound into the top takes the registered reset.
     - top-level cases ``reset_mid_traffic``, ``reset_in_every_state``,
       ``burst_reset_mid``, ``pam4_reset_mid_word`` and the register test
       (``make test``)
   * - R3
     - A proof starts from a free state with ``i_rst_n`` low in its first
       step. The reset register starts free, so the units may not be reset
       at the first edge, and the properties then check units in an
       arbitrary state.
     - low
     - The harnesses that read the top reset their own state and disable
       their checks on the registered reset, with the first step held off.
     - the epoch, reconf, shadow, burst and save proofs (``make formal``)
   * - R4
     - The reset reaches the table and the BMU steps through the BMU's own
       tree. With one route for each border crossed it arrives there later
       than the 680 ps that the unit layouts take, and no check compares
       the two.
     - medium
     - The whole-path timing reports the latest reset arrival at every unit
       port, and the layout summary checks each unit's reset port against
       it like every other port, with one route. The table's and the BMU
       steps' ports lie two borders from the register and miss the 680 ps
       with a route for each border, which is listed as a known issue.
     - the reset rows of ``make synth`` and of ``make pnr-summary``
   * - R5
     - The timing constraints and the README still describe the 680 ps at
       the block's port as the reset tree budget of the unit ports.
     - low
     - Both describe the registered reset.
     - read
   * - R6
     - In the last cycle of a reset of one cycle the units still run, and
       the cover points count their events although the reset then
       discards them.
     - low
     - Design events count only while the registered reset is high.
     - cover points (``make coverage``)
