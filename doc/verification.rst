Verification
============

The top-level testbench drives the block through its ports only and checks it against a transaction-level reference model written from the interface specification. Everything the model predicts is compared bit for bit. NumPy with ml-dtypes checks the model itself: its format conversions against an independent implementation and its attention output against float64.

Testbench structure
-------------------

The testbench top is ``tb_elk`` (dv/tb/tb_elk.sv). It instantiates ``elk_vpu``, one interface holding every port (``elk_tb_if``), the port assertions and a cycle watchdog, and runs one test chosen by ``+test=NAME``. The classes live in package ``elk_tb_pkg``:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Class
     - Job
   * - ``elk_model``
     - Reference model of every context's architectural state (registers, configuration, rings, query image, accumulators and their formats, instruction number, trap record) over its own memory image
   * - ``elk_mem``
     - Sparse byte memory in 64-byte lines, used by the AXI slave and, as a copy, by the model
   * - ``elk_axi_slave``
     - AXI4 memory with random read latency, R interleaving across IDs, R and B gaps, AR, AW and W backpressure, slow address regions, injected ``SLVERR`` and the protocol checks below
   * - ``elk_apb_driver``
     - APB4 master, checks the two-wait-state limit
   * - ``elk_cmd_driver``
     - Control-core driver with one word queue per context, offers a word only to a context whose ready is high, or to any context in blind mode
   * - ``elk_attn``
     - Builds one context's attention run: block table of randomly permuted pages, KV data in the chosen format, query, constants, ring geometry and the program
   * - ``elk_env``
     - Holds the parts above and the end-of-program checks
   * - ``elk_claim_sw``
     - Software's count table, free ring and block tables of one page size for the claim tests, with forks, frees and appends written on both sides
   * - ``elk_claim_kit``
     - Sends claims of several contexts, finds the order the design took, and checks the claim transfers on AXI against the model's claims
   * - ``elk_test_*``
     - One class per test, in dv/tests/
   * - ``elk_tb_vrf_if``
     - Probe of the register file's MAC KV read port and gather drain write inside the top, used by the ``streams_*`` tests to time chaining and by the row monitor. It depends on the register file's port names
   * - ``elk_row_monitor``
     - Rebuilds the MAC array's step order and counts the distances at which each context comes back to an accumulator row, for the ``rows_*`` tests

A test writes its memory image, takes a copy for the model, and then hands each word of a context's program to the model and to the driver. The model runs the program at once in program order, so the expected state is known before the design starts. The test then waits until every word has been sent, ``CTX_STATUS`` shows each context trapped or with an empty queue and nothing uncommitted, ``qactive_o`` is low and the AXI slave holds no transaction. The wait for ``qactive_o`` matters after a trap, because the bytes of a committed store can reach memory late and only an idle block has an empty store buffer.

Registers are not visible at the ports. Tests expose them by scattering them to a ring, and the memory comparison then covers them.

End-of-program checks
---------------------

- Memory. Every byte of every line that the slave or the model holds is compared. A mismatch names the context and instruction number of the scatter that last wrote the byte in the model.
- Trap records. ``TRAP[c]``, ``IRQ_STATUS`` and ``irq_o`` against the model's records. For an imprecise record the cause, flag and information are compared exactly and the instruction number against the oldest uncommitted instruction.
- Instruction numbers. ``CNT_COMMITS[c]`` against the model's commits, and every trap record's number.
- Counters that the specification defines exactly. ``CNT_RBEATS``, ``CNT_RBUSY``, ``CNT_WALKS`` and ``CNT_CLASS[k]`` against the slave's own counts, and ``CNT_MACS`` against the model while no trap has been taken.
- Claims. Once a test has run a ``CLAIM`` or written a claim register, ``CNT_COPIES``, ``CLAIM_CTRL``, the count and free-ring registers and every ``CLAIM_RESULT`` against the model. A bus error discards the model's uncommitted claims, which then neither write a result nor count a copy, and the test sets the memory the claim left.

The AXI slave checks on every transfer:

- burst type INCR, full-width size, beat-aligned address, no 4 KiB crossing,
- data reads of at most four beats, walks of exactly one 64-byte line with ``ARID`` from the walk range, claim reads of exactly one line with ``ARID`` from the claim range and ``ARQOS`` 15, and any five claim reads at least 32 cycles apart,
- every walk on a line from that of the first entry to that of the last entry of a block table that some ``CFG_SEQ`` of the test has named (base and length), so a next-line fetch past the end of a table fails,
- no ``ARID`` reused while its burst is outstanding,
- writes of exactly one aligned 64-byte line, with ``AWID`` 0 to 7 and ``AWQOS`` a class or ``AWID`` 8 and ``AWQOS`` 15, never two writes of one line outstanding, ``WLAST`` on the last beat only.

The slave logs every claim transfer with its handshake and response cycles and, for writes, the bytes written, and an injected error can be limited to claim transfers.

Concurrent assertions in ``tb_elk`` check that AR, AW and W payloads hold still under backpressure, that control outputs are never unknown out of reset, the ``AxLOCK``, ``AxCACHE``, ``AxPROT`` and walk ``ARQOS`` values, and that ``RREADY`` and ``BREADY`` are high from the second edge after reset. A separate check flags any ready or valid output, ``irq_o``, ``qactive_o``, ``qdeny_o`` or ``ret_req_o`` high, or ``qacceptn_o`` low, while ``rst_ni`` is low.

The watchdog stops the run with ``$fatal`` after 30,000 cycles without a handshake on the command port or any AXI channel (``+stall_limit=N``), or after 4,000,000 cycles in all (``+cycle_limit=N``).

Monitors on unit ports
----------------------

Three monitors check registers while a program runs, so that a wrong value is caught at the instruction that wrote it and not only when a test scatters it. They read unit ports through modules bound to ``elk_vrf``, ``elk_commit`` and ``elk_gather``, and the row monitor below also reads ``elk_mac``. dv/tb/elk_tb_taps.sv is the one place that names the ports they tap:


.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Unit
     - Ports
     - Used for
   * - ``elk_vrf``
     - ``gw_valid_i``/``gw_i``, ``mw_i``, ``aw_i``, ``wr_done_valid_o``
     - a shadow of every physical register group, updated by each accepted write, and the context of each MAC and ALU write. A ``gw`` write is a drain write
   * - ``elk_commit``
     - ``dsp_valid_o``/``dsp_o``/``dsp_ready_i``, ``map_valid_o``/``map_o``, ``cmt_valid_o``/``cmt_o``, ``flush_valid_o``/``flush_ctx_o``, ``trap_valid_o``/``trap_ctx_o``/``trap_rec_o``, ``ren_valid_i``/``ren_i``/``ren_ready_o``
     - the owner of each destination register, map commits, commits, flushes and bus errors. The dispatch register does not carry the destination base and the previous mappings, so they are taken from the renamed word of the same context and number
   * - ``elk_gather``
     - ``grant_valid_i``/``grant_i``
     - the address, register and groups of each granted burst, to find the groups a bus error leaves undefined
   * - ``elk_mac``
     - ``cnt_busy_o``
     - the cycle of every step of the MAC array, for the row monitor

The model keeps, for each instruction that writes ``vd``, the registers it left, keyed by context and instruction number (a number that runs again after a trap takes the newer result). The monitors process a cycle's events at the falling edge, in the order writes, map commits, commits, flushes, bus errors and new dispatches.

- Commit monitor. When an instruction other than a gather or load commits, every group of each register of its ``dst`` group, at the physical register ``cmt_o`` names, must hold the model's value. A group that was never written fails.
- Drain monitor. A dispatched gather, scatter gather or load becomes the owner of its destination registers. Every drain write must land on a register owned by a gather that has not been squashed, and counts against its group. When a gather's register is renamed again, or at the end of the test, each group of a committed gather must have been written exactly once, with the model's data. A flush squashes every uncommitted gather of its context, and a later drain write to one of its registers fails. A bus error excuses the groups of the burst it names, because their bytes are undefined.
- Sharing monitor. Every physical register has one holder, set by the dispatch that renames it, and the registers of the reset mapping start with their contexts. The monitor follows the release rule of the specification (Register release). A map commit event puts the instruction's mapping into the committed map of its context and releases the registers in its ``pold``, which that context must hold. A dispatch may take a register only from a holder that was discarded before its mapping was committed, or from one whose mapping a committed mapping has since replaced and that has itself committed with every group written, or been discarded. The register a dispatch replaces must be held by its own context and not yet released. An instruction must not commit before its map commit event, which may come in the same cycle. A MAC or ALU write must land on a register that the writer's context holds for an arithmetic result of an instruction that was not discarded, and each group is written at most once for each holder.

