Code design
===========

The decoder runs a quasi-cyclic LDPC code of our own. Its base matrix has 6
block rows, which are the decoder layers 0 to 5, and 72 block columns of
circulant size Z (512 in the shipped build, 256 for fast tests). Columns 0 to
65 carry information and columns 66 to 71 carry parity. Every information
column has weight 4 and the parity section is an 802.11n-style dual diagonal,
so the matrix holds 277 circulants: 46 in every layer except layer 3, which
has 47.

A circulant with shift s at layer k and column c connects check row r of that
layer (r = 0 to Z-1) to bit (r + s) mod Z of the column, which is codeword bit
cZ + ((r + s) mod Z). For example, with Z = 512 a shift of 500 at column 2
connects check row 20 to codeword bit 2 x 512 + 8 = 1,032.

Every table in this page comes from ``dv/code/cl_code_design.py``, which also
writes the SystemVerilog package, the C header and the test codewords.

Row patterns
------------

Information column c uses pattern a = c mod 3, which places its four
circulants in layers a, a+1, a+3 and a+4 (mod 6).

.. list-table::
   :header-rows: 1

   * - pattern
     - layers
     - columns
   * - 0
     - 0, 1, 3, 4
     - 0, 3, 6, ..., 63
   * - 1
     - 1, 2, 4, 5
     - 1, 4, 7, ..., 64
   * - 2
     - 2, 3, 5, 0
     - 2, 5, 8, ..., 65

Each pattern covers two pairs of opposite layers (k and k+3), and two
neighbouring layers share exactly one pattern. Layer k therefore shares 22
information columns with layer k+1 and another 22 with layer k-1, and no
information column of a layer is shared with both neighbours. No parity
circulant is shared with both neighbours either.

.. list-table::
   :header-rows: 1

   * - column
     - circulants (layer: shift)
   * - 66
     - 0: 1, 3: 0, 5: 1
   * - 66 + j (j = 1 to 5)
     - j-1: 0, j: 0

Column 66 at layer 3 is the only circulant whose column appears in neither
neighbouring layer.

Base matrix
-----------

The shifts for Z = 512 are listed below in six groups of 12 columns, with
``-`` for an empty block. The Z = 256 shifts are in
``dv/model/cl_code_z256.h`` (``CL_BASE_SHIFT``).

=====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====
layer      0      1      2      3      4      5      6      7      8      9     10     11
=====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====
    0    286      -    373     10      -    246    494      -    499     78      -    421
    1    465    135      -    190    396      -    496    204      -    282    346      -
    2      -    136    194      -    395    400      -    381    318      -    140    447
    3    286      -    195    369      -    248    342      -    192    435      -    472
    4    465    469      -    368     64      -    344     51      -    284    370      -
    5      -    136     16      -    242     68      -    408    346      -    165    291
=====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====

=====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====
layer     12     13     14     15     16     17     18     19     20     21     22     23
=====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====
    0     31      -     17    437      -    450    198      -    441    319      -    456
    1    234    396      -    486    385      -    426    184      -    447    105      -
    2      -    240     13      -    180    477      -    339    391      -    261    166
    3    386      -    401    460      -    120    401      -    161    168      -    416
    4    363    266      -    335    414      -    479    315      -    220    492      -
    5      -    393    398      -    436    347      -    262    363      -    387    254
=====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====

=====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====
layer     24     25     26     27     28     29     30     31     32     33     34     35
=====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====
    0    401      -    208    125      -    486     99      -    267    205      -    223
    1    475    135      -     20    275      -    288    371      -    431    254      -
    2      -     62    488      -    297    456      -    366    415      -    225     15
    3    374      -    438    123      -    405    400      -    189     43      -    448
    4    505    498      -    231     92      -     46    291      -    380    276      -
    5      -    212    504      -     43    410      -    474    364      -    374    354
=====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====

=====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====
layer     36     37     38     39     40     41     42     43     44     45     46     47
=====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====
    0     17      -    364     60      -    272     60      -    179    386      -    201
    1    448    139      -    157    167      -    220     69      -    497    176      -
    2      -    438    469      -     30    139      -    318    209      -    464    322
    3    442      -    336    126      -    202    268      -    141    220      -    237
    4     12     10      -     79     80      -    388      7      -      8    139      -
    5      -    391     88      -    392    147      -    141    504      -    349    461
=====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====

=====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====
layer     48     49     50     51     52     53     54     55     56     57     58     59
=====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====
    0     14      -    210    132      -    352    136      -    116    509      -      0
    1     35      2      -    297    282      -     17    134      -     92    459      -
    2      -     73    218      -    237    294      -    155    289      -    158    367
    3    337      -    255     46      -    204    411      -    120    193      -    325
    4    251     90      -    437     46      -    124    446      -    263    418      -
    5      -     44      9      -    141     32      -    322    284      -    478    318
