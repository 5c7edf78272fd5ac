# Svir-IMC

Svir-IMC is an inline memory compression and tiering controller for one DDR5
channel. It sits between the memory port of a last-level cache and a DDR5
controller, takes 64-byte host lines on a 512-bit AXI4 slave port and serves
them from DRAM through a 512-bit AXI4 master port, with APB4 registers and
one level interrupt. The RTL is SystemVerilog for one 450 MHz clock.

```
 host AXI4 ──► svr_hif ──► svr_lcmp ──► svr_mdc ─► svr_plc ──► svr_ldec locate ──► svr_msch ──► memory AXI4
   (slave)     trackers,   compress,    descriptor  placement   home slot, beats   queues, rows,   (master)
               ROB,        store        cache                        │             drain, forward
               hazards     buffer ─────────────────────────────────► │                  │
                  ▲                                                                     │
                  └───────────────── svr_ldec decode ◄──────────── read returns ◄───────┘
 APB4 ──► svr_csr ──► region table, partition and scheduler configuration, commands, error log, counters
 irq  ◄──┘
```

## Features

The following table lists what this release does.

| Feature | State |
|---|---|
| Host AXI4 slave: INCR, WRAP and FIXED bursts, narrow sizes, strobes, 8-bit IDs with per-ID reordering, 128 read and 64 write trackers with per-partition minimum and maximum | built and tested |
| Same-line hazard ordering, read-merge of partial writes | built and tested |
| Bypass regions | built and tested |
| Compress-in-place regions: per-line compression (zero, repeat, six base-plus-delta forms), 1,024-descriptor 8-way non-blocking cache with write-back | built and tested |
| Downstream scheduler: 128 read and 64 write entries in five client lanes, same-row runs, watermark drain, read-after-write forwarding, per-partition write-queue share, in-share, excess and background priorities | built and tested |
| Tiered regions: uncompressed and compressed tiers, inflation slots, first-write frame allocation, hotness, page clear | built, unit-tested; some top-level tests fail (known issues) |
| Allocator: frame and chunk pools with 17 free lists each, DRAM stacks with on-chip tops, quotas, reservations, move headroom, chunk halves, free-range push, sync | built, unit-tested, bounded proof |
| Page moves: lock, copy, dirty recopy, commit and abort in the descriptor cache, one copy engine each in `svr_tier` (promotion, demotion) and `svr_rpk` (repack) | built, unit-tested; some top-level tests fail (known issues) |
| Tiering: per-partition sweep rings in DRAM, clock sweep with watermarks and forced laps, promotion queue | built, unit-tested |
| Regulator: host and background token buckets per partition, hard and work-conserving modes | built, unit-tested, minimum-grant proof |
| Registers: staged region commit, partition, pool and tiering configuration, error log, interrupt, flush, page-clear, free-range push and sync commands, per-partition counters | built and tested |

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL, one folder a unit, `.f` file lists (`rtl/svr_imc.f` is the design, `rtl/svr_chk.f` the bound checkers) |
| `include/` | register header for software (`svr_regs.h`) and its SystemVerilog twin (`svr_regs.svh`) |
| `dv/` | C reference model (`dv/model`), top-level testbench (`dv/tb`, `dv/common`), unit testbenches, mutant table (`dv/mutants`), known failures |
| `doc/` | `interface.rst` (ports, registers, ordering, formats, errors), `microarchitecture.rst` with the unit documents `alloc.rst`, `move.rst`, `tier.rst`, `qos.rst`, `mdc_tiered.rst`, `design_review.rst`, `protocol_models.rst`, `formal.rst`, `physical.rst` |
| `model/` | Murphi models of page moves and of the descriptor pipeline |
| `formal/` | SymbiYosys proofs: host-port hazard ordering, allocator ownership and conservation, regulator minimum grant |
| `syn/` | OpenROAD flow configuration and constraints for ASAP7 |

## Use

The test command, which CI runs through `.ci/run`:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on the design and its
checkers), `make test` (every unit and top-level test on fixed seeds, with
assertions on and random initial state, closing with a `N passed, N failed`
line), `make elab` (Yosys elaboration with no latch, loop, undriven or
multiply driven net) and `make mutants` (the drawn one-line faults of every
unit whose tests passed). Targets outside CI: `make model` (rumur, installed
from Debian by the target), `make formal`, `make synth` (the flow's synthesis
of the whole design and setup timing at the slow corner) and `make pnr`
(place and route unit by unit).

## Results

The following table gives the measured results, each with the make target
that measured it.

