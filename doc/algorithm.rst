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
    gain' = min(max(gain + (err >>> agc_shift), 1), 2^18 - 1)

The history shifts (``h3 = h2``, ``h2 = h1``, ``h1 = h0``, ``h0 = a``) and
``need`` decreases by one. The gain used for ``a`` is the gain before this
update. ``AGC_TARGET`` is global and ``agc_shift`` is per channel.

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
    integ'   = sat32(integ + (E >>> tr_ki))
    step_adj'= min(max((E >>> tr_kp) + integ', -2^29), 2^29)
    prev     = y

A positive ``e`` means the outputs are late. ``on_time`` toggles after every
output. ``tr_kp`` and ``tr_ki`` are per channel.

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
is zero elsewhere. ``g``, both flags, the symbol's step size and the leak shift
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

4.6 Phase Loop
--------------

``E = eps * 2^8`` is the detector output as a 24-bit angle. The loop runs in
gain-one mode when the channel's loop mode is acquisition, or automatic while
the channel is not tracking. It runs as a proportional-integral loop when the
mode is tracking, or automatic while the channel is tracking::

    gain-one:  theta' = wrap24(theta + E)
    PI:        integ' = wrap24(integ + (E >>> loop_ki))
               theta' = wrap24(theta + (E >>> loop_kp) + integ')

In gain-one mode the phase accumulator is exactly the running sum of detector
outputs, which is the documents' recursion for the rotated boundary. Symbol
``k`` is derotated with ``theta(k)`` and produces ``theta(k+1)``.

5 Lock Detector
===============

5.1 Statistics and Rules
------------------------

Each symbol updates its channel's lock detector from this symbol's ``eps``, its
saturated decision error ``e`` and the saturation count ``sat`` of its slot.
``locked`` and ``trk`` (the loop runs as a PI loop, as defined in 4.6) are the
values at the start of the symbol. Updates are applied in the order below, and
the state written back is the result. Widths are those of the state array in
``sal_pkg``; no sum can overflow its field.

::

    q           = (e.i^2 + e.q^2) >> 10
    eps_sum    += eps
    eps_sq_sum += (eps * eps) >> 8
    pwr64      += q
    pwr256     += q
    sat_sum     = min(sat_sum + sat, 65535)
    flag_sum   += f.i + f.q
    declare     = 0
    lock_now    = 0

    if win_count[5:0] == 63:                      # end of a 64-symbol window
        mean     = eps_sum >>> 6
        var64    = max((eps_sq_sum >> 6) - ((mean * mean) >> 8), 0)
        var_sum += var64
        good     = trk ? (pwr64 <= LOCK_PWR) : (var64 <= LOCK_VAR)
        if not locked:
            lock_run = good ? min(lock_run + 1, 2) : 0
            lock_now = (lock_run == 2)
        seed     = wrap24(eps_sum * 4)            # mean eps as a 24-bit angle
        eps_sum = eps_sq_sum = pwr64 = 0

    if win_count == 255:                          # end of a 256-symbol window
        if locked:
            bad = trk ? (pwr256 > UNLOCK_PWR) : (var_sum > UNLOCK_VAR)
        else:
            bad = pwr256 >= prev_pwr256 - (prev_pwr256 >> PLATEAU_SHIFT)
            acq_windows = min(acq_windows + 1, 255)
        bad_run = bad ? min(bad_run + 1, 2) : 0
        if bad_run == 2 or sat_sum > SAT_LIMIT:
            declare = 1
        if not locked and acq_windows >= ACQ_TIMEOUT:
            declare = 1
        report pwr256 as MER and flag_sum as UPDATE_RATE
        prev_pwr256 = pwr256
        pwr256 = var_sum = sat_sum = flag_sum = 0

    win_count = wrap8(win_count + 1)

    if declare:
        locked = 0, lock_run = 0, bad_run = 0, acq_windows = 0
    elif lock_now:
        locked = 1, lock_run = 0, bad_run = 0, acq_windows = 0
        if loop_mode == AUTO and not trk:
            tracking = 1
            integ    = seed

When the integrator is seeded, the seed replaces the integrator value that the
phase loop of 4.6 produced for this symbol; ``theta`` keeps the value the loop
produced. A declaration wins over a lock on the same symbol.

In acquisition the gain-one loop lags by the per-symbol offset, so the decision
error carries a standing rotation and does not separate a true lock from a
72-degree state. Lock is therefore qualified on the spread of ``eps`` while the
loop runs with gain one, and on the decision-error power while it tracks. The
plateau rule catches a channel that settles into a false state without ever
locking, and the acquisition timeout is only a backstop.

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
     - 2048
   * - ``UNLOCK_VAR``
     - 26
     - 32768
   * - ``LOCK_PWR``
     - 28
     - 65536
   * - ``UNLOCK_PWR``
     - 30
     - 1048576
   * - ``PLATEAU_SHIFT``
     - 4
     - 4
   * - ``SAT_LIMIT``
     - 16
     - 64
   * - ``ACQ_TIMEOUT``, in 256-symbol windows
     - 8
     - 32

The reset values are first estimates and are to be set on the floating-point
model.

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
   * - ``prev_pwr256``
     - all ones
     - all ones

When the loop mode is tracking, the channel tracks from its first symbol.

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
