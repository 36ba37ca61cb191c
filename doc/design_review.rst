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
their own with a perfectly equalized signal. Each row below is a fault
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
       acquisition, fails, see finding 19)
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
     - Both are written as registers.
     - ``make synth`` lists inferred memories; none is over 4,096 bits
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
       equalizer converges. The reset values (arm 4,095, horizon 4) restart no
       run that locks, and the first declaration can come at symbol 5,887.
       A rotated-grid statistic now declares a constellation that has
       converged off the grid, in every mode, locked or not: two trial
       slicers at +18 and -18 degrees, and two windows in a row whose better
       trial power is within ``LOCK_PWR`` and below half the decision-error
       power. On the floating-point model it fires on no run of the
       acquisition set or the other constellations in any mode. It does not
       reach the state forced at symbol 1,000, because the equalizer has not
       converged there and every trial angle slices as badly as the grid
       until lock. The miss is a known issue of the README.
     - ``top_false_acq`` (fails), ``model_check``, ``make acquire``
   * - 20
     - A committed change of loop mode on a locked channel kept the loop state
       of the old mode, giving cycle slips (ACQ to TRK at 130 kHz) or a false
       declaration of a valid lock (AUTO to ACQ).
     - medium-high
     - A committed change of loop mode or constellation reacquires the channel
       at its pick with the delay line kept. Rate, step size and gain changes
       apply with no reacquire.
     - ``top_mode_change`` (every pair gives one reacquire and no
       declaration). An ACQ relock whose 256-symbol window reads 21 degrees
       off the grid holds a quarter-turn slip, and every 64-symbol part of it
       sits on the grid, so the test judges each part.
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
     - ``top_acq_lag72``, ``sal_engine``
   * - 24
     - Noise on a 128- or 256-QAM channel in ``ACQ`` or ``AUTO_GAIN1`` gives
       a 64-symbol eps variance of about 8,700 and 5,050, below ``LOCK_VAR``,
       so the channel locks, and ``var_sum`` of 20,000 to 35,000 never
       reaches ``UNLOCK_VAR``. No rule declares it.
     - high
     - The eps variance is shifted left by ``VAR_SHIFT`` (1 for 64-QAM, 2 for
       128- and 256-QAM, 0 otherwise) before both variance rules, so one pair
       of ``LOCK_VAR`` and ``UNLOCK_VAR`` serves every constellation. On the
       floating-point model the larger of two noise windows in a row is then
       at least 12,416 and every 256-symbol sum of noise at least 65,608.
     - ``top_noise_hiqam``
   * - 25
     - With ``auto_reacq`` clear, a declaration in ``AUTO_GAIN1`` leaves
       ``tracking`` set, and the next lock seeds the integrator with the mean
       ``eps`` of a tracking window (about zero), discarding a frequency
       estimate of 9.36 degrees per symbol at 130 kHz, which the tracking
       gains cannot pull back.
     - medium
     - Every declaration returns ``tracking`` to its initial value, so a
       declared channel that is not reacquired runs the acquisition form of
       its loop, and its next lock seeds the integrator from a gain-one
       window.
     - ``top_declare_gain1``
   * - 26
     - A 72-degree state entered before the equalizer converges, or during the
       hold, is left to the plateau rule, whose first declaration comes at
       symbol 5,888, so the 2,000-symbol limit is not met.
     - medium
     - Same miss as finding 19.
     - ``top_false_acq`` (fails)
