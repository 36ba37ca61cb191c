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
with an empty HOME ran it in 55 minutes (3,322 s) on this machine while the
layout of the context took four of its eight cores and, for the first half
hour, a synthesis took one more. The suite has not been timed on an idle
machine since its last four tests were added. The test builds compile through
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

Each figure below was measured by the make target named with it. Figures of
`make acquire`, `make qam` and `make ser` come from the design before the last
lock detector change (the eps-variance shift, `tracking` at a declaration and
the turned trial points), which acts only in the gain-one loop forms or after a
declaration, and were not measured again after it.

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
| Blind acquisition, acquisition set of sixteen runs (documents' channel, -130 to +130 kHz) | every run within 6,500 symbols | 14 of 16; worst 5,247, median 4,159 symbols; misses at -115 and -60 kHz | `make acquire` |
| The same set on the floating-point model | every run within 6,500 symbols | 15 of 16; worst 6,399, median 3,903; miss at -130 kHz | `sal_float_model.py` |
| Shortened acquisition run, eight channels | at least four lock | six of eight | `make test` (`top_acquire`) |
| SNR at SER 1e-3, 32-QAM after lock, RTL against the floating-point model | within 0.3 dB | 16.22 dB against 16.13 dB, 0.09 dB apart | `make ser` |
| False lock declared after the input turns to noise or 16-QAM | within 2,000 symbols | 447 and 640 symbols | `make test` (`top_false_lock`) |
| Locked channel given a 72-degree taps state, AUTO and AUTO_GAIN1 | declared or back on the grid within 2,000 symbols | back on the grid after 576 and 320 symbols | `make test` (`top_false_lock`) |
| Tap saturation declared, locked and unlocked | within 2,000 symbols | 192 and 255 symbols | `make test` (`top_false_lock`) |
| 72-degree taps state at symbol 1,000 of acquisition | declared or back on the grid within 2,000 symbols | neither; the six channels lock on the grid at 3,327 to 5,887 symbols | `make test` (`top_false_acq`, known failure) |
| Committed change of loop mode or constellation on a locked channel, every mode pair | exactly one reacquire, no declaration before relock | every pair but AUTO to AUTO_GAIN1 at +130 kHz, which is declared by the plateau rule at 5,887 symbols before its relock | `make test` (`top_mode_change`, known failure) |
| Noise on 128- and 256-QAM channels (and 32-QAM) in ACQ and AUTO_GAIN1 | every lock on noise declared within 2,000 symbols | no lock on any of ten channels in 6,500 symbols | `make test` (`top_noise_hiqam`) |
| Declaration in AUTO_GAIN1 with `auto_reacq` clear, 100 to 130 kHz | back in gain-one form, relock held 2,000 symbols on the grid | relocks are declared again or lock off the grid; two of four channels never hold lock | `make test` (`top_declare_gain1`, known failure) |
| 72-degree taps state after lock in ACQ, 100 to 130 kHz, 30 to 40 dB | declared within 2,000 symbols | one of six; +100 kHz declared after 4,608 symbols, -100 kHz not declared, +-130 kHz never hold lock | `make test` (`top_acq_lag72`, known failure) |
| 72-degree taps state at symbol 2,500 of a converged channel kept from locking (`LOCK_VAR` zero) | declared or back on the grid within 2,000 symbols | back on the grid on six of six, within 1,339 symbols | `make test` (`top_false_conv`) |
| Paper mode: phase accumulator equal to the running sum of detector outputs | every symbol | 20,000 of 20,000 | `make test` (`top_paper`) |
| Paper mode: stop-and-go flags against the floating-point model, one step from the bit-exact state, every symbol after the hold | every component outside the fixed-point bound agrees | 37,437 of 37,437; 515 boundary components, 21 of them differ; RTL flags and state equal to the model's on 20,000 of 20,000 symbols (`top_paper`) | `make paper` |
| Capture edge at 8 Msym/s, +-215 and +-230 kHz, with and without echoes (eight channels) | outcome stated per side | AUTO locks six of eight (not -215 kHz with echoes, not -215 kHz on noise alone); ACQ holds lock on none | `make edge` |
| 16-QAM at +-100 kHz, 64-, 128- and 256-QAM at +-100 kHz, documents' channel | each acquires | 16-QAM locks at 1,727 and 1,919 symbols; 64- to 256-QAM do not lock in 8,000 symbols | `make qam` (`acq_qam`) |
| 64-, 128- and 256-QAM on weakened echoes, reset settings | each acquires | 64-QAM at +20 and -20 kHz with echoes at 0.1 locks at 1,343 and 6,847 symbols (one declaration), at +100 kHz without echo at 1,215; 128-QAM at +-20 kHz without echo at 6,079 and 7,039; 256-QAM at 0 kHz without echo does not lock | `make qam` (`acq_qam_mild`) |
| 128- and 256-QAM with the floating-point model's channel settings (`acq_ki`, `acq_kp`, `agc_shift`) | each acquires | eight of eight; 128-QAM at 831 to 4,799 symbols, 256-QAM at 6,527 and 1,791 | `make qam` (`acq_qam_set`) |
| Line and branch coverage of the RTL, and the test plan's cover points | 90%, every point | 99.0% of lines, 98.4% of branches, twelve of twelve points | `make coverage` |
| Mutants (deliberate test bugs on copies of the RTL) killed | 30, at most two waived | 28 of 28 run, two waived as equivalent | `make mutants` |
| Worst setup slack, slow corner, data pins, before placement | no negative slack | +909.7 ps, no failing endpoint, on the design before the AGC rounding and the last lock detector change | `make synth` |
| Standard cells and area of the full-size block | | 483,585 cells, 70,471.8 um2, 23 macros, on the same design | `make synth` |
| Netlist from X in Icarus Verilog: control outputs known after reset | every cycle | 256 of 256 cycles known, from the first reset cycle | `make netlist-x` |
| Netlist in Icarus Verilog: symbols identical to the Python model, two 8 Msym/s channels | every symbol | 240 of 240, 5,631 cycles in 27 minutes, on the netlist from before the rotated-grid statistic | `make netlist-test` |
| Units laid out at 333 MHz, WC and BC (setup and hold slack, ps) | no negative slack, no DRC, all nets routed | `sal_scheduler`: WC +1,587.0 / +25.1, BC +2,042.7 / +24.5, 6,557 cells; `sal_egress`: WC +1,305.8 / +29.4, BC +1,911.5 / +24.7, 10,088 cells; `sal_ingress` (full size, eight sample RAM macros placed with their halo): WC +741.5 / +68.2, BC +1,746.6 / +14.7, 18,120 cells; `sal_equalizer` at the reduced size of `syn/config.mk` (six taps): WC +1,305.9 / +54.6, BC +2,135.6 / +24.8, 29,977 cells, 30,100 nets; all four with no DRC violation and no unrouted net | `make pnr SAL_UNIT=sal_scheduler`, `make pnr SAL_UNIT=sal_egress`, `make pnr SAL_UNIT=sal_ingress`, `make pnr SAL_UNIT=sal_equalizer` |

## Known Issues

- Blind acquisition misses its target: 14 of the 16 runs of the acquisition
  set lock within 6,500 symbols in RTL (`make acquire`, misses at -115 and
  -60 kHz), and 15 of 16 on the floating-point model (miss at -130 kHz). The
  limit is the frequency pull-in of the decision-directed loop near the
  capture bound, not the equalizer. A constant-modulus start of the equalizer
  was tried on the floating-point model: it opens the eye within 256 to 512
  symbols, but locks 45 of 48 runs over the acquisition set and two more seed
  sets, as the present design does. A frequency seed taken from a
  ring-weighted fourth power of the equalizer output over 1,000 symbols,
  found by a search of 450 candidate offsets, locked all 48 runs within 3,007
  symbols and acquired 64-QAM on the documents' channel, but such a search
  over stored symbols has no form that meets the design rules here. Lag
  differentials of the same fourth power err by up to 46 degrees per symbol,
  and a swept integrator locked 3 and 4 of 16.
- A 72-degree taps state forced at symbol 1,000 of acquisition is neither
  declared nor back on the grid within 2,000 symbols (`top_false_acq`, known
  failure). The equalizer has not converged at symbol 1,000, so the turned
  taps are another unconverged state, which slices as badly at every trial
  angle as on the grid. The rotated-grid statistic therefore does not see it,
  and the plateau rule cannot be armed that early without restarting runs of
  the acquisition set. A converged state kept from locking and then turned
  goes back to the grid (`top_false_conv`), so no top-level test reaches the
  rotated-grid rule before lock; the engine test (`sal_engine`) does.
- The gain-one modes (ACQ, AUTO_GAIN1) do not acquire the documents' channel
  above about 20 kHz on the floating-point model, and ACQ shows cycle slips
  even at 0 Hz, because the gain-one loop passes detector noise straight into
  the phase. Three tests fail on it. In `top_acq_lag72` two of six channels
  (+-130 kHz) never hold lock, and a 72-degree state forced after lock at
  +100 kHz is declared 4,608 symbols after onset and at -100 kHz not at all.
  In `top_declare_gain1` the relocks after a declaration are declared again
  or lock off the grid. In `top_mode_change` the channel committed from AUTO
  to AUTO_GAIN1 at +130 kHz never acquires and is declared by the plateau
  rule before a relock, which the test plan forbids. That test passed before
  the AGC rounding, because the channel then did not relock within the run.
- The TRK case of design review finding 27 (a declaration returns `tracking`
  to one) is checked by the model check and the engine test only, because no
  top-level test declares a TRK channel with `auto_reacq` clear.
- 64-, 128- and 256-QAM do not acquire the documents' channel within 8,000
  symbols, in RTL (`make qam`) or on the floating-point model, at any offset
  from 0 to +-100 kHz. Its echoes leave an interference of 1.02, 1.43 and
  2.06 grid units rms per axis on these constellations, so the eye is closed
  and the decision-directed carrier loop cannot pull in before the equalizer
  opens the eye. With the echoes weakened, 64-QAM acquires at 0 and +-20 kHz
  and 128-QAM without echo, and with the floating-point model's settings for
  the channel (`acq_qam_set`) all eight 128- and 256-QAM runs acquire. 256-QAM
  at the reset settings does not acquire even without echo.
- At the capture edge of 8 Msym/s (pi/18 times the rate, 222.2 kHz) AUTO
  locks six of the eight runs in RTL and six on the floating-point model, but
  not the same six, and ACQ holds lock on none (`make edge`). Capture is
  therefore not a clean function of the offset near the bound, and the
  specification does not yet state the outcome on each side.
- SER 1e-3 falls at about 16.1 dB Eb/N0 on both the RTL and the
  floating-point model, against the documents' 15 dB.
- `make synth` and the netlist runs (`make netlist-x`, `make netlist-test`)
  have not been repeated since the rotated-grid statistic (netlist runs), the
  AGC rounding and the last lock detector change (all three). The last adds
  twelve bits of state per channel and four multipliers to each trial slicer.
- Four of the eight units are laid out: the scheduler, the egress and the
  ingress at full size and the equalizer at its reduced size of six taps. The
  ingress needed hand placement of its macros (`syn/sal_ingress_macros.tcl`)
  and a 20 ps hold margin. The context (full size, 15 context RAM macros
  placed by hand) failed its first run in clock tree repair, because every
  input register and RAM data pin missed hold by up to 357 ps against the 50
  ps minimum input delay, and 11,549 hold buffers reached the flow's limit;
  its second run takes the inputs as launched 300 ps behind the clock tree
  (`SAL_LAUNCH_LATENCY`), passed clock tree repair with 1,963 hold buffers and
  was still in detailed routing, with 13,394 violations in its first repair
  pass, when this list was written. The front end (66,739 cells),
  control (54,968) and carrier (86,098 before the last lock detector change)
  are over the machine's limit of about 60,000 cells and have no reduced size
  defined. Cell counts are from the flow's synthesis of each unit.
- The netlist passes one short test (`make netlist-test`, 120 symbols on each
  of two channels), because Icarus Verilog runs it at about four cycles per
  second. In an earlier run of that test, never repeated, one output beat was
  reported with unknown bits although its printed value was the model's, and
  the testbench then lost its place in that channel. It is not explained.
- The 72-degree state is deposited into the behavioural context RAM, so the
  false-state tests run only in the behavioural build.
- Continuous integration took 55 minutes in its last run, against the aim of
  half an hour, with a layout sharing the machine (see Use).
- The model check runs on seed 1, which reaches every cover point of the
  model testbench. Seed 2 matches on every symbol but reaches no rotated-grid
  declaration.
