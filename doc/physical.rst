=================================
Seedsnipe-TLB physical design
=================================

.. sectnum::

.. contents::
   :local:
   :depth: 1

Flow
====

Seedsnipe-TLB is laid out one unit at a time with the stock
OpenROAD-flow-scripts on the ASAP7 PDK, at 400 MHz (2.5 ns) on the one clock
``clk``. The flow synthesizes each unit from the repository RTL with its own
Yosys script (slang frontend), then floorplans, places, builds the clock
tree, repairs setup and hold, routes and extracts parasitics with its default
steps. Nothing in the flow itself is changed. Each unit is described by one
configuration file and the constraints below, and the flow runs in a build
folder outside the source tree (``$(PNR_BUILD)/<unit>``, by default
``build/pnr/<unit>``).

The settings shared by every unit are given below.

==========================  ========================================  =======================================
Setting                     Value                                     Use
==========================  ========================================  =======================================
``SYNTH_HDL_FRONTEND``      ``slang``                                 SystemVerilog frontend of Yosys
``SYNTH_ARGS``              ``-noabc``                                no generic ABC pass before cell mapping
``ADDER_MAP_FILE``          empty                                     adders left to ABC
``ABC_CLOCK_PERIOD_IN_PS``  period of ``syn/sst.sdc`` (2500)          ABC delay target
``CORNER``                  ``WC``                                    slow corner for synthesis
``CORNERS``                 ``WC BC``                                 repair and sign-off at both corners
``WC_LIB_FILES``            slow RVT libraries and the unit's macros  SS, 0.63 V, 100 C
``BC_LIB_FILES``            fast RVT libraries and the unit's macros  FF, 0.77 V, 25 C
``MACRO_PLACE_HALO``        ``2 2``                                   keep-out around the macros (um)
``GDS_ALLOW_EMPTY``         ``fake.*``                                macros without layout
==========================  ========================================  =======================================

The files are listed below.

============================  ======================================================
File                          Contents
============================  ======================================================
``syn/pnr/common.mk``         settings shared by every unit
``syn/pnr/<unit>/config.mk``  top module, build parameters and floorplan of one unit
``syn/pnr/unit.sdc``          constraints of every unit laid out alone
``syn/pnr/signoff.tcl``       pass criteria, read from the routed result
``syn/pnr.mk``                ``make pnr`` and ``make pnr-<unit>``
============================  ======================================================

``make pnr-<unit>`` runs the flow for one unit and then ``signoff.tcl`` on its
routed result, and fails when any criterion of section 3 is missed.
``make pnr`` runs every unit in the order of section 2, one after another,
prints every unit's summary and fails if any unit failed. ``FLOW_HOME`` must
name the flow. ``PNR_CORES`` (default 2) sets the flow's thread count. These
targets are not part of CI.

Constraints
-----------

``syn/pnr/unit.sdc`` reads the same ``syn/sst.sdc`` as unit synthesis, so every
unit port carries the unit port budget of the interface specification, with a
separate minimum and maximum delay, and a port that is also a block port
carries the block port budget. Two things differ from synthesis: the reset
and the clock that the port delays are measured from.

Inside the block, a unit's ``rst_n`` is driven by the reset synchronizer
flop, so it is given the budget of a flop-driven unit input (30 % maximum,
1.5 % minimum) and its release is timed for recovery and removal once the
reset net has been buffered. The block port ``rst_n`` stays asynchronous and
untimed, as in synthesis.

The flop that drives or receives a unit port inside the block sits on the
same clock tree as the unit's own flops. A unit laid out alone therefore
measures its port delays from the clock arrival at one of its own flops
(``-reference_pin`` of ``set_input_delay`` and ``set_output_delay``, on the
register clock pin whose name sorts first) and not from the ideal clock at
the ``clk`` port. The effect in each stage is given below.

==================================  =================================================================
Stage                               Reference arrival
==================================  =================================================================
floorplan and placement             ideal clock, 0 ps, so the budgets apply as in synthesis
CTS repair, routing and sign-off    propagated insertion delay of the reference flop at WC and at BC
==================================  =================================================================

Because the arrival is propagated at each corner, the slow and fast corners
each get their own insertion delay. A clock latency on a virtual clock would
carry one value for both, and the fast-corner tree of the ring is about
100 ps shorter than the slow-corner one.

Any other flop of the tree may be clocked earlier or later than the
reference, by up to the tree's skew. Every port delay is widened by a skew
allowance of 75 ps towards the failing side of its check, as listed below.

