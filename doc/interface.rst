.. ============================================================================
.. interface.rst: ports, transfer rules, registers and resets
.. ============================================================================

================================
Salerno-DEMOD Interface
================================

1 Design
========

``sal_demod`` demodulates up to sixteen QAM channels. Samples enter on one
AXI4-Stream slave tagged with their channel in TDEST, and symbols leave on one
AXI4-Stream master tagged the same way. The sink returns one credit per free
place on a per-channel credit port. Software programs the block through APB4
and is told of events through one level interrupt. Every port runs on ``clk``
(333 MHz) and is reset by ``rst_n``.

The algorithm applied to each channel is defined in *Salerno-DEMOD Per-Channel
Algorithm*. This document defines what is seen at the ports and registers.

2 Ports
=======

The block has the ports below. Directions are seen from the block.

.. list-table:: Ports of ``sal_demod``
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock, 333 MHz
   * - ``rst_n``
     - in
     - 1
     - asynchronous active-low reset, released synchronously inside
   * - ``s_axis_tvalid``
     - in
     - 1
     - sample valid
   * - ``s_axis_tready``
     - out
     - 1
     - high whenever the block is out of reset
   * - ``s_axis_tdata``
     - in
     - 32
     - sample, I in bits 15:0 and Q in bits 31:16, two's complement
   * - ``s_axis_tdest``
     - in
     - 4
     - channel
   * - ``m_axis_tvalid``
     - out
     - 1
     - symbol valid
   * - ``m_axis_tready``
     - in
     - 1
     - sink accepts the symbol
   * - ``m_axis_tdata``
     - out
     - 32
     - symbol, see 3.2
   * - ``m_axis_tuser``
     - out
     - 1
     - lock flag of the channel after this symbol
   * - ``m_axis_tdest``
     - out
     - 4
     - channel
   * - ``credit_valid``
     - in
     - 1
     - the sink returns one credit
   * - ``credit_ready``
     - out
     - 1
     - the block accepts the credit
   * - ``credit_dest``
     - in
     - 4
     - channel of the returned credit
   * - ``credit_clear``
     - in
     - 1
     - the sink has discarded its places and asks for a credit restart, see 3.3
   * - ``credit_restart``
     - out
     - 1
     - the block holds no sink credits, see 3.3
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - APB4 byte address, bits 1:0 ignored
   * - ``pwdata``
     - in
     - 32
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes, only all-ones writes have an effect
   * - ``pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``prdata``
     - out
     - 32
     - APB4 read data
   * - ``pready``
     - out
     - 1
     - APB4 ready
   * - ``pslverr``
     - out
     - 1
     - APB4 error
   * - ``irq``
     - out
     - 1
     - level interrupt, high while a bit is set in both ``IRQ_STATUS`` and
       ``IRQ_ENABLE``, registered, so it follows a change of either by one
       cycle and answers a write in the second cycle after its completion
       cycle

3 Transfer Rules
================

3.1 Sample Input
----------------

A sample transfers in a cycle where ``s_axis_tvalid`` and ``s_axis_tready`` are
both high. ``s_axis_tready`` is low during reset and in the first cycle after
the internal reset is released, and high from then on. The channelizer is never
stalled. A sample for an enabled channel is written to that channel's partition
of the sample RAM. A sample is discarded and counted when its channel is
disabled or in a per-channel reset. A sample for a channel whose partition is
full is dropped, counted and flagged. Samples of one channel keep their order.

The block expects two samples per symbol, matched-filtered by the channelizer,
at the channel's programmed symbol rate within the timing loop's pull-in range
of 0.39% (*Salerno-DEMOD Per-Channel Algorithm*, section 2.4).

3.2 Symbol Output
-----------------

A symbol transfers in a cycle where ``m_axis_tvalid`` and ``m_axis_tready`` are
both high. Once ``m_axis_tvalid`` is high, it and the data stay stable until the
transfer, as AXI4-Stream requires. Symbols of one channel leave in order.
Symbols of different channels interleave in round-robin order among channels
that have a queued symbol and a sink credit.

