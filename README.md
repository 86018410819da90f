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
| crw_xbar | 16 core ports and 2 I/O bridge ports to 8 slices, credits on every channel, two register stages per direction, no head-of-line blocking on REQ or DAT, both DAT offers of a slice granted in one cycle at two outputs, log-depth round-robin arbiters, multicast snoops held in one slot per tracker and delivered to each core as its credit allows, core-to-core DAT, retry manager with round-robin grants and a second Grant register per slice, so two Grants to different cores can leave a slice in one cycle, every message held for a snoop-disabled core dropped on every channel and its credit returns ignored, and its reservations released, up to four spare reservations per pool and cycle |
| crw_trk | 8 writeback, 4 victim, 4 I/O and 32 general trackers in per-entry state machines (crw_trk_entry) with the rest of each request in a table read at a registered candidate, line CAM with same-line queueing in arrival order, speculative issue with CAM kill, retry and reserved grants, way locks, 8 CompAck-wait entries, a victim pool (crw_trk_vic) ordered after passed and ahead of unpassed trackers of its line, a CompAck matched exactly by the index of the entry that holds its read (a CompAck-wait entry reserved at the decision pass, or the tracker), a reuse of a transaction ID logged while a read of it has not sent its completion, every transaction of a snoop-disabled requester ended without it, a read whose forwarding owner went silent served by the home only when its CompAck does not come, and an issue pick that puts a stored entry passed over at its turn ahead of the others. Its layout units are its four parts (crw_trk_queue, crw_trk_state, crw_trk_vic, crw_trk_issue), never the whole tracker, whose wrapper is a synthesis check of the paths between them |
| crw_pipe | one pass every two cycles, LLC and filter set interlocks, slots A and B with corrections first, abort and replay with error actions, the read, upgrade, WriteBack, EvictClean, ReadOnce, WriteUnique, Atomic and maintenance flows with snoops, fills offered in the cycle after their last beat |
| crw_tag | 2,048 x 16 tags under SECDED, RRPV and hint under parity, dirty shadow, 2-bit RRIP with the private-resident hint following filter presence, 8 partition way masks and allocation policies from the registers |
| crw_sf | 4,096 x 16 entries per slice, presence and owner under parity, tag under SECDED, safe form after a parity error, fewest-sharers victim with back-invalidation through the victim pool |
| crw_snp | one multicast snoop per pass, answers and dirty data collected per tracker, direct forwarding with the copy rule, crossings with WriteBack and EvictClean, 4,096-cycle timeout with snoop-disable, unexpected and disabled-core messages logged and dropped, every protocol error counted |
| crw_dat | four one-port banks of SECDED(72,64) rows with majority-read poison, correct-and-write-back through a correction queue in a register file, ingress line buffer with its byte enables and poison in a register file and per-line valid bits, six-line CompData egress with its lines in a register file behind two prefetched line registers |
| crw_mem | AXI4 master, two-beat INCR bursts, one ID per transaction, read-after-write and write-after-write holds, poison in WUSER and RUSER, read errors turned into poison, slot line addresses in a SECDED register file, write beats sent from the write buffer through a two-beat W head |
| Line buffers | SECDED on the ingress, egress, merge, memory read and memory write buffers and the slot table, with their errors logged, and an error that finds its queue full counted past the queue |
| Error records | tag and filter error records in register-file rings behind a head register, one protocol error lane per channel, tag and data-array errors logged with their address, and the errors that find a queue full counted by severity past it, so that every error reaches the counters within 32 cycles |
| crw_ras | APB4 register map, per-slice error records and counters, thresholds, interrupt, SNP_DISABLE (set by a snoop timeout or a write of 1, cleared only by reset), partition and I/O partition registers, maintenance command registers |
| crw_io | AXI4 slave per I/O port, INCR, WRAP and FIXED bursts of 1 to 256 beats and narrow sizes split into line requests, per-slice read and write line queues that offer their oldest ready line, a round-robin pick of the slice, two requests per slice, FIXED beats in beat order, read buffer that returns each ID's R beats as their lines arrive, in order within an ID and interleaved across IDs, same-ID write order, B in order per ID and across IDs as bursts complete |
| crw_atom | 32- and 64-bit atomic ALU in two stages and the partial-write merge, fed from each slice's four-entry merge buffer (crw_dat_mbuf) after the home holds the line uniquely, with the merge buffer's WriteData and lines in SECDED register files and the atomic's CompData sent from its placement pass |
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
| `make lint` | Verilator -Wall and slang on the simulation, synthesis and slice layout builds, and Verilator -Wall on every unit wrapper of `make synth` and `make pnr` |
| `make test` | unit testbenches (dv/unit) and top-level tests (dv/tests), every model built with coverage; the top-level model links one Verilator library model of crw_slice for all eight slices |
| `make elab` | Yosys (read_slang) elaborates the full and small builds and fails on latches, loops, undriven or multiply driven nets |
| `make test-small` | the top-level model at CrwCfgSmall (one victim tracker per slice) and the tests of dv/tests/small.txt (outside CI) |
| `make coverage` | merges the coverage files of `make test` and checks RTL lines and branches against 90% and every cover point of the test plan; an unlisted miss fails it |
| `make formal` | SymbiYosys proofs of the FIFO, arbiter, credit loop and SECDED code, the slice checks at depth 35, and Verilator runs of the common properties |
| `make formal-slice` | the deeper slice proofs, covers and completion bound, three solvers at a time (outside CI) |
| `make mutants` | 68 one-line RTL faults, each behind a select in a copy of the unit or top-level testbench that builds its file and run against its named test; the top-level build runs under `CRW_TOP_WRAPPER` if set |
| `make model` | rumur models of the protocol and the slice pipeline (outside CI) |
| `make synth`, `make floorplan` | ASAP7 flow (outside CI), on crw_hn at full size by default or, with `SYNTH_TOP=small`, `layout`, `slice` or `xbar`, on crw_hn at CrwCfgSmall, one slice at layout sizes, one full-size slice or the crossbar; with `PNR_UNIT=<unit>`, on one unit of the layout slice from its wrapper `syn/crw_<unit>_layout.sv` |
| `make pnr PNR_UNIT=<unit>`, `make gate-x PNR_UNIT=<unit>` | the stock flow through route on one unit of the layout slice with the routed-design checks, and the synthesized netlist of that unit run from X in Icarus (outside CI) |
| `make gate-test GATE_UNIT=<unit>` | the synthesized netlist of one layout unit in all eight slices of the top-level testbench at CrwCfgLayout, the rest in RTL, through one top-level test in Verilator (outside CI) |
| `make unreset-flops PNR_UNIT=<unit>` | the flops without reset in a unit's netlist, by RTL module and register (outside CI) |

