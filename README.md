# Seedsnipe-TLB

Release 1.0 with Svnapot, Svpbmt and an L1 descriptor table shared by the
two L1s of a core (section 5).

Seedsnipe-TLB is a two-stage address-translation subsystem for a cluster of
RV64 cores running under a hypervisor: RISC-V Sv39 and Sv48, and VS-stage
Sv39/Sv48 over G-stage Sv39x4/Sv48x4, with Svnapot 64 KiB pages and Svpbmt
memory types in both stages. It has two single-cycle L1 TLBs per
core, a sliced shared L2 TLB, a pool of page-table walkers with three walk
caches behind one AXI4 master port, a shootdown ring with walk-epoch
squashing, and an APB4 register block, all on one clock.

```
   core 0 .. N_CORES-1 (instruction and data lookup ports, fence port)
      |            |                                  |
  +--------+  +--------+                              | fence request, ack
  | L1 I   |  | L1 D   |  x N_CORES   48 entries,     |
  | TLB    |  | TLB    |              4 miss entries  |
  +--------+  +--------+                              |
      |  one request port per slice  ^ landing        |
      v                              | registers      |
  +-----------------------------------------------+   |
  | request crossbar: hash, round robin, credits, |   |
  | lookup and completion lanes                   |   |
  +-----------------------------------------------+   |
      |            |            |            |        v
  +--------+  +--------+  +--------+  +--------+  +------------------+
  | L2     |  | L2     |  | L2     |  | L2     |  | shootdown ring   |
  | slice 0|  | slice 1|  | slice 2|  | slice 3|  | 4 slots, 11-cycle|
  | + inval|  | + inval|  | + inval|  | + inval|  | lap, a node per  |
  | engine |  | engine |  | engine |  | engine |  | L1 pair, slice   |
  +--------+  +--------+  +--------+  +--------+  | and walker pool  |
      |   walk requests and results    |          +------------------+
  +-----------------------------------------------+   +--------------+
  | walker pool: N_WALKERS contexts, one step     |   | APB4 regs:   |
  | pipeline, VS, G and guest page-table page     |   | enables,     |
  | walk caches, A/D exclusive updates            |-->| fault log,   |
  +-----------------------------------------------+   | domains, IRQ |
      |                                               +--------------+
  +-----------------------------------------------+
  | AXI4 master: 64-bit data, 2 IDs per walker    |
  +-----------------------------------------------+
```

The ports and registers are specified in the interface specification
(`doc/interface.rst`), and `sw/sst_regs.h` is the register header for
software. The details are in the verification plan (`doc/verification.rst`),
the formal proofs (`doc/formal.rst`), the walk cross-check with Spike
(`doc/spike.rst`), the physical design (`doc/physical.rst`) and the design
review (`doc/design_review.rst`).

## 1. Features

- L1 TLB (`rtl/l1`): 48 entries in flops, fully associative, 4 KiB,
  64 KiB NAPOT and 2 MiB to 512 GiB pages with the compare mask formed at
  fill, one lookup every cycle on every port, VS-stage permission and PBMTE
  faults on the hit channel, the effective memory type on every answer, and
  four miss entries with same-page merging and per-request permission and
  PBMTE checks at completion. As a ring node it flash-invalidates on arrival
  and drops a landed response that an invalidation covered since its send,
  with the fence descriptors of one table shared by the core's two L1s.
- Request crossbar (`rtl/xbar`): slice hash on the 2 MiB page and VMID, one
  request port per L1 and slice, a round-robin grant over every L1 in the
  cycle the miss is presented, and lookup and multicast completion lanes.
- L2 slice (`rtl/l2`): 4 KiB array of 128 sets by 8 ways and superpage
  banks of 32, 16 and 16 sets by 4 ways in the PDK's register-file macros
  (a 64 KiB translation is kept as the 4 KiB piece requested),
  a 32-entry context table, a three-cycle lookup with same-cycle fill
  forwarding, and 16 MSHRs that merge misses of any L1 and check walk
  results by walk epoch, with the G-stage PBMTE in the MSHR key. Its
  invalidation engine serves an address fence with one duplicate-tag read
  and clears the NAPOT pieces of the fenced 64 KiB page, sweeps for an ASID fence at one read every
  second cycle and clears VM-scoped types in one cycle by context tag.
- Walker pool (`rtl/walker`): `N_WALKERS` contexts sharing one step
  pipeline, single-stage, G-stage-only and nested walks of up to 24 reads,
  the Svnapot and Svpbmt PTE rules in both stages with the memory type of
  every access,
  A/D updates by exclusive read-modify-write with retry, and 64-entry
  VS-stage non-leaf, 64-entry G-stage non-leaf and 32-entry guest
  page-table page walk caches with their own enables. A walk that a ring
  message may cover is marked and makes no further memory access.
