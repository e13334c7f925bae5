=====================================
Seedsnipe-TLB interface specification
=====================================

.. sectnum::

.. contents::
   :local:
   :depth: 1

Overview
========

Seedsnipe-TLB translates the virtual addresses of a cluster of RV64 cores that
run under a hypervisor. Each core has an instruction port and a data port, each
served by its own L1 TLB. Misses cross a request crossbar to one of the L2 TLB
slices, and L2 misses go to a shared pool of page-table walkers that read
memory through one AXI4 master port. A shootdown ring carries invalidations to
every L1 pair, every slice and the walker pool, and an APB4 register block
holds enables, the fault log and the shootdown domains.

Translation follows the RISC-V privileged architecture: Sv39 and Sv48 for a
single stage, and VS-stage Sv39 or Sv48 over G-stage Sv39x4 or Sv48x4 for the
hypervisor extension. This document states everything that is visible at the
ports. Where the privileged architecture already fixes a behaviour, it is not
repeated here.

Build parameters
================

The block is built with the parameters below. The default build uses the
maximum of each, and every value in the range is supported.

=============  =======  =======  =================================
Parameter      Range    Default  Meaning
=============  =======  =======  =================================
``N_CORES``    4 to 16  16       cores, each with two lookup ports
``N_SLICES``   1 to 4   4        L2 TLB slices
``N_WALKERS``  2 to 8   8        concurrent page-table walks
=============  =======  =======  =================================

Some bounds depend on the parameters, as listed below. Every other figure in
this document holds for every build.

===========================  ==============================================  ====================
Quantity                     Value                                           Default build
===========================  ==============================================  ====================
ring lap                     ceil((``N_CORES`` + ``N_SLICES`` + 1) / 2)      11 cycles
                             cycles
slice arbiter wait, worst    2 x ``N_CORES`` - 1 grants                      31 cycles
L2 hit, any traffic          6 + (2 x ``N_CORES`` - 1) + 3 cycles            40 cycles
AXI IDs in use               2 x ``N_WALKERS``                               16
===========================  ==============================================  ====================

The shootdown bounds of 64 and 300 cycles are computed for the default build,
and a smaller build has a shorter lap and fewer issuers, so they hold for every
build.

Fixed sizes that verification needs are listed below.

=================================  ======================================
Item                               Value
=================================  ======================================
L1 entries, per port               48, fully associative
L1 miss entries, per port          4
Request tag                        4 bits, 16 tags per port
L2 4 KiB array, per slice          128 sets of 8 ways
L2 superpage array, per slice      2 MiB 32 sets, 1 GiB 16 sets,
                                   512 GiB 16 sets, 4 ways each
L2 MSHRs, per slice                16
L2 context table, per slice        32 entries
AXI IDs                            16 (two per walker)
=================================  ======================================

Clock and reset
===============

The block has one clock, ``clk`` (400 MHz target), and one active-low
asynchronous reset, ``rst_n``. Assertion takes effect at once. Release is
synchronized inside the block by two flops, so the internal reset ends on the
second rising edge after ``rst_n`` rises.

Reset clears every valid bit, queue, MSHR, walk context, ring stage and
register. While reset is asserted, and until the internal reset has ended, no
port accepts a transfer: ``*_req_ready``, ``fence_core_req_ready`` and
``s_apb_pready`` are low, and ``m_axi_awvalid``, ``m_axi_wvalid``,
``m_axi_arvalid``, ``m_axi_rready`` and ``m_axi_bready`` are low.

The ready outputs come from flops that are set one cycle after the internal
reset ends. Counting the first rising edge of ``clk`` at which ``rst_n`` is
sampled high as edge 1, the internal reset ends at edge 2, and
``*_req_ready``, ``m_axi_rready`` and ``m_axi_bready`` are high from edge 3
on. A request presented in the cycle that follows edge 3 is the first one
accepted, and it is translated like any other.

Lookups and fences that are outstanding when reset is asserted are void. No
response, completion or acknowledgment for them appears after reset. The
block's reset must also reset the AXI interconnect and the memory behind it,
and the requesters, as with one ARESETn. An AXI response to a read issued
before reset would otherwise be taken as the answer to a read after it.
This also covers draining reads and A/D writes that hold a done (see Memory
port). Reset clears the drain state of every walk context and every queued
write, and no response to an access issued before reset is expected after
it. Every context starts on its bank 0 ID, so the first access after reset
uses ID *w* for walker *w*.

Ports
=====

All ports are synchronous to ``clk``. Lookup and fence ports are packed arrays
indexed by core. The structure types are defined in the package ``sst_pkg``
and described in the section on encodings.

Lookup ports
------------

Each core has an instruction lookup port (prefix ``itlb``) and a data lookup
port (prefix ``dtlb``) with the signals below.

===========================  =====  ====================  ==========================================
Signal                       Dir    Type                  Meaning
===========================  =====  ====================  ==========================================
``core_Xtlb_req_valid``      in     1 bit per core        request presented
``core_Xtlb_req``            in     ``sst_lookup_req_t``  tag, VA, attributes and context
``Xtlb_core_req_ready``      out    1 bit per core        request accepted when valid and ready
``Xtlb_core_rsp_valid``      out    1 bit per core        hit-channel response, one cycle after
                                                          each accepted request
``Xtlb_core_rsp``            out    ``sst_lookup_rsp_t``  tag, status and translation or fault
``Xtlb_core_cpl_valid``      out    1 bit per core        completion of one or more missed requests
``Xtlb_core_cpl``            out    ``sst_completion_t``  tag vector, per-tag result, translation
===========================  =====  ====================  ==========================================

Fence ports
-----------

Each core has one fence port.

===========================  =====  ===============  ===============================================
Signal                       Dir    Type             Meaning
===========================  =====  ===============  ===============================================
``core_fence_req_valid``     in     1 bit per core   fence presented
``core_fence_req``           in     ``sst_fence_t``  invalidation type and operands
``fence_core_req_ready``     out    1 bit per core   fence accepted when valid and ready
``fence_core_ack``           out    1 bit per core   one-cycle pulse when the fence is complete
===========================  =====  ===============  ===============================================

Memory port
-----------

The memory port is an AXI4 master with 64-bit data, 56-bit addresses and
4-bit IDs. It uses the signals below. Signals of AXI4 that are absent (user
signals, ARREGION, AWREGION) are not driven.

=======  ===================================================================  ====================
Channel  Signals                                                              Use
=======  ===================================================================  ====================
AR       ``m_axi_ar{id,addr,len,size,burst,lock,cache,prot,qos,valid}`` out,  page-table reads
         ``m_axi_arready`` in
R        ``m_axi_r{id,data,resp,last,valid}`` in, ``m_axi_rready`` out        read data
AW       ``m_axi_aw{id,addr,len,size,burst,lock,cache,prot,qos,valid}`` out,  exclusive A/D writes
         ``m_axi_awready`` in
W        ``m_axi_w{data,strb,last,valid}`` out, ``m_axi_wready`` in           write data
B        ``m_axi_b{id,resp,valid}`` in, ``m_axi_bready`` out                  write responses
=======  ===================================================================  ====================

Register port and interrupt
---------------------------

The register port is an APB4 slave with a 12-bit address and 32-bit data:
``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``, ``s_apb_paddr``,
``s_apb_pwdata``, ``s_apb_pstrb``, ``s_apb_pprot`` in, and ``s_apb_prdata``,
``s_apb_pready``, ``s_apb_pslverr`` out. Every transfer has one wait state,
and ``s_apb_pslverr`` flags an unmapped address, an unprivileged access and a
write to a read-only register. ``fault_irq`` is a level output that is high
while an enabled interrupt status bit is set. Both are described with the
register block.

Port timing budget
------------------

Every port is given a share of the 2.5 ns period for logic outside the block.
The maximum input delay is the time after the clock edge at which an input is
stable, and the minimum input delay the earliest time at which it may change.
The maximum output delay is the time an output must be stable before the next
edge, and the minimum output delay the hold time that the receiver needs after
it. Synthesis and timing constrain the block with the values below. The reset
input is asynchronous and has no input delay.

==========================================  =========  =========  ==========  ==========
Ports                                       Input max  Input min  Output max  Output min
==========================================  =========  =========  ==========  ==========
lookup request, valid, ready                30 %       5 %        30 %        0 %
hit-channel response                        n/a        n/a        30 %        0 %
completion                                  n/a        n/a        30 %        0 %
fence request, ready, acknowledge           30 %       5 %        30 %        0 %
AXI, every channel                          50 %       5 %        50 %        2 %
APB                                         50 %       5 %        50 %        2 %
``fault_irq``                               n/a        n/a        50 %        0 %
``rst_n``                                   none       none       n/a         n/a
==========================================  =========  =========  ==========  ==========

Unit port budget
----------------

Units are synthesized and timed one at a time, so every port between units
also carries a budget. A signal that leaves a flop, or a flop and one gate,
gives its driving unit 30 % of the period and its receiving unit 70 %. Four
paths cross a unit within one cycle by design and a fifth crosses the top.
Their budgets are split along the path as the table below gives. No other
path may pass from an input of a unit to one of its outputs in the same
cycle, and the top holds no logic between two units except the fence tables
of the L1 pairs. The walker pool therefore offers its walk ready to one
slice at a time from a flop and decodes its result valid per slice ahead of
the flop. The offer moves round robin among the slices that present a walk,
so a waiting slice is accepted before any other slice is offered twice, and a
walker freed in one cycle is offered from the second cycle after it. A walker
whose two AXI IDs both wait on draining reads is not free. The memory port's
request ready comes from its AR buffer count alone. The AR buffer holds two
reads per walker and the write slots one write per walker, so the ready is
high whenever a walker presents a request. The memory port registers R and B
before the walker pool, which adds one cycle to every walk access. The
cancel, held and withdrawn signals between the pool and the port leave
flops. The mark (``pool_axi_mark``) is decoded from the ring message in the
cycle it reaches the walker pool and stops a write at the port in that
cycle (see Memory port). The fence table of a core (``sst_fence_table``) sits
in the top between the ring and the core's two L1s. Its descriptor active
bits, fence descriptors and evicted descriptor leave flops and take the
budget of a flop-driven port. Its arrival and overwrite bits are decoded from
the ring message in the cycle the message reaches the L1 pair's node. The
ring drives its message to a node from a stage flop through a short path, so
the ring takes 19 % and the decode 21 %, which leaves the decode room for
hold delay when the table is laid out alone.
Minimum delays are 1.5 % on unit inputs (the fastest clock-to-q of the
library) and 0 % on unit outputs, because both ends are flops of the block.

==================================================  ========  ========  ========
Path                                                Driver    Crossed   Receiver
==================================================  ========  ========  ========
flop-driven port between two units                  30 %      n/a       70 %
new miss: L1 to crossbar to slice                   30 %      45 %      25 %
grant: L1 request to crossbar to L1                 30 %      45 %      25 %
response: slice to crossbar to L1 landing           30 %      35 %      35 %
mark: ring to walker pool to memory port            30 %      35 %      35 %
descriptor arrival: ring to top fence table to L1   19 %      21 %      60 %
==================================================  ========  ========  ========

The new-miss path is cycle 1 of the idle L2 hit (see Latency), in which the
L1 presents a new miss, the slice arbiter grants it and the slice registers
it. The unit timing must leave 250 ps of setup slack before placement on
every path, to hold for the wire load and clock skew that placement adds.

Encodings
=========

Enumerations
------------

The enumerations below are used in the port structures.

