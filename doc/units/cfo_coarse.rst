Coarse frequency estimator
==========================

The coarse frequency estimator (``ok_cfo_coarse``) measures the carrier offset of each burst from the repeat correlation P = P0 + P1 of the detector. Between the detection and the plateau fall it takes one value of P every D samples, sums these terms in binary16, takes the angle of the sum with ``ok_cordic`` and scales it by 1/D into a 32-bit frequency word. One estimate is made per burst.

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
     - ``repeat_len`` and ``repeat_recip`` of the bank named by ``acq.bank``
   * - acq
     - ok_acq_if.coarse
     - ``detect``, ``bank``, ``burst_id``, ``fall``, ``timeout``, ``rearm`` and the correlation stream
   * - coarse
     - ok_phase_if.source
     - The frequency word of the burst
   * - status
     - ok_status_if.coarse
     - ``coarse_valid`` and ``coarse_freq``

Terms
-----

At the detection the unit latches the burst id, and D and ``repeat_recip`` of the bank in ``acq.bank``. The detector gives the detection and the fall in the same cycle as the correlation of that sample, so the terms are the values of ``acq.corr`` at the samples

.. code-block:: text

   detect_index + k D,   k = 0, 1, ...   up to and including fall_index, and k < 64

A timeout, or ``acq.rearm`` before the fall, ends the collection and no estimate is made for the burst.

Binary16 sum
------------

The first term T0 sets a block exponent for the burst. With ``m = max(|T0.re|, |T0.im|)``, the exponent is x = 6 - floor(log2 m), or x = 0 when m = 0, so the larger part of T0 lies in [64, 128) after scaling. Every term Tk, the first included, is then converted and added in order:

.. code-block:: text

   Sre = 0, Sim = 0                              (binary16 +0)
   Sre = add(Sre, fp16(Tk.re * 2^x))
   Sim = add(Sim, fp16(Tk.im * 2^x))

fp16() and add are the library's binary16 operators, built from the pipelined forms ``ok_fp16_from_fixed_pipe`` (5 cycles) and ``ok_fp16_add_pipe`` (5 cycles). Terms arrive at least 16 samples apart, far more than the 14 cycles from a term to its sum, so the accumulator needs no forwarding. The block exponent takes three cycles ahead of the conversion: the magnitudes of both parts are ORed, since the leading one of the larger part is the leading one of the OR, then the leading one is found within 6-bit groups, and then across them. The angle does not depend on the common scale, so the scale is not undone.

Angle and frequency word
------------------------

The two binary16 parts are brought to one fixed-point scale for the CORDIC. For each part v, let E(v) be its exponent field (1 for a subnormal or zero) and M(v) its 11-bit significand (the hidden bit is 1 only when the exponent field is not zero). With Emax the larger of E(Sre) and E(Sim):

.. code-block:: text

   X = (-1)^sign(Sre) * floor(M(Sre) * 2^4 / 2^(Emax - E(Sre)))
   Y = (-1)^sign(Sim) * floor(M(Sim) * 2^4 / 2^(Emax - E(Sim)))

X and Y are 16-bit signed values. An infinite part is treated as an exponent field of 31 with its fraction bits. The shifts take one cycle and the signs are applied in the next.

``ok_cordic``, built with ``ANGLE_W`` = 18 and 18 iterations and the library's default guard bits, returns the angle A of X + jY as an 18-bit signed fraction of a turn (A / 2^18 turns, in [-1/2, 1/2)). The frequency word is

.. code-block:: text

   freq = floor((A * repeat_recip + 2^9) / 2^10)

where ``repeat_recip`` = round(2^24 / D) is formed by the register file at commit. The product is formed one bit of ``repeat_recip`` a cycle into a carry-save pair that starts from the rounding constant 2^9, over 25 cycles, and the pair is then added in four 11-bit segments, one a cycle, so no stage holds a wide carry chain. This is A / 2^18 / D turns per sample times 2^32, rounded half up. The derotator removes e^(j 2 pi freq n / 2^32) from sample n, so ``freq`` has the sign of the received offset. An offset exactly at the wrap gives either alias, and the word never overflows, because ``|A| <= 2^17`` and D >= 16 keep the magnitude of ``freq`` within 2^27.

Accuracy
--------

The arithmetic is not the limit. The binary16 sums keep 11 significant bits over at most 64 terms, the CORDIC input 15 bits and the angle 2^-18 turn, all well below the angle error of half a subcarrier spacing (2 pi D / (2N) radians) that the fine estimate can still correct. The limit is the choice of terms. Terms are taken up to the fall, which comes ``fall_dwell`` samples after the plateau has ended, so the windows of the last terms hold samples of the long training, whose lag-D products have random phase at full power. Their weight grows with ``fall_dwell`` and shrinks as 1 / sqrt(D). At N = 2,048 with D = 16 the resulting error reaches half a spacing, so the residual frequency target is not met in that mode, while D = 64 meets it (top.residual_cfo, runs n2048_10db and n2048_d64_10db). A rule that leaves out the terms of the last ``fall_dwell`` + D samples before the fall would remove this error, and it needs the same change in the reference model.

Output
------

The estimate leaves on ``coarse`` as one ``valid`` pulse with ``burst_id`` of the burst, ``symbol`` 0, ``slip`` 0 and ``freq``. It comes a fixed number of cycles after the fall (18 cycles from ``acq.corr_valid`` of the fall to the aligned parts, the CORDIC latency and 31 cycles for the scaling). ``status.coarse_valid`` and ``status.coarse_freq`` are the same signals. The fields hold their values until the next estimate, and are undefined before the first one after reset.

A detection while the previous estimate is still in its pipeline (within about 70 cycles of the fall) discards that estimate. The detector stays busy until the framer re-arms it, so this does not happen in operation.

Reset
-----

Reset returns the unit to idle with no estimate pending. A burst whose detection came before the reset produces nothing.
