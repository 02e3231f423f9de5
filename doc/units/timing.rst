Fine timing
===========

The fine timing unit (``ok_timing``) finds the start of the first long training copy and measures the sync words of a burst. For the search it correlates the derotated samples of the LTS search job against the sign-quantized start of the long training sequence, forms a combined magnitude across the antennas for each candidate position, keeps the magnitudes in a buffer, and then decides whether the peak is good enough and where the first path lies. The framer sends the search job on ``corr`` and receives the result on ``timing``.

The correlator is a bank of 64 complex add/subtract cells per antenna. For the LTS search the cells form a transposed filter, and each cell adds one signed term to the partial sum of its neighbour. For a sync word the same cells form a bank of 64 lags, and each cell accumulates the correlation of its own lag while the chips of the word pass along the bank. Every term is a sum or difference of sample parts, so the bank needs adders only. The sync-word results go to the framer on ``timing`` and the correlations of the word to the channel estimator on ``sync_taps``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Port
     - Interface
     - Use
   * - clk, rst_n
     - logic
     - Clock and synchronous active-low reset
   * - cfg
     - ok_cfg_if.reader
     - ``lts_ref``, ``peak_quality``, ``sync_len``, ``sync_chips``, ``sync_quality``, ``first_path_ratio`` and ``first_path_span`` of the job's bank (``header.bank``)
   * - corr
     - ok_corr_if.sink
     - LTS search and sync jobs, one sample per antenna per beat, never stalled
   * - timing
     - ok_timing_if.source
     - Search result and sync-word result
   * - sync_taps
     - ok_tap_if.source
     - Correlations of a found sync word, from its first path on

Jobs
----

A job on ``corr`` is the run of beats from one with ``first`` set to the one with ``last`` set. A job whose ``header.job_type`` is JOB_SYNC_CORR is a sync job (see Sync words). Every other job is an LTS search job. The unit takes one job at a time. A new job must not start before the result of the previous one has been given (``lts_valid`` for a search, ``sync_valid`` for a sync job). The fields of ``cfg.mode[header.bank]`` that the unit uses are latched in the cycle of the job's first beat and held until its result, so a bank that is rewritten after that beat does not change a running job.

In a search job the index of the first beat is the position c0 of candidate 0. The job carries N + 63 beats, where N = 2^``header.log2n``, and beat n holds the sample x_a(n) = x_a at index c0 + n for each antenna a. When ``header.two_ant`` is clear, antenna 1 is taken as zero. A job is poisoned when any of its beats has ``poison`` or ``header.poison`` set. Beats may come with gaps (``valid`` low), which only delay the result. The framer streams the search from just behind the live samples, so its beats come in runs of up to four with gaps between them, and the result follows the last beat by the fixed time given in Result.

Correlation
-----------

The reference has 64 entries r_k, k = 0 to 63. Entry k is bits [2k+1:2k] of ``lts_ref``. Bit 0 set gives a real part of -1, clear gives +1, and bit 1 gives the imaginary part in the same way. For each candidate c = 0 to N - 1 and each antenna the correlation is

.. math::

   C_a(c) = \sum_{k=0}^{63} x_a(c + k) \, r_k^*

Both parts are exact integers of at most 24 bits. They are formed from u = Re x + Im x and v = Re x - Im x, so a term needs no multiplier.

Magnitude
---------

The combined magnitude of candidate c is

.. math::

   M(c) = \sum_{a=0}^{1} \left( \lfloor \mathrm{Re}\, C_a(c) / 256 \rfloor^2 + \lfloor \mathrm{Im}\, C_a(c) / 256 \rfloor^2 \right)

The division is an arithmetic shift (rounding toward minus infinity). M(c) is an unsigned integer of at most 2^30 and is kept as 31 bits in the magnitude buffer. Candidate c is complete when beat c + 63 has been taken.

Peak and quality
----------------

While the magnitudes are written, the unit keeps their sum and the peak.

* The peak P is the largest M(c). On ties the earliest candidate wins. Its candidate is p.
* The mean is floor(sum of M(c) over all N candidates / N), formed by a right shift of log2 N bits.
* The quality setting Q is ``peak_quality`` read as an unsigned U8.8 number (Q = 256 is a ratio of 1.0).

The detection is accepted when the job is not poisoned, P is not zero and

.. math::

   256 \cdot P \ge Q \cdot \mathrm{mean}

compared as exact integers. Otherwise it is rejected.

First path
----------

On an accepted search the first path f is the earliest candidate from max(0, p - S) to p with

.. math::

   256 \cdot M(f) \ge R \cdot P

compared as exact integers, where S is ``first_path_span`` and R is ``first_path_ratio`` read as U0.8. The peak itself always satisfies the rule, so f lies between p - S and p. On a rejected search f is taken equal to p.