.. list-table:: ``m_axis_tdata`` fields
   :header-rows: 1

   * - Bits
     - Field
   * - 11:0
     - soft I, two's complement
   * - 23:12
     - soft Q, two's complement
   * - 27:24
     - hard I level index, 0 to L-1
   * - 31:28
     - hard Q level index, 0 to L-1

Level index ``n`` means the level ``2n - L + 1`` in grid units, where ``L`` is
the constellation's number of levels per axis. Blind carrier recovery on a
square or cross grid locks at an unknown multiple of 90 degrees, which can
change at every initialization, and the symbols on ``m_axis`` carry this
ambiguity for the sink to resolve (by the differential coding or frame sync of
its FEC).

3.3 Sink Credits
----------------

Each channel sends only while it holds a sink credit, and every transfer on
``m_axis`` uses one credit of its channel. A credit transfers in a cycle where
``credit_valid`` and ``credit_ready`` are both high and returns one place of
the channel in ``credit_dest``. A channel holds at most 63 credits. The sink
must not return more.

``credit_restart`` is high during reset and in the first cycle after the
internal reset is released. ``credit_ready`` is low while it is high and high
whenever it is low, and while it is high the block holds no credits. When it falls the sink grants its free places, so the
block and its sink agree after a reset of either. A per-channel reset and a
disable keep the channel's credits.

The sink restarts the exchange without ``rst_n`` by driving ``credit_clear``
high for one or more cycles, for example while it is itself in reset and has
forgotten its places and the credits it had not returned. In every cycle in
which ``credit_clear`` is high the block drops all its sink credits at the end
of the cycle, a credit returned in that cycle included. Within that cycle the
credits held before it still count, so a send can start and a blocked channel
can leave its blocked state. ``credit_restart`` is high in every cycle
that follows a cycle in which ``credit_clear`` is high. It stays high while a
symbol waits on ``m_axis`` (``m_axis_tvalid`` high and ``m_axis_tready`` low),
and falls in the cycle after the first in which neither ``credit_clear`` is
high nor a symbol waits. A symbol that is valid on ``m_axis`` when the restart
begins stays valid, as AXI4-Stream requires, so the restart lasts until the
sink accepts it. The sink must therefore accept symbols while
``credit_restart`` is high once its own reset has ended, and it grants its
free places only after ``credit_restart`` has fallen, with the place of such a
symbol counted as used. Queued symbols are kept and wait for the new credits
like any symbol without a credit, and the block timer of section 5 runs during
the restart.

3.4 APB
-------

Every access takes one wait state: ``pready`` is high in the second cycle of
the access phase. A write takes effect at the end of the cycle in which
``pready`` is high, called its completion cycle. ``pready`` is low during reset.
An access to an unmapped address has no effect, reads zero and returns
``pslverr``. A write to an RO register has no effect and returns no error. A
write with ``pstrb`` not all ones has no effect and returns no error on every
register, a static one included, and sets no error or ``IRQ_STATUS`` bit.

4 Registers
===========

4.1 Map
-------