=====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====

=====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====
layer     60     61     62     63     64     65     66     67     68     69     70     71
=====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====
    0    243      -    310      5      -    111      1      0      -      -      -      -
    1    200    296      -    136    109      -      -      0      0      -      -      -
    2      -    508    473      -     75    489      -      -      0      0      -      -
    3     84      -    245    276      -    277      0      -      -      0      0      -
    4    489     38      -    298    299      -      -      -      -      -      0      0
    5      -     77    235      -     25    221      1      -      -      -      -      0
=====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====  =====

The information shifts are designed in two steps. A seeded greedy search
(seed 8, the best of seeds 1 to 10 at Z = 512) places the columns in index
order. For each new column the script tries every value of two of its three
shift differences against 64 candidates for the third, and keeps the choice
that closes the fewest 4-cycles, then the fewest 6-cycles, then removes the
fewest difference values that later columns could still use. A final pass
moves single shifts of the columns that still close a 6-cycle. This takes
about 10 to 30 seconds and leaves 30 closed block 6-cycles at Z = 512.

At Z = 512 the greedy shifts are then refined by ``dv/code/cl_girth_search.c``.
It takes one information column at a time out of its cycle histograms and
places it again at the best of all 512^3 relative shifts of its four rows,
with a random choice among equal placements. With probability 0.05 any
placement up to one cycle worse than the best is allowed, so the search can
leave a plateau. Seed 41 reaches 26 closed 6-cycles at move 551, and the
script reruns exactly those 552 moves with ``--refine``. Because the rerun
compiles and runs C code, the result is stored in ``dv/code/cl_shifts_z512.txt``
and the script reads it from there otherwise. The Z = 256 shifts are the
greedy ones.

Girth
-----

A block cycle of length 2m closes in the expanded graph when the alternating
sum of its shifts is 0 mod Z, and it then gives Z cycles of length 2m. The
script enumerates every block 4-cycle (two layers, two columns) and every block
6-cycle (three layers, three columns) and counts the closed ones. It then
confirms the result on the expanded Tanner graph with a breadth-first search
from node 0 of each of the 72 columns. Every cycle can be rotated onto one of
these roots, so the shortest cycle found is the girth, and the number of
6-cycles through each root must equal the block count for that column.

.. list-table::
   :header-rows: 1

   * - Z
     - closed block 4-cycles
     - closed block 6-cycles
     - 6-cycles in the expanded graph
     - girth
   * - 512
     - 0
     - 26
     - 13,312
     - 6
   * - 256
     - 0
     - 402
     - 102,912
     - 6

The target girth of 8 is not met at either size. The base graph has 340,187
block 6-cycles, and a random choice of shifts closes about 1/Z of them (664 at
Z = 512). The greedy search brings that down to 30 at Z = 512 and 402 at
Z = 256, and the column placement search to 26 at Z = 512. We found no
assignment without a closed 6-cycle, and the figures below explain why we do
not expect one with this base graph at Z = 512.

On average a circulant lies on about 7,400 block 6-cycles (340,187 cycles of
6 circulants each, over 277 circulants). If one shift is moved while the
others stay, each of those cycles closes at exactly one of its 512 values, so
a value closes about 14 cycles on average. The 26 closed cycles of our shifts
come to about 0.6 per circulant, which is very far from random, but the count
rises to the average as soon as a single shift is moved. The searches we ran
on top of the greedy shifts at Z = 512 were:

.. list-table::
   :header-rows: 1

   * - search
     - length
     - closed 6-cycles
   * - single shifts, heat bath, temperature 0.6 and 0.5 down to 0.12 (two seeds)
     - stopped after 1,080,000 of 1,200,000 moves
     - ended at 59 and 54, never below the start of 30
   * - single shifts, heat bath, temperature 0.3 down to 0.15 and fixed at 0.22
     - 700,000 moves each
     - 29 in both
   * - whole-column placement, best placement only (two seeds)
     - stopped after about 3 minutes
     - 27 and 28
   * - whole-column placement, one cycle of slack with probability 0.05 and 0.2
     - stopped after about 7 minutes
     - 26 in both, at moves 551 and 18,132

Every run started from the greedy design, and none improved during the
second half of its run. Annealing from a higher temperature loses the
structure that the greedy search builds into the shifts and freezes well
above it. The row patterns were kept, so the
layer order and the stall table below are unchanged. Girth 8 at Z = 512 would
still need an algebraic construction that we do not have, a larger Z or a
lower column weight.

Rank
----

The parity part must be invertible so that the 6Z parity bits are fixed by the
information bits, and H must have rank 6Z.

