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
| crw_xbar | 16 core ports and 2 I/O bridge ports to 8 slices, credits on every channel, two register stages per direction, no head-of-line blocking on REQ or DAT, slice link RSP and DAT buffers with two entries of every port's own and credits returned per port, which the slice spends only on messages it has counted room for, so a port that stops consuming holds back no message of its slice to another port, both DAT offers of a slice granted in one cycle at two outputs, log-depth round-robin arbiters, multicast snoops held in one slot per tracker and delivered to each core as its credit allows, core-to-core DAT, retry manager with round-robin grants to the cores that can take an entry and the reservations beyond them given back, a rejection store of one FIFO per core that holds that core's whole share and sends Retries in round-robin order over the cores that take RSP, and a second Grant register per slice, so two Grants to different cores can leave a slice in one cycle, every message held for a snoop-disabled core dropped on every channel and its credit returns ignored, and its reservations released, up to four spare reservations per pool and cycle |
| crw_trk | 8 writeback, 4 victim, 4 I/O and 32 general trackers in per-entry state machines (crw_trk_entry) with the rest of each request in a table read at a registered candidate, line CAM with same-line queueing in arrival order, speculative issue with CAM kill, retry and reserved grants, a share of each retry pool for a core without egress room at the slice (fewer busy entries than the pool has entries not busy), reported to the retry manager for its Grant round, way locks, 8 CompAck-wait entries, a victim pool (crw_trk_vic) ordered after passed and ahead of unpassed trackers of its line, whose filter victim that waits for one passed core transaction leaves its record on that transaction and frees its tracker until the transaction ends, a CompAck matched exactly by the index of the entry that holds its read (a CompAck-wait entry reserved at the decision pass, or the tracker), a reuse of a transaction ID logged while a read of it has not sent its completion, every transaction of a snoop-disabled requester ended without it, a read whose forwarding owner went silent served by the home only when its CompAck does not come, and an issue pick that puts a stored entry passed over at its turn ahead of the others. Its layout units are its four parts (crw_trk_queue, crw_trk_state, crw_trk_vic, crw_trk_issue), never the whole tracker, whose wrapper is a synthesis check of the paths between them |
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
runs to its end and any failure fails the run. It runs `elab` first and
alone, because the full-size elaboration is the largest step in memory.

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
| `make slice-hold` | setup and hold at WC and BC on the paths between the units of the layout slice, assembled from the routed netlist, parasitics and clock tree of each unit in `PNR_BUILD_<unit>`, with the slice tree taken to balance the units (outside CI). With `SLICE_HOLD_PARTIAL=1` a unit that is not routed is timed from its synthesized netlist with an ideal clock, and the target fails |

## Results

The following figures were measured on this tree by the make target named,
except where a row says that a figure is from an earlier tree. The test,
coverage, proof and mutant figures come from one `.ci/run` on a clean clone
with an empty HOME, which passed in 1,900 s on eight cores with no other run
of the machine using its cores. The tree differs from the one that was run
only in README.md.

