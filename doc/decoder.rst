==============================
Kouvola-SCL Decoder Algorithm
==============================

1 Overview
==========

Each decoder core runs a CRC-aided successive-cancellation list decoder with list size L = 8 or
L = 16, chosen per decode by the descriptor's LIST field, on one polar codeword of length N = 2^n, with 32 <= N <= 512 for DCI and PBCH and 32 <= N <= 1,024
for a UCI segment. The decoder walks the code tree depth first and stops at special nodes
(Fast-SSC style), so a decode is a sequence of f and g steps and node operations. This document
fixes the arithmetic, the node rules, the list management and the CRC check exactly, because the
reference model must reproduce every decision and every metric of the hardware. Code construction
and rate recovery are given in section 9 and section 10, section 11 gives what differs for UCI,
and section 12 gives how a core runs L = 16 on the datapath of L = 8.

2 Notation
==========

The codeword is x = u G_N with G_N the n-fold Kronecker power of [[1, 0], [1, 1]], so
x_j is the XOR of u_i over every i whose binary index covers j. Bit 0 maps to a positive LLR.
A node at stage s covers 2^s consecutive leaves (u positions), the root is at stage n and a leaf
at stage 0. A node's LLR vector alpha has 2^s entries and its partial-sum vector beta has 2^s
bits.

For a node with alpha of length 2S, the children are computed as follows.

.. code-block:: text

   left  child   alpha_L[i] = f(alpha[i], alpha[i+S])                 i = 0 .. S-1
   right child   alpha_R[i] = g(alpha[i], alpha[i+S], beta_L[i])
   combine       beta[i] = beta_L[i] xor beta_R[i],   beta[i+S] = beta_R[i]

3 Fixed Point
=============

The arithmetic is defined below. sat127 clamps to the range -127 .. +127.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Rule
   * - Channel LLR
     - 6-bit input clamped to -31 .. +31 (the value -32 becomes -31)
   * - Internal LLR
     - 8 bits, symmetric saturation, -127 .. +127
   * - f(a, b)
     - sign(a) sign(b) min(abs(a), abs(b)), where sign(0) = +1
   * - g(a, b, beta)
     - sat127(b + a) if beta = 0, sat127(b - a) if beta = 1
   * - Hard decision
     - h(alpha) = 1 if alpha < 0, else 0 (alpha = 0 decides 0)
   * - Path metric
     - 11-bit unsigned, every addition saturates at 2047
   * - Penalty sums
     - Computed exactly, then saturated at 2047 before they are added to a metric
   * - Absolute offset
     - 16-bit unsigned, saturating at 65535

No internal LLR is ever -128, because the channel LLRs are clamped and every f and g output
saturates. The core takes LLR magnitudes as 7-bit values in its node statistics and relies on
this, and its checkers assert it at the channel buffer and at every PE output.

4 Node Types
============

The frozen mask is reduced to one type per tree node. A node is examined from the root down and
the first rule that applies, in the order of the table, decides its type. A node that matches no
rule is split into its two children.

.. list-table:: Node types and size limits
   :header-rows: 1

   * - Type
     - Leaf pattern
     - Sizes
   * - Rate-0
     - all leaves frozen
     - any size, 1 .. N
   * - Rate-1
     - all leaves information
     - 1 .. 8
   * - Repetition
     - only the last leaf information
     - 2 .. 32
   * - Single parity check (SPC)
     - only the first leaf frozen
     - 4 .. 8

A node of a special type above its size limit is split like an ordinary node. A single
information leaf is a rate-1 node of size 1 and a single frozen leaf is a rate-0 node of size 1.
A node of size 2 whose first leaf is frozen and second is information is a repetition node.

5 List Management
=================

5.1 Paths and slots
-------------------

The list has L slots, 0 to L - 1. At the start only slot 0 is live, with metric 0, offset 0 and the CRC state
of section 7. A split offers two candidates for every live slot l, with candidate index 2l + b.
Candidates of slots that are not live do not exist.

The meaning of b depends on the node. For a repetition node b is the value of the information
bit. For a rate-1 or SPC split b = 0 keeps the path's current word and b = 1 applies the flip of
that split.

5.2 Selection
-------------

Each candidate metric is the saturating sum of its parent's metric and its penalty. A candidate c
outranks a candidate d when its metric is smaller, or when the metrics are equal and c < d. The
rank of c is the number of existing candidates that outrank it, and the candidates of rank 0 to
L - 1 survive.

