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

RESULTS_PNR

## Known issues

KNOWN_ISSUES
