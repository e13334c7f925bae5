=================================
Seedsnipe-TLB physical design
=================================

.. sectnum::

.. contents::
   :local:
   :depth: 1

Flow
====

Seedsnipe-TLB is laid out unit by unit from the repository RTL with the
stock OpenROAD-flow-scripts on the ASAP7 PDK, at 400 MHz (2.5 ns) on the one
clock ``clk``, through Yosys (slang frontend) and the flow's own steps, which
are not changed. Each unit is set up by ``syn/pnr/<unit>/config.mk`` and any
step hooks beside it, over ``syn/pnr/common.mk`` and the constraints of
``syn/pnr/unit.sdc`` (section 3).

The ring (run 3), the fence table (run 1), the memory port (run 4), the
crossbar (run 7) and the slice core (run 5) were laid out by ``make
pnr-<unit>`` from the present RTL and constraints, and every one but the
crossbar passes (section 8). The register block
(run 4), the L1 (run 6) and the walker pool (run 6) were laid out earlier
from the present RTL, and no constraint or setting of theirs has changed
since, but they were not run again. The 4 KiB bank (run 5) and the 2 MiB
bank (run 3) were laid out from the present RTL with the bank shares that
section 3.2 gives before two of them were moved, and are only re-timed
against the present ones, so ``make pnr-bank`` and ``make pnr-bank2m`` have
not been run with the present constraints.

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
``HOLD_SLACK_MARGIN``       10 (ps)                                   hold repair target, unless the unit sets its own
``MACRO_PLACE_HALO``        ``2 2``                                   keep-out around the macros (um)
``GDS_ALLOW_EMPTY``         ``fake.*``                                macros without layout
==========================  ========================================  =======================================