5.3 Slot assignment
-------------------

Survivors are assigned slots in ascending candidate index. A survivor that is the first survivor
of its parent slot l (candidate 2l, or candidate 2l + 1 when 2l did not survive) keeps slot l.
Every other survivor takes the lowest slot that is not yet assigned and whose parent produced no
survivor or was not live. A surviving copy inherits its parent's partial sums, decided bits, CRC
accumulator, RNTI consistency mask and failure flag before the split's own decisions are applied.

5.4 Rebasing
------------

After every metric update of the live paths (after each split and after each rate-0 node) the
smallest live metric m is subtracted from every live metric and m is added to the 16-bit
saturating offset. The offset is therefore the absolute metric of the best path, and the absolute
metric of path l is offset + metric(l), saturated at 65535.

6 Node Operations
=================

Let alpha be the node's LLR vector of size S on one path, h_i = h(alpha_i) and a_i = abs(alpha_i).
Penalties are per path.

6.1 Rate-0
----------

The word is all zero. The penalty is the sum of a_i over the positions with alpha_i < 0. There is
no split.

6.2 Repetition
--------------

One split. Candidate b = 0 is the all-zero word with penalty sum(a_i, alpha_i < 0). Candidate
b = 1 is the all-one word with penalty sum(a_i, alpha_i > 0). The decided information bit is b.

6.3 Rate-1
----------

The starting word is x = h with no penalty. The positions are ordered by ascending a_i, lower
index first on ties, giving p_0, p_1, ... The node makes min(L - 1, S) splits in that order. Split
j offers, for every live path, b = 0 (keep, penalty 0) and b = 1 (flip x at p_j, penalty a at
p_j). The splits are applied one after the other, each with its own selection, slot assignment
and rebasing. Note that the order p is computed once per path from that path's alpha, so two
paths can flip different positions in the same split.

6.4 Single parity check
-----------------------

The starting word is x = h. Let p_0, p_1, ... be the positions in ascending a_i order, lower index
first on ties. If the XOR of h is 1, x at p_0 is flipped and a at p_0 is added to the metric
before any split. The node then makes min(L, S) - 1 splits over p_1, p_2, ... Split j offers b = 0
(keep, penalty 0) and b = 1, which flips x at p_j and at p_0 with penalty

.. code-block:: text

   a[p_j] + a[p_0]   if x[p_0] = h[p_0] before the flip
   a[p_j] - a[p_0]   if x[p_0] != h[p_0] before the flip

which is never negative because a[p_j] >= a[p_0]. Every candidate keeps even parity. The starting
penalty is applied with its own rebasing step before the first split.

6.5 Decided bits
----------------

When a node ends, its word x gives the node's u bits as u = x G_S (G_S is its own inverse), and
the node's beta is x. The information bits among them are decided in ascending leaf order and pass
to the CRC state of section 7 in that order.

7 CRC and RNTI Check
====================

7.1 Payload and CRC bits
------------------------

For DCI the CRC24C of 3GPP TS 38.212 section 5.1 is computed over 24 ones followed by the payload
a_0 .. a_{A-1}. The CRC bits p_0 .. p_23 (p_0 is the coefficient of x^23 of the remainder) are
appended, and p_8 .. p_23 are XORed with the RNTI, most significant bit first. K = A + 24. The
input interleaver of section 5.3.1.1 places these K bits on the information positions in
ascending order.

7.2 Accumulator
---------------

Each path keeps a 24-bit accumulator. Bit 23 corresponds to p_0. It starts at the seed, the CRC of
24 ones followed by A zeros. Payload bit i decided as 1 XORs the column x^(24 + A - 1 - i) mod g(x)
into it. PBCH uses a zero seed and no prefix.

7.3 Distributed check
---------------------

The interleaver places every CRC bit after all payload bits that its column depends on, so the
accumulator bit is final when a CRC bit is decided. When CRC bit p_j is decided with value v on a
path:

* for j < 8, the path fails if v differs from accumulator bit 23 - j;
* for j >= 8, the implied RNTI bit 15 - (j - 8) is v xor accumulator bit 23 - j, and every RNTI
  table entry whose bit differs is cleared from the path's 16-bit consistency mask. The path fails
  when the mask becomes empty.

The mask starts as the group's RNTI select mask. PBCH checks all 24 bits as unmasked. A failed path
stays in the list and competes on metric like any other path.

