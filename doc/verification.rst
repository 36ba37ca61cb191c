.. ============================================================================
.. verification.rst: reference model, testbenches and test plan
.. ============================================================================

================================
Salerno-DEMOD Verification
================================

1 Approach
==========

One SystemVerilog class model, ``sal_model_pkg`` in ``dv/model``, defines the
expected output of a channel bit for bit. It was written from *Salerno-DEMOD
Per-Channel Algorithm* without reading the RTL, and it is cross-checked against
a second implementation of the same document in Python (``sal_model_ref.py``)
on random vectors. A NumPy floating-point model of the same algorithm
(``sal_float_model.py``) serves the acquisition and symbol-error-rate checks,
and the reset values of the thresholds, start-up aids and loop gains were set
on it over the acquisition set ``acq16``.

Stimulus comes from ``dv/scripts/sal_stimulus.py``, which draws QAM symbols from
fixed seeds and applies root-raised-cosine shaping, symbol-timing and sample
clock offsets, multipath, carrier offset, white noise at the specified SNR and
the receive matched filter. The case files in ``dv/tests/cases`` hold every
parameter. Sample files are generated into ``build/`` at test time.

The top-level testbench drives ``s_axis`` from per-channel paced sources,
programs the block over APB, models the sink with per-channel places, random
``m_axis_tready`` and credit returns, and checks every output symbol of every
channel against its own model instance. It builds with random initial state
and assertions on.

The register tests and the top-level tests have separate top modules,
``tb_sal_regs`` for ``regs_*`` and ``tb_sal_demod`` for ``top_*``, each built
on its own. Both instantiate one harness, ``sal_tb_harness``, which holds the
block and its ports, the clock, the watchdog and the reset sequence, and tests
reach the block as ``harness.dut``. The APB bus is the ``sal_apb_if``
interface inside the harness. It provides single accesses, back-to-back write
bursts and a master process that serves queued requests and returns the wait
states it saw. The netlist testbenches run in Icarus Verilog, which rejects
the RTL package that the harness imports, so the two of them (the X check and
the symbol test) share a port block of their own, ``sal_netlist_ports.svh``.

Random runs draw one scenario per seed with ``randomize()`` on the
``sal_scenario`` class (``dv/top/sal_scenario_pkg.sv``): enabled channels,
rates under the admission cap, constellations, loop modes, step sizes and
gains, non-overlapping partitions that can fill all 2,048 words, the sink's
credit depth and stalls, and the times of per-channel resets, commits,
re-enables and ``m_axis_tready`` stalls. The drawn scenario is printed at the
start of the log.

The false-state tests deposit a 72-degree rotation of every tap between a
channel's retire and its next pick, into the behavioural array of the context
RAM and into the channel's model at the same symbol, with
``w' = round(w e^{j72 deg})`` per tap. Nothing in the design is changed to do
so.

2 Tests
=======

