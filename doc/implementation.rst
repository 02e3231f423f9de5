Implementation
==============

The block is taken from RTL to layout by the stock OpenROAD flow on IHP SG13G2 at one 80 MHz clock. The design is flattened in synthesis, and the arrays above 4,096 bits are IHP SG13G2 SRAM macros placed by the flow's macro placer. The files that drive the flow are in ``syn/``. The flow and the PDK are used where they are installed (``$FLOW_HOME`` and ``$PDK_ROOT``), and the repository holds none of their files.

.. list-table:: Flow files
   :header-rows: 1
   :widths: 26 74

   * - File
     - Contents
   * - ``syn/config.mk``
     - Flow settings: design, sources, SRAM macros, corners, floorplan and power grid
   * - ``syn/constraints.sdc``
     - Clock, port delays, driving cell and load
   * - ``syn/pdn.tcl``
     - Power grid of the standard cells and of the SRAM macros
   * - ``syn/filelist.sh``
     - Expands ``rtl/ok_ofdm_rx.f`` into the flat source list that the flow passes to slang
   * - ``syn/summary.py``
     - Prints the synthesis and timing figures from the flow's own reports
   * - ``syn/timing.tcl``
     - Lists the worst setup paths of one flow result at the slow corner, for a unit run
   * - ``syn/multipliers.tcl``
     - Collects the multiplier cells of one unit before technology mapping
   * - ``syn/floorplan.py``
     - Sizes the die of one unit from its synthesis area and port count

Flow settings
-------------

Synthesis reads the sources with the slang front end (``SYNTH_HDL_FRONTEND = slang``) and defines ``SYNTHESIS``, so the RAM wrappers instantiate the macros. The flow gives slang every source at once, so ``syn/filelist.sh`` expands the nested ``-F`` lists of ``rtl/ok_ofdm_rx.f`` each time the flow is started, and a file added to a unit list is picked up without a change in ``syn/``. ``SYNTH_ARGS = -noabc`` keeps the coarse synthesis from turning adders into ripple chains.

The flow refuses any array above ``SYNTH_MEMORY_MAX_BITS`` (4,096 bits by default). The sine tables of the framer derotators and the equalizer and the FFT twiddle tables are constant arrays of up to 1,024 x 15 bits, which synthesis maps to gates, so the limit is raised to 16,384 bits. ``make synth`` checks the flow's memory list and fails if any writable array above 4,096 bits is found outside the RAM wrappers.

Every macro of the SRAM library is given to the flow as LEF, GDS and Liberty at the slow, typical and fast corners, so a change in the wrappers' macro choice needs no change in ``syn/``. The slow corner is 1.08 V at 125 °C. The fast corner is 1.32 V, at -40 °C for the standard cells and -55 °C for the macros, which are the temperatures of the PDK's Liberty files. The Liberty files are also listed in ``ADDITIONAL_LIBS``, because the slang front end treats only those cells as black boxes. Timing is analyzed at the slow and the fast corner (``CORNERS = slow fast``). Hold repair works to a margin of 0.2 ns (``HOLD_SLACK_MARGIN``).

The power grid is the platform's grid (TopMetal1 and TopMetal2 ring and stripes, Metal1 rails) with a macro grid added. The macro pins ``VDD!`` and ``VDDARRAY!`` are joined to ``VDD`` and ``VSS!`` to ``VSS``. Every macro gets Metal5 stripes at a 24 um pitch across its Metal4 supply pins, and the Metal5 stripes are joined to the TopMetal1 stripes of the core grid. The pitch is below the 64 um height of the smallest macro, so every macro has at least two crossings of each supply.

Constraints
-----------

The clock ``clk`` has a period of 12.5 ns. The setup uncertainty is 0.25 ns, for the jitter of the on-chip clock source, and the hold uncertainty is 0.05 ns. Every input except ``clk`` is driven by ``sg13g2_buf_4``, and every output drives 20 fF.

