Register file
=============

The register file (``ok_regs``) is the APB4 completer of the block. It holds the global registers, the two configuration banks with their tables, the commit engine, the bank state machine, the status registers and counters, and the interrupt. It runs on ``rst_n`` only and is outside the soft reset. The register map, the bank rules and the interrupt rules are given in :doc:`../interface`. This chapter gives the timing and the internal rules that a cycle-exact model needs beyond that chapter.

.. list-table:: Submodules
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Contents
   * - ok_regs
     - APB decode and transfer control, global registers, read multiplexer, datapath read ports
   * - ok_regs_bank
     - One bank: its registers and its four tables, instanced twice
   * - ok_regs_commit
     - Rule checks and the two reciprocals
   * - ok_regs_recip
     - Shift-subtract reciprocal, instanced twice
   * - ok_regs_state
     - Bank states, open-burst counts and activation
   * - ok_regs_status
     - Counters, per-burst counts, captured status values, IRQ_STATUS and their read-back

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Port
     - Type
     - Use
   * - clk, rst_n
     - logic
     - Clock and the hard reset. The soft reset does not reach this unit.
   * - paddr, psel, penable, pwrite, pwdata, pstrb, pprot
     - logic
     - APB4 request. ``pprot`` and ``paddr[1:0]`` are ignored.
   * - prdata, pready, pslverr
     - logic
     - APB4 response
   * - irq
     - logic
     - OR over the bits set in both IRQ_STATUS and IRQ_ENABLE, from flip-flops through gates only
   * - cfg
     - ok_cfg_if.regs
     - Bank settings, active bank, the open-burst bound of the active bank (``active_full``), global settings, soft reset and the three table read ports
   * - status
     - ok_status_if.regs
     - Events and values from the datapath

APB transfers
-------------

Every transfer is decoded in its setup cycle, which is any cycle with ``psel`` high while no transfer is in progress. For a requester that keeps to the APB rules that is the cycle with ``penable`` low. The refusal (PSLVERR) is decided from ``paddr``, ``pwrite``, ``pstrb``, ``pwdata[0]`` and the bank states of that cycle, and is held for the transfer. The access cycles then follow. ``pready`` and ``pslverr`` are low outside the access cycles of a transfer and in every cycle with ``rst_n`` low.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Transfer
     - Access cycles
   * - Register write, refused transfer of any kind
     - The response is formed in the setup cycle, and a register write takes effect at the end of the first access cycle
   * - Register read
     - The read multiplexer is registered at the end of the first access cycle
   * - Table write to DATA_LIST, PILOT_LIST or SYNC_MATRIX
     - The entry is written at the end of the first access cycle
   * - Table write to LTS_VALUES
     - The RAM word is read in the first access cycle, and the entry is merged into it and written at the end of the third
   * - Table read
     - The entry is read in the first access cycle, leaves the RAM wrapper in the third and is registered at its end

The number of wait states (the APB section of :doc:`../interface`) is decoded in the setup cycle and held with the transfer, and a count of access cycles runs up to it. ``prdata``, ``pready`` and ``pslverr`` are registered, and they show in each cycle the response formed in the cycle before. The read multiplexer is registered at the end of every access cycle of a read except the completing one, so read data is the value of the cycle before ``pready`` is high. ``prdata`` is zero when ``pslverr`` is set and outside transfers. Only the ``rst_n`` gate of ``pready`` and ``pslverr`` lies between a flip-flop and the APB outputs, so the 6.25 ns output delay of the APB ports leaves the read multiplexer a whole cycle between registers.

A transfer is refused in the following cases, and a refused transfer changes nothing.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Condition
   * - Unmapped address
     - Any address not listed in the register map, including the gaps between bank registers and tables and every address at or above 0x18000
   * - Write to a locked bank
     - Any write to the bank's register or table addresses, read-only registers included, while the bank is not writable
   * - Table read of a locked bank
     - A table read while the bank is not writable
   * - Table write strobes
     - A table write with ``pstrb`` other than 0xF
   * - COMMIT refused
     - A COMMIT write while COMMIT_BUSY is set, or when bank ``pwdata[0]`` is not FREE or STAGED

