.. ============================================================================
.. testplan.rst : top-level test cases and cover points
.. ============================================================================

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
signatures. Every case runs on a fixed seed of its own, and the testbench
refuses to list or run its cases when two of them share a seed. Every test
also runs from random initial state with assertions on.

The cases named below are those of ``dv/top/tb/tests_*.cpp``, listed by
``lzp_top_tb +list=all``. A row that no case implements says so. Cases that
fail for a known reason are listed in ``dv/top/known_issues.txt``.

Design Review Cases
===================

The cases of Design Review Findings are covered by the tests in the table
below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Test
   * - sect163k1 ladder step over budget
     - ``cycles_pmul_sect163k1``. No case measures the ECDH count or the
       ladder step period at the ports.
   * - Forwarding only in the write cycle
     - Register-file unit test, and ``dp_back_to_back_dependent``
   * - Key slot refilled before its zeroize overwrite lands
     - ``key_commit_before_scrub``, and the zeroize followed at once by a
       secure-port load in ``key_secure_port``
   * - Ring reset does not fence in-flight AXI
     - ``ring_reset_in_flight``
   * - Abort flush with a full completion ring
     - ``ring_abort``, ``ring_abort_full_cpl_ring``
   * - Trinomials with a high middle term
     - Binary multiplier unit test, ``curve_load_trinomial`` (the curve load
       of sect233k1) and ``curve_x233_k159_point_mul``
   * - Group order not prime to 6 (secp128r2)
     - ``curve_secp128r2_all_ops``
   * - Group order longer than 576 bits
     - ``curve_load_order_577_bits``
   * - Plain and cofactor ECDH
     - ``ecdh_sect163k1_plain``, ``ecdh_sect163k1_cofactor``,
       ``ecdh_sect283k1_plain``, ``ecdh_sect283k1_cofactor``
   * - Cycle counts moved by other traffic
     - ``cycles_constant_short``, and ``cycles_constant_200`` in
       ``make test-top-long``
   * - POINT_MUL without input checks
     - ``pmul_invalid_points``
   * - Exponent taken from a key slot
     - ``modexp_ignored_fields``, and the cases of section Key Objects for an
       EC key on another curve entry, a slot of another kind and CURVE_LOAD
       over a bound entry. No case runs the N^2 job on an RSA or FFDH key,
       which no program of this revision reads.
   * - Long-integer budgets
     - No case checks a long count against the budgets.
       ``modexp_pub_<bits>`` and ``modexp_<bits>`` print the counts.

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
     - ``ring_abort_store_pending``
   * - Flush writes only into free completion entries
     - Abort with four descriptors posted, a doorbell during the flush, and a
       second abort after the first. The flush overwrites an unconsumed
       record.
     - ``ring_abort_full_cpl_ring``, ``ring_abort``
   * - Fetch reserves a completion entry
     - After an abort and re-enable, with every completion entry
       unconsumed, a descriptor is still fetched, so its record would
       overwrite an unconsumed one.
     - ``ring_abort_full_cpl_ring``
   * - Ring reset waits for outstanding transactions
     - A reset ends with a completion write in flight.
     - ``ring_reset_in_flight``
   * - Same, with the end check removed
     - The late B response advances CPL_PROD of the ring after its reset.
     - ``ring_reset_in_flight``
   * - Software clears the completion ring after a reset
     - A record written before the reset has phase 1 at entry 0 and is taken
       as new.
     - ``ring_reset_stale_phase``

Removing the rule that late responses of a resetting ring move nothing gave
no counterexample, because the drain clears the indices at the end of the
reset anyway. ``ring_reset_during_abort`` still checks that CPL_PROD holds
during RESETTING.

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
     - Every register's reset value, unknown offsets read zero, read-only
       registers ignore writes, ignored writes to bases and SIZE while
       enabled, SIZE out of range.
   * - ``reg_first_cycle_access``
     - A read and a write presented in the first cycle after ``rst_ni``
       rises are taken in that cycle.
   * - ``reg_read_write_same_edge``
     - A read and a write of one register in one edge, address bits [1:0]
       and strobes ignored.
   * - ``reset_ports_quiet``
     - No port accepts a transfer during reset.
   * - ``reset_mid_traffic``
     - ``rst_ni`` during a point multiplication, a secure-port load and a
       held register response. SCRUB_DONE rises within 256 cycles and every
       register is at its reset value afterwards.
   * - ``reset_during_ladder``, ``reset_during_write_burst``,
       ``reset_during_fetch``, ``reset_during_secure_load``
     - ``rst_ni`` in a running ladder, in a result-store burst with a beat
       taken and ``last`` not yet sent, with a descriptor fetch outstanding,
       and in a secure-port load after four beats. A register read, a
       doorbell, a secure-port load and ready memory channels are offered in
       the first cycle after reset ends. The read and the doorbell are taken
       in that cycle, a KEY_CMD write before SCRUB_DONE gets SLVERR, the
       secure port takes no beat before SCRUB_DONE and then loads with OK,
       every curve entry and other slot is invalid, the memory port stays
       quiet with no ring enabled, and a job runs afterwards.
   * - ``key_commit_before_scrub``
     - KEY_CMD before SCRUB_DONE gets SLVERR and changes nothing.

Rings
-----

The ring tests are listed in the table below, besides the model cases above.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Checks
   * - ``ring_wrr_order``
     - Grant order for weights 0, 1 and 2 with three rings always eligible.
   * - ``ring_cpl_full``
     - A ring stalls with every completion entry unconsumed and resumes when
       CPL_CONS moves, with the phase of the second pass.
   * - ``ring_coalescing``
     - IRQ_CAUSE and ``irq_o`` for COAL_CNT 0 and 3, and the cause set at the
       COAL_TMO-th edge after the record's B handshake.
   * - ``ring_disable_enable``
     - Clearing ENABLE stops fetches, setting it resumes them.
   * - ``ring_abort_idle``, ``ring_abort_running``, ``ring_abort``
     - Abort with no job, a running job with two queued, and a full
       completion ring with a doorbell during the flush into an entry that
       CONS has passed, and another ring served.
   * - ``ring_prod_rule``
     - PROD writes behind CONS, back over posted descriptors, half the index
       space ahead and one past the free entries get SLVERR and leave PROD,
       a write of the same value and a write that fills the ring are taken,
       and nothing is fetched beyond the posted descriptors.
   * - ``ring_reset_during_abort``
     - Reset of a ring whose flush waits on a full completion ring, with a
       flush record's response outstanding. ABORTING clears, CPL_PROD holds
       during RESETTING, a doorbell during the reset is ignored, no record is
       issued after the reset, the ring's slot is zeroized and the indices
       clear.
   * - ``ring_abort_store_pending``
     - Abort while the running job's result store waits 600 cycles for its
       response. The job ends OK with its result or ABORTED, its record is
       issued after the store's response, and the queued descriptor's
       ABORTED record follows.
   * - ``ring_abort_in_flight``
     - Abort while the ring's descriptor fetch is outstanding, and while its
       job has an operand load outstanding. The descriptor is discarded with
       an ABORTED record and a zero cycle count, and the job ends ABORTED
       with nothing written.
   * - ``ring_reset_job_in_flight``
     - Ring reset while the running job has an operand load outstanding, and
       while it has a result store outstanding. RESETTING lasts until the
       response, no record is written, the indices clear and the ring works
       afterwards.
   * - ``ring_halt_decerr_reset``
     - DECERR on a record write halts the ring with its cause and IRQ_ERR,
       and a ring reset clears the halt and lets the ring run again.
   * - ``ring_reset``
     - Indices clear, the ring's own slots are zeroized and another ring's
       slot is kept, no record after the reset.
   * - ``ring_cpl_write_error``
     - SLVERR on a record write halts the ring, with the halt cause and
       IRQ_ERR, and other rings go on.
   * - ``bus_desc_error``, ``bus_operand_error``, ``bus_result_error``
     - DESC_ERROR and BUS_ERROR records.
   * - ``ring_quiesce``
     - No fetch granted under QUIESCE, QUIESCED once idle.
   * - ``ring_prefetch_limit``
     - At most one job running and one prefetched, with five posted.
   * - ``ring_reset_record_in_flight``
     - Ring reset while the ring's record write waits 300 cycles for
       AWREADY, for WREADY and for its B response. RESET reads 1 and
       CPL_PROD is unchanged while the write is held, the write completes
       before the reset ends, the landed record is the job's whole record,
       the indices, STATUS and the ring's IRQ_CAUSE bit read 0 after the
       reset, and once enabled the ring writes index 0 with phase 1 and
       CPL_PROD counts from 0.

