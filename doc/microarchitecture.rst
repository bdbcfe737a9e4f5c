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
     - load, store and arithmetic queues, stream credits, class room, one output register per execution port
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
     - store buffer, ring addresses, combining lines, AW, W and B, fences, claim engine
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
     - renamed instruction (``elk_ren_t``)
   * - ``dsp``
     - commit, issue
     - fields of the issue queues with the reorder-buffer entry (``elk_dsp_t``), rebuilt as ``elk_uop_t`` at the issue port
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
   * - ``map``, ``read_done``
     - commit, rename
     - map commit of one instruction, and the sources of this cycle's completions
   * - ``slot``
     - issue, commit
     - MAC and ALU instructions entering their stream slots
   * - ``cmt_inum``, ``safe_inum``
     - commit, issue
     - per context, the next number to commit and the oldest number that may still trap
   * - ``rob_room``, ``preg_room``, ``load_room``, ``store_room``, ``arith_room``, ``store_data_room``
     - commit, rename, issue and scatter, front end
     - room in each shared pool, per context
   * - ``class_free``, ``gq_done``
     - scheduler and gather, issue
     - free entries of each class queue, and reads that have ended
   * - ``mi_credit``, ``ai_credit``
     - MAC array and ALU, issue
     - a slot entry of the context freed
   * - ``hold``
     - power controller, issue and scheduler
     - nothing issued or granted while a bank wakes from retention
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
   * - ``vrf_clr``
     - issue, register file
     - written bits to clear for newly dispatched destinations
   * - ``written``, ``wr_done``, ``reg_written``
     - register file, MAC array, ALU and issue
     - written bits, this cycle's kept writes, and registers with all four groups written
   * - ``epoch``
     - commit, MAC array, ALU and register file
     - flush epoch of each context
   * - ``preg_pending``
     - gather, rename
     - registers that queued or in-flight bursts still target
   * - ``vrf_set``
     - rename, register file
     - written bits to set for results that a flush discarded after their mapping committed
   * - ``cr``, ``claim_inv``
     - scatter, scheduler and translator
     - claim line reads, and the invalidate of a claimed sequence
   * - ``claim_regs``, ``claim_head_adv``, ``claim_result``, ``claim_copy``
     - front end and scatter
     - claim registers, and what the engine sends back to them
   * - ``fence_busy``
     - scatter, issue
     - contexts that hold a ``FENCE`` or ``CLAIM`` in the scatter unit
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

The head word is held in a register beside the storage, and decode reads that register rather than the entry at the read pointer. On a pop the register loads the next entry, and a push into the slot that becomes the head goes straight into it, so a word pushed into an empty queue is at the head in the next cycle as before. The head register is meaningful only while the queue holds a word. The pending-effect queues use the same queue and so have a head register as well.

``cmdq_empty_o`` is high when all queues are empty and all words that the contexts have taken have committed or been discarded. We derive it from the instruction numbers, which also covers the decode and rename registers, since those report no idle state of their own.

Pick
~~~~

Every context has its own decoder working on its queue head. Decode therefore runs in parallel with the pick, and the pick only selects a finished result. A context is eligible when its queue holds a word, it is not trapped, no earlier word of it trapped at decode, and it has room:

- ``rob_room_i`` always,
- ``load_room_i``, ``store_room_i`` or ``arith_room_i`` for the opcode's queue, and ``store_data_room_i`` as well for ``SCATTER``,
- a free entry in its pending-effect queue for configuration instructions and ``SCATTER``,
- ``preg_room_i``, which rename computes for the registers the word writes.

