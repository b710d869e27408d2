Regularized solver
==================

The solver ``crb_solver`` solves the damped normal equations of the fit,

   (R~ + lambda_eff I) c~ = r~

for the 24 block-scaled basis functions held in the problem memory of the
correlation accumulator. It copies the problem into a working memory in the
solver number format, factors the damped matrix as L L^H by a right-looking
Cholesky factorization, and solves L^H c~ = y by back substitution. The cross
vector is carried through the factorization as a 25th row of the matrix, so the
forward substitution L y = r~ is done by the same updates as the
factorization. All arithmetic runs through one pipelined complex
multiply-accumulate unit, and the reciprocal square roots of the pivots come
from one pipelined reciprocal square root unit. Every update of one
factorization step touches a different matrix entry, so the multiply-accumulate
unit accepts a new operation every clock, and the partial sums of all entries
stay interleaved in the working memory. The schedule does not depend on the
data, and a solution takes 4,933 clocks.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 10 22 46

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_clk``
     - in
     - logic
     - engine clock
   * - ``i_rst_n``
     - in
     - logic
     - synchronous reset, active low
   * - ``i_start``
     - in
     - logic
     - one-clock start pulse, accepted while ``o_busy`` is low
   * - ``i_used``
     - in
     - logic [23:0]
     - basis entry j takes part in the fit when bit j is set, copied when a
       start is accepted
   * - ``i_cfg``
     - in
     - ``crb_solver_cfg_t``
     - lambda, damp_floor, diag_floor, cross_floor and epsilon in the solver
       format, copied when a start is accepted
   * - ``o_prob_rd_en``
     - out
     - logic
     - problem memory read
   * - ``o_prob_rd_addr``
     - out
     - logic [8:0]
     - problem memory address
   * - ``i_prob_rd_data``
     - in
     - ``crb_prob_entry_t``
     - entry read two clocks earlier
   * - ``o_busy``
     - out
     - logic
     - high from the clock after the start pulse to the clock before
       ``o_done``
   * - ``o_done``
     - out
     - logic
     - one-clock pulse at the end of the solution
   * - ``o_ill``
     - out
     - ``crb_ill_t``
     - ill-conditioning flags, valid from ``o_done`` to the next start
   * - ``o_coef``
     - out
     - ``crb_scomplex_t`` [24]
     - coefficient store c~_j, valid from ``o_done`` to the next start

The store and the flags are cleared when a start is accepted, so they read
zero while the unit is busy.

Arithmetic
----------

A word of the solver format (Adaptation engine, Solver number format) with
sign s, exponent field e and fraction f has the value
(-1)^s (1 + f 2^-27) 2^(e - 127) for e from 1 to 255. A word with e = 0 is
zero whatever its other bits hold, and every zero the solver produces is the
all-zero word. The largest magnitude is M = (2 - 2^-27) 2^128.

Every operation that rounds follows one rule. The exact result is rounded to a
28-bit significand, to nearest with ties to even, with an unbounded exponent.
If the exponent field of the rounded result would be below 1, the result is
zero. If it would be above 255, the result is M with the sign of the exact
result and the overflow flag of the solution is set. There are no other
special cases, because the format has no infinities or NaNs.

.. list-table:: Operations
   :header-rows: 1
   :widths: 24 76

   * - Operation
     - Result
   * - ``conv(m)``
     - the two's complement integer m times 2^-30, rounded. It is applied to
       the 48-bit fields of problem entries and to the 53-bit diagonal sum,
       and it can neither overflow nor underflow.
   * - ``add(a, b)``
     - a + b rounded. An exact cancellation gives zero.
   * - ``mul(a, b)``
     - a b rounded. A zero operand gives zero.
   * - ``neg(a)``
     - a with its sign inverted, exact. Zero stays the all-zero word.
   * - ``cmul(a, b)``
     - complex product a b with re = add(mul(a.re, b.re), neg(mul(a.im, b.im)))
       and im = add(mul(a.re, b.im), mul(a.im, b.re))
   * - ``cmulc(a, b)``
     - complex product a conj(b) with re = add(mul(a.re, b.re), mul(a.im, b.im))
       and im = add(mul(a.im, b.re), neg(mul(a.re, b.im)))
   * - ``sub(x, p)``
     - complex update x - p, computed per component as add(x.re, neg(p.re))
       and add(x.im, neg(p.im))
   * - ``scale(a, g)``
     - a times the real value g, computed as (mul(a.re, g), mul(a.im, g))
   * - ``less(a, b)``
     - true when the value of a is below the value of b, compared exactly

A complex multiply-accumulate therefore rounds every real product, then the
sum or difference of the two products of each component, then the
accumulation. Because ``add`` is commutative, the order of the two operands of
one ``add`` does not matter, and only the order of the accumulated terms,
given below, affects the result.

The mean of the diagonal uses the constant RCP[n], which is 1/n rounded to the
solver format for n from 1 to 24 (no ties occur), with RCP[0] = 0.

