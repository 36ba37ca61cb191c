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
  detector, second-order timing loop whose integrator is held within its
  pull-in range of 0.39%, and 32-bit NCO in a time-shared front end that starts
  one pass per cycle.
- Rate-credit round-robin scheduler with a 5/32 catch-up margin, a burst
  cap and admission of 0.5 to 8 Msym/s per channel under an aggregate cap.
  The scheduler and the front end serve backlogged channels first, with no
  channel overtaken twice, so a fast channel keeps up when slower ones
  receive their samples in step.
- 48-tap T/2 equalizer with 18-bit taps, rotated-beta stop-and-go update,
  power-of-two step sizes, leakage, counted saturation and a hold after every
  initialization.
- Phasor CORDIC derotation, run-time slicer for 16-, 32-, 64-, 128- and
  256-QAM, vectoring-CORDIC arcsine detector, and a phase loop with four
  modes: the documents' gain-one loop (ACQ), a proportional-integral loop
  (TRK), a proportional-integral loop that shifts from acquisition to tracking
  gains at lock (AUTO, the reset mode) and the gain-one loop with an
  increment that each 64-symbol window's mean moves towards the offset,
  followed by a tracking loop at lock (AUTO_GAIN1).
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
  per-channel sink credits, a credit restart that the sink requests on
  `credit_clear` after a reset of its own, block timeout and drop counting.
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
of version 1.0.2 with an empty HOME ran it in 29 minutes (1,718 s) on this
machine with nothing else running, within the target of half an hour; 57
tests passed with six known failures, and coverage, formal and the mutants
passed. The test program's initial
processes, one coroutine of about 175,000 lines for the top-level testbench, are
compiled without optimization (`dv/top/sal_test_program.mk`), which took that
file's compile from over twenty minutes to under two, so the test program is
not split into separate processes.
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
| `make throughput` | the random admissible-mix check of `sal_throughput` on 100 mixes at four arrival phases each |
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
| Ten channels fed Gaussian noise for 1.2 M cycles and then clean 16-QAM, `tr_ki` 11 to 16 (two at the reset `FRONT`), beside four clean channels | no overflow, every noise-first channel locked within 6,500 symbols of its reacquire | no overflow, discard or drop; ten of ten relocked 127 to 255 symbols after their first reacquire, with timing integrators of up to 1.51 × 10^7 at the return; every symbol equal to the model | `make test` (`top_noise_return`) |
| Resets of the sink alone on `credit_clear` (4, 9 and 1 cycles) while a 4 Msym/s channel is blocked for want of credits | credits equal to the sink's free places, the blocked channel sends again, no other symbol lost | every channel filled exactly its free places after each restart; the blocked channel sent again 14 to 35 cycles after `credit_restart` fell; the other four channels equal to the model | `make test` (`top_sink_reset`) |
| Egress restart alone: clears with and without a waiting beat, in the first cycle after `rst_n`, longer than the block timeout with a sink that waits for a valid beat, and random | every beat, `credit_restart` and `credit_ready` as specified, every cycle | passes | `make test` (`sal_egress_restart`) |
| Constrained-random scenarios, every symbol checked | six seeds | six of six | `make test` (`top_random_1` to `_6`) |
| Per-channel turnaround, backlogged 8 Msym/s channel | at most 36 cycles | 33 cycles | `make test` (`sal_scheduler`, `top_smoke`) |
| 8 Msym/s channel among fifteen 5.86 Msym/s channels whose samples arrive in step, in channel order (95.9 Msym/s) | no overflow, every symbol | no overflow, 23,999 symbols equal to the model; scheduler model 35.71 cycles a symbol for the fast channel (41.7 needed), front end one pass every 16.00 cycles (20.83 needed) | `make test` (`top_in_phase16`, `sal_scheduler`, `sal_frontend`) |
| Random rate mixes within the admission rules through ingress, front end and scheduler, in step and at random arrival phases | no overflow, no backlog | 20 of 20 runs (ten mixes, two phases) | `make test` (`sal_throughput`) |
| The same on 100 mixes from another seed at four phases each | no overflow, no backlog | 400 of 400 runs, 53.9 million cycles; fullest partition 3 of 128 samples, lowest ratio of served to arriving symbols 0.9947 | `make throughput` |
| Symbols retiring in their channel's reset cycle, by `CHAN_RESET` and by a disable | no counter, status or interrupt change | five such retires and six stale ones dropped, 195 live retires counted, 477 register checks against the interface specification | `make test` (`sal_control`) |
| Per-channel reset of a backlogged 8 Msym/s channel at every cycle offset within a slot | registers read their reset values, other channels equal to the model | 68 resets at 35 distinct offsets after a pick, every check met | `make test` (`top_reset_sweep`) |
| Refused and admitted enables, single channels and one write of five | error bits only on the channels that fail a check, refused channels silent | every case as specified, admitted channels equal to the model | `make test` (`top_enable_rules`) |
| Eligible-to-slot-start wait, sixteen channels eligible at once | at most 64 cycles | 51 cycles (`sal_scheduler`); 45 cycles in `top_mix16` | `make test` (`sal_scheduler`, `top_mix16`) |
| Six-tap equalizer of the layout flow against the full engine with the other taps held at zero | every response and write-back | 40,000 responses and 120,000 write-backs | `make test` (`sal_eq_reduced`) |
| Front-end revisit, sixteen busy channels | 16 cycles | 16.00 mean, 16.06 worst | `make test` (`sal_frontend`) |
| Front-end pass latency | at most 14 cycles | 14 cycles | `make test` (`sal_frontend`, assertion) |
| Eligible-to-issue wait, overtake bound and context ownership, four channels | proved | proved without a depth bound: PDR for the wait, k-induction of length 8 for the overtake bound and ownership | `make formal` |
| Blind acquisition, acquisition set and two extra seed sets (documents' channel, -130 to +130 kHz, 48 runs) | every run within 6,500 symbols | 44 of 48: `acq16` 15 of 16 (worst 5,887, median 3,775, miss at -100 kHz), `acq16_b` 15 of 16 (worst 3,775, median 3,263, miss at +100 kHz), `acq16_c` 14 of 16 (worst 6,015, median 3,455, misses at +-80 kHz); every symbol equal to the model | `make acquire` |
| The same 48 runs on the floating-point model | every run within 6,500 symbols | 44 of 48, worst 6,079, median 3,487 | `sal_float_model.py` |
| The same 48 runs on the floating-point model with the search as first planned (loop frozen, taps held, ring weights) | | 32 of 48, median 5,919 | `sal_float_model.py` |
| Shortened acquisition run, eight channels, -130 to +130 kHz | every channel locks within 6,500 symbols | eight of eight, worst 5,823, median 4,543 | `make test` (`top_acquire`) |
| Frequency search service time per request, 256-point FFT and peak | at most 1,280 cycles | 1,207 cycles | `make test` (`sal_freq_search`) |
| Sixteen requests at once behind one in service, request to seed | within `L` = 704 symbols at 33 cycles (23,172 cycles) | 19,267 cycles worst | `make test` (`sal_freq_search`) |
| Sixteen captures ending in sixteen consecutive slots, one channel 8 Msym/s and backlogged, channel 0 reacquired while its request is in service | every seed at `S + L`, channels 1 to 15 identical to their solo runs | passes: 33,599 symbols equal to the model, `SEED` equal to the model, fifteen of fifteen identical | `make test` (`top_search_backlog`) |
| `AUTO_GAIN1` channel that locks on its seed symbol (`SEARCH_START` 128, six channels, both signs) | the seed alone replaces the integrator | six of six reach the case; every symbol and `SEED` equal to the model | `make test` (`top_seed_lock`) |
| FFT peak and seed against the class model: random captures, a tone in every bin of both signs, full scale, ties, stale requests | every request | 649 requests, every bin and epoch equal | `make test` (`sal_freq_search`) |
| Search after 1,024 reacquires without a seed (epoch wrapped), same bin found again | the seed applied with its new entry, assertions on | passes: `SEED` bin 5 equal to the model after both seed symbols, 9,000 symbols equal to the model | `make test` (`top_seed_wrap`) |
| SNR at SER 1e-3, 32-QAM after lock, RTL against the floating-point model | within 0.3 dB | 16.32 dB against 16.16 dB, 0.16 dB apart | `make ser` |
| False lock declared after the input turns to noise or 16-QAM | within 2,000 symbols | passes; 447 and 640 symbols on the design before the frequency search, not read again | `make test` (`top_false_lock`) |
| Locked channel given a 72-degree taps state, AUTO and AUTO_GAIN1 | declared or back on the grid within 2,000 symbols | passes; back on the grid after 576 and 320 symbols on the design before the frequency search, not read again | `make test` (`top_false_lock`) |
| Tap saturation declared, locked and unlocked | within 2,000 symbols | passes; 192 and 255 symbols on the design before the frequency search, not read again | `make test` (`top_false_lock`) |
| 72-degree taps state at the first symbol after the search capture (1,280) | never locked off the grid, locked on the grid within 6,500 symbols | three of six lock on the grid (3,327 to 3,839 symbols); channels 0 and 3 do not lock, and channel 1 shows lock 43.1 degrees off the grid before its declaration | `make test` (`top_false_acq`, known failure) |
| Committed change of loop mode or constellation on a locked channel, all twelve ordered mode pairs (ACQ and TRK pairs at 0, +-20 and +80/-90 kHz, AUTO and AUTO_GAIN1 pairs at 0 and +-130 kHz) | exactly one reacquire, no declaration before relock, relock on the grid | exactly one reacquire and no early declaration on every commit; 11 checks fail, all on ACQ relocks: parts of channels 2 and 4 locked 9 to 20.3 degrees off the grid, and channel 5 at +80 kHz with no correlating part | `make test` (`top_mode_change`, known failure) |
| Noise on 128- and 256-QAM channels (and 32-QAM) in ACQ and AUTO_GAIN1 | every lock on noise declared within 2,000 symbols | no lock on any of ten channels in about 6,500 symbols, no declaration | `make test` (`top_noise_hiqam`) |
| Declaration in AUTO_GAIN1 with `auto_reacq` clear, 100 to 130 kHz | declared or back on the grid within 2,000 symbols, relock held 2,000 symbols on the grid | three of four pass; channel 2, given a noise burst during its capture, relocks at 2,047 on the seed of that capture and is declared again at 2,559 | `make test` (`top_declare_gain1`, known failure) |
| 72-degree taps state after lock in ACQ, 60 to 100 kHz | declared or back on the grid within 2,000 symbols | the +-100 kHz channels never hold a slip-free lock for 512 symbols; the others are back on the grid but later show lock off the grid (61 failed checks) | `make test` (`top_acq_lag72`, known failure) |
| 72-degree taps state after lock on 64- and 256-QAM (256-QAM in AUTO only), and tap saturation | declared or back on the grid within 2,000 symbols; saturation declared | passes: back on the grid after 320 to 512 symbols on four channels, saturation declared after 128 and 192 symbols | `make test` (`top_false_hiqam`) |
| 72-degree taps state at symbol 2,500 of a converged channel kept from locking (`LOCK_VAR` zero) | declared or back on the grid within 2,000 symbols | passes; back on the grid on six of six, within 1,339 symbols on the design before the frequency search, not read again | `make test` (`top_false_conv`) |
| Paper mode: phase accumulator equal to the running sum of detector outputs | every symbol | 20,000 of 20,000 | `make test` (`top_paper`) |
| Paper mode: stop-and-go flags against the floating-point model, one step from the bit-exact state, every symbol after the hold | every component outside the fixed-point bound agrees | 37,437 of 37,437; 515 boundary components, 21 of them differ; RTL flags and state equal to the model's on 20,000 of 20,000 symbols (`top_paper`) | `make paper` |
| Capture edge at 8 Msym/s, +-215 and +-230 kHz (either side of pi/18 times the rate, 222.2 kHz), with and without echoes, eight channels per mode | the outcome per side and mode of the algorithm specification, section 4.8 | 22 of 24 as stated: ACQ unlocked on eight of eight; AUTO locked on seven of eight (the -230 kHz channel without echoes, seeded at bin 81 for about -118, does not lock in 8,000 symbols); AUTO_GAIN1 locked on seven of eight (the +230 kHz channel with echoes ends unlocked after two declarations); every symbol equal to the model | `make edge` (fails) |
| Other constellations at the reset configuration, eight runs each: 16- and 64-QAM on the documents' echoes at 15 and 20 dB, 128- and 256-QAM on echoes of 0.1 and 0.05 at 23 and 26 dB, -130 to +130 kHz | every run within 6,500 (16-, 64-QAM) and 13,000 symbols (128-, 256-QAM), no restart | 16-QAM eight of eight (639 to 1,791 symbols); 64-QAM none of eight; 128-QAM one of eight (6,143 symbols); 256-QAM none of eight; no declaration within the budget, fifteen plateau declarations after it (14,079 to 15,103 symbols) on unlocked runs; every symbol equal to the model | `make qam` (`qam_set`, `qam_set_hi`) |
| 64-, 128- and 256-QAM on weakened echoes, reset settings | each acquires | 64-QAM at +20 and -20 kHz with echoes at 0.1 locks at 1,343 and 3,647 symbols, at +100 kHz without echo at 1,215; 128-QAM at +-20 kHz without echo and 256-QAM at 0 kHz without echo do not lock (the floating-point model locks the 128-QAM runs at 4,415 and 1,535); no declaration; every symbol equal to the model; run by hand, because `make qam` stops at the first failing set | `make qam` (`acq_qam_mild`) |
| 128- and 256-QAM with the floating-point model's channel settings (`acq_ki`, `acq_kp`, `agc_shift`) | each acquires | five of eight; 128-QAM at 0 and +20 kHz, with and without echoes, at 831 to 2,623 symbols, the two -20 kHz runs do not lock; 256-QAM one of two (1,791); every symbol equal to the model; run by hand, because `make qam` stops at the first failing set | `make qam` (`acq_qam_set`) |
| Line and branch coverage of the RTL, and the test plan's cover points | 90%, every point | 99.3% of lines (604 of 608), 98.5% of branches (674 of 684), sixteen of sixteen points, the stale request given up in service by `top_search_restart` alone | `make coverage` |
| Mutants (deliberate test bugs on copies of the RTL) killed | 30, at most two waived | 38 of 38 run, two waived as equivalent; one more row is kept as a comment because it does not build | `make mutants` |
| Worst setup slack, slow corner, data pins, before placement | no negative slack | +876.0 ps, no failing endpoint (APB address to read data); scheduler +1,201.0 ps, front end +1,041.0 ps, carrier +1,055.1 ps, egress +1,349.8 ps | `make synth` |
| Standard cells and area of the full-size block, and memories inferred outside the RAM wrapper | none writable | 547,952 cells, 81,907.2 um2, 33 macros; thirteen inferred memories, all constant tables (the twiddle ROM and twelve small lookup tables), none writable | `make synth`, `make elab` |
| Netlist from X in Icarus Verilog: control outputs known after reset | every cycle | 256 of 256 cycles known, on the netlist of 1.0.2 and on those of 1.0.1, 1.0 and before the backlog priority | `make netlist-x` |
| Netlist in Icarus Verilog: symbols identical to the Python model, two 8 Msym/s channels, every output beat checked for unknown bits | every symbol, no unknown bit | 240 of 240, 5,631 cycles, no beat with unknown bits, on the netlist of 1.0.2 and on those of 1.0.1, 1.0 and before the backlog priority | `make netlist-test` |
| Units laid out at 333 MHz, WC and BC (setup and hold slack, ps) | no negative slack, no DRC, all nets routed | Laid out again on 1.0.2: `sal_scheduler`: WC +1,115.6 / +7.8, BC +1,834.5 / +15.6, 8,646 cells, 8,964 nets; `sal_egress`: WC +1,336.1 / +36.1, BC +1,934.5 / +30.8, 10,412 cells, 10,502 nets; `sal_freq_search` (full size, ten capture and work RAM macros placed by hand with their halo): WC +1,038.7 / +60.0, BC +1,924.1 / +13.0, 25,948 cells, 26,665 nets, 42.6% of a 120 um square; `sal_frontend` at the four-channel size of `syn/config.mk` with its full pass pipeline: WC +900.2 / +46.3, BC +1,542.7 / +16.0, 38,083 cells, 38,053 nets, 48.7% of a 105 um square. Laid out on earlier releases and not again: `sal_ingress` (full size, eight sample RAM macros placed with their halo): WC +741.5 / +68.2, BC +1,746.6 / +14.7, 18,120 cells; `sal_equalizer` at the reduced size of `syn/config.mk` (six taps), before its lane signals were renamed and an assertion was added: WC +1,305.9 / +54.6, BC +2,135.6 / +24.8, 29,977 cells, 30,100 nets; of the carrier, `sal_phasor`: WC +1,557.0 / +12.9, BC +2,177.4 / +26.9, 5,916 cells, and `sal_search_capture`: WC +976.8 / +27.3, BC +1,757.0 / +23.8, 14,774 cells, and `sal_lock_detector` (inputs launched 100 ps late, second attempt): WC +622.5 / +22.0, BC +1,570.4 / +23.4, 12,282 cells, all three at full size. All nine with no DRC violation and no unrouted net | `make pnr SAL_UNIT=sal_scheduler`, `make pnr SAL_UNIT=sal_egress`, `make pnr SAL_UNIT=sal_freq_search`, `make pnr SAL_UNIT=sal_frontend`, `make pnr SAL_UNIT=sal_ingress`, `make pnr SAL_UNIT=sal_equalizer`, `make pnr SAL_UNIT=sal_phasor`, `make pnr SAL_UNIT=sal_search_capture`, `make pnr SAL_UNIT=sal_lock_detector` |

## Release Notes

Version 1.0.2 fixes three faults found at the block's ports (design review
findings 41 to 43) and those that a review of the fixes found (44 to 49). On
noise the timing integrator walked beyond the loop's pull-in range, so a
returning signal was never reacquired, and at the step limit the front end
outran the scheduler's margin and overflowed its partition. The integrator is
now held within the pull-in range of 0.39%, and the scheduler's rate margin
is 5/32, which serves the front end at its step limit. The integrator limit
is reached on noise and with the fastest integrator settings, but on none of
the inputs of `make acquire`, `make edge`, `make ser` and `make qam`, whose
timing integrators stay below 1.3 × 10^7 against the limit of 1.68 × 10^7 on
the Python model of the front end, so their symbols are those of 1.0.1.
`make acquire`, `make edge` and `make throughput` were run again on 1.0.2
and give the figures of 1.0.1, and `make ser` and `make qam` were not run
again. A reset of the sink alone left the credits wrong until `rst_n`. The
new input `credit_clear` restarts the credit
exchange, and a blocked channel now leaves its blocked state once it holds a
credit and no symbol waits, so a sink that waits for a valid beat gets it
back. The carrier's check of the seed table follows the search engine's
writes, so an equal entry written after the search epoch wraps no longer
stops a simulation. New tests: `top_noise_return`, `top_sink_reset`,
`top_seed_wrap` and `sal_egress_restart`. The interface specification also
states ten behaviours that it had left open and corrects one about a
disable and a pending commit.

