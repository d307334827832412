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
cycle to one of nine units, and reports the status and cycle count back to
the host unit, which writes the completion record. The descriptor of the next
job can be fetched while the current one runs. The long-integer programs run
on the long-integer unit (``lzp_bn``) and the long mode of the Montgomery
multiplier, as section 8 describes.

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
``lzp_keystore``    64 key slots with owner, state and metadata, key window,
                    secure port
``lzp_curvetab``    16 curve entries with derived constants
``lzp_bn``          bnmem of 512 x 256 bits, long add, subtract, compare and copy,
                    exponent cursor, operand feed of the multiplier's long mode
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
Writes in flight            4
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

Long Mode
~~~~~~~~~

The long mode forms Montgomery products of s = 4 to 64 words (CIOS) and plain
products of up to 32 words on the same four 64x64 multipliers and the same
quotient multiplier. Long rows are issued only while the short mode is idle,
and the short mode refuses requests while a long product is in the unit, so
the short latencies are unchanged. The long-operand memory feeds A a word at
a time and B a 256-bit chunk at a time, and takes the result in 256-bit
chunks. The modulus stays in the unit.

The modulus buffer holds 16 chunks of 256 bits. Context 0 uses chunks 0 to 7,
or all 16 when its length is above 32 words, and context 1 uses chunks 8 to
15. Each context keeps its length s, its -m^-1 mod 2^64 and a secret tag,
which is set by the context command and by any tagged modulus chunk.

A product runs in one of four lanes, one per context and accumulator bank.
Each bank holds 72 words, each a 64-bit value with the 4-bit carry into it
from the word below, and a row updates a window of six words in one cycle.
Context 0 uses words 0 to 35 of a bank, or all 72 above 32 words, and
context 1 words 36 to 71. For each word a_i a lane issues ceil(s/4) rows of
q(i-1)*M interleaved with ceil(s/4) rows of a_i*B. The first reduction row of
a word shifts the lane's words down by one. The quotient q_i reaches its
first row five cycles after the a_i*B row that resolves it, so a lone product
needs 6 cycles a word when ceil(s/4) is below 3. Rows are chosen four cycles
ahead of the multipliers, oldest product first, and the other lanes fill the
cycles it leaves. A product still in its first word of A goes ahead of older
ones, so that its first quotient is ready when the product before it issues
its last row. Two products of one context therefore overlap at the boundary,
and products of the two contexts share the multiplier at any length.

A Montgomery result is read from the lane a chunk a cycle, twice. The first
pass forms the carry chain of T - M over s + 1 words, and the second returns
T or T - M, so both cases take the same time. The first pass starts with the
rows of the last word of A and reads each chunk once no later row can touch
it, so the first result chunk leaves about ten cycles after the last row.
One final pass runs at a time, and lanes wait for it in a fixed order. A plain product takes 4 *
ceil(s/4) words of A (zero above s) with ceil(s/4) rows each and no
reduction rows. Its low words leave the accumulator one per word of A and are kept in
the context's other bank, so a plain product holds both lanes of its
context. Its result is 2 * ceil(s/4) chunks, low chunk first.

The request fields are listed in the table below. The command fields are
qualified by the request valid, and the feed fields are sampled in fixed
cycles whatever the valid.

=================  ======  ==================================================
Field              Bits    Use
=================  ======  ==================================================
op                 2       LM_MUL, LM_PLAIN, LM_CONTEXT or LM_MODULUS
ctx                1       context
id                 2       product number, returned with fetches and results
words              7       LM_CONTEXT: length s, held to 4 to 64 (context 1 to
                           32)
chunk              4       LM_MODULUS: modulus chunk of the context
secret             1       LM_CONTEXT and LM_MODULUS: context tag, product
                           commands: result tag
data               256     LM_MODULUS: modulus chunk, LM_CONTEXT: -m^-1 mod
                           2^64 in bits 63 to 0
feed_a             64      word of A
feed_a_secret      1       tag of that word
feed_b             256     chunk of B
feed_b_secret      1       tag of that chunk
=================  ======  ==================================================

The response fields are listed in the table below. The result fields are
qualified by the response valid.

=================  ======  ==================================================
Field              Bits    Use
=================  ======  ==================================================
fetch_a            1       word fetch_a_word of A is wanted
fetch_b            1       chunk fetch_b_chunk of B is wanted
fetch_id           2       product of the fetches
fetch_ctx          1       context of the fetches
fetch_a_word       6       word index i
fetch_b_chunk      4       chunk index j
id, ctx            2, 1    product of the result chunk
chunk              4       result chunk index, 0 first
last               1       last chunk of the product
secret             1       result tag
data               256     result chunk
=================  ======  ==================================================

The timing of the port is given in the table below. Cycle F is a cycle in
which a fetch is shown on the response.

=======================  ====================================================
Event                    Cycle and rule
=======================  ====================================================
Command accepted         valid and ready in one cycle. LM_MUL waits for a free
                         lane of its context, LM_PLAIN for both, LM_CONTEXT
                         and LM_MODULUS for an idle context. LM_MUL and
                         LM_PLAIN also wait while the short mode is busy or
                         has a request
First fetch              2 cycles after the accept at the earliest
Feed data                exactly F + 2, the A word and the B chunk in the same
                         cycle when both were fetched in F
Result chunks            one a cycle, chunk 0 to the last, no gaps
Backpressure             none on fetches and results, which the memory must
                         serve and take in every cycle
=======================  ====================================================

