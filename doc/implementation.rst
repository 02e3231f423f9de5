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
   * - ``syn/joined.tcl``
     - Times placed units as one design in OpenSTA, their ports joined by name

Flow settings
-------------

Synthesis reads the sources with the slang front end (``SYNTH_HDL_FRONTEND = slang``) and defines ``SYNTHESIS``, so the RAM wrappers instantiate the macros. The flow gives slang every source at once, so ``syn/filelist.sh`` expands the nested ``-F`` lists of ``rtl/ok_ofdm_rx.f`` each time the flow is started, and a file added to a unit list is picked up without a change in ``syn/``. ``SYNTH_ARGS = -noabc`` keeps the coarse synthesis from turning adders into ripple chains.

The flow refuses any array above ``SYNTH_MEMORY_MAX_BITS`` (4,096 bits by default). The sine tables of the framer derotators and the equalizer and the FFT twiddle tables are constant arrays of up to 1,024 x 15 bits, which synthesis maps to gates, so the limit is raised to 16,384 bits. ``make synth`` checks the flow's memory list and fails if any writable array above 4,096 bits is found outside the RAM wrappers.

Every macro of the SRAM library is given to the flow as LEF, GDS and Liberty at the slow, typical and fast corners, so a change in the wrappers' macro choice needs no change in ``syn/``. The slow corner is 1.08 V at 125 °C. The fast corner is 1.32 V, at -40 °C for the standard cells and -55 °C for the macros, which are the temperatures of the PDK's Liberty files. The Liberty files are also listed in ``ADDITIONAL_LIBS``, because the slang front end treats only those cells as black boxes. Timing is analyzed at the slow and the fast corner (``CORNERS = slow fast``). Hold repair works to a margin of 0.2 ns (``HOLD_SLACK_MARGIN``).

The block's core is sized by the rule of the unit runs (Unit runs), from the standard-cell area of the flow's synthesis of the whole design, 18.75 mm2 with its buffers (Whole-design synthesis), and the 85 macros of ``make elab``, which take 10.04 mm2 with their 20 um halo (Results).

.. list-table:: Block floorplan
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Value
   * - Standard cells at 45% utilization, 18.75 / 0.45
     - 41.67 mm2
   * - Macros with halo and 30% room to place them, 10.04 x 1.3
     - 13.05 mm2
   * - Core (``CORE_AREA``), 54.72 mm2 rounded up to a 7,400 um square
     - 54.76 mm2
   * - Die (``DIE_AREA``), with a 20 um edge
     - 7,440 um square

Outside the macros and their halo the core then has 44.72 mm2, so global placement starts at a utilization of 0.42 with the synthesis buffers and 0.28 without them (12.47 mm2), below ``PLACE_DENSITY`` (0.60). The earlier core of 5,760 um (33.18 mm2) left 23.14 mm2 outside the halos, a utilization of 0.81, above the target density, which global placement does not accept.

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
   * - ``make time-joined JOINED="ok_regs ok_detect ok_frontend"``
     - Times placed units as one design in OpenSTA and lists the worst path through each joined port

Both targets work in ``build/syn`` and take ``NUM_CORES`` (2 by default). ``TMPDIR`` is set to ``/tmp``, because Yosys's ABC hangs with a long ``TMPDIR``. The flow's reports are in ``build/syn/reports/ihp-sg13g2/ok_ofdm_rx/base`` and its logs in ``build/syn/logs/ihp-sg13g2/ok_ofdm_rx/base``. ``RTL_FILELIST`` can name another file list, such as that of a copy of ``rtl/`` taken so that a long run is not disturbed by edits to the tree.

``make pnr`` takes the whole design from one config and one SDC. The units add up to 1.58 million standard cells (``make synth-unit``), far above 40,000, so the design is also taken unit by unit from the same config and SDC.

Unit runs
---------

A unit run sets ``DESIGN_NAME`` to one unit module and changes nothing else in ``syn/config.mk`` or ``syn/constraints.sdc``. The slang front end accepts a module with interface ports as top (``--allow-toplevel-iface-ports`` in ``SYNTH_SLANG_ARGS``) and turns every modport member into a port of its own, such as ``cfg.soft_reset``, so no wrapper is needed. Each unit works in its own folder, ``build/syn_units/<unit>``, and the flow's reports and logs are in the usual places below it.

``make synth-unit`` runs the flow's synthesis. It then counts the unit's multipliers and lists its worst setup paths at the slow corner before placement, with the reset ports excluded because their nets have no buffer tree yet. A multiplier is a ``$mul`` cell left after the unit is flattened, constants are folded and widths are reduced (``syn/multipliers.tcl``). A product with a constant operand is counted apart from the others. Last, ``syn/floorplan.py`` sizes a square core for the unit: the standard cells at 45% utilization, plus the SRAM macros with their 20 um halo and 30% more for their placement, with at least 100 um a side and at least 1.05 um of die edge for each port bit. The die is 20 um larger than the core on every side.

``make place-unit`` takes the flow from the floorplan, whose timing repair sizes and swaps cells, through global placement, buffering and sizing (``repair_design``) and detailed placement (``3_place``), and lists the worst setup paths again with parasitics estimated from placement. The path lists are in ``timing_synthesis.txt`` and ``timing_placement.txt`` of the unit's folder, with the slack, the number of cells between the two registers (and how many of them are buffers or inverters), the start point and the end point. A second list holds only the paths from register to register, macros included, and two more the worst path from each input and to each output of the unit, one line per port, because the other side of a port is timed in the neighbouring unit. ``summary.json`` holds every figure of the run.

