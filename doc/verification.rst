=================================
Seedsnipe-TLB verification plan
=================================

.. sectnum::

.. contents::
   :local:
   :depth: 1

Testbenches
===========

The block is verified by unit testbenches for the hardest units and by one
top-level testbench. Both are written from the interface specification and
check every response against the transaction-level reference model in
``dv/ref``. Bound checker modules in ``rtl`` hold the concurrent assertions of
every handshake, FIFO and invariant, and they are on in every simulation. The
top-level tests are listed in ``dv/tests/cases/top_tests.txt`` with their seed
and the builds they run on.

``make ci`` runs lint, elaboration, every unit test, every listed top-level
run, the formal checks, the two Spike replays and the mutant rows, and then
``make coverage``.

Reset rules
-----------

Every top-level run checks the reset rules of the ports, with the edges
counted as in the interface specification (section on clock and reset). The
assertions are placed in ``tb_top`` and in the AXI memory model, and each
requires its outputs to be low in reset and in every cycle before the edge
given in the following table.

=========================  ==============  =========================
Output                     Low until edge  Assertion
=========================  ==============  =========================
``itlb_core_req_ready``    3               ``lookup_quiet_in_reset``
``dtlb_core_req_ready``    3               ``lookup_quiet_in_reset``
``fence_core_req_ready``   3               ``fence_quiet_in_reset``
``s_apb_pready``           3               ``apb_quiet_in_reset``
``m_axi_rready``           3               ``ready_low_in_reset``
``m_axi_bready``           3               ``ready_low_in_reset``
``m_axi_arvalid``          2               ``quiet_in_reset``
``m_axi_awvalid``          2               ``quiet_in_reset``
``m_axi_wvalid``           2               ``quiet_in_reset``
=========================  ==============  =========================

``m_axi_rready`` and ``m_axi_bready`` must also be high from edge 3 on
(``ready_high``), and ``fault_irq`` must be known from edge 2 on
(``irq_known``). These checks run on the RTL, where flops start from random
values. The check of the netlist from unknown state is described in the
section on gate-level checks.

The memory model also checks that the first access of every walker after
each reset, the first one included, is made on its bank 0 ID, so walker *w*
uses ID *w*.

Channel rules
-------------

Every top-level run checks which channel answers each lookup, with the
status rules of the interface specification (lookup protocol). The
environment applies them as the lookup port models see the responses, and
they fail in the cases of the following table.

=======================  ==================================================================
Response                 Fails when
=======================  ==================================================================
hit channel, any         the request fails the address check and is not answered
                         ``LOOKUP_FAULT``
``LOOKUP_HIT``           the port has had no fill, by the cycle of the request, of a
                         translation that holds the VA in the same modes and VMID
``LOOKUP_FAULT``         the request passes the address check, and the fault is not a page
                         fault or there was no such fill
``LOOKUP_RETRY``         fewer than four other pages hold miss entries in its response
                         cycle, or a page of its own holds one
``LOOKUP_MISS``          it takes a new entry although four other pages hold miss entries
                         in its response cycle
completion               it comes earlier than two cycles after its request was accepted
=======================  ==================================================================

A page holds a miss entry in a cycle when a request of the port to that page
was answered ``LOOKUP_MISS`` earlier and its completion has not been
presented by the end of that cycle. An entry whose completion is presented
in the next cycle was drained in this one, and the interface specification
(Completions and merged requests) keeps it busy in its drain cycle. The
counts are therefore taken once the completions of the response cycle are
seen, and only requests accepted before the one checked are counted. The
small-build tests reach both sides of the drain cycle. A copy of the rules
that takes an entry as free in its drain cycle fails ``single_stage``,
``context_ignored_fields``, ``l1_store_stream_one_copy`` and
``l1_store_d_clear_hw_ad_off`` on a retry, and one that keeps it busy for
the cycle after the drain fails the last three on a miss.

A fill is taken to be seen from the cycle in which its completion is
presented, at the page size of the completion. When every waiter of a landed
response is sent again, the L1 is filled without a completion. The
specification allows that only when every waiter is a store that needs D, so
a store miss counts as a fill from two cycles after its acceptance, at the
page size of the reference model, when the model's leaf has A or D clear, a
page-table edit has its fence pending or ``HW_AD_EN`` has changed. Loads and
fetches never count. Of the small-build tests only ``l1_resent_store_fill``
needs the store allowance, and without it every one of its checked hits
fails the rules. The ASID is not compared, because a global entry matches
any ASID, and fences are not followed. The rules therefore allow every hit
that an L1 entry could give, and they catch a hit or entry fault that no
fill explains.

Checks beside the scoreboard
----------------------------

Many directed top-level tests also fail on counts of their own. Those of the
tests below are given here because each guards a measured figure, a bound on
memory traffic or a case that only a narrow timing window reaches.