``make pnr-<unit>`` (``syn/pnr.mk``) runs the flow for one unit in
``$(PNR_BUILD)/<unit>`` (by default ``build/pnr/<unit>``), then
``syn/pnr/signoff.tcl`` on its routed result, and fails when any criterion of
section 6 is missed. A unit's folder is cleared first when its RTL,
constraints or settings differ from those of its last run, because the flow
rebuilds a step only on newer RTL. ``make pnr`` runs the register block,
ring, fence table and memory port together, each under 6 GB, then the other
units one at a time, prints every summary and fails unless every unit passed
in that run. ``FLOW_HOME`` must name the flow, and ``PNR_CORES`` (by default
the machine's core count) sets the thread count of each unit. ``make pnr-ports-<unit>
SLACK_PORTS=<pattern>`` (``syn/pnr/port_slack.tcl``) re-times a routed unit
against the present SDC and fails on any negative slack through the named
ports or in the whole unit, at WC or BC. Both scripts take their worst paths
from ``syn/pnr/worst_path.tcl``. These targets are not part of CI.

``SYNTH_ARGS = -noabc`` does not reduce area on the register block, the one
unit compared, with 8,169 cells and 1,166.1 um2 against 8,024 cells and
1,156.7 um2 without it (``pnr-regs``, and the flow's ``synth`` target run by
hand with the setting empty). The fast-corner library carries one more timing
arc on the XOR, XNOR and half-adder cells than the slow-corner one, and the
flow prints warning STA-1111 for each. That arc is left unused, and both
corners time these cells through their other arcs. The register-file macros
have one Liberty view, which is read at both corners.

Layout units
============

A unit past about 40,000 cells is laid out at a reduced build size, to keep
the flow's memory within one machine. The units are given below, with the
full-size cell count of ``make synth-<unit>`` and the laid-out count of the
flow's synthesis step (``pnr-l1``, ``pnr-pool``). The fence table has no
synthesis run of its own, because ``make synth-top`` maps it with the top,
so its count is that of the flow's synthesis step (``pnr-fence``).

======  ======================  =========  ===========================================  ==============================================
Unit    Top module              Full size  Laid out                                     Paths left out
======  ======================  =========  ===========================================  ==============================================
regs    ``sst_regs``            7,118      full size (16 cores, 4 slices, 8 walkers)    none
ring    ``sst_shootdown_ring``  18,018     4 cores, 1 slice                             arrival order over 16 issuers, 11 stages
fence   ``sst_fence_table``     9,091      full size (16 issuers, flow synthesis)       none
axi     ``sst_axi_port``        9,974      full size (8 walkers)                        none
xbar    ``sst_xbar``            152,376    4 cores, 1 slice                             grouped arbiter over 32 L1s
l1      ``sst_l1_tlb``          70,752     1 slice port, 12 entries (28,635 cells)      four slice ports, 48-entry compares with
                                                                                        their hit reductions and response select
pool    ``sst_walker_pool``     192,874    1 slice, 2 walkers, walk caches of 8, 8      ready offer over four slices, compares
                                           and 4 entries (43,838 cells)                 against full-size walk caches
bank    ``sst_l2_array``        129,860    4 KiB bank, 4 contexts instead of 32         flash select and tag compares at 5-bit tags
bank2m  ``sst_l2_array``        18,834     2 MiB superpage bank, full size              none inside the bank
slice   ``sst_l2_slice_core``   131,173    slice 0 core without its banks, 8            context match over 32 entries, MSHR match
                                           contexts, 4 MSHRs and 4 issuers              over 16, coverage table and sweep over 16
                                                                                        issuers
======  ======================  =========  ===========================================  ==============================================

The paths left out are timed at full size before placement only, by
``make synth-<unit>``. The slowest L1 entry path had 295.1 ps of WC setup
slack after global routing at 12 entries (run 3), where the same kind of path
had 73.1 ps at 48 entries (``pnr-l1`` run 1, made with 48 entries). Every path
that crosses a bank's boundary is timed in each part only against its share
of the budget (section 3.2).

The ring is laid out reduced although it is under 40,000 cells, because at
full size its detailed routing reached 9.3 GB a quarter into the first pass
(``pnr-ring``).
The L1's 48 entries and the pool's 160 walk-cache entries are flops that make
up most of each unit (two thirds of the L1's 65,612 cells with one slice
port and 48 entries, ``pnr-l1`` run 1), so they are reduced through
``N_ENTRIES`` and ``*_CACHE_ENTRIES``.

The L2 slice synthesizes to 297,630 cells with 112 register-file macros
(``synth-slice``). Counted per module as that run maps them one at a time,
its four array banks hold 171,251 cells and the 4 KiB bank alone 129,860,
with 7,742 flops and 24 macros, so the slice is laid out as the 4 KiB bank, the 2 MiB bank and the
core (``sst_l2_slice`` holds only the core and the banks). The flash-scope
selects of the 4 KiB bank's 1,024 entries on 5-bit context tags make up most
of it, hence its 4 contexts and 2-bit tags (``CONTEXTS``). The NAPOT piece
clear adds one flop per 4 KiB entry and shares the flash's context select.
The wider entries of Svnapot and Svpbmt (170 payload bits, 58 duplicate-tag
bits) still fit the macro columns of release 1.0, so no macro is added. The 1 GiB and
512 GiB banks, the 2 MiB bank's module with half its sets, are not laid out.
The core holds
the lookup pipeline, the invalidation engine with its 40 duplicate-tag
macros, the MSHRs and the context table.

At 4 contexts most of the core's cells are in the MSHRs and the engine's
per-issuer sweep compares, so ``MSHRS`` and ``ISSUERS`` reduce the MSHRs (with their walk-epoch holders) and the fence issuers whose
descriptors the core keeps. A message of a higher issuer is ignored and its
done bit tied low. The context table must keep more entries than the MSHRs
and the compare stage can pin, hence 8 contexts. The core alone at this size
maps to 37,439 cells after flattening, and to the module counts below before
it, by the Yosys script of ``make synth-slice`` (``syn/synth.tcl``) run by
hand with ``sst_l2_slice_core`` as its top and these parameters.

============================  ======  =====  ======
Module                        Cells   Flops  Macros
============================  ======  =====  ======
``sst_inval_engine``          17,272  453    40
``sst_l2_mshr``               10,803  2,798  0
``sst_l2_ctx_table``          4,676   872    0
``sst_l2_slice_core`` itself  5,009   942    0
Total                         37,760  5,065  40
============================  ======  =====  ======

The top never sets these layout-only parameters, so every build has the
specified sizes. The reduced L1, core and bank are simulated by their unit
testbenches (``unit-l1_12``, ``unit-l2_core``, and ``unit-l2_bank`` with 4
contexts and 2 MSHRs). The L1 and slice instances differ only in ``L1_ID``
and ``SLICE_ID``, so one of each is laid out.

Port budgets
============

Unit ports
----------

``syn/pnr/unit.sdc`` reads the same ``syn/sst.sdc`` as unit synthesis, so
every port carries the budget of the interface specification, given below
as shares of the period. The maximum is the share used outside the unit, and
the minimum the earliest change after the edge (input) or the receiver's hold
need (output). A later line of ``syn/sst.sdc`` overrides an earlier one.

=====================================================  =======  =======  =======  =======  ==========================================
Ports                                                  In max   In min   Out max  Out min  Path
=====================================================  =======  =======  =======  =======  ==========================================
unit ports (``cfg*``, ``regs_*``, ``ring_*``,          30 %     1.5 %    70 %     0 %      flop to flop between units
``slice_*``, ``pool_*``, ``axi_*``, ...)
``rst_n`` of a unit                                    30 %     1.5 %    n/a      n/a      from the reset synchronizer flop
``table_*``                                            30 %     1.5 %    n/a      n/a      from a fence-table flop in the top
``table_l1_desc_arrive``, ``table_l1_desc_overwrite``  40 %     1.5 %    n/a      n/a      ring 19 %, top decode 21 %, L1 60 %
``ring_l1_msg*``                                       30 %     1.5 %    81 %     0 %      ring 19 % to the fence table, L1 input as
                                                                                           flop-driven
``arrive_*`` (fence table)                             19 %     1.5 %    n/a      n/a      ring 19 %, top decode 21 %, L1 60 %
``retire`` (fence table)                               30 %     1.5 %    n/a      n/a      from a ring flop
``desc_*`` (fence table)                               n/a      n/a      70 %     0 %      from a fence-table flop
``desc_arrive``, ``desc_overwrite`` (fence table)      n/a      n/a      60 %     0 %      ring 19 %, top decode 21 %, L1 60 %
``xbar_slice_*``, ``xbar_l1_req_ready``                75 %     1.5 %    25 %     0 %      L1 30 %, crossbar 45 %, slice 25 %
``xbar_l1_land*``                                      65 %     1.5 %    35 %     0 %      slice 30 %, crossbar 35 %, L1 35 %
``pool_axi_mark``                                      65 %     1.5 %    35 %     0 %      ring 30 %, pool 35 %, port 35 %
``core_*``, ``*_core_*``                               30 %     5 %      30 %     0 %      block port from or to a core flop
``m_axi_*``, ``s_apb_*``                               50 %     5 %      50 %     2 %      block port across an interconnect
``fault_irq``                                          n/a      n/a      50 %     0 %      block port to the interrupt controller
=====================================================  =======  =======  =======  =======  ==========================================

The block port ``rst_n`` is untimed, but a unit's ``rst_n`` comes from the
reset synchronizer flop, so its release is timed for recovery and removal.

The fence table shared by the two L1s of a core sits in the top. The L1
receives its active bits, descriptors and evicted descriptor
(``table_l1_desc_active``, ``table_l1_desc_fence``, ``table_l1_desc_evict``)
from the table's flops. The arrival and overwrite bits are decoded in the top
from the ring message in the cycle it reaches the node of the L1 pair. The
table is laid out alone (``pnr-fence``), so that decode is an
input-to-output path of the unit. Its hold check needs about 112 ps of delay
at BC (the 1.5 % input minimum with the skew allowance at both ports), and
that delay takes about 2.5 times as long at WC. A 10 % share leaves 100 ps
for setup at WC after the two allowances, and at 20 % the hold repair
stopped 5.7 ps short. The ring drives the message from a stage flop through
a short path, with 254.7 ps of setup slack on ``ring_l1_msg_valid`` at 19 %
before placement (``synth-ring``), so the decode takes 21 % and the L1 keeps
its 60 %.

A unit port is driven or received by a flop on the unit's own clock tree, so a
unit laid out alone measures its port delays from the clock arrival at its
first register clock pin by name (``-reference_pin``). That is the ideal clock
(0 ps) at floorplan and placement, and from CTS on the reference flop's
propagated insertion delay at each corner, which a virtual clock's single
latency could not give (the ring's fast-corner tree is about 100 ps shorter,
``pnr-ring``). Any other flop may be clocked earlier or later than the
reference, so every port delay except the slice core's bank ports (section
3.2) is widened by a skew allowance of 75 ps towards the failing side of its
check (maximum delays raised, minimum delays lowered). The flow's
``clock_tree_synthesis``, run by hand on the placement of an earlier
``pnr-ring`` run, built a tree with 58.9 ps of skew at WC and 50.6 ps at BC,
which 75 ps covers with 16 ps left for the differences between runs. On that
tree the reference flop left 476 endpoints with negative hold slack before
repair, the worst at -59 ps, where the ideal reference had left 4,148
and -267 ps. There are no other timing exceptions.