The rules below are not checked by the unit beyond its assertions. LM_CONTEXT
must come before the LM_MODULUS chunks of a context, because chunk words at
and above s are stored as zero. Context 1 must not be used while context 0
is longer than 32 words, and context 0 must not be given more than 32 words
while context 1 has a product in flight. Words of B at and above s are ignored. A plain
product is limited to 32 words. The result tag is the OR of the command's tag,
the context tag and the tags of every fed word.

The periods measured by ``make test-gfpmul-long`` are listed in the table
below, as cycles per product from the last result of one product to the last
result of a later one. The test fails a period above C(s). A period can come
out slightly below C(s) because the first rows of a product are issued
before the product ahead of it ends.

==============================  =========  ========
Stream                          Measured   C(s)
==============================  =========  ========
s = 16, back to back            127.6      128
s = 32, back to back            511.2      512
s = 64, back to back            2,044      2,048
s = 8, two contexts in turn     31.8       32
s = 16, dependent squarings     142.8      128
s = 32, dependent squarings     529.8      512
s = 64, dependent squarings     2,073.7    2,048
==============================  =========  ========

A dependent product is offered one cycle after the last result chunk of the
one before, so its figure counts the final passes and every result chunk.
The drain beyond C(s) is 15, 18 and 26 cycles at s = 16, 32 and 64. The first
result chunk of a lone product leaves 140, 523 and 2,059 cycles after its
accept.

Key Store
---------

``lzp_keystore`` keeps the 576 key bits of each slot in its macros (section
Memories) and the slot metadata of Lanzhou-PKA Interface Specification,
section Slot Metadata, in 14 flops beside each slot, next to its owner and
state flops. The metadata is written with the key by the key-window commit,
the secure port and the KEYGEN write, and cleared with the owner and state
by every zeroization, scrub and reset.

A registered vector of 16 bits holds one bit per curve entry, set while a
valid slot of kind EC is bound to that entry. It is formed from the valid,
kind and binding flops of all 64 slots. It is registered from the slots'
next state, so it matches the slots in every cycle. The metadata is checked
at two places, listed below.

* The key read of an elliptic-curve job compares the kind and binding of the
  slot with the job's curve entry beside the valid and owner checks, so a
  mismatch is answered with KEY_ERROR in the same cycle as an invalid slot.
* The sequencer refuses a CURVE_LOAD at admission when the bit of its entry
  is set, and ``lzp_curvetab`` refuses the commit of an entry whose bit is
  set, which leaves the entry invalid.

The secure-port load and the span requests sit in modules of their own
beneath ``lzp_keystore``. ``lzp_keystore_load`` gathers the nine beats of a
secure load. ``lzp_keystore_span`` serves KS_SPAN and KS_SPANW, which no
program issues yet. A span is checked in one step by comparing the valid,
owner, kind and binding bits of all slots against a window mask formed from
``key_slot`` and L. An accepted span is streamed as ceil(576L/256) words of
256 bits through a lane buffer of twelve 64-bit lanes, so a span moves one
word a cycle while the RAM port reads or writes a slot every two or three
cycles. KS_SPANW writes a span the other way. A key-window commit waits
while any span request is in the key store, and a secure-port first beat
waits while it names a slot of a span being read or written, from the span
check to the last word.

Sequencer
=========

A microinstruction is 85 bits with the fields below. The ROM is a hand-written
case statement, one instruction per line, with an entry label per program.
The programs are split by group into modules of their own (curve load, code
shared by both field types, binary curves, prime curves, signing,
verification, X25519 and the long-integer programs), each driving its
instruction for the addresses it holds and zero elsewhere.
``lzp_seq_rom_pkg`` holds the register names, the bnmem regions, the labels
and the instruction builders, and ``lzp_seq_rom`` holds the entry table and
ORs the groups together.

==========  ===================================================================
Field       Meaning
==========  ===================================================================
cls         unit operation, jump, loop, end, scalar load or long instruction
unit, op    target unit and its operation
ctx         binary, mod p or mod n
dst, wr     destination register and write enable
ra, rb      source registers, each with an enable and a swap-select flag
xab         operand a is the XOR of both sources
acc         accumulating multiply
csel        unit constant or scalar register select
imm         immediate (shift count, value index, memory operand)
fl          latch the unit's flags
cond        branch condition, count source of a loop, or index source of a long
            instruction
lend, sbit  last instruction of a loop body, advance the scalar bit
fsel        take the swap bit from the latched zero flag
quiet       mark the start of the quiet window
la, lb, ld  bnmem regions of a long instruction
lbit        bit mode of the exponent cursor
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
bnmem                  two banks of 256 x 256      1 x fakeram7_256x256 a bank
Microcode ROM          constant table in logic     none
=====================  ==========================  ==============================

Timing
======

The design was synthesized at the ASAP7 slow corner against ``syn/lzp.sdc``
(2,604 ps, 30 % of the period at the ports). The figures below are the
synthesis tool's estimate including a layout allowance. The layout of each
unit is described in Lanzhou-PKA Layout. The lzp_gfpmul row includes the long
mode, and the lzp_dma row the long transfers. The lzp_top row was measured
before ``lzp_bn``, the long mode and the long transfers were wired into the
top, and has not been run on the present RTL. ``lzp_bn`` has no synthesis
figure of its own, and the layouts of lzp_gfpmul and lzp_dma have not been
run since their long additions.

===============  ========================  ===========  ==================================
Module           Cells (registers)         Slack (ps)   Make target
===============  ========================  ===========  ==================================
lzp_top          521,183 (65,099)          +70          ``make synth``
lzp_gf2mul       192,718 (9,305)           +91          ``make synth-unit UNIT=lzp_gf2mul``
lzp_gfpmul       220,595 (35,857)          +25          ``make synth-unit UNIT=lzp_gfpmul``
lzp_alu          34,440 (4,734)            +85          ``make synth-unit UNIT=lzp_alu``
lzp_inv          55,013 (6,619)            +104         ``make synth-unit UNIT=lzp_inv``
lzp_dma          38,276 (6,286)            +5           ``make synth-unit UNIT=lzp_dma``
===============  ========================  ===========  ==================================