.. list-table::
   :header-rows: 1
   :widths: 25 12 63

   * - Test
     - Builds
     - Fails when
   * - ``measure_walk_reads``
     - default, small
     - The warm walk caches do not give under 3 reads per two-stage miss, no
       miss was measured with the walk caches on or off, or the workload,
       which has A and D set everywhere, makes an exclusive read.
   * - ``measure_l2_hit``
     - default, odd
     - An idle L2 hit takes other than 6 cycles or reads memory. Under
       contention, a miss holding its credit exceeds the bound of the build
       (40 cycles on the default build), a sample exceeds 40 cycles per
       earlier miss plus one, either bound has no sample, a lookup that
       misses the L1 gives no sample, or more lookups hit the L1 than the
       idle probes filled.
   * - ``measure_l2_hit_slow``
     - default, odd
     - For either kind of slow hit, an idle L2 hit takes other than 6 cycles
       or reads memory. Under contention, a sample exceeds either bound,
       either bound has no sample, or a store to a stale entry gives no
       sample or reads memory.
   * - ``same_page_all_cores``
     - default, small, odd
     - In the load round, the memory reads exceed those of one walk. In the
       store round, on a page with D clear, they exceed the reads of one fetch
       walk and one store walk with one exclusive read per A/D update, or the
       exclusive reads differ from the reference model's A/D updates of the
       store walk.
   * - ``ring_bound_all_cores``
     - default, odd
     - A fence exceeds its acknowledgment bound, a walker makes no read
       between the start of the hold and the last acknowledgment, or a fence
       is requested while fewer than all walkers have a read outstanding at
       the AXI model. Reads are held until every walker waits on one and
       every fence has been requested.
   * - ``axi_exclusive_okay``
     - default, small
     - An exclusive read answered OKAY on a live walk does not give exactly one
       fault-log record, equal to the access fault of the reference model, or
       is followed by a write. The same answer on a walk drained by a fence
       gives any record or sets ``IRQ_STATUS.RECORD``.
   * - ``merged_ad_denied_hw_ad_off``
     - default, small
     - No round reaches the case, or for either leaf kind fewer than half of
       the follow rounds reach it or fewer than a quarter have a joining
       request complete with the first request.
   * - ``fence_type_precision``
     - default, small
     - After a fence of any type, on the host or on one VM, a warm L1 copy
       that the type must keep does not hit, or a core that never held the
       page walks it instead of hitting the slice. A page in a kept leaf table
       walks with more reads than its sibling did before the fence, or, for a
       guest whose VS-stage entries the type removes, with more than one read
       per VS-stage level plus one. A page that the type matches still hits
       an L1 or is answered without a walk.
   * - ``ring_reserved_kind``
     - default, small
     - A fence of the reserved kind (code 7), alone, from every core at once
       or among fences of other kinds under traffic, is not acknowledged
       within 64 cycles, or a translation that the reference model's
       residency still holds after the other kinds stops hitting a warm L1,
       is walked by a core that never held it, or, without other kinds, walks
       a sibling page with more reads than before the fence.
   * - ``ring_uncovered_fence_stream``
     - default, small
     - With the last core alone in its own domain making nested loads whose
       walks take 24 reads each, and core 0 fencing in the cycle after each
       acknowledgment with fences that cannot cover them (a VMID with no VM,
       a host ASID, all host VS-stage, the loads' own ASID at an address in
       another 512 GiB range), a load takes more than twice the
       worst latency measured without fences, fewer than one load per 1.25
       such latencies completes during a 3,000-cycle stream, or a fence is
       acknowledged after 64 cycles. A stream that covers the loads may drop
       them, and each must complete within two walks and two fences after
       the stream stops.
   * - ``ring_uncovered_fence_stream_cached``
     - default, small
     - With the walk caches and the L2 on, loads that share their upper table
       levels, and a fence of each kind timed to reach the walker pool while
       a read of the walk waits, aimed near the loads but covering none of
       them (another ASID, another VM or the host), a load fails to complete,
       makes a different number of reads than the same load with no fences,
       takes more than one cycle longer to its first read or any longer from
       it to its answer, or a later load of a group makes as many reads as the
       reference model's full walk.
   * - ``axi_first_id_after_reset``
     - default, small, odd
     - A walker makes no access after one of the resets, or a walker that a
       drained read moved to its bank 1 ID does not keep that ID for its later
       walks up to the reset. The bank 0 check itself is in the memory model.
   * - ``ad_retry_limit``
     - default, small, odd
     - Against a writer that breaks every exclusive, a walk does not end at
       the first failed exclusive whose count in the walk reaches the limit in
       force at that failure, the first ``ARVALID`` of the next walk does not
       come in the cycle that the interface specification gives after the
       write response that ended a walk, the ``LOG_AD_RETRY`` records differ
       in number from the ended walks, or fewer walks end than the round
       needs.
   * - ``l1_resent_store_fill``
     - default, small, odd
     - A store that joined another core's load walk on a page with D clear is
       sent again, and while its own walk waits at the exclusive read, a load
       of the store's core to the page is not answered ``LOOKUP_HIT``.
   * - ``context_ignored_fields``
     - default, small
     - A request with newly drawn ignored fields misses the L1 entry that
       the same core filled for its page, or another core walks the page
       instead of hitting the slice. The drawn fields are the G-stage fields
       of a single-stage request, the ASID and first-stage root of a
       G-stage-only guest, and the G-stage root of a VS-stage-only guest. The
       same holds for a host request that carries a VM's G-stage fields next
       to a guest page at its VA and ASID. Fewer than 500 single-stage
       requests, or fewer than 400 requests with either stage Bare, drew
       their fields.

The reference model has no exclusive monitor, so ``axi_exclusive_okay``
marks the table page that holds the PTE as an error page in the model memory
while the OKAY answer is pending. The model then gives the access fault of a
failed PTE read, which is the outcome that the interface specification gives
for an exclusive read answered without EXOKAY. This is a stand-in, and the
test states it.

