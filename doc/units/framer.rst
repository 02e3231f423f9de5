Derotator and symbol framer
===========================

The framer (``ok_framer``) turns a detection into the timing plan of a burst and cuts the plan's jobs from the ring buffers. It has a plan sequencer and two read engines. The correlator feeder reads both antennas at once for the acquisition pass (the LTS search and the fine frequency estimate) and the sync-word correlations. The FFT feeder reads the FFT jobs, antenna 0 then antenna 1, and is the only source of FFT input. Each engine has a derotator that evaluates the one NCO phase function of the burst, so every job of a burst shares one phase reference.

The sequencer has two halves. The acquisition half follows the detector and runs the acquisition pass, which streams the LTS search and the lag-N products of the fine frequency estimate from just behind the live samples. The plan half issues the FFT jobs and the end marker. An accepted burst leaves the first half with its fine estimate through a hand-over queue of ``HANDOVER_DEPTH`` = 8 bursts, and the plan half takes the oldest one when it is idle, so the acquisition of new bursts can overlap the remaining jobs of earlier ones. Both LTS copies are read after the fine estimate and derotated by the coarse plus fine frequency, so the copies and the data symbols share one phase reference.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Port
     - Interface
     - Use
   * - clk, rst_n
     - logic
     - Clock and synchronous active-low reset
   * - cfg
     - ok_cfg_if.reader
     - Mode of the burst's bank, latched at detection
   * - acq
     - ok_acq_if.framer
     - Detection, plateau fall, timeout with ``corr_index`` and coarse rejection in, ``rearm`` and ``rearm_index`` out
   * - coarse
     - ok_phase_if.sink
     - Coarse frequency word of the burst
   * - loop_update
     - ok_phase_if.sink
     - Pilot-loop frequency step and sample slip, one per data symbol
   * - fft_ring, corr_ring
     - ok_ring_rd_if.reader
     - Read ports of the two engines
   * - corr
     - ok_corr_if.source
     - LTS search samples to the fine timing unit
   * - timing
     - ok_timing_if.sink
     - Search result and one result per sync word
   * - cir
     - ok_tap_if.sink
     - CIR change of a refresh word from the channel estimator (``WIDTH`` = ``DERO_W``)
   * - job
     - ok_job_if.source
     - FFT jobs, bubbles and end markers
   * - status
     - ok_status_if.framer
     - One-cycle event pulses with their values

Positions
---------

Every position is a 32-bit sample index, and every comparison between two positions is made on their difference taken as a signed 32-bit number. Sample s has arrived when ``wr_index - s > 0``. A window of length n that starts at W is complete when ``wr_index - (W + n) >= 0``.

Settings
--------

At ``acq.detect`` the framer latches ``burst_id``, ``bank`` and these fields of ``cfg.mode[bank]``: ``log2n``, ``two_ant``, ``guard`` (G), ``backoff`` (B), ``nsym``, ``freq_loop_en``, ``time_loop_en``, ``sync_len`` (L), ``sync_period`` (K) and ``refresh_period`` (R, where 0 is taken as 1). ``repeat_len`` (D) and ``fall_dwell`` are read at the plateau fall. N is 2^``log2n``. The settings stay in force for the whole burst. A burst with ``two_ant`` clear reads antenna 0 only.

Coarse words, search and sync results, loop updates and CIR sets are matched to a burst by ``burst_id`` alone. Ids wrap at 256, so two bursts with the same id have the end markers of 255 other bursts between them, and each of these is accepted by the FFT before the next burst takes the plan half. The FFT and the units behind it hold far fewer than 255 markers, and no correlator job starts while a sync result is owed, so nothing sent for the earlier burst can still reach the framer while the later one is open.

Burst sequence
--------------

#. ``acq.detect`` opens a burst. The framer ignores ``detect`` while the acquisition half holds a burst.
#. ``acq.fall`` gives the search start c0 = ``fall_index`` - ``fall_dwell`` - D - M, where M is the window margin of Search window. ``acq.timeout`` before the fall rejects the burst.
#. The coarse word fc is taken from the first ``coarse.valid`` whose ``burst_id`` matches, from the detection on. An ``acq.coarse_reject`` whose ``coarse_reject_id`` matches, from the detection on, rejects the burst instead, with no search. A rejection that carries another id is stale and is ignored. When neither has come in the ``COARSE_WAIT`` = 1,024 cycles that start with the cycle of ``acq.fall``, the burst is aborted (see End of a burst). A matching rejection or word in the last of these cycles is still taken, and a rejection in the same cycle as ``acq.fall`` or ``acq.timeout`` rejects the burst once.
#. Once the fall and the coarse word have been received, the acquisition pass starts as soon as the correlator feeder allows (Acquisition pass). It sends the LTS search, N + 63 samples from c0 on each antenna, to the fine timing unit on ``corr`` as the samples arrive. The search is derotated with the coarse anchor below, and its beats carry ``header.job_type`` = JOB_LTS_SEARCH, ``first`` on the first beat and ``last`` on the final one.
#. The search result with the matching ``burst_id`` decides. A poisoned search aborts the burst, and a rejected one rejects it. An accepted one whose first path lies more than the limit Z after c0 (``first_path`` - c0 > Z, see Search window) is rejected as well. Otherwise S1 = ``first_path``.
#. For an accepted burst the pass goes on until the fine window (Fine frequency) has been summed, and the fine estimate ff is formed. A poisoned read in this part aborts the burst.
#. When the plan half is idle, an accepted burst is handed over with ff, and the plan half runs the copy 1 job, the copy 2 job and the data jobs. A rejected or aborted burst leaves the acquisition half at once with its end marker owed (End of a burst).