Bank ports inside the slice
---------------------------

A bank's ports lie inside the slice, so ``syn/sst.sdc`` gives them the
budgets of the slice paths that cross them. The netlist of
``make synth-slice`` was timed by hand with OpenSTA at the slow corner, with
the bank's boundary taken as the nets between the cells of its own mapping
run. An input's budget is its latest arrival plus 2.5 % (62.5 ps) for the
wire to the bank, and an output's the slice logic after it up to the
receiving flop's setup, each rounded up to 5 %. The fill rows were timed
after each bank got its own copy of the MSHR's fill register, the
``request_valid`` row on the RTL of this repository, and the other rows
before the fill change. The times and budgets are listed below.

==============================================================  ========  ======  ======  =============================================
Ports                                                           Slice ps  Input   Output  Slice logic outside the bank
==============================================================  ========  ======  ======  =============================================
``enable``                                                      766.9     35 %    n/a     configuration port of the slice
``request_valid``                                               1,891.8   80 %    n/a     crossbar request port of the slice
``read_valid``, ``read_vpn``                                    306.0     15 %    n/a     lookup pipeline flops
``compare_vpn``, ``compare_asid``, ``compare_ctx``              130.8     10 %    n/a     lookup pipeline flops
``compare_ctx_tag``                                             130.0     10 %    n/a     lookup pipeline flops
``compare_cover``                                               402.2     20 %    n/a     coverage flops merged over the issuers
``fill_entry``                                                  365.3     20 %    n/a     the bank's own copy of the MSHR fill flops
``fill_valid``                                                  810.1     35 %    n/a     L2 enable and the bank's fill valid flop
``fill_ctx_tag``, ``fill_way``                                  101.7     10 %    n/a     the bank's own copy of the MSHR fill flops
``fill_way_forced``                                             155.5     10 %    n/a     the bank's copy and a bank compare
``fill_cancel``                                                 1,339.6   65 %    n/a     walk-epoch check of the result
``clear_valid``                                                 878.8     40 %    n/a     context-table allocation
``clear_ctx_tag``                                               1,226.6   55 %    n/a     context-table match and victim select
``scan_row``                                                    235.6     15 %    n/a     invalidation engine flops
``inval_clear_valid``, ``inval_clear_row``                      169.3     10 %    n/a     invalidation engine flops
``inval_clear_hits``                                            887.4     45 %    n/a     duplicate-tag read and coverage test
``flash_valid``, ``flash_scope``                                164.8     10 %    n/a     invalidation engine flops
``hit``                                                         754.6     n/a     35 %    bank select, miss decision and MSHR join
``hit_dirty``                                                   769.1     n/a     35 %    bank select, miss decision and MSHR join
``hit_covered``                                                 583.2     n/a     30 %    covered-hit test, miss decision and MSHR join
``hit_entry``                                                   328.1     n/a     20 %    bank select into the lookup response flops
``hit_way``                                                     232.3     n/a     15 %    bank select into the MSHR way reference
``fill_way_used``                                               240.1     n/a     10 %    duplicate-tag write flops
``scan_valid``, ``scan_ctx_tag``                                50.2      n/a     30 %    invalidation engine flops
==============================================================  ========  ======  ======  =============================================

