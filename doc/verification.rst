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
   * - ``sal_frontend``
     - the front end against the model on sixteen channels, with per-channel
       resets at random offsets of passes, and its service rate
   * - ``sal_engine``
     - the equalizer engine with the carrier against the model, all five
       constellations, both-flags-clear symbols, saturation, phase wrap and
       every loop mode
   * - ``sal_scheduler``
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
   * - ``top_chan_reset``
     - per-channel resets in mid-traffic at every offset from 0 to 35 cycles
       after a slot start of the channel, with full queues, a symbol in flight
       and a beat presented, and samples in the reset cycle and the cycle
       after it; every other channel identical to its model
   * - ``top_isolation``
     - one channel fed noise, stalled past the block timeout, reset and
       reconfigured mid-stream; every other channel identical to its solo run
       and no admitted channel overflows
   * - ``top_tready_stall``
     - ``m_axis_tready`` held low past the block timeout at 96 Msym/s; drops
       per channel equal to ``CNT_DROP`` and no overflow
   * - ``top_slow_sink``
     - a sink returning credits at about half the channel's rate; no overflow
       and drops counted, other channels identical to their solo runs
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

2.1 Abnormal Conditions
-----------------------

Every row of the abnormal-condition table of *Salerno-DEMOD Interface*,
section 5, is reached by the tests below.

.. list-table:: Abnormal conditions and their tests
   :header-rows: 1

   * - Condition
     - Tests
   * - sample for a full partition
     - ``regs_partition``, ``regs_irq``
   * - sample for a disabled channel or one in reset
     - ``top_chan_reset``, ``top_isolation``
   * - T/2 FIFO full
     - ``sal_frontend``
   * - channel without sink credit
     - ``top_mix16``, ``top_chan_reset``
   * - channel unable to send for ``BLOCK_TIMEOUT`` cycles
     - ``top_tready_stall``, ``top_isolation``, ``regs_irq``
   * - retiring symbol finds its queue full
     - ``top_slow_sink``
   * - enable or commit over admission
     - ``regs_admission``
   * - enable with an invalid partition
     - ``regs_partition``
   * - write to ``PART`` of an enabled channel
     - ``regs_partition``
   * - tap saturation
     - ``sal_engine``
   * - false lock, divergence or acquisition timeout
     - ``sal_engine``, ``regs_irq`` (acquisition timeout on noise)
   * - APB access to an unmapped address
     - ``regs_map``
   * - ``rst_n`` asserted
     - ``regs_reset``
   * - per-channel reset
     - ``top_chan_reset``, ``top_isolation``

3 Proofs, Coverage and Mutants
==============================

``make formal`` proves two properties with SymbiYosys on a copy of the package
reduced to four channels. The scheduler's eligible-to-issue wait stays within
64 cycles (abc pdr, unbounded), and a context's rows and state are written only
by the slot of the channel that owns it (k-induction at depth 8). Each harness
also has cover tasks, which must all be reached. Every property is written a
second time as concurrent SVA in its module and runs in simulation. At four
channels the wait proof cannot tell round robin from a fixed priority, because
a channel stays in flight for longer than four slots.

``make coverage`` rebuilds the tests with line and cover-point coverage, merges
the data and requires 90% of the RTL's statement blocks and branches.
Exclusions, each with its reason, are in ``dv/coverage/exclusions.txt``, and
cover points that no written test reaches yet are in ``dv/coverage/unmet.txt``.

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of
the RTL and runs the row's test. The rows are deliberate test bugs, drawn once
with ``shuf`` from a fixed seed, fifteen in control logic and fifteen in the
datapath. Two rows are waived as equivalent, with the reason in the table.

4 Planned Tests
===============

The following tests are part of the plan and are not written yet.

.. list-table:: Planned tests
   :header-rows: 1

   * - Test
     - What it will check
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
