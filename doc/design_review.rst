.. ============================================================================
.. design_review.rst : faults found in the architecture and their fixes
.. ============================================================================

=======================
Design Review Findings
=======================

1. Method
=========

The architecture was checked against the requirements before design work.
Concrete cases were worked through it, and a fault was recorded only when a
failing case showed it. A second set of cases was later found by reading the
architecture against the requirements. Nothing in either set was found by
running the design, which did not yet exist.

The long-integer extension was checked the same way before its RTL, by
working jobs through its plan against the requirements. Its findings are
listed in section 3. The first stage of the extension is built. Of the
second, the slot metadata and the binding of elliptic-curve keys are
specified, and the RSA and FFDH programs are not. The tests that cover each
finding are named in section 3, and this document does not record their
results on the RTL. The parts that belong to the RSA and FFDH programs have
no test yet.

2. Findings
===========

The findings are listed in the table below, with the fix taken into the design
and the test or run that covers each. A covering test that fails is listed
with its reason in ``dv/top/known_issues.txt``.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - R1
     - sect163k1 ladder step with x*Z3 + T1*T2 issued as one multiply that
       waits for T1*T2. X3 is ready 15 cycles after the step starts, so the
       scalar multiplication takes about 4,140 cycles, over the 4,000 target.
     - high
     - The binary multiplier accumulates unreduced products of multiplies
       issued in sequence and reduces once, so the chain is 5 + 2 + 5 cycles.
       The step is given in Lanzhou-PKA Architecture, section Slot Table.
     - Top-level ``cycles_pmul_sect163k1`` (3,453 cycles at the ports against 4,000, ``make test-top``), and the step-period measurement of the sequencer test (12 cycles, ``make test-seq-rtl``)
   * - R2
     - A dependent read launched in the write cycle of a synchronous-read macro
       returns the old value, so the doubling's square reads a stale X.
     - high
     - Results are forwarded in their write cycle and in the cycle after it.
     - Register-file unit test (write then read in the same and the next cycle), and every top-level program
   * - R3
     - After rst_ni a key-window write to slot 63 becomes valid before the
       post-reset scrub reaches that slot, which then zeroes it and leaves a
       valid all-zero key. The same race follows a zeroize command and an
       immediate secure-port load.
     - high
     - Each slot has a scrubbing state in which it is neither readable nor
       writable. A key-window commit before SCRUB_DONE gets SLVERR, and a
       secure-port load to a scrubbing slot waits.
     - Top-level ``key_commit_before_scrub``, and the key-store unit test of a zeroize followed at once by a secure-port load
   * - R4
     - A completion write response or a descriptor read that returns after a
       ring reset moves the new ring's indices or installs a discarded job.
     - high
     - Abort and ring reset finish only after every transaction of the ring
       has its response. Late responses move nothing and install nothing.
     - Top-level ``ring_reset_in_flight``, the ``ring_full`` run of ``make model``, and the ``host_order`` proofs of ``make formal``
   * - R5
     - An abort flush with a full completion ring either overwrites entries
       that software has not consumed or blocks every other ring.
     - high
     - The producer index is snapshot at abort. ABORTED records go only into
       free entries as software frees them, other rings are served meanwhile,
       and doorbells written during the flush are not flushed.
     - Top-level ``ring_cpl_full`` and ``ring_abort``, which serves a second ring during the flush, and the ``ring_abort`` run of ``make model``
   * - R6a
     - x^233 + x^159 + 1 and x^113 + x^104 + 1 are irreducible but need more
       than two folds, so a fixed three-fold reducer would reject them.
     - high
     - The fold count is computed per curve at load. Two folds are in the
       pipeline and a polynomial that needs more loops through the fold stage,
       with a latency fixed for the curve.
     - Binary multiplier unit test with vectors for both polynomials, and top-level ``curve_x233_k159_point_mul``
   * - R6b
     - secp128r2 (h = 4) has an order that is not prime to 6, which the co-Z
       ladder's completion technique needs.
     - high
     - Curve load selects a second ladder that is complete for every group
       order.
     - Top-level ``curve_secp128r2_all_ops``
   * - R6c
     - A 576-bit prime near 2^576 can have a 577-bit group order, which fits no
       register or scalar register.
     - medium
     - No change to the datapath, which the requirements fix at 576 bits. The
       specification limits h*n to 576 bits and curve load rejects a longer
       order with CURVE_ERROR.
     - Top-level ``curve_load_order_577_bits``
   * - R7
     - ECDH on sect163k1 always multiplied by the cofactor, so its result
       differed from plain ECDH peers.
     - medium
     - A descriptor flag selects plain or cofactor ECDH. Plain mode checks the
       peer point's subgroup membership first.
     - Top-level ``ecdh_sect163k1_plain``, ``ecdh_sect163k1_cofactor``, ``ecdh_sect283k1_plain`` and ``ecdh_sect283k1_cofactor``, checked against OpenSSL
   * - R8
     - A descriptor prefetch shared the read channel with the running job's
       operand loads, and a host key write collided with the job's key read, so
       secret-scalar cycle counts moved with other traffic.
     - medium
     - Prefetch only when the engine is idle or inside the job's quiet window,
       with job traffic first. Job key reads have priority over host and
       secure-port writes.
     - Top-level ``cycles_constant_short`` and, in ``make test-top-long``, ``cycles_constant_200`` with key-window writes and another ring's doorbells during the jobs
   * - R9
     - POINT_MUL had no input checks, so an order-4 point on sect283k1 was
       accepted and its output reveals k mod 4.
     - medium
     - Range, on-curve, x != 0 and h*P != O checks before the ladder.
     - Top-level ``pmul_invalid_points`` (order-4 point on sect283k1 gives POINT_INVALID)
   * - S1
     - A key load or curve load refused for ownership or permission zeroized
       another ring's slot or invalidated a shared curve entry.
     - high
     - A request refused for ownership, state or permission changes nothing.
       A curve entry is written only when every check of the load has passed.
     - Top-level ``curve_load_no_perm`` and ``key_window_ownership``, and the key-store unit test of a refused foreign-ring write
   * - S2
     - VERIFY checked only the ranges of the public key, so a small-order key
       on sect163k1 made a forged signature pass about half the time.
     - high
     - VERIFY runs the VALIDATE checks on the public key first and ends with
       POINT_INVALID when one fails.
     - Top-level ``verify_small_order_key``, which builds signatures with an even u2 for an order-2 key on sect163k1 and expects POINT_INVALID
   * - S3
     - A slot key longer than the curve order lost its top bits in the
       fixed-length ladder and returned a wrong point with status OK.
     - high
     - Every Weierstrass scalar is compared with n in constant time before
       blinding. A slot key of n or more ends with KEY_ERROR, and a scalar from
       memory with SCALAR_RANGE.
     - Top-level ``pmul_scalar_edges`` (scalars n and n + 1 from a slot give KEY_ERROR and from memory give SCALAR_RANGE)
   * - S4
     - A job reading a slot in the middle of a secure-port reload got part of
       each key, or waited without bound for the load to finish.
     - high
     - An accepted load invalidates the slot at its first beat and validates
       it after its last. A job that reads a slot under load ends at once with
       KEY_ERROR.
     - Top-level ``key_loading_slot``, and the key-store unit test of a job read during a secure-port load

