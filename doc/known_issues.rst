Known issues
============

This is the one list of failing tests, missed targets, features not yet built and weaknesses found by review or probing. Each line gives the reason. The failing tests among them are also named in ``dv/known_failures.txt``, which keeps them from failing ``make test``.

Failing tests and missed targets
--------------------------------

- ``top-large-attn_perf`` fails. The read-beat busy fraction is 0.892 against the 0.90 target (``make test``, seed 1, 4,096 INT8 tokens, four contexts, latency 100 to 250 cycles). It was 0.49 with one in-order queue in each of the MAC array and the ALU, 0.806 with the execution streams and the new kernel and 0.862 after the kernel's register plan was tuned. Four changes then moved it: the translator of 64 separately tagged entries (0.885 alone, and translation stalls down from 0.144 of cycles to 0.006 in the present run), the register room sized by the word with the waiting line and its claim (0.886 alone, with the kernel's register cap retuned to 13), the gather unit's translation slots and the scheduler's grant a cycle (no gain alone), and the MAC array's second timing pass (0.883 before it and 0.892 after, a step we have not traced to its cause). Decode still waits for free physical registers in about 0.73 of cycles while some 47 of 64 read tags are in use, so registers remain the limit. They are released only when their context commits in order, and a probe of the run found about 24 of the 29 speculative registers held by finished gathers and ALU or ``QK`` results waiting behind the oldest ``QK`` or ``PV`` of their context. The early release of the architecture's second step would free most of them and is not built (see below). The run at a fixed latency of 250 cycles (``top-large-attn_perf250``) reaches 0.864.
- Timing at 360 MHz is not fully met. ``make synth`` of the whole large build on the present design meets the clock by the layout estimate (+2.6 ps) but misses by 359 ps under an ideal clock, beyond the 278 ps (a tenth of the period) that repair can be trusted to close. The worst path is the MAC array's accumulate stage, a lane's ``mid_q`` to ``result_q``, and 1,901 of the 2,000 worst endpoints are in the MAC array. The ALU follows at -284 ps (its beat register into a lane's multiplier). No other unit has a path among the 2,000 worst (see the microarchitecture's Timing section, Whole block). Synthesized alone (the rule of ``make synth-units-large`` and ``make synth-units-small``), every unit meets the clock by the layout estimate. The front end was synthesized once with its counter change and once with its room change, not with both. We made two timing attempts on the MAC array, the lane-state redesign and a second pass on the K scale, the token chain and the accumulate stage. The accumulate stage needs a further split of its add, with the forwarding extended to match.
- ``commit_and_flush_same_cycle`` fails on both builds. Over 24 read-error latencies from 30 to 283 cycles no gather committed in its context's flush cycle. The commit unit never flushes a context in the cycle its commit event is on the outputs (microarchitecture, Traps and flushes), so the case cannot be reached at the top level. The gather unit testbench sets the cycle itself, and there the case and ``cmt_grant_same_cycle`` pass (``make unit-gather-large``, ``make unit-gather-small``).
- One cover point of the RTL is missed in ``make coverage`` (seed 1, 99.2% of lines and 97.8% of branches, 118 points hit): ``c_all_banks_written`` of the register file, which cannot be hit because the register file has three write ports and each writes one bank a cycle. The test plan's point is three banks written in one cycle, which the register-file unit test reaches and checks (``cover_three_bank_writes``). The directed tests ``store_strict``, ``flush_every_tag`` and ``fault_mid_gather`` reach the scatter's strict store, a flush with every read tag outstanding and a fault after a gather's first block, and the commit unit test fills all 64 reorder-buffer entries (``c_full``).
- ``make pnr`` misses timing on the small build of the design before the 64-entry translator, the register room sized by the word, the MAC accumulator rows and the unit retiming (1,193,645 cells) by two paths after extraction. Every one of the 1,340,318 nets is routed with no router DRC violation, and the SPEF and GDS exist. ``psel_i`` to ``u_power.ret_q`` misses setup by 12.7 ps at the slow corner, because about 1,000 ps of the path are hold buffers. Inputs are timed from the clock edge at the port with a minimum delay of 139 ps, while the registers see the clock 360 ps or more later at the fast corner, so hold repair pads the paths from inputs. Hold repair added 24,279 buffers in all. Two accumulator registers of MAC lane 1 (``acc_q``) miss hold by 2.1 ps and 0.1 ps at the fast corner, on short paths with 51 ps of clock skew, where repair with global-route wires had left +4 ps. The fixes to try are a clock latency on the port delays in the constraints, which needs the SoC clock tree as its reason, and a hold margin for the repairs before detailed routing. The run took 56 minutes on 5 cores with the register-file macros placed by hand (see the microarchitecture, Layout of the small build), and a second layout did not fit in the time. The automatic macro placer had left 1,199 router violations at those macros, on the design before the execution streams.
- The routed netlist of the small build is not proved equal to its RTL in full. The layout now keeps the units and lanes as modules, and ``make signoff-equiv-units`` proves them one module at a time (see the verification document, Netlist sign-off). On the routed netlist of the present design the front end, rename, commit, issue, translator, gather, QoS, scatter, register file and power units, the four vector ALU lanes and the four MAC lanes are proved equal, each in at most 408 s and 2.1 GB. The MAC array and the top are refused by the checker (exit 3, which fails), because the router removed the drivers of lane and unit inputs that the modules below do not read and left those nets undriven (``acc_slot_i`` of the MAC lanes, ``rid_i`` of the gather unit and the translator). The proof would have to tie such box inputs to 0 in both designs, as it already does for open outputs. The translator needed 408 s on the routed netlist and gave no answer in 600 s on the synthesized netlist before the last constraint change, so it has 1,200 s. The vector ALU with its lanes as boxes gave no answer in 600 s on the synthesized netlist (``make signoff-equiv-units-synth``), where 713 registers of the reference have no partner in the netlist. It gave no answer in 600 s on the routed netlist either (``make signoff-equiv-units``). On the synthesized netlist of the present design the MAC lane and the MAC array were ended when the machine ran short of memory, and they proved equal on the synthesized netlist before the last constraint change, of the same RTL (723 s and 315 s). The top is proved there only with the checker's control rule off. The whole flat routed netlist of the earlier design gave no answer in 34 minutes within 12 GB (``make signoff-equiv``). That routed netlist passes the smoke test (``make signoff-smoke``) and leaves reset from unknown state with every control output known (``make signoff-reset``).

