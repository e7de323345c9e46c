Known issues
============

Every failing test, missed target, feature not yet built and known weakness of the checks is listed here with its reason. The test runners read the rows that begin with "test" and report those tests as expected failures, so they run in every pass but do not fail the build.

==================================  ==============================================================
item                                reason
==================================  ==============================================================
four-engine top layout              make pnr lays out the top at the reduced size of one engine only. The four-engine top has never been laid out, and the one-engine top has no complete layout on the current constraints (see the release layout row)
gate-level checks                   make gatesim runs the reset test and five top-level cases on the netlist, but the gate build leaves out the bound checkers and the testbench's probes of RTL internals. An abort is checked there only against the job and state that its case names, and cases with events timed on internal counts cannot run there
aborted decode HI_USED              for a job aborted while decoding, the top-level scoreboard checks HI_USED only against the model's upper bound, because the count depends on when the abort met the dispatch. The scheduler unit testbench checks it exactly
paths through from ports            s_apb_pslverr follows psel, penable and pwrite through logic, and rst_n gates four outputs as the interface requires. An integrator must budget these paths
held one-beat frame                 the top-level job tracker cannot see when the input takes a held tuser beat that also carries tlast, so no top-level case sends one. The input checker, the formal proof of the input and the store unit testbench cover it
final DRC check                     every block that the release run of make pnr finished fails the final DRC check, with tsr_input at 4, tsr_apb_regs at 2, tsr_status_fifo at 4, tsr_scheduler at 38, tsr_output at 26, tsr_lrb_sorter at 9, tsr_front_end at 28 and tsr_job_queue at 11 violations (metal, end-of-line and corner spacing). The router's own DRC report is clean on each of them, and their other checks pass. In an earlier run on the same RTL of those blocks, tsr_alg_lane had 8 and tsr_frame_store 237. The faults lie on the edges of the router's windows, which its own check passes; the best of two repairs tried by hand on tsr_alg_lane left 16 of 31 (layout README, section Final DRC check)
final DRC check of the top          OpenROAD's check of the whole top with one engine needed more than 15 GB and did not finish on the 24 GB build machine, so make pnr failed the top without a count
release layout incomplete           the release run of make pnr did not finish tsr_alg_lane, tsr_frame_store, tsr_pattern_syn, tsr_soft_out, tsr_xsyn_acc, tsr_cand_select, tsr_word_buf and tsr_engine before it was stopped, and the top with one engine was not laid out, because it must run alone after them and its final DRC check needs 8 to 20 GB. These blocks have no layout figures on the released RTL
hold margin of the frame store      the routed frame store keeps 14.9 ps of hold slack at the fast corner, positive but below the 20 ps margin that covers the change from global to detailed routing
two mutants waived                  two rows of the mutant table are equivalent at the ports and carry a waiver with its reason
two detector mutants waived         two of the read detector's mutant rows (M50 and M52) are equivalent at the ports and carry a waiver with its reason, which leaves the detector share no waiver
detector mutant M36 proof scope     the equivalence proof of M36 compares s_apb_prdata only in access phases and job_data only while job_valid is high. Outside an access phase after an idle cycle the mutant drives the OR of the registers on s_apb_prdata, which APB does not sample
detector stall checks               the stall monitor accepts every idle output cycle ahead of a beat that opens a stripe without checking when that stripe's LLRs were written, and it gives a page's last beat two cycles after the page's close at the input, a bound that the interface does not state. The interface says that s_axis_tready is low for three to five cycles at every stripe boundary, but after the last stripe of a page that stays open (tlast late or lost) the input keeps it high, so the monitor checks those low cycles only at the other boundaries
detector ring proof bounded         the formal proof of the detector's ring slots runs 21 cycles from reset on a reduced configuration (four z slots and four in each LLR ring, pages of up to 32 rows). A stage started without a free LLR slot was not caught within that bound, and unit-internal bank freedom (the equalizer's two rows in one bank) is checked only in simulation
detector stage DRC check            the final DRC check of tsr_det_stage has no count, so make pnr fails the block. The windowed check was killed by the kernel for lack of memory at 7.8 GB, in the third of its nine windows, while other jobs filled the 24 GB build machine, and a run of the earlier form had been stopped at 5.3 GB. The two windows that it finished have no fault, the one-stage top (stage 1 with its four row detectors) passes the check, and tsr_det_stage passes every other check
detector top at one stage           make pnr lays out the read detector's top with one stage (200,580 cells, 38 macros) instead of three (570,701 cells, 58 macros), because the full top is past the time and memory that the flow has on the build machine. Stages 2 and 3 are laid out only as tsr_det_stage, and the full top's floorplan, clock tree, port slack and final DRC check have not been measured
detector one-stage top proof        the equivalence proof of the routed one-stage top has given no answer, so make pnr fails the top. Its first run ran out of its 30 minutes and the second was stopped after 21 of its 60. The third, with two threads, ended after 42 minutes with neither a proof nor a difference, with s_apb_prdata open and 1,562 registers without a partner, and suggests naming the reset (rst_n low) in the proof. Each block in the layout README's detector table is proved on its own routed netlist, but the logic between the units and the configurations that only the top uses (stage 1, the z and LLR rings and the sequencer with one stage) have no proof after layout
detector paths through from ports   in the detector, rst_n reaches s_axis_tready, irq, m_axis_tvalid and s_apb_pready through logic, and psel, penable and pwrite reach s_apb_pslverr. Such a path pays the spread of the clock tree's arrivals (221 ps in the one-stage top), and rst_n to s_axis_tready is the one-stage top's worst setup path, with 48.9 ps at WC. The full top's tree is larger, and an integrator must budget these paths
detector gate-level checks          make gatesim runs the detector's reset test and one page (det_h63) on the synthesized netlist of the full detector, checked at the ports only. The stage LLR monitors, the stall monitor, the RAM probes and the bound checkers look inside the RTL and are left out, and no case with a block reset, a stream error or a full status FIFO runs on the netlist. No routed netlist of the detector is simulated
detector row detector area          each row detector is about 41,500 cells, of them about 9,000 registers (a 64-entry input history and a 64-entry metric store), and the twelve make about 90% of the detector. A smaller store needs a third backward unit, which saves little
detector narrow tall pages          at W = 32 a stripe takes about 51 cycles instead of W + 4, because the row detectors' 72-cycle latency spans several stripe periods and the five-slot LLR rings then fill. The architecture's figures cover W = 378 only, where the latency is hidden
CI time                             make ci takes longer than the ten minutes aimed at, mostly in the mutants and coverage of both blocks
==================================  ==============================================================
