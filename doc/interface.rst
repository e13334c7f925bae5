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
``s_apb_pready``, ``s_apb_pslverr`` out. ``fault_irq`` is a level output that
is high while the fault log is not empty.

Port timing budget
------------------

Every port is given a share of the 2.5 ns period for logic outside the block.
The input delay is the time after the clock edge at which an input is stable;
the output delay is the time an output must be stable before the next edge.
Synthesis constrains the block with the values below. The reset input is
asynchronous and has no input delay.

==========================================  ===========  ============
Ports                                       Input delay  Output delay
==========================================  ===========  ============
lookup request, valid, ready                30 %         30 %
hit-channel response                        n/a          30 %
completion                                  n/a          30 %
fence request, ready, acknowledge           30 %         30 %
AXI, every channel                          50 %         50 %
APB                                         50 %         50 %
``fault_irq``                               n/a          50 %
``rst_n``                                   none         n/a
==========================================  ===========  ============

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
``ctx.virt``        1      virtualization mode V
``ctx.s1_mode``     2      ``satp.MODE``, or ``vsatp.MODE`` when ``virt`` is set
``ctx.asid``        16     ``satp.ASID`` or ``vsatp.ASID``
``ctx.s1_root``     44     ``satp.PPN`` or ``vsatp.PPN``
``ctx.g_mode``      2      ``hgatp.MODE``, ignored when ``virt`` is clear
``ctx.vmid``        14     ``hgatp.VMID``, ignored when ``virt`` is clear
``ctx.g_root``      44     ``hgatp.PPN``, ignored when ``virt`` is clear
==================  =====  ====================================================================

At least one stage must be active. A request with ``virt`` clear and
``s1_mode`` Bare, or with ``virt`` set and both modes Bare, must not be
presented, because the core does not translate such accesses. Fields that are
ignored are treated as zero in every compare, so they may hold any value.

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
translations of ``vmid`` when it is set.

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

For ``FENCE_G_GPA`` the core converts ``rs1`` (the GPA shifted right by two)
back to a byte address. A VA type matches a translation when ``addr`` lies in
the first-stage leaf page that produced it, whatever the combined page size.
Non-leaf walk-cache entries are removed only by the types without an address.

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
                           access (page fault), or the VA fails the address check below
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
``fault_gpa`` equal to the VA.

A request that hits an entry and fails only its G-stage permission, or a store
that hits an entry whose D bit is clear in an active stage, is answered
``LOOKUP_MISS``. Its completion then carries the guest-page fault with its
guest-physical address, or the translation after D has been set.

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

The first stage is checked before the guest-physical address is translated,
so a request whose first-stage permission check fails gets a page fault even
when the G-stage translation of that address would fault. A guest-page fault
of that final translation is therefore given only to the requests that the
first stage permits.

Completions leave the L1 at most one per cycle.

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

Translation rules
=================

Faults
------

A walk reports only faults that do not depend on the access. The L1 checks
every request against the translation for the rest. The outcomes are listed
below.

==============================================================  ============================================
Case                                                            Outcome
==============================================================  ============================================
PTE with V clear, W set with R clear, any of bits 63:54 set     page fault, or guest-page fault in the G
(N, PBMT and reserved bits, since Svnapot and Svpbmt are not    stage with ``fault_gpa``
implemented), a non-leaf PTE with D, A or U set, a non-leaf
PTE at level 0, or a superpage leaf with a misaligned PPN
G-stage leaf with U clear                                       guest-page fault
G-stage failure on the implicit read of a VS-stage PTE, or on   guest-page fault, ``fault_gpa`` of the PTE,
the implicit write of its A or D bit                            ``fault_implicit`` set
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
permission.

A and D updates
---------------

Hardware sets A, and D for a store, in both stages, only when the walk's own
access is permitted. The leaf PTE is read again with an exclusive read,
checked again, and written back with an exclusive write. A write answered
OKAY failed its exclusive, so the walker reads the PTE again and retries. A
VS-stage A/D write is an implicit G-stage write: it needs G-stage write
permission, and the G-stage leaf of that page-table page must have A and D
set, which hardware does first when needed.

The implicit reads of a nested walk are loads for the G stage. When hardware
update is enabled, the G-stage leaf of every VS-stage page-table page that a
walk reads gets its A bit set in the same way, even when the walk then ends
in a fault. When it is disabled, a clear G-stage A bit on such a page gives a
guest-page fault flagged implicit.

After the retry limit (8 bits, reset value 16) the walk is not answered with
a fault, because no page-table state explains an access fault on a valid PTE.
The walker is released and the L2 walks the page again 16 cycles later, so a
request completes correctly once the competing writer stops. Each time the
limit is reached the event is logged.

The block writes memory only to set A or D bits. Every write is the PTE read
by the exclusive read with A, or A and D, set.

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
L2 hit after a G-stage     one cycle more than the same case as a plain miss
or D-clear L1 hit
=========================  ================================================================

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

Requests that meet
==================

The outcome of requests that meet on one resource is listed below. Where the
order is free, either order gives a result that the rules above allow.

