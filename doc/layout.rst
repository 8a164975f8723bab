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
``make synth``, which gives the fabric build a worst slack of +14.5 ps
before repair, in the core's memory lanes (section 7).

The job dispatcher is laid out whole, at full size. So is the shared L2
(``L2FullCfg``), with 28 macros: per bank one ``fakeram7_64x256`` tag
macro, two ``fakeregfile_64x64`` sharer register files and four
``fakeram7_256x256`` data macros.

The laid-out tops and their make targets are listed below.

================  ==================  ===========  ======  ================
Target            Top                 Size         Macros  Cells (synthesis)
================  ==================  ===========  ======  ================
``pnr``           sau_cluster_layout  layout size  2       35,353
``pnr-full``      sau_cluster         full         32      528,571
``pnr-fabric``    sau_fabric_if       full         none    308,878
``pnr-dispatch``  sau_dispatch        full         none    166,327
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
delay of the tree. STA takes the early latency for the launch of an input's
hold and removal checks and for the capture of an output's setup check, and
the late latency for the launch of an input's setup and recovery checks and
for the capture of an output's hold check. Until the tree is built,
``clk_i`` is ideal and takes the late latency as its own, so register and
input paths time as they would without latency. After clock tree synthesis
the flow propagates ``clk_i`` and its own latency no longer counts.

Synthesis builds its own estimate of the clock tree and counts port delays
from the clock at the registers, so the latencies, and the port delays on
``clk_virtual``, are set only when the layout settings export
``LAYOUT_CLOCK_LATENCY``. Outside the layout, in ``make synth`` and in the
synthesis step of the runs of section 5, the port delays stay on ``clk_i``.
A given latency switches the estimate off, which left the cluster build's
worst slack before repair 61 ps lower, and port delays on a virtual clock
with no latency gave the outputs the estimated insertion less (job
dispatcher −224.2 ps). The layout steps read the constraints as described
above.

The fabric interface times each corner from its own tree, because its
settings export ``LAYOUT_CORNER_LATENCY``. Until the tree is built, its
constraints take the insertion at WC of the previous run's tree, 496 ps as
the early latency and 536 ps as the late one. Once clock tree synthesis has
built the tree, the flow sets the two latencies to the shortest and longest
insertion of the new tree at WC, where setup is repaired. Sign-off sets
them, corner by corner, to the shortest and longest insertion of the routed
tree at that corner, so each corner's port checks count from the tree that
is signed off.

The other tops give the virtual clock one pair of latencies for both
corners, the longest insertion at WC as the late latency and the shortest at
BC as the early one, read from an earlier run's tree. An output's setup at
WC is therefore captured at the BC insertion, and its hold at BC at the WC
insertion. These latencies are listed below with their source, beside the
insertion of the tree that the run of section 5 built under them (shortest
at BC, longest at WC, from its clock tree report after clock tree
synthesis).

================  =========  ========  ===============================  ===============
Target            Early, BC  Late, WC  Source                           Tree built
================  =========  ========  ===============================  ===============
``pnr``           105 ps     203 ps    first ``make pnr`` of section 5  105 ps, 202 ps
``pnr-full``      256 ps     455 ps    first ``make pnr-full``          274 ps, 475 ps
``pnr-dispatch``  172 ps     326 ps    first ``make pnr-dispatch``      171 ps, 328 ps
``pnr-l2``        245 ps     449 ps    estimate, the full-size cluster  not built
================  =========  ========  ===============================  ===============

The routed tree can reach the registers sooner than the tree after clock
tree synthesis. In an earlier layout at the layout size the routed tree at
BC reached the first register after 95.2 ps, against the early latency of
105 ps (section 7).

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
Core utilization        45 %         40 %      20 %      50 %      40 %
Placement density       0.60         0.56      0.28      0.62      0.56
Hold margin             10 ps        60 ps     20 ps     60 ps     20 ps
Slew and cap. margin    none         20 %      20 %      none      20 %
Pins on the right edge  allowed      none      allowed   allowed   none
Repair at global route  yes          no        yes       yes       yes
Ports timed per corner  no           no        yes       no        no
======================  ===========  ========  ========  ========  ========

