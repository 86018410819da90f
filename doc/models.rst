======================================
Crewel-HN Protocol and Pipeline Models
======================================

1. Models
=========

Two rumur models check the home node before its decision logic is written.
``model/crw_protocol.m`` is the coherence protocol at the level of messages
between three caches, an I/O bridge and one slice. ``model/crw_pipeline.m``
is one slice's home pipeline, clock by clock, with only the interlocks, data
slots, way locks, aborts and tracker queues that the architecture states.
Both are explicit-state models: every reachable state of the stated size is
visited, and every invariant is checked in every state.

Each model is run in two configurations, called runs. A run is a copy of the
model in the build folder with some constants rewritten, so that one file
holds every rule. ``make model`` calls ``model/run_models.sh``, which builds
each run with rumur and ``cc -O2 -mcx16``, runs it under a time limit and
fails on any violation, unhit cover, time-out or output it cannot parse.
The runs are not part of CI.

2. Protocol model
=================

2.1 Contents
------------

The following table lists what the protocol model contains.

=====================  =========================================================
Item                   Model
=====================  =========================================================
Cores                  3, each a MOESI cache per line with a writeback buffer
I/O bridge             1, ReadOnce and WriteUniqueFull, one request at a time
Lines                  2 (run two_lines) or 1 (run one_line)
Snoop filter           1 entry: line, presence per core, owner state, parity
General trackers       2 (two_lines) or 1 (one_line)
Other trackers         1 writeback, 1 I/O, 1 victim pool, 1 CompAck-wait entry
Core requests          ReadShared, ReadUnique, CleanUnique, WriteBack,
                       EvictClean, Atomic, silent drop of S and E, store
Home operations        filter victim, clean by address, filter parity error
Snoops                 SnpShared, SnpUnique, SnpOnce, SnpInvalidate,
                       SnpMakeInvalid, SnpClean
Retry                  Retry, Grant, reservation, granted resend
Data                   one version tag per copy, LLC and memory as one copy
=====================  =========================================================

Data is tracked as versions relative to a ghost last-written version. Every
copy of a line (caches, writeback buffers, messages, tracker buffers, the
home copy) is tagged either as the last write or as older, and every write
marks all other copies older. The checks only compare a copy with the last
write, so two tags are enough and the number of writes is unbounded.

2.2 Channels
------------

Every message has a slot named by its kind, its destination and its line:
requests, snoops, CompData, Comp/DBID/Retry and CompAck per core and line,
Grants counted per core and pool, and one slot of each kind for the I/O
bridge. Any filled slot may be delivered next, so all channels are
unordered, and the protocol is checked without relying on the in-order
delivery that the crossbar gives to one source, destination and channel.
The model asserts that a slot is empty whenever it is filled, which checks
that the protocol never has two messages of one kind for one core and line.

A read's CompData or Comp carries the index that its CompAck returns. The
filter pass of a read reserves the CompAck-wait entry when it is neither busy
nor reserved, unless the read is an upgrade or its snoop asks an owner to
forward, and the read's completion then names the entry. Otherwise it names
the read's tracker, and a forwarding snoop carries the tracker as ``htid``
for the owner's CompData. A read moves only into the entry it reserved. The
home ends the entry that the CompAck names, or the read that reserved it
while that read has not moved, and checks it against the read that the core
and line give.

Two replies are taken by the home in the step that sends them, because
nothing at the home reads them in flight and the tracker waits for all of
them: a snoop response (except the answer to SnpOnce, see rule 9 of
section 4) and the WriteData that follows DBID. A WriteBack makes its pass
in that step.

2.3 Runs and results
--------------------

The runs differ as shown below. Both allow at most two requests outstanding
at a time, counting core requests, the I/O request and a clean by address.

==========  =====  =======  =============================================
Run         Lines  General  Features
==========  =====  =======  =============================================
one_line    1      1        all
two_lines   2      2        line 0: ReadShared, ReadUnique, WriteBack,
                            store, drop. Line 1: ReadShared and drop by
                            one core that touches no other line. Filter
                            victims, clean by address, parity errors on
                            line 1's entry, CompAck-wait entry