Room is judged from the opcode and group-size fields alone, to keep the legality checks off the pick path. A word that later decodes as illegal may have waited for room it does not need, which costs time only. For each context the front end sends rename ``head_regs_o`` (0 to 4 registers, by the table of the specification's section Register room), ``head_valid_o`` (the word has room in every pool but the registers) and ``head_take_o`` (the pick). Rename answers ``preg_room_i`` high for a word that writes none, so configuration instructions, scatters, fences, ``PV`` and ``RESCALE`` never wait behind gathers that fill the register pool.

The pick is round-robin from the context after the last one picked. A context being flushed can still win the pick, and then nothing is decoded in that cycle. Leaving the flush out of the round robin keeps ``flush_ctx_i`` off the long path to ``head_take_o`` at the cost of one cycle per flush. The decode register loads whenever it is empty, is taken by rename in the same cycle, or holds an instruction of the context being flushed. A flush of the context in the register withdraws ``dec_valid_o`` in the flush cycle. Once a word decodes with a trap, its context is not picked again until its flush. Its younger words would only be discarded, and holding them back keeps them out of the shared pools.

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
     - ``vs2``, 1 with ``mk``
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
   * - ``EXP2B``
     - ``vs1``, n
     - ``vs2``, 1
     -
     - ``vd``, ceil(n/2)
   * - ``RSUMB``
     - ``vs1``, n
     -
     -
     - ``vd``, 1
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

``RMAX`` and ``RSUM`` are still decoded with a destination of ``n`` registers, because the ALU on this design writes the whole group. The specification's one-register destination is a change of two table rows here, made together with the ALU.

A ``QK`` with ``mk = 0`` leaves ``src_b`` invalid, so it creates no dependency on ``vs2`` and is not counted among its readers. With ``mk = 1`` the mask register is an ordinary one-register source, renamed and counted like the probabilities of ``PV``, and released when the ``QK`` completes or is discarded. The offset rule ``mo + T <= RB`` is checked beside the scale-offset rule.

The head-offset rule of ``GATHER`` needs no shifter of full width. Only the bits of ``head << head_shift`` below the element-group size matter, so the decoder shifts the 4-bit head into a field of ``log2(GB) + 4`` bits and tests the low ``log2(GB)`` bits for zero.

The ring number for a ring-misalignment record is ``word[35:34]``. Commit takes it from ``dec.word``, because ``elk_dec_t`` has no information field. The configuration snapshot ``dec.cfg`` is the speculative configuration before the instruction. Its ring field is the ring named by ``word[35:34]``, with the write pointer before the store. It is filled for all opcodes, and only scatters use it.

Instruction numbers are kept per context and given at decode rather than at the queue. Because the queue is in order and a flush empties it, a word gets the same number it would have got on entry, and the queue stays 64 bits wide. A flush reloads the counter from ``trap_rec_i.inum``, which commit sends in the flush cycle. Without a trap record in that cycle the counter takes the number after the last commit of the context, which is the same value.

Configuration copies
~~~~~~~~~~~~~~~~~~~~

``elk_cfg_state`` keeps a speculative and a committed copy of each context's configuration: ``vl``, ``fmt``, sequence, geometry, QoS class, four rings with their write pointers, and the query and accumulator formats. Both copies use the same update function.

- The speculative copy changes when a word without a trap leaves decode. ``SCATTER`` advances its ring pointer by ``vl << es`` modulo the size without a second pass, which is enough because a scatter that passed the ring checks has a pointer below the size and no more bytes than the size. The sum and the sum less the size are formed side by side, the second through a carry-save row, and the sign of the second picks the result. Both adds are written as prefix carry networks.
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

The register map is given in the specification, section Registers. ``elk_apb_regs`` answers with one wait state. While ``quiesce_i`` is high it starts no access, so ``PREADY`` stays low from the start of quiescing until the deny or the exit. In the first access cycle (``PSEL`` and ``PENABLE`` high) a write is applied and the read data and error are registered, and ``PREADY`` is high in the second. Write pulses (``resume_o``, ``xl_inv_valid_o``, counter clear) are high in that second cycle.

An access to the QoS window (0x0400 to 0x13ff) takes two wait states. The request is registered and sent on ``qos_reg_req_o`` for one cycle with ``addr = paddr - 0x0400``, the scheduler returns ``qos_reg_rdata_i`` in the next cycle, and ``PRDATA`` takes it directly in the cycle ``PREADY`` is high. The window never answers ``PSLVERR``. A misaligned address, and ``CAPS``, ``TRAP`` and ``CNT_COMMITS`` of a context that the build does not have, answer ``PSLVERR`` as an unlisted address does. APB never stalls the instruction path.

``elk_perf_counters`` keeps 32 counter slots of 8 bytes from 0x0100, and builds a counter only in the slots the build maps, each with its own 64-bit adder. The slot number is address bits 7:3, so the decode is one compare against a constant mask. Every event is first registered as an increment, and the adder adds the registered increment, so no input port reaches a carry chain in the same cycle. A counter therefore shows an event two cycles after it. The counter clear zeroes the counters and the registered increments in the cycle the ``CTRL`` access completes.

A read of a low word latches that counter's high word together with the counter's index, and the latch is valid for the next access only. A high-word read that follows it with a matching index returns the latched value. Any other high-word read returns the live word.

The front end counts the decode stall causes itself. A cycle counts for a cause when no word is picked and some context that has a word and is not trapped lacks room in that pool (``rob_room_i``, ``preg_room_i``, or the room of the queue its opcode goes to).

``CAPS`` writes are clamped field by field to 4 and the pool size, because the room checks of commit, issue and the scatter unit need ``ROOM_MARGIN`` (4) free entries before they let a word through.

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
   * - ``CNT_TAGS_USED``
     - ``cnt_tags_used_i``
     - gather unit, read tags in use
   * - ``CNT_MAC_BUSY``, ``CNT_MAC_WAIT``, ``CNT_KV_CONFLICT``
     - ``cnt_mac_busy_i``, ``cnt_mac_wait_i``, ``cnt_kv_conflict_i``
     - MAC array
   * - ``CNT_ALU_BUSY``, ``CNT_ALU_WAIT``
     - ``cnt_alu_busy_i``, ``cnt_alu_wait_i``
     - ALU
   * - ``CNT_STALL_ROB``, ``CNT_STALL_PREG``, ``CNT_STALL_IQ``
     - none
     - front end, decode stall causes

The gather unit, the MAC array and the ALU do not drive their new counter outputs yet, and the top level ties those inputs to zero.

Each event is registered before its counter. The registered step is added to the low 16 bits of the counter, and each higher 16-bit segment takes its increment, formed beside that add, when the carry reaches it. The longest path is one 16-bit add, and the counter is exact in every cycle.

Rename
------

Rename (``elk_rename``) keeps a speculative and a committed map of 32 entries for each context, in flops, and resets both to ``32c + r``. In one cycle one instruction reads up to nine source registers and four previous destinations from the speculative map of its context, takes up to four new registers from the free list, writes them into the speculative map, and is registered for commit. The committed map follows the map commit events of commit (see Reorder buffer and commit, Map commit), which come ahead of the commits themselves. Sources read the map before the instruction's destinations are written, and a source that is also a destination gets its previous mapping. The next instruction of the context reads the updated map from the flops, so no bypass is needed.

The rename register (``elk_ren_t``) keeps only what commit and issue read after it. The architectural numbers of the source groups are dropped once their physical registers are looked up, and only their valid bits and sizes stay. Word bits 63:38 are dropped too, because decode has already turned them into the opcode, the groups and the register count. The destination group keeps its base, which the commit event reports. A field that commit or issue starts to read must be added here and in the dispatch register.

Free list
~~~~~~~~~

``elk_preg_free_list`` keeps four state bits per physical register, of which at most one is set:

- free, on the free vector,
- candidate, held in one of four allocation slots,
- speculative, allocated to an instruction whose mapping is not committed,
- deferred, released while it was still held.

The 32 registers of each committed map have none of these bits. Every register also records the context that last took it, and at reset the context whose map holds it. The four slots hold registers ready for allocation, and an instruction takes its destinations from them. Each cycle the slots are compacted after the allocation and refilled from the free vector with the two lowest and the two highest free registers, found by a prefix scan from each end that marks where the first and the second free register have been passed. The scans are log-depth ORs, and the one-hot picks are the positions where those marks first rise. A high pick counts only above the second low pick, so the third pick needs three free registers and the fourth four, and the scans give those counts as well. When fewer than four registers are free, refills come one or two at a time. Because the refill reads the registered free vector, a register released in one cycle can be allocated two cycles later at the earliest.

A map commit clears the speculative bit of ``map_i.pdst`` and releases ``map_i.pold``. A flush releases the speculative registers owned by the context, after the map commit of the same cycle. This covers the registers of instructions in the rename register, in commit's pipeline and in the reorder buffer alike. A released register that is held becomes deferred, and a deferred register goes to the free vector in the cycle after it is seen unheld. A register is held while any of these is true (see Reader counts below):

- ``preg_pending_i`` from the gather unit, while a burst targets it (see Gather unit, Register counts),
- its reader count is not zero,
- the instruction that took it has not committed.

Caps and room
~~~~~~~~~~~~~

Rename counts, per context, the registers renamed and not yet committed. The count falls at the commit event, not at the map commit. We tried the map commit first. The cap then bounded only the few registers of instructions still before a trap point, the contexts renamed far ahead of their reads, and read-beat busy fell to 0.773 with the kernel's cap of 13 (``make top-large-attn_perf``). An instruction that needs ``k`` registers is taken when the count plus ``k`` is at most ``CAPS[c]`` bits 23:16, or when the count is zero and ``k`` is at most 4. The second condition only matters in the unit testbench, because the register block clamps every cap to at least 4. For each context we register whether groups of 1 to 8 registers fit, computed from the next count and the cap, so neither the ready path nor the decode pick holds an adder. A ``CAPS`` write therefore reaches rename one cycle after the register changes. An instruction also needs ``k`` filled slots, and the rename register must be free.

``preg_room_o[c]`` tells decode whether the head word of context ``c``, writing ``k = head_regs_i[c]`` registers, can be taken in this cycle. It is high when ``k`` is zero, and otherwise when all of these hold:

- the cap has room for ``k`` plus the registers of a word of the same context waiting in the decode register,
- the slots can supply ``k`` next cycle: either ``plenty`` is set, or the filled slots less the registers of the word in the decode register are at least ``k``,
- no other context holds the claim.

The decode register's word is counted as gone because decode only picks in a cycle in which that word is taken by rename or withdrawn by a flush. ``plenty`` is a register of the free list, set when the free vector held eight or more registers in the cycle before. At most four are taken in one cycle, so the refill is certain to fill all four slots. With these rules rename never has to refuse a word that decode picked for lack of slots, which an assertion checks. Only a ``CAPS`` write can still hold one word in the rename register for a cycle.

Line and claim
~~~~~~~~~~~~~~

Contexts that wait for registers queue in the line of the specification's section Register room. Rename keeps it as a membership bit per context and an age matrix (``older_q[i][j]`` set when ``i`` joined before ``j``), both in flops. A context that joins takes a cleared row and sets its column in every other row, and two that join together are ordered by number. The claim belongs to the member with no older member, found by an AND-OR over the registered matrix, so the claim adds two gate levels to the pick and none to the membership update. The membership of the next cycle is

``line_d[c] = want[c] && !head_take_i[c] && (line_q[c] || !preg_room_o[c])``

where ``want[c]`` is ``head_valid_i[c]`` for a word that writes registers and has cap room, outside a flush of the context. Rename applies the flush itself, and the front end drops ``head_valid_o`` while the context stays trapped. This covers precise traps and bus errors alike, since commit flushes the context for both.

The claim stops other contexts from taking registers, not from decoding words that write none. While a context is in line, the registers taken by others are the one word that may already sit in the decode register when it joins, plus one word of each context ahead of it, at most ``4 * contexts``. An assertion counts them for every context in line and checks the bound.

Reader counts
~~~~~~~~~~~~~

Every physical register has an eight-bit reader count and an uncommitted bit.

- The count rises in the cycle after an instruction that names the register as a source is taken into the rename register, once for each source field that names it, unless a flush of its context withdraws it in that cycle. The sources are read from the rename register, so the map lookup does not feed the counts. Instructions that complete at allocation are not counted.
- Commit keeps the sources of each entry and sends them on ``read_done`` in the cycle after the entry completes, one port for each completion port. The count falls by each source that names the register, one cycle after ``read_done``. A completion implies that every read of the instruction has been granted, since a MAC or ALU instruction completes with its last write and a scatter once its data is in the store buffer.
- The uncommitted bit is set when the register is taken and cleared by the commit event of the instruction that took it.

The architecture counts pending MAC and ALU writes instead of the uncommitted bit. Those writes end before the completion and so before the commit, and holding the register to the commit also keeps a committed result in place until its commit event, which the testbench's commit monitor compares against the model. Decrementing at completion rather than after the last group of each source costs the few cycles from the last read to the completion.

Each count compares its register number with the nine sources of the renamed instruction and the nine of each ``read_done`` port, 45 comparisons a register. The matches are summed in pairs, level by level, rather than in a chain of increments. The reorder buffer keeps 81 bits of sources in each entry of the large build.

The matches of the four ``read_done`` ports are summed into a six-bit decrement register, and the count takes it off in the next cycle together with that cycle's increment. With the compares, the sum and the count update in one cycle, the path from ``read_done_valid_i`` into the counts missed the clock. Because the decrement is late and the increment is not, a count is never below the number of readers still running, so a register is never released early. It is released at most one cycle later than it would be with the same-cycle decrement. The hold is taken from the count register alone, which already includes any decrement in flight.

The count of each register and its decrement register sit in a module of their own (``elk_rename_readers``), one instance a register. Rename makes the comparisons and gives each instance its column of matches, so every instance is the same module with no register number in it. Synthesis for the layout keeps it and the free list whole, and the equivalence check proves each instance alone and rename with them as boxes.

Flush
~~~~~

A flush of context ``c`` copies its committed map, after any map commit of the same cycle, into its speculative map, releases its speculative registers, zeroes its count and withdraws its instruction from the rename register in the flush cycle. An instruction of ``c`` offered on ``dec`` in that cycle is not taken.

The flush also zeroes the reader counts and uncommitted bits of every register whose recorded context is ``c``. Only instructions of ``c`` read or write the registers of ``c``, and after the flush none of them is running: a precise trap is taken when every older instruction has completed and every younger one is discarded, and a bus error discards every uncommitted instruction. A completion in the flush cycle is not reported on ``read_done``, so no count falls after it has been zeroed. The flush also drops the decrement in flight and the one decoded from ``read_done`` in the flush cycle, because the count they would come off is zeroed.

Registers of ``c`` that were still uncommitted but whose mapping was committed are named by discarded instructions (only a bus error leaves such registers). Their written bits may be clear for good, and a reader after the restart would wait forever. Rename therefore sends the registers of ``c`` whose uncommitted bit was set on ``vrf_set`` one cycle after the flush, and the register file sets all four written bits of each. For speculative registers of ``c`` this does no harm, because they are released and the next producer clears the bits at its dispatch.

The assertions of the unit state its invariants: no mapped register is free or deferred, the four sets are disjoint and together with ``32 * contexts`` committed mappings account for all physical registers, ``map_i.pold`` equals the committed entry it replaces and belongs to the same context, the per-context count equals the uncommitted registers the context owns, no free or newly taken register is held, a commit names only uncommitted registers, and no reader count falls below zero or past its maximum. The reader checks are taken on the count less the decrement in flight, so an underflow is caught in the cycle of its ``read_done``, and a decrement in flight never exceeds its count.

Reorder buffer and commit
-------------------------

Commit (``elk_commit``) allocates the reorder-buffer entry of each renamed instruction, forwards the instruction to issue, collects completions, commits in order per context and sequences traps and flushes.

Entries
~~~~~~~

The reorder buffer has 64 entries in flops, shared by all contexts.

- Free entries are a 64-bit vector. Allocation takes the lowest free entry with a priority encoder, one instruction a cycle.
- Each context keeps its own age order as a linked list through a next pointer per entry, with a head, a tail and a count per context. The list costs 64 pointers of six bits, where a FIFO of entry numbers per context would cost four times as much.
- An entry holds the context, the low six bits of the instruction number, the opcode, the destination group, ``pdst`` and ``pold``, the sources with their valid bits (``elk_srcs_t``), the status bits busy, done, hazard, past and mapped, the trap cause and a 16-bit information word. A precise trap never carries more than 16 bits of information (``t0`` is the widest), so the upper bits of ``cpl.info`` are not stored.
- The full instruction number is not stored. Entries of a context hold consecutive numbers starting at ``cmt_inum``. The head's number is ``cmt_inum``, and an entry's age is its low bits minus those of ``cmt_inum``. Assertions check both.

Allocation and dispatch
~~~~~~~~~~~~~~~~~~~~~~~

A renamed uop is accepted when an entry is free and, unless it is complete at allocation, the dispatch register can take it. The dispatch register is the single output register towards issue, and ``ren_ready`` sees the issue queues only through ``dsp_ready``.

- An instruction with ``queue`` equal to ``Q_NONE`` is complete at allocation with ``trap`` as its trap, and is not forwarded. For a ring misalignment found at decode the information word is the ring number from word bits 35:34.
- The per-context cap (``cap_rob``) is enforced only through ``rob_room``. ``rob_room[c]`` is high when the context holds at least ``ROOM_MARGIN`` fewer entries than its cap and at least ``ROOM_MARGIN`` entries are free. Ready refuses only when no entry is free, so a context can exceed its cap by the few words already past the front end.
- The dispatch register (``elk_dsp_t``) holds the fields that the issue queues read, and the top level rebuilds ``elk_uop_t`` from it for the issue port, with every other field at zero. It leaves out the trap, which is always ``TRAP_NONE`` for a forwarded instruction, and the destination base and ``pold``, which stay in the entry. The register monitor of the testbench takes those two from the entry.
- A word of a context that has a trap pending or recorded is accepted and dropped. Such words exist only between the trap and its flush, and the flush removes them everywhere else in the same cycle.

Completion and commit
~~~~~~~~~~~~~~~~~~~~~

The four completion ports (load, store, MAC and ALU) write done, trap and information of their entries in the same cycle. An entry is marked hazard at allocation if it may still trap (a decode trap, or any load-queue instruction), and the hazard is cleared by a completion without a trap.

Each cycle the head of every context that is not trapped is examined. Among the contexts whose head is done without a trap and mapped (or being mapped in this cycle, see Map commit), one is picked round-robin, starting after the context that committed last. Its entry returns to the free list and its head advances at the same edge. The commit event is registered, and ``cmt_valid`` and ``cmt`` appear in the next cycle. ``cmt_inum`` of the context advances at that same edge and already counts the instruction shown on ``cmt``.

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

Map commit
~~~~~~~~~~

An entry is past its trap point when it can no longer trap. The past bit is set at allocation for an entry that completes there without a trap, by a completion without a trap, and for a MAC or ALU instruction when it enters its stream slot, which commit sees as ``mi_valid`` or ``ai_valid`` with the entry number from issue (``slot``). Issue drops those valids in a flush cycle of their context, so a slot entry is never reported for a discarded instruction.

Each context keeps a map pointer, the oldest entry whose mapping is not committed, and the number of such entries. The pointer follows the same next pointers as the head. In every cycle each context that is not trapped and whose pointer entry is past is a candidate. One candidate is picked round-robin, after the context picked last, but a context whose head is not mapped yet goes first, because its head cannot commit before its mapping. The picked entry is marked mapped and the pointer moves on. The event is registered and appears on ``map_valid`` and ``map`` (an ``elk_cmt_t``) in the next cycle, in the same cycle as the commit event of the same entry when both were picked together.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - MAC or ALU instruction on ``mi`` or ``ai``
     - s
   * - earliest map commit event, when every older entry of the context is mapped
     - s + 2
   * - gather completion without a trap
     - t
   * - earliest map commit event of the gather, together with its commit event when it is the head
     - t + 2

A flush waits one cycle for a context whose map commit event is on the outputs, as it does for a commit event. Only a bus error can meet a map commit in that way, since a precise trap stops the map pointer at the trapping entry. The assertions check that a map commit takes only a past entry whose number is the next one of its context, that a commit takes only a mapped entry, and that map commits and flushes of one context never meet.

Safe instruction number
~~~~~~~~~~~~~~~~~~~~~~~

Instructions that change MAC lane state (``QLOAD``, ``PV``, ``RESCALE``, ``ACCCLR``) may start only when no older instruction of their context can still trap. The contract allows ``safe_inum`` to equal ``cmt_inum``, which would make each such instruction wait until it is the oldest of its context. We drive a tighter value instead. ``safe_inum`` is ``cmt_inum`` plus the distance from the head to the oldest hazard entry of the context, or plus the context's entry count when it holds no hazard.

For each context a minimum tree over the 64 entries finds that entry. Its key is the entry's six number bits with a wrap bit above them (set when the bits are below those of ``cmt_inum``), so no per-entry subtraction is needed. The oldest hazard's number is its own six bits under the high bits of ``cmt_inum``, with one added to the high bits when it wrapped, and no add follows the tree. Only gathers and decode traps can trap after dispatch, since ring misalignment is found at decode. A lane-state instruction can therefore start as soon as every older gather of its context has completed.

The tree is cut by a register after its third level (eight nodes a context). The high bits of ``cmt_inum`` and the context's end number (``cmt_inum`` plus its entry count) are registered in the same cycle, and ``safe_inum`` is registered after the second half, so it lags the entries by two cycles. This is safe because between flushes the value can only grow, and a flush sets it to the trapping number directly. In the cycle after a flush the cut still holds the flushed entries, so ``safe_inum`` keeps the flush value for that cycle. While a context holds no hazard, ``safe_inum`` can be one below ``cmt_inum`` for a cycle, when an instruction that was complete at allocation commits within two cycles. Issue then lets no lane-state instruction of the context start in that cycle, and the assertion ``a_safe_ahead`` allows exactly that lag.

An assertion checks that a completion with a trap arrives only for a hazard entry, because a trap from an instruction that was not expected to trap would break lane-state precision.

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
- A context whose commit event or map commit event is on the outputs in a cycle is not flushed in that cycle, so no unit ever sees ``cmt`` or ``map`` and ``flush`` of one context together. This arises only for a bus error that arrives in the cycle a commit or map commit of its context is decided.

.. list-table::
   :header-rows: 1

   * - Trap
     - Flush cycle
   * - precise, head done and oldest from cycle D
     - D + 1 to D + ``NUM_CTX``
   * - bus error arriving in cycle E
     - E + 1 to E + ``NUM_CTX`` + 1

A bus error is imprecise by nature. A lane-state instruction that ``safe_inum`` had already let start is discarded by the flush like any other uncommitted instruction, but its effect on the lane state is not undone.

A flush may withdraw a request that is waiting for ready only where the receiver keeps no state for a refused request. Rename's word to commit, commit's dispatch to issue and the scatter store's register-file read fall in the flush cycle of their context, and the ALU's register-file write one cycle after it. The handshake assertions of those ports allow exactly that withdrawal, and hold the payload still in every other case.

Issue queues
------------

Issue (``elk_issue``) holds uops in three queues until their ordering rules let them go. The load, store and arithmetic queues are instances of one module, ``elk_issue_queue``, each with ``IQ_DEPTH`` (16) entries in flops. A queue takes at most one dispatched uop a cycle into its lowest free entry, and its parameters select the ports and rules.

.. list-table::
   :header-rows: 1

   * - Queue
     - Ports
     - Waits for
     - Ordering and other rules
   * - load
     - ``gi``
     - older stores to commit, class room
     - none, oldest ready first
   * - store
     - ``si``
     - ``reg_written`` of ``src_a``
     - every entry of a context in program order (``SCATTER`` and ``FENCE``)
   * - arithmetic
     - ``ai`` (``is_mac`` 0), ``mi`` (``is_mac`` 1)
     - a stream credit of the context
     - a context's MAC entries in program order and its ALU entries in program order, and ``QLOAD``, ``PV``, ``RESCALE`` and ``ACCCLR`` wait for ``safe_inum``

MAC and ALU instructions do not wait for their sources. They go to the stream slots of the MAC array and the ALU, which read the written bits of the register file group by group (see Register file).

Each port has an output register. In every cycle in which that register is empty or being taken, the oldest ready entry for the port moves into it and leaves the queue. This is the issue point. The uop offered to the unit never changes while it waits for ready. The selection is one-hot, and the index and the entry are OR-reduced from it. A flush drops the queue entries of the context and a uop of the context in an output register, whose valid falls in the flush cycle itself. ``iq_empty`` is high when all queues and output registers are empty.

Room is reported per context and queue as for the reorder buffer. A context has room when it holds at least ``ROOM_MARGIN`` entries fewer than ``cap_iq`` and the queue has ``ROOM_MARGIN`` entries free. ``dsp_ready`` refuses only when the target queue is full.

Entries
~~~~~~~

An entry keeps only the fields that the unit behind its queue reads (``elk_issue_pkg``). The ports keep the type ``elk_uop_t``. Each port rebuilds it from the entry, with every other field at zero and ``dec.queue`` set to the queue's own value, so the units behind the ports are unchanged. A field that a unit starts to read must be added to its queue's entry.

.. list-table::
   :header-rows: 1
   :widths: 15 65 20

   * - Queue
     - Fields kept
     - Bits (large build)
   * - load
     - ``dec.ctx``, ``dec.inum`` bits 7:0, ``dec.op``, ``dec.dst.n``, ``dec.word`` bits 33:0, ``dec.cfg.fmt``, ``dec.cfg.seq``, ``dec.cfg.geom``, ``dec.cfg.qos_class``, ``rob``, ``pdst``
     - 180
   * - store
     - ``dec.ctx``, ``dec.inum``, ``dec.op``, ``dec.word`` bits 35:32, ``dec.cfg.vl``, ``dec.cfg.qos_class``, ``dec.cfg.ring``, ``rob``, ``psrc_a[0]``
     - 165
   * - arithmetic
     - ``dec.ctx``, ``dec.inum`` bits 7:0, ``dec.op``, ``dec.is_mac``, ``dec.word`` bits 37:0, ``dec.cfg.fmt``, ``dec.cfg.vl``, ``rob``, ``psrc_a``, ``psrc_b``, ``psrc_c``, ``pdst``
     - 183

A whole uop is 481 bits. The queues compare instruction numbers in eight bits in any case (see Store rule), so the load and arithmetic entries keep only those. The store entry keeps the whole number, because the scatter unit tracks the commit order of fences with it. The source masks that the store queue checks are derived at insertion and kept beside the entry, as before. The assertions that need fields which no entry keeps, such as the source groups of a MAC or ALU instruction, read them from a simulation-only copy of each dispatched uop indexed by its reorder-buffer entry. The program-order assertions of ``mi`` and ``ai`` (``a_mac_order``, ``a_alu_order``) take the whole instruction number from that copy as well. Eight bits cover the instructions a context holds, but not the distance back to the last instruction the context sent on the same port, which exceeds 127 at the start of a round in the small build's row tests.

Age matrix
~~~~~~~~~~

Each queue keeps a 16 by 16 matrix of bits, where bit [j][i] means entry j is older than entry i. On insertion into entry k, row k is cleared and column k is set for each valid entry. For each port, entry i is selected when it requests the port and no requesting entry is older. Age is dispatch order, which is program order within a context and gives the oldest-first choice across contexts.

The ordering rules use the same matrix. An entry of an ordered queue requests only when no older valid entry of the same context and the same port remains in the queue, whether or not that entry is ready. An entry that has moved into the output register has left the queue, and the register delivers in order.

Stream credits
~~~~~~~~~~~~~~

The ``mi`` and ``ai`` ports have no ready. Issue keeps a credit count per context and port, ``MAC_SLOT_DEPTH`` (4) and ``ALU_SLOT_DEPTH`` (4) at reset, and an entry requests its port only while its context has a credit.

- A credit is spent when the uop moves into the output register, and the register is emptied in the next cycle, so ``mi_valid_o`` and ``ai_valid_o`` are one-cycle pulses.
- Each pulse of ``mi_credit_i[c]`` or ``ai_credit_i[c]`` returns one credit. A return when the count is full is an assertion failure.
- A flush of context c sets both of c's counts to full in the flush cycle. The units empty c's slots in the same cycle and send no credit for c then, and issue sends no uop of c, because the flush kills c's entries and output registers.

Class room
~~~~~~~~~~

A ``GATHER`` or ``LOAD`` moves into the ``gi`` register only if its class queue in the scheduler can take ``MAX_GATHER_BURSTS`` (8) bursts for it and for each read of its class that is already past this check and not yet reported ended. The count of reads past the check, ``past_q``, is kept per class.

- The pick is registered before it enters ``past_q``, and the check adds that registered pick, so the pick logic stays out of the count's adder and a class never passes the check twice on one count.
- ``gq_done`` from the gather unit takes one read off its class. The gather unit reports every read it took exactly once, whether its last burst was queued, it trapped or a flush dropped it.
- A read that a flush removes from the ``gi`` register never reached the gather unit, and issue takes it off the count itself.
- The check compares ``class_free`` with ``8 * (past + 1)``. With class queues of 16 entries at most two reads of one class are past the check. Counting each read at eight bursts is an upper bound, and bursts already queued are counted twice, which errs on the safe side.

Hold
~~~~

While ``hold_i`` is high (after retention, from the power controller) nothing is picked and every output valid is low. A uop already in an output register stays there and is offered when the hold ends. This is the one case in which ``gi_valid_o`` or ``si_valid_o`` falls without ready.

Store rule
~~~~~~~~~~

Numbers in the queues are compared in eight bits. A uop in a queue is in the reorder buffer, and its number therefore lies within 64 of ``cmt_inum`` of its context, as does ``safe_inum``. Issue registers ``cmt_inum_i`` and ``safe_inum_i`` before any compare, so both reach the entries a cycle after commit drives them. Each of them only grows between flushes, which makes the late value conservative. Across a flush, an entry of the flushed context exists again at the earliest one cycle after the flush, and by then the registers hold the values the flush set.

The store rule records, per context, the number of the youngest ``SCATTER`` or ``FENCE`` dispatched. Whether that store is still uncommitted is formed per context from registers (the record and the registered ``cmt_inum``, with full 32-bit numbers), and dispatch only selects the bit of its context. A ``GATHER`` or ``LOAD`` dispatched while the store is uncommitted keeps its low eight bits and a wait bit. The bit clears once ``cmt_inum`` passes the store. Since ``cmt_inum`` moves by at most one a cycle, the eight-bit difference cannot skip the crossing. A flush clears the context's store record, since all uncommitted stores of the context are squashed. Without that, a gather after a restart would wait for a number that only younger instructions can reach.

Register clears
~~~~~~~~~~~~~~~

Dispatch sends every ``pdst`` of the uop (``dst.n`` registers) to the register file on ``vrf_clr`` one cycle later, and the register file clears their written bits at the end of that cycle. A consumer of such a register can look up its written bits only after the clear is visible, because it is dispatched after its producer and then spends a cycle in its queue and one in the output register.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Producer dispatched in cycle t, its consumer in t + 1
   * - t
     - producer dispatched
   * - t + 1
     - ``vrf_clr`` at the register file, consumer dispatched
   * - t + 2
     - written bits and ``reg_written`` clear, consumer in its queue and selected
   * - t + 3
     - consumer on ``mi``, ``ai`` or ``si``, earliest lookup of the written bits by a stream slot

The assertions ``a_mac_clear_first`` and ``a_alu_clear_first`` check that no uop on ``mi`` or ``ai`` names a source register whose clear is still in the ``vrf_clr`` register. Registers mapped at reset read as written, since reset sets every written bit.

Gather unit
-----------

The gather unit (``elk_gather``) is a pipeline of five parts: intake and translation (``elk_gather_xlt``), burst generation (``elk_gather_agen``), the burst pool with the ordering probe (``elk_gather_pool``), the read tags with the read reorder buffer and its drain (``elk_gather_tags``), and the per-register burst counts (``elk_gather_preg``). It talks to the scatter unit only through the types of ``elk_mem_pkg``.

Intake and translation
~~~~~~~~~~~~~~~~~~~~~~

- Gathers wait for translation in a queue of four slots, oldest at the head. ``gi`` takes one uop a cycle while a slot is free at the start of the cycle. ``gi_ready_o`` is low in reset and in the first cycle after it.
- ``gi_ready_o`` depends on neither a flush nor the generation stage's ready, which keeps it off both paths. A gather flushed in a slot is marked dropped, finishes its lookups and leaves from the head. The generation stage below offers its job ready the same way.
- A ``GATHER`` or ``SGATHER`` with ``t0 + nt`` above the sequence length is completed with ``TRAP_BOUNDS`` (information ``t0``) and is never translated.
- The oldest slot that has lookups left sends one ``xl_req`` a cycle for each logical block from ``t0 >> 4`` to ``(t0 + nt - 1) >> 4``, so the next gather starts its lookups while the one before waits for its responses. Responses are matched to requests in order, since the translator answers a fixed time after each request, and a response belongs to the oldest slot with a lookup outstanding. A request once offered is held until it is taken.
- The first response that is not a hit stops the requests. A fault then completes the gather with ``TRAP_BT_FAULT`` and the number of that block, which is the lowest faulting block because every lower block hit.
- A miss parks the whole gather in a parking buffer of four entries, with the walk number. A parked gather becomes ready when ``walk_done`` names its walk, or when that walk finished in the two cycles before the miss response arrived (a miss that joined a walk about to end). A ready parked gather takes a slot ahead of new uops and translates all its blocks again. A gather at the head whose walk has already finished goes straight back to the tail. If the parking buffer is full, the gather waits for its walk at the head, and the gathers behind it wait too.
- Every uop taken on ``gi`` gets a gather number, the lowest free one of eight, and keeps it in its slot, in the parking buffer and through every retry until it leaves the unit. Each lookup carries the number and flags the first lookup of a pass, so the translator keeps one pin record per gather. Eight numbers cover four slots and four parking entries, so a free number exists whenever a slot is free.
- ``LOAD`` is not translated. Its address is bits 33:0 of the word times 64.
- ``cnt_xl_stall_o`` is high in a cycle in which some gather waits for a walk, parked and not ready or waiting at the head.

The parking buffer is a departure from the architecture, which parks a gather that misses in the load queue. The load queue has already handed the gather over by then, and keeping it in the gather unit needs no return path into the issue logic. Other gathers keep going while up to four wait for walks.

With a translator that answers in the next cycle, a gather of one block that hits holds its slot for three cycles: one for the lookup, one for the response, and one at the head. Four slots therefore pass one such gather a cycle, and a gather of ``n`` blocks takes ``n`` cycles of lookups. The block addresses are formed from the response as it arrives, ``frame << page_shift`` plus the K or V offset, which is the longest path of the unit.

Burst generation
~~~~~~~~~~~~~~~~

- The stage walks the destination group one element group at a time from group 0. Token ``j`` of the range fills group bytes from ``j * token_bytes``. The frame shift and the K or V offset are added once per block when its translation returns, and the token address follows the formula in the specification, section Memory.
- A burst ends at the end of the register, the end of the logical block, a 4 KiB boundary or the last token, whichever comes first. A burst therefore has one to four beats, and a register whose tokens straddle two pages takes two bursts. A ``LOAD`` burst ends at the register or a 4 KiB boundary.
- Every group of every destination register is written, by a beat or as zero, because the written bits release the consumers. Groups past the last token are written as zero through the drain's write port, one a cycle. ``SGATHER`` writes its four groups the same way, with BF16 element ``i`` set to the K or V scale of block ``(t0 + i) >> 4`` and elements from ``nt`` on zero.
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
- An R beat is registered on arrival, and the tag table is read with the registered ``RID`` in the next cycle. The ID reaches the unit late in the cycle, and a 64-way lookup with the beat count update behind it does not fit.
- Beat ``i`` of a tag is written to row ``4 * tag + i`` in the cycle after it arrives. A beat of a tag discarded by then is counted and not written. ``beat_ret`` returns one fabric credit for each beat received, discarded or not, from a register two cycles after the beat, with the class read from the table by the registered ID.
- An R beat with ``RRESP[1]`` set reports ``rd_err`` two cycles later with the tag's context and the burst address, unless the tag was discarded in the cycle of the beat. Its data is drained like any other beat.
- ``RREADY`` is a register that rises one cycle after reset ends and stays high.

The drain picks, round-robin, a tag with a received beat that is not yet drained and not discarded. It reads the row in the next cycle and writes the register file two cycles after the read. The pick uses only registered state, to keep it off the critical path. A commit or flush therefore reaches the drain through the kill checks of the later stages. Zero and scale writes share the port and alternate with the drain when both wait. The drain checks the tag's discard mark in each stage as it reads the beat, so beats of a squashed gather that arrived before the flush and still wait in the buffer are dropped with the rest. A write is dropped if its tag has been discarded by then, or if a flush of its uncommitted context comes in the cycle of the write.

A tag is freed when every beat has arrived and every beat has drained (or the tag is discarded), with no drain read of it in flight. At most one tag is freed a cycle, lowest first, with one ``slot_ret`` for its class. The tag's register write has left the unit by then.

Register counts
~~~~~~~~~~~~~~~

- Each physical register keeps its gather's ctx, rob, committed bit and store generation, and two counts of at most four: bursts queued in the scheduler and bursts on a tag.
- ``preg_pending_o[p]`` is high while either count is nonzero. Rename frees a register only when its bit is low.
- The tag count falls when the tag is freed, which is after the drain has written or dropped the burst's last beat. A squashed burst whose beats wait in the buffer behind the drain therefore keeps its register pending until they are dropped.
- A flush makes the registers of uncommitted gathers of the context dead. Their queued count goes to zero, since the scheduler removes the same bursts. Their tags drain as discards, and their pending bit falls when the last tag is freed.
- Commits of ``GATHER``, ``LOAD`` and ``SGATHER`` set the committed bit of the tags and registers with the same ctx and rob. A commit and a flush of one context in the same cycle keep the committing gather.

Ended reads and counters
~~~~~~~~~~~~~~~~~~~~~~~~

Every ``GATHER`` and ``LOAD`` taken on ``gi`` ends exactly once: when its last burst is taken on ``bq`` and its completion leaves the table, when it traps, or when a flush drops it in the translation stage, the parking buffer or the completion table. Several can end in one cycle, so each class keeps a count of ends not yet reported, and ``gq_done_valid_o`` reports one a cycle from a register, lowest class first. ``SGATHER`` reads nothing and is not counted.

``cnt_tags_used_o`` is the number of busy tags, from a register.

Block-table translator
----------------------

The translator (``elk_xlate``) caches block-table entries for the gather unit and walks the block table on a miss. Its lookup results, walk choice, next-line fetch, replacement, pins and invalidate rules are visible at the ports and are given in the specification, section Block-table translator. Here we describe how it is built. All state is in flops.

.. list-table::
   :header-rows: 1

   * - State
     - Contents
   * - entry, 64 of them
     - valid, fresh (not hit since install), age (3 bits), sequence id, logical block, fault flag, frame number, K scale and V scale
   * - walk slot, 4 of them
     - state (``WALK_FREE``, ``WALK_ISSUE``, ``WALK_DATA``, ``WALK_INSTALL``, ``WALK_FINISH``), sequence id, line index, address, last entry of the sequence in the line, cancelled and error flags, asked-for and taken masks of 8 bits, beat count, a 64-byte line buffer, and an age row against the other slots
   * - pin record, one for each of the 16 gather numbers
     - context, sequence id, release block, named walk, done seen, the missed entry (none, waiting for the install, or its entry number) and one more entry number
   * - last lookup, one for each gather number
     - whether it hit, its entry number and whether an install has taken that entry since, and whether it wrote the record
   * - lookup register
     - the request, the last block of its sequence, and whether its context was flushed as it was taken
   * - AR order
     - FIFO of walk numbers, so walks go to the scheduler in the order they start

Lookup
~~~~~~

``req_i`` goes into the lookup register without any logic behind it. In the next cycle the registered request is compared with the 64 tags and with the tags of the next line, and the hit entry is selected by an AND-OR of the one-hot hit vector onto ``rsp_o``. The response is therefore not registered at the output, and it keeps the one-cycle timing that the gather unit expects. The join, walk allocation, next-line fetch and pin records are decided in the same cycle from the registered request, so the walk address is formed from a register. The miss-response fields (``XL_MISS`` and the walk number) come from the walk slots in the same way.

Install
~~~~~~~

R beats with an ``RID`` at or above ``WALK_ID_BASE`` fill the walk's line buffer, and the last beat moves the slot to ``WALK_INSTALL``. One slot at a time is selected for install, the lowest-numbered first. Each cycle the selection stage takes the lowest entry of the line that is still to go in (valid and inside the sequence, or asked for by a miss, and not yet taken) and registers its tag and decoded contents. In the next cycle the install stage compares that tag with the 64 tags, writes the entry in place on a match and otherwise into the victim, and updates the pins that wait for it. A slot finishes when nothing is left to take and the install stage no longer holds its entry. A lookup that joins a slot in ``WALK_INSTALL`` sets its asked-for bit and clears its taken bit, so an entry asked for late still goes in before the done. An invalidate cancels the slot, and the install stage drops an entry of the invalidated sequence in the cycle of the invalidate.

The victim is chosen from registered state and the hit vector of the lookup in the same cycle. The hit vector keeps the entry that a pin is about to take from being replaced in the cycle it is pinned, and the mask of entries of the installing walk keeps a line from evicting its own entries.

Replacement
~~~~~~~~~~~

The architecture leaves the policy open. A tree pseudo-LRU over 64 entries lost to streaming gathers, because the entries of a fetched line that had not been used yet were the oldest by the tree and were evicted before their use. The policy of the specification takes used entries first, the most idle first, so a line fetched ahead stays until its gather reaches it. ``top-large-attn_perf`` made 284 walks with the tree and makes 132 with this policy, where every table line of the run is 128 walks. The age is counted in lookups rather than cycles so that it needs no wide counters.

Pins
~~~~

The record of a gather is indexed by the gather number of the lookup, so writing, extending and releasing it need no search of the records. A miss writes it, and the next lookup of the same gather extends it if that lookup hits and is not the first of a pass. The record of a miss that joined or started a walk waits for that walk to install the entry and then holds its entry number. The pinned mask of 64 bits is the OR of the decoded entry numbers of every record. A lookup releases the record of its own gather if the block matches and the named walk has pulsed its done, which costs one block compare after a 16-way select by gather number.

The hit entry of a gather's last lookup is pinned only when the gather misses, possibly many cycles later. An install into that entry in the meantime, including in the cycle of the miss, clears its kept bit, and the miss then pins nothing for it. The install is recognized by the bit of the one-hot victim at the entry's registered index, not by a compare with the encoded victim, to keep the encoder off the path from the pins through the victim pick into the pin records. The retry looks that block up again and pins it if it misses there. A flush of the context or an invalidate of the sequence drops a record. The translator takes ``flush_valid_i`` and ``flush_ctx_i`` for this, which are the commit unit's flush at the top, and a record is not written for a lookup whose context was flushed in the cycle it was taken or compared, since the gather unit drops that gather.

The architecture lets the next-line fetch take any free walk. We start it only when at least two walks are free, so that it never takes the last free walk from a demand miss. ``req_ready_o`` and ``rready_o`` rise one cycle after reset.

Memory QoS scheduler
--------------------

The scheduler (``elk_qos``) decides which queued burst goes on AR next. Its registers, eligibility, the pick and grant rules, both arbitration modes and the AR fields are specified in the specification, section Memory QoS, and this section gives its structure. A burst is picked in one cycle from registered state, checked and granted in the next, and sent from a two-entry AR buffer.

.. list-table::
   :header-rows: 1

   * - Part
     - Module
     - Contents
   * - class queues
     - ``elk_qos_queue``, one per class
     - 16 bursts each, the head and the entry behind it, a registered count of free entries for ``class_free_o``, commit marking and flush removal matched by ctx and rob
   * - strides
     - ``elk_qos_stride_rom``
     - constant table generated by ``rtl/qos/gen_stride_table.py``, read when a weight is written, so the pick has no divider
   * - credits
     - ``elk_qos``
     - per class, tags held (``slot_ret`` returns one) and beats in flight (``beat_ret`` returns one), and the tags held by all classes
   * - WFQ tags
     - ``elk_qos``
     - virtual times of the weighted classes and of the classes of weight 0, start tag and stale flag per class, 26 bits
   * - pick register
     - ``elk_qos``
     - class (also one-hot, for the second-entry select), burst, whether it was live and picked in table mode, and the start tag and virtual times before the pick
   * - table mode
     - ``elk_qos_table``
     - high and low tables of 64 entries, the current entry of each level as a mask of the entries after it, with its class and bytes left, registered candidates and search result, high-priority byte count, and what the pick in flight charged
   * - AR buffer
     - ``elk_qos``
     - three entries of ``ARID``, ``ARADDR``, ``ARLEN`` and ``ARQOS``, of walks and granted bursts

Pipeline
~~~~~~~~

The scheduler works in two stages:

- Pick. Eligibility comes from the live bit at the head of each queue and the credit counters, all registers. For the class of a pick that waits for its grant, the second entry of the queue and the counters plus the waiting burst are used, selected by a one-hot register of that class. Classes of weight 0 are masked off while a weighted class is eligible. In byte-metered mode every contending class computes its finish tag. The cost of a head burst of one to four beats is the stride shifted and added, with no multiplier. The winner is picked by a matrix of 28 pairwise comparisons, each a subtraction modulo 2^26 whose sign bit orders the two tags, with ties to the lower class. In table mode ``elk_qos_table`` names the class instead. The pick needs ``tag_avail``, low ``hold_i``, no cancel in the grant stage and a free AR buffer entry, or two free entries and two free tags while a pick waits. It writes the pick register and charges the class at once.
- Grant. The picked burst is checked against the counters, the flush and commit of this cycle, ``tag_avail``, ``hold_i``, the AR buffer and an offered walk. It then pops its queue, counts its tag and beats, and enters the AR buffer. A failed check cancels the pick, which restores the start tag and virtual times saved in the pick register, or the table's bytes left and high-priority count.

A pick is made in the cycle its predecessor is granted, so a grant can come every cycle. The read-tag unit offers one free tag, so the scheduler keeps its own count of the tags held by all classes (``tags_held_q``, up at a grant and down at ``slot_ret``), which equals the busy tags of that unit, and a pick behind a waiting one needs two free. The AR buffer has three entries, so that a grant a cycle keeps going while ``ARREADY`` is high in every cycle. The counters that the pick reads hold every earlier grant but the one in the grant stage, and that one is added for its own class.

A cancel gives back the charge of its pick, which the pick in the same cycle has already built on. That pick is dropped, so the registered state holds at most one charge not yet granted and a cancel restores exactly what its pick took.

The table search is split in two registered steps. The entries whose class is eligible are registered first as a 64-bit candidate vector per level, and the first candidate after the current entry is found from it and registered in the second. A result is used only if the current entry has not moved since, so a level moves at most every other cycle. A level can move in the cycle its pick is granted, but the table neither moves nor picks in the cycle of a cancel, so a cancelled pick always restores the entry it charged.

The current entry of a level is held as the mask of the entries after it (``cur_above_q``), not as an index, so that the search cycle has no index decode and no carry chain. The second step works as follows:

- The candidates under the mask, and all candidates, are each ORed upward in six shift steps, which sets every bit from the lowest candidate up.
- The first result is used if it holds any candidate, and the second if not, which wraps the search round to the lowest entry.
- The lowest set bit of the chosen result gives ``next_index_q``, and the result shifted up by one bit gives ``next_above_q``.

A move loads ``next_above_q`` into the mask, and ``next_index_q`` only reads the new entry's class and weight. Out of reset and while table mode is off the mask is empty, which stands for index 63, so the first search of a level starts at entry 0. An assertion checks that the mask holds every entry above some entry and no other.

What is seen late, and why it is safe:

- A tag or beat returned in cycle ``t`` is seen by the pick in ``t + 1``, and a cancelled pick can delay a grant by two cycles. Both only delay service.
- The waiting class is judged on its second entry even in the cycle its pick is cancelled. It can then be marked stale and restamped from the virtual time, as any class that stops being eligible.
- A burst removed by a flush in the pick cycle can still be picked, because the pick reads the registered live bit. The grant stage compares the flush with the picked burst and cancels it.
- A write that lowers ``QOS_QUOTA`` or ``QOS_CREDIT`` in the pick cycle is caught by the grant check, which reads the registers as written.
- Used-up credit is never seen late. The only grants that the pick's counters miss are its own and the one in the grant stage, which the pick adds for its class, and the check before the grant reads the counters of that cycle.

No grant and no ``walk_ready_o`` depends on ``ARREADY`` in the same cycle, because the AR buffer's room is taken from its registered occupancy. An offered walk takes the buffer entry ahead of a grant, and the grant is then cancelled. Register reads are registered, which gives the front end's second wait state on the QoS window.

Scatter unit
------------

The scatter unit (``elk_scatter``) is built from the store buffer (``elk_scatter_store``) with the converter and packer of ``QSCATTER`` (``elk_scatter_quant``, ``elk_scatter_pack``), the ring address generator (``elk_scatter_merge``), the combining lines (``elk_scatter_lines``), the AXI write channels (``elk_scatter_axi``) the order block for store generations, fences, claims and completions (``elk_scatter_order``), and the claim engine (``elk_scatter_claim``).

Store buffer
~~~~~~~~~~~~

The store data sits in a RAM of 16 entries of one element group (``STORE_ENTRIES``), shared by the contexts, with eight store records.

- ``si_ready_o`` is low in reset and in the first cycle after it. ``SCATTER`` is taken when a store record is free, the pool has at least four free entries, and the context holds at most ``CAPS[c]`` bits 31:24 minus four entries, or none. Room is judged for a whole register from a registered copy of the cap, so that the ready does not depend on the offered scatter's size and stays off the critical path. A context with no entries can always take one scatter whatever its cap.
- A scatter then takes ``ceil(vl * 2^es / GB)`` entries, lowest first. ``store_data_room_o[c]`` is high when both the pool and the context's cap leave at least four entries.
- Source groups are read on the ``vrf_sc`` port in intake order, one read a cycle, and the data goes to the store-data RAM when it returns. The store completes in the cycle after its last group is written.
- A commit of ``OP_SCATTER`` or ``OP_QSCATTER`` marks the store committed and queues it for the merge, in commit order. A flush frees the uncommitted stores of the context, and register reads of theirs still in flight are dropped when they return.

Quantize-on-write
~~~~~~~~~~~~~~~~~

A ``QSCATTER`` uses the store buffer as a ``SCATTER`` does, with a store record, store-data entries, commit and merge. Only the path from the register read to the entries differs. The record keeps the destination format, the BF16 multiplier and a saturation count, and its byte count is ``vl``, so the merge sees an ordinary store of ``vl`` bytes in ``ceil(vl / GB)`` entries. The read queue entry holds the number of source groups, ``ceil(2 * vl / GB)``, which are read one a cycle as for a ``SCATTER``.

The converter (``elk_scatter_quant``) takes one source group a cycle, ``GB / 2`` BF16 elements (32 in the large build, 8 in the small), and has no back-pressure. It has a fixed latency of three cycles:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Stage
     - Work
   * - Input
     - register of the returned group, its format, multiplier and tag
   * - Product
     - special cases (NaN, infinity, zero) and the 8-by-8-bit significand product of every element, and beside the multiplier, from the exponents alone, the shift, the overflow and the E4M3 exponent field for both values of the product's top bit
   * - Rounding
     - selection by the product's top bit, right shift with sticky bit, round to nearest even, saturation and encoding, then the output register with one saturation bit for each element below ``vl``

Both formats share one shifter. The product is shifted so that the kept bits land in one 8-bit field, which holds the integer for INT8 and the hidden bit with three fraction bits for E4M3. An E4M3 result below ``2^-6`` only adds to the shift. The product is never normalized, because the shift chosen by its top bit absorbs the one-bit difference, and this keeps every exponent addition out of the rounding stage. The rounding stage had 63 ps of slack in synthesis with the exponent arithmetic in it, and none of its paths is now among the worst of the unit. The E4M3 code is formed as the biased exponent and the fraction plus the rounding increment, so the carry of a rounding moves into the exponent by itself and saturation is a comparison of the code with 0x7E.

The packer (``elk_scatter_pack``) holds the lower half of an output group (an even source group) in one register until the upper half arrives, and then writes the entry whole, because the store-data RAM has no write mask. An odd last group is written alone. One register is enough because the groups of one store are read back to back, so the halves of two stores never interleave. The saturation count of the entry is added to the record at the write, and the store completes in the cycle after its last entry write. At commit the record's count is registered and goes to ``CNT_QSAT`` as an event of the next cycle.

A ``SCATTER`` writes its entries when its data returns, so it would meet a converted group at the single write port and in the completion register. We therefore hold a ``SCATTER`` read while a ``QSCATTER`` group is in the return queue, the converter or the packer. A ``QSCATTER`` never waits for a ``SCATTER``, and a ``SCATTER`` right after a ``QSCATTER`` loses the few cycles that its last groups take to drain.

Flush of a QSCATTER
^^^^^^^^^^^^^^^^^^^

The converter and the packer lie after the point where a ``SCATTER`` drops the groups of a flushed store, so they handle a flush themselves.

- Every group carries its record number, context, entry and half, and the flush epoch of its context when its data returned. The store buffer keeps a two-bit epoch for each context, which a flush of the context advances.
- A flush removes its context's groups from every converter stage and clears the packer's held half if it belongs to the context, in the flush cycle.
- The entry write drops a group whose record is no longer valid, is committed, belongs to another context, or whose epoch has moved on. After the clear above no such group remains, because the flush also removes the converter's output in the flush cycle, so the drop never fires. The check stays as a guard for entries that have been taken again, and the assertion ``QuantGroupLive`` reports any group it would drop.

A flush frees the record and entries at once, and another context's ``QSCATTER`` can take them in the next cycle. Its first group finds the packer empty, so it never pairs with a half of the flushed store, and the packer never waits for a group that will not come. The unit testbench flushes a ``QSCATTER`` from 0 to 9 cycles after its first source read, with another context's ``QSCATTER`` offered at once, and checks both rings.

Ring addresses and combining lines
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The merge reads one group of the oldest committed store every two cycles, or three when the group straddles two lines. A group at ring offset ``o`` goes to line ``base + (o & ~63)`` and, if it runs past that line, to the next line, which is ``base`` when the ring ends there. Both line addresses are formed in the stage before the data, so a piece leaves with its address in a register. Ring base and size are multiples of 64, which makes the ring end a line boundary, and a store that runs past it is split into a line at the end and a line at the base.
- There are eight lines of 64 bytes with a byte mask. They are flops rather than RAM, because bytes are merged under a mask. ``AWID`` is the line index.
- Each ring of each context has at most one open line. The bytes of a committed store merge into it when the addresses match, and otherwise take a new line and close the old one. A line only ever holds committed bytes, all from one context.
- A line closes when it is full, when the next store of its ring moves on to another line, in the cycle after a gather's probe hits it, when a new line of its address is taken, when a fence of its context is the oldest instruction and the context has no store left to merge, on ``quiesce_i``, after ``IDLE_CLOSE`` (64) cycles without a merge, or when a store finds no free line, in which case every open line closes.
- A new line records the busy lines with the same address and is not written before they are acknowledged. It also closes every open line of its address, in any ring or context, because bytes merged later into an older line would be written first and then overwritten by the new one. Only the youngest line of an address takes bytes, so one line address never has two writes outstanding, and stores to the same bytes reach memory in commit order.
- The probe compares each busy line of the context for equality with the burst's first line address plus 0 to ``PROBE_SPAN`` lines (3 on the large build, 1 on the small one), limited by the burst's length. The hits are registered and go back to the gather unit as ``probe_lines``. The same registered hits close the lines, so a probed line takes the bytes of the probe cycle and no more, as if it had closed in that cycle.
- Each line is one burst of ``64 / GB`` beats with ``WSTRB`` from its byte mask. The beats leave through a W output register, which loads whenever it is empty or its beat is taken. A line's bytes stay until its B response, which comes only after its last beat has left the register. ``BREADY`` rises one cycle after reset. A B error reports ``wr_err`` one cycle later with the line's context and address.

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

Claim engine
~~~~~~~~~~~~

A ``CLAIM`` enters the scatter unit on ``si`` as a ``FENCE`` does and takes its context's fence slot in the order block, with a claim bit and its arguments: ``t``, the sequence id, length and table base, and ``page_shift``. The issue unit carries these in the store-queue entry's ring field, which a ``CLAIM`` does not use, so the entry does not grow. ``fence_busy`` is the fence slot's flop, and issue keeps a second ``FENCE`` or ``CLAIM`` of the context out of the store port while it is high or while the port register holds one, so a claim waiting for the engine never holds the port.

When the slot's fence condition holds, the order block offers the claim to the engine. A round-robin pick, starting after the context served last, starts one claim in a cycle in which the engine is idle, ``hold`` is low and the context is not being flushed. The slot then keeps a started bit, so a claim is given to the engine once. Completions leave on ``cpl_store`` with store completions first, then the engine's, which waits in the engine until taken, then fences.

The engine (``elk_scatter_claim``) is a sequencer with one state for each step of the specification and a test state after each read:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - State
     - Work
   * - ``CS_BOUNDS``
     - bounds test, and the line address of the entry
   * - ``CS_ENTRY``, ``CS_ENTRY_TEST``
     - entry read, valid test, and the line address of the old frame's count
   * - ``CS_COUNT``, ``CS_COUNT_TEST``
     - count read, and the test for 0, 1 and above
   * - ``CS_FREE_TEST``, ``CS_FREE``
     - empty test against the registered head and tail, and the ring read
   * - ``CS_SETUP``
     - first lines of both frames and the line count of the page, and the line address of the new frame's count
   * - ``CS_COPY``
     - up to four line reads in flight and their writes
   * - ``CS_UPDATE``
     - the three update writes, one at a time
   * - ``CS_INV``
     - invalidate of the sequence id
   * - ``CS_DONE``
     - completion, held until the order block takes it
   * - ``CS_DRAIN``
     - after a flush or an error, waits for every outstanding response

One 34-bit adder forms every table line address, each in the state before the address is used, so no address add shares a cycle with a read's data. The single reads of the entry, count and ring word use slot 0 of the copy buffer.

- Copy buffer. Four line slots of 64 bytes in flops, each with its line number and a state: read offered, line in, or AW taken. R beats from the top's registered beat are registered once more with their beat number and written into the slot in the next cycle. Reads are offered in line order into the next slot once it is free, and a slot is written out whole when its last beat is in. A read offer is registered, held until the scheduler takes it, and followed by at least 15 cycles without an offer.
- Writes. The engine offers one line at a time to ``elk_scatter_axi``, which takes it at AW in turn with the combining lines. Both share the W queue, which holds 16 entries, so claim writes and lines keep their AW order on W. W data comes from the copy slot, or, for an update write, from one 64-bit word repeated over the line under a strobe of the count's two bytes or the entry's eight. At most eight engine writes wait for B, and B responses with ``BID`` 8 come back to the engine in order.
- Updates. Each update write is offered after the B response of the one before. The head advance to the register block is combinational from the B of the first, so ``FREE_HEAD`` moves in the cycle of that response, whatever its value.
- Errors. An error response stops the engine at once, as a flush would, and it reports the error on the unit's ``wr_err`` port with the line address, after any line error of the same cycle. An error on the entry read instead completes the claim with a block-table fault. Errors on responses after a stop are not reported.
- Flush. A flush of the claim's context stops it in any state. Offers not yet taken are withdrawn, except a read offer, which stays until the scheduler takes it, and its beats are then dropped. The engine drains, sends the invalidate if an update write had been taken, and goes idle without a completion. The order block frees the slot in the flush cycle.
- Results. The engine keeps the frame and the copied bit of each context's last completed claim, and writes ``CLAIM_RESULT`` and the ``CNT_COPIES`` event from a register in the cycle after the claim's commit, which the unit finds on ``cmt`` by its opcode.

``claim_busy`` is high in every state but ``CS_IDLE``. It keeps the scatter unit from idle and is ORed into the read activity that the power controller's run decision uses, so a quiescence request while the engine serves or drains a claim is denied at once.

A ``page_shift`` below 7 copies one line, and the reset geometry therefore copies one line.

Outside the scatter unit
^^^^^^^^^^^^^^^^^^^^^^^^

- Scheduler. A claim read is taken into a one-entry register and goes to AR after walks and before data grants, with ``ARID = CLAIM_ID_BASE + slot`` and the other AR fields of a walk. The AR register's input is an AND-OR of the three sources, selected by the walk's valid and the claim register's valid, so the grant's path gains no mux level.
- Top. R beats go to the gather unit below ``WALK_ID_BASE``, to the translator from ``WALK_ID_BASE`` to ``CLAIM_ID_BASE - 1``, and to the scatter unit above that.
- Translator. The engine's invalidate enters beside ``XLATE_INV``, which goes first in a cycle where both come. The engine's request comes from a flop.
- Commit. A ``CLAIM`` is a hazard from allocation, so the safe number stops at it until it completes.
- Register block. The claim registers drive ``claim_regs`` from their flops. An APB write of ``FREE_HEAD`` wins over an advance in the same cycle, and a head or tail value not below ``FREE_SIZE`` is dropped.

Register file
-------------

The register file (``elk_vrf``) has four banks, each an ``elk_ram_1r1w`` of ``NUM_PREGS`` words of ``GROUP_W`` bits. Group g of physical register p is held in bank ``(g + p) mod 4`` (``vrf_bank``), at word p. A stream walks its groups on consecutive cycles and so walks the banks in turn, and the one-group steps of the softmax, which all use group 0, spread over the four banks. Each bank has a fixed-priority write arbiter and read arbiter, and each port asks for one bank a cycle.

.. list-table::
   :header-rows: 1

   * - Priority
     - Write ports
     - Read ports
   * - 1
     - ``gw``, gather drain (never refused)
     - ``mkv``, MAC KV stream
   * - 2
     - ``mw``, MAC array
     - ``aa``, ALU stream A
   * - 3
     - ``aw``, ALU
     - ``ab``, ALU stream B
   * - 4
     -
     - ``max``, MAC auxiliary fetch
   * - 5
     -
     - ``sc``, scatter

Reads are request and grant. A request that is not granted may be withdrawn or changed in the next cycle. The MAC KV read is first in every bank, and the ALU never asks for the bank of the KV read of the same cycle, so the KV read is always granted, one a cycle. ``cnt_rd_o`` is the number of reads granted in the cycle before, from a register, since it only feeds a counter.

The grants and the kept writes are registered, and each bank sees its read and write a cycle after the grant. Reads and writes move together, so a bank sees them in the order they were granted, and no address or arbitration logic of a port reaches a macro pin. The read data leave from the RAM through the bank select without a register of their own, and each reader's data are held from its ``rvalid`` until the next one. ``rvalid`` therefore follows the grant by exactly ``VRF_RD_LAT`` (2) cycles, as before.

The drain write is a plain valid, and the MAC and ALU writes are valid/ready channels.

Written bits
~~~~~~~~~~~~

One bit per register and logical group tells whether the group has been written since the register got its producer.

- ``clr`` clears the four bits of up to four registers a cycle, any kept write sets its bit, ``set_i`` from rename sets all four bits of each register it names, and reset sets them all. A clear, a write and a set in one cycle act in that order, and assertions check that neither a kept write nor a set meets a clear of its register.
- ``written_o`` is the bit register, and ``reg_written_o`` is a register holding the AND of each register's four bits, in step with ``written_o``.
- ``wr_done_valid_o`` and ``wr_done_o`` show the writes kept in this cycle, one per writer, for the stream slots' one-cycle bypass. A dropped write is not shown.

The read path does not look at the written bits. Each reader looks them up itself before it asks, and the assertion ``a_grant_written`` checks that every granted read is of a written group. A write in cycle t sets its bit for t + 1, when a read reaches the RAM a cycle after the write, so the RAM never has to return data written in the same cycle.

Flush epochs
~~~~~~~~~~~~

A MAC or ALU write (``elk_vrf_ewr_t``) carries its context and the flush epoch the instruction took when it entered its slot. The write is taken and dropped when its epoch differs from ``epoch_i`` of its context, or when ``flush_valid_i`` names its context in this cycle. Ready is given, nothing is written and no bit is set. Commit (``elk_commit``) increments ``epoch_o`` of a context in the cycle after each flush of it. The epoch is two bits wide, so a write would have to wait through four flushes of its context to slip through, far longer than the MAC and ALU pipelines.

The epoch still serves after the early release. A flush never meets a write of an instruction older than its number, because a precise trap waits until every older instruction has completed and a bus error discards every uncommitted instruction, mapped or not. The specification lists this as a departure from writes numbered by instruction.

No port is granted in reset or in the first cycle after it. The RAM contents are kept through reset.

MAC array
---------

The MAC array (``elk_mac``) streams one element group of K or V a cycle from the register file past the query heads and output accumulators that it keeps for each context. Each context has a stream slot, which holds the instruction in progress and the next ones in program order. Every cycle one slot is picked, and one step of its head instruction enters an in-order pipeline. Each step keeps its place to the end, and lane state is read and written only at fixed stages. The order of steps is then the order of lane-state updates, so most hazards disappear by construction, and a context that waits for memory costs no cycle of the others.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``elk_mac``
     - sideband pipeline, operand pipeline, clock gates, lane and head instances, MAC count, lane-group requests, event counters
   * - ``elk_mac_ctrl``
     - stream slots of every context, age order, written lookup, pick, issue register with the KV request, recorded formats, credits
   * - ``elk_mac_aux``
     - auxiliary fetch and the operand latches of every slot entry
   * - ``elk_mac_unpack``
     - KV element unpack to BF16 and query-group placement, one element group a cycle
   * - ``elk_mac_lane``
     - query slices and accumulator rows of every context, query operand select, QK products, two-stage PV multiply, row read and forwarding, two-stage accumulate, readout words
   * - ``elk_mac_reduce``
     - one head's block-aligned group sum, one instance per head
   * - ``elk_mac_score``
     - tree of each token's group sums, INT8 K scale and masks, score buffers (two more than contexts) and their writes
   * - ``elk_mac_out``
     - readout crossbar and queue, lane-state completion queue, write register, completions
   * - ``elk_mac_pkg``
     - slot and entry types, stage numbers, FP32, BF16, FP8 and INT8 functions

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
     - row ``g mod R``, position ``2*floor(g/R) + k``
   * - FP8, INT8
     - 4
     - ``g*GB + 4i + k``
     - row ``g``, position ``k``

Either way a lane holds ``128 / NUM_LANES`` dimensions of each head (8 in the large build, 32 in the small one), as ``R = 128 / GB`` rows of four positions (2 rows in the large build, 8 in the small one). For each context and head a lane keeps that many BF16 query values and FP32 accumulators. A row of one context holds the four positions of all eight heads, 1,024 bits of accumulators, and is what a step reads and writes. The BF16 layout puts consecutive groups in different rows, so that in every format a token's groups sweep the rows in order (once in FP8 and INT8, twice in BF16), and a context never writes one row in two consecutive steps. The two layouts bring different dimensions to a lane, so a lane keeps each context's query twice, once in the BF16 layout and once in the 8-bit layout that FP8 and INT8 share. Every ``QLOAD`` writes both whatever its format, and a ``QK`` reads the image of its own format, so the scores do not depend on the formats under which the slices were loaded. The accumulator layout follows the format recorded at ``ACCCLR``. ``QK`` and ``PV`` take their format from the instruction, and an assertion checks that it equals the recorded one.

.. list-table::
   :header-rows: 1

   * - State of one lane
     - Large
     - Small
   * - Query, all contexts, both layouts
     - 8,192 bits
     - 16,384 bits
   * - Accumulators, all contexts
     - 8,192 bits
     - 16,384 bits
   * - Accumulator rows of 1,024 bits, all contexts
     - 8
     - 16

``QLOAD`` and ``ACCRD`` move a run of one head's dimensions. A query group carries ``GB/2`` BF16 values, which in the BF16 layout go to elements 2i and 2i+1 of each lane and in the 8-bit layout to half of the lanes, four each. Each query group is taken twice, first placed in the BF16 layout and then in the 8-bit one. The unpack stage does this placement, and a lane writes only its own slots of the image of the step's layout. An ``ACCRD`` group carries ``GB/4`` FP32 values. Each lane presents the four (8-bit layout) or two (BF16 layout) accumulators of the addressed head and slot group, and the readout crossbar picks output element ``p`` from lane ``(off + p) / W``, where ``off`` is the offset of the run inside the lane span and ``W`` is 4 or 2. The register image is therefore in dimension order whatever the lane layout.

Stream slots
~~~~~~~~~~~~

A context's slot has ``MAC_SLOT_DEPTH`` (4) entries, used as a FIFO. The issue unit sends an instruction on ``mi`` when it holds a credit for the context, and we return one on ``mi_credit_o[c]`` in the cycle after an entry is freed. An entry is freed when its last step is picked, because the step takes its operands along. The instruction records its context's epoch (``epoch_i``) as it enters. A new entry is marked younger than every entry held, in a 16 x 16 age matrix (8 x 8 in the small build).

A step is one KV group of ``QK`` or ``PV`` (``4n`` steps), one query group of ``QLOAD`` in one layout (``8n``), one readout group of ``ACCRD`` (``4n``), or one accumulator row of ``RESCALE`` or ``ACCCLR`` (``R`` steps, rows 0 to ``R - 1``). Steps of one instruction go in register and group order, which is token order and, inside a token, group order. A group that arrives early waits for the ones before it.

The pick is register to register. Every cycle each slot looks up the written bits of three groups of its head (the next one, the one after, and the first group of the entry behind the head), each ORed with the register file's write bypass of that cycle. One of them is registered as ``kv_ok``, chosen by whether the slot is picked and whether the step is its last. A slot is eligible when:

- it holds an instruction whose operand reads have all returned,
- its next group is written (``kv_ok``), if the step reads one,
- a score buffer is free for the first step of a ``QK``, a readout-queue entry for an ``ACCRD`` step, and a completion-queue entry for the last step of a lane-state instruction,
- it did not pick a ``QLOAD`` step in the last cycle, if the step is a ``QK`` group,
- every lane group is enabled.

Of the eligible slots the one whose head arrived first is picked, and its step goes into the issue register. ``kv_valid_o`` and ``kv_addr_o`` come straight from that register, so the ALU sees the KV bank a cycle ahead and the request is always granted. The pick therefore never waits for the grant. An assertion (``KvNeverRefused``) fails on a refused request, and ``cnt_kv_conflict_o`` counts such cycles. Because a slot whose group is not written is not eligible, it costs no cycle, and the next picked slot follows with no bubble. Instructions of all contexts reach one group a cycle this way.

Auxiliary fetch
~~~~~~~~~~~~~~~

``elk_mac_aux`` fills the operand latches of each entry: probabilities (``vs2``, bytes ``po*16`` onwards) and INT8 scales (``vs3``, bytes ``so*2`` onwards) for ``PV``, INT8 scales and, with ``mk``, masks (``vs2``, bytes ``mo`` to ``mo + T - 1``) for ``QK``, and ``vs2`` elements 0 to 7 for ``RESCALE``. Each context offers the first entry from its head that still needs a group. The written bit of that group is looked up a cycle ahead and kept with its address, and the context requests only while its candidate still has that address. Contexts take the auxiliary port in turn. The port has the lowest priority but one, so a request is often refused. It is then offered again, or changed, in the next cycle. Each returning group fills all tokens or heads whose bytes it holds, and the rescale exponent is converted as it is latched. Operands of the next instructions are fetched while the head streams, so they cost no KV cycles.

A masked ``QK`` takes the fetch stream that ``PV`` uses for probabilities, one group of ``vs2``, or two when its mask bytes cross a group boundary. Token ``j``'s mask byte goes into the low byte of head 0 of the entry's probability latch for token ``j``, which a ``QK`` does not otherwise use, so the masks need no storage of their own. The entry turns ready only when both streams are done, as for ``PV``, so its first step never issues before its masks are in. Mask reads count in ``CNT_VRF_RD`` as probability reads do, and a wait for an unwritten mask register is a wait for an auxiliary operand, which ``cnt_wait_o`` does not count. A flush discards the entry with its latched masks and kills its reads in flight like any other.

Every step carries its context, epoch, format, token, group, head, offset, destination, the token's K scale and its mask. The pick reads the mask from the latch beside the K scale. It forces all eight bits set unless the entry is a ``QK`` with ``mk = 1``, because an unmasked entry's latch still holds the probabilities of an earlier ``PV``. That gate sits on the candidate's data beside the K scale's token select, not on the pick's decision. The token's probabilities and V scale ride in a parallel operand pipeline, where the INT8 probability is multiplied by the V scale one stage after issue.

Pipeline
~~~~~~~~

Stages are counted in cycles after the KV request. The pick is one cycle before stage 0.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - step in the issue register, KV request granted
   * - 2
     - KV data returns, element unpack into the lane input registers (query groups into a register of their own), query operands of the step selected from the image of its format and registered
   * - 3
     - QK product records (sign, exponent sum, 8x8 significand product) and lane maximum exponent, PV 24 x 8 significand product, ``QLOAD`` writes the query image of its layout
   * - 4
     - PV product rounded to FP32 and placed at its row positions, accumulator row read, QK largest exponent over the lanes
   * - 5
     - forwarding and FP32 add alignment, ``RESCALE`` exponent adjust and ``ACCCLR`` zero, QK alignment and truncation, lane-state completion queued
   * - 6
     - PV add, normalize and round, row write, ``ACCRD`` row taken, QK adder tree first level
   * - 7
     - ``ACCRD`` crossbar into the readout queue, QK adder tree
   * - 8
     - QK adder tree, 64 terms to one in the large build, four terms a stage
   * - 9, 10
     - QK group sum normalized, then rounded to FP32
   * - 11 + 2k
     - level ``k`` of the token tree (``k`` from 0 to ``L - 1``), a left half kept for its context, a right half aligned against it, or a root passed on
   * - 12 + 2k
     - level ``k`` add completed, normalized and rounded
   * - 11 + 2L
     - INT8 K scale multiplied into a significand product register, root or negative infinity registered by mask bit
   * - 12 + 2L
     - the product or the registered value written to the score buffer, the buffer ready after the token's last score

``L`` is the depth of the build's deepest tree, 2 in the large build and 4 in the small one.

.. list-table::
   :header-rows: 1

   * - Latency from the last step at stage 0
     - Cycles
   * - ``ACCRD``, last write request
     - 9
   * - ``QK``, first of four write requests
     - 15 + 2L (19 large, 23 small)
   * - lane-state instruction, completion
     - 7
   * - accepted last write to completion
     - 1

Each lane reads one accumulator row in stage 4, through one select, and writes one row at the end of stage 6, through one write port. The row to write is decoded in stage 5 and registered, so the row enables wait only for the slot's live bit. The step two places ahead writes its row at the end of this step's stage 4, in the cycle of the read, so stage 5 takes that row from the write register instead, on a select decided in stage 4 from the two steps' contexts and rows. The next token of the same context meets the same row ``R`` steps later (two in the large build, eight in the small one), and steps of other contexts only widen that distance, so the PV stream runs at one group a cycle. No PV or rescale step comes one place behind a step that writes the same row, because every instruction that writes sweeps the rows in order, and an assertion (``RowDistance``) checks it. ``ACCRD`` takes its row in stage 6, where a write of the same row one place ahead is forwarded as well. The stage 5 select is registered once for each head, so that each copy drives the 128 bits of one head's accumulators and the select's fan-out tree stays off the add alignment.

``RESCALE`` and ``ACCCLR`` stream one row a cycle through stages 4 to 6, interleaved with the steps of other contexts. They cost their own context ``R`` cycles, which in the attention kernel of the large build is 2 cycles a 32-token block against 128 cycles of KV groups, and need no gap before a ``PV``. ``QLOAD`` writes the query in stage 3 and ``QK`` selects its query operands in stage 2, so a ``QK`` step waits one cycle after a ``QLOAD`` step of its own context, and other contexts fill that cycle.

Lane state stays in flops. A row is 1,024 bits and a lane holds 8 rows (large) or 16 (small), so the RAM wrapper would map each lane onto 16 macros of 64 x 64 bits, 12% or 25% used. That is 256 macros in the large build and 64 in the small one, each of 229 um2 and about 200 pins, where the flops of a large-build lane's rows take about the same area. The small build's layout already fails at the register-file macros' pin edges, so we keep the rows in flops, and the Cell count section gives what they cost.

Arithmetic
~~~~~~~~~~

The results are defined in the specification, section Numerics. The array computes them as follows.

- Unpack converts every KV element to BF16 exactly. FP8 E4M3 subnormals become normal BF16 by their leading one, and INT8 becomes sign, exponent ``127 + p`` of the leading one, and the remaining bits.
- A QK product is kept as a record (nonzero, special, sign, ``x = eq + ek - 268``, ``M = Mq * Mk``) rather than as a float. The largest ``x`` of a group is found in two steps, within a lane and then across lanes.
- Every product is aligned with ``floor(M * 2^14 >> (X - x))`` and its sign, zero at a shift of 30 or more, and the terms are summed exactly as 40-bit integers. The sum is converted to FP32 once, with one rounding, and a special operand forces NaN.
- The group sums of a token are added as a pairwise tree in group order (see Token sums as a tree below).
- FP32 additions use two paths, picked at the end. The lanes and the token tree split them over two stages. The operands are ordered by their exponents alone, and both exponent differences are formed side by side.
- The far path takes an addition, a subtraction of exponents more than one apart, and a subtraction one apart whose difference keeps its top bit. Both operands are aligned at once, and a subtrahend is inverted before its shift. Two sums are formed, each already holding half an ulp for one normalization, so rounding needs no increment after the add. The top bit of the lower sum picks one of them, a tie clears its last bit, and the result is shifted by at most one bit.
- The near path takes the other subtractions of exponents at most one apart. The differences for an exponent one above in either operand, and both orders for equal exponents, are formed from the significands with their leading-zero counts before the exponents pick one. The chosen difference is normalized without rounding, because it is exact.
- In the lanes, the align stage (``fp32_add_prepare``) aligns and inverts the minor operand and forms the near differences with their leading-zero counts, beside each other. It then knows which path holds the result, and ``mid_q`` keeps the fields of that path alone. The far path keeps the fraction of the larger operand and the aligned operand, and the near path keeps the chosen difference in the same bits with its count.
- The accumulate stage (``fp32_add_complete``) forms the two far sums and the near shift side by side and picks one by the path code in ``mid_q``. The far exponent is formed for each normalization, with its range checks, from the registered exponent beside the sums, so the sums' top bits only select.
- ``RESCALE``, ``ACCCLR`` and the positions a ``PV`` leaves alone get their value in the align stage. It passes the accumulate stage in the sign, exponent and fraction fields of ``mid_q``, under the path code for a known result.
- ``mid_q`` holds 61 bits an element, where the earlier two-stage add declared 62. A two-bit path code replaces its done and subtract bits, and the larger fraction drops its leading one. That leading one was the inverse of the done bit, and synthesis had merged the two, so a lane keeps 20,605 registers as before. Each bit of ``mid_q`` costs 32 registers a lane and 512 in the large build.
- The PV multiplier forms a 24 x 8 significand product in one stage and normalizes and rounds it to FP32 in the next.
- ``RESCALE`` adds the latched factor to the exponent of every accumulator of one row a cycle. The factor is converted to an integer by the rule of the specification, section Rescale, as it is latched.
- Every NaN produced is ``0x7FC00000``.

Token sums as a tree
~~~~~~~~~~~~~~~~~~~~

A token has 2 or 4 groups in the large build and 8 or 16 in the small one, always a power of two, and its dot product is the pairwise tree of the group sums in group order (specification, section QK). The earlier design added them in a chain, and since the next group of the same token can follow in the next cycle, that chain was an FP32 add closing a loop in one cycle. It was the large build's latest path in every whole-block run after the MAC array's second timing pass. No pipelining of one adder keeps the chain's order at one group a cycle, so the order changed.

Level ``k`` of the tree handles the step whose group index has every bit below ``k`` set. If bit ``k`` is clear, the value is a left half and waits in ``left_q`` for its context, level and head. If it is set, the value is added to that left half. The adder is the lanes' pair of halves, ``fp32_add_prepare`` into ``mid_q`` and ``fp32_add_complete`` into ``node_q``, so each level takes one addition a cycle and no adder's output returns to its own input. Contexts interleave at group granularity, and every level sees at most one value a cycle, because the level before it does.

A token of a shallower tree (INT8 and FP8, and in the small build also the depths in between) passes the levels it does not use as a known value through the same two registers. Every root therefore leaves the last level ``2L`` cycles after its last group sum, and two contexts in different formats never bring roots to the K-scale stage in one cycle. The tree has no sideband of its own. Each level reads its step from the array's slot pipeline at the matching stage, so context, token, score buffer, K scale, mask and last flag run beside the values. The left halves are 2,048 flops in either build (4 contexts, 2 levels and 8 heads, or 2 contexts, 4 levels and 8 heads, at 32 bits).

A flush clears its context's waiting marks, and its sums still in the tree go on beside slots that are no longer live, so the scale stage drops them. Stale left halves are never read, because a context's next token starts with a left half at every level. Assertions check that a right half always finds its left half waiting and a left half never overwrites one (``RightAfterLeft``, ``LeftOnce``), that a node reaches each level in the cycle its slot does (``NodeBesideSlot``), and that the tokens of a score buffer reach the scale stage once each, in order, and all of them (``TokenOrder``, ``TokenCount``).

The tree adds ``2L - 1`` cycles to the ``QK`` latency (3 in the large build, 7 in the small) and none to its throughput. ``make top-large-attn_perf`` still gives a read-beat busy fraction of 0.916.

Score masks
~~~~~~~~~~~

The mask of a token is applied where its root is registered for the scale stage. A row whose mask bit is clear registers negative infinity as its plain value, and the row's select of the scaled value is the INT8 flag ANDed with the mask bit, so a masked INT8 score skips the K scale. The score buffer's write keeps one two-way select a row, as without masks, and a masked ``QK`` has the latency of any other.

The masks cost 8 bits in the issue register and in each stage of the slot pipeline up to the root, 128 flops in the large build and 160 in the small one. The per-row select adds 7 flops, and the latch fill adds a byte select for each token. An assertion (``MaskBeforeReady``) checks that every mask byte of a queued ``QK`` is latched before its entry turns ready, and cover points mark masks that cross a group boundary, a mask register that is not yet written, and NaN or infinite roots under a clear bit.

Flush, writes and completions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A flush of context ``c`` acts in its own cycle:

- ``c``'s slot is emptied and ``kv_ok`` cleared, and no credit of ``c`` is sent in that cycle.
- Operand reads of ``c`` in flight are marked dead, so their data never lands in an entry that has been refilled.
- A pick of ``c`` in that cycle takes nothing.
- ``live`` is cleared in every pipeline stage of ``c``, including the step that leaves the issue register, and in the readout and completion queues.
- ``c``'s partial token sums are closed and its score buffers are freed. A dead step writes neither lane state nor score buffers, so a freed buffer can be handed to a new ``QK`` in the next cycle. A score held in the product register is dropped when its context is flushed in the cycle it is loaded.

Flushed steps keep flowing without effect, so that they return their queue credits. The flush does not reach the write data path. The write port is driven from a register, loaded from the score writer or the readout queue, alternately when both have a group, and a request that was not granted holds its payload. A write of ``c`` already in that register goes out with its old epoch, and the register file drops it. Completions come from the write register, after the last group of a ``QK`` or ``ACCRD`` is accepted, and from the lane-state completion queue, and a completion whose epoch is stale, or whose context is being flushed, is dropped. A write completion takes the completion port first.

Every MAC instruction uses every lane, so all lane groups are requested together on ``lane_grp_req`` while an instruction is offered, held in a slot, or in stages 0 to 7. The pick waits until all enables are high, so the enables stay high until the last step has left the lanes.

Event counters
~~~~~~~~~~~~~~

Each is registered.

.. list-table::
   :header-rows: 1

   * - Output
     - High in the cycle after
   * - ``cnt_busy_o``
     - a step entered the pipeline (KV, lane-state or readout)
   * - ``cnt_wait_o``
     - some slot held an instruction whose next group was not written
   * - ``cnt_kv_conflict_o``
     - the KV request was not granted

Vector ALU
----------

The ALU (``elk_valu``) takes one element group a cycle through 16 FP32 lanes (4 in the small build). Each context has a stream slot that holds its ALU instructions in program order. Each cycle one slot is picked, its next beat reads its operand groups, and four cycles later (five for a slow beat) the beat enters the lane pipeline. A slot whose next group is not written is simply not picked, so other contexts go on around it.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``elk_valu_slot``
     - one context's slot, decode into beat counts, progress of the oldest instruction, a copy of its head, lookahead of the written bits and of the following beat's reads
   * - ``elk_valu_pick``
     - age order, eligibility, the pick, read requests A and B, the stages up to beat assembly
   * - ``elk_valu_beat``
     - lane control and operands of a picked beat, per-context record of the partial sums written
   * - ``elk_valu_lane``
     - one lane with multiplier, adder and max, function unit and conversions
   * - ``elk_valu_fmul``, ``elk_valu_fadd``, ``elk_valu_fmax``
     - FP32 multiply and add (three stages each) and max
   * - ``elk_valu_func``
     - exp2 and reciprocal by table and polynomial, five stages
   * - ``elk_valu_conv``
     - round up and the BF16 conversions
   * - ``elk_valu_reduce``
     - the 32 partial sums of the row reductions, for every context
   * - ``elk_valu_out``
     - BF16 packing, zero groups, the 19-entry result queue, writes and completions
   * - ``elk_valu_tables_pkg``
     - the ``T[64]`` and ``R[128]`` tables, generated by ``rtl/valu/gen_tables.py``

Stream slots
~~~~~~~~~~~~

A slot has ``ALU_SLOT_DEPTH`` (4) entries, counting the instruction in progress. The issue unit sends without waiting for sources and spends a credit per instruction. An entry is held until the last beat of its instruction is two cycles past its pick, where no read can refuse it any more, and the credit goes back on ``ai_credit_o`` in the cycle after. The decoded entry carries the epoch of its context on arrival.

The slot walks its instruction beat by beat (``valu_prog_t``): the data beats, then for a reduction the two combining steps. For the current beat and the one after it, the slot looks up the written bits of the groups they read, with the register file's write bypass, and registers the result. In the next cycle the pick uses the first if it did not take the slot, and the second if it did, so the pick is register to register. The reads of the beat that follows each of the two, which the pick needs to keep a bank free for the following beat, are looked up and chosen the same way, and an assertion checks them against the reads found from the head. An instruction that arrives as the current or the following instruction is looked up from the arriving uop in its arrival cycle. Its first beat reads group 0 of ``psrc_a[0]`` and of ``psrc_b[0]``, so only that column of the written bits is searched. A new instruction in an empty slot can then be picked in the cycle after it arrives. A slot whose beat was taken back loses one cycle to the lookahead.

The head instruction is held in a register of its own rather than read through the entry select, because the pick reads many of its fields. The register takes the next entry when the pick takes the last beat of the head, the entry named by a take-back, or an instruction that arrives into an empty slot. The pick only chooses between the word for a moved head and the word for a kept one, since it comes late in the cycle. An assertion checks that the copy equals the entry at the head.

Pick and reads
~~~~~~~~~~~~~~

A slot is eligible when its beat is known to have its groups written, its banks are free, the lane-order rule and the result-queue room allow the beat, and a reduction beat has no partial-sum hazard. Among eligible slots the one whose instruction arrived first wins, by an age matrix over the 16 slot entries (8 in the small build).

Stream A reads in the pick cycle. Stream B, which reads the second vector source or the row group, reads one cycle later, or two cycles later for a late read. The register file grants by bank in the order MAC KV, ALU A, ALU B, so the pick keeps its reads off these banks:

- stream A off the bank of this cycle's KV read (``kv_valid_i``, ``kv_addr_i``) and off the bank of this cycle's stream B read,
- stream B one cycle after the pick off the bank after this cycle's KV read, which is where a streaming KV read goes next, and only if no late read holds that cycle,
- a late stream B read off the bank two after this cycle's KV read.

The KV request arrives late in the cycle. The pick and its stream A address are therefore formed for each of the four banks the KV read may use and for no KV read, and the request selects one of the five at the end.

The KV reads of the next two cycles are not known at the pick. If one lands on the bank of the stream B read of its cycle after all, stream B is not requested, the beat is dropped before it reaches the lanes and its slot is set back to that beat. A beat of the same slot picked after a refused late read is dropped with it. Every request the ALU makes is granted, and assertions check it.

The two sources of ``VADD``, ``VMUL`` and ``VMAX`` may be read either way round. A beat whose two sources are the same group reads it once, on stream A. Of the ways to read a beat, the pick takes the first that its banks allow, in this order:

1. straight, stream B one cycle after the pick, if that read leaves a bank free for the stream A read of the slot's following beat,
2. swapped, on the same condition,
3. straight with a late stream B read,
4. swapped with a late stream B read,
5. either way with stream B one cycle after the pick.

A beat is only eligible if one of the ways with stream B one cycle after the pick is free, so a late read is taken only to let the following beat go. A beat with a stream B read is never picked in the cycle after a late read, whose port is then taken.

A beat with a late read is slow. It is built a cycle later than other beats, from stream A data held a cycle longer and stream B data that arrives in that cycle. The beat picked in the cycle after a slow beat is slow as well, so two beats never meet at the beat assembly, and so is a reduction beat picked two or three cycles after one, so partial sums are never read sooner than the pick order promises.

With every port free, twelve independent full-length ``VADD`` instructions of one context write their 192 groups in 206 cycles (large) and 207 cycles (small) from the first send, and in 192 cycles (large) and 193 cycles (small) from the first write (``make test``, seed 1, ``unit-valu-large`` and ``unit-valu-small``). The beats that still wait are those whose two sources, in two registers, sit in the bank of the previous beat's stream B read while the previous beat's sources also share one bank. No order of reads serves such a pair at one beat a cycle with two read ports.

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
     - ``VMUL``, ``VMULR``, ``VMULI``, ``EXP2``, ``EXP2B`` (multiply, add, exp2)
   * - A
     - 8
     - ``VADD*``, ``VMAX*``, row-reduction steps
   * - X
     - 5
     - ``RECIP``, ``CEIL``, ``VMOV``, ``CVTFB``, ``CVTBF``

A beat is picked only if it leaves the lanes strictly after every beat picked before it, tracked by a counter of the cycles until the youngest beat leaves. Every beat takes four cycles from the pick to the issue register, or five if it is slow, and the counter adds the extra cycle, so the rule works at the pick as it did at issue. Results therefore come out in pick order, and two beats never meet at one stage. Beats that write a destination group are picked only when the result queue has room, counting the writing beats between the pick and the queue. With all ports granted, a ``VADD`` writes its first group 13 cycles after it arrives in an empty slot.

Beats of each operation
~~~~~~~~~~~~~~~~~~~~~~~

Every group of the ``vd`` group is written once, in increasing order. The groups past the last data group hold only zeros. The output stage writes them after the instruction's last beat, from the range that the beat carries, without a lane beat.

.. list-table::
   :header-rows: 1

   * - Operation
     - Lane beats
   * - element operations
     - one per source group below ``vl``
   * - ``VADDR``, ``VMULR``, ``VMAXR``, ``EXP2``, ``EXP2B``
     - as element operations, each beat reading the row group it needs on stream B
   * - ``CVTBF``
     - one per destination group, each reading one half of a source group
   * - ``CVTFB``, ``EXP2B``
     - two per destination group, the first half held per context in the output stage
   * - ``RMAX``, ``RSUM``
     - one accumulate beat per source group, then two combining steps
   * - ``RSUMB``
     - one accumulate beat per 16 BF16 elements (4 in the small build), then two combining steps

``EXP2B`` rounds the exp2 result to BF16 in the output stage with the rounding of ``CVTFB``. The BF16 sources of ``RSUMB`` are widened as ``CVTBF`` does when the beat is assembled. A beat of a context can come between the two halves of another context's BF16 group, so each context has its own held half.

The ALU part of one 32-token INT8 block (``RMAX`` of the four score registers, seven per-head steps at ``vl = 8``, ``EXP2B`` of the scores, ``RSUMB`` of the two probability registers and a ``VADD``) takes 18 + 7 + 16 + 18 + 1 = 60 lane beats in the large build, against a budget of 64.

Row reductions
~~~~~~~~~~~~~~

Element ``e`` belongs to row ``e mod 8`` and partial sum ``(e / 8) mod 4``. Partial sum ``k`` of row ``r`` is register ``8k + r`` of the 32 that ``elk_valu_reduce`` keeps for each context. They are read in the stage after issue and written from the last adder stage, so a reduction beat waits until the beats of its own instruction picked in the two cycles before it have written what it reads. In the large build one group feeds two partial sums of each row and the same sums come back two groups later, so a reduction alone accumulates two groups every three cycles. Beats of other slots fill the gap.

We keep the partial sums per context rather than allowing one reduction at a time. With a single set, a reduction that stalls on a group still being gathered would hold every other context's reductions, and the kernel's ``RMAX`` follows the ``QK`` that writes its scores group by group. The cost is 3,072 more flops in the large build and a wider read select.

A partial sum not yet written by the current reduction of its context reads as its initial value (+0 for ``RSUM`` and ``RSUMB``, negative infinity for ``RMAX``), so no clearing step is needed. The first combining step forms ``S0 + S1`` and ``S2 + S3`` of each row and writes them into ``S0`` and ``S3``. The second adds the two and is the result beat, with row ``r`` in element ``r``. ``RMAX`` uses the same steps with the maximum, which gives the same result in any order.

Every partial sum is written by one lane only, the lane whose number equals the register number modulo the lane count. This holds for the data beats by the element layout, and the first combining step keeps it by writing ``S2 + S3`` into ``S3`` rather than ``S2``. A lane's result therefore reaches two registers of each context in the large build (eight in the small one) and not all 32. The read side is narrowed the same way. A lane selects each operand only from the registers that its beats can name (``lane_reads_x`` and ``lane_reads_y`` in ``elk_valu_pkg``), which in the large build is one register of each context for the first operand and at most four for the second. Assertions check both rules.

Flush and reset
~~~~~~~~~~~~~~~

A flush of context ``c`` empties its slot in the flush cycle and returns no credit for ``c`` in that cycle. An instruction of ``c`` that arrives in the flush cycle is ignored. Beats of ``c`` between the pick and the result queue are marked dead and still pass, so the room counters stay exact, but they write nothing and complete nothing. The flush does not take ``c`` out of the pick of its own cycle, because it arrives late. A beat of ``c`` picked in the flush cycle reads stream A and is dead from the pick on. Result-queue entries of ``c`` are marked dead too, except that a write already offered in the flush cycle stays offered (the register file drops it). Every write carries the epoch of its instruction in ``elk_vrf_ewr_t``, and a completion whose epoch differs from ``epoch_i`` of its context, or whose context is flushed in that cycle, is dropped.

Everything held in the unit is lost in a reset, and the issue unit, which is reset with it, resends nothing and starts with full credits.

Counters
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Output
     - Registered event
   * - ``cnt_busy_o``
     - a beat entered the issue register, dead beats included
   * - ``cnt_wait_o``
     - some slot's next beat has a source group that is not written

Arithmetic
~~~~~~~~~~

The results are defined in the specification, section Numerics. The units read subnormal inputs as zero, and the multiplier and adder round with an unbounded exponent and flush a rounded result below ``2^-126``. No unit produces a subnormal. The multiplier forms the nine products of the mantissa bytes in its first stage and adds them in its second. The adder forms the carry out of its rounding increment beside the increment, and packs its result for both values of that carry, so the carry only selects between two finished words. ``VMOV`` copies bits, NaN payloads included. The reciprocal's lower limit ``2^23`` and exp2's upper limit ``2^24 - 1`` are built as the specification states them, although no input reaches either.

Power controller
----------------

The power controller (``elk_power``) is small. It drives the lane-group clock enables, counts idle cycles for the retention requests and answers the Q-channel, and it stops the command port through ``quiesce_o`` while the block drains.

Lane-group clock enables are ``lane_grp_req_i`` registered once and forced low while retention is requested. They fall one cycle after the MAC array stops asking for a group, and drive the ``elk_clock_gate`` wrappers of the lanes.

The idle counter counts cycles with every field of ``idle_i`` set (``cmdq_empty``, ``rob_empty``, ``iq_empty``, ``reads_idle``, ``stores_idle``), no command offered, ``psel_i`` low and no commit. After ``ret_idle_i`` such cycles (0 never) ``ret_req_o`` is raised for all banks. Any activity clears the counter and drops the request in the next cycle.

When the retention request falls, a 16-bit counter is loaded from ``ret_wake_i`` and counts down. ``issue_hold_o`` is high while retention is requested and while the counter is not zero, and holds the issue unit and the scheduler's grants, so both wait for the wake-up time.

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
     - on a request, to ``DRAIN`` if the front end, reorder buffer, queues and reads are idle and neither a command nor ``PSEL`` is offered, otherwise to ``DENIED``
   * - ``DRAIN``
     - 1
     - 0
     - 1
     - to ``STOPPED`` once the store side is idle after at least 4 cycles, to ``DENIED`` if other work or ``PSEL`` appears or after 48 cycles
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

``qacceptn_o`` and ``qdeny_o`` each come straight from a flop of their own, loaded from the next state at the edge that enters it, so they follow the table without a cycle of delay. The SoC power controller samples them on its own clock, and two state bits that switch apart must not show it a false accept or deny (``make elab`` checks that both ports are driven by registers).

``DRAIN`` gives the scatter unit time to write its partial lines. The four-cycle minimum covers a command accepted in the cycle before ``quiesce_o`` took effect. The answer comes at most 52 cycles after ``qreqn_i`` falls: two synchronizer cycles, the decision, 48 cycles of ``DRAIN`` and the output register. ``qactive_o`` is the OR of a register, set after any cycle with an ``idle_i`` field clear, a command offered or ``PSEL`` high, and of ``cmd_valid_i`` and ``psel_i`` themselves, gated by the internal reset. The two unregistered paths let an offer to a stopped block ask for the clock, and the constraints time them as port-to-port paths.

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
   * - The next-line fetch starts only when at least two walks are free, not one.
     - Block-table translator
   * - A combining line waits for the older reads of its whole context, made exact with store generations, rather than only for overlapping reads. The architecture left this choice open.
     - Scatter unit, Gather before a younger store
   * - Reader counts fall at the reader's completion for all its sources, and a flush zeroes the counts of its context's registers instead of using done bits per source.
     - Rename, Reader counts and Flush
   * - A register is held until the instruction that took it commits, in place of a count of its pending MAC and ALU writes.
     - Rename, Reader counts
   * - MAC and ALU writes keep the flush epoch instead of the instruction number.
     - Register file, Flush epochs

Cell count
----------

The small build is 1,118,330 cells, 231,236 of them registers, in 167,067 um2 of cell area (the netlist of ``make pnr``, on the design before the early register release and the ALU timing pass), and the large build is 2,946,873 cells with 541,911 registers (``make synth``, on the design before the rename and dispatch registers were narrowed). Two thirds of the small build's registers and about 70% of the cells are in the MAC array, and most of those hold lane state in flops. The table gives each unit synthesized alone (``make synth-units-small`` and ``make synth-units-large``). The rows of the front end, rename, commit, issue, the translator, the gather unit, the scheduler, the scatter unit and the register file are from the present design, that of the ALU from the present design after its timing pass (see Timing, Vector ALU timing pass), that of the MAC array from its lane-state redesign before the second timing pass, and that of the power controller from the design before the execution streams. Rename and commit were run last, after their stage registers were narrowed (see Rename and commit fields). The large MAC array is synthesized with its lanes kept as one module, because flat it needs some 14 GB. A unit alone keeps registers and logic whose outputs the rest of the block never reads, so the sum is above the whole-block count. The translator of 8 tagged lines that the present one replaced was 15,997 cells in the large build and 23,474 in the small.

.. list-table::
   :header-rows: 1

   * - Unit
     - Small build cells
     - Small build registers
     - Large build cells
     - Large build registers
   * - ``elk_frontend``
     - 30,714
     - 7,418
     - 51,757
     - 12,751
   * - ``elk_rename``
     - 26,328
     - 2,502
     - 55,641
     - 5,004
   * - ``elk_commit``
     - 66,780
     - 13,029
     - 81,733
     - 14,850
   * - ``elk_issue``
     - 41,221
     - 9,990
     - 44,820
     - 10,527
   * - ``elk_xlate``
     - 43,838
     - 8,799
     - 41,518
     - 8,809
   * - ``elk_gather``
     - 27,008
     - 6,113
     - 64,293
     - 13,467
   * - ``elk_qos``
     - 56,347
     - 11,979
     - 57,885
     - 12,267
   * - ``elk_scatter``
     - 41,504
     - 9,468
     - 39,409
     - 8,383
   * - ``elk_vrf``
     - 7,381
     - 1,650
     - 25,354
     - 5,518
   * - ``elk_mac``
     - 792,759
     - 151,962
     - 2,288,993 (lanes kept)
     - 409,013 (lanes kept)
   * - ``elk_valu``
     - 69,735
     - 14,192
     - 227,367
     - 42,307
   * - ``elk_power``
     - 262
     - 46
     - 271
     - 48
   * - Sum of units
     - 1,203,877
     - 237,148
     - 2,915,073
     - 535,496

The five rerun units changed as below for timing (see Timing, Rerun units) and, in the issue unit, for the queue entries (see Issue queues, Entries). Both columns are from the present design, before and after those changes.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Cells before
     - Cells after
     - Registers before
     - Registers after
   * - ``elk_frontend``
     - large
     - 50,787
     - 51,757
     - 12,751
     - 12,751
   * - ``elk_frontend``
     - small
     - 29,941
     - 30,714
     - 7,418
     - 7,418
   * - ``elk_commit``
     - large
     - 48,356
     - 48,297
     - 8,625
     - 9,117
   * - ``elk_commit``
     - small
     - 36,774
     - 37,270
     - 7,694
     - 7,940
   * - ``elk_issue``
     - large
     - 100,631
     - 44,820
     - 26,233
     - 10,527
   * - ``elk_issue``
     - small
     - 95,758
     - 41,221
     - 25,210
     - 9,990
   * - ``elk_scatter``
     - large
     - 36,783
     - 39,409
     - 7,755
     - 8,383
   * - ``elk_scatter``
     - small
     - 40,093
     - 41,504
     - 9,272
     - 9,468
   * - ``elk_vrf``
     - large
     - 18,976
     - 25,354
     - 3,385
     - 5,518
   * - ``elk_vrf``
     - small
     - 5,633
     - 7,381
     - 1,061
     - 1,650

The issue unit's own timing changes add 839 cells on the large build (101,470 with the registered numbers alone), and the trimmed entries then remove 56,650. On the small build the same steps give 95,860 and 41,221. The register file grows by the registered bank writes, 2,133 registers on the large build.

Arrays over 4,096 bits sit on the platform's macros behind the RAM wrappers. Everything else is in flops. ``elk_ram_1rw`` writes on a clock edge with ``ce_i`` and ``we_i`` high, returns a read (``ce_i`` high, ``we_i`` low) on ``rdata_o`` after that edge, and holds ``rdata_o`` otherwise, also through a write.

Rename and commit fields
~~~~~~~~~~~~~~~~~~~~~~~~

Rename's output register and commit's dispatch register used to carry the whole uop (``elk_uop_t``, 481 bits in the large build and 463 in the small). They now keep only what their consumers read (see Rename, and Reorder buffer and commit, Allocation and dispatch). In the large build the rename register is 434 bits and the dispatch register 400, and in the small build 416 and 386. We synthesized both units alone before and after the change, in both builds, with ``make synth-units-large`` and ``make synth-units-small`` run for ``elk_rename`` and ``elk_commit``. Slacks are in ps, the first under the ideal clock and the second by the layout estimate.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Cells before
     - Registers before
     - Slacks before
     - Cells after
     - Registers after
     - Slacks after
   * - ``elk_rename``
     - large
     - 55,707
     - 5,045
     - -196.6, -2.2
     - 55,641
     - 5,004
     - -112.3, -19.2
   * - ``elk_commit``
     - large
     - 82,022
     - 14,931
     - -106.8, +4.0
     - 81,733
     - 14,850
     - -108.8, +4.5
   * - ``elk_rename``
     - small
     - 27,078
     - 2,543
     - -5.9, +0.4
     - 26,328
     - 2,502
     - -16.7, +0.6
   * - ``elk_commit``
     - small
     - 66,939
     - 13,106
     - -67.2, +5.8
     - 66,780
     - 13,029
     - -133.5, +12.8

The change removes 41 registers from rename and 81 (large) or 77 (small) from commit, and under 1,000 cells from either unit. The growth of the early release is elsewhere. In rename it is the reader counts, 160 eight-bit counters in the large build, each compared with the nine sources of the newly renamed instruction and of each of the four completions. In commit it is the sources kept in each entry, 81 bits in the large build and 72 in the small, so 5,184 and 4,608 registers over the 64 entries. Rename's before run is of the same RTL as its figures in Timing, Rename and commit after the early release, and gives 3,014 more cells and -196.6 ps against -14.9 ps under the ideal clock, so those figures cannot be compared with these. The slacks moved by up to 84 ps with a change that shortens no timed path. Rename's worst path after the change, from ``read_done_valid_i`` into the reader counts, does not pass through the narrowed register.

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
   * - MAC lane queries (``query_bf16_q``, ``query_byte_q``)
     - 4 lanes of 2 layouts x 2 x 8 x 32 words of 16 bits (65,536 bits)
     - flops
   * - Scatter store data (``elk_scatter_store``)
     - 16 x 128 bits
     - flops (macros on the large build)
   * - Scheduler class queues (``slot_q``)
     - 7,808 bits
     - flops
   * - Issue queues, reorder buffer, translator entries, command queues, scatter lines
     - 16 entries each, 64 entries, 64 entries of 86 bits, 16 x 64 bits a context, 8 lines of 64 bytes
     - flops

The score buffers (six in the large build), the ALU result queue (19 entries), the five KV bank cases of the ALU pick and the flop array of a RAM wrapper whose depth is not a power of two have indices with more codes than entries. Each is read through a view that gives every code an entry, in which a code past the end repeats an entry that its low bits already select (``code_entry`` in ``elk_pkg``). Synthesis then sees no read past the end of an array, and the view needs no more multiplexing than the codes in range. Assertions check that the score buffer index and both result queue pointers stay below the depth. A RAM wrapper of a single macro row has no row bits in its address and is built without a row select. Synthesized alone on the large build, the score stage went from 71,303 to 71,243 cells and the ALU output stage from 45,487 to 45,468, and the paths from the buffer index keep more than 760 ps of slack under the ideal clock (the ``make synth-units-large`` rule run for ``elk_mac_score`` and ``elk_valu_out``).

MAC array after the lane-state redesign
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We synthesized the MAC array again after the lane state moved to rows, with the command of ``make synth-units-small`` and ``make synth-units-large`` run for one module. The small array was synthesized whole, with nothing kept. In the large build the lane was synthesized alone, and the array with its lanes kept as blocks, since the flat large array needs 14 GB. The figures before are those of the table above, measured with the lanes kept, on the design before the execution streams.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Registers
     - Area (um2)
     - Ideal slack (ps)
     - Estimate (ps)
   * - Small ``elk_mac``, before
     - 891,885
     - 128,629
     -
     - -386
     - -17
   * - Small ``elk_mac``, whole, after
     - 792,759
     - 151,962
     - 111,423
     - -317
     - +3.8
   * - Large ``elk_mac_lane`` alone, after
     - 127,279
     - 20,590
     - 17,274
     - -320
     - +4.0
   * - Large ``elk_mac``, lanes kept, after
     - 2,288,993
     - 409,013
     - 329,030
     - -317
     - +73

The sixteen large lanes take 1,909,360 cells and 329,440 registers of the large array, against 1,906,688 and 249,024 before (``make synth``, lanes kept). The large build did not get smaller, because its lane state was only 12,288 bits a lane, and the row stages added about 10,000 pipeline registers a lane (product, addend, row read, operand, align and result registers). The small array's cell count fell by 11%. Its rows and query stay in flops, which is most of the rest (RTL causes below). The accumulator rows alone are 65,536 registers in either build, and with their hold multiplexers about three cells a bit. The worst path of the small run is the token chain (see Timing). The lane alone misses from its ``prob_i`` input, which a unit run leaves 60% of the period, where in the array that input comes straight from a register. Its worst internal path is the accumulate stage into the row write, -12 ps.

RTL causes
~~~~~~~~~~

The small build is as large as it is for these reasons, each a case for the owner of the unit.

- MAC array, lane state. Each lane now reads and writes one accumulator row a cycle and ``RESCALE`` streams one row a cycle (see MAC array), but the rows and the query stay in flops. The four small lanes hold 131,072 register bits (65,536 accumulator bits and 65,536 query bits, the query in both layouts), and each bit also costs a hold multiplexer. The pipeline of the row stages added about 23,000 registers in the small build. The query operands are still selected element by element, 32 reads of the query array a lane, one stage ahead of the multiply. Suggested fix: select one query row of the context a cycle and take the BF16 half from it, as the accumulator read does.
- Register counts that stay whole in the small build. The scheduler keeps 7,808 bits of class queues and the issue queues 8,112 bits of entries in flops (16 entries each of 175, 163 and 169 bits), for two contexts as for four. These are within what the architecture asks and are listed for comparison only.

Timing
------

Most synthesis and layout figures of this section and of Cell count were measured on the design before the execution streams, that is, with one in-order queue in each of the MAC array and the ALU, a scoreboard in the issue unit and the register file's written bits on its read path. The rows of the front end, commit, issue, the translator, the gather unit, the scheduler, the scatter unit, the register file and the ALU were rerun on the present design. Gather unit and scheduler, and Rerun units, below give them before and after the timing changes. The translator's worst path leaves the lookup register, selects the walk slot through the tag compare and ends at the walk address of the new slot. The ALU figures are of the present design, with its lanes kept as one module. A unit run of the small build's MAC array during the redesign gave -580 ps (the probability register into the lanes' ``PV`` multipliers) as the synthesis estimate of the layout.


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
     - -1.3
     - +15.6
     - +29.9
     - +1.0
     - ``arith_room_i`` through the pick into the decode register
   * - ``elk_rename``
     - +62
     - +30
     - -58
     - +7
     - none failing on the large build after the room change; the small build's figures are from before it, the free-list refill
   * - ``elk_commit``
     - +145
     - +57
     - +86
     - +2.3
     - none failing, ``ren_i`` to ``ren_ready_o`` sets the estimate
   * - ``elk_issue``
     - +60
     - +16
     - +65
     - +12
     - none failing, ``flush_ctx_i`` to the port valids sets the estimate
   * - ``elk_xlate``
     - -102
     - +10
     - -105
     - +5
     - the registered request through the tag compare and the walk choice to ``walk_addr_q``
   * - ``elk_gather``
     - -89
     - +30
     - -174
     - +19
     - ``xl_rsp_i`` through the block address add to ``blocks_q`` of the translation slots
   * - ``elk_qos``
     - -50
     - +52
     - -78
     - +35
     - a queue's ``head_q`` through the pick to ``pick_class_q``; on the small build to the table's ``hp_sent_q``
   * - ``elk_scatter``
     - -1.5
     - +1.3
     - +104
     - +0.7
     - ``si_i`` to ``si_ready_o``, an input-to-output path
   * - ``elk_vrf``
     - +86
     - +34
     - +78
     - +22
     - none failing, ``aw_i`` to ``aw_ready_o`` sets the estimate
   * - ``elk_mac``
     - -317
     - +73
     - -317
     - +3.8
     - after the lane-state redesign (see Cell count) and before the second pass (see MAC array, second pass), the accumulate stage into the row write on the large build; on the small build the group sums into ``token_q`` through the chain adder, the K scale into ``score_q``, -304, and the accumulate stage, -224
   * - ``elk_valu``
     - +76
     - +16
     - +13
     - -0.1
     - none failing under the ideal clock after its timing pass (see Vector ALU timing pass), the pick to ``a_addr_o`` sets the ideal slack; the small build's estimate is the beat register into a kept lane's input
   * - ``elk_power``
     - +399
     - +400
     - +308
     - +335
     - none of note