The fill entry starts at the bank's own copy of the fill register (38 loads
on the worst set-index bit of the 4 KiB bank). The duplicate tags of the four
banks share one more copy (28 to 44 macro pins a bit), which has 1,874.1 ps
of setup slack at the slow corner and 77.7 ps of hold at the fast corner
(``synth-slice``, timed by hand). The fill cancel, the walk-epoch check of
the result, cannot be copied. The superpage banks see their fill entry at
265.3 ps and their fill valid at up to 819.8 ps in the same timing.

Every path through the bank fits the period. The tightest is ``compare_vpn``
to ``hit`` (10 %, 1,104.6 ps in the bank and 35 %, 270 ps to spare), and
``fill_entry`` to ``fill_way_used`` takes 20 %, 710.7 ps and 10 % (1,039 ps
to spare), before the 75 ps allowance at each end (``synth-slice``, timed by
hand). Bank inputs take a 1.5 % minimum delay, because none changes earlier
than 43.2 ps at the fast corner in the same timing. The scan row takes 2 %,
because the 4 KiB bank passes it to ``scan_valid`` through a path shorter
than the two allowances and minimums at its ends: its routed run 5 misses
hold at BC there by 3.4 ps with 1.5 % (``pnr-bank``) and meets it by 9.1 ps
with 2 % (``pnr-ports-bank``), and the core's scan row outputs keep 30.0 ps
of hold at BC (``pnr-ports-slice`` on the core's run 4).
Bank outputs hold for 1.5 % (1 % for ``fill_way_used``), the input minimum
of the slice core, so both sides of the boundary cover the skew allowance.
The scan outputs carry 30 %, because the routed 4 KiB bank meets a 5 % share
with 680.8 ps to spare at WC (``report_checks`` run by hand on the result of
``make pnr-bank``), which leaves the bank 55.8 ps and the core's capture
flops the rest.

The slice core's bank ports (``slice_bank_*`` and ``bank_slice_*``) take
the rest of the period left by the bank port budgets. A core output must
reach the bank by the bank input's share (85 % output delay for
``slice_bank_read_*``), and a core input arrives when the bank output's share
is left (65 % for ``bank_slice_hit``). Outputs hold for the bank's input
minimum (1.5 %, 2 % for the scan row), and inputs take the 1.5 % (1 % for the fill way) for which
every bank holds its outputs. These ports take no skew allowance, because
the bank's run widened its port delays by 75 ps, which covers the skew
between the two ends of a path that crosses the boundary once.

