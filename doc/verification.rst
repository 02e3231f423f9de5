Verification
============

The block has one transaction-level reference model, ``dv/model``, written from this manual without reading the RTL. Every LLR beat of every top-level test is compared with it bit for bit. Unit tests check each unit against a model of its own chapter, and the FFT, binary16 operators and CORDIC also against independent double-precision or NumPy arithmetic. Expected values never come from the design. Every test runs under Verilator with assertions on, random initial state (``+verilator+rand+reset+2``) and a cycle watchdog, on fixed seeds.

Simulation tests
----------------

``make test`` runs every folder under ``dv`` that holds a ``sources.f``. A run passes when it exits with zero, prints a line starting with PASS and prints no line starting with FAIL. Runs listed in ``dv/known_issues.txt`` still run and are reported, but do not fail the target as long as they fail by the test's own checks. A listed run that trips an assertion, hits the cycle watchdog, crashes or times out fails the target like any other. ``TESTS`` selects folders by name (``top.sync``) or single runs by folder and run name (``top.sync/latency_n64_g0_k1_l31_long``). Folders holding a file named ``extended`` run under ``make test-extended`` only, and the runner prints the reason. Folders whose ``sources.f`` hold the same text in the same parent folder share one build, every run works in a folder of its own under the build directory, and every top-level folder reads the one source list ``dv/tb/top.f``.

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
     - LS estimate with rotation and smoothing at back-off G/2, noise and SNR, data-job hold, two bursts with the same id after 255 rejections, MRC and Newton reciprocal, the weight factor at a zero noise variance of either sign and after bursts cut short, a second latch at every cycle of the weight factor window that the bench can reach, pilot phase and slope, every LLR decision boundary, stream rules, soft-reset close-out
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

The top-level testbench in ``dv/tb`` drives the sample ports through an RF and ADC model (gain index at 1 dB a step, 12-bit clipping), programs the block only through the names of ``sw/ok_ofdm_rx_regs.h``, and takes the stream with a sink that can stall it at random, in long runs or without end. The same samples and register writes go to the reference model, and every stream beat, every equalized subcarrier and the status registers are compared with it. The model has no cycles, so it cannot know when the back end lets the framer re-arm. The testbench therefore holds the model's input from the sample before each resume index r that the model schedules until ``acq.rearm`` pulses with that index. A bound tap reports the pulse and every live beat of the front end with its index. When the pulse comes after the live beat of r - 1, the testbench gives the model the first sample decided (the first from r on whose decision, 33 cycles after its live beat, comes after the pulse) and the sample from which a bank activated there is in force (the first live beat two cycles or more after the pulse), as the burst detector chapter gives them (``late_rearm``), and then releases the input. A pulse that never names the model's index fails the run after 65,536 held samples. At a plan end the framer counts only the corrections decided before sample E - 1 arrives, which under a held stream can be fewer than the model's. The model therefore lists the burst's corrections, and the testbench works out every index that they allow, E + 16 for the end with no correction plus the corrections of data symbols 0 to d - 1 and of the found words whose results can have been taken by then, and holds the model's input from the sample before the earliest. A pulse with one of these indices resumes the model there (``move_rearm``), and any other index fails the run with both indices. The status registers are compared with the input paused for 8 cycles, because the level of a sample reaches POWER0 and POWER1 7 cycles after its strobe. While the model's input is held they cannot be compared, and the run fails with the held and the named index. The model has no overrun and closes an aborted burst at its plan end, so once a test has seen the abort the wait ends at the block's first pulse after it, which names ``wr_index`` + 16 (framer chapter, End of a burst), and a later index than the model's own is given as above. Every reset restarts the sample index, so pulses and live beats from before it are dropped. Runs that resynchronize the model after an abort pass the input straight through. Bursts are generated on fixed seeds with an exponential four-tap channel (never longer than the guard plus one sample), AWGN, and carrier and sampling-clock offsets. The generator can also turn the channel slowly towards a second draw over a burst, step the carrier at a given sample, and insert ±1 sync words after every K-th data symbol, one of them moved early or late or sent as silence if asked. Each test folder under ``dv/top`` builds one simulator and runs the lines of its ``runs`` file, and each run prints its measured figures on lines starting with ``MEASURE``.

In the range runs (``+test=range``) the mode of every burst is drawn on the run's seed from the lists given on the command line: FFT size, guard as a fraction of N, repeat length, antennas and constellation, in turn (``+cycle``), at random, or with every ordered pair of sizes following once (``+pairs``). Each mode is staged on the free bank and committed while the burst before it is in flight, so the change applies at the burst boundary. Every burst must leave complete, in order and in its own mode, with at most 10% of its hard decisions wrong, a bound that catches only a wrong map or order because the model decides every value. After every burst whose last symbol leaves before the next burst starts, the counters (OVERRUN_COUNT included), frequency words, first path, SNR, noise variance, last-burst and abort records, bank states, IRQ_STATUS and IRQ_MASKED are read and compared with the model, GAIN with the gain ports, and FIRST_PATH with the generated position. The first path must be one that the rule of the fine timing chapter can give on a float64 correlation of the received samples with the sign reference. Each candidate's magnitude is taken with the rounding of M(c), in which every part of C is floored after the derotator's gain of 8 and the shift by 256, so a magnitude can lie up to the sum of 2|y| + 1 over its parts y (Re C / 32 and Im C / 32, in ADC units) from the float value. A candidate whose ratio to the peak can fall on either side of the first-path ratio within these bounds may be taken or passed over, and a peak may be any candidate that can reach the largest magnitude. Every other candidate must fall on its own side of the rule. The peak, loop, slip and sync status registers (PEAK_INDEX to SYNC_MISSED_COUNT) are compared only in the runs given ``+status_all`` (top.range/n64 and n2048, top.resets/irq_sources). They were kept to those runs while the peak registers read zero, and the other runs have not been widened since the framer started to load them.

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
   * - top.rearm, top.rearm_full
     - The first sample decided after a re-arm (below), at 20 MSps and in top.rearm_full at 1.25 MSps (``make test-extended``)
   * - top.back_to_back, top.backpressure, top.overrun
     - Bursts with short gaps and in the tail of the last, random and long stream stalls, ring overrun aborts under a held stream
   * - top.resets
     - ``rst_n`` and SOFT_RESET each alone with a burst in flight and a stream beat stalled, ``rst_n`` during the access phase of an APB write (``pready`` must stay low and the write must not land), an APB access and a sample strobe in the first cycle after each reset. The input then waits while the block is programmed again after ``rst_n``, because the model applies each register write between two samples and the design applies the activation to samples around the write. Every interrupt source raised alone by its own event (input error, refused commit, applied commit, rejected detection, completed burst, and an overrun, which raises OVERRUN and BURST_ABORTED), with IRQ_ENABLE off, alone and masked, the ``irq`` pin and IRQ_MASKED, and write-one-to-clear of the other bits and of its own, then counters unchanged by reads and cleared by COUNTER_CLEAR (run irq_sources). SYNC_MISSED is raised in top.sync instead.
   * - top.short_reset
     - ``rst_n`` low for one cycle (and for two) 200 cycles after the detection of a 64-point burst, an APB read and a strobe in the first cycle after it, then the next burst received complete and equal to the model
   * - top.reset_restart
     - ``rst_n`` for 3 cycles, 2 cycles after a strobe, near the end of a short training (N = 64, G = 0, D = 43), then bank 0 written and committed while the samples go on, with the writes 1 to 4 cycles after a strobe so that the REPEAT write meets a live beat in one phase. Two bursts 1,400 and 2,600 samples after the reset must equal the model in every beat, COARSE_CFO included, and in POWER0 and POWER1 after each burst. The globals runs also write DC_CFG, AGC_CFG (POWER_LOG2 from 4 to 0) and CLIP_CFG in each of the four phases, and the globals_agc runs then start the loop with AGC_CFG at its reset value and AGC_ENABLE set, in two phases. Their loop can raise rejected detections while it settles, so the burst id of C is left to the model there
   * - top.agc_floor
     - Full-scale input on both antennas from GAIN_INIT 10 with GAIN_MIN 0 and 3, and with every AGC field at its reset value but AGC_ENABLE. ``gain_index`` is compared in every cycle with the model's AGC, 6 cycles after each strobe, until the burst that follows the clipping is detected, and must end the clipping at max(GAIN_INIT - CLIP_STEP, GAIN_MIN). The burst must then be received
   * - top.open_count
     - ``m_axis_tready`` low throughout, one burst held on bank 0, then short trainings rejected on bank 1 (24 of them, PEAK_QUALITY 0xFFFF) or on bank 0 until the 16th detection, or the training that would make it, before bank 1 is committed. At every detection BANKx_OPEN must equal the bursts that the testbench saw detected on the bank less the end markers it saw leave, and a bank with a burst open must not be FREE. Bank 0 must refuse a write while its burst waits and be FREE once the stream drains
   * - top.bank_turns
     - Banks 0 and 1 take turns as the ACTIVE bank on noise, D lowered by 2 or 3 at each change (199 to 100 at N = 256, 112 to 108, 38 to 36 at N = 64), then a burst on the last bank, received and equal to the model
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
   * - top.id_wrap, top.id_wrap_full
     - A burst on bank 0, then 255 short trainings (five repeats of D = 16) that bank 1 rejects by its search (PEAK_QUALITY 0xFFFF) or by DET_TIMEOUT, so that the next burst on bank 0 carries burst id 0 again, then a third burst after 6,000 samples of noise. The sync-word runs (K = 1, R = 3, w = 1 and 2, one and two antennas, and bank 1 with the same words) must deliver every burst whole and equal to the model, with DONE_COUNT 3 and no burst left open. In the restage runs bank 0 carries no words and is written again while FREE with smoothing toggled, other SMOOTH_COEF and another back-off, and the second burst comes 17 dB weaker, so it must be estimated with its own settings. A run ends by the test's own cycle bound, 40,000 cycles after the input, when the bursts are not all done. The runs with 254 trainings give the second burst id 255. top.id_wrap holds one sync-word run, one restage run and the 254-training control, and top.id_wrap_full the rest (``make test-extended``)
   * - top.stall_abort
     - The stream held for 27,000 cycles from the data of a three-symbol burst A, so that the ring overruns in burst B, 0 to 300 samples after A, before B's first symbol, and burst C 2,000 samples after B, at K = 1 and 2, and once with the shortest hold that still aborts B (18,625 cycles). A and C must leave whole and equal to the model, B must be counted once in OVERRUN_COUNT and ABORT_COUNT with no symbol in ABORT_INFO, and the model must skip exactly B's beats. A burst C 1,600 samples or less after B can overrun as well, which is why C is placed later
   * - top.window_step
     - The whole channel moved 3 samples early after data symbol 5 at N = 64, G = 16, L = 42, 64-QAM, one antenna, w = 0, CHANGE = 0 and the time loop on, at K = 2 (J = 4, A_3 = 282) and at K = 1 with the stream held for 8,000 cycles after the move and for 10,000 cycles from data symbols 2, 6 and 12, and at K = 2 with the stream held for 10,000 cycles from data symbol 12. Every beat, equalized subcarrier and status register is compared with the model
   * - top.sync_latency_long, top.sync_latency_long_full
     - The latency of every symbol of bursts of 100 to 2,100 data symbols, with and without words (Sync words, below)
   * - top.sync_random
     - Random sync-word modes drawn on the run's seed within the commit rules and the rate rule (N, G, D, back-off, L, K, R, w, CHANGE, first-path ratio, antennas, constellation, loops, one to four taps), three bursts each, every LLR beat and the status compared with the model, SYNC_LAST word by word, the refresh slots m + J from the framer chapter's rule, and every symbol's latency, plus runs aimed at a dead-zone word followed by a real jump, an overrun with a refresh pending and N = 64 with small G
   * - top.sync_pass
     - A two-antenna 2,048-point burst (G = 512, D = 16, six repeats, two BPSK symbols) on bank 0, then a 64-point sync-word burst one sample after it on bank 1, committed during the first burst's long training (16-QAM, R = 2, time loop on, frequency loop off, back-off 0, first-path ratio 127). Bank 0 is committed again once BANK_STATUS reads it FREE, unchanged or with another guard and antenna count, and a third burst in its mode follows at a fixed sample, a given number of samples after the first read that shows bank 0 ACTIVE again (added to the stream at that read), or a given number of samples after the sync-word burst's last sample. The last words of the sync-word burst are then read while the third burst's acquisition pass runs. The runs take K = 1 to 5 (L = 31 and 255 at K = 1), one antenna, and eight draws of K, L and the third burst's place, every mode within the rate rule. The rearm_*, behind_a_* and queue_x_* runs take a K = 1 burst with R = 1, five repeats and 11 to 18 data symbols, with the 2,048-point burst (G = 0) 0 to 100 samples after it or after a second K = 1 burst that waits in the hand-over queue (then four bursts). Every burst must be received in full and equal to the model, with DETECT_COUNT and DONE_COUNT equal to the burst count, no abort, no overrun, and the sync counts and refresh jobs of the framer chapter. The latency of the two later bursts is reported only, since both wait inside the first burst's gap
   * - top.stress, top.stress_full
     - Random burst mixes with staged commits, backpressure, soft resets and aborts (below), on 26 seeds, two of them with a 2,048-point first burst (``+first_log2n=11``), and on 100 seeds with a larger sample budget in top.stress_full (``make test-extended``)
   * - top.latency, top.evm, top.residual_cfo, top.residual_cfo_full, top.acquisition, top.acquisition_full
     - The targets (below)

