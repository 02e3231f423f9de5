Verification
============

The block has one transaction-level reference model, ``dv/model``, written from this manual without reading the RTL. Every LLR beat of every top-level test is compared with it bit for bit. Unit tests check each unit against a model of its own chapter, and the FFT, binary16 operators and CORDIC also against independent double-precision or NumPy arithmetic. Expected values never come from the design. Every test runs under Verilator with assertions on, random initial state (``+verilator+rand+reset+2``) and a cycle watchdog, on fixed seeds.

Simulation tests
----------------

``make test`` runs every folder under ``dv`` that holds a ``sources.f``. A run passes when it exits with zero, prints a line starting with PASS and prints no line starting with FAIL. Runs listed in ``dv/known_issues.txt`` still run and are reported, but do not fail the target. Folders holding a file named ``extended`` run under ``make test-extended`` only, and the runner prints the reason. Folders whose ``sources.f`` hold the same text in the same parent folder share one build, every run works in a folder of its own under the build directory, and every top-level folder reads the one source list ``dv/tb/top.f``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Tests
     - What they check
   * - unit.cmul, unit.cordic, unit.fp16, unit.fifo, unit.ram
     - Library modules against independent models, with random stalls and backpressure. The binary16 operators against NumPy float16 bit for bit.
   * - unit.frontend, unit.detect, unit.detect.bank, unit.detect_chain, unit.cfo_coarse
     - DC steps, AGC settling with clipping, ring reads on both ports, input errors, the detector metric and dwell bit for bit, D switched between bursts, all-zero input, fall timeout, bank activation in the deciding cycle, coarse CFO over the full range and at the wrap
   * - unit.framer, unit.timing
     - Every sample index read against the plan, derotator phase across the 32-bit wrap, overrun at start and mid-job, size-change drain, markers, re-arm at the plan end under a held FFT, the LTS correlator and first path bit for bit
   * - unit.fft, unit.fft.three_slots
     - Every size bit for bit against the model and within stated bounds of a long-double DFT, saturation, size changes, backpressure, lists, markers, poison
   * - unit.chest, unit.eq, unit.pilot, unit.demap, unit.packer, unit.eq_chain
     - LS estimate with rotation and smoothing at back-off G/2, noise and SNR, data-job hold, MRC and Newton reciprocal, pilot phase and slope, every LLR decision boundary, stream rules, soft-reset close-out
   * - unit.regs
     - Every register through the C header against a cycle model of the register map, each commit rule and PSLVERR case, bank states including a detection rejected after a new commit, interrupts, accesses in the first cycle after each reset
   * - top.*
     - Whole receiver through its ports (see Top-level testbench below)
   * - formal.*
     - The SVA versions of the formal properties on random stimulus
   * - model.test
     - The reference model alone on noise-free bursts against the transmitted bits
   * - model.agc
     - The reference model's front end and detector alone on 252 bursts 15 to 45 dB above a settled gain, with the register reset values but HYSTERESIS 0: the settling flag must clear and the burst be detected within the front-end chapter's bounds, and every burst must complete. With HYSTERESIS at its reset value of 2 (the runs ending in ``_hysteresis``) the flag must also not be set again before the detection. The run ``deadband_edge`` holds a constant level 3.25 dB below the target and moves it to 3.75 dB below three blocks at a time, where the gain must step with HYSTERESIS 0 and not with 2, and then to 6.5 dB below, where it must step with both

Top-level testbench
-------------------

The top-level testbench in ``dv/tb`` drives the sample ports through an RF and ADC model (gain index at 1 dB a step, 12-bit clipping), programs the block only through the names of ``sw/ok_ofdm_rx_regs.h``, and takes the stream with a sink that can stall it at random, in long runs or without end. The same samples and register writes go to the reference model, and every stream beat, every equalized subcarrier and the status registers are compared with it. Bursts are generated on fixed seeds with an exponential four-tap channel (never longer than the guard plus one sample), AWGN, and carrier and sampling-clock offsets. The generator can also turn the channel slowly towards a second draw over a burst, step the carrier at a given sample, and insert ±1 sync words after every K-th data symbol, one of them moved early or late or sent as silence if asked. Each test folder under ``dv/top`` builds one simulator and runs the lines of its ``runs`` file, and each run prints its measured figures on lines starting with ``MEASURE``.

