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
Error age check        Bound into every slice. Every tag, filter and data error
                       must leave the slice, as an event or in a lost-error
                       count, within 28 cycles of the pass or read that found
                       it, and exactly once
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

Writes of different AXI IDs to one line have no order (Interface
Specification, section 5.2), and the bridge may complete them in either order
and send their B responses in another. A write whose B arrives while a write
of another ID to its line is still pending is therefore not committed at its
B. It stays pending until a delivery or a read places it, or until a later B
of its own ID finds no such write, and the end-of-test summary of the I/O
tests counts these writes. Until then a read that does not yet show the write
is accepted.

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

1.4 Stalled cores
=================

A core may take as long as it likes to consume SNP, RSP or DAT (Interface
Specification, section 4.2), and the slices' messages to the other cores must
not wait for it. The stall tests make one or more cores hold their RSP or DAT
credits. A core model that holds its RSP credits also keeps every RSP message
that arrives in its buffer without acting on it until it releases them, so its
first Retries, Grants and Comps wait there as they would at a stalled core.

Two monitors watch the cores that do not hold credits. The gap monitor
requires that, while an accepted request waits at its slice, some RSP or DAT
message of that slice reaches the core within the gap bound, and that a
queued REQ finds a REQ credit within as many cycles. The bound is the miss
path, two cycles per outstanding memory read and two cycles per tracker of
the slice, and at least 300 cycles. The Grant monitor applies the rule of
section 4.15 to every core that keeps returning RSP credits. A Retry that
finds *k* Retries of its core, itself included, pending for that slice and
pool must be followed by its Grant within 16\ *k* Grants of that pool from
that slice, and a Retry that has seen 16\ *k* such Grants without its own
fails at once. Retries and Grants are counted as they reach the core ports,
because the testbench sees only the ports of the top, and a Grant to another
core in the cycle of the Retry is not counted against it. A Retry that is
pending when its core begins to hold its RSP credits, or that arrives while
it holds them, is not checked.

The stall tests are given in the following table.

===============================  ====================================  ===============================
Test                             Stimulus                              Checks
===============================  ====================================  ===============================
stalled_requester_slice_dat      Core 10 holds its DAT credits with    Core 11's hits of slice 6 whole
                                 reads of slice 6 open                 within 19 cycles
stalled_requester_slice_rsp      Core 9 holds its RSP credits with     Core 6's hit and EvictClean of
                                 XbarRspDepth + 8 EvictCleans of       slice 3 within 19 and 18 cycles
                                 slice 3 open
stalled_requester_retry_rsp      Core 9 holds its RSP credits and      Core 6's four retried reads of
                                 sends TrkGen + XbarRspDepth + 4       slice 3 done within a bound
                                 reads of slice 3, memory at 200       derived from the pool, each
                                 cycles                                Retry within 34 cycles, and the
                                                                       Grant monitor
stalled_cores_random_rsp,        Random private traffic, three cores   Gap and Grant monitors
stalled_cores_random_dat         hold their RSP or DAT credits for
                                 600 cycles
stalled_cores_retry_share        Cores 1, 5, 9 and 13 hold their RSP   Gap and Grant monitors, and the
                                 credits and send 20 ReadShared of     other cores' reads done while
                                 new lines of slice 3 each. Cores 0,   the four hold, within a bound
                                 4, 8 and 12 then send 8 each into     derived from the pool
                                 the full pool, memory at 200 cycles
stalled_requester_pool_dat       Core 10 holds its DAT credits and     Core 11's hit within a hit plus
                                 sends TrkGen + 4 reads of slice 6,    one Retry and Grant round trip
                                 4 cycles apart                        (87 cycles)
stalled_requester_pool_rsp       Core 9 holds its RSP credits with     Core 6's EvictClean answered
                                 EvictCleans of 20 held lines of       within 86 cycles
                                 slice 3 open
stalled_cores_store_rsp          Cores 1 to 12 hold their RSP          Core 14's reads done within 534
                                 credits and send TrkGen / 2 + 8       cycles, each Retry within 34,
                                 reads of slice 3 each at once,        and the gap and Grant monitors
                                 memory at 200 cycles
victim_wait_stalled_read,        Core 5 holds its DAT credits with     Core 9's read of the last set
victim_evict_stalled_read        passed reads in V full filter sets,   within 300 cycles, or within a
                                 core 7 evicts their entries           miss (64 cycles) in the
                                                                       evicting form, and core 5's
                                                                       lines invalidated after it
                                                                       resumes
===============================  ====================================  ===============================

Every test also runs at ``CrwCfgSmall`` with the suffix ``_small``. The
plusarg ``stall_off`` makes the stalled cores of the directed tests keep
consuming, which turns a test into a control run of its other checks. It is
never set in a listed test.

1.5 Stall results
=================

The stall tests were run with ``dv/run_tests.py``, the runner of ``make test``
and ``make test-small``, against the full build and ``CrwCfgSmall``, on the
tree whose RTL is that of this document. The results are given in the
following table.

===============================  ===================================  ===================================
Test                             Full build                           ``CrwCfgSmall``
===============================  ===================================  ===================================
stalled_requester_slice_dat      Passed, 4 of 4 hits within 19        Passed, 4 of 4 hits within 19
                                 cycles, worst 15                     cycles, worst 15
stalled_requester_slice_rsp      Passed, hit 13 cycles and Comp 11    Passed, hit 13 cycles and Comp 11
stalled_requester_retry_rsp      Passed, reads done in 434 cycles     Passed
                                 against 534
stalled_cores_random_rsp,        Passed                               Passed, worst gap 212 cycles and
stalled_cores_random_dat                                              worst Grant 16 of 16 (DAT)
stalled_cores_retry_share        Passed, 498 cycles against 790,      Failed as listed, the stalled
                                 worst gap 154 cycles                 cores' reads hang after they
                                                                      resume
stalled_requester_pool_dat       Passed, 14 cycles, no Retry          Passed, 14 cycles, no Retry
stalled_requester_pool_rsp       Passed, 11 cycles, no Retry          Passed, 11 cycles, no Retry
stalled_cores_store_rsp          Failed as listed on the Retry        Failed as listed on the Retry
                                 check, 39 and 50 cycles against      check, 40 to 55 cycles against
                                 34, reads done in 442 cycles         34, reads done in 444 cycles
                                 against 534, worst gap 203           against 478, worst gap 203
victim_wait_stalled_read         Passed, 62 cycles                    Passed, 62 cycles
victim_evict_stalled_read        Passed, 62 cycles against 64, and    Passed, 62 cycles against 64, and
                                 core 5's lines invalidated after it  core 5's lines invalidated after it
                                 resumes                              resumes
===============================  ===================================  ===================================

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

The figures of the following table come from one ``.ci/run`` on a clean clone
of the integrated tree. In that run random_shared_mem_latency failed through
an assertion of the slice properties and was listed afterwards, so
``make coverage`` did not start. ``dv/run_coverage.py`` was then run on that
run's build, with the test counted as a listed failure, which is how the test
runner records a listed test that fails. It holds the 149 top-level and 135
unit tests that passed and leaves out the listed failures.

===================  ==========  =========  ========
Figure               Counted     Hit        Share
===================  ==========  =========  ========
RTL lines            4,826       4,771      98.9%
RTL branches         1,762       1,733      98.4%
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
section 3.6.

``make formal`` runs every task of every ``.sby`` file, except the long tasks
of the slice harness, and then simulates each harness of ``rtl/common`` for
three seeds of 20,000 cycles in Verilator with assertions on. ``make
formal-slice`` runs the long slice tasks. A task passes only when sby reports
PASS, or, for a task that must fail, when sby reports FAIL at the named check
alone and the counterexample trace that it names is on disk. A simulation passes only when it finishes its cycles with no failed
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
most 4,096 bits in flops inside the wrapper unless ``ForceMacros`` is set. The
ingress line buffer (six lines of two coded beats) is larger and maps to
``fakeregfile_32x46`` macros, and so do the egress FIFO, the correction queue
and the merge buffer files, which are held on macros. The memory slot table
maps to one ``fakeregfile_64x64``. The proofs read the macros as the flop
models ``fv_fakeregfile_32x46.sv`` and ``fv_fakeregfile_64x64.sv``. The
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
resent with ``granted`` set while a reservation is held. The SNP credits of
the slice's outputs are returned one per cycle, because the abstract crossbar
sinks every message at once. It counts the RSP and DAT entries that the slice
has sent to each port and returns their credits, per port, in any cycle that
the stimulus chooses (and at once in the bounded run), so any port may keep
its credits for ever. The abstract memory accepts
every AR and AW, answers reads in order with two beats and writes with one B,
and chooses its delay freely.