A bank is writable when it is FREE or STAGED and no commit of it is running. BANK_STATUS shows this as BANK0_FREE and BANK1_FREE. Reads of bank registers are never refused. Table reads ignore ``pstrb``. A COMMIT write ignores ``pstrb`` and commits the bank in ``pwdata[0]``.

Register writes follow ``pstrb`` byte by byte, and reserved bits are dropped. Bit 31 of the last SYNC_CHIPS word (chip 255) is reserved. A write to a read-only register of a writable bank (REPEAT_RECIP, LTS_USED_RECIP) is ignored. Every other accepted write to a bank address, whatever its strobes, moves a FREE bank to STAGED at the end of the completing cycle.

Logic depth
~~~~~~~~~~~

The APB paths were measured in generic gates with Yosys 0.69 on the unit alone, read as ``syn/read_unit.tcl`` reads it with the SRAM models as black boxes, then ``synth -flatten``, ``dffunmap`` and ``ltp -noff`` on each cone, cut at the flip-flops. The script runs from the repository root with ``PDK_ROOT`` set:

.. code-block:: text

   TMPDIR=/tmp yosys -c dv/unit/regs/depth.tcl

The first column is the RTL before the response registers (commit f5801ca), in which ``prdata`` came from the read multiplexer in the access phase and ``pready`` from the transfer state through gates.

.. list-table:: Gates on the longest path
   :header-rows: 1
   :widths: 52 24 24

   * - Cone
     - Multiplexer at the port
     - Response registers
   * - Output cone of ``prdata``
     - 18
     - 0
   * - Output cone of ``pready``
     - 5
     - 1
   * - Output cone of ``pslverr``
     - 2
     - 1
   * - Input cone of ``paddr``, ``psel`` and ``penable``
     - 19
     - 18
   * - Read multiplexer into ``read_data_q``
     - none
     - 17
   * - ``paddr`` into ``response_q``, ``error_response_q`` and ``error_q``
     - 11 (``error_q``)
     - 14, 13 and 12

The one gate left on ``pready`` and ``pslverr`` is the ``rst_n`` gate. The deepest input path is the same in both, from ``penable`` through the completing write and the staging of a bank into ``u_state.state``. The response registers take the refusal of the setup cycle directly, not through the wait count, and their cones are one and two gates deeper than that of ``error_q``. The -0.531 ns at ``prdata`` that ``make place-unit UNIT=ok_regs`` gave at the slow corner was measured on the first column. The RTL of the second column has not been placed.

Tables
------

Each bank holds its own four tables in ``ok_ram_sp`` memories. LTS_VALUES is packed four entries to a 16-bit word, entry k in bits [4(k mod 4) + 3 : 4(k mod 4)] of word k / 4. SYNC_MATRIX is packed ``SYNC_LANES`` = 4 entries to a 64-bit word, entry k in bits [16(k mod 4) + 15 : 16(k mod 4)] of word k / 4, and its memory has one write enable per 16-bit lane, so an APB write changes its own entry alone and needs no read first. DATA_LIST and PILOT_LIST hold one entry a word.

.. list-table::
   :header-rows: 1
   :widths: 20 14 12 54

   * - Table
     - Entries
     - Bits
     - Read port
   * - LTS_VALUES
     - 2,048
     - 4
     - ``lts_rd``
   * - DATA_LIST
     - 2,048
     - 11
     - ``list_rd`` with ``list_rd_pilot`` low
   * - PILOT_LIST
     - 256
     - 12
     - ``list_rd`` with ``list_rd_pilot`` high
   * - SYNC_MATRIX
     - 1,024
     - 16
     - ``sync_rd``, four entries a read

