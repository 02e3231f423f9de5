# Okotoks-OFDM receiver

Okotoks-OFDM is a two-antenna OFDM burst receiver baseband in SystemVerilog for IHP SG13G2 at one 80 MHz clock. It takes two 12-bit I/Q streams, detects bursts, recovers timing, carrier frequency and channel, combines the antennas by maximal-ratio combining and sends max-log LLRs on a 64-bit AXI4-Stream. FFT size (64 to 2,048), guard, training, constellation and antenna count are programmed per burst through APB4 and staged in two configuration banks.

```
 ant0/ant1 --> ok_frontend --(live)--> ok_detect --------> ok_cfo_coarse
 gain/freeze <--   | ring buffers          |                    |
                   v                       v                    v
                ok_framer: FFT feeder + correlator feeder, shared NCO anchor
                   |      ^ first path, sync shift     ^ loop updates
                   +--> ok_timing (LTS correlator, sync lag bank, first path)
                   v                        | sync taps
                ok_fft (radix-2^2 SDF, 64 to 2,048, reorder, list readout)
                   v                        v
                ok_chest <-> channel store --> ok_eq <-> ok_pilot (loops)
                 ^ CIR taps to the framer's refresh jobs   v
                                  ok_demap --> ok_packer --> AXI4-Stream
 APB4 <--> ok_regs (registers, two banks, tables, status, irq)
```

## Features

- DC removal, power measurement, AGC with clip fast-attack and a settling flag that holds off detection until the gain has settled (the front-end chapter gives the loop settings for a 10-repeat training), and a 4,096-sample ring buffer per antenna.
- Delay-and-correlate burst detection with a binary16 normalized metric, minimum power, rise and fall dwell and a fall timeout. Every sample is decided on the bank it started with.
- Coarse CFO from a binary16 sum of the repeat correlation, limited to the terms clear of the plateau fall whose plateau test also passed D samples later (a burst with no such term is rejected), through a pipelined CORDIC, and fine CFO from the lag-N product over LTS copy 2.
- LTS timing with a 64-tap adder-only correlator, a peak-quality check and a first-path search in blocks of 32 candidates at a fixed time, the search window placed with a margin before copy 1 and a late first path rejected.
- Sync words of 31 to 255 chips after every K-th data symbol: the same adder cells form a 64-lag bank, a found word more than one sample from its place sets the window correction from the placement it was measured against, and every R-th found word refreshes the channel estimate through a CIR step with four matrix elements a cycle, an FFT job and averaging by 2^-w, following only the strong taps of the first word and only changes above a programmed share of its strongest tap. A word's shift and refresh apply from data symbol m + J, the first symbol the word's result can reach in time, so no symbol waits for a refresh.
- Second-order residual-frequency and timing-drift loops from the pilots, applied from symbol m + 2 through the NCO anchor and sample slips. The common phase comes from pilot sums in eight bands, each turned back by the measured slope.
- One shared NCO phase anchor per burst for both read engines, derotation with two-stage complex multipliers.
- One radix-2² FFT engine for every size from 64 to 2,048 with full word growth, three reorder slots and a list-driven readout.
- Least-squares channel estimation on both LTS copies with copy combining, noise variance and SNR, smoothing with the window phase ramp removed, and a binary16 channel store.
- MRC equalization with a Newton reciprocal, common phase and slope correction from the pilots, channel-state weights, and max-log LLRs for BPSK to 256-QAM.
- One library of pipelined binary16 operators (add, multiply, conversions, compare) used by the detector, the coarse estimator and the channel estimator, a FIFO with a synchronous flush, and a CORDIC on segmented adders.
- AXI4-Stream output with a per-symbol header on tuser, complete symbols only, and a clean close-out after a soft reset.
- APB4 register file with two configuration banks, commit checks, reciprocals formed at commit, bank states with open-burst counts, saturating counters, peak, loop, slip and sync status, and interrupts with enable, raw and masked status. The C header is `sw/ok_ofdm_rx_regs.h`.

