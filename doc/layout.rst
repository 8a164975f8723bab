===========================================
Siwa-SAU Layout
===========================================

1 Laid-out tops
===============

The cluster build is laid out at two sizes. The full size is the cluster
build itself (``SauClusterCfg``, section 1.2 of the interface
specification) with its 20 requesters, four lock banks, 512 doorbells and
32 register-file macros. The layout size (``SauLayoutCfg``) keeps every unit
and every pipeline depth at 2 requesters, 8 locks and one memory bank, and
takes a few minutes. Each memory lane maps its array to
``fakeregfile_128x64`` register-file macros of the ASAP7 platform, one per
128 rows.

The fabric build is too large for one layout run, so its fabric interface
(``sau_fabric_if``) is laid out alone at the fabric build's size
(``SauFabricCfg``, 32 sources and 64 table entries). The core behind it is
not laid out at the fabric size. Its units are those of the cluster build at
32 virtual ports instead of 20 requesters, with shallower port queues. The
paths between the interface and the core are timed in the layout only
against the port budgets of section 2, and whole, before layout, by
``make synth``.

The job dispatcher is laid out whole, at full size. So is the shared L2
(``L2FullCfg``), with 28 macros: per bank one ``fakeram7_64x256`` tag
macro, two ``fakeregfile_64x64`` sharer register files and four
``fakeram7_256x256`` data macros.

The laid-out tops and their make targets are listed below.

================  ==================  ===========  ======  ================
Target            Top                 Size         Macros  Cells (synthesis)
================  ==================  ===========  ======  ================
``pnr``           sau_cluster_layout  layout size  2       35,031
``pnr-full``      sau_cluster         full         32      526,976
``pnr-fabric``    sau_fabric_if       full         none    308,564
``pnr-dispatch``  sau_dispatch        full         none    166,338
``pnr-l2``        sau_l2              full         28      585,885
================  ==================  ===========  ======  ================

``sau_cluster_layout`` holds ``sau_cluster`` with the layout-size
configuration and has the same ports. ``pnr`` also runs the synthesized
netlist through reset and through one cluster test (section 6), and
``pnr-dispatch`` does the same for the dispatcher.

2 Constraints
=============

Every top runs on ``clk_i`` at 450 MHz (2,222 ps). Each laid-out top has a
constraint file of its own, and synthesis reads one per build. Every port
but the clock has separate minimum and maximum delays, given as shares of
the period in the table below.

================================  ========  ========
Ports                             Minimum   Maximum
================================  ========  ========
Inputs, ``rst_ni`` included       5 %       30 %
Outputs                           5 %       30 %
================================  ========  ========

On the fabric interface these budgets also apply to the virtual ports, the
grants and the advance holds that face the core.

The neighbours' registers hang on the same cluster clock tree as those of
the block. The port delays are therefore taken against a virtual copy of
the clock (``clk_virtual``), whose latency in the layout is the insertion
delay of the tree: the longest at WC for the late side and the shortest at
BC for the early side. Until the tree is built, ``clk_i`` is
ideal and takes the longest insertion as its latency, so register and input
paths time as they would without latency. After clock tree synthesis the
flow propagates ``clk_i`` and its own latency no longer counts.

Synthesis builds its own estimate of the clock tree and counts port delays
from the clock at the registers, so the latencies, and the port delays on
``clk_virtual``, are set only when the layout settings export
``LAYOUT_CLOCK_LATENCY``. Outside the layout the port delays stay on
``clk_i``, which gives ``make synth`` the figures it gave before the change
(cluster build +34.6 ps, job dispatcher +35.0 ps). A given latency switches
the estimate off, which left the cluster build's worst slack before repair
61 ps lower, and port delays on a virtual clock with no latency gave the
outputs the estimated insertion less (job dispatcher −224.2 ps). The
synthesis step of the runs in section 5 still read the port delays on
``clk_virtual`` without latency, so their netlists were synthesized under
that reading. The layout steps read the constraints as described above.

