Pilot tracker
=============

The pilot tracker (``ok_pilot``) measures the phase error of each data symbol from its equalized pilots and posts a correction to the equalizer before the symbol's data bins are released. The correction has two terms, a common phase error (cpe) and a phase slope across subcarriers, and the equalizer applies e^(-j 2 pi (cpe / 2^16 + k slope / 2^24)) to the data subcarrier with frequency index k. The common phase comes from the angle of the sum of the pilots, and the slope from the angle of the sum of the products of neighbouring pilots. Angles come from the library's pipelined CORDIC, and the two divisions of the estimator are made by a sequential divider, since the tracker works once per symbol.

The tracker also sends one loop update per data symbol to the framer. The second-order loops for residual frequency and timing drift are not built yet, so every update carries a frequency step of zero and a slip of zero, and the loop settings of the bank (FREQ_LOOP_EN, TIME_LOOP_EN and the four gain shifts) are not read. The framer ignores the updates while no loop is enabled.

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
     - Not read while the loops are not built
   * - pilots
     - ok_pilot_if.tracker
     - Equalized pilots in, corrections out
   * - loop_update
     - ok_phase_if.source
     - One update per data symbol to the framer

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

For the pilots p = 0 to P - 1 of a symbol in arrival order, with value v_p and frequency index k_p, the tracker forms

.. code-block:: text

   A   = sum of v_p                          (25 bits per part, exact)
   c_p = v_p conj(v_(p-1)) for p >= 1, each part floor((exact part + 2^11) / 2^12)
   C   = sum of c_p                          (30 bits per part, exact)
   S_k = sum of k_p
   D   = k_(P-1) - k_0

The angles a_A of A and a_C of C are taken by ``ok_cordic`` with IN_W = 30, ANGLE_W = 16 and ITERATIONS = 16 (and its default guard bits), as signed 16-bit values with 2^16 per turn. The library chapter gives the exact rules. A zero input gives the angle zero. With trunc the division rounded toward zero,

.. code-block:: text

   slope = trunc(a_C (P - 1) 2^8 / D), clamped to -(2^19 - 1) .. 2^19 - 1
   cpe   = (a_A - trunc(slope S_k / (2^8 P))) mod 2^16

when P >= 2 and D is not zero. The slope is the phase change between neighbouring pilots divided by their mean spacing, and the cpe is the phase of the pilot sum moved back from the pilots' mean frequency index to k = 0. When P = 1, or D = 0, slope = 0 and cpe = a_A. A symbol sent with ``pilot_none`` gets cpe = 0 and slope = 0. The sign of every pilot is already removed by the equalizer.

Because neighbouring pilots are taken in list order, the slope is unambiguous while the phase change between list neighbours stays below half a turn. A pilot list in increasing frequency order gives the widest range.

Posts
-----

``pilots.post_valid`` and ``loop_update.valid`` are high together for one cycle per symbol. ``loop_update`` carries the burst id and symbol index of the symbol's header, ``freq`` = 0 and ``slip`` = 0.

Timing
------

With the last pilot received in cycle t, the post is made in cycle t + 69 when the slope is computed, in cycle t + 24 when P = 1 or D = 0, and in cycle t + 1 for a ``pilot_none`` beat. Each division takes 20 cycles, two quotient bits a cycle.

Reset
-----

``rst_n`` clears the sums, returns the tracker to waiting for pilots, and sets cpe and slope to zero. ``post_valid`` and ``loop_update.valid`` are low while ``rst_n`` is low.

Checks
------

The bound checker ``ok_pilot_checker`` asserts that pilots arrive only while the tracker waits for them and no symbol is pending, that every post answers a symbol whose last pilot was received, that a ``pilot_none`` beat is also the last, that ``post_valid`` is never unknown, and that every loop update comes with a post and carries zero frequency and slip.
