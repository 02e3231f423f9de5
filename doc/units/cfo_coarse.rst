Coarse frequency estimator
==========================

The coarse frequency estimator (``ok_cfo_coarse``) measures the carrier offset of each burst from the repeat correlation P = P0 + P1 of the detector. From the detection on it takes one value of P every D samples, keeps the terms that the plateau fall shows to lie inside the short training, sums them in binary16, takes the angle of the sum with ``ok_cordic`` and scales it by 1/D into a 32-bit frequency word. One estimate is made per burst.

The terms are taken D samples apart, so their correlation windows do not overlap and their noise is independent. At most 64 terms are summed, which keeps the binary16 sum well away from stalling. The angle of P is 2 pi D f for an offset of f cycles per sample, so the estimate is unambiguous for offsets within plus or minus fs / (2D).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 16 22 62

   * - Port
     - Interface
     - Use
   * - clk, rst_n
     - logic
     - Clock and synchronous active-low reset
   * - cfg
     - ok_cfg_if.reader
     - ``repeat_len``, ``repeat_recip`` and ``fall_dwell`` of the bank named by ``acq.bank``
   * - acq
     - ok_acq_if.coarse
     - ``detect``, ``bank``, ``burst_id``, ``fall``, ``timeout``, ``rearm`` and the correlation stream with its plateau test (``corr_pass``) in, ``coarse_reject`` and ``coarse_reject_id`` out
   * - coarse
     - ok_phase_if.source
     - The frequency word of the burst
   * - status
     - ok_status_if.coarse
     - ``coarse_valid`` and ``coarse_freq``

Terms
-----

At the detection the unit latches the burst id, and D, ``repeat_recip`` and ``fall_dwell`` of the bank in ``acq.bank``. The detector gives one ``acq.corr_valid`` per sample in index order, with the detection and the fall in the same cycle as the correlation of their sample. The age of a sample is its index minus ``detect_index``, modulo 2^32, which is also the number of correlation beats since the detection. Term k is the value of ``acq.corr`` at age kD, and its check is ``acq.corr_pass`` at age (k + 1)D, the detector's plateau test of the sample D samples after it. With F = max(``fall_dwell``, 1), as in the detector, and the fall at age a_f = ``fall_index`` - ``detect_index`` (modulo 2^32), the sum contains exactly the terms

.. code-block:: text

   every k with 0 <= k <= 63, kD + F + D <= a_f and the check of term k passed

At most 64 terms are summed. A term with kD + F + D = a_f becomes safe in the sample of the fall itself and is included. A burst with no kept term gets no estimate and is rejected (see Output). The check window reaches D samples past the term, so a term whose check passes ends, with no noise, at least D sqrt(thr) samples before the short training does. A failed check drops only its own term, so a noise dip in the middle of the plateau costs one term.

The rule leaves out every term taken in the last F + D samples before the fall. The last F samples before the fall failed the plateau test, so the short training had ended within their windows, and a term taken up to D samples before the first of them can read long-training samples, whose lag-D products have random phase at full power. Such terms would bias the angle by a growing part of a subcarrier spacing as ``fall_dwell`` grows and D shrinks.

A timeout, or ``acq.rearm`` in any cycle after the detection up to and including the cycle of the fall, ends the collection: the pending terms are dropped and no estimate is made for the burst. A detection while a burst is collecting starts the new burst and drops the pending terms of the old one.

Pending terms
-------------

A term cannot be judged until F + D samples after it, so every term waits in a FIFO of pending terms. The term is converted to binary16 with the block exponent of the burst, as described below, and its pair of binary16 parts enters the FIFO 10 cycles after its sample. The FIFO is the library's ``ok_fifo`` with 64 entries of 32 bits, and its flush input empties it. Up to all 64 terms can be pending at once, when F + D exceeds 63D. The checks are kept apart in a 64-bit register, written in order at ages D, 2D and so on up to 64D.