A rate-1 or SPC node can decide payload bits and CRC bits together. Every CRC bit of a node is
checked against the accumulator after all payload bits of that node have been added. This gives
the same result as checking in leaf order, because a payload bit that follows CRC bit p_j in the
node has a zero in bit 23 - j of its column.

7.4 Early termination
---------------------

With early termination enabled, the decode ends as soon as every live path has failed, and every
member receives CRC_EARLY_STOP. The check is made after each node, including the last one, so a
decode whose live paths have all failed at the end also reports CRC_EARLY_STOP. The check is
also made after every bit decision inside a node, because the set of live paths changes there
while a path's failure flag changes only at node boundaries, so a decode can end inside a rate-1
or single-parity-check node (for example when every surviving copy after a split descends from a
failed path). A copy inherits its parent's failure, so once every live path has failed no later
path can pass. The outcome therefore does not depend on how many cycles after the check the core
stops, and only the cycle at which the result is ready depends on it.

The reliability gate of the interface specification (section 13) checks the same boundaries, and
its check also fails when every live path has failed. The first boundary at which every live path
has failed or the gate check fails ends the decode. When early termination is enabled and both
happen at one boundary, which includes every boundary at which the last live path fails, the
decode ends with CRC_EARLY_STOP.

7.5 Survivor choice
-------------------

At the end, for each RNTI index r in the group mask, the survivor for r is the live path that has
not failed, has bit r in its mask and has the smallest metric, lowest slot on ties. A member with
select mask M takes, among the RNTI indices in M that have a survivor, the one with the smallest
absolute metric, lowest RNTI index on ties. The member result is DCI_FOUND with that RNTI index,
the absolute metric of the path and its A payload bits, or NO_DCI when no index in M has a
survivor. A member's DCI_FOUND result never depends on which other candidates shared its
decode. Which of NO_DCI, CRC_EARLY_STOP and GATE_REJECT a member without a survivor receives can
depend on it, because early termination and the gate's CRC check follow the group mask. For
example, member A with mask {0} decoded alone ends with CRC_EARLY_STOP once every path has failed
for RNTI 0, while the same frame shared with member B of mask {1} may run to the last leaf and give
A NO_DCI.

For PBCH only index r = 0 is reported, whatever the group mask. Its survivor is the live path with
the smallest metric that has not failed, lowest slot on ties. The CRC seed of the code parameters
is not used for PBCH, and the accumulator starts at zero.

7.6 Reliability gate timing
---------------------------

The reliability gate of the interface specification (section 13) builds its threshold factor Q
from the code parameter word in five register stages, and it multiplies Q by the channel
reliability M in the two cycles after the start. Its threshold is therefore exact only under three
timing limits, which the gate's checker asserts:

* the parameter word reaches the core at least six cycles before the decode starts;
* the first boundary comes at least two cycles after the start;
* the next decode starts no earlier than two cycles after a boundary.

The core meets all three by its own cycle counts. The parameter word is the first code word of a
decode, and code construction sends the last word only after its info unit has walked the
interleaver pattern of K_max = 164 entries at three per cycle, which takes 55 cycles. The start
waits for the last word. The first f step comes n + 3 cycles after the start (section 8), at least
8 cycles at N = 32, and every boundary ends a node. After the last boundary the core passes its
final and result states before it returns to idle, so the next start is at least three cycles
later.

8 Cycle Budget
==============

A cancel of the running group ends the decode with DEC_CANCELLED within 32 cycles, counted from the
later of the cancel and the release of the core's previous result. A cancelled group in the core's
input buffer is dropped without a decode at the latest in the cycle after the first cycle in which
its code tables and channel buffer are complete and its cancel flag is set, also while another
group decodes or its result waits. The buffer then takes the next group, and the dropped group
gives no result. A cancel that comes in the cycle in which the core starts the group stops it as a
running decode. At L = 16 a cancel also ends the node in progress after its current selection,
because the longest node (a rate-1 node of size 8, 26 cycles) would otherwise hold the result past
the 32 cycles. The beats of an f or g step in progress still finish.

The core's cycle count per decode is given by the latencies below, summed over the walk, plus a
fixed overhead of at most 40 cycles for start, final CRC, survivor choice and hand-off. A b-beat
step has b = max(1, S / 64). At L = 16 every node waits one cycle more before its issue for the
statistics of the second pass, and that cycle is counted in the node's latency (section 12.2).