The insertion delays in the constraints are listed below with their
source. Each was read from the clock tree report of the top's last run
before these constraints, or estimated where no tree was built.

================  =========  ========  ======================================
Target            Early, BC  Late, WC  Source
================  =========  ========  ======================================
``pnr``           123 ps     246 ps    earlier ``make pnr``
``pnr-full``      289 ps     537 ps    earlier ``make pnr-full``
``pnr-fabric``    240 ps     461 ps    earlier ``make pnr-fabric``
``pnr-dispatch``  215 ps     422 ps    earlier ``make pnr-dispatch``
``pnr-l2``        289 ps     537 ps    estimate, from the full-size cluster
================  =========  ========  ======================================

STA takes the early latency for the launch of an input's hold and removal
checks and the late latency for the capture of an output's hold check, at
both corners.

The requester resets (``req_rst_ni``) are sampled as data and are timed as
data inputs. The block reset (``rst_ni``) is asserted asynchronously. Its
paths are cut until placement has buffered its net, and from clock tree
synthesis on its release is timed as recovery and removal at the clear and
set pins. No other exception is set.

3 Flow settings
===============

Every top is placed and routed by the stock OpenROAD flow on the ASAP7
platform, at the WC and BC corners, both timed for setup and hold. The
macro library has one corner, so both corners read it. The settings that
differ from the platform's defaults are listed below.

======================  ===========  ========  ========  ========  ========
Setting                 Layout size  Full      Fabric    Dispatch  L2
======================  ===========  ========  ========  ========  ========
Core utilization        45 %         40 %      40 %      50 %      40 %
Placement density       0.60         0.56      0.56      0.62      0.56
Hold margin             10 ps        60 ps     20 ps     20 ps     20 ps
Slew and cap. margin    none         20 %      20 %      none      20 %
Pins on the right edge  allowed      none      allowed   allowed   none
======================  ===========  ========  ========  ========  ========

The macro's hold time of 50 ps is a slow-corner figure that holds at BC as
well, where it meets the fastest data paths of the block. Repair stops at
the margin, and with 10 ps detailed routing took 11 ps from a macro
write-address path. The full size is repaired to 60 ps for the outputs'
hold at BC (section 5.1). The lower utilization and density give room for
the extra hold buffers. The slew and capacitance margins make repair leave
room for the detours of routing, which at 45 % had left 644 pins over the
slew limit.

The macros stand in columns against the right edge of the core with their
pins facing the cells. Their pins lie on M4 at the left edge, 24 nm from the
macro's own power stripes. A flipped macro, or one whose pins an M5 track
crosses, draws a via into the pin whose M4 enclosure breaks the spacing to
the stripe, so each macro is placed unflipped with its left edge halfway
between two M5 tracks. The next M5 track lies inside the macro, so V4 is
barred over the first 200 nm of each macro to keep vias off it. The macros
of a column abut each other, and the first column abuts the core edge,
because rows narrower than 14 um beside a macro get no tap cells.

At the layout size the two macros form one column. At full size the
placement script sizes the array from the macro count and the core height.
A column takes at most 70 % of the core height, which gives four columns of
eight macros, centered on the core. Columns are 30 um apart, which leaves
room for the cells in front of the pins and keeps the tap cells of the rows
between them inside the 2 um halos. The macros are taken in name order, so
the four tiles of a lane stand together.

At full size the pins are kept off the right edge. Placed by wire length
alone, 3,802 of the 4,723 pins went to that edge, and the hold buffer chains
behind them crowded the channels of the macro array.

The L2 stands its macros in one column per bank, bank 0 against the right
edge of the core and each further bank 40 um to the left of the one
before. A column holds the bank's four data macros, then its tag macro and
its two register files, all unflipped, left-aligned and abutting, and is
centered on the core height. The data and tag macros have their pins on M4
at the left edge like the register files, so the same track offset and via
keep-out apply, the keep-out starting at the pin ends of each macro kind.
A bank taller than 90 % of the core height continues in a further column.
As at full size, the pins are kept off the right edge.

4 Layout rules
==============