Search window
-------------

The search covers candidates c0 to c0 + N - 1, and the unit finds copy 1 only when its start lies among them. The plateau test keeps passing for up to about D samples after the short training ends, longer over a multipath channel, and a sample that passes by chance inside the fall dwell restarts the dwell, so the fall comes late more often than early. Without a margin, a fall more than G + D + 1 samples late puts the start of copy 1 before c0 and the start of copy 2 in the window, and the burst would be decoded one LTS period late. The window therefore starts a margin M before ``fall_index`` - ``fall_dwell`` - D, and a first path in the last part of the window, which only a late lock on copy 2 or an early fall produces, rejects the burst:

.. math::

   M = \min\left(D, \lfloor (N - D - G) / 4 \rfloor\right), \quad
   Z = \lfloor (G + D + M + N) / 2 \rfloor

With the fall's first failing sample λ samples after the end of the short training, copy 1 starts at candidate G + D + M + 1 - λ. It is found for λ up to G + D + M + 1, and a lock on copy 2 is rejected for λ up to N + G + D + M - Z. An early fall of up to Z - (G + D + M + 1) samples is still accepted. For example, at N = 64, D = 16 and G = 8 the margin is 10 samples, the limit is 49, copy 1 stays in the window for a fall up to 35 samples late, and copy 2 is rejected up to 49. M never exceeds D, so the window starts no more than about 2D samples before the end of the short training and stays clear of samples taken while the gain settled. The mode rule D + G < N keeps M and Z defined. At N = 2,048 the search starts at most ``fall_dwell`` + 2D samples before the fall, so the first reads of the pass are far inside the ring even when the coarse word takes its full ``COARSE_WAIT``.

Timing plan
-----------

The plan is anchored at S1. Each FFT job reads a window of N samples per antenna.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Job
     - ``header.job_type``
     - Window start W
   * - LTS copy 1
     - JOB_LTS1
     - S1 - B
   * - LTS copy 2
     - JOB_LTS2
     - S1 + N - B
   * - data symbol m
     - JOB_DATA, ``symbol`` = m
     - W_m = S1 + 2N + m(N + G) + G - B + floor(m / K) L + sigma(m)

Here sigma(m) is the timing correction of symbol m, built from loop slips and sync words as described below, and the sync term is zero when L or K is zero. Jobs are issued one at a time in the order above, with the refresh jobs of sync words placed between data jobs as described in Sync words. A job starts when its window is complete, and each waits for the one before it to be accepted in full by the FFT. Copy 1 also waits for the fine estimate, data symbol m waits for loop update m - 2 when a loop is enabled, and it waits for the result of the sync word whose slot is m (Sync words). After the last data symbol and the results of every word of the burst comes an end marker with ``END_DONE``.

The plan ends at E = W + B + N for the last data symbol's window W, one past the last sample of that symbol. E is worked out at the hand-over from the layout above,

.. math::

   E = S1 + 2N + N_{sym}(N + G) + \lfloor (N_{sym} - 1) / K \rfloor L + \Sigma

where the sync term is zero when Nsym, L or K is zero and Σ is the correction decided so far. A found word with a nonzero shift counts from the cycle its result is taken until the correction of its data symbol is decided, and a slip from the cycle it is applied. E is known Nsym + 5 cycles after the hand-over. ``acq.rearm`` pulses in the cycle after the first cycle in which sample E - 1 has arrived and E is known, with ``acq.rearm_index`` = E + 16 (End of a burst). A burst that still waits in the hand-over queue when E - 1 arrives is re-armed there in the same way, with E worked out from its own search result Nsym + 5 cycles after it entered the queue and Σ = 0, because no correction is decided before the plan half takes a burst. The detector holds from a detection to its re-arm, so only the newest burst can be waiting for one. A burst taken by the plan half in the cycle of that re-arm is not re-armed again. The re-arm does not wait for the last data job to be issued, because the FFT can hold jobs back for longer than the gap to the next burst. A correction that is applied after the re-arm still moves the remaining windows but not the re-arm, which has already been given.

Sync words
----------

Sync words are on when L and K are both nonzero. Word w (w = 0, 1, ... within the burst) follows data symbol m_w = (w + 1)K - 1, and only when m_w < Nsym - 1, so no word follows the last data symbol and a burst has floor((Nsym - 1) / K) words. The word's first chip lies at V_w = W_(m_w) + B + N, so it moves with every correction applied to symbol m_w and with no later one.

Each word gets one correlation job on the correlator feeder. The job reads L + 63 samples per antenna from V_w - ``SYNC_LEAD`` on, with ``SYNC_LEAD`` = 16, so the plan position of the first chip is the job's beat 16. Both antennas are read in parallel, and antenna 1 is sent as zero when ``two_ant`` is clear. The job is derotated like an FFT job, from the anchor in force at its first sample, which is the anchor of data symbol m_w. Its beats carry ``header.job_type`` = JOB_SYNC_CORR and ``header.symbol`` = w, with ``first`` and ``last`` as for the search. The job is issued once data job m_w has been issued and sample V_w - 16 + L + 62 has arrived. No correlator job of either kind is issued while the result of the last sync job is still owed (``timing.sync_valid``), because the fine timing unit takes one job at a time. The acquisition pass of a later burst shares the correlator feeder with these jobs by three rules:

* A pass that is ready to start waits while the burst in the plan half still has sync jobs to issue, up to its deadline (Acquisition pass).
* A sync job that becomes due while a pass runs goes inside the pass once the pass has its search result, between its word reads (Ring reads).
* A sync job waits for a pass only between the pass's start and its search result, which comes 26 cycles after the last search beat, once sample c0 + N + 62 of the later burst has been read.

Word w takes effect at data symbol m_w + J, its slot. J depends on the mode alone and is the smallest j >= 2 with

.. math::

   A_j = j(N + G) + \lfloor (j - 1) / K \rfloor L \ge T_R, \quad
   T_R = 182 + \lfloor (1024 / \mathtt{SYNC\_LANES} + 110) / 4 \rfloor + \lfloor L / 4 \rfloor + \lfloor 2^a N / 4 \rfloor

with a = 1 when ``two_ant`` is set and 0 otherwise. A_j is the number of samples from the word's last chip to the last sample of data symbol m_w + j, and T_R bounds, in samples at the highest input rate, the time from the word's last chip to the end of its refresh job's FFT input (correlation, product and CIR set in the channel estimator, refresh job). The first two terms of T_R are the package constant ``SYNC_SLOT_BASE``, which the top-level checker uses too, and with ``SYNC_LANES`` = 4 they are 273. The second term counts the matrix product, the word phase and the decisions of the channel estimator (channel estimator chapter, Sync words). J is at most 4 for K = 1 and at most 6 in every mode, and it is 2 in every mode at N >= 256. Some values at N = 64, G = 0 with two antennas:

.. list-table::
   :header-rows: 1
   :widths: 20 20 20

   * - K
     - L
     - J
   * - 1
     - 31
     - 4
   * - 1
     - 255
     - 2
   * - 4
     - 31
     - 5
   * - 4
     - 255
     - 5
   * - 64
     - 31
     - 5
   * - 64
     - 255
     - 6

J is worked out at the hand-over from the settings latched for the burst, never from the staged bank. It starts at 2 with A_2 and steps j by one, adding N + G to A_j and also L whenever j is a multiple of K, until A_j >= T_R, one step a cycle.

The fine timing unit answers every word with one ``timing.sync_valid`` whose ``burst_id`` is the burst's and ``sync_word`` = w. Its ``sync_shift`` s_w (signed samples, positive meaning later) is measured against the placement V_w, which carries the correction r_w = sigma(m_w). The unit reports a shift under ``SYNC_DEAD_ZONE`` = 2 samples in size as 0. A found word with a nonzero shift sets the correction of data symbol m_w + J to r_w + s_w instead of adding to it. This replaces, for that symbol, the slip of loop update m_w + J - 2 and the change of any earlier word, which the measurement already contains, and later symbols add their own corrections to the new value. Without this rule a word placed before an earlier word's change takes effect would measure the same offset again, and the windows would swing. When ``time_loop_en`` is set, the word is taken only when r_w + s_w differs by two samples or more from sigma(m_w + J - 1) plus the slip of update m_w + J - 2, and the loop's value is kept otherwise, so that the loop and the words do not undo each other's single-sample steps. A word that is not found, and a found word with a shift of 0, change nothing in the timing: sigma(m_w + J) is sigma(m_w + J - 1) plus the planned slip. A found word with a shift of 0 still counts as found for the channel. Data job m_w + J waits for the result of word w, as it waits for a loop update. A result whose ``burst_id`` does not match the burst in the plan half is ignored.

A word whose slot lies past the last data symbol (m_w + J > Nsym - 1) decides nothing. After the last data job the plan takes the results of these words in word order before it sends the end marker.

A real move of the signal at word w is corrected only from symbol m_w + J, so symbols m_w + 1 to m_w + J - 1 are read with the move, up to five of them at N = 64. With the dead zone the words do not correct a move of one sample. When ``time_loop_en`` is clear, only the back-off then absorbs it, so a sync-word mode with the time loop off needs ``backoff`` >= 1, which the register file checks at commit. The word's first path and the search's are found by the same rule on different correlations, so the fine timing unit reports a shift only when the word's peak, measured against the search, moves the same way (fine timing chapter, First path and shift). A word that both place two samples or more off on a static channel still moves the windows, until the timing loop slips back (loop on), or for the rest of the burst (loop off). The word's taps are taken from its own reference lag, so they are not moved with it.

After a word was taken at its slot, the slip of update m_w + J - 1, which is due at data symbol m_w + J + 1, is dropped when it has the sign of the word's change of the windows (the SHIFT it reports). Such a slip answers the movement that the word has already corrected, and applied it would read symbol m_w + J + 1 one sample late. A dropped slip moves no window, counts as zero when a word whose slot is that data symbol is compared with the loop's correction, and is not counted in the slip status. A slip of the other sign is applied. The loop is not told of the drop, so it can still send one slip the other way and return it two updates later, which reads one symbol one sample early, inside the guard. The word reference r_w is held per word from the word's sync job to its slot, and up to J of them are live at once (K = 1), so the correction register and eight references are kept. They are cleared at every hand-over and by reset.

Found words are counted per burst (f = 1, 2, ...). Found word f is a channel word when (f - 1) mod R = 0. The first channel word is the baseline of the channel estimator's averaging and gets no refresh. Every later channel word whose slot is a data symbol gets one refresh job, which runs after data job m_w + J - 1 and before data job m_w + J. The job waits for the word's CIR set on ``cir`` and then, like every FFT job, for a reorder bank, so no symbol is dropped while it waits. The following data jobs wait behind it, and a wait long enough to push their windows out of the ring aborts the burst by the rules in Overrun. When the slot lies past the last data symbol, the framer takes the word's CIR set and drops it, and no refresh job is run.

