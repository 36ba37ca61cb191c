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
                                                                  |      ^                ^
                                                         capture  v      | seed           |
                                                                Frequency search          |
                                                                capture RAM, FFT,         |
                                                                seed table                |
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
- Frequency search for the automatic loop modes: the fourth power of each
  channel's equalizer output (plain or ring-weighted) is captured over 1,024
  symbols, one shared 256-point FFT engine finds the peak bin, and a channel
  that has not locked restarts its loop from that offset at a fixed symbol,
  704 symbols after its capture, so its output is independent of the other
  channels. A per-channel search epoch keeps a stale request or result from
  being applied.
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
with an empty HOME ran it in 26 minutes (1,549 s) on this machine, with a
netlist simulation in Icarus Verilog and a synthesis report on two more cores
for part of the run and no layout. Later commits changed only the documents
and two known-failing tests (a longer watchdog for `top_mode_change` and the
alignment of the search tests). The test program's initial processes, one
coroutine of about 175,000 lines for the top-level testbench, are compiled
without optimization (`dv/top/sal_test_program.mk`), which took that file's
compile from over twenty minutes to under two.
The test builds compile through
ccache with the cache in the build folder, so the coverage and mutant builds
of one run compile only the files that their own flags or change make new,
and the mutants start after their tests have passed on the unchanged RTL.
Without ccache every file is compiled and the results are the same. A test
listed in `KNOWN_FAILING` of the Makefile runs and prints its failure, which
does not fail the target, and each such test is a known issue below.

Outside continuous integration:

| Target | What it does |
|---|---|
| `make acquire` | the acquisition set and its two extra seed sets, sixteen channels each, lock times, every symbol checked |
| `make ser` | post-lock SER at 15, 16 and 17 dB, sixteen channels at once |
| `make paper`, `make edge`, `make qam` | paper-mode flags against the floating-point model one symbol at a time, the capture edge at 8 Msym/s in ACQ, AUTO and AUTO_GAIN1, the other-constellation set with its lock budgets |
| `make synth` | full-size synthesis and pre-placement timing on ASAP7 |
| `make pnr SAL_UNIT=unit` | layout of the block or one unit with the stock OpenROAD flow, at the reduced size of `syn/config.mk` where one is set (`SAL_PARAMS=` gives the full size) |
| `make netlist-x`, `make netlist-test`, `make netlist-rtl` | the netlist of `make synth` in Icarus Verilog, from X and against the model's symbols on two channels, and the same netlist testbench on the RTL in Verilator |
| `make format`, `make format-check` | Verible format |

## Measured Results

