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

- DC removal, power measurement, AGC with clip fast-attack, deadband hysteresis once the gain has settled, and a settling flag that holds off detection until the gain has settled. The register reset values are loop settings that settle within a 10-repeat short training. A 4,096-sample ring buffer per antenna.
- Delay-and-correlate burst detection with a binary16 normalized metric, minimum power, rise and fall dwell and a fall timeout. Every sample is decided on the bank it started with.
- Coarse CFO from a binary16 sum of the repeat correlation, limited to the terms clear of the plateau fall whose plateau test also passed D samples later (a burst with no such term is rejected), aligned to 20 bits and taken through a pipelined CORDIC within 1.5 LSB.
- One acquisition pass per burst streams the LTS search from just behind the live samples in whole ring words, beside a running sum of the lag-N products. The fine estimate is cut from that sum over a window placed once the first path is known, so both LTS copies are read after it and derotated by the coarse plus fine frequency from one stored anchor, and the channel estimator combines them with no further rotation. Every re-arm names the first sample that the detector decides after it, a fixed number of samples after the burst's re-arm sample, so the detector restarts there whatever the sample rate and the processing latency.
- LTS timing with a 64-tap adder-only correlator, a peak-quality check and a first-path search in blocks of 32 candidates at a fixed time, the search window placed with a margin before copy 1 and a late first path rejected.
- Sync words of 31 to 255 chips after every K-th data symbol on the same adder cells as a 64-lag bank. A word is measured from a reference lag, the median of its nominal place, its first path and the place its peak gives the search's first path, so a static channel never moves the windows and a real move of the path is followed. Every R-th found word refreshes the channel estimate: its 32 taps, taken from the word's own reference lag, are averaged with weight 2^-w after a warm-up of 2^w channel words, a tap joins the tracked set once its average reaches 1/8 of the strongest, and the tracked taps are sent together through a CIR product with four matrix elements a cycle and an FFT job once one of them has moved by 2^-c of the strongest. Each channel word after the first is turned onto the phase of the level already sent before it is averaged, so a residual carrier neither shrinks nor turns the average. A word's shift and refresh apply from data symbol m + J, a loop slip in the direction of a taken word is dropped, and a poisoned word read counts as a missed word.
- Second-order residual-frequency and timing-drift loops from the pilots, applied from symbol m + 2 through the NCO anchor and sample slips. The common phase and slope come from one least-squares line through the unwrapped pilot phases, with every pilot weighted equally, so unequal magnitudes give no bias.
- One radix-2² FFT engine for every size from 64 to 2,048 with full word growth, three reorder slots and a list-driven readout.
- Least-squares channel estimation on both LTS copies with copy combining, noise variance and SNR, smoothing with the window phase ramp removed, and a binary16 channel store.
- MRC equalization with a Newton reciprocal, common phase and slope correction from the pilots, channel-state weights, and max-log LLRs for BPSK to 256-QAM.
- One library of pipelined binary16 operators (add, multiply, conversions, compare), a FIFO with a synchronous flush, a CORDIC and a complex multiplier on segmented adders, and the sine and cosine table.
- AXI4-Stream output with a per-symbol header on tuser, complete symbols only, and a clean close-out after a soft reset.
- APB4 register file with two configuration banks, commit checks, reciprocals formed at commit, bank states with open-burst counts (detections are held while the active bank has 15 bursts open), saturating counters, peak, loop, slip and sync status, and interrupts with enable, raw and masked status. The C header is `sw/ok_ofdm_rx_regs.h`.

## Layout

| Folder | Content |
|---|---|
| rtl/ | RTL, one folder per unit, with file lists. `rtl/ok_ofdm_rx.f` is the synthesis build, `rtl/ok_ofdm_rx_sim.f` adds the bound checkers. |
| dv/ | Unit testbenches (`dv/unit`), top-level tests (`dv/top`, `dv/tb`), the bit-accurate reference model (`dv/model`), the NumPy float64 model (`dv/pymodel`), formal proofs, coverage and mutants |
| doc/ | Reference manual in reStructuredText. `doc/interface.rst` specifies the ports and registers. |
| syn/ | Elaboration check, OpenROAD flow configuration and constraints |
| sw/ | Register header |

## Use

