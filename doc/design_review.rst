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
     - A fixed 11-cycle search against T = ceil(R P / 256), with s0 and the first block registered and every compare behind the wrapper's output register. The LTS result comes exactly 35 cycles after the last beat.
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
     - Taken only with lane write enables on the RAM wrapper. Not built yet, so the channel estimator reads one element per cycle.
     - unit.chest.sync (one and four lanes, the four-lane product alone)
   * - Sync-word product still running when its draining bank becomes FREE (N = 64, G = 0, K = 1, L = 255).
     - low
     - Not fixed yet. Listed in the README.
     - None yet
   * - A detector sample in the metric pipeline when the active bank changes: bank 0 switched to bank 1 in mid-plateau, and the detection came at sample 1004 instead of 1007.
     - medium
     - Each sample carries its bank and the active flag, a sample whose bank changed before its decision fails.
     - unit.detect.inflight, unit.detect.bank
   * - Binary16 stages of the detector and the coarse estimator measured 41 to 54 gates deep.
     - medium
     - One pipelined binary16 library with at most 29 gates per stage in generic mapping.
     - unit.fp16.pipe, ``dv/unit/fp16/depth.tcl``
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
     - Not fixed. Listed in the README.
     - None yet. Reproduced in the reference model only.
   * - Late sync taps include samples of the next data symbol, so one refresh took the model's EVM from -46.8 dB to about -12 dB at L = 255.
     - medium
     - The timing chapter states the limit. Not fixed.
     - model.test (sync, sync_tracking)
   * - The LTS search window starts after copy 1 when the plateau fall comes late, so the search locks on copy 2 and the burst completes with wrong LLRs.
     - high
     - Not fixed. Listed in the README.
     - top.range/antennas