The APB reaches a bank's tables only while the bank is writable, and the datapath must read only banks that are COMMITTED, ACTIVE or DRAINING, so the two never meet on one memory. A datapath read of a FREE or STAGED bank is a protocol error that the checker flags. It is carried out, but an APB table access to the same memory in the same cycle wins the port.

A datapath read made in cycle t with ``*_rd_en`` high returns the entry of bank ``*_rd_bank`` at ``*_rd_addr`` on ``*_rd_data`` in cycle t + 2, and the data is held until the next read of that port. The ports accept one read per cycle and never stall. ``list_rd_data`` is the pilot entry (bin in bits [10:0], negative flag in bit 11) for a pilot read, using ``list_rd_addr[7:0]``, and the data list entry with bit 11 zero for a data read. ``sync_rd_addr`` is a word address from 0 to 255, and ``sync_rd_data`` returns entries 4a to 4a + 3 of word a, entry 4a + l in bits [16l + 15 : 16l]. Row r of the matrix is therefore words 8r to 8r + 7. Table contents are undefined after reset.

Commit
------

A COMMIT write that is not refused starts the commit engine at the end of its completing cycle. COMMIT_BUSY then reads 1 for exactly 28 cycles. The bank is not writable during that time, and its registers therefore stay as they were at the COMMIT write.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Busy cycle
     - Action
   * - 1 to 26
     - One quotient bit of each reciprocal per cycle
   * - 27
     - The rule results and the rounded reciprocals are registered
   * - 28
     - The result is applied at the end of the cycle, and COMMIT_BUSY clears

The rules of the commit table in :doc:`../interface` are evaluated independently with N = 2^LOG2N formed exactly, so a LOG2N outside 6 to 11 sets bit 0 and the other rules are still evaluated with that N. G <= N / 4 is evaluated as 4G <= N. Rule 15 compares RATIO with the package constants ``SYNC_MIN_PATH_RATIO`` and ``SYNC_MAX_PATH_RATIO``. If any rule is broken, the commit is refused. CFG_ERROR is then loaded with the broken rules in bits [16:0] and the bank in bit 31, COMMIT_REFUSED is set, and the bank becomes STAGED, also when it was FREE. An accepted commit leaves CFG_ERROR unchanged, loads REPEAT_RECIP and LTS_USED_RECIP of the bank, and makes the bank COMMITTED, or ACTIVE in the same cycle when the activation condition below holds. A refused commit leaves both reciprocals unchanged.

Reciprocals
~~~~~~~~~~~

Each reciprocal is formed by restoring division of 2^25 by the divisor d (D or LTS_USED), one quotient bit per cycle, most significant first:

.. code-block:: text

   r = 0
   for i = 25 down to 0:
       r = 2 r + bit i of 2^25
       q_i = (r >= d),  and if so r = r - d
   q = floor(2^25 / d)                 (26 bits)
   recip = (q + 1) >> 1                (25 bits)

This equals round(2^24 / d) with a tie rounded up. A tie would need 2^25 / d to be an odd integer, which no d from 1 to 2,048 gives, so the result is the exact nearest integer for every accepted value. LTS_USED = 1 gives 0x1000000.

Bank states
-----------

Each bank has a state (``bank_state_e``) and a 4-bit open-burst count. ``cfg.active_bank`` and ``cfg.active_valid`` name the ACTIVE bank. In every cycle the next states are formed in this order from the values of the cycle:

1. Open counts. A bank with ``burst_open`` for it and no ``burst_close`` for it gains one. A bank with ``burst_close`` for it and no ``burst_open`` for it loses one, unless the count is zero, in which case the close is ignored. Both in one cycle leave the count unchanged. While SOFT_RESET is 1 both counts become zero.
2. Commit result. The bank of a commit in its last busy cycle becomes COMMITTED when accepted, or STAGED when refused.
3. Staging. A FREE bank with an accepted write completing in this cycle becomes STAGED.
4. Activation. The activation condition is: some bank is COMMITTED after step 2, and either SOFT_RESET is 1 or ``status.detector_busy``, ``status.detector_deciding`` and ``status.burst_open`` are all low. When it holds, the COMMITTED bank becomes ACTIVE (bank 0 first when both are COMMITTED), ``cfg.active_bank`` takes its number and ``cfg.active_valid`` is set at the end of the cycle. The bank that was ACTIVE becomes DRAINING.
5. Draining. A DRAINING bank whose count after step 1 is zero becomes FREE.
6. Soft reset. While SOFT_RESET is 1 every bank that is not ACTIVE becomes FREE.

``cfg.active_full`` is high while ``cfg.active_valid`` is set and the registered count of the ACTIVE bank equals ``OPEN_BURSTS_MAX``, the bound of open bursts in :doc:`../interface`. The detector makes no detection while it is high, so a count never passes the bound and BANKx_OPEN always reads the number of bursts open. A ``burst_open`` that would take a count past the bound is a protocol error that the checker flags.

``cfg.bank_activate`` is high for exactly the first cycle in which ``cfg.active_bank`` names the new bank, and COMMIT_APPLIED is set in IRQ_STATUS at the same clock edge. The detector latches ``cfg.active_bank`` in its deciding cycle, one cycle before ``burst_open``, and reports that cycle on ``status.detector_deciding``. Because activation waits in the deciding cycle and while ``status.burst_open`` is high, a detection never coincides with an activation and always opens its burst on the bank that was ACTIVE before. This holds also when a commit completes in the deciding cycle, and when a late re-arm makes the first cycle after the detector's wait a deciding cycle (burst detector chapter, Re-arm). The committed bank then waits for the next boundary. Otherwise the wait after a re-arm ends before the first decision, so a bank COMMITTED during the wait becomes ACTIVE before it. The detector must give ``burst_open_bank`` equal to ``cfg.active_bank`` of the cycle in which ``burst_open`` is high, and the checker asserts this.

A bank stays locked from an accepted commit until it is FREE again. A detection that is rejected after a new bank was committed still closes with its end marker, so its bank drains and comes free. End markers of bursts dropped by the soft reset must not be reported, because the counts were cleared. One that arrives anyway on a zero count is ignored.

Soft reset
----------

CTRL.SOFT_RESET drives ``cfg.soft_reset`` directly from its register. The bank rules of steps 1, 4 and 6 above apply in every cycle in which it reads 1, starting with the cycle after the CTRL write. The ACTIVE bank stays ACTIVE, a COMMITTED bank becomes ACTIVE at once, and every other bank is FREE, so a staging write made while SOFT_RESET is set is kept but leaves the bank FREE. A commit written during the soft reset is carried out and activates at its end. Registers, tables, counters, captured values, CFG_ERROR and IRQ_STATUS are not changed by the soft reset, and events reported by the datapath are still counted.

Status and counters
-------------------

