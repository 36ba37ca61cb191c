.. ============================================================================
.. algorithm.rst: bit-exact per-channel algorithm
.. ============================================================================

=====================================
Salerno-DEMOD Per-Channel Algorithm
=====================================

1 Overview
==========

Every channel runs the same integer algorithm on its own state. The output of a
channel depends only on its own input sample sequence, its configuration and the
instants at which its configuration, reset and reacquire requests are applied.
This document defines each step to the bit so that a reference model can match
the RTL exactly. It follows the rotational decision-directed carrier recovery
and rotational stop-and-go blind equalizer of *A Rotational Decision-Directed
Joint Algorithm of Blind Equalization Coupled with Carrier Recovery for 32-QAM
Demodulation* (Song and Hwang), sections 2.1 and 2.2, with a timing-recovery
front end, an AGC and a lock detector added.

The input is assumed to be matched-filtered by the channelizer upstream, so it
carries raised-cosine pulses at two samples per symbol.

1.1 Notation
------------

All quantities are two's complement integers unless marked unsigned.

.. list-table:: Operators
   :header-rows: 1

   * - Operator
     - Meaning
   * - ``a >>> n``
     - arithmetic shift right, rounding towards minus infinity
   * - ``round(a, n)``
     - ``(a + 2^(n-1)) >>> n`` for ``n > 0``, and ``a`` for ``n = 0``
   * - ``satN(a)``
     - ``a`` clamped to ``[-2^(N-1), 2^(N-1) - 1]``
   * - ``wrapN(a)``
     - ``a`` modulo ``2^N``, read back as an N-bit value
   * - ``sgn(a)``
     - the sign bit of ``a``, so ``sgn(0)`` is positive

Every intermediate value is held at full precision unless a step names a width.
Complex values are written with ``.i`` and ``.q`` parts.

2 Front End
===========

The front end turns raw samples at about two per symbol into T/2 samples at
exactly two per symbol. It runs in passes. A pass consumes at most one raw
sample and produces at most one T/2 sample.

2.1 State
---------

.. list-table:: Front-end state per channel
   :header-rows: 1

   * - Field
     - Width
     - Reset value
   * - ``gain``, AGC gain, unity at 16384
     - 18 unsigned
     - 16384
   * - ``h0`` to ``h3``, AGC output history, ``h0`` newest
     - 12 + 12 each
     - 0
   * - ``frac``, NCO fraction
     - 32 unsigned
     - 0
   * - ``need``, raw samples to consume before the next output
     - 2 unsigned
     - 1
   * - ``on_time``, next output is an on-time sample
     - 1
     - 1
   * - ``prev``, last on-time output
     - 12 + 12
     - 0
   * - ``mid``, last mid output
     - 12 + 12
     - 0
   * - ``integ``, timing loop integrator
     - 32
     - 0
   * - ``step_adj``, NCO step correction
     - 32
     - 0
   * - ``agc_count``, raw samples taken since the channel's reset
     - 12 unsigned
     - 0

A pass runs when ``need > 0`` and a raw sample is waiting, or when ``need = 0``.
The front end also requires room for one sample in the channel's T/2 FIFO.

2.2 AGC
-------

When ``need > 0`` the pass takes the raw sample ``x`` (16-bit I and Q) and
applies the gain::

    a.i   = sat12(round(x.i * gain, 14))
    a.q   = sat12(round(x.q * gain, 14))
    p     = a.i^2 + a.q^2
    err   = AGC_TARGET - p
    shift = (agc_count < AGC_FAST_LEN) ? AGC_FAST_SHIFT : agc_shift
    gain' = min(max(gain + round(err, shift), 1), 2^18 - 1)
    agc_count' = min(agc_count + 1, 4095)

The history shifts (``h3 = h2``, ``h2 = h1``, ``h1 = h0``, ``h0 = a``) and
``need`` decreases by one. The gain used for ``a`` is the gain before this
update. ``AGC_TARGET``, ``AGC_FAST_LEN`` and ``AGC_FAST_SHIFT`` are global and
``agc_shift`` is per channel.

The gain step is rounded because a truncated step ignores every error from 0
to ``2^shift - 1``, which holds the output power about 20% below the reset
``AGC_TARGET`` at ``agc_shift`` 17.

The first ``AGC_FAST_LEN`` raw samples after a channel's reset or enable use
the shorter fast-start shift, so that the gain reaches the signal level (about
0.2 of unity on the documents' channel) before the equalizer and the carrier
loop depend on it. A reacquire does not restart the count, because it leaves
the front end alone. ``AGC_FAST_LEN = 0`` disables the fast start.

2.3 Cubic Farrow Interpolator
-----------------------------

When ``need`` is zero after the AGC step, the pass produces one T/2 sample. The
interpolant lies between ``h2`` and ``h1`` at the fraction ``mu = frac[31:16]``
(unsigned, 16 bits). It is the cubic Lagrange polynomial through ``h3``, ``h2``,
``h1`` and ``h0`` at positions -1, 0, 1 and 2, evaluated six times too large in
Horner form and then divided by six. Each component is computed alone::

    t3 = -h3 + 3*h2 - 3*h1 + h0
    t2 =  3*h3 - 6*h2 + 3*h1
    t1 = -2*h3 - 3*h2 + 6*h1 - h0
    a2 = t2 + ((t3 * mu) >>> 16)
    a1 = t1 + ((a2 * mu) >>> 16)
    a0 = 6*h2 + ((a1 * mu) >>> 16)
    y  = sat12(round(a0 * 10923, 16))

``y`` is pushed into the channel's T/2 FIFO.

2.4 Gardner Detector and Timing Loop
------------------------------------

Outputs alternate between on-time and mid samples, starting with an on-time
sample. For a mid output, ``mid = y``. For an on-time output::

    e        = mid.i * (y.i - prev.i) + mid.q * (y.q - prev.q)
    E        = e * 2^16
    integ'   = min(max(integ + (E >>> tr_ki), -TR_INTEG_LIMIT), TR_INTEG_LIMIT)
    step_adj'= min(max((E >>> tr_kp) + integ', -TR_STEP_LIMIT), TR_STEP_LIMIT)
    prev     = y

A positive ``e`` means the outputs are late. ``on_time`` toggles after every
output. ``tr_kp`` and ``tr_ki`` are per channel.

.. list-table:: Timing-loop limits
   :header-rows: 1

   * - Constant
     - Value
     - Per output
   * - ``TR_INTEG_LIMIT``
     - 2^24
     - 1/256 of a raw sample, 0.39% of the rate
   * - ``TR_STEP_LIMIT``
     - 2^28
     - 1/16 of a raw sample

The integrator limit is the loop's pull-in range. Samples whose rate differs
from twice the symbol rate by less than 0.39% are tracked, and from either
limit the loop pulls a signal at the programmed rate back in, at the reset
``FRONT`` values and at ``tr_ki`` 11 to 15. On noise the Gardner error has no
restoring tendency, so the integrator wanders, and the limit keeps it inside
that range. A reacquire therefore leaves the timing loop alone, and a channel
whose signal returns after noise is pulled in by its own loop.

The step limit bounds the rate at which the front end produces T/2 samples at
16/15 of the rate of its raw samples, whatever they carry and at every
``FRONT`` value. This lies inside the one-eighth margin of the scheduler's
rate credit, so a channel whose samples arrive at its programmed rate never
backs up into its partition.

