Equalizer and combiner
======================

The equalizer (``ok_eq``) combines the antennas of each received bin by maximal-ratio combining, divides by the combined channel energy through a per-subcarrier reciprocal, removes the phase error that the pilot tracker measures for the symbol, and attaches a channel-state weight for the demapper. It takes one bin per cycle. Each bin's channel estimate is read from the channel store when the bin is accepted. The pilots of a symbol are equalized first and sent to the pilot tracker, and the symbol's data bins are held at the input until the tracker has posted its correction. The arithmetic is fixed point, except that the channel estimate arrives in binary16 and is turned into a block-floating value with one exponent per bin.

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
     - NPILOT, NDATA and LLR_SCALE of the burst's bank
   * - data_bins
     - ok_bin_if.sink
     - Pilot bins, data bins and markers from the channel estimator
   * - store
     - ok_store_rd_if.reader
     - Channel estimate of each bin, and the burst's noise variance
   * - pilots
     - ok_pilot_if.equalizer
     - Equalized pilots to the tracker, corrections back
   * - symbols
     - ok_symbol_if.source
     - Equalized data subcarriers, weights and markers to the demapper

Beat handling
-------------

Beats are taken from ``data_bins`` in order. A burst's settings are latched when its first beat that is not a marker reaches the head of ``data_bins``, which is the case when no settings are latched or the beat's burst id differs from the latched one. NPILOT, NDATA and LLR_SCALE are taken from ``cfg.mode[header.bank]`` and the noise variance from ``store.noise_var``. That beat is held until every data bin and marker of the previous burst has left the pipeline for the output buffer, because the burst's weight factor replaces the one in use, until the tracker has posted for every symbol whose pilots were sent, and until the weight factor of the previous latch has been formed (below), and then for one cycle while the settings are latched. Latching also ends any symbol left open, which happens only when a reset upstream cut the previous burst short without its marker. Every marker releases the latched settings.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Beat
     - Handling
   * - marker
     - Forwarded behind every earlier beat, with ``symbol`` and ``weight`` zero. It ends the current symbol.
   * - poisoned (``header.poison`` set)
     - Accepted and dropped, with no store read. It is not counted and not sent to the tracker.
   * - pilot (``kind`` BIN_PILOT)
     - Equalized and sent to the tracker, never to ``symbols``
   * - data (any other kind)
     - Held until the correction of its symbol has been posted and the burst's weight factor is ready, then equalized, corrected and forwarded

The poison flag must be the same on every beat of a job, so a poisoned symbol is dropped whole and never reaches the stream.

The pilots of a symbol are counted, and the pilot numbered NPILOT - 1 from zero carries ``pilot_last``. The data bins are counted, and the one numbered NDATA - 1 carries ``last`` on ``symbols``. Accepting it ends the symbol. The counts return to zero and the correction is used up, so the next symbol's data waits for its own correction. When a data bin reaches the head and no pilot of its symbol has been accepted (NPILOT = 0), one beat with ``pilot_none`` and ``pilot_last`` set is sent to the tracker with the bin's header, and the data waits for the tracker's post as usual. A head beat that waits to be latched sends nothing, so the earliest ``pilot_none`` beat of a burst is on ``pilots`` two cycles after the latch.

The symbol's end is found from the counts, so the ``first`` and ``last`` flags of ``data_bins`` are not used.

``store.req`` is raised with ``store.bin`` = ``bin`` in the cycle each pilot or data bin is accepted. The response is taken ``STORE_RD_LATENCY`` = 3 cycles later.

Arithmetic
----------

All operations are exact integer operations unless a rounding is named. sat_n(v) clamps v to the n-bit two's complement range, and floor is rounding toward minus infinity.

Channel unpacking
~~~~~~~~~~~~~~~~~

The four binary16 parts of the estimate are H0 real, H0 imaginary, H1 real and H1 imaginary. In a bin whose ``header.two_ant`` is clear, the antenna 1 parts and the antenna 1 bin are taken as zero. For each part with sign bit s, exponent field E and fraction field F, the mantissa is m = 1,024 + F when E is not zero and m = F otherwise, and the effective exponent is e = max(E, 1). Exponent field 31 is handled as an ordinary exponent. With E_max the largest e of the four parts, each part becomes

.. code-block:: text

   h = (-1)^s floor(16 m / 2^(E_max - e))

which is 16 bits signed, and the part's value is h 2^(E_max - 29) up to the truncation. Because m has 11 bits, h is always a signed mantissa of at most 11 bits times 2^t, with t = 4 - (E_max - e) when that is positive and t = 0 otherwise. The products of the next section are formed on that mantissa and shifted by t, which gives the same values with multipliers 11 bits wide on the channel side.

Combining
~~~~~~~~~

With Y_a the 18-bit bin of antenna a,

.. code-block:: text

   n = sum over a of Y_a conj(h_a)              (36 bits, both parts)
   d = sum over a of (re h_a)^2 + (im h_a)^2    (32 bits, unsigned)

Reciprocal
~~~~~~~~~~

Let p be the position of the most significant one of d (p = 0 when d = 0), and d_m = floor(d 2^(15 - p)), a 16-bit value in [2^15, 2^16) for d > 0 and 0 for d = 0. The reciprocal R(v) of a 16-bit value v uses a seed table indexed by i = bits [14:9] of v and one Newton step:

.. code-block:: text

   SEED(i) = floor(2^22 / (129 + 2 i) + 1/2)        i = 0 .. 63
   r0 = SEED(i)
   t  = v r0
   f  = floor((2^31 - t) / 2^15)
   R(v) = floor(r0 f / 2^15)

so that R(v) is close to 2^30 / v. Here r = R(d_m). R is also defined at v = 0, where f = 2^16 and R(0) = 65,028, because the weight factor below takes it for a zero noise variance, so f is 17 bits wide.