Gather unit and scheduler
~~~~~~~~~~~~~~~~~~~~~~~~~

Both units were synthesized alone on the present design before and after the changes of this section (the runs of ``make synth-units-large`` and ``make synth-units-small`` for these two units). The target of a unit alone is a layout estimate of at least 0 ps with no path worse than -278 ps under the ideal clock.

.. list-table::
   :header-rows: 1

   * - Unit and build
     - Cells before
     - Ideal before (ps)
     - Estimate before (ps)
     - Cells after
     - Ideal after (ps)
     - Estimate after (ps)
   * - ``elk_gather`` large
     - 56,452
     - -483
     - +43
     - 64,293
     - -89
     - +30
   * - ``elk_gather`` small
     - 22,002
     - -118
     - +27
     - 27,008
     - -174
     - +19
   * - ``elk_qos`` large
     - 53,329
     - +2
     - +66
     - 57,885
     - -50
     - +52
   * - ``elk_qos`` small
     - 51,565
     - -8
     - +32
     - 56,347
     - -78
     - +35

- Gather unit, ``rid_i`` to the beat counts ``rcv_q``: -483 ps ideal on the large build before. The ID selected one of 64 tags, and the beat count, the buffer row and the class for the credit return followed in the same cycle. The R beat is now registered in the read-tag unit and looked up a cycle later, and ``beat_ret_class_o`` comes from a register fed by that lookup. The path is gone (+98 ps after).
- Gather unit, ``xl_rsp_i`` to the block addresses: -100 ps (large) and -118 ps (small) before, -89 ps and -174 ps after. The frame is shifted and the offset added in the cycle the response arrives, now into one of four slots. Within the target, and in the whole block the response comes from the translator's register. Registering the response would take the path away at one more cycle of translation.
- Scheduler: the paths from ``cmt_i`` to ``grant_o`` (-440 ps) and into ``hp_sent_q`` (-163 ps) that earlier runs reported were not seen on the present design, whose worst path before the changes was +2 ps (large) and -8 ps (small). The pick in every cycle (Memory QoS scheduler, Pipeline) adds the second-entry select and a cancel term to the pick. The worst paths after are ``head_q`` through the finish tags and the pick to ``pick_class_q`` and ``pick_burst_q`` (-50 ps, large), and into the table's ``hp_sent_q`` (-78 ps) and from ``cmt_valid_i`` through the cancel to ``cur_remain_q`` (-66 ps) on the small build. All are within the target, so the commit match and the high-priority count were left in their cycle.