2.5 NCO
-------

After every output the NCO advances by one input sample minus the correction.
``step_adj`` is the value after the loop update when the output was on-time,
and the held value when it was a mid sample::

    s     = frac + 2^32 - step_adj
    need' = s >> 32          (0, 1 or 2)
    frac' = wrap32(s)

A ``need`` of zero means the next output is produced without a new raw sample.

3 Equalizer
===========

3.1 Context
-----------

.. list-table:: Equalizer context per channel
   :header-rows: 1

   * - Field
     - Format
   * - taps ``w[0..47]``
     - 18-bit I and Q, unity at 65536
   * - delay line ``x[0..47]``
     - 12-bit I and Q T/2 samples, ``x[0]`` newest
   * - pending gated error ``g``
     - 16-bit I and Q
   * - pending flags ``f.i``, ``f.q``
     - 1 bit each
   * - pending step ``mu`` and leak ``leak``
     - 5 and 4 bits unsigned

3.2 Tap Update
--------------

Slot ``k`` first applies the update produced by symbol ``k-1`` to every tap,
using the delay line ``x(k-1)`` that symbol ``k-1`` was filtered with. When both
pending flags are clear, the taps do not change at all, so neither the LMS term
nor the leakage moves a tap while adaptation is stopped. Otherwise, for every
tap ``j``::

    d.i  = round(g.i * x[j].i + g.q * x[j].q, mu)
    d.q  = round(g.q * x[j].i - g.i * x[j].q, mu)
    l.i  = (leak = 0) ? 0 : w[j].i >>> leak
    l.q  = (leak = 0) ? 0 : w[j].q >>> leak
    w[j].i' = sat18(w[j].i - l.i - d.i)
    w[j].q' = sat18(w[j].q - l.q - d.q)

This is ``w = w - 2^-mu * g * conj(x)`` with leakage. Every tap component whose
value was clamped counts once in the slot's saturation count (0 to 96).

3.3 Delay Line and Filter
-------------------------

Each slot pops two T/2 samples, ``n0`` first and then ``n1``. The new delay line
is ``x(k)[0] = n1``, ``x(k)[1] = n0`` and ``x(k)[j] = x(k-1)[j-2]`` for ``j``
from 2 to 47. The filter uses the updated taps::

    acc.i = sum over j of (w[j].i * x[j].i - w[j].q * x[j].q)
    acc.q = sum over j of (w[j].i * x[j].q + w[j].q * x[j].i)
    Z.i   = sat16(round(acc.i, 12))
    Z.q   = sat16(round(acc.q, 12))

The sums are exact, so their order does not matter.

4 Carrier Recovery and Slicer
=============================

4.1 Phase and Phasor
--------------------

The phase ``theta`` is a 24-bit binary angle whose full circle is ``2^24``. It
wraps, and the wrap is normal operation. The phasor is generated from
``a = theta[23:8]``, a 16-bit angle, by a rotation CORDIC:

* If ``a[15:14]`` is ``00`` or ``11``: ``x = 39797``, ``y = 0``, ``z = a``.
* If ``a[15:14]`` is ``01``: ``x = 0``, ``y = 39797``, ``z = a - 16384``.
* If ``a[15:14]`` is ``10``: ``x = 0``, ``y = -39797``, ``z = a + 16384``.

``x`` and ``y`` are 18 bits wide and ``z`` is 18 bits wide. Then for ``i`` from
0 to 13, with ``ATAN[i]`` from the table below::

    d  = (z >= 0) ? +1 : -1
    x' = x - d * (y >>> i)
    y' = y + d * (x >>> i)
    z' = z - d * ATAN[i]

The phasor is ``c = round(x, 2)`` and ``s = round(y, 2)`` (16 bits, unity at
16384).

.. list-table:: CORDIC angle table, 16-bit binary angle
   :header-rows: 1

   * - i
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
   * - ``ATAN[i]``
     - 8192
     - 4836
     - 2555
     - 1297
     - 651
     - 326
     - 163
     - 81
     - 41
     - 20
     - 10
     - 5
     - 3
     - 1

4.2 Derotation
--------------

The equalizer output is derotated by the conjugate phasor::

    Zd.i = sat16(round(Z.i * c + Z.q * s, 14))
    Zd.q = sat16(round(Z.q * c - Z.i * s, 14))

4.3 Slicer
----------

The constellation is chosen per channel at run time. Points lie on odd
multiples of the grid unit ``G`` on ``L`` levels per axis.

.. list-table:: Constellation constants
   :header-rows: 1

   * - Constellation
     - Code
     - ``L``
     - Grid unit ``G``
     - Beta ``B``
     - Missing corners
   * - 16-QAM
     - 0
     - 4
     - 2862
     - 7155
     - none
   * - 32-QAM
     - 1
     - 6
     - 2024
     - 8096
     - ``|level| = 5`` on both axes
   * - 64-QAM
     - 2
     - 8
     - 1397
     - 7334
     - none
   * - 128-QAM
     - 3
     - 12
     - 1000
     - 7455
     - ``|level| >= 9`` on both axes
   * - 256-QAM
     - 4
     - 16
     - 694
     - 7374
     - none

For each axis the level index ``n`` (0 to ``L-1``) is the number of ``j`` in
1 to ``L-1`` with ``Zd >= (2j - L) * G``. The level value is
``v = 2n - L + 1`` and the decision component is ``v * G``.

For 32-QAM and 128-QAM a decision on a missing corner is folded onto the
nearest edge of the cross. If ``|Zd.i| >= |Zd.q|`` the Q level is moved to the
largest allowed magnitude with its sign kept (3 for 32-QAM, 7 for 128-QAM);
otherwise the I level is moved the same way. The level indices sent on
``m_axis`` are those after the fold.

Beta is ``Bv.i = sgn(Zd.i) ? -B : B`` and ``Bv.q = sgn(Zd.q) ? -B : B``. For
32-QAM ``B`` is four grid units, as in the documents. For the others it is the
Sato constant ``E[a^2] / E[|a|]`` of the constellation's axis in grid units,
times ``G``.

4.4 Stop-and-Go Flags and Gated Error
-------------------------------------

The decision ``D`` and beta are rotated into the equalizer output frame::

    Dr.i = round(D.i * c - D.q * s, 14)
    Dr.q = round(D.q * c + D.i * s, 14)
    Br.i = round(Bv.i * c - Bv.q * s, 14)
    Br.q = round(Bv.q * c + Bv.i * s, 14)

The decision error and the Sato-like error are::

    ed = Z - Dr          (full precision)
    es = Z - Br          (full precision)
    e  = sat16(ed)       (per component)

The flag of a component is set when ``sgn(ed)`` equals ``sgn(es)`` for that
component. The gated error ``g`` keeps ``e`` in components whose flag is set and
is zero elsewhere.

During the equalizer hold both flags are forced clear: when the symbol's
``age`` (5.1) is below ``EQ_HOLD``, ``f.i = f.q = 0`` and ``g = 0`` whatever the
signs. A forced-clear flag is an ordinary clear flag everywhere else, so the
next slot applies neither the LMS term nor the leakage and the update-rate
count does not include it. The hold keeps the centre spike while the carrier
loop pulls in, and ``EQ_HOLD = 0`` disables it.