| Figure | Required | Measured | Target |
|---|---|---|---|
| Unloaded read hit, REQ valid to first CompData beat at the core port | at most 18 cycles | 13 cycles | `make test` (perf_hit_latency) |
| Snooped dirty forward, request to first beat at the requester, owner's delay excluded | at most 30 cycles | 12 cycles | `make test` (snoop_dirty_forward_latency) |
| 16 requesters with 8 LLC read hits outstanding each, 8-beat core DAT buffers | at least 3.6 lines per cycle | 3.819 lines per cycle | `make test` (perf_hit_throughput) |
| The same with the protocol's minimum of 4 beats | at least 3.6 lines per cycle | 3.793 lines per cycle | `make test` (perf_hit_throughput_min_dat) |
| Miss streaming, 32 ReadShared misses to new lines of one slice kept outstanding, memory answering in 48 cycles | one request every two cycles, 24 reads in flight | 0.500 lines per cycle, 24.5 reads in flight on average | `make test` (perf_miss_stream) |
| Error injection over 200,000 cycles, flips at 1 per 2,000 tag and data accesses and 1 per 10,000 filter lookups | no mismatch, every error logged, at least 80% of the clean run | met, 100.0% of the clean run | `make test` (error_injection_target, error_injection_clean) |
| Errors that find their queue full | every error in ERR_COUNT within 32 cycles | met, 624 tag and 624 filter errors counted past the queue, the oldest 18 cycles after detection | `make test` (ras_error_stream) |
| Crossbar DAT, 8 slices to 16 cores | at least 3.6 lines per cycle | 3.999 lines per cycle | `make test` (xbar dat_throughput) |
| Last Grant after a disabled core's reservations are released | 16 cycles plus 6 of transit | 15 cycles | `make test` (retry_release_rate) |
| Atomics to different lines of one slice that the LLC holds and no core holds | one per pass slot, 0.5 per cycle | not met: 0.104 atomics per cycle | `make test` (perf_atomic_stream) |
| Flush under traffic from all 16 cores, MNT_CMD write to irq_o | | 50,394 cycles | `make test` (flush_under_traffic) |
| Another core's hits while a core holds its DAT credits | first beat within 18 cycles | 4 of 4 whole within 19 cycles, worst 15 | `make test` (stalled_requester_slice_dat) |
| Another core's hit and EvictClean while a core holds its RSP credits with its EvictCleans open | as unloaded, 18 cycles | hit 13 cycles, Comp 11 cycles (10 unloaded) | `make test` (stalled_requester_slice_rsp) |
| Another core's retried reads while a core holds its RSP credits, memory answering in 200 cycles | done within 534 cycles | 434 cycles | `make test` (stalled_requester_retry_rsp) |
| Random traffic with three cores holding their RSP or their DAT credits for 600 cycles | a message from its slice within 300 cycles for every waiting core | 81 and 89 cycles | `make test` (stalled_cores_random_rsp, stalled_cores_random_dat) |
| The same, Grants to the cores that keep returning RSP credits | each within 16 Grants of its pool after its Retry | worst 14 and 9 of 909 and 799 Grants | `make test` (stalled_cores_random_rsp, stalled_cores_random_dat) |
| Another core's hit while a core that holds its DAT credits sends TrkGen + 4 reads to the slice | a hit, with at most one Retry and Grant (87 cycles) | 14 cycles, no Retry | `make test` (stalled_requester_pool_dat) |
| Another core's EvictClean while a core that holds its RSP credits has EvictCleans of 20 lines open at the slice | an unloaded EvictClean, with at most one Retry and Grant (86 cycles) | 11 cycles, no Retry | `make test` (stalled_requester_pool_rsp) |
| Another core's retried reads while twelve cores hold their RSP credits and send 24 reads each to the slice, memory answering in 200 cycles | done within 534 cycles, each Retry within 34 cycles | reads done in 442 cycles; not met on Retries, 39 and 50 cycles | `make test` (stalled_cores_store_rsp) |
| Another core's miss in a full filter set while a core that holds its DAT credits has passed reads in every other set with a victim | within 300 cycles | 62 cycles | `make test` (victim_wait_stalled_read) |
| Four cores retried at one slice while four others hold their RSP credits and keep sending to it | done within 790 cycles, a message within 374 cycles | 498 cycles, worst gap 154 cycles, 32 Retries and 32 Grants | `make test` (stalled_cores_retry_share) |
| Top-level tests | every test passes or is listed | 192 passed, 2 listed failures | `make test` |
| Unit tests | every test passes or is listed | 214 passed, 2 listed failures | `make test` |
| RTL lines over the unit and top-level tests | at least 90% | 99.1% of 5,685 lines | `make coverage` |
| RTL branches over the unit and top-level tests | at least 90% | 98.6% of 1,990 branches | `make coverage` |
| Cover points of the test plan | every bin hit | 484 of 484 bins hit, 89 excluded | `make coverage` |
| Proofs of the common blocks and the slice at depth 35 | every check passes | 25 of 25 | `make formal` |
| Deeper slice proofs, covers and completion bound | every check passes | not run on this tree | `make formal-slice` |
| One-line RTL mutants | every mutant killed or proved, at most two waived | 68 of 68 killed | `make mutants` |
| Protocol model, two runs | no violation, under five minutes each | no violation; not met on time, 510 s and 590 s at a load average near 30 | `make model` (protocol part) |
| Pipeline model, two runs | no violation, under five minutes each | not run on this tree | `make model` |
| One slice at layout sizes, WC, 2,500 ps | 0 ps or more, at most 250,000 cells | not run on this tree (345,259 cells and +16.7 ps on an earlier tree) | `make synth SYNTH_TOP=layout` |
| Full-size crw_hn synthesis | to the end within 90 minutes | not met: two flat runs on earlier trees, one stopped in ABC after 3 h 16 min and one unfinished after 2 h 40 min | `make synth` |
| trk_queue routed, WC and BC | every net routed, no DRC, no negative setup, hold, recovery or removal slack | not run on this tree, whose allocator counts each core's entries for the pool share (24,783 cells before placement); met on an earlier tree with other RTL and without recovery, removal or minimum port delays (21,106 cells, +459.6 ps setup WC, +41.3 ps hold BC) | `make pnr PNR_UNIT=trk_queue` |
| trk_issue routed, WC and BC | every net routed, no DRC, no negative setup, hold, recovery or removal slack | met: 40,071 of 40,071 nets routed, 0 DRC, +64.1 ps setup at WC, +21.8 ps hold at BC (routed-unit table below) | `make pnr PNR_UNIT=trk_issue` |
| mnt routed, WC and BC | every net routed, no DRC, no negative setup, hold, recovery or removal slack | met: 23,114 of 23,114 nets routed, 0 DRC, +83.9 ps setup at WC, +6.7 ps hold at BC (routed-unit table below); the first run of this session, on the port counters of the earlier tree, routed with -148.2 ps of setup at WC | `make pnr PNR_UNIT=mnt` |
| dat_mbuf routed, WC and BC | every net routed, no DRC, no negative setup, hold, recovery or removal slack | not finished after three runs: at 40% utilization macro placement found no room (MPL-0065); at 20% with port delays from the ideal clock edge clock-tree synthesis stopped at its hold buffer limit (RSZ-0060) with -397.7 ps; with port delays from the unit's clock tree clock-tree synthesis met hold with 3,930 buffers and global route met setup and hold, and detailed route was not started for memory | `make pnr PNR_UNIT=dat_mbuf` |
| dat_arr routed, WC and BC | every net routed, no DRC, no negative slack | not finished: -505.6 ps WC after clock-tree synthesis, from `acc_i` into the read metadata register; its RTL has not changed since the run began | `make pnr PNR_UNIT=dat_arr` |
| tag routed, WC and BC | every net routed, no DRC, no negative setup, hold, recovery or removal slack | not finished after four runs: on this tree clock-tree synthesis met hold with 655 buffers and global route met setup and hold, and detailed route was stopped after about 50 minutes at 40% of its first iteration, with 1,661 violations open and 12.4 GB held, so that the checks of the tree could run | `make pnr PNR_UNIT=tag` |
| Paths between the units of the layout slice, WC and BC | no negative setup or hold slack | not run on this tree; on the earlier tree, with only mnt routed, the check ran in its partial mode with seven units synthesized and five without a netlist of this tree; between units +299.0 ps setup at WC and +32.2 ps hold at BC, and on the slice's port paths -41.2 ps setup at WC and -3.7 ps hold at BC | `make slice-hold` |
| Units with a netlist run from X in Icarus | every control output known after reset | 16 of 16 passed, twelve on netlists of this tree (trk_queue, trk_state, trk_vic, trk_issue, tag, sf, snp, mem, mnt, io_rd, io_wr, io_issue) and four on netlists of earlier trees with the same RTL, trk_issue and mnt also on their routed netlists (6_final.v), mnt only there | `make gate-x PNR_UNIT=<unit>` |
| Units with a netlist in every slice, one top-level test | passes | trk_issue, mem, tag and snp passed on their netlists of this tree, and four others on earlier trees with the same RTL; the netlists of trk_queue, trk_state and trk_vic of this tree have not been run; mnt wraps four modules and the io units are outside the slices, so they cannot be run | `make gate-test GATE_UNIT=<unit>` |