Rerun units
~~~~~~~~~~~

We synthesized the front end, commit, issue, the scatter unit and the register file alone on the present design, before and after the changes below, with the script and settings of ``make synth-units-large`` and ``make synth-units-small``. Slacks are in ps. Every rerun unit now has a layout estimate of zero or more and no path that fails by more than 278 ps under the ideal clock.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Ideal before
     - Estimate before
     - Ideal after
     - Estimate after
   * - ``elk_frontend``
     - large
     - -110
     - +0.4
     - -85
     - +3.7
   * - ``elk_frontend``
     - small
     - -151
     - +1.2
     - -11
     - +4.3
   * - ``elk_commit``
     - large
     - -183
     - +26
     - +145
     - +57
   * - ``elk_commit``
     - small
     - -100
     - +11
     - +86
     - +2.3
   * - ``elk_issue``
     - large
     - -109
     - +18
     - +60
     - +16
   * - ``elk_issue``
     - small
     - +119
     - +33
     - +65
     - +12
   * - ``elk_scatter``
     - large
     - -209
     - +0.2
     - -1.5
     - +1.3
   * - ``elk_scatter``
     - small
     - -244
     - -14
     - +104
     - +0.7
   * - ``elk_vrf``
     - large
     - +83
     - +45
     - +86
     - +34
   * - ``elk_vrf``
     - small
     - +19
     - +16
     - +78
     - +22

