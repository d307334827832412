.. ============================================================================
.. architecture_ladder.rst : ladder steps, programs and their cycle counts
.. ============================================================================

Ladder Steps and Programs
=========================

Binary curves use the x-only López-Dahab Montgomery ladder. A step for scalar
bit k computes the sum of the pair and the double of one member from the
projective pair (X_E, Z_E), (X_O, Z_O), held in the even and odd registers of
two register pairs. The double reads its input through the swap-select of the
source address, with swap = k XOR the previous bit, so no data is swapped. The
sum is symmetric in the pair and reads fixed addresses. The base point x and
sqrt(b) are the multiplier constants 0 and 1, loaded by G2_SETC before the
ladder.

Operations
----------

The step contains six multiplies and four squarings, listed in program order
in the table below. S2 is the square for the next step, so the loop is entered
after one S2 for the first step.

========  ============  ===============================  ============
Name      Operation     Value                            Destination
========  ============  ===============================  ============
T2        G2_MUL        X_O * Z_E                        temporary
T1        G2_MUL        X_E * Z_O                        temporary
S1        G2_SQR        X_swap ^ 2                       temporary
Zd        G2_MUL        S1 * S2                          Z_E
TT        G2_MULCX      S2 * sqrt(b) + S1                temporary
Z3        G2_SQR        (T1 + T2) ^ 2, sources XORed     Z_O
ACC       G2_MUL        T1 * T2, acc = 1                 none
X3        G2_MULC       x * Z3 + ACC                     X_O
S2        G2_SQR        Z_swap ^ 2, next step            temporary
Xd        G2_SQR        TT ^ 2                           X_E
========  ============  ===============================  ============

The scalar register steps to the next bit when X3 is issued. S1 of the current
step is issued before that point and S2 of the next step after it, so each
swap-selected read sees the swap bit of its own step. A swap-selected source
waits until both registers of its pair are ready, so the stall pattern never
depends on the bit.

Slot Table
----------

The ladder runs at 12 cycles a step. An accumulating multiply (ACC) keeps its
unreduced product in the multiplier and passes no reducer, so it takes neither
a reducer slot nor a write cycle. T1 belongs to the next step and closes the
loop body, and one T1 is issued before the loop for the first step. The slot
table below gives the issue and write cycles relative to the issue of T2, with
multiply and square latencies of 5 and 2 cycles (m up to 192). Every
instruction reads at most two registers, and the write cycles are distinct
modulo 12.

========  =====  =====  =================================
Name      Issue  Write  Notes
========  =====  =====  =================================
T2        0      5      needs X_O written at 0
S1        1      3
Zd        3      8      waits for S1
TT        4      9
Z3        5      7      waits for T2
ACC       6      none   accumulator only
X3        7      12     next step's cycle 0
S2        8      10
Xd        9      11
T1        11     16     next step's T1, cycle 4
========  =====  =====  =================================

The loop-carried chain is T2, Z3 and X3, 5 + 2 + 5 cycles. The sequencer test
measures the period as the distance between successive X3 issues (12 cycles
on sect163k1).

Thirteen-Cycle Order
--------------------

While ACC still passed the reducer, a search over the issue orders found no
period below 13 cycles, with T1 issued right after T2 in the same step. That
order is no longer used.

Entry and Exit
--------------

The ladder starts from (O, P) = ((1, 0), (x * r, r)) with r a random field
element, so leading zeros of the blinded scalar need no special case. Loading
the scalar register presents its top bit at once. After the last step the
register shifts in a zero, so the swap bit equals the last scalar bit and a
swap-selected read of X_E or Z_E returns kP, while X_O and Z_O return
(k + 1)P.

ECDH, POINT_MUL and VALIDATE share one entry per field, and the binary and
prime entries share the scalar code. The program loads P from in0, then loads
k from in1 or reads the key slot and compares the value with n, and only then
checks P, runs the subgroup ladder where one is needed and makes its draws. A
scalar or key that is not below n therefore ends the job before any ladder.
The range branches are the only ones that test the key, and each ends the job.

