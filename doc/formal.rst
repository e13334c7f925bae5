=============================
Seedsnipe-TLB formal proofs
=============================

.. sectnum::

Proofs
======

Two properties that simulation misses most easily are proved with SymbiYosys
on small harnesses: MSHR merging loses and duplicates no waiter, and the
shootdown ring acknowledges every accepted fence within its bound. The ring
bound is proved for address fences and by-ASID fences, at two and at four
issuers, and the timing of the acknowledgment is proved at four issuers for
any done latency of the nodes. Each harness instantiates the unmodified RTL
module, drives every input freely and constrains the inputs only by the
environment's obligations, which are written as assumptions. Yosys reads
the sources with ``read_slang``. The proof properties are immediate
assertions in the harness. The properties of the MSHR proof and of the ring
proofs are also written as concurrent SVA in the unit's bound checker, so
they run in every Verilator test that holds the unit, and the ring's are
stated there for every build size.

The two ring harnesses share ``sst_shootdown_ring_formal_env``. It contains
the ring instance, the one-done-per-visit model of the slices and the walker
pool, the tracking of the watched issuer, the reset and issuer assumptions,
and the two properties of every ring proof (``a_ack_on_time`` and
``a_ack_pending``). Each harness adds its own done latencies, bound and
invariants. The slice latency defaults of both harnesses are taken from the
slice done latencies of ``sst_pkg``, as in the ring checker. The package
has no walker-pool latency, so the pool figure of 3 cycles is a literal in
each harness.

``make formal`` runs the five proofs. Each proof is one check,
``formal-<name>``, that leaves ``build/pass/formal-<name>`` only when
SymbiYosys ends with PASS. A failure, an undecided proof, a missing tool or
solver, or the 300-second wall-clock time-out (``FORMAL_TIMEOUT``) fails the
check. The results are given below.

==========================  ==============================  ==================  ===========  ============  ========
Check                       Harness and size                Engine              Result       Depth         CPU time
==========================  ==============================  ==================  ===========  ============  ========
``formal-mshr_merge``       ``sst_l2_mshr``, 16 MSHRs,      ``smtbmc``          PASS         unbounded,    23 s
                            128 waiters (full size)         bitwuzla                         1-induction
``formal-ring_ack``         ``sst_shootdown_ring``, 2       ``abc pdr``         PASS         unbounded     19 s
                            issuers, 2 slices, pool node
``formal-ring_asid``        ring bound harness, 2           ``abc pdr``         PASS         unbounded     2 s
                            issuers, 2 slices
``formal-ring_four``        ring bound harness, 4           ``smtbmc`` yices    PASS         unbounded,    8 s
                            issuers, 4 slices                                                10-induction
``formal-ring_any_done``    ring bound harness, 4           ``smtbmc`` yices    PASS         unbounded,    9 s
                            issuers, 4 slices, any done                                      10-induction
                            latency
==========================  ==============================  ==================  ===========  ============  ========

The CPU time is the user and system time of each check under GNU time, with
the five checks run one after the other on a machine shared with a layout
run. Together they took 61 s of CPU time and 54 s of wall time. The times
vary with the machine's load by about a factor of two, and on a heavily
loaded machine the first two checks took 38 s and 23 s.

MSHR merging
============

Properties
----------

The harness instantiates ``sst_l2_mshr`` at its full size of 16 MSHRs and
128 waiters (32 L1s with 4 miss entries each). One waiter is followed
symbolically. Its number, ``watched``, is a free input held constant after
the first cycle, so the proof covers every waiter. A shadow counter holds
the number of acceptances of that waiter (a join or allocation that names
it) minus the number of completion-lane transfers whose destination vector
includes it. The properties are listed below.

========================  ============================================================
Assertion                 Property
========================  ============================================================
``a_answer_held``         The waiter is answered only while it is outstanding.
``a_held_once``           An outstanding waiter is held by exactly one MSHR, or is in
                          the completion-lane transfer of the current cycle. It is
                          never held by two MSHRs, never held and answered at once,
                          and never held after its answer.