=====================  ==========  ===========================================
Delay                  Allowance   Check made harder
=====================  ==========  ===========================================
input maximum          +75 ps      setup, the driver is clocked late
input minimum          -75 ps      hold, the driver is clocked early
output maximum         +75 ps      setup, the receiver is clocked early
output minimum         -75 ps      hold, the receiver is clocked late
=====================  ==========  ===========================================

The allowance was chosen from the ring's tree before these constraints were
used. The flow's ``clock_tree_synthesis`` command, run by hand on the
placement of the earlier ``pnr-ring`` run, built a tree with 58.9 ps of skew
at WC and 50.6 ps at BC. 75 ps covers it with 16 ps left for the differences
between runs. On that placement and tree, the new constraints left 476
endpoints with negative hold slack before repair, the worst at -59 ps, where
the ideal reference had left 4,148 endpoints and -267 ps.

The trees of the runs in section 4 are given below, measured with
``report_clock_latency`` over every register clock pin (rising edge). The
register block was read from the routed result of its first run with the
extracted parasitics, and the ring from its global-route result with the
placement estimate, because its run did not finish routing. The L1 was read
from its global-route result with the global-route estimate, for the same
reason. The reference columns give the early arrival at the reference flop,
which every hold check uses, and the late arrival, which every setup check
uses.

====  ======  ========  ========  ====  ===============  ==============  ==============
Unit  Corner  Min (ps)  Max (ps)  Skew  Reference early  Reference late  Target
====  ======  ========  ========  ====  ===============  ==============  ==============
regs  WC      125.8     148.0     22.3  129.3            141.7           ``pnr-regs``
regs  BC      69.4      85.9      16.4  73.6             80.0            ``pnr-regs``
ring  WC      284.4     351.7     67.3  297.6            318.1           ``pnr-ring``
ring  BC      189.8     250.4     60.7  202.2            216.7           ``pnr-ring``
l1    WC      320.4     354.1     33.7  322.0            337.0           ``pnr-l1``
l1    BC      206.7     230.0     23.3  208.3            217.9           ``pnr-l1``
====  ======  ========  ========  ====  ===============  ==============  ==============

In both units every flop lies within the allowance of the reference flop
(``byte_mask[0]`` in the register block, ``done_q[0]`` in the ring). The
widest gap is 54.1 ps, between the early reference arrival and the latest
flop of the ring at WC, which an output hold check must cover. Every flop of
the L1 lies within the allowance of its reference flop
(``l1_core_req_ready``) too, the latest 32.1 ps after its early arrival at
WC. There are no other timing exceptions.

Layout units
============

A unit past about 40,000 cells is laid out at a reduced build size, to keep
the flow's memory within one machine. The units, their build
parameters and the reason for each size are given below. The full-size cell
counts are from ``make synth-<unit>``.

=====  ======================  =============================  =========  ================  =============================================================
Unit   Top module              Build parameters               Full size  Floorplan         Size laid out
=====  ======================  =============================  =========  ================  =============================================================
regs   ``sst_regs``            16 cores, 4 slices, 8 walkers  7,058      40 % utilization  full size
ring   ``sst_shootdown_ring``  16 cores, 4 slices             18,018     18 % utilization  full size, die sized for its 4,506 signal pins
axi    ``sst_axi_port``        8 walkers                      6,761      40 % utilization  full size
xbar   ``sst_xbar``            4 cores, 1 slice               144,976    200 x 200 um die  small build, die sized for its 7,466 signal pins
l1     ``sst_l1_tlb``          1 slice port                   71,107     40 % utilization  one slice port (65,612 cells), the 48-entry array has no size parameter
pool   ``sst_walker_pool``     1 slice, 2 walkers             187,049    40 % utilization  small build, walk caches at full size
slice  ``sst_l2_slice``        slice 0 (no size parameter)    754,264    40 % utilization  whole, once its small arrays are in row-wide macros
=====  ======================  =============================  =========  ================  =============================================================

Every die is square, with a 2 um margin (4 um for the slice) from the core
to the die edge. The pin placer puts about ten pins on each micron of edge
(M4 and M5, two tracks apart), so a unit with many ports is sized by its
edge rather than its cells. The cell counts at the reduced sizes are measured
by the layout runs. The L1's count is taken after the flow's synthesis step
(``pnr-l1``).

The slice reads the LEF and Liberty views of the ``fakeregfile_*`` macros
through ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``. The L1 and slice
instances differ only in their identification parameter (``L1_ID``,
``SLICE_ID``), and one of each is laid out.

