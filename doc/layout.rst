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
cells and registers of the synthesis step of ``make pnr-unit-U``
(``make pnr-top`` for the top) at the slow corner and the setup slack of
its estimate in ps. Every figure of this document was measured on this tree's RTL,
constraints and layout settings (commit ca9f72a). The runs of rf, dma,
gfpmul and the top, ``make synth`` and both gate-level tests started at
commit 5ca54d2. Its RTL, constraints and layout settings differ from those of
ca9f72a only in one comment of the constraints and in the hold margin of bn.

============  ==================  =========  =========  =====  =====================================
Unit          Top                 Cells      Registers  Slack  Macros
============  ==================  =========  =========  =====  =====================================
host          ``lzp_host``        37,486     6,616      9      none
dma           ``lzp_dma``         39,499     6,297      23     none
keystore      ``lzp_keystore``    27,164     4,096      19     three ``fakeram7_64x256``
curvetab      ``lzp_curvetab``    20,784     5,655      16     three ``fakeram7_256x256``
seq           ``lzp_seq``         27,435     3,498      32     none
rf            ``lzp_rf``          3,801      630        144    26 ``fakeregfile_32x46``
alu           ``lzp_alu``         34,471     4,734      69     none
rand          ``lzp_rand``        14,869     3,706      13     none
inv           ``lzp_inv``         55,008     6,619      106    none
gfpmul        ``lzp_gfpmul``      222,371    35,858     20     none
gf2mul        ``lzp_gf2mul``      189,519    9,305      15     none
bn            ``lzp_bn``          50,701     9,578      81     two ``fakeram7_256x256``
top           ``lzp_top``         687,726    95,800     1      all 34 of the above
============  ==================  =========  =========  =====  =====================================

Synthesis of the whole design alone (``make synth``) gives the same netlist
as the synthesis step of ``make pnr-top``. Its figures are given in the table
below, from the synthesis tool's own estimate of the layout at the slow
corner. The estimate assumes that layout buffers nets of high fanout, which
the whole-block layout (section Whole Block) does.

==============================  ===========================================
Figure                          ``make synth``
==============================  ===========================================
Cells                           687,726, 95,800 of them registers
Cell area                       115,363 um2
Setup slack at 2,604 ps         1 ps, from ``u_gfpmul.digit_lane_q`` to
                                ``u_gfpmul.u_final.t_propagate_q``
Run time                        43 s in 2.4 GiB
==============================  ===========================================

Constraints
===========

The clock ``clk`` has a period of 2,604 ps (384 MHz) and an uncertainty of
50 ps. Every input and output, the reset included, has a maximum delay of
30 % of the period (781 ps) and a minimum delay of 20 ps.

Every input but ``clk_i`` is driven by the ASAP7 cell ``BUFx2_ASAP7_75t_R``
(pin ``Y``), and every output drives a load of 4 fF, which stands for about
20 um of the integrator's wiring and one cell input. The integrator's
register or buffer at each port is therefore timed as it will be used, with
its own output transition at the inputs and the port wiring at the outputs.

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
Corners                     WC (slow, 0.63 V, 100 C) and BC (fast, 0.77 V, 0 C),
                            both timed at every step
Macros                      ``fakeregfile_32x46``, ``fakeram7_256x256`` and
                            ``fakeram7_64x256``, with their Liberty in both corners
Macro placement             the flow's macro placer, halo 2 um by 2 um
Core utilization            45 %, aspect ratio 1, margin 2 um
Placement density           0.60
Hold margin                 10 ps (20 ps in bn, 30 ps in the whole block)
Final timing                parasitics extracted from the routed wires
==========================  =====================================================

The sequencer has 9,902 port pins, more than the edge of a die sized by its
cells can hold, so its die is sized for the pins at 18 % utilization. The
random unit's 3,034 port pins exceed every second track of its die's edge,
so they are placed on every track and its die stays sized by its cells.
The long-integer unit is repaired to a hold margin of 20 ps, because at
10 ps its routed wires took 10.7 ps of hold at BC from a path of
``lm_rsp_i`` into the product feed's result register, which repair had met
with the wires of the global route.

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

==========  =======  ========  =========  ========  =========  ========  ===========
Unit        Cells    Area um2  Setup WC   Hold WC   Setup BC   Hold BC   Equivalence
==========  =======  ========  =========  ========  =========  ========  ===========
rf          7,899    3,493     245.3      50.9      622.9      10.1      pass
keystore    36,011   9,249     251.0      36.6      684.7      8.9       pass x
curvetab    31,587   12,370    253.4      40.7      665.4      10.0      pass x
host        49,102   6,513     190.4      70.6      657.9      9.3       pass x
dma         53,399   6,572     233.9      55.7      642.0      8.1       pass x
seq         43,689   5,096     266.4      36.2      639.0      8.6       pass x
alu         45,927   5,612     198.4      71.9      1,360.3    8.5       pass
rand        24,541   3,033     22.9       62.0      855.8      8.5       pass x
inv         64,589   7,801     284.4      58.1      1,204.0    9.0       pass x
gfpmul      282,915  36,127    201.1      56.3      747.1      7.1       pass
gf2mul      241,100  27,222    178.4      33.6       817.4      6.3       pass
bn          74,732   14,876    368.8      39.4      799.1      7.7       pass x
==========  =======  ========  =========  ========  =========  ========  ===========