``a_enable_kept``         An outstanding waiter is held only by an MSHR of the
                          G-stage PBMTE of its own request.
========================  ============================================================

Together these state that every accepted waiter is answered at most once,
that it is never lost before its answer, that it is never added to a second
MSHR and that no MSHR answers a waiter it did not hold. A waiter joined
again to the MSHR that holds it would be lost in the bit vector, and this is
excluded by the re-send assumption below. The invariants below are also
asserted, because the induction needs them.

==========================  ==========================================================
Assertion                   Invariant
==========================  ==========================================================
``a_outstanding_one``       The watched waiter has at most one acceptance outstanding.
``a_keys_unique``           No two busy MSHRs hold the same page, ASID, context tag and
                            G-stage PBMTE.
``a_free_empty``            A free MSHR holds no waiter.
``a_result_walking``        A walk result in the result stage belongs to a walking MSHR.
``a_request_walking``       The walk request register names a walking MSHR with no walk
                            out.
``a_result_not_out``        A walk result in the result stage has no walk out.
``a_result_not_requested``  The walk request register and the result stage never name
                            the same MSHR.
``a_out_walking``           An MSHR with a walk out is walking.
==========================  ==========================================================

Assumptions
-----------

The assumptions state what the slice pipeline, the L1s and the walker pool
guarantee to the MSHRs. They are listed below.

==============================================  ==================================================
Assumption                                      Origin
==============================================  ==================================================
Reset is asserted in the first cycle.           Reset section of the interface specification.
                                                Reset may be asserted again later, and the
                                                shadow counters restart with it.
A join is presented only with a lookup match,   The compare stage of the slice (join, allocate
an allocation only with no match and a free     or retry), Requests that meet of the interface
MSHR, and never both.                           specification.
The watched waiter is not presented while it    Re-send rule of the interface specification: a
is outstanding.                                 request never has two responses in flight.
A walk result names an MSHR whose walk the      The walker pool returns one result per accepted
pool accepted in an earlier cycle and has not   walk.
answered.
``check_drop`` is high only with                The epoch logic drops only a result under check.
``check_valid``.
The lookup page number is below 8, the ASID     Reduction, see below.
below 2 and the context tag below 2.
==============================================  ==================================================

Everything else is free in every cycle: the walk ready, the result
contents (``rewalk``, ``dropped``, faults), the drop decision, the re-send
hold, the attributes and context, and the waiters other than the watched one.

The page, ASID, context tag and G-stage PBMTE reach the properties only
through equality compares between the lookup and the MSHRs, so 64 distinct
keys cover every
case that 16 MSHRs and one lookup can produce. The restriction applies to the
lookup inputs only, and every field still takes part in the compare.

Result
------

The proof passes by 1-induction with ``smtbmc`` and bitwuzla. With yices or
boolector the induction step of this harness does not finish within two
minutes, and ``abc pdr`` does not converge within five, so the check uses
bitwuzla.

Acknowledgment bound
====================

Harness and bound
-----------------

The harness instantiates ``sst_shootdown_ring`` with ``N_CORES`` = 2 and
``N_SLICES`` = 2, so the ring has two issuers, two slice nodes and the
walker-pool node. This build elaborates, although it is below the range of
4 to 16 cores that the block supports. The lap is ceil((2 + 2 + 1) / 2) = 3
stages. Both issuers share home stage 0, and their messages leave the ring
from stage 2, so no message ever passes into the home stage and the four
slots are never all taken.

Slices and the pool must report done within 3 cycles of the visit, the done
latency used for an address fence in the worst-case table of the interface
specification. The harness takes the slice and pool latencies as parameters
(``SLICE_DONE_LATENCY``, ``POOL_DONE_LATENCY``) and computes the bound from
them. The slice default is ``SLICE_LOOKUP_DONE_LATENCY``, and every message
type is held to it. The steps of the bound at this size are listed below.