Every port faces another block on the same chip, clocked by ``clk``. The maximum delay is the part of the period that the other block uses outside this one. The minimum input delay (0.3 ns) is the fastest clock-to-output of the launching register in the other block. The minimum output delay (-0.2 ns) is the hold time of the capturing register in the other block, so every output must stay stable for 0.2 ns after the clock edge.

.. list-table:: Port delays (ns)
   :header-rows: 1
   :widths: 34 12 10 10 34

   * - Ports
     - Direction
     - Max
     - Min
     - Other side
   * - ``ant0_i``, ``ant0_q``, ``ant0_valid``, ``ant1_i``, ``ant1_q``, ``ant1_valid``
     - input
     - 3.75
     - 0.3
     - Output registers of the digital down-converter and the route across the chip
   * - ``rst_n``
     - input
     - 3.75
     - 0.3
     - Register of the chip reset synchronizer
   * - ``paddr``, ``psel``, ``penable``, ``pwrite``, ``pwdata``, ``pstrb``, ``pprot``
     - input
     - 6.25
     - 0.3
     - APB bridge, which decodes ``psel`` from the address in the same cycle
   * - ``prdata``, ``pready``, ``pslverr``
     - output
     - 6.25
     - -0.2
     - APB bridge, whose read-data multiplexer sits in front of the capturing register
   * - ``irq``
     - output
     - 3.75
     - -0.2
     - Register in the interrupt controller
   * - ``gain_index``, ``gain_freeze``
     - output
     - 5.0
     - -0.2
     - Gain control registers of the RF gain stages, at the far side of the chip
   * - ``m_axis_tready``
     - input
     - 5.0
     - 0.3
     - FEC decoder, which forms ``tready`` from its input buffer level through logic
   * - ``m_axis_tvalid``, ``m_axis_tdata``, ``m_axis_tkeep``, ``m_axis_tlast``, ``m_axis_tuser``
     - output
     - 3.75
     - -0.2
     - Input buffer registers of the FEC decoder

The reset is a synchronous data input and is timed like the other inputs in every stage. It reaches the datapath through one AND gate with the soft reset, and that net has no buffer tree until placement builds one, so the slack that ``make synth`` reports for reset paths is far worse than it will be after placement.

Running the flow
----------------

.. list-table:: Targets
   :header-rows: 1
   :widths: 16 84

   * - Target
     - Action
   * - ``make synth``
     - Synthesizes the full-size design and prints the area, the cell and macro counts and the worst setup slack of the flow's post-synthesis report
   * - ``make pnr``
     - Runs the whole flow on the full-size design, from synthesis to the final layout and its reports
   * - ``make synth-unit UNIT=ok_fft``
     - Synthesizes one unit as top and prints its area, cells, flip-flops, multipliers, macros and the worst setup paths before placement
   * - ``make place-unit UNIT=ok_fft``
     - Runs one unit through floorplan and placement with the flow's buffering and sizing and prints the worst setup paths after placement
   * - ``make synth-units``, ``make place-units``
     - The same for every unit in turn, smallest first

Both targets work in ``build/syn`` and take ``NUM_CORES`` (2 by default). ``TMPDIR`` is set to ``/tmp``, because Yosys's ABC hangs with a long ``TMPDIR``. The flow's reports are in ``build/syn/reports/ihp-sg13g2/ok_ofdm_rx/base`` and its logs in ``build/syn/logs/ihp-sg13g2/ok_ofdm_rx/base``. ``RTL_FILELIST`` can name another file list, such as that of a copy of ``rtl/`` taken so that a long run is not disturbed by edits to the tree.

``make pnr`` takes the whole design from one config and one SDC. The units add up to 1.58 million standard cells (``make synth-unit``), far above 40,000, so the design is also taken unit by unit from the same config and SDC.

Unit runs
---------