Prime XZ Ladder Step
--------------------

Prime Weierstrass curves whose entry names the XZ ladder (h*n divisible by 2
or 3) use an x-only XZ Montgomery ladder, with the multiplicative
differential addition of Brier and Joye and the difference fixed at the base
point x. The other prime curves run their last 67 steps on it (section 5.6),
and the subgroup checks with the public scalar n always use it. Every value
is in Montgomery form (GP_MUL with context P), with a, b, 4b and x converted
once by a product with R^2 mod p. As in the binary ladder, the double is
written to the even pair and the sum to the odd pair, the double reads its
input through the swap-select, and the scalar steps on T3, after the last
swap-selected read. The step computes the formulas below.

* Double: X' = (X^2 - aZ^2)^2 - 8bXZ^3 and Z' = 4(XZ(X^2 + aZ^2) + bZ^4).
* Sum: X+ = 2(X1Z2 + X2Z1)(X1X2 + aZ1Z2) + 4b(Z1Z2)^2 - x(X1Z2 - X2Z1)^2
  and Z+ = (X1Z2 - X2Z1)^2.

The step issues the 20 products of the table below in program order, with
the ALU additions placed where their operands are ready. The products that
read only the Z registers and X_E come first, so the next step can start
before X_O is written.

========  ===========================  ===========
Name      Value                        Destination
========  ===========================  ===========
T1        X_E * Z_O                    temporary
T4        Z_E * Z_O                    temporary
ZZ        Z_swap ^ 2                   temporary
T2        X_O * Z_E                    temporary
XX        X_swap ^ 2                   temporary
XZ        X_swap * Z_swap              temporary
T3        X_E * X_O, scalar step       temporary
aZZ       a * ZZ                       temporary
ZZ2       ZZ ^ 2                       temporary
Zs        (T1 - T2) ^ 2                Z_O
XZ3       XZ * ZZ                      temporary
aT4       a * T4                       temporary
t2        (XX - aZZ) ^ 2               temporary
T4s       T4 ^ 2                       temporary
bZZ2      b * ZZ2                      temporary
bXZ3      4b * XZ3                     temporary
Zp        XZ * (XX + aZZ)              temporary
xZs       x * Zs                       temporary
UW        (T1 + T2) * (T3 + aT4)       temporary
bT        4b * T4s                     temporary
========  ===========================  ===========

The multiplier takes a product every 8 cycles at four words, so the step
needs 160 cycles of multiplier time. The latency of the last products and
the additions that form X_O add about 20 cycles. The sequencer testbench
(``make test-seq-rtl``) measures a step period of 96 cycles on secp128r2,
at two words.

The ladder starts from (O, P) = ((R, 0), (x * r, r)) with r a field draw,
taken as a Montgomery value as it is. The doubling of O and the sum O + P
give O and P again, so leading zeros of the blinded scalar need no special
case. POINT_MUL checks h*P != O with log2(h) standalone doublings of the same
form, and the subgroup checks use the ladder with the scalar n.

Prime Co-Z Ladder
-----------------

A prime curve whose entry names the co-Z ladder (h*n prime to 6) runs the
co-Z Montgomery ladder of "Faster Montgomery and double-add ladders for short
Weierstrass curves" (M. Hamburg, TCHES 2020, no. 4), in the paper's form
of the Montgomery ladder step whose products fall in three rounds of at most
four independent products, for L - 67 steps, and the XZ ladder of section 5.5
for the last 67 steps. The ladder keeps the base point G
(or P), Q = jG and R = -(j + 1)G on one line with a common Z. The x values of
Q and R are held as differences from x_G in the pair X = (X_E, X_O), their
y values in the pair Y = (Y_E, Y_O), together with the line's slope m and a
scale S that the next step applies. A step reads both pairs through the
swap-select and computes the 8 products and 3 squares of the table below, in
program order. Y_O of a step is formed after the first two products of the
next step, so that the multiplier does not wait for the step's last product,
and the products on the loop-carried chain (A3, za and Y_E) are issued as
early as their operands allow.