.. list-table:: Per-node latencies
   :header-rows: 1

   * - Operation
     - L = 8
     - L = 16
   * - f or g step producing a child of size S
     - 1 + b
     - 2b
   * - Rate-0 node
     - 1
     - 2
   * - Repetition node
     - 3
     - 5
   * - Rate-1 node of size S
     - 2 min(L - 1, S), plus 1 when S >= 4
     - 1 + 3 min(L - 1, S), plus 1 when S >= 4
   * - SPC node of size S
     - 1 + 2 (min(L, S) - 1)
     - 3 + 3 (min(L, S) - 1)
   * - Parity-check leaf (UCI)
     - 1
     - 2

The fixed overhead is n + 10 cycles at both list sizes, 19 at N = 512. Between start and the first f step the core
takes the buffers and builds the node-type map in n + 3 cycles, and after the last node it needs
7 cycles for the bit stages, the survivor choice and the result load. A result that waits for the
previous one to be released adds its waiting time to res_cycles. When the next group's code tables
and channel buffer are complete and the previous result has been released, a core's next result
follows the previous one by exactly the next decode's cycle count.

9 Code Construction
===================

For DCI and PBCH, N, the rate-matching mode and the frozen set follow 3GPP TS 38.212 section
5.3.1 and section 5.4.1 with n_max = 9, n_min = 5, R_min = 1/8, I_IL = 1, I_BIL = 0 and no
parity-check bits. E = 108 x AL for DCI and 864 for PBCH.

* n1 = ceil(log2 E), minus one when E <= (9/8) 2^(ceil(log2 E) - 1) and K / E < 9/16.
* n2 = ceil(log2(8 K)), and n = max(min(n1, n2, 9), 5).
* For E < N, puncturing is used when K / E <= 7/16, otherwise shortening.
* The forced-frozen set holds the first N - E sub-block-interleaved positions for puncturing (and,
  when E >= 3N/4, the positions below ceil(3N/4 - E/2), otherwise those below ceil(9N/16 - E/4)),
  or the last N - E for shortening.
* The K most reliable positions of the N-position reliability sequence that are not forced frozen
  carry information.

The reliability sequence, the interleaver pattern and the CRC polynomial are the constant tables of
the package ksc_tables_pkg, generated from py3gpp 0.6.0.

The code of one decode reaches its core as 128-bit code-table words: one parameter word, the
frozen words (bit p of the mask is 1 when u position p is frozen, 128 positions per word) and
ceil(K / 3) info words. Info word w holds the entries of information bits 3w, 3w + 1 and 3w + 2
in decoding order, entry e in bits 33e to 33e + 32. Entries past K and the bits above the third
entry are zero. The fields of an entry are listed below.

.. list-table:: Info entry
   :header-rows: 1

   * - Bits
     - Field
     - Payload bit a_i
     - CRC bit p_j
   * - 32
     - is_crc
     - 0
     - 1
   * - 31:24
     - index
     - i
     - A + j
   * - 23:0
     - value
     - column x^(24 + A - 1 - i) mod g(x)
     - j

10 Rate Recovery
================

Rate recovery turns the E received LLRs e_0 .. e_{E-1} into the N channel LLRs of the decoder.
Each e value is clamped to -31 .. +31 before use.

* Repetition (E >= N): y_k = sat127(R_s(v_k)), where v_k is the exact sum of e_m over every m
  with m mod N = k, and R_s is the scale of section 10.1.
* Puncturing (E < N): y_k = 0 for k < N - E and y_k = e_{k-(N-E)} otherwise.
* Shortening (E < N): y_k = e_k for k < E and y_k = +127 otherwise.
* The channel LLR of codeword bit J(k) is y_k, where J is the sub-block interleaver of section
  5.4.1.1.

10.1 De-repetition scale
------------------------

The shift s of a repetition code is the largest integer with N x 2^s <= E. It is fixed for the
candidate by E and N, and no register changes it. R_s divides by 2^s and rounds half away from
zero:

.. code-block:: text

   R_s(v) =  floor(( v + 2^(s-1)) / 2^s)    for v >= 0 and s >= 1
   R_s(v) = -floor((-v + 2^(s-1)) / 2^s)    for v <  0 and s >= 1
   R_0(v) =  v

