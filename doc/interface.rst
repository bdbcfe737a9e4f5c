Elkhorn-VPU interface specification
===================================

Elkhorn-VPU runs decode attention for up to four hardware contexts. A control core writes 64-bit instruction words into one command queue per context. The block fetches paged key and value data through its own block-table translator, multiplies it against query heads held in the MAC array, runs the online softmax in its vector ALU and writes results into ring buffers in memory. This document defines everything that is visible at the ports and in the registers, in enough detail to write a reference model from it alone.

Two builds share the RTL:

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large
     - Small
   * - Contexts
     - 4
     - 2
   * - MAC lanes
     - 16
     - 4
   * - AXI data width, element group, beat
     - 512 bits, 64 B
     - 128 bits, 16 B
   * - Vector register (four element groups)
     - 256 B
     - 64 B
   * - Physical registers
     - 160
     - 80
   * - Read tags, largest burst
     - 64, 256 B
     - 16, 64 B

In what follows ``GB`` is the element-group size in bytes (64 or 16) and ``RB = 4 * GB`` the register size in bytes.

Ports
-----

Every port is synchronous to ``clk_i`` except ``rst_ni`` and ``qreqn_i``. Widths that differ between the builds are given for both.

Logic outside the block may take 40% of the clock period at each synchronous port. The constraints count that time from the clock at the registers beside the block, which the SoC's clock tree reaches 450 ps after ``clk_i``, about as late as the block's own tree reaches its registers at the fast corner (``syn/elk_vpu.sdc``). The shortest path outside the block into an input must take 5% of the period, and each output holds its value for 2% of the period after the edge.

.. list-table::
   :header-rows: 1
   :widths: 34 8 10 10 38

   * - Port
     - Dir
     - Large
     - Small
     - Function
   * - ``clk_i``
     - in
     - 1
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - 1
     - asynchronous reset, active low
   * - ``cmd_valid_i``
     - in
     - 1
     - 1
     - command word offered
   * - ``cmd_ctx_i``
     - in
     - 2
     - 1
     - context of the offered word
   * - ``cmd_word_i``
     - in
     - 64
     - 64
     - instruction word
   * - ``cmd_ready_o``
     - out
     - 4
     - 2
     - bit ``c``: context ``c`` takes a word this cycle
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - 1 each
     - APB4 control
   * - ``paddr_i``
     - in
     - 16
     - 16
     - byte address
   * - ``pwdata_i``
     - in
     - 32
     - 32
     - write data
   * - ``pstrb_i``
     - in
     - 4
     - 4
     - ignored
   * - ``pprot_i``
     - in
     - 3
     - 3
     - ignored
   * - ``prdata_o``
     - out
     - 32
     - 32
     - read data
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1 each
     - 1 each
     - APB4 response
   * - ``m_axi_arvalid_o``, ``m_axi_arready_i``
     - out, in
     - 1 each
     - 1 each
     - AR handshake
   * - ``m_axi_arid_o``
     - out
     - 7
     - 7
     - read tag or walk
   * - ``m_axi_araddr_o``
     - out
     - 40
     - 40
     - byte address
   * - ``m_axi_arlen_o``
     - out
     - 8
     - 8
     - beats minus one, 0 to 3
   * - ``m_axi_arsize_o``, ``m_axi_arburst_o``
     - out
     - 3, 2
     - 3, 2
     - full width, INCR
   * - ``m_axi_arlock_o``
     - out
     - 1
     - 1
     - 0
   * - ``m_axi_arcache_o``, ``m_axi_arprot_o``, ``m_axi_arqos_o``
     - out
     - 4, 3, 4
     - 4, 3, 4
     - see Memory interface
   * - ``m_axi_rvalid_i``, ``m_axi_rready_o``
     - in, out
     - 1 each
     - 1 each
     - R handshake
   * - ``m_axi_rid_i``
     - in
     - 7
     - 7
     -
   * - ``m_axi_rdata_i``
     - in
     - 512
     - 128
     -
   * - ``m_axi_rresp_i``, ``m_axi_rlast_i``
     - in
     - 2, 1
     - 2, 1
     -
   * - ``m_axi_awvalid_o``, ``m_axi_awready_i``
     - out, in
     - 1 each
     - 1 each
     - AW handshake
   * - ``m_axi_awid_o``
     - out
     - 7
     - 7
     - combining line
   * - ``m_axi_awaddr_o``
     - out
     - 40
     - 40
     - line address
   * - ``m_axi_awlen_o``
     - out
     - 8
     - 8
     - 0 (large), 3 (small)
   * - ``m_axi_awsize_o``, ``m_axi_awburst_o``
     - out
     - 3, 2
     - 3, 2
     - full width, INCR
   * - ``m_axi_awlock_o``
     - out
     - 1
     - 1
     - 0
   * - ``m_axi_awcache_o``, ``m_axi_awprot_o``, ``m_axi_awqos_o``
     - out
     - 4, 3, 4
     - 4, 3, 4
     - see Memory interface
   * - ``m_axi_wvalid_o``, ``m_axi_wready_i``
     - out, in
     - 1 each
     - 1 each
     - W handshake
   * - ``m_axi_wdata_o``
     - out
     - 512
     - 128
     -
   * - ``m_axi_wstrb_o``
     - out
     - 64
     - 16
     - bytes written
   * - ``m_axi_wlast_o``
     - out
     - 1
     - 1
     -
   * - ``m_axi_bvalid_i``, ``m_axi_bready_o``
     - in, out
     - 1 each
     - 1 each
     - B handshake
   * - ``m_axi_bid_i``
     - in
     - 7
     - 7
     -
   * - ``m_axi_bresp_i``
     - in
     - 2
     - 2
     -
   * - ``irq_o``
     - out
     - 1
     - 1
     - a context holds an enabled trap record
   * - ``qreqn_i``
     - in
     - 1
     - 1
     - quiescence request, active low, asynchronous
   * - ``qacceptn_o``
     - out
     - 1
     - 1
     - quiescence accepted, active low
   * - ``qdeny_o``
     - out
     - 1
     - 1
     - quiescence denied
   * - ``qactive_o``
     - out
     - 1
     - 1
     - work present or offered
   * - ``ret_req_o``
     - out
     - 4
     - 4
     - bit ``b``: retention request for register-file bank ``b``

Command port
~~~~~~~~~~~~

A word for context ``c`` is accepted in a cycle in which ``cmd_valid_i`` is high, ``cmd_ctx_i`` equals ``c`` and ``cmd_ready_o[c]`` is high. ``cmd_ready_o[c]`` depends only on the state of context ``c`` and never on ``cmd_valid_i``, ``cmd_ctx_i`` or the readiness of another context, so the control core can choose a ready context before it drives the word. Unlike AXI, the core may withdraw a word or change its context in any cycle, and nothing is taken without the handshake.

``cmd_ready_o[c]`` is high whenever the context's command queue of 16 words has a free entry or the context is trapped, and the block is out of reset and not quiescing. A trapped context takes words and drops them without numbering them (see Traps and restart).

APB
~~~

The APB4 slave completes every access with at most two wait states, except while the block quiesces or is stopped after a Q-channel accept. ``PREADY`` then stays low, and the access completes after the deny or the exit (see Power and quiescence). ``PPROT`` and ``PSTRB`` are ignored. The cycle of a write is the cycle in which it completes (``PREADY`` high). A read returns the register as it stands in the first cycle of its access phase, and a read held by quiescence returns it as it stands in the cycle in which ``qdeny_o`` or ``qacceptn_o`` rises. No access inside the QoS window (0x0400 to 0x13ff) answers ``PSLVERR``. A write to a read-only register and a read of a write-only register complete without an error, the write being ignored and the read returning zero.

``irq_o`` is high while ``IRQ_STATUS`` and ``IRQ_ENABLE`` have a set bit in common. It follows a change of either within one cycle.


Architectural state
-------------------

Each context has its own copy of the following state.

.. list-table::
   :header-rows: 1

   * - State
     - Contents
     - After reset
   * - Vector registers v0 to v31
     - ``RB`` bytes each
     - undefined
   * - ``vl``
     - element count for ALU operations and scatters, 16 bits
     - 0
   * - ``fmt``
     - KV format: BF16, FP8 E4M3 or INT8
     - BF16
   * - Sequence
     - sequence id (8 bits), length in tokens (16 bits), block-table base (40-bit byte address, 64-byte aligned)
     - 0
   * - Page geometry
     - ``page_shift``, ``head_shift``, ``k_off``, ``v_off``
     - 0
   * - Rings 0 to 3
     - base (40 bits), size (24 bits), write pointer (24 bits)
     - 0
   * - QoS class
     - 3 bits
     - 0
   * - Query image
     - 8 heads x 128 dimensions, BF16 (2 KiB), and the format it was loaded under
     - undefined, BF16
   * - Accumulators
     - 8 heads x 128 dimensions, FP32 (4 KiB), and the format they were cleared under
     - undefined, BF16
   * - Instruction number
     - 32 bits, number of the next accepted word
     - 0

A register group is one to four consecutive registers ``v[b]`` to ``v[b+n-1]``, seen as one byte array with ``v[b]`` first. A group that would run past v31 is an illegal instruction. Byte ``k`` of an element group is byte ``k`` of the AXI beat and bytes are little-endian, so element ``e`` of size ``s`` occupies bytes ``e*s`` to ``e*s+s-1`` of the group.

A row is one query head, or under tree masks one node of the draft tree (see Attention kernel, Tree masks). Wherever FP32 elements of an ALU operand stand for scores or probabilities, element ``e`` belongs to row ``e mod 8``.

Instruction encoding
--------------------

Every instruction word has the same frame. Fields that an instruction does not use are ignored.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 63:58
     - opcode
   * - 57:53
     - ``vd``
   * - 52:48
     - ``vs1``
   * - 47:43
     - ``vs2``
   * - 42:38
     - ``vs3``
   * - 37:36
     - ``n - 1``, registers in the group
   * - 35:0
     - operation fields, below

An opcode not listed is an illegal instruction.

Configuration
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Opcode
     - Name
     - Fields
   * - 0x01
     - ``CFG_VL``
     - ``vl`` in 15:0, ``fmt`` in 17:16 (0 BF16, 1 FP8 E4M3, 2 INT8; 3 is illegal)
   * - 0x02
     - ``CFG_SEQ``
     - sequence id in 57:50, length in tokens in 49:34, block-table base bits 39:6 in 33:0
   * - 0x03
     - ``CFG_GEOM``
     - ``page_shift`` in 4:0 (12 to 24, otherwise illegal), ``head_shift`` in 12:8, ``k_off`` in 23:16 and ``v_off`` in 31:24 (both in 4 KiB units)
   * - 0x04
     - ``CFG_RBASE``
     - ring in 57:56, base in 39:0
   * - 0x05
     - ``CFG_RSIZE``
     - ring in 57:56, size in 47:24, write pointer in 23:0
   * - 0x06
     - ``CFG_QOS``
     - class in 2:0

A configuration instruction takes effect for every younger instruction of its context. It never traps except as an illegal instruction.

Memory
~~~~~~

.. list-table::
   :header-rows: 1

   * - Opcode
     - Name
     - Fields
   * - 0x08
     - ``GATHER``
     - ``vd``, ``n``, K or V in 31 (0 K, 1 V), KV head in 30:27, token count ``nt`` in 23:16, first token ``t0`` in 15:0
   * - 0x09
     - ``SGATHER``
     - ``vd`` (one register), K or V in 31, ``nt`` in 23:16, ``t0`` in 15:0
   * - 0x0a
     - ``LOAD``
     - ``vd``, ``n``, byte address bits 39:6 in 33:0
   * - 0x0c
     - ``SCATTER``
     - ``vs1`` (one register), ring in 35:34, log2 element size ``es`` in 33:32 (0, 1 or 2; 3 is illegal)
   * - 0x0d
     - ``FENCE``
     - none
   * - 0x0e
     - ``QSCATTER``
     - ``vs1`` (one register, BF16 elements), ring in 35:34, destination format ``qf`` in 33:32 (1 FP8 E4M3, 2 INT8; 0 and 3 are illegal), BF16 multiplier ``qm`` in 15:0
   * - 0x0f
     - ``CLAIM``
     - token ``t`` in 15:0