In the range runs (``+test=range``) the mode of every burst is drawn on the run's seed from the lists given on the command line: FFT size, guard as a fraction of N, repeat length, antennas and constellation, in turn (``+cycle``), at random, or with every ordered pair of sizes following once (``+pairs``). Each mode is staged on the free bank and committed while the burst before it is in flight, so the change applies at the burst boundary. Every burst must leave complete, in order and in its own mode, with at most 10% of its hard decisions wrong, a bound that catches only a wrong map or order because the model decides every value. After every burst whose last symbol leaves before the next burst starts, the counters (OVERRUN_COUNT included), frequency words, first path, SNR, noise variance, last-burst and abort records, bank states, IRQ_STATUS and IRQ_MASKED are read and compared with the model, GAIN with the gain ports, and FIRST_PATH with the generated position. The peak, loop, slip and sync status registers (PEAK_INDEX to SYNC_MISSED_COUNT) are compared only in the runs given ``+status_all`` (top.range/n64 and n2048, top.resets/irq_sources). They were kept to those runs while the peak registers read zero, and the other runs have not been widened since the framer started to load them.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Runs
   * - top.single_burst
     - Every constellation, carrier offsets up to the coarse estimator's wrap, 50 ppm sampling-clock offset, one antenna, gain status. The 16-QAM run with the clock offset (qam16_sco) is held to the float model on the same samples within 0.5 dB of EVM, because with a back-off of 0 its first burst's first path lies one tap late and the next symbol leaks into every window, in the float model too (-18.3 dB). Its bit error rate is then bounded at 0.1, which catches only a wrong map or order
   * - top.range
     - N = 64 to 2,048, each with G = 0, N/8 and N/4, D = 16, 64 and 512 where D + G < N, BPSK to 256-QAM changed from burst to burst, LTS with every bin used at N = 64 and 2,048, one and two antennas mixed. Carrier offsets at 0.97 and 1.03 of the coarse limit N / (2D), both signs, at 64 points with D = 16 and 32 and at 2,048 points with D = 16, 64 and 512: COARSE_CFO must read the offset inside the limit, and outside it the alias one full range N / D away, within 5% of the limit. An aliased word can put the first path more than a thousand samples late and the plan end E after the burst, so each burst's status is compared with the model once it must have closed, 2(N + G) + 400 samples after the later of its last sample and E (computed from the model's FIRST_PATH), and the gaps and the tail leave room for that. An early path 3 samples before a stronger one, with 0.65 and 0.35 of its power against a first-path ratio of 0.5, and 40 samples before at 2,048 points: FIRST_PATH must land exactly on the early path when it reaches the ratio and on the strong one otherwise.
   * - top.range_mix
     - Random mode mixes on three seeds with random backpressure, 1.25 MSps (one valid every 64 to 88 cycles) and 20 MSps with irregular spacing (4 to 6 cycles), a new burst zero to four samples after the last at one size and at two sizes, a commit staged while a 2,048-point burst is in flight, ADC clipping while the AGC loop settles, with the register reset values and with other loop settings (agc_*), every kind of APB transfer that the map refuses with bursts in flight (apb_refusals), and smoothing at 64, 512 and 2,048 points with a back-off of 8 (smoothing)
   * - top.range_extended
     - Every ordered pair of FFT sizes (37 bursts) with and without backpressure, 2,048 points at 1.25 MSps, 60 bursts of random modes (``make test-extended``). A range run raises its watchdog to its own length, every sample at the widest spacing plus the first staging and the drain and an eighth more, since two 2,048-point bursts at 1.25 MSps take about 3.2 million cycles
   * - top.back_to_back, top.backpressure, top.overrun
     - Bursts with short gaps and in the tail of the last, random and long stream stalls, ring overrun aborts under a held stream
   * - top.resets
     - ``rst_n`` and SOFT_RESET each alone with a burst in flight and a stream beat stalled, ``rst_n`` during the access phase of an APB write (``pready`` must stay low and the write must not land), an APB access and a sample strobe in the first cycle after each reset. Every interrupt source raised alone by its own event (input error, refused commit, applied commit, rejected detection, completed burst, and an overrun, which raises OVERRUN and BURST_ABORTED), with IRQ_ENABLE off, alone and masked, the ``irq`` pin and IRQ_MASKED, and write-one-to-clear of the other bits and of its own, then counters unchanged by reads and cleared by COUNTER_CLEAR (run irq_sources). SYNC_MISSED is raised in top.sync instead.
   * - top.mode_change
     - A commit during a burst, applied to the next burst only, with the bank rules for locked banks
   * - top.input_errors
     - Lone and early strobes, counted and flagged
   * - top.loops, top.loops_full
     - Sampling-clock offsets of +50 and -50 ppm and a carrier step of +-2% of a subcarrier spacing right after the long training, with both pilot loops at kp = 3 and ki = 8 and with both loops off, 256-QAM at 30 dB (below)
   * - top.pre_echo
     - An early path 3 samples (N = 64) or 40 samples (N = 2,048) before a stronger one, with 0.65 and 0.35 of its power, and one beyond the first-path span. FIRST_PATH must land where the first-path rule puts it on a float64 correlation of the received samples with the sign reference, and the EVM must stay within 0.5 dB of the float model
   * - top.index_wrap
     - The sample index deposited after ``rst_n`` a few thousand samples before its wrap, so that the wrap falls in the data symbols or the short training at N = 64 and in LTS copy 1 at N = 2,048, and once with a 200 ppm clock offset and the loops on, so that slips come before and after the wrap (5 slips)
   * - top.sync
     - Sync words (below)
   * - top.sync_random
     - Random sync-word modes drawn on the run's seed within the commit rules and the rate rule (N, G, D, back-off, L, K, R, w, CHANGE, first-path ratio, antennas, constellation, loops, one to four taps), three bursts each, every LLR beat and the status compared with the model, SYNC_LAST word by word, the refresh slots m + J from the framer chapter's rule, and every symbol's latency, plus runs aimed at a dead-zone word followed by a real jump, an overrun with a refresh pending and N = 64 with small G
   * - top.latency, top.evm, top.residual_cfo, top.residual_cfo_full, top.acquisition, top.acquisition_full
     - The targets (below)

The ports give no way to preset the sample index, so top.index_wrap deposits a start value into the front end's next index, the ring's write index and the front-end checker's expected index from a bound testbench module (``dv/tb/ok_tb_index_preset.sv``) in the cycle after ``rst_n`` ends, before the first sample. The reference model is given the same start value (``preset_sample_index``) before the first sample, so every status register, FIRST_PATH and PEAK_INDEX included, every stream beat and every equalized subcarrier is compared with the model as it is.

The loop runs (``+test=loops``) write FREQ_LOOP_EN, TIME_LOOP_EN and LOOP_GAIN after the bank is staged. After every burst they compare the status with the model (``+status_all``), and check BURST_SLIPS against the drift from the start of LTS copy 1 to the end of the last data symbol: the net count must be within 1 + 6r of it, r being the drift per symbol, and all slips of one sign (EARLY for a positive offset, which compresses the signal in time), and none with the timing loop off. LOOP_FREQ must be zero with the frequency loop off and within 5% of the carrier step after 130 symbols or more. For the EVM the same bursts, noise and channels are generated again without the offsets and given to the float model, and the equalized EVM of the run must stay within 0.5 dB of that. A sampling-clock offset of delta moves subcarrier k by k delta spacings within every symbol, which no loop can remove, so (pi k delta)^2 / 3 averaged over the data subcarriers is added to the model's error before the comparison. Runs with the loops off only report their EVM and bit errors.

Sync words
~~~~~~~~~~

The sync runs (``top.sync``) program SYNC, SYNC_QUALITY, AVG_WEIGHT, the chips and SYNC_MATRIX of each bank. The test folder's ``prepare.py`` draws one word of each length (31, 63, 127 and 255 chips, the best-conditioned of 64 draws on a fixed seed) and inverts the word's aperiodic autocorrelation over 32 lags with NumPy in float64. The run scales the inverse by N / (A sqrt(U)), where A is the chip amplitude and 1 / sqrt(U) the time-domain scale of a unit LTS entry over U used bins, so the product gives the CIR in FFT input units for a unit LTS entry, and rounds it to binary16. It also checks that the inverse times the autocorrelation of its own chips is the identity. Chips are sent at twice the data amplitude unless a run says otherwise. Every run compares the stream, the equalized subcarriers and all status registers with the reference model, and checks the sync counters, BURST_SYNC and SYNC_LAST against the words sent, and the refresh jobs seen at the FFT input against the found channel words after each burst's first.

