#######################
Crewel-HN Design Review
#######################

The plan was reviewed once before any design work, against the requirements
alone, in three independent reviews. Each hunted one kind of failure:
ordinary operation, limits with errors and mode changes, and budgets. Every
finding was shown with a failing case and led to a change in the plan, which
the interface specification and the microarchitecture document now carry. The
reviews also checked the 16-grant retry bound, the reset-time walk, the
latency of a snooped dirty forward and the cost of recovery in the
error-injection run, and found no fault in them.

A second reading of the plan against the requirements, with nothing run,
found five more cases (HN-R13 to HN-R17). The interface specification settles
HN-R13 in its read flows (section 4.8), HN-R14 in its eviction flow (section
4.9), HN-R16 in its rules for disabled cores (section 8.3) and HN-R17 by
counting a WriteBack as passed once its DBID has been sent (section 4.14). The
rule of HN-R15 is not written in it. Two further cases (HN-R18 and HN-R19)
came from failing top-level tests and from the victim flow of the snoop
engine, and are settled in sections 4.8 and 4.14.

The restructure of the slice that moved its line storage into register-file
wrappers and the tracker's request fields into a table was reviewed against
the requirements and the changed sections of the microarchitecture document
(sections 5.1, 5.6, 5.7, 6.1, 7 and 8.4), by working concrete cases through
the RTL of the data unit, the memory master, the merge buffer and the tracker
cycle by cycle. The cases were a read in the cycle of a write of the same row
and in the cycle after it, in every store that moved, a prefetched head across
a reset and across a pass that aborts in P4, a correction write-back meeting a
fill of the same way, a merge whose old line and WriteData arrive in either
order, the written bits of an ingress line across reuse and reset, full
queues, and table reads for a tracker freed and reallocated between its pick
and its use. Two faults were found, both in what reaches the error record
(HN-R20 and HN-R21). The other cases found no fault. In every store a read
returns a row written in the cycle before it. Where a read can meet a write of
its own row, the ingress buffer returns the old row as its section states, and
the early fill of the memory read buffer forwards the beat being written.
Reset clears every head, slot and read in flight, and no queue holds a line of
an aborted pass. The correction queue presents its head in every slot B cycle,
and fills wait behind queued corrections. The merge buffer issues only once its
old line is written, and the tracker fetches the old line only after the
WriteData. Bytes of an ingress line that a new WriteData does not write are
never enabled, because beat 0 is always written first. The data unit counts and
flags every buffer error that finds its queue full. A tag or filter record that
finds its ring full is still dropped under an assertion, as before the change,
and the ring drains a record of one or two events in two cycles, which is the
pass rate. The tracker's candidates are checked again at the table read, and
the issue and RSP stages each have their own read port.

The later changes to the tracker's issue, the CompAck order of reused
transaction IDs, the data unit's bank output register and the I/O bridges'
per-ID issue and completion were reviewed against the interface specification
(sections 4.3, 5.2 and 8.3) and the tracker and pipeline sections of the
microarchitecture document (sections 5.1 and 5.2), by working cases through
the RTL of crw_trk_issue, crw_trk_cand, crw_trk_state, crw_trk_entry,
crw_trk_ackw, crw_pipe, crw_ram_sp, crw_dat_arr, crw_io_queue, crw_io_wr and
crw_io_rd cycle by cycle. Two faults were found, both where a requester is
snoop-disabled (HN-R22 and HN-R23), and HN-R23 was there before the changes.
A hang of a flush with one victim tracker per slice, which a top-level test
at the small configuration found, is HN-R24.
The loss of a store to the Atomic of a disabled core, which a top-level test of
disabled cores found, is HN-R25.
The crossbar buffers that a hung core's messages held for ever, found by
reasoning about a disabled core that returns no credit, are HN-R30.
The late and short counts of errors that find a full error queue, which
working a sustained error stream through crw_err_queue and crw_dat_err found,
are HN-R31.
The second count of one snoop timeout and the half-written SnpRespData of a
core disabled between its beats, both found by probing the ports of the block,
are HN-R32 and HN-R33.
The crossbar output that a core disabled between the two beats of a message
held for ever is HN-R34, and the home DAT of an owner held behind its forwards
to a requester that stopped consuming is HN-R35. Both were found from inputs
worked cycle by cycle at the ports.
The second CompData of a ReadOnce whose owner timed out, which the I/O bridge
wrote over a full read buffer entry, is HN-R36.
Two filter hits of one line after a parity error, which the top-level
error_injection_dense run found, are HN-R37. The late count of slot table
errors that find their queue full, found by reasoning and then shown by a
unit test with a fast memory, is HN-R38.
Protocol errors at the slice link that were served or dropped without a
record, found by directed input, are HN-R39 to HN-R41. A tracker assertion
that fired on maintenance commands is HN-R42.
The top-level tests disabled_mid_snpdata and disabled_mid_fwd_compdata
(HN-R33, HN-R34), slow_requester_forwards (HN-R35), snoop_answer_at_expiry
and snoop_answer_at_expiry_victim (HN-R32), readonce_forward_and_home
(HN-R36), prot_undefined_opcode, prot_wrong_source, prot_stray_compack and
prot_stray_wdata (HN-R39 to HN-R41) and mnt_clean_inv_shared_dirty (HN-R42)
were written from the Interface Specification, and each failed on the tree
before these fixes.
The other cases found no fault. Every refusal that the pipe's acknowledge made
is still made before the offer, for the stored, linked and speculative sources
alike. The stored candidate is checked against the busy sets in the cycle it
is offered, the two published busy sets cover P1 to P4 because passes are two
cycles apart, and the filter set compare stays redundant in every
configuration, because each has at least as many filter sets as LLC sets. The
egress line and response slot checks use the pass that the pipe decodes, with
the same function. A request picked in its link cycle that is then taken by
its link offer, or that does not become ready, is dropped from the candidate
register without an offer. A read that moves into a CompAck-wait entry is
counted exactly once by a newer read of its IDs arriving in the move cycle,
and a CompAck in the arrival cycle ends the older read and is not counted.
Reset clears every count. A data array read still reaches the decoder two
cycles after its access, a write to the same bank in the next cycle cannot
change the row already at the bank mux, and a correction is still queued from
the decoded row. In the I/O bridge, two IDs that write one line issue one at a
time, the second once the first one's slot is freed, the beats of a FIXED
burst keep beat order against an INCR burst of the same line, and a read burst
that waits for reorder buffer entries cannot deadlock, because the oldest live
burst can always start and every younger burst that holds entries is fully
walked. An entry pushed in the cycle that its line's slot frees does not wait
on that slot, and reset clears every burst, slot and queue entry. The data
unit and bridge sections of the microarchitecture document were not read
against their RTL, and the cause of the known issue abort_replay_fit60 was not
traced.