The macro's hold time of 50 ps is a slow-corner figure that holds at BC as
well, where it meets the fastest data paths of the block. Repair stops at
the margin, and with 10 ps detailed routing took 11 ps from a macro
write-address path. The full size and the dispatcher are repaired to 60 ps
for the outputs' hold at BC (sections 5.1 and 5.4). The full size skips the
timing repair after global routing, whose estimate of the clock tree at BC
is 50 ps to 75 ps later than the routed tree's, so that repair took hold
buffers off outputs for setup. The lower utilization and density give room
for the extra hold buffers. The fabric interface is filled to a fifth
because its table reads need more routing than their cell area suggests. The slew and capacitance margins make repair leave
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
(section 2). Where the settings also export ``LAYOUT_CORNER_LATENCY``, the
insertion script sets the latencies from the new tree at WC, and the
sign-off report times each corner from its own routed tree and gives the
latencies that it used. The sign-off report states either way where its
latencies came from. The report script (``layout_report.py``) reads these reports
and the flow's logs, checks each figure against its target, and lists the
hold buffers that repair inserted and the insertion delays beside them.

5 Results
=========

5.1 Full size
-------------

The figures below were measured by ``make pnr-full`` on the current RTL with
the constraints of section 2 and the settings of section 3. The run
synthesizes the full cluster build, lays it out and checks the routed
netlist for equivalence with the RTL.

======================================  ============  ==============
Figure                                  Target        Measured
======================================  ============  ==============
Cells, synthesized netlist              none given    528,571
Cells placed, fill and taps excluded    none given    708,479
Register-file macros                    32            32
Cell area, macros included              none given    103,428 µm²
Signal nets routed                      all           722,508
Router DRC violations                   0             0
Max slew violations                     0             12
Max capacitance, fanout violations      0, 0          0, 0
Hold buffers                            none given    93,303
Clock insertion, WC                     none given    438–475 ps
Clock insertion, BC                     none given    274–307 ps
Worst setup slack, WC                   0 ps or more  +48.8 ps
Worst setup slack, BC                   0 ps or more  +414.1 ps
Setup TNS, WC and BC                    0 ps          0 ps
Worst hold slack, WC                    0 ps or more  +57.9 ps
Worst hold slack, BC                    0 ps or more  +12.6 ps
Inputs' hold, WC and BC                 0 ps or more  +57.9 ps,
                                                      +152.7 ps
Outputs' hold, WC and BC                0 ps or more  +257.3 ps,
                                                      +12.6 ps
``rst_ni`` recovery, WC and BC          0 ps or more  +611.5 ps,
                                                      +881.8 ps
``rst_ni`` removal, WC and BC           0 ps or more  +140.5 ps,
                                                      +204.5 ps
Layout wall time                        within 1 h    9 min 0 s
Layout peak memory                      under 23 GiB  8.7 GiB
Routed netlist against the RTL          equivalent    equivalent
======================================  ============  ==============

The flow ran on 6 threads of 8 cores, shared for its first minutes with two
synthesis runs. The reset reaches 35,736 endpoints. The equivalence check
took 2 min 39 s with a peak of 9.4 GiB.

Twelve pins exceed the slew limit of 320 ps, by up to 12.3 ps (332.3 ps):
eight are outputs of hold buffers, the worst four among them, and four are
inputs of other cells. The repair at global route is skipped (section 3),
and no later repair resizes the hold buffers. With that repair, an earlier
run failed hold at BC at 16 outputs (−28.3 ps): the global route's estimate
of the clock tree at BC is 50 ps to 75 ps later than that of the routed
layout, so the repair saw the outputs with the least setup slack fail setup,
took out and upsized their hold buffers, and found hold met. The 60 ps margin holds for every
endpoint, which is why the run inserts some 93,000 hold buffers. The
outputs' hold at BC is captured at the WC insertion (section 2), 170 ps to
210 ps after the tree at BC reaches the launching registers, so every
output needs hold buffers.

5.2 Fabric interface
--------------------

``make pnr-fabric`` synthesizes the fabric interface alone, lays it out and
checks the routed netlist for equivalence with the RTL. The run was made on
the current RTL with the settings of section 3, each corner's ports timed
from its own tree (section 2). The figures are listed below.