The running counters and the per-burst counts each add one in a cycle with their event and hold at their largest value. A CTRL write that completes with COUNTER_CLEAR set in a written byte sets every running counter to the value of its event in that cycle, zero or one. ``status.timing_valid`` does the same for the per-burst counts.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Register
     - Source
   * - DETECT_COUNT
     - ``burst_open``
   * - REJECT_COUNT, DONE_COUNT, ABORT_COUNT
     - ``burst_close`` of kind END_REJECT, END_DONE or END_ABORT
   * - INPUT_ERROR_COUNT, CLIP_EVENTS, OVERRUN_COUNT
     - ``input_error``, ``clip`` and ``overrun``
   * - SLIP_LATE_COUNT, SLIP_EARLY_COUNT
     - ``slip`` equal to +1 and to -1
   * - SYNC_FOUND_COUNT, SYNC_MISSED_COUNT
     - ``sync_valid`` with ``sync_found`` high and low
   * - BURST_SLIPS, BURST_SYNC
     - The same four events, counted from the last ``timing_valid``
   * - COARSE_CFO, FINE_CFO
     - ``coarse_freq`` and ``fine_freq``, loaded when ``coarse_valid`` and ``fine_valid`` are high
   * - FIRST_PATH, PEAK_INDEX, PEAK_MAGNITUDE
     - ``first_path``, ``peak_index`` and ``peak_magnitude``, loaded when ``timing_valid`` is high
   * - LOOP_FREQ
     - ``loop_freq``, loaded when ``loop_valid`` is high
   * - SYNC_LAST
     - Loaded when ``sync_valid`` is high, with ``sync_shift`` for a found word and zero for a missed one
   * - SNR, NOISE_VAR
     - ``snr`` and ``noise_var``, both loaded when ``snr_valid`` is high
   * - LAST_BURST
     - Loaded at every ``burst_close`` from its id, kind, bank and symbol count
   * - ABORT_INFO
     - Loaded at every ``burst_close`` of kind END_ABORT
   * - POWER0, POWER1, GAIN
     - ``power[0]``, ``power[1]``, ``gain_index`` and ``gain_freeze``, registered in every cycle

A value reported in cycle t is read from cycle t + 1. ``status.reject`` is not used, because rejections are counted from the end markers. The signals of ``ok_status_if`` that carry a strobe are sampled only with it, and ``slip`` is an event in every cycle in which it is not zero.

Interrupts
----------

In every cycle IRQ_STATUS becomes (IRQ_STATUS and not C) or E, where C is the set of bits cleared by a write completing in this cycle (``pwdata`` bits one in written bytes) and E is the set of events of this cycle. The events are an activation (bit 0), a refused commit in its last busy cycle (bit 1), ``burst_close`` of each kind (bits 2 to 4), ``input_error`` (bit 5), ``sync_valid`` with ``sync_found`` low (bit 6) and ``overrun`` (bit 7). IRQ_MASKED and ``irq`` are formed from IRQ_STATUS and IRQ_ENABLE through gates only.

Reset
-----

After ``rst_n`` every register holds the reset value of :doc:`../interface`, both banks are FREE with zero counts and no ACTIVE bank, no commit is running and no transfer is in progress. BANK_STATUS reads 0x00003000, with BANK0_FREE and BANK1_FREE set. ``pready`` and ``pslverr`` are gated with ``rst_n``, so no transfer completes in the first cycle of a reset, before the flip-flops have taken their reset values. A cycle with ``psel`` high in the first cycle after ``rst_n`` rises is a setup cycle, whatever ``penable`` is.

Settled points
--------------

These points are not fixed by :doc:`../interface` and are settled here as described above.

* BANK_STATUS reads 0x00003000 after reset, and BANKx_FREE means that the bank is writable (FREE or STAGED, and not being committed).
* A COMMIT write while a commit is running is refused. A commit of a FREE bank is allowed, and a refused one leaves the bank STAGED.
* Table reads of a bank being committed are refused.
* Writes to the read-only bank registers are refused on a locked bank and ignored, without staging, on a writable one.
* COMMIT ignores ``pstrb``.
* The commit rules use N = 2^LOG2N even when LOG2N is out of range. The reciprocals change only on an accepted commit.
* Activation waits while ``status.burst_open`` is high.
* The soft reset bank rule applies in every cycle that SOFT_RESET is set.
* An end marker on a bank whose count is zero is ignored.
* Reads never clear a counter. Counters saturate, and COUNTER_CLEAR clears them with an event in the clearing cycle counted.
* An access phase held through a hard reset is taken as a new transfer after it.
* Bit 31 of the last SYNC_CHIPS word (chip 255) is reserved, because L is at most 255.

Verification
------------

