.. ============================================================================
.. interface.rst : interface specification of the engine
.. ============================================================================

=====================================
Lanzhou-PKA Interface Specification
=====================================

.. sectnum::
   :depth: 2

Overview
========

Lanzhou-PKA is an elliptic-curve public-key engine for binary fields GF(2^m)
with m from 113 to 571, prime fields up to 576 bits and the Montgomery curve
of X25519. It runs ECDH, ECDSA key generation, signing and verification,
public-key validation, a plain point multiplication and X25519. Curves are
data held in a 16-entry curve table and loaded by a job. Private keys live in
64 write-only key slots, each owned by one of 16 job rings. The
long-integer programs of section 12 add modular exponentiation with moduli of
256 to 4,096 bits.

Host software places 64-byte descriptors in up to 16 rings in host memory and
writes the new producer index to the ring's doorbell register. The engine
selects a ring by weighted round-robin, fetches the descriptor over its AXI4
manager port, runs one microcode program for it, stores the results and
writes a 16-byte completion record into the ring's completion ring. One job
executes at a time, and the descriptor of the next job can be fetched while
the current one runs.

The block diagram below shows the units and the paths that reach the ports.

.. code-block:: text

     AXI4-Lite sub          AXI4 manager (128-bit)                 irq_o
          |                        |                                 ^
   +------v-------+   fetch, cpl   +---------+                       |
   |   lzp_host   |<-------------->| lzp_dma |<----------+     (lzp_host)
   | registers,   |                +---------+  load,    |
   | 16 rings,    |                             store    |
   | WRR, irq     |                                      |
   +--------------+      job, done    +-------------+    |   +-----------+
      | key window  +---------------->|   lzp_seq   |----+-->|  lzp_rf   |
      v             |                 |  microcode  |        | 32 x 576  |
   +--------------+ |                 +-------------+        +-----------+
   | lzp_keystore |-+ key reads             | dispatch
   |  64 x 576    |        +----------+-----------+---------+---------+------------+
   +--------------+        | gf2mul   | gfpmul    | alu     | inv     | curvetab   |
      ^ secure key port    +----------+-----------+---------+---------+------------+
                                             |  long mode
                                       +-----------+
                                       |  lzp_bn   |<--- lzp_seq, lzp_dma, lzp_rand
                                       | 512 x 256 |
                                       +-----------+
                                             lzp_rand <--- entropy port

Top-Level Ports
===============

Signals
-------

The ports of ``lzp_top`` are listed in the table below. Struct ports are
defined in ``lzp_pkg`` and their bit layouts are given in section 2.2.

.. list-table::
   :header-rows: 1
   :widths: 22 8 22 48

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - Clock, 384 MHz in the reference flow.
   * - ``rst_ni``
     - in
     - logic
     - Reset, active low, asserted asynchronously and released
       synchronously to ``clk_i``.
   * - ``axil_req_i``
     - in
     - ``lzp_axil_req_t`` (71)
     - AXI4-Lite subordinate request channels (AW, W, B ready, AR, R ready),
       12-bit address, 32-bit data.
   * - ``axil_rsp_o``
     - out
     - ``lzp_axil_rsp_t`` (41)
     - AXI4-Lite subordinate response channels.
   * - ``axi_req_o``
     - out
     - ``lzp_axi_req_t`` (326)
     - AXI4 manager request channels (AW, W, B ready, AR, R ready), 64-bit
       address, 128-bit data, 4-bit ID.
   * - ``axi_rsp_i``
     - in
     - ``lzp_axi_rsp_t`` (146)
     - AXI4 manager response channels.
   * - ``ent_valid_i``
     - in
     - logic
     - Entropy word valid.
   * - ``ent_data_i``
     - in
     - logic [63:0]
     - Entropy word.
   * - ``ent_ready_o``
     - out
     - logic
     - Entropy word taken when ``ent_valid_i`` and ``ent_ready_o`` are both
       high at a rising edge.
   * - ``skey_valid_i``
     - in
     - logic
     - Secure key beat valid.
   * - ``skey_i``
     - in
     - ``lzp_skey_req_t`` (89)
     - Secure key beat with key metadata, slot, owner ring, 64 data bits
       and last.
   * - ``skey_ready_o``
     - out
     - logic
     - Secure key beat taken when ``skey_valid_i`` and ``skey_ready_o`` are
       both high at a rising edge.
   * - ``skey_rsp_valid_o``
     - out
     - logic
     - One-cycle pulse with the result of a secure key load.
   * - ``skey_rsp_status_o``
     - out
     - ``lzp_skey_status_e`` (2)
     - Result of the load, valid with ``skey_rsp_valid_o``: OK (0),
       REFUSED (1) or ABORTED (2).
   * - ``irq_o``
     - out
     - logic
     - Interrupt, active high, level, driven from a register.

Struct Layouts
--------------

Every struct is packed, with the first field listed in ``lzp_pkg`` at the
most significant end. The AXI4 manager request and response carry the
channel structs shown in the next table.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Struct and field
     - Bits
     - Meaning
   * - ``lzp_axi_req_t.aw``
     - [325:238]
     - Write address, ``lzp_axi_ax_t``
   * - ``lzp_axi_req_t.aw_valid``
     - [237]
     -
   * - ``lzp_axi_req_t.w``
     - [236:92]
     - Write data, ``lzp_axi_w_t``
   * - ``lzp_axi_req_t.w_valid``
     - [91]
     -
   * - ``lzp_axi_req_t.b_ready``
     - [90]
     -
   * - ``lzp_axi_req_t.ar``
     - [89:2]
     - Read address, ``lzp_axi_ax_t``
   * - ``lzp_axi_req_t.ar_valid``
     - [1]
     -
   * - ``lzp_axi_req_t.r_ready``
     - [0]
     -
   * - ``lzp_axi_rsp_t.aw_ready``
     - [145]
     -
   * - ``lzp_axi_rsp_t.w_ready``
     - [144]
     -
   * - ``lzp_axi_rsp_t.b``
     - [143:138]
     - Write response, ``lzp_axi_b_t``
   * - ``lzp_axi_rsp_t.b_valid``
     - [137]
     -
   * - ``lzp_axi_rsp_t.ar_ready``
     - [136]
     -
   * - ``lzp_axi_rsp_t.r``
     - [135:1]
     - Read data, ``lzp_axi_r_t``
   * - ``lzp_axi_rsp_t.r_valid``
     - [0]
     -

The channel payloads are laid out as the following table gives, with bit
positions inside each struct.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Struct and field
     - Bits
     - Meaning
   * - ``lzp_axi_ax_t.id``
     - [87:84]
     - AxID, see section 2.4
   * - ``lzp_axi_ax_t.addr``
     - [83:20]
     - AxADDR, byte address
   * - ``lzp_axi_ax_t.len``
     - [19:12]
     - AxLEN, beats minus one
   * - ``lzp_axi_ax_t.size``
     - [11:9]
     - AxSIZE, always 3'b100 (16 bytes)
   * - ``lzp_axi_ax_t.burst``
     - [8:7]
     - AxBURST, always 2'b01 (INCR)
   * - ``lzp_axi_ax_t.cache``
     - [6:3]
     - AxCACHE, always 4'b0010 (normal, non-cacheable, non-bufferable)
   * - ``lzp_axi_ax_t.prot``
     - [2:0]
     - AxPROT, always 3'b000
   * - ``lzp_axi_w_t.data``
     - [144:17]
     - WDATA
   * - ``lzp_axi_w_t.strb``
     - [16:1]
     - WSTRB
   * - ``lzp_axi_w_t.last``
     - [0]
     - WLAST
   * - ``lzp_axi_b_t.id``
     - [5:2]
     - BID
   * - ``lzp_axi_b_t.resp``
     - [1:0]
     - BRESP
   * - ``lzp_axi_r_t.id``
     - [134:131]
     - RID
   * - ``lzp_axi_r_t.data``
     - [130:3]
     - RDATA
   * - ``lzp_axi_r_t.resp``
     - [2:1]
     - RRESP
   * - ``lzp_axi_r_t.last``
     - [0]
     - RLAST

The AXI4-Lite and secure key structs are laid out as the next table gives.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Struct and field
     - Bits
     - Meaning
   * - ``lzp_axil_req_t.aw_addr``
     - [70:59]
     - AWADDR
   * - ``lzp_axil_req_t.aw_prot``
     - [58:56]
     - AWPROT, ignored
   * - ``lzp_axil_req_t.aw_valid``
     - [55]
     -
   * - ``lzp_axil_req_t.w_data``
     - [54:23]
     - WDATA
   * - ``lzp_axil_req_t.w_strb``
     - [22:19]
     - WSTRB, ignored
   * - ``lzp_axil_req_t.w_valid``
     - [18]
     -
   * - ``lzp_axil_req_t.b_ready``
     - [17]
     -
   * - ``lzp_axil_req_t.ar_addr``
     - [16:5]
     - ARADDR
   * - ``lzp_axil_req_t.ar_prot``
     - [4:2]
     - ARPROT, ignored
   * - ``lzp_axil_req_t.ar_valid``
     - [1]
     -
   * - ``lzp_axil_req_t.r_ready``
     - [0]
     -
   * - ``lzp_axil_rsp_t.aw_ready``
     - [40]
     -
   * - ``lzp_axil_rsp_t.w_ready``
     - [39]
     -
   * - ``lzp_axil_rsp_t.b_resp``
     - [38:37]
     - BRESP, OKAY or SLVERR
   * - ``lzp_axil_rsp_t.b_valid``
     - [36]
     -
   * - ``lzp_axil_rsp_t.ar_ready``
     - [35]
     -
   * - ``lzp_axil_rsp_t.r_data``
     - [34:3]
     - RDATA
   * - ``lzp_axil_rsp_t.r_resp``
     - [2:1]
     - RRESP, always OKAY
   * - ``lzp_axil_rsp_t.r_valid``
     - [0]
     -
   * - ``lzp_skey_req_t.meta.kind``
     - [88:86]
     - Key kind (section 9.2)
   * - ``lzp_skey_req_t.meta.binding``
     - [85:80]
     - Binding (section 9.2)
   * - ``lzp_skey_req_t.meta.span``
     - [79:75]
     - Span field (section 9.2)
   * - ``lzp_skey_req_t.slot``
     - [74:69]
     - Key slot, 0 to 63
   * - ``lzp_skey_req_t.ring``
     - [68:65]
     - Owner ring, 0 to 15
   * - ``lzp_skey_req_t.data``
     - [64:1]
     - Key bits [64j+63:64j] in beat j
   * - ``lzp_skey_req_t.last``
     - [0]
     - Set on the ninth beat only

