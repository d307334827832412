Binary ladder step
==================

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

The slot table below gives the issue and write cycles for a step period of 13
cycles, relative to the issue of T2. The multiplier latencies are 5 cycles for
a multiply and 2 cycles for a square (m up to 192). Every instruction reads at
most two registers in its issue cycle, and the write cycles are distinct
modulo 13. ACC writes no register, but its product passes the multiplier's
shared reducer two cycles before its nominal write cycle, so that cycle is
taken as well.

========  =====  =====  =================================
Name      Issue  Write  Notes
========  =====  =====  =================================
T2        0      5      needs X_O written at 0
T1        1      6
S1        2      4
Zd        4      9      waits for S1
TT        5      10
Z3        6      8      waits for T1
ACC       7      12     reducer only, no register write
X3        8      13     next step's cycle 0
S2        9      11
Xd        12     14     next step's cycle 1, held from 10
========  =====  =====  =================================

Xd can be issued from cycle 10, when TT is written. Its write would then meet
the reducer slot of ACC (cycle 12) or the write of X3 (cycle 13), so it is
held until cycle 12. The loop-carried chain is T1, Z3 and X3, 5 + 2 + 5
cycles, plus one cycle because T1 is issued after T2.

3. Twelve-cycle order
---------------------

A period of 12 cycles is reached with the order below when an accumulating
multiply does not pass the reducer, which is the datapath contract for acc = 1.
T1 then belongs to the next step and is issued last, after Xd. With the
multiplier in its present form this order runs at 14 cycles, because the
reducer slot of ACC meets the write of Xd.

========  =====  =====
Name      Issue  Write
========  =====  =====
T2        0      5
S1        1      3
Zd        3      8
TT        4      9
Z3        5      7
ACC       6      none
X3        7      12
S2        8      10
Xd        9      11
T1        11     16
========  =====  =====

4. Entry and exit
-----------------

The ladder starts from (O, P) = ((1, 0), (x * r, r)) with r a random field
element, so leading zeros of the blinded scalar need no special case. Loading
the scalar register presents its top bit at once. After the last step the
register shifts in a zero, so the swap bit equals the last scalar bit and a
swap-selected read of X_E or Z_E returns kP, while X_O and Z_O return
(k + 1)P.

5. Measured figures
-------------------

The figures below were measured by the sequencer testbench from job accept to
done, with the multiplier, ALU, inverter, prime multiplier, random unit and
keystore as RTL and the DMA and curve table as models (memory latency 12
cycles). They exclude the descriptor fetch and the completion write.

==============================  ============
Figure                          sect163k1
==============================  ============
Ladder steps                    228
Step period                     13 cycles
POINT_MUL, memory scalar        3,619 cycles
ECDH, cofactor mode             3,593 cycles
ECDH, plain mode                6,576 cycles
==============================  ============

Plain-mode ECDH runs a second ladder with the public scalar n to check that
the peer point is in the subgroup, which roughly doubles its count.