Ring reset of one ring while other rings run jobs is exercised only by the
random stress cases of section 5.

Keys
----

The key-slot tests are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Checks
   * - ``key_window_ownership``
     - Commit to empty, own and foreign slots, zeroize, refused commits
       change nothing.
   * - ``key_secure_port``, ``key_secure_port_aborted``
     - OK, REFUSED and ABORTED loads, a zeroize followed at once by a load
       that waits for the scrub.
   * - ``key_load_reset_and_zeroize``
     - A ring reset and a ZEROIZE write each reach a secure-port load after
       three beats. Both loads end ABORTED, the slot is zeroized, and it
       takes a new load afterwards.
   * - ``key_zeroize_in_use``
     - KEY_ZEROIZED for POINT_MUL and ECDH, no result written.
   * - ``key_zeroize_store_ecdh``
     - ZEROIZE of the slot of a sect163k1 ECDH whose 21-byte result starts
       13 bytes into a 16-byte line, with the write's edge 40 cycles and 1
       cycle before the AW, between the AW and the first W beat, in the first
       cycle of each W beat, just after the last beat and in the cycle before
       the B response. The job ends KEY_ZEROIZED, every W beat presented
       after the edge has WSTRB 0, at most one beat with data is taken from
       the edge on, every byte that lands is the model's, the slot ends
       empty, and the next job on the ring gives the model's and OpenSSL's
       secret. Where the engine presents the first W beat with the AW, the
       edge between them cannot be placed, and the log says so.
   * - ``key_zeroize_store_ecdh_w_stall``
     - As ``key_zeroize_store_ecdh`` with every W beat held 3 cycles before
       WREADY, and the edge also in a held cycle of beat 0 after the AW
       handshake and at each beat's handshake.
   * - ``key_zeroize_store_sign``
     - As ``key_zeroize_store_ecdh`` for a sect163k1 SIGN whose r and s start
       7 bytes into a line, with the edge also in every cycle without a beat
       between two beats of the store. The next SIGN is checked by OpenSSL.
   * - ``key_zeroize_store_sign_w_stall``
     - As ``key_zeroize_store_sign`` with the W stall of
       ``key_zeroize_store_ecdh_w_stall``.
   * - ``key_zeroize_other_slot_store``
     - ZEROIZE of another slot of the ring at the first W beat, at the
       handshake of a held second beat and after the last beat of an ECDH
       store. The job ends OK with its whole result and the other slot ends
       empty.
   * - ``key_loading_slot``
     - A job reading a slot mid-load ends with KEY_ERROR at once.
   * - ``key_load_in_use_early_last``
     - A sect163k1 ECDH of ring 5 reads its key from slot 40. Once the
       engine prefetches the ring's next job in the quiet window, ring 5
       starts a secure-port load to slot 40 whose fifth beat carries last,
       with that beat's edge in the main loop and, in a second run, as the
       store's first W beat is presented. The slot reads loading after four
       beats, the load is answered ABORTED in the cycle after its last beat,
       the job ends KEY_ZEROIZED, every W beat presented after the edge has
       WSTRB 0 and zero data, at most one beat with data is taken from the
       edge on, no result byte lands when the edge is in the main loop, the
       next ECDH of the ring gives the model's and OpenSSL's secret, and
       slot 40 ends empty.
   * - ``key_load_in_use_overrun``
     - As ``key_load_in_use_early_last`` for a load of 12 beats whose ninth
       comes without last, with the ninth beat's edge placed. The load is
       answered ABORTED in the cycle after the ninth beat, and the three
       beats after it are taken in consecutive cycles with no second
       response.
   * - ``key_load_in_use_zeroize``
     - As ``key_load_in_use_early_last`` for a nine-beat load that a
       ZEROIZE write of slot 40 meets after four beats, with the write's
       edge placed. The load is answered ABORTED in the cycle after its
       ninth beat.
   * - ``key_load_in_use_complete``
     - As ``key_load_in_use_early_last`` for a complete nine-beat load, with
       the ninth beat's edge placed. The load is answered OK after its ninth
       beat, the job ends OK with the old key's secret from the model and
       OpenSSL, slot 40 reads valid for ring 5, and a second ECDH on it
       gives the new key's secret.
   * - ``key_job_ownership``
     - Foreign and empty slots give KEY_ERROR, the owner's job uses the key,
       and the window is cleared after each commit.
   * - ``key_slot_byte_range``
     - POINT_MUL, ECDH, SIGN and KEYGEN with a key slot byte above 63 end
       with KEY_ERROR and a cycle count of 0, slot 4 that bytes 0x44 and
       0x84 would wrap onto is untouched and still serves its ring, and a
       POINT_MUL with its scalar in memory ignores the byte.

Key isolation is checked in every case, by searching all memory the engine
wrote for the bytes of every loaded key.

Programs
--------

The program tests are listed in the table below. Each checks results against
OpenSSL and the reference model, and every signature is verified by OpenSSL.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Checks
   * - ``curve_load_*``, ``curve_secp128r2_all_ops``
     - Curve loads of every field type, every CURVE_ERROR check, permission.
   * - ``pmul_*``, ``ecdh_*``, ``x25519_random``
     - Point multiplication, ECDH and X25519 on random operands, scalar
       edges, x = 0 on a binary curve, invalid points.
   * - ``keygen_*``, ``sign_verify_*``, ``sign_zero_s_redraw``,
       ``verify_*``
     - Key generation, signatures, a second nonce for s = 0, OpenSSL
       signatures and a small-order key.
   * - ``validate_points``
     - VALIDATE of subgroup points, the generator, a point outside the
       subgroup, an off-curve point and a point of order 2.
   * - ``entropy_timeout``
     - ENTROPY_ERROR on a starved port.
   * - ``dp_back_to_back_dependent``
     - Point multiplications with scalars 1, 2, 3, all ones and a power of
       two, on sect163k1 and P-256, with operands loaded at zero memory
       latency. Each ladder then repeats one swap pattern and issues
       dependent operations back to back from the first one after the loads.
   * - ``validate_prime_points``
     - VALIDATE on P-256 of a good point, the all-zero encoding, an off-curve
       point and x not below p, in both byte orders.
   * - ``keygen_prime_out_big``
     - KEYGEN on secp128r2 with the public key stored big-endian, aligned
       and misaligned, checked against OpenSSL's d*G for the predicted key.
   * - ``dma_alignment_byte_order``
     - Point multiplications on sect163k1 (21-byte elements) and sect283k1
       (36-byte elements) with every operand aligned and misaligned, in both
       byte orders.

