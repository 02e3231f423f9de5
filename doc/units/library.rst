Library
=======

The library in ``rtl/common`` holds the building blocks that every unit shares: the RAM wrappers ``ok_ram_sp`` and ``ok_ram_2p``, the complex multiplier ``ok_cmul``, the vectoring CORDIC ``ok_cordic`` with its stages ``ok_cordic_prerotate`` and ``ok_cordic_iteration`` and the ``ok_segmented_adder``, the multiplier on radix-4 digits ``ok_booth_rows``, the sine and cosine table ``ok_sincos``, the pipelined binary16 operators ``ok_fp16_add_pipe``, ``ok_fp16_mul_pipe``, ``ok_fp16_from_fixed_pipe``, ``ok_fp16_to_fixed_pipe`` and ``ok_fp16_compare_pipe`` with their shared rounding stages ``ok_fp16_round_pipe`` and their package ``ok_fp16_pkg``, and the FIFO ``ok_fifo``. ``rtl/common/common.f`` lists them after the package and the interfaces. Their checkers and bind files are listed in ``rtl/common/common_checkers.f``.

Every clocked module samples on the rising edge of ``clk``. A latency of n cycles means that inputs sampled at one edge (with the enable high, where there is one) appear on the outputs after the n-th such edge, counting the sampling edge as the first.

RAM wrappers
------------

``ok_ram_sp`` is a one-port RAM and ``ok_ram_2p`` has one write port and one read port. Both have a read latency of exactly 2 cycles: the array or macro read, then an output register. Neither has a reset, and the contents are undefined until written.

.. list-table:: ``ok_ram_sp`` ports
   :header-rows: 1
   :widths: 18 12 70

   * - Port
     - Width
     - Use
   * - clk
     - 1
     - Clock
   * - en
     - 1
     - Access in this cycle
   * - we
     - 1
     - With ``en``, write ``wdata`` to ``addr``; without ``we``, read ``addr``
   * - lane_we
     - LANES
     - With ``en`` and ``we``, write lane l (bits [(l + 1)W - 1 : lW], W = WIDTH / LANES) only where bit l is set. Left unconnected it is all ones.
   * - addr
     - $clog2(DEPTH)
     - Word address, below DEPTH
   * - wdata
     - WIDTH
     - Write data
   * - rdata
     - WIDTH
     - Read data

.. list-table:: ``ok_ram_2p`` ports
   :header-rows: 1
   :widths: 18 12 70

   * - Port
     - Width
     - Use
   * - clk
     - 1
     - Clock
   * - wr_en, wr_addr, wr_data
     - 1, $clog2(DEPTH), WIDTH
     - Write ``wr_data`` to ``wr_addr``
   * - rd_en, rd_addr
     - 1, $clog2(DEPTH)
     - Read ``rd_addr``
   * - rd_data
     - WIDTH
     - Read data

The parameter LANES (1 by default) of ``ok_ram_sp`` sets the number of write lanes and must divide WIDTH. A write leaves the lanes whose ``lane_we`` bit is low unchanged. A read made in cycle t (``en`` high and ``we`` low, or ``rd_en`` high) puts the word on ``rdata`` or ``rd_data`` from cycle t + 2. The value is held until the data of the next read replaces it, so cycles without a read, and writes, leave the output alone. A write in cycle t is seen by any read from cycle t + 1 on. In ``ok_ram_2p`` a read of the address that is written in the same cycle returns undefined data and must never be made. DEPTH must be 2 or more and need not be a power of two.

Implementation
~~~~~~~~~~~~~~

Simulation always uses a behavioral array. In synthesis (``SYNTHESIS`` defined) an array of at most 4,096 bits (DEPTH x WIDTH) stays a register array, and a larger one is built from IHP SG13G2 SRAM macros. Either way the output register is the same, so the latency does not change.

A macro array uses one macro size, tiled in rows (depth) and columns (width). For each macro size of the right port type the wrapper counts ceil(DEPTH / macro depth) x ceil(WIDTH / macro width) macros and multiplies by the macro area. The size with the smallest total area is used, and the first in table order wins a tie. With LANES above 1 the 8192x32 macro is left out, because it has no bit mask. The upper address bits select the row. Each macro gets ``MEN`` only when its row is addressed, and a registered copy of the row of the last read selects the output word. Spare columns above WIDTH are never written or read.