========  =============================  ====================
Name      Value                          Destination
========  =============================  ====================
A1        X_swap * S                     temporary
A2        X_other * S                    temporary
Y_O       yRQ + Y_E of the last step     Y_O
A4        Y_other ^ 2                    temporary
A3        Y_swap * Y_other, scalar step  temporary
zb        A1 * A4                        temporary
X_E       A4 * A3                        X_E
J         A2 - A3                        temporary
m         J + A2 - A4                    slope
za        A2 * J                         temporary
J2        J ^ 2                          temporary
X_O       za + zb                        X_O
D         X_O - X_E                      temporary
S         D ^ 2                          scale
yRQ       m * D                          temporary
yQ3       D - J2                         temporary
Y_E       yQ3 * A4                       Y_E
========  =============================  ====================

The ladder starts from the tangent at the base point (j = 1), scaled by the
field draw r as in the paper's set-up: x_P = x*r,
y_P = 4(x_P^3 + a x_P r^2 + b r^3) and m = 3x_P^2 + a r^2 give
X = (m^2 - 3x_P y_P, 0), Y = (2m X_E + y_P^2, y_P^2) and S = X_E^2. Because
the start stands for a one above the top bit, the ladder computes (2^L + s)G
for the L-bit scalar s in the scalar register. The program therefore lowers
k by T = 2^L mod n before the blinding word is added, so that
s = ((k - T) mod n) + r*n and 2^L + s = k (mod n), and restores k after
RN_BLIND has read it. T is formed by L modular doublings of 1 in the ALU's n
context. Every co-Z curve has h = 1, because the table accepts the cofactors
1, 2, 4 and 8 only, so n stands for h*n here.

The co-Z formulas fail when a step starts from Q = R (2j + 1 = 0 mod n) or
produces O (j = 0 or -1 mod n). After t steps j is below 2^(t + 1), and the
co-Z part runs L - 67 = bits(n) - 3 steps, so j stays below
2^(bits(n) - 2) < (n - 1)/2 whatever k and r are. Every exceptional case
therefore falls in the last 67 steps, which the complete XZ ladder runs, and
no step needs a data-dependent correction. The paper's own completion, which
avoids the neutral point by extra conditional swaps in the late steps, is not
built. ``make test-coz-ladder`` checks this argument over every scalar of
small prime-order curves.

At the hand-over the line through the three points gives
12 X_G = m^2 - 4(X_E + X_O) in the ladder's scale, so each point has
x = x_G * (12 X_G + 12 X) / (12 X_G). The XZ pair is written as
(x_G(12 X_G + 12 X_O), 12 X_G) to the even registers and
(x_G(12 X_G + 12 X_E), 12 X_G) to the odd ones, because X_O holds jG after
a zero bit, the reverse of the XZ ladder's order. The tail then runs the
XZ ladder's own step. Its loop takes the count of 67, and the first
instruction of its body is a jump past the XZ ladder's loop head, so the
step's loop end returns to that jump and the last step leaves by the XZ
ladder's exit. The jump costs one cycle a step. A base point with x = 0
(a public input) has no such hand-over and runs the XZ ladder for all L
steps. The lowered k, the co-Z loop, the hand-over and the tail are the same
instruction sequence for every scalar and key. The program is selected by
the entry's ladder field and by x = 0 only.

Prime y-Recovery and Release
----------------------------

The ladder ends with (X1, Z1) = kP and (X2, Z2) = (k + 1)P. Z1 = 0 ends the
job with POINT_INFINITY. Otherwise y is recovered with the formula of Okeya
and Sakurai, and both coordinates share one inversion, as follows.

