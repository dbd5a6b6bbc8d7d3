Stage 3 operations (divide and conquer)
=======================================

The D&C stage computes the eigenvalues Λ and the eigenvectors Q_D of the
real symmetric tridiagonal T that msv_hh produces, so that T = Q_D Λ Q_D^T.
It follows the divide-and-conquer diagonalization of "Highly Parallel
Singular Value Decomposition for Low-Latency MIMO Processing" (section
"Diagonalization of the Real-valued Tridiagonal Matrix T"). We tear T down
to 1 × 1 leaves in one step and then merge pairs of neighbouring blocks over
ceil(log2 K) levels. Every merge deflates, solves its secular equation with
one root per lane, and forms the merged eigenvectors from the rank-one
vector recomputed from the roots. Every level runs a fixed number of cycles,
and the data only decides what a lane computes.

Every value below is FP32 and every operation is one of the operators of
the numerics page: ``add``, ``sub``, ``mul``, ``div``, ``recip`` and
``sqrt``. The helpers below are exact and need no operator.

.. list-table::
   :header-rows: 1

   * - Helper
     - Meaning
   * - ``neg(x)``, ``abs(x)``
     - flip or clear bit 31
   * - ``lt(x, y)``
     - ``msv_pkg::fp32_lt``, x < y with both zeros (and subnormal patterns)
       equal to zero, valid for non-NaN operands
   * - ``le(x, y)``
     - ``!lt(y, x)``
   * - ``is_zero(x)``, ``is_nan(x)``
     - exponent field zero, NaN pattern
   * - ``maxabs(x, y)``
     - ``abs(y)`` if ``lt(abs(x), abs(y))``, otherwise ``abs(x)``

The constants are ``ONE`` (0x3f800000), ``HALF`` (0x3f000000), ``TWO``
(0x40000000), ``FOUR`` (0x40800000), ``TOL_C`` (0x35800000, which is
2^-20), ``SHRINK`` (0x39800000, which is 2^-12) and ``SLACK`` (0x3f800800,
which is 1 + 2^-12).

Input and tearing
-----------------

The engine copies d_0 … d_{K−1} and e_0 … e_{K−2} from the T buffer at its
start. Entries that the Householder stage did not write for this job are
never read. Every e_n must be non-negative (+0 or −0 included), as the
Householder stage delivers it (Stage 2 operations, section Results). The
brackets below rely on it, because a negative rho would put the extra root
below the lowest pole instead of above the highest, so the D&C checker
asserts it on every off-diagonal write. We take e_{−1} = e_{K−1} = +0. Every lane i starts as a 1 × 1
block whose torn diagonal entry is its eigenvalue and whose eigenvector is
the unit vector:

.. code-block:: text

   lam_i  = sub(sub(d_i, e_{i-1}), e_i)          i = 0 .. K-1
   Q[r][i] = (r == i) ? ONE : +0

Lane i holds λ_i (``lam_i``) and column i of Q, indexed by the global row r.
Both stay in lane i for the whole job.

Split tree
----------

The job has nlev = ceil(log2 K) levels (none for K = 1). At level l, from 1
to nlev, the block size is B = 2^l and block b covers the lanes
s = b·B to min(s + B, K) − 1, so only the last block can be short. Its left
child covers s to s + B/2 − 1 and its right child the rest. If the right
child is empty (s + B/2 ≥ K), the block passes through the level unchanged
and counts no deflation. Otherwise the block is merged with

.. code-block:: text

   H   = B/2                L1 = H
   L   = min(B, K - s)      L2 = L - H
   n   = s + H - 1          rho = e_n

For example K = 6 has three levels. Level 1 merges {0,1}, {2,3} and {4,5},
level 2 merges {0..3} and passes {4,5} through, and level 3 merges {0..3}
with {4,5} (L = 6). Every merged block of a level runs the steps below at
the same time, on its own lanes. Below, positions p, j, i and k run from 0
to L − 1 within one block, and lane s + p is the lane of position p.