Global registers sit at the bottom of the map, and channel ``c`` has sixteen
words at ``0x100 + 0x40 * c``. Access types are RW (read-write), RO (read-only),
W1P (write one to pulse, reads zero), W1C (write one to clear) and RC (read the
value, cleared by any write). Bits that no field names, ``CFG0`` bit 25 among
them, read zero and ignore writes.

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x5A1D0100
     - 31:16 block identifier 0x5A1D, 15:8 major version 1, 7:0 minor
       version 0 (release 1.0, kept by its patch releases 1.0.x)
   * - 0x004
     - ``ENABLE``
     - RW
     - 0
     - 15:0 channel enabled, see 4.3
   * - 0x008
     - ``CHAN_RESET``
     - W1P
     - 0
     - 15:0 per-channel reset
   * - 0x00C
     - ``REACQ``
     - W1P
     - 0
     - 15:0 reacquire request
   * - 0x010
     - ``COMMIT``
     - W1P
     - 0
     - 15:0 commit the shadow configuration
   * - 0x014
     - ``PENDING``
     - RO
     - 0
     - 15:0 an accepted commit waits for its pick
   * - 0x018
     - ``LOCK``
     - RO
     - 0
     - 15:0 channel locked
   * - 0x01C
     - ``BLOCKED``
     - RO
     - 0
     - 15:0 channel blocked at egress
   * - 0x020
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 0 overflow, 1 admission refused, 2 partition refused, 3 declaration,
       4 channel blocked, 5 static write refused
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - 0
     - mask for ``IRQ_STATUS``, same bits
   * - 0x028
     - ``OVF_FLAGS``
     - W1C
     - 0
     - 15:0 a sample was dropped on a full partition
   * - 0x02C
     - ``ADMIT_ERR``
     - W1C
     - 0
     - 15:0 an enable or commit was refused by admission
   * - 0x030
     - ``PART_ERR``
     - W1C
     - 0
     - 15:0 an enable or partition write was refused
   * - 0x034
     - ``DECLARED``
     - W1C
     - 0
     - 15:0 a false lock or divergence was declared
   * - 0x038
     - ``RATE_CAP``
     - RW
     - 301989
     - 19:0 admission cap on the sum of rates (96 Msym/s)
   * - 0x03C
     - ``BLOCK_TIMEOUT``
     - RW
     - 1024
     - 15:0 block timeout in cycles
   * - 0x040
     - ``AGC_TARGET``
     - RW, static
     - 320000
     - 23:0 AGC output power target
   * - 0x044
     - ``LOCK_VAR``
     - RW, static
     - 10240
     - 23:0
   * - 0x048
     - ``UNLOCK_VAR``
     - RW, static
     - 49152
     - 25:0
   * - 0x04C
     - ``LOCK_PWR``
     - RW, static
     - 81920
     - 27:0
   * - 0x050
     - ``UNLOCK_PWR``
     - RW, static
     - 524288
     - 29:0
   * - 0x054
     - ``LOCK_MISC``
     - RW, static
     - 0x4004
     - 3:0 ``PLATEAU_SHIFT``, 15:8 ``ACQ_TIMEOUT``
   * - 0x058
     - ``SAT_LIMIT``
     - RW, static
     - 64
     - 15:0
   * - 0x05C
     - ``AGC_FAST``
     - RW, static
     - 0x000A0100
     - 11:0 ``AGC_FAST_LEN``, 20:16 ``AGC_FAST_SHIFT``
   * - 0x060
     - ``EQ_HOLD``
     - RW, static
     - 256
     - 11:0 symbols of equalizer hold after every initialization
   * - 0x064
     - ``PLATEAU``
     - RW, static
     - 0x00043000
     - 15:0 ``PLATEAU_ARM``, 18:16 ``PLATEAU_HORIZON``
   * - 0x068
     - ``SEARCH``
     - RW, static
     - 0x01000001
     - 0 ``SEARCH_EN``, 1 ``SEARCH_RING``, 25:16 ``SEARCH_START``

Global registers marked static can be written only while every channel is
disabled. A write while any channel is enabled is refused with ``pslverr`` and
sets ``IRQ_STATUS`` bit 5.