* N = 2b * Z1^2 * Z2 + Z2 * (aZ1 + xX1) * (xZ1 + X1) - X2 * (xZ1 - X1)^2.
* D = 2y * Z1^2 * Z2, the denominator of both coordinates.
* x_k = 2y * Z1 * Z2 * X1 / D and y_k = N / D.

IV_INV returns the plain inverse of the Montgomery value D, that is
D^-1 * R^-1, and one product with R^2 turns it into the plain inverse of D's
value, so the two products that follow give plain coordinates. When Z2 = 0
(k = n - 1) the formula gives zero, and kP = -P is selected by AL_SEL on the
zero flag of Z2 instead of a branch. The result is then converted back to
Montgomery form and checked on y^2 = x^3 + ax + b. A failed check ends the
job with FAULT.

Key Generation
--------------

KEYGEN draws d with RN_DRAW and repeats the draw while it returns FlagError,
then makes the blinding word and the field draw of the ladder, computes
Q = d*G and runs the release check. The key is written to the job's slot
with KS_WRITE before Q is stored. A refused slot write ends the job with
KEY_ERROR and nothing is stored. KEYGEN never reads its slot, so the
sequencer counts the destination as the job's slot by the opcode, and a FAULT
zeroizes it whether or not KS_WRITE has run.

Signature Generation
--------------------

SIGN loads e, reads d from the slot and ends with KEY_ERROR when the read
fails, d >= n or d = 0. It then draws the nonce k, blinds it, draws the field
element and runs the ladder of the curve with its release check. The
remaining steps use the n context of the prime multiplier, the ALU and the
inverter, as follows.

1. r = x mod n by nine AL_RED steps. x is below 2^m or p, which is below 9n
   for every cofactor the curve table accepts.
2. e is masked to bits(n) bits with a mask built from n by shifts of 1 to
   512 bits, and reduced by one AL_RED.
3. s = (e + r*d) / k with r*R = r * R^2, r*d = (r*R) * d, k^-1 from IV_INV
   and k^-1*R = k^-1 * R^2, so the last product gives s in plain form.
4. r = 0 or s = 0 starts again at the nonce draw, a public event.
5. r is stored at out0 and s at out0 + S.

The instruction sequence of one attempt does not depend on d or k. The
signing key is kept in register 31, which no ladder uses.

Signature Verification
----------------------

VERIFY loads Q from in0, e from in1 and r and s from in2, in that order, so
an error on any operand ends the job with BUS_ERROR before any point check.
Each operand is read once. The program then runs the point checks of
VALIDATE on Q, and r and s outside [1, n-1] end the job with VERIFY_FAIL.

The inverter starts w = s^-1 (n context) as soon as the curve entry's n has
been read, so that the inversion runs beside the point checks, the range
checks, the masking of e and the precomputation of G + Q. Its result goes to
RHn, which none of these writes, and is not used when s fails its range
check. e waits through the checks in RW8 on a binary curve and in ROne on a
prime curve, because the prime subgroup ladder writes RW8 and no prime check
reads ROne. ROne is set to 1 again before the range checks. e and r are
taken to Montgomery form while the inversion runs, so u1 = e*w and u2 = r*w
follow the inverse by one product each. A job that fails a check still waits
in its drain until the inverter has answered.

The program then computes R = u1*G + u2*Q in one pass over the bits of both
scalars, most significant first (Straus-Shamir): one doubling a bit, then the
mixed addition of G, Q or the precomputed G + Q when either bit is set. The
scalars and points are public, so the program branches on the scalar bits
(CdScalar0 for u1, CdScalar1 for u2) and on every exceptional case. Nothing
is blinded and no draw is made.

Prime curves use Jacobian coordinates (X, Y, Z) with Z^2 carried from step to
step, for any a. The products are the ones below, and the multiplier, not
their dependence, sets most of the step time.

