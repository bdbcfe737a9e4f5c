Test plan
=========

The top-level testbench runs programs through the command port against the transaction-level reference model, with an AXI4 memory model of random latency and backpressure. Every test below is self-checking, runs on fixed seeds and has a cycle watchdog, so a hang fails the test. A class is blocked in a test by writing its ``QOS_QUOTA`` to 0 and restored by writing the old value back, which gives a class whose credits return after a chosen time.

Invariants
----------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Invariant
     - How it is checked
   * - Every read tag delivers its data exactly once, to the right register and element group.
     - The scoreboard matches every R beat to its AR by ID and every register-file write of the drain to an expected beat. Assertions in the gather unit check that a tag is allocated only when free and that a slot is written once per allocation. The message and tag pipeline models prove it at their sizes.
   * - Nothing younger than a trapping instruction changes architectural state.
     - The reference model stops the context at the trap. The testbench compares every committed register value, every AW line and strobe, and the trap record, and flags any write carrying bytes of a younger store.
   * - A blocked class accrues no service.
     - The scheduler testbench blocks a class for thousands of cycles and checks that its first grant after the block is ordered from the virtual time at its return. A formal property proves the scheduler's memorylessness at small sizes.

Tests from model counterexamples
--------------------------------

Each counterexample of the protocol models is a directed top-level test. A ring is placed over a KV page, so that a scatter writes the token slot that a later gather reads, and every scatter below writes 32 bytes (``es = 0``, ``vl = 32``) so that it leaves a partial line.

.. list-table::
   :header-rows: 1
   :widths: 18 38 28 16

   * - Test
     - Program
     - What must happen
     - Model case
   * - ``combine_gather_combine``
     - Block the class. ``SCATTER`` S1 to the start of a slot's line, ``GATHER`` of that slot, ``SCATTER`` S2 to the next 32 bytes. Restore the class after 2,000 cycles.
     - The line with S1 is written with 32 strobes before the gather's AR. The gather returns S1's bytes and the old bytes after them. S2 is written in a second write of the same line after the gather's last R beat. No hang.
     - ``FIX_CLOSE_ON_WAIT``, ``FIX_OLDER_ONLY``
   * - ``line_reuse_wait``
     - As ``combine_gather_combine``, with write latency 20 cycles and read latency 250, so that S1's line is acknowledged and its combining line taken by S2 while the gather's burst still waits in the blocked class.
     - The gather's burst goes as soon as the class returns. No hang, same data as above.
     - ``FIX_WAIT_CLEAR_ON_ACK``
   * - ``gather_then_scatter``
     - Block the class. ``GATHER`` of a slot, then ``SCATTER`` to the same bytes. Restore the class after 2,000 cycles.
     - The gather returns the old bytes. The AW of the scatter's line comes after the gather's last R beat.
     - ``FIX_GATHER_BEFORE_STORE``
   * - ``scatter_during_walk``
     - Invalidate the sequence so the gather misses. ``GATHER`` of a slot, then ``SCATTER`` to the same bytes, issued while the walk is in flight.
     - The gather returns the old bytes and the program ends without a hang.
     - ``FIX_COMMITTED_COMBINE``
   * - ``flush_committed_queued``
     - Block the class. ``GATHER`` into v0, an illegal word. After the trap, ``RESUME``, restore the class, then ``VMOV`` v1 from v0 and ``SCATTER`` v1.
     - The trap record holds the illegal word's number. The scatter writes the gathered data.
     - ``FIX_FLUSH_SQUASHED_ONLY``
   * - ``flush_rob_reuse``
     - Block the class. Enough gathers and ALU instructions to cycle every reorder-buffer entry while the first gathers' bursts are still queued, then an illegal word. Restore the class.
     - Every gather that committed before the trap has its data written. None of the squashed gathers' data reaches a register.
     - ``FIX_COMMITTED_BIT``
   * - ``register_reuse_blocked_class``
     - Block context 0's class. Context 0 runs ``GATHER`` into v0 and then ``VMOV`` into v0. Context 1 runs a stream of ALU instructions that allocate every free register. Restore the class.
     - Context 1's results match the model. Context 0's v0 holds the ``VMOV`` result.
     - ``FIX_PENDING_COUNT``
   * - ``flush_all_tags``
     - Fill every read tag with gathers of one context under 250-cycle latency, some committed and some behind an illegal word, and keep one committed gather queued in a blocked class.
     - Beats of squashed gathers are dropped, every committed gather is written, no ``ARID`` is reused before its last beat, and the context runs a new program after ``RESUME``.
     - ``FIX_TAG_AFTER_BEATS``
   * - ``commit_and_flush_same_cycle``
     - An error response on a committed gather's burst, timed so that the flush falls in the cycle another gather of the same context commits.
     - The committing gather's data is written. The trap record is the imprecise bus error.
     - ``FIX_FLUSH_SEES_CMT``
   * - ``flush_frees_registers``
     - Context 0 traps with gathers still queued, resumes and runs a program that needs its whole register cap, twice.
     - Both runs end, because every register of the squashed gathers returned to the free list.
     - ``FIX_QUEUED_ZERO``

The tag pipeline's commit-and-grant case is hard to time from the top level, so it is a directed case of the gather unit testbench (``cmt_grant_same_cycle``): a burst is granted in the cycle its gather commits, the context is flushed in the next cycle, and the burst's beats must still be written.

