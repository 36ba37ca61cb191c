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
(``sal_float_model.py``) serves the acquisition and symbol-error-rate checks.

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
     - the SystemVerilog model against the Python model on random vectors
   * - ``fe_unit``
     - the front end against the model on sixteen channels, with per-channel
       resets at random offsets of passes, and its service rate
   * - ``engine_unit``
     - the equalizer engine with the carrier against the model, all five
       constellations, both-flags-clear symbols, saturation, phase wrap and
       every loop mode
   * - ``sched_unit``
     - eligibility, rate credits, round robin, in-flight exclusion, the
       eligible-to-issue wait and the backlogged turnaround
   * - ``top_smoke``
     - two channels through ``sal_demod`` against the model
   * - ``top_mix16``
     - sixteen channels at mixed rates and all five constellations totalling
       96 Msym/s, with backpressure and credit throttling, every symbol
       checked, no overflow
   * - ``top_solo``
     - every channel run alone gives the same output as in ``top_mix16``

3 Planned Tests
===============

The following tests are part of the plan and are not written yet.

.. list-table:: Planned tests
   :header-rows: 1

   * - Test
     - What it will check
   * - ``top_chan_reset``
     - per-channel reset in mid-traffic at every cycle offset of a pass and a
       symbol, with full queues and a symbol in flight, and a sample for that
       channel in the first cycle after the reset
   * - ``top_global_reset``
     - ``rst_n`` in mid-traffic, then an APB access, a sample and a credit in
       the first cycle the ports accept
   * - ``top_commit_sweep``
     - commits swept across every cycle around a pick and shadow writes after
       an accepted commit, with no symbol seeing a mix
   * - ``top_admission``
     - enable and commit at 8.5 Msym/s and over the cap refused, with the
       previous configuration kept
   * - ``top_partition_write``
     - a partition write to an enabled channel refused with both channels
       unchanged
   * - ``top_repartition``
     - a disabled channel repartitioned and enabled next to its neighbour,
       with the neighbour unchanged
   * - ``top_tready_stall``
     - ``m_axis_tready`` held low past the block timeout at 96 Msym/s, no
       overflow, drop counts as expected
   * - ``top_slow_sink``
     - a sink returning credits at half the channel's rate, no overflow, drops
       counted
   * - ``top_isolation``
     - one channel fed noise, stalled, reset and reconfigured mid-stream, with
       every other channel identical to its solo run
   * - ``top_false_lock``
     - a 72-degree state after lock and during acquisition, and tap
       saturation, each declared within 2,000 symbols, and only that channel
       reacquires
   * - ``top_acquire``
     - blind acquisition on the documents' channel at +-130 kHz within 6,500
       symbols, and post-lock SER against the floating-point model
   * - ``top_paper_mode``
     - with gain one and no integrator, the phase accumulator is the running
       sum of detector outputs and the flags match the floating-point model
