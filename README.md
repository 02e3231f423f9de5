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

- DC removal, power measurement, AGC with clip fast-attack, and a 4,096-sample ring buffer per antenna.
- Delay-and-correlate burst detection with a binary16 normalized metric, minimum power, rise and fall dwell and a fall timeout. Every sample is decided on the bank it started with.
- Coarse CFO from a binary16 sum of the repeat correlation, limited to the terms clear of the plateau fall, through a pipelined CORDIC, and fine CFO from the lag-N product over LTS copy 2.
- LTS timing with a 64-tap adder-only correlator, a peak-quality check and a first-path search in blocks of 32 candidates with a fixed time of 11 cycles.
- Sync words of 31 to 255 chips after every K-th data symbol: the same adder cells form a 64-lag bank, a found word corrects the timing from the second symbol after it, and every R-th found word refreshes the channel estimate through a CIR step, an FFT job and averaging by 2^-w.
- Second-order residual-frequency and timing-drift loops from the pilots, applied from symbol m + 2 through the NCO anchor and sample slips.
- One shared NCO phase anchor per burst for both read engines, derotation with two-stage complex multipliers.
- One radix-2² FFT engine for every size from 64 to 2,048 with full word growth, three reorder slots and a list-driven readout.
- Least-squares channel estimation on both LTS copies with copy combining, noise variance and SNR, smoothing with the window phase ramp removed, and a binary16 channel store.
- MRC equalization with a Newton reciprocal, common phase and slope correction from the pilots, channel-state weights, and max-log LLRs for BPSK to 256-QAM.
- One library of pipelined binary16 operators (add, multiply, conversions, compare) used by the detector, the coarse estimator and the channel estimator.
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

The test command is `make lint test elab formal mutants`, which `.ci/run` calls after installing what it needs. The tools are Verilator 5.052, slang, Verible, Yosys with read_slang, Python 3 with NumPy and ml-dtypes, and the IHP SG13G2 SRAM models in `$PDK_ROOT` for elaboration.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, Verible format check |
| `make test` | Every unit and top-level test, assertions on, random initial state |
| `make elab` | Yosys reads the whole design and fails on a latch, loop, undriven or multiply driven net |
| `make test-extended` | Adds the long runs: 400 bursts and one million noise samples, every ordered pair of FFT sizes, 2,048 points at 1.25 MSps, 30-burst residual frequency runs at 2,048 points |
| `make formal` | SymbiYosys proofs of the FIFO, packer stream, register banks, interrupt and counter rules, and FFT input rule |
| `make mutants` | The mutant table's faults for the units listed in `dv/mutants/ci_units.txt` |
| `make mutant-proofs` | eqy proof of the mutant shown equivalent |
| `make coverage` | Line, branch and cover-point coverage of the whole suite (not in CI yet) |
| `make synth`, `make pnr` | The OpenROAD flow for IHP SG13G2 on the whole design (outside CI) |

ml-dtypes provides no IEEE binary16 type, so the binary16 reference values come from NumPy's float16, with ml-dtypes used for the format limits.

## Measured results

Each figure was measured by the named test under the named make target on 2026-12-20, two antennas unless stated. Every LLR beat and equalized subcarrier of the top-level tests is compared with the bit-accurate reference model in `dv/model`, which was written from the specification, and the RTL matched it in every run below. EVM is compared with the NumPy float64 receiver in `dv/pymodel`.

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
| Equalized EVM against the float64 model, 30 dB, 256-QAM, G = N/4 (G = 16 at N = 64), back-off 0 | within 0.5 dB at every FFT size | D = 16: 0.02, -0.08, 0.04, 0.05, 0.04 and 0.42 dB at N = 64 to 2,048. D = 64: 0.02, 0.02, 0.08, 0.07 and 1.01 dB at N = 128 to 2,048 | `make test`, top.evm (n2048_d64_qam256_30db listed) |
| Same, back-off G/2 | | D = 16: 0.01, 0.07, 0.19, 0.15 and 0.91 dB at N = 64 to 512 and 2,048, and a burst lost at 1,024. D = 64: 0.01, 0.04, 0.00, 0.13 and 0.04 dB at N = 128 to 2,048 | `make test`, top.evm (two D = 16 runs listed) |
| Latency, last LLR after the symbol's last sample, no backpressure, N = 64 | two symbol periods, 640 cycles at G = 16 and 512 at G = 0 | G = 16: 523 cycles for data symbol 0, 437 for later symbols. G = 0: 657 and 540 | `make test`, top.latency/g16, g0 (g0 listed) |
| Same, N = 128 to 2,048, G = 0 and G = N/4 | 8(N + G) cycles | 737 (limit 1,024), 1,172, 2,157, 4,107 and 8,023 cycles at G = 0; 681, 1,166, 2,161, 4,089 and 8,017 at G = N/4 | `make test`, top.latency/n128_g0 to n2048_g512 |

