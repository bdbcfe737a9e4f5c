# Elkhorn-VPU

Elkhorn-VPU is an out-of-order vector unit for language-model decode attention. It sits beside a scalar control core, takes 64-bit instruction words from up to four hardware contexts, gathers paged key and value data through its own block-table translator, multiplies it against eight query heads held in its MAC lanes, runs the online softmax in a vector ALU and writes results into ring buffers. Its AXI4 reads are scheduled by a byte-metered, credit-aware QoS arbiter.

```
                 command words (4 contexts)            APB4
                          |                              |
                +---------v------------------------------v--+
                | front end: queues, decode, configuration, |
                | registers, counters, traps                |
                +---------+---------------------------------+
                          |
                +---------v--------+     +-------------------+
                | rename           |     | power: lane clock |
                | 160 x 2048 bits  |     | enables, Q-channel|
                +---------+--------+     +-------------------+
                          |
                +---------v--------+
                | commit: 64-entry |<----------- completions
                | reorder buffer   |
                +---------+--------+
                          |
                +---------v-----------------------------+
                | issue: load, store, arithmetic queues |
                +---+---------------+-----------+-------+
                    |               |           |
          +---------v----+   +------v-----+  +--v-----------------+
          | gather       |   | scatter    |  | MAC array | ALU    |
          | + translator |   | ring, write|  | 16 lanes  | 16 x   |
          | read tags,   |   | combining  |  | x 32 MACs | FP32   |
          | reorder buf  |   +------+-----+  +--+-----------------+
          +---+------^---+          |           |
              |      |              |    +------v------------+
          +---v----+ |              |    | register file     |
          | QoS    | |              |    | 4 banks, 1R1W     |
          +---+----+ |              |    +-------------------+
              | AR   | R            | AW, W, B
          ====v======+==============v==========  AXI4 master
```

## Features

- Two builds from one RTL, chosen by file list: large (4 contexts, 16 lanes, 512-bit AXI, 160 physical registers, 64 read tags) and small (2 contexts, 4 lanes, 128-bit AXI, 80 registers, 16 tags). Every unit of the architecture is in the top level in both.
- KV in BF16, FP8 E4M3 or INT8 with a per-page BF16 scale, BF16 queries, FP32 accumulation in the reduction order the specification fixes, with query and accumulators held in the MAC lanes.
- Per-context execution streams in the MAC array and the vector ALU, released one element group at a time by the register file's written bits, so a MAC starts on the first returned group and a context waiting on memory holds up no other.
- Register room sized by the instruction, with a waiting line whose head holds a claim on freed registers, so a four-register gather is never starved by one-register results of other contexts.
- Early register release: an instruction's mapping commits once no older instruction of its context can trap, and the register it replaces comes free as soon as its readers have completed and its producer has committed, while the commit itself stays in order at completion.
- MAC lane accumulators read and written one row a cycle, with the rescale, clear and readout streamed a row a step.
- Hardware block-table translation through a 64-entry fully associative cache tagged by sequence and logical block, with four walks in flight, next-line fetch and invalidate by sequence, then page-split bursts, 64 read tags and a read reorder buffer allocated at grant.
- Ring-buffer scatter with wrap inside a burst, write combining of committed bytes, and store-to-gather ordering in both directions.
- Quantize-on-write: `QSCATTER` converts BF16 tokens to INT8 or FP8 E4M3 on their way to the ring, at the source read rate, and counts saturated elements at commit.
- Copy-on-write shared prefix pages: frames carry reference counts in a table in memory, and `CLAIM` makes a sequence's block private before it is written, copying a shared frame into one taken from a free ring, remapping the block table and moving the count, with the result readable per context.
- Tree masks for speculative decoding: `QK` takes an optional mask register with one byte a token and one bit a row, and writes negative infinity for the scores a row must not see, so eight nodes of a draft tree run in the eight rows with no extra ALU pass.
- Credit-aware weighted fair queueing over bytes, and a two-level arbitration table mode.
- Precise traps on block-table fault, bounds, ring misalignment and illegal instructions, imprecise bus errors, and restart by instruction number.
- Lane-group clock enables, idle retention requests and an AMBA Q-channel whose answers leave from registers of their own.

The specification is [doc/interface.rst](doc/interface.rst), the inside of the block is described in [doc/microarchitecture.rst](doc/microarchitecture.rst), and the testbench in [doc/verification.rst](doc/verification.rst). Tool versions and which tool runs each step are in [tools/README.rst](tools/README.rst). Open problems are listed in [doc/known_issues.rst](doc/known_issues.rst).

## Use

```
make lint       # Verilator -Wall and slang on both builds
make test       # unit and top-level tests on fixed seeds, both builds, and the NumPy checks
make elab       # synthesis reads the design: no latch, loop, undriven or multiply driven net; Q-channel answers from registers
make formal     # proofs of read-tag reuse, of the scheduler and of the FP32 adder
make mutants    # deliberate one-line test bugs, each run against its test
make coverage   # line and branch coverage under Verilator
make model      # Murphi models of the read-tag, store-ordering and claim rules (outside CI)
make synth      # synthesis of the large build at the slow corner (outside CI)
make pnr        # layout of the small build (outside CI)
make signoff    # equivalence, a test and a reset check on the small build's netlist (outside CI)
make signoff-equiv-units   # equivalence of the routed netlist one unit at a time (outside CI)
```

`make test` is the test command. Continuous integration (`.ci/run`) installs NumPy and ml-dtypes into a local virtual environment and runs lint, test, elab, formal, mutants and coverage. On a clean clone of 65233dd with an empty home folder it passed in 22 minutes on eight cores, with at most 8.4 GB of the machine's memory in use ([doc/verification.rst](doc/verification.rst), Continuous integration).