Equalized symbol
~~~~~~~~~~~~~~~~

With s = p + E_max - 26 and P = n r for each part,

.. code-block:: text

   x = sat_16(floor(P 2^(-s) + 1/2))

x is the transmitted point with 1.0 = 2^EQ_FRAC = 4,096. For s <= 0 the product is exact and only saturated.

Pilots
~~~~~~

A pilot's value on ``pilots.pilot_value`` is x, negated when ``pilot_negative`` is set, where the negation of -32,768 gives 32,767. ``pilot_freq`` is the bin's frequency index, k = bin for bin < N/2 and k = bin - N otherwise, with N = 2^LOG2N from the bin's header.

Phase correction
~~~~~~~~~~~~~~~~

The correction of a symbol is the last (cpe, slope) posted by the tracker before its first data bin is accepted. cpe counts 2^16 per turn and slope 2^24 per turn per subcarrier. For a data bin with frequency index k,

.. code-block:: text

   a = (cpe 2^8 + k slope) mod 2^24
   t = floor((a + 2^13) / 2^14) mod 2^10

The cosine C and sine S of the angle t / 1,024 turn come from the library table ``ok_sincos`` with PHASE_BITS = 10 and FRAC = 14, which gives round(2^14 cos) and round(2^14 sin) by the quadrant rule of the library chapter. The corrected symbol, x times e^(-j 2 pi t / 1,024), is

.. code-block:: text

   re y = sat_16(floor((re x C + im x S + 2^13) / 2^14))
   im y = sat_16(floor((im x C - re x S + 2^13) / 2^14))

A sample slip in the framer needs no term here. The stored estimate keeps the phase reference of the long training windows, and the ramp that a slipped window adds is part of the slope that the tracker measures on the symbol's own pilots, as the pilot tracker chapter explains.

Channel-state weight
~~~~~~~~~~~~~~~~~~~~

The weight is LLR_SCALE times the combined channel energy over the noise variance, sum over a of |H_a|^2 / sigma^2, as a 16-bit unsigned U8.8 value (256 = 1.0), so a weight of 1.0 at LLR_SCALE = 1.0 means an SNR of one at the equalizer output. It is formed from one reciprocal of the noise variance per burst. The noise variance ``store.noise_var`` is binary16 of sigma^2 / 256 and its sign bit is ignored. With exponent field E_v and fraction field F_v, the mantissa is m_v = 1,024 + F_v when E_v is not zero and m_v = F_v otherwise. With q the position of the most significant one of m_v (0 when m_v = 0),

.. code-block:: text

   v_m = m_v 2^(15 - q)
   v_e = E_v - 15            when E_v is not zero
   v_e = q - 24              when E_v is zero
   K   = LLR_SCALE R(v_m)    (32 bits)
   k_p = position of the most significant one of K (0 when K = 0)
   K_m = floor(K 2^(15 - k_p))

Then for every bin, with d_m, p and E_max from above,

.. code-block:: text

   w = k_p + p + 2 E_max - v_e - 111
   weight = floor(K_m d_m 2^w + 1/2), saturated to 65,535

The weight is 0 when d_m or K_m is zero, and otherwise 65,535 when the noise variance is zero.

K is formed on the operators of the bins. With L the cycle in which the burst's settings are latched, in which no beat is accepted, v_m takes that empty slot of the pipeline into the reciprocal of d_m in cycle L + 11, and LLR_SCALE R(v_m) is formed on the multiplier of K_m d_m in cycle L + 15, in the slot of the beat accepted in cycle L + 4. That beat can only be a pilot, a marker, a poisoned beat or no beat at all, because data bins wait for K. A pilot's weight is not used and a marker leaves with weight zero whatever the multiplier gives. The work on K takes no output credit and pushes nothing into the output buffer. Data bins of the burst can be accepted from cycle L + 17 on. A burst with pilots never waits for K, because its data are released by the tracker's post, which comes 38 cycles after its last pilot reaches the tracker. A burst without pilots (NPILOT = 0) has its ``pilot_none`` beat on ``pilots`` in cycle L + 2 and its post in cycle L + 4, so its first data bin is accepted in cycle L + 17, 13 cycles after the post.

Output
------

``symbols`` carries y, the weight, ``header`` and ``last`` of each data bin, and the markers, in the order the beats were accepted. Beats leave through a 32-entry first-in first-out buffer. A beat bound for it, data or marker, is accepted only while the beats of that kind in the pipeline and those in the buffer number fewer than 32, so the buffer never overflows and the pipeline never stalls.

Timing
------

A pilot accepted in cycle t is on ``pilots`` in cycle t + 20. A data bin accepted in cycle t enters the output buffer in cycle t + 23 and is on ``symbols`` in cycle t + 24 when the buffer was empty. With no stall the unit takes one bin per cycle. A symbol's data waits at the input for the pilot pass and the tracker's time, given in the pilot tracker chapter.

Reset
-----

``rst_n`` empties the pipeline and the output buffer, releases the latched settings and the weight factor, drops a weight factor being formed and clears its ready state, clears the pilot and data counts and the correction, and sets cpe and slope to zero. ``data_bins.ready`` is low while ``rst_n`` is low.

Checks
------

The bound checker ``ok_eq_checker`` asserts that both valid/ready handshakes hold their payload while stalled, that ``symbols.valid`` is never unknown after reset, that ``data_bins.ready`` is low in reset, that a data bin is accepted only with a posted correction, that a post arrives only while none is pending, that the pipeline and the ``pilot_none`` beat never drive the tracker in the same cycle, that every store read is answered after three cycles, that the credits never exceed the buffer depth and every push finds room, and that no poisoned beat leaves.