Each figure below was measured by the make target named with it, on the
design with the frequency search unless the row says otherwise.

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
| Blind acquisition, acquisition set and two extra seed sets (documents' channel, -130 to +130 kHz, 48 runs) | every run within 6,500 symbols | 44 of 48: `acq16` 15 of 16 (worst 5,887, median 3,775, miss at -100 kHz), `acq16_b` 15 of 16 (worst 3,775, median 3,263, miss at +100 kHz), `acq16_c` 14 of 16 (worst 6,015, median 3,455, misses at +-80 kHz); every symbol equal to the model | `make acquire` |
| The same 48 runs on the floating-point model | every run within 6,500 symbols | 44 of 48, worst 6,079, median 3,487 | `sal_float_model.py` |
| The same 48 runs on the floating-point model with the search as first planned (loop frozen, taps held, ring weights) | | 32 of 48, median 5,919 | `sal_float_model.py` |
| Shortened acquisition run, eight channels, -130 to +130 kHz | every channel locks within 6,500 symbols | eight of eight, worst 5,823, median 4,543 | `make test` (`top_acquire`) |
| Frequency search service time per request, 256-point FFT and peak | at most 1,280 cycles | 1,207 cycles | `make test` (`sal_freq_search`) |
| Sixteen requests at once behind one in service, request to seed | within `L` = 704 symbols at 33 cycles (23,172 cycles) | 19,267 cycles worst | `make test` (`sal_freq_search`) |
| FFT peak and seed against the class model: random captures, a tone in every bin of both signs, full scale, ties, stale requests | every request | 649 requests, every bin and epoch equal | `make test` (`sal_freq_search`) |
| SNR at SER 1e-3, 32-QAM after lock, RTL against the floating-point model | within 0.3 dB | 16.22 dB against 16.13 dB, 0.09 dB apart | `make ser` |
| False lock declared after the input turns to noise or 16-QAM | within 2,000 symbols | passes; 447 and 640 symbols on the design before the frequency search, not read again | `make test` (`top_false_lock`) |
| Locked channel given a 72-degree taps state, AUTO and AUTO_GAIN1 | declared or back on the grid within 2,000 symbols | passes; back on the grid after 576 and 320 symbols on the design before the frequency search, not read again | `make test` (`top_false_lock`) |
| Tap saturation declared, locked and unlocked | within 2,000 symbols | passes; 192 and 255 symbols on the design before the frequency search, not read again | `make test` (`top_false_lock`) |
| 72-degree taps state at symbol 1,000 of acquisition | never locked off the grid, locked on the grid within 6,500 symbols | three of six lock within 6,500 symbols; channels 0, 1 and 3 are declared once and do not lock in time | `make test` (`top_false_acq`, known failure) |
| Committed change of loop mode or constellation on a locked channel, every mode path at 0 and +-130 kHz | exactly one reacquire, no declaration before relock | the +-130 kHz channels do not hold lock for 512 symbols before the stream ends, and one channel locks 11.2 degrees off the grid after its commit | `make test` (`top_mode_change`, known failure) |
| Noise on 128- and 256-QAM channels (and 32-QAM) in ACQ and AUTO_GAIN1 | every lock on noise declared within 2,000 symbols | no lock on any of ten channels in about 6,500 symbols, no declaration | `make test` (`top_noise_hiqam`) |
| Declaration in AUTO_GAIN1 with `auto_reacq` clear, 100 to 130 kHz | back in gain-one form, relock held 2,000 symbols on the grid | relocks are declared again or lock off the grid; two of four channels never hold lock | `make test` (`top_declare_gain1`, known failure) |
| 72-degree taps state after lock in ACQ, 60 to 100 kHz | declared within 2,000 symbols | one of four declared, 4,608 symbols after onset | `make test` (`top_acq_lag72`, known failure) |
| 72-degree taps state at symbol 2,500 of a converged channel kept from locking (`LOCK_VAR` zero) | declared or back on the grid within 2,000 symbols | passes; back on the grid on six of six, within 1,339 symbols on the design before the frequency search, not read again | `make test` (`top_false_conv`) |
| Paper mode: phase accumulator equal to the running sum of detector outputs | every symbol | 20,000 of 20,000 | `make test` (`top_paper`) |
| Paper mode: stop-and-go flags against the floating-point model, one step from the bit-exact state, every symbol after the hold | every component outside the fixed-point bound agrees | 37,437 of 37,437; 515 boundary components, 21 of them differ; RTL flags and state equal to the model's on 20,000 of 20,000 symbols (`top_paper`) | `make paper` |
| Capture edge at 8 Msym/s, +-215 and +-230 kHz (either side of pi/18 times the rate, 222.2 kHz), with and without echoes, eight channels per mode | outcome stated per side | AUTO locks eight of eight on both sides (2,559 to 7,551 symbols); AUTO_GAIN1 holds lock at the end on four of eight (+-215 and +230 kHz with echoes, -215 kHz without); ACQ holds lock on none; every symbol equal to the model | `make edge` |
| Other constellations at the reset configuration, eight runs each: 16- and 64-QAM on the documents' echoes at 15 and 20 dB, 128- and 256-QAM on echoes of 0.1 and 0.05 at 23 and 26 dB, -130 to +130 kHz | every run within 6,500 (16-, 64-QAM) and 13,000 symbols (128-, 256-QAM), no restart | 16-QAM eight of eight (639 to 1,791 symbols); 64-QAM none of eight; 128-QAM one of eight (6,143 symbols); 256-QAM none of eight; no declaration within the budget, fifteen plateau declarations after it (14,079 to 15,103 symbols) on unlocked runs; every symbol equal to the model | `make qam` (`qam_set`, `qam_set_hi`) |
| 64-, 128- and 256-QAM on weakened echoes, reset settings | each acquires | 64-QAM at +20 and -20 kHz with echoes at 0.1 locks at 1,343 and 3,647 symbols, at +100 kHz without echo at 1,215; 128-QAM at +-20 kHz without echo and 256-QAM at 0 kHz without echo do not lock (the floating-point model locks the 128-QAM runs at 4,415 and 1,535); no declaration; every symbol equal to the model; run by hand, because `make qam` stops at the first failing set | `make qam` (`acq_qam_mild`) |
| 128- and 256-QAM with the floating-point model's channel settings (`acq_ki`, `acq_kp`, `agc_shift`) | each acquires | five of eight; 128-QAM at 0 and +20 kHz, with and without echoes, at 831 to 2,623 symbols, the two -20 kHz runs do not lock; 256-QAM one of two (1,791); every symbol equal to the model; run by hand, because `make qam` stops at the first failing set | `make qam` (`acq_qam_set`) |
| Line and branch coverage of the RTL, and the test plan's cover points | 90%, every point | 99.3% of lines (586 of 590), 98.3% of branches (647 of 658), fourteen of fourteen points | `make coverage` |
| Mutants (deliberate test bugs on copies of the RTL) killed | 30, at most two waived | 38 of 38 run, two waived as equivalent; one more row is kept as a comment because it does not build | `make mutants` |
| Worst setup slack, slow corner, data pins, before placement | no negative slack | +893.3 ps, no failing endpoint (APB address to read data) | `make synth` |
| Standard cells and area of the full-size block | | 544,282 cells, 81,492.8 um2, 33 macros | `make synth` |
| Netlist from X in Icarus Verilog: control outputs known after reset | every cycle | 256 of 256 cycles known, on the netlist of the design with the frequency search | `make netlist-x` |
| Netlist in Icarus Verilog: symbols identical to the Python model, two 8 Msym/s channels | every symbol | 240 of 240, 5,631 cycles in 27 minutes, on the netlist from before the rotated-grid statistic | `make netlist-test` |
| Units laid out at 333 MHz, WC and BC (setup and hold slack, ps) | no negative slack, no DRC, all nets routed | `sal_scheduler`: WC +1,587.0 / +25.1, BC +2,042.7 / +24.5, 6,557 cells; `sal_egress`: WC +1,305.8 / +29.4, BC +1,911.5 / +24.7, 10,088 cells; `sal_ingress` (full size, eight sample RAM macros placed with their halo): WC +741.5 / +68.2, BC +1,746.6 / +14.7, 18,120 cells; `sal_equalizer` at the reduced size of `syn/config.mk` (six taps): WC +1,305.9 / +54.6, BC +2,135.6 / +24.8, 29,977 cells, 30,100 nets; all four with no DRC violation and no unrouted net | `make pnr SAL_UNIT=sal_scheduler`, `make pnr SAL_UNIT=sal_egress`, `make pnr SAL_UNIT=sal_ingress`, `make pnr SAL_UNIT=sal_equalizer` |

## Known Issues

- Blind acquisition misses its target: 44 of the 48 runs of the acquisition
  set and its two extra seed sets lock within 6,500 symbols in RTL
  (`make acquire`) and 44 of 48 on the floating-point model. This is the
  second design of the frequency search. The first, as planned (loop frozen
  and taps held at the centre spike until the seed, ring-weighted fourth
  power), locked 32 of 48 on the floating-point model, because the held taps
  leave the documents' echoes in the capture and their interference moves
  symbols across ring boundaries. The search now runs beside a normal
  acquisition and seeds only a channel still unlocked at its seed symbol,
  with the plain fourth power. Its capture of 1,024 symbols is still too
  short on this channel: even on ideal on-time samples only 27 of the 48
  peaks fall within one bin of the true offset. The four misses do not lock
  within 8,000 symbols. Since `PLATEAU_ARM` resets to 12,288 the plateau
  rule no longer restarts them on the floating-point model (`make acquire`
  not rerun).
- 64-, 128- and 256-QAM do not acquire at the reset configuration. In RTL
  (`make qam`) 16-QAM locks eight of eight, 64-QAM none, 128-QAM one
  (6,143 symbols) and 256-QAM none of eight, and the floating-point model
  gives the same picture. The search finds the offset of most of these runs
  within one bin, but the equalizer does not open the eye. On the
  floating-point model the acquisition loop (`acq_kp` 1, `acq_ki` 7) turns
  the constellation with every wrong decision faster than the equalizer
  converges. A narrow loop (`acq_kp` 4 to 7) lets the equalizer converge,
  but it does not pull in the error of up to half a bin (0.6 kHz) that the
  search leaves, so the constellation keeps turning. The 15-dB 64-QAM runs
  also settle at a decision-error power of about 84,000 per window even with
  the carrier phase given, just above `LOCK_PWR`. No reset value tried meets
  the target. `EQ_HOLD` 2,000 with `acq_kp` 4 and `acq_ki` 13 locks two of
  eight 64-QAM and three of sixteen 128- and 256-QAM runs in time, but only
  26 of the 48 acquisition runs. The channel settings of `acq_qam_set` lock
  five of eight 128-QAM runs within 13,000 symbols and no 256-QAM run.
- The plateau rule restarts no run of `qam_set` or `qam_set_hi` before its
  lock target (design review finding 35). `PLATEAU_ARM` is 16 bits wide and
  resets to 12,288, so the first plateau declaration can come at symbol
  14,079. In `make qam` no 16- or 64-QAM run is declared, and the fifteen
  128- and 256-QAM runs still unlocked are declared by the plateau rule
  between symbols 14,079 and 15,103, after their budget.
- The ring weights of the fourth power (`SEARCH_RING`) help only where the
  eye is open before the equalizer converges, and reset to off.
- The capture length is fixed at 1,024 symbols and the register field is an
  enable (`SEARCH_EN`), not a length, because a shorter capture would let a
  channel queue a second request before its first is served, which breaks
  the queue depth and the bound on `L`.
- `top_false_acq` fails: with the taps turned by 72 degrees at symbol 1,000,
  channel 0 (AUTO) is declared once and does not lock within 6,500 symbols,
  and channel 3 (AUTO_GAIN1) locks at symbol 3,583 but shows lock up to 39.5
  degrees off the grid until its declarations at 4,095 and 5,375.
- `top_false_hiqam` fails: the 256-QAM channels never hold lock, so their
  false states are never formed, and the 64-QAM channels turned 72 degrees
  after lock are not declared within 2,000 symbols.
- ACQ is the documents' loop and slips. At 60 to 100 kHz and 30 to 40 dB
  (`top_acq_lag72`) its lock slips by a quarter turn every few hundred
  symbols while the eps-variance rule keeps it locked: the channels at
  +-100 kHz never hold a slip-free window, and the other four, whose
  72-degree state is turned back to the grid at once, later show lock off
  the grid. At 8 Msym/s (`make edge`) it holds no lock at +-215 kHz, inside
  pi/18, at 15 dB.
- AUTO_GAIN1 now takes every gain-one window mean into its increment and
  holds lock at the end on seven of the eight `make edge` channels (three
  before); the one at 230 kHz with echoes is declared twice and ends
  unlocked. In `top_declare_gain1` a channel that locked before its search
  ended is given a noise burst during the capture, is declared, and then
  takes the search's seed from that capture: it relocks 64 symbols later
  with its integrator 6 degrees per symbol off and is declared again.
- `top_mode_change` fails: channels at +-130 kHz (4 to 11) do not hold lock
  for 512 symbols before the stream ends, four of them never reaching a
  commit, each with two declarations, and channel 2 locks 11.2 degrees off the
  grid after its commit.
- `top_search_backlog` fails on a throughput fault of the block, not on
  corrupt data. The sixteen captures end in sixteen consecutive slots in
  channel order and the reacquire of channel 0 lands 450 cycles after its
  symbol S retired, while its request is in service. After the release the
  scheduler picks channel 15 (8 Msym/s, 100 symbols ahead on its samples,
  paced at its own rate) only once every 57 cycles, in step with the other
  fifteen channels at 5.86 Msym/s, although it has two T/2 samples, an output
  credit and no symbol in flight for about half of the cycles and about 100
  of every 667 slots stay empty. By cycle 89,224 it has sent 1,524 symbols,
  exactly as many as each of the others, its 368-sample partition
  overflows and the dropped sample spoils symbol 1,710 onwards. The earlier
  mismatch at symbol 1,648 was the same overflow, reached sooner because the
  test then paced the channel at 8.8 Msym/s. The same sixteen channels
  without the search test overflow channel 15 at symbol 284 when the
  samples of the equal-rate channels arrive in channel order
  (`+test=mix16 +stim=build/stim/search_backlog +stall=0 +pace_in_phase`)
  and pass with random pacing phases.
- `top_search_stale` fails on one late lock. The eighteen cases land in
  their windows, every symbol and `SEED` match the model, and no sample is
  dropped. Channel 1, enabled while its request is in service, is seeded
  with bin 116 for its offset of -100 kHz (about bin -70) and neither locks
  nor is declared within 6,500 symbols of the enable, an acquisition miss as
  in the first item. Channels 0, 2 and 11 also get bins far from their
  offsets after their initializations and lock within 2,900 symbols.
- The TRK case of design review finding 27 (a declaration returns `tracking`
  to one) is checked by the model check and the engine test only.
- The seed of a channel that locks on its seed symbol (window mean added to
  the seed) is in both models and the RTL and asserted, but no test reaches
  it.
- At the capture edge of 8 Msym/s the outcome per side and mode is measured
  (`make edge`) but not yet stated in the specification.
- SER 1e-3 falls at about 16.1 dB Eb/N0 on both the RTL and the
  floating-point model, against the documents' 15 dB (`make ser`, design
  before the frequency search, not repeated).