A mode with words needs a back-off or the timing loop (commit rule 16), so every run with a guard of 2 or more reads its windows with a back-off of 2, and the runs with G = 0 turn the timing loop on (kp = 3, ki = 8). The first-path ratio is 128 unless a run says otherwise. A word's expected shift is the move sent, taken as none inside the dead zone (under two samples). Runs marked ``+word_shifts`` read SYNC_LAST from the port and from the model after every word decision and require both sequences to be equal and to match the moves sent. A run with a fractional delay may move its windows once, by a whole sample next to the delay, and never back.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Runs
     - Settings
   * - k1_l255_r1_w0 to k2_l63_r16, k64_no_word_fits, never_l0
     - K = 1, 2, 4, 8 and 64, words off (L = 0) and no word fitting in the burst, L = 31, 63, 127 and 255, R = 1 and 16, w = 0 to 5, one and two antennas, N = 64
   * - n2048_k1_l255_r1_w0, n2048_k2_l127_r1_w3_one_antenna
     - N = 2,048, G = 512, D = 64
   * - word_missed, one_word_missed_r2
     - SYNC_QUALITY above any peak (every word missed and counted, SYNC_MISSED raised, no refresh and no abort), and one word sent as silence with a refresh every other found word
   * - soft_reset_in_correlation, soft_reset_in_product, hard_reset_in_product, abort_in_sync
     - SOFT_RESET 40 and 700 cycles, and ``rst_n`` 700 cycles (the bank is then written again), after a word's correlation job is issued (in the correlation and in the matrix product), and a stream held from the same point for 24,000 cycles. The overrun is decided at the next job start after the release, with a CIR set still waiting in the channel estimator, and aborts the burst. A bound tap (``dv/tb/ok_tb_sync_tap.sv``) reports the job's first and last beats, the last tap, the last CIR change and the refresh job, so the run waits for the job itself and checks where the reset lands. The later bursts must leave whole.
   * - abort_with_sets_held
     - The same overrun at word 3 of a K = 1, L = 31, G = 0 burst. At the overrun, burst 1 must have one CIR set more at the framer than refresh jobs at the FFT input (a set held, as the stalled stream holds its slot) and the next word's taps in the matrix product. The two bursts after it must leave whole.
   * - commit_in_burst, commit_words_on, commit_words_off
     - Bank 1 with another word, period, refresh period, weight and constellation committed during a burst with words, applied from the next burst, and commits that turn words on and off
   * - refuse_ratio_below_floor, refuse_backoff_0
     - A sync mode with FIRST_PATH RATIO one below the floor of rule 15 (79), and one with BACKOFF 0 and the timing loop off, committed during burst 0. CFG_ERROR must hold the one rule and the bank bit, IRQ_STATUS COMMIT_REFUSED, and bank 1 must stay STAGED, all equal to the model. The same mode at the rule's limit (ratio 80, back-off 1) is then committed and used from burst 1 on.
   * - bank_free_in_product
     - Bank 1 staged ahead and committed during a one-word burst on bank 0, whose baseline product still runs when bank 0 becomes FREE, and bank 0 written at once
   * - word_late_k2, word_early_k4, word_late_k1
     - One word 3 samples late, 2 samples early, and 2 samples late at K = 1, each applied by its word. Symbols m + 1 to m + J - 1 after the word, read before the correction, and one cut short, are left out of the bit error bound.
   * - word_early_1_b1, word_early_1_b0_time_loop
     - One word 1 sample early, inside the dead zone, with B = 1 and the loops off, and with B = 0 and the timing loop on. No word may move the windows and no symbol but the one cut short is left out of the bound.
   * - late_1p5_k1_one_tap
     - K = 1, one tap, and everything from word 1 on delayed by 1.5 samples (windowed-sinc interpolation in the burst generator), B = 2, loops off
   * - latency_n64_g0_k1_l31 to latency_n64_g0_k64_l255
     - Latency at N = 64, G = 0, K = 1, 4 and 64, L = 31 and 255, one tap. Symbol 0, the later symbols and symbols m + 2 to m + J of each refreshed word are reported apart, and each must meet the target. The 31-chip runs carry QPSK.
   * - k1_l31_16qam
     - K = 1, L = 31, one tap, 16-QAM at 35 dB, which must decode within the noise bound through the refreshes
   * - cfo_step_k64, cfo_step_k64_one_tap
     - A carrier step of 0.01 subcarrier 40 symbols after the first word, K = 64, frequency loop on. COARSE_CFO + FINE_CFO + LOOP_FREQ at the end must lie within 15% of the step from the offset sent, and no word may move the windows.
   * - evm_n2048_echo100, evm_slow_channel, evm_slow_channel_4taps
     - Equalized EVM with the words used (even bursts) against the same words all missed through SYNC_QUALITY 0xFFFF on the other bank (odd bursts), from the first refreshed symbol or from symbol 30. In evm_n2048_echo100 each odd burst repeats the received samples of the burst before it, noise included, so the pair differs only in the refresh. Two equal paths 100 samples apart at N = 2,048 must give the same EVM within 0.2 dB, and a channel turning over a 60-symbol burst must gain at least 1 dB.
   * - first_paths_static, first_paths_cfo_step_k64
     - The reference model's LTS search and word search run on the ADC samples of the bursts of seeds 600 to 629 (N = 64, G = 16, four taps, 35 dB, K = 2, two bursts of two words) and of cfo_step_k64, at first-path ratios of 16 to 192. Each word is read where the plan puts it from the LTS first path, so the difference of the two first paths is the word's shift. From the floor of rule 15 (ratio 80) on it must stay within the dead zone.

The folder ``top.sync_static`` runs under ``make test-extended``. It repeats the paired comparison of evm_n2048_echo100 with L = 31 and 255, chips at the data level and 6 dB above it, CHANGE = 4 and seeds 518 and 540 to 545, and the first-path measurement over seeds 600 to 999. On this branch the channel estimator ignores the CHANGE field and always applies the threshold of CHANGE = 4 (a sixteenth of the strongest tap).

