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
  circular partitions in one 2048 x 32 sample RAM written in whole words, with
  drop and flag on a full partition.
- Per-channel power AGC with a fast start, cubic Farrow interpolator, Gardner
  detector, second-order timing loop and 32-bit NCO in a time-shared front end
  that starts one pass per cycle.
- Rate-credit round-robin scheduler with a one-eighth catch-up margin, a burst
  cap and admission of 0.5 to 8 Msym/s per channel under an aggregate cap.
- 48-tap T/2 equalizer with 18-bit taps, rotated-beta stop-and-go update,
  power-of-two step sizes, leakage, counted saturation and a hold after every
  initialization.
- Phasor CORDIC derotation, run-time slicer for 16-, 32-, 64-, 128- and
  256-QAM, vectoring-CORDIC arcsine detector, and a phase loop with four
  modes: the documents' gain-one loop (ACQ), a proportional-integral loop
  (TRK), a proportional-integral loop that shifts from acquisition to tracking
  gains at lock (AUTO, the reset mode) and the gain-one loop followed by a
  seeded tracking loop (AUTO_GAIN1).
- Lock, false-lock and divergence detection with automatic reacquisition of
  the declaring channel; a committed change of loop mode or constellation
  reacquires the channel.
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
make -j4 lint test elab coverage formal mutants
```

This is the command that continuous integration runs through `.ci/run`. A
clean clone ran it in 59 minutes on this machine while other builds shared its
eight cores. A test
listed in `KNOWN_FAILING` of the Makefile runs and prints its failure, which
does not fail the target, and each such test is a known issue below.

Outside continuous integration:

| Target | What it does |
|---|---|
| `make acquire` | the sixteen-channel acquisition set, lock times, every symbol checked |
| `make ser` | post-lock SER at 15, 16 and 17 dB, sixteen channels at once |
| `make paper`, `make edge`, `make qam` | paper-mode flags against the floating-point model, the capture edge at 8 Msym/s, other constellations |
| `make synth` | full-size synthesis and pre-placement timing on ASAP7 |
| `make pnr SAL_UNIT=unit` | layout of the block or one unit with the stock OpenROAD flow |
| `make netlist-x`, `make netlist-test` | the netlist of `make synth` from X in Icarus Verilog, and `top_smoke` on it in Verilator |
| `make format`, `make format-check` | Verible format |

## Measured Results

Each figure below was measured by the make target named with it.

| Item | Target | Measured | Make target |
|---|---|---|---|
| Symbols identical to the model, 96 Msym/s mix of all five constellations | every symbol | 36,096 of 36,096 | `make test` (`top_mix16`) |
| The same on the register-file macro models | every symbol | 36,096 of 36,096 | `make test` (`top_mix16_asap7`) |
| Channels identical to their solo runs | all sixteen | sixteen of sixteen | `make test` (`top_solo`) |
| Other channels unchanged by one channel's noise, stall, reset and reconfiguration | bit-identical | fifteen of fifteen | `make test` (`top_isolation`) |
| Constrained-random scenarios, every symbol checked | six seeds | six of six | `make test` (`top_random_1` to `_6`) |
| Per-channel turnaround, backlogged 8 Msym/s channel | at most 36 cycles | 33 cycles | `make test` (`sal_scheduler`, `top_smoke`) |
| Eligible-to-slot-start wait, sixteen channels eligible at once | at most 64 cycles | 51 cycles | `make test` (`sal_scheduler`) |
| Front-end revisit, sixteen busy channels | 16 cycles | 16.00 mean, 16.06 worst | `make test` (`sal_frontend`) |
| Front-end pass latency | at most 14 cycles | 14 cycles | `make test` (`sal_frontend`, assertion) |
| Eligible-to-issue wait, overtake bound and context ownership, four channels | proved | proved without a depth bound (PDR) for the wait and the overtake bound, k-induction at depth 8 for ownership | `make formal` |
| Blind acquisition, acquisition set of sixteen runs (documents' channel, -130 to +130 kHz) | every run within 6,500 symbols | 14 of 16; worst 5,567, median 4,735 symbols; misses at -130 and -60 kHz | `make acquire` |
| The same set on the floating-point model | every run within 6,500 symbols | 15 of 16; worst 6,399, median 3,903; miss at -130 kHz | `sal_float_model.py` |
| Shortened acquisition run, eight channels | at least four lock | six of eight | `make test` (`top_acquire`) |
| SNR at SER 1e-3, 32-QAM after lock, RTL against the floating-point model | within 0.3 dB | 16.22 dB against 16.13 dB, 0.09 dB apart | `make ser` |
| False lock declared after the input turns to noise or 16-QAM | within 2,000 symbols | 447 and 640 symbols | `make test` (`top_false_lock`) |
| Locked channel given a 72-degree taps state, AUTO and AUTO_GAIN1 | declared or back on the grid within 2,000 symbols | back on the grid after 576 and 320 symbols | `make test` (`top_false_lock`) |
| Tap saturation declared, locked and unlocked | within 2,000 symbols | 192 and 255 symbols | `make test` (`top_false_lock`) |
| 72-degree taps state at symbol 1,000 of acquisition | declared within 2,000 symbols | not declared; first possible declaration at symbol 5,887 | `make test` (`top_false_acq`, known failure) |
| Paper mode: phase accumulator equal to the running sum of detector outputs | every symbol | 20,000 of 20,000 | `make test` (`top_paper`) |
| Paper mode: stop-and-go flags against the floating-point model, 2,000 symbols after the hold | at least 99% of components agree | 62.4% (2,497 of 4,000) | `make paper` |
| Capture edge at 8 Msym/s, +-215 and +-230 kHz, with and without echoes (eight channels) | outcome stated per side | AUTO locks six of eight (not -215 kHz with echoes, not -215 kHz on noise alone); ACQ holds lock on none | `make edge` |
| 16-QAM at +-100 kHz; 64-, 128- and 256-QAM at 0 and 20 kHz | each acquires | 16-QAM locks at 2,623 and 3,647 symbols; 64- to 256-QAM do not lock in 8,000 symbols | `make qam` |
| Line and branch coverage of the RTL, and the test plan's cover points | 90%, every point | 98.6% of lines, 98.8% of branches, twelve of twelve points | `make coverage` |
| Mutants (deliberate test bugs on copies of the RTL) killed | 30, at most two waived | 28 of 28 run, two waived as equivalent | `make mutants` |
| Worst setup slack, slow corner, data pins, before placement | no negative slack | +879.1 ps, no failing endpoint | `make synth` |
| Standard cells and area of the full-size block | | 461,070 cells, 67,473.7 um2, 23 macros | `make synth` |
| Netlist from X in Icarus Verilog: control outputs known after reset | every cycle | 256 of 256 cycles known, from the first reset cycle | `make netlist-x` |
| Units laid out at 333 MHz, WC and BC (setup and hold slack, ps) | no negative slack, no DRC, all nets routed | `sal_scheduler`: WC +1,587.0 / +25.1, BC +2,042.7 / +24.5, 6,557 cells; `sal_egress`: WC +1,305.8 / +29.4, BC +1,911.5 / +24.7, 10,088 cells; both with no DRC violation and no unrouted net | `make pnr SAL_UNIT=sal_scheduler`, `make pnr SAL_UNIT=sal_egress` |

## Known Issues

- Blind acquisition misses its target: 14 of the 16 runs of the acquisition
  set lock within 6,500 symbols in RTL (`make acquire`), and 15 of 16 on the
  floating-point model. The run at -130 kHz never locks, and the RTL also
  misses the run at -60 kHz. About fifty settings of gains, step sizes, hold,
  fast AGC and thresholds were swept on the floating-point model and none
  locked every run. Before the equalizer converges the integrator drifts or
  pulls the wrong way, which a decision-directed loop cannot avoid.
- A 72-degree state forced at symbol 1,000 of acquisition is not declared
  within 2,000 symbols (`top_false_acq`, known failure). The plateau rule is
  armed by symbol count as specified, but the decision-error power stays flat
  for 3,000 to 6,000 symbols before the equalizer converges, so every setting
  that arms it early restarts runs of the acquisition set. The reset values
  (arm 4,095 symbols, horizon four windows) restart no run that locks, and
  their first possible declaration is at symbol 5,887. The timeout remains the
  backstop.
- A channel committed from TRK to ACQ at 0 Hz relocked onto a constellation
  21 degrees off the grid, which the eps-variance lock rule of the gain-one
  modes accepted and never declared (`top_mode_change`, known failure). Every
  other mode pair gave one reacquire and no declaration. At +-130 kHz only AUTO
  acquires, so only the pairs that start from AUTO are run there.
- The gain-one modes (ACQ, AUTO_GAIN1) do not acquire the documents' channel
  above about 20 kHz on the floating-point model, and ACQ shows cycle slips
  even at 0 Hz, because the gain-one loop passes detector noise straight into
  the phase.
- 64-, 128- and 256-QAM do not acquire within 8,000 symbols, in RTL
  (`make qam`) or on the floating-point model, even at 0 or 20 kHz. 16-QAM
  acquires at +-100 kHz.
- At the capture edge of 8 Msym/s (pi/18 times the rate, 222.2 kHz) AUTO
  locks six of the eight runs in RTL and six on the floating-point model, but
  not the same six, and ACQ holds lock on none (`make edge`). Capture is
  therefore not a clean function of the offset near the bound, and the
  specification does not yet state the outcome on each side.
- Paper-mode flags agree with the floating-point model on 62.4% of
  components over the 2,000 symbols after the hold, against the 99% of the
  specification (`make paper`). The runs match until symbol 261, where one
  decision flips on a rounding difference and the gain-one loop turns the
  different detector output into a 26-degree phase difference, after which the
  two runs drift apart. Fed the RTL's phase on every symbol, the
  floating-point model still agrees on only 87.2%, because the taps also
  drift. An independent floating-point run cannot meet a symbol-for-symbol
  bound in a loop that amplifies the first difference, so the measurement
  needs a different definition, which goes back to the specification.
- SER 1e-3 falls at about 16.1 dB Eb/N0 on both the RTL and the
  floating-point model, against the documents' 15 dB.
- Only two units are laid out. The context (34,695 cells) and ingress (9,251)
  fit this machine at full size and have not been run; the front end
  (66,739), control (54,968) and carrier (62,583) are at or over its limit of
  about 60,000 cells, and the equalizer (211,083) has no size parameter to lay
  it out at reduced size. Cell counts are from the flow's synthesis of each
  unit.
- The synthesized netlist has not passed a top-level test against the model.
  `make netlist-test` builds `top_smoke` on it in Verilator, but the build of
  the flat 461,000-cell netlist had not finished after 50 minutes at 4.3 GB,
  and a flattened build would need about 20 GB. A netlist of the scheduler
  alone passed its unit test in a trial outside the make targets.
- Continuous integration takes 59 minutes on a shared machine, against the
  half hour aimed at. Most of it is the top-level builds of the mutant runs
  and the coverage build, each of which compiles the whole block.
- The register tests (`dv/top/tb_sal_regs.sv`) repeat the APB master tasks and
  port block of the top-level testbench instead of sharing one environment.
- The 72-degree state is deposited into the behavioural context RAM, so the
  false-state tests run only in the behavioural build.
