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
run, the formal checks and the mutant rows, and then ``make coverage``.

Coverage measurement
====================

Every unit testbench and the default top-level build made by ``make ci`` are
coverage builds, and each of their runs writes its own data file. The small
and odd builds are left plain to keep CI within its CPU budget, so code that
only their parameters reach must be hit by a unit testbench or excluded.
``make coverage`` merges the files with ``verilator_coverage`` and checks the
figures below. Line and branch points are placed in the shipped RTL only, which
is every file under ``rtl`` except the bound checkers. The testbenches, the
reference model, the checkers and the cover modules of ``dv/cover`` are left
uninstrumented (``dv/cover/coverage.vlt``).

The sign-off goals are listed below. ``make coverage`` fails when any of them
is missed.

==============================  ============================================
Measure                         Goal
==============================  ============================================
Lines of the shipped RTL        at least 90 %
Branches of the shipped RTL     at least 90 %
Cover points of section 3       every point hit at least once
Data files                      one from every unit test and default run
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
     - ``regs_fault_log``, ``axi_errors``, ``ad_competitor``
     - ``sst_regs``: ``c_log_page``, ``c_log_guest_page``,
       ``c_log_access``, ``c_log_ad_retry``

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

The results are given in the following table. The machine was shared with
layouts and other builds during these runs, so the times are upper figures.
Memory is the peak resident size of the largest process, as GNU time reports
it for ``netlist-test`` and around ``make netlist-xstart``, and as sampled from
``/proc`` during the synthesis. The netlist was synthesized from the RTL
before the L1 drain change that applies the hardware A/D enable of the
drain cycle to waiters of a denied VS-stage A/D write, and has not been
synthesized again since.

==================  ==========  ==================================================  ===================
Check               Result      Figures                                             Target
==================  ==========  ==================================================  ===================
Synthesis           written     1,007,999 cells, 129,164 flops (8,840 with          ``netlist-synth``
                                asynchronous reset), 112 macros, 138 min wall,
                                4.1 GB peak
Cell models         passed      46 cell types, 183,997 of 184,000 outputs known     ``netlist-cells``
                                and equal to the stock models, 17 s
Top-level test      passed      ``regs_domains`` seed 239, 8,647 lookups accepted,  ``netlist-test``
                                rewrite 30 s, Verilator 863 s (7.1 GB peak),
                                691 MB of C++ compiled in 1,478 s with 2 jobs
                                (3.3 GB largest process), run 32 s
Reset from X        passed      16 outputs (40 bits) before the first edge, in 8    ``netlist-xstart``
                                reset and 64 idle cycles, compile 183 s (10.2 GB
                                peak), run 179 s
==================  ==========  ==================================================  ===================

To see whether the reset check can fail, copies of the netlist of an earlier
RTL (995,709 cells) were made by hand with the asynchronous reset of one flop
tied inactive. With the reset of
``u_regs.pready_q``, the flop behind ``s_apb_pready``, removed, the testbench
as first written, without the check before the first edge, passed (compile
157 s, run 470 s), because the input of that flop is 0 in reset and the first
clock edge in reset loads it. With the reset of ``u_axi_port.aw_valid_q``
removed, the present testbench failed with ``m_axi_awvalid is x`` before the
first edge and named ``m_axi_awvalid`` as the failing output (compile 166 s,
run 176 s). That flop too is loaded in reset, so the check before the first
edge is the only one that saw it. The present testbench also
fails on the ``u_regs.pready_q`` copy, with ``s_apb_pready is x`` before the
first edge (compile 191 s, run 161 s).

Note that the Verilator step of ``netlist-test`` needs 7.1 GB, because
Verilator holds the whole flat netlist together with the testbench, so the
check needs a machine with about 10 GB free.
