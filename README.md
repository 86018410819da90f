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
| crw_xbar | 16 core ports and 2 I/O bridge ports to 8 slices, credits on every channel, two register stages per direction, no head-of-line blocking on REQ or DAT, both DAT offers of a slice granted in one cycle at two outputs, log-depth round-robin arbiters, multicast snoops held in one slot per tracker and delivered to each core as its credit allows, core-to-core DAT, retry manager with round-robin grants, and the snoops, Retries, Grants and reservations of a snoop-disabled core released, up to four spare reservations per pool and cycle |
| crw_trk | 8 writeback, 4 victim, 4 I/O and 32 general trackers in per-entry state machines (crw_trk_entry) with the rest of each request in a table read at a registered candidate, line CAM with same-line queueing in arrival order, speculative issue with CAM kill, retry and reserved grants, way locks, 8 CompAck-wait entries, a victim pool (crw_trk_vic) ordered after passed and ahead of unpassed trackers of its line, transaction ID reuse before CompAck detected |
| crw_pipe | one pass every two cycles, LLC and filter set interlocks, slots A and B with corrections first, abort and replay with error actions, the read, upgrade, WriteBack, EvictClean, ReadOnce, WriteUnique, Atomic and maintenance flows with snoops, fills offered in the cycle after their last beat |
| crw_tag | 2,048 x 16 tags under SECDED, RRPV and hint under parity, dirty shadow, 2-bit RRIP with the private-resident hint following filter presence, 8 partition way masks and allocation policies from the registers |
| crw_sf | 4,096 x 16 entries per slice, presence and owner under parity, tag under SECDED, safe form after a parity error, fewest-sharers victim with back-invalidation through the victim pool |
| crw_snp | one multicast snoop per pass, answers and dirty data collected per tracker, direct forwarding with the copy rule, crossings with WriteBack and EvictClean, 4,096-cycle timeout with snoop-disable, unexpected and disabled-core messages logged and dropped, every protocol error counted |
| crw_dat | four one-port banks of SECDED(72,64) rows with majority-read poison, correct-and-write-back through a correction queue in a register file, ingress line buffer with its byte enables and poison in a register file and per-line valid bits, six-line CompData egress with its lines in a register file behind two prefetched line registers |
| crw_mem | AXI4 master, two-beat INCR bursts, one ID per transaction, read-after-write and write-after-write holds, poison in WUSER and RUSER, read errors turned into poison, slot line addresses in a SECDED register file, write beats sent from the write buffer through a two-beat W head |
| Line buffers | SECDED on the ingress, egress, memory read and memory write buffers and the slot table, with their errors logged and a full error queue counted as a lost-error event |
| Error records | tag and filter error records in register-file rings behind a head register, one protocol error lane per channel, tag and data-array errors logged with their address |
| crw_ras | APB4 register map, per-slice error records and counters, thresholds, interrupt, SNP_DISABLE, partition and I/O partition registers, maintenance command registers |
| crw_io | AXI4 slave per I/O port, INCR, WRAP and FIXED bursts of 1 to 256 beats and narrow sizes split into line requests, per-slice read and write line queues with a round-robin pick of the slice, two requests per slice, write lines and FIXED beats issued in burst order, read reorder buffer, same-ID write order |
| crw_atom | 32- and 64-bit atomic ALU in two stages and the partial-write merge, fed from each slice's four-entry merge buffer (crw_dat_mbuf) after the home holds the line uniquely, with the merge buffer's WriteData and lines in register files and the atomic's CompData sent from its placement pass |
| crw_mnt | clean, invalidate and clean-and-invalidate by range and by set and way, a flush that walks the filter and then the LLC, and a patrol scrubber at the SCRUB_INTERVAL rate, all through the victim pool |

The protocol, ports, registers and errors are specified in
doc/interface.rst, the microarchitecture in doc/architecture.rst, the plan
review in doc/design_review.rst, the protocol models in doc/models.rst, and
the testbenches, proofs, mutants and cover points in doc/verification.rst.
The register map for software is include/crw_regs.h.

