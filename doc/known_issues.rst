Known issues
============

This is the one list of failing tests, missed targets, features not yet built and weaknesses found by review or probing. Each line gives the reason. The failing tests among them are also named in ``dv/known_failures.txt``, which keeps them from failing ``make test``.

Failing tests and missed targets
--------------------------------

- ``commit_and_flush_same_cycle`` fails on both builds. Over 24 read-error latencies from 30 to 283 cycles no gather committed in its context's flush cycle. The commit unit never flushes a context in the cycle its commit event is on the outputs (microarchitecture, Traps and flushes), so the case cannot be reached at the top level. The gather unit testbench sets the cycle itself, and there the case and ``cmt_grant_same_cycle`` pass (``make unit-gather-large``, ``make unit-gather-small``).

Weaknesses and open points
--------------------------

- The large build meets 360 MHz by 15 ps by the layout estimate (``make synth``), and whole-block runs of nearly the same RTL have moved by up to 80 ps from one run to the next, so a small change elsewhere in the block can turn the estimate negative again. Under an ideal clock, which is information only, the scheduler's table (-268.2 ps), the front end's queue heads (-175.1 ps), the vector ALU (-146.1 ps), the gather unit's read tags (-139.4 ps), the MAC score buffer (-118.4 ps) and the scatter unit's lines (-24.1 ps) fail.
- Keeping the query in both lane layouts added 4,164 registers to every MAC lane (4,096 of query and 68 of query-load data), 66,624 in the large build and 33,040 in the small one. In ``make synth`` the sixteen large lanes are 2,332,672 cells and 327,918 um2, and the whole large build 3,438,584 cells, 615,613 registers and 512,633 um2. A ``QLOAD`` also takes ``8n`` steps of the array instead of ``4n``.
- A line that is taken closes every open line of its address, also one of another context, where the specification leaves the order between contexts free. Two contexts that write one line address in turn therefore lose some write combining.
- ``flush_store_read`` reaches a flush that withdraws a waiting store's register-file read only on some seeds, and not on seed 1 of the large build, which ``make test`` runs. Its hits come in rounds with a read error, none in a round with a bounds trap. The scatter unit test sets the case directly in both builds.
- The claim engine copies a frame one 64-byte line a read, with at most four reads in flight and at most one new read every 16 cycles, so a frame of 16 MiB takes millions of cycles, and every other ``CLAIM`` in the block waits for it (the specification, Shared pages).
- The block does not check that a sequence's K and V lie inside its frames, which the copy assumes (the specification, Shared pages, Rules for software).
- An error response on an update write of a ``CLAIM`` can leave a frame out of the free ring with no mapping, or a count one too high. Software finds such frames only by recounting the tables.
- ``claim_flush_older`` never reaches a flush by an older access's error while a ``CLAIM`` is running, because in this design the error reaches commit before the claim's first read is sent. The scatter unit test sets the case directly, and ``claim_errors`` covers a claim stopped by its own error.
- ``claim_fork`` uses 4 KiB pages with K and V in one place (``k_off`` and ``v_off`` both 0), to keep within the frame-layout rule, so its attention runs with K equal to V. Separate K and V are exercised only on the 16 KiB pages of ``claim_race``.
- The seven cover points of the claim paths that need two events in one cycle are reached only by directed cases (test plan, Copy-on-write claims, Same-cycle cases), not by the claim tests' own programs. The fence case and the ``FREE_HEAD`` case find their cycle by sweeping offsets, so a change of a few cycles in those paths can move it outside the sweep, which fails the case.
- Tree masks have had no whole-block synthesis, layout or netlist sign-off. The synthesis, layout and sign-off figures in the README are of the design before them (6eaa906).
- The mask reads of a masked ``QK`` counting in ``CNT_VRF_RD``, and masked and unmasked roots of two contexts in consecutive cycles, are checked only in the MAC unit test, not at the top level.
- A masked token's probability is +0 but still reaches ``PV``, so an infinite or NaN V element of a token that a row must not see makes that row NaN (the specification, Attention kernel, Tree masks).
- The claim model does not show that a discarded ``CLAIM`` must remove its sequence's translations, because it never runs a ``CLAIM`` again after a trap (see the protocol models document, Claim model).
- The two-path adders of the MAC lanes, with four near differences, their leading-zero counts and two far sums for every element, take about 276,000 of the 2,332,672 cells of the sixteen large lanes and a tenth of their area (``make synth``).
- The coverage build leaves the four functions of the MAC package's two-path FP32 adder out of line coverage (``dv/coverage.vlt``), because their line points in every element of every lane kept the MAC array's verilation busy for over 25 minutes. The package's other functions get no line points from Verilator in these builds either, so no line of the MAC package is counted in ``make coverage``. ``make formal-fp32_add`` proves the adder for every operand pair, and the other functions are checked only through the results of the unit and top-level tests.
- ``make elab`` prints one warning in each build, at the power unit's lane enable register, which feeds the boxed clock gate. It is a false alarm of the check (tools notes, Elaboration check).
- At a fixed read latency of 250 cycles the read-bandwidth run reaches 0.894 (``make top-large-attn_perf250``), which has no target of its own. About 60.7 of the 64 read tags are in use on average there, so read tags rather than registers limit it. The run at 100 to 250 cycles reaches 0.916 (``make top-large-attn_perf``). The testbench kernel's register cap of 12 was chosen from one seed of ``make top-large-attn_perf`` on an earlier design and has not been swept on the present one.
- The contexts waiting for registers queue in a line, and while its head holds the claim no other context takes registers, so a claim held by a context whose registers never come free stops the register allocations of the others (the specification, Register room).
- A register's reader count falls when the reading instruction completes, not after its last read of the register, so a register read early by a long instruction stays held until that instruction's last write. The register of a result also stays held until its instruction commits, which is later than the architecture requires (the specification, Departures from the architecture).
- After an imprecise bus error the registers named as destinations by instructions at or after the record's number are undefined, because their mappings may have committed ahead of the discarded results. Software must write them again before a restart reads them (the specification, Traps and restart).
- Register early release costs cells in rename and commit, in the reader counts with their registers of finished readers and in the sources kept in each reorder-buffer entry. Synthesized alone (``make synth-units-large`` run on the unit), rename is 57,410 cells in the large build, more than twice its size without early release. It meets the layout estimate by 9 ps and misses the ideal clock by 38.4 ps from ``flush_ctx_i`` into the counts. Large commit misses the ideal clock by 108.8 ps and small commit by 133.5 ps, and both meet the layout estimate.
- The sharing monitor of the testbench sees no register-file reads, so a register freed while an older reader still waits for it (review row R23) shows only in that reader's result. ``r23_squash_read_source`` therefore has the other contexts take and write freed registers within tens of cycles, while the readers wait hundreds more. The release tests also cannot see the stream slots, and place their cases for the slot depth of four in the package.
- A context whose oldest gather waits for room in a blocked class keeps the registers of everything younger until the class drains. With the reset caps of the small build the other context still gets the registers its words need and finishes (``room_blocked_class``). Software that blocks a class for long should lower the caps.
- The scatter merges one store group every 2 or 3 cycles.
- A line of a committed store may also wait for younger gathers of its context when both store generations are busy. The wait is bounded.
- An imprecise bus error in the middle of a ``PV`` or ``RESCALE`` leaves the accumulators partly updated. The specification tells software to rebuild them (Traps and restart), and the block keeps no copy to restore.
- The translator's next-line fetch stops at the last entry of the sequence, which the gather unit now sends with each request. The translator's unit test and the top-level AXI slave check every walk address against the end of its table.
- The formal proof of the scheduler's credit-aware WFQ mode covers three of the eight classes with weights that are powers of two from 1 to 128 (k-induction), and two classes with every weight (k-induction). Its table mode is proved to a depth of 14 cycles only. The read-tag proof covers the tag table and pending counts at four tags and eight registers. The scheduler's proofs take most of the time of ``make formal``.
- The tag pipeline model does not hold the R beat in a register before the tag lookup, as the read-tag unit now does (see the protocol models document, What the models leave out).
- A gather that leaves the gather unit while its pin record still holds an entry keeps that entry pinned until the next gather with the same number misses or looks the block up, or its context is flushed. This needs a fault before the gather's last pinned block. A gather of more than two blocks still has at most two entries pinned (the specification, Block-table translator).
- The row monitor of the ``rows_*`` tests cannot tell which context took a step of the MAC array that reads no KV group when two contexts have such a step next. It leaves the step open and drops the row times involved, so some distances near a ``RESCALE``, ``ACCCLR`` or ``ACCRD`` of two contexts at once go uncounted. Seeds 1 to 5 left 333 to 1,312 open steps a run on the large build and up to 667 on the small one (``make top-large-rows_pv``, ``make top-large-rows_lane`` and the same on the small build), and the points the tests require were still reached on every seed.
- A netlist run feeds the register monitor nothing, because the router leaves output bits that no unit reads without a driver (the number of a map commit among them). The smoke test on the netlist is therefore checked by its results against the model and by the AXI and lane-clock monitors, not by the register monitor.
- The reference model does not model translator caching, and the exp2 and reciprocal tables are computed in floating point by both the model and the NumPy check.
- From a random start state the block's outputs can be active at the first clock edge of the run while ``rst_ni`` is already low, because the internal reset can start asserted with no falling edge in simulation. The testbench skips that one edge in its reset check.
- Each context holds at most 8 configuration instructions and scatters that have not committed.
- The rename register and the reorder buffer's dispatch register keep the fields of all three issue queues side by side, so a gather still carries the 88-bit ring and a scatter the 84 bits of sequence and geometry. Only the issue queue entries keep the fields of one unit (see the microarchitecture, section Issue queues).
- The small build is 1,419,762 cells in the synthesis of the present layout (microarchitecture, Layout of the small build), and three fifths of its 281,517 registers are in the four MAC lanes (41,161 each), because the accumulator rows and the query stay in flops and the row stages add pipeline registers. The microarchitecture's Cell count and Timing sections list the units with the suggested changes.
- Mutants m25 and m40 are waived, which uses both of the waivers the rules allow, because their equivalence proofs gave no answer within 15 minutes. m25 narrows the cast of a one-bit push in the count of the MAC array's readout queue, and the sum widens it again with zeros. eqy proved the partition of the changed count (``rd_cnt_q``) and 24 others of 39, none unequal, but was still on that of the queue's register array when it was stopped (``dv/formal/elk_mac_out_m25.eqy``). m40 weakens a simulation-only check of rename that synthesis never reads, and the netlists that eqy reads for it differ only in their source attributes. Its proof had settled 80 of 107 partitions, none of them unequal, and was still running when it was stopped (``dv/formal/elk_rename_m40.eqy``). Another survivor needs a new test or a finished proof. The table holds 50 rows, of which 48 are killed and these 2 waived.
