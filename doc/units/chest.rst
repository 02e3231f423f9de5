Channel estimator
=================

The channel estimator (``ok_chest``) turns the FFT bins of the two long training copies into the working channel estimate that the equalizer reads. It forms a least-squares estimate per copy and antenna, averages the copies, and estimates the noise variance and SNR from their difference in the same pass. Optional frequency-domain smoothing is applied before the estimate is stored. Later in the burst, sync words refresh the estimate: the unit turns each word's correlations into a channel impulse response (CIR), averages it across the burst, and sends the change to the framer, whose refresh job brings it back through the FFT to be added to the store. Data jobs and end markers pass through the unit unchanged on their way to the equalizer.

The unit holds two memories, each of ``NMAX`` = 2,048 words of 64 bits through ``ok_ram_sp``. The copy store holds copy 1 of both antennas while the long training is processed. The working store holds the estimate of both antennas that the equalizer reads. A word holds antenna 0 in bits [31:0] and antenna 1 in bits [63:32], and each antenna holds a binary16 real part in its upper half and a binary16 imaginary part in its lower half. Copy 1 is written to the copy store only, so it can be processed while the equalizer is still reading the working store for the previous burst.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 18 62

   * - Port
     - Interface
     - Use
   * - clk, rst_n
     - logic
     - Clock and synchronous active-low reset
   * - cfg
     - ok_cfg_if.chest
     - Mode of the burst's bank, the LTS value port and the sync-matrix port
   * - fft_bins
     - ok_bin_if.sink
     - Bins and markers from the FFT
   * - sync_taps
     - ok_tap_if.sink
     - Correlations of each sync word
   * - cir
     - ok_tap_if.source
     - Change of the averaged CIR, one set per refresh
   * - data_bins
     - ok_bin_if.source
     - Data jobs and markers to the equalizer
   * - store
     - ok_store_rd_if.store
     - Read port of the working store
   * - status
     - ok_status_if.chest
     - SNR and noise variance

Job handling
------------

Beats are taken from ``fft_bins`` in order, and each is handled by its header.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Beat
     - Handling
   * - marker
     - Forwarded unchanged, but waits until no store update is in progress
   * - JOB_DATA
     - Forwarded unchanged, but the first beat waits until no store update is in progress
   * - JOB_LTS1
     - Copy 1 least squares, written to the copy store
   * - JOB_LTS2
     - Copy 2 least squares, combining, noise and SNR, smoothing, written to the working store
   * - JOB_SYNC_REFRESH
     - Added to the working store
   * - any other job
     - Consumed and discarded

The mode of the bank named in the header is latched at the first beat of every copy-1 job, and at the first beat of a copy-2 job when no LTS job has started since reset. The unit uses LOG2N, TWO_ANT, BACKOFF, SMOOTH_EN, SMOOTH_COEF and LTS_USED_RECIP of the latched mode. The burst id plays no part, because ids wrap at 256 and two bursts with the same id can follow each other on the same bank with other settings.

A job that writes a store (JOB_LTS1, JOB_LTS2 or JOB_SYNC_REFRESH) starts only when the store update of the job before it has completed. Once an LTS job has started, its beats are accepted at one per cycle with ``ready`` high, and the job's last beat is the one with ``last`` set. The update is complete when every store write of the job has been made and, for copy 2, the noise variance and SNR are final. Copy 2 and a refresh job start only when two conditions hold:

* no beat is waiting in the forwarding buffer;
* at least ``STORE_GUARD`` = 16 cycles have passed since the last beat was accepted on ``data_bins``.

The beats of a refresh job are accepted every other cycle, so the read and the write of the store for one bin never meet those of the next.

A data beat or marker is forwarded only while no update is in progress, so store writes and equalizer reads never overlap. The equalizer must make its store request for a bin no later than ``STORE_GUARD`` cycles after it accepts that bin on ``data_bins``. The checker flags a request in a cycle in which the working store is written. In that case the write is made and the read data is undefined.

An aborted burst can end straight after its copy 2 or a refresh job, because the framer sends the jobs it has issued in full and then the end marker (framer chapter, Overrun). Its end marker then reaches the unit while the job's last store writes are still to be made, and it waits on ``fft_bins`` like a data beat. The update is therefore complete, and ``status.snr_valid`` has pulsed, before the marker enters the forwarding buffer, as for a burst that ends normally.

Forwarding
----------

Forwarded beats pass through a two-entry first-in first-out buffer, so ``data_bins`` carries every signal of the beat exactly as received, in the order received, with one beat per cycle at full rate. A beat on ``data_bins`` holds its payload while ``valid`` is high and ``ready`` is low. ``fft_bins.ready`` for a forwarded beat is high when the buffer has room, no update is in progress and, for an end marker, no matrix product runs.

Least squares
-------------

The LTS value of bin k is read through ``cfg.lts_rd_*`` from the bank of the beat's header. Its real code is bits [1:0] and its imaginary code bits [3:2], where 01 is +1, 11 is -1, and 00 and 10 are 0, giving the parts xr and xi of X(k). With Y the received bin of one antenna as an 18-bit integer pair, each antenna forms

.. math::

   V = Y \cdot \overline{X}, \qquad V_{re} = x_r Y_{re} + x_i Y_{im}, \qquad V_{im} = x_r Y_{im} - x_i Y_{re}

   q = x_r^2 + x_i^2

V is exact. A bin is used when q is not zero. Antenna 1 is processed in one-antenna bursts too, from the zero data that the FFT sends, but it is left out of the noise and SNR sums.

Copy 1
~~~~~~

For a used bin, copy 1 is stored as H1 = V / q, each part converted to binary16 by ``ok_fp16_from_fixed_pipe`` (value V, exponent 1 - q), with rounding to nearest even and saturation at +-65,504. An unused bin stores zero (0x0000) in both parts.

Copy 2
~~~~~~

Both copies reach the FFT derotated by the coarse plus fine frequency from one anchor (framer chapter, NCO phase function), so they share one phase reference and copy 2 is combined with copy 1 as it is. Each part of V is scaled to 6 fraction bits, which fits in 26 bits:

.. math::

   R = 2^6 V

The copy-1 value H1 of the same bin is read back from the copy store and taken as a fixed-point number with 7 fraction bits, which is exact. With copy 2 scaled to the same 7 fraction bits, the sum S and difference D of the copies are

.. math::

   H_1^{(7)} = 2^7 H_1, \qquad H_2^{(7)} = 2^{2-q} R

   S = H_1^{(7)} + H_2^{(7)}, \qquad D = H_1^{(7)} - H_2^{(7)}

S is the combined estimate (H1 + H2) / 2 with 8 fraction bits, and D is H1 - H2 with 7 fraction bits. Both are exact. Copy 2 must not be rotated again here. A rotation by the fine phase over N samples would count the fine frequency twice, and at N/D = 128 with a coarse residual near 0.2 of a spacing the copies would then differ by about 72 degrees, which takes the SNR estimate to about 0 dB.

Phasor table
~~~~~~~~~~~~

The phasor of index p (0 to 2,047) is T(p) = (Tc, Ts), 16-bit signed with 14 fraction bits, taken from the quarter-wave table

.. math::

   C[r] = \lfloor 16384 \cos(\pi r / 1024) + 0.5 \rfloor, \qquad r = 0 \ldots 512

With p = 512 u + r and r from 0 to 511:

.. list-table::
   :header-rows: 1

   * - u
     - Tc
     - Ts
   * - 0
     - C[r]
     - C[512 - r]
   * - 1
     - -C[512 - r]
     - C[r]
   * - 2
     - -C[r]
     - -C[512 - r]
   * - 3
     - C[512 - r]
     - -C[r]

T(0) is exactly (16384, 0), so a rotation by T(0) is exact.

Noise variance and SNR
----------------------

For every used bin of copy 2 and each antenna in the burst, the difference and the combined estimate are reduced to 18 bits, each part rounded half up and saturated:

.. math::

   D_q = \mathrm{sat}_{18}(\lfloor (D + 2^4) / 2^5 \rfloor), \qquad H_q = \mathrm{sat}_{18}(\lfloor (S + 2^7) / 2^8 \rfloor)

   n = (D_{q,re}^2 + D_{q,im}^2) \, q, \qquad e = H_{q,re}^2 + H_{q,im}^2

n is |H1 - H2|^2 |X|^2 / 2 with 5 fraction bits, an estimate of the bin noise variance, and e is |H|^2 with no fraction bits. They are summed exactly over the job into A_n and A_e (50 bits each). The noise variance uses LTS_USED and its reciprocal u = LTS_USED_RECIP = round(2^24 / LTS_USED), and LTS_USED must equal the number of non-zero LTS values. With a = 1 in two-antenna bursts and 0 otherwise,

.. math::

   \sigma^2 = \frac{A_n \, 2^{-5}}{\mathrm{LTS\_USED} \cdot 2^a}, \qquad \mathrm{SNR} = \frac{A_e / (\mathrm{LTS\_USED} \cdot 2^a)}{\sigma^2} = \frac{A_e \, 2^5}{A_n}

Both values are formed once per burst as follows. Each sum A is normalized to a 16-bit mantissa m and exponent k with A = m 2^k + t, where m is from 2^15 to 2^16 - 1, t is zero when k <= 0 and 0 <= t < 2^k otherwise (the low bits are truncated). A zero sum has m = 0.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Result
     - Definition
   * - noise_var
     - binary16 of m_n u 2^(k_n - 37 - a), rounded to nearest even, which is sigma^2 / 256
   * - snr, A_n = 0
     - 0x7BFF (65,504)
   * - snr, A_n > 0
     - binary16 of m_e r 2^(k_e - k_n - 26), rounded to nearest even, with r the reciprocal below

The reciprocal of m_n / 2^15 has 16 fraction bits. A seed is taken from a 128-entry table indexed by bits [14:8] of m_n and refined by one Newton step, with every product exact and every shift truncating:

.. math::

   r_0 = \mathrm{round}(2^{24} / (257 + 2 i)), \qquad i = m_n[14:8]

   r = \lfloor r_0 (2^{32} - m_n r_0) / 2^{31} \rfloor

The four products of these formulas (m_n u, m_n r_0, r_0 times the correction, and m_e r) are formed by one multiplier, one in each of four cycles after the job's last term, because the sums change only once per job. Both binary16 results saturate at 65,504. The SNR is a linear power ratio. The combined estimate of a bin still carries noise of variance sigma^2 / (2 |X|^2), so on average the SNR reads higher than the true mean channel power to noise ratio by the mean of 1 / (2 |X|^2) over the used bins, which is between 0.25 and 0.5. The offset is at most 0.7 dB at 5 dB SNR and 0.2 dB at 13 dB.

Saturation corrupts both results. When a copy-1 value saturates at 65,504 or an input bin is clipped by the FFT, the copies no longer agree and the noise variance reads high. This happens only for channel gains near the full scale of the FFT output.

When the copy-2 update completes, after its last store write, ``store.burst_id`` takes the burst id of the job, ``store.noise_var`` and ``status.noise_var`` take noise_var, ``status.snr`` takes snr, and ``status.snr_valid`` is high for one cycle. All of them hold until the next copy-2 update completes. The relative standard deviation of the noise estimate is about 1 / sqrt(LTS_USED x antennas), which is 10% for 52 used bins and two antennas.

Smoothing
---------

When SMOOTH_EN is clear, the stored estimate of a used bin is binary16 of S / 2^8, one rounding from the exact average of the copies.

When SMOOTH_EN is set, a symmetric 7-tap filter runs over the used bins in frequency order, which is the order in which the FFT sends them (k = N/2 to N - 1, then 0 to N/2 - 1). Unused bins are skipped, so neighbours across the DC gap or any other gap are adjacent. The FFT window starts BACKOFF = b samples before the first path, which leaves a phase ramp of e^(-j 2 pi k b / N) across the estimate. The ramp is removed before the filter and restored after it, because smoothing across it shrinks the estimate.

