.. ============================================================================
.. layout.rst : layout, equivalence and gate-level checks
.. ============================================================================

=====================
Lanzhou-PKA Layout
=====================

.. sectnum::

Flow
====

The design is laid out in two ways. Each unit instantiated in ``lzp_top`` is
synthesized on its own and laid out at full size, and ``lzp_top`` is
synthesized and laid out flat as one block with its 34 RAM macros. Every run
places and routes under the stock OpenROAD-flow-scripts for ASAP7, with the
synthesized netlist in place of the flow's own synthesis. Units and top are
built from one config (``pnr/config.mk``) and one set of constraints
(``pnr/lzp_pnr.sdc``, which sources ``syn/lzp.sdc``), with the top module
given by a make variable.

The make targets are listed in the table below. The tools behind them are
named in Tools of the Project.

========================  ======================================================
Target                    Steps
========================  ======================================================
``make pnr``              for every unit: synthesis, layout to the routed
                          netlist, equivalence proof, then ``pnr/report.py``
``make pnr-unit-U``       the same for one unit ``U`` (``rf``, ``keystore`` ..)
``make pnr-report``       the figures of every unit from the flow's reports,
                          and a missing report or figure fails the target
``make pnr-top``          the same for ``lzp_top``, on to fill and the merged
                          GDS, then ``make pnr-report-top``
``make pnr-report-top``   the figures of the top and the merged GDS
``make gate-reset``       the synthesized ``lzp_top`` from unknown state through
                          reset, four-state simulation
``make gate-top``         one top-level case on the synthesized ``lzp_top``
========================  ======================================================

A run takes ``PNR_CORES`` cores (4 by default), and ``make -j2 pnr
PNR_CORES=2`` lays out two units at a time. Every run lives under
``build/pnr/U`` (``syn``, ``flow`` and ``eq``, with ``U`` = ``top`` for the
whole block) and ``build/gate``. A unit's run stops at the routed netlist
and its final timing report. The top's run goes on to the merged GDS
(``6_final.gds``), in which the three macro types stay empty because the
platform has no GDS for them (``GDS_ALLOW_EMPTY``). No static IR drop
analysis is run.

Units and Sizes
===============

Every unit is laid out at full size (``OperandWidth`` 576,
``Gf2ChunkWidth`` 192). The units are given in the table below, with the
cell count of the synthesis step of ``make pnr-unit-U`` (``make pnr-top``
for the top) at the slow corner and the commit whose RTL was synthesized.
Commit 8479626 holds the RTL of release 1.0.0, and commit 3a70de1 that of the
long-integer stage.

============  ==================  ==========  =======  =====================================
Unit          Top                 Synthesis   RTL      Macros
============  ==================  ==========  =======  =====================================
host          ``lzp_host``        37,321      3a70de1  none
dma           ``lzp_dma``         38,416      3a70de1  none
keystore      ``lzp_keystore``    9,654       8479626  three ``fakeram7_64x256``
curvetab      ``lzp_curvetab``    20,798      8479626  three ``fakeram7_256x256``
seq           ``lzp_seq``         27,071      3a70de1  none
rf            ``lzp_rf``          3,801       8479626  26 ``fakeregfile_32x46``
alu           ``lzp_alu``         34,440      8479626  none
rand          ``lzp_rand``        13,291      3a70de1  none
inv           ``lzp_inv``         55,013      8479626  none
gfpmul        ``lzp_gfpmul``      218,640     3a70de1  none
gf2mul        ``lzp_gf2mul``      189,219     8479626  none
bn            ``lzp_bn``          47,809      3a70de1  two ``fakeram7_256x256``
top           ``lzp_top``         521,183     8479626  all 32 of the above but bn's
============  ==================  ==========  =======  =====================================

The RTL files of keystore, curvetab, rf, alu, inv and gf2mul are the same in
both commits. Only the package around them has grown, by the types and
constants of the long-integer path. The top of commit 3a70de1 holds
``lzp_bn`` and so 34 macros, and it has not been synthesized by
``make pnr-top``.

Synthesis of the whole design alone (``make synth``) on the RTL of commit
3a70de1 gives the figures in the table below, from the synthesis tool's own
estimate of the layout at the slow corner.

==============================  ===========================================
Figure                          ``make synth``, RTL 3a70de1
==============================  ===========================================
Cells                           663,261, 91,636 of them registers
Cell area                       112,097 um2
Setup slack at 2,604 ps         94 ps, on a path inside ``lzp_alu``
Run time                        257 s in 2.4 GiB
==============================  ===========================================

Constraints
===========

The clock ``clk`` has a period of 2,604 ps (384 MHz) and an uncertainty of
50 ps. Every input and output, the reset included, has a maximum delay of
30 % of the period (781 ps) and a minimum delay of 20 ps.

