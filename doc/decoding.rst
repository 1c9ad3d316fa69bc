Decoding data path
==================

This page fixes the arithmetic of everything between the sensed bits of a
codeword and the delivered data: the codeword layout, scrambling, LLR mapping,
the layered min-sum decoder and the checks in cl_post. The C reference model
implements exactly this page, and the RTL must match it bit for bit.

Codeword layout
---------------

The code is quasi-cyclic with circulant size Z (512 in the shipped build, 256
for fast tests). A codeword has N = 72Z bits, 9Z bytes. Bit i is bit (i mod 8)
of byte i/8, and column c holds bits cZ to cZ+Z-1.

.. list-table::
   :header-rows: 1

   * - columns
     - bytes (Z = 512)
     - content
   * - 0 to 63
     - 0 to 4,095
     - data (8Z bytes)
   * - 64
     - 4,096 to 4,159
     - metadata (Z/8 bytes)
   * - 65, bits 0 to 31
     - 4,160 to 4,163
     - CRC-32 of bytes 0 to 65Z/8-1, little-endian
   * - 65, bits 32 to Z-1
     - 4,164 to 4,223
     - shortened bits, always zero
   * - 66 to 71
     - 4,224 to 4,607
     - parity

The CRC is zlib's CRC-32 (reflected polynomial 0xEDB88320, initial value and
final XOR 0xFFFFFFFF). The payload that leaves the block (data, metadata) is
the first 65 columns, 65Z/8 bytes, 130 beats of 256 bits at Z = 512.

A non-zero entry of the base matrix with shift s at layer k and column c
connects check row r of layer k (r = 0 to Z-1) to bit (r + s) mod Z of column
c. The base matrix, the shifts and the processing order of each layer's
columns are generated into the package ``cl_code_pkg`` and the C header
``cl_code_z512.h``; the code design page describes them.

Scrambling
----------

Codewords are scrambled after encoding, over all N bits. The keystream comes
from a 32-bit LFSR with characteristic polynomial x^32 + x^22 + x^2 + x + 1::

   k[n+32] = k[n+22] ^ k[n+2] ^ k[n+1] ^ k[n]

The 32 bits k[0] to k[31] are the page seed (bit j of the seed is k[j]).
Bit i of codeword c of the page (c = 0 to 3) is XORed with k[c*N + i]. The
seed is formed from the page address::

   seed = ({die[5:0], block[15:0], page_type[1:0], 8'b0} ^ {20'b0, page[11:0]}) ^ 32'hA5A5_1ACE
   seed = (seed == 0) ? 1 : seed

The descrambler reaches the start of codeword c with a constant jump-ahead
matrix and then produces 256 keystream bits per cycle with two more constant
matrices (``CL_LFSR_JUMP``, ``CL_LFSR_STEP`` and ``CL_LFSR_OUT`` in the code
package), so no cycle is spent stepping.

Erased pages read as all ones. The loader counts the zero bits of the raw,
still scrambled read over all N bits. When the decode request asks for the
check and the count is below the ``ERASED_THRESHOLD`` register, the page is
erased and is not decoded.

LLR mapping
-----------

Every bit gets a 3-bit soft index {h, w1, w2} (h is the most significant bit).
h is the center read. w1 is the XOR of the reads at -1 and +1 soft step on the
page's read levels, and w2 the XOR of the reads at -2 and +2 steps. A hard
decode uses {h, 0, 0}, a 2-bit decode {h, w1, 0} and a 3-bit decode all three
bits.

The LLR table holds, for each die, page type and mode (hard, 2-bit, 3-bit),
eight signed 4-bit LLRs indexed by the soft index. A table LLR is the LLR of
the stored (scrambled) bit, positive meaning 0. Table values lie in -7 to +7;
a register write carrying -8 in any nibble is refused. The channel LLR of bit
i is then::

   L[i] = ks[i] ? -table[index[i]] : table[index[i]]

where ks[i] is the keystream bit. The shortened bits (column 65, bits 32 to
Z-1) are pinned to L = +7 whatever was read. Channel LLRs therefore lie in -7
to +7.

Default table contents (used for every die and page type until software
writes an entry):

.. list-table::
   :header-rows: 1

   * - mode
     - index 0 to 7 ({h, w1, w2} = 000 to 111)
   * - hard
     - +4, +4, +4, +4, -4, -4, -4, -4
   * - 2-bit
     - +6, +6, +2, +2, -6, -6, -2, -2
   * - 3-bit
     - +7, +4, +1, +1, -7, -4, -1, -1

Layered min-sum decoder
-----------------------

Signed values are two's complement. sat(x, m) clamps x to the range -m to +m.
The sign of a value is 1 when it is negative, so zero has sign 0 and the hard
decision of a value v is (v < 0).