A unit run sets ``DESIGN_NAME`` to one unit module and changes nothing else in ``syn/config.mk`` or ``syn/constraints.sdc``. The slang front end accepts a module with interface ports as top (``--allow-toplevel-iface-ports`` in ``SYNTH_SLANG_ARGS``) and turns every modport member into a port of its own, such as ``cfg.soft_reset``, so no wrapper is needed. Each unit works in its own folder, ``build/syn_units/<unit>``, and the flow's reports and logs are in the usual places below it.

``make synth-unit`` runs the flow's synthesis. It then counts the unit's multipliers and lists its worst setup paths at the slow corner before placement, with the reset ports excluded because their nets have no buffer tree yet. A multiplier is a ``$mul`` cell left after the unit is flattened, constants are folded and widths are reduced (``syn/multipliers.tcl``). A product with a constant operand is counted apart from the others. Last, ``syn/floorplan.py`` sizes a square core for the unit: the standard cells at 45% utilization, plus the SRAM macros with their 20 um halo and 30% more for their placement, with at least 100 um a side and at least 1.05 um of die edge for each port bit. The die is 20 um larger than the core on every side.

``make place-unit`` takes the flow from the floorplan, whose timing repair sizes and swaps cells, through global placement, buffering and sizing (``repair_design``) and detailed placement (``3_place``), and lists the worst setup paths again with parasitics estimated from placement. The path lists are in ``timing_synthesis.txt`` and ``timing_placement.txt`` of the unit's folder, with the slack, the number of cells between the two registers (and how many of them are buffers or inverters), the start point and the end point. A second list holds only the paths from register to register, macros included, because a path through a port of the unit depends on the budget given to the neighbouring unit. ``summary.json`` holds every figure of the run.

The ports of a unit face other units, which the SDC treats like the sample ports. Every input that is not a port of the block gets a maximum input delay of 3.75 ns and every such output a maximum output delay of 3.75 ns, with the same minimum delays as the block's ports. A path from a unit's input to its own output therefore has 4.75 ns. The ports of the block keep their own delays where a unit has them, for example ``m_axis_tready`` in the packer.

Results
-------

The unit figures in this section were measured on the RTL of commit c017dc2, before this round's changes to the detector, the fine timing unit, the channel estimator, the pilot tracker and the register file. The macro table below comes from ``make elab`` on the current RTL, where the two sync matrices have moved to one 256 x 64 RAM each. The mapping follows the tiling rule of the RAM wrappers.

.. list-table:: SRAM macros (``make elab``)
   :header-rows: 1
   :widths: 50 14 36

   * - Macro
     - Count
     - Size (um)
   * - ``RM_IHPSG13_1P_1024x16_c2_bm_bist``
     - 40
     - 236.8 x 336.5
   * - ``RM_IHPSG13_1P_1024x32_c2_bm_bist``
     - 6
     - 416.6 x 336.5
   * - ``RM_IHPSG13_1P_2048x64_c2_bm_bist``
     - 2
     - 784.5 x 626.7
   * - ``RM_IHPSG13_1P_256x64_c2_bm_bist``
     - 6
     - 784.5 x 118.8
   * - ``RM_IHPSG13_1P_512x16_c2_bm_bist``
     - 2
     - 236.8 x 191.3
   * - ``RM_IHPSG13_2P_1024x16_c2_bm_bist``
     - 3
     - 402.6 x 385.4
   * - ``RM_IHPSG13_2P_256x16_c2_bm_bist``
     - 6
     - 420.0 x 137.0
   * - ``RM_IHPSG13_2P_512x16_c2_bm_bist``
     - 3
     - 402.6 x 219.8

The 68 macros cover 6.74 mm2, or 8.61 mm2 with the 20 um placement halo. The two sync matrices are one 256x64 macro per bank, written a 16-bit lane at a time through the bit mask.

Units
~~~~~

