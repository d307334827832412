.. ============================================================================
.. architecture.rst : microarchitecture of the engine
.. ============================================================================

==========================
Lanzhou-PKA Architecture
==========================

.. sectnum::

Overview
========

The engine runs one job at a time on a single arithmetic datapath. The host
unit (``lzp_host``) selects a ring, fetches its descriptor through the memory
manager (``lzp_dma``) and hands the job to the sequencer (``lzp_seq``). The
sequencer runs the job's microcode program, issuing at most one operation per
cycle to one of eight units, and reports the status and cycle count back to
the host unit, which writes the completion record. The descriptor of the next
job can be fetched while the current one runs.

The units and their roles are listed in the table below.

==================  ==============================================================
Unit                Role
==================  ==============================================================
``lzp_host``        register port, 16 rings, weighted round-robin, prefetch,
                    completion records, coalescing, abort, ring reset, quiesce
``lzp_dma``         AXI4 manager: descriptor fetch, operand loads, result stores,
                    completion writes, realignment and byte order
``lzp_seq``         job control, microcode ROM, in-order issue with scoreboard,
                    write-port reservation, loops, two scalar registers
``lzp_rf``          32 x 576-bit register file, two reads and one write a cycle,
                    secret tag per entry, forwarding
``lzp_gf2mul``      GF(2^m) multiply and square, hybrid Karatsuba core,
                    programmable reduction
``lzp_gfpmul``      word-serial Montgomery multiplier, contexts p and n
``lzp_alu``         modular add, subtract and compare, select, shifts, bit length
``lzp_inv``         constant-time inversion, binary Euclid and prime divsteps
``lzp_rand``        entropy port, nonce draws, blinding, random field elements
``lzp_keystore``    64 key slots with owner and state, key window, secure port
``lzp_curvetab``    16 curve entries with derived constants
==================  ==============================================================

Configuration
=============

Every module takes the configuration struct ``lzp_cfg_t`` of ``lzp_pkg``, and
the request and response structs of its ports are type parameters. The build
values are listed in the table below.

==========================  ==========
Field                       Value
==========================  ==========
Rings                       16
Key slots                   64
Curve entries               16
Register-file entries       32
Operand width               576 bits
Binary multiplier chunk     192 bits
AXI data / address / ID     128 / 64 / 4 bits
Reads in flight             8
Scalar register width       640 bits
==========================  ==========

Datapath
========

Dispatch
--------

The sequencer reads two registers in the cycle before issue, because the
register-file macros read synchronously. The register file returns the
stored value, or the value written in the read cycle or in the issue cycle,
so a result can be used in the cycle it is written. Each source address can be
swap-selected, which XORs its bit 0 with the ladder's swap bit, and operand a
can be the XOR of both registers. A unit therefore sees plain operands.

The multipliers and the ALU have a fixed latency for a curve. The sequencer
reserves the register-file write cycle of such an operation when it issues
it, so two results never meet on the write port. The inverter, the entropy
unit, the memory manager, the key store and the curve table answer after a
variable time and are given the write port in cycles with no reservation.
Every stall depends on the instruction sequence only. A swap-selected source
waits until both registers of its pair are ready, so that the stall pattern
does not depend on the scalar bit either.

Unit Latencies
--------------

The latencies of the units, measured by their unit tests (``make test-gf2mul``,
``make test-gfpmul``, ``make test-alu``, ``make test-inv`` and
``make test-rand``), are listed in the table below. P is the number of core passes of the binary multiplier (1 for
m up to 192, 4 up to 384, 9 up to 576), R its number of reducer rounds
(ceil(F/2) for a fold count F above 2, else 1), and s the word count of a
prime modulus.

=====================  ====================================  ==========================
Operation              Issue to use                          New operation accepted
=====================  ====================================  ==========================
GF(2^m) multiply       2 + P + 2R (5 for m <= 192)           every P cycles
GF(2^m) square         2R (2 for F <= 2)                     every cycle, not 3 cycles
                                                             after a multiply when P = 1
Montgomery product     s*W + 2(ceil(s/4) - 1) + 5, with      C(s) = 2s*ceil(s/4) cycles
                       W = 6 (s <= 4 or s = 9), 8 otherwise  per product on average
ALU                    3                                     every cycle
Binary inversion       2m + 3                                after the response
Prime inversion        3*floor((49d + 57)/17) + 6            after the response
Blinding               85 after the entropy word             after the response
=====================  ====================================  ==========================

The Montgomery multiplier reaches C(s) only with two or three independent
products in flight, because its latency is two to four times C(s) for s up to
8. A chain of dependent products pays the full latency each time.

Binary Multiplier
-----------------

The core multiplies two 192-bit chunks by two levels of Karatsuba down to
48-bit schoolbook leaves, in three pipeline stages. Larger fields take 2x2 or
3x3 chunk passes accumulated unreduced. A shared reducer folds the high part
with the curve's trinomial or pentanomial, two folds per round. The fold count
F = ceil((m - 1)/(m - k1)) is computed at curve load, and a polynomial with
F above 2 loops through the fold stage, so its latency is longer by a fixed
amount for the curve (x^233 + x^159 + 1 needs 4 folds, x^113 + x^104 + 1
needs 13). A multiply flagged as accumulating keeps its unreduced product, and
the next multiply adds it before reduction. The squarer spreads its operand
straight into the reducer.

