Number formats
==============

The datapath is fixed point except where the first reference document, *Customized Floating-Point for OFDM Synchronization*, makes the case for a floating-point format with range. That format is used as IEEE 754 binary16 (one sign bit, five exponent bits, ten fraction bits) in the detector normalization, the coarse frequency accumulator and the channel store. Every binary16 operation rounds to nearest even and keeps subnormals. The library chapter gives the exact rules of each operator.

Formats at the unit boundaries
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - Point
     - Format
     - Meaning
   * - ADC input, ring buffer, live stream
     - 12-bit I and Q (sample_t)
     - Two's complement, after DC removal saturated to -2,048 to 2,047
   * - Repeat correlation P0 + P1
     - 36-bit I and Q (corr_t)
     - Exact integer sum over D sample products, both antennas
   * - Frequency word
     - 32-bit signed
     - Turns per sample times 2^32. The derotator multiplies sample n by e^(-j 2 pi phase(n) / 2^32).
   * - NCO phase
     - 32-bit unsigned
     - Turns times 2^32
   * - Derotator output, FFT input
     - 16-bit I and Q (dero_t)
     - See the framer chapter for rounding and saturation
   * - FFT output
     - 18-bit I and Q (bin_t)
     - The unscaled transform shifted right by floor(log2 N / 2), rounded and saturated
   * - Channel store
     - binary16 I and Q
     - H = Y / X in units of the FFT output LSB
   * - Noise variance
     - binary16
     - sigma^2 / 256, where sigma^2 is the complex noise variance of one antenna's bin in LSB squared
   * - Equalized symbol
     - 16-bit I and Q (eq_t)
     - 1.0 = 4,096, constellations at unit average energy
   * - Channel-state weight
     - 16-bit unsigned
     - See the equalizer chapter
   * - LLR
     - 8-bit signed
     - Saturating, positive when the bit is more likely one

The LTS frequency values are ternary per part, so each entry X is one of 0, +-1, +-j, +-1 +-j. A data subcarrier carries unit average energy at the scale of a unit LTS entry, so the equalized symbol needs no further gain.

Constellation mapping
---------------------

A subcarrier carries m bits b0 to b(m-1). BPSK maps b0 to I = 2 b0 - 1 and Q = 0. QPSK, 16-QAM, 64-QAM and 256-QAM use k = m / 2 bits per axis. I takes b0 to b(k-1) and Q takes b(k) to b(m-1), the first bit of each group being the most significant. Each group is a Gray code, which is decoded to its binary value L. The axis amplitude is (2L - (2^k - 1)) / sqrt(2 (4^k - 1) / 3), so the average energy is one. For 16-QAM the I axis maps b0 b1 = 00 to -3, 01 to -1, 11 to +1 and 10 to +3, each divided by sqrt(10).

Positions
---------

Every position is a 32-bit absolute sample index, counted by the front end from zero after reset and wrapping. Positions are compared only through wrap-safe signed differences, so a burst may cross the wrap.
