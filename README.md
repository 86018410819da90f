# Crewel-HN

Crewel-HN is the coherent home node of a 16-core server die. It decides
coherence for every cacheable line, holds a 16 MiB non-inclusive last-level
cache in eight address-hashed slices, and connects to memory through eight
AXI4 masters. The RTL is SystemVerilog, written for one 400 MHz clock on ASAP7.

```
   16 core ports (REQ, RSP, DAT in / SNP, RSP, DAT out, credits per channel)
        |
   +----------------------------- crw_xbar --------------------------------+
   | slice hash on REQ, routing by target ID, retry manager per slice      |
   +-----------------------------------------------------------------------+
        |  one REQ / RSP / DAT / SNP link per slice
   +------------------------------ crw_slice x8 ---------------------------+
   | crw_trk   48 trackers, line CAM, pools, way locks, CompAck-wait        |
   | crw_pipe  home pipeline P0..P8, interlocks, slots A and B, decisions   |
   | crw_tag   LLC tags 2048 x 16, RRIP with hint, way masks, SECDED        |
   | crw_dat   2 MiB data array, 4 banks, SECDED, poison, line buffers      |
   | crw_mem   AXI4 master, 32 reads and 16 writes, write-buffer CAM        |
   | crw_mnt   reset-time walk                                              |
   +-----------------------------------------------------------------------+
        |
   8 AXI4 256-bit memory masters
```

## Use

The test command is `make lint test elab` (what `.ci/run` runs).

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the simulation, synthesis and slice layout builds |
| `make test` | unit testbenches (dv/unit) and top-level tests (dv/tests) |
| `make elab` | Yosys (read_slang) elaborates the design and fails on latches, loops, undriven or multiply driven nets |
| `make model` | rumur models of the protocol and the slice pipeline (outside CI) |

## Known issues