=========================  =====  ================================================
Type and value             Code   Meaning
=========================  =====  ================================================
``ACCESS_LOAD``            0      load, or the read of an AMO
``ACCESS_STORE``           1      store or AMO
``ACCESS_FETCH``           2      instruction fetch
``PRIV_U`` / ``PRIV_S``    0 / 1  effective privilege of the access
``MODE_BARE``              0      stage off
``MODE_SV39``              1      Sv39, or Sv39x4 in the G stage
``MODE_SV48``              2      Sv48, or Sv48x4 in the G stage
``LEVEL_4K``               0      4 KiB page
``LEVEL_2M``               1      2 MiB page
``LEVEL_1G``               2      1 GiB page
``LEVEL_512G``             3      512 GiB page
``FAULT_NONE``             0      no fault
``FAULT_PAGE``             1      page fault of the access type
``FAULT_GUEST_PAGE``       2      guest-page fault of the access type
``FAULT_ACCESS``           3      access fault of the access type
``LOOKUP_HIT``             0      final, translation valid
``LOOKUP_MISS``            1      not final, one completion follows
``LOOKUP_RETRY``           2      final, not translated, present it again
``LOOKUP_FAULT``           3      final, fault in ``fault``
``PBMT_PMA``               0      memory type of the PMA
``PBMT_NC``                1      non-cacheable, idempotent, weakly ordered main memory
``PBMT_IO``                2      non-cacheable, non-idempotent, strongly ordered I/O
``PBMT_RSVD``              3      reserved, never an effective type
=========================  =====  ================================================

Mode code 3 is never presented. The core converts its CSR fields to these codes.

Lookup request
--------------

A request (``sst_lookup_req_t``) carries its whole translation context, so a
CSR change never races a request that is already outstanding. Its fields are
listed below.

==================  =====  ====================================================================
Field               Bits   Meaning
==================  =====  ====================================================================
``tag``             4      request tag, unique among the port's outstanding requests
``va``              64     virtual address (guest-physical address when ``s1_mode`` is Bare)
``attr.access``     2      access type; the instruction port sends only ``ACCESS_FETCH``, the
                           data port only loads and stores
``attr.priv``       1      effective privilege (U or S; VU and VS when ``virt`` is set)
``attr.s1_sum``     1      SUM for the first stage (``mstatus.SUM``, or ``vsstatus.SUM`` when
                           ``virt`` is set)
``attr.s1_mxr``     1      MXR for the first stage (``mstatus.MXR``, or ``vsstatus.MXR`` OR
                           ``mstatus.MXR`` when ``virt`` is set)
``attr.g_mxr``      1      MXR for the G stage (``mstatus.MXR``)
``attr.s1_pbmte``   1      Svpbmt enable of the first stage (``menvcfg.PBMTE``, or
                           ``henvcfg.PBMTE`` when ``virt`` is set)
``attr.g_pbmte``    1      Svpbmt enable of the G stage (``menvcfg.PBMTE``), ignored when
                           ``virt`` is clear or ``g_mode`` is Bare
``ctx.virt``        1      virtualization mode V
``ctx.s1_mode``     2      ``satp.MODE``, or ``vsatp.MODE`` when ``virt`` is set
``ctx.asid``        16     ``satp.ASID`` or ``vsatp.ASID``, ignored when ``s1_mode`` is Bare
``ctx.s1_root``     44     ``satp.PPN`` or ``vsatp.PPN``, ignored when ``s1_mode`` is Bare
``ctx.g_mode``      2      ``hgatp.MODE``, ignored when ``virt`` is clear
``ctx.vmid``        14     ``hgatp.VMID``, ignored when ``virt`` is clear
``ctx.g_root``      44     ``hgatp.PPN``, ignored when ``virt`` is clear or ``g_mode`` is Bare
==================  =====  ====================================================================

At least one stage must be active. A request with ``virt`` clear and
``s1_mode`` Bare, or with ``virt`` set and both modes Bare, must not be
presented, because the core does not translate such accesses. Fields that are
ignored are treated as zero in every compare, in slice selection and in the
fault log, so they may hold any value. The privileged architecture asks
software to write zeros to the other fields of ``satp``, ``vsatp`` and
``hgatp`` when it selects Bare and leaves other values unspecified. The VMID
is kept when the G stage alone is Bare, because VS-stage translations of
different virtual machines must stay apart.

Hit-channel response
--------------------

The response (``sst_lookup_rsp_t``) appears in the cycle after the request was
accepted, with the request's tag.

===================  =====  ===================================================================
Field                Bits   Meaning
===================  =====  ===================================================================
``tag``              4      tag of the request accepted in the previous cycle
``status``           2      hit, miss, retry or fault
``fault``            2      fault kind when ``status`` is ``LOOKUP_FAULT``
``ppn``              44     host PPN of the 4 KiB page that holds the VA, when ``LOOKUP_HIT``
``level``            2      size of the cached translation, when ``LOOKUP_HIT``
``napot``            1      the translation is a 64 KiB page (``level`` is ``LEVEL_4K``)
``mem_type``         2      effective memory type of the page, when ``LOOKUP_HIT``
``fault_gpa``        56     guest-physical address for a guest-page fault
``fault_implicit``   1      the guest-page fault was taken on an implicit access
===================  =====  ===================================================================

Completion
----------

A completion (``sst_completion_t``) ends one or more requests that were
answered ``LOOKUP_MISS``. Requests that were merged into one miss complete in
the same cycle, each with its own result.

===================  =====  ===================================================================
Field                Bits   Meaning
===================  =====  ===================================================================
``tags``             16     bit *t* set when request tag *t* completes in this cycle
``fault``            2x16   result of each completed tag (``FAULT_NONE`` or a fault kind)
``ppn``              44     host PPN of the 4 KiB page that holds the requests' VAs
``level``            2      size of the translation
``napot``            1      the translation is a 64 KiB page (``level`` is ``LEVEL_4K``)
``mem_type``         2      effective memory type of the page
``fault_gpa``        56     guest-physical address for a guest-page fault
``fault_implicit``   1      the guest-page fault was taken on an implicit access
===================  =====  ===================================================================

All requests of one completion share bits 63:12 of their VA, so ``ppn``
serves every completed tag. For a guest-page fault on the access itself,
``fault_gpa`` holds the guest-physical page with bits 11:0 zero, and the core
adds its own VA bits 11:0. For a guest-page fault on an implicit access,
``fault_gpa`` holds the full guest-physical address of the VS-stage PTE and
``fault_implicit`` is set. The core reports ``fault_gpa`` shifted right by two
in ``htval`` or ``mtval2``.

Fence request
-------------

A fence (``sst_fence_t``) names one of the invalidation types below. Stage-1
types apply to host translations when ``virt`` is clear, or to the VS-stage
translations of ``vmid`` when it is set. Whether they also remove the
G-stage-only translations (``s1_mode`` Bare) of that VMID is free.

=====================  ==================================  ===============================================
``kind``               RISC-V source                       Entries invalidated
=====================  ==================================  ===============================================
``FENCE_VS_VA_ASID``   SFENCE.VMA or HFENCE.VVMA, rs1 and  translations of ``addr`` in ``asid``, global
                       rs2 not x0                          excluded
``FENCE_VS_ASID``      rs1 = x0, rs2 not x0                translations of ``asid``, global excluded
``FENCE_VS_VA``        rs1 not x0, rs2 = x0                translations of ``addr``, global included
``FENCE_VS_ALL``       rs1 = rs2 = x0                      every stage-1 translation in scope
``FENCE_G_GPA``        HFENCE.GVMA, rs1 not x0             translations that may depend on the G-stage
                                                           mapping of guest-physical ``addr``, of
                                                           ``vmid`` or of every VMID when ``all_vmids``
``FENCE_G_VMID``       HFENCE.GVMA, rs1 = x0, rs2 not x0   every translation of ``vmid``
``FENCE_G_ALL``        HFENCE.GVMA, rs1 = rs2 = x0         every virtualized translation
=====================  ==================================  ===============================================

The kind code 7 is reserved. A fence of that kind invalidates nothing, drops no
walk result, every node of the ring reports it done, and it is acknowledged within
the 64-cycle bound of the address types.

For ``FENCE_G_GPA`` the core converts ``rs1`` (the GPA shifted right by two)
back to a byte address. A VA type matches a translation when ``addr`` lies in
the first-stage leaf page that produced it, whatever the combined page size.
The VA types leave non-leaf walk-cache entries in place, and so does the GPA
type in the G-stage non-leaf cache.

Lookup protocol
===============

Acceptance and the hit channel
------------------------------

``Xtlb_core_req_ready`` is high in every cycle outside reset, so one request
is accepted per cycle on each port. Exactly one hit-channel response follows
in the next cycle, with the statuses below.

=================  ======  =============================================================
Status             Final   Given when
=================  ======  =============================================================
``LOOKUP_HIT``     yes     an L1 entry translates the VA and permits the access
``LOOKUP_FAULT``   yes     an L1 entry translates the VA and the first stage denies the
                           access (page fault), a store finds D clear in the first stage
                           while hardware A/D updates are disabled (page fault), or the
                           VA fails the address check below
``LOOKUP_MISS``    no      no L1 entry permits a decision; exactly one completion with
                           this tag follows
``LOOKUP_RETRY``   yes     a miss found all four miss entries busy and none for its page;
                           the core presents the request again later
=================  ======  =============================================================

The address check is applied to every request. With a first stage of Sv39,
bits 63:39 must equal bit 38, and with Sv48 bits 63:48 must equal bit 47;
otherwise the request gets a page fault. With the first stage Bare (G-stage
translation only) the VA is the guest-physical address and must be below
2^41 for Sv39x4 or 2^50 for Sv48x4; otherwise it gets a guest-page fault with
``fault_gpa`` equal to bits 55:0 of the VA.

A request that hits an entry and fails only its G-stage permission, or a store
that hits an entry whose D bit is clear in an active stage, is answered
``LOOKUP_MISS``. Its completion then carries the guest-page fault with its
guest-physical address, or the translation after D has been set. Such a miss
is placed and sent to the slice in its response cycle, exactly as a request
that hits no entry, and it has the same latency bounds.

With hardware A/D updates disabled (``HW_AD_EN`` clear in the request's lookup
cycle) no walk will set D, so a store to an entry with D clear is not sent to
wait for one. With D clear in the first stage it is answered ``LOOKUP_FAULT``
with a page fault. With D set in the first stage and clear in the G stage it
is answered ``LOOKUP_MISS``, because the L1 keeps no guest-physical page, and
its completion carries the guest-page fault with ``fault_gpa``. A first-stage
D clear takes precedence over a G-stage denial of the same store.

The fill of such a miss rewrites the L1 entry that the request hit, if that
entry still holds the page, so the array never gains a second copy of a page
from a stream of stores. Every fill also removes each entry that one lookup
could hit together with it, so at most one entry hits any lookup.

Every request gets exactly one final response: a final status on the hit
channel, or exactly one completion bit after ``LOOKUP_MISS``.

Completions and merged requests
-------------------------------

A miss to a 4 KiB page and context for which a miss entry already exists joins
that entry. The joined request completes in the same completion as the others
or in a later one, never before the miss that created the entry is answered.
A walk is made once for the page, for the access of one waiting request, and
each waiting request is then checked on its own against the translation with
its own access type, privilege, SUM and MXR.

A waiter whose access is permitted but needs an A or D update that the walk
did not make (a store merged behind a load on a page with D clear, or any
access behind a denied access on a page with A clear) is not completed. It is
sent again as a miss of its own type and completes later. A completion never
reports a fault that the request's own access would not raise.

A waiter whose G-stage enable (``attr.g_pbmte`` as it applies to the request)
differs from that of the request the walk was made for is completed from the
same result only where its own enable cannot change it. It is sent again as a
miss of its own when its enable is clear and the walk ended in a fault or
passed a flagged table page, and when its enable is set and the walk ended in
an implicit guest-page fault.

A landed response whose translation has A set in every active stage is
written into the L1 array when it is drained, whether or not any waiter
completes, unless a shootdown drops it. All waiters are sent again only when
every one of them is a store that needs D and ``HW_AD_EN`` is set, so in that
case the page is held in the L1 with D clear although no completion was
presented. Lookups see such
a fill from the cycle after the drain, as they see a fill with a completion.
Loads and fetches can then hit the page, and a store to it takes the miss
path described above.

The first stage is checked before the guest-physical address is translated,
so a request whose first-stage permission check fails gets a page fault even
when the G-stage translation of that address would fault. A guest-page fault
of that final translation is therefore given only to the requests that the
first stage permits.

Completions leave the L1 at most one per cycle.