``make time-joined`` reads the netlists and placement parasitics that ``make place-unit`` leaves in each unit's folder (``placed.v`` and ``placed_slow.spef``), joins every output of one unit to the inputs of the same name in the others, and reads the SDC over the joined design, so the ports that are left keep their block or unit delays. It writes the wrapper to ``build/syn_units/joined.v`` and two lines for each joined port to ``joined.txt``, the worst path through the port at the slow corner and the worst one that starts at a register of the joined units, each with its slack, start and end. A path from a port that is left still carries that port's budget. Ports are joined by name, which matches the block's connections where units take the same interface (``cfg``, ``status``, ``live`` and ``acq`` of the register file, the detector and the front end). The reset of each unit is then the block's ``rst_n``, without the soft reset.

The ports of a unit face other units, and a path from a register in one unit to a register in another must fit in one period. The SDC splits the 12.25 ns left after the setup uncertainty into three shares: 4.0 ns for the unit that launches the path, 4.0 ns for the unit that captures it, and 4.25 ns for a unit that passes it from an input to an output without a register, as a ready formed from the beat it gates does (``job.ready`` of the FFT). Every input and output that is not a port of the block therefore gets a maximum delay of 8.25 ns, and a path from such an input to such an output is limited to 4.25 ns. That limit is written as a maximum delay of 21.0 ns, because OpenSTA still counts both port delays and the uncertainty on a path between two ports. The minimum delays are those of the block's ports. The ports of the block keep their own delays where a unit has them, for example ``m_axis_tready`` in the packer.

.. list-table:: Shares of one period on a path between units (ns)
   :header-rows: 1
   :widths: 50 25 25

   * - Part of the path
     - Share
     - Timed in
   * - Launching register to the output port
     - 4.0
     - the launching unit
   * - Input port to output port of a unit in between
     - 4.25
     - that unit
   * - Input port to the capturing register
     - 4.0
     - the capturing unit
   * - Setup uncertainty
     - 0.25
     -

The shares add up to one period for a path that passes through at most one unit between its ends. A longer chain is checked only where its units are timed together by ``make time-joined``. One is known: the packer passes its ``datapath_rst_n`` input into ``llrs.ready``, and the demapper passes ``llrs.ready`` into ``symbols.ready``.

Results
-------

The unit figures in this section were measured on the RTL of commit c017dc2, before this round's changes to the detector, the fine timing unit, the channel estimator, the pilot tracker and the register file. The macro table below comes from ``make elab`` on the current RTL, where the two sync matrices have moved to one 256 x 64 RAM each and the channel estimator's sync-word taps to one 32 x 384 two-port RAM. The mapping follows the tiling rule of the RAM wrappers.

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
     - 11
     - 420.0 x 137.0
   * - ``RM_IHPSG13_2P_512x16_c2_bm_bist``
     - 3
     - 402.6 x 219.8
   * - ``RM_IHPSG13_2P_64x32_c2``
     - 12
     - 702.8 x 74.9

The 85 macros cover 7.66 mm2, or 10.04 mm2 with the 20 um placement halo. The two sync matrices are one 256x64 macro per bank, written a 16-bit lane at a time through the bit mask.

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

The detector shares its multipliers over the four cycles of a sample and is smaller. The pilot tracker nearly doubled with the banded common phase, and its worst path before placement runs from ``pilots.header`` into the band sums through 84 cells, 48 of them buffers. The fine timing unit's cell count did not fall in synthesis, but its worst slack before placement went from -583 ns to -2.3 ns, because the two control nets of about 6,000 loads are gone. The coarse unit grew with the per-term plateau check and the register file with the lane-written sync matrices. The framer was synthesized after the acquisition pass was built. It gained the pass's word reads, lag-N multipliers and running sum, and a history of 128 words of 80 bits in five two-port macros of 256 x 16 (0.29 mm2 of macro area). Its worst path runs through 38 cells from a register into the FFT feeder's count of clean jobs, 3.2 ns worse than the -26.10 ns before the change, whose path is not recorded here. No path of the acquisition pass or the correlator feeder is among the 20 worst. The feeder path is taken up under Framer area and depth below.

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

Framer area and depth
~~~~~~~~~~~~~~~~~~~~~

The framer alone was synthesized to generic gates in Yosys 0.69 with its hierarchy kept (``read_slang -D SYNTHESIS --keep-hierarchy`` of ``rtl/common/common.f`` and ``rtl/framer/framer.f`` with the SRAM models read as black boxes, ``synth -top ok_framer``, ``stat``). The flow's figure of 189,609 cells comes from a synthesis without ABC, which maps every adder and comparator as written, so the generic count is the one to compare between versions. Before the changes below, the five complex multipliers (two derotator lanes and two lag-N products in the correlator feeder, one derotator lane in the FFT feeder, 24,500 cells together) and the fully pipelined fine-angle CORDIC (11,100 cells for one angle per burst) made up 43% of the unit.

.. list-table:: ``ok_framer`` in generic gates by submodule (cells / flip-flops)
   :header-rows: 1
   :widths: 40 30 30

   * - Submodule
     - Before
     - After
   * - Acquisition half (``u_acq``), with the fine angle
     - 15,034 / 1,954
     - 6,293 / 898
   * - Correlator feeder (``u_corr_feeder``)
     - 29,841 / 2,557
     - 29,869 / 2,557
   * - FFT feeder (``u_fft_feeder``)
     - 19,419 / 4,278
     - 15,305 / 2,759
   * - Plan half (``u_plan``)
     - 11,226 / 1,728
     - 11,363 / 1,760
   * - Sync words (``u_sync``)
     - 6,844 / 2,364
     - 6,844 / 2,364
   * - ``ok_framer``
     - 82,507 / 12,882
     - 69,849 / 10,339

