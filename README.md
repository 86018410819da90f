# Crewel-HN

Crewel-HN is the coherent home node of a 16-core server die. It decides
coherence for every cacheable line, holds a 16 MiB non-inclusive last-level
cache in eight address-hashed slices, and reaches memory through eight AXI4
masters. The RTL is SystemVerilog, written for one 400 MHz clock on ASAP7.

```
   16 core ports: REQ, RSP, DAT in / SNP, RSP, DAT out, credits per channel
        |
   +------------------------------ crw_xbar ------------------------------+
   | slice hash on REQ, routing by target, shared buffers, retry manager  |
   +----------------------------------------------------------------------+
        |  one REQ / RSP / DAT / SNP link per slice
   +---------------------------- crw_slice x8 ----------------------------+
   | crw_trk   48 trackers, line CAM, pools, way locks, CompAck-wait       |
   | crw_pipe  home pipeline P0..P8, interlocks, slots A and B, decisions  |
   | crw_tag   LLC tags 2048 x 16, RRIP with hint, way masks, SECDED       |
   | crw_dat   2 MiB data array, 4 banks, SECDED, poison, line buffers     |
   | crw_mem   AXI4 master, 32 reads, 16 writes, write-buffer CAM          |
   | crw_mnt   reset-time walk of the tag sets                             |
   +----------------------------------------------------------------------+
        |
   8 AXI4 256-bit memory masters
```

## Features

The following features are in the RTL and run at the top level.

| Unit | Function |
|---|---|
| crw_xbar | 16 core ports and 2 I/O bridge ports to 8 slices, credits on every channel, two register stages per direction, no head-of-line blocking on REQ or DAT, multicast snoop delivery, core-to-core DAT, retry manager with round-robin grants |
| crw_trk | 8 writeback, 4 victim, 4 I/O and 32 general trackers, line CAM with same-line queueing in arrival order, speculative issue with CAM kill, retry and reserved grants, way locks, 8 CompAck-wait entries |
| crw_pipe | one pass every two cycles, LLC set interlock, slots A and B with corrections first, abort and replay with error actions, hit, miss, WriteBack and EvictClean decisions |
| crw_tag | 2,048 x 16 tags under SECDED, RRPV and hint under parity, dirty shadow, 2-bit RRIP with the hint bias, 8 partition way masks and allocation policies |
| crw_dat | four one-port banks of SECDED(72,64) rows with majority-read poison, correct-and-write-back, ingress line buffer, six-line CompData egress |
| crw_mem | AXI4 master, two-beat INCR bursts, one ID per transaction, read-after-write and write-after-write holds, poison in WUSER and RUSER, read errors turned into poison |
| Line buffers | SECDED on the ingress, memory read and memory write buffers |

The protocol, ports, registers and errors are specified in
doc/interface.rst, the microarchitecture in doc/architecture.rst, the plan
review in doc/design_review.rst, and the protocol models in doc/models.rst.
The register map for software is include/crw_regs.h.

## Use

The test command is `make lint test elab`, which `.ci/run` runs after
installing what it uses.

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the simulation, synthesis and slice layout builds |
| `make test` | unit testbenches (dv/unit) and top-level tests (dv/tests) |
| `make elab` | Yosys (read_slang) elaborates the full and small builds and fails on latches, loops, undriven or multiply driven nets |
| `make model` | rumur models of the protocol and the slice pipeline (outside CI) |
| `make synth`, `make floorplan` | ASAP7 flow on one slice at layout sizes (outside CI) |

## Results

The following figures were measured on this tree by the make target named.

