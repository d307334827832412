<!-- =================================================================     README.md : engine overview, make targets and results
     ======================================================================== -->

# Lanzhou-PKA

The releases of the block are listed in the table below. The delivered
repository carries branch `main` only and no tags, so a release is named by
its commit. This tree adds the first long-integer stage (MODEXP_PUB and
MODEXP) to release 1.0.0.

| Version | VERSION register | Commit |
|---|---|---|
| 1.0.0 | 0x00010000 | `dc5c354` |
| first long-integer stage, not released | 0x00010100 | this tree |

Lanzhou-PKA is a dual-field elliptic-curve public-key engine written in
SystemVerilog for one 384 MHz clock on the ASAP7 PDK, with modular
exponentiation for moduli of 256 to 4,096 bits on its prime multiplier. Host software places
64-byte job descriptors in up to 16 rings in host memory and rings a
doorbell. The engine picks a ring by weighted round-robin, fetches the
descriptor over a 128-bit AXI4 manager port, runs one microcode program on
its arithmetic datapath, stores the results and writes a 16-byte completion
record into the ring's completion ring. Curves are run-time data in a
16-entry curve table, and keys live in 64 write-only key slots.

The interface (ports, registers, descriptors, statuses and every rule a
testbench needs) is specified in the Lanzhou-PKA Interface Specification. The
documents and the files that hold them are listed in the table below.

| Document | File |
|---|---|
| Lanzhou-PKA Interface Specification | `doc/interface.rst` |
| Lanzhou-PKA Architecture | `doc/architecture.rst` |
| Design Review Findings | `doc/design_review.rst` |
| Lanzhou-PKA Top-Level Tests | `doc/testplan.rst` |
| Lanzhou-PKA Top Testbench | `dv/top/README.rst` |
| Lanzhou-PKA RTL Coverage | `dv/coverage/README.rst` |
| Planted Bugs | `dv/mutants/README.rst` |
| Lanzhou-PKA Formal Proofs | `formal/README.rst` |
| Ring Protocol Models | `model/README.rst` |
| Lanzhou-PKA Layout | `doc/layout.rst` |
| Tools of the Project | `tools/README.rst` |

The register header for software is `sw/lzp_regs.h`.

## 1. Block diagram

```
  AXI4-Lite sub            AXI4 manager (128-bit)                irq_o
       |                          |                                ^
  +----v------------+   fetch / completion   +---------+           |
  |    lzp_host     |<---------------------->| lzp_dma |      (lzp_host)
  | registers, 16   |                        +---------+
  | rings, WRR,     |                          ^     | loads
  | coalescing      |                   stores |     v
  +-----------------+                        +------------------+
     | key window  | jobs, status            |     lzp_rf       |
     v             v                         | 32 x 576, 2R1W   |
  +--------------+  +----------------------+ | forwarding       |
  | lzp_keystore |->|       lzp_seq        |>+------------------+
  | 64 x 576     |  | ROM, issue, scalars  |      | 2 reads   ^ 1 write
  +--------------+  +----------------------+      v           |
     ^ secure key        | dispatch   +-----------+-----------+------------+
     | load port         +----------->| gf2mul  gfpmul  alu  inv  rand  curvetab
                         |            +------------------------------------+
                         | long          ^ long products   ^ entropy port
                         v instructions  v
                      +-------------------------+ long loads and stores
                      | lzp_bn  512 x 256 bnmem |<----------> lzp_dma
                      +-------------------------+
```

## 2. Features

Every line below is exercised by `make test` on the design as it stands.

- Register port with the whole register map of 16 rings, doorbells,
  weighted round-robin selection, descriptor prefetch, completion records
  with phase bit, interrupt coalescing by count and timeout, per-ring abort
  with flush, ring reset with drain, halt on a completion write error, and
  quiesce.
- AXI4 manager with any byte alignment, big- or little-endian operands,
  4 KiB burst splits, up to 8 reads in flight, and SLVERR and DECERR ending a
  job with a status after every transaction has drained.
- 64 key slots with owner ring and slot states, a write-only key window, the
  secure key load port, zeroization on command, ring reset and fault, and a
  scrub after reset.
- Typed key slots: a kind, a binding and a span length beside every slot,
  written with the key by KEY_CMD, the first beat of the secure port and
  KEYGEN, and cleared with it. An elliptic-curve scalar is bound to its
  curve entry, so a job on another entry ends with KEY_ERROR, and a
  CURVE_LOAD of an entry that a valid key is bound to ends with CURVE_ERROR.
- Curve table of 16 entries. CURVE_LOAD of binary, prime Weierstrass and
  Montgomery curves computes and checks R^2 mod p and n, -p^-1 and -n^-1
  mod 2^64, sqrt(b), the fold count, the draw candidate counts and the ladder
  length, and refuses a curve with n*G != O, a singular prime curve
  (4a^3 + 27b^2 = 0) or a Montgomery curve with A^2 = 4.