The monitors also count the cycles in which a gather commits in its context's flush cycle, which the ``commit_and_flush_same_cycle`` test waits for, and the registers whose mapping a commit replaced, noted at every reorder-buffer entry. Since the early release a register can come free before the commit that replaced its mapping, so the register-room tests instead count the registers that enter rename's free list, through a module bound to ``elk_preg_free_list`` that reads ``free_o`` (not in a netlist simulation).

A byte flipped in the model's result of a ``VADD``, and in that of a gather, was reported by the commit and drain monitors respectively in a one-phase run of ``rand1``. In a run of ``r22_committed_write_pending`` the sharing monitor was made to see one dispatch of context 1 take the register of a context 0 ALU result that had not yet written it. It reported that dispatch, the next rename of the register by context 0 and the writes that followed. In runs of ``r27_bus_error_restart`` the monitor was made to free the registers of mapped instructions at a bus error, and then reported each restarted instruction that replaced one of them. Made to keep the registers of unmapped instructions held instead, it reported those registers being given to other contexts. With ``+release_at_commit=1`` the present design fails ``r22_committed_write_pending``, as expected, because registers are given away before the commit events of the instructions that replaced them.

A flush discards every uncommitted instruction of its context, and the registers of those whose mapping was not committed are free at once. After a bus error some of the discarded instructions may already have their mappings committed. Their registers stay held by the committed map with undefined contents, as Traps and restart in the specification describes, and a dispatch may take them only once a later committed mapping replaces them. A precise trap stops the map commits at the trapping instruction, so it leaves no such register.

With ``+release_at_commit=1`` the monitor ignores map commit events and moves the committed map at each commit event, as a design without early release does.

Row monitor
-----------

The row monitor of the ``rows_*`` tests works out which context each step of the MAC array belongs to and when it entered the pipeline. It takes every dispatched MAC instruction from the commit tap and expands it into the steps the microarchitecture gives (one per KV group of ``QLOAD``, ``QK`` and ``PV``, one per row of ``RESCALE`` and ``ACCCLR``, one per readout group of ``ACCRD``), each with the accumulator row it reads or writes by the row table of the specification. The row of an ``ACCRD`` group follows the format of the last ``ACCCLR``.

- A KV read on the register file's MAC port names a physical register and group, which must be those of some context's next KV step. A freed register can pass to another context within a few cycles, so only steps dispatched before the read count, and the earliest dispatch is taken. A read that matches no context's next step fails the test, so the monitor also checks the step order.
- ``cnt_busy_o`` of the MAC array is high in the cycle after any step entered the pipeline. Every KV read must have it one cycle later, and a busy cycle with no KV read is a lane-state or readout step.
- Readout groups leave the array in step order on its write port, which carries the context, so a readout step goes to the context of the next readout write. The monitor therefore works 48 cycles behind the probes.
- A lane-state step goes to the only context whose next step can be one. If two contexts could have taken it, the step is left open, both contexts' row times for it are dropped, and a context's open steps are settled at its next KV step. Open steps never count towards a distance.

For every step that reads or writes a row, the monitor counts the distance in steps from the last write of that row by the same context, keyed by the two instructions (``pv>pv``, ``pv>rescale``, ``rescale>pv``, ``pv>accclr``, ``accclr>pv``, ``pv>accrd`` and the others), and separately for a ``PV`` meeting the previous ``PV`` instruction's rows and for the number of other contexts that stepped in between. It also counts a ``QK`` step directly followed by another context's ``PV`` step and the reverse, and the steps that take a row number another context wrote up to four steps before. A write at a distance below two from the last write of its row fails, since the specification rules it out. At the end every dispatched step must have been seen, and the open steps must equal the steps settled for them. The counts are printed as ``cover rows:`` lines, with the steps of each context and the open steps.

Random programs
---------------

``elk_rand_prog`` draws a legal random program for each context at once. A context gets a random KV format, a sequence of 33 to 200 tokens (sometimes ending on a one-token page) over a permuted block table, random page geometry and class, and four rings of random base, size and write pointer, with ring 3 laid over a KV page now and then so that its stores meet later gathers. Every register is loaded before anything reads it, since register contents are undefined after reset, and the query image is loaded and the accumulators cleared. Each word goes to the model as it is drawn, so the generator reads the state it runs on, for example to pick an element size that fits the ring's write pointer.

The body mixes gathers and scatter gathers over random tokens, loads, scatters, every ALU operation with random groups and ``vl``, ``QK``, ``PV``, ``RESCALE``, ``ACCRD`` and ``ACCCLR``, fences and configuration changes. Dependencies arise from the random register choice. A phase may plan one trap per context at a random point: an illegal word, a gather whose first block translates and whose next block is invalid, a gather whose next block lies on a table line whose every walk gets ``SLVERR``, a bounds error, or a misaligned ring. A walk error is given to the model as a faulting line, so the record is a block-table fault at the first block of that line, and ordinary gathers of the phase stay below the line. After a phase the test checks memory, trap records and counters, makes the faulting entry valid again or stops the error responses, writes ``XLATE_INV``, sends ``RESUME``, and realigns the ring pointers.

While a phase runs, a second thread writes ``XLATE_INV`` for live sequences, lowers ``CAPS`` fields, changes weights and credits, blocks a class for 2,200 to 4,000 cycles, and runs a spell in table mode with every class listed, reading back each scheduler register it writes. The last phase ends with an error response on one context's last store or on the read of its last gather. The AXI slave's latency range and the backpressure on AR, AW, W, R and B are drawn per run. The tests ``rand1``, ``rand2`` and ``rand3`` run eight phases of 120 words a context, each on its own seed derived from the simulator's seed. ``large_tables`` runs four phases of 150 words, weighted toward gathers, on sequences of ``160 / contexts`` pages a context, which is more than twice the translator's 64 entries over all contexts.

``rand_release`` aims the generator at the release of physical registers. ALU results go to v0 to v9, so they overwrite each other while their sources are drawn from every register, one random page of each context answers after 1,000 to 2,500 cycles, and a trap is planned for each context in half the phases on average. Each phase also ends one context without a planned trap with a tail: a ``FENCE``, a gather that gets an error response after 1,500 to 2,500 cycles on a token no other gather of the phase reads, and four to twelve ALU instructions that read the gathered register or old ones and write the crowded registers. The tail holds no store and no configuration word, so the model needs no rewinding. The record must name an instruction of the tail, or the number after it, and after ``RESUME`` every register the tail names is loaded again. Every context draws its KV format, and when every context has drawn the same tree depth (all BF16, or all INT8 and FP8), the last context takes the other depth, INT8 or FP8 by the parity of context 0's sequence length. No number is drawn for that, so a seed whose formats were already mixed runs as before. The generator also draws ``QSCATTER`` here, of random length, format and multiplier, and half the planned ring traps are then a ``QSCATTER`` whose write pointer equals the ring size. A ``QSCATTER`` leaves the pointer at any byte, and ``SCATTER`` picks its element size from the pointer as before. The run fails if the model ran no ``QSCATTER``.

Start state
-----------

Every top-level test starts from a random state of ``elk_vpu``, drawn from the seed. The simulator's option for it is in the tools include, and the coverage runs use Verilator's random reset (``--x-initial unique``, ``+verilator+rand+reset+2``). ``rst_ni`` is driven high at time zero and low an instant later, so it has a falling edge in every simulator. The check that outputs stay low in reset skips the first edge of the run, because the internal reset can itself start low without an edge and its flops then clear only at that edge.

Reference model
---------------

The model follows the interface specification instruction by instruction. Notes on how it is built:

- FP32 and BF16 arithmetic is integer code, not the simulator's floating point, so flushing, rounding with an unbounded exponent and the canonical NaN are exact. One rounding routine serves FP32 and BF16.
- QK forms each group sum from the integer significand products aligned to the largest exponent and truncated to 30 bits, converts the sum once, and adds the group sums of a token as a pairwise tree in group order.
- exp2 and the reciprocal run the specification's integer steps, with their tables computed from the formulas at run time.
- Gathers translate through the block table in the model's memory. Caching is not modelled, since software must write ``XLATE_INV`` after changing a table. A walk that is to see an AXI error is given to the model as a faulting line.
- Bursts, tags and splits are not modelled. The model reads a token's bytes at the address formula when it runs the gather.
- ``QSCATTER`` quantizes in integer code: the 16-bit significand product of the element and ``qm``, rounded once at the INT8 unit or the E4M3 step, with the saturation flag taken from the value before the limit. The model adds the saturated elements to its copy of ``CNT_QSAT`` when it runs the instruction and takes them off again when a bus error rewinds it. The end-of-program checks compare ``CNT_QSAT`` with that copy once the model has run a ``QSCATTER``, so tests without one never read the register.
- A trap writes the record and discards every word of the context until ``RESUME``, and the instruction number restarts at the trapping instruction. An imprecise record is entered by the test, with the oldest uncommitted instruction that the program implies.