The ports give no way to preset the sample index, so top.index_wrap deposits a start value into the front end's next index, the ring's write index and the front-end checker's expected index from a bound testbench module (``dv/tb/ok_tb_index_preset.sv``) in the cycle after ``rst_n`` ends, before the first sample. The reference model is given the same start value (``preset_sample_index``) before the first sample, so every status register, FIRST_PATH and PEAK_INDEX included, every stream beat and every equalized subcarrier is compared with the model as it is.

The loop runs (``+test=loops``) write FREQ_LOOP_EN, TIME_LOOP_EN and LOOP_GAIN after the bank is staged. After every burst they compare the status with the model (``+status_all``), and check BURST_SLIPS against the drift from the start of LTS copy 1 to the end of the last data symbol: the net count must be within 1 + 6r of it, r being the drift per symbol, and all slips of one sign (EARLY for a positive offset, which compresses the signal in time), and none with the timing loop off. LOOP_FREQ must be zero with the frequency loop off and within 5% of the carrier step after 130 symbols or more. For the EVM the recorded samples of the same bursts, offsets included, go to the float model, which runs its own frequency and timing loops with the enables and gain shifts of the bank, and the equalized EVM of the run must stay within 0.5 dB of the model's. The float loops are the second-order loops of the pilot tracker chapter in double precision, in turns and samples. The update of symbol m takes effect at symbol m + 2, its frequency step with the phase kept continuous at the window start and its slip as a move of that window and every later one. The float model takes the slope from neighbouring pilots and the common phase from the pilots turned back by that slope. A plain pilot sum cancels once the window drifts by a sample or more at 2,048 points. Runs with the loops off only report their EVM and bit errors.

The gap runs (``+test=gap``, ``top.gap``) send one burst of the size under test and then 64-point bursts with G = 0 and D = 16, staged on the other bank and committed while the first burst is in flight. Every burst must leave complete and equal to the model, DETECT_COUNT and DONE_COUNT must equal the number of bursts sent, and the model must have no beat left that the stream did not carry. A burst is held to its latency target when the last sample of its fine window arrives at or after the end of its gap. The test counts the gap T of the framer chapter from the last sample of the burst before, moved later by that burst's own wait, at four cycles a sample. A burst whose fine window ends W cycles before the end of its gap waits W cycles, and the first burst waits none. The first burst carries no sync words, so T is the larger of 2^a' N' + delta (N' + 64) + 300 and 4N' + 500 cycles, worked out by the test from the two modes. A burst inside its gap has its latency reported only (``+latency_report``). Every run prints the cycle of the last LLR of each burst and the cycles by which the first and last data symbols of each later burst are due. Every run also holds its bursts to the float64 receiver on the same samples (Float64 receiver below).

The at_gap runs place the second burst at the end of its gap after a burst of each size, ceil(T / 4) - (10 D + G + 2N) samples after the first ends (never less than zero). The inside runs start it on the sample after the last sample of the first, inside the gap, and are listed as a known limit. The third runs (``+third_gap``) add a third burst in the second one's mode 4, 200, 300 and 1,000 samples after the second ends, with D = 16 and 64 in the 2,048-point burst. The second burst waits in the hand-over queue for the plan half and is re-armed there at its plan end, so the third burst is detected at every gap. These runs print every pulse against the model's resume indices and detections.

The queue runs repeat that case with a 2,048-point burst of 6 repeats (G = 512 or 256, D = 16 or 64, three data symbols) and second and third bursts of 10 repeats with one or two data symbols, the second 0 to 5 samples after the first and the third 4, 200 and 300 samples after the second. Every re-arm must pulse before the live beat of the sample before its index (``+rearm_on_time``), and the model takes every re-arm at its index (``+model_rearm_on_time``). The two c_at_gap runs place the third burst at the end of its gap (``+third_at_gap``), about 1,785 samples after the second, which waits about 7,530 cycles, and hold it to the target. The chain runs send 10 or 12 bursts of one data symbol 4 samples apart after a 2,048-point burst with D = 64, once with one antenna on the 2,048-point burst. Their bursts have 5 or 6 repeats. With 4 repeats the change of D restarts the sums 12 samples into the short training of the first of them, its coarse estimate keeps no term, and the model rejects it.

The re-arm runs check that the detector resumes at the index r of the framer chapter whatever the sample rate. In the rejection runs (``+test=rearm_reject``) a 2,048-point burst (G = 256) is sent as its short training, a stretch of silence and the first 256 samples of copy 1, with the silence placed so that copy 1 lies halfway between the limit Z and the end of the search window. Its search therefore finds a first path past Z and is rejected, and the detector resumes at r = c0 + N + 111. Once the model has the fall, the test adds a burst of the same mode to the samples still ahead of the input, starting ``+offset`` samples from r. With an offset of -3D the next burst's plateau already passes at r, so its rise count starts at r and its detection lies at r + 15 (runs reject_n2048_d16 and d64). The close runs put the first passing sample of the next plateau one sample before r and one sample after it (``+pass_at``, checked against the model), which gives detections at r + 15 and r + 16. In the timeout runs (``+test=rearm_timeout``) the short training has 25 repeats of D = 16 against a fall timeout of 8D, so the detector times out twice, resumes at T + 17 each time with the plateau still passing, and detects again at T + 32. The third detection falls and its burst completes. The bank runs use the gap test with the second burst on the other bank with another D (64 to 16 and 16 to 64, the second burst at 64 and 256 points) starting on the sample after the last sample of a 2,048-point burst. The new D is in force from E + 16, which restarts the sums there. These runs report the second burst's latency without holding it to the target (``+latency_report``), since it starts inside the gap, which top.gap covers. top.rearm_full repeats all of them at 1.25 MSps (``+period=64``), and adds top.range/pre_echo_below_ratio_n2048 at that rate, whose plateau still passes at the resume index r = fall_index + 64 after a coarse rejection. Every run compares every stream beat, every equalized subcarrier and the status registers with the model.