The worst paths before, and what changed:

- Front end: the 64-bit counter add itself, ``count_q`` to ``count_q`` (-110 and -151 ps). The events were already registered. The add now covers the low 16 bits, and each higher segment takes an increment formed beside it (see Front end, Register block and counters). The remaining failure is in ``elk_cfg_state``, from the command queue's read pointer into the speculative configuration, which these changes do not touch.
- Commit: ``cmt_inum_q`` through the safe-number tree to ``safe_inum_q`` (-183 and -100 ps). The tree no longer ends in a subtract and a 32-bit add, and a register cuts it after its third level (see Safe instruction number).
- Issue: dispatch through the store rule into the load queue's wait bits (-109 ps), and ``cmt_inum_i`` into the load queue on the estimate. Both numbers are now registered at the unit, and the store rule is formed per context from registers (see Store rule).
- Scatter unit: ``ord_i`` through the probe compare to the line state (-209 and -244 ps), and ``si_i`` through the entry search into the store buffer (-221 ps on the small build). Probed lines now close from the registered hits, the probe compares line addresses for equality, the entry search no longer waits for the scatter's size, and the piece addresses are registered a stage early. W data now leave through an output register. The remaining path, ``si_i`` to ``si_ready_o``, has a fifth of the period here, and in the block its input comes from the issue unit's port register.
- Register file: no path failed with the unit alone. The bank macros' read enables and addresses now come from registers, and ``cnt_rd_o`` from a register, for the whole-block path below.