Every unit passes at 2,604 ps.

The runs behind the rows are listed in the table below, with the wall time
of the layout and of the proof. Each unit ran in its own
``make pnr-unit-U`` call with ``PNR_CORES=2``, up to three units at a time,
beside the whole block's layout on one 8-core machine.

==========  ===========================  ======  ======
Unit        Target                       Layout  Proof
==========  ===========================  ======  ======
rf          ``make pnr-unit-rf``         0.7 m   2 s
keystore    ``make pnr-unit-keystore``   1.5 m   30 s
curvetab    ``make pnr-unit-curvetab``   1.0 m   8 s
host        ``make pnr-unit-host``       1.3 m   19 s
dma         ``make pnr-unit-dma``        1.6 m   29 s
seq         ``make pnr-unit-seq``        1.5 m   28 s
alu         ``make pnr-unit-alu``        1.2 m   13 s
rand        ``make pnr-unit-rand``       0.9 m   5 s
inv         ``make pnr-unit-inv``        1.6 m   28 s
gfpmul      ``make pnr-unit-gfpmul``     7.1 m   215 s
gf2mul      ``make pnr-unit-gf2mul``     13.4 m  389 s
bn          ``make pnr-unit-bn``         1.6 m   20 s
==========  ===========================  ======  ======

Whole Block
===========

The whole block is ``lzp_top`` synthesized flat and laid out flat by
``make pnr-top``, with its 34 RAM macros placed by the flow's macro placer.
Its settings differ from a unit's in the three values given in the table
below. The operand buses between the register file and the datapath units
need more room for wires than any unit alone, so the top gets a larger die
and a sparser placement. The hold margin covers the skew of the flat clock
tree between the RAM macros and the registers that capture their read data.

==========================  ==============
Setting                     Value
==========================  ==============
Core utilization            30 %
Placement density           0.45
Hold margin                 30 ps
==========================  ==============

The figures of the layout are given in the table below, as printed by
``make pnr-report-top``. The layout ran with ``PNR_CORES=4`` beside the unit
layouts of section Results.

==============================  ===========================================
Figure                          ``make pnr-top``
==============================  ===========================================
Synthesis                       687,726 cells, 95,800 of them registers,
                                1 ps to spare by the synthesis estimate
Die                             626.4 um by 626.4 um (392,321 um2)
Cells                           976,810 in the sign-off report, the 34
                                macros included
Cell and macro area             140,953 um2, 36.4 % of the core
Setup slack WC / BC             101.2 ps / 618.6 ps
Hold slack WC / BC              41.6 ps / 21.3 ps
Router DRC violations           0
Unrouted nets                   0
Merged GDS                      ``6_final.gds``, 1,316 MiB, the three macro
                                types empty as allowed
Equivalence                     pass x, exit code 0 in 856 s, report kept
                                as ``build/pnr/top/eq/report.json`` and read
                                by ``make pnr-report-top``
Layout time                     17.3 minutes, 32.8 minutes for the whole
                                target, in at most 11.5 GiB
==============================  ===========================================

The whole block meets every figure of the sign-off rule.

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

The synthesized netlist of the full ``lzp_top`` (``make synth``, 687,726
cells) is simulated with the kit's cell models and the project's own models
of the three RAM macros in ``dv/gate``. The kit's register-file model is not
used. The register-file model returns the old word on a read of the word
written in the same cycle. Every model leaves the read data unknown on a
cycle without a read, and the two single-port RAMs also on a write, as the
RAM wrappers' own models do.

The results are listed in the table below, as ``make gate-reset`` and
``make gate-top`` gave them.

=======================  ==================================================  ===========================
Test                     Check                                               Result
=======================  ==================================================  ===========================
``make gate-reset``      from unknown state, 8 cycles in reset and 64 idle   pass, 3.5 s
                         cycles after it, the 14 control outputs (valid,
                         ready, ``irq_o``) are known at every falling edge
``make gate-top``        top-level case ``ecdh_sect163k1_plain``: four       pass, 32,975 cycles, as on
                         sect163k1 ECDH jobs checked against OpenSSL and     the RTL, build 58 s in
                         one peer outside the subgroup refused, two-state    4.4 GiB, run 38 s
                         with random initial values
=======================  ==================================================  ===========================

A probe of the reset test with the reset held high from the start failed at
every check, so the test does see unknown outputs. Synthesis turns 217
register bits that no input can change into constants, and those bits cannot
start unknown in the netlist.

Limits
======

The following checks were not run or hold only in part:

* The units are checked with the port delays of the constraints only. In the
  whole block the paths between units are timed in full.
* The routed netlists are proved equal to the RTL but are not simulated.
  The gate-level tests run on the synthesized netlist.
* At BC the router's timer passes by one timing group of the XOR2 and XNOR2
  cells of the fast library, a non-unate arc from A to Y that the cells of
  the slow library do not have. Their positive and negative unate arcs from
  A to Y are timed at both corners.
* DRC is the router's own. No KLayout DRC, no LVS and no IR drop analysis
  were run. The merged GDS holds no layout of the three macro types, for
  which the platform has none.
