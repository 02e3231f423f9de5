Soft demapper
=============

The soft demapper (``ok_demap``) turns each equalized data subcarrier into max-log LLRs of its label bits, scaled by the channel-state weight of the subcarrier. It takes one subcarrier per cycle and works on the two axes separately, because the Gray mapping of every square constellation is separable. The result is saturated to 8 bits per LLR. End markers pass through in order.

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
     - ok_cfg_if.reader
     - CONSTELLATION of the burst's bank
   * - symbols
     - ok_symbol_if.sink
     - Equalized subcarriers, weights and markers from the equalizer
   * - llrs
     - ok_llr_if.source
     - LLRs and markers to the packer

Settings
--------

The constellation is latched from ``cfg.mode[header.bank]`` when a beat is accepted whose burst id differs from the latched one, or when no burst is latched. The latch is released by every marker, so the first beat after a marker always latches. The latched constellation is sent on ``llrs.constellation`` with every beat of the burst, markers included. Codes 5 to 7 are handled as 256-QAM.

Mapping
-------

The constellation mapping is the one given in the number formats chapter. A constellation has k bits per axis and M = 2^k levels per axis, with k = 1 for BPSK and QPSK, 2 for 16-QAM, 3 for 64-QAM and 4 for 256-QAM. The levels of an axis are c A for the odd integers c from -(M - 1) to M - 1, where A is the amplitude unit of the table below. BPSK uses the I axis only, with c = 2 b0 - 1.

The bits of an axis are numbered j = 0 to k - 1 from the most significant. Bit j of level c is bit (k - 1 - j) of the Gray code of L = (c + M - 1) / 2. For the I axis bit j is label bit b(j), and for the Q axis it is b(k + j).

.. list-table:: Constants
   :header-rows: 1

   * - Constellation
     - k
     - A
     - AQ = round(A 2^16)
     - QQ = round(A^2 2^28)
   * - BPSK
     - 1
     - 1
     - 65,536
     - 268,435,456
   * - QPSK
     - 1
     - 1/sqrt(2)
     - 46,341
     - 134,217,728
   * - 16-QAM
     - 2
     - 1/sqrt(10)
     - 20,724
     - 26,843,546
   * - 64-QAM
     - 3
     - 1/sqrt(42)
     - 10,112
     - 6,391,320
   * - 256-QAM
     - 4
     - 1/sqrt(170)
     - 5,026
     - 1,579,032

Arithmetic
----------

Let x be one axis of the symbol (``symbol.re`` for I, ``symbol.im`` for Q) as a 16-bit integer with 1.0 = 4,096, and W the 16-bit unsigned weight (U8.8). All operations below are exact integer operations unless a rounding is named.

1. The projection is p = 2 x AQ. It is x A in units of 2^-28, doubled.

2. The nearest level c* is found by comparing p with the decision boundaries. For every even integer b with |b| <= M - 2 the comparison is p > 2 b QQ. With n the number of boundaries for which it holds, c* = 2 n - (M - 1). A symbol exactly on a boundary takes the lower level.

3. For every bit j two levels are chosen, z the nearest level whose bit j is zero and o the nearest level whose bit j is one. One of them is c*. Let v be bit j of c*. The other, c', is found as follows.

   * For j = 0 the boundary is at 0, and c' = -1 when v = 1, else +1.
   * For j >= 1 the bit changes at the odd multiples of w = 2^(k - j). The run of c* is r = floor((c* + w) / 2w), which spans the boundaries l = (2 r - 1) w on the left and h = (2 r + 1) w on the right. A boundary exists only if its magnitude is below M. When only the left one exists c' = l - 1, when only the right one exists c' = h + 1, and when both exist c' = h + 1 if p > 2 m QQ for the run's centre m = 2 r w, else c' = l - 1.

   Then z = c' and o = c* when v = 1, and z = c* and o = c' when v = 0. Bit j of c* is v = r mod 2 for j >= 2, v = 1 - (r mod 2) for j = 1, and v = 1 when c* > 0 for j = 0.

4. With D = o - z and S = o + z, the metric is u = p - S QQ and e = D u. The value e / 2^28 equals (x - z A)^2 - (x - o A)^2 computed with the table constants.

5. The metric is cut to e12 = floor(e / 2^16).

6. The LLR is floor((W e12 + 2^19) / 2^20), saturated to -128 to 127.

The steps give LLR = W / 256 times the difference of the squared distances from x to the nearest point with the bit clear and the nearest point with the bit set, so a positive LLR means the bit is more likely one. BPSK at x = 1.0 and W = 1.0 gives 4.

Output
------

``llrs.llr[i]`` carries the LLR of label bit b(i). Lanes at and above the number of label bits are zero. QPSK carries the I bit in lane 0 and the Q bit in lane 1, and BPSK carries lane 0 only. Markers are forwarded with every lane zero. ``header``, ``marker`` and ``last`` are forwarded unchanged.

Timing and flow control
-----------------------

The unit is a ten-stage pipeline that advances as a whole whenever its last stage is empty or ``llrs.ready`` is high, and ``symbols.ready`` equals that condition. A subcarrier accepted in cycle t appears on ``llrs`` in cycle t + 10 when the output is not stalled. Beats leave in the order they arrive, one per cycle at full rate.

Reset
-----

``rst_n`` empties the pipeline and releases the latched constellation. ``symbols.ready`` is low while ``rst_n`` is low.

Checks
------

The bound checker ``ok_demap_checker`` asserts that both handshakes hold their payload while stalled, that ``llrs.valid`` is never unknown after reset, that lanes at and above the number of label bits are zero, that markers carry zero lanes and that the constellation does not change within a burst.
