Known issues
============

This is the one list of failing tests, missed targets, features not yet built and weaknesses found by review or probing. Each line gives the reason. The failing tests among them are also named in ``dv/known_failures.txt``, which keeps them from failing ``make test``.

Failing tests and missed targets
--------------------------------

- ``top-large-attn_perf`` fails. The read-beat busy fraction is 0.49 against the 0.90 target (``make test``, test ``top-large-attn_perf``, 4,096 INT8 tokens, four contexts, latency 100 to 250 cycles). Probing shows the read path mostly idle: tags average 23 of 64 in use and class queues are nearly empty. The vector ALU limits the kernel. It runs about one instruction every 11 cycles because a consumer is released to the in-order ALU as soon as its producer issues and then blocks everything behind it, and the kernel needs about 120 ALU beats per 32-token block against the architecture's budget of 48. The ALU results also hold physical registers until they commit, so decode waits for a free register in 70% of cycles and each context keeps about 6 registers of gathers in flight instead of 17. A kernel that refills the KV groups earlier reached 0.60, and larger register and queue pools 0.63.
- Timing at 360 MHz is not met in synthesis. Synthesized alone at the slow corner (``make synth-units-large``), the scheduler misses the layout estimate by 397 ps (commit match to grant) and the register file by 209 ps (read addresses to ``cnt_rd_o``). Under an ideal clock the gather unit misses by 873 ps (R beat ID to the tag state), the scheduler by 440 ps, the register file by 277 ps, the front end by 226 ps, the translator by 213 ps, the scatter unit by 209 ps, the issue unit by 186 ps, the commit unit by 134 ps and the ALU by 122 ps. The MAC array alone was stopped for lack of memory. The failing paths and suggested RTL fixes are in the microarchitecture description, section Timing. ``make synth`` of the whole large build misses by 492 ps under an ideal clock (``m_axi_rid_i`` to the gather unit's tag state), with a layout estimate of +9.9 ps.
- ``make pnr`` fails on the small build at detailed routing. The router left 1,199 violations (535 metal spacing, 251 shorts and 302 end-of-line violations on M4, and 111 others on M4, M5 and V5) and some nets unrouted, so no final layout, extraction, sign-off slack or GDS exists. Every violation lies at the pin edges of the register-file macros. The macro placer packs the eight of them into three columns 0.7 um apart, so up to 636 M4 pins of a column face one 10 um channel (``make pnr``, 10 um halos, 45% utilization, about 110 minutes on 6 cores). Before routing the layout met timing at both corners, +6.8 ps setup and +6.2 ps hold with global-route parasitics, after 62,514 hold buffers. The clock tree's latency of 374 to 744 ps against the 139 ps minimum input delay calls for them. The earlier run with 2 um halos routed every net and left 229 violations at the same macros. We made one attempt at a new floorplan. A second did not fit in the time, because a layout takes about two hours here, so the next step is untried: place the register-file macros by hand (``MACRO_PLACEMENT_TCL``) one to a column along a die edge, pins toward the core, with a hard blockage in front of the pins. The small build is 1.17 million cells, far past the 40,000 cells at which the layout may be cut down.
- The routed netlist is not proved equal to its RTL, because routing did not finish. The synthesized netlist is checked instead (``make signoff-equiv-synth``, see the verification notes, section Netlist sign-off).
- Five cover points are missed in ``make coverage``: a full reorder buffer, an APB read of the scheduler registers, the scatter's strict-order mode, ALU output backpressure and all four register-file banks written in one cycle. The test plan's corner cases (an entry found invalid halfway through a gather, a one-token tail page, a flush with every tag outstanding, credits returning after thousands of cycles) are exercised by tests but have no cover property of their own.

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
- The testbench's start from a random initial state fails at the first clock under Verilator because an asynchronous reset that starts low has no falling edge, so coverage is taken from zero initial state.
- ``CAPS`` values below a register group's size let a context that holds nothing still rename one instruction, so that it cannot stop for good.
- Each context holds at most 8 configuration instructions and scatters that have not committed.
- The architecture's register budget leaves out ALU temporaries, which hold registers until they commit, and its ALU budget is about 2.5 times too small for the kernel in the specification.