Tests from the design review
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Program and check
   * - ``mac_program_order``
     - Random attention programs with the V data of one context returned in reverse order. Accumulators and query latches match the model.
   * - ``read_busy``
     - The target run of the Counters and targets section, at latency 100 to 250 and at 250, reporting read busy, MAC busy and stall counts, walks and translator stalls.
   * - ``query_slices``
     - Every query slice loaded and every accumulator slice read, in each KV format.
   * - ``store_buffer_order``
     - Two contexts, the oldest scatter's source behind a blocked gather and four ready scatters behind it. Both contexts finish.
   * - ``small_formats``
     - Attention in every KV format on the small build, against the model and against float64 within the requirements' bound for BF16.
   * - ``bus_error_late``
     - An error response on the last write of a program and on a read of a committed gather. The trap record and interrupt follow each response.
   * - ``streams_first_group``
     - ``QK`` on a four-register INT8 group whose bursts return 100, 150, 200 and 250 cycles after their AR. A probe on the register file's MAC KV read port and gather drain inside the top gives the cycle of each drain write and each granted KV read. The ``QK``'s first KV read must be group 0 of the first register to land, at most 8 cycles after its drain write and before the last group's. The scores match the model.
   * - ``streams_no_wait``
     - Context 0 runs ``QK`` on a group whose first burst returns after 100 cycles and the other three after 3,000, followed by ALU work on the scores. Context 1 then runs ``QK``, ``VMULI``, ``RMAX``, ``EXP2`` and ``CVTFB`` on a group already in its registers. ``CTX_STATUS`` must show context 1 with no uncommitted instruction before context 0's late bursts can return. Both match the model.
   * - ``streams_blocked_class``
     - Class 5 blocked, once by ``QOS_QUOTA`` 0 and once by a ``QOS_CREDIT`` one beat short of a burst. Context 1 issues three gathers in class 5 and waits until they have committed. Context 0 then issues eight more, which the queue cannot all take, while context 1 moves to class 6 and every other context streams 16 gathers in a class of its own. Context 1's gathers go first because a class takes a gather only while its queue has room for 8 bursts, and a gather of context 1 left waiting would stop its commits. Every burst of the open classes must return within 8,000 cycles while class 5 sends no AR. The class is then restored and everything matches the model.
   * - ``streams_flush_qk``
     - R17. Context 0 gathers a K group with bursts at 100 to 400 cycles, loads a register at 270 to 305 cycles (one step of 5 per round, eight rounds), moves it with ``VMOV``, then has a gather that traps on bounds and a ``QK`` of the K group. The trap must fall between the ``QK``'s first and last group read in at least one round, as the probe shows. Both contexts have their register caps raised, so that context 0's ``QK`` renames before context 1 starts. Context 1 has every free register tied up behind a ``FENCE``, and ALU work that renames as soon as any register returns and is exposed only after its slow load. The bounds record and context 1's results match the model.
   * - ``streams_flush_drain``
     - R18. R beats are held while context 0's committed gathers, an error burst and a younger four-register gather are granted, all behind a ``VMOV`` that waits on a slow load. R is released oldest first with no gaps, so the beats of the squashed gather arrive right behind the ``SLVERR`` beat and at least one of them before the interrupt, while context 1 waits for registers as in ``streams_flush_qk``. The imprecise record names the ``VMOV``, the committed gathers' data reaches their registers, and context 1's results match the model.
   * - ``unit-mac``, token trees
     - R32. Two contexts in different formats (BF16 with INT8, BF16 with FP8, INT8 with FP8) each run a four-register ``QK`` whose last group is written late. The two last groups are written from 8 cycles apart in one order to 8 in the other, so their reads at the KV port come at every distance up to 8 cycles, and the test fails unless reads one tree level (2 cycles) apart were seen in both orders. The large build also runs three contexts at once. Then, for every pair of formats, one context is flushed while its own token and the other context's token each have the first half of their groups summed, and the survivor's second half is written from 4 cycles before the flush to 8 after it. The survivor's scores match the model, the flushed ``QK`` reads no further group and no write of it reaches the register file, and a new ``QK`` of the flushed context matches the model. A ``QK`` that has not completed 2,000 cycles after its last group was written fails its case, and its context is flushed.
   * - ``mixed_formats``
     - R32. Eight rounds of attention on every context at once, each context in its own format, with a BF16 context beside an INT8 or FP8 one in every round (BF16, INT8, FP8 and BF16 or another mix on the large build, BF16 with INT8 and BF16 with FP8 on the small one, each pair in both context orders). A BF16 context runs 64 tokens and the others 128, so every kernel has the same number of KV groups. Each kernel gathers one KV group ahead of its reader, so its ``QK`` waits for the data. R is held until the number of held bursts has not changed for 24 cycles (400 cycles at most), and the held bursts of all contexts are then made ready together, one burst of each context at a time in grant order, and sent with no gaps in random beat order. In each release the first burst of an INT8 or FP8 context is made ready 0, 1, 2, 3, 4 or 6 cycles after those of the BF16 contexts, the offset stepping from round to round. The register-file probe and the register monitor give the pick of every token's last K group. Every result matches the model, the dumps are held to 2^-7 of float64 by ``py-attn``, and the test fails unless a shallow token's last group was picked one tree level (2 cycles) after a deep one's.
   * - ``qload_formats``
     - The whole query image is loaded under BF16 and slice 3 again with the same bytes under FP8 E4M3, then the same from FP8 to BF16 and from BF16 to INT8, each followed by a ``QK`` of one K group of up to four tokens in the new format, scattered to a ring. Every context then runs six rounds, the first loading the image in chunks of one to four slices in random order, and each reloading one to five chunks with the bytes they hold or with new values, every ``QLOAD`` under a random format, before a ``QK`` and often a ``PV`` in the last format. Every score must match the model bit for bit, and the model's scores must equal those of the loaded bytes, because the image is BF16 whatever the format of each load.
   * - ALU beats of the kernel
     - Every attention test counts the lane beats of each softmax block from the words of the program it built (one beat for every ``GB / 4`` elements of ``vl``) and fails a large-build INT8 or FP8 program above 64.
   * - ``two_ring_order``
     - Rings 1 and 2 of context 0 share a base, and with ``vl`` 12, ``es = 2`` and B in 2 to 20 cycles, S1 (ring 2, pointer 0x30), S2 (ring 1, pointer 0x34) and S3 (ring 2) overlap by four bytes in turn. Then 24 batches in which every context writes a window of its own through two to four overlapping rings, at random pointers and lengths and random B latency. Memory must end with the youngest store's bytes, and no byte on W may take an older store's value after a younger one's.
   * - ``flush_store_read``
     - 2,000 rounds on context 0 at read latency 5 to 60, words offered every cycle. Up to five gathers and ``VADD`` are followed by a gather or ``SGATHER`` that traps on bounds at token 63 (one round in four), or else by a gather that gets ``SLVERR``, and then by one to nine ``SCATTER`` and ``QSCATTER`` of written registers. After ``RESUME`` the words run again from the record. The flush must not break ``VrfReadHs`` or any other assertion, and registers and rings match the model.