The tests below are run by ``make test``. Each ends with ``PASS`` or fails.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - What it checks
   * - ``sal_fifo``, ``sal_fifo_depth1``, ``sal_rr_arbiter``,
       ``sal_rr_arbiter_n5``, ``sal_ram_*``
     - common blocks against queue and array models written in the
       testbenches, with reset in mid-traffic
   * - ``model_check``
     - the SystemVerilog model against the Python model on random vectors,
       which reach every loop mode, plateau, unlock and rotated-grid
       declarations and taps deposits turned by 72 degrees
   * - ``sal_frontend``
     - the front end against the model on sixteen channels, with per-channel
       resets at random offsets of passes, every on-time write-back of the
       timing loop compared with the model and required to reach both limits
       of the integrator and of the step, and its service rate
   * - ``sal_engine``
     - the equalizer engine with the carrier against the model, all five
       constellations, both-flags-clear symbols, saturation, phase wrap and
       every loop mode
   * - ``sal_eq_reduced``
     - the six-tap equalizer engine of the layout flow against the full
       engine with the other 42 taps and delay samples held at zero, filter
       responses and the write-backs of the six taps compared every cycle,
       with tap saturation
   * - ``sal_fe_reduced``
     - the four-channel front end of the layout flow against the full front
       end with channels 4 to 15 disabled, every T/2 output and ``t2_count``
       compared every cycle, with resets in mid-pass and random controls on
       the channels the reduced build does not serve, and write-backs at the
       integrator and step limits of the timing loop required
   * - ``sal_freq_search``
     - the frequency search unit against the class model's FFT and peak:
       random captures, a tone in every bin of both signs, full-scale
       captures, equal-power ties, requests made stale while queued and in
       service, sixteen requests at once behind one in service, and a
       rewrite equal to the entry it replaces after 1,024 initializations of
       one channel, with each write strobe matched to one request of its
       channel and each request's time to its seed checked against 1,280
       cycles per request and against ``L``
   * - ``sal_scheduler``
     - eligibility, rate credits, round robin, in-flight exclusion, the
       eligible-to-issue wait and the backlogged turnaround
   * - ``sal_egress_restart``
     - egress alone against a model of the sink credit rules and the block
       timer: restarts with and without a waiting beat, credits returned and
       symbols sent in a clear cycle, long and back-to-back clears and a
       credit in the first cycle after the restart, then a random sink, then
       a credit in the second cycle after a reset with and without
       ``credit_clear`` in the first, then channels blocked before and during
       a 2,000-cycle clear that leave on their first credit to a sink that
       waits for ``m_axis_tvalid`` but not while a beat waits, and blocked
       channels reset beside blocked channels, a running timer and a waiting
       beat. Every beat, ``credit_restart``, ``credit_ready``, ``out_credit``
       and the blocked state are checked every cycle
   * - ``sal_control``
     - the control unit against a register model written from the interface
       specification, with a stand-in scheduler and engine. Live retires
       must reach ``DECLARED``, ``IRQ_STATUS`` bit 3, ``CNT_DECLARE``,
       ``CNT_SAT``, ``MER`` and ``UPDATE_RATE``. Retires of an old
       generation and retires in the reset cycle of their own channel, by
       ``CHAN_RESET`` or by a disable, must change none of them, while a
       retire in another channel's reset cycle and one in the completion
       cycle of its own channel's reset write still count. Each pick is
       checked for its generation and initialization, and a block reset for
       ``pready`` low in reset and in the first cycle after the release, an
       access started in that cycle and the reset values
   * - ``sal_throughput``
     - ingress, the front end and the scheduler together, with a stand-in
       engine that pops the pair at the pick and retires the symbol 30
       cycles later and a sink that takes every symbol, on rate mixes within
       the admission rules drawn from a fixed seed. The first three mixes
       are sixteen channels at 6 Msym/s, fifteen at 5.86 Msym/s with the
       last at 8 Msym/s, and twelve at 8 Msym/s. The others are, in turn,
       one channel at 8 Msym/s among fifteen at one lower rate, one to
       eleven channels at 8 Msym/s with the rest at 0.5 Msym/s, sixteen
       near-equal rates within 24 rate units of a common rate (some with
       one channel at 8 Msym/s) whose arrivals drift in and out of phase,
       and random rates on two to sixteen channels scaled to 70 to 100% of
       what they can take under the cap. Each channel is paced at exactly
       twice its rate and due samples are merged one per cycle in
       round-robin order. The first arrival phase of a mix is in step,
       so that channels of one rate present their samples in channel
       order, and every further phase draws each channel's pacing phase
       and the merge pointer. The partitions, AGC and timing loop are at
       their reset values. Each run lasts 3,000 symbols of its fastest
       channel after 4,000 cycles of start-up. No overflow or discard event
       may occur, ``t2_count`` never exceeds 4, and over the measured span
       each channel's partition may grow by at most 32 samples and its
       served symbols must cover its arriving samples, two per symbol, to
       within 32 samples. CI runs ten mixes at two phases each. On the
       front end and scheduler before the backlog priority, the in-step run
       of the second mix overflows the partition of its 8 Msym/s channel
   * - ``top_smoke``
     - two channels through ``sal_demod`` against the model
   * - ``top_mix16``
     - sixteen channels at mixed rates and all five constellations totalling
       96 Msym/s, with backpressure and credit throttling, every symbol
       checked, no overflow
   * - ``top_in_phase16``
     - fifteen channels at 5.86 Msym/s and one at 8 Msym/s (95.9 Msym/s)
       without sink stalls, the equal-rate channels paced in phase so that
       their samples arrive in channel order, every symbol checked, no
       overflow
   * - ``top_solo``
     - every channel run alone gives the same output as in ``top_mix16``
   * - ``top_chan_reset``
     - per-channel resets in mid-traffic at every offset from 0 to 35 cycles
       after a slot start of the channel, with full queues, a symbol in flight
       and a beat presented, and samples in the reset cycle and the cycle
       after it; every other channel identical to its model
   * - ``top_isolation``
     - one channel fed noise, stalled past the block timeout, reset and
       reconfigured mid-stream; every other channel identical to its solo run
       and no admitted channel overflows
   * - ``top_noise_return``
     - fourteen channels at 3.8 Msym/s in 16-QAM and AUTO with ``auto_reacq``
       set and ``tr_ki`` 11 to 16, two of them at the reset ``FRONT``, with
       sink credits and ``m_axis_tready`` always available. Ten channels are
       fed complex Gaussian noise of 500 to 4,000 LSB rms for 1.2 M cycles
       and then clean 16-QAM for 1.5 M cycles, and four are fed the signal
       throughout. No sample may overflow, be discarded or dropped, every
       channel is locked at its last symbol, every noise-first channel holds
       lock from a symbol within 6,500 symbols of its first reacquire after
       the return, and every symbol matches the model
   * - ``top_tready_stall``
     - ``m_axis_tready`` held low past the block timeout at 96 Msym/s; drops
       per channel equal to ``CNT_DROP`` and no overflow
   * - ``top_slow_sink``
     - a sink returning credits at about half the channel's rate; no overflow
       and drops counted, other channels identical to their solo runs
   * - ``top_sink_reset``
     - resets of the sink alone on ``credit_clear``, with ``rst_n`` high, while
       a 4 Msym/s channel is blocked for want of credits among four channels
       at 0.6 to 2 Msym/s, with eight sink places per channel and
       ``BLOCK_TIMEOUT`` at its reset value. The clears last 4, 9 and 1
       cycles, the first with a beat waiting and ``m_axis_tready`` low and the
       second with a credit returned in its first cycle. ``credit_restart``
       must follow the clear and the waiting beat in every cycle with
       ``credit_ready`` low, and a credit in the first cycle after it falls
       must be accepted. With the sink's consumers paused, every channel must
       then fill exactly its free places, the blocked channel must send again
       within two symbol periods and 80 cycles and leave ``BLOCKED``, and the
       other channels match the model with no symbol lost
   * - ``top_commit_sweep``
     - commits swept across cycle offsets around the channel's picks, and
       shadow writes after an accepted commit; every symbol matches the model
       switched at ``APPLIED``
   * - ``regs_map``
     - reset values, access types and masks of every register, unmapped
       addresses, partial strobes and the APB wait state
   * - ``regs_admission``
     - enables and commits refused at 8.5 Msym/s, below 0.5 Msym/s and over
       the cap, pending rates in the sum, a second commit refused
   * - ``regs_partition``
     - enables refused for overlap, range and size, partition and static
       writes to enabled channels refused, repartition next to a neighbour
   * - ``regs_reset``
     - ``rst_n`` in mid-traffic and an access on every port in the first
       cycle after it ends
   * - ``regs_irq``
     - interrupt status bits raised, masked and cleared
   * - ``regs_race``
     - write-one-to-clear writes to ``OVF_FLAGS`` and ``IRQ_STATUS`` and
       clearing writes to ``CNT_OVERFLOW`` and ``CNT_DISCARD``, swept from three
       cycles before to two after the sample that sets them; the bit stays set
       and the counter reads 1
   * - ``sal_ingress``, ``sal_ingress_asap7``
     - ingress alone with sixteen partitions at odd bases, full partitions and
       overflow, every sample checked; the second on the macro models, whose
       reads of a row being written return an inverted row
   * - ``top_mix16_asap7``
     - ``top_mix16`` on the macro models, every symbol checked
   * - ``top_random_1`` to ``top_random_6``
     - one constrained-random scenario per seed, every symbol checked against
       the model
   * - ``top_quotas_full``
     - all sixteen partitions filled in one window with sink credits withheld
       and ``m_axis_tready`` low, ``CNT_OVERFLOW`` of every channel equal to a
       partition model and ``OVF_FLAGS`` set for all sixteen, and each channel
       identical to a fresh model after its reset
   * - ``top_enable_rules``
     - enables refused and admitted under traffic, each outcome read in
       ``ENABLE``, ``STATUS``, ``ADMIT_ERR``, ``PART_ERR`` and ``IRQ_STATUS``.
       An ``ENABLE`` write in the first accepting cycle after reset is
       refused for the reset rate of zero. Single channels are tried at
       partitions of 15 and 16 words, ending at word 2,049 and 2,048 and
       overlapping an enabled partition, at ``RATE_MIN`` and ``RATE_MAX``
       and one code outside each, over ``RATE_CAP``, and with a bad rate and
       a bad partition together. One write enabling five channels, one of
       them with a partition of 15 words, is refused as a whole when another
       has a rate over ``RATE_MAX``, when their sum is one over ``RATE_CAP``
       and when it is at the cap, and accepted at the cap once the partition
       is restored. After each group the refused channels send nothing, count
       their samples in ``CNT_DISCARD`` and read zero in ``SYMBOLS``, and
       every admitted channel matches the model. A channel refused only
       because another channel of its write fails must set no error bit
   * - ``top_reset_sweep``
     - per-channel resets of a backlogged 8 Msym/s channel whose write starts
       0 to 65 cycles after one of its picks, with a sample forced into the
       reset cycle. The channel's samples are held from the write until its
       registers have been read, so ``SYMBOLS``, ``SEED``, ``CNT_OVERFLOW``
       and ``CNT_DROP`` must read zero, ``CNT_DISCARD`` the samples of the
       reset cycles, ``STATUS`` enabled with an initialization pending and
       nothing blocked or committed. The resets must land at every offset
       from 0 to 32 cycles after a slot start of the channel, and an offset
       that no step reached is aimed at, up to eight times, in the slot of
       the channel's next pick. Every channel matches the model
   * - ``top_global_reset``
     - ``rst_n`` twice at 96 Msym/s, ports idle in reset and in the cycle
       after it, a held sample and an APB write in the first accepting cycle,
       a credit restart, and every later symbol checked against a fresh model
   * - ``top_acquire``
     - eight channels of the acquisition set from the reset configuration
       (offsets of both signs up to 130 kHz, timing offsets), every symbol
       checked; every channel must lock within 6,500 symbols and ``SEED``
       must match the model. The streams stop once every channel has locked
   * - ``top_false_lock``
     - a locked channel whose input turns to noise or to 16-QAM is declared
       within 2,000 symbols; a locked channel given a 72-degree taps state
       (AUTO and AUTO_GAIN1) is declared or pulled back to the grid within
       2,000 symbols and never shows lock off the grid; tap saturation is
       declared locked and unlocked and ``CNT_SAT`` matches the model; the
       bystanders are identical to their solo runs
   * - ``top_false_acq``
     - a 72-degree taps state at the first symbol after the search capture
       (symbol 1,280 at the reset ``SEARCH_START``), before the equalizer
       converges, in AUTO and AUTO_GAIN1: no 256-symbol window shown locked
       sits off the grid, and every channel locks on the grid within 6,500
       symbols. A state inside the capture would put a step into the fourth
       power that a converging equalizer never makes. A window holding a
       gain-one symbol of a channel with a carrier offset is not judged,
       because the loop's standing lag reaches the 9-degree tolerance (fails,
       see the README)
   * - ``top_mode_change``
     - every ordered pair of loop modes committed on a locked channel, at
       0 Hz along four paths and once more at each sign of offset, gives
       exactly one reacquire and no declaration before the channel locks
       again. A committed change reacquires, so a pair that starts or ends
       in ACQ or TRK runs where its modes acquire on the models: at plus and
       minus 20 kHz for the pairs with TRK, which does not lock at 80 kHz,
       and at +80 and -90 kHz for the other pairs with ACQ. The AUTO and
       AUTO_GAIN1 pairs run at plus and minus 130 kHz. A constellation
       change reacquires, and a commit of rate, step sizes or gains alone
       applies with no reacquire. A relock may be declared, and in the 256
       symbols up to 511 symbols after the channel's last lock before the
       next commit, every 64-symbol part that correlates with the input at
       0.9 or more must sit within 9 degrees of the grid (a weaker part
       holds a quarter-turn slip). Every channel has at least 512 symbols of
       stream after its last commit (fails, see the README)
   * - ``top_noise_hiqam``
     - noise alone for 6,500 symbols on channels set to 128- and 256-QAM,
       and to 32-QAM as a control, in ACQ and AUTO_GAIN1; every lock shown
       on noise must be declared within 2,000 symbols of its first locked
       symbol
   * - ``top_declare_gain1``
     - AUTO_GAIN1 with ``auto_reacq`` clear, echo-free 32-QAM at 100 to
       130 kHz; a channel that has shown lock for 128 symbols is given a
       72-degree taps state or a burst of noise and must be declared within
       2,000 symbols (a taps state may instead be pulled back to the grid as
       in ``top_false_lock``), read ``STATUS`` with tracking and locked clear
       after the declaration and run no symbol in PI form until it locks
       again, and that lock must hold for 2,000 symbols with no declaration
       and sit on the grid as in ``top_mode_change``
   * - ``top_acq_lag72``
     - ACQ, echo-free 32-QAM at 60 to 100 kHz (the gain-one loop's operating
       range at 5 Msym/s) and 30 to 40 dB; a 72-degree taps state forced
       once the channel has shown lock for 512 symbols and its last
       256-symbol window sits on the grid without a slip must be declared or
       back on the grid within 2,000 symbols as in ``top_false_lock``, and
       no later window shown locked may be off the grid (fails, see the
       README)
   * - ``top_false_conv``
     - 32-QAM in ACQ and AUTO_GAIN1 with ``LOCK_VAR`` at zero, so that no
       window qualifies for lock while ``LOCK_PWR`` still bounds the trial
       power; a 72-degree taps state forced at symbol 2,500 must be declared
       or back on the grid within 2,000 symbols as in ``top_false_lock``,
       and no channel may lock or be declared before it
   * - ``top_false_hiqam``
     - 64-QAM at 0 and +-20 kHz and 256-QAM at 0 Hz, echo-free at 30 dB: a
       72-degree taps state after lock must be declared or back on the grid
       within 2,000 symbols and never show lock off the grid, as in
       ``top_false_lock``, and tap saturation after lock must be declared
       within 2,000 symbols. 64-QAM runs the state in AUTO and AUTO_GAIN1,
       256-QAM in AUTO only, because 256-QAM does not hold a gain-one lock
       (the algorithm specification, section 5.3). 256-QAM runs at 0 Hz,
       because at +-20 kHz neither model acquires it within 12,000 symbols,
       and the floating-point model does not with the search off either
       (fails, see the README)
   * - ``top_search_backlog``
     - sixteen channels whose captures end in sixteen consecutive slots in
       channel order, the last a backlogged 8 Msym/s channel running ahead
       on its samples and paced at its own rate, and the first reacquired
       while its request is in service: every symbol matches the model,
       which applies each seed exactly at ``S + L``, ``SEED`` matches the
       model, no sample is dropped or discarded (``OVF_FLAGS``,
       ``CNT_OVERFLOW``, ``CNT_DISCARD`` and ``CNT_DROP`` read zero), and
       channels 1 to 15 are identical to solo runs of their case. The
       reacquire's landing is printed against its window
   * - ``top_search_stale``
     - enable, per-channel reset, ``REACQ``, a declaration (forced by tap
       saturation, with auto reacquire) and committed changes of loop mode
       and constellation, each landed during a capture, while the request
       is queued behind other channels' requests and while it is in
       service: every symbol matches the model, ``SEED`` matches it, the
       seed symbol seeds exactly the channels unlocked at its start, and
       every channel locks within 6,500 symbols of its last initialization.
       The channels of the group are released one at a time, so that their
       requests queue in channel order, and the run lasts until every channel has held lock
       past its seed symbol or has run 6,500 symbols past its last
       initialization without one. Each case's landing is printed against
       its window
   * - ``top_search_restart``
     - five channels whose captures end in consecutive slots in channel
       order. Channel 0 is reacquired while its request is between FFT
       stages, and channels 2 and 3 are reacquired and reset while their
       requests wait behind that of channel 1. Each restart must land inside its
       window, and the run ends once channels 1 and 4 have picked their
       seed symbols. Every symbol matches the model, ``SEED`` matches it,
       the seed symbol of a served channel seeds exactly when the channel
       was unlocked at its start, a restarted channel's seed-table entry is
       not written before its new capture ends, and no sample is dropped
       (``OVF_FLAGS``, ``CNT_OVERFLOW`` and ``CNT_DROP`` read zero, and
       ``CNT_DISCARD`` counts only the samples sent in a reset cycle). Lock
       is not required
   * - ``top_seed_wrap``
     - one clean 8 Msym/s 16-QAM channel in AUTO with ``SEARCH_START`` 0 and
       its carrier offset exactly on bin 5. The first search writes ``SEED``,
       then 1,024 ``REACQ`` writes, each applied at a pick before the next,
       bring the search epoch back to that search's value without a search
       reaching its seed symbol. The next search must apply its own entry:
       ``SEED`` after each seed symbol matches the model and shows bin 5,
       every symbol matches the model and no sample is dropped
   * - ``top_seed_lock``
     - six echo-free 64- and 128-QAM channels in AUTO_GAIN1 at 89.5 to
       114 kHz of both signs, each of which first locks at symbol 1,855, with
       ``SEARCH_START`` at 128 so that this is the seed symbol: the Python
       model first confirms the lock on the seed symbol with the search on
       and off, the window mean added there with the search off and the seed
       alone with it on. Then every symbol matches the model, ``SEED`` read
       after the seed symbol matches it, and the model's trace must show
       every earlier gain-one window adding four times its eps sum to the
       integrator, and the seed applied and the lock taken on the seed
       symbol with the integrator equal to the seed of the peak bin and no
       window mean. Both signs of bin must occur
   * - ``top_mirror``
     - six exact mirror pairs of echo-free 32-QAM at 22 dB and 85 to 131 kHz,
       each case on an even channel and its complex conjugate (offset
       negated) on the next, in AUTO_GAIN1 with the search off for 1,200
       symbols from a full initialization. Every symbol and every retire
       record match the model. On the model's trace the first
       ``ref_tap / 2 + 1`` symbols have a zero equalizer output and ``eps``
       zero, the decisions of the two members at symbol 63 are mirrored, and
       their eps sums over the first window have opposite signs and add to
       at most ``2^16 / (2 pi) * (asin(|Za - conj(Zb)| / |Za|) + ea + eb) +
       2 T``. The sum is the two loop phases after the window, which cancel
       except for the mirror error of symbol 63, because a gain-one phase
       after a symbol is that symbol's angle. ``Z`` is the equalizer output
       at symbol 63, and ``e`` is each member's ``deps`` of the algorithm
       specification, section 9.2, with ``asin(P)`` for the phasor and 0.5
       for ``dZd``. The former zero-input angle puts about seven quarter
       turns (114,688) into the sum
   * - ``top_paper``
     - ACQ mode for 20,000 symbols: every output symbol matches the model, and
       the model's phase accumulator equals the running sum of its detector
       outputs on every symbol. The model's flags, ``eps`` and ``theta`` are
       written out for ``make paper``.

