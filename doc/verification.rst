######################
Crewel-HN Verification
######################

Crewel-HN is verified at three levels. The top-level testbench drives the
sixteen core ports, both AXI4 I/O ports, the APB4 port and eight AXI4 memory
models, and checks every response against one transaction-level reference
model written from the interface specification. The hardest units have
testbenches of their own, which the mutants of section 4 are run against. The
common building blocks, whose faults would be spread over every unit, are
proved with SymbiYosys.

=======================
1 Top-level testbench
=======================

1.1 Components
==============

The components of the top-level testbench are given in the following table.

=====================  ==========================================================
Component              Function
=====================  ==========================================================
Core model             MOESI private cache of one core port, with credits,
                       backpressure, Retry and Grant, delayed CompAck and
                       WriteData, and the snoop answers of section 4.13 of the
                       Interface Specification
I/O model              AXI4 manager of one I/O port, with INCR, WRAP and FIXED
                       bursts of every size, malformed bursts, valid gaps and
                       ready backpressure
Memory model           AXI4 subordinate of one slice, with fixed or random
                       latency per transaction, backpressure, out-of-order and
                       interleaved R beats, read and write errors and poison
APB model              APB4 requester
Reference model        Golden value, version and poison of every line, and its
                       holders, for the single-writer and last-write checks
I/O reference          I/O write lines and atomics in flight, the atomic ALU,
                       and the values a racing I/O read may return
Register reference     Reset values, access types, error records, counters,
                       thresholds and the interrupt
=====================  ==========================================================

1.2 Memory latency
==================

A memory model answers a read 48 cycles and a write 48 cycles after it
accepts the transaction, unless a test sets other values. When a test gives
a range (``+mem_latency`` to ``+mem_latency_max`` for reads,
``+mem_wr_latency`` to ``+mem_wr_latency_max`` for writes), each transaction
draws its own latency from it, so reads of different IDs complete out of
order. The draws come from a random stream of their own, seeded from the test
seed, so a test with a fixed latency sees exactly the traffic that it saw
before the range was added. A test with a read range fails when no read
completed ahead of an older one.

1.3 I/O writes and atomics
==========================

An I/O write line or an atomic is pending in the reference from its issue
until the ports show that it was applied, either by a delivery or memory
write that holds its result or by its completion (B or CompData). A delivery
is checked against every order of the pending operations of its line, with
the writes of one AXI ID kept in order.

An atomic is recorded under its requester's node ID and transaction ID, and
its CompData is paired with that record. A delivery that shows several
pending operations applied, and an atomic CompData that shows others applied
before it, commit them in the first order found. Operations that commute (two
adds, for example) reach the same line in more than one order, so the
reference keeps every other order of the same operations that reaches the
same line value and poison as a candidate, up to 64 candidates found in
2,000 search steps. The old value in each later CompData of those atomics
removes the candidates that disagree with it, and the CompData is reported as
a wrong old value only when no candidate is left. The intermediate values of
every candidate are offered to the I/O reads open at that time and accepted
as stale copies in later memory writes. The test ``atomic_commuting_race``
makes two or three different adds or xors race on one operand and requires
that CompData settle at least 8 batches on an order other than the first. It
has been run only against the behavioural home of the self-test, where no
batch of several orders formed, so the narrowing is not yet exercised.

Two limits remain, and the known issues list them. The operations committed
together are always the set that the search found first, so a delivery that
two different sets of pending operations explain is taken as the first set.
An order that reaches a different line value than the first order is not
kept, because the line value is what later deliveries are checked against.
Identical atomics whose records were committed singly are traded when a
CompData shows the other order.

An I/O read may return any value that its line holds between the acceptance
of its AR and its last beat. The reference records every change of a line
while a read of it is open, so a line changed more than once in one cycle
keeps each of its values.

============
2 Coverage
============

2.1 Method
==========

Every test model of ``make test`` is built with coverage, so that
``make coverage`` builds and runs nothing of its own. The unit testbenches and
the top-level testbench are built with Verilator's ``--coverage-line`` on the
RTL only (``dv/coverage/rtl_only.vlt``), and the top-level testbench also with
its cover points (``CRW_COVERAGE`` and ``--coverage-user``). Each test writes
its own coverage file, and each runner writes a results file that names every
test, its result and its coverage file.

``make coverage`` runs after ``make test`` and calls ``dv/run_coverage.py``,
which merges the files of the passing tests with ``verilator_coverage`` and
writes the report to ``BUILD/coverage/coverage.txt`` and annotated sources to
``BUILD/coverage/annotate``. A known failure is left out of the figures and
named in the report, and so is every RTL module that no test builds, because
it has no coverage point to count. The report ranks the RTL files by their
missed lines and branches and gives the line numbers never hit in each. The
figures are defined in the following table.

==============  ================================================================
Figure          Definition
==============  ================================================================
RTL lines       Source lines of ``rtl`` that carry a Verilator line point, hit
                when any point on the line was reached in any instance
RTL branches    Line and branch points other than whole blocks (each arm of
                an ``if``, a ``case`` or a conditional operator), summed over
                instances
Cover points    Bins of the covergroups of section 2.3, less the bins that the
                specification rules out
==============  ================================================================

The target is 90% of the RTL lines and 90% of the RTL branches, and every bin
of the cover points. A figure under its target fails the target, and it is
also listed in ``dv/tests/known_issues.txt`` (as ``coverage_rtl_lines``,
``coverage_rtl_branches`` or ``coverage_cover_points``) with its figure. The
target also fails when a listed test did not run or failed outside the known
issues, when a passing test wrote no coverage file, when a line of a results,
coverage or lcov file cannot be parsed, when a covergroup of the testbench has
no bin in the merged file, when an exclusion matches no point or no bin, or
when an excluded bin is hit.