Version 1.0.1 fixes two faults found after 1.0. A symbol retiring in its
channel's reset cycle changed that channel's status, interrupt and counter
registers (design review finding 39), and a refused write of several
channels set error bits for channels that had passed their own checks
(finding 38). The scheduler's overtake record moved from the RTL to the
formal harness, which builds it from the scheduler's ports, and the
admission's rate tree follows the channel count. New tests cover the
control unit alone (`sal_control`), enable refusals (`top_enable_rules`),
per-channel resets at every offset within a slot (`top_reset_sweep`) and
stale search requests (`top_search_restart`). The detector's zero input is
a new known issue with its test (`top_mirror`, finding 40). The front end is
laid out at four channels and three of the carrier's sub-modules at full size.
The datapath behaves as before, and `make acquire`, `make edge` and `make ser`
give the figures of 1.0 on this release. Its targets missed after two
attempts are those of 1.0 below.

Version 1.0 holds every unit of the architecture in RTL, the frequency
search included, with no known data corruption or hang, and synthesizes
with positive slack at 333 MHz. It misses targets of the requirements,
each after two attempts and listed below with its best figure: blind
acquisition locks 44 of the 48 runs, 64- to 256-QAM do not acquire at the
reset configuration, the gain-one modes (ACQ, and AUTO_GAIN1 at the
capture edge) do not hold lock where the tests require it, and two of the
24 capture-edge channels end otherwise than the specification states. Five of the ten
units are laid out.

