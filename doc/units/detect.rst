Burst detector
==============

The burst detector (``ok_detect``) finds the short training field by delay-and-correlate with lag D, the repeat length of the active bank. It keeps exact integer moving sums of the repeat correlation and the energy for each antenna, combines the antennas, and compares a normalized plateau metric with a programmable threshold in binary16. A rise dwell turns the test into a detection and a fall dwell marks the end of the plateau. The sums run on every sample and never stop. Only the decision is gated while a burst is in progress.

The unit takes one live beat per accepted sample and produces one decision per sample. All of its outputs for a sample appear together, 34 cycles after the sample's live beat. Each sample carries the bank it started with through the pipeline and is decided with that bank's settings.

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
     - ``mode`` of the active bank and of each sample's bank (``repeat_len``, ``two_ant``, ``det_threshold``, ``rise_dwell``, ``fall_dwell``, ``min_power``, ``fall_timeout``), ``active_valid``, ``active_bank``, ``bank_activate`` and ``active_full``
   * - live
     - ok_sample_if.sink
     - Live samples with their lag-D and lag-2D taps
   * - acq
     - ok_acq_if.detector
     - Detection, fall and timeout events, ``busy``, the combined correlation with its plateau test (``corr_pass``), and ``rearm`` with ``rearm_index`` from the framer and ``settling`` from the front end
   * - status
     - ok_status_if.detector
     - ``burst_open`` with bank and burst id, ``detector_busy`` and ``detector_deciding``

Moving sums
-----------

For each antenna a, with r(n) the live sample of index n, the unit keeps

.. code-block:: text

   P_a(n) = sum over k = n-D+1 .. n    of  r(k) * conj(r(k-D))
   R_a(n) = sum over k = n-2D+1 .. n   of  |r(k)|^2

so R covers both halves of the correlation window. The complex product is formed exactly as re = a.re b.re + a.im b.im and im = a.im b.re - a.re b.im. The sums are updated recursively from ``current``, ``lag_one`` and ``lag_two`` of each beat, with w the warm-up count of the sample:

.. code-block:: text

   P_a(n) = P_a(n-1) + [w >= D]  * r(n) * conj(r(n-D)) - [w >= 2D] * r(n-D) * conj(r(n-2D))
   R_a(n) = R_a(n-1) + |r(n)|^2  - [w >= 2D] * |r(n-2D)|^2

A restart sample has w = 0 and sets P_a = 0 and R_a = ``|r(n)|^2``. Every later sample has w one more than the sample before, up to at most 2D. Once w reaches 2D - 1 the sums equal the definitions above exactly.

The combined values are P = P0 + P1 (a corr_t, 36 bits per part) and R = R0 + R1 (36 bits unsigned), which covers D up to 1,023. In one-antenna mode antenna 1 is left out of both. The unit keeps only the combined sums and updates them with the terms of both antennas, so no per-antenna sum is formed.

Each antenna has one complex multiplier (``ok_cmul``), which takes four products per sample in consecutive cycles: the new lag product, the one leaving the window, the new energy and the one leaving the window (an energy is the real part of r times conj(r)). Antenna 1 takes the energies first, so the two antennas never feed the same sum in the same cycle. Each of P.re, P.im and R then goes through one accumulator (``ok_detect_accumulator``) that takes one term a cycle. A term leaving the window is added inverted, with the increment entering as the lowest carry. The accumulator is split into three 12-bit segments. Each segment works one cycle after the one below it and receives its carry through a register, and the lower segments are delayed to line up with the top one. The four terms of a sample reach the accumulators 4 to 7 cycles after its live beat, and its sums are read 10 cycles after it. This needs live beats at least four cycles apart, which the front end guarantees.

Restart
-------

In every cycle the unit compares ``repeat_len`` and ``two_ant`` of the active bank with the values it is using. When either differs it takes the new values, and the live sample of that cycle, or the next one when that cycle has none, is a restart sample. The first sample after reset is also a restart sample. A sample is decided only when w >= 2D, so the decision is masked for the first 2D samples after a restart and the taps of samples from before the restart are never used.

Plateau test
------------

The test of a sample passes when all of the following hold:

* w >= 2D,
* ``active_valid`` was high in the cycle of the sample's live beat,
* the sample is not stale (see Bank changes),
* R is not zero and R >= ``min_power`` (compared as unsigned integers),
* the binary16 comparison below passes.

