Protocol models
===============

The read-tag, discard and store-ordering rules are the memory protocol of this block, so we check them in two Murphi models before the gather and scatter RTL is final. ``make model`` generates each verifier with Rumur, compiles it with ``-O2 -mcx16`` and runs it, first with every rule in place and then once with each rule removed. The first run must find no error and every other run must find a counterexample. Fields that no longer hold a value are undefined in both models, which keeps the state count small.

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

What the models leave out
-------------------------

- Translation, walks and block-table faults. Gathers in the models always translate.
- Bus errors. The tag pipeline model flushes in any cycle, which covers the flush that an error response causes, but neither model returns an error.
- Arbitration between classes. One class and one queue order stand for the scheduler.
- More than one line address, and lines of two contexts at one address. Order across contexts is free, so only context 0 stores.
- Store-data entries, the register reads of the scatter unit, and the delay between a store's commit and its bytes reaching a line. In the RTL a probe is held until the committed stores of its context have reached the lines.
- Consumers of gathered registers. The models check the register writes and the scoreboard pulse, and the register file's written bits are left to simulation.
- Longer runs in the tag pipeline model, which stops at three gathers to stay under two minutes.
- The R beat register of the read-tag unit. The tag pipeline model marks a beat in the tag table in the cycle it arrives, where the RTL holds it one cycle in a register first and looks its tag up in the next. The discard mark is still read when the drain reads the beat, so the extra cycle only moves the arrival later.
