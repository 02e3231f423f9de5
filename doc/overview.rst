Design overview
===============

Okotoks-OFDM is a two-antenna OFDM burst receiver baseband. It takes two 12-bit I/Q streams from the digital down-converter, finds bursts, recovers timing, carrier frequency and channel, combines the antennas by maximal-ratio combining, and sends soft bits on a 64-bit AXI4-Stream. FFT size, guard, training, sync words, constellation and antenna count are programmed per burst through APB. The block runs on one 80 MHz clock (``clk``) with one synchronous active-low reset (``rst_n``). At 20 MSps per antenna each sample pair arrives every four cycles.

.. code-block:: text

    ant0/ant1 --> ok_frontend --(live)--> ok_detect ---------> ok_cfo_coarse
    gain/freeze <--   | ring buffers          | detect, fall          | coarse word
                      v                       v                       v
                   ok_framer: FFT feeder + correlator feeder, each with a derotator
                      |     ^ first path, accept/reject      ^ loop updates
                      +--> ok_timing (LTS correlator, first path)
                      v
                   ok_fft (radix-2^2 SDF, both antennas, reorder, list readout)
                      v bins
                   ok_chest <-> channel store --> ok_eq <-> ok_pilot
                                                    v
                                   ok_demap --> ok_packer --> AXI4-Stream
    APB4 <--> ok_regs: registers, two configuration banks, tables, status, irq

Datapath halves
---------------

The acquisition half runs continuously on the live sample stream. The front end removes DC, measures power, runs the AGC loop and writes each antenna into a 4,096-sample ring buffer. The detector correlates the stream against itself at the repeat length D of the short training and declares a detection when the normalized metric stays above the threshold for the rise dwell. The coarse frequency estimator takes the angle of the accumulated repeat correlation.

The symbol half works on jobs that the framer cuts from the ring buffers. A job is read only after its last sample has arrived, at one sample per cycle, so the symbol half runs faster than real time. It may fall behind by up to the ring's depth before data is lost. The framer has two read engines, each with its own derotator evaluating one shared NCO phase function. The correlator feeder reads both antennas in parallel for the LTS search and the sync-word correlations. The FFT feeder feeds the one FFT engine, antenna 0 then antenna 1 of each job.

Burst format
------------

A burst is laid out as follows, with every length programmed in the active configuration bank.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Content
   * - Short training
     - A D-sample pattern repeated, D from 16 to 512
   * - Long training
     - A guard of G samples, then two identical N-sample copies of the LTS symbol
   * - Data symbols
     - Nsym symbols, each a guard of G samples (cyclic prefix) then N samples
   * - Sync words
     - L chips of +-1, one chip per sample, after every K-th data symbol except the last

Timing plan
-----------

The detector reports a detection index and a plateau-fall index. The LTS correlation peak is searched over N candidate positions that start D + FALL_DWELL samples before the fall, so the search reads N + 63 samples per antenna. The first-path index S1 is the index of the first sample of LTS copy 1. Every later window starts at S1 plus the nominal layout, minus the FFT-window back-off, plus the integer corrections from sync words and the slips of the timing loop.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Window
     - First sample index
   * - LTS copy 1
     - S1 - BACKOFF
   * - LTS copy 2
     - S1 + N - BACKOFF
   * - Data symbol m
     - S1 + 2N + m (N + G) + G + floor(m / K) L - BACKOFF

The plan ends at the last sample of the last data symbol, where the detector re-arms.

Jobs
----

Every job carries a header with the burst id, configuration bank, job type, symbol index, FFT size and the last and poison flags. Jobs leave the FFT in the order they entered, and each unit latches its settings when the first job of a new burst reaches it. A burst is closed by exactly one end marker (completion, abort or rejection), which travels behind the burst's jobs to the packer.

.. list-table::
   :header-rows: 1
   :widths: 18 12 30 40

   * - Job
     - Engine
     - Ring reads
     - FFT output
   * - LTS search
     - correlator
     - N + 63 per antenna
     - none
   * - LTS copy 1
     - FFT
     - N per antenna
     - all N bins in frequency order, to the channel estimator
   * - LTS copy 2
     - FFT
     - N per antenna
     - all N bins in frequency order, to the channel estimator
   * - Data symbol
     - FFT
     - N per antenna
     - pilot list, then data list, to the equalizer
   * - Sync correlation
     - correlator
     - L + 63 per antenna
     - none
   * - Sync refresh
     - FFT
     - none (CIR taps)
     - all N bins, to the channel estimator

The fine frequency offset is the angle of the lag-N product of the raw samples over a window of LTS copy 2 of both antennas. The correlator feeder streams the LTS search and the lag-N products in one acquisition pass just behind the live samples, and cuts the window from a running sum once the search has found S1. Both LTS copies are read after the estimate and derotated by the coarse plus fine frequency. At 2,048 points the window covers only the first part of copy 2, so that copy 1 is still in the ring when it is read.

Flow control
------------

AXI4-Stream backpressure stalls the packer FIFO, then the demapper, the equalizer and the FFT readout. An FFT job starts only when a reorder bank is reserved for its output, so the engine never stalls inside a job. Samples keep arriving, so the ring buffer is the only slack. A job starts only if its first sample will still be in the ring when its last read is made at the highest input rate, and every ring read is also checked against the write position. A job with an overwritten read is poisoned, dropped before the packer, and its burst is aborted.

The equalizer holds a data symbol's data bins until the pilot tracker has posted that symbol's phase correction. The channel estimator holds the next data job until its store update is complete, so store reads and writes never overlap.

Memories
--------

Arrays above 4,096 bits are IHP SG13G2 SRAM macros behind ok_ram_sp and ok_ram_2p, and smaller arrays are flip-flops. Every macro output is registered before further logic, so every RAM read takes two cycles. The library chapter lists how each array is tiled onto macros.
