#######################
Crewel-HN Documentation
#######################

Crewel-HN is the coherent home node of a 16-core server die, with a 16 MiB
non-inclusive last-level cache in eight slices and a snoop filter kept apart
from the data. Its documents are listed in the following table.

==  ============================================  ==============================================
No  Document                                      Contents
==  ============================================  ==============================================
1   `Interface specification <interface.rst>`_    Ports, core protocol and flows, AXI4 and APB4
                                                  behaviour, registers, errors, ordering
2   `Microarchitecture <architecture.rst>`_       Units, unit interfaces, pipeline, buffers,
                                                  RAM tiling, budgets
3   `Protocol models <models.rst>`_               Rumur models and the decisions they settled
4   `Design review <design_review.rst>`_          Plan review findings and their coverage
5   `Verification <verification.rst>`_            Testbenches, proofs, mutants and coverage
==  ============================================  ==============================================

The register header for software is ``include/crw_regs.h``. It matches the
register map of the interface specification, section 7.