Each unit was synthesized alone by ``make synth-unit`` and, where the table says so, placed by ``make place-unit``, one run at a time with ``NUM_CORES=3``. Cells and areas are the flow's synthesis statistics. Flip-flops are the cells of the ``sg13g2_df*`` and ``sg13g2_sdf*`` families. Multipliers are counted as described under Unit runs, and those with a constant operand are added in parentheses. The slack columns give the worst path of any kind and then the worst path from register to register (macros count as registers), both at the slow corner.

.. list-table:: Units (``make synth-unit`` and ``make place-unit``, slow corner)
   :header-rows: 1
   :widths: 14 10 10 10 10 10 8 14 14

   * - Unit
     - Standard cells
     - Cell area (mm2)
     - Area with macros (mm2)
     - Flip-flops
     - Multipliers
     - Macros
     - Setup slack before placement (ns)
     - Setup slack after placement (ns)
   * - ``ok_packer``
     - 1,904
     - 0.05
     - 0.05
     - 612
     - 0
     - 0
     - 5.66 / 10.11
     - 3.63 / 7.73
   * - ``ok_demap``
     - 85,967
     - 0.97
     - 0.97
     - 2,075
     - 18 (+24)
     - 0
     - -3.95 / -3.95
     - 0.81 / 0.81
   * - ``ok_regs``
     - 42,953
     - 0.86
     - 1.43
     - 8,838
     - 0
     - 8
     - 2.30 / 4.63
     - not run
   * - ``ok_frontend``
     - 30,596
     - 0.50
     - 1.34
     - 4,227
     - 4 (+4)
     - 6
     - 1.73 / 4.66
     - not run
   * - ``ok_detect``
     - 46,258
     - 0.64
     - 0.64
     - 4,546
     - 24
     - 0
     - 0.71 / 4.82
     - not run
   * - ``ok_cfo_coarse``
     - 32,202
     - 0.55
     - 0.55
     - 5,077
     - 0
     - 0
     - 5.02 / 7.81
     - not run
   * - ``ok_pilot``
     - 69,649
     - 0.82
     - 0.82
     - 2,520
     - 6
     - 0
     - -3.15 / -1.06
     - -0.55 / 0.96
   * - ``ok_eq``
     - 151,375
     - 1.64
     - 1.64
     - 7,579
     - 27
     - 0
     - -26.58 / -0.24
     - not run
   * - ``ok_framer``
     - 172,225
     - 2.05
     - 2.05
     - 12,634
     - 23
     - 0
     - -26.10 / -26.10
     - not run
   * - ``ok_chest``
     - 488,308
     - 5.35
     - 6.33
     - 22,999
     - 57
     - 2
     - -51.33 / -51.33
     - not run
   * - ``ok_fft``
     - 216,880
     - 2.47
     - 6.41
     - 13,208
     - 40
     - 48
     - -252.48 / -252.48
     - not run
   * - ``ok_timing``
     - 237,035
     - 2.52
     - 2.89
     - 9,629
     - 4
     - 4
     - -583.46 / -583.46
     - not run

The units add up to 18.41 mm2 of standard cells, 25.12 mm2 with the macros of their own synthesis runs. The 24 products with a constant operand in ``ok_demap`` scale by the squared amplitude of one constellation (``sum_term``).

Before placement the slack says little about logic depth. No net has a buffer tree yet and no cell is sized, so a register with a large fanout sets the figure: ``engine_log2n`` in ``ok_fft`` reaches the macro write enables through 9 cells at -252 ns, and ``turn`` in ``ok_timing`` reaches the lag bank through 15 cells at -583 ns. Placement buffers and sizes the netlist, which took ``ok_demap`` from -3.95 ns to +0.81 ns on the same path. The register paths before placement with the most logic cells other than buffers are in ``ok_chest`` (47 on the averaging of the sync-word taps, ``u_sync.row`` to ``u_sync.average``), ``ok_pilot`` (40, ``pilots.slope`` to ``u_loop.measured``) and ``ok_eq`` (35, ``u_unpack.h`` to the first stage of a complex multiplier). The placed ``ok_demap`` path has 33 and meets the clock. After placement the ``ok_pilot`` path is no longer among the unit's 20 worst register paths, which start at +0.96 ns, so the ``ok_chest`` and ``ok_eq`` paths are the ones to watch in the units that have not been placed.