The layout units were synthesized at layout sizes, alone, and timed at WC and
2,500 ps before placement (`make synth PNR_UNIT=<unit>`). The trk_queue,
trk_state and trk_vic rows are from this tree with syn/constraints.sdc, and
their netlists passed `make gate-x` but have not been run in the top-level
testbench. The trk_issue,
tag, mem, io_rd, io_wr and io_issue rows are from this tree
with the port drivers, loads and minimum delays of syn/constraints.sdc, and
their netlists passed `make gate-x`; at BC before placement, with ideal
clocks, mem shows -8.7 ps, tag -1.7 ps, io_rd -10.8 ps and io_wr -1.9 ps of
hold. The trk_issue, mem and tag netlists also passed
`make gate-test` with the test named. The mnt row is from a frozen copy whose
maintenance unit has the RTL of this tree, with the same SDC, and its worst
path runs from the registered release of a pass into the DAT room of
u_dat_owe. The io row is from this tree with the same SDC, shows -10.8 ps of hold
at BC on the paths of io_rd, and has no reset-from-X testbench. The sf and
snp rows are from this tree with the earlier SDC, which set no port driver,
load or minimum delay, and the sf and snp netlists passed `make gate-x`, the
snp netlist also `make gate-test` with the test named. The other rows, and their gate-test column, are from an
earlier tree on which their RTL was the same; dat_arr's figures come from the synthesis step of its `make pnr` run.
The flops without reset that `make unreset-flops` lists are data registers,
each read only under a reset valid bit (doc/architecture.rst, section 8.8).