======================================  ==============  ==============
Figure                                  Target          Measured
======================================  ==============  ==============
Cells, synthesized netlist              none given      308,878
Cells placed, fill and taps excluded    none given      495,903
Cell area                               none given      61,098 µm²
Utilization, floorplan and final        none given      20 %, 28 %
Signal nets routed                      all             498,428 of 498,428
Router DRC violations                   0               0
Max slew, capacitance, fanout           0, 0, 0         0, 0, 0
Hold buffers                            none given      4,449
Clock insertion after clock tree        none given      480 ps to 513 ps,
synthesis, WC and BC                                    286 ps to 327 ps
Routed tree, WC and BC                  none given      469 ps to 535 ps,
                                                        286 ps to 329 ps
Worst setup slack, WC                   0 ps or more    +56.3 ps
Worst setup slack, BC                   0 ps or more    +645.8 ps
Setup TNS, WC and BC                    0 ps            0 ps
Worst hold slack, WC and BC             0 ps or more    +75.1 ps, +34.3 ps
Inputs' hold, WC and BC                 0 ps or more    +115.3 ps, +106.1 ps
Outputs' hold, WC and BC                0 ps or more    +271.3 ps, +180.2 ps
``rst_ni`` recovery, WC and BC          0 ps or more    +449.4 ps, +1,007.5 ps
``rst_ni`` removal, WC and BC           0 ps or more    +294.3 ps, +195.5 ps
Layout wall time, peak memory           within 1 h      1 h 10 min 29 s,
                                                        10.1 GiB
Routed netlist against the RTL          equivalent      equivalent
======================================  ==============  ==============

The routed tree is the one that sign-off timed each corner from. The reset
reaches 2,338 endpoints. The layout ran on 6 threads of 8 cores, which a
CI run shared for most of it and a second layout for its first 20 minutes.
The equivalence check took 11 min 40 s with a peak of 10.5 GiB.

5.3 Layout size
---------------

The figures below were measured by ``make pnr`` on the current RTL with the
constraints of section 2. The run synthesizes the block, runs the netlist
from unknown state through reset and through one cluster test, lays the
block out and checks the routed netlist for equivalence with the RTL.

======================================  ==============  ==============
Figure                                  Target          Measured
======================================  ==============  ==============
Cells, synthesized netlist              none given      35,353
Cells placed, fill and taps excluded    none given      38,509
Register-file macros                    2               2
Cell area, macros included              none given      6,150 µm²
Signal nets routed                      all             39,443 of 39,443
Router DRC violations                   0               0
Max slew, capacitance, fanout           0, 0, 0         0, 0, 0
Hold buffers                            none given      585
Clock insertion, WC                     none given      180 ps to 202 ps
Clock insertion, BC                     none given      105 ps to 121 ps
Worst setup slack, WC                   0 ps or more    +289.9 ps
Worst setup slack, BC                   0 ps or more    +556.0 ps
Setup TNS, WC and BC                    0 ps            0 ps
Worst hold slack, WC                    0 ps or more    +59.0 ps
Worst hold slack, BC                    0 ps or more    +18.1 ps
Inputs' hold, WC and BC                 0 ps or more    +59.0 ps, +116.2 ps
Outputs' hold, WC and BC                0 ps or more    +197.8 ps, +64.1 ps
``rst_ni`` recovery, WC and BC          0 ps or more    +877.2 ps, +1,131.7 ps
``rst_ni`` removal, WC and BC           0 ps or more    +130.3 ps, +154.9 ps
Routed netlist against the RTL          equivalent      equivalent
Control outputs after reset from X      known           known
Cluster test ``smoke_atomic``, netlist  pass            pass
======================================  ==============  ==============

On 8 cores with 3 threads, shared with two synthesis runs, the run took
1 min 30 s: 10 s of synthesis, 1 s of gate-level runs, 1 min 12 s of
layout with a peak of 744 MiB, and 8 s of equivalence. The insertion delays of the
constraints were read from a first run under those of the earlier layout
(123 ps and 246 ps), which had also met every target, with 245 hold
buffers.

5.4 Job dispatcher
------------------