A token is one KV head's vector of 128 elements: 256 B in BF16 and 128 B in FP8 and INT8. The token capacity of a group is ``T = n * RB / token_bytes``, which must be a whole number of at least one, otherwise the instruction is illegal. In the small build a BF16 gather therefore needs ``n = 4`` and an INT8 or FP8 gather ``n`` of 2 or 4.

``GATHER`` reads tokens ``t0`` to ``t0 + nt - 1`` of the context's sequence for one KV head, K or V. Token ``j`` of the range fills group bytes ``j * token_bytes`` onwards. Tokens from ``nt`` to ``T - 1`` of the group are written as zero and are not read. ``nt = 0`` or ``nt > T`` is illegal. The byte address of token ``t`` is::

   frame(t >> 4) << page_shift
     + (K ? k_off : v_off) << 12
     + head << head_shift
     + (t & 15) * token_bytes

where ``frame(b)`` is the frame number of logical block ``b`` in the block table. A ``GATHER`` whose head offset ``head << head_shift`` is not a multiple of ``GB`` is an illegal instruction. A program meant for both builds keeps the offset a multiple of 64 bytes. The gather traps with a bounds error, before any translation, if ``t0 + nt`` exceeds the sequence length. It traps with a block-table fault if the entry of any block it touches is invalid, or if the walk that fetched it got an AXI error.

``SGATHER`` writes, for ``i < nt``, the BF16 K or V scale of the block-table entry of token ``t0 + i`` into BF16 element ``i`` of ``vd``. Later elements are zero. No data is read. ``nt = 0`` or ``nt > RB / 2`` is illegal. Bounds and faults are as for ``GATHER``.

``LOAD`` reads ``n * RB`` bytes from a 64-byte aligned address into the group.

``SCATTER`` writes the first ``vl * 2^es`` bytes of ``vs1`` to the ring. Byte ``k`` goes to ``base + ((wptr + k) mod size)``, and the write pointer then advances by ``vl * 2^es`` modulo ``size``. ``vl = 0`` or ``vl * 2^es > RB`` is illegal. The scatter traps with a ring misalignment, before anything is written, if the ring's base or size is not a multiple of 64, the size is zero or less than ``vl * 2^es``, the write pointer is not below the size, or the write pointer is not a multiple of ``2^es``.

``QSCATTER`` quantizes the first ``vl`` BF16 elements of ``vs1`` and writes them to the ring as ``vl`` bytes, one for each element. Byte ``k`` is element ``k`` multiplied by ``qm`` and converted to the format ``qf`` as Quantization defines. It goes to ``base + ((wptr + k) mod size)``, and the write pointer then advances by ``vl`` modulo ``size``. The instruction is illegal if ``vl = 0``, ``2 * vl > RB`` (``vl`` above 128 in the large build or 32 in the small one) or ``qf`` is 0 or 3. The ring misalignment check is that of ``SCATTER`` with ``es = 0``: the base or size is not a multiple of 64, the size is zero or less than ``vl``, or the write pointer is not below the size. The context's ``fmt`` plays no part.

``QSCATTER`` is a store wherever this document speaks of stores. It completes, commits, takes store-data entries, enters the combining lines at commit and is ordered against gathers and ``FENCE`` exactly as ``SCATTER`` is.

The format of a KV page decides what software puts in ``qm``:

- INT8 pages are read with the per-page scale of the block table. Software chooses the scale of the page, writes it into the block-table entry and puts its inverse, rounded to BF16, into ``qm``. The block never divides and never reads the block table for a ``QSCATTER``.
- FP8 pages are read without a scale. ``qm`` is then a plain pre-scale, and software normally sets it to 1.0 (0x3F80). Any other value changes the values that a later ``GATHER`` and ``QK`` or ``PV`` see by that factor.

``FENCE`` completes when every older read and write of its context has finished, its data written to registers or acknowledged on B.

``CLAIM`` makes the block that holds token ``t`` of the context's sequence private to the sequence. If the frame of the block is shared, it copies the frame, maps the copy in the block table and moves one reference from the old frame to the copy. Shared pages, below, defines it. It writes no register and is never illegal.

MAC array
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Opcode
     - Name
     - Fields
   * - 0x10
     - ``QLOAD``
     - ``vs1``, ``n``, slice in 4:0
   * - 0x11
     - ``QK``
     - ``vd`` (one register), ``vs1``, ``n``, ``vs2`` (one register, masks), ``vs3`` (one register, INT8 scales), mask enable ``mk`` in 16, mask offset ``mo`` in 15:8, scale offset ``so`` in 6:0
   * - 0x12
     - ``PV``
     - ``vs1``, ``n``, ``vs2`` (one register, probabilities), ``vs3`` (one register, INT8 scales), probability offset ``po`` in 11:8, scale offset ``so`` in 6:0
   * - 0x13
     - ``RESCALE``
     - ``vs2`` (one register)
   * - 0x14
     - ``ACCRD``
     - ``vd``, ``n``, slice in 5:0
   * - 0x15
     - ``ACCCLR``
     - none

The query image holds query head ``h``, dimension ``d`` at BF16 element ``h * 128 + d``. The accumulator image holds the same position at FP32 element ``h * 128 + d``.

``QLOAD`` copies the group into query-image bytes ``slice * RB`` onwards, and records the current ``fmt`` as the query's format. ``(slice + n) * RB > 2048`` is illegal.

``QK`` computes, for every token ``j < T`` of the K group in ``vs1`` and every head ``h``, the score defined under Numerics and writes it as FP32 element ``j * 8 + h`` of ``vd``. Later elements of ``vd`` are zero. If ``fmt`` differs from the query's format the instruction is illegal. In INT8, ``so + T > RB / 2`` is illegal.

With ``mk = 1`` the scores are masked. Byte ``mo + j`` of ``vs2`` is the mask of token ``j``, and its bit ``h`` belongs to row ``h``. Where that bit is clear, the score of token ``j`` and row ``h`` is written as negative infinity (0xFF800000), whatever the dot product would be, a NaN included. A set bit leaves the score unchanged. ``mk = 1`` with ``mo + T > RB`` is illegal, so a register holds the masks of 256 tokens in the large build and 64 in the small one. With ``mk = 0``, ``vs2`` is not a source of the instruction, and ``vs2`` and ``mo`` are ignored.

The first score write of a ``QK`` is requested 19 cycles (large build) or 23 cycles (small build) after the register file grants the read of its last K group, in every format. The array takes one K group a cycle, so a ``QK`` costs no more cycles of the array than it has groups.

``PV`` adds, for every token ``j < T`` of the V group in order, the probability times the token's V vector into the accumulators of every head. The probability of token ``j`` and head ``h`` is BF16 element ``(po + j) * 8 + h`` of ``vs2``. ``(po + T) * 16 > RB`` is illegal, and so are a format that differs from the accumulators' format and, in INT8, ``so + T > RB / 2``.

``RESCALE`` multiplies every accumulator of head ``h`` by ``2^k(h)``, where ``k(h)`` is taken from FP32 element ``h`` of ``vs2`` as Rescale defines.

``ACCRD`` copies accumulator-image bytes ``slice * RB`` onwards into the group. ``(slice + n) * RB > 4096`` is illegal.

``ACCCLR`` sets every accumulator to +0 and records the current ``fmt`` as the accumulators' format.

The accumulators of a context are held in ``R = 128 / GB`` rows (2 in the large build, 8 in the small one), each with four positions of every head in every lane. Element group ``g`` of a token (``g`` counted from 0 inside the token) of a ``PV`` adds into the row and positions below, ``RESCALE`` and ``ACCCLR`` take the rows in order from row 0, one a step, and ``ACCRD`` reads the row of the dimensions it copies. Every instruction that writes the accumulators therefore sweeps the rows in order, so one context never writes a row in two consecutive steps of the array. The row layout has no effect on any result.

.. list-table::
   :header-rows: 1

   * - Format
     - Row of group ``g``
     - Positions of group ``g``
   * - FP8, INT8
     - ``g``
     - 0 to 3
   * - BF16
     - ``g mod R``
     - ``2 * floor(g / R)`` and the next

Vector ALU
~~~~~~~~~~

ALU operations work on FP32 elements ``e < vl`` of register groups of ``n`` registers and write every register of the ``vd`` group. Elements from ``vl`` on are written as zero. ``vl = 0`` or ``vl > n * RB / 4`` is illegal. An operand called ``row`` is one register, ``vs2``, whose element ``e mod 8`` is used for element ``e``. An immediate is the FP32 value in bits 31:0.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Name
     - Result element ``e``
   * - 0x20, 0x21, 0x22
     - ``VADD``, ``VMUL``, ``VMAX``
     - ``vs1[e] op vs2[e]``, both groups of ``n``
   * - 0x24, 0x25, 0x26
     - ``VADDR``, ``VMULR``, ``VMAXR``
     - ``vs1[e] op row``
   * - 0x28, 0x29, 0x2a
     - ``VADDI``, ``VMULI``, ``VMAXI``
     - ``vs1[e] op imm``
   * - 0x2c
     - ``EXP2``
     - ``exp2(vs1[e] * imm + row)``, the multiply and the add each rounded
   * - 0x2d
     - ``RECIP``
     - ``1 / vs1[e]``
   * - 0x2e
     - ``CEIL``
     - ``vs1[e]`` rounded up to a whole number
   * - 0x2f
     - ``VMOV``
     - ``vs1[e]``, bit for bit
   * - 0x30
     - ``RMAX``
     - elements 0 to 7: the maximum of row ``e``; later elements zero
   * - 0x31
     - ``RSUM``
     - elements 0 to 7: the sum of row ``e``; later elements zero
   * - 0x35
     - ``RSUMB``
     - as ``RSUM``, over BF16 elements of ``vs1``
   * - 0x32
     - ``CVTFB``
     - BF16 element ``e`` of ``vd`` is ``vs1[e]`` rounded to BF16; bytes from ``2 * vl`` on are zero
   * - 0x33
     - ``CVTBF``
     - FP32 element ``e`` of ``vd`` is BF16 element ``e`` of ``vs1``
   * - 0x34
     - ``EXP2B``
     - BF16 element ``e`` of ``vd`` is ``exp2(vs1[e] * imm + row)`` rounded to BF16; bytes from ``2 * vl`` on are zero

Three operations depart from the rule above on the size of ``vd``. ``RMAX``, ``RSUM`` and ``RSUMB`` write the one register ``vd``, and ``n`` sizes only their source. ``EXP2B`` writes a group of ``ceil(n / 2)`` registers, because its BF16 result takes half the bytes of its FP32 source. For ``RSUMB`` the source elements are BF16, so ``vl > n * RB / 2`` is illegal in place of the FP32 limit.

Numerics
--------

FP32 and BF16 follow IEEE 754 binary32 and its 16-bit truncation, with these exceptions, which apply to every operation in the block:

- Subnormal inputs are read as zero of the same sign.
- A result is rounded to nearest even as if the exponent range were unbounded. A rounded result below ``2^-126`` in magnitude is flushed to zero of the same sign, and one above the largest finite value becomes infinity.
- Every NaN result is the canonical NaN, 0x7FC00000 in FP32 and 0x7FC0 in BF16.
- ``VMAX`` and ``RMAX`` return NaN if an input is NaN. The maximum of +0 and -0 is +0.

KV elements are converted to BF16 before they are multiplied. BF16 data is used as is. FP8 E4M3 (bias 7, subnormals, NaN at exponent and mantissa all ones, no infinity) converts exactly. INT8 is a two's complement integer and converts exactly.

QK
~~

For one head ``h`` and one element group ``g`` of a token, let ``E = GB / element_bytes`` be the elements of the group and ``P_i = q[h][d_i] * k[d_i]`` their products, where ``d_i = g * E + i``. A product is exact. If any operand of these products is infinite or NaN, the group sum is NaN. Otherwise, write each nonzero product as ``(-1)^s * M * 2^x``, where ``M = Mq * Mk`` is the product of the two 8-bit significands (hidden bit included) and ``x = eq + ek - 268`` from the biased exponents. Let ``X`` be the largest ``x`` of the nonzero products. Each product is aligned to ``X`` and truncated toward zero to 30 bits:

``A_i = (-1)^s * floor(M * 2^(x - X + 14))``

The group sum is the integer ``S = sum A_i``, converted once to FP32 as ``S * 2^(X - 14)``, with the rounding and flushing above. All products zero gives +0.

The token's dot product adds its ``N = 128 * element_bytes / GB`` group sums as a pairwise tree in group order, each addition rounded. Adjacent sums are added first and the results again in pairs until one value is left: ``G_0 + G_1`` for two groups, ``(G_0 + G_1) + (G_2 + G_3)`` for four, ``((G_0 + G_1) + (G_2 + G_3)) + ((G_4 + G_5) + (G_6 + G_7))`` for eight, and the same for sixteen. ``N`` is a power of two in every build and format:

.. list-table::
   :header-rows: 1

   * - Format
     - Large build
     - Small build
   * - INT8, FP8 E4M3
     - 2
     - 8
   * - BF16
     - 4
     - 16

In INT8 the tree's root is then multiplied by the K scale of the token, BF16 element ``so + j`` of ``vs3``, and rounded. A score that a mask clears is negative infinity in every format and is not multiplied by the K scale.

Quantization
~~~~~~~~~~~~

``QSCATTER`` forms each output byte from a BF16 element ``x`` and the multiplier ``qm``. Both are read with subnormals taken as zero of the same sign. The product ``p = x * qm`` is exact (a 16-bit significand with an exponent range wider than BF16), with the IEEE rules for zero, infinity and NaN, so infinity times zero is NaN. ``p`` is rounded once, to nearest with ties to even, into the destination format. It is never rounded to BF16 first.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Product ``p``
     - INT8
     - FP8 E4M3
   * - NaN
     - 0x00
     - 0x7F, whatever the signs of the operands
   * - ``+inf``, ``-inf``
     - 127 (0x7F), -127 (0x81)
     - 448 (0x7E), -448 (0xFE)
   * - finite
     - ``r = p`` rounded to an integer, then limited to -127..127
     - ``r = p`` rounded to 3 fraction bits with an unbounded exponent above and the E4M3 subnormal step of ``2^-9`` below ``2^-6``, then limited to -448..448
   * - zero, or a value that rounds to zero
     - 0x00
     - zero with the sign of ``p`` (0x00 or 0x80)

INT8 is written in two's complement, and -128 is never written. E4M3 is the format of Numerics (bias 7, no infinity). The sign of ``p`` is the exclusive or of the operands' signs, so ``-0 * 1.0``, a negative subnormal times 1.0 and ``-2^-11 * 1.0`` all give 0x80, as a float64 cast does. Some values at the edges, which the reference model and the format check must reproduce:

.. list-table::
   :header-rows: 1

   * - ``p``
     - INT8
     - FP8 E4M3
     - Counted
   * - 2.5, 2.75
     - 2, 3
     - 0x42 (2.5), 0x43 (2.75)
     - no
   * - 126.5, 127.5, -127.5
     - 126, 127, -127
     - 0x70 (128), 0x70, 0xF0
     - INT8 for 127.5 and -127.5
   * - 448, 464, 472
     - 127, 127, 127
     - 0x7E, 0x7E, 0x7E
     - INT8 for all, E4M3 only for 472
   * - ``2^-10``, ``1.5 * 2^-10``
     - 0, 0
     - 0x00, 0x01
     - no

An element saturates when its product is NaN or infinite, or when its rounded value ``r``, taken before the limit, exceeds 127 in magnitude for INT8 or 448 for E4M3. 464 rounds to 448 and does not saturate. The ``QSCATTER`` adds the number of its saturated elements among the first ``vl`` to ``CNT_QSAT`` when it commits (see Counters and targets).

Software that checks this with NumPy and ml-dtypes must form the product in float64, set subnormal inputs to zero first, map NaN products explicitly, and round INT8 values with ``rint`` before it limits and casts them. For E4M3 it limits the product to -448..448 before the cast, because values above 464 would otherwise become NaN.

Attention computed by the block from ``QSCATTER``-written tokens is also compared with float64 attention of the unquantized tokens. We take the relative L2 error of every head's output (the norm of the difference over the norm of the float64 output), with tokens whose elements have unit variance, queries that give scores of order one, and for INT8 a page scale of the page's largest magnitude divided by 127. It must stay within:

.. list-table::
   :header-rows: 1

   * - Format
     - Bound
   * - FP8 E4M3
     - ``2 * 2^-4 + 2^-7``, about 0.133
   * - INT8
     - ``2 * 2^-5 + 2^-7``, about 0.070

The bounds come from the step sizes. E4M3 keeps 3 fraction bits, so rounding moves a normal value by at most ``2^-4`` of itself. An INT8 step is 1/127 of the page's largest magnitude, and with that magnitude at most eight times the RMS of the page the half step is at most ``2^-5`` of the RMS. Rounding V moves the output by at most that fraction, and rounding K moves scores of order one by about the same fraction, which the softmax passes on to the output, hence the factor 2. The block's own BF16 arithmetic adds the ``2^-7`` that is allowed for BF16 KV.

PV
~~

For token ``j`` and head ``h`` the probability ``p`` is read from ``vs2``. In INT8 it is first multiplied by the V scale of the token, BF16 element ``so + j`` of ``vs3``, and rounded to FP32. Then for every dimension ``d``, ``acc[h][d] = acc[h][d] + p * v[d]``, with the product and the sum each rounded, tokens in order. The products are exact in every format unless they overflow or flush.

Rescale
~~~~~~~

The factor ``f`` of a head gives the integer ``k`` by these rules, in this order:

- NaN gives ``k = 0``.
- Zero and subnormal values give ``k = 0``.
- Infinity gives ``k = 255`` or ``k = -255``, by its sign.
- Any other value is truncated toward zero to an integer and clamped to -255 to 255. For example 3.7 gives 3, -0.5 gives 0 and -300.0 gives -255.

A NaN factor is thus a factor of 1, so a head whose running maximum went NaN keeps its accumulators and is not turned to NaN by the rescale. Its scores and probabilities are NaN already, and they reach the accumulators through ``PV``.

``acc * 2^k`` changes only the exponent. Zero, infinity and NaN are unchanged. A biased exponent that reaches 0 or below gives zero of the same sign, and one that reaches 255 or above gives infinity of the same sign.

Row reductions
~~~~~~~~~~~~~~

For row ``r``, let ``x_j = vs1[r + 8j]`` for the ``j`` with ``r + 8j < vl``. For ``RSUMB``, ``x_j`` is BF16 element ``r + 8j`` of ``vs1`` converted to FP32 as ``CVTBF`` does. ``RMAX`` starts from negative infinity. ``RSUM`` keeps four partial sums, each starting at +0: ``S_k`` adds the ``x_j`` with ``j mod 4 = k`` in increasing ``j``. The result is ``(S_0 + S_1) + (S_2 + S_3)``, every addition rounded.

exp2
~~~~

Let ``y`` be the rounded argument. NaN gives NaN. ``y >= 128`` gives +infinity and ``y < -126`` gives +0. Otherwise:

#. ``F = floor(y * 2^16)``, an exact integer; ``m_e = F >> 16`` (arithmetic), ``f = F & 0xffff``.
#. ``i = f >> 10``, ``r = f & 0x3ff``.
#. ``u = (r * 11629080) >> 16``, where 11629080 is ``round(ln 2 * 2^24)``.
#. ``v = (u * u) >> 25``.
#. ``p = 2^24 + u + v``.
#. ``m = (T[i] * p) >> 24``, limited to ``2^24 - 1``, where ``T[i] = round(2^(i/64) * 2^23)``, halves rounded up.
#. The result is the FP32 number with sign 0, biased exponent ``m_e + 127`` and mantissa ``m - 2^23``.

Reciprocal
~~~~~~~~~~

NaN gives NaN, zero gives infinity of the same sign and infinity gives zero of the same sign. Otherwise let ``x = (-1)^s * 2^(E - 127) * (1 + M / 2^23)``:

#. ``i = M >> 16``, ``r = M & 0xffff``.
#. ``w = (r * R[i]) >> 23``, where ``R[i] = round(2^24 / (1 + i / 128))``, halves rounded up.
#. ``q = (w * w) >> 24``.
#. ``y = (R[i] * (2^24 - w + q)) >> 24``.
#. If ``y >= 2^24`` the result has mantissa 0 and biased exponent ``254 - E``. Otherwise ``y`` is limited below to ``2^23``, and the result has mantissa ``y - 2^23`` and biased exponent ``253 - E``.
#. The sign is ``s``. A biased exponent of 0 or below gives zero of that sign.

Round up and conversions
~~~~~~~~~~~~~~~~~~~~~~~~

``CEIL`` rounds toward positive infinity. Infinity, zero and values of magnitude ``2^23`` or more are unchanged, NaN gives the canonical NaN, and a value between -1 and 0 gives -0.

``CVTFB`` rounds to nearest even to BF16. ``EXP2B`` is ``EXP2`` followed by the rounding of ``CVTFB``, so its result equals the two instructions in sequence. ``CVTBF`` is exact, except that a subnormal BF16 input gives zero of its sign and a NaN gives the canonical NaN.

Traps and restart
-----------------

.. list-table::
   :header-rows: 1

   * - Code
     - Cause
     - Kind
     - Information word
   * - 1
     - illegal instruction
     - precise
     - 0
   * - 2
     - block-table fault
     - precise
     - the lowest faulting logical block
   * - 3
     - bounds
     - precise
     - ``t0``, or ``t`` of a ``CLAIM``
   * - 4
     - ring misalignment
     - precise
     - the ring number
   * - 5
     - AXI error response
     - imprecise
     - the address of the burst or line
   * - 6
     - no free frame
     - precise
     - the logical block of the ``CLAIM``
   * - 7
     - count error
     - precise
     - the logical block of the ``CLAIM``

Each context numbers the words it accepts, from 0 after reset. A precise trap is taken when the trapping instruction is its context's oldest. Nothing of it or of any younger instruction changes architectural state. Every uncommitted instruction of the context is discarded, the words in its command queue are discarded, the context's trap record is written with the trapping instruction's number and the interrupt is raised. The context then discards every new word until software writes its bit in ``RESUME``, and the next word it accepts gets the trapping instruction's number, so software restarts by resending from there.

An AXI error response on a read or a write is reported when the response arrives, whether or not the instruction has committed. The context stops committing, its uncommitted instructions are discarded as for a precise trap, and the record holds the number of its oldest uncommitted instruction with the imprecise flag set. Registers and configuration are restored as for a precise trap, but the lane state is not: a ``QLOAD``, ``PV``, ``RESCALE`` or ``ACCCLR`` that had started may have changed the query or accumulators, so software reloads them before it restarts. A record is kept until resume. A second trap of a trapped context is not recorded.

A ``PV`` or ``RESCALE`` changes the accumulators over several cycles, and an imprecise bus error can stop it part way. Some accumulators then hold the updated value and others the old one, and the record's instruction number may be older than the ``PV`` or ``RESCALE``, equal to it or younger. Software cannot tell how far the instruction got, so restarting from the record's number would add some tokens twice. After an imprecise record of a context that had a ``PV`` or ``RESCALE`` in flight, software must:

- treat the accumulators and the query image of that context as undefined,
- find the failing address from the information word and repair the memory or the table,
- resume the context, reload the query with ``QLOAD``, clear the accumulators with ``ACCCLR`` and recompute the output from the first KV block of the sequence, with the running maximum and sum reset.

Registers written by committed instructions keep their values, except the bytes of the beat that carried the error. After an imprecise record, every architectural register that an instruction at or after the record's number names as a destination is undefined, because the mapping of such an instruction may already be committed while its result was discarded. The register then reads as written, with any contents. Software that restarts from the record's number must first write each such register that the restarted instructions read before they write it. A precise trap leaves every register defined.

Registers
---------