=================================================  ========
Step                                               Cycles
=================================================  ========
Acceptance to the slot grant                       1
Grant to the home stage, one cycle behind the      2
sibling issuer
Home stage to the walker-pool node (stage 2)       2
Walker-pool done after the visit                   3
Acknowledgment register                            1
**Total**                                          **9**
=================================================  ========

The slices are visited one cycle before the pool, so a slice done at its
latest comes earlier than the pool's. The bound is 9 cycles from acceptance,
within the specification's 64.

Properties and assumptions
--------------------------

One issuer is followed symbolically by the free input ``watched``, held
constant. A counter holds the cycles since its fence was accepted. The
properties are listed below.

=================  ======================================================================
Assertion          Property
=================  ======================================================================
``a_ack_bound``    A fence of the watched issuer is acknowledged at most 9 cycles after
                   its acceptance.
``a_ack_on_time``  The acknowledgment comes in the cycle after the later of the last done
                   pulse and the lap end, never earlier and never later.
``a_ack_pending``  No acknowledgment is given without a fence outstanding.
=================  ======================================================================

The assumptions are listed below.

===============================================  ===================================================
Assumption                                       Origin
===============================================  ===================================================
Reset is asserted in the first cycle.            Reset section of the interface specification.
Every slice and the walker pool send one done    Fence protocol: one pulse per message, in any
pulse per visit, after the visit cycle and at    cycle after the visit. The latency is that of
most 3 cycles after it.                          the specification's worst-case table.
No done pulse for an issuer above ``N_CORES``.   Issuers above ``N_CORES`` have no message.
===============================================  ===================================================

Fence requests, their operands and the destination sets are free in every
cycle.

Result
------

The proof passes with ``abc pdr``. ``smtbmc`` with yices does not close the
induction at depth 20, because the age counters of the done model are not
bounded by the properties alone.

This harness does not suit the by-ASID bound. With its slice latency raised
to 130 cycles, ``abc pdr`` had not finished after 158 s of CPU time, because
the done model counts the latency of every node and issuer. The by-ASID
bound is proved with the harness of the next section.

Acknowledgment bound by fence type
==================================

Harness and sizes
-----------------

The harness ``sst_shootdown_ring_bound_formal`` instantiates the unmodified
``sst_shootdown_ring`` and is run at the sizes below. Four cores and four
slices is a supported build.

=========================  =======  ======  ======  =====================  ========================
Check                      Issuers  Slices  Stages  Done latencies         Engine
=========================  =======  ======  ======  =====================  ========================
``formal-ring_asid``       2        2       3       by type, see below     ``abc pdr``
``formal-ring_four``       4        4       5       by type, see below     ``smtbmc`` yices,
                                                                           10-induction
``formal-ring_any_done``   4        4       5       any                    ``smtbmc`` yices,
                                                                           10-induction
=========================  =======  ======  ======  =====================  ========================

One issuer is followed symbolically by the free input ``watched``, as in the
first ring proof, and its fence type is free. Only the watched issuer's done
pulses are held to a latency. The done pulses of every other issuer may come
in any cycle after their visit, which covers every latency those nodes can
have. The latencies of the watched issuer's nodes are taken from the slice
done latencies of the interface specification and from its worst-case table.
They are listed below.

==========  ================  ============  ==============================================
Node        Message type      Done latency  Default of the harness parameter
==========  ================  ============  ==============================================
Slice       by ASID           130           ``SLICE_SWEEP_DONE_LATENCY``
Slice       every other type  4             larger of ``SLICE_LOOKUP_DONE_LATENCY`` + 1
                                            and ``SLICE_FLASH_DONE_LATENCY``
Pool        every type        3             literal, no package constant
==========  ================  ============  ==============================================

A slice reports an address type 3 or 4 cycles after the visit and a
VM-scoped type after 2, so the harness takes the worst of these rows. The
sweep of a by-ASID message takes 129 or 130 cycles plus one cycle for each
address lookup that takes a sweep slot. The fixed 130 leaves those lookups
out, and ``formal-ring_any_done`` covers them (see Result).

Bounds
------