2.1 Abnormal Conditions
-----------------------

Every row of the abnormal-condition table of *Salerno-DEMOD Interface*,
section 5, is reached by the tests below.

.. list-table:: Abnormal conditions and their tests
   :header-rows: 1

   * - Condition
     - Tests
   * - sample for a full partition
     - ``regs_partition``, ``regs_irq``, ``top_quotas_full``
   * - sample for a disabled channel or one in reset
     - ``top_chan_reset``, ``top_isolation``
   * - T/2 FIFO full
     - ``sal_frontend``
   * - channel without sink credit
     - ``top_mix16``, ``top_chan_reset``
   * - queue holding a symbol without a send for ``BLOCK_TIMEOUT``
       consecutive cycles
     - ``top_tready_stall``, ``top_isolation``, ``regs_irq``,
       ``top_sink_reset``, ``sal_egress_restart``
   * - retiring symbol finds its queue full
     - ``top_slow_sink``
   * - enable or commit over admission
     - ``regs_admission``, ``top_enable_rules``
   * - enable with an invalid partition
     - ``regs_partition``, ``top_enable_rules``
   * - write to ``PART`` of an enabled channel
     - ``regs_partition``
   * - tap saturation
     - ``sal_engine``, ``top_false_lock``
   * - false lock, divergence or acquisition timeout
     - ``sal_engine``, ``top_false_lock``, ``regs_irq`` (acquisition timeout
       on noise)
   * - APB access to an unmapped address
     - ``regs_map``
   * - ``rst_n`` asserted
     - ``regs_reset``, ``top_global_reset``, ``top_enable_rules``
   * - per-channel reset
     - ``top_chan_reset``, ``top_isolation``, ``top_random_*``,
       ``top_reset_sweep``
   * - reset of the sink alone (``credit_clear``)
     - ``top_sink_reset``, ``sal_egress_restart``

