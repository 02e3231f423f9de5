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
- One acquisition pass per burst streams the LTS search from just behind the live samples in whole ring words, beside a running sum of the lag-N products. The fine estimate is cut from that sum over a window placed once the first path is known, so both LTS copies are read after it and derotated by the coarse plus fine frequency from one stored anchor, and the channel estimator combines them with no further rotation. A rejected burst re-arms the detector from a sample fixed by the burst.
- LTS timing with a 64-tap adder-only correlator, a peak-quality check and a first-path search in blocks of 32 candidates at a fixed time, the search window placed with a margin before copy 1 and a late first path rejected.
- Sync words of 31 to 255 chips after every K-th data symbol on the same adder cells as a 64-lag bank. A word is measured from a reference lag, the median of its nominal place, its first path and the place its peak gives the search's first path, so a static channel never moves the windows and a real move of the path is followed. Every R-th found word refreshes the channel estimate: its 32 taps, taken from the word's own reference lag, are averaged with weight 2^-w after a warm-up of 2^w channel words, a tap joins the tracked set once its average reaches 1/8 of the strongest, and the tracked taps are sent together through a CIR product with four matrix elements a cycle and an FFT job once one of them has moved by 2^-c of the strongest. A word's shift and refresh apply from data symbol m + J, and a poisoned word read counts as a missed word.
- Second-order residual-frequency and timing-drift loops from the pilots, applied from symbol m + 2 through the NCO anchor and sample slips. The common phase and slope come from one least-squares line through the unwrapped pilot phases, with every pilot weighted equally, so unequal magnitudes give no bias.
- One radix-2² FFT engine for every size from 64 to 2,048 with full word growth, three reorder slots and a list-driven readout.
- Least-squares channel estimation on both LTS copies with copy combining, noise variance and SNR, smoothing with the window phase ramp removed, and a binary16 channel store.
- MRC equalization with a Newton reciprocal, common phase and slope correction from the pilots, channel-state weights, and max-log LLRs for BPSK to 256-QAM.
- One library of pipelined binary16 operators (add, multiply, conversions, compare), a FIFO with a synchronous flush, a CORDIC and a complex multiplier on segmented adders, and the sine and cosine table.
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

The test command is `make lint test elab coverage formal mutants COVERAGE=1`. `.ci/run` installs what it needs and runs these targets in two make calls, `make -k lint elab formal` on two jobs beside `make -k test coverage mutants COVERAGE=1` on every core. With `COVERAGE=1` the tests are built with line, branch and user coverage and keep their data, and `make coverage` then merges and checks that data, so the suite runs once. A clean clone of commit 28f8bca ran `.ci/run` with an empty HOME in 20.6 minutes (1,237 s) on eight cores with no other work on the machine: 426 runs passed with the 6 listed failures, coverage and formal (15 of 15) passed, and 28 mutants were killed with M29 and M30 waived as proved equivalent. The tools are Verilator 5.052 with `verilator_coverage`, slang, Verible, Yosys with read_slang, SymbiYosys, Python 3 with NumPy and ml-dtypes, ccache for the Verilator builds, and the IHP SG13G2 SRAM models in `$PDK_ROOT` for elaboration.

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
| `make synth`, `make pnr` | The OpenROAD flow for IHP SG13G2 on the whole design (outside CI) |
| `make synth-unit UNIT=ok_fft`, `make place-unit UNIT=ok_fft`, `make synth-units`, `make place-units` | The same flow, config and SDC on one unit (or every unit in turn) through synthesis, or through placement with buffering, with the worst setup paths at the slow corner and, after placement, the worst hold paths at the fast corner (outside CI) |

ml-dtypes provides no IEEE binary16 type, so the binary16 reference values come from NumPy's float16, with ml-dtypes used for the format limits.

## Measured results