Not every operand is tested at every byte offset.

Faults
------

FAULT cannot be provoked at the ports, so the testbench flips one bit of one
intermediate value. The wrapper counts register-file writes or one unit's
responses from the doorbell, and at the chosen count forces the value with
the bit inverted for exactly one rising edge. A clean job first gives the
count for the whole job, and the injection is placed in the main ladder. The
injector is compiled only into a second build of the testbench. ``make
test-top`` runs the cases on sect163k1, and ``make test-top-long`` those on
P-256 and X25519. A
corrupted value that never reaches the result leaves it correct with OK,
which is logged and followed by another injection, at most four in all. The
fault cases are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 35 25 40

   * - Test
     - Job
     - Injected into
   * - ``fault_pmul_sect163k1``
     - POINT_MUL, key in slot
     - Register-file write
   * - ``fault_ecdh_sect163k1``
     - ECDH, plain
     - Binary multiplier result, second ladder
   * - ``fault_sign_sect163k1``
     - SIGN
     - Register-file write
   * - ``fault_keygen_sect163k1``
     - KEYGEN
     - Binary multiplier result
   * - ``fault_pmul_secp256r1``
     - POINT_MUL, scalar in memory
     - ALU result
   * - ``fault_ecdh_secp256r1``
     - ECDH
     - Prime multiplier result
   * - ``fault_sign_secp256r1``
     - SIGN
     - Register-file write
   * - ``fault_keygen_secp256r1``
     - KEYGEN
     - Register-file write
   * - ``fault_x25519_slot``
     - X25519, key in slot
     - Prime multiplier result
   * - ``fault_x25519_memory``
     - X25519, scalar in memory
     - Register-file write
   * - ``fault_keygen_foreign_slot``
     - KEYGEN of ring 0 into a valid slot of ring 1
     - Register-file write

Each case expects FAULT, an output buffer that holds only its old contents or
zeros, every byte the engine wrote there zero, the job's key slot zeroized,
and a normal job on the same ring afterwards. ``fault_keygen_foreign_slot``
expects KEY_ERROR from the clean job and FAULT after the injection, and then
ring 1's slot still valid with its owner and key, used by a POINT_MUL of ring
1 whose result is checked.

Arithmetic Corners
------------------

The tests below check the corners of the arithmetic and of curve loading
against OpenSSL and the reference model. Those marked long run in
``make test-top-long``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Checks
   * - ``verify_corners_sect163k1``, ``verify_corners_sect283k1`` (long),
       ``verify_corners_secp256r1`` and ``verify_orders_secp256r1`` (long)
     - VERIFY with Q = G and Q = -G, u1 = 0 (e = 0 and e = n), u2 of 1, 2
       and 3, u1*G = u2*Q, a final sum of O and a wrong r, with OpenSSL's
       verdict as the expected status. The signature for chosen u1, u2 and
       Q = c*G is r = x(u1*G + u2*Q) mod n, s = r/u2, e = u1*s. Further cases
       are chosen so that the running sum meets the point being added, or its
       negative, in each of four evaluation orders (bit by bit with G, Q and
       G+Q, 2-bit windows, width-4 NAF and joint sparse form) and in the final
       addition of two separate products. The case fails if the chosen set
       misses one of these events. On P-256 the named corners and the cases
       chosen for the evaluation orders run as two tests.
   * - ``verify_rs_range``
     - r or s of 0, n and n plus a valid value give VERIFY_FAIL, and a key off
       the curve with r = 0 gives POINT_INVALID.
   * - ``verify_key_checks``
     - POINT_INVALID for public keys of order 2 and 4, outside the subgroup,
       the all-zero encoding and x = p.
   * - ``scalar_edges_secp128r2``, ``scalar_edges_secp256r1`` (long),
       ``scalar_edges_secp521r1_memory``, ``scalar_edges_secp521r1_slot``,
       ``scalar_edges_secp521r1_ecdh``, ``scalar_edges_secp521r1_sign`` (long)
     - Scalars 0, 1, 2, 3, n-1, n and n+1 for POINT_MUL from memory and from a
       slot, plain and cofactor ECDH and SIGN keys, with the status given in
       the interface specification, section Scalar Ranges. On secp128r2 (h = 4) the blinded ladder of a small
       scalar passes through O two steps before its end. P-521 runs a subset.
   * - ``scalar_check_order``
     - On secp128r2 and sect163k1, a scalar or slot key of n together with a
       point off the curve or outside the subgroup gives SCALAR_RANGE or
       KEY_ERROR, because the range checks come before the point checks.
   * - ``curve_load_prime_checks``, ``curve_load_montgomery_checks``
     - One refused block for each format, range and order-size check of a
       prime and a Montgomery curve, each loaded over a valid entry, which must
       be invalid afterwards and refuse a job with BAD_CURVE.
   * - ``curve_load_prime_singular``
     - The cusp y^2 = x^3 over the P-256 prime with G = (4, 8) and n = p, and a
       node over GF(10007) with G of odd order n. Both pass every other check.
   * - ``curve_load_prime_order``
     - secp128r2 and P-256 with n + 2 or n - 2, so that n*G != O.
   * - ``curve_load_montgomery_a_squared``
     - A = 2 and A = p - 2.
   * - ``curve_load_pass``, ``curve_load_secp521r1`` (long)
     - P-384, P-521 and Curve25519 loads that pass.
   * - ``x25519_rfc7748``
     - RFC 7748, section 5.2 (both vectors and one iteration) and section 6.1,
       with scalars from memory and from slots.
   * - ``x25519_u_range`` (long)
     - Every small-order u of Curve25519 and its twist, their aliases at p and
       p + 1 and with bit 255 set (POINT_INVALID), and a twist point and u of
       p + 2, p + 9, 2^255 - 1 and 2^256 - 1 (the value of the reduced u).
   * - ``curve_x233_k159_point_mul``
     - sect233r1 carried into GF(2)[x]/(x^233 + x^159 + 1) by x -> x^-1 (the
       two trinomials are reciprocal, so n and h stay). POINT_MUL and cofactor
       ECDH checked against OpenSSL on the carried curve.

Cycle Targets
-------------