3 Proofs, Coverage and Mutants
==============================

``make formal`` proves three properties with SymbiYosys on a copy of the
package reduced to four channels. The scheduler's eligible-to-issue wait stays
within 64 cycles (abc pdr, unbounded), and a context's rows and state are
written only by the slot of the channel that owns it (k-induction at depth 8).
Each harness also has cover tasks, which must all be reached. Both properties
are written a second time as concurrent SVA in their modules and run in
simulation.

The third property is the scheduler's overtake bound: while a channel stays
eligible, no other channel is picked twice. Its harness builds the record from
the scheduler's ports and the rules of the scheduler section of the
architecture specification. It keeps each channel's rate credit from ``cfg``,
``chan_ctl`` and the picks on the ``pick`` port, and the in-flight flags from
the picks and retires, and derives the eligibility of every cycle from them and
from ``t2_count`` and ``out_credit``. Bit ``d`` of channel ``c``'s record is set
when ``d`` is picked while ``c`` was eligible in the cycle before and was not
picked itself, and it is cleared when ``c`` is picked or is not eligible. The
proof fails when a pick finds its bit set already, when a pick names a channel
that was not eligible in the cycle before, or when ``in_flight`` differs from
the harness flags. At four channels the fixed retire latency keeps a channel
in flight for longer than the other three take to be served, which would hide
the arbitration order, so in this harness the carrier may retire a picked
channel in any cycle after its pick, one retire per cycle.