- Memory port (`rtl/axi`): AXI4 master with 64-bit data and two IDs per
  walker, single-beat reads and exclusive writes, out-of-order read
  returns, AxCACHE from the memory type of the page touched (the
  `MEM_ATTR` register for PMA, 0011 for NC, 0000 for IO), SLVERR, DECERR
  and an exclusive read without EXOKAY reported as errors, and an exclusive
  write answered OKAY retried as an exclusive failure.
- Shootdown ring (`rtl/ring`): two nodes per register stage, never stalls,
  four slots granted in order of arrival, per-issuer done collection,
  acknowledgment and retire broadcast, and destination sets from the
  shootdown domains. `sst_fence_table` keeps one descriptor per issuer at
  each slice and pool node and one per core for its two L1s, and
  `sst_walk_watch` keeps a watch set per request holder.
- Register block (`rtl/regs`): APB4 slave with one wait state, L2,
  walk-cache and hardware A/D enables, A/D retry limit, the AxCACHE of the
  PMA type, an 8-record fault log with overflow count, a level interrupt,
  per-core shootdown domains and an identification register with the build
  parameters.
- Verification: unit and top-level testbenches against a reference model,
  Murphi models of the shootdown protocol (`model/`), SymbiYosys proofs of
  MSHR merging and the acknowledgment bound (`dv/formal`), and a
  cross-check of walks against Spike (`dv/spike.mk`).

## 2. Building and testing

The test command is:

```
make ci
```

`make ci` runs Verilator and slang lint and Yosys elaboration of three
builds, the 14 unit tests, 168 top-level runs on three builds, the five
formal proofs, the two Spike replays, the 75 mutant rows and the coverage
check, 274 checks. Each check leaves its wall and CPU seconds in
`$(BUILD)/cpu/<check>`. `.ci/run` installs what is missing (ccache, GNU
time, the RISC-V compiler and the device-tree compiler among it), runs
`make ci` in `build/ci` with one job per core, and prints the tally, with
the known failures of `dv/tests/known_failures.txt` kept apart, the checks
that used the most CPU time, the CPU time by kind of check and the wall and
CPU time of `make ci`.

The targets are listed below.

| Target | What it runs |
|--------|--------------|
| `lint` | Verilator `-Wall` and slang on the builds default, small and odd |
| `elab` | Yosys reads every build and finds no latch, loop, undriven or multiply driven net |
| `test` | unit tests (`unit-<unit>`) and top-level tests (`top-<build>-<test>`) |
| `coverage` | merges the coverage data of the last `make ci` and checks the goals and cover points |
| `formal` | the SymbiYosys proofs of `dv/formal` (`formal-<proof>`) |
| `mutants` | every row of `dv/mutants/table.tsv` (`mutant-<id>`), each applied to a copy of the RTL |
| `spike`, `spike-order` | the walk programs and the fault-order program on Spike, replayed through the small build |
| `model` | both Murphi models with rumur (outside CI) |
| `top-seeds` | the listed top-level runs on the seeds of `SEEDS` (outside CI) |
| `synth-<unit>`, `synth-top`, `synth` | units regs, ring, axi, xbar, l1, pool and slice, and the top, synthesized to ASAP7 and timed with OpenSTA (outside CI) |
| `pnr-<unit>`, `pnr` | units regs, ring, fence, axi, xbar, l1, pool, bank, bank2m and slice laid out with the stock OpenROAD flow (outside CI) |
| `pnr-ports-<unit> SLACK_PORTS=<pattern>` | re-times a finished layout against the present SDC: worst paths through the named ports and of the whole unit at both corners |
| `netlist-synth` | the small build synthesized flat to ASAP7 cells (outside CI) |
| `netlist-test` | the top-level test `regs_domains` on that netlist in Verilator (outside CI) |
| `netlist-cells` | every ASAP7 cell type of the netlist, written from its Liberty function, against its stock model in Icarus (outside CI) |
| `netlist-xstart` | the netlist started from X in Icarus, every control output known in reset and after it (outside CI) |

The builds are default (16 cores, 4 slices, 8 walkers), small (4, 1, 2) and
odd (10, 3, 5). The tools are Verilator 5.052, slang, Yosys with
`read_slang`, SymbiYosys with bitwuzla, Yices and ABC, OpenSTA,
OpenROAD-flow-scripts, Icarus Verilog, rumur, gcc-riscv64-unknown-elf and
Spike. Spike comes from the PyPI package `spike` 0.0.5.dev20 (Spike commit
591cff16), which ships a Spike executable with commit logging besides its
Python bindings, and runs with the ISA string `rv64gch_svadu_svnapot_svpbmt`.
`make spike` installs it into a virtual environment in the build folder with
the first interpreter of `SPIKE_PYTHON` that installs it (by default
`python3.12`, `python3.11`, `python3.10` and `python3`), because the package
has wheels for CPython 3.10 to 3.12 only.