## Known Issues

The acquisition and lock targets below are missed after two designs of the
frequency search and are released as they stand, with their best figures.

- Blind acquisition misses its target: 44 of the 48 runs of the acquisition
  set and its two extra seed sets lock within 6,500 symbols in RTL
  (`make acquire`, run again on the present design with the same result)
  and 44 of 48 on the floating-point model. The first design of the search,
  as planned (loop frozen and taps held at the centre spike until the seed,
  ring-weighted fourth power), locked 32 of 48 on the floating-point model,
  because the held taps leave the documents' echoes in the capture and their
  interference moves symbols across ring boundaries. The search now runs
  beside a normal acquisition and seeds only a channel still unlocked at its
  seed symbol, with the plain fourth power. Its capture of 1,024 symbols is
  still too short on this channel: even on ideal on-time samples only 27 of
  the 48 peaks fall within one bin of the true offset. The line of the
  fourth power of 32-QAM stands about 11 dB over the mean noise bin after
  1,024 symbols, while the largest of the other bins is typically 8 dB over
  it, and the echoes, the four-symbol sums and half-bin offsets take the
  rest. On the floating-point model a capture of 2,048 symbols (512
  entries, a 512-point FFT, `L` estimated at 1,536) puts 43 of the 48 peaks
  within one bin and locks 48 of 48 within 6,500 symbols, the latest at
  5,887 (`sal_float_model.py --set search_entries=512
  search_latency=1536`). It doubles the capture RAM and adds an FFT stage
  and a bin bit, and is not in the RTL.
