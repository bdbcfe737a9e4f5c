Known issues
============

This is the one list of failing tests, missed targets, features not yet built and weaknesses found by review or probing. Each line gives the reason. The failing tests among them are also named in ``dv/known_failures.txt``, which keeps them from failing ``make test``.

Failing tests and missed targets
--------------------------------

- ``top-large-attn_perf`` fails. The read-beat busy fraction is 0.49 against the 0.90 target (``make test``, test ``top-large-attn_perf``, 4,096 INT8 tokens, four contexts, latency 100 to 250 cycles). Probing shows the read path mostly idle: tags average 23 of 64 in use and class queues are nearly empty. The vector ALU limits the kernel. It runs about one instruction every 11 cycles because a consumer is released to the in-order ALU as soon as its producer issues and then blocks everything behind it, and the kernel needs about 120 ALU beats per 32-token block against the architecture's budget of 48. The ALU results also hold physical registers until they commit, so decode waits for a free register in 70% of cycles and each context keeps about 6 registers of gathers in flight instead of 17. A kernel that refills the KV groups earlier reached 0.60, and larger register and queue pools 0.63.
- ``commit_and_flush_same_cycle`` fails on both builds (``make test``, seed 1). Over 24 read-error latencies from 30 to 283 cycles no gather committed in its context's flush cycle, so the test-plan case is not reached and its data check is not exercised. The record named the 5th to 22nd word of the program, so commits were running when each flush came.
- ``cmt_grant_same_cycle`` of the test plan is not written.
- Timing at 360 MHz is not met. ``make synth`` on the large build misses by 217 ps, and unit-level synthesis misses in the gather unit (flush to ``gi_ready_o``, -232 ps), the scheduler (commit match to grant, -397 ps, and the table search, -198 ps), the register file (address to read grant through the written bits, -200 ps), the MAC array (flush into the readout select, -190 ps) and the scatter unit (ready through the entry count, -12 ps). These are the synthesis estimates before layout.
- ``make pnr`` fails on the small build: every net is routed, but 229 router DRC violations remain in the channels between macros, and the final extraction refused the layout, so no sign-off slack or GDS exists. The small build is 1.18 million cells, far past the 40,000 cells at which the layout may be cut down, and a reduced-size layout has not been set up.
- Not run: the equivalence check of a routed netlist, the top-level test on the synthesized netlist, and the start-from-X reset check of the netlist.
- Five cover points are missed in ``make coverage`` (seed 1): a full reorder buffer, the scatter's strict-order mode, ALU output backpressure, all four register-file banks written in one cycle, and ``cover_bt_fault_mid_gather``. The APB read of the scheduler registers is now hit by the random tests, and the other four corner cases of the requirements by the random and corner tests. ``rand_pressure`` aims at the first three and at the mid-gather fault. Counting entries at the reorder buffer's ports, it reached 60 of 64 at most. A full buffer probably needs every shared limit reached together (32 spare physical registers, 8 configuration words and scatters a context, and 16 entries in each issue queue), and the last form of the test has not had a coverage run. Whether the gather unit queues a burst of a gather before it has translated every block of it is not known from the ports, and the mid-gather fault cover depends on it.

Weaknesses and open points
--------------------------

- The scheduler's grant depends combinationally on ``m_axi_arready_i``, because the AR register may be refilled in the cycle it empties.
- The ALU takes its instructions in order, so an instruction that waits for a chained operand holds up other contexts' ALU work behind it. The MAC array has the same head-of-line effect in its single instruction queue.
- The gather unit translates one gather at a time (3 or 4 cycles a gather), and the scatter merges one store group every 2 or 3 cycles.
- A line of a committed store may also wait for younger gathers of its context when both store generations are busy. The wait is bounded.
- Token addresses are assumed to be element-group aligned (``head << head_shift`` a multiple of the group size). The decoder does not check it.
- An imprecise bus error that flushes a context in the middle of a ``PV`` or ``RESCALE`` leaves its accumulators partly updated.
- The load queue checks a class's room for one gather (8 bursts) when a gather enters its issue register, but several gathers can sit between that check and the class queue. A blocked class whose queue fills can then stall the bursts of other classes in the gather's burst pool. This was found by reading and has not been seen in simulation.
- A ``CAPS`` reorder-buffer or issue-queue cap below 4 stops the context for good, and the specification sets no lower limit.
- The translator's next-line fetch can read the 64 bytes after the end of a block table.
- A weight of 0 still gives a class about a sixteenth of a weight-1 share, and a high-priority limit of 0 lets one burst through.
- A flush withdraws a register-file request of the MAC array that was not yet granted, so valid falls without ready on that port.
- A RESCALE factor that is NaN is taken as a shift of 0.
- The formal proof of the scheduler covers weights that are powers of two and three of the eight classes, in credit-aware WFQ mode only. The table mode is covered in simulation only. The read-tag proof covers the tag table and pending counts at four tags and eight registers.
- Mutant m06 is waived (equivalent by argument, not yet proved). Mutant m25 is equivalent.
- The reference model does not model translator caching, and the exp2 and reciprocal tables are computed in floating point by both the model and the NumPy check.
- From a random start state the block's outputs can be active at the first clock edge of the run while ``rst_ni`` is already low, because the internal reset can start asserted with no falling edge. The testbench skips that one edge in its reset check.
- ``CAPS`` values below a register group's size let a context that holds nothing still rename one instruction, so that it cannot stop for good.
- Each context holds at most 8 configuration instructions and scatters that have not committed.
- The architecture's register budget leaves out ALU temporaries, which hold registers until they commit, and its ALU budget is about 2.5 times too small for the kernel in the specification.
