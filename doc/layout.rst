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

The job dispatcher is laid out whole, at full size.

The laid-out tops and their make targets are listed below.

================  ==================  ===========  ======  ================
Target            Top                 Size         Macros  Cells (synthesis)
================  ==================  ===========  ======  ================
``pnr``           sau_cluster_layout  layout size  2       34,969
``pnr-full``      sau_cluster         full         32      528,182
``pnr-fabric``    sau_fabric_if       full         none    309,350
``pnr-dispatch``  sau_dispatch        full         none    174,410
================  ==================  ===========  ======  ================

``sau_cluster_layout`` holds ``sau_cluster`` with the layout-size
configuration and has the same ports. ``pnr`` also runs the synthesized
netlist through reset and through one cluster test (section 6), and
``pnr-dispatch`` does the same for the dispatcher.

2 Constraints
=============

Every top runs on ``clk_i`` at 450 MHz (2,222 ps). Both cluster sizes share
one constraint file, and the fabric interface and the dispatcher have their
own. Every port but the clock has separate minimum and maximum delays, given
as shares of the period in the table below.

================================  ========  ========
Ports                             Minimum   Maximum
================================  ========  ========
Inputs, ``rst_ni`` included       5 %       30 %
Outputs                           5 %       30 %
================================  ========  ========

On the fabric interface these budgets also apply to the virtual ports, the
grants and the advance holds that face the core.

The requester resets (``req_rst_ni``) are sampled as data and are timed as
data inputs. The block reset (``rst_ni``) is asserted asynchronously. Its
paths are cut until placement has buffered its net, and from clock tree
synthesis on its release is timed as recovery and removal at the clear and
set pins. No other exception is set.

The port delays are counted from the clock at the port, while the clock
reaches the registers some 480 ps later at full size. The inputs therefore
miss hold by up to 325 ps before repair, which puts long chains of hold
buffers behind them. The full-size cluster gets some 84,000 hold buffers.

3 Flow settings
===============

Every top is placed and routed by the stock OpenROAD flow on the ASAP7
platform, at the WC and BC corners, both timed for setup and hold. The
macro library has one corner, so both corners read it. The settings that
differ from the platform's defaults are listed below.

======================  ===========  ========  ========  ========
Setting                 Layout size  Full      Fabric    Dispatch
======================  ===========  ========  ========  ========
Core utilization        45 %         40 %      40 %      50 %
Placement density       0.60         0.56      0.56      0.62
Hold margin             10 ps        20 ps     20 ps     20 ps
Slew and cap. margin    none         20 %      20 %      none
Pins on the right edge  allowed      none      allowed   allowed
======================  ===========  ========  ========  ========

The macro's hold time of 50 ps is a slow-corner figure that holds at BC as
well, where it meets the fastest data paths of the block. Repair stops at
the margin, and with 10 ps detailed routing took 11 ps from a macro
write-address path, so the full size is repaired to 20 ps. The lower
utilization and density give room for the extra hold buffers. The slew and capacitance margins make repair leave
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
``syn/layout/asap7.mk``, which sets the corners and the two scripts that the
flow runs: the reset timing before clock tree synthesis and the sign-off
report after the final stage. The report script (``layout_report.py``) reads
that report and the flow's logs and checks each figure against its target.

5 Results
=========

5.1 Full size
-------------

The figures below were measured by ``make pnr-full`` on the current RTL,
which synthesizes the full cluster build, lays it out and checks the routed
netlist for equivalence with the RTL.

======================================  ==============  ==============
Figure                                  Target          Measured
======================================  ==============  ==============
Cells, synthesized netlist              none given      528,182
Cells placed, fill and taps excluded    none given      694,320
Register-file macros                    32              32
Cell area, macros included              none given      100,152 µm²
Signal nets routed                      all             708,370 of 708,370
Router DRC violations                   0               0
Max slew violations                     0               28 (known issues)
Max capacitance, fanout violations      0, 0            0, 0
Worst setup slack, WC                   0 ps or more    +77.7 ps
Worst setup slack, BC                   0 ps or more    +549.9 ps
Setup TNS, WC and BC                    0 ps            0 ps
Worst hold slack, WC                    0 ps or more    +26.3 ps
Worst hold slack, BC                    0 ps or more    −0.19 ps at one endpoint (known issues)
Worst ``rst_ni`` recovery slack, WC     0 ps or more    +185.2 ps
Worst ``rst_ni`` recovery slack, BC     0 ps or more    +900.1 ps
Worst ``rst_ni`` removal slack, WC      0 ps or more    +268.7 ps
Worst ``rst_ni`` removal slack, BC      0 ps or more    +121.9 ps
Layout wall time                        within an hour  58 min 44 s
Layout peak memory                      under 23 GiB    8.7 GiB
Routed netlist against the RTL          equivalent      equivalent
======================================  ==============  ==============

The flow ran on 6 threads of 8 cores shared with other jobs. Clock tree
synthesis gave a latency of 475 ps to 489 ps. Hold repair then found
21,974 endpoints short of hold and inserted 62,276 hold buffers, and after
global routing another 21,770. Global routing ended with 3,971 edges over
their adjusted capacity, each with tracks still free, and its tightest spot
at 113 % of what detailed routing can fill, within the macro array.
Detailed routing left no violation.

The routed netlist was proved equivalent to the RTL as a whole, in one
check of 19 min 37 s with a peak of 8.5 GiB.