The search takes the same number of cycles whatever p, S, R and the data are, and it reads the buffer exactly eight times. The candidates are grouped in blocks of 32, block b holding candidates 32b to 32b + 31. The buffer is one ``ok_ram_sp`` of 256 words of 248 bits, each holding eight consecutive magnitudes of 31 bits, written once every eight candidates. While the magnitudes are written, the unit also keeps the maximum of each block after block 0 in registers. Because 256 M >= R P holds exactly when M >= T with T = ceil(R P / 256), every compare is made against the threshold T. With s0 = max(0, p - S), b0 = floor(s0 / 32) and bp = floor(p / 32) the search runs in two steps.

#. The block maxima of blocks b0 + 1 to bp are compared with T in parallel, and a priority encoder gives q, the first of them that holds a candidate at T or above. When there is none, q = b0.
#. The four words of block b0 are read, then the four words of block q. The eight magnitudes of each word are compared with T in parallel, candidates below s0 or above p are masked, and a priority encoder keeps the first hit in read order.

Every block strictly between b0 and q lies inside the span and holds no candidate at T or above, so the first hit is f. Block b0 is always read in full, because its maximum may lie before s0.

Result
------

``lts_valid`` is high for one cycle with the fields below, which hold until the next result. ``burst_id`` is shared with the sync result and takes the burst id of whichever result was given last.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - burst_id
     - ``header.burst_id`` of the search job
   * - accept
     - 1 when the detection is accepted
   * - first_path
     - c0 + f, modulo 2^32
   * - peak_index
     - c0 + p, modulo 2^32
   * - peak_magnitude
     - P

``lts_valid`` is high exactly 26 cycles after the cycle that carries the job's last beat, for an accepted and a rejected search alike. The products Q mean and R P are formed two multiplier bits a cycle, and the first-path search takes 12 cycles. It starts as soon as R P is complete, four cycles before Q mean.

Limits of the search
--------------------

The search finds copy 1 only when its start c1 lies among the candidates, c0 <= c1 <= c0 + N - 1. The starts of the two copies are N apart, so the window never holds both, and the copies look alike to the correlator. When the framer's c0 lies after c1 (a late plateau fall), the peak is the start of copy 2 and the plan runs one LTS period late. Nothing in the unit can tell the two cases apart, so the placement of c0 must keep c1 in the window. The framer's rule for c0, and its rejection of a first path too late in the window, are given in the framer chapter (Search window).

The first-path rule compares magnitudes only, so a correlation sidelobe just before the earliest path passes it when it reaches R/256 of the peak. Against a noise-like LTS with one path, the candidate one sample early reaches 2.4% of the peak on average and 11% in one search of a hundred (R = 28), and weaker first paths of a multipath channel make this more likely. The first path can then lie a sample or two before the earliest path, which the FFT back-off absorbs. This is not confined to low ratios: at R = 128 with one antenna and a four-tap channel the first path lay one sample early in one burst (top.range_extended/size_pairs_backpressure, seed 502, burst 22).

Sync words
----------

A sync word of L chips follows every K-th data symbol. The framer sends one sync job for each word, and the unit correlates both antennas against the word over 64 lags, decides whether the word was found, measures its first path and hands the correlations from the first path on to the channel estimator. A word that is not found is reported and sends no correlations. It never stops the burst, and neither does a poisoned sync job, which is answered as a word not found.

The settings are latched from ``cfg.mode[header.bank]`` at the job's first beat: ``sync_len`` (L, 31 to 255), ``sync_chips``, ``sync_quality`` (Q, unsigned U8.8), ``first_path_ratio`` (R, U0.8) and ``first_path_span`` (S). Chip k, for k = 0 to L - 1, is c_k = -1 when bit k of ``sync_chips`` is set and +1 otherwise.

Sync job
~~~~~~~~

The job carries L + 63 beats, and beat n holds x_a(n), the derotated sample of antenna a at index j0 + n, where j0 is ``index`` of the first beat. When ``header.two_ant`` is clear, antenna 1 is taken as zero. ``header.log2n`` is not used. The job is poisoned when any of its beats has ``poison`` or ``header.poison`` set. Beats may come with gaps.

Lag l places the word's first chip at index j0 + l. The nominal lag is ``SYNC_NOMINAL_LAG`` = 16. The framer starts the job 16 samples before the index at which the plan expects the word's first chip through the first path, which is one past the last sample of the data symbol that the word follows, W + B + N for that symbol's window start W and back-off B. A word that arrives as planned then has its first path at lag 16. The job reads the word with 16 samples before it and 47 after it. The framer sets ``header.symbol`` to the number of the word within the burst, and the unit returns it as ``sync_word``.