The proofs read the design after ``memory_map`` and ``zinit``, so every flop
and RAM bit starts at 0, and every data field and memory beat that the harness
sends is 0. Constant data lets Yosys remove about a third of the state bits,
and no array read can raise an ECC error. The AIGER model of the safety task
has 47,580 flops, 2,790 inputs and about 330,000 AND gates. The reset walk
takes 8 cycles, and the first request can enter in cycle 10.

Undriven bits and constant x bits are read as free inputs (``setundef
-anyseq``), because the AIGER writer takes no x. Among them is the read of the
header table of ``crw_pipe_hdr`` at indexes past its depth, which
``memory_map`` leaves undriven. A free value can only add traces, so a check
that passes holds for the design as built, but a failing trace must be read
with this in mind before it is taken as a fault of the RTL.

Three parameters narrow the harness for single tasks. ``ReqCores`` and
``ReqLines`` limit the requests to the first cores and lines (the other core
still answers snoops), and ``Reach`` selects one cover point to be checked as
never reached.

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
``u_link_room``        The RSP and DAT entries that the slice has sent to a port and
                       not had credited stay within the port's link allotment, and the
                       shared part used by all ports within its size
``u_rsp_flow``         Every response that leaves the slice's RSP queue finds link room
                       for its port
``u_reach``            The cover point chosen by ``Reach`` is never reached, a check that
                       must fail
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
channel before any other. A request is outstanding from the cycle after it is
sent until its Comp, CompData, DBID or Retry arrives, so a retried request
starts again when it is resent with ``granted``, and the wait for the Grant is
not bounded.

3.5 Slice runs
==============

Every slice task runs the ``abc bmc3`` engine on the AIGER model. The safety
task reaches depth 37 in 1,057 s, where ``smtbmc`` with yices had needed
2,103 s for depth 30 at a similar load. sby replays each failing trace through
``smtbmc`` with yices on the SMT2 model of the same design, so every failure
is confirmed by a second solver. The engine takes no cover statement, so each cover point is
checked by a task of its own in which ``u_reach`` must fail, and the step of
the failure is the first step at which the point is reached.

The runs and their results are given in the following table. Every run is
bounded. ``make formal`` runs the ``ci`` task, and ``make formal-slice`` runs
the others, three at a time (outside CI). The times are wall-clock times of
one sby run each, measured by ``dv/formal/run_formal.py`` on the eight-core
machine while it was running other builds, at the load average given. The
``reach_fill``, ``reach_retry`` and ``reach_fwd`` rows were measured before
the ``ReqCores`` parameter was added, which leaves the logic unchanged at its
default.

===============  =====  =====  ======================  ==============================  ============
Task             Depth  Bound  Requests                Result                          Time (load)
===============  =====  =====  ======================  ==============================  ============
ci               35            2 cores, 2 lines        Passed                          506 s (20)
safety           37            2 cores, 2 lines        Passed                          1,057 s (20)
reach_fill       36            2 cores, 2 lines        Failed as required, step 22     683 s (28)
reach_retry      36            2 cores, 2 lines        Failed as required, step 27     600 s (18)
reach_fwd        36            2 cores, 2 lines        Failed as required, step 33     1,204 s (25)
reach_backinv    36            2 cores, 2 lines        Failed as required, step 34     882 s (20)
bound            38     13     core 0, line 0          Passed                          354 s (20)
bound_tight      40     12     core 0, line 0          Failed as required, step 24     630 s (21)
===============  =====  =====  ======================  ==============================  ============

The safety checks (every check but ``u_bound`` and ``u_reach``) pass to depth
37, so they hold in every state of the cover traces below, the last of which
ends at step 34. The ``ci`` task reaches step 34 as well. The cover points, and the step at which each was
first reached, are given in the following table.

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

The completion bound is decided only for a request that finds the slice idle.
With core 0 the only requester, line 0 the only line requested and K = M = 2,
the ``bound`` task passes with B = 13 to depth 38, and ``bound_tight`` fails
with B = 12 in step 24. The check fails when a request is still outstanding B
cycles after it became outstanding, which is the cycle after its REQ. In the
trace of ``bound_tight`` the first request, a ReadShared sent in cycle 10,
misses, and its last CompData beat arrives in cycle 23, 13 cycles after the
REQ. Depth 38 checks every request sent by cycle 22 to its bound. Core 0
cannot send a second request before the CompAck of its first, which came in
cycle 22 at the earliest in the traces read, so in effect the bound of 13
cycles is shown, and is tight, for the first request after reset only.

No bound is established for any other request. The runs behind the following
figures were made outside the make targets, with a copy of the harness that
checked every bound from 10 to 43 cycles at once (``bmc3 -a``). For one core
on one line, a second request (an EvictClean sent in cycle 23) waited four
cycles in Ready for its pass and was still outstanding 15 cycles after it
became outstanding when the run stopped at step 40. For two cores on one line,
a ReadShared queued behind the other core's miss had waited 20 cycles at step
33. With two lines the longest wait had reached 16 cycles at step 29 with one
core and 22 cycles at step 35 with two. In the trace read for two cores on two
lines, a ReadShared that needed the filter way of the other line waited for
that line's request to end and then for the victim tracker and its
back-invalidation. In every one of these runs the longest wait grew by about
one cycle with each step reached, so the runs give lower limits on the bound
and not the bound itself. Deeper runs would take more than the hour that the
runner allows, because each further step of the BMC took 1.2 to 1.5 times as
long as the one before.

3.6 What the proofs leave out
=============================

The proofs of ``rtl/common`` cover the FIFO, arbiter, credit and ECC blocks.
The slice proofs are bounded, so they show nothing about a state that needs
more than 27 cycles of traffic after reset. No unbounded proof of properties
1 to 3 has been made. A k-induction run with k = 4 on the earlier harness
(``smtbmc`` with yices, outside the make targets) ended undecided, because
its induction step starts from unreachable states that fail ``u_comp_rsp``
and ``u_superset``. The invariants that would exclude them, relating each
abstract core's request and line state to the tracker entries, the line CAM
and the filter entry, have not been written. Without them an ``abc pdr`` run
of the safety checks on the AIGER model of the safety task (``yosys-abc``,
outside the make targets) reached frame 18 and stopped undecided at its limit
of 1,200 s.

The slice abstraction leaves out the following:

- Atomic, ReadOnce, WriteUniqueFull and WriteUniquePtl requests, the I/O
  trackers, maintenance commands, the scrubber and snoop-disabled cores.
- More than two cores and two lines, and other sets and slices.
- Data values, poison, ECC errors and error events, because every data field is
  0 and every array starts at 0.
- Interleaved DAT beats of different messages from the cores, forwarded
  CompData that reaches the requester before or after the owner's SnpResp, and
  crossbar credits returned later than the next cycle.
- The round-robin order of the retry manager, which any assignment of
  reservations to retried requests stands in for.

The line-queue half of property 1 is also the RTL's own assertion
``a_one_active_per_line`` in ``crw_trk``. All four properties are checked as
concurrent assertions in every slice of the top-level model (section 3.6).

3.6 Slice properties in the top-level model
===========================================

``dv/tb/crw_slice_props.sv`` holds the module ``crw_slice_props`` and the bind
statement that places it in every ``crw_slice`` at the slice's own
configuration. The file is listed in ``dv/tb/slice.f``, so it is compiled into
the slice library of section 6.3, and every top-level test runs it. Its
records are kept from the messages at the slice's own ports: the link to the
crossbar, the memory master and the status to the register block. The tracker
entry states and lines, the CompAck-wait entries, the victim pool, the snoop
engine's pending answers and the filter row writes are not carried by the
ports, and they are read through hierarchical references into the slice.

The records are given in the following table.

============  ==================================================================
Record        Contents and updates
============  ==================================================================
Requests      One per requester and ``txn``: opcode, line, state (waiting for
              its completion, retried, owing its CompAck or WriteData) and
              whether DBID, WriteData, CompAck and a forward were seen. Updated
              by REQ, Retry, Comp, DBID, CompData, CompAck and WriteData.
Snoops        Per tracker index, the line, opcode and forward target of the
              last snoop sent, from which a SnpResp finds its line.
Holders       Per line, the cores that may hold it. Set by CompData and an
              upgrade Comp to a core, by a forward (the owner's SnpResp with
              ``fwded``) and to the final state of every SnpResp. Cleared by an
              EvictClean and by the DBID of a WriteBack. A forward or SnpResp
              that arrives after the core's EvictClean of the line, with no
              later request of the core to that line, sets nothing, because
              the core sent the answer or received the data ahead of the
              EvictClean and holds I.