## Layout

| Folder | Content |
|---|---|
| rtl/ | RTL, one folder per unit, with file lists. `rtl/ok_ofdm_rx.f` is the synthesis build, `rtl/ok_ofdm_rx_sim.f` adds the bound checkers. |
| dv/ | Unit testbenches (`dv/unit`), top-level tests (`dv/top`, `dv/tb`), the bit-accurate reference model (`dv/model`), the NumPy float64 model (`dv/pymodel`), formal proofs, coverage and mutants |
| doc/ | Reference manual in reStructuredText. `doc/interface.rst` specifies the ports and registers. |
| syn/ | Elaboration check, OpenROAD flow configuration and constraints |
| sw/ | Register header |

## Use

The test command is `make lint test elab formal mutants`. `.ci/run` installs what it needs and runs these targets in two make calls, lint, elab and formal on two jobs beside test and mutants. The tools are Verilator 5.052, slang, Verible, Yosys with read_slang, Python 3 with NumPy and ml-dtypes, ccache for the Verilator builds, and the IHP SG13G2 SRAM models in `$PDK_ROOT` for elaboration.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, Verible format check |
| `make test` | Every unit and top-level test, assertions on, random initial state |
| `make elab` | Yosys reads the whole design and fails on a latch, loop, undriven or multiply driven net |
| `make test-extended` | Adds the long runs: 400 bursts and one million noise samples, every ordered pair of FFT sizes, 2,048 points at 1.25 MSps, 30-burst residual frequency runs at 2,048 points, and the loop runs over 2,000 symbols at 64 points and 100 symbols at 2,048 points |
| `make formal` | SymbiYosys proofs of the FIFO, packer stream, register banks, interrupt and counter rules, and FFT input rule |
| `make mutants` | The mutant table's faults for the units listed in `dv/mutants/ci_units.txt` |
| `make mutant-proofs` | eqy proof of the mutant shown equivalent |
| `make coverage` | Line, branch and cover-point coverage of the whole suite (not in CI yet) |
| `make synth`, `make pnr` | The OpenROAD flow for IHP SG13G2 on the whole design (outside CI) |
| `make synth-unit UNIT=ok_fft`, `make place-unit UNIT=ok_fft`, `make synth-units`, `make place-units` | The same flow, config and SDC on one unit (or every unit in turn) through synthesis, or through placement with buffering, with the worst paths at the slow corner (outside CI) |

ml-dtypes provides no IEEE binary16 type, so the binary16 reference values come from NumPy's float16, with ml-dtypes used for the format limits.

## Measured results

Each figure was measured by the named test under the named make target on 2026-12-20 and 2026-12-21, two antennas unless stated. The `make test` figures come from the tree of this README. The `make test-extended` figures come from commit 2157a3a, whose RTL differs from this README's tree only by the split of the framer plan into three files, which a Yosys equivalence run outside the repository found equal output for output; its test code differs by the shared sync-word helpers. Every LLR beat and equalized subcarrier of the top-level tests is compared with the bit-accurate reference model in `dv/model`, which was written from the specification, and the RTL matched it in every run below. EVM is compared with the NumPy float64 receiver in `dv/pymodel`, which follows the design's coarse terms rule.