Correlation
~~~~~~~~~~~

For each lag l = 0 to 63 and each antenna the correlation is

.. math::

   z_a(l) = \sum_{k=0}^{L-1} c_k \, x_a(l + k)

where x_a(n) is zero for n past the job's last beat. Both parts are exact integers with magnitude below 2^23 (24 bits signed). Lag l is accumulated in cell 63 - l, and the cell adds or subtracts the sample of every beat whose chip c_(n - l) exists. After the last beat the bank is rotated through the end of the chain, so the lags come out in increasing order. The unit reads them three times: once for the peak and the mean, once for the first path and once for the correlations that it sends.

Magnitude, peak and quality
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The combined magnitude of lag l is formed as for the search,

.. math::

   M_s(l) = \sum_{a=0}^{1} \left( \lfloor \mathrm{Re}\, z_a(l) / 256 \rfloor^2 + \lfloor \mathrm{Im}\, z_a(l) / 256 \rfloor^2 \right)

which is below 2^32. The peak P_s is the largest M_s(l) and q its lag, the earliest on ties. The mean is floor(sum of M_s(l) over the 64 lags / 64). The word is found when the job is not poisoned, P_s is not zero and

.. math::

   256 \cdot P_s \ge Q \cdot \mathrm{mean}

compared as exact integers.

First path and shift
~~~~~~~~~~~~~~~~~~~~

The first path of a found word is the earliest lag f from max(0, q - S) to q with

.. math::

   256 \cdot M_s(f) \ge R \cdot P_s

which is the rule of the search. A stronger later path does not move the timing.

The two rules work on different correlations, so on a static channel the word's first path and the search's can lie two samples or more apart. The word is therefore also measured against the search's own reference. The unit keeps, for each of the last ``HANDOVER_DEPTH`` + 2 = 10 search jobs, its burst id and the distance d from its first path to its peak, in candidates (d = 0 for a rejected search). With d taken from the latest of these searches whose burst id is the sync job's (d = 0 when none is), q - d is the place that the word's peak gives the search's first path. The later match is always the burst's own search, although ids wrap at 256. A burst's sync jobs come after its search, and while the burst holds the framer's plan half at most eight later bursts wait in the framer's hand-over queue and one in its acquisition half, so its own search is among the ten kept, and far fewer than the 255 detections that lie before the next burst with the same id. The word's reference lag is the median

.. math::

   r = \mathrm{median}(16, f, q - d)

so the first path and the peak move the word only when both lie on the same side of the nominal lag, and then by the smaller of the two moves. The reported shift s is r - 16 when r - 16 is ``SYNC_DEAD_ZONE`` = 2 or more in size (from -16 to -2 and from +2 to +47), and 0 otherwise. A word that moves by one sample or less therefore leaves the timing alone, and so does a word whose first-path rule picks another tap than the search's while its peak stays in place, or whose peak picks another of two paths of nearly equal strength while its first path stays in place. A real move of the channel moves the first path and the peak together and is reported. A positive shift means the word arrived later than planned. The framer applies it as the timing correction. For a word that is not found the shift reads 0.

A static channel can still move the windows when the word's peak and its first path both lie two or more samples off the same way. Commit rule 15 keeps the first-path ratio of sync-word modes from 80 to 144, where no static channel moved the windows in the measurement that the interface chapter gives (Configuration banks).

Correlations to the channel estimator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For a found word, ``sync_taps`` carries ``CIR_TAPS`` = 32 beats, tap t = 0 to 31 in order with ``last`` on tap 31. Tap t holds the correlation at lag r - ``SYNC_PRE_TAPS`` + t for the word's reference lag r, unscaled, with ``SYNC_PRE_TAPS`` = 2, whatever the reported shift. The taps therefore cover two lags before the word's first path and 29 after it, so paths 30 and 31 samples after the first path are not refreshed. Because the taps are taken from the word's own reference lag, an offset of the windows, a loop slip or a move of the whole channel never reaches them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Value
   * - header
     - ``header`` of the job's first beat
   * - tap
     - t
   * - value[a][0], value[a][1]
     - Re z_a(r - 2 + t) and Im z_a(r - 2 + t), ``SYNC_CORR_W`` = 24 bits signed, zero when the lag lies outside 0 to 63. Taps 2 to 31 span the first path to 29 samples after it, and these are the paths that a refresh updates.
   * - last
     - 1 on tap 31

Antenna 1 is zero in a one-antenna job. A beat holds its payload while ``valid`` is high and ``ready`` is low. No beat is sent for a word that is not found, so the channel estimator counts found words only.

Sync result
~~~~~~~~~~~