In synthesis the port delays count from the clock edge at ``clk_i``. In
layout they count from the clock's arrival at one flip-flop of the unit
(``-reference_pin``), because every port of a unit faces a register of
another unit on the same clock tree. A virtual clock with one latency would
take the latency of the fast corner for hold at the slow one, and hold
buffers would be spent on a skew that the assembled design does not have.
The top is timed under the same file, so its ports assume that the
integrator's registers sit on a clock tree balanced with the engine's.

The reset is released synchronously by the integrator. Synthesis times data
pins only, because the reset net is not buffered before placement. Layout
times the reset's recovery and removal at both corners.

The timing exceptions are listed in the table below.

=================================  ==============  ============================================
Exception                          Where           Reason
=================================  ==============  ============================================
``set_false_path -from rst_ni``    synthesis only  the reset tree is built in layout, where its
                                                   recovery and removal are timed
=================================  ==============  ============================================

Layout Settings
===============

The settings of the units are given in the table below. The top differs in
core utilization, placement density and hold margin only (section Whole
Block).

==========================  =====================================================
Setting                     Value
==========================  =====================================================
Corners                     WC (slow, 0.63 V, 100 C) and BC (fast, 0.77 V, 25 C),
                            both timed at every step
Macros                      ``fakeregfile_32x46``, ``fakeram7_256x256`` and
                            ``fakeram7_64x256``, with their Liberty in both corners
Macro placement             the flow's macro placer, halo 2 um by 2 um
Core utilization            45 %, aspect ratio 1, margin 2 um
Placement density           0.60
Hold margin                 10 ps (30 ps in the whole block)
Final timing                parasitics extracted from the routed wires
==========================  =====================================================

The sequencer has 9,752 port pins, more than the edge of a die sized by its
cells can hold, so its die is sized for the pins at 18 % utilization. The
random unit's 3,034 port pins exceed every second track of its die's edge,
so they are placed on every track and its die stays sized by its cells.

A layout passes when every net is routed, the router reports no DRC
violation, setup and hold slack are not negative at either corner, and the
routed netlist is proved equal to its RTL.

Results
=======

The figures of each unit are given in the table below, as printed by
``pnr/report.py``, which ``make pnr-report`` runs. Cells and area are those
of the routed unit without fill and tap cells, hold buffers and macros
included. Slack is the unit's worst slack in ps at each corner, after
extraction of the routed wires. The total negative slack was 0 for setup and
hold at both corners in every unit, and no unit has a DRC violation or an
unrouted net.

==========  =======  =======  ========  =========  ========  =========  ========  ===========
Unit        RTL      Cells    Area um2  Setup WC   Hold WC   Setup BC   Hold BC   Equivalence
==========  =======  =======  ========  =========  ========  =========  ========  ===========
rf          8479626  8,820    3,580     382.3      59.8      695.7      5.5       pass
keystore    8479626  14,837   6,394     419.3      46.4      708.7      9.2       pass x
curvetab    8479626  31,821   12,408    240.7      40.2      665.9      8.7       pass x
host        3a70de1  48,915   6,548     198.4      64.1      670.6      8.5       pass x
dma         3a70de1  52,968   6,601     231.7      41.5      609.5      8.5       pass x
seq         3a70de1  44,785   5,174     190.2      38.6      626.5      8.7       pass x
alu         8479626  46,340   5,656     192.6      73.6      1,398.8    8.6       pass
rand        3a70de1  22,278   2,718     57.4       58.5      923.4      7.8       pass x
inv         8479626  65,163   7,823     275.1      64.5      1,225.2    8.7       pass x
gfpmul      3a70de1  284,582  36,318    185.2      25.5      751.2      6.8       pass x
gf2mul      8479626  243,374  27,530    133.1      29.4      867.0      1.3       pass
bn          3a70de1  63,587   13,656    202.7      42.5      796.0      7.5       pass x
==========  =======  =======  ========  =========  ========  =========  ========  ===========