| Target (requirements) | Required | Measured | Make target, test |
|---|---|---|---|
| Burst detection at 6 dB SNR per antenna, four-tap channel, 64 points | at least 99% of 400 bursts | 100% (400 of 400) | `make test-extended`, top.acquisition_full/detect_6db_400 |
| Same, short run | | 100% (40 of 40) | `make test`, top.acquisition/detect_6db |
| False detections on noise only | at most 2 in 1,000,000 samples | 0 in 1,000,000 | `make test-extended`, top.acquisition_full/noise_1m |
| Same, short run | | 0 in 100,000 | `make test`, top.acquisition/noise_100k |
| Residual frequency error after the long training, 10 dB, N = 64, D = 16 | under 1% of the subcarrier spacing RMS | 0.399% over 30 bursts | `make test`, top.residual_cfo/n64_10db |
| Same, N = 512, D = 16 | | 0.186% over 30 bursts, but 1 burst lost | `make test`, top.residual_cfo/n512_10db (listed) |
| Same, N = 2,048, D = 16 | | 0.096% over 10 bursts, but 3 bursts lost | `make test`, top.residual_cfo/n2048_10db (listed) |
| Same, N = 2,048, D = 64 | | 0.081% over 10 bursts | `make test`, top.residual_cfo/n2048_d64_10db |
| Equalized EVM against the float64 model, 30 dB, 256-QAM, G = N/4 (G = 16 at N = 64), back-off 0 | within 0.5 dB at every FFT size | D = 16: 0.01, -0.06, 0.02, 0.06, 0.03 and 0.42 dB at N = 64 to 2,048. D = 64: 0.02, 0.03, 0.06, 0.07 and 1.02 dB at N = 128 to 2,048 | `make test`, top.evm (n2048_d64_qam256_30db listed) |
| Same, back-off G/2 | | D = 16: 0.03, 0.08, 0.20, 0.15 and 0.91 dB at N = 64 to 512 and 2,048, and a burst lost at 1,024. D = 64: 0.01, 0.03, 0.00, 0.10 and 0.04 dB at N = 128 to 2,048 | `make test`, top.evm (two D = 16 runs listed) |
| Latency, last LLR after the symbol's last sample, no backpressure, N = 64 | two symbol periods, 8(64 + G) cycles | G = 16: 486 cycles for data symbol 0, 447 for later symbols (limit 640). G = 8, 10, 12 and 14: 555, 531, 541 and 510 (limits 576 to 624). G = 0: 611 and 486 (limit 512) | `make test`, top.latency/g16, g8 to g14, g0 (g0 listed) |
| Same, N = 128 to 2,048, G = 0 and G = N/4 | 8(N + G) cycles | 687 (limit 1,024), 1,182, 2,167, 4,117 and 8,033 cycles at G = 0; 691, 1,176, 2,171, 4,099 and 8,027 at G = N/4 | `make test`, top.latency/n128_g0 to n2048_g512 |
| Same, with sync words, N = 64, G = 0 | 512 cycles | Later symbols, refreshed ones included: 441 (K = 1, L = 255), 462 (K = 4, L = 255), 482 (K = 4, L = 31), 480 (K = 64). Data symbol 0: 561 to 648, as in top.latency/g0 | `make test`, top.sync/latency_n64_g0_k1_l255 to latency_n64_g0_k64_l31 (listed for symbol 0) |

Loops on and off, 256-QAM at 30 dB, equalized EVM of the RTL against the float64 model on the same bursts without the offset:

| Case | Loops on | Loops off | Make target, test |
|---|---|---|---|
| +50 and -50 ppm clock offset, N = 64, 2,000 data symbols | -30.23 and -29.97 dB against -30.33 and -30.14 dB, 8 slips each | +1.73 and +1.76 dB, 33% of bits wrong | `make test-extended`, top.loops_full/sco_p50_n64, sco_m50_n64 and their loops_off runs |
| Same, 600 data symbols | -29.51 and -28.24 dB against -29.56 and -28.31 dB, 2 slips each | not run | `make test`, top.loops/sco_p50_n64, sco_m50_n64 |
| +2% and -2% of a spacing left after the long training, N = 64 | -26.41 and -28.18 dB against -26.42 and -28.31 dB | -24.07 and -25.19 dB | `make test`, top.loops/residual_p2pct_n64, residual_m2pct_n64 and their loops_off runs |
| +2% left after the long training, N = 2,048, D = 64 | -30.61 dB against -31.22 dB over the whole burst, and -30.81 dB against -30.75 dB for the same burst with no step from symbol 130 on | -26.50 dB | `make test-extended`, top.loops_full/residual_p2pct_n2048_d64 (listed) and its loops_off run |
| +50 and -50 ppm, N = 2,048, G = 512, 20 data symbols | -22.11 and -22.03 dB, 2 slips each, against a bound of about -24.9 dB | not run | `make test`, top.loops/sco_p50_n2048, sco_m50_n2048 (listed) |