``g``, both flags, the symbol's step size and the leak shift
are stored as the pending update for the channel's next slot. The step size is
``mu_trk`` when ``locked`` is set at the start of this symbol and ``mu_acq``
otherwise. The leak shift is the ``leak`` field of the symbol's configuration.

4.5 Arcsine Phase Detector
--------------------------

The detector takes the angle of ``Zd * conj(D)``::

    u.i = Zd.i * D.i + Zd.q * D.q
    u.q = Zd.q * D.i - Zd.i * D.q
    x   = u.i >>> 12      (20 bits)
    y   = u.q >>> 12      (20 bits)

If ``x < 0`` the vector is turned by half a circle: ``x = -x``, ``y = -y`` and
``z = -32768``; otherwise ``z = 0``. ``z`` is a 16-bit binary angle that wraps.
Then for ``i`` from 0 to 13::

    d  = (y < 0) ? +1 : -1
    x' = x - d * (y >>> i)
    y' = y + d * (x >>> i)
    z' = wrap16(z - d * ATAN[i])

The angle ``phi = z`` is folded into half a circle, which makes it the arcsine
of the imaginary part of the unit vector ``u / |u|``::

    eps = (phi >  16384) ?  32768 - phi :
          (phi < -16384) ? -32768 - phi : phi

``eps`` is a 16-bit binary angle in ``[-16384, 16384]``.

A zero input (``x`` and ``y`` both zero) is not treated apart, and the
vectoring turns it to 14,587 (80.1 degrees). The delay line is empty after a
full initialization, so the first ``ref_tap / 2 + 1`` symbols of a channel
have a zero equalizer output, and their angles pull the first window's mean
of both AUTO loops towards positive offsets.

4.6 Phase Loop
--------------

``E = eps * 2^8`` is the detector output as a 24-bit angle. The loop takes one
of three forms, chosen per symbol from the loop mode and the ``tracking`` bit
at the start of the symbol::

    gain-one:  theta' = wrap24(theta + E + inc)
    PI:        integ' = wrap24(integ + (E >>> ki))
               theta' = wrap24(theta + (E >>> kp) + integ')

``inc`` is ``integ`` in ``AUTO_GAIN1`` and zero in ``ACQ``, so ``ACQ`` is the
documents' loop exactly and ``AUTO_GAIN1`` adds a per-symbol increment, set
by the search's seed (4.7.5) and by the mean detector output of every
64-symbol window (5.1).

.. list-table:: Loop form and gains by mode
   :header-rows: 1

   * - ``loop_mode``
     - Before lock (``tracking = 0``)
     - After lock (``tracking = 1``)
     - Lock statistic
   * - 0 ``ACQ``
     - gain-one
     - gain-one
     - eps variance
   * - 1 ``TRK``
     - PI, ``loop_kp``, ``loop_ki``
     - PI, ``loop_kp``, ``loop_ki``
     - decision-error power
   * - 2 ``AUTO``
     - PI, ``acq_kp``, ``acq_ki``
     - PI, ``loop_kp``, ``loop_ki``
     - decision-error power
   * - 3 ``AUTO_GAIN1``
     - gain-one
     - PI, ``loop_kp``, ``loop_ki``
     - eps variance

``tracking`` is set at initialization when the mode is ``TRK`` and at lock in
``AUTO`` and ``AUTO_GAIN1`` (5.1). In ``AUTO`` the gear shift at lock changes
only the gains: both gain sets act on the same integrator, so the frequency
estimate carries over. In ``AUTO_GAIN1`` the gain-one loop lags by the part
of the offset that its increment does not cover, and that lag is the mean
detector output. Every 64-symbol window in gain-one form, the lock window
included, therefore adds its mean to the integrator, so the increment
follows the offset from window to window and the lag of the next window is
only the noise of one window mean. At lock the integrator already holds the
offset, and the PI form starts from it.

In gain-one form the phase accumulator is exactly the running sum of detector
outputs, which is the documents' recursion for the rotated boundary. Symbol
``k`` is derotated with ``theta(k)`` and produces ``theta(k+1)``.

4.7 Frequency Search
--------------------

The decision-directed loop pulls the frequency in only once the eye is open.
A channel in ``AUTO`` or ``AUTO_GAIN1`` therefore estimates its carrier offset
from the fourth power of its equalizer output over the first 1,024 symbols
after the start age, while its loop and equalizer acquire as usual, and a
channel that has not locked by the seed symbol restarts its loop from that
estimate. ``ACQ`` and ``TRK`` never search. The search runs after every
initialization (6) when ``SEARCH_EN`` is set, and its timing is fixed by the
symbol ``age`` of 5.1 alone, so the seed and the symbol that applies it
depend only on the channel's own samples.

.. list-table:: Search constants
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``N``
     - 256
     - capture entries and FFT points
   * - ``D``
     - 4
     - symbols summed into one entry
   * - ``B``
     - 8
     - bits per entry component
   * - ``CAPTURE_SHIFT``
     - 5
     - rounding shift of an entry
   * - ``L``
     - 704
     - symbols from the end of the capture to the seed
   * - ``A0``
     - ``SEARCH_START``
     - age of the first captured symbol (reset value 256)
   * - ``A_END``
     - ``A0 + N * D - 1``
     - age of the last captured symbol (symbol ``S``)
   * - ``A_SEED``
     - ``A_END + L``
     - age of the symbol that applies the seed (symbol ``S + L``)

A symbol is *searching* when its mode is ``AUTO`` or ``AUTO_GAIN1``,
``SEARCH_EN`` is set and its ``age`` at the start of the symbol is at most
``A_SEED``. Only searching symbols capture and apply a seed. ``SEARCH_START`` is 10 bits wide, so ``A_SEED`` is at most 2,750
and the 12-bit ``age`` never saturates before it. Both registers are static
(writable only while every channel is disabled), so a search never sees them
change.

4.7.1 Fourth Power and Ring Weight
..................................

Every symbol forms the ring-weighted fourth power of its equalizer output
``Z`` (3.3). Codes above 256-QAM use the 16-QAM constants::

    p.i = Z.i * Z.i - Z.q * Z.q
    p.q = 2 * Z.i * Z.q
    m   = Z.i * Z.i + Z.q * Z.q                    (unsigned)
    s.i = sat18(round(p.i, 13))
    s.q = sat18(round(p.q, 13))
    f.i = sat16(round(s.i * s.i - s.q * s.q, 18))
    f.q = sat16(round(2 * s.i * s.q, 18))
    r   = min(((m >> 12) * RING_K[qam] + 2^18) >> 20, 63)
    w   = SEARCH_RING ? RING_SIGN[qam][r] : 1
    v   = w * f                                    (per component)

``r`` is the index of the nearest ring of the grid, ``|a|^2 = 8r + 2`` grid
units squared, because ``RING_K = round(2^32 / (8 G^2))``. The weight of a
ring is the sign of the sum of ``Re(a^4)`` over the constellation points on
it, and 0 for a ring with no point or a zero sum. Weighting each ring by that
sign makes every ring add to the tone at four times the offset, where the
plain fourth power lets the rings of a cross or a large square cancel (for
32-QAM the weighted mean is 0.63 of ``E|a|^4`` against 0.19 unweighted).