## 3. Measured results

The table below gives each figure with the specification's target and the
make target that measured it, on the default build unless stated. Slack is
in ps and area in um2. The shootdown and L2-hit figures of the odd build (10 cores, 3 slices) are printed by
`top-odd-ring_bound_all_cores`, `top-odd-measure_l2_hit` and
`top-odd-measure_l2_hit_slow` in every CI run, and its L2-hit bound is
6 + (2 x 10 - 1) + 3 = 28 cycles.

| Figure | Specification | Measured | Make target |
|--------|---------------|----------|-------------|
| L1 hit latency | 1 cycle, every cycle | 1 cycle on all 63,114 hits; every hitting port accepted a lookup in at least 1,999 of 2,000 cycles | `top-default-measure_l1_hit` |
| L1 hits during shootdowns | one per cycle | at least 1,998 hits on every port in 2,000 cycles while 637 fences were acknowledged | `top-default-ring_hit_every_cycle_fences` |
| L2 hit, idle crossbar | exactly 6 cycles | 6 cycles in 24 of 24 samples | `top-default-measure_l2_hit` |
| L2 hit under full contention, miss holding its credit | at most 40 cycles | worst 34 (4,451 samples) | `top-default-measure_l2_hit` |
| L2 hit under full contention, general case | at most 40 x (n + 1) cycles | worst 125; no sample above the bound | `top-default-measure_l2_hit` |
| L2 hit after an L1 hit with D clear (store) or failing only its G-stage permission, idle crossbar | exactly 6 cycles | 6 in 24 of 24 samples of each kind | `top-default-measure_l2_hit_slow` |
| Same, under full contention, miss holding its credit | at most 40 cycles | worst 35 (D clear, 500 samples) and 33 (G stage, 523 samples) | `top-default-measure_l2_hit_slow` |
| Same, general case | at most 40 x (n + 1) cycles | worst 125 (D clear), 105 (G stage); no sample above the bound | `top-default-measure_l2_hit_slow` |
| L2 hit during address and ASID fences, uncovered traffic | at most 40 cycles | worst 22 (6,972 samples, 229 fences) | `top-default-ring_l2_hit_during_fences` |
| Address and VM-scoped shootdown, all 16 cores fencing in one cycle, all cores missing, 8 walks with a read outstanding at every fence request | at most 64 cycles from the request | worst 55 | `top-default-ring_bound_all_cores` |
| By-ASID shootdown, same case | at most 300 cycles from the request | worst 181 | `top-default-ring_bound_all_cores` |
| Every core fencing back to back | at most 64 cycles, arrival order | worst 50 over 556 fences, none admitted ahead of an earlier request | `top-default-ring_admission_order` |
| Nested 24-read loads of a core alone in its domain while core 0 fences back to back with fences that cannot cover them (a VMID with no VM, a host ASID, all host VS-stage), 3,000 cycles per kind | every load completes, fences within 64 cycles | 7 loads per stream of each kind, worst load 375 cycles (375 with no fences), 189 fences per stream, worst acknowledgment 15 | `top-default-ring_uncovered_fence_stream` |
| Address fence with every AXI channel stalled and 8 walks outstanding | at most 64 cycles | worst 16 | `top-default-ring_axi_stall_fence` |
| Fences of the reserved kind (code 7), alone, from every core at once and among other kinds under traffic | 64 cycles (as the address types), nothing removed | worst 50 cycles over 335 fences, every translation the reference model keeps still hit | `top-default-ring_reserved_kind` |
| Shootdowns with A/D writes in flight, write responses within 5 cycles | 64 and 300 cycles | worst 16 (address and VM-scoped), 138 (ASID) | `top-default-ring_ad_write_slow_response` |
| Fence that finds an A/D write on the bus, write response held 300 cycles | acknowledged after the write response | 17 of 17 acknowledged at most 3 cycles after the write response, none with a covered write outstanding | `top-default-ring_ad_write_slow_response` |
| Shootdowns with A/D writes to NC- and IO-typed table pages in flight, write responses held 16 (NC) and 80 (IO) cycles | 64 cycles, a fence that finds a covered write on the bus excused | 256 fences, worst 54 among those held to the bound; 63 excused (worst 91), each type with a covering fence that found the write on the bus | `top-default-pbmt_ad_write_bound` |
| Fence of each 4 KiB page of a 64 KiB L1 entry | the entry removed | 32 of 32 fences removed it | `top-default-napot_fence_each_page` |
| Reads outstanding on the AXI port, every read held while fences mark all 8 walks | 16 by ID | 16 on 16 IDs, at most 2 per walker | `top-default-axi_sixteen_outstanding` |
| Address shootdown, ring alone, slices and pool done 3 cycles after the visit | at most 64 cycles | worst 56 | `unit-ring` |
| Memory reads per two-stage miss, 16-VM workload | under 3 with warm walk caches | 2.03 warm, 17.42 with the walk caches disabled | `top-default-measure_walk_reads` |
| Murphi message model | no error, no deadlock | 5,495,242 states, no error | `make model` |
| Murphi slice pipeline model | no error, no deadlock | 1,377,849 states, no error | `make model` |
| MSHR merging, 16 MSHRs and 128 waiters, 1-induction | nothing lost or duplicated | proved | `formal-mshr_merge` |
| Acknowledgment, two issuers, two slices, nodes done within 3 cycles, PDR | 64 cycles | proved within 9 cycles, one cycle after the last done and lap end | `formal-ring_ack` |
| Acknowledgment by fence type, slice sweep done within 130 cycles | 64 and 300 cycles | proved at 135 and 139 cycles by ASID, 9 and 13 for every other type (two and four issuers) | `formal-ring_asid`, `formal-ring_four` |
| Acknowledgment, four issuers, any done latency | - | proved: every node visited and the lap ended within a fixed bound, acknowledgment one cycle after the later of the last done and the lap end | `formal-ring_any_done` |
| Line coverage of the shipped RTL | 90 % | 99.3 % (1,870 of 1,883) | `make coverage` |
| Branch coverage of the shipped RTL | 90 % | 99.8 % (629 of 630) | `make coverage` |
| Test-plan cover points | every point hit | 139 of 139 | `make coverage` |
| Mutants | 30 rows, at most two waived | 75 of 75 killed, none waived (33 control, 42 data) | `make mutants` (`mutant-<id>`) |
| Walks against Spike | addresses and trap causes match | 1,824 touches (675 translated, 1,149 trapped), Svnapot and Svpbmt in both stages included, with no mismatch; 118 of 118 PTE and NAPOT-region read-backs matched | `make spike` |
| CI | half an hour (aim) | last `.ci/run`, clean clone, empty HOME, 8-core machine: 274 passed, 0 failed; `make ci` 6,687 s wall and 22,899 CPU s beside three layouts and four synthesis runs (the run before, beside one netlist synthesis, took 1,588 s and 11,849 CPU s) | `.ci/run` |
| Synthesis, regs | setup slack at least 250 ps, hold slack at least 0 | 7118 cells, 1104.2 um2; setup in2reg 874.1, reg2reg 1815.0, reg2out 607.6; hold WC 69.7, BC 7.0 | `synth-regs` |
| Synthesis, ring | setup slack at least 250 ps, hold slack at least 0 | 18018 cells, 2602.7 um2; setup in2reg 938.9, reg2reg 997.4, reg2out 254.7 (on `ring_l1_msg_valid`, whose share is 19 %); hold WC 52.0, BC 35.2 | `synth-ring` |
| Synthesis, axi | setup slack at least 250 ps, hold slack at least 0 | 9974 cells, 1559.2 um2; setup in2reg 509.5, reg2reg 1857.1, reg2out 542.3; hold WC 55.5, BC 9.7 | `synth-axi` |
| Synthesis, xbar | setup slack at least 250 ps, hold slack at least 0 | 152376 cells, 18207.9 um2; setup in2reg 1117.1, reg2reg 1817.1, reg2out 1202.2, in2out 425.3; hold WC 79.7, BC 37.0 | `synth-xbar` |
| Synthesis, l1 | setup slack at least 250 ps, hold slack at least 0 | 70752 cells, 9542.2 um2, 9,166 flops before mapping (10,316 in release 1.0); setup in2reg 268.0, reg2reg 708.0, reg2out 301.2; every input but `rst_n` has a delay; hold WC 65.2, BC 36.7 | `synth-l1` |
| Synthesis, pool | setup slack at least 250 ps, hold slack at least 0 | 192874 cells, 28699.3 um2; setup in2reg 547.5, reg2reg 655.2, reg2out 591.8, in2out 329.0; hold WC 24.4, BC 29.7 | `synth-pool` |
| Synthesis, slice | setup slack at least 250 ps, hold slack at least 0 | 297630 cells, 51208.9 um2, 112 macros, 23,640 flops after mapping; setup in2reg 420.5, reg2reg 787.0, reg2out 613.5; hold WC 25.6, BC 7.5 | `synth-slice` |
| Synthesis, top (own logic, unit models) | setup slack at least 250 ps, hold slack at least 0 | 116375 cells, 18333.0 um2, 27,442 flops (the 16 fence tables of the L1 pairs with their evicted-descriptor registers, and the reset synchronizer); setup reg2reg 1504.5, worst path to or from a unit 732.9; hold WC 46.3, BC 30.8 | `synth-top` |
| Flops of one core's two L1s and their fence descriptors | - | 20,047 (2 x 9,166 in the L1s, 1,715 in the shared table with its evicted-descriptor register) against 20,632 in release 1.0 (2 x 10,316), 585 fewer; the shared table saves 1,616, its evicted-descriptor register costs 99, and the new entry fields and the evicted-descriptor watch add 466 per L1 | `synth-l1`, `synth-top` |
| Flat netlist of the small build | - | 1,041,624 cells, 130,965 flops, 112 macros; 85 min beside a CI run, 4.0 GB peak | `netlist-synth` |
| Cell models of the netlist | - | 46 cell types agree with the stock ASAP7 models on random inputs | `netlist-cells` |
| Top-level test on the netlist | one top-level test passes | `regs_domains` passed (8,660 lookups accepted) | `netlist-test` |
| Netlist started from X | every control output known after reset | every control output known before the first clock edge, in reset and after it, with its specified reset value | `netlist-xstart` |

