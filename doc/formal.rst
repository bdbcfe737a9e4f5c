Formal proofs
=============

Two parts of the read path are proved with SymbiYosys, because random simulation reaches their corner cases too rarely: the scheduler and the reuse of read tags. Each proof instantiates the unit in a small environment module that drives its inputs from free variables, and binds a checker module into the unit. The proofs of the scheduler's byte-metered mode and of the read tags are k-induction of depth 2, so every property below holds in every reachable state, not only to a bounded depth. The scheduler's table mode is checked to a bounded depth, which its section states. Induction needs the property set to be inductive, so each checker also states the invariants of the unit's internal state that the properties rest on. These invariants are proved along with the rest.

The proof engines take a clocked assertion of one expression only. Every property is therefore written twice in its checker, as that expression for the proof and as concurrent SVA with implications for simulation. A short testbench per proof drives the same environment with random inputs, binds the same checker, and prints PASS when no property failed and enough interesting events were seen.

Scheduler
---------

The proof takes the small build (16 read tags, 8 classes, class queues of 16 bursts, 26-bit tags) and the scheduler as it is, with its pick and grant stages and the AR buffer. Its environment offers bursts to classes 0 to 2 only, so the other five queues stay empty and the finish-tag arithmetic concerns three classes. Tags are returned by a per-class model: a beat returns while its class owes beats, and a tag is freed once the beats still owed fit in the class's other tags. The classes together hold at most the 16 read tags, as the read-tag unit allows, and a tag is offered only while one is free. Commits, flushes, walks, ``ARREADY``, ``hold_i`` and register writes of weight, quota and credit are free.

The checker reads the scheduler's tags as they stand after a cancelled pick has given back its charge, since those are the tags the specification describes.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Property
     - Statement
   * - ``grant_within_credit``
     - The head burst of a granted class is within the rule of the specification (section Class queues and eligibility), recomputed from the register writes and the grants and returns seen at the ports.
   * - ``grant_within_quota``, ``grant_within_fabric_credit``
     - No grant takes a class past its quota of read tags or its credit of beats in flight, counted from the ports. A quota of 1 and a credit of one burst are among the values the environment writes.
   * - ``eligible_as_specified``, ``contend_as_specified``
     - The scheduler's eligibility equals that rule in every cycle, including the class of a waiting pick, which is judged on the burst behind its head unless the pick is cancelled. A class of weight 0 contends exactly when no weighted class is eligible, outside the cycle of a cancel, in which no pick is made.
   * - ``grant_takes_head``, ``grant_of_pick``
     - The granted burst is the live head of its class queue and was picked in the cycle before.
   * - ``pick_behind_grant``, ``pick_one_class``, ``waiting_class``
     - A pick names one class. A pick made while another waits for its grant comes in the cycle that grant is made, and the one-hot class that selects the second queue entry is that of the waiting pick.
   * - ``no_grant_on_hold``
     - Nothing is picked or granted while ``hold_i`` is high.
   * - ``grant_once``
     - The environment marks at most one accepted burst by its address. The marked burst is granted at most once, and never before it was accepted.
   * - ``tags_counted``, ``beats_counted``
     - The scheduler's tag and beat counters equal the grants less the returns, so they never wrap or go negative.
   * - ``restamp_on_return``
     - In the first eligible cycle after an ineligible one, the finish tag is the virtual time of the class's tier plus the cost of the burst the class is judged on.
   * - ``finish_near_vtime``
     - The finish tag of every eligible class lies between the virtual time and the virtual time plus the cost of the burst it is judged on.
   * - ``service_within_share``
     - From the cycle a class becomes eligible, the cost picked for it and not cancelled never exceeds the advance of the virtual time since then. A class that was blocked thus carries no service forward.
   * - ``pick_first_finish``, ``pick_least_ahead``
     - The picked class has the first finish tag among the contending classes under the ordering of the specification, ties to the lower class.

The invariants proved with them cover the queue pointers, the stale flags, the start tags against the checker's record of service, the tag grid, the environment's counters, and the pick in flight: its class is charged by exactly its cost, the virtual time of its tier sits at the new start tag, the other tier has not moved, and the service bound holds against the virtual time saved for a cancel (``pick_charged_in_flight``, ``share_within_restored``, ``saved_tags_on_grid``).

The restrictions of the proof are these:

- The proof is run twice. In the first run bursts go to classes 0 to 2 and weights are written as powers of two from 1 to 128, so every stride, and so every tag, is a multiple of 2^9. In the second run (``elk_qos_weights.sby``) bursts go to classes 0 and 1 only, and any weight from 0 to 255 is written, which covers every stride of the table and the classes of weight 0. With any weight and three classes the induction did not finish in 30 minutes.
- A weight is written only in a cycle in which its class is not eligible. A weight change of an eligible class moves its finish tag, which the specification allows and the proof does not cover.
- ``QOS_MODE`` stays 0 and the two-level tables are not written.
- Walks may take AR at any time, but the AR channel itself is not checked here.

Table mode is checked by a bounded run of 14 cycles from reset in the same environment. The mode is set in the first cycle after reset, and the free register writes then reach entries 0 to 3 of either table (any class of 0 to 2, weights 0 to 3) and ``QOS_HP_LIMIT``. The checker keeps its own copy of those entries. Every property above that does not concern finish tags is checked too.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Property
     - Statement
   * - ``table_high_limit``
     - A high-table pick while a class listed in the low table is eligible is made only if the high-table bytes granted since the last low-table grant are below ``QOS_HP_LIMIT * 4096``, or the limit is 255. With a limit of 0 there is no such pick.
   * - ``table_low_no_accrual``, ``table_high_no_accrual``
     - From the cycle a table loads its current entry, the bytes picked from it and not cancelled stay below the entry's weight times 64 plus one burst, however long its class was blocked before.