Under the code construction of section 9, E > N occurs only with N = 512. AL16 (E = 1,728) has
s = 1, and AL8 and PBCH (E = 864) have s = 0. An AL16 position sums three or four values and an
AL8 position one or two, so v_k stays within -124 .. +124 and sat127 never acts. After the scale
every repetition code's y_k lies within -62 .. +62. For s = 1 the scale maps 5 to 3, -5 to -3, 4 to
2, 1 to 1, -1 to -1 and 124 to 62.

10.2 Reason for the scale
-------------------------

Without the scale, the fixed-point decoder failed 56 of the 4,200 AL16 frames at their 1% points
at the specified soft-bit scale of 4 units per amplitude, where the floating-point decoder at
L = 8 failed 21 (Interface Specification, section 4.5). An AL16 channel LLR is the sum of three
or four soft bits and reaches 124, twice the AL8 range. The g function then drives the stage
LLRs of the upper stages into the saturation at 127, where the floating-point decoder keeps their
full value. The de-repeated sum itself never saturates. The measurement below isolates the cause
on those frames (the gate_all set of seed 11 at scale 4, 600 frames per payload size).

.. list-table:: AL16 block errors on 4,200 frames at the 1% points
   :header-rows: 1

   * - Decoder
     - Block errors
   * - Fixed point, s = 0
     - 56
   * - Fixed point, s = 0, f/g outputs not saturated
     - 20
   * - Fixed point, s = 0, metrics not saturated
     - 56
   * - Fixed point, s = 1 (section 10.1)
     - 23
   * - Floating point, L = 8
     - 21

The saturation of the f/g stages accounts for the whole loss. Halving the AL16 sums keeps the
stage LLRs inside the 8-bit range and costs only the rounding of the least significant bit,
because the min-sum decoder does not depend on the scale of its inputs. The same shift at AL8
(s = 1 for E = 864) left its 36 block errors of 4,200 unchanged, so AL8 and PBCH keep s = 0 and
decode exactly as before. The fixed-point figures were
measured with the decoder of dv/stim/tune_gate.py, whose options --derepetition-shift,
--llr-limit and --metric-limit select the variants, and the floating-point figure with
dv/stim/snr_scan.py, both on the gate_all frames of ``make operating-points``.

11 UCI Decoding
===============

A UCI is decoded as one or two segments, and each segment is one decode with its own code, CRC
and result. The segment's code follows 3GPP TS 38.212 sections 5.3.1, 5.4.1 and 6.3.1.2 to
6.3.1.4 with n_max = 10, I_IL = 0 and I_BIL = 1. Everything in sections 2 to 10 applies to a
segment unless this section states otherwise.

11.1 Segments
-------------

