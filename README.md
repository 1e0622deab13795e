# Paisley-VENC

Paisley-VENC is an H.264/AVC encoder IP block in SystemVerilog for camera SoCs.
It reads 8-bit 4:2:0 pictures from memory and writes an Annex B byte stream
into a ring in memory. Every macroblock spends exactly one slot of SLOT_CYCLES
clocks in each of four pipeline stages, so the latency from a source row to its
slice does not depend on the picture. One 400 MHz clock runs the pipeline, the
AXI4 manager and the APB registers.

This is release 1.0 with the region-of-interest QP map, the first of the
later features. Every feature in the table below is built and tested at
the top level, the whole block is synthesized and timed, and every unit has a
layout, whole or as its sub-modules. The measured results give the make target
of each figure, and the known issues list every miss and everything not run.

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
| `dv/` | unit testbenches (`dv/unit`), top-level testbench (`dv/top`), reference model (`dv/model`), test inputs (`dv/tests`), shared testbench parts (`dv/common`) |
| `doc/` | interface, microarchitecture, algorithm specification, design review |
| `syn/` | elaboration and synthesis scripts |
| `sw/` | C register header |

## Building and testing

The test command is `make ci`, which `.ci/run` calls after installing its
packages. It needs Verilator 5, Yosys with the slang front end, slang,
SymbiYosys with its solvers, eqy, Python 3 with NumPy, and ffmpeg. Every
Verilator build compiles through ccache when it is installed, with the cache
in `build/ccache`.