The weights help only where the eye is already open. Before the equalizer
converges, the echoes of the documents' channel move symbols across ring
boundaries and the ring signs become random. On the floating-point model the
line at the true bin then stood a median of 0.7 dB above the spectrum's
median with the ring weights and 9.4 dB with the plain fourth power, on ideal
on-time samples of the 48 acquisition runs. ``SEARCH_RING`` therefore resets
to the plain fourth power, and a channel whose eye is open at the start age
(little echo) can be given the ring weights, which raised the line's
coherence on 32-QAM without echoes from 0.11 to 0.48.

.. list-table:: Ring constants, ``RING_SIGN`` from ring 0 upwards (``+`` is +1, ``-`` is -1, ``0`` is 0; rings not listed are 0)
   :header-rows: 1

   * - Constellation
     - ``RING_K``
     - ``RING_SIGN``
   * - 16-QAM
     - 66
     - ``-+-``
   * - 32-QAM
     - 131
     - ``-+-+-``
   * - 64-QAM
     - 275
     - ``-+-+-0+-0-00-``
   * - 128-QAM
     - 537
     - ``-+-+-0+-0-++--0+-0-00-``
   * - 256-QAM
     - 1115
     - ``-+-+-0+-0-++--0+-0-0-++0+-0-++--00-0-0-000--00000-000000-``

4.7.2 Capture
.............

A searching symbol with ``A0 <= age <= A_END`` adds ``v`` to the channel's
capture sum. With ``n = (age - A0) >> 2`` the entry index and
``d = (age - A0) & 3`` the symbol within the entry::

    t = cap_sum + v                                (full precision)
    if d < 3:
        cap_sum = t
    else:
        e       = sat8(round(t, CAPTURE_SHIFT))    (per component)
        cap_sum = 0
        if (n & 3) < 3:
            cap_word[n & 3] = e
        else:
            write capture word n >> 2 = {e, cap_word[2], cap_word[1], cap_word[0]}
            if n == N - 1:
                queue the search request

``cap_sum`` holds the sum of at most three weighted values and fits its 18
bits, while ``t`` of the fourth symbol can reach 2^17 and is rounded at full
precision. An entry is 16 bits, ``e.i`` in bits 7:0 and ``e.q`` in bits 15:8, and entry
``j`` of a word sits in bits ``16j + 15 : 16j``. The capture of a channel is
therefore written as 64 whole words of 64 bits, one per four entries, and the
symbol ``S`` (``age = A_END``) writes the last word and queues the request.
Symbols outside the capture leave ``cap_sum`` and ``cap_word`` unchanged.

4.7.3 FFT
.........

The engine loads the 256 entries as ``x[n].i = e.i * 2^7`` and
``x[n].q = e.q * 2^7`` (16 bits) and runs an in-place radix-2
decimation-in-frequency FFT of eight stages. Stage ``st`` (0 to 7) has span
``h = 128 >> st`` and runs the butterflies ``j = 0`` to 127 with::

    p = ((j >> (7 - st)) << (8 - st)) | (j & (h - 1))
    k = (j & (h - 1)) << st
    a = x[p]
    b = x[p + h]
    x[p].i     = (a.i + b.i + 1) >>> 1
    x[p].q     = (a.q + b.q + 1) >>> 1
    t          = a - b                              (17 bits per component)
    x[p + h].i = sat16(round(t.i * WR[k] - t.q * WI[k], 15))
    x[p + h].q = sat16(round(t.i * WI[k] + t.q * WR[k], 15))

The twiddles are ``WR[k] = rnd(16384 * cos(2 pi k / 256))`` and
``WI[k] = rnd(-16384 * sin(2 pi k / 256))`` for ``k`` from 0 to 127, 16-bit
signed, where ``rnd`` rounds to the nearest integer (no value of the table is
a tie). The order in which butterflies of one stage run does not change the
result. After the last stage ``x[i]`` holds bin ``bitrev8(i)``, the DFT
``X[b] = sum over n of x[n] * exp(-j 2 pi b n / 256)`` scaled by ``2^-8``
and rounded at every stage. The halving keeps every component within 16
bits, and the clamp of the twiddle product only acts on rounding at full
scale.

4.7.4 Peak and Seed
...................

The power of each bin is ``P = X.i^2 + X.q^2`` (unsigned, 31 bits). The bin
``b`` is read as a signed 8-bit index in natural order, so bin 128 reads as
-128 and bin 255 as -1. The peak is the bin of largest ``P``, and of equal
powers the smaller signed index wins. The seed is the per-symbol phase step of
the peak::

    seed = wrap24(b * 2^12)                        (b sign-extended)

``2^12`` is ``2^24 / (4 N D)``, because the fourth power turns at four times
the offset and an entry spans ``D`` symbols, so the bin spacing is
``1 / (4 N D)`` of a cycle per symbol (1.22 kHz at 5 Msym/s) and the range
is plus and minus ``1 / (8 D)`` (11.25 degrees per symbol) against the
``pi/18`` capture bound.

4.7.5 Seed
..........

Every symbol of a searching channel runs the loop, the equalizer and the lock
detector as any other symbol. The symbol with ``age = A_SEED`` reads the
seed-table entry of its channel (4.7.6). When the entry is present and
belongs to the channel's current search epoch, the symbol writes
``seed_bin' = b``, and when ``locked`` is also clear at the start of the
symbol it writes ``integ' = seed`` and ``seeded' = 1``. The seed replaces the
integrator value that the phase loop of 4.6 produced for this symbol, and
the window mean of 5.1 is not added on this symbol, because that mean was
measured against the increment that the seed replaces. ``theta`` keeps the
value the loop produced.
A locked channel keeps its loop, and an entry that is absent or stale, which a
correct design never reads, changes nothing.

After the seed ``AUTO`` runs its PI loop on the acquisition gains from the
seeded integrator. ``AUTO_GAIN1`` runs the gain-one loop with ``integ`` as an
increment, ``theta' = wrap24(theta + E + integ)``, and every later window in
gain-one form adds its mean detector output to ``integ`` (5.1). Before the
first window ends ``integ`` is zero in ``AUTO_GAIN1``, so the first 64
symbols run the documents' loop. A seed more than one bin off leaves the
loop a residual lag that the window means then take up, as long as the eye
of the residual rotation is open enough for the mean to point towards it.

The plan froze the loop and held the taps at the centre spike from the
initialization to the seed. On the floating-point model that locked 32 of
the 48 runs of the acquisition set and its two extra seed sets within 6,500
symbols, against 43 of 48 with the search off, because the held taps leave
the echoes in the capture and every channel waited about 2,000 symbols for
its seed. With the loop and the equalizer running and the seed applied only
to a channel that has not locked, the same runs locked 44 of 48 with the
plain fourth power (median 3,487), and a channel that locks on its own, as
every 16-QAM run did, is never delayed.

4.7.6 Search Epoch and Seed Table
.................................

Each channel has a 10-bit search epoch, advanced by one (wrapping) at every
pick that applies an initialization of any kind. The capture writes and the
request of a symbol carry the epoch of its slot, and the engine writes the
channel's seed-table entry with the epoch of the request it served. The
engine serves requests in order. It skips a request whose epoch differs from
the channel's current epoch when the request reaches the head of the queue,
and it discards the result of a request whose epoch differs when the result
is ready, so a request made stale by an initialization never writes the
table. The engine reads a channel's capture only while the request is
current, and gives the request up as soon as an initialization advances the
epoch, so a read of a capture never meets a write of the channel's next one.

The epoch cannot wrap onto a stale request. A request is served within
21,760 cycles of being queued (4.7.7), and picks of one channel are at least
33 cycles apart, so at most 660 initializations can pass while it waits,
fewer than the 1,024 values of the epoch.