One set of make rules lays out every top. Each top is set in a ``pnr.mk``
below ``syn/`` that adds its target to ``PNR_TARGETS`` and gives the
variables listed below, each prefixed with the target name (``pnr-full.top``,
for example). The rules write into ``$(BUILD)/TARGET`` and have one target
per step (``pnr-full-synth``, ``pnr-full-flow`` and so on).

====================  ========================================================
Variable              Meaning
====================  ========================================================
``top``               top module, also the flow's design name
``files``             file list of the RTL
``sdc``               constraints that synthesis reads
``config``            flow settings, which name the layout constraints
``steps``             steps of the whole run, from ``synth``, ``gate``,
                      ``gate-top``, ``flow``, ``eq`` and ``report``
``threads``           threads of synthesis, flow and equivalence (default 4)
``macro_libs``        Liberty files of the macros
``macros``            macro count that the report expects (default 0)
``cell_limit``        cell count that synthesis must stay under (default none)
``eq_wall``           time limit of the equivalence check in seconds
``netlist_top``       name of the netlist top in gate-level runs
``reset_files``       file list of the reset testbench
``reset_top``         top of the reset testbench
``stand_in``          package and stand-in for the RTL top
``testbench``         file list of the top-level testbench
``testbench_top``     top of the top-level testbench
``test``              top-level test run on the netlist
``test_args``         further arguments of that run
====================  ========================================================

``PNR_THREADS``, ``PNR_STEPS`` and ``PNR_GATE_TEST`` on the make command line
override the settings of every top. The flow settings of every top include
``syn/layout/asap7.mk``, which sets the corners and the three scripts that
the flow runs: the reset timing before clock tree synthesis, a report of
the tree's insertion delay at both corners once it is built, and the
sign-off report after the final stage. The same include exports
``LAYOUT_CLOCK_LATENCY``, which gives the constraints their latencies
(section 2). The report script (``layout_report.py``) reads these reports
and the flow's logs, checks each figure against its target, and lists the
hold buffers that repair inserted and the insertion delays beside them.

5 Results
=========

5.1 Full size
-------------

The figures below were measured by ``make pnr-full`` on the current RTL
with the port delays of section 2, in two runs that differ only in the hold
margin (20 ps, then 60 ps). Each run synthesizes the full cluster build,
lays it out and checks the routed netlist for equivalence with the RTL. The
last column gives the run under the earlier constraints, which counted the
port delays from the clock at the port.

======================================  ============  ============  ============  ============
Figure                                  Target        Margin 20 ps  Margin 60 ps  Earlier
======================================  ============  ============  ============  ============
Cells, synthesized netlist              none given    526,976       526,976       528,182
Cells placed, fill and taps excluded    none given    612,377       706,773       694,320
Register-file macros                    32            32            32            32
Cell area, macros included              none given    93,043 µm²    101,358 µm²   100,152 µm²
Signal nets routed                      all           626,477       720,873       708,370
Router DRC violations                   0             0             0             0
Max slew violations                     0             0             5             28
Max capacitance, fanout violations      0, 0          0, 0          0, 0          0, 0
Hold buffers                            none given    4,626         99,137        84,046
Clock insertion, WC                     none given    499–537 ps    499–537 ps    475–489 ps
Clock insertion, BC                     none given    289–336 ps    289–336 ps    not taken
Worst setup slack, WC                   0 ps or more  +322.7 ps     +311.7 ps     +77.7 ps
Worst setup slack, BC                   0 ps or more  +574.7 ps     +581.8 ps     +549.9 ps
Setup TNS, WC and BC                    0 ps          0 ps          0 ps          0 ps
Worst hold slack, WC                    0 ps or more  +62.5 ps      +104.7 ps     +26.3 ps
Worst hold slack, BC                    0 ps or more  −19.3 ps      +5.0 ps       −0.19 ps
Hold TNS, BC                            0 ps          −3,023 ps     0 ps          −0.19 ps
``rst_ni`` recovery, WC and BC          0 ps or more  +386.4 ps,    +426.2 ps,    +185.2 ps,
                                                      +785.8 ps     +798.4 ps     +900.1 ps
