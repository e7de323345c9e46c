Known issues
============

Every failing test, missed target, feature not yet built and known weakness of the checks is listed here with its reason. The test runners read the rows that begin with "test" and report those tests as expected failures, so they run in every pass but do not fail the build.

==================================  ==============================================================
item                                reason
==================================  ==============================================================
four-engine top layout              make pnr lays out the top at the reduced size of one engine only, so the four-engine top has never been laid out
gate-level checks                   make gatesim runs the reset test and five top-level cases on the netlist, but the gate build leaves out the bound checkers and the testbench's probes of RTL internals. An abort is checked there only against the job and state that its case names, and cases with events timed on internal counts cannot run there
aborted decode HI_USED              for a job aborted while decoding, the top-level scoreboard checks HI_USED only against the model's upper bound, because the count depends on when the abort met the dispatch. The scheduler unit testbench checks it exactly
paths through from ports            s_apb_pslverr follows psel, penable and pwrite through logic, and rst_n gates four outputs as the interface requires. An integrator must budget these paths. They are the tightest port paths of the one-engine top's layout, because a path from port to port pays the spread of the clock tree (215 ps at WC) both for setup and for hold. s_apb_pslverr keeps 28.5 ps of setup at WC and 51.4 ps of hold at BC, and the paths from rst_n 37.8 ps of setup (to s_axis_tready) and 54.5 ps of hold (to s_apb_pready)
held one-beat frame                 the top-level job tracker cannot see when the input takes a held tuser beat that also carries tlast, so no top-level case sends one. The input checker, the formal proof of the input and the store unit testbench cover it
final DRC check tiles               OpenROAD's rule check reports faults that are not in the layout where the load edge of one of its tiles cuts a net. make pnr counts a fault only if a second check on tiles moved by half a tile finds it too, and keeps the others in a report of their own (Layout, section Final DRC check). That a real fault is always found by both checks rests on how the check was seen to behave, on planted faults and on the dismissed faults of every block lying within 34 nm of a load edge, not on its source
final DRC check memory              the final DRC check of the one-engine top peaked at 8,850 MB in windows of 64 um, above the engine's 5,978 MB in windows of 71 um, so its windows bound its memory less than expected. It took 91 of the top's 130 minutes in make pnr on a loaded 8-core machine
two mutants waived                  two rows of the mutant table are equivalent at the ports and carry a waiver with its reason
two detector mutants waived         two of the read detector's mutant rows (M50 and M52) are equivalent at the ports and carry a waiver with its reason, which leaves the detector share no waiver
detector mutant M36 proof scope     the equivalence proof of M36 compares s_apb_prdata only in access phases and job_data only while job_valid is high. Outside an access phase after an idle cycle the mutant drives the OR of the registers on s_apb_prdata, which APB does not sample
detector stall checks               the interface gives no bound on how soon the output sends a stripe once the last stage has written it, or a page's last beat once the input has closed the page. The stall monitor takes these bounds from the architecture and the latency seen in the cases (W + 16 cycles after the stripe's wr_done, W + 8 after the beat that opened the stripe before, two cycles after the close), so a slower design that still met the interface would fail them. After the last stripe of a page that stays open (tlast late or lost) the monitor requires s_axis_tready high until the page closes, as the interface states. Between two beats inside a stripe with m_axis_tready low in any cycle between them the output's rate is not checked
detector ring proof scope           the formal proofs of the detector's ring slots hold without a bound, but on a reduced configuration (a 3-bit stripe index, four z slots and four in each LLR ring) and among abstract units. The sequencer's slot logic is the same for any slot count, but the full counts (eight z slots, five in each LLR ring) are not proven. Unit-internal bank freedom is proven for the equalizer only, and left to the ring checker in simulation for the other units. Two of the fifteen detector proof tasks (the z and LLR slot groups) take 63 and 71 s of CPU time, above the 60 s aimed at, and the detector's set took 4 minutes at four proofs at once on the loaded build machine, against the 3 minutes aimed at (see "Formal proofs", section "Run times")
detector top at one stage           make pnr lays out the read detector's top with one stage (175,914 cells, 38 macros) instead of three (462,269 cells, 58 macros), because the full top is past the time and memory that the flow has on the build machine. Stages 2 and 3 are laid out only as tsr_det_stage, and the full top's floorplan, clock tree, port slack and final DRC check have not been measured
detector one-stage top proof        the proof of the flat routed one-stage top gave no answer in four runs, so make pnr proves it by units: each unit against its RTL in two steps through its synthesized module, and the top's own logic with the units as black boxes (Layout, section Proof by units). The output unit's first step lets the LLR word that its RTL leaves open on some paths take any value. For the top's proof, 152 unit input bits that the units do not read and that layout left without a driver are connected to their drivers in the synthesized netlist. The full top with three stages has no proof after layout
detector paths through from ports   in the detector, rst_n reaches s_axis_tready, irq, m_axis_tvalid and s_apb_pready through logic, and psel, penable and pwrite reach s_apb_pslverr. Such a path pays the spread of the clock tree's arrivals (229 ps in the one-stage top), and s_apb_penable to s_apb_pslverr is the one-stage top's worst setup path, with 8.0 ps at WC. The full top's tree is larger, and an integrator must budget these paths
detector gate-level checks          make gatesim runs the detector's reset test and one page (det_h63) on the synthesized netlist of the full detector, checked at the ports only. The stage LLR monitors, the stall monitor, the RAM probes and the bound checkers look inside the RTL and are left out, and no case with a block reset, a stream error or a full status FIFO runs on the netlist. No routed netlist of the detector is simulated
detector row detector area          the twelve row detectors are most of the detector (462,269 cells and 94,759 registers in make synth). Each history slot keeps the sample, its marks and a one-bit page-context index, from which the taps and the weight are read. A smaller metric store needs a third backward unit, which saves little
detector narrow tall pages          at W = 32 a stripe takes about 51 cycles instead of W + 4, because the row detectors' 72-cycle latency spans several stripe periods and the five-slot LLR rings then fill. The architecture's figures cover W = 378 only, where the latency is hidden
retry mutants equivalent            three of the retry engine's fifteen mutant rows (M58, M62 and M63) are equivalent at the ports, each proved so by eqy or SymbiYosys in its row, where the closure of the block aimed at one at most. M58 changes a wire that drives nothing, M62 the reset value of a register that every job loads before it is read, and M63 the load enable of output data registers that are read only while their valid bit is set. The draw stands as the table's rules require
retry accuracy margin               the retry engine's sign errors after three passes are 1.061, 1.080 and 1.128 times those of the floating-point sum at 0, 1.5 and 3.0 dB Es/N0 (make accuracy). At 3.5 dB the ratio was 1.21 to 1.28 on other seeds, because at a gain of 43 every sum of magnitude 2 or less leaves as 0, which the count takes for bit 0. The sums before the output gain stay within 1.04 of the floating-point sum
retry gain figure                   at 4.5 dB one pass leaves 71 of 100 frames undecoded and two passes already decode all of them, so the three-pass figure has a wide margin and would not show a small loss in the combining. Three passes still decode 100 of 100 down to 1.0 dB on the search seeds
retry access in reset               in the first cycle of a reset a beat already in the datapath or a prefetch can still read or write a buffer, because the valid registers clear only at that edge. It costs nothing, because a reset empties every slot
retry idle register probe           the probe of make test that counts register changes in the idle window lists each unit's registers by hand, so a register added to a unit later is watched only once it is added to the probe
retry proof assumptions             the retry engine's page and sequencer proofs assume that the job queue holds only accepted submits and that the ABORT and FORGIVE requests keep the spacing of their register writes (a FORGIVE written right after an ABORT comes in the cycle after the abort request, any other two requests at least two cycles apart), which the host interface does and its checker asserts in simulation, but no proof covers. The sequencer and datapath equivalence proofs of the mutant rows start from reset and run at two slots only
retry gate-level checks             make gatesim runs the retry engine's reset test and nine cases on the synthesized netlist with two slots, checked at the ports and the RAM macro pins. The bound checkers and the idle register probe look inside the RTL and are left out, and the cases with random start values or other slot counts do not run on the netlist
retry synthesis margin              make synth meets 480 MHz on the retry engine with 3 ps to spare by its estimate of the layout, on a datapath path through the pass weight's multiply. Other syntheses of the same RTL gave 38 and 50 ps, because synthesis trades spare time for area, and the layout of the top keeps 254.8 ps on its worst register path, but the thin estimate has not been looked into further
testbench error print limit         a failing case prints only its first 50 errors and the runner shows the first, so a second failing check can hide behind many errors of one kind. The case still fails, but the second fault shows only once the first is mended
CI time                             make ci runs its targets one after another, each on every core, so that no time-out depends on load. It generates each case once, compiles each simulator testbench once and reuses one Verilator build of tb_top for the smoke set and for coverage. A run of .ci/run on a clean clone took 1,552 s in make ci, beside a layout run, against the ten minutes aimed at, mostly in the two Verilator builds that hold the whole decoder (tb_top and the chained testbench, which now also holds the read detector and the retry engine). The times of each target are in the verification plan, section Continuous integration
==================================  ==============================================================
