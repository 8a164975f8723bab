===========================================
Siwa-SAU Layout
===========================================

1 Block
=======

The cluster build is laid out at the layout size (``SauLayoutCfg``, section
1.2 of the interface specification), because the full build is far larger
than the 40,000 cells at which a block is laid out reduced. The layout size
keeps every unit and every pipeline depth of the cluster build. The laid-out
top is ``sau_cluster_layout``, which holds ``sau_cluster`` with that
configuration and has the same ports. Its two memory lanes each map to one
``fakeregfile_128x64`` register-file macro of the ASAP7 platform.

2 Constraints
=============

The block runs on ``clk_i`` at 450 MHz (2,222 ps). Every port but the clock
has separate minimum and maximum delays, given as shares of the period in
the table below.

================================  ========  ========
Ports                             Minimum   Maximum
================================  ========  ========
Inputs, ``rst_ni`` included       5 %       30 %
Outputs                           5 %       30 %
================================  ========  ========

The requester resets (``req_rst_ni``) are sampled as data and are timed as
data inputs. The block reset (``rst_ni``) is asserted asynchronously. Its
paths are cut until placement has buffered its net, and from clock tree
synthesis on its release is timed as recovery and removal at the clear pins.
No other exception is set.

3 Flow settings
===============

The block is placed and routed by the stock OpenROAD flow on the ASAP7
platform. The settings that differ from the platform's defaults are listed
below.

=========================  ====================  ==========================================
Setting                    Value                 Reason
=========================  ====================  ==========================================
Corners                    WC and BC             both are timed for setup and hold
Core utilization           45 %                  room for repair buffers and the clock tree
Macro halo                 2 um                  the macros are small against the core
Macro placement            right edge of the     see below
                           core, unflipped
Hold margin                10 ps                 margin for the wire changes of routing
=========================  ====================  ==========================================

The macro library has one corner, so both corners read it.

The two macros are stacked against the right edge of the core with their
pins facing the cells. Their pins lie on M4 at the left edge, 24 nm from the
macro's own power stripes. A flipped macro, or one whose pins an M5 track
crosses, draws a via into the pin whose M4 enclosure breaks the spacing to
the stripe, so each macro is placed unflipped with its left edge halfway
between two M5 tracks. The next M5 track lies inside the macro, so V4 is
barred over the first 200 nm of each macro to keep vias off it. The macros
abut each other and the core edge, because rows narrower than 14 um beside
a macro get no tap cells.

4 Results
=========

The figures below were measured by ``make pnr``, which synthesizes the
block, runs the netlist from unknown state through reset and through one
cluster test, lays the block out and checks the routed netlist for
equivalence with the RTL.

======================================  ==============  ==============
Figure                                  Target          Measured
======================================  ==============  ==============
Cells, synthesized netlist              under 40,000    34,971
Register-file macros                    2               2
Cell area, macros included              none given      6,181 µm²
Signal nets routed                      all             40,062 of 40,062
Router DRC violations                   0               0
Worst setup slack, WC                   0 ps or more    +302.9 ps
Worst setup slack, BC                   0 ps or more    +619.5 ps
Setup TNS, WC and BC                    0 ps            0 ps
Worst hold slack, WC                    0 ps or more    +60.0 ps
Worst hold slack, BC                    0 ps or more    +16.6 ps
Worst ``rst_ni`` recovery slack, WC     0 ps or more    +1,210.8 ps
Worst ``rst_ni`` recovery slack, BC     0 ps or more    +1,406.6 ps
Worst ``rst_ni`` removal slack, WC      0 ps or more    +70.7 ps
Worst ``rst_ni`` removal slack, BC      0 ps or more    +68.8 ps
Routed netlist against the RTL          equivalent      equivalent
Control outputs after reset from X      known           known
Cluster test ``smoke_atomic``, netlist  pass            pass
======================================  ==============  ==============

The equivalence check compares the macros at their pins and lets an unknown
value of the RTL take any value. The RTL has such values where it reads past
the end of an array at the layout size: the class map registers above the
configured ones, and the tile select of a single-tile memory lane.

On 8 shared cores ``make pnr`` took 3 to 5 minutes, most of it in layout
(165 s in the last run), with 11 s of synthesis and 22 s of equivalence.

5 Gate level
============

The synthesized netlist is simulated with the ASAP7 cell models, without
timing, and with the project's own model of the register-file macro. All
state starts unknown. The block reset is held for four cycles and released
between edges, and for 40 cycles after the release every control output
(``req_ready_o``, ``rsp_valid_o``, the broadcast valid bits, ``drain_req_o``,
``db_irq_o``, ``sup_irq_o``, ``starve_o``, ``pready_o`` and ``pslverr_o``)
must be known. The same run checks the reset timing of section 9.1 of the
interface specification: no port is ready in cycle ``R``, every idle port is
ready from ``R + 1``, and no drain request is raised in the quiet cycles.

The cluster testbench also runs on the synthesized netlist, at the layout
size and without its lock-invariant checker, which binds into the lock banks
that the flat netlist no longer has. A stand-in for ``sau_cluster`` holds
the netlist and stops the elaboration at any other configuration.