Every macro pin not listed here is tied off: ``A_DLY`` and ``B_DLY`` are 1 as the datasheets require, the bit masks of two-port macros are all ones, and every BIST pin is 0. A one-port macro's bit mask ``A_BM`` carries ``lane_we``, each bit repeated over its lane, and is zero in spare columns. One-port macros get ``A_MEN`` = enable, ``A_WEN`` = write and ``A_REN`` = enable and not write. A two-port macro writes through port A (``A_MEN`` = ``A_WEN`` = row write, ``A_REN`` = 0) and reads through port B (``B_MEN`` = ``B_REN`` = row read, ``B_WEN`` = 0).

.. list-table:: Macros and the areas used by the tiling rule
   :header-rows: 1
   :widths: 14 50 36

   * - Type
     - Size (words x bits)
     - Area (units of 100 um2)
   * - one port
     - 64x64, 256x8, 256x16, 256x32, 256x48, 256x64, 512x8, 512x16, 512x32, 512x64, 1024x8, 1024x16, 1024x32, 1024x64, 2048x64, 4096x8, 4096x16, 8192x32
     - 505, 175, 281, 495, 708, 932, 261, 453, 797, 1501, 494, 797, 1402, 2639, 4916, 1464, 2576, 9399
   * - two port
     - 64x32, 256x8, 256x16, 256x32, 512x8, 512x16, 512x32, 1024x16, 1024x32
     - 526, 381, 575, 963, 574, 885, 1507, 1552, 2642

.. list-table:: Mapping of the arrays in the design
   :header-rows: 1
   :widths: 30 12 18 40

   * - Array
     - Wrapper
     - DEPTH x WIDTH
     - Implementation
   * - ring buffer, per antenna
     - sp
     - 1024 x 96
     - 3 macros of 1024x32 (1 row, 3 columns)
   * - channel store
     - sp
     - 2048 x 64
     - 1 macro of 2048x64
   * - LTS values, per bank
     - sp
     - 2048 x 4
     - 2 macros of 1024x8 (2 rows)
   * - data list, per bank
     - sp
     - 2048 x 11
     - 2 macros of 1024x16 (2 rows)
   * - sync inverse matrix, per bank
     - sp, 4 lanes
     - 256 x 64
     - 1 macro of 256x64
   * - pilot list, per bank
     - sp
     - 256 x 12
     - registers (3,072 bits)
   * - reorder bank
     - 2p
     - 2048 x 36
     - 6 macros of 1024x16 (2 rows, 3 columns)
   * - LTS search magnitudes
     - 2p
     - 2048 x 32
     - 2 macros of 1024x32 (2 rows)
   * - FFT delay lines (widths grow by stage)
     - 2p
     - 1024 x 34 to 1024 x 48
     - 3 macros of 1024x16 (1 row, 3 columns)
   * - FFT delay lines
     - 2p
     - 512 x 34 to 512 x 48
     - 3 macros of 512x16
   * - FFT delay lines
     - 2p
     - 128 or 256 x 34 to 48
     - 3 macros of 256x16

The macro choice for any other size follows from the rule above. For a quick check, Yosys elaborates a wrapper with the macros as black boxes. The macro Verilog is read with ``FUNCTIONAL`` defined so that its specify blocks are skipped:

.. code-block:: text

   yosys -p "read_verilog -DFUNCTIONAL -lib $PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_*x*.v;
             read_slang -D SYNTHESIS --top ok_ram_sp -G DEPTH=2048 -G WIDTH=36
                        rtl/common/ok_ram_sp_macro.sv rtl/common/ok_ram_sp.sv;
             hierarchy -top ok_ram_sp; stat"

Defining ``OK_RAM_TILE_SIM`` in simulation builds the tiling logic around a behavioral one-cycle stand-in for each macro (in ``ok_ram_sp_macro`` and ``ok_ram_2p_macro``), so the row and column logic can be simulated without the PDK models.

Complex multiplier
------------------

``ok_cmul`` forms p = a x b, or p = a x conj(b) when CONJ_B is 1, in three pipeline stages: the four partial products, their sum and difference, then rounding and saturation.

.. list-table:: ``ok_cmul`` parameters and ports
   :header-rows: 1
   :widths: 22 18 60

   * - Name
     - Width or default
     - Use
   * - A_W, B_W, OUT_W
     - 16, 16, 16
     - Widths of a, b and p
   * - SHIFT
     - 15
     - Right shift of the exact result
   * - CONJ_B
     - 0
     - Multiply by the conjugate of b
   * - clk, en
     - 1
     - Clock and enable. Every stage advances only when ``en`` is high
   * - a_re, a_im
     - A_W, signed
     - First operand
   * - b_re, b_im
     - B_W, signed
     - Second operand
   * - p_re, p_im
     - OUT_W, signed
     - Product, 3 cycles of ``en`` after the operands

