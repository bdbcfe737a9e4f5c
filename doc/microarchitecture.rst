Microarchitecture
=================

Elkhorn-VPU is built from twelve units on one clock. The top, ``elk_vpu``, holds the unit instances, the reset synchronizer and the fan-in and fan-out of the AXI channels, and nothing else. Units talk through valid/ready channels and fixed-latency pipelines whose structs and enums live in ``elk_pkg`` and ``elk_mem_pkg``. Figures are for the large build unless the small build is named. What the ports and registers show is defined in the interface specification, and we refer to its sections by title rather than repeat them.

An instruction passes the units in this order.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Unit
     - Module
     - Work
   * - Front end
     - ``elk_frontend``
     - command queue, pick of one context a cycle, decode into the decode register
   * - Rename
     - ``elk_rename``
     - source and destination mapping, free list, rename register
   * - Commit
     - ``elk_commit``
     - reorder-buffer entry, dispatch register, completion, in-order commit per context, traps and flushes
   * - Issue
     - ``elk_issue``
     - load, store and arithmetic queues, scoreboard, one output register per execution port
   * - Gather
     - ``elk_gather``
     - translation, bursts, ordering probe, read tags, read reorder buffer, drain into the register file
   * - Translator
     - ``elk_xlate``
     - block-table line cache and walks
   * - QoS scheduler
     - ``elk_qos``
     - per-class burst queues, AR arbitration, read-tag grant
   * - Scatter
     - ``elk_scatter``
     - store buffer, ring addresses, combining lines, AW, W and B, fences
   * - Register file
     - ``elk_vrf``
     - four banks with per-bank read and write arbitration
   * - MAC array
     - ``elk_mac``
     - query and accumulator state of every context, QK and PV streams
   * - Vector ALU
     - ``elk_valu``
     - FP32 element operations, exp2, reciprocal, row reductions, conversions
   * - Power
     - ``elk_power``
     - lane-group clock enables, retention requests, Q-channel

The channels between the units are these.

.. list-table::
   :header-rows: 1
   :widths: 28 24 48

   * - Channel
     - From, to
     - Carries
   * - ``dec``
     - front end, rename
     - decoded instruction (``elk_dec_t``) with its configuration snapshot
   * - ``ren``
     - rename, commit
     - renamed uop (``elk_uop_t``)
   * - ``dsp``
     - commit, issue
     - uop with its reorder-buffer entry
   * - ``gi``, ``si``, ``mi``, ``ai``
     - issue, gather, scatter, MAC array, ALU
     - uops at the issue point
   * - ``cpl_load``, ``cpl_store``, ``cpl_mac``, ``cpl_alu``
     - execution units, commit
     - completion with trap cause and information
   * - ``rd_err``, ``wr_err``
     - gather and scatter, commit
     - AXI error responses with context and address
   * - ``cmt``, ``flush``, ``trap_rec``
     - commit, every unit
     - commit event, flush of one context, trap record for the front end
   * - ``cmt_inum``, ``safe_inum``
     - commit, issue
     - per context, the next number to commit and the oldest number that may still trap
   * - ``rob_room``, ``preg_room``, ``load_room``, ``store_room``, ``arith_room``, ``store_data_room``
     - commit, rename, issue and scatter, front end
     - room in each shared pool, per context
   * - ``class_room``
     - scheduler, issue
     - room in each class queue
   * - ``xl_req``, ``xl_rsp``, ``walk_done``
     - gather, translator
     - lookups and walk completions
   * - ``walk``, ``bq``
     - translator and gather, scheduler
     - walk requests and data bursts
   * - ``grant``, ``tag_free_id``, ``slot_ret``, ``beat_ret``
     - scheduler and gather
     - tag grants and the return of slot and fabric credits
   * - ``ord_g2s``, ``ord_s2g``
     - gather and scatter
     - ordering probe, read activity by store generation, busy lines, current generation
   * - ``gdat``
     - gather, issue
     - a gathered register has all its beats in the read reorder buffer
   * - ``vrf_clr``
     - issue, register file
     - written bits to clear for newly dispatched destinations
   * - ``preg_pending``
     - gather, rename
     - registers that queued or in-flight bursts still target
   * - ``idle``, ``quiesce``, ``lane_grp_req``, ``lane_grp_en``
     - units and power controller
     - idle state, command stop, lane-group requests and enables

Front end
---------

The front end takes words from the control core into one queue per context, picks one context a cycle, decodes the head word of that context and hands it to rename through the decode register. It runs at one instruction a cycle with no bubble when it switches contexts. It also holds the configuration copies of the contexts (``elk_cfg_state``), the APB register block (``elk_apb_regs``) and the counters (``elk_perf_counters``).

Command queues
~~~~~~~~~~~~~~

Each context has a flop queue of 16 words (``elk_frontend_fifo``). ``cmd_ready_o[c]`` is high when queue ``c`` has room, ``quiesce_i`` is low and the internal reset is released. The internal reset gates ready directly rather than through a flop, because words must be taken from the first edge after its release (see the specification, section Reset).

- A trapped context keeps ``cmd_ready_o`` high and drops the words it takes until it is resumed.
- A word taken in the cycle that flushes its context is dropped as well.
- Ready does not look at a pop in the same cycle, so a full queue stalls the port for one cycle even when its head leaves.

``cmdq_empty_o`` is high when all queues are empty and all words that the contexts have taken have committed or been discarded. We derive it from the instruction numbers, which also covers the decode and rename registers, since those report no idle state of their own.

Pick
~~~~

Every context has its own decoder working on its queue head. Decode therefore runs in parallel with the pick, and the pick only selects a finished result. A context is eligible when its queue holds a word, it is not trapped, no earlier word of it trapped at decode, it is not being flushed, and it has room:

- ``rob_room_i`` always,
- ``preg_room_i`` when the opcode writes a register group,
- ``load_room_i``, ``store_room_i`` or ``arith_room_i`` for the opcode's queue, and ``store_data_room_i`` as well for ``SCATTER``,
- a free entry in its pending-effect queue for configuration instructions and ``SCATTER``.

Room is judged from the opcode field alone, to keep the legality checks off the pick path. A word that later decodes as illegal may have waited for room it does not need, which costs time only. We ask for ``preg_room_i`` only where registers are allocated, so that configuration instructions, scatters and fences are not held behind gathers that fill the register pool.

The pick is round-robin from the context after the last one picked. The decode register loads whenever it is empty, is taken by rename in the same cycle, or holds an instruction of the context being flushed. A flush of the context in the register withdraws ``dec_valid_o`` in the flush cycle. Once a word decodes with a trap, its context is not picked again until its flush. Its younger words would only be discarded, and holding them back keeps them out of the shared pools.

Decode
~~~~~~

The decoder checks every rule of the specification, section Instruction encoding, against the speculative configuration of its context. Decode also finds ring misalignment. A ``SCATTER`` that passes the encoding checks traps with ``TRAP_RING`` if its ring fails the alignment rules, so an illegal encoding takes priority over a misaligned ring. A word that traps leaves decode with ``queue = Q_NONE``, ``is_mac = 0`` and all register groups invalid. ``is_mac`` is set for the six MAC opcodes, ``ACCCLR`` included.

The register fields go to the group slots of ``elk_dec_t`` as below. Slots that an instruction does not use are all zero.

.. list-table::
   :header-rows: 1

   * - Opcode
     - ``src_a``
     - ``src_b``
     - ``src_c``
     - ``dst``
   * - ``GATHER``, ``LOAD``
     -
     -
     -
     - ``vd``, n
   * - ``SGATHER``
     -
     -
     -
     - ``vd``, 1
   * - ``SCATTER``
     - ``vs1``, 1
     -
     -
     -
   * - ``QLOAD``
     - ``vs1``, n
     -
     -
     -
   * - ``QK``
     - ``vs1``, n
     -
     - ``vs3`` in INT8
     - ``vd``, 1
   * - ``PV``
     - ``vs1``, n
     - ``vs2``, 1
     - ``vs3`` in INT8
     -
   * - ``RESCALE``
     -
     - ``vs2``, 1
     -
     -
   * - ``ACCRD``
     -
     -
     -
     - ``vd``, n
   * - ``VADD``, ``VMUL``, ``VMAX``
     - ``vs1``, n
     - ``vs2``, n
     -
     - ``vd``, n
   * - ``VADDR``, ``VMULR``, ``VMAXR``, ``EXP2``
     - ``vs1``, n
     - ``vs2``, 1
     -
     - ``vd``, n
   * - other ALU opcodes
     - ``vs1``, n
     -
     -
     - ``vd``, n
   * - configuration, ``FENCE``, ``ACCCLR``
     -
     -
     -
     -

The ring number for a ring-misalignment record is ``word[35:34]``. Commit takes it from ``dec.word``, because ``elk_dec_t`` has no information field. The configuration snapshot ``dec.cfg`` is the speculative configuration before the instruction. Its ring field is the ring named by ``word[35:34]``, with the write pointer before the store. It is filled for all opcodes, and only scatters use it.

Instruction numbers are kept per context and given at decode rather than at the queue. Because the queue is in order and a flush empties it, a word gets the same number it would have got on entry, and the queue stays 64 bits wide. A flush reloads the counter from ``trap_rec_i.inum``, which commit sends in the flush cycle. Without a trap record in that cycle the counter takes the number after the last commit of the context, which is the same value.

Configuration copies
~~~~~~~~~~~~~~~~~~~~

