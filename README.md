# Idstein-AVCD

Idstein-AVCD is an H.264/AVC High profile video decoder IP block in
SystemVerilog. It reads a picture's Annex B byte stream from memory, parses
every slice header, decodes the slice data, reconstructs and deblocks the
macroblocks and writes the frame in NV12. The host parses the parameter sets,
manages the decoded picture buffer and hands the block one descriptor per
picture through a ring in memory.

One RTL source serves two builds through the top-level parameter `SMALL`: the
large build (`SMALL = 0`, 3840x2160 at 60 frames per second, 32 KB reference
cache, two CABAC bins per cycle) and the small build (`SMALL = 1`, 1920x1080
at 60, 8 KB cache, line stores spilled to memory).

## Block diagram

```
 APB4 --> ids_cmd ---- picture context, DPB table, scaling ------+
             |  status record, irq, counters                     |
             v                                                   v
 AXI4 <-> ids_axi <-- stream ---- ids_bsr --- bit window, slice tables
          (arbiter,                  |
           write-back,     ids_cavlc | ids_cabac <--> ids_mbp (neighbour context)
           row spill)                | syntax             | coefficients
             ^  ^  ^                 v                    v
             |  |  |              ids_mbp ---------> residual buffer (ids_itq)
             |  |  |  co-located <->   | records            |
             |  |  |                   v                    v
             |  |  +-- cache fills -- ids_ref -> ids_mci   ids_itq
             |  |                             \ prediction  / residual
             |  |                              v           v
             |  |                               ids_ipr (intra, recon)
             |  +---------- frame rows ---- ids_dbf <------+
             +------------- line spill (small build), motion records
```

## Features

The features below are built and decode bit-exactly against ffmpeg in the
top-level tests, unless the known-issues list in the verification document
says otherwise.

- APB4 registers, a ring of four picture descriptors in memory, parameter
  block and DPB table fetch with set-up checks and rejection, status records,
  error counters by class, a level interrupt, hardware and soft reset.
- One AXI4 manager (128-bit data, 40-bit addresses, 6-bit IDs) with separate
  ID ranges per traffic class, an outstanding-read limit of 32 or 8 with one
  reserved slot per class, and write-back of four macroblocks per 64-byte
  burst.
- Stream DMA, emulation prevention removal, the complete frame slice header,
  POC types 0 to 2, list initialization and modification from the host's DPB
  table, and the prediction weight table.
- CAVLC and CABAC (two bins per cycle in the large build) for I, P and B
  slices, I_PCM included, with the macroblock commit rule that keeps a failed
  macroblock out of the back end.
- Motion vector prediction, P_Skip, spatial and temporal direct, co-located
  records in memory, intra mode and QP derivation, concealment.
- Inverse quantization with scaling matrices, 4x4 and 8x8 transforms and the
  DC transforms, one 4x4 block per cycle in the large build.
- A set-associative reference cache with partition-sized fetch and clamping,
  six-tap and bilinear interpolation, explicit and implicit weighting.
- Every intra mode with the 8x8 reference filter and reconstruction.
- Deblocking of progressive and MBAFF frames in every deblocking mode,
  including edges between frame and field macroblock pairs.
- MBAFF frames in both builds: pair neighbours for the entropy decoders,
  intra prediction and motion prediction, spatial and temporal direct with
  frame and field co-located pairs, field weights, constrained intra beside
  mixed pairs, and write-back of interleaved field rows.
- Slices that start at or before a decoded macroblock are dropped by both
  entropy decoders; damaged slices are closed, flagged and concealed.
- Line stores of 16 columns in the small build, spilled to memory by the row
  spill engine in `ids_axi` for pictures up to 2048 pixels wide.

Not done yet: timing closure (the CAVLC decoder's loop to the bit window
misses 3.0 ns, and the whole design has not been timed on this revision),
CAVLC at about one coefficient per cycle, and two damaged-stream cases that
still differ from the reference model. The full list is in
`doc/verification.rst`, section 8.

## Measured results