.. list-table:: Sync-word runs that measure a figure or fail
   :header-rows: 1
   :widths: 28 30 42

   * - Run
     - Result
     - Note
   * - evm_n2048_echo100
     - -14.22 dB with and without refreshes
     - Passes. Both bursts of the pair give the same EVM to 0.01 dB, so the refreshes changed nothing measurable.
   * - top.sync_static, L = 255, chips 6 dB above the data
     - 0.00 dB in six seeds, -0.12 dB (seed 545)
     - Pass
   * - top.sync_static, L = 255, chips at the data level
     - +0.0 to +5.2 dB
     - Fail in six of seven seeds, seed 540 also on bit errors
   * - top.sync_static, L = 31
     - +14.7 to +19.2 dB, bit error rate 0.11 to 0.15
     - Fail. A 31-chip word is shorter than the 100-sample echo.
   * - evm_slow_channel, evm_slow_channel_4taps
     - -11.15 against -5.24 dB (one tap, 1.5 rad over the burst, w = 2), -20.53 against -8.56 dB (four taps, 0.5 rad)
     - Pass
   * - latency runs
     - Symbol 0: 561 to 648 cycles. Later symbols: 441 (K = 1, L = 255), 753 (K = 1, L = 31), 870 to 1,104 (K = 4 and 64). Every worst case is a symbol m + 2 to m + J of a refreshed word.
     - Fail against 512, but for the later symbols of K = 1, L = 255. The refresh is still ordered before data job m + 2, as the rule with J is not built.
   * - k1_l31_16qam
     - Bit error rate 0.0256
     - Fails. The refreshes of a 31-chip word corrupt a one-tap static channel.
   * - cfo_step_k64
     - First word shifts by -1, bit error rate 0.0061 in symbols 129 to 192
     - Fails. The dead zone is not built.
   * - commit_words_on, word_early_1_b1, late_1p5_k1_one_tap
     - A word moves the windows by -1 or +1
     - Fail. The dead zone is not built. No bit errors.
   * - first_paths_static
     - Largest difference 8, 3, 1, 2, 1, 1 and 2 samples at ratios 16, 32, 48, 64, 96, 128 and 192
     - Fails at 64 and 192. Over seeds 600 to 999, ratios 80 to 128 leave two samples in about one burst of 800, and ratios of 144 and above three.
   * - first_paths_cfo_step_k64
     - 3 at ratio 16, 0 at 32 to 64, 1 at 96 and 128, 0 at 192
     - Passes
   * - bank_free_in_product
     - Bank 0 FREE 728 cycles before a 1,032-cycle product from the last tap would end
     - Passes with the time loop on

Targets
~~~~~~~

Each target is measured by the run named, with ``make test`` unless the table says otherwise. Figures are those printed by the last run on this branch.

.. list-table::
   :header-rows: 1
   :widths: 30 18 52

   * - Target
     - Limit
     - Runs
   * - Residual frequency error after the long training, 10 dB SNR, offsets drawn up to 0.95 of the unambiguous limit N / (2D)
     - 1% of the subcarrier spacing RMS
     - top.residual_cfo/n64_10db, n512_10db, n2048_10db (30 bursts each)
   * - Equalized EVM against the float64 model, 30 dB, 256-QAM, G = N/4
     - 0.5 dB
     - top.evm, at every size at back-off 0 and at the default back-off G/2
   * - Latency, last LLR of a symbol after its last sample, no backpressure
     - 8(N + G) cycles
     - top.latency, at every size at G = 0 and G = N/4, data symbol 0 and later symbols reported apart
   * - Detection at 6 dB over four taps, false detections on noise
     - 99% of 400 bursts, two per million samples
     - top.acquisition (40 bursts, 100,000 samples), top.acquisition_full (``make test-extended``)

The figures measured on this tree are below. A run marked as failing stays in the suite.