``cycles_pmul_sect163k1``, ``cycles_pmul_sect571r1``,
``cycles_ecdsa_secp256r1`` (SIGN and VERIFY) and ``cycles_sign_secp521r1``
measure the targets of the interface specification and fail above the limit.
``cycles_constant_short`` runs 8 random scalars and ``cycles_constant_200``
200 on sect163k1, and both fail on any difference in the count. The
``const_<curve>_<program>`` cases run one secret-scalar program on one curve
for every curve and program (KEYGEN, SIGN, POINT_MUL, ECDH plain and, where
h > 1, cofactor, and X25519), split over processes by ``run_const.sh``, and
fail when any two jobs differ in their count.
``cycles_verify_binary``, ``cycles_ecdh_keygen_secp256r1``,
``cycles_secp384r1`` (long), ``cycles_verify_secp521r1`` (long) and
``cycles_ecdh_keygen_secp521r1`` (long) print the counts of programs that
have no target and check only their results. ``cycles_prime_ops_secp256r1``,
``cycles_prime_ops_secp384r1`` and ``cycles_prime_ops_secp521r1`` (long)
print the SIGN, plain ECDH and KEYGEN counts of their curve and check each
result against OpenSSL.

Memory Port Limits
------------------

The cases below count the reads and writes outstanding from the port
handshakes, as the wrapper's counters do: a read from its AR handshake to its
last R beat, a write from its AW handshake to its B response. A read whose
last beat is taken in the same cycle as a new AR is not counted with it. The
``inflight_*`` cases fail at once on a ninth read, a fifth write, or RREADY
high in the cycle after the last beat of an operand load. A load burst that
ends at a 4 KiB boundary is taken as the first half of a split load and is
not checked for RREADY. ``reads_in_flight`` and ``writes_in_flight`` are
judged by the peak counts of the memory model, which fails every case on a
ninth read or a fifth write, and no other case checks RREADY. The assertions
``port_reads_bound`` and ``port_writes_bound`` of ``lzp_top`` check the same
two limits inside the engine in every case. The read latency
of the memory model is counted from the AR handshake to the first R beat, and
the long latency is the 200 cycles of the interface specification, section
Memory Port. They are listed in the table below, and those marked long run
in ``make test-top-long``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Checks
   * - ``inflight_curve_load_prime``, ``inflight_curve_load_binary``
     - CURVE_LOAD of secp128r2 and of sect283k1 at 200 cycles of read
       latency, each job alone on the port. The block inside one page gives
       exactly 7 reads outstanding at most, and with b (prime) or Gy (binary)
       across a 4 KiB boundary exactly 8.
   * - ``inflight_verify_prime``, ``inflight_verify_binary``
     - VERIFY of a signature made by the engine's SIGN, on P-256 and
       sect283k1 at 200 cycles. Operands inside pages give exactly 5 reads,
       and Qx, e and r across boundaries exactly 8, for a good signature and
       for one with r changed (VERIFY_FAIL).
   * - ``inflight_other_programs``
     - POINT_MUL, ECDH, KEYGEN, SIGN and VALIDATE on sect163k1 and secp128r2,
       and X25519, each alone at 200 cycles of read and write latency with
       nothing across a boundary, give 1 to 3 reads. The same programs in
       queued pairs, with every operand and result across a boundary, are
       held to the limits of 8 reads and 4 writes only.
   * - ``inflight_writes_max``
     - Four POINT_MUL jobs of sect163k1 queued at 5,000 cycles of write
       latency, each storing its point across a boundary (three bursts) while
       the record of the job before waits for its B response. Exactly 4
       writes are outstanding at most, and every result is checked against
       OpenSSL.
   * - ``reads_in_flight``, ``writes_in_flight``
     - CURVE_LOAD and VERIFY of sect163k1 at several read latencies, inside
       pages and across boundaries, and two queued POINT_MUL jobs at 6,000
       cycles of write latency, judged by the memory model's own peak
       counters. These count a read whose last beat is taken in the same
       cycle as a new AR together with it, so they see 8 reads one cycle of
       latency earlier than the handshake count.
   * - ``inflight_curve_load_latency`` (long)
     - CURVE_LOAD of sect163k1 with each of the six values in turn across a
       boundary, 4 and 8 bytes into it. 8 reads must be outstanding at a
       read latency of 8 cycles, counted by the port handshakes.
   * - ``inflight_verify_latency`` (long)
     - VERIFY on sect163k1 and P-256 with Qx, e and r across boundaries in
       three placements. 8 reads must be outstanding at a read latency of 8
       cycles, counted by the port handshakes.

Interface Rules
---------------