| Item | Result | Target | Measured by |
|---|---|---|---|
| Random 64-byte reads, bypass, 80 cycles downstream | 1.000 lines per cycle, 115 cycles AR to R | at least 0.9 | `make test-tb_throughput` |
| Random 64-byte reads, compress in place, descriptors cached | 1.000 lines per cycle, 110.9 cycles average AR to R | at least 0.9 | `make test-tb_throughput` |
| Reads of three partitions while a fourth streams slow writes | 99.3% of their rate with it idle | at least 95% | `make test-tb_wq_share` |
| Isolation: worst 10,000-cycle window of 15 partitions against their minimum share, partition 0 streaming into a tiered region | at least 100.7% of the minimum for every partition | at least 95% | `make test-tb_qos_isolation` |
| Isolation: 99th-percentile read latency rise of those partitions | 23% to 62% (138 cycles idle, 170 to 223 streaming); 14 of 15 miss | at most 25% | `make test-tb_qos_isolation` |
| Compressed-tier read over uncompressed-tier read, descriptor hit, one read at a time | +0 / +1 / +1 cycles maximum (one-beat, two-beat in a chunk, two-beat across chunks) | at most 8 | `make test-tb_tier_latency` |
| The same under moderate load | +20 / +21 / +22 cycles maximum | \- | `make test-tb_tier_latency` |
| Hard partition at 100 lines per 1,024 cycles | 802 lines in 8 periods | within the rate | `make test-tb_qos_change` |
| Moves with a background bucket of 40 per 1,024 cycles | one move per 4,012 to 4,216 cycles | one per 4,096 | `make test-tb_qos_bg` |
| Descriptor updates: one page, 8 pages, 512 random pages, 32 pages of one bank | 1.000, 1.000, 1.000, 0.702 per cycle | 1 per cycle | `make test-mdc_update_rate` |
| AR to dispatch in the host port | 8 cycles | \- | `make test-hif_perf` |
| Page demotion, promotion in the copy engine alone | 242 and 255 cycles | \- | `make test-move_rate` |
| Page-move message model | 5,617,010 states, passes; copy without the DR-2 fix fails | \- | `make model` |
| Descriptor pipeline model | 1,636,541 states, passes; copy without the drain guard fails | \- | `make model` |
| Hazard ordering of the host port | proved unbounded (abc pdr) at 2 read and 2 write trackers; planted faults fail | \- | `make formal` |
| Allocator ownership and conservation | bounded proof passes at depth 15 (one frame pool, 2 partitions, 2-entry lines); planted fault fails | \- | `make formal-alloc` |
| Regulator minimum grant | proved unbounded (abc pdr) at 3 partitions: a work-conserving partition with tokens and a ready request waits at most 2 dispatch slots; planted faults fail | \- | `make formal-qos` |
| Mutants | MUTANT_LINE | survivors tested or waived, at most 2 waived | `make mutants` |

SYNTH_SECTION

The design is far past 40,000 cells, so `make pnr` takes it unit by unit at
full size from one configuration and one constraint file (`syn/config.mk`,
`syn/constraint.sdc`), on ASAP7 at 2,222 ps. `make pnr` was not run in this
release; the following table gives what the previous release reached
(details in `doc/physical.rst`). No unit passes every check yet.

| Unit | Cells | Reached | Worst setup WC / BC (ps) | Worst hold WC / BC (ps) |
|---|---|---|---|---|
| svr_lcmp | 19,459 | routed, every net, 0 DRC | 617.05 / 882.13 | 33.00 / -2.90 |
| svr_csr | 59,986 | global route | 4.98 | 0.16 |
| svr_ldec | 39,719, 37 macros | placement; stopped in clock tree synthesis | 281.87 | -61.10 before CTS |
| svr_mdc, svr_hif, svr_msch | 127,188 / 247,416 / 215,216 | synthesis only | \- | \- |

## Known issues

Each line names a failing check, a missed target or a weakness, and its
reason where it is known.