A miss entry is busy from the response cycle of the miss that takes it until
its landed response is drained with every waiter completed. It is free from
the next cycle, the one in which that completion is presented. A request
accepted in the cycle before the completion can therefore take the entry,
and a request accepted two cycles before it cannot. That earlier request
joins the entry when it is for the same page (see Requests that meet), and
otherwise it needs another free entry or is answered ``LOOKUP_RETRY``. An
entry that sends a waiter again, or whose response a shootdown drops, stays
busy.

Context and address-space identity
----------------------------------

Cached translations are identified by the whole context: ``virt``, the
first-stage mode and root, the ASID, the G-stage mode and root, and the VMID.
Two cores that use the same ASID with different roots never share a cached
translation, because an ASID is local to a hart. A change of ``satp.MODE`` or
``vsatp.MODE`` between Bare and a translating mode needs no fence, as the
privileged architecture allows, and never hits a translation of the old mode.
Global translations match any ASID of the same context otherwise. The L1s
serve one hart each and compare the modes, the ASID and the VMID but not the
roots, because a hart must fence before it reuses an ASID for another page
table.

Slice selection
---------------

A miss is sent to the slice that its page number and VMID select, so every
2 MiB region of one virtual machine is held by one slice, and the bits used
are none of the array set-index bits. The page number ``vpn`` is
``va[49:12]`` (a guest-physical page number when ``s1_mode`` is Bare), and
the VMID is the request's after the rules above, so 0 when ``virt`` is
clear. Four bits are folded from them as below, where ``^`` is bitwise
exclusive OR.

.. code-block:: text

   fold = vpn[17:14] ^ vpn[29:26] ^ vmid[3:0] ^ vmid[7:4] ^ vmid[11:8]
          ^ {2'b00, vmid[13:12]}

The slice number then depends on ``N_SLICES`` as listed below.

============  ==============================================
``N_SLICES``  Slice
============  ==============================================
1             0
2             exclusive OR of the four bits of ``fold``
3             ``fold`` modulo 3
4             ``fold[1:0] ^ fold[3:2]``
============  ==============================================

Translation rules
=================

Faults
------

A walk reports only faults that do not depend on the access, and the fault of
an A/D write for its own access (see A and D updates). The L1 checks every
request against the translation for the rest. The outcomes are listed below.

==============================================================  ============================================
Case                                                            Outcome
==============================================================  ============================================
PTE with V clear, W set with R clear or any of bits 60:54       page fault, or guest-page fault in the G
set, a non-leaf PTE with D, A or U set, a non-leaf PTE at       stage with ``fault_gpa``
level 0, or a superpage leaf with a misaligned PPN
Non-leaf PTE with N or PBMT nonzero, leaf with N set at level   page fault, or guest-page fault in the G
1 or above or with PPN bits 3:0 other than 1000, leaf with      stage with ``fault_gpa``
PBMT 3
Leaf PBMT nonzero while that stage's PBMTE is clear             page fault in the first stage, guest-page
                                                                fault with the access's GPA in the G stage
G-stage leaf PBMT nonzero on the implicit read of a VS-stage    guest-page fault, ``fault_gpa`` of the PTE,
PTE while ``attr.g_pbmte`` is clear                             ``fault_implicit`` set
G-stage leaf with U clear                                       guest-page fault
G-stage failure on the implicit read of a VS-stage PTE          guest-page fault, ``fault_gpa`` of the PTE,
                                                                ``fault_implicit`` set
G-stage denial of the implicit A or D write of a VS-stage leaf  guest-page fault, ``fault_gpa`` of the PTE,
that permits the access, whatever the final translation gives   ``fault_implicit`` set
Guest-physical address above the Sv39x4 or Sv48x4 range         guest-page fault
Non-canonical VA                                                page fault on the hit channel
Permission failure in the first stage (U, SUM, MXR, R, W, X)    page fault
Permission failure in the G stage                               guest-page fault with the access's GPA
A or D needed with hardware update disabled                     page fault, or guest-page fault when the
                                                                G stage's bit is the one missing
AXI SLVERR or DECERR on a walk read or A/D write                access fault
Exclusive read answered without EXOKAY                          access fault
==============================================================  ============================================

For the G stage every guest access is a user access, and the G-stage MXR is
``attr.g_mxr``. The implicit reads of VS-stage PTEs need G-stage read
permission, whatever ``attr.g_mxr``.

A and D updates
---------------

Hardware sets A, and D for a store, in both stages, only when the walk's own
access is permitted. The leaf PTE is read again with an exclusive read,
checked again, and written back with an exclusive write. A write answered
OKAY failed its exclusive, so the walker reads the PTE again and retries. A
VS-stage A/D write is an implicit G-stage write: it needs G-stage write
permission, and the G-stage leaf of that page-table page must have A and D
set, which hardware does first when needed.

The VS-stage A/D write is checked in the order of the privileged
architecture, after the first-stage permission check and before the G stage
translates the final guest-physical address. When hardware update is enabled,
the VS-stage leaf permits the walk's own access but has A clear (or D clear,
for a store), and the G-stage leaf of the page that holds it has W clear, the
walk ends with a guest-page fault flagged implicit, with ``fault_gpa`` of the
VS-stage PTE. The final address is not translated, so this fault is reported
even when the G stage would deny the access itself or fault on its
translation. No A or D bit is set in either leaf. A single-stage or
G-stage-only walk makes no translated A/D write, so the case does not arise
there.

Each request merged into such a walk is answered in the same order for its
own access. A request that the first stage denies gets a page fault. A
request that it permits gets the implicit guest-page fault when it needs the
update, which with A clear is every request and with only D clear every
store. The remaining requests (loads and fetches on a leaf with only D clear)
get the result of the final translation.

The walk result gives the L1 what it needs to apply this order to every
waiter. A nested walk that ends in the guest-page fault of the VS-stage A/D
write, or of the final translation, returns the permissions, global bit, PBMT
and size of the VS-stage leaf, the size with its NAPOT form, with the fault. The result also carries
``ad_write_checked``, set when the G stage was checked for the A/D write of
the VS-stage leaf PTE. With an implicit guest-page fault it means that the
write was denied, and with any other result of a nested walk it means that
the write would be permitted. An L2 hit leaves it clear. A waiter whose
answer the walk did not decide is sent again with its own access type, as a
waiter that still needs A or D is. These are a load or fetch merged into a
walk whose A/D write was denied, because the final translation was not made,
and a waiter that needs the VS-stage update and that the G stage denies when
``ad_write_checked`` is clear. The slice passes the result unchanged to the
L1 of every waiter, and each L1 checks its own requests.

The implicit reads of a nested walk are loads for the G stage. When hardware
update is enabled, the G-stage leaf of every VS-stage page-table page that a
walk reads gets its A bit set in the same way, even when the walk then ends
in a fault. When it is disabled, a clear G-stage A bit on such a page gives a
guest-page fault flagged implicit.

An exclusive read that finds the PTE changed in a bit other than A and D
also counts as a failure, and the walk then starts again from its first step
on the same walker. After the retry limit (8 bits, reset value 16) the walk is
not answered with a fault, because no page-table state explains an access
fault on a valid PTE. It ends with a rewalk result instead, which frees its
walker, and the MSHR waits 16 cycles before it requests a new walk of the
page, so a request completes correctly once the competing writer stops. Each
time the limit is reached the event is logged.

The timing of the new walk is given below. Cycle *b* is the B handshake of
the failing exclusive write, or the R handshake of an exclusive read that
found the PTE changed, and cycle *a* is the cycle in which the walker pool
accepts the new walk request. Every figure is the earliest possible, and it
is exact when no other walk, walk request or memory access is in progress.

========================================================  ===================================
Event                                                     Cycle
========================================================  ===================================
rewalk result at the slice (``pool_slice_rsp_valid``),    *b* + 4
walker free
new walk request presented (``slice_pool_walk_valid``)    *b* + 23
walk request accepted (*a*)                               *b* + 23, or *b* + 24 when the pool
                                                          offers to another slice in that
                                                          cycle
first ``ARVALID`` of the new walk                         *a* + 5, or *a* + 7 when the walk
                                                          starts with a G-stage walk-cache
                                                          probe
========================================================  ===================================

A walk starts with a G-stage probe when it is two-stage and ``G_CACHE_EN`` or
``PTP_CACHE_EN`` is set, or G-stage only and ``G_CACHE_EN`` is set. With one
slice, an idle single-stage walk therefore presents its first read 28 cycles
after the failing write's B handshake.

Other traffic can only add cycles. The step that ends the walk, and each of
the first one or two steps of the new walk, can wait for up to
``N_WALKERS`` - 1 steps of other walks. The new walk request waits behind the
walk requests of up to 15 other MSHRs of its slice, and every request is
accepted only when a walker is free. The first read can wait for the requests
of up to ``N_WALKERS`` - 1 other walkers to the memory port and then for the
reads ahead of it in the AR buffer, which leave as ``ARREADY`` allows. A walker
is held for as long as the memory accesses of its walk take, so no upper bound
applies under load.

The block writes memory only to set A or D bits. Every write is the PTE read
by the exclusive read with A, or A and D, set, and it is made even when that
read already shows them set.

Svnapot and Svpbmt
------------------

Both extensions are implemented in the first stage and the G stage of every
build. Bit 63 of a PTE is N and bits 62:61 are PBMT, while bits 60:54 stay
reserved. A leaf PTE with N set at level 0 and PPN bits 3:0 equal to 1000 maps
a 64 KiB NAPOT page, and the 4 KiB page that is translated takes PPN bits 3:0
from bits 3:0 of its page number (VPN in the first stage, guest page number in
the G stage). Every other use of N, PBMT 3 and N or PBMT on a non-leaf PTE is a
reserved encoding and faults as the Faults table gives. These checks do not
depend on the request and are made by the walk.

The size of a translation is the smaller of the two stages' sizes, and a 64 KiB
page counts as a size between 4 KiB and 2 MiB. A response or completion with
``napot`` set translates the whole 64 KiB page that holds the VA, and the core
may use it for any page of that range. A 64 KiB answer is given only on an L1
hit of an entry that was filled from a walk, and by the completion of such a
walk. The L2 keeps a 64 KiB translation as the 4 KiB piece that was requested,
and an L2 hit on a piece is answered with ``level`` ``LEVEL_4K`` and ``napot``
clear. A piece is derived from the PTE of its own page, so it stays correct
until that page is fenced, which a 64 KiB answer built from it would not.

An address fence removes every translation derived from the first-stage leaf
that maps the address, with the leaf's NAPOT form. A fence of any 4 KiB page of a
64 KiB first-stage page therefore removes every L1 entry of that page, and a
result in flight whose first-stage leaf contains the address is dropped. The
privileged architecture asks software to change a NAPOT region by writing all
sixteen PTEs and then fencing every 4 KiB page, and a translation of a region
that was changed otherwise is unspecified. A 64 KiB answer may come from the PTE
of any page of its region, because one read of a NAPOT PTE stands for all
sixteen pages, so until a page is fenced after its region changed, a
translation of that page may reflect the old or the new PTEs.

The PBMTE bits travel in each request's attributes and are never tagged.
Each lookup checks the leaf PBMT of each stage against its own request. A
nonzero first-stage PBMT with ``attr.s1_pbmte`` clear gives a page fault,
on the hit channel for an L1 hit. A nonzero G-stage PBMT with the G-stage
enable clear gives a guest-page fault with the access's GPA, and an L1 gives
it by a completion. A G-stage-only translation (``s1_mode`` Bare) keeps its
PBMT in the G stage.

The G-stage PBMT of the VS-stage page-table pages of a nested walk also
depends on the request. With ``attr.g_pbmte`` clear, a VS-stage PTE read from
a page whose G-stage leaf has nonzero PBMT is an implicit guest-page fault
with the GPA of the PTE. With the enable set, the translation carries a
table-page flag, and a later request with the enable clear treats a flagged
entry as a miss in the L1, the L2 and the VS walk cache, and walks under its
own enable. Requests with different G-stage enables never merge into one walk.

A walk that fails a PBMT check of its own request makes no A/D update. An A/D
update of a NAPOT PTE writes back the PTE as it was read, with A, and D for a
store, set, into the one PTE that the walk read. Software reads the A and D
state of a region as the OR of its sixteen PTEs, so a store through a 64 KiB
entry whose D is set makes no write.