The bound of each size is computed in the harness from the latencies above
and from ``HOME_WAIT``, the longest time from the slot grant to the first
cycle in the home stage. With no more issuers than the four ring slots, a
slot is always free, so the grant comes in the cycle after acceptance. At
two issuers the home stage is never entered from upstream, and a message
waits only behind its sibling (``HOME_WAIT`` = 2). At four issuers the
sibling can go first and the messages of the other pair of issuers can then
pass into the home stage in the next two cycles (``HOME_WAIT`` = 4). The
by-ASID bound at four issuers is built up in the table below. It is the
fence of issuer 0 or 1, whose last slices are three stages after home.

=================================================  ========
Step                                               Cycles
=================================================  ========
Acceptance to the slot grant                       1
Grant to the home stage                            4
Home stage to slices 2 and 3 (stage 3)             3
Slice sweep done after the visit                   130
Acknowledgment register                            1
**Total**                                          **139**
=================================================  ========

The bounds of both sizes are given below. The visit bound of a node is
1 + ``HOME_WAIT`` plus the node's stage offset from the issuer's home, and
the lap ends ``HOME_WAIT`` + the number of stages after acceptance.

===================  ==============  ========  ========  =================================
Check                Address types   By ASID   Lap end   Visits (home 0)
===================  ==============  ========  ========  =================================
``ring_asid``        9               135       5         slices 4, pool 5
``ring_four``        13              139       9         slices 7 and 8, pool 9
===================  ==============  ========  ========  =================================

Both are within the specification's 64 and 300 cycles.

Properties
----------

The properties are listed below. ``formal-ring_any_done`` proves all but
``a_ack_bound``.

=================  ======================================================================
Assertion          Property
=================  ======================================================================
``a_ack_bound``    A fence of the watched issuer is acknowledged within the by-ASID
                   bound if it is a by-ASID fence, and within the address bound
                   otherwise.
``a_visit_bound``  The message is presented to each slice and to the walker pool by its
                   visit bound.
``a_lap_bound``    The message leaves the ring by the lap end.
``a_ack_on_time``  The acknowledgment comes in the cycle after the later of the last done
                   pulse and the lap end, never earlier and never later.
``a_ack_pending``  No acknowledgment is given without a fence outstanding.
=================  ======================================================================

The invariants below are also asserted and proved. They describe how the
ring tracks each issuer and let the induction step start only from states
that the ring can reach.

=========================  ==============================================================
Assertion                  Invariant
=========================  ==============================================================
``a_inv_slots``            The slot count equals the messages in the ring plus the granted
                           issuers that have not entered their home stage.
``a_inv_phase``            A busy issuer is in exactly one of waiting, granted, in flight
                           and acknowledged, and an idle issuer in none.
``a_inv_carried``          An issuer has one message in the ring while it is in flight and
                           not yet home, and none otherwise.
``a_inv_owed``             A node owes or has reported a done for an issuer exactly when the
                           issuer is in flight and its message has passed that node.
``a_inv_order``            Of two busy issuers, exactly one is recorded as older.
``a_inv_home``,            The remaining ring flops agree with the issuer's phase, and the
``a_inv_ready``,           harness's own flops agree with the ring.
``a_inv_message``,
``a_inv_issuer``, and
the others
=========================  ==============================================================

Assumptions
-----------

The assumptions are listed below.

===============================================  ===================================================
Assumption                                       Origin
===============================================  ===================================================
Reset is asserted in the first cycle.            Reset section of the interface specification.
Every slice and the walker pool send one done    Fence protocol: one pulse per message, in any
pulse per visit, after the visit cycle.          cycle after the visit.
The watched issuer's done comes within the       Slice done latencies and the worst-case table of
latency of its node and type.                    the interface specification. Not assumed in
                                                 ``formal-ring_any_done``.
No done pulse for an issuer above ``N_CORES``.   Issuers above ``N_CORES`` have no message.
===============================================  ===================================================

Fence requests, their types and operands, and the destination sets are free
in every cycle.

Result
------