The unit test ``unit.regs`` is a C++ testbench on Verilator. It drives the APB and the status inputs and compares the unit in every cycle with a cycle model written from this chapter and :doc:`../interface`: every APB response, ``irq``, the active bank outputs with ``active_full``, every field of ``cfg.mode`` and ``cfg.global_cfg``, and the data of every datapath table read. Every address, field and reset value comes from the C register header.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Part
     - Checks
   * - Reset
     - Reset value of every register, and an access in the first cycle after ``rst_n`` rises
   * - Resets in traffic
     - No response while ``rst_n`` is low, with random pins and with a transfer cut in its access phase, a write so cut leaving no trace, an access phase held through the reset completing in the second cycle after it for a write and in the third for a read, transfers during the soft reset and in the first cycle after it
   * - Access types
     - RW, RO and WO behavior and reserved bits of every register, RO bank registers not staging, every value of AVG_WEIGHT CHANGE read back and reaching ``cfg.mode``
   * - Byte lanes
     - All 16 strobe patterns on global and bank registers and on the W1C register
   * - Refusals
     - Unmapped addresses in every gap, table strobes, locked banks, COMMIT while busy or of a locked bank
   * - Commit rules
     - Each rule broken alone, rules 15 and 16 together and on their boundaries, both accepted with L = 0 whatever RATIO and BACKOFF are, rule 16 accepted with TIME_LOOP_EN set, CFG_ERROR, COMMIT_REFUSED, STAGED after a refusal, CFG_ERROR kept by an accepted commit
   * - Reciprocals
     - Every D from 16 to 512 and every LTS_USED from 1 to 2,048 against a floating-point reference and an integer one
   * - Bank sequence
     - A detection rejected on the old bank after a new commit, the close before or after the re-arm, a commit ending in the cycle of a detection, a detection and an end marker in one cycle
   * - Open bound
     - 24 detections offered on bank 0 with no end marker, each taken only while ``cfg.active_full`` is low as the detector does, with BANK_STATUS read after each and BANK0_OPEN expected to stop at 15. A commit of bank 1 then, which must leave bank 0 DRAINING and refusing writes, three detections on bank 1, and the 15 end markers of bank 0 with BANK_STATUS read after each, bank 0 FREE and writable only after the last
   * - Soft reset
     - In mid-burst with a DRAINING bank, staging and commit during it, an access in the first cycle after it, staging again
   * - Tables
     - Full write and read-back of both banks with the wait states of every read checked, with the SYNC_MATRIX entries written one at a time in order so that four writes share each word, and every entry of both banks through the read ports with the banks interleaved every cycle
   * - Interrupts
     - Each of the eight events, enable, IRQ_MASKED, clear, and an event in the cycle of a clearing write
   * - Status values
     - Peak, loop frequency, sync word and slip registers, per-burst counts restarting at the hand-over with an event in that cycle, a read with an event in its first access cycle and one with an event in its completing cycle, per-burst saturation at 0xFFFF
   * - Counters
     - Every counter, COUNTER_CLEAR with and without its byte strobe, a clear with events in the same cycle, and saturation of every counter after a preload two below the limit
   * - Random traffic
     - 150,000 cycles of random transfers, detections, end markers, soft resets and datapath reads, with a hard reset in mid-traffic, on three seeds

The bound checker ``ok_regs_checker`` asserts the APB rules (no response while ``rst_n`` is low, bounded wait states, zero read data on an error), the bank state rules, each open count against a count of its own one bit wider that must stay within the bound, and for every IRQ_STATUS bit that its source sets it in the next cycle, that it stays set until a clear, and that nothing else sets it. The SymbiYosys proof ``regs/status`` proves the same three interrupt rules and, for every running counter and per-burst field, that it adds exactly its event, stops at its largest value, restarts from the event of a clearing cycle and never wraps. It is a k-induction proof of depth 3 on ``ok_regs_status`` with all inputs free.