The real and imaginary parts are computed exactly,

.. code-block:: text

   CONJ_B = 0:  re = a_re*b_re - a_im*b_im    im = a_im*b_re + a_re*b_im
   CONJ_B = 1:  re = a_re*b_re + a_im*b_im    im = a_im*b_re - a_re*b_im

then each part x becomes floor((x + 2^(SHIFT-1)) / 2^SHIFT), which is rounding half up (no rounding when SHIFT is 0), and is saturated to the range -2^(OUT_W-1) to 2^(OUT_W-1) - 1. The outputs are undefined until three enabled cycles have passed after reset. The clamp is ``saturate`` of ``ok_pkg``, which takes a value of up to SATURATE_W = 64 bits and the output width, so OUT_W and the width after the shift must not exceed 64. The same function clamps the FFT's rounding stage (``ok_fft_round``) and output scaling (``ok_fft_engine``), the channel estimator's rotation (``ok_chest_rotate``) and smoothing filter (``ok_chest_smooth``), and the equalizer's rotation (``ok_eq_rotate``) and equalized symbol (``ok_eq``).

The sum and difference go through two ``ok_segmented_adder`` instances (a difference is the sum with the inverted operand and a carry in), so the second stage has no carry chain wider than 8 bits. ``dv/unit/cmul/depth.tcl`` measures the stages after the products, with the multipliers cut out, in four configurations (A_W/B_W/OUT_W/SHIFT of 16/16/16/15, and 18/16/35/0, 16/16/33/0 and 16/16/16/14 with CONJ_B). The deepest stage, the sum stage of the 18/16/35/0 configuration, has 26 generic gates, against 52 to 67 with plain adders. Synthesis keeps the products of a part that no user reads, because the propagate flags of the segments carry the ``keep`` attribute, so a user that needs one part (such as an energy |h|^2) must not use ``ok_cmul``.

FIFO
----

``ok_fifo`` is a first-word fall-through FIFO in registers, with parameters WIDTH (8) and DEPTH (4, any value from 1 up).

.. list-table:: ``ok_fifo`` ports
   :header-rows: 1
   :widths: 18 20 62

   * - Port
     - Width
     - Use
   * - clk, rst_n
     - 1
     - Clock and synchronous active-low reset
   * - flush
     - 1
     - Synchronous flush, active high
   * - in_valid, in_ready, in_data
     - 1, 1, WIDTH
     - Write side. A word is written in each cycle with both valid and ready high
   * - out_valid, out_ready, out_data
     - 1, 1, WIDTH
     - Read side. The oldest word is on ``out_data`` whenever ``out_valid`` is high and is removed in a cycle with both high
   * - count
     - $clog2(DEPTH+1)
     - Words held

``in_ready`` is high exactly when count is below DEPTH, and ``out_valid`` exactly when count is above 0. Both depend only on registered state, never on the other side's handshake in the same cycle. A full FIFO therefore accepts no word in a cycle in which it delivers one, and a word written into an empty FIFO appears on ``out_data`` in the next cycle. Reset empties the FIFO, and so does ``flush`` in one cycle. A flush drops every word, including one written in the same cycle, and a word read in that cycle has still been delivered. The handshake outputs are not changed by ``flush`` in its own cycle, and the FIFO is empty in the next. The storage is not reset, and ``out_data`` is undefined while ``out_valid`` is low. DEPTH x WIDTH must stay within 4,096 bits, since the storage is never a RAM.

Binary16 operators
------------------

The binary16 operators follow IEEE 754 binary16 with rounding to nearest, ties to even. Subnormal inputs are used at their value, and subnormal results are produced, never flushed to zero. A result too large for binary16 becomes an infinity of the right sign. Every NaN result is the quiet NaN 0x7E00, whatever the sign or payload of a NaN input.

Every operator is pipelined with a register after each stage, and the detector, the coarse frequency estimator and the channel estimator use them. The results are defined below, and the pipeline is described under Pipelined operators.