``rst_ni`` removal, WC and BC           0 ps or more  +356.6 ps,    +355.2 ps,    +268.7 ps,
                                                      +427.0 ps     +426.3 ps     +121.9 ps
Layout wall time                        within 1 h    22 min 51 s   20 min 24 s   58 min 44 s
Layout peak memory                      under 23 GiB  8.2 GiB       8.6 GiB       8.7 GiB
Routed netlist against the RTL          equivalent    equivalent    equivalent    equivalent
======================================  ============  ============  ============  ============

The flow ran on 4 threads of 8 cores shared with other jobs. With the port
budgets counted from the insertion delay, hold repair after the clock tree
found 1,821 endpoints short of hold instead of 21,974, and the first run
inserted 4,626 hold buffers instead of 84,046. The placed design is 82,000 cells
smaller, no pin is over the slew limit, and setup at WC gained 245 ps.
Global routing left its tightest spot at 116 % of what detailed routing can
fill, with 0.5 % of the die above 100 %, and detailed routing left no
violation.

With the 20 ps margin, hold at BC failed at 644 endpoints, every one a
registered output: 543 bits of ``rsp_o``, 68 of ``bcast_o``, 16 of
``drain_req_o``, 15 of ``db_irq_o`` and 2 of ``rsp_valid_o``. Their hold
at BC is checked against the virtual clock's WC insertion of 489 ps less
the 111 ps output minimum, while the tree at BC reaches the launching
registers after 285 ps to 340 ps, so each output needs some 50 ps of hold
buffers. Repair left them at 20 ps, and routing took up to 39 ps from
them. The second run therefore repairs hold to 60 ps.

The 60 ps margin holds for every endpoint, not only for the outputs. Hold
repair after the clock tree then found 80,624 endpoints short of it and
inserted 97,051 hold buffers, and 2,086 more after global routing. Hold is
met at both corners, but the run ends with 99,137 hold buffers, more than
under the earlier constraints, and 5 pins on one rebuffered net reach
333.7 ps against the slew limit of 320 ps. The settings keep the 60 ps
margin because it is the only run with no hold miss. A margin for the
outputs alone, or a virtual clock latency at BC taken from the BC tree,
should come close to the 4,626 buffers of the first run without its
misses. Neither was tried.
The routed netlists of both runs were proved equivalent to the RTL, in
6 min 54 s and 5 min 21 s, each with a peak of 7.4 GiB.

5.2 Fabric interface
--------------------

``make pnr-fabric`` synthesizes the fabric interface alone, lays it out and
checks the routed netlist for equivalence with the RTL. The run with the
port delays of section 2 met setup and hold after clock tree synthesis and
then stopped in global routing, which found the die too crowded. The
figures it reached are listed below.

======================================  ==============  ==============
Figure                                  Target          Measured
======================================  ==============  ==============
Cells, synthesized netlist              none given      308,564
Cell area after clock tree repair       none given      56,452 µm²
Worst setup slack after CTS, WC         0 ps or more    +115.6 ps
Hold violations after CTS               0               0
Hold buffers                            none given      0
Clock insertion, WC                     none given      428 ps to 461 ps
Clock insertion, BC                     none given      240 ps to 283 ps
Global routing                          no overflow     overflow
Signal nets routed                      all             not reached
Equivalence                             equivalent      not reached
======================================  ==============  ==============

Setup repair after the clock tree started at −229.1 ps on the response
channel (``fab_rsp_o``) over 396 endpoints and ended with every endpoint
met, the worst a virtual-port request (``port_req_o``). The port budgets
now count from the tree's insertion delay, so the outputs no longer lose
the latency of the launching registers, and the miss of −219.6 ps seen
under the old constraints is gone without a change to the RTL. Repair
sized 152,750 cells, 101,748 of them up, which took the utilization from
40 % to 52 %.