``elk_cfg_state`` keeps a speculative and a committed copy of each context's configuration: ``vl``, ``fmt``, sequence, geometry, QoS class, four rings with their write pointers, and the query and accumulator formats. Both copies use the same update function.

- The speculative copy changes when a word without a trap leaves decode. ``SCATTER`` advances its ring pointer by ``vl << es`` modulo the size with one add and one compare, which is enough because a scatter that passed the ring checks has a pointer below the size and no more bytes than the size.
- Commit reports only the opcode of what it commits. Each context therefore keeps a queue of 8 pending effects, holding ``word[57:0]`` of each configuration instruction and scatter in decode order. A commit of one of these opcodes pops the head and applies it to the committed copy.
- A committed scatter advances the committed pointer by the committed ``vl``. Since commit is in order, that is the ``vl`` in force at its decode.
- ``QLOAD`` and ``ACCCLR`` need no entry, because the committed ``fmt`` at their commit is the format they were decoded under.
- A flush copies the committed copy, after any commit of the same cycle, into the speculative copy and empties the pending-effect queue.

A context with 8 configuration instructions or scatters in flight waits at the pick until one of them commits.

Traps and resume
~~~~~~~~~~~~~~~~

A flush of context ``c`` empties its queue, withdraws its word from the decode register, restores its configuration and sets its trapped state. The trap record is written from ``trap_rec_i`` only when the context holds no record, so a second trap before resume is not recorded. ``irq_o`` is registered and rises in the cycle after the record is written.

``resume_o`` pulses in the cycle in which the ``RESUME`` access completes, and the record and the trapped state are clear from the next cycle. A word offered while ``resume_o`` is high is still dropped.

Register block and counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The register map is given in the specification, section Registers. ``elk_apb_regs`` answers with one wait state. In the first access cycle (``PSEL`` and ``PENABLE`` high) a write is applied and the read data and error are registered, and ``PREADY`` is high in the second. Write pulses (``resume_o``, ``xl_inv_valid_o``, counter clear) are high in that second cycle.

An access to the QoS window (0x0400 to 0x13ff) takes two wait states. The request is registered and sent on ``qos_reg_req_o`` for one cycle with ``addr = paddr - 0x0400``, the scheduler returns ``qos_reg_rdata_i`` in the next cycle, and ``PRDATA`` takes it directly in the cycle ``PREADY`` is high. The window never answers ``PSLVERR``. A misaligned address, and ``CAPS``, ``TRAP`` and ``CNT_COMMITS`` of a context that the build does not have, answer ``PSLVERR`` as an unlisted address does. APB never stalls the instruction path.

``elk_perf_counters`` holds 7 + contexts + 8 counters of 64 bits, each with its own full-width adder. The counter clear zeroes all counters in the cycle the ``CTRL`` access completes. A read of a low word latches that counter's high word together with the counter's index. A read of a high word returns the latched value when the index matches, and the live high word otherwise. A high word read alone is therefore still meaningful.

.. list-table::
   :header-rows: 1

   * - Counter
     - Event input
     - Source
   * - ``CNT_RBEATS``, ``CNT_CLASS[k]``
     - ``cnt_rbeat_i``, ``cnt_rbeat_class_i``
     - ``beat_ret`` of the gather unit, one per beat received, discarded or not
   * - ``CNT_RBUSY``
     - ``cnt_rbusy_i``
     - ``m_axi_rvalid_i``
   * - ``CNT_MACS``
     - ``cnt_macs_i``
     - MAC array, MACs performed in the cycle
   * - ``CNT_VRF_RD``
     - ``cnt_vrf_rd_i``
     - register file, reads granted in the cycle
   * - ``CNT_WALKS``
     - ``cnt_walk_i``
     - translator, walk accepted on AR
   * - ``CNT_XL_STALL``
     - ``cnt_xl_stall_i``
     - gather unit, some gather waits for a walk
   * - ``CNT_COMMITS[c]``
     - ``cmt_valid_i``
     - commit, with ``cmt_i.ctx = c``

Rename
------

Rename (``elk_rename``) keeps a speculative and a committed map of 32 entries for each context, in flops, and resets both to ``32c + r``. In one cycle one instruction reads up to nine source registers and four previous destinations from the speculative map of its context, takes up to four new registers from the free list, writes them into the speculative map, and is registered for commit. Sources read the map before the instruction's destinations are written, and a source that is also a destination gets its previous mapping. The next instruction of the context reads the updated map from the flops, so no bypass is needed.

Free list
~~~~~~~~~

``elk_preg_free_list`` keeps four state bits per physical register, of which at most one is set:

- free, on the free vector,
- candidate, held in one of four allocation slots,
- speculative, allocated to an uncommitted instruction, with the owning context,
- deferred, released while ``preg_pending_i`` was high.

The 32 registers of each committed map have none of these bits. The four slots hold registers ready for allocation, and an instruction takes its destinations from them. Each cycle the slots are compacted after the allocation and refilled from the free vector with the two lowest and the two highest free registers, found by ``x & -x`` on the vector and on its reverse. Two find-first stages in series give four distinct registers, since a high pick counts only above the second low pick. When fewer than four registers are free, refills come one or two at a time. Because the refill reads the registered free vector, a register released in one cycle can be allocated two cycles later at the earliest.

Commit clears the speculative bit of ``cmt_i.pdst`` and releases ``cmt_i.pold``. A flush releases the speculative registers owned by the context, after the commit of the same cycle. This covers the registers of instructions in the rename register, in commit's pipeline and in the reorder buffer alike. A released register whose pending bit is high becomes deferred, and a deferred register goes to the free vector in the cycle after its pending bit is seen low. The pending bit comes from the gather unit and keeps a register that a committed gather's burst still targets off the free list (see Gather unit, Register counts).

Caps and room
~~~~~~~~~~~~~

Rename counts, per context, the registers renamed and not yet committed. An instruction that needs ``k`` registers is taken when the count plus ``k`` is at most ``CAPS[c]`` bits 23:16, or when the count is zero. The second condition lets a context with a cap below four rename one group at a time instead of stopping for good. For each context we register whether a group of 1, 2, 3 or 4 registers fits, computed from the next count and the cap, so the ready path holds no adder. A ``CAPS`` write therefore reaches rename one cycle after the register changes. An instruction also needs ``k`` filled slots, and the rename register must be free.

``preg_room_o[c]`` is high when all four slots are filled and the context can take ``ROOM_MARGIN`` (4) more registers under its cap, or holds none.

Flush
~~~~~

A flush of context ``c`` copies its committed map, after any commit of the same cycle, into its speculative map, releases its speculative registers, zeroes its count and withdraws its instruction from the rename register in the flush cycle. An instruction of ``c`` offered on ``dec`` in that cycle is not taken.

The assertions of the unit state its invariants: no mapped register is free or deferred, the four sets are disjoint and together with ``32 * contexts`` committed mappings account for all physical registers, ``cmt_i.pold`` equals the committed entry it replaces, and the per-context count equals the speculative registers the context owns.

Reorder buffer and commit
-------------------------

Commit (``elk_commit``) allocates the reorder-buffer entry of each renamed instruction, forwards the instruction to issue, collects completions, commits in order per context and sequences traps and flushes.

Entries
~~~~~~~

The reorder buffer has 64 entries in flops, shared by all contexts.

- Free entries are a 64-bit vector. Allocation takes the lowest free entry with a priority encoder, one instruction a cycle.
- Each context keeps its own age order as a linked list through a next pointer per entry, with a head, a tail and a count per context. The list costs 64 pointers of six bits, where a FIFO of entry numbers per context would cost four times as much.
- An entry holds the context, the low six bits of the instruction number, the opcode, the destination group, ``pdst`` and ``pold``, the status bits busy, done and hazard, the trap cause and a 16-bit information word. A precise trap never carries more than 16 bits of information (``t0`` is the widest), so the upper bits of ``cpl.info`` are not stored.
- The full instruction number is not stored. Entries of a context hold consecutive numbers starting at ``cmt_inum``. The head's number is ``cmt_inum``, and an entry's age is its low bits minus those of ``cmt_inum``. Assertions check both.

Allocation and dispatch
~~~~~~~~~~~~~~~~~~~~~~~

A renamed uop is accepted when an entry is free and, unless it is complete at allocation, the dispatch register can take it. The dispatch register is the single output register towards issue, and ``ren_ready`` sees the issue queues only through ``dsp_ready``.

- An instruction with ``dec.queue`` equal to ``Q_NONE`` is complete at allocation with ``dec.trap`` as its trap, and is not forwarded. For a ring misalignment found at decode the information word is the ring number from word bits 35:34.
- The per-context cap (``cap_rob``) is enforced only through ``rob_room``. ``rob_room[c]`` is high when the context holds at least ``ROOM_MARGIN`` fewer entries than its cap and at least ``ROOM_MARGIN`` entries are free. Ready refuses only when no entry is free, so a context can exceed its cap by the few words already past the front end.
- A word of a context that has a trap pending or recorded is accepted and dropped. Such words exist only between the trap and its flush, and the flush removes them everywhere else in the same cycle.

Completion and commit
~~~~~~~~~~~~~~~~~~~~~

The four completion ports (load, store, MAC and ALU) write done, trap and information of their entries in the same cycle. An entry is marked hazard at allocation if it may still trap (a decode trap, or any load-queue instruction), and the hazard is cleared by a completion without a trap.