RTL lines and branches are left out only through
``dv/coverage/exclusions.txt``, in which every entry gives a file, a line range
and its reason. Cover bins that the specification rules out are listed in
``dv/run_coverage.py`` with their reasons, because Verilator ignores
``binsof``.

``dv/run_coverage.py`` takes ``--top`` more than once, so that a run of a few
top-level tests (``dv/run_tests.py --only``, which writes a results file of
its own) can be merged over a full run. A test that several folders name takes
its result and coverage file from the last of them.

2.2 Results
===========

The figures of the following table were merged by ``dv/run_coverage.py`` from
one ``make test`` with coverage on the tree before the ``cover_*`` tests, and
the eight ``cover_*`` tests run on their own on this tree
(``dv/run_tests.py --coverage --only``). That run of ``make test`` had
finished its unit tests and 141 of its 142 top-level tests when the merge was
made, so the merge was given a test list without the one still running
(flush_under_traffic). It holds 146 top-level and 131 unit tests that passed,
and leaves out the five listed failures. ``make coverage`` itself has not been
run to its end on this tree.

===================  ==========  =========  ========
Figure               Counted     Hit        Share
===================  ==========  =========  ========
RTL lines            4,742       4,682      98.7%
RTL branches         1,748       1,720      98.4%
Cover bins           484         484        100.0%
===================  ==========  =========  ========

The merge also reported 89 excluded bins, none of them hit, and 22 excluded
RTL points. The files with the most missed lines are crw_mnt_cmd (10 of 69
lines, 11 of 47 branches) and crw_ram_1r1w and crw_ram_sp (10 of 18 lines
each).

2.3 Cover points
================

The cover points are given in the following table. The holders of a line are
those of the reference model when the request is made. A read is counted as
a miss when the memory model accepted a read of its line between the request
and the completion, as a forward when a core sent the data, and as a hit
otherwise.

============  ==================================  ==========================================
Group         Sampled at                          Points and crosses
============  ==================================  ==========================================
cg_request    Completion at a core port           Opcode, requester's state, holders among
                                                  the other cores (none, sharers, owner),
                                                  data source (none, hit, miss, forward),
                                                  poison. Opcode by holders by source, and
                                                  opcode by requester's state.
cg_snoop      Snoop answer of a core              Opcode, state held, state after, forward,
                                                  copy, data to the home. Opcode by state
                                                  held, with and without data.
cg_crossing   Snoop of a line with a WriteBack    Opcode by before or after the DBID, and
              outstanding                         SnpShared by ``copy`` (section 4.13)
cg_flow       Retry and Grant at a core port      Message by pool, message by request, and
                                                  the Grants a retried request waited
cg_atomic     Atomic CompData                     Operation by width, by whether the line
                                                  changed, and by hit or miss, and poison
cg_error      ERR_STATUS read with VALID set      Source by severity, ADDR_VALID, OVERFLOW
cg_mnt        MNT_CMD write, MNT_STATUS read      Command by started, refused and completed
cg_axi        AR and AW at the I/O ports          Direction by burst by size, direction by
                                                  burst by length, lock, alignment
cg_axi_resp   R beats and B at the I/O ports      Direction by OKAY or SLVERR
============  ==================================  ==========================================

The groups hold 573 bins, of which 89 are excluded in ``dv/run_coverage.py``
because the specification rules them out. Each exclusion names its section:
the requester states of section 4.3, the completions of section 4.5, the owner
rule of section 4.6 (no other core holds M, O or E beside a WriteBack), the
answer table of section 4.7 (which snoops send data to the home from each
state), the victim trackers of sections 4.13 and 4.14 (only a
back-invalidation can reach a core between the DBID of its WriteBack and its
WriteData, because maintenance counts such a WriteBack as passed) and the
error table of section 8.1.

Many bins need two requests that meet on one line in a given order, which
random traffic reaches rarely. The directed tests of the following table set
those meetings up, and the last two log errors that no other test leaves
first in their records. A read or upgrade that must find the holders of one moment
and be served after a later change is either held in its core until the
change has completed, or sent while the snoop of the earlier request waits
unanswered in its core, so the home serializes it behind that request.

=====================  ==========================================================
Test                   Stimulus
=====================  ==========================================================
cover_request_matrix   Reads made while another core's ReadUnique is in flight,
                       so the new owner forwards although no core or only
                       sharers held the line. Reads held back while the owner
                       writes back, served from the LLC or memory. CleanUnique
                       with no other holder, with sharers and beside an owner,
                       plain (CU1, CU2) and invalidated behind a ReadUnique or a
                       WriteUniqueFull (CU3, forwarded, LLC or memory).
                       EvictClean and WriteBack beside other holders. Atomics
                       against each kind of holder from the LLC and from
                       memory, misaligned ones, and atomics from a core that
                       holds the line in S, E, O or M.
cover_snoop_states     Every snoop opcode sent to a recorded owner in M, O, E,
                       S (an E owner forwarded without a copy) and I (an E
                       line dropped silently), with the final state checked
                       against section 4.7.
cover_crossings        Every snoop opcode answered from the writeback buffer,
                       the WriteBack being sent after the snoop arrived, and a
                       back-invalidation between a DBID and its held WriteData.
