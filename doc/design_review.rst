===========================
Seedsnipe-TLB design review
===========================

The architecture plan was reviewed against the requirements before design
work. Each finding below is a concrete failing case. Rows R1 to R10 and S1 to
S6 concern the base plan, and rows C1 to C4 the L1 slow-miss path, the RAM
wrapper contract and the A/D writes of the memory port. Rows N1 to N4 concern
Svnapot, Svpbmt and the descriptor table shared by the two L1s of a core,
and were found by a review of that change alone. Rows E1 to E3 concern
fences that cannot cover a request, and the key that a request is tested with
before its result is known. Rows T1 to T3 were found by unit synthesis and
layout, not by review, and concern the timing of the units before placement
and laid out alone. Every finding was
confirmed, and the fix column describes the design as built. The last column
names the make target or check that covers it (``top-*`` stands for every
build the test runs on).

===  ========================================================  =====================  =========================================================  ==============================
ID   Failing case                                              Severity               Fix or reason for none                                     Covering test or run
===  ========================================================  =====================  =========================================================  ==============================
R1   A store and a load merged in one miss entry or MSHR       data corruption        Walks report only access-independent faults and return     ``unit-l1``,
     share the first walk's verdict, so a load traps on a                             the leaf with A/D as read. Every waiter is checked on its  ``top-*-merged_permissions``
     copy-on-write page, or a merged store completes with D                           own, and a waiter needing an update that was not made is
     clear.                                                                           sent again.
R2   A stale response drains into an L1 in the cycle the       data corruption        An invalidation applies to the fill written in its own     ``unit-l1`` (same-cycle fill
     covering invalidation arrives and survives the fence.                            cycle and wins.                                            and flash),
                                                                                                                                                 ``top-*-l1_drain_in_arrival_cycle``,
                                                                                                                                                 ``top-*-slice_walk_result_in_arrival_cycle``
R3   A squashed miss is sent again while its first request     hang or duplicate      Results are checked, not requests. A request is sent       ``sst_l2_slice_checker``,
     still sits in an MSHR, giving a hang or two answers.                             again only after its own response and the retire. An MSHR  ``top-*-ring_resend_same_page``
                                                                                      never adds a waiter twice (asserted).
R4   An exclusive read's AXI ID is reused by another walker    wrong fault, livelock  Each walker owns two IDs that no other walker uses, and    ``unit-axi``,
     before the exclusive write, so both fail their                                   makes every access of one walk, the exclusive pair         ``top-*-eight_walkers_ad``
     exclusives.                                                                      included, on one of them (C4).
R5   A read outstanding at reset returns into a new walk       data corruption        The block's reset also resets the interconnect and the     ``top-*-reset_traffic``,
     after reset.                                                                     requesters; outstanding work is void.                      ``top-*-reset_first_cycle``
R6   Slots held until acknowledgment make sixteen fences       missed target          Slots are held for one lap, completion is tracked per      ``top-default-ring_bound_all_cores``,
     take about 136 cycles, and another partition can hold                            issuer, two nodes per ring stage, two sets per             ``top-default-ring_admission_order``
     all slots.                                                                       duplicate-tag row.
R7   A GPA fence made as a 128-set sweep takes about 290       missed target          A VM tag per entry in flops lets every VM-scoped type      ``top-default-ring_gpa_fence``
     cycles.                                                                          clear in one cycle.
R8   One L1 sending four misses to one slice while the other   missed target          None with one lookup per slice per cycle. The bound of 40  ``top-default-measure_l2_hit``
     L1s keep it busy waits about 130 cycles.                                         holds when no other request of the same L1 waits for the   (histogram)
                                                                                      slice, and the general bound is stated.
R9   A context-only overlap test holds uncovered misses        missed target          Coverage is tested on the returned translation at result   ``top-default-ring_l2_hit_during_fences``
     during fences for about 62 cycles.                                               time.
R10  A single-cycle L1 lookup is about 22 gate levels deep.    missed clock           The request cycle registers the hit vector and queue       ``synth-l1``
                                                                                      match; the response cycle selects, checks and allocates.
S1   A walk squashed after the acknowledgment still writes an  data corruption        An invalidation marks every walk it may cover before the   ``make model`` (message
     A/D bit into a page-table page that was reused for data.                         pool reports done; a marked walk starts no A/D write.      model),
                                                                                                                                                 ``top-*-ring_ad_write_after_ack``,
                                                                                                                                                 ``top-*-ring_freed_table_page``
S2   Two harts use one ASID with different roots, or a guest   data corruption        L1 entries carry both stages' modes; L2 entries carry a    ``unit-l2``,
     switches Bare to Sv39 without a fence, and hit each                              context tag over modes, roots and VMID.                    ``top-*-asid_roots``,
     other's entries.                                                                                                                            ``top-default-bare_to_sv39``