Reciprocal square root
----------------------

The unit returns an approximation of 1/sqrt(d) for a positive d with exponent
field e and fraction f. With the significand M = 2^27 + f (28 bits),

- for odd e, X = M and h = (e - 127) / 2,
- for even e, X = 2 M and h = (e - 128) / 2,

so that d = X 2^-27 2^(2h) with X 2^-27 in [1, 4). The seed index is
X[28:21], which lies in 64 to 255, and the seed table holds

   S[i] = floor(2^15 / sqrt((i + 0.5) / 64) + 0.5)

as 16-bit integers. With Y = S[X[28:21]] 2^13, two Newton steps follow, each
computing in unsigned integers

   A = floor(Y Y / 2^28)

   B = floor(X A / 2^27)

   C = 3 2^28 - B

   Y = floor(Y C / 2^29)

The result is the word with sign 0, exponent field 126 - h and fraction
Y - 2^27. A run over every X (``dv/scripts/gen_solver_tables.py --check``)
shows that the final Y lies in [2^27, 2^28 - 1] and that C stays between
2^29 - 2^21 and 2^29 + 2^21, so the result is exact as written and needs no
normalization. Its error is below 1.25 units of its last place. For a zero
or negative d the unit uses the fields as they are, and the result is never
used because the pivot flag is already set.

Solution
--------

Let n be the number of used entries. The working matrix A is the lower
triangle of a 25 x 25 matrix with rows and columns 0 to 24, without the entry
(24, 24). Rows and columns 0 to 23 hold the damped matrix, and row 24 holds the
conjugate of the cross vector. The problem memory entry of (a, b), a <= b, is
written R_ab below, and r_a is the cross vector entry.

Loading
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Entry
     - Initial value
   * - A_ba, a < b, both used
     - (conv(R_ab.re), neg(conv(R_ab.im)))
   * - A_jj, j used
     - (conv(R_jj.re), 0). The imaginary field of a diagonal entry is not used.
   * - A_24,a, a used
     - (conv(r_a.re), neg(conv(r_a.im)))
   * - A_jj, j unused
     - (1, 0), never damped or checked
   * - every other entry
     - zero

The rows and columns of unused entries are zero away from the diagonal, so
their coefficients come out as zero and they take no part in the mean, the
maxima or the checks.

Damping and checks
~~~~~~~~~~~~~~~~~~

The diagonal sum S is the exact sum of R_jj.re over the used j, a 53-bit
integer. Then

   mean = mul(conv(S), RCP[n])

   lambda_eff = add(mul(lambda, mean), damp_floor)

and every used diagonal becomes A_jj.re = add(A_jj.re, lambda_eff). With
R_max the largest conv(R_jj.re) over the used j (zero when n = 0),

   D_max = add(R_max, lambda_eff)

   thr = mul(epsilon, D_max)

D_max equals the largest damped diagonal, because rounding is monotonic. The
cross norm starts at N = 0 and takes N = add(N, cmulc(v_j, v_j).re) for
j = 0 to 23 in this order, where v_j = (conv(r_j.re), conv(r_j.im)) for a used
j and zero otherwise.

.. list-table:: Ill-conditioning flags
   :header-rows: 1
   :widths: 18 82

   * - Flag
     - Set when
   * - ``no_signal``
     - n = 0, or R_max is zero or negative, or less(R_max, diag_floor)
   * - ``no_cross``
     - N is zero, or less(N, cross_floor)
   * - ``pivot``
     - for some used j the pivot d_j (below) is zero or negative, or
       less(d_j, thr), or any operation of the solution overflowed

The three flags are evaluated independently, and the whole schedule runs in
every case. An all-zero problem therefore ends with ``no_signal`` and
``no_cross`` set, whatever the floors hold and whatever the damping does to its
pivots. When any flag is set, the store keeps the zeros
written at the start. Otherwise o_coef[j] = c~_j for the used j and zero for the
others.

Factorization
~~~~~~~~~~~~~

For j = 0 to 23 in turn:

1. The pivot is d_j = A_jj.re. It is checked for a used j, and
   g_j = rsqrt(d_j).
2. For i = j + 1 to 24, A_ij = scale(A_ij, g_j). These are the entries L_ij.
3. For every k from j + 1 to 23 and every i from k to 24,
   A_ik = sub(A_ik, cmulc(A_ij, A_kj)).

Every entry receives one term per step, so its terms are accumulated in order
of ascending j. After step 23, row 24 holds the conjugate of the forward
substitution result, y_k = conj(A_24,k).

Back substitution
~~~~~~~~~~~~~~~~~

With w_k = y_k, for i = 23 down to 0:

1. c~_i = scale(w_i, g_i).
2. For m = i - 1 down to 0, w_m = sub(w_m, cmulc(c~_i, A_im)).

Each w_m thus accumulates its terms in order of descending i.

Timing
------

