==============================
kr_jac Jacobi Eigen-Solver
==============================

1 Design
========

``kr_jac`` computes the eigenvalues and eigenvectors of a 16x16 real symmetric
matrix with the two-sided Jacobi method. The matrix is split into 2x2 blocks,
and a folded 4x4 array of processing elements (PEs) holds them. PE (I, J)
contains matrix rows and columns 4I to 4I+3 and 4J to 4J+3, which are four 2x2
blocks of the matrix and the same four blocks of the eigenvector matrix. Every
PE has its own floating-point CORDIC engine. A shared sequencer runs microcode
and broadcasts each instruction to the PE classes it names.

The method, the deferred scale-factor correction, the two-cycle micro-rotation
with two interleaved rotations and the offloading of angle solving to idle PEs
follow "Application-Specific Instruction Set Processor for SoC Implementation
of Modern Signal Processing Algorithms", sections III, IV-A, IV-B and V-A. The
unit is built from the modules listed below.

================ ==============================================================
Module           Content
================ ==============================================================
kr_jac           Bank control, matrix load, result unload, array wiring
kr_jac_seq       Sequencer, microcode RAM, loop and repeat counters, scale
                 tracking
kr_jac_pe        Register banks, instruction decode, exchange links
kr_jac_cordic    Floating-point CORDIC pipeline of one PE
kr_jac_step_rom  Arctangent and logarithm constants per CORDIC step
kr_jac_gain_rom  Logarithm of the CORDIC gain per iteration count
kr_jac_pkg       Solver types, instruction word and constants
================ ==============================================================

The two constant tables are written by rtl/jac/ucode/jac_rom.py.

The PE registers form two banks of one matrix each. One bank is solved while
the other is loaded with the next matrix or unloaded with the last result, so
load and unload overlap the solve.

2 Ports
=======

The ports are listed below. Every stream is valid/ready: a beat moves in a
cycle where both are high, and valid and payload hold until it does.

================ ====== ============== ============================================
Port             Dir    Type           Description
================ ====== ============== ============================================
i_clk            in     logic          Clock
i_rst_n          in     logic          Synchronous reset, active low
i_ram_wr_valid   in     logic          Configuration RAM write strobe
i_ram_wr         in     cfg_ram_wr_t   RAM, bank, word address and data
i_ucode_bank     in     logic          Microcode bank for the matrix
i_iter           in     logic [4:0]    CORDIC iterations per operation, N
i_sweeps         in     logic [3:0]    Jacobi sweeps
i_mat_valid      in     logic          Matrix element valid
o_mat_ready      out    logic          Matrix element ready
i_mat            in     jac_in_t       Matrix element
o_eig_valid      out    logic          Result valid
i_eig_ready      in     logic          Result ready
o_eig            out    jac_out_t      Eigenvalue or eigenvector element
================ ====== ============== ============================================

``i_ucode_bank``, ``i_iter`` and ``i_sweeps`` are sampled with the first
element of each matrix and apply to that matrix only. The valid range of
``i_iter`` is 4 to 27 and the default is 22. The valid range of ``i_sweeps``
is 1 to 15 and the default is 6. A sweep count of 0 runs one sweep.

3 Operation
===========

3.1 Matrix load
---------------

A matrix is 256 beats in row-major order. Beat k carries element (k / 16,
k mod 16) in ``value``, with ``row`` and ``col`` set to match and ``last`` set
on beat 255 only. The unit places elements by its own beat count, and
assertions check ``row``, ``col`` and ``last`` against it. The ``tag``
of beat 0 is kept and returned with every result beat. Each element also sets
the matching element of the bank's eigenvector matrix to 1.0 on the diagonal
and 0.0 elsewhere.

``o_mat_ready`` is high while a bank is free to load. A bank is free from the
end of its unload until the last beat of the next matrix. With both banks
holding matrices, ``o_mat_ready`` is low.

3.2 Solve
---------

A loaded bank is solved as soon as the sequencer is idle, in load order. The
solve runs the program of the chosen microcode bank from word 0 to its END
instruction. A program that reaches word 511 without END or a taken ENDL
ends after that word as if an END with SYNC followed it, so a bank that was never loaded still ends its solve
in bounded time, with undefined results. The default program (section 8) runs 15 steps per sweep, so six
sweeps are 90 steps, followed by the final scale correction.