A UCI carries A payload bits (12 <= A <= 1,706) in E_UCI soft bits. It is split into C = 2
segments when A >= 1,013, or when A >= 360 and E_UCI >= 1,088, and otherwise forms one segment
(C = 1). For C = 2 the payload is extended to A' = 2 ceil(A/2) bits by a filler 0 placed before
a_0 when A is odd, segment 0 takes the first A'/2 bits (filler included) and segment 1 the rest.
Each segment has E_r = floor(E_UCI / C) soft bits, at most 8,192. In this section a is the
number of payload bits of the segment (A, or A'/2) and E is E_r.

The code parameters of a segment follow from a and E as listed below.

.. list-table:: Segment parameters
   :header-rows: 1

   * - Quantity
     - a <= 19
     - a >= 20
   * - CRC length L
     - 6
     - 11
   * - CRC generator
     - D^6 + D^5 + 1
     - D^11 + D^10 + D^9 + D^5 + 1
   * - K
     - a + 6
     - a + 11
   * - Parity-check bits n_PC
     - 3
     - 0
   * - Minimum row weight bits n_PC^wm
     - 1 when E - K + 3 > 192, else 0
     - 0

A segment is decoded only when K + n_PC <= E. A UCI with A <= 19 is never segmented.

11.2 Code construction
----------------------

N follows the rule of section 9 with n = max(min(n1, n2, 10), 5), and the rate-matching mode and
the forced-frozen set follow section 9 with K as in section 11.1, so the parity-check bits do not
count in K / E. Construction then proceeds in this order:

* Q_I is the set of the K + n_PC most reliable positions below N that are not forced frozen.
* The n_PC - n_PC^wm least reliable positions of Q_I carry parity-check bits.
* When n_PC^wm = 1, one more parity-check bit is placed, among the K most reliable positions of
  Q_I, at the position i of minimum row weight 2^popcount(i), the most reliable one on ties.
* The remaining K positions of Q_I carry information, and position order is decode order.

The information positions carry c_0 .. c_(K-1) in ascending order, the payload bits followed by
the CRC bits p_0 .. p_(L-1) of TS 38.212 section 5.1. The CRC is computed over the payload
alone with a zero initial state, with no leading ones, RNTI mask or interleaver.

The encoder derives u from a 5-bit cyclic register y_0 .. y_4 that is zero before position 0.
At each position n = 0 .. N - 1 it first rotates the register (y_0 takes y_1, y_1 takes y_2, y_2
takes y_3, y_3 takes y_4 and y_4 takes the old y_0) and then sets u_n as follows:

* at a parity-check position, u_n = y_0;
* at an information position, u_n is the next c bit;
* at a frozen position, u_n = 0.

It then XORs u_n into y_0, so y_0 is 0 after a parity-check position. The codeword is x = u G_N.
Rate matching applies the sub-block interleaver and bit selection of TS 38.212 sections 5.4.1.1
and 5.4.1.2 as for DCI, and then the coded-bit interleaver of section 11.3.

11.3 Coded-bit interleaver
--------------------------

T is the smallest integer with T(T + 1)/2 >= E. The encoder writes the rate-matched bits e_0 ..
e_(E-1) row by row into a triangle whose row i (i = 0 .. T - 1) has the T - i cells of columns 0
.. T - 1 - i, leaving the cells after e_(E-1) empty. It sends f_0 .. f_(E-1) by reading the
triangle column by column, each column from row 0 down, and skips the empty cells. Rate recovery
first undoes this permutation, so that soft bit f_k returns to its place e_m, and then applies
section 10 unchanged.

The de-repetition shift s of section 10.1 reaches 5 for a UCI segment (N = 256 and E = 8,192).
A position then sums up to 32 soft bits, so the scale must act on the exact sum before sat127.
Because a position sums at most 2^(s+1) soft bits, y_k stays within -62 .. +62 and sat127
never acts.

11.4 Parity-check register in the decoder
-----------------------------------------

Each path keeps the register of section 11.2, zero at the start of the decode, and a copy takes
its parent's register. Every leaf updates it in decode order: the register rotates, then the
leaf's u bit is XORed into y_0. The u bit of a frozen leaf is 0 and that of an information leaf
is its decided bit. A node of S leaves applies its S leaf steps at once when it ends, with u taken
from section 6.5, which gives

.. code-block:: text

   y'_j = y_((j + S) mod 5)  xor  XOR of u_l over the leaves l = 0 .. S-1 with (l + 1 - S) mod 5 = j

for j = 0 .. 4, where l counts the leaves of the node from 0.

11.5 Node map and parity-check leaf
-----------------------------------

A parity-check position counts as neither frozen nor information in the rules of section 4, so
a node that contains one matches no special type and is split down to the single leaf. That leaf
is a node of its own type, the parity-check leaf (NODE_PC). Every other node follows section 4
with its size limits unchanged.

At a parity-check leaf the register first rotates, and the path's bit is u = y_0, so y_0 becomes
0. The penalty is abs(alpha) when h(alpha) differs from u, and 0 otherwise. The leaf makes no
split. It updates the metrics and rebases as a rate-0 node does (section 5.4), and its beta is
u. Parity-check bits are not decided bits and do not enter the CRC.

11.6 CRC check and survivor
---------------------------

A UCI decode has no distributed check and no failure flag, and the RNTI table and mask are not
used. Early termination and the reliability gate never act on a UCI decode, whatever the context
settings say.

The decided bits c_0 .. c_(K-1) of a path are those of its information leaves in decode order.
At the end of the decode the CRC remainder of every live path is computed over c_0 .. c_(K-1)
with a zero initial state and the generator of section 11.1, and the path passes when the
remainder is zero. The survivor is the passing live path with the smallest metric, lowest slot on
ties. When no live path passes, the survivor is the live path with the smallest metric, lowest
slot on ties, and the decode fails its CRC.

11.7 Code tables
----------------

A UCI decode reaches its core as one parameter word, then the frozen words 0 .. ceil(N / 128) - 1
and then the parity-check words 0 .. ceil(N / 128) - 1, with no info words. Bit p of frozen word
w is 1 when position 128w + p is frozen, and bit p of parity-check word w is 1 when that position
carries a parity-check bit. A parity-check position is not frozen, and bits at or above N are
ignored. A core clears its next parity-check map when it receives a parameter word, so a DCI or
PBCH code, which writes no parity-check words, has no parity-check positions. The parameter word
of a UCI code holds the fields below.

.. list-table:: Parameter word of a UCI code
   :header-rows: 1

   * - Field
     - Value
   * - uci
     - 1
   * - crc11
     - 1 when L = 11, 0 when L = 6
   * - dtype
     - DESC_UCI
   * - k
     - K, without the parity-check bits
   * - n_log, group, ctx
     - as for DCI
   * - a, rnti_mask, crc_seed, al_log
     - 0

11.8 Result and payload stream
------------------------------

A UCI decode that ends normally reports DEC_DONE, and a cancel ends it with DEC_CANCELLED within
the limits of section 8. The result fields are given below.

.. list-table:: Result of a UCI decode
   :header-rows: 1

   * - Field
     - Value
   * - res_rnti[0].found
     - 1 when the survivor passes its CRC
   * - res_rnti[0].path
     - survivor slot
   * - res_rnti[0].metric
     - absolute metric of the survivor (section 5.4)
   * - res_rnti[1 .. 15].found
     - 0
   * - res_payload
     - all zero

Every UCI decode that is not cancelled also sends the survivor's payload bits c_0 .. c_(a-1)
(filler included, CRC bits left out) on the core's payload stream, whether or not it passed its
CRC. Beat b carries c_(128b) .. c_(128b+127) in bits 0 .. 127, there are ceil(a / 128) beats,
bits above c_(a-1) in the last beat are 0, and last is asserted with the final beat only. Data
and last hold while valid is asserted and ready is not. The first beat is offered no later than
the cycle in which res_valid rises.

The payload comes from a store of the decided bits c_0 .. c_(K-1) of every slot (1,024 bits
per slot), which is copied with the path. The store is written only during UCI decodes, because
no DCI or PBCH result reads it.

The core can start its next decode while the stream waits, but its result port is free for the
next result only after res_ready has been seen and the last beat has been taken. A payload that
has not been taken therefore holds the next result as a held result does in section 8. A
cancelled UCI decode sends no payload. A cancel that arrives while the payload is streaming does
not stop the stream, because that decode has already ended.

11.9 Cycle budget
-----------------

The cycle count of a UCI decode follows section 8, with a parity-check leaf at 1 cycle and the
same overhead of at most 40 cycles. The table below gives the cost model of the architecture at
N = 1,024 beside the count that the core testbench measures at E = 1,024 (no rate-matching
freeze, make test, core_tb_uci_cycles). Each measured figure is the section 8 sum plus 20 cycles
of overhead, and none is more than 10% above the cost model plus 40, which the testbench fails.

.. list-table:: Cycles per UCI decode at N = 1,024
   :header-rows: 1

   * - K
     - Cost model
     - Measured
   * - 100
     - 460 + 40
     - 477
   * - 300
     - 1,020 + 40
     - 1,043
   * - 500
     - 1,540 + 40
     - 1,557
   * - 700
     - 1,950 + 40
     - 1,972
   * - 875
     - 2,270 + 40
     - 2,294
   * - 1,023
     - 2,460 + 40
     - 2,482

12 List Size 16
===============

12.1 Rules
----------

A decode at L = 16 follows sections 2 to 11 with L = 16. A split offers 32 candidates from up to
16 live slots, the candidates of rank 0 to 15 survive, and slots are assigned and metrics
rebased as in sections 5.3 and 5.4. A rate-1 node of size 8 makes min(L - 1, 8) = 8 splits and an
SPC node of size 8 makes min(L, 8) - 1 = 7. The fixed-point rules of section 3, the tie order and
the CRC, RNTI and survivor rules of section 7 do not depend on L. Both list sizes are available
in every build, and a core can alternate between them from one decode to the next.

12.2 Two passes
---------------

A core holds the state of 16 slots: pointer rows, stage banks of stages 1 to 9, partial sums,
decided bits, CRC accumulators, RNTI masks, failure flags, parity-check registers and metrics. The
8 x 64 processing elements, the eight output ports of the read crossbar and the register between
crossbar and processing elements serve 8 slots at a time. At L = 16 every beat of an f or g step
is issued twice, first for slots 0 to 7 (pass A) and then for slots 8 to 15 (pass B), with all
beats of pass A ahead of those of pass B. A step of b beats therefore occupies 2b issue cycles,
and the next dependent step issues in the cycle after the last beat of pass B. At L = 8 only
slots 0 to 7 are used, and the schedule is that of section 8.

The node statistics (the rate-0 and repetition sums, the hard decisions, the reliability order,
the least reliable magnitude and the parity) are formed per pass by the same eight statistics
units. Pass A's order statistics are held in a register until pass B's are ready, and the beat
sums are accumulated per slot. A node is issued in the first cycle in which the statistics of
both passes are ready, one cycle later than at L = 8.

12.3 Lazy copy across passes
----------------------------

After a copy, a slot of either half can point at a bank of the other half, so each crossbar port
selects among 16 banks. The argument of the lazy copy still holds. A pass reads only banks of the
parent stage and writes only banks of the child stage, and only its own slots' banks. Every live
slot writes the same stage in the same step. No pass therefore reads a bank that the other pass
writes in the same step, and a bank that a slot still points to is never overwritten before its
last read. The array checker asserts these three facts for both passes, and the pointer proof
covers 16 slots and both passes (Formal Proofs).

12.4 Selection and copy timing
------------------------------

At L = 16 a split takes three cycles: the 496 pairwise decisions, then the ranks, then the slot
assignment and the metric commit. The next split of the same node starts in the cycle after the
commit. The L = 8 selection keeps its two cycles.

The parity fix of an SPC node (section 6.4) is added in the node's issue cycle at L = 8. At
L = 16 each path's sum of metric and parity penalty is registered in the issue cycle and the
rebasing follows in the next cycle, as for a rate-0 node, so the first split starts a cycle
later.

State that the next split of the same node reads commits in the same cycle as the metrics. This
is the node's word of decided bits, the SPC flip state, the next split's penalty and an origin
index per slot, which names the slot whose node statistics the path descends from. The
statistics themselves stay in place until the node ends, so a copy moves four bits per slot
instead of the reliability order. The wide copies (partial sums, decided payload and UCI bits,
parity-check registers, and the CRC accumulators, masks and failure flags) land one and two cycles
after the commit from registered selects, before any split, node or step reads them. A decode that
stops lets its pending copies complete before the core returns to idle, so the next decode's
set-up never meets a copy in flight. The path checker asserts both rules.

12.5 Budget
-----------

The cost model of the architecture at L = 16 charges 2b cycles per f or g step of b beats, three
cycles per split and two extra cycles per special node that needs a sum tree or a ranking. The
section 8 latencies differ from it by one cycle for every rate-1 node of size 1 or 2 and every
parity-check leaf, which also wait for the second pass, and for every SPC node, whose parity fix
takes a cycle of its own. The table below gives both sums at N = 512 and E = 864 for the codes of
the core testbench's cycle phase, with the cycles that the testbench measures (make test,
core_tb_l16_cycles). Each measured figure is the section 8 sum plus the 19 cycles of overhead,
and the testbench fails any L = 16 decode more than 10% above the architecture's figure plus 40
cycles.

