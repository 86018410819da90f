# Crewel-HN

Crewel-HN is the coherent home node of a 16-core server die. It decides
coherence for every cacheable line, holds a 16 MiB non-inclusive last-level
cache in eight address-hashed slices, and reaches memory through eight AXI4
masters. The RTL is SystemVerilog, written for one 400 MHz clock on ASAP7.

```
   16 core ports: REQ, RSP, DAT in / SNP, RSP, DAT out     2 AXI4 slaves     APB4, irq
        |                                                        |                |
        |                                                  crw_io x2          crw_ras
   +------------------------------ crw_xbar ------------------------------+       |
   | slice hash on REQ, routing by target, shared buffers, retry manager, |       |
   | one snoop slot per tracker and per-core snoop delivery               |       |
   +----------------------------------------------------------------------+       |
        |  one REQ / RSP / DAT / SNP link per slice                               |
   +---------------------------- crw_slice x8 ----------------------------+-------+
   | crw_trk   48 trackers, line CAM, pools, way locks, CompAck-wait       |
   | crw_pipe  home pipeline P0..P8, interlocks, slots A and B, decisions  |
   | crw_tag   LLC tags 2048 x 16, RRIP with hint, way masks, SECDED       |
   | crw_sf    snoop filter 4096 x 16, presence, owner, parity, victims    |
   | crw_snp   multicast snoops, answer collection, timeout                |
   | crw_dat   2 MiB data array, 4 banks, SECDED, poison, line buffers     |
   | crw_mem   AXI4 master, 32 reads, 16 writes, write-buffer CAM          |
   | crw_mnt   reset-time walk of the tag and filter sets                  |
   +----------------------------------------------------------------------+
        |
   8 AXI4 256-bit memory masters
```

## Features

The following features are in the RTL and run at the top level.

| Unit | Function |
|---|---|
| crw_xbar | 16 core ports and 2 I/O bridge ports to 8 slices, credits on every channel, two register stages per direction, no head-of-line blocking on REQ or DAT, multicast snoops held in one slot per tracker and delivered to each core as its credit allows, core-to-core DAT, retry manager with round-robin grants |
| crw_trk | 8 writeback, 4 victim, 4 I/O and 32 general trackers, line CAM with same-line queueing in arrival order, speculative issue with CAM kill, retry and reserved grants, way locks, 8 CompAck-wait entries, victim trackers ordered after passed and ahead of unpassed trackers of their line |
| crw_pipe | one pass every two cycles, LLC and filter set interlocks, slots A and B with corrections first, abort and replay with error actions, the read, upgrade, WriteBack and EvictClean flows with snoops |
| crw_tag | 2,048 x 16 tags under SECDED, RRPV and hint under parity, dirty shadow, 2-bit RRIP with the private-resident hint following filter presence, 8 partition way masks and allocation policies from the registers |
| crw_sf | 4,096 x 16 entries per slice, presence and owner under parity, tag under SECDED, safe form after a parity error, fewest-sharers victim with back-invalidation through the victim pool |
| crw_snp | one multicast snoop per pass, answers and dirty data collected per tracker, direct forwarding with the copy rule, crossings with WriteBack and EvictClean, 4,096-cycle timeout with snoop-disable, unexpected and disabled-core messages logged and dropped |
| crw_dat | four one-port banks of SECDED(72,64) rows with majority-read poison, correct-and-write-back, ingress line buffer, six-line CompData egress |
| crw_mem | AXI4 master, two-beat INCR bursts, one ID per transaction, read-after-write and write-after-write holds, poison in WUSER and RUSER, read errors turned into poison |
| Line buffers | SECDED on the ingress, memory read and memory write buffers, with their errors logged |
| crw_ras | APB4 register map, per-slice error records and counters, thresholds, interrupt, SNP_DISABLE, partition and I/O partition registers, maintenance command registers |
| crw_io | AXI4 slave per I/O port, INCR, WRAP and FIXED bursts of 1 to 256 beats and narrow sizes split into line requests, two requests per slice, read reorder buffer, same-ID write order |
| crw_atom | 32- and 64-bit atomic ALU in two stages and the partial-write merge (unit only, see the known issues) |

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
| `make synth`, `make floorplan` | ASAP7 flow (outside CI), on crw_hn at full size by default or, with `SYNTH_TOP=layout`, `slice` or `xbar`, on one slice at layout sizes, one full-size slice or the crossbar |