3.3 Result unload
-----------------

A solved bank is unloaded in solve order as 272 beats. Beats 0 to 15 carry the
eigenvalues, with ``is_vec`` clear and ``row`` and ``col`` both set to j for
eigenvalue j. Beats 16 to 271 carry the eigenvector matrix V in row-major
order, with ``is_vec`` set. Column j of V is the unit eigenvector of
eigenvalue j. The eigenvalues are not sorted. ``last`` is set on the final
beat, and ``tag`` is the tag of the matrix. After a whole number of sweeps
the parallel ordering has returned every index to its own place, so
eigenvalue j is the final diagonal element j.

3.4 Microcode load
------------------

A write on the load bus with ``ram`` equal to RAM_UCODE stores ``data`` at
word ``addr`` of bank ``bank``. Addresses from 512 up are ignored. A write to
the bank of a matrix that is being solved corrupts that solve, and ``kr_ctl``
refuses such writes. The microcode RAM is not cleared by reset.

3.5 Reset
---------

Reset empties both banks, stops the sequencer and drops the result stream. A
matrix that is being loaded, solved or unloaded is lost. ``o_mat_ready`` and
``o_eig_valid`` come from the bank and FIFO state only, so in the first reset
cycle they can still show the state from before reset. From the second reset
cycle on, and in the first cycle after reset, ``o_mat_ready`` is high and
``o_eig_valid`` is low. A handshake in a reset cycle transfers nothing,
because ``kr_cov`` and ``kr_music`` are reset with the unit. The microcode is
kept, so it need not be reloaded after a reset.

4 Number formats
================

4.1 Solver float
----------------

A solver float (JFLOAT) is 31 bits: sign in bit 30, biased exponent e in bits
29:22 and mantissa m in bits 21:0. A word with e = 0 is zero, whatever its
sign and mantissa. Other words stand for (-1)^s x (1 + m / 2^22) x 2^(e - 127).
There are no subnormals, infinities or NaNs, and e = 255 is an ordinary
exponent. Results are rounded to nearest with ties away from zero. A result
below 2^-126 is flushed to zero, and a result above the largest value
saturates to it. Zero results have the sign bit clear.

4.2 Fixed-point values
----------------------

Inside the CORDIC engine x and y are 28-bit two's complement values with 25
fraction bits (Q2.25). The angle z is a 24-bit two's complement value in
radians with 22 fraction bits (Q1.22), so it covers -2 to 2 rad.

5 CORDIC datapath
=================

5.1 Operations
--------------

Every CORDIC operation takes two items. An item is a pair of floats (x, y)
from the PE registers and an initial angle z. Both items of an operation run
through the engine interleaved, one in each of its two stages, and the
operation holds the engine for 2R cycles, where R is its repeat count. The
operations are listed below.

========= ======== ============================================================
Operation Steps    Result
========= ======== ============================================================
ROT       N        (x, y) rotated by z radians, written back to x and y
VEC       N        z = atan(y / x), written to the angle result register
ADDSUB    1        x - y written to x and x + y written to y
SCALE     N        x and y multiplied by about 2^(z - 1), written back
========= ======== ============================================================

5.2 Pre-processing
------------------

Both operands are aligned to the larger of their two exponents E (a zero
operand counts as exponent 0). An operand with exponent e and mantissa m
becomes the magnitude M = (2^22 + m) x 4, shifted right by E - e with the
bits shifted out dropped (a shift of 25 or more gives 0), and is negated when
its sign is set. The fixed-point value X then stands for X x 2^(E - 151).
For VEC, when x is negative both x and y are negated first, so the result
lies between -pi/2 and pi/2. For ROT the initial angle is the selected
rotation angle, for VEC and ADDSUB it is 0, and for SCALE it is the
correction angle of section 7.

5.3 Micro-rotation
------------------

Step i of an operation uses the rounded shift r(v, i) = (v + 2^(i-1)) >> i
for i > 0 (arithmetic shift) and r(v, 0) = v. With a direction d of +1 or -1,
the circular step is::

  x' = x - d * r(y, i)
  y' = y + d * r(x, i)
  z' = z - d * A(i)