For a used bin k the ramp index is p_k = ((k b) mod N) 2^(11 - LOG2N), and p_k = 0 when SMOOTH_EN is clear. Each part is rounded half up and saturated to 28 bits:

.. math::

   G_k = \mathrm{sat}_{28}\left(\left\lfloor (S_k \cdot T(p_k) + 2^{13}) / 2^{14} \right\rfloor\right)

With the used bins of the job numbered j = 0 to M - 1 in arrival order, the filter output is

.. math::

   F_j = \mathrm{sat}_{28}\left(\left\lfloor \left(c_0 G_j + \sum_{i=1}^{3} c_i (G_{j-i} + G_{j+i}) + 2^7\right) / 2^8 \right\rfloor\right)

where c0 to c3 are SMOOTH_COEF (unsigned, 8 bits). Software should keep c0 + 2 (c1 + c2 + c3) = 256 for unit gain. At the band edges the sequence is extended by repeating its end values, so G_j for j < 0 is G_0 and for j > M - 1 is G_(M-1). The ramp is then restored with the same phasor of the bin and the result stored as binary16 of H_s / 2^8:

.. math::

   H_s = \mathrm{sat}_{28}\left(\left\lfloor (F_j \cdot \overline{T(p_k)} + 2^{13}) / 2^{14} \right\rfloor\right)

When SMOOTH_EN is clear, F_j = G_j and p_k = 0, so both rotations are exact and the two definitions agree. The noise variance and SNR are taken from the unsmoothed estimate.

Sync words
----------

Each sync word arrives on ``sync_taps`` as 32 beats, tap 0 first and ``last`` on tap 31, with the header of the word's correlation job. Tap t of antenna a carries the correlation z_a(t) of the word at lag r_w - 2 + t of its correlation job, where r_w is the word's reference lag, the median of the nominal lag, its first path and its peak's place for the search's first path (fine timing chapter, First path and shift), with ``value[a][0]`` the real and ``value[a][1]`` the imaginary part, 24-bit signed. Tap 2 is therefore the word's first path, and the taps reach from two lags before it to 29 lags after it. Antenna 1 is used as it arrives.

Words are counted per burst, each in the cycle its tap 31 is accepted. A word starts a new burst when no word has been counted since reset, when its burst id differs from that of the last counted word, or when the end marker of the last counted word's burst has entered the forwarding buffer since that word. The last rule is needed because burst ids wrap at 256, and two bursts with the same id always have the end markers of the 255 detections between them. An end marker that enters the forwarding buffer in the cycle a tap 31 is accepted counts as having entered first. Every tap of a burst arrives before that burst's end marker, because the framer issues the marker only after the fine timing unit has given the result of the burst's last word, which follows the acceptance of its tap 31 (framer chapter, End of a burst). The checker asserts it. The refresh period R (SYNC), the weight w and the change threshold c (AVG_WEIGHT W and CHANGE) are latched from the bank of the first word of the burst. Word 1 and every R-th word after it (words 1, 1 + R, 1 + 2R and so on) are channel words. The other words are accepted and ignored.

For a channel word the unit forms the CIR with the word's matrix M, read through ``cfg.sync_rd_*`` from the bank of the word's header. The port returns ``SYNC_LANES`` = 4 elements per read, so read address 8 r + j holds elements (r, 4 j + l) for l = 0 to 3, with element (r, 4 j + l) in bits [16 l + 15 : 16 l]. The rows are read in order, one read a cycle, and the four products of a read are formed in parallel. Each element is split into its sign, its 11-bit magnitude m (the fraction with the hidden bit, or the fraction alone when the exponent field E is zero) and E' = max(E, 1). An element with E = 31 is taken as zero. Each product is truncated to 8 fraction bits and the sum of the row is exact:

.. math::

   h_a(r) = \mathrm{sat}_{32}\left(\sum_{c=0}^{31} \left\lfloor \pm z_a(c) \, m_{rc} \, 2^{E'_{rc} - 17} \right\rfloor\right)

h has 8 fraction bits. Software scales M so that h is the CIR in units of the FFT input for a unit LTS entry, so the FFT of a tap change has the units of the store. Each real and imaginary part is handled alike below, with A the averaged taps and P the level already sent, both 32-bit with 8 fraction bits.

Channel words are numbered n = 1, 2, 3 and so on within the burst. The first 2^w of them are the warm-up, which forms the baseline, and every later one refreshes the store. Each channel word takes these steps in order.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Step
     - Action
   * - phase
     - The word is turned onto the store's phase, h' = h T(p) with the rotation index p of Word phase, so h' = h for n = 1
   * - average
     - A = A + floor((h' - A) / 2^v) for all 32 taps, with v = min(w, floor(log2 n)), so A = h for n = 1
   * - strength
     - s(r) = |A_0(r)| + |A_1(r)|, summed over the real and imaginary parts of both antennas, and S is the largest s(r) of the 32 taps
   * - tracking
     - Tap r is tracked from the first channel word of the burst with 8 s(r) >= S and stays tracked to the end of the burst. The set is emptied before this step at n = 1.
   * - warm-up, n <= 2^w
     - P = A for all 32 taps. For n >= 2, 32 changes of zero are sent on ``cir``, and for n = 1 nothing is sent.
   * - refresh, n > 2^w
     - The word moves the channel when c = 0 or when 2^c u(r) >= S for at least one tracked tap r. If it does, the change d(r) = floor(min(max(A - P + 128, -2^23), 2^23 - 1) / 2^8) is sent on ``cir`` for every tracked tap r, and d(r) = 0 for the others. If it does not, 32 changes of zero are sent. Then P = P + 256 d(r).

Word phase
~~~~~~~~~~

The words are derotated with the NCO phase of the data symbols, but not with the common phase that the pilot tracker removes from each data symbol. A residual frequency error therefore turns every tap of a word by the same angle, which grows across the burst, while the store keeps the phase of the long training. Each channel word after the first is turned back onto the phase of P before it is averaged. P is the level already sent, so it is the part of the store that the words can see, in the phase of the store.

For n >= 2, every part of h and P is reduced to a 16-bit integer, ĥ = sat_16(floor(h / 2^8)) and P̂ = sat_16(floor(P / 2^8)), and the reference sum X and the reference energy E are formed exactly over the 32 taps and both antennas:

.. math::

   X = \sum_{a=0}^{1} \sum_{r=0}^{31} \hat{h}_a(r) \, \overline{\hat{P}_a(r)}, \qquad E = \sum_{a=0}^{1} \sum_{r=0}^{31} |\hat{P}_a(r)|^2

X_re and X_im are 39-bit signed and E is 38-bit unsigned, which holds every value. Antenna 1 of a one-antenna burst carries zero taps and adds nothing. The word is measured when E > 0 and 4 (\|X_re\| + \|X_im\|) >= E. X is then shifted right (arithmetic) by the smallest s >= 0 that brings both parts into -2^17 to 2^17 - 1, and its angle θ is taken by ``ok_cordic`` with IN_W = 18, ANGLE_W = 12, ITERATIONS = 12, XY_GUARD = 2 and ANGLE_GUARD = 3 (library chapter), 2^12 per turn. The rotation index is

.. math::

   p = \lfloor (2^{12} - \theta + 1) / 2 \rfloor \bmod 2^{11}

so that T(p) is e^(-jθ) to the nearest 2^-11 turn. A word that is not measured takes the index p of the previous channel word of the burst, and p = 0 for n = 1, where no sum is formed.

T(p) = (Tc, Ts) is the phasor of index p (Phasor table), whose values are the cosine and sine of ``ok_sincos`` with PHASE_BITS = 11, OUT_W = 16 and FRAC = 14 (library chapter), and each tap of each antenna is turned with one rounding and saturated to 32 bits:

.. math::

   h'_{re} = \mathrm{sat}_{32}\left(\left\lfloor (h_{re} T_c - h_{im} T_s + 2^{13}) / 2^{14} \right\rfloor\right), \qquad h'_{im} = \mathrm{sat}_{32}\left(\left\lfloor (h_{re} T_s + h_{im} T_c + 2^{13}) / 2^{14} \right\rfloor\right)

T(0) is exactly (16384, 0), so p = 0 leaves h unchanged.

Each word is measured against P directly, not against the word before it, so the angle needs no unwrap and may reach any value. This holds with the frequency loop on or off and at every K and R. For a word that matches P, X is about E e^(jθ) and the test passes with a wide margin. The test fails when the taps that carry P are missing from the word or buried in its error, and the angle would then be noise, so the rotation of the previous channel word is used instead. On a channel that turns, that rotation is off by the turn between two channel words. A channel that really changes is measured mostly on the taps that did not change, because X weights each tap by its stored level. A change that turns all the tracked paths together is taken as a common phase, which is removed from the word and left to the pilot tracker, and a change of one path against the others is kept.

The weights of the warm-up are 1, 1/2, 1/2, 1/4 and so on, close to a plain mean, so the baseline carries about 2^-w of one word's estimation error. With word 1 alone as the baseline, its whole error reached the store with the first change that was sent. A warm-up word after the first still sends its 32 zero changes, so the framer runs the same refresh jobs whatever w is, and the store keeps the long-training estimate until the warm-up ends.

Taps that never reach an eighth of the strongest averaged tap carry mostly the data and the delayed paths that share the word's correlation window, and every tap is added to every bin of the store, so only tracked taps follow the words. The tracked set is extended at every channel word, so a path that grows during the burst, or moves to a neighbouring tap, is followed from the first channel word at which its average reaches an eighth of the strongest. A tap stays tracked once it has been, so a path that leaves it is also taken out of the store.

The size of a tap's change is u(r) = |A(r) - P(r)|, summed over the real and imaginary parts of both antennas. With c from 1 to 15 the changes are held back until one of them reaches 2^-c S, because on a static channel they are the words' own estimation error, which would otherwise be added to the long-training estimate at every refresh. A held change is not lost. P stays where it was, so the change is sent once the average has moved far enough, and a channel that turns is followed in steps of about 2^-c of the strongest tap. The tracked taps are sent together, so a channel that turns as a whole keeps its shape in the store. With c = 0 every tracked tap's change is sent at every refresh. The unit compares u(r) with the smallest integer that is at least 2^-c S, which it forms once S is known, so the test is exact.

The change d is a 16-bit signed integer in FFT input units, because the store keeps the long-training estimate and only the change of the averaged taps since the warm-up is added to it. Paths outside the 32 taps keep their long-training estimate. ``cir`` carries one beat per tap, tap 0 first and ``last`` on tap 31, with ``value[a][0]`` and ``value[a][1]`` the real and imaginary change and the word's header with ``job_type`` JOB_SYNC_REFRESH. The framer is expected to place the taps at their circular positions and run one refresh job per set.

A refresh job carries N bins in frequency order, and each part of each antenna of bin k is added to the store with one rounding:

.. math::

   H \leftarrow \mathrm{binary16}\left(2^{-8} \left(2^8 H + 2^8 Y(k)\right)\right)

where 2^8 H is the stored value converted by ``ok_fp16_to_fixed_pipe`` to 8 fraction bits, rounded to nearest even (exact unless the magnitude is below 4), and Y(k) is the 18-bit bin. The sum is rounded to binary16 to nearest even and saturated at +-65,504, as for the copies, so the store never holds an infinity. Every bin is updated, whether used or not, and the noise variance, the SNR and ``store.burst_id`` are unchanged.

The matrix product of a channel word takes 264 cycles from the cycle after its last tap (256 reads and eight pipeline stages). The rows of h, the averaged taps A and the levels sent P are kept in one 32-word RAM (``ok_ram_2p``, 384 bits a word, one word a tap). Each row of the product reads its word two cycles before the row leaves, so X and E are summed against P as the row is written, and the word phase reads each row back with its A and P and writes all three. The word phase then adds 55 cycles: the sums are complete 4 cycles after the last row, the angle leaves the CORDIC 16 cycles later, and the turned taps are read back and averaged at one tap a cycle. The strengths, the tracked set and the threshold tests take 5 cycles more, and the first change of a set is offered on ``cir`` in the next cycle. The changes are read from the RAM from the third decision cycle on, ahead of ``cir``, into a buffer of four, and P takes each change as it is read. The package constant ``SYNC_LANES`` sets the elements per read and the width of ``cfg.sync_rd_data``. The product takes 1,024 / ``SYNC_LANES`` + 8 cycles, which would be 1,032 cycles with one element a read. ``sync_taps.ready`` is low from the last tap of a channel word to the end of its product and high again in the first cycle of its word phase, because only the product reads the taps. The next word is then taken while the word is in its word phase, its decisions and its changes. A channel word whose last tap comes before the word ahead of it has made its last write of A and P (the last change accepted on ``cir``, or the last decision cycle for word 1) waits complete with ``ready`` low, and its product starts after that write, as if its last tap had come in that cycle. Each word keeps its own header, count and settings from its product on, so the next word can be counted meanwhile. With ``cir`` ready, a channel word ends its changes 356 cycles after the cycle of its last tap (word 1 ends its decisions after 324), so channel words can follow each other every 356 cycles, less than the shortest gap between them at 20 MSps, 4(N + L) = 380 cycles at N = 64, G = 0, K = 1 and L = 31. At that gap the next word's first tap comes after the product, and no tap waits unless ``cir`` is held.

An end marker that reaches the unit while a matrix product runs waits on ``fft_bins`` until the product is done. The marker frees its bank once it reaches the packer, and a freed bank can be rewritten from the APB, so no matrix read may follow it. For the same reason a word that waits complete for the word ahead of it gets no product and sends no changes when the end marker of its burst enters the forwarding buffer during the wait. Its refresh could only apply to a data symbol that has already passed the unit, so no LLR depends on it. The hold lasts at most the rest of a store update in progress followed by the 264 cycles of one product.

Settings
~~~~~~~~

Software sets w and c from the word length L and the chip amplitude against the RMS amplitude of the data samples. The estimation error of a word's taps, relative to its strongest tap, grows as 1/sqrt(L) and in proportion to the data amplitude over the chip amplitude (fine timing chapter, Limits of the sync-word correlations). The settings below are the recommendation, and the reset value of AVG_WEIGHT is the one for 255-chip words at the data level.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - L
     - Chips at the data level
     - Chips 6 dB above the data
   * - 31 to 126
     - w = 5, c = 1
     - w = 5, c = 2
   * - 127 to 254
     - w = 4, c = 2
     - w = 4, c = 3
   * - 255
     - w = 3, c = 2
     - w = 3, c = 3

With these settings a static channel with refreshes must end within 0.5 dB of the long-training estimate alone, in equalized EVM, for every row at N = 64 and 2,048 (test top.sync_static). The thresholds start from those that held every change back on static channels with word 1 as the baseline (Limits), c = 2 for 255-chip words at the data level, c = 3 at twice the data level and c = 1 for 31-chip words 6 dB above the data, with half a step less for every halving of L. The warm-up lowers the standard deviation of u(r) against the word-1 baseline by about 3.1, 4.4 and 6.2 times at w = 3, 4 and 5, which is worth 1.6, 2.1 and 2.6 steps of c, and every row lies 1.6 steps under the base plus that gain. The margin is needed because one change of 2^-c S sent on a static channel leaves an error of about 2^-c of the strongest tap in the store for the rest of the burst (-18 dB at c = 3), which costs far more than 0.5 dB at 30 dB SNR. On a static channel no change may be sent, however many channel words the burst holds.

With the word phase, every static run at these settings sent no change and ended at exactly the EVM of the same burst received with every word missed. The frequency loop was off, the design equaled the reference model beat for beat, and the runs at N = 64 hold a four-tap channel and those at N = 2,048 two equal paths 100 samples apart.

.. list-table::
   :header-rows: 1
   :widths: 40 9 7 9 10 5 20

   * - Run
     - N
     - L
     - Chips
     - Antennas
     - K
     - EVM, with and without the words
   * - top.sync_full/static_l31_chips_0db
     - 64
     - 31
     - 0 dB
     - 2
     - 1
     - -29.82 dB
   * - top.sync/static_l31_chips_6db
     - 64
     - 31
     - 6 dB
     - 2
     - 1
     - -29.82 dB
   * - top.sync_full/static_l127_chips_0db
     - 64
     - 127
     - 0 dB
     - 2
     - 1
     - -28.83 dB
   * - top.sync_full/static_l127_chips_6db_one_antenna
     - 64
     - 127
     - 6 dB
     - 1
     - 1
     - -23.16 dB
   * - top.sync_full/static_l255_chips_0db_k2
     - 64
     - 255
     - 0 dB
     - 2
     - 2
     - -28.46 dB
   * - top.sync/static_l255_chips_6db
     - 64
     - 255
     - 6 dB
     - 2
     - 1
     - -30.16 dB
   * - top.sync_static/rec_l31_chips_0db
     - 2,048
     - 31
     - 0 dB
     - 2
     - 1
     - -14.51 dB
   * - top.sync_static/rec_l31_chips_6db
     - 2,048
     - 31
     - 6 dB
     - 2
     - 1
     - -14.51 dB
   * - top.sync_static/rec_l127_chips_0db
     - 2,048
     - 127
     - 0 dB
     - 2
     - 1
     - -13.93 dB
   * - top.sync_static/rec_l127_chips_6db
     - 2,048
     - 127
     - 6 dB
     - 2
     - 1
     - -13.93 dB
   * - top.sync_static/rec_l255_chips_0db
     - 2,048
     - 255
     - 0 dB
     - 2
     - 1
     - -14.64 dB
   * - top.sync_static/rec_l255_chips_6db
     - 2,048
     - 255
     - 6 dB
     - 2
     - 1
     - -14.64 dB

The same held with one antenna at N = 2,048 and a residual frequency error of a quarter turn over the burst (top.sync_residual/k2_l127_turn0p25_n2048_one_antenna, K = 2, L = 127, chips at the data level), at -28.09 dB with and without the words.

Refreshes of a changing channel need ``freq_loop_en``, because word 1 sets the phase in which every change is added (Limits). The settings hold with the frequency loop on or off on a static channel.

A larger w holds more of the words' error out of the store but delays the first refresh by 2^w channel words and follows a turning channel more slowly. A larger c follows a turning channel in finer steps but lets more of the error through.

Store reads
-----------

A request (``store.req`` with ``store.bin``) returns ``store.channel`` for both antennas with ``store.rsp_valid`` exactly ``STORE_RD_LATENCY`` = 3 cycles later. One request can be made every cycle. ``store.channel`` holds until the next response. A bin never written since reset reads an undefined value.

Structure
---------

The least-squares, combining, smoothing and noise stages have one datapath per antenna and take one bin of both antennas per cycle, because the FFT sends both antennas of a bin in one beat. One datapath for both antennas would take copy 2 at one bin every other cycle, which adds N cycles to the copy-2 update. Data symbol 0 is delayed by less, because the readout of its own job from the FFT overlaps part of them. On the tree of this change, top.latency/g0 measured 486 cycles for symbol 0, and 510 with copy 2 taken at half rate, against the limit of 512. A first path at the start of the search window adds about 11 cycles more (implementation chapter, Latency), so half rate would miss the limit.

Each rotation of the smoothing and of the word phase forms three products instead of four. With T = (c, d) and a the value turned, they are c (a_re + a_im), a_im (c + d) and a_re (c - d), and each part of the result is the first product less one of the other two (c + d and c - d trade places for the conjugate). The sums are exact, so the result is that of the four-product form. The values c, c + d and c - d are recoded into radix-4 digits from -2 to 2 (``ok_booth_rows``, library chapter), and c + d and c - d are kept in 16 bits, because |c| + |d| is at most 23,170 for every phasor of the table. The smoothing weights are recoded the same way, once for both antennas and both parts.

One set of binary16 converters serves the three jobs that write a store. It holds four conversions to binary16 (``ok_fp16_from_fixed_pipe``, one per part of the two antennas) and four conversions from binary16 (``ok_fp16_to_fixed_pipe`` with 8 fraction bits).

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Job
     - To binary16
     - From binary16
   * - JOB_LTS1
     - V with exponent 0 or -1, into the copy store
     - not used
   * - JOB_LTS2
     - H_s with exponent -8, into the working store
     - the copy-store word of the bin (H1)
   * - JOB_SYNC_REFRESH
     - the sum with exponent -8, into the working store
     - the working-store word of the bin

The converter inputs are selected by a job type that is loaded in the cycle in which the first beat of a JOB_LTS1, JOB_LTS2 or JOB_SYNC_REFRESH job is accepted. No other beat changes it, and it needs no reset value, because the first store job after reset loads it before its first value reaches a converter. A job starts only when the update of the job before it is complete, and an update is complete only after its last store write, so the values of two jobs are never in the converters at the same time. Copy 1 is read back with 8 fraction bits and shifted right by one bit. This is exact because every copy-1 value is a multiple of 1/2 (V is an integer and q is 1 or 2), and a binary16 multiple of 1/2 stays one. The noise variance and the SNR keep their own two conversions to binary16, because they are formed while the last smoothed bins are still being converted.

Latency
-------

Every binary16 conversion of the unit uses the library's pipelined operators, which spread it over several stages. Copy-2 results reach the working store through a 25-cycle pipeline. A used bin waits in the smoothing window until three more used bins have arrived, or until the window is flushed with three steps after the job's last bin, so its write follows the acceptance of that later bin by 25 cycles. ``status.snr_valid`` is high 30 cycles after the cycle in which copy 2's last bin is accepted, and a data beat or marker waiting behind copy 2 is accepted in the same cycle, so it appears on ``data_bins`` one cycle later. A copy-1 bin is written 8 cycles after it is accepted and the next LTS job can start 10 cycles after copy 1's last bin. These figures hold with smoothing on or off. A refresh job of N bins takes 2N - 1 cycles at full input rate, and its last store write is made 11 cycles after its last bin is accepted.

Reset
-----

After reset no update is in progress and no store write is made until a job starts, no mode is latched, no sync word is counted, the forwarding buffer is empty, ``status.snr_valid`` is low and ``store.burst_id``, ``store.noise_var``, ``status.snr`` and ``status.noise_var`` are zero. The contents of both stores are undefined, so the equalizer must not read an estimate before the first copy-2 update of a burst. ``fft_bins.ready`` is low while ``rst_n`` is low. A reset during a copy-2 update leaves the working store partly written and publishes no estimate, so the burst must start again from copy 1. A copy-2 job whose bins were not written by a copy 1 since reset gives an undefined working store, noise variance and SNR. A copy 2 that follows the copy 1 of another burst uses the values of that copy 1 as they are.

Checker
-------

The bound checker ``ok_chest_checker`` asserts that both valid/ready handshakes hold their payload while stalled, that a data beat or marker enters the forwarding buffer only while no job runs, that the working store is written only by copy 2, never while a forwarded beat is waiting and never in the cycle of a store request, that the copy store is never read and written in one cycle, that the beats of a running job carry its job type, that every store request is answered exactly three cycles later, that refresh bins are read only in cycles with no store write or request, that ``status.snr_valid`` is a single-cycle pulse, that ``sync_taps`` and ``cir`` hold their payload while stalled, that no tap is taken and no change offered while a matrix product runs, that no end marker enters the forwarding buffer while a matrix product runs, that no matrix read follows the end marker of the last counted word's burst until the next word is counted, and that no tap of a burst is accepted after that burst's end marker has entered the forwarding buffer, or in the same cycle. The last check keeps the burst id of every marker until the marker of the id 128 ahead enters.

Limits
------

The table below was measured while the long-training copies reached the FFT derotated by the coarse estimate only, with copy 2 rotated onto copy 1 afterwards. The coarse error left in the copies spreads each bin into its neighbours, which no rotation of the bins removes, so the stored estimate carried inter-carrier interference that grows with N / D. The equalized EVM against the double-precision model at 30 dB SNR with 256-QAM, back-off 0 and G = N/4 was measured with the top-level EVM test (seed 81, four bursts of four symbols):

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - N
     - D = 16
     - D = 64
   * - 128
     - 0.90 dB
     - -0.02 dB
   * - 256
     - 2.45 dB
     - 0.14 dB
   * - 512
     - 10.71 dB
     - 0.02 dB
   * - 1,024
     - 5.54 dB
     - 0.17 dB
   * - 2,048
     - 4.75 dB (the double-precision model fails too)
     - 0.20 dB

The 0.5 dB target is therefore missed with D = 16 at every size from 128 on. D = 64 met it in these runs, but a longer run at N = 256 (eight bursts of ten symbols, G = 64) gave 0.86 dB, so no repeat length can be named at which it always holds. At N = 64 with D = 16 the miss is 0.57 dB. The framer therefore derotates both copies by the coarse plus fine estimate before the FFT, and the copies are combined with no rotation (Copy 2).

The refresh of word w must be in the store before data symbol m + 2 is equalized, where m is the data symbol before the word. The tightest case is N = 64, G = 0, K = 1 and L = 255 at 20 MSps, counted in cycles from the word's last sample:

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Step
     - End
   * - correlation job issued (47 samples later) and read (318 beats)
     - 506
   * - last tap on ``sync_taps`` (fine timing, at most 270 cycles)
     - 776
   * - matrix product, word phase and decisions
     - 1,100
   * - CIR set on ``cir`` (32 beats)
     - 1,133
   * - refresh job into the FFT (2N beats), out of it at one bin every other cycle, into the store
     - about 1,410
   * - last sample of data symbol m + 2 arrives
     - 1,532

The refresh therefore delays no data symbol when K = 1, because the next word lies between the word and symbol m + 2. With K of 2 or more, symbol m + 2's last sample arrives 2(N + G) samples after the word, 512 cycles at N = 64 and G = 0, before the word's last tap, so the refresh holds that symbol's job. The top-level sync-word latency run at K = 4 (seed 530) measured up to 1,094 cycles from a symbol's last sample to its last LLR, against 512. Meeting the target there needs the refresh to apply from a later symbol, which is a rule of the framer.

Because the taps start two lags before the word's first path, paths 30 and 31 samples after the first path lie beyond tap 31 and keep their long-training estimate for the whole burst.

Word 1 is not turned, so P and every change sent are in the phase of word 1, which differs from that of the long training by the common phase that a residual frequency error has built up by word 1. A change d is therefore added to the store turned by that angle φ1, which leaves an error of about 2 sin(φ1 / 2) \|d\| in the store. At a residual of half a turn over 66 data symbols, which is 2.7 degrees per symbol, word 1 at K = 2 lies about three symbol periods after the long training and φ1 is about 8 degrees (an error 17 dB below the change). With the frequency loop off, φ1 grows with the time from the long training to word 1, about (K + 2)(N + G) + L samples. At K = 64, N = 64 and G = 16 and a residual of 1% of the subcarrier spacing it is about 60 degrees, and the error then equals the change, so a refresh of a changing channel is no better than none. A static channel sends no change and is not affected. With the frequency loop on, the common phase is held near its value at the first data symbol, and φ1 stays within a few degrees. Modes whose channel words follow a changing channel must therefore run the frequency loop (Settings).

Before the word phase was removed, the average of a turning tap was shorter than the tap (0.8 of it for a turn of 0.1 rad per channel word at w = 3), and the refresh wrote a store that was too small and mixed two phases. At N = 64, L = 255, chips at the data level, w = 3 and c = 2, with the frequency loop off and about half a turn over 66 data symbols, the equalized EVM was -5.4 dB against -28.3 dB for the long training alone (top.sync_full/static_l255_chips_0db_k2, seed 563).

Changes of the channel during the warm-up are not followed. At its end P takes the averaged taps while the store still holds the long-training estimate, so the change from the long training to the warm-up's average is never sent. A channel that turns within the first 2^w channel words, which are 2^w K R data symbols, keeps that part of its turn out of the store for the rest of the burst, and w must be chosen short against the time over which the channel changes.

The taps start at each word's own first path, so an offset of the windows, a slip and a move of the whole channel never reach the average, and the pilot tracker and the timing loop see such offsets against the store's long-training reference as before. The tracked set follows only changes of the channel against its first path, such as a path that grows, fades or moves against the first path. A word whose first path and peak both place the first path one sample from its true place adds its taps one tap off at the weight of one word. Every row of Settings keeps c <= w - 1, so one such word cannot send a change alone.

The measurements below were made before the warm-up and the tracked set, with word 1 as the baseline, the taps kept at word 1 (the mask) and the taps taken from the planned place of the word. They are the basis of the thresholds in Settings.

The top-level sync-word EVM test measured the change threshold on a static channel: N = 2,048, G = 512, D = 64, B = 1, two equal paths 100 samples apart, 256-QAM, 30 dB, K = 1, R = 1, w = 0, equalized EVM over data symbols 3 to 5 of burst 0 (the settings of run evm_n2048_echo100). Each row compares the same samples refreshed seven ways: with R = 16, so that word 1 is the only channel word and no change is sent (the long-training estimate alone), and with c from 4 down to 0. The chip amplitude is given against the RMS amplitude of the data samples. CHANGE was set per run with the testbench's plusarg change (4 when not given). The design equaled the reference model beat for beat in all 168 runs.

.. list-table::
   :header-rows: 1
   :widths: 16 10 13 13 12 12 12 12

   * - Word
     - Seed
     - No change sent
     - c = 4
     - c = 3
     - c = 2
     - c = 1
     - c = 0
   * - L = 255, chips 2x
     - 518
     - -14.83 dB
     - -14.83 dB
     - -14.83 dB
     - -14.83 dB
     - -14.83 dB
     - -15.04 dB
   * -
     - 540
     - -14.61 dB
     - -14.61 dB
     - -14.61 dB
     - -14.61 dB
     - -14.61 dB
     - -13.16 dB
   * -
     - 541
     - -14.53 dB
     - -14.53 dB
     - -14.53 dB
     - -14.53 dB
     - -14.53 dB
     - -13.92 dB
   * -
     - 542
     - -14.49 dB
     - -14.49 dB
     - -14.49 dB
     - -14.49 dB
     - -14.49 dB
     - -12.56 dB
   * -
     - 543
     - -15.38 dB
     - -15.38 dB
     - -15.38 dB
     - -15.38 dB
     - -15.38 dB
     - -14.25 dB
   * -
     - 544
     - -15.00 dB
     - -15.00 dB
     - -15.00 dB
     - -15.00 dB
     - -15.00 dB
     - -14.80 dB
   * -
     - 545
     - -14.29 dB
     - -13.83 dB
     - -14.29 dB
     - -14.29 dB
     - -14.29 dB
     - -12.52 dB
   * - L = 255, chips 1x
     - 518
     - -14.83 dB
     - -12.73 dB
     - -14.83 dB
     - -14.83 dB
     - -14.83 dB
     - -12.68 dB
   * -
     - 540
     - -14.61 dB
     - -8.72 dB
     - -14.61 dB
     - -14.61 dB
     - -14.61 dB
     - -8.58 dB
   * -
     - 541
     - -14.53 dB
     - -9.56 dB
     - -14.53 dB
     - -14.53 dB
     - -14.53 dB
     - -11.10 dB
   * -
     - 542
     - -14.49 dB
     - -9.90 dB
     - -14.49 dB
     - -14.49 dB
     - -14.49 dB
     - -9.56 dB
   * -
     - 543
     - -15.38 dB
     - -11.68 dB
     - -15.38 dB
     - -15.38 dB
     - -15.38 dB
     - -11.26 dB
   * -
     - 544
     - -15.00 dB
     - -15.00 dB
     - -15.00 dB
     - -15.00 dB
     - -15.00 dB
     - -13.96 dB
   * -
     - 545
     - -14.29 dB
     - -9.60 dB
     - -12.66 dB
     - -14.29 dB
     - -14.29 dB
     - -9.47 dB
   * - L = 31, chips 2x
     - 518 to 545
     - -15.93 dB to -12.76 dB
     - +1.30 dB to +4.14 dB
     - +0.99 dB to +4.12 dB
     - -0.44 dB to +3.90 dB
     - -15.93 dB to -1.79 dB
     - +1.64 dB to +4.12 dB
   * - L = 31, chips 1x
     - 518 to 545
     - -15.93 dB to -12.76 dB
     - +2.41 dB to +4.26 dB
     - +2.86 dB to +4.12 dB
     - +2.78 dB to +4.03 dB
     - +0.41 dB to +4.51 dB
     - +2.41 dB to +4.13 dB

With 255-chip words at twice the data amplitude, c = 3 and below gave exactly the long-training result in every seed, c = 4 lost 0.46 dB in seed 545, and c = 0 lost up to 1.9 dB. With chips at the data level the words' error is twice as large. c = 2 and below then gave the long-training result, while c = 3 lost 1.6 dB in seed 545 and c = 4 up to 5.9 dB. This follows the scaling above, one step of c for a factor of two in chip amplitude. A 31-chip word is shorter than the 100-sample echo, so the previous symbol's delayed data overlaps the whole word, the mask keeps taps that hold mostly data, and the refresh destroys the estimate at every c that sends anything. The refresh is therefore useful only with words well longer than the channel's delay spread and chips above the data level (fine timing chapter, Limits of the sync-word correlations).

A 31-chip word also fails without an echo. On a static one-tap channel (N = 64, G = 16, B = 2, 35 dB, K = 1, R = 1, w = 0, 16-QAM, two bursts of 12 data symbols, seeds 538 and 546 to 552) with chips 6 dB above the data, c = 1 gave no bit error in any seed, c = 2 gave a bit error rate of 0.006 to 0.049 in five of eight seeds, and c = 3 and c = 4 gave 0.021 to 0.083 in every seed. With chips 12 dB above the data, every c from 1 to 4 gave no bit error. The late taps of a short word sum up to 29 samples of the next symbol against 31 chips, so their error reaches a large part of the strongest tap even on one path, the mask keeps some of them, and only the highest threshold holds their changes back. With 31-chip words software must use c = 1 or chips well above the data level.

On turning channels the threshold sets the size of the steps in which the store follows the channel. The same test ran the settings of runs evm_slow_channel and evm_slow_channel_4taps (N = 64, G = 16, B = 1, L = 255, chips 2x, K = 2, R = 1, w = 2, 256-QAM, 30 dB, four bursts of 60 data symbols, EVM from symbol 30 of the bursts that use the words):

.. list-table::
   :header-rows: 1
   :widths: 30 10 10 10 10 10 30

   * - Run
     - c = 4
     - c = 3
     - c = 2
     - c = 1
     - c = 0
     - Long training only (other bursts of the run)
   * - one path turning 1.5 rad (seed 519)
     - -11.14 dB
     - -10.35 dB
     - -9.03 dB
     - -8.05 dB
     - -11.13 dB
     - -5.24 dB
   * - four paths turning 0.5 rad (seed 521)
     - -20.54 dB
     - -18.44 dB
     - -14.91 dB
     - -10.83 dB
     - -21.66 dB
     - -8.58 dB

With chips at the data level every figure was within 0.14 dB of these, and every run equaled the reference model beat for beat. Taken with the static-channel table, c = 3 suits 255-chip words at twice the data level: it kept the static channel on the long-training estimate in every seed and cost 0.8 and 3.2 dB against c = 0 on the turning channels, where c = 4 cost at most 1.1 dB but lost 0.46 dB in one static seed.

Tap 2 of a word lies at the word's own first path. A one-element matrix port would take 1,032 cycles for the product, which puts the CIR set after data symbol m + 2 has arrived and pushes its last LLR past two symbol periods. With four elements a read, channel words are handled faster than they can arrive, because ``sync_taps`` is held low only for the product (Sync words).
