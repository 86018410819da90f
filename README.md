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
   | crw_mnt   reset walk, range, set/way and flush commands, scrubber     |
   | crw_atom  atomic ALU and partial-write merge, 4-line merge buffer     |
   +----------------------------------------------------------------------+
        |
   8 AXI4 256-bit memory masters
```

## Features

The following features are in the RTL and run at the top level.

| Unit | Function |
|---|---|
| crw_xbar | 16 core ports and 2 I/O bridge ports to 8 slices, credits on every channel, two register stages per direction, no head-of-line blocking on REQ or DAT, both DAT offers of a slice granted in one cycle at two outputs, log-depth round-robin arbiters, multicast snoops held in one slot per tracker and delivered to each core as its credit allows, core-to-core DAT, retry manager with round-robin grants, and the snoops, Retries, Grants and reservations of a snoop-disabled core released |
| crw_trk | 8 writeback, 4 victim, 4 I/O and 32 general trackers, line CAM with same-line queueing in arrival order, speculative issue with CAM kill, retry and reserved grants, way locks, 8 CompAck-wait entries, victim trackers ordered after passed and ahead of unpassed trackers of their line |
| crw_pipe | one pass every two cycles, LLC and filter set interlocks, slots A and B with corrections first, abort and replay with error actions, the read, upgrade, WriteBack, EvictClean, ReadOnce, WriteUnique, Atomic and maintenance flows with snoops, fills offered in the cycle after their last beat |
| crw_tag | 2,048 x 16 tags under SECDED, RRPV and hint under parity, dirty shadow, 2-bit RRIP with the private-resident hint following filter presence, 8 partition way masks and allocation policies from the registers |
| crw_sf | 4,096 x 16 entries per slice, presence and owner under parity, tag under SECDED, safe form after a parity error, fewest-sharers victim with back-invalidation through the victim pool |
| crw_snp | one multicast snoop per pass, answers and dirty data collected per tracker, direct forwarding with the copy rule, crossings with WriteBack and EvictClean, 4,096-cycle timeout with snoop-disable, unexpected and disabled-core messages logged and dropped, every protocol error counted |
| crw_dat | four one-port banks of SECDED(72,64) rows with majority-read poison, correct-and-write-back, ingress line buffer, six-line CompData egress |
| crw_mem | AXI4 master, two-beat INCR bursts, one ID per transaction, read-after-write and write-after-write holds, poison in WUSER and RUSER, read errors turned into poison |
| Line buffers | SECDED on the ingress, memory read and memory write buffers, with their errors logged |
| Error records | one error queue (crw_err_queue) shared by the tag and filter sources, tag errors logged with their address |
| crw_ras | APB4 register map, per-slice error records and counters, thresholds, interrupt, SNP_DISABLE, partition and I/O partition registers, maintenance command registers |
| crw_io | AXI4 slave per I/O port, INCR, WRAP and FIXED bursts of 1 to 256 beats and narrow sizes split into line requests, two requests per slice, read reorder buffer, same-ID write order |
| crw_atom | 32- and 64-bit atomic ALU in two stages and the partial-write merge, fed from each slice's four-entry merge buffer (crw_dat_mbuf) after the home holds the line uniquely |
| crw_mnt | clean, invalidate and clean-and-invalidate by range and by set and way, a flush that walks the filter and then the LLC, and a patrol scrubber at the SCRUB_INTERVAL rate, all through the victim pool |

The protocol, ports, registers and errors are specified in
doc/interface.rst, the microarchitecture in doc/architecture.rst, the plan
review in doc/design_review.rst, the protocol models in doc/models.rst, and
the testbenches, proofs, mutants and cover points in doc/verification.rst.
The register map for software is include/crw_regs.h.

## Use

The test command is `make lint test elab formal`, which `.ci/run` runs after
installing what it uses.

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the simulation, synthesis and slice layout builds |
| `make test` | unit testbenches (dv/unit) and top-level tests (dv/tests) |
| `make elab` | Yosys (read_slang) elaborates the full and small builds and fails on latches, loops, undriven or multiply driven nets |
| `make formal` | SymbiYosys proofs of the FIFO, arbiter, credit loop and SECDED code, and Verilator runs of the same properties |
| `make coverage` | functional cover points of the top-level tests, merged over the passing tests (outside CI) |
| `make mutants` | thirty one-line RTL faults, each applied to a copy and run against its unit testbench (outside CI) |
| `make model` | rumur models of the protocol and the slice pipeline (outside CI) |
| `make synth`, `make floorplan` | ASAP7 flow (outside CI), on crw_hn at full size by default or, with `SYNTH_TOP=layout`, `slice` or `xbar`, on one slice at layout sizes, one full-size slice or the crossbar |

## Results

The following figures were measured by the make target named, on this tree
unless the note below the table says otherwise.

| Figure | Required | Measured | Target |
|---|---|---|---|
| Unloaded read hit, REQ valid to first CompData beat at the core port | at most 18 cycles | 13 cycles | `make test` (perf_hit_latency) |
| Snooped dirty forward, request to first beat at the requester, owner's delay excluded | at most 30 cycles | 12 cycles | `make test` (snoop_dirty_forward_latency) |
| 16 requesters with 8 LLC read hits outstanding each | at least 3.6 lines per cycle | 3.791 lines per cycle | `make test` (perf_hit_throughput) |
| Miss streaming into one slice | one request every two cycles with 24 or more reads in flight | 0.500 requests per cycle, 24.5 reads in flight on average, 25 at most | `make test` (perf_miss_stream) |
| Error injection, 200,000 cycles: flips at 1 per 2,000 tag and data accesses and 1 per 10,000 filter lookups | no mismatch, every error logged, at least 80% of the clean run | passed, 322 tag, 182 data and 56 filter flips, 1.6646 against 1.6635 lines per cycle (100.1%) | `make test` (error_injection_target, error_injection_clean) |
| Crossbar DAT, 8 slices to 16 cores | at least 3.6 lines per cycle | 3.980 lines per cycle | `make test` (xbar dat_throughput) |
| Snoop traffic of 15 cores while one core withholds SNP credits, and after it is disabled | | 201 and 203 cycles | `make test` (snoop_stalled_core_disable) |
| Proofs of the common blocks, and the same properties in Verilator | every check passes | 24 of 24 | `make formal` |
| One-line RTL mutants against the unit testbenches | every mutant killed, at most two waived | 22 of 30 killed, 8 survived | `make mutants` |
| One slice at layout sizes, synthesis, WC, 2,500 ps, after gate sizing, no wire delay | 0 ps or more | +269 ps, 346,956 cells, 95 macros, stock memory limit | `make synth SYNTH_TOP=layout` |
| Protocol model, 3 caches, 2 lines, one-entry filter (two runs) | no violation, under five minutes each | no violation; 315,738 states in 29 s and 781,615 states in 100 s | `make model` |
| Pipeline model of one slice (two runs) | no violation, under five minutes each | no violation; 2,639,395 states in 58 s and 452,668 states in 54 s | `make model` |
| CI, `make lint test elab formal` in `.ci/run` on a clean clone | about ten minutes | 1,187 s (19 min 47 s) on eight cores, with one synthesis running beside it; 104 top-level tests passed and 8 listed failures | `.ci/run` |

The layout synthesis was run on the RTL with the egress FIFO behind its
wrapper, before the crossbar's arbiter and credit changes and before the
atomic, I/O and maintenance flows were added to the slice. Its cells by unit
are crw_dat 91,424 (egress FIFO 26,142, ingress buffer 23,107, correction
queue 11,017), crw_trk 74,986, crw_sf 41,808, crw_snp 40,287, crw_pipe
25,278, crw_tag 24,482, the memory read engine 24,320 and the memory write
engine 22,177, and its deepest path (44 levels, +282 ps) runs from the
tracker's issue pick into the pipeline. `make pnr` will take the layout
slice unit by unit from the one config and SDC (doc/architecture.rst,
section 8.4). The protocol and pipeline model figures are from the models'
last runs, which were not repeated on this tree.

## Known issues

Each line gives an item and its reason.

- ras_mem_errors fails: ERR_SYND of the memory write error record reads 0x03 where the test expects 0x83. Not yet diagnosed.
- ras_snp_disable fails: at read-back a core receives a line unpoisoned although its owner was snoop-disabled while holding it M. Not yet diagnosed.
- snoop_timeout_outstanding fails: the retry pools are whole again after the timeout, but lines of two other cores are delivered poisoned where no error was injected, and the read-back then hangs on the stalled core. Not yet diagnosed.
- scrub_filter_parity fails: no broadcast SnpInvalidate is seen after the scrubber finds a filter parity error. Not yet diagnosed; its check may run before rule 2 allows the snoops.
- model_aborted_pass_parity_rewrite fails because it checks for the broadcast of the safe-form entry before rule 2 allows it (the broadcast follows 14 cycles later). The test has to wait for the CompAck.
- atomic_memory_result fails: after an atomic that missed the LLC, memory still holds the old version of the line where the test expects the result. Not yet diagnosed.
- io_many_ids_slow_memory (121 write bursts against at least 200) and io_read_atomic_race (405 R beats checked against at least 500) complete less I/O traffic than they expect. Neither has been diagnosed, and the bridges' rate against slow memory has not been measured.
- The unit tests pipe hit_stream_egr4 (a sizing run with a four-line egress, which records why the design uses six) and trk basic_mix (its profile now offers too few speculative passes, because atomics take three passes) are listed as expected failures of their units.
- The full-size synthesis of crw_hn has not completed. The run of this session on the tree before the new flows ran two Yosys copies (a job-server fault in `syn/run_flow.sh`, now fixed) and was killed by the out-of-memory killer at 1 h 17 min. A new run on this tree was started in the background and had not finished when this tree was committed.
- The crossbar was restructured (both DAT offers of a slice may win at two outputs, log-depth arbiters, one data mux per output) and its synthesis has not been re-run. The last figure, before the restructure, was -852 ps with 1,481,125 cells.
- crw_snp (40,287 cells) and crw_trk (74,986 cells) are past the 40,000-cell limit of one layout run and have to be split in the RTL or reduced at layout size before `make pnr`. `make pnr` and the gate-level test have not been run.
- The egress FIFO is 26,142 cells of flops behind its wrapper, because a register-file macro would need a prefetch stage. The filter error queue, the correction queue, the memory read engine's line table, the memory write beat FIFO and the ingress buffer's byte enables and poison are still flop arrays that belong behind RAM wrappers.
- The fill path now reaches the tracker's CompAck-wait move and the DAT link in the cycle of the pipe's fill decision, and the retry manager gained 16-way sums. Neither has been timed.
- CI took 19 min 47 s against the aim of ten minutes. The Verilator model of the top level is about 200 MB of C++, most of it the slice class (the tracker and the data unit), and its build is the long pole.
- Eight of the 30 mutants survive their unit testbenches (doc/verification.rst, section 4.2), and none has a new test or an equivalence proof yet.
- Every unit now runs at the top level, but CI runs `make formal` and not yet `make coverage` or `make mutants`. `make coverage` has not been run over the test list, and RTL line and branch coverage is not measured. The mutants are drawn only from RTL that a unit testbench covers and run against unit testbenches (doc/verification.rst, section 4).
- crw_trk (1,380 lines) and crw_pipe (1,213 lines) are past the split guideline of about 600 lines of logic.
- An atomic takes three pipeline passes, and each slice holds at most four atomics or partial writes between DBID and placement, so atomics to different lines reach about one per six cycles per slice rather than the pass rate. An atomic's one-beat CompData waits for a cycle with no hit or fill push, with no bound under constant traffic.
- An atomic or partial write whose old line comes from a snoop is not poisoned by a possibly dirty tag double-bit error found in its filter pass. A misaligned or undefined atomic that is retried and resent logs its protocol error twice (both found by reasoning).
- The ReadOnce row for an unknown filter entry writes every core present after SnpClean, which can re-add a core that an earlier pass invalidated, as the RS5 row did before HN-R18.
- Protocol errors that arrive faster than one per cycle in one slice are all counted but reach the registers later than the 32 cycles of section 7.8. A disabled core's spare reservations are given back one per cycle, so more than about 14 Grants of one pool at one slice are released later than the 16 cycles of section 8.3. A request with `granted` set that finds no reservation is not logged as protocol error code 5 (found by reading).
- A flush under traffic from all 16 cores takes about 71,000 cycles, and a flush cannot complete in a build with a one-tracker victim pool. Data-array errors found by the scrubber are logged without an address.
- The I/O reference takes the first order of commuting atomics or I/O writes that a delivery matches, so a later CompData that shows the other order is reported as a wrong old value. Identical atomics are paired exactly.
- A CompAck is matched by requester and transaction ID, so a CompAck delayed behind a reuse of the same ID could match the newer request. The requester rules forbid the reuse before CompAck is sent, and no test exercises a violation.
- The line-buffer error queues cover the slice's read pattern only, and a faster error stream would overflow them (caught by a simulation assertion). No test injects line-buffer errors.
- crw_sf repeats the row read and write-back shape of crw_tag, which should become one piece of code.
- The combinational decision modules (crw_pipe_dec, crw_pipe_coh, crw_pipe_coh_io and crw_mnt_dec) carry no assertions of their own. The egress FIFO repeats the pointer logic of crw_fifo around its RAM wrapper.
- The memory model has fixed latency plus backpressure and no per-read random latency. No test checks that SCRUB_INTERVAL values below 16 act as 16, and no test scrubs a filter-tag single-bit error.