With the 20 ps margin the worst hold slack at a macro pin is +14.0 ps at BC
(a write-data pin) and +78.6 ps at WC, read from the final layout, where a
margin of 10 ps had left a write-address pin 1.25 ps short. The one endpoint
that misses hold at BC is a register-to-register path from the register
block to the fairness monitor (``class_map_q[483]``) through one inverter.
The clock reaches the capturing register 42 ps after the launching one, and
detailed routing took the whole margin of this path, which repair had left
without hold buffers. The 28 pins over the platform's slew limit of 320 ps
reach at most 330.8 ps, at WC.

A first run with the same settings but the pins placed by wire length put
3,802 of the 4,723 pins on the right edge beside the macro array. Its hold
repair inserted 47,423 buffers, nearly all of them in the right quarter of
the core, and global routing still left an overflow of 16,594 tracks after
its first repair. That run was stopped during global routing, 48 minutes
in.

5.2 Fabric interface
--------------------

``make pnr-fabric`` synthesizes the fabric interface alone, lays it out and
checks the routed netlist for equivalence with the RTL. Synthesis gives
309,350 cells, 12,578 of them registers, with an estimated 7 ps to spare at
the slow corner on a path from the interface's registers to the response
channel. The first layout run had not finished when these figures were
taken. Global placement alone took 23 minutes on 4 threads, while the
full-size cluster was being checked, and the cell area grew from
43,321 µm² to 53,769 µm² in placement repair, half the core.

After clock tree synthesis (latency 413 ps to 421 ps) setup repair ended at
−219.6 ps over 2,300 endpoints, the worst of them virtual-port requests
(``port_req_o``) against the output budget of 30 % of the period. These
outputs come from the table reads without a register, and the budget is
counted from the clock at the port, so the clock latency at the launching
registers is lost as well. In the fabric build the same paths end in the
core's port queues, and ``make synth`` times the whole build with +3.9 ps to
spare against the period less 100 ps. The output budget of the core-facing
ports must be set from the core's own input paths before the layout can
close.

5.3 Layout size
---------------

The figures below were measured by ``make pnr`` on the current RTL, which
synthesizes the block, runs the netlist from unknown state through reset and
through one cluster test, lays the block out and checks the routed netlist
for equivalence with the RTL.

======================================  ==============  ==============
Figure                                  Target          Measured
======================================  ==============  ==============
Cells, synthesized netlist              none given      34,969
Cells placed, fill and taps excluded    none given      39,258
Register-file macros                    2               2
Cell area, macros included              none given      6,150 µm²
Signal nets routed                      all             40,204 of 40,204
Router DRC violations                   0               0
Max slew, capacitance, fanout           0, 0, 0         0, 0, 0
Worst setup slack, WC                   0 ps or more    +323.8 ps
Worst setup slack, BC                   0 ps or more    +650.2 ps
Setup TNS, WC and BC                    0 ps            0 ps
Worst hold slack, WC                    0 ps or more    +60.4 ps
Worst hold slack, BC                    0 ps or more    +16.8 ps
Worst ``rst_ni`` recovery slack, WC     0 ps or more    +1,133.9 ps
Worst ``rst_ni`` recovery slack, BC     0 ps or more    +1,376.9 ps
Worst ``rst_ni`` removal slack, WC      0 ps or more    +80.6 ps
Worst ``rst_ni`` removal slack, BC      0 ps or more    +70.0 ps
Routed netlist against the RTL          equivalent      equivalent
Control outputs after reset from X      known           known
Cluster test ``smoke_atomic``, netlist  pass            pass
======================================  ==============  ==============

On 8 shared cores the run took 4 min 26 s: 13 s of synthesis, 216 s of
layout with a peak of 761 MiB, and 36 s of equivalence.

5.4 Job dispatcher
------------------

The dispatcher was not laid out again after its rules and scripts were
merged with those of the cluster. A dry run of ``make pnr-dispatch`` gives
the same steps and commands as before, apart from the shared report script,
the name of the sign-off report and the run time printed by the
equivalence step. The figures below are those of its last run.

======================================  ==============  ==============
Figure                                  Target          Measured
======================================  ==============  ==============
Signal nets routed                      all             184,596 of 184,596
Router DRC violations                   0               0
Worst setup slack, WC and BC            0 ps or more    +184.5 ps, +546.6 ps
Worst hold slack, WC and BC             0 ps or more    +68.7 ps, +29.8 ps
Worst ``rst_ni`` recovery, WC and BC    0 ps or more    +251.7 ps, +574.3 ps
Worst ``rst_ni`` removal, WC and BC     0 ps or more    +134.5 ps, +90.0 ps
Routed netlist against the RTL          equivalent      equivalent
======================================  ==============  ==============

That run predates the count of max slew, capacitance and fanout violations
in the report.

5.5 Equivalence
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

The full-size cluster and the fabric interface get no gate-level run.

7 Known issues
==============

The misses below remain. The first two are those of the full-size cluster
after two layout runs, and the last is that of the fabric interface after
one. Each is listed with its best figure and its reason.

=========================  ==================  ===============================
Miss                       Best figure         Reason
=========================  ==================  ===============================
Hold at BC, one endpoint   −0.19 ps            42 ps of clock skew between the
                                               register block and the fairness
                                               monitor, and detailed routing
                                               took the 20 ps margin
Max slew, full size        28 pins, at most    hold and setup repair after
                           330.8 ps of 320 ps  the last slew repair, and
                                               routing detours
Fabric interface setup     −219.6 ps after     the 30 % output budget of the
                           clock tree          core-facing ports, above what
                           synthesis, run      the core's port queues take
                           unfinished
=========================  ==================  ===============================

The fabric build's core is not laid out at the fabric size (section 1), and
the full-size cluster and the fabric interface get no gate-level run.
