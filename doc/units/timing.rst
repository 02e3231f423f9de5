Fine timing
===========

The fine timing unit (``ok_timing``) finds the start of the first long training copy. It correlates the derotated samples of the LTS search job against the sign-quantized start of the long training sequence, forms a combined magnitude across the antennas for each candidate position, keeps the magnitudes in a buffer, and then decides whether the peak is good enough and where the first path lies. The framer sends the search job on ``corr`` and receives the result on ``timing``.

The correlator is a bank of 64 complex add/subtract cells per antenna in transposed form. Each cell adds one signed term to the partial sum of its neighbour, so the bank needs adders only. The same cells are meant to serve as the 64-lag bank of the sync words, which is not built yet.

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
     - ``lts_ref``, ``peak_quality``, ``first_path_ratio`` and ``first_path_span`` of the job's bank (``header.bank``)
   * - corr
     - ok_corr_if.sink
     - The LTS search job, one sample per antenna per beat, never stalled
   * - timing
     - ok_timing_if.source
     - Search result. The sync-word fields are not driven yet (``sync_valid`` is low).
   * - sync_taps
     - ok_tap_if.source
     - Not built yet. ``valid`` is held low.

Search job
----------

A search job is the run of beats from one with ``first`` set to the one with ``last`` set. The index of the first beat is the position c0 of candidate 0. The job carries N + 63 beats, where N = 2^``header.log2n``, and beat n holds the sample x_a(n) = x_a at index c0 + n for each antenna a. When ``header.two_ant`` is clear, antenna 1 is taken as zero. A job is poisoned when any of its beats has ``poison`` or ``header.poison`` set. Beats may come with gaps (``valid`` low), which only delay the result.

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

The division is an arithmetic shift (rounding toward minus infinity). M(c) is an unsigned integer of at most 2^30 and is stored as 32 bits in the magnitude buffer, one ``ok_ram_sp`` of ``NMAX`` = 2,048 words of 32 bits. Candidate c is complete when beat c + 63 has been taken.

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

On an accepted search the buffer is scanned once, in increasing candidate order, from candidate max(0, p - S) to p, where S is ``first_path_span``. The ratio R is ``first_path_ratio`` read as U0.8. The first path f is the first scanned candidate with

.. math::

   256 \cdot M(f) \ge R \cdot P

compared as exact integers. The peak itself always satisfies the rule, so f lies between p - S and p. No candidate is read twice, and reading stops at the first hit. On a rejected search f is taken equal to p.

Result
------

``lts_valid`` is high for one cycle with the fields below, which hold until the next result.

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

The result follows the last beat of the job by at most S + 30 cycles. The unit handles one search at a time, and a new job must not start before the result of the previous one has been given.

Reset
-----

Reset returns the unit to idle with ``lts_valid`` low. The magnitude buffer is not cleared. Every search writes all N candidates before it reads any of them.

Not built yet
-------------

The sync-word lag bank and its outputs are a later step. Until then ``timing.sync_valid`` and ``sync_taps.valid`` are held low.