Two parts were far above what their datapath needs. The fine angle now runs the 16 iterations of ``ok_cordic`` on one stage, one a cycle, with the same angle and the same 18 cycles (``ok_framer_angle``, 1,775 cells against 11,127), and ``unit.framer_angle`` checks it against the model of ``ok_cordic`` on 20,012 inputs. The FFT feeder's 44-beat buffer and its derotator no longer carry the 32-bit beat index, which the output counts from the window start queued with each job, so the buffer fell from 3,016 to 1,608 flip-flops. The multipliers remain, since every one of them is busy in every cycle of its engine, and the sine tables (four of about 820 cells) cannot be shared because both engines rotate a sample in every cycle.

The feeder's worst path before placement ran into the count of clean data jobs. Measured in generic gates (``synth -flatten`` of ``ok_framer_fft_feeder``, ``dffunmap``, and ``ltp -noff`` on the input cone of ``clean_jobs``), that cone was 17 gates deep, 16 of them the carry chain of its incrementer, so the -29.35 ns over 38 cells (about 1.1 ns a cell) points to unbuffered fanout before placement, such as that of the output handshake, rather than to depth. The flow's path report was not available to confirm the start point. The count is now taken when a job's last beat leaves, from a flag registered with that beat, and the next value is kept ready in a register, which brings the cone to 10 gates with the same marker counts (``unit.framer``, ``top.overrun``). The fine angle's stage measures 31 gates (``ltp -noff`` on ``ok_framer_angle`` alone), against 26 for a stage of ``ok_cordic``, because a variable shift lies ahead of its adders, so it uses 4-bit segments in place of 8. Flattened (``synth -flatten``, ``dffunmap``, ``ltp -noff``), the unit's longest path after these changes is 158 gates, from ``u_plan.symbol`` through the sync-word correction's step into ``u_plan.window``, with several 32-bit sums in series. ABC maps each of them as a ripple chain, which the flow's synthesis does not, so the figure overstates that path, but it is the one to check first when the framer is placed. The framer was not synthesized again by the flow on this RTL.

The framer was then reworked so that no path between its flip-flops holds a carry chain wider than 8 bits outside its multipliers. Every result comes in the same cycle as before, so neither the reference model nor any latency changed. When a sync word's result is taken, the correction now keeps the word's offset from the correction in force, so the hysteresis test compares that offset with the slip alone, and the moved window is picked from sums formed ahead of the decision. The data symbol whose update is awaited is counted alongside the symbol. Terms that hold for a whole burst or job, such as N, the lead of a sync job and the coarse rotation over N, are registered while they hold, a sum of three terms goes through one carry-save row, and every other wide sum goes through ``ok_segmented_adder``. A position test is the sign of one such sum (``ok_framer_distance``). The low 16 x 16 product of the phase evaluation is formed as four 8 x 8 products. ``dv/unit/framer/depth.tcl`` measures the flattened unit as above, first whole and then with the multipliers cut out as ``dv/unit/cmul/depth.tcl`` does:

.. list-table:: ``ok_framer`` in generic gates, before and after the rework
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Before
     - After
   * - Longest path, whole unit (gates)
     - 157
     - 54
   * - Longest path without the multipliers (gates)
     - 157
     - 45
   * - Cells / flip-flops
     - 67,835 / 10,295
     - 72,190 / 10,544

Before the rework the longest path ran from ``u_plan.symbol`` into ``u_plan.window`` and held no multiplier. It now lies in a product stage of the derotators' ``ok_cmul``, as in the other users of that multiplier, and outside the multipliers it runs from ``u_acq.search_offset`` into ``u_acq.search_start``. The carry-select sums cost 6% more cells. The framer has still not been placed on this RTL.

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

The register file's path from ``penable`` to the table read registers is gone from the RTL of this manual, because the table strobes now come from the registered transfer state. Its placement on that RTL is given under Register file and unit budgets. The pilot tracker that misses here was replaced by the least-squares fit above, which registers ``pilot_value`` at the port and was not placed. The worst hold paths end at SRAM data inputs or start at input ports, and no clock tree was built. ``ok_fft``, ``ok_timing``, ``ok_framer`` and ``ok_chest`` were not placed in this round.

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
   * - ``ok_timing``
     - 82,582 to 80,645
     - 10,485
     - 12 byte products
     - 98 to 97
     - the 256 accumulators of the lag bank and their adders, 69% of the cells

The complex multiplier's deepest stage after the products fell from 52 to 67 generic gates to at most 25 in the four configurations of its unit test, and the FFT twiddle stages after the products from 57 to 69 to 24 to 27 (29 in the first stage), measured by ``dv/unit/cmul/depth.tcl`` and by ``dv/unit/fft/depth.tcl`` with the products cut out. That script now measures the product stages as well (below and in the FFT chapter).

FFT, equalizer and demapper area
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The FFT, the equalizer and the demapper were reworked for area with every result unchanged bit for bit, so the reference model did not change. Each unit was synthesized alone to generic gates in Yosys 0.69 with the SRAM macros as black boxes, and its multipliers were counted as ``syn/multipliers.tcl`` counts them, as ``$mul`` cells after flattening, ``opt -full`` and ``wreduce``:

.. code-block:: text

   yosys -p "read_verilog -lib -DFUNCTIONAL $PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_*x*_c*.v;
             read_slang -D SYNTHESIS --allow-toplevel-iface-ports --ignore-assertions -F rtl/ok_ofdm_rx.f --top ok_fft;
             synth -flatten -top ok_fft; stat; dffunmap; ltp -noff"

