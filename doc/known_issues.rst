Known issues
============

Every failing test, missed target, feature not yet built and known weakness of the checks is listed here with its reason. The test runners read the rows that begin with "test" and report those tests as expected failures, so they run in every pass but do not fail the build. No row begins with "test" at present, because every test passes.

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
status beat after a full queue      the interface says that after a STATUS read of a full status queue the waiting status beat can transfer from the next cycle. A reading of the output found it offered one cycle later. No test checks that cycle, and the sentence or the design is still to be corrected
detector mutant M36 proof scope     the equivalence proof of M36 compares s_apb_prdata only in access phases and job_data only while job_valid is high. Outside an access phase after an idle cycle the mutant drives the OR of the registers on s_apb_prdata, which APB does not sample
detector input and output stalls    the read detector's testbench checks every output beat, status word and stage LLR, but not that s_axis_tready is low only for the reasons the interface allows or that the output inserts no idle cycle inside a page. Only the throughput case bounds them, as cycles a page
detector channel across a reset     at a block reset the testbench's read channel drops its beat and goes on with the next phase's pages, led by beats without tuser. A channel that holds a page's first beat through the reset, and the pairing of that beat with a job after it, is not tested
detector ring proof scope           the formal proofs of the detector's ring slots hold without a bound, but on a reduced configuration (a 3-bit stripe index, four z slots and four in each LLR ring) and among abstract units. The sequencer's slot logic is the same for any slot count, but the full counts (eight z slots, five in each LLR ring) are not proven. Unit-internal bank freedom is proven for the equalizer only, and left to the ring checker in simulation for the other units. Two of the fifteen detector proof tasks (the z and LLR slot groups) take 63 and 71 s of CPU time, above the 60 s aimed at, and the detector's set took 4 minutes at four proofs at once on the loaded build machine, against the 3 minutes aimed at (formal proofs README, section Run times)
detector layout and gate level      make pnr and make gatesim do not yet take the read detector: its units and top have not been laid out, proved equal after layout or simulated as a netlist. make synth times the whole detector at 480 MHz
detector row detector area          each row detector is about 41,500 cells, of them about 9,000 registers (a 64-entry input history and a 64-entry metric store), and the twelve make about 90% of the detector. A smaller store needs a third backward unit, which saves little
detector narrow tall pages          at W = 32 a stripe takes about 51 cycles instead of W + 4, because the row detectors' 72-cycle latency spans several stripe periods and the five-slot LLR rings then fill. The architecture's figures cover W = 378 only, where the latency is hidden
CI time                             make ci takes longer than the ten minutes aimed at, mostly in the mutants and coverage of both blocks
==================================  ==============================================================