``ad_retry_limit`` runs four rounds, each on a page with A and D clear: limit
1, limit 6 lowered to 2, limit 2 raised to 5, and the reset value 16 lowered
to 0. A limit change is written while the response of a failed exclusive
write is held, and the response is released after the write, so that the
failure is compared with the new limit. The walks are read from the bus
record of the leaf PTE, where each walk starts with a plain read and every
retry with an exclusive read. The gap is counted from the B handshake of the
write that reached the limit to the first cycle in which ``ARVALID`` carries
a read. Each round has one request in flight, so the test expects the idle
figure of a single-stage walk from the interface specification (A and D
updates), and one cycle more is allowed on a build with more than one slice.
A copy of the test that expected one cycle less, or one more, failed on
every ended walk.

``merged_ad_denied_hw_ad_off`` clears ``HW_AD_EN`` under a walk whose
VS-stage A/D write the G stage denies and whose VS leaf read is held, and
then presents requests that join the walk. It runs 60 rounds, 30 for each
leaf kind (A clear, D clear). The 20 sweep rounds move the write from 9
cycles before the return of the held read to 4 cycles after it. The 40
follow rounds start the write in the cycle after the read returns and
present the joining requests 4 or 5 cycles after the write starts. The case
is a walk that read its VS leaf before the write and that a request needing
the update joined after it. On the small build with seeds 503, 5001, 5002
and 5003, it was reached in 42 of 60 rounds, which include every follow
round, and half of the follow rounds had a joining request complete with the
first request (``top-small-merged_ad_denied_hw_ad_off``). The floors of the
table are half of these counts.

L1 unit testbench
-----------------

The L1 takes its entry count as the parameter ``N_ENTRIES``. Every build of
the top keeps the 48 entries of the package, and only the L1 layout sets it,
to 12 entries with one slice port. The L1 unit testbench passes
``N_ENTRIES`` and ``N_SLICES`` to the L1 and is built twice, as listed in the
following table.

==============  =============  ============  =========  ===========  =======
Check           ``N_ENTRIES``  ``N_SLICES``  ``L1_ID``  C++ level    CPU s
==============  =============  ============  =========  ===========  =======
``unit-l1``     48             4             1          ``-O1``      122
``unit-l1_12``  12             1             1          ``-O0``      77
==============  =============  ============  =========  ===========  =======

The CPU times are of coverage builds from an empty object cache, as ``make
ci`` makes them, measured together on a machine shared with a layout run. In
the clean-clone ``.ci/run`` that the README reports, ``unit-l1`` took 86 s.
``unit-l1_12`` spends 55 s building and 22 s running. Both checks use L1 1,
a data port, while the layout is of L1 0, an instruction port. The id only
tags the L1's requests, and the testbench leaves out its store cases on an
instruction port.

The specification does not fix which entry a fill into a full array
replaces. The model therefore counts a fill as a possible eviction only when
it holds ``N_ENTRIES`` entries after removing those that overlap the new
one, and it then marks every older entry as possibly evicted. A lookup of a
marked entry may miss, or hit with the model's translation. Every other
entry that the model holds must hit. A directed case that expects a hit
fails when the model could not know that the entry was kept.

The figures that depend on the entry count are derived from ``N_ENTRIES`` as
listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Figure
   * - ``l1_capacity``
     - ``N_ENTRIES`` host pages filled into an empty array must all hit.
       After one page more, exactly ``N_ENTRIES`` of the ``N_ENTRIES`` + 1
       pages must hit in a pass of lookups with the slice held off.
   * - Every invalidation type against a warm array
     - The non-bulk mappings in order, cut to ``N_ENTRIES`` with the fence
       target kept (all 44 at 48 entries).
   * - ``l1_gpa_removes_vmid``
     - At most ``N_ENTRIES`` of the 18 pages of VMID 5, each looked up twice
       before the fence, of which at least 3 must be held.
   * - ``l1_superpage_va_fence``, ``l1_gpa_removes_vmid``, the warm array
     - When their new entries would not fit beside those that the model
       holds, the array is first emptied by an all-VS-stage and an
       all-G-stage fence.
   * - Replacement traffic
     - ``N_ENTRIES`` + 32 bulk pages.

Every directed case runs at both sizes. Apart from ``l1_capacity``, which
starts from an empty array at both sizes, no case empties the array at 48
entries, and at 12 entries it is emptied three times. The random traffic
draws from the whole working set of 47 entries at both sizes. At 12 entries
nearly every fill of it may evict, so most of its hits are checked for their
translation but are not required. With one slice port, misses that wait for
different slice ports at once are reached by ``unit-l1`` only. Both checks
also passed with seeds 2 to 9 (``make unit-l1 unit-l1_12 SEED=<n>``). A copy
of the L1 whose eviction pointer wraps at the package's 48 instead of
``N_ENTRIES``, which is the same design at 48 entries, fails ``unit-l1_12``,
as does a copy that evicts at the pointer while an entry is free.

``l1_ad_denied_drain_ad_off`` drains walk results whose VS-stage A/D write
the G stage denied while ``HW_AD_EN`` changes. The slice model makes each
walk with the enable set, and the testbench then drives the enable through
all 16 patterns of four cycles: the cycle before the landing, the landing,
the drain and the cycle after it. Each of the three leaves on a read-only
page-table page (A clear, D clear, and D clear with a read-only G-stage
leaf) is walked for a store, or for a load where A is clear, with a store
and a fetch joining in the next cycles, a load as well where A is clear, and
one more store whose response cycle is swept from before the landing to the
drain cycle, 192 rounds in all. Every waiter is checked against the rule of
the interface specification (Enables) with the enable of its drain cycle.
The case fails unless some permitted waiter that needs the update is
drained with the enable clear, some with the enable cleared after its
landing, and some with it set again after its landing. At both sizes it
gives 336, 172 and 164 such waiters (``unit-l1`` and ``unit-l1_12``). A
copy of the L1 that applies the enable in the drain only to a final G-stage
fault passes the testbench without this case and fails both checks at the
first such drain.

