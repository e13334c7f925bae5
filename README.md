# Seedsnipe-TLB

Seedsnipe-TLB is a two-stage address-translation subsystem for a cluster of
RV64 cores running under a hypervisor: RISC-V Sv39 and Sv48, and VS-stage
Sv39/Sv48 over G-stage Sv39x4/Sv48x4. It has two single-cycle L1 TLBs per
core, a sliced shared L2 TLB, a pool of page-table walkers behind one AXI4
master port, and (not yet built) a shootdown ring and an APB4 register block,
all on one clock.

```
   core 0 .. N_CORES-1 (instruction and data lookup ports, fence port)
      |            |                                  |
  +--------+  +--------+                              |
  | L1 I   |  | L1 D   |  x N_CORES   48 entries,     |
  | TLB    |  | TLB    |              4 miss entries  |
  +--------+  +--------+                              |
      |  one request port per slice  ^ landing        |
      v                              | registers      |
  +-----------------------------------------------+   |
  | request crossbar: hash, round robin, credits, |   |
  | lookup and completion lanes                   |   |
  +-----------------------------------------------+   |
      |            |            |            |        |
  +--------+  +--------+  +--------+  +--------+  +------------------+
  | L2     |  | L2     |  | L2     |  | L2     |  | shootdown ring   |
  | slice 0|  | slice 1|  | slice 2|  | slice 3|  | (not yet built)  |
  +--------+  +--------+  +--------+  +--------+  +------------------+
      |   walk requests and results    |
  +-----------------------------------------------+   +--------------+
  | walker pool: N_WALKERS contexts, one step     |   | APB4 regs    |
  | pipeline, A/D exclusive updates               |   | (not yet     |
  +-----------------------------------------------+   |  built)      |
      |                                               +--------------+
  +-----------------------------------------------+
  | AXI4 master: 64-bit data, 2 IDs per walker    |
  +-----------------------------------------------+
```

The interface specification is `doc/interface.rst`, and the design review
table is `doc/design_review.rst`.

## Features

Built and tested:

- L1 TLB (`rtl/l1`): 48 entries in flops, fully associative, 4 KiB to
  512 GiB pages, lookup split over the request and response cycles, one
  lookup every cycle, VS-stage permission faults on the hit channel, G-stage
  faults and D-clear stores down the miss path, four miss entries with
  same-page merging, retry when full, per-request permission checks at
  completion, re-send of requests needing an A/D update, tag-vector
  completions, flash invalidation by every fence type (driven only by the
  unit test until the ring exists).
- Request crossbar (`rtl/xbar`): slice hash on the 2 MiB page and VMID
  (constant table for three slices), one request port per L1 and slice,
  same-cycle round-robin grant, lookup and multicast completion lanes.
- L2 slice (`rtl/l2`): 4 KiB array of 128 sets by 8 ways and superpage banks
  of 32/16/16 sets by 4 ways behind 1R1W RAM wrappers, placement by
  first-stage leaf size, a 32-entry context table keyed by mode, root, VMID
  and G-stage root, a three-cycle lookup, 16 MSHRs merging misses of any L1,
  retry when full, rewalk after an A/D retry limit, fills forwarded to a
  lookup of the same set.
- Walker pool (`rtl/walker`): `N_WALKERS` walk contexts sharing one step
  pipeline, Sv39 and Sv48 single-stage walks, G-stage-only Sv39x4 and Sv48x4
  walks, and nested VS-stage over G-stage walks of up to 24 reads, with every
  page size, the fault classes of the interface specification, implicit
  G-stage faults, and A/D updates by exclusive read-modify-write with re-read
  and retry (a walk that reaches the retry limit is walked again, not
  faulted).
- AXI4 port (`rtl/axi`): two IDs per walker, single-beat reads and exclusive
  writes, out-of-order read returns, SLVERR/DECERR and missing EXOKAY
  reported as errors.
- Murphi models of the shootdown protocol (`model/`), run by `make model`.

## Building and testing

The test command is:

```
make ci
```

`.ci/run` installs what is missing, runs `make ci` and prints the tally.
Other targets:

| Target       | What it runs                                                        |
|--------------|---------------------------------------------------------------------|
| `lint`       | Verilator `-Wall` and slang on the default and smallest builds      |
| `elab`       | Yosys reads the default build: no latch, loop, undriven or multiply driven net |
| `test`       | unit tests and top-level tests                                      |
| `mutants`    | every row of `dv/mutants/table.tsv` (deliberate test bugs)          |
| `model`      | both Murphi models with rumur (outside CI)                          |
| `timing-l1`  | Yosys synthesis of the L1 TLB to ASAP7 and setup timing at the slow corner (outside CI) |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, and rumur
for the models.

## Measured results

The figures below were printed by the top-level tests of `make test`
(target names `top-<build>-<test>`), on the default build unless stated.

| Figure | Requirement | Measured | Target that measured it |
|--------|-------------|----------|-------------------------|
| L1 hit latency | 1 cycle, every cycle | 1 cycle on all 63,189 hits; every hitting port accepted a lookup in at least 1999 of 2000 cycles | `top-default-measure_l1_hit` |
| L2 hit, idle crossbar | exactly 6 cycles | 6 cycles in 24 of 24 samples (default and 3 slices) | `top-default-measure_l2_hit`, `top-slices3-measure_l2_hit` |
| L2 hit under full contention, miss holding its credit | at most 40 cycles | worst 36 (default, 4,668 samples), 34 (3 slices, 4,050 samples) | `top-default-measure_l2_hit`, `top-slices3-measure_l2_hit` |
| L2 hit under full contention, general case | at most 40 x (n + 1) cycles | worst 125 (default and 3 slices); no sample above the bound | `top-default-measure_l2_hit`, `top-slices3-measure_l2_hit` |
| L1 TLB setup slack, ASAP7 slow corner (WC), 2.5 ns, port delays of the interface, before placement | no negative slack | +79.9 ps worst, 60,964 cells, 8,446 um2 | `timing-l1` |
| Murphi message model | no error, no deadlock | 5,495,242 states, no error | `make model` |
| Murphi slice pipeline model | no error, no deadlock | 589,389 states, no error | `make model` |

## Known issues

Features not yet built:

- Shootdown ring, walk epochs and the slice invalidation engine. The fence
  ports never accept a fence, so `top-default-fence_shootdown` fails and is
  listed in `dv/tests/known_failures.txt`. The second invariant of the
  scoreboard is armed only in that test. The directed tests that the Murphi
  models produced (`ring_miss_sent_behind_fence`,
  `ring_walk_result_after_retire`, `ring_ad_write_after_ack`,
  `ring_superpage_va_fence_other_page`, `ring_walk_cache_insert_race`,
  `ring_slice_done_after_clear`, `l1_miss_sent_in_arrival_cycle`,
  `slice_walk_result_in_arrival_cycle`, `l1_drain_in_arrival_cycle`; the
  tenth, `slice_fill_in_read_cycle`, is exercised by the fill-forwarding cases
  of `unit-l2`) and the
  ring tests of design review rows R2, R3, R6, R7, R9, S1, S4 and S6 are not
  written yet. No test has an invalidation arriving in the same cycle as a
  walk's last PTE.
- Register block. Every APB access completes with `PSLVERR`, `fault_irq`
  stays low, the reset values of the enables and of the A/D retry limit (16)
  are used, and the retry-limit event is not logged. No test drives APB,
  disables hardware A/D or the L2 at the top level, or reads the fault log.
  No C register header exists yet.
- Walk caches, so warm two-stage misses still read every level.
- Coverage, formal proofs and the Spike cross-check are not set up.
- Mutant rows exist only for the five units that are built (15 of 30).

Requirement conflicts and open points:

- The 40-cycle L2-hit bound holds only for a miss whose L1 has no other
  request waiting for the same slice. With one lookup per slice per cycle the
  second to fourth miss of one L1 at one slice can wait longer, and the
  specification states a general bound of 40 cycles per earlier waiting
  request of that L1.
- Timing has been checked for the L1 TLB alone, before placement, setup only
  at the slow corner, with ideal clocks and no wire load. No synthesis or
  timing run of the other units or of the whole block has been made, and no
  layout.
- The top-level tests are compiled at `-O0` to keep the build time of the
  default build down. `.ci/run` still takes about 16 minutes on this machine,
  above the ten minutes aimed at.