## Results

The following figures were measured by the make target named, on this tree
unless the note below the table says otherwise.

| Figure | Required | Measured | Target |
|---|---|---|---|
| Unloaded read hit, REQ valid to first CompData beat at the core port | at most 18 cycles | 13 cycles | `make test` (perf_hit_latency) |
| Snooped dirty forward, request to first beat at the requester, owner's delay excluded | at most 30 cycles | 12 cycles | `make test` (snoop_dirty_forward_latency) |
| 16 requesters with 8 LLC read hits outstanding each | at least 3.6 lines per cycle | 3.634 lines per cycle | `make test` (perf_hit_throughput) |
| Error injection, 200,000 cycles: flips at 1 per 2,000 tag and data accesses and 1 per 10,000 filter lookups | no mismatch, every error logged, at least 80% of the clean run | passed, 319 tag, 182 data and 56 filter flips, 1.661 against 1.659 lines per cycle | `make test` (error_injection_target, error_injection_clean) |
| Miss streaming into one slice | one request every two cycles with 24 or more reads in flight | 0.485 requests per cycle, 25 reads in flight at most | `make test` (perf_miss_stream, known issue) |
| Crossbar DAT, 8 slices to 16 cores | at least 3.6 lines per cycle | 3.68 lines per cycle | `make test` (xbar dat_throughput) |
| Crossbar snoops per slice, no stall | | 1.000 per cycle | `make test` (xbar snoop_throughput) |
| Crossbar latency per direction, unloaded | | 2 cycles | `make test` (xbar latency) |
| One slice at layout sizes, synthesis, WC, 2,500 ps, after gate sizing, no wire delay | 0 ps or more | +318 ps, 222,557 cells, 91 macros | `make synth SYNTH_TOP=layout SYNTH_MEMORY_MAX_BITS=8192` |
| Crossbar alone at full size, synthesis, WC, 2,500 ps, netlist as written | 0 ps or more | -852 ps over 70 logic levels, 7,226 failing endpoints, 1,481,125 cells | `make synth SYNTH_TOP=xbar` |
| Protocol model, 3 caches, 2 lines, one-entry filter (two runs) | no violation, under five minutes each | no violation; 315,738 states in 29 s and 781,615 states in 100 s | `make model` |
| Pipeline model of one slice (two runs) | no violation, under five minutes each | no violation; 2,639,395 states in 58 s and 452,668 states in 54 s | `make model` |

The two synthesis figures were taken on the RTL before the snoop filter, the
snoop engine and the crossbar's snoop slots were added, and the layout figure
needed the flow's memory limit raised (see the known issues). The layout slice
splits its cells as follows: crw_dat 89,532, crw_trk 41,839, crw_tag 23,970,
crw_pipe 23,492, the memory read engine 21,789 and the memory write engine
19,976. Its worst path after sizing starts in the memory read engine, and its
deepest path (44 levels, +394 ps) runs from crw_pipe through crw_trk and back.
The crossbar's failing paths run from a slice's DAT input through a port's
secondary-offer arbiter and back to the other slices' DAT inputs.

## Known issues

Each line gives an item and its reason. The failing top-level tests are listed
with their reasons in dv/tests/known_issues.txt.

