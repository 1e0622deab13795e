# Paisley-VENC

Paisley-VENC is an H.264/AVC encoder IP block in SystemVerilog for camera SoCs.
It reads 8-bit 4:2:0 pictures from memory and writes an Annex B byte stream
into a ring in memory. Every macroblock spends exactly one slot of SLOT_CYCLES
clocks in each of four pipeline stages, so the latency from a source row to its
slice does not depend on the picture. One 400 MHz clock runs the pipeline, the
AXI4 manager and the APB registers.

```
            APB4                       i_isp_row_toggle
             |                                |
        +----v---------------------------------v----+
        | pv_ctl  registers, descriptors, row credit |
        +----+---------------------------------------+
             | frame start, shadowed configuration
        +----v-----+   strobes, banks, QP
        | pv_slot  +-----------------------------------------------+
        +----------+                                               |
   prefetch          S1           S2            S3              S4 |
 +---------+    +--------+   +--------+   +-----------+   +--------v--+
 | pv_win  |--->| pv_ime |-->| pv_fme |-->| pv_intra  |-->| pv_syn    |--> pv_cabac --+
 | windows |    | integer|   | inter  |   | pv_xfm    |   | pv_dbf    |   token FIFO  |
 | source  |    | search |   | choice |   | transform |   | deblock   |   NAL packer  |
 +----^----+    +--------+   +--------+   +-----------+   +-----+-----+   ring writer |
      |                                                         |                     |
 +----+---------------------------------------------------------v---------------------v--+
 | pv_mem  AXI4 manager, 128-bit, deadline-ordered reads, 16 reads in flight           |
 +--------------------------------------------------------------------------------------+
```

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, file list `rtl/pv_top.f` |
| `rtl/sim/` | behavioural models of the ASAP7 register file macros for simulation, lint and elab, file list `rtl/sim/models.f` (synthesis takes the macros from the PDK instead) |
| `dv/` | unit testbenches (`dv/unit`), top-level testbench (`dv/top`), reference model (`dv/model`), test inputs (`dv/tests`) |
| `doc/` | interface, microarchitecture, algorithm specification, design review |
| `syn/` | elaboration and synthesis scripts |
| `sw/` | C register header |

## Building and testing