- Programs on binary and prime Weierstrass curves: KEYGEN, VALIDATE, ECDH in
  plain and cofactor modes, SIGN, VERIFY and POINT_MUL, and X25519 on the
  Montgomery curve. Secret-scalar programs check the scalar against n, blind
  it with a 64-bit random multiple of h*n, randomize the projective start
  point and check the result on the curve before it is released. Binary
  curves use the x-only Lopez-Dahab ladder (12 cycles a step on sect163k1).
  Prime curves whose group order is prime to 6 use the co-Z Montgomery
  ladder, with its last 67 steps on the complete XZ ladder, and the other
  prime curves the XZ ladder throughout. The instruction sequence does not
  depend on the scalar or key, which the tests check through equal cycle
  counts only.
- VERIFY by one joint double-scalar pass over u1 and u2 (Jacobian
  coordinates on prime curves, Lopez-Dahab on binary curves), with public
  branches for every exceptional case and a final compare without
  inversion.
- Datapath: 192-bit hybrid Karatsuba binary multiplier with programmable
  trinomial and pentanomial reduction for m from 113 to 571, word-serial
  Montgomery multiplier for odd moduli up to 576 bits, 576-bit modular ALU,
  constant-time inverter (binary extended Euclid in 2m steps, prime
  divsteps), entropy unit with rejection sampling and blinding.
- Long-integer programs for odd moduli of 256 to 4,096 bits, with operands
  at any byte address in either byte order: MODEXP_PUB by the left-to-right
  binary method with branches on the public exponent bits, and MODEXP by
  fixed 4-bit windows with one instruction sequence for each length pair,
  its exponent blinded by r*(m - 1) with a 64-bit random r when PRIME is set.
  The engine checks the lengths and inputs in a fixed order, computes
  -m^-1 mod 2^64 and R^2 mod m for every job, and scrubs bnmem, the modulus
  buffer and the multiplier's accumulators at the end of every long job.
- Long-integer unit `lzp_bn`: 512 words of 256 bits in two RAM banks with a
  secret tag per word, long add, subtract, conditional subtract, compare,
  copy, doubling and zero test, the exponent cursor with its window's table
  address, and the feed of the Montgomery multiplier's long mode (products of 4 to 64 words, plain
  products of up to 32 words, a 4,096-bit modulus buffer of two contexts,
  two products interleaved on the one partial-product array). `lzp_dma`
  moves operands of up to 512 bytes between memory and bnmem in bursts of up
  to 33 beats.
- Built and unit-tested for the key programs, but not yet used by any
  program: DMA transfers with a length and offset set by the sequencer and
  tagged key loads (`make test-dma`), tagged multi-word draws (RN_LBITS,
  `make test-rand`), span checks and span reads and writes of the key store
  (KS_SPAN, KS_SPANW, `make test-keystore`), and the key operations of
  `lzp_bn` (BN_LGRP from the generated table of the six named FFDH groups,
  BN_LKEY, BN_LKOUT, BN_LREL, `make test-bn`). The key streams between the
  key store and `lzp_bn` are tied off in `lzp_top`.

## 3. Build and test

The test command, which CI runs, is:

```
make -k -j$(nproc) -Otarget ci
```

`make ci` runs `lint`, `elab`, `formal-ci`, `mutants-ci`, `coverage` and the
CI share of the simulator's tests (`test-top-stress-ci`, `test-top-long-ci`,
`test-seq-rtl`, `test-seq-long`, `test-top-long-int-ci`, `test-const-ci` and
`test-coz-ladder`) from the table
below in one make call, so that all of them share the job slots of make's
job server, one for each core. `-Otarget` prints each target's output in one
piece when it ends. The top-level and constant-count cases, the coverage
runs and the planted bugs take their slots from the same server, and the
longest jobs start first. `.ci/run` installs the packages that the harnesses
need, runs the command and ends with its wall time and the CPU time of
everything it ran, followed by the sum of every test's closing line as
`ci: N passed, M failed`.

CI runs each case at most once. The coverage build is built with
assertions, and a failing case fails `make coverage`, so the unit tests (but
`test-seq-long` and `test-seq-rtl`), the default top-level cases (but the
three short random stress cases) and the shorter long-integer cases run only
there, under Verilator. The simulator runs the rest: the short stress cases
(`test-top-stress-ci`), the sequencer's cases on the RTL datapath
(`test-seq-rtl`), the long top-level cases, the sequencer's P-384 and P-521
cases, the longer long-integer cases, the constant-count pairs and the test
of every planted bug that runs. The unit tests and the default cases run
under the simulator at each release.

