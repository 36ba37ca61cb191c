.. ============================================================================
.. architecture.rst: units, slot timing and interfaces between units
.. ============================================================================

=================================
Salerno-DEMOD Microarchitecture
=================================

1 Design
========

Sixteen channels share one datapath. Ingress buffers each channel's samples in
its partition of one sample RAM. A time-shared front end turns them into T/2
samples. The scheduler picks one channel per three-cycle engine slot, the
context manager fetches that channel's context, the equalizer engine updates and
applies its 48 taps, and the carrier and slicer pipeline derotates, decides,
forms the stop-and-go update and advances the phase loop. Egress queues each
channel's symbols and sends them to the sink. Control holds the registers.

::

   s_axis --> Ingress ---> Front end ---> T/2 FIFOs --+
              sample RAM   AGC, Farrow,               |
                           Gardner, NCO               v
                                      Scheduler --> Context manager <------+
                                                    context RAM, state,    | rows, state
                                                    row prefetch           |
                                                          |                |
                                                          v                |
                                     Equalizer engine --> Carrier and slicer --> Egress --> m_axis
                                                                                   ^
   APB <--> Control: registers, counters, interrupt                 credits -------+

.. list-table:: Units
   :header-rows: 1

   * - Unit
     - Module
     - State it owns
   * - Ingress
     - ``sal_ingress``
     - 2048 x 32 sample RAM, partition pointers
   * - Front end
     - ``sal_frontend``
     - front-end state of 16 channels, T/2 FIFOs
   * - Scheduler
     - ``sal_scheduler``
     - slot phase, rate credits, in-flight flags, round-robin pointer
   * - Context manager
     - ``sal_context``
     - 48 x 960 context RAM, state array, row prefetch stages
   * - Equalizer engine
     - ``sal_equalizer``
     - nothing between slots
   * - Carrier and slicer
     - ``sal_carrier``
     - nothing between symbols
   * - Frequency search
     - ``sal_freq_search``
     - capture RAM, request queue, FFT work memory, seed table
   * - Egress
     - ``sal_egress``
     - per-channel queues, sink credits, block timers
   * - Control
     - ``sal_control``
     - registers, shadow, pending and active configuration, counters

The shared types are in ``sal_pkg``. ``sal_cfg_t`` is the one configuration
struct and every unit that needs configuration takes it whole. Request and
response structs are passed to units as type parameters.

The active configuration is held in Control rather than in the state array, so
that one register set serves the scheduler and the engine. Control resolves the
configuration of a symbol at its pick and it travels with the symbol in the
slot header.

2 Engine Slot
=============

The scheduler owns a free-running slot phase counter (0, 1, 2). A pick is
registered at the end of a phase-2 cycle, so ``pick.valid`` is high only in
phase-0 cycles. The pick cycle ``P`` is that phase-0 cycle. The channel's
in-flight flag is set and its rate credit charged at the same clock edge.

.. list-table:: Slot timeline for one symbol, ``S = P + 3``
   :header-rows: 1

   * - Cycle
     - Event
   * - ``P - 1``
     - eligibility evaluated, round-robin choice registered at the end
   * - ``P``
     - ``pick`` valid; Control presents ``pick_ctl`` and applies the pick at
       the end of ``P``; context RAM read of row 0, state read, T/2 pop
   * - ``P + 1``, ``P + 2``
     - context RAM reads of rows 1 and 2, initialization substituted
   * - ``S``
     - ``slot`` header valid (one cycle); row 0 presented to the engine
   * - ``S + 1``, ``S + 2``
     - rows 1 and 2 presented
   * - ``S + 12``
     - ``filter_rsp`` valid: equalizer output ``Z`` and saturation count
   * - ``S + 27``
     - ``retire`` valid: symbol to egress, state to the state array, in-flight
       flag cleared at the end of the cycle
   * - ``S + 29``
     - earliest eligibility of the same channel
   * - ``S + 33``
     - earliest next slot start of the same channel

A lone backlogged channel is therefore turned around in 33 cycles, against the
limit of 36. Retiring one cycle later still gives 33, and retiring by ``S + 30``
gives 36.