A release counter is loaded at the detection with F + D - 1. It counts down by one on every later sample, and on reaching zero it is loaded with D - 1, so it is zero on the samples of age kD + F + D for k >= 0. On each such sample the head of the FIFO, which is term k, is popped when the FIFO is not empty, and it enters the sum when its check passed. Term k is pushed at least F + D >= 17 samples before its release, and its check arrives at least one sample before it, so both are always present for k <= 63, and the FIFO is empty on the releases after term 63.

At the fall the release of the fall sample is made first, and the FIFO is then emptied. The FIFO is also emptied at every detection, timeout and re-arm, and a term is pushed only while the burst is collecting, so it is empty whenever no burst collects and a term never outlives its burst. A term taken at the fall sample could never qualify and is not taken. The sum is not drained at the fall, so the estimate leaves a fixed time after it (see Output).

Binary16 sum
------------

The first term T0 sets a block exponent for the burst, whether it is kept or not. With ``m = max(|T0.re|, |T0.im|)``, the exponent is x = 6 - floor(log2 m), or x = 0 when m = 0, so the larger part of T0 lies in [64, 128) after scaling. Every included term Tk is then converted and added in order of k:

.. code-block:: text

   Sre = 0, Sim = 0                              (binary16 +0)
   Sre = add(Sre, fp16(Tk.re * 2^x))
   Sim = add(Sim, fp16(Tk.im * 2^x))

fp16() and add are the library's binary16 operators, built from the pipelined forms ``ok_fp16_from_fixed_pipe`` (5 cycles) and ``ok_fp16_add_pipe`` (5 cycles). A term reaches the sum 7 cycles after its release. The releases are D samples apart, so the accumulator needs no forwarding. The block exponent takes three cycles ahead of the conversion: the magnitudes of both parts are ORed, since the leading one of the larger part is the leading one of the OR, then the leading one is found within 6-bit groups, and then across them. The angle does not depend on the common scale, so the scale is not undone.

Angle and frequency word
------------------------

The two binary16 parts are brought to one fixed-point scale for the CORDIC. For each part v, let E(v) be its exponent field (1 for a subnormal or zero) and M(v) its 11-bit significand (the hidden bit is 1 only when the exponent field is not zero). With Emax the larger of E(Sre) and E(Sim):

.. code-block:: text

   X = (-1)^sign(Sre) * floor(M(Sre) * 2^8 / 2^(Emax - E(Sre)))
   Y = (-1)^sign(Sim) * floor(M(Sim) * 2^8 / 2^(Emax - E(Sim)))

X and Y are 20-bit signed values, and the larger of them has a magnitude of at least 2^18 unless both parts are zero or subnormal. An infinite part is treated as an exponent field of 31 with its fraction bits. The shifts take one cycle and the signs are applied in the next.

``ok_cordic``, built with ``IN_W`` = 20, ``ANGLE_W`` = 18 and 18 iterations and the library's default guard bits, returns the angle A of X + jY as an 18-bit signed fraction of a turn (A / 2^18 turns, in [-1/2, 1/2)). The frequency word is

.. code-block:: text

   freq = floor((A * repeat_recip + 2^9) / 2^10)

where ``repeat_recip`` = round(2^24 / D) is formed by the register file at commit. The product is formed one bit of ``repeat_recip`` a cycle into a carry-save pair that starts from the rounding constant 2^9, over 25 cycles, and the pair is then added in four 11-bit segments, one a cycle, so no stage holds a wide carry chain. This is A / 2^18 / D turns per sample times 2^32, rounded half up. The derotator removes e^(j 2 pi freq n / 2^32) from sample n, so ``freq`` has the sign of the received offset. An offset exactly at the wrap gives either alias, and the word never overflows, because ``|A| <= 2^17`` and D >= 16 keep the magnitude of ``freq`` within 2^27.

Accuracy
--------