In the extended runs the detector found 400 of 400 bursts (100%) and made 0 false detections in 1,000,000 noise samples (`make test-extended`, top.acquisition_full/detect_6db_400 and noise_1m). The 30-burst residual frequency runs at N = 2,048 gave 0.066% RMS at D = 16 and 0.088% at D = 64, but 4 and 1 of their bursts were lost (top.residual_cfo_full, both listed). The FFT alone is checked at every size against a long-double DFT (`make test`, unit.fft). `make synth` and `make pnr` were not run on the current RTL (see the implementation chapter).

## Known issues

Failing tests stay in the suite and are listed in `dv/known_issues.txt` with their measured figures, which keeps them from failing CI while they are reported. Missed targets, features not built and weaknesses found by tests, probes, reviews or reading are listed here, one line each.

| Issue | Kind | Reason or state |
|---|---|---|
| Latency at N = 64, G = 0: 657 cycles for data symbol 0 and 540 for later symbols against 512 (top.latency/g0) | missed target | The LTS search result comes late, and copy 1, copy 2 and symbol 0 are then read back to back, so the backlog of symbol 0 carries into later symbols. |
| EVM at N = 2,048: 1.01 dB at D = 64, back-off 0, and 0.91 dB at D = 16, back-off G/2, against 0.5 dB | missed target | The LTS copies go through the FFT derotated by the coarse word only, and the pilot slope estimate follows the first and last pilots rather than all of them. The shares are not separated. |
| A burst is lost at N = 1,024, D = 16, back-off 128 (top.evm/n1024_qam256_30db_backoff128) | data loss | The plateau test passed 23 samples past the short training, so the coarse term at the F + D boundary still held long training. A margin of F + 2D moved the loss to another run. |
| Bursts lost at 10 dB with D = 16: 1 of 30 at N = 512 and 3 of 10 at N = 2,048, with every frequency word within the target | data loss | Not traced. |
| The LTS search locks on copy 2 when the plateau fall comes late, and the burst completes with wrong LLRs (top.range/antennas) | data corruption | The framer's search start needs a margin before copy 1 or a bound on how late the fall may come. The timing unit cannot tell the copies apart. |
| A burst closes late after a coarse alias at N = 2,048 (top.range/cfo_wrap_outside_n2048) | missed target | Its LLRs match the model but leave later than the latency target allows. Not traced. |
| Pre-echo at N = 2,048, D = 16: the plateau falls 19 samples after the detection, only term 0 enters the coarse sum, and both bursts are lost (top.range/pre_echo_below_ratio_n2048) | data loss | The D = 64 variant passes. |
| A detection during the clip fast-attack freezes an unsettled gain, so the data clip (top.range_mix/agc_clip) | corner case fails | Needs a settling signal from the front end to the detector and the same rule in the reference model. |
| 16-QAM with a 50 ppm clock offset and the loops off: 11 bit errors in 4,608 against the run's bound of 0.002, about 9 (top.single_burst/qam16_sco) | test that passed now fails | It rose from 9 to 11 errors with the coarse terms rule, which made ten EVM, range and latency runs pass. Seeds 1 to 12 are otherwise unchanged. |
| One burst of 30 lost at N = 2,048, D = 64, 10 dB (top.residual_cfo_full/n2048_d64_10db_30, `make test-extended`) | test that passed now fails | It passed on the tree just before the coarse terms rule with the same residual frequency error. Not traced. |
| LTS copies derotated by the coarse word only | weakness | Derotating them by the full fine estimate was reviewed and refused (copy 1 lost from the ring at 2,048 points, latency at 64). A variant with an early estimate from the first 32 samples of the fine pass is not reviewed. |
| A late detection puts long-training samples into coarse term 0, and one spurious plateau pass inside the fall dwell moves the fall | weakness | Needs the detector's per-sample pass bit and a rule to reject such a burst. Found in the review of the coarse terms rule. |
| The float64 receiver in `dv/pymodel` still sums the coarse terms up to the fall | weakness | The EVM reference therefore uses the old coarse rule. |
| Sync words do not run at the top level | feature not tested | The timing, framer, channel-estimator and register parts are built and have unit tests, and the reference model has them, but no top-level run carries sync words and the testbench does not compute the sync matrix. |
| K = 1: a sync word is placed before the previous word's shift applies, so the same offset is corrected twice and the windows swing | specification fault | Reproduced in the reference model, which follows the framer chapter. The chapter, the RTL and the model must change together. |
| The first sync word's estimation noise stays in the store at full weight, and the late sync taps include samples of the next data symbol | weakness | Stated in the channel estimator and timing chapters. |
| The sync-word CIR product takes 1,032 cycles with one matrix element per read, so a refresh is late at N = 64, G = 0, K = 1, L = 255 | missed target | The four-lane product is built and tested (unit.chest.sync). Its 64-bit matrix port was reviewed and needs lane write enables in the RAM wrapper first. |
| The last sync product can outlive its draining bank | weakness | Found in review. Hold the end marker while a product runs. |
| Frequency and timing loops are not run at the top level by a committed test | feature not tested | unit.pilot.loop checks every update against its own model, and a temporary top-level run with the loops on matched the reference model on 28,800 beats with slips. |
| The pilot slope estimator reduces to the phase difference of the first and last pilots when their magnitudes are equal | weakness | Found by reasoning. A least-squares fit over the pilots would average them. |
| The sample index across its 32-bit wrap, a clear meeting an event, and counter saturation are not tested at the top level | not tested at the top level | The ports cannot preset the index or align an event to a cycle. Unit tests and the regs/status proof cover them. |
| An abort caused by a poisoned sync read can let a data job already issued leave clean, depending on scheduling | weakness | Found by reading the framer. |
| The framer's checker has no assertions for sync and refresh jobs, and the top checker's window rule has no sync shift yet | weakness | Sync words do not run at the top level. |
| Deep fixed-point stages: the detector's antenna sum (71 gates) and moving sums (63), a CORDIC stage (46) and the magnitude stage (32) of the coarse estimator | timing risk | Generic Yosys mapping. About 25 to 30 gates fit 80 MHz. |
| The fine timing unit grew from 1.96 to 3.04 mm2 in a synthesis of the unit alone, mostly buffers | area | Measured outside the make targets with a temporary wrapper. |
| Synthesis figures in the implementation chapter predate this RTL, and `make pnr` has not been run | not run | A hierarchical synthesis of an earlier tree was stopped after two and a half hours in technology mapping. |
| The combinational binary16 operators in `rtl/common` are no longer used by any unit | dead code | The library chapter defines the pipelined forms against them, and unit.fp16 still tests them. |
| Coverage is not in CI | check not in CI | The last full run, before this work, gave 96.1% of lines and 97.4% of branches. |
| `make elab` flattens the design, so it cannot see an undriven net inside one module's interface port | weakness | Found when the ring ports' `wr_index` was fixed. A pass that keeps the hierarchy would see it. |
| Mutant M29 survives | waived | Equivalent in use, with the reason in `dv/mutants/waivers.tsv`, not proved by a tool. M19 left the table because its line is gone, and M32 was drawn in its place. |
| The packer's order proof is bounded at 15 cycles | bounded proof | abc pdr did not converge. |
| The PILOT_LIST tables (256 x 12 bits per bank) are flip-flops | area | The RAM wrapper keeps arrays of 4,096 bits or less in flip-flops. |
| Gate-level simulation of the netlist | not run | Icarus cannot read the interface ports of the units, so it needs a flat wrapper. |