Corner cases
------------

Each corner case of the requirements is a cover property of the top-level testbench, bound to the unit whose ports show it (dv/tb/elk_tb_taps.sv), and the random tests must hit all of them.

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - Corner case
     - Cover property
     - Hit when
   * - Block-table entry invalid halfway through a gather
     - ``cover_bt_fault_after_hit``
     - the gather unit completes a gather with a block-table fault at a block after the gather's first
   * - Ring wrap inside one burst
     - ``cover_ring_wrap_in_burst``
     - a scatter commits whose write pointer plus ``vl * 2^es`` runs past the ring size, so its data is split into a write at the end and a write at the base
   * - Ring wrap inside one ``QSCATTER`` output group
     - ``cover_qscatter_wrap_in_group``
     - a ``QSCATTER`` commits whose write pointer plus ``vl`` runs past the ring size and whose pointer is not a multiple of ``GB``, so the wrap falls inside an output group
   * - Tail page of one token
     - ``cover_tail_page_one_token``
     - a ``GATHER`` commits whose last token is the last of a sequence whose length leaves one token on its last page
   * - Context flushed with every tag outstanding
     - ``cover_flush_every_tag``
     - a flush reaches the gather unit while every read tag is granted and not returned, and at least one of them belongs to a committed gather of the flushed context
   * - Class whose credits return after thousands of cycles
     - ``cover_credits_return_late``
     - a class is granted after holding queued bursts for at least 2,000 cycles with no grant. A flush restarts the count, because it removes queued bursts unseen

The gather unit translates every block of a gather before it generates the first burst (microarchitecture, Gather unit), so a block-table fault is always found before any burst of its gather is queued. We therefore have no cover point for a fault with a burst already queued, because it cannot be hit in this design. ``cover_bt_fault_after_hit`` is the corner case as the design shows it, and the directed test ``fault_mid_gather`` hits it.

The models' same-cycle cases are also cover points in the gather unit: a grant in its gather's commit cycle, a commit and a flush of one context in one cycle, a burst closing a line to combining, a wait ending by B on a line whose entry is then reused, and R beats of two tags interleaved.

Directed cover tests
--------------------

Random programs miss some cover points of the units, so each of these has a directed test. The tests check their programs against the model and the monitors like any other.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Point
     - Test
     - Program
   * - Full reorder buffer (64 entries)
     - ``rob_full``
     - Every context has the register cap at its maximum and a reorder-buffer cap of 64. Its oldest instruction is a gather whose walk takes 4,000 cycles, and behind it come configuration words, one-register loads, fences and ``ACCCLR``, more than the buffer holds. The large build must count stall cycles in ``CNT_STALL_ROB``. The small build runs the same program, but its issue queues and 16 free registers take fewer than 64 instructions of two contexts. Decode keeps four entries free, so the commit unit's full point (``c_full``) is reached in the commit unit testbench instead.
   * - Strict store of the scatter
     - ``store_strict``
     - Ten gathers and scatters of one context alternate while every gather's reads take 3,000 cycles, so all eight store generations have reads when the eighth scatter commits. A ``LOAD`` of the ring line after the last scatter must see every store.
   * - Every read tag outstanding at a flush
     - ``flush_every_tag``
     - R is held while every context fills its share of the tags with committed gathers. When every tag is on the bus, context 0 takes an illegal word. The slave must hold every tag at the trap, the committed gathers must be written once R is released, and nothing behind the trap runs.
   * - Block-table fault after a gather's first block
     - ``fault_mid_gather``
     - Block 7 is cached and block 8 starts a line whose walk takes 1,500 cycles and finds the entry invalid, then the same with an error response on that walk. The record is a fault at block 8 and nothing younger changes state.
   * - Full reorder buffer in the commit unit (``c_full``)
     - ``unit-commit``
     - After the random run, with the buffer empty and every ``cap_rob`` at 64, ALU and MAC words of every context in turn are offered until all 64 entries are taken, and the next word is held on the rename port. Every instruction except the head of each context then completes, and the buffer is held full for at least 16 cycles. While it is full no word may be taken, nothing may commit, ``rob_room`` must be low for every context and ``rob_empty`` low. The oldest instruction then completes. It must commit two cycles later, the held word must be taken in the cycle that commit is shown, and the rest of the oldest context must commit in order while the other contexts, whose heads are not complete, commit nothing. The test then completes everything and checks that the buffer drains.
   * - Pin of the block after a miss, taken in a later lookup (``cover_pin_extend_apart``)
     - ``unit-xlate``
     - The case ``pin miss first`` of the translator testbench. A two-block gather misses on its first block, lookups of another context follow while the walk's data is held, and the second block then hits. Both entries must survive a full round of installs and be hit on the retry with no walk.
   * - Drain, MAC and ALU writes in one cycle (``cover_three_bank_writes``)
     - ``unit-vrf``
     - Random writes on the three write ports, with random groups and epochs. A cycle in which all three writes are taken writes three different banks. The testbench reads the three groups back in the next cycle on the ALU and MAC auxiliary read ports and compares the data with its model. The test fails unless such a cycle was seen and read back.

The register file has three write ports (gather drain, MAC array and ALU), each writing one bank a cycle, so all four banks are never written in one cycle. The point for four banks was dropped for that reason, and three banks in one cycle is the most the design can reach.

Register room
-------------