- Acquisition after a full initialization favours positive offsets in the
  bit-exact model, which the RTL matches symbol for symbol, because the
  detector of the algorithm specification, section 4.5, gives a zero input
  the angle 14,587 (80.1 degrees) instead of zero. The delay line is empty
  after a full initialization, so the first `ref_tap / 2 + 1` symbols (four
  at the reset reference tap 7) have a zero equalizer output. They raise the mean eps of the first window by 912, and
  at symbol 63 AUTO_GAIN1 adds 5.0 degrees a symbol (69.6 kHz at
  5 Msym/s) to its increment, while AUTO's integrator takes 2.5 degrees
  (34.8 kHz) from the same four symbols. A reacquire keeps the delay line
  and is not affected. On 24 exact mirror pairs of echo-free 32-QAM at
  22 dB, 80 to 131 kHz, with the search off, the positive offset of the
  bit-exact model locked first in 20 pairs and the negative in 1
  (AUTO_GAIN1), and 21 against 1 in AUTO. With eps forced to zero for a
  zero input the counts are 4 against 4 and 7 against 5. The
  floating-point model gives a zero input no angle, and it is mirror
  symmetric except for the two's complement limits of its clamps. A zero
  eps for a zero input was built and run on the design: the acquisition
  sets then locked 46 of 48 (`make acquire`), but `top_acquire`,
  `top_false_hiqam` and `top_seed_lock` failed, which lock only with the
  positive kick, and `make ser` ended 0.34 dB from the floating-point
  model, past its 0.3 dB limit. The rule is therefore not in this release,
  and `top_mirror`, which checks that the first-window eps sums of six
  exact mirror pairs cancel, is a known failure. The
  search itself does not depend on the sign. At +-130 kHz on 32-QAM it
  finds the bin within one on 2 to 10 of 24 runs of either sign on every
  model, and on 138 and 133 of 400 sets of ideal noiseless on-time
  symbols, because the line falls half a bin off the grid and the
  four-symbol entries attenuate it at that rate.
