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

Entries are computed one a cycle with t in the outer loop and m in the
inner loop. In the FP32 format each is written to the U export buffer at
word t·⌈M/4⌉·4 + m as (re, im) as soon as it is scaled. In the int16 format
the column is held in a column buffer until its last row, and then written
as ⌈M/2⌉ words at t·⌈M/8⌉·4 + ⌊m/2⌋, row m in bits 32·(m mod 2) with the
real part in the low half. For odd M the upper half of the column's last
word is zero. After the last column, the four words U_WORDS − 4 to
U_WORDS − 1 carry s_t as a signed byte at byte t of that beat, and zero in
the bytes of columns at or above T.

The export buffer takes one word a cycle, so the FP32 format needs M·T
cycles of writes. The int16 packing of the last column and the scale words
follow the last FP32 entry, and both formats take the same time, so the
latency depends on M, K and T alone. The first entry is issued one cycle
after the start pulse and its scaled value is ready 22 cycles later on the
default build: 2 (channel buffer read), 2 (i2f), 6 (cmac),
2·log2(K_MAX) (tree) and 2 (mul). After the last entry, we read the last
column back in ⌈M/2⌉ cycles, with 1 cycle of column buffer read, 2 of
f2i16 and 1 of output register, then the 4 scale words, and the output
pulse follows the last write by one cycle:

.. code-block:: text

   lat_ub(M, K, T) = M·T + ⌈M/2⌉ + 2 + 2 + 6 + 2·log2(K_MAX) + 2 + 2 + 7

This is 1,087 cycles for M = 64, K = 16, T = 16 and 1,071 cycles for
M = 32, K = 32, T = 32 on the default build, as measured by
``make chan-test-ubuild``.
