Front end
=========

The front end (``ok_frontend``) accepts the sample pairs of the two ADC streams, numbers them, removes the DC offset of each antenna, measures power, runs the AGC loop that drives the RF gain, and writes every sample into a look-back ring buffer per antenna. It feeds the detector with the live stream, which carries each new sample together with the samples D and 2D earlier, and it serves the two burst read ports of the framer.

Every sample travels the same fixed pipeline, so all results are in sample order. A sample whose strobe is in cycle t is seen by the downstream units as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 20

   * - Event
     - Cycle
   * - ``live.valid`` for the sample
     - t + 5
   * - ``gain_index`` and ``status.power`` after the sample's AGC step
     - t + 6
   * - ``status.clip`` pulse for the sample
     - t + 6
   * - ``status.input_error`` pulse for a dropped strobe
     - t + 2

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
   * - adc_sample, adc_valid
     - sample_t [2], logic [2]
     - Antenna samples and strobes, registered on entry
   * - gain_index
     - logic [6:0]
     - RF gain, 1 dB per step
   * - gain_freeze
     - logic
     - ``acq.busy`` delayed by one cycle
   * - cfg
     - ok_cfg_if.reader
     - ``mode[active_bank]`` for D (``repeat_len``) and ``two_ant``, and ``global_cfg``
   * - acq
     - ok_acq_if.frontend
     - ``busy`` freezes the DC estimate and the gain, ``settling`` out (see AGC)
   * - live
     - ok_sample_if.source
     - One beat per accepted sample
   * - fft_ring, corr_ring
     - ok_ring_rd_if.ring
     - Burst read ports of the FFT feeder and the correlator feeder
   * - status
     - ok_status_if.frontend
     - ``input_error``, ``clip`` and ``power``

Input acceptance
----------------

The strobes and samples are registered on entry. In two-antenna mode a pair is present when both bits of ``adc_valid`` are high in the same cycle. In one-antenna mode only ``adc_valid[0]`` counts, and the antenna 1 sample is replaced by zero from this point on, so it contributes nothing to clipping, power or the ring. The mode is ``two_ant`` of the active bank in the cycle after the strobe. While no bank is ACTIVE, TWO_ANT of bank 0 is used as written (zero after the hard reset).

A pair is accepted when it is present and at least 4 cycles (``CYCLES_PER_SAMPLE``) have passed since the previous accepted pair, that is, strobes in cycles t and t + 4 are both accepted. A cycle with any counted strobe bit high that does not lead to an accepted pair (antennas out of step, or too close to the previous pair) raises ``status.input_error`` for one cycle and the sample is dropped. A dropped strobe does not restart the spacing count.

Every accepted sample is processed with the values that DC_CFG, AGC_CFG, AGC_TARGET, AGC_GAIN and CLIP_CFG held in the cycle of its strobe, from DC removal and clipping to its AGC step. A write to one of them therefore applies from the first sample whose strobe comes after the cycle in which the write completes, and a sample already in the pipeline keeps the old values. The one exception is the gain while ``AGC_ENABLE`` is low (see AGC), which follows the register in every cycle.

The sample index is a 32-bit count of accepted pairs. The first pair after reset has index 0, and the count wraps.

The count is held in ``next_index`` of ``ok_frontend`` (``ok_ofdm_rx.u_frontend.next_index``), the index that the next accepted pair will get. The ring keeps the write position in ``wr_index`` of ``ok_frontend_ring`` (``ok_ofdm_rx.u_frontend.u_ring.wr_index``), the index below which every sample is in the RAM. A testbench that starts the count at a value S other than 0 must deposit S into both registers in the same cycle, after ``rst_n`` has risen and before the first pair is accepted. S must be a multiple of 4, because the ring packs samples 4j to 4j + 3 into one word. Every other index in the front end is copied from ``next_index`` when a pair is accepted, so nothing else needs a deposit.

DC removal
----------