.. list-table:: Cycles per decode at N = 512, L = 16
   :header-rows: 1

   * - K
     - Architecture
     - Cost model
     - Section 8 sum
     - Measured
     - L = 8 measured
   * - 36
     - 290
     - 272
     - 277
     - 296
     - 219
   * - 64
     - 410
     - 386
     - 395
     - 414
     - 298
   * - 100
     - 580
     - 562
     - 573
     - 592
     - 422
   * - 164
     - 860
     - 836
     - 852
     - 871
     - 609

The UCI budget codes of section 11.9 take 674, 1,525, 2,314, 2,990, 3,542 and 3,922 cycles at
L = 16 for K = 100, 300, 500, 700, 875 and 1,023 (make test, core_tb_l16_uci_cycles), each the
section 8 sum plus 20 cycles, against cost-model sums of 642, 1,482, 2,266, 2,940, 3,501 and
3,901.

12.6 CRC stage
--------------

The CRC stage keeps 16 accumulators, RNTI masks and failure flags, and early termination needs
every live slot of the 16 to have failed. The terms of a node's CRC update that depend only on its
information entries (which bits are CRC bits, plain or masked, their accumulator positions, the
RNTI bits that they demand and the payload columns) are registered a cycle after the node's
issue. A node's update comes at least two cycles after its issue, so this adds no cycle, and only
the compare with the parent's accumulator and the parent select remain in the update cycle. Each
CRC bit of a node is compared with the accumulator and the payload bits of the same node that
precede it, which is the rule of section 7.3.
