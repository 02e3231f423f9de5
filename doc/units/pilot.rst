Pilot tracker
=============

The pilot tracker (``ok_pilot``) measures the phase error of each data symbol from its equalized pilots and posts a correction to the equalizer before the symbol's data bins are released. The correction has two terms, a common phase error (cpe) and a phase slope across subcarriers, and the equalizer applies e^(-j 2 pi (cpe / 2^16 + k slope / 2^24)) to the data subcarrier with frequency index k. Both come from one least-squares line through the unwrapped phases of all the pilots of the symbol. The slope of the line is the phase slope, and its value at k = 0 is the common phase. Angles come from the library's pipelined CORDIC, and the divisions of the fit are made with reciprocals, since the tracker works once per symbol.

After the post, the same cpe and slope drive two second-order loops. The frequency loop steers the framer's NCO and the timing loop decides the framer's sample slips. The tracker sends one loop update per data symbol, and the framer applies the update of symbol m from data symbol m + 2 on.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 22 58

   * - Port
     - Interface
     - Use
   * - clk, rst_n
     - logic
     - Clock and synchronous active-low reset
   * - cfg
     - ok_cfg_if.reader
     - Loop enables and gain shifts of the burst's bank
   * - pilots
     - ok_pilot_if.tracker
     - Equalized pilots in, corrections out
   * - loop_update
     - ok_phase_if.source
     - One update per data symbol to the framer
   * - status
     - ok_status_if.pilot
     - Loop frequency after each update

Pilot interface
---------------

Both ends of ``ok_pilot_if`` belong to the back end. The pilot half has no ready, so the tracker takes one beat per cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Signal
     - Width
     - Meaning
   * - pilot_valid
     - 1
     - A pilot beat
   * - header
     - job_header_t
     - Header of the pilot's data job
   * - pilot_freq
     - 12
     - Frequency index k of the pilot, -N/2 to N/2 - 1
   * - pilot_value
     - eq_t
     - Equalized pilot times its sign, 1.0 = 4,096
   * - pilot_last
     - 1
     - Last pilot of the symbol
   * - pilot_none
     - 1
     - The symbol has no pilots. Sent once with ``pilot_last`` set, and the other fields are not used.
   * - post_valid
     - 1
     - One cycle, the correction below is for the symbol whose last pilot was received
   * - cpe
     - 16
     - Common phase error, signed, 2^16 per turn
   * - slope
     - 20
     - Phase slope, signed, 2^24 per turn per subcarrier

The equalizer sends the pilots of a symbol in list order and sends nothing more until the post, because it holds the symbol's data until then and the next symbol's pilots come after that data.

Estimator
---------

The tracker fits a straight line to the unwrapped pilot phases by least squares. Every pilot of the symbol carries the same weight and its magnitude never enters the fit, so unequal magnitudes bias neither the slope nor the common phase. A weak pilot still brings its full phase noise, and the spread this causes is given under Accuracy. A pilot whose value is zero in both parts carries no phase and is left out. For the remaining pilots p = 0 to P - 1 of a symbol in arrival order, with value v_p and frequency index k_p, and with >> an arithmetic (flooring) shift, the tracker forms

.. code-block:: text

   a_p = angle of v_p                                   (16 bits, 2^16 per turn)
   g_0 = 0,  f_0 = 0
   e_p = (a_p - a_0 - g_(p-1)) mod 2^16, taken as signed       for p >= 1
   f_p = g_(p-1) + e_p                                  unwrapped phase against pilot 0 (24 bits)
   g_p = g_(p-1) + (e_p >> 1)         for L >= 8           unwrap reference (24 bits)
   g_p = g_(p-1) + e_p                for L <= 7
   K   = sum of k_p                                     (20 bits)
   Q   = sum of k_p^2                                   (29 bits, unsigned)
   S   = sum of f_p                                     (32 bits)
   M   = sum of k_p f_p                                 (42 bits)
   den = P Q - K^2                                      (37 bits, never negative)
   num = P M - K S                                      (51 bits)

L is LOG2N of the symbol's header. The angles are taken by ``ok_cordic`` with IN_W = 16, ANGLE_W = 16 and ITERATIONS = 16 (and its default guard bits), as signed 16-bit values with 2^16 per turn. The library chapter gives the exact rules. Every width above holds the largest value with P = 256 and |k_p| <= 1,024, so no sum wraps. The sums are cleared by ``rst_n`` and after every post.