- In `top_search_stale` the searches after a full initialization (enable
  or reset) of channels 0, 1, 2 and 11 peaked at bins 122, 116, 98 and 90
  against about 70, -70, 42 and 70, while every reacquire in the run found
  its bin within one. On the floating-point model this is the weak capture
  above, not the initialization: over sixteen channels and thirteen
  capture windows, 135 of 208 peaks fall within one bin after a full
  initialization and 140 of 208 after a reacquire (`sal_float_model.py`).
  A later `SEARCH_START` (512, 768 or 1,023) does not change the count on
  the acquisition sets beyond its spread, and neither did a front end
  warmed up for 4,000 symbols in a study copy of the model outside the
  repository.
- A wrong seed can undo a good lock. The seed replaces the integrator of a
  channel that has not locked before its seed symbol, even when its own
  loop already holds the offset or it locks on that symbol. In
  `top_seed_lock` two of the six channels lock on the seed symbol with the
  right offset, take a false bin and are declared 448 symbols later. In
  `top_declare_gain1` a channel whose capture held a noise burst is seeded
  from it after its declaration, relocks 6 degrees a symbol off and is
  declared again.
- 64-, 128- and 256-QAM do not acquire at the reset configuration. In RTL
  (`make qam`) 16-QAM locks eight of eight, 64-QAM none, 128-QAM one
  (6,143 symbols) and 256-QAM none of eight, and the floating-point model
  gives the same picture. The search finds the offset of most of these runs
  within one bin, but the equalizer does not open the eye. On the
  floating-point model the acquisition loop (`acq_kp` 1, `acq_ki` 7) turns
  the constellation with every wrong decision faster than the equalizer
  converges, and a narrow loop (`acq_kp` 4 to 7) lets the equalizer converge
  but does not pull in the error of up to half a bin (0.6 kHz) that the
  search leaves. The 15-dB 64-QAM runs settle at a decision-error power of
  about 84,000 per window even with the carrier phase given, just above
  `LOCK_PWR`. No reset value tried meets the target. `EQ_HOLD` 2,000 with
  `acq_kp` 4 and `acq_ki` 13 locks two of eight 64-QAM and three of sixteen
  128- and 256-QAM runs in time, but only 26 of the 48 acquisition runs.
  The channel settings of `acq_qam_set` lock five of eight 128-QAM runs
  within 13,000 symbols and no 256-QAM run. On `acq_qam_mild` the
  floating-point model locks the two 128-QAM runs without echo and the RTL
  does not.
