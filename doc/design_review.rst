.. ============================================================================
.. design_review.rst: faults found in review and what covers them
.. ============================================================================

===============================
Salerno-DEMOD Design Review
===============================

1 Findings
==========

The plan was reviewed before design work by reviewers who had no part in it,
and a second set of cases was worked through the plan later. The revision of
the automatic loop mode was reviewed in the same way (findings 19 and 20), a
read of the landed RTL found findings 21 and 22, and a review of the
rotated-grid statistic found findings 23 to 26. The reviewers of that change
worked their cases on the specification and on a floating-point check of
their own with a perfectly equalized signal. A review of the fixes for
findings 23 to 25 found findings 27 to 30, working on the specification and on
longer noise runs of the floating-point model. The frequency search was
reviewed before its design work with the measured acquisition results in
hand (findings 31 to 35), and that review also corrected the tests of
findings 1 and 19. The top-level tests of the search found findings 36 and
37. A read of the admission RTL found finding 38. Finding 39 was found in
the RTL, where the units disagreed on a symbol retiring in its channel's
reset cycle. Exact mirror pairs on the bit-exact model found finding 40.
Cases worked at the block's ports against the requirements and the
specifications found findings 41 to 43, and a review of their fixes, on the
specification alone, found findings 44 to 49.
Each row below is a fault
that the reviewers showed with a failing case, the fix now in the design and
the test or run that covers it. A finding without a fix is a known issue of
the README.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A 72-degree false state formed during acquisition was declared only at
       the acquisition timeout, at least 5,500 symbols after onset.
     - high
     - Plateau rule before lock and unlock rules in either mode; the timeout
       is a backstop. The revision of the automatic mode changed the rule, see
       finding 19.
     - ``top_false_lock`` (after lock); ``top_false_acq`` (during
       acquisition, corrected by the frequency-search review: a turn of an
       unconverged equalizer must never lock off the grid and must lock on
       the grid within 6,500 symbols, given after the search capture; fails,
       see the README)
   * - 2
     - Near the capture bound the gain-one loop's standing rotation makes a
       true lock and a 72-degree state look alike on decision-error power.
     - high
     - Lock in the gain-one modes is qualified on the spread of the detector
       output, in the modes that run a PI loop from the start on
       decision-error power.
     - ``top_acquire``, ``make acquire``
   * - 3
     - A lone backlogged channel was picked again before its first pick had
       issued, and the pending update was applied twice.
     - high
     - A channel is in flight from its pick and its credits are charged at the
       pick.
     - ``sal_scheduler``, ``top_mix16`` (in-flight assertions in the
       scheduler and the top level); ``make formal`` (ownership proof)
   * - 4
     - A per-channel reset regained output credit while its discarded symbols
       still sat in a shared FIFO, overwriting another channel's symbol.
     - high
     - Per-channel two-entry queues, credit returned only as entries leave, and
       a reset generation that drops the stale symbol.
     - ``top_chan_reset``
   * - 5
     - A held ``m_axis_tready`` stopped the engine and overflowed every
       admitted partition.
     - high
     - Per-channel block timeout, after which a channel drops and counts its
       own symbols.
     - ``top_tready_stall``, ``top_quotas_full``
   * - 6
     - Growing an enabled channel's partition let it overwrite its neighbour.
     - high
     - Partition writes to an enabled channel are refused with ``pslverr``.
     - ``regs_partition``
   * - 7
     - A front-end pass in flight wrote its state back over a per-channel
       reset.
     - medium
     - Every pass carries the reset generation, and a stale pass writes
       nothing.
     - ``sal_frontend`` (reset at random cycle offsets of passes)
   * - 8
     - A commit arriving between pick and issue applied the new rate without
       the new constellation.
     - medium
     - Enable, reset, reacquire and commit are sampled once at the pick and
       travel with the slot.
     - ``top_commit_sweep``
   * - 9
     - The engine cycle budget was undercounted and left out the prefetch.
     - medium
     - Revised budget of 33 cycles slot to slot, detector beside the flag step.
     - ``sal_scheduler`` and ``top_smoke`` measure the turnaround; ``make
       synth`` times the design
   * - 10
     - A lone channel at 10 Msym/s passed admission but could not be turned
       around fast enough.
     - medium
     - Admission refuses rates outside 0.5 to 8 Msym/s.
     - ``regs_admission``
   * - 11
     - Lock qualified on two 256-symbol windows used 767 symbols of the
       acquisition budget.
     - medium
     - Lock is qualified on 64-symbol windows.
     - ``top_acquire``, ``make acquire`` (lock times in the README)
   * - 12
     - One pass per cycle cannot revisit sixteen busy channels in 14 cycles.
     - medium
     - The target is a pass latency of 14 cycles and a revisit of 16.
     - ``sal_frontend`` measures service with sixteen backlogged channels
   * - 13
     - The state array and the context prefetch buffer exceed 4,096 bits
       and could be inferred as memories.
     - low
     - Both are written as registers, as is every other flop array, among
       them the frequency search's request queue.
     - ``make elab`` fails on any memory with a write port in the ASAP7
       build other than a macro model; ``make synth`` lists inferred
       memories
   * - 14
     - A sink returning credits at half the channel's rate never reaches the
       block timeout, so the channel's partition overflows.
     - high
     - A channel whose queue is full while its partition is three quarters
       full keeps its output credit, and the retiring symbol is dropped and
       counted.
     - ``top_slow_sink``
   * - 15
     - After ``rst_n`` alone, the block and its sink disagree on the
       outstanding sink credits.
     - high
     - ``credit_ready`` is low in reset and ``credit_restart`` asks the sink
       to grant its free places again.
     - ``top_mix16`` (credit restart at start-up); ``regs_reset``,
       ``top_global_reset``
   * - 16
     - A shadow write after an accepted commit reached the channel unchecked
       and mixed with the committed values.
     - high
     - An accepted commit copies the whole shadow set into a pending set,
       admission counts pending rates, and a second commit is refused while
       one is pending.
     - ``top_commit_sweep``, ``regs_admission``, ``top_random_*``
   * - 17
     - A disabled and repartitioned channel kept its old pointers and wrote
       into its neighbour's partition.
     - high
     - A disable performs the full per-channel reset.
     - ``regs_partition``
   * - 18
     - Leakage moved the taps while both stop-and-go flags were clear.
     - medium
     - Both flags are stored with the pending update, and neither the LMS term
       nor the leakage is applied when both are clear.
     - ``sal_engine`` (both-flags-clear symbols checked against the model)
       and an equalizer assertion, on in every test that builds the
       equalizer, that the rows of such a slot are written back with their
       taps unchanged
   * - 19
     - A decision-error power level cannot arm the plateau rule, because a
       72-degree state and the unequalized start have nearly the same power.
       Armed below it the rule never arms, armed above it the rule fires
       during the equalizer hold and restarts the hold in a loop.
     - high
     - The rule is armed by symbol count after the hold, and each window is
       compared with the one ``PLATEAU_HORIZON`` windows earlier. On the
       floating-point model no setting both declares a state forced at symbol
       1,000 within 2,000 symbols and leaves every run of the acquisition set
       alone: the power stays flat for 3,000 to 6,000 symbols before the
       equalizer converges. The reset values (arm 12,288, horizon 4) restart no
       run that locks, and the first declaration can come at symbol 14,079.
       A rotated-grid statistic now declares a constellation that has
       converged off the grid, in every mode, locked or not: two trial
       slicers at +18 and -18 degrees, and two windows in a row whose better
       trial power is within ``LOCK_PWR`` and below half the decision-error
       power. On the floating-point model it fires on no run of the
       acquisition set or the other constellations in any mode. It does not
       reach the state forced at symbol 1,000, because the equalizer has not
       converged there and every trial angle slices as badly as the grid
       until lock. The miss is a known issue of the README.
     - ``top_false_acq`` (corrected test, fails), ``top_false_conv``,
       ``model_check``, ``make acquire``
   * - 20
     - A committed change of loop mode on a locked channel kept the loop state
       of the old mode, giving cycle slips (ACQ to TRK at 130 kHz) or a false
       declaration of a valid lock (AUTO to ACQ).
     - medium-high
     - A committed change of loop mode or constellation reacquires the channel
       at its pick with the delay line kept. Rate, step size and gain changes
       apply with no reacquire.
     - ``top_mode_change`` (every pair of modes at 0 Hz and at each sign of
       offset, the pairs with ACQ or TRK inside the range where those modes
       acquire and the AUTO and AUTO_GAIN1 pairs at +-130 kHz; fails, ACQ
       relocks slip or do not correlate with the input, see the README). An
       ACQ relock whose 256-symbol window reads 21 degrees off the grid holds
       a quarter-turn slip, and every 64-symbol part of it sits on the grid,
       so the test judges each part.
   * - 21
     - Ingress read a sample word in the cycle its other half was written,
       relying on the register-file macro to return the old row, which a real
       register file does not promise.
     - high
     - Whole-word writes only. An even sample waits in a per-channel stage
       register, an odd-based partition's first sample stays in a register,
       and reads of either are served from the register. The RAM wrapper
       asserts that no read meets a write, and the macro models invert a
       colliding read.
     - ``sal_ingress``, ``sal_ingress_asap7``, ``top_mix16_asap7``, the
       wrapper assertion in every test
   * - 22
     - One flop drove the sample RAM write mask to 512 macro pins, giving
       -29,349 ps of setup slack before placement.
     - medium
     - The mask is gone with the whole-word writes.
     - ``make synth``
   * - 23
     - In ``ACQ`` a 72-degree state that carries the gain-one loop's standing
       lag is never declared: 32-QAM at 30 to 40 dB and 100 to 130 kHz leaves
       9.36 degrees at the best trial angle (trial power 0.53 grid units
       squared, above ``LOCK_PWR``), and the eps-variance unlock rule accepts
       it.
     - medium
     - In gain-one form the trial points are turned back by the last
       64-symbol window's mean ``eps``, held in a 12-bit state field, with a
       first-order turn of the trial coefficients that is formed from the
       state before ``Zd`` arrives.
     - ``top_acq_lag72`` (fails, see the README), ``sal_engine``
   * - 24
     - Noise on a 128- or 256-QAM channel in ``ACQ`` or ``AUTO_GAIN1`` gives
       a 64-symbol eps variance with a median of 11,600 and 7,489 on the
       floating-point model. The larger of two windows in a row falls to
       5,829 and 3,104, below ``LOCK_VAR``, so the channel locks within 320
       symbols, and the 256-symbol sum falls to 33,461 and 16,402, below
       ``UNLOCK_VAR``. No rule declares the lock reliably.
     - high
     - The eps variance is shifted left by ``VAR_SHIFT`` (1 for 64-QAM, 2 for
       128-QAM, 0 for 16- and 32-QAM, and 3 for 256-QAM after finding 28)
       before both variance rules, so one pair of ``LOCK_VAR`` and
       ``UNLOCK_VAR`` serves every constellation. On the derivation runs of
       the model the larger of two noise windows in a row is then at least
       19,797 and every 256-symbol sum of noise at least 78,890.
     - ``top_noise_hiqam``
   * - 25
     - With ``auto_reacq`` clear, a declaration in ``AUTO_GAIN1`` leaves
       ``tracking`` set, and the next lock seeds the integrator with the mean
       ``eps`` of a tracking window (about zero), discarding a frequency
       estimate of 9.36 degrees per symbol at 130 kHz, which the tracking
       gains cannot pull back.
     - medium
     - Every declaration returns ``tracking`` to its initialization value
       (set in ``TRK``, clear in the other modes), so a declared ``AUTO`` or
       ``AUTO_GAIN1`` channel that is not reacquired runs the acquisition
       form of its loop, and its next lock seeds the integrator from a
       gain-one window. Finding 27 corrected the ``TRK`` case.
     - ``top_declare_gain1`` (fails, see the README)
   * - 26
     - A 72-degree state entered before the equalizer converges, or during the
       hold, is left to the plateau rule, whose first declaration comes at
       symbol 5,888, so the 2,000-symbol limit is not met.
     - medium
     - Same miss as finding 19.
     - ``top_false_acq`` (fails)
   * - 27
     - The specification cleared ``tracking`` at every declaration, against
       finding 25 and the initialization that sets it in ``TRK``. In ``TRK``
       with ``auto_reacq`` clear, a declaration (``sat_sum`` over
       ``SAT_LIMIT``, for example) and a relock left STATUS bit 5 reading 0
       while the channel was locked on its tracking gains.
     - medium
     - A declaration sets ``tracking`` to ``loop_mode == TRK``, its
       initialization value, in the specification, the models and the RTL.
       The lock detector asserts this at every declaration.
     - ``model_check``, ``sal_engine``. ``top_declare_gain1`` runs
       ``AUTO_GAIN1`` only, so no top-level test covers the ``TRK`` case.
   * - 28
     - With a shift of 2, noise on 256-QAM in ``ACQ`` at 5 Msym/s (model
       seeds 901, 911 and 912, 1,182 windows) gave 14 single windows at or
       below ``LOCK_VAR`` (lowest 5,019), a lowest larger of two windows in a
       row of 10,942, only 7% above ``LOCK_VAR``, and a lowest 256-symbol sum
       of 56,091. The specification claimed 12,416 and 65,608 from shorter
       runs.
     - medium-low
     - ``VAR_SHIFT`` is 3 for 256-QAM. The same runs then give a lowest
       window pair of 21,884 and a lowest 256-symbol sum of 112,182, and the
       256-QAM lock median rises to 5,720, still below ``LOCK_VAR``.
     - ``top_noise_hiqam``
   * - 29
     - The width of ``var_sum`` was not stated, and a larger shift could
       carry the shifted window variance past a field.
     - low
     - ``var64`` is at most 2^20, 2^23 after a shift of 3, and four windows
       sum to at most 2^25 in the 26-bit ``var_sum``. Every RTL path that
       carries the shifted variance (the compares with ``LOCK_VAR`` and
       ``UNLOCK_VAR`` and the sum into ``var_sum``) was checked for a shift
       of 3, and the lock detector asserts both bounds.
     - ``model_check``, ``sal_engine``
   * - 30
     - Finding 24 gave noise variances of about 8,700 and 5,050 for 128- and
       256-QAM, while the specification's table gives medians of 11,600 and
       7,489.
     - low
     - Finding 24 now quotes the table and names each statistic.
     - none (text only)
   * - 31
     - The seed latency ``L`` was sized at 8 Msym/s. A backlogged channel is
       picked once per turnaround (33 cycles in this design), and sixteen
       requests behind one in service took about 1,100 cycles longer than the
       ``L`` derived at 41.7 cycles a symbol, so the carrier would apply an
       old table entry where the solo run gets the new one.
     - high
     - ``L`` is derived from the engine's full service time per request
       (1,280 cycles at most, asserted) for seventeen requests, at one symbol
       per 33 cycles, the scheduler's shortest turnaround rather than the
       36-cycle budget: 660 symbols, and ``L = 704``. The carrier asserts
       that the entry is present and current at the seed symbol.
     - ``sal_freq_search`` (sixteen requests at once behind one in service,
       19,267 cycles worst against 23,172), ``top_search_backlog``
   * - 32
     - A 512-symbol capture on a plain 128-point grid lost about 8 dB of
       peak margin against the 1,000-symbol study that motivated the search.
     - high
     - The capture takes the caps, ``N = 256`` entries of ``D = 4`` symbols
       (1,024 symbols, 4 kbit per channel), and ``N``, ``D``, ``B`` and the
       entry scale were checked on the floating-point model over the
       acquisition set and two more seed sets with the capture formed as the
       RTL forms it.
     - ``make acquire``, the floating-point model on ``acq16``, ``acq16_b``
       and ``acq16_c``
   * - 33
     - The peak bin was unsigned, so -60 kHz at 5 Msym/s read as bin 103 and
       seeded +18.1 degrees per symbol.
     - medium
     - The bin is a signed index in natural order (bin 128 reads as -128)
       and is sign-extended before the shift.
     - ``sal_freq_search`` (a tone in every bin of both signs), the negative
       offsets of ``make acquire`` and ``top_acquire``
   * - 34
     - Staleness was keyed on the reset generation, which a reacquire or a
       commit does not advance, so a queued request of a channel committed to
       another constellation posted a meaningless seed marked current.
     - medium
     - A 10-bit search epoch per channel, advanced at every initializing
       pick, travels with capture writes, requests and table entries. The
       engine drops a stale request at the head of the queue and discards a
       stale result. A capture read is issued only while its request is
       current, so a stale read never meets a new capture write and the RAM
       needs no collision exemption, which the plan had allowed.
     - ``sal_freq_search`` (stale requests queued and in service),
       ``top_search_restart`` (two requests skipped in the queue, one given
       up in service), ``top_search_stale`` (fails on one late lock, see the
       README)
   * - 35
     - An acquisition timeout of 8,192 symbols could restart 128- and
       256-QAM runs, which may take 13,000 symbols, and every restart now
       costs a frozen search.
     - medium
     - ``ACQ_TIMEOUT`` resets to 64 windows, counted from the channel's
       initialization, so the backstop is 16,384 symbols, past the longest
       lock target of 13,000. ``PLATEAU_ARM`` is widened to 16 bits and
       resets to 12,288, so the plateau rule cannot declare before symbol
       14,079, after the 13,000-symbol lock target. A false state of an
       unlocked channel is still declared by the rotated-grid rule.
     - ``make qam`` with declarations counted. Neither rule restarts a run
       before its lock target. The 128- and 256-QAM runs that have not
       locked are declared by the plateau rule after it, because these
       constellations do not acquire (a known issue of the README).
       ``top_false_hiqam`` (a 72-degree state and tap saturation after lock
       on 64- and 256-QAM, within 2,000 symbols).
   * - 36
     - Round robin alone cannot keep an 8 Msym/s channel fed when fifteen
       slower channels receive their samples in step, in channel order. The
       front end and the scheduler each served the whole group between two
       turns of the fast channel, which fell to 5.86 Msym/s and overflowed
       its partition under the 96 Msym/s cap.
     - high
     - The front end serves first a channel that can start again as soon as
       its pass ends, and the scheduler serves first a channel whose T/2
       FIFO is full. A channel that another one has overtaken while it
       waited holds that one back, so no channel is overtaken twice and the
       wait bound stands.
     - ``top_in_phase16``, ``top_search_backlog``, ``sal_scheduler`` and
       ``sal_frontend`` (a fast channel among in-step arrivals),
       ``sal_throughput`` and ``make throughput`` (random mixes within the
       admission rules, in step and at random arrival phases),
       ``make formal``
   * - 37
     - An ``AUTO_GAIN1`` channel that locked on its seed symbol took the seed
       plus the lock window's mean, which counts the offset twice, and the
       unlock rule declared it 384 symbols later.
     - medium
     - Every window in gain-one form adds its mean to the integrator, except
       on a declaring symbol and on the seed symbol, where the seed alone
       replaces the integrator.
     - ``top_seed_lock`` (six channels locking on their seed symbol)
   * - 38
     - A write that enabled several channels, one of them with an invalid
       partition, was refused with ``PART_ERR`` for that channel and
       ``ADMIT_ERR`` for every other requested channel, although those had
       passed admission. A refused commit of several channels flagged every
       requested channel in the same way.
     - low
     - The error bits of a refused write name only the channels that failed
       a check of their own, or every requested channel when the sum exceeds
       ``RATE_CAP``. A requested channel that passed every check is refused
       with the write and sets no error bit.
     - ``regs_admission`` and ``regs_partition`` (refusals of one channel
       and of a whole write over the cap), ``top_enable_rules`` (one write of
       five channels refused for one partition, for one rate and for the
       sum)
   * - 39
     - A declaring symbol of channel 0 with a ``sat_count`` of 5 and a window
       end retired in the channel's reset cycle. It set ``DECLARED`` bit 0 and
       ``IRQ_STATUS`` bit 3, raised ``irq``, added to ``CNT_DECLARE`` and
       ``CNT_SAT`` and replaced ``MER`` and ``UPDATE_RATE``. Control and the
       context's state write tested only the generation, which advances at
       the end of the reset cycle, while the search capture and egress
       already dropped such a symbol.
     - medium
     - One rule in the package decides whether a retire is live (valid, of
       the current generation and not in its channel's reset cycle), and
       control, the counters, the context's state write, egress and the
       search capture all use it. Each of these units asserts that a stale
       retire changes nothing.
     - ``sal_control`` (retires in the reset cycle of their own channel by
       ``CHAN_RESET``, with other channels reset at once, and by a disable,
       which give 51 mismatches on the control unit before the fix). The
       context, egress and search capture are checked only by their
       assertions in the top-level tests, which were not shown to reach
       this case.
   * - 40
     - The vectoring CORDIC of the detector turns a zero input to 14,587
       (80.1 degrees). The delay line is empty after a full initialization,
       so the first ``ref_tap / 2 + 1`` symbols have a zero equalizer output,
       and the first window's mean pulls both AUTO loops towards positive
       offsets. On exact mirror pairs of echo-free 32-QAM at 22 dB and 80 to
       131 kHz (a case and its complex conjugate), the member with the
       positive offset locked first on the bit-exact model in 20 of 24 pairs
       and the other in 1 in AUTO_GAIN1, and 21 against 1 in AUTO.
     - medium
     - None in this release. A zero eps for a zero input was built and run:
       it raised the acquisition sets to 46 of 48, but ``top_acquire``,
       ``top_false_hiqam`` and ``top_seed_lock`` failed and ``make ser``
       moved from 0.16 to 0.34 dB from the floating-point model, past its
       0.3 dB limit, so the rule was left out.
     - ``top_mirror`` (six mirror pairs whose first-window eps sums must
       cancel within the detector's rounding, a known failure)
   * - 41
     - Twelve 3.8 Msym/s 16-QAM channels in AUTO with ``tr_kp`` 8 and
       ``tr_ki`` 11 to 15, eight of them fed Gaussian noise for 3.6 ms and
       then the signal. The timing integrator, bounded only by 32 bits,
       walked on the noise to beyond the loop's pull-in range (5.6% of a
       sample seen), so 27 of 32 such channels never relocked, and at the
       step clamp of 2^29 the front end wanted 8/7 of the channel's T/2
       rate against the scheduler's 9/8, so 7 of 32 overflowed their
       partitions.
     - high
     - The integrator is limited to 2^24 (0.39% of the rate), which is the
       pull-in range, so a reacquire can leave the front end alone. The
       scheduler's rate margin is 5/32, which serves the front end at its
       step limit with samples up to the pull-in range fast. A step limit of
       2^28 was built and run instead of the wider margin: it bound in the
       first symbols of most channels of the test cases and changed their
       acquisition, so ``top_acquire``, ``top_false_hiqam`` and
       ``top_seed_lock`` failed with it.
     - ``top_noise_return`` (ten noise-first channels, two of them at the
       reset ``FRONT``, overflowed on channel 2 before the fix),
       ``sal_frontend``, ``sal_fe_reduced``, ``model_check`` (both limits
       reached), ``sal_scheduler``, ``make formal``
   * - 42
     - A sink reset alone while channel X, its credits withheld, is blocked.
       ``credit_restart`` never rose, X held no credit and never sent again,
       and every other channel kept only the credits it held at the reset.
       Only ``rst_n`` restored agreement.
     - high
     - A new input, ``credit_clear``, drops the block's sink credits and
       restarts the exchange, and ``credit_restart`` stays high until no
       symbol waits on ``m_axis``, so the sink's grant of its free places
       counts every symbol it has accepted.
     - ``top_sink_reset``, ``sal_egress_restart``
   * - 43
     - One AUTO channel whose first search writes bin b, then 1,024
       ``REACQ`` writes with no seed symbol, then the same bin again. The
       carrier's check saw a table entry as new only when its value changed,
       so it took the equal rewrite for the stale entry and stopped the
       simulation at the seed symbol.
     - low
     - The search engine gives the carrier a write strobe per channel, and
       the check follows it. The product logic is unchanged.
     - ``top_seed_wrap`` (failed on the assertion before the fix),
       ``sal_freq_search`` (an equal rewrite after 1,024 initializations)
   * - 44
     - A blocked channel during a ``credit_clear`` held for 2,000 cycles,
       with a sink that raises ``m_axis_tready`` only for a valid symbol, as
       AXI4-Stream allows. The channel left its blocked state only with
       ``m_axis_tready`` high, which such a sink never gives while nothing is
       valid, so its symbols were dropped for good.
     - high
     - A blocked channel leaves its blocked state once it holds a sink credit
       and no symbol waits on ``m_axis``.
     - ``sal_egress_restart`` (channels blocked before and during a
       2,000-cycle clear, released to a sink that waits for a valid beat,
       which fails with the old rule), assertion ``blocked_leaves_with_credit``
       in every top-level test
   * - 45
     - A send and a departure from the blocked state in the first cycle of
       ``credit_clear`` were not specified, so the ``credit_restart``
       waveform could not be derived.
     - medium
     - The credits held before a clear cycle count within it, so a send can
       start and a blocked channel can leave. ``credit_clear`` takes effect
       at the end of the cycle.
     - ``sal_egress_restart`` (a send in the first clear cycle)
   * - 46
     - The outcome of a per-channel reset or a disable of a blocked channel
       was not specified.
     - medium
     - The reset ends the blocked state and clears the block timer, and
       ``BLOCKED`` clears at the end of the cycle after the reset cycle.
     - ``sal_egress_restart`` (blocked channels reset beside other blocked
       channels, a running timer and a waiting beat)
   * - 47
     - ``credit_clear`` high in the first cycle after the release of
       ``rst_n``. The section on resets promised that a credit is accepted in
       the second cycle, which the credit rules contradict.
     - low
     - The reset section excepts that case, and ``credit_ready`` is defined
       as the inverse of ``credit_restart``.
     - ``sal_egress_restart`` (a credit in the second cycle after a reset,
       with and without ``credit_clear`` in the first)
   * - 48
     - ``RATE_CAP`` above 326,404 (103.7 Msym/s) admits loads that the
       engine cannot serve when the front ends are at their step limit, and
       the 20-bit field accepts up to 1,048,575.
     - low
     - None. The register keeps its range, and the README lists the limit.
     - none
   * - 49
     - The algorithm specification let a read of a stale capture meet a
       write of the channel's next capture, which the architecture forbids.
     - low
     - The algorithm specification follows the architecture: a capture is
       read only while its request is current.
     - the RAM wrapper's collision assertion in every top-level test