The figures below were measured by ``make pnr-dispatch`` on the current RTL
with the settings of section 3 and the constraints of section 2. The run
synthesizes the dispatcher, runs the netlist from unknown state through
reset and through one dispatcher test, lays it out and checks the routed
netlist for equivalence with the RTL.

======================================  ==============  ==============
Figure                                  Target          Measured
======================================  ==============  ==============
Cells, synthesized netlist              none given      166,327
Cells placed, fill and taps excluded    none given      200,417
Cell area                               none given      26,059 µm²
Signal nets routed                      all             201,168 of 201,168
Router DRC violations                   0               0
Max slew, capacitance, fanout           0, 0, 0         0, 0, 0
Hold buffers                            none given      22,006
Clock insertion, WC                     none given      298 ps to 328 ps
Clock insertion, BC                     none given      171 ps to 200 ps
Worst setup slack, WC                   0 ps or more    +140.5 ps
Worst setup slack, BC                   0 ps or more    +448.5 ps
Setup TNS, WC and BC                    0 ps            0 ps
Worst hold slack, WC                    0 ps or more    +91.6 ps
Worst hold slack, BC                    0 ps or more    +34.8 ps
Inputs' hold, WC and BC                 0 ps or more    +91.6 ps, +156.2 ps
Outputs' hold, WC and BC                0 ps or more    +244.9 ps, +34.8 ps
``rst_ni`` recovery, WC and BC          0 ps or more    +404.9 ps, +576.3 ps
``rst_ni`` removal, WC and BC           0 ps or more    +162.9 ps, +190.8 ps
Routed netlist against the RTL          equivalent      equivalent
Control outputs after reset from X      known           known
Dispatcher test ``dsp_smoke``, netlist  pass            pass
======================================  ==============  ==============

On 8 shared cores with 3 threads the run took 7 min 19 s, 4 min 25 s of it
layout with a peak of 2.8 GiB, and 53 s equivalence with a peak of 3.2 GiB.
Clock tree synthesis built a tree of six levels and about 720 buffers. A
first run under the insertion delays of the earlier layout (215 ps and
422 ps) with a hold margin of 20 ps failed hold at BC at 36 outputs
(−14.6 ps), because detailed routing took up to 42 ps from them, and the
margin was raised to 60 ps. Under the present constraints a margin of
20 ps also met every target, with 2,100 hold buffers and +7.5 ps at the
outputs at BC.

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

The misses below remain under the constraints of section 2, each after the
runs of section 5 or of ``make synth``, with its best figure and its reason.

=========================  ==================  ===============================
Miss                       Best figure         Reason
=========================  ==================  ===============================
Full size, slew            12 pins, up to      hold buffers are left unsized
                           332.3 ps of         once the repair at global
                           320 ps, every       route is skipped; with that
                           other target met    repair, hold at BC failed at
                                               16 outputs (−28.3 ps)
Fabric interface, layout   1 h 10 min 29 s     the 8 cores were shared with a
wall time                                      CI run and, for the first
                                               20 minutes, with a second
                                               layout; the run was not
                                               repeated alone
=========================  ==================  ===============================

``make synth`` meets the clock in both builds, but its least margin, that of
the memory lanes' forwarding loop (+14.5 ps in the fabric build, +99.1 ps in
the cluster build), moves with every change of the text elsewhere in the
build: it lay between −114.2 ps and +127.4 ps over the builds that led to
the current sources. The loop keeps one cycle by the interface
specification, section 6, and synthesis builds it just fast enough by its
own layout estimate, which times its chains of complex cells some 6 %
earlier than the netlist's timing does.

The tops other than the fabric interface take their latencies from the tree
after clock tree synthesis of an earlier run, and the routed tree can reach
the registers sooner. An earlier layout of ``make pnr`` under the same
constraints reached its first register at BC after 95.2 ps, against the
early latency of 105 ps; timed from its own routed tree by the sign-off
script, its inputs' hold at BC was +112.6 ps, where its report gave
+122.4 ps. The current layouts were not timed this way.

The fabric build's core is not laid out at the fabric size (section 1), and
the full-size cluster, the fabric interface and the L2 get no gate-level
run.