==========  =====  =======  =============================================

The figures below were measured by the protocol part of ``make model``
(``model/run_models.sh protocol``) with three verifier threads and
``MODEL_LIMIT`` = 1500, on this machine (8 cores) at a load average of about
30 from other jobs. Build time is rumur plus the C compiler. The two runs
took 1,101 s of verifier time, over the default budget of 300 s. Before the
CompAck index was added the runs had 315,738 and 781,615 states and took
129 s with four threads at a lower load.

==========  =========  ===========  ========  ==========
Run         States     Rules fired  Run time  Build time
==========  =========  ===========  ========  ==========
one_line    855,658    3,587,516    509.7 s   116.3 s
two_lines   894,749    4,556,822    590.2 s   165.6 s
==========  =========  ===========  ========  ==========

2.4 Checks
----------

The protocol model checks the following properties. A message that its
receiver does not expect in its current state stops the run with an error,
as does a slot that is filled twice.

===================================  ============================================
Property                             Form
===================================  ============================================
Single writer or multiple readers    at most one of E, M, O per line, and E or M
                                     only with no other copy
Every read returns the last write    every valid copy holds the last write, and
                                     CompData to a core, ReadOnce data and an
                                     atomic's old value are checked when sent
No dirty data is lost                the last write exists in a cache, a
                                     writeback buffer that will write it, a
                                     message, a tracker or the home copy, except
                                     while a passed WriteUniqueFull overwrites it
Filter never under-reports           every holder is present in the entry or in
                                     the victim tracker that took it, unless a
                                     snoop for it is in flight or its own
                                     EvictClean has passed
Filter records every dirty owner     the same for E, M, O and dirty buffers
One record per line                  never both an entry and a victim for a line
One active tracker per line          at most one queue head per line
CompAck names its read               every CompAck in flight names the tracker
                                     or CompAck-wait entry of its own read, the
                                     home's match agrees with the read of its
                                     core and line, and no tracker or entry is
                                     given another read while a CompAck that
                                     names it is in flight
Progress                             every state is quiescent, has a message in
                                     flight, or has a home step that is not an
                                     abort
Drain                                rumur liveness: from every state a state
                                     with nothing outstanding can be reached
Deadlock                             rumur deadlock detection (stuck)
Covers                               18 events, such as a snoop answered from a
                                     writeback buffer, a Grant kept until its
                                     Retry, an abort for lack of a victim
                                     tracker, must each be reached
===================================  ============================================

2.5 What it leaves out
----------------------

The model leaves out the following, either because they belong to the
data path or because the full combination did not finish in five minutes.

- The LLC and memory are one home copy, so LLC allocation, replacement and
  the split between LLC and memory writes are not checked. The allocation
  policy of each request is a free choice at its pass.
- An atomic's operand phase (DBID and WriteData) and WriteUniquePtl.
  Atomics and WriteUniqueFull write their new data at the home in one step.
- Maintenance other than clean by address (invalidate, set and way, flush),
  the scrubber, snoop time-out, poison and credits.
- Both runs allow only two requests outstanding. With two lines and all
  features, or with three requests outstanding on one line, the model
  passed two million states in about four minutes without finishing.
- In two_lines, line 1 is read only, by one core, and parity errors hit
  only line 1's entry. Upgrades, EvictClean, atomics and I/O run only in
  one_line, where no filter victim occurs.
- Passes cannot be blocked by a missing victim tracker except while a clean
  by address holds it, because with two lines a victim tracker always
  serves the other line.

3. Pipeline model
=================

3.1 Contents
------------

The following table lists what the pipeline model contains. One rule is one
clock cycle; memory fills, CompAcks, back-invalidation answers and array
bit flips happen between clock edges at any time.

=======================  ======================================================
Item                     Model
=======================  ======================================================
Stages                   P0 to P8, issue on even cycles, row write in P5 (odd)
LLC                      2 sets of 1 way, every valid line treated as dirty
Snoop filter             1 set of 1 way
Lines                    3: lines 0 and 2 share an LLC set, all share the
                         filter set
