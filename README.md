# Lanzhou-PKA

Lanzhou-PKA is a dual-field elliptic-curve public-key engine written in
SystemVerilog for one 384 MHz clock on the ASAP7 PDK. Host software places
64-byte job descriptors in up to 16 rings in host memory and rings a
doorbell. The engine picks a ring by weighted round-robin, fetches the
descriptor over a 128-bit AXI4 manager port, runs one microcode program on
its arithmetic datapath, stores the results and writes a 16-byte completion
record into the ring's completion ring. Curves are run-time data in a
16-entry curve table, and keys live in 64 write-only key slots.

The interface (ports, registers, descriptors, statuses and every rule a
testbench needs) is specified in `doc/interface.rst`. The register header for
software is `sw/lzp_regs.h`.

## Block diagram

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
                                      +------------------------------------+
                                                               ^ entropy port
```

## Features

Every line below was run by `make test` on the design as it stands.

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
- Curve table of 16 entries. CURVE_LOAD of binary, prime Weierstrass and
  Montgomery curves computes and checks R^2 mod p and n, -p^-1 and -n^-1
  mod 2^64, sqrt(b), the fold count, the draw candidate counts and the ladder
  length.
- Programs on binary and prime Weierstrass curves: KEYGEN, VALIDATE, ECDH in
  plain and cofactor modes, SIGN, VERIFY and POINT_MUL, and X25519 on the
  Montgomery curve. Secret-scalar programs check the scalar against n, blind
  it with a 64-bit random multiple of h*n, randomize the projective start
  point and check the result on the curve before it is released. Binary
  curves use the x-only Lopez-Dahab ladder (12 cycles a step on sect163k1),
  prime curves an x-only XZ ladder. The instruction trace is the same for
  every scalar and key of a curve.
- Datapath: 192-bit hybrid Karatsuba binary multiplier with programmable
  trinomial and pentanomial reduction for m from 113 to 571, word-serial
  Montgomery multiplier for odd moduli up to 576 bits, 576-bit modular ALU,
  constant-time inverter (binary extended Euclid in 2m steps, prime
  divsteps), entropy unit with rejection sampling and blinding.

## Build and test

The test command, which CI runs, is:

```
make lint test elab formal mutants-ci
make -j4 coverage
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation and synthesis builds |
| `make test` | every unit test and the top-level tests (`test-top`, and `test-top-long` with the 200-scalar check and the P-521 SIGN target), under the simulator (`SIMULATOR=verilator` for Verilator) |
| `make elab` | the synthesis tool's elaboration check (no latch, loop, undriven or multiply driven net) |
| `make formal` | SymbiYosys proofs of ring order and key isolation (`formal/README.rst`) |
| `make mutants-ci` | the planted-bug table in `dv/mutants/mutants.tsv` against the units' tests |
| `make coverage` | line and branch coverage of the RTL over every test, under Verilator |
| `make synth-unit UNIT=<module>` | synthesis of one module at the ASAP7 slow corner |
| `make model` | the Murphi model of the ring protocol (outside CI) |

The harnesses need OpenSSL's libcrypto (`libssl-dev`), and `.ci/run`
installs it. The tools behind each target and their versions are listed in
`tools/README.rst`.

## Measured results