The stress runs (``+test=stress``) draw five to eight bursts on the run's seed. Each burst has its own FFT size (64 to 2,048 points, weighted 30, 20, 20, 15, 10 and 5 from the smallest, and smaller where the run would pass its sample budget of 32,000 samples, 120,000 in top.stress_full), a guard of 0, N/16, N/8, N/4 or any value up to N/4, a repeat length with D + G < N, one or two antennas, a constellation, pilot loops on or off and a back-off up to G. Two bursts in five carry sync words of 31 to 255 chips, with K, R, w, CHANGE and the first-path ratio drawn within the commit rules. One burst in four keeps the mode and bank of the burst before, and every other one is staged on the free bank once the burst before it is detected. Its commit follows at once when the burst before carries an event, and otherwise at a drawn point up to 200 samples before its own burst, so it falls inside the burst before or in the gap. The gaps are 0 to 4 or 100 to 999 samples of noise, lengthened where a staging or an event needs room, at 27 to 33 dB over one to three taps. For each burst the sink is always ready, ready at a drawn rate of 0.35 to 0.95, or stalled for 200 to 3,000 cycles at a time. Every burst but the last may carry one event: SOFT_RESET held for 1 to 300 cycles, a data read overwritten by the overrun module, or a stream held until the ring overruns. The event falls at a drawn share of the data part, inside a word's correlation job or at a refresh. Every stream beat outside a soft reset and every equalized subcarrier is compared with the model. The model has no overrun, so after an abort the test takes the rest of the aborted burst from the model and checks ABORT_INFO, LAST_BURST, ABORT_COUNT, OVERRUN_COUNT and IRQ_STATUS against the symbols the stream carried. The block re-arms at the abort and can detect again in the rest of the burst, which the model is still receiving, and the model's wait at its own re-arm of the burst ends at the block's pulse. LAST_BURST may then hold the rejection of that detection, and a soft reset in the gap restarts the burst ids of both. The counters are compared by what they added since the last reset or abort, and the other status registers after every burst whose end marker is counted before the next begins. The end marker waits for the results of the burst's words, so it can come well after the last symbol. A burst without an event must leave whole, in order and in its own mode, and one cut by an event must carry no more symbols than were sent. A run fails when no burst leaves whole, or when fewer beats were compared with the model than the whole bursts carried. CLIP_EVENTS may lose up to two samples per soft reset (front end chapter). The watchdog allows every sample at 20 MSps, each staging and 80,000 cycles per event, and half as much again.

Float64 receiver
~~~~~~~~~~~~~~~~

``dv/pymodel/ok_float_rx.py`` is a receiver in NumPy double precision, written from this manual, against which the RTL's losses and errors are bounded. A run that uses it records every accepted ADC sample pair and writes the position, mode and sent points of each burst, and the folder's ``prepare.py`` tells the run where the model is. Each burst is searched in the mode of the bank it was sent on, from 64 samples before its first sample to 2D + ``fall_dwell`` + 256 samples after its short training, so a recording with bursts of both banks is taken burst by burst in the right mode. The model finds the plateau with the programmed threshold and dwells, sums the repeat correlations that are safe by the fall, searches the long training over the framer chapter's search window, with the margin M before the nominal start and a first path past Z rejecting the burst, estimates the channel on both copies derotated by coarse plus fine, and runs the pilot tracker's loops when the run enables them. It has no re-arm, because every burst gets a search of its own. The run hands the model one set of receiver settings (back-off, threshold, dwells, first-path ratio and span, loops) for all its bursts, and no sync-word positions, so a bank with settings of its own or a burst with sync words is not yet followed.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Tests
     - Check against the float model
   * - top.single_burst/qam16_sco, top.evm
     - Equalized EVM of the run within 0.5 dB of the model's
   * - top.loops, top.loops_full, top.pre_echo
     - The same, with the model running its own loops with the bank's enables and gain shifts
   * - top.residual_cfo, top.residual_cfo_full, top.gap
     - Bursts kept. A burst the RTL loses and the model keeps fails the run, and one both lose is counted (MEASURE ``both_lost_bursts``, with ``float_lost_bursts`` and ``rtl_lost_bursts``)

The RTL keeps a burst when it leaves complete and matches its sent bits. The model keeps a burst when fewer than a quarter of the signs of its equalized points are wrong, the testbench's match limit. The signs are every bit of the BPSK and QPSK of top.residual_cfo, and the sign bits of I and Q of the 16-QAM of top.gap, which is enough to tell a burst received (no sign wrong at 35 dB) from one lost (about half wrong). top.gap enables the check with ``+float_kept``, and top.rearm, which shares the gap test, does not run the model.

Without the margin the model's window started 2 samples after copy 1 in both 64-point bursts of top.gap/queue_d16_b3_c200 (G = 0), so the model locked on copy 2 and lost them while the RTL received them. On the recorded samples of every run of top.evm, top.residual_cfo, top.residual_cfo_full, top.loops and top.pre_echo and of top.single_burst/qam16_sco, the model's output is the same with and without the window. The runs of top.loops_full were not repeated with it.

Sync words
~~~~~~~~~~

The sync runs (``top.sync``) program SYNC, SYNC_QUALITY, AVG_WEIGHT, the chips and SYNC_MATRIX of each bank. The test folder's ``prepare.py`` draws one word of each length (31, 63, 127 and 255 chips, the best-conditioned of 64 draws on a fixed seed) and inverts the word's aperiodic autocorrelation over 32 lags with NumPy in float64. The run scales the inverse by N / (A sqrt(U)), where A is the chip amplitude and 1 / sqrt(U) the time-domain scale of a unit LTS entry over U used bins, so the product gives the CIR in FFT input units for a unit LTS entry, and rounds it to binary16. It also checks that the inverse times the autocorrelation of its own chips is the identity. Chips are sent at twice the data amplitude unless a run says otherwise. Every run compares the stream, the equalized subcarriers and all status registers with the reference model, and checks the sync counters, BURST_SYNC and SYNC_LAST against the words sent, and the refresh jobs seen at the FFT input against the found channel words after each burst's first.

A mode with words needs a back-off or the timing loop (commit rule 16), so every run with a guard of 2 or more and the timing loop off reads its windows with a back-off of 2, and the runs with G = 0 or a ``time_loop`` in their name turn the timing loop on (kp = 3, ki = 8) with a back-off of 0. The first-path ratio is 128 unless a run says otherwise. A run that does not name w and CHANGE takes the row of the channel estimator chapter's Settings table for its word length and chip level, so the first 2^w channel words of a burst only warm up. Every sync run also reads AVG_WEIGHT of the untouched bank 1 after ``rst_n`` and requires the row for 255-chip words at the data level, equal to the model. A word's expected shift is the move sent, taken as none inside the dead zone (under two samples). Runs marked ``+word_shifts`` read SYNC_LAST from the port and from the model after every word decision and require both sequences to be equal and, with the timing loop off, to match the moves sent. A moved word may apply its move one sample off, because its reference lag is the median of the nominal lag, its first path and its peak's place, and either may lie one sample from the move. With the loop on, a word applies only what the loop's slips have not already taken, so only the model is compared. A run with a fractional delay may move its windows once, by a whole sample next to the delay, and never back.

