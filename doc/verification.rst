######################
Crewel-HN Verification
######################

Crewel-HN is verified at three levels. The top-level testbench drives the
sixteen core ports, both AXI4 I/O ports, the APB4 port and eight AXI4 memory
models, and checks every response against one transaction-level reference
model written from the interface specification. The hardest units have
testbenches of their own. The common building blocks, whose faults would be
spread over every unit, are proved with SymbiYosys.

============
1 Proofs
============

1.1 Method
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

1.2 Properties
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

1.3 What the proofs leave out
=============================

The proofs cover the FIFO, arbiter, credit and ECC blocks of ``rtl/common``
only. Line ordering, exclusive ownership and progress of the coherence protocol
are checked by the Rumur models (Protocol models document) and by simulation,
not by a proof of the RTL.
