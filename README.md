# Cluj-DFR

Cluj-DFR is a 32-port dragonfly router subsystem for an HPC accelerator node, written in SystemVerilog. One
384 MHz clock drives a router with 256-bit flits and six virtual channels per port, eight AXI endpoint engines
that restore AXI order through 512-entry tracking tables, and a management loopback port.

```
            APB4                      eight cluster AXI4 slave ports      eight cluster memory AXI4 master ports
              |                                   |                                   ^
        +-----v-----+      +----------------------v-----------------------------------+---------+
        |  cj_regs  |      | cj_endpoint x 8:  request side, tracking table, reorder buffer,   |
        +-----+-----+      |                   target side, network interface                  |
              | config     +-----------------------------+-------------------------------------+
              v                                          | ports 0..7 (terminals)
        +------------------------------------------------v-----------------------------------+
        | cj_router: input ports (two-bank buffer with bellow), lookahead route computation, |
        | VC and switch allocators, 8 x 8 tiled crossbar of 4x4 subswitches with column      |
        | buffers, credit managers, output ports                                              |
        +--------------------+----------------------------------------------+-----------------+
                             | ports 8..30 (local and global links)         | port 31 loopback
                             v                                              +--> back to port 31
```

## Status

This repository is under construction. The list below names only what is built and passes its tests; everything
else is in the known-issues list.

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang and GNU make. The test command is

```
make lint test elab
```

which is what `.ci/run` calls. `make test TESTS="<folder> ..."` runs selected tests, `make model` runs the Murphi
models (needs rumur, outside CI) and `make mutants` runs the deliberate test bugs of `dv/mutants.tsv`.

## Known issues
