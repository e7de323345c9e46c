Known issues
============

Every failing test, missed target, feature not yet built and known weakness of the checks is listed here with its reason. The test runners read the rows that begin with "test" and report those tests as expected failures, so they run in every pass but do not fail the build. No row begins with "test" at present, because every test passes.

==================================  ==============================================================
item                                reason
==================================  ==============================================================
place and route                     make pnr is not written yet, so there is no layout, no routed timing at the slow and fast corners, no equivalence check of a netlist and no gate-level simulation
full queue in random traffic        the random host cases wait on LEVEL before each submit, so a refused submit to a full queue is covered only by its directed case
two mutants waived                  two rows of the mutant table are equivalent at the ports and carry a waiver with its reason
==================================  ==============================================================