A reduced build leaves out the paths that grow with the core and slice
counts: the crossbar's grouped arbiter over 32 L1s, the pool's ready offer
over four slices and the L1's four slice ports. At full size these paths are
timed before placement only, by ``make synth-<unit>``.

Pass criteria
=============

``signoff.tcl`` loads the routed design (``6_final.odb``), its constraints
(``6_final.sdc``) and the parasitics that the flow extracted
(``6_final.spef``), with propagated clocks. A unit passes when every
criterion below holds. A missing file or report, or a corner or path group
with no path, fails the unit.

=======================  ===================================================================
Criterion                Rule
=======================  ===================================================================
routing                  every signal net with a driver and a load has wires
router DRC               ``5_route_drc.rpt`` exists and lists no violation
clock                    ``clk`` has the period of ``syn/sst.sdc`` (2500 ps)
setup                    no negative slack at WC or BC
hold                     no negative slack at WC or BC
recovery and removal     timed at WC and BC, no negative slack
port delays              every port but ``clk`` has a minimum and a maximum delay
constraint check         no unclocked register, unconstrained endpoint or loop
=======================  ===================================================================

The summary is printed and kept in ``reports/asap7/<unit>/base/signoff.txt``
of the unit's build folder. Run time and peak memory are summed from the
flow's own step logs.

Results
=======

Every figure below was printed by the named make target on the RTL of this
repository, with the constraints of section 1.1. Cells exclude fillers, tap
cells and decaps, and the area and utilization include every placed cell.
The flow ran with three threads on a shared machine, and its time is the sum
of the flow's own step times. The layout results are given below.

====  ===  ======  ==========  ==========  ===========  =============  ==============  =========  ===========  ============
Unit  Run  Cells   Area (um2)  Core util.  Die (um)     Unrouted nets  DRC violations  Flow time  Peak memory  Target
====  ===  ======  ==========  ==========  ===========  =============  ==============  =========  ===========  ============
regs  1    9,049   1,281.8     44.3 %      58.0 x 58.0  0              0               7,729 s    3.6 GB       ``pnr-regs``
regs  2    9,359   1,304.4     45.0 %      58.0 x 58.0  0              0               2,730 s    3.7 GB       ``pnr-regs``
axi   1    12,069  1,766.2     44.1 %      67.5 x 67.5  0              0               5,179 s    4.6 GB       ``pnr-axi``
====  ===  ======  ==========  ==========  ===========  =============  ==============  =========  ===========  ============

The worst slack of each check and the setup and hold TNS, in ps, are given
below.

====  ===  ======  =====  =========  =====  ========  ========  =======  ============
Unit  Run  Corner  Setup  Setup TNS  Hold   Hold TNS  Recovery  Removal  Target
====  ===  ======  =====  =========  =====  ========  ========  =======  ============
regs  1    WC      469.4  0.0        38.3   0.0       1,208.2   46.9     ``pnr-regs``
regs  1    BC      583.3  0.0        -3.6   -101.4    1,471.0   3.8      ``pnr-regs``
regs  2    WC      409.9  0.0        61.4   0.0       1,181.3   67.4     ``pnr-regs``
regs  2    BC      554.0  0.0        5.1    0.0       1,459.0   15.3     ``pnr-regs``
axi   1    WC      382.7  0.0        36.8   0.0       1,444.3   67.5     ``pnr-axi``
axi   1    BC      540.3  0.0        -8.7   -171.4    1,568.4   9.9      ``pnr-axi``
====  ===  ======  =====  =========  =====  ========  ========  =======  ============

The first register block run failed on hold at BC. After CTS, 459 endpoints
missed hold by up to 61.6 ps, and the flow's repair met them with 593 hold
buffers against its placement estimate. The routed extraction left 88
endpoints short by up to 3.6 ps. The worst is ``log_in_q[45]``, loaded from
``pool_regs_log[45]``, and most of the others are ``regs_ring_dest`` and
``regs_cfg`` outputs, short by 0.9 ps to 2.5 ps. The misses come from the
difference between the repair's parasitic estimate and the routed
extraction, not from a constraint or an RTL path, so the second run sets a
hold repair margin of 10 ps (``HOLD_SLACK_MARGIN`` in
``syn/pnr/common.mk``) for the CTS and global-route repairs. It resumed from the placement of the first run,
because the steps before CTS do not read the margin, so its flow time
counts the first run's steps up to placement. The second run passes every
criterion. Its CTS repair met 473 endpoints with 898 hold buffers.