## Use

The test command is `make lint test elab coverage formal mutants`, which
`.ci/run` runs with `make -k` after installing what it uses, so every check
runs to its end and any failure fails the run.

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the simulation, synthesis and slice layout builds |
| `make test` | unit testbenches (dv/unit) and top-level tests (dv/tests), every model built with coverage; the top-level model links one Verilator library model of crw_slice for all eight slices |
| `make elab` | Yosys (read_slang) elaborates the full and small builds and fails on latches, loops, undriven or multiply driven nets |
| `make coverage` | merges the coverage files of `make test` and checks RTL lines and branches against 90% and every cover point of the test plan; an unlisted miss fails it |
| `make formal` | SymbiYosys proofs of the FIFO, arbiter, credit loop and SECDED code, the slice checks at depth 20, and Verilator runs of the common properties |
| `make formal-slice` | the deeper slice proofs, covers and completion bound, three solvers at a time (outside CI) |
| `make mutants` | 43 one-line RTL faults, each behind a select in a copy of the unit testbench that covers its file and run against its named test |
| `make model` | rumur models of the protocol and the slice pipeline (outside CI) |
| `make synth`, `make floorplan` | ASAP7 flow (outside CI), on crw_hn at full size by default or, with `SYNTH_TOP=layout`, `slice` or `xbar`, on one slice at layout sizes, one full-size slice or the crossbar; with `PNR_UNIT=<unit>`, on one unit of the layout slice from its wrapper `syn/crw_<unit>_layout.sv` |
| `make pnr PNR_UNIT=tag`, `make gate-x PNR_UNIT=tag` | the stock flow through route on one unit of the layout slice with the routed-design checks, and the synthesized netlist of that unit run from X in Icarus (outside CI) |

## Results

The following figures were measured by the make target named, on this tree
unless the note below the table says otherwise.

| Figure | Required | Measured | Target |
|---|---|---|---|
| Unloaded read hit, REQ valid to first CompData beat at the core port | at most 18 cycles | 13 cycles | `make test` (perf_hit_latency) |
| Snooped dirty forward, request to first beat at the requester, owner's delay excluded | at most 30 cycles | 12 cycles | `make test` (snoop_dirty_forward_latency) |
| 16 requesters with 8 LLC read hits outstanding each | at least 3.6 lines per cycle | 3.791 lines per cycle with 8-beat core DAT buffers, 3.711 with the protocol's minimum of 4 | `make test` (perf_hit_throughput, perf_hit_throughput_min_dat) |
| Miss streaming into one slice | one request every two cycles with 24 or more reads in flight | 0.500 requests per cycle, 24.5 reads in flight on average, 25 at most | `make test` (perf_miss_stream) |
| Error injection, 200,000 cycles: flips at 1 per 2,000 tag and data accesses and 1 per 10,000 filter lookups | no mismatch, every error logged, at least 80% of the clean run | passed, 322 tag, 182 data and 56 filter flips, 1.6646 against 1.6635 lines per cycle (100.1%) | `make test` (error_injection_target, error_injection_clean) |
| Crossbar DAT, 8 slices to 16 cores | at least 3.6 lines per cycle | 3.980 lines per cycle | `make test` (xbar dat_throughput) |
| Snoop traffic of 15 cores while one core withholds SNP credits, and after it is disabled | | 201 and 203 cycles | `make test` (snoop_stalled_core_disable) |
| Atomics to different lines of one slice | one per pass slot, every two cycles | not met: 0.125 atomics per cycle (8.02 cycles per atomic) | `make test` (perf_atomic_stream) |
| Proofs of the common blocks, and the same properties in Verilator | every check passes | 24 of 24 | `make formal` |
| One-line RTL mutants against the unit testbenches | every mutant killed or proved, at most two waived | 43 of 43 killed, none waived, 522 s on eight jobs beside the rest of CI | `make mutants` |
| One slice at layout sizes, synthesis, WC, 2,500 ps, after gate sizing, no wire delay | 0 ps or more | not met: sizing stopped at its 100th repair iteration at -943 ps (crw_trk state), 410,054 cells, 97 macros, stock memory limit | `make synth SYNTH_TOP=layout` |
| Tag unit of the layout slice, routed, WC and BC | every net routed, no DRC, no negative setup or hold slack | not finished: detailed route stopped for memory; after global route +757 ps setup and -7.3 ps hold at BC, 42,782 cells, 4 macros | `make pnr PNR_UNIT=tag` |
| Synthesized tag unit started from X in Icarus | every control output known after reset | passed, 435 cycles | `make gate-x PNR_UNIT=tag` |
| Protocol model, 3 caches, 2 lines, one-entry filter (two runs) | no violation, under five minutes each | no violation; 315,738 states in 29 s and 781,615 states in 100 s | `make model` |
| Pipeline model of one slice (two runs) | no violation, under five minutes each | no violation; 2,639,395 states in 58 s and 452,668 states in 54 s | `make model` |
| CI, `make lint test elab formal mutants` in `.ci/run` on a clean clone | about half an hour | 1,283 s (21 min 23 s) on eight cores; 123 top-level tests passed, 5 listed failures, 0 unlisted; 43 of 43 mutants killed; formal 24 of 24 | `.ci/run` |