Attention kernel
----------------

``elk_attn`` writes the kernel that the specification gives, generalized to every format and to the small build:

- KV goes through a ring of five four-register groups, refilled right after each group's reader. A block is four groups, 32 tokens in INT8 and FP8 and 16 in BF16 on the large build (8 and 4 on the small one).
- Each block runs QK, the block maximum, the new integer running maximum through ``CEIL``, ``RESCALE`` by ``d = m - m'``, ``EXP2B`` with the input scale 0x3E0293EE, and ``PV``, with the running sum (``RSUMB``) placed after the second ``PV``.
- On the large build the test writes the kernel's cap of 12 renamed registers into every context's ``CAPS`` before it issues the program.
- A partial last group is reduced with ``vl`` cut to its tokens, so the zero tokens that the gather fills in take no part in the maximum or the sum.
- After the last block each head's accumulator row is read out, converted to BF16 and written to a staging ring. After a ``FENCE`` the accumulators are cleared in BF16 and one ``PV`` per group of staged tokens, with ``1/l`` on the diagonal of the probabilities, divides. The result is read out and scattered to ring 0, whose base, size and write pointer are random, so the output can wrap.

Page geometry (``page_shift`` 15 or 16, K and V offsets swapped at random, KV head 0 to 3), sequence ids and the output ring are drawn per run. Sequence ids are unique within a run, so no stale translation can be shared.

NumPy checks
------------

The ``formats`` test writes the model's conversions and function values to the folder given by ``+outdir=DIR``. dv/py/check_formats.py compares them with ml-dtypes (``bfloat16``, ``float8_e4m3fn``, ``int8``):

- every FP8 E4M3 and INT8 code converted to BF16,
- every BF16 code converted to FP32 (``CVTBF``),
- 25,600 FP32 values rounded to BF16 (``CVTFB``), edge mantissas of every exponent and random ones, with the flushing rule applied to the ml-dtypes result,
- exp2 and the reciprocal against float64. exp2 reads its argument to 2^-16, so it is compared with the exact power of that argument.
- 20,000 each of FP32 add, multiply, max and round up, and 4,000 QK group sums of 32 or 64 products, recomputed in exact rational arithmetic from the Numerics section.

The ``formats`` test also writes the model's ``QSCATTER`` conversion, in both formats, for every pair of the special-case table dv/tests/cases/quant_special.txt and for 20,000 random pairs of element and multiplier (``fmt_quant.txt``). dv/py/check_quant.py recomputes each byte and saturation flag with the specification's recipe: the product in float64 after subnormal inputs are set to zero, NaN mapped explicitly, ``rint`` then the limit and the cast for INT8, and the limit to 448 before the ml-dtypes cast for E4M3. The E4M3 flag comes from the product rounded to four significant bits with an unbounded exponent. The check fails if any row of the table is missing from the dump. The table holds ties, 126.5 and 127.5 and their negatives, the 448 and 464 boundaries, products whose BF16 rounding would make a tie, subnormal inputs and results, NaN, infinity and zero signs. We edited one INT8 byte of a dump (2.75 written as 2) and one E4M3 flag (464 counted) by hand, and the check failed on each.

Every attention test writes one dump per context (query, K and V as BF16 with their scales, output as FP32). dv/py/check_attn.py computes softmax(qK^T / sqrt(128)) V in float64 and requires a relative L2 error below 2^-7. ml-dtypes comes from PyPI (``pip install ml-dtypes``).

The ``QSCATTER`` decode loops write one dump per context and step, headed ``qattn``, with the unquantized BF16 tokens in place of the stored ones, and one more with the model's output. check_attn.py then takes the relative L2 error of each head and requires the worst head to stay within the specification's bound for the format.

Running a test
--------------

The file lists dv/tb/tb_large.f and dv/tb/tb_small.f include the build's RTL list and then the testbench. A test is compiled and run by the simulator with top ``tb_elk``, the file list, a seed and ``+test=NAME``. tools/ gives the simulator's own command line. The options are:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Plusarg
     - Effect
   * - ``+test=NAME``
     - test to run, ``smoke`` by default
   * - ``+outdir=DIR``
     - folder for dumps, the current one by default
   * - ``+tokens=N``
     - tokens per context of the attention tests
   * - ``+lat_min=N``, ``+lat_max=N``
     - read latency range, 100 to 250 cycles by default
   * - ``+stall_limit=N``, ``+cycle_limit=N``
     - watchdog bounds
   * - ``+rounds=N``
     - rounds of the release tests, 4 by default (``r22_committed_write_pending`` runs twice as many), and of ``qscatter_flush``, 48 by default
   * - ``+prefill=N``, ``+steps=N``
     - tokens written before the decode loop of ``qscatter_int8`` and ``qscatter_fp8`` (12 by default) and steps of the loop (7 by default)
   * - ``+quant_cases=FILE``
     - special-case table of the ``formats`` test, dv/tests/cases/quant_special.txt by default
   * - ``+release_at_commit=1``
     - has the sharing monitor move the committed map at commit events instead of map commit events
   * - ``+model_verbose=1``
     - prints every instruction the model runs

A run prints one ``PASS NAME`` or ``FAIL NAME`` line. The simulator's exit status also reports failed assertions, which the line does not count. Then, for the attention tests::

   python3 dv/py/check_attn.py DIR/attn_bf16_1ctx_ctx0.txt
   python3 dv/py/check_formats.py DIR
   python3 dv/py/check_quant.py DIR dv/tests/cases/quant_special.txt

The testbench also builds with Verilator 5.052 for coverage. Verilator stops at the first failed assertion unless it is given a larger error limit::

   verilator --binary --timing -Wno-fatal --top-module tb_elk -f dv/tb/tb_large.f -o tb_elk
   obj_dir/tb_elk +test=attn_bf16_1ctx +verilator+seed+1 +verilator+error+limit+1000000

Tests
-----