These tests follow the Register room section of the specification. The other contexts run streams of one-register ``VADDI`` results that each wait on a load of 600 cycles, so their results hold registers until the load returns and the free pool stays empty. The streams run on contexts 1 and 2 (context 1 alone on the small build) with the largest register cap.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Program and check
   * - ``room_bound``
     - Context 0 holds registers of its own behind a gather whose walk takes 3,000 cycles, which keeps their mappings from committing and the registers they replace from coming free, and then offers a four-register gather. The register monitor counts the registers whose mapping a commit replaces from the cycle the command port takes the gather until the gather reaches the reorder buffer. The count must not pass ``4 * contexts + 4`` by more than six, one commit a cycle for the pipeline between the command port, decode and the dispatch port.
   * - ``room_at_cap``
     - Context 0 fills its register cap behind a gather whose walk takes 15,000 cycles, and its next gather has no room under the cap. The streams must finish within 12,000 cycles, before the walk returns.
   * - ``room_bus_error``
     - Context 0 waits for a four-register gather when an error response on its older committed gather stops it. The streams must finish within 8,000 cycles of the interrupt, and the record must name an instruction of the program.
   * - ``room_blocked_class``
     - Small build only, reset caps. Context 0's gathers fill its class queue while the class is blocked, its next gather waits for class room with one ALU result behind it, and three registers stay free. Context 1 then runs 40 one-register results, which must finish before the class is restored.

Accumulator rows
----------------

The MAC array section of the specification fixes the accumulator row of every element group, and every instruction that writes the accumulators sweeps the rows in order. A context therefore comes back to a row ``R`` steps after writing it at the earliest (two in the large build, eight in the small one), while an ``ACCRD`` may read a row in the step after a ``PV`` wrote it. The array reads a row several stages before it writes it and forwards a result to a close read of the same row, so these tests sweep the revisit distance from the shortest up to well past that loop.

Both tests run phases in which one to four contexts (one or two on the small build) each run one round at once. The first phases take one, two, three and four contexts in turn, and later ones every context or a random number. A round clears the accumulators in BF16, FP8 E4M3 or INT8, in turn over the phases, loads the query again when the format changed, converts random probabilities to BF16 under a random ``vl``, runs 6 to 14 random items and reads every accumulator out. INT8 groups are gathered from a permuted block table with their page scales from ``SGATHER``, and BF16 and FP8 groups are loaded. Group sizes, probability offsets and scale offsets are drawn from the legal ones. Reads return after 100 to 140 cycles with gaps on R, so the groups of several contexts land together and a ``PV`` takes each group as it lands, with other contexts' steps in between. Every ``ACCRD`` and ``QK`` result is checked at commit and scattered to a ring, and memory is compared with the model after every phase.

A last phase forces a revisit with every other context stepping in between, which the random phases reach only on some seeds. Every context loads FP8 groups and clears its accumulators. Then each context in turn sends four ``PV`` of four registers, which fill its stream slot. Once its first KV group is read, each other context sends one ``PV`` of the fewest registers, and the first context sends a fifth ``PV`` only after those have been dispatched. The array picks the slot whose head arrived first, so the short ones run between the fourth and the fifth. Every accumulator is read out at the end.

The testbench rebuilds the array's step order as the verification notes describe, and each test fails unless it reaches the points below.

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - Test
     - Items
     - Points to reach
   * - ``rows_pv``
     - Mostly ``PV`` on a freshly loaded or gathered group, ``PV`` again on a group already held, and ``QK``, with a few ``RESCALE``, ``ACCCLR`` and ``ACCRD``
     - ``PV`` after ``PV`` of one context at every distance from ``R`` to ``R + 6`` steps. The first group of a ``PV`` at ``R`` steps behind the previous ``PV``. ``PV`` steps in each format. Revisits with no other context, and with each number of other contexts up to all of them, stepping in between. A ``QK`` step directly followed by another context's ``PV`` step, and the reverse
   * - ``rows_lane``
     - Patterns drawn at random. A ``RESCALE`` between two ``PV``. A ``PV`` and an ``ACCRD``, half of them of the slice whose first group lies in the row the ``PV`` wrote last. An ``ACCCLR`` between two ``PV``. A ``RESCALE`` and a ``PV``. Two ``PV`` on groups already held. A ``QK``, or new probabilities
     - The points of ``rows_pv`` other than the ``QK`` ones, and at ``R`` steps: ``RESCALE`` behind ``PV``, ``PV`` behind ``RESCALE``, ``ACCCLR`` behind ``PV`` and ``PV`` behind ``ACCCLR``. An ``ACCRD`` reading a row one step after a ``PV`` wrote it

Early register release
----------------------