Long-Integer Path
=================

The long-integer path computes modular exponentiation for odd moduli of 256 to
4,096 bits, as Lanzhou-PKA Interface Specification, section Long-Integer
Programs gives. Its first stage, the programs MODEXP_PUB and MODEXP, is built
and wired in ``lzp_top``. This section describes it as built. Where the RTL
departs from the plan it was built from, the text says so and gives the
reason. The later stage adds typed keys in slot spans and the RSA and FFDH
programs, and is named here only where the first stage leaves room for it.

One unit is added and four change, as the table below lists. The
elliptic-curve programs, the short modes of the units and their cycle counts
do not change, and an elliptic-curve job never touches bnmem.

==================  ==============================================================
Unit                Change
==================  ==============================================================
``lzp_bn`` (new)    bnmem with a secret tag per word (``lzp_bn_mem``), long add,
                    subtract, compare, conditional subtract, doubling, copy and
                    zero test (``lzp_bn_exec``), exponent cursor, operand and
                    result feed of the multiplier's long mode (``lzp_bn_feed``),
                    in-order queue of long instructions
``lzp_gfpmul``      long mode (``lzp_gfpmul_long``): CIOS products of s = 4 to 64
                    words, plain products, 4,096-bit modulus buffer with two
                    contexts (``lzp_gfpmul_long_context``), fetch sequencer and
                    row stages (``lzp_gfpmul_long_lanes``), accumulator banks
                    (``lzp_gfpmul_long_acc``), quotient digit
                    (``lzp_gfpmul_long_digit``) and final pass
                    (``lzp_gfpmul_long_final``)
``lzp_seq``         long microinstructions and their issue rules, length
                    registers per context (``lzp_seq_length``), length check at
                    admission, ROM group of the two programs
                    (``lzp_seq_rom_long``), flush and scrub of ``lzp_bn``
``lzp_dma``         DM_LLOAD and DM_LSTORE of up to 512 bytes between memory and
                    bnmem (``lzp_dma_bn``)
``lzp_rand``        RN_LWORD, the blinding word written into bnmem, and
                    RN_LBITS, tagged words for key material
==================  ==============================================================

No cycle count of a long-integer job has been measured at the ports yet. The
cycle figures of this section are plans unless a make target is named with
them.

Long-Path Configuration
-----------------------

The fields that ``lzp_cfg_t`` gains for the long path, and the fixed sizes of
the long units, are listed in the table below.

===================================  ==========
Field                                Value
===================================  ==========
bnmem words (``BnWords``)            512
bnmem word width (``BnWordWidth``)   256 bits
Region size (``BnRegionWords``)      8 words
Longest modulus (``LongMaxBits``)    4,096 bits
Long contexts (``LongContexts``)     2
lzp_bn queue (``BnQueueDepth``)      4 instructions
Products in flight in lzp_bn_feed    4
Long instructions outstanding        8, counted by the sequencer
===================================  ==========

Ports Between the Units
-----------------------

The long path adds the connections in the table below, all inside
``lzp_top``. Each request is a valid and ready pair unless the table says
otherwise.

================================  =====================  ==========================================
Connection                        Direction              Content
================================  =====================  ==========================================
Long instructions                 lzp_seq to lzp_bn      ``lzp_bn_req_t``: operation, context,
                                                         regions a, b and d, word count n or n + 1,
                                                         modulus words s, bit index, bit mode
Long responses                    lzp_bn to lzp_seq      ``lzp_bn_rsp_t``: operation and flags, one
                                                         valid pulse per instruction, in order,
                                                         with no ready
Idle                              lzp_bn to lzp_seq      queue empty, no stream, product or scrub
Flush, scrub request              lzp_seq to lzp_bn      level and one-cycle pulse, section Stops
                                                         and Scrub
Scrub busy                        lzp_bn to lzp_seq      level, section Stops and Scrub
Long mode                         lzp_bn to lzp_gfpmul   ``lzp_lm_req_t`` and ``lzp_lm_rsp_t``,
                                                         section Long Mode
Long transfers                    lzp_seq to lzp_dma     DM_LLOAD and DM_LSTORE, with the
                                                         descriptor pointer, the region and the
                                                         length source in the immediate
Blinding word                     lzp_seq to lzp_rand    RN_LWORD, with the region in the
                                                         immediate
Transfer port                     lzp_dma and lzp_rand   ``lzp_bn_dma_req_t``: write, word address,
                                  to lzp_bn              tag, 256-bit data. A read returns
                                                         ``lzp_bn_dma_rsp_t`` (tag and data) in the
                                                         cycle after its grant, with no ready
Span tag port                     lzp_dma to lzp_bn      ``lzp_bn_span_req_t``: first word address
                                                         and word count, with a one-cycle valid. A
                                                         one-cycle response valid carries the OR of
                                                         the tags two cycles later
================================  =====================  ==========================================

``lzp_dma`` and ``lzp_rand`` share the transfer port without an arbiter.
``lzp_top`` passes the request of ``lzp_rand`` when it is valid and holds the
ready of ``lzp_dma`` low meanwhile. The programs never draw the blinding word
while a transfer is outstanding, so the two never meet.

The span tag port returns the OR of the tags of a span of words two cycles
after the request. ``lzp_dma`` raises the request for one cycle, holds the span until the
response, and waits for the response pulse rather than counting cycles.