Trackers                 2 general, 1 victim, 1 CompAck-wait entry, scrubber
Requests                 read (hit, or miss with fill and allocation),
                         WriteBack (hit, or miss with victim read and second
                         access)
Interlocks               LLC set and filter set against passes in P0 to P4
Data array               slot A in P5, slot B on even cycles: corrections
                         first, then deferred writes and second accesses
Way locks                from P4 until the read, its correction and any
                         deferred write are done
Aborts                   locked way or no victim tracker, found in P4; the
                         pass still writes its rows with its error actions
Errors                   tag row single-bit error and filter parity error,
                         one at a time, injected while no pass is in flight;
                         correctable data errors on any read
=======================  ======================================================

3.2 Runs and results
--------------------

Run errors has every feature and no drain check. Run drain checks drain with
rumur's liveness property and leaves out the scrubber, because the liveness
pass over the errors run did not finish in five minutes. Both were measured
by ``make model`` with four verifier threads, before the protocol model
carried the CompAck index.

=======  =========  ===========  ========  ==========
Run      States     Rules fired  Run time  Build time
=======  =========  ===========  ========  ==========
errors   2,639,395  9,368,011    58.0 s    12.3 s
drain    452,668    1,375,460    53.7 s    13.8 s
=======  =========  ===========  ========  ==========

3.3 Checks
----------

The pipeline model checks the following properties.

=====================================  ========================================
Property                               Form
=====================================  ========================================
No pass reads an unwritten row         a P5 write marks every younger pass of
                                       the same set that has already read it,
                                       and a marked pass fails in its own P5
One owner per way                      a data write needs the writer's lock and
                                       no other lock on the way
A correction never overwrites newer    a write marks every outstanding read and
data                                   queued correction of the way, and a
                                       marked correction fails in slot B
Each error logged once                 a second log of one injected error fails
Errors are never lost                  an injected error stays in its row until
                                       a pass logs it
One active tracker per line            and no pass for a line in P0 to P4 while
                                       its CompAck-wait entry holds it
Row writes in odd cycles               asserted in P5
Every tracker completes                rumur liveness in run drain: from every
                                       state, all trackers can free
Covers                                 10 events, such as an abort on a locked
                                       way, an error corrected by an aborted
                                       pass, a deferred write waiting behind a
                                       correction
=====================================  ========================================

3.4 What it leaves out
----------------------

- Three general trackers. An earlier, smaller version of this model with
  three passed six million states in 200 s without finishing, so the model
  has two.
- More ways and the RRIP victim choice. One way per set still gives
  replacement, victim reads and second accesses.
- The reservation of the CompAck-wait entry at the filter pass. A read moves
  into the entry whenever it is free, which allows more moves than the
  design makes.
- Speculative entry into P0 and the CAM kill in P1, reservations made in P0
  (slot B, egress FIFO, line buffer), and the round-robin among deferred
  writes, which the model replaces by lowest index.
- Snoops and data values. The back-invalidation of a filter victim is one
  event with or without dirty data.
- A bound per tracker. Memory, CompAck and snoop delays are unbounded, so
  progress is checked as drain, not as a cycle count.
- Bit flips into a row that a pass has read and not yet written (rule 8 of
  section 5).

4. Protocol rules
=================

The following rules were decided while writing the protocol model. They are
written for the specification, and the model checks them as stated.

1. The protocol relies on no delivery order between messages. A core keeps
   a Grant that arrives with no retried request of its pool and spends it
   on the next Retry of that pool by resending at once with granted set.
2. A retried request is never abandoned. It is resent when granted even if
   a snoop has taken the line meanwhile: a WriteBack then sends cancelled
   WriteData, and an EvictClean ends with Comp or cancelled WriteData.
3. A pass that finds its own line's entry with a parity error, or in the
   safe form, sends SnpInvalidate to every other core (SnpMakeInvalid for
   WriteUniqueFull), and also to the requester of a CleanUnique or an
   atomic. It writes the exact entry: the requester alone for ReadShared
   (granted E), ReadUnique and CleanUnique (served as ReadUnique), and no
   entry for ReadOnce, atomics, writes and a clean by address. SnpShared
   with a copy and SnpClean are not used there, because the copies they
   leave are unknown to the pass, and an entry written as present in every
   core makes a later CleanUnique from an invalidated core an upgrade
   without data.