where A(i) is atan(2^-i) x 2^22 rounded to the nearest integer. ROT uses
d = +1 when z >= 0 and -1 otherwise. VEC uses d = +1 when y < 0, or when
y = 0 and z >= 0, and -1 otherwise, so a zero vector gives an angle near 0. Both run steps i = 0 to N - 1. ADDSUB is one circular step with
i = 0 and d = +1 that leaves z alone.

SCALE runs steps i = 1 to N. With G(i) equal to log2(1 + 2^-i) x 2^22
rounded to the nearest integer, a step computes c = z - G(i). When c >= 0 it
sets z' = c, x' = x + r(x, i) and y' = y + r(y, i), and otherwise it leaves
x, y and z unchanged.

5.4 Post-processing
-------------------

A result X with common exponent E is converted back to a float. With p the
position of the leading one of the magnitude of X, the biased exponent is
E + p - 24 - D, where D is the exponent decrement of the operation (section
7). The magnitude bits below the leading one are taken as the mantissa, padded with zeros on the
right, and rounded at 22 bits by adding the next bit. A carry out of the
rounding adds one to the exponent. Exponent and zero rules are those of
section 4.1.

5.5 Angle arithmetic
--------------------

VEC writes item 0's angle to Z0 and item 1's angle to Z1. HALF then computes
theta = (Z0 - Z1) >> 1 and phi = (Z0 + Z1) >> 1, each at 25 bits with the
shift rounding towards minus infinity.

6 Array and ordering
====================

6.1 Two-sided rotation
----------------------

For the 2x2 block (a, b; c, d) of a pair of indices p < q, the angles are::

  phi + theta = atan((c + b) / (d - a))
  phi - theta = atan((c - b) / (d + a))

The two-sided rotation replaces the block rows p and q by their rotation
through theta (left rotation, columns taken as (x, y) = (row p, row q)) and
then replaces columns p and q by their rotation through phi (right rotation,
rows taken as (x, y) = (column p, column q)). The eigenvector matrix takes the
right rotation only. For a symmetric matrix theta and phi are equal, and the
step is a Jacobi similarity rotation.

6.2 Parallel ordering
---------------------

At each step the 16 index positions form the pairs (2k, 2k+1), k = 0 to 7,
and all eight pairs are rotated at once. Between steps the matrix rows and
columns, and the eigenvector columns, move by the exchange below. Position 0
keeps its index, and the other 15 positions pass their index along the cycle
1, 3, 5, 7, 9, 11, 13, 15, 14, 12, 10, 8, 6, 4, 2, 1, so every pair of indices
meets once in 15 steps and the order is restored after each sweep. The source
of each new position is given below for PE row I (or column I).

============ ============ ============ ============ ============
PE row       New 4I       New 4I+1     New 4I+2     New 4I+3
============ ============ ============ ============ ============
I = 0        old 0        old 2        old 4        old 1
I = 1, 2     old 4I+2     old 4I-1     old 4I+4     old 4I+1
I = 3        old 14       old 11       old 15       old 13
============ ============ ============ ============ ============

XROW moves the matrix rows and XCOL moves the matrix and eigenvector columns,
each over the links between neighbouring PEs.

6.3 PE classes and offloading
-----------------------------

PE (I, I) is a diagonal PE and holds the diagonal blocks of pairs 2I and 2I+1.
It solves the angles of pair 2I itself. The angles of pair 2I+1 are solved by
its helper, PE (I, I+1) for I < 3 and PE (3, 2) for I = 3, which copies the
block with LDT. Every other PE is a plain PE. The helper and plain classes are
idle while the diagonal PEs solve, so the offload halves the time of the angle
solve. The angles of pair 2I (theta_lo, phi_lo) and of pair 2I+1 (theta_hi,
phi_hi) are driven on row bus I and column bus I, and ANG latches the row bus
of the PE's row and the column bus of its column in every PE.

6.4 PE register banks
---------------------

Each PE holds 32 matrix words and 32 eigenvector words in flops, addressed
by the bank bit and the local index {bank, 4 r + c}, and four temporaries.
The bank of the solve is called the active bank. Every word is written
through one of the ports listed below, from write data that is shared by all
words, and a word that no port selects keeps its value.

============ ================================================ ================
Write port   Data                                             Words per cycle
============ ================================================ ================
Port 0       Load value into the idle bank (1.0 or 0.0 for    1
             the eigenvectors), or the CORDIC x result into
             the active bank. The bank decides which.
