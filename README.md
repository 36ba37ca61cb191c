# Salerno-DEMOD

Salerno-DEMOD is a sixteen-channel, time-shared blind QAM demodulator back end
for ASAP7 at one 333 MHz clock. It demodulates 16- to 256-QAM at 0.5 to 8
Msym/s per channel and 96 Msym/s in aggregate. Every channel has its own AGC
and timing recovery, a 48-tap T/2 stop-and-go equalizer and rotational
decision-directed carrier recovery, and the channels share one engine that
processes a symbol every three cycles.

```
 s_axis --> Ingress ------> Front end -------> T/2 FIFOs ---+
            sample RAM      AGC, Farrow,                    |
            16 partitions   Gardner, NCO                    v
                                          Scheduler --> Context manager <---------+
                                          rate credits  context RAM, state,       | write-back
                                                        row prefetch              |
                                                              |                   |
                                                              v                   |
                                           Equalizer engine --> Carrier and slicer --> Egress --> m_axis
                                           32 complex lanes     CORDIC, slicer,         queues,   (symbols,
                                                                detector, lock          credits    lock)
                                                                                          ^
 APB <--> Control: shadow and active configuration,                       sink credits ---+
          admission, counters, interrupt                                               --> irq
```

## Features

- AXI4-Stream sample input with the channel in TDEST, never stalled; sixteen
  circular partitions in one 2048 x 32 sample RAM, with drop and flag on a
  full partition.
- Per-channel power AGC, cubic Farrow interpolator, Gardner detector,
  second-order timing loop and 32-bit NCO in a time-shared front end that
  starts one pass per cycle.
- Rate-credit round-robin scheduler with a one-eighth catch-up margin, a burst
  cap and admission of 0.5 to 8 Msym/s per channel under an aggregate cap.
- 48-tap T/2 equalizer with 18-bit taps, rotated-beta stop-and-go update,
  power-of-two step sizes, leakage and counted saturation.
- Phasor CORDIC derotation, run-time slicer for 16-, 32-, 64-, 128- and
  256-QAM, vectoring-CORDIC arcsine detector, gain-one or proportional-integral
  phase loop, and a lock, false-lock and divergence detector with automatic
  reacquisition of the declaring channel.
- AXI4-Stream symbol output with hard level indices, 12-bit soft I/Q and lock,
  per-channel sink credits, block timeout and drop counting.
- APB4 registers with shadowed configuration applied at a symbol boundary, and
  one level interrupt. The C register header is `include/sal_demod_regs.h`.

The design is specified in `doc/`: `interface.rst` (ports, registers, transfer
rules and resets), `algorithm.rst` (the bit-exact per-channel algorithm),
`architecture.rst` (units, slot timing and unit interfaces),
`verification.rst` (model, testbenches and test plan) and `design_review.rst`
(review findings and the tests that cover them).

## Use

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
Verible, and Python 3 with NumPy and SciPy.

```
make lint test elab coverage formal mutants
```

This is the command that continuous integration runs through `.ci/run`.
`make synth` synthesizes and times the design on ASAP7 and is not part of it.
`make format` and `make format-check` apply and check the Verible format.

## Measured Results

Each figure below was measured by the make target named with it.

| Item | Target | Measured | Make target |
|---|---|---|---|
| Symbols identical to the model, 96 Msym/s mix of all five constellations | every symbol | 36,072 of 36,072 | `make test` (`top_mix16`) |
| Channels identical to their solo runs | all sixteen | sixteen of sixteen | `make test` (`top_solo`) |
| Other channels unchanged by one channel's noise, stall, reset and reconfiguration | bit-identical | fifteen of fifteen | `make test` (`top_isolation`) |
| Per-channel turnaround, backlogged 8 Msym/s channel | at most 36 cycles | 33 cycles | `make test` (`sal_scheduler`, `top_smoke`) |
| Eligible-to-slot-start wait, sixteen channels eligible at once | at most 64 cycles | 51 cycles | `make test` (`sal_scheduler`) |
| Front-end revisit, sixteen busy channels | 16 cycles | 16.00 mean, 16.06 worst | `make test` (`sal_frontend`) |
| Front-end pass latency | at most 14 cycles | 14 cycles | `make test` (`sal_frontend`, assertion) |
| Eligible-to-issue wait and context ownership, four channels | proved | proved without a depth bound (PDR; k-induction at depth 8) | `make formal` |
| Line and branch coverage of the RTL | 90% | 98.9% of lines, 98.7% of branches | `make coverage` |
| Mutants killed | 30, at most two waived | 28 of 28 run, two waived as equivalent | `make mutants` |
| Worst setup slack, slow corner, before placement | no negative slack | -29,349 ps (see known issues) | `make synth` |
| Standard cells | | 432,811, 63,583 um2 | `make synth` |

## Known Issues

- `make synth` reports -29,349 ps of setup slack before placement. Every
  failing path ends on one unbuffered net, the sample RAM write mask, which a
  flop drives to 512 macro pins. The worst path that avoids nets of more than
  64 loads has +882 ps. No placement has been run, so the buffered figure is
  not known. The synthesis run predates the change of the T/2 FIFO storage to
  a packed register array.
- No layout has been run. At 432,811 cells the full-size block is far beyond
  what this machine lays out; a reduced-size or unit-by-unit layout is not set
  up yet. Hold timing and the fast corner are not reported.
- Blind acquisition on the documents' channel has not been shown. On the
  floating-point model the reset register values never lock at 130 kHz and
  15 dB, and the best variant found so far, which changes the automatic loop
  mode, the AGC start and the plateau rule, locks 12 of 15 seeded runs within
  6,500 symbols. None of those changes is in the design yet.
- No written test reaches a channel in lock, so the lock and tracking paths
  are checked against the model only in the engine unit test. The cover points
  for lock, tap saturation and a credit restart after traffic are listed as
  unmet in `dv/coverage/unmet.txt`.
- The false-lock, divergence, acquisition, paper-mode and SER tests of the
  test plan are not written yet.
- The ASAP7 register-file macros are assumed to return the old row on a read
  of the row written in the same cycle. Ingress reads the other half of a
  sample word while the first half is written.