Register Port
-------------

The AXI4-Lite port takes one write and one read at a time. AWREADY and WREADY
are high while the block is out of reset and no write is in progress. A write
takes effect at the edge at which the later of AW and W is taken, and BVALID
is high from the cycle after that edge. A KEY_CMD write is the exception,
because its response waits until the commit has been done or refused, and a
commit waits for the key reads of a running job, which take priority. ARREADY
is high while no read is in progress, and RVALID is high from the cycle after
the edge that takes the address. A response is held until its ready is seen.
Address bits [1:0] and the byte strobes are ignored, so every write writes the
whole word. When a read and a write are taken at the same edge, the read
returns the value from before the write. There is a single register port, so
register writes act in the order in which the port takes them, and no two
writes can reach one register in the same cycle.

Memory Port
-----------

The AXI4 manager issues INCR bursts of 16-byte beats only, never crossing a
4 KiB boundary. The AxID value names the traffic class, as the table below
gives. Responses with one ID return in issue order, as AXI requires, and the
engine relies on it. Responses with different IDs can return in any order.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - ID
     - Traffic
     - Transfers
   * - 0
     - Descriptor fetch
     - One read of 4 beats (64 bytes), address 64-byte aligned. At most one
       outstanding.
   * - 1
     - Operand load
     - Reads of 1 to 6 beats covering the operand bytes from the 16-byte
       aligned address below them. Bytes outside the operand are discarded.
   * - 2
     - Result store
     - Writes of 1 to 6 beats, with WSTRB set for the result bytes only,
       or clear after a zeroization (section 9.7).
   * - 3
     - Completion record
     - One write of one beat (16 bytes, WSTRB all ones). At most one
       outstanding.
   * - 4 to 15
     - Not used
     -

The operands and results of the long-integer programs move in bursts of 1
to 33 beats of IDs 1 and 2, as section 12.2 gives.

At most 8 reads (IDs 0 and 1 together) and at most 4 writes (IDs 2 and 3
together) are outstanding. A descriptor prefetch is issued only while the
engine is idle or while the running job is in the quiet part of its program,
which runs from the start of its main loop to its first result store, and job
reads and writes take priority over it. A job reads and writes only the
operand addresses of its descriptor, and no key-slot data ever appears on the
port.

A program issues each operand load when it reaches the load, without waiting
for the data of earlier loads, and the engine holds up to 8 loads at once.
CURVE_LOAD issues its seven loads and VERIFY its five at the start of the
program, and no other program has more than three loads. An operand that
crosses a 4 KiB boundary is read in two bursts, which count as two reads, so
the 8 reads are reached only when loads cross a boundary. The table below
gives the most reads outstanding with no other traffic on the port, where the
read latency is counted from the AR handshake to the first R beat, and a
read counts as outstanding from its AR handshake until the handshake of its
last R beat. Where a boundary is crossed, the lowest latency that gives 8
reads depends on where the boundary falls, and is at most the one given.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Program and operand placement
     - Read latency
     - Reads outstanding
   * - CURVE_LOAD, no value crossing a 4 KiB boundary
     - 200 cycles
     - 7
   * - CURVE_LOAD, one value crossing a 4 KiB boundary
     - 8 to 200 cycles
     - 8
   * - VERIFY, no operand crossing a 4 KiB boundary
     - 200 cycles
     - 5
   * - VERIFY, Qx, e and r each crossing a 4 KiB boundary
     - 8 to 200 cycles
     - 8

The write bound follows from the programs. A job stores at most two adjacent
operands at ``out0``, which cross at most one 4 KiB boundary and so take at
most three bursts, and the job ends only when their B responses have arrived.
Beside them only the completion record of the job before can be outstanding.
All four are outstanding when that record's B response is still due as the
three store bursts go out, as with two POINT_MUL jobs queued on one ring
whose x result crosses a 4 KiB boundary, at a write latency longer than a job.

BREADY is high in every cycle except while ``rst_ni`` is low and in the first
cycle after its release, so the engine never stalls a B response. RREADY is
low for at least one cycle after the last beat of every operand load, and
longer while the data of the load before waits for the sequencer. No R beat
of either ID is taken while RREADY is low.

A response of SLVERR or DECERR never hangs the engine. On a descriptor fetch
it gives a DESC_ERROR completion. On an operand load or result store it stops
the job at the next instruction boundary, lets every outstanding transaction
of the job respond and gives a BUS_ERROR completion. On a completion record it
halts the ring (section 8.10). EXOKAY is taken as OKAY.

Entropy Port
------------

The entropy port is a valid/ready stream of 64-bit words. Once ``ent_valid_i``
is high, the source holds it and ``ent_data_i`` unchanged until the word is
taken. The engine raises ``ent_ready_o`` only while a draw of the running job
waits for a word, and every word it takes is used by that draw. No word is
taken ahead of a draw or discarded, except the words already taken by a draw
that a stop of its job (abort, ring reset, zeroization, timeout) leaves
unfinished. Section 7 gives the use of every word.

Secure Key Port
---------------

The secure key port loads one 576-bit key into one slot in 9 beats of 64 bits.
Beat j carries key bits [64j+63:64j], and the beat with ``last`` set ends the
load. Once ``skey_valid_i`` is high, the source holds it and ``skey_i``
unchanged until the beat is taken. The slot, ring and key metadata (``meta``)
of the first beat apply to the whole load, and those fields are ignored in the
later beats. A load ends at its beat with ``last`` or at its ninth beat,
whichever comes first. The engine then pulses ``skey_rsp_valid_o`` for one
cycle with the status. A load that ends REFUSED or ABORTED at its ending beat
is answered in the cycle after that beat. A complete load first writes its
slot, which takes one cycle more, or longer while the key reads of a running
job hold the key store, and ``skey_ready_o`` stays low until then. The next
load can start in the cycle of the pulse. The status values are listed in the
table below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Status
     - Meaning
   * - OK (0)
     - Nine beats were taken, the ninth with ``last``. The slot is valid and
       owned by the load's ring.
   * - REFUSED (1)
     - The slot was loading or owned by another ring at the first beat, or
       the first beat named a slot or ring that the build lacks (section
       9.4) or a kind of 5 to 7 (section 9.2). Every beat was taken and
       dropped, and the slot is unchanged.
   * - ABORTED (2)
     - An accepted load did not complete. ``last`` came before the ninth
       beat, the ninth beat came without ``last``, or a zeroize command or a
       reset of the load's ring reached the slot during the load, up to the
       edge that writes the slot of a complete load. The slot is zeroized.

A load whose ninth beat comes without ``last`` is longer than one slot. It
ends at the ninth beat with ABORTED, or REFUSED if it was refused at its
first beat, and an accepted load zeroizes its slot in the edge of that beat.
The source's beats that follow, up to and including the one with ``last``,
are taken with ``skey_ready_o`` high and dropped, with no second response.
They hold no slot, so the key window, keygen writes and the scrub of the
slot go on meanwhile. The beat after the one with ``last`` starts the next
load.

A load that finds its slot scrubbing at the first beat waits with
``skey_ready_o`` low until the scrub ends, and is then judged as above.

Interrupt
---------

``irq_o`` is a register driven from the interrupt registers:
``irq_o = |(IRQ_CAUSE & IRQ_ENABLE) | |(IRQ_ERR & IRQ_ERR_EN)``, taken one
cycle after any of them changes.

Clock and Reset
===============

The block has one clock, ``clk_i``, and one reset, ``rst_ni``. There is a
single clock domain, so a reset of the domain resets the whole block.
``rst_ni`` is asserted asynchronously and must be released synchronously to
``clk_i``. The fabric on both AXI ports must be reset with the block, because
transactions outstanding at reset are abandoned.

While ``rst_ni`` is low, no port accepts a transfer: AWREADY, WREADY, ARREADY,
``skey_ready_o`` and ``ent_ready_o`` are low, BVALID and RVALID on the
register port are low, every valid and ready driven on the AXI4 manager
port is low, and ``irq_o`` is low.

After reset, every register holds its reset value, every ring is disabled
with its indices at zero, every curve entry is invalid and every key slot is
invalid. The key store and the register file are then scrubbed to zero, and
``STATUS.SCRUB_DONE`` rises within 256 cycles of the release of ``rst_ni``.
Every slot reads as scrubbing in ``SLOT_SCRUB`` at reset, and the scrub
clears the slots' bits in order from slot 0 as it overwrites them. Until
SCRUB_DONE rises the secure key port is not ready, no descriptor is fetched and a ``KEY_CMD`` write is refused
with SLVERR. Every other register access works normally from the first rising
edge at which ``rst_ni`` is high, so an access presented in the first cycle
after reset is taken in that cycle.

A ring reset (section 8.9) is the only soft reset. ``CTRL.QUIESCE`` brings the
block to rest before an ``rst_ni`` reset (section 8.11).

Register Map
============

Access Rules
------------

Registers are 32 bits wide at byte offsets on the AXI4-Lite port. An offset
that names no register reads as zero, and a write to it is ignored. Writes to
read-only registers and reads of write-only registers behave the same way.
Every access gets OKAY, except a refused ``KEY_CMD`` write and a refused
PROD write (section 8.1), which get SLVERR. Bits not named in a register
read as zero and ignore writes. Access types are RO (read only), RW (read
and write), WO (write only, reads zero) and W1C (write one to clear).

Global Registers
----------------