The tests below check rules of the interface specification that no case
above checks on its own, each made to meet a second rule where the
specification orders the two. Their expected values come from the reference
model, OpenSSL or RFC 7748. They are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Checks
   * - ``status_order_admission``
     - BAD_OPCODE before BAD_CURVE before a bad slot byte, and for CURVE_LOAD a
       curve byte above 15 before the permission. A load refused for permission
       loads nothing, even with its block in an error range.
   * - ``status_order_slot_byte``
     - A slot byte above 63 in ECDH, POINT_MUL from a slot and SIGN gives
       KEY_ERROR although the operand load fails.
   * - ``status_order_loads_first``
     - A failing operand load gives BUS_ERROR ahead of an empty slot, another
       ring's slot, a slot key of 0 for SIGN and a scalar of n.
   * - ``status_stop_abort_bus_error``
     - An abort while a load that will get SLVERR is outstanding gives ABORTED.
   * - ``status_stop_zeroize_abort``, ``status_stop_zeroize_bus_error``
     - ZEROIZE of the job's slot while its load is outstanding, followed by an
       abort or by a DECERR response, gives KEY_ZEROIZED.
   * - ``desc_ignored_fields``
     - Flags [7:4], COFACTOR outside ECDH, KEY_IN_SLOT outside POINT_MUL and
       X25519, the slot byte of POINT_MUL from memory and VALIDATE, the
       reserved bytes, in3, out1 and the tag change nothing, and the unused
       addresses are never read or written.
   * - ``reg_access_rules``
     - IRQ_CAUSE ignores zeros and its unnamed bits and clears only the bits
       written with one, ``irq_o`` follows IRQ_ENABLE, unnamed bits of CTRL,
       ring CTRL, SIZE, PROD, CPL_CONS and COAL_CNT read zero, and KEY_CMD and
       ZEROIZE read zero after a write.
   * - ``ring_ctrl_abort_reset_rules``
     - The ENABLE bit of a write that sets ABORT or RESET, and of any write
       while aborting or resetting, is ignored and WEIGHT is written. Base and
       SIZE writes while aborting, and base, SIZE, PROD, CPL_CONS and ABORT
       writes while resetting, are ignored. A write with both ABORT and RESET
       starts the reset only. The reset keeps the bases, SIZE, WEIGHT,
       COAL_CNT and COAL_TMO.
   * - ``ring_halt_rules``
     - A halt stops the ring's running and held jobs with no record or result,
       an abort of a halted ring is ignored, ENABLE can be cleared but not set,
       IRQ_ERR_EN gates ``irq_o``, IRQ_ERR is cleared by a one while the ring
       stays halted, and a ring reset keeps WEIGHT.
   * - ``ring_reset_clears_interrupts``
     - A ring reset clears the ring's IRQ_CAUSE bit, its unsignalled count and
       its running timer, and leaves another ring's cause.
   * - ``ring_coalescing_timeout_change``
     - COAL_TMO = 0 never fires while the timer runs, a later COAL_TMO above
       the timer fires at its count from the B handshake, and one below it
       fires at once.
   * - ``irq_cause_set_clear_same_edge``
     - A W1C write of IRQ_CAUSE one edge before, at and one edge after the
       timeout sets the cause leaves it set, set and clear.
   * - ``ring_wrr_first_grant_weight15``
     - The first grant after ``rst_ni`` goes to ring 15, and weight 15 gives
       sixteen grants in a row.
   * - ``ring_wrr_streak_kept``
     - The last granted ring keeps its streak count while it has nothing to
       fetch, and resumes its streak when it is eligible again.
   * - ``ring_quiesce_rules``
     - IDLE and QUIESCED stay clear while a record write is outstanding, an
       abort flush waits for QUIESCE to clear, a ring reset ends under QUIESCE,
       and a held job starts under QUIESCE.
   * - ``curve_load_entry_rules``
     - A permitted CURVE_LOAD that ends with BUS_ERROR, ABORTED or a ring reset
       leaves its entry invalid, and a job on it gets BAD_CURVE.
   * - ``curve_load_prefetched_job``
     - A POINT_MUL fetched while a CURVE_LOAD of its entry runs uses the new
       curve.
   * - ``key_window_rules``
     - A refused KEY_CMD clears the window, and KEY_CMD and ZEROIZE act on
       their named fields with every unnamed bit set.
   * - ``keygen_slot_write_rules``
     - KEYGEN into another ring's slot or a loading slot gives KEY_ERROR and
       leaves the slot, and a slot written by KEYGEN refuses another ring's
       secure-port load and commit.
   * - ``ecdsa_digest_masking``
     - SIGN and VERIFY on sect163k1 with e of all ones, a random e with its top
       bit set, n - 1 with a bit above bits(n) set, and n. The engine's
       signature is checked by OpenSSL against e masked to bits(n) bits and
       reduced once by n.
   * - ``dma_page_crossing``
     - POINT_MUL, ECDH, SIGN and VERIFY on sect163k1 and sect283k1 with every
       operand and result across a 4 KiB boundary, in both byte orders.
   * - ``x25519_byte_order``
     - X25519 with IN_BIG, OUT_BIG and both, with the scalar from memory and
       from a slot, at odd addresses, against RFC 7748.
   * - ``bus_exokay``
     - EXOKAY on every read and write of a curve load, POINT_MUL and ECDH.
   * - ``entropy_timeout_zero``
     - ENT_TIMEOUT = 0 lets a draw wait 6,000 cycles for a stopped source.
   * - ``entropy_timeout_per_word``
     - ENT_TIMEOUT = 30 with the source stalled in 60 % of cycles, so that only
       a timer cleared by every word lets KEYGEN end OK.
   * - ``entropy_stop_abort``
     - ENT_TIMEOUT = 0 and the source stopped inside the key draw of a
       sect163k1 KEYGEN, the nonce draw of a SIGN and the field draw of a
       POINT_MUL from a slot and a cofactor ECDH, once with no word offered
       and once with a word offered in the edge of the abort. The job ends
       ABORTED within 2,000 cycles, the abort ends with CONS at the snapshot,
       no word is taken after the abort's edge and at most one in it, and
       with the source back the same program ends OK with the draws that the
       model predicts from the first word not taken.
   * - ``entropy_stop_ring_reset``
     - As ``entropy_stop_abort`` with a ring reset. No record is written, the
       reset ends within 5,000 cycles and the indices read 0.
   * - ``entropy_stop_zeroize``
     - As ``entropy_stop_abort`` with a ZEROIZE of the job's slot, the
       destination slot for KEYGEN. The job ends KEY_ZEROIZED and the slot
       ends empty.
   * - ``entropy_stop_halt``
     - As ``entropy_stop_abort`` with a halt, from a DECERR on the record of
       the job before, answered 1,500 cycles late while the job waits. The
       engine is IDLE within 2,000 cycles with no record for the job, and a
       ring reset recovers the ring.
   * - ``entropy_abort_before_timeout``
     - ENT_TIMEOUT = 4,000 and an abort after 1,000 cycles of waiting in a
       KEYGEN draw and after 3,700 cycles in a POINT_MUL draw. The record is
       ABORTED and issued within 200 cycles of the abort, before the timeout.
   * - ``ring_halt_during_abort``
     - A flush record answered DECERR halts the ring and ends its abort, and no
       later flush record is written.
   * - ``desc_error_ring_order``
     - A descriptor fetch that fails while the previous job of the ring runs
       gives its DESC_ERROR record after that job's record.
   * - ``prefetch_outside_quiet_window``
     - A doorbell rung after the running job's first result store is fetched
       only after the job's last store response, because the quiet window has
       ended.
   * - ``record_after_result_stores``
     - For POINT_MUL, ECDH and KEYGEN with 300 cycles of write latency, the
       record is issued after every result store has its response.
   * - ``cpl_cons_ahead_of_cpl_prod``
     - Software consumes a record by its phase before its B response, so
       CPL_CONS runs ahead of CPL_PROD, and the ring goes on.
   * - ``key_secure_response_timing``
     - REFUSED and an early-ended ABORTED load are answered in the cycle after
       their ending beat, and an OK load one cycle later.
   * - ``ring_index_wrap_1`` (long)
     - Jobs 0 to 28,671 of a run of 65,576 jobs on a ring of 4,096 entries,
       with the entry and phase of every record checked, and all four indices
       read at the end.
   * - ``ring_index_wrap_2`` (long)
     - Indices 0 to 28,671 passed by abort flushes of 4,096 descriptors, each
       record checked as ABORTED and the four indices read after them. Then
       jobs 28,672 to 49,151 as in ``ring_index_wrap_1``.
   * - ``ring_index_wrap_3`` (long)
     - Indices 0 to 49,151 passed by flushes as in ``ring_index_wrap_2``, then
       jobs 49,152 to 65,575, so that all four indices wrap, with the entry
       and phase of every record checked and the indices read after the
       wrap.

Random Stress
=============

The stress cases run one constrained-random scenario on four to eight of
rings 1 to 15, each with random SIZE, WEIGHT, COAL_CNT and COAL_TMO. Ring 0
loads sect163k1 and secp128r2 (and P-256 where a case says so) into random
curve entries before the scenario starts. Descriptors mix POINT_MUL with the
scalar from memory or a slot, ECDH in both modes, KEYGEN, SIGN, VERIFY and
VALIDATE, with valid and invalid points, scalars 0, 1, n - 1 and above n,
and tampered signatures. Bad opcodes, curve bytes above 15, unloaded entries,
X25519 on a Weierstrass entry, slot bytes above 63 and CURVE_LOAD from rings
without CURVE_PERM are mixed in. Each ring owns a slot loaded through the key
window, one loaded through the secure port and one written by its KEYGEN
jobs, and jobs also name slots of other rings.

MODEXP_PUB, MODEXP and MODEXP with PRIME jobs go to the same rings, up to a
budget of planned cycles per case, with long descriptors whose lengths fail
the length check beside them. Their moduli have 256 to 512 bits in the short
cases and up to 1,024 bits in the long ones, with random values, some inputs
that fail a check of section Long-Integer Programs of the interface
specification, every operand at a random offset or across 4 KiB, and random
byte orders. Some get SLVERR or DECERR on one operand or on the result, and
some get an abort or a reset of their ring, a ZEROIZE of the slot their
key_slot byte names, QUIESCE or an entropy outage once their loads are seen.
Lanzhou-PKA Top Testbench, section Random Stress, gives the mix.