Operand Memory
--------------

bnmem holds 512 words of 256 bits (128 Kibit) in two banks of 256 words. Each
bank is one fakeram7_256x256 behind ``lzp_ram_1rw``, with one read or one
write a cycle. Bank 0 holds regions 0 to 31 and bank 1 regions 32 to 63. A
region is 8 words (2,048 bits), so a 4,096-bit operand takes two adjacent
regions. The map of both programs, including TMP at regions 60 to 62 and the
low half of the split blinding product at regions 24 to 26, is given in the
interface specification, section Operand Memory. The sequencer names unused
region fields of a long instruction as region 20, which the map leaves free,
so that they never meet a product's regions in the hazard check.

Each word has two flops beside the macro, its secret tag and a written bit.
A word whose written bit is clear reads as zero. ``rst_ni`` clears every tag
and written bit, so bnmem reads as zero from the first cycle after reset
although the macros keep their contents. The macros are not scrubbed after
reset, because 256 writes a bank do not fit in the 256 cycles that
SCRUB_DONE allows.

Each bank grants one access a cycle to the first requesting port in the
order below.

1. Scrub.
2. Fetches of B chunks.
3. Prefetches of A of products in the multiplier, least recently served
   first, then result writes, then prefetches of A of a product waiting to
   start.
4. Streams of ``lzp_bn_exec`` (writes, then reads of a, then reads of b).
5. The transfer port.

The plan put the result writes ahead of the operand reads. The fetches go
first as built because the long-mode port has no stall on a fetch, and the
results wait in a buffer of four chunks instead. No fetch ever waits. The
scrub runs only when the feed is empty, and a fetch of A is served from the
feed's cache (section Long-Integer Unit). A
stream that runs beside a product waits on the banks that the product
takes, so its time depends on the products in flight, which depend on the
instruction sequence only. The programs never overlap a transfer with long
arithmetic, so the transfer port is granted at once unless the scrub runs.

Long-Integer Unit
-----------------

``lzp_bn`` executes long instructions in order from a queue of four entries.
The sequencer issues a long instruction when the queue has room. The head of
the queue waits while it would read or write the destination of a product
still in the feed, or write one of that product's operands. The check takes
three regions for each of a, b and d of the head, whatever its length. LWSEL, LMULW and LBIT also wait while a
product writes into the cursor's exponent area (three regions) or its table
(32 regions). Independent work runs beside a product, and the flags of a
check reach the sequencer as latched flags, as the short units' flags do.

The operations are listed in the table below. n is the word count of the
context, ceil(s/4) words of 256 bits, or n + 1 where the instruction selects
the blinded-exponent length. A stream makes one access to each bank a cycle,
so its time is set by n and by the banks of its operands, never by the
data.

===========  ==============================================  ====================
Operation    Function                                        bnmem accesses
===========  ==============================================  ====================
LCOPY        d = a                                           n reads, n writes
LSET         d = 2^k, k from an immediate or a length        n writes
LZERO        flag a = 0                                      n reads
LRANGE       flags for bit 0 set, bit k - 1 set, and no      n reads
             bit at or above k
LCMP         flag a < b, flag a = b                          2n reads
LADD, LSUB   d = a + b, d = a - b, carry or borrow flag      2n reads, n writes
LCSUB        d = a - b when a >= b, else a                   4n reads, n writes
LDBL         d = 2a mod b, for a < b                         4n reads, n writes
LCUR         set the cursor to an exponent area, a table,    none
             window or bit mode and a top position
LWSEL        d = T[w] for the cursor's window w, step        n + 1 reads, n writes
LBIT         cursor bit to a sequencer flag, step            1 read
LMODLD       area to a modulus context with its -m^-1 mod    1 read, 64 cycles,
             2^64                                            n reads
LMUL, LSQR   Montgomery product a*b or a*a to d              product feed
LMULW        Montgomery product a*T[w], cursor window, step  1 read, product feed
LPMUL        plain product a*b to d                          product feed
===========  ==============================================  ====================

LCSUB and LDBL read the modulus from bnmem as their operand b. The plan took
it from the multiplier's modulus buffer, but that buffer has no read port. Each makes
two passes over a and b. The first forms a - b (or 2a - b) from the bottom
word and keeps its borrow, and the second subtracts b or zero, so both cases
take the same time and always write d. The programs use LDBL only, with b
the modulus area M.

LMODLD reads the low word of m, forms -m^-1 mod 2^64 one bit a cycle in 64
cycles, sends it with the length s as LM_CONTEXT, and then streams the n
words of m to the multiplier as LM_MODULUS chunks.

The exponent cursor holds, per context, the exponent area, the table base
region, a bit position and the mode. In window mode it reads four exponent
bits and forms the table address as the table base plus two regions per
window value, so the window value never leaves ``lzp_bn``. In bit mode it
passes one bit to the sequencer as a flag for MODEXP_PUB.

For a product, ``lzp_bn_feed`` takes the command into one of four slots.
Its cache holds eight words of A of 256 bits each. A Montgomery product uses
two of them, the word in use and the next, and goes to the multiplier once
its first word is held. A word of A is prefetched in a cycle in which no
chunk of B is read from its bank. A product's rows of q*M read nothing, and
it issues at least 3*ceil(s/4) + 1 of them between the first use of one word
of A and the first use of the next. Prefetches are served least recently
served product first, so each waits for at most three others and arrives in
time, which ``make formal-bn`` proves at reduced size. A plain product waits
for an empty feed and holds all of its A before it starts, and no other
product is taken while it runs. A product goes to the multiplier only while
no product there has its result in a bank that the other reads operands
from, so no fetch or prefetch delays a result write and the buffer of four
never fills. Words of A at and above its length read as zero. The feed hands
the multiplier one 64-bit word a_i at a time, reads the B chunk of each row
in the cycle after the multiplier asks for it, and sets the result tag as
section Secret Tags gives.

