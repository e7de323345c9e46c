Known issues
============

Every failing test, missed target and feature not yet built is listed here with its reason. The test runners read the rows that begin with "test" and report those tests as expected failures, so they run in every pass but do not fail the build.

==============================  ==============================================================
item                            reason
==============================  ==============================================================
place and route                 make pnr is not written yet, so no layout, routed timing or equivalence of a routed netlist exists
==============================  ==============================================================