The two divisions of the fit use the reciprocal R. For an integer x from 1 to 2^37 - 1, let z(x) be the shift that puts x 2^z(x) in [2^36, 2^37), and

.. code-block:: text

   R(x) = floor(2^61 / (x 2^z(x)))                      in [2^24, 2^25]

Then

.. code-block:: text

   slope = 0                                                   when den = 0
   slope = (num R(den)) >> (53 - z(den)), clamped to -(2^19 - 1) .. 2^19 - 1   otherwise
   m     = S 2^8 - slope K                                     (40 bits)
   c     = (m R(P)) >> (69 - z(P))
   cpe   = (a_0 + c) mod 2^16

The slope is num / den scaled from 2^16 to 2^24 per turn, and c is the fitted phase at k = 0 against pilot 0, the mean of f_p less the slope times the mean of k_p. R has a relative error below 2^-24, so before the clamp the slope differs from the exact quotient by less than two LSB. When den = 0, which includes P = 1 and any list whose pilots share one frequency, the slope is zero and c is the mean of f_p. A symbol sent with ``pilot_none``, or whose pilots are all zero (P = 0), gets cpe = 0 and slope = 0. The sign of every pilot is already removed by the equalizer.

Each phase is unwrapped against the reference g. From N = 256 on, g follows the unwrapped phases with a gain of 1/2, so a pilot whose phase the noise has turned by nearly half a turn moves the reference by only half its error, and the next pilot is still unwrapped to the right turn. Unwrapping against the previous pilot alone loses a whole turn whenever a weak pilot is turned that far, which is common in a list of 128 pilots at 10 dB with some at half the nominal magnitude. On a steady phase ramp this reference lags the phases by one step, so the fit holds while the phase change between list neighbours, signal and noise together, stays below 1/4 turn. Up to N = 128 the lists are short, and g is the previous unwrapped phase, which holds up to half a turn. For a largest step of s subcarriers between list neighbours, the window error must stay below N / (2 s) samples up to N = 128 and N / (4 s) samples from N = 256 on (39 samples at N = 2,048 with a step of 13). Software must load the pilot list in increasing frequency order, because any other order raises s. A run of weak pilots (a faded band at 10 dB) can still let g drift by half a turn inside the run, and every later pilot is then unwrapped a turn off. Such a symbol's post is wrong by up to half a turn, and the reliability rule below keeps it out of the loops.

A symbol is reliable when den is not zero and every unwrap error is below 3/8 turn (|e_p| < 3 2^13). An error that large means the unwrap may have slipped, or the slope is near the end of its range. The loops take their error terms from reliable symbols only. On any other symbol (every ``pilot_none`` symbol included) both loops are frozen: no loop state changes and the symbol's update carries a zero step and a zero slip. The symbol still gets its post.

Implementation
~~~~~~~~~~~~~~

The pilot beat is registered at the port. One CORDIC takes a pilot a cycle, and the frequency index of each pilot waits in a shift register for its angle. The per-pilot products k_p^2 and k_p f_p have their own multipliers, because a pilot can arrive every cycle. The products that are formed once per symbol share one 51 x 27-bit multiplier, each in its fixed cycle after the last pilot. Every multiplier of the unit has three stages: the operands are registered, their partial-product rows are reduced by rows of full adders to two words, and the two words are added on ``ok_segmented_adder``. The wide sums also use ``ok_segmented_adder``. R(P) and R(den) come from two radix-4 restoring divisions of 2^61 by the normalized value, which form the three trial differences side by side and run while the last angles are taken. Because m R(P) = S 2^8 R(P) - slope K R(P) exactly, the products S R(P) and K R(P) are formed before the slope is known, and only slope K R(P) waits for it.

Accuracy
--------

