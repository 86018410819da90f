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
Memory model           AXI4 subordinate of one slice, with latency,
                       backpressure, interleaved R beats, read and write errors
                       and poison
APB model              APB4 requester
Reference model        Golden value, version and poison of every line, and its
                       holders, for the single-writer and last-write checks
I/O reference          I/O write lines and atomics in flight, the atomic ALU,
                       and the values a racing I/O read may return
Register reference     Reset values, access types, error records, counters,
                       thresholds and the interrupt
=====================  ==========================================================

1.2 I/O writes and atomics
==========================

An I/O write line or an atomic is pending in the reference from its issue
until the ports show that it was applied, either by a delivery or memory
write that holds its result or by its completion (B or CompData). A delivery
is checked against every order of the pending operations of its line, with
the writes of one AXI ID kept in order.

An atomic is recorded under its requester's node ID and transaction ID, and
its CompData is paired with that record. A delivery cannot tell two
identical atomics apart, so it may place them in the other order. Their line
values are the same in both orders, and only their old values differ, so the
two records are traded when the CompData shows the other order. Different
operations that commute (two adds, for example) are not traded. A delivery
that shows both applied commits them in the first order that matches, and a
CompData that shows the other order is then reported as a wrong old value.
This limit is listed in the known issues.

An I/O read may return any value that its line holds between the acceptance
of its AR and its last beat. The reference records every change of a line
while a read of it is open, so a line changed more than once in one cycle
keeps each of its values.

=======================
2 Functional coverage
=======================

2.1 Cover points
================