Span tags are looked up beside bnmem from the tags of whole regions and of
the words of the two end regions. A stream takes its tags in its first
cycle, a product when it is handed to the feed, and the cursor's word when
it is read.

Long Montgomery Products
------------------------

The long mode of ``lzp_gfpmul`` is described as built in section Long Mode,
with the periods and drains measured by ``make test-gfpmul-long``. A lone
product's first result chunk leaves 140, 523 and 2,059 cycles after its
accept at s = 16, 32 and 64, and its other chunks follow one a cycle. The
lone times at other word counts have not been measured.

The plan loaded the modulus buffer once per job. As built, MODEXP with PRIME
set above 2,048 bits loads it three times, because the plain mode takes the
length of B from its context and allows at most 32 words. The context is
loaded at the full length, cut to 32 words for the two halves of the
blinding product, and loaded at the full length again. A plain product has
at most 16 result chunks, the limit of the chunk index of the long-mode
port, so neither half exceeds it.

Long Microinstructions
----------------------

A long microinstruction has its own class value (UC_LONG). Its op field names
an ``lzp_bn`` operation, bit 0 of ctx names the long context, la, lb and ld
name the regions of a, b and d, and lbit sets the cursor's bit mode. The
index of the request is taken from the length registers of the context or
from the immediate, as cond selects. Its word counts are n and s, or n + 1
and s where csel is 1, and 8 and 32 where csel is 2. The index sources are
listed in the table below.

==============  ====================================================
Source          Index
==============  ====================================================
LxImm           the immediate (bit 0 of ONE, the A words of LPMUL)
LxModBits       mod_bits (LRANGE of m)
LxModTop        mod_bits - 1 (LSET of 2^(mod_bits - 1))
LxExpBits       exp_bits (LRANGE of e)
LxExpTop        exp_bits - 1 (top of the cursor in bit mode)
LxWindowTop     4(W - 1) (top of the cursor in window mode)
==============  ====================================================

``lzp_seq_length`` loads the length registers of both contexts from the
descriptor when the job is accepted: mod_bits, s = ceil(mod_bits/64),
n = ceil(s/4), exp_bits, the window count W and the doubling count
64s - mod_bits + 1. W counts the mod_bits + 64 bits of the blinded exponent
for MODEXP with PRIME set, and the exp_bits bits of e otherwise. The loop
count sources LcWindows1 (W - 1), LcExpBits1 (exp_bits - 1), LcDoublings and
LcModWords (s) read the context of the loop instruction, and LcLeft takes
the running loop's remaining count, so that MODEXP_PUB's main loop takes
over where its leading-zero loop left. Loop counts are 13 bits wide. The six
squarings of R^2 and the 14 table products are written out in the ROM, which
takes the same time as a counted loop because a loop end costs no cycle.

The length check runs with the opcode check at admission. A long opcode skips
the curve and slot checks, and a job with 256 <= mod_bits <= 4,096 and
1 <= exp_bits <= mod_bits passes, so a refused job executes nothing.

A long instruction is issued from the fetch stage when ``lzp_bn`` has room
and fewer than eight long instructions are outstanding. It waits until no
transfer or draw is outstanding, and a transfer or draw of a long job waits
until ``lzp_bn`` is idle with no response outstanding, so a load is complete
before its operand is read and a store reads finished words. A product
(LMUL, LSQR, LMULW, LPMUL) and LMODLD are only issued to an idle unit. This
costs a few cycles a product, because the products of a program depend on
each other, and it bounds the work left at a stop to one product. It also
keeps a context from changing under a product.

Every long instruction answers once, in order. An instruction with fl set
latches the flags of its response as a short unit's flags are latched, and a
jump waits until the flags of every such instruction have arrived. The flags
of ``lzp_bn`` sit in the bits that the conditions in the table below test.

==============  ===============  =================  ================
Condition       LRANGE           LCMP, LZERO        LBIT
==============  ===============  =================  ================
CdZero          bit 0 set        a = 0              cursor bit set
CdLess          bit k - 1 set    a < b (LCMP)
CdEqual         no bit above k   a = b (LCMP)
==============  ===============  =================  ================

CdPrime is true for MODEXP with PRIME set, CdModexp for MODEXP and CdWide
above 2,048 bits. Each input check ends in one branch on a combined
condition, so that a refused job leaves at the same cycle whichever part of
its check failed. CdRange is true when all three flags of LRANGE are set
(m odd, its top bit set and no bit above it), and CdBase when LCMP gives
a < b and, under CdPrime, a != 0. The first product sets the quiet window, and the result
store (DM_LSTORE) closes it. A long job ends, like any job, with the
register-file scrub, which runs beside the scrub of bnmem. The next job is
accepted when both have ended.

Transfers and Blinding Word
---------------------------

``lzp_dma`` moves a long operand in one INCR burst of 1 to 33 beats, split at
a 4 KiB boundary. The read engine issues the part below the boundary first
and the rest from the boundary, and the write engine does the same with its
AW and W beats, so ``lzp_dma_bn`` always sees the beats in address order.
Long loads take entries of the load queue. They count against the read
limit and answer in request order with the short loads. Each long transfer
gets one response, which writes no register and carries the error flag of a
failed load or a refused store. The length comes from mod_bits or, for e,
from exp_bits.

