FFT
===

The FFT unit (ok_fft) transforms the time-domain jobs cut by the framer and returns their bins in frequency order or in the order of the configuration bank's pilot and data lists. One radix-2² single-path delay-feedback engine serves every size from 64 to 2,048 points and both antennas. Antenna 0 and antenna 1 of a job pass through the engine one after the other as two blocks of N samples. The engine writes each block in bit-reversed order into a reorder slot (three slots by default), and a reader returns one bin of both antennas per beat. While one slot is read the next job is written into another, and within a job the unit takes one sample per cycle and returns one bin per cycle.

The engine is a chain of five radix-2² pairs (P4 to P0) and a trailing radix-2 stage. A pair is two radix-2 butterflies with the multiplication by -j between them, followed by a twiddle multiplier. A job enters at the pair whose sub-transform size is N, and the pairs in front of it are left idle. The trailing stage is used only for odd log2 N.

.. list-table:: Engine configuration by size
   :header-rows: 1

   * - log2 N
     - Entry pair
     - Butterfly delays
     - Output shift s
   * - 6
     - P2
     - 32, 16, 8, 4, 2, 1
     - 3
   * - 7
     - P2
     - 64, 32, 16, 8, 4, 2, 1
     - 3
   * - 8
     - P3
     - 128, 64, 32, 16, 8, 4, 2, 1
     - 4
   * - 9
     - P3
     - 256, 128, 64, 32, 16, 8, 4, 2, 1
     - 4
   * - 10
     - P4
     - 512, 256, 128, 64, 32, 16, 8, 4, 2, 1
     - 5
   * - 11
     - P4
     - 1,024, 512, 256, 128, 64, 32, 16, 8, 4, 2, 1
     - 5

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Port
     - Modport
     - Use
   * - clk, rst_n
     -
     - Clock and synchronous active-low reset
   * - cfg
     - ok_cfg_if.fft
     - mode[b].npilot and mode[b].ndata, and the list read port. The other fields are not used.
   * - job
     - ok_job_if.sink
     - Samples, bubbles and markers from the framer
   * - bins
     - ok_bin_if.source
     - Bins and markers to the channel estimator and equalizer

Input
-----

Every beat accepted on ``job`` is one of three kinds.

.. list-table::
   :header-rows: 1
   :widths: 20 25 55

   * - Kind
     - Encoding
     - Effect
   * - Sample
     - marker = 0, bubble = 0
     - One sample of a job. first marks the first sample of antenna 0 and last the last sample of the job.
   * - Bubble
     - marker = 0, bubble = 1
     - Advances the engine with a zero sample. Header and sample are ignored.
   * - Marker
     - marker = 1
     - Queued behind the jobs accepted before it (bubble is ignored)

A job is N = 2^header.log2n samples of antenna 0 followed, when header.two_ant is set, by N samples of antenna 1. header.log2n must lie from 6 to 11. The unit counts the samples itself, so the antenna and index fields are not used. The header of the first sample is kept for the whole job. The one exception is poison, which the framer can raise partway through a job, so the job leaves with poison set when any of its samples had it set. The other header fields of later samples are ignored.

An accepted beat is written into an input register, and the engine and the reorder take it from there, at the earliest in the next cycle. ``job.ready`` is a function of the beat presented, of the beat in the input register and of the unit's state. The register can load when it is empty or when its beat is taken in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Beat presented
     - ready
   * - Any beat, during reset, in the first cycle after reset, in the cycle that clears the engine for a new size, or while the input register holds a beat that is not taken
     - 0
   * - Marker
     - 1 when no job is open
   * - Bubble, or sample of an open job
     - 1
   * - Sample with first = 1 (opens a job)
     - 1 when the engine's delay-line read-ahead holds data, header.log2n equals the engine's size, the next reorder slot is free, the order queue has room and the input register holds no marker

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Beat in the input register
     - Taken
   * - Marker
     - When no job is open in the engine and the order queue (four entries) has room
   * - Bubble or sample
     - When the engine's delay-line read-ahead holds data. This is always the case except in the first three cycles after reset or after a size change.

A first sample is accepted only when it will be taken in the next cycle. None of the conditions it was accepted on can change in that cycle, except the queue's room, which a marker taken from the register would use, so a first sample waits one cycle behind a marker. A job therefore never waits in the input register, and its later samples always find the register free.