* Doubling, 10 products: Z^4, aZ^4, X^2, Y^2, YZ, S0 = X*Y^2, Y^2*Z^2, Y^4,
  M^2 and M*(S - X1), with M = 3X^2 + aZ^4, S = 4*S0, X1 = M^2 - 2S,
  Y1 = M*(S - X1) - 8Y^4, Z1 = 2YZ and Z1^2 = 4*Y^2*Z^2 by additions.
* Mixed addition of (x2, y2), 12 products: x2*Z^2 (with the doubling's Y^2,
  U2 = 4*x2*Z^2*Y^2 comes two products after Y), y2*Z1, S2 = y2*Z1*Z1^2,
  H = U2 - X1, R = S2 - Y1, H^2, H^3, V = X1*H^2, R^2, Z3 = Z1*H,
  Z3^2 = Z1^2*H^2, Y1*H^3 and R*(V - X3), with X3 = R^2 - H^3 - 2V.

Z^4 and X^2 of the next step are issued at the end of each step, with the
scalar step, so they overlap the last product of the current one. The 22
products of a doubling and addition take 176 cycles of multiplier time on
P-256.

G + Q is precomputed with one Jacobian addition of the affine G and Q, which
gives (X, Y, H) with H = xQ - xG. Instead of an inversion, the whole pass runs
on the isomorphic curve y^2 = x^3 + aH^4 x + bH^6, to which (x, y) maps as
(xH^2, yH^3). There G, Q and G + Q are all affine, and a is replaced by aH^4.
The final Z is multiplied by H. xQ = xG means Q = G or Q = -G, and u2 is then
folded into u1 (u1 + u2 or u1 - u2 mod n) and the pass runs on G alone.

Binary curves use López-Dahab coordinates (X, Y, Z), x = X/Z and y = Y/Z^2,
with the doubling of López and Dahab (5 products, 5 squarings) and the mixed
addition of Hankerson, Menezes and Vanstone (Guide to Elliptic Curve
Cryptography, algorithm 3.25, 10 products with two accumulating ones, 5
squarings), both for any a and b, with b and a as the multiplier constants 0
and 1. G + Q is formed affine with one field inversion. The part of the
doubling that needs only X and Z (X1, Z1, Z1^2 and bZ^4) is issued with the
scalar step at the end of the previous step.

The exceptional cases are handled as follows.

* Leading zero bits, u1 = 0: a first loop runs while the accumulator is O and
  only steps the scalars. The first set bit loads G, Q or G + Q with Z = 1,
  and the main loop takes over with the remaining count (loop source LcRest,
  the running count less one). Both scalars zero ends with VERIFY_FAIL.
* The added point equals the doubled accumulator (H = 0 and R = 0, or B = 0
  and A = 0 on a binary curve): the accumulator is set to the added point and
  the doubling path runs on it.
* The added point is the negative of the accumulator (H = 0, R != 0): the
  sum is O, and the program goes back to the first loop, which picks up at
  the next set bit.
* A doubled accumulator of O (Z1 = 0, from O or from a point of order 2,
  because an LD doubling of a point with X = 0 gives O): tested on the zero flag of YZ
  (Z1^2 on binary curves) before each addition, and the sum is the added point.
* A final sum of O (Z = 0): VERIFY_FAIL.

x(R) mod n = r is tested without an inversion. With Zt the final Z times H
(prime) or the final Z (binary), the program compares X with c*Zt^2 (prime,
with X taken out of Montgomery form) or with c*Zt (binary) for c = r,
r + n, r + 2n, ... while c < p (or 2^m), so h > 1 and n > p are exact. The
candidate sums use the ALU with its P modulus set to 2^575, so they do not
wrap.

X25519
------