Sync words (`make test`, top.sync, CHANGE = 4): on a channel that turns over a 60-symbol burst, refreshes and averaging give -10.39 dB against -5.24 dB with the long training alone (one tap, evm_slow_channel) and -20.00 against -8.56 dB (four taps, evm_slow_channel_4taps). On a static channel with two equal paths 100 samples apart at N = 2,048 the same burst gives -14.22 dB with its refreshes and without them (evm_n2048_echo100, bound 0.2 dB). A 0.01-spacing carrier step 40 symbols after a word at K = 64 is followed to 0.01010 spacing (four taps, cfo_step_k64) and 0.01016 (one tap). These EVM figures are against the transmitted points, since the float64 receiver has no sync words.

Implementation (`make synth-unit`, `make place-unit`, slow corner, on the RTL of c017dc2 at the start of this round): the twelve units come to about 1.58 million standard cells, 18.4 mm2 of cells and 25.1 mm2 with the SRAM macros. Three units were placed: the packer and the demapper meet 12.5 ns with 3.63 and 0.81 ns of slack, and the pilot tracker misses by 0.55 ns on a path from its input port. On the final RTL the detector synthesizes to 36,831 cells and 0.55 mm2 (46,258 and 0.64 mm2 before), and the pilot tracker to 128,550 cells and 1.42 mm2 (69,649 and 0.82 mm2 before, the growth coming from the banded common phase). The per-unit table and what was not run are in the implementation chapter. The FFT alone is checked at every size against a long-double DFT (`make test`, unit.fft).

## Known issues

Failing tests stay in the suite and are listed in `dv/known_issues.txt` with their measured figures, which keeps them from failing CI while they are reported. Missed targets, features not built and weaknesses found by tests, probes, reviews or reading are listed here, one line each.