Coverage merges the 12 unit tests it instruments and the 83 default-build
runs (95 data files) over the RTL without the bound checkers, with the
exclusions and their reasons in `dv/cover/exclusions.txt`. Verilator places
no points on continuous assignments, so the line figure covers procedural
code only, and toggle coverage is not measured.

Synthesis maps to ASAP7 RVT cells with arrays over 4,096 bits in
fakeregfile macros. Setup is timed before placement at the slow corner (WC)
and hold at the slow and fast (BC) corners, with the unit port budgets of
the interface specification. `synth-top` times every unit by the timing
models of its own run and the crossbar by its mapped netlist, and leaves the
reset recovery of the top's own flops untimed, as the unit runs do. The L1
flop counts of `synth-l1` are taken before mapping from its per-module table. The netlist
checks (`netlist-*`) ran on a netlist of the RTL before the crossbar's
round-robin mask was rebuilt per group, and were not run again. The
register block's APB and the memory port's AXI outputs are buffered after
mapping, because their receivers' 2 % hold margin exceeds a flop's
clock-to-q at the fast corner. The `make model` figures
are from its last run, and the message model does not describe the
draining reads and held A/D writes of the memory port.

## 4. Layout

`make pnr-<unit>` lays out one unit with the stock OpenROAD flow at ASAP7 and
400 MHz in `build/pnr/<unit>` (or `PNR_BUILD`), from the configs in
`syn/pnr/` and the unit port budgets of `syn/sst.sdc`, with a 75 ps skew
allowance on every port delay. A unit passes when every net is routed, the
router reports no DRC violation, setup, hold, recovery and removal have no
negative slack at both corners, and every port has a minimum and a maximum
delay. `make pnr` lays out every unit: the register block, ring, fence table
and memory port together, then the 2 MiB bank, L1, crossbar, walker pool,
slice core and 4 KiB bank one at a time, each flow with as many threads as
the machine has cores (`PNR_CORES`). It needs about 22 GB of memory for the
largest unit and fails unless every unit passes in that run. The block is
laid out unit by unit, because it is far past 40,000 cells. The ring,
crossbar, L1 and walker pool are laid out at reduced sizes through
parameters that the top never sets, and the slice in parts: its 4 KiB bank
and its core without banks at reduced sizes and its 2 MiB bank at full size.
The fence table of an L1 pair, which sits in the top, is laid out at full
size. The configs are described in the physical design document
(`doc/physical.rst`). The table below gives the run that stands for each
unit. Slacks are in ps and area in um2.