L2 unit testbench
-----------------

The L2 slice takes three parameters that serve the layout only:
``CONTEXTS`` (context-table entries), ``MSHRS`` and ``ISSUERS`` (the fence
issuers whose descriptors it keeps). Every build of the top keeps 32, 16 and
16. The L2 unit testbench passes all three to the slice and is built three
times, as listed in the following table.

================  ============  =========  ===========  ===========  =======
Check             ``CONTEXTS``  ``MSHRS``  ``ISSUERS``  C++ level    CPU s
================  ============  =========  ===========  ===========  =======
``unit-l2``       32            16         16           ``-O1``      118
``unit-l2_core``  8             4          4            ``-Og``      82
``unit-l2_bank``  4             2          4            ``-Og``      64
================  ============  =========  ===========  ===========  =======

``unit-l2_core`` runs at the size of the slice core's layout (``pnr-slice``).
``unit-l2_bank`` gives the slice the 4 context-table entries of the 4 KiB
bank's layout (``pnr-bank``), so the bank's 2-bit context tags are
simulated. The context table must hold more entries than the MSHRs and the
compare stage can pin. At 4 entries the slice checker's ``a_ctx_victim``
fails within the first 900 cycles with 16 MSHRs and with 3, so the check
runs 2 MSHRs. The two reduced checks are plain builds and leave no coverage
data. The CPU times are of plain builds. ``unit-l2`` and ``unit-l2_core``
started from an empty object cache, and ``unit-l2_bank`` found the Verilator
runtime objects in it, as every check after the first does in ``make ci``.
At ``-Og`` the C++ takes as long as at ``-O0`` and the run takes 4 s
instead of 50 s.

The figures that depend on the parameters are derived from them as listed
below. The expected values remain those of the testbench's own model.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Figure
   * - Retry check, every lookup
     - A retry is allowed only while the model holds ``MSHRS`` busy MSHRs
       and none for the page, and a miss with ``MSHRS`` busy fails. A walk
       request must carry an MSHR number below ``MSHRS``.
   * - ``mshr_full``
     - ``MSHRS`` pages are held, page ``MSHRS`` + 1 must be answered retry,
       and a store to page min(3, ``MSHRS`` - 1) must join.
   * - Every other directed case
     - A request answered retry is presented again, as the L1 does. No such
       retry occurs at full size.
   * - ``context_reuse``
     - ``CONTEXTS`` + 8 other contexts (40 at full size).
   * - Fence issuers
     - Directed cases fold their issuer numbers modulo ``ISSUERS``, and
       random fences are drawn below ``ISSUERS``. ``sweep_lookups`` sends
       min(4, ``ISSUERS`` - 1) address fences beside its sweep, so at 4
       issuers the VA and ASID fence of page 0x2010 is left out.
   * - ``vm_scopes``
     - Below 5 entries the second host context is left out, because the
       six contexts take five table entries (contexts 1 and 2 differ only
       in the ASID).
   * - ``ignored_issuer``
     - Below 16 issuers, each issuer at or above ``ISSUERS`` sends one
       message (VA and ASID, ASID or all VS-stage in turn). None may clear
       the cached page or give a done, and a served issuer's message then
       clears it. The case is skipped at full size.
   * - Random traffic
     - The warm contexts are min(8, ``CONTEXTS`` / 2) of the pool of 44
       (8, 4 and 2).

The specification does not say which context-table entry a new context
replaces. A directed case that expects a hit therefore assumes that a case
using no more contexts than the table holds keeps all of them. The counts
of the three runs at seed 1 are listed below.

=====================================  ===========  ================  ================
Count                                  ``unit-l2``  ``unit-l2_core``  ``unit-l2_bank``
=====================================  ===========  ================  ================
Directed retries presented again       0            145               476
Random hits                            42,901       3,236             3,220
Random retries                         7,988        119,132           137,378
Random completions                     89,403       30,215            15,474
Random walks                           94,830       31,889            16,273
Rewalks                                2,766        899               471
Fence arrivals                         973          911               892
Dropped walk results                   2,582        745               313
Cancelled fills                        2,021        585               251
Messages of ignored issuers            0            12                12
=====================================  ===========  ================  ================

With 4 and 2 MSHRs the random traffic is mostly retries and has few hits,
because the request rate is that of the full size. Both reduced checks also
passed with seeds 2 to 9. A copy of the testbench that gives the slice 16
MSHRs under a model of 4 fails ``unit-l2_core`` in ``mshr_full``, where a
page misses with every modelled MSHR busy, and a copy that gives it 16
issuers fails in ``ignored_issuer`` on a done for issuer 5.

Rules shared with the design
----------------------------

Two rules of the design package ``sst_pkg`` are also needed by the
testbench: the context normalization, which gives the context as it is
compared, and the slice selection, which names the slice of a miss. The
testbench has its own version of each in the reference package, written from
the interface specification (sections on the lookup request and on slice
selection). ``unit-ref`` compares both with the design's functions, which no
other testbench code calls, and stops at the first difference with its
inputs and both results printed.