Two bound modules give the runs their view inside the block. The tap (``dv/tb/ok_tb_sync_tap.sv``) reports each correlation job's first and last beats, the last tap to the channel estimator, every cycle in which a tap waits for ``sync_taps.ready``, the last CIR change accepted by the framer, the first beat of each refresh job, and the first beat of each data job with its ``index``, which is the window start W. Runs marked ``+windows`` compare W + B of every data job with the first sample of that symbol's useful part as it was sent, the move included. Every window before the moved word must keep the offset of data symbol 0 of its burst. From the word's slot m + J on, every window must lie within one sample of that offset and never further from it than the window before, so a word that leaves two samples of the move, or a slip of the timing loop against the word, fails the run even when it is returned one symbol later. A word that applies its move one sample short, as its first-path rule allows, passes when the loop takes the last sample. Symbols m + 1 to m + J - 1, which are read before the correction, are left out. The overrun module (``dv/tb/ok_tb_ring_poison.sv``, bound into ``ok_frontend``) forces ``rsp_overwritten`` of the ``fft_ring`` or ``corr_ring`` port high for 12 cycles, starting a given number of cycles after the first response of the next request can come, and for the correlator port only on a request of L + 63 samples, which is a sync job. The reference model has no overruns, so a run that poisons a sync read names the word to the model (``poison_sync_word``), which then misses it.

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
   * - abort_word_owed_n64_g0_k1_l31
     - The same hold on another seed, where at the overrun the correlation job of a later word has been issued and its taps have not yet reached the channel estimator (``+expect_owed``). In every abort run the tap also reports the end marker at the FFT input, and the run fails when burst 1's marker comes before the last tap of each of its correlation jobs.
   * - commit_in_burst, commit_words_on, commit_words_off
     - Bank 1 with another word, period, refresh period, weight and constellation committed during a burst with words, applied from the next burst, and commits that turn words on and off
   * - refuse_ratio_below_floor, refuse_backoff_0
     - A sync mode with FIRST_PATH RATIO one below the floor of rule 15 (79), and one with BACKOFF 0 and the timing loop off, committed during burst 0. CFG_ERROR must hold the one rule and the bank bit, IRQ_STATUS COMMIT_REFUSED, and bank 1 must stay STAGED, all equal to the model. The same mode at the rule's limit (ratio 80, back-off 1) is then committed and used from burst 1 on.
   * - bank_free_in_product
     - Bank 1 staged ahead and committed during a one-word burst on bank 0, whose baseline product still runs when bank 0 becomes FREE, and bank 0 written at once
   * - word_late_k2, word_early_k4, word_late_k1
     - One word 3 samples late, 2 samples early, and 2 samples late at K = 1, each applied by its word. Symbols m + 1 to m + J - 1 after the word, read before the correction, and one cut short, are left out of the bit error bound.
   * - stall_lag_fall_24_n64_g0_k1_l31, stall_early_12_n64_g0_k1_l31
     - The channel estimator holding ``sync_taps`` after a channel word (R = 2) while the next word's reference lag falls against it, at N = 64, G = 0, K = 1, L = 31, with the timing loop on. In the first run word 10 arrives 24 samples late and word 11 on time again (``+return_word``, the symbol before it cut short), and word 10's shift is never applied because its slot lies past the last data symbol, so the reference lag falls from 40 to 16 between words whose jobs keep their places. In the second run words 1 to 4 arrive 12 samples early, and word 5's job comes 48 cycles early once the shift is applied. The tap reports every cycle in which a tap is offered and held (``+expect_stall``), and the run fails unless word 11 (word 5) is held longer than every other word in both bursts (``+stall_word``). Since the channel estimator takes the next word's taps during the word phase, no tap of either run is held and both fail that check, and they are listed. Every LLR and equalized subcarrier equals the model, and every symbol meets 512 cycles.
   * - word_early_1_b1, word_early_1_b0_time_loop
     - One word 1 sample early, inside the dead zone, with B = 1 and the loops off, and with B = 0 and the timing loop on. No word may move the windows and no symbol but the one cut short is left out of the bound.
   * - move_late_1_k1_l255 to move_early_3_k64_l255_time_loop
     - The rest of the burst moved at one word by 1, 2 and 3 samples, late (silence inserted) and early (the symbol before the word cut short), each with the timing loop off (B = 2) and on (B = 0), over K = 1, 8 and 64, L = 31, 127 and 255 and one and two antennas. A move of 2 or 3 must be applied by its word at slot m + J, and every move must leave the later symbols within the bit error bound, so a one-sample move must be followed by the tracked set of the refreshes. Symbols m + 1 to m + J - 1 and the one cut short are left out of the bound.
   * - move_late_2_k2_l255_time_loop_windows to move_late_4_n256_k1_l255_time_loop_windows, and ``+windows`` on the time-loop moves of 2 and 3 samples
     - Real moves of 2 samples (4 at N = 256) with the timing loop on and B = 0, over K = 1, 2 and 8, L = 31, 127 and 255, one and two antennas, one and four taps, at N = 64, 128 (G = 24, where J = 3 lets the loop see two moved symbols before the slot) and 256, each with the window check above
   * - static_residual_k2_l255_turn0p5
     - A static four-tap channel received twice as in the static runs below, K = 2, L = 255, chips at the data level, frequency loop off, with a carrier offset that starts at the end of the long training and turns the words by half a turn over the 120-symbol burst. Within 0.5 dB of the long training alone, and no tap change sent.
   * - rising_path_k2_l255
     - A second path 5 samples after the first, growing linearly from 0.05 of it to equal strength over a 60-symbol burst at N = 64, K = 2, L = 255, received twice as in evm_n2048_echo100. From symbol 30 the EVM with refreshes must beat the long training alone by 1 dB.
   * - static_l31_chips_6db, static_l255_chips_6db (and in ``top.sync_full`` static_l31_chips_0db, static_l127_chips_0db, static_l127_chips_6db_one_antenna, static_l255_chips_0db_k2)
     - A static four-tap channel at N = 64, G = 16, 30 dB and 256-QAM, received twice (with its words, then with every word missed), at L = 31, 127 and 255 with chips at the data level and 6 dB above, K = 1 (K = 2 for one run), one antenna in one run, each with 50 or more channel words after the warm-up. From the first symbol after the first refresh that follows the warm-up, the EVM with refreshes may exceed the long training alone by at most 0.5 dB, and the reference model, which the design equals beat for beat, must have sent no tap change (a single change of 2^-c of the strongest tap would stay in the store for the rest of the burst).
   * - poison_sync_start_k1_l255, poison_sync_middle_k8_l127, poison_sync_end_k1_l31_one_antenna, poison_sync_k64_l255
     - One read of a word of burst 1 overwritten at the start of its job, 90 cycles in, at its last response and 150 cycles in. The overwritten response must fall before the job's last beat, the word must count as missed with no shift and no refresh, OVERRUN_COUNT and ABORT_COUNT must stay 0, and every burst must leave whole and equal to the model.
   * - abort_with_sets_held_forced
     - K = 1, L = 31, G = 0 (J = 4). Once the framer holds a CIR set of burst 1 with no refresh job yet and the channel estimator has taken the next word's taps, the next data-job read is overwritten. The overwritten response must come while that state lasts, the burst must be aborted, and the two bursts after it must leave whole.
   * - late_1p5_k1_one_tap
     - K = 1, one tap, and everything from word 1 on delayed by 1.5 samples (windowed-sinc interpolation in the burst generator), B = 2, loops off
   * - latency_n64_g0_k1_l31 to latency_n64_g0_k64_l255
     - Latency at N = 64, G = 0, K = 1, 4 and 64, L = 31 and 255, one tap. Symbol 0, the later symbols and symbols m + 2 to m + J of each refreshed word are reported apart, and each must meet the target. The 31-chip runs carry QPSK.
   * - latency_n64_g0_k1_l31_long
     - The same check at K = 1, L = 31 and R = 1 over one burst of 120 data symbols, where channel words come at the shortest gap, so a channel estimator that takes longer than that gap per word falls further behind with every word and misses the target late in the burst
   * - n64_g8_k1_l31 to n128_g32_k1_l255
     - The same latency check with K = 1, L = 31 and 255 at N = 64 with G = N/8 and N/4 and at N = 128 with G = 0, N/8 and N/4. The folder ``top.sync_latency`` (``make test-extended``) repeats it from N = 256 to 2,048. The 31-chip runs use CHANGE = 1, as the channel estimator chapter gives for words 6 dB above the data.
   * - residual_0p2_n2048_d16
     - N = 2,048, D = 16, G = 512, K = 1, L = 255, R = 1, w = 1, 256-QAM at 30 dB, a pair of bursts that both use the words. The first burst's short training is sent 0.2 spacing off the rest of the burst with the phase continuous at its end, so its coarse word leaves a residual of about 0.2 spacing for the fine estimate. The second repeats the received samples of the first without that offset. Their EVM from the first refreshed symbol on must agree within 0.5 dB.
   * - k1_l31_16qam
     - K = 1, L = 31, one tap, 16-QAM at 35 dB, which must decode within the noise bound through the refreshes
   * - cfo_step_k64, cfo_step_k64_one_tap
     - A carrier step of 0.01 subcarrier 40 symbols after the first word, K = 64, frequency loop on. COARSE_CFO + FINE_CFO + LOOP_FREQ at the end must lie within 15% of the step from the offset sent, and no word may move the windows.
   * - evm_n2048_echo100, evm_slow_channel, evm_slow_channel_4taps
     - Equalized EVM with the words used (even bursts) against the same words all missed through SYNC_QUALITY 0xFFFF on the other bank (odd bursts), from the first refreshed symbol or from symbol 30. In evm_n2048_echo100 each odd burst repeats the received samples of the burst before it, noise included, so the pair differs only in the refresh. Two equal paths 100 samples apart at N = 2,048 must give the same EVM within 0.2 dB, and a channel turning over a 60-symbol burst must gain at least 1 dB.
   * - first_paths_static, first_paths_cfo_step_k64
     - The reference model's LTS search and word search run on the ADC samples of the bursts of seeds 600 to 629 (N = 64, G = 16, four taps, 35 dB, K = 2, two bursts of two words) and of cfo_step_k64, at first-path ratios of 16 to 192. Each word is read where the plan puts it from the LTS first path and measured against the search's distance from first path to peak. The run reports how far the two first paths lie apart and how many words move the windows. From the floor of rule 15 (ratio 80) on no word of these static channels may shift the windows.

The sync-word matrix crosses K = 1, 8 and 64, L = 31, 127 and 255, R = 1 and 16, w = 0 and 5 and one and two antennas, and adds words off (L = 0), at N = 64 in ``top.sync`` and at N = 2,048 in ``top.sync_full``. Every cell has a run that compares every stream beat, equalized subcarrier and status register with the model. A cell that an earlier run already covers keeps that run (k1_l255_r1_w0, k8_l127_r1_w5, k1_l255_r16_w5, never_l0, poison_sync_end_k1_l31_one_antenna and the latency runs at K = 1 or 64, L = 31 and w = 5, n2048_k1_l255_r1_w0, ``top.sync_full/move_late_2_n2048_k1_l31_one_antenna``, ``top.sync_latency`` n2048_g0_k1_l31 and the w = 0 pairs of ``top.sync_static``). Every other cell has a run named after it: k<K>_l<L>_r<R>_w<w>, with _one_antenna for one antenna and n2048\_ in front at N = 2,048, and never and never_one_antenna. These runs use G = 16 (G = 512 and D = 64 at N = 2,048), B = 2, four taps and QPSK at 35 dB, and read SYNC_LAST after every word (``+word_shifts``). Each burst holds as many words as a short run allows. At N = 64 and K = 1 it reaches the first refresh after the warm-up (38 data symbols, R = 1) or word 17 (22 data symbols, R = 16), at K = 8 three words and at K = 64 two words. Runs of up to 25 data symbols send two bursts and longer ones one. At N = 2,048 a run sends one burst, which reaches word 17 at K = 1 and R = 16, two words at K = 8 and one word at K = 64. No cell with R = 16 and w = 5 reaches a refresh, because that takes 513 words.

Given ``+model_evm``, a paired run measures the EVM on the reference model's equalized symbols instead of the design's, which measures a rule of the specification before the design has it.

The folders ``top.sync_static`` and ``top.sync_full`` run under ``make test-extended``. ``top.sync_static`` repeats the paired comparison of evm_n2048_echo100 with L = 31 and 255, chips at the data level and 6 dB above it, w = 0, CHANGE = 4 and seeds 518 and 540 to 545, the same pairs at the recommended settings for L = 31, 127 and 255 (runs rec_*, seed 518, with 50 or more channel words after the warm-up, at most 0.5 dB worse with refreshes and no tap change sent), and the first-path measurement over seeds 600 to 999. ``top.sync_full`` moves the rest of a burst by 1, 2 and 3 samples at N = 2,048 as the move runs do at 64 points, grows a second path 20 samples after the first at N = 2,048 (rising_path_n2048_k1_l255, EVM from symbol 12 at least 0.5 dB better with refreshes), and holds the four longest static runs at 64 points. It also runs the six slip_back_* moves with the timing loop on and the window check over bursts of up to 135 symbols.