``formal-ring_asid`` passes with ``abc pdr`` in 2 s. Without the invariants
(one age counter and a deadline per node), ``abc pdr`` proves the
two-issuer bound in under a minute but does not finish within 300 s at four
issuers, with or without the latency assumptions. With them, ``abc pdr``
also proves ``formal-ring_four``, in 77 s.

``formal-ring_four`` and ``formal-ring_any_done`` pass by 10-induction
with ``smtbmc`` and yices. At depth 8 the induction step fails on
``a_visit_bound`` of the walker pool, because no invariant ties the age to
the time before the home stage, so the window must reach the pool visit at
age 9.

``formal-ring_any_done`` holds whatever the done latencies are. The
acknowledgment of a fence therefore comes one cycle after the later of the
lap end and the last done, and each node is visited by its visit bound, for
any latency. A by-ASID fence whose sweep is lengthened by *k* address
lookups that take sweep slots is acknowledged within 139 + *k* cycles at
four issuers, and a walker-pool done held by an A/D write on the bus adds
only its own delay past the pool's visit bound.

Planted bugs
------------

Each property of these checks was shown to fail on a planted bug in a copy
of the harness or of the ring, run by hand outside CI. A bound reduced by one
cycle shows that the bound is tight. A reachable failure is reported with
its step from reset. The 10-induction reports a failed induction step that
need not be reachable, so such bugs were run again with ``abc pdr`` or in
BMC mode. The results are given below.

=====================  ==============================  =================================  ==========================================
Check                  Planted bug                     Line changed                       Result
=====================  ==============================  =================================  ==========================================
``ring_asid``          by-ASID bound one less          ``SWEEP_ACK_BOUND`` without its    ``a_ack_bound`` fails at step 144
                                                       last term
``ring_asid``          address bound one less          ``ADDRESS_ACK_BOUND`` without its  ``a_ack_bound`` fails at step 10
                                                       last term
``ring_asid``          done of the current cycle       ``done_now`` left out of           ``a_ack_on_time`` fails at step 8
                       ignored                         ``ack_d``
``ring_asid``          the acknowledgment flop holds   ``ack_q`` takes ``ack_d | ack_q``  ``a_ack_pending`` and ``a_inv_phase``
                       itself                                                             fail at step 9
``ring_four``          home wait one less              ``HOME_WAIT`` = 3                  ``a_visit_bound`` fails at step 7
``ring_four``          by-ASID bound one less          as above                           ``a_ack_bound`` fails at step 154
``ring_four``          address bound one less          as above                           ``a_ack_bound`` fails at step 18
``ring_four``          mutant row 22                   ``sibling_first`` with ``||``      ``a_visit_bound`` fails at step 8
``ring_four``          mutant row 21                   a stage without an L1-pair node    ``a_inv_carried`` and ``a_inv_slots``
                                                       injects in every cycle             fail at step 2. With the invariants
                                                                                          removed, ``a_ack_on_time`` fails at
                                                                                          step 4.
``ring_four``          mutant row 20                   the round-robin mask               passes, because arrival order within
                                                                                          one cycle does not delay a grant at
                                                                                          four issuers
``ring_any_done``      return home in an earlier       ``home_q`` left out of ``ack_d``   ``a_ack_on_time`` fails at step 10
                       cycle ignored
``ring_any_done``      done of the current cycle       ``done_now`` left out of           ``a_ack_on_time`` fails at step 9
                       ignored                         ``ack_d``
``ring_any_done``      lap end one less                ``LAP_END`` one less               ``a_lap_bound`` fails at step 19
=====================  ==============================  =================================  ==========================================

Simulation assertions
=====================

Assertions
----------

Each proved property is also an assertion of the bound checkers, which are
compiled into every Verilator test. The ring checker states the properties
of the ring proofs for every build, from the events that the interface
specification fixes at any size: the request, the slot grant, the first
cycle of the message in its home stage (cycle *x*) and the lap of *S* =
ceil((``N_CORES`` + ``N_SLICES`` + 1) / 2) stages. They are listed below.