A `make ci` run with every recipe line timed (on an idle machine, before
the split above) took 222 CPU-minutes. The coverage runs of `test-seq-rtl`
took 54 of them and the three short stress cases about 19, and in that run
neither reached a line, branch or cover point that no other coverage run
reached (the report over the other runs gave the same 97.9 % and 98.5 %,
and each stress case's counter file had no point of its own), so both moved
to the simulator.

The planted-bug rows of CI are those of the units whose RTL has changed
since the last full run of the table, recorded in
`dv/mutants/baseline.txt` (Planted Bugs, section Runs). The equivalence
proof of `dv/mutants/proved.tsv` runs only with its row.

What CI leaves out is held by the targets listed in the table below.
`make release-checks` runs it all at every release, and the results are
recorded in section 4.

| Left out of CI | Target |
|---|---|
| Every unit test and the default top-level cases under the simulator | `make test` (`test-top`, `test-<unit>`) |
| The long random stress cases (`stress_long_1` to `stress_long_3`), the P-521 scalar edges (`scalar_edges_secp521r1_*`), the 200-job `cycles_constant_200` and the P-521 figures but SIGN (`cycles_prime_ops_secp521r1`, `cycles_ecdh_keygen_secp521r1`, `cycles_verify_secp521r1`), which `TOP_LONG_CI_OUT` in `dv/top/top.mk` names | `make test-top-long` |
| The longest long-integer cases: the six of `LONG_INT_SLOW` (MODEXP_PUB at 3,072 and 4,096 bits, MODEXP at 2,048, 3,072 and 4,096 bits) and `modexp_corner_values` | `make test-top-long-int-full` |
| The equal-count pairs beyond one per program class: every pair of sect283k1, x^233 + x^159 + 1, sect571r1, P-256, P-384 and P-521 | `make test-const` (2 jobs), `make test-const-full` (200 jobs), `make test-const-p521` (P-521 alone) |
| The two MODEXP pairs at 200 jobs | `make test-const-long-int` |
| The planted-bug rows of units unchanged since the last full run | `make mutants` |
| The equivalence proof of planted bug M21 when its row does not run | `make formal`, `make mutants` |

After `make mutants` has passed, `make mutants-record` writes
`dv/mutants/baseline.txt` again, and the new record is committed with the
release.

The make targets are listed in the table below.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation and synthesis builds, the formatter's check of every RTL file against `lint/verible.flags`, and `make groups-check` |
| `make groups` | `rtl/lzp_bn_groups.sv`, the FFDH group table, written by `sw/gen_groups.py` from the primes of the installed OpenSSL |
| `make groups-check` | the generator's table in the build folder, which must equal the committed `rtl/lzp_bn_groups.sv` (needs the `openssl` binary, no network) |
| `make test` | every unit test (the sequencer's P-384 and P-521 cases in a test of their own, `test-seq-long`) and the top-level tests under the simulator (`SIMULATOR=verilator` for Verilator): `test-top` (default cases), `test-top-long` (the P-521 SIGN target, the 200-job sect163k1 case, the wrap of the ring indices, the long corner, fault, stress and cycle-figure cases, and the lowest-latency searches for 8 reads), `test-coz-ladder` (the model check of the co-Z hand-over), `test-const` (equal cycle counts, Lanzhou-PKA Top Testbench, section Equal Cycle Counts: sect163k1 at 200 jobs and every other pair at 2) and `test-top-long-int` (the long-integer cases but the six largest, and the two MODEXP equal-count pairs at 2 jobs, Lanzhou-PKA Top Testbench, section Long-Integer Cases) |
| `make test-top-long-ci` | the cases of `make test-top-long` but those of `TOP_LONG_CI_OUT` (in CI) |
| `make test-top-long-int-ci` | the long-integer cases that `make coverage` leaves out but the longest, and the two MODEXP pairs at 2 jobs (in CI) |
| `make test-const-ci` | one equal-count pair of each program class: the five sect163k1 programs at 200 jobs, the five secp128r2 programs and X25519 at 2 jobs (in CI) |
| `make elab` | the synthesis tool's elaboration check (no latch, loop, undriven or multiply driven net) |
| `make formal` | SymbiYosys proofs of ring order and key isolation at 2 rings and 4 slots and at full size, and the equivalence proof of one planted bug (Lanzhou-PKA Formal Proofs) |
| `make formal-ci` | the proofs of `make formal` but the planted-bug proof (in CI) |
| `make mutants` | every row of the planted-bug table in `dv/mutants/mutants.tsv` against the units' tests, each row in its own copy of the tree and stopped at its first failing check, and the verdicts once the proof of `dv/mutants/proved.tsv` has run (outside CI) |
| `make mutants-ci` | the rows of `make mutants` of the units in `dv/mutants/enabled.txt` whose RTL has changed since the record in `dv/mutants/baseline.txt`, with the proof only for a row that runs, and every other row reported as not run (in CI). `make mutants-list` prints the rows it would run |
| `make mutants-record` | `dv/mutants/baseline.txt` from the last `make mutants`, which must have run every row and passed (outside CI) |
| `make coverage` | line and branch coverage of the RTL over every unit test but `test-seq-long` and `test-seq-rtl`, the default top-level cases but the three short stress cases, and the shorter long-integer cases under Verilator, and the testbench's cover points |
| `make test-top-stress-ci` | the three short random stress cases (`stress_short_1` to `stress_short_3`) under the simulator (in CI) |
| `make release-checks` | what the first table holds, in one call: every unit test, `test-top`, `test-top-long`, `test-top-long-int-full` without its pairs, `test-const-full`, `test-const-long-int` and `mutants` (outside CI) |
| `make test-const-full` | every curve and secret-scalar program at 200 jobs (outside CI) |
| `make test-top-long-int-full` | every long-integer case, the six of `LONG_INT_SLOW` in `dv/top/top.mk` included (MODEXP_PUB at 3,072 and 4,096 bits, MODEXP at 2,048, 3,072 and 4,096 bits), and the two MODEXP pairs at 2 jobs (outside CI) |
| `make test-const-long-int` | the two MODEXP equal-count pairs at 2,048 bits, with and without PRIME, at 200 jobs each (outside CI) |
| `make test-const-p521` | the four P-521 pairs of `make test-const-full` alone, 200 jobs each in 8 processes (outside CI) |
| `make synth` | synthesis of the whole design at the ASAP7 slow corner, failing where the clock is missed |
| `make pnr` | layout of every unit at both corners, equivalence of each routed netlist and the figures of every unit (outside CI, Lanzhou-PKA Layout) |
| `make pnr-top` | layout of `lzp_top` as one flat block with its RAM macros at both corners, on to the merged GDS, equivalence of the routed netlist and its figures (outside CI, Lanzhou-PKA Layout) |
| `make gate` | the synthesized top through reset from unknown state, and one top-level case on it, after `make synth` if its netlist is missing or older than the RTL (outside CI) |
| `make model` | the Murphi model of the ring protocol (outside CI, needs rumur, which `.ci/run` does not install) |

The three sequencer tests (`test-seq`, `test-seq-long` and `test-seq-rtl`)
run their cases as parts, one process each, after one build, so that make
runs them side by side. A part is run alone as `make test-seq-rtl.<part>`
(for example `make test-seq-rtl.jitter`), and the parts are listed in
`dv/unit/seq/unit.mk`. `make test-seq-modexp` runs MODEXP_PUB and MODEXP on
the sequencer with `lzp_bn` and the multiplier as RTL, and
`make test-seq-modexp SEQ_MODEXP_ARGS=+large=1` runs MODEXP at 2,048 bits with
PRIME and the 4,096-bit jobs in place of its other cases (outside CI).

One unit test is run as `make test-<unit>` (for example `make test-alu`),
and one top-level case as given in Lanzhou-PKA Top Testbench, section
Running. The harnesses need OpenSSL's libcrypto (`libssl-dev`), and
`.ci/run` installs it. `make test-bn` and `make test-seq-modexp` need GMP
(`libgmp-dev`) as well. The tools behind each target and their versions are
listed in Tools of the Project, in `tools/`.

## 4. Measured results

The figures below were measured on the design as it stands. Cycle counts
are taken at the ports by the top-level testbench, from the doorbell write's
B response to the completion record write's B response, on an idle engine
with a memory latency of 10 cycles. The synthesis, layout and gate-level
rows were measured on the RTL, constraints and layout settings of commit
ca9f72a (Lanzhou-PKA Layout, section Units and Sizes).

| Figure | Target | Measured | Make target |
|---|---|---|---|
| sect163k1 POINT_MUL | at most 4,000 cycles | 3,453 | `make test-top` (`cycles_pmul_sect163k1`) |
| sect571r1 POINT_MUL | at most 60,000 cycles | 35,946 | `make test-top` (`cycles_pmul_sect571r1`) |
| P-256 SIGN | at most 70,000 cycles | 50,274 | `make test-top` (`cycles_ecdsa_secp256r1`) |
| P-256 VERIFY | at most 90,000 cycles | 48,942 | `make test-top` (`cycles_ecdsa_secp256r1`) |
| P-521 SIGN | at most 550,000 cycles | 394,691 | `make test-top-long` (`cycles_sign_secp521r1`) |
| Equal counts over 200 scalars and keys | every curve and secret-scalar operation | one record count and one port count in each of the 38 pairs run at 200 jobs (every program on sect163k1, sect283k1, x^233 + x^159 + 1, sect571r1, secp128r2, P-256, P-384, P-521 and Curve25519, listed in Lanzhou-PKA Top Testbench, section Equal Cycle Counts). P-521: KEYGEN 389,877, SIGN 394,691, POINT_MUL 390,144 and ECDH 390,134 at the ports | `make test-const-ci` (CI: the five sect163k1 pairs at 200, secp128r2 and X25519 at 2), `make test-const` (every pair, sect163k1 at 200 and the others at 2), `make test-const-full`, `make test-const-p521` (P-521) |
| sect163k1 ladder step | 12 to 13 cycles | 12 | `make test-seq-rtl` |
| Clock, whole design, ASAP7 slow corner | 384 MHz | met with 1 ps to spare by the synthesis estimate (687,726 cells, 95,800 of them registers), which assumes that layout buffers nets of high fanout. The whole-block layout below meets it after routing | `make synth`, `make pnr-top` |
| Layout, every unit at both corners | 384 MHz, every net routed, no DRC violation, no negative setup or hold slack, routed netlist equal to its RTL | 12 of 12 units pass at full size, with the equivalence report of each routed netlist kept and read by the report script. `lzp_bn` is laid out with a hold margin of 20 ps (Lanzhou-PKA Layout, sections Layout Settings and Results) | `make pnr-unit-U` for each unit, then `make pnr-report` |
| Layout, whole block at both corners | the same | passes with a 30 ps hold margin: die 626.4 um by 626.4 um, 976,810 cells, the 34 macros included, at 36.4 % utilization, every net routed, no router DRC violation, setup slack 101.2 ps (WC) and 618.6 ps (BC), hold slack 41.6 ps (WC) and 21.3 ps (BC), routed netlist equal to its RTL (pass x, 856 s), layout 17.3 minutes with `PNR_CORES=4` (Lanzhou-PKA Layout, section Whole Block) | `make pnr-top`, `make pnr-report-top` |
| Gate-level checks of the synthesized top | reset from unknown state with every control output known, one top-level case | both pass on the netlist of `make synth` (`ecdh_sect163k1_plain`, 32,975 cycles) | `make gate` |
| RTL line and branch coverage, cover points | 90 % each, every cover point | 97.9 % of lines and 98.5 % of branches over every unit test but `test-seq-long` and `test-seq-rtl`, the default top-level cases but the three short stress cases, and the shorter long-integer cases, 108 of 108 cover points reached and none excluded, in the final `.ci/run` of this tree (`lzp_bn` 99.7 % of lines, `lzp_bn_feed` 99.6 %, the modules of the long mode 75.7 % (`lzp_gfpmul_long_context`) to 98.1 %) | `make coverage` (in `.ci/run`) |
| Ring-protocol model | no violation | none in 4 runs (5.5 million states in the largest, 3.5 minutes with two runs at a time), run after the doorbell rule was added. The model moves PROD only forward within the free space | `make model` |
| Formal proofs | pass | 7 of 7: 6 unbounded at 2 rings and 4 slots or at full size, and the equivalence proof of planted bug M21 | `make formal` |
| Planted bugs | every row killed, at most 2 waived | 39 rows in one full `.ci/run`: 37 killed, M21 proved equivalent (`dv/mutants/proved.tsv`), M30 waived (`dv/mutants/waivers.tsv`). The five rows of the host unit (M05, M06, M12, M14 and M18) were killed in that run by a `test-host` that failed without them too (see the coverage row), and were run again after its correction: all five killed, M18 by the reset value of COAL_CNT in `reset_values` | `make mutants-ci` of the release CI (the full table, before CI ran only the rows of changed units), `make mutants-ci MUTANT_ONLY="M05 M06 M12 M14 M18"` |

The counts of every program at the ports are listed in the table below. VERIFY counts depend on the bits of u1 and u2.

| Curve | KEYGEN | SIGN | ECDH (plain) | VERIFY | Make target |
|---|---|---|---|---|---|
| sect163k1 | 3,484 | 5,119 | 6,190 | 12,386 | `make test-top` (VERIFY: `cycles_verify_binary`), `make test-const` |
| sect283k1 | 9,250 | 11,953 | 17,646 | 30,360 | `make test-top` (VERIFY: `cycles_verify_binary`), `make test-const` |
| sect571r1 | 35,849 | 41,086 | 70,212 | 112,055 | `make test-top` (VERIFY: `cycles_verify_binary`), `make test-const` |
| P-256 | 47,823 | 50,274 | 47,878 | 48,942 | `make test-top` (VERIFY: `cycles_ecdsa_secp256r1`) |
| P-384 | 146,673 | 150,283 | 146,770 | 178,781 | `make test-top-long` (`cycles_secp384r1`) |
| P-521 | 389,877 | 394,691 | 390,134 | 524,710 | `make test-top-long` (`cycles_prime_ops_secp521r1`, `cycles_verify_secp521r1`) |
| secp128r2 | 20,050 | 21,350 | 38,550 | | `make test-const` |
| Curve25519 (X25519) | | | 41,103 | | `make test-const` |

The per-operation cycle counts of every program, measured by the sequencer
test, are listed in Lanzhou-PKA Architecture, section Measured Figures, and
the per-unit layout figures in Lanzhou-PKA Layout, section Results.

The figures of the long-integer path are listed in the table below. The
requirements set no cycle target for its programs, and the product period
is the target of the long mode's plan. The job counts are those of one job
of the named case, at the ports (record count in parentheses), printed by
the case with `+verbose` (Lanzhou-PKA Top Testbench, section Running).

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Long product period, back to back | at most C(s) = 2s * ceil(s/4) cycles for s >= 16, and at s = 8 with two contexts interleaved | s = 8 (two contexts): 31.81 cycles against 32. s = 16: 127.60 against 128. s = 32: 511.20 against 512. s = 64: 2,044.00 against 2,048 | `make test-gfpmul-long` |
| Dependent long products | no target | C(s) plus 14.8, 17.8 and 25.7 cycles a product at s = 16, 32 and 64 | `make test-gfpmul-long` |
| RSA-2048 public, e = 65537 | no target | 15,515 (15,481) | `make test-top-long-int` (`modexp_pub_2048`, first job) |
| MODEXP 2,048 bits, 2,048-bit exponent | no target | 1,388,987 (1,388,953) | `make test-top-long-int-ci` (`const_modexp_2048`) |
| MODEXP 2,048 bits with PRIME | no target | 1,432,395 (1,432,361) | `make test-top-long-int-ci` (`const_modexp_2048_prime`) |
| MODEXP 4,096 bits, 4,096-bit exponent | no target | 10,702,419 (10,702,385) | `make test-top-long-int-full` (`modexp_4096_exp_full`) |
| MODEXP 4,096 bits with PRIME, 4,096-bit exponent | no target | 10,869,911 (10,869,877) | `make test-top-long-int-full` (`modexp_4096`, second job) |
| Equal counts of MODEXP over 200 bases, moduli and exponents | one count for each length pair and PRIME setting | met at 2,048 bits: one record count and one port count over 200 jobs in each PRIME setting on this tree's RTL, 1,388,953 and 1,388,987 without PRIME and 1,432,361 and 1,432,395 with it, each pair in 8 processes of 25 jobs. Other lengths run 2 jobs or, at 4,096 bits, the jobs of their cases | `make test-const-long-int CONST_SLICES=8` (200 jobs), `make test-top-long-int-ci` (2 jobs) |
| sect163k1 POINT_MUL right after a long job | at most 3,453 cycles | 3,453 (3,419) | `make test-top-long-int` (`modexp_then_point_mul`) |
| Synthesis of the long-integer units at 384 MHz | met | `lzp_bn` 50,701 cells (9,578 registers) with 81 ps to spare, `lzp_gfpmul` 222,371 cells (35,858 registers) with 20 ps, `lzp_dma` 39,499 cells (6,297 registers) with 23 ps, `lzp_seq` 27,435 cells (3,498 registers) with 32 ps, `lzp_rand` 14,869 cells (3,706 registers) with 13 ps and `lzp_keystore` 27,164 cells (4,096 registers) with 19 ps | `make synth-unit UNIT=U` |
| Layout of `lzp_bn` at both corners | as for every unit | passes with a hold margin of 20 ps: 74,732 cells, setup slack 368.8 ps (WC) and 799.1 ps (BC), hold slack 39.4 ps and 7.7 ps, every net routed, no DRC violation, routed netlist equal to its RTL (Lanzhou-PKA Layout, section Results) | `make pnr-unit-bn` |

The RSA-2048 public and 4,096-bit rows were measured on the RTL before this
tree. Its long store now checks its tags in one lookup, which shortens a job
by up to about 17 cycles, as the 2,048-bit MODEXP rows show (6 cycles).
The six cases that CI leaves out (`LONG_INT_SLOW`) passed on the RTL before this tree, each
run alone with `+verbose` by the binary of `make test-top-long-int-full`.
That target was not run as one call.

## 5. Known issues

Every line below is a missed target, a feature not yet built, a test not yet
written or a weakness found by a probe or by reasoning. Failing tests are
listed in `dv/top/known_issues.txt`, which the test target reads so that a
listed failure does not fail CI. The cases listed there now are the
top-level RSA cases (`rsa_*` of `dv/top/tb/tests_rsa.cpp`), see the first row
below.

| Item | Reason |
|---|---|
| RSA_PRIV, RSA_CRT, FFDH_KEYGEN and FFDH are not yet built | opcodes 0x0B to 0x0E end with BAD_OPCODE. The slot kinds for their keys exist, and the span checks, the key streams, the group table and the key operations of `lzp_bn` are built and unit-tested, but no program uses them. The top-level RSA cases are written and fail with BAD_OPCODE, so they are listed in `dv/top/known_issues.txt` |
| The key-isolation proof does not cover the slot metadata, the spans or the bnmem and modulus-buffer tags | the proofs of `make formal` were run on the key store with its metadata, but no property of theirs states the binding or span rules |
| The cycle counts of `make test-seq-modexp` hold for its model of the memory port | the model gives the first word of a transfer 24 cycles after the request and one word every 2 cycles, and answers a store 20 cycles after the request. The counts at the ports are those of section 4, from the top-level cases |
| The plain mode of the multiplier takes the length of B from its context, at most 32 words | above 2,048 bits MODEXP with PRIME loads a context of 32 words, forms r*(m - 1) from the two halves of m - 1 and loads the full context again, so it makes two plain products and two more context loads |
| A tagged exponent bit (FlagError of LBIT) is not tested by the MODEXP_PUB program | the first stage has no source of tags, and `lzp_bn` then returns the bit as zero |
| `lzp_bn` departs from Lanzhou-PKA Architecture, section Long-Integer Path, in four points | product operand reads are granted ahead of product result writes, because the long-mode port has no stall on a fetch, and results wait in a 4-entry buffer. LCSUB and LDBL read m from bnmem as their second operand, because the multiplier's modulus buffer has no read port, so they make 4n reads. Their compare pass runs from the bottom word. A product goes to the multiplier only while no product there has its result in a bank that the other reads operands from, and a plain product runs alone, which allows less overlap than the multiplier could take; the programs issue products to an idle unit only, so no count changes |
| A plain product of more than 16 result chunks cannot be written back | the chunk index of the long-mode port has 4 bits. The blinding product r*(m - 1) is formed from two products of 9 chunks above 2,048 bits, so no program needs more. LPMUL is exercised by `make test-seq-modexp`, not by `make test-bn` |
| A stream of `lzp_bn` waits on bank ports taken by product traffic | its time then depends on the products in flight, which depend on the instruction sequence only |
| A long load holds RREADY low while a finished word waits for its bnmem bank | descriptor beats and the beats of later loads wait with it. The programs never overlap a transfer with long arithmetic, so the port grants at once unless the scrub runs |
| `.ci/run` has missed its budget of 150 CPU-minutes once | in a clean clone with an empty HOME on an 8-core machine, the runs of the last four trees took 152.6, 69.3, 79.7 and 76.6 CPU-minutes, the last (this tree's RTL, 1,394,557 checks, 0 failed) in 11 min 46 s wall. The cause of the spread was not found. Most of the time goes to the default top-level cases in the coverage build, the planted-bug rows and the coverage builds themselves; running the default list under the simulator and only a chosen share with coverage would need per-case coverage files, which the harness does not write yet. `.ci/run` prints both times before its closing line |
| A stop during a long product is placed by time after the loads | the abort, halt, ring reset and `rst_ni` cases wait a fixed time from the plan's product times, and fail as a harness fault if the job stores first |
| Coverage counts a line for every named property declaration that stays at zero | Verilator 5.052 gives such a line a point that an assertion run does not count; 14 of the 20 lines missed in `lzp_gfpmul_long.sv` by the long-path unit tests are of this kind. No exclusion is made |
| The co-Z ladder runs its last 67 steps on the complete XZ ladder instead of the completion technique of "Faster Montgomery and double-add ladders for short Weierstrass curves" | exactness rests on the argument that every exceptional case of the co-Z formulas falls in those steps, which `make test-coz-ladder` checks on the model's copy of the ladders over every scalar of four small prime-order curves with six blinding words (the RTL is not involved); the first step count that could meet an exceptional case is L - 65, and the tail costs about 67 x 9 extra products a job |
| The co-Z tail enters the XZ ladder step by a jump at the head of each of its 67 steps | the jumps add 65 cycles a job on P-256, P-384 and P-521 (`make test-top`, `make test-top-long`); a loop instruction that names its own body start would remove them, but needs a sequencer change |
| The co-Z offset 2^L mod n is formed by L modular doublings in every job | about 1,000 cycles on P-521, an estimate from the count of doublings that was not measured alone; a curve-table constant would remove them |
| A prime input point with x = 0 runs the XZ ladder for all L steps | the co-Z start needs x != 0; the choice is public, but such a job is slower than the others of its curve |
| Prime CURVE_LOAD runs n*G on the XZ ladder for L = bits(h*n) + 64 steps | P-521 CURVE_LOAD takes about 647,000 cycles (`make test-seq-rtl SEQ_ARGS=+verify_curves`); the 64 leading zero steps need no special case but cost time |
| Binary VERIFY is slower than the two ladders it replaced (sect163k1 12,639 against 11,262 cycles in `make test-seq-rtl`) | no binary VERIFY target is set; Lopez-Dahab additions do not beat the 12-cycle x-only step |
| On a prime curve with h = 1 the inversion of s still holds up VERIFY before u1 and u2 | the inversion starts before the checks of Q and is hidden on binary curves and secp128r2, where the order check of Q runs a ladder. On P-256 the checks, the masking of e and the precomputation of G + Q cover about 470 of its 2,229 cycles, and the job waits about 1,770 cycles more (`SEQ_DEBUG=1 make test-seq-rtl SEQ_ARGS=+verify`, issue trace). No other work of the program is independent of u1 and u2 |
| A VERIFY that fails a check of Q or of r and s waits in its drain for the inversion of s | the inverter cannot be stopped, so such a job takes 2,319 cycles on P-256 in `make test-seq-rtl`, and the inversion alone takes 4,521 cycles on P-521 (Lanzhou-PKA Architecture, section Unit Latencies). No target covers rejected signatures |
| SIGN reads in0 again after its ladder | a bus error on the second read ends the job with BUS_ERROR after its checks, which the specification allows |
| Values derived from keys lose their secret tag in arithmetic units | none of them is stored by any program, but the store refusal would not catch one |
| Plain ECDH on a binary curve with h > 1 runs a second ladder for the subgroup check | about twice the cofactor-mode count |
| The Montgomery multiplier's latency is two to four times its occupancy C(s) | a chain of dependent products pays the full latency (the co-Z step on P-256 takes 125 cycles against 88 of multiplier time, `make test-seq-rtl`); no target needs the quotient look-ahead, so it is not built |
| Planted bug M30 is waived as unobservable | the argument is written in `dv/mutants/waivers.tsv`; a PDR proof at full width did not finish in 17 minutes |
| A CPL_CONS write is not checked against CPL_PROD | a write that passes a record not yet written lets later records of the ring overwrite it before software has seen it; the specification leaves this to software (Eligibility and Reservation), while a PROD write outside its rule is refused |
| The long mode roughly doubles the Montgomery multiplier | the unit has 222,371 cells (35,858 registers) in the synthesis estimate, against 109,908 cells (19,841 registers) before the long mode under the constraints of that time, with 20 ps to spare at 384 MHz (`make synth-unit UNIT=lzp_gfpmul`). Most of it is the two accumulator banks of 72 words with their six-word update windows, and the 4,096-bit modulus buffer |
| Dependent long products pay a drain of 15 to 26 cycles each | a chain of dependent squarings takes C(s) plus 15, 18 and 26 cycles a product at s = 16, 32 and 64, counting every result chunk (`make test-gfpmul-long`). The plan allowed about 25 cycles. Only one final pass runs at a time |
| A plain product always runs 4 * ceil(s/4) words of A | a product with a short A (the blinding product r*(m - 1) has a one-word A) takes as long as a full one, and plain products are limited to 32 words |
| The context rules of the long port are checked by assertions only | using context 1 while context 0 is longer than 32 words, or lengthening context 0 beyond 32 words while context 1 has a product in flight, gives wrong results without an error |
| Layout checks stop at the router's own DRC | no KLayout DRC, LVS, IR-drop analysis or routed-netlist simulation; the merged GDS of the whole block holds no layout of the RAM macros, for which the platform has none; equivalence proofs leave registers free and take the reference's unknown values as don't-care |
| The `p < 2^576` load check cannot fail | each value of the parameter block is 72 bytes |
| A long-store word whose tag is set after the span lookup is sent as zero bytes and the job ends OK | the store checks the tags of its whole area in one lookup before AW and refuses a tagged area with FAULT; a tag set between the lookup and the word's read can come only from a write into the area during the store, which no program makes, and the job then completes with zeros in place of that word instead of FAULT (`make test-dma`, `long_tag_after_lookup`) |
| The proofs of the product feed of `lzp_bn` hold at reduced size | `make formal-bn` proves at 4 slots and 4 lanes, with products of 1 to 3 chunks and plain A up to 8 words, that every fetch of A is served in time with the right word; products up to 64 words rest on the argument in Lanzhou-PKA Architecture, section Long-Integer Unit, and on `make test-bn`, whose multiplier model follows the long mode's row order without being cycle-exact |
| `make mutants-ci` selects rows by the files of their unit only | a change to a shared file (`lzp_pkg.sv`, the RAM wrappers, the ALU files that `lzp_inv` uses) or to a testbench marks no unit changed, so its rows wait for the next `make mutants` of a release; the run prints the units it found changed |
| An assertion with a consecutive repetition of four or more cycles slows every assertion of the design in the simulator by 20 to 40 times | the two such assertions (`a_scrub_length` of `lzp_rf`, `a_blind_fixed` of `lzp_rand`) now count with a register instead, which took a 2,048-bit MODEXP job from 6,139 to 49,293 cycles per CPU second (`make top-speed`); nothing stops a new one, and a build without assertions still runs about 1.9 times faster |
| The fault-injection build of the top runs at about 4,000 cycles a second | the injector's forces and releases are the likely cause, which was not looked into; the fault cases are short |
| The stress scenario puts bus errors on whole bursts of long operands only | none lands on an elliptic-curve job's transfers in the stress cases, a long job stopped by an abort is not timed against the stop-to-record bound there, and the count classes of long jobs are not compared, because stalls move the counts |
| A short store puts the register's bytes above the operand's length on W without their strobes | the specification fixes WSTRB, not the data of bytes without a strobe. The stored values are reduced below p or n, so those bytes are zero in every program, but no check covers it |
| The stress scenario judges QUIESCE and ring resets by a record's AW, not by its issue to the record writer | a record reaches AW three cycles after its issue and waits further behind job stores, so a record issued before the edge can be flagged; the checks allow one cycle (`stress_long_1` and `stress_short_1` pass) |
| The stress scenario's interrupt model compares U with COAL_CNT only at a record handshake | the specification compares at every edge, so a COAL_CNT written below a running U fires at once; the scenario writes COAL_CNT only on an idle ring, and the host unit test `coalesce_lowered` checks the rule |