.. list-table:: Binary16 operators
   :header-rows: 1
   :widths: 30 22 48

   * - Module
     - Parameters
     - Ports
   * - ``ok_fp16_add_pipe``
     -
     - clk, en, a [15:0], b [15:0], y [15:0]
   * - ``ok_fp16_mul_pipe``
     -
     - clk, en, a [15:0], b [15:0], y [15:0]
   * - ``ok_fp16_from_fixed_pipe``
     - IN_W (16)
     - clk, en, value [IN_W-1:0], exponent [7:0], y [15:0]
   * - ``ok_fp16_to_fixed_pipe``
     - OUT_W (16), FRAC (14)
     - clk, en, a [15:0], y [OUT_W-1:0]
   * - ``ok_fp16_compare_pipe``
     -
     - clk, en, a [15:0], b [15:0], less, equal, greater, unordered

Addition
   y is a + b rounded once. Either input NaN, or infinities of opposite signs, gives 0x7E00. Otherwise an infinite input gives that infinity. An exact zero sum is +0, except that -0 + -0 is -0.

Multiplication
   y is a x b rounded once. Either input NaN, or an infinity times a zero, gives 0x7E00. The sign of every other result, zeros and infinities included, is the exclusive OR of the input signs.

Conversion from fixed point
   ``value`` is a signed IN_W-bit integer and ``exponent`` a signed 8-bit integer. y is value x 2^exponent rounded once. A zero value gives +0, and a negative value whose result rounds to zero gives -0.

Conversion to fixed point
   y is the signed OUT_W-bit integer nearest a x 2^FRAC, ties to even, saturated to -2^(OUT_W-1) to 2^(OUT_W-1) - 1. FRAC may be negative. Infinities saturate to the limit of their sign, and a NaN gives 0.

Comparison
   a is ordered against b as IEEE 754 does. ``unordered`` is set when either input is a NaN, and then the other three are clear. Otherwise exactly one of ``less``, ``equal`` and ``greater`` is set, and +0 equals -0.

Pipelined operators
~~~~~~~~~~~~~~~~~~~

A pipelined operator samples its inputs at every rising edge of ``clk`` with ``en`` high, and its latency counts enabled edges only. With ``en`` low the whole pipeline, output included, holds still and the inputs are ignored. There is no reset and no valid signal, so the user delays its own valid flag by LATENCY enabled cycles. The latencies are fixed, and ``ok_fp16_pkg`` gives them as the constants in the table.

.. list-table:: Pipelined binary16 operators
   :header-rows: 1
   :widths: 30 32 10 28

   * - Module
     - Constant in ``ok_fp16_pkg``
     - Latency
     - Deepest stage (gates)
   * - ``ok_fp16_add_pipe``
     - ``FP16_ADD_LATENCY``
     - 5
     - 26
   * - ``ok_fp16_mul_pipe``
     - ``FP16_MUL_LATENCY``
     - 7
     - 29
   * - ``ok_fp16_from_fixed_pipe``
     - ``FP16_FROM_FIXED_LATENCY``
     - 5
     - 21 (IN_W 36), 20 (IN_W 37)
   * - ``ok_fp16_to_fixed_pipe``
     - ``FP16_TO_FIXED_LATENCY``
     - 3
     - 29 (OUT_W 36, FRAC 24), 16 (OUT_W 16, FRAC 14)
   * - ``ok_fp16_compare_pipe``
     - ``FP16_COMPARE_LATENCY``
     - 1
     - 19

The adder orders the operands by exponent, then aligns the smaller one with a sticky bit and forms the near-path differences, then adds and normalizes the near path, then picks the path and decides the rounding, and finally rounds and packs. The multiplier unpacks, forms three partial products of 11 x 4, 11 x 4 and 11 x 3 bits, reduces them to two words with a row of full adders and adds those with the upper half formed for both carries, normalizes in two stages, decides the rounding and packs. The conversion from fixed point forms the magnitude, normalizes in two stages, decides the rounding and packs. The conversion to fixed point places the significand, rounds, and then saturates and restores the sign. The adder, the multiplier and the conversion from fixed point end in the same two stages, ``ok_fp16_round_pipe``. It takes the class of the result (finite, NaN, infinite or zero), the sign, the biased exponent of the leading window bit, the window of the significand from its leading bit down and a sticky bit, decides the rounding in its first stage and rounds and packs in its second. Negations and increments use log-depth prefix OR and AND trees (``below_any`` and ``below_all`` in ``ok_fp16_pkg``) instead of carry chains.

Logic depth
~~~~~~~~~~~