A product whose rows are formed from radix-4 digits (``ok_booth_rows``, eight rows for a 16-bit operand instead of sixteen) is written out in the RTL and is not a ``$mul`` cell, so those products are counted in their own column. The first figure of each pair is from the RTL before this work (commit 0f716ff).

.. list-table:: Generic gates before and after (Yosys ``synth -flatten``)
   :header-rows: 1
   :widths: 12 14 12 16 12 10 24

   * - Unit
     - Cells
     - Flip-flops
     - ``$mul`` cells (by a constant)
     - Products on digits
     - Deepest path (gates)
     - What dominates
   * - ``ok_fft``
     - 70,774 to 56,259
     - 13,050 to 13,022
     - 32 to 0
     - 0 to 12
     - 63 to 66
     - The four general twiddle multipliers, which take 29,500 of 64,600 cells after the change and took 46,000 of 78,600 before, in runs that kept the hierarchy, and about 5,800 flip-flops of register delay lines in P2, P1 and P0, beside the 48 macros
   * - ``ok_eq``
     - 69,098 to 49,653
     - 7,570 to 7,657
     - 27 to 6
     - 0 to 18
     - 66 to 67
     - Before, the two numerators (17,500 cells), the output buffer, the rotation (7,500) and the two reciprocals (6,600). After, the 32-entry output buffer in flip-flops is the largest block (8,300 cells, 2,805 of them flip-flops), ahead of the two numerators (10,000), the four products n r (6,300) and the rotation (5,300), in runs that kept the hierarchy
   * - ``ok_demap``
     - 35,652 to 28,399
     - 1,985 to 2,027
     - 18 (+24) to 2 (+24)
     - 0 to 16
     - 66 to 67
     - The eight weight products and the eight metric products of a subcarrier, which take 13,072 and 6,920 of 31,412 cells after the change in a run that kept the hierarchy

The FFT's general multipliers form each complex product from three real products, with the sums of the data parts made while the data waits for its twiddle and the sum of the twiddle parts made in the table stage. The twiddles reach them as radix-4 digits, and an octant reflection inverts the digit signs. In the equalizer, a channel part is kept as its 11-bit mantissa and a shift of 0 to 4, so each numerator product has the six rows of the signed mantissa's radix-4 digits instead of sixteen rows, and the squares are 11 x 11 bits instead of 16 x 16. The rotation, the product n r and the two products of the reciprocal also work on radix-4 digits, and the burst's weight factor is formed on the reciprocal and the multiplier of the bins, as the equalizer chapter states, which removes a reciprocal and a 16 x 16 multiplier. The demapper compares a negative projection in one's complement, so one comparator serves each pair of boundaries +-4 b A^2 (seven comparators and a test for zero per axis instead of fifteen comparators), and forms D u and the weighted metric on radix-4 digits of D and of the weight, which are encoded once per subcarrier in the stage before. A table of the multiples 2 i A^2 in place of the constant products S A^2 was tried and left out, because it came out 1,325 cells larger.

The deepest path of the FFT now lies in a product stage, the data sum times the high twiddle digits in P1 (``minus_high``), three gates deeper than its worst path before. In the equalizer it is the product n r, which now includes the encoding of the reciprocal's digits, one gate deeper. The demapper's deepest path is still the subtraction u = p - S A^2, which did not change. None of the three units has been placed on this RTL.

Channel estimator area
~~~~~~~~~~~~~~~~~~~~~~

The channel estimator was synthesized alone to generic gates in Yosys 0.69 with its hierarchy kept, before the changes below (commit b31d1e7) and on the RTL of this manual: ``read_verilog -lib`` of the SRAM models, ``read_slang -D SYNTHESIS --allow-toplevel-iface-ports --ignore-assertions`` of ``rtl/common/common.f`` and ``rtl/chest/chest.f`` with ``--keep-hierarchy``, ``synth -top ok_chest`` and ``stat``, then ``flatten``, ``stat``, ``dffunmap`` and ``ltp -noff``. Each row counts a submodule with everything below it. Multipliers are the ``$mul`` cells left after ``proc``, ``flatten``, ``opt -full`` and ``wreduce``, as in ``syn/multipliers.tcl``.

.. list-table:: ``ok_chest`` in generic gates by submodule
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Submodule
     - Cells before
     - Cells after
     - Flip-flops before
     - Flip-flops after
   * - ``u_sync`` (sync-word taps, word phase, product and decisions)
     - 132,680
     - 186,826
     - 16,246
     - 22,709
   * - ``u_smooth``
     - 91,301
     - 61,805
     - 5,240
     - 3,834
   * - ``u_stats``
     - 26,959
     - 19,167
     - 1,596
     - 1,596
   * - ``u_combine``
     - 8,785
     - 3,147
     - 2,276
     - 936
   * - ``u_refresh``
     - 7,458
     - 1,038
     - 2,080
     - 600
   * - ``u_convert`` (shared binary16 converters)
     -
     - 6,520
     -
     - 1,500
   * - forwarding buffer, job control and store ports
     - 1,096
     - 1,395
     - 606
     - 607
   * - ``ok_chest``
     - 268,279
     - 279,898
     - 28,044
     - 31,782

``u_sync`` gained the word phase of the sync-word refresh in this round (``ok_chest_sync_phase``: the reference sums, the CORDIC, a 32 x 128-bit RAM of the rows and the rotation of each row), which took it to 201,905 cells and 22,458 flip-flops. Its tap strength and change size are now taken from the row just averaged, and the sent level of each change from the register loaded with the change, so two of the seven 32:1 read ports of the tap arrays are gone (201,905 to 186,826 cells).