4.7.7 Seed Latency
..................

``L`` covers the worst case of the engine. Its service time is at most
``C = 1,280`` cycles per request, from taking the request off the queue to
writing the seed table (capture read, eight stages each with its pipeline
drain, and the peak). A channel queues at most one request per 1,024 symbols,
at least 33,792 cycles, which is longer than the queue can take to drain, so
the queue holds at most one request per channel. The worst case for a
channel is a request queued behind fifteen others and one request in
service, 17 C = 21,760 cycles. The channel of interest advances at most one
symbol per 33 cycles, the shortest turnaround of the scheduler (below the
36-cycle budget, so the bound is derived at 33 rather than 36). The seed of
symbol ``S`` is therefore written at most 660 symbols after ``S``. The
carrier reads the table in the seed symbol's slot, before its retire, and
``L = 704`` leaves 44 symbols (1,452 cycles) for the request's path from the
retire of ``S`` to the queue and from the table to that read.

4.8 Offset Range by Mode
------------------------

The documents bound the capture of the rotational detector at pi/18 per
symbol, 222.2 kHz at 8 Msym/s. That bound holds for a noiseless eye. The
gain-one loop stands off the grid by the whole offset, and it copies the
phase noise of each symbol into the derotation of the next, so ``ACQ`` works
only well inside the bound. ``AUTO`` and ``AUTO_GAIN1`` remove the standing
rotation, by the PI integrator and by the window increment of 5.1, and their
range is that of the search, plus and minus ``1 / (8 D)`` of a cycle per
symbol (250 kHz at 8 Msym/s), and beyond it that of the loop's own pull-in.

The expected outcome on 32-QAM at 15 dB, 8 Msym/s and 8,000 symbols, with
and without the documents' echoes, is given in the table below. The outcome
is the lock bit of the last symbol.

.. list-table:: Outcome at plus and minus 215 and 230 kHz, 8 Msym/s
   :header-rows: 1

   * - Mode
     - Offset
     - Outcome
     - Reason
   * - ``ACQ``
     - 215 kHz, inside pi/18
     - not locked
     - The standing rotation of 9.7 degrees leaves the outer points 1.2
       degrees from a decision boundary, and the copied phase noise at 15 dB
       breaks the decisions in bursts, so the eps variance stays above
       ``LOCK_VAR`` or a lock is declared by the unlock rule.
   * - ``ACQ``
     - 230 kHz, outside pi/18
     - not locked
     - The standing rotation of 10.35 degrees crosses decision boundaries
       without noise.
   * - ``AUTO``
     - 215 and 230 kHz
     - locked
     - Both offsets lie within the search's range, and the PI integrator
       takes up the offset from the seed or from the loop's own pull-in.
   * - ``AUTO_GAIN1``
     - 215 and 230 kHz
     - locked
     - The window means move the increment to the offset, at once from a
       seed within one bin and over several windows from a wrong seed, and
       the lock starts the PI form from it.

``ACQ`` is the documents' loop exactly (9.2), so it is not changed to widen
its range, and ``AUTO_GAIN1`` is the gain-one mode for offsets near the
bound. On the floating-point model, without echoes at 15 dB and 8 Msym/s,
``ACQ`` held no lock at 100, 150, 180, 200 and 215 kHz, and at 30 dB its lock
at 100 kHz slipped by a quarter turn nine times in 4,700 symbols. Before the
window increment ``AUTO_GAIN1`` depended on the search and held lock at the
end on five of the eight channels of this case on the model, because the
first peak of the search missed the offset by more than one bin on five of
them. With it the model holds lock on all eight. On the acquisition set and
its two extra seed sets, all run in ``AUTO_GAIN1``, the model locked 47 of
the 48 runs within 6,500 symbols with the window increment and 33 without
it, and held lock at the end on 42 against 22.

5 Lock Detector
===============

5.1 Statistics and Rules
------------------------

Each symbol updates its channel's lock detector from this symbol's ``eps``, its
saturated decision error ``e`` and the saturation count ``sat`` of its slot.
``PWR_SHIFT`` is 11, 10, 9, 8 and 7 for 16-, 32-, 64-, 128- and 256-QAM (11 for
the reserved codes). The grid unit of each constellation is set so that the
AGC target gives the same mean power, so a denser constellation has a smaller
grid unit, and the shift brings the decision-error power of every
constellation to the grid units of 32-QAM within 7%. ``VAR_SHIFT`` is 0, 0, 1,
2 and 3 for 16-, 32-, 64-, 128- and 256-QAM (0 for the reserved codes), and
scales the eps variance in the same way (5.3 gives its derivation). One set of
thresholds then serves every constellation, and the clamp keeps every window
sum within its field. ``locked`` is the value at the start of the symbol, and
``pwr_stat`` is set when the mode's lock statistic in 4.6 is the
decision-error power (``TRK`` and ``AUTO``). The hold of 4.4 and the plateau
index use ``age`` and ``acq_windows`` as they are at the start of the symbol.
Updates are applied in the order below, and the state written back is the
result. Widths are those of the state array in ``sal_pkg``, and no sum can
overflow its field. ``H`` is ``min(PLATEAU_HORIZON, 4)``.

The rotated-grid statistic slices two trial points, the derotated sample
``Zd`` of 4.2 turned by +18 and -18 degrees and, in gain-one form, turned back
by the mean ``eps`` of the last 64-symbol window. ``eps_mean`` is that mean as
stored at the end of the window (a 12-bit field of the state, zero after
initialization), read at the start of the symbol. ``C = 31164`` and
``S = 10126`` are ``TRIAL_COS`` and ``TRIAL_SIN`` (cos and sin of 18 degrees
in Q15), and ``KS = 31812`` and ``KC = 97905`` are ``round(S * pi)`` and
``round(C * pi)``, so that ``round(m * KS, 15)`` is ``m`` radians times ``S``
for a 16-bit binary angle ``m``. The trial coefficients are a first-order turn
of the 18-degree pair by ``m``::

    m    = gain_one ? eps_mean : 0                # loop form of 4.6
    ds   = round(m * KS, 15)
    dc   = round(m * KC, 15)
    cp   = C + ds                                 # 18 degrees - m
    sp   = S - dc
    cn   = C - ds                                 # 18 degrees + m
    sn   = S + dc

    zp.i = sat16(round(Zd.i * cp - Zd.q * sp, 15))    # +18 degrees
    zp.q = sat16(round(Zd.i * sp + Zd.q * cp, 15))
    zm.i = sat16(round(Zd.i * cn + Zd.q * sn, 15))    # -18 degrees
    zm.q = sat16(round(Zd.q * cn - Zd.i * sn, 15))

``gain_one`` is set when the symbol's loop form of 4.6 is gain-one (``ACQ``,
and ``AUTO_GAIN1`` while ``tracking`` is clear). With ``m = 0`` the points are
``Zd`` turned by exactly the Q15 pair, as before. ``|m|`` is at most 2048, so
``cp`` and ``cn`` need 17 bits and every product fits 33 bits. The first-order
turn is longer than ``Zd`` by ``sqrt(1 + m^2)`` with ``m`` in radians, 1.5% at
10 degrees, and falls short of the angle by ``m - atan(m)``, 0.1 degree at 10
degrees.