==========================================  ======================================================
Checker assertion                           Property
==========================================  ======================================================
``sst_l2_mshr_checker``                     ``a_answer_held`` and ``a_held_once`` for every
                                            waiter at once, and every invariant of the MSHR
                                            proof. The assumptions on repeated waiters
                                            (``a_accept_not_outstanding``) and on walk results
                                            (``a_rsp_for_walk_out``) are assertions there.
``a_ack_on_time``                           The acknowledgment comes in the cycle after the later
                                            of the last done pulse and the lap end (*x* + *S* -
                                            1), never earlier and never later. The checker
                                            counts the lap from *x* itself.
``a_ack_outstanding``                       ``a_ack_pending`` of the proofs.
``a_lap_end``                               The message leaves the ring by the lap end, and
                                            with ``a_full_lap`` not before it
                                            (``a_lap_bound`` of the proofs).
``a_visit_on_schedule``, ``a_visit_due``    Node *n* is presented the message of issuer *i* in
                                            cycle *x* + ((floor(*n*/2) - floor(*i*/2)) mod *S*)
                                            and in no other cycle, an L1-pair node only when
                                            its core is in the destination set taken at
                                            acceptance (``a_visit_bound`` of the proofs, from
                                            *x*).
``a_visit_contents``                        Every node is presented the type, operands and
                                            destination set accepted at the fence port.
``a_grant_in_order``                        In every cycle the free slots go to the waiting
                                            issuers in order of acceptance, with the
                                            round-robin pointer of the specification for
                                            issuers accepted in one cycle.
``a_home_entry``                            A granted message enters its home stage in the
                                            cycle after the grant, or in the first later cycle
                                            in which no message passes into that stage from
                                            upstream, after a sibling accepted before it.
``a_slice_done_latency``                    Every slice reports done within the latency of the
                                            message type, counted from its visit.
``a_ack_bound``                             A fence is acknowledged within 64 cycles of its
                                            request, or 300 for the ASID type, unless the
                                            walker-pool done comes later than its latency
                                            (``a_ack_bound`` of the proofs, by type).
==========================================  ======================================================

The request is the first cycle in which the fence is presented with no
earlier fence of its core in flight. The done latencies are checker
parameters, counted from the visit. The slice figures are those of the slice
node table of the interface specification, and the pool figure is that of
its worst-case table. They are listed below.

=======  ==================  ==========================================  ===========================
Node     Message type        Done latency                                Parameter
=======  ==================  ==========================================  ===========================
Slice    Address types       4                                           ``LOOKUP_DONE_LATENCY`` + 1
Slice    VM-scoped types     2                                           ``FLASH_DONE_LATENCY``
Slice    ASID                130, plus 1 for each address message at     ``SWEEP_DONE_LATENCY``
                             that slice from the cycle before the visit
                             to the done
Pool     every type          3                                           ``POOL_DONE_LATENCY``
=======  ==================  ==========================================  ===========================

The specification allows an address message 4 cycles only when its lookup
waits a cycle behind a sweep read or an earlier held lookup, and 3
otherwise. The ring sees neither, so the checker allows 4 to every address
message, and ``a_done_latency`` of ``sst_l2_slice_checker`` holds each slice
to the exact rule from its own sweep read and held lookup. A slice done
later than its latency fails ``a_slice_done_latency`` and leaves the fence
held to ``a_ack_bound``.

Only the walker-pool done can excuse a fence from ``a_ack_bound``, because
an A/D write on the bus holds it until the write response, which the ring
does not see. The pool figure is one more than the two cycles of a pool done
that no write holds, so that the unit test's pool model is held to the
bound. ``a_done_unless_held`` of ``sst_walker_pool_checker`` asserts that
a later pool done for an issuer comes only while a write is held whose walk
that issuer's message marked and which was on the bus when the message
arrived, and ``a_done_after_marked_writes`` that no done comes while such a
write is held. ``formal-ring_any_done``
shows that the ring adds nothing to such a delay, and ``a_ack_on_time``
still holds for an excused fence. At the end of a run the checker prints
one ``STATS ring`` line with the number of fences held to the bound and the
number excused, so a run that excuses every fence can be seen.
Only the visit and lap bounds counted from acceptance have no checker form,
because the home-stage wait of a build with more issuers than ring slots
depends on slot waves. The checker bounds each step of that wait instead
(``a_grant_in_order``, ``a_home_entry``).