Each cycle the head of every context that is not trapped is examined. Among the contexts whose head is done without a trap, one is picked round-robin, starting after the context that committed last. Its entry returns to the free list and its head advances at the same edge. The commit event is registered, and ``cmt_valid`` and ``cmt`` appear in the next cycle. ``cmt_inum`` of the context advances at that same edge and already counts the instruction shown on ``cmt``.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - completion presented
     - t
   * - earliest commit event of that instruction
     - t + 2
   * - instruction complete at allocation (handshake on ``ren``)
     - allocation + 2
   * - entry free for reallocation
     - the cycle its commit event is shown

Safe instruction number
~~~~~~~~~~~~~~~~~~~~~~~

Instructions that change MAC lane state (``QLOAD``, ``PV``, ``RESCALE``, ``ACCCLR``) may start only when no older instruction of their context can still trap. The contract allows ``safe_inum`` to equal ``cmt_inum``, which would make each such instruction wait until it is the oldest of its context. We drive a tighter value instead. ``safe_inum`` is ``cmt_inum`` plus the distance from the head to the oldest hazard entry of the context, or plus the context's entry count when it holds no hazard.

For each context a minimum tree over the 64 entries finds that entry. Its key is the entry's six number bits with a wrap bit above them (set when the bits are below those of ``cmt_inum``), so no per-entry subtraction is needed, and one subtraction after the tree gives the distance. Only gathers and decode traps can trap after dispatch, since ring misalignment is found at decode. A lane-state instruction can therefore start as soon as every older gather of its context has completed. The value is registered and lags the entries by a cycle. This is safe because between flushes it can only grow, and a flush sets it to the trapping number directly. An assertion checks that a completion with a trap arrives only for a hazard entry, because a trap from an instruction that was not expected to trap would break lane-state precision.

Traps and flushes
~~~~~~~~~~~~~~~~~

Each context has a trapped bit, a pending bit and a trap record. The trapped bit stops commits of the context and is held until resume. The pending bit means the flush has not been sent yet.

- A precise trap is detected when the context's head is done with a trap. The head is not committed. The record takes the cause and information from the entry, the head's number (``cmt_inum``) and imprecise 0.
- A bus error (``rd_err`` or ``wr_err``) is taken in the cycle it arrives. The record takes ``TRAP_BUS``, imprecise 1, the error's address as information, and the number of the oldest uncommitted instruction. If the same context commits in that cycle, the number counts that commit, because its event is already on its way to the outputs.
- A context that is already trapped ignores further traps. Both detections set trapped and pending.
- The flush is sent from the pending bits, in the next cycle at the earliest. ``flush_valid``, ``flush_ctx``, ``trap_valid``, ``trap_ctx`` and ``trap_rec`` are driven together for one cycle. In that cycle all entries of the context are freed, its count is cleared, the dispatch register drops a uop of the context, and ``cmt_inum`` and ``safe_inum`` of the context are set to the record's number.
- ``resume`` clears the trapped bit. It is ignored while the flush is still pending, because the front end has not received the record yet.

When events meet, commit follows these rules:

- A bus error and a precise trap of one context in the same cycle record the bus error. Its record still names the oldest uncommitted instruction, which is the trapping one, so software restarts at the same place and the error is not lost.
- A read and a write error of one context in the same cycle record the read error.
- A bus error in the same cycle as the resume of its context is recorded as a new trap.
- Only one flush is sent per cycle. Pending contexts are served round-robin, starting after the context flushed last.
- A context whose commit event is on the outputs in a cycle is not flushed in that cycle, so no unit ever sees ``cmt`` and ``flush`` of one context together. This arises only for a bus error that arrives in the cycle a commit of its context is decided.

.. list-table::
   :header-rows: 1

   * - Trap
     - Flush cycle
   * - precise, head done and oldest from cycle D
     - D + 1 to D + ``NUM_CTX``
   * - bus error arriving in cycle E
     - E + 1 to E + ``NUM_CTX`` + 1

A bus error is imprecise by nature. A lane-state instruction that ``safe_inum`` had already let start is discarded by the flush like any other uncommitted instruction, but its effect on the lane state is not undone.

Issue queues and scoreboard
---------------------------

Issue (``elk_issue``) holds uops in three queues until their operands and ordering rules let them go, and keeps the register scoreboard. The load, store and arithmetic queues are instances of one module, ``elk_issue_queue``, each with ``IQ_DEPTH`` (16) entries in flops. A queue takes at most one dispatched uop a cycle into its lowest free entry, and its parameters select the ports and rules.

.. list-table::
   :header-rows: 1

   * - Queue
     - Ports
     - Sources checked
     - Ordering and other rules
   * - load
     - ``gi``
     - none
     - ``GATHER`` and ``LOAD`` wait for older stores to commit and need ``class_room`` of ``cfg.qos_class``
   * - store
     - ``si``
     - ``src_a``, one register
     - every entry of a context in program order (``SCATTER`` and ``FENCE``)
   * - arithmetic
     - ``ai`` (``is_mac`` 0), ``mi`` (``is_mac`` 1)
     - ``src_a`` and ``src_b`` groups, ``src_c``
     - MAC entries of a context in program order, and ``QLOAD``, ``PV``, ``RESCALE`` and ``ACCCLR`` wait for ``safe_inum``

Each port has an output register. In every cycle in which that register is empty or being taken, the oldest ready entry for the port moves into it and leaves the queue. This is the issue point. The scoreboard is updated there, and the uop offered to the unit never changes while it waits for ready, as the handshake rules require. A flush drops the queue entries of the context and a uop of the context in an output register, whose valid falls in the flush cycle itself. ``iq_empty`` is high when all queues and output registers are empty.

Class room is sampled when a ``GATHER`` or ``LOAD`` moves into the ``gi`` register, not when the gather unit takes it. The room margin of the class queues must therefore cover a gather waiting in that register as well as one being cut into bursts.

Room is reported per context and queue as for the reorder buffer. A context has room when it holds at least ``ROOM_MARGIN`` entries fewer than ``cap_iq`` and the queue has ``ROOM_MARGIN`` entries free. ``dsp_ready`` refuses only when the target queue is full.

Age matrix
~~~~~~~~~~

Each queue keeps a 16 by 16 matrix of bits, where bit [j][i] means entry j is older than entry i. On insertion into entry k, row k is cleared and column k is set for each valid entry. For each port, entry i is selected when it requests the port and no requesting entry is older. Age is dispatch order, which is program order within a context and gives the oldest-first choice across contexts.

The ordering rules use the same matrix. An entry under a program-order rule (all store-queue entries, and the MAC entries of the arithmetic queue) requests only when no older valid entry of its context under the same rule remains in the queue, whether or not that entry is ready. An entry that has moved into the output register has left the queue, and the register delivers in order.

Store rule
~~~~~~~~~~

Numbers in the queues are compared in eight bits. A uop in a queue is in the reorder buffer, and its number therefore lies within 64 of ``cmt_inum`` of its context, as does ``safe_inum``. The store rule records, per context, the number of the youngest ``SCATTER`` dispatched. A ``GATHER`` or ``LOAD`` dispatched while that store is uncommitted (checked at dispatch with full 32-bit numbers) keeps its low eight bits and a wait bit. The bit clears once ``cmt_inum`` passes the store. Since ``cmt_inum`` moves by at most one a cycle, the eight-bit difference cannot skip the crossing. A flush clears the context's store record, since all uncommitted stores of the context are squashed. Without that, a gather after a restart would wait for a number that only younger instructions can reach.

Scoreboard
~~~~~~~~~~

The scoreboard has one ready bit per physical register, all set at reset. Registers mapped at reset are therefore ready, and free registers are never read before they are written. Chaining at element-group granularity is left to the written bits of the register file (see Register file), which hold each read until its group has been written.

- Dispatch clears the bits of every ``pdst`` of the uop (``dst.n`` registers) and sends the same registers to the register file on ``vrf_clr`` one cycle later, which clears their written bits.
- Moving an ALU or MAC producer into its output register sets its ``pdst`` bits in the next cycle. A consumer may then issue at once.
- ``gdat_valid`` sets the bit of ``gdat_preg`` for gathered registers. ``SGATHER`` and ``LOAD`` destinations rely on the gather unit pulsing ``gdat`` as well.
- A clear and a set of one register in the same cycle leave it clear. This cannot happen in correct operation, because a register is reallocated only after its previous producer has committed.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Producer dispatched in cycle t, its consumer in t + 1
   * - t
     - producer dispatched, scoreboard bits cleared
   * - t + 1
     - ``vrf_clr`` reaches the register file, producer selected into its output register
   * - t + 2
     - written bits clear, scoreboard bits set, consumer selected
   * - t + 3
     - consumer offered to its unit, earliest read of the register

The readiness of an entry reads its source bits from the scoreboard register directly, nine 160-to-1 selections per arithmetic entry and one per store entry. We chose this over tag broadcast because it has no race at dispatch and is of similar size at these depths.

Gather unit
-----------

The gather unit (``elk_gather``) is a pipeline of five parts: intake and translation (``elk_gather_xlt``), burst generation (``elk_gather_agen``), the burst pool with the ordering probe (``elk_gather_pool``), the read tags with the read reorder buffer and its drain (``elk_gather_tags``), and the per-register burst counts (``elk_gather_preg``). It talks to the scatter unit only through the types of ``elk_mem_pkg``.

Intake and translation
~~~~~~~~~~~~~~~~~~~~~~