Each of the four parts (I and Q of each antenna) has its own leaky integrator. The estimate ``dc`` is a signed number with 16 fraction bits (28 bits in all), reset to zero. For the input part x and the setting s = ``DC_SHIFT``:

.. code-block:: text

   e   = x * 2^16 - dc
   y   = saturate12(floor((e + 2^15) / 2^16))
   dc' = dc + floor(e / 2^s)

Saturation limits y to -2,048 to 2,047. The update is skipped for a frozen sample, which is one whose strobe came in a cycle where ``acq.busy`` was high. While ``DC_ENABLE`` is low the estimate is held at zero, so y equals x. The time constant is 2^s samples.

Power measurement
-----------------

Power is measured on the DC-removed samples over blocks of B = 2^k samples, where k is ``POWER_LOG2`` with values below 2 taken as 2. The blocks run back to back from reset, and a block ends with the sample at which the block count reaches B - 1 or more (so a smaller ``POWER_LOG2`` takes effect at once). For each antenna the block sum is S = sum of (re^2 + im^2), and the mean is m = min(floor(S / B), 2^24 - 1).

The power level L is reported in dB relative to one LSB squared, 512 codes per dB, as a 16-bit unsigned number:

.. code-block:: text

   L = 0                          when m = 0
   L = TE[p] + TF[f]              otherwise, with
   p = floor(log2(m))             (0 to 23)
   f = floor(m * 64 / 2^p) - 64   (0 to 63)
   TE[p] = round(512 * 10 * log10(2) * p)
   TF[f] = round(512 * 10 * log10(1 + f / 64))

``round`` rounds half up, and no table entry is an exact half. ``status.power[a]`` holds the level of antenna a from the last completed block. It is zero after reset and is updated at the AGC step of the first sample after the block (see below).

AGC
---

The AGC runs one step per accepted sample, in the cycle that the sample's squares reach it (t + 5). All its registers change together at the step, each from the values they held before it. The state is the gain, the settle count, the running block sums and clip count, the ``clean`` flag of the open block, a stage 1 entry (the block that ended at the previous step) and a stage 2 entry (the block before that, whose levels are in ``status.power``).

At the step of a sample:

#. If stage 2 holds a block, ``AGC_ENABLE`` is set and the sample is not frozen, the gain takes the proposal below. The settle count is reloaded with ``SETTLE`` if the proposal changed the gain, so a change of ``GAIN_INIT`` while ``AGC_ENABLE`` is low does not reload it. Otherwise the settle count is decreased by one if it is not zero.
#. Stage 2 takes stage 1. If stage 1 holds a block, ``status.power`` takes its two levels.
#. If this sample ends a block, stage 1 takes the block (its sums including this sample, its ``clean`` flag and its clip flag), and the running sums, clip count and ``clean`` are restarted. Otherwise stage 1 is emptied and the sample is added to the running block.

A block is clean when the settle count was zero before the step of every one of its samples. It is clipped when ``CLIP_COUNT`` is not zero and the number of clipped samples in it, counted to at most 15, is at least ``CLIP_COUNT``. A sample is clipped when, on either counted antenna, the raw input I or Q (before DC removal) is at or above ``CLIP_LEVEL`` or at or below -``CLIP_LEVEL``. Each clipped sample also pulses ``status.clip``.

The proposal for the block in stage 2 is formed from the current gain g and the settling flag before the step:

.. code-block:: text

   level = max(L0, L1)
   d     = floor((AGC_TARGET - level + 256) / 512)      integer dB
   band  = DEADBAND                        if the settling flag is set
         = DEADBAND + HYSTERESIS           if it is clear
   step  = -CLIP_STEP                      if the block is clipped
         = 0                               else if not clean, or |d| <= band
         = sign(d) * STEP_MAX              else if |d| > STEP_MAX
         = d                               otherwise
   g'    = g + step, then GAIN_MAX if above it, then GAIN_MIN if below it