## Measured results

Every unit of the architecture is in both builds, quantize-on-write and shared pages included. Release 1.0 is commit f6bc11f: its large build met its clock by 15 ps by the layout estimate (synthesis on fa3aa5f), and the small build's layout met setup and hold at both corners with its routed netlist proved equal to the RTL module by module (layout and sign-off on 4917e6c). Shared pages (`CLAIM`) came after the release. The synthesis, layout and netlist sign-off figures below are of the design with them (6eaa906). Tree masks came after that sign-off and have had no whole-block synthesis, layout or netlist sign-off (see the known issues). The test, mutant and coverage figures are of the design with tree masks, from the `.ci/run` steps listed in the last row.

| Target | Requirement | Measured | Make target | Commit |
| --- | --- | --- | --- | --- |
| Attention output, BF16, FP8 and INT8 KV | bit-exact to the model, 2^-7 relative L2 for BF16 | bit-exact; relative L2 2.0e-3 to 3.4e-3, BF16 2.3e-3 to 3.1e-3; query slices loaded under mixed formats bit-exact | `make test` (top-*-attn_*, top-*-mixed_formats, top-*-qload_formats, py-attn) | 65233dd |
| Quantize-on-write (`QSCATTER`), INT8 and FP8 E4M3 | bytes and saturation count bit-exact to the model; attention over quantized tokens within the specification's bound of float64 | bit-exact; worst head's relative L2 error 1.6e-2 for INT8 (bound 7.0e-2) and 5.8e-2 for FP8 (bound 0.133) | `make test` (top-*-qscatter_*, py-quant, py-qattn) | 20d47b4 |
| Shared pages (`CLAIM`), both builds | outputs, frames, block tables, counts and claim registers bit-exact to the model; no frame mapped more often than its count | as required in all eight claim tests, with forks, races, every trap cause, an error on each access kind, flushes, reset and quiescence | `make test` (top-*-claim_*) | 65233dd |
| Tree masks (`QK` with `mk`), both builds | scores bit-exact to the model; tree attention within the bound of the NumPy reference | as required in tree_mask and tree_attn; worst relative L2 error about 7e-3 against 2^-7 | `make test` (top-*-tree_mask, top-*-tree_attn, py-tree) | d72d1f7 |
| Read-beat busy fraction, 4,096 INT8 tokens, four contexts, latency 100 to 250 | at least 0.90 | 0.916 (0.899 at a fixed latency of 250) | `make test` (top-large-attn_perf, top-large-attn_perf250) | 65233dd |
| Register-file reads per MAC | at most 1/8 | 0.0035 | `make test` (top-large-attn_perf) | 20d47b4 |
| Single-switch case, byte-metered mode | each class within 0.02 of the port | every class within 0.0001 | `make test` (unit-qos-large) | 20d47b4 |
| Q-channel answer | within 64 cycles | accept and deny within 64; `qacceptn_o` and `qdeny_o` driven by registers | `make test` (top-*-qchannel, unit-power-*), `make elab` (elab-qchannel) | 20d47b4 |
| Lane clocks | every enable down within 16 cycles of the last commit | no violation in any top-level test | `make test` (every top-* test, bound monitor) | 20d47b4 |
| Line and branch coverage | 90% | 99.3% lines, 97.9% branches; 160 of 160 cover points hit (four functions of the MAC package left out, see the known issues) | `make coverage` | d2116ad |
| Mutants | every one caught, at most two waived | 50 rows: 48 killed, 2 waived | `make mutants` | d72d1f7 |
| Read-tag reuse; scheduler memorylessness, quota and credit, table limits | proved at small sizes | read tags and the WFQ scheduler by k-induction (three classes with weights that are powers of two, two classes with every weight); the table mode to a depth of 14 | `make formal` | 20d47b4 |
| FP32 adder of the lanes and the score buffer (`fp32_add_prepare`, `fp32_add_complete`) | equal to the reference add of the specification's numerics; a value already known passes unchanged | proved for every operand pair and every value | `make formal` (formal-fp32_add) | 20d47b4 |
| Continuous-integration run, clean clone, empty home folder | under thirty minutes and 16 GiB | not measured as one run on the present design: on d72d1f7 every step up to coverage passed in 15 minutes and coverage failed on a stale line range; `make coverage` alone then passed on d2116ad in 20 minutes; 8.3 GB of used memory at most | `.ci/run` | d72d1f7, d2116ad |
| Protocol models of the read-tag, store-ordering and claim rules | no error with every rule, a counterexample without each | as required; the claim model in 35,871 states | `make model` | 979cf09 |
| Clock, large build | 360 MHz at the slow corner, by the layout estimate | met by 7 ps (a scheduler class queue's head into the granted burst); -313.4 ps under an ideal clock, information only; 3,456,336 cells, 515,107 um2 | `make synth` | 6eaa906 |
| Layout, small build | routed, no DRC, no negative slack | all 1,558,763 nets routed, no router DRC violation, setup +175.4 ps (slow corner) and +336.4 ps (fast), hold +35.1 ps (slow) and +9.1 ps (fast); 1,419,762 cells | `make pnr` | 6eaa906 |
| Netlist sign-off, small build | routed netlist equal to the RTL, one test on the netlist, control outputs known out of reset from X | every module of the routed netlist proved equal to its RTL (102 proofs: the units, lanes, arrays, rename's free list and 80 reader counts, and the top); smoke test and reset check pass | `make signoff-equiv-units`, `make signoff` (signoff-smoke, signoff-reset) | 6eaa906 |