Every unit passes at 2,604 ps. Layout adds 5,000 to 66,000 cells to each
unit, hold buffers among them (34,078 of the 65,942 added cells in gfpmul
and 12,643 of the 54,155 in gf2mul, as the flow's logs count them).

The runs behind the rows are listed in the table below, with the wall time
of the layout and of the proof. Every run was made on a shared 8-core machine
that was running simulations at the same time, so the times are longer than
those of an idle machine.

==========  =======  ===========================  ==========  ======  ======
Unit        RTL      Target                       Cores       Layout  Proof
==========  =======  ===========================  ==========  ======  ======
rf          8479626  ``make -j3 pnr``             not kept    2.1 m   5 s
keystore    8479626  ``make -j3 pnr``             not kept    2.4 m   9 s
curvetab    8479626  ``make -j3 pnr``             not kept    2.6 m   19 s
host        3a70de1  ``make pnr-unit-host``       2           3.4 m   55 s
dma         3a70de1  ``make pnr-unit-dma``        2           8.4 m   79 s
seq         3a70de1  ``make pnr-unit-seq``        2           7.3 m   253 s
alu         8479626  ``make -j3 pnr``             not kept    3.9 m   39 s
rand        3a70de1  ``make pnr-unit-rand``       2           3.4 m   20 s
inv         8479626  ``make pnr-unit-inv``        2           4.1 m   81 s
gfpmul      3a70de1  ``make pnr-unit-gfpmul``     2           32.9 m  683 s
gf2mul      8479626  ``make pnr-unit-gf2mul``     4           39.0 m  1,281 s
bn          3a70de1  ``make pnr-unit-bn``         2           4.4 m   70 s
==========  =======  ===========================  ==========  ======  ======

The six units of commit 3a70de1 were laid out at most two at a time. The RTL
of each had changed since its last layout, that of the host unit only in the
package constant that it reads (``VERSION``). The first layout of rand stopped
at pin placement, because its new long-integer port left more pins than
every second track of the edge holds, and the second, with the pin setting
of section Layout Settings, is the one in the table. The first proof of
gf2mul was stopped after 6 minutes to free its cores, and its second, with 2
threads, is the one in the table.

The rows of commit 8479626 are those of release 1.0.0, and the number of
cores of its ``make -j3 pnr`` run was not kept. These six units have not been
laid out again on the RTL of commit 3a70de1, where their RTL files are
unchanged.

Whole Block
===========

The whole block is ``lzp_top`` synthesized flat and laid out flat by
``make pnr-top``, with its RAM macros placed by the flow's macro placer. Its
settings differ from a unit's in the three values given in the table below.
The operand buses between the register file and the datapath units need more
room for wires than any unit alone, and the hold margin covers the skew of
the flat clock tree between the macros and the registers that capture their
read data.

==========================  ==============  ==============  =================
Setting                     First attempt   Second attempt  ``pnr/config.mk``
==========================  ==============  ==============  =================
Core utilization            45 %            30 %            30 %
Placement density           0.60            0.45            0.45
Hold margin                 10 ps           10 ps           30 ps
==========================  ==============  ==============  =================

The whole block has been laid out only on the RTL of commit 8479626, without
``lzp_bn`` and with 32 macros, in two attempts by ``make pnr-top``. The first
attempt (die 443 um by 443 um) met setup after clock tree synthesis, with
69.8 ps to spare at WC, but its global route was still short of tracks on
285 gcell edges after 30 rounds, and on 469 after the last-resort rounds that
followed. It was stopped there after 18 minutes of global routing. The second
attempt routed. Its figures are given in the table below, as printed by
``make pnr-report-top``.

==============================  ===========================================
Figure                          Second attempt, RTL 8479626, ``make pnr-top``
==============================  ===========================================
Die                             541.9 um by 541.9 um (293,610 um2)
Cells                           668,118, the 32 macros and 65,050 hold
                                buffers included, without fill and tap
                                cells (521,183 after synthesis)
Cell and macro area             98,877 um2, 34.2 % of the core
Setup slack WC / BC             133.1 ps / 642.7 ps
Hold slack WC / BC              -2.5 ps / 1.4 ps
Router DRC violations           0
Unrouted nets                   0
Merged GDS                      ``6_final.gds``, 963 MiB, the three macro
                                types empty as allowed
Equivalence                     reported as passing by the run, whose
                                log was not kept, so the result is
                                unconfirmed
Layout time                     32.7 minutes with ``PNR_CORES=4``
==============================  ===========================================

The second attempt misses at one endpoint, by 2.5 ps of hold at WC, so the
whole block does not pass. The failing path runs from the read data of a
``fakeram7_64x256`` of the keystore to the response register
``u_keystore.rsp_q[205]``. The macro's clock pin is reached 212 ps before the
register's clock pin, and the path has a single AO32 gate. The keystore
passes alone (46.4 ps of hold at WC), so the miss comes from the skew of the
flat clock tree between macros and registers. Repair had aimed at 10 ps on
the wires estimated from the global route, and the routed wires took 12.5 ps
of it. The hold margin of the top is therefore 30 ps in ``pnr/config.mk``.
The units keep 10 ps, because each of them meets hold alone.

A third attempt, with the 30 ps margin, ran on the RTL of commit 535b52f,
which holds ``lzp_bn`` after its review fixes, the split long mode and the
span lookup of ``lzp_dma``. It differs from the RTL of this tree only in
assertion code of ``lzp_rf`` and ``lzp_rand``, which synthesis does not read.
It routed, met setup and hold at both corners, and its routed netlist was
proved equal to the RTL, so the whole block passes. Its figures are given in
the table below, as ``make pnr-report-top`` printed them. The machine ran
a full CI and other simulations beside it, so the time is longer than on an
idle machine.

==============================  ===========================================
Figure                          Third attempt, RTL 535b52f, ``make pnr-top``
==============================  ===========================================
Synthesis                       667,225 cells, 91,716 of them registers,
                                17 ps to spare by the synthesis estimate
Die                             618.4 um by 618.4 um (382,410 um2)
Cells                           963,267 in the sign-off report, the 34
                                macros included
Cell and macro area             138,958 um2, 36.8 % of the core
Setup slack WC / BC             24.9 ps / 603.8 ps
Hold slack WC / BC              54.2 ps / 18.8 ps
Router DRC violations           0
Unrouted nets                   0
Merged GDS                      ``6_final.gds``, 1,244 MiB, the three macro
                                types empty as allowed
Equivalence                     pass x, exit code 0 in 1,762 s, report kept
                                as ``build/pnr/top/eq/report.json`` and read
                                by ``make pnr-report-top``
Layout time                     63.4 minutes with ``PNR_CORES=4``
==============================  ===========================================

The third attempt meets every figure of the sign-off rule.

Equivalence
===========

Each routed netlist (``6_final.v``, without fill and tap cells) is proved
equal to the RTL of its top by the equivalence checker, with free registers
and the inner stages of synthesis as hints. The macros are compared at their
pins. Only a proof that ends with exit code 0 counts as a pass. The proof
takes each power-up state of the netlist as one of the RTL's, so states that
the RTL reaches only through reset are not compared before reset.

Each proof leaves its report (``report.json``), its log and its exit code in
``build/pnr/U/eq``, and a new layout or proof of the unit removes them first.
``pnr/report.py`` reads the report and fails the unit where the report is
missing or cannot be read, where its verdict or exit code is not a pass, or
where the netlist it proved is not the routed netlist of the last layout.

Where the reference holds an unknown value, such as a read past the end of a
vector or an ``'x`` default, its findings name it and the proof takes that
value as don't-care, so the netlist may hold any value there, as synthesis
chose. The report marks these proofs ``pass x``.

Gate-Level Simulation
=====================

The synthesized netlist of the full ``lzp_top`` (``make synth``, 521,183
cells) is simulated with the kit's cell models and the project's own models
of the three RAM macros in ``dv/gate``. The kit's register-file model is not
used. The macro models return the old word on a read of the word written in
the same cycle, and leave the read data unknown on a cycle without a read,
as the RAM wrappers' own models do.

The results are listed in the table below.

=======================  ==================================================  ===========================
Test                     Check                                               Result
=======================  ==================================================  ===========================
``make gate-reset``      from unknown state, 8 cycles in reset and 64 idle   pass, 38 s
                         cycles after it, the 14 control outputs (valid,
                         ready, ``irq_o``) are known at every falling edge
``make gate-top``        top-level case ``ecdh_sect163k1_plain``: four       pass, 32,973 cycles, build
                         sect163k1 ECDH jobs checked against OpenSSL and     576 s in 3.6 GB, run 450 s
                         one peer outside the subgroup refused, two-state    (on a shared machine)
                         with random initial values
=======================  ==================================================  ===========================

Both tests were run by ``make gate`` on the netlist of commit 8479626, on a
machine that ran eight simulations beside them, so the times are
longer than those of an idle machine. A probe of the reset test with the reset held high from the start
failed at every check, so the test does see unknown outputs.

Limits
======

The following checks were not run or hold only in part:

* The proof of the second whole-block attempt (RTL 8479626) is taken from
  the run's printed result, because the run's folder was not kept. The
  third attempt's proof is kept with its run.
* The units changed in this tree since their layout (bn, dma, the split
  long mode of gfpmul) have not been laid out alone on it. The whole block
  holds them.
* The rows of keystore, curvetab, rf, alu, inv and gf2mul are those of
  commit 8479626, and those units have not been laid out on commit 3a70de1.
* The gate-level tests ran on the synthesized netlist of commit 8479626, not
  on that of commit 3a70de1.
* The units are checked with the port delays of the constraints only. In the
  whole block the paths between units are timed in full.
* The routed netlists are proved equal to the RTL but are not simulated.
* DRC is the router's own. No KLayout DRC, no LVS and no IR drop analysis
  were run. The merged GDS holds no layout of the three macro types, for
  which the platform has none.