The engine writes each updated tap row and shifted delay row back to the
context RAM a fixed number of cycles after it reads the row. The next read of
the same channel's rows is at least 30 cycles later, so no bypass is needed.
A channel's context RAM rows and state entry are written only by its own
in-flight symbol, which is checked by assertion and proved formally.

3 Interfaces
============

Every unit has ``clk`` and ``rst_n`` (the synchronized internal reset). Port
widths come from ``sal_pkg``.

.. list-table:: Signals between units
   :header-rows: 1

   * - Signal
     - Type
     - From
     - To
     - Timing
   * - ``cfg``
     - ``sal_cfg_t``
     - Control
     - all
     - registered, active configuration
   * - ``chan_ctl``
     - ``chan_ctl_t``
     - Control
     - all
     - ``active``, one-cycle ``chan_reset`` in the reset cycle, ``gen``
       advanced at the end of the reset cycle
   * - ``sample_req``
     - ``sample_req_t``
     - Front end
     - Ingress
     - pops one sample of the channel; only when ``avail`` was set
   * - ``sample_rsp``
     - ``sample_rsp_t``
     - Ingress
     - Front end
     - valid exactly ``SAMPLE_RD_LATENCY`` (2) cycles after the request
   * - ``avail``, ``fill_high``
     - 16 bits each
     - Ingress
     - Front end, Egress
     - registered; a sample not yet requested exists; partition at least
       three quarters full
   * - ``ingress_events``
     - ``ingress_events_t``
     - Ingress
     - Control
     - one-cycle pulses
   * - ``t2_count``
     - 16 x 3 bits
     - Front end
     - Scheduler
     - registered FIFO occupancy
   * - ``t2_pop``
     - ``t2_pop_req_t``
     - Context manager
     - Front end
     - pops two samples, only when ``t2_count`` allowed it
   * - ``t2_pair``
     - ``t2_pair_t``
     - Front end
     - Context manager
     - registered, valid the cycle after ``t2_pop``
   * - ``out_credit``
     - 16 bits
     - Egress
     - Scheduler
     - registered
   * - ``pick``
     - ``pick_t``
     - Scheduler
     - Context manager, Control, Egress
     - phase-0 cycles only
   * - ``pick_ctl``
     - ``pick_ctl_t``
     - Control
     - Context manager
     - combinational in the pick cycle
   * - ``slot``
     - ``slot_t``
     - Context manager
     - Equalizer, Carrier
     - valid in cycle ``S`` only
   * - ``row_rd``
     - ``row_rd_t``
     - Context manager
     - Equalizer
     - row ``r`` in cycle ``S + r``
   * - ``row_wb``
     - ``row_wb_t``
     - Equalizer
     - Context manager
     - three consecutive cycles per slot
   * - ``filter_rsp``
     - ``filter_rsp_t``
     - Equalizer
     - Carrier
     - valid in cycle ``S + 12``
   * - ``retire``
     - ``retire_t``
     - Carrier
     - Context manager, Scheduler, Egress, Control
     - valid in cycle ``S + 27``
   * - ``egress_events``
     - ``egress_events_t``
     - Egress
     - Control
     - drop counts per cycle, blocked state
   * - ``search_epoch``
     - 16 x ``epoch_t``
     - Context manager
     - Frequency search
     - registered, advanced in the cycle the slot of an initializing pick
       leaves the context manager
   * - ``capture_wr``
     - ``capture_wr_t``
     - Carrier
     - Frequency search
     - valid with ``retire``, one capture word
   * - ``seed_table``
     - 16 x ``seed_entry_t``
     - Frequency search
     - Carrier
     - registered
   * - ``seed_written``
     - 16 bits
     - Frequency search
     - Carrier
     - registered, a channel's bit high for one cycle per write, as the
       written entry first shows on ``seed_table``, read by assertions only

A symbol is stale when its ``gen`` differs from ``chan_ctl.gen`` of its channel
at retire, or when it retires in its channel's reset cycle (the generation
advances only at the end of that cycle). A stale symbol clears its channel's
in-flight flag and does nothing else: no state write, no output and no count.

