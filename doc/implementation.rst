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

``make pnr`` takes the whole design from one config and one SDC. At 1.3 million cells the design is far above 40,000 cells, so it is also taken unit by unit from the same config and SDC.

Unit runs
---------

A unit run sets ``DESIGN_NAME`` to one unit module and changes nothing else in ``syn/config.mk`` or ``syn/constraints.sdc``. The slang front end accepts a module with interface ports as top (``--allow-toplevel-iface-ports`` in ``SYNTH_SLANG_ARGS``) and turns every modport member into a port of its own, such as ``cfg.soft_reset``, so no wrapper is needed. Each unit works in its own folder, ``build/syn_units/<unit>``, and the flow's reports and logs are in the usual places below it.

``make synth-unit`` runs the flow's synthesis. It then counts the unit's multipliers and lists its worst setup paths at the slow corner before placement, with the reset ports excluded because their nets have no buffer tree yet. A multiplier is a ``$mul`` cell left after the unit is flattened, constants are folded and widths are reduced (``syn/multipliers.tcl``). A product with a constant operand is counted apart from the others. Last, ``syn/floorplan.py`` sizes a square core for the unit: the standard cells at 45% utilization, plus the SRAM macros with their 20 um halo and 30% more for their placement, with at least 100 um a side and at least 1.05 um of die edge for each port bit. The die is 20 um larger than the core on every side.

``make place-unit`` takes the flow from the floorplan through global placement, buffering and sizing (``repair_design``) and detailed placement (``3_place``), and lists the worst setup paths again with parasitics estimated from placement. The path lists are in ``timing_synthesis.txt`` and ``timing_placement.txt`` of the unit's folder, with the slack, the number of cells between the two registers (and how many of them are buffers or inverters), the start point and the end point. ``summary.json`` holds every figure of the run.

The ports of a unit face other units, which the SDC treats like the sample ports. Every input that is not a port of the block gets a maximum input delay of 3.75 ns and every such output a maximum output delay of 3.75 ns, with the same minimum delays as the block's ports. A path from a unit's input to its own output therefore has 4.75 ns. The ports of the block keep their own delays where a unit has them, for example ``m_axis_tready`` in the packer.

Results
-------

``make elab`` elaborates the same sources and counts the SRAM macros. The mapping follows the tiling rule of the RAM wrappers.

.. list-table:: SRAM macros (``make elab``)
   :header-rows: 1
   :widths: 50 14 36

   * - Macro
     - Count
     - Size (um)
   * - ``RM_IHPSG13_1P_1024x16_c2_bm_bist``
     - 30
     - 236.8 x 336.5
   * - ``RM_IHPSG13_1P_1024x32_c2_bm_bist``
     - 8
     - 416.6 x 336.5
   * - ``RM_IHPSG13_1P_2048x64_c2_bm_bist``
     - 2
     - 784.5 x 626.7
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

The 54 macros cover 5.66 mm2, or 7.13 mm2 with the 20 um placement halo.

In ``make synth`` the flow's memory check passed, and every array above 4,096 bits was one of the 17 read-only tables. ABC mapped 786,161 generic gates, and synthesis took 98 minutes on one core.

.. list-table:: Synthesis (``make synth``)
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Cells
     - 1,300,781 (1,300,727 standard cells and 54 macros)
   * - Area
     - 19.72 mm2 (14.06 mm2 standard cells, of which 2.94 mm2 sequential, and 5.66 mm2 macros)
   * - Worst setup slack, slow corner
     - -216.0 ns (TNS -2,459,497 ns), from ``u_timing.in_valid`` to ``u_timing.cell_im[3064]``

The worst path has two cells between its registers. Its delay comes from the unbuffered fanout of ``u_timing.in_valid``, which placement will buffer, so the slack says nothing yet about logic depth. The fast corner and the worst ten paths have not been analyzed.

The core in ``syn/config.mk`` (5,760 um square, 33.2 mm2) leaves 26.0 mm2 beside the macros and their halos, so the standard cells fill 54% of it. ``make pnr`` has not been run, so the core size, the macro placement and the power grid above are untried.

The figures above predate the sync-word lag bank, the third FFT reorder slot, the pipelined binary16 operators and the block first-path search, so they do not describe the current RTL. Hierarchical synthesis (``SYNTH_HIERARCHICAL = 1`` with ``SYNTH_MINIMUM_KEEP_SIZE``) was started on an earlier tree to obtain figures per unit. Before the front end's ring ports drove their own ``wr_index``, Yosys reported conflicting drivers on that net and carried on. That run was stopped in technology mapping after about two and a half hours, so no figure per unit exists yet. Each ring port module now drives ``wr_index`` of its own interface.