The sets of later channel words can arrive while an earlier set waits for its slot. The framer holds one set, and the channel estimator holds the next with ``cir.ready`` low, so the sets queue in word order. Data job m_w + J - 1 waits only for words before w, so the queue cannot deadlock. With K = 1 and J of 3 or more the framer holds the set of word w while the product of word w + 1 runs, so an abort in that time finds a set held and the next one being formed. A held output stream can bring the burst to that state and then overrun the ring, because the FFT keeps taking data jobs for a while after the stream stops, and the sync jobs that follow them still run. The taps of a later word then wait in the fine timing unit at the abort, and the end marker waits for them (End of a burst).

A CIR set is 32 beats, tap 0 first and ``last`` on tap 31, with ``header.burst_id`` and ``header.symbol`` = w of its word. Tap t of antenna a is d_a(t) = (``value[a][0]``, ``value[a][1]``) as real and imaginary part. ``cir.ready`` is high while the framer holds no set. A set is kept when the plan half holds a burst with its ``burst_id`` and has not yet run the refresh of word w, and is dropped otherwise. A held set is also dropped once the last data job has been issued, and when the burst is aborted (after a refresh job that has started has been sent), so ``cir.ready`` rises again and neither the channel estimator nor the fine timing unit is left stalled.

The refresh job is N samples of antenna 0 and then, when ``two_ant`` is set, N samples of antenna 1, neither read from the ring nor derotated. Position n (0 to N - 1) of antenna a carries d_a(t) when n = (B - ``SYNC_PRE_TAPS`` + t) mod N for a tap t, with ``SYNC_PRE_TAPS`` = 2, and zero elsewhere. Tap t is the correlation at lag r - 2 + t for the word's reference lag r (fine timing chapter, First path and shift), so tap 2 sits where the first path lies in a data window and taps 0 and 1 carry a path up to two samples before it. The beats carry ``header.job_type`` = JOB_SYNC_REFRESH, ``header.symbol`` = w, ``last`` = 0 and ``index`` = n.

A soft reset clears the framer with the rest of the datapath, so no half job is left on any port. An abort never cuts a job short either. A correlation job that has started is sent to its last beat, and a refresh job that has started is sent in full. A correlation or refresh job that has not started when the burst is aborted is dropped, and a CIR set that arrives for it later is dropped. A poisoned sync job does not abort the burst. The fine timing unit answers it as a word not found, so it changes neither the timing nor the channel and is counted as a missed word, and the data jobs before and after it are checked by their own reads. Whether a data job leaves clean therefore never depends on when the sync job was read. Whether a sync job is poisoned does depend on when it is read, as for every overrun, so a test that lets the ring overrun takes the missed words from the poisoned reads it sees on the correlator feeder's ring port.

NCO phase function
------------------

Phases and frequencies are 32-bit words in turns times 2^32, and all phase arithmetic is modulo 2^32. The phase function of a burst is kept as one anchor (index A, phase P_A, frequency f):

.. math::

   \mathrm{phase}(n) = P_A + f \cdot (n - A) \bmod 2^{32}

where n - A is the signed 32-bit difference. The anchor is rewritten at the sample where an update takes effect, and a job uses the anchor in force at its first sample W.

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Update
     - In force from
     - New anchor
   * - coarse
     - the LTS search
     - A = c0, P_A = 0, f = fc
   * - fine
     - LTS copy 1
     - A = S1 - B, P_A = phase(S1) - (fc + ff) B, f = fc + ff, where phase(S1) is taken from the coarse anchor
   * - loop update m
     - data symbol m + 2
     - A = W_(m+2), P_A = phase(W_(m+2)) from the previous anchor, f = f + step

The fine anchor keeps the phase continuous at S1 and is in force for both LTS copies and the data symbols, so they share one phase reference and the channel estimator combines the copies with no rotation. Every job, sync jobs included, evaluates its start phase from the anchor in force at its first sample and never from the phase reached by the job before it. A sync job's start phase and frequency are evaluated when data job m_w is issued and kept with the pending job, so a later anchor does not change them while the job waits for the correlator feeder.

Derotator
---------

Each sample x of a job at index n is multiplied by e^(-j 2 pi phase(n) / 2^32). The job's start phase phase(W) is computed from the anchor, and the phase then steps by f for each sample, restarting at phase(W) for antenna 1. The correlator feeder rotates both antennas of a beat by the same phase. The search job starts at phase(c0) = 0.

The phase is rounded to 1/1024 of a turn, k = (phase >> 22) + bit 21 of phase, modulo 1024. The sine table has 257 entries T(i) = round(32767 sin(2 pi i / 1024)), i = 0 to 256. With q = k mod 256, the coefficients are

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - k div 256
     - C (cosine)
     - S (sine)
   * - 0
     - T(256 - q)
     - T(q)
   * - 1
     - -T(q)
     - T(256 - q)
   * - 2
     - -T(256 - q)
     - -T(q)
   * - 3
     - T(q)
     - -T(256 - q)

The output (``dero_t``) is

.. math::

   y_{re} = \mathrm{sat}\left(\lfloor (x_{re} C + x_{im} S + 2048) / 4096 \rfloor\right), \quad
   y_{im} = \mathrm{sat}\left(\lfloor (x_{im} C - x_{re} S + 2048) / 4096 \rfloor\right)

where sat limits to -32,768 to 32,767. The output is the rotated sample scaled by 8 (less 1/32768), so a full-scale input never reaches the limits. The products are formed by ``ok_cmul`` with SHIFT = 12.