A long transfer with bit ``DmLongSeqLenLsb`` of its immediate set takes its
length and address from the sequencer instead: ``lzp_xfer_len_t`` in the
low bits of the b operand gives 1 to 512 bytes, a byte offset from the
pointer of up to 4,095, and a flag that makes the operand little-endian
whatever the descriptor's byte order. A long load with bit ``DmLongKeyLsb``
set writes every word with its secret tag set. These are the transfers of
the key images planned for the key programs, none of which the ROM runs
yet; ``make test-dma`` covers them (``seq_load_lengths`` to
``key_image_parts``).

A load cuts the byte stream of its burst into 32-byte words. A big-endian
operand has its short top word first and a little-endian operand has it
last. The m-th word of the burst then ends in beat first + 2m, where first
(0 to 2) and the byte position of the word follow from the alignment offset,
the length and the byte order. Each beat enters a window of three beats with
the bytes outside the operand cleared, and every second beat completes a
word. The word is byte-reversed for a big-endian operand and written to
region * 8 + j, ascending for a little-endian operand and descending for a
big-endian one. The whole area of ceil(L/32) words is written, and the top
word is zero above the length. RREADY stays low while a finished word waits
for its bank.

A little-endian top word that ends past the burst is closed by up to two
zero beats after the last R beat. A big-endian load of the same placement
ends with its last R beat, so a load whose length is not a multiple of 32
bytes can take up to two cycles longer with IN_BIG clear than with it set.
A store of such a length has a different first beat index in the two byte
orders, and its first W beat comes one cycle later for each step that index
is lower, so OUT_BIG can move the store by up to two cycles as well.
The interface specification requires that neither flag changes a job's
count. Both differences were found by reading the RTL and have not been
measured.

A store first looks up the tags of its whole area at the span tag port.
The lookup is raised once the load queue is empty, which keeps it from
missing a word that an earlier load has still to write. A tagged area
refuses the store before the write engine sees it. Nothing reaches AW,
``store_refused_o`` pulses and the job ends with FAULT. Otherwise each word
is read once, in burst order, into an outbox of five beats, from which the W
beats are cut with WSTRB on the result bytes only and zero data in every
other byte. A word is read when the outbox is at most two beats short of it.
A word whose tag is set when it is read, which needs a tag set after the
lookup, is sent as zero bytes and the store is not refused. The store is
answered after its last W beat, as a short store is, and the job waits for
its B responses in the drain. The write engine starts a write only when its
one or two bursts fit under the limit of 4 writes outstanding.

``lzp_rand`` writes the blinding word of MODEXP, one entropy word taken
unchanged, into bits [63:0] of word 0 of region RW, with the rest of the word
zero. ENT_TIMEOUT and the stop rules apply as to every draw. The sequencer
sends the draw as RN_LWORD with the region in its immediate, and the write
waits while the transfer port is not granted. The entropy timer runs only
while the draw waits for a word, so a wait for the port never gives
ENTROPY_ERROR. A stop that arrives after the word was taken lets the write
finish, as a stop after the word of RN_BLIND lets the blinded scalar finish.
``lzp_rand`` then answers the sequencer as for RN_BLIND, with no register
write. After a timeout it answers with the error flag set and writes nothing.

RN_LBITS draws 1 to 65 entropy words, the count in the low byte of the b
operand, into the region of the immediate from its word 0 up, four to a
256-bit word, with the lanes above the last word zero and every word
tagged. With bit 8 of the b operand set, bit 63 of the last word is written
as zero, so that W words give a value of 64W - 1 bits. A group waits while the group before it still waits for the
transfer port, and a stop drops a waiting group. A timeout lets a completed
group land and then answers with the error flag set. A count of 0 or above
65 is answered with the error flag and no draw. The ROM does not use
RN_LBITS yet; ``make test-rand`` covers it.

The word is written with its secret tag clear. The first stage has no source
of tags, and a tagged r would tag EB and, through its windows, the result,
whose store would then be refused with FAULT. r protects the exponent during
the job only and is not a key, and the scrub at the end of the job clears it
with the rest of bnmem.

Per-Job Constants
-----------------

R mod m is formed in T[0] from 2^(mod_bits - 1), which is below m, by
64s - mod_bits + 1 doublings mod m. R^2 mod m follows in RR from R mod m by
s doublings, which give 2^s*R mod m, and 6 Montgomery squarings, which raise
2^s to 2^(64s) = R. This is the k*2^j = 64s rule with k = s and j = 6, which
holds for every s. The plan puts the constants at about 4,300 cycles at
s = 32, about 29 % of an RSA-2048 public job. This has not been measured.

Program Flow
------------

MODEXP runs the steps below, in ``lzp_seq_rom_long``. MODEXP_PUB runs the
same steps without the blinding, with T[0] and T[1] only, and with the binary
method of the interface specification in place of steps 8 and 9.

1. Admission with the opcode and length checks.
2. Loads of b to B, m to M and e to E.
3. Input checks with LRANGE and LCMP, in the order of the interface
   specification, each ending in one branch (CdRange, CdBase, CdEqual).
4. LMODLD of M into context 0, and ONE = 1.
5. With PRIME set, the draw of r to RW, TMP = m - 1, EB = r*TMP by a plain
   product, TMP = e and EB = EB + TMP over n + 1 words. e is copied because
   the word above E's own area is the first word of EB. Above 2,048 bits
   (CdWide) M is loaded into a context of 32 words, r*TMP is formed as two
   plain products, one of the high half of TMP into EB from its ninth word
   on and one of the low half into the free regions 24 to 26, M is loaded
   again at its full length, and the halves are added.
