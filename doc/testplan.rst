============================
Lanzhou-PKA Top-Level Tests
============================

.. sectnum::

Method
======

Top-level tests drive ``lzp_top`` through bus-functional models of the
AXI4-Lite host, an AXI4 memory with programmable latency, backpressure and
error injection, the entropy source and the secure key port. Expected values
come from the transaction-level reference model, written from the interface
specification, and from OpenSSL's libcrypto for points, shared secrets and
signatures. Random tests run on fixed seeds. Every test also runs from random
initial state with assertions on.

Design Review Cases
===================

The cases found when the plan was reviewed are covered by the tests in the
table below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Test
   * - sect163k1 ladder step over budget
     - ``cycles_sect163k1_point_mul``, ``cycles_sect163k1_ecdh``, and the
       ladder step-period check in ``cycles_sect163k1_point_mul``
   * - Forwarding only in the write cycle
     - Register-file unit test, and ``dp_back_to_back_dependent``
   * - Key slot refilled before its zeroize overwrite lands
     - ``key_commit_first_cycles_after_reset``,
       ``key_zeroize_then_secure_load``
   * - Ring reset does not fence in-flight AXI
     - ``ring_reset_cpl_response_pending``, ``ring_reset_prefetch_in_flight``
   * - Abort flush with a full completion ring
     - ``ring_abort_full_cpl_ring``
   * - Trinomials with a high middle term
     - Binary multiplier unit test, and ``curve_x233_k159_point_mul``
   * - Group order not prime to 6 (secp128r2)
     - ``curve_secp128r2_all_ops``
   * - Group order longer than 576 bits
     - ``curve_load_order_577_bits``
   * - Plain and cofactor ECDH
     - ``ecdh_modes_sect163k1``, ``ecdh_modes_sect283k1``
   * - Cycle counts moved by other traffic
     - ``const_time_200_scalars`` with traffic on other rings and slots
   * - POINT_MUL without input checks
     - ``point_mul_order4_sect283k1``

Ring Model Cases
================

The ring model was run with each protocol rule removed in turn. Every run
that found a counterexample gave the test in the table below, which drives
the same sequence at the ports.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Rule removed
     - Counterexample
     - Test
   * - Flush waits until no job of the ring is in the block
     - Abort while the ring's job has a store outstanding. The flush writes
       the job's index before the store response.
     - ``ring_abort_store_pending``
   * - Job record after every store response
     - Abort stops a job with a store outstanding, and its ABORTED record is
       written before the store's B response.
     - ``ring_abort_record_after_store``
   * - Flush writes only into free completion entries
     - Abort with four descriptors posted, a doorbell during the flush, and a
       second abort after the first. The flush overwrites an unconsumed
       record.
     - ``ring_abort_full_cpl_ring``
   * - Fetch reserves a completion entry
     - After an abort and re-enable, with every completion entry
       unconsumed, a descriptor is still fetched, so its record would
       overwrite an unconsumed one.
     - ``ring_fetch_waits_for_cpl_entry``
   * - Ring reset waits for outstanding transactions
     - A reset ends with a completion write in flight.
     - ``ring_reset_cpl_response_pending``
   * - Same, with the end check removed
     - The late B response advances CPL_PROD of the ring after its reset.
     - ``ring_reset_late_cpl_response``
   * - Software clears the completion ring after a reset
     - A record written before the reset has phase 1 at entry 0 and is taken
       as new.
     - ``ring_reset_stale_phase``

Removing the rule that late responses of a resetting ring move nothing gave
no counterexample, because the drain clears the indices at the end of the
reset anyway. ``ring_reset_cpl_prod_frozen`` still checks that CPL_PROD and
the count hold during RESETTING.

Directed Tests
==============

Registers and Reset
-------------------

The register and reset tests are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Checks
   * - ``reg_reset_values``
     - Every register's reset value, unknown offsets read zero, write-only
       registers read zero.
   * - ``reg_first_cycle``
     - A read and a write presented in the first cycle after ``rst_ni``
       rises are taken in that cycle.
   * - ``reg_access_rules``
     - Ignored writes to bases and SIZE while enabled, SIZE out of range,
       PROD and CPL_CONS during a reset, W1C, read-write in one edge.
   * - ``reset_mid_traffic``
     - ``rst_ni`` during jobs on several rings, with AXI traffic, a
       secure-port load and entropy draws in progress. No port is ready in
       reset, SCRUB_DONE rises within 256 cycles, every slot and entry is
       invalid afterwards.
   * - ``key_commit_first_cycles_after_reset``
     - KEY_CMD before SCRUB_DONE gets SLVERR and changes nothing.

Rings
-----