The arithmetic is not the limit. The binary16 sums keep 11 significant bits over at most 64 terms. The alignment truncates only a part smaller than 2^-7 of the larger one, which moves the angle by less than 2^-18 radian, and the CORDIC adds at most 1.5 LSB of 2^-18 turn. All three are well below the angle error of half a subcarrier spacing (2 pi D / (2N) radians) that the fine estimate can still correct. The limits are the noise of the terms kept and the samples of the short training that the rule of Terms leaves out. With few repeats, a short D and a large N, the noise alone can take the word past half a spacing at low SNR.

A kept term can still read long-training samples in two cases. A spurious pass that falls exactly on a term's check sample keeps that term, and a plateau test that keeps passing on the long training (at a low threshold and with some channels) passes the checks of the terms just after the training as well. The first case needs a check sample inside the fall dwell, so it arises only when F is larger than about D / 2. A burst whose detection comes so late that no term is kept is rejected rather than estimated from contaminated terms.

Once the LTS copies are derotated by the coarse plus fine estimate, a coarse error within half a subcarrier spacing is removed by the fine estimate, so a leaked term costs a burst only when it takes the word past half a spacing. ``dv/pymodel/coarse_leak.py`` measures this in double precision on two-antenna bursts of 10 repeats with a flat fading channel, offsets up to 0.45 of the unambiguous range, a threshold of 0.3, a rise dwell of 16 and F = 8. It forces a pass on the check of the first term past the short training (with F = 1.5 D, so that the check lies before the fall), or passes the plateau test for 2D samples into the long training, and compares both with the rule alone. The table gives the share of estimates that end more than 0.05 of a spacing off after the fine estimate, which in every case were whole-spacing aliases (2,000 bursts per case at 10 dB, 1,000 at 30 dB).

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - N / D
     - Rule, 10 dB
     - Spurious pass, 10 dB
     - Long training passes, 10 dB
     - Rule, 30 dB
     - Spurious pass, 30 dB
     - Long training passes, 30 dB
   * - 64 / 16
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - 512 / 16
     - 0.5%
     - 0.5%
     - 0.7%
     - 0
     - 0
     - 0
   * - 2,048 / 16
     - 8.7%
     - 25.7%
     - 23.9%
     - 0
     - 13.9%
     - 11.0%
   * - 2,048 / 64
     - 0.3%
     - 0
     - 0.1%
     - 0
     - 0
     - 0

Leaked terms are therefore harmless after the fine estimate up to N / D = 32, where the RMS error after it stays near the rule's figure (0.0058 and 0.0682 of a spacing at N = 64 and 512 at 10 dB, aliases included). At N / D = 128 they are not. Closing that case needs a test of each term that does not rest on the plateau test, such as the length of the short training or a phase check against the running sum, and neither is built. Until the copies are derotated by the fine estimate, every leaked term adds its error to the copies as well.

Output
------

The estimate leaves on ``coarse`` as one ``valid`` pulse with ``burst_id`` of the burst, ``symbol`` 0, ``slip`` 0 and ``freq``. ``coarse.valid`` is high exactly 69 cycles after the cycle of ``acq.corr_valid`` of the fall, whatever D, F and the sample rate. Of these, 18 cycles take the sum to the aligned parts, 20 are the CORDIC latency and 31 the scaling. ``status.coarse_valid`` and ``status.coarse_freq`` are the same signals. The fields hold their values until the next estimate, and are undefined before the first one after reset.

A burst with no kept term gives, at the same time, a one-cycle ``acq.coarse_reject`` pulse with ``acq.coarse_reject_id`` set to its burst id instead of ``coarse.valid``, and ``coarse`` and the status keep their previous values. The framer ends such a burst as a rejection.

A detection in the 15 cycles after the fall discards the estimate of the fall. A later detection does not stop it, and the estimate then leaves with the old ``burst_id`` while the new burst collects. The detector stays busy until the framer re-arms it, so neither happens in operation.

Reset
-----

Reset returns the unit to idle with no estimate pending. A burst whose detection came before the reset produces nothing.