The global registers are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 11 16 7 13 53

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4C5A504B
     - Block identifier.
   * - 0x004
     - VERSION
     - RO
     - 0x00010100
     - Interface version.
   * - 0x008
     - CTRL
     - RW
     - 0x00000000
     - [0] QUIESCE, stops descriptor fetch grants and flush records.
   * - 0x00C
     - STATUS
     - RO
     - 0x00000001
     - [0] IDLE, [1] SCRUB_DONE, [2] QUIESCED.
   * - 0x010
     - IRQ_CAUSE
     - W1C
     - 0x00000000
     - [15:0] completion interrupt cause of ring r in bit r.
   * - 0x014
     - IRQ_ERR
     - W1C
     - 0x00000000
     - [15:0] ring r halted, in bit r.
   * - 0x018
     - IRQ_ENABLE
     - RW
     - 0x00000000
     - [15:0] enable of IRQ_CAUSE bit r.
   * - 0x01C
     - IRQ_ERR_EN
     - RW
     - 0x00000000
     - [15:0] enable of IRQ_ERR bit r.
   * - 0x020
     - CURVE_PERM
     - RW
     - 0x00000001
     - [15:0] ring r may run CURVE_LOAD when bit r is set.
   * - 0x024
     - ENT_TIMEOUT
     - RW
     - 0x00100000
     - [31:0] cycles a draw may wait for one entropy word, 0 for no limit.
   * - 0x028
     - ZEROIZE
     - WO
     - 0x00000000
     - [5:0] slot to zeroize.
   * - 0x02C
     - CURVE_VALID
     - RO
     - 0x00000000
     - [15:0] curve entry e valid, in bit e.
   * - 0x030
     - SLOT_VALID_LO
     - RO
     - 0x00000000
     - [31:0] slots 0 to 31 valid.
   * - 0x034
     - SLOT_VALID_HI
     - RO
     - 0x00000000
     - [31:0] slots 32 to 63 valid.
   * - 0x038
     - SLOT_SCRUB_LO
     - RO
     - 0xFFFFFFFF
     - [31:0] slots 0 to 31 scrubbing.
   * - 0x03C
     - SLOT_SCRUB_HI
     - RO
     - 0xFFFFFFFF
     - [31:0] slots 32 to 63 scrubbing.
   * - 0x040 to 0x05C
     - SLOT_OWNER0 to SLOT_OWNER7
     - RO
     - 0x00000000
     - Word i holds the owner ring of slot 8i+j in bits [4j+3:4j]. The field
       shows the owner of a valid or loading slot and reads 0 otherwise.
   * - 0x060
     - KEY_CMD
     - WO
     - 0x00000000
     - [5:0] slot, [11:8] owner ring, [14:12] kind, [21:16] binding,
       [28:24] span. Commits the key window and the metadata to the slot
       (section 9.4). BRESP OKAY if accepted, SLVERR if refused.
   * - 0x100 to 0x144
     - KEY_DATA0 to KEY_DATA17
     - WO
     - 0x00000000
     - Key window. Word i holds key bits [32i+31:32i].

The STATUS bits are defined as follows. IDLE is set when no job is running or
held, no descriptor fetch is outstanding and no AXI transaction is
outstanding. SCRUB_DONE is set once the post-reset scrub has finished and
stays set until the next ``rst_ni``. QUIESCED is set when QUIESCE is set and
IDLE is set.

Per-Ring Registers
------------------

The registers of ring r (0 to 15) are placed at ``0x400 + 0x40 * r`` plus the
offset in the table below, so ring 15 ends at 0x7FC.

.. list-table::
   :header-rows: 1
   :widths: 9 12 8 12 59

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - DESC_LO
     - RW
     - 0x00000000
     - [31:6] descriptor ring base bits [31:6]. Bits [5:0] read zero.
   * - 0x04
     - DESC_HI
     - RW
     - 0x00000000
     - [31:0] descriptor ring base bits [63:32].
   * - 0x08
     - CPL_LO
     - RW
     - 0x00000000
     - [31:4] completion ring base bits [31:4]. Bits [3:0] read zero.
   * - 0x0C
     - CPL_HI
     - RW
     - 0x00000000
     - [31:0] completion ring base bits [63:32].
   * - 0x10
     - SIZE
     - RW
     - 0x00000001
     - [3:0] log2 of the entries of both rings, 1 to 12. Other values are
       ignored.
   * - 0x14
     - PROD
     - RW
     - 0x00000000
     - [15:0] producer index, the doorbell. A write outside the rule of
       section 8.1 gets SLVERR.
   * - 0x18
     - CONS
     - RO
     - 0x00000000
     - [15:0] consumer index, counting descriptors fetched or reserved by
       an abort flush.
   * - 0x1C
     - CPL_PROD
     - RO
     - 0x00000000
     - [15:0] completion producer index.
   * - 0x20
     - CPL_CONS
     - RW
     - 0x00000000
     - [15:0] completion consumer index.
   * - 0x24
     - CTRL
     - RW
     - 0x00000000
     - [0] ENABLE, [1] ABORT, [2] RESET, [7:4] WEIGHT.
   * - 0x28
     - COAL_CNT
     - RW
     - 0x00000000
     - [7:0] completions per interrupt, 0 taken as 1.
   * - 0x2C
     - COAL_TMO
     - RW
     - 0x00000000
     - [31:0] coalescing timeout in cycles, 0 for none.
   * - 0x30
     - STATUS
     - RO
     - 0x00000000
     - [0] ENABLED, [1] ABORTING, [2] RESETTING, [3] HALTED, [15:8] halt
       cause, [31:16] unsignalled completions.

The per-ring registers follow these rules:

* All four indices are 16-bit free-running counters. Entry i of a ring is at
  ``base + 64 * (i mod 2^SIZE)`` for descriptors and at
  ``base + 16 * (i mod 2^SIZE)`` for completions.
* Writes to DESC_LO, DESC_HI, CPL_LO, CPL_HI and SIZE are ignored while
  ENABLE, ABORTING or RESETTING is set.
* Writes to PROD and CPL_CONS are ignored while RESETTING is set.
* In CTRL, writing ABORT = 1 starts an abort and writing RESET = 1 starts a
  ring reset. Writing 0 to either has no effect. ABORT reads 1 while the abort
  runs and RESET reads 1 while the reset runs. ENABLE is written as given,
  except that the ENABLE bit of a write is ignored while ABORTING or
  RESETTING is set, in a write that sets ABORT or RESET, and, for a write of
  1, while HALTED is set. WEIGHT is always written.
* A CTRL write with both ABORT and RESET set starts the reset only.
* STATUS.ENABLED mirrors CTRL.ENABLE. The halt cause holds the BRESP value
  (2 or 3) of the completion write that halted the ring.

Jobs
====

Descriptor
----------

A descriptor is 64 bytes in little-endian byte order, as the table below
gives. Descriptor i of a ring is read from ``DESC base + 64 * (i mod 2^SIZE)``.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Bytes
     - Field
     - Use
   * - 0
     - opcode
     - Program, see section 5.3.
   * - 1
     - curve
     - Curve entry, 0 to 15.
   * - 2
     - flags
     - [0] COFACTOR, [1] IN_BIG, [2] OUT_BIG, [3] KEY_IN_SLOT, [7:4] ignored.
   * - 3
     - key_slot
     - Key slot, 0 to 63.
   * - 4 to 7
     - reserved
     - Ignored, except by the long-integer opcodes (section 12.1).
   * - 8 to 15
     - in0
     - Input address 0.
   * - 16 to 23
     - in1
     - Input address 1.
   * - 24 to 31
     - in2
     - Input address 2.
   * - 32 to 39
     - in3
     - Input address 3, not used by any program in this version.
   * - 40 to 47
     - out0
     - Output address 0.
   * - 48 to 55
     - out1
     - Output address 1, not used by any program in this version.
   * - 56 to 63
     - tag
     - Ignored, free for software.

The flags act as follows. COFACTOR selects cofactor ECDH and is ignored by
every other opcode. IN_BIG reads field elements and scalars in memory as
big-endian, and OUT_BIG writes them big-endian. Otherwise they are
little-endian. KEY_IN_SLOT takes the scalar of POINT_MUL and X25519 from the
key slot instead of from in1, and is ignored by every other opcode.

Completion Record
-----------------

The completion record of descriptor i is 16 bytes written to
``CPL base + 16 * (i mod 2^SIZE)``, as the table below gives. The record of a
descriptor always has the descriptor's own index, because every descriptor
completes exactly once and in ring order.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Bytes
     - Field
     - Use
   * - 0 to 1
     - index
     - Descriptor index i, 16 bits, little-endian.
   * - 2
     - status
     - Status code, see section 5.4.
   * - 3
     - phase
     - Bit 7 is the phase. Bits [6:0] are zero.
   * - 4 to 7
     - cycles
     - Job cycle count, 32 bits, little-endian (section 11).
   * - 8 to 15
     - zero
     - Zero.

The phase is the inverse of bit SIZE of the index, so the first pass around
the ring after a ring reset writes phase 1, the second pass phase 0, and so
on. Software can therefore tell a new record by its phase without reading
CPL_PROD. The cycle count is zero in the record of a job that executed
nothing, which is a descriptor that never started (DESC_ERROR, and ABORTED
from the flush) or a job refused by the first three checks of section 5.5
(BAD_OPCODE, BAD_CURVE, CURVE_ERROR for a ring without CURVE_PERM or for an
entry that a valid EC slot is bound to, and KEY_ERROR for a key slot byte
that names no slot).

Opcodes and Operands
--------------------

Operands are placed in memory at any byte alignment. A field element takes
F bytes and a scalar S bytes, where F = ceil(bits / 8) with bits = m for a
binary curve and the bit length of p otherwise, and S = ceil(bits(n) / 8). A
point at address A has x at A and y at A + F. The operands of each opcode are
listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 18 8 36 38

   * - Opcode
     - Code
     - Inputs
     - Outputs
   * - CURVE_LOAD
     - 0x01
     - in0: parameter block (section 6.1)
     - Entry ``curve`` of the curve table.
   * - KEYGEN
     - 0x02
     - None
     - d to slot ``key_slot``, Q = d*G at out0 (2F bytes).
   * - VALIDATE
     - 0x03
     - in0: Q (2F bytes)
     - None.
   * - ECDH
     - 0x04
     - d from slot ``key_slot``, in0: peer point (2F bytes)
     - x of the shared point at out0 (F bytes).
   * - SIGN
     - 0x05
     - d from slot ``key_slot``, in0: e (S bytes)
     - r at out0, s at out0 + S (S bytes each).
   * - VERIFY
     - 0x06
     - in0: Q (2F bytes), in1: e (S bytes), in2: r, then s at in2 + S
     - None. Status OK or VERIFY_FAIL.
   * - POINT_MUL
     - 0x07
     - in0: P (2F bytes), k from slot ``key_slot`` when KEY_IN_SLOT, else
       at in1 (S bytes)
     - Q = k*P at out0 (2F bytes).
   * - X25519
     - 0x08
     - in0: u (32 bytes), k from slot ``key_slot`` when KEY_IN_SLOT, else
       at in1 (32 bytes)
     - u of k*P at out0 (32 bytes).

Opcodes 0x09 and 0x0A are the long-integer programs of section 12.1.

Byte order applies to each operand separately. Big-endian means the byte at
the lowest address is the most significant. Inputs are zero-extended to 576
bits. A key in a slot is an integer held as key bits [575:0] (section 9).

The programs treat their inputs as follows.

* ECDSA uses e as given, an S-byte integer that the host has already cut to
  the leftmost bits(n) bits of the hash. The engine masks e to its low
  bits(n) bits and subtracts n once if e >= n.