====================================================  ==========================================================
Case                                                  Outcome
====================================================  ==========================================================
two requests of one port to one 4 KiB page and        the second joins the first miss entry; each gets its own
context                                               verdict
request to a page whose miss entry has a landed       joins it; it completes in that drain or is sent again
response not yet drained
fifth distinct page while four misses are pending     ``LOOKUP_RETRY``
several misses of one L1 waiting for one slice        sent to the slice in allocation order; a miss answered
                                                      retry, or sent again after its drain, keeps its place
requests of several L1s to one page at one slice      one MSHR holds them all, one walk is made, and one
                                                      completion-lane transfer reaches every waiting miss
                                                      entry in the same cycle
miss at a slice with all 16 MSHRs busy and none       answered retry to the L1, which presents it again; the
matching                                              core sees only a longer latency
L2 lookup in the cycle a fill writes its set          the lookup sees the filled entry
two fills of one superpage from different 4 KiB       both may be installed; they hold the same translation
misses
L1 lookup in the cycle a fill is written              the lookup may miss and is sent to the L2 again
walker accesses on one AXI ID                         never more than one outstanding per ID; each walker owns
                                                      one ID for reads and one for its exclusive pair, held
                                                      until the write response
AXI read returns                                      any order across IDs
====================================================  ==========================================================

Memory port
===========

Every access is a single 8-byte beat at an 8-byte aligned address:
``AxLEN`` 0, ``AxSIZE`` 3, ``AxBURST`` INCR, ``AxCACHE`` 0011, ``AxPROT``
001, ``AxQOS`` 0, ``WSTRB`` all ones and ``WLAST`` set. Walker *w* uses ID *w*
for ordinary reads and ID 8 + *w* for its exclusive read and write. An
exclusive read has ``ARLOCK`` set and must be answered EXOKAY. An exclusive
write has ``AWLOCK`` set and succeeds when answered EXOKAY. ``RREADY`` and
``BREADY`` are high outside reset. At most 16 reads are outstanding.

Shootdown fence protocol
========================

A fence is accepted when ``fence_core_req_valid`` and ``fence_core_req_ready``
are both high. Each core has one fence in flight, and its port accepts the
next fence only after the previous one has been acknowledged and retired. The
acknowledgment is a one-cycle pulse on ``fence_core_ack``. After it, no
response on any port of a core in the issuer's domain reflects a PTE that the
fence covered, and no covered entry remains in any L1, slice or walk cache.
A fence is complete only after every overlapping walk has acknowledged it, so
a walk that may be covered makes no A or D write after the acknowledgment.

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
message is home, and then broadcasts a retire for the issuer to every node. The
issuer's fence port takes a new fence only after the retire.

Translation results are checked against invalidations when they come back, never
when requests are sent. Every node keeps a descriptor of each invalidation that has
reached it, and every request records the node's invalidation epoch when it is sent.
A result is dropped if any covering invalidation was active at the node at any time
between the send and the result check. A dropped request is re-sent after its own
response has arrived and the covering invalidations have retired.

Messages and node actions
-------------------------

The node action for each message type is given below. A slice finishes a VM-scoped
type in one cycle by its VM tags, an address type with one duplicate-tag read and a
by-ASID type with the shared sweep.

==================  ==========================  ==========================  =========================
Type                L1-pair node                Slice node                  Walker-pool node
==================  ==========================  ==========================  =========================
VA and ASID         flash by VA and ASID        one duplicate-tag read      mark walks of the ASID
ASID                flash by ASID               sweep                       mark walks, clear VS cache of the ASID
VA, all ASIDs       flash by VA                 one duplicate-tag read      mark walks of the context
All VS-stage        flash by context            VM-tag flash                mark walks, clear VS cache of the context
GPA and VMID        flash by VMID               VM-tag flash                mark walks, clear guest page-table cache by GPA
VMID                flash by VMID               VM-tag flash                mark walks, clear G-stage caches of the VMID
All G-stage         flash virtualized entries   VM-tag flash                mark walks, clear G-stage caches
==================  ==========================  ==========================  =========================

An L1-pair node acts only when its core is in the destination set. Slices and the
walker pool act on every message. The walker pool marks every walk in progress that
the message may cover, because the leaf size of a walk is not known until its leaf
is read.

Slot admission and the acknowledgment bound
-------------------------------------------

The ring holds four messages. The controller grants slots in order of request
arrival. Requests that arrive in the same cycle are granted round robin among
themselves. With this rule a request waits only for requests that arrived before
it, and each issuer has one shootdown in flight, so at most 15 requests are ahead of
any request and it is admitted in the fourth wave at the latest. Plain round robin
over issuers lets an issuer that has finished and fenced again overtake a waiting
request, which then takes a fifth wave (about 73 cycles).

The worst case for an address fence with all sixteen cores fencing in the same cycle
is built up in the table below. A wave holds its slots for the injection, the lap of
11 cycles and the removal. The address lookup at the last slice includes one cycle
of waiting behind a sweep read.