.. list-table:: Channel registers, offset from ``0x100 + 0x40 * c``
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``CFG0``
     - RW, shadow
     - 0x01210000
     - 15:0 ``rate``, 18:16 ``qam``, 21:20 ``loop_mode``, 24 ``auto_reacq``
   * - 0x04
     - ``CFG1``
     - RW, shadow
     - 0x0700100F
     - 4:0 ``mu_acq``, 12:8 ``mu_trk``, 19:16 ``leak``, 29:24 ``ref_tap``
   * - 0x08
     - ``CFG2``
     - RW, shadow
     - 0x07010A04
     - 3:0 ``loop_kp``, 12:8 ``loop_ki``, 19:16 ``acq_kp``, 28:24 ``acq_ki``
   * - 0x0C
     - ``ACTIVE0``
     - RO
     - same as ``CFG0``
     - active copy of ``CFG0``
   * - 0x10
     - ``ACTIVE1``
     - RO
     - same as ``CFG1``
     - active copy of ``CFG1``
   * - 0x14
     - ``ACTIVE2``
     - RO
     - same as ``CFG2``
     - active copy of ``CFG2``
   * - 0x18
     - ``PART``
     - RW, static
     - base 128c, size 128
     - 10:0 ``part_base``, 27:16 ``part_size``
   * - 0x1C
     - ``FRONT``
     - RW, static
     - 0x0010080E
     - 4:0 ``agc_shift``, 12:8 ``tr_kp``, 20:16 ``tr_ki``
   * - 0x20
     - ``CNT_OVERFLOW``
     - RC
     - 0
     - 15:0 samples dropped on a full partition
   * - 0x24
     - ``CNT_DISCARD``
     - RC
     - 0
     - 15:0 samples discarded for a disabled channel or one in reset
   * - 0x28
     - ``CNT_DROP``
     - RC
     - 0
     - 15:0 symbols dropped at egress
   * - 0x2C
     - ``CNT_DECLARE``
     - RC
     - 0
     - 15:0 declarations
   * - 0x30
     - ``CNT_SAT``
     - RC
     - 0
     - 15:0 saturated tap components
   * - 0x34
     - ``MER``
     - RO
     - 0
     - 29:0 ``pwr256`` of the last completed 256-symbol window
   * - 0x38
     - ``UPDATE_RATE``
     - RO
     - 0
     - 9:0 stop-and-go flags set in the last completed 256-symbol window
   * - 0x3C
     - ``STATUS``
     - RO
     - 0
     - 0 enabled, 1 locked, 2 blocked, 3 commit pending, 4 initialization
       pending, 5 tracking

A reacquire that a committed change of ``loop_mode`` or ``qam`` will apply is
shown by ``STATUS`` bit 3 until its pick, not by bit 4. ``MER`` is in the grid
units of 32-QAM for every constellation (the algorithm specification, section
5.1).