Global routing then left 1.8 million tracks of overflow. Nearly all of the
die (98 %) asked for more than detailed routing can fill, up to 152 % near
its centre, and the flow stopped there after 43 min 55 s of layout with a
peak of 5.2 GiB. The 64-entry table reads behind the 32 virtual ports ask
for about half as many tracks again as the core offers at this size. A
second attempt with a lower utilization was not run, because the
full-size cluster took the remaining time.

5.3 Layout size
---------------

The figures below were measured by ``make pnr`` on the current RTL with the
port delays of section 2. The run synthesizes the block, runs the netlist
from unknown state through reset and through one cluster test, lays the
block out and checks the routed netlist for equivalence with the RTL.

======================================  ==============  ==============
Figure                                  Target          Measured
======================================  ==============  ==============
Cells, synthesized netlist              none given      35,031
Cells placed, fill and taps excluded    none given      38,087
Register-file macros                    2               2
Cell area, macros included              none given      6,046 µm²
Signal nets routed                      all             39,030 of 39,030
Router DRC violations                   0               0
Max slew, capacitance, fanout           0, 0, 0         0, 0, 0
Hold buffers                            none given      205
Clock insertion, WC                     none given      229 ps to 246 ps
Clock insertion, BC                     none given      123 ps to 138 ps
Worst setup slack, WC                   0 ps or more    +323.7 ps
Worst setup slack, BC                   0 ps or more    +631.0 ps
Setup TNS, WC and BC                    0 ps            0 ps
Worst hold slack, WC                    0 ps or more    +69.8 ps
Worst hold slack, BC                    0 ps or more    +17.7 ps
Worst ``rst_ni`` recovery slack, WC     0 ps or more    +783.3 ps
Worst ``rst_ni`` recovery slack, BC     0 ps or more    +1,068.8 ps
Worst ``rst_ni`` removal slack, WC      0 ps or more    +220.6 ps
Worst ``rst_ni`` removal slack, BC      0 ps or more    +269.5 ps
Routed netlist against the RTL          equivalent      equivalent
Control outputs after reset from X      known           known
Cluster test ``smoke_atomic``, netlist  pass            pass
======================================  ==============  ==============

On 8 shared cores with 4 threads the run took 8 min 47 s: 17 s of
synthesis, 7 min 4 s of layout with a peak of 755 MiB, and 80 s of
equivalence. The insertion delays of the constraints (235 ps to 251 ps)
were read from a first run under an estimate of 250 ps, which had also met
every target, with 162 hold buffers.

5.4 Job dispatcher
------------------

The figures below were measured by ``make pnr-dispatch`` on the current RTL
with the port delays of section 2, from an estimated insertion delay of
420 ps. The run synthesizes the dispatcher, runs the netlist from unknown
state through reset and through one dispatcher test, lays it out and checks
the routed netlist for equivalence with the RTL.

======================================  ==============  ==============
Figure                                  Target          Measured
======================================  ==============  ==============
Cells, synthesized netlist              none given      166,338
Cells placed, fill and taps excluded    none given      179,604
Cell area                               none given      24,389 µm²
Signal nets routed                      all             180,353 of 180,353
Router DRC violations                   0               0
Max slew, capacitance, fanout           0, 0, 0         0, 0, 0
Hold buffers                            none given      806
Clock insertion, WC                     none given      401 ps to 422 ps
Clock insertion, BC                     none given      215 ps to 237 ps
Worst setup slack, WC                   0 ps or more    +276.1 ps
Worst setup slack, BC                   0 ps or more    +573.7 ps
Setup TNS, WC and BC                    0 ps            0 ps
Worst hold slack, WC                    0 ps or more    +66.2 ps
Worst hold slack, BC                    0 ps or more    +3.9 ps
Worst ``rst_ni`` recovery slack, WC     0 ps or more    +570.9 ps
Worst ``rst_ni`` recovery slack, BC     0 ps or more    +732.3 ps
Worst ``rst_ni`` removal slack, WC      0 ps or more    +227.0 ps
Worst ``rst_ni`` removal slack, BC      0 ps or more    +358.1 ps
Routed netlist against the RTL          equivalent      equivalent
Control outputs after reset from X      known           known
Dispatcher test ``dsp_smoke``, netlist  pass            pass
======================================  ==============  ==============