Port 1       CORDIC y result                                  1
Exchange     XROW or XCOL source of each word                 16 or 32, active
                                                              bank only
============ ================================================ ================

A load and a CORDIC result never write the same bank in one cycle, and an
assertion checks it, because port 0 holds only one of them per bank. Should
two ports select one word, the CORDIC y result wins over x, x over the
exchange and the exchange over the load. A legal program never does this.

The exchange keeps a path of its own. Through the two ports XROW would take
8 cycles and XCOL 16, or about 2,000 cycles more per matrix at six sweeps,
and the solver interval of section 9 has no room for that. Its data is taken
once per local word from the active bank and shared by both banks.

The reads are listed below.

============ ================================================================
Read         Content
============ ================================================================
Operands     One quad of the active bank or the temporaries. The x and y
             items both come from it.
Result       A diagonal matrix word or any eigenvector word of either bank,
             by {bank, register}, for the unload. Other matrix words read as
             0.0. The request and the word are registered (section 6.6).
Links        First, third and last rows and columns of the active bank, and
             blocks 0 and 3 for the temporaries
============ ================================================================

6.5 PE position
---------------

Every PE is built from the same netlist, so one hardened PE can be placed at
all 16 positions. The position reaches a PE through its ports: ``i_row`` and
``i_col`` (type ``pe_index_t``) are tied to I and J at the instance, and the
edge PEs have some exchange and temporary inputs tied back to their own
outputs. The position-dependent inputs are listed below.

=================== ============================================================
Input               Connection
=================== ============================================================
i_row, i_col        I and J. They decode the class and, on a diagonal PE, the
                    1.0 loaded on the eigenvector diagonal. At I = 0 (J = 0)
                    the XROW (XCOL) write of local row (column) 0 is masked,
                    so it keeps its value.
i_row_from_up       Last row of PE (I-1, J), or the PE's own third row at I = 0
i_row_from_down     First row of PE (I+1, J), or the PE's own last row at I = 3
i_col_from_left     Last column of PE (I, J-1), or the PE's own third column at
                    J = 0
i_col_from_right    First column of PE (I, J+1), or the PE's own last column at
                    J = 3
i_temp_block        Block 0 of the PE itself on a diagonal PE, block 3 of PE
                    (I, I) on every other PE
=================== ============================================================

The PE registers its class, diagonal flag and first-row and first-column
flags from ``i_row`` and ``i_col`` in every clock, reset included, so the
decode and its fanout to the register write enables start from flops. A
hardened PE sees the tied ports as inputs, and without these registers its
worst routed path ran from them through a decode of fanout 157.

With these ties every row of the exchange table of section 6.2 is the same
inside the PE: new local 0 takes old local 2, new local 1 the up or left
input, new local 2 the down or right input and new local 3 old local 1.

6.6 PE boundary
---------------

Every PE is a macro of its own in the layout (section 11), so the signals
between the top and the PEs are registered on both sides. The sequencer
broadcast, the load and the result read are registered at the PE input
before any decode. The broadcast therefore reaches every PE one cycle after
it leaves the sequencer, and because every PE sees the same delay, each
operation keeps its timing against its own results and against its
neighbours.

A result read takes two cycles in the PE, one for the request and one for
the selected word. The top registers the 4-to-1 column select of each PE row
and then selects the row into the output FIFO register, so a read reaches
the FIFO input five cycles after it is issued. The unload counts all five
stages against the FIFO space, and it frees the bank once its last read has
passed the PE input register. An assertion in the PE checks that no write
reaches the bank being read in the cycle of the read.

The boundary is listed below, with the logic between each port and the
nearest register.

============================== ================================== ==================================
Ports                          Top side                           PE side
============================== ================================== ==================================
i_bus, i_dec_a, i_dec_v,       Sequencer register                 Input register
i_scale_a, i_scale_v
i_load_en, i_load_bank,        Register, the enable decoded per   Input register
i_load_index, i_load_value     PE before it
i_read_valid, i_read_bank,     Register                           Input register
i_read_index
o_read_value                   4-to-1 column select, register     Result register
o_theta, o_phi                 Wire to the PEs of the row or      Register
                               column