unit.pilot (``make test TESTS=unit.pilot``) checks every post and the reliability of every symbol bit for bit against the rules above, computed in Python with the CORDIC rules of the library chapter, and measures the errors of the design's own slope and cpe against the line the pilots were made with. Sets of 200 symbols are sent at 10 dB per pilot (complex noise of a tenth of a unit pilot's power), with the phase drawn over a whole turn and the window error up to one sample either way. N = 64 uses the four pilots -20, -7, 7 and 20, and N = 2,048 uses 128 pilots from -826 to 826 in steps of 13. In the unequal sets the pilots alternate in pairs between magnitudes 1.5 and 0.5. The faded set has 100 symbols at N = 2,048 with list neighbours 48 to 79 at magnitude 0.3. The float64 column is a least-squares line through the same pilots' phases taken against the true line, which needs no unwrap.

.. list-table::
   :header-rows: 1
   :widths: 24 15 15 15 15 16

   * - Set
     - Slope RMS (samples)
     - Float64 slope RMS
     - cpe mean (degrees)
     - cpe RMS (degrees)
     - Not reliable
   * - N = 2,048, equal
     - 0.0137
     - 0.0137
     - -0.046
     - 1.160
     - 0 of 200
   * - N = 2,048, unequal
     - 0.0227
     - 0.0228
     - 0.196
     - 1.901
     - 32 of 200
   * - N = 2,048, faded band
     - 0.3175
     - 0.0162
     - 1.281
     - 28.287
     - 66 of 100
   * - N = 64, equal
     - 0.0771
     - 0.0771
     - 0.132
     - 6.418
     - 1 of 200
   * - N = 64, unequal
     - 0.2069
     - 0.1285
     - -0.569
     - 16.788
     - 6 of 200

The test fails if, at N = 2,048, the slope RMS exceeds 0.02 samples with equal magnitudes or 0.03 with unequal ones, or the mean cpe error of those two sets exceeds 0.5 degree. At N = 64 the pilots of magnitude 0.5 are at 4 dB, and the unwrap against the previous pilot of the four-pilot list slips in a few symbols, which is the excess over the float64 line. In the faded set 3 symbols slipped by a turn, which is the whole excess over the float64 line, and all of them were found not reliable. The same rule freezes the loops on many symbols whose weak pilots carry one large unwrap error without a slip.

Loops
-----

At the first beat of a symbol with ``header.symbol`` = 0, a ``pilot_none`` beat included, the tracker clears the loop state and latches ``freq_loop_en``, ``time_loop_en``, ``freq_kp_shift`` (kf_p), ``freq_ki_shift`` (kf_i), ``time_kp_shift`` (kt_p) and ``time_ki_shift`` (kt_i) from ``cfg.mode[header.bank]``, and LOG2N = L from the header. The loop state is per burst. Every value below is a two's complement integer of the width given, all sums wrap at that width, and >> is an arithmetic shift right (floor).

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - State
     - Width
     - Meaning
   * - started
     - 1
     - A reliable symbol has been seen in this burst
   * - ref
     - 16
     - cpe of the last reliable symbol
   * - phase
     - 32
     - Unwrapped phase error since the first reliable symbol, 2^16 per turn
   * - integral
     - 56
     - Integral branch of the frequency loop, 2^40 per turn per sample
   * - freq
     - 32
     - Loop frequency, 2^32 per turn per sample, the sum of all steps sent in the burst
   * - delay
     - 48
     - Predicted timing error of the next symbol against the window without slips, 2^24 per sample
   * - rate
     - 48
     - Timing drift per symbol, 2^24 per sample
   * - issued
     - 16
     - Sum of all slips sent in the burst
   * - last_slip
     - 2
     - Slip sent with the previous update of the burst

A clear sets every state to zero, so a burst without pilots reports a loop frequency of zero. For each symbol the tracker works out its update in this order. The intermediate values e (frequency loop) and new and step are 16 and 32 bits as written, x is 56 bits, and sigma is 16 bits. In the timing loop d, e and a are 48 bits, the width of delay, and every sum that forms them wraps at 48 bits.

Frequency loop, when ``freq_loop_en`` is set and the symbol is reliable:

.. code-block:: text

   e       = (cpe - ref) mod 2^16, taken as signed        e = 0 when started is clear
   phase   = phase + e
   ref     = cpe
   x       = phase 2^(24 - L)                             (56 bits)
   integral = integral + (x >> kf_i)
   new     = (integral >> 8) + ((x >> 8) >> kf_p)         (mod 2^32)
   step    = new - freq                                   (mod 2^32)
   freq    = new

Timing loop, when ``time_loop_en`` is set and the symbol is reliable:

.. code-block:: text

   sigma = issued - last_slip                       slips applied to this symbol's window
   d     = -(slope 2^L) + sigma 2^24                timing error against the window without slips
   delay = d                                        when started is clear
   e     = d - delay
   rate  = rate + (e >> kt_i)
   delay = delay + rate + (e >> kt_p)
   a     = delay + rate - issued 2^24               error expected at symbol m + 2
   slip  = +1 when a > 2^23, -1 when a < -2^23, and 0 otherwise
   issued    = issued + slip

``last_slip`` is set to the symbol's slip (zero when the timing loop is disabled or the symbol is frozen) after every update, and ``started`` is set after the update of a reliable symbol. A disabled loop keeps its state at zero and sends a zero step or slip.

The timing error d is the delay of the signal behind the unslipped window, in samples. A positive slope means the signal leads the window. A slip of +1 moves every later window one sample later, so it answers a signal that lags by more than half a sample. Because sigma is added back, d does not jump at a slip, and the timing loop is an ordinary second-order tracking loop whose dynamics do not include the two-symbol update delay.

The frequency loop closes through the framer's NCO, so its dynamics do include the delay. Its error is the unwrapped change of the cpe since the first reliable symbol, so a constant phase left by the channel estimate produces no frequency step. x converts a phase error per symbol into a frequency per sample by dividing by N rather than by the symbol period, which raises the loop gain by (N + G + L/K) / N, where the sync term is the mean sync length per data symbol. The unwrap of e is correct while the cpe moves by less than half a turn between reliable symbols.

Slips and the channel estimate
------------------------------

A slip never touches the stored channel estimate, which keeps the phase reference of the long training windows. A data window that lies sigma samples off its layout position sees the channel through an extra phase ramp of -sigma / N turn per subcarrier, -sigma 2^(24 - L) in slope units. That ramp is part of the slope measured on the symbol's own pilots, and the equalizer removes the measured slope from the symbol's data, so the correction follows each new window with no separate slip term. Only the timing loop needs sigma, to measure the drift against the unslipped window. The slope range of -(2^19 - 1) to 2^19 - 1 covers a window error of N/32 samples, which is two samples at N = 64.

The cpe is the fitted line at k = 0, so it has no range of its own. It is correct while the unwrap of the pilot phases holds and the slope is within its clamp, which is the narrower of the unwrap limit above and N/32 samples of window error. At N = 64 with the list -20, -7, 7, 20 the unwrap limit is 2.29 samples, so a window error of two samples is still corrected at the clamp, but its symbol is not reliable (its largest step reaches 7/16 turn). The timing loop keeps the error within half a sample plus its transient of about 6 r for a drift of r samples per symbol, which is 1.27 samples at N = 2,048, G = 512 and 50 ppm. With ``time_loop_en`` clear, the window error of a burst grows by r every symbol until it leaves that range.

Sync-word corrections
---------------------

A sync word can also move the windows (framer chapter, Sync words), and the tracker is not told of it, so sigma counts the loop's own slips only. A real move of the signal by s samples at a word is seen on the pilots of the symbols read before the word's slot, and the loop's delay starts to follow it. When the word's correction is applied, the pilots no longer show the move and d falls back to the loop's own slips. The delay then returns towards sigma without crossing it, so a is not driven past half a sample the other way and the loop does not slip against the word. Two cases leave a trace, both by the framer's rules. The framer takes a word only when it differs by two samples or more from the loop's own correction, so a loop that has already slipped part of a move keeps that part and the word adds the rest. A slip that the update of the symbol before the slot sends in the direction of the move is dropped by the framer, but the loop has counted it in ``issued``. At N = 128, G = 24, K = 1, L = 31 (J = 3) and a move of two samples, the loop then predicts an error of about -0.55 samples at the next update and sends one slip the other way, which reads one symbol one sample early, inside the guard, and it returns that slip at the update after.

At N = 64 a window error of two samples makes a symbol not reliable, so the loop is frozen on the symbols read with a move of two or more, and from N = 256 on the slot is two symbols after the word, so the loop sees the move on one symbol only. The runs top.sync_full/slip_back_* compare the window of every data symbol with the sent first path, so a slip back for one symbol fails them. With no timing drift, the loop's slips (BURST_SLIPS) and the words' shifts (SYNC_LAST) of each burst added up to the move:

.. list-table::
   :header-rows: 1
   :widths: 40 12 16 16 16

   * - Run
     - Move
     - Word shifts
     - Late slips
     - Early slips
   * - slip_back_late_2_k1_l255
     - +2
     - +2
     - 0
     - 0
   * - slip_back_late_2_k4_l127
     - +2
     - +2
     - 0
     - 0
   * - slip_back_early_2_k2_l255
     - -2
     - -2
     - 0
     - 0
   * - slip_back_late_3_k8_l127
     - +3
     - +2
     - 1
     - 0
   * - slip_back_early_3_k64_l255
     - -3
     - -3
     - 0
     - 0
   * - slip_back_late_2_n2048_k1_l255
     - +2
     - +2
     - 0
     - 0

The tracker would need the framer's applied correction of each window to measure against it directly, which would change the job header. It is not built, so the one early symbol above remains (top.sync/move_late_2_n128_g24_k1_l31_time_loop_windows).

Recommended gains
-----------------

Both loops should run with kp = 3 and ki = 8, which gives real closed-loop poles for a symbol period of up to 1.25 N (no sync words), and stable poles up to a symbol period of 5.3 N. Smaller kp (2 or less) is not recommended for the frequency loop, because with the two-symbol delay it loses stability at long symbol periods. Larger shifts narrow the loops and slow them down.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Input at kp = 3, ki = 8
     - Response
   * - frequency step of w turns per symbol
     - The cpe moves away from its value at the first reliable symbol by up to about 5.5 w, then returns to that value without crossing it, within 1% of the peak after about 130 symbols, and the loop frequency ends within 1% of the offset
   * - frequency ramp of r turns per symbol per symbol
     - The cpe settles to the constant 2^ki r N / T, where T is the symbol period in samples (205 r at T = 1.25 N), with no oscillation
   * - timing drift of r samples per symbol
     - The timing error peaks at about 6 r and decays to zero without crossing it, within 1% of its peak after about 130 symbols. One slip follows every sample of drift, each when the error passes half a sample

These figures are for a symbol period of 1.25 N. The unit test ``unit.pilot.loop`` checks the frequency step (at N = 64 and 2,048) and the ramp against them at the recommended gains, measuring a peak of 5.52 w, settling after 130 symbols and a lag of 205 r. For the timing loop it checks the number and sign of the slips and a residual delay within 0.55 + 7 r samples. The decay time of the timing error comes from the loop equations and is not measured.

Posts
-----

``pilots.post_valid`` is high for one cycle per symbol. The loop update of that symbol follows on ``loop_update`` a fixed time later, with the burst id and symbol index of the symbol's header, ``freq`` = step and ``slip``. ``status.loop_valid`` is high in the same cycle as ``loop_update.valid``, with ``status.loop_freq`` = freq after the update.

Timing
------

With the last pilot received in cycle t, the post is made in cycle t + 38, whatever the number of pilots, and in cycle t + 2 for a ``pilot_none`` beat. The angle of the last pilot leaves the CORDIC in cycle t + 19, S is complete in cycle t + 22 and M in cycle t + 25. R(P) is ready in cycle t + 17 and R(den) in cycle t + 24. The shared multiplier then forms K S, P M, num R(den) and slope K R(P) in turn, and the cpe follows two cycles after the last of them.

The loop update of a symbol posted in cycle p is sent in cycle p + 7. The equalizer's pilot latency keeps the next symbol's pilots at least 20 cycles behind the post, so the loop work never overlaps them.

Reset
-----

``rst_n`` clears the sums (P, K, Q, S and M) and the loop state, returns the tracker to waiting for pilots, and sets cpe and slope to zero. ``post_valid`` and ``loop_update.valid`` are low while ``rst_n`` is low.

Checks
------

The bound checker ``ok_pilot_checker`` asserts that pilots arrive only while the tracker waits for them and no symbol is pending, that every post answers a symbol whose last pilot was received, that a ``pilot_none`` beat is also the last, that ``post_valid`` is never unknown, that the sums are zero at the first pilot of a symbol, that a reciprocal is complete when the shared multiplier takes it, that den is never negative, and that every loop update follows a post and carries a slip of -1, 0 or +1.