These tests follow the Register release section of the specification and review rows R22 to R25 and R27. Each sets up its case so that a fault of the kind the review found would show in a result, in the sharing monitor of ``regmon`` or in the commit monitor. The unit tests listed after them check the counts and the map commit directly.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Program and check
   * - ``r22_committed_write_pending``
     - Eight rounds of a ``LOAD`` of v31 from a line that answers after 600 to 2,350 cycles, then one pair (two in odd rounds) of ``VADDI`` A0 into v4 or v5 from v31 and ``VMULI`` A1 into the same register from a ready one, then readers of A1's results. No register may go to another instruction before A0 has written it, and every result matches the model. The test fails if the other contexts renamed nothing while A0 waited.
   * - ``r23_squash_read_source``
     - Four rounds. Two ``VADD`` readers of v12 and v13 wait on a ``LOAD`` of 1,700 to 2,600 cycles. Behind them a gather faults on a block whose table line answers after 500 to 1,400 cycles, and then come scatters of v12 and v13 and ``VMOV`` overwrites of both. The record is the block-table fault and nothing of the scatters reaches memory. After the entry is repaired and ``RESUME``, the gather, scatters and overwrites are sent again while the other contexts rename, and the readers' results must match the model.
   * - ``r24_trap_after_committed_alu``
     - Four rounds. A four-register K gather and a ``LOAD`` answer after 500 to 1,800 cycles. An ALU chain and a ``QK`` on them, and two four-register ALU results on the K group, are followed by a gather that traps on bounds (even rounds) or on a block whose walk takes half the load latency (odd rounds). After ``RESUME`` a legal gather takes its place and consumers read every result of the chain. A dropped write hangs them, which the watchdog or the idle wait reports, or shows in the data.
   * - ``r25_qchannel_committed_work``
     - Context 0 alone. Four rounds of a K gather, a ``LOAD`` of 700 to 1,300 cycles, four four-register ALU instructions on it ending in ``RMAX``, and four ``QK`` that use that result as their scales. Once every word is taken, the load has returned and no read or write is outstanding, the test waits 0 to 24 cycles and lowers ``qreqn_i``. The request must be denied within 64 cycles, at least one instruction must commit after it, and the lane-clock monitor must count a fall after the last commit. An idle request at the end must be accepted.
   * - ``r27_bus_error_restart``
     - Four rounds. A gather gets an error response after 800 to 2,000 cycles. Four ``VADDI`` on ready registers come next, then a reader of the gathered register, twelve ``VMULI`` overwrites of v4 to v15 and a ``VMAX``. The record must name an instruction of the program. After ``RESUME`` every register that no instruction at or after the record names is scattered and must hold its committed value. The gather and the words from the record are then sent again, and at the end every register of every context is compared with the model.
   * - ``unit-rename``, ``early_test``
     - A register replaced by a committed mapping stays deferred while its reader runs and, after the reader ends, until its producer commits. A flush of the context zeroes the reader count of a register read by a discarded instruction, keeps the committed mappings and sets the written bits of their discarded results.
   * - ``unit-commit``
     - MAC and ALU instructions enter their slots at random after dispatch. Map commits must come in program order, only for entries at or behind which every entry is past its trap point, and before or with the commit of the same entry. Every completion must be reported on ``read_done`` with the entry's sources in the next cycle, unless its context is flushed in the completion cycle.
   * - ``unit-vrf``
     - Written bits are set without a write for registers that hold data, and the groups are then read back.

Quantize-on-write
-----------------

These tests follow the specification's ``QSCATTER`` and Quantization sections and review rows R28 to R31. The reference model quantizes every element itself, and its conversion is checked apart from the design by ``py-quant``.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Program and check
   * - ``qscatter_int8``
     - R29. A decode loop on every context. Twelve tokens are written by ``QSCATTER`` from BF16 of unit variance, then seven steps each write one more token's K and V into its page slot and run attention over every token so far, so the sequence crosses a page in the loop. Rings 1 and 2 run over the K and V slots of the current page, and their pointers advance by ``vl`` from token to token. Each page's scale is its largest magnitude over 127, written into the block table, and ``qm`` is its inverse rounded to BF16. Each step's output goes to its own place in ring 0 and must be bit-exact against the model. Every step is dumped with the unquantized tokens, and ``py-qattn`` holds each head to the specification's bound against float64 (``2 * 2^-5 + 2^-7``).
   * - ``qscatter_fp8``
     - As ``qscatter_int8`` in FP8 E4M3 with ``qm`` 1.0 and the bound ``2 * 2^-4 + 2^-7``. A multiplier of the INT8 kind makes the output some 64 times too large, which the bound catches and the model does not.
   * - ``qscatter_flush``
     - R28. Forty-eight rounds. Context 0 has a gather on a block whose table line answers after 700 cycles with the entry invalid, then a load of four registers and four ``QSCATTER`` of them in both formats. The load's latency steps by one cycle a round from 40 cycles before the walk to 7 after it, so the flush meets ``QSCATTER`` groups at every point in the converter and packer, and some rounds have an odd ``vl``. The test prints the cycle of the interrupt against the load's last R beat in every round, and fails unless the interrupt comes before that beat in some rounds and after it in others. Context 1 has a load that returns just before, just after or well after the walk, then twenty ``QSCATTER``, which take store-data entries as the flush frees them. The record is the block-table fault, context 0's ring is untouched, context 1's ring matches the model byte for byte, ``CNT_QSAT`` counts context 1's elements only, and no round hangs.
   * - ``qscatter_sat``
     - R31. One register a case, quantized and followed by a read of ``CNT_QSAT`` against the model: INT8 127, -127, 126.5, 127.5, -127.5, 128, 1000, NaN and infinity with ``qm`` 1.0, 63.5 and 63.75 with ``qm`` 2.0, E4M3 448, 464, 466, 472, 480, NaN, infinity and subnormal results, infinity times zero, saturating elements past ``vl``, and a whole register of saturating products. Every pair of the special-case table also goes through the design in both formats, grouped by multiplier, with 24 registers of random values between ``2^-15`` and ``2^10`` under four multipliers, compared with the model byte for byte. Then two saturating ``QSCATTER`` behind a gather whose walk takes 1,500 cycles and faults must count nothing, and count once when sent again after ``RESUME``.
   * - ``qscatter_ring``
     - The ring wrap at every byte offset from 1 to ``2 * GB + 1`` before the ring end with ``vl = RB / 2``, odd lengths running round a ring of 64 bytes with ``SCATTER`` between, and a ring laid over a page whose slots a younger ``GATHER`` reads back. Traps, each with a younger ``QSCATTER`` that must not run: ``vl = 0``, ``vl = RB / 2 + 1``, ``qf`` 0 and 3 (illegal), base or size not a multiple of 64, size 0, pointer equal to the size and, in the large build, size below ``vl`` (ring misalignment naming the ring). An odd write pointer must not trap.
   * - ``rand_release``
     - ``QSCATTER`` of random length, format and multiplier beside ``SCATTER``, ``GATHER`` and ``FENCE``, with half the planned ring traps taken by a ``QSCATTER`` whose pointer equals the ring size.

The end-of-program checks compare ``CNT_QSAT`` with the model in every test in which the model has run a ``QSCATTER``.