Each trial point ``zt`` is sliced exactly as in 4.3, corner fold included,
giving the decision ``Dt``. Its error ``t = sat16(zt - Dt)`` per component and
its power ``qt = min((t.i^2 + t.q^2) >> PWR_SHIFT[qam], 2^21 - 1)`` are formed
in the derotated frame, so ``qt(+18)`` comes from ``zp`` and ``qt(-18)`` from
``zm``.

::

    q            = min((e.i^2 + e.q^2) >> PWR_SHIFT[qam], 2^21 - 1)
    eps_sum     += eps
    eps_sq_sum  += (eps * eps) >> 8
    pwr64       += q
    trial_pos64 += qt(+18)
    trial_neg64 += qt(-18)
    pwr256      += q
    sat_sum      = min(sat_sum + sat, 65535)
    flag_sum    += f.i + f.q
    declare      = 0
    lock_now     = 0

    if win_count[5:0] == 63:                      # end of a 64-symbol window
        mean     = eps_sum >>> 6
        var64    = max((eps_sq_sum >> 6) - ((mean * mean) >> 8), 0) << VAR_SHIFT[qam]
        var_sum += var64
        good     = pwr_stat ? (pwr64 <= LOCK_PWR) : (var64 <= LOCK_VAR)
        if not locked:
            lock_run = good ? min(lock_run + 1, 2) : 0
            lock_now = (lock_run == 2)
        seed     = wrap24(eps_sum * 4)            # mean eps as a 24-bit angle
        eps_mean = sat12(mean)                    # lag for the next window
        trial    = min(trial_pos64, trial_neg64)
        rotated  = trial <= LOCK_PWR and trial < (pwr64 >> 1)
        trial_run = rotated ? min(trial_run + 1, 2) : 0
        if trial_run == 2:
            declare = 1
        eps_sum = eps_sq_sum = pwr64 = trial_pos64 = trial_neg64 = 0

    if win_count == 255:                          # end of a 256-symbol window
        if locked:
            bad = pwr_stat ? (pwr256 > UNLOCK_PWR) : (var_sum > UNLOCK_VAR)
        else:
            j     = acq_windows                   # this window's index
            ref   = pwr_hist[H - 1]               # the window H earlier
            armed = H > 0 and j >= H and (j - H) * 256 >= EQ_HOLD + PLATEAU_ARM
            bad   = armed and pwr256 >= ref - (ref >> PLATEAU_SHIFT)
            acq_windows = min(acq_windows + 1, 255)
        bad_run = bad ? min(bad_run + 1, 2) : 0
        if bad_run == 2 or sat_sum > SAT_LIMIT:
            declare = 1
        if not locked and acq_windows >= ACQ_TIMEOUT:
            declare = 1
        report pwr256 as MER and flag_sum as UPDATE_RATE
        pwr_hist = {pwr_hist[2], pwr_hist[1], pwr_hist[0], pwr256}
        pwr256 = var_sum = sat_sum = flag_sum = 0

    if (win_count[5:0] == 63 and loop_mode == AUTO_GAIN1 and not tracking
            and not seed_applied and not declare):
        integ = wrap24(integ + seed)              # gain-one increment

    win_count = wrap8(win_count + 1)
    age       = min(age + 1, 4095)

    if declare:
        locked = 0, lock_run = 0, bad_run = 0, trial_run = 0, acq_windows = 0
        tracking = (loop_mode == TRK)
    elif lock_now:
        locked = 1, lock_run = 0, bad_run = 0, acq_windows = 0
        if loop_mode == AUTO or loop_mode == AUTO_GAIN1:
            tracking = 1

``pwr_hist[0]`` is the newest completed window. ``tracking`` in the
gain-one increment is the value at the start of the symbol, and
``seed_applied`` is set when the symbol applies the search's seed (4.7.5).
The sum replaces the integrator value that the phase loop of 4.6 produced
for this symbol (in gain-one form, the value at the start of the symbol),
and ``theta`` keeps the value the loop produced. A declaration
wins over a lock on the same symbol. ``qt`` of the symbol that ends a window
uses ``eps_mean`` as it was at the start of the symbol, so the new value first
applies to the next window.

Because ``|eps|`` is at most 2^14, ``var64`` is at most 2^20 before the shift
and 2^23 after a shift of 3. ``var_sum`` of four windows is then at most 2^25,
within its 26-bit field, and the compares with the 24-bit ``LOCK_VAR`` and the
26-bit ``UNLOCK_VAR`` are exact. No field overflows.

Every declaration returns ``tracking`` to the value it takes at
initialization (6), set in ``TRK`` and clear in the other modes, whether or
not ``auto_reacq`` is set. A declared ``AUTO`` or ``AUTO_GAIN1`` channel that
is not reacquired therefore goes back to the acquisition form of its loop (the
acquisition gains in ``AUTO``, the gain-one loop in ``AUTO_GAIN1``). The next
lock is then a gear shift again, and in ``AUTO_GAIN1`` the gain-one windows
before it correct the integrator by their mean ``eps``, which carries the
part of the frequency offset that the integrator misses. The integrator is
not changed at the declaration, so it keeps the estimate of the lost lock,
and an estimate spoiled by whatever caused the declaration (the PI loop's
integrator walks on a burst of noise) is corrected by the first gain-one
windows on the returning signal. Were ``tracking`` left set, the PI loop
would go on from the spoiled estimate. A ``TRK`` channel keeps ``tracking`` set through a declaration
and runs its tracking gains before and after the next lock.

A gain-one loop lags by the per-symbol offset, so the decision error carries a
standing rotation of up to pi/18 and does not separate a true lock from a
72-degree state. Lock is therefore qualified on the spread of ``eps`` in the
gain-one modes and on the decision-error power in the modes that run a PI loop
from the start. A rotated constellation that is not a symmetry of the grid has
a large decision-error power, so a 72-degree state cannot qualify there.

The rotated-grid statistic declares a constellation that has converged at an
angle off the grid, which the spread of ``eps`` can accept as a lock and
which the decision-error power alone cannot tell from an equalizer that has
not converged yet. A converged constellation turned by about 18 degrees from
a quarter turn slices well at one of the two trial angles, so its trial power
falls to the level of a lock while the grid's own decision error stays high.
An unconverged or noisy input slices equally badly at every angle. A 72-degree
state lies exactly 18 degrees from a quarter turn. The window counts as
rotated only when the better trial angle has less than half the grid's
power. The test runs at every 64-symbol window in every mode, locked or not,
and two rotated windows in a row declare.

In gain-one form ``Zd`` carries the standing lag of the loop, the mean ``eps``,
which turns a 72-degree state by up to 10 degrees away from the trial angles
(9.36 degrees for 130 kHz at 5 Msym/s, with a trial power near 0.53 grid units
squared, above ``LOCK_PWR``). The trial points are therefore turned back by the
last window's mean. The lag changes slowly against a 64-symbol window, so the
previous window's mean serves, and the first-order turn needs no table. A PI
loop has no standing lag, so ``m`` is zero in PI form. A true lock keeps its
trial points 18 degrees from the grid whatever the lag.

The plateau rule catches a channel that settles into a false state without
ever locking. It is armed by symbol count rather than by a power level,
because a 72-degree state and the unequalized start have nearly the same
decision-error power. No window that starts before ``EQ_HOLD + PLATEAU_ARM``
symbols after initialization is compared, and each window is compared with
the one ``H`` windows earlier, so that the slow and noisy early convergence of
the equalizer still shows as improvement. The acquisition timeout is only a
backstop.