``make coverage`` builds the testbench with its cover points (``CRW_COVERAGE``
and Verilator's ``--coverage-user``) in ``BUILD/coverage``, runs the tests,
merges the coverage files of the passing tests with ``verilator_coverage``,
and writes the bins of each cover point to ``BUILD/coverage/coverage.txt``.
It fails when a bin is never hit, when a bin that the specification rules
out is hit, or when a test outside the known issues fails. The bins ruled
out are listed in ``dv/run_coverage.py`` with their reasons, because
Verilator ignores ``binsof``. The target is not part of CI, and it has not
yet been run over the test list, so no coverage figure is given. The RTL
line and branch coverage is not measured yet.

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
asserted, so the proof covers every choice.

``make formal`` runs every task of every ``.sby`` file and then simulates each
harness for three seeds of 20,000 cycles in Verilator with assertions on. A
task passes only when sby reports PASS, and a simulation passes only when it
finishes its cycles with no failed assertion. Every other outcome fails the
target.

3.2 Properties
==============

The properties, and the sizes at which they are proved, are listed in the
following table. Every proof is unbounded (abc pdr).

===============  ====================================================  ==================
Harness          Properties                                            Sizes
===============  ====================================================  ==================
fv_fifo          Every item leaves in push order with its data. The    Depth 2, 3, 4
                 count, empty and full flags agree with the number of
                 items held.
fv_rr_arb        The grant is one-hot, requested and indexed by its    N = 3, 4, 16
                 index. A request held until granted waits for at
                 most N - 1 other grants.
fv_credit        A sender and a receiver joined by one-cycle links     Depth 2, 4, 7
                 never overrun the buffer and never hold more credits
                 than its depth. On an idle link every credit is back
                 at the sender within depth + 2 cycles.
fv_secded        With no flipped bit the data passes unchanged and no  Data 12, 33, 64
                 error is flagged. Any one flipped bit of the code word
                 is corrected and flagged correctable. Any two flipped
                 bits are flagged uncorrectable and never correctable.
===============  ====================================================  ==================

The fairness bound of ``fv_rr_arb`` and the return bound of ``fv_credit`` are
tight. Both proofs fail when the bound is lowered by one.

3.3 What the proofs leave out
=============================

The proofs cover the FIFO, arbiter, credit and ECC blocks of ``rtl/common``
only. Line ordering, exclusive ownership and progress of the coherence protocol
are checked by the Rumur models (Protocol models document) and by simulation,
not by a proof of the RTL.

===========
4 Mutants
===========

4.1 Method
==========

The mutants are deliberate test bugs. ``dv/mutants/mutants.tsv`` lists thirty
one-line RTL faults, each as its file, line, old text and new text, and
``make mutants`` applies each one to a copy of ``rtl`` and ``dv`` in the build
folder, never to the tree itself. Each mutant is built with the unit
testbench that covers its file and run against every test of that unit,
except those its known issues list. A mutant is killed when a test fails
(a TEST FAILED line, an assertion, a non-zero exit or the testbench's cycle
watchdog). A build error or a wall-clock time-out is not a kill, and every
test is first run on an unmutated copy, which must pass.

The lines were drawn once with ``dv/mutants/candidates.py`` and ``shuf``
(the command is in the banner of ``candidates.py``) from the logic lines of
every RTL file that a unit testbench builds. Reset values and loop headers
were passed over, and the first fifteen control lines and the first fifteen
data lines of the draw were taken. RTL that only the top-level testbench
builds (crw_sf and its decoder, victim and error files, crw_dat_mbuf,
crw_mnt_dec, crw_slice with its ingress and egress, and crw_hn) is left out,
because a top-level build takes about fifteen minutes per mutant.

4.2 Results
===========

``make mutants`` was run once on this tree, with mutants 16 to 30 run in a
second process that used the unmutated runs of the first. Every unmutated unit
passed, 22 of
the 30 mutants were killed, and 8 survived. No survivor has a new test or an
equivalence proof yet, which the known issues list. The results are given in
the following table, where the location is under ``rtl`` and the test named is
the first of its unit to fail.

====  ====================================  ========  ========================
ID    Location                              Kind      Result
====  ====================================  ========  ========================
1     slice/crw_dat_egr.sv:74               control   killed by dat_egress
2     slice/crw_pipe.sv:589                 control   killed by slot_sched
3     io/crw_io_wr.sv:295                   control   killed by io_mixed
4     slice/crw_mem_rd.sv:176               data      killed by mem_basic
5     slice/crw_pipe_coh.sv:180             control   survived
6     common/crw_rr_arb.sv:37               control   killed by rr_arb
7     slice/crw_mem_rd.sv:117               control   killed by mem_basic
8     slice/crw_dat_ibuf.sv:205             data      killed by dat_correct
9     io/crw_io.sv:182                      control   killed by io_mixed
10    slice/crw_mem_rd.sv:246               control   killed by mem_basic
11    slice/crw_atom.sv:202                 data      killed by atom_mixed
12    common/crw_secded_enc.sv:36           data      killed by secded64
13    slice/crw_mem_rd.sv:594               control   killed by mem_hazard
14    slice/crw_atom.sv:133                 control   survived
15    slice/crw_pipe_dwq.sv:161             control   killed by interlock
16    io/crw_io_wr.sv:303                   control   killed by io_errors
17    xbar/crw_xbar_port.sv:343             control   survived
18    common/crw_ram_sp.sv:79               data      survived
19    slice/crw_atom.sv:95                  data      killed by atom_mixed
20    common/crw_ram_sp.sv:72               control   survived
21    io/crw_io.sv:227                      control   killed by io_mixed
22    slice/crw_atom.sv:189                 data      killed by atom_mixed
23    slice/crw_mem_rd.sv:482               data      killed by mem_basic
24    slice/crw_tag.sv:335                  data      killed by small_clean
25    slice/crw_trk.sv:1029                 data      survived
26    slice/crw_pipe_coh.sv:58              data      survived
27    slice/crw_pipe_coh_io.sv:43           data      survived
28    ras/crw_ras_err.sv:210                data      killed by saturation
29    slice/crw_mem_wr.sv:371               data      killed by mem_basic
30    slice/crw_dat_row_dec.sv:43           data      killed by dat_roundtrip
====  ====================================  ========  ========================

Read against their faults, the survivors point at thin spots of the unit
testbenches, which has not been confirmed by new tests. The pipe testbench
does not check the snoop targets of a pass against the filter entry (5, 26
and 27), the atom testbench sends no undefined operation on the merge path
(14), the xbar testbench drops no forwarded data of a disabled core (17), the
tracker testbench does not check the owner handed to a victim tracker (25),
and the common testbench builds no RAM small enough for the flop branch of
``crw_ram_sp`` (18 and 20).