- ``gi`` takes one uop a cycle whenever the translation stage is free or leaving. The stage holds one gather. ``gi_ready_o`` is low in reset and in the first cycle after it.
- A ``GATHER`` or ``SGATHER`` with ``t0 + nt`` above the sequence length is completed with ``TRAP_BOUNDS`` (information ``t0``) and is never translated.
- The stage sends one ``xl_req`` a cycle for each logical block from ``t0 >> 4`` to ``(t0 + nt - 1) >> 4``. Responses are matched to requests in order, since the translator answers a fixed time after each request. A request once offered is held until it is taken.
- The first response that is not a hit stops the requests. A fault then completes the gather with ``TRAP_BT_FAULT`` and the number of that block, which is the lowest faulting block because every lower block hit.
- A miss parks the whole gather in a parking buffer of four entries, with the walk number. A parked gather becomes ready when ``walk_done`` names its walk, or when that walk finished in the two cycles before the miss response arrived (a miss that joined a walk about to end). A ready parked gather takes the translation stage ahead of new uops and translates all its blocks again. If the parking buffer is full, the gather waits for its walk in the translation stage, which then stops intake.
- ``LOAD`` is not translated. Its address is bits 33:0 of the word times 64.
- ``cnt_xl_stall_o`` is high in a cycle in which some gather waits for a walk, parked and not ready or waiting in the stage.

The parking buffer is a departure from the architecture, which parks a gather that misses in the load queue. The load queue has already handed the gather over by then, and keeping it in the gather unit needs no return path into the issue logic. Other gathers keep going while up to four wait for walks.

The stage takes one gather at a time. With a translator that answers in one cycle, a gather of one block leaves the stage three cycles after it enters and a gather of two blocks four cycles after. That keeps up with one beat a cycle only because each gather reads at least four beats.

Burst generation
~~~~~~~~~~~~~~~~

- The stage walks the destination group one element group at a time from group 0. Token ``j`` of the range fills group bytes from ``j * token_bytes``. The frame shift and the K or V offset are added once per block when its translation returns, and the token address follows the formula in the specification, section Memory.
- A burst ends at the end of the register, the end of the logical block, a 4 KiB boundary or the last token, whichever comes first. A burst therefore has one to four beats, and a register whose tokens straddle two pages takes two bursts. A ``LOAD`` burst ends at the register or a 4 KiB boundary.
- Groups past the last token are written as zero through the drain's write port, one a cycle. ``SGATHER`` writes its four groups the same way, with BF16 element ``i`` set to the K or V scale of block ``(t0 + i) >> 4`` and elements from ``nt`` on zero.
- Every burst carries ctx, rob, the committed bit, the class (``cfg.qos_class``), address, beats, register and first group. The committed bit is always 0 here, since a gather commits only after all its bursts are taken.
- Completion goes through a table of four entries. An entry completes when all bursts of the gather have been taken on ``bq`` and generation finished at least three cycles earlier. The delay lets the last zero or scale write leave the drain pipeline first, so a flush can never stop a write of a gather that has completed. A trapping gather completes at once.

Burst pool and ordering probe
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The pool has four slots. A new burst is probed (``probe_valid``, ctx, address, beats) when its context has no committed store whose bytes are still moving into the combining lines (``merge_busy``). The scatter unit answers in the next cycle with the lines of the same context that overlap the burst, and closes those that are open.
- A burst whose lines are all acknowledged is offered on ``bq``. Otherwise it waits in its slot and drops each line from its wait mask as soon as ``lines_busy`` shows the line free.
- ``bq`` offers the lowest ready slot and locks it until it is taken, which keeps the payload stable. An offer stays up in the cycle of a flush of its context, in which the scheduler drops the burst if it takes it, and is withdrawn in the next cycle because the flush has freed its slot.
- A burst that waits for store lines keeps its slot and the other bursts pass it. Address generation stalls only when all four slots hold bursts that wait.

The wait is bounded. A line that a burst waits for is closed by the probe, and it is written as soon as older writes to the same line address are acknowledged and the reads of older gathers of its context have drained. Neither depends on a burst still in the pool, and a wait therefore ends after those reads drain and one AXI write round trip. A probe is held while ``merge_busy`` is high, which lasts for the merge of at most eight committed stores.

Read tags and the read reorder buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A read tag is also a slot of four beats in the read reorder buffer (``elk_ram_1r1w``, 256 rows of 512 bits, 64 rows of 128 bits in the small build).