The effective memory type on the response and the completion follows the
privileged architecture: a nonzero G-stage PBMT overrides the PMA, and a
nonzero first-stage PBMT overrides that. It is valid with ``LOOKUP_HIT`` on the
hit channel and for a completion whose tags include one with ``FAULT_NONE``.

Walk caches
-----------

The walker pool keeps three walk caches, each an instance of
``sst_walk_cache`` whose ``KIND`` parameter selects the cache. They are fully
associative and held in flops, and a probe compares every entry at once. A
probe returns the deepest matching entry, so a walk that hits skips every level
above it. The walker pool sets ``REGISTERED_LOOKUP``, so a probe result is
registered and used in the cycle after the probe. The caches are listed below.

============================  =======  ======================================  ===============================
Cache (``KIND``)              Entries  Tag                                     Data
============================  =======  ======================================  ===============================
VS-stage non-leaf (VS)        64       ``virt``, VMID, ASID, global bit,       next table page as read from
                                       first-stage mode and root, level,       the PTE, the global bit and the
                                       page-number fields above the level      table-page flag
G-stage non-leaf (G)          64       VMID, G-stage mode and root, level,     next table host page
                                       page-number fields above the level
Guest page-table pages (PTP)  32       VMID, G-stage mode and root, guest      host leaf page, leaf level,
                                       page at the G-stage leaf size           R, W, X, U, A, D and PBMT
============================  =======  ======================================  ===============================

A non-leaf entry of level *L* (0 to 2) names the page table at level *L* that a
valid non-leaf PTE points to. It holds the page-number index fields above level
*L*, so it matches every page whose walk passes through that table. The page
is guest-physical in the VS cache of a virtualized walk and host-physical in
the G cache. A PTP entry holds one G-stage leaf of level 0 to 3 and matches
every guest-physical page inside it. A G-stage NAPOT leaf is held as the 4 KiB
page that was looked up, with level 0.

The table-page flag of a VS entry is set when a VS-stage table page on the way
to it, itself included, had a G-stage leaf with nonzero PBMT. A walk whose
``attr.g_pbmte`` is clear treats a flagged entry as a miss and walks the
levels itself, so it reports the implicit guest-page fault of section
Svnapot and Svpbmt.

A single-stage walk uses the VS cache with ``virt`` clear, and its VMID is
taken as zero. A global entry matches any ASID of its context, and any other
entry only its own ASID. Fields that a cache does not keep are ignored, so the
G-stage fields never affect the VS cache, and the first-stage fields and the
ASID never affect the G and PTP caches.

Insertion and replacement
~~~~~~~~~~~~~~~~~~~~~~~~~

An insert is written at the end of the cycle after it is presented, so a probe
sees it from the second cycle on. One insert is taken per cycle. An insert
first replaces every entry that a probe could confuse with it:

- VS: same context, level and fields, with the same ASID or either entry global
- G: same context, level and fields
- PTP: same context, with a leaf page that overlaps the new one

Otherwise it takes the lowest-numbered free entry. When every entry is valid it
takes the entry at a round-robin pointer, which then advances by one. An entry
cleared by an invalidation in the same cycle does not yet count as free. After
these rules one probe matches at most one entry per level.

The pool presents no insert from a step that faulted or saw an AXI error, and
none whose read a covering invalidation overlapped (see Result checking). A PTP
entry is inserted only when its G-stage leaf has A set and either D set or W
clear, so a hit never needs an A/D update of that leaf. An
invalidation that covers an insert in the cycle it is presented, or in the
cycle it is written, wins and the entry is not written.

Invalidation
~~~~~~~~~~~~

An invalidation clears its entries in the cycle it reaches the walker-pool
node. The action of each message type is given below. A VS scope is the host
entries when the message's ``virt`` is clear, and the entries of its VMID when
it is set.

=================  =================================  ================  ==================================
Type               VS-stage non-leaf                  G-stage non-leaf  Guest page-table pages
=================  =================================  ================  ==================================
VA and ASID        none                               none              none
ASID               non-global entries of the ASID in  none              none
                   the scope
VA, all ASIDs      none                               none              none
All VS-stage       every entry in the scope           none              none
GPA and VMID       virtualized entries of the VMID,   none              entries whose leaf holds the GPA,
                   or of every VMID with                                in the VMID, or in every VMID with
                   ``all_vmids``                                        ``all_vmids``
VMID               virtualized entries of the VMID    entries of the    entries of the VMID
                                                      VMID
All G-stage        every virtualized entry            every entry       every entry
=================  =================================  ================  ==================================

The address types leave non-leaf entries of their own stage in place, because
a fence with an address orders only the leaf PTE. The VS cache holds
guest-physical table pages, but each entry was read through the G-stage
translation of its own table page. The G-stage types therefore clear the
virtualized VS entries of their VMID, and the GPA type does so for the whole
VMID because the entries do not record where they were read from.

A probe in the cycle an invalidation arrives compares against the entries as
they were before it. A registered result is then turned into a miss, whatever
the message type. Without ``REGISTERED_LOOKUP`` the hit stands, and the
walker-pool node relies on marking every walk that the message may cover.

Enables and reset
~~~~~~~~~~~~~~~~~

Each cache has an enable in the register block (``vs_cache_enable``,
``g_cache_enable``, ``ptp_cache_enable``). While it is low the cache misses
every probe and takes no insert, and every entry is cleared at the first clock
edge at which the enable is low. A cache that is enabled again starts empty.
Reset clears every valid bit, the pending insert and the round-robin pointer.

Latency
=======

Definitions
-----------

Latencies are counted in cycles between the cycle in which a request is
accepted (cycle 0) and the cycle in which its final response is presented.

=========================  ================================================================
Path                       Bound
=========================  ================================================================
L1 hit or L1 fault         exactly 1 cycle, every cycle, under any load
L2 hit, idle crossbar      exactly 6 cycles (completion presented in cycle 6)
L2 hit, any traffic        at most 40 cycles when no other request of the same L1 is
                           waiting for the same slice
L2 hit, general            at most 40 x (n + 1) cycles, where n is the number of earlier
                           requests of the same L1 waiting for the same slice when the
                           request is sent (n is at most 3)
=========================  ================================================================

A request that hits an L1 entry and is answered ``LOOKUP_MISS`` (a G-stage
denial or a store that needs D) is an L2 hit on the same terms as a request
that misses the L1, so the same bounds apply to it.

The idle L2 hit takes the steps below.

=====  =============================================================
Cycle  Step
=====  =============================================================
0      L1 lookup, hit vector registered
1      miss entry allocated, request presented, slice arbiter grants
2      slice index and array read
3      tag compare
4      response registered on the lookup lane
5      response in the L1 landing register
6      L1 array written, completion presented
=====  =============================================================

The 40-cycle bound adds the slice arbiter wait, at most one grant for each
other L1 (31 at 16 cores), and the L1 drain, at most one cycle for each other
miss entry (3). A slice performs one lookup per cycle, so when several L1s each
send more than one miss to one slice the second to fourth miss of one L1 waits
for the first to be granted. No design with one lookup per slice per cycle
meets 40 cycles in that case, and the general bound applies. A miss that is
answered retry because all MSHRs are busy, or whose result is covered by an
active invalidation, is outside these bounds.

Shootdowns are acknowledged within 64 cycles of the fence request for every
type with an address and for the VM-scoped types, and within 300 cycles for
the ASID type.

Walk-cache workload
-------------------

The memory reads of a two-stage miss are measured on a synthetic workload of
16 VMs under one hypervisor. VM *v* (1 to 16) has VMID *v*, its own G-stage
tables and one guest address space with ASID *v*. The paging modes of the VMs
are listed below.

=================  ========  ========
VMs                G stage   VS stage
=================  ========  ========
1, 5, 9, 13        Sv39x4    Sv39
2, 6, 10, 14       Sv48x4    Sv39
3, 7, 11, 15       Sv39x4    Sv48
4, 8, 12, 16       Sv48x4    Sv48
=================  ========  ========

Every guest maps three 2 MiB regions of 64 pages at random virtual addresses,
each backed by its own 2 MiB aligned guest-physical range. The leaf sizes of
the regions are given below.

======  ====================  ====================
Region  VS-stage leaves       G-stage leaves
======  ====================  ====================
A       64 of 4 KiB           64 of 4 KiB
B       64 of 4 KiB           one of 2 MiB
C       one of 2 MiB          64 of 4 KiB
======  ====================  ====================

Every leaf, and the G-stage leaf of every guest page-table page, has A and D
set, so the workload makes no A/D update. Core *c* serves the VMs with
(*v* - 1) mod ``N_CORES`` = *c* through its data port, with loads at
privilege S. The regions are visited one after another, all VMs together. In
each region every VM first touches 4 pages as a warm-up of the walk caches,
and once those walks have completed it touches 28 further pages in an order
drawn from the test seed. No page is touched twice and every combined page is
4 KiB, so every counted touch misses in the L1 and in the L2.

The figure is the number of AXI read transactions (AR handshakes) made during
the counted touches, divided by the number of counted touches. It must be
below 3. The same pattern is then run on 4 and 12 fresh pages of every region
with ``VS_CACHE_EN``, ``G_CACHE_EN`` and ``PTP_CACHE_EN`` cleared, which gives
the figure without walk caches.

Requests that meet
==================

The outcome of requests that meet on one resource is listed below. Where the
order is free, either order gives a result that the rules above allow.

An L1 drains one landed response per cycle. The drain cycle of a response is
the cycle in which it is taken from its landing register (cycle 5 of the idle
L2 hit). Its fill is written into the array at the end of that cycle, and its
completion is presented in the next cycle. A lookup therefore sees the fill
from the cycle in which the completion is presented, and a request joins the
drain when its response cycle is the drain cycle (it is accepted two cycles
before the completion).

====================================================  ==========================================================
Case                                                  Outcome
====================================================  ==========================================================
two requests of one port to one 4 KiB page and        the second joins the first miss entry; each gets its own
context                                               verdict
request to a page whose miss entry has a landed       joins it and completes in that drain, also when the
response not yet drained                              drain is made in its own response cycle and when it
                                                      hit in the L1 and is answered ``LOOKUP_MISS``. It is
                                                      sent again only when it needs an A or D update that
                                                      the result lacks or when a shootdown drops the result.
fifth distinct page while four misses are pending     ``LOOKUP_RETRY``
several misses of one L1 waiting for one slice        sent to the slice in allocation order; a miss answered
                                                      retry, or sent again after its drain, keeps its place,
                                                      except that a new miss placed in the cycle in which the
                                                      retry lands or the drain is made is sent first. The
                                                      miss passed found every MSHR busy, or it serves only
                                                      requests that need an A or D update or were accepted
                                                      after the new miss (their bound counts it as an earlier
                                                      request), and the landing and the drain come too late
                                                      in the cycle to hold the new miss back.
requests of several L1s to one page at one slice      one MSHR holds them all, one walk is made, and one
                                                      completion-lane transfer reaches every waiting miss
                                                      entry in the same cycle
miss at a slice with all 16 MSHRs busy and none       answered retry to the L1, which presents it again; the
matching                                              core sees only a longer latency
L2 lookup in the cycle a fill writes its set          the lookup sees the filled entry and every other way
                                                      as stored
duplicate-tag read (address lookup or sweep) in the   the read sees every other entry of the row as stored
cycle after a fill of another entry of its row, or    and leaves the new entry out, and that fill is checked
in the fill cycle itself                              against every message the read serves
two fills of one superpage from different 4 KiB       both may be installed; they hold the same translation
misses
L1 lookup in the drain cycle of a fill                a hit on the entry that the fill writes is dropped,
                                                      and the request is sent to the L2 as a plain miss,
                                                      unless the fill keeps that entry's page, page sizes
                                                      and permissions. Such a hit stands and may be
                                                      answered with the fill's PPN.
store to a D-clear L1 entry in the drain cycle of a   the store is taken as a plain miss, and the array
fill of the same page that sets D                     keeps one entry for the page
walker accesses on one AXI ID                         never more than one outstanding per ID; each walker owns
                                                      two IDs, and every access of one walk, the exclusive
                                                      pair included, uses one of them