Front-end queue heads
~~~~~~~~~~~~~~~~~~~~~

The whole-block run below found the front end's worst path from a command queue's read pointer through the read multiplexer, the opcode and ring decode and the scatter ring advance into the speculative configuration (``spec_q``). The ring advance had been built as a chain of about 30 full adders. We moved the queue heads into registers and formed the ring advance without a chained add (see Front end, Command queues and Configuration copies). Neither change adds a cycle, and the read-beat busy fraction of ``make top-large-attn_perf`` stays at 0.920.

The table gives the front end alone before and after, from ``make synth-units-large UNITS=elk_frontend`` and ``make synth-units-small UNITS=elk_frontend``. Slacks are in ps.

.. list-table::
   :header-rows: 1

   * - Build
     - Ideal before
     - Estimate before
     - Ideal after
     - Estimate after
     - Cells before
     - Cells after
   * - large
     - -6.1
     - -1.3
     - -1.3
     - +15.6
     - 52,246
     - 55,075
   * - small
     - -10.8
     - +5.3
     - +29.9
     - +1.0
     - 30,637
     - 31,988

- Before, the worst path of the large build ran from a pending-effect queue's read pointer through the committed update and the flush into ``spec_q`` (-6.1 ps), and the command queue's read pointer reached ``spec_q`` at +62.6 ps. On the small build the command queue's path was -8.5 ps, and read pointers started 384 of the 2,000 worst paths.
- After, no read pointer starts any of the 2,000 worst paths in either build. The worst paths come from input ports, ``arith_room_i`` through the pick into the decode register on the large build and ``cmt_i`` into the instruction numbers on the small one. The only register start among the 2,000 worst is a pending-effect head into ``spec_q`` on the small build, at +182.6 ps.
- The head registers add 488 registers to the large build and 244 to the small one.