Each figure was measured by the named test under the named make target on 2026-12-21, two antennas unless stated. The `make test` figures come from the merged tree of this round before its last merge, which changed the sync-word testbench and the model's bookkeeping but no RTL, and the model, top.sync and top.sync_random runs were repeated after it. The `make test-extended` figures come from commit abe9d2c, whose RTL differs from this README's tree only by the removal of an unused interface file. Every LLR beat and equalized subcarrier of the top-level tests is compared with the bit-accurate reference model in `dv/model`, which was written from the specification, and the RTL matched it in every run below. EVM is compared with the NumPy float64 receiver in `dv/pymodel`, which derotates the LTS copies by the coarse plus fine estimate and runs its own pilot loops.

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
| Latency, last LLR after the symbol's last sample, no backpressure, N = 64 | two symbol periods, 8(64 + G) cycles | G = 0: 486 cycles for data symbol 0 and 419 for later symbols (limit 512). G = 8, 10, 12, 14 and 16: 455, 449, 439, 433 and 431 for symbol 0 (limits 576 to 640) | `make test`, top.latency/g0 to g16 |
| Same, N = 128 to 2,048, G = 0, N/8 and N/4 | 8(N + G) cycles | Data symbol 0 at G = 0: 726 (limit 1,024), 1,221, 2,206, 4,156 and 8,008 cycles. At G = N/8: 669, 1,154, 2,142, 4,089 and 8,008. At G = N/4: 666, 1,151, 2,146, 4,078 and 8,002. Later symbols take no longer | `make test`, top.latency/n128_g0 to n2048_g512 |
| Same, with a sync word after every symbol (K = 1) and refreshes, N = 64 | 8(64 + G) cycles | G = 0: symbol 0 485 (L = 255) and 494 (L = 31), later symbols 425 at most. G = 8: 453 and 450. G = 16: 424 and 425. K = 4 and 64: 482 to 484 | `make test`, top.sync/latency_n64_g0_*, n64_g8_*, n64_g16_* |
| Same, K = 1, N = 128 to 2,048 | 8(N + G) cycles | Data symbol 0 at G = 0: 724 to 730 cycles at N = 128 (limit 1,024), 1,216 to 1,219 at 256, 2,176 to 2,198 at 512, 4,129 to 4,157 at 1,024 and 7,989 to 8,006 at 2,048, with L = 31 and 255. At G = N/8 and N/4 and for later symbols no run takes longer than at G = 0 | `make test` (N = 128, top.sync/n128_*), `make test-extended` (top.sync_latency) |

A burst that starts in the tail of a larger one waits for the old last symbol and the engine drain. The framer chapter gives the gap after a burst of each size from which the latency target holds. At that gap a 64-point burst (G = 0) leaves data symbol 0 451 to 484 cycles after its last sample after bursts of 128 to 2,048 points (limit 512, `make test`, top.gap/at_gap_n64 to at_gap_n2048). Inside the gap every LLR arrives but the target is missed (listed below).

Loops on and off, 256-QAM at 30 dB, equalized EVM of the RTL against the float64 receiver running its own loops on the same samples:

| Case | Loops on, RTL against float64 | Loops off | Make target, test |
|---|---|---|---|
| +50 and -50 ppm clock offset, N = 64, 600 data symbols | -29.74 against -29.75 dB and -28.42 against -28.43 dB, 2 slips each | not run | `make test`, top.loops/sco_p50_n64, sco_m50_n64 |
| Same, 2,000 data symbols | -30.21 against -30.24 dB and -30.04 against -30.04 dB, 8 slips each | +1.74 and +1.79 dB, 33% of bits wrong | `make test-extended`, top.loops_full/sco_p50_n64, sco_m50_n64 and their loops_off runs |
| +2% and -2% of a spacing left after the long training, N = 64 | -26.45 against -26.46 dB and -28.21 against -28.22 dB | -24.12 and -25.26 dB | `make test`, top.loops/residual_p2pct_n64, residual_m2pct_n64 and their loops_off runs |
| +50 and -50 ppm, N = 2,048, G = 512, 20 data symbols | -22.54 against -22.55 dB and -22.96 against -22.99 dB, 2 slips each | not run | `make test`, top.loops/sco_p50_n2048, sco_m50_n2048 |
| Same, 100 data symbols, D = 16 and 64 | D = 16: -23.19 against -23.20 dB and -23.04 against -23.07 dB. D = 64: -23.14 against -23.15 dB and -23.44 against -23.44 dB. 13 slips each | not run | `make test-extended`, top.loops_full/sco_*_n2048* |
| +2% left after the long training, N = 2,048, D = 16 and 64 | D = 16: -27.78 against -27.79 dB. D = 64: -31.50 against -31.55 dB | -25.28 and -27.07 dB | `make test-extended`, top.loops_full/residual_p2pct_n2048, residual_p2pct_n2048_d64 |

