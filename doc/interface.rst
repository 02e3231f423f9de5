Interface
=========

This chapter specifies what is seen at the ports and registers of ok_ofdm_rx. A testbench can be written from it, together with :doc:`formats` for the number formats and the unit chapters for the arithmetic.

Ports
-----

Every port is synchronous to ``clk``. Inputs are sampled on the rising edge and outputs change only after it.

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Description
   * - clk
     - in
     - 1
     - 80 MHz clock
   * - rst_n
     - in
     - 1
     - Synchronous active-low reset of the whole block
   * - ant0_i, ant0_q
     - in
     - 12
     - Antenna 0 sample, two's complement, full scale -2,048 to 2,047
   * - ant0_valid
     - in
     - 1
     - Antenna 0 strobe, one cycle per sample
   * - ant1_i, ant1_q, ant1_valid
     - in
     - 12, 12, 1
     - Antenna 1, as antenna 0
   * - gain_index
     - out
     - 7
     - RF gain step, 1 dB per step in the RF model
   * - gain_freeze
     - out
     - 1
     - Rises in the cycle after a detection (``acq.detect``) and falls two cycles after the burst's re-arm (``acq.rearm``, framer chapter, End of a burst), which for a completed burst is its plan end
   * - paddr
     - in
     - 17
     - APB4 byte address, bits [1:0] ignored
   * - psel, penable, pwrite
     - in
     - 1
     - APB4 control
   * - pwdata
     - in
     - 32
     - APB4 write data
   * - pstrb
     - in
     - 4
     - APB4 byte strobes
   * - pprot
     - in
     - 3
     - Accepted and ignored
   * - prdata
     - out
     - 32
     - APB4 read data, zero when pslverr is set
   * - pready
     - out
     - 1
     - APB4 ready
   * - pslverr
     - out
     - 1
     - APB4 error, valid in the cycle pready is high
   * - irq
     - out
     - 1
     - Level interrupt, high while a bit is set in both IRQ_STATUS and IRQ_ENABLE
   * - m_axis_tvalid, m_axis_tready
     - out, in
     - 1
     - AXI4-Stream handshake
   * - m_axis_tdata
     - out
     - 64
     - LLRs of one data subcarrier, byte i for bit i
   * - m_axis_tkeep
     - out
     - 8
     - One bit per valid LLR byte
   * - m_axis_tlast
     - out
     - 1
     - Last data subcarrier of a symbol
   * - m_axis_tuser
     - out
     - 32
     - Symbol header, the same on every beat of a symbol

Sample inputs
~~~~~~~~~~~~~

A sample pair is accepted when ``ant0_valid`` and ``ant1_valid`` are high in the same cycle and at least four cycles have passed since the previous accepted pair. In one-antenna mode only ``ant0_valid`` is looked at and antenna 1 is ignored. A strobe that breaks either rule is dropped, counted in INPUT_ERROR_COUNT and flagged in IRQ_STATUS. Accepted pairs are numbered by a 32-bit sample index that starts at zero after reset and wraps.

Sample rates from 1.25 to 20 MSps per antenna are supported. Every window, delay and timeout in the registers is given in samples.

APB
~~~

The register port is an APB4 completer with a 32-bit data bus. Every transfer takes a fixed number of wait states, set by its kind alone.

.. list-table:: Wait states
   :header-rows: 1
   :widths: 75 25

   * - Transfer
     - Wait states
   * - Register write, table write to DATA_LIST, PILOT_LIST or SYNC_MATRIX, and any refused transfer
     - 0
   * - Register read
     - 1
   * - Table write to LTS_VALUES
     - 2
   * - Table read
     - 3

A register read returns the value that the register holds in its first access cycle, which is the cycle before the one in which ``pready`` is high. A write to a read-only register is ignored and completes without error. ``pstrb`` selects the bytes written in registers. A write to a table region must have all four strobes set, and any other strobe pattern is refused with PSLVERR. An access to an address outside the map completes with PSLVERR, reads zero and changes nothing. The behavior of the port in reset is given in Resets.

Stream output
~~~~~~~~~~~~~

Each beat carries the LLRs of one data subcarrier. Byte i of ``m_axis_tdata`` is the LLR of bit i of the subcarrier's label, an 8-bit two's complement value from -128 to 127 where a positive value means that the bit is more likely a one. Bytes at and above the number of bits per subcarrier are zero and their ``m_axis_tkeep`` bits are clear. Beats leave in the order of the data list, and ``m_axis_tlast`` is set on the last data subcarrier of every symbol. The output obeys the AXI4-Stream rules: once ``m_axis_tvalid`` is high, it and every payload signal hold until ``m_axis_tready`` is high.