Five bank ports give the slice core 5 % more than the budget rule above,
because the routed slice core misses setup at WC on them with the rule's
shares (``pnr-slice``, run 3 for the first four and run 4 for ``hit_way``),
and the bank's compare and select fit the smaller share. Re-timed against
these shares with ``make pnr-ports-slice``, the routed core of run 4 met
every path at both corners, and the core's run 5, laid out with them, passes
its own sign-off with 22.2 ps of setup slack at WC (``pnr-slice``). The shares by the rule
(before) and the present ones (after) are listed below with the routed WC
setup slack of each side on the port, the core's at both shares and the
bank's at the present one (``pnr-ports-bank``). The first four rows are of
the core's run 3 and the bank's run 4, and the ``hit_way`` row of the core's
run 4 and the bank's run 5.

==========================  ============  ===========  ===========  ==========  ===========
Port (bank side)            Share before  Share after  Core before  Core after  Bank after
==========================  ============  ===========  ===========  ==========  ===========
``hit_entry`` (out)         15 %          20 %         -12.7 ps     112.3 ps    14.4 ps
``hit_covered`` (out)       25 %          30 %         -49.0 ps     76.0 ps     96.6 ps
``inval_clear_hits`` (in)   40 %          45 %         -102.6 ps    22.4 ps     692.1 ps
``fill_cancel`` (in)        60 %          65 %         -86.4 ps     38.6 ps     75.4 ps
``hit_way`` (out)           10 %          15 %         -3.7 ps      121.3 ps    299.4 ps
==========================  ============  ===========  ===========  ==========  ===========

The 2 MiB bank has the same ports and budgets. Its run 3 was laid out before
the hit way and scan row shares were moved, and meets the present ones when
re-timed (``pnr-ports-bank2m``).

Floorplans
==========

Every die is square. A unit is sized by a 40 % core utilization, or by its
pin edge when it has many ports, because the pin placer keeps two tracks
between pins on a layer (10.4 pins per micron of edge on M4 and M5, 7.8 on M6
and M7). The floorplans are given below, with the die of the run in
section 7.

======  ================  ===========  ==========  =============  ==========  ==============
Unit    Floorplan         Core margin  Pin layers  Die (um)       Core util.  Target
======  ================  ===========  ==========  =============  ==========  ==============
regs    40 % utilization  2 um         M4 and M5   57.8 x 57.8    45.6 %      ``pnr-regs``
ring    60 x 60 um die    2 um         M4 and M5   60.0 x 60.0    27.1 %      ``pnr-ring``
fence   60 x 60 um die    2 um         M4 to M7    60.0 x 60.0    54.3 %      ``pnr-fence``
axi     40 % utilization  2 um         M4 and M5   67.7 x 67.7    45.0 %      ``pnr-axi``
xbar    150 x 150 um die  2 um         M4 to M7    150.0 x 150.0  9.1 %       ``pnr-xbar``
l1      40 % utilization  2 um         M4 and M5   103.9 x 103.9  45.7 %      ``pnr-l1``
pool    40 % utilization  2 um         M4 and M5   131.0 x 131.0  42.6 %      ``pnr-pool``
bank    40 % utilization  4 um         M4 and M5   188.7 x 188.7  41.5 %      ``pnr-bank``
bank2m  40 % utilization  4 um         M4 and M5   104.1 x 104.1  42.4 %      ``pnr-bank2m``
slice   40 % utilization  4 um         M4 and M5   181.9 x 181.9  42.7 %      ``pnr-slice``
======  ================  ===========  ==========  =============  ==========  ==============

The ring's 1,241 signal pins fill
about half of the 2,436 positions of its die (``pnr-ring``).