Acquisition pass
----------------

The acquisition pass reads the ring on the correlator feeder one ring word at a time, word j holding samples 4j to 4j + 3 of both antennas, from the word that holds c0 on. A word is requested once its last sample has arrived, and once the word holds a sample at c0 + N or later, the word that lies N samples earlier is requested right after it. Samples of the first word before c0 are read but neither sent nor summed. The words are taken in order, so the pass runs a few samples behind the live stream whenever the ring port serves it without waiting. After a wait it catches up by three words per 16 cycles while it reads the search alone, and by one word per 16 cycles once it reads two words per sample group.

The pass starts once the fall and the coarse word have been received, no sync job is due and no sync result is owed. While the burst in the plan half still has sync jobs to issue, words whose slot lies past its last data symbol included, the pass also waits until its deadline, the arrival of sample c0 + N/2. Those words then run ahead of the search instead of waiting for its result. A pass that starts at c0 + N/2 is caught up with the stream before c0 + N, so this wait does not delay the search result.

Samples c0 to c0 + N + 62 form the search. They are derotated and sent on ``corr`` as they are read, so the search result comes a fixed time after its last sample instead of after a read of the whole window.

From group N/4 on, every sample k of the pass is multiplied with the sample N before it, on raw (not derotated) samples of both antennas, and the products are summed in order:

.. math::

   p(k) = \sum_{a} r_a(k) \, r_a^*(k - N), \qquad
   Q(k) = \sum_{j = c0 + N}^{k} p(j), \quad Q(c0 + N - 1) = 0

Antenna 1 is left out when ``two_ant`` is clear. Q is kept modulo 2^40 per part, and every sum from Q(c0 + N) to the end of the word that holds c0 + N + 63 (64 to 67 sums) is also written to a history. After that word the pass waits for the search result. A rejected or poisoned search ends it. For an accepted search the pass takes Q(F - 1) and Q(F + W - 1) of the fine window below. Q(F - 1) is 0 when S1 = c0. Otherwise each is taken from the history when it lies there and when the pass reaches it when it does not, and the pass goes on up to the word that holds F + W - 1. The pass ends once its reads have drained, and not before the last beat of a sync job that runs inside it.

The history (``ok_ram_2p``, 128 words of 80 bits) is what lets the first path lie at the start of the search window at N = 64. The window of copy 2 then begins before S1 is known, and at N = 64 it has ended too.

Fine frequency
--------------

The fine estimate is the angle of the lag-N product over the fine window, W samples of copy 2 from F = S1 + N:

.. math::

   Z = Q(F + W - 1) - Q(F - 1) = \sum_{a} \sum_{n = F}^{F + W - 1} r_a(n) \, r_a^*(n - N)

   W = \min\left(N, \; 32 \left\lfloor \left(3880 - \lfloor (2^a N + 64) / 4 \rfloor - N - B\right) / 32 \right\rfloor\right)

with a = 1 when ``two_ant`` is set and 0 otherwise. Z is exact, and its parts fit in 40 bits. W is N at every size but 2,048, where copy 1 must still pass the start check of its job (Overrun) when it is read after the estimate. The term 3,880 is ``RING_SPAN`` less 212 samples. Of these, 64 cover the time from the last sample of the window to the first request of copy 1, and 148 cover a sync job of the previous burst that becomes due as the pass ends and then holds the hand-over for its read and result (up to 255 + 63 beats and about 260 cycles).

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - N = 2,048
     - B = 0
     - B = 256
     - B = 512
   * - two antennas
     - 768
     - 512
     - 256
   * - one antenna
     - 1,280
     - 1,024
     - 768

Z is scaled for the CORDIC by an arithmetic right shift of both parts by s bits. Let h be the position of the highest set bit of (Re Z or its complement when negative) OR (Im Z or its complement when negative). Then s = h - 14 when h >= 15 and s = 0 otherwise. The shifted parts are the 18-bit inputs x and y of ``ok_cordic`` (IN_W = 18, ANGLE_W = 16, other parameters at their defaults), which returns the angle a in units of 2^-16 turn. The estimate is formed once per burst, so the framer runs the 16 vectoring iterations of ``ok_cordic`` on one iteration stage, one iteration a cycle (``ok_framer_angle``). The pre-rotation, the iterations and the rounding are those of ``ok_cordic``, so the angle and its latency of 18 cycles are the same. An input of x = y = 0 gives the angle 0, as in ``ok_cordic``. A new input is not taken while an angle is being formed, which never happens because the next estimate belongs to the next burst, and the acquisition half waits for the angle once it has started one, so no angle is left without its burst. Reset clears the angle in progress. Then, modulo 2^32,

.. math::

   \rho = a \cdot 2^{16} - fc \cdot N, \quad
   ff = (\rho + N / 2) \gg \log_2 N

with ρ and the shift taken as signed (arithmetic). The result is unambiguous for a residual frequency below 1/(2N) of the sample rate. When the ring port serves the pass without waiting, ff is ready at most 40 cycles after the search result when both sums lie in the history, and at most 64 cycles after the arrival of sample F + W - 1 otherwise. ``status.fine_valid`` pulses with ``fine_freq`` = ff when the plan half takes the estimate, before the copy 1 job is issued.

FFT feed
--------

The FFT feeder drives ``job`` with three kinds of beat.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Beat
     - Content
   * - sample
     - ``bubble`` and ``marker`` low, ``antenna``, ``index`` and the derotated ``sample``. ``first`` is set on the first beat of the job (antenna 0, index W) and ``last`` on its final beat.
   * - bubble
     - ``bubble`` high, sent whenever no sample or marker is ready, so the FFT can flush its last job
   * - marker
     - ``marker`` high, ``header.job_type`` = JOB_END, ``end_kind`` and ``symbol`` = the number of clean data jobs sent