cover_flow_waits       ReadShared, ReadUnique, CleanUnique and Atomic retried
                       in the general pool and WriteBack and EvictClean in the
                       writeback pool. Three extra reads from each of the 16
                       cores make the last Grants wait more than 16 Grants.
cover_atomic_sweep     Every operation at both widths, with operands that
                       change and keep the old value, on an LLC line and on a
                       line held only by memory.
cover_io_shapes        Every AxBURST at every AxSIZE and at every length group
                       of ``cp_beats``, written and then read, with the
                       malformed shapes of section 5.1 answered SLVERR.
cover_filter_tag_ue    Two flips in the tag word of a filter entry whose holder
                       has dropped its clean line, found by the scrubber and
                       logged uncontained with its set and a nonzero syndrome.
cover_tag_ue_clean     A tag double-bit error on a clean way alone in its
                       record, found by the scrubber and logged contained, and
                       the line read again from memory.
=====================  ==========================================================

==========
3 Proofs
==========

3.1 Method
==========

Each harness in ``dv/formal`` instantiates one unit, drives its inputs from a
free stimulus vector, and states its properties twice: as immediate checks
through ``fv_check``, which the proof reads, and as concurrent SVA, which
Verilator runs. The proof reads the unit with its own concurrent assertions
ignored, because the Yosys reader takes no implication. The harness holds reset
in its first cycle only. A value that must stay fixed over a run, such as the
serial number of the item watched in a FIFO, is sampled while reset is
asserted, so the proof covers every choice. The slice harness states its
properties as immediate checks only, and its concurrent form is described in
section 3.5.

``make formal`` runs every task of every ``.sby`` file, except the long tasks
of the slice harness, and then simulates each harness of ``rtl/common`` for
three seeds of 20,000 cycles in Verilator with assertions on. ``make
formal-slice`` runs the long slice tasks. A task passes only when sby reports
PASS, or, for a task that must fail, when sby reports FAIL at the named check
alone. A simulation passes only when it finishes its cycles with no failed
assertion. A task that runs past one hour is stopped. Every other outcome fails
the target.

3.2 Properties
==============

The properties of the common blocks, and the sizes at which they are proved,
are listed in the following table. Every proof is unbounded (abc pdr).

===============  ======================================================  ==================
Harness          Properties                                              Sizes
===============  ======================================================  ==================
fv_fifo          Every item leaves in push order with its data. The      Depth 2, 3, 4
                 count, empty and full flags agree with the number of
                 items held.
fv_rr_arb        The grant is one-hot, requested and indexed by its      N = 3, 4, 16
                 index. A request held until granted waits for at
                 most N - 1 other grants.
fv_credit        A sender and a receiver joined by one-cycle links       Depth 2, 4, 7
                 never overrun the buffer and never hold more credits
                 than its depth. On an idle link every credit is back
                 at the sender within depth + 2 cycles.
fv_secded        With no flipped bit the data passes unchanged and no    Data 12, 33, 64
                 error is flagged. Any one flipped bit of the code word
                 is corrected and flagged correctable. Any two flipped
                 bits are flagged uncorrectable and never correctable.
===============  ======================================================  ==================

The fairness bound of ``fv_rr_arb`` and the return bound of ``fv_credit`` are
tight. Both proofs fail when the bound is lowered by one.

``fv_fifo`` reads ``crw_fifo`` together with ``crw_ram_flop``, which holds its
entries, so the proof covers the storage as well as the pointers.

3.3 Slice harness
=================

``fv_slice`` instantiates one unmodified ``crw_slice`` at ``CrwCfgFormal`` and
plays the crossbar, two cores and the memory around it. The sizes of that
build, and the reason for each, are given in the following table.

==================  =====  ================================================================
Field               Value  Reason
==================  =====  ================================================================
LlcSets             8      Smallest count that the four data banks accept, because the bank
                           is taken from the low set bits and each bank needs one row bit
LlcWays             2      Smallest count with a way field, so both lines fit one set
SfSets              8      The filter set must hold every LLC set bit
SfWays              1      Two lines of one filter set then compete for its one way, so a
                           filter eviction and its back-invalidation are reachable
TrkGen              2      Four requests of two cores to two lines can find the pool full
TrkWb, TrkVic       1, 1   Every pool is present, and one entry reaches Retry and the
                           victim pool full
TrkIo               2      The tracker requires an even I/O pool, which stays unused
AckWait             1      One CompAck-wait entry, so a second read waits for its CompAck
                           in its tracker
MemRd, MemWr        2, 1   Enough for a fill and a dirty write in flight
Xbar depths         2      Link credits (REQ, RSP and DAT) that run out within the depth
                           of the proofs
SnpTimeout          64     Longer than the proof depths, so no snoop times out and no core
                           is disabled
==================  =====  ================================================================

Every RAM wrapper is read with ``SYNTHESIS`` defined, which builds arrays of at
most 4,096 bits in flops inside the wrapper. The ingress line buffer (six lines
of two coded beats) is larger and maps to 19 ``fakeregfile_32x46`` macros,
which the proofs read as the flop model ``fv_fakeregfile_32x46.sv``. The
harness drives ``part_cfg_i`` at reset values (every way, allocation on fill
and on eviction) and ``ras_ctl_i`` at 0, so the scrubber and the maintenance
commands are off.

The address space is two lines, at byte addresses 0x0 and 0x1200. Both hash
to slice 0 and map to LLC set 0 and filter set 0, with different tags.