Weaknesses and open points
--------------------------

- ``.ci/run`` takes 47 minutes on a clean clone, past the thirty minutes we aim at. The coverage builds take about 22 of them (the MAC array's unit testbench and the top level compile on one thread each), the proofs about 14 and the tests about 10.
- Registers are released only when their context commits in order, so the result of a completed ALU instruction or gather waits behind the oldest ``QK`` or ``PV`` of its context. This is what limits the read-bandwidth run. The contexts waiting for registers queue in a line, and while its head holds the claim no other context takes registers, so a claim held by a context whose registers never come free stops the register allocations of the others (the specification, Register room). The early release of the architecture's second step (the mapping of an arithmetic instruction committed once it is in its stream slot, with reader and pending-write counts for every register) is not built. It changes the MAC array, the ALU, the issue unit, the register file and commit.
- A context whose oldest gather waits for room in a blocked class keeps the registers of everything younger until the class drains. With the reset caps of the small build the other context still gets the registers its words need and finishes (``room_blocked_class``). Software that blocks a class for long should lower the caps.
- The scatter merges one store group every 2 or 3 cycles.
- A line of a committed store may also wait for younger gathers of its context when both store generations are busy. The wait is bounded.
- An imprecise bus error in the middle of a ``PV`` or ``RESCALE`` leaves the accumulators partly updated. The specification tells software to rebuild them (Traps and restart), and the block keeps no copy to restore.
- The translator's next-line fetch stops at the last entry of the sequence, which the gather unit now sends with each request. The translator's unit test and the top-level AXI slave check every walk address against the end of its table.
- The formal proof of the scheduler's credit-aware WFQ mode covers three of the eight classes with weights that are powers of two from 1 to 128 (k-induction), and two classes with every weight (k-induction). Its table mode is proved to a depth of 14 cycles only. The read-tag proof covers the tag table and pending counts at four tags and eight registers. The scheduler's proofs take most of the time of ``make formal``.
- The tag pipeline model does not hold the R beat in a register before the tag lookup, as the read-tag unit now does (see the protocol models document, What the models leave out).
- The translator's pins are released by the first lookup of the pinned block by the same context after the walk's done, and that lookup may come from another gather of the context than the parked one, for example the ``V`` gather of a block whose ``K`` gather is parked. The parked gather then loses its protection until it retries. The entry was hit in that lookup, so it is among the last to be replaced, but the rule that no parked gather loses an entry before its retry holds only for gathers of different contexts. The translator cannot tell the gathers of one context apart at its ports.
- The translator's pins of a two-block gather rely on the gather unit sending both blocks in consecutive cycles and leaving a cycle between gathers. A gather unit that sends them further apart gets only the pin of the block that missed.
- The reference model does not model translator caching, and the exp2 and reciprocal tables are computed in floating point by both the model and the NumPy check.
- From a random start state the block's outputs can be active at the first clock edge of the run while ``rst_ni`` is already low, because the internal reset can start asserted with no falling edge in simulation. The testbench skips that one edge in its reset check.
- Each context holds at most 8 configuration instructions and scatters that have not committed.
- Rename and the reorder buffer's dispatch register still carry the whole decoded instruction, including the 64-bit word and the configuration snapshot. The issue queues keep only the fields their units read (see the microarchitecture, section Issue queues).
- The small build is 1.17 million cells, two thirds of its registers in the MAC array's lane state. After the lane-state redesign the MAC array alone is 792,759 cells (synthesized whole, see the microarchitecture's Cell count) with 151,962 registers in the small build, against 891,885 and 128,629 before, because its accumulator rows and query stay in flops and the row stages added pipeline registers. The microarchitecture's Cell count and Timing sections list these with the suggested changes.
- Mutants m25 and m40 are waived, which uses both of the waivers the rules allow, because their equivalence proofs gave no answer within 15 minutes. m25 narrows the cast of a one-bit push in the count of the MAC array's readout queue, and the sum widens it again with zeros. eqy proved the partition of the changed count (``rd_cnt_q``) and 24 others of 39, none unequal, but was still on that of the queue's register array when it was stopped (``dv/formal/elk_mac_out_m25.eqy``). m40 weakens a simulation-only check of rename that synthesis never reads, and the netlists that eqy reads for it differ only in their source attributes. Its proof had settled 80 of 107 partitions, none of them unequal, and was still running when it was stopped (``dv/formal/elk_rename_m40.eqy``). Another survivor needs a new test or a finished proof. The table holds 35 rows, since m06 and m39 left it when their lines were removed.