Everything else in the unit went from 135,599 to 93,072 cells and from 11,798 to 9,073 flip-flops, with results bit for bit as before and no latency changed. The smoothing rotations form three products instead of four, and their phasors and the smoothing weights are recoded into radix-4 digits for ``ok_booth_rows``. The eight squares of the noise and power sums are squarers built from adders, with half the partial products. The sums S and D are 26 bits wide instead of 28 and the turned sums 27 (channel estimator chapter, Structure). A cleared SMOOTH_EN passes the centre tap through the filter with a weight of 128 on twice its value, so the bypass delay line of 336 flip-flops is gone. The binary16 conversions of copy 1, of the smoothing and of the refresh are one shared set of four, and the copy-store and refresh reads share four conversions from binary16.

``make gates-unit UNIT=ok_chest``, which synthesizes the flattened unit, gives 277,298 cells, 30,798 flip-flops and 32 multipliers on the same RTL. The unit had 57 ``$mul`` cells before and has 32 after. The 28 products of the smoothing are rows of ``ok_booth_rows`` and the 8 squares are adders, so they are no longer counted, and 14 of the 32 belong to the word phase (six 16 x 16 and eight 32 x 16). The deepest path of the unit lies in ``u_sync``, from ``sent`` through the change size into ``row_size`` (132 generic gates, 135 before).

The sync-word path now dominates the unit, with 67% of its cells and 71% of its flip-flops, most of them in the averaged taps A and the sent levels P (32 x 128 bits each, with five read ports left), the tap strengths and sizes that the decisions compare in parallel, and the word phase. The smoothing's rotations and filter products hold most of the rest, with one datapath per antenna, because copy 2 taken at half rate would miss the latency target at N = 64 and G = 0 (channel estimator chapter, Structure).

The rows of h, A and P were then moved into one 32 x 384-bit ``ok_ram_2p`` with one word a tap, which the wrapper maps to twelve ``RM_IHPSG13_2P_64x32_c2`` macros. The word phase turns each row with three products as the smoothing does, and the changes are read from the RAM ahead of ``cir`` into a buffer of four. Results are bit for bit as before, with the same timing at the ports. ``make gates-unit UNIT=ok_chest`` went from 278,213 cells, 30,923 flip-flops, 32 multipliers and 2 macros (the RTL whose sync path takes the next word during the word phase) to 198,954 cells, 19,414 flip-flops, 24 multipliers and 14 macros. The submodule table above was not measured again.

The ``ok_timing`` row was measured by ``make gates-unit UNIT=ok_timing``, which counts the 12 byte products of the four squares as gates and no multiplier cell, and its deepest path by ``ltp -noff`` after ``synth -flatten``. The lag bank holds 57,578 of the 82,278 generic cells when the hierarchy is kept (``read_slang --best-effort-hierarchy``), the first-path search 14,250 with its RAM wrapper and the rest of the unit 10,450. The cell adders were rewritten as ripple chains of gates, with the same results in the same cycles. The bank before and after was proven equivalent by ``equiv_make`` and ``equiv_simple`` in Yosys. In the generic count abc already builds ripple adders, so the unit fell by 2.3% there. The flow instead builds a Kogge-Stone tree for every ``+``. Mapped as the flow maps it (``synth -noabc`` with the flow's Kogge-Stone map, ``dfflibmap``, abc with the flow's speed script and the SG13G2 slow library, ``stat -liberty``), the bank alone went from 187,694 to 179,322 cells and from 1.91 to 1.84 mm2, about half of them buffers. The deepest generic path runs from ``mean_addend`` into the 48-bit quality product, which the flow also builds as a Kogge-Stone tree.

The 256 accumulators and their adders are what the bank needs at the rate at which the framer sends beats (fine timing chapter, Implementation), so the unit was not restructured. Fewer adders would need the framer to send the sync words and the search at the sample rate, and the formula for the slot J and the latency budget would change with them.

Placement and generic gates of this round
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The flow's synthesis netlists carry many buffers that placement removes and then rebuilds as the buffer trees it needs. ``syn/summary.py`` now reports the buffers of the synthesis netlist and the standard cells and their area after placement. About half of the cells that ``make synth-unit`` gives for ``ok_pilot`` and ``ok_fft`` are such buffers, so the cell counts of the tables above overstate every unit.

Unit runs now remove those buffers at the floorplan (``REMOVE_ABC_BUFFERS = 1`` in ``syn/config.mk``) instead of running the floorplan's timing repair. Before placement no net has a buffer tree, so that repair works on misses of hundreds of nanoseconds that placement removes anyway. On ``ok_fft`` it took the worst slack from -328.4 ns to -323.7 ns in 684 moves over 29 minutes and was stopped. ``make place-unit`` therefore runs no timing repair, and the setup figures below are those of global placement, ``repair_design`` and detailed placement, before the repair that the flow runs after clock tree synthesis. ``ok_pilot`` was placed just before this change, with the floorplan repair.