Channel static registers can be written only while the channel is disabled. A
write to ``PART`` while the channel is enabled is refused with ``pslverr`` and
sets ``PART_ERR`` bit ``c`` and ``IRQ_STATUS`` bit 2. A write to ``FRONT``
while the channel is enabled is refused with ``pslverr`` and sets
``IRQ_STATUS`` bit 5. The channel's symbol counters are read at
``0x500 + 8 * c`` (``SYMBOLS``, RO, the number of picks since the last enable
or reset) and ``0x504 + 8 * c`` (``APPLIED``, RO, the value ``SYMBOLS`` held just before
the last pick that applied a commit or an initialization, which is that
symbol's index counted from zero). Both are 32 bits wide and wrap.

The result of a channel's frequency search (4.6) is read at ``0x580 + 4 * c``
(``SEED``, RO). Bits 7:0 hold the peak bin as a signed index, written at the
seed symbol, and bit 8 is set when the seed was applied, which it is only to a
channel that had not locked by then. The register is cleared by a per-channel reset
and by the first symbol of every initialization, and reads zero until the seed
symbol of the new search retires. The measured carrier offset is ``bin / 4096``
cycles per symbol, which is ``bin * rate / 4096`` in the units of ``rate``.

Counters saturate at 65535. A write to a counter clears it. An event in the
completion cycle of that write is counted after the clear, so the counter then
reads 1.

4.2 Configuration and Commit
----------------------------

``qam`` codes 0 to 4 select 16-, 32-, 64-, 128- and 256-QAM. Codes 5 to 7 are
reserved and slice as 16-QAM. ``loop_mode`` 0 to 3 select ``ACQ``, ``TRK``,
``AUTO`` and ``AUTO_GAIN1`` as defined in the algorithm specification, section
4.6. ``acq_kp`` and ``acq_ki`` are the gains of the ``AUTO`` loop before lock.
``ref_tap`` selects the tap that holds the initial spike. It is odd by default
because odd delay-line positions hold the on-time samples. Values 48 to 63 are
reserved.

``CFG0`` to ``CFG2`` are shadow registers. Writing them changes nothing that the
channel uses. A ``COMMIT`` bit set for an enabled channel requests that the
shadow set be applied. The commit is checked against admission (4.4) in its
completion cycle. When it passes, the whole shadow set is copied into the
channel's pending set and ``PENDING`` bit ``c`` is set. Later shadow writes do
not reach the pending set. At the channel's next pick the pending set becomes
the active set, the scheduler's rate and the symbol's configuration switch
together, and ``PENDING`` clears. When the applied set changes ``loop_mode`` or ``qam``,
that pick also applies a reacquire initialization (4.3), unless a full
initialization is due at it. A commit is refused, with ``ADMIT_ERR`` bit
``c`` and ``IRQ_STATUS`` bit 1, when admission fails or a commit is already
pending. A refused commit changes nothing else. A commit for a disabled channel
has no effect. A write that commits or enables several channels at once is
accepted or refused as a whole. Its admission sum replaces every requested
channel's rate, its partitions must not overlap each other, and every check
uses the state before the write. The disables of a refused write still take
effect.

The error bits of a refused write name the channels that caused the refusal.
A sum over ``RATE_CAP`` sets the ``ADMIT_ERR`` bit of every requested channel.
Otherwise ``ADMIT_ERR`` is set for each requested channel whose rate is out of
range or, in a commit, whose commit is already pending, and ``PART_ERR`` is
set for each channel to be enabled whose rate passes and whose partition is
invalid. A requested channel that passes every check of its own is refused
with the write and sets no error bit. Its ``ENABLE`` or ``PENDING`` bit stays
at zero.

4.3 Enable, Reset and Reacquire
-------------------------------

Writing one to a disabled channel's ``ENABLE`` bit requests an enable. It is
checked in the completion cycle: the shadow rate must pass admission (4.4), and
the channel's partition must have a size of at least 16, lie within the sample
RAM and not overlap the partition of any enabled channel. A refused enable
leaves the bit at zero and sets ``ADMIT_ERR`` or ``PART_ERR`` bit ``c`` with
the matching ``IRQ_STATUS`` bit, admission being checked first, unless the
channel was refused only with another channel of the same write (4.2). An
accepted enable copies the shadow set into the active set, starts accepting
samples for the channel from the cycle after the completion cycle and requests
a full initialization at the channel's next pick.

Writing zero to an enabled channel's bit disables it. A disable performs the
per-channel reset below, discards a pending commit and then stops accepting
samples.

A per-channel reset (``CHAN_RESET`` bit ``c``) is applied in the cycle after its
completion cycle, called the reset cycle. Every sample of the channel accepted
at or before the reset cycle is discarded: its partition is emptied, its
front-end state returns to its reset value, its T/2 FIFO is emptied, its queued
symbols leave the queue without a transfer and its rate credit is cleared. Its
reset generation advances, so a front-end pass and an engine symbol that were
in flight are dropped when they complete. A symbol that retires in the reset
cycle itself is dropped as well, although the generation advances only at the
end of that cycle. Such a symbol is not output, writes no channel state and
changes no counter, status register or interrupt bit (``DECLARED``,
``IRQ_STATUS`` bit 3, ``CNT_DECLARE``, ``CNT_SAT``, ``MER`` and
``UPDATE_RATE`` among them). A beat valid on ``m_axis`` in the reset cycle
still completes. Samples accepted from the cycle after the reset cycle are
processed. ``CNT_DISCARD`` counts the samples that arrive in the reset
cycle, but not the partition contents that the reset empties, and symbols
removed from the queue by the reset are not counted in ``CNT_DROP``.
``SYMBOLS`` is cleared and a full initialization is requested at the next pick.
The reset clears the channel's ``LOCK`` bit and ``STATUS`` bits 1 and 5 at the
end of the reset cycle, ends its blocked state (section 5) so that ``BLOCKED``
and ``STATUS`` bit 2 clear at the end of the following cycle, and keeps ``MER``, ``UPDATE_RATE``, the ``CNT_``
counters and ``APPLIED``, which changes at the next pick. A per-channel reset
of a disabled channel has no effect beyond counting its discarded samples.

A ``REACQ`` bit requests a reacquire initialization at the channel's next pick.
It keeps the delay line and the samples in flight.

4.4 Admission
-------------

A channel's rate must lie within ``RATE_MIN = 1573`` and ``RATE_MAX = 25165``
(0.5 and 8 Msym/s at 333 MHz, in units of 2^-20 symbols per cycle). The sum
over enabled channels of their pending rate if a commit is pending, and
otherwise their active rate, with the requesting channel's rate replaced by its
new rate, must not exceed ``RATE_CAP``.

4.5 Requests Meeting at a Pick
------------------------------

The pick is the cycle in which the scheduler chooses a channel for the next
engine slot. Enable, reset, reacquire and commit requests, and a declaration
written back by the channel's previous symbol, are sampled once at the pick and
travel with the symbol. A request set at the end of cycle ``t`` is seen by a
pick in cycle ``t+1`` or later. A request set at the end of the pick cycle
itself waits for the following pick.

.. list-table:: Outcomes where requests meet
   :header-rows: 1

   * - Requests
     - Outcome
   * - commit and pick of the same channel in one cycle
     - the commit waits for the following pick
   * - reset and reacquire due at one pick
     - full initialization
   * - per-channel reset or disable and a pending commit
     - a per-channel reset keeps the pending commit, and a disable discards it
   * - APB write to a W1C bit and a hardware set of that bit in one cycle
     - the bit stays set
   * - APB write clearing a counter and an event in one cycle
     - the counter reads 1
   * - APB write to ``PART`` of an enabled channel
     - refused, partition unchanged
   * - two commits for one channel before its pick
     - the second is refused
   * - per-channel reset in the same cycle as a sample for that channel
     - the sample is discarded
   * - sample for a full partition and a front-end read of that partition in
       one cycle
     - the read frees its place first, so the sample is kept

A sample's overflow and discard events reach ``CNT_OVERFLOW``, ``CNT_DISCARD``,
``OVF_FLAGS`` and ``IRQ_STATUS`` bit 0 at the end of the second cycle after its
transfer cycle, and that cycle is the one compared with the completion cycle of
a clearing write.

4.6 Frequency Search
--------------------

A channel in ``AUTO`` or ``AUTO_GAIN1`` searches for its carrier offset after
every initialization when ``SEARCH_EN`` is set (the algorithm specification,
section 4.7). The search captures symbols 256 to 1,279 after the
initialization at the reset value of ``SEARCH_START`` while the channel
acquires as usual, and at symbol 1,983 a channel that has not locked restarts
its loop from the estimate. ``SEED`` then shows the peak bin, from which
software can read the measured offset as ``bin * rate / 4096``, and whether
it was applied. ``SEARCH_RING`` selects the ring-weighted fourth power for
channels whose eye is open before the equalizer converges.
An initialization of any kind advances the
channel's search epoch, which settles every case where it meets a search, as
the table below gives.

.. list-table:: Initialization landing during a search
   :header-rows: 1

   * - Initialization lands
     - Outcome
   * - during the capture
     - the capture restarts from the initialization, the words already
       written are overwritten by the new capture
   * - while the request waits in the queue
     - the request is dropped when it reaches the head of the queue, the
       new capture queues its own request
   * - while the request is in service
     - the engine gives the request up or discards its result, and the seed
       table keeps its entry, which belongs to an older epoch and is never
       applied
   * - after the seed was written, before the seed symbol
     - the entry belongs to an older epoch and is never applied

The initialization kinds are enable, per-channel reset, reacquire by
``REACQ`` or by a declaration, and a committed change of ``loop_mode`` or
``qam``. A commit that changes only the rate, step sizes, leak, reference
tap, gains or ``auto_reacq`` does not initialize the channel and does not
touch its search. No case changes another channel's search.

5 Flow Control and Errors
=========================

A channel has an output credit while its two-entry egress queue has room for
one more symbol. The scheduler picks a channel only with an output credit, so
a retiring symbol always finds a place unless one of the two exceptions below
applies.

A channel whose queue has held a symbol without a send for ``BLOCK_TIMEOUT``
consecutive cycles (one cycle when ``BLOCK_TIMEOUT`` is 0) is blocked. The
reset value, 1024 cycles, is shorter than the 2,667 cycles in which a 128-entry
partition fills at 8 Msym/s. While blocked,
its queued symbols and every symbol it retires are dropped and counted, it
always has an output credit, and it raises ``IRQ_STATUS`` bit 4 on entry. It
leaves the blocked state in a cycle where it holds a sink credit and no symbol
waits on ``m_axis`` (``m_axis_tvalid`` low or ``m_axis_tready`` high), so a
sink that raises ``m_axis_tready`` only for a valid symbol gets it back. A
per-channel reset or a disable ends the blocked state and clears the block
timer.

A channel whose queue is full while its partition holds at least three quarters
of its size also has an output credit. A symbol that retires into a full queue
is dropped and counted. This keeps a slow sink from overflowing the channel's
partition without ever reaching the block timeout.

.. list-table:: Abnormal conditions
   :header-rows: 1

   * - Condition
     - Outcome
     - Seen as
   * - sample for a full partition
     - dropped
     - ``CNT_OVERFLOW``, ``OVF_FLAGS``, ``IRQ_STATUS`` bit 0
   * - sample for a disabled channel or one in reset
     - discarded
     - ``CNT_DISCARD``
   * - T/2 FIFO full
     - front end skips the channel, samples wait in the partition
     - none
   * - channel without sink credit
     - symbols wait in the queue, channel not picked while its queue is full
     - none
   * - queue holding a symbol without a send for ``BLOCK_TIMEOUT``
       consecutive cycles
     - blocked, queued and retiring symbols dropped
     - ``CNT_DROP``, ``BLOCKED``, ``IRQ_STATUS`` bit 4
   * - retiring symbol finds its queue full
     - dropped
     - ``CNT_DROP``
   * - enable or commit over admission
     - refused
     - ``ADMIT_ERR``, ``IRQ_STATUS`` bit 1
   * - enable with an invalid partition
     - refused
     - ``PART_ERR``, ``IRQ_STATUS`` bit 2
   * - write to ``PART`` of an enabled channel
     - refused
     - ``pslverr``, ``PART_ERR``, ``IRQ_STATUS`` bit 2
   * - tap saturation
     - tap clamped
     - ``CNT_SAT``, lock detector
   * - false lock, divergence or acquisition timeout
     - declared, reacquired when ``auto_reacq`` is set
     - ``CNT_DECLARE``, ``DECLARED``, ``IRQ_STATUS`` bit 3
   * - APB access to an unmapped address
     - no effect
     - ``pslverr``

6 Resets
========

``rst_n`` resets the whole block asynchronously. Its release is synchronized by
two flops. While the internal reset is asserted, and in the first cycle after
its release, ``s_axis_tready``, ``m_axis_tvalid``, ``credit_ready`` and
``pready`` are low and ``credit_restart`` is high. Every register returns to its
reset value, every partition, FIFO and queue is emptied and every channel is
disabled. A sample, a credit (unless ``credit_clear`` is high in the first
cycle after the release) or an APB access in the second cycle after the
release is accepted.

A per-channel reset affects only its channel, as described in 4.3. Every other
channel's output is unchanged.

A reset of the sink alone is seen by the block on ``credit_clear``. The block
stays in operation and every channel keeps its state and its queued symbols,
while the credit exchange restarts as described in 3.3. A credit returned in
the first cycle after ``credit_restart`` falls is accepted.