drained read and an access of the next walk of the    independent. The drained data is discarded whatever
same walker, in one cycle                             its response, and the next walk sees only its own ID.
AXI read returns                                      any order across IDs
====================================================  ==========================================================

Memory port
===========

Accesses and IDs
----------------

Every access is a single 8-byte beat at an 8-byte aligned address:
``AxLEN`` 0, ``AxSIZE`` 3, ``AxBURST`` INCR, ``AxPROT`` 001, ``AxQOS`` 0, ``WSTRB`` all ones and ``WLAST`` set. An exclusive read has
``ARLOCK`` set and must be answered EXOKAY. An exclusive write has ``AWLOCK``
set and succeeds when answered EXOKAY. ``RREADY`` and ``BREADY`` are high
from edge 3 after reset (see Clock and reset).

``ARCACHE`` and ``AWCACHE`` follow the memory type of the page that the access
touches, as listed below. The PTE reads and A/D writes of single-stage walks
and of the G stage take the PMA type. The VS-stage PTE reads and A/D writes of
a nested walk take the G-stage PBMT of their page-table page.

==========  =========================================================
Type        ``AxCACHE``
==========  =========================================================
PMA         ``MEM_ATTR.PMA_CACHE`` (reset 1111, write-back, read and
            write allocate)
NC          0011, normal non-cacheable bufferable
IO          0000, device non-bufferable
==========  =========================================================

Walker *w* owns IDs *w* (bank 0) and 8 + *w* (bank 1). A walk makes every
access on one of them, its exclusive read and write included, and an ID is
never used by another walker. A walker keeps its ID from one walk to the next
and moves to its other ID only when a read on the current one is draining.
Each ID has at most one access outstanding, so a walker has at most two, of
which at most one is a write. Reads may return in any order across IDs.

Draining reads
--------------

When a shootdown marks a walk whose outstanding access is a read (plain or
exclusive, waiting in the port or on the bus), the walk returns its result as
dropped at once and its walker is free again. The read drains: its data is
taken when it returns and discarded, and nothing of it reaches a walk cache,
the fault log or a slice. The next walk of that walker uses the other ID. A
walker whose two IDs both wait on draining reads takes no walk until one of
them returns, and the walk-request ready is not offered for it. The default
build therefore has up to 16 reads outstanding, and a slow or stalled memory
never holds a walker past a shootdown.

A draining read that is answered SLVERR or DECERR, or an exclusive one that
is answered OKAY, is discarded like any other and is not logged. Its walk has
already been returned as dropped, and the slice walks the page again after
the retire. That walk reads the PTE again and logs the error if it recurs, so
the log holds exactly one record per faulting walk that reaches a slice.

A/D writes
----------

A marked walk issues no A/D write. The port keeps each walker's write in a
slot until AW and W are both free, and then presents ``AWVALID`` and
``WVALID`` in the same cycle. The walker pool passes the marks of a message
to the port in the cycle the message arrives, and a write is presented only
if its walk was not marked in an earlier cycle. For a message that reaches
the walker pool in cycle *t*, a write of a walk that it marks is handled as
follows:

- If its ``AWVALID`` was first high in cycle *t* or earlier, the write is on
  the bus and cannot be withdrawn, because AXI does not allow a valid to fall
  before its handshake. The walk waits for the write response and then
  returns dropped, and the walker-pool node holds its done for the message
  until that response has reached the pool.
- Otherwise the write is never presented. It is withdrawn from its slot, and
  the walk returns dropped without delaying the done.

Holding the done for a write on the bus is the one case in which memory
traffic delays an acknowledgment. Without it the write could land after the
acknowledgment through a mapping or permission that the fence revoked (a
G-stage write protection for dirty logging, or a page-table page that
software copied and remapped), where no store to the PTE itself breaks the
reservation.

The walker-pool done follows the message by two cycles when no write holds
it. A held done follows in the second cycle after the B handshake of the last
write that holds it. The shootdown bounds therefore hold when every write
response completes within the latencies below, counted from the first cycle
in which the write's ``AWVALID`` is high to the cycle of its B handshake. The
figures are computed from the worst cases of the acknowledgment bound (56
and 182 cycles, ``unit-ring``), in which the walker-pool node is visited last
and may take 11 and 247 cycles from its visit to its done.

==================================================  =======================
Bound                                               Write-response latency
==================================================  =======================
64 cycles (types with an address, VM-scoped types)  at most 8 cycles
300 cycles (ASID type)                              at most 244 cycles
==================================================  =======================

At most one write per walker can hold a done, so with eight walks in flight
a message waits for the slowest of at most eight writes. A write presented
before a message arrives and answered after the latencies above delays that
message's acknowledgment by the excess.

Reset
-----

While the block is in reset the port accepts nothing (``RREADY`` and
``BREADY`` low) and presents nothing. A read draining at reset and a write
that holds a done are void with the fences they belong to. Because the
interconnect is reset with the block, neither returns a response after reset,
and the first access after reset, on bank 0, is accepted in the first cycle
the port is active.

Buffers
-------

The AR buffer holds 2 x ``N_WALKERS`` requests and there is one write slot
per walker, so the port accepts every request in the cycle it is presented,
and a slave that stalls AR never holds back a write, nor a stalled AW or W a
read. A stalled AW or W holds back later writes, because the AW and W of one
write are presented together.

Shootdown fence protocol
========================

A fence is accepted when ``core_fence_req_valid`` and ``fence_core_req_ready``
are both high. Each core has one fence in flight, and its port accepts the
next fence only after the previous one has been acknowledged and retired. The
acknowledgment is a one-cycle pulse on ``fence_core_ack``. After it, no
response on any port of a core in the issuer's domain reflects a PTE that the
fence covered, and no covered entry remains in any L1, slice or walk cache.
A fence is complete only after every overlapping walk has acknowledged it, so
a walk that may be covered makes no A or D write after the acknowledgment.
A walk whose A/D write is already on the bus when the fence reaches the
walker pool delays the acknowledgment until the write response (see Memory
port).

Design
------

The shootdown ring links every L1-pair node, every slice node and the walker-pool
node. A message advances one register stage every cycle, two nodes to a stage, and
the ring never stalls. A message carries the invalidation type and operands, the
issuer and the destination core set. It is injected at the issuer's L1-pair node,
visits every other node once and is removed when it returns home, which frees its
ring slot.

Every node processes a message when it arrives and then reports done for that
issuer. The controller acknowledges the issuer once every node is done and the
message is home, and in the same cycle broadcasts a retire for the issuer to
every node. The issuer's fence port takes a new fence only after the retire.

Translation results are checked against invalidations when they come back, never
when requests are sent. Every node keeps a descriptor of each invalidation that has
reached it, and every request records the node's invalidation epoch when it is sent.
A result is dropped if any covering invalidation was active at the node at any time
between the send and the result check. A dropped request is re-sent after its own
response has arrived and the covering invalidations have retired.

The nodes are numbered in ring order. L1-pair node *c* is node *c*, slice node
*s* is node ``N_CORES`` + *s*, and the walker-pool node is node ``N_CORES`` +
``N_SLICES``. Node *n* is placed at stage floor(*n*/2), so a lap takes
*S* = ceil((``N_CORES`` + ``N_SLICES`` + 1) / 2) cycles. The stages of the default
build, where *S* is 11, are listed below.

=======  ====================================
Stage    Nodes
=======  ====================================
0 to 7   L1-pair nodes 2 *k* and 2 *k* + 1
8        slices 0 and 1
9        slices 2 and 3
10       walker pool
=======  ====================================

A message of issuer *i* enters its home stage *h* = floor(*i*/2) and leaves the ring
from the stage before it, so it is presented to every node for exactly one cycle.
The message is presented on ``ring_l1_msg_valid`` of an L1-pair node only when
that core is in the destination set, and on ``ring_slice_msg_valid`` and
``ring_pool_msg_valid`` always. The ring has no ready inputs.

An L1-pair node is done in the cycle the message passes it, so the return home
stands for all of them. A slice or the walker pool reports done with a one-cycle
pulse on bit *i* of ``slice_ring_done`` or ``pool_ring_done``. The pulse may come
in any cycle after the one in which the message of issuer *i* was presented to
that node, and each node sends exactly one pulse per message. The destination
set is taken from the register block in the cycle the fence is accepted.

The timing of a fence from issuer *i*, accepted in cycle *a*, is given below.
Cycle *x* is the first cycle of the message in its home stage, and *D* is the
cycle of the last done pulse.

======================================  ===========================================
Cycle                                   Event
======================================  ===========================================
*a*                                     fence accepted
*a* + 1                                 earliest slot grant
*x* = *a* + 2 on an idle ring           message in the home stage
*x* + ((floor(*n*/2) - *h*) mod *S*)    message presented to node *n*
*x* + *S* - 1                           last stage, message removed at the edge
max(*D*, *x* + *S* - 1) + 1             ``fence_core_ack`` and ``ring_retire``
acknowledgment + 1                      ``fence_core_req_ready`` high again
======================================  ===========================================

On an idle ring with every done pulse in time, a fence is acknowledged
*S* + 2 cycles after it is accepted (13 cycles in the default build).

Messages and node actions
-------------------------

The node action for each message type is given below. A slice finishes a VM-scoped
type in one cycle by its VM tags, an address type with one duplicate-tag read and a
by-ASID type with the shared sweep.

==================  ==========================  ==========================  =========================
Type                L1-pair node                Slice node                  Walker-pool node
==================  ==========================  ==========================  =========================
VA and ASID         flash by VA and ASID        one duplicate-tag read      mark walks of the ASID whose key holds the VA
ASID                flash by ASID               sweep                       mark walks, clear VS cache of the ASID
VA, all ASIDs       flash by VA                 one duplicate-tag read      mark walks of the context whose key holds the VA
All VS-stage        flash by context            VM-tag flash                mark walks, clear VS cache of the context
GPA and VMID        flash by VMID               VM-tag flash                mark walks, clear guest page-table cache by GPA and VS cache of the VMID
VMID                flash by VMID               VM-tag flash                mark walks, clear every walk cache of the VMID
All G-stage         flash virtualized entries   VM-tag flash                mark walks, clear G-stage caches and virtualized VS entries
==================  ==========================  ==========================  =========================

An L1-pair node acts only when its core is in the destination set. Slices and the
walker pool act on every message. The walker pool marks every walk in progress whose
request key (Epochs and descriptors) the message covers, because the leaf size of a
walk is not known until its leaf is read.

Slice node
----------

Arrays and RAM wrapper
~~~~~~~~~~~~~~~~~~~~~~

Every slice array is a 1R1W RAM behind the wrapper ``sst_ram_1r1w``, with one row
per set (per two sets in the 4 KiB duplicate tags). A fill writes one entry of a row
under a write mask with one bit per entry, so every way of a row shares one RAM. Under
synthesis the wrapper tiles the ``fakeregfile`` register-file macros of the PDK. Each
entry starts a new macro column, and its mask bit drives the write enables of its own
tiles. The macros' per-bit ``wmask_in`` pins are tied high, because one mask bit on
every ``wmask_in`` pin of its entry is a net of 58 to 170 macro pins that synthesis
cannot buffer. A slice RAM reads only in the cycles whose data a compare uses, a
lookup in the read stage or a chosen duplicate-tag slot, and its read enable comes
from a flop of its own bank that is loaded one cycle ahead. The arrays are listed
below.

========================  ====  ==========  =========  ============
RAM                       Rows  Row width   Mask unit  Macros
========================  ====  ==========  =========  ============
4 KiB payload             128   1,360 bits  170 bits   24 of 128x64
2 MiB payload             32    680 bits    170 bits   16 of 32x46
1 GiB payload             16    680 bits    170 bits   16 of 32x46
512 GiB payload           16    680 bits    170 bits   16 of 32x46
4 KiB duplicate tags      64    928 bits    58 bits    16 of 64x64
2 MiB duplicate tags      32    232 bits    58 bits    8 of 32x46
1 GiB duplicate tags      16    232 bits    58 bits    8 of 32x46
512 GiB duplicate tags    16    232 bits    58 bits    8 of 32x46
========================  ====  ==========  =========  ============