6. T[0] = R mod m and RR = R^2 mod m (section Per-Job Constants).
7. T[1] = b*RR, then T[w] = T[w-1]*T[1] for w = 2 to 15.
8. LCUR on E, or EB with PRIME set, then X = T[w] for the top window.
9. For each of the W - 1 windows below, four squarings of X and one LMULW.
10. X = X*ONE, which leaves Montgomery form.
11. Store of X to out0.
12. Scrub and completion.

MODEXP forms 5W + 17 Montgomery products, with 6 for R^2, 1 for T[1], 14 for
the table, 5(W - 1) for the windows and 1 for the conversion, plus one plain
product with PRIME set, or two above 2,048 bits. MODEXP_PUB forms t + h + 6
products for an exponent of bit length t with h set bits, and 8 for e = 0.

The checks of step 3 run the same instructions in every program, and the
zero test of b under PRIME comes from the flags of the one LCMP. The count of
a job refused at checks 4 to 6 can still depend on the program and on PRIME,
which the interface specification allows.

Secret Tags
-----------

Every bnmem word and each long context carries a secret tag. Key data read
from a slot span sets it (later stage). A long result is tagged when a
source is tagged, when its modulus context is tagged, or when a window of a
tagged exponent chose its operand. A context loaded from a tagged word is
tagged. Only the release step of a later-stage program clears a tag, after
its release check has passed, on the words it stores. A store of a tagged
word is refused and ends the job with FAULT. The first stage has no source of
tags. The unit test of ``lzp_bn`` drives the tag input of the transfer port,
which the later stage connects to the key store, to exercise these rules.

The plan ended the job with FAULT when the cursor reads a bit of a tagged
exponent word in bit mode. As built, ``lzp_bn`` answers LBIT with the error
flag set and the bit flag clear, and MODEXP_PUB does not test the error flag,
so the job goes on as if the bit were zero. No secret bit leaves the unit
either way, and a first-stage job has no tagged exponent, so the two cannot
be told apart at the ports.

Stops and Scrub
---------------

A stop (abort, ring reset, halt, bus error, entropy timeout) is taken at the
next instruction boundary. The sequencer issues nothing more, ``lzp_bn``
drops queued instructions that have not started, the instruction in progress
runs to its end (at most one product), a waiting draw is cancelled when the
job's ring is killed, and ``lzp_dma`` drains its transactions. The scrub then
writes zero to one word of each bank a cycle for 256 cycles, clears every tag
and written bit of bnmem, and clears the contexts and cursors of ``lzp_bn``.

The scrub does not reach the multiplier. Its modulus buffer, its context
tags and its accumulators keep their contents until the next job overwrites
them, which departs from the interface specification, section Errors, Aborts
and Resets. The long-mode port has no clear command. A product clears the
accumulator words it uses when it is accepted and reads none it has not
written, so no later job can read them through a product.

The longest stop is one that arrives just after a product at s = 64 is
issued. The product's first result chunk leaves 2,059 cycles after its
accept (``make test-gfpmul-long``) and its 16 chunks follow one a cycle. The
result writes, the drain and the scrub request add a few cycles and the
scrub 256, so the job reports done about 2,350 cycles after the stop. This
figure is counted from the RTL and has not been measured at the ports. It
fits the 2,500 cycles of the interface specification, to which the record
writer adds its own delay.

The sequencer raises the flush of ``lzp_bn`` one cycle after the stop and
holds it until the job ends. While the flush is high, ``lzp_bn`` starts
nothing and drops every instruction that has not started, including one
pushed in that cycle. The instruction in progress finishes. So does a
product that has left the queue, whether it is waiting in the feed or
running in the multiplier. The drain waits for ``lzp_bn`` to be idle, and
the scrub of bnmem is requested with the register-file scrub for every job
with a long opcode, including one refused for its lengths.

Key Words in lzp_bn
-------------------

``lzp_bn_key`` executes the four key operations of ``lzp_bn`` that are built,
BN_LGRP, BN_LKEY, BN_LKOUT and BN_LREL. They leave the queue in order like
every other long instruction and answer once with zero flags. The hazard
check (``lzp_bn_hazard``) takes the span of n words of a key operation, from
d or from a for BN_LKOUT, in place of three regions from each of a, b and d.
A product's destination in the span blocks every key operation, and a
product's operands block all of them but BN_LKOUT, which only reads. The
fields of the request are used as the table below gives. n is the
``words`` field, 1 to 31 words of 256 bits.

===========  ====================================  ==================================  ===========
Operation    Fields                                Function                            Tags
===========  ====================================  ==================================  ===========
BN_LGRP      a[2:0] group, b[1:0] selector, d, n   d = p, p-1, q or q-1 (selector 0    cleared
                                                   to 3) of the group, cut to n words
BN_LKEY      d, n                                  d = the first n words of the key    set
                                                   stream, zero beyond its end
BN_LKOUT     a, n                                  the n words from a onto the stream  unchanged
                                                   to the key store
BN_LREL      d, n                                  clears the tags of n words from d   cleared
===========  ====================================  ==================================  ===========

Groups 0 to 2 are ffdhe2048, ffdhe3072 and ffdhe4096, and groups 3 to 5 are
the MODP groups of 2,048, 3,072 and 4,096 bits. Words above a group's length are written as zero.

The key streams are two ``lzp_ks_word_t`` valid and ready pairs, listed in
the table below. ``lzp_top`` ties both off on this tree.