``top.sync_residual`` (also under ``make test-extended``) repeats the static pairs with a residual carrier, an offset that starts at the end of the long training, so the fine estimate cannot see it. It turns the words by a quarter or half a turn over the burst (``+residual``), or it is 1% of the subcarrier spacing (``+residual_spacing``). The runs cover K = 2 and 8 (and 64 at 1%), L = 127 and 255, chips at the data level and 6 dB above, one and two antennas, and N = 64 and 2,048, with the frequency loop off and, in the runs named ``_loop``, on at kp = 3 and ki = 8. The N = 64 pairs carry 50 or more channel words after the warm-up. Each must end within 0.5 dB of the long training alone with no tap change sent. The folder also grows a second path from 0.05 of the first to equal strength under a residual carrier (rising_path_*). Refreshes must beat the long training alone by 1 dB at N = 64 and by 0.5 dB at N = 2,048. In the K = 16 runs at 1% of the spacing the path starts to rise only after the warm-up (``+rise_start``), so that the refreshes, not the warm-up, follow it.

``top.sync_static_residual`` receives one burst twice from the same samples, once with its words and once with every word missed. The burst carries 16-QAM at 35 dB on one antenna over a static channel of a main path and three weaker ones of random phase, at most 0.25, 0.17 and 0.13 of it. It has a carrier of 0.128 subcarrier and, from the first sample of data symbol 0 on, a further offset of a fraction of the subcarrier spacing that the long training cannot see. The runs use N = 64, G = 16, K = 1, R = 1, chips 6 dB above the data, the recommended w and c and the timing loop on. They take L = 234 at +0.8% of the spacing, L = 255 at -0.4% and L = 100 at +0.4%, each with the frequency loop off and on (``_freq_loop``). Every LLR beat must equal the model, the model must send no tap change, and the EVM from the first refresh on must lie within 0.5 dB of the long training alone. The burst with refreshes may have no more bit errors than the one without. ``top.sync_static_residual_full`` (``make test-extended``) runs the same check at every row of the Settings table with residuals from -1% to +1% of the spacing, two antennas in one run, the frequency loop on in four runs and the three cases above on further seeds.

``top.sync_latency_long`` holds the latency check to bursts of 100 to 150 data symbols, long enough for a delay that grows by a few cycles with every word to reach the target. It covers N = 64 and 128 at G = 0 and N/8 (and G = 1 at N = 64), K = 1 and 2, L = 31, 63, 127 and 255, R = 1 and 2, and one and two antennas, with one tap at 35 dB, the timing loop on, a back-off of 0 and no backpressure. The 31-chip runs carry QPSK and use CHANGE = 1 as in ``top.sync_latency``, except n64_g0_k1_l31_r1, which is top.sync/latency_n64_g0_k1_l31 stretched to one burst of 120 symbols. Four runs turn both loops on under a clock offset of +200 or -200 ppm, three of them without words, and must slip the windows along the offset at least once (``+min_slips``). Two runs take N = 256 (G = 0) and N = 512 (G = 64) with K = 1 and L = 255. Every run needs a latency for every data symbol sent, compares every stream beat with the model and names the first later symbol over the target. Under a clock offset the latency is counted from input sample i / (1 + ppm 10^-6), rounded, for the sent sample i, because the generator resamples each burst from its first sample. ``top.sync_latency_long_full`` (``make test-extended``) runs one burst of 2,100 symbols at N = 64, G = 0, K = 1 and L = 31.

.. list-table:: Sync-word runs that measure a figure or fail
   :header-rows: 1
   :widths: 28 30 42

   * - Run
     - Result
     - Note
   * - evm_n2048_echo100
     - -14.28 dB with and without refreshes
     - Passes. No tap change was sent.
   * - evm_slow_channel, evm_slow_channel_4taps
     - -7.42 against -5.24 dB (one tap, 1.5 rad over the burst, w = 2), -17.11 against -7.98 dB (four taps, 0.5 rad)
     - Pass. The first two channel words only warm up at w = 2.
   * - rising_path_k2_l255
     - -1.43 dB with refreshes against +0.36 dB with the long training alone, from symbol 30
     - Passes by 1.79 dB. The change made during the warm-up of 8 channel words is never sent, so the store stays far from the channel.
   * - static_l31_chips_0db, static_l31_chips_6db
     - 0.00 dB, no change sent
     - Pass
   * - static_l127_chips_0db, static_l127_chips_6db_one_antenna, static_l255_chips_6db, static_l255_chips_0db_k2 (three of them in ``top.sync_full``)
     - 0.00 dB in all four (-28.83, -23.16, -30.16 and -28.46 dB), no tap change sent
     - Pass since every channel word is turned onto the phase of the level sent. Before, they sent 10, 6, 16 and 96 changes, and the K = 2 run lost 22.92 dB to the residual frequency error.
   * - static_residual_k2_l255_turn0p5
     - -31.11 dB with and without refreshes, no tap change sent
     - Passes. The int design without the word phase ended at -7.28 dB on the same samples.
   * - move runs with ``+windows`` at N = 64 and 256
     - From the slot on, every window keeps the first path of data symbol 0 of its burst. Only symbols m + 1 to m + J - 1 are off, by the move.
     - Pass
   * - move_late_2_n128_g24_k1_l31_time_loop_windows
     - Offsets by symbol 1 1 1 -1 -1 1 1 0 1 ... and 0 0 0 -2 -2 0 0 -1 0 ... (slot 5). Symbol 7 is read one sample early in both bursts.
     - Fails. The framer drops the slip after the taken word, but the loop has counted it and sends one slip the other way, which it returns at symbol 8 (pilot tracker chapter, Sync-word corrections).
   * - move runs
     - Every word of a 2- or 3-sample move applies it at its slot, and no 1-sample move moves the windows
     - Pass
   * - poison_sync_*, abort_with_sets_held_forced
     - The overwritten word is missed with no overrun or abort, and the forced data read aborts the burst with a set held and the next word's taps taken
     - Pass
   * - abort_with_sets_held
     - The overrun is seen by cycle 37,388, 129 cycles after the refresh job of the set that the framer held through the hold, with the next word's taps taken and a later word's taps waiting in the fine timing unit
     - Fails its precondition, because no set is held at that moment.
   * - abort_word_owed_n64_g0_k1_l31
     - The overrun is seen by cycle 38,284 with a later word's result owed, and burst 1's end marker enters the FFT after the last tap of every word of the burst
     - Pass
   * - Sync-word matrix at N = 64 (k1_l31_r1_w0 to k64_l255_r16_w5)
     - 31-chip words with w = 0 lose bits from the first refresh on at K = 1 and 8 (six runs, bit error rates 0.0043 to 0.024 for QPSK at 35 dB). Two one-antenna runs lose bits to their channel before or without a refresh (k8_l127_r1_w0_one_antenna 0.0025, k64_l255_r16_w5_one_antenna 0.0093).
     - The eight runs fail the bound of 0.002 and are listed. The other 59 pass, and all equal the model beat for beat.
   * - latency runs
     - Symbol 0: 548 to 635 cycles. Later symbols, refreshed ones included: 428 to 469 cycles.
     - Fail against 512 for symbol 0 only, for the reason of top.latency/g0.
   * - cfo_step_k64, cfo_step_k64_one_tap
     - Carrier followed to 0.01007 and 0.01016 spacing after a step of 0.01
     - Pass
   * - first_paths_static, first_paths_cfo_step_k64, top.sync_static/first_paths_400_seeds
     - No word of a static channel moves the windows at ratios 80 to 144, and every word is found (seeds 600 to 999, 1,600 words per ratio).
     - Pass. At ratios 160 to 192, outside rule 15, 1 to 5 words still move the windows.
   * - bank_free_in_product
     - Bank 0 FREE 728 cycles before a 1,032-cycle product from the last tap would end
     - Passes with the time loop on
   * - top.sync_static_residual, all six runs
     - 0.00 dB with and without the words (-31.67 to -32.59 dB), no tap change and no bit error
     - Pass

The figures above were measured on the sync path with the word phase and the slip drop merged onto int, and the design equaled the reference model beat for beat in every run.