| Unit | Cells | Macros | WC slack | gate-test |
|---|---|---|---|---|
| trk_queue | 24,783 | none | +601.4 ps | not run on this netlist |
| trk_state | 38,570 | none | +928.4 ps | not run on this netlist |
| trk_vic | 38,947 | none | +465.3 ps | not run on this netlist |
| trk_issue | 32,188 | none | +267.3 ps | retry_grant_general |
| pipe | 32,359 | none | +594.7 ps | read_unique_writeback |
| tag | 28,356 | 4 fakeram7_256x256, 17 fakeregfile_32x46 | +921.6 ps | read_shared_miss_hit |
| sf | 34,422 | 4 fakeram7_256x256, 16 fakeregfile_32x46 | +811.0 ps | not run on this netlist |
| snp | 37,818 | none | +710.9 ps | snoop_dirty_forward_latency |
| dat_arr | 22,171 | 48 fakeram7_256x256, 13 fakeregfile_32x46 | +274.6 ps | read_shared_miss_hit |
| dat_buf | 27,354 | 13 fakeregfile_32x46, 15 fakeregfile_64x64 | +839.9 ps | read_unique_writeback |
| dat_mbuf | 31,058 | 27 fakeregfile_32x46 | +1,069.0 ps | atomic_ops |
| mem | 41,702 | 27 fakeregfile_32x46, 1 fakeregfile_64x64 | +685.1 ps | dirty_victim_to_memory |
| mnt | 21,099 | none | +378.4 ps | not possible |
| io | 54,127 | 12 fakeregfile_32x46 | +169.8 ps | not run |
| io_rd | 16,026 | 6 fakeregfile_32x46 | +1,199.8 ps | not possible |
| io_wr | 19,721 | 6 fakeregfile_32x46 | +1,306.4 ps | not possible |
| io_issue | 18,357 | none | +1.9 ps | not possible |

The units laid out with `make pnr PNR_UNIT=<unit>` on a frozen copy of a
tree gave the figures of the following table from `syn/pnr_check.tcl`. The
trk_issue row is from a copy whose RTL for that unit is that of this tree, run
beside the tree's checks. The mnt row is from a copy whose RTL for that unit
is that of this tree, run beside the tree's tests, and `make gate-x` passed on
its routed netlist (6_final.v). After clock-tree synthesis the
flow takes each port delay from a sink of the unit's own clock tree, with a
20 ps skew margin (doc/architecture.rst, section 8.5). Slack is given at WC
and BC, and the time and memory are those of the flow's steps and of its
largest step.