Runs
----

These assertions are bound into every simulation that holds their unit, so
every run of ``make ci`` on the three builds checks them, and the last
``.ci/run`` reported in the README passed every one. In the 50 top-level
tests of the small build (``top-small-*``), the ring checker held 574 fences
to the bound and excused 18, all in tests with an A/D write on the bus
(``ring_ad_write_slow_response``, ``ring_freed_table_page`` and
``ring_ad_write_after_ack``).

A slice done one cycle late, planted in a copy of the invalidation engine,
fails ``a_done_latency`` in ``unit-l2`` at the first address fence. Ring
bench copies whose slice model reports an address type after 4 or 20
cycles fail ``a_slice_done_latency``, and with 20 cycles also
``a_ack_bound`` (worst 72 cycles at 16 issuers). A pool model at 4 cycles
excuses every storm fence and fails nothing.

Planted bugs in the ring
------------------------

Each checker assertion was shown to fire on a bug planted with ``sed`` in a
copy of ``sst_shootdown_ring.sv`` in the build folder, run by hand with
``unit-ring`` and a raised error limit. The results are given below.

======================================  ======================================  =====================================
Planted bug                             Line changed                            Checker assertions that fired
======================================  ======================================  =====================================
The acknowledgment ignores a return     ``home_now`` left out of ``ack_d``      ``a_ack_on_time``
home in its own cycle.
The acknowledgment ignores a done       ``done_now`` left out of ``ack_d``      ``a_ack_on_time``
pulse of its own cycle.
A message passes from its last stage    ``stage_pass`` without                  ``a_lap_end`` first, then the visit,
into its home stage again.              ``!stage_last``                         admission and slot assertions
The slice nodes read the stage before   slice stage index one less              ``a_visit_on_schedule``,
their own.                                                                      ``a_visit_due``
The walker-pool node reads the stage    pool stage index one less               ``a_visit_on_schedule``,
before its own.                                                                 ``a_visit_due``
An L1-pair node is presented every      ``dest[core]`` term left out            ``a_l1_in_dest``, ``a_visit_due``
message.
Every message takes the domain of       ``regs_ring_dest[0]`` at intake         ``a_visit_contents``,
core 0.                                                                         ``a_visit_due``
The ring grants three slots.            ``RING_SLOTS - 1`` in ``slots_free``    ``a_grant_in_order``, and
                                                                                ``a_ack_bound`` for 17 address
                                                                                fences at 16 issuers (worst 71
                                                                                cycles)
The ring grants one slot.               ``1`` in ``slots_free``                 ``a_grant_in_order``, and
                                                                                ``a_ack_bound`` for address fences
                                                                                and for 14 by-ASID fences at 16
                                                                                issuers (worst 307 cycles)
======================================  ======================================  =====================================

Planted bugs
============

Each property was shown to fail on a planted bug. The bug was applied with
``sed`` to a copy of the sources in the build folder, and the proof was run
on the copy by hand, outside CI. The MSHR proof is a 1-induction, so on a
planted bug it reports a failed induction step that need not start from a
reachable state. Each MSHR bug was therefore also run in BMC mode to a depth
of 12 cycles from reset. Where a bug failed two properties in one step, a
second run with the first property removed shows the other. The results are
given below.

=================================================  ==============================  ==========================================
Planted bug                                        Line changed                    Result
=================================================  ==============================  ==========================================
A join in the completion cycle is not carried      ``complete_dest`` loses the     ``a_held_once`` fails, 6 cycles after
by the completion (lost waiter).                   join term                       reset
A completion leaves the waiters in the freed       the completion keeps            ``a_held_once`` and ``a_free_empty`` fail,
MSHR (duplicate answer).                           ``waiters_q`` instead of        6 cycles after reset
                                                   clearing it