The depth of every stage was measured in generic gates after ``synth -flatten`` in Yosys 0.69, with enables and synchronous resets turned into logic ahead of plain flip-flops (``dffunmap``). For each stage the input cone of that stage's registers, cut at the previous registers, goes to ``ltp -noff``. The script runs from the repository root:

.. code-block:: text

   TMPDIR=/tmp yosys -c dv/unit/fp16/depth.tcl

.. list-table:: Gates on the longest path of each stage
   :header-rows: 1
   :widths: 40 60

   * - Operator
     - Stages in order
   * - ``ok_fp16_add_pipe``
     - 20, 26, 26, 10, 19
   * - ``ok_fp16_mul_pipe``
     - 14, 29, 25, 16, 22, 11, 19
   * - ``ok_fp16_from_fixed_pipe``, IN_W 37
     - 20, 20, 17, 16, 18
   * - ``ok_fp16_from_fixed_pipe``, IN_W 36
     - 19, 21, 18, 16, 19
   * - ``ok_fp16_to_fixed_pipe``, OUT_W 36, FRAC 24
     - 12, 1, 29
   * - ``ok_fp16_to_fixed_pipe``, OUT_W 16, FRAC 14
     - 12, 15, 16
   * - ``ok_fp16_compare_pipe``
     - 19

At FRAC 24 the conversion to fixed point does not round, so its second stage is wiring only. Each operator is synthesized alone. ABC trades depth for area on paths that are not critical, so a stage can measure deeper inside a larger design than alone. Generic mapping builds adders as ripple chains of about two gates per bit (a lone 16-bit adder measures 31), so the wide sums of the operators are split across stages, formed for both carries, or replaced by the prefix trees.

CORDIC
------

``ok_cordic`` returns the angle and the magnitude of x + jy. It first rotates the input into the right half plane, then runs one vectoring iteration per pipeline stage, and finally rounds to the output widths. One input is taken per enabled cycle.

.. list-table:: ``ok_cordic`` parameters
   :header-rows: 1
   :widths: 20 12 68

   * - Parameter
     - Default
     - Use
   * - IN_W
     - 16
     - Width of the signed inputs x and y
   * - ANGLE_W
     - 16
     - Width of the signed angle. 2^ANGLE_W is one turn
   * - ITERATIONS
     - 16
     - Vectoring iterations N, at most 40
   * - XY_GUARD
     - 4
     - Fraction bits G below the input LSB in the x and y datapath
   * - ANGLE_GUARD
     - 4
     - Fraction bits H below the output LSB in the angle datapath. ANGLE_W + H is at most 48
   * - LATENCY
     - N + 2
     - Local parameter, the latency in cycles of ``en``

.. list-table:: ``ok_cordic`` ports
   :header-rows: 1
   :widths: 18 16 66

   * - Port
     - Width
     - Use
   * - clk, rst_n
     - 1
     - Clock and synchronous active-low reset, which clears the valid pipeline
   * - en
     - 1
     - Enable. With ``en`` low the whole pipeline, outputs included, holds still
   * - in_valid
     - 1
     - x and y hold a vector
   * - x, y
     - IN_W, signed
     - Input vector
   * - out_valid
     - 1
     - ``angle`` and ``mag`` hold the result of a vector taken LATENCY enabled cycles earlier
   * - angle
     - ANGLE_W, signed
     - Angle in units of 2^-ANGLE_W turn, in [-1/2, 1/2) turn
   * - mag
     - IN_W + 1, unsigned
     - Magnitude, carrying the CORDIC gain

Algorithm
~~~~~~~~~

Let W = IN_W + 2 + G and Z = ANGLE_W + H. X and Y are W-bit signed and the angle accumulator A is a Z-bit word that wraps modulo 2^Z. ``>>`` is an arithmetic (flooring) right shift.

.. code-block:: text

   if x < 0:  X0 = -x * 2^G,  Y0 = -y * 2^G,  A0 = 2^(Z-1)      (half a turn)
   else:      X0 =  x * 2^G,  Y0 =  y * 2^G,  A0 = 0

   for i = 0 .. N-1:
     if Yi >= 0:  X(i+1) = Xi + (Yi >> i),  Y(i+1) = Yi - (Xi >> i),  A(i+1) = Ai + T(i)
     else:        X(i+1) = Xi - (Yi >> i),  Y(i+1) = Yi + (Xi >> i),  A(i+1) = Ai - T(i)

   angle = ((AN + 2^(H-1)) mod 2^Z) >> H, as a signed ANGLE_W-bit word   (0 when x = y = 0)
   mag   = (XN + 2^(G-1)) >> G