.. list-table::
   :header-rows: 1

   * - check
     - Z = 512
     - Z = 256
   * - expanded parity part (6Z x 6Z), packed GF(2) elimination
     - 3,072
     - 1,536
   * - expanded H (6Z x 72Z), packed GF(2) elimination
     - 3,072
     - 1,536
   * - expanded parity part, galois
     - not run
     - 1,536
   * - 0/1 base pattern and its parity part, galois
     - 6 and 6
     - 6 and 6

The last row is an independent argument. For Z a power of two the circulants
form the local ring GF(2)[x]/(x+1)^Z, so a block matrix has full row rank
exactly when its pattern with every circulant set to 1 has full rank over
GF(2).

Encoding
--------

Encoding is systematic. Let P^s be the circulant with shift s, so that
(P^s u)[r] = u[(r + s) mod Z], and let u_c be information column c. For each
layer we first form the sum of its information circulants,
λ_k = Σ_c P^s(k,c) u_c. Parity column 66 + j is called p_j.

1. Adding all six layers cancels every dual-diagonal column and leaves
   P^1 + I + P^1 = I for column 66, so p_0 = λ_0 + ... + λ_5.
2. Layer 0 gives p_1 = λ_0 + P^1 p_0.
3. Layer j (j = 1 to 4) gives p_(j+1) = λ_j + p_j, with p_0 added at layer 3.

Layer 5 is then satisfied by construction. The script checks H c = 0 with a
separate edge-list syndrome on eight random information words and on the test
codewords, and checks that a single flipped parity bit is caught.

Test codewords
--------------

``dv/tests/cases/codewords_z512.hex`` and ``codewords_z256.hex`` hold four
codewords each, one per line, as hex of the 9Z bytes in byte order and before
scrambling. Data and metadata are random from a fixed seed, codeword 1 has
all-zero data, and every codeword carries its CRC-32 and zero shortened bits.
The C encoder must reproduce these files.

Descrambler constants
---------------------

The package also carries the descrambler matrices for x^32 + x^22 + x^2 + x + 1,
which galois confirms is primitive. Each entry is a 32-bit mask, and the output
bit is the parity of the mask ANDed with the LFSR state. ``CL_LFSR_OUT`` gives
the 256 keystream bits of a beat, ``CL_LFSR_STEP`` moves the state 256 bits on
and ``CL_LFSR_JUMP[k]`` maps the page seed to the state at the start of
codeword k. The script checks every beat of all four codewords against a
bit-serial LFSR for three seeds.

Layer order and stalls
----------------------

The engine reads the circulants of each layer in a fixed order. We put the
columns shared with the next layer first and those shared with the previous
layer last, both groups in ascending column order. The same set then sits at
the start of layer k and at the end of layer k+1 in the same order. A column
written from position p of layer k is read again at position 23 + p of layer
k+1 (24 + p when layer k+1 is layer 3), which gives every write about 23
cycles of slack.

.. list-table::
   :header-rows: 1

   * - layer
     - edges
     - first (shared with next)
     - middle
     - last (shared with previous)
   * - 0
     - 46
     - pattern 0, 67
     -
     - pattern 2, 66
   * - 1
     - 46
     - pattern 1, 68
     -
     - pattern 0, 67
   * - 2
     - 46
     - pattern 2, 69
     -
     - pattern 1, 68
   * - 3
     - 47
     - pattern 0, 70
     - 66
     - pattern 2, 69
   * - 4
     - 46
     - pattern 1, 71
     -
     - pattern 0, 70
   * - 5
     - 46
     - pattern 2, 66
     -
     - pattern 1, 71

The package lists the edges in this order (``CL_EDGE_COLUMN``,
``CL_EDGE_SHIFT``, ``CL_EDGE_POSITION``) together with per-edge flags:
``CL_EDGE_NEXT_SHARED`` (the next layer reads the column again),
``CL_EDGE_PREVIOUS_SHARED`` (the previous layer wrote it), ``CL_EDGE_LAST``
and ``CL_EDGE_LAYER``.

The stall figures come from a cycle model of one engine. Reads run one per
cycle through layers 0 to 5 and wrap to layer 0. A read of a column waits
until the cycle after the pending write of that column by any earlier layer.
The writes of a layer go out in the read order, one per cycle, and the first
one is issued at the later of D cycles after the last read of the layer and
one cycle after the last write of the previous layer. D is therefore the
read-to-write latency of the last column of a layer, including the min-finder
completion. The table gives the steady state after several iterations. The
last column counts the columns read but not yet written at the worst cycle,
which bounds the Q FIFO depth.