A positive step raises the gain. The fast attack on clipping applies during settling as well, because it ignores ``clean``. The decision for a block ending at sample n is therefore applied at the step of sample n + 2 and reaches ``gain_index`` 6 cycles after that sample's strobe. While ``AGC_ENABLE`` is low the gain follows ``GAIN_INIT`` in every cycle.

The freeze also stops the fast attack, so a freeze must start from a settled gain. The front end therefore drives ``acq.settling``, and the detector counts no rise on a sample that came with it high. The flag is set by reset, by every sample that came with ``AGC_ENABLE`` low and at every step that changes the gain. A step that keeps the gain sets it to the inverse of the decided block's ``clean`` flag, so it clears only when a block whose samples all came after the settle count ran out has been decided without a change. A clipped block at ``GAIN_MIN`` keeps the gain, and so does a weak block at ``GAIN_MAX``. The output is low with the live beat of a sample that came with ``AGC_ENABLE`` low. A frozen sample changes neither the gain nor the flag, so the flag keeps its value through a burst. The settle count, the block sums and both stages run on. The live beat of a sample and its AGC step come in the same cycle, so the flag seen with the beat is the value before that sample's step.

The loop settles to within DEADBAND of the target and then holds its gain until the level is more than DEADBAND + HYSTERESIS off. Without the wider band a level that settles near the edge of the deadband steps again a few blocks after the flag has cleared, because the block power moves with the noise and, with ``DC_ENABLE`` set, with the DC estimate. The flag is then set again and the detector's rise count starts over. A clipped block still attacks at once, whatever the band.

A burst is detected only when its short training outlasts the settling. With blocks of B samples, a settle count S, c clip-attack steps and m further steps until the level is within the deadband, the flag clears about c B + m (S + 2B) + B + 2 samples after the burst starts. The detection then needs the rise dwell on top, and the coarse estimate about D + F samples of plateau after the detection (F the fall dwell), besides the 2D samples the metric needs after the last gain change. With B = 16, S = 24 and steps of at most 6 dB, a burst 13 dB above a settled loop clears the flag about 113 samples after its start, which leaves too little of a 10-repeat training of D = 16. The reset values below are chosen so that such a training is long enough.

After reset the gain is ``GAIN_INIT``, the settle count is ``SETTLE``, both stages are empty, ``clean`` is set and the block count is zero. Because the front end is held in reset by the soft reset, ``gain_index`` also returns to ``GAIN_INIT`` then.

Reset values
~~~~~~~~~~~~