The comparison is ``4 |P|^2 >= thr R^2``, with thr = ``det_threshold``. It is scale free, so both sides are first scaled by a block exponent taken from R. With q = floor(log2 R) and x = 6 - q, R 2^x lies in [64, 128), and

.. code-block:: text

   a   = fp16(P.re * 2^(x+1))
   b   = fp16(P.im * 2^(x+1))
   r   = fp16(R * 2^x)
   lhs = add(mul(a, a), mul(b, b))
   rhs = mul(thr, mul(r, r))

where fp16(), add and mul are the library's binary16 operators (the exact value rounded to nearest even), built from the pipelined forms ``ok_fp16_from_fixed_pipe``, ``ok_fp16_mul_pipe`` and ``ok_fp16_add_pipe``. The comparison passes when lhs >= rhs in IEEE 754 order, taken by ``ok_fp16_compare_pipe``. A sum of squares is never negative or a NaN, so this is the same as passing when rhs is not a NaN and either the sign bit of rhs is set or bits [14:0] of lhs are at least bits [14:0] of rhs. Because ``|2P| <= R``, the metric ``4 |P|^2 / R^2`` is at most 1, and it is 1 on a noise-free plateau. An all-zero input gives R = 0 and never passes.

The metric (``ok_detect_metric``) takes 23 cycles from the combined sums to ``pass``. Two cycles find the leading one of R, first within 6-bit groups and then across them, and compare R with ``min_power`` by halves. The conversions take 5 cycles, the squares 7, the bound thr x r^2 another 7 (lhs waits 2 cycles for it), the comparison 1, and ``pass`` is registered. The threshold and ``min_power`` are read from the active bank where they are used. A sample that reaches its decision without being stale had its own bank active throughout, so these are the settings of its bank.

In the generic gate mapping used for the library's operators, the deepest stage of ``ok_detect_metric`` has 28 gates (a partial product of the bound) and its two operand stages 18, and the deepest stage of ``ok_detect_accumulator`` has 27. The figures come from running, at the repository root:

.. code-block:: text

   TMPDIR=/tmp yosys -p "read_slang rtl/common/ok_pkg.sv rtl/common/ok_fp16_pkg.sv
       rtl/common/ok_fp16_add_pipe.sv rtl/common/ok_fp16_mul_pipe.sv
       rtl/common/ok_fp16_from_fixed_pipe.sv rtl/common/ok_fp16_compare_pipe.sv
       rtl/detect/ok_detect_metric.sv --top ok_detect_metric;
       synth -top ok_detect_metric -flatten; dffunmap; ltp -noff"
   TMPDIR=/tmp yosys -p "read_slang rtl/detect/ok_detect_accumulator.sv --top ok_detect_accumulator;
       synth -top ok_detect_accumulator -flatten; dffunmap; ltp -noff"

Measured the same way on the whole unit, through a temporary wrapper that is not in the repository, the operand stage ahead of the multipliers has 29 gates, the deepest accumulator segment 27 with its input selection, the decision state 18 and the warm-up count 15. The dwell and timeout counts are compared before their increment with the limits less one, which are registered from the settings of both banks. The deepest stage in the unit is the sum stage of ``ok_cmul`` (47 gates, a library block).

Decision
--------

The decision runs in sample order in one of four states. After reset it is in SEARCH with both dwell counts zero.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - State
     - Per decided sample
   * - SEARCH
     - A passing sample adds one to the rise count and a failing one clears it. A sample whose live beat came with ``acq.settling`` high counts as failing here, and so does a sample decided in a cycle with ``cfg.active_full`` high. When the count reaches ``rise_dwell`` the sample is a detection: ``acq.detect`` pulses, ``detect_index`` is the index of this sample, and the state becomes PLATEAU with the fall count and the age cleared.
   * - PLATEAU
     - The age (samples since the detection) goes up by one. A failing sample adds one to the fall count and a passing one clears it. When the count reaches ``fall_dwell`` the sample is the fall: ``acq.fall`` pulses, ``fall_index`` is the index of this sample, and the state becomes HOLD. Otherwise, when the age reaches ``fall_timeout``, ``acq.timeout`` pulses and the state becomes HOLD.
   * - HOLD
     - Nothing
   * - WAIT
     - Nothing. The state becomes SEARCH at the live stage (Re-arm).
   * - any
     - In a cycle with ``acq.rearm`` high the state becomes WAIT, the rise count is cleared and ``acq.rearm_index`` is kept as the resume index r. A sample decided in that cycle changes nothing else.

