Protocol models
===============

The read-tag, discard and store-ordering rules are the memory protocol of this block, so we check them in two Murphi models before the gather and scatter RTL is final. A third model checks ``CLAIM``, the copy-on-write of shared frames, before its engine is written. ``make model`` generates each verifier with Rumur, compiles it with ``-O2 -mcx16`` and runs it, first with every rule in place and then once with each rule removed. The first run must find no error and every other run must find a counterexample. Fields that no longer hold a value are undefined in every model, which keeps the state count small.

Message model
-------------

``elk_msg`` follows every message between the units and the AXI port at the smallest size at which requests collide. A message that arrives in a state that does not expect it is an error.

.. list-table::
   :header-rows: 1

   * - Resource
     - Size
   * - Contexts, architectural registers per context
     - 2, 1
   * - Read tags, combining lines
     - 2, 2
   * - Reorder-buffer entries, physical registers
     - 3, 4
   * - Scheduler queue, classes
     - 3 bursts, 1 class, blocked at reset until its credits return once
   * - Memory
     - one 64-byte line of two element groups, which every gather and store touches

Each run executes one of four programs, chosen at reset:

.. list-table::
   :header-rows: 1

   * - Program
     - Context 0
     - Context 1
   * - 1
     - store to group 0, gather of the line, store to group 1
     - gather, trap
   * - 2
     - gather, store to group 0, fence, store to group 0, split gather (two bursts of one beat)
     - split gather
   * - 3
     - gather, trap, gather
     - gather
   * - 4
     - gather, ALU write of the same register
     - two ALU writes

The messages are dispatch, gather issue with the store-line probe, burst queueing, grant and AR, R beats (in order within a burst and in any order across tags), store issue, commit, store commit into a combining line, the line idle timeout, fence, AW with W, the memory's write, B, and the flush of a trap. The memory reads a beat when it sends it, and because the R timing is free this covers early and late reads alike. Every pool hands out its lowest free entry.

The checks are:

- ownership: a tag and a register have one owner, and no AR reuses an ID with beats outstanding,
- data: every beat reaches its own register group exactly once, or is dropped for a squashed gather, and every committed gather has all its data at the end,
- order: a gather of context 0 returns its youngest older store of each group and never a younger one, and memory ends with the youngest store,
- progress: from every state a state with all work done can be reached (a liveness property, which also rules out deadlock).

Tag pipeline model
------------------

``elk_tagpipe`` steps the gather tag path one clock cycle per rule, with the tables the RTL keeps: the tag table (owner, committed and discard bits, register, beats arrived and read out), the scheduler queue, the per-register queued and in-flight counts, the beats still owed per outstanding ARID, and the two-stage drain (slot read, then register-file write). In every cycle the environment chooses any combination of a dispatch, a commit and a flush (each of one context), a grant and one R beat. A run dispatches three gathers of one two-beat burst each, over two contexts, two tags, three reorder-buffer entries and five registers.

Only the stalls and bypasses of the architecture are modeled. A grant needs a tag free at the start of the cycle. ``RREADY`` is always high. The drain reads one beat a cycle and writes it in the next, never stalled. Registers, tags and reorder-buffer entries freed in a cycle can be taken from the next. A burst granted in its gather's commit cycle takes the committed bit, a commit and a flush of one context in the same cycle take effect commit first, and a burst removed by a flush is not granted in the flush cycle.

The checks are those of the message model, and also that the pending bit of a register covers every beat still to be written, and that the scoreboard pulse for a register comes only when every beat of it is in its slot.

Results
-------

Both models pass with every rule in place: the message model in 303,519 states (244,629 with ``WAIT_BEFORE_QUEUE``) and the tag pipeline model in 361,207 states, each in under two minutes on two threads. The last run of ``make model`` was on the present read path, with the same state counts, and every rule removed gave the counterexample below.