S3   A VA fence of a guest 2 MiB leaf backed by 4 KiB host     data corruption        L1 entries and results carry the first-stage leaf size,    ``unit-l1`` (flash by
     pages misses the 4 KiB L1 entry.                                                 and VA matching uses it.                                   first-stage size)
S4   A walk that used a stale walk-cache entry returns after   data corruption        A result is dropped if a covering invalidation was active  ``make model`` (message
     the invalidation has retired and is installed.                                   at any time since the request was sent.                    model),
                                                                                                                                                 ``top-*-ring_walk_result_after_retire``,
                                                                                                                                                 ``top-*-ring_walk_cache_insert_race``
S5   An A/D exclusive that keeps failing ends in an access     wrong fault            At the retry limit the walk is released and the L2 walks   ``unit-walker``, ``unit-l2``,
     fault on a valid PTE.                                                            again later; no fault is reported.                         ``top-*-ad_competitor``
S6   Round-robin slot admission lets an address fence take     missed target          Slots are granted in order of request arrival, round       ``top-default-ring_admission_order``
     about 73 cycles.                                                                 robin within one cycle.
C1   Page P sits in two L1 entries, one with D clear and       lost or duplicate      The slow-miss bits are computed per entry beside the       ``unit-l1``
     one with D set, or a drain rewrites the hit entry         response               tag compare and selected by the same hit vector as the     (``l1_store_dirty_drain_in_request``,
     between the request and the response cycle. The                                  entry data. A drain in the request cycle drops the hit,    ``l1_store_stream_one_copy``,
     registered slow-miss vector says miss while the                                  unless it keeps the entry's page, sizes and permissions.   ``l1_store_stream_hits_after_fill``,
     selected entry says hit, so a store gets two                                     A slow miss records the entry it hit, and its fill         ``l1_slow_join_in_drain``),
     responses or none, or a store stream adds copies of P.                           rewrites that entry while it still holds the page.         checker ``a_slow_summary`` and
                                                                                                                                                 ``a_one_copy_after_replace``,
                                                                                                                                                 ``top-*-l1_store_d_clear_then_set``,
                                                                                                                                                 ``top-*-l1_store_stream_one_copy``
C2   With hardware A/D updates disabled, a store hits an       hang                   With updates disabled a VS-stage D clear is a page         ``unit-l1``
     entry with D clear and is sent down the miss path. The                           fault on the hit channel, and a G-stage D clear takes      (``l1_store_dirty_ad_disabled``,
     walk returns D clear and the L1 sends the store again                            the miss path and completes with the guest-page fault      ``l1_ad_enable_switch_under_stores``),
     forever.                                                                         and its GPA. The slow-miss bits use the enable of the      ``top-*-regs_hw_ad_disable``,
                                                                                      lookup cycle, and a drain uses the enable of its own       ``top-*-regs_hw_ad_switch``,
                                                                                      cycle.                                                     ``top-*-l1_store_d_clear_hw_ad_off``
C3   The ASID sweep reads a duplicate-tag row in the cycle a   data corruption,       The wrapper's contract, that a read of the row written in  ``sim-ram-macros``,
     fill writes another entry of that row in a row-wide       depending on the       its cycle returns the old contents of the whole row, is    ``sst_ram_1r1w_checker``,
     macro. If the macro returns undefined data for the whole  macro                  stated, held by the flop and macro models and asserted by  ``unit-l2``
     row, the sweep misses a covered entry and the fence is                           a bound checker. With a macro that cannot promise it, the  (``sweep_fill_same_row``,
     acknowledged with it still valid.                                                fill would yield to the read for one cycle and check its   ``va_fence_fill_same_row``,
                                                                                      epoch again. Valid bits and context tags are sampled with  ``lookup_fill_same_row``),
                                                                                      the read.                                                  ``top-*-slice_row_collision``
C4   A walk has put its exclusive write of a VS-stage D bit    data corruption,       A marked walk issues no write, the port withdraws a write  ``unit-walker`` (held write,
     on the bus. The hypervisor write-protects the guest       isolation              not yet presented, and a presented write holds the pool's  withdrawn write, write due in
     page-table page in the G stage for dirty logging and                             done for the covering message until its response. The      the arrival cycle, mark between
     fences. The pool marks the walk and reports done, the                            specification states the write-response latency for which  exclusive read and write, drains),
     fence is acknowledged, and the write then lands with                             the shootdown bounds hold (8 and 244 cycles). A marked     ``unit-axi`` (mark in the grant cycle),
     EXOKAY, because nothing stored to the PTE itself.                                walk waiting on a read returns at once, and the read       ``top-*-ring_ad_write_slow_response``,
                                                                                      drains on the walker's other ID.                           ``top-*-axi_sixteen_outstanding``