4 Front End
===========

One pass starts per cycle. A round-robin picker chooses among channels that
are active and not in reset, have a raw sample waiting or a second output due
(``need = 0``), have fewer than four samples in their T/2 FIFO, and have no
pass in flight. A pass reads the channel's state, pops at most one raw sample,
runs the AGC, interpolator, detector, loop and NCO of the algorithm, writes the
state back and pushes at most one T/2 sample within 14 cycles. Because a
channel is never picked while its pass is in flight, its output depends only on
its own sample sequence. A pass whose generation is stale when it completes
writes nothing and pushes nothing. Each channel's ``agc_count`` is compared with ``AGC_FAST_LEN`` beside its
state, so the AGC stage only selects between two shifts.

A channel that is eligible in the cycle after its pass ends, or has stayed
eligible since, has work queued behind its pass. Such channels are picked
ahead of the others, in round-robin order among themselves. The plan used
round robin alone, which cannot sustain 8 Msym/s. A channel's passes are at
least 16 cycles apart, and at 8 Msym/s it needs one every 20.8 cycles, while
round robin may pass a waiting channel over once per other channel. When the
samples of channels of one rate arrive in channel order, as a channelizer that
sends its channels in turn delivers them, the pointer moves with the arrivals
and a channel outside that group is picked once per arrival round. Fifteen
channels at 5.86 Msym/s held an 8 Msym/s channel to one pass every 28.4
cycles in this way, and its partition overflowed. The priority keeps the wait
bound of round robin, because no other channel can be picked twice within 16
cycles, so a waiting channel is picked within 15 cycles in either class.

The number of channels the front end serves is set by its parameter
``NUM_FE_CHANNELS``, which defaults to ``NUM_CHANNELS``, so the block always
holds the full front end. A front end of fewer channels is built from the same
RTL only to lay the unit out on its own, because the full unit is over the
machine's limit. Its ports keep their sixteen-channel types, the channels
above the parameter hold no state and are never picked, and their
``t2_count`` reads zero. The layout flow builds it with four channels.

5 Scheduler
===========

A channel is eligible when it is active and not in reset, has at least two T/2
samples, has an output credit, is not in flight and holds at least one rate
credit. Each cycle an active channel's rate credit grows by
``rate + (rate >> 3) + (rate >> 5)`` and is capped at four symbols, and a pick
in the same cycle then charges one symbol. The margin of 5/32 over the
programmed rate covers the front end at its step limit, which produces T/2
samples at 8/7 of its raw sample rate, with raw samples up to the 0.39% of the
timing loop's pull-in range fast (1.147 of the programmed rate), and the
truncation of both shifts at the lowest rate. At the admission cap of 96
Msym/s that demand comes to 110.1 Msym/s, within the engine's 111. The credit of a channel that is not active, or
is in its reset cycle, is zero. The round-robin order passes
an eligible channel over at most once per other channel, so its slot starts
within 15 slots of its becoming eligible plus the slot alignment and prefetch,
at most 53 cycles against the limit of 64.

Channels with a full T/2 FIFO are backlogged and are picked ahead of the
others, in round-robin order among themselves. An 8 Msym/s channel needs a
symbol every 41.7 cycles, and with its turnaround of 33 cycles it can wait
only 8.7 cycles per symbol on average, while round robin allows 15 slots.
In the plan's round robin alone, fifteen channels that became eligible in
step were each served between two picks of a backlogged 8 Msym/s channel,
which then got one symbol every 57 cycles. The priority never lets a channel
pass another twice in one wait. For every eligible channel the scheduler
records the channels charged since it became eligible, and those channels are
not picked while it stays eligible. The channel that has waited longest is
never held back this way, so a slot is never left empty while a channel is
eligible, and the bound of one pass-over per other channel and 53 cycles
holds as before. The unit test ``sal_throughput`` runs ingress, the front
end and the scheduler on random mixes within the admission rules, in step
and at random arrival phases, and checks that no partition overflows or
builds up a backlog while the phases walk.

6 Context Manager
=================