The APB4 slave decodes a 16-bit byte address. Every register is 32 bits wide, accesses are single words, and ``PSTRB`` is ignored. An access to an address that is not listed reads zero, ignores writes and answers ``PSLVERR`` high. The addresses of contexts that the build lacks (``CAPS``, ``TRAP``, ``CNT_COMMITS`` and ``CLAIM_RESULT`` of contexts 2 and 3 in the small build) are not listed, and the ``CTX_STATUS`` bytes of those contexts read zero. Counters are 64 bits, low word first. A read of a counter's low word latches its high word for the access that follows it, so that the pair reads one value. A high-word read after any other access returns the live high word.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields
     - Reset
   * - 0x0000
     - ``ID``
     - RO
     - 31:8 0x454c4b, 7:4 contexts, 3:0 build (0 large, 1 small)
     - as built
   * - 0x0004
     - ``CTRL``
     - RW
     - 0 counter clear (write 1, reads 0)
     - 0
   * - 0x0008
     - ``IRQ_STATUS``
     - RO
     - bit ``c``: context ``c`` holds a trap record
     - 0
   * - 0x000c
     - ``IRQ_ENABLE``
     - RW
     - 3:0 (1:0 small), bit ``c``: context ``c`` may raise ``irq_o``, higher bits read zero
     - 0xf (0x3 small)
   * - 0x0010
     - ``RESUME``
     - WO
     - bit ``c``: clear context ``c``'s record and accept its words again, no effect for a context that holds no record
     - 0
   * - 0x0014
     - ``XLATE_INV``
     - WO
     - 7:0 sequence id; the write invalidates the sequence's translations
     - 0
   * - 0x0018
     - ``RET_IDLE``
     - RW
     - idle cycles before retention is requested; 0 never requests it
     - 1024
   * - 0x001c
     - ``CTX_STATUS``
     - RO
     - byte ``c``: 0 trapped, 1 command queue empty, 2 no uncommitted instruction
     - per state
   * - 0x0020 + 4c
     - ``CAPS[c]``
     - RW
     - 7:0 reorder-buffer entries, 15:8 entries of each issue queue, 23:16 registers renamed and not yet committed, 31:24 store-data entries, each within the range below
     - 48, 12, 16 (8 small), 8
   * - 0x0030
     - ``RET_WAKE``
     - RW
     - 15:0 cycles for which the register file is not accessed after retention ends, 0 to 65535
     - 32
   * - 0x0040 + 16c
     - ``TRAP[c]``
     - RO
     - +0: 2:0 cause, 8 imprecise, 31 valid; +4: instruction number; +8: information 31:0; +12: information 39:32
     - 0
   * - 0x0100
     - ``CNT_CYCLES``
     - RO
     - cycles out of reset
     - 0
   * - 0x0108
     - ``CNT_RBEATS``
     - RO
     - R beats accepted for read tags
     - 0
   * - 0x0110
     - ``CNT_RBUSY``
     - RO
     - cycles with ``RVALID`` high
     - 0
   * - 0x0118
     - ``CNT_MACS``
     - RO
     - multiply-accumulates performed by QK and PV
     - 0
   * - 0x0120
     - ``CNT_VRF_RD``
     - RO
     - register-file element-group reads
     - 0
   * - 0x0128
     - ``CNT_WALKS``
     - RO
     - block-table walks issued
     - 0
   * - 0x0130
     - ``CNT_XL_STALL``
     - RO
     - cycles a gather waited for a walk
     - 0
   * - 0x0138
     - ``CNT_TAGS_USED``
     - RO
     - read tags in use, summed over cycles
     - 0
   * - 0x0140 + 8c
     - ``CNT_COMMITS[c]``
     - RO
     - instructions committed by context ``c``
     - 0
   * - 0x0160
     - ``CNT_MAC_BUSY``
     - RO
     - cycles in which the MAC array started a KV or lane-state beat
     - 0
   * - 0x0168
     - ``CNT_ALU_BUSY``
     - RO
     - cycles in which the ALU issued a lane beat
     - 0
   * - 0x0170
     - ``CNT_MAC_WAIT``
     - RO
     - cycles in which a MAC stream slot held an instruction whose next group was not written
     - 0
   * - 0x0178
     - ``CNT_ALU_WAIT``
     - RO
     - cycles in which an ALU stream slot waited on a group that was not written
     - 0
   * - 0x0180 + 8k
     - ``CNT_CLASS[k]``
     - RO
     - R beats of QoS class ``k``
     - 0
   * - 0x01c0
     - ``CNT_STALL_ROB``
     - RO
     - decode stall cycles for want of reorder-buffer room
     - 0
   * - 0x01c8
     - ``CNT_STALL_PREG``
     - RO
     - decode stall cycles for want of registers
     - 0
   * - 0x01d0
     - ``CNT_STALL_IQ``
     - RO
     - decode stall cycles for want of issue-queue room
     - 0
   * - 0x01d8
     - ``CNT_KV_CONFLICT``
     - RO
     - cycles in which the MAC array's KV read was not granted
     - 0
   * - 0x01e0
     - ``CNT_QSAT``
     - RO
     - saturated elements of committed ``QSCATTER`` instructions
     - 0
   * - 0x01e8
     - ``CNT_COPIES``
     - RO
     - committed ``CLAIM`` instructions that copied a frame
     - 0
   * - 0x0200
     - ``CLAIM_CTRL``
     - RW
     - 0 hold, 1 busy (read only): see Shared pages
     - 0
   * - 0x0208
     - ``COUNT_BASE_LO``
     - RW
     - 31:6 byte address bits 31:6 of the count table, 5:0 read zero
     - 0
   * - 0x020c
     - ``COUNT_BASE_HI``
     - RW
     - 7:0 byte address bits 39:32 of the count table
     - 0
   * - 0x0210
     - ``FREE_BASE_LO``
     - RW
     - 31:6 byte address bits 31:6 of the free ring, 5:0 read zero
     - 0
   * - 0x0214
     - ``FREE_BASE_HI``
     - RW
     - 7:0 byte address bits 39:32 of the free ring
     - 0
   * - 0x0218
     - ``FREE_SIZE``
     - RW
     - 23:0 words in the free ring
     - 0
   * - 0x021c
     - ``FREE_HEAD``
     - RW
     - 23:0 next word the block takes
     - 0
   * - 0x0220
     - ``FREE_TAIL``
     - RW
     - 23:0 next word software fills
     - 0
   * - 0x0240 + 8c
     - ``CLAIM_RESULT[c]``
     - RO
     - +0: 27:0 frame, 30 copied, 31 valid; +4: instruction number of the ``CLAIM``
     - 0
   * - 0x0400 to 0x13ff
     - QoS scheduler
     - RW
     - see Memory QoS
     - see there

Each ``CAPS`` field limits what one context may hold of a shared pool. A context needs four free entries of every other pool before its next word is decoded, and room for the registers that the word writes (see Register room). A word writes at most four registers, so a field below 4 could stop the context for good. A write is therefore clamped field by field into the range below, without ``PSLVERR``, and the register reads back the clamped value.

.. list-table::
   :header-rows: 1

   * - Field
     - Range, large
     - Range, small
   * - reorder-buffer entries
     - 4 to 64
     - 4 to 64
   * - entries of each issue queue
     - 4 to 16
     - 4 to 16
   * - registers renamed and not yet committed
     - 4 to 32
     - 4 to 16
   * - store-data entries
     - 4 to 16
     - 4 to 16

Register room
~~~~~~~~~~~~~

Decode takes a context's next word only when the context can get as many free physical registers as the word writes. The count is given by the opcode alone, as below, where ``n`` is the group size of the word.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Registers
     - Opcodes
   * - none
     - ``QLOAD``, ``PV``, ``RESCALE``, ``ACCCLR``, ``SCATTER``, ``QSCATTER``, ``FENCE``, ``CLAIM``, every configuration instruction and every opcode that is not listed
   * - 1
     - ``QK``, ``SGATHER``, ``RMAX``, ``RSUM``, ``RSUMB``
   * - ``n``
     - ``GATHER``, ``LOAD``, ``ACCRD``, ``VADD``, ``VMUL``, ``VMAX``, ``VADDR``, ``VMULR``, ``VMAXR``, ``VADDI``, ``VMULI``, ``VMAXI``, ``EXP2``, ``RECIP``, ``CEIL``, ``VMOV``, ``CVTFB``, ``CVTBF``
   * - ``(n + 1) / 2``, rounded down
     - ``EXP2B``

A word that traps at decode is counted by its opcode in the same way, although it writes nothing. A word that writes ``k`` registers needs ``k`` free registers and room under the renamed-register field of its ``CAPS``: the registers its context has renamed and not yet committed, plus ``k``, must not exceed the field. A word that writes none never waits for registers.

Registers come free when their last use has ended, which is described under Register release below. Words that write one register could take every register as it comes free and hold back a word of another context that needs four. To avoid this, contexts that wait for registers queue in a line, and the context at its head holds a claim on the registers that come free.

- A context is waiting for registers in a cycle in which its next word writes at least one register, the context is not trapped and not being flushed, it has room in every other pool and under its register cap, and decode still cannot take the word, either for lack of free registers or because another context holds the claim.
- A context joins the back of the line in the cycle after it first waits. Contexts that join in the same cycle are placed in the order of their context numbers.
- It stays in line until decode takes its word, or until it stops meeting one of the conditions other than the lack of registers and the claim. That happens when the context is flushed (a precise trap or an imprecise bus error flushes it), when it loses room in another pool, or when its cap no longer has room for the word. It leaves the line in the cycle after. If it waits again later, it joins at the back.
- The context at the head of the line holds the claim. While a claim is held, decode takes no word that writes registers from any other context. Words that write none are taken from every context as usual.
- When the holder leaves the line, the claim passes to the next context in line in the same cycle.

While a context is in line, the other contexts together take at most ``4 * N`` registers, where ``N`` is the number of contexts (16 in the large build, 8 in the small). A word that writes ``k`` registers therefore gets them no later than when ``4 * N + k`` registers have come free after its context joined the line, as long as the context stays in line. Once its context holds the claim and the registers are free, the word is among the next ``N`` words that decode takes. A register that comes free can be taken from the third cycle after the last of the events that release it (see Register release), and one cycle later where that event is the completion of its last reader. Note that the bound depends on the other contexts committing. A claim held by a context that stays in line stops the register allocations of the others for as long as registers do not come free.

A cycle in which a word waits for another context's claim counts in ``CNT_STALL_PREG``, as one that waits for free registers or cap room does.

Register release
~~~~~~~~~~~~~~~~

An instruction's mapping is committed ahead of the instruction itself. From then on the committed map names the instruction's destinations, and the registers they replace wait only for their last readers and writer. A physical register comes free when all of these hold:

- the mapping that replaced it has been committed, or the instruction that took it was discarded before its own mapping was committed,
- every instruction that names it as a source has completed or been discarded,
- the instruction that took it has committed or been discarded,
- no burst targets it (see Memory ordering).

The mapping of an instruction is committed in program order within its context, once the instruction and every older instruction of the context are past their trap points.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Instruction
     - Past its trap point
   * - MAC and ALU instructions
     - when the instruction enters its stream slot
   * - ``GATHER``, ``SGATHER``, ``LOAD``
     - at completion without a trap
   * - every other instruction
     - at completion without a trap, or at acceptance for one that completes there

The commit itself is unchanged. An instruction commits at its completion and in program order, and ``CNT_COMMITS``, ``CTX_STATUS``, the idle and Q-channel conditions and the lane-clock rule of Power and quiescence see only that commit, so work whose mapping is committed still counts as uncommitted work while it runs. The renamed-register field of ``CAPS`` also counts a register until its instruction commits.

Of the architecture's mechanisms for register room, the design uses all three: decode asks for the registers a word writes, the line and its claim keep multi-register words from starvation, and registers are released early as above. The first two alone left decode waiting for registers in about 0.73 of the cycles of the read-bandwidth run (``make top-large-attn_perf``), because registers whose readers had finished waited behind the oldest ``QK`` or ``PV`` of their context.

Counters and targets
~~~~~~~~~~~~~~~~~~~~

Every counter counts from reset (the cycles after the 2nd edge, see Reset) or from the last write of ``CTRL`` bit 0. Events in the cycle of that write are not counted. An event is seen in its counter from the second cycle after it, and a register-file read for ``CNT_VRF_RD`` from the third. ``CNT_RBEATS`` and ``CNT_CLASS[k]`` take an R beat as an event of the third cycle after its handshake, and ``CNT_RBUSY`` takes ``RVALID`` as an event of the next cycle. The events are exact for the counters below, and the others depend on the microarchitecture and are only compared against targets or used to explain a miss.

