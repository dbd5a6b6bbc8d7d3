Stage 5 operations (U builder)
==============================

msv_ubuild computes the T dominant left singular vectors as U = H V Σ^-1.
We take the dot product of an H row with a V column first and scale by
1/σ_t last, so each U entry costs one multiply per part after the sum.
The operator names are those of the numerics page.

Inputs
------

msv_back writes the stage's input buffer before the stage starts:
V[k][t] (complex) for k < K and t < T, and the pair (σ_t, 1/σ_t) for t < T.
Only 1/σ_t is used here, and it is called ``rinv_t`` below. H is read
again from the channel buffer.

Operations
----------

For every column t < T and every row m < M:

.. code-block:: text

   h[k]   = (i2f(H[m][k].re), i2f(H[m][k].im))        k < K, exact
   p[k]   = cmul(h[k], V[k][t], 0)                     k < K
            i.e. cmac(+0, h[k], V[k][t], conj_b = 0, sub = 0)

   s      = tree(p[0], ..., p[K-1])

   if rinv_t is zero (exponent field 0):
       U[m][t] = (+0, +0)
   else:
       U[m][t] = (mul(s.re, rinv_t), mul(s.im, rinv_t))

Inside the cmul, ``a`` is the H sample and ``b`` is the V entry, so the
real part is (h.re × V.re) − (h.im × V.im) and the imaginary part is
(h.re × V.im) + (h.im × V.re), each product rounded, as the numerics page
orders them.

The tree is a pairwise sum of complex values, each complex ``add`` being
one add of the real parts and one of the imaginary parts. Level 0 is
p[0..K-1]. Node i of level l is ``add(node 2i, node 2i+1)`` of level l − 1
when node 2i+1 exists, and node 2i of level l − 1 unchanged when it does
not. A level has ⌈K / 2^l⌉ nodes, and the root is node 0 of level
⌈log2 K⌉ (p[0] itself when K = 1). For K = 5, for example:

.. code-block:: text

   level 1:  a0 = add(p0, p1)   a1 = add(p2, p3)   a2 = p4
   level 2:  b0 = add(a0, a1)   b1 = a2
   level 3:  s  = add(b0, b1)

An equivalent form, which is what the RTL does, pads the leaves p[K] and up
with (−0, −0) and sums a full tree over a power-of-two number of leaves.
A subtree of padding sums to exactly −0, and x + (−0) is x for every x, so
the padded tree gives the same bits as the tree above whatever the padded
size.

Zero columns
------------

A column truncated by msv_back has rinv_t = 0 and comes out as (+0, +0) in
every row, whatever H and V hold. This is a select, not a multiply, so the
sign of the zero never depends on s. An all-zero H row gives s = (+0, +0),
because every cmul of a zero sample is +0, and then U is +0 as well for
rinv_t > 0.

Block-scaled int16 format
-------------------------

A job with ``u_int16`` set gets each column as complex int16 samples with
one power-of-two scale per column. The FP32 entries above are computed as
usual, and then, for column t:

.. code-block:: text

   e_max = largest exponent field of U[m][t].re and U[m][t].im over m < M
   s_t   = 0                          if e_max = 0 (an all-zero column)
           min(141 - e_max, 127)      otherwise
   Q[m][t] = (f2i16(U[m][t].re, s_t), f2i16(U[m][t].im, s_t))

The shift puts the largest part of the column in [2^14, 2^15), so the
largest sample uses the full int16 range, and a value that rounds up to
2^15 saturates to 32767. For example, a column whose largest part is 0.3
(exponent field 125) gets s_t = 16. The clamp at 127 only matters for
columns whose largest part is below 2^-113. NaN and infinity are not
expected, but their exponent field (255) takes part in e_max like any other.

Write order and latency
-----------------------

The K_MAX lanes are split into C groups of K' lanes, where K' is K rounded
up to a power of two and at least K_MAX / 4. C is therefore 4, 2 or 1, and
on the default build a job of K = 16 gets C = 2. A pass computes C columns
(group c takes column t0 + c) for every row, one row a cycle. Each group
pads its leaves past K with −0, so every entry keeps the bits of the
listing above. A pass takes M' = 4·⌈M/4⌉ cycles, the rows from M up being
idle slots, so that every fourth cycle completes four rows of each column.
There are P = ⌈T/C⌉ passes. The last one has C_last = T − (P − 1)·C
columns below T, and the groups above T compute values that are dropped.

msv_back writes V without knowing the job's K, so every lane keeps three
copies of the columns, one for each group size, and a V write goes to all
the lanes that can need it. This triples the V buffer and keeps its write
port at one entry a cycle.

The export buffer takes one beat a cycle on ``ub_xbuf_wr_*``. The address
is a word address with its two low bits zero, and ``ub_xbuf_wr_word_en``
enables each of the four 64-bit words.

In the FP32 format, rows 4j to 4j + 3 of column t form the beat at word
t·M' + 4j, each word holding (re, im). Only the words of rows below M are
enabled, so the last beat of a column is partial when M is not a multiple
of four. The C beats of a row group are written in the C cycles after the
group completes, lowest column first.

In the int16 format the beats go to a column buffer instead. When a pass
ends, we read its columns back one row group a cycle, lowest column first,
and write each group as two packed words of the int16 layout. Column t
starts at word t·⌈M/8⌉·4, and row m sits in word ⌊m/2⌋ of it, in bits
32·(m mod 2), with the real part in the low half. The two words are
written as half of an aligned beat, and only one is enabled when the group
holds fewer than three rows. For odd M the upper half of the column's last
word is zero. After the last pass, the beat at word U_WORDS − 4 carries s_t
as a signed byte at byte t, and zero in the bytes of columns at or above T.
The write port writes only the first T bytes of that beat (Interface,
section Exports), so those zero bytes never reach memory.

.. list-table::
   :header-rows: 1

   * - Format
     - Beats written
     - Words written
   * - FP32
     - T·⌈M/4⌉
     - M·T
   * - int16
     - T·⌈M/4⌉ + 1
     - T·⌈M/2⌉ + 4

The first row is issued one cycle after the start pulse, and its scaled
entries are ready 22 cycles later on the default build: 2 (channel buffer
read), 2 (i2f), 6 (cmac), 2·log2(K_MAX) (tree) and 2 (mul). The read-back
of a pass takes C·M'/4 cycles, never more than the M' cycles of the next
pass, so it always ends before the next read-back starts. The last pass is
followed by the read-back of its C_last columns, one cycle for the scale
beat, 1 cycle of column buffer read, 2 of f2i16 and 1 of output register,
and the output pulse follows the last write by one cycle. The FP32 format
runs the same sequence with its writes suppressed, so both formats take the
same time and the latency depends on M, K and T alone:

.. code-block:: text

   lat_ub(M, K, T) = P·M' + C_last·M'/4 + 2 + 2 + 6 + 2·log2(K_MAX) + 2 + 2 + 4

.. list-table::
   :header-rows: 1

   * - Job (default build)
     - C
     - P
     - lat_ub (cycles)
   * - M = 64, K = 16, T = 16
     - 2
     - 8
     - 572
   * - M = 32, K = 32, T = 32
     - 1
     - 32
     - 1,060

Both figures are measured by ``make chan-test-ubuild``, which checks every
job's cycles and beat count against these rules.