The figures below were measured on the design as it stands. Cycle counts
are taken at the ports by the top-level testbench, from the doorbell write's
B response to the completion record write's B response, on an idle engine
with a memory latency of 10 cycles.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| sect163k1 POINT_MUL | at most 4,000 cycles | 3,456 | `make test-top` (`cycles_pmul_sect163k1`) |
| sect571r1 POINT_MUL | at most 60,000 cycles | 35,949 | `make test-top` (`cycles_pmul_sect571r1`) |
| P-256 SIGN | at most 70,000 cycles | 62,936 | `make test-top` (`cycles_ecdsa_secp256r1`) |
| P-256 VERIFY | at most 90,000 cycles | 125,444, missed | `make test-top` (`cycles_ecdsa_secp256r1`) |
| P-521 SIGN | at most 550,000 cycles | 650,542, missed | `make test-top-long` (`cycles_sign_secp521r1`) |
| Equal counts over 200 scalars | every curve and secret-scalar operation | equal for sect163k1 POINT_MUL and ECDH, isolated and back to back | `make test-top-long` (`cycles_constant_200`) |
| sect163k1 ladder step | 12 to 13 cycles | 12 | `make test-seq-rtl` |
| Clock, whole design, ASAP7 slow corner | 384 MHz | met with 61 ps to spare (synthesis estimate, 509,653 cells), no layout | `make synth` |
| RTL line and branch coverage | 90 % each | 97.2 % and 97.8 % | `make coverage` |
| Ring-protocol model | no violation | none, 4 runs, under 3 minutes on 8 cores | `make model` |
| Formal proofs | pass | 5 of 5 (4 unbounded, 1 bounded at 12 cycles) | `make formal` |
| Planted bugs | every row killed, at most 2 waived | 28 of 30 killed, 2 waived (`dv/mutants/waivers.tsv`) | `make mutants-ci` |

The per-operation cycle counts of every program, measured by the sequencer
test, are listed in `doc/architecture.rst`, section Binary ladder step.

## Known issues

Every line below is a missed target, a feature not yet built, a test not yet
written or a weakness found by a probe or by reasoning. Failing tests are
listed in `dv/top/known_issues.txt`, which the test target reads so that a
listed failure does not fail CI.

| Item | Reason |
|---|---|
| P-256 VERIFY takes 125,444 cycles against 90,000 (`cycles_ecdsa_secp256r1`, listed as failing) | VERIFY runs two single-scalar ladders and adds the points, not a joint double-scalar multiplication |
| P-521 SIGN takes 650,542 cycles against 550,000 (`cycles_sign_secp521r1`, listed as failing) | the co-Z ladder is not built; the XZ ladder needs 20 products a step, 1,080 cycles at nine words |
| Co-Z ladder not built | every prime curve uses the complete XZ ladder, and the curve entry's ladder field has no effect |
| CURVE_LOAD of prime and Montgomery curves does not check n*G = O, 4a^3 + 27b^2 != 0 or A^2 != 4 | the checks are specified but not yet in the microcode |
| Equal cycle counts over 200 scalars are checked only for sect163k1 POINT_MUL and ECDH | other curves and programs are checked by an identical dispatch trace over a few scalars in `make test-seq-rtl` |
| The Montgomery multiplier's latency is two to four times its occupancy C(s) | a chain of dependent products pays the full latency; a quotient look-ahead was designed but not built |
| Values derived from keys lose their secret tag in arithmetic units | none of them is stored by any program, but the store refusal would not catch one |
| Plain ECDH on a binary curve with h > 1 runs a second ladder for the subgroup check | about twice the cofactor-mode count |
| FAULT cannot be provoked at the ports | the release-check failure paths are tested only with fault injection in the sequencer test's models |
| The microcode ROM file has 1,333 lines | above the split guideline of about 600 lines |
| `make pnr` (layout, routed timing at both corners, equivalence of the routed netlist, gate-level simulation) is not built | only synthesis has been run |
| Top-level cases of the test plan not yet written | `curve_x233_k159_point_mul`, `ring_reset_during_abort`, `ring_reset_stale_phase`, `dp_back_to_back_dependent`, an abort flush with a second ring busy |
| The host's ring logic is written for 16 rings and 64 slots | the proofs run at full size, as the configuration struct does not shrink it |
| Two interface points are open in the specification | a KEY_DATA write and a KEY_CMD commit in the same edge, and the cycle count of BAD_OPCODE and BAD_CURVE records |
| Two planted bugs (M21, M30) are waived as unobservable | the argument is written in `dv/mutants/waivers.tsv`; induction proofs of their equivalence were tried and did not finish |
| Several case names in `doc/testplan.rst` differ from the cases in `dv/top` | the plan was written before the testbench; its table needs the implemented names |
| Sources are not yet formatted with Verible | the project has no formatter settings yet |
| The secure key port waits for `last` after a ninth beat without it | a source that never sends `last` holds the port |