.. list-table::
   :header-rows: 1

   * - D
     - stall cycles per iteration
     - cycles per iteration
     - columns in flight (peak)
   * - 4
     - 0
     - 277
     - 50
   * - 5
     - 0
     - 277
     - 51
   * - 6
     - 0
     - 277
     - 52
   * - 7
     - 0
     - 277
     - 53
   * - 8
     - 0
     - 277
     - 54
   * - 9
     - 0
     - 277
     - 55
   * - 10
     - 0
     - 277
     - 56
   * - 11
     - 0
     - 277
     - 57
   * - 12
     - 0
     - 277
     - 58
   * - 13
     - 0
     - 277
     - 59
   * - 14
     - 0
     - 277
     - 60
   * - 15
     - 0
     - 277
     - 61
   * - 16
     - 0
     - 277
     - 62
   * - 17
     - 0
     - 277
     - 63
   * - 18
     - 0
     - 277
     - 64
   * - 19
     - 0
     - 277
     - 65
   * - 20
     - 0
     - 277
     - 66
   * - 21
     - 0
     - 277
     - 67
   * - 22
     - 0
     - 277
     - 68
   * - 23
     - 1
     - 278
     - 69
   * - 24
     - 5
     - 282
     - 70

The order is stall-free up to D = 22. The 47-edge layer costs no read cycle
in this model, but it pushes the write stream of layer 4 one cycle later, and
that cycle is what ends the stall-free range at 22 rather than 23. Note that
the peak in flight is 47 + D - 1, so a 64-entry Q FIFO that pops at the write
covers D up to 18.

Floating-point decoders
-----------------------

``dv/code/cl_bp_float.py`` decodes random codewords of the same H with a
layered sum-product decoder and a layered normalized min-sum decoder for
several factors, up to 20 iterations, with the shortened bits pinned. The hard
input is a binary symmetric channel. The 3-bit soft input is BPSK in Gaussian
noise set for the given raw BER, read at the hard level and at offsets of
0.5 and 1.0 noise sigma on either side, with exact LLRs per region.

.. list-table:: Frame errors in 100 frames (mean iterations), Z = 512
   :header-rows: 1

   * - decoder
     - hard, 0.36 %
     - hard, 0.60 %
     - soft, 0.80 %
     - soft, 1.39 %
   * - sum-product
     - 0 (3.1)
     - 7 (8.1)
     - 0 (2.6)
     - 0 (6.3)
   * - min-sum, 0.625
     - 0 (3.8)
     - 20 (11.3)
     - 0 (2.9)
     - 0 (8.3)
   * - min-sum, 0.6875
     - 0 (3.6)
     - 9 (10.3)
     - 0 (2.8)
     - 0 (7.5)
   * - min-sum, 0.75
     - 0 (3.6)
     - 10 (10.4)
     - 0 (2.7)
     - 0 (7.3)
   * - min-sum, 0.8125
     - 0 (3.7)
     - 19 (11.3)
     - 0 (2.7)
     - 3 (7.9)
   * - min-sum, 0.875
     - 0 (4.0)
     - 33 (13.6)
     - 0 (2.7)
     - 9 (9.6)
   * - min-sum, 1
     - 100 (20.0)
     - 100 (20.0)
     - 0 (2.8)
     - 86 (18.9)

The table was measured with the greedy shifts, before the column placement
search changed 18 circulants in 8 columns at Z = 512. The raw BER columns are
measured on the channel output, and every decoder saw the same frames. No decoder converged to a wrong codeword. At the required
operating points (0.35 % hard, 0.8 % soft) every normalized decoder corrected
all 100 frames, which only bounds the frame error rate to a few percent. Near
the threshold a factor of 0.75 or 0.6875 is the best of the min-sum factors
and loses a few frames to sum-product on hard input, so we keep 0.75, which is
a shift and an add. Plain min-sum fails every hard-input frame even at 0.35 %.

Commands
--------

The script needs numpy and galois. The figures in this page were produced by::

   python3 -m venv build/venv
   build/venv/bin/pip install numpy galois
   build/venv/bin/python dv/code/cl_code_design.py --z 512 \
       --out-sv rtl/pkg/cl_code_pkg_z512.sv --out-c dv/model/cl_code_z512.h \
       --cases dv/tests/cases/codewords_z512.hex
   build/venv/bin/python dv/code/cl_code_design.py --z 256 \
       --out-sv rtl/pkg/cl_code_pkg_z256.sv --out-c dv/model/cl_code_z256.h \
       --cases dv/tests/cases/codewords_z256.hex
   build/venv/bin/python dv/code/cl_bp_float.py --frames 100
   build/venv/bin/python dv/code/cl_bp_float.py --frames 100 --hard-ber 0.006 --soft-ber 0.014

The stored Z = 512 shifts were written by the first command with
``--refine`` added, which compiles the search with ``cc -O2`` under
``build/code`` and takes a few seconds more. With ``--check`` the design
script writes nothing and exits non-zero when a
committed table differs from the design or any check fails.