A job is N samples of antenna 0 in index order, then N samples of antenna 1 when ``two_ant`` is set. A refresh job has the same shape with the content given in Sync words. Every beat holds its payload until ``ready`` is high, a bubble included. The FFT raises ``ready`` for the first beat of a job once it has reserved a reorder bank and keeps it high to the job's last beat. ``valid`` can be low between beats of a job while the ring catches up, but no bubble or marker is placed between the first and last beats of a job. The second beat can lag the first by several cycles while the head read is still arriving, and ``valid`` is low meanwhile. Before a job whose ``log2n`` differs from that of the previous job, the feeder waits until 2^(previous log2n) + 64 bubbles have been accepted since the last sample beat of the previous job, counting the bubbles sent while no job was ready.

The header of a job carries ``burst_id``, ``bank``, ``job_type``, ``symbol`` (zero for the copies), ``log2n``, ``two_ant``, ``last`` (set on every beat of the last data symbol) and ``poison``.

Ring reads
----------

The FFT feeder reads a job in up to three requests: 20 to 23 samples of antenna 0 from W, as many as end on a ring word boundary, then the rest of antenna 0 once the first beat has been accepted, then N samples of antenna 1 from W. The head ends on a word boundary so that the rest starts on a whole word, because a request that starts inside a word can leave a gap after its first word and stall the job. A request is made as soon as the ring port takes it, so the antenna 1 request and the head of the next job queue behind the reads in progress, and up to four requests can be outstanding. The derotated samples pass through a buffer of 44 beats, which holds the head of one job behind the tail of the one before. The buffer keeps the sample and the flags of each beat but not its index. The window start W of each issued job (0 for a refresh job) is queued with its header, two deep, because the buffer can hold the tail of one job and the head of the next. The output loads the index with W on the first sample beat of each antenna and adds one, modulo 2^32, on every later sample beat. Bubbles, markers and a beat that waits for ``ready`` leave it unchanged. The correlator feeder reads the acquisition pass in requests of four samples with both antennas, making each as soon as the ring port takes it, so the requests of the pass queue behind those in progress. It reads a sync word in one request of L + 63 samples with both antennas. Inside an acquisition pass that has its search result, that request is placed between two of the pass's word requests, never between a word and the word N samples before it, and the pass's requests resume in the cycle after it has been taken. The responses come back in request order and are tagged, so the samples of the sync job reach only the derotator and ``corr``, with the job's own header, anchor and poison, and the pass's products, sums and history never see them. The pass loses up to L + 63 beats of ring reads to each such job and catches up afterwards. Both engines read antenna 1 only when ``two_ant`` is set.

Overrun
-------

A job is read only if its first sample will still be in the ring when its last read is made at the highest input rate. At its first request the job is poisoned when

.. math::

   (\mathtt{wr\_index} - W) + \lfloor (R + 64) / 4 \rfloor > 4092

where R is the number of samples the job reads (N or 2N for an FFT job, L + 63 for a sync word) and 4,092 is ``RING_SPAN``. The acquisition pass applies the same rule to every request, with W its first sample and R = 4. A read with ``rsp_overwritten`` set poisons its job too. A poisoned FFT job is still sent in full. ``header.poison`` is set from the first poisoned beat to the end of the job, so the last beat of a poisoned job always has it. A read that is overwritten after the first beat has left can only be flagged on later beats, so the consumer must treat a job as poisoned when any of its beats has ``header.poison`` set. The burst is then aborted. The plan issues no further job, an end marker with ``END_ABORT`` follows (End of a burst), and ``status.overrun`` pulses when the overwritten read or failed start check is seen. A poisoned sync job gives no pulse. A job that was issued before the abort decision is still sent in full, and every FFT beat after the first poisoned beat of an FFT job of the burst carries ``header.poison`` up to the end marker. The end marker's ``symbol`` counts the data jobs sent without poison. ``acq.rearm`` follows the marker unless the burst was re-armed at its plan end. A poisoned read of the acquisition pass aborts the burst in the acquisition half. A poisoned sync-word read does not abort it (Sync words). A sync job inside a pass and the pass are each poisoned by their own reads only. Jobs already sent are not affected.

Loop updates
------------

When neither ``freq_loop_en`` nor ``time_loop_en`` is set, loop updates are ignored and never awaited. Otherwise each ``loop_update`` with the burst's ``burst_id`` is queued, and data job m (m >= 2) waits for the update with ``symbol`` = m - 2. Its ``freq`` is the frequency step, used only with ``freq_loop_en``, and its ``slip`` (-1, 0 or +1) is used only with ``time_loop_en``. The slip moves window m and every later window by that many samples, unless a sync word decided at window m replaces it (Sync words). The new anchor is placed at the moved window start. Updates for symbols past the last data job are dropped.

End of a burst
--------------

Every burst gets exactly one end marker, and ``acq.rearm`` pulses once per burst.

