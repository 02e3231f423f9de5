Output packer
=============

The output packer (``ok_packer``) places the LLRs of one data subcarrier on each beat of the AXI4-Stream output, with the symbol header on ``m_axis_tuser``. End markers never reach the stream. Each closes its burst on the status port in stream order. The packer is split into an input side on the soft reset and an output stage on ``rst_n`` alone, so a soft reset never breaks the AXI4-Stream rules.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 18 62

   * - Port
     - Interface
     - Use
   * - clk
     - logic
     - Clock
   * - rst_n
     - logic
     - Reset of the output stage
   * - datapath_rst_n
     - logic
     - Reset of the input side, low while the soft reset is set
   * - cfg
     - ok_cfg_if.reader
     - Not used, because the constellation comes with every LLR beat
   * - llrs
     - ok_llr_if.sink
     - LLRs and markers from the demapper
   * - m_axis_*
     - logic
     - AXI4-Stream output, see the interface chapter
   * - status
     - ok_status_if.packer
     - Burst close

Beats
-----

Every LLR beat that is not a marker becomes one stream beat.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - m_axis_tdata
     - Byte i is ``llr[i]``
   * - m_axis_tkeep
     - The low m bits set, m the number of label bits of ``constellation`` (1, 2, 4, 6 or 8, and 8 for codes 5 to 7)
   * - m_axis_tlast
     - ``last``, set on the last data subcarrier of the symbol
   * - m_axis_tuser[7:0]
     - ``header.burst_id``
   * - m_axis_tuser[23:8]
     - ``header.symbol``
   * - m_axis_tuser[26:24]
     - ``constellation``
   * - m_axis_tuser[27]
     - ``header.last``, set on every beat of the burst's last data symbol
   * - m_axis_tuser[28]
     - Zero, set only on a close-out beat
   * - m_axis_tuser[31:29]
     - Zero

Beats leave in the order received, and the stream sustains one beat per cycle while ``m_axis_tready`` is high.

Structure
---------

Accepted LLR beats and markers enter a four-entry first-in first-out buffer (``ok_fifo``) on the input side. ``llrs.ready`` is high when the buffer is not full and ``datapath_rst_n`` is high. The depth is four because the ready that the demapper sees then depends on the buffer's fill level only, which cuts the timing path from ``m_axis_tready`` into the demapper's stall enable while one beat a cycle is sustained. Further depth would buy nothing, since the demapper and equalizer hold their own state under a stall.

The output stage is a single register that drives every ``m_axis_*`` signal. It takes the head beat of the buffer when it is empty or its beat is being accepted, so a beat stays on the stream unchanged from the cycle ``m_axis_tvalid`` rises until the cycle of the handshake.

Burst close
-----------

A marker at the head of the buffer is taken only when the output register is empty, so every beat of its burst has completed its handshake before it. In the following cycle ``status.burst_close`` is high for one cycle with the marker's bank (``burst_close_bank``), burst id (``burst_close_id``) and end kind (``burst_close_kind``), and with ``burst_close_symbols``, the number of beats with ``m_axis_tlast`` set that were taken into the output register since the previous marker or the last reset of the input side. The equalizer drops poisoned symbols whole, so the count is the number of complete data symbols of the burst that left on the stream.

Resets
------

While ``rst_n`` is low ``m_axis_tvalid`` is low. It is gated with ``rst_n`` so that no beat is taken in the first cycle of a reset, and the output register is empty from the first clock edge with ``rst_n`` low. ``rst_n`` also clears the open-symbol state described below.

While ``datapath_rst_n`` is low the buffer and the symbol count are cleared, ``status.burst_close`` is low and ``llrs.ready`` is low. The output stage is not reset. A beat waiting with ``m_axis_tvalid`` high stays until it is accepted. The output stage keeps track of whether a symbol is open, meaning a beat without ``m_axis_tlast`` has been accepted and the beat with ``m_axis_tlast`` has not. After the waiting beat, if any, has been accepted, a symbol that is still open is closed with one close-out beat, and the output stage then goes idle.

.. list-table:: Close-out beat
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - m_axis_tdata, m_axis_tkeep
     - Zero
   * - m_axis_tlast
     - One
   * - m_axis_tuser
     - The value of the last accepted beat of the open symbol, with bit 28 set

The close-out beat is presented in the cycle after the waiting beat's handshake, and not before the third cycle of the soft reset. A waiting beat accepted in the first cycle of the soft reset, and a soft reset with no beat waiting, both give the close-out beat in the third cycle. No beat is taken from the buffer from the first cycle of the soft reset until the close-out beat has been presented, or until the output stage has found no open symbol. When no symbol is open, the output stage simply goes idle.

Checks
------

The bound checker ``ok_packer_checker`` asserts the AXI4-Stream rules: ``m_axis_tvalid`` is never unknown after reset, is low in every cycle with ``rst_n`` low and in every cycle that follows one, it never falls before the handshake, and no payload signal changes while ``m_axis_tvalid`` is high and ``m_axis_tready`` is low. It also asserts that reserved ``tuser`` bits are zero, that ``tkeep`` matches the constellation code, that bytes outside ``tkeep`` are zero, that ``tuser`` is the same on every beat of a symbol, that a close-out beat has the shape above and follows an open symbol, that the LLR handshake holds its payload while stalled, that ``llrs.ready`` is low while ``datapath_rst_n`` is low, and that a burst closes only when the output register was empty. The buffer carries the library's own checker.