The layout synthesis was run on the RTL with crw_fifo on its flop wrapper and
the atomic, I/O and maintenance flows, before the last coherence, atomic and
maintenance changes. Its cells by unit are in the known issues. `make pnr`
takes the layout slice unit by unit from the one config and SDC
(doc/architecture.rst, sections 8.4 to 8.6), and so far only the tag unit has
been run. The gate-level run used the synthesized netlist of that pnr run. The
protocol and pipeline model figures are from the models' last runs, which were
not repeated on this tree.

## Known issues

Each line gives an item and its reason.

- io_many_ids_slow_memory (121 write bursts against at least 200) and io_read_atomic_race (454 R beats against at least 500) fail. The specification sets no I/O rate, and the bridges issue line requests from one candidate in acceptance order. An out-of-order pick was tried and taken back, because a FIXED write burst sends one request per beat to the same line and those must stay in order.
- perf_atomic_stream fails at 0.125 atomics per cycle against 0.5: an atomic takes three pipeline passes (filter, old-line read and placement) and one of four merge-buffer entries, so atomics to different lines do not proceed at the pass rate.
- atomic_snoop_data_tag_ue and ras_atomic_retry_log, the directed tests of two atomic fixes, have not been judged: a testbench dispatch fault, now fixed, reported them as unknown tests after they ran in the last CI run.
- The unit tests pipe hit_stream_egr4 (a sizing run with a four-line egress, which records why the design uses six) and trk basic_mix (its profile offers too few speculative passes since atomics take three passes) are listed as expected failures of their units.
- The full-size synthesis of crw_hn has not completed. A run on an earlier state of this tree mapped 261 modules in ABC in 3 h 16 min, one slice shared by all eight and then the crossbar's ports, and was stopped while mapping the crossbar's retry managers, to free the machine. There is no full-size cell count or slack, and the restructured crossbar has not been timed.
- The layout slice on the tree with the atomic, I/O and maintenance flows synthesizes to 410,054 cells with 97 macros (56 fakeram7_256x256, 15 fakeregfile_64x64, 26 fakeregfile_32x46), and its gate sizing did not finish: at its 100th repair iteration the worst setup slack was -943 ps on a path into the tracker state (crw_trk state_q), against +269 ps before those flows (`make synth SYNTH_TOP=layout`). The failing paths have not been pipelined.
- By unit that synthesis gives crw_trk 91,574, crw_dat 75,635 (egress FIFO 26,145, correction queue 11,281), crw_sf 42,546, crw_snp 39,818, crw_dat_mbuf 39,270, crw_tag 37,828, crw_pipe 28,239, the memory read engine 27,790 and the memory write engine 22,392 cells. crw_trk, crw_dat and crw_sf are past the 40,000-cell limit of one layout run and must be split in the RTL or reduced at layout size before `make pnr` can take them.
- `make pnr PNR_UNIT=tag` did not finish: detailed route was stopped at 40% of its first pass with 2,405 open violations, because it held 12.2 GB while other work needed the memory. After global route the tag unit had +757 ps setup slack and -7.3 ps hold slack at BC (11 endpoints at the tag RAM write-data pins, whose clock arrives late on one leaf net), 42,782 cells and 4 macros. No unit is closed, and the routed-design checks have not run on a routed database.
- No top-level test has been run on a netlist. One unit's netlist cannot stand in for its RTL in the top-level testbench, and a netlist of all of crw_hn has not been made. `make gate-x PNR_UNIT=tag` runs only the tag unit's reset-from-X check.
- The fill path reaches the tracker's CompAck-wait move and the DAT link in the cycle of the pipe's fill decision, and the retry manager has 16-way sums. Neither has been timed at full size.
- The egress FIFO, the correction queue, the error record queues, the memory write beat FIFO and the memory read engine's line and slot tables are flops behind crw_ram_flop, because each is read in the cycle it is addressed and is under the 4,096-bit register-file limit. The ingress buffer's byte enables and poison are reset flops outside any wrapper, because its tests read lines never written since reset.
- CI took 21 min 23 s, within the half hour that CI with coverage, formal and mutants aims at, but without coverage. The top-level Verilator model is still about 230 MB of C++, of which about 170 MB is eight copies of the crw_slice class. `--unroll-count 8` halves it but raises a combinational-loop warning at crw_xbar_snp_in.sv and has not been validated, and a hierarchical build of crw_slice is blocked by the testbench's binds into the RAM models.
- make coverage is outside CI and has not run to the end on this tree, so RTL line and branch coverage and the cover points are not measured against their targets (listed as coverage_rtl_lines, coverage_rtl_branches and coverage_cover_points).
- The mutants cover the RTL that a unit testbench builds. crw_sf and its entry decoder, victim and error files, crw_mnt_dec, crw_dat_mbuf, crw_slice with its ingress and egress, and crw_hn have no unit testbench of their own, so their share of the mutants is still to come.
- crw_trk and crw_pipe are past the split guideline of about 600 lines of logic, and crw_sf repeats the row read and write-back shape of crw_tag.
- A flush under traffic from all 16 cores took about 70,000 cycles, measured before the filter walk could take its own entry, and has not been measured since. A one-tracker victim pool no longer blocks the flush, but no testbench builds CrwCfgSmall with maintenance traffic. A safe-form filter entry left by a pass of its own line is broadcast only at the next pass into its filter set.
- A read whose filter pass finds a possibly dirty tag error and that is then forwarded leaves its tracker's owed poison bit set, so the next request on that tracker could be delivered poisoned (found by reasoning). An atomic that misses the LLC sends its CompData from the placement pass, and nothing orders that CompData after the memory write, so a reader of memory could briefly see the old line (found by reasoning).
- A ReadOnce that hits the LLC sets the private-resident hint although no core receives the line (found by reading).
- The io unit testbench passed a bridge that reordered the one-line requests of a FIXED burst, which only the top level caught.
- Protocol errors that arrive faster than one per cycle in one slice are all counted but reach the registers later than the 32 cycles of section 7.8. A disabled core's spare reservations are given back one per cycle, so more than about 14 Grants of one pool at one slice are released later than the 16 cycles of section 8.3. A request with `granted` set that finds no reservation is not logged as protocol error code 5 (found by reading).
- The I/O reference keeps the other orders of commuting atomics and I/O writes that a delivery shows applied (atomic_commuting_race saw 48 batches with several orders, 55 settled on another order by a CompData), but it takes the first set of operations its search finds and keeps only orders that end in the same line value.
- A CompAck is matched by requester and transaction ID, so a CompAck delayed behind a reuse of the same ID could match the newer request. The requester rules forbid the reuse before CompAck is sent, and no test exercises a violation.
- The line-buffer error queues cover the slice's read pattern only, and a faster error stream would overflow them (caught by a simulation assertion). No test injects line-buffer errors.