.. list-table:: Units placed on 0f716ff, the RTL at the start of this round (``make place-unit``, ``NUM_CORES=2``)
   :header-rows: 1
   :widths: 12 16 12 10 10 16 10 24

   * - Unit
     - Cells after synthesis (buffers)
     - Cells after placement
     - Cell area after placement (mm2)
     - Flip-flops
     - Setup, any path / register to register (ns)
     - Hold, fast corner (ns)
     - Worst setup path
   * - ``ok_pilot``
     - 82,082 (42,629)
     - 44,797
     - 0.58
     - 3,423
     - 2.612 / 2.612
     - -0.064
     - ``log2n`` into the frequency loop's ``u_loop.integral``, 31 cells
   * - ``ok_fft``
     - 204,105 (102,387)
     - 121,895
     - 1.74
     - 13,066
     - -1.828 / 1.198
     - -0.161
     - input ``job.header`` through the size compare, ``job.ready`` and the engine's advance into the delay line of ``u_pair2``, 43 cells
   * - ``ok_regs``
     - 49,887 (15,252)
     - 51,629
     - 0.87
     - 8,950
     - -0.531 / 2.562
     - -0.083
     - a transfer register through the read multiplexer to ``prdata``, 16 cells, against the 6.25 ns output delay

Two units miss 12.5 ns through a port under the unit SDC, and every register-to-register path of the three meets it. ``ok_fft`` accepted a job beat in the cycle in which the beat's size is compared with the engine's, and the accept enables every stage of the engine, so the compare, the handshake and the fanout do not fit after the 3.75 ns input delay. In the block the header comes from a register of the framer's FFT feeder. ``ok_regs`` drove ``prdata`` from the read multiplexer in the access phase, which misses by 0.53 ns here and by 0.17 ns in the placement of the previous round with the floorplan repair. The flow's repair after clock tree synthesis was not run on either path. The FFT has since taken its job beats through an input register, so the engine's advance and the reorder's inputs no longer depend on the beat presented (FFT chapter, Input register). That cut the cone from the job inputs from 55 to 11 generic gates (``dv/unit/fft/depth.tcl``), at the cost of one cycle of latency. ``ok_regs`` now drives ``prdata``, ``pready`` and ``pslverr`` from flip-flops, at the cost of one more wait state on register reads and on table reads (register file chapter, Logic depth), and was placed again on that RTL (Register file and unit budgets). The FFT has not been placed on that RTL. The hold figures are taken with the ideal clock before clock tree synthesis and hold repair. ``ok_framer`` and ``ok_timing`` were started on the same RTL after these runs, and ``ok_chest`` was not placed.

``make gates-unit`` synthesizes one unit alone to generic gates in Yosys, with the SRAM models as black boxes, and counts its cells, flip-flops and ``$mul`` cells (products by a constant included) after flattening, ``opt -full`` and ``wreduce``. It runs in minutes and holds no flow buffers, so it is the figure to compare between versions. ``make gates-units`` runs it on every unit. The table gives every unit at the start of this round (commit 0f716ff) and on the RTL of this manual. The multipliers of the first column come from the same select on 0f716ff. A product written as rows of ``ok_booth_rows`` or as a squarer of adders is no ``$mul`` cell.

.. list-table:: Generic gates by unit (``make gates-unit``), start of this round and this manual
   :header-rows: 1
   :widths: 16 18 18 18 30

   * - Unit
     - Cells
     - Flip-flops
     - ``$mul`` cells
     - What dominates the unit
   * - ``ok_chest``
     - 262,177 / 199,640
     - 26,080 / 19,414
     - 58 / 24
     - The smoothing and the sync-word path (its tap buffer, parallel tap decisions and word phase), with the sync-word rows, averages and sent levels in macros
   * - ``ok_timing``
     - 82,582 / 80,645
     - 10,485 / 10,485
     - 12 / 12
     - The 256 cells of the sync-word lag bank, which the framer's beat rate needs one adder each
   * - ``ok_framer``
     - 78,768 / 72,167
     - 12,755 / 10,544
     - 23 / 26
     - Five complex multipliers, each busy in every cycle of its engine
   * - ``ok_fft``
     - 70,780 / 56,681
     - 13,050 / 13,097
     - 32 / 0
     - The four general twiddle multipliers and the register delay lines beside the 48 macros
   * - ``ok_eq``
     - 69,232 / 48,797
     - 7,570 / 7,657
     - 27 / 6
     - The 32-entry output buffer and the two numerators
   * - ``ok_demap``
     - 35,747 / 27,899
     - 1,985 / 2,027
     - 42 / 26
     - The weight and metric products
   * - ``ok_pilot``
     - 34,400 / 34,400
     - 3,349 / 3,349
     - 0 / 0
     - The loop filters and the shared 51 x 27-bit multiplier
   * - ``ok_regs``
     - 33,953 / 33,993
     - 8,951 / 8,987
     - 0 / 0
     - The two banks of settings and the read multiplexer
   * - ``ok_cfo_coarse``
     - 25,022 / 25,022
     - 5,389 / 5,389
     - 0 / 0
     - The binary16 sum and the CORDIC
   * - ``ok_detect``
     - 23,659 / 24,222
     - 4,639 / 4,706
     - 20 / 20
     - The shared metric multipliers and the sums
   * - ``ok_frontend``
     - 16,413 / 16,413
     - 4,226 / 4,226
     - 8 / 8
     - The AGC, DC and power loops of two antennas
   * - ``ok_packer``
     - 1,097 / 1,097
     - 589 / 589
     - 0 / 0
     - The output staging
   * - Total
     - 733,830 / 620,976
     - 99,068 / 90,470
     - 222 / 122
     -

The design fell by 15.4% in generic gates. The FFT, the equalizer and the demapper fell by 20 to 30%, the framer by 8% after its rework for logic depth (Framer area and depth), and the channel estimator outside its sync-word path by 31%, while the word phase added about 64,000 cells to that path, and moving the sync-word taps into macros then took 79,259 cells out of the unit. The three placed units hold 1.3 to 1.7 cells after placement for each generic cell, which puts the whole design at an estimated 0.80 to 1.05 million cells, above the aim of 800,000 cells and 10 mm2 of standard cells. That estimate is not a flow figure.

