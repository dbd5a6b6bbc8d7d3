Stage 1 operations (Gram matrix)
================================

msv_gram forms the upper triangle of B = H^H H in exact integer arithmetic
and converts every entry to FP32 once. It is the only stage whose result
does not depend on an operation order, because nothing is rounded before
the conversion.

Arithmetic
----------

For every entry with 0 ≤ r ≤ c < K the stage computes two signed integers
over the M rows of H, using only the columns below K:

.. code-block:: text

   acc_re = sum over m < M of ( H[m][r].re * H[m][c].re + H[m][r].im * H[m][c].im )
   acc_im = sum over m < M of ( H[m][r].re * H[m][c].im - H[m][r].im * H[m][c].re )

   B[r][c].re = i2f(acc_re)
   B[r][c].im = i2f(acc_im)

This is conj(H[m][r]) × H[m][c] summed over m. Every product and sum is
exact, so the summation order is free. The accumulators are 40 bits wide.
A single product is at most 2^30 in magnitude (both factors -32768), a row
adds at most 2^31, and M ≤ 128 rows give at most 2^38, which is inside the
signed 40-bit range with one bit to spare. A channel of -32768 in every
sample therefore gives exactly B[r][c].re = M × 2^31 before the conversion.

``i2f`` rounds to nearest even, as in the numerics page. On the diagonal
acc_im is exactly zero, so B[r][r].im is +0. An all-zero channel gives +0
in every part of every entry. No other special case exists.

Entry order
-----------

The entries are produced in passes of up to GRAM_LANES entries (64 on the
default build). Lane j of pass p holds entry number e = p × GRAM_LANES + j,
and the passes run while e < K(K+1)/2. The entry number is folded into a
group g and a position q with e = g × K + q and q < K. A group pairs row g
of the triangle with row K − g, which together hold exactly K entries:

.. code-block:: text

   if q < K - g:  (r, c) = (g, g + q)
   else:          (r, c) = (K - g, q)

For K = 16 the default build needs 3 passes (64, 64 and 8 entries) and for
K = 32 it needs 9. The order matters only for the timing of the writes,
not for any value. Within a pass, entries leave in lane order, one a
cycle, and each goes to the Householder input buffer at (r, c) and to the
Gram export buffer at word r·K − r(r−1)/2 + (c − r) as the same FP32 pair.
The export buffer is written for every job.

Latency
-------

With L = GRAM_LANES, N = K(K+1)/2 entries and P = ⌈N / L⌉ passes, a pass
starts every max(M, L) cycles, because a pass needs M cycles of rows and
its results need up to L cycles to leave. The last pass drains its
N − (P − 1)·L entries, and the output pulse follows the last write by one
cycle:

.. code-block:: text

   lat_gram(M, K) = (P - 1) × max(M, L) + M + (N - (P - 1) × L) + 9

On the default build this is 209 cycles for M = 64, K = 16 and 569 cycles
for M = 32, K = 32, as measured by ``make chan-test-gram``. The write port
takes one entry a cycle, so the 528 entries of K = 32 cannot leave in
fewer than 528 cycles.