``sst_ref_ctx_normalize`` takes every ignored field as zero: the G-stage
mode, the VMID and the G-stage root when ``virt`` is clear, the ASID and the
first-stage root when the first stage is Bare, and the G-stage root when
``virt`` is set and the G stage is Bare. The scoreboard, the register tests
and the L2 unit testbench use it. ``unit-ref`` runs every combination of the
values below and then 200,000 contexts with random fields, and it skips every
context with no active stage, because the core never presents one.

========================  ================================================
Field                     Values
========================  ================================================
``virt``                  0, 1
``s1_mode``, ``g_mode``   Bare, Sv39, Sv48
``asid``                  0, 1, 0x8000, 0xffff, one random value
``vmid``                  0, 1, 0x2000, 0x3fff, one random value
``s1_root``, ``g_root``   0, 1, all ones, one random value
========================  ================================================

``sst_ref_slice_of`` folds the page number and the normalized VMID as the
specification gives and maps the fold to 1 to 4 slices. For each slice
count, ``unit-ref`` compares it with the design at 31 edge VMIDs (0, all
ones, each single bit set, each single bit clear and one random value), each
with page numbers of all zeros and all ones, all 256 values of the two folded
page fields with random other bits, and 64 random page numbers, and then at
every VMID with four random page numbers. That is 302,072 inputs.

The scoreboard uses the reference slice to sort L2-hit latencies between the
two bounds of the specification. The L1 unit testbench uses it as the
expected request port of every miss. The crossbar does not select the slice,
because each L1 presents a miss on the port of its slice, so the crossbar
unit testbench checks the reference rule itself: its balance over the slices,
that every page of a 2 MiB region goes to one slice, and that each slice sees
every 4 KiB and 2 MiB set index in equal proportion.

Coverage measurement
====================

Every unit testbench and the default top-level build made by ``make ci`` are
coverage builds, and each of their runs writes its own data file. The small
and odd builds are left plain to keep CI within its CPU budget, so code that
only their parameters reach must be hit by a unit testbench or excluded. The
L2 checks at reduced sizes (``unit-l2_core`` and ``unit-l2_bank``) are also
left plain, because no build has those sizes. ``make coverage`` merges the
files with ``verilator_coverage`` and checks the figures below. Line and
branch points are placed in the shipped RTL only, which is every file under
``rtl`` except the bound checkers. The testbenches, the reference model, the
checkers and the cover modules of ``dv/cover`` are left uninstrumented
(``dv/cover/coverage.vlt``).

The sign-off goals are listed below. ``make coverage`` fails when any of them
is missed.

==============================  ============================================
Measure                         Goal
==============================  ============================================
Lines of the shipped RTL        at least 90 %
Branches of the shipped RTL     at least 90 %
Cover points of section 3       every point hit at least once
Data files                      one from every coverage build's run
==============================  ============================================

A point is counted once for its source line, whatever the instance or build
parameters, and is hit when any instance in any run hit it. Verilator places
line points in procedural blocks and branch points on every ``if``, ``case``
item and conditional operator in them, so continuous assignments carry no
point. A line counts as hit when a block or branch body that spans it was
entered, and a branch when its arm was taken. A data file that is missing fails
the check, except that of a test listed as a known failure, which may stop
before writing it. An unparsed line of the merged data file or a cover property
that is in no build also fails it.

Every exclusion is a row of ``dv/cover/exclusions.txt``, which gives the file,
the exact text of the first excluded line, the number of lines and the reason.
The text must name exactly one line, so a row whose line has changed fails the
check. The points placed on excluded lines are dropped, together with every
line that only those points span. A ``verilator coverage_off`` pragma in the
RTL needs a row of its own. The merged data, an lcov file, annotated sources and
a list of the lines and branches never hit are left in the ``coverage`` folder
of the build.

Features and cover points
=========================