=====================================================  ========
Step                                                   Cycles
=====================================================  ========
Fence request to the L1-pair node and slot request     1
Slot grant                                             1
Three earlier waves, 13 cycles each                    39
Injection into the next empty stage                    1
Lap                                                    11
Address lookup at the last slice                       3
Done collection and acknowledgment                     2
**Total**                                              **58**
=====================================================  ========

The total is within the 64-cycle bound. It is computed from the step costs above and
must be measured on the ring RTL with eight walks in flight and all cores missing.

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

A descriptor is held from its arrival at the node until it has retired and every
request sent before the retirement has returned. A result is dropped when a covering
descriptor was active at the node at the send, arrived after the send, or arrives in
the cycle of the check. An invalidation that arrives in the cycle a request is sent
counts for that request. A node that runs out of descriptor storage treats every
request older than the descriptor it drops as covered.

Coverage test
~~~~~~~~~~~~~

The coverage test uses the first-stage leaf size carried in the result and in every
L1 entry, together with the ASID, VMID and global bit of the result. The combined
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

Walker pool
-----------

When a message reaches the walker-pool node, every walk that it may cover is marked
before the node reports done. A marked walk starts no further A/D write and returns
its result as dropped. An exclusive A/D write that was already issued when the walk
was marked is left to the exclusive monitor, which fails it if the PTE was written
after the exclusive read. No A/D write is therefore issued after the acknowledgment
by a walk that a covering invalidation marked, and a freed page-table page is never
written.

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
==  ===============================================================================

Decisions
---------

The decisions taken while the models were written are listed below.

==  ===============================================================================
No  Decision
==  ===============================================================================
1   The acknowledgment waits for every done flag and for the message to return home.
    This costs at most one cycle and keeps a message of a retired issuer off the ring.
2   The request epoch counts descriptors active at the send, not only those that
    arrive later, and descriptors are kept past retirement as in section 4.1.
3   An invalidation arriving in the cycle of a send, a result check, a slice fill or
    an L1 drain counts for that request or result.
4   The walker pool marks every walk in progress of the covered ASID or VMID, not
    only those whose leaf is known to be covered.
5   Rule 2 of section 6 and the wait for the retire before a re-send are kept to
    avoid repeated drops. The message model passes without either of them, so
    safety does not depend on them.
6   Rule 4 of section 6 is kept although the pipeline model passes without it,
    because rule 3 already drops every covered fill in that cycle.
7   The compare stage uses both valid bits (rule 1 of section 6). The registered bit
    is required. The current bit only avoids a hit on an entry cleared one cycle
    after its read, and the pipeline model passes without it.
==  ===============================================================================

Model checks
------------

Models
~~~~~~

The protocol is checked by two Murphi models with rumur, run by ``make model``. A run
fails on an error, on a deadlock or when it does not finish in five minutes. The
checks and the results of the current models are given below, on eight threads.

==================  ===============================================  ==========  ========
Model               Checks                                           States      Time
==================  ===============================================  ==========  ========
sst_ring_messages   no installed entry, core response or A/D write   5,495,242   73 s
                    reflects a PTE covered by an acknowledged
                    fence, one response per request, no
                    unexpected message, no deadlock
sst_slice_pipeline  no slice or L1 entry reflects a PTE covered by   589,389     28 s
                    an acknowledged fence, one response per
                    request, no deadlock
==================  ===============================================  ==========  ========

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
- a 4 KiB first-stage leaf (the constant ``S1_SUPER`` selects it, but the default
  run uses the superpage because it covers more results).

Pipeline model
~~~~~~~~~~~~~~

The pipeline model is one slice clocked cycle by cycle, with two sets of one way,
three pages of which two share a set, duplicate tags, valid flops, the three-stage
lookup, one MSHR, the address lookup and the by-ASID sweep at one read every second
cycle. Two requesters each have one miss, a landing register and a one-entry L1.
Each cycle takes a lookup, the last PTE of the walk, the arrival of the fence at the
slice and at the L1 nodes, and an OS write with its fence, in any combination.

The pipeline model leaves out:

- more than one fence at a time, so a sweep is never joined in progress and an
  address lookup never waits behind a sweep read,
- the superpage array, replacement, the VM table and the VM-scoped flash,
- the walker, which is a walk that returns after any number of cycles,
- drain delay in the L1, whose landing register drains in the next cycle.

Counterexamples and directed tests
----------------------------------

Each counterexample that the models produced is a directed test of the ring RTL.
The rule removed to produce it is listed with the test below.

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
slice_fill_in_read_cycle              A fill writes the set in its read cycle, and the
                                      compare uses the new valid bit with old data.
====================================  ===================================================

Each model was also run with a planted protocol bug to show that its checker fails:
the message model without walk marking and the pipeline model without the same-cycle
walk-result check. Both reported an error.

Register block
==============

The register block holds the enables of the L2 lookups, each walk cache,
hardware A/D update and fault logging, the A/D retry limit, the per-core
domain masks, and the fault log. Its map is given with the register block.
An access to an unmapped address completes with ``PSLVERR``.
