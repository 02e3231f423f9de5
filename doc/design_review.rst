Design review
=============

The plan was reviewed before design work began, by reviewers who had no part in it and who worked concrete cases through it. A second set of cases was later found by reading the plan and the requirements. Each fault that held is listed here with the fix now in the design and the test or run that covers it. A case whose feature is not built yet names the rule that the specification now states and stays on the known-issues list in the README.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 24 8 30 38

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - N = 64, G = 16, D = 16: the LTS search held N samples, so the 64-tap correlation at the start of copy 1 was never formed and every burst was rejected.
     - high
     - The search reads N + 63 samples per antenna over N candidate positions.
     - unit.timing (copy 1 at the window's edges for G from 0 to 512 and D from 16 to 64, at N = 64, 128 and 2,048), top.single_burst, top.acquisition
   * - N = 2,048: a job that passed the start check read overwritten antenna-1 samples, and a long stall mid-job let a corrupt symbol leave as good.
     - high
     - FFT jobs start only with a reorder slot reserved, the start check covers the whole read at the highest rate, every read is checked, and a poisoned job is dropped before the packer and aborts the burst.
     - unit.framer (overrun_start, overrun_mid, faults), unit.fft (poison carried over every beat), unit.eq (poisoned jobs dropped), top.overrun
   * - A detection rejected on bank 0 after bank 1 was committed left bank 0 in use forever, and a committed bank accepted writes.
     - high
     - Five bank states with an open-burst count closed by exactly one end marker per burst, committed banks locked, the soft reset frees every non-active bank.
     - unit.regs (the rejected-detection sequence, writes after COMMIT, soft reset mid-burst), top.mode_change
   * - After a D = 64 burst a bank with D = 16 left stale terms in the detector's sums, so nothing was detected again.
     - high
     - The sums never stop. They are cleared and the decision is masked for 2D samples when the active bank changes D or the antenna count.
     - unit.detect (D switched 16, 64, 16, 32)
   * - A 2,048-point burst closely followed by a 64-point burst put the new job into an engine still holding the old symbol.
     - medium
     - The size is in every job header, and the framer drains the engine before a job of another size.
     - unit.fft (size_change_drained, size_change_undrained), unit.framer (sizes)
   * - A sync-word refresh set the store to about 2.25 H with 30% ripple, because the lag bank gives h convolved with the word's autocorrelation.
     - high
     - The word's 32 correlations times its loaded inverse autocorrelation matrix give the CIR taps.
     - unit.chest (sync), unit.chest.sync, unit.timing (sync cases), unit.framer (sync refresh runs), model.test (sync, sync_tracking). No top-level run carries sync words yet.
   * - N = 64, G = 16, back-off 8: smoothing across the window phase ramp scaled the estimate by 0.647.
     - high
     - The known ramp is removed before the FIR and restored after it.
     - unit.chest (smooth, smooth_full_rate, large, sizes)
   * - N = 64, G = 0, L = 255: correlating the sync word after it arrived delayed the next symbol's last LLR to about 880 cycles against 512.
     - high
     - A second read engine correlates both antennas alongside the FFT feeder. Corrections take effect from the second symbol after the word.
     - unit.framer (sync_k1, sync_k8, sync_k64 with the correlator feeder alongside the FFT feeder). Not measured at the top level: no top-level run carries sync words yet.
   * - N = 64, G = 0: search, re-read and copy FFTs put data symbol 0's last LLR at 520 to 940 cycles against 512.
     - high
     - The search runs just behind the live stream, its magnitudes are buffered for the first-path scan, and the fine CFO is formed during copy 2.
     - top.latency (g0, g16)
   * - Coarse CFO at N = 2,048, D = 32: about 1,000 binary16 additions biased the angle and aliased about 1% of bursts.
     - medium
     - No binary16 accumulator takes more than 64 additions. The coarse estimator samples every D samples.
     - unit.cfo_coarse (the 64-term cap). The residual-CFO target at N = 2,048 is not measured yet.
   * - Sample indices wrap every 215 s at 20 MSps.
     - medium
     - Every position comparison is a wrap-safe signed difference.
     - unit.framer (wrap, loops_wrap), unit.timing (a burst across the wrap), unit.detect (index across the wrap)

Second set of cases
-------------------

.. list-table::
   :header-rows: 1
   :widths: 24 8 30 38

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - N = 2,048, two antennas: the copy-2 job re-read copy 1 for the lag-N product, and by then 512 new samples had overwritten copy 1 of antenna 1.
     - high
     - The correlator feeder forms the lag-N product while copy 2 arrives, so copy 1 is about N samples old. The copy-2 FFT job reads copy 2 alone.
     - unit.framer (large, large_ready at N = 2,048)
   * - An all-zero input after a strong burst gave 0 >= 0 in the metric, a detection and a frozen gain with no fall, so the receiver hung.
     - high
     - A detection needs R0 + R1 at or above DET_MIN_POWER, and a detection with no fall within DET_TIMEOUT samples is rejected and the gain released.
     - unit.detect (3,000 all-zero samples, two fall timeouts)
   * - K = 64: a frequency update between sync words was applied by the correlator over the whole distance since its last job, inverting the new taps.
     - high
     - One NCO anchor per burst (sample index, phase, frequency) is rewritten where each update takes effect, and both engines start from the anchor in force at a job's first sample.
     - unit.framer (loops, loops_wrap, words_loops, sync_loops). The sync correlation is compared at the top level only through the reference model's own test, because no top-level run carries sync words yet.
   * - N = 2,048, G = 512, paths at 0 and 100 samples: a refresh from 32 taps erased the second path from the store.
     - high
     - The averaged taps are kept with the first word as the baseline, and only their change since the last refresh goes through the FFT and is added to the store.
     - unit.chest (sync), unit.chest.sync, unit.framer (sync refresh runs). No top-level run carries sync words yet.
   * - A soft reset while a symbol was half sent dropped tvalid before the handshake and left the symbol without tlast.
     - high
     - The output stage is outside the soft reset. It keeps a stalled beat, closes an open symbol with one ABORTED beat carrying tlast, and goes idle.
     - unit.packer (soft-reset close-out), top.resets (soft)

Later changes
-------------

Changes to a unit's structure, a memory or the job flow are reviewed the same way before their RTL: a reviewer who had no part in the change gets the requirements and the changed plan and reports faults with failing cases.

.. list-table::
   :header-rows: 1
   :widths: 24 8 30 38

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - First-path search in blocks of 32 candidates with one 1,024-bit word per block: at N = 2,048 the buffer needs 16 macros of 64 x 64 bits, 0.81 mm2 against 0.26 mm2 for the scanned buffer.
     - medium
     - Each block is read as four words from one 256 x 248-bit RAM (four 256 x 64 macros), eight reads per search.
     - unit.timing (every first-path case), ``make elab``
   * - The block search gave no cycle count and no register between the macro output and the 32-wide compare.
     - low
     - A fixed 11-cycle search against T = ceil(R P / 256), with s0 and the first block registered and every compare behind the wrapper's output register. The LTS result comes exactly 26 cycles after the last beat, after the registered compares added for the clock.
     - unit.timing (result time checked on every search), checker ``path_time_is_fixed``
   * - A new search job in the cycle after the last beat clears the block maxima before the two reads of the previous search.
     - low
     - No new job starts before the previous result, as the timing chapter already required.
     - checker ``one_job_at_a_time`` in every unit.timing run
   * - N = 256, p = 100, S = 10, R = 128, M(70) = 900, M(96) = 600: one wide read of the first block whose maximum passes picks block 2 for M(70), which lies before the span, and finds nothing.
     - low
     - The block holding the span start is always read and masked, and the block compare covers only the blocks after it up to the peak's block.
     - unit.timing (hit_in_next_block, block_max_before_span, span_inside_block)
   * - LTS copies derotated by the full fine estimate, with the copy-1 job waiting for it: at N = 2,048 copy 1's first sample is more than 4,092 samples old when the estimate is ready, so every burst aborts. At N = 64 data symbol 0 misses the latency target by 153 cycles at G = 16.
     - high
     - Not taken. The EVM miss it was meant to fix stays listed. A variant that derotates the copies with an early estimate from the first chunk of the fine pass has not been reviewed.
     - Measured on a scratch copy with top.evm and a 2,048-point burst. The design is unchanged.
   * - Sync-word matrix stored as 256 x 64 bits and read four elements at a time: the RAM wrapper has no lane write enables, so writing entries 0 to 3 of a row leaves only entry 3.
     - high
     - Lane write enables on the one-port RAM wrapper drive the macros' bit mask, and each bank holds the matrix in one 256 x 64 RAM. The 8,192 x 32 macro has no mask and is never chosen for a lane-written RAM.
     - unit.ram (lane cases), unit.regs (four-entry read port), unit.chest (product time), unit.chest.sync
   * - Sync-word product still running when its draining bank becomes FREE (N = 64, G = 0, K = 1, L = 255).
     - low
     - The end marker waits while a product reads the matrix, and a word whose burst's end marker has passed gets no product.
     - unit.chest.sync (two bursts for it), checker assertions in ``ok_chest_checker``, top.sync/bank_free_in_product
   * - A detector sample in the metric pipeline when the active bank changes: bank 0 switched to bank 1 in mid-plateau, and the detection came at sample 1004 instead of 1007.
     - medium
     - Each sample carries its bank and the active flag, a sample whose bank changed before its decision fails.
     - unit.detect.inflight, unit.detect.bank
   * - Binary16 stages of the detector and the coarse estimator measured 41 to 54 gates deep.
     - medium
     - One pipelined binary16 library with at most 29 gates per stage in generic mapping.
     - unit.fp16, ``dv/unit/fp16/depth.tcl``
   * - An APB access held while ``rst_n`` is low completed, because ``pready`` was high in reset.
     - high
     - ``pready`` and ``pslverr`` are gated by ``rst_n``, and an access held through the reset is served as a new transfer after it.
     - unit.regs (reset_access), top.resets (rst_n_apb_held)
   * - A beat waiting with ``m_axis_tvalid`` high was taken in the first cycle of a hard reset.
     - medium
     - ``tvalid`` is gated by ``rst_n``.
     - unit.packer (reset runs), checker ``tvalid_low_in_reset``
   * - A counter clear met an event in the same cycle, and a counter could wrap.
     - medium
     - The event counts after the clear, and counters saturate.
     - unit.regs (counters), proof regs/status
   * - The front end's ring ports left ``wr_index`` of their own interface undriven, which stopped hierarchical synthesis.
     - high
     - Each port module drives it.
     - ``make synth`` (hierarchical synthesis)
   * - Coarse frequency terms taken after the short training ended, up to the plateau fall: at N = 1,024, D = 16 the word read 0.81 subcarrier with no carrier offset, and EVM at D = 16 missed by 1.7 to 32 dB at N = 128 to 2,048.
     - high
     - The sum keeps term 0 and the terms F + D samples clear of the fall. Pending terms wait in a 64-entry FIFO.
     - unit.cfo_coarse, model.test (coarse_terms), top.evm (every size at D = 16), top.residual_cfo (n2048_10db)
   * - Pending coarse terms outlive their burst after a timeout or re-arm, or a term taken in the fall sample enters the next burst's sum.
     - high
     - The FIFO is emptied at every detection, timeout, re-arm and fall, terms are pushed only while collecting, and no term is taken in the fall sample.
     - unit.cfo_coarse (timeout, re-arm and cut bursts each followed by a burst)
   * - Term 0 held behind the FIFO gives a zero sum when no later term qualifies, and a late detection puts long-training samples into term 0.
     - high
     - Term 0 goes straight into the sum. The contamination after a late detection is not fixed and is listed in the README.
     - unit.cfo_coarse (only term 0, fall at age 1)
   * - A coarse term that becomes safe in the fall sample itself is kept by one reading of the rule and dropped by another.
     - medium
     - The chapter keeps it, and the release comes before the FIFO is emptied in that cycle.
     - unit.cfo_coarse (safe at the fall, one sample short), model.test (coarse_terms)
   * - The plateau test can pass 23 samples past the end of the short training at threshold 0.3, so a term at the F + D boundary still reads long training (0.219 subcarrier at N = 1,024, D = 16).
     - medium
     - Not fixed. A margin of F + 2D traded this burst for another. Listed in the README.
     - top.evm/n1024_qam256_30db_backoff128
   * - Two FFT reorder slots in the tightest sync setting (one data symbol per 31-chip word, a refresh after every word, G = 0): data jobs fell 5,389 and 9,727 cycles behind at N = 512 and 2,048.
     - high
     - Three reorder slots.
     - unit.fft (real_time_512, real_time_2048)
   * - The 27 x 16 twiddle multiply in one stage measured 12.79 ns at the slow corner.
     - medium
     - Split over two stages.
     - unit.fft (bit-exact at every size)
   * - A slip was counted twice by the timing loop while its correction was still two symbols away.
     - high
     - The loop measures drift against the unslipped window by adding back the slips already applied to the symbol.
     - unit.pilot.loop (drift runs)
   * - A burst cut short by a reset left the equalizer waiting for a correction of the old burst.
     - medium
     - A new burst waits for any post owed and ends a symbol left open.
     - unit.eq_chain (reset)
   * - The coarse word never arrives after a fall.
     - medium
     - The framer waits at most 1,024 cycles, then closes the burst with an abort marker.
     - unit.framer (coarse_timeout)
   * - A sync refresh job finds no reorder slot, or a soft reset or abort comes in the middle of a sync job.
     - medium
     - The refresh waits and no symbol is dropped. An abort sends the job to its last beat, and a soft reset clears it whole.
     - unit.framer (sync_refresh_wait, sync_fault, sync_reset)
   * - K = 1: word w + 1 is placed before the shift of word w takes effect, so it measures the same offset again and the windows swing by the shift for the rest of the burst (480 of 960 bits wrong after a 2-sample jump).
     - high
     - A found word sets the correction of data symbol m + 2 to the correction it was placed with plus its measured shift, in place of that symbol's loop slip, and the correction is cleared at every hand-over. Reviewed before its RTL (rows below).
     - unit.framer (sync_k1, sync_k1_offset, sync_k2_offset), top.sync/word_late_k1
   * - Late sync taps include samples of the next data symbol, so one refresh took the model's EVM from -46.8 dB to about -12 dB at L = 255.
     - medium
     - The timing chapter states the limit. Not fixed.
     - model.test (sync, sync_tracking)
   * - The LTS search window starts after copy 1 when the plateau fall comes late, so the search locks on copy 2 and the burst completes with wrong LLRs (seed 208, burst 3, fall 26 samples after the short training).
     - high
     - The search starts a margin M = min(D, floor((N - D - G) / 4)) earlier, and a first path more than floor((G + D + M + N) / 2) after the window start is rejected like a low-quality peak.
     - top.range/antennas, unit.framer (reject, basic)
   * - The SNR came out wrong when the last copy-2 bin was used and its term moved the leading one of the sum (0x3acb read, 0x40da expected).
     - medium
     - The result is captured one stage later inside the unit, and the timing at the unit's boundary is unchanged.
     - unit.chest (edge_bin)
   * - A sync refresh on a static channel made the estimate worse than the long training alone (-8.14 against -15.63 dB, two equal paths at N = 2,048).
     - high
     - The refresh follows only the taps within an eighth of word 1's strongest tap, and a kept tap's change is sent only once it reaches 2^-c of it, with c set by AVG_WEIGHT CHANGE (0 sends every change). The chest chapter gives c from the word length and the chip level.
     - unit.chest.sync (threshold), model.test (sync), top.sync/evm_n2048_echo100 (the same burst with and without its refreshes), top.sync_static (`make test-extended`)
   * - Pending coarse terms flushed by a detection in the same cycle as a push or a release.
     - medium
     - ``ok_fifo`` has a synchronous flush that wins over a push, and a word read in that cycle is still delivered. The coarse unit's own copy of the FIFO is gone.
     - unit.fifo, fifo proofs (depth 1 to 5), unit.cfo_coarse
   * - CORDIC iteration stages of 47, 52 and 75 generic gates (coarse, fine and pilot configurations) against about 25 to 30 at 80 MHz.
     - medium
     - Carry-select adders of 8-bit segments at the same latency, 26, 25 and 27 gates.
     - unit.cordic, ``dv/unit/cordic/depth.tcl``
   * - A forced term 0, or a spurious plateau pass in the fall dwell, let long-training products into the coarse sum, and the pre-echo burst at N = 2,048 left with wrong LLRs and no status.
     - high
     - Each term also needs the plateau test D samples after it (the detector's per-sample result on ``ok_acq_if``), and a burst with no kept term is rejected and counted instead of estimated.
     - unit.cfo_coarse (check-fail, spurious-pass, late-detection and term-0 cases), model.test (coarse_terms), top.range/pre_echo_below_ratio_n2048 (listed until the framer reads the rejection)
   * - Requiring a kept term other than term 0 rejects every legal short training, for example three repeats of D = 16.
     - major
     - Any kept term, term 0 included, is enough.
     - unit.cfo_coarse (only term 0)
   * - A detection during the clip fast-attack froze a gain 12 to 23 dB too high, and the data clipped (bit error rate 0.089).
     - high
     - The front end flags an unsettled gain on ``ok_acq_if`` until a clean block keeps it, and the detector counts no rise meanwhile.
     - top.range_mix/agc_clip, unit.frontend, unit.detect
   * - With the AGC on, the default 10-repeat training leaves too little plateau after the gain settles for bursts arriving 20 to 30 dB above the gain's starting point.
     - major
     - The reset values of the DC, AGC and clip registers are loop settings that settle within a 10-repeat training of D = 16, and the front-end chapter gives the training length the gate needs for other settings.
     - top.range_mix/agc_sts10_7db to agc_sts10_30db (reset values), unit.frontend (training phase)
   * - AGC_ENABLE switched off and on while settled let a rise complete on a gain that had just jumped to its initial value.
     - minor
     - Settling stays set while AGC_ENABLE is low.
     - unit.frontend (AGC off and on)
   * - A detector beat in the same cycle as a change of D or antenna count was decided on the new bank with the old D's sums, where the reference model restarts it.
     - medium
     - That beat restarts.
     - unit.detect.bank
   * - Detector antenna sum (71 generic gates) and moving sums (63).
     - medium
     - One segmented accumulator per sum, fed by both antennas' multipliers in four slots. Latency 34 cycles.
     - unit.detect, unit.detect_chain, ``dv/unit/detect`` depth command
   * - Fine timing stages of 88 gates (block-hit encoder), 43 (cell update through ``sync_taps.ready``) and 34 (squares), and two control nets of about 6,000 loads in the correlator bank.
     - high
     - Registered block and lane hits, squares from byte products over two cycles, per-cell control registers kept apart in synthesis, the rotation decided a cycle ahead with two tap holding registers, and no load enable on the cells. Longest path 25 gates, largest fanout 264.
     - unit.timing (exact cycle counts), top.single_burst, top.range, top.latency, top.evm
   * - The pilot tracker took the common phase from the plain pilot sum, which vanishes once the window error passes about 1.23 samples, so at N = 2,048, G = 512 and 50 ppm whole symbols turned by half a turn from data symbol 16.
     - high
     - The pilots are summed in eight frequency bands, each turned back by the measured slope before the angle is taken.
     - unit.pilot (window-error symbols), top.loops/sco_p50_n2048 and sco_m50_n2048 (no flips; listed for their EVM bound)
   * - The banded sums fall to zero at 8 samples of window error at every size, not at N/32.
     - major
     - The pilot chapter states the usable range, about 5 samples at 10 dB, and what happens beyond it with the timing loop off.
     - unit.pilot, top.loops_full/sco_p50_n2048_loops_off
   * - The banded estimate as proposed added 33 cycles to every post, which would push guard lengths that pass today over the latency limit at N = 64.
     - major
     - The slope division runs while the angles are taken, and band pairs are turned together, so the post comes 10 cycles later. Every guard from 0 to 16 at N = 64 was measured before and after.
     - top.latency (g0, g8 to g14, g16)
   * - When the band sums clear was not stated.
     - minor
     - They clear with every post and at reset.
     - checker ``sums_clear_at_first_pilot``, unit.pilot
   * - K = 1: a word placed from a reference captured before the previous word's correction applied brings the swing back (windows 0, 2, 0, 2, 4).
     - major
     - The reference of a word is the placement its own sync job was issued with.
     - unit.framer (K = 1 runs)
   * - The proposed K = 1 rule reported measured shifts in status, where the interface chapter defines applied corrections.
     - major
     - Status reports the applied change, as the interface chapter says.
     - unit.framer, top.sync (status compared with the model after every burst)
   * - A loop slip replaced by a word's correction shows up as a one-sample step in the timing loop, and the loop and the words fight.
     - minor
     - With the timing loop on, a word is taken only when it lies 2 or more samples from the loop's plan.
     - unit.framer (sync_loops, words_loops)
   * - The slip of update m + 1 still applies after a word is taken, so one symbol can be a sample off with the loop on.
     - low
     - Stated in the framer chapter as a transient. No clean rule was found.
     - unit.framer (sync_loops, words_loops)
   * - The LTS search and a sync word can pick first paths one sample apart on a static channel, so a word reports a shift and a later refresh mixes two time references (2 of 120 words, four taps, 35 dB).
     - high
     - A word whose first path lies within one sample of its place corrects nothing (dead zone), its taps are sent from lag 16 + a - 2 and placed at (B - 2 + t) mod N, and commit rule 15 sets a first-path ratio of at least 80 with sync words.
     - unit.timing (dead zone and edge runs), unit.framer (refresh beats in every sync run), top.sync/cfo_step_k64, commit_words_on
   * - With K >= 2 the refresh is ordered before data symbol m + 2, which arrives before the word's last tap (1,094 cycles against 512 at N = 64, G = 0, K = 4, L = 255). Waiting for the word's shift at m + 2 alone costs about 650 cycles.
     - high
     - The shift and the refresh of a word both apply from data symbol m + J, the first one late enough for the correlation, product and refresh, with J computed at the hand-over from the burst's own mode. A real jump then also corrupts symbols m + 2 to m + J - 1, which the framer chapter states.
     - unit.framer (sync_j_k1_l31 to sync_j_k64_l255), model.test (sync_events), top.sync/latency_n64_g0_* runs
   * - The sync-word top checker allowed no sync-word shift at the symbol where it applies.
     - medium
     - The top checker's window rule adds the sync-word shifts that apply at a symbol, as it does for slips.
     - top.sync/word_late_k2, word_early_k4
   * - Under the absolute rule for a word's shift, a word inside the dead zone set the correction back to the word's own reference, so with a delay of 1.5 samples the windows swung between two values (51% of 2,000 bursts in a float64 sketch, K = 1, loop off).
     - major
     - A found word inside the dead zone is treated as not found for timing, and still counts as found for the channel.
     - unit.framer/sync_fraction_k1, top.sync/late_1p5_k1_one_tap
   * - A minimum first-path ratio alone does not keep the word's and the search's first paths within one sample: over seeds 600 to 999 (four taps, 35 dB) two samples apart in about one burst of 800 at ratios 80 to 128, and three from 144 up.
     - major
     - Commit rule 15 (ratio of at least 80 with sync words), and the residue stated as a limit in the interface chapter. A wider dead zone or an upper bound on the ratio was not built.
     - unit.regs (commit rules), top.sync/refuse_ratio_below_floor, top.sync/first_paths_static (listed), top.sync_static/first_paths_400_seeds (`make test-extended`, listed)
   * - With the dead zone a real early move of one sample is never corrected by a word, and with B = 0 and the timing loop off every later window reads a sample of the next symbol.
     - minor
     - Commit rule 16: BACKOFF of at least 1 with sync words and the timing loop off.
     - unit.regs (commit rules), top.sync/refuse_backoff_0, word_early_1_b1, word_early_1_b0_time_loop
   * - A fixed change threshold of a sixteenth: 255-chip words at the data level lost up to 5.9 dB on a static channel, and 31-chip refreshes corrupted a static one-tap channel.
     - minor
     - The threshold is programmable (AVG_WEIGHT CHANGE). 31-chip words six decibels above the data need c = 1 (channel estimator chapter, Limits).
     - unit.chest.sync/threshold, top.sync/k1_l31_16qam (listed at c = 4), top.sync/k1_l31_16qam_change1
   * - The refresh threshold T_R assumed a four-lane matrix product.
     - minor
     - T_R carries the product term (1024 / SYNC_LANES + 41) / 4.
     - unit.framer (the J table is checked in every sync run)
   * - An abort while the framer holds a CIR set for a later slot and the channel estimator holds the next one would leave ``cir.ready`` low, stalling the estimator and the fine timing unit.
     - major
     - A held set is dropped at an abort and at the end of its burst, unless a started refresh job still reads it.
     - unit.framer/sync_abort_held, top.sync/abort_with_sets_held
   * - A CIR set whose slot m + J lies after the last data symbol, and J taken from a bank staged during the burst.
     - minor
     - The set is taken and dropped with no refresh job, and J is computed from the burst's latched mode.
     - unit.framer/sync_drop_last, sync_staged_bank
   * - Taps now start two lags before the word's reported shift, so paths 30 and 31 samples after the first path keep their long-training estimate.
     - minor
     - Stated in the channel estimator and fine timing chapters.
     - unit.timing
   * - Opposite full-scale kept-tap levels made a change wrap to -32768 instead of +32767.
     - low
     - One more bit in the rounding of the change.
     - unit.chest.sync (full_rate, stall, reset)
   * - With J above 2 a sync word's result can be owed after the next word's samples have arrived, or after its burst has closed, and the framer started the next correlator job (a word or the next burst's search) while the fine timing unit was still busy: a K = 1, L = 31 burst hung at N = 64, and the timing checker's one-job rule fired.
     - high
     - A correlator command is held while the last sync job's result is owed. Found by the random sync test after the slot rule was built.
     - top.sync_random/abort_refresh_pending_k1_l31, top.sync/latency_n64_g0_k1_l31, unit.framer (sync_fault and sync_abort_held, whose timing model now answers a poisoned word as not found)
   * - A real move of one sample, or a timing-loop slip carried into a word's placement, lies inside the dead zone, so the word's taps show the path one tap away from where word 1's mask kept it, and the next refresh takes the path out of the store (bit error rates 0.06 to 0.31, N = 64, K = 1, one tap).
     - high
     - The taps start at each word's own reference lag, the median of the nominal lag, its first path and its peak's place for the search's first path, so no window offset or slip reaches them, and the tracked set is derived from the averaged taps at every channel word (rows below). Found by the follow-up sync runs after the dead zone was built.
     - top.sync/late_1_k1_one_tap, late_1p5_k1_one_tap, word_early_1_b0_time_loop, move_late_1_k1_l255, move_early_1_k1_l255_time_loop
   * - A burst with no kept coarse term waited out the framer's 1,024-cycle coarse wait and was aborted where the reference model rejects it.
     - medium
     - The framer takes a coarse rejection with the burst's id as a rejection and ignores a stale id. A rejection in the same cycle as the fall, the timeout or the last cycle of the wait rejects the burst once.
     - unit.framer/coarse_reject, top.range/cfo_wrap_outside_n2048
   * - After a rejection the design re-arms the detector once the end marker has left, about 20 samples after the fall at 4 cycles per sample, where the model re-arms at the fall, so the next detection can differ.
     - medium
     - A burst that ends in the acquisition half leaves it at once with its end marker owed, and is re-armed at a sample fixed by the burst (framer chapter, End of a burst).
     - unit.framer (reject, coarse_reject, faults), top.range/pre_echo_below_ratio_n2048
   * - With the loop settings for a long training, a 10-repeat training of D = 16 arriving 7 to 30 dB above the starting gain lost 10 of 12 bursts to the settling gate.
     - major
     - The settings for a short training (block of D samples, SETTLE 12, STEP_MAX 15, CLIP_STEP 15, CLIP_COUNT 12, DEADBAND 3, HYSTERESIS 2, DC_SHIFT 8) are the reset values.
     - model.agc, unit.frontend (training phase), top.range_mix/agc_sts10_*, agc_sts24_short_12db
   * - A gain that settles near the deadband's edge can step again after the settling flag has cleared, which restarts the rise count.
     - minor
     - Once the settling flag has cleared, the deadband widens by HYSTERESIS (2 dB at reset), so the gain steps only for a level more than DEADBAND + HYSTERESIS off the target.
     - unit.frontend (deadband edge case with HYSTERESIS 0 and 2, and no second settling in the training phase), model.agc (deadband_edge, short_training_hysteresis, short_training_dc8_hysteresis)
   * - LTS copies derotated by an early fine estimate from the first 32-sample chunk: at N = 64 data symbol 0 would start about 25 cycles later, and G = 8 has 21 cycles of margin today.
     - major
     - Superseded by the acquisition pass (Acquisition path below): the copies are read after an estimate over the whole fine window, which the history makes ready early enough at N = 64.
     - top.latency (g8, g10, g12, g14)
   * - The early estimate can wrap while the full estimate does not when the residual after the coarse word is near half a spacing, and both copies would be derotated a spacing off with nothing flagged.
     - minor
     - The acquisition pass forms one estimate over the whole fine window and no early one, so the case does not arise. A residual near half a spacing still makes the one estimate wrap, as the coarse chapter states.
     - None
   * - Pilot tracker least-squares fit, N = 2,048, 128 pilots at 10 dB with a band of 32 list neighbours at magnitude 0.3: with an unwrap reference of gain 3/4 the reference drifted by half a turn inside the band in 13 to 17% of symbols, which then had a slope error above 0.2 samples and a cpe off by up to half a turn, and counted as reliable.
     - medium
     - From N = 256 on the reference takes half of each unwrap error, and a symbol with an unwrap error of 3/8 turn or more is not reliable, so the loops freeze on it. The post of such a symbol can still be wrong, as the pilot chapter states.
     - unit.pilot (unequal and faded sets at 10 dB, reliability of every symbol checked)
   * - N = 64, pilots -20, -7, 7, 20: with the gain of 3/4 a window error of two samples gave a slope 1.92 samples wrong and lost the cpe, where the clamp used to correct it.
     - medium
     - Up to N = 128 the reference is the previous unwrapped phase, which holds up to 2.29 samples for this list. A two-sample error is corrected at the clamp and its symbol is kept out of the loops.
     - unit.pilot (directed symbols at 0.5 and 1.9 samples)
   * - Pilot list 7, 20, -20, -7 at N = 64: the largest neighbour step of 40 subcarriers limits the window error to 0.6 samples, and nothing checks the order.
     - low
     - The pilot chapter requires software to load the list in increasing frequency order. No commit rule checks it.
     - unit.pilot (directed unordered list, bit for bit)
   * - A pilot equalized to zero in both parts entered the fit with the angle zero: one of four pilots on a channel with a cpe of 1/4 turn moved the cpe by about 1/16 turn.
     - low
     - A zero pilot is left out of every sum and of the unwrap reference.
     - unit.pilot (directed symbols with one and three zero pilots)
   * - The word's and the search's first-path rules put a static channel's first path two or three samples apart in about one burst of 800, so a word moved the windows of a channel that had not moved.
     - high
     - A word is measured against its burst's search: q - d is the place its peak q gives the search's first path, d being the search's distance from first path to peak, and its reference lag is the median of 16, its first path f and q - d, so the windows move only when the first path and the peak move the same way. A first check that missed every word with |q - d - f| > 1 missed 2.6% to 3.0% of the words of static channels and every word of some bursts with two equal paths 100 samples apart, and was replaced by the median alone. Commit rule 15 takes the ratio from 80 to 144, where no static word moved the windows over 400 seeds under that check (1 to 5 words of 1,600 did at 160 to 192).
     - unit.timing (agreeing, disagreeing, median, swapped-peak, older-search and no-match cases), unit.regs (rule 15 at both bounds), top.sync/first_paths_static, refuse_ratio_above_ceiling, top.sync_static/first_paths_400_seeds
   * - The tap mask was fixed at word 1, so a path that was weak at word 1 and grew later was never followed.
     - high
     - Every tap is averaged at every channel word, and a tap joins the tracked set at the first channel word at which its average reaches an eighth of the strongest.
     - unit.chest.sync (a rising tap, the threshold run), top.sync/rising_path_k2_l255 (equalized EVM -1.43 dB with refreshes against +0.36 dB for the long training alone, seed 562, design equal to the model)
   * - A static channel with refreshes was 1.3 to 19 dB worse than the long training alone, and word 1's estimation error stayed in the store at full weight.
     - high
     - The first 2^w channel words form the baseline as a warm-up, the chest chapter gives w and c per word length and chip level, and AVG_WEIGHT resets to the row for 255-chip words at the data level. With the frequency loop off the words' taps turned with the residual frequency until each word was turned onto the phase of the level sent (row below).
     - unit.chest.sync, top.sync/static_l31_chips_6db, static_l255_chips_6db, top.sync_full/static_l31_chips_0db, static_l127_chips_0db, static_l127_chips_6db_one_antenna, static_l255_chips_0db_k2 (no change sent, 0.00 dB against the long training alone), top.sync_static
   * - An abort caused by a poisoned sync-word read let a data job that was already issued leave clean or not, depending on scheduling.
     - medium
     - A poisoned sync read is a missed word and never aborts the burst. Each data job stands or falls by its own reads.
     - unit.framer/sync_fault, top.sync/poison_sync_start_k1_l255, poison_sync_middle_k8_l127, poison_sync_end_k1_l31_one_antenna, poison_sync_k64_l255
   * - top.sync/abort_with_sets_held never reached its precondition, a CIR set held by the framer and the next in the product.
     - low
     - None in the design. A hold of the output stream stops the sync jobs with the data jobs, so the ring overruns long after the last product. The test forces a poisoned data read while a set is held and the next product runs.
     - unit.framer/sync_abort_held (overrun of data job 4 with a set held and the next offered), top.sync/abort_with_sets_held_forced
   * - Review of the change: the tracked set followed a one-sample window offset and hid it from the timing loop (N = 64, G = 0, B = 0, time loop, K = 1, L = 255, w = 0, c = 0, one path one sample early from symbol 10: windows a sample off to symbol 119, EVM near -15 dB).
     - high
     - The taps start at the word's own reference lag, so a window offset never reaches them.
     - unit.timing, top.sync/move_early_1_k1_l255_time_loop, word_early_1_b0_time_loop
   * - Review: a one-sample excursion of the taps left a permanent error in the store (-17.9 dB at w = 3, c = 3, -12 dB at w = 5, c = 2, a mix of two taps with the loop off).
     - high
     - As above, and every row of the chest chapter's settings keeps c <= w - 1, so one word a tap off cannot send a change alone.
     - top.sync/move_late_1_k1_l255, late_1_k1_one_tap, late_1p5_k1_one_tap
   * - Review: the warm-up discards a channel change made before its end (a second path rising from 1/16 to equal strength was held at 0.485 of the first path against 0.968).
     - medium
     - Not changed. Keeping word 1 as the baseline would bring its estimation error back. The chest chapter states that changes within the first 2^w K R data symbols are not followed.
     - top.sync/rising_path_k2_l255 (EVM with refreshes against the long training alone)
   * - Review: the settings had about 0.6 of a step of c in hand, and one change sent on a static channel costs about -6c dB in the store.
     - low
     - The settings were taken one step of c lower (1.6 steps in hand), and the static runs hold 50 or more channel words after the warm-up.
     - top.sync/static_*, top.sync_static
   * - Review: the unit keeps the distance of the last two searches only, which a third search could push out.
     - low
     - None. A rejected burst is handed to the plan half only when it is idle, so no later burst is searched before the last sync result of the burst in the plan half.
     - unit.timing (older_search255, no_match255, rejected_latest127)
   * - Review: the overrun rule put poison on every beat after the first poisoned beat of a burst, a poisoned sync beat included.
     - low
     - The rule names FFT beats after a poisoned FFT job.
     - unit.framer/sync_fault
   * - Review: whether a sync word is missed depends on when its read is made, which the reference model cannot know.
     - low
     - The framer chapter states it. Tests that let the ring overrun take the poisoned reads from the correlator ring port.
     - top.sync/poison_sync_*
   * - Static channel with the frequency loop off: the words' taps turn with the residual frequency (about half a turn over 66 data symbols at N = 64), the average of a turning tap shrinks, and the refresh writes a store too small (-5.4 dB against -28.3 dB for the long training alone, L = 255, chips at the data level, w = 3, c = 2). Changes sent tap by tap also bent the channel's shape (+4.9 dB at L = 127 and +3.1 dB at L = 255, chips 6 dB above).
     - high
     - The tracked taps are sent together, which brought these two cases to +0.7 dB and +0.1 dB. Each channel word after the first is then turned onto the phase of the level already sent before it is averaged (chest chapter, Word phase).
     - unit.chest.sync (phase), top.sync_full/static_l255_chips_0db_k2, static_l127_chips_6db_one_antenna, top.sync/static_l255_chips_6db
   * - A 2-sample late move with the timing loop on: the word's correction replaces the loop's slip, but the timing loop adds back only its own slips, so its timing error jumps by the word's change and it slips against the word (word 1 applied +3 after a loop slip of -1, and symbols 5 to 8 lost bits at 16-QAM).
     - medium
     - No interface change. The word is taken only when it differs by two samples or more from the loop's correction, and the loop, which counts its own slips only, then sees its own slips again and does not slip against the word (pilot chapter, Sync-word corrections). The run passes since the median rule.
     - top.sync/move_late_2_k1_l255_time_loop_one_antenna, top.sync_full/slip_back_* (every data window against the sent path)
   * - Review of the word phase: with the frequency loop off and K = 64 (N = 64, G = 16, L = 255, a residual of 1% of the subcarrier spacing), word 1 lies about 5,300 samples after the long training and carries about -61 degrees, so every change sent is stored with an error of 1.02 times the change.
     - medium
     - No commit rule, because a static channel sends no change and is not affected. The chest chapter requires the frequency loop for refreshes of a changing channel, which holds the common phase near its value at the first data symbol.
     - top.sync_residual (frequency loop off and on, static channels), top.sync/rising_path_k2_l255
   * - Review: the word phase raised J from 2 to 3 in some modes at N = 64 and 128 (N = 128, G = 24, K = 1, L = 31, two antennas). With the time loop on and back-off 0, a move of two samples is seen on two symbols, the loop sends a slip with update m_w + 2, the word is taken at m_w + 3, and the slip then read symbol m_w + 4 one sample late.
     - medium
     - After a taken word the framer drops the slip of update m_w + J - 1 when it has the sign of the word's change. The loop can still send one slip back and return it, which reads one symbol one sample early, inside the guard.
     - unit.framer (sync_slip_drop_late, sync_slip_drop_early), top.sync_full/slip_back_*
   * - Review: the fine timing chapter still gave about 300 cycles for the channel estimator's hold of ``sync_taps.ready`` with four lanes, then 325 for a word without a change set and 357 with one.
     - low
     - The fine timing chapter refers to the channel estimator chapter for the hold. The claim then made, that 357 cycles lay 23 under the shortest gap between channel words, left out the collection of the next word and is corrected by the next row.
     - unit.chest.sync (first change and ready timing for one and four lanes)
   * - Review: ``sync_taps.ready`` was high only while the sync path collected a word, so from one channel word's last tap to the next took at least 357 + 31 = 388 cycles against 380 at N = 64, G = 0, K = 1, L = 31, R = 1. Every word came about 8 cycles later than the one before, and in a burst of 120 data symbols symbol 119 left 1,060 cycles after its last sample against 512, with the LLRs equal to the model.
     - high
     - The next word is taken from the word phase on and waits, complete, until the word ahead of it has sent its changes. Each word keeps its header, count and settings from its product on. Channel words can follow each other every 356 cycles (channel estimator chapter, Sync words).
     - top.sync/latency_n64_g0_k1_l31_long (425 cycles for every symbol after symbol 0), unit.chest.sync (ready, waiting and first-change timing for one and four lanes)
   * - Stress run: a burst aborted on an overrun of its data symbol 0 ends with copy 2 or a refresh job followed at once by its end marker. The channel estimator let an end marker into the forwarding buffer while the job's last working-store writes were still being made, so a write came while a beat waited, and the marker could run ahead of the burst's SNR and NOISE_VAR. No LLR was affected, because data beats already waited for the update and the marker makes no store read.
     - medium
     - An end marker waits on ``fft_bins`` until no store update is in progress, as a data beat does (chest chapter, Job handling), and the checker asserts it for every forwarded beat.
     - unit.chest/abort and abort_stall (copy 2 and two refresh jobs each followed at once by an abort marker), top.stress/seed_914, top.stress_full/seed_1012, 1016, 1025, 1027 and 1080

Acquisition path
----------------

The path from the plateau fall to data symbol 0 was changed as one piece: the search and the lag-N products are streamed in one acquisition pass, the fine estimate is summed over a window placed once S1 is known, and both LTS copies are read after it and derotated by the coarse plus fine frequency. The plan's own review of that change found the faults below.

.. list-table::
   :header-rows: 1
   :widths: 24 8 30 38

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - N = 2,048, D = 16, 0.2 spacing left after the coarse word: with the copies on coarse plus fine, the channel estimator still rotated copy 2 by the fine phase, so copy 2 turned 72 degrees more, \|H\| fell to 0.81 and the SNR estimate read about 0 dB at 30 dB.
     - high
     - The copies share one phase reference, and combining applies no rotation.
     - unit.chest (copy combining), top.evm (N = 2,048, D = 16), top.pre_echo
   * - N = 64, G = 0: the streamed search gives S1 about 67 samples into copy 2, after copy 2 has ended, so a sum started as copy 2 arrives cannot know its start, and a re-read after S1 puts symbol 0's last LLR at about 800 to 830 cycles against 768.
     - high
     - The pass keeps a running sum of the lag-N products with a history of the sums up to the word that holds c0 + N + 63, and the window is cut from it once S1 is known.
     - unit.framer (fine window with the first path at both ends of the search window), top.latency (g0)
   * - N = 2,048, D = 16, K = 1: a correlator feeder that carried its phase from the search to the sync job was off by 2 pi eps (N + 62) / N, 74 degrees at eps = 0.2, so the sync taps no longer lined up with the store.
     - high
     - Every derotator evaluates its start phase from the burst's stored anchor.
     - unit.framer (sync runs), top.sync (N = 2,048, D = 16 with a coarse residual near 0.2 spacing)
   * - Combining the copies in the time domain still needs 4N reads, and at N = 2,048 copy 1's first samples are overwritten before the combined job could start.
     - medium
     - Two copy jobs, each read after the fine estimate.
     - top.evm (N = 2,048), top.latency (n2048_g0, n2048_g512)
   * - A 64-point burst with G = 0 right after a 2,048-point burst: the old last symbol and the engine drain put the new symbol 0 near cycle 8,700 against 1,920.
     - medium (limit of one shared FFT)
     - The framer chapter states the gap after a burst of each size from which the target holds. Inside it every LLR arrives and the latency is listed.
     - top.back_to_back

The changed specification was then given with the requirements to one further reviewer, who worked the first-symbol budget at N = 64 with G = 0, the budgets at N = 2,048 with G = 512 and D = 16, and the cases above. The faults below held and are fixed in the specification.

.. list-table::
   :header-rows: 1
   :widths: 24 8 30 38

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - N = 64, G = 0, c0 mod 4 = 1: groups of four samples from c0 spanned two ring words, so the pass used all four correlator slots once the lag-N reads began and never caught up. Symbol 0's last LLR came at about t = 820 to 855 against 768.
     - high
     - The pass reads whole ring words from the word that holds c0.
     - unit.framer (fine_window), top.latency (g0)
   * - N = 64, G = 0 with fall_dwell + D + M above about 44 samples (for example D = 16 with a fall dwell of 32, or D = 60): the pass starts with the coarse word too far behind to catch up before copy 2 ends, and symbol 0's last LLR comes at 772 to 804 against 768.
     - high
     - Stated as the condition of the first-symbol budget in the framer chapter (Latency). Removing it needs the pass to start at the fall and hold the search beats until the coarse word is known, which is not built.
     - No top-level run places the fall that late. The limit is stated in the framer chapter (Latency).
   * - The budget table needed ff within about 40 cycles of the search result, while the chapter gave 64, and it left out the head-read lag after copy 1 is issued.
     - low
     - The chapter gives 40 cycles when both sums lie in the history and 64 otherwise, and the table row includes the head read.
     - unit.framer (fine_window, MEASURE fine_wait_max_cycles)
   * - S1 = c0: Q(F - 1) = Q(c0 + N - 1) lies before the history, and an index of k - (c0 + N) reads entry -1.
     - low
     - Q(F - 1) is 0 when S1 = c0.
     - unit.framer (fine_window, first path at c0)
   * - A timeout while another burst's end marker is owed: the timeout's re-arm did not wait for its burst to leave the acquisition half, so the next detection was ignored and the detector hung.
     - high
     - Every re-arm of a burst that ends in the acquisition half follows the cycle in which it leaves.
     - unit.framer (reject, coarse_timeout)
   * - N = 2,048 after a 64-point burst with K = 1, L = 255 and an output hold: the old burst's last sync job waited for the whole pass of the new burst, then held the hand-over for about 526 cycles, and copy 1 failed its start check.
     - medium
     - The window W keeps 148 samples for the longest sync job of the previous burst (3,880 instead of 4,028 in the rule).
     - unit.framer (fine_window at N = 2,048), top.back_to_back
   * - The gap T left out the previous burst's last sync word, whose read and result the end marker waits for (460 to 510 cycles against T = 428 at N = 64, K = 1, L = 255).
     - low
     - T takes the largest of its terms.
     - top.back_to_back, top.gap
   * - A coarse rejection at X = fall_index + 32 was decided only 27 to 42 cycles before sample X - 1 arrived, not the stated 64.
     - low
     - X = fall_index + 48.
     - unit.framer (coarse_reject)
   * - A sync job that waits behind a pass while a later anchor is installed had no anchor of its own.
     - low
     - The job's start phase and frequency are evaluated when data job m_w is issued and kept with the pending job, as the framer already did.
     - unit.framer (sync runs)
   * - Found by the gap runs after the RTL: a 64-point burst placed at the gap T of the first rule after a 1,024- or 2,048-point burst took 746 and 1,586 cycles for data symbol 0 against 512. The FFT feeder also counted the drain before a size change only from the new job's command, so a job after a long idle time still waited 2^(previous log2n) + 64 cycles (656 cycles after a 128-point burst).
     - high
     - The drain counts the bubbles sent since the previous job's last sample. T gained the term 4N' + 500 for the previous burst's last symbol, which holds the new copy 2 in the channel estimator until it has been posted.
     - top.gap (at_gap_n64 to at_gap_n512 pass at 464 to 489 cycles with the drain fix; the at_gap_n1024 and at_gap_n2048 seeds give 497 and 493 cycles at the present T, run by hand with +gap, while the committed runs still place the burst at the first T and are listed), unit.framer (sizes)


Re-arm index
------------

Every re-arm now names the first sample that the detector decides after it, 16 samples past the burst's re-arm sample, and the detector ends its wait at the live stage so that neither that sample nor the sample at which a new bank takes effect depends on the sample rate. One reviewer worked a search rejection at N = 2,048 with D = 16 and 64 at 20 and 1.25 MSps, a coarse rejection and a timeout at both rates, a bank change from D = 64 to 16 at the plan end of a 2,048-point burst with a 64-point burst starting on sample E, a re-arm that meets a soft reset or an abort, and the index wrap. The pulse led the live beat of the sample before the index by 13 sample periods less 18 cycles (34 cycles at 20 MSps, 814 at 1.25 MSps), the restart sample was the index at both rates, and nothing hung on a soft reset or an abort. The faults below held.

.. list-table::
   :header-rows: 1
   :widths: 24 8 30 38

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A 64-point burst that starts on sample E of a 2,048-point burst waits at its hand-over for about 2,173 samples, so its own plan-end re-arm comes about 1,050 samples after the live beat of E' + 15, and the chapters did not say which sample the detector then decides first.
     - low
     - The framer chapter names the three late cases, and the detector chapter gives the first decided sample and the restart sample for a late pulse. The reference model keeps the index, so such a burst is a known limit of the gap.
     - unit.detect.rearm (a pulse after the live beat of the sample before the index at four cycles a beat), top.gap (inside_n2048, inside_n512)
   * - The input stops 8 samples after a completed burst: the wait needs the live beat of E + 15, so a committed bank stays COMMITTED until the input resumes.
     - medium
     - Stated in the interface chapter (bank states) and the detector chapter. An end of the wait on a cycle count would make the resume depend on the sample rate, so none is built.
     - None. The rule is stated for software.
   * - With AGC on and the next burst 15 dB stronger, the freeze, which followed the detector's busy flag, now took in up to 17 samples of the next short training, and the detection could come too late for a kept coarse term.
     - high
     - ``acq.busy``, which freezes the DC estimate and the gain, is high in PLATEAU and HOLD only and falls after the pulse as before. ``status.detector_busy`` covers the wait for the register file.
     - unit.detect (checker: status_follows, wait_not_in_burst), unit.detect.bank (case C)
   * - Whether sample r was frozen depended on the strobe spacing (frozen at 20 and 16 MSps, not at 13.3 MSps or below).
     - low
     - Removed by the fix above.
     - As above
   * - A pulse held back by more than 2^31 samples read the re-arm sample as lying in the future, so the detector waited up to 2^31 further samples.
     - medium
     - The framer keeps the arrival of X - 1 once seen and names ``wr_index`` + 16 when X + 16 lies 2^30 or more behind ``wr_index``.
     - None by simulation, since it needs a stall of 2^30 samples.
   * - The timeout's lead rested on "about 40 cycles" from the live beat of T to the pulse.
     - low
     - The pulse comes at most 4 cycles after ``acq.timeout`` when no marker is owed, 26 cycles ahead of the live beat of T + 16 at 20 MSps.
     - unit.framer (reject, coarse_reject, coarse_timeout check the pulse and the index T + 17)
   * - The register file chapter still said that a bank committed before a re-arm waits when the first decision is a detection.
     - low
     - Reworded: that holds only for a late re-arm whose first cycle after the wait is a deciding cycle.
     - unit.detect.bank (case B with a late re-arm, case C)
   * - Found by the re-arm runs at 1.25 MSps after the RTL: N = 2,048, D = 64, c0 = 949. The ring word that holds c0 + N + 63 starts after the last search beat, so at this rate the rejection came before the pass had read it. The rejected pass stopped its reads and then waited for that word, the correlator feeder never took the next burst's pass, and the detector stayed busy (a hang that was already in the design before the re-arm index).
     - high
     - A rejected or poisoned search ends its pass once its outstanding reads have drained.
     - top.rearm_full (reject_n2048_d64_1m25), unit.framer (reject_slow, reject_slow_words, which hang without the fix)

Framer area
-----------

The fine angle was moved onto one CORDIC stage used 16 times, and the FFT feeder's buffer dropped the beat index, which the output now counts from the window start. One reviewer worked a second estimate reaching the angle within 18 cycles of the first (two bursts back to back at N = 64, G = 0, a rejection followed by a detection, a poisoned pass read and a soft reset) and found none, and found the index count right for two-antenna, one-antenna, refresh, poisoned and gapped jobs, between markers and across the index wrap. The faults below held and are fixed in the specification.

.. list-table::
   :header-rows: 1
   :widths: 24 8 30 38

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A soft reset in the 18 cycles of an angle: without a reset of the angle's count, the angle would raise its valid after the release.
     - low
     - Reset clears the angle in progress, the acquisition half waits for an angle it has started, and x = y = 0 gives the angle 0.
     - unit.framer_angle (reset in the iterations, zero input, 20,000 inputs against the model of ``ok_cordic``)
   * - Where the output gets W and when the count moves were not stated, while the buffer can hold the tail of one job and the head of the next.
     - low
     - W is queued with the job's header, two deep, loaded on the first sample beat of each antenna and stepped on every later sample beat.
     - unit.framer (every beat's index, refresh jobs, head gaps)
   * - The library chapter still named the 18/16/16/4/4 configuration of ``ok_cordic`` as the fine frequency one.
     - low
     - Reworded.
     - None needed

Equalizer weight factor
-----------------------

The burst's weight factor K was moved onto the reciprocal and the multiplier of the bins, which take it in the empty pipeline slot of the latch cycle and four cycles later. One reviewer worked the latch cases, the first-symbol latency at N = 64 with G = 0, the throughput at N = 2,048 with two antennas and three reorder slots, back-to-back bursts and a reset after a latch.

.. list-table::
   :header-rows: 1
   :widths: 24 8 30 38

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A zero noise variance (0x0000 or 0x8000) with LLR_SCALE above zero gives v_m = 0, where R(0) = 65,028. A bin reciprocal with a 16-bit f gives R(0) = 0, so K_m = 0 and every weight of the burst would be 0 instead of 65,535.
     - high
     - The bin reciprocal is the same unit as the one it replaces, with f 17 bits wide, so R(0) = 65,028 as before. The chapter now defines R at v = 0 and says why f has 17 bits.
     - unit.eq (zero variance of either sign at LLR_SCALE 256, every weight 65,535, and at LLR_SCALE 0, every weight 0)
   * - N = 64, NPILOT = 0: the chapter gave neither the cycle of the ``pilot_none`` beat after a latch nor the first cycle in which a data bin can be accepted, so the stated delay after the post could not be checked.
     - low
     - The chapter gives ``pilot_none`` on ``pilots`` in cycle L + 2, the post in L + 4 and the first data bin in L + 17, 13 cycles after the post.
     - unit.eq (bursts without pilots), unit.eq_chain
   * - A burst cut short with no marker after poisoned beats only, followed at once by the next burst: the second latch could fall while the first factor was still being formed, and the second burst's first data could take a factor mixed from both.
     - medium (unit level only, since every burst at the top ends with its marker)
     - A latch waits until the previous weight factor is formed.
     - unit.eq (the window pairs, in which a burst of 1 to 13 poisoned beats with no marker is followed at once by a burst without pilots that reaches the head 4 to 16 cycles after the first latch) and mutant M37, which removes the wait
   * - A marker accepted four cycles after the latch meets the multiplier slot that forms K.
     - low
     - The chapter says that a marker leaves with weight zero whatever the multiplier gives, which the RTL already did.
     - unit.eq (a poisoned symbol without pilots, then its marker)

Checked and found to hold: the latch cycle never accepts a beat, in every case of Beat handling. No data bin meets the borrowed slot, because data wait for K. With pilots the post comes at least 59 cycles after the latch, so symbol 0 at N = 64, G = 0 stays at 497 to 499 cycles against 512. Without pilots the first symbol's last LLR comes about 455 cycles after its last sample. At N = 2,048 with two antennas, K = 1, a refresh every word, G = 0 and L = 31, the hold is at most 17 cycles on the first symbol of a burst without pilots, against 124 spare cycles per sync period, so neither the FFT readout nor the ring backs up. A reset after a latch drops the factor in flight.

Channel estimator converters
----------------------------

The channel estimator's three store jobs (copy 1, copy 2 and the sync-word refresh) were given one set of binary16 converters. A reviewer worked the bin throughput at N = 2,048 with two antennas, refresh and sync jobs arriving while the smoothing runs, and the latency at N = 64 with G = 0. The sharing adds no cycle, and the faults below held.

.. list-table::
   :header-rows: 1
   :widths: 24 8 30 38

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A refresh job offered straight after copy 2, or two refresh jobs back to back: the specification let a refresh start once the forwarding buffer was empty and STORE_GUARD had passed, while copy 2's last bins were still in the smoothing and the shared converters.
     - high
     - Every job that writes a store starts only when the update of the job before it has completed, as the design already did.
     - unit.chest/store_jobs (a refresh waits behind copy 2 and starts the cycle after the update completes, and a second refresh follows the first with no data job between)
   * - The converter select read as the job at the head of ``fft_bins``: copy 2 waiting from c1 + 1 would have turned copy 1's last seven bins into copy-2 values.
     - high
     - The select is loaded when the first beat of a store job is accepted, and no other beat changes it.
     - unit.chest/smooth_full_rate and store_jobs (copy 2 offered in the cycle after copy 1, every store word compared with the model)
   * - The half-rate latency figure (486 and 510 cycles) disagreed with the 497 cycles of the implementation chapter.
     - low
     - The chapter names the tree on which both figures were measured and why half rate costs 24 cycles rather than N.
     - top.latency/g0
   * - A copy 2 whose bins no copy 1 wrote since reset reads undefined words, which the 8-fraction-bit read-back would turn into values other than a 7-fraction-bit conversion.
     - low
     - Reset states that such a copy 2 gives an undefined estimate. A copy 1 of another burst leaves multiples of 1/2, which are read back exactly.
     - none, because the framer always sends copy 1 before copy 2

Plan end without corrections
----------------------------

To fix the re-arm index under a held stream, the plan end E was made the layout end with no timing correction, so that the index no longer depended on when the back end decides a word's shift or a loop slip. One reviewer worked bursts that drift late and early over long bursts, a bank change staged during a 2,048-point burst, a new burst in the tail of the last, and the gap, re-arm lead and first-symbol figures. The first three faults held, so the change was withdrawn and E again includes the corrections decided before sample E - 1 arrives.

.. list-table::
   :header-rows: 1
   :widths: 24 8 30 38

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - N = 2,048, G = 512, B = 0, two antennas, 600 data symbols drifting late by about 77 samples at 50 ppm, and a bank with TWO_ANT clear committed during the burst. The re-arm at E + 16 activates the bank, and the front end writes antenna 1 into the ring as zero while the last window still reads it, so 60 of its samples are zero and the job is not poisoned.
     - high
     - Change withdrawn. With corrections in E, no window is read after the re-arm without backpressure. Under a held stream a correction decided after E - 1 still leaves the last window past the re-arm, which the README lists.
     - top.window_step (listed runs, held streams)
   * - The same burst: the freeze ends about 9 samples after E, so an AGC step or a DC update can fall inside the last window.
     - medium
     - Change withdrawn, as above.
     - As above
   * - A burst drifting early by about 40 samples keeps the freeze over the first 38 samples of a burst 30 dB stronger that starts 8 samples after it, so its short training no longer settles within 160 samples.
     - medium
     - Change withdrawn, as above.
     - top.back_to_back, top.gap (the plan end with corrections)
   * - The framer chapter placed the last window's end at E + Σ, leaving out the back-off, and the interface and overview chapters named the layout end as the burst's end.
     - low
     - Withdrawn with the change.
     - None needed

Open-burst bound and new-burst rule
-----------------------------------

Two changes were reviewed together after their RTL: the detector makes no detection while the ACTIVE bank has 15 bursts open, and the channel estimator marks a new burst by the end marker of the last counted word's burst instead of by a change of the 8-bit burst id, which wraps, and latches its settings at every copy 1. The reviewer found that the bound cannot be passed and cannot deadlock the receiver (every open burst closes once the stream moves, and nothing downstream waits for a detection), and that equal ids after 255 detections are told apart in the orders the chapters allow. The faults below held.

.. list-table::
   :header-rows: 1
   :widths: 24 8 30 38

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Burst A (N = 64, G = 0, K = 1, L = 31) aborted on a held stream while word w waits in fine timing. A's end marker and the marker of a rejected burst B reach the channel estimator before w's taps, so w is counted as word 1 of a new burst and reads A's bank, which may be FREE. After 254 bursts without words a burst with A's id continues that count, and with w = 0 its first refresh sends its own taps minus those of A's late word.
     - medium
     - The framer issues an end marker only while no sync result is owed, so every tap of a burst is in the channel estimator before its marker. The channel estimator's checker asserts that no tap of a burst follows its marker, and the chapter states that a word is counted when its tap 31 is accepted.
     - unit.framer/sync_abort_owed, top.sync/abort_word_owed_n64_g0_k1_l31 (both fail on the framer without the wait), unit.chest/sync and wrap_sync (checker)
   * - The same abort on a DRAINING bank: A's marker frees the bank while fine timing still reads L, the chips and the matrix of the running job, so software can rewrite them mid-job.
     - medium
     - The marker waits as above, and fine timing latches its bank settings at a job's first beat (fine timing chapter).
     - As above
   * - A burst re-armed at its plan end while its last data jobs are held: two later searches fill both of the fine timing unit's kept searches, so its last words take d = 0 in the reference-lag median.
     - low
     - Not built. Listed in the README's known issues.
     - None
   * - The channel estimator's checker judged "a sync word of another burst" by the burst id, which would fire on a burst that repeats the id after 255 detections.
     - low
     - The checker follows the new-burst rule.
     - unit.chest/wrap_sync, top.id_wrap
   * - The interface chapter gives no latency from a burst's end marker at the stream output to the first decision that sees the lower open count, so a short training whose rise dwell ends near that close cannot be predicted at the ports.
     - low
     - Not built. Listed in the README's known issues.
     - None

Hand-over queue
---------------

A 64-point burst that starts right after a 2,048-point burst waited at the framer's hand-over until the plan half was free, and its re-arm was formed only there, so a third burst 4 or 200 samples behind it was never detected. Accepted bursts and end markers now enter a queue of eight in detection order, and the newest one is re-armed at E + 16 while it waits. The plan was reviewed before its RTL, and the RTL was written while the review ran. The reviewer found the re-arm sound in every order of queue re-arm, plan-half re-arm, abort, rejection, timeout and reset, and found the rows below.

.. list-table::
   :header-rows: 1
   :widths: 24 8 30 38

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - No top-level run sent a burst behind a burst waiting at the hand-over.
     - high
     - The hand-over queue.
     - top.gap/queue_*, third_* (DETECT_COUNT 2 of 3 before the queue), unit.framer tail runs (a re-arm while a later burst waits)
   * - A 10-symbol burst with K = 1, L = 31 on a second bank after a one-antenna 2,048-point burst, a short burst behind it and a recommitted first bank: the next 2,048-point burst's acquisition pass runs for about 3,400 samples, and a sync job due meanwhile waits for it, so the earlier burst's last data job and the queued burst's copy 1 leave the ring and both are aborted.
     - medium
     - Fixed by sync jobs inside a decided pass and the pass's deadline (Sync jobs and the acquisition pass).
     - top.sync_pass
   * - The gap rule counted T from the previous burst's last sample even when that burst itself waited, which no design can meet, because LLRs leave in burst order.
     - medium
     - The framer chapter states the wait of each burst, worked from T and the wait of the burst before it, and bounds every data symbol by the target plus that wait. Every run inside the gap stays held to the target and listed, and every top.gap run is held to the bound.
     - top.gap/queue_d16_c_at_gap, queue_d64_c_at_gap (pass at the gap), third_*, queue_*, chain_* (listed for the target, within the bound)
   * - Depth: ten bursts can wait (plan half, queue and acquisition half), about one burst more than the shortest bursts need behind a 2,048-point burst, and the channel estimator's copy-2 wait adds to each burst's service time. Under a held stream the queue turns missed detections into bursts that overrun.
     - low
     - The chain runs hold the shortest bursts. No bound is derived, and the held-stream outcome is listed.
     - top.gap/chain_*
   * - A later burst's COARSE_CFO can be reported before the FIRST_PATH of a burst still in the queue.
     - low
     - Stated in the interface chapter.
     - None
   * - The fine timing unit could take the distance d from the framer with each sync job instead of keeping ten searches, and the record could re-read the mode from the locked bank (about 130 bits instead of about 300).
     - low
     - Not built. Listed as area.
     - None
   * - When a full queue holds an accepted burst past 2^31 samples, the queue's walker starts late and reads E - 1 as not yet arrived.
     - low
     - Not built. Listed.
     - None

Sync jobs and the acquisition pass
----------------------------------

A sync-word burst that waited behind a 2,048-point burst read its windows about 1,300 samples behind the live stream, and a due sync job then waited for the whole acquisition pass of a later 2,048-point burst, about 3,200 samples. The data job that waits for the word's result and the jobs behind it left the ring, and the burst was aborted. Two rules were planned: a due sync job goes inside a running pass once the pass has its search result, and a pass waits for the sync jobs of the burst in the plan half up to a deadline. One reviewer read the plan before its RTL and worked the ring ages of the plan-half burst at K = 1 to 5 with L = 31 and 255, a 2,048-point sync-word burst in the plan half, the pass's per-word check under repeated sync jobs, the fine window's budget, a rejected or poisoned search, a sync job due in the cycle of the decision, an abort and a soft reset during an inner sync job, and the tag queue. Those held. The faults below held and are fixed.

.. list-table::
   :header-rows: 1
   :widths: 24 8 30 38

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The reported input: A (N = 2,048, G = 512, two antennas), Y on the next sample (N = 64, K = 3, L = 31, 18 data symbols), W in A's mode once bank 0 is active again. Y's word 2 waits for W's whole pass and Y is aborted. K = 2, 4 and 5 abort Y the same way.
     - high
     - A due sync job goes inside a pass once the pass has its search result, and waits for a pass only between its start and its decision.
     - top.sync_pass (before the change 16 of its first 21 runs abort Y and 2 count a word missed that the model finds, and all pass after it), unit.framer sync_pass runs
   * - The first plan let every word of the plan-half burst that fell due during the search wait for the decision and then run back to back before that burst's end marker. With Y at K = 1, L = 31, R = 1 and 13 data symbols, W's copy 1 would then be read about 70 samples past its start check, and W lost.
     - high
     - A pass that is ready waits while the burst in the plan half has sync jobs left to issue, up to the arrival of c0 + N/2, from where it still catches up before c0 + N, so the search result does not move.
     - top.sync_pass rearm_*, behind_a_* and queue_x_* (W at or near the re-arm of a K = 1 burst, and a queued K = 1 burst between them). The reviewer's exact placement cannot be reached with two banks, because bank 0 is free again only about 2,000 samples after A. queue_x_n13_w16 aborts W before the change.
   * - The inner sync job could end through the feeder's one done, which the acquisition half takes as the end of the pass, and share the feeder's header, which sets the pass's lag addresses, so the fine estimate of W would be formed from the wrong sums.
     - high
     - The sync job has its own read engine (ok_framer_sync_read) with its own header, anchor, poison and done, and ``sync_running`` follows it. A checker asserts that the pass's done never comes while a sync job runs.
     - unit.framer sync_pass runs (an inner job poisoned, the pass poisoned after its search, the plan burst aborted during an inner job), framer checkers
   * - A sync response placed between a pass word and its lag word would overwrite the word that the lag product uses.
     - low
     - The sync request is placed only when no lag word is due, and its responses are tagged so that neither the products nor the search see them.
     - unit.framer sync_pass runs, whose lag sums are checked against the bench's own model of the fine window (a copy with the capture ungated fails the window-overlap run)
   * - A burst behind a two-antenna 2,048-point burst may lag by up to about 2,090 samples when copy 2 waits in the channel estimator, and its first word after the wait would then be read past the ring (a missed word, not an abort).
     - low
     - Not shown to occur with no backpressure, and not built. The deadline lets the words of the burst that holds the plan half run ahead of the search, but a burst that enters the plan half while a pass is undecided can still wait until the search result. Listed in the README's known issues.
     - None