.. list-table:: Residual frequency error, 10 dB, RMS of COARSE_CFO + FINE_CFO against the generated offset
   :header-rows: 1
   :widths: 28 14 14 44

   * - Run
     - Bursts
     - Result
     - Note
   * - top.residual_cfo/n64_10db (D = 16)
     - 30
     - 0.399%
     - Passes
   * - top.residual_cfo/n512_10db (D = 16)
     - 30
     - 0.186%
     - Target met. The run fails because burst 23 decodes to no sent burst (more than a quarter of its bits wrong). The float model keeps it on the same samples (EVM -4.07 dB against the RTL's +1.90 dB).
   * - top.residual_cfo/n2048_10db (D = 16)
     - 10
     - 0.096%
     - Target met. The run fails because bursts 3, 5 and 8 decode to no sent burst. The float model loses burst 3 as well (+0.62 dB), through a pilot slope of 0.0026 rad per subcarrier with no timing error, and keeps bursts 5 and 8 (-9.26 and -9.69 dB against the RTL's +1.33 and +1.85 dB).
   * - top.residual_cfo/n2048_d64_10db (D = 64)
     - 10
     - 0.081%
     - Passes
   * - top.residual_cfo_full/n2048_10db_30 (D = 16, ``make test-extended``)
     - 30
     - 0.066%
     - Target met. The run fails because bursts 0, 2, 9 and 15 decode to no sent burst, which the float model keeps (-9.53, -10.97, -9.90 and -7.36 dB against -0.97, +4.94, +5.82 and +4.85 dB).
   * - top.residual_cfo_full/n2048_d64_10db_30 (D = 64, ``make test-extended``)
     - 30
     - 0.088%
     - Passes

.. list-table:: Equalized EVM against the float64 model, 30 dB, 256-QAM, G = N/4, RTL minus float in dB
   :header-rows: 1
   :widths: 12 22 22 22 22

   * - N
     - D = 16, back-off 0
     - D = 16, back-off G/2
     - D = 64, back-off 0
     - D = 64, back-off G/2
   * - 64
     - 0.57 (fails)
     - 0.45
     - D + G < N not met
     - D + G < N not met
   * - 128
     - 1.71 (fails)
     - 2.85 (fails)
     - 0.04
     - 0.14
   * - 256
     - 6.54 (fails)
     - 3.43 (fails)
     - 0.55 (fails)
     - 0.02
   * - 512
     - 2.67 (fails)
     - 7.07 (fails)
     - 0.01
     - 0.01
   * - 1,024
     - 24.05 (fails)
     - invalid, the float model also loses a burst (fails)
     - 0.08
     - 0.13
   * - 2,048
     - 32.25 (fails)
     - 18.62 (fails)
     - 0.72 (fails)
     - 0.01

The runs are top.evm/qam256_30db and qam256_30db_backoff8 at 64 points, n<N>_qam256_30db and n<N>_qam256_30db_backoff<G/2> with D = 16, and n<N>_d64_qam256_30db and n<N>_d64_qam256_30db_backoff<G/2> with D = 64. The RTL equals the reference model bit for bit in all of them, so every loss is in the specified arithmetic. With D = 16 the coarse word misses by a growing part of a subcarrier spacing as N grows, and the LTS copies, which are derotated by the coarse word only, then suffer inter-carrier interference: with no pilots the equalized subcarriers of a 2,048-point burst carry a static phase error of 0.27 rad RMS, and with pilots the tracker turns it into a phase ramp across the band. With D = 64 the target is met at back-off G/2 at every size from 128 points and at back-off 0 except at 256 and 2,048 points.

.. list-table:: Pilot loops, 256-QAM, 30 dB, equalized EVM in dB and bit errors, loops on and off on the same bursts
   :header-rows: 1
   :widths: 30 14 12 16 14 14

   * - Run (loops on, loops off)
     - Slips (drift)
     - Float model
     - Bound (with clock-offset interference)
     - Loops on
     - Loops off
   * - top.loops_full/sco_p50_n64, N = 64, B = 4, +50 ppm, 2,000 symbols
     - 8 early (8.01)
     - -30.33
     - -30.32
     - -30.23, 428 of 768,000 bits
     - +1.73, 257,054 bits
   * - top.loops_full/sco_m50_n64, -50 ppm
     - 8 late (8.01)
     - -30.14
     - -30.13
     - -29.97, 643 bits
     - +1.76, 256,327 bits
   * - top.loops_full/sco_p50_n2048, N = 2,048, G = 512, B = 64, +50 ppm, 100 symbols
     - 13 early (13.00)
     - -31.12
     - -25.73
     - -22.49 (fails), 40,047 of 1,228,800 bits
     - +2.14, 175,250 bits
   * - top.loops_full/sco_m50_n2048, -50 ppm
     - 13 late (13.00)
     - -30.53
     - -25.55
     - -21.96 (fails), 44,946 bits
     - +2.27, 187,078 bits
   * - top.loops_full/sco_p50_n2048_d64, as above with D = 64, B = 256
     - 13 early (13.00)
     - -30.13
     - -25.42
     - -22.48 (fails), 45,902 bits
     - not run
   * - top.loops_full/sco_m50_n2048_d64
     - 13 late (13.00)
     - -31.19
     - -25.75
     - -22.96 (fails), 34,758 bits
     - not run
   * - top.loops/residual_p2pct_n64, N = 64, +2% step, 2 bursts of 200 symbols
     - none
     - -26.42
     - -26.42
     - -26.42, 1,429 of 153,600 bits
     - -24.07, 2,700 bits
   * - top.loops/residual_m2pct_n64, -2% step
     - none
     - -28.31
     - -28.31
     - -28.15, 662 bits
     - -25.18, 1,983 bits
   * - top.loops_full/residual_p2pct_n2048, N = 2,048, G = 512, D = 16, B = 64, +2% step, 200 symbols
     - none
     - -27.69
     - -27.69
     - -27.08 (fails), 17,178 of 2,457,600 bits
     - -24.74, 34,571 bits
   * - top.loops_full/residual_none_n2048, the same burst without the step
     - none
     - -27.69
     - -27.69
     - -27.16 (fails), 16,886 bits
     - not run
   * - top.loops_full/residual_p2pct_n2048_d64, D = 64, B = 256, +2% step
     - none
     - -31.22
     - -31.22
     - -30.61 (fails), 1,360 bits
     - -26.50, 14,632 bits
   * - top.loops_full/residual_m2pct_n2048_d64, -2% step
     - none
     - -28.72
     - -28.72
     - -28.52, 9,053 bits
     - not run
   * - top.loops_full/residual_none_n2048_d64, the same burst as the +2% step without it
     - none
     - -31.22
     - -31.22
     - -30.76, 1,134 bits
     - not run

The slip counts equal the model's and the drift from LTS copy 1 to the last data symbol in every run. LOOP_FREQ ends at 0.0199 and 0.0208 spacing after the +2% step and at -0.0198 and -0.0204 after the -2% step at 64 points (two bursts each), and at 0.0199 at 2,048 points. At 64 points the runs with the loops on meet the 0.5 dB target, and with the loops off the sampling-clock runs decode about 33% of their bits wrong, because the windows drift past the back-off. At 2,048 points and 50 ppm the equalized symbols turned by half a turn whenever the window error passed about 1.2 samples, while the tracker took the common phase from the plain pilot sum. Since the common phase comes from banded sums no symbol turns, and the runs give about -22.1 dB against a bound of about -24.9 dB, with -22.0 dB for the same seed with the loops off. The +2% step runs at 2,048 points miss by 0.61 dB at D = 16 and at D = 64 over the whole burst. The same bursts without the step miss by 0.53 and 0.46 dB, and from data symbol 130 on, once the loop has settled, the step runs give -27.15 and -30.81 dB against -27.14 and -30.75 dB without it. The loop removes the step, and the excess over the whole burst comes from its first hundred symbols. The D = 16 run misses even without the step, as the EVM runs at D = 16 do. The short runs in top.loops (600 symbols at 64 points and 20 at 2,048 points, both signs) give the same picture.

.. list-table:: Pre-echo, 256-QAM, 30 dB, FIRST_PATH after the early path and equalized EVM in dB
   :header-rows: 1
   :widths: 40 16 14 14 16

   * - Run
     - FIRST_PATH (rule)
     - Float model
     - RTL
     - COARSE_CFO (spacing)
   * - top.pre_echo/above_ratio_n64, power 0.65, 3 samples early
     - 0 (0)
     - -27.89
     - -27.91
     - below 0.0005
   * - top.pre_echo/below_ratio_n64, power 0.35
     - 0 (0)
     - -30.25
     - -30.24
     - below 0.0005
   * - top.pre_echo/above_ratio_n2048, D = 64, 40 samples early, span 64
     - 0 (0)
     - -27.59
     - -26.34 (fails)
     - -0.0079, -0.0139
   * - top.pre_echo/below_ratio_n2048, D = 64
     - 40 (40)
     - -30.23
     - -29.81
     - -0.0050, -0.0053
   * - top.pre_echo/above_ratio_beyond_span_n2048, span 8
     - 40 (40)
     - -27.36
     - -26.84 (fails)
     - -0.0071, -0.0071
   * - top.pre_echo/above_ratio_n2048_d16, D = 16
     - 40 (40)
     - -27.87
     - -22.82 (fails)
     - -0.0068, +0.0366

The first-path rule works on correlation magnitudes with the 64-sample sign reference, so the sidelobes of the long training can move it away from the path powers. In below_ratio_n64 the rule on a float64 correlation of the received samples takes the early path at 0.35 of the power, as the RTL and the model do, with the closest candidate of the span 0.8% to 2.2% of the peak from the ratio. In above_ratio_n2048_d16 it leaves the early path at 0.65, with the closest candidate 6.4% of the peak from the ratio. The 2,048-point losses follow COARSE_CFO: the long-training copies are derotated by the coarse word only, and a residual of e spacing leaves (pi e)^2 / 3 of inter-carrier interference in them, -37 dB at 0.008 and -32 dB at 0.014, which is the level of the RTL's excess error over the float model on every subcarrier.

.. list-table:: Latency, last LLR after the symbol's last sample, cycles (target 8(N + G))
   :header-rows: 1
   :widths: 16 28 28 28

   * - N
     - G = 0, symbol 0 and later
     - G = N/4, symbol 0 and later
     - Target at G = 0 and G = N/4
   * - 64
     - 745 and 660 (fails)
     - 617 and 475
     - 512 and 640
   * - 128
     - 833 and 709
     - 722 and 713
     - 1,024 and 1,280
   * - 256
     - 1,209 and 1,200
     - 1,207 and 1,198
     - 2,048 and 2,560
   * - 512
     - 2,193 and 2,184
     - 2,197 and 2,188
     - 4,096 and 5,120
   * - 1,024
     - 4,143 and 4,134
     - 4,133 and 4,124
     - 8,192 and 10,240
   * - 2,048
     - 8,058 and 8,049
     - 8,056 and 8,047
     - 16,384 and 20,480

The latency target is met at every size except N = 64, G = 0. The run top.latency/n512_g0 meets it but fails its hard-decision bound (BER 0.0064 on a flat channel at 35 dB, 16-QAM).

.. list-table:: Corner cases at the top level
   :header-rows: 1
   :widths: 34 22 44

   * - Case
     - Run
     - Result
   * - Mode change staged while a 2,048-point burst is in flight
     - top.range_mix/mode_change_2048
     - Passes. The burst keeps N = 2,048 and 16-QAM, the next two take N = 256, one antenna and 256-QAM from bank 1.
   * - New burst 0 to 4 samples after the last, same size and two sizes
     - top.range_mix/tail_same_size, tail_two_sizes
     - Passes, every burst complete and equal to the model
   * - ADC clipping while the AGC settles
     - top.range_mix/agc_sts10_7db to agc_sts10_30db, agc_sts24_reset_values_12db, agc_clip
     - Passes. With the register reset values and a 10-repeat training every burst 7 to 30 dB above the gain's starting point is detected and received, with 98 to 137 clipped samples before each detection and none after it. The 24-repeat runs pass with the reset values and with the long-training settings of agc_clip.
   * - Carrier offset just inside and outside the coarse limit
     - top.range/cfo_wrap_*
     - The coarse word reads the offset inside and the alias outside at every size and D. Outside the limit most bursts whose first path lands late are now rejected by the search window rule, and one at 2,048 points and D = 64 still completes with its plan ending 492 samples after its last sample, before its status is read. Fails at 2,048 points and D = 16 outside the limit, where two bursts that the model rejects are aborted.
   * - Pre-echo stronger or weaker than the first-path ratio
     - top.range/pre_echo_*
     - FIRST_PATH lands on the early path above the ratio and on the strong path below it in every run. The 2,048-point bursts decode at D = 64 and fail at D = 16.
   * - Sample index across its 32-bit wrap
     - none
     - Not run at the top level (see above)

Detection was 100% of 40 bursts (top.acquisition/detect_6db) and of 400 bursts (top.acquisition_full/detect_6db_400) at 6 dB, with no false detection in 100,000 and in 1,000,000 noise samples.

Elaboration check
-----------------

``make elab`` reads the synthesis build twice with Yosys's slang front end. The first pass keeps the hierarchy, so every unit and every interface port of a unit stays a module of its own, and the second flattens the design. Both passes fail on a latch, a combinational loop, an undriven or multiply driven net (``check -assert``). The first pass also fails on a module output or net that slang ties to x because nothing drives it. A modport member that a unit leaves undriven is only found there, because the flat pass drops a net that no other unit reads.

Formal proofs
-------------

The proofs run in SymbiYosys at small sizes and cover what simulation reaches least easily: ordering, ownership of the configuration banks, loss or duplication of data, and progress within a bound. Each proof has a wrapper module under ``dv/formal/<name>`` that instantiates the RTL with every input left free, constrains the inputs only by the rules of the neighboring unit, and holds a small reference model with its assertions. The same model carries each property twice: as an immediate assertion for Yosys (compiled with ``FORMAL`` defined) and as a concurrent SVA property for Verilator. The SVA version is bound into the module in a test folder of the same name, which ``dv/run_tests.py`` runs on the random stimulus of the unit testbench (tests ``formal.fifo``, ``formal.packer``, ``formal.regs`` and ``formal.fft``). Every wrapper starts in reset.

Every proof also has a ``reach`` task, a cover run that shows the checked situations can occur under the assumptions, so no proof passes vacuously.

.. list-table::
   :header-rows: 1
   :widths: 14 50 20 16

   * - Proof
     - Property
     - Engine
     - Depth
   * - fifo
     - ``ok_fifo`` at DEPTH 1 to 5 with a free flush input: ``count`` equals an independent occupancy count that a flush clears, no write when full and no read when empty, ready and valid follow the occupancy, and a word chosen at random at its write (the chosen-element method) is at the head, unchanged, exactly when every word written before it has left. Order, loss and duplication are covered by the last rule.
     - abc pdr
     - unbounded
   * - packer stream
     - ``ok_packer`` output rules: ``m_axis_tvalid`` and the payload hold until ``m_axis_tready``, ``m_axis_tvalid`` is low after a cycle with ``rst_n`` low, ``llrs.ready`` is low in soft reset, and after a soft reset with a symbol half sent exactly one close-out beat (``m_axis_tlast`` set, zero data and keep, the open symbol's ``tuser`` with ABORTED) follows the waiting beat, with at most one idle cycle in between and before any new beat.
     - abc pdr
     - unbounded
   * - packer order
     - A randomly chosen LLR beat leaves as the next stream beat after those accepted before it, with the expected ``tdata``, ``tkeep``, ``tlast`` and ``tuser``. A chosen end marker closes its burst only after all earlier beats have left and before any later one, with its bank, burst id, end kind and symbol count.
     - smtbmc bitwuzla
     - bounded, 15 cycles
   * - packer close
     - ``status.burst_close`` is low while ``datapath_rst_n`` is low, as the packer chapter states.
     - abc pdr
     - unbounded
   * - regs
     - ``ok_regs_state`` with ``ok_regs_commit``: each open-burst count equals an independent count of detections less end markers (a marker on a zero count is ignored), so it never wraps, a bank with bursts open is ACTIVE or DRAINING and never FREE, a DRAINING bank has bursts open, at most one bank is ACTIVE and it is the one that ``active_bank`` names, ``active_valid`` never falls, a bank becomes ACTIVE only from COMMITTED and only after a cycle with the detector idle and no detection or with the soft reset set, and after a soft reset cycle the counts are zero and every bank is ACTIVE or FREE.
     - abc pdr
     - unbounded
   * - fft
     - ``ok_fft`` at N = 64 and 128 with two antennas or one: once a job's first sample is accepted, ``job.ready`` is high in every cycle that ``job.valid`` is high until the job's last sample, with a size change between jobs allowed.
     - abc pdr
     - unbounded

The regs proof assumes that a detection is made only on the ACTIVE bank and that no more than 15 bursts are open on one bank. The first is asserted in simulation by the register file checker. The second is the system bound that the 4-bit count relies on, and it is checked as an assumption in ``formal.regs``. The commit request is refused, as the register file refuses it, while a commit runs or when the target bank is not FREE or STAGED. The packer wrapper ties ``datapath_rst_n`` low in any cycle after a cycle with ``rst_n`` low, as the top level does. The fft wrapper follows the FFT feeder's framing: a job opens with ``first``, carries 2N samples (N with one antenna) of one size with only bubbles between them, and ends with ``last``.

``make formal`` runs ``dv/formal/run.py``, which runs every task of every ``.sby`` file under ``dv/formal`` in ``build/formal`` and prints one line per task and a closing count. A task passes only when sby reports PASS. A failure, an error, an undecided proof or a time-out fails the target.

.. list-table:: Results of ``python3 dv/formal/run.py -j 4`` (1 min 19 s)
   :header-rows: 1
   :widths: 22 18 14 46

   * - Task
     - Mode
     - Result
     - Note
   * - fifo depth1 to depth5
     - prove
     - pass
     -
   * - packer stream
     - prove
     - pass
     -
   * - packer order
     - bmc, 15 cycles
     - pass
     - No failure within 15 cycles of reset
   * - packer close
     - prove
     - fail
     - See below
   * - regs prove
     - prove
     - pass
     -
   * - fft prove
     - prove
     - pass
     -
   * - all reach tasks
     - cover
     - pass
     - Every cover reached

The packer close proof fails at step 6. A marker reaches the head of the buffer and is taken in the last cycle before ``datapath_rst_n`` falls, so ``status.burst_close`` is high in the first cycle of the soft reset. The register file clears the open counts while the soft reset is set, so the count is not corrupted at the top level as long as SOFT_RESET stays set for that cycle, but the RTL and the packer chapter disagree. The property stays in the suite until one of them is changed.

Coverage
--------

``make test COVERAGE=1`` builds every test that contains RTL with Verilator's line, branch and user coverage, and every run keeps its data beside its log in ``build/tests``. ``make coverage`` then merges and checks that data. Data missing for a run, or older than its run's log, fails the target. When the folder holds no coverage data at all, ``make coverage`` first runs the suite with coverage itself, and then also fails on a run that fails outside ``dv/known_issues.txt``. CI calls ``make -k test coverage mutants COVERAGE=1``, so the suite runs once. The model's own tests (``model.test`` and ``model.agc``) contain no RTL and run without coverage.

The coverage builds split generated functions at 1,000 statements (``--output-split-cfuncs``). Without the split, the top level's coverage set-up is one function of about 22,500 statements, which gcc had not finished at -O1 after 18 minutes, while the split build of the same test took 226 s.

Testbenches with their own C++ main never write the coverage data, so a small module bound to ``ok_regs`` writes it from a final block. The data of all runs are merged with ``verilator_coverage`` and counted per unit folder under ``rtl/``. Checkers, bind files and testbenches are not counted. Verilator line points count as lines and its branch points (each arm of an ``if`` or ``case``) as branches. The target is 90% of lines and 90% of branches over the whole RTL. A run that leaves no coverage data fails the target. The points never reached are listed per file in ``build/tests/uncovered.txt``.

Exclusions are read only from ``dv/coverage/exclusions.txt``, one a line, as a path under the repository with an optional line or line range, followed by the reason. A line without a reason fails the target.

Cover points
~~~~~~~~~~~~

The test plan's cover points are checked at the ports of ``ok_ofdm_rx`` by ``ok_cover_top``, which is bound to the top level in every top-level test, and at a few internal events by checkers bound into ``ok_regs``, ``ok_regs_state``, ``ok_fft`` and ``ok_packer``. Every bin and every cover property must be hit by at least one run, or the target fails.

``ok_cover_top`` keeps a copy of each bank's registers from the APB writes that complete without PSLVERR and takes a snapshot of it at every COMMIT of that bank. It learns how a burst ended from the testbench's reads of LAST_BURST, and counts the burst once, at the first read that shows its BURST_ID, in the mode of the last snapshot of the bank that LAST_BURST names. A bank cannot be staged again before its bursts have closed, so the snapshot is the burst's mode as long as LAST_BURST is read before the bank is committed again, as the testbench does after every burst whose status it checks. A completed burst needs SYMBOLS of at least 1. The testbench checks an aborted burst through ABORT_INFO, so an abort is also counted at every read of ABORT_INFO that differs from the value read before. Tests that never read LAST_BURST add no burst points.

.. list-table:: Covergroups of ``ok_cover_top``
   :header-rows: 1
   :widths: 20 26 54

   * - Group
     - Sampled at
     - Bins and crosses
   * - burst_done_modes
     - Every completed burst
     - Size (64 to 2,048) crossed with antennas (one, two), with constellation (BPSK to 256-QAM) and with guard (0, between, N/4). Repeat length (16, between, 512), back-off (0, other), smoothing (off, on), loops (off, frequency only, timing only, both), sync words (off, on)
   * - burst_done_words
     - Every completed burst with sync words
     - Word length (31, between, 255) crossed with K (1, between, 64). R (1, between, 16), w (0 to 5), antennas (one, two) and size (64, 2,048)
   * - burst_ends
     - Every burst, and every change of ABORT_INFO
     - Completed, aborted, rejected
   * - irq_status_read
     - Every IRQ_STATUS read
     - Each of the eight sources read as set
   * - stream_last_symbol
     - The last beat of every burst
     - Each constellation

.. list-table:: Cover properties
   :header-rows: 1
   :widths: 34 66

   * - Cover point
     - Event
   * - detection_rejected, overrun_abort
     - ``status.reject`` and ``status.overrun`` in ``ok_regs``
   * - done_marker_at_packer, abort_marker_at_packer, reject_marker_at_packer
     - An end marker of each kind closes its burst at the packer
   * - commit_refused
     - A COMMIT that fails the mode rules
   * - bank0_drained_to_free, bank1_drained_to_free
     - A DRAINING bank becoming FREE
   * - size_change_drained
     - ``clear`` in ``ok_fft``, the engine cleared after a drain for a new size
   * - soft_reset_mid_symbol, close_out_sent
     - A soft reset with a symbol half sent, and the close-out beat that follows
   * - refused_bank_write, refused_table_write, refused_table_strobes, refused_table_read, refused_commit, refused_unmapped
     - PSLVERR on a bank register write, a table write with all strobes, a table write with other strobes, a table read, a COMMIT, and an address outside the map
   * - commit_in_burst
     - A COMMIT completing while ``gain_freeze`` is high
   * - strobes_out_of_step, strobe_too_close
     - ``ant0_valid`` and ``ant1_valid`` in different cycles, and a strobe less than four cycles after the last
   * - rate_20msps_in_burst, rate_1m25_in_burst
     - A strobe four cycles, and 64 cycles or more, after the last one while ``gain_freeze`` is high
   * - clip_attack_then_detection
     - A sample at either rail, then a lower ``gain_index``, then a detection, with ``gain_freeze`` low until the detection
   * - stream_stalled, stream_stalled_long
     - ``m_axis_tvalid`` high with ``m_axis_tready`` low, for one cycle and for 511 cycles in a row
   * - irq_pin
     - ``irq`` high
   * - hard_reset_in_burst, hard_reset_beat_stalled, hard_reset_apb_access
     - ``rst_n`` falling while ``gain_freeze`` is high, while a stream beat was stalled in the cycle before, and during an APB access phase
   * - apb_after_hard_reset, strobe_after_hard_reset
     - ``psel`` and ``ant0_valid`` in the first cycle after ``rst_n`` rises
   * - soft_reset_in_burst, soft_reset_beat_stalled, close_out_beat
     - A write that sets SOFT_RESET while ``gain_freeze`` is high and while a stream beat is stalled, and a beat with ABORTED accepted
   * - apb_after_soft_reset, strobe_after_soft_reset
     - ``psel`` and ``ant0_valid`` in the first cycle after the write that clears SOFT_RESET

Results
~~~~~~~

The last full run was made with ``make coverage JOBS=3`` on a machine shared with other builds (load 10 to 30), on this branch merged with the front-end changes of this round. It took 3,358 s, of which the three top-level coverage builds took about 1,250 s each in parallel. 334 runs passed, the 29 listed runs failed, and 14 runs failed that are not listed: nine seeds and four aimed runs of top.sync_random, which draw a first-path ratio above the new limit of 144 of commit rule 15 and are refused, and top.evm/n2048_qam256_30db at 0.50 dB (-30.66 dB against -31.16 dB). The target failed on those runs alone. No exclusion is used, and all 169 cover points were hit.

.. list-table:: Line and branch coverage per unit folder
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Lines
     - Branches
   * - cfo_coarse
     - 50 of 50 (100.0%)
     - 75 of 76 (98.7%)
   * - chest
     - 197 of 211 (93.4%)
     - 187 of 198 (94.4%)
   * - common
     - 75 of 82 (91.5%)
     - 166 of 172 (96.5%)
   * - demap
     - 57 of 72 (79.2%)
     - 55 of 56 (98.2%)
   * - detect
     - 54 of 54 (100.0%)
     - 94 of 96 (97.9%)
   * - eq
     - 76 of 81 (93.8%)
     - 81 of 84 (96.4%)
   * - fft
     - 347 of 348 (99.7%)
     - 167 of 168 (99.4%)
   * - framer
     - 483 of 492 (98.2%)
     - 385 of 394 (97.7%)
   * - frontend
     - 83 of 83 (100.0%)
     - 125 of 126 (99.2%)
   * - packer
     - 9 of 9 (100.0%)
     - 20 of 20 (100.0%)
   * - pilot
     - 49 of 49 (100.0%)
     - 106 of 106 (100.0%)
   * - regs
     - 131 of 131 (100.0%)
     - 88 of 88 (100.0%)
   * - timing
     - 76 of 76 (100.0%)
     - 148 of 148 (100.0%)
   * - Total
     - 1,687 of 1,738 (97.1%)
     - 1,697 of 1,732 (98.0%)

An earlier full run, before the APB refusal and smoothing runs and the ABORT_INFO sampling were added, took 2,192 s at a load of about 10 and hit 163 of the 169 points. The six it missed were the completed burst with smoothing, the aborted burst, and the refused COMMIT, table write with all strobes and with fewer, and unmapped address.

The CI line ``make -k test coverage mutants COVERAGE=1`` was not timed on an idle machine, so no CI time is given for it here. Without ``--output-split-cfuncs`` the top-level coverage build did not finish in 18 minutes, and with it the same build took 226 s at a load of about 8.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs, one-line faults drawn once by ``dv/mutants/draw.py`` with ``shuf`` from a fixed random source over the units' RTL, 15 by its control-logic rule and 15 others, each with its old text, new text and the unit test that must catch it. A fault is applied to a copy of the tree, never to the product, by ``dv/mutants/run.py``. A mutant is killed when its test fails through a check, an assertion or the cycle watchdog. A build error or a wall-clock time-out is not a kill. A mutant's runs stop at its first killing run, and a survivor has run every run of its test. ``make mutants`` runs the rows of the units listed in ``dv/mutants/ci_units.txt`` and fails on a survivor that ``dv/mutants/waivers.tsv`` does not explain.

Of the 30 first drawn, 26 were killed on the first run. M09 later left the table when the packer's burst-close register was renamed, and M31 was drawn to replace it. M10 and M31 are killed. M13 survived because the correlator feeder started on its own condition instead of the handshake; the new checker ``ok_framer_feeder_checker`` now kills it. M30 is proved equivalent by eqy (``make mutant-proofs``). M19 and M29 are waived with the reasons given in the waiver file.