.. list-table:: Sync-word runs of the extended folders
   :header-rows: 1
   :widths: 28 30 42

   * - Run
     - Result
     - Note
   * - top.sync_static rec_l31, rec_l127 and rec_l255, chips at the data level and 6 dB above
     - 0.00 dB in all six, no tap change sent
     - Pass. -14.50, -14.08 and -14.66 dB for both bursts of each pair, measured before the median reference lag and the joint send of the tracked taps. With the word phase the six pairs gave -14.51, -13.93 and -14.64 dB and again no change.
   * - top.sync_static l31_chips_*, l255_chips_0db (w = 0, CHANGE = 4)
     - +15.38 to +18.35 dB (L = 31 at the data level), +13.76 to +16.96 dB (L = 31, 6 dB above) and +3.50 to +7.13 dB (L = 255 at the data level) in all seven seeds
     - Fail. These runs keep w = 0 and CHANGE = 4, against the recommended settings, which send no change on the same pairs.
   * - top.sync_static l255_chips_6db (w = 0, CHANGE = 4)
     - +2.74 dB in seed 518 with 10 changes sent, 0.00 dB and no change in the other six
     - Seed 518 fails, after passing with the mask fixed at word 1.
   * - top.sync_full move runs at N = 2,048
     - Every move of 2 or 3 samples with the time loop off applied at its slot, a 3-sample early move at L = 127 by -2 (one sample off, as its first-path rule allows), no bit error. With the time loop on, the 2-sample early move is applied by no word, and symbols 3, 4 and 5 are read 2, 2 and 1 samples late (offsets 0 0 2 2 2 1, slot 3).
     - move_early_2_n2048_k1_l255_time_loop fails its window check, the others pass. The int design gives the same offsets.
   * - top.sync_full sync-word matrix at N = 2,048 (n2048_k1_l31_r1_w0_one_antenna to n2048_k64_l255_r16_w5, n2048_never, n2048_never_one_antenna)
     - No bit error bound missed, every word found and no shift applied on the static channels, and every refresh job in its slot
     - All 70 pass and equal the model beat for beat, run on this branch with the matrix runs at N = 64 (10 to 92 s each)
   * - top.sync_full/rising_path_n2048_k1_l255
     - -5.00 dB with refreshes against -3.00 dB with the long training alone
     - Passes by 1.99 dB
   * - top.sync_full slip_back_* (time loop on, B = 0 unless named)
     - Moves of +2 (K = 1 and 4, and N = 2,048) and -2 (K = 2) applied by their words with no slip. The -3 move at K = 64 applied by its word. The +3 move at K = 8 applied as +2 by the word, with the windows one sample early for symbols 20 to 25 until one late slip of the loop.
     - Every window check passes. slip_back_late_3_k8_l127 fails its bit error bound at B = 0 (0.0076 for QPSK at 35 dB), and the same burst with no move loses as many bits (0.0081) with no window moved, so the four-tap channel of seed 583 needs a back-off. Its B = 2 twin passes with no bit error.
   * - top.sync_residual static pairs, frequency loop off
     - 0.00 dB and no tap change in all ten: K = 2 and 8, L = 127 and 255, a quarter and half a turn, chips at the data level and 6 dB above, one and two antennas, N = 64 (-22.08 to -31.63 dB) and N = 2,048 (-16.54 to -30.29 dB), and K = 64 at 1% of the spacing (-29.92 dB)
     - Pass
   * - top.sync_residual static pairs, frequency loop on
     - 0.00 dB and no tap change in all five (-21.96 to -30.94 dB)
     - Pass
   * - top.sync_residual/rising_path_k2_l255_turn0p5, _loop
     - -2.05 against +0.41 dB, and -2.19 against +0.27 dB with the loop on, from symbol 30
     - Pass by 2.46 dB
   * - top.sync_residual/rising_path_k16_l255_residual_1pct, _loop
     - A residual of 1% of the spacing at K = 16, the second path rising after the warm-up: -0.90 against -2.30 dB with the frequency loop off, -5.26 against -2.31 dB with it on
     - The run with the loop off fails, 1.40 dB worse than the long training alone, because word 1 lies about a quarter turn off it (channel estimator chapter, Limits). The run with the loop on passes by 2.95 dB.
   * - top.sync_residual/rising_path_n2048_k1_l255_turn0p25
     - -4.00 against -3.00 dB from symbol 12
     - Passes by 1.00 dB, against 1.99 dB with no residual
   * - top.sync_static_residual_full, all 17 runs
     - 0.00 dB with and without the words (-29.73 to -33.21 dB), no tap change and no bit error
     - Pass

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
     - 1% of the subcarrier spacing RMS, and no burst lost that the float64 model keeps on the same samples
     - top.residual_cfo/n64_10db, n512_10db, n2048_10db with D = 16, n512_d64_10db and n2048_d64_10db with D = 64
   * - Equalized EVM against the float64 model, 30 dB, 256-QAM, G = N/4
     - 0.5 dB
     - top.evm, at every size at back-off 0 and at the default back-off G/2
   * - Latency, last LLR of a symbol after its last sample, no backpressure
     - 8(N + G) cycles
     - top.latency, at every size at G = 0, N/8 and N/4, data symbol 0 and later symbols reported apart, the K = 1 runs of top.sync and top.sync_latency with L = 31 and 255, bursts of 100 to 150 symbols in top.sync_latency_long, and top.gap after a burst of each size
   * - Detection at 6 dB over four taps, false detections on noise
     - 99% of 400 bursts, two per million samples
     - top.acquisition (40 bursts, 100,000 samples), top.acquisition_full (``make test-extended``)

The figures measured on this tree are below. A run marked as failing stays in the suite.

.. list-table:: Residual frequency error, 10 dB, RMS of COARSE_CFO + FINE_CFO against the generated offset
   :header-rows: 1
   :widths: 34 10 12 44

   * - Run
     - Bursts
     - Result
     - Note
   * - top.residual_cfo/n64_10db (D = 16)
     - 30
     - 0.399%
     - Passes, no burst lost
   * - top.residual_cfo/n512_10db (D = 16)
     - 30
     - 0.186%
     - Passes, no burst lost (burst 23 was lost while the copies were derotated by the coarse word only)
   * - top.residual_cfo/n512_d64_10db (D = 64)
     - 30
     - 0.175%
     - Passes, no burst lost
   * - top.residual_cfo/n2048_10db (D = 16)
     - 10
     - 0.114%
     - Passes, no burst lost (bursts 3, 5 and 8 were lost before, and the float model lost burst 3 too)
   * - top.residual_cfo/n2048_d64_10db (D = 64)
     - 10
     - 0.119%
     - Passes, no burst lost
   * - top.residual_cfo_full/n2048_10db_30 (D = 16, ``make test-extended``)
     - 30
     - 0.102%
     - Passes, no burst lost (bursts 0, 2, 9 and 15 were lost while the copies were derotated by the coarse word only)
   * - top.residual_cfo_full/n2048_d64_10db_30 (D = 64, ``make test-extended``)
     - 30
     - 0.150%
     - Passes, no burst lost

N = 64 has no D = 64 run, because D + G < N cannot hold there. The figures come from the merge of the design branches, where every run equals the model.
A burst counts as received when it leaves complete and matches its sent bits. Every run holds its bursts to the float64 receiver on the same samples (Float64 receiver above), so a burst the RTL loses and the float model keeps fails the run, and one both lose is only counted.

.. list-table:: Equalized EVM against the float64 model, 30 dB, 256-QAM, G = N/4, RTL minus float in dB
   :header-rows: 1
   :widths: 12 22 22 22 22

   * - N
     - D = 16, back-off 0
     - D = 16, back-off G/2
     - D = 64, back-off 0
     - D = 64, back-off G/2
   * - 64
     - 0.03
     - 0.01
     - D + G < N not met
     - D + G < N not met
   * - 128
     - 0.03
     - 0.02
     - 0.02
     - 0.01
   * - 256
     - 0.02
     - 0.04
     - 0.02
     - 0.02
   * - 512
     - 0.02
     - 0.00
     - 0.04
     - 0.03
   * - 1,024
     - 0.03
     - 0.03
     - 0.03
     - 0.02
   * - 2,048
     - 0.01
     - 0.03
     - 0.04
     - 0.02

The runs are top.evm/qam256_30db and qam256_30db_backoff8 at 64 points, n<N>_qam256_30db and n<N>_qam256_30db_backoff<G/2> with D = 16, and n<N>_d64_qam256_30db and n<N>_d64_qam256_30db_backoff<G/2> with D = 64. The figures were measured on the merge of this branch with the acquisition, pilot, sync-word and front-end design branches, where the RTL equals the reference model bit for bit in every run. Both LTS copies are derotated by the coarse plus fine estimate, as in the float model, so the coarse error at D = 16 no longer reaches the stored estimate. The run in which the plateau test kept passing on the long training, top.evm/n1024_qam256_30db_backoff128 (both coarse words about 0.22 spacing off with no offset on the earlier tree), now gives 0.03 dB, so the fine estimate makes those long-training terms harmless there. The float model now follows the RTL's pilot line fit. Against the float model with the pilot tracker's earlier estimator (neighbour products and band sums), the acquisition RTL alone gave at most 0.12 dB in every run.

.. list-table:: Pilot loops, 256-QAM, 30 dB, equalized EVM in dB and bit errors, loops on and off on the same bursts
   :header-rows: 1
   :widths: 34 14 14 20 18

   * - Run (loops on, loops off)
     - Slips
     - Float model, own loops
     - Loops on
     - Loops off
   * - top.loops_full/sco_p50_n64, N = 64, B = 4, +50 ppm, 2,000 symbols
     - 8 early
     - -30.24
     - -30.21, 424 of 768,000 bits
     - +1.74, 257,004 bits
   * - top.loops_full/sco_m50_n64, -50 ppm
     - 8 late
     - -30.04
     - -30.04, 586 bits
     - +1.79, 257,767 bits
   * - top.loops_full/sco_p50_n2048, N = 2,048, G = 512, B = 64, +50 ppm, 100 symbols
     - 13 early
     - -23.20
     - -23.19, 33,536 of 1,228,800 bits
     - -23.07, 34,114 bits
   * - top.loops_full/sco_m50_n2048, -50 ppm
     - 13 late
     - -23.07
     - -23.04, 35,901 bits
     - -22.80, 37,528 bits
   * - top.loops_full/sco_p50_n2048_d64, as above with D = 64, B = 256
     - 13 early
     - -23.15
     - -23.14, 40,270 bits
     - not run
   * - top.loops_full/sco_m50_n2048_d64
     - 13 late
     - -23.44
     - -23.44, 30,873 bits
     - not run
   * - top.loops/residual_p2pct_n64, N = 64, +2% step, 2 bursts of 200 symbols
     - none
     - -26.46
     - -26.45, 1,430 of 153,600 bits
     - -24.12, 2,621 bits
   * - top.loops/residual_m2pct_n64, -2% step
     - none
     - -28.22
     - -28.21, 651 bits
     - -25.26, 1,903 bits
   * - top.loops_full/residual_p2pct_n2048, N = 2,048, G = 512, D = 16, B = 64, +2% step, 200 symbols
     - none
     - -27.79
     - -27.78, 15,129 of 2,457,600 bits
     - -25.28, 27,468 bits
   * - top.loops_full/residual_none_n2048, the same burst without the step
     - none
     - -27.87
     - -27.87, 14,932 bits
     - not run
   * - top.loops_full/residual_p2pct_n2048_d64, D = 64, B = 256, +2% step
     - none
     - -31.55
     - -31.50, 550 bits
     - -27.07, 9,613 bits
   * - top.loops_full/residual_m2pct_n2048_d64, -2% step
     - none
     - -29.65
     - -29.62, 5,586 bits
     - not run
   * - top.loops_full/residual_none_n2048_d64, the same burst as the +2% step without it
     - none
     - -31.76
     - -31.73, 379 bits
     - not run