Read data appears in the cycle after the read and is held until the next read. The
wrapper's contract is that a read of the row written in the same cycle returns the
old contents of the whole row, the masked entry and the unmasked entries alike. The
flop model, the macro models and the checker ``sst_ram_1r1w_checker``, which is bound
into every wrapper, hold it. The slice relies on it in two places:

- A lookup that reads a set in the cycle a fill writes one of its ways sees every
  other way as stored. The filled way is taken from the forwarding register at the
  compare.
- The duplicate tags of a fill are written in the cycle after the fill. An address
  lookup or a sweep read of a duplicate-tag row in that cycle sees every other entry
  as stored. The valid bit sampled with the read already shows the new entry, so the
  engine leaves that entry out of the compare. The fill came no earlier than the
  cycle in which the read was decided, so it was checked against every message the
  read serves (rule 3).

A macro that returned undefined data for a row written in its read cycle would hide
entries of that row from the read. With such a macro the slice would have to hold
the fill for one cycle when it meets a read of the same row, and check its epoch again
in the cycle it is written. The simulation models of the ``fakeregfile`` macros
return the old row, and the Liberty files give no behaviour of their own for this
case, so a register file that replaces them must be checked against the contract
first. No fill is held in this design.

Valid bits, context tags and replacement pointers stay in flops, because every
invalidation clears valid bits of many entries at once and the VM-scoped types compare
every context tag in one cycle.

Duplicate tags
~~~~~~~~~~~~~~

Each slice has an invalidation engine that keeps a copy of the tags of both arrays
in one row-wide 1R1W RAM per bank. A fill writes its own entry of the row through the
write mask one cycle after the main array, from flops, because the bank chooses the
way late in the fill cycle. A
duplicate entry holds the VPN down to the combined page size, the ASID, the global
bit and the first-stage leaf size with its NAPOT form. The virtualization bit and VMID of an entry come
from its context tag through the context table. One row holds two
4 KiB sets and one set of each superpage bank, and the superpage banks wrap, so 64 row
reads cover every entry. The engine only clears valid flops and never uses the array
ports, so lookups continue at one per cycle during every invalidation.

The slice action and the done latency of each message class are given below. The
address types are VA and ASID and VA for all ASIDs. The latency is counted from the
cycle the message is at the slice node to the cycle of the done pulse.

=============  ===========================================================  ===================
Types          Slice action                                                 Done latency
=============  ===========================================================  ===================
Address        one read of the 4 KiB set and of the set of each superpage   3, or 4 when the
               bank that can hold the address, covered entries and the      lookup waits a
               NAPOT pieces of the 64 KiB page cleared in the cycle after   cycle
               the read
ASID           joins the sweep                                              129 or 130, plus 1
                                                                            per address lookup
                                                                            that takes a sweep
                                                                            slot
VM-scoped      in-scope context tags found in the table on arrival, every   2
               entry with such a tag cleared in the next cycle
=============  ===========================================================  ===================

Address lookup and sweep
~~~~~~~~~~~~~~~~~~~~~~~~

Entries are placed by their first-stage leaf size, so the sets read by an address
lookup hold every entry derived from the leaf that maps the address. Each entry read
is tested with the coverage test above and cleared when it is covered and was valid
at the read.

The read slot is decided in one cycle and the duplicate tags are read in the next,
with the valid bits and context tags sampled in that read cycle. The extra cycle keeps
the ring input off the address and enable pins of the duplicate-tag macros. A fill
before the deciding cycle is in the duplicate tags at the read. A fill in the deciding
cycle is checked against the arriving message and left out of the read, and a fill in
the read cycle is checked against the active message, so no entry escapes through the
extra cycle.

The sweep takes one row at most every second cycle. A by-ASID message joins at the
row whose slot the sweep decides next, in the arrival cycle or later, and is done
after the compare of the row before it, so it sees every row once. Messages that
join at different times share the same reads, and each row read is compared against
every member. An address lookup takes the slot in its arrival cycle unless the sweep
or an earlier held lookup takes that cycle. It then takes the next cycle, ahead of
the sweep, so it never waits more than one cycle, and address messages that arrive
in consecutive cycles behind a sweep read each wait one cycle. The sweep is delayed
by at most one cycle for each such lookup.

The pieces of a 64 KiB first-stage page lie in sixteen 4 KiB sets, which are
eight duplicate-tag rows, so one row read cannot find them all. A flop per 4 KiB
entry marks the entries whose first-stage leaf is a NAPOT page. In the cycle an
address lookup clears the covered entries of its row, it also clears every marked
entry of the sixteen sets of the 64 KiB page that holds the address, when the
entry's context is in the VM scope of the message. Marked entries of other ASIDs
and other 64 KiB pages in those sets are cleared as well, which costs only walks.
A fence of any 4 KiB page of a 64 KiB first-stage page therefore leaves no piece
of that page in the slice when the slice reports done.

The VM-scoped types clear by context tag alone. The GPA type therefore clears every
entry of its VMID (or of every VMID when ``all_vmids`` is set), and all VS-stage for a
host message clears every host entry.

Done and lookups in progress
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The done pulse is registered in the cycle the valid clear is applied, so a lookup in
the cycle after done reads the cleared valid bits (rule 5 of the slice pipeline
rules). Until then a lookup that hits an entry covered by a descriptor active at its
compare is answered as a miss and goes to an MSHR (rule 2). The descriptors used are those active in the compare
cycle, including one that arrived in the read cycle. A message that arrives in the
compare cycle itself does not turn that hit into a miss. Its response is sent before
the slice reports done, and the L1 checks it against the same message.

Walk results
~~~~~~~~~~~~

The 16 MSHRs are the holders of the slice node. A request counts as sent when the
walker pool accepts it, and the result is checked in the cycle it reaches the MSHR.
The check uses the MSHR's page and context with the first-stage size, its NAPOT form
and the global bit of the result. A fault or rewalk has no leaf and is tested with the
request key of the MSHR (Epochs and descriptors). A covered result, or one that the pool returns with
``dropped`` set, is neither installed nor answered. The fill of a covered result
writes neither array nor the duplicate tags, and the way it chose keeps its entry.
Only the replacement pointer of the set moves. The MSHR keeps its waiters and sends
the walk again once its own response has arrived and the descriptors it waits for have
retired. A result marked by the pool waits for every watched descriptor that is still
active, because the slice cannot tell which one marked it. Faults are answered but
never cached, and a covered fault is dropped like any other result.

No stale fill survives a slice done. A fill written before the arrival cycle is in the
duplicate tags when the address lookup or the sweep reads them. A fill from the arrival
cycle on is checked against the message, which stays active until the retire, and a
covered fill is dropped (rule 3). A fill in the read cycle that replaces an entry the
compare finds covered is not cleared, because its own check covers it. A fill in the
compare cycle into a way that was found covered is cleared with it (rule 4), which
costs only a walk.

L2 disable
~~~~~~~~~~

While ``cfg.l2_enable`` is low every valid bit is cleared in every cycle and every
lookup misses and walks. Fills are gated by the enable of the previous cycle, so a
fill in the first cycle with the enable low is still written and cleared in the next
cycle, and a fill in the first cycle with the enable high is not written. A CTRL
write holds the enable for at least the two cycles of an APB transfer, so no entry
written while the enable is low remains when it rises.
Walk results are still answered on the completion lane. A lookup whose compare cycle
falls in a cycle with the enable low misses. When the enable rises the arrays are
empty, so lookups in flight and later ones miss until fills arrive. Invalidation
messages are processed and reported done in the same way while the L2 is disabled.

Slot admission and the acknowledgment bound
-------------------------------------------

The ring holds four messages. A slot is taken when it is granted and freed at the
end of the last cycle of the lap, and a slot freed in a cycle can be granted again
in the same cycle. In every cycle the free slots go to the waiting issuers in order
of acceptance. Issuers accepted in the same cycle are ordered round robin from a
pointer, which is 0 after reset and moves, after every cycle with an acceptance,
to one past the first issuer of that cycle. With this rule a request waits only
for requests that arrived before it, and each issuer has one shootdown in flight,
so at most 15 requests are ahead of any request and it is admitted in the fourth
wave at the latest. Plain round robin over issuers lets an issuer that has finished
and fenced again overtake a waiting request, which then takes a fifth wave (about
73 cycles).

A granted message enters its home stage at the end of the grant cycle unless a
message moves into that stage from upstream. It then waits for the first cycle in
which the upstream stage is empty or holds a message in its last cycle. When both
issuers of a stage wait, the one accepted first enters first. The wait is not
bounded by the slot count, because messages admitted later can pass the home
stage in the meantime.

The worst case for an address fence with all sixteen cores fencing in the same cycle
is built up in the table below. It is the fence of issuer 0 when the round-robin
pointer is at 1, so it is the last of its cycle, and its slices and walker pool are
the last nodes of its lap.

=====================================================  ========
Step                                                   Cycles
=====================================================  ========
Acceptance to the first grant cycle                    1
Three earlier waves                                    37
Grant to the home stage, three cycles waiting          4
Home stage to the walker-pool node                     10
Walker-pool done after the visit                       3
Acknowledgment register                                1
**Total**                                              **56**
=====================================================  ========

The ring unit test (``unit-ring``) fences from every core in one cycle, once for
each position of the round-robin pointer, and reports the worst time from the
request to the acknowledgment. The node delays and the results are given below. The ring does not
depend on the translation load, which enters only through the done delays.

=========  ===================  ==================  =============  =======
Type       Slice done after     Pool done after     Worst          Bound
=========  ===================  ==================  =============  =======
Address    3 cycles             3 cycles            56 cycles      64
By ASID    130 cycles           3 cycles            182 cycles     300
=========  ===================  ==================  =============  =======

Result checking
---------------

Epochs and descriptors
~~~~~~~~~~~~~~~~~~~~~~

Every request holder keeps the request epoch. The holders and their results are
listed below.

=================================  ======================  ==================================
Holder                             Request                 Result checked
=================================  ======================  ==================================
L1 miss entry                      L2 request              landing register drain
Slice MSHR                         walk request            walk result at the MSHR
Walk context                       G-stage table read      insert into a walk cache
=================================  ======================  ==================================

A descriptor is active from its arrival until its issuer's retire, and stays
stored until that issuer's next recorded message replaces it. A result is dropped when a covering
descriptor was active at the node at the send, arrived after the send, or arrives in
the cycle of the check. An invalidation that arrives in the cycle a request is sent
counts for that request. A node that drops a retired descriptor that a request still
watches treats the request as covered only when that descriptor covers the request
key given below.

Each node keeps one descriptor per issuer, because an issuer has one shootdown in
flight. The two L1s of a core sit at one ring node and share one descriptor table,
while each L1 keeps the watch sets, coverage tests and drops of its own miss entries. Each
holder keeps a watch set of descriptors: at the send it takes every active descriptor
and any that arrives in that cycle, and every later arrival is added to it. A result
is checked against the watched descriptors and the one arriving in the check cycle.
When a new message overwrites a retired descriptor that a holder still watches, the
node keeps the replaced descriptor for one more cycle and tests it against a key of
the holder's request. The key holds the request's ``virt``, VMID, ASID and page
number, is neither global nor NAPOT, and takes the widest first-stage leaf that the
request's modes allow: 1 GiB for an Sv39 first stage and for a G-stage-only request
over Sv39x4, and 512 GiB otherwise, so every leaf that the request can return lies
inside the key's range. A fault at an L1 or a slice, and a rewalk at a slice, is
tested with the same key, because it carries no leaf that bounds what it rests on.
When the replaced descriptor covers the key, the request counts as covered from the
cycle after the overwrite, and a result checked in that cycle is dropped too. In the
overwrite cycle the descriptor is still stored and is tested against the result as
usual. A holder that sends in the overwrite cycle or the cycle after it is not
affected. A fence that cannot cover a request therefore never drops it, however
often its issuer fences. A dropped
holder waits until every covering descriptor that was still active at the drop has
retired, and then sends again.

A message of the reserved kind (code 7) is not recorded at any node: it takes no
descriptor, joins no watch set and overwrites no retired descriptor, so it drops no
result.

Coverage test
~~~~~~~~~~~~~