- ``CNT_RBEATS`` counts R handshakes with ``RID`` below the number of read tags, including beats that are discarded. ``CNT_CLASS[k]`` counts the same beats by the class of their burst.
- ``CNT_RBUSY`` counts cycles with ``RVALID`` high, for any ``RID``, so beats of walks and claim reads count as well.
- ``CNT_MACS`` grows by ``1024 * T`` for every ``QK`` and ``PV``, where ``T`` is the token capacity of the KV group. A ``QK`` or ``PV`` that a flush discards adds the multiply-accumulates of the element groups it had multiplied, from 0 to ``1024 * T``.
- ``CNT_COMMITS[c]`` counts committed instructions of context ``c``, configuration instructions included and discarded words excluded.
- ``CNT_QSAT`` grows by the saturated elements of each ``QSCATTER`` (see Quantization), counted as an event of the cycle after the commit. A ``QSCATTER`` that is discarded counts nothing, and one restarted after a trap counts once, when it commits. A commit in the cycle just before a write of ``CTRL`` bit 0 is therefore not counted, and one in the cycle of the write is.
- ``CNT_COPIES`` counts each ``CLAIM`` that copied a frame as an event of the cycle after its commit, in the same way as ``CNT_QSAT``. A discarded ``CLAIM`` counts nothing, even when its copy was written.
- ``CNT_KV_CONFLICT`` must stay 0, because the ALU never reads a bank that the MAC array's KV read uses in the same cycle.

Of the others, ``CNT_TAGS_USED / CNT_CYCLES`` is the mean number of read tags in use. The three decode stall counters count cycles in which no word left decode while a context with a word ready to decode lacked room in that pool. A cycle with more than one cause counts in each of them.

The read-busy target is measured as ``CNT_RBEATS / CNT_CYCLES``. The testbench clears the counters when every context has its first gather word accepted, and reads both counters once the last data beat of the run has arrived. It must reach 0.90 in the run defined by the requirements (decode attention over 4,096 INT8 tokens per context, four contexts, randomly permuted block tables, read latency uniform over 100 to 250 cycles). The register-read target is ``CNT_VRF_RD / CNT_MACS``, taken over the same window, and must not exceed 1/8.

Memory interface
----------------

The block is one AXI4 master. Reads are data bursts of gathers and loads, block-table walks and the line reads of ``CLAIM``. Writes carry store lines of the scatter unit and the line writes of ``CLAIM``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Reads
     - Writes
   * - ID
     - read tag (0 to tags - 1) for data, ``WALK_ID_BASE + w`` for walk ``w`` (0 to 3), where ``WALK_ID_BASE`` equals the number of tags (64, or 16 in the small build), and ``WALK_ID_BASE + 4 + k`` for claim read slot ``k`` (0 to 3)
     - combining line (0 to 7), 8 for claim writes
   * - LEN
     - 0 to 3 for data, ``64 / GB - 1`` for walks and claim reads
     - ``64 / GB - 1``
   * - SIZE, BURST
     - ``log2(GB)``, INCR
     - ``log2(GB)``, INCR
   * - LOCK, CACHE, PROT
     - 0, 0b0011, 0b000
     - 0, 0b0011, 0b000
   * - QOS
     - class of the context, 15 for walks and claim reads
     - class of the store that opened the line, 15 for claim writes

Read rules:

- A data burst carries at most one register and never crosses a page boundary, a 4 KiB boundary or the boundary between two destination registers. Its beats fill consecutive element groups of one register.
- A walk reads one 64-byte aligned line of a block table.
- An ``ARID`` is not reused before the last beat of its previous burst has been received, so the IDs of outstanding reads are distinct.
- The AR channel is registered, so a request stays unchanged while ``ARVALID`` is high and ``ARREADY`` low, and a new request enters it in the cycle the previous one is accepted.
- ``RREADY`` is high in every cycle out of reset. Beats of different IDs may interleave in any way.
- A data beat with ``SLVERR`` or ``DECERR`` raises the imprecise bus error of the context that owns the tag, with the burst address as information. The bytes of that beat in the register are undefined. An error on a beat of a discarded tag is ignored.
- A walk error raises no bus error. The gathers that need an entry of that line take a block-table fault.

Write rules:

- Every write is one 64-byte aligned line. ``WSTRB`` marks exactly the bytes stored into the line, and a beat without such bytes has a zero strobe. A line holds bytes of one context only.
- A line is written once it is full. A partial line is written when a gather burst hits it, when the next store of its ring starts another line, when a store finds no free line, when a ``FENCE`` of its context is waiting, when another ring or context takes a line of its address, on a quiescence request, or after 64 cycles in which no store joined it.
- The block never has two writes of one line address outstanding (AW sent and B not yet received).
- ``BREADY`` is high in every cycle out of reset.
- ``SLVERR`` or ``DECERR`` on B raises the imprecise bus error of the context that owns the line, with the line address as information.
- Claim writes are 64-byte lines too. They are not combined with store lines and are not checked against them, and the software rules of Shared pages keep their addresses apart from every store.

Addresses are computed modulo 2^40.

Block table
~~~~~~~~~~~

The entry of logical block ``b`` is the 64-bit little-endian word at byte ``64 * base + 8 * b``, where ``base`` is the block-table base of ``CFG_SEQ``.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 27:0
     - frame number
   * - 30:28
     - ignored
   * - 31
     - valid
   * - 47:32
     - K scale, BF16
   * - 63:48
     - V scale, BF16

Translations are shared by every context that names the same sequence id, so contexts that name one sequence id must give it one block-table base. The block never writes a block table and does not see writes to one, so software writes ``XLATE_INV`` after it changes a table. The translator reads only lines that hold at least one entry of the sequence, so memory past the line of the last entry need not answer.

A gather whose word is accepted after the ``XLATE_INV`` access has completed uses only entries read from memory after that access. A gather accepted earlier may use old or new entries, block by block, and bursts that were translated before the invalidate keep their addresses.

Block-table translator
~~~~~~~~~~~~~~~~~~~~~~

The translator caches 64 block-table entries. Each entry holds its own sequence id, logical block, valid bit, frame number, K and V scales and a fault flag, and any entry can hold any tag. Two entries never hold the same tag.

Lookups
^^^^^^^

The gather unit can look up one block every cycle. The translator registers the request and compares it with all 64 tags in the next cycle, and the response comes in that cycle with one of three results:

.. list-table::
   :header-rows: 1

   * - Result
     - When
     - Carries
   * - ``XL_HIT``
     - the entry is cached and was valid in memory
     - frame, K scale, V scale
   * - ``XL_FAULT``
     - the entry is cached as a fault, because it was invalid in memory or the walk that read it got an error response
     - nothing
   * - ``XL_MISS``
     - the entry is not cached
     - walk number

Besides the context, sequence id, table base and block, every lookup carries two fields for the pins (see Replacement):

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``gather``
     - 4
     - Gather number. The gather unit gives a gather its number when it takes the gather in, and the gather keeps it through parking and every retry until it leaves the unit. Two gathers in the unit never hold the same number.
   * - ``first``
     - 1
     - Set on the first lookup of a pass of the gather, the first pass and every retry alike.

The lookups of one pass go in block order from the gather's first block. They may be any number of cycles apart, with lookups of other gathers between them.

A gather that misses is parked and looks up the same blocks again after ``walk_done`` names its walk. The walk named by a miss is chosen in this order:

1. a walk of the same table line that is in flight, not cancelled by an invalidate and not finishing in this cycle, which the lookup joins,
2. the lowest-numbered free walk of the four, which starts a walk of the line,
3. with all four busy, the oldest walk that has not finished, and no walk is started. The retry after its done then finds a free walk.

``walk_done`` of a walk comes at least one cycle after every response that names the walk, so the gather never sees a done in the cycle of the miss it belongs to. A walk number is not reused before its done.

Walks
^^^^^

A walk of the line holding block ``b`` of a table with base ``base`` reads one 64-byte line at byte address ``64 * (base + (b >> 3))``, with one AR of ``64 / GB`` beats and ``ARID = WALK_ID_BASE + w``. Walks go to the scheduler in the order they start.

After the last R beat the walk installs the entries of the line, one a cycle in order of their position in the line, each into its own cache entry. An entry goes in if it is valid in memory and its block is not past the last block of the sequence, or if a miss that named the walk asked for it. An entry that was asked for and is invalid in memory goes in as a fault. If any beat of the walk had a response other than OKAY, only the entries that were asked for go in, all as faults. An entry whose tag is already cached is written in place. When several walks have their data, they install one at a time, the lowest-numbered first.

``walk_done`` is high for one cycle, two cycles after the last entry of the walk went in, and a lookup taken in that cycle or later sees every entry of the walk. A walk that installs nothing pulses ``walk_done`` at least three cycles after its last beat.

When a lookup hits an entry for the first time after its install, the translator also starts a walk of the next line of the same table (line ``(b >> 3) + 1``), if that line holds an entry of the gather's sequence, no entry of it is cached, it is not being walked, and at least two walks are free. The last entry is that of block ``(len - 1) >> 4``, where ``len`` is the sequence length of the gather that looked up. A prefetch therefore never takes the last free walk from a demand miss, and never reads past the last entry. Because no miss has asked for any of its entries, a prefetch that gets an error response installs nothing, unless a lookup joined it before its install. A gather that later needs the line walks it itself and sees the error then.

Replacement
^^^^^^^^^^^

An entry that is not valid is taken first, the lowest-numbered first. Otherwise the install takes a victim among the entries that are not pinned, were not hit in this or the previous cycle, and were not installed by the same walk. Entries that have been hit since their install go before entries that have not, and within each group the entry with the largest age goes first, then the lowest-numbered. Every entry has an age from 0 to 7. It is set to 0 by a hit and by an install, and every 16th lookup after reset adds one to every other entry's age, up to 7.

A pin keeps an entry for a gather that waits on a walk. Every gather number has one pin record, and a miss of the gather writes it. The record pins:

- the entry the miss is on, once the walk that the miss joined or started has installed it,
- the entry hit by the previous lookup of the same pass of the gather (the block before), unless that entry has since been invalidated or taken by an install,
- the entry hit by the next lookup of the same pass of the gather (the block after), if the record holds no entry of the block before.

A miss whose previous lookup in the same pass of its gather did not hit pins nothing, because the gather stopped at the earlier block. A miss that writes the record drops whatever the record still pinned for an earlier pass of the gather.

The pins of a gather are released by a lookup with its gather number and the last pinned block that is taken in the cycle of ``walk_done`` of the named walk or later, by the gather's next miss that writes the record, by an invalidate of the sequence and by a flush of the context. The gather unit retries only after that done, so the pins are released by the retry of the gather they protect. Lookups of other gathers never release them, whether those gathers belong to the same context or to another, and no parked gather loses a pinned entry before its retry. A pinned entry is never replaced.

The translator holds 16 records of two entries each, so at most 32 entries are pinned and an install always finds a victim. The gather unit gives out at most eight gather numbers at once, one for each of its four translation slots and four parking slots, so at most eight gathers hold pins, parked or waiting in a translation slot for their walk.

Invalidate
^^^^^^^^^^

``XLATE_INV`` with sequence id ``s`` removes every cached entry of ``s`` in one cycle. Every walk of ``s`` in flight, including one that is installing, is cancelled. It still completes on AXI and still pulses ``walk_done``, but installs nothing more, so the gathers waiting on it look up again and walk again. A walk of ``s`` whose last beat comes in the cycle of the invalidate installs nothing. A lookup taken in the cycle of the invalidate or later is ordered after it, and a lookup taken earlier is ordered before it, even where its walk starts after the invalidate.

Software must invalidate a sequence after any change to its block table, including entries appended past the old end, and after a block-table fault before it resumes the context. An entry cached as a fault, from an invalid entry or a walk that got an error response, faults again until it is invalidated. The next-line fetch may already have cached entries of the table that were read before the change.

Counters
^^^^^^^^

``CNT_WALKS`` counts walk requests accepted on AR, demand walks and next-line fetches alike, including walks that were cancelled. Claim reads are not walks and are not counted.