Each test runs on fixed seeds, the large build first and then the small one.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it checks
   * - ``formats``
     - Writes the model's conversion tables for check_formats.py; needs no design activity
   * - ``smoke``
     - Register reset values and access rules, a ``LOAD`` of known memory scattered to a ring, every ALU operation on random data with special values and random ``n`` and ``vl``, ``QLOAD``, ``QK``, ``PV``, ``RESCALE`` and ``ACCRD`` in all three formats, retention after ``RET_IDLE`` idle cycles
   * - ``attn_bf16_1ctx``
     - Attention over 256 BF16 tokens on context 0, bit-exact against the model and within 2^-7 of float64
   * - ``attn_4ctx``
     - Attention on every context at once, in BF16, INT8 and FP8 (INT8 and FP8 on the small build), 128 tokens each. Prints the read-beat busy fraction and register reads per MAC over the window the specification defines, as information
   * - ``reset``
     - ``rst_ni`` asserted between edges during attention traffic on every context. A word is offered through reset and an APB read of ``ID`` starts in the first cycle after it. Checks the outputs at the first three edges, that exactly the offered word is taken at the third, and reruns the programs against a fresh model
   * - ``traps``
     - A block-table entry invalid halfway through a gather, a walk that gets an AXI error, bounds, ring misalignment and an illegal instruction: the record, that younger scatters changed nothing, and restart from the recorded number after ``RESUME``. Then ``SLVERR`` on the last write of a program and on a read of a committed gather, each followed by ``RESUME`` and more work
   * - ``corner``
     - Ring wrap inside one burst with every element size, a tail page of one token, a context flushed by an illegal instruction while committed gathers hold every read tag and younger gathers wait (the V data under the squashed gathers changes before they are sent again), and a QoS class with a credit of 8 beats and 2,500-cycle latency beside a normal class
   * - ``attn_perf``
     - Attention over 4,096 INT8 tokens on every context, the run of the throughput target, reporting the read-beat busy fraction and register reads per MAC
   * - ``review_order``
     - Review rows R1, R4, R8 and R16. Attention with context 0's V groups returned oldest last (slow regions of 150 to 1,050 cycles), so ``PV`` order is checked by the model. A scatter, a gather of its slot and a contiguous scatter on a ring with an unaligned write pointer. The same with the class blocked for 2,000 cycles and AW held back 80% of the time, where the bus must show S1's line acknowledged before the gather's AR and S2's write after the gather's last beat. Again with write latency 20 and read latency 250, so that S1's line is acknowledged and its entry reused while the gather waits. A gather of two slots followed by a ring that wraps from the second slot onto the first under a blocked class, where every write to those lines must follow the gather's last beat
   * - ``review_flush``
     - Review rows R5, R6, R7, R10 and R15. Two contexts whose oldest scatter waits on a gather in a blocked class with twelve ready scatters behind it. A committed gather held in a blocked class across an illegal-instruction trap and ``RESUME``, then read by ``VMOV``. The same after ALU work that cycles every reorder-buffer entry, with the trap held back by a 3,000-cycle walk. A gather in a blocked class whose target a younger ``VMOV`` overwrites while the other context renames every free register. ``SLVERR`` on the last write of a program and on the read of its last gather, neither followed by a ``FENCE``. No burst of a blocked class may appear on AR
   * - ``qchannel``
     - Q-channel requests while idle (accept within 64 cycles, readies low within 3, ``ret_req_o`` high with the accept, no word taken while quiescent, exit within 8 with readies back), with one committed partial combining line (accept expected), and with reads outstanding (deny within 64, exit within 8). Throughout, ``qactive_o`` must be high after every cycle with a word offered, a valid on AR, AW or W, or a transaction outstanding, and ``ret_req_o`` low then. The lane-group enables are internal and not checked here
   * - ``qos_top``
     - Streams of gathers from every context in its own class. Reports the beat share of each class under weights 1, 4, 16 and 64 as information. A class blocked for 3,000 cycles gets no AR meanwhile, and afterwards takes at most half of the next 64 bursts (three quarters on the small build, with two classes). A class with ``QOS_QUOTA`` 3 never holds more than 3 tags on the bus and one with ``QOS_CREDIT`` 8 never more than 8 beats
   * - ``counters``
     - Every counter reads zero after a clear while idle, and ``CNT_CYCLES`` matches the edges since the clear within the APB access time. After attention on every context and after a trap with a cancelled walk and resume, ``CNT_RBEATS``, ``CNT_RBUSY``, ``CNT_WALKS`` and ``CNT_CLASS[k]`` match the slave and ``CNT_MACS`` and ``CNT_COMMITS[c]`` the model, counted from the clear
   * - ``rand1``, ``rand2``, ``rand3``
     - Random programs on every context at once, with planned traps and ``RESUME``, APB writes of ``XLATE_INV``, ``CAPS`` and the scheduler registers in mid-run, a class blocked for thousands of cycles, table mode, and an AXI error at the end, under random latency and backpressure on every channel
   * - ``scatter_during_walk``
     - Four rounds of a gather that misses in the translator, with a walk of 1,200 cycles or more, then a scatter to the gathered token and a second gather of it. The first gather returns the old bytes and the second the new ones
   * - ``flush_frees_registers``
     - A read error, held back 1,500 cycles behind a ``FENCE``, flushes context 0 while six younger gathers wait in a blocked class. After ``RESUME`` a program that keeps more than the register cap in flight behind a held gather runs twice
   * - ``commit_and_flush_same_cycle``
     - A read error on the first of 49 gathers, with its latency stepped from 30 to 283 cycles over 24 attempts, until a gather commits in its context's flush cycle. The record must name an instruction of the program, and the drain monitor checks every committed gather's data
   * - ``qos_table``
     - Every context streams gathers in its own class under table mode, with context 0's class in neither table. That class gets no AR until the mode returns to 0, and every listed class is granted
   * - ``attn_perf250``
     - ``attn_perf`` at a fixed read latency of 250 cycles. Reports the busy fraction and the stream counters, and fails on register reads per MAC above 1/8 or any ``CNT_KV_CONFLICT``
   * - ``streams_first_group``
     - A ``QK`` starts within 8 cycles of its first group's drain write and before its last, seen by the register-file probe
   * - ``streams_no_wait``
     - A context whose ``QK`` and ALU work have their data finishes while another context's ``QK`` waits on memory
   * - ``streams_blocked_class``
     - Gathers of other classes return while one class, blocked by quota and then by credit, holds a full queue of two contexts' gathers
   * - ``streams_flush_qk``
     - Review row R17, a flush in the middle of a ``QK`` while another context takes the freed registers at once
   * - ``streams_flush_drain``
     - Review row R18, a flush by an error beat with the squashed gather's beats arriving behind it in one run
   * - ``rob_full``
     - Every context offers more work than the 64 reorder-buffer entries hold behind a gather on a 4,000-cycle walk. The large build must stall decode for reorder-buffer room
   * - ``store_strict``
     - Ten gathers and scatters of one context alternate while the gathers' reads take 3,000 cycles, so a store commits with every store generation busy. A ``LOAD`` of the ring must see every store
   * - ``flush_every_tag``
     - R held while the contexts fill every read tag with committed gathers, then an illegal word on context 0. Every tag must be outstanding at the trap, and the committed gathers are written after R returns
   * - ``fault_mid_gather``
     - A gather whose first block is cached and whose next block's walk takes 1,500 cycles and finds the entry invalid, then gets an error response. The record is a fault at the second block
   * - ``large_tables``
     - Random programs on every context over block tables larger than the translator, with more than 64 distinct logical blocks gathered
   * - ``room_bound``
     - A four-register gather gets its registers before ``4 * contexts + 4`` registers, and six for the pipeline, have come free while two contexts stream one-register results
   * - ``room_at_cap``
     - A context at its register cap with a gather waiting leaves the streams of the other contexts running
   * - ``room_bus_error``
     - A context waiting for registers and stopped by a bus error leaves the streams of the other contexts running
   * - ``room_blocked_class``
     - Small build only. A context held by a blocked class with the reset caps leaves the other context the registers for its one-register work
   * - ``rows_pv``
     - Accumulator rows. ``PV`` streams of one to four contexts in every format, with ``QK`` between, reach every ``PV`` revisit distance from ``R`` to ``R + 6`` steps, bit-exact against the model
   * - ``rows_lane``
     - Accumulator rows. ``RESCALE``, ``ACCCLR`` and ``ACCRD`` directly behind a ``PV`` and ``PV`` directly behind ``RESCALE`` and ``ACCCLR``, in every format on one to four contexts, bit-exact against the model
   * - ``r22_committed_write_pending``
     - Review row R22. ALU results wait on a slow load, each followed by a younger overwrite of its register from a ready source, while the other contexts rename as fast as registers come free
   * - ``r23_squash_read_source``
     - Review row R23. Scatters read their sources and are squashed by a block-table fault, while older readers of the same registers wait on a slow load. After ``RESUME`` the overwrites of those registers commit while the other contexts rename
   * - ``r24_trap_after_committed_alu``
     - Review row R24. A gather traps on bounds or after a slow walk, behind ALU and ``QK`` work on slow data. Consumers after ``RESUME`` read every result of that work
   * - ``r25_qchannel_committed_work``
     - Review row R25. A Q-channel request after a kernel's last load has returned, while its last ALU chain and ``QK`` run. The request must be denied, work must commit after it, and the lane-clock monitor must see the enables fall after the last commit
   * - ``r27_bus_error_restart``
     - Review row R27. An error response on a gather after younger ALU results have committed, with a reader and overwrites waiting behind it. The registers that no instruction at or after the record names must hold their committed values, and the program then runs again
   * - ``rand_release``
     - Random programs with ALU results crowded onto ten registers, slow KV pages and a bus error in every phase behind younger ALU work, with ``QSCATTER`` beside ``SCATTER`` and a BF16 context beside an INT8 or FP8 one
   * - ``qscatter_int8``, ``qscatter_fp8``
     - Review row R29. A decode loop in which every token is written by ``QSCATTER`` and each step's attention is bit-exact against the model and, through ``py-qattn``, within the specification's bound of float64 over the unquantized tokens
   * - ``qscatter_flush``
     - Review row R28. A flush that meets context 0's ``QSCATTER`` groups at every point of the converter while context 1's ``QSCATTER`` takes the freed store-data entries
   * - ``qscatter_sat``
     - Review row R31. ``CNT_QSAT`` after each of the edge values, and nothing counted for a squashed ``QSCATTER``. Every pair of the special-case table and random registers also go through the design in both formats. With the model's ties rounded away from zero, the run failed on 63 bytes
   * - ``qscatter_ring``
     - Ring wraps inside an output group at every offset, odd lengths and pointers, a read back by ``GATHER``, the illegal ``vl`` and format values and every ring misalignment
   * - ``mixed_formats``
     - Review row R32. Attention on every context at once in different KV formats, over eight rounds, with R held and then released for all contexts together so that the last groups of BF16 tokens and of INT8 or FP8 tokens are picked a few cycles apart. Bit-exact against the model and within 2^-7 of float64. Fails unless a shallow token's last group was picked one tree level (2 cycles) after a deep one's
   * - ``two_ring_order``
     - Review row R33. Stores of one context through overlapping rings on the same bytes, a directed case and random batches on every context. Memory ends with the youngest store's bytes, and a monitor on AW and W fails any byte written with an older store's value after a younger one's
   * - ``qload_formats``
     - Review row R34. Query slices loaded again under a format of another element size, directed and in random rounds on every context, then ``QK`` and ``PV`` bit-exact against the model
   * - ``flush_store_read``
     - Review row R36. Bounds traps and read errors whose flushes meet stores waiting for their register-file reads, over 2,000 rounds, with every assertion on and registers and rings against the model

