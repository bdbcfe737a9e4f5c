Known issues
============

This is the one list of failing tests, missed targets, features not yet built and weaknesses found by review or probing. Each line gives the reason. The failing tests among them are also named in ``dv/known_failures.txt``, which keeps them from failing ``make test``.

Failing tests and missed targets
--------------------------------

- ``top-large-attn_perf`` fails. The read-beat busy fraction is 0.861 against the 0.90 target (``make test``, test ``top-large-attn_perf``, 4,096 INT8 tokens, four contexts, latency 100 to 250 cycles), and 0.834 at a fixed latency of 250 cycles. Tags average 44 of 64 in use, the MAC array is busy in 84% of cycles and decode waits for a free register in 74% of cycles. ALU results hold free registers from decode until they commit in order, so the softmax steps of a block take registers that gathers would otherwise hold. The kernel limits this with a cap of 11 renamed registers a context and by placing the running-sum steps after the second ``PV`` of each block. A software-pipelined kernel that runs the softmax of a block during the ``QK`` of the next was slower (0.73 to 0.77), because its softmax steps stand ahead of those ``QK`` instructions in decode.
- Timing at 360 MHz is not met. ``make synth`` on the large build misses by 217 ps, and unit-level synthesis misses in the gather unit (flush to ``gi_ready_o``, -232 ps), the register file (address to read grant through the written bits, -200 ps), the MAC array (flush into the readout select, -190 ps) and the scatter unit (ready through the entry count, -12 ps). These are the synthesis estimates before layout.
- ``unit-valu-large`` and ``unit-valu-small`` fail their stream check only (seed 1). Twelve independent full-length ``VADD`` instructions of one context must write their 192 groups within 213 cycles of the first send, and take 214 (large) and 218 (small). From the first write on they run at about 0.95 groups a cycle. The stream slots added a cycle of written-bit lookahead before the first pick, and a beat whose two sources both sit in the bank of the previous beat's stream B read waits a cycle, because the second source is read one cycle behind the first. Every other check of these tests passes, among them the kernel's 60 lane beats a block and context.
- ``commit_and_flush_same_cycle`` fails on both builds (``make test``, seed 1). Over 24 read-error latencies from 30 to 283 cycles no gather committed in its context's flush cycle, so the test-plan case is not reached and its data check is not exercised. The record named the 5th to 22nd word of the program, so commits were running when each flush came.
- ``cmt_grant_same_cycle`` of the test plan is not written.
- Timing at 360 MHz is not met. ``make synth`` on the large build misses by 217 ps, and unit-level synthesis misses in the gather unit (flush to ``gi_ready_o``, -232 ps), the scheduler (commit match to grant, -397 ps, and the table search, -198 ps), the register file (address to read grant through the written bits, -200 ps), the MAC array (flush into the readout select, -190 ps) and the scatter unit (ready through the entry count, -12 ps). These are the synthesis estimates before layout.
- ``top-large-attn_perf`` fails. With the execution streams the read-beat busy fraction is 0.573 against the 0.90 target (seed 1, with the kernel in this testbench). It was 0.49 before them (``make test``, test ``top-large-attn_perf``, 4,096 INT8 tokens, four contexts, latency 100 to 250 cycles), and what follows describes that run. Probing showed the read path mostly idle: tags average 23 of 64 in use and class queues are nearly empty. The vector ALU limits the kernel. It runs about one instruction every 11 cycles because a consumer is released to the in-order ALU as soon as its producer issues and then blocks everything behind it, and the kernel needs about 120 ALU beats per 32-token block against the architecture's budget of 48. The ALU results also hold physical registers until they commit, so decode waits for a free register in 70% of cycles and each context keeps about 6 registers of gathers in flight instead of 17. A kernel that refills the KV groups earlier reached 0.60, and larger register and queue pools 0.63.
- ``unit-valu-large`` and ``unit-valu-small`` fail their stream check only (seed 1). Twelve independent full-length ``VADD`` instructions of one context must write their 192 groups within 213 cycles of the first send, and take 214 (large) and 218 (small). From the first write on they run at about 0.95 groups a cycle. The stream slots added a cycle of written-bit lookahead before the first pick, and a beat whose two sources both sit in the bank of the previous beat's stream B read waits a cycle, because the second source is read one cycle behind the first. Every other check of these tests passes, among them the kernel's 60 lane beats a block and context.
- Timing at 360 MHz is not met. ``make synth`` on the large build missed by 217 ps before the execution-stream redesign and has not been run since. Unit-level synthesis misses in the gather unit (``rid_i`` to the beat counts, -799 ps, a path that starts at the R port register at the top), the issue unit (``dsp_i`` through the store rule, -109 ps), the MAC array (flush into the readout select, -190 ps) and the scatter unit (ready through the entry count, -12 ps). These are the synthesis estimates before layout.
- A top-level test whose program has an ``RSUM`` or ``RMAX`` over more than one register hangs (``top-large-smoke`` and ``top-small-smoke``, seed 1; the large one makes no handshake after cycle 5,078). The front end decodes their destination as a group of ``n`` registers, while the specification and the ALU write the one register ``vd``. Rename allocates ``n`` registers, issue clears their written bits, the ALU writes only the first, and a later ``SCATTER`` of one of the others waits for its written bits for ever.
- The translator's bound for the next-line fetch (``req_last_block_i``) is tied high at the top, because the gather unit does not yet send the last block of the sequence.
- Timing at 360 MHz is not met. ``make synth`` on the large build misses by 217 ps, and unit-level synthesis misses in the gather unit (flush to ``gi_ready_o``, -232 ps), the scheduler (commit match to grant, -397 ps, and the table search, -198 ps), the register file (address to read grant through the written bits, -200 ps) and the scatter unit (ready through the entry count, -12 ps). These are the synthesis estimates before layout. The MAC array's flush no longer reaches its write port, whose data leave a register, and in unit synthesis of the small build its flush paths have 146 ps of slack (-63 ps before). The worst MAC path of that run is the fan-out of the probability register into the lanes' PV multipliers, at -580 ps before repair, where the previous design's worst path was -386 ps in the same flow.
- ``make pnr`` fails on the small build: every net is routed, but 229 router DRC violations remain in the channels between macros, and the final extraction refused the layout, so no sign-off slack or GDS exists. The small build is 1.18 million cells, far past the 40,000 cells at which the layout may be cut down, and a reduced-size layout has not been set up.
- Not run: the equivalence check of a routed netlist, the top-level test on the synthesized netlist, and the start-from-X reset check of the netlist.
- Five cover points are missed in ``make coverage`` (seed 1): a full reorder buffer, the scatter's strict-order mode, ALU output backpressure, all four register-file banks written in one cycle, and ``cover_bt_fault_mid_gather``. The APB read of the scheduler registers is now hit by the random tests, and the other four corner cases of the requirements by the random and corner tests. ``rand_pressure`` aims at the first three and at the mid-gather fault. Counting entries at the reorder buffer's ports, it reached 60 of 64 at most. A full buffer probably needs every shared limit reached together (32 spare physical registers, 8 configuration words and scatters a context, and 16 entries in each issue queue), and the last form of the test has not had a coverage run. Whether the gather unit queues a burst of a gather before it has translated every block of it is not known from the ports, and the mid-gather fault cover depends on it.