The figures below were measured by the make targets named. The cycle figures
use the harness's fixed 200-cycle memory latency on the throughput set (x264,
IBBP, CABAC, 640x368 with 920 macroblocks a picture, and 3840x64 or 1920x128
with 960). The large build's 640x368 figures and the CABAC figures come from
the revision before the row spill engine and were not rerun on this one. The
small build's 640x368 figures, and its 1920x128 figures except QP 26, come from
the revision whose deblocking spill record had 9 beats; with the 17-beat record
of MBAFF deblocking, which travels as two bursts, the 1920x128 QP 26 stream
rose from 373.2 to 468.3 cycles per macroblock.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Cycles per macroblock, large build, QP 22 / 26 / 30 | at most 150 | 134.8 / 123.3 / 102.7 | `make test-top-later` (`perf-large-qp*`) |
| Reference bytes per inter macroblock, large build, QP 22 / 26 / 30 | at most 1,000 | 729.5 / 727.1 / 581.0 | `make test-top-later` (`perf-large-qp*`) |
| CABAC bins per cycle, QP 22 I slices, large build | at least 1.5 | 1.82 | `make test-cabac` |
| Cycles per macroblock, large build, CAVLC QP 22 IBBP, I / P / B | at most 150 | 112.9 (98.8 / 100.8 / 125.6) | `make test-top-later` (`perf-cavlc-qp22`) |
| CAVLC cycles per coefficient, x264 streams at QP 2 / 18 / 30 | about one (design aim) | 1.18 / 1.30 / 1.61 | `make test-cavlc` |
| Cycles per macroblock, small build, QP 22 / 26 / 30, 640x368 | at most 600 | 429.9 / 421.9 / 335.6 | `make test-top-later` (`perf-small-qp*`) |
| Reference bytes per inter macroblock, small build, QP 22 / 26 / 30, 640x368 | at most 1,000 | 818.1 / 774.0 / 596.9 | `make test-top-later` (`perf-small-qp*`) |
| Cycles per macroblock, large build, 3840x64, QP 22 / 26 / 30 | at most 150 | 126.4 / 127.5 / 100.0 | `make test-top-later` (`perf-large-3840-qp*`) |
| Reference bytes per inter macroblock, large build, 3840x64, QP 22 / 26 / 30 | at most 1,000 | 662.7 / 587.5 / 550.4 | `make test-top-later` (`perf-large-3840-qp*`) |
| Cycles per macroblock, small build, 1920x128, QP 22 / 26 / 30 | at most 600 | 377.4 / 468.3 / 332.8 (QP 22 and 30 from the revision with the 9-beat deblocking record) | `make test-top-later` (`perf-small-1920-qp*`) |
| Reference bytes per inter macroblock, small build, 1920x128, QP 22 / 26 / 30 | at most 1,000 | 632.2 / 660.8 / 639.6 | `make test-top-later` (`perf-small-1920-qp*`) |
| Spill bytes per macroblock, small build, 1920x128 (QP 26) and 640x368 (`perf-cavlc-small`) | none set | 924.0 and 1,010.1 | `make test-top-later` (`perf-small-1920-qp26`), `make test-top-full` (`perf-cavlc-small`) |
| Whole design at 3.0 ns, ASAP7 slow corner, large build, unit netlists timed together before placement | no negative slack | -192.3 ps on the CAVLC to bit window loop (148 endpoints), `ids_axi` not synthesized; every other path met (revision before the CAVLC residual pipeline and the restructured `ids_dbf`) | `make synth` |
| CABAC arithmetic engine at 3.0 ns, ASAP7, routed | no negative slack | +29 ps setup, no hold violation, no DRC (revision before the per-outcome second bin kind was added) | `make synth-unit` |

The tests below pass on this revision.

| Set | Result | Make target |
|---|---|---|
| Unit tests of the units the row spill engine touches (`test-dbf`, `test-ipr`, `test-mbp`, `test-unit-axi`), both builds | every target passes; the other unit tests, the model check and the project-written streams were not rerun on this revision | `make test` |
| Top-level default set: CAVLC I and P, slices, 8x8 transform, scaling matrices, constrained intra, deblocking modes, 64x64 to 3840x32, power-of-two pitch, both resets, rejection, queue of four, row spill of the small build at 1920 and 2048 wide under stalls of each AXI channel, random backpressure and both resets | 37 of 37 | `make test-top` |
| Top-level full set: project-written streams, damaged streams, corner cases, MBAFF | 52 of 84 at the last full run before the row spill engine, not rerun in full; on this revision `size-2048-small`, `perf-cavlc-small`, `mbaff-256-small`, `sg-mbaff-mixed-small` and the new `mbaff-spill-small` and `mbaff-spill-b-small` were run one by one and pass | `make test-top-full` |
| Top-level later set: CABAC I, P and B, spatial and temporal direct, explicit and implicit weighting, 16 references, widths to 4096, throughput at full width | not rerun in full on this revision; `mbaff-small` and `perf-small-1920-qp26` were run one by one and pass | `make test-top-later` |
| Reference model against ffmpeg, MBAFF included | 56 of 56 streams (not rerun on this revision) | `make model-check` |

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, file lists `rtl/ids.f` and `rtl/<unit>/<unit>.f` |
| `include/ids_regs.h` | register and memory-structure header for software |
| `dv/model/` | C++ reference model written from the standard |
| `dv/harness/` | Verilator host harness, AXI memory model, top-level runner |
| `dv/checkers/` | bound assertion modules |
| `dv/tests/` | unit tests, top-level test list, project-written cases, known issues |
| `dv/streamgen/` | generator of project-written streams |
| `doc/` | datasheet: interface, architecture, verification, design review |
| `syn/` | elaboration checks, ASAP7 flow settings and constraints, synthesis and timing scripts, RAM macro models |

## Running the checks

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
Verible, g++ and ffmpeg with libx264 (Debian package `ffmpeg`). CI
(`.ci/run`) runs

```
make lint test elab formal mutants
```

`make lint` runs Verilator `-Wall` and slang on both builds, with and without
the RAM macro models. `make test` runs every unit test, the reference model
check against ffmpeg, the project-written streams and all three top-level sets
(default, full and later, `make test-top-all`). Tests listed in
`dv/tests/known_issues.txt` are reported as expected failures. `make elab`
runs the Yosys elaboration checks, `make formal` the SymbiYosys proofs of
`dv/formal`, and `make mutants` applies each deliberate test bug of
`dv/mutants/mutants.tsv` to a copy of the RTL and runs its test.

Outside CI: `make coverage` (line, branch and cover point figures, a run of
more than an hour), `make synth` (ASAP7 synthesis and timing of both builds),
`make mutant-proofs` (eqy proofs of the waived mutants) and
`make test-top-macros` (the default set on the RAM macro models).