Status
------

The model and the NumPy checks were first brought up against a stand-in for the design that runs the model itself behind the command and APB ports. On the integrated design we ran every test on seeds 1 and 2 of the large build and seeds 1 and 2 of the small build, then check_attn.py on every dump (40 dumps, relative L2 error 2.4e-3 to 3.5e-3) and check_formats.py on the tables. Results were the same on every seed and build.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Test
     - Result
     - Notes
   * - ``formats``
     - pass
     - check_formats.py passes: every conversion matches ml-dtypes, and add, multiply, max, round up, QK group sums, exp2 and reciprocal match the exact recomputation
   * - ``smoke``
     - pass
     - every ALU op, the MAC ops in three formats, register reset values and retention
   * - ``attn_bf16_1ctx``
     - pass
     - bit-exact against the model and within 2^-7 of float64
   * - ``attn_4ctx``
     - pass
     - bit-exact and within 2^-7. Read-beat busy fraction 0.36 to 0.38 on the large build with 128 tokens a context in mixed formats, which is not the target run
   * - ``reset``
     - pass
     - The command readies are high after the second edge and ``RREADY`` and ``BREADY`` after the third, as the Reset section gives, and the word offered in the first cycle is taken. The rerun after reset is bit-exact
   * - ``traps``
     - pass
     - Every precise trap and both imprecise errors. After a walk error the test invalidates the sequence before ``RESUME``, as the translator section requires, and the resent gather then walks the line again
   * - ``corner``
     - pass
     - 63 or 64 of the 64 read tags (16 of 16 on the small build) were outstanding when the trap record appeared
   * - ``review_order``
     - pass
     - In every combining case S1's line had its B before the gather's AR, and the gather's AR followed the class's return within three cycles
   * - ``review_flush``
     - pass
     - No blocked class sent an AR across a trap, and every committed gather's register held its data after ``RESUME``. Whether a squashed gather's burst was ever queued in the reorder-buffer case is not visible at the ports
   * - ``qchannel``
     - pass
     - A request with nothing but a committed partial combining line writes the line and accepts. The idle and busy cases and the ``qactive_o`` and ``ret_req_o`` rules pass. The test reads ``CTX_STATUS`` only after its last word was taken, since an earlier read may predate that word
   * - ``qos_top``
     - pass
     - With weights 1, 4, 16 and 64 the large build gave beat shares of 0.10, 0.28 to 0.29, 0.30 to 0.31 and 0.30 to 0.31 (0.38 to 0.40 and 0.60 to 0.62 for weights 1 and 4 on the small build). A trial with AR held back 85% of the time gave the same shares. We read this as the free registers beyond the architectural ones, recycled only as data returns, limiting how many bursts a context can queue, so no class stays backlogged long enough for its weight to show at the ports. The returned class took 16 of the next 64 bursts (40 on the small build)
   * - ``counters``
     - pass
     - Only one or two reads were on the bus at the trap, because the younger gathers wait behind the one on the slow walk, so few beats of squashed gathers are counted here
   * - ``rand1``, ``rand2``, ``rand3``
     - pass
     - Each run checks 600 to 1,300 committed instructions and 450 to 1,000 gathers through the monitors, with six to ten planned traps taken and resumed. Every seed on both builds passed from its random start state
   * - ``rand_pressure``
     - pass
     - The reorder-buffer, strict-store, shared-port and mid-gather-fault cases match the model. In the coverage run of its first form none of them reached its cover point, and every one is reached now (``make coverage``)
   * - ``scatter_during_walk``
     - pass
     - Every round walked after the invalidate, the first gather returned the old token and the second the stored one
   * - ``flush_frees_registers``
     - pass
     - The record named the ``FENCE``, and both full-cap programs ran to the end
   * - ``commit_and_flush_same_cycle``
     - fail
     - No gather committed in its context's flush cycle in 24 attempts, although the record moved from the 5th to the 22nd word of the program as the latency grew. It is listed in the known issues
   * - ``qos_table``
     - pass
     - The unlisted class sent no AR in 4,000 cycles of table mode, and every listed class was granted
   * - ``rob_full``
     - pass
     - The large build stalled decode for reorder-buffer room for about 4,100 cycles (``make top-large-rob_full``). On the small build the issue queues and the 16 free registers stop decode first
   * - ``store_strict``, ``fault_mid_gather``
     - pass
     - Memory, records and registers match the model on both builds
   * - ``flush_every_tag``
     - pass
     - All 64 tags (16 on the small build) were outstanding when the trap was recorded (``make top-large-flush_every_tag``, ``make top-small-flush_every_tag``)
   * - ``large_tables``
     - pass
     - 160 distinct logical blocks gathered with 416 walks on the large build, 151 with 340 on the small one (``make top-large-large_tables``, ``make top-small-large_tables``)
   * - ``room_bound``, ``room_bus_error``
     - pass
     - In ``room_bound`` the gather waited 336 cycles, in which 7 registers came free (``make top-large-room_bound``), and 349 cycles with 7 on the small build (``make top-small-room_bound``)
   * - ``room_at_cap``
     - pass
     - The other contexts finish while context 0 sits at its cap behind its slow walk (``make top-large-room_at_cap``, ``make top-small-room_at_cap``)
   * - ``room_blocked_class``
     - pass
     - Context 1 finishes while context 0's class is blocked (``make top-small-room_blocked_class``)
   * - ``rows_pv``, ``rows_lane``
     - pass
     - On seeds 1 to 5 of the large build both tests reached every ``PV`` revisit distance from 2 to at least 10 steps, ``PV`` behind ``PV`` at 2 steps, revisits with none to all three other contexts stepping in between (8 to 24 times a run with all three), ``QK`` and ``PV`` of different contexts in consecutive steps, and in ``rows_lane`` ``RESCALE`` and ``ACCCLR`` behind ``PV`` and ``PV`` behind them at 2 steps and ``ACCRD`` 1 step behind ``PV`` (``make top-large-rows_pv``, ``make top-large-rows_lane``, ``SEED=1`` to ``5``). Every result matched the model. On the small build both tests pass on the same seeds (``make top-small-rows_pv``, ``make top-small-rows_lane``), with every result matching the model and every point reached from 8 steps up
   * - ``r22_committed_write_pending``
     - pass
     - On seeds 1 to 5 the other contexts renamed 67 to 206 registers while A0 waited (34 to 121 on the small build), and no register was taken before its producer wrote it (``make top-large-r22_committed_write_pending SEED=N``, ``make top-small-r22_committed_write_pending SEED=N``)
   * - ``r23_squash_read_source``, ``r24_trap_after_committed_alu``
     - pass
     - On seeds 1 to 5 of both builds every record, reader result and consumer matched the model
   * - ``r25_qchannel_committed_work``
     - pass
     - On seeds 1 to 5 of both builds each of the 40 requests, 0 to 31 cycles after the load's last beat, was denied at the third edge and 8 instructions committed after it. The idle request was accepted at the eighth edge, and the lane-clock monitor counted no violation
   * - ``r27_bus_error_restart``
     - pass
     - On seeds 1 to 3 of both builds the record named the reader of the gathered register (word 5 of 19) in every round, and the registers it leaves defined held their committed values. The sharing monitor saw 16 registers of discarded instructions stay in the committed map on each run, and no register shared or given away wrongly (``make top-large-r27_bus_error_restart SEED=N``, ``make top-small-r27_bus_error_restart SEED=N``)
   * - ``rand_release``
     - pass
     - On seeds 1 to 3 each run took 6 to 8 tails with a bus error and renamed 3,099 to 5,937 registers, all checked by the sharing monitor, which saw 37 to 69 registers of discarded instructions stay in the committed map (``make top-large-rand_release SEED=N``, ``make top-small-rand_release SEED=N``)
   * - ``qscatter_int8``, ``qscatter_fp8``
     - pass
     - On seeds 1 to 3 of both builds every step is bit-exact against the model. The worst head over all steps and contexts was 1.6e-2 to 2.2e-2 from float64 in INT8 (bound 7.0e-2) and 4.9e-2 to 6.1e-2 in E4M3 (bound 0.133), by ``make py-qattn``. The first RTL wrote every finite product as zero, because the multiplier was lost on the way to the converter, and these tests and ``qscatter_sat`` found it
   * - ``qscatter_flush``
     - pass
     - On seeds 1 to 3 of both builds the interrupt fell from about 30 cycles before the load's last beat to between 33 and 42 cycles after it, over the 48 rounds
   * - ``qscatter_sat``, ``qscatter_ring``
     - pass
     - Seeds 1 to 3 of both builds. ``CNT_QSAT`` matched the model after every case, and the squashed ``QSCATTER`` counted nothing. The coverage runs include the five ``QSCATTER`` tests, and ``qscatter_ring`` is meant to hit ``cover_qscatter_wrap_in_group``. Every cover point was hit in the coverage step on the design with the two-path adders (see Continuous integration)
   * - ``rand_release`` with ``QSCATTER``
     - pass
     - On seeds 1 to 3 the model ran 209 to 261 ``QSCATTER`` in the large build and 81 to 122 in the small one, and ``CNT_QSAT`` matched it at the end of every phase
   * - ``mixed_formats``
     - pass
     - On the design with the token tree, seeds 1 to 3 of both builds. Every ``QK`` result, register and output matched the model, and the 96 dumps of each seed (design and model, both builds) were within 2^-7 of float64 (relative L2 error 2.0e-3 to 3.6e-3, by check_attn.py). A shallow token's last group was picked one tree level after a deep one's 79 to 93 times a run on the large build and 11 to 15 times on the small one (``make top-large-mixed_formats SEED=N``, ``make top-small-mixed_formats SEED=N``). With the model's chain order put back in place of the tree, the large build failed at its first BF16 ``QK`` commit, so the scores of the tree are checked bit for bit. In trial runs before the tree, with each kernel gathering five KV groups ahead as in ``attn_4ctx``, the small build's two contexts were seldom both waiting in ``QK`` for data, and a run of six rounds saw at most one such pair, so the test gathers one group ahead
   * - ``rand_release`` with mixed formats
     - pass
     - On the design with the token tree, seeds 1 to 3 of both builds. Seed 1 had mixed formats on both builds and runs as before. On seeds 2 and 3 every context had drawn INT8 or FP8, so the last context now runs BF16. ``rand1`` on the large build and ``rand2`` on the small one also pass on seeds 1 to 3
   * - ``claim_fork``, ``claim_race``
     - pass
     - On the design with the claim engine, seeds 1 to 6 of both builds. Every output, frame, table and count matched the model, and every wave found an order of the engine that gives the design's results. ``claim_fork`` ran 12 copies and 6 claims that kept their frame on the large build at seed 1, with the free ring wrapping twice. With the model changed to write the new frame's count as 2, or to leave ``FREE_HEAD`` in place, or with the expected entry write put before the count write, the tests failed at that claim
   * - ``claim_traps``, ``claim_errors``
     - pass
     - Seeds 1 to 6 of both builds. An error on copy read 62 of 64 left 57 lines copied on the large build at seed 1, the engine having stopped the reads and writes behind it, and an error on copy write 63 left all 64 lines written, because the slave writes the data of a line it answers with an error. The bytes of the new frame are undefined after such an error, so the model takes them from memory, and every line we saw held either its old bytes or the copy. After each error the count table stayed at or above the mappings, with the frame of the new count's write leaked and the old frame one count high after the entry's write, as the specification allows
   * - ``claim_flush_older``
     - pass
     - Seeds 1 to 6 of both builds, 192 flushes by a store's B error or a gather's read error at B latencies of 2 to 62 cycles. None of them met a claim that had put its entry read on AXI, so in this design the error reached commit before any read of the claim went out. The case of the specification in which an older access's error stops a running claim is therefore not reached at the top level. A claim flushed by its own error after it has reads and writes open is reached in ``claim_errors`` and ``claim_qchannel``
   * - ``claim_reset``, ``claim_qchannel``, ``claim_regs``
     - pass
     - Seeds 1 to 6 of both builds. Resets came after 1 to 62 of 64 copy writes. Both requests during a claim were denied at the third edge with the command readies high, the one during the drain with only the first line's write open, and the request once the engine was idle was accepted at the eighth edge