The slip counts equal the model's and the drift from LTS copy 1 to the last data symbol in every run, and every run with the loops on meets the 0.5 dB target against the float model running its own loops on the same samples. The error of about -23 dB at 2,048 points and 50 ppm is shared by both receivers, because a clock offset moves subcarrier k by k times the offset within every symbol and no loop removes that. With the loops off the 64-point runs decode about a third of their bits wrong in both receivers, because the windows drift past the back-off, while at 2,048 points the guard of 512 samples absorbs the drift of 13 samples and the pilot line fit follows the slope. The D = 16 runs at 2,048 points, which missed by 0.53 dB while the LTS copies were derotated by the coarse word only, are within 0.01 dB. The figures in the table were measured on the merge of the design branches.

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
     - -27.87
     - below 0.0005
   * - top.pre_echo/below_ratio_n64, power 0.35
     - 0 (0)
     - -30.29
     - -30.25
     - below 0.0005
   * - top.pre_echo/above_ratio_n2048, D = 64, 40 samples early, span 64
     - 0 (0)
     - -27.68
     - -27.67
     - -0.0082, -0.0140
   * - top.pre_echo/below_ratio_n2048, D = 64
     - 40 (40)
     - -30.29
     - -30.26
     - -0.0051, -0.0054
   * - top.pre_echo/above_ratio_beyond_span_n2048, span 8
     - 40 (40)
     - -27.39
     - -27.38
     - -0.0073, -0.0072
   * - top.pre_echo/above_ratio_n2048_d16, D = 16
     - 40 (40)
     - -27.90
     - -27.88
     - -0.0073, +0.0366

The first-path rule works on correlation magnitudes with the 64-sample sign reference, so the sidelobes of the long training can move it away from the path powers. In below_ratio_n64 the rule on a float64 correlation of the received samples takes the early path at 0.35 of the power, as the RTL and the model do, with the closest candidate of the span 0.8% to 2.2% of the peak from the ratio. In above_ratio_n2048_d16 it leaves the early path at 0.65, with the closest candidate 6.4% of the peak from the ratio. FINE_CFO takes out what COARSE_CFO misses, 0.037 spacing in the second burst at D = 16, and with both copies derotated by the sum every 2,048-point run lies within 0.03 dB of the float model. The float model resumes its plateau search 48 samples after the fall of a plateau with no kept term, 16 samples before the design's resume index after a coarse rejection. Its coarse estimate in above_ratio_n2048_d16 keeps two terms that read the early path's long training and lands 0.44 spacing off, within 0.06 of the fine estimate's alias. Resuming at the design's index drops one good term, puts the word 0.61 spacing off and the float EVM at +3.03 dB, which would leave the comparison with nothing to hold the design to, so the float model keeps 48 until its term rule is made robust to a pre-echo. Its first plateau at D = 16 ends early where the strong path begins, 40 samples after the early one.

.. list-table:: Latency, last LLR after the symbol's last sample, cycles, data symbol 0 and later symbols (target 8(N + G))
   :header-rows: 1
   :widths: 10 20 20 20 30

   * - N
     - G = 0
     - G = N/8
     - G = N/4
     - Target at G = 0, N/8 and N/4
   * - 64
     - 487 and 420
     - 456 and 423
     - 432 and 431
     - 512, 576 and 640
   * - 128
     - 727 and 662
     - 670 and 669
     - 667 and 666
     - 1,024, 1,152 and 1,280
   * - 256
     - 1,222 and 1,157
     - 1,155 and 1,154
     - 1,152 and 1,151
     - 2,048, 2,304 and 2,560
   * - 512
     - 2,207 and 2,142
     - 2,143 and 2,142
     - 2,147 and 2,146
     - 4,096, 4,608 and 5,120
   * - 1,024
     - 4,157 and 4,092
     - 4,090 and 4,089
     - 4,079 and 4,078
     - 8,192, 9,216 and 10,240
   * - 2,048
     - 8,009 and 8,008
     - 8,009 and 8,008
     - 8,003 and 8,002
     - 16,384, 18,432 and 20,480

The latency target is met at every size and guard, data symbol 0 included, on the merge of the design branches. At N = 64 and G = 0 data symbol 0 leaves 25 cycles inside the target. The FFT's input register added one cycle to every figure of the table. The figures come from top.latency (n<N>_g<G> and g<G> at 64 points).

.. list-table:: Latency with a sync word after every data symbol (K = 1, R = 1, one tap), data symbol 0 and later symbols, cycles
   :header-rows: 1
   :widths: 10 30 30 30

   * - N
     - G = 0, L = 31 and 255
     - G = N/8, L = 31 and 255
     - G = N/4, L = 31 and 255
   * - 64
     - 494 and 425, 485 and 424
     - 450 and 425, 453 and 424
     - 421 and 425, 421 and 424
   * - 128
     - 730 and 670, 724 and 669
     - 666 and 670, 666 and 669
     - 663 and 670, 666 and 670
   * - 256
     - 1,219 and 1,159, 1,216 and 1,159
     - 1,155 and 1,159, 1,155 and 1,159
     - 1,152 and 1,159, 1,155 and 1,159
   * - 512
     - 2,176 and 2,144, 2,198 and 2,144
     - 2,134 and 2,144, 2,123 and 2,144
     - 2,123 and 2,144, 2,140 and 2,144
   * - 1,024
     - 4,129 and 4,097, 4,157 and 4,097
     - 4,090 and 4,097, 4,076 and 4,097
     - 4,087 and 4,097, 4,093 and 4,097
   * - 2,048
     - 7,989 and 8,010, 8,006 and 8,010
     - 8,006 and 8,010, 8,003 and 8,010
     - 8,006 and 8,010, 8,006 and 8,010

Every run meets 8(N + G), and so do the N = 64, G = 0 runs with K = 4 and 64 (symbol 0 at most 494 cycles) and the random sync runs of top.sync_random. The N = 256 to 2,048 rows come from ``top.sync_latency``. In top.sync/residual_0p2_n2048_d16 the burst whose coarse word leaves 0.2 spacing gives -31.90 dB, the same as the burst without that residual.

.. list-table:: Long bursts (top.sync_latency_long), data symbol 0 and the largest later symbol, cycles
   :header-rows: 1
   :widths: 52 14 20 14

   * - Run
     - Symbol 0
     - Later symbols
     - Target
   * - n64_g0_k1_l31_r1, r1_change1, r2_change1, l63_r1, l127_r1, l255_r2, k2_l31_r1_change1
     - 451 to 455
     - 423 to 424
     - 512
   * - n64_g0_k1_l31_r1_change1_loops_sco_m200, 3 late slips
     - 455
     - 424
     - 512
   * - n64_g0_k1_l31_r1_change1_one_antenna
     - 339
     - 356
     - 512
   * - n64_g1_k1_l31_r1_change1
     - 481
     - 421
     - 520
   * - n64_g8_k1_l31_r1_change1
     - 419
     - 424
     - 576
   * - n64_g8_k2_l63_r2_one_antenna
     - 339
     - 355
     - 576
   * - n64_g0_no_words_loops_sco_p200, early slips over two bursts
     - 453
     - 423
     - 512
   * - n64_g8_no_words_loops_sco_m200_one_antenna, late slips over two bursts
     - 341
     - 357
     - 576
   * - n128_g0_k1_l31_r1_change1, k2_l127_r2
     - 717
     - 685
     - 1,024
   * - n128_g0_no_words_loops_sco_p200, early slips
     - 703
     - 671
     - 1,024
   * - n128_g16_k1_l31_r2_change1_one_antenna
     - 536
     - 553
     - 1,152
   * - n128_g16_k2_l63_r1_loops_sco_p200, early slips
     - 664
     - 689
     - 1,152
   * - n256_g0_k1_l255_r1
     - 1,206
     - 1,174
     - 2,048
   * - n512_g64_k1_l255_r1
     - 2,138
     - 2,159
     - 4,608

Every run passes, and the later symbols stay flat over the whole burst. The 2,100-symbol burst of top.sync_latency_long_full (``make test-extended``) gives 451 cycles for data symbol 0 and 424 for every later symbol, with 2,095 refreshed words. Before the channel estimator took the next word's taps during the word phase, the words' correlation jobs ran 388 cycles apart against 380 cycles between words at N = 64, G = 0, K = 1 and L = 31, so from about data symbol 40 each symbol left about 8 cycles later than the one before (1,060 cycles at symbol 119 of n64_g0_k1_l31_r1), and in the 2,100-symbol burst the reads of four late words fell out of the ring. These figures were measured on the tree of this manual.

.. list-table:: Second burst (N = 64, G = 0) after a burst of each size, data symbol 0 and later symbols, cycles (target 512)
   :header-rows: 1
   :widths: 22 20 26 32

   * - First burst
     - Gap (samples)
     - Latency
     - Result
   * - 64, G = 16
     - 0 (the gap)
     - 453 and 404
     - Passes
   * - 128, G = 32
     - 0 (the gap)
     - 450 and 396
     - Passes
   * - 256, G = 64
     - 93 (the gap)
     - 479 and 413
     - Passes
   * - 512, G = 128
     - 349 (the gap), 0
     - 479 and 413, 1,045 and 916
     - Passes at the gap, listed inside it
   * - 1,024, G = 256
     - 861 (the gap)
     - 483 and 413
     - Passes
   * - 2,048, G = 512
     - 1,885 (the gap), 0
     - 479 and 413, 6,911 and 6,782
     - Passes at the gap, listed inside it

Every second burst arrives complete and equal to the model, and at the gap of the framer chapter it meets the target after a burst of every size. Inside the gap only its latency is over the target, which one shared FFT cannot avoid. The latency figures of this table were measured by the CI run on the tree of this manual.

