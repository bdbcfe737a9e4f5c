Design review
=============

The plan was reviewed against the requirements before design work started, by working concrete cases through it: operations that meet on the same state, full queues, errors and resets in mid-operation, and the budgets recomputed. A second review of the revised plan added rows R15 and R16, a review of the execution-stream redesign rows R17 to R21, a review of the register, lane-state and translator revision rows R22 to R27, a review of quantize-on-write rows R28 to R31, a review of the token sums as a pairwise tree row R32, a review of shared pages rows R37 to R47, and a review of tree masks rows R48 to R54. Rows R33 to R36 are defects found in the signed-off design by directed cases, each with its input and cause. Each row is a case the plan got wrong, and the architecture carries its fix. The tests are described in the test plan, and the model switches in the protocol models document.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Row
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covering test or run
   * - R1
     - Out-of-order issue let MAC instructions of one context overtake each other: a ``PV`` on a later V group ran before an earlier one, a ``RESCALE`` before an older ``PV``, a ``QLOAD`` for the next head before an older ``QK``. Accumulators and query latches held the wrong values and the reduction order broke.
     - high
     - MAC instructions of one context issue in program order. Other contexts and ALU instructions still issue out of order.
     - ``review_order``, top level, V data of one context returned oldest group last
   * - R2
     - The MAC array also had to read probabilities, rescale factors and scales through its KV port, 38 cycles per 32 KV beats, which capped read busy near 84%. A consumer that stalled on an interleaved R beat held the only array.
     - high
     - An auxiliary read port fills per-context operand latches while the previous instruction streams. The rescale became a power-of-two exponent change. A consumer issues only when every beat of its source bursts is in the read reorder buffer.
     - ``attn_perf``, the read-busy target run, which reports MAC busy and wait cycles
   * - R3
     - The query (2 KiB) and the accumulators (4 KiB) do not fit one register group (1 KiB), and lane query positions depend on the KV format.
     - medium
     - ``QLOAD`` and ``ACCRD`` carry a slice number, and ``QLOAD`` records the format in force at decode.
     - MAC unit test, every query and accumulator slice in every format
   * - R4
     - Store S1 left a partial line, a younger gather G hit it, and a store S2 younger than G merged into the line before commit. The line could not be written until S2 committed, and S2 could not commit before G.
     - medium
     - Only committed bytes enter the combining lines.
     - * message model, switch ``FIX_COMMITTED_COMBINE``
       * ``review_order`` (R4 case), ``scatter_during_walk`` and the scatter unit test
   * - R5
     - Younger ready scatters took every store-data entry, the oldest scatter found no space, and nothing could commit.
     - high
     - Scatters of one context issue in program order, and store-data entries are a pool with a per-context cap.
     - ``review_flush`` (R5 case), two contexts, oldest scatter's source behind a blocked gather and twelve ready scatters behind it
   * - R6
     - A committed gather's bursts sat in a blocked class when a younger instruction trapped. The flush removed every unsent burst of the context, so the register was never written and a reader hung after resume.
     - high
     - Queued bursts and tags carry their reorder-buffer entry, and a flush removes only those of squashed gathers.
     - * message model, switch ``FIX_FLUSH_SQUASHED_ONLY``
       * ``review_flush`` (R6 case) and ``corner`` (a context flushed with every tag outstanding)
   * - R7
     - A gather committed with bursts still queued, a younger write of the same architectural register committed and freed its register, another context took it, and the late burst landed in it.
     - high
     - Each physical register counts the bursts queued or in flight that target it, and is freed only when the count is zero.
     - * message model, switch ``FIX_PENDING_COUNT``
       * tag pipeline model, switch ``FIX_QUEUED_ZERO``
       * ``review_flush`` (R7 case) and ``flush_frees_registers``
       * formal property that no drain targets a register whose pending bit is clear (``make formal``)
   * - R8
     - A gather committed with its burst queued, a fence completed, a scatter to the same line committed and was written, and the burst then read the new data.
     - high
     - A line is not written while an older overlapping gather burst of its context is queued or in flight, and a fence waits for older reads as well as writes.
     - * message model, switch ``FIX_GATHER_BEFORE_STORE``
       * ``review_order`` (R8 case), a ring that wraps onto slots just gathered
   * - R9
     - A small-build register is 64 B and an INT8 token 128 B, so a ``QK`` on one register never saw a whole token.
     - medium
     - MAC instructions take a register group that holds whole tokens, and the head dimension is fixed at 128.
     - ``attn_bf16_1ctx`` and ``attn_4ctx`` in the small build, BF16, FP8 and INT8
   * - R10
     - An error response on a write after the last commit of a program produced no record and no interrupt.
     - medium
     - The bus error record and interrupt are raised when the response arrives.
     - ``review_flush`` (R10 case) and ``traps``
   * - R11
     - Walks started only on a miss, so each context lost about 175 cycles per block-table line, 7% of the time or more.
     - high
     - The translator fetches the next line of a sequence when a line is first used.
     - ``attn_perf``, which reports the walks and the cycles that gathers waited for them (walks were also seen hidden when probed)
   * - R12
     - INT8 at head dimension 64 revisits each accumulator every cycle, so a two-stage adder ran ``PV`` at half rate and capped read busy at 67%.
     - high
     - The head dimension is fixed at 128, where every token spans at least two groups.
     - none beyond the format tests, because the mode no longer exists
   * - R13
     - The register budget left out queueing on R and in the MAC array. A register is held about 221 cycles, so 11 registers a context gave 80% read busy.
     - medium
     - The kernel keeps 17 registers of gathers in flight per context with 32-token softmax blocks, and the class quotas allow 62 tags.
     - ``attn_perf`` at latency 100 to 250 and ``attn_perf250`` at 250
   * - R14
     - Lane state is about 98,000 flops in the small build, read as over the 40,000-cell limit on a whole-block layout.
     - low
     - None. The requirements allow a whole layout and use that figure only to permit splitting. Synthesis reports the cell count, and the small build is laid out whole first.
     - synthesis and layout runs of the small build
   * - R15
     - A flush found squashed bursts by reorder-buffer entry. A committed gather's entry was reused by a younger gather that then trapped, so the flush discarded the committed gather's reads.
     - high
     - Every queued burst and tag has a committed bit, set when its gather commits (also in the cycle it is granted). A flush touches only bursts and tags with the bit clear.
     - * message model, switch ``FIX_COMMITTED_BIT``
       * tag pipeline model, switches ``FIX_GRANT_CMT_BYPASS`` and ``FIX_FLUSH_SEES_CMT``
       * ``review_flush`` (R15 case); ``commit_and_flush_same_cycle`` cannot reach its case at the top level (known issues), and the gather unit test sets it and ``cmt_grant_same_cycle`` itself
   * - R16
     - Store S1 left line L partial, a younger gather G1 had to wait for L and committed, and a store S2 younger than G1 combined into L. L then waited for G1's read and G1 for L, forever.
     - high
     - A burst closes the lines it waits for to combining when it is generated, before its gather completes. Later stores to those addresses take a new line, ordered behind the burst.
     - * message model, switches ``FIX_CLOSE_ON_WAIT``, ``FIX_WAIT_CLEAR_ON_ACK`` and ``FIX_OLDER_ONLY``
       * ``review_order`` (R16 case and ``line_reuse_wait``)
   * - R17
     - A flush of a context whose ``QK`` waited in its MAC slot either left the ``QK`` there for good, or removed it while its last score group was still in the reduction pipeline. The scores' register was freed at once and renamed by another context, and the stale write then landed in it and set its written bit.
     - high
     - A flush empties the context's MAC and ALU slots and partial sums. Every MAC and ALU write carries the flush epoch of its context, and the register file takes and drops a write whose epoch is stale or whose context is flushed in that cycle.
     - * register-file unit test (stale and flushed MAC and ALU writes dropped, no written bit set)
       * commit unit test (epoch counts every flush)
       * ``streams_flush_qk``, a flush in the middle of a ``QK`` while another context takes the freed registers at once
   * - R18
     - Beats of a squashed gather that had arrived but not drained were neither queued nor in flight, so the register's burst count fell to zero, the register was renamed, and the beats then drained into it.
     - high
     - The count falls only when the tag is freed, after the drain has written or dropped the burst's last beat, and the drain checks the tag's discard mark as it reads each beat.
     - * gather unit test, flushes aimed at beats that wait behind a drain slowed by zero writes, with the register required pending while a burst owes beats and no write of a squashed gather
       * ``streams_flush_drain``, the squashed gather's beats arriving behind the error beat in one run
   * - R19
     - The pipelined scheduler pick granted from eligibility computed before its own previous grant, so a class with one slot of quota or one burst of fabric credit left was granted twice.
     - high
     - Eligibility subtracts the grants still in the pick pipeline from quota, fabric credit, free tags and AR buffer room. The finish tag or table weight is charged at the pick, and a grant is checked again against the live counters and cancelled without side effects if they fail.
     - * scheduler unit test, quota 1 and fabric credit of one burst
       * proofs ``grant_within_quota`` and ``grant_within_fabric_credit`` (``make formal``), also run as assertions in ``fv-qos``
   * - R20
     - A command word or an APB transfer offered to a block whose clock the SoC had stopped after a Q-channel accept could not raise ``qactive_o``, because the offer was sampled by the stopped clock. The SoC never restarted the clock, and an APB transfer could also complete into a block that had already accepted.
     - medium
     - ``cmd_valid_i`` and ``psel_i`` reach ``qactive_o`` without a register, and the constraints time those paths. An APB transfer counts as work, a transfer in progress or starting while the block quiesces makes it deny, and ``PREADY`` stays low from the start of quiescing until the deny or the exit.
     - * ``qchannel``: a request in each APB phase, an APB write and a command word offered after the accept with the testbench clock stopped
       * ``unit-power``: requests with ``PSEL`` high at the request, during the drain and after the accept
   * - R21
     - Group 0 of every register sat in bank 0, so the one-group softmax steps of interleaved slots collided in every cycle and could take cycles from the MAC KV stream.
     - medium
     - Group g of register p is in bank (g + p) mod 4, the MAC KV read is first among readers, and the ALU pick skips a slot whose read would meet the KV read's bank.
     - * register-file unit test (group 0 of four registers and the four groups of one register each granted in one cycle, fixed priority, KV never refused)
       * ``attn_perf`` reports the cycles the KV read lost to bank conflicts, which must be zero
   * - R22
     - Early commit of an arithmetic instruction's mapping freed a register whose producer had not written it yet. ALU instruction A0 committed its mapping of a register while its source was still in memory, a younger writer of the same architectural register committed, the old physical register had no readers and no bursts and went to another context's gather, and A0 then wrote it.
     - high
     - A register is released only when its reader count is zero, no burst targets it and the instruction that took it has committed. A MAC or ALU instruction completes with its last write, so its register cannot be released before it is written. The architecture's count of pending writes is replaced by the commit of the producer (specification, Departures).
     - * ``r22_committed_write_pending``, ALU results on a slow load overwritten by younger results while the other contexts rename, with ``rand_release`` and the sharing monitor of ``regmon`` in every top-level test
       * rename unit test, ``early_test``: the replaced register stays deferred after its reader ends until its producer commits
   * - R23
     - With reader counts, a squash decremented the count of a source already read, so the register was freed while an older reader still waited.
     - high
     - Reader counts fall only at the reader's completion, which commit reports once and never in the flush cycle of the context. A flush zeroes the counts of every register of its context, because every reader of those registers belongs to the context and none is still running after the flush. No count is decremented for a discarded reader.
     - * ``r23_squash_read_source``, scatters squashed after reading their sources while older readers wait
       * rename unit test, ``early_test``: a flush zeroes the count of a register read by a discarded instruction
       * commit unit test: every completion reported on ``read_done`` with the entry's sources, except in its context's flush cycle
       * assertions ``a_readers_under`` and ``a_readers_over`` in rename
   * - R24
     - One flush epoch per context could not keep committed writes and drop squashed ones once mappings commit early. A committed ALU result's last groups were dropped after a younger gather trapped.
     - high
     - Writes keep the flush epoch (specification, Departures). A precise trap is taken only when every older instruction has completed with its last write, and a bus error discards every uncommitted instruction whether its mapping is committed or not, so every write in flight at a flush is numbered at or after the flush's number and the epoch drops exactly those.
     - * ``r24_trap_after_committed_alu``, a gather trapping behind ALU and ``QK`` work still in flight
       * ``streams_flush_qk`` and the register-file unit test keep covering the epoch rule
   * - R25
     - With commit at slot entry, the idle test saw no uncommitted work while committed work was still in a slot, so a Q-channel request was accepted under it and lane enables could not fall within 16 cycles of the last commit.
     - high
     - Only the mapping commits early, on its own ``map`` port to rename. The commit event stays at completion, and the reorder-buffer entry of work whose mapping is committed stays busy until then, so the counters, ``CTX_STATUS``, ``rob_empty`` in the idle and Q-channel tests and the lane-clock rule see it as uncommitted work.
     - * ``r25_qchannel_committed_work``, a request while a kernel's last ALU chain and ``QK`` run after their load returned
       * ``qchannel`` and the lane-clock bound monitor of every top-level test
       * commit unit test: mappings committed ahead of completion, with every commit after its map commit
   * - R26
     - A reservation for a multi-register allocation ignored the caps. A context at its cap, trapped, or stopped by a bus error held every freed register and stopped the other contexts for good.
     - high
     - Contexts waiting for registers queue in a line, and only the head holds a claim on freed registers. A context leaves the line when it is flushed, loses room in another pool or its cap no longer has room, and the claim passes on in the same cycle. Caps are at least 4. The specification gives the bound on a waiting allocation (Register room).
     - * ``room_bound``, a four-register gather waiting while two contexts issue one-register ALU results
       * ``room_at_cap`` and ``room_bus_error``, the waiting context at its cap and stopped by a bus error
       * ``room_blocked_class`` (small build), the oldest gather waiting on a blocked class
       * rename unit test, claim given, lapsed and passed on
   * - R27
     - If only the release moved early and the committed map did not, an imprecise bus error followed by restart would reload a map naming a register already given to another context.
     - medium
     - The map commit moves the committed map and releases the replaced registers together. After an imprecise bus error the registers named by instructions at or after the record's number are undefined (specification, Traps and restart). Rename sets the written bits of the discarded results whose mapping was committed, so that no reader waits on them after the restart.
     - * ``r27_bus_error_restart``, a late read error behind committed ALU results, then restart, with ``rand_release``
       * rename unit test, ``early_test``: a flush keeps the committed mappings and sets the written bits of their discarded results
       * register-file unit test: written bits set without a write, then read back
       * ``traps`` (imprecise bus error and restart) and ``regmon``
   * - R28
     - A flushed ``QSCATTER`` left half an output group in the packer. Context 0's ``QSCATTER`` had converted source group 0 and waited for group 1 when an older gather of context 0 faulted. The flush freed its store-data entry, context 1's ``QSCATTER`` took it, and context 1's group 0 was packed with context 0's half, so bytes of one context went to the other's ring. With no group to follow, the packer hung.
     - high
     - Every group in the converter and the packer carries its store record and its context's flush epoch. A flush clears the packer of its context and kills that context's groups in the converter, and the store-data write drops a group whose record is no longer live.
     - ``qscatter_flush``, context 0's load stepped one cycle a round across a late faulting walk while context 1's ``QSCATTER`` waits to take the freed entries, with ``rand_release``; the scatter store's assertion ``QuantGroupLive`` fails any group the entry write would drop
   * - R29
     - FP8 pages are read without a scale, so a ``QSCATTER`` to FP8 with the inverse page scale as its multiplier wrote values some 64 times too large, and attention over them was wrong by that factor. A check against the model alone passed it.
     - high
     - The specification states that FP8 is read unscaled and that the FP8 multiplier is a plain pre-scale, normally 1.0. It gives a bound on attention over quantized tokens against float64 of the unquantized ones.
     - ``qscatter_fp8`` and ``qscatter_int8``, a decode loop bit-exact against the model, with every step's worst head held to the bound by ``py-qattn``
   * - R30
     - The special cases had more than one reading. NumPy's cast truncates 2.75 to 2 where rounding gives 3, a negative NaN could keep its sign, a subnormal input could be a value or zero, and a product rounded to BF16 first has ties that the exact product does not.
     - medium
     - Subnormal inputs are zero, every NaN product writes 0x7F in E4M3 and 0 in INT8, and the exact product is rounded once. The specification gives the NumPy recipe and a table of edge values.
     - ``py-quant``, the model's conversion on 20,000 random pairs and a table of special cases (dv/tests/cases/quant_special.txt) against float64 and ml-dtypes
   * - R31
     - The saturation counter had no exact rule and counted elements of squashed work.
     - low
     - An element counts when its product is NaN or infinite or its value rounded with unbounded range exceeds 127 or 448 in magnitude. The count travels with the store and is added at commit.
     - ``qscatter_sat``, elements that round to exactly 127 and 448, 464, ties that saturate, NaN and infinity, elements past ``vl``, and ``QSCATTER`` squashed behind a faulting walk and sent again, with ``CNT_QSAT`` read after each
   * - R32
     - Roots of token trees of different depths reached the one K-scale stage and score write in the same cycle. Context 0 (BF16, four groups in the large build) had its last group picked two cycles before context 1's (INT8, two groups), so the BF16 root left level 1 in the cycle the INT8 root left level 0. One of the two was lost, and context 0's ``QK`` never completed (a hang) or context 1 got a wrong score. The small build meets the same case with 16 and 8 groups.
     - high
     - Every root leaves at one fixed stage of the build. A token of a shallower tree (INT8 and FP8) passes the levels it does not use through their adders' two registers as a known value, so two roots never leave in the same cycle, and the step's sideband (context, flush epoch, score buffer, token, last flag, K scale) runs beside the root.
     - * MAC unit test, two contexts in different formats (three as well in the large build) whose last groups are read 0 to 8 cycles apart in either order, one tree level apart among them, and a flush while the flushed and the surviving context each have a half-summed tree
       * ``mixed_formats``, attention on every context in different formats with R held and then released for all contexts together, so that the last groups of deep and shallow tokens are picked a tree level apart, in both builds
       * ``rand_release``, a BF16 context beside an INT8 or FP8 one in every run, in both builds
   * - R33
     - Two rings of one context over the same bytes. A store through ring 1 opened a line of an address for which ring 2 still had an open line. The new line waited for the older one's B response, but the older line stayed open, so a younger store through ring 2 merged into it. That line was written first, and the intermediate store's line then overwrote the younger bytes.
     - high
     - A line that is taken closes every open line of its address, in any ring or context, so only the youngest line of an address takes bytes. The assertion ``NoBytesBehindYounger`` checks it.
     - * ``two_ring_order``, the case above and random overlapping rings of one and several contexts, with every write checked against the store history
       * scatter unit test, two rings over one line address, also through a ring wrap and with the last store a ``QSCATTER``
   * - R34
     - ``QLOAD`` of part of the query under a format of another element size. The lanes placed each slice in the layout of the format current at its load, and the two layouts bring different dimensions to a lane, so slices loaded under the earlier format were read as the wrong dimensions, and the scores were wrong for every head.
     - high
     - Each lane keeps the query in both layouts, and every ``QLOAD`` writes both, each query group taken once in each layout. ``QK`` reads the image of its own format.
     - * ``qload_formats``, slices reloaded under every change of element size, and random slice loads under random formats on every context, bit-exact against the model
       * MAC unit test, query formats phase
   * - R35
     - ``qacceptn_o`` and ``qdeny_o`` were decoded from a two-bit state. A request that found reads outstanding went from ``RUN`` (00) to ``DENIED`` (11), and flops that switch apart pass through ``STOPPED`` (10), a false accept that the SoC power controller samples on its own clock.
     - high
     - Each output comes from a flop of its own, loaded from the next state, so no cycle is added.
     - ``make elab``, a structural check that each of the two ports is driven by a register; ``qchannel`` and the power unit test for the answers and their timing
   * - R36
     - A flush withdrew the scatter store's register-file read while it waited for its bank, and ``VrfReadHs`` failed. The register file keeps nothing of a refused read, so the assertion was wrong. Commit's word from rename, issue's dispatch from commit and the ALU's register-file write had the same fault, or an exemption wider than the withdrawal.
     - low
     - A handshake assertion (``ELK_ASSERT_HS_DROP``) that lets the valid fall only on a flush of the held request's context, where the receiver keeps no state.
     - * ``flush_store_read``, rounds of work, a bounds trap and stores of written registers, and an imprecise read error meeting the stores
       * scatter unit test, a flushed store's read held without ready
   * - R37
     - A ``CLAIM`` followed by a ``PV`` in its context, with the free ring empty. The reorder buffer marked only decode traps and load-queue instructions as able to trap after dispatch, so the ``PV`` started and added into the accumulators before the ``CLAIM`` trapped precisely. The restart added its tokens twice.
     - high
     - A ``CLAIM`` is marked at allocation as an instruction that can still trap, like a gather, so younger lane-state instructions wait for it.
     - ``claim_traps``, every trap cause of a ``CLAIM`` followed by a ``PV`` whose accumulators are checked
   * - R38
     - An error response on the last update write (the count of the old frame) left the new frame mapped while ``FREE_HEAD`` still named it. Another context's waiting ``CLAIM`` took the same frame and copied its own block over it, so two sequences mapped it, each with count 1. No translation was removed either.
     - high
     - ``FREE_HEAD`` advances when the B response of the first update write arrives, whatever the response, and the translations of the sequence are removed once any update write was issued. The worst outcome is a leaked frame or a count one too high.
     - * ``claim_errors``, an error on each update write, then repair, resume and a check that no frame is mapped twice with count 1
       * scatter unit test, write error on the entry write
       * claim model, ``FIX_HEAD_AT_FIRST_UPDATE``
   * - R39
     - Software forked a sequence (raised a count) while a ``CLAIM`` of another context had read the same count and was copying. The engine then wrote the old count less one and lost the fork's reference. Software that took a frame from the free ring for a new block raced the engine for ``FREE_HEAD`` in the same way.
     - high
     - ``CLAIM_CTRL`` has a hold bit that keeps every ``CLAIM`` from starting and a busy bit. Software edits counts, tables and the ring head only with hold set and busy clear.
     - * ``claim_fork``, every fork and free under hold
       * ``claim_regs``, a ``CLAIM`` sent under hold puts nothing on AXI until hold clears
   * - R40
     - Software polled ``CTX_STATUS`` after a ``CLAIM`` that trapped, read the unchanged entry, and pointed a ring at the shared frame. After the restart the ``CLAIM`` moved the block to a new frame and the ``SCATTER`` wrote the token into the frame of another beam.
     - high
     - ``CLAIM_RESULT[c]`` gives the frame mapped after the last committed ``CLAIM`` of the context with its instruction number, which software compares with its own.
     - ``claim_fork``, every append pointed at the frame read from ``CLAIM_RESULT``; ``claim_traps``, the result not written by a trapping ``CLAIM``
   * - R41
     - Software freed a frame while a store line of another context into it was still open. A ``CLAIM`` took the frame and wrote a copy line of that address while the store's write was outstanding, and the store landed last. A gather of a sibling sequence held in a blocked class read a frame that had since been freed and reused.
     - high
     - A frame is forked or freed only after every context that wrote it or gathered from it has completed a ``FENCE`` and shows no uncommitted instruction (the specification, Shared pages, Rules for software).
     - ``claim_fork``, the software flow of the specification in every round
   * - R42
     - ``page_shift`` of 12 with ``v_off`` of 64: the V half of a block lay outside the frame, so the copy left V shared and the beam's V stores wrote another beam's V.
     - medium
     - The specification requires every byte a sequence addresses through a frame to lie inside it, and one ``page_shift`` for every frame of the count table. The block does not check it.
     - none beyond the rule, which the tests keep
   * - R43
     - A bus error of an older store's B response arrived two cycles after the ``CLAIM`` had started, because the store's line had already left the busy set. The engine, built to run until its own end, completed the discarded reorder-buffer entry.
     - medium
     - The engine stops at any step on a flush of its context, waits for its responses without reporting their errors, and never completes after a flush.
     - * scatter unit test, flush during the copy and right after the first update write
       * claim model, ``FIX_FENCE_BEFORE_CLAIM``
       * ``claim_flush_older`` tries the case at the top level and does not reach it (known issues)
   * - R44
     - A quiescence request while the engine still waited for the responses of a flushed ``CLAIM`` saw no uncommitted work and no gather read, started to quiesce and accepted with claim reads outstanding.
     - medium
     - A busy engine counts as a read outstanding, so the request is denied at once, and the accept also waits for claim writes.
     - ``claim_qchannel``
   * - R45
     - Four copy slots on the walk port, with memory answering in eight cycles, offered a read about every two cycles, and every walk offered in a grant cycle cancelled the scheduler's pick, so data bursts were hardly granted during a 16 MiB copy.
     - medium
     - The engine offers at most one read every 16 cycles, after the translator's walks.
     - * the AXI slave of every claim test, which fails any five claim reads within 32 cycles
       * the engine's assertion ``ReadGap``
   * - R46
     - A second ``FENCE`` or ``CLAIM`` of a context whose ``CLAIM`` waited for the engine took the store port's output register and held the ``SCATTER`` of every other context for the length of a copy.
     - medium
     - Issue does not send a ``FENCE`` or ``CLAIM`` of a context that already holds one in the scatter unit.
     - * issue unit test, whose model holds a ``FENCE`` back while the store port register holds one of its context
       * issue assertion ``a_one_fence_held`` in every test
   * - R47
     - Several points were undefined for a verifier: the order in which waiting contexts get the engine, a ``FREE_TAIL`` write in the cycle of the empty check, counts of 0 and above 65535, the ring's capacity and out-of-range head and tail writes, the address and event of ``CNT_COPIES``, the QOS and cache fields of claim transfers, and the store-queue entry, which lacked the ``CLAIM``'s fields.
     - medium
     - Each is stated in the specification (Shared pages, Registers, Memory interface). The ``CLAIM``'s sequence fields share the store-queue entry's ring field, which a ``CLAIM`` does not use.
     - ``claim_race``, ``claim_traps``, ``claim_fork`` and the register checks of ``claim_reset``
   * - R48
     - A tree that does not start on a K-group boundary (a prefix of 37 tokens) put node 1's mask on prefix token 33 when mask byte ``t`` stood for node ``t``, and the zero tokens of a short ``GATHER`` scored 0 rather than negative infinity.
     - medium
     - Mask bytes are positional: byte ``mo + j`` belongs to token ``j`` of the K group. Software writes 0xFF for prefix tokens and 0x00 past the tree (specification, Attention kernel, Tree masks).
     - ``tree_attn``, prefixes of 17 to 96 tokens, one per round ending on a block boundary
   * - R49
     - The kernel's register map has no free register, so a mask built once per tree pass had nowhere to live.
     - medium
     - The mask is loaded into the temporary ``v26`` before the scores of each masked block.
     - ``tree_attn``
   * - R50
     - A masked token's probability is +0, but +0 times an infinite or NaN V element is NaN, so one bad draft branch made every row NaN where the plan said a masked token adds nothing.
     - low
     - The specification states that V of a masked block must be finite. The model does not skip masked tokens in ``PV``.
     - ``tree_mask``, cover point ``masked_v_nan``
   * - R51
     - An unmasked ``QK`` in a slot entry that an earlier ``PV`` had used would read stale probability bits as its mask.
     - medium
     - The pick forces all mask bits set unless the entry is a ``QK`` with ``mk = 1``.
     - * MAC unit test, ``PV`` then unmasked and masked ``QK`` through every entry
       * ``tree_mask``, cover points ``unmasked_after_pv`` and ``masked_after_pv``
   * - R52
     - The plan counted ``QK`` as a reader of its mask only until the mask bytes were read, where registers are released when the reader completes.
     - low
     - The mask register is released like every source, when the ``QK`` completes or is discarded.
     - ``tree_mask``, cover point ``mask_read_after_overwrite``
   * - R53
     - Bits 16, 15:8 and ``vs2`` of ``QK`` were ignored, so an older program with bit 16 set changes meaning, and an ``mo`` that was harmless becomes illegal.
     - low
     - Stated among the departures. With ``mk = 0`` the fields stay ignored and ``vs2`` is no source.
     - ``tree_mask``, cover points ``unmasked_garbage`` and ``unmasked_not_delayed``
   * - R54
     - The plan costed the masks at 8 flops, but the mask rides the slot pipeline to the token's root (128 flops large, 160 small), and the latch fill needs a byte select per token. Several points were undefined for a verifier: when a masked ``QK`` may start, its counters, and a register named as mask and K.
     - low
     - The microarchitecture gives the cost (MAC array, Score masks). A masked ``QK`` starts only when its mask is in, mask reads count in ``CNT_VRF_RD``, and a register may be both mask and K or scale.
     - ``tree_mask``, cover points ``mask_waits_on_producer``, ``mask_in_k_group`` and ``mask_is_scale_register``