i_theta_lo, i_theta_hi,        Wire from the diagonal and helper  Angle registers, loaded by ANG
i_phi_lo, i_phi_hi             PEs
o_block0, o_block3             Wire to the PEs of the row         Active-bank select
i_temp_block                   Wire from the diagonal PE          2-to-1 select, temporaries
o_row_first, o_row_third,      Wire to the neighbour, or looped   Active-bank select
o_row_last, o_col_first,       back at the edge
o_col_third, o_col_last
i_row_from_up, i_row_from_down Wire from the neighbour            Exchange select of each word
i_col_from_left,
i_col_from_right
o_busy                         Read by assertions only            OR of the CORDIC stage valids
i_row, i_col                   Tied at the instance               Class decode, static
============================== ================================== ==================================

The exchange links and the temporary block have no register of their own.
XROW and XCOL move every word in one cycle from the old words of the
neighbours, and a register in the link would add a cycle to each exchange,
which the program would have to wait for. These links join neighbouring PEs
only, whose pins face each other across one channel, and they start at the
word registers behind one 2-to-1 select on the registered bank bit. That
select is the slowest output of the PE in synthesis (+959.5 ps of setup
slack at the slow corner, ``make synth UNIT=kr_jac_pe``), because the bank
bit fans out to every link bit.

7 Scale-factor correction
=========================

A CORDIC circular operation with N steps scales its result by
K(N) = prod over i < N of sqrt(1 + 2^-2i). The scale is not corrected after
each rotation. Instead the sequencer keeps two fractional logarithms, L_A for
the matrix and L_V for the eigenvectors, each an unsigned value with 26
fraction bits, starting at 0. The TRACK instruction at the start of each step
does::

  L_A = L_A + C2(N),  D_A = floor(L_A),  L_A = L_A - D_A
  L_V = L_V + C1(N),  D_V = floor(L_V),  L_V = L_V - D_V

where C1(N) and C2(N) are log2 K(N) and 2 log2 K(N) times 2^26, rounded to the
nearest integer. The right rotations of the matrix subtract D_A (1 or 2) from
the result exponent, and those of the eigenvectors subtract D_V (0 or 1).

After the last step the matrix carries the residual scale 2^L_A and the
eigenvectors 2^L_V. The SCALE instruction multiplies by 2^(1 - L) on the
CORDIC datapath and subtracts 1 from the exponent. Its initial angle is
floor((2^26 - L + 8) / 16), which is 1 - L in Q1.22.

8 Sequencer
===========

8.1 Instruction word
--------------------

The microcode RAM holds two banks of 512 words of 32 bits. The fields of a
word are given below.

====== ========= ==============================================================
Bits   Field     Meaning
====== ========= ==============================================================
31:28  OP        Operation, table of section 8.2
27:25  CLASS     PE classes that execute it: bit 25 diagonal, 26 helper, 27
                 plain
24     SYNC      Wait until every earlier write to the PE registers is done
23     ITER      Repeat count is N (i_iter) rather than REPEAT
22:18  REPEAT    Repeat count
17:14  QUAD      Register quad: 0 to 3 matrix blocks, 4 to 7 eigenvector blocks,
                 8 the temporary quad
13:12  PATTERN   Item pairing in the quad (a, b; c, d): 0 columns (a, c) and
                 (b, d), 1 rows (a, b) and (c, d), 2 (d, a) and (c, b), 3
                 (d, b) and (a, c)
11:10  ANGLE     Rotation angle: 0 theta_lo, 1 theta_hi, 2 phi_lo, 3 phi_hi
9:8    DEC       Exponent decrement: 0 none, 1 D_A, 2 D_V. For SCALE, 1 takes
                 L_A and 2 takes L_V
7:0    \-        Zero
====== ========= ==============================================================

Block q of the matrix or eigenvector quads holds local rows 2(q / 2) and
2(q / 2) + 1 and local columns 2(q mod 2) and 2(q mod 2) + 1 of the PE.

8.2 Operations
--------------

The operations are listed below. An operation holds issue for the number of
cycles given, and the next instruction issues in the cycle after.

==== ======= ========== =======================================================
OP   Name    Cycles     Action
==== ======= ========== =======================================================
0    WAIT    REPEAT     Nothing
1    ROT     2R         CORDIC rotation of both items
2    VEC     2R         CORDIC vectoring of both items
3    ADDSUB  2          x - y and x + y of both items
4    SCALE   2R         Scale correction of both items
5    LDT     1          Diagonal: temporary quad from block 0. Helper: from
                        block 3 of its diagonal PE