3. Findings on the Long-Integer Extension
=========================================

The findings on the long-integer extension are listed in the table below,
with the fix taken into the specification and the test or run that covers
each as the project stands. Top-level cases of the long-integer programs run
in ``make test-top-long-int``, and CI runs all but the longest of them
(``make test-top-long-int-ci`` and the coverage runs).

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - R10
     - A modular exponentiation that took its exponent from a key slot and
       its modulus from the descriptor was run with m = N^2, b = 1 + N and a
       P-256 key in the slot. It returned 1 + d*N without a tag, so
       d = (y - 1)/N. The same job on an RSA key returned p, and FFDH under a
       host-chosen prime p' with a smooth p' - 1 gave x by Pohlig-Hellman.
     - high
     - Partial. Every slot carries a kind, a binding and a span field. An
       elliptic-curve job reads only an EC slot bound to its curve entry,
       and a CURVE_LOAD of an entry that a valid EC slot is bound to ends
       with CURVE_ERROR, at admission or at its commit (Lanzhou-PKA
       Interface Specification, sections Slot Metadata and Commit Rule).
       MODEXP reads no slot and takes its exponent from memory only. Open:
       RSA keys that carry their own n (or p and q) and e, and FFDH keys
       bound to a named group, come with the RSA and FFDH programs.
     - Partial. ``modexp_ignored_fields``, whose MODEXP and MODEXP_PUB jobs
       set KEY_IN_SLOT on a slot key and are predicted from the exponent at
       in2. The cases of Lanzhou-PKA Top-Level Tests, section Key Objects,
       for an EC key on another entry, a slot of another kind, the binding
       written by KEYGEN and CURVE_LOAD over a bound entry or during the
       commit of a bound slot. Open: the N^2 job on an RSA key and FFDH
       under a host-chosen prime, which no program of this revision can
       run.
   * - R11
     - Spans had no boundaries. A wrong public block or a span start off by
       one read words of two keys, failed the release check and zeroized both
       keys. A span sized by H = ceil(bits(p)/64) could not hold a q longer
       than p.
     - medium
     - Partial. Every slot carries the kind, the binding and the span field
       that a span needs, so a head can carry its kind and length and a
       continuation slot can name its head. Open: the span rules (no wrap
       past slot 63, every slot checked before use), n computed as p*q, e
       taken from the key and H from the longer of p and q come with the
       RSA and FFDH programs.
     - Partial. The KEY_CMD and secure-port cases of Lanzhou-PKA Top-Level
       Tests, section Key Objects, write every kind with its binding and
       span field. Open: no case reads a span, because no program of this
       revision does.
   * - R12
     - Tags were lost on RSA_CRT intermediates. Values mod p are products and
       lost the tag, and the modulus buffer holding p had none, so one wrong
       store region gave m1 or R^2 mod p, and gcd(m1^e - c, n) = p.
     - medium
     - Tags pass through products, modulus contexts and window-chosen
       operands, and only the release step clears one, after its check. The
       modulus buffer and the accumulators are scrubbed at the end of every
       long job and belong to the key-isolation proof.
     - Tag rules in ``make test-bn``, through the tag input of the transfer
       port: a tagged B of LMUL, tags from an exponent word through LWSEL and
       LMULW (planted bug M35 is killed there), the error flag of LBIT on a
       tagged word, and the bnmem scrub of every word and tag. Refused and
       zeroed tagged stores in ``make test-dma`` (``long_store_tagged``,
       ``long_store_lookup``, ``long_tag_after_lookup``). The RTL does not clear the multiplier's
       modulus buffer, context tags or accumulators at the scrub
       (Lanzhou-PKA Architecture, section Stops and Scrub), so that part of
       the fix is not built. No key-isolation proof includes bnmem or the
       modulus buffer yet.
   * - R13
     - RSA without CRT released its result unchecked. A fault that forces one
       window to zero gives b^(d - w*16^i), and about 512 faulted runs give d.
     - medium
     - The RSA_PRIV key holds e, y^e = b is checked before the store, and the
       exponent is blinded as d + r*(e*d - 1). MODEXP, whose exponent the
       host holds, has no release check, as the specification states.
     - None yet. RSA_PRIV and RSA_CRT belong to the later stage, which is
       not built.
   * - R14
     - The budgets left out R^2 mod m, which takes about a quarter of an
       RSA-2048 public job where under 2 % had been assumed, the FULL_CHECK
       exponentiation and the drain between dependent products.
     - low
     - The budget tables of Lanzhou-PKA Architecture, section Long-Integer
       Budgets, count all three. R^2 mod m is planned at about 29 % of an
       RSA-2048 public job.
     - The drains of dependent products are measured by
       ``make test-gfpmul-long``. No job total is measured against the
       budgets. The top-level cases ``modexp_pub_<bits>`` and
       ``modexp_<bits>`` print the record and port count of each job, and
       ``make test-seq-modexp`` prints counts for its own model of the
       memory port, but none of these is compared with a budget or recorded.

