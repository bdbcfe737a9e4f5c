Known issues
============

This is the one list of failing tests, missed targets, features not yet built and weaknesses found by review or probing. Each line gives the reason. The failing tests among them are also named in ``dv/known_failures.txt``, which keeps them from failing ``make test``.

Failing tests and missed targets
--------------------------------

- ``top-large-attn_perf`` fails. The read-beat busy fraction is 0.862 against the 0.90 target (``make test``, seed 1, 4,096 INT8 tokens, four contexts, latency 100 to 250 cycles). It was 0.49 with one in-order queue in each of the MAC array and the ALU, 0.806 with the execution streams and the new kernel, and 0.862 after the kernel's register plan was tuned. The run keeps 44.4 read tags in use on average, where about 45 are needed, the MAC array is busy in 0.84 of cycles and the ALU in 0.40, and no KV read is lost to a bank conflict. Decode waits for free physical registers in 0.74 of cycles. Every ALU result takes a free register from decode until its context commits in order, which is often behind a ``PV`` waiting on memory, so the 32 free registers of the large build run out before the gathers do. The run at a fixed latency of 250 cycles (``top-large-attn_perf250``) reaches 0.833.
- ``unit-valu-large`` and ``unit-valu-small`` fail their stream check only (seed 1). Twelve independent full-length ``VADD`` instructions of one context must write their 192 groups within 213 cycles of the first send, and take 214 (large) and 218 (small). From the first write on they run at about 0.95 groups a cycle. The stream slots look up the written bits a cycle before the first pick, and a beat whose two sources both sit in the bank of the previous beat's second-source read waits a cycle, because the second source is read one cycle behind the first.
- ``commit_and_flush_same_cycle`` fails on both builds. Over 24 read-error latencies from 30 to 283 cycles no gather committed in its context's flush cycle, so the test-plan case is not reached. ``cmt_grant_same_cycle`` of the test plan is not written. It needs the gather unit's testbench, where a grant and the commit of the same gather can be put in one cycle, and that testbench was not extended.
- Timing at 360 MHz is not met. ``make synth`` of the whole large build, run on the design before the execution streams, misses by 492 ps under an ideal clock (``m_axi_rid_i`` to the gather unit's tag state, a path the top now starts at the R port register) with a layout estimate of +9.9 ps, and units synthesized alone miss by up to 873 ps (``make synth-units-large``, see the microarchitecture's Timing section). Neither has been rerun on the present design. Unit runs during the redesign gave the gather unit -799 ps (``rid_i`` to the beat counts), the small build's MAC array -580 ps (the probability register into the lanes' ``PV`` multipliers) and the issue unit -109 ps, as synthesis estimates of the layout.
- Five cover points are missed in ``make coverage`` (seed 1): a full reorder buffer, the scatter's strict-order mode, all four register-file banks written in one cycle, a block-table fault found after a gather has queued a burst, and a context flushed with every read tag outstanding. ``rand_pressure`` aims at the first three and reaches at most 60 of the 64 reorder-buffer entries.
- ``make pnr`` misses timing on the small build of the present design (1,193,645 cells) by two paths after extraction. Every one of the 1,340,318 nets is routed with no router DRC violation, and the SPEF and GDS exist. ``psel_i`` to ``u_power.ret_q`` misses setup by 12.7 ps at the slow corner, because about 1,000 ps of the path are hold buffers. Inputs are timed from the clock edge at the port with a minimum delay of 139 ps, while the registers see the clock 360 ps or more later at the fast corner, so hold repair pads the paths from inputs. Hold repair added 24,279 buffers in all. Two accumulator registers of MAC lane 1 (``acc_q``) miss hold by 2.1 ps and 0.1 ps at the fast corner, on short paths with 51 ps of clock skew, where repair with global-route wires had left +4 ps. The fixes to try are a clock latency on the port delays in the constraints, which needs the SoC clock tree as its reason, and a hold margin for the repairs before detailed routing. The run took 56 minutes on 5 cores with the register-file macros placed by hand (see the microarchitecture, Layout of the small build), and a second layout did not fit in the time. The automatic macro placer had left 1,199 router violations at those macros, on the design before the execution streams.
- The routed netlist of the small build is not proved equal to its RTL. On the present design the equivalence checker gave no answer on the whole routed netlist in 34 minutes within 12 GB, when the run was stopped (``make signoff-equiv``), and that counts as a failure. A proof unit by unit needs a netlist that keeps the units, and the layout flattens it. On the design before the execution streams the flat synthesized netlist gave no answer within the same memory (``make signoff-equiv-synth``), and of the units synthesized alone 11 of 12 proved equal while the MAC array gave no answer in 21 minutes. The routed netlist of the present design passes the smoke test (``make signoff-smoke``) and leaves reset from unknown state with every control output known (``make signoff-reset``).