N1   The L2 holds the piece of page 5 of a 64 KiB NAPOT        stale translation      An L2 hit on a NAPOT piece returns its own 4 KiB page      ``unit-l2``,
     region. The OS rewrites the sixteen PTEs and fences page  after acknowledgment   only, and a 64 KiB L1 entry is filled only from a walk     ``top-*-napot_piece_after_fence``
     0, and a later miss on page 5 hits the piece. A 64 KiB                           completion. An address fence also clears the NAPOT pieces
     answer built from it lets the next load from page 0 hit                          of its 64 KiB page in the 4 KiB bank.
     an L1 entry that reaches the freed frame.
N2   Two cores with different G-stage PBMTE merge on a page    wrong result           The G-stage PBMTE is in the MSHR key and the walk          ``unit-l2``, ``unit-l1``,
     whose VS-stage table page has G-stage PBMT NC, and the                           request. Results, L1 and L2 entries and VS-stage           ``unit-walker``,
     second core gets the first one's answer, on this and                             walk-cache entries carry a flag for a typed table page,    ``top-*-pbmt_table_flag_merge``
     every later hit.                                                                 which a request with the enable clear treats as a miss.
N3   A fence inside a VS-stage 2 MiB page but outside the      stale translation      Stage-1 coverage uses the first-stage leaf range with its  ``unit-l1``, ``unit-l2``,
     request's 64 KiB (G-stage NAPOT leaf) keeps a landing     after acknowledgment   NAPOT form everywhere, never the combined size.            ``top-*-napot_fence_outside_request``
     response or MSHR walk result if coverage is tested at
     the combined size.
N4   An A/D write already on the bus to an NC- or IO-typed     missed target          None. A write on the bus cannot be recalled, so the        ``top-*-pbmt_ad_write_bound``
     table page holds a fence's acknowledgment for its write                          exception of C4 applies to every memory type, with the
     response, which a device may give late.                                          response latencies stated in the specification.
E1   A core fences back to back, every 16 cycles, with         hang                   A watched descriptor that is overwritten drops the         ``unit-epoch``,
     fences that cover no walk of another domain's core.                              request only when it covers a key of the request (its      ``top-*-ring_uncovered_fence_stream``
     Every overwrite of a watched retired descriptor drops                            context, page and widest first-stage leaf), tested in the
     that core's 350-cycle walks, which never complete                                cycle after the overwrite.
     while the stream lasts.
E2   A core fences one address of its own ASID back to back,   hang                   The walker pool marks a walk only when the message         ``unit-walker``,
     far from another core's walk of that ASID. The pool                              covers the walk's request key, so an address type marks    ``top-*-ring_uncovered_fence_stream``
     marks every walk of the ASID, so that walk returns                               only walks whose widest leaf holds the address.
     dropped at every fence and never completes.
E3   A walk fault lands in an L1 as a fence of another page    wrong fault            A fault is tested with the request key at the L1 drain,    ``unit-l1``
     in the same gigapage arrives. The L1 tests the fault                             as at the slice MSHR.
     as a 4 KiB non-global page and completes it after the
     acknowledgment of a fence that changed its root PTE.
T1   The fence table of an L1 pair is laid out alone. Its      missed target          The ring's message to a node takes 19 % and the decode     ``pnr-fence``, ``pnr-ring``,
     arrival and overwrite outputs are decoded from its        (layout)               21 %, and the L1 keeps its 60 %. At 19 % the ring's path   ``synth-ring``
     message input, and that path needs about 112 ps of hold                          keeps 254.7 ps of setup slack before placement, above the
     delay at BC for the 1.5 % input minimum and the skew                             250 ps margin.
     allowance at both ports, about 2.5 times as long at WC,
     where a 10 % share leaves 100 ps.
T2   The crossbar's next round-robin mask was one 32-bit       missed target (setup)  The next mask is built per group and per member from the   ``synth-xbar``,
     grant minus one. Its final borrow is the inverted OR of                          grants that the arbiter already has, so the valid keeps    ``unit-xbar``
     the requests, and ABC built the slice request valid from                         its own OR tree. The grant sequence is unchanged.
     that borrow chain, 229.5 ps of slack on a 250 ps margin.
T3   The AXI and APB receivers ask 2 % of the period as hold   missed target (hold)   Unit synthesis buffers every AXI and APB output after      ``synth-regs``,
     margin. A flop driving its port through at most an                               mapping, as the layout flow's port buffers and hold        ``synth-axi``
     inverter has 47 to 49 ps of clock-to-output at the fast                          repair do later.
     corner before placement, under the 50 ps asked.
===  ========================================================  =====================  =========================================================  ==============================