Copy-on-write claims
--------------------

These tests follow the specification's ``CLAIM`` instruction, its claim registers and the software rules for shared prefix pages. Software keeps its count table, free ring and block tables in a testbench class (``elk_claim_sw``) and edits them on both sides only with ``CLAIM_CTRL.hold`` set and busy read back as 0. Frames are 4 KiB (``page_shift`` 12) except in one case of ``claim_race``, so K and V share the page and every byte of a frame is filled, which makes the memory comparison check the whole copy.

The model runs a ``CLAIM`` when the test sends it, as it does every other word. Claims of several contexts sent together run in an order only the design decides, so those words go to the design alone. Once every context is idle the test reads each context's ``CLAIM_RESULT`` and trap record and runs the claims in the model in each order in turn, keeping the first order that gives the same results and records. No such order fails the test. The claim transfers on AXI are then compared with the claims in that order:

- every read and write line and every ``WSTRB``, with one claim at a time and nothing that no claim asked for,
- the entry, count and free-ring reads on slot 0, each sent after the previous one returned,
- each copy line written after its read returned, lowest line first,
- the count of the new frame written after every copy write had its B, the entry after that write's B, and the count of the old frame after the entry's B.

The AXI slave also checks every claim read for a 64-byte line of one burst on an ``ARID`` from ``CLAIM_ID_BASE`` to ``CLAIM_ID_BASE + 3`` with ``ARQOS`` 15 and no ID reused while its read is outstanding, every write with ``AWID`` 8 for ``AWQOS`` 15, and that any five claim reads span at least 32 cycles. Injected errors can be limited to claim transfers, so that a walk or a gather of the same line does not take them. The end-of-program checks compare ``CNT_COPIES``, ``CLAIM_CTRL``, the free-ring registers and every ``CLAIM_RESULT`` with the model, and the tests compare the count table in memory with the tables of the live sequences. A count below the number of tables that map its frame fails in every test. In a run without errors every count and entry must also equal software's records.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Program and check
   * - ``claim_fork``
     - Six rounds. A parent of one to three frames, the last partly filled, or a sequence kept from the round before, is forked into two to four sequences, with the counts raised under hold. Each context gathers its tail block, so the translator holds the old entry, then claims the block of its next token. The contexts claim together, at most one sequence each at a time, so the small build runs four sequences in two waves. Each sequence then points ring 1 at its token slot in the frame its ``CLAIM_RESULT`` names, writes the token by ``SCATTER`` or, for INT8 and FP8, by ``QSCATTER`` from BF16, and runs the attention kernel over all of its tokens. Outputs, frames, tables and counts must be bit-exact against the model. The other sequences are freed at the start of the next round, and frames whose count falls to 0 go back to a ring of six words, which wraps every few rounds.
   * - ``claim_race``
     - Two rounds of contexts sending a ``CLAIM`` of blocks that map one frame, with nothing older to wait for, so the claims meet within a few cycles: count 2 on two sequences, count 1 on one sequence named by two contexts, count 65535 on a sequence per context and, on the large build, count 3 on three sequences with a fourth context naming the first. Then two cases on 16 KiB pages, with K and V 4 KiB apart and a frame number past the top of the address space first in the ring, whose address is taken modulo 2^40. Each sequence appends a token to the frame it now maps, and every context reads its tail back.
   * - ``claim_traps``
     - Context 0 holds a V group and probabilities in registers and has one ``PV`` in its accumulators. Four ``CLAIM`` words trap, each followed by a ``PV`` of the same group: an invalid entry (cause 2), a token one past the length (cause 3), an empty free ring (cause 6) and a count of 0 (cause 7). The record must match the model exactly, and the accumulators, dumped after ``RESUME``, must hold one ``PV`` fewer than they would if the younger one had run. The entry, the ring or the count is then repaired and the words run again from the record.
   * - ``claim_errors``
     - An error response on each access of a claim of a block with count 2, each on a fresh pair of sequences: the entry read (a block-table fault), the count read, the free-ring read, the first, a middle and the last copy read and copy write, and each of the three update writes. Every other case is the imprecise bus error with the line address. Memory must then hold exactly what the claim had written, with the new frame's bytes taken from the design since they are undefined, ``FREE_HEAD`` moved only from the count write of the new frame on, and no update write after the failing one. After ``RESUME`` the claim runs again from the record, finds the old frame or the new one with count 1, and the sequence appends a token and reads its block back, which needs the translator invalidated even where the first claim stopped among its update writes.
   * - ``claim_flush_older``
     - Sixteen rounds of a ``SCATTER`` whose line gets an error on B, or a ``GATHER`` whose read does, directly ahead of a ``CLAIM`` of a shared block, with the B latency stepping from 2 to 62 cycles. The flush must leave nothing written by the claim, no claim transfer other than the entry read, no ``CLAIM_RESULT`` and no copy counted. The test prints how many rounds saw the entry read of the flushed claim on AXI, and after ``RESUME`` the claim runs whole.
   * - ``claim_reset``
     - Three rounds of a reset after the first, then a random number of copy writes. Every claim register must read 0 after it. Software writes the registers back from its records under hold, the counts and tables must be as before the claim, and the claim then runs again and copies the whole frame.
   * - ``claim_qchannel``
     - A quiescence request while a claim copies, and one while a claim flushed by an error on its second copy read drains the write of its first line with no read left on AXI (reads at a fixed 100 cycles, B after 1,500), must both be denied by the third edge with the command readies never dropped. Busy reads 1 while the claim drains, and once the engine is idle a request is accepted.
   * - ``claim_regs``
     - Reset values, the fields of every claim register, ``FREE_HEAD`` and ``FREE_TAIL`` writes at or above the size ignored, read-only results and counter, and ``PSLVERR`` on the unlisted addresses around the claim registers and on the results of contexts the build lacks. A claim sent with hold set must put nothing on AXI and stay uncommitted for 600 cycles, start only after hold clears, and show busy while it runs. Hold set while a claim runs returns busy 0 only after its last response. A last case writes ``FREE_HEAD`` around a head advance, as described under Same-cycle cases below.