X25519 follows the ladder of RFC 7748 with a24 = (A - 2)/4, computed once as
(A - 2) * ((p + 1)/2)^2 in Montgomery form. u is masked to 255 bits and
reduced by one AL_RED. The scalar is clamped by shifts and masks, where the
masks 2^255 - 1 and 2^254 - 1 are made by AL_SUB of 0 - 1 in the n context
with the modulus set to 2^255 or 2^254, because X25519 has no other use for
that context. The scalar is loaded directly into the scalar register, and the
ladder starts from ((1, 0), (u * r, r)) with one field draw r.

The step has 4 ALU additions on swap-selected registers and 10 products:
AA, BB, DA, CB, a24 * E, AA * BB, (DA - CB)^2, (DA + CB)^2, E * (AA + a24 E)
and u * (DA - CB)^2. The result u = X/Z uses one inversion. An all-zero result
ends the job with POINT_INVALID. The release check tests that u is a root of
the x-only difference relation of the final pair,

(X1 Z2 - X2 Z1)^2 u^2 - 2((X1 X2 + Z1 Z2)(X1 Z2 + X2 Z1) + 2A X1 X2 Z1 Z2) u
+ (X1 X2 - Z1 Z2)^2 = 0,

and a failure ends the job with FAULT.

Curve Load
----------

The sequencer invalidates the target entry of a permitted CURVE_LOAD while it
checks the job (``load_open``), before the program starts, so that an abort
or a ring reset in those cycles leaves the entry invalid as well. The
permission bit is sampled when the job is accepted, for this and for the
admission check. The program then discards the entry with CT_ABORT, which
also clears the staging state, and loads the header and
the six values, checks the header in the curve table, checks n, forms h*n and
writes n, h*n, a, b, Gx and Gy into the entry. The curve table derives the
bit lengths, the ladder length and the Montgomery constant of each value as
it is written. The checks that follow depend on the field, as the table below
gives, in program order. The first failed check discards the entry again and
ends the job with CURVE_ERROR, and CT_COMMIT makes the entry valid after the
last check.

==========  ==============================================================
Field       Checks and constants after the common part
==========  ==============================================================
Binary      a, b, Gx and Gy below 2^m, b != 0, sqrt(b), G on the curve,
            n*G = O on the binary ladder
Prime       p odd and above 3, a, Gx, b and Gy below p, R and R^2 mod p,
            4a^3 + 27b^2 != 0, G on the curve, n*G = O on the XZ ladder
Montgomery  p odd and above 3, a and Gx below p, R and R^2 mod p,
            A^2 != 4
==========  ==============================================================

The prime checks work on Montgomery forms. 27b^2 is formed by six
additions, and A^2 is compared with 4R. The subgroup check loads n into the
scalar register and enters the XZ ladder at its loop from ((R, 0), (xR, R)),
with a, b and 4b in the registers that the ladder reads. The ladder's exit
returns to the load program when the job is a CURVE_LOAD, and the
swap-selected Z of the even pair must then be zero. The loop count is the
ladder length of the entry, so n is preceded by at least 64 zero bits, which
cost steps but need no special case.

The CURVE_LOAD figures below were measured by ``make test-seq-rtl``, and
those of P-384 and P-521 by ``make test-seq-rtl SEQ_ARGS=+verify_curves``,
from job accept to done, on the same harness as the figures of section 5.14.
The prime loads are dominated by the ladder, which has 20 products a step.
They were measured while the harness's DMA model held at most four loads, and
have not been measured again since it holds eight.

=============  ============  ==========
Curve          Ladder steps  CURVE_LOAD
=============  ============  ==========
secp128r2      192           20,481
P-256          320           61,256
P-384          448           230,761
P-521          585           647,433
curve25519     none          3,541
=============  ============  ==========

Program Bits and Registers
--------------------------

The shared ladder exits branch on the program bits kept in register 11, which
the scrub clears at the end of every job. The bits are listed in the table
below.