- The plateau rule restarts no run of `qam_set` or `qam_set_hi` before its
  lock target (design review finding 35): `PLATEAU_ARM` is 16 bits wide and
  resets to 12,288, so the first plateau declaration can come at symbol
  14,079. The fifteen 128- and 256-QAM runs still unlocked are declared
  between symbols 14,079 and 15,103, after their budget.
- The ring weights of the fourth power (`SEARCH_RING`) help only where the
  eye is open before the equalizer converges, and reset to off. The capture
  length is fixed at 1,024 symbols and the register field is an enable
  (`SEARCH_EN`), because a shorter capture would let a channel queue a
  second request before its first is served, which breaks the queue depth
  and the bound on `L`.
- `top_false_acq` fails: with the taps turned by 72 degrees at symbol
  1,280, channels 0 (AUTO) and 3 (AUTO_GAIN1) do not lock within 6,500
  symbols, and channel 1 (AUTO_GAIN1) locks at 3,263 and shows lock 43.1
  degrees off the grid in the window ending at 3,583, where it is declared.
- ACQ is the documents' loop and slips by quarter turns. At 60 to 100 kHz
  (`top_acq_lag72`) its locks slip while the eps-variance rule keeps them
  locked, and the +-100 kHz channels never hold a slip-free window. In
  `top_mode_change` every commit gives exactly one reacquire and no early
  declaration, but the relocks into ACQ at 0 and +-20 kHz show 64-symbol
  parts 9 to 20.3 degrees off the grid, and at +80 kHz none correlates with
  the input. At 8 Msym/s ACQ holds no lock at +-215 kHz, inside pi/18, at
  15 dB, which the algorithm specification states with its reason.
