===========================================
Siwa-SAU Layout
===========================================

1 Block
=======

The cluster build is laid out at two sizes. The full size is the cluster
build itself (``SauClusterCfg``, section 1.2 of the interface
specification) with its 20 requesters, four lock banks, 512 doorbells and
32 register-file macros, and it is laid out by ``make pnr-full``. The
layout size (``SauLayoutCfg``) keeps every unit and every pipeline depth at
2 requesters, 8 locks and one memory bank. It takes a few minutes, so
``make pnr`` lays it out together with the gate-level runs of section 5.
The fabric build is not laid out.

The laid-out tops are listed below. Each memory lane maps its array to
``fakeregfile_128x64`` register-file macros of the ASAP7 platform, one per
128 rows.

==================  ==========================  ===========  ===========
Size                Top                         Lanes        Macros
==================  ==========================  ===========  ===========
Full                ``sau_cluster``             8            32
Layout size         ``sau_cluster_layout``      2            2
==================  ==========================  ===========  ===========

``sau_cluster_layout`` holds ``sau_cluster`` with the layout-size
configuration and has the same ports.

2 Constraints
=============

The block runs on ``clk_i`` at 450 MHz (2,222 ps). Both sizes have the same
constraints, in a file of their own. Every port but the clock has separate
minimum and maximum delays, given as shares of the period in the table
below.

================================  ========  ========
Ports                             Minimum   Maximum
================================  ========  ========
Inputs, ``rst_ni`` included       5 %       30 %
Outputs, ``time_o`` included      5 %       30 %
================================  ========  ========

The requester resets (``req_rst_ni``) are sampled as data and are timed as
data inputs. The block reset (``rst_ni``) is asserted asynchronously. Its
paths are cut until placement has buffered its net, and from clock tree
synthesis on its release is timed as recovery and removal at the clear pins.
No other exception is set.

3 Flow settings
===============

Both sizes are placed and routed by the stock OpenROAD flow on the ASAP7
platform. The settings that differ from the platform's defaults are listed
below.

=========================  ====================  ==========================================
Setting                    Value                 Reason
=========================  ====================  ==========================================
Corners                    WC and BC             both are timed for setup and hold
Core utilization           45 %                  room for repair buffers and the clock tree
Macro halo                 2 um                  the macros are small against the core
Macro placement            columns at the right  see below
                           of the core,
                           unflipped
Hold margin                10 ps                 margin for the wire changes of routing
=========================  ====================  ==========================================

The macro library has one corner, so both corners read it.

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
placement script sizes the array from the macro count and the core height:
a column takes at most 70 % of the core height, which gives four columns of
eight macros, centered on the core. Columns are 20 um apart, so the rows
between them keep their tap cells inside the 2 um halos. The macros are
taken in name order, so the four tiles of a lane stand together.

4 Results
=========

4.1 Full size
-------------

The figures below were measured by ``make pnr-full``, which synthesizes the
full cluster build, lays it out and checks the routed netlist for
equivalence with the RTL.

======================================  ==============  ==============
Figure                                  Target          Measured
======================================  ==============  ==============
Cells, synthesized netlist              none given      527,042
Register-file macros                    32              32
Cell area, macros included              none given      97,771 µm²
Signal nets routed                      all             675,133 of 675,133
Router DRC violations                   0               0
Worst setup slack, WC                   0 ps or more    +75.7 ps
Worst setup slack, BC                   0 ps or more    +484.2 ps
Setup TNS, WC and BC                    0 ps            0 ps
Worst hold slack, WC                    0 ps or more    +56.2 ps
Worst hold slack, BC                    0 ps or more    −1.25 ps (one endpoint)
Worst ``rst_ni`` recovery slack, WC     0 ps or more    +346.5 ps
Worst ``rst_ni`` recovery slack, BC     0 ps or more    +1,024.7 ps
Worst ``rst_ni`` removal slack, WC      0 ps or more    +124.0 ps
Worst ``rst_ni`` removal slack, BC      0 ps or more    +62.8 ps
Layout wall time                        within an hour  56 min
Layout peak memory                      under 23 GiB    9.1 GiB
Routed netlist against the RTL          equivalent      equivalent
======================================  ==============  ==============

The run was made before force-advance drops in the drain went through a
register, on the RTL otherwise as it stands. Its routed netlist was proved
equivalent to that RTL as a whole, in one check of 43 minutes on 4 threads
with a peak of 7.6 GiB. The 8 cores were shared with other jobs.

The one endpoint that misses hold at BC is the write-address pin of a
macro, fed by the write-back row register of its lane. The macro library
has one corner, so its hold time of 50 ps is that of the slow corner, and
detailed routing took 11 ps from the 10 ps margin that repair had left on
this path. A second run with a hold margin of 20 ps doubled the routing
overflow with its extra hold buffers and was stopped in global routing
after 77 minutes, with a peak of 7.0 GiB.

Most of the layout time went to clock tree synthesis and its hold repair,
which found 18,864 endpoints short of hold and inserted 52,688 hold
buffers. Detailed routing took 5 minutes. The layout also holds 644 pins
over the platform's slew limit, on long nets that routing detoured, which
the targets above do not cover.

4.2 Layout size
---------------

The figures below were measured by ``make pnr``, which synthesizes the
block, runs the netlist from unknown state through reset and through one
cluster test, lays the block out and checks the routed netlist for
equivalence with the RTL.

======================================  ==============  ==============
Figure                                  Target          Measured
======================================  ==============  ==============
Cells, synthesized netlist              none given      34,969
Register-file macros                    2               2
Cell area, macros included              none given      6,199 µm²
Signal nets routed                      all             40,204 of 40,204
Router DRC violations                   0               0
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

On 8 shared cores ``make pnr`` took 3 to 7 minutes, most of it in layout
(169 s and 316 s in the last two runs, with a peak of 761 MiB), with up to
13 s of synthesis and 24 s to 64 s of equivalence.

4.3 Equivalence
---------------

The equivalence check compares the macros at their pins. The netlist must
agree with the RTL for every value that an unknown of the RTL may take. No
array of the RTL is read out of range at either size: the register reads
and the macro tile select match each entry against the index. The only
unknown left in the reference is the value of a register update for the
case that no branch takes, which its select never passes on.

5 Gate level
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