.. list-table::
   :header-rows: 1
   :widths: 28 18 54

   * - Event
     - ``end_kind``
     - Status and re-arm
   * - all data jobs sent
     - END_DONE
     - ``acq.rearm`` at plan end
   * - timeout before the fall, coarse rejection, search rejected, or first path past Z
     - END_REJECT
     - ``status.reject`` at hand-over, ``acq.rearm`` at the re-arm sample below
   * - poisoned search
     - END_ABORT
     - ``status.overrun`` at hand-over, ``acq.rearm`` at the re-arm sample below
   * - poisoned read of the pass after the search
     - END_ABORT
     - ``status.overrun`` at hand-over, ``acq.rearm`` when the burst leaves the acquisition half
   * - overrun in the plan half, not yet re-armed
     - END_ABORT
     - ``status.overrun`` at the decision, ``acq.rearm`` after the marker is accepted
   * - overrun after the re-arm at the plan end
     - END_ABORT
     - ``status.overrun`` at the decision, no further ``acq.rearm``
   * - no coarse word ``COARSE_WAIT`` cycles after the fall
     - END_ABORT
     - no status pulse, ``acq.rearm`` when the burst leaves the acquisition half

A burst that is rejected or aborted in the acquisition half leaves it as soon as the outcome is decided, and its end marker enters the hand-over queue. Accepted bursts and markers share the queue in the order of their detections, and the plan half takes each marker as that burst's hand-over. While the queue is full, a burst whose outcome is decided stays in the acquisition half, and its re-arm waits until it has left.

An end marker of any kind is issued only while no sync result is owed. A found word's result is given in the cycle after the channel estimator accepts its tap 31, so every tap of the burst has been accepted on ``sync_taps`` before the marker is issued, and the marker reaches the channel estimator later still, through the FFT. The fine timing unit has also finished the job that read the burst's bank, so the marker cannot free a bank that is still being read. For END_DONE the results of all words have been taken anyway. After an abort the marker can wait for a correlation job that was issued before the decision: the rest of its L + 63 beats, the 244 cycles of its result and every cycle in which one of its taps waits for the channel estimator. The framer drops every CIR set that arrives meanwhile, so the channel estimator can send its changes and take the waiting taps. No correlator job is issued during the wait.

Every re-arm names the first sample that the detector decides after it, so that the detector resumes at the same sample whatever the back end is doing and at every sample rate. With each ``acq.rearm`` pulse the framer drives ``acq.rearm_index`` = X + ``REARM_LEAD``, with ``REARM_LEAD`` = 16, where X is the re-arm sample of the burst below. An outcome with no re-arm sample gives ``wr_index`` + 16 of the cycle before the pulse instead. ``acq.rearm_index`` is valid only in the cycle of the pulse. The detector ends its wait on the live beat of the sample before the index, and a bank that becomes active at the re-arm is in force from the index on (burst detector chapter, Re-arm).

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Outcome
     - Re-arm sample X
   * - all data jobs sent
     - E (Timing plan)
   * - timeout before the fall
     - T + 1, where T is ``acq.corr_index`` in the cycle of ``acq.timeout``
   * - coarse rejection
     - ``fall_index`` + 48, or none when the rejection comes before the fall
   * - search rejected, first path past Z, or poisoned search
     - c0 + N + 95
   * - other aborts
     - none

For a coarse rejection or a search outcome, ``acq.rearm`` pulses in the cycle after the first cycle in which sample X - 1 has arrived (``wr_index`` - (X - 1) > 0, so the ring word that holds X - 1 is complete) and the burst has left the acquisition half. After a timeout, and for an outcome with no re-arm sample, it pulses in the cycle after the burst leaves the acquisition half, or as the table of events gives.

The lead keeps the pulse ahead of the live beat of sample X + 15. The ring word that holds X - 1 is complete at most 22 cycles after the strobe of its last sample, which lies at most 3 samples after X - 1, so the pulse leads that live beat by at least 13 sample periods less 18 cycles (34 cycles at 20 MSps). After a timeout the pulse comes at most 4 cycles after ``acq.timeout``, when no marker is owed, which is 38 cycles after the live beat of T and 26 cycles ahead of that of T + 16 at 20 MSps. At the highest input rate a coarse rejection is decided at least 80 cycles and a search outcome at least 64 cycles before the ring word that holds X - 1 is complete.

The pulse comes after the live beat of X + 15 only when the burst cannot leave in time: the hand-over queue is full, or a sync job of the previous burst held the correlator feeder and the search came late. The detector then resumes from a sample that depends on the back end (burst detector chapter, Re-arm).

For a burst that ends in the acquisition half, the framer keeps the arrival of X - 1 once seen while the burst waits to leave, so that a wait of more than half the index range cannot hide it. When ``wr_index`` - (X + 16), as a signed 32-bit number, is 2^30 or more or below -2^30 at the pulse, the index is ``wr_index`` + 16 instead of X + 16, so the detector is never given a sample that reads as lying in the future.

A burst keeps the plan half until its end marker has been accepted. After the re-arm at the plan end, the acquisition half can take the next detection, run its acquisition pass and put the result into the hand-over queue while the FFT still holds jobs of the old burst. FFT jobs therefore stay in sample order, and the next burst's jobs follow the old burst's end marker. The next burst's copy 1 job waits for the hand-over, so a long hold can push it out of the ring. The next burst is then aborted by the rules in Overrun. Gap between bursts gives the gap from which the hold costs no latency.

Status
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Signal
     - Meaning
   * - timing_valid, first_path, peak_index, peak_magnitude
     - Accepted burst handed to the plan half, first_path = S1, with the peak index and magnitude of its search result
   * - fine_valid, fine_freq
     - Fine estimate sent, fine_freq = ff
   * - reject
     - Burst rejected
   * - overrun
     - Burst aborted on a ring overrun
   * - slip
     - The loop slip (-1, 0 or +1) in the cycle it is applied to a window, zero in every other cycle and for a slip that a sync word replaced
   * - sync_valid, sync_found, sync_shift
     - One pulse per word of the burst in the plan half, in the cycle after the correction of data symbol m_w + J is decided, or after the word's result is taken when its slot lies past the last data symbol. ``sync_shift`` is the change the word applied to the windows (r_w + s_w - sigma(m_w + J - 1)), and zero for a word not found, a word with a shift of 0, a word left to the loop, or a word whose slot lies past the last data symbol. ``sync_found`` and ``sync_shift`` are zero when ``sync_valid`` is low.