The coverage test uses the first-stage leaf range carried in the result and in every
L1 entry, with its NAPOT form (64 KiB when the first-stage leaf is a NAPOT page), together with the ASID, VMID and global bit of the result. The combined
size is not used, because a fence by address must remove every translation derived
from the first-stage leaf that maps the address. A GPA invalidation covers every
result of its VMID. Entries are also tagged by the first-stage mode and root and the
G-stage mode and root, which the L2 slice keeps in its context table as
{virt, vmid, g_mode, g_root, s1_mode, s1_root}.

Re-send
~~~~~~~

A request whose result is dropped is re-sent after its own response has arrived and
every invalidation that covered it has retired. An MSHR re-dispatches a dropped walk
under the same rule. A request therefore never has two responses in flight, and an
MSHR never holds one waiter twice.

In the L1 a dropped result, a walk fault included, is neither written into the array
nor completed, and the miss entry keeps its waiters. A retry response from the slice
is not a result, and the request that follows it is a new send.

Walker pool
-----------

When a message reaches the walker-pool node, every walk whose request key it covers
is marked before the node reports done. A marked walk starts no further A/D write and returns
its result as dropped. A marked walk waiting on a read returns at once and leaves
the read to drain. A marked walk whose A/D write is still in the memory port has the
write withdrawn, and one whose write is already on the bus holds the done until the
write response (see Memory port). No A/D write therefore lands after the
acknowledgment for a walk that a covering invalidation marked, and a freed
page-table page is never written.

The marks are set at the end of the cycle in which the message arrives, and a walk
accepted in that cycle is marked with it. Done for the issuer follows in the second
cycle after the arrival, or later as stated for held writes. A marked walk presents
no further memory request, and its result, dropped, is returned at its next step. A
result whose step falls in the arrival cycle is already dropped. A request that was
presented to the memory port before the arrival cycle may still be accepted after
it, and a write among them is then withdrawn.

A walk whose A/D exclusive fails up to the retry limit returns rewalk and the MSHR
re-dispatches it. It is not a fault. A marked walk that reaches the limit returns as
dropped instead, so the MSHR waits for the retire before the re-dispatch.

A walk-cache insert is a result of the walk context's table read. It is dropped if a
covering invalidation was active at the walker-pool node since the read was issued.

Slice pipeline rules
--------------------

The slice rules that the pipeline model depends on are listed below.

==  ===============================================================================
No  Rule
==  ===============================================================================
1   The valid flops are read in the array-read cycle and registered with the array
    data. The compare stage uses the registered valid bit and the current one.
2   A lookup hit on an entry that an active invalidation covers is answered as a miss.
3   A walk result that reaches the MSHR in the cycle an invalidation arrives is
    checked against that invalidation.
4   A valid clear and a fill to the same entry in one cycle leave the entry invalid.
5   The slice reports done only after the valid clear of its lookup or its last
    sweep read has been applied.
6   The L1 flash on arrival acts on the array as it was before the edge. A landing
    register drained in the arrival cycle is checked against the arriving message.
    A lookup accepted in the arrival cycle does not hit an entry that the flash
    removes, and it takes the miss path.
==  ===============================================================================

Decisions
---------

The design decisions that the models settled are listed below.

==  ===============================================================================
No  Decision
==  ===============================================================================
1   The acknowledgment waits for every done flag and for the message to return home.
    This costs at most one cycle and keeps a message of a retired issuer off the ring.
2   The request epoch counts descriptors active at the send, not only those that
    arrive later, and descriptors are kept past retirement (Epochs and descriptors).
3   An invalidation arriving in the cycle of a send, a result check, a slice fill or
    an L1 drain counts for that request or result.
4   The walker pool marks every walk in progress whose request key the message
    covers (its ASID or VMID scope, and for the address types the range of the
    widest leaf), not only those whose leaf is known to be covered.
5   Rule 2 of the slice pipeline rules and the wait for the retire before a
    re-send are kept to avoid repeated drops. The message model passes without
    either of them, so safety does not depend on them.
6   Rule 4 of the slice pipeline rules is kept although the pipeline model passes
    without it, because rule 3 already drops every covered fill in that cycle.
7   The compare stage uses both valid bits (rule 1 of the slice pipeline rules).
    The registered bit is required. The current bit only avoids a hit on an entry
    cleared one cycle after its read, and the pipeline model passes without it.
8   A by-ASID message joins the sweep at a row whose slot is decided in or after
    its arrival cycle, never at the row read in that cycle. That read was decided
    a cycle earlier, and a fill in the deciding cycle is left out of it without
    being checked against the message. The pipeline model fails with the other
    choice, and the done latency of 129 or 130 cycles follows from this one.
==  ===============================================================================

Model checks
------------

Models
~~~~~~

The protocol is checked by two Murphi models with rumur, run by ``make model``. A run
fails on an error, on a deadlock, on a cover that is never reached or when it does
not finish in five minutes. The checks and results of both models are given
below, on eight threads.

==================  ==============================================  ==========  ===========  ======
Model               Checks                                          States      Rules fired  Time
==================  ==============================================  ==========  ===========  ======
sst_ring_messages   no installed entry, core response or A/D write  5,495,242   25,463,075   31 s
                    reflects a PTE covered by an acknowledged
                    fence, one response per request, no
                    unexpected message, no deadlock
sst_slice_pipeline  no slice entry reflects a covered PTE once the  1,377,849   9,845,891    65 s
                    slice is done, no slice or L1 entry reflects a
                    PTE covered by an acknowledged fence, one
                    response per request, no unexpected response,
                    no deadlock
==================  ==============================================  ==========  ===========  ======

Staleness is tracked by a ghost mark. One OS write per trace is followed, chosen when
it is made, and every copy that reflects the old PTE is marked stale, a read in
flight included. The marks become dead when the fence is acknowledged. A dead copy
must never be installed, answered or used for an A/D write.

Message model
~~~~~~~~~~~~~

The message model has two issuers with their L1 nodes, two slices and the walker
pool node. Each core has one lookup outstanding, each L1 one miss entry, each slice
one MSHR and one L2 entry, and the pool one walk context and one guest page-table
cache entry. The two pages share one first-stage superpage leaf and have separate
4 KiB G-stage leaves, and each page is served by its own slice. The OS either writes
the first-stage leaf and fences by the address of page 0, or remaps the guest
page-table page and fences by GPA. Walks hit or miss the guest page-table cache, the
leaf read may return late, and the A/D write is issued or not when the walk is
marked.

The message model leaves out:

- more than one slot (one is used, so two messages are never on the ring together,
  while admission still collides),