- The slices do not serve Atomic, ReadOnce, WriteUniqueFull or WriteUniquePtl. crw_atom is built and unit-tested but not connected in the slices, so these requests are answered with an error Comp, an Atomic returns RespErr and the I/O bridges answer every transaction SLVERR. The atomic and I/O top-level tests fail for this reason.
- Maintenance commands and the patrol scrubber (crw_mnt) are not built. Only the reset-time walk of the tag and filter sets exists, a command written to MNT_CMD never completes, and SCRUB_CTRL has no effect.
- random_shared_small_pool and random_shared_sf_conflict see a SnpInvalidate reach a core before its CompAck for the line was sent, which breaks rule 2 of the protocol. The cause has not been found.
- sf_parity_live_tracker (a required corner case) sees no broadcast SnpInvalidate of a safe-form filter entry whose line a live tracker holds. The cause has not been found.
- tag_ue_dirty (a required corner case) sees the read in the pass that found a possibly dirty tag double-bit error served unpoisoned, against the error table.
- A snoop timeout does not release the Grants reserved for the disabled core or its pending retry counts in the crossbar's retry manager, so snoop_timeout_outstanding hangs. CompAck and WriteData waits for the core do end.
- ras_ce_threshold sees a tag single-bit error logged without its address, because crw_tag_err writes every tag event with addr_valid 0 and its queue carries no tag. ras_snp_disable sees a second core gain S on a line that another core holds in M, ras_mem_errors misses an expected memory write, and snoop_read_shared_nocopy sees twice the forwards it expects. None of these three has been diagnosed.
- The RS5 row of the specification writes every core present after a parity-error broadcast, which re-adds a core that was invalidated while its CleanUnique was retried (model_parity_safe_form_then_upgrade, which also hangs). The specification has to settle the row.
- backinv_cross_writeback does not reach the crossing it is written for, because the victim's WriteBack gets its DBID before the filter eviction. backinv_cross_wb_same_line covers the crossing and passes.
- A forwarded ReadOnce can free its bridge slot before the home has seen the owner's answer, so the bridge may send a third request into a slice's two I/O trackers. It cannot occur until the slices serve ReadOnce, and the specification has to settle it.
- perf_miss_stream misses its target at 0.485 requests per cycle against 0.5. A request's round trip at the core is two to three cycles longer than 64, the most that 32 outstanding requests allow.
- pipe unit test hit_stream_egr4 runs with a four-line egress model and falls short of one pass every two cycles; it records why the design uses six lines.
- A CompAck is matched by requester and transaction ID, so a CompAck delayed behind a reuse of the same ID could match the newer request. The requester rules forbid the reuse before CompAck is sent, and no test exercises a violation.
- A core that never returns SNP credits keeps its snoops in the crossbar's slots after its snoop timeout, so those slots stay taken.
- crw_sf_err and crw_tag_err repeat the same error-record queue and lowest-way pick, crw_sf repeats the row read and write-back shape of crw_tag, and the RAM models carry two directed-flip mechanisms (one per test family). Each pair should become one piece of code.
- The protocol-error merger of a slice drops a second error on one channel while the first is waiting to leave, and a silent target of a back-invalidation poisons the line whichever core held the dirty data.
- The line-buffer error queues cover the slice's read pattern only, and a faster error stream would overflow them (caught by a simulation assertion). No test injects line-buffer errors.
- The full-size synthesis of crw_hn has not completed. The crossbar alone at full size has 1,481,125 cells and misses 2,500 ps by 852 ps through the DAT secondary-offer arbitration, so it must be restructured. Both synthesis figures were taken before the snoop filter and engine were added.
- The ASAP7 flow refuses the CompData egress line FIFO (6 lines of 838 bits, over the 4,096-bit memory limit), so `make synth` needs SYNTH_MEMORY_MAX_BITS=8192 until the egress lines move into a RAM wrapper. The tracker's request array is now declared packed.
- One slice at layout sizes has about 222,000 cells, past the 40,000-cell limit for a whole-block layout run, so `make pnr` will take the slice unit by unit from the same config and SDC. Most of the slice's cells are line storage in flops (the egress FIFO, the ingress buffer's byte enables and the correction queue) that belongs in RAM wrappers.
- `make pnr` (place and route to a clean layout at both corners) and the gate-level test have not been run.
- SymbiYosys proofs, the coverage target and the mutation target do not exist yet.
- CI (`make lint test elab`) took 34 minutes on eight cores in `.ci/run`, with another build sharing the machine for part of the run, against an aim of ten. The lint, unit and top-level builds now run side by side, and the time is mostly the Verilator build of the full design (about 15 minutes), the 200,000-cycle tests and the maintenance tests that run to their cycle watchdog.