The crossbar's 7,499 signal pins (a request and two response lanes for every
L1) set its die, and its core is under 10 % filled. The pins go on M4 and M6
at the left and right and on M5 and M7 at the top and bottom
(``IO_PLACER_H``, ``IO_PLACER_V``), 69 % of 10,812 positions (``pnr-xbar``),
because with M4 and M5 alone a 200 um die has 91 % of its positions used and
its detailed routing outgrows the machine. The cells and hold buffers crowd
towards the pins, and at the stock density of 0.6 the router's violations
were almost all on M2, so the cells are spread to a density of 0.30 with 4
sites of padding in global and 2 in detailed placement (``PLACE_DENSITY``,
``CELL_PAD_IN_SITES_*_PLACEMENT``). A router pass of the crossbar takes
about 13 to 15 minutes (``pnr-xbar``), so the router stops after 10
(``DETAILED_ROUTE_END_ITERATION``), and violations left then are a miss.

The register-file macros are read through ``ADDITIONAL_LEFS`` and
``ADDITIONAL_LIBS`` and stand in rows 34 um tall whose 4 um channels are all
halo, so a buffer that the global-route repair puts over a row, or a leaf
clock buffer beside a macro pin, can lie beyond the legalizer's default
search (DPL-0036, ``pnr-bank``). The banks and the slice core widen the
search to 60 x 40 um in the global-route step, and the 4 KiB bank also in the
CTS step (``syn/pnr/bank/legalize.tcl``).

Clock tree and timing repair
============================

Every unit but the slice core builds its clock tree with the flow's stock
arguments (``-sink_clustering_enable -repair_clock_nets``). The slice core's
``CTS_ARGS`` add ``-macro_clustering_size 2 -macro_clustering_max_diameter
20``, so that every macro gets its own leaf buffer within 20 um of its read
and write clock pins. A cluster size of 1 splits the two pins of one macro
and crashes CTS in this OpenROAD version. With the stock clustering, one
leaf buffer drove four duplicate-tag macros over a 487 ps wire (``pnr-slice``
run 2, global-route report), and their read data started about 400 ps after
the flops. On the placement of run 3, after the CTS step and with placement parasitics at WC,
the macro clock pins arrive 368 to 658 ps after the clock port (median
432 ps) against 474 ps at the reference flop, where the stock clustering
gives up to 808 ps (OpenSTA run by hand on the CTS result of each setting).
The one late macro keeps a long wire from its leaf buffer (215 ps in the
routed run 3 of ``pnr-slice``, 624 ps at the macro against 344 ps at the
reference flop), and its read data sets the core's worst path to ``slice_bank_inval_clear_hits``.

The clock tree and the margins by which the CTS and global-route steps
repair setup and hold past zero are given below for each unit. The hold
margin is 10 ps in ``syn/pnr/common.mk`` unless the unit's config sets its
own, and the buffer cap of the crossbar and the fence table is raised by
``syn/pnr/repair_limit.tcl``.

======  ===================  ============  ===========  ===========
Unit    Clock tree           Setup margin  Hold margin  Buffer cap
======  ===================  ============  ===========  ===========
regs    stock                0 ps          10 ps        20 %
ring    stock                0 ps          10 ps        20 %
axi     stock                0 ps          10 ps        20 %
pool    stock                0 ps          25 ps        20 %
l1      stock                0 ps          20 ps        20 %
bank    stock                20 ps         20 ps        20 %
bank2m  stock                20 ps         20 ps        20 %
slice   one leaf per macro   20 ps         20 ps        20 %
xbar    stock                25 ps         30 ps        50 %
fence   stock                0 ps          10 ps        50 %
======  ===================  ============  ===========  ===========

The 10 ps hold margin covers the few ps by which the repair's parasitic
estimate is optimistic against the routed extraction. Without it, the first
register block and memory port runs missed hold at BC by 3.6 ps (``pnr-regs``)
and 8.7 ps (``pnr-axi``), and the first 12-entry L1 run missed by 0.5 ps with
it (``pnr-l1``), so the L1 repairs hold 20 ps past zero. The banks and the
slice core repair setup 20 ps past zero, because the 4 KiB bank's global-route
repair left 1.6 ps without a margin, and hold 20 ps, because the 4 KiB bank
missed hold by 7.5 ps with 10 ps (``pnr-bank``). The walker pool repairs hold
25 ps past zero, because with 10 ps its routed run 5 missed hold at BC by
4.9 ps and removal at BC by 3.9 ps (``pnr-pool``). A positive margin has no
effect before CTS, so a run with a new margin can resume from an earlier run's
placement.