The gather unit testbench sets the same-cycle cases of the test plan itself after its random phases, as ``commit_and_flush_same_cycle`` and ``cmt_grant_same_cycle``, and both pass on both builds (``make unit-gather-large``, ``make unit-gather-small``).

The issue unit testbench starts with a directed case before its random words. Context 0 sends 140 MAC instructions between two ALU instructions and then 140 ALU instructions between two MAC instructions, with no flush meanwhile, so the instruction number on each port jumps by more than the eight bits the ports carry. The order assertions must hold across the jump, and the run fails if either jump is missing (``make unit-issue-large``, ``make unit-issue-small``).

The translator testbench runs four directed pin cases before its random phases. Each sends one lookup at a time. The first three keep a second replacement model that leaves out the pin under test, and that model must lose the entry to the installs of the case, so a translator without the pin fails the retry.

- In ``pin other gather`` the ``K`` gather of context 0 misses and stays parked after its walk's done. The ``V`` gather of the same context then hits the same block, and installs of context 1 follow until every entry that is not pinned has been replaced. The ``K`` retry must hit with the frame and scales of the table and start no walk.
- In ``pin split gather`` the first block of a two-block gather hits, lookups of context 1 follow, and the second block misses on the next table line. Both entries must survive the installs until the retry, whose two lookups have another round of installs between them.
- In ``pin miss first`` the line of block 8 is cached and hit once. The first block (7) of a two-block gather then misses, and its walk's data is held while lookups of context 1 follow, so the second block hits in a later lookup with others in between. The record then pins block 8 as the block after the miss. Both entries must survive the installs until the retry, and the retry of block 7 must not release them, because block 8 is the last pinned block. A second round of installs therefore comes between the two retry lookups, and the replacement model without any pin must lose block 8 in it. This case reaches ``cover_pin_extend_apart``.
- In ``pin flush`` the ``K`` gather is parked as in the first case and its context is then flushed, which must release its pin.

After each retry or flush, further installs must take the released entries where the replacement model takes them. The random phases check every retry of a parked gather against the pin rule, whatever other gathers of its context looked up meanwhile. The four cases and the random phases pass on seeds 1 to 8 of both builds (``make unit-xlate-large SEED=N``, ``make unit-xlate-small SEED=N``).

On the design with quantize-on-write, before the two-path adders, we ran the random tests and the quantize-on-write tests on seeds 2 to 25 of both builds: ``rand1``, ``rand2``, ``rand3``, ``rand_pressure``, ``rand_release`` and the five ``qscatter_*`` tests, 480 runs (``make top-<build>-<test> SEED=N BUILD_DIR=...``). All passed, and a second run of a seed gave the same log. ``py-qattn`` passed on each of those seeds, with the worst head at 9.5e-3 to 2.2e-2 from float64 in INT8 (bound 7.0e-2) and 3.4e-2 to 7.2e-2 in FP8 (bound 0.133), and ``py-quant`` on seeds 2 to 8. In ``qscatter_flush`` the interrupt fell at least 25 cycles on each side of the load's last beat on every seed.

``make test`` runs every test above on seed 1 of both builds, ``attn_perf`` on the large build and ``room_blocked_class`` on the small build. The monitors on unit ports and the random start state apply to every top-level test, and ``traps`` and the review tests load each register they expose before reading it, since register contents are undefined after reset. A run passes only if the simulator exits without an error and the testbench prints its PASS line, so a failed assertion fails the test. ``attn_perf`` passes: its output is bit-exact, and the read-beat busy fraction is 0.916 against the target of 0.90 (``make top-large-attn_perf``).

Mutants
-------