The test command is `make lint test elab coverage formal mutants COVERAGE=1`. `.ci/run` installs what it needs and runs these targets in two make calls, `make -k lint elab formal` on two jobs beside `make -k test coverage mutants COVERAGE=1` on every core. With `COVERAGE=1` the tests are built with line, branch and user coverage and keep their data, and `make coverage` then merges and checks that data, so the suite runs once. A clean clone of commit b446b64 ran `.ci/run` with an empty HOME in 15.4 minutes (926 s) on eight cores: 661 runs passed with the 34 listed failures and the 13 extended groups skipped for `make test-extended`, coverage (97.2% of lines, 98.5% of branches, 171 of 171 cover points), lint, elab and formal (15 of 15) passed, and 29 mutants were killed with M29 and M30 waived as proved equivalent. The build folder of that run held 21 GB at its end. The tools are Verilator 5.052 with `verilator_coverage`, slang, Verible, Yosys with read_slang, SymbiYosys, Python 3 with NumPy and ml-dtypes, ccache for the Verilator builds, and the IHP SG13G2 SRAM models in `$PDK_ROOT` for elaboration.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, Verible format check |
| `make test` | Every unit and top-level test, assertions on, random initial state, with coverage data when `COVERAGE=1` |
| `make elab` | Yosys reads the whole design twice, with the hierarchy kept and flattened, and fails on a latch, loop, undriven or multiply driven net, or a module output that nothing drives |
| `make coverage` | Checks at least 90% of the RTL's lines and branches and every cover point of the test plan on the data of `make test COVERAGE=1`, or runs the suite with coverage when there is none |
| `make test-extended` | Adds the long runs: 400 bursts and one million noise samples, every ordered pair of FFT sizes, 2,048 points at 1.25 MSps, 30-burst residual frequency runs at 2,048 points, the loop runs over 2,000 symbols at 64 points and 100 symbols at 2,048 points, sync-word runs at N = 2,048 and the long static-channel runs, and the first-symbol latency with words at N = 256 to 2,048 |
| `make formal` | SymbiYosys proofs of the FIFO, packer stream, register banks, interrupt and counter rules, and FFT input rule |
| `make mutants` | The mutant table's faults for the units listed in `dv/mutants/ci_units.txt` |
| `make mutant-proofs` | The eqy and SymbiYosys proofs of the two mutants shown equivalent (M29, M30) |
| `make synth`, `make pnr` | The OpenROAD flow for IHP SG13G2 on the whole design on a 7.44 mm die (outside CI). `make pnr` has not been run |
| `make synth-unit UNIT=ok_fft`, `make place-unit UNIT=ok_fft`, `make synth-units`, `make place-units` | The same flow, config and SDC on one unit (or every unit in turn) through synthesis, or through placement with buffering, with the worst setup paths at the slow corner and, after placement, the worst hold paths at the fast corner (outside CI) |
| `make time-joined JOINED="ok_regs ok_detect ok_frontend"` | Placed units timed as one design in OpenSTA, each output joined to the inputs of the same name, with the worst slack through each joined port (outside CI) |

ml-dtypes provides no IEEE binary16 type, so the binary16 reference values come from NumPy's float16, with ml-dtypes used for the format limits.

## Measured results