Each abstract core keeps, for each line, its MOESI state, the state of its one
request (idle, sent, retried, CompAck owed, WriteData owed), the request's
opcode, DBID and a generation bit in ``txn`` (bit 1), and at most one pending
snoop. These are updated from the messages at the slice's ports only. The
cores send ReadShared, ReadUnique, CleanUnique, WriteBack and EvictClean under
the requester rules of the Interface specification (Requester rules): one
request per line, ReadShared and ReadUnique from I, CleanUnique from S,
WriteBack from M or O, EvictClean from E or S, credits respected. A core may
also drop an S or E line silently (never under a CleanUnique) and write an E
line to M. Every snoop is answered by the table of the Interface specification
(Snoop answers), and a core whose WriteBack is outstanding answers from its
writeback buffer and sets ``cancel`` when the answer gave the dirty data away.
Forwarded CompData is delivered to the requester in the cycle of the owner's
SnpResp. DAT messages from the cores are sent one at a time, beat 0 first.

The harness also acts as the retry manager. It counts the rejections that the
slice reports, raises ``grant_pend`` while any are uncovered, keeps every
``reserve`` as a reservation, and lets any retried request of that pool be
resent with ``granted`` set while a reservation is held. The SNP, RSP and DAT
credits of the slice's outputs are returned one per cycle, because the
abstract crossbar sinks every message at once. The abstract memory accepts
every AR and AW, answers reads in order with two beats and writes with one B,
and chooses its delay freely.

The proofs read the design after ``memory_map`` and ``zinit``, so every flop
and RAM bit starts at 0, and every data field and memory beat that the harness
sends is 0. Constant data lets Yosys remove about a third of the state
bits (about 50,000 remain), and no array read can raise an ECC error. The
safety run then reached step 25 in 4 minutes, against 18 minutes from a free
initial state. The reset walk then takes 8 cycles, and the first request can enter in
cycle 10. After ``memory_map`` the read of the header table of ``crw_pipe_hdr``
at indexes past its depth is left undriven, and the proofs read those bits as
free values.

3.4 Slice properties
====================

The four properties and their checks are given in the following table. Each
check is an immediate assertion through ``fv_check``.

=====================  ==================================================================
Check                  Property
=====================  ==================================================================
``u_one_active``       1. No two trackers or CompAck-wait entries of one line are active
                       at once, where a non-victim tracker is active from the moment it
                       leaves the line queue (any state but Free, Link and Wait) and a
                       CompAck-wait entry until its CompAck
``u_victim_order``     1. A victim tracker that has issued its pass never shares its
                       line with a tracker that has made its filter pass or with a
                       CompAck-wait entry
``u_superset``         2. For every core that holds a line in S, E, O or M, the filter
                       entry of that line records the core, or is in its safe form, or a
                       live victim tracker of the line holds the core among its targets,
                       or a snoop of the line to that core is still awaited by the snoop
                       engine
``u_comp_rsp``         3. Every Comp and DBID to a core names its outstanding request
                       (opcode, ``txn`` and generation), which then ends
``u_comp_dat``         3. Every CompData from the home names an outstanding request
``u_comp_fwd``         3. Every forwarded CompData names an outstanding request
``u_rej``              3. A rejection names a request that is outstanding or arrives in
                       that cycle, in the pool of its opcode
``u_snp``              A snoop names one of the two lines and finds no earlier snoop of
                       that line pending at its targets
``u_bound``            4. With the bounded environment, no accepted request stays
                       outstanding for ``Bound`` cycles
=====================  ==================================================================

The first safety run failed ``u_rej`` at step 13. The harness had matched a
rejection only against requests sent in earlier cycles, and the slice rejects
a request in the cycle it arrives on the link. This was a fault of the
harness, which now also matches the request of that cycle. No run has shown a
fault of the RTL.

Property 3 is checked as at most one completion: after its completion a request
is no longer outstanding, so a second completion, a completion of a retried
request and one of a request never sent all fail a check. At least one
completion is the bound of property 4.

In the bounded environment (``Prompt`` set) every snoop, SnpRespData, CompAck
and WriteData is sent within K = 2 cycles of becoming owed, and every memory
read is answered within M = 2 cycles of reaching the head of the memory queue.
These are assumptions (``fv_assume``), so a trace in which the cores could not
keep them is not explored. A message that has waited K cycles takes its
channel before any other.

The runs and their results are given in the following table. Every run is
bounded. ``make formal`` runs the ``ci`` task, and ``make formal-slice`` runs
the others, three at a time (outside CI).

============  ======  =====  ============================  ======================  =========
Task          Depth   Bound  Checks                        Result                  Time
============  ======  =====  ============================  ======================  =========
ci            20             All but ``u_bound``           Passed                  276 s
safety        30             All but ``u_bound``           Passed                  2,103 s
cover         45             The four cover points         Passed, all reached     2,418 s
bound         36      26     All, ``Prompt`` set           Stopped undecided in    2,100 s
                                                           step 28
bound_tight   36      25     All, ``Prompt`` set, must     Not run
                             fail at ``u_bound``
============  ======  =====  ============================  ======================  =========

The completion bound is not established. Because the first request enters in
cycle 10, the bound task can only fail from step 10 + B, so B = 26 needs a
depth of 36, and the run was stopped undecided at step 28. Its passed steps
show nothing about the bound. A bound that fails within a reachable depth
would be set by the depth rather than by the design, so no smaller B was
tried. In the fill trace of the cover task, with the memory answering in two
cycles, a miss takes 11 cycles from REQ to the last CompData beat, and a
request queued behind another of its line also waits for that one's CompAck.

The ``ci`` task ends before the first fill (step 22), so it reaches no cover
point and checks only the first ten cycles of traffic.

