Known issues
============

Every failing test, missed target, feature not yet built and known weakness of the checks is listed here with its reason. The test runners read the rows that begin with "test" and report those tests as expected failures, so they run in every pass but do not fail the build. No row begins with "test" at present, because every test passes.

==================================  ==============================================================
item                                reason
==================================  ==============================================================
place and route                     make pnr is not written yet, so there is no layout, no routed timing at the slow and fast corners, no equivalence check of a netlist and no gate-level simulation
idle cycles between frames          the top-level testbench checks that the input never stalls inside a frame, but not the number of idle cycles between frames that the interface chapter allows
random resets                       the random host cases draw aborts, register reads and stalls, but no resets; resets are covered by the directed reset cases only
full queue in random traffic        the random host cases wait on LEVEL before each submit, so a refused submit to a full queue is covered only by its directed case
two mutants waived                  two rows of the mutant table are equivalent at the ports and carry a waiver with its reason
==================================  ==============================================================