- `make edge` fails on two channels. AUTO_GAIN1 at +230 kHz with echoes
  locks at symbol 4,799 with its integrator 1.4 degrees a symbol off after
  one noisy window mean, loses lock in tracking and ends unlocked. AUTO at
  -230 kHz without echoes is seeded at bin 81 for an offset of about -118
  and does not lock within the 8,000 symbols; it locked eight of eight in
  AUTO, the latest at 7,551 symbols, before the plateau rule's arming was
  widened. The other 22 channels end as the specification states.
- `top_search_stale` fails on one late lock. The eighteen cases land in
  their windows, every symbol and `SEED` match the model, and no sample is
  dropped. Channel 1, enabled while its request is in service, is seeded
  with bin 116 for its offset of -100 kHz and neither locks nor is declared
  within 6,500 symbols of the enable.
- The front end and the scheduler serve backlogged channels first (design
  review finding 36). That every mix within the admission rules is served
  at every arrival phase without overflow is argued in the architecture
  specification and checked on one in-step mix at the top level, on the
  unit tests' in-step cases and on 420 runs of random admissible mixes at
  random arrival phases (`sal_throughput`, `make throughput`), with a
  stand-in engine at the specified latency, exact pacing and a sink that
  never holds back; it is not proved. That no waiting channel is overtaken
  twice by another is checked in simulation only by the `sal_scheduler`
  testbench, against its own model of eligibility, and the scheduler holds
  no assertion of it, so the top-level tests do not check it. The `make
  formal` proof at four channels builds its record from the scheduler's
  ports.
- `RATE_CAP` accepts values up to 1,048,575, but the engine serves every
  admitted mix with the front ends at their step limit only while the cap
  is at most 326,404 (103.7 Msym/s). The reset value, 301,989 (96 Msym/s),
  is within that bound, and a larger cap can admit loads that the engine
  cannot serve (design review finding 48).