Shared pages
------------

Sequences that share a prompt prefix, such as the beams of one prompt, map the same frames in their block tables. Every frame has a 16-bit reference count, the number of block-table entries that map it, in a count table in memory. The count of frame ``f`` is the little-endian half-word at byte ``COUNT_BASE + 2 * f``. Frames that no sequence maps wait in a free ring of 32-bit words at ``FREE_BASE``, whose bits 27:0 are a frame number and 31:28 are ignored. Software fills the ring at ``FREE_TAIL``, and the block takes frames at ``FREE_HEAD``. The ring is empty when the two are equal, so it holds at most ``FREE_SIZE - 1`` frames. The block advances ``FREE_HEAD`` by one and to 0 after ``FREE_SIZE - 1``.

Before a context writes into a block whose frame may be shared, it issues ``CLAIM`` with a token ``t`` of the block. The block makes block ``b = t >> 4`` of the context's sequence private in these steps:

1. If ``t`` is not below the sequence length, the ``CLAIM`` traps with bounds (information ``t``) before any access.
2. It reads the line of the block table that holds entry ``b``. If the entry is not valid, or a beat of this read has an error response, it traps with a block-table fault (information ``b``).
3. It reads the line of the count table that holds the count of the entry's frame ``f``. A count of 0 traps with a count error (cause 7, information ``b``). A count of 1 ends the ``CLAIM`` here, with nothing written.
4. If the free ring is empty, it traps with no free frame (cause 6, information ``b``). Otherwise it reads the word at ``FREE_BASE + 4 * FREE_HEAD``, which names the new frame ``g``.
5. It copies the ``2^page_shift`` bytes of frame ``f`` to frame ``g`` in 64-byte line reads and writes, lowest line first, and waits for the B response of every line.
6. It writes the count of ``g`` as 1, writes entry ``b`` with frame ``g`` and every other field unchanged, and writes the count of ``f`` as its value less one, in this order and each after the B response of the one before. ``FREE_HEAD`` advances in the cycle in which the B response of the first of these writes arrives.
7. It removes every cached translation of the sequence id, exactly as a ``XLATE_INV`` write does, and completes.

The sequence id, length, table base and ``page_shift`` are those in force for the ``CLAIM`` in its context. A ``page_shift`` below 7, as under the reset geometry, copies one line. The writes of step 6 carry only the bytes of the count or the entry in ``WSTRB``, and the copy writes carry all 64. ``CLAIM_RESULT[c]`` is written in the cycle after the ``CLAIM`` commits, with the frame that the block maps from then on (``f`` after step 3, ``g`` after step 7), the copied bit and the ``CLAIM``'s instruction number. It keeps that value until the next ``CLAIM`` of the context commits. Software reads it once the ``CLAIM`` has committed and compares the instruction number with that of its own ``CLAIM``, and then points a ring at the frame for its ``SCATTER`` or ``QSCATTER``.

Order
~~~~~

A ``CLAIM`` starts when every older instruction of its context has committed, no committed store of the context is left to merge, no line of the context is busy and no read of the context is queued or in flight. ``CLAIM_CTRL`` bit 0 (hold) must also be 0, and no other ``CLAIM`` may be running, because the block has one claim engine. It counts as a store for the rule that younger gathers wait for older stores, and younger stores reach memory after it, since stores enter the combining lines at commit. Every younger access of the context therefore uses the new entry and finds the copied bytes.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - ``CLAIM`` of two contexts on blocks that map one frame
     - They run one after the other, in an order that is free. The first copies the frame. The second reads the count that the first wrote, and copies again only if the count is still above 1.
   * - Several contexts wait with a ``CLAIM`` that can start
     - The engine takes them round-robin, starting from the context after the one it served last.
   * - Gathers of another sequence that maps ``f``
     - Unaffected, since ``f`` is only read.
   * - Gathers of another context with the same sequence id
     - One accepted after the ``CLAIM`` has committed uses the new entry. One accepted earlier may use the old frame or the new one, block by block.
   * - ``CLAIM`` and a younger ``FENCE`` or ``CLAIM`` of the context
     - Program order. The younger one waits in issue, so it holds no port that other contexts need.
   * - An APB write of ``FREE_TAIL`` or ``CLAIM_CTRL`` while a ``CLAIM`` runs
     - The engine sees the new value from the cycle after the access completes.

A ``CLAIM`` can trap after it has been dispatched, so younger instructions of its context that change lane state (``QLOAD``, ``PV``, ``RESCALE``, ``ACCCLR``) do not start before it has completed, as for a gather.

Errors and reset
~~~~~~~~~~~~~~~~

An error response on the count read, the free-ring read, a copy read or write, or a write of step 6 raises the imprecise bus error of the context with the line address, as for any other access. Step 2 is the exception and traps precisely with a block-table fault. A flush of the context discards the ``CLAIM`` at whatever step it has reached, whether the flush comes from the ``CLAIM``'s own error or from an older access whose error response arrives after the ``CLAIM`` has started. The engine then issues nothing more, waits for its outstanding responses and ignores their errors. It still removes the sequence's translations if it had issued a write of step 6, and a discarded ``CLAIM`` never writes ``CLAIM_RESULT``.

Once the first write of step 6 is issued, ``FREE_HEAD`` advances when its B response arrives, whatever the response and even after a flush. A ``CLAIM`` that ends before that leaves every count, entry and ``FREE_HEAD`` as they were, and the bytes of ``g`` undefined. One that ends after it may leave ``g`` out of the ring with its count written and the entry unchanged, or the count of ``f`` one too high. A frame is never left mapped twice with a count of 1, and a ``CLAIM`` restarted from the trap record finds either ``f`` with its count or ``g`` with count 1.

A reset in the middle of a ``CLAIM`` leaves in memory whatever it has written. The claim registers return to 0, and software rebuilds the free ring from its own records before the next ``CLAIM``.

Rules for software
~~~~~~~~~~~~~~~~~~

- Software writes the count table, a block table, ``COUNT_BASE``, ``FREE_BASE``, ``FREE_SIZE`` and ``FREE_HEAD`` only while hold is 1 and ``CLAIM_CTRL`` bit 1 (busy) reads 0. Busy is high while the engine serves a ``CLAIM`` or waits for the responses of a discarded one. ``FREE_TAIL`` may be written at any time. A ``CLAIM`` that could start waits while hold is 1.
- Frames in the free ring have count 0 and no mapping. Software writes a ring word and waits until that write has completed before it moves ``FREE_TAIL`` past it. A write of ``FREE_HEAD`` or ``FREE_TAIL`` with a value not below ``FREE_SIZE`` is ignored. Software that changes ``FREE_SIZE`` writes ``FREE_HEAD`` and ``FREE_TAIL`` after it, and the block's behavior is undefined while either is not below ``FREE_SIZE``.
- A frame is forked (its count raised) or freed only after every context that has written it or gathered from it has completed a ``FENCE`` and shows no uncommitted instruction in ``CTX_STATUS``. No store writes the count table, a block table, a frame in the free ring or a frame whose count is above 1.
- The copy covers ``2^page_shift`` bytes, so every byte that a sequence addresses through a frame lies inside it: ``max(k_off, v_off) * 4096`` plus the heads' span at ``head_shift`` must not exceed ``2^page_shift``. Every frame that the count table names is used with one ``page_shift``.
- Counts never exceed 65535.
- The engine moves one frame a ``CLAIM``, 64 bytes a read, with at most four reads in flight and at most one new read every 16 cycles. A ``CLAIM`` of a large frame keeps the engine for long, and every other ``CLAIM`` waits for it.

Memory ordering
---------------

Within a context, memory operations take effect as if performed one at a time in program order, with two exceptions that software can see. A gather commits before its data arrives, and the bytes of a committed store can reach memory late. Across contexts order is free. The cases below are those in which requests meet on one address or resource. "Older" and "younger" refer to instruction numbers of one context, and "gather" includes ``LOAD`` wherever reads are concerned.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Store, then a younger gather of the same bytes
     - The gather returns the store's bytes. Its burst is sent only after the B response of every write that carries those bytes. A partial combining line that the burst hits is closed and written at once.
   * - Gather, then a younger store to the same bytes
     - The gather never returns the younger store's bytes, although the gather commits before its reads are sent. A line is written only after the last beat of every older gather burst of its context that overlaps it. The block may wait for more reads of the context than these, but never for a burst that is itself waiting for a store line.
   * - Partial line ``L`` from store S1, a younger gather G that reads it, a still younger contiguous store S2
     - G's burst closes ``L`` to combining when it is generated, before G completes. ``L`` is written with S1's bytes, G reads after its B, and S2 opens a new line at the same address that is written after G's last beat. G returns S1's bytes and not S2's, and memory ends with both stores.
   * - Two stores of one context to the same bytes, on one ring or two
     - Memory ends with the younger store's bytes. Stores enter the combining lines at commit, in program order, and a line address has at most one write outstanding.
   * - Two gathers of one address, in one context or two
     - Free. With no store in between both return the same bytes.
   * - R beats of different tags
     - Free. Every beat reaches its own register group exactly once, or is dropped if its tag is discarded.
   * - Accesses of different contexts
     - Free, unless software orders them. ``FENCE`` orders only its own context. Software that passes data from context A to context B puts a ``FENCE`` after A's stores, waits until ``CTX_STATUS`` shows A with no uncommitted instruction, and only then sends B's gathers.
   * - ``FENCE`` and younger accesses
     - No younger gather, load or store of the context is sent on AXI before the fence has completed.
   * - Commit of a gather and its data
     - The data may arrive after commit. A younger reader of the register waits for it, and a younger writer of the same architectural register gets a new register. ``CTX_STATUS`` can show no uncommitted instruction while reads are outstanding, so software uses ``FENCE`` to wait for data.
   * - Flush of a context with tags outstanding
     - Beats of squashed gathers are dropped as they arrive. Bursts of squashed gathers still queued are removed and never granted, while those granted before the flush may still appear on AR. Bursts and tags of committed gathers always complete and their registers are written, even after a trap. Committed stores are always written, uncommitted ones never.
   * - Commit and flush of one context in the same cycle
     - The committing instruction counts as committed, and its bursts and stores are kept.
   * - ``XLATE_INV`` while gathers of the sequence are translating
     - As given under Block table.
   * - ``CLAIM`` and accesses of its own or other contexts
     - As given under Shared pages.
   * - Configuration instruction and younger instructions
     - Program order. Every younger instruction of the context sees the new value, bursts already queued keep their class, and older instructions never see it.
   * - APB write of ``CAPS`` or a QoS register while instructions run
     - Takes effect within two cycles for new allocations. Nothing already allocated is taken back.
   * - ``RESUME`` and a word offered in the same cycle
     - A word whose handshake falls before or in the cycle in which the ``RESUME`` access completes (``PREADY`` high) is dropped. The first word accepted after that cycle gets the trapping instruction's number.
   * - An unexpected response
     - An R beat or B response whose ID has no outstanding transaction is a protocol error of the fabric, and the block's behavior is undefined.

The outcomes above rely on the following rules. The protocol models showed each of them to be necessary, because removing any one gives a deadlock, lost data or a wrong result.

- Only committed bytes enter a combining line.
- A burst is compared with the store lines when it is generated, after every older store of its context has reached the lines and before its gather completes, and it closes every line it hits to combining. A store to the address of a closed line takes a new line.
- A line never waits for a burst that is itself waiting for a store line.
- If a burst waits for its lines after it has been queued, so that its gather can commit first, two more rules are needed. A line then waits only for bursts of gathers older than its youngest store, since a single busy level per context would include the waiting burst. And a burst waits only for the lines that held bytes when it was generated, its wait on a line ending with that line's B even if the line's entry is reused at once. A burst that waits before it is queued needs neither, because no younger store can commit while its gather waits.
- A flush removes or discards only bursts and tags whose committed bit is clear, never finding them by reorder-buffer entry. A burst granted in its gather's commit cycle gets the bit in that cycle.
- A discarded tag is freed only after its last beat has arrived.
- A register is freed only when no burst, queued or in flight, targets it, and a flush zeroes the queued count of the registers of squashed gathers.

