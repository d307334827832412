Ladder steps and programs
=========================

Binary curves use the x-only López-Dahab Montgomery ladder. A step for scalar
bit k computes the sum of the pair and the double of one member from the
projective pair (X_E, Z_E), (X_O, Z_O), held in the even and odd registers of
two register pairs. The double reads its input through the swap-select of the
source address, with swap = k XOR the previous bit, so no data is swapped. The
sum is symmetric in the pair and reads fixed addresses. The base point x and
sqrt(b) are the multiplier constants 0 and 1, loaded by G2_SETC before the
ladder.

1. Operations
-------------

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

2. Slot table
-------------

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

3. Thirteen-cycle order
-----------------------

While ACC still passed the reducer, a search over the issue orders found no
period below 13 cycles, with T1 issued right after T2 in the same step. That
order is no longer used.

4. Entry and exit
-----------------

The ladder starts from (O, P) = ((1, 0), (x * r, r)) with r a random field
element, so leading zeros of the blinded scalar need no special case. Loading
the scalar register presents its top bit at once. After the last step the
register shifts in a zero, so the swap bit equals the last scalar bit and a
swap-selected read of X_E or Z_E returns kP, while X_O and Z_O return
(k + 1)P.

5. Prime ladder step
--------------------

Prime Weierstrass curves use one x-only XZ Montgomery ladder for every group
order, with the multiplicative differential addition of Brier and Joye and
the difference fixed at the base point x. The co-Z ladder named by the
entry's ladder field is not built, so that field has no effect. Every value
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
the additions that form X_O add about 20 cycles, and the sequencer testbench
measures a step period of 180 cycles on P-256.

The ladder starts from (O, P) = ((R, 0), (x * r, r)) with r a field draw,
taken as a Montgomery value as it is. The doubling of O and the sum O + P
give O and P again, so leading zeros of the blinded scalar need no special
case. POINT_MUL checks h*P != O with log2(h) standalone doublings of the same
form, and the subgroup checks use the ladder with the scalar n.

6. Prime y-recovery and release
-------------------------------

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

7. Key generation
-----------------

KEYGEN draws d with RN_DRAW and repeats the draw while it returns FlagError,
then makes the blinding word and the field draw of the ladder, computes
Q = d*G and runs the release check. The key is written to the job's slot
with KS_WRITE before Q is stored. A refused slot write ends the job with
KEY_ERROR and nothing is stored.

8. Signature generation
-----------------------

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

9. Signature verification
-------------------------

VERIFY loads in1 and in2 first, so an error on any operand ends the job with
BUS_ERROR before any point check, and then runs the point checks of VALIDATE
on Q. r and s outside [1, n-1] end the job with VERIFY_FAIL. It computes
w = s^-1, u1 = e*w and u2 = r*w in the n context, and then u2*Q and u1*G on
two ladders of the curve with the public scalar loaded directly, without
blinding or field draw. Each ladder has its own y-recovery and release check.
The affine sum of the two points is formed with one inversion, with public
branches for equal x (a doubling, or O when the y values differ), and u1 = 0
skips the second ladder. x of the sum reduced mod n by nine AL_RED steps is
compared with r.

Shamir's joint double-scalar multiplication is not built. The two ladders
take twice the ladder time, so P-256 VERIFY does not meet its target of
90,000 cycles (section 12).

10. X25519
----------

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

11. Program bits and registers
------------------------------

The shared ladder exits branch on the program bits kept in register 11, which
the scrub clears at the end of every job. The bits are listed in the table
below.

=====  =========  ===========================================
Bit    Name       Set by
=====  =========  ===========================================
0      subgroup   the n*P ladder of VALIDATE, ECDH and VERIFY
1      keygen     KEYGEN
2      sign       SIGN
3      verify     VERIFY
4      second     VERIFY, during the u1*G ladder
=====  =========  ===========================================

12. Measured figures
--------------------

The figures below were measured by ``make test-seq-rtl`` from job accept to
done, with the multipliers, ALU, inverter, random unit and keystore as RTL
and the DMA and curve table as models (memory latency 12 cycles). They
exclude the descriptor fetch and the completion write.

===============================  ==========  ==========  ==========
Figure                           sect163k1   sect283k1   P-256
===============================  ==========  ==========  ==========
Ladder steps                     228         347         320
POINT_MUL, memory scalar         3,422       9,313       60,532
ECDH, cofactor mode              3,396       9,266       as plain
ECDH, plain mode                 6,161       17,617      60,516
KEYGEN                           3,455       9,221       60,458
SIGN                             5,082       11,917      62,901
VERIFY                           11,262      29,885      125,408
===============================  ==========  ==========  ==========

Plain-mode ECDH on a binary curve runs a second ladder with the public scalar
n to check that the peer point is in the subgroup, which roughly doubles its
count. X25519 on curve25519 takes 41,069 cycles.

The top-level testbench measures at the ports 62,936 cycles for P-256 SIGN
against a target of 70,000, and 125,444 cycles for P-256 VERIFY against a
target of 90,000, which is not met. P-521 SIGN takes 650,542 cycles against
a target of 550,000, which is not met either. At nine words a product
occupies the multiplier for 54 cycles, so the 20 products of a step need
1,080 cycles over 585 steps, and a ladder with fewer products a step (the
co-Z ladder) is needed for that target.