``sync_valid`` is high for one cycle with the fields below, which hold until the next sync result.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - burst_id
     - ``header.burst_id`` of the job
   * - sync_word
     - ``header.symbol`` of the job
   * - sync_found
     - 1 when the word is found
   * - sync_shift
     - s, the reported shift, for a found word, otherwise 0

For a found word the result is given in the cycle after tap 31 has been accepted. With ``ready`` high throughout, ``sync_valid`` is high 181 + r cycles after the cycle that carries the job's last beat, for the word's reference lag r, so at most 244 cycles. Every cycle in which a tap waits for ``ready`` adds one. The result of a word that is not found is given 80 cycles after the last beat. Note that the channel estimator holds ``ready`` low during the matrix product of a channel word and while a complete channel word waits for the one before it (channel estimator chapter, Sync words), and the framer's next correlator job waits for the result. At the shortest gap between channel words no tap waits unless the channel estimator's ``cir`` output is held.

Limits of the sync-word correlations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Tap t sums L samples starting t - 2 samples after the word's first path, so for t > 2 its last t - 2 samples lie past the word's end through the first path, in the guard of the next data symbol, and for t < 2 its first samples lie in the previous data symbol. The word has no guard of its own either, so delayed paths of the previous data symbol overlap the word's first chips. Neither is part of the word's aperiodic autocorrelation, so both reach the channel estimate as interference that grows with t and with the data power relative to the chip power. The refresh is accurate only when L times the chip power is well above t times the data power for the taps that matter, which favours long words (L = 255) and chips at or above the data level.

Implementation
--------------

Each cell keeps its own registered copy of the clear, the beat strobe, the job type and the rotation, so no control net drives more than one cell. The bank therefore works one cycle behind the input register. The cells have no load enable. A cell that takes no term in a cycle adds a zero term to its own value, because the SG13G2 standard-cell library has no flip-flop with a load enable and an enable would cost a multiplexer on every bit. The rotation is decided a cycle ahead, and the correlations for the channel estimator leave through two holding registers, so ``sync_taps.ready`` reaches those registers and never the cells. Each square of the magnitude is formed over two cycles from the products of its signed upper byte and unsigned lower byte. The quality products take two multiplier bits a cycle, and the first-path search registers its block and lane compares ahead of the priority encoders. Each cell adds through a ripple chain of full adders written out as gates. The flow maps an adder written with ``+`` to a Kogge-Stone tree, which takes more cells and area in each of the 256 cell adders than the cell's timing needs. One cell mapped to the SG13G2 library by Yosys alone (abc with the flow's area script) and timed in OpenSTA at the slow corner, without wires, takes 4.0 ns from register to register. In a generic Yosys synthesis of the bank alone (``synth -noabc``, then ``ltp -noff``), its longest path between registers is 54 gates, through a cell adder.

The bank forms all 64 lags of a beat in the cycle that takes the beat, with one adder for each lag, part and antenna. Either job can bring a beat in every cycle, because the framer reads a sync word in one request of L + 63 samples and sends the search at up to one beat a cycle while it catches up after a wait. A bank with fewer adders than lags would have to buffer the beats and would finish later. At N = 64, G = 0 and K = 1 the sync jobs start 4(L + 64) cycles apart, and a word already takes L + 63 cycles of beats and 181 + r cycles of result. With four lags to an adder the beats alone would take 4(L + 63) cycles, so the words would fall behind at every L, and with two lags to an adder they would fall behind at L = 31 for a reference lag of 12 or more. The search leaves little room either. The latency budget at N = 64, G = 0 has only a few cycles left when the first path lies at the start of the search window (implementation chapter, Latency), and a bank slower than the beats would carry a backlog to the last beat after any wait of the framer.

Reset
-----

Reset returns the unit to idle with ``lts_valid``, ``sync_valid`` and ``sync_taps.valid`` low, and forgets the distances kept from earlier searches. A job in progress is dropped with no result, and a set of correlations that was partly sent is not completed. The magnitude buffer and the cells are not cleared. Every search writes all N candidates before it reads any of them, and every job clears the cells at its first beat. A job may start in the first cycle after reset.

Checker
-------

The bound checker ``ok_timing_checker`` asserts that ``lts_valid`` and ``sync_valid`` are single-cycle pulses, that a job starts only while the unit is idle, that a sync job carries L + 63 beats, that magnitudes are written only for candidates below N, that the first-path search ends exactly 12 cycles after it starts, never reads the buffer in a cycle that writes it and always finds a candidate on an accepted search, that the first path lies within the span before the peak, that a poisoned search is never accepted, that ``sync_taps`` holds its payload while stalled, carries its taps in order with ``last`` on tap 31 and only for a found word, that a found result follows the handshake of tap 31, and that a shift lies between -16 and +47 and is zero for a word that is not found.