Merge step 1: sort
------------------

The poles are the current eigenvalues of the block's lanes. Each lane c of
the block (c = 0 .. L − 1, lane s + c) gets its rank, with ties going to
the lower lane:

.. code-block:: text

   pos(c) = #{ c2 : lt(lam_{s+c2}, lam_{s+c}) } + #{ c2 < c : lam_{s+c2} "equal" lam_{s+c} }

where "equal" means that neither ``lt`` holds. Then, for every position
p = pos(c):

.. code-block:: text

   src(p) = c
   d_p    = lam_{s+c}
   z_p    = (c < H) ? Q[n][s+c] : Q[n+1][s+c]

so z is the last row of the left child and the first row of the right
child, carried to the sorted order. The children need not be sorted.

Merge step 2: tolerance and small weights
-----------------------------------------

.. code-block:: text

   dmax  = maxabs over d_0 .. d_{L-1}
   zmax  = maxabs over z_0 .. z_{L-1}
   tol   = mul(TOL_C, maxabs(dmax, mul(rho, zmax)))
   rz_p  = mul(rho, z_p)
   live_p = lt(tol, abs(rz_p))

A position with ``live_p`` false is deflated by its small weight. The
maxima are exact, so their order is free. Note that every rz_p is zero
when rho is zero, so a block with a zero off-diagonal deflates completely,
even when tol is zero too.

The weight sum that bounds the last root is taken here, from the weights of
every position before any close pole is rotated:

.. code-block:: text

   w0_p  = mul(rho, mul(z_p, z_p))          p = 0 .. L-1
   sumw  = mul(SUM(w0_j, j < L), SLACK)

``SUM`` is defined in merge step 4. Small weights are included. A rotation
keeps z_i² + z_j² in exact arithmetic, so the sum bounds the weight sum of
the live positions that the secular equation sees. In FP32 a rotated
weight rho·tau² can come out a few ulps above the weights it replaced, and
when a whole merge collapses into one live position its root lies exactly
at d + w. A bound that falls short by one ulp leaves that root outside the
bracket, and every iteration then bisects towards the bound, so we scale
the sum up by ``SLACK`` = 1 + 2^-12, far above the rounding of any chain
of rotations.

Merge step 3: close poles
-------------------------

Close live poles are rotated together on a tree of fixed depth l over the
positions, not by the sequential scan of LAPACK's ``dlaed2``. Every group
of the tree keeps the lowest and the highest live position it contains
(or none). At tree step t (t = 0 .. l − 1) the positions are cut into
groups of 2^(t+1) starting at position 0. The left half of a group is its
first 2^t positions and the right half the rest, which can be short or
empty. If both halves hold a live position, the pair i = highest live of
the left half and j = lowest live of the right half is tested with the
values that d and z have at that moment:

.. code-block:: text

   tg    = sub(d_j, d_i)
   zi2   = mul(z_i, z_i)
   zz    = add(zi2, mul(z_j, z_j))
   test  = mul(mul(tg, z_i), z_j)
   bound = mul(tol, zz)
   close = !is_nan(test) && le(abs(test), bound)
   if close:
       ss   = div(zi2, zz)
       dd   = mul(tg, ss)
       tau  = sqrt(zz)
       d_i' = add(d_i, dd)
       d_j' = sub(d_j, dd)
       z_i' = +0,  z_j' = tau,  live_i' = false
       record rotation (t, i, j, z_i, z_j, tau)

The test is ``abs(tg·c·s) ≤ tol`` with c = z_j/tau and s = z_i/tau, multiplied
through by zz so that no square root or reciprocal sits on the tree. The
new poles are d_i·c² + d_j·s² and d_i·s² + d_j·c², written as a shift of
the old ones by tg·s². zz is never zero for a live pair, because a live
weight has ``abs(z)`` above 2^-20 of zmax and zmax is at least 1/sqrt(L). The
cosine and sine of every recorded rotation are formed once, after the
tree, from the values recorded with it:

.. code-block:: text

   r  = recip(tau)
   c  = mul(z_j, r)
   sn = mul(z_i, r)

The pairs of one step are disjoint, so they run in parallel. The new group
keeps the lowest live position of the left half (or of the right half when
the left half has none left) and the highest live position of the right
half (or of the left half when the right half has none). A run of equal
live poles collapses into its highest position by the tree step whose
groups first contain the whole run, and always within the l steps of the
tree. A run that is not aligned to the groups takes longer than
ceil(log2 m) steps (positions 3 and 4 of B = 8 pair only at step 2). For
example the positions 0 to 3 with equal poles and weights
rotate 0 into 1 and 2 into 3 at step 0, and 1 into 3 at step 1.

The number of deflations of the block is the number of positions that are
not live after this step (small weights and rotated poles). ``ndefl`` of
the job is the sum over all merged blocks of all levels.

Merge step 4: secular equation setup
------------------------------------

The live positions form the set S. The weights and the neighbours of every
live position are

.. code-block:: text

   w_j   = mul(rho, mul(z_j, z_j))          j in S
   next(p) = lowest live position above p, or none
   prev(p) = highest live position below p, or none

``SUM`` is the lane sum used by every pass of the stage. It visits j = 0 to
B − 1 in order and adds the term of position j into one of two partial sums
by the parity of j, both starting at +0, and ends with
``add(even, odd)``. A term that is not in the set (or j ≥ L) is skipped.
Skipping is the same as adding +0, because a partial sum that starts at
+0 can never become −0.

Every live position p owns one root. The root is interior if next(p)
exists and it is the last root otherwise. Its model poles are
(P1, P2) = (p, next(p)) for an interior root, (prev(p), p) for the last
root, and (p, p) for the last root of a block with one live position. The
secular function at λ = d_o + tau for the origin o is evaluated by the
pass EVAL(o, tau):

.. code-block:: text

   delta_j = sub(sub(d_j, d_o), tau)                    j in S
   rj      = recip(delta_j)
   t_j     = mul(w_j, rj)
   u_j     = mul(t_j, rj)
   psi     = SUM(t_j, j in S, j <= P1)
   phi     = SUM(t_j, j in S, j >  P1)
   dpsi    = SUM(u_j, j in S, j <= P1)
   dphi    = SUM(u_j, j in S, j >  P1)
   f       = add(add(psi, phi), ONE)
   fp      = add(dpsi, dphi)
   a       = delta_{P1},  b = delta_{P2}

The origin, the bracket [lo, hi] of tau and the start value come from one
evaluation at the middle of the interval, with the lower pole as origin:

.. code-block:: text

   gap  = interior ? sub(d_next(p), d_p) : sumw
   mid  = mul(gap, HALF)
   fmid = f of EVAL(p, mid)
   if interior and le(+0, fmid):   o = p,       lo = +0,        hi = mid
   if interior and lt(fmid, +0):   o = next(p), lo = neg(mid),  hi = +0
   if last and le(+0, fmid):       o = p,       lo = +0,        hi = mid
   if last and lt(fmid, +0):       o = p,       lo = mid,       hi = gap
   tau  = mul(add(lo, hi), HALF)

so the origin is the nearer pole and the differences d_j − λ are formed
without cancellation.

Merge step 5: iterations
------------------------

