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
| Downstream scheduler: 128 read and 64 write entries, same-row runs, watermark drain, read-after-write forwarding, per-partition write-queue share | built and tested |
| Registers: staged region commit, partition configuration, error log, interrupt, flush and page-clear commands, per-partition counters | built and tested |
| Tiered regions, allocator, tiering, repack, regulator | not built; specified in `doc/interface.rst` section 12 |

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL, one folder a unit, `.f` file lists (`rtl/svr_imc.f` is the design, `rtl/svr_chk.f` the bound checkers) |
| `include/` | register header for software (`svr_regs.h`) and its SystemVerilog twin (`svr_regs.svh`) |
| `dv/` | C reference model (`dv/model`), top-level testbench (`dv/tb`, `dv/common`), unit testbenches, mutant table (`dv/mutants`), known failures |
| `doc/` | `interface.rst` (ports, registers, ordering, formats, errors), `microarchitecture.rst`, `design_review.rst`, `protocol_models.rst`, `formal.rst`, `physical.rst` |
| `model/` | Murphi models of page moves and of the descriptor pipeline |
| `formal/` | SymbiYosys proof of the host port's hazard ordering |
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
| Random 64-byte reads, bypass, 80 cycles downstream | 1.000 lines per cycle, 117 cycles AR to R | at least 0.9 | `make test-tb_throughput` |
| Random 64-byte reads, compress in place, descriptors cached | 1.000 lines per cycle, 112.9 cycles average AR to R | at least 0.9 | `make test-tb_throughput` |
| Reads of three partitions while a fourth streams slow writes | 99.1% of their rate with it idle | at least 95% | `make test-tb_wq_share` |
| Descriptor updates, writes to one page | 1.000 per cycle | 1 per cycle | `make test-mdc_update_rate` |
| Compressor | 1 line per ready cycle, 3 cycles | 1 line per cycle, 3 stages | `make test-lcmp_backpressure` |
| Scheduler row hits against first come, first served | 0.79 against 0.25 | \- | `make test-msch_runs` |
| Scheduler read issue on a read stream | 1.000 per cycle | 1 per cycle | `make test-msch_stream` |
| Page-move message model | 5,617,010 states, passes; copy without the DR-2 fix fails | \- | `make model` |
| Descriptor pipeline model | 1,636,541 states, passes; copy without the drain guard fails | \- | `make model` |
| Hazard ordering of the host port | proved unbounded (abc pdr) at 2 read and 2 write trackers; planted faults fail | \- | `make formal` |
| Mutants | 30 drawn, 28 killed, 2 waived with reasons | survivors tested or waived, at most 2 waived | `make mutants` |

The design is far past 40,000 cells, so `make pnr` takes it unit by unit at
full size from one configuration and one constraint file (`syn/config.mk`,
`syn/constraint.sdc`), on ASAP7 at 2,222 ps. The following table gives what
was reached in this release (`make pnr`; details in `doc/physical.rst`).
No unit passes every check yet.

| Unit | Cells | Reached | Worst setup WC / BC (ps) | Worst hold WC / BC (ps) |
|---|---|---|---|---|
| svr_lcmp | 19,459 | routed, every net, 0 DRC | 617.05 / 882.13 | 33.00 / -2.90 |
| svr_csr | 59,986 | global route | 4.98 | 0.16 |
| svr_ldec | 39,719, 37 macros | placement; stopped in clock tree synthesis | 281.87 | -61.10 before CTS |
| svr_mdc, svr_hif, svr_msch | 127,188 / 247,416 / 215,216 | synthesis only | \- | \- |

## Known issues

Each line names a missing feature, a failing check or a missed target, and
its reason.

- Tiered mode and the units behind it (allocator, tiering, repack, regulator)
  are not built. A region commit in tiered mode is refused as a command
  error, the free-range push command is refused, and the partition token,
  frame and chunk registers and the tiering and pool registers are stored
  with no effect. The counters of background lines, frames and chunks read
  zero. Until the regulator exists, every partition is granted at in-share
  priority.
- The isolation target and the compressed-tier latency target apply to
  tiered mode and are not measured. The allocator proofs and the regulator's
  minimum-grant proof are not written.
- The coverage stage (90% of lines and branches) is not run yet.
- The hazard-ordering proof covers `svr_hif_haz` alone at reduced size, under
  assumptions about `svr_hif` that are not themselves proved; its release
  and retire bounds are proved only at that size (`doc/formal.rst`).
- `make synth` of the whole design was not completed in this release, so
  timing is known only per unit (`doc/physical.rst`).
- `make pnr` fails: `svr_lcmp` misses hold at the fast corner by 2.9 ps
  after two attempts; `svr_ldec` misses hold by 160 ps at its RAM write
  ports, which take unit inputs without a flop between, and stopped in clock
  tree synthesis after two attempts; `svr_csr` stopped in detailed routing
  for time and memory; `svr_mdc`, `svr_hif` and `svr_msch` were only
  synthesized. The gate-level test of the synthesized netlist is not run.
- Read latency in a bypass region is 117 cycles at 80 cycles downstream,
  against about 95 in the plan's budget. Admission to dispatch in `svr_hif`
  takes 11 cycles. The throughput target is met.
- A write burst of more than one beat needs a write-tracker maximum of at
  least 2, because the burst keeps its first line's tracker until B. The
  reserved-minimum check at admission lags a cycle, so admission can stop
  one read or two write trackers early.
- A request held for a region commit that falls outside the new entry gets
  DECERR, but that DECERR is not written to the error log.
- A host write error is logged with partition and region 0, because the
  write context carries only the descriptor line.
- Descriptor cache: a poison whose descriptor fetch fails every time is
  retried forever and blocks poisons queued behind it; the write-back error
  handler always takes the lowest errored entry; a page clear of a
  descriptor whose set is fully pinned is retried forever. Descriptor
  updates spread over eight pages run at 0.857 per cycle and over 32 pages
  of one bank at 0.525 per cycle (`make test-mdc_update_rate`).
- Scheduler: when two queued host writes merge, the older one gets no
  response on the write-response broadcast; after the age limit the lowest
  entry index goes first rather than the oldest; a run can exceed the run
  cap by 3; the completion bound of `doc/microarchitecture.rst` section 4
  was not re-derived after the forwarding changes. A host write launch
  still beats a forward on the write-data port.
- `tb_wq_share` runs with 480 cycles of downstream latency, outside the
  conditions of the completion bound, so that test does not check the bound.
- The reference model leaves a line unknown after a region remap if it was
  written, does not check the padding bytes of a home slot, and restarts
  from DRAM after a mid-traffic reset, so writes answered before a reset are
  not checked.
- Two mutants are waived in `dv/mutants/mutants.tsv`, each with its reason
  (one equivalent by reasoning, not proved by eqy; one that only changes
  stall timing).
- `.ci/run` took 10 minutes 22 seconds on a clean clone on an 8-core
  machine, about the ten minutes it aims at; a 2-core machine takes longer,
  mostly in the Verilator builds of the top-level testbench and the mutant
  copies.
- The Murphi pipeline model takes about three minutes on eight cores and
  may pass five minutes on two cores. The message model leaves out hotness,
  multi-chunk layouts, host-write errors and region changes
  (`doc/protocol_models.rst`).