4. ReadUnique, and CleanUnique served as ReadUnique, forward with SnpUnique
   only when the owner is the only core recorded besides the requester.
   Otherwise every recorded core gets SnpInvalidate, and the home sends
   CompData E after every response. Home data for an invalidating read is
   always sent after the last snoop response.
5. A CleanUnique from a recorded requester is an upgrade. With another
   owner, every other recorded core gets SnpInvalidate and the owner's dirty
   data goes to the LLC or memory; otherwise they get SnpInvalidate or
   SnpMakeInvalid. Comp takes the requester from S to E and from O to M. A
   CleanUnique requester that receives CompData no longer holds the line.
6. ReadShared with an owner other than the requester forwards SnpShared,
   with a copy when the requester's partition allocates on fill. A recorded
   owner that issues ReadShared dropped a clean line, so the home clears the
   owner and sends no snoop.
7. The model's E owner answers SnpShared with a copy without data, one of
   the answers that section 4.7 of the Interface Specification allows. A
   snoop set therefore returns at most one data message.
8. A core whose WriteBack or EvictClean waits for DBID, Comp or Grant
   answers snoops from its writeback buffer as the line's state. WriteData
   of a WriteBack carries cancel exactly when the buffer no longer holds M
   or O; WriteData of an EvictClean carries cancel when the buffer is empty.
9. A ReadOnce forwarded with SnpOnce ends at the bridge with two messages:
   the owner's CompData and a Comp that the home sends when the owner's
   SnpResp arrives. A ReadOnce served by the home ends with its CompData.
   The bridge counts a request against its two per slice until it ends.
10. Maintenance trackers are placed in their line's queue like filter
    victims, directly behind the line's passed tracker or at its head,
    because they share the victim pool. A WriteBack that has sent DBID
    counts as passed.
11. A core drops a line silently only while it has no request outstanding
    for that line.
12. SnpUnique always carries a forward target. A forward by SnpShared gives
    the requester S; a forward by SnpUnique gives M from M or O and E from
    E or S. A core in S that is recorded as owner forwards its clean data.
13. The filter drops a core at its EvictClean's pass, although the core's
    buffer holds the line until Comp or DBID arrives.

5. Pipeline rules
=================

The following rules were decided while writing the pipeline model.

1. The victim tracker issues ahead of general trackers. With lowest index
   first, a pass that aborts for lack of a victim tracker is ready again in
   the same cycle as the victim tracker, takes the issue slot and blocks
   the shared filter set, so neither completes.
2. A correctable error in a victim read is corrected in the data sent to
   memory and is not written back, because the tracker's own fill or second
   access overwrites the way.
3. A pass is not issued while an earlier pass to the same LLC set or to the
   same filter set is in P0 to P4. Both compares are needed.
4. A correction is written in the first slot B after its P8, ahead of
   deferred writes, and a read keeps its way lock until the correction is
   written. The model fails only when both are removed, so each is a guard
   against the other's timing being missed.
5. An aborted pass writes its rows in P5 with its error actions and logs
   each error. Writing a row back re-encoded without them loses the error.
6. A read moves into a CompAck-wait entry only when only the CompAck
   remains, that is after its correction and with its lock released. The
   entry stays in the line CAM.
7. The scrubber issues only in a slot that no tracker takes and obeys the
   LLC set interlock of its tag set and the filter set interlock of its own
   filter set.
8. A bit flip injected into a row after a pass has read it and before the
   pass writes it in P5 is overwritten and never logged. The error-injection
   checker must not expect a log entry for such a flip. This rule comes
   from reasoning; the model injects only while no pass is in flight.

6. Counterexamples and directed tests
=====================================