MAC array, second pass
~~~~~~~~~~~~~~~~~~~~~~

The second timing pass on the MAC array left every result bit-exact and changed four things. The INT8 K scale now has a product register of its own, and the score is written a cycle later, which adds a cycle to the ``QK`` latency and none to its throughput. The token chain, since replaced by the tree (see MAC array, Token sums as a tree), forwarded a sum into the select register of the next step's partial sum instead of into the adder's operand, so the chain adder was fed from registers alone. The lanes decode the row of the accumulator write a stage early. FP32 rounding, then shared by the accumulate adder, the chain, the PV products and the K scale, now forms the carry out of the rounding increment beside it and checks the exponent range on both outcomes in parallel.

The whole array was not synthesized again. The modules that hold these paths were synthesized alone before and after, with the command of ``make synth-units-small`` (``elk_mac_score``) and ``make synth-units-large`` (``elk_mac_lane``) run for one module. A module alone has 40% of the period outside at every port, so a path from an input is pessimistic. In the array, ``gsum_i`` comes from the reduction tree's rounding register and ``token_slot_i`` from the slot pipeline.

.. list-table::
   :header-rows: 1

   * - Path
     - Before (ps)
     - After (ps)
   * - ``elk_mac_score``, worst ideal slack
     - -264
     - -229
   * - ``token_slot_i`` (K scale) to ``score_q``, after the change to ``scaled_q``
     - -264
     - -194
   * - ``gsum_i`` to ``token_q``
     - -235
     - -218
   * - ``gsum_i`` to ``select_q``, new with the forwarding
     -
     - -229
   * - ``elk_mac_score``, layout estimate
     - +6.2
     - +14.3
   * - ``elk_mac_lane``, worst ideal slack (``prob_i`` to ``mul_q``)
     - -320
     - -295
   * - ``mid_q`` to ``acc_q``, internal
     - -11.6
     - +24.1
   * - ``mid_q`` to ``result_q``, internal
     - -0.4
     - +40.2
   * - ``elk_mac_lane``, layout estimate
     - +4.0
     - +54.8

Every failing path of ``elk_mac_score`` starts at an input. No path from ``scaled_q`` to ``score_q`` is among the 2,000 worst endpoints, and the failing endpoints among them fell from 2,000 to 1,240. The score module has 27,144 cells and 3,418 registers, against 28,383 and 3,158, and the lane 126,784 cells and 20,598 registers, against 127,279 and 20,590.

Rename and commit after the early release
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We synthesized rename and commit of the large build alone after the early release, with the script and settings of ``make synth-units-large`` and one thread. Slacks are in ps. The small build was not rerun.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells before
     - Registers before
     - Cells after
     - Registers after
     - Ideal after
     - Estimate after
   * - ``elk_rename``
     - 23,335
     - 3,444
     - 52,693
     - 5,045
     - -14.9
     - +38
   * - ``elk_commit``
     - 48,297
     - 9,117
     - 81,650
     - 14,931
     - +21.4
     - +27

Rename's first run failed by 52 ps under the ideal clock, from ``dec_i`` through the map lookup and the compare of every source to a reader count. The sources are now counted from the rename register a cycle later, and the uncommitted bits are set from the free list's allocation mask instead of a decode of their own, which had slowed the acceptance path into the cap flags to -118 ps. The worst path left is the free-list refill into ``free_q``. Commit's first run failed by 51 ps into the past bits, where each completion read the result of the slot entries before it, and the past bits are now set from one flat mask. Its worst path by the estimate runs from a map pointer through the entry fields into the map commit register. The before figures of rename are from the design before the early release, run in the same way, and those of commit from Rerun units.

Late reader decrement
~~~~~~~~~~~~~~~~~~~~~

Synthesized alone for the large build, rename missed the layout estimate by 19.2 ps, from ``read_done_valid_i`` through the port compares and the sum of up to 36 matches into a reader count. We registered the decrement (see Rename, Reader counts) and ran the unit alone again with the settings of ``make synth-units-large``, and the small build in the same way. Slacks are in ps.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Registers
     - Ideal
     - Estimate
     - Latest path by the estimate
   * - Large, before
     - 55,641
     - 5,004
     - -112.3
     - -19.2
     - ``read_done_valid_i`` into a reader count
   * - Large, after
     - 60,142
     - 5,964
     - -134.0
     - -0.1
     - ``dec_i`` to ``preg_room_o``
   * - Small, before
     - 26,328
     - 2,502
     - -16.7
     - +0.6
     - ``flush_ctx_i`` into a reader count
   * - Small, after
     - 28,762
     - 2,982
     - +5.4
     - +5.1
     - ``dec_i`` to ``preg_room_o``

The reader counts now meet the estimate with 15 ps to spare, on the path from ``flush_ctx_i`` through the owner compare into the count. The latest path of the large build is the room logic from ``dec_i`` to ``preg_room_o``, which this change does not touch and which stood at -1.4 ps before it. Under the ideal clock the worst path is also ``flush_ctx_i`` into the counts, because its fan-out to the 160 owner compares is not buffered before repair. The decrement registers add 960 registers in the large build.

The synthesized small-build rename, run alone as above, was proved equal to its RTL by the equivalence check in the way of ``make signoff-equiv-units`` for one module, in 107 s and 1.4 GB. The same check of the design before the change also passed, in 103 s. The synthesized netlist therefore does not show whether the change ends the missing answer on the routed netlist, and the routed netlist has not been checked since the change.

In the whole block the decrement's sum of 36 matches, written as a chain of increments, was then the latest path (see Whole block), so the matches are now summed in pairs. Run alone again in the same way, the large rename is 57,410 cells with 5,964 registers, meets the estimate with 9 ps to spare (``flush_ctx_i`` into a reader count) and misses the ideal clock by 38.4 ps.

The late decrement lowered the read-beat busy fraction of ``make top-large-attn_perf`` from 0.920 to 0.916.

Vector ALU timing pass
~~~~~~~~~~~~~~~~~~~~~~

We synthesized the ALU alone before and after the changes below, with the command of ``make synth-units-large`` and ``make synth-units-small`` run for ``elk_valu`` with its lanes kept. Every result stays bit-exact, and every lane stage and every latency at the unit's ports is as before. Slacks are in ps.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells before
     - Ideal before
     - Estimate before
     - Cells after
     - Ideal after
     - Estimate after
   * - large
     - 228,506
     - -185.7
     - +1.9
     - 227,367
     - +75.5
     - +16.3
   * - small
     - 68,467
     - -65.4
     - +21.2
     - 69,735
     - +13.1
     - -0.1

The paths of the large build below are those that failed before, each with the worst slack of its endpoints under the ideal clock. Before the changes every one of the 2,000 worst endpoints failed. After them none of the 2,000 worst fails, and the list ends at +387.1 ps.

.. list-table::
   :header-rows: 1

   * - Path
     - Before
     - After
   * - the adder's rounding stage (from ``s2_lead_zeros_q``) into the row reduction's ``acc_q``
     - -185.7
     - not among the 2,000 worst
   * - the beat register ``s0_opnd_o`` into the multiplier's ``s1_part_q``
     - -156.7
     - not among the 2,000 worst
   * - ``flush_ctx_i`` into the pick's ``inflight_q``
     - -77.9
     - +196.5, from ``kv_addr_i``
   * - a slot through the pick to ``a_addr_o``
     - -64.5, from ``head_q``
     - +75.5, from the pick's ``r2_q``
   * - the beat register into the adder's ``s1_small_q``
     - -63.1
     - +180.8

The changes, in the order of the paths:

- Row reduction. Each lane's adder result went through a write select of all 16 lanes to every one of the 128 partial sums of the four contexts, so one result bit drove 128 registers before any buffering. Each partial sum now has one writing lane (see Row reductions), and a result bit drives 8. The read select offers a lane only the partial sums it can name, which shortened the path into the adder's align stage.
- Adder. The rounding carry is formed beside the increment, and the result is packed for both values of the carry, so the exponent range checks and the 32-bit result select no longer wait for the increment. This took the adder's last stage off the list.
- Multiplier. The first stage formed four 12-bit by 12-bit products behind the beat register, which also feeds the function unit, the conversions and the reduction select. It now forms nine byte products, and the second stage adds them. The second stage's worst path is +272 ps.
- Pick. Each slot keeps its head instruction in a register of its own and looks up the reads of the following beat a cycle ahead (see Stream slots), which took the entry select and the beat sequence off every pick path. A flush no longer takes its context out of the pick of its own cycle, and the beat goes on dead instead (see Flush and reset), which took the flush off the paths to ``a_addr_o`` and ``inflight_q``.

The estimate's worst path on the large build is ``kv_addr_i`` to ``a_addr_o`` (+16.3 ps), which runs straight through the unit and has a fifth of the period here. In the block, ``kv_addr_i`` comes from the MAC array's issue register. On the small build the estimate is -0.1 ps, from the beat register to the input of a kept lane, and the synthesis run calls the clock met with 10 ps to spare. The small build's worst ideal slack was +49.1 ps before the last change, the following-beat lookahead, and is +13.1 ps after it. The slot's ``picked_q`` now also chooses between the two lookups of the following beat, and its larger load delays the pick to ``a_addr_o``.

Scheduler table search
~~~~~~~~~~~~~~~~~~~~~~

The whole-block run (see Whole block) missed the clock by 72 ps on the scheduler's table search, from ``cur_index_q`` into ``next_index_q``. In one cycle that path decoded the current index into the mask of the entries above it, with a shift and a 64-bit subtract, and then found the first candidate under the mask. The current entry is now held as that mask (see Memory QoS scheduler, Pipeline), so the search starts from registers with an AND of the candidates and the mask. The table's rules and its timing at the ports are unchanged.

We synthesized the scheduler alone for the large build before and after, with ``make synth-units-large UNITS=elk_qos``, and the table module alone with ``make synth-units-large UNITS=elk_qos_table``. The search is not among the latest paths that the estimate lists for the scheduler, so its ideal slack is taken from the paths into ``next_index_q`` and ``next_above_q``. Slacks are in ps.

.. list-table::
   :header-rows: 1

   * - Figure
     - Before
     - After
   * - scheduler, estimate
     - +18.0
     - +14.0
   * - scheduler, ideal
     - -20.0
     - -236.3
   * - scheduler, worst path of the search, ideal
     - +761.7
     - +1,175.2
   * - table alone, estimate
     - +22
     - +4
   * - table alone, worst path of the search, estimate
     - +686.6
     - +1,172.1
   * - scheduler, cells
     - 57,570
     - 58,018
   * - scheduler, registers
     - 12,267
     - 12,507

- The search arrives at ``next_index_q`` 435 ps earlier in the scheduler run (1,507 ps against 1,943 ps). Before, its worst path ran from ``cand_q`` through the priority chain, and paths from ``cur_index_q`` set eight of the twelve index bits.
- The estimate's latest path in the scheduler ran from a queue's ``head_q`` into the table's ``hp_sent_q`` before, and from ``head_q`` to ``pick_burst_q`` after. The latest path into the table after the change is ``head_q`` into ``cur_remain_q`` (+19.9 ps). The table run alone is set by ``rd_index_i`` to ``rd_weight_o`` in both, a register read that passes straight through the module.
- Under the ideal clock the scheduler's worst path after the change runs from ``head_q`` through the pick into the table's ``cur_remain_q`` (-236.3 ps). Of the 2,000 worst endpoints, 581 fail under the ideal clock after the change and one before. They start at ``cmt_i`` and ``flush_ctx_i``, the commit marking and flush removal of the queues, and at ``head_q``, the pick, none of which the change touches. The worst is within the unit target of -278 ps (see Gather unit and scheduler), and the estimate meets the clock in both runs.
- The two masks of each level add 240 registers. Bit 0 of a mask is always 0 and is removed.

The unit runs do not show the whole-block miss, because the search had over 680 ps to spare in both before the change. The table search is not among the failing paths of the later whole-block runs (see Whole block).

Token chain adder
~~~~~~~~~~~~~~~~~

The chain and its one-cycle adder have since been replaced by the tree of MAC array, Token sums as a tree, after this adder still missed the whole-block estimate by 88 ps. The figures below are of the chain.

A whole-block run (see Whole block) missed the clock on the token chain, from a head's group sum (``sum_o``) through the chain adder into ``select_q``. The chain must add one group sum a cycle, and the numerics of the specification (section Numerics) fix the order and the rounding of each addition. We replaced the chain's adder with the one-cycle two-path adder described in MAC array, Arithmetic, and dropped the select of a token's first group after it, which is now an addition to -0.

The results stayed bit-exact. The adder proof of that design showed that the new adder equals the two-stage add of the lanes for every pair of FP32 operands, and that adding -0 returns every operand of the form the reduction tree gives. With one rounding decision of the far path changed in a copy, the proof failed with a counterexample. The MAC unit tests and the top-level smoke, format and attention tests of both builds passed, and those cover QK in BF16, FP8 and INT8 against the model.

We synthesized the score buffer alone for the large build (``make synth-one-elk_mac_score``) on the design before the change, after it, and on the design after the lanes' split (see Accumulate stage), where the chain adder ran the lanes' two halves in one cycle. A module alone has 40% of the period outside every port, so its paths from ``gsum_i`` are pessimistic, and its estimate names the latest path of the module, which after the change is no longer the chain.