with 2^(H-1) and 2^(G-1) read as 0 when H or G is 0. The step T(i) is the table entry below, rounded to Z bits: T(i) = floor((T48(i) + 2^(47-Z)) / 2^(48-Z)), or T48(i) itself when Z = 48. T48(i) is atan(2^-i) / (2 pi) x 2^48, rounded to the nearest integer.

.. code-block:: text

   i  0- 3: 200000000000 12e4051d9df3 09fb385b5ee4 051111d41dde
   i  4- 7: 028b0d430e59 0145d7e15904 00a2f61e5c28 00517c5511d4
   i  8-11: 0028be5346d1 00145f2ebb31 000a2f980092 000517cc14a8
   i 12-15: 00028be60ce0 000145f306c1 0000a2f9836b 0000517cc1b7
   i 16-19: 000028be60dc 0000145f306e 00000a2f9837 00000517cc1b
   i 20-23: 0000028be60e 00000145f307 000000a2f983 000000517cc2
   i 24-27: 00000028be61 000000145f30 0000000a2f98 0000000517cc
   i 28-31: 000000028be6 0000000145f3 00000000a2fa 00000000517d
   i 32-35: 0000000028be 00000000145f 000000000a30 000000000518
   i 36-39: 00000000028c 000000000146 0000000000a3 000000000051

The magnitude is not compensated. It equals about K x sqrt(x^2 + y^2), where K is the product of sqrt(1 + 2^-2i) over the N iterations, 1.6467602 for N of 12 or more. Since K x sqrt(2) < 2.33, ``mag`` never overflows its IN_W + 1 bits.

Accuracy
~~~~~~~~

The angle error comes from the residual rotation after N steps, the rounding of the table and the output, and the truncation in the x and y datapath. The last term grows as the input shrinks and as ANGLE_W grows against IN_W, so callers should scale their vectors towards full scale. For inputs of magnitude 2^(IN_W-4) or more the angle is within 1.5 LSB of the double-precision atan2, rounded to the same LSB, in the configurations of the unit test where ANGLE_W is at most IN_W. The magnitude is within 2 + N x 2^-G LSB of K x sqrt(x^2 + y^2) for the same inputs. Below that magnitude the angle error grows roughly as 1 / sqrt(x^2 + y^2). A configuration whose angle LSB is finer than its input resolution misses the bound (16/18/18/4/4 reached 2.41 LSB), so the coarse frequency estimator aligns its sum to 20 bits. The worst errors of the unit test's run are in the table.

.. list-table:: Worst angle errors in unit.cordic (IN_W/ANGLE_W/N/G/H)
   :header-rows: 1
   :widths: 28 18 27 27

   * - Configuration
     - Bound
     - Magnitude 2^(IN_W-4) or more
     - Magnitude 2^(IN_W-8) to 2^(IN_W-4)
   * - 16/16/16/4/4 (pilot tracker)
     - 1.5 LSB
     - 1.13 LSB
     - 8.60 LSB
   * - 36/24/24/4/4
     - 1.5 LSB
     - 1.00 LSB
     - 0.99 LSB
   * - 18/12/12/2/3
     - 1.5 LSB
     - 1.16 LSB
     - 1.29 LSB
   * - 20/18/18/4/4 (coarse frequency)
     - 1.5 LSB
     - 0.98 LSB
     - 2.86 LSB
   * - 30/16/16/4/4
     - 1.5 LSB
     - 0.91 LSB
     - 0.95 LSB

Stage modules
~~~~~~~~~~~~~

The pre-rotation and one vectoring iteration are modules of their own, ``ok_cordic_prerotate`` and ``ok_cordic_iteration``. Both are combinational and compute exactly the steps of the algorithm above. ``ok_cordic`` registers the pre-rotation and then one iteration per stage. The framer's fine angle (``ok_framer_angle``, framer chapter, Fine frequency) runs the 18/16/16/4/4 iterations on one ``ok_cordic_iteration`` with 4-bit segments, driving ``index`` from its iteration count.

.. list-table:: ``ok_cordic_prerotate`` parameters and ports
   :header-rows: 1
   :widths: 20 22 58

   * - Name
     - Default or width
     - Use
   * - IN_W, XY_GUARD
     - 16, 4
     - Input width and G. W = IN_W + 2 + G
   * - Z_W
     - 20
     - Width Z of the angle accumulator
   * - SEGMENT_W
     - 8
     - Segment width of the negations
   * - x, y
     - IN_W, signed
     - Input vector
   * - x_start, y_start, z_start
     - W, W, Z
     - X0, Y0 and A0
   * - zero
     - 1
     - x = y = 0