Memory QoS
----------

The scheduler decides which queued burst goes on AR next. Block-table walks bypass it. ``QOS_MODE`` selects byte-metered credit-aware weighted fair queueing (0, after reset) or the two-level arbitration table with a high-priority limit (1).

Scheduler registers
~~~~~~~~~~~~~~~~~~~

Offsets are relative to ``0x0400``. Bits not listed read as zero and are ignored on write, and so are offsets not listed. A write takes effect from the cycle after the register bus delivers it.

.. list-table::
   :header-rows: 1
   :widths: 16 20 10 18 36

   * - Offset
     - Name
     - Bits
     - Reset
     - Meaning
   * - 0x000 + 4k
     - ``QOS_WEIGHT[k]``
     - 7:0
     - 1
     - weight of class ``k`` in byte-metered mode, 0 for service only when no weighted class is eligible
   * - 0x020 + 4k
     - ``QOS_QUOTA[k]``
     - 7:0
     - 64 (16 small)
     - read tags that class ``k`` may hold
   * - 0x040 + 4k
     - ``QOS_CREDIT[k]``
     - 15:0
     - 256 (64 small)
     - beats that class ``k`` may have in flight
   * - 0x060
     - ``QOS_HP_LIMIT``
     - 7:0
     - 0
     - high-priority limit in 4 KiB units, 0 none, 255 unlimited
   * - 0x064
     - ``QOS_MODE``
     - 0
     - 0
     - 0 byte-metered WFQ, 1 two-level table
   * - 0x100 + 4e
     - ``QOS_HIGH_TBL[e]``
     - 2:0, 15:8
     - 0
     - class and weight (64-byte units) of high-table entry ``e``
   * - 0x200 + 4e
     - ``QOS_LOW_TBL[e]``
     - 2:0, 15:8
     - 0
     - class and weight of low-table entry ``e``

Class queues and eligibility
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every burst waits in the queue of its class, which holds 16 bursts. ``class_free_o[k]`` is a register holding the free entries of queue ``k``, and it is zero while the block is in reset and in the first cycle after it. The issue unit hands a gather on only when the queue of its class can take 8 bursts for it and for every earlier gather of the class whose bursts are not all queued yet, so a class that is blocked never holds up the gathers of other classes. Bursts of one class leave in queue order.

A class is eligible in a cycle when all of the following hold at the start of the cycle:

- the burst at the head of its queue has not been removed by a flush,
- the read tags held by the class (granted and not yet freed) are fewer than ``QOS_QUOTA``,
- the beats in flight of the class (granted and not yet returned on R) plus the beats of the head burst are at most ``QOS_CREDIT``.

A class whose ``QOS_QUOTA`` is 0, or whose ``QOS_CREDIT`` is below the beats of its head burst, is never eligible, and its gathers wait until software raises the register. A tag or beat returned in a cycle counts from the next cycle.

While a pick of a class waits for its grant (see Pick and grant), the head burst of that class is the one being granted, and the class is judged on the burst behind it instead:

- that burst is queued and has not been removed by a flush,
- the read tags held by the class, plus one, are fewer than ``QOS_QUOTA``,
- the beats in flight of the class, plus the beats of the waiting burst and of that burst, are at most ``QOS_CREDIT``.

Its finish tag in byte-metered mode is then also taken with the beats of that burst. In the cycle in which that pick is cancelled, the class is judged on its head burst again, with the counters as they stand.

A flush of a context removes every queued burst of that context whose gather has not committed. A commit of a ``GATHER`` or ``LOAD`` in the same cycle counts first, so its bursts are kept. A removed burst is never granted, including in the flush cycle. Removed bursts leave the head of their queue one a cycle. Bursts of committed gathers are never removed.

Pick and grant
~~~~~~~~~~~~~~

A burst is picked in one cycle and granted in the next, and a burst can be picked and another granted in the same cycle. A pick is made in a cycle when all of the following hold:

- the block has been out of reset for more than one cycle,
- ``hold_i`` is low and ``tag_avail_i`` is high,
- the AR buffer has a free entry at the start of the cycle,
- the arbitration mode names a class,
- if an earlier pick is waiting for its grant, that pick is granted in this cycle, the AR buffer has two free entries at the start of the cycle, and the read tags held by all classes together are at least two fewer than the number of read tags (64 in the large build, 16 in the small).

The class is charged at the pick, with its finish tag in byte-metered mode and with its table bytes in table mode. In the next cycle the pick is granted if its burst is at the head of the queue and is not removed in that cycle, the class is within ``QOS_QUOTA`` and ``QOS_CREDIT`` for it as its counters stand at the start of that cycle, ``tag_avail_i`` is high, ``hold_i`` is low, the AR buffer has a free entry and no walk is offered. Otherwise the pick is cancelled. A cancelled pick gives its charge back and has no other effect, and no pick is made in the cycle of a cancel. A burst can therefore be granted in every cycle.

The read tags held by all classes are counted from grants and ``slot_ret``, since ``tag_avail_i`` tells of one free tag only. The count equals the busy tags of the read-tag unit.

A granted burst takes ``tag_free_id_i`` as its ``ARID`` and enters the AR buffer, which holds three entries and sends them in order. ``ARVALID`` is high while the buffer holds an entry, so a burst appears on AR from the cycle after its grant. ``walk_ready_o`` is high when the buffer has a free entry at the start of the cycle. A walk that is offered takes the free entry ahead of any grant and needs no tag or credit. Neither a grant nor ``walk_ready_o`` depends on ``ARREADY`` in the same cycle.

While ``hold_i`` is high nothing is picked or granted. Queued bursts, walks and AR are unaffected.

Byte-metered weighted fair queueing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We follow the minimum-bandwidth egress scheduler of "Providing QoS over Advanced Switching", section 3.3.2, in the credit-aware form of its section 5.4. Service is metered in beats, so a class is charged for bytes and not for requests. A class that is blocked on credit earns nothing while blocked.

Each class ``k`` has a stride ``s[k] = floor(65536 / w)`` for a weight ``w`` of 1 to 255, and ``s[k] = 65536`` for weight 0. The stride is looked up in a constant table when the weight is written. A burst of ``n`` beats costs ``n * s[k]``.

Classes of weight 0 are served only when no class with a non-zero weight is eligible, so the scheduler stays work-conserving. Among themselves they share as if each had weight 1. A class contends in a cycle when it is eligible and either has a non-zero weight or no class with a non-zero weight is eligible.

The scheduler keeps two virtual times, ``V`` for the classes with a non-zero weight and ``V0`` for those of weight 0, and for each class a start tag ``S[k]`` and a stale flag. ``V(k)`` below is the virtual time of the tier of class ``k``. All tags are 26-bit and all tag arithmetic is modulo 2^26. After reset ``V``, ``V0`` and every ``S[k]`` are zero and every class is stale.

In every cycle each eligible class has the finish tag

``F[k] = (stale[k] ? V(k) : S[k]) + n * s[k]``

for its head burst of ``n`` beats. ``F[a]`` precedes ``F[b]`` when ``F[a] - F[b]``, taken as a 26-bit two's complement number, is negative, or when it is zero and ``a < b``. The contending class whose finish tag precedes every other contender is picked whenever a pick can be made.

At the end of the cycle, in this order:

- if a pick is cancelled in the cycle, its class first gets back ``S[k] = (stale[k] ? V(k) : S[k])`` as it stood at the pick with the stale flag clear, and ``V`` and ``V0`` get back their values at the pick,
- a class whose weight is written from zero to non-zero or back sets its stale flag,
- the picked class sets ``S[k] = F[k]`` and clears its stale flag, and ``V(k)`` becomes that ``F[k]``,
- a class that was not eligible sets its stale flag and keeps ``S[k]``,
- an eligible class that was stale and not picked sets ``S[k]`` to ``V(k)`` and clears the flag.

A class that comes back from an empty queue, or from a lack of slot or fabric credit, is therefore stamped from the virtual time of its first eligible cycle, as if its burst had arrived then. ``V0`` moves only when a class of weight 0 is picked, so a class of weight 0 that waits behind the weighted classes neither gains nor loses against the others of its tier. A burst costs at most 2^18, so eligible finish tags lie within 2^18 of their virtual time and within a few costs of each other even right after a weight change, far inside the 2^25 that the modular comparison can order. While ``QOS_MODE`` is 1 every class is held stale and neither virtual time moves, so all classes restart from the same virtual time when the mode returns to 0. Weight and mode changes apply from the next cycle to bursts already queued, and no burst is lost or granted twice by them.

The unit testbench reproduces the single-switch case of "Providing QoS over Advanced Switching", section 5.5.1, with the weights set to the reserved fractions times 128 and the offered loads halved, and each class lands on its assigned share.

Two-level table
~~~~~~~~~~~~~~~

The table mode follows the InfiniBand virtual-lane arbitration table as summarized in "Filling InfiniBand Arbitration Tables", section 2.1. Each of the high and low tables has 64 entries of a class and a weight from 0 to 255 in units of 64 bytes. An entry of weight 0 is skipped. A class is listed in a table when some entry of that table names it with a non-zero weight, and a class listed in neither table is never granted in this mode. Bursts are always sent whole.

Each table has a current entry, with its index and the bytes it has left. While ``QOS_MODE`` is 0 both tables have no current entry, their index is 63 and the high-priority byte count is zero, so table mode always starts its search at entry 0. The tables move and pick only in cycles in which no pick waits for its grant.

The high-priority byte count adds the bytes of every high-table pick, saturating at 2^21 - 1, and is cleared by every low-table pick. A cancelled pick restores the count and the bytes left of its entry. High-table service is allowed when ``QOS_HP_LIMIT`` is 255 or when the count is below ``QOS_HP_LIMIT * 4096``. A limit of 0 therefore lets the high table send only while no listed class of the low table is eligible, and with a non-zero limit the last burst of a run may pass it.

In each cycle one table is served:

- the high table, if one of its listed classes is eligible and either high-table service is allowed or no listed class of the low table is eligible,
- otherwise the low table, if one of its listed classes is eligible.

In the served table, a current entry with bytes left and an eligible class is picked when a pick can be made, and the burst's bytes (beats times the element-group size) are subtracted from the bytes left, which may go negative. A table whose current entry has no bytes left, or whose class is not eligible, moves on instead. The next current entry is the first entry after the current index, wrapping round and reaching the current index last, that had a non-zero weight and an eligible class two cycles before. It starts with its weight times 64 bytes, and no burst of that table is picked in the cycle of the move. After a move the table waits one cycle before it can move again, because the search for the next entry takes two cycles. A table that is not served keeps its current entry.

While a listed class of the served table is eligible, a burst is granted within 10 cycles, AR, tags and ``hold_i`` permitting.

Reset
-----

The block has one clock domain and one asynchronous active-low reset, so a reset of that domain is a reset of the whole block. ``rst_ni`` is asserted asynchronously and released through a two-flop synchronizer inside the block. The Q-channel request passes a two-flop synchronizer of its own, which is reset to "no request".

While ``rst_ni`` is low, and until the internal reset is released, every ready and valid output is low, as are ``irq_o``, ``pslverr_o``, ``qactive_o``, ``qdeny_o`` and ``ret_req_o``. Payload outputs are undefined while their valid is low. ``qacceptn_o`` is high, so the channel comes out of reset in the run state, and the power controller must hold ``qreqn_i`` high when it releases reset.

.. list-table::
   :header-rows: 1

   * - Rising edge of ``clk_i`` after ``rst_ni`` rises
     - Effect
   * - 1st
     - first synchronizer flop set, outputs still as in reset
   * - 2nd
     - internal reset released, every bit of ``cmd_ready_o`` high after it
   * - 3rd
     - first word accepted, if one was offered after the 2nd edge, and ``RREADY`` and ``BREADY`` high after it

An APB transfer whose setup phase follows the 2nd edge completes normally.

Reset clears all control state: command queues, instruction numbers, the reorder buffer, issue queues, the register file's written bits, the translator, read tags, the store buffer, trap records, counters, the configuration of every context to the values under Architectural state, and the registers to the values in their tables. Context ``c`` maps architectural register ``r`` to physical register ``32c + r``, and the other physical registers are free. Register contents, query images and accumulators are undefined after reset, and nothing reads them before they are written.