Three cases where the home still held the work of a core when it was
disabled, found by reasoning, led to making the disable final until the block
is reset. They are a forwarding owner that goes silent after its forward
(HN-R26), a dirty owner whose core is reset and enabled again (HN-R27), and an
Atomic whose requester is disabled after its DBID (HN-R28).

The per-port flow control from each slice to the ports, which mends a port
that holds its DAT or RSP input and so stalls its slice's messages to every
other port (HN-R43), was reviewed against the interface specification
(sections 1.3, 4.2 and 4.15) and the crossbar, tracker, pipeline and data
path sections of the microarchitecture document, by working cases through the
RTL of crw_slice_egress, crw_pipe, crw_pipe_dwq, crw_dat_egr, crw_trk_issue,
crw_trk_cand, crw_mem_rd, crw_xbar_link, crw_xbar_in and crw_xbar_retry. The
cases were a port that stalls and resumes, several ports stalled at once,
disabled cores, atomics, merge-buffer claims, I/O requesters and retries.
The faults found are HN-R44 to HN-R50. The
review confirmed that passes issue only in even cycles and fills are taken
only in odd cycles, that a fill is pushed in its take cycle or two cycles
later, and that the pipe's response reservations end in the order they were
made.

The per-core share of the rejection store that mends HN-R49 was reviewed as a
plan, before its RTL was written, against the interface specification
(sections 4.2 and 4.15) and the crossbar and retry manager sections of the
microarchitecture document (sections 4.1 and 4.3), by working cases through
crw_xbar_retry, crw_xbar_retry_store, crw_xbar_link, crw_xbar_in and the
slice's REQ path. It confirmed the slack of the hold and that holding one
source at one slice link holds back no other source. It led to three
changes. The count of REQs in flight stops at zero rather than wrapping when
the credit count and the REQ at the slice disagree. A core's entry count
takes a push, a sent Retry and a discard of that core in one cycle as three
terms. The retry testbench models the REQ credit loop and the link's output
register, so that its checks reach the hold's slack. The RTL and the
testbench were read again after they were written, without a run. A probe of
stalled_requester_slice_rsp_small found HN-R51.

The share of each tracker pool that mends HN-R52 was reviewed after its first
RTL was written, against the interface specification (sections 4.2 and 4.15)
and the tracker and retry manager sections of the microarchitecture document,
by working cases through crw_trk_alloc, crw_trk_queue, crw_trk, crw_slice,
crw_xbar_retry, crw_xbar_retry_pool and crw_xbar_link. That version held every
core to its share, and the review showed that four cores streaming misses to
one slice could then keep only about 26 of the 32 general trackers busy, which
perf_miss_stream confirmed at 0.43 lines per cycle. The rule was then limited
to cores without room. The review found no way for a granted request to lose
its reservation and no deadlock between the owed count, the reservations and
``grant_pend``. It found that a reservation given back after a disable is owed
again, so the surplus reservations that follow a disable do not drain, which
is listed as a known issue (owed_after_disable). The rejection store and the
rule as limited to cores without room were not part of that review.

==========
1 Findings
==========

The findings are given in the following table. The last column names the
tests and runs that cover each finding, and records no results. Unit tests
(unit *name* and test) and top-level tests run under ``make test``, the rumur
models under ``make model``, a proof under ``make formal``, and the layout
under ``make pnr``. A test marked "known issue" exists and fails, and is
listed with its reason among the known issues of the top-level tests. A test or
run marked "planned" does not exist yet, so that part of the finding is not
yet covered. The table is updated as the tests land.