Doorbells post one to four descriptors, and software consumes records with a
random lag, so completion rings fill. The memory latency, the ready and valid
rates of every memory channel, reordering and interleaving, the register
port's delays, the secure port's gaps and the entropy source's stalls change
at random, and the entropy source stops for a third of ENT_TIMEOUT or for
more than twice it. Aborts, ring resets, ZEROIZE writes aimed mostly at slots
that waiting jobs name, zeroizes a few beats into a secure-port load,
secure-port loads into other rings' slots, QUIESCE, disables, COAL_TMO
changes, IRQ_ENABLE writes, IRQ_CAUSE clears and refused doorbells come at
random moments. The driver
never rings a doorbell, aborts or resets a ring that it has not yet seen
finish a reset, or aborts one it has not seen finish an abort, because the
engine may already have ended it.

The checker keeps every state a key slot may have held between a job's
doorbell and its record, and the entropy words taken before the doorbell.
The checks are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Invariant
     - Checks
   * - Released results
     - A status is accepted only if some slot state of the window gives it
       under the model, or an abort of the ring gives ABORTED, a
       zeroization of the slot gives KEY_ZEROIZED, or an ENT_TIMEOUT count
       in the window gives ENTROPY_ERROR. Every unbroken wait of
       ENT_TIMEOUT cycles must be matched by a job that ends ENTROPY_ERROR,
       ABORTED or KEY_ZEROIZED or is stopped by a ring reset. Refused jobs
       carry a zero cycle
       count and executed ones a nonzero count no larger than the cycles
       from doorbell to record. OK results of POINT_MUL and ECDH equal the
       model and OpenSSL for a key the slot may have held, released points
       are on the curve, and VERIFY accepts only what OpenSSL accepts. A
       KEYGEN public key must be d*G, and a SIGN r must be x(k*G) mod n, for
       a draw from an entropy word taken after the doorbell, the signing
       key found from s must be one the slot held, and OpenSSL must accept
       the signature. Result stores go only into the outputs of jobs that
       end OK, ABORTED or KEY_ZEROIZED or are stopped by a ring reset, and
       each has its response before the job's record is issued. A job that
       ends KEY_ZEROIZED first presents no result beat with WSTRB set after
       the last zeroization of its slot.
   * - Long-integer jobs
     - The status is the model's for the inputs and bus errors, or ABORTED
       under an abort, or ENTROPY_ERROR for PRIME with an ENT_TIMEOUT wait,
       and never KEY_ZEROIZED. An OK result equals the model's (GMP) with the
       first entropy word taken after the job's first load as r, OpenSSL's
       ``BN_mod_exp`` and, for a prime m, b^e mod m. A store cut off by an
       abort or a bus error leaves only result bytes. Every load and store
       is one of the operand's bursts, in the order b, m, e, lower part
       first, each once, and complete where the status requires it. Every
       W beat strobes the result bytes only, and every executed job counts
       the 256 cycles of its scrub. A refused or flushed job moves nothing,
       and no burst of more than six beats touches anything but a long
       operand.
   * - Key isolation
     - Every key the slots held, including keys found from KEYGEN results
       and every draw an interrupted KEYGEN may have written, is searched in
       both byte orders in every W and R beat of the memory port (runs of
       eight bytes) and in every register read (32-bit key words). SLOT_VALID
       and SLOT_OWNER must match a state the slot may hold, and secure-port
       and key-window answers follow the ownership rule.
   * - Completion order
     - Per ring, records come in index order, each index once between ring
       resets, at its entry, with the phase of its pass, zero reserved bytes
       and only into a consumed entry. Under an abort a record keeps its own
       status until the first ABORTED one, after which every record of the
       abort is ABORTED with a zero count, and the abort ends with CONS at
       the snapshot and ENABLE clear. After a ring reset no record is issued
       later than one cycle after the RESET write, the four indices, STATUS
       and the ring's IRQ_CAUSE bit are zero, and the jobs without a record
       are gone. A descriptor fetch starts only for a posted entry with a
       free completion entry, and never more than one cycle after QUIESCE,
       an abort, a reset or a disable has taken effect. No flush record
       starts more than one cycle after QUIESCE.
   * - Interrupts
     - IRQ_CAUSE, U and CPL_PROD of every ring are modelled edge by edge from
       the record B handshakes and the register writes, both readings of a
       record that meets the timer in one edge kept. ``irq_o`` is compared
       in every cycle in which the model knows it, IRQ_CAUSE, STATUS[31:16]
       and CPL_PROD on random reads, and QUIESCED against QUIESCE and IDLE
       with nothing outstanding on the memory port.

The cases are listed in the table below. Each runs to a fixed number of
descriptors and then drains every ring.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Scenario
   * - ``stress_short_1``
     - Seed 1501, 420 descriptors, at most 8 on secp128r2, long jobs of up
       to 512 bits for 8 % of the descriptors up to 400,000 planned cycles.
   * - ``stress_short_2``
     - Seed 1502, as ``stress_short_1``.
   * - ``stress_short_3``
     - Seed 1503, as ``stress_short_1``.
   * - ``stress_long_1`` (long)
     - Seed 1511, 1,500 descriptors, at most 30 on secp128r2, long jobs of
       up to 1,024 bits for 5 % of the descriptors up to 1,000,000 planned
       cycles.
   * - ``stress_long_2`` (long)
     - Seed 1512, as ``stress_long_1`` with at most 4 on P-256.
   * - ``stress_long_3`` (long)
     - Seed 1513, as ``stress_long_1``.
   * - ``stress_quiesce_flush_wait``
     - The flush record that ``stress_long_1`` saw under QUIESCE, reduced.
       Three descriptors of a disabled ring are flushed with 300 cycles of
       write latency, QUIESCE is set while the first flush record waits for
       its response, and no further flush record may be issued until
       QUIESCE clears. The flush then ends with three ABORTED records and
       CONS at 3.

The register file is not visible at the ports, so a key reaching another
ring's job is caught only through that job's results and the port scans.
CURVE_LOAD that passes, X25519, halts and bus errors on elliptic-curve jobs
are left out of the scenario. The record of a long job stopped by an abort
is not timed against the 2,500 cycles of the specification, because the
stress cannot tell how long the job's transactions waited.

Long-Integer Programs
=====================