The FFT's twiddle tables are a small part of ``ok_fft``. The script of ``make gates-unit UNIT=ok_fft`` gives 56,697 cells with the tables and 55,138 when ``ok_fft_twiddle_rom`` is read as a black box, so the tables cost 1,559 generic cells (2.7%). The full table of P4 (257 entries of two 16-bit values) synthesizes alone to 1,204 cells. The tables of P3 to P1 take the other 355, as their addresses reach only every 4th, 16th or 64th entry. The table of P0 is removed, because its multiplier uses only the octant. The tables were therefore left in gates. These figures are on the RTL with the FFT's input register, which the table above includes.

Register file and unit budgets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ok_regs``, ``ok_detect`` and ``ok_frontend`` were placed on commit 788a7a0 by ``make place-unit`` with ``NUM_CORES=2``, under the unit budgets of Unit runs, with no timing exception beyond those of the SDC. The figures are at the slow corner after detailed placement, before clock tree synthesis and the flow's timing repair.

.. list-table:: Units placed on 788a7a0 (``make place-unit``, slow corner)
   :header-rows: 1
   :widths: 22 26 26 26

   * - Figure
     - ``ok_regs``
     - ``ok_detect``
     - ``ok_frontend``
   * - Cells after placement
     - 54,497
     - 34,065
     - 31,544
   * - Cell area after placement (mm2)
     - 0.90
     - 0.52
     - 0.49
   * - Register to register (ns)
     - +2.941, into the ``prdata`` register, 16 cells
     - +4.219, in a product of the metric sums, 27 cells
     - +1.040, in the ring's lag-one shift, 32 cells
   * - Worst path from a unit input (ns)
     - -0.808, ``cfg.list_rd_addr`` into the PILOT_LIST read register, 18 cells
     - -1.749, ``cfg.active_bank`` into ``u_sums.operand_b``, 27 cells
     - -2.360, ``corr_ring.req_start`` into the correlator port's ``last_word``, 30 cells
   * - Worst path to a unit output (ns)
     - +1.579, ``cfg.list_rd_data``
     - -0.144, ``cfg.active_bank`` to ``status.detector_deciding``, 18 cells against the 4.25 ns limit
     - +2.541, ``corr_ring.req_ready``
   * - Worst path from ``psel`` / ``penable`` (ns)
     - -0.117 / -0.157, into a bank register through ``done``, 14 cells
     -
     -
   * - ``prdata`` output (ns)
     - +5.007, from its register
     -
     -
   * - Hold, fast corner, ideal clock (ns)
     - -0.066, ``prdata`` register to ``prdata``
     - -0.068, ``acq.detect`` register to ``acq.detect``
     - -0.242, a ring register into a ring macro's data input

On the placed commit the register file missed 12.5 ns on two groups of paths. ``psel`` and ``penable`` arrive 6.25 ns into the cycle from the APB bridge and reached ``done`` (then ``in_transfer && psel && penable && pready``), which enables every register, bank, commit, counter-clear and interrupt-clear write. In the placed netlist ``psel`` reaches 2,005 timing endpoints and ``penable`` 1,979, and 15 and 16 of them miss. In the access phase the protocol holds both high, so ``done`` is now formed from ``in_transfer`` and ``pready`` alone, and the unit has not been placed again on that RTL. A copy of ``rtl/`` with the same change was placed the same way (``RTL_FILELIST``), and there ``psel`` and ``penable`` meet by 3.753 and 4.307 ns, while the ``cfg.list_rd_addr`` miss of that placement grew to 1.616 ns and its register-to-register slack fell to +1.076 ns, from ``word_q`` into a bank register. The second group starts at ``cfg.list_rd_addr``, which the FFT's reorder drives from its ``read_index`` register. Against the 4.0 ns share of Unit runs the PILOT_LIST read misses by 0.81 ns, but the FFT spends only its clock-to-output time and route on this path, which the joined timing below would show once ``ok_fft`` is placed.

Seven ports of the detector miss their budget: ``cfg.active_bank``, ``cfg.mode``, ``live.valid``, ``live.index``, ``acq.rearm`` and ``acq.rearm_index`` at its inputs, and ``status.detector_deciding``, which ``cfg.active_bank`` reaches through 18 cells. The front end misses at ``cfg.active_bank``, ``cfg.global_cfg``, ``cfg.mode`` and at ``req_start`` and ``req_count`` of both ring ports, where the start and count of a request are added in the cycle in which it arrives. ``make time-joined JOINED="ok_regs ok_detect ok_frontend"`` times the three placed units together, so the ``cfg``, ``status``, ``live`` and ``acq`` paths among them are timed whole. Each row gives the worst path through a joined port that starts at a register of one of the units. The 10 joined ports not listed meet by 9.0 ns or more.

.. list-table:: Register file, detector and front end timed together (``make time-joined``, slow corner)
   :header-rows: 1
   :widths: 28 12 60

   * - Joined port
     - Slack (ns)
     - Path
   * - ``status.detector_deciding``, ``cfg.active_bank``
     - +3.935
     - ``u_state.active_bank`` of the register file through the detector into the register file's ``u_state.state``
   * - ``cfg.global_cfg``
     - +5.131
     - ``dc_cfg`` of the register file into the front end's DC integrator
   * - ``live.valid``
     - +5.633
     - the front end's ``power_valid`` into the detector's ``u_sums.operand_a``
   * - ``cfg.mode``
     - +5.946
     - a bank register into the detector's ``u_sums.operand_b``
   * - ``cfg.active_valid``
     - +6.114
     - ``u_state.active_valid`` through the detector into ``u_state.state``
   * - ``cfg.bank_activate``
     - +6.610
     - ``u_state.bank_activate`` through the detector into ``u_state.state``
   * - ``live.index``
     - +6.940
     - the front end's ``live.index`` register into the detector's ``state``
   * - ``status.detector_busy``
     - +8.464
     - the detector's ``state`` into ``u_state.state``
   * - ``status.clip``
     - +8.525
     - the AGC's ``clip_event`` into a status counter
   * - ``status.burst_open``
     - +8.689
     - the detector's ``acq.detect`` register into ``u_state.state``