.. list-table:: m_axis_tuser
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Description
   * - 7:0
     - BURST_ID
     - Burst number, counted by detections from zero after reset
   * - 23:8
     - SYMBOL
     - Data symbol index within the burst, from zero
   * - 26:24
     - CONSTELLATION
     - Code of the burst's constellation (table below)
   * - 27
     - LAST_SYMBOL
     - Set on every beat of the burst's last data symbol
   * - 28
     - ABORTED
     - Set only on a close-out beat after a soft reset (see Resets)
   * - 31:29
     - Reserved
     - Zero

.. list-table:: Constellations
   :header-rows: 1

   * - Code
     - Constellation
     - Bits per subcarrier
     - m_axis_tkeep
   * - 0
     - BPSK
     - 1
     - 0x01
   * - 1
     - QPSK
     - 2
     - 0x03
   * - 2
     - 16-QAM
     - 4
     - 0x0F
   * - 3
     - 64-QAM
     - 6
     - 0x3F
   * - 4
     - 256-QAM
     - 8
     - 0xFF

The stream carries complete symbols of accepted bursts only. A burst that is aborted stops after its last complete clean symbol. A rejected detection produces no beat.

Register map
------------

Addresses are byte offsets. The global registers sit at 0x00000. Configuration bank 0 is mapped at 0x08000 and bank 1 at 0x10000, each with the same layout. Access types are RW (read and write), RO (read only), W1C (write one to clear) and WO (write only, reads zero).

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 12 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4F4B0100
     - Block identifier and version
   * - 0x004
     - CTRL
     - RW
     - 0x0
     - [0] SOFT_RESET, [1] COUNTER_CLEAR (writing 1 clears every counter, reads 0)
   * - 0x008
     - COMMIT
     - WO
     - 0x0
     - [0] BANK, the bank to commit. Any write starts a commit, whatever its strobes.
   * - 0x00C
     - BANK_STATUS
     - RO
     - 0x00003000
     - [2:0] BANK0_STATE, [6:4] BANK1_STATE, [8] ACTIVE_BANK, [9] ACTIVE_VALID, [12] BANK0_FREE, [13] BANK1_FREE, [19:16] BANK0_OPEN, [23:20] BANK1_OPEN, [24] COMMIT_BUSY
   * - 0x010
     - CFG_ERROR
     - RO
     - 0x0
     - Rules broken at the last refused commit (table below), [31] BANK of that commit
   * - 0x014
     - IRQ_STATUS
     - W1C
     - 0x0
     - Raw interrupt status, one bit per source (see Interrupts)
   * - 0x018
     - IRQ_ENABLE
     - RW
     - 0x0
     - Same bits as IRQ_STATUS
   * - 0x01C
     - DC_CFG
     - RW
     - 0x00000080
     - [0] DC_ENABLE, [7:4] DC_SHIFT
   * - 0x020
     - AGC_CFG
     - RW
     - 0x200CF340
     - [0] AGC_ENABLE, [7:4] POWER_LOG2, [11:8] DEADBAND, [15:12] STEP_MAX, [27:16] SETTLE, [31:28] HYSTERESIS
   * - 0x024
     - AGC_TARGET
     - RW
     - 0x0000691B
     - [15:0] TARGET, mean power in 1/512 dB above 1 LSB squared
   * - 0x028
     - AGC_GAIN
     - RW
     - 0x007F0000
     - [6:0] GAIN_INIT, [14:8] GAIN_MIN, [22:16] GAIN_MAX
   * - 0x02C
     - CLIP_CFG
     - RW
     - 0x0F0C07D0
     - [10:0] CLIP_LEVEL, [19:16] CLIP_COUNT, [27:24] CLIP_STEP
   * - 0x030
     - IRQ_MASKED
     - RO
     - 0x0
     - IRQ_STATUS and IRQ_ENABLE, bit by bit
   * - 0x040
     - DETECT_COUNT
     - RO
     - 0x0
     - Detections
   * - 0x044
     - REJECT_COUNT
     - RO
     - 0x0
     - Detections rejected (peak quality, late first path, no kept coarse term or fall timeout)
   * - 0x048
     - DONE_COUNT
     - RO
     - 0x0
     - Bursts completed
   * - 0x04C
     - ABORT_COUNT
     - RO
     - 0x0
     - Bursts aborted
   * - 0x050
     - INPUT_ERROR_COUNT
     - RO
     - 0x0
     - Dropped input strobes
   * - 0x054
     - CLIP_EVENTS
     - RO
     - 0x0
     - Clipped input samples
   * - 0x058
     - OVERRUN_COUNT
     - RO
     - 0x0
     - Bursts aborted on a ring buffer overrun
   * - 0x060
     - COARSE_CFO
     - RO
     - 0x0
     - Last coarse frequency word
   * - 0x064
     - FINE_CFO
     - RO
     - 0x0
     - Last fine frequency word, the residual left after the coarse word
   * - 0x068
     - FIRST_PATH
     - RO
     - 0x0
     - Sample index of the last first path
   * - 0x06C
     - SNR
     - RO
     - 0x0
     - [15:0] last SNR estimate, binary16, linear
   * - 0x070
     - NOISE_VAR
     - RO
     - 0x0
     - [15:0] last noise variance, binary16
   * - 0x074
     - LAST_BURST
     - RO
     - 0x0
     - [7:0] BURST_ID, [9:8] END_KIND, [10] BANK, [31:16] SYMBOLS of the last burst closed
   * - 0x078
     - ABORT_INFO
     - RO
     - 0x0
     - [7:0] BURST_ID, [31:16] SYMBOLS delivered by the last aborted burst
   * - 0x07C
     - GAIN
     - RO
     - 0x0
     - [6:0] INDEX, the gain index, [8] FREEZE
   * - 0x080
     - POWER0
     - RO
     - 0x0
     - [15:0] last power measurement of antenna 0, in the format of TARGET
   * - 0x084
     - POWER1
     - RO
     - 0x0
     - [15:0] last power measurement of antenna 1, in the format of TARGET
   * - 0x088
     - PEAK_INDEX
     - RO
     - 0x0
     - Sample index of the LTS correlation peak of the last accepted burst
   * - 0x08C
     - PEAK_MAGNITUDE
     - RO
     - 0x0
     - Combined squared magnitude of that peak
   * - 0x090
     - LOOP_FREQ
     - RO
     - 0x0
     - Frequency word of the pilot frequency loop after its last update, signed
   * - 0x094
     - BURST_SLIPS
     - RO
     - 0x0
     - [15:0] LATE, [31:16] EARLY, sample slips of the last accepted burst
   * - 0x098
     - BURST_SYNC
     - RO
     - 0x0
     - [15:0] FOUND, [31:16] MISSED, sync words of the last accepted burst
   * - 0x09C
     - SYNC_LAST
     - RO
     - 0x0
     - [7:0] SHIFT, signed timing correction of the last sync word, [8] FOUND
   * - 0x0A0
     - SLIP_LATE_COUNT
     - RO
     - 0x0
     - Sample slips that moved the windows one sample later
   * - 0x0A4
     - SLIP_EARLY_COUNT
     - RO
     - 0x0
     - Sample slips that moved the windows one sample earlier
   * - 0x0A8
     - SYNC_FOUND_COUNT
     - RO
     - 0x0
     - Sync words found
   * - 0x0AC
     - SYNC_MISSED_COUNT
     - RO
     - 0x0
     - Sync words missed