The cases below test MODEXP_PUB and MODEXP (Lanzhou-PKA Interface
Specification, section Long-Integer Programs) on the built first stage. They
are listed by ``lzp_top_tb +list=long-int`` and ``+list=long-int-const`` and
run in ``make test-top-long-int``. CI runs all but the longest of them, the
shorter ones in the coverage build and the rest in
``make test-top-long-int-ci``. The cases were written before the RTL, and
this plan does not record their results on it. The model of ``dv/top/model/modexp.cpp`` predicts each job with GMP, and
each result is checked again with OpenSSL's ``BN_mod_exp``. Every job is also
checked for its load and store bursts and strobes, a count of at least the
256 cycles of the scrub, and one record count for the jobs of one class of
the specification's cycle rules. The stimulus and expected values of each
case are given in Lanzhou-PKA Top Testbench, section Long-Integer Cases,
with the questions on the specification that the cases raise.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Checks
   * - ``modexp_pub_<bits>``, ``modexp_<bits>`` for 256, 1,024, 2,048,
       3,072 and 4,096 bits, ``modexp_4096_exp_full``
     - Both programs at each length against ``BN_mod_exp``, PRIME clear and
       set, both byte orders, odd offsets and operands and results across
       4 KiB.
   * - ``modexp_header_version``
     - The software header against the specification, the reserved and
       unused opcodes (BAD_OPCODE, count 0, no load) and VERSION 0x00010100.
   * - ``modexp_length_error``, ``modexp_operand_invalid``,
       ``modexp_check_order``
     - LENGTH_ERROR without a load or draw, OPERAND_INVALID for each input
       check, and the order of checks 1 to 6, by status and by the count of
       the first failed check.
   * - ``modexp_corner_values``, ``modexp_length_edges``
     - b = 0, 1, m - 1, e = 0 and 1 (0^0 = 1), and mod_bits on and off the
       byte and word edges.
   * - ``modexp_bus_error_loads``, ``modexp_bus_error_store``
     - SLVERR and DECERR on each load and the store, whole or on one half of
       a split burst, and the job after.
   * - ``modexp_bus_error_beat_slverr``, ``modexp_bus_error_beat_decerr``,
       ``modexp_bus_error_burst_slverr``, ``modexp_bus_error_burst_decerr``
     - At 2,048 bits, SLVERR and DECERR on one middle beat of a 17-beat
       load and on the B response of either burst of a store split at
       4 KiB: BUS_ERROR, no store after a load error, the strobes of the W
       beats after a store error, every transaction answered before the
       record, and the job after.
   * - ``modexp_abort_product``, ``modexp_ring_reset_product``,
       ``modexp_rst_ni_product``, ``modexp_halt_product``
     - An abort, a ring reset, ``rst_ni`` and a halt during the products of
       a long job: status and record (ABORTED, with the record write
       presented within 2,500 + 64 cycles of the abort's edge, or no record),
       no store, and the count of the job after.
   * - ``modexp_entropy``, ``modexp_blinding_words``
     - The blinding word: ENTROPY_ERROR, no draw where none is due, a late
       word, an abort during the draw, and r = 0, 1, 2^63, 2^64 - 1 on prime
       and composite moduli.
   * - ``modexp_count_rule``, ``modexp_ignored_fields``,
       ``modexp_prefetch_window``
     - One count for any values of one length pair, the ignored descriptor
       fields and flags, a zeroization during a job, and the prefetch in the
       quiet window.
   * - ``modexp_backpressure``
     - Both programs under random ready and valid, reordered and interleaved
       responses and entropy stalls, with 33-beat bursts and bursts split at
       4 KiB.
   * - ``modexp_then_point_mul``
     - sect163k1 POINT_MUL after long jobs with its record and port counts
       unchanged and at most 3,453 cycles, the figure that
       ``cycles_pmul_sect163k1`` measured in ``make test-top``.
   * - ``modexp_model_selfcheck``
     - The model against OpenSSL and the rules, and the checks on made-up
       traffic with fourteen planted faults. Needs no long-integer RTL.
   * - ``const_modexp_2048``, ``const_modexp_2048_prime``
     - MODEXP at 2,048 bits, PRIME clear and set, 200 jobs by default in
       ``make test-const-long-int`` and 2 in ``make test-top-long-int``:
       one record count and one port count.

The parts of the long path that the ports do not show are tested by the unit
tests in the table below. All of them are in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Checks
   * - ``make test-bn``
     - ``lzp_bn`` against GMP: every stream at every length and placement,
       LSET and LRANGE, back-to-back instructions, transfers beside a
       stream, the cursor in bit and window mode, LMODLD, LMUL and LSQR
       through the feed against a model of the long-mode port, the tag rules
       and the scrub of every word, tag and macro word. A flush in the start
       cycle of every instruction class, held and for one cycle, and as the
       multiplier takes a product; up to four products in two contexts
       under three row orders; plain products whose A lies in the bank of
       B; random streams of 80 products; span tag lookups at region, bank
       and end edges, with their latency.
   * - ``make formal-bn``
     - Proofs of the product feed at reduced size: every fetch of A finds
       its word in the cache or arriving, the result buffer never
       overflows, and every fetch gets the right word of A and chunk of B.
   * - ``make test-gfpmul-long``
     - The long mode of ``lzp_gfpmul`` against GMP, both contexts, plain
       products and the periods of section Long Mode of the architecture.
   * - ``make test-dma``
     - The long transfers against a model of the bnmem transfer port:
       ``long_load_alignment``, ``long_store_alignment``,
       ``long_page_cross``, ``long_mixed``, ``long_read_limit``,
       ``long_bank_stall``, ``long_load_error``, ``long_store_error``,
       ``long_store_tagged``, ``long_store_lookup``,
       ``long_tag_after_lookup``, ``long_store_after_load``,
       ``long_withdraw`` and ``long_abort``, and the write limit of 4 in
       ``write_limit``, ``write_limit_whole`` and ``write_limit_mixed``.
       Transfers whose length, offset and byte order the sequencer sets
       (``seq_load_lengths``, ``seq_store_lengths``, ``seq_byte_order``,
       ``seq_page_cross``), tagged key loads (``key_loads``) and a key image
       in parts at offsets 0, 512 and 1,024 (``key_image_parts``).
   * - ``make test-rand``
     - RN_LWORD against a model of the transfer port's ready: the word in
       every region, the draw order, a held write, and stops before, during
       and after the entropy wait.
       RN_LBITS with 1 to 65 words (tags, zero lanes above the count), a word
       in every cycle, a write held by the port, a stop with a group waiting,
       a timeout after a group, the counts 0 and 66 refused, and the drop of bit
       63 of the last word.
   * - ``make test-seq-modexp``
     - Both programs on the sequencer with ``lzp_bn`` and the multiplier as
       RTL against GMP, with the transfers and the blinding word modelled at
       the transfer port. ``SEQ_MODEXP_ARGS=+large=1`` runs MODEXP at 2,048
       bits with PRIME and the 4,096-bit jobs, outside CI.

Key Objects
===========

The cases below test the slot metadata and the binding of elliptic-curve keys
(Lanzhou-PKA Interface Specification, sections Slot Metadata, Key Window,
Secure Key Port, Keygen Write and Commit Rule). They are the cases of
``tests_keyobj.cpp`` and run in the default list. The reference model checks
the kind and binding at every key read and the bound entries at every
CURVE_LOAD, and predicts the status, the cycle count of a refused job, and
the slot and entry states after each case. This plan does not record their
results on the RTL.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Checks
   * - KEY_CMD kinds
     - Commits with kinds 0 to 4 are accepted with the binding and span
       field as written. Kinds 5 to 7 get SLVERR, and the slot's key,
       owner, state and metadata are unchanged.
   * - Secure-port kinds
     - A first beat with kind 5 to 7 is answered REFUSED after every beat
       is taken, and the slot is unchanged. The metadata of the first beat
       applies to the whole load, whatever the later beats carry.
   * - EC scalar on another entry
     - ECDH, SIGN, and POINT_MUL and X25519 with KEY_IN_SLOT, on an EC slot
       bound to another curve entry, end with KEY_ERROR after the cycle
       count of a job whose slot is not valid. Nothing is zeroized, and the slot
       still serves a job on its own entry.
   * - Slot of another kind
     - The same jobs on a slot of each kind 1 to 4 end with KEY_ERROR, and
       nothing is zeroized.
   * - KEYGEN binding
     - KEYGEN writes kind EC with the job's entry as binding. SIGN with the
       new key succeeds on that entry and ends with KEY_ERROR on another,
       and a CURVE_LOAD of the entry is refused.
   * - CURVE_LOAD over a bound entry
     - A valid EC slot of any ring bound to the entry refuses the load with
       CURVE_ERROR and a count of 0, and the entry stays valid and unchanged.
       A loading slot and slots of kinds 1 to 4 with the entry's number as
       binding do not block it. After ZEROIZE of the last bound slot the load
       is admitted and commits.
   * - Bound slot committed during a load
     - A key-window commit and a secure-port load that make an EC slot bound
       to the entry valid while its CURVE_LOAD runs. The load ends with
       CURVE_ERROR at its commit, the entry is left invalid and the key is
       written.
   * - Metadata cleared by zeroization
     - A bound slot zeroized by ZEROIZE and by a ring reset no longer
       blocks a CURVE_LOAD of its entry, and a slot written after its
       scrub carries only its new metadata.

Model Checks
============

Co-Z Hand-Over
--------------

Prime curves whose order is prime to 6 run the co-Z ladder for L - 67 steps
and the complete XZ ladder for the last 67. The architecture argues that
every exceptional case of the co-Z formulas falls in the XZ part.
``make test-coz-ladder`` checks that argument on the model's own copy of the
two ladders (``dv/top/model/ladder.cpp``), which follows the step tables, the
set-up, the hand-over and the y-recovery of the architecture step for step,
on fields below 2^31. No RTL is involved.

The curves are written by ``dv/top/model/check/gen_coz_curves.py``
(``make coz-curves``) into ``dv/tests/cases/coz_curves.txt``. The check
confirms that p and n are prime, n is prime to 6, the curve is not singular,
G lies on it with x_G != 0, n*G = O and the point count equals n (h = 1)
before it uses a curve. The curves are listed in the table below.

=============  ======  =======  ======  =======  ===  ==========
Curve          p       a        n       bits(n)  L    Co-Z steps
=============  ======  =======  ======  =======  ===  ==========
c12            3,001   1        3,067   12       76   9
c14m3          12,007  p - 3    11,969  14       78   11
c16low         32,503  1        32,783  16       80   13
c17fermat      65,521  10       65,537  17       81   14
=============  ======  =======  ======  =======  ===  ==========

n of c16low lies just above 2^15, and n of c17fermat is 2^16 + 1, where the
bound j < 2^(bits(n) - 2) <= (n - 1)/2 is tightest.

Every scalar k in [0, n) runs with each of six blinding words (0, 1,
2^64 - 1 and three from a fixed seed), each run with its own field draw from
the same seed. The scalar is lowered by T = 2^L mod n and blinded as
s = ((k - T) mod n) + r*n. A curve and blinding word pass when every run
meets the rules below.

* The final pair is kG and (k + 1)G (Z = 0 for O), and the recovered point
  equals kG from double-and-add.
* No co-Z step starts from a state with Q = R (2j + 1 = 0 mod n) or produces
  O (j = 0 or n - 1 mod n).
* After every co-Z step, the hand-over formula applied to the state gives
  x(jG) and x((j + 1)G), and the scale S is nonzero.

A last check per curve finds the smallest co-Z step count at which some k
and some 64-bit r can meet an exceptional case, from the range that the top
bits of s take, and fails when that count is L - 67 or less. It is L - 65 on
every listed curve, so the co-Z part could run one step more than it does.
The model then runs the k and r found with the hand-over after L - 65 co-Z
steps and prints that the result is wrong. The last line is
``coz_ladder: N passed, M failed``, and the run takes about 30 seconds.

Cover Points
============

The cover points are cover properties in the testbench wrapper
``lzp_tb_top.sv``. Events seen on the ports are sampled there. Events known
only to the C++ bench (a job's opcode and field type, its status, its
operands, and the state of the rings and slots when a register write is
issued) are passed to the wrapper one per cycle on ``tb_event_i`` and counted
by a cover property each. ``make coverage`` prints the count of every point
and fails on a point that no test reaches unless it is excluded in
``dv/coverage/exclusions.txt`` with a reason. It also fails when a point
declared in the wrapper has no count in the merged data, or a counted point
is not declared there. The groups are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Group
     - Source
     - Points
   * - Opcode by field type
     - Bench
     - CURVE_LOAD of each field type, every Weierstrass opcode on a binary
       and a prime curve, X25519 on the Montgomery curve, counted at the
       completion.
   * - Long-integer opcode
     - Bench
     - MODEXP_PUB, MODEXP without PRIME and MODEXP with PRIME, counted at
       the completion of a job that passed its length check, and a reserved
       opcode 0x0B to 0x0E.
   * - Status
     - Bench
     - Every completion status 0x00 to 0x10.
   * - Rings
     - Bench
     - A doorbell with the completion ring full, coalescing by count and by
       timeout, abort with the ring idle, queued, with a fetch, load or store
       outstanding and with the flush waiting, ring reset idle and with a
       fetch, load, store or record write outstanding, reset during an
       abort, doorbells during an abort and a reset, QUIESCE.
   * - Operand transfers
     - Bench
     - Load and store, aligned and misaligned, little and big-endian, short
       (up to 32 bytes) and long operands, for jobs that end OK.
   * - Memory port
     - Ports
     - 8 reads and 4 writes in flight, a stall on the AW, W, AR and R
       channels, SLVERR and DECERR on each traffic class.
   * - Register port
     - Ports
     - B and R held by the host.
   * - Secure port and slots
     - Ports and bench
     - OK, REFUSED and ABORTED responses, a stalled beat, a load waiting on
       a scrub, a zeroize, a ring reset and a commit during a load, a
       zeroize during a job that uses the slot.
   * - Scalars and points
     - Bench
     - Scalars 0, 1, n-1 and not below n, slot keys 0 and not below n, input
       points all zero, out of range, off the curve, x = 0 on a binary
       curve, and outside the subgroup.
   * - Entropy
     - Ports
     - ``ent_ready_o`` high with no word offered.

The abort and reset classes are judged by the bench when the CTRL write is
issued, from the transfers outstanding on the memory port and the ring's
jobs, so a transfer of another ring can be counted for the ring.

No point is excluded. The long-integer points are reached by the CI cases of
section Long-Integer Programs, and all but the reserved opcode also by
``stress_short_1`` to ``stress_short_3``, as Lanzhou-PKA Top Testbench,
section Cover Points, lists. 8 reads in flight are reached by the CURVE_LOAD
and VERIFY cases of section Memory Port Limits and 4 writes by
``inflight_writes_max``. The engine never stalls a B response, so the wrapper
asserts BREADY high in every cycle out of reset but the first one after its
release (``a_b_ready_high``), in every case, instead of covering a stall of
B.