Every input-to-output path of the crossbar needs about 110 ps at BC for the
port minimum delays (a 37.5 ps input minimum and a 0 ps output minimum, each
widened by the 75 ps allowance), mostly from hold buffers (3,516 in the CTS
repair of ``pnr-xbar`` run 2). The routed extraction takes more hold slack on
these paths than the estimate (5.6 ps short at BC with a 10 ps margin, 1.0 ps
with 20 ps, ``pnr-xbar``), so the crossbar repairs hold 30 ps past zero, and
setup only 25 ps to leave the hold repair room. At 30 ps the repair stops at
its stock cap of 20 % of the instances, so ``repair_limit.tcl`` passes
``-max_buffer_percent 50`` to every ``repair_timing`` of the CTS and
global-route steps. With these settings the CTS repair met 5,184 hold
endpoints with 4,834 buffers, and the routed crossbar meets hold at BC by
6.1 ps (``pnr-xbar``, run 6).

The clock trees below were measured with ``report_clock_latency`` over every
register clock pin on the routed result, or for the full-size ring (run 1) on
its global-route result with the placement estimate. The early and late
columns give the reference flop's arrival for hold and for setup checks, and
every figure is in ps. The register block row is from run 1 and the L1 and
pool rows from run 3, because the clock trees of their standing runs
(register block run 4, L1 run 6, pool run 6) were not measured, nor were
those of the ring (run 3), fence table (run 1), memory port (run 4),
crossbar (run 7) and slice core (run 5).

====  ===  ======  ======  =======  ========  =======  ======  ======  =======  ========  =======  ============
Unit  Run  WC min  WC max  WC skew  WC early  WC late  BC min  BC max  BC skew  BC early  BC late  Target
====  ===  ======  ======  =======  ========  =======  ======  ======  =======  ========  =======  ============
regs  1    125.8   148.0   22.3     129.3     141.7    69.4    85.9    16.4     73.6      80.0     ``pnr-regs``
ring  1    284.4   351.7   67.3     297.6     318.1    189.8   250.4   60.7     202.2     216.7    ``pnr-ring``
ring  2    119.2   144.4   25.2     123.2     134.0    66.8    86.5    19.7     70.2      76.5     ``pnr-ring``
axi   3    147.2   174.4   27.3     149.3     160.8    82.4    99.3    16.8     84.6      89.2     ``pnr-axi``
l1    3    201.9   235.3   33.4     215.4     228.9    123.3   149.3   26.0     134.3     142.6    ``pnr-l1``
pool  3    220.2   262.6   42.4     233.5     250.1    138.4   169.4   31.1     147.2     157.4    ``pnr-pool``
====  ===  ======  ======  =======  ========  =======  ======  ======  =======  ========  =======  ============

In every run measured, every flop lies within the allowance of the
reference flop. The widest gap
is 54.1 ps, from the early reference arrival to the latest flop of the
full-size ring at WC (``pnr-ring``, run 1).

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

Every unit but the crossbar passes every criterion, the 4 KiB and 2 MiB
banks as their routed runs re-timed against the moved bank shares (section
3.2). The crossbar's run 7 misses hold at BC (section 8). The run that stands for each unit is
given below, one row per corner, with slacks in ps. Every figure was printed
by the named make target. Cells exclude fillers, tap cells and decaps, and
the area includes every placed cell. Every run listed routes every net with
no router violation.