The times are wall-clock times of one sby run each on the eight-core machine
while it was also running other builds, with a load average near 35, so they
are several times the process time (725 s for the safety task).

The cover points, and the first step at which the cover task reached each,
are given in the following table. The dirty forward and the back-invalidation
crossing a WriteBack are first reached beyond the safety depth of 30, so that
depth does not include them.

=========================  ==========================================================  ========
Cover point                Event                                                       Step
=========================  ==========================================================  ========
``u_cover_fill``           A CompData ends a request after a memory read returned      22
``u_cover_retry_grant``    A retried request is resent with ``granted`` set on a       27
                           reservation
``u_cover_dirty_fwd``      An owner in M or O forwards CompData to the requester       33
``u_cover_backinv_wb``     A victim tracker's snoop reaches a core whose WriteBack of  34
                           that line is outstanding
=========================  ==========================================================  ========

3.5 What the proofs leave out
=============================

The proofs of ``rtl/common`` cover the FIFO, arbiter, credit and ECC blocks.
The slice proofs are bounded, so they show nothing about a state that the depth
does not reach. A k-induction run of the safety checks with k = 4 (smtbmc with
yices, outside the make targets) ended undecided, because its induction step
starts from unreachable states that fail ``u_comp_rsp`` and ``u_superset``. The
invariants that would tie the harness state to the tracker and filter state
have not been written. The slice abstraction leaves out the following:

- Atomic, ReadOnce, WriteUniqueFull and WriteUniquePtl requests, the I/O
  trackers, maintenance commands, the scrubber and snoop-disabled cores.
- More than two cores and two lines, and other sets and slices.
- Data values, poison, ECC errors and error events, because every data field is
  0 and every array starts at 0. A start from free array contents was run to
  step 26 only.
- Interleaved DAT beats of different messages from the cores, forwarded
  CompData that reaches the requester before or after the owner's SnpResp, and
  crossbar credits returned later than the next cycle.
- The round-robin order of the retry manager, which any assignment of
  reservations to retried requests stands in for.

The line-queue half of property 1 is also the RTL's own assertion
``a_one_active_per_line`` in ``crw_trk``, which the top-level tests run.
The victim order of property 1, property 2, the completion checks of
property 3 and the bound of property 4 have no concurrent form bound into the
slices of the top-level model yet. The tracker keeps whole requests only in
its request table, and the holders are known only to the core models.

===========
4 Mutants
===========

4.1 Method
==========

The mutants are deliberate test bugs. Each row of ``dv/mutants/mutants.tsv``
gives a one-line RTL fault as its file, line, old text and new text, and names
the unit test that catches it, which is the first test of the unit, in list
order, to fail with the fault. ``make mutants`` copies ``rtl`` and ``dv`` into
the build folder once per unit testbench and applies the faults of that
testbench to its copy, never to the tree itself. Each fault is placed behind a
select that the ``+mutant=<id>`` plusarg sets, so one build serves every mutant
of a testbench and each run has exactly one fault active. The select chooses
between the whole old and new right-hand side or condition of the line, or
between the old and new term where the statement continues on the next line,
so each choice parses as the plain faulty line does.