Each test fails unless it reaches its cover points, which the tests count from the claims the model ran and from the monitors, and prints as ``cover claim:`` lines.

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - Point
     - Tests
     - Hit when
   * - ``copy``
     - all but ``claim_errors``
     - a claim commits that copied a frame
   * - ``keep``
     - ``claim_fork``, ``claim_race``, ``claim_traps``
     - a claim commits that found count 1
   * - ``ring_wrap``
     - ``claim_fork``
     - a claim takes the last word of the free ring, so ``FREE_HEAD`` returns to 0
   * - ``race``
     - ``claim_race``
     - two contexts' claims of one frame were taken on the command port within 16 cycles of each other and both completed
   * - ``count_65535``, ``large_page``, ``address_wrap``
     - ``claim_race``
     - a claim copies a frame of count 65535, a page above 4 KiB, or to a frame whose address passes 2^40
   * - ``trap_bt_fault``, ``trap_bounds``, ``trap_no_frame``, ``trap_count``
     - ``claim_traps``
     - a claim traps with cause 2, 3, 6 or 7
   * - ``error_entry`` to ``error_count_old``
     - ``claim_errors``
     - an injected error met the entry read, count read, free-ring read, a copy read or write, or each update write
   * - ``flush_during_claim``
     - ``claim_flush_older``, reported only
     - the entry read of a claim was on AXI before an older access's error flushed it
   * - ``reset_in_copy``
     - ``claim_reset``
     - reset came after some copy writes of a claim and before its last
   * - ``qchannel_running``, ``qchannel_draining``, ``hold_then_busy``
     - ``claim_qchannel``, ``claim_regs``
     - a request met a running claim, or a flushed claim with only writes open, and busy read 1 after hold cleared

Same-cycle cases
~~~~~~~~~~~~~~~~

Seven cover points of the claim paths need two events in one cycle that the programs above do not aim at. Directed cases set them up, six in the unit testbenches and one in ``claim_regs``. Each checks which event goes first and that neither is lost.

.. list-table::
   :header-rows: 1
   :widths: 26 20 54

   * - Point
     - Case
     - Program and check
   * - ``CoverClaimBesideLine``
     - scatter unit, claim write beside a store line
     - AW is held with a copy write in its register until a full store line of context 1 and the next copy write both wait. The line must go next, since a claim write went last, then the copy write, and the copy and the ring must be whole.
   * - ``CoverClaimErrWaits``
     - scatter unit, claim error beside a line error
     - The claim's entry write and a store line of context 1 answer SLVERR on B in consecutive cycles. Each error must be reported once, the line's first and the claim's in the next cycle, and the claim must leave the entry and the old count unchanged.
   * - ``CoverClaimCplBesideFence``
     - scatter unit, claim completion beside a fence
     - A fence of context 1 waits for the B of its line, and a claim of count 1 on context 0 for its count read. The two are let go at 17 offsets from -8 to 8 cycles. No fence may wait more than one cycle longer than the fastest, a fence that waits that cycle must follow a claim completion in the cycle before, and at least one must.
   * - ``cover_walk_over_claim``, ``cover_claim_over_grant``
     - scheduler unit, test 9
     - Claim reads on the four slots compete with walks and bursts of five classes for AR over 6,000 cycles. The model puts a walk ahead of a waiting claim read and the claim read ahead of the grant of a pick, and AR must follow it. Every claim read must reach AR exactly once, and both points must be reached.
   * - ``cover_inv_both``
     - translator unit, invalidates in one cycle
     - The engine's invalidate of one sequence must wait one cycle behind an APB invalidate of another. Both sequences must then miss, and a third must still hit on every block.
   * - ``c_head_write_wins``
     - ``claim_regs``
     - The B of a claim's count write is held, and ``FREE_HEAD`` is written back to its value before the claim at offsets from -3 to 3 cycles around that B. An early write is advanced past and a later one kept, so the head read after the claim must step once, from the advanced value to the written one, as the offset grows.

Tree masks
----------