| Unit | Cells | Macros | Routed nets | DRC | Setup | Hold | Recovery | Removal | Time | Memory |
|---|---|---|---|---|---|---|---|---|---|---|
| trk_issue | 35,402 | none | 40,071 of 40,071 | 0 | +64.1 / +800.6 ps | +49.9 / +21.8 ps | +1,518.5 / +1,736.8 ps | +27.1 / +14.2 ps | 158 min (NUM_CORES=5) | 11.5 GB |
| mnt | 21,903 | none | 23,114 of 23,114 | 0 | +83.9 / +1,126.1 ps | +13.8 / +6.7 ps | +1,217.6 / +1,615.3 ps | +4.8 / +3.1 ps | 41 min (NUM_CORES=3) | 7.0 GB |

## Known issues

The block is not at release 1.0: two units of the layout slice, trk_issue
and mnt, pass their routed checks on this tree, and the full-size synthesis
has not finished. Each item
below is one line. The longer account of each is in dv/tests/known_issues.txt,
which the test runners read, or in doc/verification.rst.

- perf_atomic_stream fails by construction at 0.104 atomics per cycle: an atomic takes three passes and one of four merge-buffer entries.
- io_read_atomic_race at seed 538, outside the suite, fails a data check of line e2f5403 at cycle 5,441 with every bridge tried, and its cause has not been found (io_read_atomic_race_seed538).
- An I/O bridge keeps the txn of a ReadOnce that the home served poisoned reserved for 512 to 1,024 cycles, and the home gives no bound on how late the owner's forward can still arrive (io_forward_after_reservation).
- A read whose forwarding owner goes silent waits 1,536 to 2,048 cycles for its CompAck before the home serves it, and a requester that holds its DAT credits longer can receive two CompData.
- A passed read of a disabled core whose CompData was never sent leaves the core recorded as owner, so a later read of the line is poisoned without need.
- A core held at its share of a slice's rejection store keeps its REQs for that slice in its own port buffer, and once that buffer holds only those, its REQs to other slices and its resends after a Grant wait too (retry_share_port_buffer).
- The rejection store is 16 FIFOs of one core's share (96 entries, 64 at CrwCfgSmall), and the crossbar has not been synthesized with them or with the pool's sum of grantable rejections (retry_store_depth_timing).
- The pool share holds only a core that has no room when its request arrives, so a core that takes many entries while it consumes and then stops keeps them, and enough cores without room still take a whole pool (pool_share_with_room). A request of another core to a line that a stalled core's WriteBack or EvictClean holds waits in the CAM (stalled_owner_line_wait).
- After a disable the slice owes again the reservations given back for the disabled core, so it may keep reserving a few entries too many while a Grant is pending, until reset (owed_after_disable). Grants loaded in the two cycles before the retry manager sees a core's share bit still go, and their resends take that core past its share (share_grant_overshoot).
- With twelve cores holding their RSP credits at one slice, another core's reads are done in 442 cycles against 534, but its first Retries take 39 and 50 cycles against the 34 that the test allows, because the stalled cores' Retries are offered until their outputs have not allowed for 32 cycles (stalled_cores_store_rsp and its small form).
- A retry manager gives back a Retry or Grant for a core that stops consuming RSP only after 32 cycles, so that core holds back the manager's other messages for up to 32 cycles, and a core whose RSP output stalls between its Retry and its Grant loses the 16-Grant bound (retry_stall_window).
- The decision pass of a CleanUnique waits for DAT room at its requester even when it is answered with Comp (cleanunique_dat_room).
- A maintenance tracker or flush victim, and a filter victim of a line whose passed transaction is an I/O request, still wait in their tracker for a transaction that can depend on a port (maintenance_victim_stalled_holder).
- At CrwCfgSmall, in the four-core rejection share test, the other cores' reads now meet their bounds, but three reads of the stalled cores never complete after those cores resume, with one CompData stopped after its first beat and three memory reads open; copies with either crossbar show the same, and the cause has not been traced (stalled_cores_retry_share_small). The full form passes.
- The stall tests count Grants as they reach the core ports rather than as the slice sends them, the core model of a core that holds its DAT credits still takes the beats that arrive against credits the home already holds, and stalled_requester_retry_rsp would not catch a design that reserves more entries for a stalled core's Grants (stall_grant_port_count, stall_dat_model_credits, stall_grant_reservations).
- The slice link DAT buffers hold 44 beats each in flops, about 114,000 data flops over the 8 links, and the crossbar has not been synthesized with them (link_buffer_flops).
- WriteData whose first beat arrives before its tracker sends DBID and whose last beat arrives after it is written half, which a requester that keeps the protocol never sends (wdata_split_dbid).
- A maintenance pass whose snoops collect data before its locked data read is done would fire a_unlock0_locked or a_unlock1_locked, which no run has shown (mnt_lock_after_snoop).
- The two Grants that a retry manager sends in one cycle can leave a core 17 Grants after its last one when the first waits (retry_pair_gap).
- The clean-clone `.ci/run` of this tree took 1,900 s with the machine to itself, over the half hour that CI aims at.
- The protocol model takes 510 s and 590 s for its two runs at a high load, over the five minutes of the requirements.
- The layout slice is over its cell budget: 345,259 cells against 250,000, on an earlier tree.
- The full-size synthesis of crw_hn stopped twice in ABC in the crossbar, flat, and has not been run with its hierarchy kept.
- Of the layout units only trk_issue and mnt pass their routed checks on this tree. trk_queue, trk_state and trk_vic changed for the pool share and the parked victims and have not been laid out with this RTL, and trk_vic grew to 38,947 cells, near the 40,000 of one layout run; the trk_queue run of an earlier tree was killed for memory in detailed route at 4 violations; tag's and dat_mbuf's detailed routes were not finished on the earlier tree with the same RTL; dat_arr ends clock-tree synthesis at -505.6 ps on an earlier tree with the same RTL; mem, changed for the per-port room, and pipe, sf, snp, dat_buf, io_rd, io_wr and io_issue have not been laid out with the port delays of the current flow.
- crw_io (54,127 cells) is split for layout into io_rd, io_wr and io_issue. None of them has been laid out, their netlists cannot run in the top-level testbench, and io_issue meets WC before placement by only 1.9 ps (io_issue_setup_margin). crw_snp is 2,182 cells under the 40,000 of one layout run.
- Some signals between slice units leave their unit through logic, so unit-by-unit port delays do not hold for them (slice_unit_feedthroughs).
- The testbench cores answer SnpShared only as the table of Interface Specification, section 4.7, gives, so the other two answers that the section allows are not exercised.
- Paths between units have been timed only in part, on the earlier tree: `make slice-hold` ran in its partial mode with mnt routed, seven units synthesized with ideal clocks and five without a netlist of this tree, the logic between units unplaced, parasitics on the driving side only, the slice tree taken to balance the units exactly, and recovery and removal between units not timed.
- On the slice's port paths the partial `make slice-hold` run of the earlier tree shows -41.2 ps of setup at WC from `ras_ctl_i.snp_disabled` through the slice's own OR into the tracker entries, and -3.7 ps of hold at BC from `link_i` through mnt's feedthrough into dat_mbuf's register-file write data, whose synthesized netlist has had no hold repair.
- The 1,624 cells of `crw_slice` and `crw_trk` themselves, 32 of them flops, belong to no layout unit, so no layout run places or times them.
- The crossbar has not been synthesized since its second Grant register.
- The whole block has no gate-level run: its 3,399,282-cell netlist at CrwCfgSmall did not fit either simulator in 24 GB.
- The reset-from-X runs catch a flop without reset only where its value reaches a control output in a short sequence (gate_x_masked_flops).
- The RTL is 26,569 lines, over the 16,000 to 20,000 of the requirements.
- Two pipe unit tests, hit_stream_egr4 and miss_stream_egr4, fail as sizing runs of a four-line egress.
- The slice proofs are bounded (depth 35 and 37), the completion bound holds only for the first request after reset, and the harness leaves out atomics, I/O, maintenance, errors and disabled cores.
- The bound slice properties check the filter superset only on changed lines and bound completion loosely (doc/verification.rst, section 3.6).
- The I/O reference keeps only the first order of commuting operations that its search finds (io_reference_order_sets).
- The fault injection classes the tag and filter error-queue RAMs as tag and filter arrays, so their flip rates also hit queued records (ram_census_queue_kind).
- The mutant table holds one row for each of ten units (mutants_single_row_units).
- The pipeline model does not model the CompAck-wait reservation, and the self-test home still matches a CompAck by requester and txn.