A job is open from the acceptance of its first sample to the acceptance of its last. Once its first sample is accepted, ready stays high for every sample of the job, so the engine never stalls inside a job. Input beats may have gaps with valid low, and the engine advances only on beats taken from the input register or on its own flush (below). A bubble accepted while a job is open is taken but does not advance the engine (the framer places none there). A marker must not be presented while a job is open, and it is held with ready low until the job closes.

Input register
~~~~~~~~~~~~~~

The engine's advance enables every delay line and pipeline register of the engine, so it is formed from the input register and the unit's own state only, as are the reorder's slot reservation and queue push. The job inputs reach only ``job.ready``, the register's valid flag, the open-job flag and the size change (``clear`` and the engine's size). The register's payload loads in every cycle in which the register is free, whatever the handshake. Every result is the same bit for bit as without the register, and the latency of the unit is one cycle longer.

Without the register, the size compare of the presented header decided ``job.ready``, and ``job.ready`` gated the advance. ``make place-unit UNIT=ok_fft`` (slow corner, unit SDC, before the flow's timing repair) then missed 12.5 ns by 1.828 ns from ``job.header`` through the compare, ``job.ready`` and the advance into the delay line of P2, while every path between registers met it by 1.198 ns. The unit was not placed again with the register.

``dv/unit/fft/depth.tcl`` measures the longest path in generic gates (``synth -flatten`` of ``ok_fft`` with the SRAM models as black boxes, ``dffunmap``, then ``ltp -noff`` on the combinational cone of the inputs named ``job`` and on the combinational input cone of ``adv``). Without the register the longest path from the job inputs ran from ``job.header`` through ``job.ready`` (8 gates) and the sample multiplexer into the delay line of P2. With it, the path runs from ``job.header`` through the size compare and ``job.ready`` into the register's valid flag.

.. list-table:: Logic depth of the job handshake in generic gates
   :header-rows: 1
   :widths: 50 25 25

   * - Cone
     - Without the register
     - With the register
   * - Job inputs to the first flip-flops and to ``job.ready``
     - 55
     - 11
   * - Into the engine's advance (``adv``)
     - 13
     - 7

Flush and size changes
~~~~~~~~~~~~~~~~~~~~~~

While no job is open and any earlier job is still being written into its reorder slot, the engine advances by itself in every cycle in which no bubble or sample is taken from the input register. Bubbles are therefore never needed to move a job out of the engine, and the last job of a burst leaves on its own. A bubble taken in such a cycle gives the same single advance.

The last bin of a job is written into its reorder slot exactly N + E advances after the advance that took the job's last sample, where E depends on the size.

.. list-table::
   :header-rows: 1

   * - log2 N
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
   * - E
     - 23
     - 32
     - 33
     - 42
     - 43
     - 52

E = log2 N + 1 + 8 (ceil(log2 N / 2) - 1), where 8 is the latency of a twiddle multiplier. Every E is below 64, so N + 64 bubbles after a job's last sample always leave the job complete in its slot and the engine empty, as the framer's drain before a size change assumes.

The delay-line lengths depend on the size, so a job of another size cannot enter while an earlier job is in the engine. When a first sample arrives whose header.log2n differs from the engine's size, it is held with ready low until every earlier job has been written (the engine flushes itself meanwhile). The engine is then cleared for one cycle, takes the new size and refills its read-ahead over three cycles, after which the sample is accepted. The engine's size after reset is 64 points.

Arithmetic
----------

The transform is X[k] = sum over n of x[n] e^(-j 2 pi n k / N), computed by decimation in frequency without internal scaling. Each antenna is transformed on its own. All values are two's complement integers in units of the input LSB, and every radix-2 butterfly adds one bit. The operations below are exact except where rounding or saturation is stated.

The engine works on the array v[0..N-1], which starts as the input samples (16-bit I and Q) in arrival order. The pairs are applied for M = N, N/4, N/16 and so on while M >= 4. For each M the array is split into consecutive blocks of M values. In every block, for n3 = 0 to M/4 - 1, with a = v[n3], b = v[n3 + M/4], c = v[n3 + M/2] and d = v[n3 + 3M/4] taken from the block:

.. code-block:: text

   s0 = a + c          d0 = a - c
   s1 = b + d          d1 = -j (b - d)          (-j (x + jy) = y - jx)
   H(0,0) = s0 + s1    H(0,1) = s0 - s1
   H(1,0) = d0 + d1    H(1,1) = d0 - d1

H(k1,k2) replaces the block value at position k1 M/2 + k2 M/4 + n3. When M > 4 it is first multiplied by the twiddle W = W_M^(n3 (k1 + 2 k2)), rounded and saturated:

.. code-block:: text

   p_re = H_re W_re - H_im W_im
   p_im = H_re W_im + H_im W_re
   result = saturate_w((p + 8192) >>> 14)       for each part

The product and sum are exact, >>> is an arithmetic shift (floor), so the rounding is half up, and saturate_w clamps to the range of a w-bit two's complement number. The width w depends only on M.

The general multipliers (``ok_fft_multiply``) form p from three real products instead of four:

.. code-block:: text

   c = H_re (W_re + W_im)
   p_re = c - (H_re + H_im) W_im
   p_im = c + (H_im - H_re) W_re

The sums of the data parts are formed in the last of the four stages in which the data waits for its twiddle, and W_re + W_im comes from the table stage with the twiddle. |W_re + W_im| never exceeds 23,170, so it is still a 16-bit value. Each twiddle value reaches the multiplier as eight radix-4 digits from -2 to 2 (``booth_digits`` in ``ok_fft_pkg``), and a negated twiddle is the same digits with their signs inverted, so the octant reflections need no negation. A product is formed in two pipeline stages, as the rows of the low four digits and the rows of the high four digits (``ok_booth_rows``) and then their join, because a 27 x 16 multiply in one stage misses 12.5 ns at the slow corner. None of this changes the result. The joins, the sum and difference and the rounding go through ``ok_segmented_adder``, and both kinds of multiplier share their rounding and saturation stage (``ok_fft_round``), so no stage after the products holds a carry chain wider than 8 bits. ``dv/unit/fft/depth.tcl`` measures the longest path between flip-flops of each multiplier in generic gates, which lies in the product stage: 55, 58, 62 and 64 for the four general multipliers (53 to 63 before the three-product form, with the products left to synthesis) and 30 for that of P0.

The multiplier of P0 (M = 8) is ``ok_fft_eighth_multiply``, because its twiddle can only be W^0, W^256, W^512 or W^768 of the 2,048-point table, that is 16384, 11585 - 11585j, -16384j or -11585 - 11585j. It forms the same exact products from the sum and difference of the parts and the constant 11585 = 5 (2^11 + 2^8) + 65, in shifts and adds, with the same latency of four stages and the same rounding and saturation. It replaces the widest of the engine's five twiddle multipliers.

.. list-table::
   :header-rows: 1

   * - M
     - 2,048 and 1,024
     - 512 and 256
     - 128 and 64
     - 32 and 16
     - 8
   * - w
     - 19
     - 21
     - 23
     - 25
     - 27

The entry is one bit wider than the 16-bit input, because a complex sample with both parts near full scale reaches sqrt(2) of full scale once a twiddle rotates it. With that bit the butterflies never overflow and the twiddle products never reach the saturation limit for any input, so the saturation above is a safeguard only and the arithmetic is the exact integer decimation in frequency with one rounding per twiddle multiplier.

When log2 N is odd the pairs end with M = 8, and a radix-2 stage follows on every two consecutive values: v[2i] becomes v[2i] + v[2i+1] and v[2i+1] becomes v[2i] - v[2i+1].

At the end, v[t] holds X[k] for k equal to t with its log2 N bits reversed. Each output part is

.. code-block:: text

   bin = saturate_18((v + 2^(s-1)) >>> s),   s = floor(log2 N / 2)

so the output is the unscaled transform divided by 8, 16 or 32 with rounding half up and saturation to 18 bits.

Twiddle factors
~~~~~~~~~~~~~~~

W_M^e = W_2048^i with i = e 2048 / M. The table holds 16-bit values with 14 fraction bits, so 1.0 is 16,384 and is exact:

.. code-block:: text

   W_re = round(16384 cos(2 pi i / 2048))
   W_im = -round(16384 sin(2 pi i / 2048))

where round is to the nearest integer (no value falls on a tie). Only the first octant (i from 0 to 256) is stored, in ok_fft_twiddle_rom, which gen_twiddles.py writes. The other octants are reflections with exchanged and negated parts, and the generator checks that the reflections equal direct rounding at all 2,048 angles.

Accuracy
~~~~~~~~

Against the exact transform, computed in long double and divided by 2^s, the testbench requires for every size in a run:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Measure
     - Bound
   * - Root-mean-square error per part
     - 0.5 + 8e-5 r
   * - Largest error of one part
     - 2 + 1.5e-4 r sqrt(N)

Errors are taken over the emitted output values whose exact value lies inside the 18-bit range. r is the root-mean-square of the exact spectra of all jobs of that size in the run, over all N bins of every transformed antenna, whether emitted or not and saturated ones included. The constant terms cover the rounding of the products and of the output. The terms in r cover the 16-bit twiddles, whose error is at most 2^-14.5 of full scale per multiplier, with at most five multipliers on any path.

Output
------

Jobs and markers leave in the order they were accepted. A job leaves after all its bins have been written into its slot. Every beat of a job carries the same header.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - header
     - The job's header with poison collected over the job, or the marker's header
   * - marker
     - 1 on a marker beat, else 0
   * - kind
     - BIN_ALL, BIN_PILOT or BIN_DATA
   * - bin
     - Bin number k, from 0 to N - 1
   * - pilot_negative
     - Bit 11 of the pilot list entry on BIN_PILOT beats, else 0
   * - data[0], data[1]
     - Bin k of antenna 0 and antenna 1. data[1] is zero for a one-antenna job.
   * - first, last
     - Set on the first and the last beat of a job

For JOB_LTS1, JOB_LTS2 and JOB_SYNC_REFRESH (and any job type other than JOB_DATA) all N bins leave in frequency order, k = N/2, N/2 + 1, ..., N - 1, 0, 1, ..., N/2 - 1, with kind BIN_ALL.

For JOB_DATA, with b = header.bank, the unit first reads cfg.mode[b].npilot entries of bank b's pilot list (list_rd_pilot = 1, addresses 0 upward) and emits each as a BIN_PILOT beat, then cfg.mode[b].ndata entries of the data list (list_rd_pilot = 0) as BIN_DATA beats. Bits [10:0] of an entry give the bin, and only its low log2 N bits are used, so an entry of N or more reads bin k modulo N and reports that k. npilot and ndata are sampled when the job's readout starts. npilot must not exceed 256 and ndata must not exceed 2,048. A data job with both counts zero produces no beat at all, and its slot is released.

A marker leaves as one beat with marker = 1, first = 1, last = 1, kind BIN_ALL, bin 0 and zero data, after every bin of the jobs accepted before it.

The output obeys valid/ready with full backpressure. Once valid is high, it and every payload field hold until ready is high. With ready held high, the beats of a job leave on consecutive cycles, and there is at least one idle cycle between two jobs.

Throughput
~~~~~~~~~~

At 20 MSps per antenna a sample arrives every four cycles. A sync period of K data symbols and one sync word of L chips then lasts 4(K(N + G) + L) cycles, and in it the unit must take K data jobs and at most one refresh job, each of 2N samples with two antennas or N with one. The two LTS copies need two jobs in 8N cycles, and without sync words the need is one data job per 4(N + G) cycles. The tightest setting is K = 1 with a refresh job after every word, G = 0 and L = 31, which needs two jobs in 4(N + 31) cycles, so jobs must be able to start every 2(N + 31) cycles on average. The channel estimator takes a refresh job's bins every other cycle and the equalizer holds a data job's data bins during its pilot pass, so the readouts in that setting are longer than the input.

The number of reorder slots is the parameter SLOTS of ok_fft, 3 by default. A slot is reserved by the first sample of its job and released when the last RAM read of its readout is made. With ready held high, three slots let two-antenna jobs run back to back with no wait on a first sample. With two slots the same jobs started every 2N + 27 (N = 64), 2N + 37 (N = 256) and 2N + 56 (N = 2,048) cycles, which meets the mean rate above, but two slots are still not enough. In the tightest setting above, with refresh readouts at half rate and a pilot pass of 20 + N/16 + 48 cycles on every data readout, a refresh job holds its slot for longer than one sync period, and with two slots the jobs fall further behind real time with every word. Three slots keep every data job within a few cycles of its window.

.. list-table:: Job rate with three slots, measured by unit.fft
   :header-rows: 1
   :widths: 34 22 22 22

   * - Run
     - N
     - Widest job interval or lag
     - Real-time need
   * - back_to_back_64, two antennas
     - 64
     - 128
     - 190
   * - back_to_back_256, two antennas
     - 256
     - 512
     - 574
   * - back_to_back_2048, two antennas
     - 2,048
     - 4,096
     - 4,158
   * - back_to_back_one_antenna
     - 512
     - 559
     - 1,086
   * - real_time_512, lag behind the window
     - 512
     - 6
     - 2,172
   * - real_time_2048, lag behind the window
     - 2,048
     - 6
     - 8,316

Within a job the input takes one sample per cycle and the output gives one bin per cycle. With the output ready, the first bin of a job leaves 96 cycles after the job's last sample is accepted at N = 64, 298 at N = 256 and 2,109 at N = 2,048 (``MEASURE last_sample_to_first_bin_cycles`` of back_to_back_64, back_to_back_256 and back_to_back_2048 in unit.fft). The input register added one cycle to each of these figures and to the one-antenna interval above.

The list port is read with list_rd_en for one cycle per entry, and its data is taken CFG_RD_LATENCY (2) cycles later. Reads run ahead of the output through an eight-beat output buffer, so the port is read at most one entry per cycle and only for the entries that are emitted.

Reset
-----

rst_n clears the valid flag of the input register, the order queue, the slot states, the writer and reader, the output buffer, the position counters and the block flags of the engine, and sets the engine size to 64 points. job.ready and bins.valid are low during reset and in the first cycle after it. Memory contents are not reset. The delay lines read zero for every location until it has been written once after reset or a size change, and the reorder slots are read only after the job has written them (antenna 1 only for two-antenna jobs). Values in the engine that do not belong to a job are never written into a slot, because a slot is written only from a block start flag that travels with the first sample of each block.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Size
     - Kind
   * - Delay lines of P4 (1,024 and 512 words) and P3 (256 and 128 words)
     - 1,024 x 36, 512 x 38, 256 x 40, 128 x 42
     - ok_ram_2p, one write and one read-ahead read per cycle
   * - Delay lines of P2, P1, P0 and the trailing stage
     - 64 x 44 bits and smaller
     - Flip-flop shift registers with a tap for even sizes
   * - Reorder slots
     - SLOTS (3) x 2 antennas x 2,048 x 36
     - ok_ram_sp, written or read, never both
   * - Order queue and output buffer
     - 4 and 8 entries
     - ok_fifo

A RAM delay line of length D keeps its read pointer up to four locations ahead of the write pointer and holds the returned words in a four-entry buffer, which covers the two-cycle read latency at one advance per cycle. A read and a write of the same location never meet, because D is at least 64.

Errors
------

The unit does not repair a broken input protocol, and the checker asserts it. While a job is open, no marker and no sample with first set may be presented. A first sample must carry header.log2n from 6 to 11. A beat must hold its payload while it is stalled. A first sample presented inside an open job is taken as an ordinary sample of that job.

Verification
------------

The testbench in dv/unit/fft drives ok_fft through its interfaces with the checker bound, answers the list port from its own tables with the two-cycle latency, and scores every output beat. Expected bins come from a C++ model of the arithmetic above, compared bit for bit, and from a direct DFT in long double, compared against the accuracy bounds. Stimuli are full-scale and scaled uniform noise, impulses, tones, a full-scale constant (output saturation) and small noise, with random headers, poison raised partway through some jobs, random gaps, bubbles, markers and output stalls of up to 400 cycles. The checker also bounds the flush at N + 64 advances after every job.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Run
     - Checks
   * - n64
     - 64-point jobs of all kinds, one and two antennas, data lists and markers
   * - sizes
     - Random sizes from 64 to 2,048 with the framer's drain before each size change
   * - full_scale, full_scale_2048
     - Full-scale uniform noise at every size, and two-antenna 2,048-point jobs
   * - saturate, tones, impulses
     - Output saturation, tones and impulses at every size
   * - back_to_back_64, back_to_back_256, back_to_back_2048
     - Two-antenna jobs with no gap at one size: every interval between first samples within 2(N + 31) cycles, no wait on a first sample, no gap in a readout
   * - back_to_back_one_antenna
     - One-antenna jobs with no gap: every interval within 2(N + 31) cycles
   * - real_time_512, real_time_2048
     - The tightest sync setting at 20 MSps, data and refresh jobs offered as their windows complete, refresh readouts at half rate and a pilot-pass stall in every data readout: no data job starts more than one sync period after its window
   * - one_antenna
     - One-antenna jobs from 64 to 256 points
   * - size_change_drained, size_change_undrained
     - A 512- to 2,048-point job closely followed by 64-point jobs, with and without the drain bubbles
   * - backpressure
     - Output ready low half the time and in long stalls, input gaps
   * - data_lists, empty_lists
     - Pilot and data lists, bins beyond N, and data jobs with empty lists
   * - markers
     - Markers in order between jobs
   * - reset_mid_job
     - Reset inside a job, with a beat presented in the first cycle after reset
   * - mixed
     - Random sizes, stalls, markers and data lists together

All runs pass. With SLOTS = 2 the real_time runs fail, the data jobs falling 5,389 (N = 512) and 9,727 (N = 2,048) cycles behind within the run.