``s_apb_pslverr`` missed the 2 % hold margin of the APB receiver by 1.3 ps at
the fast corner before placement (``synth-regs``). In the routed result of
the second run it meets the margin, with the 75 ps allowance on top, by
18.5 ps at BC and 181.7 ps at WC (``report_checks`` run by hand).

The first memory port run was started before the repair margin was set,
and it failed the same way. After CTS, 722 endpoints missed hold by up to
61.8 ps and 982 hold buffers met them, and after routing 82 endpoints at BC
were short by up to 8.7 ps. Nearly all are AR, AW and W outputs, the worst
``m_axi_araddr[39]``. ``m_axi_awaddr``, which missed the receiver's 2 %
hold margin by 2.8 ps before placement (``synth-axi``), misses the margin
with the 75 ps allowance by 5.4 ps at BC and meets it by 134.3 ps at WC. A
second run with the 10 ps margin, resumed from the first run's placement,
was stopped after clock tree synthesis, so the memory port has no passing
layout yet. Both runs took the RTL before the port gained its same-cycle
mark input (``pool_axi_mark``).

The shootdown ring did not finish (``pnr-ring``). With the new constraints it
passed clock tree synthesis and global routing. After CTS, 421 endpoints
missed hold by up to 62.1 ps, and 1,090 hold buffers met them. Detailed
routing was
stopped by hand after 51 minutes at about a quarter of its first pass,
because its memory had reached 9.3 GB and grew by about 3 GB with each
tenth of the pass, more than the shared machine could hold. The figures of
its global-route result, timed by hand with the placement estimate, are
given below. They are not a sign-off result, because the ring has no routed
layout.

====  ======  =============  ========  ========  =======  =======  ============
Unit  Cells   Die (um)       Setup WC  Setup BC  Hold WC  Hold BC  Target
====  ======  =============  ========  ========  =======  =======  ============
ring  26,372  127.0 x 127.0  285.1     485.3     32.4     0.0      ``pnr-ring``
====  ======  =============  ========  ========  =======  =======  ============

No endpoint of the ring had negative slack at that stage.

The L1 did not finish either (``pnr-l1``). The flow synthesized it with one
slice port to 65,612 cells (9,521.1 um2) and placed it on a 158.3 um square
die. Synthesis alone took 67 minutes, nearly all of it in ABC, which got
about a third of a CPU on the shared machine. The clock tree has 10,342
sinks. After CTS, 1,055 endpoints missed hold by up to 78.4 ps, the worst a
removal check on the reset of a completion flop, and 3,183 hold buffers met
them. Global routing left no overflow on any layer, with 538,878 um of
wire, and its repair found no setup violation and met 41 hold endpoints
with 41 buffers. The steps up to global routing took 9,418 s in all, with a
peak of 1.9 GB. Detailed routing was stopped by hand after 15 minutes, still
in pin access at 1.1 GB, because the routing could not finish in the time
left for the run. The global-route result, timed by hand with the
global-route estimate, is given below in ps. It is not a sign-off result,
because the L1 has no routed layout.

====  ======  ======  =====  =====  ========  =======  ==========
Unit  Corner  Cells   Setup  Hold   Recovery  Removal  Target
====  ======  ======  =====  =====  ========  =======  ==========
l1    WC      68,493  73.1   83.6   936.1     132.7    ``pnr-l1``
l1    BC      68,493  339.7  10.3   1,293.1   31.2     ``pnr-l1``
====  ======  ======  =====  =====  ========  =======  ==========

No endpoint of the L1 had negative slack at that stage. The worst setup
path at WC runs from the miss-queue state to a G-stage permission bit of
the entry array, and the worst hold path at BC ends at the completion
output ``l1_core_cpl``.

The crossbar, walker pool and slice have not been laid out, because the
time went to the runs above.

Notes
=====

The fast-corner library of the simple cells carries one more timing arc on
the XOR, XNOR and half-adder cells than the slow-corner library, and the flow
prints warning STA-1111 for each. The extra arc is left unused at the fast
corner, and both corners still time these cells through their other arcs.

The register-file macros have one Liberty view, which is read at both
corners.

``SYNTH_ARGS = -noabc`` was compared on the register block at the flow's
synthesis step (``pnr-regs``, and the flow's ``synth`` target run by hand
with the setting empty): 8,169 cells and 1,166.1 um2 with it, 8,024 cells
and 1,156.7 um2 without it. It does not reduce area there. It is kept for
every unit, and the larger units have not been compared.