.. list-table::
   :header-rows: 1
   :widths: 12 26 32 30

   * - Model
     - Switch
     - Rule removed
     - Counterexample
   * - message
     - ``FIX_COMMITTED_COMBINE``
     - only committed bytes are combined
     - deadlock: a younger store combined before an older gather probed the line, so the line waits for the gather and the gather for the line
   * - message
     - ``FIX_FLUSH_SQUASHED_ONLY``
     - a flush leaves committed gathers alone
     - a committed gather loses its data
   * - message
     - ``FIX_PENDING_COUNT``
     - registers wait for their bursts before release
     - a register is freed with a burst queued for it
   * - message
     - ``FIX_GATHER_BEFORE_STORE``
     - a line waits for older overlapping reads
     - a gather returns a younger store
   * - message
     - ``FIX_COMMITTED_BIT``
     - a flush selects by committed bit
     - a flush selecting by reorder-buffer entry discards a committed gather's tag after the entry was reused
   * - message
     - ``FIX_CLOSE_ON_WAIT``
     - a waiting burst closes the line
     - deadlock: a younger store combines into the line the gather waits for
   * - message
     - ``FIX_WAIT_CLEAR_ON_ACK``
     - a wait ends with the line's B
     - deadlock: the line entry is reused by a younger store and the burst waits for it
   * - message
     - ``FIX_OLDER_ONLY``
     - a line waits only for older bursts
     - deadlock: with one busy level per context, the waiting burst keeps the line from being written
   * - message
     - ``FIX_TAG_AFTER_BEATS``
     - a discarded tag waits for its beats
     - an ARID is reused while beats of the squashed burst are outstanding
   * - tag pipeline
     - ``FIX_GRANT_CMT_BYPASS``
     - the grant takes the commit of the same cycle
     - the tag of a committed gather has its committed bit clear, so a later flush discards it
   * - tag pipeline
     - ``FIX_FLUSH_SEES_CMT``
     - commit before flush in one cycle
     - beats of the gather committing in the flush cycle are dropped
   * - tag pipeline
     - ``FIX_QUEUED_ZERO``
     - a flush zeroes the queued counts
     - registers of squashed gathers are never freed (the liveness property fails)

The message model also has ``WAIT_BEFORE_QUEUE``. With it set, a burst waits for its lines in the gather unit before it is queued, so its gather completes only after those lines are written, which is the placement the RTL uses. The model passes in this placement too, and still passes with ``FIX_CLOSE_ON_WAIT``, ``FIX_OLDER_ONLY`` or ``FIX_WAIT_CLEAR_ON_ACK`` cleared, because no younger store can commit while the gather waits. Those three rules are needed only where a burst waits after it is queued. ``FIX_COMMITTED_COMBINE`` still gives a deadlock here. For the same reason the RTL's per-context generation check, which in one corner case lets a line wait for younger reads that are already queued, is safe.

What the read-path models leave out
-----------------------------------

- Translation, walks and block-table faults. Gathers in these two models always translate.
- Bus errors. The tag pipeline model flushes in any cycle, which covers the flush that an error response causes, but neither of these models returns an error.
- Arbitration between classes. One class and one queue order stand for the scheduler.
- More than one line address, and lines of two contexts at one address. Order across contexts is free, so only context 0 stores.
- Store-data entries, the register reads of the scatter unit, and the delay between a store's commit and its bytes reaching a line. In the RTL a probe is held until the committed stores of its context have reached the lines.
- Consumers of gathered registers. The models check the register writes and the scoreboard pulse, and the register file's written bits are left to simulation.
- Longer runs in the tag pipeline model, which stops at three gathers to stay under two minutes.
- The R beat register of the read-tag unit. The tag pipeline model marks a beat in the tag table in the cycle it arrives, where the RTL holds it one cycle in a register first and looks its tag up in the next. The discard mark is still read when the drain reads the beat, so the extra cycle only moves the arrival later.

Claim model
-----------

