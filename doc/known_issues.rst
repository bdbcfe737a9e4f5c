Known issues
============

This is the one list of failing tests, missed targets, features not yet built and weaknesses found by review or probing. Each line gives the reason. The failing tests among them are also named in ``dv/known_failures.txt``, which keeps them from failing ``make test``.

Failing tests and missed targets
--------------------------------

- ``top-large-attn_perf`` fails. The read-beat busy fraction is 0.886 against the 0.90 target (``make test``, seed 1, 4,096 INT8 tokens, four contexts, latency 100 to 250 cycles). It was 0.49 with one in-order queue in each of the MAC array and the ALU, 0.806 with the execution streams and the new kernel, 0.862 after the kernel's register plan was tuned, and 0.886 with decode asking only for the registers a word writes, the register line and a kernel cap of 13. Decode still waits for free physical registers in 0.72 of cycles (``CNT_STALL_PREG``). Every ALU result and every refill keeps its register until its context commits in order, which is often behind a ``QK`` or ``PV`` waiting on memory, so the 32 free registers of the large build run out before the gathers do. The run keeps 46.9 read tags in use on average, the MAC array is busy in 0.86 of cycles and the ALU in 0.41, ``CNT_XL_STALL`` is 0.171 a cycle and no KV read is lost to a bank conflict. The run at a fixed latency of 250 cycles (``top-large-attn_perf250``) reaches 0.831 with 57.3 tags in use.
- ``unit-valu-large`` and ``unit-valu-small`` fail their stream check only (seed 1). Twelve independent full-length ``VADD`` instructions of one context must write their 192 groups within 213 cycles of the first send, and take 214 (large) and 218 (small). From the first write on they run at about 0.95 groups a cycle. The stream slots look up the written bits a cycle before the first pick, and a beat whose two sources both sit in the bank of the previous beat's second-source read waits a cycle, because the second source is read one cycle behind the first.
- ``commit_and_flush_same_cycle`` fails on both builds. Over 24 read-error latencies from 30 to 283 cycles no gather committed in its context's flush cycle, so the test-plan case is not reached. ``cmt_grant_same_cycle`` of the test plan is not written. It needs the gather unit's testbench, where a grant and the commit of the same gather can be put in one cycle, and that testbench was not extended.
- Timing at 360 MHz is not met. ``make synth`` of the whole large build, run on the design before the execution streams, misses by 492 ps under an ideal clock (``m_axi_rid_i`` to the gather unit's tag state, a path the top now starts at the R port register) with a layout estimate of +9.9 ps, and units synthesized alone miss by up to 873 ps (``make synth-units-large``, see the microarchitecture's Timing section). Neither has been rerun on the present design. Unit runs during the redesign gave the gather unit -799 ps (``rid_i`` to the beat counts), the small build's MAC array -580 ps (the probability register into the lanes' ``PV`` multipliers) and the issue unit -109 ps, as synthesis estimates of the layout. On the present design, rename synthesized alone meets the clock by 61.9 ps under an ideal clock (30.4 ps as the layout estimate), and the front end misses by 4.8 ps under an ideal clock on the carry of a 64-bit event counter (24.2 ps to spare as the layout estimate), both by the unit rule of ``make synth-units-large``.
- Five cover points are missed in ``make coverage`` (seed 1): a full reorder buffer, the scatter's strict-order mode, all four register-file banks written in one cycle, a block-table fault found after a gather has queued a burst, and a context flushed with every read tag outstanding. ``rand_pressure`` aims at the first three and reaches at most 60 of the 64 reorder-buffer entries.
- ``make pnr`` fails on the small build at detailed routing, in a run on the design before the execution streams. The router left 1,199 violations (535 metal spacing, 251 shorts and 302 end-of-line violations on M4, and 111 others on M4, M5 and V5) and some nets unrouted, so no final layout, extraction, sign-off slack or GDS exists. Every violation lies at the pin edges of the register-file macros. The macro placer packs the eight of them into three columns 0.7 um apart, so up to 636 M4 pins of a column face one 10 um channel (``make pnr``, 10 um halos, 45% utilization, about 110 minutes on 6 cores). Before routing the layout met timing at both corners, +6.8 ps setup and +6.2 ps hold with global-route parasitics, after 62,514 hold buffers. The clock tree's latency of 374 to 744 ps against the 139 ps minimum input delay calls for them. The earlier run with 2 um halos routed every net and left 229 violations at the same macros. We made one attempt at a new floorplan. A second did not fit in the time, because a layout takes about two hours here, so the next step is untried: place the register-file macros by hand (``MACRO_PLACEMENT_TCL``) one to a column along a die edge, pins toward the core, with a hard blockage in front of the pins. The small build is 1.17 million cells, far past the 40,000 cells at which the layout may be cut down.
- The routed netlist is not proved equal to its RTL, because routing did not finish. The flat synthesized netlist of the small build gave no answer within the equivalence checker's memory limit (``make signoff-equiv-synth``), which counts as a failure. Unit by unit, 11 of the 12 units prove equal and the MAC array gave no answer in 21 minutes. The synthesized netlist passes the smoke test (``make signoff-smoke``) and leaves reset from unknown state with every control output known (``make signoff-reset``). All of these ran on the design before the execution streams.

Weaknesses and open points
--------------------------

- Registers are released only when their context commits in order, so the result of a completed ALU instruction or gather waits behind the oldest ``QK`` or ``PV`` of its context. This is what limits the read-bandwidth run. The early release of the architecture's second step (the mapping of an arithmetic instruction committed once it is in its stream slot, with reader and pending-write counts for every register) is not built. It changes the MAC array, the ALU, the issue unit, the register file and commit.
- A context whose oldest gather waits for room in a blocked class keeps the registers of everything younger. With the reset caps of the small build (8 of 16 free registers a context), the other context can then be left without the free registers its words need until the class drains, because registers come free only as contexts commit. Software that blocks a class for long should lower the caps.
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