.. list-table:: Worst paths after placement (``make place-unit``, slow corner)
   :header-rows: 1
   :widths: 14 10 30 30 16

   * - Unit
     - Slack (ns)
     - From
     - To
     - Cells (buffers)
   * - ``ok_packer``
     - 3.63
     - ``datapath_rst_n``
     - ``llrs.ready``
     - 4 (3)
   * - ``ok_packer``
     - 7.73
     - ``_2582_/Q``
     - ``m_axis_tdata[45]$_SDFFE_PP0P_/D``
     - 9 (6)
   * - ``ok_demap``
     - 0.81
     - ``weight[1][48]$_DFFE_PP_/Q``
     - ``weighted8[1][107]$_DFFE_PP_/D``
     - 39 (6)
   * - ``ok_pilot``
     - -0.55
     - ``pilots.pilot_value[19]``
     - ``u_neighbour.re_re[31]$_DFF_P_/D``
     - 47 (6)
   * - ``ok_pilot``
     - 0.96
     - ``freq_sum[9]$_SDFFE_PP0P_/Q``
     - ``dividend[38]$_DFFE_PP_/D``
     - 41 (1)

Where a unit has two rows, the first is its worst path of any kind and the second its worst path from register to register. The worst path of ``ok_packer`` runs from one port to another, so it is bounded by the port delays of the SDC rather than by the unit. Among the placed units, the only path that misses 12.5 ns starts at the ``ok_pilot`` input ``pilots.pilot_value`` and ends in the first stage of the complex multiplier ``u_neighbour``, at -0.55 ns. ``ok_eq`` drives ``pilot_value`` from a register, so in the block the 3.75 ns input delay of the unit's SDC is not spent there, but the unit does not meet its own constraint and the path is reported to the pilot tracker's designer.

``ok_regs``, ``ok_frontend``, ``ok_detect``, ``ok_cfo_coarse``, ``ok_eq``, ``ok_framer``, ``ok_chest``, ``ok_fft`` and ``ok_timing`` were synthesized but not placed, because the runs were taken one at a time, every synthesis before the placements, and time ran out. No unit was routed, the fast corner and hold were not analyzed, and ``make synth`` and ``make pnr`` were not run on this RTL. Figures for the whole design from an earlier tree were removed because they predate the sync-word lag bank, the third FFT reorder slot, the pipelined binary16 operators and the block first-path search.

Units after this round
~~~~~~~~~~~~~~~~~~~~~~

Six units were synthesized again by ``make synth-unit`` on the RTL of this manual, after the changes named above. Placement was not run on them, and ``ok_chest``, ``ok_fft``, ``ok_eq``, ``ok_frontend``, ``ok_demap`` and ``ok_packer`` were not synthesized again.

.. list-table:: Units synthesized again (``make synth-unit``, slow corner, before placement)
   :header-rows: 1
   :widths: 16 16 16 14 12 26

   * - Unit
     - Standard cells (before)
     - Cell area in mm2 (before)
     - Flip-flops
     - Multipliers
     - Setup slack, any path / register to register (ns)
   * - ``ok_detect``
     - 36,831 (46,258)
     - 0.55 (0.64)
     - 4,654
     - 20
     - 2.23 / 5.61
   * - ``ok_cfo_coarse``
     - 36,445 (32,202)
     - 0.60 (0.55)
     - 5,282
     - 0
     - 5.53 / 7.90
   * - ``ok_regs``
     - 51,679 (42,953)
     - 0.88 (0.86)
     - 8,934
     - 0
     - 2.41 / 4.63
   * - ``ok_pilot``
     - 128,550 (69,649)
     - 1.42 (0.82)
     - 3,588
     - 11
     - -2.63 / -1.63
   * - ``ok_timing``
     - 244,648 (237,035)
     - 2.53 (2.52)
     - 10,440
     - 12
     - -2.33 / -2.33
   * - ``ok_framer``
     - 189,609 (172,225)
     - 2.21 (2.05)
     - 12,812
     - 23
     - -29.35 / -29.35