``elk_claim`` follows the messages of ``CLAIM`` at the smallest size at which two claims collide. Two sequences map block ``b`` to one frame ``f`` with count 2, and the free ring holds one frame ``g``, so the claim that runs second finds either count 1 or an empty ring. The messages are the engine's entry, count, ring and copy reads with their R, the copy and update writes with their B, the engine's invalidate, the translator's lookups, walks (R, then install and done) and ``XLATE_INV`` from software at any time, gathers with their R, software's read-back of the entry, the store into the frame it names, commit, and the flush of a precise trap or an imprecise bus error. A message that arrives in a state that does not expect it is an error.

.. list-table::
   :header-rows: 1

   * - Resource
     - Size
   * - Contexts, sequences
     - 2, 2, each sequence with one block mapped to ``f``
   * - Frames
     - ``f`` and ``g``, two lines each, so two copy reads can be in flight
   * - Free ring
     - ``FREE_SIZE`` 2, one word filled (``g``), ``FREE_HEAD`` 0, ``FREE_TAIL`` 1
   * - Claim engine
     - one, serving both contexts
   * - Translator
     - one entry and one walk per sequence
   * - AXI error responses
     - at most one per run, on any read or write of a claim or on a gather's R

Each run executes one of two scenarios, chosen at reset:

.. list-table::
   :header-rows: 1

   * - Scenario
     - Context 0
     - Context 1
   * - 1
     - sequence 0: gather, ``CLAIM``, gather, store, gather
     - sequence 1: the same program
   * - 2
     - sequence 0: the same program
     - sequence 0: three gathers

We made these choices in the model:

- Software's read-back of the entry is folded into the store. The store takes its frame from the entry in memory when it issues, under the issue rule of loads, and writes line 0 of that frame after it commits.
- A gather reads its frame from memory when its R arrives. It waits for the B of an older store of its context, which stands for the store ordering of the scatter unit that the message model checks.
- The memory applies a write when it returns the B. After an error response an update write may or may not have been written, and a copied line is undefined.
- The engine samples ``FREE_HEAD`` when it issues the ring read and checks for an empty ring when the count arrives.
- ``FREE_HEAD`` advances in the step in which the B of the count write of ``g`` arrives. This holds for an error response too, and for a claim that was discarded while that write was outstanding, because the engine drains and still takes the B.
- A discarded claim that issued an update write requests the invalidate of its sequence once its last response is in. The engine stays busy until the translator takes the request and then goes idle without a completion.

Checks
~~~~~~

- Data: in every state, the block of each sequence, read through its entry in memory, holds the prefix until the sequence's own store is written and that store afterwards. A gather of the claiming context returns its own store where the store is older and the prefix otherwise, and a gather of the other context in scenario 2 that looks up after the store was written returns the store.
- Counts: no frame ever has more mappings than its count. The two are equal whenever no claim is between its update writes, unless an update write got an error response.
- Free frames: a frame between ``FREE_HEAD`` and ``FREE_TAIL`` that the engine does not hold has count 0 and no mapping, and no gather or store touches it. No store writes a frame whose count is above one.
- Engine: a busy engine serves one running claim, every started claim completes once or is discarded, and every run can finish (a liveness property). Deadlock detection is on.
- Cover points: the second claim finds count 1, a claim traps for want of a free frame, the engine drains after a discard, a discarded claim invalidates its sequence, a discarded claim keeps ``g`` out of the ring, the second context stores into ``f``, a walk of ``f`` is cancelled, and in scenario 2 a gather of context 1 runs after the store. A cover point that is never reached fails the run.

Results
~~~~~~~

The model passes with every rule in place in 35,871 states and 2 s of search on two threads, about 7 s with generation and compilation. Every rule removed gave the counterexample below. The third column gives the run with ``AXI_ERRORS`` cleared, which has no error responses.