Every named test is first run with no fault selected, where it must pass. A
mutant is killed when its test then fails (a TEST FAILED line, an assertion, a
non-zero exit or the testbench's cycle watchdog). The fault is applied on the
line nearest its recorded line that holds the old text, so edits elsewhere in
the file do not move it, and the line used is printed when it differs. A build
error, an old text that is absent or found on two lines equally near, a
wall-clock time-out (900 s by default) and an unmutated run that fails all
count as not run, never as a kill.

A mutant that survives its test is accepted in one of two ways. An equivalence
proof is a ``.eqy`` file under ``dv/mutants/eqy`` named in the proof column,
which eqy runs between an unmutated copy of ``rtl`` (gold) and a copy with the
plain faulty line (gate). A waiver is a written reason in the waiver column,
and at most two rows may carry one. ``make mutants`` fails on any other
survivor, on any mutant that was not run, on more than two waivers and on a row
that names no test.

The mutant builds compile the generated code at -O0, because each mutant runs
one short test, and the builds and runs go side by side, one per job.
``make mutants`` prints one line per mutant, the counts by unit and in all
(killed, proved, waived, survived and not run), the wall-clock time and the CPU
time summed over its processes. It also lists the RTL files that no unit
testbench of their own builds, whose share is still to come, and any testbench
whose unmutated runs fail.

4.2 Draw and shares
===================

The candidate lines are the logic lines of every RTL file that its own unit
testbench builds, as listed by ``dv/mutants/candidates.py``. Declarations,
comments and the assertion section of each module are left out. Rows 1 to 30
are the first draw, made once over all units together with the command in the
banner of ``candidates.py``. Reset values and loop headers were passed over,
and the first fifteen control lines and the first fifteen data lines of the
draw were taken.

Each unit's share of 30 follows its number of candidate lines, rounded by
largest remainder. The first draw left the shares to chance, so rows 31 to 43
bring the units that drew fewer rows than their share up to it, and no row of
the first draw is removed or redrawn. The table therefore holds 43 rows rather
than 30, of which 22 are control and 21 data. A short unit takes its next lines
in draw order, first the lines of the first draw that were not taken and then
the lines of the same command run without ``-n``, which orders every candidate
line. The units are taken in alphabetical order, and the added rows alternate
between control and data, starting with control, each taking the unit's next
line of that kind. Reset values, loop headers and state encodings are passed
over. An added line has its first binary operator replaced by the opposite one,
a conditional has its branches swapped, and a line with no operator has its
value replaced by a constant or the complement. The banner of the table repeats
the rule.

Three lines that the first draw passed over as reset values clear state outside
reset (``crw_ras_err.sv`` line 163 and ``crw_trk.sv`` lines 796 and 967). They
count as untaken lines of the first draw, and the first two are rows 33 and 37.

The shares are given in the following table.

========  ===============  =====  ==========  ==========
Unit      Candidate lines  Share  First draw  Rows added
========  ===============  =====  ==========  ==========
atom      70               1      4           0
common    90               1      4           0
datmem    332              4      9           0
io        284              3      4           0
mnt       90               1      0           1
pipe      330              4      5           0
ras       232              3      1           2
retry     80               1      0           1
snp       119              1      0           1
tag       140              2      1           1
trk       456              5      1           4
xbar      339              4      1           3
Total     2,562            30     30          13
========  ===============  =====  ==========  ==========

RTL that no unit testbench of its own builds has no candidate lines and no
share yet: crw_sf with its entry decoder, victim and error files, crw_mnt_dec,
crw_dat_mbuf, crw_slice with its ingress and egress, and crw_hn. Their share is
still to come, because a top-level build takes 12 to 25 minutes per mutant, and
``make mutants`` lists these files on every run.

4.3 Results
===========

``make mutants`` was run by ``.ci/run`` on a clean clone of this tree, with
eight jobs beside the rest of CI. Every named test passed with no fault
selected, and all 43 mutants were killed. None is proved equivalent or waived.
The run took 522 s of wall-clock time and 1,376 s of CPU time summed over its
processes. The results are given in the following table, where the location is
under ``rtl`` and gives the line of the draw. Rows 25 and 37 to 40 give the
lines that their faults followed when the tracker was split into its entries
and victim pool. Those five rows were run again on the split tracker
(``python3 dv/mutants/run_mutants.py --only 25 37 38 39 40``), and each is
killed by the test named.

====  ==================================  ========  ======================  ========================
ID    Location                            Kind      Test                    Result
====  ==================================  ========  ======================  ========================
1     common/crw_fifo.sv:40               control   dat_egress              killed
2     slice/crw_pipe.sv:588               control   slot_sched              killed
3     io/crw_io_wr.sv:295                 control   io_mixed                killed
4     slice/crw_mem_rd.sv:449             data      mem_basic               killed
5     slice/crw_pipe_coh.sv:180           control   coh_rows                killed
6     common/crw_rr_arb.sv:37             control   rr_arb                  killed
7     slice/crw_mem_rd.sv:117             control   mem_basic               killed
8     slice/crw_dat_ibuf.sv:205           data      dat_correct             killed
9     io/crw_io.sv:182                    control   io_mixed                killed
10    slice/crw_mem_rd.sv:246             control   mem_basic               killed
11    slice/crw_atom.sv:202               data      atom_mixed              killed
12    common/crw_secded_enc.sv:36         data      secded64                killed
13    slice/crw_mem_rd.sv:594             control   mem_hazard              killed
14    slice/crw_atom.sv:133               control   atom_merge_fields       killed
15    slice/crw_pipe_dwq.sv:161           control   interlock               killed
16    io/crw_io_wr.sv:303                 control   io_errors               killed
17    xbar/crw_xbar_port.sv:343           control   forward_disabled        killed
18    common/crw_ram_sp.sv:79             data      ram_synth/ram_sp_flops  killed
19    slice/crw_atom.sv:95                data      atom_mixed              killed
20    common/crw_ram_sp.sv:72             control   ram_synth/ram_sp_flops  killed
21    io/crw_io.sv:227                    control   io_mixed                killed
22    slice/crw_atom.sv:189               data      atom_mixed              killed
23    slice/crw_mem_rd.sv:482             data      mem_basic               killed
24    slice/crw_tag.sv:335                data      small_clean             killed
25    slice/crw_trk_vic.sv:342            data      victim_fields           killed
26    slice/crw_pipe_coh.sv:58            data      coh_rows                killed
27    slice/crw_pipe_coh_io.sv:43         data      coh_rows                killed
28    ras/crw_ras_err.sv:210              data      saturation              killed
29    slice/crw_mem_wr.sv:370             data      mem_basic               killed
30    slice/crw_dat_row_dec.sv:43         data      dat_roundtrip           killed
31    slice/crw_mnt_scrub.sv:62           control   scrub                   killed
32    ras/crw_ras_err.sv:126              data      events                  killed
33    ras/crw_ras_err.sv:163              control   access_types            killed
34    xbar/crw_xbar_retry.sv:340          data      drop_reserved           killed
35    slice/crw_snp.sv:133                control   answers                 killed
36    slice/crw_tag_entry_dec.sv:58       data      small_clean             killed
37    slice/crw_trk_entry.sv:321          control   same_line_pileup        killed
38    slice/crw_trk.sv:736                data      same_line_pileup        killed
39    slice/crw_trk_vic.sv:185            control   victim_fields           killed
40    slice/crw_trk_vic.sv:282            data      victim_fields           killed
41    xbar/crw_xbar_pick.sv:46            control   smoke                   killed
42    xbar/crw_xbar_port.sv:150           data      smoke                   killed
43    xbar/crw_xbar_port.sv:99            control   smoke                   killed
====  ==================================  ========  ======================  ========================

The rows of the first draw that survived its run (5, 14, 17, 18, 20, 25, 26
and 27) and row 34 are killed by the tests of section 4.4, which were written
for them. RTL that no unit testbench of its own builds (crw_sf and its
entry decoder, victim and error files, crw_mnt_dec, crw_dat_mbuf, crw_slice
with its ingress and egress, and crw_hn) has no share yet.

4.4 Tests for the survivors
===========================

Each survivor of the first run was read against its fault, and none is
equivalent at the ports of its unit, so each has a new test rather than a
proof. The new tests are given in the following table. Every one of them
passes on the unmodified RTL and kills its rows (section 4.3).

==========  ==================  ================================================================
Rows        Test                What the testbench lacked, and what the test adds
==========  ==================  ================================================================
5, 26, 27   pipe coh_rows       The pipe testbench's filter model returns only the requester's
                                own entry for WriteBack and EvictClean, never a stale entry on a
                                miss or a safe-form entry. The test drives the two decision
                                modules directly with entries from the flow tables of the
                                Interface Specification, sections 4.8 to 4.10, and compares the
                                snoop, grant and filter update with them.
14          atom                Merges carried only defined atomic fields. Half of the merges of
            atom_merge_fields   this test carry an undefined operation code and an odd offset,
                                which a merge must ignore.
17          xbar                No core was ever disabled. Cores 2, 9 and 14 are disabled in
            forward_disabled    every slice, their forwarded CompData must be dropped, and the
                                end-of-test audit finds a DAT credit that a dropped beat failed
                                to return.
18, 20      ram_synth           The flop form of the RAM wrappers is compiled only with
            ram_sp_flops        SYNTHESIS defined, so no simulation ran it. The new testbench
                                builds both wrappers at flop sizes with SYNTHESIS defined and
                                checks every read against a model, with write enable also
                                raised without a request.
25          trk victim_fields   No victim reached the tracker. The pipe model allocates victim
                                trackers with random targets, owner state and owner, half of
                                them on the line of a live request, and checks each victim
                                pass, that no request of the line makes its filter pass while
                                the victim is live, and that the victim frees.
34          retry               The other four tests of the unit pass with the fault. It
            drop_reserved       changes what is given back when a queued rejection of a
                                disabled core is discarded in the cycle that a sent retry of
                                the same core is cleared, and both are reserved for. The test
                                holds the offer register, so that the first rejection waits in
                                it and the second in the queue, and both are reserved for.
                                The core is then disabled, and both reservations must reach
                                the allocator within 16 cycles (Interface Specification,
                                section 8.3). Traffic then resumes, and the pools are checked
                                whole.
==========  ==================  ================================================================

Two weaknesses were found by reading the tracker testbench for the added rows,
and their checks were added before those rows were run. The testbench never
checked the poison flag of a pass (row 38), so every pass is now checked
unpoisoned, because nothing in that testbench poisons a line. No victim shared
a line with a request (row 39), which ``victim_fields`` now covers.


=====================
5 Gate-level runs
=====================

5.1 Reset from X
================

``make gate-x PNR_UNIT=tag`` simulates the synthesized netlist of the layout
tag unit (``crw_tag_layout``, results folder of ``make pnr``) in Icarus
Verilog with the ASAP7 RVT cell models of the platform. No flop or RAM word is
initialized, so every state starts unknown. The fakeram7 macros use the model
in ``dv/gate``, which writes plainly where the platform model ORs the new data
into the old word, and which drives unknown read data in every cycle without
``ce_in``. The testbench ``tb_crw_tag_gate`` runs the sequence of the
following table, with inputs changed on the falling clock edge.

======  =======  ===============================================================
Step    Cycles   Inputs
======  =======  ===============================================================
Reset   4        ``rst_n`` low, every valid low, every data input unknown
Idle    16       ``rst_n`` high, as in reset
Init    256      ``init_valid_i`` with sets 0 to 255
Idle    16       as in reset
Lookup  128      32 lookups, one every four cycles, random line addresses
Drain   16       as in reset
======  =======  ===============================================================

The way masks of all partitions are set to every way, and ``lk_mask_i`` is
held at zero. From the end of the reset step onward, every output except
``p4_vic_addr_o`` and ``err_o`` (which are read only with their valids) must
be known on every falling edge. The cache is empty after the init walk, so
``p3_hit_o``, ``p3_ue_o`` and ``err_valid_o`` must stay low, and the last
lookup must report a victim (``p4_vic_valid_o``) that holds no line
(``p4_vic_line_valid_o`` low). The run passes only on its PASS line.

The synthesized netlist of the tag unit run (Crewel-HN Microarchitecture,
section 8.6) passed, with 435 cycles run and no unknown control output after
reset. The routed netlist has not been simulated. As a check of the testbench, two deliberate test
bugs were run on copies in the build folder, and both failed: ``rst_n`` held
high from the start (431 cycles with unknown outputs) and a RAM model that
writes inverted data (the last victim held a line).

5.2 What is not run
===================

The requirements also ask that the synthesized netlist passes one top-level
test. That has not been run. The top-level testbench needs the whole block,
and one unit's netlist cannot take the place of its RTL there, because
Verilator does not simulate the ASAP7 cell models (their UDP tables) and
Icarus Verilog does not read ``crw_pkg``. A netlist of all of ``crw_hn`` at
layout sizes has not been made either.


=========================
6 Continuous integration
=========================

6.1 Steps
=========

CI runs ``make -k lint test elab coverage formal mutants`` through
``.ci/run``, with one make job per core. Every step runs to its end, so that
one failed check does not hide another, and any failure fails CI. Make runs
the independent steps side by side, and the C++ compiles of every Verilator
model draw on the make job server. The top-level model is the longest build,
and its tests can start only when it is done, so it is started at once. The
unit builds, lint, elaboration, the proofs and the mutant builds run beside
it. Each unit starts its tests as soon as its own build is done, and the
top-level tests start with the longest. ``make coverage`` waits for
``make test`` and only merges and reports.

6.2 Cost of the steps
=====================

The CPU time (user plus system) of each step is given in the following table.
Each step was run on its own with ``/usr/bin/time`` and with the compiler cache
off, on a machine shared with other builds. The CPU time depends far less on
that load than the wall time, which is not given, but it can be somewhat
higher than on an idle machine.

===========================================  ================================  ========  ===========
Step                                         Measured by                       CPU (s)   Memory (GB)
===========================================  ================================  ========  ===========
Verilator lint of the simulation build       ``make lint-sim-verilator``       120.0     1.1
Verilator lint of the synthesis build        ``make lint-syn-verilator``       104.2     1.1
Verilator lint of the layout slice           ``make lint-layout-verilator``    12.6      0.1
slang on the three builds                    ``make lint-*-slang``             5.3       0.1
Yosys elaboration of the full build          ``make elab-full``                367.1     5.7
Yosys elaboration of the small build         ``make elab-small``               156.9     2.7
Top-level model, Verilator conversion        ``make test-top``                 156.0     1.7
Top-level tests, 112 runs without coverage   ``make test-top``                 2,942     0.1
===========================================  ================================  ========  ===========

The conversion figure is the one that Verilator reports for the single
model with coverage, which converted in 165 s of wall time on three threads.
The test figure was measured on a single model of this RTL built without
coverage, in which even the shortest top-level tests took 11 to 17 CPU
seconds each. Both rows were measured before the top-level build took the
slice library of section 6.3.

The top-level build before and after the slice library is compared in the
following table. The builds were run by ``dv/run_tests.py`` on the shared
machine with a load average of 35 to 45 on its eight cores, which stretches
the wall times far more than the CPU times. The library build without
coverage ran with four compiler jobs for each of its two models and the one
with coverage with three jobs in all. The single model was converted by
the ``make test`` run of the tree before the change, whose compile had not
finished 27 minutes after it started, when the run was stopped.

==============================================  ==============  =============  ==============
Step                                            Single model    Library        Library with
                                                                               coverage
==============================================  ==============  =============  ==============
Generated C++, as Verilator reports it (MB)     229.5           23.3 + 44.6    25.5 + 52.2
Conversion CPU, slice and top (s)               166.2           16.1 + 58.5    17.3 + 41.5
Conversion memory, largest run (MB)             1,592           418            440
Whole build, wall (s)                           not finished    1,351          2,760
Whole build, CPU (s)                            not measured    999            1,195
==============================================  ==============  =============  ==============

Five top-level tests were run on the library model without coverage, and all
five passed. Their CPU times, as the simulator reports them, are given in the
following table. The rest of the list was not run on the library model, and
on the model with coverage only the runs of section 2.2 were made, so neither
the time of ``make test`` nor the cost of coverage in it has been measured.

==============================  ========  =========
Test                            Cycles    CPU (s)
==============================  ========  =========
read_shared_miss_hit            4,401     4.0
io_apb_idle                     4,509     5.3
random_sram_flips               24,650    37.5
random_shared_reset             30,486    36.3
random_private_reset            32,794    40.6
==============================  ========  =========

6.3 Top-level build
===================

The top-level model is built in two steps by ``dv/run_tests.py``. The slice is
first verilated on its own as a Verilator library (``--lib-create crw_slice``)
from the files of ``dv/tb/slice.f``, the RTL and the RAM models, at its default
configuration (``CrwCfgFull``), which is the one the testbench instantiates.
The wrapper that Verilator writes for the library is also named ``crw_slice``.
It is read ahead of the RTL in the top-level build, so it takes the place of
the RTL slice, and the top-level model links the library. The eight slices
then run one compiled model each, from one copy of the code, and a coverage
point of the slice adds up over the eight. ``dv/tb/slice_lib.vlt`` waives the
duplicate module and the configuration parameter that the wrapper does not
take. The top-level model has its own simulation loop (``dv/tb/tb_main.cpp``),
which writes the coverage file before the final processes run, because the
final process of each wrapper deletes its library model. ``--flat`` builds the
old single model instead, as the self-test needs.

This is the scheme of a Verilator hierarchical build (``hier_block``), done in
two steps because the hierarchical build of Verilator 5.052 fails on this
design in three ways. It verilates a parameterized hierarchy block again
inside the top. It stops with an internal error on a struct type parameter of
the block, which ``crw_slice`` has four of. And the block's own run reads every
input file and rejects the delays of the testbench package.

Nothing outside ``crw_slice`` may name a signal inside it, because the top
sees only the wrapper's ports. A file bound into the slice must be listed in
``dv/tb/slice.f``. The diagnostic plusarg ``no_design_asserts`` calls
``$assertoff(0, dut)`` in the top-level model, which is not expected to reach
the assertions of the slice library (this was not tried). Each
model also holds its own copy of every package variable, so the state of the
RAM fault package (the registry of RAM models, the queue of flip, snapshot and
diff requests and the flip census) is kept once, in
``dv/models/crw_ram_fault_dpi.cpp``, behind the DPI imports of
``crw_ram_fault_pkg``. The RAM models register and count their own flips, so
the testbench binds nothing into them.

The size and cost of the two builds are given in section 6.2.