=====  =========  ===========================================
Bit    Name       Set by
=====  =========  ===========================================
0      subgroup   the n*P ladder of VALIDATE, ECDH and VERIFY
1      keygen     KEYGEN
2      sign       SIGN
3      verify     VERIFY, until the checks of Q and r, s are done
=====  =========  ===========================================

Measured Figures
----------------

The figures below were measured by ``make test-seq-rtl`` from job accept to
done, with the multipliers, ALU, inverter, random unit and keystore as RTL
and the DMA and curve table as models (memory latency 12 cycles). They
exclude the descriptor fetch and the completion write. They were measured
while the DMA model held at most four loads, and the VERIFY row, whose
program has five loads, has not been measured again since it holds eight.
The top-level counts of the other programs did not change when the engine's
own load queue was deepened (README, section Measured results).

===============================  ==========  ==========  ==========
Figure                           sect163k1   sect283k1   P-256
===============================  ==========  ==========  ==========
Ladder steps                     228         347         253 + 67
POINT_MUL, memory scalar         3,419       9,309       47,862
ECDH, cofactor mode              3,391       9,261       as plain
ECDH, plain mode                 6,158       17,614      47,846
KEYGEN                           3,452       9,218       47,791
SIGN                             5,084       11,919      50,239
VERIFY                           12,639      30,645      48,946
===============================  ==========  ==========  ==========

Plain-mode ECDH on a binary curve runs a second ladder with the public scalar
n to check that the peer point is in the subgroup, which roughly doubles its
count. X25519 on curve25519 takes 41,069 cycles. The same test measures a
co-Z step period of 125 cycles on P-256, where the step needs 88 cycles of
multiplier time, because three products and five additions form its
loop-carried chain at a product latency of 29 cycles.

VERIFY counts depend on the scalars' bits, and OpenSSL's signatures change
from run to run, so they move by a few per cent (48,885 to 50,763 cycles on
P-256 over the three signatures of one ``SEQ_ARGS=+verify`` run). The joint
multiplication is faster than the two ladders it replaced on prime curves,
but slower on binary curves (they took 11,262 and 29,885 cycles), where the
12-cycle x-only ladder step is hard to beat with López-Dahab additions.
``make test-seq-rtl SEQ_ARGS=+verify_curves`` measures VERIFY at 112,776
cycles on sect571r1, 182,826 on P-384 and 535,052 on P-521.

The inversion of s in VERIFY is hidden on binary curves and on secp128r2,
where the order check of Q runs a ladder. On P-256 (h = 1) the checks of Q,
the range checks, the masking of e and the precomputation of G + Q cover
about 470 of its 2,229 cycles, and the program waits another 1,770 cycles
for the inverse before u1 and u2. A VERIFY that is rejected before the pass
therefore takes 2,319 cycles on P-256. These figures come from the issue
trace of the same test (``SEQ_DEBUG=1 make test-seq-rtl SEQ_ARGS=+verify``).

The top-level testbench measures the counts below at the ports, from the
B response of the doorbell write to the B response of the completion
record write, with ``make test-top-long``
(``cycles_prime_ops_secp256r1``, ``cycles_prime_ops_secp384r1`` and
``cycles_prime_ops_secp521r1``). The SIGN targets are checked by
``cycles_ecdsa_secp256r1`` (``make test-top``) and ``cycles_sign_secp521r1``
(``make test-top-long``), which measure the same SIGN counts.

=========  ==========  ==========  ==========  ============
Curve      SIGN        ECDH        KEYGEN      SIGN target
=========  ==========  ==========  ==========  ============
P-256      50,274      47,878      47,823      70,000
P-384      150,283     146,770     146,673     none
P-521      394,691     390,134     389,877     550,000
=========  ==========  ==========  ==========  ============

At nine words the co-Z step is bound by the multiplier's occupancy, 11
products of 54 cycles, against 20 products for an XZ step. P-256 VERIFY
takes 48,942 cycles at the ports against a target of 90,000
(``cycles_ecdsa_secp256r1``).