4. Findings of the Code Review of the Long-Integer Stage
========================================================

The RTL and testbench of the first long-integer stage were read against the
architecture and the specification after they were built. The findings are
listed in the table below with the change made and the test that covers
each. Unlike those of sections 2 and 3, these are faults of the built
design or of its tests, and each covering test was run on the changed RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covering test or run
   * - C1
     - A flush in the cycle in which the head of the ``lzp_bn`` queue starts
       dropped the head while it still ran, and a one-cycle flush
       underflowed the queue count, after which the unit ran stale entries.
       Only the sequencer's one-cycle delay of the flush hid it.
     - medium
     - While the flush is high the unit starts nothing and drops every
       instruction that has not started. What has started finishes, a
       product taken by the feed or the multiplier included.
     - ``make test-bn``: a flush in the start cycle of every instruction
       class, held and for one cycle, and as the multiplier takes a product
   * - C2
     - A fetch of A that missed the feed's two-word cache while B was read
       from the same bank got B's data. The sticky error flag was seen by
       the sequencer only on its first rise, so a later occurrence ended no
       job.
     - high
     - A is prefetched in rows of q*M, which read nothing, least recently
       served product first and ahead of result writes. A plain product
       holds all of its A before it starts. No fetch waits, and the error
       output is removed.
     - ``make test-bn``: plain products with A in the bank of B, four
       products in two contexts, random streams of 80 products. Proofs
       ``bn_feed`` and ``bn_feed_data`` of ``make formal-bn``
   * - C3
     - The tag lookup of a span walked every offset of the 512-bit tag
       vector at a variable index, six times in the decode, and sat on the
       unit's worst path.
     - low
     - Lookups beside bnmem from a tag summary per region and the words of
       the two end regions, fed from registers. ``make synth-unit
       UNIT=lzp_bn`` went from 47,809 to 40,310 cells.
     - ``make test-bn``: span tag lookups over 309 spans at region, bank
       and end edges
   * - C4
     - The span port of ``lzp_bn`` was tied off at the top, so a long store
       read every word of its area twice, once for its tags and once for
       its data.
     - low
     - ``lzp_dma`` looks up the tags of the whole area at the span port
       before AW and reads each word once.
     - ``make test-dma``: ``long_store_lookup``, ``long_tag_after_lookup``,
       ``long_store_tagged``, and the one-lookup and one-read checks of
       every long case
   * - C5
     - ``lzp_dma_write`` allowed 8 writes outstanding, twice the
       specification's limit of 4, and its rule of reserving room for two
       bursts would have held back a record, a split store and a store at a
       limit of 4.
     - medium
     - The limit is ``Cfg.MaxWritesInFlight`` (4), and a write waits only
       for the room of the bursts it needs.
     - ``make test-dma``: ``write_limit``, ``write_limit_whole`` and
       ``write_limit_mixed``; ``port_writes_bound`` in every top-level case
   * - C6
     - Logic computed and never used: the signal ``fault`` of ``lzp_bn``,
       sinks that hid used signals in ``lzp_bn`` and ``lzp_bn_exec``, and
       the store ring register of ``lzp_dma_write``.
     - low
     - Removed.
     - ``make lint`` with Verilator's unused-signal warnings on
   * - C7
     - ``lzp_gfpmul_long`` held about 800 lines of logic, past the house
       limit of about 600.
     - low
     - Split into modules for the contexts and modulus buffer, the lanes
       and row stages, the accumulators, the quotient digit and the final
       pass, with the behaviour at the ports unchanged.
     - ``make test-gfpmul-long`` with the same periods and drains, and
       ``make test-seq-modexp`` with the same counts
   * - C8
     - The memory model answered a whole burst with one response, so no
       case gave one bad beat among good ones in a long transfer.
     - medium
     - The model answers a chosen read beat and a chosen write burst with
       SLVERR or DECERR. Four cases at 2,048 bits put the error on a middle
       beat of a long load and on the B response of each burst of a split
       long store.
     - Top-level ``modexp_bus_error_beat_slverr``,
       ``modexp_bus_error_beat_decerr``, ``modexp_bus_error_burst_slverr``
       and ``modexp_bus_error_burst_decerr``
   * - C9
     - Every long job of the stress scenario failed its length check,
       because the scenario placed no operands, so aborts, ring resets,
       zeroization, QUIESCE, bus errors and entropy time-outs never met a
       long job that ran.
     - medium
     - The scenario places MODEXP_PUB and MODEXP jobs with real operands of
       256 to 512 bits (1,024 in the long cases) across rings, lands stops,
       bus errors and entropy outages on them, and checks each result
       against the model and OpenSSL, every burst, every W strobe and the
       scrub time.
     - Top-level ``stress_short_1`` to ``stress_short_3`` (CI) and
       ``stress_long_1`` to ``stress_long_3`` (``make test-top-long``)
   * - C10
     - No cover point counted OPERAND_INVALID, LENGTH_ERROR or the long
       opcodes, and the coverage report counted whatever points appeared in
       its data, so a point lost from the build would have passed unseen.
     - low
     - Cover points for both status codes, MODEXP_PUB, MODEXP with and
       without PRIME and the reserved opcodes. The report fails on a
       declared point without a count and on a counted point that is not
       declared.
     - ``make coverage``: 108 of 108 cover points
