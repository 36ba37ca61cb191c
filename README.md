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
- Lock, false-lock and divergence detection, with trial slicers at +-18
  degrees that catch a converged constellation off the grid, and automatic
  reacquisition of the declaring channel. A committed change of loop mode or
  constellation reacquires the channel.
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
make -j6 lint coverage test elab formal mutants
```

This is the command that continuous integration runs through `.ci/run`,
which installs ccache, NumPy and SciPy where they are missing. A clean clone
with an empty HOME ran it in 26 minutes (1,532 s) on this machine while a layout
and a synthesis shared its eight cores. The test builds compile through
ccache with the cache in the build folder, so the coverage and mutant builds
of one run compile only the files that their own flags or change make new,
and the mutants start after their tests have passed on the unchanged RTL.
Without ccache every file is compiled and the results are the same. A test
listed in `KNOWN_FAILING` of the Makefile runs and prints its failure, which
does not fail the target, and each such test is a known issue below.

Outside continuous integration:

| Target | What it does |
|---|---|
| `make acquire` | the sixteen-channel acquisition set, lock times, every symbol checked |
| `make ser` | post-lock SER at 15, 16 and 17 dB, sixteen channels at once |
| `make paper`, `make edge`, `make qam` | paper-mode flags against the floating-point model one symbol at a time, the capture edge at 8 Msym/s, other constellations |
| `make synth` | full-size synthesis and pre-placement timing on ASAP7 |
| `make pnr SAL_UNIT=unit` | layout of the block or one unit with the stock OpenROAD flow, at the reduced size of `syn/config.mk` where one is set (`SAL_PARAMS=` gives the full size) |
| `make netlist-x`, `make netlist-test`, `make netlist-rtl` | the netlist of `make synth` in Icarus Verilog, from X and against the model's symbols on two channels, and the same netlist testbench on the RTL in Verilator |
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
| Six-tap equalizer of the layout flow against the full engine with the other taps held at zero | every response and write-back | 40,000 responses and 120,000 write-backs | `make test` (`sal_eq_reduced`) |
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
| 72-degree taps state at symbol 1,000 of acquisition | declared or back on the grid within 2,000 symbols | neither; the six channels lock on the grid at 3,327 to 5,887 symbols | `make test` (`top_false_acq`, known failure) |
| Committed change of loop mode or constellation on a locked channel, every mode pair | exactly one reacquire, no declaration before relock | every pair | `make test` (`top_mode_change`) |
| Paper mode: phase accumulator equal to the running sum of detector outputs | every symbol | 20,000 of 20,000 | `make test` (`top_paper`) |
| Paper mode: stop-and-go flags against the floating-point model, one step from the bit-exact state, every symbol after the hold | every component outside the fixed-point bound agrees | 37,437 of 37,437; 515 boundary components, 21 of them differ; RTL flags and state equal to the model's on 20,000 of 20,000 symbols (`top_paper`) | `make paper` |
| Capture edge at 8 Msym/s, +-215 and +-230 kHz, with and without echoes (eight channels) | outcome stated per side | AUTO locks six of eight (not -215 kHz with echoes, not -215 kHz on noise alone); ACQ holds lock on none | `make edge` |
| 16-QAM at +-100 kHz, 64-, 128- and 256-QAM at +-100 kHz, documents' channel | each acquires | 16-QAM locks at 2,623 and 3,647 symbols; 64- to 256-QAM do not lock in 8,000 symbols | `make qam` (`acq_qam`) |
| 64-, 128- and 256-QAM on weakened echoes, reset settings | each acquires | 64-QAM at +-20 kHz with echoes at 0.1 locks at 2,175 and 2,943 symbols, at +100 kHz without echo at 511; 128-QAM at +-20 kHz without echo at 4,863 and 6,591 (one loss, relocked); 256-QAM at 0 kHz without echo does not lock; 16-QAM reference at 2,111 | `make qam` (`acq_qam_mild`) |
| 128- and 256-QAM with the floating-point model's channel settings (`acq_ki`, `acq_kp`, `agc_shift`) | each acquires | one of eight locks (128-QAM at 0 kHz with echoes at 0.1, symbol 5,759); the floating-point model locks all eight | `make qam` (`acq_qam_set`) |
| Line and branch coverage of the RTL, and the test plan's cover points | 90%, every point | 99.0% of lines, 98.9% of branches, twelve of twelve points | `make coverage` |
| Mutants (deliberate test bugs on copies of the RTL) killed | 30, at most two waived | 28 of 28 run, two waived as equivalent | `make mutants` |
| Worst setup slack, slow corner, data pins, before placement | no negative slack | +909.7 ps, no failing endpoint | `make synth` |
| Standard cells and area of the full-size block | | 483,585 cells, 70,471.8 um2, 23 macros | `make synth` |
| Netlist from X in Icarus Verilog: control outputs known after reset | every cycle | 256 of 256 cycles known, from the first reset cycle | `make netlist-x` |
| Netlist in Icarus Verilog: symbols identical to the Python model, two 8 Msym/s channels | every symbol | 240 of 240, 5,631 cycles in 27 minutes, on the netlist from before the rotated-grid statistic | `make netlist-test` |
| Units laid out at 333 MHz, WC and BC (setup and hold slack, ps) | no negative slack, no DRC, all nets routed | `sal_scheduler`: WC +1,587.0 / +25.1, BC +2,042.7 / +24.5, 6,557 cells; `sal_egress`: WC +1,305.8 / +29.4, BC +1,911.5 / +24.7, 10,088 cells; `sal_ingress` (full size, eight sample RAM macros placed with their halo): WC +741.5 / +68.2, BC +1,746.6 / +14.7, 18,120 cells; all three with no DRC violation and no unrouted net | `make pnr SAL_UNIT=sal_scheduler`, `make pnr SAL_UNIT=sal_egress`, `make pnr SAL_UNIT=sal_ingress` |

## Known Issues

- Blind acquisition misses its target: 14 of the 16 runs of the acquisition
  set lock within 6,500 symbols in RTL (`make acquire`), and 15 of 16 on the
  floating-point model. The run at -130 kHz never locks, and the RTL also
  misses the run at -60 kHz. About fifty settings of gains, step sizes, hold,
  fast AGC and thresholds were swept on the floating-point model and none
  locked every run. Before the equalizer converges the integrator drifts or
  pulls the wrong way, which a decision-directed loop cannot avoid.
- A 72-degree taps state forced at symbol 1,000 of acquisition is neither
  declared nor back on the grid within 2,000 symbols (`top_false_acq`, known
  failure). The equalizer has not converged at symbol 1,000, so the turned
  taps are another unconverged state, which slices as badly at every trial
  angle as on the grid. The rotated-grid statistic therefore does not see it,
  the plateau rule cannot be armed that early without restarting runs of the
  acquisition set (its first possible declaration is at symbol 5,887), and
  the channels go on to lock on the grid at 3,327 to 5,887 symbols. A
  converged state 15 to 21 degrees off the grid of 32-QAM is declared after
  two 64-symbol windows, in the engine test (`sal_engine`) and on the
  floating-point model, but no top-level test forces one before lock.
- The gain-one modes (ACQ, AUTO_GAIN1) do not acquire the documents' channel
  above about 20 kHz on the floating-point model, and ACQ shows cycle slips
  even at 0 Hz, because the gain-one loop passes detector noise straight into
  the phase.
- Three faults of the gain-one modes found in review are open, without tests
  yet (design review findings 23 to 25): noise on a 128- or 256-QAM channel in
  ACQ or AUTO_GAIN1 qualifies the eps-variance lock and is never declared,
  because one LOCK_VAR serves every constellation; a 72-degree state that
  carries the gain-one lag at 100 to 130 kHz is not declared in ACQ; and with
  `auto_reacq` clear, a declaration in AUTO_GAIN1 leaves `tracking` set, so
  the next lock reseeds the integrator with about zero.
- 64-, 128- and 256-QAM do not acquire the documents' channel within 8,000
  symbols, in RTL (`make qam`) or on the floating-point model, at any offset
  from 0 to +-100 kHz. Its echoes leave an interference of 1.02, 1.43 and
  2.06 grid units rms per axis on these constellations, so the eye is closed,
  the decision-directed carrier loop cannot pull in before the equalizer
  opens the eye, and the equalizer cannot open it while the phase slips. With
  the echoes weakened, 64-QAM acquires at 0 and +-20 kHz and 128-QAM without
  echo, on both models. 256-QAM does not acquire even without echo with the
  reset settings, and no setting acquires it at +-20 kHz on the
  floating-point model. A start-up phase that does not depend on decisions
  (a frequency detector, or a constant-modulus start) would be needed.
- The AGC update shifts its error right without rounding, so the output power
  settles below the AGC target by up to 2^(agc_shift - 1) at the error's
  scale, about 20% at `agc_shift` 17. The floating-point model has no such
  bias. This is the likely reason why the 128- and 256-QAM settings that
  acquire on the floating-point model acquire one channel of eight in RTL
  (`make qam`, `acq_qam_set`): the floating-point model with the bias added
  shows the same pattern, which was not checked further. The RTL and the
  bit-exact model agree on every symbol.
- At the capture edge of 8 Msym/s (pi/18 times the rate, 222.2 kHz) AUTO
  locks six of the eight runs in RTL and six on the floating-point model, but
  not the same six, and ACQ holds lock on none (`make edge`). Capture is
  therefore not a clean function of the offset near the bound, and the
  specification does not yet state the outcome on each side.
- SER 1e-3 falls at about 16.1 dB Eb/N0 on both the RTL and the
  floating-point model, against the documents' 15 dB.
- The netlist runs (`make netlist-x`, `make netlist-test`) were measured on
  the netlist of the design before the rotated-grid statistic was added to
  the carrier (461,070 cells against 483,585 now) and have not been repeated
  on the present netlist.
- Three of the eight units are laid out at full size: the scheduler, the
  egress and the ingress. The ingress passed on its third run: with the flow's
  macro placer its clock buffers found no legal site between the macros, so
  its macros are placed by hand (`syn/sal_ingress_macros.tcl`), and its first
  routed result missed hold by 2.1 ps at the BC corner, so its hold repair
  keeps a 20 ps margin. The context (34,695 cells) fits this machine at full
  size and has not been run, because a layout takes one to two hours here and
  one runs at a time. The equalizer has a reduced size for layout (six taps
  in three rows of two lanes, 28,439 cells, `SAL_PARAMS_sal_equalizer`), which
  has not been laid out. The front end (66,739), control (54,968) and carrier
  (86,098 with the rotated-grid statistic) are over the machine's limit of
  about 60,000 cells and have no reduced size defined. Cell counts are from
  the flow's synthesis of each unit.
- The netlist passes one short test (`make netlist-test`, 120 symbols on each
  of two channels), because Icarus Verilog runs it at about four cycles per
  second. In an earlier run of that test, never repeated, one output beat was
  reported with unknown bits although its printed value was the model's, and
  the testbench then lost its place in that channel. It is not explained.
- The 72-degree state is deposited into the behavioural context RAM, so the
  false-state tests run only in the behavioural build.
- The testbench keeps `SAL_NETLIST` guards around its monitors of internal
  nets from an earlier Verilator netlist build, which no target uses now.