Reset
-----

Reset returns both halves and both engines to idle, drops any burst in flight, the hand-over queue, any CIR set held, any pending sync job and any fine angle in progress, and clears the loop-update and sync-result queues. ``job.valid``, ``corr.valid``, ``acq.rearm``, ``cir.ready`` and every status pulse are low during reset, and ``cir.ready`` stays low in the first cycle after it. The feeder starts offering bubbles at the first clock edge that samples ``rst_n`` high, and a detection is taken from that edge on.

Latency
-------

A data job is issued as soon as the reads of the job before it have all been requested, so the plan's own steps overlap the reads in progress. When the windows are already in the ring and the FFT takes every beat, the first beat of a job follows the last beat of the job before it in the next cycle, and the beats of a job leave in 2N consecutive cycles. The framer unit test checks both (run ``back_to_back``). When a job waits for its window, its last beat leaves at most 150 cycles after the cycle in which the window's last sample arrived, at N = 64 with both antennas (run ``latency``, 2N = 128 of them carrying samples). The rest is the arrival check, the phase evaluation, the ring latency, the derotator and the output register.

Data symbol 0 is the tightest case. At N = 64, G = 0, two antennas and 20 MSps, with t = 0 the cycle in which the last sample of copy 2 arrives, data symbol 0 is complete at t = 256 and its last LLR is due by t = 768. The first path at the start of the search window is the worst case for the framer, because its search result comes last. The budget of the chain is:

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Step
     - Cycle
   * - search result, first path at c0
     - 40
   * - fine estimate ready
     - 80
   * - copy 1 job issued, after the hand-over and two phase evaluations
     - 100
   * - last beat of data symbol 0, after the head read and the 384 beats of three jobs
     - 496
   * - FFT, pilot pass, equalizer, demapper and packer
     - 754

The pass starts with the coarse word, about 104 cycles after the strobe of the fall sample, and by then it is fall_dwell + D + M samples and about 26 more behind the live stream. It catches up while it reads the search alone, so the budget holds at N = 64 and G = 0 when fall_dwell + D + M is at most 44 samples, and less with G above 0. Every further sample delays the search result, and data symbol 0, by about 4 cycles at 20 MSps. The implementation chapter holds the measured figures of every stage.

Gap between bursts
------------------

The jobs of a new burst follow the end marker of the previous one, and a change of size first drains the engine, so a new burst that starts in the tail of a large one waits at its hand-over. Its copy 2 also waits in the channel estimator until the data beats of the previous burst's last symbol have been forwarded, which happens only once the pilot tracker has posted that symbol. Its data are still received in full as long as copy 1 stays in the ring, but the latency of its first data symbols grows by the wait. With no backpressure both waits are over

.. math::

   T = \max\left(2^{a'} N' + \delta (N' + 64) + 300, \; 4 N' + 500, \; \sigma (L' + 520 - 4(N' + G'))\right)

cycles after the last sample of the previous burst has arrived, where N', G', L' and a' are the size, guard, word length and antenna flag of the previous burst, δ is 1 when the two sizes differ and 0 otherwise, and σ is 1 when the previous burst has sync words and 0 otherwise. The first term is the previous burst's last job, end marker and drain in the FFT feeder. The second bounds the time until its last data symbol has left the back end, which top.latency measures at most 4N' + 150 cycles for the later symbols at every size. The third is the last sync word's read and result, which the end marker waits for. The latency target holds for the new burst when the last sample of its fine window arrives T cycles or more after the last sample of the previous burst, which at 20 MSps is T/4 samples (2,173 samples after a 2,048-point burst, 1,149 after a 1,024-point burst, 189 after a 64-point burst of the same size). A burst whose fine window ends earlier keeps all its LLRs, and only its latency is over the target. LLRs leave in burst order, so a burst that waits also delays the bursts behind it. The wait of burst b is at most

.. math::

   w_b = \max\left(0, \; w_{b-1} + T_b - \Delta_b\right)

cycles, where T_b is the gap above for the burst before it, Δ_b is the number of cycles from the last sample of the burst before it to the last sample of burst b's fine window, and w_(b-1) is the wait of the burst before it, zero for a burst that met the rule. Every data symbol of burst b then leaves within 8(N + G) + w_b cycles of its last sample. The target therefore holds for a burst whose previous burst met it, and it is missed by a burst inside the gap and by every burst behind a burst that waited, until the waits come back to zero. For 64-point bursts of 4 repeats of D = 16, G = 0 and one data symbol behind a two-antenna 2,048-point burst, the first one 0 to 3 samples after it waits up to 7,924 cycles, so its data symbol 0 leaves within 8,436 cycles. The bound is loose for a chain of short bursts, because T counts the whole back end of the burst before, while the jobs of the next burst overlap it. In such a chain each later burst waits about the FFT and back-end time of the bursts ahead of it less the time between arrivals. Up to eight bursts wait in the hand-over queue and one more in the acquisition half, which holds 64-point bursts of 5 repeats of D = 16 and one data symbol, 4 samples apart, behind a two-antenna 2,048-point burst (top.gap chain runs).