======  ===  ======  ======  ==========  ======  =========  =====  ========  ========  =======  =========  ===========  ==============
Unit    Run  Corner  Cells   Area (um2)  Setup   Setup TNS  Hold   Hold TNS  Recovery  Removal  Flow time  Peak memory  Target
======  ===  ======  ======  ==========  ======  =========  =====  ========  ========  =======  =========  ===========  ==============
regs    4    WC      9,417   1,309.4     410.6   0.0        59.9    0.0       1,295.0   59.9     757 s      3.8 GB       ``pnr-regs``
regs    4    BC      9,417   1,309.4     550.4   0.0        6.1     0.0       1,501.8   12.3     757 s      3.8 GB       ``pnr-regs``
ring    3    WC      6,756   843.5       139.9   0.0        67.6   0.0       1,181.4   76.0     2,214 s    4.7 GB       ``pnr-ring``
ring    3    BC      6,756   843.5       282.5   0.0        7.5    0.0       1,431.9   10.7     2,214 s    4.7 GB       ``pnr-ring``
fence   1    WC      14,222  1,689.1     1.5     0.0        57.7   0.0       1,500.1   74.5     3,362 s    5.5 GB       ``pnr-fence``
fence   1    BC      14,222  1,689.1     195.0   0.0        1.1    0.0       1,592.9   13.1     3,362 s    5.5 GB       ``pnr-fence``
axi     4    WC      12,472  1,817.9     314.6   0.0        53.2   0.0       1,416.3   71.8     4,039 s    5.8 GB       ``pnr-axi``
axi     4    BC      12,472  1,817.9     540.8   0.0        1.9    0.0       1,554.5   12.3     4,039 s    5.8 GB       ``pnr-axi``
xbar    7    WC      21,175  1,944.0     46.0    0.0        107.3  0.0       1,457.0   123.7    5,177 s    14.9 GB      ``pnr-xbar``
xbar    7    BC      21,175  1,944.0     349.4   0.0        -10.1  -29.2     1,572.0   36.0     5,177 s    14.9 GB      ``pnr-xbar``
l1      6    WC      34,233  4,547.2     49.4    0.0        74.4   0.0       1,031.6   124.0    3,183 s    12.0 GB      ``pnr-l1``
l1      6    BC      34,233  4,547.2     327.4   0.0        11.5   0.0       1,365.9   32.1     3,183 s    12.0 GB      ``pnr-l1``
pool    6    WC      45,479  6,843.8     190.5   0.0        75.4   0.0       1,204.6   102.5    3,687 s    16.7 GB      ``pnr-pool``
pool    6    BC      45,479  6,843.8     475.5   0.0        17.5   0.0       1,429.3   34.2     3,687 s    16.7 GB      ``pnr-pool``
bank    5    WC      56,157  13,554.8    8.4     0.0        71.2   0.0       971.8     100.4    6,936 s    21.9 GB      ``pnr-ports-bank``
bank    5    BC      56,157  13,554.8    311.7   0.0        9.1    0.0       1,309.3   31.5     6,936 s    21.9 GB      ``pnr-ports-bank``
bank2m  3    WC      20,810  3,903.2     177.9   0.0        66.0    0.0       1,101.0   77.4     2,323 s    7.5 GB       ``pnr-bank2m``
bank2m  3    BC      20,810  3,903.2     327.4   0.0        10.4    0.0       1,406.5   17.0     2,323 s    7.5 GB       ``pnr-bank2m``
slice   5    WC      49,200  12,891.4    22.2    0.0        70.7   0.0       1,030.2   136.0    7,635 s    19.4 GB      ``pnr-slice``
slice   5    BC      49,200  12,891.4    132.1   0.0        7.0    0.0       1,380.2   35.7     7,635 s    19.4 GB      ``pnr-slice``
======  ===  ======  ======  ==========  ======  =========  =====  ========  ========  =======  =========  ===========  ==============

The 4 KiB bank's figures are those of its routed run re-timed against the
present bank shares by ``make pnr-ports-bank`` (section 3.2), and the 2 MiB
bank's run 3 meets them too (``pnr-ports-bank2m``). Against the shares it
was built with, the 4 KiB bank routes every net with no router violation,
and its own sign-off (``pnr-bank``) misses hold at BC by 3.4 ps from
``scan_row`` to ``scan_valid``. The slice core's run 5 was made with the
present shares and passes its own sign-off. Flow time is the sum of the
flow's step times on a shared machine, with two to eight threads. The
register block's run 4 and the 2 MiB bank's run 3 ran with four threads,
and the other runs with eight. The ring's run 3, the fence table's run 1,
the memory port's run 4, the crossbar's run 7 and the slice core's run 5
shared the machine with each other, with synthesis and with a CI run.

On the APB and AXI outputs, the receivers' 2 % hold margin holds with the
75 ps allowance on top, by 18.5 ps at BC and 181.7 ps at WC on
``s_apb_pslverr`` (``pnr-regs``, run 2; not measured on run 4) and by 5.5 ps at BC and 152.1 ps at WC on
``m_axi_awaddr`` (``pnr-axi``, run 3; not measured on run 4), from
``report_checks`` run by hand.

Misses
======

The crossbar's run 7, the first on the present RTL, misses hold at BC by
10.1 ps (TNS -29.2 ps) on input-to-output paths of the response lanes, the
worst from ``slice_xbar_cpl[186]`` to ``xbar_l1_land[1612]``, so ``make
pnr-xbar`` fails. Its global-route repair left 30.4 ps of hold slack at BC
on every path, and the routed extraction took about 40 ps of it on these
paths, against 16 to 19 ps in earlier runs (``syn/pnr/xbar/config.mk``). Its WC setup slack is 46.0 ps. The
unit has 7,789 signal ports at this size, 290 more than run 6 with the
package's wider request and completion types. A larger hold margin was not
tried. Run 6, of the release 1.0 RTL, passed.

The 4 KiB and 2 MiB banks have not been laid out again with the present
bank shares (section 1), so ``make pnr-bank`` and ``make pnr-bank2m`` are
untested with the present constraints.