The features and corner cases of the requirements are listed below with the
tests that exercise them and the cover points that show they happened. Cover
points are ``cover property`` statements in the modules of ``dv/cover``, which
are bound into the RTL unit named before the point. Top-level tests are given
by name, and the builds they run on are those of the test list.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Feature or corner case
     - Tests
     - Cover points
   * - Every fence type at an L1 pair node
     - ``fence_shootdown``, ``os_host``, ``os_nested``, ``ring_gpa_fence``,
       ``ring_global_asid_fence``
     - ``sst_l1_tlb``: ``c_fence_vs_va_asid``, ``c_fence_vs_asid``,
       ``c_fence_vs_va``, ``c_fence_vs_all``, ``c_fence_g_gpa``,
       ``c_fence_g_vmid``, ``c_fence_g_all``
   * - Every fence type at a slice node
     - as above, ``unit-l2``
     - ``sst_l2_slice``: the same seven points
   * - Every fence type at the walker-pool node
     - as above, ``unit-walker``
     - ``sst_walker_pool``: the same seven points
   * - A fence of the reserved kind (code 7) removes nothing, marks no walk
       and drops no walk result or walk-cache insert
     - ``ring_reserved_kind``, ``unit-epoch``, ``unit-walker``, ``unit-l2``, ``unit-ref``
     - none
   * - A retired descriptor that a request watches is overwritten, and drops
       the request only when it covers the request's key
     - ``ring_uncovered_fence_stream``, ``ring_uncovered_fence_stream_cached``, ``unit-epoch``, ``unit-l1``,
       ``unit-l2``
     - ``sst_walk_watch``: ``c_evict_may_cover``, ``c_evict_cannot_cover``
   * - An address fence of a walk's own ASID outside the walk's request key
       leaves the walk unmarked, and a walk fault is tested at the L1 with
       the request key
     - ``ring_uncovered_fence_stream``, ``pbmt_ad_write_bound``, ``unit-walker``, ``unit-l1``
     - ``sst_walker_pool``: ``c_address_in_key``, ``c_address_outside_key``
   * - An invalidation arrives in the cycle a walk's last PTE returns
     - ``ring_fence_at_last_pte``
     - ``sst_walker_pool``: ``c_mark_at_last_pte``
   * - Every core misses the same page in the same cycle
     - ``same_page_all_cores``
     - ``sst_xbar``: ``c_all_cores_one_page``
   * - Guest-page fault on the implicit G-stage read of a VS-stage walk
     - ``guest_implicit_fault``, ``guest_implicit_fault_ptp``
     - ``sst_walk_step``: ``c_implicit_read_guest_fault``
   * - Superpage with a misaligned PPN, first stage and G stage
     - ``superpage_misaligned`` (first stage), ``unit-walker``
     - ``sst_walk_step``: ``c_misaligned_vs_superpage``,
       ``c_misaligned_g_superpage``
   * - A global entry survives an ASID fence
     - ``ring_global_asid_fence``
     - ``sst_l1_array``: ``c_global_kept_by_asid_fence``
   * - An A/D exclusive fails up to the retry limit
     - ``ad_competitor``
     - ``sst_walker_pool``: ``c_ad_retry_limit``,
       ``sst_regs``: ``c_log_ad_retry``
   * - Every page size in the L1
     - ``single_stage``, ``nested``
     - ``sst_l1_array``: ``c_fill_4k``, ``c_fill_2m``, ``c_fill_1g``,
       ``c_fill_512g``
   * - The L2 4 KiB array and every superpage bank
     - ``single_stage``, ``nested``, ``unit-l2``
     - ``sst_l2_slice``: ``c_fill_4k``, ``c_fill_2m``, ``c_fill_1g``,
       ``c_fill_512g``
   * - Every level of the non-leaf walk caches and every G-stage leaf size in
       the guest page-table page cache
     - ``nested``, ``measure_walk_reads``, ``unit-walker``,
       ``unit-walk_cache``
     - ``sst_walk_cache``: ``c_vs_level_0`` to ``c_vs_level_2``,
       ``c_g_level_0`` to ``c_g_level_2``, ``c_ptp_4k``, ``c_ptp_2m``,
       ``c_ptp_1g``, ``c_ptp_512g``
   * - An MSHR merges misses from several L1s
     - ``same_page_all_cores``
     - ``sst_l2_slice``: ``c_mshr_merge_l1s``
   * - An L1 miss entry merges several requests
     - ``merged_permissions``
     - ``sst_l1_tlb``: ``c_merged_completion``
   * - The ring holds four messages
     - ``ring_bound_all_cores``, ``ring_admission_order``, ``unit-ring``
     - ``sst_shootdown_ring``: ``c_ring_full``
   * - A marked walk returns dropped while its read is outstanding, the read
       drains, and the context takes a walk on its other ID meanwhile
     - ``ring_axi_stall_fence``, ``unit-walker``
     - ``sst_walker_pool``: ``c_read_drained``, ``c_walk_beside_drain``
   * - Every fault-log cause
     - ``regs_fault_log``, ``axi_errors``, ``ad_competitor``,
       ``axi_exclusive_okay``
     - ``sst_regs``: ``c_log_page``, ``c_log_guest_page``,
       ``c_log_access``, ``c_log_ad_retry``
   * - Svnapot and Svpbmt PTE rules in each stage: NAPOT leaves, N at
       levels 1 and 2 or with PPN bits 3:0 other than 1000, N or PBMT on a
       non-leaf PTE, PBMT 3
     - ``napot_reserved``, ``napot_sizes``, ``unit-walker``
     - ``sst_walk_step``: ``c_napot_single_leaf``, ``c_napot_vs_leaf``,
       ``c_napot_g_leaf``, ``c_napot_table_page``, ``c_napot_bad_level_s1``,
       ``c_napot_bad_ppn_s1``, ``c_napot_bad_level_g``, ``c_napot_bad_ppn_g``,
       ``c_non_leaf_n_s1``, ``c_non_leaf_pbmt_s1``, ``c_non_leaf_n_g``,
       ``c_non_leaf_pbmt_g``, ``c_pbmt_reserved_s1``, ``c_pbmt_reserved_g``
   * - Combined sizes with a 64 KiB page in either stage, and A/D updates of
       NAPOT PTEs
     - ``napot_sizes``, ``napot_ad_update``, ``unit-walker``
     - ``sst_walk_step``: ``c_result_vs_napot_g_4k``,
       ``c_result_vs_napot_g_super``, ``c_result_vs_super_g_napot``,
       ``c_result_both_napot``, ``c_napot_ad_write_s1``, ``c_napot_ad_write_g``
   * - Leaf PBMT with its stage's enable clear, and typed VS-stage table
       pages with the G-stage enable set and clear, from memory and from the
       walk caches
     - ``pbmte_per_request``, ``pbmt_table_flag_merge``, ``unit-walker``,
       ``unit-walk_cache``
     - ``sst_walk_step``: ``c_result_s1_pbmt_disabled``,
       ``c_result_g_pbmt_disabled``, ``c_typed_table_page_fault``,
       ``c_typed_table_page_read``, ``c_typed_table_page_cached_fault``,
       ``c_result_table_flag``; ``sst_walk_cache``: ``c_vs_flagged_insert``,
       ``c_vs_flagged_passed_hit``, ``c_vs_flagged_passed_miss``,
       ``c_vs_flagged_hit``, ``c_ptp_nc``, ``c_ptp_io``
   * - Walk accesses of each memory type, on the pool's request and on AR
       and AW, and the PMA type with ``MEM_ATTR.PMA_CACHE`` away from its
       reset value
     - ``pbmt_types``, ``unit-walker``, ``unit-axi``, ``unit-regs``
     - ``sst_walker_pool``: ``c_read_nc``, ``c_read_io``,
       ``c_excl_read_nc``, ``c_excl_read_io``, ``c_excl_write_nc``,
       ``c_excl_write_io``; ``sst_axi_port``: ``c_ar_pma``, ``c_ar_nc``,
       ``c_ar_io``, ``c_aw_pma``, ``c_aw_nc``, ``c_aw_io``,
       ``c_ar_pma_programmed``, ``c_aw_pma_programmed``; ``sst_regs``:
       ``c_pma_cache_programmed``
   * - A 64 KiB page in the L1, from either stage, and the fence of another
       page of it
     - ``napot_sizes``, ``napot_fence_each_page``, ``unit-l1``
     - ``sst_l1_array``: ``c_fill_64k``, ``c_fill_64k_g_napot``,
       ``c_fill_s1_napot_4k``, ``c_napot_fence_other_page``;
       ``sst_l1_tlb``: ``c_hit_napot``, ``c_cpl_napot``
   * - PBMT of each stage and the table-page flag in the L1, and merged
       requests of both G-stage enables
     - ``pbmte_per_request``, ``pbmt_table_flag_merge``, ``unit-l1``
     - ``sst_l1_array``: ``c_fill_s1_nc``, ``c_fill_s1_io``, ``c_fill_g_nc``,
       ``c_fill_g_io``, ``c_fill_table_pbmt``, ``c_hit_pbmt_fault``,
       ``c_hit_table_slow``, ``c_hit_table_fast``; ``sst_l1_tlb``:
       ``c_hit_nc``, ``c_hit_io``, ``c_cpl_nc``, ``c_cpl_io``,
       ``c_hit_pbmt_fault``, ``c_waiter_other_g_enable``
   * - A 64 KiB translation held in the L2 as its 4 KiB piece, a first-stage
       superpage over a G-stage NAPOT leaf, and the fence of another page of
       a 64 KiB first-stage page
     - ``napot_piece_after_fence``, ``napot_fence_outside_request``,
       ``unit-l2``
     - ``sst_l2_slice``: ``c_fill_napot_piece``, ``c_hit_napot_piece``,
       ``c_fill_2m_over_g_napot``, ``c_napot_piece_covered``,
       ``c_napot_group_clear``
   * - The table-page flag and both enables in the L2, and memory types of
       its hits
     - ``pbmt_table_flag_merge``, ``pbmt_types``, ``unit-l2``
     - ``sst_l2_slice``: ``c_flagged_hit``, ``c_flagged_miss``,
       ``c_mshr_g_pbmte_apart``, ``c_mshr_join_other_s1_pbmte``,
       ``c_hit_type_nc``, ``c_hit_type_io``, ``c_hit_type_override``