At the reset values (hold 256, arm 12,288, horizon 4) the rule is first armed
at window 53 and declares no earlier than symbol 14,079. That is after the
13,000-symbol lock target of 128- and 256-QAM and before the timeout at
16,384 symbols. The equalizer of a dense constellation can still be
converging that late, and a restart would only start it again.

5.2 Declaration
---------------

A declaration is counted and raises the declaration interrupt. When the
``auto_reacq`` bit of the declaring symbol's configuration is set, the
declaration requests a reacquire exactly as a ``REACQ`` write would, and the
channel's next pick initializes it for reacquisition as in 6. The next pick
always comes after the declaring symbol retires, so the reacquire applies to
the symbol that follows it. Other channels are not affected.

5.3 Thresholds
--------------

.. list-table:: Lock detector thresholds (global registers)
   :header-rows: 1

   * - Name
     - Width
     - Reset value
   * - ``LOCK_VAR``
     - 24
     - 10240
   * - ``UNLOCK_VAR``
     - 26
     - 49152
   * - ``LOCK_PWR``
     - 28
     - 81920
   * - ``UNLOCK_PWR``
     - 30
     - 524288
   * - ``PLATEAU_SHIFT``
     - 4
     - 4
   * - ``PLATEAU_ARM``, symbols after the hold
     - 16
     - 12288
   * - ``PLATEAU_HORIZON``, in 256-symbol windows
     - 3
     - 4
   * - ``SAT_LIMIT``
     - 16
     - 64
   * - ``ACQ_TIMEOUT``, in 256-symbol windows
     - 8
     - 64

.. list-table:: Start-up aids (global registers)
   :header-rows: 1

   * - Name
     - Width
     - Reset value
   * - ``AGC_FAST_LEN``, raw samples
     - 12
     - 256
   * - ``AGC_FAST_SHIFT``
     - 5
     - 10
   * - ``EQ_HOLD``, symbols
     - 12
     - 256
   * - ``SEARCH_EN``
     - 1
     - 1
   * - ``SEARCH_RING``
     - 1
     - 0
   * - ``SEARCH_START``, symbols
     - 10
     - 256

The reset values of the thresholds, the aids and the acquisition gains were set
on the floating-point model over the acquisition set of the verification
document. ``LOCK_PWR`` also bounds the trial power of the rotated-grid
statistic, which has no threshold of its own. ``LOCK_VAR`` and ``UNLOCK_VAR``
apply to the eps variance after ``VAR_SHIFT``, so their values are those of
16- and 32-QAM for every constellation.

``VAR_SHIFT`` was derived on the floating-point model with the gain-one loop
(``ACQ``), from 64-symbol windows of noise alone (5 Msym/s, 19,000 symbols per
constellation, 294 or 295 windows each) and of signals that the model holds in
gain-one form after lock. The eps variance of noise falls with the density of
the constellation, because a denser grid has a decision nearer in angle to
any point. In these derivation runs the larger of two noise windows in a row
is at least 19,797 after the shift, above ``LOCK_VAR``, so no noise window pair
qualifies a lock, and every 256-symbol sum of noise is at least 78,890, above
``UNLOCK_VAR``, so noise that did lock would be declared. Both lowest figures
are those of 32-QAM. The shift of 128-QAM is two rather than the one that
would just suffice, which brings its median variance of noise and of a lock
near the figures of the other constellations. The figures below are before
the shift.

.. list-table:: Eps variance of 64-symbol windows, floating-point model
   :header-rows: 1

   * - Constellation
     - Noise, median
     - Noise, lowest larger of two windows in a row
     - Noise, lowest 256-symbol sum
     - Lock, median
     - ``VAR_SHIFT``
   * - 16-QAM
     - 51,099
     - 33,985
     - 156,520
     - 1,590 (22 dB)
     - 0
   * - 32-QAM
     - 31,867
     - 19,797
     - 78,890
     - 980 (25 dB)
     - 0
   * - 64-QAM
     - 20,768
     - 10,044
     - 48,913
     - 714 (28 dB)
     - 1
   * - 128-QAM
     - 11,600
     - 5,829
     - 33,461
     - 776 (29 dB)
     - 2
   * - 256-QAM
     - 7,489
     - 3,104
     - 16,402
     - 715 (24 dB, perfectly equalized)
     - 3

The lock figures come from echo-free channels at 0 and 20 kHz that the model
acquires in ``AUTO`` and then runs in gain-one form from 512 symbols after
lock. 256-QAM does not hold a working lock on the model in gain-one form, so
its lock figure is that of a perfectly equalized signal with the gain-one loop,
formed with the slicer and detector of 4.3 and 4.5 in floating point. On such a
signal the median variance after the shift is 7,034 and 3,176 for 32-QAM at 15
and 18 dB, 6,650 for 64-QAM at 18 dB, 6,600 for 128-QAM at 21 dB and 5,720 for
256-QAM at 24 dB, all below ``LOCK_VAR``.

The shift of 256-QAM was first set to 2 from the derivation runs. Longer noise
runs of 256-QAM made in review on the same model and settings (``ACQ``, noise
only, 5 Msym/s, seed 901 for 12,800 symbols and seeds 911 and 912 for 32,000
symbols each, 1,182 windows) gave lower figures. At a shift of 2, 14 single
windows of these review runs were at or below ``LOCK_VAR`` (the lowest
5,019), and the lowest window pair was only 7% above it, so the shift was
raised to 3. No review run locks, so the loop runs the same way at either
shift and the figures at 3 are exactly twice those at 2.

The figures of both sets of runs after the shift are compared in the table
below.

.. list-table:: Noise on 256-QAM, eps variance after the shift
   :header-rows: 1

   * - Runs
     - ``VAR_SHIFT``
     - Lowest larger of two windows in a row
     - Lowest 256-symbol sum
   * - Derivation, 19,000 symbols
     - 2
     - 12,416
     - 65,608
   * - Review, 76,800 symbols
     - 2
     - 10,942
     - 56,091
   * - Review, 76,800 symbols
     - 3
     - 21,884
     - 112,182

At a shift of 3 a single window of noise can still fall just below
``LOCK_VAR`` (the lowest is 10,038), but no window pair of the review runs
qualifies a lock, and the 256-QAM lock median of 5,720 stays below
``LOCK_VAR``.

Without the shift, noise on 64-QAM qualified a lock once on the model in 295
windows, and noise on 128- and 256-QAM locked within 320 symbols. With the
shift, no noise run of 16,000 symbols locks in ``ACQ`` or ``AUTO_GAIN1`` on any
constellation, and the held locks of 16- to 64-QAM and of 128-QAM at 29 dB are
never declared. 128-QAM at 21 dB and 256-QAM held in gain-one form are declared
by the unlock rule. Their symbol error rate in gain-one form was 0.41 and above
0.7, so the model's gain-one loop did not hold a working lock on them. These
runs used a 256-QAM shift of 2. A larger shift only raises every variance, so
a noise run that did not lock at 2 does not lock at 3.

6 Initialization
================

A pick applies initialization when the channel was enabled, reset or asked to
reacquire (by software or by a declaration) since its previous pick.
Enable and reset give a full initialization. Reacquire keeps the delay line.
When both kinds are due, the full initialization is applied. The symbol picked
is the first symbol processed with the initial context.

