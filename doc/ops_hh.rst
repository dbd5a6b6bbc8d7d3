Stage 2 operations (Householder)
================================

msv_hh reduces the K × K Hermitian Gram matrix B to a real symmetric
tridiagonal T with K − 1 Householder reflectors, following the
tridiagonalization of "Highly Parallel Singular Value Decomposition for
Low-Latency MIMO Processing" (section "Tridiagonalization of the Hermitian
Matrix B" and its Householder table). We use the unnormalized Householder
vector u with the scale β = 2/‖u‖², and ‖u‖² comes from the norm sum of the
column, so the chain has one square root and one reciprocal on it. A
diagonal of phases δ makes every off-diagonal of T real and non-negative at
the end. The reflectors, their scales and the phases go to the reflector
store for msv_back.

Every value below is FP32 and every operation is one of the operators of
the numerics page: ``add``, ``sub``, ``mul``, ``sqrt``, ``recip``,
``cmac(acc, a, b, conj_b, sub)`` and ``cmul(a, b, conj_b)``. A complex add
is two real adds (real parts, then imaginary parts, independently).
``conj(z)`` negates the sign bit of the imaginary part and is exact.
``-z`` negates both sign bits. "z is zero" means that the exponent field is
zero (``fp32_is_zero``), so both zeros count.

Working matrix and lanes
------------------------

The stage keeps the upper triangle A[r][c], r ≤ c, of the working matrix.
It starts as B (the Gram stage writes B[r][c] for r ≤ c). Lane c is matrix
column c, so a lane index below is always an absolute matrix index from 0
to K − 1. Where a step needs an entry below the diagonal it uses the mirror,
A[t][c] = conj(A[c][t]) for c < t. The diagonal is used as stored,
including any imaginary part left by rounding.

The stage works in place in its own bank of the Gram input buffer. Entry
(r, c), r ≤ c, sits in lane bank (r + c) mod LANES at word r when
r + c < LANES and at word r − ⌈b/2⌉ otherwise, where b is the bank. Every
matrix row then touches each lane bank once, mirrored half included, so a
whole row is read or written in one cycle through a rotate by the row
index. A bank needs LANES/2 + 1 words. This placement has no effect on any
value.

Lane tree
---------

Every sum across lanes is the lane tree ``TREE(v)`` over the values v_0 to
v_{K−1}, one per lane. The tree is pairwise by lane index. Level 0 holds the
leaves. Node m of level l + 1 combines nodes 2m and 2m + 1 of level l, and
its right child covers the lanes from (2m + 1) × 2^l upwards. If that first
lane is K or more, the node passes its left child on unchanged. Otherwise
the node is ``add(left, right)``. The root is the sum. A leaf that the
listing calls masked holds +0 and is added like any other leaf.

The pass-through rule makes the result independent of the number of
hardware lanes, so every build gives the same bits. For K = 3 the sum is
``add(add(v0, v1), v2)``, and for K = 6 it is
``add(add(add(v0, v1), add(v2, v3)), add(v4, v5))``. A complex tree sums
the real parts and the imaginary parts in two trees of this shape.

Step k
------

The stage runs K − 1 steps, k = 0 to K − 2, whatever the data. Step k has
the vector length i = K − 1 − k and works on the trailing rows and columns
k + 1 to K − 1. At the start of step k the lanes hold row k of the working
matrix as the column vector x:

.. code-block:: text

   x_c = small(conj(A[k][c]))             c = k+1 .. K-1

For step 0 this is row 0 of B. For the later steps it is row k of the
previous step's update, with the values that update produced. ``small``
works on the real and the imaginary part separately and replaces a part
whose exponent field is below 67 (magnitude below 2^-60) by a zero of the
same sign. Zeros and larger values pass unchanged. Without it, the squares
of parts near 2^-63 flush to zero in some lanes and not in others, so s
and ph disagree with u and the reflector is no longer unitary. A Gram
matrix of int16 samples has integer entries, so unless it is zero its norm
is at least 1 and such parts lie far below its rounding error.

Norm and scale:

.. code-block:: text

   n_c   = add(mul(x_c.re, x_c.re), mul(x_c.im, x_c.im))     c = k+1 .. K-1
   s     = TREE(n), masked leaves c = 0 .. k
   mag1  = sqrt(n_{k+1})
   alpha = sqrt(s)
   zero  = s is zero
   if mag1 is zero:
       ph = (1, +0)
   else:
       r1 = recip(mag1)
       ph = (mul(x_{k+1}.re, r1), mul(x_{k+1}.im, r1))
   am    = mul(alpha, mag1)
   den   = add(s, am)
   beta  = zero ? +0 : recip(den)
   hb    = mul(beta, 0.5)

Because u_{k+1} = x_{k+1} + ph·alpha has ‖u‖² = 2(s + alpha·|x_{k+1}|), beta
is 2/‖u‖² without a second norm.

Householder vector:

.. code-block:: text

   u_{k+1} = (add(x_{k+1}.re, mul(ph.re, alpha)),
              add(x_{k+1}.im, mul(ph.im, alpha)))
   u_c     = x_c                          c = k+2 .. K-1
   if zero: u_c = (+0, +0) for every c

Matrix-vector product, one tree per trailing row t:

.. code-block:: text

   a_tc  = A[t][c] if c >= t, else conj(A[c][t])
   y_t   = TREE(leaf), leaf_c = cmul(a_tc, u_c, 0) for c = k+1 .. K-1,
           masked leaves c = 0 .. k                              t = k+1 .. K-1
   p_t   = (mul(y_t.re, beta), mul(y_t.im, beta))

Correction and w:

.. code-block:: text

   q     = TREE(leaf), leaf_c = cmul(p_c, u_c, 1) for c = k+1 .. K-1,
           masked leaves c = 0 .. k
   kk    = mul(q.re, hb)
   w_c   = cmac(p_c, u_c, (kk, +0), 0, 1)                      c = k+1 .. K-1

The imaginary part of q is rounding noise and is not used.

Rank-2 update of the upper triangle of the trailing block:

.. code-block:: text

   g       = cmac(A[t][c], u_t, w_c, 1, 1)
   A[t][c] = cmac(g, w_t, u_c, 1, 1)          k+1 <= t <= c <= K-1

This is A − u w^H − w u^H with the two terms subtracted in that order. When
zero is set, u and beta are +0 and the update still runs. It leaves the
matrix numerically unchanged, and the listing above fixes its bits.

Outputs of the step:

.. code-block:: text

   e_k     = alpha
   d_{k+1} = A[k+1][k+1].re                 after this step's update
   delta_{k+1} = cmul(delta_k, -ph, 0)

Reflector k maps x to −ph·alpha in position k + 1, so the complex
tridiagonal matrix has −ph_k·alpha_k below the diagonal in column k. With
δ_{k+1} = −ph_k·δ_k, the real matrix T = D^H T_c D has exactly alpha_k
there, which is why e_k is alpha_k and needs no further operation.

Start of the job
----------------

.. code-block:: text

   d_0     = B[0][0].re
   delta_0 = (1, +0)

For K = 1 there are no steps. The stage writes d_0 and δ_0 only.

Special cases
-------------

A zero column below the diagonal (s is zero) gives the identity reflector
with u = 0 and beta = +0, e_k = +0 and ph = (1, +0). Because every n_c is
non-negative and the tree adds in the usual rounding, s is zero only if
n_{k+1} is zero too. Note that s is also zero when x is not exactly zero
but every part of it is below 2^-60 and was flushed by ``small``. The
stage then reports e_k = +0 and the tiny entries are dropped.

A zero leading element (n_{k+1} is zero, x not zero) gives ph = (1, +0), so
u_{k+1} = x_{k+1} + alpha and the reflector is the usual one.

The last step (k = K − 2, i = 1) runs like every other step. It turns the
single off-diagonal entry to −ph·alpha and its update changes
A[K−1][K−1] by rounding only.

Results
-------

T goes to the D&C stage through ``hh_dc_wr_*`` in the bank
``job_bank(job)``: the diagonal d_0 to d_{K−1} with ``offdiag`` = 0 and
the off-diagonal e_0 to e_{K−2} (T[k][k+1] = T[k+1][k] = e_k ≥ 0) with
``offdiag`` = 1. The order of these writes is free.

The reflector store slot ``job_refl_slot(job)`` is written in blocks, one
per matrix row r, and block r starts at word r(r + 3)/2. A slot of
K_MAX(K_MAX + 3)/2 words (REFL_SLOT_WORDS) therefore holds the largest job,
and the layout does not depend on the build.

.. list-table::
   :header-rows: 1

   * - Word in the slot
     - Content
     - Written for
   * - r(r + 3)/2
     - δ_r
     - 0 ≤ r ≤ K − 1
   * - r(r + 3)/2 + 1
     - (beta_r, +0), the scale of reflector r
     - 0 ≤ r ≤ K − 2
   * - r(r + 3)/2 + 2 + k
     - u_k entry r, the final u_c of step k with c = r
     - 0 ≤ k < r ≤ K − 1

For K = 3 the slot holds δ_0, β_0 at words 0 and 1, δ_1, β_1, u_0[1] at
words 2 to 4, and δ_2, the unused word 6, u_0[2], u_1[2] at words 5 to 8.
Words that are not written keep old data and must not be read.

With these, B = Q_T T Q_T^H where Q_T = H_0 H_1 … H_{K−2} D,
H_k = I − beta_k u_k u_k^H and D = diag(δ_0, …, δ_{K−1}). msv_back applies
them in that form (see the stage 4 listing).

Latency
-------

The stage runs on a fixed step schedule. Step k takes P0 + i cycles, where
i = K − 1 − k is the vector length, and the job has four cycles of
start-up, so

.. code-block:: text

   lat_hh(K) = 4 + (K - 1) × P0 + K(K - 1)/2
   P0        = 64 + 4 × log2(LANES)

On the default build (LANES = 32) P0 is 84, which gives 262 cycles for
K = 4, 1,384 for K = 16 and 3,104 for K = 32, as measured by
``make hh-test``. Counted from the first cycle of a step on that build, u is
ready at cycle 27, the trailing rows are read for the product from cycle 26,
all of p is in place at cycle 46 + i, w at 71 + i, and the first row of the
update comes back as the next column at cycle 83 + i. The update of a long vector is still streaming when the next
step starts, which the schedule allows because the next product reads its
rows from cycle 26 on. The job starts with four cycles that read row 0 of
B. The output pulse follows the last write of T by one cycle.

The update reads the trailing rows k + 1 to K − 1 one a cycle, and row t
goes back to the store 15 cycles after its read, lanes t to K − 1 only.
Row k + 1 is the next column and is not written back. Every later row t
reads only lanes t to K − 1, the words it writes back, and its other lane
banks are not enabled. Its lanes below t hold mirrors of earlier rows of
the same update, which are not needed, and with i of 17 or more (K_MAX = 32
builds only) row t + 15 would read entry (t, t + 15) in the cycle that row t
writes it. The lane banks are register files, whose read word is not
defined in that case, so no lane bank may be read at the word it is
written in the same cycle.

msv_reflstore keeps slot s at array words s × 2^REFL_ADDR_W and up, so the
slot stride is a power of two and a slot address is the slot number above
the word.
