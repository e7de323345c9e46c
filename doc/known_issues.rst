Known issues
============

Every failing test, missed target, feature not yet built and known weakness of the checks is listed here with its reason. The test runners read the rows that begin with "test" and report those tests as expected failures, so they run in every pass but do not fail the build. No row begins with "test" at present, because every test passes.

==================================  ==============================================================
item                                reason
==================================  ==============================================================
layout of the large blocks          make pnr lays out the fourteen leaf units, but not the frame store with its 80 RAM macros, the engine or the top, so their routed timing and equivalence are not checked
gate-level simulation               the synthesized netlist has not run a top-level test, and its reset from unknown values has not been simulated
full queue in random traffic        the random host cases wait on LEVEL before each submit, so a refused submit to a full queue is covered only by its directed case
two mutants waived                  two rows of the mutant table are equivalent at the ports and carry a waiver with its reason
==================================  ==============================================================