These tests follow the mask operand of ``QK`` (``mk``, ``mo`` and ``vs2``). The reference model writes negative infinity for every clear bit of a masked ``QK``, checks ``mo + T > RB`` as an illegal instruction and reads ``vs2`` only when ``mk`` is set. The register monitor checks at dispatch that a ``QK`` has a one-register second source exactly when ``mk`` is set. Every ``QK`` that ``tree_mask`` sends is also checked inside the model against the model's own unmasked scores, so that an error in the model's mask path shows before any design is run.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Program and check
   * - ``tree_mask``
     - Context 0 runs 24 random ``QK`` and six at the edges in each of BF16, FP8 E4M3 and INT8, on K groups of every legal size. Four in five are masked. The mask comes from a ``LOAD`` or a ``VMOV`` just before the ``QK`` (some with a short ``vl`` that leaves the upper bytes zero), from the register as it stands, from a register of the K group or from the scale register, and is overwritten by a ``LOAD`` right after some of them. Offsets are random, straddle an element group or end at the register end. K groups hold NaN and infinite elements and BF16 tokens that overflow to infinite scores, and INT8 scales of +0, -0, infinity and NaN. Masks of all clear and all set bits are included. The unmasked ``QK`` have random ``mo`` and ``vs2``. Each format then sends ``mo + T = RB + 1``, which must trap as an illegal instruction with the scatter behind it not run, and after ``RESUME`` the same ``QK`` at ``mo + T = RB`` and one at ``mo = 255``. In each format, runs of one to four ``PV`` are followed by four ``QK`` through the same slot entries, first unmasked and then masked, and a ``QK`` with every bit clear feeds ``EXP2B`` and a ``PV`` of V tokens with NaN and infinite elements or INT8 scales, so that the rows end NaN. A ``QK`` with ``mk`` clear whose ``vs2`` is written by a load of 3,000 cycles must raise ``CNT_MAC_BUSY`` by its group count within 400 cycles, and a masked ``QK`` on the same kind of load must not raise it, because its entry is ready only once the mask is fetched. An older gather that faults after a walk of 1,500 cycles must flush a masked ``QK`` that waits for a load of its mask of 3,000 cycles, and the words run again after ``RESUME``. The same fault then comes after walks of 4 to 66 cycles in steps of two, while a masked ``QK`` with its operands in place runs, so that the flush meets it at every stage. Last, every context runs random masked ``QK`` at once, each in its own format. Every score is checked at commit and scattered to a ring, and the first run without traps also checks ``CNT_MACS``.
   * - ``tree_attn``
     - Rounds of the attention kernel on every context, each in its own format, so that every format runs on both builds. A sequence is a prefix of 17 to 96 tokens followed by a tree of one to eight draft tokens with random parents, and the eight query rows stand for the nodes. Rows past the last node see the whole tree or none of it. Blocks that hold tree tokens load the mask register into the temporary and mask their ``QK``, the others run as before. One kernel of each round has its prefix end on a block boundary, so that a block holds only tree tokens, and in the first round that kernel has fewer than eight nodes and rows past them that see no tree token, so that those rows have a block with every score masked. Outputs match the model, and ``py-tree`` holds them to 2^-7 of float64 masked attention, as ``py-attn`` does.
   * - ``rand1`` to ``rand3``, ``rand_release``, ``rand_pressure``, ``large_tables``
     - The generator masks three in ten of its ``QK`` with a legal offset, ends at the register end in a quarter of those, and gives half of the others random ``mo`` and ``vs2``. One planned illegal trap in three is a ``QK`` legal but for its offset. The mask fields come from a generator of their own, so that a seed draws the same program as before apart from them.

``tree_mask`` fails unless it reaches each of its cover points, which it prints as ``cover tree_mask:`` lines.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Point
     - Hit when
   * - ``straddle``
     - a masked ``QK`` reads mask bytes from two element groups of ``vs2``
   * - ``offset_at_end``, ``illegal_offset``
     - ``mo + T`` equals ``RB``, or exceeds it and the model traps
   * - ``mask_zeros``, ``mask_ones``
     - every mask byte that a ``QK`` reads is clear, or every one is set
   * - ``masked_nan``, ``masked_inf``
     - a clear bit covers a score that would be NaN or infinite
   * - ``masked_scale_zero``, ``masked_scale_inf``, ``masked_scale_nan``
     - a clear bit covers an INT8 token whose K scale is zero, infinite or NaN
   * - ``mask_from_load``, ``mask_from_alu``
     - the mask register was written by the word just before the ``QK``
   * - ``mask_read_after_overwrite``
     - a ``LOAD`` of the mask register directly follows the ``QK``
   * - ``mask_in_k_group``, ``mask_is_scale_register``
     - ``vs2`` is one of the K group's registers, or is ``vs3``
   * - ``unmasked_after_pv``, ``masked_after_pv``, ``masked_v_nan``
     - a ``QK`` follows a run of ``PV``, and a fully masked ``QK`` leads to NaN accumulators through ``PV``
   * - ``unmasked_garbage``, ``unmasked_not_delayed``
     - a ``QK`` with ``mk`` clear has nonzero ``mo`` or ``vs2``, and one starts on its K group while the load of its ``vs2`` is outstanding
   * - ``mask_waits_on_producer``, ``flush_mask_pending``
     - a masked ``QK`` is in the block while the load of its mask is outstanding and has not started, and the context is flushed at such a time
   * - ``every_context``
     - every context has run a masked ``QK`` in the last phase

Random programs
---------------

``rand1``, ``rand2`` and ``rand3`` run random programs on every context at once, as the verification notes describe, with planned traps and ``RESUME``, mid-run APB writes, blocked classes, table mode and AXI errors. One of the planned traps is a block-table walk that gets an error response on every read of its line, which the gather that needs the line sees as a block-table fault at the first block of that line. ``large_tables`` runs the same generator on sequences of ``160 / contexts`` pages a context, so the logical blocks in use are far more than the 64 the translator caches, and it fails unless more than 64 distinct blocks were gathered. The AXI slave checks in every test that each walk reads a line between the first and the last entry of a table that a ``CFG_SEQ`` has named, so a next-line fetch past the end of a table fails. ``rand_pressure`` steers the same generator at a full reorder buffer, stores that commit between gathers of two read generations, and ALU results that meet gather drains and MAC writes at the register file. ``rand_release`` crowds ALU results onto ten registers, runs a BF16 context beside an INT8 or FP8 one, makes one KV page of each context slow, plans a trap for each context in half the phases on average, and ends each phase on one context without a planned trap with a gather that gets a late error response behind ALU work that reads it. The commit, drain and sharing monitors check every register these programs write.

Status
------

Of the cases above, ``scatter_during_walk``, ``flush_frees_registers`` and ``commit_and_flush_same_cycle`` are written as top-level tests, and the table mode of the scheduler has its own top-level test, ``qos_table``. Most other rows are exercised inside ``review_order``, ``review_flush`` and ``corner``, as the verification notes list. The protocol models run with ``make model``.

The commit unit never flushes a context in the cycle its commit event is on the outputs (microarchitecture, Traps and flushes), so the top-level ``commit_and_flush_same_cycle`` cannot reach its case and stays a known failure. The gather unit testbench sets the cycles itself and runs both same-cycle cases after its random phases:

- ``commit_and_flush_same_cycle``: two gathers of context 0 complete with their bursts queued and no grant, and the older commits in the cycle context 0 is flushed. Its bursts must be granted later and every group written, and the younger gather's bursts removed.
- ``cmt_grant_same_cycle``: a burst of the older gather is granted in the cycle it commits, with the burst's own committed bit clear, and context 0 is flushed in the next cycle while R is held. Every group of the gather must still be written.