- `top_noise_return` returns the signal before the plateau rule's earliest
  declaration, so its noise-first channels are declared only after the
  return and the test reaches no declaration on noise. `top_seed_wrap`
  locks its channel before both seed symbols, so it checks a current entry
  applied after the epoch wraps but not a seed that replaces the integrator
  of an unlocked channel.
- Only `sal_egress_restart` checks that a per-channel reset ends the blocked
  state and that a blocked channel stays blocked while a symbol waits; no
  assertion in the egress states either. A symbol that retires in the cycle
  in which its channel blocks is dropped, which that test's model follows
  but its stimulus does not reach.
- `top_search_restart` prints how many stale requests the engine skipped
  and gave up but does not check the counts. Only the cover points
  `cover_stale_request_dropped` and `cover_stale_service_given_up` of
  `make coverage` show that the run reaches both cases.
- The TRK case of design review finding 27 (a declaration returns `tracking`
  to one) is checked by the model check and the engine test only.
- SER 1e-3 falls at 16.3 dB Eb/N0 in RTL and 16.2 dB on the floating-point
  model, against the documents' 15 dB (`make ser`).
- Some pipeline stages hold more than the house rule of one multiplier or
  two adds of up to 24 bits: the detector's first cycle (a 34-bit
  three-operand negation, the half-turn select and the first rotation),
  the front end's timing-loop stages 12 and 13 (two 36-bit adds, and two
  26-bit adds before a 42-bit shift), the carrier's 33-bit sum with its
  rounding, the 34-bit rounding of the stop-and-go and trial-slicer
  errors, the lock detector's 36-bit subtract, shift and 26-bit add, the
  equalizer's 37-bit three-operand add, and the capture's add, rounding
  and clamp. The APB read data is a multiplexer from the address to
  `prdata` without a register. `make synth` meets 333 MHz on all of them
  before placement (+876.0 ps worst, on the APB read), and the front end,
  laid out at four channels with its full pass pipeline, meets it after
  routing (+900.2 ps at WC). The carrier's stages are checked after
  routing only where the layouts below name them.
- Layouts: six of the ten units are laid out (scheduler, egress, ingress
  and the frequency search at full size, the equalizer at six taps, the
  front end at four channels), and three sub-modules of the carrier, the
  phasor, the lock detector and the search capture, at full size. The
  scheduler, egress, frequency search and front end were laid out again on
  the RTL of 1.0.2, and the others on earlier releases whose RTL of those
  units 1.0.2 keeps, except the equalizer, whose lane signals were renamed
  and which gained an assertion after its layout. The context at full size
  (51,351 cells, fifteen macros placed by hand) passed placement, clock tree
  (1,963 hold buffers) and global routing with no setup or hold violation
  after repair in its second attempt; detailed routing had not finished its
  first pass after 43 minutes (80% with 6,877 violations) and was stopped, so
  the context layout is a miss with that best figure. The control (59,586
  cells) was not laid out, because one layout runs at a time on this machine
  and a layout of its size takes over two hours. The carrier (115,760 cells)
  is laid out by sub-module. Its lock detector stopped in clock-tree hold
  repair at the first attempt, when the buffer limit was reached with 653
  inputs to registers failing hold by up to 88 ps, and its second attempt
  takes its inputs as launched 100 ps late (`syn/config.mk`) and passed.
  The detector, the trial slicers and the stop-and-go were not laid
  out for lack of time, and the slot header ring takes its header type from
  the carrier, so it cannot be laid out alone. The carrier's change in
  1.0.2 is an input read only by its assertions, and its laid-out
  sub-modules are unchanged.
- `make netlist-test` passed on the netlists of 1.0.2, 1.0.1, 1.0 and the
  design before the backlog priority, with every output beat checked for
  unknown bits, and `make netlist-x` passed on all four. An earlier
  `make netlist-test` on an older netlist reported one output beat with
  unknown bits and then lost its place in that channel; that run is not
  explained, and it has not recurred in the four runs since.
- The 72-degree state is deposited into the behavioural context RAM, so the
  false-state tests run only in the behavioural build.
- The model check runs on seed 1, which reaches every cover point of the
  model testbench, and seeds 2 and 3 do too. Seed 4 matches on every symbol
  but reaches no plateau declaration.