The non-leaf caches hold the level of the table that an entry names, which is
2, 1 or 0, and the guest page-table page cache holds the size of the G-stage
leaf.

Gate-level checks
=================

The small build (4 cores, 1 slice, 2 walkers) is synthesized whole by ``make
netlist-synth`` with the scripts of the unit runs. Yosys reads the RTL with
``read_slang``, the arrays over 4,096 bits are built from fakeregfile macros,
and ABC maps the rest to ASAP7 RVT cells. The L1s, the crossbar, the walker
pool, the ring, the register block, the memory port and the slice's arrays,
MSHRs, context table and invalidation engine are mapped one at a time and then
flattened, so the netlist is one module. It is written to
``build/netlist-synth`` and is never committed. Two checks run on it, and
neither is part of CI.

Top-level test on the netlist
-----------------------------

``make netlist-test`` runs the top-level test ``regs_domains`` (seed 239) on
the netlist in Verilator. The test runs random traffic on every lookup port,
issues fences in two shootdown domains and writes and reads the domain
registers over APB. ``dv/netlist/sst_top_gate.sv`` stands in for ``sst_top``
and instantiates the netlist, so ``tb_top`` is compiled unchanged. The bound
checkers of ``rtl/sst_checkers.f`` watch RTL internals and are left out, so
the verdict comes from the reference model of the testbench and its port
checks. Flops and macro words start from random values, as in the RTL runs.

Verilator makes about 1.4 kB of C++ from each stock ASAP7 cell model, which is
too much for a netlist of this size. ``scripts/liberty_cells.py`` therefore
reads the netlist one line at a time and writes it again with every cell
instance replaced by the logic function and flop of its Liberty description
in the slow-corner RVT libraries. The rewrite holds only a few lines of the
netlist in memory. The macros are simulated by the models in ``rtl/common``,
which ``make sim-ram-macros`` compares with the flop model of the RAM wrapper.