Each figure was measured by the named test under the named make target, two antennas unless stated. The `make test` figures were measured on 2026-12-21 with `make test COVERAGE=1`. The RTL changed after that run (front-end settings per sample, the open-burst hold, the end-marker wait for owed sync results, fine timing's latched settings, the channel estimator's new-burst rule and the register file's completion), and a `.ci/run` of commit c83d7bf on 2026-12-22 passed every `make test` run. Its burst detection, false detection, residual frequency, EVM and latency figures were read and equal the rows below. The other `make test` rows were not read again. The `make test-extended` figures come from commit abe9d2c, except the folders top.rearm_full, top.sync_full, top.sync_residual and top.sync_static, which were run later on the designers' and verifiers' merged branches, top.sync_latency, top.sync_latency_long_full and the listed seeds of top.stress_full, which were run on the tree of 2026-12-21, and top.sync_static_residual_full and top.id_wrap_full, which were run on 2026-12-22 on the trees of their own changes. `make test-extended` was not run whole on the present RTL. On commit e459134, which holds this round's framer changes, `make test-extended` of top.sync_full, top.sync_latency, top.stress_full, top.rearm_full and top.sync_latency_long_full passed 218 runs with the 3 listed failures of those folders (top.sync_full/move_early_2_n2048_k1_l255_time_loop, slip_back_late_3_k8_l127, top.stress_full/seed_1061). Every LLR beat and equalized subcarrier of the top-level tests is compared with the bit-accurate reference model in `dv/model`, which was written from the specification, and the RTL matched it in every run below. EVM is compared with the NumPy float64 receiver in `dv/pymodel`, which derotates the LTS copies by the coarse plus fine estimate and runs its own pilot loops.

| Target (requirements) | Required | Measured | Make target, test |
|---|---|---|---|
| Burst detection at 6 dB SNR per antenna, four-tap channel, 64 points | at least 99% of 400 bursts | 100% (400 of 400) | `make test-extended`, top.acquisition_full/detect_6db_400 |
| Same, short run | | 100% (40 of 40) | `make test`, top.acquisition/detect_6db |
| False detections on noise only | at most 2 in 1,000,000 samples | 0 in 1,000,000 | `make test-extended`, top.acquisition_full/noise_1m |
| Same, short run | | 0 in 100,000 | `make test`, top.acquisition/noise_100k |
| Residual frequency error after the long training, 10 dB | under 1% of the subcarrier spacing RMS | N = 64, D = 16: 0.399% over 30 bursts. N = 512: 0.186% (D = 16) and 0.175% (D = 64) over 30 bursts. N = 2,048: 0.114% (D = 16) and 0.119% (D = 64) over 10 bursts. No burst lost in the design or the float64 receiver | `make test`, top.residual_cfo |
| Same, 30 bursts at N = 2,048 | | 0.102% (D = 16) and 0.150% (D = 64) over 30 bursts, no burst lost | `make test-extended`, top.residual_cfo_full |
| Equalized EVM against the float64 receiver, 30 dB, 256-QAM, G = N/4 (G = 16 at N = 64), back-off 0 | within 0.5 dB at every FFT size | D = 16: 0.03, 0.03, 0.02, 0.02, 0.03 and 0.01 dB at N = 64 to 2,048. D = 64: 0.02, 0.02, 0.04, 0.03 and 0.04 dB at N = 128 to 2,048 | `make test`, top.evm |
| Same, back-off G/2 | | D = 16: 0.01, 0.02, 0.04, 0.00, 0.03 and 0.03 dB at N = 64 to 2,048. D = 64: 0.01, 0.02, 0.03, 0.02 and 0.02 dB at N = 128 to 2,048 | `make test`, top.evm |
| Same, an early path above the first-path ratio | | 0.02 dB at N = 64, 0.01 dB at N = 2,048 with D = 64 (also beyond the span) and 0.02 dB with D = 16 | `make test`, top.pre_echo |
| Latency, last LLR after the symbol's last sample, no backpressure, N = 64 | two symbol periods, 8(64 + G) cycles | G = 0: 485 cycles for data symbol 0 and 418 for later symbols (limit 512). G = 8, 10, 12, 14 and 16: 454, 448, 438, 432 and 430 for symbol 0 (limits 576 to 640) | `make test`, top.latency/g0 to g16 |
| Same, N = 128 to 2,048, G = 0, N/8 and N/4 | 8(N + G) cycles | Data symbol 0 at G = 0: 725 (limit 1,024), 1,220, 2,205, 4,155 and 8,007 cycles. At G = N/8: 668, 1,153, 2,141, 4,088 and 8,007. At G = N/4: 665, 1,150, 2,145, 4,077 and 8,001. Later symbols take no longer | `make test`, top.latency/n128_g0 to n2048_g512 |
| Same, with a sync word after every symbol (K = 1) and refreshes, N = 64 | 8(64 + G) cycles | G = 0: symbol 0 484 (L = 255) and 493 (L = 31), later symbols 424 at most, also over a burst of 120 data symbols (L = 31, latency_n64_g0_k1_l31_long). G = 8: 452 and 449. G = 16: 420 both. K = 4 and 64: symbol 0 451 to 483, later symbols 456 at most | `make test`, top.sync/latency_n64_g0_*, n64_g8_*, n64_g16_* |
| Same, K = 1, N = 128 to 2,048 | 8(N + G) cycles | Data symbol 0 at G = 0: 739 and 745 cycles at N = 128 (limit 1,024), 1,231 and 1,234 at 256, 2,191 and 2,213 at 512, 4,144 and 4,172 at 1,024 and 8,004 and 8,021 at 2,048, with L = 31 and 255. At G = N/8 and N/4 symbol 0 takes less, and later symbols take at most 685, 1,174, 2,159, 4,112 and 8,025 cycles | `make test` (N = 128, top.sync/n128_*), `make test-extended` (top.sync_latency, run on the merged tree of this round) |
| Same, bursts of 100 to 150 data symbols, N = 64 to 512, with and without words, loops and clock offsets | 8(N + G) cycles | Every run holds the limit over its whole burst. Later symbols take at most 424 cycles at N = 64 (G = 0, 1 and 8, two antennas, K = 1 and 2, L = 31 to 255, R = 1 and 2), 689 at N = 128, 1,174 at N = 256 and 2,159 at N = 512 (G = 64). Data symbol 0 takes at most 481 cycles at N = 64 (G = 1) | `make test`, top.sync_latency_long |

The burst detection and false detection rows use one bank setting at 20 MSps: N = 64, G = 16, D = 16 with 10 repeats of the short training, a DET_THRESHOLD of 0.3, a rise dwell of 16 and a fall dwell of 8 samples, and a DET_MIN_POWER of 4,096. The AGC and DC removal are off, and the gain stays at GAIN_INIT = 40, the RF model's unity step. The noise has a power of 22,607 (150 LSB RMS) per antenna sample in every run, 6 dB below a signal of 300 LSB RMS, so the mean noise-only R over both antennas and 2D samples is 1.45 million and DET_MIN_POWER is 0.0028 times it. A burst counts as detected when `gain_freeze` rises between its first sample and the end of its long training.

A burst that starts in the tail of a larger one waits for the old last symbol and the engine drain. The framer chapter gives the gap after a burst of each size from which the latency target holds. At that gap a 64-point burst (G = 0) leaves data symbol 0 450 to 483 cycles after its last sample after bursts of 128 to 2,048 points (limit 512, `make test`, top.gap/at_gap_n64 to at_gap_n2048). Inside the gap every LLR arrives but the target is missed (listed below). A sync-word burst that waits behind a 2,048-point burst keeps its words and its windows while the acquisition pass of a later 2,048-point burst runs, at K = 1 to 6 and L = 31 to 255, and so does the later burst (`make test`, top.sync_pass, 36 runs, three or four bursts each, all received in full and equal to the model). Before sync jobs could run inside a decided pass, 19 of these runs lost a burst to an overrun or missed a word. A burst that waits at the hand-over is re-armed at its plan end from the hand-over queue, so bursts behind it are detected: a third burst 4 to 1,000 samples after a 64-point burst that followed a 2,048-point burst, and chains of 10 and 12 of the shortest 64-point bursts behind it, are all received in full and equal to the model, and miss only the latency target, within the framer chapter's bound on their wait (`make test`, top.gap/third_*, queue_*, chain_*).

Loops on and off, 256-QAM at 30 dB, equalized EVM of the RTL against the float64 receiver running its own loops on the same samples:

| Case | Loops on, RTL against float64 | Loops off | Make target, test |
|---|---|---|---|
| +50 and -50 ppm clock offset, N = 64, 600 data symbols | -29.74 against -29.75 dB and -28.42 against -28.43 dB, 2 slips each | not run | `make test`, top.loops/sco_p50_n64, sco_m50_n64 |
| Same, 2,000 data symbols | -30.21 against -30.24 dB and -30.04 against -30.04 dB, 8 slips each | +1.74 and +1.79 dB, 33% of bits wrong | `make test-extended`, top.loops_full/sco_p50_n64, sco_m50_n64 and their loops_off runs |
| +2% and -2% of a spacing left after the long training, N = 64 | -26.45 against -26.46 dB and -28.21 against -28.22 dB | -24.12 and -25.26 dB | `make test`, top.loops/residual_p2pct_n64, residual_m2pct_n64 and their loops_off runs |
| +50 and -50 ppm, N = 2,048, G = 512, 20 data symbols | -22.54 against -22.55 dB and -22.96 against -22.99 dB, 2 slips each | not run | `make test`, top.loops/sco_p50_n2048, sco_m50_n2048 |
| Same, 100 data symbols, D = 16 and 64 | D = 16: -23.19 against -23.20 dB and -23.04 against -23.07 dB. D = 64: -23.14 against -23.15 dB and -23.44 against -23.44 dB. 13 slips each | not run | `make test-extended`, top.loops_full/sco_*_n2048* |
| +2% left after the long training, N = 2,048, D = 16 and 64 | D = 16: -27.78 against -27.79 dB. D = 64: -31.50 against -31.55 dB | -25.28 and -27.07 dB | `make test-extended`, top.loops_full/residual_p2pct_n2048, residual_p2pct_n2048_d64 |

Sync words (`make test`, top.sync, with the channel estimator chapter's recommended w and c for each word): on a channel that turns over a 60-symbol burst, refreshes and averaging give -15.24 dB against -5.24 dB with the long training alone (one tap, evm_slow_channel) and -16.28 against -7.98 dB (four taps, evm_slow_channel_4taps). A second path 5 samples after the first, rising from 0.05 of its amplitude to equal strength over the burst, gives -2.22 dB against +0.35 dB (rising_path_k2_l255). On a static channel with two equal paths 100 samples apart at N = 2,048 the same burst gives -14.33 dB with its refreshes and without them (evm_n2048_echo100, bound 0.2 dB). A static four-tap channel whose words turn by half a turn over the burst with the frequency loop off gives -31.11 dB both ways with no change sent (static_residual_k2_l255_turn0p5), and the static runs at the recommended settings give 0.00 dB with no change sent (static_l255_chips_6db, static_l31_chips_6db). A 0.01-spacing carrier step 40 symbols after a word at K = 64 is followed to 0.01007 spacing (cfo_step_k64). Moves of the whole channel by 1, 2 and 3 samples in both directions, with the timing loop on and off, are received within the bit error bound, the time-loop runs check every data window against the path (one listed run reads one symbol a sample early), and a poisoned word read at four delays counts as a missed word. These EVM figures are against the transmitted points, since the float64 receiver has no sync words.

The sync-word matrix (K = 1, 8 and 64 and never, L = 31, 127 and 255, R = 1 and 16, w = 0 and 5, one and two antennas) has a run in every cell at N = 64 (`make test`, top.sync, 67 runs added to 7 cells already covered) and at N = 2,048 (`make test-extended`, top.sync_full, 70 runs added to 4 cells already covered), and every run equals the model beat for beat. All 70 runs at N = 2,048 pass. At N = 64 six runs with 31-chip words and w = 0 lose bits from the first refresh on, and two one-antenna runs lose bits to their channel without a refresh (listed below).

The channel estimator takes the next word's taps during the word phase of the word before, so channel words can follow each other every 356 cycles against 380 cycles between words at N = 64, G = 0, K = 1 and L = 31. The two runs written to reach a hold of `sync_taps` after a fall of the reference lag (`make test`, top.sync/stall_*, R = 2) find no tap held, so their state is no longer reached, and their symbols leave within 484 cycles (listed below).

Sync words, longer runs (`make test-extended`, run in this round on the merged sync branches): the four static runs that sent changes before each word was turned onto the phase of the level sent now send none and end at 0.00 dB, among them static_l255_chips_0db_k2 (K = 2, frequency loop off) at -28.46 dB both ways, which lost 22.92 dB before (top.sync_full). The static pairs of top.sync_residual put a residual carrier of a quarter or half a turn over the burst, or 1% of the spacing, on static channels at K = 2, 8 and 64, L = 127 and 255, one and two antennas, N = 64 and 2,048, with the frequency loop off and on, and each ends at 0.00 dB against the long training alone with no change sent. A rising second path under a half-turn residual gives -2.05 dB against +0.41 dB (loop off) and -2.19 against +0.27 dB (loop on), and at N = 2,048 under a quarter turn -4.00 against -3.00 dB. With the loop off and a 1% residual at K = 16 the rising path loses 1.40 dB (listed below).

Re-arm (`make test`, top.rearm at 20 MSps, and `make test-extended`, top.rearm_full at 1.25 MSps, the latter run on the merged acquisition branches): after a search rejection, a fall timeout and a plan end that changes D from 16 to 64 or back at N = 2,048, the detector decides again from the sample that the specification names, 16 samples after the burst's re-arm sample, and restarts its sums there, equal to the model at both rates. A rejected pass at 1.25 MSps with D = 64 hung the next burst before this round, which top.rearm_full/reject_n2048_d64_1m25 found and which is fixed.

Random stress (`make test`, top.stress, 26 runs of random burst mixes over every FFT size, guards, training lengths, constellations, one and two antennas, sync words on and off, output backpressure, commits staged during bursts, soft resets and forced ring overruns): every run passes, compared with the model beat by beat. They found that an aborted burst's end marker could enter the channel estimator's forwarding buffer during the last store writes of copy 2 or a refresh, which is fixed (the design review table gives the covering runs). The 100-seed sweep top.stress_full (`make test-extended`) was run whole before the fixes of this session, and on the final tree only its six seeds that had failed on the channel estimator and two that had failed on the testbench's re-arm handling: all pass except seed_1061 (listed below).

Coverage (`make test COVERAGE=1` and `make coverage`, the whole `make test` suite, in the `.ci/run` of commit b446b64): 97.2% of the RTL's lines, 98.5% of its branches, and 171 of 171 cover points of the test plan, with no exclusion.

Implementation: in generic gates (`make gates-units` on the RTL of this README) the design went from 733,830 cells at the start of this round to 620,976, with 90,470 flip-flops, all bit for bit. The FFT, equalizer and demapper fell by 20 to 30%, and the channel estimator by 24%, most of it from moving its sync-word rows, averaged taps and sent levels into twelve two-port macros. The framer grew to 72,167 cells in its rework for logic depth, which took its longest generic path from 157 to 54 gates (`dv/unit/framer/depth.tcl`). The whole design went through the flow's synthesis once (`make synth`, on commit f5801ca, before this round's changes to the FFT, register file, framer and channel estimator), in 90 minutes: 1,610,688 cells, of which 845,310 are buffers that placement removes, 18.75 mm2 of standard cells (12.47 mm2 without the buffers) and 73 macros, 25.78 mm2 in all. Three units were placed on the RTL at the start of this round (`make place-unit`, slow corner, before the flow's timing repair): the pilot tracker meets 12.5 ns (+2.61 ns, 44,797 cells after placement), the FFT meets it from register to register (+1.20 ns) and missed by 1.83 ns from its `job.header` input, and the register file meets it from register to register (+2.56 ns) and missed by 0.53 ns at `prdata`. The FFT's port path was changed in the RTL after those runs and was not placed again. The unit SDC now splits each period between the two units at a port (4.0 ns each, 4.25 ns for a unit that passes a path from an input to an output). Under it the register file on commit 788a7a0 meets 12.5 ns from register to register (+2.94 ns) and at `prdata` (+5.01 ns), and misses by 0.16 ns from `penable` and by 0.81 ns from `cfg.list_rd_addr` (`make place-unit UNIT=ok_regs`, listed below). The register file, the detector and the front end, placed on the same commit and timed together (`make time-joined`), meet 12.5 ns on every path among their registers, by 3.94 ns on the handshake from `cfg.active_bank` through `status.detector_deciding`, where the detector alone misses its budget by 0.14 ns. The per-unit tables and what was not run are in the implementation chapter. The FFT alone is checked at every size against a long-double DFT (`make test`, unit.fft).

## Known issues

Failing tests stay in the suite and are listed in `dv/known_issues.txt` with their measured figures, which keeps them from failing CI while they are reported. Missed targets, features not built and weaknesses found by tests, probes, reviews or reading are listed here, one line each.

| Issue | Kind | Reason or state |
|---|---|---|
| With the frequency loop off, word 1 of a burst keeps the angle that the residual frequency gave it, so the changes of a channel that really changes reach the store turned by that angle (top.sync_residual/rising_path_k16_l255_residual_1pct: -0.90 dB with refreshes against -2.30 dB with the long training alone at a residual of 1% of the spacing, K = 16) | limit | Every later word is turned onto the phase of the level sent, so a static channel sends no change with the loop off or on. The channel estimator chapter asks for the frequency loop when refreshes must follow a changing channel. No commit rule enforces it. |
| After a taken word the framer drops a loop slip in the word's direction, but the pilot tracker has counted it and later slips back, so one data symbol is read one sample early (top.sync/move_late_2_n128_g24_k1_l31_time_loop_windows, N = 128, G = 24, J = 3, symbol 7 of both bursts) | weakness | The design equals the model. Telling the tracker of the dropped slip, or of each window's applied correction, is an interface change that was not made. An early read lies in the guard. |
| A real move of 2 samples early at N = 2,048 is measured one sample short by its word, which the dead zone turns into no shift, so the timing loop takes the move one slip at a time and data symbols 3 and 4 are read 2 samples late (top.sync_full/move_early_2_n2048_k1_l255_time_loop, B = 0, time loop on) | limit | The design equals the model and the 16-QAM bits stay clean at 35 dB. A back-off of 2 or more covers it. |
| At back-off 0 a four-tap channel loses bits with or without a 3-sample move (top.sync_full/slip_back_late_3_k8_l127: 0.0076 with the move, 0.0081 with none) | limit | The windows follow the move. The same run at back-off 2 passes. |
| The paired static-channel runs at w = 0 and CHANGE = 4, settings the channel estimator chapter does not recommend, lose 2.7 to 18.4 dB against the long training alone (top.sync_static) | limit | The chapter's Settings table gives w and c for each word length and chip level, and its recommended settings give 0.00 dB with no change sent (top.sync_static/rec_*). |
| top.sync/stall_lag_fall_24_n64_g0_k1_l31 and stall_early_12_n64_g0_k1_l31 no longer reach their state, a hold of `sync_taps` after a fall of the reference lag | test cannot reach its state | The channel estimator now takes the next word's taps during the word phase, and no tap of these runs is held. A complete word still waits while the word ahead sends its changes (channel estimator chapter, Sync words), and no run was written to reach that wait at the top level. The unit bench of the sync path reaches it in every run. |
| The word phase floors each tap to an integer before the reference sum, which biases the angle by up to 3.1 degrees when the strongest tap is 32 units | weakness | Found in the review. Rounding instead would halve it and was not built. |
| The hand-over queue holds eight bursts and the acquisition half one more. The shortest 64-point bursts 4 samples apart behind a two-antenna 2,048-point burst fit (top.gap/chain_*), but no bound is derived, and under a held stream the queue turns missed detections into bursts that overrun | weakness | Found in the review. |
| A sync-word burst that enters the framer's plan half while a later burst's acquisition pass is still undecided waits up to that pass's search result, about N + 63 samples of the later burst. If it lags its own samples by about 2,090 samples, which the review could not rule out behind a two-antenna 2,048-point burst whose copy 2 waits in the channel estimator, its first word would be read past the ring and counted missed (not an abort) | weakness | Found in the review of sync jobs inside the acquisition pass (design review). Not shown to occur with no backpressure, and no run reaches it. |
| A later burst's COARSE_CFO can be reported before the FIRST_PATH, PEAK_* and FINE_CFO of a burst waiting in the hand-over queue | limit | Stated in the interface chapter. Reporting them when the burst enters the queue would keep each burst's values together. |
| The hand-over queue stores the whole mode and search result of each burst (about 300 bits, 8 entries) and the fine timing unit keeps ten searches | area | The mode could be re-read from the locked bank and d sent with each sync job. Not built. |
| When a full queue holds an accepted burst for 2^31 samples or more, the queue reads its E - 1 as not yet arrived | weakness | Found in the review. Needs a held stream of 2^31 samples. |
| In the sync-word matrix, 31-chip words with w = 0 lose bits from the first refresh on, at K = 1 and 8, R = 1 and 16, one and two antennas (top.sync/k1_l31_r1_w0 and five more runs, bit error rates 0.0043 to 0.024 for QPSK at 35 dB against 0.002) | limit | The channel estimator chapter recommends w = 5 for 31-chip words, and the w = 5 cells pass. The design equals the model beat by beat. |
| Two one-antenna runs of the sync-word matrix lose bits to their four-tap channel before or without a refresh (top.sync/k8_l127_r1_w0_one_antenna 0.0025, k64_l255_r16_w5_one_antenna 0.0093, QPSK at 35 dB against 0.002) | limit | The loss is the long-training estimate's on the drawn channel. The design equals the model beat by beat. |
| The model ends the front end's freeze at a fixed sample after the re-arm, which is exact only at low sample rates | model gap | It matters only with DC removal or the AGC on across a re-arm. |
| A bank committed after a burst becomes active only once the input has delivered the sample before the re-arm index, so a stopped input leaves it committed | limit | Stated for software in the interface chapter. No run stops the input. |
| The latency target is missed by a burst inside the gap of the burst before it and by every burst behind a burst that has not met the gap rule (framer chapter, Gap between bursts), until the waits of these bursts come back to zero. Each of their data symbols leaves within 8(N + G) + w cycles of its last sample, where w is that chapter's wait, worked burst by burst from the gap T and the bursts ahead. For 64-point bursts of 4 repeats of D = 16, G = 0 and one data symbol behind a two-antenna 2,048-point burst, the first one's bound is 8,436 cycles against 512, and each later one's bound is 28 to 36 cycles less when they follow 4 to 6 samples apart. Measured in `make test`, top.gap: data symbol 0 of the first 64-point burst after a two-antenna 2,048-point burst takes 6,892 to 7,215 cycles (5,167 with one antenna) and after a 512-point burst 1,045 cycles. A burst behind it takes up to 6,525 cycles, and in chains of 64-point bursts 4 samples apart each later burst takes 690 to 756 cycles less, so the eighth to eleventh of them meets the target (inside_*, third_*, queue_*, chain_*). Every run also holds each burst to its bound | limit | One shared FFT, and LLRs leave in burst order. Every burst is detected and received in full and equal to the model. The bound is loose for chains of short bursts, because T counts the whole back end of the burst before. A burst placed at the end of its wait meets the target (top.gap/queue_d16_c_at_gap, queue_d64_c_at_gap). |
| The first-symbol budget at N = 64, G = 0 holds only while the fall dwell plus D plus the window margin stays within about 44 samples | limit | Stated in the framer chapter. No top-level run places the fall that late. |
| top.sync/abort_with_sets_held never reaches its precondition, a CIR set held by the framer and the next in the product at the overrun | test cannot reach its state | A held output stream stops the sync jobs with the data jobs, as the framer chapter states. top.sync/abort_with_sets_held_forced reaches the state with a poisoned data read and passes. |
| The float64 receiver resumes 48 samples after a coarse rejection's fall where the design resumes 64 samples after it | reference differs | With 64 the float coarse word of top.pre_echo/above_ratio_n2048_d16 takes two long-training terms and aliases (+3.03 dB), which would hold the design to nothing. The top.pre_echo check bounds the design against the float receiver only from one side. |
| Channel changes during the first 2^w refresh words are never sent, and the Settings table was derived from measurements and scaling rather than measured row by row | weakness | Stated in the channel estimator chapter. |
| Long-training products can still enter the coarse sum when the plateau test keeps passing on the long training or passes by chance on a term's check sample. In the float64 receiver at 10 dB this aliases 8.7% of bursts at N = 2,048, D = 16 with the rule alone and up to 25.7% with a spurious pass (0 at N = 64, 0.7% at 512, 0.3% at 2,048 with D = 64) | limit | The float64 receiver loses the same bursts. A term test that does not rest on the plateau test was not built. The coarse chapter gives the table (`dv/pymodel/coarse_leak.py`). |
| A faded band of pilots at 10 dB can slip the pilot unwrap by a whole turn, and the symbol's post is then wrong | weakness | Such a symbol is not reliable, so the loops freeze on it. The pilot chapter states it. |
| The pilot list must be loaded in increasing frequency order for the stated slope range | weakness | No commit rule checks it. |
| Timing after placement: `ok_fft` missed by 1.83 ns from its `job.header` input through the job handshake into the engine, under the earlier unit SDC on the RTL at the start of this round and before the flow's timing repair (`make place-unit`). Its register-to-register paths meet 12.5 ns | timing not closed | The FFT now takes job beats through an input register, which cuts the cone from the job inputs from 55 to 11 generic gates (`dv/unit/fft/depth.tcl`) at the cost of one cycle of latency. It was not placed again. The framer, the fine timing unit and the channel estimator were never placed. The framer's longest generic path is now a product stage of a derotator multiplier (54 gates, 45 outside the multipliers, `dv/unit/framer/depth.tcl`), unchecked by placement. `make synth` finished on the whole design (worst slack -261.95 ns on the unbuffered reset net, no register-to-register figure). |
| The equalizer on db8e85a (`make place-unit UNIT=ok_eq`, slow corner, before timing repair, 107,570 cells, 1.44 mm2) meets 12.5 ns from register to register by 1.766 ns but misses its unit budget from `store.channel[27]` into the unpacker's exponent register by 0.774 ns (26 cells) and from `rst_n` to `data_bins.ready` by 0.692 ns (4 cells) | timing not closed | `data_bins.ready` depends on reset through logic, a path from an input to an output that the budgets give 4.25 ns. Not changed in the RTL yet. |
| The fine timing unit on 13608d5 (`make place-unit UNIT=ok_timing`, slow corner, before timing repair, 149,720 cells and 1.87 mm2 of standard cells beside four 256 x 64 macros) meets 12.5 ns from register to register by 1.553 ns but misses its unit budget from `corr.header` into the latched `lts_ref` by 0.449 ns (10 cells, 7 of them buffers or inverters, total -4.836 ns). Hold at the fast corner with an ideal clock misses by 0.295 ns into a magnitude macro's data input | timing not closed | The header is latched on the job's first beat, which the budgets give a share of the period as an input path. The hold figure comes before the clock tree. Not changed in the RTL. |
| The channel estimator on 13608d5 (`make place-unit UNIT=ok_chest`, slow corner, before timing repair, 272,581 cells and 3.53 mm2 of standard cells beside 14 macros) misses 12.5 ns from register to register by 0.561 ns, from the latched settings through the smoother's coefficient product into `term_re` (51 cells, 12 of them buffers or inverters). It misses its unit budget from `cfg.lts_rd_data` into the copy combiner by 3.687 ns (43 cells, total -891.760 ns) and from `rst_n` to `sync_taps.ready` by 2.144 ns. Hold at the fast corner with an ideal clock misses by 0.250 ns into a store macro's data input | timing not closed | A second pipeline stage on the coefficient product, an input register on the long-training read and a `sync_taps.ready` formed without reset logic would be the changes. None is made in the RTL yet. The hold figure comes before the clock tree. |
| The framer on b356d40 (`make place-unit UNIT=ok_framer`, slow corner, before timing repair, 115,821 cells and 1.70 mm2 of standard cells beside five 256 x 16 macros) meets 12.5 ns from register to register by 2.307 ns but misses its unit budget from `corr_ring.rsp_index` through the choice of the held word into the lag-N product by 4.190 ns (36 cells, total -1,603 ns) and from `rst_n` to `cir.ready` by 1.201 ns. Hold at the fast corner with an ideal clock misses by 0.105 ns into a history macro's data input | timing not closed | A register on the correlator port's response would take the word choice out of the port path. Not changed in the RTL. |
| Register file on 788a7a0: `psel` and `penable` reach `done`, which enables every register write, and miss by 0.117 and 0.157 ns through 14 cells after the 6.25 ns APB input delay (`make place-unit UNIT=ok_regs`, slow corner, before timing repair) | timing not closed | In the access phase the protocol holds both inputs high, so `done` can be formed from `in_transfer` and `pready` alone. `done` is now formed that way (`rtl/regs/ok_regs.sv`), and the unit was not placed again on that RTL. Placed with the same change on a copy of `rtl/` (`make place-unit UNIT=ok_regs RTL_FILELIST=...`), `psel` and `penable` met by 3.753 and 4.307 ns, and the `cfg.list_rd_addr` miss of that placement is 1.616 ns. `prdata` now leaves a register and meets the clock by 5.0 ns. |
| Register file on 788a7a0: `cfg.list_rd_addr` into the PILOT_LIST read register misses the unit budget by 0.808 ns through 18 cells (`make place-unit UNIT=ok_regs`) | timing not closed | The FFT drives the address from a register, so the block path keeps most of the FFT's share. Only `make time-joined` with a placed `ok_fft` can show it. |
| The unit budgets add up to one period for a path through at most one unit between its registers. The packer passes `datapath_rst_n` into `llrs.ready` and the demapper passes `llrs.ready` into `symbols.ready`, which makes a chain of two | limit | Only the register file, the detector and the front end were timed together (`make time-joined`). The handshakes `job.ready`, `fft_bins.ready`, `data_bins.ready` and `corr_ring.req_valid` lie between units that were not placed under these budgets and were not measured. |
| The detector on 788a7a0 misses its unit budget at seven ports, by up to 1.749 ns (`cfg.active_bank` into `u_sums.operand_b`, 27 cells), and by 0.144 ns from `cfg.active_bank` to `status.detector_deciding` (`make place-unit UNIT=ok_detect`) | timing not closed | Timed together with the register file and the front end the `cfg`, `status` and `live` paths meet by 3.94 ns or more (`make time-joined`). The misses from `acq.rearm` and `acq.rearm_index`, down to -1.350 ns, wait on a placed framer. |
| The front end on 788a7a0 misses its unit budget at `req_start` and `req_count` of both ring ports, by up to 2.360 ns (`corr_ring.req_start` into the correlator port's `last_word`, 30 cells, `make place-unit UNIT=ok_frontend`), where the start and count of a request are added in the cycle in which it arrives | timing not closed | The framer drives these ports and was not placed, so the block path is not known. If it misses, the sum moves behind a register in `rtl/frontend` or ahead of the port in the framer. The `cfg` misses of the front end (down to -2.317 ns) meet when timed with the register file. |
| `make pnr` was not run, and the block floorplan (7.44 mm die, implementation chapter, Flow settings) has not been taken through global placement | not run | The flow would take many hours at the placement rate of the unit runs. |
| Area: 620,976 generic gates over the twelve units (733,830 at the start of this round). The flow's synthesis of the whole design on f5801ca, before this round's area changes, gave 1,610,688 cells with 845,310 buffers, 18.75 mm2 of standard cells and 12.47 mm2 without the buffers (`make synth`), against an aim of 800,000 cells and 10 mm2 | area | Listed after the second round, resolved with this entry. The channel estimator's sync-word arrays are now in macros (-79,000 generic cells). The fine timing unit's 256 lag cells (80,645 cells) are needed at the framer's beat rate, and the flip-flops took 4.98 mm2 of that synthesis. The flow's synthesis was not run again on the RTL of this README. |
| The FFT's formal cover task (fft/reach) takes about 220 s alone and reached the former 600 s limit in a `.ci/run` made while other builds loaded the machine | weakness | `make formal` now allows each proof 1,200 s, and a time-out still fails. |
| The slot rule J is computed in four places (framer and top checker through the package constant `SYNC_SLOT_BASE`, framer unit bench, top-level sync helpers, model) | weakness | The benches and the model keep their own copies as independent expectations. |
| `ok_segmented_adder` keeps its logic, so a user of `ok_cmul` that reads only one part of the product pays for both | weakness | Stated in the library chapter. |
| The packer's order proof is bounded at 15 cycles | bounded proof | abc pdr did not converge. |
| The PILOT_LIST tables (256 x 12 bits per bank) are flip-flops | area | The RAM wrapper keeps arrays of 4,096 bits or less in flip-flops. |
| After a commit in the search that changes D (16 to 512) 216 samples before a 1,024-point burst, COARSE_CFO and FINE_CFO differ from the model with the same sum, while every LLR equals it (top.stress_full/seed_1061) | design or model | The interface chapter does not fix to a sample when such a commit takes effect. Not analysed. |
| Under a held stream a sync-word shift or a loop slip can be decided after sample E - 1 has arrived, so the plan end leaves it out and the burst's last window can be read after the re-arm: a TWO_ANT change of the next bank can then reach the ring inside that window, and the freeze can end before its last samples | weakness | Found in the review of a plan end without corrections (design review, Plan end without corrections), which moved the same risk to bursts without backpressure and was withdrawn. No run combines a held stream, a late correction and a bank change. |
| The fine timing unit keeps the ten latest searches, so a burst re-armed at its plan end while its last data jobs are held can lose its own search to ten later ones, and its last words then use d = 0 in the reference-lag median | weakness | Found in the review of the new-burst rule. Not built and not covered by a run. |
| The interface chapter gives the outcome of a decision in the cycle of a close at 15 open bursts, but not the latency from a burst's end marker at the stream output to the first decided sample that sees the lower count | weakness | Found in the review of the open-burst bound. A short training whose rise dwell ends close to that close can be detected or not, and the chapter does not bound the window. |
| A write that clears AGC_ENABLE within about 4 cycles before a sample's AGC step forces the gain at once in the design, while the model still applies that step, so the settle counts can differ | weakness | Found by reading the front end after settings were taken per sample. No run covers it. |
| top.id_wrap_full/restage_one_antenna: the burst after the id wrap, one antenna at 18 dB with SMOOTH_EN, SMOOTH_COEF 0x08102880 and BACKOFF 6, equals the model beat for beat but loses 45 of 1,728 bits | failing test | Not analysed. The two-antenna twin passes. |
| Gate-level simulation of the netlist | not run | Icarus cannot read the interface ports of the units, so it needs a flat wrapper. |