.. list-table::
   :header-rows: 1

   * - Run
     - Before
     - After
     - Two halves
   * - layout estimate
     - -76 ps (``gsum_i`` into the chain)
     - +6 ps
     - +1 ps (``token_slot_i`` into ``scale_raw_q``)
   * - ideal clock, the chain (``gsum_i`` into ``token_q``)
     - -243 ps
     - -147 ps
     - -128 ps
   * - failing endpoints of the 2,000 worst, ideal clock
     - 1,601
     - 1,484
     - 1,257
   * - cells
     - 72,225
     - 70,471
     - 73,137

Most of the gain came from the near path, whose differences no longer wait for the exponents. In the whole block the chain stayed the latest path until the tree replaced it (see Whole block).

Accumulate stage
~~~~~~~~~~~~~~~~

A whole-block run missed the clock by 166 ps by the estimate on a lane's accumulate stage, from ``mid_q`` into ``result_q``. That stage ran the 28-bit add, the leading-zero count and shift of the exact near case, and the rounding increment with its range checks, in series. It cannot take a third stage, because ``result_q`` is forwarded into the align stage of a ``PV`` that returns to its row two steps later. We split the chain adder's two paths over the lanes' two stages (see MAC array, Arithmetic). The align stage forms the near differences and their leading-zero counts beside the alignment shift, and the accumulate stage holds the two far sums with their select and the near shift.

The results stay bit-exact. The earlier two-stage add is kept unchanged as the reference of the proof. ``make formal-fp32_add`` proves the lanes' pair equal to it for every pair of FP32 operands, and checks that a value known in the align stage (``RESCALE``, ``ACCCLR`` and the positions a ``PV`` leaves alone) passes the accumulate stage unchanged (formal proofs, FP32 adder). With the tie rule of the far path removed in a copy of the new accumulate half, the proof fails with a counterexample. The MAC unit tests and the top-level smoke, format, attention, row and stream-flush tests of both builds pass, and ``make top-large-attn_perf`` gives the same figures as before (read-beat busy fraction 0.916, MAC busy 0.905, ALU busy 0.423).

We synthesized ``elk_mac_lane`` of the large build alone before and after, at the clock of 2,778 ps (``make synth-one-elk_mac_lane``) and with the period cut to 2,000 ps (the same with ``SYNTH_PERIOD=2000``). The second run shows how short each stage can be made, because at the clock synthesis spends spare time on area. The layout estimate lists only the latest paths, and the accumulate stage was never among them, so the table gives it under the ideal clock alone. The align stage is taken from its registers (``fwd_align_q``, ``result_q``, ``row_rd_q``, ``addend_q``), because paths from the ports of a module synthesized alone start late in the period.

.. list-table::
   :header-rows: 1

   * - Run
     - Before
     - After
   * - lane, layout estimate at 2,778 ps
     - +10 ps
     - +31 ps
   * - align stage, layout estimate at 2,778 ps
     - +56 ps
     - +66 ps
   * - align stage, ideal clock at 2,778 ps
     - +105 ps
     - +187 ps
   * - accumulate stage, ideal clock at 2,778 ps
     - -77 ps
     - +943 ps
   * - lane, layout estimate at 2,000 ps
     - +24 ps
     - +35 ps
   * - align stage, layout estimate at 2,000 ps
     - +24 ps
     - +45 ps
   * - align stage, ideal clock at 2,000 ps
     - +689 ps
     - +635 ps
   * - accumulate stage, ideal clock at 2,000 ps
     - +703 ps
     - +923 ps
   * - cells at 2,778 ps
     - 127,714
     - 143,147
   * - area at 2,778 ps
     - 17,360 um2
     - 19,072 um2

The latest path of the lane after the change starts at its ``prob_i`` port at both periods. Before the change it did so at 2,778 ps, and at 2,000 ps it was the align stage. The registers stay at 20,605 a lane. The area grows by 10% a lane, which comes from the four near differences with their counts and the two far sums of every element. In ``make synth`` the sixteen lanes grew from 269,814 to 300,991 um2.

Failing paths
~~~~~~~~~~~~~

The paths below still fail in the unit runs above. Each is a case for the unit's owner, with the change we suggest.

- MAC array, after the lane-state redesign. The paths that failed before now pass on the small build: the probability register into the ``PV`` multipliers (-580 ps estimated), now a multiply stage and a rounding stage, and the lane multiply to ``prod_o`` (-386 ps ideal), whose query operands are now registered. Three paths still failed under an ideal clock in the whole array. The INT8 K scale multiplied and rounded the token's dot product in the cycle of the score-buffer write (-304 ps, ``slot_q`` to ``score_q``), and it now has a product stage. The token chain added a group sum to its context's partial sum in one cycle, because the next group of the same token can follow in the next cycle (-317 ps, ``same_q`` to ``token_q``). It was given a one-cycle two-path adder (see Token chain adder) and then replaced by the tree (see MAC array, Token sums as a tree). The accumulate stage normalizes, rounds and writes a row (-224 ps on the small build and -317 ps in the large array, ``mid_q`` to ``acc_q``), and it cannot take a third stage, because a ``PV`` returns to its row two steps later in the large build. The second pass (see MAC array, second pass) shortened the chain and the accumulate stage. After a later whole-block miss of 166 ps by the estimate on ``mid_q`` into ``result_q``, the near differences and their leading-zero counts moved into the align stage, and the accumulate stage now holds only the far sums with their select and the near shift (see Accumulate stage). In the lane synthesized alone for the large build, the accumulate stage went from -77 ps to +943 ps under the ideal clock of 2,778 ps. In the whole-block run after that change the accumulate stage no longer failed, and the chain was the latest path again. The present run meets the clock by the estimate, with no endpoint of the score buffer among its 2,000 worst (see Whole block).

Whole block
~~~~~~~~~~~

``make synth`` synthesizes the whole large build with the MAC and ALU lanes kept. The criterion for the clock is the layout estimate after repair, which synthesis gives in its closing note and ``make synth`` prints as the estimated slack. The slack under an ideal clock is information only. The small build's layout met setup by +230 ps at the slow corner with the same MAC accumulate stage that missed the ideal clock by 344 ps in its synthesis, and the present layout met it by +228.9 ps after an ideal-clock miss of 295.4 ps (see Layout of the small build), so repair closes far more than a tenth of the period.

On the design before the change of the scheduler's table search, ``make synth`` gave 2,923,729 cells, 542,243 of them registers, 88 macros and 447,428 um2 of cell area, of which the sixteen MAC lanes take 1,875,360 cells and 329,680 registers and the sixteen ALU lanes 126,176 cells. The layout estimate misses the clock by 72 ps, on the table search of the scheduler (``u_qos.u_table``, ``cur_index_q`` into ``next_index_q``). Under the ideal clock the worst slack is -297.2 ps, and all of the 2,000 worst endpoints are in the MAC array, the worst a lane's ``mid_q`` into ``acc_q``, the accumulate stage. The run took about 7 minutes on six threads and peaked at 9.0 GB.

The latest path of the estimate moved between units from run to run as the design changed. We made four runs of the whole block in the course of the changes below, each on a design a few lines away from the one before.

.. list-table::
   :header-rows: 1

   * - Design
     - Estimate (ps)
     - Latest path
   * - before the changes below
     - -10
     - a MAC lane's ``fwd_align_q`` into ``mid_q``, the forwarding select of the align stage
   * - with one forwarding select a head and the translator's pins held per gather
     - -65
     - a command queue's read pointer into the front end's configuration state (``spec_q``)
   * - also with the narrowed rename and dispatch registers and the index views
     - -127
     - the translator's ``pin_other_idx_q`` through the victim pick into ``pin_other_q``
   * - also with the front end's queue head registers, the translator's one-hot victim test and the shared prefix adder
     - -72
     - the scheduler's table search, ``cur_index_q`` into ``next_index_q``
   * - also with the table search on a mask and rename's late reader decrement
     - -163
     - commit's ``read_done_q`` into a reader count's ``down_q``, through a chain of 36 increments
   * - also with the matches of a reader count summed in pairs
     - -184
     - the free list's ``free_q`` into ``cand_count_q``, through two find-first carry chains in series
   * - also with the refill picks found by prefix scans
     - -107
     - the MAC array's ``slot_q`` into the score buffer's ``scaled_q``, the INT8 K scale multiplied and rounded in one cycle
   * - also with the K-scaled score rounded in the write cycle
     - -159
     - a head's reduced group sum (``sum_o``) into the score buffer's token chain (``select_q``)
   * - also with quantize-on-write, rename's identical count modules and the chain's two-path adder
     - -166
     - a MAC lane's ``mid_q`` into ``result_q``, the accumulate stage
   * - also with the two-path adder split over the lanes' align and accumulate stages
     - -88
     - a head's reduced group sum (``sum_o``) into the score buffer's token chain (``select_q``)
   * - also with the token sums as a pairwise tree
     - +20
     - a MAC lane's element register (``elem_q``) into its product register (``mul_q``)
   * - also with the query in both lane layouts (release 1.0)
     - +15
     - a MAC lane's element register (``elem_q``) into its product register (``mul_q``)
   * - also with shared pages (present)
     - +7
     - a scheduler class queue's ``head_q`` into the granted burst (``pick_burst_q``)

On the present design, with shared pages, ``make synth`` meets the clock by 7 ps by the estimate, on the scheduler's path from a class queue's head into the granted burst. It gives 3,456,336 cells, 620,261 of them registers, and 515,107 um2 of cell area, in about 6 minutes on two threads. That is 17,752 cells and 4,648 registers more than on the design of release 1.0. Under the ideal clock the worst slack is -313.4 ps, and the 2,000 worst endpoints are spread over the scheduler (300, -313.4 ps, the same path), the front end (81, -205.7 ps), the vector ALU (357, -201.4 ps), the gather unit (96, -114.7 ps), commit (30, -112.4 ps), the scatter unit (3, -58.9 ps, the combining lines' address), the MAC array (103, -57.6 ps, the score buffer) and the translator (14, -41.0 ps).

On the design of release 1.0, with the query in both lane layouts (see MAC array, Lane layout), ``make synth`` met the clock by 15 ps by the estimate. It gave 3,438,584 cells, 615,613 of them registers, and 512,633 um2 of cell area, in about 6 minutes on six threads. The sixteen MAC lanes take 2,332,672 cells and 396,304 registers of it. Under the ideal clock the worst slack was -268.2 ps, and the 2,000 worst endpoints were spread over the front end (304, -175.1 ps, a command queue head), the vector ALU (286, -146.1 ps), the gather unit (128, -139.4 ps), the MAC array (111, -118.4 ps, the score buffer), the scheduler (106, -268.2 ps, the table's ``hp_sent_q``) and the scatter unit (71, -24.1 ps). The design with the token sums as a tree met the clock by 20 ps with 3,254,476 cells, 548,977 of them registers, and 485,281 um2 of cell area, in 5.4 minutes on four threads with a peak of 11.8 GB. The tree adds 17,629 cells and 2,108 registers to the run before it. Under the ideal clock its worst slack was -207.2 ps, and its 2,000 worst endpoints were spread over the vector ALU (288, -207.2 ps, an adder's first stage), commit (43, -188.4 ps), the scheduler (122, -149.6 ps), the translator (801, -110.2 ps), the gather unit (128, -95.8 ps), the MAC lanes (338, -69.8 ps) and the scatter unit (2, -64.5 ps). No endpoint of the score buffer is among them. The runs before it are described below.

Each of the first ten paths was fixed in the RTL (the forwarding select is registered once for each head, see MAC array, the front end's queue heads, see Front-end queue heads, the translator's one-hot victim test, see Block-table translator, the table search, see Scheduler table search, rename's counts and free list, see Rename, the score buffer's rounding stage, the chain's two-path adder, see Token chain adder, the lanes' accumulate stage, see Accumulate stage, and the chain itself, see MAC array, Token sums as a tree), and each run but the last found another. On the design before the tree ``make synth`` gave 3,236,847 cells, 546,869 of them registers, and 483,005 um2 of cell area, in 6 minutes on six threads. The lanes' two-path adders added 275,740 cells to the run before them. The estimate missed the clock by 88 ps, again on the token chain, and the ideal clock by 330.0 ps on the same path. Under the ideal clock 1,697 of the 2,000 worst endpoints were in the MAC array, 128 in the gather unit's read tags (``rcv_q``, -326.6 ps), 137 in the scheduler's table (``hp_sent_q``, -204.0 ps), and a few in the front end, the vector ALU, the scatter unit's ring address and rename's free list (-79.5 to -135.9 ps). The score buffer synthesized alone had -128 ps on the chain under the ideal clock, against -330.0 ps in the whole block (see Token chain adder), so the whole-block run did not build the chain as short as synthesis can. In the synthesized netlist of the small build the chain's latest path ran through 20 full adders in series from ``sum_o`` in its first 1.4 ns, a ripple carry that synthesis built for one of the plain subtractions of the adder's first half (the exponent differences and the near differences), where the far sums use the package's prefix adder (``prefix_add``). Synthesis notes that a slower, more thorough run often closes a miss of this size, at three to six times the run time, which we have not tried.

The synthesis of ``make pnr`` of the whole small build on the design of the present layout misses the clock by 53 ps by its estimate and by 360.5 ps under an ideal clock. The layout repairs both (see Layout of the small build).

Layout of the small build
~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr`` lays out the small build whole from ``syn/config.mk`` and ``syn/elk_vpu.sdc``. At 45% utilization of the synthesized cells the die is 674 um square. Synthesis keeps the units, the MAC and ALU lanes (``elk_mac_lane``, ``elk_valu_lane``) and rename's free list and reader counts (``elk_preg_free_list``, ``elk_rename_readers``) as modules, and the layout keeps them too (``OPENROAD_HIERARCHICAL``), with the module ports left as they are, so that the routed netlist can be proved equal to the RTL one unit at a time. The netlist holds ten register-file macros.

.. list-table::
   :header-rows: 1

   * - Macro
     - Count
     - Instances
   * - ``fakeregfile_128x64``
     - 8
     - ``u_vrf.g_bank[0]`` to ``g_bank[3]``, two 64-bit halves of each bank (``g_col[0]``, ``g_col[1]``)
   * - ``fakeregfile_64x64``
     - 2
     - ``u_gather.u_tags.u_rrob``, the two halves of the read reorder buffer

Every signal pin of these macros sits on M4 along one long edge, 210 pins in 32 um on a ``fakeregfile_128x64``. ``syn/macro_place.tcl``, which the flow runs as ``MACRO_PLACEMENT_TCL``, stacks the macros in one column on the left edge of the core, in the order of their names from the reorder buffer at the bottom to bank 3 at the top. They are 12 um apart and the column is centred on the edge. Each macro is mirrored (``MY``) so that its pins face the core, and the script stops if they do not. The rows are cut back 12 um in front of the pins and 2 um above and below each macro (``MACRO_ROWS_HALO_X``, ``MACRO_ROWS_HALO_Y``), and a hard placement blockage covers the same area, so the router fans the pins out where no standard cell or tap sits. No port is placed on the left edge.

This floorplan replaces the automatic macro placer, which packed the eight bank macros into three columns 0.7 um apart. Up to 636 pins of a column then faced the back of the next column across a 10 um channel, and the router left 1,199 violations there (229 with 2 um halos). Note that the blockage must stay inside the rows' halo, because the cut rows end in fixed endcaps and a fixed cell under a hard blockage fails detailed placement.

Global placement runs without its timing and routability modes (``GPL_TIMING_DRIVEN``, ``GPL_ROUTABILITY_DRIVEN``). With them the placer grew past 10 GB and was stopped for lack of memory three times on the machine the layout shares. Timing is repaired from placement on. Detailed routing peaked at 15.9 GB in the present layout.

The ports are timed against ``port_clk``, a clock of the same period whose source latency of 450 ps stands for the SoC's tree to the registers beside the block (see Ports in the specification). The layout's tree reaches the block's registers after about 450 ps at the fast corner and about 620 ps at the slow one. Before this, the port delays were counted from the clock at ``clk_i``, and hold repair padded every input path by the whole insertion delay, which cost the slow corner its setup on ``psel_i``. Hold repair also aims 10 ps past the requirement (``HOLD_SLACK_MARGIN``), because extraction took up to 6 ps from paths it had left just met.

The estimates of placement, clock tree synthesis and global routing now use the extraction rules of the final step, where they used the platform's layer values alone (see Tools, Layout). With the layer values the estimate put the fast-corner clock tree later than extraction did. A path between two registers loses only the change in skew, but an output is timed against the fixed latency of ``port_clk`` and loses the whole shift. Hold repair of the last layout therefore found every endpoint met by its margin after global routing (+10.0 ps in the table below), left the outputs alone, and extraction found them short. A macro pin fed by a long wire lost a few picoseconds in the same way. The requirement, the uncertainty and the port delays are unchanged. With the extraction rules, hold repair after clock tree synthesis found 1,363 failing endpoints, down to -119.3 ps, among them outputs such as ``m_axi_bready_o`` and the data pins of the register-file macros, and padded all of them.

The present layout ran on the design with shared pages. Its synthesis gives 1,419,762 cells, 281,517 of them registers, in 205,626 um2 of cell area, and misses the clock by 53 ps by its estimate (commit's ``head_q`` into ``map_q``) and by 360.5 ps under an ideal clock before repair. Setup timing is below (``make pnr``, slow corner).

.. list-table::
   :header-rows: 1

   * - Step
     - Worst setup slack (ps)
     - Worst endpoint
   * - Synthesis, ideal clock
     - -360.5
     - before repair
   * - Clock tree, after repair
     - +218.9
     - ``u_qos/pick_burst_q``
   * - Global route, after repair
     - +169.1
     - ``qactive_o``
   * - Routed, extracted (sign-off)
     - +175.4
     - ``qactive_o`` from ``cmd_valid_i``, the slow corner

At sign-off hold has +35.1 ps at the slow corner and +9.1 ps at the fast one, and setup has +336.4 ps at the fast corner. The router connected all 1,558,763 nets with no DRC violation, and the flow wrote the SPEF and the GDS. Hold repair found 2,771 failing endpoints after clock tree synthesis and added 5,831 buffers there, and 6,783 more after global routing. The block ends at 214,818 um2 of cells, 47% of the core. ``make pnr`` took 20 minutes on 6 cores, synthesis included, with peaks of 14.5 GB in clock tree synthesis and 16.2 GB in detailed routing.

The layout of release 1.0, with the query in both lane layouts, synthesized to 1,403,835 cells, 277,684 of them registers, in 203,021 um2, met the clock by 4 ps by its estimate and missed it by 331.7 ps under an ideal clock. It routed 1,540,958 nets with +162.3 ps of setup (slow corner) and +314.1 ps (fast), and hold of +23.9 ps (slow) and +8.1 ps (fast), in 27 minutes with a peak of 15.9 GB in detailed routing.

The layout before that of release 1.0, of the design with the token sums as a tree, routed 1,445,627 nets with +228.9 ps of setup at the slow corner and +9.3 ps of hold at the fast one. Earlier layouts routed 1,386,189 nets (with the token chain's one-cycle adder, +225.7 ps and +8.3 ps), 1,279,883 nets (before quantize-on-write, +124.4 ps and +8.5 ps) and 1,299,302 nets (before the two-path adders, +250.5 ps and +8.5 ps), and 1,285,920 nets before the front end's queue head registers (+169.7 ps and +3.8 ps), where extraction took up to 6.2 ps from the margin of 10 ps at the fast corner.