The dwells and ``fall_timeout`` are those of the decided sample's bank. A dwell of 0 acts as 1, and a ``fall_timeout`` of 0 acts as 1 (the commit rules refuse all three), so without a fall the timeout comes with the sample at ``detect_index`` + max(``fall_timeout``, 1). A fall and a timeout on the same sample give the fall. The counts saturate at their register widths (10 bits for the dwells, 16 bits for the age).

The register file sets ``cfg.active_full`` while the open count of the ACTIVE bank is at its bound (interface chapter, Configuration banks), and the rule above then holds detections, so the count cannot wrap. The hold changes only the rise count. The unit stays in SEARCH with ``status.detector_busy`` low, the resume index and the stale rule apply as usual, and ``acq.corr_pass`` still gives the plateau test. The flag comes from the registered count. A detection reaches that count two cycles after its deciding cycle, when the unit is already in PLATEAU, so no second detection is decided on the old count.

``status.detector_busy`` is high in every state but SEARCH, so it rises with the detection pulse and falls in the cycle after the wait ends. No detection is made while it is high. ``acq.busy``, which freezes the front end's DC estimate and gain, is high in PLATEAU and HOLD only and falls in the cycle after ``acq.rearm``, so the freeze does not take in the samples of the wait, which belong to the next burst's short training when bursts follow closely.

Re-arm
------

The wait after a re-arm ends at the live stage, not at the decision, so that neither the first sample decided nor the sample at which a new bank takes effect depends on the sample rate. The state changes from WAIT to SEARCH at the end of the first cycle, from the cycle of ``acq.rearm`` on, in which the live beat of that cycle, or else the last live beat before it, has an index of r - 1 or later. Positions are compared as signed 32-bit differences. In SEARCH a sample whose index lies before r is not decided and changes nothing, as in HOLD. The index is compared only until the first sample at or after r has been decided, so the rule holds across the index wrap.

The register file activates a COMMITTED bank in the first cycle in which ``status.detector_busy`` is low, and ``cfg.active_bank`` names it from the next cycle (register file chapter). When the wait ends on the live beat of r - 1, the new bank is therefore in force from two cycles after that beat, which is before the live beat of r at every sample rate because live beats are at least four cycles apart. A bank that changes D or the antenna count then makes r the restart sample (Restart), and its plateau test can pass from r + 2D on. Samples in flight at the activation lie before r and become stale. A bank that keeps D and the antenna count leaves the sums running, and its first decision is at r.

The framer gives r 16 samples after the sample that fixes the re-arm, which keeps its pulse ahead of the live beat of r - 1 in normal operation (framer chapter, End of a burst, names the cases in which it comes later). When the pulse comes after the live beat of r - 1, the wait ends in the cycle of the pulse itself and a new bank is in force from two cycles after the pulse, so the restart sample is the first live sample from then on. The first sample decided is r when the pulse comes before the decision of r, which is 33 cycles after its live beat, and otherwise the first sample whose decision comes after the pulse. In these cases both samples depend on when the back end lets the framer re-arm, which the reference model takes from the testbench.

The wait needs live beats. When the input stops before sample r - 1 has arrived, the unit stays in WAIT, ``status.detector_busy`` stays high, and a COMMITTED bank becomes ACTIVE only once the input resumes or a soft reset is applied.

Reset, which the soft reset also applies to the unit, returns it to SEARCH with no resume index. A re-arm in a cycle of reset is lost with the burst it closes, and the first sample after reset is a restart sample.

Bank changes
------------

Each sample records ``active_bank`` and ``active_valid`` of the cycle of its live beat. The sample is stale when, in any cycle after that one up to and including its decision cycle, ``bank_activate`` is high or ``active_bank`` or ``active_valid`` differs from its value in the cycle before. A stale sample fails the test, like a sample that is still warming up. Without this rule a sample in flight across an activation would be compared with the new bank's threshold and counted with the new bank's dwells, and its detection could open a burst on a bank that is no longer active. With it, every decision uses the bank the sample started with, and a detection is always made on that bank. Because a decision comes 33 cycles after the live beat, the samples of up to the last nine beats at the highest sample rate fail after an activation, which is well inside the 2D samples of a short training field.