6    HALF    1          theta and phi from Z0 and Z1
7    ANG     1          Latch theta_lo, theta_hi, phi_lo, phi_hi from the buses
8    XROW    1          Row exchange of the matrix
9    XCOL    1          Column exchange of the matrix and eigenvectors
10   LOOP    1          Start a loop of REPEAT passes, or 15 x sweeps with ITER
11   ENDL    1          End of the loop body, back to the word after LOOP
12   END     1          End of the program, once every CORDIC result is written
13   TRACK   1          Update L_A, L_V, D_A and D_V
==== ======= ========== =======================================================

R is REPEAT, or N when ITER is set, and a CORDIC operation other than ADDSUB
needs R of 4 or more. One loop level is supported, and a loop count of 0 or 1
runs the body once. A SYNC
instruction waits until the results of every CORDIC operation issued before it
are written. The program must set SYNC on any instruction that reads a
register written by a CORDIC operation fewer than 2R + 9 cycles before it, and
on XROW, XCOL and LDT whenever a CORDIC result may still be in flight.

8.3 Assembler
-------------

Programs are assembled by rtl/jac/ucode/jasm.py into a hex image with one
word per line, which is loaded at word 0 of a bank. A source line holds the
operation name and then operands of the form key=value, with ``#`` starting a
comment. The operands are listed below. Fields not named are zero.

============ =================================================================
Operand      Field
============ =================================================================
on=          CLASS, any of d (diagonal), h (helper) and p (plain), or all
q=           QUAD, a0 to a3, v0 to v3 or t
pat=         PATTERN, cols, rows, prep or solve
ang=         ANGLE, theta_lo, theta_hi, phi_lo or phi_hi
dec=         DEC, a or v
r=           REPEAT, 0 to 31
n            ITER set
sync         SYNC set
============ =================================================================

The assembler rejects a program in which an instruction reads a register
group before an earlier CORDIC result lands there, for every N from 4 to 27.

8.4 Default program
-------------------

The default program is rtl/jac/ucode/jacobi.jas. Its step runs TRACK, then
LDT, ADDSUB, VEC and HALF on the diagonal and helper PEs, then ANG, the four
left and four right matrix rotations and the four eigenvector rotations in
every PE, and finally XROW and XCOL. After the last step, SCALE corrects the
two diagonal blocks of each diagonal PE and every eigenvector block.

9 Timing
========

The cycles of the default program were measured in the unit testbench and
are given below. The interval is the distance between the last result beats of
two matrices offered back to back, so loading and unloading are overlapped.
The interval at N = 22 is the largest of ``make jac_full`` with the
registered PE boundary of section 6.6, and the row at N = 20 was measured
before it.

=============================================== ==============================
Quantity                                        Cycles
=============================================== ==============================
One step at N = 22                              608 (26N + 36)
Interval per matrix, N = 22, six sweeps         55,057
Interval per matrix, N = 20, six sweeps         50,329
Budget                                          60,000
=============================================== ==============================

The default iteration count is N = 22. It meets both the accuracy target
(section 10.2) and the interval, and the table of section 10.2 also gives
the accuracy at N = 18 and N = 20.

10 Verification
===============

10.1 Tests
----------

The unit testbench is in dv/jac. The tests registered for CI are listed below.
Expected values come from double-precision arithmetic and numpy.linalg.eigh,
never from the design.

================ ==============================================================
Test             Check
================ ==============================================================
jac_cordic       4,000 random and 10 directed CORDIC operations of all four
                 kinds, with random step counts and exponent decrements,
                 against the real-number result of the operation
jac_pe           Load, angle solve, rotations, scale correction and both
                 exchanges in a diagonal, a plain and a helper PE, against
                 real-number results and the exchange table. Matrix words
                 off the diagonal are read from the links.
jac_accuracy     16 random matrices back to back with random input gaps and
                 output back-pressure, the accuracy limits of section 10.2 and
                 the interval budget. A reset is applied in the middle of the
                 first solve, with the second matrix waiting in the other
                 bank. The testbench offers a beat through the reset and
                 counts none, checks the handshake levels of section 3.5,
                 offers a beat in the first cycle after reset and then sends
                 every matrix again without reloading the microcode.