A reset in mid-traffic abandons every transaction in flight, and stores that had not received B may or may not have reached memory. The AXI fabric must be reset together with the block, so that no response to a transaction from before the reset arrives after it.

Power and quiescence
--------------------

The block counts as idle in a cycle when every command queue is empty, no instruction is uncommitted, no burst is queued, no AXI transaction is outstanding, the store buffer is empty, and ``cmd_valid_i`` and ``psel_i`` are low.

- Lane-group clocks. The enable of a lane group falls within 16 cycles of the last commit once no queued or running MAC instruction needs the group, and rises at least one cycle before the group is used. These enables are internal and are observed on the power controller in the testbench.
- Retention. After ``RET_IDLE`` consecutive idle cycles (never, if ``RET_IDLE`` is 0) every bit of ``ret_req_o`` rises. They fall in the cycle after the first cycle that is not idle. Because an idle block has no read outstanding, no drain write can reach a bank in retention.
- Wake-up. From the cycle in which ``ret_req_o`` falls, the block does not read or write the register file for ``RET_WAKE`` cycles. Issue from all three queues and the scheduler's grants wait for that time. The SoC must have every bank readable within ``RET_WAKE`` cycles of the fall. The same holds after a Q-channel exit, since retention is requested throughout an accept.
- ``qactive_o`` is high in every cycle out of reset in which ``cmd_valid_i`` or ``psel_i`` is high, and in the cycle after every cycle that is not idle. The paths from ``cmd_valid_i`` and ``psel_i`` to ``qactive_o`` have no register, so a word or an APB transfer offered to a stopped block raises ``qactive_o`` without a clock edge.

The Q-channel follows the AMBA Low Power Interface. Its timing is counted from the edge of ``qreqn_i`` at the pin, so it includes the two synchronizer cycles.

- Request. If, when the request arrives, the block has no command, queued or uncommitted work, no read outstanding, no busy claim engine (``CLAIM_CTRL`` bit 1) and ``psel_i`` low, it starts to quiesce. It drops every ``cmd_ready_o`` within 3 cycles, writes out every partial combining line and waits for its writes. Otherwise it denies at once.
- Accept. The quiescing block drives ``qacceptn_o`` low once the store buffer is empty and no write is outstanding, and raises every ``ret_req_o`` in the same cycle. A block that is idle when the request arrives therefore always accepts. The clock may then be stopped, and the block keeps its state. The command readies stay low until the exit.
- Deny. A quiescing block whose writes have not finished 48 cycles after it started, or that finds new work or an APB transfer starting, drives ``qdeny_o`` high instead. Its command readies return at the deny. A word offered while the block quiesces is not new work. It waits, with ``qactive_o`` high, until the command readies return. Either answer comes within 64 cycles of ``qreqn_i`` falling.
- Exit. When ``qreqn_i`` rises, the block raises ``qacceptn_o`` (after an accept) or lowers ``qdeny_o`` (after a deny) within 8 cycles, and after an accept its command readies return in the same cycle. From then on ``ret_req_o`` follows the retention rule above, so it stays high only while the block stays idle.
- APB. ``PREADY`` stays low from the start of quiescing until the deny or the exit. A transfer in progress when the request arrives makes the block deny at once and completes as usual. One that starts while the block quiesces also makes it deny, and completes after the deny. A transfer that starts after the accept waits, with the clock running or stopped, and completes after the exit. The SoC restarts the clock when ``qactive_o`` rises and raises ``qreqn_i`` when the transfer is to go ahead.

Attention kernel
----------------

The throughput target assumes that software is written as follows, for the large build and INT8 KV. Each context runs one KV head of one sequence in blocks of 32 tokens.

- The running maximum ``m`` of each head is kept as a whole number in the log2 domain, so every ``RESCALE`` is by a power of two and is exact.
- Scores are scaled by ``c = log2(e) / sqrt(128)``, FP32 0x3E0293EE, through the input scale of ``EXP2B``, so no separate multiply pass is needed.
- KV is read through a ring of five four-register groups. Item ``i`` (one eight-token K or V group, in the order the MAC array reads them) goes to group ``i mod 5``, and the ``GATHER`` of item ``i + 5`` directly follows the ``QK`` or ``PV`` that reads item ``i``. Renaming removes the write-after-read hazard, so the refill goes out as soon as its reader is decoded.
- The renamed-register field of every ``CAPS`` register is written to 12 before the kernel starts. The registers that results and refills replace come free early (see Register release), but the results and refills themselves count against the cap until they commit in order, behind the ``QK`` or ``PV`` that waits for its data. With a larger cap a context runs ahead and keeps free registers from the gathers of the other contexts, and with a smaller one it runs out of refills.
- The running-sum steps come after the second ``PV`` of the block rather than after ``EXP2B``. Decode is in order, so ahead of the ``PV`` instructions they would hold up the ``PV`` instructions and their refills until free registers are found for them.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Registers
     - Use
   * - v0 to v19
     - KV ring, five four-register groups
   * - v20 to v23
     - scores ``s0`` to ``s3``
   * - v24, v25
     - BF16 probabilities ``p0``, ``p1``
   * - v26
     - temporary
   * - v27
     - ``-m``
   * - v28
     - running sum ``l``
   * - v29, v30
     - K and V scales of the current block
   * - v31
     - ``m``, then ``d = m - m'`` for ``RESCALE``

One block of one context, tokens ``t0`` to ``t0 + 31``. The reductions and ``EXP2B`` run at ``vl = 256``, and the other ALU steps at ``vl = 8``.

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

   * - Step
     - Instructions
     - ALU beats
   * - Scores
     - ``QK`` of each K group into ``s0`` to ``s3``, K scales at ``so = 0, 8, 16, 24``, each followed by its ring refill, then ``SGATHER`` of the next block's K scales
     - 0
   * - Block maximum
     - ``RMAX`` of the four score registers
     - 16
   * - New running maximum
     - ``VMULI`` of ``-m`` by -1 giving ``m``, ``VMULI`` by ``c``, ``CEIL``, ``VMAX`` with ``m`` giving ``m'``, ``VMULI`` by -1 giving ``-m'``, ``VADD`` giving ``d``
     - 6
   * - Rescale
     - ``RESCALE`` by ``d``
     - 0
   * - Probabilities
     - ``EXP2B`` of the four score registers with immediate ``c`` and row ``-m'``
     - 16
   * - Output
     - ``PV`` of the first two V groups with probabilities at ``po = 0`` and ``po = 8`` of ``p0``, V scales at ``so = 0, 8``, each followed by its ring refill
     - 0
   * - Running sum
     - ``EXP2`` of ``d`` (immediate 0, row ``d``), ``VMUL`` of ``l`` by it, ``RSUMB`` of the probabilities, ``VADD`` into ``l``
     - 19
   * - Output
     - ``PV`` of the last two V groups with probabilities at ``po = 0`` and ``po = 8`` of ``p1``, V scales at ``so = 16, 24``, each followed by its ring refill, then ``SGATHER`` of the next block's V scales
     - 0

The block takes 57 ALU beats, within the budget of 64 a block and context. Before the first block, ``-m`` holds 126 for every head and ``l`` holds zero. After the last block the accumulators hold ``l`` times the attention output of each head. The ALU cannot move data between rows, so the division is done by one more ``PV`` in BF16. The accumulators are read out with ``ACCRD``, converted to BF16 with ``CVTFB`` and used as eight V tokens, one per head, with probabilities that hold ``1/l`` of head ``h`` at token ``h`` and zero elsewhere (``RECIP`` of ``l``, ``VMULR`` of a diagonal mask loaded from memory, ``CVTFB``).

Tree masks
~~~~~~~~~~

In tree speculative decoding the draft tokens form a tree, and the K and V of every node are appended to the sequence after the accepted prefix, in a fixed node order. The query of a node must see every prefix token and, among the tree's tokens, only its ancestors and itself. Software loads the queries of up to eight nodes of one query head into the eight rows with ``QLOAD`` (row ``h`` holds node ``h``), and runs the kernel above with a masked ``QK`` on every K group that holds a tree token.

- The mask register is built in memory and read with ``LOAD`` before the first masked block. Byte ``i`` of it belongs to the ``i``-th token counted from the first token of the first masked K group, so ``mo`` is ``8k`` for the ``k``-th masked K group in the large build's INT8 layout. Bytes of prefix tokens are 0xFF. The byte of a tree node has bit ``h`` set when that node is row ``h``'s node or one of its ancestors. Bytes of tokens past the tree, the zero tokens of a ``GATHER`` with ``nt < T`` included, are 0x00.
- The kernel's register map has no free register, so the mask is loaded into the temporary ``v26`` before the scores of each masked block. Renaming keeps the earlier readers of ``v26`` apart from it.
- A fully masked row of a block keeps its running maximum, and ``d = 0`` for that row. Its probabilities are +0, so it adds nothing to the running sum.
- A masked token still reaches ``PV`` with probability +0, and +0 times an infinite or NaN V element is NaN. The V of every token in a masked block must therefore be finite.
- A tree of more than eight nodes, or several query heads of one KV head, needs a pass for each eight rows, each with its own ``QLOAD``, ``ACCCLR``, mask and a full read of the prefix. The prefix traffic therefore grows with the number of passes.
- The mask costs one ``LOAD`` and one or two auxiliary reads for each masked ``QK``, and no ALU beat. Adding a mask of 0 and negative infinity with ``VADD`` instead would cost 16 ALU beats a block, past the budget of 64.

Departures from the architecture
--------------------------------

We kept to the architecture except in these points, each of which the microarchitecture document describes in full.

- A gather that misses in the translator waits in a parking buffer of the gather unit rather than in the load queue. The load queue then needs no replay path, and other gathers pass the miss.
- The translator caches invalid entries and failed walks as faults, so that the gathers waiting on the walk see the fault when they look up again. Software invalidates the sequence after correcting the table, as the translator section says.
- The next-line fetch starts only when two walks are free, so that it never takes the last walk from a demand miss.
- The issue unit keeps no scoreboard. The MAC array and the ALU read the register file's written bits for the next group of each stream slot, and a scatter waits until every group of its source is written.
- The row sum of the softmax is taken by ``RSUMB`` over the BF16 probabilities that ``EXP2B`` writes, not over FP32 probabilities. The sum then covers exactly the values that ``PV`` multiplies, and the ALU reads half as many groups.
- ``RMAX``, ``RSUM`` and ``RSUMB`` write one register whatever the size of their source group, so a reduction over four registers costs no ALU beats for zero groups.
- A combining line waits for the older reads of its whole context, tracked by store generations. The architecture left the choice between this and a check per address open.
- A context waits in the register line only while its word has room in every other pool, and leaves the line when it loses that room. A context held back by a full issue queue would otherwise stop the register allocations of every other context while it could not use the registers.
- A register's count of readers falls when a reading instruction completes, for all its sources together, and not after the last group it reads of each. A flush clears the counts of every register of its context rather than taking off the unread sources of each discarded reader. Only a context's own instructions read its registers, and after a flush none of them is still running, so no done bit per source is needed.
- A register is also held until the instruction that took it commits, and not only until its MAC or ALU writes are done. A MAC or ALU instruction completes with its last write, so one bit per register covers the pending writes of the architecture, and every result stays in place until its instruction commits.
- MAC and ALU writes keep the flush epoch of their context and do not carry the instruction number. A precise trap is taken only when the trapping instruction is its context's oldest, when every older instruction has completed and written its last group. A bus error discards every uncommitted instruction of its context, including those whose mapping is committed, and leaves their destinations undefined (Traps and restart). Every write in flight at a flush therefore comes from an instruction numbered at or after the flush's number, and dropping the writes of the old epoch drops exactly those. The epoch also tells a discarded write from one of a restarted instruction with the same number, which a number alone cannot.
- The mask of ``QK`` (``mk``, ``mo`` and ``vs2``) is a feature that the architecture does not describe. Those fields of ``QK`` were ignored before, so a program written earlier that sets bit 16 now gets masked scores.
- Shared pages (``CLAIM``, the count table and the free ring) are a feature that the architecture does not describe. They follow a plan of our own, reviewed in the same way (design review, rows R37 to R47).