Owed indexes  Per ``dbid``, the requester and ``txn`` that owe a CompAck to
              it. Set by a two-beat CompData and an upgrade Comp to a core
              and by a forwarding snoop to a core (its ``htid``). Cleared by
              the CompAck and when the requester is disabled.
Filter rows   Every row as pass stage P5 wrote it.
Memory        The line of every read and write ID in flight, from AR and AW.
============  ==================================================================

The assertions are given in the following table.

==============================  ==============================================================
Assertion                       Property
==============================  ==============================================================
``a_one_active_per_line``       1. When a tracker becomes active (any state but Free, Link and
                                Wait) or a CompAck-wait entry is written, no other active
                                tracker or CompAck-wait entry holds its line.
``a_victim_after_passed``       1. From the first pass of a victim tracker that has a place in
                                its line's order (a back-invalidation, a range line or a flush
                                victim) until it frees, no tracker of its line has passed and
                                no CompAck-wait entry holds the line. For a maintenance tracker
                                a WriteBack or EvictClean that was sent DBID counts as passed.
``a_victim_ahead_of_unpassed``  1. While such a victim tracker is live, no tracker of its line
                                that had not passed when the victim was allocated makes its
                                pass, and none is sent DBID while a maintenance tracker of the
                                line is live.
``a_filter_superset``           2. Every holder of a line is recorded in the line's filter
                                entry, or the entry is in its safe form, or a live victim
                                tracker of the line has the core among its targets, or the
                                snoop engine awaits the core's answer to a snoop of the line.
``a_req_taken``                 3. A request from a core that is not disabled is accepted into
                                a tracker or retried in the cycle it arrives.
``a_retry_names_request``       3. A Retry names the request of its cycle, in the pool of its
                                opcode.
``a_one_completion``            3. Every completion names a request that waits for one and that
                                the message completes (next table), so a second completion, a
                                completion of a retried request and one of a request never
                                made all fail.
``a_txn_free``                  3. No request arrives with the ``txn`` of a request of the same
                                requester that still waits for its completion.
``a_compack_index``             3. A CompAck names an index that owes a CompAck to its
                                requester and ``txn``, and no completion or forwarding snoop
                                names an index for another read while it is owed.
``a_completion_bound``          4. Every accepted request gets its completion within the bound
                                after the last event of its line.
==============================  ==============================================================

The completion of each opcode, as section 4.5 of the Interface Specification
defines it, is given in the following table. A forward is seen at the home as
the owner's SnpResp with ``fwded`` set, for a snoop whose ``fwd_tgt`` and
``fwd_txn`` name the request. When that owner is disabled before its SnpResp,
the requester's CompAck is taken as the forward, because a requester sends it
only after data, and a CompData from the home after it is a second
completion. A Comp with ``err`` = RespErr ends any request.

===============================  ===============================================
Request                          Completion
===============================  ===============================================
ReadShared, ReadUnique           CompData from the home, or a forward
CleanUnique                      Comp in state E, CompData or a forward
WriteBack                        DBID
EvictClean                       DBID or Comp
Atomic                           CompData
ReadOnce                         CompData from the home, or a forward and Comp
WriteUniqueFull, WriteUniquePtl  Comp after DBID and WriteData
===============================  ===============================================

At full size property 2 is checked on the lines whose filter entry or holders
change, one cycle after the change, when the snoop engine and the victim pool
hold the targets of the pass. These are the old and the new line of every way
that a row write changes, every line granted to a core (CompData, upgrade
Comp or forward), every line whose snoop answer leaves a core holding
it and the line of every victim tracker that frees. Nothing else changes the
coverage of a line, so the other lines are not checked again.