.. list-table:: ``ok_cordic_iteration`` parameters and ports
   :header-rows: 1
   :widths: 20 22 58

   * - Name
     - Default or width
     - Use
   * - XY_W, Z_W
     - 22, 20
     - W and Z, with Z at most 48
   * - INDEX_W
     - 4
     - Width of ``index``
   * - SEGMENT_W
     - 8
     - Segment width of the three sums
   * - x, y, z
     - W, W, Z
     - Xi, Yi and Ai
   * - index
     - INDEX_W
     - Iteration i, at most 39
   * - x_next, y_next, z_next
     - W, W, Z
     - X(i+1), Y(i+1) and A(i+1)

Timing
~~~~~~

Every sum of the datapath (the pre-rotation negations, the three sums of each iteration and the two output roundings) goes through ``ok_segmented_adder``, so no stage holds a carry chain wider than 8 bits. An iteration is still one stage. The deepest stage, measured as for the binary16 operators with ``dv/unit/cordic/depth.tcl``, has 27 gates in the coarse frequency configuration (20/18/18/4/4), 26 in the 18/16/16/4/4 one and 27 in the 30/16/16/4/4 one. ABC maps the flattened module as a whole, so an equivalent rewrite of the RTL can move these figures by two or three gates. With plain adders the deepest stages had 47, 52 and 75 gates.

``ok_cordic`` ties ``index`` of each stage to a constant, so its shifts become wiring and T(i) a constant once the design is flattened, as the flow and ``depth.tcl`` do. A synthesis that kept the hierarchy would build a shifter and a table in every stage.

Sine and cosine table
---------------------

``ok_sincos`` returns the cosine and sine of the angle ``phase`` / 2^PHASE_BITS turn, scaled by 2^FRAC, one cycle after the phase is sampled. It has no reset and no enable, and a new phase can be given every cycle. The equalizer uses it for the phase correction of its data subcarriers with PHASE_BITS = 10, OUT_W = 16 and FRAC = 14.

.. list-table:: ``ok_sincos`` parameters and ports
   :header-rows: 1
   :widths: 18 20 62

   * - Name
     - Default or width
     - Use
   * - PHASE_BITS
     - 10
     - Phase width. 2^PHASE_BITS is one turn, and PHASE_BITS must be at least 3
   * - OUT_W
     - 16
     - Width of the signed outputs. It must hold 2^FRAC
   * - FRAC
     - 14
     - Fraction bits of the outputs
   * - clk
     - 1
     - Clock
   * - phase
     - PHASE_BITS
     - Angle, unsigned, in units of 2^-PHASE_BITS turn
   * - cosine, sine
     - OUT_W, signed
     - Values for the phase sampled at the previous edge

With H = 2^(PHASE_BITS - 2) phases per quarter turn, Q(i) = floor(2^FRAC sin(2 pi i / (4 H)) + 1/2) for i = 0 to H, q = floor(phase / H) and j = phase mod H, the outputs are

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - q
     - cosine
     - sine
   * - 0
     - Q(H - j)
     - Q(j)
   * - 1
     - -Q(j)
     - Q(H - j)
   * - 2
     - -Q(H - j)
     - -Q(j)
   * - 3
     - Q(j)
     - -Q(H - j)

Each output is within half an LSB of the exact value. The quarter wave is held as two constant tables of H entries, Q(j) and Q(H - j), rather than one of H + 1, so that each is indexed by j alone and has a power-of-two length. Both are built at elaboration from ``$sin`` and end up as logic, not flip-flops.

Segmented adder
---------------

``ok_segmented_adder`` is a combinational adder with parameters WIDTH (16) and SEGMENT_W (8). It returns ``sum`` = (a + b + carry_in) mod 2^WIDTH on WIDTH-bit ports ``a``, ``b`` and ``sum``. Each segment of SEGMENT_W bits (the top one may be narrower) forms its sum without a carry in, and the sum plus one with a log-depth increment (``below_all`` in ``ok_fp16_pkg``). The carry into the segment selects one of them. A segment's carry out is its own carry out, or its carry in when every bit propagates (``a`` XOR ``b`` all ones). The propagate flag carries a ``keep`` attribute, because Yosys otherwise merges the carry into the AND tree of the flag and the carry again crosses every bit.


Products on radix-4 digits
--------------------------