The cell logic is checked first against the stock ASAP7 Verilog models, which
are an independent description of the same cells. ``make netlist-cells``
writes every cell type of the netlist as a module and simulates it in Icarus
beside its stock model. In each of 4,000 steps one input, chosen at random,
changes, and every output is compared wherever the stock model gives 0 or 1.
Because only one input changes per step, a clock edge never meets a data
change and the result does not depend on event order. The check fails on any
mismatch, or when fewer than half of the outputs are known. The rewrite of
the netlist waits for this check to pass.

A flop with both an asynchronous set and reset must give the remaining input
its effect when the other is released, as the stock model does. The written
flop is therefore sensitive to the input that wins when both are asserted and
to the other one only while the winner is inactive.

Verilator runs with its DFG pass off. That pass gathers the netlist's
combinational logic into a few functions that the output split cannot divide,
and the memory that gcc needs for such a function grows with the netlist.
With DFG off, functions are split at 5,000 statements and the C++ is compiled
at -O0.

Reset from unknown state
------------------------

``make netlist-xstart`` simulates the netlist in Icarus with the stock ASAP7
cell models and the macro models. No initial value, define or plusarg sets any
state, so every flop and macro word starts at X. ``tb_netlist_xstart`` holds
``rst_n`` low for 8 cycles, releases it and then idles for 64 cycles. The
requesters are idle, the memory is ready and never answers, and every payload
input is 0. At every falling edge of ``clk``, in reset and after it, each
control output below must be 0 or 1 in every bit. Counting edges as in the
interface specification (section on clock and reset), the outputs that it
resets must be 0 until edge 3, and the lookup readies and the AXI response
readies must be high from edge 3 on. Because the reset is asynchronous, the
outputs that it resets are also checked once before the first clock edge. An
X, a Z or a wrong value fails the test, which prints the failing outputs.

The control outputs checked are listed in the following table.

=========================  =====  ================  ================
Output                     Bits   Low until edge 3  High from edge 3
=========================  =====  ================  ================
``itlb_core_req_ready``    4      yes               yes
``itlb_core_rsp_valid``    4      no                no
``itlb_core_cpl_valid``    4      no                no
``dtlb_core_req_ready``    4      yes               yes
``dtlb_core_rsp_valid``    4      no                no
``dtlb_core_cpl_valid``    4      no                no
``fence_core_req_ready``   4      yes               no
``fence_core_ack``         4      no                no
``m_axi_awvalid``          1      yes               no
``m_axi_wvalid``           1      yes               no
``m_axi_bready``           1      yes               yes
``m_axi_arvalid``          1      yes               no
``m_axi_rready``           1      yes               yes
``s_apb_pready``           1      yes               no
``s_apb_pslverr``          1      no                no
``fault_irq``              1      no                no
=========================  =====  ================  ================

The AXI payloads, such as ``m_axi_wlast`` and ``m_axi_awlock``, are qualified
by their valid and are not checked. Because the block idles, a flop without
reset is caught only where it reaches one of these outputs in idle. State that
only a request would read, such as an L1 entry's valid bit, is not seen by
this check. A flop without reset whose input is fixed by reset logic is loaded
at the first clock edge in reset, so after that edge it is known, and only the
check before the first edge can see it.

Results
-------

The results are given in the following table, from a netlist of the present
RTL. The machine was shared with a CI run during the synthesis and with each
other during the later checks, so the times are upper figures. Memory is the peak resident
size of the largest process, as Yosys reports it for the synthesis and GNU
time for ``netlist-test`` and around ``make netlist-xstart``. The time of the
netlist rewrite was not measured.

==================  ==========  ==================================================  ===================
Check               Result      Figures                                             Target
==================  ==========  ==================================================  ===================
Synthesis           written     1,041,624 cells, 130,965 flops (8,837 with          ``netlist-synth``
                                asynchronous reset), 112 macros, 85 min wall,
                                4.0 GB peak
Cell models         passed      46 cell types, 183,997 output checks equal to the   ``netlist-cells``
                                stock models
Top-level test      passed      ``regs_domains`` seed 239, 8,660 lookups accepted,  ``netlist-test``
                                Verilator 704 s (7.1 GB peak), 727 MB of C++
                                compiled in 437 s with 6 jobs (5.1 GB largest
                                process), run 23 s
Reset from X        passed      16 outputs before the first edge, in 8 reset and    ``netlist-xstart``
                                64 idle cycles, compile 109 s, run 89 s
==================  ==========  ==================================================  ===================

The reset check was run by hand on copies of a netlist of the small build
(995,709 cells, from an older RTL) in which the asynchronous reset of one
flop is tied inactive. The results are given in the following table.

===========================  ================================  ==============================  ===============
Flop without reset           Check                             Result                          Compile, run
===========================  ================================  ==============================  ===============
``u_regs.pready_q``          ``netlist-xstart`` without its    passed                          157 s, 470 s
                             check before the first edge
``u_regs.pready_q``          ``netlist-xstart``                ``s_apb_pready is x`` before    191 s, 161 s
                                                               the first edge
``u_axi_port.aw_valid_q``    ``netlist-xstart``                ``m_axi_awvalid is x`` before   166 s, 176 s
                                                               the first edge
===========================  ================================  ==============================  ===============

``u_regs.pready_q`` drives ``s_apb_pready`` and ``u_axi_port.aw_valid_q``
drives ``m_axi_awvalid``. Both flops are loaded at the first clock edge in
reset, so only the check before the first edge sees the missing reset.

Note that the Verilator step of ``netlist-test`` needs 7.1 GB, because
Verilator holds the whole flat netlist together with the testbench, so the
check needs a machine with about 10 GB free.