The ring tests are listed in the table below, besides the model cases above.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Checks
   * - ``ring_basic_wrap``
     - Several passes around rings of 2 and 16 entries, index and phase of
       every record, CPL_PROD after each B response.
   * - ``ring_wrr_weights``
     - Grant order for weights 0, 1 and 15 with three rings always eligible,
       and a ring that drops out and returns.
   * - ``ring_cpl_full``
     - A ring stalls with every completion entry unconsumed and resumes when
       CPL_CONS moves, while another ring keeps running.
   * - ``ring_coalesce_count``
     - IRQ_CAUSE and ``irq_o`` edges for COAL_CNT 0, 1 and 3.
   * - ``ring_coalesce_timeout``
     - The cause sets at the COAL_TMO-th edge after the oldest completion's
       B handshake, and a COAL_TMO change while the timer runs.
   * - ``ring_disable_enable``
     - Clearing ENABLE lets held and running jobs complete and stops fetches.
   * - ``ring_abort_idle``, ``ring_abort_running``, ``ring_abort_held``
     - Abort with no job, a running job, and a running plus a held job of
       the ring, with doorbells during the flush and another ring busy.
   * - ``ring_reset_during_abort``
     - Reset ends the abort, no further record, indices clear.
   * - ``ring_halt_cpl_error``
     - SLVERR and DECERR on a record write, HALTED, halt cause, IRQ_ERR,
       later responses move nothing, reset recovers the ring.
   * - ``ring_desc_error``
     - DESC_ERROR record in ring order between good jobs.
   * - ``ring_bus_error_load``, ``ring_bus_error_store``
     - BUS_ERROR after every outstanding job transaction responded.
   * - ``quiesce``
     - No fetch and no flush record under QUIESCE, QUIESCED once idle.
   * - ``ring_reset_prefetch_in_flight``
     - Reset while a descriptor read is outstanding. The descriptor is not
       installed.
   * - ``ring_reset_mid_traffic``
     - Ring reset of one ring while every other ring runs jobs. A doorbell
       and an ENABLE write in the first cycle after RESETTING clears are
       taken, and the other rings' records are unaffected.

Keys
----

The key-slot tests are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Checks
   * - ``key_window_rules``
     - Commit to empty, own, foreign, scrubbing and loading slots, window
       cleared after each commit, refused commits change nothing.
   * - ``key_secure_port``
     - OK, REFUSED, early ``last``, ninth beat without ``last``, wait on a
       scrubbing slot, response pulse and ready timing.
   * - ``key_zeroize_then_secure_load``
     - ZEROIZE followed at once by a secure-port load of the slot, then a
       job using it.
   * - ``key_zeroize_during_job``
     - KEY_ZEROIZED for ECDH, SIGN and KEYGEN, no result written.
   * - ``key_read_loading_slot``
     - A job reading a slot mid-load ends with KEY_ERROR at once.
   * - ``key_ring_reset_zeroizes``
     - Every slot owned by the reset ring is zeroized, including one being
       loaded (ABORTED).
   * - ``key_isolation``
     - Slot data never appears on AXI read data, in a record or in another
       ring's results, for every opcode.

Programs
--------

The program tests are listed in the table below. Each checks results against
OpenSSL and the reference model, and every signature is verified by OpenSSL.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Checks
   * - ``curve_load_checks``
     - Every CURVE_ERROR check, permission, and that a failed or refused load
       leaves the old entry valid.
   * - ``curve_load_vs_job``
     - CURVE_LOAD on one ring and jobs naming the entry on another. Each job
       matches the old or the new entry.
   * - ``scalar_corners``
     - Scalars 0, 1, n-1 and n for POINT_MUL and ECDH, slot keys 0 and n.
   * - ``binary_x_zero``
     - Input point with x = 0 on a binary curve.
   * - ``invalid_points``
     - Off-curve, out-of-range and small-order points for VALIDATE, ECDH,
       POINT_MUL and VERIFY.
   * - ``sign_s_zero_retry``
     - A key chosen so that s = 0 with the first nonce. A second nonce is
       drawn in the stated order.
   * - ``entropy_stream``
     - Nonces and keys predicted from the same entropy stream, draws with no
       accepted candidate, ENTROPY_ERROR on a starved port.
   * - ``x25519_rfc7748``
     - RFC 7748 vectors, all-zero result, twist points.
   * - ``byte_order_alignment``
     - Every operand at every byte offset in 0 to 15, both byte orders.

Cycle Targets
-------------

``cycles_sect163k1_point_mul``, ``cycles_sect571r1_point_mul``,
``cycles_p256_sign``, ``cycles_p256_verify`` and ``cycles_p521_sign`` measure
the targets of the interface specification and fail above the limit.
``const_time_200_scalars`` runs 200 random scalars or keys per curve and
secret-scalar opcode and fails on any difference in the count.

Cover Points
============

Coverage collects the points below.

* Every opcode with every status it can give, and every status code.
* Ring sizes 2 and 4096, a pass around the ring, both phase values.
* WRR grants of one ring 1 to 16 times in a row, and a grant that wraps from
  ring 15 to ring 0.
* Completion ring full with one and with several rings eligible.
* Abort with 0, 1 and 2 jobs of the ring in the block, with a fetch
  outstanding, and with the flush waiting for a free entry.
* Doorbell during an abort and during a reset. Reset during an abort.
* A late response on each AXI ID during an abort and during a reset.
* SLVERR and DECERR on each AXI ID.
* Entropy draw repeated for no accepted candidate. SIGN repeated for r = 0
  or s = 0.
* Secure-port load waiting on a scrubbing slot. Every secure-port status.
* Key-window commit refused for each reason.
* CURVE_LOAD refused, failed and committed while a job names the entry.