The context RAM holds three rows per channel (row ``r`` of channel ``c`` at
address ``3c + r``), each with taps ``16r`` to ``16r + 15`` and delay samples
``16r`` to ``16r + 15``. The state array holds ``chan_state_t`` per channel in
flops. At a pick the context manager reads the rows, reads the state entry and
pops the two new T/2 samples.

The plan held the prefetched context in a ping-pong buffer of two full
contexts. The engine reads each row in exactly one cycle of its slot, and the
next slot's copy of the same row is read three cycles later, so a full second
half is never occupied. Each row instead passes two 960-bit register stages,
the RAM output register and the stage that substitutes the initial values.
The prefetch of slot ``n + 1`` still overlaps slot ``n`` as planned, with about
a third of the flops of two halves. When
the pick applies an initialization it substitutes the initial taps, state and,
for a full initialization, a zero delay line, as the algorithm defines. At
retire it writes the returned state, unless the symbol is stale.

7 Equalizer Engine
==================

In slot cycles 0, 1 and 2 the engine takes one row each. Sixteen update lanes
apply the pending update to the row's taps with leakage and 18-bit saturation,
and sixteen filter lanes multiply the updated taps by the shifted delay line.
The shifted row ``r`` takes its two newest samples from row ``r - 1`` (or the
two fresh samples for row 0), so the filter lanes run a fixed number of cycles
behind the update lanes. Products are registered before an adder tree, and the
three row sums are accumulated into ``Z``.

The engine size is set by two parameters of ``sal_equalizer``, listed below.
They default to the ``sal_pkg`` values, so the block always holds the full
engine. A smaller engine is built from the same RTL to lay the unit out on its
own, and its port types shrink with the parameters.

.. list-table:: Equalizer size parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Allowed values
   * - ``ROW_TAPS``
     - 16
     - 2 to 16 lanes per row
   * - ``NUM_TAPS``
     - 48
     - ``ROW_TAPS`` times 2 or 3 rows

The adder tree keeps its sixteen inputs, and the inputs of missing lanes are
tied to zero. With three rows the filter response stays 12 cycles after the
slot start, and a reduced engine serves fewer taps per slot. With two rows it
comes one cycle earlier, which the carrier does not allow for, so such an
engine is only laid out. The layout flow builds the equalizer unit with three
rows of two lanes (six taps).

8 Carrier and Slicer
====================

The phasor CORDIC starts from ``theta`` in the slot header at slot start and
runs in the shadow of the filter. When ``Z`` arrives it is derotated, sliced,
and in parallel the rotated decision and beta form the flags and gated error
while the detector product and the vectoring CORDIC form ``eps``. Beside the
slicer, two trial slicers take ``Zd`` turned by +18 and -18 degrees, less the
gain-one lag, and form the trial powers of the rotated-grid statistic. Their
four coefficients are formed from the lag in the state while the filter runs,
so ``Zd`` meets eight products and the trial latency is unchanged. The phase
loop and lock detector then produce the next state, and the symbol retires.

Every choice that depends only on the channel's state and configuration is
made at slot start and carried in the slot header: the loop form and its
gains, the lock statistic of the mode, the equalizer hold (``age`` against
``EQ_HOLD``) and whether the plateau rule is armed. The arming test subtracts
``H`` from ``acq_windows`` in a field one bit wider. A borrow means that fewer
than ``H`` windows have passed and leaves the rule disarmed, and otherwise the
difference times 256 is compared with ``EQ_HOLD + PLATEAU_ARM``. This is the
algorithm's condition in one subtraction, one addition and one compare. The
decision-error power is shifted by the constellation's ``PWR_SHIFT`` and
clamped in one extra stage of the flag pipeline, which uses two of the spare
cycles before the pending update is needed, so the retire latency of 27 cycles
and the turnaround of 33 are unchanged. The state array
grew by 102 bits per channel for ``pwr_hist`` and ``age``, and by 58 bits more
for the rotated-grid statistic (``trial_pos64`` and ``trial_neg64`` of 28 bits
each and the 2-bit ``trial_run``), and by 12 bits more for the gain-one lag
(``eps_mean``).