Weaknesses and open points
--------------------------

- The scheduler grants at most one burst every two cycles, because the read-tag unit offers one free tag at a time. Bursts of one or two beats can then leave R idle.
- The ALU takes its instructions in order, so an instruction that waits for a chained operand holds up other contexts' ALU work behind it. The MAC array has the same head-of-line effect in its single instruction queue.
- The scheduler's grant depends combinationally on ``m_axi_arready_i``, because the AR register may be refilled in the cycle it empties.
- The MAC array takes its instructions from a single in-order queue, so an instruction that waits for a chained operand holds up other contexts behind it.
- The ALU's unit synthesis figure predates its stream slots and has not been rerun.
- The scheduler's grant depends combinationally on ``m_axi_arready_i``, because the AR register may be refilled in the cycle it empties.
- The ALU takes its instructions in order, so an instruction that waits for a chained operand holds up other contexts' ALU work behind it.
- The gather unit translates one gather at a time (3 or 4 cycles a gather), and the scatter merges one store group every 2 or 3 cycles.
- A line of a committed store may also wait for younger gathers of its context when both store generations are busy. The wait is bounded.
- Token addresses are assumed to be element-group aligned (``head << head_shift`` a multiple of the group size). The decoder does not check it.
- An imprecise bus error that flushes a context in the middle of a ``PV`` or ``RESCALE`` leaves its accumulators partly updated.
- A ``CAPS`` reorder-buffer or issue-queue cap below 4 stops the context for good, and the specification sets no lower limit.
- The translator's next-line fetch can read the 64 bytes after the end of a block table.
- An imprecise bus error that flushes a context in the middle of a ``PV`` or ``RESCALE`` leaves its accumulators partly updated. The specification tells software to rebuild them (Traps and restart), and the block keeps no copy to restore.
- The load queue checks a class's room for one gather (8 bursts) when a gather enters its issue register, but several gathers can sit between that check and the class queue. A blocked class whose queue fills can then stall the bursts of other classes in the gather's burst pool. This was found by reading and has not been seen in simulation.
- The translator's next-line fetch is bounded by the last entry of the sequence only when the gather unit drives ``req_last_block_i``. It does not yet, and the top level ties the input to all ones, so at the top level the fetch can still read the line after the end of a block table.
- The decoder gives ``RMAX`` and ``RSUM`` a destination of ``n`` registers, as the ALU and the reference model of this design expect, not the one register of the specification. The change goes in with the ALU that writes one register.
- The gather unit, the MAC array and the ALU do not drive ``CNT_TAGS_USED``, ``CNT_MAC_BUSY``, ``CNT_MAC_WAIT``, ``CNT_ALU_BUSY``, ``CNT_ALU_WAIT`` and ``CNT_KV_CONFLICT`` yet, and these read zero.
- A weight of 0 still gives a class about a sixteenth of a weight-1 share, and a high-priority limit of 0 lets one burst through.
- A flush withdraws a register-file request of the MAC array that was not yet granted, so valid falls without ready on that port.
- A RESCALE factor that is NaN is taken as a shift of 0.
- The formal proof of the scheduler covers weights that are powers of two from 1 to 128 and three of the eight classes in credit-aware WFQ mode. Its table mode is checked to a depth of 14 cycles only. The read-tag proof covers the tag table and pending counts at four tags and eight registers.
- The MAC array holds a refused KV request and stops its pick, but no test exercises that path, because the register file always grants the KV read and an assertion fails on a refusal.
- The formal proof of the scheduler covers weights that are powers of two and three of the eight classes, in credit-aware WFQ mode only. The table mode is covered in simulation only. The read-tag proof covers the tag table and pending counts at four tags and eight registers.
- The formal proof of the scheduler's credit-aware WFQ mode covers three of the eight classes with weights that are powers of two from 1 to 128, and two classes with every weight. Its table mode is checked to a depth of 14 cycles only. The scheduler's proofs take about 25 minutes of ``make formal``. The read-tag proof covers the tag table and pending counts at four tags and eight registers.
- Mutant m06 is waived (equivalent by argument, not yet proved). Mutant m25 is equivalent.
- The reference model does not model translator caching, and the exp2 and reciprocal tables are computed in floating point by both the model and the NumPy check.
- The testbench's start from a random initial state fails at the first clock under Verilator because an asynchronous reset that starts low has no falling edge, so coverage is taken from zero initial state.
- From a random start state the block's outputs can be active at the first clock edge of the run while ``rst_ni`` is already low, because the internal reset can start asserted with no falling edge. The testbench skips that one edge in its reset check.
- ``CAPS`` values below a register group's size let a context that holds nothing still rename one instruction, so that it cannot stop for good.
- Each context holds at most 8 configuration instructions and scatters that have not committed.
- The architecture's register budget leaves out ALU temporaries, which hold registers until they commit, and its ALU budget is about 2.5 times too small for the kernel in the specification.