The detection is decided in the cycle before ``acq.detect`` is high, and ``acq.bank`` is loaded with the bank of the detection sample, which equals ``active_bank`` of that cycle. ``status.detector_deciding`` is high in exactly that cycle, and the register file holds activation off while it, ``status.burst_open`` or ``status.detector_busy`` is high. The active bank therefore changes only while the unit is in SEARCH and not deciding, so the settings of a burst (D, the antenna count, the threshold, the dwells and the timeout) stay fixed from its deciding cycle until the wait after its re-arm ends. The front end takes D from the same bank, so its lag taps also change only between bursts. A change of D or of the antenna count restarts the sums as described above.

Outputs
-------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Signal
     - Value
   * - acq.corr_valid, corr_index, corr
     - One pulse per sample with the sample's index and P
   * - acq.corr_pass
     - With ``corr_valid``, the result of the plateau test of the sample (not affected by ``acq.settling``)
   * - acq.detect
     - One-cycle pulse in the same cycle as ``corr_valid`` of the detection sample
   * - acq.detect_index, burst_id, bank
     - Held from the detection. ``burst_id`` counts detections from 0 after reset and wraps at 256. ``bank`` is the bank of the detection sample, equal to ``active_bank`` in the decision cycle.
   * - acq.fall, fall_index
     - Pulse in the same cycle as ``corr_valid`` of the fall sample, index held
   * - acq.timeout
     - Pulse in the same cycle as ``corr_valid`` of the timeout sample
   * - acq.busy
     - High in PLATEAU and HOLD
   * - status.detector_busy
     - High in every state but SEARCH
   * - status.burst_open, burst_open_bank, burst_open_id
     - Equal to ``acq.detect``, ``acq.bank`` and ``acq.burst_id``
   * - status.detector_deciding
     - High in the cycle before each ``acq.detect`` pulse, and in no other cycle

The index fields and ``corr`` are undefined until their first pulse after reset.

Verification
------------

``unit.detect`` and ``unit.detect.inflight`` drive the unit from stimulus files with one live beat every 5 cycles and compare every decision, bit for bit, with a sample-level model written from this chapter (``dv/unit/detect/detect_model.py``). The model marks a sample stale when the bank or the valid flag of any of the next seven beats differs from its own, since the testbench applies a beat's settings 2 cycles ahead of it and a decision comes 33 cycles after the beat. ``unit.detect`` also holds ``acq.settling`` high through a whole training (no detection), until the middle of one (a later detection) and from the middle of a plateau on (no effect). ``unit.detect.inflight`` gives the two banks the same D and antenna count, a threshold no sample passes on bank 0 and a low one on bank 1, and changes the bank or the valid flag while samples are in flight: bank 0 to bank 1 and the flag rising in the middle of a plateau, and bank 1 to bank 0 and back, and the flag falling and rising, each for one beat just before a plateau reaches the rise count.

Every re-arm in these runs names its resume index 16, 3 or 0 samples after the sample at which the model re-arms, so the pulse comes before the live beat of the sample before the index, after it, or after the index itself was decided. ``unit.detect.rearm`` runs one stimulus at 4, 16 and 64 cycles a beat (20, 5 and 1.25 MSps) against the same expected results. Each short training already passes when the unit resumes, so the rise count starts on the resume index, and three re-arms bring in a bank with another D (16 to 64, 64 to 16, and after a timeout inside a training), which the testbench activates as the register file does, in the first cycle in which ``status.detector_busy`` is low. A restart anywhere but on the index moves the detection and fails the run. ``unit.detect.bank`` runs the unit with the register file's bank state machine. Its case C re-arms 6 samples ahead of the index with a bank of another D committed in the burst, and checks that ``status.detector_busy`` stays high to the live beat of the sample before the index, that the new D is in force on the index and that the sums restart there and nowhere else. Its case D sends 20 short trainings to bank 1 with no end markers. The first 15 must be detected and the rest not, and after one end marker the next training must be detected again. Bank 0 is then committed and must become ACTIVE at once with bank 1 DRAINING at 15 open bursts, take a detection of its own, and bank 1 must stay DRAINING until its last end marker. The testbench counts the open bursts of each bank from the detections and end markers and compares them with the register file's counts at every clock edge.