.. list-table::
   :header-rows: 1

   * - quantity
     - width
     - range
   * - channel LLR L
     - 4 bits
     - -7 to +7
   * - APP value P
     - 7 bits
     - -63 to +63
   * - variable-to-check value Q
     - 7 bits
     - -63 to +63
   * - stored magnitudes min1, min2
     - 6 bits
     - 0 to 47 (after normalization)
   * - min1 index
     - 6 bits
     - position of the edge in its layer, 0 to 46
   * - check message R
     - 7 bits
     - -47 to +47

A decode runs as follows.

1. Initialization. P[i] = L[i] for every bit. Every check message of the
   first iteration is taken as zero.

2. Iteration. Layers 0 to 5 are processed in order. Within layer k the edges
   are visited in the generated order (``CL_EDGE_COLUMN`` from
   ``CL_LAYER_START[k]``). For the edge at position p with column c and shift
   s, check row r of the layer sees bit b = cZ + ((r + s) mod Z).

3. Phase 1 of layer k, for every edge p and row r::

      Q[p][r]  = sat(P[b] - R_old[k][p][r], 63)
      mag      = |Q[p][r]|                        (0 to 63)
      if mag < min1:  min2 = min1, min1 = mag, index = p
      else if mag < min2:  min2 = mag
      sign_product ^= sign(Q[p][r])

   min1 and min2 start at 63 and index at 0 for each row. Ties keep the
   earlier edge as min1. R_old is zero in the first iteration, and otherwise
   the message that layer k produced in the previous iteration, rebuilt from
   the stored compressed form (below).

4. Normalization. The factor is 3/4, rounded down::

      norm(m) = (m + 2m) >> 2

   so norm(63) = 47. The row stores min1n = norm(min1), min2n = norm(min2),
   the index, the sign product, and sign(Q[p][r]) for every edge.

5. Phase 2 of layer k, for every edge p and row r::

      mag      = (p == index) ? min2n : min1n
      sign     = sign_product ^ sign(Q[p][r])
      R[p][r]  = sign ? -mag : mag
      P[b]     = sat(Q[p][r] + R[p][r], 63)

   The stored form of the message is exactly these fields, so R_old of the
   next iteration is rebuilt with the same two lines from the stored min1n,
   min2n, index, sign product and edge sign.

6. Early termination. For each layer the decoder checks, for every row, that
   the XOR of the hard decisions of the P values read in phase 1 is zero (the
   row parity). It also checks, for every P written in phase 2, that its hard
   decision equals the hard decision of the P value read for that edge in
   phase 1. An iteration in which every row of all six layers passes and no
   written P changed its hard decision is the last one: the decode stops
   converged at the end of that iteration. Otherwise a new iteration starts,
   up to the iteration limit (register ``ITER_LIMIT``, 1 to 20, default 20),
   after which the decode stops unconverged.

7. The iteration count is the number of iterations run, 1 to the limit. The
   result of a decode is the hard decision of the final P of every bit, the
   iteration count and the converged flag.

Because no hard decision changes in a converged iteration, the hard decisions
that each layer checked are the final ones, so a converged decode always has
a zero syndrome. The reverse does not hold: a decode that reaches a zero
syndrome without a quiet iteration runs on, and a decode at the limit may
still have a zero syndrome. cl_post decides by its own syndrome check.

Memory errors
-------------

The LLR banks and the engine memories carry SECDED (Architecture page,
SECDED). A single-bit error is corrected on the read and changes nothing in
the result, which stays bit-exact with the C model. A double-bit error in a
word that the decode uses ends it. The result then has ``mem_error`` set and
names the memory, carries no decisions, and its iteration count is the
iteration of the failing read plus one, so 0 for an LLR bank word found
during initialization. For a word written in iteration i (counted from 0)
the decode stops in the first iteration that reads it again. If the model's
decode ends before that iteration, the result is the clean one, except for
an APP word, which the engine reads once more before the output and reports
with the model's iteration count.

For example, with the code order of the Code design page the first APP write
of iteration i is column 0 in layer 0, which layer 1 reads in the same
iteration, so a double-bit error injected there stops the decode with i + 1
iterations. An error in the first edge sign or compressed row written in
iteration i is read in iteration i + 1 and gives i + 2 iterations, or the
clean result when the decode runs only i + 1.

Checks in cl_post
-----------------

cl_post receives, per column, the Z decoded bits and the Z channel hard
decisions (the hard decision of L). It computes, independently of the
engine:

* the syndrome of the decoded codeword over all 6Z checks,
* the CRC-32 of the payload and its comparison with the CRC field,
* that every shortened bit is zero,
* the corrected-bit count, the number of bits where the decoded bit differs
  from the channel hard decision, over all N bits.

.. list-table::
   :header-rows: 1

   * - syndrome
     - CRC and shortened bits
     - outcome
   * - zero
     - match, all zero
     - delivered (payload written to the descriptor's output address)
   * - zero
     - mismatch, or a shortened bit set
     - miscorrection, the step fails
   * - non-zero
     - any
     - the step fails with reason ITER_LIMIT

A decode that the engine reports converged always has a zero syndrome; cl_post
still checks it, and a converged decode with a non-zero syndrome is logged as
an internal error and fails the step.
