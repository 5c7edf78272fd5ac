# Svir-IMC

Svir-IMC is an inline memory compression and tiering controller for one DDR5
channel. It sits between the memory port of a last-level cache and a DDR5
controller, takes 64-byte host lines on a 512-bit AXI4 slave port and serves
them from DRAM through a 512-bit AXI4 master port, with APB4 registers and
one level interrupt. The RTL is SystemVerilog for one 450 MHz clock.

```
 host AXI4 ──► svr_hif ──► svr_lcmp ──► svr_mdc ─► svr_plc ──► svr_ldec locate ──► svr_msch ──► memory AXI4
   (slave)     trackers    compress     descriptor  placement   home slot, beats     queues,       (master)
               ROB, hazards             cache                                        rows, drain
                  ▲                                                    store buffer ◄── svr_lcmp
                  └──────────────── svr_ldec decode ◄──────────────── read returns ◄───┘
 APB4 ──► svr_csr ──► region table, partition and scheduler configuration, error log, counters
 irq  ◄──┘
```

## Features

| Feature | State |
|---|---|
| Host AXI4 slave: INCR, WRAP, FIXED bursts, narrow sizes, strobes, 8-bit IDs with per-ID reordering | see results |
| Bypass regions | see results |
| Compress-in-place regions: per-line compression, descriptor cache, read-merge of partial writes | see results |
| Tiered regions, allocator, tiering, repack, regulator | not built; specified in `doc/interface.rst` section 12 |

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL, one folder a unit, `.f` file lists (`rtl/svr_imc.f` is the design, `rtl/svr_chk.f` the bound checkers) |
| `include/` | register header for software (`svr_regs.h`) and its SystemVerilog twin |
| `dv/` | C reference model (`dv/model`), top-level testbench (`dv/tb`), unit testbenches, mutant table |
| `doc/` | `interface.rst` (ports, registers, ordering, formats), `microarchitecture.rst`, `design_review.rst`, `protocol_models.rst` |
| `model/` | Murphi models of page moves |
| `syn/` | OpenROAD flow configuration and constraints for ASAP7 |

## Use

The test command, which CI runs through `.ci/run`:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on the design and its
checkers), `make test` (every unit and top-level test, closing with a
`N passed, N failed` line), `make elab` (Yosys elaboration with no latch,
loop, undriven or multiply driven net) and `make mutants`. Other targets
run outside CI: `make model` (rumur, installed from Debian by the target),
`make synth` (the flow's synthesis of the whole design and setup timing at
the slow corner).

## Results

Filled from the runs named below.

## Known issues

See the list below; each line names a missing feature, a failing test or a
missed target with its reason.