Three things leave the holders unchecked. A core that is disabled (SNP_DISABLE
or the slice's own snoop timeout) is dropped from the holders and from the
requests, because the specification treats it as holding nothing and answers
none of its requests (section 8.3). A pass that finds a double-bit filter tag
error drops that entry (section 8.1), so the holders of every line of that set
are dropped. A bit flip that no pass has read yet is not seen, because the rows
are taken from the writes.

The wait of a request for property 4 restarts at every event of its line at
the slice's ports: its acceptance, a SnpResp or last SnpRespData beat for a
snoop of the line, an AR, AW, last R beat or B of the line, and a CompAck or
last WriteData beat of a request of the line. A change of the disabled cores
restarts every wait. The bound is ``Cfg.SnpTimeout`` + 2,000 cycles (6,096 at
``CrwCfgFull``, 2,064 at ``CrwCfgSmall``) and the plusarg ``slice_bound``
overrides it. The snoop timeout is included because a request can wait for a
free victim tracker while the victim of another line waits for a core that
does not answer. At the end of a test each slice prints the longest wait that
ended in a completion. The plusarg ``slice_props_trace=<slice>`` prints the
events of one slice. The checks of property 3 are kept per requester and
txn, so ``compack_id_reuse``, which reuses a txn on purpose to see the home
log protocol error 6, turns off its txn reuse and one-completion checks with
``slice_props_reuse_ok``, because two of its requests share one key. The
owed indexes are kept per index and stay checked in that test. The CompAcks
of a core that has been disabled at any time are not checked against them,
because a read that makes its pass after its core was reset ends at the
pass and frees its index before the CompAck arrives.

As a check that an assertion inside the slice library stops a top-level test,
a deliberate test bug was planted in a copy of the tree outside the repository:
the filter entry that a pass writes never records core 0. Its slice library
was linked with the top-level objects of this tree, and read_shared_miss_hit
and snoop_read_shared_owner both failed at ``a_filter_superset`` in cycle
4,169.

After the fix of the last fault below, a second deliberate test bug was
planted in a copy of ``crw_sf`` in the build folder, to show that the check
still fails on a filter that misses a holder. A pass that writes a way that
its line hits keeps the way's old state, so a reader added to a present entry
is not recorded. Its runs are in the last row of the table below.

The first runs found five faults of the property module, each fixed in the
module. A tracker can be reused before its Comp leaves the egress, so waits are
kept per request rather than per tracker. A CompAck that reached the home after
the requester's EvictClean of the line was taken as a new holder. A DBID or
pass outcome in the cycle of a victim's allocation was taken as behind the
victim, where the tracker orders it ahead. A request that reused a ``txn``
after its WriteData was sent, but before that WriteData arrived, was reported.
A SnpResp in state S that reached the home with or after the core's EvictClean
of the line was taken as a holder, although the core had answered the snoop
and then evicted the line. The pass of the EvictClean then removed the core
from the entry and ``a_filter_superset`` fired, in random_shared_mem_latency
and in random_shared_one_victim at ``CrwCfgSmall``. Since that fix a
WriteBack no longer stops a forward from setting its requester, because the
core keeps the line in its writeback buffer until the DBID clears it.

The runs of the final property module are given in the following table. The
top-level list was run with ``dv/run_tests.py --no-build`` on a model built as
for ``make test`` but without coverage. The list of ``make test-small`` was
run with ``dv/run_tests.py --cfg CrwCfgSmall`` on a copy of the tree in the
build folder, whose ``crw_sf`` also held the planted fault described above
behind a plusarg select that these runs left unset.

===========================  ===================================================================
Tests                        Result
===========================  ===================================================================
``dv/tests/tests.txt``, all  150 passed and no assertion failed. perf_atomic_stream failed its
151 tests                    throughput target, as listed. The longest wait for a completion
                             was 1,746 cycles (mnt_range_traffic), against the bound of 6,096.
``dv/tests/small.txt``, all  Passed, random_shared_one_victim included. The flushes took 3,640
5 tests                      and 3,758 cycles from the MNT_CMD write to ``irq_o``.
Planted filter fault         random_shared_one_victim stopped at ``a_filter_superset`` in
                             cycle 110 and flush_one_victim_partition in cycle 9,663.
===========================  ===================================================================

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

A row whose test is named ``top/<test>`` runs in the top-level testbench, for
RTL that no unit testbench builds or whose line no unit test drives. Its
faults go into one copy of the top-level model, slice library included, which
is built by the copy's own ``dv/run_tests.py`` and takes its tests and
plusargs from ``dv/tests/tests.txt``. That build runs under the command given
by ``--top-wrapper`` or ``CRW_TOP_WRAPPER``, if any, so that a shared machine
can hold it to its limit of top-level builds.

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
time summed over its processes. It also lists any RTL file that the testbench
of its unit does not build, any unit that holds fewer rows than are due to it,
and any testbench whose unmutated runs fail.

4.2 Draw and shares
===================

The candidate lines are the logic lines of every RTL file that the testbench
of its unit builds, as listed by ``dv/mutants/candidates.py``, which also
gives the unit and testbench of each file. RTL that no unit testbench builds
belongs to the top-level testbench. Declarations,
comments and the assertion section of each module are left out. Rows 1 to 30
are the first draw, made once over all units together with the command in the
banner of ``candidates.py``. Reset values and loop headers were passed over,
and the first fifteen control lines and the first fifteen data lines of the
draw were taken.

Each unit's share of 30 follows its number of candidate lines, rounded by
largest remainder. The first draw left the shares to chance, so rows 31 to 43
bring the units that drew fewer rows than their share up to it, and no row of
the first draw is removed or redrawn, so rows 1 to 43 hold 22 control and 21
data lines. A short unit takes its next lines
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

The tracker's request table code has rows 44 and 45, one control and one
data line, which are not counted in the table below. Its lines carry no
operator, so ``candidates.py`` lists none of them, and by the share rule its
fifteen lines would round to no row. The fifteen lines (the row write with its
enable and address, the two read addresses, the victim select of a read and
the five read fields) were listed in the form of ``candidates.py`` and drawn
once with the same ``shuf`` command, and the first control and the first data
line of the draw were taken. The control line has its condition inverted and
the data line has its value replaced by a constant.

The bridge files ``crw_io_queue.sv``, ``crw_io_wdata.sv`` and ``crw_io_rd.sv``
were rewritten after the draw and had no row. By the rule above their share
is under one row (the first two together have 48 of the 2,864 candidate lines
of this tree, or 0.5 of a row), and the io unit already holds more than its
share. Each of them is still given one row, so that every file of the bridge
has a fault. Rows 46 to 48 take, in that order, the first control line of
``crw_io_queue.sv``, the first data line of ``crw_io_wdata.sv`` and the first
control line of ``crw_io_rd.sv`` in the order of the command without ``-n`` on
this tree, with the faults of the rule above. The table holds 48 rows.


Rows 49 to 57 give a share to the units that had none. These are the files
that only the top-level testbench builds (crw_sf with its entry decoder, victim
and error files, crw_dat_mbuf, crw_slice with its ingress and egress, and
crw_hn), crw_mnt_dec, which the pipe testbench builds but never drives, and
the files added after the first draw (crw_dat_egr, crw_dat_corr, crw_err_queue
and the protocol error lanes of crw_snp_prot). Each added file is a unit of
its own, so that its share is not taken by the rows that its testbench
already holds. The shares were recomputed over the candidate lines of every
unit on this tree (``python3 dv/mutants/candidates.py --shares``), and a unit
whose share rounds to zero is still due one row. Each new unit is due one
row. The rows were drawn once, over the lines of the new units alone, with
the following command.

.. code-block:: sh

   python3 dv/mutants/candidates.py --units dat_corr dat_egr dat_mbuf \
       err_queue hn mnt_dec sf slice snp_prot | shuf --random-source=<(yes crewel)

They were taken by the rule of rows 31 to 43, one per unit in alphabetical
order, alternating between control and data and starting with control, so
five are control and four data. The table holds 57 rows, of which 30 are
control and 27 data. Rows 51 and 53 to 56 are run against top-level tests,
each a short directed test that was read to run its line, because the list
order of the top-level tests is not a search that a mutant run can afford.

The shares on this tree are given in the following table. Rows 31 to 43 were
added against the counts at the time of the first draw (2,562 lines), and
every unit still holds at least the rows due to it.

==========  ===============  =====  ========  ==========  ==========
Unit        Candidate lines  Share  Rows due  First draw  Rows added
==========  ===============  =====  ========  ==========  ==========
atom        70               1      1         4           0
common      92               1      1         4           0
dat_corr    22               0      1         0           1
dat_egr     52               0      1         0           1
dat_mbuf    129              1      1         0           1
datmem      383              4      4         9           0
err_queue   55               1      1         0           1
hn          16               0      1         0           1
io          334              3      3         4           0
mnt         85               1      1         0           1
mnt_dec     45               0      1         0           1
pipe        335              3      3         5           0
ras         240              2      2         1           2
retry       83               1      1         0           1
set_pipe    39               0      1         0           1
sf          76               1      1         0           1
slice       58               1      1         0           1
snp         96               1      1         0           1
snp_prot    9                0      1         0           1
tag         83               1      1         1           1
trk         550              5      5         1           4
xbar        339              3      3         1           3
Total       3,191            30     36        30          23
==========  ===============  =====  ========  ==========  ==========

Every RTL file of the block now belongs to a unit whose testbench builds it.

4.3 Results
===========

``make mutants`` in ``.ci/run`` on a clean clone ran all 68 rows in 863 s of
wall-clock time beside the other checks. Every named test passed with no fault
selected, 67 mutants were killed, none was proved equivalent, and row 69 was
waived. Row 69 survived disabled_atomic_operand once an Atomic disabled after
its DBID got its own branch in crw_trk_entry, and no tracker unit test reached
the branch it changes either (a requester disabled while its Atomic waits in
TrkDbid with snooped data). The tracker unit test atomic_mbuf_wait
was then written for it, and the row alone
(``python3 dv/mutants/run_mutants.py --only 69``, 258 s of wall-clock time)
was killed by that test. Row 54 was killed only after the check of section
4.4 was added.

The tracker was then split into its four units. Rows 25 and 37 to 40 follow
their lines into those units, and rows 44 and 45 are the request table's draw
(section 4.2). The seven tracker rows were run on the tree of that split
(``python3 dv/mutants/run_mutants.py --only 25 37 38 39 40 44 45``, 119 s of
wall-clock time), and each is killed by the test named. The ten rows on the
data unit, the memory master and the RAM wrappers (4, 7, 8, 10, 13, 18, 20,
23, 29 and 30) were run again in the same way after the data unit split and
the RAM wrapper merge, with rows 13, 18, 20 and 23 on the lines their text
moved to, and each is killed by the test named. The bridge's line queues,
burst tables and response walker were then rewritten. Rows 3, 16 and 21 keep
their text on the lines it moved to, row 9 follows the read clash to the wait
of a pushed read line, and rows 46 to 48 were added (section 4.2). These seven
rows were run on that tree with
``python3 dv/mutants/run_mutants.py --only 3 9 16 21 46 47 48`` on two jobs,
and all seven were killed by the tests named in the table, row 9 by the
assertion ``a_push_one_wait`` and rows 21 and 46 by the bridge testbench's
stall watchdog, in 445 s of wall-clock time.

Rows 63 to 65 were added with the SECDED of the merge buffer's files and the lost-error count of the slot
table's error queue. They are not drawn, but take the line that decides each
protection (the merge buffer's error valid, the slot table's lost count and
the poison of a merge result), and the merge buffer rows run in its own
testbench (``dv/unit/dat_mbuf``). With them the memory master and data lane
rows 4, 7, 8, 10, 13 and 23 were run again on the same tree, with
``python3 dv/mutants/run_mutants.py --only 4 7 8 10 13 23 64`` (522 s) and
``--only 63 65`` (61 s) on two jobs, and every one was killed by its test.
Rows 1 to 57 outside those six were not run again on that tree.

The tag unit and the filter then took their row pipeline from
``crw_set_pipe.sv``. Row 24 follows its line in ``crw_tag.sv``, and row 55
follows the filter's P4 valid into ``crw_set_pipe.sv``, where the same fault
now holds the tag unit's P4 valid low too. ``crw_set_pipe.sv`` is a unit of
its own (set_pipe, built by the tag testbench) and is due one row. Row 68 is
its draw by the rule of rows 49 to 57, the first control line of the
following command, with its first operator replaced by the opposite one. Its
test was found by a run over every test of the tag testbench in list order
(test column ``tag/*``). With rows 60 to 65 the table holds 64 rows, 36 of them
control and 28 data.

.. code-block:: sh

   python3 dv/mutants/candidates.py --units set_pipe | shuf --random-source=<(yes crewel)

The rows on the files of that change and of the one-port RAM wrapper change
(18, 20, 24, 36, 52 and 68) were run with
``python3 dv/mutants/run_mutants.py --only 18 20 24 36 52 68`` on two jobs in
423 s of wall-clock time, and each is killed by the test named. Row 55 was
run with ``--only 55``, its top-level build under a ``--top-wrapper`` that
waits for a build slot, in 4,580 s of wall-clock time, most of it spent
waiting, and is killed by read_shared_miss_hit. That run was on the tree
before the filter took its P3 valid bits from the row register.

The pipe was then split into its P4 decision, memory read queue and delivery
units, its egress room and the egress's last-beat report were registered, and a
tracker completes in the cycle after its pass result. Row 2 follows its line
into ``crw_pipe_p4``, rows 37 and 50 follow theirs, and rows 66 and 67 take the
two new registers. The nine rows that name a pipe file or a file of that change
were run on that tree with ``python3 dv/mutants/run_mutants.py --only 2 5 15 26
27 37 50 66 67`` on two jobs, and all nine were killed by the tests named, in
918 s of wall-clock time.

The slot table, its lookups and the read error events of the memory read
engine then moved from ``crw_mem_rd.sv`` into ``crw_mem_tab.sv``, and the merge
buffer's hold register became a hold queue. Rows 4 and 64 follow their lines
into ``crw_mem_tab.sv``, row 4 on the port ``ar_gnt_idx_i`` that the lookup
select now reads, and rows 7, 10, 13, 23, 51, 63 and 65 keep their text on the
lines it moved to. The rows of the two files that a unit testbench runs were
run on that tree with ``python3 dv/mutants/run_mutants.py --only 4 7 10 13 23
64 63 65`` on two jobs, and all eight were killed by the tests named, in 486 s
of wall-clock time. Row 51, a top-level row, was not run again.

The DAT input of a crossbar core port was then split into a home buffer and a
forward buffer. Row 17 now removes the FWD credit guard of the credits of
dropped forward beats, row 43 clears the forward destination decode, and row
42 keeps its text on the line it moved to. The three rows were run on that
tree with ``python3 dv/mutants/run_mutants.py --only 17 42 43`` on two jobs,
and all three were killed by the tests named, in 278 s of wall-clock time.

Rows 9 and 21 follow the bridge's issue logic from ``crw_io.sv`` into
``crw_io_issue.sv`` with the same text. The seven rows of the io unit (3, 9,
16, 21 and 46 to 48) were run on this tree with ``python3
dv/mutants/run_mutants.py --only 3 9 16 21 46 47 48`` on one job, and all
seven were killed by the tests named, in 166 s of wall-clock time.

The results are given in the following table, where the location is under
``rtl`` and gives the line of the tree of the last run of each row.

====  ==================================  ========  ============================  ========================
ID    Location                            Kind      Test                          Result
====  ==================================  ========  ============================  ========================
1     common/crw_fifo.sv:40               control   dat_egress                    killed
2     slice/crw_pipe_p4.sv:112            control   slot_sched                    killed
3     io/crw_io_wr.sv:310                 control   io_mixed                      killed
4     slice/crw_mem_tab.sv:152            data      mem_basic                     killed
5     slice/crw_pipe_coh.sv:180           control   coh_rows                      killed
6     common/crw_rr_arb.sv:37             control   rr_arb                        killed
7     slice/crw_mem_rd.sv:125             control   mem_basic                     killed
8     slice/crw_dat_err.sv:139            data      dat_correct                   killed
9     io/crw_io_issue.sv:168              control   io_mixed                      killed
10    slice/crw_mem_rd.sv:272             control   mem_basic                     killed
11    slice/crw_atom.sv:202               data      atom_mixed                    killed
12    common/crw_secded_enc.sv:36         data      secded64                      killed
13    slice/crw_mem_rd.sv:585             control   mem_hazard                    killed
14    slice/crw_atom.sv:133               control   atom_merge_fields             killed
15    slice/crw_pipe_dwq.sv:161           control   interlock                     killed
16    io/crw_io_wr.sv:319                 control   io_errors                     killed
17    xbar/crw_xbar_port.sv:424           control   forward_disabled              killed
18    common/crw_ram_sp.sv:81             data      ram_synth/ram_sp_flops        killed
19    slice/crw_atom.sv:95                data      atom_mixed                    killed
20    common/crw_ram_sp.sv:74             control   ram_synth/ram_sp_flops        killed
21    io/crw_io_issue.sv:298              control   io_mixed                      killed
22    slice/crw_atom.sv:189               data      atom_mixed                    killed
23    slice/crw_mem_rd.sv:479             data      mem_basic                     killed
24    slice/crw_tag.sv:294                data      small_clean                   killed
25    slice/crw_trk_vic.sv:353            data      victim_fields                 killed
26    slice/crw_pipe_coh.sv:58            data      coh_rows                      killed
27    slice/crw_pipe_coh_io.sv:43         data      coh_rows                      killed
28    ras/crw_ras_err.sv:239              data      saturation                    killed
29    slice/crw_mem_wr.sv:391             data      mem_basic                     killed
30    slice/crw_dat_row_dec.sv:43         data      dat_roundtrip                 killed
31    slice/crw_mnt_scrub.sv:62           control   scrub                         killed
32    ras/crw_ras_err.sv:103              data      events                        killed
33    ras/crw_ras_err.sv:185              control   access_types                  killed
34    xbar/crw_xbar_retry_pool.sv:143     data      release                       killed
35    slice/crw_snp.sv:133                control   answers                       killed
36    slice/crw_tag_entry_dec.sv:58       data      small_clean                   killed
37    slice/crw_trk_entry.sv:368          control   same_line_pileup              killed
38    slice/crw_trk_issue.sv:297          data      same_line_pileup              killed
39    slice/crw_trk_vic.sv:196            control   victim_fields_small           killed
40    slice/crw_trk_vic.sv:293            data      victim_fields                 killed
41    xbar/crw_xbar_pick.sv:46            control   smoke                         killed
42    xbar/crw_xbar_port.sv:162           data      smoke                         killed
43    xbar/crw_xbar_port.sv:118           control   smoke                         killed
44    slice/crw_trk_issue.sv:222          control   same_line_pileup              killed
45    slice/crw_trk_issue.sv:227          data      same_line_pileup              killed
46    io/crw_io_queue.sv:105              control   io_mixed                      killed
47    io/crw_io_wdata.sv:110              data      io_mixed                      killed
48    io/crw_io_rd.sv:128                 control   io_mixed                      killed
49    slice/crw_dat_corr.sv:119           control   datmem/dat_correct            killed
50    slice/crw_dat_egr.sv:291            data      datmem/dat_egress             killed
51    slice/crw_dat_mbuf.sv:511           control   top/atomic_ops                killed
52    slice/crw_err_queue.sv:152          data      tag/small_errors              killed
53    top/crw_hn.sv:86                    control   top/snoop_read_shared_owner   killed
54    slice/crw_mnt_dec.sv:109            data      top/mnt_range_traffic         killed
55    slice/crw_set_pipe.sv:118           control   top/read_shared_miss_hit      killed
56    slice/crw_slice_egress.sv:68        data      top/read_shared_miss_hit      killed
57    slice/crw_snp_prot.sv:48            control   snp/prot_bursts               killed
60    slice/crw_trk_entry.sv:355          control   disabled_queued_read          killed
61    slice/crw_trk_cand.sv:97            control   basic_mix                     killed
62    slice/crw_trk_issue.sv:251          control   basic_mix                     killed
63    slice/crw_dat_mbuf.sv:662           control   mbuf_wdata_ce                 killed
64    slice/crw_mem_tab.sv:330            control   mem_slot_table_storm          killed
65    slice/crw_dat_mbuf.sv:481           data      mbuf_wdata_ue                 killed
66    slice/crw_pipe_dlv.sv:210           control   miss_stream                   killed
67    slice/crw_dat_egr.sv:217            data      datmem/dat_egress             killed
68    slice/crw_set_pipe.sv:157           control   tag/small_clean               killed
69    slice/crw_trk_entry.sv:419          control   atomic_mbuf_wait              killed
70    slice/crw_trk_cand.sv:118           control   starved_hold                  killed
====  ==================================  ========  ============================  ========================

Rows 60 to 62 were chosen by hand, not drawn, on the tracker's fixes of
HN-R23 and of the issue pick's starvation: the disable mark of an entry, the
update of the starved entries, and the set interlock compare that moved into
crw_trk_issue. Each was first run with ``--find``, which named the first test
of the unit to fail. Row 61 also fails abort_replay_fit60, where the
CleanUnique of tracker 15 stays ready for 2,000 cycles as it did before the
fix. A fourth fault on the same fix, which removes the hold of a starved
candidate (``crw_trk_cand.sv`` line 118), passed every test of the unit at
first. The ten tracker rows were then run on
that tree with
``python3 dv/mutants/run_mutants.py --only 25 37 38 39 40 44 45 60 61 62``,
and row 39 survived. With the starved entries of the issue pick, its fault
(the trackers of a victim's line are no longer held back) first shows in
victim_fields at cycle 43,190 at the test's seed, against cycle 5,608 with
the starved entries turned off, and it shows within the test's 20,000
traffic cycles at 5 of 20 other seeds. victim_fields therefore runs 60,000
traffic cycles, and rows 25, 39 and 40, the rows of that test, were run again
with ``--only 25 39 40``. After the register cuts between slice units were
merged, row 39 survived victim_fields and every other tracker unit test in
``make mutants``. The tracker testbench at CrwCfgSmall, with one victim tracker
(victim_fields_small, seed 114), stops it at cycle 1,024 on a request that
makes its filter pass while a victim of its line is live, so that test was
added and named in the row (``--only 39 --find``).

The hold fault became row 70 once the tracker test starved_hold was written
for it (section 4.4). Without the hold a starved entry is the candidate only
every other cycle while its set is busy, so the test runs two rounds, one for
each phase. Row 70 was run with ``python3 dv/mutants/run_mutants.py --only
70`` in 231 s of wall-clock time and killed by starved_hold, whose second
round stops at cycle 92 on the speculative pass of the other read. Run with
``--only 70 --find`` on the same tree (667 s), the fault first fails
basic_mix, but only on that test's minimum count of speculative passes (40
against 50, where the unmodified tree makes 214), so the row names
starved_hold, whose check is on the pass order itself. The table then holds
68 rows, 39 of them control and 29 data.

The rows of the first draw that survived its run (5, 14, 17, 18, 20, 25, 26
and 27), row 34 and row 54 are killed by the tests of section 4.4, which were
written or strengthened for them. Row 54 survived ``mnt_range_traffic`` until
its snoop check was added.

4.4 Tests for the survivors
===========================

Each survivor was read against its fault, and none is equivalent at the
ports of its unit, so each has a new test or a stronger check rather than a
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
34          retry               The fault adds the grantable rejections to the
            release             reservations held where it should subtract them, so the
                                manager gives back up to four reservations whenever it holds
                                more than it can grant. In the test, which stalls and
                                disables cores under random traffic, the give-back then
                                exceeds the reservations held and a_spare_no_underflow
                                fails. It is the first test of the unit to fail.
49          top                 The test checked that each holder was sent its snoop, but not
            mnt_range_traffic   that no other core was. With the fault, a CLEAN_RANGE pass on a
                                line with a recorded owner snoops every core, where the
                                Interface Specification, section 9, sends SnpClean to the owner
                                alone. The test now fails when any of the four cores that take
                                part holds no copy of a line of the range and is sent a snoop
                                for it after the command starts.
69          trk                 No test disabled a requester while its Atomic waited in TrkDbid
            atomic_mbuf_wait    with snooped data, because a held response output takes the
                                DBID out of the tracker. The test leaves no merge buffer entry
                                free, so the Atomic holds its DBID, and disables its requester
                                there. The collected line must be placed unpoisoned by one
                                placement pass, with no read pass and no DBID.
70          trk starved_hold    No test timed a linked or speculative pass to a starved
                                candidate's set into the cycle in which the set frees. A read
                                is stored behind a busy set and dropped as the candidate, and
                                the set frees in a cycle that the pipe takes a pass, as a read
                                of another line of the set arrives. The starved read must make
                                the first pass to the set, in that cycle, in two rounds that
                                send it in either phase of the pipe's pass cycles.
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

``make gate-x PNR_UNIT=<unit>`` simulates the synthesized netlist of one
layout unit (``1_2_yosys.v`` in the results folder of ``make synth`` or
``make pnr`` for that unit, named by ``PNR_BUILD``) in Icarus Verilog with the
ASAP7 RVT cell models of the platform, and passes only on the testbench's
PASS line. Every layout unit of Crewel-HN Microarchitecture, section 8.5, has
its own testbench ``dv/gate/tb_crw_<unit>_gate.sv``. No flop or RAM word is
initialized, so every state starts unknown. The fakeram7 and fakeregfile
macros use the models in ``dv/gate``, which write plainly where the platform
models OR the new data into the old word, and which drive unknown read data
in every cycle without a read.

The netlist's ports are flat vectors with the names of the wrapper's ports.
Element 0 of an unpacked port array is the most significant slice of its
vector. Icarus Verilog does not read ``crw_pkg``, so each testbench builds
its flits and records from the field order of the package. Every testbench
runs the steps of the following table, with inputs changed 0.2 ns after the
rising clock edge, as flop outputs would change.

=========  =======  ============================================================
Step       Cycles   Inputs
=========  =======  ============================================================
Reset      4        ``rst_n`` low, every input unknown, valids included,
                    except the entry busy bits that the trk_queue and
                    trk_issue testbenches model, which start at zero
Idle       16       ``rst_n`` high, every valid and event low, every data
                    input that is read only with a valid unknown
Sequence   varies   the unit's own legal sequence of the next table
Drain      16       as in the idle step
=========  =======  ============================================================

From the first falling edge after ``rst_n`` rises, every control output
(valids, readies, credits, counts and the state flags that a unit presents)
must be known on every falling edge. A data output is checked only in a
cycle where its valid is high, and the per-entry fields of the tracker units
only while their entry is busy. A run passes when it has checked at least one
cycle, found no unknown output and failed none of the sequence's own checks.
The sequences of the units are given in the following table.

=========  ================================================  =========================================
Unit       Sequence                                          Further checks
=========  ================================================  =========================================
tag        init walk of 256 sets, 32 lookups with random     no hit, error or uncorrectable result on
           line addresses, one every four cycles             the empty cache, last victim way empty
sf         init walk of 256 sets, 32 lookups with random     no hit, full set, error or
           line addresses, one every four cycles             uncorrectable result on the empty filter
dat_arr    16 row writes over all four banks, then each      each read returns its row's data, set and
           row read back                                     way, with no poison, error or correction
dat_buf    four two-beat lines into the ingress buffer,      each line read back whole; 8 egress beats
           each read back, then four CompData lines          and 4 last beats, all 6 egress lines free
           through the egress                                at the end, no error event
dat_mbuf   four partial writes, one per merge-buffer         WriteData claimed for an entry and not
           entry, with their WriteData, one beat without     without one, the ingress line passed
           an entry, an ingress line read, then the          through, free flag low when full and high
           entries released                                  after the releases
mem        four line reads (AR and two R beats on the        every read accepted, sent and filled,
           request's ID, fill, slot release), then two       every write sent, all 16 write entries
           line writes (reservation, AW and W, B)            free at the end, no error event
trk_queue  six ReadShared requests to distinct lines, one    every request accepted into the entry of
           entry reserving a CompAck-wait entry, moving      ``alloc_o``, the reservation made and
           into it and freeing it with a CompAck that        its index held for the entry, the move
           carries its index, the others completed           taken, the CompAck frees the entry
trk_state  four ReadShared requests, each allocated,         each entry busy and ready after its link
           linked, issued and completed by a pass result     stage, none busy at the end
trk_vic    three clean-by-range commands taken by the        every command taken, its tracker holds
           victim pool, each tracker's fields read, then     the command's kind, maintenance live
           its completion                                    until the last completion
trk_issue  four ReadShared requests, each offered            every request issued speculatively, the
           speculatively in its arrival cycle and seen in    occupancy count equal to the busy entries
           its link stage
snp        four snoop credits, then four SnpShared to one    queue ready, every snoop sent and
           core each, answered invalid without data, then    completed for its tracker, no protocol
           one SnpShared that is never answered              event; the unanswered one times out
                                                             within 5,000 cycles with an error event,
                                                             its core reported for disabling and its
                                                             tracker completed unpoisoned
mnt        reset walk to its end, scrub passes at an         walk done within 1,024 cycles, at least
           interval of 16 cycles, REQ, CompAck and a         one scrub pass, every message passed to
           two-beat WriteData from the link, a Comp and a    its output, an error event for the
           CompData beat to the link, a protocol event       protocol event
pipe       init done, then four ReadShared decision passes   a pass result and a memory read for
           of distinct lines, with the tag and filter        every pass
           answering each lookup with a miss
io_rd      four one-line reads of distinct IDs, each         every line pushed with its address and
           pushed, taken, filled and returned, two reads     held in its entry, every R beat with its
           of one ID filled younger first, one read ended    data, ID and last flag, the reads of one
           by an error completion, one malformed burst       ID in AR order, two SLVERR beats marked
                                                             in ``user`` for the error, one SLVERR
                                                             beat of zeros for the malformed burst
io_wr      four full-line writes, each pushed, taken,        every line pushed with its address, its
           given a DBID, sent and completed, one write       slot full and not held, both WriteData
           ended by an error Comp without a DBID, one        beats with their fields and data, a B
           write without strobes                             with its ID for every burst, SLVERR for
                                                             the error, no request for the write
                                                             without strobes
io_issue   four reads into four slices, each taken, sent     every take of its entry and the REQ of
           and filled, a read that waits on the slot of its  the slot of its slice, both fills of each
           line, a full-line write given a DBID, WriteData   read, the waiting read and the held write
           and Comp, a held partial write ended by an error  taken only after the slot is freed or the
           Comp without a DBID, a read ended by an error     hold released, DBID, Comp, drop and fail
           Comp, a read of a freed slot                      with their slots, WriteData passed to the
                                                             port, an RSP or DAT credit for every
                                                             message and for the reset depth
=========  ================================================  =========================================

The following table gives the runs on the synthesized netlist of each unit,
from ``make synth PNR_UNIT=<unit> NUM_CORES=2`` and then ``make gate-x
PNR_UNIT=<unit>``. The units whose RTL, wrapper or package types changed
since the previous runs were synthesized and run again on this tree, and so
were trk_vic, trk_issue and snp, whose files did not change, for their
top-level runs. None of the files of dat_arr changed, so its row is a run on
the netlist of the synthesis step of its ``make pnr`` run, which began on the
RTL before these changes.

=========  ========  ======  ===================================================
Unit       Netlist   Cycles  Result
=========  ========  ======  ===================================================
tag        this      435     passed
sf         this      435     passed
dat_arr    pnr       131     passed
dat_buf    this      75      passed
dat_mbuf   this      72      passed
mem        this      77      passed
trk_queue  this      85      passed
trk_state  this      103     passed, after the testbench read the ID reuse flag
                             only with an allocation (below)
trk_vic    this      92      passed
trk_issue  this      79      passed, after the testbench's pass was given the
                             package's width (below)
snp        this      4,630   passed
mnt        this      400     passed, after the testbench read the egress beat
                             ready only with a beat (below)
pipe       this      187     passed, after the testbench's pass request was
                             given the package's width (below)
io_rd      this      118     passed
io_wr      this      112     passed
io_issue   this      105     passed
=========  ========  ======  ===================================================

The io units were synthesized with ``NUM_CORES=1``, and their testbenches are
new with this tree.

Besides their new ports, four testbenches needed changes. The ID reuse flag of
trk_state now compares the IDs of the request being allocated with those of
every open read, and the request is unknown between allocations, so the flag
was unknown in 32 of the 100 checked cycles while a read was open. The tracker
reads it only with a request, and the testbench now checks it only in the
cycles of an allocation. The egress of the mnt wrapper now drops a beat for a
snoop-disabled core, so its beat ready reads the target of the beat. It was
unknown in 375 of the 397 checked cycles with no beat offered, and the data
egress reads it only with a beat, so it is now checked only then. The pipe
testbench built its pass request one bit short of the package's 123 bits,
which shifted every field by one bit, and two of its four passes sent no
memory read. With the width corrected all four do. The trk_issue testbench
read its issued pass one bit short in the same way, and passes with the
width corrected as it did before. Of the new ports, those of trk_queue
change its sequence. The read's filter pass reserves a CompAck-wait entry
before the move, the testbench checks the index that the tracker entry then
holds, and the CompAck carries that index, because the queue matches a
CompAck by its index as well as its IDs.

The netlists of an earlier tree have the sizes and setup slack of the
following table. trk_queue, trk_state and trk_vic have changed since, and
their figures on this tree, with the current SDC, are given in the README.
The figures come from the ``1_3_sta`` log of ``make synth PNR_UNIT=<unit>`` at WC and
2,500 ps, with the earlier SDC, which set no port driver, load or minimum
delay. The slack was the same as written and after floorplan-stage sizing
in every unit, with no failing endpoint.

=========  ======  =====================  ===========  ============================================
Unit       Cells   Macros                 WC slack     Worst path
=========  ======  =====================  ===========  ============================================
trk_queue  18,373  none                   +717.4 ps    ``busy_i`` through crw_trk_alloc to
                                                       ``alloc_o``, 16 levels
trk_state  37,568  none                   +1,172.4 ps  ``disabled_i`` through an entry to its
                                                       ``dbid_req_o``, 8 levels
trk_vic    23,107  none                   +1,010.0 ps  ``node_line_i`` to ``vic_wait_o``, 10 levels
trk_issue  26,611  none                   +514.0 ps    ``busy_set_i`` through the set interlock
                                                       and the issue pick to a starved-entry
                                                       flag, 31 levels
pipe       32,359  none                   +594.7 ps    ``mem_fill_trk_i`` through the deferred-write
                                                       queue, the header table and the delivery
                                                       select to ``egr_line_o``, 24 levels
sf         34,422  4 fakeram7_256x256,    +811.0 ps    the array output through the tag compare
                   16 fakeregfile_32x46                and the yield of safe-form hits to
                                                       ``p3_unknown_o``, 36 levels
tag        28,247  4 fakeram7_256x256,    +921.3 ps    a P3 error bit through the error queue to
                   17 fakeregfile_32x46                its RAM's write enable, 17 levels
snp        37,818  none                   +710.9 ps    ``rsp_i`` through the answer match to
                                                       ``prot_rsp_o``, 16 levels
mem        38,484  27 fakeregfile_32x46,  +942.7 ps    the write beat index through the beat
                   1 fakeregfile_64x64                 decoder to ``axi_req_o``, 21 levels
dat_mbuf   31,058  27 fakeregfile_32x46   +1,069.0 ps  a write-data RAM read through its SECDED
                                                       decoder to ``err_valid_o``, 18 levels
dat_buf    27,354  13 fakeregfile_32x46,  +839.9 ps    ``ibuf_wr_beat_i`` to the ingress RAM's
                   15 fakeregfile_64x64                write mask, 3 levels
mnt        4,559   none                   +1,123.8 ps  ``link_i`` through the ingress to
                                                       ``ack_valid_o``, 10 levels
=========  ======  =====================  ===========  ============================================

The routed netlist of trk_queue (``6_final.v`` of its ``make pnr`` run,
``GATE_NETLIST=6_final.v``) passed in 83 cycles as well, on the tree before
the CompAck matching by index, and that of mnt, from its run on this tree,
passed in 400 cycles. No other routed netlist has been simulated. As a check of each testbench,
one or more deliberate test bugs were run on copies of the netlist or the
testbench in the build folder, and each of the following was expected to
fail. Most tie the asynchronous reset pin of one named flop to its inactive
level in a copy of the netlist. They were run on the netlists of earlier
trees and not again on this tree, except those of the io units, which were
run on this tree.

=========  ==================================================  ===========================================
Unit       Deliberate test bug                                 Result
=========  ==================================================  ===========================================
tag        ``rst_n`` held high from the start                  failed, 431 cycles with unknown outputs
tag        a RAM model that writes inverted data               failed, the last victim held a line
sf         no reset on ``p3_hit_o``                            failed, 291 cycles with unknown outputs
dat_arr    no reset on bit 0 of the correction queue's count   failed, 128 cycles with unknown outputs
dat_buf    no reset on bit 0 of the egress head queue's count  failed, 72 cycles with unknown outputs and
                                                               1 egress beat of 8
dat_mbuf   no reset on the valid bit of entry 2                failed, 18 cycles with unknown outputs
mem        no reset on bit 0 of the AR queue's count           failed, no AR sent
mem        no reset on the live bit of write CAM entry 5       passed, not caught
trk_queue  no reset on the live bit of CompAck-wait entry 3    failed, 80 cycles with unknown outputs
trk_state  no reset on the lock flag of entry 0                failed, ``lock_o`` unknown in every
                                                               checked cycle beside ``wdata_ok_o``
trk_vic    no reset on ``vic_free_o``                          failed, 1 cycle with unknown outputs
trk_issue  no reset on ``rsp_valid_o``                         failed, 1 cycle with unknown outputs
snp        no reset on bit 0 of the send queue's count         failed, 5,182 cycles with unknown outputs,
                                                               no snoop sent
snp        no reset on the active bit of tracker 7             passed, not caught
snp        no reset on bit 0 of the timeout tick counter       passed, not caught, with the four answered
                                                               snoops alone (68 cycles)
snp        the same, with the timeout added                    failed, 5,010 cycles with unknown outputs,
                                                               no timeout
mnt        no reset on bit 0 of the egress RSP credit count    failed, 35 cycles with unknown outputs,
                                                               no Comp on the link
pipe       no reset on the pipe's odd-cycle phase flag         failed, 296 cycles with unknown outputs
io_rd      no reset on the live bit of burst entry 0           failed, 772 cycles with unknown outputs,
                                                               no line pushed
io_wr      no set on the free bit of write slot 0              failed, 679 cycles with unknown outputs,
                                                               no B
io_issue   no reset on the valid bit of issue slot 0           failed, 393 cycles with unknown outputs,
                                                               no REQ
=========  ==================================================  ===========================================

The bugs that passed show the limit of a short run. The unknown tick made
the age of a waiting snoop unknown only in bits that could not reach the
timeout in 68 cycles, and the snoop testbench was then given its timeout
step, which catches it. The active bit of an unused snoop tracker is read
only together with its sent bit, which is reset, and the live bit of a write
CAM entry only together with the entry's youngest bit, which is reset as
well. Both are set by the entry's first use before they are read, so the
runs catch a missing reset only where its value reaches a control output
within the sequence (listed in the known issues).

The tag testbench differs from the others in two points: it holds every valid
low during reset, and it changes inputs on the falling edge. It was run again
on the netlist of Crewel-HN Microarchitecture, section 8.6, with the same 435
cycles and result.

5.2 Unit netlists in the top-level testbench
============================================

``make gate-test GATE_UNIT=<unit>`` builds the top-level testbench at
``CrwCfgLayout`` with the synthesized netlist of one layout unit in place of
its RTL module in all eight slices, and runs one test of
``dv/tests/tests.txt`` that exercises the unit (``GATE_TEST``, set per unit in
the Makefile). The rest of the block stays in RTL, and the testbench runs with
its reference model and scoreboard. ``CrwCfgLayout`` differs from
``CrwCfgFull`` only in its LLC and filter sets (256 each), so every test of
the list can run at it.

``dv/gate/unit_netlist.py`` gives the netlist's top the name and parameters of
the RTL module that the unit's wrapper instantiates, so the slice instantiates
it unchanged, and writes the slice library's file list without that module's
RTL. The netlist stops the run at elaboration under any other configuration.
A module with unpacked array ports (the tracker units, the pipe and the tag
unit) keeps the netlist's top under its wrapper's name, inside a module with
the RTL module's header and ports that packs each array into the netlist's
flat vector, element 0 most significant. The combinational cells use the
ASAP7 RVT models of the platform, the flops the models of
``dv/gate/asap7_seq_sim.v``, and the macros ``dv/gate/asap7_macros_sim.v``.
With the platform's sequential UDPs, read_shared_miss_hit failed on the
dat_arr netlist at ``a_unlock1_locked`` of the tracker. A lockstep run of that
netlist against its RTL under random reads and writes (a testbench outside the
repository) showed the netlist's read pipeline one stage short in Verilator,
with 32,364 mismatching output cycles in 24,162. With the models of
``dv/gate/asap7_seq_sim.v`` the same run had no mismatch in 7,069 reads, and
the test passed. As a check of the run, a deliberate test bug in a copy of
the dat_arr netlist outside the repository, data bit 5 of the read result tied
to 0, failed read_shared_miss_hit with a data mismatch at a core. The unit's
own assertions are not in its netlist. The bound slice properties (``dv/tb/crw_slice_props.sv``) read
internal signals of the tracker units and the filter, so they are left out
when one of those is a netlist, and kept for the other units. The mnt wrapper
holds four RTL modules (the maintenance unit with the link ingress, egress
and protocol error lanes), so its netlist cannot take the place of one module,
and the script stops for it.

The whole block was synthesized once at ``CrwCfgSmall`` (``make synth
SYNTH_TOP=small``, 3,399,282 cells), but neither simulator could read that
netlist in the machine's 24 GB (Icarus stopped at 6.7 GB in compilation and
Verilator at 13.6 GB in verilation), so the gate-level checks are made unit by
unit and there is no whole-block gate-level target.

The runs of ``make gate-test GATE_UNIT=<unit> JOBS=3`` on the netlists of
this tree are given in the following table. Cycles are those of the test's
summary line, and the build time is the wall-clock time of the top-level build
beside the other work of the machine.

=========  ============================  ======  =======  ==========================================
Unit       Test                          Cycles  Build    Result
=========  ============================  ======  =======  ==========================================
dat_arr    read_shared_miss_hit          561     260 s    passed, on the netlist of its pnr run
trk_queue  retry_grant_general           1,261   440 s    passed
trk_state  retry_grant_general           1,261   257 s    passed
trk_vic    dirty_victim_to_memory        1,979   340 s    passed
trk_issue  retry_grant_general           1,261   380 s    passed
pipe       read_unique_writeback         411     388 s    passed
sf         snoop_dirty_forward_latency   2,280   388 s    passed
tag        read_shared_miss_hit          561     605 s    passed
snp        snoop_dirty_forward_latency   2,280   292 s    passed
mem        dirty_victim_to_memory        1,979   568 s    passed
dat_mbuf   atomic_ops                    2,321   572 s    passed
dat_buf    read_unique_writeback         411     507 s    passed
=========  ============================  ======  =======  ==========================================

5.3 Flops without reset
=======================

``make unreset-flops PNR_UNIT=<unit>`` lists every flop cell of a unit's
netlist that has no reset pin, counted by RTL module and register, with a
Yosys select over the ASAP7 flop and latch cells other than ``DFFASRHQNx1``.
It was run on the netlist of each unit of the following table. Each register
of the listings was looked up in the RTL. Every one holds data that is
written together with a reset valid bit, state or pointer, or in a pipeline
stage whose valid bit is reset, and is read only under it, so no control
flop without reset was found. Crewel-HN Microarchitecture, section 8.8, gives
the registers by unit.

=========  ===========  =====================================================
Unit       Flop cells   Registers without reset
=========  ===========  =====================================================
trk_queue  514          CompAck-wait entry line, requester and txn, the
                        line queue's link request
trk_state  2,852        entry request fields (line, op, requester, txn, the
                        merge and home-write flags decoded from the op)
pipe       1,781        memory read queue and victim queue entries, fill
                        line and its poison, header table, snoop push fields
sf         4,719        error queue head, RAM read registers, P1 to P4 stage
                        fields, P4 and P5 decision fields
tag        3,991        error queue head, RAM read registers, P1 to P4 stage
                        fields, P4 victim address and P4 and P5 fields
mem        4,532        write CAM lines, R and B beat registers, read buffer
                        forwarding, fill line, AR, error and order queue
                        entries, slot table lookups, RAM read registers
dat_mbuf   3,557        crw_atom stage and output fields, held lines, RAM
                        read registers
dat_buf    3,270        egress slot data and read pipeline, ingress read
                        pipeline, error queue entries, RAM read registers
mnt        144          egress RSP queue entries
trk_vic    0            none
trk_issue  744          request table entries, response fields
snp        2,368        line of each snoop tracker, send queue entries
io_rd      2,781        burst table entries, beat addresses of the response
                        contexts, entry and walker lines, R stage fields,
                        walk order and R FIFO entries, RAM read register
io_wr      3,605        burst table entries, assembly address and slots,
                        merge stage fields, slot lines, bursts, byte
                        enables, poison and full flags, B register,
                        WriteData stage fields, FIFO entries, RAM read
                        register
io_issue   856          slot lines, contexts, bursts and write flags, REQ
                        register fields
=========  ===========  =====================================================

5.4 What is not run
===================

No netlist of the whole block has run a test or been started from X, for the
memory reason of section 5.2. The routed netlist of a unit has been simulated
only for trk_queue, from X, on an earlier tree. The deliberate test bugs of
section 5.1 were not run on the netlists of this tree, except those of the
io units. The whole-bridge wrapper io has no reset-from-X testbench. The io
units have no run in the top-level testbench, because ``make gate-test``
puts a netlist in place of a module of the slice, and the bridges are
outside the slices.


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
it, and the mutants of the top-level rows need a second top-level model of
their own. Each unit starts its tests as soon as its own build is done, and the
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

``--cfg <name>`` builds another configuration of ``crw_pkg``. The testbench
takes it through the define ``CRW_TB_CFG``, and the library through
``-GCfg`` with the packed value of the configuration, which
``dv/run_tests.py`` reads from ``crw_pkg``. ``make test-small`` builds
``CrwCfgSmall`` this way, with one victim tracker per slice, and runs the
tests of ``dv/tests/small.txt``. It is not part of ``make test``.

This is the scheme of a Verilator hierarchical build (``hier_block``), done in
two steps because the hierarchical build of Verilator 5.052 fails on this
design in three ways. It verilates a parameterized hierarchy block again
inside the top. It stops with an internal error on a struct type parameter of
the block, which ``crw_slice`` has four of. And the block's own run reads every
input file and rejects the delays of the testbench package.

Nothing outside ``crw_slice`` may name a signal inside it, because the top
sees only the wrapper's ports. A file bound into the slice must be listed in
``dv/tb/slice.f``. The diagnostic plusarg ``no_design_asserts`` calls
``$assertoff(0, dut)`` in the top-level model, and it reaches the assertions of
the slice library too: with the planted filter fault of section 3.6,
read_shared_miss_hit failed at ``a_filter_superset`` without it and passed
with it. Each
model also holds its own copy of every package variable, so the state of the
RAM fault package (the registry of RAM models, the queue of flip, snapshot and
diff requests and the flip census) is kept once, in
``dv/models/crw_ram_fault_dpi.cpp``, behind the DPI imports of
``crw_ram_fault_pkg``. The RAM models register and count their own flips, so
the testbench binds nothing into them.

The size and cost of the two builds are given in section 6.2.