Sync words (`make test`, top.sync, with the channel estimator chapter's recommended w and c for each word): on a channel that turns over a 60-symbol burst, refreshes and averaging give -7.56 dB against -5.24 dB with the long training alone (one tap, evm_slow_channel) and -17.80 against -7.98 dB (four taps, evm_slow_channel_4taps). A second path 8 samples after the first, rising from 1/16 of its amplitude to equal strength over the burst, gives -1.44 dB against +0.35 dB (rising_path_k2_l255). On a static channel with two equal paths 100 samples apart at N = 2,048 the same burst gives -14.33 dB with its refreshes and without them (evm_n2048_echo100, bound 0.2 dB). A 0.01-spacing carrier step 40 symbols after a word at K = 64 is followed to 0.01007 spacing (cfo_step_k64). Moves of the whole channel by 1, 2 and 3 samples in both directions, with the timing loop on and off, are received within the bit error bound, and a poisoned word read at four delays counts as a missed word. These EVM figures are against the transmitted points, since the float64 receiver has no sync words.

Coverage (`make test COVERAGE=1` and `make coverage`, the whole `make test` suite): 97.0% of the RTL's lines, 98.1% of its branches, and 169 of 169 cover points of the test plan, with no exclusion.

Implementation: the units at the start of this round came to about 1.58 million standard cells and 18.4 mm2 of cells (`make synth-unit` on c017dc2). Six units were placed this round on the RTL at its start (`make place-unit`, slow corner): the front end (+1.48 ns), detector (+1.05 ns), coarse unit (+3.87 ns) and equalizer (+1.29 ns) meet 12.5 ns, the register file misses by 1.16 ns from `penable` (removed from the RTL since) and the banded pilot tracker by 0.24 ns. The least-squares pilot tracker synthesizes to 82,082 cells and 0.90 mm2 (128,550 and 1.42 mm2 before) with +2.68 ns before placement. The per-unit tables and what was not run are in the implementation chapter. The FFT alone is checked at every size against a long-double DFT (`make test`, unit.fft).

## Known issues

Failing tests stay in the suite and are listed in `dv/known_issues.txt` with their measured figures, which keeps them from failing CI while they are reported. Missed targets, features not built and weaknesses found by tests, probes, reviews or reading are listed here, one line each.

| Issue | Kind | Reason or state |
|---|---|---|
| A static four-tap channel with refreshes at the recommended settings still sends tap changes, and at K = 2 with the frequency loop off loses 22.92 dB against the long training alone (top.sync/static_l255_chips_6db, top.sync_full/static_l127_chips_0db, static_l127_chips_6db_one_antenna, static_l255_chips_0db_k2) | data corruption | The residual frequency turns each word's taps between words, and averaging a turning tap shrinks it, so the refresh writes a store that is too small. Removing each word's common phase before the average was proposed and not built. |
| The paired static-channel runs at w = 0 and CHANGE = 4, settings the channel estimator chapter does not recommend, lose 3 to 18 dB against the long training alone (top.sync_static) | limit | The chapter's Settings table gives w and c for each word length and chip level. |
| After a re-arm that changes D, the detector restarts its sums at the live sample of the activation cycle, which follows the ring word that completes the re-arm sample by 6 to 21 cycles, where the model restarts at a fixed sample (top.gap/inside_n2048_d64, top.range/pre_echo_below_ratio_n2048) | design differs from the model | The re-arm sample of a rejection is fixed in the design and the model. A sample index carried with the re-arm, so that the detector decides again from a fixed sample, was specified for the interface and not built. |
| A 64-point burst inside the gap after a larger burst leaves data symbol 0 1,045 cycles (after 512 points) and 6,911 cycles (after 2,048 points) after its last sample, against 512 (top.gap/inside_n512, inside_n2048) | limit | One shared FFT. Every LLR arrives and equals the model. The framer chapter gives the gap from which the target holds, and the at-gap runs meet it. |
| The first-symbol budget at N = 64, G = 0 holds only while the fall dwell plus D plus the window margin stays within about 44 samples | limit | Stated in the framer chapter. No top-level run places the fall that late. Removing it needs the pass to start at the fall and hold the search beats until the coarse word is known. |
| top.sync/abort_with_sets_held never reaches its precondition, a CIR set held by the framer and the next in the product at the overrun | test cannot reach its state | A held output stream stops the sync jobs with the data jobs, as the framer chapter states. top.sync/abort_with_sets_held_forced reaches the state with a poisoned data read and passes. |
| top.range_extended/mix_random_60: in burst 58 the FIRST_PATH check on a float64 correlation puts the first path at the earliest path with its nearest candidate 0.001 of the peak from the ratio, and the design (equal to the model) one sample later | test fails | The check has no margin for candidates that lie on the ratio. Found by the new check in `make test-extended`. |
| With the timing loop on, a word's correction replaces the loop's slip, but the loop adds back only its own slips, so it can slip against the word | weakness | top.sync/move_late_2_k1_l255_time_loop_one_antenna passes since the median reference lag. The loop needs the framer's applied correction of each symbol, an interface change that was not built. |
| Channel changes during the first 2^w refresh words are never sent, and the Settings table was derived from measurements and scaling rather than measured row by row | weakness | Stated in the channel estimator chapter. |
| Long-training products can still enter the coarse sum when the plateau test keeps passing on the long training or passes by chance on a term's check sample. In the float64 receiver at 10 dB this aliases 8.7% of bursts at N = 2,048, D = 16 with the rule alone and up to 25.7% with a spurious pass (0 at N = 64, 0.7% at 512, 0.3% at 2,048 with D = 64) | limit | The float64 receiver loses the same bursts. A term test that does not rest on the plateau test was not built. The coarse chapter gives the table (`dv/pymodel/coarse_leak.py`). |
| A faded band of pilots at 10 dB can slip the pilot unwrap by a whole turn, and the symbol's post is then wrong | weakness | Such a symbol is not reliable, so the loops freeze on it. The pilot chapter states it. |
| The pilot list must be loaded in increasing frequency order for the stated slope range | weakness | No commit rule checks it. |
| Timing after placement: only the packer, demapper, register file, front end, detector, coarse unit, equalizer and the banded pilot tracker have been placed, all on RTL before this round's changes. The register file's `prdata` outputs miss by up to 0.17 ns once the `penable` path is gone (OpenSTA on the placed netlist) | timing not closed | The FFT, fine timing unit, framer and channel estimator were not placed. The framer's worst path before placement is -29.35 ns into the FFT feeder's count of clean jobs. `make synth` and `make pnr` were not run on this RTL. |
| Area: about 1.5 million standard cells over the twelve units against an aim of 800,000 | area | This round took the pilot tracker from 128,550 to 82,082 cells and the FFT's generic gates by 6%. The channel estimator (about 488,000 cells), the fine timing unit and the FFT were not restructured. |
| `ok_segmented_adder` keeps its logic, so a user of `ok_cmul` that reads only one part of the product pays for both | weakness | Stated in the library chapter. |
| The packer's order proof is bounded at 15 cycles | bounded proof | abc pdr did not converge. |
| The PILOT_LIST tables (256 x 12 bits per bank) are flip-flops | area | The RAM wrapper keeps arrays of 4,096 bits or less in flip-flops. |
| Gate-level simulation of the netlist | not run | Icarus cannot read the interface ports of the units, so it needs a flat wrapper. |