Latency
-------

The requirements allow two symbol periods from a symbol's last sample to its last LLR with no backpressure, which is 8(N + G) cycles at 20 MSps and 512 cycles at N = 64 and G = 0. The table follows one data symbol through the chain at N = 64, G = 0, two antennas and 20 MSps. The chain figures were read in one run of top.latency/g0 with a monitor bound to the top-level interfaces (job, bins, pilots and stream), which is not part of the committed test, and the unit figures come from the runs named in the last column. Later symbols are given in steady state, once the backlog of symbol 0 has drained.

.. list-table:: Latency budget at N = 64, G = 0
   :header-rows: 1
   :widths: 34 10 12 12 32

   * - Stage
     - Plan
     - Symbol 0
     - Later
     - Measured by
   * - Window complete to the job's first sample (framer)
     -
     - 284
     - 24
     - top.latency/g0 with the monitor
   * - Job input, 2N = 128 samples (framer feeder)
     - 128
     - 150
     - 150
     - top.latency/g0 with the monitor
   * - FFT, last sample to first bin
     - 100
     - 110
     - 95
     - top.latency/g0 with the monitor, unit.fft/back_to_back_64 (95)
   * - Channel estimator, data job passed through
     -
     - 2
     - 1
     - top.latency/g0 with the monitor
   * - Pilot pass, first pilot at the equalizer to the post
     - 60
     - 64
     - 64
     - top.latency/g0 with the monitor, unit.eq_chain (MEASURE pilot_pass_cycles)
   * - Data bins and equalizer, post to the last equalized bin
     - 68
     - 72
     - 72
     - top.latency/g0 with the monitor, unit.eq_chain/full_rate (72)
   * - Demapper and packer, to the last LLR at the packer
     - 15
     - 10
     - 10
     - top.latency/g0 with the monitor
   * - Total to the last stream beat
     - 370
     - 719
     - 416
     - top.latency/g0 (MEASURE latency_symbol0_max_cycles_g0)

The pilot pass is the equalizer's pilot latency of 20 cycles, one cycle per pilot, and the tracker's 41 cycles from the last pilot to the post, given in the pilot tracker chapter. The tracker took 69 cycles before its angles were started as soon as each sum is complete, the slope division left out the steps of its dividend's leading zeros and the second division was left out for a symmetric pilot list. Together with the third reorder slot this took symbol 0 from 745 to 719 cycles and later symbols from 660 to 638 (top.latency/g0). unit.pilot checks the tracker's time exactly, and unit.eq_chain measures it with the equalizer in front (MEASURE last_pilot_to_post_cycles, 84 cycles there, 20 + 64 for its asymmetric pilot lists). The FFT figure is N + E + 8 cycles in steady state. Symbol 0 waits 15 cycles more because the next job is already being fed and the engine then advances only on that job's samples. With two reorder slots a data job also waited up to four cycles for a slot while the framer caught up. The third slot, which real-time input needs in any case (FFT chapter), removes that wait.

Symbol 0 misses the target because its job starts 284 cycles after its window is complete. The LTS search result arrives about 410 cycles after copy 1 is complete, and the framer then reads copy 1, copy 2 and data symbol 0 back to back. Each job takes 176 cycles in the feeder (128 samples, 22 cycles of head-read lag and 26 cycles between jobs), and copy 2 also waits about 50 cycles for the fine estimate. Later symbols at G = 0 take longer than at G = 16 for the same reason. No stage runs below one symbol per symbol period in steady state, but the backlog of symbol 0 drains only at the symbol period less the feeder's 176 cycles per job, 80 cycles per symbol at G = 0 (symbols 1 to 3 start 204, 124 and 44 cycles late) against 144 at G = 16, where it is gone by symbol 1. The feeder's per-job time is therefore the stage that sets the later-symbol latency, and the acquisition sequence sets that of symbol 0. Both sit in the framer and the fine timing unit, and they hold the rest of the 207-cycle miss at symbol 0 and the 126-cycle miss at symbol 1.

The framer's FFT feeder was then rebuilt to request reads behind those in progress, so back-to-back jobs leave no idle cycles (unit.framer back_to_back, and at most 150 cycles from a window's last sample to its last beat in unit.framer latency). With it top.latency/g0 measures 657 cycles for symbol 0 and 540 for later symbols, and top.latency/g16 measures 523 and 437 (``make test``). The stage table above was not measured again after that change.