| Unit | Run | Size | Cells | Area | WC setup | WC hold | BC setup | BC hold | DRC | Result | Target |
|------|----:|------|------:|-----:|---------:|--------:|---------:|--------:|----:|--------|--------|
| regs | 4 | full | 9417 | 1309.4 | 410.6 | 59.9 | 550.4 | 6.1 | 0 | passed | `pnr-regs` |
| ring | 3 | 4 cores, 1 slice | 6756 | 843.5 | 139.9 | 67.6 | 282.5 | 7.5 | 0 | passed | `pnr-ring` |
| fence | 1 | full | 14222 | 1689.1 | 1.5 | 57.7 | 195.0 | 1.1 | 0 | passed | `pnr-fence` |
| axi | 4 | full | 12472 | 1817.9 | 314.6 | 53.2 | 540.8 | 1.9 | 0 | passed | `pnr-axi` |
| xbar | 7 | 4 cores, 1 slice | 21175 | 1944.0 | 46.0 | 107.3 | 349.4 | -10.1 | 0 | failed: hold at BC -10.1 ps (TNS -29.2 ps) from `slice_xbar_cpl[186]` to `xbar_l1_land[1612]` (section 5) | `pnr-xbar` |
| pool | 6 | 1 slice, 2 walkers, walk caches of 8, 8 and 4 entries | 45479 | 6843.8 | 190.5 | 75.4 | 475.5 | 17.5 | 0 | passed | `pnr-pool` |
| l1 | 6 | one slice port, 12 entries | 34233 | 4547.2 | 49.4 | 74.4 | 327.4 | 11.5 | 0 | passed | `pnr-l1` |
| bank | 5 | 4 KiB bank, 4 context-table entries, 24 macros | 56157 | 13554.8 | 8.4 | 71.2 | 311.7 | 9.1 | 0 | passed, re-timed against the present shares; its own sign-off against the shares it was built with missed hold at BC by 3.4 ps from `scan_row` to `scan_valid` | `pnr-bank`, `pnr-ports-bank` |
| bank2m | 3 | 2 MiB bank, full size, 16 macros | 20810 | 3903.2 | 177.9 | 66.0 | 327.4 | 10.4 | 0 | passed, meets the present shares when re-timed | `pnr-bank2m`, `pnr-ports-bank2m` |
| slice | 5 | slice core, 8 context-table entries, 4 MSHRs, 4 fence issuers | 49200 | 12891.4 | 22.2 | 70.7 | 132.1 | 7.0 | 0 | passed | `pnr-slice` |

