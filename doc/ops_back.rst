Stage 4 operations (back transformation)
========================================

msv_back turns the eigen-decomposition T = Q_D Λ Q_D^T of the D&C stage
into the T dominant singular values and right singular vectors of the job.
It sorts Λ in descending order, takes σ = √λ, truncates the small values
against the job's fraction of σ_max and forms V = Q_T Q_D for the selected
columns by applying the phases and the reflectors of the reflector store.
The operator names are those of the numerics page, and ``TREE``, "is
zero", ``conj`` and ``-z`` mean what the stage 2 listing defines.

Inputs
------

From the D&C output bank of the job: the eigenvalues λ_j and the real
eigenvector columns Q_D[·][j], j = 0 to K − 1, with column j belonging to
λ_j. The index j is the order in which the D&C stage delivers them. From
the reflector slot ``job_refl_slot(job)``: δ_r, beta_k and u_k[r] at the
words that the stage 2 listing gives. From the job context: K, T and
``trunc_frac`` (the FP32 TRUNC_FRAC register captured at admission).

Sort
----

The stage sorts the K eigenvalues into descending order. The order is a
strict total order, so the permutation is fixed whatever the network:
λ_a comes before λ_b when

* λ_a > λ_b, with both zeros equal and a NaN taken as −∞, or
* λ_a and λ_b are equal under that rule and a < b.

The RTL uses Batcher's odd-even merge sort over K_MAX positions. Positions
K to K_MAX − 1 are padding and sort after every eigenvalue. Every
comparator puts the element that comes first under the rule above into
the lower position. Because the rule is strict and total, any correct
network gives the same result, and the reference model may sort in any
way that obeys it.

Sorted position t (t = 0 is the largest) holds eigenvalue λ_{j_t} and its
column j_t.

Singular values and truncation
------------------------------

.. code-block:: text

   lam_t    = (λ_{j_t} is NaN, is zero, or fp32_lt(λ_{j_t}, +0)) ? +0 : λ_{j_t}
   sigma_t  = sqrt(lam_t)                    t = 0 .. K-1
   thr      = mul(trunc_frac, sigma_0)
   cut_t    = sigma_t is zero, or (thr is not NaN and fp32_lt(sigma_t, thr))
   out_sigma_t = cut_t ? +0 : sigma_t        t = 0 .. T-1
   out_inv_t   = cut_t ? +0 : recip(sigma_t)
   rank     = number of t < T with cut_t clear

sigma_0 is σ_max. When σ_max is zero every sigma_t is zero, so all are
truncated, whatever the fraction. A fraction of +0 truncates only the zero
singular values. The stage writes ``rank`` into the job context.

Right singular vectors
----------------------

For each selected position t = 0 to T − 1, including truncated ones, the
stage forms column t of V from column j_t of Q_D. Rows are r = 0 to K − 1.

Phases first:

.. code-block:: text

   Y[r][t] = (mul(delta_r.re, Q_D[r][j_t]), mul(delta_r.im, Q_D[r][j_t]))

Then the reflectors in reverse order, k = K − 2 down to 0, each on every
column t:

.. code-block:: text

   g_t     = TREE(leaf), leaf_r = cmul(Y[r][t], u_k[r], 1) for r = k+1 .. K-1,
             masked leaves r = 0 .. k
   h_t     = (mul(g_t.re, beta_k), mul(g_t.im, beta_k))
   Y[r][t] = cmac(Y[r][t], u_k[r], h_t, 0, 1)          r = k+1 .. K-1

Rows 0 to k are unchanged by reflector k. The lane tree runs over the row
index r here, with the pass-through rule at K. After reflector 0,
V[r][t] = Y[r][t]. Reflector k is applied to every column with the Y of
reflector k + 1 complete, so the order in which the columns pass through
one reflector is free.

A zero reflector (beta_k = +0, u_k = 0) is applied like any other and has
no special case. For K = 1 there are no reflectors and V[0][0] is
(mul(δ_0.re, q), mul(δ_0.im, q)) with q = Q_D[0][j_0].

Results
-------

.. list-table::
   :header-rows: 1

   * - Result
     - Value
     - Destination
   * - σ_t, t < T
     - out_sigma_t
     - U builder and Σ export
   * - 1/σ_t, t < T
     - out_inv_t
     - U builder and Σ export
   * - V[r][t], r < K, t < T
     - Y[r][t] after reflector 0
     - U builder and V export
   * - rank
     - number of t < T not truncated
     - job context, completion record

A truncated column keeps its V column, and its σ and 1/σ are +0, so its U
column comes out zero.

Latency
-------

The stage runs on a fixed schedule that depends only on K, T and the
build. We read Λ in the first cycle after the start pulse and Q_D one row
a cycle after it. Each row is scaled by its phase as it arrives and written
into a lane store in which entry (r, j) sits in lane (r + j) mod LANES, so
that a whole row goes in and a whole column comes out in one cycle. Λ runs
through the sorting network in the meantime, and the T selected values then
stream through one square root and one reciprocal.

Every reflector is one pass over the T selected columns, one column a
cycle. A column is read from the store, rotated onto the row lanes, turned
into leaves, summed by the lane tree, scaled by beta and written back after
the update. The tree result is final at level ⌈log2 K⌉, because every node
above it passes node 0 on, so the pass depth follows the job's K rather
than the build's. The next reflector may not read a column before its
write-back, and its vector of up to K words is loaded from the reflector
store during the current pass, which sets the pass period. After the last
pass, V leaves in column order as beats of four rows (rows 4g to 4g + 3 of
one column), ⌈K/4⌉ beats per column and one beat a cycle. The (σ, 1/σ)
pairs have been written long before. The last pass writes the first output
column in cycle out_start, so the first beat is read one cycle later.

.. code-block:: text

   sorted    = 2 + S                   S = 2, 3, 5, 8 for LANES = 4, 8, 16, 32
   first     = max(sorted, K + 6)
   period    = max(T, 17 + 2 ceil(log2 K), K + 1)
   out_start = max(first + (K - 1) period, sorted + 17 + T)
   lat_back(K, T) = out_start + T ceil(K/4) + 4

The write-out of V costs T ⌈K/4⌉ cycles at the end of the job because every
row but row 0 is changed by reflector 0, and the passes cost (K − 1) periods
before it. On the default build this gives the following values, which
``make back-test`` measures on every job of the testbench against
``lat_back`` on the K_MAX 8, 16 and 32 builds. At K_MAX 4 the stage proof
``back latency`` covers every K and T of the build.

.. list-table::
   :header-rows: 1

   * - K
     - T
     - lat_back (cycles)
   * - 1
     - 1
     - 33
   * - 4
     - 4
     - 81
   * - 16
     - 8
     - 433
   * - 16
     - 16
     - 465
   * - 32
     - 32
     - 1,321