.. list-table:: Re-arm runs, on the merge with the detector's re-arm index (r is the resume index, E the plan end)
   :header-rows: 1
   :widths: 28 36 18 18

   * - Run
     - Model's first passing sample and detection
     - 20 MSps
     - 1.25 MSps
   * - reject_n2048_d16
     - r - 30, r + 15
     - Passes
     - Passes
   * - reject_n2048_d64
     - r - 104, r + 15
     - Passes
     - Passes
   * - close_before_n2048_d16
     - r - 1, r + 15
     - Passes
     - Passes
   * - close_after_n2048_d16
     - r + 1, r + 16
     - Passes
     - Passes
   * - timeout_n2048_d16
     - Two timeouts, each followed by a detection at r + 15
     - Passes
     - Passes
   * - bank_d64_to_d16_n2048
     - Sums restarted at E + 16, detection at E + 16 + 2D + 15
     - Passes
     - Passes
   * - bank_d16_to_d64_n2048
     - Sums restarted at E + 16, detection at E + 16 + 2D + 15
     - Passes
     - Passes

Every passing run is equal to the model in every stream beat, equalized subcarrier and status register. On the design before the re-arm index every 20 MSps run but close_after_n2048_d16 differed from the model, because the detector resumed at the live sample of the pulse's cycle. top.range/pre_echo_below_ratio_n2048 and top.gap/inside_n2048_d64 now equal the model, and the second is listed only for the latency inside the gap. Before the correlator feeder ended a rejected pass once its reads had drained, the burst after the rejection at 1.25 MSps with D = 64 was detected and estimated but never handed over, so it stayed open and the detector stayed busy, also on the design before the re-arm index. At that rate the rejection came before the pass had read the ring word after its last search sample, and the pass waited for that word.

.. list-table:: Bursts behind a 64-point burst inside the gap of a 2,048-point burst (top.gap, ``make test``)
   :header-rows: 1
   :widths: 28 72

   * - Run
     - Result
   * - third_* and queue_* (third burst 4, 200, 300 and 1,000 samples after the second, D = 16 and 64, G = 256 and 512)
     - The second burst is re-armed at its plan end while it waits in the hand-over queue, 14 samples ahead of its index, and all three bursts are detected and received in full, equal to the model. The third burst's data symbol 0 leaves 1,277 to 5,901 cycles after its last sample, against 512, behind the 2,048-point burst's LLRs (listed). Without the queue the third burst was never detected at 4 and 200 samples (DETECT_COUNT 2).
   * - queue_d16_c_at_gap, queue_d64_c_at_gap
     - The third burst placed where its gap ends, counted from the second burst's last sample moved later by that burst's own wait, meets the target (475 and 477 cycles for data symbol 0).
   * - chain_n2048_sts5_12, chain_n2048_sts6_10, chain_n2048_one_antenna_sts5_12
     - 64-point bursts of 5 and 6 repeats and one data symbol, 4 samples apart behind the 2,048-point burst, 11 and 13 bursts in all, are all detected and received in full, equal to the model. Data symbol 0 of the first takes 7,151 and 7,215 cycles (5,167 with one antenna), each later burst takes 690 to 756 cycles less, and the eighth to eleventh meets the target (listed).
   * - All 30 runs
     - The float64 receiver keeps every burst, the 12 and 10 bursts 4 samples apart in the chain runs included, with no sign wrong, so no burst is lost by the RTL, by the float model or by both. The model adds 0.17 to 0.42 s to a run.

Every top.gap run also holds each burst to 8(N + G) cycles plus its wait w of the framer chapter (Gap between bursts), worked from the gaps and the bursts ahead of it, and every burst of every run is within it. The smallest margin of a waiting burst is 863 cycles (inside_n512).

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
     - The coarse word reads the offset inside and the alias outside at every size and D. Outside the limit most bursts whose first path lands late are now rejected by the search window rule, and one at 2,048 points and D = 64 still completes with its plan ending 492 samples after its last sample, before its status is read. At 2,048 points and D = 16 outside the limit one burst completes and three are rejected, as in the model.
   * - Pre-echo stronger or weaker than the first-path ratio
     - top.range/pre_echo_*
     - FIRST_PATH lands on the early path above the ratio and on the strong path below it in every run, and every burst equals the model at D = 16 and 64, also at 1.25 MSps.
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

The regs proof assumes that a detection is made only on the ACTIVE bank and never while ``active_full`` is high. The first is asserted in simulation by the register file checker. The second is the detector's hold at the bound of open bursts (burst detector chapter, Decision), which the detector checker asserts, and it is checked as an assumption in ``formal.regs``. Without it the proof fails at step 47, when the sixteenth burst wraps a count. The commit request is refused, as the register file refuses it, while a commit runs or when the target bank is not FREE or STAGED. The packer wrapper ties ``datapath_rst_n`` low in any cycle after a cycle with ``rst_n`` low, as the top level does. The fft wrapper follows the FFT feeder's framing: a job opens with ``first``, carries 2N samples (N with one antenna) of one size with only bubbles between them, and ends with ``last``.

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

The test plan's cover points are checked at the ports of ``ok_ofdm_rx`` by ``ok_cover_top``, which is bound to the top level in every top-level test, and at a few internal events by checkers bound into ``ok_regs``, ``ok_regs_state``, ``ok_fft``, ``ok_packer`` and ``ok_framer_handover``. Every bin and every cover property must be hit by at least one run, or the target fails.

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
   * - accepted_behind_queued, rearm_while_queued
     - An accepted burst entering the hand-over queue behind a burst that still waits there, and a burst re-armed at its plan end while it waits in the queue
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

The figures below come from the ``make test COVERAGE=1`` and ``make coverage`` of a ``.ci/run`` on a clean clone of commit b446b64. 661 runs passed, the 34 listed runs failed by their own checks, and no run failed that is not listed. Every one of the 171 cover points was hit, and no line or branch is excluded.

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
     - 261 of 276 (94.6%)
     - 228 of 240 (95.0%)
   * - common
     - 84 of 94 (89.4%)
     - 173 of 178 (97.2%)
   * - demap
     - 59 of 74 (79.7%)
     - 57 of 58 (98.3%)
   * - detect
     - 63 of 63 (100.0%)
     - 110 of 112 (98.2%)
   * - eq
     - 86 of 88 (97.7%)
     - 84 of 86 (97.7%)
   * - fft
     - 363 of 363 (100.0%)
     - 178 of 178 (100.0%)
   * - framer
     - 553 of 563 (98.2%)
     - 493 of 498 (99.0%)
   * - frontend
     - 85 of 85 (100.0%)
     - 128 of 128 (100.0%)
   * - packer
     - 9 of 9 (100.0%)
     - 20 of 20 (100.0%)
   * - pilot
     - 80 of 82 (97.6%)
     - 118 of 118 (100.0%)
   * - regs
     - 136 of 136 (100.0%)
     - 100 of 100 (100.0%)
   * - timing
     - 91 of 92 (98.9%)
     - 165 of 166 (99.4%)
   * - Total
     - 1,920 of 1,975 (97.2%)
     - 1,929 of 1,958 (98.5%)

Without ``--output-split-cfuncs`` the top-level coverage build did not finish in 18 minutes, and with it the same build took 226 s at a load of about 8. The CI time of ``.ci/run`` is given in the README.

Mutants
-------

``dv/mutants/mutants.tsv`` holds deliberate test bugs, 30 one-line faults drawn once by ``dv/mutants/draw.py`` with ``shuf`` from a fixed random source over the units' RTL, 15 by its control-logic rule and 15 others, and one placed by hand (M42, below). Each row gives the old text, the new text and the unit test that must catch it. A fault is applied to a copy of the tree, never to the product, by ``dv/mutants/run.py``. A mutant is killed when its test fails through a check, an assertion or the cycle watchdog. A build error or a wall-clock time-out is not a kill. A mutant's runs stop at its first killing run, and a survivor has run every run of its test. ``make mutants`` runs the rows of the units listed in ``dv/mutants/ci_units.txt`` and fails on a survivor that ``dv/mutants/waivers.tsv`` does not explain.

Of the 30 first drawn, 26 were killed on the first run. M09 left the table when the packer's burst-close register was renamed and M31 was drawn in its place, and M19 left when its framer line was rewritten and M32 was drawn. M16 keeps its row, with its old and new text changed to the plan half's own read of the hand-over record (``handoff_burst.outcome``). M08 left with the framer's acquisition rewrite and M24, M25 and M28 with the pilot tracker's, and M33 to M36 were drawn in their place by the same script. M06, M20, M23, M34 and M36 left with the framer's rework for logic depth, and M37 to M41 were drawn in their place. M13 survived once because the correlator feeder started on its own condition instead of the handshake, and the checker ``ok_framer_feeder_checker`` now kills it. On the tree of this manual 29 mutants are killed, M42 (below) among them. M30 is proved equivalent by eqy and M29 by a SymbiYosys miter under the input rule that accepted pairs are at least 4 cycles apart (``make mutant-proofs``), and both are waived with that reason in ``dv/mutants/waivers.tsv``.

M42 was not drawn. It is placed by hand on the equalizer's latch condition, where it removes the term that holds a latch while the previous weight factor is formed (``!weight_busy``), and its kind ``directed`` keeps it out of both halves of the draw. The window pairs of unit.eq catch it. In each pair a burst without pilots is cut short after 1 to 13 poisoned beats with no marker, and a burst without pilots follows with no input gaps, so its first beat reaches the head 4 to 16 cycles after the first latch, inside the 17 cycles in which the first factor is formed. The tracker stand-in posts for the second burst two cycles after its ``pilot_none`` beat, as early as the tracker does. The testbench fails when a second burst reaches the head 17 or more cycles after the first latch, or when the second burst of any pair goes unchecked.

Without the term the second latch falls in the cycle its beat reaches the head. A latch 12 to 15 cycles after the first gives the second burst's first data bin a factor formed partly or wholly from the first burst's noise variance and LLR_SCALE, so its weight differs from the model's. Latches 4 to 11 and 16 cycles after the first still give the model's weights, because the second burst's settings reach the first factor in time, or the second factor is in place before the first data bin reaches the weight multiplier, or the second start clears the ready state that the first factor would set. With the mutant applied by ``dv/mutants/run.py M42``, unit.eq fails on both seeds with four weight mismatches, one in each pair whose second latch falls 12 to 15 cycles after the first. The same mutant applied to the tree before the window pairs passes both seeds.