* X25519 is defined on an entry that holds Curve25519 only. On another
  Montgomery entry its results are not defined. It masks bit 255 of u and
  reduces u mod p, and clamps the scalar (bits 0, 1, 2 and 255 cleared, bit
  254 set), as RFC 7748 requires. A key from a slot uses bits [255:0] of the
  slot. The flags IN_BIG and OUT_BIG apply to X25519 operands as to any other,
  so RFC 7748 byte strings need both clear.
* ECDH in plain mode checks, when h > 1, that the peer point Q satisfies
  n*Q = O, and then computes d*Q. In cofactor mode (COFACTOR set) it computes
  (h*d)*Q. Both modes end with POINT_INFINITY when the product is the point
  at infinity.
* SIGN draws a fresh nonce and repeats when r = 0 or s = 0.
* Results are written to memory only at the end of a program, after the
  release check of the result point. SIGN writes r and s together.

Status Codes
------------

The completion status codes are listed in the table below. When several
apply, the first in the order of the checks of section 5.5 is reported.

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - Code
     - Name
     - Given when
   * - 0x00
     - OK
     - The job completed and its outputs are written. VERIFY accepted the
       signature.
   * - 0x01
     - VERIFY_FAIL
     - VERIFY rejected the signature, including r or s outside [1, n-1].
   * - 0x02
     - DESC_ERROR
     - The descriptor read got SLVERR or DECERR. Nothing ran.
   * - 0x03
     - BUS_ERROR
     - An operand load or result store got SLVERR or DECERR. Result bytes
       already stored stay in memory.
   * - 0x04
     - BAD_OPCODE
     - The opcode is 0x00 or above 0x0A. Nothing ran.
   * - 0x05
     - BAD_CURVE
     - The curve byte is above 15, the entry is not valid, or its field type
       does not suit the opcode (X25519 needs a Montgomery entry, every other
       opcode except CURVE_LOAD a Weierstrass one). Nothing ran.
   * - 0x06
     - KEY_ERROR
     - The key slot byte names no slot of the build (above 63, or a slot
       that a smaller build lacks), or the slot the job reads is not valid,
       not owned by the job's ring, scrubbing or loading, or not of kind EC
       bound to the job's curve entry (section 9.2). KEYGEN's slot write was
       refused. A Weierstrass key from a slot is not below n, or is 0
       for SIGN.
   * - 0x07
     - POINT_INVALID
     - An input point failed its checks (range, on curve, not infinity,
       x != 0 on a binary curve, order). X25519 gave an all-zero result.
       Nothing is written.
   * - 0x08
     - POINT_INFINITY
     - The result point is the point at infinity, including k = 0 for
       POINT_MUL and ECDH. Nothing is written.
   * - 0x09
     - FAULT
     - A release check failed, or a store of key material was refused.
       Nothing is written, and the job's key slot (the slot it read, or the
       destination of KEYGEN) is zeroized if the job's ring may write it
       (section 9.7).
   * - 0x0A
     - CURVE_ERROR
     - CURVE_LOAD from a ring without permission, or of an entry that a
       valid EC slot is bound to (the entry is unchanged in both cases), or
       its parameters failed a check or a slot bound to the entry became
       valid during the load (the entry is left invalid).
   * - 0x0B
     - ENTROPY_ERROR
     - A draw waited ENT_TIMEOUT cycles for one entropy word.
   * - 0x0C
     - ABORTED
     - The ring was aborted. The job stopped at an instruction boundary, or
       the descriptor was flushed without running.
   * - 0x0D
     - KEY_ZEROIZED
     - The job's key slot was zeroized while the job ran. No result is
       written after the zeroization.
   * - 0x0E
     - SCALAR_RANGE
     - A Weierstrass scalar from memory (POINT_MUL) is not below n.

Order of Checks
---------------

A job checks its descriptor and inputs in the fixed order below, and the
first failed check gives the status.

1. Opcode (BAD_OPCODE).
2. Curve byte, entry valid and field type (BAD_CURVE). For CURVE_LOAD, the
   ring's bit in CURVE_PERM, then no valid slot of kind EC bound to the
   entry (CURVE_ERROR).
3. Key slot byte of an opcode that uses a slot (KEY_ERROR).
4. Operand loads in the order in0, in1, in2 (BUS_ERROR).
5. Key read from the slot, which must be valid, owned by the job's ring, of
   kind EC and bound to the curve entry, then scalar and key ranges
   (KEY_ERROR, SCALAR_RANGE).
6. Input point checks (POINT_INVALID), then for VERIFY the ranges of r and s
   (VERIFY_FAIL). For CURVE_LOAD, the load checks of section 6.2
   (CURVE_ERROR).
7. The computation and its result (POINT_INFINITY, POINT_INVALID, FAULT,
   VERIFY_FAIL).

KEY_ZEROIZED, ABORTED, BUS_ERROR and ENTROPY_ERROR can end a job at any
instruction boundary. When several are pending at one boundary, the status
is the first of them in that order.

Curves
======

Parameter Block
---------------

CURVE_LOAD reads a parameter block at in0, made of a 16-byte header and six
72-byte little-endian values, as the table below gives. The loaded entry is
the descriptor's ``curve`` byte.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Bytes
     - Field
     - Use
   * - 0
     - field
     - 0 binary Weierstrass, 1 prime Weierstrass, 2 Montgomery.
   * - 1
     - h
     - Cofactor, 1, 2, 4 or 8.
   * - 2 to 3
     - m
     - Binary degree, 113 to 571. Ignored for other fields.
   * - 4 to 5
     - k1
     - Highest middle exponent of the reduction polynomial. Ignored for
       other fields.
   * - 6 to 7
     - k2
     - Second middle exponent of a pentanomial, 0 for a trinomial. Ignored
       for other fields.
   * - 8 to 9
     - k3
     - Lowest middle exponent of a pentanomial, 0 for a trinomial. Ignored
       for other fields.
   * - 10 to 15
     - zero
     - Must be zero.
   * - 16 to 87
     - p
     - Field prime. Ignored for a binary curve.
   * - 88 to 159
     - a
     - Coefficient a. For a Montgomery curve, A of By^2 = x^3 + Ax^2 + x.
   * - 160 to 231
     - b
     - Coefficient b. Ignored for a Montgomery curve.
   * - 232 to 303
     - Gx
     - Base point x, or u for a Montgomery curve.
   * - 304 to 375
     - Gy
     - Base point y. Ignored for a Montgomery curve.
   * - 376 to 447
     - n
     - Order of the base point.

Binary curves are y^2 + xy = x^3 + ax^2 + b over GF(2^m) with the polynomial
x^m + x^k1 + 1 or x^m + x^k1 + x^k2 + x^k3 + 1. Prime curves are
y^2 = x^3 + ax + b mod p.

Load Checks
-----------

CURVE_LOAD checks the block and computes the entry's constants before it
writes anything. It ends with CURVE_ERROR at the first check in the table
below that fails.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Curves
     - Condition
   * - All
     - The ring's bit in CURVE_PERM is set.
   * - All
     - No valid slot has kind EC and binding equal to the entry.
   * - All
     - Field is 0, 1 or 2, h is 1, 2, 4 or 8, and bytes 10 to 15 are zero.
   * - Binary
     - 113 <= m <= 571 and m > k1 >= 1, with k2 = k3 = 0 or
       k1 > k2 > k3 >= 1.
   * - Binary
     - The fold count F = ceil((m - 1) / (m - k1)) is at most 15.
   * - Binary
     - b != 0, and a, b, Gx and Gy are below 2^m.
   * - Prime, Montgomery
     - p is odd and 5 <= p < 2^576, and a and Gx are below p.
   * - Prime
     - b and Gy are below p.
   * - Prime
     - 4a^3 + 27b^2 != 0 mod p.
   * - Montgomery
     - A^2 != 4 mod p.
   * - All
     - n is odd, n >= 3 and bits(h*n) <= 576.
   * - Binary, prime
     - G is on the curve and n*G = O.

The check n*G = O runs the ladder of the field with the public scalar n
from the point at infinity and G, for the ladder length L given below. A load
of a binary or prime Weierstrass curve therefore takes about as long as a
point multiplication on that curve.

The b and Gy fields of a Montgomery block are not checked, and Gx and n are
not checked against the curve, because X25519 takes its point from the job
and uses neither G nor n. The checks on n in the table above still apply.

Irreducibility of the binary polynomial and primality of p and n are not
checked. A block that passes with a reducible polynomial or a composite p or
n gives results that the engine does not define.

The engine computes the constants of the entry itself: R^2 mod p and
R^2 mod n, -p^-1 mod 2^64 and -n^-1 mod 2^64, sqrt(b) for a binary curve,
h*n, the ladder length L = bits(h*n) + 64, the fold count F, the draw
candidate counts K and K_f (section 7.1), F and S. A prime Weierstrass curve
whose group order h*n is prime to 6 uses the co-Z ladder, and any other
prime Weierstrass curve (h > 1, or n divisible by 3) uses the XZ ladder,
which is complete for every group order. The choice changes the cycle count
only.

Commit Rule
-----------

A CURVE_LOAD refused for permission, or refused because a valid slot holds an
EC key bound to the entry, executes nothing and leaves the existing entry
unchanged, valid or not. Both refusals are made at check 2 of section 5.5,
with a cycle count of 0. A permitted load invalidates the entry before it
reads the block and then writes its values into the entry itself. The entry
becomes valid again only when every check has passed at the end of the load
and no valid slot has kind EC and binding equal to the entry at the commit. A
slot bound to the entry that becomes valid during the load (by a key-window
commit or a secure-port load) therefore ends the load with CURVE_ERROR at its
commit. A load that fails a check, or ends with ABORTED, BUS_ERROR or a ring
reset, leaves the entry invalid. A successful load sets the entry's bit in
CURVE_VALID.

Only one job executes at a time, and a job takes the entry that is valid when
it starts. A job named in a descriptor that was fetched before a CURVE_LOAD
of its entry and started after it runs on the new entry, so a job sees either
the old or the new entry whole. Between rings the order of a CURVE_LOAD and a
job naming its entry is free. Within a ring it is the ring order.

Entropy and Scalars
===================

Draws
-----

Every random value is built from 64-bit words taken from the entropy port in
the order the port delivers them. The draw rules are:

* A candidate of b bits takes ceil(b / 64) words. The first word supplies the
  least significant 64 bits, and the candidate is masked to b bits.
* A key or nonce draw (RN_DRAW) uses b = bits(n) and takes exactly K
  candidates, K = ceil(33 / t), where t is the number of leading one bits of
  n counting its top bit. The first candidate c with 1 <= c <= n - 1 is kept.
  Every candidate is taken and compared whatever the outcome. When none is
  accepted, the draw repeats with K fresh candidates, and the program goes on
  from there.