A mutant is a deliberate one-line test bug. ``dv/mutants/mutants.tsv`` holds one row for each, with its id, the file and line, the old and new text of the line, and the test that should catch it. ``make mutants`` runs every row through ``dv/mutants/run.sh``, which copies the RTL and the testbenches to ``build/mutants/ID``, changes the line in the copy and runs the test there. The product RTL is never changed.

``dv/mutants/draw.sh`` draws the lines. It lists the logic lines of the units in two classes, control and datapath, shuffles each list with a stream seeded from its first argument and gives each line the fault of the first operator in a fixed list that applies. The next two arguments are the numbers of control and datapath rows, and any further arguments name the files to draw from. We aim for about half the rows in control logic. A draw only adds rows, with ids after the highest the table has ever held, and the new rows are committed before they are run. A row leaves the table only when it does not build or its line is gone.

Every test first runs on an unchanged copy, and a row whose test fails there gets no verdict. The verdicts are:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Verdict
     - Meaning
   * - killed
     - The test fails, including a stop by the testbench's cycle watchdog
   * - survived
     - The test passes
   * - equivalent
     - The test passes and eqy proves the changed module equal to the original (``dv/formal/MODULE_ID.eqy``)
   * - waived
     - The test passes, no proof was found, and ``dv/mutants/waivers.tsv`` gives the reason
   * - no build, time-out
     - The copy does not compile, or the test runs past 300 s of wall-clock time (``MUTANT_TIMEOUT``). Neither counts as a kill

Row m57 changes the beat select of the write channel, which has one beat a line in the large build, so it runs against the small build's scatter unit test. A survivor gets a new test in its unit's testbench, with expected values from the testbench's model, or an equivalence proof, and at most two rows may be waived. The design is never weakened to catch a fault. An equivalence configuration reads the mutant from the runner's copy, so the mutant runs first, from the repository root::

   MUTANT_DIR=build/mutants dv/mutants/run.sh m25
   eqy -f dv/formal/elk_mac_out_m25.eqy -d build/eqy/m25

Continuous integration
----------------------

``.ci/run`` installs NumPy and ml-dtypes into ``build/venv`` and then runs ``make lint``, ``make test``, ``make elab``, ``make mutants``, ``make formal`` and ``make coverage`` on a clean clone. It needs nothing from the user's home folder. The proofs start first, in the background, because each is a single solver process, which we saw stay under 1.5 GB. They run beside lint, test, elab and mutants, and the script waits for them and prints their log before coverage starts. A failed proof fails the run as before. Every step prints its wall time.

The other steps use every core:

- Lint runs the two builds side by side.
- The mutants run side by side, each in its own copy of the RTL, and their rows are joined in table order at the end. The baselines run the same way first.
- Coverage is one make (``dv/coverage.mk``) that verilates the top-level testbench and the eleven unit testbenches, compiles them and runs them. The compiles of every model take their slots from the same job server, so the compilers on the machine never outnumber the jobs, and a unit's runs start while the top level is still compiling.

Verilator splits the generated C++ at 4,000 statements a file and 400 a function. Before, single compiler processes reached 5.6 GB and 2.5 GB, and the step had to drop to six jobs. Now the top level is about 2,100 files, and the largest of them (53 files of about 3.5 MB) each take 9 to 17 s and 1.25 GB at ``-O1``, against 4.6 s and 0.54 GB at ``-O0``. Code that runs once is compiled at ``-O0`` and the rest at ``-O1``. We kept ``-O1`` for the rest because the 27 top-level coverage runs take about 600 s of processor time at that level, while ``-O0`` saves only about 5 s on each of those 53 files and nothing we could measure on the others, whose compile is mostly the load of the precompiled header (0.5 s a file). The coverage figures did not change with the split.

The table gives each step alone on eight cores, and the coverage step twice. The machine's used memory is MemTotal less MemAvailable, sampled every second, and our own peak is the summed resident size of the step's processes, which counts shared pages once for each process. Other engineers' simulations, equivalence checks and builds ran on the same machine throughout (load average 15 to 50), so the times are longer than on a quiet machine and the machine figures include their memory.

.. list-table::
   :header-rows: 1
   :widths: 22 14 16 16 14 18

   * - Step
     - Wall time
     - Machine used before
     - Machine peak
     - Own peak
     - Processor time
   * - ``make -j formal``
     - 204 s
     - 0.7 GB
     - 7.3 GB
     - not sampled
     - about 470 s
   * - ``make lint`` (one build at a time)
     - 90 s
     - 3.4 GB
     - 12.7 GB
     - 2.2 GB
     - 90 s
   * - ``make test``
     - 304 s
     - 0.7 GB
     - 11.8 GB
     - 6.5 GB
     - 1,400 s
   * - ``make elab``
     - 4 s
     - 12.0 GB
     - 12.7 GB
     - 0.2 GB
     - 4 s
   * - ``make mutants``
     - 156 s
     - 10.2 GB
     - 18.2 GB
     - 5.4 GB
     - 482 s
   * - ``make coverage``
     - 892 s, 1,172 s
     - 2.0 GB, 12.6 GB
     - 13.4 GB, 19.1 GB
     - not sampled, 8.5 GB
     - not sampled, 3,871 s

The proofs took 203 s (``qos_weights``), 161 s (``qos``), 103 s (``qos_table``) and 4 s (``gather``) when run alone. The FP32 adder's proof (``fp32_add``) is a single SAT call on a miter without state. The lanes' accumulate adder and the score buffer's adders are both built from ``fp32_add_prepare`` and ``fp32_add_complete``, and the proof shows the pair equal to the earlier two-stage add of the lanes for every operand pair. It also shows that a value passed through ``fp32_add_known`` leaves ``fp32_add_complete`` unchanged. The earlier add is kept as a reference package beside the proof (``elk_fp32_ref_pkg``). The proof took 44 s in 91 MB at a load average near 6, and earlier proofs of the adders took 38 to 149 s. None of their depths or scopes was changed. The formal step is therefore not the one that bounds the run. Coverage is, and within it the top level's model: its verilation is one thread of about 2.5 minutes (5.7 minutes in the second run, when the machine was busier), and its 2,100 files are most of the step's compile. The steps above add up to 24 to 29 minutes, with the proofs run beside the tests rather than after them. Without other jobs, 3,871 s of processor time on eight cores would make the coverage step about eight minutes, which we have not measured.

On the present design, with tree masks, ``.ci/run`` on a clean clone of d72d1f7 with an empty home folder printed lint 245 s, test 317 s (the two known failures only), elab 6 s, mutants 205 s (50 rows, 48 killed and 2 waived) and the proofs 918 s beside those four, and then failed at coverage, whose check found the line ranges of ``dv/coverage.vlt`` no longer on their functions. After that fix and a fix of ``tree_attn`` for the coverage build's C++, ``make coverage`` alone on a clean clone of d2116ad passed in 1,188 s with 99.3% of lines, 97.9% of branches and all 160 cover points hit. The machine's used memory, sampled every five seconds, peaked at 8.3 GB. The whole run on the present design has not been measured as one.

On the design with shared pages, ``.ci/run`` passed on a clean clone of 65233dd with an empty home folder in 1,309 s (22 minutes) on eight cores. Its steps printed lint 152 s, test 256 s (the two known failures only), elab 3 s, mutants 125 s (46 rows, 44 killed and 2 waived), the proofs 625 s beside those four, and coverage 678 s (99.3% of lines, 97.9% of branches, 148 of 155 cover points hit, the seven missed listed in the known issues). The machine's used memory, sampled every five seconds, peaked at 8.4 GB.

On the design before shared pages, with the query in both lane layouts, ``.ci/run`` passed on a clean clone of 20d47b4 with an empty home folder in 1,601 s (27 minutes) on eight cores, with nothing else running. Its steps printed lint 182 s, test 299 s (the two known failures only), elab 6 s, mutants 153 s (42 rows, 40 killed and 2 waived), the five proofs 749 s beside those four, and coverage 844 s (99.3% of lines, 97.9% of branches, 133 cover points hit). The machine's used memory, sampled every five seconds, peaked at 7.9 GB. The run before it, on the design with the token sums as a tree, took 2,791 s on a machine that ran the scheduler's proof alone about three times slower (598 s against 203 s).

Earlier whole runs passed in 1,661 s (28 minutes, quantize-on-write before the two-path adders, 10.3 GB resident) and, step by step, in 24 to 29 minutes with the two-path adders.


Netlist sign-off
----------------

