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

Not built yet: the row spill engine of the small build (which therefore
decodes pictures up to 256 pixels wide) and timing closure of the CAVLC
decoder's loop to the bit window. The full list is in `doc/verification.rst`,
section 8.

## Measured results

The figures below were measured on this revision by the make targets named.
The cycle figures use the harness's fixed 200-cycle memory latency on the
throughput set (x264, 640x368, IBBP, CABAC, 920 macroblocks a picture).

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Cycles per macroblock, large build, QP 22 / 26 / 30 | at most 150 | 134.8 / 123.3 / 102.7 | `make test-top-later` (`perf-large-qp*`) |
| Reference bytes per inter macroblock, large build, QP 22 / 26 / 30 | at most 1,000 | 729.5 / 727.1 / 581.0 | `make test-top-later` (`perf-large-qp*`) |
| CABAC bins per cycle, QP 22 I slices, large build | at least 1.5 | 1.82 | `make test-cabac` |
| Cycles per macroblock, large build, CAVLC QP 22 IBBP, I / P / B | at most 150 | 112.9 (98.8 / 100.8 / 125.6) | `make test-top-later` (`perf-cavlc-qp22`) |
| CAVLC cycles per coefficient, x264 streams at QP 2 / 18 / 30 | about one (design aim) | 1.18 / 1.30 / 1.61 | `make test-cavlc` |
| Cycles per macroblock, small build | at most 600 | not measured (row spill engine not built) | `perf-small-qp*` |
| Whole design at 3.0 ns, ASAP7 slow corner, large build, unit netlists timed together before placement | no negative slack | -192.3 ps on the CAVLC to bit window loop (148 endpoints), `ids_axi` not synthesized; every other path met (revision before the CAVLC residual pipeline and the restructured `ids_dbf`) | `make synth` |
| CABAC arithmetic engine at 3.0 ns, ASAP7, routed | no negative slack | +29 ps setup, no hold violation, no DRC (revision before the per-outcome second bin kind was added) | `make synth-unit` |

The tests below pass on this revision.

| Set | Result | Make target |
|---|---|---|
| Unit tests of every unit, top-level default set, reference model check, project-written streams | 17 passed, 0 failed, 1 expected failure (`test-mbp-trace-small-wide`) | `make test` |
| Top-level default set: CAVLC I and P, slices, 8x8 transform, scaling matrices, constrained intra, deblocking modes, 64x64 to 3840x32, power-of-two pitch, both resets, rejection, queue of four | 27 of 28 at the last full run; `slices`, the one failure, passes on this revision | `make test-top` |
| Top-level full set: project-written streams, damaged streams, corner cases, MBAFF | 52 of 84 at the last full run; its 16 MBAFF tests, run one by one on this revision, pass since | `make test-top-full` |
| Top-level later set: CABAC I, P and B, spatial and temporal direct, explicit and implicit weighting, 16 references, widths to 4096 | every case except the small build past 16 columns (`mbaff` and `mbaff-small` run one by one on this revision) | `make test-top-later` |
| Reference model against ffmpeg, MBAFF included | 56 of 56 streams | `make model-check` |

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

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Verible,
g++ and ffmpeg with libx264 (Debian package `ffmpeg`). CI runs

```
make lint test elab
```

`make lint` runs Verilator `-Wall` and slang on both builds, `make test` the
unit tests, the top-level tests against ffmpeg, the project-written streams
and the reference model check, and `make elab` the Yosys elaboration checks.
Tests listed in `dv/tests/known_issues.txt` are reported as expected failures.