================  =========  =====================================================
Port              Direction  Content
================  =========  =====================================================
``ks_valid_i``    in         a span word from the key store is offered
``ks_ready_o``    out        BN_LKEY takes the word
``ks_word_i``     in         256-bit word and ``last``
``kout_valid_o``  out        a word of BN_LKOUT is offered
``kout_ready_i``  in         the key store takes the word
``kout_word_o``   out        256-bit word, ``last`` on word n - 1
================  =========  =====================================================

BN_LKEY takes words until one with ``last`` arrives. Words past the first n
are taken and dropped, so the key store always finishes its stream, and if
``last`` comes before word n - 1 the rest of the span is written as tagged
zeros. BN_LKOUT answers in the cycle after the cycle in which its last word
is taken.

All writes and reads go through a buffer of four words and use the bnmem
port of ``lzp_bn_exec``, which is idle whenever ``lzp_bn_key`` runs, so the
order of the bank grants is unchanged. The stream ready depends on the
buffer level and the flush, never on a bank grant. BN_LREL needs no bank access,
because it clears one tag a cycle in the flops beside the banks. The table
reads one word of p a cycle into a register. Word j of q = (p-1)/2 takes bit
0 of word j + 1 of p, so each word is formed when the next word of p
arrives, and BN_LGRP reads n + 1 words of the table for n words. Bit 0 of
word 0 is cleared for p-1 and q-1, since p and q are odd.

A flush drops a BN_LKEY or BN_LKOUT in progress, because the key store drops
its side of the stream on the same flush. ``ks_ready_o`` and
``kout_valid_o`` are low while the flush is high, the instruction does not
answer, and the words already written stay in bnmem with their tags until
the scrub. BN_LGRP and BN_LREL run to their end under a flush, as the
streams of ``lzp_bn_exec`` do.

The group table ``lzp_bn_groups`` is generated by ``sw/gen_groups.py``
(``make groups``). The generator takes each prime from the installed
OpenSSL, checks its size, that g = 2, and that p and q = (p-1)/2 are both
prime, and writes one case entry per 256-bit word of p. ``make
groups-check`` runs the generator into the build folder and fails when its
output differs from the committed table. It is run by ``make lint`` and
needs the ``openssl`` binary but no network.

Synthesis of ``lzp_bn_key`` with its table gives 8,466 cells, 1,586 of them
flops, and meets the 2,604 ps clock with 203 ps to spare by the layout
estimate. ``lzp_bn`` with it gives 50,498 cells against 40,375 without the key
operations, and meets the clock with 45 ps to spare, where the tree without
them had 22 ps. Its worst path stays in ``lzp_bn_exec``. These figures are
from synthesis alone, not from the router.

A span stream longer than 31 words can only be taken in part by one
BN_LKEY, because ``words`` has five bits.

Long-Integer Budgets
--------------------

The figures below are the plan, counted from the products and the word
counts, with a dependent product at its lone time (C(s) + 25 from s = 16) and
the two CRT halves interleaved at C(s) each. The rest column holds R mod m
and the doublings of R^2 mod m, -m^-1, the loads, the checks, the store and
the scrub. R^2 mod m, the FULL_CHECK exponentiation and the drain are all
counted. The requirements set no long-integer target. The drains measured
by ``make test-gfpmul-long`` are 15, 18 and 26 cycles at s = 16, 32 and 64.
No total has been measured. The cases ``modexp_pub_<bits>`` and
``modexp_<bits>`` of ``make test-top-long-int`` print the record and port
count of every job, and ``make test-seq-modexp`` prints counts for its own
model of the memory port, but no run of either is recorded here. The
first-stage jobs are listed in the table below. The 4,096-bit PRIME row
counts one plain product, where the RTL makes two and two more context loads
(section Long Montgomery Products).

=================================  ===========================  ===========  ================  ==========
Job                                Products                     Rest         Planned total     At 384 MHz
=================================  ===========================  ===========  ================  ==========
MODEXP_PUB, 2,048 bits, e = 65537  25 at s = 32 (6 for R^2)     about 1,600  about 15,000      39.1 us
MODEXP_PUB, 4,096 bits, e = 65537  25 at s = 64                 about 4,300  about 56,100      146 us
MODEXP, 2,048 and 2,048 bits       2,577 at s = 32              about 1,600  about 1,385,000   3.61 ms
MODEXP, 2,048 bits, PRIME          2,657 and 1 plain at s = 32  about 1,700  about 1,429,000   3.72 ms
MODEXP, 4,096 and 4,096 bits       5,137 at s = 64              about 4,300  about 10,653,000  27.7 ms
MODEXP, 4,096 bits, PRIME          5,217 and 1 plain at s = 64  about 4,400  about 10,819,000  28.2 ms
=================================  ===========================  ===========  ================  ==========

The later-stage jobs are planned in the table below, on the same rules.

=============================  ==============================================  ================  ==========
Job                            Products                                        Planned total     At 384 MHz
=============================  ==============================================  ================  ==========
RSA-2048 CRT                   2 x 1,377 at s = 16 interleaved, check 25 at    about 369,000     0.96 ms
                               s = 32, n = p*q and recombination
RSA-2048 private without CRT   about 2,700 at s = 32 with the release check    about 1,452,000   3.78 ms
RSA-4096 CRT                   2 x 2,657 at s = 32 interleaved, check 25 at    about 2,780,000   7.24 ms
                               s = 64
FFDH-2048, 2,047-bit exponent  2,657 at s = 32                                 about 1,429,000   3.72 ms
FFDH-2048 with FULL_CHECK      and 2,556 more at s = 32 for y^q, table shared  about 2,801,000   7.29 ms
FFDH-4096, 4,095-bit exponent  5,217 at s = 64                                 about 10,819,000  28.2 ms
=============================  ==============================================  ================  ==========