* A blinding word (RN_BLIND) is one whole word r, and the ladder runs on a
  scalar equal to k + r*(h*n) modulo h*n, of L = bits(h*n) + 64 bits. r can
  be zero.
* A field draw (RN_FIELD) randomizes the projective coordinates of one ladder.
  For a prime field, b = bits(p), K_f = ceil(33 / t_p) candidates with t_p
  the leading one bits of p, and the first c with 1 <= c <= p - 1 is kept.
  For a binary field, b = m, one candidate, kept when nonzero. When none is
  accepted, the field draw repeats.

K and K_f are at most 33. For example, sect163k1 (n = 0x4 0000...) has t = 1
and takes 33 candidates of three words, 99 words in all, while P-256 has
t = 32 and takes 2 candidates of four words.

Draw Order
----------

Each program makes its draws in the fixed order of the table below, so a
model that sees the same entropy stream predicts every nonce and key.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Program
     - Draws, in order
   * - KEYGEN
     - Key draw (d), blinding word, one field draw for the ladder.
   * - SIGN
     - Nonce draw (k), blinding word, one field draw for the ladder. When
       r = 0 or s = 0 the three draws repeat in the same order.
   * - ECDH
     - Blinding word, one field draw for the ladder.
   * - POINT_MUL
     - Blinding word, one field draw for the ladder.
   * - X25519
     - One field draw for the ladder. The scalar is not blinded.
   * - VERIFY, VALIDATE, CURVE_LOAD
     - None.

The subgroup check of plain ECDH and the order check of VALIDATE and VERIFY
use public scalars and make no draw. A program draws nothing before its input
checks have passed, so a job that ends with an input error takes no word.

A timer counts the cycles in which ``ent_ready_o`` is high and
``ent_valid_i`` is low, and clears whenever a word is taken. It starts from
zero with every draw, so no count carries over from a draw that a stop or a
time-out ended. When it reaches ENT_TIMEOUT, ``ent_ready_o`` falls, so it is
high for exactly ENT_TIMEOUT cycles without a word, and the job ends with
ENTROPY_ERROR at its next instruction boundary. ENT_TIMEOUT = 0 waits without
limit.

A stop of the job (an abort or ring reset of its ring, a halt, or a
zeroization of its slot) ends a draw that is waiting for a word. The draw
takes no word after the edge of the stop, and the job ends as that stop
gives, at once, as if it had reached an instruction boundary. A word taken
in the edge of the stop itself is dropped, because the port had offered
ready before the stop was known.

Scalar Ranges
-------------

A Weierstrass scalar must satisfy k < n. A key from a slot that is not below
n gives KEY_ERROR, and a POINT_MUL scalar from memory that is not below n
gives SCALAR_RANGE. These checks end the job before any draw. A scalar of 0
in POINT_MUL or ECDH runs the whole ladder and ends with POINT_INFINITY, as
does any product that is the point at infinity. SIGN with a slot key of 0
gives KEY_ERROR. X25519 scalars are clamped and have no range check.

Input Point Checks
------------------

VALIDATE checks a point Q in this order. Both coordinates are below p (or
below 2^m), Q is on the curve, Q is not the point at infinity, and n*Q = O
when h > 1. The all-zero encoding (x = 0 and y = 0) stands for the point at
infinity and fails the third check. VERIFY runs the same checks on Q first
and ends with POINT_INVALID when one fails. ECDH runs the range and
on-curve checks, x != 0 on a binary curve, and n*Q = O in plain mode when
h > 1. POINT_MUL runs the range and on-curve checks, x != 0 on a binary
curve, and h*P != O.

Every program that computes a point checks the affine result on the curve
before anything derived from it is stored. For X25519 it checks the
Montgomery ladder relation between the final pair and u instead. A failed
check ends the job with FAULT.

Job Rings
=========

A Murphi model of the rules of this section, with two rings of four entries,
is run by ``make model``. The top-level test plan (Lanzhou-PKA Top-Level
Tests) turns every case the model found into a top-level test.

Doorbell
--------

Software writes descriptors into the entries from PROD onwards and then
writes the new PROD. The engine takes ``(PROD - CONS) mod 2^16`` as the
number of descriptors waiting. A descriptor entry is free for software again
once CONS has passed it.

A PROD write of the value W is accepted when

``(PROD - CONS) mod 2^16 <= (W - CONS) mod 2^16 <= 2^SIZE``

where PROD and CONS are the values that a read would return in the cycle of
the write. PROD therefore stays or moves forward, and at most 2^SIZE
descriptors wait. Any other PROD write, such as one behind CONS, one back
over posted descriptors or one past the free entries, is refused with SLVERR
and changes nothing. The engine therefore fetches only entries that software
has posted, and it never writes a completion entry that software has not
consumed. A SIZE write on a disabled ring can leave more than 2^SIZE
descriptors waiting, and every PROD write is then refused until CONS has come
within 2^SIZE of PROD.

An accepted PROD write takes effect at once, also while the ring is disabled
or aborting. During an abort it does not extend the flush (section 8.8). A
PROD write during a ring reset is ignored, with OKAY.

Eligibility and Reservation
---------------------------

A ring is eligible when all of the following hold.

* ENABLE is set, and ABORTING, RESETTING and HALTED are clear.
* ``PROD != CONS``.
* ``(CONS - CPL_CONS) mod 2^16 < 2^SIZE``, so a completion entry is free for
  the descriptor at CONS.
* The global QUIESCE is clear and SCRUB_DONE is set.

The engine keeps an internal fetch index that runs ahead of CONS. Issuing the
fetch of a descriptor reserves its completion entry and advances the fetch
index, and eligibility is judged on the fetch index in place of CONS in the
two conditions above. CONS itself advances when the descriptor has arrived or
has been discarded, so an entry that CONS has passed has been read and is free
for software. A fetched job can always complete.
Software must not move CPL_CONS past a record it has not seen, because the
reservation counts on it.

Ring Selection
--------------

Selection is weighted round-robin with the 4-bit WEIGHT of each ring. The
engine remembers the last granted ring L and the number c of consecutive
grants to it. At each fetch, if L is eligible and c < WEIGHT(L) + 1, L is
granted again and c increments. Otherwise the first eligible ring in the
order L+1, L+2, ..., 15, 0, ..., L is granted and c becomes 1. WEIGHT is read
at the grant. After ``rst_ni``, L = 15 and c = 0. The first grant therefore
goes to ring 15 if it is eligible, and otherwise to the first eligible ring
from ring 0 upwards.

Prefetch
--------

At most two jobs are inside the block, one running and one held, and at most
one descriptor fetch is outstanding. A fetch is granted when no descriptor is
held or being fetched, a ring is eligible, and the engine is idle or the
running job is in its quiet window (section 2.4). A fetch is granted on the
state before an edge, and its ARVALID rises two cycles after that edge, or
later while job reads hold the read channel. A fetch granted in the edge of a
write that clears ENABLE, starts an abort or a ring reset, or sets QUIESCE
still goes out. The held job starts when the running job has finished. A fetch
is a 64-byte read at ``DESC base + 64 * (CONS mod 2^SIZE)``, and the grant
counts whether the read succeeds or not.

A fetched descriptor that arrives while its ring is aborting, resetting or
halted is discarded. A held descriptor is discarded when its ring starts an
abort or a reset, or halts. The abort flush then writes the ABORTED record of
a discarded descriptor. A descriptor read that fails gives a DESC_ERROR
record in its turn in ring order, after the records of earlier jobs of the
ring.

Completion Order and Phase
--------------------------

A job's completion record is written after every result store of the job has
received its response. Records go through one writer with at most one record
write outstanding, so records of one ring are written in ring order, and
records of different rings in the order their jobs finish. When an abort
flush and a finished job both wait for the writer, the job's record goes
first.

At the edge where a record write's B handshake completes with OKAY, CPL_PROD
of its ring increments by one and the coalescing count of section 8.6 is
updated in the same edge. A record write response for a ring that is
resetting or halted moves no index or count.

The memory holds the record from the write's data phase, which can be before
the B response. Software can therefore see a record by its phase and consume
it while CPL_PROD still lags, and CPL_CONS may briefly run ahead of CPL_PROD.

Interrupt Coalescing
--------------------

Each ring counts its unsignalled completions U (STATUS[31:16]). At the edge
of a record's OKAY B handshake, U increments. At every edge, U (with the
increment of that edge) is compared with ``max(COAL_CNT, 1)``. When it is at
or above that value, IRQ_CAUSE[r] is set and U and the ring's timer clear in
that edge instead. A COAL_CNT written at or below a nonzero U therefore fires
at the next edge, with no further completion.

The timer runs while U > 0, counting rising edges from the edge at which U
became nonzero. When COAL_TMO != 0 and the timer reaches COAL_TMO, IRQ_CAUSE[r]
is set and U and the timer clear, at the COAL_TMO-th edge after the B
handshake of the oldest unsignalled completion. A B handshake in the edge
where the timer fires is signalled by that interrupt, so U ends at 0. A change
of COAL_TMO takes effect at the next comparison, so a value at or below the
running timer fires at the next edge. COAL_TMO = 0 stops the timer from
firing.

IRQ_CAUSE[r] stays set until software writes 1 to it. A set and a clear in
the same edge leave it set. ``irq_o`` follows one edge later.

Enable and Disable
------------------

Clearing ENABLE stops new fetch grants to the ring. A running or held job of
the ring completes normally. Setting ENABLE again resumes fetching at CONS.

Abort
-----

Writing CTRL.ABORT = 1 starts an abort unless the ring is already aborting,
resetting or halted, in which case the write is ignored. The abort takes a
snapshot of PROD in the edge of the write and sets ABORTING. Then:

1. The ring's running job stops at its next instruction boundary. Its
   outstanding transactions receive their responses, and its record is
   written with ABORTED. A job that had already finished keeps its own
   status. A job that the first three checks of section 5.5 refuse ends
   either with its refusal and a count of 0 or, when the abort reaches it
   first, with ABORTED and the cycles it ran.
2. The ring's held descriptor, and a descriptor whose fetch is outstanding
   when it arrives, are discarded.
3. Once no job of the ring is running, held or being fetched, the flush
   writes an ABORTED record with cycle count 0 for every index from the
   oldest not completed up to the snapshot minus one, in ring order. A
   record is written only into a free completion entry (``index - CPL_CONS < 2^SIZE``), so the flush waits
   for software to consume records. CONS advances over each flushed index
   that was never fetched.