`make ci` runs lint and elab, and stops there if either fails. It then runs
three streams side by side and fails at the end if any step in them failed:
the unit and top-level tests once, through `make coverage`; `make formal`
followed by `make model-check`; and `make mutants`. The number of workers in
each stream follows the core count. Each step prints its wall time and its
processor time when it ends, and `make ci` lists them all at the end (they are
kept in `build/ci_times.txt`). The step times of the latest clean-clone run
are in `dv/coverage/README.rst`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/pv_top.f`, with the macro models of `rtl/sim/models.f` |
| `make elab` | Yosys reads the whole design and rejects latches, loops and bad drivers |
| `make test` | every unit testbench under `dv/unit`, the model check, then the top-level cases against the reference model and ffmpeg, all without coverage |
| `make test-NAME` | one unit testbench |
| `make test-top` | the top-level cases only, the longest first, `TEST_PAR` (4) at a time; `CASES="a b"` runs only the named cases |
| `make model-check` | the reference model's own streams decoded by ffmpeg against its reconstruction |
| `make formal` | SymbiYosys proofs under `dv/formal` |
| `make coverage` | every unit test and top-level case once, with line, branch and cover-point coverage; fails when a run fails or a figure is below 90% |
| `make mutants` | the mutation table `dv/mutants/mutants.tsv` (deliberate test bugs, each applied to a copy of the RTL) against the test that catches it |
| `make synth UNIT=name` | ASAP7 synthesis and slow-corner timing of one unit (outside CI) |
| `make synth` | every unit, the `pv_top` glue, the join and slow-corner timing of the whole block (outside CI) |
| `make pnr UNIT=name` | layout of one unit with the stock flow and the sign-off check at both corners (outside CI) |
| `make gate` | reset check of the whole-block netlist from X in Icarus (outside CI) |
| `make gate-top GATE_UNITS="a b"` | the 64x32 top-level case with the named unit netlists of `make synth` in place of their RTL, in Verilator (outside CI) |
| `make coverage-check PLAIN_CHECK="..."` | checks that the named top-level cases reach nothing the other runs miss, before they move to the plain build |
| `make model-speed` | processor time of the reference model's top-level encodes |

A top-level case keeps the model's stream, reconstructions and trace in
`build/model-cache`, under a key made from the model source, the input
pictures and the model arguments, so a case that has run once is not encoded
again. The guides in `dv/model`, `dv/coverage`, `dv/formal` and `dv/mutants`
describe each flow in full.

## Features

| Feature | State in this release |
|---|---|
| Baseline profile, CAVLC, Annex B byte stream into a ring | built, decoded bit-exact by ffmpeg in every top-level case |
| IDR and P pictures, one or two references, IDR period, forced IDR | built |
| Intra16x16 and the four chroma intra modes | built |
| P_Skip and every P partition down to 4x4 (16x16, 16x8, 8x16, and 8x8 with 8x4, 4x8 and 4x4 sub-partitions), a reference per 8x8 quadrant, quarter-sample vectors, the MaxMvsPer2Mb limit, skip repair and promotion | built |
| Integer search: coarse search over the decimated window and fine search of all 41 partitions on both references, sharing one set of 1,024 difference units | built |
| Half- then quarter-sample refinement of all 41 partitions on both references: nine SATD units fed by one shared 6-tap interpolator, one 4x4 block per cycle, Lagrangian mode choice | built |
| Transform, quantization with dead zones, I_PCM fallback | built; pv_xfm holds one 4x4 and one 8x8 engine, which the Intra 4x4 and Intra 8x8 loops of pv_intra and the coding pass share in fixed windows of the slot. The chroma of both the intra and the inter alternative is coded in free cycles of the 4x4 engine during the Intra 4x4 loop, and the 93-cycle coding pass copies out the chosen one; the S3 record is built at cycle 684 against the 780-cycle limit at SLOT_CYCLES 800 (`doc/microarchitecture.rst`, Transform engines) |
| Deblocking with idc 0, 1 and 2 and filter offsets | built |
| Slices of a programmed height, frame cropping | built |
| Exact slots, whole-slot waits for source rows, fixed priming | built |
| AXI4 manager: 16 reads in flight, deadline-ordered grants, post-reset quiet period | built |
| APB registers with shadow copies, descriptor queue, row credit, interrupts | built |
| Error handling: read errors and late reads, reconstruction and bitstream write errors, ring abandon | built; top-level cases inject SLVERR and DECERR on the source, luma window and chroma window clients, on reconstruction and bitstream writes, and a late read |
| Main profile with CABAC: syntax elements with neighbour context increments, binarization, context initialization, arithmetic coder, I_PCM under CABAC | built, decoded bit-exact by ffmpeg in the `cabac_*` top-level cases; the coder runs at one bin per cycle, and the last slice NAL unit of a picture carries the cabac_zero_words of ITU-T Rec. H.264 clause 7.4.2.10 (`make test-cabac`) |
| Intra 4x4 with all nine modes, chosen against Intra16x16 in I and P pictures | built, in the `i4_*` and `cabac_i4_*` top-level cases |
| High profile (PROFILE 2, CABAC): High SPS and PPS, Intra 8x8 with reference sample filtering, the 8x8 transform for Intra 8x8 and for inter macroblocks without sub-8x8 partitions, transform_size_8x8_flag, 8x8 CABAC residual blocks, deblocking without the internal 4-sample edges | built, in the `high_*` top-level cases and `make test-xfm8`, `test-intra8`, `test-bins`; all three intra families are evaluated for every macroblock |
| Constant bit rate: a leaky bucket of the coded picture buffer, a QP per macroblock, forced P_Skip and QP_MAX near overflow, filler data near underflow | built; the QP of macroblock `n` follows the counts of macroblocks up to `n-2` and the exact sizes of pictures up to two back. With rolling intra refresh, the IDR picture that begins a refresh run takes QP_MAX above the upper bound of the working level, its first P picture starts no lower than the IDR picture's mean QP less QP_I - QP_P, and the P pictures of the run aim at the level that the first pictures leave, held between the middle of the buffer and one picture's target above it, instead of paying the IDR picture's excess back (`doc/algorithm.rst`, Rate control) |
| I_PCM escape on coder backlog under CABAC | built; every Main- and High-profile top-level case whose pictures are complete compares the final bins and coder cycles of each macroblock with the model |
| Run-time mode changes between pictures while rows arrive: slot length, search range, reference count, slice height, deblocking controls, constant QP and constant bit rate, QP limits, dead zones, escape watermark, 8x8 transform, picture size, profile, intra refresh | built, in the `mode_*`, `high_mode_*`, `cabac_mode_*`, `resize_*` and `refresh_mode_change_*` top-level cases; `mode_write_at_frame_start` writes a register in the cycle a frame starts and in the cycle before |
| Region-of-interest QP map: a signed QP offset per macroblock, read from a map of one 128-byte row per macroblock row, enabled per picture by MAP_EN in the DESC_PUSH write that also queues the map address from DESC_MAP | built; entries beyond ±51 are taken as ±51, the QP is clipped to 0 to 51 at constant QP and to QP_MIN to QP_MAX at constant bit rate, and the overflow guard wins (a forced P_Skip or QP_MAX stays, a negative offset counts as 0 while the level is at or above the High mark). One burst of up to 8 beats per macroblock row (ARID 3) under the deadline of the row's first source group; a failed, late or unaligned map ends or rejects the picture as a source error or an invalid configuration does (`doc/interface.rst`, QP map; `doc/algorithm.rst`, Rate control). In the `*map*` top-level cases, `make test-slot`, `make test-slot_map`, `make test-slot_rc`, `make test-mem` and `make test-ctl` |
| Rolling intra refresh: a column of REFRESH_COLS intra macroblock columns moving one step per picture, constrained_intra_pred_flag, horizontal vector limits that keep refreshed macroblocks inside the refreshed area of each reference | built; `refresh_pan_176` and `cabac_refresh_pan_176` remove a slice after the sweep starts and check that every picture after the next sweep decodes equal to the complete stream |

The interface document (`doc/interface.rst`) specifies the ports, registers,
memory formats, timing and error outcomes. The algorithm specification
(`doc/algorithm.rst`) fixes every decision that changes the bitstream.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Stage time per macroblock | exactly SLOT_CYCLES | exactly the slot in force (800, or 1,000 in the `mode_*` cases, also when it changes between pictures) for every macroblock and stage, in every top-level case, at 0 to 300 cycles of read latency with 40% of bus cycles withheld | `make test-top` |
| Row latency, last macroblock of a slice entering S1 to the slice committed to the ring | 6 slots + 4,000 cycles (8,800 cycles at 800) | at most 3,307 cycles in the Baseline cases (`cbr_moving_176`) and 4,611 cycles in the Main-profile cases (`cabac_zero_words_noise`), with the I_PCM escape at its reset watermark. `cabac_strip_1920x32_rows` takes 3,278 cycles. The High-profile cases take at most 3,383 cycles (`high_inter8_pan_2ref`) and the refresh cases at most 3,362 (`high_refresh_pan_176`). The mode-change cases take at most 4,098 cycles (`high_mode_slot_search_transform`) against 8,800 at SLOT_CYCLES 800 and 10,000 at 1,000 | `make coverage` and `make test-top` (the same runner and checks) |
| Macroblock 0 entering S1 after frame start | PRIME_SLOTS slots | exactly 4,000 cycles | `make test-top` |
| Reads in flight | at most 16 | at most 16, with the QP map client among the four read clients and in flight with 15 others | `make test-mem`, `make test-top` |
| Stale responses after reset at 300 cycles of latency, 40% withheld | inside the quiet period | last one after 719 cycles, quiet period 1,024 | `make test-mem` |
| Line and branch coverage, with the exclusions of `dv/coverage/exclusions.txt` | 90% each | 99.6% of lines, 99.0% of branches, and 111 of 114 cover points (the four of the QP map among them) hit in the latest clean-clone run (`dv/coverage/README.rst`, Measured figures) | `make coverage` |
| Setup slack at 400 MHz, slow corner, after synthesis, per unit at sign-off settings (RAM macros, no mock memories, no raised memory limit) | 0 ps or more | +186 ps (pv_xfm), +187 ps (pv_cabac), +552 ps (pv_ime), +583 ps (pv_slot), +587 ps (pv_fme), +696 ps (pv_win), +913 ps (pv_syn), +928 ps (pv_dbf), +1,007 ps (pv_intra), +1,057 ps (pv_mem), +1,228 ps (pv_ctl); no negative slack in any unit (`syn/README.rst`, Results) | `make synth UNIT=...` |
| Whole block at 400 MHz, slow corner, after synthesis | 0 ps or more | +135 ps and no negative slack on the joined netlist of 1,535,526 cells (178,741 flops, 427 register file macros, 316,567 um2), paths between units +682 ps; every one of the ten worst path groups lies in pv_xfm, eight of them in the quantizer multipliers and shifts. The join holds the netlists of pv_slot, pv_ctl, pv_mem, pv_intra, pv_syn, pv_xfm and pv_ime from before their later changes (the QP map among them), whose own runs are in the row above (pv_xfm then had 390,247 cells and +135 ps) (`syn/README.rst`, Whole block) | `make synth` |
| Gate-level reset check from X | every control output known after reset | every AXI valid and ready output, `o_apb_pready`, `o_apb_pslverr` and `o_irq` known at the end of reset and in 200 idle cycles, and the ID register read back, in Icarus on the whole-block netlist of 1,535,526 cells | `make gate` |
| Top-level case on synthesized netlists | same checks as the RTL run | `gradient_64x32_qp28` passes with the netlist of each of the eleven units in place of its RTL, with those of pv_slot, pv_ctl, pv_mem, pv_cabac and pv_syn together, with those of pv_slot, pv_ctl and pv_mem with the QP map together, and with those of the present pv_slot and pv_ctl together, with the stream and logs of the RTL run; not run on the whole-block netlist (see known issues) | `make gate-top GATE_UNITS=...` |
| Proofs of ordering, exclusive ownership, credits, routing, coder range and outstanding bits, and the absence of start code emulation | every job passes | 11 of 11 SymbiYosys jobs pass: the NAL packer, CABAC engine and pv_fifo proofs are unbounded (`abc pdr`), slot_order, slot_errors, mem_credit, ring_commit, mem_route_rd and mem_route_wr prove by k-induction, mem_route is bounded at 12 steps and token_fifo at 24 (`dv/formal/README.rst`) | `make formal` |
| Mutants: one-line RTL faults against the test that should catch them | every row killed, proved equivalent or waived (two waivers at most) | 143 rows (deliberate test bugs, each applied to a copy of the RTL): 136 killed by their test, 5 proved equivalent with eqy (rows 4, 41, 66, 97 and 151) and 2 waived (rows 5 and 14) | `make mutants` |
| CI run, `make ci` on 8 cores | half an hour and 10,000 s of processor time | 2,454 s of wall time and 16,939 s of processor time (both missed; coverage 12,107 s, mutants 3,349 s, model-check 913 s, formal 478 s, elab 79 s, lint 13 s) in a clean-clone run on an otherwise idle machine, with 107 top-level cases, 19 unit tests, 150 mutant rows and 11 proofs (see known issues, `dv/coverage/README.rst`, CI time) | `.ci/run` |
| CABAC coder rate while it holds element, block or coefficient tokens and the packer does not hold it back | one bin per cycle | 1.000 bins per cycle (152,931 bins in 152,931 cycles) | `make test-cabac` |
| Shared FIFO rate | one push and one pop per cycle | one entry per cycle at every fill level in nine shapes, in flops and on register file macros | `make test-fifo` |
| Difference units in pv_ime | 1,024 shared by the coarse and fine searches | 1,024 in the netlist | `make synth UNIT=pv_ime` |
| Layout at 400 MHz: every net routed, no router violation, no negative slack at WC and BC | pass per unit | four units laid out whole pass: `pv_slot` with the QP map rows (34,174 of 34,174 nets, no violation, WC setup +158 ps, BC hold +14.7 ps), `pv_ctl` with the map descriptor (18,836 nets, +818 ps, +15.2 ps), `pv_mem` with the map client (19,290 nets, +476 ps, +14.7 ps) and `pv_syn` (58,334 nets, +600 ps, +13.5 ps). The other seven units are laid out as sub-modules, four of them narrowed by a parameter for layout, each of which passes alone: `pv_fme_satd` (7,703 nets, +1,110 ps, +15.0 ps) and `pv_fme_skip` at 10 % utilization (2,671 nets, +455 ps, +13.0 ps) of pv_fme; `pv_xfm_mc` (13,470 nets, +1,100 ps, +15.6 ps), `pv_xfm_quant` at 2 of 16 lanes (5,454 nets, +130 ps, +16.0 ps) and `pv_xfm_quant8` at 2 of 16 lanes (6,833 nets, +454 ps, +15.7 ps) of pv_xfm; `pv_ime_sad41` (18,371 nets, +1,108 ps, +13.0 ps) and `pv_ime_coarse` with its difference units at 1 of 16 lanes (`pv_ime_coarse_diff`, 28,373 nets, +365 ps, +15.9 ps) of pv_ime; `pv_intra_sad` (4,648 nets, +1,273 ps, +16.6 ps), `pv_intra_pred` (27,840 nets, +804 ps, +14.7 ps) and `pv_intra_bins` (28,062 nets, +946 ps, +16.6 ps) of pv_intra; `pv_win_fetch` as luma fetch (4,162 nets, +854 ps, +18.3 ps) and as chroma fetch (4,337 nets, +728 ps, +17.2 ps) and `pv_win_chroma` (11,042 nets, +492 ps, +13.2 ps) of pv_win; `pv_dbf_filter` (4,031 nets, +1,112 ps, +14.7 ps) and `pv_dbf_wbuf` (13,707 nets, +1,145 ps, +16.0 ps) of pv_dbf; and `pv_cabac_arith` (2,262 nets, +1,013 ps, +18.6 ps), `pv_cabac_put` (4,143 nets, +310 ps, +17.4 ps) and `pv_cabac_coder` at 16 of 294 contexts (30,899 nets, +565 ps, +15.1 ps) of pv_cabac. What these leave out is in the known issues (`syn/README.rst`, Layout) | `make pnr UNIT=<unit or sub-module>`, as listed in `syn/README.rst`, Layout |
| Bits in any 30 pictures at constant bit rate | within 5% of 30 times RC_TARGET | worst 30-picture window +1.57% in `cbr_still_176`, -1.61% in `cabac_cbr_still_176`, -4.17% in `cbr_moving_176`, -3.14% in `cabac_cbr_moving_176`, -4.64% in `cbr_cut_176`, -3.55% in `cabac_cbr_cut_176` and -3.36% in `high_cbr_moving_176`. With rolling intra refresh the worst window is the one from picture 0: +3.30% in `cbr_refresh_moving_176`, +3.22% in `cabac_cbr_refresh_moving_176`, +3.15% in `high_cbr_refresh_moving_176`, +3.78% in `cbr_refresh_detailed_176` and +3.30% in `cbr_refresh_cut_176`. With a QP map over every picture, -4.55% in `cbr_map_176` (from picture 2) | `make test-top` |
| Coded picture buffer at constant bit rate | no overflow or underflow | none in the twenty-three constant-bit-rate cases, checked by an independent bucket fed from the NAL sizes of the RTL stream, two of them with a QP map (`cbr_refresh_map_neg_176` holds a -51 region over most rows with intra refresh, and stays at or below 80,000 of 160,000 bits with 617 forced skips); the lowest decoder-buffer level is 2,824 bits (`cabac_cbr_guard_cut_176`), and 24,560 of 100,000 bits among the refresh cases (`cbr_refresh_detailed_176`) | `make test-top` |

The QP, forced skip, filler and picture sizes of the rate control also match the reference model in `make test-slot_rc`, which drives QP map offsets over -51 to 51 in three of its twenty-one runs and sets ENABLE again into a used ring in three (89,710 checks over 304 pictures, 9,820 of them QP checks with an offset). In the fourteen QP map cases the QP of every macroblock record of the RTL equals the model's. The area of every
unit and of every sub-module over 20,000 cells is in `syn/README.rst` (Area).

## Known issues

| Item | Reason |
|---|---|
| QP_MIN target of `cbr_cut_176` | the case expects the model run to reach QP_MIN 24 in its 12 still pictures, but the lowest QP is 25. `dv/known_failures.txt` lists the case for this missed target only, so any other check that fails still fails the case. Its stream equals the model and its windows are inside 5% (-4.64%, the closest to the limit of the seven 32-frame cases inside it, together with -4.17% in `cbr_moving_176`). The margin left comes from the size of the first IDR picture, coded at the configured starting QP, against the IDR picture at frame 30 |
| Rate control | pv_slot_rc is synthesized only as part of pv_slot, whose worst path (+583 ps) runs from `i_ring_wrptr` to the picture sizes of the rate control. The forced skip in pv_fme is reached only by the top-level CBR cases, not by the pv_fme testbench. With PROFILE 1 and 2 the macroblock count is seven eighths of the bin count (the model streams take 0.65 to 0.88 bits per bin), so the start level of a picture can be off by the error of that factor until the exact size two pictures later corrects it. `make test-slot_rc` checks the rate control of every profile against the model in twenty-one runs, refresh runs with the QP floor, runs with QP map offsets and runs that set ENABLE again into a used ring among them, but the bin count of a coded macroblock that feeds it is checked at the top level alone |
| Bin count comparison | the top-level runner compares the bin count of every macroblock only in Main- and High-profile cases whose pictures are not cut, dropped or changed, so `cabac_err_src_late` and `cabac_err_src_slverr_row_wait` are not compared. The bin count of a coded macroblock, its mb_qp_delta bins included, is checked only at the top level, because the pv_intra testbench checks the bin count of I_PCM macroblocks alone |
| Rate target of `cabac_rate60_strip_1920x32` | the model run codes 123.8 bits per macroblock, just above the 98 to 122.5 bits of its `rate_60` target, since Intra 4x4 changed the mode choice. The RTL stream is bit-exact. `dv/known_failures.txt` lists the case for the missed `rate_60` target only, so any other check that fails still fails the case. The same strip at QP 39 (`cabac_rate60_strip_1920x32_qp39`) reaches the target and passes with a worst row latency of 3,306 cycles |
| Mutant 14 | waived as equivalent under the slot schedule (`dv/mutants/waivers.tsv`). A k-induction proof (`dv/mutants/proofs/14_left.sby`, run by hand) shows that its left column equals the design's outside the reconstruction rows, but that no reader takes the column in those cycles follows from the S3 schedule and its assertions, not from a proof |
| Mutation table | rows 45 to 92 were drawn on every module that had none, including the rebuilt pv_fifo and the reworked S3 modules, and rows 93 to 112 on pv_xfm, pv_xfm_chroma, pv_xfm_engine4 and pv_intra after the chroma moved into the Intra 4x4 loop and the 4x4 engine moved out of pv_xfm into pv_xfm_engine4. Every row is killed or proved equivalent with eqy, except rows 5 and 14, the two waivers the table allows. Row 103 is killed only by its own test of pv_xfm_chroma alone (`dv/mutants/tests/chroma_store`), because pv_xfm never drives the store that way. Rows 95 and 96 left the table when pv_intra stopped sending the intra chroma rows before the pass, rows 113 to 116 were drawn on the changed lines of pv_intra, 117 and 118 on the Intra 8x8 neighbour lines of pv_syn, 119 to 141 on the working level and QP floor of pv_slot_rc (rows 126, 130 and 132 left as gone), 142 to 152 on the QP map lines of pv_ctl, pv_mem, pv_slot, pv_slot_map and pv_slot_rc (row 151, which holds a zero offset as well as a negative one, proved equivalent), and 153 to 159 on the changed lines of pv_ctl, pv_fifo and pv_slot_rc that take the ring at ENABLE, accept a DESC_PUSH beside a take and clear the previous write pointer at a ring restart. Rows 1 to 152 were drawn while `draw.py` took every continuous assignment for a declaration, so none of them lies on an `assign` line; from row 153 on such lines are drawn too, but no row has been added on the `assign` lines of the earlier RTL. The eqy proof of row 97 covers the whole of pv_intra and takes about 90 to 120 s of processor time |
| Formal proofs | the NAL packer, CABAC engine and pv_fifo proofs are unbounded (`abc pdr`), and slot_order, slot_errors, mem_credit, ring_commit, mem_route_rd and mem_route_wr are proved by k-induction, so the read and write routing of pv_mem holds across request-tag wraps, 16 reads in flight and 16 outstanding writes per client. The check that RLAST comes on the beat its burst length gives (`r_last_ok`) is covered only by the bounded mem_route job (12 steps), because with the order-slot invariants it needs, the induction step gave no answer within 15 minutes. The carry and first-bit rules of the CABAC engine are checked in simulation only (`dv/formal/README.rst`) |
| Gate-level checks | `make gate` passes on the whole-block netlist, but its Icarus run peaks at 15.8 GB, so it runs only on a machine with about 17 GB free. `make gate-top` runs the 64x32 case with chosen unit netlists in place of their RTL (`GATE_UNITS`), and it passes with the netlist of each of the eleven units alone. The builds of the two largest, pv_ime and pv_xfm, take 30 and 46 minutes at 7.2 and 7.4 GB. The netlists of pv_slot, pv_intra and pv_syn in these runs are of their RTL before the changes of this release, except one run of pv_slot, pv_ctl and pv_mem together with the QP map and one of the present pv_slot and pv_ctl together, whose case codes no map and sets ENABLE once, and those of pv_ime and pv_xfm of the RTL before their layout parameters and the move of the 8x8 quantizer into `pv_xfm_quant8`. The case has not been run on the whole-block netlist, which neither simulator would finish on these machines (`syn/README.rst`, Gate-level check). These Verilator runs take the flop from a plain model of `DFFHQx4_ASAP7_75t_R` (`dv/gate/asap7_flops.v`), because with the table primitive of the library a flop fed from another flop can take its new value at the same edge in Verilator |
| Token FIFO | order and fill level are checked by an assertion against a reference queue in every run that contains pv_cabac, by a small banked FIFO in `make test-cabac`, and by `token_fifo`, a 24-step bounded check of a 16-entry shape in 4 groups under 2 branches (`make formal`). With stage and mark invariants the induction step gave no answer within 4 minutes, so no unbounded proof exists. `o_empty` of pv_cabac_fifo can be high for a few cycles while entries are still in the read tree, after direct pushes filled the output buffer. No entry is lost. `make test-cabac` measures the cost: 1 or 2 cycles when pops follow 8 direct pushes, and up to 7 idle coder cycles per picture in directed pictures that pause the token stream after a context load; the random and Main-profile token streams of the same test show none (`doc/microarchitecture.rst`, token FIFO) |
| cabac_zero_words | checked byte for byte in `make test-cabac` on two dense token pictures (452 and 7 words) and at the top level in `cabac_zero_words_noise`, whose P slices end with zero words that ffmpeg decodes. No case reaches them in a picture cut by an error |
| CABAC tables | the cabac_init_idc 1 and 2 columns of the context table are not checked by any decoded stream, because the encoder always signals cabac_init_idc 0 |
| Layout | `pv_slot`, `pv_ctl`, `pv_mem` and `pv_syn` are laid out whole; the `pv_syn` layout is of its RTL before the constrained Intra 8x8 mode prediction, a change of two lines whose synthesis gives +913 ps. The layouts of `pv_mem`, `pv_dbf_wbuf` and `pv_cabac_coder`, which hold `pv_fifo`, were not run again after `pv_fifo` took the `POP_FREES` parameter. With its default of 0 the RTL of `pv_mem`, `pv_dbf_wbuf`, `pv_cabac_coder` and `pv_cabac_ring` was proved equivalent by eqy (SAT partitions, depth 5, run by hand outside the make targets) to the RTL of commit b7ec0a3 that those layouts were made from, but their synthesis now gives other netlists (`pv_mem` 14,906 cells where the laid-out netlist had 14,527), so the layouts are of equivalent logic in a different netlist. The other seven units are larger than one machine routes (60,000 cells take about 18 GB), so each is laid out as sub-modules, four of them narrowed by a parameter that only layout runs set and whose default is the unit's logic (`CONTEXTS` of `pv_cabac_coder`, `LANES` of `pv_xfm_quant`, `pv_xfm_quant8` and `pv_ime_coarse`). These layouts hold the worst synthesis paths of pv_win (`pv_win_chroma`), pv_intra (`pv_intra_bins`, and `pv_intra_pred` for its generator paths) and pv_cabac (the token handshake to the record FIFO pop, inside `pv_cabac_coder`). The worst path of pv_ime, from the coarse search through its difference units to `rowsum_r`, is held by `syn/pv_ime_coarse_diff.sv` at 1 of 16 lanes, whose shared nets carry a sixteenth of their load, so its slack (+365 ps) does not carry over to the full search (+552 ps after synthesis of pv_ime). The worst paths of pv_fme and pv_dbf end in `pv_fme_skip` and `pv_dbf_wbuf`, whose layouts hold those ends but start the paths at their own input ports instead of the unit inputs. The quantizers of pv_xfm are laid out with 2 of 16 lanes, so their select and scale-table nets carry an eighth of the full load and their paths are 31 and 34 cells deep against 46 in the unit; their slack (+454 and +130 ps) does not carry over to the full quantizers, whose worst path in the synthesis of pv_xfm is at +186 ps. `pv_intra_i4` did not fit its 5,165 ports on the die edge at 40 % utilization and was stopped by the operating system in the detailed router at 12.3 GB at 18 %. A sub-module with RAM macros needs router memory for the die its macros set (`pv_win_chroma`, 9,123 cells, 7.5 GB). Nearly every flop of a unit takes a hold buffer at the fast corner, because the 50 ps clock uncertainty applies to hold as well, so `syn/pnr_repair.tcl` raises the flow's repair limit to half the cell count by wrapping its repair procedure |
| 8x8 transform engine | `pv_xfm_blk8` is instantiated once and shared. It stays at 16 samples per cycle, because 8 would miss the Intra 8x8 loop's reconstruction deadline by one cycle and the coding pass's level deadline (cycle 621). With it, `pv_xfm_engine8` takes 162,781 cells and 18,218 flops at sign-off settings (`make synth UNIT=pv_xfm`, `syn/README.rst` Area), and the netlist holds one instance of `pv_xfm_blk8`; about 2,560 of the flops delay the prediction and the inverse path is 32 bits wide, and no narrowing of those has been tried |
| Intra 8x8 with intra refresh | `make test-intra` reaches the column-edge rule of Intra 8x8 block 1 in 59 macroblocks (18 in mode 1, 22 in mode 6, 19 in mode 8) beside an available left neighbour and in 45 (16, 15 and 14) beside a hidden inter left neighbour, and fails below 10 in a mode of either group. `high_refresh_pan_176` runs High with rolling intra refresh at the top level, but does not require the rule to be reached |
| Intra luma in the coding pass | the pass codes the luma of an Intra 4x4 or Intra 8x8 macroblock again on the same engines instead of taking the loop's levels. This costs no cycles, because the pass length is set by the I_PCM fill and the record by the escape exchange, but keeping the loop's results would need a store of 256 levels and 256 reconstructed samples (5,376 bits). |
| Intra 4x4 checks | the model's cross-check of Intra 4x4 was written from the same reading of the algorithm specification as the model, and it does not recompute the cost of an Intra 4x4 candidate that lost or fell back to I_PCM |
| Interrupt clears at the top level | the `irq_meet_*` cases clear ROW_DONE, FRAME_DONE, RING_NEAR_FULL, BUS_ERROR, DEADLINE_MISS, CONFIG_ERROR and FRAME_ABANDONED in the cycle of one of their events, and every bit stays set. Each case runs twice, with its clears on even and then on odd cycles, and a cause needs an event in the cycle of a clear in one of the two runs. SLOT_OVERRUN needs a hardware fault and is checked in `make test-ctl` only. DEADLINE_MISS events are not counted on their own, because the reads queued behind a late read also miss their deadlines |
| CI time | the latest clean-clone run took 2,454 s of wall time and 16,939 s of processor time against the aims of half an hour and 10,000 s. Every step, `make formal` with its unchanged proofs included, took about 1.6 times the processor time of the run before (10,560 s), so most of the rise is the speed of this machine. On two cores of this speed the run would take about 141 minutes per core, beyond CI's limit of 120 minutes, so CI fits only on a machine with more cores or a faster one until the top-level and mutant runs are cut down |
| QP map | pv_slot reads the map offset of the macroblock that enters S1 from a register loaded in the cycle before the slot boundary, so the last R beat of a map row must be accepted four cycles before the slot in which its first macroblock enters S1, where pv_mem lets the other reads take their last beat up to the last cycle before their slot, and pv_slot reports a later map row as a late read itself (`doc/interface.rst`, QP map). The two map rows of 120 offsets take 1,680 of the 3,361 flops of pv_slot (27,415 cells after synthesis), whose layout has +158 ps on the rate-control path from `i_ring_wrptr`. The QP properties of pv_slot_rc are checked in simulation only, and `slot_order` ties the map off. The gate-level case codes no map. `cbr_map_176` lands its worst window at -4.55%, near the 5% limit. pv_slot_map has a testbench of its own (`make test-slot_map`) beside `make test-slot`, which holds the map frames that its mutant rows run against |
| ENABLE set again | clearing ENABLE only stops new frames from starting. The interface specification does not say what happens when ENABLE is set again while a frame is still in the pipeline or its NAL units are still being committed, where the ring write pointer restarts at 0 under them. `enable_after_queue`, `cbr_enable_new_ring` and the ring runs of `make test-slot_rc` set it again only after every NAL unit before it has been committed |
| Model | `dv/model/pv_sequence.py` repeats the picture bookkeeping of the encoder for runs with register changes and cut pictures; a change to one must be followed in the other |