``ok_booth_rows`` is a combinational multiplier with parameters X_W (19) and DIGITS (9). It returns ``product`` = x times the sum over i of d_i 4^i, exact on X_W + 2 DIGITS bits, where x is a signed X_W-bit input and each digit d_i from -2 to 2 is given by the bits ``negative[i]``, ``one[i]`` and ``two[i]`` (|d_i| = 1 or 2, 0 when both are low). The radix-4 digits of a signed value v of 2 DIGITS bits come from the bit triples (v[2i+1], v[2i], v[2i-1]) with v[-1] = 0: 000 and 111 give 0, 001 and 010 give +1, 011 gives +2, 100 gives -2, and 101 and 110 give -1. An unsigned value takes one more digit. Inverting every ``negative`` bit negates the product, a zero digit included. Each row is x or 2x on X_W + 1 bits, inverted for a negative digit with the digit's one added at its weight, and its sign bit is inverted and paid back by one constant, so no row is sign extended. The users encode the digits where they cost least, each triple through ``booth_digit`` of ``ok_pkg``: the FFT in the table stage of each twiddle, the demapper once per subcarrier for the shared weight, the equalizer from the reciprocal and the table values, and the channel estimator from the smoothing weights and rotation phasors.

Checkers
--------

``ok_fifo_checker`` is bound to every ``ok_fifo``. It asserts that ``count`` never exceeds DEPTH, that ``in_ready`` and ``out_valid`` follow ``count``, that no word is written when full or read when empty, that ``count`` changes by exactly the transfers of the previous cycle, that reset and flush empty the FIFO, and that ``out_data`` and ``out_valid`` hold while ``out_valid`` is high and ``out_ready`` and ``flush`` are low.

``ok_ram_sp_checker`` and ``ok_ram_2p_checker`` are bound to every RAM wrapper. They assert that every enabled address is below DEPTH, that ``lane_we`` is known in every write of ``ok_ram_sp`` and, for ``ok_ram_2p``, that no address is read in the cycle in which it is written. The wrappers have no reset, so these checks start from the fourth clock edge.

Verification
------------

Each module has a unit test under ``dv/unit``. Expected values come from models written from this chapter, from NumPy binary16 arithmetic, or from double-precision atan2.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - What it checks
   * - unit.ram, unit.ram.tiled
     - Random reads and writes with idle cycles on one-port sizes 64x16, 100x100, 2048x36, 4096x24, 8192x32 and 1000x64, the one-port sizes 256x64, 1000x64 and 100x100 with four write lanes and 8192x32 with two (random lane enables, a read checks the lanes written so far), and two-port sizes 64x16, 300x20, 2048x36, 1024x96 and 2048x16, against a reference array, every cycle, including the hold of the read data. The second run builds the macro tiling with ``OK_RAM_TILE_SIM``
   * - unit.cmul
     - Six parameter sets, with random stalls and frequent extreme operands, against a 64-bit model
   * - unit.fifo
     - Depths 1, 2, 4, 5 and 16 under random valid and ready rates, flushes (one cycle in 200, at any fill level and with a write or read in the same cycle) and resets in mid-traffic, against a queue model
   * - unit.fp16
     - Addition and multiplication of 237,188 operand pairs (special values crossed with each other, all 1,024 exponent pairs with random signs and fractions, near cancellations, random pairs, and 4,000 pairs whose exact sum or product is a rounding tie), every compare outcome of the same pairs without the ties, 18,874 conversions from fixed point at each of IN_W 12, 16, 36 and 37 covering every exponent, and all 65,536 inputs of five conversion formats to fixed point, bit for bit against NumPy float16 and exact rationals. The vector script fails unless each set reaches zero, subnormal, overflowing and tied results (and results that round to zero, where the operator can produce them). Operands are fed with the enable high 75% of the time, with random operands in disabled cycles, and one lane of each kind runs with the enable always high. Every result is checked exactly at its documented latency in enabled cycles, and must hold while the enable is low
   * - unit.cordic
     - The five configurations of the accuracy table. The axes, the half-turn wrap, extremes, every output angle code of a full-circle sweep and random vectors of every magnitude, with random stalls, bit for bit against a C++ model, against atan2 within the stated bound, and with the latency counted in enabled cycles
   * - unit.sincos
     - Every phase and 4 x 2^PHASE_BITS random phases of the equalizer configuration (10/16/14) and of 8/12/10, one a cycle, against the quadrant rule computed in NumPy