Prime Multiplier
----------------

Four pipelined 64x64 multipliers form one 64 x 256 row a cycle into a
carry-save accumulator. The quotient digit of a row is ready six cycles after
the previous reduction row, so independent products are interleaved in
windows of 2*ceil(s/4) row slots to keep every slot busy. A reservation
register of row slots keeps the two contexts, which can have different word
counts, from meeting. The final carry resolve and conditional subtraction take
two stages and run for every product.

Sequencer
=========

A microinstruction is 65 bits with the fields below. The ROM is a hand-written
case statement, one instruction per line, with an entry label per program.
The programs are split by group into modules of their own (curve load, code
shared by both field types, binary curves, prime curves, signing,
verification and X25519), each driving its instruction for the addresses it
holds and zero elsewhere. ``lzp_seq_rom_pkg`` holds the register names, the
labels and the instruction builders, and ``lzp_seq_rom`` holds the entry
table and ORs the groups together.

==========  ===================================================================
Field       Meaning
==========  ===================================================================
cls         unit operation, jump, loop, end or scalar load
unit, op    target unit and its operation
ctx         binary, mod p or mod n
dst, wr     destination register and write enable
ra, rb      source registers, each with an enable and a swap-select flag
xab         operand a is the XOR of both sources
acc         accumulating multiply
csel        unit constant or scalar register select
imm         immediate (shift count, value index, memory operand)
fl          latch the unit's flags
cond        branch condition, or the count source of a loop
lend, sbit  last instruction of a loop body, advance the scalar bit
fsel        take the swap bit from the latched zero flag
quiet       mark the start of the quiet window
==========  ===================================================================

Loops are counted in hardware, with a count taken from the immediate, the
curve entry (ladder length, m, m - 1, log2 h, bit counts of p and n, and the
co-Z ladder's L - 67 steps and 67-step tail) or the running loop's remaining
count less one (LcRest, so that one loop can take over from another midway).
The loop end costs no cycle. Jumps test latched flags from public checks, or
fields of the job and the curve entry such as the ladder field. The two
640-bit scalar registers are loaded from the entropy unit's
blinded scalar or from a register, and supply the current bit and the swap bit
from the top of the ladder length down.

A job ends when its program ends, or at the next instruction boundary after a
kill (abort or ring reset of its ring), a zeroization of its slot, a bus
error, a refused store or an entropy timeout. The sequencer then drains the
units, waits for the memory manager's outstanding transactions, scrubs the
register file and reports the status.

A kill or a zeroization also cancels a draw that is waiting for entropy. The
entropy unit drops ``ent_ready_o`` in the edge in which the stop is seen,
clears its candidate and blinding registers and returns to idle without a
response, and the sequencer removes the draw from its count of outstanding
results. The drain therefore does not wait for the entropy source. A bus
error or a refused store leaves the draw to finish or to time out.

A zeroization stops the job whether or not it has read the key, and one that
arrives during the admission checks is held until the program starts. A cause
that arrives before the drain ends replaces the recorded one when it comes
earlier in the order of stops of Lanzhou-PKA Interface Specification, Order of
Checks. A job that passed its admission checks and whose slot was zeroized
therefore reports KEY_ZEROIZED.

From the edge of that zeroization until the job has drained, the sequencer
holds a withdraw level to the memory manager. Every W beat of a result store
that is presented under this level carries WSTRB = 0 and zero data, while a
beat presented before the edge is held unchanged until it is taken. The
bursts, WLAST and the write responses stay as issued, so the drain and the
completion record follow as for any other stop. Completion records are never
withdrawn.

.. include:: architecture_ladder.rst

Memories
========

Arrays over 4,096 bits sit behind the RAM wrappers ``lzp_ram_1r1w`` and
``lzp_ram_1rw``, which tile ASAP7 macros in the synthesis build and use a
behavioural model in simulation. The mapping is listed in the table below.

=====================  ==========================  ==============================
Array                  Organization                Macros
=====================  ==========================  ==============================
Register file          two copies, one per read    13 x fakeregfile_32x46 a copy
Curve table values     16 entries x 16 values      3 x fakeram7_256x256
Key store              64 x 576                    3 x fakeram7_64x256
Microcode ROM          constant table in logic     none
=====================  ==========================  ==============================

Timing
======

The design was synthesized at the ASAP7 slow corner against ``syn/lzp.sdc``
(2,604 ps, 30 % of the period at the ports). The figures below are the
synthesis tool's estimate including a layout allowance. The layout of each
unit is described in Lanzhou-PKA Layout.

===============  ========================  ===========  ==================================
Module           Cells (registers)         Slack (ps)   Make target
===============  ========================  ===========  ==================================
lzp_top          521,183 (65,099)          +70          ``make synth``
lzp_gf2mul       192,718 (9,305)           +91          ``make synth-unit UNIT=lzp_gf2mul``
lzp_gfpmul       109,908 (19,841)          +42          ``make synth-unit UNIT=lzp_gfpmul``
lzp_alu          34,440 (4,734)            +85          ``make synth-unit UNIT=lzp_alu``
lzp_inv          55,013 (6,619)            +104         ``make synth-unit UNIT=lzp_inv``
===============  ========================  ===========  ==================================