+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| ID     | Failing case                             | Severity | Fix                            | Covering test or run                 |
+========+==========================================+==========+================================+======================================+
| HN-R1  | Core A holds X in M. B's ReadUnique of X | high     | A victim tracker goes directly | Top-level                            |
|        | is queued and has not made its pass. A   |          | behind the line's tracker that | model_victim_behind_unpassed_request |
|        | pass for another line evicts X's filter  |          | has made its pass, or at the   | and sf_evict_unpassed. Pipeline      |
|        | entry, and the victim tracker queues     |          | head of the queue.             | model crw_pipeline of make model.    |
|        | behind B. B's pass finds no entry and    |          |                                | Filter superset proof of make formal |
|        | grants E from memory, so A and B both    |          |                                | (planned).                           |
|        | hold X. With four such victims, each     |          |                                |                                      |
|        | behind a tracker that needs a victim,    |          |                                |                                      |
|        | every replay aborts.                     |          |                                |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R2  | A flush walks the LLC first. The filter  | high     | The flush walks the filter     | Top-level flush_traffic, checking    |
|        | walk then back-invalidates a dirty core  |          | first. Dirty data that         | memory against the reference model   |
|        | line and the victim places it in the     |          | maintenance collects goes to   | after the flush (planned, flush not  |
|        | LLC, so the flush ends with memory       |          | memory and invalidates the LLC | built).                              |
|        | stale.                                   |          | copy.                          |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R3  | A scrub or a hit reads way w with a      | high     | A pass that reads a data way   | make test: unit datmem dat_correct   |
|        | single-bit error and queues its          |          | locks it from P4 until its     | and dat_corr_stress, unit pipe       |
|        | correction for slot B. A later WriteBack |          | correction is written.         | slot_sched, top-level                |
|        | or fill writes w first, and the late     |          | Corrections take slot B first, | random_sram_flips. Top-level         |
|        | correction overwrites it with old data.  |          | and a pass that would touch a  | err_inject_scrub_fast and            |
|        |                                          |          | locked way aborts.             | dat_corr_vs_writeback (planned,      |
|        |                                          |          |                                | scrubber not built).                 |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R4  | Line A's filter entry has a parity error | high     | On a parity error the request  | Top-level                            |
|        | and core 3 holds A in M. A ReadShared    |          | uses only snoops that leave no | upgrade_retry_snoop_parity,          |
|        | broadcast without a copy leaves core 3   |          | dirty owner but the requester, | model_parity_readshared_dirty_owner, |
|        | in O while the pass writes no owner, so  |          | and CleanUnique is served as   | model_parity_upgrade_as_readunique   |
|        | the next reader gets stale data. A       |          | ReadUnique.                    | and snoop_upgrade_retried, and       |
|        | retried CleanUnique on the all-present   |          |                                | sf_parity_live_tracker (known issue: |
|        | entry is served as an upgrade and gets   |          |                                | fails).                              |
|        | no data.                                 |          |                                |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R5  | A pass that finds a parity error or a    | high     | Every pass applies its error   | make test: unit tag small_errors and |
|        | tag double-bit error aborts for lack of  |          | actions whether or not it      | full_errors, unit pipe abort_replay  |
|        | a victim tracker. Its row write-back     |          | aborts. A parity entry is      | (tag error actions on passes that    |
|        | either recomputes parity over the bad    |          | rewritten in safe form and a   | abort). Top-level                    |
|        | vector, so the filter under-reports, or  |          | tag with an uncorrectable      | sf_parity_no_victim with every       |
|        | logs the error again on every replay. A  |          | error is written invalid.      | victim tracker busy.                 |
|        | re-encoded double-bit tag can alias      |          |                                |                                      |
|        | another line.                            |          |                                |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R6  | A holds X in M with a WriteBack waiting  | high     | A core cancels its WriteData   | Top-level wb_cross_snpshared_nocopy, |
|        | for DBID. A SnpShared without a copy     |          | only when its snoop answer     | backinv_cross_wb_same_line and       |
|        | leaves A in O, A then sends cancelled    |          | gave the dirty data away.      | model_wb_cross_snpunique,            |
|        | WriteData, and the only dirty copy is    |          |                                | backinv_cross_writeback (known       |
|        | lost.                                    |          |                                | issue: crossing not reached), and    |
|        |                                          |          |                                | the SnpOnce crossing                 |
|        |                                          |          |                                | model_wb_cross_snponce (known issue: |
|        |                                          |          |                                | ReadOnce not served). Protocol model |
|        |                                          |          |                                | crw_protocol of make model.          |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R7  | Invalidated cores stayed in the filter.  | high     | The pass writes the state at   | Top-level snoop_upgrade_retried,     |
|        | A retried CleanUnique from an            |          | the tracker's completion and   | snoop_upgrade_retried_readunique and |
|        | invalidated core then found itself       |          | removes every core sent an     | model_invalidated_core_removed, and  |
|        | present and was granted M without data.  |          | invalidating snoop.            | model_parity_safe_form_then_upgrade  |
|        |                                          |          |                                | (known issue: fails). Protocol model |
|        |                                          |          |                                | crw_protocol of make model.          |
|        |                                          |          |                                |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R8  | One FIFO per slice at the crossbar's DAT | high     | The slice DAT input selects by | make test: unit xbar hol_dat and     |
|        | input blocks on its head message. Eight  |          | destination from a shared      | dat_throughput, top-level            |
|        | slices over 16 ports saturate near 0.76  |          | buffer, with one match per     | perf_hit_throughput.                 |
|        | beats per slice, or 3.06 lines per cycle |          | cycle.                         |                                      |
|        | against 3.6.                             |          |                                |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R9  | A one-port array busy for both cycles of | medium   | The macros take one operation  | make test: unit pipe hit_stream,     |
|        | its two-cycle read serves one read and   |          | per cycle, and the second      | top-level perf_hit_throughput. Slice |
|        | one write per four cycles, 0.25 passes   |          | cycle of latency is an output  | layout of make pnr (planned, no pnr  |
|        | per cycle.                               |          | register.                      | target yet).                         |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R10 | The 2-bit RRPV had no protection, so     | high     | One parity bit covers the RRPV | make test: unit tag small_errors and |
|        | about 2 in 46 tag flips would be missed  |          | and the hint.                  | full_errors, which check             |
|        | by the log in the error-injection run.   |          |                                | replacement-bit flips against the    |
|        |                                          |          |                                | error events. Top-level              |
|        |                                          |          |                                | error_injection_target.              |
|        |                                          |          |                                |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R11 | A streaming miss holds its tracker about | high     | CompAck-wait entries free the  | make test: unit trk                  |
|        | 64 cycles with its CompAck, so one       |          | tracker after the last beat,   | ackwait_pressure, unit pipe          |
|        | request every two cycles needs 32        |          | maintenance uses the victim    | miss_stream, top-level               |
|        | trackers, and the general pool had 31.   |          | pool, and the general pool is  | perf_miss_stream.                    |
|        |                                          |          | 32.                            |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R12 | The hit latency summed to 16 or 17       | medium   | New requests enter P0 on       | make test: top-level                 |
|        | cycles, not 14, leaving one cycle of     |          | arrival with the CAM compare   | perf_hit_latency, unit xbar latency, |
|        | margin.                                  |          | overlapped, and hit data       | unit pipe hit_stream, unit datmem    |
|        |                                          |          | bypasses an empty egress FIFO. | dat_egress (egress bypass).          |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R13 | Core A holds X in O and B in S. A        | high     | ReadUnique is forwarded only   | Top-level                            |
|        | ReadUnique of D is forwarded by A at     |          | when the owner is the only     | ru_forward_sharer_no_credit and      |
|        | once while B's port has no SNP credit,   |          | other holder (RU2). Otherwise  | model_readunique_owner_with_sharers. |
|        | so D writes X while B still reads the    |          | every holder gets              |                                      |
|        | old value.                               |          | SnpInvalidate and the home     |                                      |
|        |                                          |          | sends the data after the last  |                                      |
|        |                                          |          | answer (RU3).                  |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R14 | A's EvictClean of a clean X is retried.  | high     | EvictClean gets DBID only      | Top-level                            |
|        | B reads X unique, writes it and writes   |          | while its requester is present | evictclean_retried_invalidated.      |
|        | it back to memory. A's resent EvictClean |          | in the filter, and a pass      |                                      |
|        | gets DBID and its old data is installed  |          | removes every core it          |                                      |
|        | in the LLC over the newer memory value.  |          | invalidates (HN-R7), so the    |                                      |
|        |                                          |          | resent EvictClean gets Comp.   |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R15 | A pass reads dirty victim V for memory   | high     | A victim read whose way the    | Top-level llc_victim_correction,     |
|        | and writes the new line N into the same  |          | same pass rewrites corrects or | which plants one single-bit error in |
|        | way. A single-bit error in V is found in |          | poisons only the copy sent to  | every way of the set. Pipeline model |
|        | P8 and its correction is written back    |          | memory and writes nothing back | case                                 |
|        | over N, so a read of N returns V.        |          | to the way.                    | model_pipe_victim_read_correction.   |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R16 | A snoop to core A times out and A is     | high     | When a core is disabled every  | Top-level snoop_timeout_outstanding  |
|        | disabled. A's later CompAck, WriteData   |          | slice ends its CompAck and     | (known issue: Grants and retry       |
|        | and granted request are dropped, so its  |          | WriteData waits, poisons the   | counts of the disabled core are not  |
|        | CompAck-wait entry, its writeback        |          | data still expected from it,   | released).                           |
|        | tracker and the entry reserved by its    |          | and releases its Grant         |                                      |
|        | Grant are held forever and the slice     |          | reservations and pending retry |                                      |
|        | fills up.                                |          | counts.                        |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R17 | A clean by range reaches X after A's     | high     | A maintenance tracker goes     | Top-level mnt_clean_behind_writeback |
|        | WriteBack of X has its DBID but before   |          | behind any WriteBack or        | (known issue: maintenance not        |
|        | its data has arrived. The maintenance    |          | EvictClean of its line that    | built).                              |
|        | tracker goes ahead of the WriteBack,     |          | has been sent DBID. Those need |                                      |
|        | finds nothing to write and completes,    |          | no further tracker, so no      |                                      |
|        | and memory keeps the old value.          |          | deadlock follows.              |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R18 | Cores 0 and 1 share X. Core 1's          | high     | A ReadShared that finds the    | Top-level                            |
|        | CleanUnique invalidates core 0, whose    |          | safe form sends SnpInvalidate  | model_parity_safe_form_then_upgrade  |
|        | own CleanUnique is retried. X's entry    |          | to every other core and writes | and                                  |
|        | then gets a parity error, and core 2's   |          | the requester alone, granted E | model_parity_readshared_dirty_owner. |
|        | ReadShared broadcasts SnpShared and      |          | (RS5).                         | Protocol model crw_protocol of make  |
|        | writes every core present, so core 0's   |          |                                | model.                               |
|        | resent CleanUnique is answered as an     |          |                                |                                      |
|        | upgrade without data.                    |          |                                |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R19 | A filter eviction back-invalidates an    | low      | A silent target poisons a      | Top-level                            |
|        | entry with owner none, and one of its    |          | back-invalidated line only     | backinv_silent_sharer_clean.         |
|        | sharers is snoop-disabled. The line is   |          | when it was the evicted        |                                      |
|        | written poisoned although the LLC or     |          | entry's owner or the entry was |                                      |
|        | memory holds its current data.           |          | unknown.                       |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R20 | A CompData line waits in row 0 of the    | low      | The error table gets rows for  | Unit datmem dat_egress_error         |
|        | egress array behind two lines in the     |          | the egress FIFO and for the    | (egress flips under link             |
|        | slots while the link is stalled, and row |          | lost-error event, and each     | backpressure, each event checked     |
|        | 0 has a single-bit flip. Its read raises |          | gets an ERR_SYND code of its   | against its row and code 0x40) and   |
|        | an event of source data, severity 0, SET |          | own in section 8.2 (for        | dat_err_overflow (lost-error events  |
|        | 0, SYND 0 and no address, which the      |          | example bit 6 set, as for the  | with code 0x80).                     |
|        | error table reads as an ingress buffer   |          | memory line buffers), set by   |                                      |
|        | error in buffer line 0 of tracker 0,     |          | crw_dat_egr and crw_dat_err.   |                                      |
|        | whose line was never read. A lost-error  |          |                                |                                      |
|        | event of the data unit logs the same     |          |                                |                                      |
|        | fields.                                  |          |                                |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R21 | A memory read of line L is accepted into | medium   | A lookup for AR that finds a   | Unit datmem mem_slot_table_ue, which |
|        | slot 5 while AR is stalled, so the slot  |          | double-bit error sets a poison | flips two bits of a waiting slot's   |
|        | waits for its table lookup. Two          |          | flag of the slot, cleared at   | table row and checks that both beats |
|        | low-order bits of the line address in    |          | accept, which poisons both     | of the fill are poisoned and that    |
|        | row 5 of the slot table flip. The lookup |          | beats of the fill. The tracker | one severity 1 event is logged, and  |
|        | decodes a double-bit error and returns L |          | knows its line, so the error   | mem_slot_table_ce, which flips one   |
|        | with both bits flipped, the AR goes to   |          | becomes severity 1 and the     | bit and checks the AR line and the   |
|        | that line, and memory answers OKAY. The  |          | table row is changed to poison | corrected events.                    |
|        | slot holds no poison, so the line is     |          | the line.                      |                                      |
|        | filled to the tracker unpoisoned and     |          |                                |                                      |
|        | reaches the requester and the LLC as L.  |          |                                |                                      |
|        | Only a record of severity 2 without      |          |                                |                                      |
|        | address is logged, against the           |          |                                |                                      |
|        | requirement that no uncorrectable error  |          |                                |                                      |
|        | leaves the block unpoisoned.             |          |                                |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R22 | Core 1's read of line A has made its     | low      | A tracker entry of a disabled  | Unit trk compack_skip_disable, which |
|        | pass and waits for its CompAck. Core 1   |          | requester clears its count of  | fails without the fix. Unit trk      |
|        | reuses the txn for a read of line B,     |          | older reads, because the       | compack_skip_control runs the same   |
|        | which counts the read of A, and B has    |          | disable ends every older read  | case with the read of A ended by its |
|        | not made its pass. Core 1 is             |          | of that requester at once      | CompAck instead.                     |
|        | snoop-disabled, which ends the read of A |          | (crw_trk_entry). A CompAck-    |                                      |
|        | without a CompAck, and SNP_DISABLE is    |          | wait entry of a disabled       |                                      |
|        | cleared before B's pass, without a reset |          | requester ends at once.        |                                      |
|        | of the core. B's pass expects a CompAck. |          |                                |                                      |
|        | The one CompAck that core 1 sends is     |          |                                |                                      |
|        | skipped for the read of A, so B's entry  |          |                                |                                      |
|        | never ends, and every later request of   |          |                                |                                      |
|        | line B waits behind it in the line CAM.  |          |                                |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R23 | Core 1's read of line B waits in the     | low      | Every entry marks a requester  | Unit trk disabled_queued_read, which |
|        | line queue behind another core's tracker |          | that is snoop-disabled while   | fails without the fix. Mutant 60 of  |
|        | of B, whose snoop may take up to the     |          | the entry is live, and treats  | make mutants.                        |
|        | 4,608-cycle timeout. Core 1 is           |          | it as disabled until the entry |                                      |
|        | snoop-disabled, is reset, and its        |          | frees, also after the bit is   |                                      |
|        | SNP_DISABLE bit is cleared before the    |          | cleared. The pass of such a    |                                      |
|        | read makes its pass. The pass then       |          | read expects no CompAck, and a |                                      |
|        | expects a CompAck that the reset core    |          | WriteBack that waits for DBID  |                                      |
|        | never sends, so the read and its line    |          | or WriteData is placed         |                                      |
|        | are held for ever. Nothing ends a read   |          | poisoned (crw_trk_entry).      |                                      |
|        | of a disabled core that has not made its |          |                                |                                      |
|        | pass.                                    |          |                                |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R24 | At CrwCfgSmall a flush reaches its LLC   | high     | While no victim tracker is     | Top-level flush_one_victim_walk      |
|        | walk, and the walk tracker holds the     |          | free, every victim tracker,    | (flush_under_traffic at seed 604)    |
|        | slice's only victim tracker. General     |          | walk and set/way kinds         | in the small list of                 |
|        | trackers 0 and 2 need filter victims, so |          | included, goes ahead of the    | make test-small.                     |
|        | their passes abort in P4 and are ready   |          | requests at issue.             |                                      |
|        | again at once. Tracker 2 and the walk    |          |                                |                                      |
|        | tracker are in LLC set 0. Each time the  |          |                                |                                      |
|        | set interlock frees set 0, the round     |          |                                |                                      |
|        | robin picks tracker 2 first, and then    |          |                                |                                      |
|        | tracker 0 of set 9 while set 0 is busy.  |          |                                |                                      |
|        | The walk never passes, no tracker frees, |          |                                |                                      |
|        | and every later request is retried.      |          |                                |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R25 | Core 1 stops answering snoops while its  | high     | An Atomic whose requester is   | Top-level disabled_atomic_operand,   |
|        | Atomic of line A waits behind core 4's   |          | disabled before DBID is not    | and disable_every_stage at seeds     |
|        | ReadUnique of A. The ReadUnique times    |          | performed. Its tracker places  | 451, 452 and 453. Mutant 69 of make  |
|        | out on core 1, core 1 is snoop-disabled, |          | the line that its snoops       | mutants.                             |
|        | and core 4 stores to A and holds it      |          | collected, or the poison of a  |                                      |
|        | dirty. The Atomic then passes, snoops    |          | silent owner, and the          |                                      |
|        | core 4 and collects its dirty line, and  |          | placement pass sends no        |                                      |
|        | frees without DBID because its requester |          | CompData to the requester      |                                      |
|        | is disabled. The collected line is never |          | (crw_trk_entry, pass_kind_of). |                                      |
|        | placed, so a later read of A gets the    |          |                                |                                      |
|        | memory value with no poison and core 4's |          |                                |                                      |
|        | store is lost.                           |          |                                |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R26 | Core 2's ReadShared of line A snoops its | high     | A requester sends CompAck      | Unit trk forward_lost, which fails   |
|        | owner, core 1, with a forward. Core 1    |          | within 1,024 cycles of its     | without the fix. Top-level           |
|        | sends its CompData to core 2, which      |          | data. A read whose snoop ends  | disabled_owner_after_forward and its |
|        | sends its CompAck, and core 1 is then    |          | with a silent target, a        | _timeout run. The slice property     |
|        | disabled by a timeout of another snoop   |          | poisoned line and no forward   | a_one_completion completes such a    |
|        | before its SnpResp reaches the home. The |          | waits 1,536 to 2,048 cycles    | read by its CompAck.                 |
|        | home counts core 1 silent, places A      |          | for its CompAck before its     |                                      |
|        | poisoned and sends core 2 its own        |          | read pass, and makes none when |                                      |
|        | CompData too, so core 2 gets two answers |          | the CompAck arrives before or  |                                      |
|        | to one read.                             |          | in that time (crw_trk_entry).  |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R27 | Core 1 holds line A in M and is disabled | high     | SNP_DISABLE is cleared only by | Unit ras snp_disable, in which       |
|        | by a timeout of another line. Software   |          | reset, so every later snoop of | writes of 0 and 1 leave every bit    |
|        | resets core 1 and clears its SNP_DISABLE |          | core 1 completes at once as a  | set. Top-level                       |
|        | bit. A later read of A snoops core 1,    |          | silent owner and A is served   | disabled_dirty_owner_poison and its  |
|        | which answers I, and is served the stale |          | poisoned (crw_ras). The        | _timeout run, and ras_snp_disable.   |
|        | LLC or memory copy without poison.       |          | reference model keeps the      |                                      |
|        |                                          |          | poison of such a line after    |                                      |
|        |                                          |          | the reset of its core.         |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R28 | Core 1's Atomic of line A has collected  | medium   | An Atomic whose requester is   | Unit trk atomic_disabled_after_dbid  |
|        | A from its snoops and has been sent      |          | disabled after DBID is not     | (dirty data, nothing, silent owner), |
|        | DBID. Core 1 is then disabled, so its    |          | performed either. It releases  | which fails without the fix. Top-    |
|        | WriteData never comes. The Atomic runs   |          | its merge buffer entry, places | level disabled_atomic_dbid_owner and |
|        | its merge without the operand, and A is  |          | the line that its snoops       | disabled_atomic_dbid_sharer.         |
|        | placed poisoned although no data was     |          | collected, poisoned only by a  |                                      |
|        | lost.                                    |          | silent owner, and places       |                                      |
|        |                                          |          | nothing when they collected    |                                      |
|        |                                          |          | neither (crw_trk_entry).       |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R29 | Core 1 sends reads of lines A to E with  | high     | CompData carries the index of  | Unit trk compack_exact_five and      |
|        | one txn, each after the CompData of the  |          | the entry that holds the read  | txn_reuse_open, which fail on the    |
|        | one before, and the crossbar holds their |          | until its CompAck, a           | counting design, and                 |
|        | CompAcks. Each read counts the older     |          | CompAck-wait entry reserved at | compack_exact_four, which it passes. |
|        | reads of its IDs, up to three, so the    |          | the filter pass (48 to 55) or  | Top-level                            |
|        | read of E counts three of the four. When |          | the read's tracker, and the    | compack_five_reads_one_txn,          |
|        | the CompAcks arrive in order, the fourth |          | CompAck returns it             | compack_four_reads_one_txn,          |
|        | ends the reads of D and E at once, and   |          | (crw_trk_ackw, crw_trk_queue,  | compack_illegal_reuse_logged and     |
|        | E's line is unlocked while its CompAck   |          | crw_pipe_hdr). A reuse of the  | compack_legal_reuse_after_forward.   |
|        | is still on its way. A tracker index     |          | txn of a read whose completion | The slice property a_compack_index.  |
|        | alone does not help, because a tracker   |          | has not left is logged as code |                                      |
|        | that moved into a CompAck-wait entry can |          | 6.                             |                                      |
|        | take a later read of the same txn.       |          |                                |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R30 | Core 6 stops taking messages and returns | high     | Once every slice treats a core | Unit xbar hung_core, which fails     |
|        | no credit while the crossbar holds       |          | as disabled, its port outputs  | without the fix.                     |
|        | CompData, two Retries and a Grant for    |          | take every message held for it |                                      |
|        | it. The disable withdraws the Grant and  |          | without a credit and send      |                                      |
|        | Retries and drops the snoops, but the    |          | none, so the buffers drain in  |                                      |
|        | CompData, Comp and forwarded lines for   |          | order and return their credits |                                      |
|        | core 6 stay in the slice link and port   |          | (crw_xbar_out, crw_xbar_port). |                                      |
|        | buffers for ever. Those buffers then     |          |                                |                                      |
|        | hold fewer entries for the other cores'  |          |                                |                                      |
|        | traffic, and their credits never return. |          |                                |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R31 | Under a sustained error stream, tag      | high     | A lost record or buffer error  | Unit tag small_error_queue_full,     |
|        | passes with 16 errors each find the tag  |          | is counted at once past the    | unit sf small_queue_full and         |
|        | error queue full. Each lost record was   |          | queue, every error under its   | full_queue_full, unit datmem         |
|        | counted as one error of its worst        |          | own severity, with a contained | dat_err_sustained, unit ras lost,    |
|        | severity, and only once the queue was    |          | and an uncontained flag        | top-level ras_error_stream.          |
|        | empty, so ERR_COUNT was low and late by  |          | (err_lost_t into crw_ras_err). |                                      |
|        | far more than 32 cycles. A buffer error  |          | The tag and filter queues also |                                      |
|        | that found the data lane queue full      |          | take no record that would hold |                                      |
|        | waited in the same way.                  |          | more than 20 events.           |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R32 | Core 1 holds line A in M, and core 2's   | medium   | An answer that arrives in the  | Unit snp late_answer, which sweeps   |
|        | ReadShared of A snoops it with a copy    |          | cycle its snoop times out is   | the SnpResp from three cycles before |
|        | and a forward. Core 1's SnpResp (fwded,  |          | late, refused and logged as a  | to three after the expiry cycle in   |
|        | copy) reaches the slice in the cycle in  |          | protocol error, so the timeout | three answer forms and fails without |
|        | which the snoop times out. The snoop     |          | leaves no answer missing. The  | the fix.                             |
|        | engine takes it, so the announced        |          | assertion a_expire_once holds  |                                      |
|        | SnpRespData is missing once more after   |          | a tracker to one timeout per   |                                      |
|        | the timeout, the tracker expires again,  |          | snoop set (crw_snp).           |                                      |
|        | and the timeout is counted and logged    |          |                                |                                      |
|        | twice with the disable set twice. A      |          |                                |                                      |
|        | victim's SnpInvalidate answered in that  |          |                                |                                      |
|        | cycle does the same.                     |          |                                |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R33 | Core 1 owns line A, forwards it to core  | low      | A SnpRespData that is not      | Unit snp split_data, which disables  |
|        | 2 for a SnpShared with a copy, sends its |          | complete when its sender is    | the core 0 to 20 cycles after beat   |
|        | SnpResp (fwded, copy) and beat 0 of its  |          | disabled or its snoop times    | 0, with beat 1 never sent or sent 0, |
|        | SnpRespData, and is then disabled before |          | out is discarded. The snoop    | 1 or 4 cycles after the disable, and |
|        | beat 1. The snoop engine counted the     |          | completes without data and     | fails without the fix.               |
|        | announced data as received, so the       |          | poisoned, and later beats of   |                                      |
|        | tracker took the half-written ingress    |          | it are refused, because the    |                                      |
|        | line as the line that core 1 returned.   |          | engine expects data only from  |                                      |
|        | The line was placed poisoned, but an     |          | a core whose answer is still   |                                      |
|        | Atomic merged into the half line rather  |          | missing (crw_snp).             |                                      |
|        | than the LLC line.                       |          |                                |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R34 | Core D sends beat 0 of its SnpRespData   | high     | Once every slice treats a core | Unit xbar cut_to_slice and           |
|        | to a slice and stops, and SNP_DISABLE[D] |          | as disabled, its port inputs   | cut_to_core, which fail without the  |
|        | is set 0 to 20 cycles later. The slice   |          | report each started message    | fix.                                 |
|        | link's DAT output stays locked to D's    |          | whose second beat is not in    |                                      |
|        | input for good, so no later DAT reaches  |          | the crossbar, and the output   |                                      |
|        | that slice and its Atomics and reads     |          | drops the lock. A slice output |                                      |
|        | wait for ever. A core port's DAT output  |          | ends the message after beat 0. |                                      |
|        | hangs in the same way when a forwarding  |          | A core port output closes a    |                                      |
|        | core stops between the two beats of its  |          | forward with a poisoned beat 1 |                                      |
|        | CompData.                                |          | (crw_xbar_in, crw_xbar_out,    |                                      |
|        |                                          |          | crw_xbar_port).                |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R35 | Core O forwards CompData to a requester  | high     | A core port keeps DAT for the  | Unit xbar fwd_stall, which fails     |
|        | that has stopped consuming DAT. The      |          | home and forwarded CompData in | with the shared buffer and credit    |
|        | forwards fill the one DAT buffer of O's  |          | buffers of their own, and      | count.                               |
|        | crossbar port and hold every DAT credit  |          | forwards spend a FWD credit    |                                      |
|        | of O, so O's SnpRespData waits in O      |          | counter of their own with its  |                                      |
|        | until its snoops time out, O is disabled |          | own credit return (fwd_credit, |                                      |
|        | and its dirty lines are served poisoned. |          | Interface Specification 4.2).  |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R36 | Core 1 holds line A in E. Bridge 0 reads | high     | Each beat is taken from the    | Unit io io_two_compdata, which fails |
|        | A, and core 1 forwards CompData for the  |          | first CompData that brings it. | without the fix.                     |
|        | SnpOnce but sends its SnpResp after the  |          | A poisoned home copy that      |                                      |
|        | snoop has timed out, so the home sends   |          | comes before any forward       |                                      |
|        | the bridge its own poisoned CompData as  |          | reserves the read's txn for    |                                      |
|        | well. The bridge wrote both copies into  |          | 512 to 1,024 cycles or until   |                                      |
|        | the read buffer entry of the read's      |          | the forward ends, and the slot |                                      |
|        | slot, the second over beats that were    |          | is reissued at once with the   |                                      |
|        | already valid (a_fill_expected), and it  |          | next generation in txn bits    |                                      |
|        | freed the slot on the home's copy, so a  |          | 7:4 (crw_io).                  |                                      |
|        | forward arriving after that could fill   |          |                                |                                      |
|        | the entry of the next read of the slot.  |          |                                |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R37 | Core 2 holds line A in filter way 0 of a | high     | An entry in safe form hits     | Unit sf stale_entry_dup_hit, which   |
|        | set, and way 1 still has the tag of A    |          | only where no other way of the | fails without the fix. Top-level     |
|        | from an entry that was cleared, because  |          | set holds the line, the lowest | error_injection_dense.               |
|        | a cleared entry keeps its tag. A flip in |          | of several safe-form hits is   |                                      |
|        | the presence or parity bits of way 1     |          | taken, and the pass            |                                      |
|        | makes the read give way 1 in safe form   |          | invalidates the others         |                                      |
|        | with the tag of A, so a lookup of A hits |          | (crw_set_pipe, crw_sf). A      |                                      |
|        | ways 0 and 1. The hit select merges the  |          | cleared tag would still name a |                                      |
|        | way numbers and states of both, and the  |          | real line of the set, so the   |                                      |
|        | pass updates a wrong way. The top-level  |          | entry keeps it.                |                                      |
|        | error_injection_dense run stops on       |          |                                |                                      |
|        | a_hit_onehot in slice 1 at cycle 20,042. |          |                                |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R38 | With a fast memory, a stream of reads    | medium   | An error that finds the slot   | Unit datmem mem_slot_table_stream,   |
|        | whose slot table rows each hold a        |          | table queue full is counted at | which fails without the fix, and     |
|        | single-bit flip gives a slot table error |          | once past the queue, under its | mem_slot_table_storm, both checking  |
|        | on most lookups, and the two-entry error |          | own severity, through the      | the 32 cycles for every slot table   |
|        | queue of the slot table stays full. An   |          | memory source's err_lost_t     | error. Unit ras lost.                |
|        | error that found it full was counted and |          | into crw_ras_err               |                                      |
|        | left as a lost-error event only once the |          | (crw_mem_tab).                 |                                      |
|        | queue was empty, so it reached ERR_COUNT |          |                                |                                      |
|        | more than 32 cycles after its detection. |          |                                |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R39 | Core 3 sends a REQ with opcode 12. The   | low      | The REQ lane of                | Unit ingress req_refused, which      |
|        | slice answers Comp with RespErr and      |          | crw_slice_ingress logs an      | fails without the fix.               |
|        | returns the credit, but logs nothing, so |          | undefined opcode as code 1     |                                      |
|        | the protocol error is neither recorded   |          | with the request's address,    |                                      |
|        | nor counted.                             |          | under the lowest code that     |                                      |
|        |                                          |          | applies.                       |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R40 | Core 3 sends WriteUniqueFull of line A.  | medium   | crw_slice_ingress checks the   | Unit ingress req_refused, which      |
|        | The slice serves it as a bridge's write  |          | opcode of every request        | fails without the fix.               |
|        | and sends DBID, so a core that then      |          | against its source node. A     |                                      |
|        | sends no WriteData holds its tracker for |          | request not allowed from its   |                                      |
|        | good. A core's ReadOnce gets CompData,   |          | node is logged as code 1 and   |                                      |
|        | and a bridge's ReadShared is served as a |          | reaches the tracker as an      |                                      |
|        | core's. Nothing is logged.               |          | undefined opcode, so it is     |                                      |
|        |                                          |          | answered with Comp, RespErr    |                                      |
|        |                                          |          | and state I, and is sent no    |                                      |
|        |                                          |          | DBID.                          |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R41 | Core 2 sends a CompAck with dbid 60, or  | medium   | The tracker flags a CompAck    | Unit trk compack_unmatched and unit  |
|        | one that names an empty CompAck-wait     |          | that ends no read, and gives   | ingress wdata_unexpected, which fail |
|        | entry, and two beats of WriteData to a   |          | the ingress the trackers that  | without the fix. Unit trk            |
|        | WriteBack tracker that has not sent      |          | wait for WriteData. The        | wdata_wait_dbid.                     |
|        | DBID. The CompAck is dropped and the     |          | ingress drops WriteData for    |                                      |
|        | WriteData is written into that tracker's |          | any other index. Both are      |                                      |
|        | ingress line, and neither is logged.     |          | logged as code 3 without       |                                      |
|        |                                          |          | address on the RSP and DAT     |                                      |
|        |                                          |          | lanes (crw_trk,                |                                      |
|        |                                          |          | crw_slice_ingress, crw_slice). |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R42 | Cores 1 and 2 share line A, which the    | low      | The lock rule that the         | Unit trk mnt_unlock_in_snoop, which  |
|        | LLC holds dirty. CLEAN_INV_RANGE of A    |          | assertions check (lock_ok_o of | fails without the fix.               |
|        | reads the way as a hit of its victim     |          | crw_trk_entry) lets a victim   |                                      |
|        | tracker, which locks it, and snoops both |          | tracker's lock be released     |                                      |
|        | cores. The read returns clean and the    |          | while it waits in TrkSnp,      |                                      |
|        | pipe releases the lock while the tracker |          | because a maintenance read     |                                      |
|        | waits for the snoop answers, and the     |          | does not wait for its snoops.  |                                      |
|        | assertion a_unlock0_locked fires on      |          | Request trackers keep the rule |                                      |
|        | correct operation.                       |          | of TrkPost and TrkMerge.       |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R43 | Core R stops consuming DAT and reads     | high     | The link keeps two entries of  | stalled_requester_slice_dat,         |
|        | XbarDatDepth + 4 new lines of slice S.   |          | each channel for every port    | stalled_requester_slice_rsp,         |
|        | Their CompData fills S's link DAT        |          | plus a shared part and returns | stalled_requester_retry_rsp,         |
|        | buffer, the slice has no DAT credit for  |          | credits per port. The slice    | stalled_cores_random_rsp and         |
|        | any port, and a hit of core X waits      |          | commits a CompData, Comp or    | stalled_cores_random_dat, each also  |
|        | until R consumes. The same holds on RSP  |          | DBID only when its port has    | at CrwCfgSmall, where                |
|        | for Comps, and in the retry manager for  |          | room, counted from P0, the     | stalled_requester_slice_rsp_small is |
|        | a Retry held in an offer register for R. |          | fill take and the response     | a known issue. Unit egress           |
|        |                                          |          | take to the credit, so its     | stalled_port, unit xbar link_stall   |
|        |                                          |          | in-order queues never wait.    | and link_stall_many, unit trk        |
|        |                                          |          | The retry manager sends the    | room_stall, unit datmem              |
|        |                                          |          | next Retry whose core allows   | mem_fill_room, unit retry hung_rsp,  |
|        |                                          |          | and gives back an offer after  | hung_rsp_retry and hung_rsp_grant.   |
|        |                                          |          | 32 cycles without allow        |                                      |
|        |                                          |          | (crw_slice_egress,             |                                      |
|        |                                          |          | crw_trk_issue, crw_mem_rd,     |                                      |
|        |                                          |          | crw_xbar_link,                 |                                      |
|        |                                          |          | crw_xbar_retry).               |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R44 | With the room mask applied to the issue  | high     | An entry without room counts   | Unit trk room_stall and room_mix.    |
|        | candidates' ready vector only, an entry  |          | as neither ready nor waiting,  |                                      |
|        | of R that waits without room is marked   |          | so it is never marked starved  |                                      |
|        | starved when the round passes it, and    |          | or held (crw_trk_issue).       |                                      |
|        | the candidate register then holds it     |          |                                |                                      |
|        | with no valid offer, so no stored entry  |          |                                |                                      |
|        | of any core issues.                      |          |                                |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R45 | A DBID or Comp for R is loaded into the  | high     | The response is offered while  | Unit trk room_stall.                 |
|        | tracker's response register, which moves |          | its entry asks for it, and the |                                      |
|        | its entry on and takes a merge buffer    |          | entry moves on and the merge   |                                      |
|        | entry at the load, and R then has no     |          | buffer entry is taken only at  |                                      |
|        | room. The register cannot be given back  |          | the take. A response not taken |                                      |
|        | without losing the message, and holds    |          | is replaced by the next        |                                      |
|        | every response of the slice.             |          | candidate (crw_trk_issue).     |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R46 | An atomic's old-line read pushes a       | high     | A claimed push ends its        | Unit egress random, and the atomic   |
|        | CompData line that the merge buffer      |          | reservation and adds no beats  | and I/O partial-write top-level      |
|        | claims before the egress. Counting it as |          | (crw_slice_egress).            | tests.                               |
|        | beats owed to the requester leaks two    |          |                                |                                      |
|        | beats per claim, and after three claims  |          |                                |                                      |
|        | the core has no DAT room in that slice.  |          |                                |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R47 | A fill offer for R is held in a flop     | high     | The fill offer toward the pipe | Unit datmem mem_fill_room and        |
|        | while R loses room in the cycle before,  |          | is masked by the room of its   | small_mem_fill_room, with the link   |
|        | and the pipe takes it, so R's owed beats |          | tracker in the same cycle, and | assertion a_dat_arrival_room.        |
|        | pass its link allotment and the link has |          | an offer that loses room is    |                                      |
|        | no entry for the arrival.                |          | withdrawn and made again later |                                      |
|        |                                          |          | from the read buffer           |                                      |
|        |                                          |          | (crw_mem_rd).                  |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R48 | Line reservations of passes held until   | medium   | A pass's reservation ends at   | perf_miss_stream.                    |
|        | P9 and fill reservations counted with    |          | its P8 push, or in P5 when its |                                      |
|        | their pushed beats take about 31         |          | outcome shows no delivery, and |                                      |
|        | beat-cycles per missed line, so a miss   |          | a fill's at its push           |                                      |
|        | stream of four cores in one slice        |          | (crw_slice_egress).            |                                      |
|        | reaches about 0.40 lines per cycle       |          |                                |                                      |
|        | against 0.5.                             |          |                                |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R49 | A core that holds its RSP credits has    | high     | Each core has a share of the   | Unit retry and retry_small           |
|        | about 9 to 12 rejections waiting for     |          | store (XbarReqDepth + 2        | share_one, share_three, share_resume |
|        | their Retries in one slice's rejection   |          | entries), held as a FIFO of    | and share_many,                      |
|        | store, and the store's REQ hold then     |          | that depth, and is held alone  | stalled_cores_retry_share and its    |
|        | stops the REQs of every core to that     |          | at that slice link once its    | small form.                          |
|        | slice.                                   |          | entries and REQs in flight     |                                      |
|        |                                          |          | reach it (crw_xbar_retry,      |                                      |
|        |                                          |          | crw_xbar_retry_store).         |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R50 | A filter victim falls on a line whose    | medium   | The victim parks its presence  | Unit trk victim_parked and           |
|        | passed read waits for its requester,     |          | and owner state on the passed  | victim_parked_small,                 |
|        | which holds its DAT credits, for its     |          | transaction it waits for and   | victim_wait_stalled_read,            |
|        | CompData or its CompAck, so the victim   |          | frees its tracker, and the     | victim_evict_stalled_read and their  |
|        | tracker waits until that core consumes.  |          | transaction keeps its line     | small forms,                         |
|        | Once every victim tracker is held in     |          | until the victim has a tracker | stalled_cores_random_dat_small.      |
|        | this way, the passes of other cores that |          | again (crw_trk_vic,            |                                      |
|        | need one abort and replay.               |          | crw_trk_ackw, crw_trk_entry).  |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R51 | The retry manager asks for reservations  | medium   | grant_pend counts only the     | Unit xbar give_back and share_held,  |
|        | while its recorded rejections exceed the |          | rejections of cores that can   | stalled_requester_slice_rsp_small.   |
|        | reservations it holds, also for a core   |          | be granted, reservations       |                                      |
|        | whose RSP output has stalled, and gives  |          | beyond them are given back,    |                                      |
|        | spares back only for disabled cores.     |          | and the slice owes each given- |                                      |
|        | Every entry of a pool can then stay      |          | back reservation again         |                                      |
|        | reserved for a stalled core, and another |          | (crw_xbar_retry_pool,          |                                      |
|        | core's request to that pool is retried.  |          | crw_trk_alloc).                |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R52 | A core that stops consuming DAT or RSP   | high     | A core without DAT or RSP room | Unit trk share_limit,                |
|        | keeps every tracker that its requests    |          | at the slice is accepted only  | share_limit_small and retry_storm,   |
|        | have taken, because a request is         |          | while it holds fewer busy      | stalled_requester_pool_dat,          |
|        | accepted whenever its pool has a free    |          | entries of the pool than the   | stalled_requester_pool_rsp and their |
|        | entry and an entry whose requester has   |          | pool has entries not busy, and | small forms.                         |
|        | no room only waits. Its requests can     |          | is passed over for Grants      |                                      |
|        | take a whole pool, and other cores are   |          | while it does not              |                                      |
|        | retried and never granted until it       |          | (crw_trk_alloc,                |                                      |
|        | consumes again.                          |          | crw_xbar_retry_pool).          |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
| HN-R53 | The rejection store is sized for three   | high     | The store is one FIFO of its   | Unit retry and retry_small           |
|        | cores at their share. With twelve cores  |          | share per core, so no          | share_many, stalled_cores_store_rsp  |
|        | that stop consuming RSP, its global REQ  |          | rejection can find it full,    | and its small form (known issues,    |
|        | hold stops the REQs and granted resends  |          | and the global hold is removed | Retry time).                         |
|        | of every core to that slice.             |          | (crw_xbar_retry_store).        |                                      |
+--------+------------------------------------------+----------+--------------------------------+--------------------------------------+