| Figure | Required | Measured | Target |
|---|---|---|---|
| Unloaded read hit, REQ valid to first CompData beat at the core port | at most 18 cycles | 13 cycles | `make test` (perf_hit_latency) |
| 16 requesters with 8 LLC read hits outstanding each | at least 3.6 lines per cycle | 3.63 lines per cycle | `make test` (perf_hit_throughput) |
| Miss streaming into one slice | one request every two cycles with 24 or more reads in flight | 0.485 requests per cycle, 25 reads in flight at most | `make test` (perf_miss_stream, known issue) |
| Crossbar DAT, 8 slices to 16 cores | at least 3.6 lines per cycle | 3.68 lines per cycle | `make test` (xbar dat_throughput) |
| Crossbar latency per direction, unloaded | | 2 cycles | `make test` (xbar latency) |
| One slice at layout sizes, worst setup slack at WC after floorplan, no wire delay | 0 ps or more at 2,500 ps | +40 ps, 186,540 cells, 84 macros | `make floorplan` |
| Protocol model, 3 caches, 2 lines, one-entry filter (two runs) | no violation, under five minutes each | no violation; 315,738 states in 29 s and 781,615 states in 100 s | `make model` |
| Pipeline model of one slice (two runs) | no violation, under five minutes each | no violation; 2,639,395 states in 58 s and 452,668 states in 54 s | `make model` |

The floorplan figure was taken on an earlier state of the RTL, before the
line-buffer ECC and the miss-path changes, and with the flow's memory limit
raised on the command line (see the known issues).

## Known issues

Each line gives an item and its reason.

- Snoop filter (crw_sf) not built. Every line is treated as held by no other core, so a line must be held by one core at a time, and CleanUnique is served as ReadUnique.
- Snoop engine (crw_snp) not built. No snoop is ever sent and the 4,096-cycle snoop timeout does not exist.
- Atomics (crw_atom) not built. An Atomic request is not served.
- I/O bridges (crw_io) not built. The two AXI4 slave ports never assert a ready and give no response.
- Registers and error records (crw_ras) not built. Every APB access completes with PSLVERR, irq is 0, error events are produced by the slices but not logged, and the partition way masks and policies are held at their reset values (all ways, allocate on fill and on eviction).
- Maintenance operations and the patrol scrubber (crw_mnt) not built. Only the reset-time walk of the tag sets exists.
- Top-level tests of the flows above fail and are listed in dv/tests/known_issues.txt: snoop_read_shared_owner, snoop_read_shared_nocopy, snoop_read_unique_forward, snoop_dirty_forward_latency, snoop_upgrade_retried, wb_cross_snpshared_nocopy, backinv_cross_writeback, atomic_ops, atomic_dirty_owner, io_read_write, apb_registers, random_shared, error_injection_target (error logging and filter parity need crw_ras and crw_sf).
- perf_miss_stream misses its target at 0.485 requests per cycle against 0.5. A request's round trip at the core is two to three cycles longer than 64, the most that 32 outstanding requests allow.
- pipe unit test hit_stream_egr4 runs with a four-line egress model and falls short of one pass every two cycles; it records why the design uses six lines.
- Corrected errors in the line buffers raise no error event, because the error table has no row for them.
- A cancelled WriteData after an EvictClean DBID writes the installed way poisoned. It cannot occur until snoops exist.
- Snoops leave a slice in order, so a core without SNP credit holds back that slice's later snoops.
- A CompAck is matched by requester and transaction ID, so a CompAck delayed behind a reuse of the same ID could match the newer request. The requester rules forbid the reuse before CompAck is sent, and no test exercises a violation.
- The error event set field is 11 bits wide, one short of the filter's 4,096 sets.
- The ASAP7 flow refuses the tracker's request array (48 entries, counted as 64 rows, over the 4,096-bit memory limit), so `make synth` needs SYNTH_MEMORY_MAX_BITS=8192 until the array is declared packed.
- `make pnr` (place and route to a clean layout at both corners), the gate-level test, and `make synth` of the full-size design have not been run. One slice at layout sizes has about 186,000 cells, past the 40,000-cell limit for a whole-block layout run.
- SymbiYosys proofs, the coverage target and the mutation target do not exist yet.
- CI (`make lint test elab`) takes longer than ten minutes on eight cores, mostly the Verilator build of the full design and the two 200,000-cycle tests.