A join also allocates a free MSHR (waiter added    ``alloc_valid`` becomes         ``a_held_once`` and ``a_keys_unique``
twice).                                            ``alloc_valid || join_valid``   fail, 3 cycles after reset
                                                   on the allocation enable
The completion answers the waiter presented in     the join term becomes           ``a_held_once`` fails, 6 cycles after
its cycle, whether it joined or not.               ``waiter_bit``                  reset. With ``a_held_once`` removed,
                                                                                   ``a_answer_held`` fails at the same depth.
The acknowledgment ignores a done pulse of its     ``done_now`` left out of        ``a_ack_on_time`` fails at step 8. With
own cycle (one cycle late).                        ``ack_d``                       it removed, ``a_ack_bound`` fails at
                                                                                   step 11.
The acknowledgment ignores a return home in an     ``home_q`` left out of          ``a_ack_on_time`` fails at step 8
earlier cycle.                                     ``ack_d``
The acknowledgment flop holds itself.              ``ack_q`` takes ``ack_d |       ``a_ack_pending`` fails at step 9
                                                   ack_q``
The harness claims a bound of 8 cycles.            ``ACK_BOUND`` one less          ``a_ack_bound`` fails at step 18, so the
                                                                                   bound of 9 is tight
The MSHR match without the G-stage PBMTE           the match loses its             ``a_enable_kept`` fails the induction
(waiters of both enables share one walk).          ``g_pbmte`` term                step, and from reset at step 3
=================================================  ==============================  ==========================================

A further bug, the MSHR match without the context tag, failed the induction
step on ``a_held_once`` but was not found from reset within 12 cycles before
the run was stopped. It merges misses of different contexts into one MSHR,
which is a wrong translation but loses or duplicates no waiter, so these
properties are not expected to catch it.

The mutant table has no row in ``sst_l2_mshr`` and three rows in
``sst_shootdown_ring``. Each was run with ``make mutant-<id>``, which runs
``unit-ring`` with the checker assertions of the section above, and through
the ring proof on a copy. The results are given below.

=====  ===========================================  ===============================  ==============================
Row    Change                                       ``unit-ring``, first failure     Ring proof
=====  ===========================================  ===============================  ==============================
20     the round-robin mask leaves out only the     ``a_home_entry`` at cycle 237,   passes, because arrival order
       first issuer, not the issuers below it       ahead of the testbench's         is not a property here
                                                    arrival-order check
21     a stage without an L1-pair node injects      ``a_enters_at_home`` and the     ``a_ack_on_time`` fails at
       in every cycle                               visit assertions at cycle 5      step 4
22     an issuer waits while its sibling is         ``a_home_entry`` at cycle 7      ``a_ack_bound`` fails at
       recorded as older, even with nothing to      (``a_ack_bound`` at cycle 68     step 11
       inject                                       without it)
=====  ===========================================  ===============================  ==============================

Limits
======

The MSHR proof is a safety proof. It shows that a waiter is held until it
is answered, but not that the walk is eventually dispatched and answered,
which depends on the walker pool and on the retire of covering
invalidations. The shadow counter follows acceptances at the MSHR, so a
retry answered on the lookup lane and the pipeline stages ahead of the MSHR
are outside it. They are covered in simulation by ``sst_l2_slice_checker``.

The ring proofs cover two and four issuers. With more issuers than the four
ring slots, a fence can wait for slot waves, and the invariant that a
waiting issuer is granted in the next cycle does not hold. The bound of the
default build (16 issuers, 56 and 182 cycles in ``unit-ring``) therefore
rests on the unit and top-level tests, in which the ring checker asserts
every step of it and the bound of each fence type. The bounds of
``formal-ring_asid`` and ``formal-ring_four`` assume the node done
latencies. The latencies themselves, the sweep of the slice included, are
not proved here, and ``formal-ring_any_done`` shows only that the ring adds
no delay of its own beyond the visit bounds.