The detector shares its multipliers over the four cycles of a sample and is smaller. The pilot tracker nearly doubled with the banded common phase, and its worst path before placement runs from ``pilots.header`` into the band sums through 84 cells, 48 of them buffers. The fine timing unit's cell count did not fall in synthesis, but its worst slack before placement went from -583 ns to -2.3 ns, because the two control nets of about 6,000 loads are gone. The coarse unit grew with the per-term plateau check and the register file with the lane-written sync matrices. The framer was synthesized after the acquisition pass was built. It gained the pass's word reads, lag-N multipliers and running sum, and a history of 128 words of 80 bits in five two-port macros of 256 x 16 (0.29 mm2 of macro area). Its worst path runs through 38 cells from a register into the FFT feeder's count of clean jobs, 3.2 ns worse than the -26.10 ns before the change, whose path is not recorded here. No path of the acquisition pass or the correlator feeder is among the 20 worst, and the fix of the feeder path is still open.

The pilot tracker was rebuilt around the least-squares fit of its chapter after the figures above were taken. Its input is registered at the port, so ``pilots.pilot_value`` no longer feeds a multiplier, and the band sums, the neighbour products and the sequential divider are gone. The unit alone was synthesized to generic gates in Yosys 0.69 (``read_slang`` of ``rtl/common/common.f`` and the files of ``rtl/pilot/pilot.f``, ``synth -top ok_pilot -flatten``, ``stat``, then ``dffunmap`` and ``ltp -noff``), before the change and on the RTL that follows it.

.. list-table:: ``ok_pilot`` in generic gates
   :header-rows: 1
   :widths: 28 18 18 36

   * - RTL
     - Cells
     - Flip-flops
     - Longest path (gates)
   * - Banded sums (start of this round)
     - 50,979
     - 3,548
     - 107, ``u_divide.bits`` to ``gain_product``
   * - Least-squares fit
     - 34,501
     - 3,349
     - 101, ``time_kp_shift`` to ``u_loop.delay``

``make synth-unit UNIT=ok_pilot`` on the same RTL gives 82,082 cells and 0.90 mm2 of standard cells (128,550 and 1.42 mm2 in the table above), 3,423 flip-flops and no multiplier cell, since the multipliers are written as rows of full adders. Its worst slack before placement at the slow corner is +2.68 ns (-2.63 ns before), on a path of 54 cells, 29 of them buffers or inverters, from ``log2n`` into the frequency loop's ``u_loop.integral``, and no path from an input port is among the 20 worst. The unit was not placed on this RTL.

The unit shares one 51 x 27-bit multiplier among the eight products that it forms once per symbol, and the two reciprocals run on their own small units. The longest path after the change lies in the loop filters, which did not change. The multipliers reduce their rows with full adders and add the last two words in a stage of their own, and the wide sums use ``ok_segmented_adder``. Alone, the shared multiplier measures 32 gates in its deepest stage and the reciprocal unit 27.

Placement of six units
~~~~~~~~~~~~~~~~~~~~~~

Six units that had never been placed, or whose RTL had changed, were taken through ``make place-unit`` one at a time with ``NUM_CORES=2``, on the RTL of commit ab2b1ae, before the changes of this manual to the front end, the coarse unit, the pilot tracker, the framer, the fine timing unit and the channel estimator. The hold figures are the worst hold slack at the fast corner with the ideal clock of a placed unit, before clock tree synthesis and hold repair, which the flow's later stages would do.

