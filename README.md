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
| `dv/` | unit testbenches (`dv/unit`), top-level testbench (`dv/top`), reference model (`dv/model`), test inputs (`dv/tests`) |
| `doc/` | interface, microarchitecture, algorithm specification, design review |
| `syn/` | elaboration and synthesis scripts |
| `sw/` | C register header |

## Building and testing

The test command is `make lint elab test`, which `.ci/run` calls after
installing its packages. It needs Verilator 5, Yosys with the slang front end,
slang, Python 3 with NumPy, and ffmpeg.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/pv_top.f` |
| `make elab` | Yosys reads the whole design and rejects latches, loops and bad drivers |
| `make test` | every unit testbench under `dv/unit`, then the top-level cases against the reference model and ffmpeg |
| `make test-NAME` | one unit testbench |
| `make test-top` | the top-level cases only |
| `make model-check` | the reference model's streams decoded by ffmpeg against its own reconstruction |

## Features

Features are listed with their state in this release.

## Measured results

No figure has been measured yet.

## Known issues

See the list below.