- the ring order (messages may overtake, which is a superset of the hardware),
- the VS-stage and G-stage non-leaf caches, the context table and domains,
- the ASID, VA-for-all-ASIDs, all-VS-stage, VMID and all-G-stage types,
- L1 merging, full MSHRs and the retry response,
- exclusive failures, the retry limit and rewalk,
- descriptor storage overflow,
- draining reads and held A/D writes of the memory port (a marked walk waits
  for its read instead of returning at once, and an A/D write issued before the
  mark is left to the exclusive monitor and does not hold the pool's done),
- a 4 KiB first-stage leaf (the constant ``S1_SUPER`` selects it, but the default
  run uses the superpage because it covers more results).

Pipeline model
~~~~~~~~~~~~~~

The pipeline model is one slice clocked cycle by cycle, with two sets of one way,
three pages of which two share a set, duplicate tags, valid flops, the three-stage
lookup and one MSHR. A fill writes the tag and valid bit in its own cycle and its
duplicate tag in the next. The invalidation engine decides a read slot in one cycle,
reads the duplicate tags and samples the valid bits in the next, and compares and
clears in the cycle after the read, where the done is registered. The address lookup
and the by-ASID sweep at one read every second cycle share the slot with the
priorities of Address lookup and sweep. Two requesters each have one miss, a landing
register and a one-entry L1. Each cycle takes a lookup, the last PTE of the walk, the
arrival of the fence at the slice and at the L1 nodes, and an OS write with its
fence, in any combination.

Other messages appear only through the slots they take. In any cycle in which the
engine wants a slot, another message may take it, so an address lookup is held for
one cycle and a sweep read is delayed. A by-ASID message may join the sweep at either
row. The fence is acknowledged at the edge that registers the last done, one cycle
ahead of the ring, which makes the check stricter. Cover points require that the run
reaches a read that leaves out an entry whose duplicate tag is pending, a clear
withheld from an entry replaced in the read cycle, a fill in the deciding cycle of
its row, a fill dropped by the message arriving in its cycle, a fill and a clear of
one entry in one cycle, a held lookup, a delayed sweep read and a join at a later
row.

The pipeline model leaves out:

- a second tracked fence, so the reads and clears of other messages, and fills that
  only they drop, are not modelled,
- the second set of a duplicate-tag row, so a fill meets a read of its row only on
  the entry that the read compares,
- the superpage array, replacement, the VM table and the VM-scoped flash,
- the L2 enable and its fill gate,
- the walker, which is a walk that returns after any number of cycles,
- drain delay in the L1, whose landing register drains in the next cycle.

Counterexamples and directed tests
----------------------------------

Each counterexample that the models produced is a directed test of the RTL. Every
test but the last is a top-level test, and the last is the fill-forwarding case of
the slice unit test. The rule removed to produce it is listed with the test below.

====================================  ===================================================
Test                                  Case
====================================  ===================================================
ring_miss_sent_behind_fence           A miss is sent after the fence has passed its L1
                                      node and answered from a slice the fence has not
                                      reached. It drains after the retire. Fails when
                                      only descriptors arriving after the send count.
ring_walk_result_after_retire         A walk that hit the guest page-table cache returns
                                      its slow leaf read after the retire. Fails when
                                      descriptors are deleted at the retire.
ring_ad_write_after_ack               A walk that the fence passed issues its A/D write
                                      after the acknowledgment. Fails without marking.
ring_superpage_va_fence_other_page    A fence by one address of a first-stage superpage
                                      leaves the other page in a slice. Fails when the
                                      combined size is used.
ring_walk_cache_insert_race           A G-stage read in flight when the GPA fence passes
                                      the pool is inserted into the walk cache. Fails
                                      when inserts are not checked.
ring_slice_done_after_clear           The slice reports done before its valid clear.
l1_miss_sent_in_arrival_cycle         A miss sent in the cycle the fence reaches the L1
                                      installs a stale entry. Fails when the epoch at
                                      the send misses a same-cycle arrival.
slice_walk_result_in_arrival_cycle    The last PTE of a walk reaches the MSHR in the
                                      cycle the fence reaches the slice, and the fill
                                      replaces a page the duplicate-tag read sees.
l1_drain_in_arrival_cycle             A landing register drains in the cycle the fence
                                      reaches the L1 and escapes the flash.
``unit-l2``, fill forwarding          A fill writes the set in its read cycle, and the
                                      compare uses the new valid bit with old data.
====================================  ===================================================

Each model was also run with planted protocol bugs to show that its checker fails:
the message model without walk marking, and the pipeline model without the
same-cycle walk-result check, with the done registered at the duplicate-tag read,
with a by-ASID message joining at the row read in its arrival cycle, and with the
address lookup reading the duplicate tags in its deciding cycle. Every run reported
an error.

Register block
==============

The register block is an APB4 slave with 32-bit registers at word addresses.
It holds the enables of the L2 lookups, the three walk caches, hardware A/D
update and fault logging, the A/D retry limit, the shootdown domain of every
core, the fault log and the interrupt. Reserved bits read as zero and ignore
writes. The block reset returns every register to its reset value and
empties the fault log.

APB transfers
-------------

Every transfer has one wait state. The request is captured in the setup
phase and executed in the first access cycle, and ``s_apb_pready`` is high in
the second access cycle together with ``s_apb_prdata`` and
``s_apb_pslverr``. All three outputs come from flops. A write changes the
register at the end of the first access cycle, so every new value except the
shootdown destination sets is seen by the other units from the cycle in which
``s_apb_pready`` is high. Reads have no side effects.

``s_apb_pready`` is low while reset is asserted and until the internal reset
has ended. With the edges counted as in the section on clock and reset, a
transfer whose setup phase is presented in the cycle after edge 2, or
earlier, is captured at edge 3 and completes with ``s_apb_pready`` high in
the cycle after edge 4. A transfer that is in progress when reset is asserted
is void, and the master must start it again after reset.

Byte strobes are honoured on every writable register. A byte lane whose
``s_apb_pstrb`` bit is clear leaves the byte of a read-write register
unchanged and acts as zeros on a write-one-to-clear or command register. A
write with ``s_apb_pstrb`` zero completes without effect. A read must have
``s_apb_pstrb`` zero, as APB4 requires. Of ``s_apb_pprot``, only bit 0
(privileged) is checked, and bits 1 and 2 are ignored.

A transfer completes with ``s_apb_pslverr`` high in the cases below. It then
has no effect, and ``s_apb_prdata`` is zero. ``s_apb_prdata`` is also zero
on every write.

=====================================================  =====================================
Case                                                   Addresses
=====================================================  =====================================
Address not in the register map                        every unlisted address, including
                                                       addresses that are not word aligned
Unprivileged access (``s_apb_pprot[0]`` low)           every address
Write to a read-only register                          registers with access RO
=====================================================  =====================================

Register map
------------

The registers are listed below. Access types are RO (read only), RW (read
and write), W1C (read, write one to clear) and WO (write only, reads as
zero without error).

======  ================  ======  ============  =================================================
Offset  Name              Access  Reset         Contents
======  ================  ======  ============  =================================================
0x000   ``ID``            RO      0x53540100    magic number and release version     
0x004   ``BUILD``         RO      build         ``N_CORES``, ``N_SLICES`` and ``N_WALKERS``
0x010   ``CTRL``          RW      0x0000003F    unit enables
0x014   ``AD_RETRY``      RW      0x00000010    A/D exclusive retry limit
0x018   ``MEM_ATTR``      RW      0x0000000F    ``AxCACHE`` of walk accesses to PMA-typed pages
0x020   ``DOMAIN0``       RW      0x00000000    domains of cores 0 to 7
0x024   ``DOMAIN1``       RW      0x00000000    domains of cores 8 to 15
0x030   ``IRQ_STATUS``    W1C     0x00000000    interrupt status
0x034   ``IRQ_ENABLE``    RW      0x00000000    interrupt enables
0x040   ``LOG_STATUS``    RO      0x00000000    number of records in the fault log
0x044   ``LOG_OVERFLOW``  RO      0x00000000    number of records dropped while the log was full
0x048   ``LOG_CTRL``      WO      0x00000000    pop a record, clear the overflow count
0x050   ``LOG_INFO``      RO      0x00000000    head record: cause, access, requester, virt
0x054   ``LOG_CONTEXT``   RO      0x00000000    head record: ASID and VMID
0x058   ``LOG_VPN_LO``    RO      0x00000000    head record: page number bits 31 to 0
0x05C   ``LOG_VPN_HI``    RO      0x00000000    head record: page number bits 37 to 32
0x060   ``LOG_GPA_LO``    RO      0x00000000    head record: guest-physical address bits 31 to 0
0x064   ``LOG_GPA_HI``    RO      0x00000000    head record: guest-physical address bits 55 to 32
======  ================  ======  ============  =================================================

The fields of every register are given below. The access type of a field is
that of its register. For ``BUILD`` the reset value is the build parameter
itself (0x00080410 in the default build).

================  =======  ==================  ======  ===========================================
Register          Bits     Field               Reset   Meaning
================  =======  ==================  ======  ===========================================
``ID``            31:16    ``MAGIC``           0x5354  identifies the block
``ID``            15:0     ``VERSION``         0x0100  release: major in bits 15:8, minor in 7:0
``BUILD``         4:0      ``CORES``           build   ``N_CORES``
``BUILD``         10:8     ``SLICES``          build   ``N_SLICES``
``BUILD``         19:16    ``WALKERS``         build   ``N_WALKERS``
``CTRL``          0        ``L2_EN``           1       L2 lookups and fills
``CTRL``          1        ``VS_CACHE_EN``     1       VS-stage non-leaf walk cache
``CTRL``          2        ``G_CACHE_EN``      1       G-stage non-leaf walk cache
``CTRL``          3        ``PTP_CACHE_EN``    1       guest page-table page cache
``CTRL``          4        ``HW_AD_EN``        1       hardware update of A and D
``CTRL``          5        ``LOG_EN``          1       fault logging
``AD_RETRY``      7:0      ``LIMIT``           16      failed A/D exclusives before a rewalk
``MEM_ATTR``      3:0      ``PMA_CACHE``       0xF     ``ARCACHE`` and ``AWCACHE`` for the PMA type
``DOMAIN0``       4n+3:4n  ``CORE<n>``         0       domain of core n, n = 0 to 7
``DOMAIN1``       4n+3:4n  ``CORE<8+n>``       0       domain of core 8 + n, n = 0 to 7
``IRQ_STATUS``    0        ``RECORD``          0       set when a record is written into the log
``IRQ_STATUS``    1        ``OVERFLOW``        0       set when a record is dropped
``IRQ_ENABLE``    0        ``RECORD``          0       enables ``IRQ_STATUS.RECORD``
``IRQ_ENABLE``    1        ``OVERFLOW``        0       enables ``IRQ_STATUS.OVERFLOW``
``LOG_STATUS``    3:0      ``COUNT``           0       records in the log, 0 to 8
``LOG_OVERFLOW``  15:0     ``COUNT``           0       dropped records, saturating at 65,535
``LOG_CTRL``      0        ``POP``             0       1 removes the head record
``LOG_CTRL``      1        ``CLEAR_OVERFLOW``  0       1 clears ``LOG_OVERFLOW``
``LOG_INFO``      1:0      ``CAUSE``           0       ``sst_log_cause_e`` of the record
``LOG_INFO``      2        ``IMPLICIT``        0       fault taken on an implicit G-stage access
``LOG_INFO``      5:4      ``ACCESS``          0       ``sst_access_e`` of the request
``LOG_INFO``      12:8     ``REQUESTER``       0       L1 that requested the walk
``LOG_INFO``      16       ``VIRT``            0       the walk was two-stage
``LOG_INFO``      31       ``VALID``           0       the log is not empty
``LOG_CONTEXT``   15:0     ``ASID``            0       ASID of the walk, 0 when its first stage is Bare
``LOG_CONTEXT``   29:16    ``VMID``            0       VMID of the walk, 0 when ``virt`` is clear
``LOG_VPN_LO``    31:0     ``VPN``             0       page number bits 31 to 0
``LOG_VPN_HI``    5:0      ``VPN``             0       page number bits 37 to 32
``LOG_GPA_LO``    31:0     ``GPA``             0       guest-physical address bits 31 to 0, with
                                                           bits 11:0 zero for a fault on the access
                                                           itself
``LOG_GPA_HI``    23:0     ``GPA``             0       guest-physical address bits 55 to 32
================  =======  ==================  ======  ===========================================

Enables
-------

Every field of ``CTRL``, ``AD_RETRY`` and ``MEM_ATTR`` drives the matching field of
``sst_cfg_t`` directly, and its reset value is that of ``CFG_RESET``. A
change affects traffic in flight as listed below.

========================  ================================================================
Field                     Effect of a change
========================  ================================================================
``L2_EN`` cleared         Every slice entry is invalidated and no lookup hits from the
                          next cycle, so every miss walks. A fill in that cycle is still
                          written and is invalidated in the cycle after. Walks in flight
                          complete and answer their requests.
``L2_EN`` set             The slices start empty and keep fills from the second cycle
                          after the write on.
``*_CACHE_EN`` cleared    A cleared enable empties that walk cache, and it misses and
                          takes no inserts from then on. A walk in progress can use the
                          cache in the step in which the write lands, and either outcome
                          is correct.
``HW_AD_EN``              Takes effect for walks that start after the write. A walk in
                          progress can see either value at its remaining steps. L1
                          lookups accepted after the write use the new value for their
                          hit-channel answer. An L1 completion checks its requests with
                          the value in the cycle it is drained: a request that still
                          needs A or D completes with the fault when the enable is clear
                          and is sent again when it is set, so a change in flight never
                          leaves a request without its response.
``LOG_EN``                Gates records as they reach the register block. Records
                          already in the log stay there.
``AD_RETRY.LIMIT``        Compared at each failure (see A and D updates), so a walk in
                          progress uses the new limit from its next failure. Values 0 and 1 both
                          release the walker after the first failure.
``MEM_ATTR.PMA_CACHE``    Used by every access presented to the memory port after the
                          write. An access already in the AR or AW buffer keeps the value
                          it was presented with.
========================  ================================================================

Shootdown domains
-----------------

Every core has a 4-bit domain number, and a core's shootdowns reach the L1
pairs of exactly the cores whose domain number equals its own, itself
included. After reset every core is in domain 0, so every shootdown reaches
every core. Fields of cores at or above ``N_CORES`` read as zero and ignore
writes. The destination sets on ``regs_ring_dest`` are updated at the clock
edge that completes the APB write. Slices and the walker pool act on every
shootdown regardless of domain.

The ring takes the destination set when it accepts a fence, so a domain
write never changes a fence in flight. A fence accepted in the cycle in which
``s_apb_pready`` is high takes the old set, and a domain write applies to
fences accepted after it. Entries that a moved core cached under its old
domain are not flushed by the change, so software must fence the moved core's
translations after moving it.

Fault log
---------

The fault log is a FIFO of eight records written by the walker pool, at most
one per cycle, while ``CTRL.LOG_EN`` is set. A record is written into the log
two cycles after the pool presents it. The record causes are listed below.

======  ==================  ===========================================================
Code    Cause               Event
======  ==================  ===========================================================
0       ``LOG_PAGE``        a walk ended in a page fault
1       ``LOG_GUEST_PAGE``  a walk ended in a guest-page fault
2       ``LOG_ACCESS``      a walk ended in an access fault
3       ``LOG_AD_RETRY``    an A/D update reached the retry limit and the page is walked
                            again
======  ==================  ===========================================================

``REQUESTER`` is the L1 of the request that the walk was made for. Its core
is ``REQUESTER`` / 2, and an even number is the instruction TLB and an odd
number the data TLB. ``VPN`` is the page number of the request's address,
which is a guest-physical page when the VS stage is Bare. ``GPA`` is the
faulting guest-physical address of a guest-page fault, with bits 11:0 zero
for a fault on the access itself, and carries no meaning for the other
causes.

Software reads the head record in ``LOG_INFO`` to ``LOG_GPA_HI`` in any order
and as often as needed, then writes ``LOG_CTRL.POP`` to remove it. While the
log is empty the record registers read as zero, so ``LOG_INFO.VALID`` is
low, and a pop has no effect. A record that arrives while the log is full is
dropped. It increments ``LOG_OVERFLOW``, which saturates, and sets
``IRQ_STATUS.OVERFLOW``. A record that arrives in the cycle in which a pop
takes effect on a full log is also dropped. The walker pool is never stalled
by the log.

Permission faults that an L1 finds when it checks a request against a
translation are not logged. The walk result is shared by every request merged
on the page, and the L1 checks each of them against it, so the walk never sees
these faults. Non-canonical addresses are answered on the hit channel and are
not logged either.

Interrupt
---------

``fault_irq`` is a level output, high in exactly the cycles in which
``IRQ_STATUS & IRQ_ENABLE`` is nonzero. A status bit is set by its event and
cleared by writing one to it. An event in the same cycle as the clearing
write wins, so no event is lost.

``fault_irq`` leaves a flop, because its receiver samples it with its own
synchronizer. The flop is loaded with the next values of ``IRQ_STATUS`` and
``IRQ_ENABLE``, so it adds no cycle to the level and does not pulse when a
status bit and its enable change at the same edge. For an enabled record
event it rises in the first cycle in which the record is in the log, which is
the first cycle in which ``IRQ_STATUS.RECORD`` is set. It falls in the first
cycle in which the clearing write to ``IRQ_STATUS`` or ``IRQ_ENABLE`` has
taken effect, which is the cycle in which that write's ``s_apb_pready`` is
high. A handler clears ``IRQ_STATUS`` and then pops records until
``LOG_STATUS.COUNT`` is zero.