These checks are proved by k-induction of length 8. The induction is closed by
two invariants, also proved, which state that each harness credit equals the
scheduler's credit register and that each harness record, advanced by one
cycle, equals the scheduler's blocking record. The invariants are the only
places where the harness reads inside the scheduler, and no signal of the
checks is derived from them. A second task proves the scheduler's own formal properties
under the same retire timing (abc pdr, unbounded), and the cover task reaches
a channel overtaken once by each of the other three at step 48 (depth 50).

Two deliberate test bugs were run against this harness on copies outside the
repository. With the blocking record left out of the request, the prove task
did not pass, because its induction step failed on the overtake check, and a
bounded check (abc bmc3) on a package copy whose top rate was raised to
65,535, so that credits build up sooner, found a channel overtaken twice at
step 32. With the round-robin pointer held still (a fixed priority), the
prove task passed, because the blocking record alone keeps the bound.

The overtake bound has no assertion in the scheduler, because one written
there could only restate its blocking logic. In simulation it is checked by
the ``sal_scheduler`` testbench, whose own model of eligibility counts the
picks of every other channel while a channel waits, and not by the top-level
tests.

``make coverage`` rebuilds the tests with line and cover-point coverage, merges
the data and requires 90% of the RTL's statement blocks and branches. The
tests of the known-issue list are left out, because they stop on their first
failed check before the coverage data is written.
Exclusions, each with its reason, are in ``dv/coverage/exclusions.txt``, and
cover points that no written test reaches yet are in ``dv/coverage/unmet.txt``.
The cover points of the top level include a completed search capture, a
seed applied to an unlocked channel, a stale request skipped at the head of
the queue and a stale request given up between FFT stages. ``top_search_restart``
reaches both stale cases for sure, and the ``sal_freq_search`` testbench
makes many more such requests (47 in its fixed-seed run) and checks each of
them.

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of
the RTL and runs the row's test. The rows are deliberate test bugs, drawn once
with ``shuf`` from a fixed seed, fifteen in control logic and fifteen in the
datapath. Two rows are waived as equivalent, with the reason in the table. A
row whose line was rewritten stays in the table as a comment, and a later draw
adds a row in its place.