The reset values of DC_CFG, AGC_CFG, AGC_TARGET, AGC_GAIN and CLIP_CFG make a loop that settles within a training of 10 repeats of D = 16. The loop takes large steps on short blocks, and the settle count only just covers the delay of the gain path. The delay runs from the step to the first sample converted at the new gain. It is 2 samples in the front end plus the settling time of the RF gain stages (8 samples in the testbench's RF model), so about 10 samples at 20 MSps. The values assume a delay of at most 10 samples. ``AGC_ENABLE`` and ``DC_ENABLE`` are low after reset. Software sets ``GAIN_INIT`` and the gain range for its RF before it sets ``AGC_ENABLE``, and keeps the other fields.

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - Field
     - Reset
     - Reason
   * - POWER_LOG2
     - 4
     - B = 16 = D, so every block holds exactly one repeat and every block of the training measures the same power.
   * - SETTLE
     - 12
     - At least the delay plus 2, so a clean block sees only the new gain, and at most B - 2, so the second block after a step is clean.
   * - CLIP_STEP
     - 15
     - Three attacks cover 45 dB.
   * - CLIP_COUNT
     - 12
     - More than the delay. The block after an attack still starts at the old gain, and it attacks again only when the new gain clips too.
   * - CLIP_LEVEL
     - 2,000
     - Close to full scale (2,047), so only samples at or next to the rails count.
   * - STEP_MAX
     - 15
     - One step after the attacks reaches the deadband.
   * - DEADBAND
     - 3
     - The power of a 16-sample block of noise rarely moves by more than 3 dB, so the loop keeps still between bursts.
   * - HYSTERESIS
     - 2
     - A settled loop steps only for a level more than 5 dB off the target.
   * - AGC_TARGET
     - 0x691B
     - 52.55 dB, a mean power of 300 LSB RMS in each of I and Q, which leaves 16.7 dB to full scale for the peaks of the burst.
   * - GAIN_INIT, GAIN_MIN, GAIN_MAX
     - 0, 0, 127
     - The whole index range, starting from the lowest gain.
   * - DC_SHIFT
     - 8
     - Used only with ``DC_ENABLE`` set. A faster DC estimate follows the clipped samples of the attacks and moves the block power afterwards, and with ``DC_SHIFT`` at 4 or 6 the ``model.agc`` sweep below detected bursts as late as sample 145.

An attack is followed by the next decision one block later. A step, and an attack that a step follows, are followed two blocks later, because the block after a change is never clean. The flag therefore clears about (c + 2m + 2) B + 2 samples after the burst starts at the latest, where one block is added for a burst that starts too late in a block to clip it. A burst up to 40 dB above the level that the loop had settled on normally takes at most three attacks and one step, so the flag clears by sample 7B + 2 = 114 of the training. The flag clears 2B samples after the last step, about 22 samples after the new gain reaches the input, so the first 10 or so samples of the rise dwell still have the old gain in the 2D window of the metric. A few of them can fail the plateau test and restart the rise count. A detection by sample 136 still leaves the D + F = 24 samples that the coarse estimate needs. A longer training only adds plateau after the detection, so the same values serve it too.

Verification
~~~~~~~~~~~~

The rules that the tests check are the flag's clearing by sample 7B + 2 = 114 of a 10-repeat training and a detection by sample 136, for bursts 15 to 40 dB above a loop settled on noise, and no second settling within the training once the flag has cleared.

``unit.frontend`` checks the flag's bound and the absence of a second settling on 8 trainings in each of its runs two_ant_seed1, two_ant_seed2 and one_ant_seed3, each 15 to 40 dB above a loop settled on noise, with the loop fields at their reset values, ``DC_ENABLE`` set and an RF delay of 8 samples on the gain. Without hysteresis it saw a second settling in 2 of its 24 trainings, and with HYSTERESIS 2 in none (latest clearing at sample 101). Its deadband case settles a tone 3.25 dB below the target and then moves it between 3.25 and 3.75 dB below, three blocks at a time, with HYSTERESIS 0 and 2. The gain must step on the edge with 0 and must not with 2, and a move to 6.5 dB below must step with 2.

``model.agc`` runs the reference model through the testbench's burst generator and RF model on 252 bursts, 15 to 45 dB above a loop settled on noise, with a threshold of 0.3, a rise dwell of 16 and the reset values with HYSTERESIS 0. Its run ``short_training`` has 10 repeats, ``long_training`` 24, and ``short_training_dc8`` 10 with ``DC_ENABLE`` set. In all three the latest clearing came at sample 114 and the latest detection at sample 129.

``top.range_mix`` runs the ``agc_sts10`` cases (bursts 7, 13, 20 and 30 dB above the gain's starting point, with clipping during settling) with ``AGC_ENABLE`` set, ``GAIN_INIT`` and the gain range written, and every other DC, AGC and clip field at its reset value. Every burst must be detected and received.

Ring buffer
-----------

Each antenna has a ring of 4,096 DC-removed samples in one ``ok_ram_sp`` of 1,024 words of 96 bits. Sample n is kept in word floor(n / 4) mod 1,024 at bits [24 (n mod 4) + 23 : 24 (n mod 4)], as a sample_t. Four samples are gathered in registers and written as one word, so ``wr_index``, the index below which every sample is in the RAM, is a multiple of 4. It starts at 0 after reset and advances by 4 in the cycle after each word write. Each read port (``ok_frontend_port``) drives it on its own interface, so that every interface signal has its driver inside the module that owns the modport. The word that completes with sample 4j + 3 is written in the first cycle of slot 0 (table below) that lies 5 or more cycles after that sample's strobe, which is 5 to 20 cycles after it, and ``wr_index`` includes the word from the next cycle. Slots are counted from the first cycle after the last reset, hard or soft, which is slot 0.

The RAMs of both antennas share one address and a 16-cycle slot schedule that starts at reset. Every owner is served only in its own slots, so none of them waits for another.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Slots (cycle mod 16)
     - Owner
     - Use
   * - 0
     - write
     - the gathered word, if one is waiting
   * - 1, 5, 9, 13
     - fft_ring
     - one word of its current request
   * - 3, 7, 11, 15
     - corr_ring
     - one word of its current request
   * - 2, 10
     - lag D tap
     - the next word of the tap window
   * - 6, 14
     - lag 2D tap
     - the next word of the tap window
   * - 4, 8, 12
     - none
     -

Thirteen of the 16 slots are used. A sequential reader needs one word per four samples, so each burst port gets exactly the word rate for one sample per cycle.

Live stream
-----------

The live beat of sample n carries ``index`` = n, ``current`` (the DC-removed sample of both antennas), ``lag_one`` (the ring sample at index n - D) and ``lag_two`` (at n - 2D). D is ``repeat_len`` of the active bank in the cycle after the sample's strobe. The taps are read through a window of two consecutive words per tap, and the next word is fetched in the tap's slots. ``lag_one`` and ``lag_two`` are undefined when the tapped index is below 0, and for up to 8 samples after D changes while the window refills. The detector never uses them in either case. The register file changes the active bank only while the detector is idle and not deciding, so D never changes during a burst that the detector has found.

Burst read ports
----------------

A request is accepted in a cycle with ``req_valid`` and ``req_ready`` both high. It names the first sample (``req_start``), the number of samples (``req_count``, 1 to 4,092) and the antennas (``req_antennas``). A request with a count of 0 is accepted and returns nothing. The port then makes ``req_count`` responses, one per cycle at most, with ``rsp_index`` running from ``req_start`` up by one. ``rsp_sample[a]`` carries antenna a for every antenna in the request and is undefined for the others. ``rsp_last`` marks the final response of the request.

The port reads one word in each of its slots while it has room for it, so the first response comes 5 to 8 cycles after the cycle of acceptance and responses then follow in every cycle, except that a request whose start is not a multiple of 4 may leave a gap after its first word. ``req_ready`` is low from acceptance until the port has issued the read of the request's last word, and a new request can be accepted from then on. Its responses follow those of the previous request without interleaving.

``rsp_overwritten`` is set on a response when (``wr_index`` - ``rsp_index``) > 4,092 (``RING_SPAN``) as a signed 32-bit difference, using the ``wr_index`` on the port in the same cycle as the response. The word is read before the response, and ``wr_index`` never decreases, so every sample that was already overwritten when it was read is flagged. A sample is flagged up to 4 samples earlier than strictly needed.

The reader must request only samples below ``wr_index`` at acceptance. That is, (``wr_index`` - (``req_start`` + ``req_count``)) must be 0 or more as a signed difference. A request that breaks this returns undefined samples and is caught by an assertion.

Reset
-----

While ``rst_n`` is low, strobes are ignored and ``req_ready`` of both read ports is low. Reset clears the sample index, the spacing check (the first strobe after reset is accepted), the DC estimates, the AGC state as above, ``wr_index``, the slot schedule, the tap windows and both read ports (no response pending, ``req_ready`` high from the second cycle after reset). The RAM contents are not cleared. Nothing reads a ring word before it is written, except the detector taps, which the detector masks.