- Top-level tests of tiered mode that fail, listed in `dv/known_failures.txt`
  and run in every `make test`:
  - `tb_tier_random` and `tb_tier_mode_change`: host writes stay open past
    the completion bound (20,000 cycles) while pages are moved and swept,
    a hang of parked writes whose cause is not isolated.
  - `tb_tier_promote_demote` and `tb_tier_slots_repack`: the host port's
    write-credit count underflows (assertion `a_credit_total`), and
    `tb_tier_rsv_quota_change` stops on the scheduler's matching assertion
    `a_host_write_ready`. A compressed-tier line rewritten in place across
    a beat boundary is written as two beats, which take two scheduler write
    entries and return two credits, while the host port takes one credit
    per write line. This cause was found by reading the RTL and is not yet
    confirmed by a directed test. The fix (two credits for a tiered write,
    the unused one returned with the completion or the NACK) spans
    `svr_hif` and `svr_ldec` and is not made.
  - `tb_tier_quota_park`: a first write with no frame left is not answered
    SLVERR after the forced lap.
  - `tb_tier_rsv_refuse`: a partition beside a raised reservation holds no
    frame where the test expects 10.
  - `tb_tier_free_push`: the test pushes entries to a partition's own list
    before raising its reservation, so the rebalancer moves them to the
    shared list first; the specification does not bound when rebalancing
    ends, and the test expects it done at its check.
  - `tb_tier_cx_late_write`: the demotion of the counterexample never copies
    line 63 while the memory port holds AWREADY low.
  - `tb_qos_isolation`: the 99th-percentile read latency of 14 of the 15
    partitions rises by 23% to 62% while partition 0 streams, against 25%.
  - `tb_tier_latency`: under moderate load, compressed-tier reads add up to
    22 cycles; the load of this test keeps uncompressed reads in open rows,
    so the comparison is biased, and the one-at-a-time run meets the target.
- The isolation test's partition 0 issued fewer writes than intended (its
  writes stall for long spells), so its stress is lighter than the
  requirement's case.
- The hazard-ordering proof covers `svr_hif_haz` alone at reduced size, under
  assumptions about `svr_hif` that are not themselves proved. The allocator
  proof is bounded at depth 15, too shallow to reach a stack fill or spill,
  which only simulation checks. `abc pdr` did not converge on it.
- The coverage stage (90% of lines and branches) is not run.
- `make pnr` was not run in this release. The previous release's results
  stand in the table above and its failures stand: `svr_lcmp` misses hold at
  the fast corner by 2.9 ps, `svr_ldec` stopped in clock tree synthesis (its
  RAM write ports are now registered, which was the cause), `svr_csr`
  stopped in detailed routing, and the other units were only synthesized.
  The gate-level test of the synthesized netlist is not run.
- Read latency in a bypass region is 115 cycles at 80 cycles downstream,
  against about 95 in the plan's budget. The throughput target is met.
- Unit sizes: `svr_hif` synthesizes to 238,315 cells (246,665 before),
  dominated by 384 42-bit comparators of the hazard table, which a second
  ordering port per cycle requires; `svr_msch` was 226,598 cells before its
  five lanes and was not synthesized alone afterwards. Neither was shrunk
  to what its storage explains.
- Files over the style's size: `svr_mdc.sv` (about 1,350 lines),
  `svr_alloc_pool.sv`, `svr_msch_wrq.sv`, `svr_copy.sv`,
  `svr_tier_ring.sv`, `svr_alloc_stack.sv` are not split.
- Descriptor updates to 32 pages of one bank run at 0.702 per cycle, limited
  by the one-port bank once the update buffer is full.
- Copy engines hold three scheduler write entries each, so a move writes at
  most three beats at a time; a demotion takes about 250 cycles in the
  engine's own test.
- The allocator charges stack traffic of the shared lists to partition 0 in
  `CNT_0_BG_LINES`; its error queue holds four reports per pool and drops a
  fifth (the stack still stops and counts its entries lost); every quota or
  reservation write stalls that pool for 21 cycles.
- The tiering unit runs one sweep look-up at a time; a queued promotion of a
  partition without background tokens blocks the promotions behind it; ring
  base and size may only change while the ring is empty.
- The scheduler's `AGE_MAX` may be written only while its queues are empty,
  because the age order is kept in per-client FIFOs.
- A scheduler merge answers the older host write at the merge; if the merged
  write later gets SLVERR, only the newer write's page is poisoned.
- The reference model leaves a line unknown after a region remap if it was
  written, does not check the padding bytes of a home slot, restarts from
  DRAM after a mid-traffic reset, and cannot preload compressed pages that
  software laid out, because the specification gives no way to charge such
  storage.
- Two mutants are waived in `dv/mutants/mutants.tsv`, each equivalent by
  reasoning and not proved by eqy. Four rows left the table because their
  lines are gone after this release's changes.
- `make model` was not rerun; the message model leaves out hotness,
  multi-chunk layouts, host-write errors and region changes
  (`doc/protocol_models.rst`).
- `.ci/run` took CI_TIME on a clean clone on an 8-core machine, against the
  ten minutes it aims at; a 2-core machine takes longer.