The netlists of the small build are checked by ``make signoff``, outside CI, once ``make pnr`` has made them. The gate-level runs use the synthesized netlist with the platform's RVT cell models, our own models of the register file and RAM macros (``syn/gatesim``) and no timing checks. Each check fails when its netlist or its result is missing.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Check
     - Target
     - Passes when
   * - Equivalence
     - ``make signoff-equiv``
     - the routed netlist is proved equal to the RTL, read with the macro defines, and the macros are compared at their pins
   * - Equivalence before layout
     - ``make signoff-equiv-synth``
     - the same for the synthesized netlist, for a layout that did not finish routing
   * - Equivalence by unit
     - ``make signoff-equiv-units``
     - every unit and lane module of the routed netlist, and each copy that the router made of one, is proved equal to the RTL of that module with the modules below it as boxes, and the top is proved with the units as boxes
   * - Equivalence by unit before layout
     - ``make signoff-equiv-units-synth``
     - the same for the synthesized netlist
   * - Smoke test
     - ``make signoff-smoke``
     - the ``smoke`` test of ``tb_elk`` passes on seed 1 with the netlist in place of the RTL
   * - Reset from unknown state
     - ``make signoff-reset``
     - every register and macro word starts unknown, payload inputs stay unknown and valids and selects are low, and every valid and ready output, ``qacceptn_o``, ``qdeny_o``, ``qactive_o``, ``irq_o`` and ``ret_req_o`` is known from the third cycle of reset until 32 cycles after its release

Every array whose depth is not a power of two is read through a view that defines every index code (microarchitecture, Cell count), so no read of the reference can pass the end of an array. A read that did would be unknown in the reference, and the check would take it as a don't-care and list it in its log.

The smoke test and the reset check pass on the routed netlist of the present layout, which has shared pages (``make signoff-smoke``, ``make signoff-reset``, 2 minutes together). In a netlist run the register monitor is fed nothing, because the router leaves output bits that no unit reads without a driver, such as the number that a map commit carries. The smoke test then stands on its results against the model and on the AXI and lane-clock monitors. The whole flat routed netlist of an earlier layout gave no answer in 34 minutes within 12 GB (``make signoff-equiv``, exit 2, which fails), so the modules are proved one at a time. We also ran the reset check once with reset never asserted, and it failed at its first check with those outputs unknown, so the check does see unknown values.

The unit proofs read the netlist that the layout used, in which synthesis keeps the twelve units, the two lane modules, rename's free list and its reader count module. The router keeps them too, with a module of its own for each copy (``\elk_mac_lane_g_lane[1].u_lane``, ``\elk_rename_readers_g_readers[7].u_readers``), and each copy is proved alone. Rename compares the sources with every register itself and gives each count its column of matches, so the 80 counts are one module without a register number, proved once for each copy. The router also removes the logic behind output bits that the parent leaves open, and the drivers of lane or unit inputs that the module below does not read. The proof ties both kinds of bit to 0 in both designs and compares every other bit.

An input bit of a box is tied only where the box's own module in the same netlist, the copy of that instance, never reads it. The list is made from the netlist for every proof by the scripts of ``syn/equiv``, and no name is listed by hand. That module is proved equal to its RTL in a proof of its own, and a value that it never reads cannot change what it does, so the tie hides no fault. Every such bit is tied, whether the parent still drives it or not. An undriven box input that the module below does read is not tied, and the checker refuses the proof (exit 3), which fails. We tried both cases on the MAC array synthesized alone, on copies of its netlist in which one ``acc_slot_i`` bit of lane 0 was left without a driver. With a bit that the lane does not read the proof passed, where the script before the rule was refused, and with a bit that it reads the proof was refused.

The top is proved with the checker's control rule off, because with the rule on it stops at once at the reset synchronizer, which drives the reset pins of the units as boxes. Glitches on those pins are not looked for in that proof.

The table gives each module's result, with the seconds of its step and the peak memory that the checker reported. On the present layout ``make signoff-equiv-units`` proved all 102 modules equal in 15 minutes, three checks side by side (``EQUIV_JOBS``), with 600 s for a unit, 1,200 s for the MAC array and the translator and 2,400 s for a MAC lane. Every check stayed within 2.5 GB. On the layout of release 1.0 the first MAC lane copy gave no answer in 1,200 s, beside a ``.ci/run`` on the same machine, and the same check alone with a budget of 3,600 s proved it equal, so the lanes now get 2,400 s. With that budget all 102 modules of that layout were proved equal, the four lane copies in 287 to 1,110 s, 2,067 to 3,120 MB.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Module
     - Routed netlist of the present layout, with shared pages (``make signoff-equiv-units``)
     - Routed netlist of the layout of release 1.0
   * - ``elk_frontend``
     - equal, 18 s, 625 MB
     - equal, 21 s, 615 MB
   * - ``elk_rename``, free list and counts as boxes
     - equal, 9 s, 350 MB
     - equal, 10 s, 288 MB
   * - ``elk_preg_free_list``
     - equal, 10 s, 279 MB
     - equal, 12 s, 280 MB
   * - ``elk_rename_readers``, 80 copies
     - equal, 5 to 8 s, 139 to 178 MB
     - equal, 5 to 10 s, 140 to 177 MB
   * - ``elk_commit``
     - equal, 70 s, 1,000 MB
     - equal, 88 s, 1,002 MB
   * - ``elk_issue``
     - equal, 17 s, 595 MB
     - equal, 20 s, 677 MB
   * - ``elk_gather``
     - equal, 23 s, 581 MB
     - equal, 31 s, 591 MB
   * - ``elk_qos``
     - equal, 102 s, 1,259 MB
     - equal, 108 s, 1,277 MB
   * - ``elk_scatter``
     - equal, 42 s, 979 MB
     - equal, 49 s, 906 MB
   * - ``elk_vrf``
     - equal, 6 s, 243 MB
     - equal, 9 s, 233 MB
   * - ``elk_power``
     - equal, 5 s, 149 MB
     - equal, 6 s, 146 MB
   * - ``elk_valu_lane``, four copies
     - equal, 22 to 29 s, 389 to 414 MB
     - equal, 21 to 23 s, 392 to 417 MB
   * - ``elk_mac_lane``, four copies
     - equal, 163 to 324 s, 1,921 to 2,446 MB
     - three equal, 370 to 1,058 s, 2,039 to 2,998 MB; the first copy no answer in its 1,200 s, then equal alone with 3,600 s, 740 s, 5,441 MB
   * - ``elk_mac``, lanes as boxes
     - equal, 218 s, 1,672 MB
     - equal, 577 s, 1,640 MB
   * - ``elk_xlate``
     - equal, 248 s, 1,249 MB
     - equal, 596 s, 1,206 MB
   * - ``elk_valu``, lanes as boxes
     - equal, 38 s, 893 MB
     - equal, 40 s, 930 MB
   * - ``elk_vpu``, units as boxes
     - equal with the control rule off, 13 s, 168 MB
     - equal with the control rule off, 12 s, 175 MB

The MAC array and the top were refused on the routed netlist before box inputs were tied. The vector ALU's check found no relation between the registers of the two designs, and the checker named 713 registers of the reference without a partner in the netlist, among them the pick stage's ``older_q``, the beat stage's ``s0_opnd_o`` and ``m1_q``. We split that proof on a netlist of the vector ALU alone that also kept its slot, pick, beat, reduce and output stages as modules. Each stage, and the ALU's own logic with all of them as boxes, was proved equal, except the output stage (``elk_valu_out``), which gave no answer. That stage read its tag and write queues of 19 entries past their end, which the reference takes as unknown and the netlist as some fixed value, and the checker found no relation between the registers of the two. Those reads are now defined for every index code, and on the same kind of netlist both the output stage alone and the vector ALU with only its lanes as boxes are proved equal. On the present layout, which has that change, the MAC array, the top and the vector ALU are proved equal.

Readings of the specification
-----------------------------

Where the specification leaves a choice, the model takes the reading below.

- ``VMOV`` copies bits, so it neither flushes subnormals nor makes NaNs canonical.
- ``RESCALE`` takes an infinite element as the clamp of its sign.
- ``QK`` and ``PV`` are illegal when ``T`` is not a whole number of at least one, as for gathers.
- An APB read whose setup phase falls before the second edge after reset waits for ``PREADY`` and then completes normally.
- The AXI slave writes the data of a write it answers with ``SLVERR``, so memory comparisons stay meaningful.
- Of a read error on a committed gather followed by ``FENCE``, the record may name either instruction, depending on whether the gather had committed when the beat arrived.
- After an imprecise record, ``r27_bus_error_restart`` and ``rand_release`` check only the registers that no instruction at or after the recorded number names, and load or recompute the others. With the early release those registers are undefined, because the mappings of discarded instructions may already be committed.