8.1 Frequency Search
--------------------

The carrier forms the ring-weighted fourth power of ``Z`` beside the detector
in a pipeline of its own (``sal_search_capture``): the squares and the ring
index product, then the fourth-power products, then the weight and the
capture sum, each product registered before it is combined. It reads the
capture sum and the three pending entries from the slot header and returns
them in the next state, and the symbol that completes a capture word sends
it with its retire on ``capture_wr``. The retire latency and the turnaround
do not change.

``sal_freq_search`` writes the words into a 1,024 x 64 capture RAM (row
``64c + word`` for channel ``c``), and the word that ends a capture also
pushes ``{channel, epoch}`` into a sixteen-entry request queue. One engine
serves the queue in order. It drops a head entry whose epoch is no longer
the channel's current epoch, and for a current one reads the channel's 64
words, loads the FFT work memory, runs the eight stages through one butterfly
pipeline at one butterfly per cycle, and feeds the squared magnitudes of the
last stage to a running maximum. The work memory is two banks of 128 entries,
an entry's bank being the parity of its index, so the two operands of every
butterfly, and its two results, fall in different banks. Each stage drains
its pipeline before the next stage reads. When the peak is known and the
request is still current, the engine writes the channel's seed-table entry.
The service time of one request is at most 1,280 cycles, which the seed
latency of the algorithm specification, section 4.7.7, relies on and the unit
testbench measures.

The plan let a read of a stale capture meet a write of the same channel's new
capture on one row and exempted such reads from the RAM wrapper's collision
check. The engine instead issues a capture read only while its request's
epoch is the channel's current epoch, and gives the request up at once
otherwise. A new capture is written only after an initialization that
advanced the epoch, so no capture read ever meets a write, and the
wrapper's check needs no exemption. The register files define no result for
such a read, and an exemption would have left the check unable to catch a
real collision.

At the seed symbol the carrier reads the channel's seed-table entry a few
stages before retire and writes the seed into the retiring state, so the
state array keeps its one writer. An assertion checks that the entry is
valid and carries the slot's epoch.

9 Egress
========

Each channel has a two-entry queue. Sends pick round-robin among channels with
a queued symbol and a sink credit, one beat per cycle, into a registered
``m_axis`` output stage. Block timers, drops and the credit restart follow the
interface specification.

The sink's ``credit_clear`` goes straight to egress, which clears every sink
credit count at the edge that ends a cycle in which it is high. Sends, queues
and block timers carry on meanwhile. ``credit_restart`` is one flop, set by
reset or by ``credit_clear`` and held while a beat waits on ``m_axis``, and
``credit_ready`` is its inverse.

10 Memories
===========

.. list-table:: Memories
   :header-rows: 1

   * - Memory
     - Organization
     - ASAP7 macro
   * - Sample RAM
     - 1024 x 64, two samples per word, whole-word writes
     - 8 x ``fakeregfile_128x64``
   * - Context RAM
     - 48 x 960
     - 15 x ``fakeregfile_64x64``
   * - Capture RAM
     - 1024 x 64, four entries per word, whole-word writes
     - 8 x ``fakeregfile_128x64``
   * - FFT work memory
     - two banks of 128 x 64, one complex value per word
     - 2 x ``fakeregfile_128x64``

All four sit behind ``sal_ram_1r1w``. The state array, row prefetch stages,
front-end state, T/2 FIFOs and queues are flops.

A register file defines no result for a read of the row being written, so no
read may meet a write on one row. Ingress writes the sample RAM only in whole
words. An even sample waits in its channel's stage register until the odd
sample of its word arrives, and the first sample of a partition with an odd
base is kept in a register of its own and never written, because the other
half of that word belongs to the neighbouring partition. A read of a sample
held in either register is served from it and skips the RAM. The RAM wrapper
asserts that a read and a write never meet on one row, and the simulation
models of the macros return an inverted row on such a read, so a missed case
also fails the model comparison. The context RAM needs no such measure,
because a channel is never picked while in flight and its rows are written
back well before its next prefetch.
