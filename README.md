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

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Verible, and
Python 3 with NumPy and SciPy.

```
make lint test elab
```

This is the command that continuous integration runs through `.ci/run`.
Further targets are `make synth` (ASAP7 synthesis and timing),
`make format` and `make format-check`.

## Measured Results

Each figure below was measured by the make target named with it.

| Item | Target | Measured | Make target |
|---|---|---|---|
| Channels identical to the model, 96 Msym/s mix of all five constellations | every symbol | 36,072 of 36,072 symbols | `make test` (`top_mix16`) |
| Channels identical to their solo runs | all sixteen | sixteen of sixteen | `make test` (`top_solo`) |
| Per-channel turnaround, backlogged 8 Msym/s channel | at most 36 cycles | 33 cycles | `make test` (`sal_scheduler`, `top_smoke`) |
| Eligible-to-slot-start wait, sixteen channels | at most 64 cycles | 51 cycles | `make test` (`sal_scheduler`) |
| Front-end revisit, sixteen busy channels | 16 cycles | 16.00 mean, 16.06 worst | `make test` (`sal_frontend`) |
| Front-end pass latency | at most 14 cycles | 14 cycles | `make test` (`sal_frontend`, assertion) |

## Known Issues

- Blind acquisition on the documents' channel has not been shown. On the
  floating-point model, the reset register values never lock at 130 kHz and
  15 dB, and the best register set found locked three of seven seeded runs
  within 6,500 symbols. The gain-one acquisition loop slips under noise near
  the capture bound, the AGC starts far from its final gain, and the plateau
  rule fires before the equalizer has converged.
- The false-lock, divergence, acquisition, paper-mode and SER tests of the
  test plan are not written yet.
- Coverage, formal proofs and mutants do not run in continuous integration
  yet.
- The ASAP7 register-file macros are assumed to return the old row on a read
  of the row written in the same cycle. Ingress reads the other half of a
  sample word while the first half is written.