- `make synth` infers one small memory outside the RAM wrapper, the
  frequency search's request queue (16 x 14 bits), which synthesis maps to
  flops. Design review finding 13 asks that flop arrays be written so that
  no memory is inferred. `make netlist-test` was not repeated on the netlist
  of the present design (`make netlist-x` was).
- Layouts: four of the ten units are laid out (scheduler, egress and ingress
  at full size, the equalizer at six taps). The context at full size (51,351
  cells, fifteen macros placed by hand) passed placement, clock tree (1,963
  hold buffers) and global routing with no setup or hold violation after
  repair, in its second attempt; detailed routing had not finished its first
  pass after 43 minutes (80% with 6,877 violations) and was stopped. The
  front end has a four-channel layout size (`NUM_FE_CHANNELS`) but was not
  laid out. The control (54,968 cells), the carrier and the frequency search
  were not laid out.
- The netlist passes one short test (`make netlist-test`), on an older
  netlist. An earlier run reported one output beat with unknown bits and
  then lost its place in that channel; it is not explained.
- The 72-degree state is deposited into the behavioural context RAM, so the
  false-state tests run only in the behavioural build.
- The model check runs on seed 1, which reaches every cover point of the
  model testbench, and seeds 2 and 3 do too. Seed 4 matches on every symbol
  but reaches no plateau declaration.