4 Long Runs
===========

Six targets run the long acceptance sets outside continuous integration.
Every symbol of their top-level runs is checked against the model.

.. list-table:: Long runs
   :header-rows: 1

   * - Target
     - What it measures
   * - ``make acquire``
     - the sixteen channels of ``acq16`` at once (the documents' channel at
       offsets from -130 to +130 kHz, each with its own seed, start phase and
       timing offset), then the seed sets ``acq16_b`` and ``acq16_c`` where
       present: every run must lock within 6,500 symbols, lock time per
       channel, worst and median
   * - ``make ser``
     - sixteen locked channels with independent seeds at 15, 16 and 17 dB,
       about 210,000 symbols per point after lock, and the SNR at SER 1e-3 by
       linear interpolation of log10(SER) against SNR between the two points
       that bracket it, for the RTL and the floating-point model alike
   * - ``make throughput``
     - the check of ``sal_throughput`` on 100 mixes from another seed at
       four arrival phases each: the mixes and phases checked, the fullest
       partition and the lowest ratio of served to arriving symbols
   * - ``make paper``
     - the paper-mode flags of *Salerno-DEMOD Per-Channel Algorithm*, section
       9.2, by one-step comparison on every symbol of ``top_paper`` after the
       equalizer hold: the components that agree outside the fixed-point
       bound, the boundary cases, ``eps`` against its bound and the largest
       ratio of each difference to its bound
   * - ``make edge``
     - eight channels at 8 Msym/s, at +-215 and +-230 kHz around the capture
       bound of pi/18 times the rate, with and without the documents' echoes,
       in ``AUTO``, ``AUTO_GAIN1`` and ``ACQ``: the lock bit at the end of
       each run must be the outcome that the algorithm specification,
       section 4.8, states for its mode (locked in ``AUTO`` and
       ``AUTO_GAIN1``, not locked in ``ACQ``)
   * - ``make qam``
     - the other-constellation sets ``qam_set`` and ``qam_set_hi``, where every channel must lock
       within 6,500 symbols (16- to 64-QAM) or 13,000 symbols (128- and
       256-QAM) with no plateau or timeout declaration before its lock, and
       declarations are counted; then, reported only, ``acq_qam`` on the documents' channel,
       ``acq_qam_mild`` with the echoes weakened or removed, and
       ``acq_qam_set`` with the channel settings of each case file: lock per
       channel