Planting the former rule that a high-priority count of zero always allows high-table service gave a counterexample of ``table_high_limit`` at step 7 of the bounded run.

The testbench runs 30,000 cycles with one reset in mid-traffic. Before the reset it runs byte-metered mode with any weight from 0 to 255, and small quotas and credits so that classes block and come back often. After it, it runs table mode with random entries and limits of 0, 1 and 255.

Read tags
---------

The proof takes ``elk_gather_tags`` and ``elk_gather_preg`` with a build package of its own: the small build with 4 read tags and 8 physical registers, which keeps the per-register counts small enough to state exactly. The environment grants the offered tag whenever it asks for one. Memory answers any granted tag in any order, the beats of one tag in order and with random errors. The unit registers each beat before it looks up the tag, and the environment's count of beats owed takes a registered beat as already sent. Zero and scale writes, commits and flushes are free. Only grants and releases reach the register counts, each grant with its own accept, so the pending bit of a register is set exactly while one of its bursts holds a tag.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Property
     - Statement
   * - ``tag_granted_free``
     - A granted tag is not in use: it owes no beat and has no drain read or register write in flight.
   * - ``tag_freed_done``
     - A tag is released only after all its beats arrived, with no drain read in flight, and with every kept beat drained unless the tag was discarded.
   * - ``beat_on_used_tag``, ``buffer_write_on_used_tag``
     - No R beat, and so no write of the read reorder buffer, meets a free tag.
   * - ``drain_to_pending``
     - Every drain write to the register file goes to a register whose pending bit is set.
   * - ``table_tracks_use``
     - The busy bits of the tag table equal the grants less the releases.

The invariants proved with them tie the received, issued and drained counts of each tag to the beats owed and to the drain stages, the register carried by each drain stage to its tag, and the register counts to the busy tags.

What is not proved: the address generator, the burst pool and the translator in front of the tags, tag counts of 16 and 64, and the data written. Planting a release that ignores the drained count, or one that ignores the arrived count, gave a counterexample within 6 cycles in a bounded run.

The testbench runs 30,000 cycles with 4 tags, one reset in mid-traffic and flushes in 3% of cycles. The register counts' own intake checks are turned off in it, because its environment skips the pushes and accepts that they expect.

FP32 adder
----------

The MAC array adds FP32 values with one two-path adder, split into two halves in the MAC package. ``fp32_add_prepare`` orders and aligns the operands and picks the path, and ``fp32_add_complete`` forms the far sums or the near shift and rounds. A value that is already final goes through the second half by way of ``fp32_add_known``. The lanes' accumulate adder and the score buffer's adders both use these halves, so one proof covers them all. Random tests reach few of the adder's rounding and cancellation cases, so the proof takes every operand pair.

The harness (``elk_fp32_add_fv``) has no state. Its two operands are free 32-bit inputs, and Yosys proves its assertions with a single SAT call after flattening, not with SymbiYosys. The reference is the earlier two-stage add of the lanes, kept unchanged in ``elk_fp32_ref_pkg`` beside the harness.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Property
     - Statement
   * - ``result == reference``
     - ``fp32_add_complete(fp32_add_prepare(a, b))`` equals the reference add of ``a`` and ``b`` for every pair of 32-bit operands, NaNs, infinities and zero exponents included.
   * - ``known == a_i``
     - ``fp32_add_complete(fp32_add_known(v))`` returns ``v`` unchanged for every 32-bit ``v``.

With the tie rule of the far path removed in a copy of ``fp32_add_complete``, the proof fails with a counterexample, and it also fails with the low fraction bit cleared in a copy of ``fp32_add_known``.

Running
-------

The commands below run from the repository root, because the proof scripts name their sources from there. A proof that ends in anything but PASS is a failure.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Command
     - Result and time
   * - ``sby -f dv/formal/elk_qos.sby -d build/formal/qos``
     - PASS, 8 minutes of solver time (48 minutes on a shared, loaded machine)
   * - ``sby -f dv/formal/elk_qos_weights.sby -d build/formal/qos_weights``
     - PASS, 10 minutes of solver time (43 minutes on the same machine)
   * - ``sby -f dv/formal/elk_qos_table.sby -d build/formal/qos_table``
     - PASS to depth 14, 5 minutes of solver time (17 minutes on the same machine)
   * - ``sby -f dv/formal/elk_gather.sby -d build/formal/gather``
     - PASS, under 10 seconds
   * - ``make formal-fp32_add``
     - PASS, 44 s and 91 MB
   * - the simulator on ``dv/formal/tb_qos_fv.f``, top ``tb_qos_fv``
     - PASS on seeds 1 to 3, 2 seconds each
   * - the simulator on ``dv/formal/tb_gather_fv.f``, top ``tb_gather_fv``
     - PASS on seeds 1 to 3, 2 seconds each

To check that the assumptions leave the proofs something to prove, we added an assertion that no grant ever happens, and one that no tag is ever released. Induction failed on both, and a bounded run reached a grant 4 cycles after reset.