.. list-table::
   :header-rows: 1
   :widths: 22 22 30 26

   * - Switch
     - Rule removed
     - Counterexample
     - Without error responses
   * - ``FIX_FENCE_BEFORE_CLAIM``
     - a claim starts after every older access of its context
     - the claim starts while its older gather is on a tag, and the gather's error response flushes the context during the count write of ``g``, so ``g`` keeps count 1 with no mapping
     - context 1's older gather, translated to ``f``, reads ``f`` after context 1's claim moved sequence 1 to ``g`` and context 0, then sole owner of ``f``, stored into it
   * - ``FIX_ONE_ENGINE``
     - one claim at a time in the block
     - both claims read count 2 and ring word 0 and copy into ``g``, the second claim's copy write gets an error response, and the first claim then maps sequence 0 to the undefined ``g``
     - both sequences map ``g``, whose count is 1
   * - ``FIX_COPY_BEFORE_ENTRY``
     - updates start after every copy write's B
     - a copy write gets an error response after the count of ``g`` was written, and the discarded claim leaves ``g`` with count 1 and no mapping
     - the entry write lands before the copy writes, so sequence 0 maps ``g`` while ``g`` holds undefined bytes
   * - ``FIX_UPDATE_ORDER``
     - count of ``g``, entry, count of ``f``, each after the last B
     - the entry write lands first, so ``g`` is mapped with count 0
     - the same
   * - ``FIX_INVALIDATE_BEFORE_DONE``
     - the sequence is invalidated before completion
     - the gather after the store hits the old translation to ``f`` and misses its own store
     - the same
   * - ``FIX_INVALIDATE_CANCELS_WALK``
     - a walk in flight installs nothing after an invalidate
     - scenario 2: a walk of context 1 reads ``f`` before the entry write and installs it after the claim's invalidate, so context 0's gather after its store reads ``f``
     - the same
   * - ``FIX_GATHER_AFTER_CLAIM``
     - younger gathers and loads issue after the claim commits
     - a younger gather's error response flushes the context during the count write of ``g``, so ``g`` keeps count 1 with no mapping
     - the read-back of the entry returns ``f`` before the entry write, so the store goes into ``f``, which sequence 1 still maps
   * - ``FIX_HEAD_AT_FIRST_UPDATE``
     - ``FREE_HEAD`` advances with the B of the count write of ``g``, not at the end of the claim
     - the count write of ``g`` gets an error response, ``FREE_HEAD`` stays, and ``g`` is back in the ring with count 1
     - none, because only an error response discards a claim during its updates

With ``FIX_HEAD_AT_FIRST_UPDATE`` cleared, ``FREE_HEAD`` advances only at the end of a claim that was not discarded. An error response on the entry write then leaves ``g`` mapped by sequence 0 and still at ``FREE_HEAD``. The other context's claim, which software cannot hold back, takes ``g`` a second time. Both sequences map ``g`` with count 1, and the other context's store changes the block of sequence 0. With the rule, that claim traps for want of a free frame or finds count 1. A frame whose count write went through but whose entry write did not is then lost to the ring until software recounts.

Two rules protect more than the error path. Without the fence, an older gather can still be reading ``f`` when another context becomes its only owner and writes it. Without the load rule, the read-back of the entry can return the old frame.

What the claim model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Reset. The check that no count falls below its mappings stands for a reset between update writes.
- The bounds trap and invalid entries. An error response on the entry read takes the block-table fault path.
- Forks, frees and ring appends by software, and APB writes of the ring registers. ``FREE_TAIL`` stays at 1.
- Copies of more than two lines, so never four copy reads in flight.
- Walk errors, the next-line fetch, pins and replacement.
- Errors on store writes, the combining lines and the arbitration of engine writes with them at AW. A store is one line write.
- More than one error response in a run, and claims of both contexts in scenario 2.
- Re-running a ``CLAIM`` after its trap. For this reason the invalidate that a discarded claim sends is not shown necessary here, and the model also passes without it. The re-run needs it, because it finds ``g`` with count 1 and ends without an invalidate, so a translation to ``f`` cached before the entry write would otherwise stay in the translator.
- A read that meets a write between the memory update and its B.