.. list-table:: Initial context
   :header-rows: 1

   * - Field
     - Full
     - Reacquire
   * - taps
     - zero except ``w[ref_tap] = 65536 + j0``
     - same
   * - delay line
     - zero
     - kept
   * - ``theta``, ``integ``, pending error and flags
     - zero
     - zero
   * - ``locked``, ``tracking``
     - 0
     - 0
   * - window statistics, ``win_count``, ``lock_run``, ``bad_run``, ``acq_windows``
     - zero
     - zero
   * - ``trial_pos64``, ``trial_neg64``, ``trial_run``, ``eps_mean``
     - zero
     - zero
   * - ``pwr_hist``
     - all ones
     - all ones
   * - ``age``
     - zero
     - zero
   * - ``cap_sum``, ``cap_word``, ``seeded``, ``seed_bin``
     - zero
     - zero

``tracking`` is initialized to one when the loop mode is ``TRK`` and to zero
otherwise, so a ``TRK`` channel tracks from its first symbol. Every
initialization starts the equalizer hold again, advances the channel's search
epoch (4.7.6) and, in ``AUTO`` and ``AUTO_GAIN1`` with ``SEARCH_EN`` set,
starts a new frequency search.

A committed change of ``loop_mode`` or ``qam`` requests a reacquire at the
pick that applies it, because the loop and lock state of the old mode do not
fit the new one (a gain-one lock has no integrator, and a PI lock would carry
the gain-one lag back into a gain-one loop). A commit that changes only the
rate, step sizes, leak, reference tap, gains or ``auto_reacq`` applies at its
pick with no initialization.

7 Output Symbol
===============

Each symbol leaves with its channel number and:

.. list-table:: Output fields
   :header-rows: 1

   * - Field
     - Value
   * - hard I and Q
     - level indices after the corner fold, 4 bits each
   * - soft I and Q
     - ``sat12(round(Zd, 4))`` per component
   * - lock
     - ``locked`` after this symbol's lock detector update

8 Signal-to-Noise Ratio
=======================

SNR is Eb/N0 in dB throughout, with ``Es/N0 = SNR + 10 log10(log2 M)``. The
documents quote 15 dB for a symbol error rate near 1e-3 on 32-QAM, which only
fits this reading. ``Es`` is the mean received signal energy per symbol at the
block input and ``N0`` is the noise density in the same band.

9 Fidelity to the Floating-Point Model
======================================

The floating-point model (``sal_float_model.py``) applies the same rules as
this document on real numbers. Rounding is dropped, and the clamps that change
behaviour are kept. Two requirements relate the integer algorithm to it.

9.1 Symbol Error Rate
---------------------

After lock, the SNR at which the symbol error rate of 32-QAM on the documents'
channel reaches 1e-3 must be within 0.3 dB of the floating-point model's,
found for both by linear interpolation of log10(SER) against SNR between the
two measured points that bracket 1e-3.

9.2 Paper Mode
--------------

In ``ACQ`` mode the loop has gain one and no integrator. The phase accumulator
must then equal the running sum of detector outputs on every symbol, from zero
at every initialization (4.6), and the stop-and-go flags must match the
floating-point model symbol for symbol within the fixed-point error stated
below.

The flags are compared one symbol at a time, because the gain-one loop turns
the first flipped decision of two independent runs into a lasting phase
difference. For every symbol whose ``age`` is at or above ``EQ_HOLD``, the
floating-point model starts from the bit-exact state before the symbol: the
taps (divided by 65536), the delay line, the pending gated error, flags, step
size and leak shift, and the phase (``2 pi theta / 2^24`` radians). It applies
the pending update, shifts in the symbol's two T/2 samples as the integer front
end produced them, and computes ``Z`` and ``Zd`` with the phasor
``exp(j theta)``. The decision and beta are taken from that ``Zd`` and rotated
by the same phasor, which gives ``ed``, ``es``, both flags and the arcsine of
``Zd * conj(D)``. Each result is compared with the integer result of the same
symbol.

The bounds below follow from the roundings and clamps of sections 3 and 4. They
are derived, not fitted to a run, and each is evaluated per symbol in the
integer units of its quantity (16-bit binary angle for ``eps``). ``x`` is the
delay line after the shift, ``|Z|`` and ``|D|`` are magnitudes in the
floating-point model, and ``c`` and ``s`` are the symbol's phasor::

    dw   = 0                                   both pending flags clear
         = 0.5 [mu > 0] + [leak > 0] + [clamp] otherwise
    dZ   = dw * sum over j of (|x[j].i| + |x[j].q|) / 4096 + 0.5
    dZd  = sqrt(2) * dZ * |c + js| / 16384 + |Z| * P + 0.5
    ded  = dZ + |D| * P + 0.5
    des  = dZ + sqrt(2) * B * P + 0.5
    deps = 2^16 / (2 pi) * (asin(sqrt(2) dZd / |Zd|) + asin(sqrt(2) / r)
           + 26 asin(sqrt(2) / (r - 14 sqrt(2))) + atan(2^-13)) + T

``dw`` bounds the difference of one tap component after the update. It counts
half a step for the rounding of ``d``, one step for the floor of the leak term
and one step when a tap component is clamped in either model, because
``sat18`` stops at 131071 and the real clamp at 131072. The filter rounding adds
the last half step of ``dZ``. ``dZ``, ``dZd``, ``ded`` and ``des`` bound each
component. ``r = |Zd| |D| / 4096`` is the magnitude of the detector's CORDIC
input. The terms of ``deps`` cover the error of ``Zd``, the ``>>> 12`` of ``u``,
the thirteen truncating CORDIC stages (each moves the vector by less than
``sqrt(2)``, which shifts its angle and the final residual), the residual of the
last stage and the rounding of the angle table. ``eps`` has no bound on a
symbol where an ``asin`` argument reaches 1.

The two constants are fixed by the tables of section 4.

.. list-table:: Constants of the fixed-point bounds
   :header-rows: 1

   * - Constant
     - Value
     - Definition
   * - ``P``
     - 4.084e-4
     - largest ``|(c + js) / 16384 - exp(j 2 pi theta / 2^24)|`` over every
       24-bit ``theta``, from the CORDIC of 4.1 at all 65,536 angles against
       both ends of the 256-step span of ``theta`` that each angle covers
   * - ``T``
     - 2.677
     - sum over ``i`` of ``|ATAN[i] - atan(2^-i) * 2^16 / (2 pi)|``

A symbol is a slicer boundary case when a component of the real ``Zd`` lies
within ``dZd`` of a slicer threshold ``(2j - L) G``, or, for 32-QAM and
128-QAM, when ``| |Zd.i| - |Zd.q| | <= 2 dZd`` with both components within
``dZd`` of the missing corners. A flag component is a boundary case when its
symbol is a slicer boundary case, or when the real ``ed`` or ``es`` of that
component lies within ``ded`` or ``des`` of zero. The requirement is:

* Every flag component that is not a boundary case agrees with the integer
  flag, and every decision outside the slicer boundary agrees.
* ``eps`` lies within ``deps`` of the real arcsine on every symbol that has a
  bound and is not a slicer boundary case.
* ``Z``, ``Zd``, ``ed`` and ``es`` lie within their bounds. A bound that does
  not hold fails the comparison.

Boundary cases are allowed to differ and are reported as a count.