The test command is `make ci`, which `.ci/run` calls after installing its
packages. It runs lint, elab, test, formal, coverage and mutants in that order.
It needs Verilator 5, Yosys with the slang front end, slang, SymbiYosys with
its solvers, eqy, Python 3 with NumPy, and ffmpeg.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/pv_top.f`, with the macro models of `rtl/sim/models.f` |
| `make elab` | Yosys reads the whole design and rejects latches, loops and bad drivers |
| `make test` | every unit testbench under `dv/unit`, then the top-level cases against the reference model and ffmpeg |
| `make test-NAME` | one unit testbench |
| `make test-top` | the top-level cases only |
| `make model-check` | the reference model's streams decoded by ffmpeg against its own reconstruction (part of `make test`) |
| `make formal` | SymbiYosys proofs under `dv/formal` |
| `make coverage` | line and branch coverage of every unit and top-level run, with exclusions and cover points |
| `make mutants` | the mutation table `dv/mutants/mutants.tsv` (deliberate test bugs, each applied to a copy of the RTL) against the test that catches it |
| `make synth UNIT=name` | ASAP7 synthesis and slow-corner timing of one unit (outside CI) |

## Features

| Feature | State in this release |
|---|---|
| Baseline profile, CAVLC, Annex B byte stream into a ring | built, decoded bit-exact by ffmpeg in every top-level case |
| IDR and P pictures, one or two references, IDR period, forced IDR | built |
| Intra16x16 and the four chroma intra modes | built |
| P_L0_16x16 and P_Skip with whole-sample vectors, skip repair and promotion | built |
| Integer search: coarse search over the decimated window, fine search of all 41 partitions on both references | built (only the 16x16 result is coded) |
| Transform, quantization with dead zones, I_PCM fallback | built |
| Deblocking with idc 0, 1 and 2 and filter offsets | built |
| Slices of a programmed height, frame cropping | built |
| Exact slots, whole-slot waits for source rows, fixed priming | built |
| AXI4 manager: 16 reads in flight, deadline-ordered grants, post-reset quiet period | built |
| APB registers with shadow copies, descriptor queue, row credit, interrupts | built |
| Error handling: read errors and late reads, reconstruction and bitstream write errors, ring abandon | built; top-level cases inject SLVERR and DECERR on source, window, reconstruction and bitstream traffic and a late read |
| Main and High profiles, CABAC, 8x8 transform, intra 4x4 and 8x8 | not built (PROFILE other than 0 is rejected as an invalid configuration) |
| Half- and quarter-sample refinement, partitions below 16x16 | not built |
| Constant bit rate and the I_PCM escape on coder backlog | not built (constant QP only) |
| Rolling intra refresh | not built |

The interface document (`doc/interface.rst`) specifies the ports, registers,
memory formats, timing and error outcomes. The algorithm specification
(`doc/algorithm.rst`) fixes every decision that changes the bitstream.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Stage time per macroblock | exactly SLOT_CYCLES (800) | exactly 800 cycles for every macroblock and stage, in every top-level case, at 0 to 300 cycles of read latency with 40% of bus cycles withheld | `make test-top` |
| Row latency, last macroblock of a slice entering S1 to the slice committed to the ring | 6 slots + 4,000 cycles (8,800 cycles at 800) | at most 3,307 cycles | `make test-top` |
| Macroblock 0 entering S1 after frame start | PRIME_SLOTS slots | exactly 4,000 cycles | `make test-top` |
| Reads in flight | at most 16 | at most 16 | `make test-mem`, `make test-top` |
| Stale responses after reset at 300 cycles of latency, 40% withheld | inside the quiet period | last one after 719 cycles, quiet period 1,024 | `make test-mem` |
| Line and branch coverage, with the exclusions of `dv/coverage/exclusions.txt` | 90% each | 99.6% of lines, 98.7% of branches; 45 of 49 cover points hit | `make coverage` |
| Setup slack at 400 MHz, slow corner, after synthesis, per unit | 0 ps or more | +183 ps (pv_cabac) to +1,153 ps (pv_slot) for the eleven units run; see `syn/README.rst` for the settings of each row | `make synth UNIT=...` |
| Whole block at 400 MHz, slow corner, after synthesis | 0 ps or more | not measured, because ABC ran out of memory at 16.9 GB on the flat netlist (see `syn/README.rst`) | `make synth BUILD=build/area SYN_ABC_AREA=1 SYN_MEMORY_MAX_BITS=8192` |
| Difference units in pv_ime | 1,024 shared by the coarse and fine searches | 1,024 in the netlist | `make synth UNIT=pv_ime` |

Rate control has not been measured because it is not built. The whole block
has not been synthesized to the end, and the layout (`make pnr`) has not been
run.

## Known issues

| Item | Reason |
|---|---|
| Main and High profiles, CABAC, fractional search, smaller partitions, intra 4x4 and 8x8, CBR rate control, intra refresh | not built yet |
| Error outcomes at the top level | DECERR on a source read, SLVERR on a window read and errors on the chroma window client have no top-level case yet |
| Mode change between frames | only a change of CHROMA_QP_OFFSET is run at the top level, not a change of picture size |
| Mutants 10 and 14 | survive (pv_fme and pv_intra); both are equivalent under the slot schedule by the argument in `dv/known_failures.txt`, but no sequential proof exists yet, so they are listed rather than waived |
| Formal proofs | the NAL packer proof is unbounded; the proofs on pv_slot (depth 37 and 38), pv_mem (depth 12 and 24) and the ring commit (depth 24) are bounded |
| Synthesis | Several unit figures were measured with arrays cut to one row (`SYN_MOCK_MEMORIES=1`) before the RAM wrappers mapped to macros. The whole block has not been synthesized to the end, because ABC ran out of memory at 16.9 GB on its flat netlist. No layout, hold check or gate-level simulation has been run. |