On 8 shared cores with 4 threads the run took 35 min 30 s: 2 min 15 s of
synthesis, 31 s of gate-level runs, 24 min 25 s of layout with a peak of
2.7 GiB, and 8 min 14 s of equivalence with a peak of 3.5 GiB. Clock tree
synthesis put 1,206 buffers into a tree of nine levels, and hold repair
then inserted 785 hold buffers and 21 more after global routing.

5.5 Shared L2
-------------

``make pnr-l2`` was prepared but not run. Its full run waits until
synthesis of the L2 meets 450 MHz at the slow corner, and the L2's RTL was
still being changed for timing while the other tops were laid out. The
synthesis step and the floorplan of the flow were run on an earlier state
of that RTL, before the latest ingress and bank timing changes, with the
results below.

======================================  ==============  ==============
Figure                                  Target          Measured
======================================  ==============  ==============
Cells, synthesized netlist              none given      585,885
Cell area before layout, macros incl.   none given      138,642 µm²
Core area at 40 % utilization           none given      344,672 µm²
Macros placed                           28              28
Floorplan peak memory                   none given      2.9 GiB
======================================  ==============  ==============

The four bank columns take the right 253 um of a 587 um core, each 438.8 um
high. Tap cells and the power grid were inserted without error. Placement,
routing, sign-off and equivalence have not run, and their run time and
memory at this size are not known.

5.6 Equivalence
---------------

The equivalence check compares the macros at their pins. The netlist must
agree with the RTL for every value that an unknown of the RTL may take. No
array of the RTL is read out of range at either cluster size: the register
reads and the macro tile select match each entry against the index. The
only unknown left in the cluster reference is the value of a register
update for the case that no branch takes, which its select never passes on.

6 Gate level
============

The synthesized netlist is simulated with the ASAP7 cell models, without
timing, and with the project's own model of the register-file macro. All
state starts unknown. The block reset is held for four cycles and released
between edges, and for 40 cycles after the release every control output
(``req_ready_o``, ``rsp_valid_o``, the broadcast valid bits, ``drain_req_o``,
``db_irq_o``, ``sup_irq_o``, ``starve_o``, ``pready_o`` and ``pslverr_o``)
and ``time_o`` must be known. The same run checks the reset timing of
section 9.1 of the interface specification: no port is ready in cycle
``R``, every idle port is ready from ``R + 1``, no drain request is raised in
the quiet cycles, and ``time_o`` counts from zero in cycle ``R``.

The cluster testbench also runs on the synthesized netlist, at the layout
size and without its lock-invariant checker, which binds into the lock banks
that the flat netlist no longer has. A stand-in for ``sau_cluster`` holds
the netlist and stops the elaboration at any other configuration.

The full-size cluster, the fabric interface and the L2 get no gate-level
run.

7 Known issues
==============

The misses below remain under the constraints of section 2. The first is
that of the full-size cluster after two runs, and the second that of the
fabric interface after one. Each is listed with its best figure and its
reason.

=========================  ==================  ===============================
Miss                       Best figure         Reason
=========================  ==================  ===============================
Full size, slew and hold   hold met with 5     the outputs' hold at BC is
buffers                    pins at 333.7 ps    checked against the WC
                           of 320 ps and       insertion, and the 60 ps hold
                           99,137 hold         margin that covers it holds
                           buffers; or no      for every endpoint
                           slew miss, 4,626
                           buffers and hold
                           at BC −19.3 ps at
                           644 outputs
Fabric interface routing   global routing      the 64-entry table reads need
                           overflow, up to     more tracks than the core
                           152 % of capacity   offers at 52 % utilization
=========================  ==================  ===============================

The fabric build's core is not laid out at the fabric size (section 1), and
the full-size cluster, the fabric interface and the L2 get no gate-level
run.