4. When the flush has reached the snapshot and every transaction of the ring
   has received its response, ENABLE and ABORTING clear, with CONS equal to
   the snapshot.

Other rings are fetched, run and completed while the flush waits, and job
records take the writer before flush records. A doorbell during the abort
moves PROD but is not flushed. Those descriptors run when software sets
ENABLE again. Every ABORTED record advances CPL_PROD and counts for
coalescing like any other record.

Ring Reset
----------

Writing CTRL.RESET = 1 starts a ring reset unless one is already running. It
sets RESETTING and clears ABORTING, which ends an abort in progress. In the
edge of the write, every key slot owned by the ring is zeroized (section 9),
and a keygen write of the ring in that edge is refused. A KEYGEN that the
reset stops therefore leaves no valid key, also when it wrote its key before
the edge. Then:

1. The ring's running job stops at its next instruction boundary, and its
   held descriptor is discarded. No record is written for either, nor for a
   finished job whose record still waits for the writer.
2. Every outstanding transaction of the ring (descriptor fetch, job loads and
   stores, record writes) receives its response. These late responses move
   no index or count and install no descriptor. A record write that the
   writer took in or before the edge of the RESET write is completed, with
   AWVALID up to two cycles after that edge or later behind job stores, so
   its record can land in the completion ring, but CPL_PROD does not count
   it.
3. When none is outstanding, PROD, CONS, CPL_PROD and CPL_CONS become 0,
   ENABLE, HALTED and the halt cause clear, U and the timer clear,
   IRQ_CAUSE[r] and IRQ_ERR[r] clear, and RESETTING clears.

The bases, SIZE, WEIGHT, COAL_CNT and COAL_TMO are kept. Because the phase
restarts at 1, software must clear the phase bytes of the completion ring
before it sets ENABLE again. Otherwise a record from before the reset looks
new.

Halt
----

A record write that gets SLVERR or DECERR halts its ring. In the edge of the
failed B handshake, HALTED is set, the halt cause takes the BRESP value,
IRQ_ERR[r] is set, and ABORTING clears.
CPL_PROD does not move for the failed record. The ring's running job stops
at its next instruction boundary and its held descriptor is discarded, with
no record for either, and responses of the ring's other outstanding
transactions move nothing. A halted ring is never eligible and writes no
record until a ring reset, which is the only way out of a halt.

Quiesce
-------

While CTRL.QUIESCE is set, no descriptor fetch is granted and no flush record
is written. A held job still starts, and running jobs complete with their
records. STATUS.QUIESCED is set once IDLE is set as well. Aborts and ring
resets keep running under QUIESCE, except that the flush waits. The flush
issues no record from the edge of the QUIESCE write that sets it, and a flush
record write issued before that edge completes. A waiting flush does not hold
IDLE or QUIESCED low. Clearing QUIESCE resumes normal operation, and the flush
goes on after the edge of that write.

Key Slots
=========

Slot States
-----------

Each of the 64 slots holds a 576-bit key and is in one of the states in the
table below. No register, AXI read, completion record or job of another ring
ever carries slot data.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Meaning
   * - empty
     - No key. Any ring may write the slot.
   * - loading
     - A secure-port load is in progress. The slot is invalid, cannot be read
       and refuses every other write. SLOT_OWNER shows the load's ring.
   * - valid
     - Holds a key owned by one ring. Only that ring's jobs may read it and
       only that ring may write it.
   * - scrubbing
     - Zeroized and being overwritten with zero. Invalid, not readable, and
       refuses host and keygen writes. Reaches empty when the overwrite is
       done.

Slot Metadata
-------------

Beside its 576 key bits, each slot holds metadata of three fields: a kind of
3 bits, a binding of 6 bits and a span field of 5 bits. The metadata is
written with the key by every writer (sections 9.4 to 9.6) and cleared to
zero with the key by every zeroization, scrub and reset. It is not readable
on any register, and SLOT_VALID, SLOT_SCRUB and SLOT_OWNER keep their
meaning. The metadata is checked when a job uses the slot, never when it is
written, so a write with a binding that no job accepts is taken, and a job
that reads the slot ends with KEY_ERROR. The kinds are listed in the table
below.

.. list-table::
   :header-rows: 1
   :widths: 14 8 78

   * - Kind
     - Code
     - Use
   * - EC
     - 0
     - An elliptic-curve scalar in key bits [575:0]. The binding is the curve
       entry, 0 to 15, with bits [5:4] zero.
   * - RSA_CRT
     - 1
     - Part of an RSA CRT key.
   * - RSA_PRIV
     - 2
     - Part of an RSA private key.
   * - FFDH
     - 3
     - Part of a finite-field Diffie-Hellman private key.
   * - CONT
     - 4
     - Continuation of a key held in several slots.

Kinds 1 to 4 are reserved for keys that occupy several slots. A slot of one
of these kinds is written, owned and cleared like any other, but no program
of this revision reads it, and the binding and span fields of such a slot
are stored as written and used by no job. The span field of an EC slot is
stored and ignored. Codes 5 to 7 name no kind. A KEY_CMD that names one is
refused with SLVERR, and a secure-port load that names one at its first beat
is refused (REFUSED). Nothing changes in either case.

An elliptic-curve job that reads its key from a slot (ECDH and SIGN, and
POINT_MUL and X25519 with KEY_IN_SLOT) needs the slot valid, owned by the
job's ring, of kind EC and bound to the descriptor's curve entry (binding
equal to the curve byte). A job that fails this ends with KEY_ERROR at check
5 of section 5.5, in the same cycle as a job whose slot is not valid, and
nothing is zeroized. MODEXP_PUB and MODEXP read no slot.

A CURVE_LOAD of entry E is refused while any valid slot, of any ring, has
kind EC and binding E (sections 6.2 and 6.3). Slots that are loading or
scrubbing, and slots of other kinds, never block a CURVE_LOAD.

Ownership Rule
--------------

A write to a slot is accepted only when the slot is empty, or valid and owned
by the writer's ring. A write refused for ownership or state changes nothing,
neither the key nor the owner nor the state. An accepted write leaves the slot
valid and owned by the writer's ring. A job may read a slot only when it is
valid and owned by the job's ring, and otherwise the job ends with KEY_ERROR
at once, without waiting.

Key Window
----------

The host writes a key through KEY_DATA0 to KEY_DATA17, where word i holds key
bits [32i+31:32i], and then writes KEY_CMD with the slot, the owner ring and
the metadata. The fields of KEY_CMD are listed in the table below, and its
other bits are ignored. A KEY_CMD with zero in the kind, binding and span
fields writes an EC key bound to curve entry 0.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Use
   * - [5:0]
     - slot
     - Slot to write.
   * - [11:8]
     - ring
     - Owner ring.
   * - [14:12]
     - kind
     - Kind of section 9.2. Codes 5 to 7 are refused.
   * - [21:16]
     - binding
     - Binding of section 9.2.
   * - [28:24]
     - span
     - Span field of section 9.2.

The commit writes all 576 bits and the metadata in one step. It is accepted,
with BRESP OKAY, when SCRUB_DONE is set, the kind is 0 to 4 and the ownership
rule allows it, and refused with SLVERR otherwise (before SCRUB_DONE, kind 5
to 7, slot owned by another ring, scrubbing or loading). The window is cleared
to zero after every KEY_CMD write, accepted or refused, so words not written
since the last commit are zero. The window reads as zero.

A KEY_DATA write and a KEY_CMD write never act in one edge, because the
register port completes one write at a time. It takes a write's AW and W
only after the previous write's response has been accepted, so AXI4-Lite
writes issued back to back are still taken one after the other. A KEY_DATA
write taken before KEY_CMD, even the one just before it, is part of the
commit. From the edge that takes KEY_CMD until its response has been
accepted, AWREADY and WREADY stay low, so the window cannot change during
the commit. A KEY_DATA write issued in that time is taken after the
response and goes into the cleared window, for the next commit.

A build configured with fewer rings or slots than the register map holds
(16 and 64) treats a ring or slot that it lacks as follows. A KEY_CMD that
names one is refused with SLVERR, and a ZEROIZE write of a missing slot is
ignored. A secure-port load whose first beat names one is refused (REFUSED),
and a job whose key slot byte names a missing slot ends with KEY_ERROR at
the third check of section 5.5. No slot number wraps onto a slot that the
build has. The missing ring blocks, slot bits and owner fields read as zero,
as the access rules give for offsets that name no register.

Secure Key Port
---------------

A secure-port load (section 2.6) is judged at its first beat by the ownership
rule, and a load that names a slot or ring the build lacks, or a kind of 5 to
7, is refused (sections 9.2 and 9.4). The metadata of the first beat is
written with the key. An accepted load makes the slot loading at its first
beat, which invalidates any key it held, and makes it valid with the load's
ring after its ninth beat. A load that does not complete zeroizes the slot, a
load longer than one slot at its ninth beat. A refused load changes nothing.

Keygen Write
------------

KEYGEN writes its key to slot ``key_slot`` in one step after the release
check of Q and before Q is stored, with kind EC, the job's curve entry as
binding and a span field of 0. The ownership rule applies with the job's
ring as the writer, and a refused write ends the job with KEY_ERROR with
nothing stored.

Zeroization
-----------

A slot is zeroized by the following events.

* A write of its number to ZEROIZE.
* A ring reset, for every slot the ring owns, valid or loading, in the edge
  of the RESET write.
* A FAULT in a job that read the slot, and a FAULT in a KEYGEN whose
  ``key_slot`` names it, whether or not the key had been written, when the
  ownership rule would let the job's ring write the slot.
* An accepted secure-port load that does not complete.

A FAULT therefore zeroizes a slot only when it is empty, or valid and owned
by the job's ring. A slot that is loading, scrubbing, or valid and owned by
another ring keeps its state, key and owner, so a KEYGEN that names another
ring's slot cannot zeroize it. The FAULT status is given in every case.

A zeroized slot becomes invalid and scrubbing at the edge of the event, and
empty once its overwrite is done. Zeroizing an empty slot makes it scrubbing
as well. A secure-port load to a scrubbing slot waits for the scrub to end,
and a key-window commit or keygen write to it is refused.

A running job whose slot is zeroized (the slot in ``key_slot`` of an opcode
that uses one, including the destination of KEYGEN) ends at its next
instruction boundary with KEY_ZEROIZED, and writes no result after the
zeroization. This holds whether or not the job has already read the key.
A result store that the job has already started sends all of its bursts,
but every W beat of the job first presented after the edge of the
zeroization carries WSTRB = 0 and zero data. A beat that is already
presented in that edge is held unchanged, as AXI requires, so at most one
beat of 16 bytes can still land.