So every path among the three units meets 12.5 ns, the handshake from ``cfg.active_bank`` through ``status.detector_deciding`` by 3.9 ns, although the detector alone misses its budget on it. The misses that remain are on ports driven by the framer, which was not placed. Through ``status.detector_deciding`` the worst path of any start comes from ``acq.rearm`` at -1.235 ns, because that port keeps the framer's budget. The ring ports' ``req_start`` and ``req_count`` (-2.360 ns at ``corr_ring``) and the framer's side of ``corr_ring.req_valid`` wait in the same way on a placed framer. The front end drives ``wr_index`` from a register (+2.72 ns against its 4.0 ns share).

Placement of the fine timing unit, channel estimator and framer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The three units that had never been placed were taken through ``make place-unit`` with ``NUM_CORES=2``, one at a time. The fine timing unit and the channel estimator ran on 13608d5. The framer ran on b356d40, which holds the sync jobs inside a decided acquisition pass. The later split of the correlator feeder and the plan half into submodules changes no logic. The figures are those of global placement before timing repair, at the slow corner, with hold at the fast corner on an ideal clock.

.. list-table:: Units placed in this round (``make place-unit``, ``NUM_CORES=2``)
   :header-rows: 1
   :widths: 12 16 12 12 10 18 20

   * - Unit
     - Cells after synthesis (buffers)
     - Cells after placement
     - Cell area after placement (mm2)
     - Macros
     - Setup, any path / register to register (ns)
     - Worst setup path
   * - ``ok_timing``
     - 255,338 (133,661)
     - 149,720
     - 1.87
     - 4 of 256x64
     - -0.449 / +1.553
     - ``corr.header`` into the latched ``lts_ref``, 10 cells
   * - ``ok_chest``
     - 473,063 (245,275)
     - 272,581
     - 3.53
     - 2 of 2048x64, 12 of 64x32
     - -3.687 / -0.561
     - ``cfg.lts_rd_data`` into the copy combiner, 43 cells. Register to register, the latched settings through the smoother's coefficient product into ``term_re``, 51 cells
   * - ``ok_framer``
     - 189,117 (101,091)
     - 115,821
     - 1.70
     - 5 of 256x16
     - -4.190 / +2.307
     - ``corr_ring.rsp_index`` through the selection of the held word into the lag-N product, 36 cells

The framer and the fine timing unit meet 12.5 ns between their own registers, and their misses lie on ports, where the unit budgets give each side a share of the period. The framer's lag product takes the held word chosen by the low bits of the response index in the cycle of the response, and a register on the response would move that choice out of the port path. The channel estimator misses by 0.561 ns between its own registers, in a product that would need a second pipeline stage. The outputs miss too: ``rst_n`` to ``cir.ready`` in the framer by 1.201 ns and ``rst_n`` to ``sync_taps.ready`` in the channel estimator by 2.144 ns, both ready signals formed through reset logic. Hold misses by 0.105 ns (framer), 0.250 ns (channel estimator) and 0.295 ns (fine timing) into macro data inputs before any clock tree. None of these is changed in the RTL yet, and the README lists them.

Whole-design synthesis
~~~~~~~~~~~~~~~~~~~~~~

``make synth`` was run once on the whole design, on commit f5801ca with ``NUM_CORES=2`` beside test runs. That RTL predates the FFT's input register, the register file's output registers, the framer's rework for logic depth, and the channel estimator's tap hand-over and sync-word macros described in this manual. The run finished in 5,402 s (90 minutes), of which the flow's post-synthesis report took 21 minutes.

.. list-table:: Whole design after the flow's synthesis (``make synth``, commit f5801ca)
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Cells
     - 1,610,688, of which 1,610,615 are standard cells and 845,310 are buffers
   * - Standard-cell area
     - 18.75 mm2, of which the buffers take 6.28 mm2 and the 101,672 flip-flops 4.98 mm2
   * - Area with the SRAM macros
     - 25.78 mm2
   * - Macros
     - 73: 40 of 1024x16, 6 of 1024x32, 2 of 2048x64, 6 of 256x64 and 2 of 512x16 single-port, 3 of 1024x16, 11 of 256x16 and 3 of 512x16 two-port
   * - Worst setup slack
     - -261.95 ns, from ``rst_n`` into an FFT delay-line macro

Without its buffers the netlist holds 765,305 cells in 12.47 mm2. Placement removes the synthesis buffers and builds the trees it needs, and the three placed units kept 1.3 to 1.7 placed cells for each generic cell, so that netlist was expected above the aim of 800,000 cells and 10 mm2 of standard cells. The worst slack lies on the reset net, which has no buffer tree before placement (Constraints), and no register-to-register figure was taken from this run. ``make pnr`` was not run, because at the placement rate of the unit runs, about 30,000 cells an hour, it would not finish within a session. The floorplan of Flow settings was sized from these figures and has not been taken through global placement.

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
     - top.latency/g0 with the monitor, unit.fft/back_to_back_64 (95, and 96 with the FFT's input register)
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