jac_reset_unload As jac_accuracy with four matrices and the reset in the
                 middle of the first result unload
jac_no_end       Four matrices on banks that hold 512 one-cycle WAIT words
                 and no END. Every result must return whole, with the
                 interval within the budget (section 3.2)
================ ==============================================================

10.2 Accuracy
-------------

The test matrices are Q diag(L) Q^T with a random orthogonal Q and a random
scale between 2^-20 and 2^20. L holds K = 1 to 3 source eigenvalues between
10 dB and 40 dB above a noise floor, and 16 - K noise eigenvalues within 1 %
of each other. In about a third of the matrices with two or more sources, two
source eigenvalues differ by at most 1e-4 of their value. A matrix passes when
every eigenvalue is within 2^-16 of the largest eigenvalue magnitude of
numpy.linalg.eigh, and the largest principal angle between the eigenvectors of
the 16 - K smallest eigenvalues and those of numpy.linalg.eigh is below
1e-3 rad. The full set of 1,000 matrices is run by ``make jac_full``, which
prints the worst figures. The results for six sweeps are given below.
The rows at N = 18 and N = 20 used 50 matrices with other seeds.

========== ========== ============================ =============================
N          Matrices   Worst eigenvalue error       Worst noise-subspace angle
========== ========== ============================ =============================
22         1,000      2.68e-6 (2^-18.5)            6.89e-5 rad
20         50         2.42e-6 (2^-18.7)            2.30e-5 rad
18         50         1.99e-6 (2^-18.9)            4.47e-5 rad
========== ========== ============================ =============================

11 Layout
=========

``kr_jac`` is laid out hierarchically, because the whole unit is too large
for one layout run. One PE is laid out and hardened as a macro, and the top
is then laid out with the 16 PEs placed as instances of that macro. Both runs
use the same flow configuration and SDC. The PE run comes first::

  make pnr UNIT=kr_jac_pe FILELIST=rtl/jac/kr_jac_unit.f ABSTRACT=1 NUM_CORES=3

With ``ABSTRACT=1`` the routed PE is also finished, and the flow writes its
abstract LEF, a Liberty timing model for each corner and its GDS. The PE
routes on M2 to M5 only, and its pins face the neighbours they connect to
(Karratha-RSP Synthesis, section 9.2). The top run then reads the views from
the work folder of the PE run (``build/pnr/kr_jac_pe``)::

  make pnr UNIT=kr_jac FILELIST=rtl/jac/kr_jac_unit.f MACROS=kr_jac_pe NUM_CORES=3

The PE is a black box in synthesis and a macro in every later step. A run
with ``MACROS`` stops at once if an abstract view is missing, and
``make synth`` takes the same setting. The results are listed below, with
slack in ps.

=========== ====== ================ ============= ============= ============= ============= ==========
Run         Cells  Synthesis setup  Routed WC     Routed WC     Routed BC     Routed BC     Outcome
                   (WC, BC)         setup         hold          setup         hold
=========== ====== ================ ============= ============= ============= ============= ==========
PE          21,925 +670.4, +907.4   +239.6        +23.9         +631.4        +25.1         Pass
Top         6,659  +511.6, +797.6   \-            \-            \-            \-            Stopped
=========== ====== ================ ============= ============= ============= ============= ==========

Both rows count cells after synthesis, the top with its 16 PEs and eight
register files as one cell each. Both runs were made on the RTL before the
PE boundary was registered (section 6.6), and neither has been repeated. The abstract generation and the macro
import work, as the top read the PE views, placed the array and built its
power grid. The top run was stopped in the repair after clock tree
synthesis, which reached -176.1 ps of setup slack at the slow corner
(-473.9 ps after placement). The worst paths are the result unload, from the read bank
register over the whole array, through the combinational result read of a
PE to ``o_read_value`` and the 16-way select into the output FIFO
(Karratha-RSP Synthesis, section 9.2). The read request and the result are
now registered in the PE and the select in the top (section 6.6), which
leaves a register at both ends of every wire of that path. No gate-level run
of the routed PE or of a hierarchical ``kr_jac`` netlist has been made.

12 Area
=======

12.1 PE
-------