``make paper`` takes the bit-exact state of every symbol from the Python
reference model run on the ``paper`` stimulus, after checking that its flags,
``eps`` and ``theta`` equal the class model's trace of ``top_paper`` on every
symbol. ``top_paper`` ties the RTL to the class model, because it compares the
flags and the channel state that the RTL retires with the model's on every
symbol, besides the output symbols. An independent floating-point run over the 2,000
symbols after the hold is printed as well, for information only, because the
gain-one loop carries its first flipped decision into every later symbol.

5 Netlist Simulation
====================

The netlist left by ``make synth`` is simulated in Icarus Verilog on the ASAP7
cell models and the register-file macro models. Verilator is not used on it,
because it inlines the cell instances of the flat netlist in a time that grows
faster than their number, and its build does not finish in the time and memory
of the project machine. The targets are listed below.

.. list-table:: Netlist runs
   :header-rows: 1

   * - Target
     - What it checks
   * - ``make netlist-x``
     - the netlist started from X leaves reset with every control output
       known, and ``ID`` reads its reset value
   * - ``make netlist-test``
     - the two channels of the case ``netlist`` (64-QAM and 16-QAM at
       8 Msym/s with a 20 kHz carrier offset) programmed over APB as
       ``top_smoke`` programs its channels, every ``m_axis`` beat compared
       with the model, and the symbol count, ``CNT_OVERFLOW``,
       ``CNT_DISCARD``, ``CNT_DROP`` and ``irq`` checked at the end
   * - ``make netlist-rtl``
     - the testbench and vectors of ``make netlist-test`` on the RTL in
       Verilator

The expected symbols of ``make netlist-test`` come from ``sal_model_ref.py``,
run over each channel from its raw samples, front end included, with the
register words that the testbench writes. They are generated into ``build/``
by ``dv/netlist/sal_netlist_vectors.py`` together with the sample stream.
The case holds 120 symbols per channel (about 5,600 cycles), because Icarus
Verilog runs the netlist at a few cycles per second. Samples are fed in
round-robin order, one beat every 11 cycles, which is just under two samples
per symbol period of each channel. The sink takes every beat and returns its
credit at once, so no symbol is dropped. The interleaving of
channels on ``m_axis`` depends on scheduling, and only the order within each
channel is compared.