.. list-table:: Units placed on ab2b1ae (``make place-unit``)
   :header-rows: 1
   :widths: 16 13 13 22 18 18

   * - Unit
     - Standard cells
     - Cell area (mm2)
     - Setup after placement, any path / register to register (ns)
     - Hold, fast corner (ns)
     - Worst setup path
   * - ``ok_regs``
     - 79,365
     - 1.22
     - -1.161 / 3.244
     - -0.090
     - ``penable`` to a PILOT_LIST read register
   * - ``ok_frontend``
     - 31,275
     - 0.50
     - 1.476 / 1.595
     - -0.242
     - a global setting into the DC integrator
   * - ``ok_detect``
     - 36,535
     - 0.55
     - 1.049 / 3.777
     - -0.070
     - ``cfg.active_bank`` to the ``status.detector_deciding`` output
   * - ``ok_cfo_coarse``
     - 36,505
     - 0.60
     - 3.870 / 6.392
     - -0.064
     - ``acq.corr_valid`` into a term register
   * - ``ok_pilot`` (banded sums)
     - 128,550
     - 1.42
     - -0.243 / 0.243
     - -0.069
     - ``pilots.pilot_value`` into a neighbour product
   * - ``ok_eq``
     - 152,406
     - 1.65
     - 1.293 / 1.293
     - -0.072
     - ``u_unpack.h`` into the first stage of a complex multiplier, 36 cells

The register file's path from ``penable`` is gone from the RTL of this manual: the table strobes now come from the registered transfer state, and in the access phase the protocol holds ``psel`` and ``penable`` high. The placed netlist was timed again in OpenSTA with ``psel`` and ``penable`` as false paths, as a stand-in for that change, and its worst paths are then the ``prdata`` outputs at -0.17 to -0.05 ns, through 13 cells of the read multiplexer against the 6.25 ns output delay of the APB bridge. That change was not placed again. The pilot tracker that misses here was replaced by the least-squares fit above, which registers ``pilot_value`` at the port and was not placed. The worst hold paths end at SRAM data inputs or start at input ports, and no clock tree was built. ``ok_fft``, ``ok_timing``, ``ok_framer`` and ``ok_chest`` were not placed in this round.

The equalizer's unpack-to-numerator path meets the clock after placement, so it was not split. The complex multiplier's sum stage and the FFT's twiddle products were reworked on segmented adders with the same latency and results, and the first FFT stage, whose twiddle is one of four values, multiplies by shifts and adds. Generic-gate counts of a Yosys synthesis of each unit alone (``synth -flatten`` with the SRAM models as black boxes) before and after:

.. list-table:: Generic gates (Yosys ``synth -flatten``), before and after
   :header-rows: 1
   :widths: 14 20 14 12 16 24

   * - Unit
     - Cells
     - Flip-flops
     - Multipliers
     - Deepest path (gates)
     - What dominates
   * - ``ok_fft``
     - 75,482 to 70,758
     - 13,183 to 13,050
     - 40 to 32
     - 74 to 63
     - the four general twiddle multipliers and about 6,300 flip-flops of register delay lines, beside 48 macros
   * - ``ok_eq``
     - 68,329 to 69,232
     - 7,570
     - 27
     - 69 to 67
     - 27 multipliers and the 32-entry output buffer in flip-flops
   * - ``ok_demap``
     - 35,747
     - 1,985
     - 18 (+24 by a constant)
     - 66
     - the metric and weight products of a subcarrier and 30 threshold comparators

The complex multiplier's deepest stage after the products fell from 52 to 67 generic gates to at most 25 in the four configurations of its unit test, and the FFT twiddle stages from 57 to 69 to 24 to 27 (29 in the first stage), measured by ``dv/unit/cmul/depth.tcl`` and ``dv/unit/fft/depth.tcl``.

Latency
-------