| Issue | Kind | Reason or state |
|---|---|---|
| Latency at N = 64, G = 0: 611 cycles for data symbol 0 and 486 for later symbols against 512 (top.latency/g0) | missed target | Three design attempts (a pilot pass and a third reorder slot, the feeder rewrite, then the search window and a 26-cycle LTS result) took it from 745/660 to 611/486. The LTS search result still gates copy 1, copy 2 and symbol 0, which are read back to back. |
| EVM at N = 2,048: 1.02 dB at D = 64, back-off 0, and 0.91 dB at D = 16, back-off G/2, against 0.5 dB | missed target | The LTS copies go through the FFT derotated by the coarse word only. Derotating them by an early fine estimate was reviewed and not built, because it would cost about 25 cycles of the 21-cycle latency margin at N = 64, G = 8. |
| A burst is lost at N = 1,024, D = 16, back-off 128 (top.evm/n1024_qam256_30db_backoff128) | data loss | The plateau test kept passing 23 samples past the short training, so the coarse word reads 0.219 spacing with no offset. The float64 receiver keeps the burst with the same word because it derotates the copies by the fine estimate too. |
| Bursts lost at 10 dB with D = 16: 1 of 30 at N = 512, 3 of 10 and 4 of 30 at N = 2,048, with every final frequency word within the target | data loss | The float64 receiver keeps every one of them on the same samples except burst 3 of top.residual_cfo/n2048_10db, and loses most of them too when its LTS copies are derotated by the coarse word only, as the design's are. |
| With the AGC loop settings for a long training, a 10-repeat training arriving 7 to 30 dB above the gain's starting point loses most bursts: 2 of 12 detected (top.range_mix/agc_sts10_*) | limit | The settling gate leaves too little plateau once the gain has settled. The front-end chapter's settings for a short training detect every burst of the same cases (top.range_mix/agc_sts10_short_*, model.agc). |
| A gain that settles near the AGC deadband's edge can step again after the settling flag has cleared, which restarts the rise count (2 of 24 trainings in unit.frontend) | weakness | Hysteresis on the deadband was not built. The short-training rule asks for DC_SHIFT of at least 8. |
| After a rejection the design re-arms the detector once the end marker has left, about 20 samples after the fall at 4 cycles per sample, where the reference model re-arms at the fall (top.range/pre_echo_below_ratio_n2048) | design differs from the model | The re-arm sample depends on the processing latency. A re-arm in force from a fixed sample after the fall was proposed and not built. |
| A plateau test that keeps passing on the long training, or a spurious pass that lands on a term's check sample, still lets long-training products into the coarse sum | weakness | Found in the review of the coarse terms rule. The per-term plateau check removes the other cases. |
| Loops at N = 2,048, G = 512, 50 ppm: EVM -22.1 dB against the run's bound of about -24.9 dB (top.loops/sco_*_n2048 and top.loops_full/sco_*_n2048*) | missed target | No symbol turns by half a turn any more. The same seed with the loops off gives -22.0 dB and an ideal float64 sketch -22.85 dB, so the bound's clock-offset term may leave out interference carried into the channel estimate. Not traced. |
| The pilot tracker's common phase holds up to about 5 samples of window error at 10 dB and is half a turn off from 8 to 16 samples | limit | Stated in the pilot chapter. With the timing loop off a long 2,048-point burst at 50 ppm reaches it near symbol 59. |
| The pilot slope estimator follows the first and last pilots (0.17 sample RMS at 10 dB, a least-squares line would give about 0.013), and unequal pilot magnitudes within a band bias the common phase | weakness | Found by reasoning and a unit case. |
| The pilot tracker uses the equalizer's sine and cosine table (``ok_eq_sincos``) | structure | It should move to the library. |
| EVM with a pre-echo above the first-path ratio at N = 2,048: 1.25 dB at D = 64, 0.52 dB beyond the span, 5.05 dB at D = 16 (top.pre_echo) | missed target | FIRST_PATH lands where the rule puts it. The coarse word misses by 0.008 to 0.037 spacing and the copies are derotated by it alone. |
| EVM 0.52 to 0.60 dB above the float model at N = 2,048, D = 16 with and without a 2% step, and 0.58 dB over a whole D = 64 burst with a 2% step (top.loops_full, `make test-extended`) | missed target | The D = 16 loss is present with no step. At D = 64 the loss sits in the loop's first hundred symbols. |
| A real move of one sample (or a timing-loop slip) inside the sync-word dead zone puts the path on a tap that word 1's mask did not keep, so the next refresh takes the path out of the store: bit error rates 0.06 to 0.31 at N = 64, K = 1, one tap (top.sync/late_1_k1_one_tap, late_1p5_k1_one_tap, word_early_1_b0_time_loop) | data corruption | Found after the dead zone was built. The word's taps need the store's time reference, or the mask must follow the move. Not built. |
| The sync word's and the LTS search's first-path rules still lie two samples apart in about one burst of 800 at ratios 80 to 128, and three from 144 up, on static four-tap channels at 35 dB (top.sync/first_paths_static, top.sync_static/first_paths_400_seeds) | limit | Commit rule 15 sets the ratio floor of 80 and the interface chapter states the residue. Such a word moves the windows on a channel that did not move. |
| The sync refresh follows only taps within an eighth of word 1's strongest and sends a change only once it reaches 2^-c of it; with c = 4 a static channel loses 14.1 to 19.0 dB with 31-chip words and 1.3 to 5.5 dB with 255-chip words at the data level (top.sync/k1_l31_16qam, and top.sync_static under `make test-extended`) | limit | c is programmed in AVG_WEIGHT CHANGE, and the channel estimator chapter gives c = 1 for 31-chip words and c = 2 for chips at the data level (top.sync/k1_l31_16qam_change1 passes). |
| The first sync word's estimation noise stays in the store at full weight, the late sync taps include samples of the next data symbol, and a path weak at word 1 is never followed | weakness | Stated in the channel estimator and timing chapters. |
| An abort caused by a poisoned sync read can let a data job already issued leave clean, depending on scheduling | weakness | Found by reading the framer. |
| A clear meeting an event and counter saturation are not tested at the top level | not tested at the top level | The ports cannot align an event to a cycle. unit.regs and the regs/status proof cover them. |
| Timing after placement: only the packer, the demapper and the pilot tracker were placed; the pilot tracker misses its unit constraint by 0.55 ns from its ``pilots.pilot_value`` input, and before placement the channel estimator's ``u_sync.row`` to ``u_sync.average`` path has 47 cells and the equalizer's unpack to numerator 35 | timing not closed | Two attempts: a hierarchical whole-design synthesis stopped after 2.5 hours, then unit-by-unit placement (`make place-unit`) of 3 of 12 units. `make synth` and `make pnr` were not run on this RTL. |
| ``ok_cmul``'s sum stage measures 47 generic gates | timing risk | Generic Yosys mapping. About 25 to 30 gates fit 80 MHz. |
| Area: about 1.58 million standard cells and 25.1 mm2 with macros over the twelve units (`make synth-unit` on c017dc2); the pilot tracker grew from 0.82 to 1.42 mm2 with the banded common phase | area | This round shared the detector's multipliers (0.64 to 0.55 mm2) and the channel estimator's noise and SNR products, and cut the fine timing unit's two 6,000-load nets, which took its slack before placement from -583 to -2.3 ns but not its cell count. Sharing the timing correlator over four cycles needs the framer to stream its jobs and was not built. Five units were synthesized again (implementation chapter). |
| The coarse CORDIC configuration misses the chapter's 1.5 LSB angle bound, worst 2.41 LSB (about 6e-5 rad) | limit | The model and the RTL agree bit for bit, and the chapter states the figure. |
| top.range_extended/size_pairs_backpressure puts FIRST_PATH one sample before the earliest path, as the reference model does (`make test-extended`) | test fails | Not traced. |
| `.ci/run` took 11.0 minutes (644 s) on a clean clone with an empty HOME and eight jobs, and 735 s at four jobs on a shared machine (load 7 to 9), against an aim of ten minutes | CI time | `make test` takes most of it (609 s there), limited by the total work of the top-level builds and runs; lint, elab and formal run beside it, and the framer bench, which took up to 57 minutes to compile as one coroutine, now builds in about 80 s. |
| Coverage is not in CI | check not in CI | The last full run, before this work, gave 96.1% of lines and 97.4% of branches. |
| `make elab` flattens the design, so it cannot see an undriven net inside one module's interface port | weakness | Found when the ring ports' `wr_index` was fixed. A pass that keeps the hierarchy would see it. |
| Mutant M29 survives | waived | Equivalent in use, with the reason in `dv/mutants/waivers.tsv` (re-derived with the block's clean and clip flags), not proved by a tool. M19 left the table because its line is gone, and M32 was drawn in its place. M22's line was rewritten and M22 was placed on the new rise decision with the same operator. |
| The packer's order proof is bounded at 15 cycles | bounded proof | abc pdr did not converge. |
| The PILOT_LIST tables (256 x 12 bits per bank) are flip-flops | area | The RAM wrapper keeps arrays of 4,096 bits or less in flip-flops. |
| Gate-level simulation of the netlist | not run | Icarus cannot read the interface ports of the units, so it needs a flat wrapper. |