- ``tag_free_id_o`` is the lowest free tag, taken from the registered busy bits. A tag granted in one cycle is no longer offered in the next. ``tag_avail_o`` is low in reset.
- On ``grant_valid`` the tag table takes register, group, beats, ctx, rob, class, address and the committed bit (the burst's bit, or a commit of the same ctx and rob in that cycle). A grant in the cycle of a flush of its uncommitted context is marked discard at once.
- Beat ``i`` of a tag is written to row ``4 * tag + i`` in the cycle it arrives. A beat of a discarded tag is counted and not written. ``beat_ret`` returns one fabric credit for each beat received, discarded or not.
- An R beat with ``RRESP[1]`` set reports ``rd_err`` one cycle later with the tag's context and the burst address, unless the tag is discarded. Its data is drained like any other beat.
- ``RREADY`` is a register that rises one cycle after reset ends and stays high.

The drain picks, round-robin, a tag with a received beat that is not yet drained and not discarded. It reads the row in the next cycle and writes the register file two cycles after the read. The pick uses only registered state, to keep it off the critical path. A commit or flush therefore reaches the drain through the kill checks of the later stages. Zero and scale writes share the port and alternate with the drain when both wait. A write is dropped if its tag has been discarded by then, or if a flush of its uncommitted context comes in the cycle of the write.

A tag is freed when every beat has arrived and every beat has drained (or the tag is discarded), with no drain read of it in flight. At most one tag is freed a cycle, lowest first, with one ``slot_ret`` for its class. The tag's register write has left the unit by then.

Register counts
~~~~~~~~~~~~~~~

- Each physical register keeps its gather's ctx, rob, committed bit and store generation, and three counts of at most four: bursts queued in the scheduler, bursts on a tag, and bursts generated whose last beat has not arrived.
- ``preg_pending_o[p]`` is high while the queued or tag count is nonzero.
- ``gdat`` is pulsed once per register, one register a cycle, when generation has passed the register and all its generated bursts have all their beats in the buffer. A register with only zero groups, or an ``SGATHER`` register, is pulsed once its writes are scheduled, and the written bits of the register file hold readers until they land.
- A flush makes the registers of uncommitted gathers of the context dead. Their queued count goes to zero, since the scheduler removes the same bursts, and they get no ``gdat``. Their tags drain as discards, and their pending bit falls when the last tag is freed.
- Commits of ``GATHER``, ``LOAD`` and ``SGATHER`` set the committed bit of the tags and registers with the same ctx and rob. A commit and a flush of one context in the same cycle keep the committing gather.

Block-table translator
----------------------

The translator (``elk_xlate``) caches block-table entries for the gather unit and walks the block table on a miss. Its lookup results, walk choice, next-line fetch, replacement and invalidate rules are visible at the ports and are given in the specification, section Block-table translator. Here we describe how it is built.

The architecture asks for 64 separately tagged entries. We keep them as 8 lines of 8 entries instead, because a walk always brings in a whole 64-byte line of the table. A line is tagged by the sequence id and ``b >> 3``, and any line can hold any tag. All lines are flops.

.. list-table::
   :header-rows: 1

   * - State
     - Contents
   * - line, 8 of them
     - valid, fresh (not yet hit since install), sequence id, line index, 8 entries of fault flag, frame number, K scale and V scale
   * - replacement
     - 7-bit tree pseudo-LRU
   * - walk slot, 4 of them
     - state (``WALK_FREE``, ``WALK_ISSUE``, ``WALK_DATA``, ``WALK_FINISH``), sequence id, line index, address, cancelled and error flags, beat count, a 64-byte line buffer, and an age row against the other slots
   * - AR order
     - FIFO of walk numbers, so walks go to the scheduler in the order they start

A lookup compares the line tags in the cycle the request is taken and registers the response for the next cycle. A miss joins a walk or allocates a slot in the same cycle, and the fresh bit of a line triggers the next-line fetch on its first hit. R beats with an ``RID`` at or above ``WALK_ID_BASE`` go to the translator and fill the walk's line buffer. The last beat installs the line unless the walk has been cancelled, the slot moves to ``WALK_FINISH``, and ``walk_done`` follows. An invalidate compares the sequence id against all 8 line tags and all 4 walk slots in one cycle.

The architecture lets the next-line fetch take any free walk. We start it only when at least two walks are free, so that it never takes the last free walk from a demand miss. ``req_ready_o`` and ``rready_o`` rise one cycle after reset.

Memory QoS scheduler
--------------------

The scheduler (``elk_qos``) decides which queued burst goes on AR next. Its registers, eligibility, both arbitration modes and the AR fields are specified in the specification, section Memory QoS, and this section gives only its structure. A grant is decided in one cycle from registered state and loads the AR register.

.. list-table::
   :header-rows: 1

   * - Part
     - Module
     - Contents
   * - class queues
     - ``elk_qos_queue``, one per class
     - 16 bursts each, with ``class_room`` when 8 are free (the bursts of one four-register gather), commit marking and flush removal matched by ctx and rob
   * - strides
     - ``elk_qos_stride_rom``
     - constant table generated by ``rtl/qos/gen_stride_table.py``, read when a weight is written, so the grant path has no divider
   * - credits
     - ``elk_qos``
     - per class, tags held (``slot_ret`` returns one) and beats in flight (``beat_ret`` returns one)
   * - WFQ tags
     - ``elk_qos``
     - virtual time, start tag and stale flag per class, 26 bits
   * - table mode
     - ``elk_qos_table``
     - high and low tables of 64 entries, current entry and bytes left of each level, next-entry search, high-priority byte count
   * - AR register
     - ``elk_qos``
     - ``ARID``, ``ARADDR``, ``ARLEN`` and ``ARQOS`` of a walk or a granted burst

In byte-metered mode every eligible class computes its finish tag each cycle. The cost of a head burst of one to four beats is the stride shifted and added, with no multiplier. The winner is picked by a matrix of 28 pairwise comparisons, each a subtraction modulo 2^26 whose sign bit orders the two tags, with ties to the lower class. In table mode ``elk_qos_table`` names the class instead. A grant needs an eligible class, ``tag_avail`` and a free or emptying AR register. An offered walk takes the AR register first, and no burst is granted in that cycle. Register reads are registered, which gives the front end's second wait state on the QoS window.

Scatter unit
------------

The scatter unit (``elk_scatter``) is built from the store buffer (``elk_scatter_store``), the ring address generator (``elk_scatter_merge``), the combining lines (``elk_scatter_lines``), the AXI write channels (``elk_scatter_axi``) and the order block for store generations, fences and completions (``elk_scatter_order``).

Store buffer
~~~~~~~~~~~~

The store data sits in a RAM of 16 entries of one element group (``STORE_ENTRIES``), shared by the contexts, with eight store records.

- ``si_ready_o`` is low in reset and in the first cycle after it. ``SCATTER`` is taken when a store record is free, the pool has at least four free entries, and the context holds at most ``CAPS[c]`` bits 31:24 minus four entries, or none. Room is judged for a whole register from a registered copy of the cap, so that the ready does not depend on the offered scatter's size and stays off the critical path. A context with no entries can always take one scatter whatever its cap.
- A scatter then takes ``ceil(vl * 2^es / GB)`` entries, lowest first. ``store_data_room_o[c]`` is high when both the pool and the context's cap leave at least four entries.
- Source groups are read on the ``vrf_sc`` port in intake order, one read a cycle, and the data goes to the store-data RAM when it returns. The store completes in the cycle after its last group is written.
- A commit of ``OP_SCATTER`` marks the store committed and queues it for the merge, in commit order. A flush frees the uncommitted stores of the context, and register reads of theirs still in flight are dropped when they return.

Ring addresses and combining lines
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The merge reads one group of the oldest committed store every two cycles, or three when the group straddles two lines. A group at ring offset ``o`` goes to line ``base + (o & ~63)`` and, if it runs past that line, to the next line, which is ``base`` when the ring ends there. Ring base and size are multiples of 64, which makes the ring end a line boundary, and a store that runs past it is split into a line at the end and a line at the base.
- There are eight lines of 64 bytes with a byte mask. They are flops rather than RAM, because bytes are merged under a mask. ``AWID`` is the line index.
- Each ring of each context has at most one open line. The bytes of a committed store merge into it when the addresses match, and otherwise take a new line and close the old one. A line only ever holds committed bytes, all from one context.
- A line closes when it is full, when the next store of its ring moves on to another line, when a gather's probe hits it, when a fence of its context is the oldest instruction and the context has no store left to merge, on ``quiesce_i``, after ``IDLE_CLOSE`` (64) cycles without a merge, or when a store finds no free line, in which case every open line closes.
- A new line records the busy lines with the same address and is not written before they are acknowledged. One line address therefore never has two writes outstanding, and stores to the same bytes reach memory in commit order.
- Each line is one burst of ``64 / GB`` beats with ``WSTRB`` from its byte mask. ``BREADY`` rises one cycle after reset. A B error reports ``wr_err`` one cycle later with the line's context and address.

Gather before a younger store
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A line must not be written while an older gather of its context still has an overlapping read queued or in flight (see the specification, section Memory ordering). The architecture allowed this check per context instead of per address. We keep it per context, made exact with store generations, so that a line waits for the reads of every older gather of its context and, outside one corner case, for no younger gather.

- Each context has a generation number of three bits (``NUM_GENS`` = 8), owned by the scatter unit and sent on ``gen``. Every register of a gather takes its context's generation when address generation starts. The gather unit reports on ``gen_busy`` which generations of each context still have a burst queued or on a tag.
- A gather issues only after its older stores have committed. At a store's commit, all reads of the context therefore belong to older gathers. If the current generation then has reads and the next has none, the context moves to the next generation and the store takes it. If the current generation has no reads, the store takes it as it is.
- A line keeps the generation of its youngest store and is written only when no older generation of its context has reads. Generations never advance into one that has reads, so the comparison modulo 8 is safe.
- If the current and the next generation both have reads at the commit, the store shares the current generation and is marked strict. Its line then also waits for that generation, which may include gathers younger than the store. While such a line waits, the context advances as soon as the next generation is empty, so the wait is bounded by the drain of the reads already queued.

Fences
~~~~~~

- One fence per context can be held. It completes when every older instruction of its context has committed (the unit follows ``cmt`` to know the next number to commit), no committed store of the context is waiting to merge, no line of the context is busy, and no read of the context is queued or on a tag. The read activity of the gather unit reaches the fence through one extra register, for timing.
- Younger gathers are expected to wait in issue until the fence commits, as for a store. If one were sent earlier, its reads would only delay the fence.
- A store completion and a fence completion never share a cycle, and the store goes first.

Register file
-------------

Bank ``b`` of the register file (``elk_vrf``) holds group ``b`` of each physical register in an ``elk_ram_1r1w`` of ``NUM_PREGS`` words of ``GROUP_W`` bits. Streams walk the banks in order, and two streams that collide once are one bank apart afterwards. Each bank has a fixed-priority write arbiter and read arbiter. Each port asks for one bank a cycle, so a port gets at most one grant.

.. list-table::
   :header-rows: 1

   * - Priority
     - Write ports
     - Read ports
   * - 1
     - ``vrf_gw``, gather drain (never refused)
     - ``vrf_mkv``, MAC KV stream
   * - 2
     - ``vrf_mw``, MAC array
     - ``vrf_max``, MAC auxiliary fetch
   * - 3
     - ``vrf_aw``, ALU
     - ``vrf_aa``, ALU stream A
   * - 4
     -
     - ``vrf_ab``, ALU stream B
   * - 5
     -
     - ``vrf_sc``, scatter

- A read is eligible only when the written bit of its group is set. ``clr_*`` clears the four bits of up to four registers a cycle, any granted write sets its bit, and reset sets them all. A clear and a write in one cycle act in that order.
- The RAM output is registered once more per reader, so ``rvalid`` follows the grant by exactly ``VRF_RD_LAT`` (2) cycles, in grant order per port.
- A write in cycle ``t`` sets the written bit for ``t + 1``, when a read reaches the RAM a cycle after the write, so the RAM never has to return data written in the same cycle. A read and a write of one location in the same cycle would need a group written twice, which no producer does.
- ``cnt_rd_o`` is the number of reads granted in the cycle, and is combinational.
- No port is granted in reset or in the first cycle after it. The RAM contents are kept through reset.

The worst paths run from a request input through the written-bit lookup and the arbiter to a ready output or a RAM enable, about 0.75 ns of arbitration behind the registers that drive the requests.

MAC array
---------

The MAC array (``elk_mac``) streams one element group of K or V a cycle from the register file past the query heads and output accumulators that it keeps for each context. We built it as one in-order slot pipeline. Every instruction is cut into slots, one slot enters the pipeline a cycle, and each slot keeps its place to the end. Lane state is read and written only at fixed stages. The order of slots is then the order of lane-state updates, and most hazards disappear by construction.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``elk_mac``
     - sideband pipeline, operand pipeline, clock gates, lane and head instances, MAC count, lane-group requests
   * - ``elk_mac_ctrl``
     - instruction queue with operand latches, auxiliary fetch, slot sequencer, recorded formats, credits
   * - ``elk_mac_unpack``
     - KV element unpack to BF16 and query-group placement, one element group a cycle
   * - ``elk_mac_lane``
     - query and accumulator slices of every context, QK products, PV multiply and two-stage accumulate, rescale, clear, readout words
   * - ``elk_mac_reduce``
     - one head's block-aligned group sum, one instance per head
   * - ``elk_mac_score``
     - token chain of group sums, INT8 K scale, four score buffers and their writes
   * - ``elk_mac_out``
     - readout crossbar and queue, lane-state completion queue, write-port arbitration, completions
   * - ``elk_mac_pkg``
     - slot and queue types, stage numbers, FP32, BF16, FP8 and INT8 functions

Lane layout
~~~~~~~~~~~

Lane ``i`` takes bytes ``4i`` to ``4i+3`` of every group. Group ``g`` of a token holds dimensions ``g*E`` to ``g*E+E-1`` with ``E = GB / element_bytes``, so the dimensions a lane meets depend on the element size.

.. list-table::
   :header-rows: 1

   * - Format
     - Elements a lane
     - Dimension of element ``k`` of group ``g``
     - Lane slot
   * - BF16
     - 2
     - ``g*(GB/2) + 2i + k``
     - ``2g + k``
   * - FP8, INT8
     - 4
     - ``g*GB + 4i + k``
     - ``4g + k``

Either way a lane holds ``128 / NUM_LANES`` dimensions of each head (8 in the large build, 32 in the small one). For each context and head a lane keeps that many BF16 query values and FP32 accumulators. The query layout follows the format recorded at ``QLOAD`` and the accumulator layout the format recorded at ``ACCCLR``. ``QK`` and ``PV`` take their format from the instruction, and an assertion checks that it equals the recorded one.

.. list-table::
   :header-rows: 1

   * - State of one lane
     - Large
     - Small
   * - Query, all contexts
     - 4,096 bits
     - 8,192 bits
   * - Accumulators, all contexts
     - 8,192 bits
     - 16,384 bits

``QLOAD`` and ``ACCRD`` move a run of one head's dimensions. A query group carries ``GB/2`` BF16 values, which in the BF16 layout go to elements 2i and 2i+1 of each lane and in the 8-bit layout to half of the lanes, four each. The unpack stage does this placement, and a lane writes only its own slots. An ``ACCRD`` group carries ``GB/4`` FP32 values. Each lane presents the four (8-bit layout) or two (BF16 layout) accumulators of the addressed head and slot group, and the readout crossbar picks output element ``p`` from lane ``(off + p) / W``, where ``off`` is the offset of the run inside the lane span and ``W`` is 4 or 2. The register image is therefore in dimension order whatever the lane layout.

Instruction flow
~~~~~~~~~~~~~~~~

- ``mi`` fills a four-entry queue. Entries of a flushed context are marked and leave the queue at the head without issuing.
- The auxiliary fetcher serves the oldest entry that still needs operand groups: probabilities (``vs2``, bytes ``po*16`` onwards) and INT8 scales (``vs3``, bytes ``so*2`` onwards) for ``PV``, INT8 scales for ``QK``, and ``vs2`` elements 0 to 7 for ``RESCALE``. Each returning group fills all tokens or heads whose bytes it holds. The rescale exponent is truncated and clamped as it is latched. Operands of the next instructions are fetched while the head streams, so they cost no KV cycles.
- The sequencer cuts the head instruction into slots: ``4n`` for ``QK``, ``PV``, ``QLOAD`` and ``ACCRD``, and one for ``RESCALE`` and ``ACCCLR``. A ``QK``, ``PV`` or ``QLOAD`` slot needs a KV grant. The entry leaves the queue with its last slot, and the next entry sends its first slot in the following cycle. Instructions of any contexts thus follow each other with no bubble.
- Every slot carries its context, format, token, group, head, offset, destination and the token's K scale. The token's probabilities and V scale ride in a parallel operand pipeline, where the INT8 probability is multiplied by the V scale one stage after issue.
- Credits keep the pipeline free of backpressure. A ``QK`` takes a free score buffer with its first slot, an ``ACCRD`` slot takes a readout-queue entry (8 in all), and the last slot of a lane-state instruction takes a completion-queue entry (4 in all). Flushed slots keep flowing without effect, so that they still return their credits.

Pipeline
~~~~~~~~

Stages are counted in cycles after the KV grant.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - slot issued, KV request granted
   * - 2
     - KV data returns, element unpack into the lane input registers
   * - 3
     - QK product records (sign, exponent sum, 8x8 significand product) and lane maximum exponent, PV product ``p * v`` rounded to FP32, ``QLOAD`` writes the query
   * - 4
     - PV accumulator read and FP32 add alignment, QK largest exponent over the lanes
   * - 5
     - PV add, normalize, round and accumulator write, ``RESCALE`` and ``ACCCLR`` write, ``ACCRD`` reads, QK alignment and truncation
   * - 6
     - ``ACCRD`` crossbar into the readout queue, lane-state completion queued, QK adder tree first level
   * - 7, 8
     - QK adder tree, 64 terms to one in the large build, four terms a stage
   * - 9, 10
     - QK group sum normalized, then rounded to FP32
   * - 11
     - token chain, the first group taken as it is and later groups added in FP32
   * - 12
     - INT8 K scale and score buffer write

.. list-table::
   :header-rows: 1

   * - Latency from the last slot
     - Cycles
   * - ``ACCRD``, last write request
     - 7
   * - ``QK``, first of four write requests
     - 14
   * - lane-state instruction, completion
     - 8
   * - written group to completion
     - 1

The two-stage accumulate reads a slot in stage 4 and writes it at the end of stage 5. The next token touches the same slot ``G`` groups later, and ``G`` is at least 2 with head dimension 128, so the PV stream runs at one group a cycle. ``RESCALE`` and ``ACCCLR`` change all accumulators of the context in stage 5. A PV slot of the same context in the very next cycle would read the old value in stage 4, so the sequencer leaves one empty cycle in that case only, and a rescale costs two cycles at most. ``ACCRD`` reads in stage 5 and needs no gap. ``QLOAD`` writes and ``QK`` reads the query in the same stage 3, so their order needs nothing either.

Arithmetic
~~~~~~~~~~

The results are defined in the specification, section Numerics. The array computes them as follows.

- Unpack converts every KV element to BF16 exactly. FP8 E4M3 subnormals become normal BF16 by their leading one, and INT8 becomes sign, exponent ``127 + p`` of the leading one, and the remaining bits.
- A QK product is kept as a record (nonzero, special, sign, ``x = eq + ek - 268``, ``M = Mq * Mk``) rather than as a float. The largest ``x`` of a group is found in two steps, within a lane and then across lanes.
- Every product is aligned with ``floor(M * 2^14 >> (X - x))`` and its sign, zero at a shift of 30 or more, and the terms are summed exactly as 40-bit integers. The sum is converted to FP32 once, with one rounding, and a special operand forces NaN.
- The group sums of a token arrive one a cycle in group order and are chained through one single-cycle FP32 adder, since the next group of the same token follows in the next cycle.
- The PV multiplier forms a 24 x 8 significand product and rounds it to FP32. The accumulate adder keeps guard, round and sticky bits below the significand, which gives the correctly rounded sum.
- ``RESCALE`` adds the latched factor to the accumulator exponent. A NaN element is latched as a factor of 0.
- Every NaN produced is ``0x7FC00000``.

Flush, completion and lane clocks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A flush clears ``live`` in every sideband stage and queue entry of the context, frees its score buffers, stops a score write in progress and gates ``wr_valid_o`` of that context in the flush cycle. A KV or auxiliary request of the context is dropped in the flush cycle even if it was not granted. A queue entry with operand reads in flight leaves the queue only after they return, so that a late return never lands in a reused entry. Completions are registered, so one that was registered before the flush can still appear in the flush cycle itself.

Completions come from the write port, after the last group of a ``QK`` or ``ACCRD`` is accepted, and from the lane-state completion queue. A write completion takes the completion port first. The write port alternates between score writes and readout writes, and a request that was not granted keeps its source until it is.

Every MAC instruction uses every lane, so all lane groups are requested together on ``lane_grp_req`` while an instruction is offered, queued, or in stages 1 to 6. The sequencer issues only while all enables are high, so the enables stay high until the last slot has left the lanes.

Vector ALU
----------

The ALU (``elk_valu``) takes one element group a cycle through 16 FP32 lanes (4 in the small build).

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``elk_valu_fetch``
     - four-entry instruction queue, decode into group counts, read streams A and B
   * - ``elk_valu_opq``
     - operand queue of one read port, six slots counted with the reads in flight
   * - ``elk_valu_seq``
     - sequencer, which turns the head instruction into lane beats in program order
   * - ``elk_valu_lane``
     - one lane with multiplier, adder and max, function unit and conversions
   * - ``elk_valu_fmul``, ``elk_valu_fadd``, ``elk_valu_fmax``
     - FP32 multiply and add (three stages each) and max
   * - ``elk_valu_func``
     - exp2 and reciprocal by table and polynomial, five stages
   * - ``elk_valu_conv``
     - round up and the BF16 conversions
   * - ``elk_valu_reduce``
     - the 32 partial sums of the row reductions
   * - ``elk_valu_out``
     - BF16 packing, the 14-entry result queue, writes and completions
   * - ``elk_valu_tables_pkg``
     - the ``T[64]`` and ``R[128]`` tables, generated by ``rtl/valu/gen_tables.py``

Read streams
~~~~~~~~~~~~

Stream A reads the groups of ``vs1`` that hold elements below ``vl``, in group order, and moves to the next instruction in the cycle its last read is granted. Stream B reads ``vs2``. For two vector sources it reads group ``g`` only after stream A was granted group ``g`` in an earlier cycle, so the two streams of one instruction stay one bank apart. For a row operand it reads group 0 of ``vs2`` (groups 0 and 1 in the small build) as soon as it can.

A read is issued only when its operand queue has room for it, counting the reads in flight. A slot is held from the grant until the beat that pops it, which is four cycles for stream A when stream B is one cycle behind. Six slots sustain one read a cycle with a cycle of issue stall to spare.

Lane pipeline
~~~~~~~~~~~~~

Every beat passes a fixed sequence of stages after the issue register: three multiply stages (M), three add or max stages (A) and five function stages (X). A beat enters at the first stage it needs and passes the later ones unchanged.

.. list-table::
   :header-rows: 1

   * - Entry
     - Stages after issue
     - Operations
   * - M
     - 11
     - ``VMUL``, ``VMULR``, ``VMULI``, ``EXP2`` (multiply, add, exp2)
   * - A
     - 8
     - ``VADD*``, ``VMAX*``, row-reduction steps
   * - X
     - 5
     - ``RECIP``, ``CEIL``, ``VMOV``, ``CVTFB``, ``CVTBF``, zero groups, reduction results

The sequencer issues a beat only if it leaves the lanes strictly after all older beats, tracked by a counter of the cycles until the youngest beat leaves. Results therefore come out in program order, and two beats never meet at one stage. A shorter instruction behind a longer one waits at most six cycles, once.

Beats that write a destination group are issued only when the result queue has room for them, counting the writing beats inside the lanes. The result queue has 14 entries, which covers the 12 beats a multiply keeps between issue and the queue plus the queue head. Independent instructions therefore run at one group a cycle while the register file accepts the writes. With all ports granted, a ``VADD`` writes its first group 14 cycles after its first stream-A grant.

Beats of each operation
~~~~~~~~~~~~~~~~~~~~~~~

Every group of the ``vd`` group is written once, in increasing order. Groups with no element below ``vl`` are written as zero without reading a source.

.. list-table::
   :header-rows: 1

   * - Operation
     - Beats
   * - element operations
     - one beat per source group below ``vl``, then zero groups
   * - ``VADDR``, ``VMULR``, ``VMAXR``, ``EXP2``
     - as element operations, after the row operand is loaded from stream B into a row latch of eight elements
   * - ``CVTBF``
     - one beat per destination group, each reading one half of a source group
   * - ``CVTFB``
     - two beats per destination group, the first held in a half-group register
   * - ``RMAX``, ``RSUM``
     - one accumulate beat per source group, two combining steps, then the result groups

Row reductions
~~~~~~~~~~~~~~

Element ``e`` belongs to row ``e mod 8`` and partial sum ``(e / 8) mod 4``. Partial sum ``k`` of row ``r`` is register ``8k + r`` of the 32 in ``elk_valu_reduce``. The partial sums are read in the stage after issue and written from the last adder stage, three cycles after the beat issued. The sequencer holds a beat while a partial sum it reads has a write pending in the issue stage or the first adder stage. In the large build one group feeds two partial sums of each row and the same sums come back two groups later, so an ``RSUM`` accumulates two groups every three cycles. In the small build it runs at one group a cycle.

A partial sum not yet written by the current reduction reads as its initial value (+0 for ``RSUM``, negative infinity for ``RMAX``), so no clearing step is needed. The first combining step forms ``S0 + S1`` and ``S2 + S3`` of each row, the second adds the two, and the result beats move row ``r`` into element ``r``. ``RMAX`` uses the same steps with the maximum, which gives the same result in any order.

Flush and reset
~~~~~~~~~~~~~~~

A flush marks every queued instruction of its context killed, drops the operand-queue entries and reads in flight of that context, and marks its beats in the lanes and the result queue dead. Dead beats still pass the lanes, so the room counters stay exact, but they write nothing and complete nothing. A killed instruction leaves the queue once both read streams have passed it. A completion of the flushed context in the flush cycle itself is suppressed.

``ai_ready_o`` is low in reset and in the first cycle after it, from a flag register, and no instruction is taken while the queue is in reset. Everything held in the unit is lost in a reset, and the issue unit, which is reset with it, resends nothing.

Arithmetic
~~~~~~~~~~

The results are defined in the specification, section Numerics. The units read subnormal inputs as zero, and the multiplier and adder round with an unbounded exponent and flush a rounded result below ``2^-126``. No unit produces a subnormal. ``VMOV`` copies bits, NaN payloads included. The reciprocal's lower limit ``2^23`` and exp2's upper limit ``2^24 - 1`` are built as the specification states them, although no input reaches either.

Power controller
----------------

The power controller (``elk_power``) is small. It drives the lane-group clock enables, counts idle cycles for the retention requests and answers the Q-channel, and it stops the command port through ``quiesce_o`` while the block drains.

Lane-group clock enables are ``lane_grp_req_i`` registered once and forced low while retention is requested. They fall one cycle after the MAC array stops asking for a group, and drive the ``elk_clock_gate`` wrappers of the lanes.

The idle counter counts cycles with every field of ``idle_i`` set (``cmdq_empty``, ``rob_empty``, ``iq_empty``, ``reads_idle``, ``stores_idle``), no command offered and no commit. After ``ret_idle_i`` such cycles (0 never) ``ret_req_o`` is raised for all banks. Any activity clears the counter and drops the request in the next cycle.

Q-channel
~~~~~~~~~

``qreqn_i`` passes an ``elk_sync`` with reset value 1. The controller has four states.

.. list-table::
   :header-rows: 1

   * - State
     - ``qacceptn_o``
     - ``qdeny_o``
     - ``quiesce_o``
     - Left when
   * - ``RUN``
     - 1
     - 0
     - 0
     - on a request, to ``DRAIN`` if the front end, reorder buffer, queues and reads are idle and no command is offered, otherwise to ``DENIED``
   * - ``DRAIN``
     - 1
     - 0
     - 1
     - to ``STOPPED`` once the store side is idle after at least 4 cycles, to ``DENIED`` if other work appears or after 48 cycles
   * - ``STOPPED``
     - 0
     - 0
     - 1
     - to ``RUN`` when ``qreqn_i`` rises, with retention held throughout
   * - ``DENIED``
     - 1
     - 1
     - 0
     - to ``RUN`` when ``qreqn_i`` rises

``DRAIN`` gives the scatter unit time to write its partial lines. The four-cycle minimum covers a command accepted in the cycle before ``quiesce_o`` took effect. The answer comes at most 52 cycles after ``qreqn_i`` falls: two synchronizer cycles, the decision, 48 cycles of ``DRAIN`` and the output register. ``qactive_o`` is registered, and is high while any ``idle_i`` field is clear or a command is offered.

A write is outstanding until its B response. With memory latency above about 40 cycles, a request that finds partial lines in the scatter unit is therefore denied, because their writes still wait for B when ``DRAIN`` ends. Those writes are already under way, so a later request finds the store side idle and is accepted.

The block leaves reset in ``RUN`` with ``qacceptn_o`` high, so the SoC power controller must hold ``qreqn_i`` high through a reset of the block.

Departures from the architecture
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Departure
     - Section
   * - A gather that misses in the translator waits in a four-entry parking buffer of the gather unit, not in the load queue.
     - Gather unit, Intake and translation
   * - The translator holds 8 lines of 8 entries, tagged per line, rather than 64 separately tagged entries.
     - Block-table translator
   * - The next-line fetch starts only when at least two walks are free, not one.
     - Block-table translator
   * - The scoreboard keeps one ready bit per physical register. Element-group chaining is done by the written bits of the register file, and the consumer of an ALU or MAC result issues as soon as its producer issues.
     - Issue queues and scoreboard, Scoreboard
   * - A combining line waits for the older reads of its whole context, made exact with store generations, rather than only for overlapping reads. The architecture left this choice open.
     - Scatter unit, Gather before a younger store

Cell count
----------

The small build is 1,173,140 cells, 198,559 of them registers, in 166,468 um2 of cell area (the flat netlist of ``make pnr``), and the large build is 2,752,236 cells with 414,315 registers (``make synth``). Two thirds of the small build's registers and about 70% of the cells are in the MAC array, and most of those hold lane state in flops. The table gives each unit synthesized alone (``make synth-units-small`` and ``make synth-units-large``). The large MAC array alone was stopped for lack of memory while the layout ran, so its large-build figures are missing. A unit alone keeps registers and logic whose outputs the rest of the block never reads, so the sum is above the whole-block count.

.. list-table::
   :header-rows: 1

   * - Unit
     - Small build cells
     - Small build registers
     - Large build cells
     - Large build registers
   * - ``elk_frontend``
     - 27,628
     - 6,807
     - 48,024
     - 12,150
   * - ``elk_rename``
     - 11,819
     - 1,729
     - 22,078
     - 3,411
   * - ``elk_commit``
     - 36,750
     - 7,690
     - 48,282
     - 8,617
   * - ``elk_issue``
     - 103,212
     - 25,375
     - 124,706
     - 26,466
   * - ``elk_xlate``
     - 23,474
     - 6,333
     - 15,997
     - 4,373
   * - ``elk_gather``
     - 24,570
     - 5,306
     - 61,951
     - 12,430
   * - ``elk_qos``
     - 50,616
     - 11,489
     - 52,055
     - 11,775
   * - ``elk_scatter``
     - 40,093
     - 9,272
     - 36,783
     - 7,755
   * - ``elk_vrf``
     - 6,826
     - 981
     - 20,894
     - 3,225
   * - ``elk_mac``
     - 891,885
     - 128,629
     - not run (1,906,688 in the lanes alone)
     - not run (249,024 in the lanes alone)
   * - ``elk_valu``
     - 55,726
     - 10,755
     - 192,899
     - 34,719
   * - ``elk_power``
     - 262
     - 46
     - 271
     - 48
   * - Sum of units
     - 1,272,861
     - 214,412
     - 623,940 without the MAC array
     - 124,969 without the MAC array

Arrays over 4,096 bits sit on the platform's macros behind the RAM wrappers. Everything else is in flops.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Array
     - Size (small build)
     - Held in
   * - Register file banks (``elk_vrf``)
     - 4 banks of 80 x 128 bits
     - 8 ``fakeregfile_128x64``
   * - Read reorder buffer (``elk_gather_tags``)
     - 64 x 128 bits
     - 2 ``fakeregfile_64x64``
   * - MAC lane accumulators (``acc_q``)
     - 4 lanes of 2 x 8 x 32 words of 32 bits (65,536 bits)
     - flops
   * - MAC lane queries (``query_q``)
     - 4 lanes of 2 x 8 x 32 words of 16 bits (32,768 bits)
     - flops
   * - Scatter store data (``elk_scatter_store``)
     - 16 x 128 bits
     - flops (macros on the large build)
   * - Scheduler class queues (``slot_q``)
     - 7,808 bits
     - flops
   * - Issue queues, reorder buffer, translator lines, command queues, scatter lines
     - 16 entries each, 64 entries, 8 lines of 64 bytes, 16 x 64 bits a context, 8 lines of 64 bytes
     - flops

RTL causes
~~~~~~~~~~

The small build is as large as it is for these reasons, each a case for the owner of the unit.

- MAC array, lane state. ``elk_mac_lane`` holds ``acc_q`` and ``query_q`` of every context in flops. Its depth is ``HEAD_DIM / NUM_LANES``, so a lane of the small build holds four times the dimensions of a large-build lane, and the four small lanes together hold 98,304 register bits, as many as the sixteen large ones (65,536 accumulator and 32,768 query bits). Each lane also reads these arrays at 33 places per cycle, up to 8,192 bits wide, and writes them from three sources. Suggested fix: hold the accumulators and queries in two-port RAM behind ``elk_ram_1r1w``, one row per context and element group, since a cycle reads and writes exactly one group.
- MAC array, ``RESCALE``. The rescale applies ``fp32_scale2`` to every accumulator of a context in one cycle, which is 256 scale units per small-build lane (1,024 in all). Suggested fix: stream the rescale through the align and accumulate stages one element group a cycle, as ``PV`` does, which also lets the accumulators leave the flops.
- Register counts that stay whole in the small build. The scheduler keeps 7,808 bits of class queues and the issue queues about 7,900 bits of uops in flops, for two contexts as for four. These are within what the architecture asks and are listed for comparison only.

Timing
------

Each unit is synthesized alone at the slow corner and 2,778 ps, with 40% of the period outside the block at each port (``make synth-units-large`` and ``make synth-units-small``). Two slacks are given. The first is taken under an ideal clock, with wires by fan-out and before any repair. The second is the synthesis estimate of the layout, with wires, the clock tree and port buffers, which trades spare time for area and so sits near zero on a unit that meets the clock. Both move by up to about 250 ps with small changes of the settings, so a figure that close to zero decides nothing. A path straight through a unit from an input to an output gets only a fifth of the period here, and many failures are such paths.

.. list-table::
   :header-rows: 1

   * - Unit
     - Large, ideal (ps)
     - Large, estimate (ps)
     - Small, ideal (ps)
     - Small, estimate (ps)
     - Worst path (large build where run)
   * - ``elk_frontend``
     - -226
     - +21
     - -279
     - +11
     - ``cmt_valid_i`` into a 64-bit performance counter
   * - ``elk_rename``
     - +8
     - +12
     - -58
     - +7
     - ``dec_i`` to ``dec_ready_o``; on the small build the free-list refill
   * - ``elk_commit``
     - -134
     - +83
     - -108
     - +48
     - ``cmt_inum_q`` through the safe-number tree to ``safe_inum_q``
   * - ``elk_issue``
     - -186
     - +12
     - -186
     - +4
     - ``safe_inum_i`` to the scoreboard ready bits, and ``cmt_inum_i`` into the load queue
   * - ``elk_xlate``
     - -213
     - +18
     - -237
     - +9
     - ``req_i`` to the walk address
   * - ``elk_gather``
     - -873
     - +29
     - -140
     - +27
     - ``rid_i`` through the tag lookup to ``arrived_q`` and to ``beat_ret_class_o``
   * - ``elk_qos``
     - -440
     - -397
     - -395
     - -383
     - ``cmt_i`` through the class queues and the pick to ``grant_o``; the table's ``hp_sent_q``, -163
   * - ``elk_scatter``
     - -209
     - 0
     - -244
     - -14
     - ``ord_i`` to ``open_valid_q``; the entry count to ``si_ready_o``
   * - ``elk_vrf``
     - -277
     - -209
     - -88
     - -148
     - read addresses through the bank arbiters to ``cnt_rd_o``, an input-to-output path
   * - ``elk_mac``
     - not run
     - not run
     - -386
     - -17
     - ``elem_q`` through the lane multiply to ``prod_o``; the group sums into ``token_q``, -340
   * - ``elk_valu``
     - -122
     - +11
     - -30
     - +15
     - the adder's normalization into the row reduction ``acc_q``
   * - ``elk_power``
     - +399
     - +400
     - +308
     - +335
     - none of note

Failing paths
~~~~~~~~~~~~~

The paths below fail in the unit runs above. Each is a case for the unit's owner, with the change we suggest.

- Memory QoS scheduler, ``cmt_i`` to ``grant_o``: -440 ps ideal and -397 ps estimated on the large build, the worst miss of the estimate. A commit matches every class queue, and the match feeds eligibility and the pick in the same cycle. Suggested fix: register the commit match per queue entry, so that eligibility reads a flop, and take the high-priority accounting (``hp_sent_q``) one cycle later.
- Gather unit, ``m_axi_rid_i`` to ``arrived_q``: -873 ps ideal on the large build. The R beat's ID selects one of 64 tags and its class in the cycle the beat arrives, and the same class goes on to the per-class beat counters of the front end and to the scheduler's credit return (``beat_ret_class_o``). In the whole small build this input reaches ``count_q`` of the counters, its worst path (-684 ps ideal, ``make pnr``'s synthesis). Suggested fix: register ``rid``, ``rlast`` and the valid at the port and look the tag up one cycle later, and count beats from a registered class.
- Front end, performance counters: -226 ps ideal. Each counter adds its step to 64 bits in one cycle, behind an input that arrives at 40% of the period. Suggested fix: register the event inputs before the adders, or split each counter into two 32-bit halves with a registered carry.
- Translator, ``req_i`` to the walk address: -213 ps ideal. The walk address is formed from the request fields in the cycle they arrive. Suggested fix: register the request before the address add.
- Issue, ``safe_inum_i`` and ``cmt_inum_i`` into the scoreboard and the load queue: -186 ps ideal. Instruction-number compares of every entry hang on inputs that arrive late. Suggested fix: register both numbers at the issue unit, once it is checked that a ``safe_inum`` one cycle late is still safe across a flush.
- Scatter unit, W data to ``m_axi_wdata_o``: the output takes ``data_q`` of the line at the head of the W queue through the beat select with no register, so the output budget also carries the launch clock's tree. It is the worst path of the small layout at every repair after clock tree synthesis (``make pnr``). Suggested fix: a W output register.
- Register file, read addresses to ``cnt_rd_o``: -209 ps estimated on the large build. The count of granted reads leaves the unit combinationally from the addresses, through the written-bit lookup and the bank arbiters, so the path has a fifth of the period. Suggested fix: register ``cnt_rd_o``, which only feeds a performance counter.
- MAC array, lane multiply to ``prod_o``: -386 ps ideal on the small build, where each lane multiplies against a query read through a 64-way select. The same fix as for the lane state in Cell count removes the select.

Whole block
~~~~~~~~~~~

``make synth`` synthesizes the whole large build with the MAC and ALU lanes kept. On main's RTL it gives 2,752,236 cells, 414,315 of them registers, 88 macros and 404,257 um2 of cell area, of which the sixteen MAC lanes take 1,906,688 cells and 249,024 registers. The worst setup slack at the slow corner is -492 ps under an ideal clock, and the layout estimate is +9.9 ps (``slot_q`` of the MAC array into a lane's slot input). Every one of the 2,000 worst endpoints that it reports fails, so the figures below rank paths and do not count them.

.. list-table::
   :header-rows: 1

   * - Unit
     - Failing of the 2,000 worst
     - Worst slack (ps)
     - Worst path
   * - ``u_gather``
     - 129
     - -492
     - ``m_axi_rid_i`` to ``u_tags.arrived_q``
   * - ``u_mac``
     - 1,847
     - -475
     - ``slot_q`` to a lane's ``mid_q``, through the accumulator select
   * - ``u_frontend``
     - 16
     - -377
     - ``m_axi_rid_i`` to a per-class beat counter ``count_q``
   * - ``u_vrf``
     - 8
     - -337
     - the MAC array's ``rd_ptr_q`` to the read enable of a bank macro

The gather and front-end paths are the R beat case above, seen from the port. The MAC path is the lane-state case of Cell count, and the register-file path adds the MAC array's read request to the bank arbitration in one cycle. Suggested fix for the last: register the read request at the register file, or take ``ren_in`` from a flop.

The whole small build (the synthesis of ``make pnr``) misses by 684 ps under an ideal clock on the R beat path, and its layout estimate is +10 ps on a MAC path from ``slot_q`` into a lane's ``mid_q``.

Layout of the small build
~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr`` lays out the small build whole from ``syn/config.mk`` and ``syn/elk_vpu.sdc`` at 45% utilization, a die of 612 um square. The clock tree has 198,437 sinks and a latency of 374 to 744 ps. Timing before detailed routing, with global-route parasitics, is below. Detailed routing did not close, so there is no sign-off figure (see the known issues).

.. list-table::
   :header-rows: 1

   * - Step
     - Worst setup slack (ps)
     - Worst hold slack (ps)
     - Worst endpoint
   * - Floorplan, wire loads
     - +107
     - not timed
     - MAC lane ``mid_q``
   * - Clock tree, before repair
     - -518
     - -577
     - front-end counters, and ``aw_q`` of the scatter unit for hold
   * - Clock tree, after repair
     - +13
     - +0.2
     - ``m_axi_wdata_o``
   * - Global route, after repair
     - +6.8
     - +6.2
     - ``m_axi_wdata_o``

Hold repair added 62,514 buffers (3.2% of the area). The worst hold violation before repair is about the clock latency less the 139 ps minimum input delay, as expected of a path from an input, because inputs are timed from the clock edge at the port and the registers see that edge 374 ps or more later.