Concurrent Requests
===================

Requests that can meet on one register, slot, entry or ring, and the outcome
of each, are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Requests
     - Outcome
   * - Two register writes
     - Cannot meet. The single register port takes them one after the
       other, and they act in that order.
   * - Register read and write taken in one edge
     - The read returns the value from before the write.
   * - Doorbell and abort of one ring
     - Ordered by the register port. A doorbell before the abort write is
       inside the snapshot and flushed. A doorbell after it moves PROD only.
   * - Doorbell and ring reset of one ring
     - A doorbell before the RESET write is lost when the indices clear. A
       doorbell during the reset is ignored.
   * - Abort and ring reset of one ring
     - A reset during an abort ends the abort. An abort during a reset is
       ignored. A CTRL write with both bits starts the reset only.
   * - Abort or ring reset and a late AXI response of the ring
     - The response drains the transaction and moves no index or count.
   * - Abort and a completion write error of the ring
     - The ring halts and the abort ends. Only a ring reset recovers it.
   * - CPL_CONS write and abort flush
     - Each consumed record frees an entry that the flush can use next.
   * - Prefetch and running job traffic
     - Job loads and stores go first. A prefetch waits for the quiet window.
   * - Job record and abort flush record
     - The job record is written first.
   * - Key-window commit and secure-port load of one slot
     - The order is free. Each is judged by the ownership rule against the
       state the other left. A commit during a load is refused (loading).
   * - Secure-port load and keygen write of one slot
     - The order is free. A keygen write during a load is refused
       (KEY_ERROR). A load after a keygen write is accepted only for the
       keygen ring.
   * - Key-window commit and keygen write of one slot
     - The order is free, with the same rule.
   * - Zeroize and any write of one slot
     - A zeroize during a secure-port load aborts it (ABORTED). A commit or
       keygen write after a zeroize is refused until the scrub ends. A
       secure-port load after it waits for the scrub.
   * - Zeroize or ring reset and the first beat of a secure-port load, in
       one edge
     - The beat is judged first, against the slot as it was before the
       edge. An accepted load has its slot zeroized in that edge and is
       answered ABORTED after its ending beat (section 2.6). A refused load
       stays REFUSED.
   * - Zeroize and a job using the slot
     - The job ends with KEY_ZEROIZED at its next instruction boundary.
   * - Job key read and a write to another slot
     - The job read goes first, so the job's cycle count does not move.
   * - Job key read and a load of its own slot
     - A read of a loading slot gives KEY_ERROR at once. A read before the
       first beat gets the old key.
   * - CURVE_LOAD and a job naming its entry
     - The order is free. The job runs on the old or the new entry whole.
   * - Ring reset and a secure-port load for that ring
     - The load is aborted (ABORTED) and the slot zeroized.
   * - CURVE_LOAD of entry E and a commit or secure-port load binding a
       slot to E
     - A load admitted before the slot became valid ends with CURVE_ERROR
       at its commit and leaves the entry invalid. The key is written. A
       CURVE_LOAD admitted after the slot is valid is refused at check 2
       with a count of 0, and the entry is unchanged. A slot that becomes
       valid in the cycle before the commit can fall on either side of it.
   * - CURVE_LOAD of entry E and a zeroize of the last slot bound to E
     - The order is free. A load admitted after the slot became invalid
       runs, and one admitted before it is refused.
   * - QUIESCE and a ring eligible for fetch
     - No fetch is granted after the QUIESCE write takes effect (section
       8.4).

Cycle Counts
============

Job Count
---------

The cycles field of a completion record counts from the cycle in which the
sequencer accepts the job to the cycle in which it reports the job done,
which is after every result store of the job has received its response. It
does not include the descriptor fetch or the record write. It is zero for a
descriptor that never started.

Targets
-------

The targets below are measured at the ports by the testbench, from the B
response of the doorbell (PROD) write to the B response of the job's
completion record write, on an idle engine, with memory read and write
latency of 10 cycles and no backpressure on any channel.

.. list-table::
   :header-rows: 1
   :widths: 50 25

   * - Job
     - Limit (cycles)
   * - sect163k1 POINT_MUL
     - 4,000
   * - sect571r1 POINT_MUL
     - 60,000
   * - P-256 SIGN
     - 70,000
   * - P-256 VERIFY
     - 90,000
   * - P-521 SIGN
     - 550,000

For every curve and every secret-scalar operation (KEYGEN, ECDH, SIGN,
POINT_MUL and X25519), the count from job start to completion is the same for
200 random scalars and keys, whatever other rings and the key window do
meanwhile. The count of such a job depends only on the curve, the program, the
memory latency and the placement of its operands (their addresses modulo 16
and the operands that cross a 4 KiB boundary). A SIGN that draws a second
nonce (r = 0 or s = 0) or repeats a draw with no accepted candidate is longer
by a fixed amount per repetition, which is a public event.

Long-Integer Programs
=====================

The long-integer path computes modular exponentiation for odd moduli of 256
to 4,096 bits on the prime multiplier. Its first stage consists of the
programs MODEXP_PUB and MODEXP, and a build that contains it reads VERSION
0x00010100. A later stage adds RSA and finite-field Diffie-Hellman programs
on keys held in the key store, and only the parts of it that the first stage
must leave room for are given here (section 12.10).

Sections 1 to 11 apply unchanged to the elliptic-curve opcodes. They apply to
the long-integer opcodes as well, except where this section replaces them.

Opcodes and Descriptor
----------------------

The opcodes of the long-integer path are listed in the table below. Lm and Le
are the byte lengths of section 12.2. The reserved opcodes 0x0B to 0x0E
complete with BAD_OPCODE and a cycle count of 0 until the later stage is
built, as do 0x00 and every opcode above 0x0E.

.. list-table::
   :header-rows: 1
   :widths: 16 8 10 36 30

   * - Opcode
     - Code
     - Stage
     - Inputs
     - Outputs
   * - MODEXP_PUB
     - 0x09
     - first
     - in0: b (Lm bytes), in1: m (Lm bytes), in2: e (Le bytes)
     - b^e mod m at out0 (Lm bytes).
   * - MODEXP
     - 0x0A
     - first
     - in0: b (Lm bytes), in1: m (Lm bytes), in2: e (Le bytes)
     - b^e mod m at out0 (Lm bytes), see section 12.5 for PRIME.
   * - RSA_PRIV
     - 0x0B
     - later
     - Reserved.
     -
   * - RSA_CRT
     - 0x0C
     - later
     - Reserved.
     -
   * - FFDH_KEYGEN
     - 0x0D
     - later
     - Reserved.
     -
   * - FFDH
     - 0x0E
     - later
     - Reserved.
     -

A long-integer job reads the descriptor fields in the table below. The fields
not listed (opcode and tag) are used as section 5.1 gives.

.. list-table::
   :header-rows: 1
   :widths: 12 16 72

   * - Bytes
     - Field
     - Use
   * - 1
     - curve
     - Ignored. No curve entry is read.
   * - 2
     - flags
     - [1] IN_BIG, [2] OUT_BIG, [4] PRIME. Bits [0], [3] and [7:5] are
       ignored.
   * - 3
     - key_slot
     - Ignored. No key slot is read.
   * - 4 to 5
     - mod_bits
     - Modulus length in bits, 16 bits, little-endian.
   * - 6 to 7
     - exp_bits
     - Exponent length in bits, 16 bits, little-endian.
   * - 8 to 15
     - in0
     - Address of the base b.
   * - 16 to 23
     - in1
     - Address of the modulus m.
   * - 24 to 31
     - in2
     - Address of the exponent e.
   * - 32 to 39
     - in3
     - Ignored.
   * - 40 to 47
     - out0
     - Address of the result.
   * - 48 to 55
     - out1
     - Ignored.

PRIME states that m is prime, and MODEXP then blinds its exponent (section
12.5). MODEXP_PUB ignores PRIME. The engine does not test m for primality.
Flag bit 5 is reserved as FULL_CHECK for FFDH in the later stage. The
elliptic-curve opcodes keep ignoring flag bits [7:4] and bytes 4 to 7.

Neither first-stage program reads a key slot, whatever KEY_IN_SLOT and
``key_slot`` hold. The exponent of MODEXP always comes from memory at in2.

The software register header names the first-stage opcodes, the PRIME flag,
the two length fields and the two new status codes.

Operands
--------

The byte lengths of the operands are Lm = ceil(mod_bits / 8) and
Le = ceil(exp_bits / 8), so Lm is 32 to 512 bytes and Le is 1 to 512 bytes.
The base, the modulus and the result take Lm bytes each, and the exponent Le
bytes. Every operand can start at any byte address. IN_BIG and OUT_BIG give
the byte order of the inputs and of the result as section 5.3 gives for
field elements, so a big-endian operand has its most significant byte at its
lowest address. The result is written as an Lm-byte integer, with zero bytes
above its top bit.

The results of the programs are listed in the table below, with r the
blinding word of section 12.6. 0^0 is 1 in every program, so e = 0 gives 1
for any base.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Program
     - Result at out0
   * - MODEXP_PUB
     - b^e mod m.
   * - MODEXP, PRIME clear
     - b^e mod m.
   * - MODEXP, PRIME set
     - b^(e + r*(m - 1)) mod m, which equals b^e mod m when m is prime. For a
       composite m the result is still this value, and the reference model
       predicts it from r.

Each operand moves in one INCR burst of 16-byte beats that covers its bytes
from the 16-byte aligned address below them, split in two where it would
cross a 4 KiB boundary. A long burst therefore has 1 to 33 beats. The two
bursts of a split operand are issued in address order, the part below the
boundary first, for loads and stores and in either byte order. Operand loads
use ID 1 and are issued in the order in0, in1, in2. The result store uses
ID 2, with WSTRB set for the result bytes only. The limits of section 2.4 on
outstanding reads and writes apply.

Long-Integer Status Codes
-------------------------

The long-integer path adds the two status codes in the table below. The
codes 0x11 to 0xFF stay unused.

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - Code
     - Name
     - Given when
   * - 0x0F
     - OPERAND_INVALID
     - An input of a long-integer job failed a check of section 12.4. Nothing
       is written.
   * - 0x10
     - LENGTH_ERROR
     - mod_bits or exp_bits is outside the limits of section 12.4. Nothing
       ran.

Apart from these two, a first-stage job can end only with OK, DESC_ERROR,
BUS_ERROR, BAD_OPCODE, ENTROPY_ERROR or ABORTED. FAULT is given for a refused
store of a tagged word (section 12.10), which no first-stage job can produce.

