Known issues
============

Every failing test, missed target, feature not yet built and known weakness of the checks is listed here with its reason. The test runners read the rows that begin with "test" and report those tests as expected failures, so they run in every pass but do not fail the build. No row begins with "test" at present, because every test passes.

==================================  ==============================================================
item                                reason
==================================  ==============================================================
four-engine top layout              make pnr lays out the top with one engine, where the WC setup slack is 42 ps on paths from the APB inputs. The constraints time the ports against an ideal clock, so hold repair adds the clock tree's depth to every input path, and the deeper tree of the four-engine top may leave less margin there
gate-level checks                   make gatesim runs the reset test and five top-level cases on the netlist, but the gate build leaves out the bound checkers and the testbench's probes of RTL internals. An abort is checked there only against the job and state that its case names, and cases with events timed on internal counts cannot run there
aborted decode HI_USED              for a job aborted while decoding, the top-level scoreboard checks HI_USED only against the model's upper bound, because the count depends on when the abort met the dispatch. The scheduler unit testbench checks it exactly
input beat into the sample RAMs     an accepted beat reaches the pins of the sample RAM macros in the same cycle, about twelve logic levels after the 625 ps input delay. It meets timing in the routed top with one engine, but uses much of the input budget
paths through from ports            s_apb_pslverr follows psel, penable and pwrite through logic, and m_axis_tready reaches the output's beat register through its shifter. rst_n gates four outputs as the interface requires. An integrator must budget these paths
port drive and load                 the constraint files set no driving cell or load on the ports, so the port timing assumes ideal drivers and no load
second DRC check                    make pnr passes a block on the router's own DRC report. OpenROAD's detailed-route DRC check, run once by hand on the final layouts, reported 166 violations on the frame store and 31 on tsr_alg_lane, single nets spread over the die, which were not investigated
hold margin of the frame store      the routed frame store keeps 14.9 ps of hold slack at the fast corner, positive but below the 20 ps margin that covers the change from global to detailed routing
buffer of a dropped frame           the interface lets a frame dropped for an aborted job hold a sample buffer until the job leaves the queue, and the testbench's input-stall check allows that, while the design holds none. A design that held the buffer too long within that rule would pass
two mutants waived                  two rows of the mutant table are equivalent at the ports and carry a waiver with its reason
==================================  ==============================================================
