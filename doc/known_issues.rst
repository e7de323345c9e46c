Known issues
============

Every failing test, missed target, feature not yet built and known weakness of the checks is listed here with its reason. The test runners read the rows that begin with "test" and report those tests as expected failures, so they run in every pass but do not fail the build. No row begins with "test" at present, because every test passes.

==================================  ==============================================================
item                                reason
==================================  ==============================================================
four-engine top layout              make pnr lays out the top with one engine, whose WC setup slack is 90.4 ps on the path from s_apb_penable straight through to s_apb_pslverr. With the ports timed against the clock tree, such a path pays the spread of the tree's arrivals (182 ps at WC), and the deeper tree of the four-engine top may leave less there
gate-level checks                   make gatesim runs the reset test and five top-level cases on the netlist, but the gate build leaves out the bound checkers and the testbench's probes of RTL internals. An abort is checked there only against the job and state that its case names, and cases with events timed on internal counts cannot run there
aborted decode HI_USED              for a job aborted while decoding, the top-level scoreboard checks HI_USED only against the model's upper bound, because the count depends on when the abort met the dispatch. The scheduler unit testbench checks it exactly
input beat into the sample RAMs     an accepted beat reaches the pins of the sample RAM macros in the same cycle, about twelve logic levels after the 625 ps input delay. It meets timing in the routed top with one engine, but uses much of the input budget
paths through from ports            s_apb_pslverr follows psel, penable and pwrite through logic, and m_axis_tready reaches the output's beat register through its shifter. rst_n gates four outputs as the interface requires. An integrator must budget these paths
final DRC check                     OpenROAD's rule check of the final layout fails every block that make pnr has run with it: tsr_apb_regs with 2 violations, tsr_alg_lane with 8 and tsr_frame_store with 237. The faults lie on the edges of the router's windows, which its own check passes, and the best of two repairs tried by hand on tsr_alg_lane left 16 of 31 (pnr/README.rst)
final DRC check of the top          OpenROAD's check of the whole top with one engine needs more than 15 GB and did not finish on the 24 GB build machine, so make pnr fails the top without a count. Checking the die in windows (drt::check_drc -box) could bound its memory but has not been tried
blocks not laid out again           the other thirteen blocks have not been laid out with the port constraints, the 20 ps hold target and the final DRC check. In the last run, under the earlier checks, all but tsr_input and tsr_lrb_sorter kept less than 20 ps of hold at BC, and they are likely to fail the final DRC check as the three blocks that it finished on do
buffer of a dropped frame           the interface lets a frame dropped for an aborted job hold a sample buffer until the job leaves the queue, and the testbench's input-stall check allows that, while the design holds none. A design that held the buffer too long within that rule would pass
two mutants waived                  two rows of the mutant table are equivalent at the ports and carry a waiver with its reason
==================================  ==============================================================