The PE takes its array position on its ports (section 6.5), so one netlist
serves all 16 PEs. It is synthesized alone, which is also the netlist that
the layout of section 11 hardens, by::

    make synth UNIT=kr_jac_pe FILELIST=rtl/jac/kr_jac_unit.f

The PE runs are listed below. The first row is PE (1, 2) of the earlier
design, which took its position as parameters (``PARAMS="ROW 1 COL 2"``).
The third row is the PE whose result port reads only the diagonal matrix
words and the eigenvectors, and the last row the PE as built, with the
registered boundary of section 6.6. Slack is in picoseconds.

================================= ====== ========== ======= ===== ======== =========
PE                                Cells  Area (um2) Buffers Flops WC setup BC setup
================================= ====== ========== ======= ===== ======== =========
Position as parameters, PE (1, 2) 21,707 3,121      3,188   3,402 +631.6   \-
Position on ports, edge loopbacks 22,576 3,202.5    3,894   \-    +638.3   +892.2
Result read limited               21,925 3,117.8    3,789   3,402 +670.4   +907.4
As built, boundary registered     22,112 3,177.9    3,765   3,554 +855.9   +1,187.4
================================= ====== ========== ======= ===== ======== =========

The netlist of the last row passes ``make gls UNIT=kr_jac_pe``, which runs
it as PE (1, 2) in ``jac_pe`` (13,120 checks) and leaves reset from an
unknown state with ``o_busy`` known.

The banks hold four 2x2 blocks of the matrix and four of the eigenvectors
twice (64 words of 31 bits), and with temporaries and angles the PE has 2,300
flops outside the CORDIC (section 6.4). The boundary registers of section
6.6 add 152 more. Taking the CORDIC at the 5,075 cells
per PE of the hierarchical run of section 12.2, about 14,550 cells lie around
those flops, about 6 per flop. About 3,800 cells are buffers, likely because
the write selects fan out to 31 bits and the shared write data to 32 or 64
words.

12.2 Unit
---------

The flat run of the unit is made by::

    make synth UNIT=kr_jac FILELIST=rtl/jac/kr_jac_unit.f

With the registered PE boundary and position decode of section 6.6, and
``o_mat_ready`` and ``o_eig_valid`` driven from state only, it has 337,033
cells (50,983.1 um2), +723.8 ps of setup slack at the slow corner (+1,259.6
ps on the worst path from the reset input) and +1,312.8 ps at the fast one,
and +23.4 ps and +12.4 ps of hold slack. An earlier run, before the position
decode was registered, had 337,114 cells and +638.0 ps. The run before
the boundary was registered had 332,604 cells (50,164.5 um2) and +703.3 ps
at the slow corner. The worst path of the new run lies inside the CORDIC of
a PE, and the PE synthesized alone has +835.3 ps, so the lower slack of
the whole unit comes from its mapping, which moves by about 100 ps from one
netlist to the next (Karratha-RSP Synthesis, section 6). Its netlist leaves
reset from an unknown state with ``o_mat_ready`` and ``o_eig_valid`` known
(``make gls_reset UNIT=kr_jac``). The unit test on this netlist (``make
gls_test UNIT=kr_jac``) has not been run.

Synthesized with the PE as a black box, the top of ``kr_jac`` had 6,635
standard cells (991 flops), the eight fakeregfile_128x64 of the microcode RAM
and the 16 PE boxes, in 3,064 um2 of which 2,247 um2 are register files,
before the boundary was registered. It is timed with the abstract views of
the hardened PE in section 11, and has not been run again, because the PE
has not been hardened since. A hierarchical ``kr_jac`` of that RTL would
hold about 16 x 21,925 + 6,635 = 357,435 cells.

A hierarchical synthesis (``BUILD=build/hier SYNTH_HIERARCHICAL=1``) of the
unit before its PE banks were rebuilt had 525,418 cells and 65,974 um2. Its
rows outside the PE banks still hold and are listed below.

========================= ===== ====== ========== ====== ======
Module                    Count Cells  Area (um2) Flops  Macros
========================= ===== ====== ========== ====== ======
PE CORDIC datapath        16    81,196 12,900     17,680 0
Sequencer ``u_seq``       1     1,403  180        138    0
Microcode RAM             1     444    2,250      3      8
Top level                 1     4,862  658        850    0
========================= ===== ====== ========== ====== ======

The sequencer and microcode RAM are under 4 % of the area.
