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
     - unit.chest (sync). The lag bank and the refresh jobs in the framer are not built.
   * - N = 64, G = 16, back-off 8: smoothing across the window phase ramp scaled the estimate by 0.647.
     - high
     - The known ramp is removed before the FIR and restored after it.
     - unit.chest (smooth, smooth_full_rate, large, sizes)
   * - N = 64, G = 0, L = 255: correlating the sync word after it arrived delayed the next symbol's last LLR to about 880 cycles against 512.
     - high
     - A second read engine correlates both antennas alongside the FFT feeder. Corrections take effect from the second symbol after the word.
     - Not covered: the sync correlation is not built.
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
     - unit.framer (loops, loops_wrap, words_loops). The sync correlation itself is not built.
   * - N = 2,048, G = 512, paths at 0 and 100 samples: a refresh from 32 taps erased the second path from the store.
     - high
     - The averaged taps are kept with the first word as the baseline, and only their change since the last refresh goes through the FFT and is added to the store.
     - unit.chest (sync). The framer's refresh jobs are not built.
   * - A soft reset while a symbol was half sent dropped tvalid before the handshake and left the symbol without tlast.
     - high
     - The output stage is outside the soft reset. It keeps a stalled beat, closes an open symbol with one ABORTED beat carrying tlast, and goes idle.
     - unit.packer (soft-reset close-out), top.resets (soft)