Every counterexample found while writing the models is a directed test
description in ``dv/tests/cases``. Those marked "model" were found with the
rule as first written and led to a rule of section 4 or 5. The others are
deliberately wrong rules, applied to copies of the models, and each was
rerun against the shipped models: every one fails the check named, except
the one noted as unreachable. The shipped models contain the right rule.
Removing only the read lock, or only the priority of corrections in slot B,
fails no check; each then leaves one cover unhit (section 5, rule 4).
DR numbers are rows of the Crewel-HN Design Review.

======================================  =========  ======================================
Case file (model\_...)                  Run        Wrong rule, and the check that fails
======================================  =========  ======================================
wb_cross_snpshared_nocopy               one_line   cancel after SnpShared without a copy
                                                   (DR-6): no dirty data is lost
wb_cross_snponce                        one_line   cancel after SnpOnce (DR-6): no dirty
                                                   data is lost
wb_cross_snpunique                      one_line   buffer kept after SnpUnique: filter
                                                   never under-reports
compack_before_next_snoop               one_line   no wait for the read's CompAck: filter
                                                   never under-reports
invalidated_core_removed                one_line   invalidated cores stay present (DR-7):
                                                   unexpected Comp
parity_readshared_dirty_owner           one_line   SnpShared without a copy on a parity
                                                   entry (DR-4): dirty owner not recorded
parity_safe_form_then_upgrade           one_line   model: safe form written as all
                                                   present: unexpected Comp
readunique_owner_with_sharers           one_line   model: SnpUnique forward with other
                                                   sharers: single writer
readonce_forward_completion             one_line   model: bridge done on CompData: I/O
                                                   request with its tracker busy
grant_before_retry                      one_line   Grant dropped without a retried
                                                   request: progress
parity_upgrade_as_readunique            one_line   upgrade on a parity entry (DR-4):
                                                   unexpected Comp
upgrade_from_absent_core                one_line   CleanUnique of an absent core as an
                                                   upgrade: unexpected Comp
evictclean_comp_in_flight               one_line   model: holder after its EvictClean
                                                   pass (section 4, rule 13)
snpshared_copy_clean_owner              one_line   model, first safe-form rule: clean data
                                                   returned, second data response to one
                                                   snoop set (unreachable under rule 3)
victim_behind_unpassed_request          two_lines  victim at the tail (DR-1): progress
clean_behind_unpassed_request           two_lines  model: clean at the tail: progress
aborted_pass_parity_rewrite             two_lines  abort re-encodes the entry (DR-5):
                                                   filter never under-reports
pipe_llc_interlock                      errors     compare P0 to P2 only: row read before
                                                   written
pipe_sf_interlock                       errors     no filter set compare: row read before
                                                   written
pipe_correction_vs_writeback            errors     no read lock and deferred writes first
                                                   (DR-3): correction overwrites newer data
pipe_victim_read_correction             errors     model: victim read corrected in place:
                                                   correction overwrites newer data
pipe_abort_error_action                 errors     abort without error actions (DR-5):
                                                   error lost
pipe_victim_starved_by_replay           drain      model: lowest index first: drain fails
pipe_compack_wait_in_cam                drain      CompAck-wait entry not in the CAM
                                                   (DR-11): one active tracker per line
======================================  =========  ======================================

7. Running
==========

``make model`` runs both models and passes ``$(BUILD)/model`` as the
build folder. ``model/run_models.sh [folder] [protocol|pipeline]`` runs one
or both directly. The script installs the Debian package rumur with apt-get
when it is missing and it runs as root. It needs python3 to read the
verifier's XML output. The environment variables below change its defaults,
and a folder argument overrides MODEL_BUILD.

=============  ==============================  =====================================
Variable       Default                         Meaning
=============  ==============================  =====================================
MODEL_BUILD    ``${TMPDIR:-/tmp}/crw-model``   build folder for C files, verifiers,
                                               outputs and traces
MODEL_THREADS  4                               verifier threads
MODEL_LIMIT    300                             verifier seconds for each model, all
                                               its runs together
=============  ==============================  =====================================

Each run prints one line with its states, rules fired, run time and build
time, and each model prints its total verifier time. The script exits
nonzero on any failed run. A violation names the property and leaves its
trace in the run's XML file in the build folder.