Weaknesses and open points
--------------------------

- Decode picks a context only when four physical registers are free and the context's cap has room for four more, even for an instruction that writes one register. Together with ALU results that hold registers until commit, this is what limits the read-bandwidth run. A room check sized by the instruction, or a small separate allowance for ALU results, would address it.
- A context whose oldest gather waits for room in a blocked class keeps the registers of everything younger. With the reset caps of the small build (8 of 16 free registers a context), the other context can then be left without the four free registers decode needs until the class drains. Software that blocks a class for long should lower the caps.
- The scheduler grants at most one burst every two cycles, because the read-tag unit offers one free tag at a time. Bursts of one or two beats can then leave R idle.
- The gather unit translates one gather at a time (3 or 4 cycles a gather), and the scatter merges one store group every 2 or 3 cycles.
- A line of a committed store may also wait for younger gathers of its context when both store generations are busy. The wait is bounded.
- An imprecise bus error in the middle of a ``PV`` or ``RESCALE`` leaves the accumulators partly updated. The specification tells software to rebuild them (Traps and restart), and the block keeps no copy to restore.
- The translator's next-line fetch stops at the last entry of the sequence, which the gather unit now sends with each request. This is checked against every walk address in the translator's unit test only. No top-level test checks walk addresses against the end of a table.
- The MAC array holds a refused KV request and stops its pick, but no test reaches that path, because the register file always grants the KV read and an assertion fails on a refusal.
- The formal proof of the scheduler's credit-aware WFQ mode covers three of the eight classes with weights that are powers of two from 1 to 128 (k-induction), and two classes with every weight (k-induction). Its table mode is proved to a depth of 14 cycles only. The read-tag proof covers the tag table and pending counts at four tags and eight registers. The scheduler's proofs take most of the time of ``make formal``.
- The protocol models (``make model``) were not rerun after the execution-stream changes to the read path.
- The reference model does not model translator caching, and the exp2 and reciprocal tables are computed in floating point by both the model and the NumPy check.
- From a random start state the block's outputs can be active at the first clock edge of the run while ``rst_ni`` is already low, because the internal reset can start asserted with no falling edge in simulation. The testbench skips that one edge in its reset check.
- Each context holds at most 8 configuration instructions and scatters that have not committed.
- The issue queues and rename carry the whole decoded instruction into every entry, including the 64-bit word and the configuration snapshot. Keeping in each entry only what its unit needs would save area and select depth on the dispatch path.
- The random programs include no block-table walk that ends in an AXI error.
- The small build is 1.17 million cells, two thirds of its registers in the MAC array's lane state, which is held in flops, and ``RESCALE`` scales every accumulator of a context in one cycle. The W channel's data leave the scatter unit without an output register. The microarchitecture's Cell count and Timing sections list these with the suggested changes.
- Mutants m06 and m25 are equivalent, as ``dv/mutants/waivers.tsv`` records. The configuration of m25's proof is not kept in the repository. Mutant m39 is waived: its changed cast gives the same value in both builds, but the equivalence run did not finish.