## Results

The following figures were measured by the make target named. The notes
below the table say which tree each was measured on.

| Figure | Required | Measured | Target |
|---|---|---|---|
| Unloaded read hit, REQ valid to first CompData beat at the core port | at most 18 cycles | 13 cycles | `make test` (perf_hit_latency) |
| Snooped dirty forward, request to first beat at the requester, owner's delay excluded | at most 30 cycles | 12 cycles | `make test` (snoop_dirty_forward_latency) |
| 16 requesters with 8 LLC read hits outstanding each | at least 3.6 lines per cycle | 3.812 lines per cycle with 8-beat core DAT buffers, 3.751 with the protocol's minimum of 4 | `make test` (perf_hit_throughput, perf_hit_throughput_min_dat) |
| Miss streaming into one slice | one request every two cycles with 24 or more reads in flight | 0.500 lines per cycle, at least 1,500 lines in the 3,000-cycle window, 24.5 reads in flight on average, 25 at most | `make test` (perf_miss_stream) |
| Error injection, 200,000 cycles: flips at 1 per 2,000 tag and data accesses and 1 per 10,000 filter lookups | no mismatch, every error logged, at least 80% of the clean run | passed, 294 tag, 192 data and 50 filter flips, 1.6591 against 1.6559 lines per cycle for the clean run (100.2%) | `make test` (error_injection_target, error_injection_clean) |
| Crossbar DAT, 8 slices to 16 cores | at least 3.6 lines per cycle | 3.980 lines per cycle | `make test` (xbar dat_throughput) |
| Flush under traffic from all 16 cores, FLUSH command to its completion | | 51,880 cycles from the MNT_CMD write to irq_o | `make test` (flush_under_traffic) |
| Atomics to different lines of one slice | one per pass slot, every two cycles | not met: 0.100 atomics per cycle (10.00 cycles per atomic; 0.111 before the register cuts between slice units, 0.125 before the merge buffer's register files) | `make test` (perf_atomic_stream) |
| Top-level tests | every test passes or is listed | 157 run with the slice properties bound: 154 passed, and perf_atomic_stream, disabled_read_before_pass and retry_release_rate failed as listed | `make test` |
| RTL lines and branches over the unit and top-level tests | at least 90% each | 98.9% of 4,815 lines and 98.3% of 1,783 branches, 22 points excluded | `make coverage` (154 top-level and 146 unit tests that passed) |
| Cover points of the test plan | every bin hit | met: 484 of 484 bins hit, 89 excluded | `make coverage` |
| Proofs of the common blocks, the slice CI task and the Verilator runs of the common properties | every check passes | 25 of 25; the slice task took 718 s beside the rest of `.ci/run` | `make formal` |
| Slice proofs at CrwCfgFormal, two abstract cores and two lines: one active tracker per line, filter superset of the holders, one completion per request | every check passes | passed, bounded to depth 37 (1,057 s at a load average of 20); depth 35 in `make formal` (506 s) | `make formal-slice` (safety), `make formal` (fv_slice ci) |
| Slice covers: miss with fill, retry with Grant, dirty forward, back-invalidation crossing a WriteBack | reached within the proof depth | reached at steps 22, 27, 33 and 34, each by a task that must fail with its trace (600 to 1,204 s) | `make formal-slice` (reach_fill, reach_retry, reach_fwd, reach_backinv) |
| Completion within a bound, snoop answers within 2 and memory within 2 cycles | bound stated and shown tight | not met in general: 13 cycles from the REQ for the first request after reset of one core on one line, passing at 13 to depth 38 (354 s) and failing at 12 in step 24 (630 s); no bound for later requests, two cores or two lines | `make formal-slice` (bound, bound_tight) |
| Slice properties as concurrent assertions in the eight slices of the top-level model: one active transaction per line with the victim order, filter superset of the holders, one completion per accepted request, completion within the snoop timeout plus 2,000 cycles of the last event of its line | no assertion fails | no property failed in the 157 top-level tests of `make test`; longest wait for a completion 1,715 cycles against 6,096; a planted filter fault stopped two tests at a_filter_superset on an earlier module, and another stopped random_shared_one_victim and flush_one_victim_partition at CrwCfgSmall on the final one | `make test` |
| Flushes and shared traffic at CrwCfgSmall, one victim tracker per slice | flush complete, every line clean in memory, reference model satisfied | met: the 8 tests of dv/tests/small.txt pass, flush_under_traffic completes in 3,739 cycles from the MNT_CMD write to irq_o (seed 612) and 3,291 (seed 604, which hung before the fix of HN-R24), and random_shared runs clean at seeds 437, 811, 812 and 813 (100,000 cycles at 811 to 813) | `make test-small` |
| One-line RTL mutants against the unit and top-level testbenches | every mutant killed or proved, at most two waived | 67 of 67 killed, none proved or waived, 1,212 s wall-clock beside the rest of `.ci/run`; row 39 (crw_trk_vic) had survived victim_fields in an earlier run of the integrated tree and is killed by the tracker unit test victim_fields_small (CrwCfgSmall, seed 114), which was added for it | `make mutants` |
| Top-level Verilator model, generated C++ | | 67.9 MB (slice library 23.3 MB, top 44.6 MB) without coverage, 77.7 MB with it, against 229.5 MB for one flat model; with the slice properties bound, 33.1 MB for the slice library and 46.9 MB for the top without coverage | `make test` (dv/run_tests.py) |
| Tracker allocation, line queue and CompAck-wait unit at layout sizes, alone, WC, 2,500 ps, after floorplan-stage sizing | 0 ps or more, at most 40,000 cells | +775.8 ps, 17,880 cells (busy_i through crw_trk_alloc to alloc_o) | `make synth PNR_UNIT=trk_queue` |
| Tracker entries at layout sizes, alone, WC, 2,500 ps, after floorplan-stage sizing | 0 ps or more, at most 40,000 cells | +821.3 ps, 36,091 cells, the same as written (disabled_i through an entry to its CompAck skip count, 26 levels), on the integrated tree; +843.7 ps and 35,590 cells on the tree of the disable mark, +898.3 ps and 36,204 cells on the tree where an entry completes in the cycle after its pass result, +1,163.6 ps and 34,791 cells on the tree of the tracker split | `make synth PNR_UNIT=trk_state` |
| Home pipeline at layout sizes, alone, WC, 2,500 ps, after floorplan-stage sizing | 0 ps or more, at most 40,000 cells | +671.2 ps, 29,540 cells, the same as written (mem_fill_trk_i through the deferred-write queue, the header table and the delivery select to egr_line_o, 23 levels) | `make synth PNR_UNIT=pipe` |
| Tracker victim pool at layout sizes, alone, WC, 2,500 ps, after floorplan-stage sizing | 0 ps or more, at most 40,000 cells | +1,042.1 ps, 23,138 cells (node_line_i to vic_wait_o) | `make synth PNR_UNIT=trk_vic` |
| Tracker request table, issue and responses at layout sizes, alone, WC, 2,500 ps, after floorplan-stage sizing | 0 ps or more, at most 40,000 cells | +514.0 ps, 26,611 cells, the same as written (busy_set_i through the set interlock compare and the issue candidate to a starved-entry flag, 31 levels), on the integrated tree; +474.7 ps and 26,587 cells on the tree of the set interlock and the starved entries of the issue pick, +829.8 ps and 23,399 cells before the issue was decided against the pipe's published resources | `make synth PNR_UNIT=trk_issue` |
| Whole tracker at layout sizes, a synthesis check of the paths between its four units, never laid out, WC, 2,500 ps, after floorplan-stage sizing | 0 ps or more | +166.9 ps, 99,855 cells, 605 of them in crw_trk's own decoders (`res_i` through an entry's completion and the CAM into another entry's state); the issue select, which now decodes the pass kinds against the pipe's published resources, is -86.8 ps as written from a crw_trk_cam match register to an entry's state in 19 levels, and is not among the 20 worst paths after sizing (+160.9 ps as written and sized before that change) | `make synth PNR_UNIT=trk` |
| Tracker with the pipe at layout sizes, a synthesis check of the paths between them, never laid out, WC, 2,500 ps, after floorplan-stage sizing | 0 ps or more | +204.4 ps, 129,739 cells, no failing endpoint, the same as written, from crw_trk_cam's `link_spec_o` register through the issue select to the pipe's `rsp_rsv_o` (20 levels). The pass result register now reaches only its own entry's state, +256.4 ps as written in 8 levels (a path query on the same netlist). After the pipe split and before the lock releases were registered: -70.0 ps at 2 endpoints as written and +164.8 ps after sizing, from `dat_corr_done_trk_i` through the lock release into an entry's completion, the line CAM and another entry's state. Before the result was taken into the entry's post state: +10.4 ps after sizing and -214.5 ps as written, from the result register through an entry's completion and the line CAM into another entry's state | `make synth PNR_UNIT=trk_pipe` |
| Data unit array part (crw_dat_arr) at layout sizes, alone, WC, before placement | 0 ps or more, under 40,000 cells | +274.6 ps, 22,171 cells, 48 fakeram7_256x256 and 13 fakeregfile_32x46 (the whole data unit was 66,877 cells) | `make synth PNR_UNIT=dat_arr` |
| Data unit buffer part (crw_dat_buf) at layout sizes, alone, WC, before placement | 0 ps or more, under 40,000 cells | +839.9 ps, 27,633 cells, 15 fakeregfile_64x64 and 13 fakeregfile_32x46, with the egress's last-beat report registered (27,646 cells and the same slack before) | `make synth PNR_UNIT=dat_buf` |
| Filter unit at layout sizes, alone, WC, before placement | 0 ps or more, under 40,000 cells | +1,012.8 ps, 33,305 cells, 4 fakeram7_256x256 and 16 fakeregfile_32x46, worst path inside the error queue (32,882 cells and +941.8 ps before its row pipeline was shared with the tag unit, 34,628 cells and +1,323 ps on the tree of its error queue change) | `make synth PNR_UNIT=sf` |
| Memory master at layout sizes, alone, WC, after floorplan-stage sizing | 0 ps or more, under 40,000 cells | +942.7 ps, 38,548 cells with the slot table's lost-error count (38,226 before it, 37,451 on the tree of its register-file change, 50,115 before that), 27 fakeregfile_32x46 and 1 fakeregfile_64x64 | `make synth PNR_UNIT=mem` |
| Merge buffer with crw_atom at layout sizes, alone, WC, after floorplan-stage sizing | 0 ps or more, under 40,000 cells | +1,076.8 ps, 29,855 cells, 27 fakeregfile_32x46 with SECDED on its files (+1,079.0 ps, 19,550 cells and 26 macros before it, 45,976 cells before its register files), worst path the CompData tracker input through the entry match to the CompData line, the decoded rows into crw_atom at +1,098.1 ps | `make synth PNR_UNIT=dat_mbuf` |
| Snoop engine at layout sizes, alone, WC, 2,500 ps, after floorplan-stage sizing | 0 ps or more, at most 40,000 cells | +732.4 ps, 39,962 cells, no macro, 38 cells under the limit (dat_i through the answer match to prot_dat_o) | `make synth PNR_UNIT=snp` |
| Maintenance unit with the link ingress, egress and protocol error lanes at layout sizes, alone, WC, 2,500 ps, after floorplan-stage sizing | 0 ps or more, at most 40,000 cells | +1,128.2 ps, 4,605 cells, no macro (link_i through the ingress to ibuf_wr_valid_o) | `make synth PNR_UNIT=mnt` |
| One slice at layout sizes, synthesis, WC, 2,500 ps, after gate sizing, no wire delay | 0 ps or more, at most 250,000 cells | timing met, cells not met: +16.7 ps as written and after floorplan-stage sizing, no failing endpoint, on the path from `ras_ctl_i` through the slice's disable decode, crw_trk_ackw and the line CAM into an entry's state (24 levels); 345,259 cells (tracker 100,027, data unit 50,146, snoop engine 40,150, filter 34,275, tag 29,884, pipe 29,343, memory master 37,970, merge buffer 19,719) and 184 macros (56 fakeram7_256x256, 112 fakeregfile_32x46, 16 fakeregfile_64x64). Measured on the tree that registers the egress room, the last-beat report and the tracker's completion after a pass result, before the lock releases were registered (-339.6 ps as written with 916 failing endpoints and -25.0 ps with 3 after sizing before those changes) | `make synth SYNTH_TOP=layout` |
| Tag unit at layout sizes, alone, WC, before placement | 0 ps or more, under 40,000 cells | +978.5 ps, 28,065 cells, 4 fakeram7_256x256 and 17 fakeregfile_32x46, worst path from `lk_mask_i` through the victim choice to `p4_vic_dirty_o` (29,913 cells and +921.8 ps, worst path inside the error queue, before its row pipeline was shared with the filter) | `make synth PNR_UNIT=tag` |
| Tracker allocation, line queue and CompAck-wait unit of the layout slice, routed, WC and BC | every net routed, no DRC, no negative setup or hold slack | met: 21,106 standard cells after route (17,139 after synthesis), no macro, 24,394 signal nets all routed, 0 router DRC violations, setup +459.6 ps at WC and +1,030.6 ps at BC, hold +92.6 ps at WC and +41.3 ps at BC, `syn/pnr_check.tcl` passed; about 3 h 55 min beside the other runs (detailed route 2 h 52 min, 10.2 GB), on the tree before the tracker changes of this release were merged; its reset-from-X step passed on the synthesized and the routed netlist (83 cycles) when run afterwards from the current tree | `make pnr PNR_UNIT=trk_queue`, `make gate-x PNR_UNIT=trk_queue` |
| Tag unit of the layout slice, routed, WC and BC | every net routed, no DRC, no negative setup or hold slack | not finished: 29,943 cells after synthesis, 4 fakeram7_256x256 and 17 fakeregfile_32x46; after global route +708 ps setup slack at WC with no setup or hold violation; detailed route was stopped at 70% of its first iteration with 3,701 open violations after 45 minutes and 14.0 GB, to free the machine for the other checks. The power grid stage failed (PDN-0179) until the macro halo was widened from 2 um to 6 um | `make pnr PNR_UNIT=tag` |
| Synthesized tag unit started from X in Icarus | every control output known after reset | passed, 435 cycles | `make gate-x PNR_UNIT=tag` |
| Synthesized layout units other than tag started from X in Icarus, one testbench each | every control output known after reset | met: 12 of 12 passed (sf, dat_arr, dat_buf, dat_mbuf, mem, trk_queue, trk_state, trk_vic, trk_issue, snp, mnt and pipe, 72 to 4,630 cycles); trk_state passed after a free entry's `wdata_ok_o` was qualified by its state, and dat_buf, dat_mbuf, trk_state and trk_issue were run again on netlists of the tree with the merge buffer's SECDED and the tracker's disable mark | `make gate-x PNR_UNIT=<unit>` on the netlist of `make synth PNR_UNIT=<unit>` |
| crw_hn at CrwCfgSmall, synthesis with the area script of abc | a netlist for the gate-level runs | 3,399,282 cells and 1,360 macros (752 fakeram7_64x28, 600 fakeregfile_32x46, 8 fakeregfile_64x64) in 2 h 26 min with `NUM_CORES=2` at a load average of 17 to 33, ABC 4,129 s of it; not timed, the flow's OpenROAD step after synthesis was stopped at 6.8 GB to free memory | `make synth SYNTH_TOP=small` |
| Synthesized crw_hn at CrwCfgSmall, one top-level test | passes | not run: Verilator was stopped in verilation at 13.6 GB when the machine ran out of memory; read_shared_miss_hit passes in the RTL at CrwCfgSmall in 321 cycles | `make gate-test` |
| Synthesized crw_hn at CrwCfgSmall started from X in Icarus | every control output known after reset | not run: Icarus was stopped in compilation at 6.7 GB when the machine ran out of memory | `make gate-x GATE_TOP=hn` |
| Protocol model, 3 caches, 2 lines, one-entry filter (two runs) | no violation, under five minutes each | no violation; 315,738 states in 29 s and 781,615 states in 100 s | `make model` |
| Pipeline model of one slice (two runs) | no violation, under five minutes each | no violation; 2,639,395 states in 58 s and 452,668 states in 54 s | `make model` |

The test, coverage, proof and mutant figures come from one `.ci/run` on a
clean clone with an empty HOME of the tree at its last change to RTL, tests
or scripts, which took 1,638 s on eight cores. An earlier run on the integrated tree, with a layout run beside it
(2,568 s), failed retry_release_rate and left mutant row 39 alive, and the
test was then listed and victim_fields_small added. The small-configuration
row is `make test-small` on the integrated tree, with the same RTL. The unit synthesis rows were each
measured on the tree of their own unit's change, and the rows that say so were
measured before a later change of their unit. The layout slice row was
measured after the pipe's egress room, the egress's last-beat report and the
tracker's completion were registered and the pipe was split, before the lock
releases of the deferred-write queue were registered and before the tracker's
disable mark was merged (90 minutes or more for `make synth SYNTH_TOP=layout`
beside the other runs). The full-size synthesis had not finished, and the one
at CrwCfgSmall took 2 h 26 min. The protocol and pipeline model figures are
from the models' last runs, which were not repeated here.

## Known issues

Each line gives an item and its reason. The top-level and coverage items are
also in dv/tests/known_issues.txt, which the test runners read.

The block is not at release 1.0. Only one unit of the layout slice has been
routed, no netlist of the whole block has run a test, and the items below
include missed targets and one failing test of a disabled core.

- perf_atomic_stream fails by construction at 0.100 atomics per cycle against 0.5 (0.111 before the register cuts between slice units, 0.125 before the merge buffer's register files, whose reads add two cycles to each merge): an atomic takes three pipeline passes (filter, old-line read and placement) and one of four merge-buffer entries.
- The slice at layout sizes is over its cell budget in synthesis (`make synth SYNTH_TOP=layout`): 345,259 cells against at most 250,000. It meets 2,500 ps at WC by only +16.7 ps as written and after floorplan-stage sizing, on the path from `ras_ctl_i` through the slice's disable decode, crw_trk_ackw and the line CAM into an entry's state, which enters the tracker from the register block in the same cycle. That run was made before the lock releases of the deferred-write queue were registered, and the slice has not been synthesized again since. The tracker (100,027 cells), the data unit (50,146) and the snoop engine (40,150) are the largest parts, and no cell-count reduction of the size needed has been designed. The I/O bridge alone is 51,804 cells, over the 40,000 of one layout run.
- The full-size synthesis of crw_hn (`make synth`) misses its 90-minute limit in both runs. The first was stopped after 3 h 16 min in ABC, in the crossbar's retry managers. The second, on the tree of the tracker split, had mapped every slice module and reached the crossbar's input stages after about 2 h 40 min, beside the other runs of the machine, and had not finished when this tree was submitted, so there is no full-size cell count or slack and the crossbar has never been timed at full size.
- `make pnr PNR_UNIT=tag` has not finished in three runs. The last one, with the 6 um macro halo that the tag unit's register files need, passed global route with +708 ps setup slack at WC and no hold violation, and was stopped in detailed route at 70% of the first iteration with 3,701 open violations after 45 minutes and 14.0 GB, because the route and the other checks did not fit the machine's 23 GB together. The two runs before it were stopped at the same step for memory.
- The whole block at CrwCfgSmall (`make synth SYNTH_TOP=small`) takes 2 h 26 min beside the other runs of the machine and gives 3,399,282 cells, a netlist too large for either simulator here: Icarus (`make gate-x GATE_TOP=hn`) passed 6.7 GB while compiling it and Verilator (`make gate-test`) 13.6 GB while verilating it, and both were stopped when the machine ran out of memory. No top-level test has therefore been run on a netlist and no whole-block netlist has been started from X, so the release rule on the synthesized netlist is not met. Both testbenches have run only against a stand-in module with the netlist's ports, no deliberate test bug has been run on a netlist copy, the small netlist has not been timed, the speed script of abc has not been compared at this size, and a smaller configuration with every unit has not been synthesized.
- Only trk_queue has been placed and routed through `make pnr` with its checks met, on the tree before the tracker changes of this release. No other unit has been laid out, so the slice is not closed unit by unit, and the tag unit's runs are given in the item on `make pnr PNR_UNIT=tag`. `make pnr PNR_UNIT=trk_queue` itself stopped at its reset-from-X step, because that tree had no testbench for the unit, and the step was run afterwards from the current tree.
- The RTL is 23,128 lines (`wc -l` over the 88 files that `rtl/crw_hn.f` names through its nested lists, each counted once), over the 16,000 to 20,000 lines of the requirements. The split of the home pipeline, the merge buffer's SECDED and the register cuts between slice units added lines, and the shared row pipeline of the tag unit and the filter removed some. The tag unit and the filter share their row pipeline, and the remaining repetition is mostly in port lists and instance connections.
- Two unit tests fail as listed in their units' lists: hit_stream_egr4 (dv/unit/pipe), a sizing run with a four-line CompData egress, where a read holding its egress line for ten cycles lets hits issue at four passes in ten cycles, and miss_stream_egr4 (dv/unit/pipe), the same sizing run with memory fills, where the egress room registered from the free count of the cycle before holds each line a cycle longer and a miss issues six cycles after the one before (the design has six lines, and miss_stream keeps one miss every two cycles with them).
- The slice proofs are bounded (depth 37 in `make formal-slice`, 35 in `make formal`), so they check only the first 27 cycles of traffic after reset. No unbounded proof has been made: the invariants that would tie the harness's core state to the tracker entries, the line CAM and the filter entry are not written, and without them a k-induction run at k = 4 on the earlier harness and a 1,200 s abc pdr run ended undecided.
- The completion bound is decided only for the first request after reset of one core on one line (13 cycles from the REQ, tight). For a later request, for two requesting cores and for two lines, the longest wait grew with every step that the runs reached (15 cycles at step 40 with one core and one line, 22 cycles at step 35 with two cores and two lines), and runs deep enough to find the bound would take more than the runner's hour, so no general bound is established.
- The slice harness leaves out atomics, I/O requests, maintenance, the scrubber and snoop-disabled cores, every data, poison and ECC error (every array starts at zero), interleaved DAT beats from the cores and crossbar credits returned later than the next cycle. It also delivers forwarded CompData in the cycle of the owner's SnpResp and lets any retried request take a reservation.
- The slice properties bound into the top-level slices (doc/verification.rst, section 3.6) check the filter superset only on the lines whose entry or holders change, take the filter rows from the pipeline's writes (so a bit flip is seen only once a pass has read it), and drop the holders of a set whose entry was lost to a double-bit tag error. Their completion bound is the snoop timeout plus 2,000 cycles after the last event of a request's line, which leaves room for waits on other lines' resources but is not a tight bound.
- The units added to the mutant table in rows 49 to 57 (crw_sf, crw_dat_mbuf, crw_slice, crw_hn, crw_mnt_dec, the CompData egress, the correction queue, the error queue and the protocol error lanes) and the tag and filter row pipeline (crw_set_pipe) in row 68 are due one row each and hold exactly one, so each is tested by a single fault. Their top-level rows name a short directed test that was read to run the line, not the first of the list to fail, and no other top-level test was tried. 
- The top-level build verilates crw_slice once as a Verilator library at its default configuration and waives the wrapper's missing Cfg parameter, because the hierarchical build of Verilator 5.052 re-inlines parameterized hierarchy blocks, stops on struct type parameters and rejects the testbench package's delays. A file bound into crw_slice must be listed in dv/tb/slice.f. The no_design_asserts plusarg does reach the slices' assertions (a run with a planted filter fault passed with it).
- The merge buffer holds one ingress old line that meets an egress claim in the same cycle, and only a simulation assertion checks that two never meet in consecutive cycles (found by reasoning). The memory read engine's tracker table stays in flops, because a fill can be offered for any slot in the cycle after its last beat.
- A tag or filter pass whose errors find the error queue full is counted as one error of its most severe kind, however many it holds, and a lost record or a queued data-buffer error can reach the registers later than the 32 cycles of section 7.8 under a sustained error stream (found by reasoning). No filter testbench fills its error queue.
- A read counts at most three older reads of its requester and `txn` that wait for their CompAcks, so with four or more a CompAck meant for an older read would end it (found by reasoning, a simulation assertion checks the count). An older read that has not made its first pass is not counted. A reuse of the `txn` of a read whose CompData pass has not been made yet breaks the requester rules too, but only a reuse while the CompData is being sent is logged as code 6.
- The released reservations of a disabled core are given back four per pool and cycle, within the 16 cycles of section 8.3, but the Grants that then reassign them leave one message per cycle per slice. retry_release_rate fails for that reason since the register cuts between slice units and the tracker's disable mark and starved-entry pick: 24 reads of cores 9 to 15 wait behind core 8's reservations, and the last of them is granted 26 cycles after the SNP_DISABLE bit is read set, against the test's 16 cycles plus 6 of transit (21 cycles before those changes). The Grant rate has not been raised.
- The I/O reference keeps the other orders of commuting atomics and I/O writes only for the shortest set of operations that its search finds first and only where they end in the same line value, so a later CompData or delivery that only another set explains, such as an atomic applied before a write that a delivery has already placed over its operand, is reported as a mismatch (io_reference_order_sets, found by reasoning).
- A read of a snoop-disabled core that has not made its pass when the core is reset and its SNP_DISABLE bit cleared is ended without its CompAck since the disable mark of the tracker entries (HN-R23), but disabled_read_before_pass still fails: the owner's CompData is forwarded to the reset core, which no longer has the request, and a_one_completion stops the test at cycle 9,666 on that forward (seed 450). Whether the home must hold the forward back for such a read is not written in the specification.
- An Atomic whose requester is snoop-disabled after its DBID was sent, before its WriteData arrives, still runs its merge without the operand, and the line is placed poisoned although no data was lost. Only an Atomic disabled before DBID is left unperformed with the line's data kept (HN-R25). No test disables a core in that window on purpose (atomic_disabled_after_dbid, found by reasoning).
- A read whose requester was snoop-disabled while the read was queued still makes its pass after the core is reset and its SNP_DISABLE bit cleared, and sends its CompData to the reset core, which no longer waits for it. The read then completes without a CompAck (HN-R23). The specification does not say whether the home may send that CompData, and no top-level test checks what the core does with it (disabled_read_compdata, found by reasoning).
- No tracker unit test needs the hold of a starved issue candidate: with the hold removed from crw_trk_cand (a fault tried with `run_mutants.py --find`), every test of the unit passes. The hold keeps a starved entry's turn while its set is busy, against a linked or speculative pass to that set in the cycle the set frees, and no test times request arrivals that way (starved_hold_untested, found by a mutant probe).
- The HN-R22 count clearing of a disabled requester's entries is no longer reached by any test. The disable mark of HN-R23 ends the read of line B in the unit test compack_skip_disable at its pass whatever its count, so that test passes with or without the clearing (found by reasoning).
- The bridge returns one R burst at a time and does not interleave the beats of different IDs, so a burst whose later line is slow holds back the R beats of every other burst, and a burst that is neither fully walked nor the oldest waits for the reorder buffer (io_r_one_burst, found by reasoning).
- The reset-from-X testbenches run one short legal sequence each (72 to 4,630 cycles), so a flop left without reset is caught only where its unknown value reaches a control output in that window. An unreset active bit of an unused snoop tracker and the valid bit of one write-buffer CAM entry of the memory master each passed when tied off in a copy of the netlist, because each is read only with a reset bit of its entry.
- The snoop engine alone is 39,962 cells (`make synth PNR_UNIT=snp`), 38 under the 40,000 of one layout run, so almost any growth of crw_snp puts it over.
- The filter unit (`make synth PNR_UNIT=sf`) grew from 32,882 to 33,305 cells when its row pipeline moved into crw_set_pipe, with the same 4,930 flops, an area of 17,000 against 17,065 square microns and 71 ps more slack. Its function and flops did not change, and the error queue, whose source did not change either, mapped to between 6,736 and 7,359 cells across the runs. None of the three codings of the filter's P3 fields that were synthesized kept the cell count.
- The lock releases of the deferred-write queue, the tracker's disable mark and the placement for an atomic of a disabled requester were merged after the last synthesis of the layout slice, so the slice's cells and slack above are those of the tree before them. The tracker units, the pipe and the merge buffer were synthesized alone on their own trees or on the integrated tree as their rows say.
- Some signals between slice units still leave their sending unit through logic rather than a register, so unit-by-unit layout with 500 ps port delays does not hold for them (found from the worst paths of `make synth PNR_UNIT=pipe`, `PNR_UNIT=trk_pipe` and `SYNTH_TOP=layout`): the pipe's CompData line and push are selected from the data array's read and the memory master's fill in the same cycle and go on to the merge buffer's claim and the egress, the merge buffer's done reaches the tracker's entry state, the ingress WriteData and the register block's `ras_ctl_i` reach the tracker's completion and line CAM, and the issue select reaches the pipe's `rsp_rsv_o`. None of these fails at 2,500 ps in the slice or the tracker-with-pipe synthesis.
- `make model` did not finish as the table gives when it was run on a fresh clone on a machine at a load average of 20 to 32 with `MODEL_THREADS=2`: the first run took 865 s and ran out of time in protocol/two_lines and pipeline/errors, and the second took 627 s, passed three runs with the state counts above and left pipeline/drain only 3 s of the pipeline model's shared 300 s budget. The figures of the table come from an unloaded run, which was not repeated.