Counters
~~~~~~~~

DETECT_COUNT to OVERRUN_COUNT and SLIP_LATE_COUNT to SYNC_MISSED_COUNT are running counters of 32 bits. Each adds one per event and stops at 0xFFFFFFFF. Reads never clear them. They are cleared by ``rst_n`` and by a CTRL write with COUNTER_CLEAR set, which clears all of them at the end of its completing cycle. An event in that same cycle is counted after the clear, so its counter reads 1. The soft reset leaves them unchanged.

DONE_COUNT, ABORT_COUNT and REJECT_COUNT count end markers as they leave the packer, so a burst aborted or rejected is counted once whatever the cause. END_KIND is 0 for completion, 1 for an abort and 2 for a rejection. OVERRUN_COUNT counts the overrun decisions of the framer, which come before the end marker of the same burst. An abort with another cause is counted in ABORT_COUNT only.

Status values
~~~~~~~~~~~~~

Every status register is loaded when the unit behind it reports a new value, and holds it until the next report or a hard reset. Values of a burst are reported in this order, and a later burst's COARSE_CFO can come before them while the burst waits at the framer's hand-over: COARSE_CFO after the plateau fall, then FIRST_PATH, PEAK_INDEX and PEAK_MAGNITUDE together when the burst is accepted and handed to the symbol plan (the hand-over), then FINE_CFO, then SNR and NOISE_VAR after the long training, and during the data symbols LOOP_FREQ, the slips and the sync words. A rejected detection reports COARSE_CFO at most and leaves the others as they were.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Register
     - Value
   * - PEAK_INDEX, PEAK_MAGNITUDE
     - Absolute sample index c0 + p of the strongest candidate of the LTS search and its combined squared magnitude P, as defined in the fine timing chapter. The earliest candidate wins a tie.
   * - LOOP_FREQ
     - The frequency word of the pilot tracker's frequency loop, loaded after every loop update that the tracker posts. The word is defined in the pilot tracker chapter. The register is not cleared between bursts.
   * - BURST_SLIPS
     - Slips applied to the windows of the burst now in the symbol plan, or of the last one when none is. LATE counts slips of +1 (every later window starts one sample later) and EARLY slips of -1. Both fields restart from zero at the hand-over of the next accepted burst and stop at 0xFFFF.
   * - BURST_SYNC
     - Sync words of that same burst that were found (read without overrun and peak at or above SYNC_QUALITY of the burst's bank) and missed. Both fields restart at the hand-over and stop at 0xFFFF. A missed word applies no timing correction.
   * - SYNC_LAST
     - Loaded at every sync word. SHIFT is the integer timing correction that the word applies, from -128 to 127 samples, and zero for a missed word. FOUND is set for a found word.

A slip or a sync word reported in the cycle of a hand-over is counted in the new burst. The hand-over of burst n + 1 comes after the end marker of burst n has left the framer, so no slip or sync word of burst n follows it.

Bank registers
~~~~~~~~~~~~~~

Offsets are from the bank's base (0x08000 or 0x10000). Every bank register resets to zero except AVG_WEIGHT, which resets to 0x23 (w = 3, CHANGE = 2), the channel estimator's setting for 255-chip words at the data level. Writes follow the bank rules below.

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 62

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - MODE
     - RW
     - [3:0] LOG2N (6 to 11), [4] TWO_ANT, [10:8] CONSTELLATION, [12] SMOOTH_EN, [13] FREQ_LOOP_EN, [14] TIME_LOOP_EN
   * - 0x004
     - GUARD
     - RW
     - [9:0] G, guard length in samples
   * - 0x008
     - REPEAT
     - RW
     - [9:0] D, repeat length of the short training
   * - 0x00C
     - NSYM
     - RW
     - [15:0] data symbols per burst
   * - 0x010
     - NDATA
     - RW
     - [11:0] entries of the data list
   * - 0x014
     - NPILOT
     - RW
     - [8:0] entries of the pilot list
   * - 0x018
     - LTS_USED
     - RW
     - [11:0] number of non-zero LTS frequency values
   * - 0x01C
     - SYNC
     - RW
     - [7:0] L, sync word length (0 for none), [14:8] K, data symbols between words (0 for never), [20:16] R, refresh every R-th word
   * - 0x020
     - BACKOFF
     - RW
     - [9:0] FFT window back-off in samples
   * - 0x024
     - DET_THRESHOLD
     - RW
     - [15:0] detection threshold, binary16
   * - 0x028
     - DET_DWELL
     - RW
     - [9:0] RISE, [25:16] FALL, in samples
   * - 0x02C
     - DET_MIN_POWER
     - RW
     - [31:0] minimum of R0 + R1 for a detection, where each R sums the sample power over the last 2D samples
   * - 0x030
     - DET_TIMEOUT
     - RW
     - [15:0] samples from detection to fall before the detection is dropped
   * - 0x034
     - PEAK_QUALITY
     - RW
     - [15:0] minimum ratio of LTS peak to mean magnitude, U8.8 (256 = 1.0)
   * - 0x038
     - FIRST_PATH
     - RW
     - [7:0] RATIO (U0.8 of the peak's combined squared magnitude), [25:16] SPAN in candidates
   * - 0x03C
     - SMOOTH_COEF
     - RW
     - [7:0] C0 (centre), [15:8] C1, [23:16] C2, [31:24] C3, each U0.8
   * - 0x040
     - AVG_WEIGHT
     - RW
     - [2:0] w, sync-word averaging weight 2^-w after a warm-up of 2^w channel words, [7:4] CHANGE, sync-word change threshold 2^-c of the strongest averaged tap, 0 sending every change (channel estimator chapter, Sync words)
   * - 0x044
     - LLR_SCALE
     - RW
     - [15:0] LLR scale, U8.8
   * - 0x048
     - LOOP_GAIN
     - RW
     - [3:0] FREQ_KP, [7:4] FREQ_KI, [11:8] TIME_KP, [15:12] TIME_KI, each a right shift
   * - 0x04C
     - REPEAT_RECIP
     - RO
     - [24:0] round(2^24 / D), formed at commit
   * - 0x050
     - LTS_USED_RECIP
     - RO
     - [24:0] round(2^24 / LTS_USED), formed at commit
   * - 0x054
     - SYNC_QUALITY
     - RW
     - [15:0] sync-word quality ratio, unsigned U8.8
   * - 0x080 to 0x08C
     - LTS_REF
     - RW
     - Correlator reference, 64 entries of two bits, entry k in word k / 16 at bits [2(k mod 16) + 1 : 2(k mod 16)], bit 0 set for a negative real part and bit 1 for a negative imaginary part of (+-1 +-j)
   * - 0x0A0 to 0x0BC
     - SYNC_CHIPS
     - RW
     - Sync word, chip k in word k / 32 at bit k mod 32, set for -1. Bit 31 of the last word is reserved.
   * - 0x2000 to 0x3FFC
     - LTS_VALUES
     - RW table
     - Entry k (bin k) at 0x2000 + 4k: [1:0] real code, [3:2] imaginary code, 01 for +1, 11 for -1, 00 and 10 for 0
   * - 0x4000 to 0x5FFC
     - DATA_LIST
     - RW table
     - Entry i at 0x4000 + 4i: [10:0] FFT bin of the i-th data subcarrier
   * - 0x6000 to 0x63FC
     - PILOT_LIST
     - RW table
     - Entry i at 0x6000 + 4i: [10:0] FFT bin, [11] set for a pilot value of -1
   * - 0x7000 to 0x7FFC
     - SYNC_MATRIX
     - RW table
     - Entry 32r + c at 0x7000 + 4(32r + c): [15:0] element (r, c) of the sync word's inverse autocorrelation matrix scaled by the chip amplitude, binary16

Reserved bits read zero and are ignored on write. Table contents are undefined after reset. Table entries beyond the programmed counts are never read by the datapath.

Configuration banks
-------------------

Each bank is in one of five states.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - State
     - Meaning
   * - 0
     - FREE
     - Not in use. Writes are accepted and move the bank to STAGED.
   * - 1
     - STAGED
     - Being written by software. Writes are accepted.
   * - 2
     - COMMITTED
     - Checked and locked, waiting for the next burst boundary
   * - 3
     - ACTIVE
     - Used by every new detection
   * - 4
     - DRAINING
     - Replaced, but bursts opened on it are still in flight

Software stages a mode by writing a FREE or STAGED bank and then writing COMMIT with the bank number. The commit checks the rules below, which takes up to 64 cycles while COMMIT_BUSY is set. A bank that breaks any rule stays STAGED, CFG_ERROR records the broken rules and COMMIT_REFUSED is raised. A bank that passes becomes COMMITTED. A COMMITTED bank becomes ACTIVE at the next burst boundary, or at once when no burst is open on the detector. A burst boundary is the moment the detector resumes its search after a burst completes, aborts or is rejected. It lies at a sample that the burst fixes (framer chapter, End of a burst), and a bank that becomes ACTIVE there is used from that sample on. Two exceptions apply. A burst whose re-arm is held back by the back end resumes at a later sample (burst detector chapter, Re-arm). The boundary also needs the input to deliver the samples up to the one before that sample, up to 16 samples past the last sample of a completed burst, so a COMMITTED bank stays COMMITTED while the input is stopped. COMMIT_APPLIED is raised when the bank becomes ACTIVE. The bank it replaces becomes DRAINING, or FREE when no burst is open on it.

Every detection opens a burst on the ACTIVE bank and adds one to that bank's open count. The burst's end marker closes it when it reaches the stream output, for a completed, aborted or rejected burst alike, and subtracts one. A DRAINING bank becomes FREE when its open count reaches zero. No detection is made while no bank is ACTIVE.

At most 15 bursts can be open on one bank, the largest value of BANKx_OPEN. While the open count of the ACTIVE bank is 15, every sample that the detector decides counts as failing towards the rise dwell, so no detection is made (burst detector chapter, Decision). This happens when end markers wait behind a stalled stream output. A short training that arrives then is not detected, unless its plateau still passes for the rise dwell after the count has dropped below 15. The detector stays in its search meanwhile, so a COMMITTED bank becomes ACTIVE as usual and takes detections with its own count. The count therefore never wraps, and a bank never becomes FREE while a burst opened on it is still in the datapath, because the end marker is issued after every job of its burst, its sync-word correlations included (framer chapter, End of a burst).

A write to a bank that is COMMITTED, ACTIVE or DRAINING, or that is being committed, completes with PSLVERR and changes nothing. A write to a read-only bank register (REPEAT_RECIP, LTS_USED_RECIP) of a FREE or STAGED bank is ignored and does not stage the bank. A commit of a bank that is not FREE or STAGED, or a commit written while another commit is running, completes with PSLVERR and changes nothing. A commit of a FREE bank is carried out like that of a STAGED one, and a refused commit leaves the bank STAGED. The commit rules compute N as 2^LOG2N even when LOG2N is out of range, and the reciprocals change only when a commit is accepted. Reads of the bank registers are always allowed. Reads of a bank's tables are allowed only while it is FREE or STAGED and not being committed, and otherwise complete with PSLVERR. BANKx_FREE in BANK_STATUS is set while bank x accepts writes.

.. list-table:: Commit rules (CFG_ERROR bits)
   :header-rows: 1
   :widths: 10 90

   * - Bit
     - Rule
   * - 0
     - 6 <= LOG2N <= 11
   * - 1
     - G <= N / 4
   * - 2
     - 16 <= D <= 512
   * - 3
     - D + G < N
   * - 4
     - BACKOFF <= G
   * - 5
     - L = 0, or 31 <= L <= 255
   * - 6
     - K <= 64, and K >= 1 when L is not zero
   * - 7
     - 1 <= R <= 16 when L is not zero
   * - 8
     - 1 <= NDATA <= N
   * - 9
     - NPILOT <= 256 and NDATA + NPILOT <= N
   * - 10
     - CONSTELLATION <= 4
   * - 11
     - NSYM >= 1
   * - 12
     - w <= 5
   * - 13
     - 1 <= LTS_USED <= N
   * - 14
     - RISE >= 1, FALL >= 1 and DET_TIMEOUT >= 1
   * - 15
     - 80 <= RATIO of FIRST_PATH <= 144 when L is not zero
   * - 16
     - BACKOFF >= 1 when L is not zero and TIME_LOOP_EN is clear

Rules 15 and 16 follow from the dead zone of the sync-word shift (fine timing chapter, First path and shift). A word whose first path lies less than two samples from its nominal place corrects nothing, because the word's first-path rule and the long training's can pick neighbouring taps of the same channel. A word whose peak, measured against the search's, does not move the same way corrects nothing either. Without the timing loop a window that is one sample early must still read inside the guard. The bounds of rule 15 (the package constants ``SYNC_MIN_PATH_RATIO`` and ``SYNC_MAX_PATH_RATIO``) come from the reference model's two first-path searches on static four-tap channels at N = 64, G = 16, L = 255 and 35 dB (seeds 600 to 999, 1,600 words per ratio, test top.sync_static, run first_paths_400_seeds). With the word's first path checked against its peak (a word missed when the two disagreed by more than a sample), no word moved the windows at ratios from 64 to 144. At 160, 176 and 192, 1, 3 and 5 words of the 1,600 moved them by -2, because the search's first path lay two samples after the earliest path and the word found that path, and below 64 3 to 5 words moved the windows. The median rule that replaced the check moves the windows only when both lie off the same way.

The rate rule of sync-word mode is not checked at commit. Per group of K data symbols and one sync word the FFT needs 2NK cycles plus 2N for a refresh, against 4(K(N + G) + L) cycles of input at 20 MSps. A mode that breaks it overruns the ring buffer and aborts its bursts with an error, and never corrupts the output.

Requests that meet
~~~~~~~~~~~~~~~~~~

A transfer is checked against the bank states of its setup cycle and takes effect at the end of the cycle in which ``pready`` is high.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - APB write to a bank and COMMIT of the same bank
     - APB transfers are serial, so the order is that of the transfers. A write after COMMIT is refused with PSLVERR while the bank is being committed or is locked.
   * - COMMIT completes in the cycle a burst boundary occurs
     - The bank becomes ACTIVE in that cycle, and the next detection uses it.
   * - COMMIT completes in the cycle of a detection
     - A detection is decided one cycle before it is reported, and activation waits in that cycle and while the detection is reported, so a detection never coincides with an activation. The detection opens its burst on the bank that was ACTIVE before, and the committed bank waits for the next boundary.
   * - A bank is COMMITTED while the detector waits after a re-arm
     - The bank becomes ACTIVE when the wait ends, before the live beat of the first sample that the detector decides, so every decision after the re-arm uses it. When the re-arm is held back so late that a decision falls in the first cycle after the wait, and that decision is a detection, the bank waits for the boundary after that burst, as in the row above. A bank COMMITTED after the wait has ended follows the rows above.
   * - Table or register write to a bank while the datapath uses it
     - A bank in use is COMMITTED, ACTIVE or DRAINING, so the write is refused with PSLVERR and the datapath reads the bank unchanged. Writes to the other bank, when FREE or STAGED, go ahead in parallel with the datapath's reads, because each bank has its own memories.
   * - Table read of a bank in use
     - Refused with PSLVERR, as above. Bank registers can always be read.
   * - Soft reset and COMMIT
     - A commit written while SOFT_RESET is set is carried out. A commit in progress when SOFT_RESET is set completes.
   * - Bank release and an APB write in the same cycle
     - The write is checked against the state before the release and is refused with PSLVERR. Software polls BANK_STATUS for a FREE bank.
   * - End marker and detection on one bank in the same cycle
     - The open count changes by the sum of both, so it is unchanged. An end marker for a bank whose open count is zero (a burst dropped by the soft reset) is ignored.
   * - End marker on the ACTIVE bank at 15 open bursts and a decision in the same cycle
     - The decision sees the count of 15 and makes no detection. The next decided sample sees the lower count.
   * - IRQ_STATUS clear and an event of the same bit in the same cycle
     - The event wins and the bit stays set. Bits whose events do not occur in that cycle are cleared.
   * - IRQ_ENABLE write and an event in the same cycle
     - Both take effect at the end of the cycle, and ``irq`` follows from the next cycle.
   * - COUNTER_CLEAR and a counted event in the same cycle
     - The counter is cleared and then counts the event, so it reads 1.
   * - Read of a counter, status value or IRQ_STATUS with an event in its first access cycle or its completing cycle
     - The read returns the value of its first access cycle, which does not include an event of that cycle or of the completing cycle.
   * - Hand-over of a new burst and a slip or sync word in the same cycle
     - The per-burst fields restart and count the event, so the field reads 1.
   * - Soft reset and an APB transfer
     - The register file is outside the soft reset, so every transfer is carried out as usual, the write that sets or clears SOFT_RESET included.
   * - Hard reset and an APB transfer
     - The transfer is dropped (see Resets).

Interrupts
----------

Each interrupt source sets its bit in IRQ_STATUS, the raw status, at the end of the cycle of its event, whatever IRQ_ENABLE holds. A bit stays set until software writes one to it in IRQ_STATUS. Bits written with zero, and bytes whose strobe is low, are left as they are. An event in the cycle of a clearing write sets the bit, so the event wins. IRQ_MASKED reads IRQ_STATUS and IRQ_ENABLE bit by bit, and ``irq`` is high while IRQ_MASKED is not zero. ``irq`` is a level that follows both registers without a further cycle of delay.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Name
     - Event
   * - 0
     - COMMIT_APPLIED
     - A committed bank became ACTIVE
   * - 1
     - COMMIT_REFUSED
     - A commit was refused
   * - 2
     - BURST_DONE
     - A burst completed (its end marker left the packer)
   * - 3
     - BURST_ABORTED
     - A burst was aborted (its end marker left the packer)
   * - 4
     - BURST_REJECTED
     - A detection was rejected (its end marker left the packer)
   * - 5
     - INPUT_ERROR
     - An input strobe was dropped
   * - 6
     - SYNC_MISSED
     - A sync word was missed
   * - 7
     - OVERRUN
     - The framer aborted a burst on a ring buffer overrun

Bits 31 to 8 of IRQ_STATUS, IRQ_ENABLE and IRQ_MASKED read zero and are ignored on write.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Event
     - Behavior
   * - LTS peak below the quality threshold, a first path past the search window's limit (framer chapter, Search window), no kept coarse term (coarse frequency chapter), or no plateau fall within DET_TIMEOUT
     - Detection rejected, REJECT_COUNT and BURST_REJECTED, gain released, back to search
   * - Ring buffer overrun at a job start or on any read
     - Burst aborted. Clean symbols already in the back end leave complete, poisoned symbols never leave, OVERRUN_COUNT and OVERRUN are set at the decision, and ABORT_INFO, ABORT_COUNT and BURST_ABORTED when the end marker leaves. The detector re-arms.
   * - Sync word below SYNC_QUALITY, or read from an overwritten ring position
     - No timing correction and no refresh, SYNC_MISSED_COUNT and SYNC_MISSED. The burst goes on, and OVERRUN is not set for a sync-word read.
   * - Invalid staged mode at commit
     - Commit refused, CFG_ERROR and COMMIT_REFUSED
   * - APB write to a locked bank, bad table strobes, or an unmapped address
     - PSLVERR, no change
   * - Antenna strobes out of step, or closer than four cycles
     - Sample dropped, INPUT_ERROR_COUNT and INPUT_ERROR

Resets
------

The block has two resets. ``rst_n`` is the hard reset of everything. SOFT_RESET in CTRL resets the datapath only and keeps the register file. No port accepts a transfer while the logic behind it is in reset.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - State
     - ``rst_n`` low
     - SOFT_RESET set
   * - Registers, CFG_ERROR, IRQ_STATUS, IRQ_ENABLE
     - Reset values of the tables
     - Kept
   * - Counters and status values
     - Zero
     - Kept, and events still counted
   * - Bank tables
     - Undefined
     - Kept
   * - Bank states
     - Both FREE, no ACTIVE bank, no commit running
     - Open counts zero, ACTIVE bank kept, a COMMITTED bank becomes ACTIVE, every other bank FREE
   * - Datapath, bursts in flight, sample index, burst id
     - Cleared
     - Cleared
   * - Sample inputs
     - Ignored
     - Ignored
   * - APB port
     - ``pready`` and ``pslverr`` low, nothing written
     - Carried out as usual
   * - Stream output
     - ``m_axis_tvalid`` low
     - A waiting beat holds until accepted, then at most one close-out beat, then ``m_axis_tvalid`` low
   * - ``gain_index``, ``gain_freeze``
     - Zero, low
     - GAIN_INIT, low
   * - ``irq``
     - Low
     - Follows IRQ_STATUS and IRQ_ENABLE

``rst_n`` acts in the cycles in which it is sampled low. ``gain_freeze`` and ``irq`` take the values of the table at the first clock edge with ``rst_n`` low, and ``gain_index`` at the second. At the first edge ``gain_index`` takes the GAIN_INIT value held before the reset (undefined at power-up), because the AGC loads GAIN_INIT in reset so that the soft reset returns the gain to GAIN_INIT. Outputs that could complete a transfer (``pready``, ``pslverr`` and ``m_axis_tvalid``) are forced low in the same cycles, the first one included, so a transfer in progress when ``rst_n`` falls is dropped and never completes, and the write it carried has no effect. A stream beat that was waiting is lost. A requester that keeps ``psel`` high across the end of the reset starts a new transfer in the first cycle after it: the completer takes that cycle as the setup cycle whatever ``penable`` is, and completes the transfer in a later cycle by the usual rules. Table contents are undefined after the hard reset.

SOFT_RESET in CTRL resets the datapath while it is set: every burst in flight is dropped, the sample index and the burst id restart at zero, the detector's history is cleared and the input strobes are ignored. It takes effect from the cycle after the write that sets it and ends in the cycle after the write that clears it. The register file keeps every register and table, and the counters, status values and IRQ_STATUS keep their values. In every cycle while SOFT_RESET is set the open counts are cleared, the ACTIVE bank stays ACTIVE, and every other bank returns to FREE, so staging writes made meanwhile leave their bank FREE. A COMMITTED bank becomes ACTIVE at once because the detector is idle. End markers of dropped bursts are never reported, so no counter or interrupt follows from them.

The stream output stage is not reset by SOFT_RESET, to keep the AXI4-Stream rule that a valid beat holds until it is accepted. A beat that is waiting with ``m_axis_tvalid`` high stays until it is accepted. If a symbol was partly sent, the output then sends one close-out beat with ``m_axis_tlast`` set, ``m_axis_tkeep`` and ``m_axis_tdata`` zero, ABORTED set in ``m_axis_tuser`` and the other ``m_axis_tuser`` fields of the open symbol, and goes idle. No other beat is sent while SOFT_RESET is set. The ``gain_index`` output returns to GAIN_INIT and ``gain_freeze`` falls.

An APB access in the first cycle after either reset ends is carried out normally. A sample strobe in the first cycle after either reset ends is accepted and gets sample index zero. The stream output can take ``m_axis_tready`` in that cycle, and its first beat after a reset is the first beat of the first burst detected after it.