## 5. Known issues

Svnapot, Svpbmt and the shared L1 descriptor table are in no release and are
not fully laid out, and the ID register reads 0x53540100 (version 0x0100 of
release 1.0).
No data corruption is known, and no failing test is listed in
`dv/tests/known_failures.txt`. No request waits without bound except under a
fence stream that may cover it (the fence-stream item below). The limits and misses that remain are listed
below, each with its reason.

- The 40-cycle L2-hit bound holds only for a miss whose L1 has no other request waiting for the same slice, because with one lookup per slice per cycle the second to fourth miss of one L1 at one slice can wait longer (the specification's general bound is 40 cycles per earlier waiting request of that L1).
- The 64- and 300-cycle shootdown bounds hold only for A/D write responses within 8 and 244 cycles of `AWVALID`, because a fence that finds a covered A/D write already on the bus waits for its write response, and the tests excuse such a fence from the bound and print how many were excused, for every memory type of the table page (`pbmt_ad_write_bound` holds IO write responses for 80 cycles).
- Sharing the fence descriptors of an L1 pair saves 585 flops per core (about 9,400 in the default build, `synth-l1` and `synth-top`), not the architecture's estimate of about 1,750 per core, because the table removes 1,616 flops per core while its evicted-descriptor register adds 99 and the NAPOT, PBMT and table-page fields and the evicted-descriptor watch add 466 to each L1.
- The 1 GiB and 512 GiB banks are not laid out, because they are the same module as the 2 MiB bank with 16 sets.
- The ring, crossbar, walker pool, L1, 4 KiB bank and slice core are laid out at reduced sizes only, because units past 40,000 cells are laid out so and the ring's full-size detailed routing outgrew the machine (`pnr-ring`, stopped at 9.3 GB), so the pool's full-size walk-cache compare (`synth-pool`) and the L1's 48-entry compare, select and fill paths (`synth-l1`, 268.0 ps) are timed before placement only.
- `make pnr` fails, because the crossbar's layout misses hold at BC by 10.1 ps (TNS -29.2 ps) on input-to-output paths of its response lanes, the worst from `slice_xbar_cpl[186]` to `xbar_l1_land[1612]` (`pnr-xbar`, run 7, the first on the present RTL). Its global-route repair left 30.4 ps of hold slack, and the routed extraction took about 40 ps of it on these paths; a larger hold margin was not tried. Run 6, of the release 1.0 RTL, passed.
- `make pnr` has not been run as a whole on the present tree. Its units were run separately by `make pnr-<unit>`, several at once: the ring, fence table, memory port, crossbar and slice core on the present RTL and constraints (section 4). The register block, L1 and walker pool runs are older, from the present RTL with no constraint or setting of theirs changed since, and were not run again.
- The 4 KiB bank's and the 2 MiB bank's layouts were made with the bank shares before two of them were moved. Against the present shares they are checked only by re-timing (`pnr-ports-bank`, `pnr-ports-bank2m`), and `make pnr-bank` and `make pnr-bank2m` have not been run with the present constraints, because their detailed routing needs up to 22 GB and was not run beside the other layouts. Against the shares it was built with, the 4 KiB bank's own sign-off missed hold at BC by 3.4 ps from `scan_row` to `scan_valid`.
- `make synth` has not been run as a whole on the present tree. Every unit's `make synth-<unit>` passes on it except `synth-l1`, whose timing checks passed but whose fast-corner model was still being written when the run was stopped, so `synth-top` and `synth-table` were not run after the crossbar, register block, memory port and ring changes, and the `synth-top` and `synth-l1` rows of section 3 are of the tree before them (the L1's RTL and constraints are unchanged).
- The fence table meets WC setup by 1.5 ps and BC hold by 1.1 ps (`pnr-fence`), because its arrival decode, an input-to-output path of the unit, needs about 112 ps of hold delay at BC within a 21 % share.
- The reduced layout sizes are simulated by unit testbenches alone (`unit-l1_12`, `unit-l2_core`, `unit-l2_bank`), because no top-level build has them, and the 12-entry L1 checks use a data port where the layout is of an instruction port.
- `make synth-top` times the crossbar by its netlist, because its OpenSTA model was not written within an hour, and the unit models carry only the late delay of each arc, so hold between units rests on the minimum port delays of the unit runs, and the whole block is not synthesized in one run.
- The netlist checks run on the small build only, and `netlist-test` runs one top-level test (`regs_domains`), because the flat small netlist alone takes 85 minutes to synthesize beside other work (`netlist-synth`) and 7.1 GB and 12 minutes to verilate (`netlist-test`).
- `netlist-xstart` sees only flops that reach a control output while the block idles, and copies of the netlist with the reset of the AW valid or `s_apb_pready` flop removed failed it only before the first clock edge, because reset logic loads both flops at the first edge in reset.
- The acknowledgment bound is proved for two and four issuers only, with the node done latencies assumed, so builds with more issuers than the four ring slots, where a fence can wait for slot waves, rely on the assertions of `sst_shootdown_ring_checker` in simulation.
- No top-level build has two slices, and no bench has 16 cores with 3 slices, because a top-level build of its own compiles the whole block again, so two slices run only in the crossbar, ring and register unit benches.
- The CPU time of `make ci` depends on the machine's load, so the figure of one run is not a bound. With a layout sharing the machine for part of the run, `.ci/run` took 10,433 and 11,070 CPU s for 173 and 175 checks, and 22,899 CPU s for 274 checks with three layouts and four synthesis runs sharing the 8 cores throughout (load average about 28).
- Top-level tests run one seed each in CI; `make top-seeds` ran the 137 runs of release 1.0 on four further seeds (7001 to 7004) outside CI, and all 548 passed, but of the runs added since only the 21 small-build runs of the fence and walk tests (`os_host`, `os_nested`, the 15 `ring_*` tests, `slice_walk_result_in_arrival_cycle`, `l1_drain_in_arrival_cycle`, `fence_type_precision` and `pbmt_ad_write_bound`) were run on three further seeds (9301 to 9303, `TOP_SEED`), and all 63 passed.
- A merged request whose answer the walk did not decide (a load or fetch merged into a walk whose VS-stage A/D write the G stage denied, for example) is sent to the slice again with its own access type, which costs one more L2 round trip and usually a walk.
- A fence stream of a request's own address space drops it at every fence, because the walker pool marks a walk, and an overwritten descriptor drops a request, when the fence covers the request's widest possible leaf (1 GiB for an Sv39 first stage and for a G-stage-only request over Sv39x4, 512 GiB otherwise) in its context, not only when it covers the result. A load whose walk outlives the fence period of such a stream (its own VMID, ASID or all VS-stage translations of its VM, addresses in the same 1 GiB or 512 GiB range, all G-stage translations, or a GPA fence of its VMID or of all VMIDs) therefore completes only once the stream pauses for one walk (`ring_uncovered_fence_stream`, covered phase). Where the fences do cover its translation, a walk that spans one of their acknowledgments cannot be used, so there the wait for a gap is required.
- Spike sets D on a VS-stage leaf whose store the G stage then refuses and the block does not, because it makes no A/D update for an access not permitted in both stages (design review R1), so `make spike` compares such PTEs as built.
- The slice's macros have `wmask_in` tied high, because one mask bit would reach 58 to 170 pins, a net that synthesis cannot buffer before placement, so each entry drives the write enables of its own tiles and is padded to whole macro columns, which costs about 2,200 um2 with the 162-bit entry of release 1.0 (`synth-slice`, by the Liberty areas of its macros). The padding of the present 170-bit entry is smaller and not measured.
- Every slice done takes one more cycle (address 3 or 4 cycles, ASID 129 or 130), because the duplicate tags are read in the cycle after the read slot is chosen.
- Every walk access takes one more cycle, because the memory port registers R and B, and a stalled AW or W holds back later writes, because the AW and W of one write are presented together.
- A guest page-table page that is writable with D clear never enters the guest page-table page cache.
- Redundant guards hide each other's loss from the unit tests: the walker pool's two walk-cache insert guards (walk marking and the epoch check), the L1's same-cycle fill check and drain drop, and the L1 slow-miss fill's in-place rewrite and overlap clearing.
- The walker unit test matches a write on the bus to its walk by the PTE address, so a write to an A/D PTE that two outstanding walks share counts as covered when either walk is, and its general done monitor does not check that a covered held write delays the done, which only its directed drain cases and the pool checker's `a_done_unless_held` require. That assertion restates the pool's own hold logic except for the arrival-cycle write.
- The walker unit test's offer model does not model a walk-request ready lost to a walker whose two IDs both drain, because it follows the design's offer while any walker has accesses on both IDs, so a directed drain test checks that no ready is offered then.
- The walker unit test sees only the memory port's one error bit and runs only the default build's 4 slices and 8 walkers, so a drained read answered with SLVERR or DECERR is checked only at the top level (`axi_drain_errors`) and in the memory port's unit test, and the pool's ready offer with one slice or two walkers only at the top level.
- `slice_walk_result_in_arrival_cycle` and `slice_row_collision` cannot force the exact same-cycle fill and same-row cases, because the top level cannot see which entry or row a slice reads, so those cases are covered in `unit-l2`.
- The scoreboard accepts a fault explained by a PTE value that a hardware A/D write replaced, and such values never expire at a fence, so its check of stale answers is looser for A/D state alone (never for a translation).
- The fault-log overflow counter is saturated at the top level only on the small build (`top-small-regs_log_saturation`), because on the default build the test takes 329 CPU s (`make top-default-regs_log_saturation`, which CI does not run), and the random tests keep every core in one shootdown domain (only `regs_domains` splits them).
- The Spike replay sends one touch at a time from one core, with one ASID and one VMID per program, no access-fault case and no fence, and Spike reports no page size or memory type, so the NAPOT form, the memory type and the AxCACHE of its walks are checked against the reference model only.
- The OS model keeps the sixteen PTEs of a NAPOT region equal but for A and D, so no test builds a region whose PTEs disagree, and the scoreboard accepts an answer resting on another PTE of the region only when the request's own PTE gives the same outcome, which is stricter than the privileged Svnapot chapter.
- `pbmt_ad_write_bound` excuses a fence that covers the store's request key (the hypervisor's GPA fence, or a same-ASID fence in the store's 1 GiB range) from the 64-cycle bound when the A/D write was on the bus at any time between the fence's earliest possible arrival at the walker pool and its acknowledgment, because the testbench cannot see the cycle a fence that waited for a ring slot reached the pool, so that test's check is looser than the specification's rule.
- The L2 keeps a first-stage NAPOT form in its duplicate tags that no test can observe while the NAPOT piece clear of the invalidation engine exists, because that clear removes every entry the form would add to the row compare, so its mutant survives and is not in the table.
- `merged_ad_denied_hw_ad_off` reaches its case in a window one or two cycles wide, set by the walk's last steps and the four-cycle APB write, so a change of that timing fails the test until its leads are moved.
- `fence_type_precision` does not check the GPA type in the L1s and slices or the non-leaf walk-cache entries under the address types, because the specification makes them conservative, nor whether a stage-1 fence on a VMID covers its G-stage-only translations, which the specification leaves free.
- `context_ignored_fields` does not draw `g_mxr` of a request without virtualization, which the specification does not list as ignored, or the G-stage mode code 3, which is never presented, and an L2 hit on another core stands for the same slice, because no port shows which slice a request went to.
- `ad_retry_limit` checks the rewalk timing of the interface specification only with one request in flight, on every build, so the terms that other traffic adds are not measured.
- The channel rules of every top-level run leave out the ASID and do not follow fences, and count a store miss that may be sent again as a fill from two cycles after its acceptance, because the L1 is filled without a completion when every waiter is a store that is sent again.
- `axi_exclusive_okay` marks the PTE's table page as an error page in the model memory in place of an exclusive monitor, which the reference model lacks.
- The crossbar's grouped arbiter was checked equal to the flat round robin by a Yosys SAT induction that is not in the repository, so only `unit-xbar`'s round-robin model checks it.