The requirements allow two symbol periods from a symbol's last sample to its last LLR with no backpressure, which is 8(N + G) cycles at 20 MSps and 512 cycles at N = 64 and G = 0. The table follows data symbol 0 and a later symbol through the chain at N = 64, G = 0, two antennas and 20 MSps, in burst 1 of top.latency/g0, whose window starts three samples into a ring word and whose first path lies 23 samples into the search window. Cycle 0 is the strobe of the last sample of LTS copy 2 for symbol 0, and the strobe of the symbol's own last sample for the later symbol (data symbol 2). The figures were read with a monitor bound to the top-level interfaces (corr, timing, status, job, bins, pilots and stream), which is not part of the committed test, and the totals are the test's own figures (``make test TESTS=top.latency``).

.. list-table:: Latency budget at N = 64, G = 0
   :header-rows: 1
   :widths: 40 12 12 12 24

   * - Stage
     - Plan
     - Symbol 0
     - Symbol 2
     - Measured by
   * - Search result (``timing.lts_valid``)
     - 40
     - -34
     -
     - top.latency/g0 with the monitor
   * - Fine estimate and hand-over (``status.fine_valid``)
     - 80
     - 66
     -
     - top.latency/g0 with the monitor, unit.framer/fine_window (at most 52 cycles after the later of the window's last sample and the search result)
   * - First beat of copy 1, or of the data job
     - 100
     - 89
     - 41
     - top.latency/g0 with the monitor
   * - Last beat of the data job (copy 1, copy 2 and symbol 0 back to back for symbol 0)
     - 496
     - 495
     - 175
     - top.latency/g0 with the monitor
   * - FFT, last sample to first bin
     - 
     - 98
     - 95
     - top.latency/g0 with the monitor, unit.fft/back_to_back_64 (95)
   * - Channel estimator, data job passed through
     -
     - 2
     - 1
     - top.latency/g0 with the monitor
   * - Pilot pass, first pilot at the equalizer to the post
     - 
     - 74
     - 74
     - top.latency/g0 with the monitor, unit.eq_chain (MEASURE pilot_pass_cycles)
   * - Data bins, equalizer, demapper and packer, post to the last stream beat
     -
     - 84
     - 84
     - top.latency/g0 with the monitor
   * - Total to the last stream beat, less the 256 cycles of symbol 0's own samples
     - 498
     - 497
     - 429
     - top.latency/g0 (MEASURE latency_symbol0_max_cycles_g0 499, latency_later_symbols_max_cycles_g0 432)

The three jobs of symbol 0 take 406 cycles for their 384 beats, because a window that starts inside a ring word reads one partial word at the start and one at the end of each antenna, and each partial word costs a whole read slot. A window on a word boundary (burst 0 of the same run) takes 383 cycles. The head read of every job ends on a word boundary, which removed 12 more cycles of such gaps from symbol 0.

Before the acquisition pass the search was read only once its whole window had arrived, copy 1 and copy 2 were read on the coarse word, and symbol 0 took 611 cycles at G = 0 (top.latency/g0), with the search result about 410 cycles after copy 1 was complete. Streaming the search, summing the fine window from the history and reading both copies right after the estimate brought symbol 0 to 523 cycles, and issuing copy 1 straight from the fine anchor with the head read on a word boundary to 499. The later symbols went from 486 to 432.

The first path at the start of the search window, which the run above does not reach, moves the search result to about t = 40 and the estimate to about t = 77 (unit.framer/fine_window measures at most 37 cycles from the result to the estimate when both sums lie in the history), which is 11 cycles later than in the table. The framer chapter (Latency) states the condition on the fall dwell, D and the search margin under which the budget holds.

Every N passes at G = 0 and G = N/4 in top.latency, with symbol 0 at 739, 1,234, 2,219, 4,169 and 8,021 cycles for N = 128 to 2,048 at G = 0, against 1,024, 2,048, 4,096, 8,192 and 16,384.