Clock 0 is the clock in which ``i_start`` is high. The solver reads every
problem memory entry once, one per clock in clocks 1 to 324, and
``o_prob_rd_en`` is low in every other clock. Clocks 1 to 24 read the
diagonal entries (j, j) in order of j, at address 24 j - j (j - 1) / 2.
Clocks 25 to 324 read all other addresses from 0 to 323 in ascending order.
The data of a read in clock t is taken in clock t + 2. Entries of unused basis
functions are read like the others and then discarded.

A multiply-accumulate operation is issued in one clock, reads the working
memory in the same clock and writes its result 20 clocks later. A pivot is
read in clock t and its reciprocal square root is usable by an operation
issued in clock t + 24. The phases follow each other as in the table, with
U_j = (24 - j) (25 - j) / 2 - 1 updates in factorization step j.

.. list-table:: Schedule
   :header-rows: 1
   :widths: 30 70

   * - Phase
     - Clocks
   * - load
     - reads in clocks 1 to 324, damping constants computed meanwhile
   * - damping
     - one operation per diagonal in clocks 325 to 348
   * - factorization step j
     - pivot read in clock T_j with T_0 = 349, cross norm term in T_j + 1,
       scaling from S_j = T_j + 24, updates from
       S_j + max(19, 24 - j), and
       T_(j+1) = S_j + max(19, 24 - j) + max(U_j, 21)
   * - back substitution step i
     - scaling in clock B_i with B_23 = S_23 + 19, updates from B_i + 19, and
       B_(i-1) = B_i + 19 + max(19, i)
   * - done
     - ``o_done`` in clock B_0 + 22 = 4,933

The duration is 4,933 clocks from the start pulse to ``o_done`` for every
input, flagged or not, against the budget of 8,000 clocks.

Accuracy
--------

Let A be the damped matrix of the used entries computed in double precision
from the same integers, with lambda_eff evaluated in double precision from the
same formula, and let c be the solution that ``numpy.linalg.lstsq`` gives for
A c = r~. For a solution without flags,

   ||c~ - c||_2 <= 4 n (3 n + 1) 2^-28 kappa_2(A) ||c||_2

where kappa_2 is the 2-norm condition number of A. The bound holds while its
right-hand side is below ``0.1 ||c||_2``. It follows from the backward error of
a Cholesky solution, ``(A + dA) c~ = r~`` with
``|dA| <= gamma_(3n+1) |L| |L^H|`` and the norm of ``|L| |L^H|`` at most
``n ||A||_2`` (Higham, Accuracy and Stability of Numerical Algorithms, section
10.1), with the unit roundoff 2^-28 of a 28-bit significand. The factor 4
covers the two roundings of a complex product, the conversion of the inputs and
the reciprocal square root, whose error is below 1.25 units of its last place.

Reset
-----

A reset in any clock of a solution returns the unit to idle in the next clock.
It stops the reads, clears ``o_busy``, the flags and the store, and gives no
``o_done``. A start in the first clock after the reset is accepted as usual.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Function
   * - ``crb_solver``
     - settings copy, used count and its reciprocal, flags, coefficient store
   * - ``crb_solver_sched``
     - phases and steps on their fixed clock tables, operation issue, working
       memory read addresses, and the operation descriptors that travel beside
       the multiply-accumulate unit
   * - ``crb_solver_work``
     - working memory, operand selection, column and solution registers,
       damping and threshold values, pivot checks and reciprocal square roots
   * - ``crb_solver_load``
     - problem memory reads, conversion, diagonal sum and largest diagonal
   * - ``crb_solver_cmac``
     - complex multiply-accumulate unit with four multipliers and four
       adders, 18 stages
   * - ``crb_solver_fmul``
     - floating-point multiply, five stages
   * - ``crb_solver_fadd``
     - floating-point add, six stages
   * - ``crb_solver_umul``
     - unsigned multiply, three stages. Each operand is split into its low 14
       bits and the rest, so the four partial products are at most
       16 x 16 bits, and the middle terms and the final sum each take one
       more stage.
   * - ``crb_solver_fix2sf``
     - conversion of an integer to the solver format, five stages
   * - ``crb_solver_rsqrt``
     - reciprocal square root, 23 stages
   * - ``crb_solver_pkg``
     - working matrix layout, comparison and operation descriptor
   * - ``crb_solver_table_pkg``
     - RCP constants, generated by ``dv/scripts/gen_solver_tables.py``; the
       seed table is ``crb_rsqrt_seed_pkg``, shared with the CFR stage and
       generated by ``dv/scripts/gen_rsqrt_seed.py``

The working matrix has 324 entries of 72 bits in column order, with the entry
(i, k) at 25 k - k (k - 1) / 2 + (i - k). The upper 64 bits of each entry are
held in three 128 x 64 memories and the lower 8 bits in a 384 x 8 array, all
behind ``crb_ram_1r1w``, and the memory output is registered before use. The
small array, the column of the current step, the solution vector w, the
reciprocal square roots and the store are held in flip-flops.