Order of Long-Integer Checks
----------------------------

A long-integer job checks its descriptor and inputs in the fixed order below,
and the first failed check gives the status. It replaces the order of
section 5.5 for these opcodes.

1. Opcode (BAD_OPCODE).
2. Lengths, with 256 <= mod_bits <= 4,096 and 1 <= exp_bits <= mod_bits
   (LENGTH_ERROR).
3. Operand loads in the order in0, in1, in2 (BUS_ERROR).
4. Modulus, which must be odd with 2^(mod_bits - 1) <= m < 2^mod_bits
   (OPERAND_INVALID).
5. Base, with b < m, and b >= 1 for MODEXP with PRIME set
   (OPERAND_INVALID).
6. Exponent, with e < 2^exp_bits (OPERAND_INVALID). The top bit of e need
   not be set.
7. The computation and the result store (ENTROPY_ERROR, BUS_ERROR).

Checks 1 and 2 read only the descriptor. A job that fails one of them
executes nothing and its record has a cycle count of 0, as for the first
three checks of section 5.5. A job that fails one of checks 4 to 6 makes no
draw, forms no product and stores nothing, and its count follows the rule of
section 12.9. ABORTED, BUS_ERROR and ENTROPY_ERROR can end a job at any
instruction boundary, in the order that section 5.5 gives for pending stops.

Exponentiation
--------------

Both programs work in Montgomery form with R = 2^(64s), where
s = ceil(mod_bits / 64) is the word count of the modulus (4 to 64). The
engine computes its own -m^-1 mod 2^64 and R^2 mod m for every job.

MODEXP_PUB uses the left-to-right binary method and branches on the exponent
bits, which must therefore be public, as an RSA public exponent is. It scans
e from bit exp_bits - 1 down. A zero bit above the highest set bit costs a
branch and no product. The highest set bit loads the accumulator with b, and
each lower bit squares the accumulator and, when the bit is set, multiplies
it by b.

MODEXP uses fixed 4-bit windows and never branches on the exponent. It
exponentiates by E = e of exp_bits bits when PRIME is clear, and by
E = e + r*(m - 1) of mod_bits + 64 bits when PRIME is set. An E of k bits
is split into W = ceil(k / 4) windows from the most significant end, with
zero bits above bit k - 1. A table of b^0 to b^15 is formed first. The top window
copies the entry it selects into the accumulator, and each of the W - 1
windows below it takes four squarings and one product with the entry it
selects, window value 0 included. The entry is chosen inside the long-integer
unit, so no exponent bit reaches the sequencer, and the instruction sequence
depends only on mod_bits, exp_bits and PRIME.

The window count for common lengths is listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - mod_bits, exp_bits
     - PRIME
     - Exponent bits
     - Windows W
   * - 2,048, 2,048
     - clear
     - 2,048
     - 512
   * - 2,048, any
     - set
     - 2,112
     - 528
   * - 4,096, 4,096
     - clear
     - 4,096
     - 1,024
   * - 4,096, any
     - set
     - 4,160
     - 1,040

Neither program checks its result before it is stored. MODEXP computes with
an exponent that the host holds, and software that must detect a fault in it
checks the result itself.

Blinding and Draw Order
-----------------------

MODEXP with PRIME set makes one draw, a blinding word. It takes one whole
entropy word r in the order the port delivers it, with bit i of the word
being bit i of r, and r can be zero. The draw follows the checks of section
12.4 and comes before the first product. MODEXP with PRIME clear and
MODEXP_PUB make no draw. The draw rows of the first stage are listed in the
table below, which extends the table of section 7.2.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Program
     - Draws, in order
   * - MODEXP, PRIME set
     - One blinding word.
   * - MODEXP, PRIME clear
     - None.
   * - MODEXP_PUB
     - None.

ENT_TIMEOUT, the timer and the stop rules of section 7.2 apply to the draw as
to any other.

Operand Memory
--------------

The long-integer unit holds its operands in an internal memory (bnmem) of 512
words of 256 bits, in 64 regions of 8 words. Region k holds words 8k to
8k + 7. Regions 0 to 31 lie in bank 0 and regions 32 to 63 in bank 1. An
operand is a little-endian sequence of words that starts at the first word of
its area, so word j holds bits [256j+255:256j]. An area of two regions holds
any value up to 4,096 bits. bnmem is not visible at the ports, and its map
is given for the unit tests.

Both programs use the map in the table below.

.. list-table::
   :header-rows: 1
   :widths: 12 14 37 37

   * - Regions
     - Area
     - MODEXP_PUB
     - MODEXP
   * - 0 to 1
     - M
     - m as loaded
     - m as loaded
   * - 2 to 3
     - B
     - b as loaded
     - b as loaded
   * - 4 to 5
     - E
     - e as loaded, read by the exponent cursor
     - e as loaded, read by the exponent cursor when PRIME is clear
   * - 6 to 8
     - EB
     - Not used
     - r*(m - 1), then E = e + r*(m - 1), when PRIME is set
   * - 9 to 11
     -
     - Not used
     - Not used
   * - 12 to 13
     - RR
     - R^2 mod m
     - R^2 mod m
   * - 14 to 15
     - X
     - Accumulator, then the result
     - Accumulator, then the result
   * - 16 to 17
     - ONE
     - The integer 1
     - The integer 1
   * - 18
     - RW
     - Not used
     - r in word 0, when PRIME is set
   * - 19 to 23
     -
     - Not used
     - Not used
   * - 24 to 26
     -
     - Not used
     - r times the low 2,048 bits of m - 1, when PRIME is set and mod_bits
       is above 2,048
   * - 27 to 31
     -
     - Not used
     - Not used
   * - 32 + 2w to 33 + 2w
     - T[w]
     - T[0] = R mod m and T[1] = b*R mod m, w = 0 and 1 only
     - T[w] = b^w * R mod m for w = 0 to 15
   * - 60 to 62
     - TMP
     - Not used
     - m - 1, then e with a zero word above it, when PRIME is set, before
       T[14] and T[15] are formed

Errors, Aborts and Resets
-------------------------

Long instructions are instruction boundaries like any other. When a stop
arrives, the sequencer issues no further instruction, the long instruction in
progress runs to its end, and long instructions queued behind it are dropped.
The longest is a product at s = 64. The job's drain and scrub then run, and
the record write of a stopped job that writes a record is presented on AW
(AWVALID high with ID 3) at most 2,500 cycles plus the delay of the record
writer after the edge of the stop. That delay is at most 64 cycles. The time
in which the job's outstanding AXI transactions wait for their responses is
not counted.

Every long-integer job ends with a scrub, whatever its status. The scrub
writes zero to all 512 words of bnmem, to the multiplier's modulus buffer and
to its accumulators, and clears every secret tag. It takes 256 cycles, ends
before the job's record is written, and is part of the job's cycle count,
except for a job refused at check 2, whose record keeps the count of 0 of
section 12.4. A
job stopped by a ring reset or a halt writes no record, and its scrub ends
before the next job starts. No value of one job is therefore readable by
another.

The outcome of each error and control event during a long-integer job is
listed in the table below. Sections 8 and 9 give everything else.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Outcome
   * - Ring abort
     - The job stops as above, its outstanding transactions respond, the
       scrub runs and the record is written with ABORTED.
   * - Ring reset or halt of the job's ring
     - The job stops as above, its outstanding transactions respond and the
       scrub runs. No record is written.
   * - Zeroization of any slot
     - No effect on a first-stage job, which reads no slot.
   * - Operand load SLVERR or DECERR
     - The job stops, its outstanding transactions respond, the scrub runs
       and the record is written with BUS_ERROR. No product is formed.
   * - Result store SLVERR or DECERR
     - As for a load. Result bytes already stored stay in memory.
   * - Entropy timeout
     - The record is written with ENTROPY_ERROR after the scrub.
   * - ``rst_ni``
     - Every bnmem word reads as zero, with its tag clear, from the first
       cycle after reset. SCRUB_DONE keeps the limit of section 3.

Cycle Counts of Long Jobs
-------------------------

The cycle count of a long-integer job is defined as in section 11.1. It
includes the operand loads, the checks, the per-job constants, the
exponentiation, the result store and the scrub. The requirements set no cycle
target for the long-integer programs, and the planned figures are given in
Lanzhou-PKA Architecture, section Long-Integer Budgets.

In this section the placement of a job means the addresses of its operands
modulo 16, the operands that cross a 4 KiB boundary, and the byte order set
by IN_BIG and OUT_BIG. All three enter the count, because a crossing splits a
burst and the byte order decides where the first and last beats of an operand
fall in bnmem (up to two cycles for each operand).

The count of a MODEXP job depends only on mod_bits, exp_bits, PRIME, the
memory latency and the placement, with entropy words offered without wait.
It is the same for every base, modulus, exponent and blinding word of those
lengths that pass the checks. The equal-count rule of section 11.2 applies
to MODEXP for every length pair and PRIME setting, with 200 random bases,
moduli and exponents in place of scalars and keys.

The count of a MODEXP_PUB job depends on mod_bits, exp_bits, the bit length
of e and the number of its set bits, besides the memory latency and the
placement. It does not depend on the values of b and m.

A job that fails one of checks 4 to 6 of section 12.4 ends after a count
that depends only on the program, PRIME, mod_bits, exp_bits, the check that
failed, the memory latency and the placement.

The quiet window of section 2.4 runs from the job's first product, which
follows its last operand load, to the result store.

Later Stage
-----------

The later stage adds RSA_PRIV, RSA_CRT, FFDH_KEYGEN and FFDH on keys held in
the key store. It will take its lengths from the key or from a named group,
never from bytes 4 to 7 of the descriptor. The first stage leaves room for it
as follows.

* Opcodes 0x0B to 0x0E and flag bit 5 (FULL_CHECK) are reserved.
* A key in the key store is a typed object, bound to its own parameters.
  The slot metadata of section 9.2 is in place, and an elliptic-curve scalar
  is bound to its curve entry. An RSA key will carry its own modulus (or
  primes) and public exponent, and an FFDH key will name a group from a
  constant table, in the slots of kinds 1 to 4, which no program of this
  revision reads. A key object is never exponentiated under a modulus taken
  from the descriptor, and no first-stage program reads a slot.
* Every bnmem word and each long context of the modulus buffer carries a
  secret tag. Key data read from a slot sets it, and a result is tagged when
  a source, its modulus context or the exponent window that chose its operand
  is tagged. Only the release step of a later-stage program clears a tag,
  after its release check has passed. A store of a tagged word is refused and
  ends the job with FAULT. No first-stage input is tagged, so no first-stage
  job ends with FAULT.
