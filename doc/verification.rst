######################
Crewel-HN Verification
######################

The block is verified at its top-level ports by a directed and random
SystemVerilog testbench (``dv/tb``, ``dv/env``). Core, I/O, memory and APB
models drive every port, and a transaction-level reference model, written
from the Interface Specification, predicts the value, version and poison of
every line and the holders of each line. The tests are listed in
``dv/tests/tests.txt`` and run by ``make test``. The hardest units also have
their own testbenches in ``dv/unit``.

=============
1 Testbench
=============

1.1 Components
--------------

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
--------------------------

An I/O write line or an atomic is pending in the reference from its issue
until the ports show that it was applied, either by a delivery or memory
write that holds its result or by its completion (B or CompData). A delivery
is checked against every order of the pending operations of its line, with
the writes of one AXI ID kept in order.

An atomic is recorded under its requester's node ID and transaction ID, and
its CompData is paired with that record. A delivery cannot tell two
identical atomics apart, so it may place them in the other order. Their line
values are the same in both orders, and only their old values differ, so the
reference swaps the two old values when the CompData shows the other order.

An I/O read may return any value that its line holds between the acceptance
of its AR and its last beat. The reference records every change of a line
while a read of it is open, so a line changed more than once in one cycle
keeps each of its values.

=======================
2 Functional coverage
=======================

2.1 Cover points
----------------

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