Every live lane runs exactly ``iters`` iterations of the middle-way
rational interpolation (the scheme of LAPACK's ``dlaed4``), kept inside the
bracket. One iteration is

.. code-block:: text

   EVAL(o, tau)                        gives f, fp, dpsi, dphi, a, b
   if is_zero(f):
       tau' = tau
   else:
       if lt(f, +0): lo = tau   else: hi = tau
       ab   = mul(a, b)
       ab4  = mul(FOUR, ab)
       Bq   = sub(mul(add(a, b), f), mul(ab, fp))
       Cq   = mul(ab, f)
       cq   = sub(sub(f, mul(a, dpsi)), mul(b, dphi))
       disc = abs(sub(mul(Bq, Bq), mul(cq, mul(ab4, f))))
       sq   = sqrt(disc)
       interior, le(Bq, +0):  eta = div(sub(Bq, sq), mul(TWO, cq))
       interior, lt(+0, Bq):  eta = div(mul(TWO, Cq), add(Bq, sq))
       last, le(+0, Bq):      eta = div(add(Bq, sq), mul(TWO, cq))
       last, lt(Bq, +0):      eta = div(mul(TWO, Cq), sub(Bq, sq))
       if is_nan(eta) or is_zero(eta) or sign(eta) == sign(f):
           eta = div(neg(f), fp)
       tn = add(tau, eta)
       sh = mul(tau, SHRINK)
       crossed = !is_nan(tn) and (is_zero(tn) or sign(tn) != sign(tau))
       if !is_nan(tn) and !is_zero(tn) and le(lo, tn) and le(tn, hi):
           tau' = tn
       else if crossed and !is_zero(sh) and le(lo, sh) and le(sh, hi):
           tau' = sh
       else:
           tau' = mul(add(lo, hi), HALF)

The bracket is closed because a step that rounds onto a bound that an
earlier iteration set is a converged root, and bisecting it would throw
the root away. The one point that must never be taken is tau = 0, the
origin pole itself.

The shrink is there for a root that lies much closer to its origin pole
than tau does. Its distance from the pole is then below one ulp of tau, so
tau + eta cancels to zero or lands beyond the pole even when eta is
accurate, and bisection would only halve tau once an iteration. We scale
tau by 2^-12 instead, so a root 10^-12 of the gap above its pole, started
at a quarter of the gap, is within a factor 2^15 of tau after two
iterations, and the rational step resolves it from there.

The root after the last iteration is λ_p = add(d_o, tau). A deflated
position keeps its pole, λ_p = d_p, and its lane idles through the
iterations, so the time does not change.

Merge step 6: rank-one vector from the roots
--------------------------------------------

The weights are recomputed from the roots (Gu and Eisenstat), so the
vectors stay orthogonal. For every live position i, with
DELTA(j, k) = sub(sub(d_j, d_{o_k}), tau_k) the difference between pole j
and root k:

.. code-block:: text

   g_k  = (k == i) ? DELTA(i, i) : div(DELTA(i, k), sub(d_i, d_k))     k in S
   prod = mul(PROD_even, PROD_odd)
   zsq  = div(neg(prod), rho)
   zh_i = sqrt(abs(zsq)) with the sign bit of z_i

``PROD`` visits k = 0 to B − 1 like ``SUM`` but multiplies, both partial
products start at ``ONE``, and a skipped term is a multiply by ``ONE``
(exact).

Merge step 7: eigenvectors
--------------------------

Lane s + k builds the eigenvector of the root of position k, over the
positions j. For a live k:

.. code-block:: text

   x_j  = div(zh_j, DELTA(j, k))          j in S,  x_j = +0 otherwise
   nrm2 = SUM(mul(x_j, x_j), j in S)
   inv  = recip(sqrt(nrm2))
   U[j][k] = mul(x_j, inv)

For a deflated k, U[j][k] = (j == k) ? ONE : +0.

Merge step 8: undoing the rotations
-----------------------------------

Every column of U is rotated back with the recorded rotations, the last
tree step first. The rotations of one step touch disjoint rows, so their
order within the step is free:

.. code-block:: text

   for t = l-1 down to 0, for every rotation (t, i, j, c, sn):
       U[i][k]' = add(mul(c, U[i][k]), mul(sn, U[j][k]))
       U[j][k]' = sub(mul(c, U[j][k]), mul(sn, U[i][k]))

Merge step 9: merge multiply
----------------------------

The merged eigenvectors are the child eigenvectors times U. Row r of the
left child only meets the left child's columns and row r of the right child
only the right child's, so for every position k and every block row r:

.. code-block:: text

   child rows r = s .. n:      Qn[r][s+k] = SUM(mul(Q[r][s+c], U[pos(c)][k]),     c = 0 .. H-1)
   child rows r = n+1 .. s+L-1: Qn[r][s+k] = SUM(mul(Q[r][s+H+c], U[pos(H+c)][k]), c = 0 .. L2-1)

Here ``SUM`` runs over c (parity of c). Then Q = Qn and lam_{s+k} = λ_k for
k = 0 .. L − 1, so lane s + k now holds the root of position k.

Results
-------

After the last level every lane k (k < K) gets its rank over the whole job
with the rule of merge step 1, and the output bank holds

.. code-block:: text

   Lambda[pos(k)]     = lam_k               k = 0 .. K-1
   Q_D[r][pos(k)]     = Q[r][k]             r, k = 0 .. K-1
   Lambda[i] = Q_D[r][i] = Q_D[i][r] = +0   i = K .. K_MAX-1

so Λ is ascending with ties in lane order and column i of Q_D is the
eigenvector of Λ_i. A read with ``lambda`` = 1 returns Λ_0 … Λ_{K_MAX−1},
and a read with ``lambda`` = 0 returns row ``row`` of Q_D.

Degenerate inputs
-----------------

An all-zero T, or any T with zero off-diagonals, deflates every position of
every merge by its small weight, so Λ is the sorted diagonal and Q_D a
permutation of I. Equal diagonal entries give equal child spectra, and
whole merges then deflate through the close-pole tree. The divisors of
steps 4 to 7 are formed only for live positions. The NaN tests of steps 3
and 5 only decide which of two defined values is kept, and the bracket
test never accepts tau = 0, the origin pole.

Note that two live neighbours can still be very close when one of their
weights is small compared with the other, because the close-pole test
scales the gap by c·s. Their root interval is then narrow, and the roots
are only as good as the iterations that fit in it. The testbench covers
close poles and graded matrices, but not every such pair.

Latency
-------

The engine runs the same phases for every job and every level. Every lane
has one operator set of its own (msv_dc_lane_ops), which msv_dcsec and
msv_dcvec share, and a pass over the block's positions puts one position a
cycle on the block's lane bus, so a pass costs B cycles plus the depth of
its operator chain. The short last
block of a level runs the full B cycles of the level with its missing
positions skipped. At level l (B = 2^l) the phases take

.. list-table::
   :header-rows: 1

   * - Phase
     - Cycles
     - Unit
   * - sort and z
     - B + 2
     - msv_dcvec
   * - tolerance and small weights
     - 5
     - msv_dcvec
   * - close-pole tree, with the weight sum beside it
     - 17 l
     - both
   * - weights, origin and bracket
     - B + 28
     - msv_dcsec
   * - one iteration (run ``iters`` times)
     - B + 48
     - msv_dcsec
   * - rank-one vector
     - B + 28
     - msv_dcvec
   * - eigenvectors
     - 2B + 36
     - msv_dcvec
   * - undoing the rotations
     - 2B − 2 + 5 l
     - msv_dcvec
   * - merge multiply
     - B²/4 + 8
     - msv_dcvec

and the load and the result write add k + 6 and 2k + 4 cycles. The start
pulse is cycle 0 and ``dc_back_start`` comes in cycle lat_dc, so

.. code-block:: text

   lat_dc(k, iters) = 3k + 10 + SUM over l = 1 .. ceil(log2 k) of
                      (7·2^l + 105 + 22·l + iters·(2^l + 48) + 2^(2l-2))

A phase starts in the cycle after the previous one ends, but several
phases start before the previous one has drained, or do their work inside
another phase. We note them here because the listing gives no hint of
them:

* The sort computes every rank in B cycles and then moves every pole and
  weight to its position in one cycle. The two maxima of the tolerance are
  taken over the lanes during the rank count, which is allowed because
  their order is free, so the tolerance phase only forms tol and the live
  flags.
* One close-pole tree step takes 17 cycles (sub-steps 0 to 16). The
  squares and tg issue in sub-step 0, zz and tg·z_i in 2, the divide, the
  square root and both sides of the test in 4, tg·ss in 12 and the two new
  poles in 14. They land in sub-step 16, and the next tree step reads them
  in the cycle after. Every lane of a pair computes the whole step, and
  only the two lanes of the pair keep its results.
* msv_dcsec is idle during the tree, so it forms w0 and sumw there. Its
  weights issue in cycle 0 of the tree, the sum passes the positions from
  cycle 5 and sumw is ready in cycle B + 10. The tree of level l takes
  17 l cycles, which is longer than B + 10 at every level up to
  K_MAX = 32 (17 against 12 at l = 1 and 85 against 42 at l = 5).
* The origin phase forms the weights of the live positions in its first 4
  cycles, beside gap and mid, and starts the evaluation at mid in cycle 4.
  The deflation count of the level is taken in its first cycle. The
  cosines and sines of the recorded rotations are formed in msv_dcvec
  during this phase, which does not use msv_dcvec otherwise.
* An iteration needs B + 50 cycles from its first difference to the new
  tau, which is written in its cycle B + 49. The first difference of the
  next pass, sub(d_j, d_o), does not need tau, and tau is first read two
  cycles later, so the next iteration (or the rank-one vector after the
  last one) starts in cycle B + 48. The origin phase ends the same way,
  with its tau written in cycle B + 29 and the first iteration starting in
  cycle B + 28.
* Inside an iteration f and fp are ready in cycle B + 21. Bq, cq and the
  bisection point follow in B + 25, ab4·f in B + 24, disc in B + 29, the
  square root in B + 37, the denominator of eta in B + 39, eta in B + 47
  and tau + eta in B + 49.
* The square root of the rank-one vector is still in flight when the
  eigenvector phase starts, and its result is taken in the fourth cycle of
  that phase, just before the first division needs it.
* Tree step t records at most one rotation in each group of 2^(t+1)
  positions, at the left position of its pair. The undo therefore visits
  the B/2^(t+1) groups of step t and not every position. A rotation uses
  both multipliers for two cycles and writes U twice, so a group issues
  every other cycle, and step t takes B/2^t + 5 cycles.
* The merge multiply forms row r of the left child and row H + r of the
  right child together, on the two multipliers and with the two U copies,
  so it issues B²/4 products a lane. The right row is written one cycle
  after the left one, because the Q RAM has one write port.

* The two units issue in the same cycle only in the close-pole tree and
  the origin phase. In the tree msv_dcsec uses two adders and one
  multiplier for the weight sum while msv_dcvec uses two adders, two
  multipliers, the divider and the square root, and in tree sub-step 0 of
  the first tree step three multipliers issue together. In the origin phase
  msv_dcvec forms the cosines and sines with the divider in cycle 0 and two
  multipliers in cycle 8, and the solver issues neither in those cycles.
  A lane therefore has six adders (the secular pass needs all six), three
  multipliers, one divider and one square root, 11 operators where the
  two units had 18.

  .. list-table:: Operator binding of a lane
     :header-rows: 1

     * - Operator
       - msv_dcsec
       - msv_dcvec
     * - adders 0 and 1
       - adders 0 and 1
       - none
     * - adders 2 to 5
       - adders 2 to 5
       - adders 0 to 3
     * - multiplier 0
       - multiplier 0
       - none
     * - multiplier 1
       - multiplier 1
       - multiplier 0
     * - multiplier 2
       - none
       - multiplier 1
     * - divider, square root
       - divider, square root
       - divider, square root

  Ownership follows the phase cycles of the latency table, in which an
  iteration is B + 48 cycles. The solver owns the shared operators in
  cycles 1 to B + 27 of the origin phase and 1 to B + 47 of every
  iteration, except multiplier 1 in origin cycle 8, and msv_dcvec owns
  them in every other cycle. The solver issues its last operation, tau +
  eta on its own adder 0, in cycle B + 47, and the new tau of cycles
  B + 48 and B + 49 is a register write. In cycle 0 of the next phase the
  solver issues only sub(d_j, d_o) on its own adder 0, and after the last
  iteration it issues nothing, so the rank-one vector owns adders 2 to 5
  from its cycle 0. The root λ_p = add(d_o, tau) is formed by msv_dcvec
  on its adder 3 (lane adder 5) in cycle 0 of the eigenvector phase. The
  owner is registered a cycle ahead, so the operand select is driven by a
  flop, and the results go back by the fixed binding. The checker of
  msv_dc_lane_ops asserts that no unit ever issues to an operator that it
  does not own in that cycle.
* The lanes decode their operator requests a cycle ahead. msv_dc_seq
  also presents the sequencer state of the next cycle (``ahead``), and
  msv_dcsec_decode and msv_dcvec_decode register from it the lane's block
  geometry (msv_dc_geom_ahead, block base and the lane's offset included),
  every step compare of the request selects and the bus position of every
  streamed operand. The path from a flop to the
  first stage of an operator is then the request select, the cross-lane
  operand select and the owner select of msv_dc_lane_ops. The solver's
  split position enters its decode as well. It is written in origin cycle
  0 and first compared for evaluation cycle 14, so the early compare
  always sees its final value. The live flags of a close-pole pair change
  in the cycle before the pair is read, so they cannot be decoded early.
  msv_dcvec_decode registers instead which lanes hold the two halves of
  the close-pole group at the coming tree step, and msv_dcvec_select masks
  those windows with the live flags and picks the pair's poles and weights
  through a tree of 2:1 selects. Every merge lane keeps one copy of its
  live flag for each group of four engine lanes (``LIVE_GROUP_LANES``),
  and the merge and solver lanes of a group read that group's copies, so
  no flop drives all the lanes of an engine. A merge lane reads its Q RAM in the merge
  multiply only in the step whose column is its own position, and in the
  result write only when its lane index is below K. No cycle of the
  schedule changes.
* There is no reciprocal unit. A lane never needs a reciprocal in a cycle
  in which it divides, so every ``recip(x)`` of the listing is formed as
  ``div(ONE, x)`` on the lane's divider, with the same latency. Both are
  correctly rounded with the same flush rules, and a comparison of the
  reference model's two operators over all 2^32 inputs, run once by hand,
  found no difference. No regression test repeats that comparison.

None of this changes an operand or an accumulation order of the listing.
The stage testbench (``make dc-test``) checks the finish of every job
against lat_dc and prints the cycles of each level.

.. list-table:: lat_dc at iters = 10, level cycles of k = 4 and 8 measured by ``make dc-test-k8`` and of k = 16 by the same testbench built with K_MAX = 16
   :header-rows: 1

   * - k
     - Level cycles (l = 1, 2, …)
     - One iteration (l = 1, 2, …)
     - Stage (lat_dc)
     - Planning budget
   * - 4
     - 642, 701
     - 50, 52
     - 1,365
     - none given
   * - 16
     - 642, 701, 803, 1,009
     - 50, 52, 56, 64
     - 3,213
     - about 2,850
   * - 32
     - 642, 701, 803, 1,009, 1,495
     - 50, 52, 56, 64, 80
     - 4,756
     - about 4,300

The whole job at M = 64, K = 16, T = 16 and iters = 10 takes 5,843 cycles
against the cap of 6,000, and at M = K = T = 32 it takes 10,810 against
12,000 (the table of the Schedule page, generated by ``make schedule``).
The stage is still above its planning budget. The secular iterations are
now 2,220 of the 3,213 cycles at k = 16, and their chain (the reciprocal,
the pass over the poles, the quadratic with its square root and divide) is
what is left to shorten.
