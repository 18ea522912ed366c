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
- Slices that start below the decoding position are dropped by both
  entropy decoders; damaged slices are closed, flagged and concealed.
- Line stores of 16 columns in the small build, spilled to memory by the row
  spill engine in `ids_axi` for pictures up to 2048 pixels wide.

Not done yet: CAVLC does not reach about one coefficient per cycle. The
layout of the design (`make pnr`) has passed on 25 of its 90 blocks of
`syn/blocks.txt` with the present constraints (section Layout below),
`mbp_colr_large` fails in global routing, and the others have not been laid
out. The `make synth` figures below were measured
before the constraints gave the ports a drive and a load and before the
later RTL changes. The reset nets between units are timed by no run. A
release needs every block laid out and the
synthesis and gate-level runs on its own revision.
The full list is in the Top-Level Verification document, section 8.

## Measured results

The figures below were measured by the make targets named, in the CI run of
revision `5e4925b` unless the row says otherwise. The cycle figures use the harness's fixed
200-cycle memory latency on the throughput set (x264, IBBP, CABAC, 640x368
with 920 macroblocks a picture, and 3840x64 or 1920x128 with 960), each stream
measured alone.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Cycles per macroblock, large build, 640x368, QP 22 / 26 / 30 | at most 150 | 134.4 / 122.7 / 102.0 | `make test-top-later` (`perf-large-qp*`) |
| Cycles per macroblock, large build, 3840x64, QP 22 / 26 / 30 | at most 150 | 125.8 / 127.0 / 98.8 | `make test-top-later` (`perf-large-3840-qp*`) |
| Cycles per macroblock, large build, CAVLC QP 22 IBBP, I / P / B | at most 150 | 112.2 (96.8 / 99.6 / 125.6) | `make test-top-later` (`perf-cavlc-qp22`) |
| Cycles per macroblock, small build, 640x368, QP 22 / 26 / 30 | at most 600 | 504.8 / 485.6 / 454.0 | `make test-top-later` (`perf-small-qp*`) |
| Cycles per macroblock, small build, 1920x128, QP 22 / 26 / 30 | at most 600 | 483.0 / 468.1 / 451.0 | `make test-top-later` (`perf-small-1920-qp*`) |
| Reference bytes per inter macroblock, large build, 640x368, QP 22 / 26 / 30 | at most 1,000 | 730.2 / 730.2 / 581.0 | `make test-top-later` (`perf-large-qp*`) |
| Reference bytes per inter macroblock, large build, 3840x64, QP 22 / 26 / 30 | at most 1,000 | 662.7 / 611.1 / 550.4 | `make test-top-later` (`perf-large-3840-qp*`) |
| Reference bytes per inter macroblock, small build, 640x368, QP 22 / 26 / 30 | at most 1,000 | 818.8 / 773.7 / 592.5 | `make test-top-later` (`perf-small-qp*`) |
| Reference bytes per inter macroblock, small build, 1920x128, QP 22 / 26 / 30 | at most 1,000 | 669.0 / 681.9 / 641.6 | `make test-top-later` (`perf-small-1920-qp*`) |
| Spill bytes per macroblock, small build, 640x368 / 1920x128 | none set | 1,010.1 / 924.0 | `make test-top-later` (`perf-small-*`) |
| Mean outstanding reads, small build (limit 8), 640x368 / 1920x128 | none set | 4.91 to 5.61 / 4.47 to 4.81 | `make test-top-later` (`perf-small-*`) |
| CABAC bins per cycle, QP 22 I slices, large build | at least 1.5 | 1.82 | `make test-cabac` (`i22-throughput`) |
| CAVLC cycles per coefficient, x264 streams at QP 2 / 18 / 30 / CRF 24 | about one (design aim) | 1.16 / 1.26 / 1.54 / 1.78 | `make test-cavlc` |
| Whole design at 3.0 ns, ASAP7 slow corner, small build, unit netlists timed together before placement | no negative slack | +264.8 ps, worst path the reference miss table to the tag bank presence bits; 1,094,626 cells, 142,666 flops, 160 macros; revision `02117a5`, ports without drive or load | `make synth` |
| Whole design at 3.0 ns, ASAP7 slow corner, large build, unit netlists timed together before placement | no negative slack | +191.5 ps, worst path the CABAC engine to bit window loop; 1,213,843 cells, 146,273 flops, 182 macros; stitched on revision `1c0e7f7` from unit netlists of revisions `2d48877` to `1c0e7f7` with the RTL of `1c0e7f7`, ports without drive or load | `make synth` |
| Unit runs at 3.0 ns, each port given 600 ps outside the unit, both builds | no negative slack | every unit meets; lowest `ids_cabac` +167.0 ps (large), `ids_axi` +261.7 ps (large), `ids_ref` +264.8 ps (small), `ids_cavlc` +323.4 ps; large build with the RTL of revision `1c0e7f7`, small build on revision `02117a5`, before the later changes of `ids_cmd`, `ids_mbp`, `ids_mci_seq`, `ids_bsr_nal` and `ids_itq_idct8`, ports without drive or load | `make synth` |
| Blocks of `syn/blocks.txt` laid out, ASAP7, 3.0 ns, WC and BC corners, routed | every net routed, no DRC, no negative setup or hold slack | 25 of 90 pass with every input driven by BUFx2 and every output loaded with 3.9 fF (lowest setup slack `cabac_large` +72.6 ps, `spill_path_small` +114.0 ps); `cabac_loop_large` +126.4 ps on the CABAC engine to bit window loop; `mbp_colr_large` fails global routing (3,516 overflows at 45 % utilization, 3,668 at 25 %); the rest not run (table in section Layout) | `make pnr` |
| Whole large-build netlist, top-level test `ippp-ref1` (CAVLC I and P) in Verilator, and reset from unknown values in Icarus with the ASAP7 cell models | every frame equal to ffmpeg's; every control output known after reset | pass on the netlists of the RTL of revision `1c0e7f7`, each passing the per-netlist input check on that revision: 23,151 cycles, every picture equal (`gls-top`, 52 min 17 s); every control output 0 in reset and known after it (`gls-reset`, 24 min 11 s); the RTL of `ids_cmd`, `ids_mbp`, `ids_cavlc` and `ids_cabac` has changed since, so they are stale | `make gls-top`, `make gls-reset` |
| Top-level test `ippp-ref1` with the `ids_cavlc` or the `ids_cmd` netlist inside the RTL design | every frame equal to ffmpeg's | pass, 22,554 cycles each (earlier revision; the `ids_cmd` RTL has changed since) | `make gls-unit` |

The sets below were run by the make targets named, in the CI run of revision
`5e4925b`.

| Set | Result | Make target |
|---|---|---|
| Unit tests, reference model check against ffmpeg (56 streams, MBAFF included), project-written streams (95), and the top-level sets | 19 of 19 target groups pass | `make test` |
| Top-level default, full and later sets: CAVLC and CABAC I, P and B, slices, 8x8 transform, scaling matrices, constrained intra, deblocking modes, widths 64 to 4096, power-of-two and wide pitches up to 0xFFC0, both resets, rejection, queue of four, row spill at 1920 and 2048 wide under AXI stalls and error responses, AXI error responses on every region, register rules, truncated, damaged and project-written streams, byte-stream framing (trailing zeros, filler and ignored NAL units, emulation prevention bytes), slices moved forward and cut, slices dropped after the last macroblock, pictures of 256 macroblock rows, one-edge resets after a status record, the co-located read bound, co-located reads answered after the picture's other work with error responses, region ownership and error attribution by picture on every row, corner cases, MBAFF in both builds, throughput | 330 rows: 330 passed, 0 failed, no expected failure, 59 of 59 cover points | `make test` (`test-top-cov`, `test-top-rest`) |
| Formal proofs (FIFOs, AXI read IDs, reference miss table, reference cache line locks, slice bank release and markers, slice sequencer markers) | 17 of 17 tasks pass | `make formal` |
| Line and branch coverage of the RTL over the unit tests, the default set and 30 further top-level rows | 98.4 % of lines and 97.5 % of branches, every unit at or above 90 %, 59 of 59 cover points | `make coverage` |
| Deliberate test bugs, one per row of `dv/mutants/mutants.tsv`, each on a copy of the RTL | 33 rows: 31 killed, 2 waived as equivalent (M13, M15, both proved by `make mutant-proofs`), 0 failed | `make mutants` |

## Layout

The design is laid out block by block with the stock OpenROAD flow on ASAP7
(`make pnr`, one configuration and one constraints file in `syn/orfs`), at
3.0 ns with the slow (WC) and fast (BC) corners. A block holds at most about
40,000 cells: a unit whole where it fits, otherwise its large children each
as a block and its own logic with those children removed, and a module
instantiated per lane or bank once. The port delays of a block are referred
to a register of the block, every input is driven by the flow's BUFx2 and
every output drives 3.9 fF, and the resets are timed like any other input
inside the block. Paths between blocks are timed only by `make synth`, before
placement, the reset nets between units by no run, and no layout of the whole
design has been made (implementation document, sections 1 and 5). The table
lists every block with the figures of `make pnr-summary`; a
result counts when every net is routed, the router reports no DRC violation
and neither corner has negative setup or hold slack. A block marked "not run"
has not been laid out yet. The blocks of revisions `7a38cd8` and `c8478f1`
were laid out before the last RTL changes. The flow's synthesized netlist of
each is byte for byte the same at revision `5e4925b`, the last RTL change, so
their results stand. The blocks of revision `5e4925b` were run in a copy
whose source and flow hashes are those of that revision (implementation
document, section 5.4).

| Block | Build | Parameters | Cells | Result | Revision |
|---|---|---|---|---|---|
| `cabac_loop_large` | large | SMALL=0 | 19,277 | pass | `c8478f1` |
| `spill_path_small` | small | SMALL=1 | 11,318 | pass | `7a38cd8` |
| `axi_large` | large | SMALL=0 | -- | not run | -- |
| `axi_small` | small | SMALL=1 | -- | not run | -- |
| `axi_spill_large` | large | SMALL=0 | -- | not run | -- |
| `axi_spill_small` | small | SMALL=1 | -- | not run | -- |
| `axi_wr` | both | SMALL=0 | -- | not run | -- |
| `bsr` | both | SMALL=0 | -- | not run | -- |
| `bsr_dma` | both | SMALL=0 | 4,439 | pass | `7a38cd8` |
| `bsr_list` | both | SMALL=0 | -- | not run | -- |
| `cabac_coef` | both | SMALL=0 | 14,579 | pass | `7a38cd8` |
| `cabac_ctl` | both | SMALL=0 | 18,138 | pass | `c8478f1` |
| `cabac_ctx_large` | large | SMALL=0 | -- | not run | -- |
| `cabac_ctx_small` | small | SMALL=1 | -- | not run | -- |
| `cabac_init` | both | SMALL=0 | 9,763 | pass | `7a38cd8` |
| `cabac_large` | large | SMALL=0 | 4,217 | pass | `c8478f1` |
| `cabac_mb_large` | large | SMALL=0 | -- | not run | -- |
| `cabac_mb_small` | small | SMALL=1 | -- | not run | -- |
| `cabac_resid_large` | large | SMALL=0 | -- | not run | -- |
| `cabac_resid_small` | small | SMALL=1 | -- | not run | -- |
| `cabac_small` | small | SMALL=1 | 3,095 | pass | `c8478f1` |
| `cavlc` | both | - | -- | not run | -- |
| `cmd_fetch_large` | large | SMALL=0 | -- | not run | -- |
| `cmd_fetch_small` | small | SMALL=1 | -- | not run | -- |
| `cmd_large` | large | SMALL=0 | -- | not run | -- |
| `cmd_regs_large` | large | SMALL=0 | -- | not run | -- |
| `cmd_regs_small` | small | SMALL=1 | -- | not run | -- |
| `cmd_small` | small | SMALL=1 | -- | not run | -- |
| `dbf` | both | SMALL=0 | -- | not run | -- |
| `dbf_buf` | both | SMALL=0 | -- | not run | -- |
| `dbf_edge_large` | large | SMALL=0 | -- | not run | -- |
| `dbf_edge_small` | small | SMALL=1 | -- | not run | -- |
| `dbf_emit` | both | SMALL=0 | -- | not run | -- |
| `dbf_store_large` | large | SMALL=0 | -- | not run | -- |
| `dbf_store_small` | small | SMALL=1 | -- | not run | -- |
| `ent_mux` | both | - | 11,362 | pass | `c8478f1` |
| `ipr_large` | large | SMALL=0 | -- | not run | -- |
| `ipr_mbpred` | both | SMALL=0 | -- | not run | -- |
| `ipr_nxn` | both | SMALL=0 | -- | not run | -- |
| `ipr_small` | small | SMALL=1 | -- | not run | -- |
| `itq` | both | SMALL=0 | -- | not run | -- |
| `itq_buf` | both | SMALL=0 | -- | not run | -- |
| `itq_coll_large` | large | SMALL=0 | -- | not run | -- |
| `itq_coll_small` | small | SMALL=1 | -- | not run | -- |
| `itq_idct4` | both | SMALL=0 | -- | not run | -- |
| `itq_idct8_1d` | both | - | -- | not run | -- |
| `itq_idct8_large` | large | SMALL=0 | 5,681 | pass | `7a38cd8` |
| `itq_idct8_small` | small | SMALL=1 | 3,759 | pass | `7a38cd8` |
| `itq_lane_large` | large | SMALL=0 | 3,787 | pass | `7a38cd8` |
| `itq_lane_small` | small | SMALL=1 | -- | not run | -- |
| `itq_outbuf_large` | large | SMALL=0 | -- | not run | -- |
| `itq_outbuf_small` | small | SMALL=1 | -- | not run | -- |
| `itq_rowbuf_large` | large | SMALL=0 | 7,835 | pass | `7a38cd8` |
| `itq_rowbuf_small` | small | SMALL=1 | 7,148 | pass | `7a38cd8` |
| `itq_scale_large` | large | SMALL=0 | -- | not run | -- |
| `itq_scale_small` | small | SMALL=1 | -- | not run | -- |
| `itq_seq_large` | large | SMALL=0 | -- | not run | -- |
| `itq_seq_small` | small | SMALL=1 | -- | not run | -- |
| `mbp_colr_large` | large | SMALL=0 | -- | fail | `5e4925b` |
| `mbp_colr_small` | small | SMALL=1 | 30,601 | pass | `5e4925b` |
| `mbp_direct` | both | SMALL=0 | -- | not run | -- |
| `mbp_large` | large | SMALL=0 | 46,485 | pass | `5e4925b` |
| `mbp_mvp` | both | SMALL=0 | -- | not run | -- |
| `mbp_mvpred` | both | SMALL=0 | -- | not run | -- |
| `mbp_nbctx_large` | large | SMALL=0 | -- | not run | -- |
| `mbp_nbctx_small` | small | SMALL=1 | -- | not run | -- |
| `mbp_nbr_large` | large | SMALL=0 | -- | not run | -- |
| `mbp_nbr_small` | small | SMALL=1 | -- | not run | -- |
| `mbp_out` | both | SMALL=0 | -- | not run | -- |
| `mbp_small` | small | SMALL=1 | -- | not run | -- |
| `mci` | both | SMALL=0 | 0 | pass | `7a38cd8` |
| `mci_buf` | both | SMALL=0 | -- | not run | -- |
| `mci_filt_lane` | both | SMALL=0 | -- | not run | -- |
| `mci_filt_large` | large | SMALL=0 | -- | not run | -- |
| `mci_filt_small` | small | SMALL=1 | 13,501 | pass | `7a38cd8` |
| `mci_rows` | both | SMALL=0 | -- | not run | -- |
| `mci_seq_large` | large | SMALL=0 | -- | not run | -- |
| `mci_seq_small` | small | SMALL=1 | -- | not run | -- |
| `mci_wgt` | both | SMALL=0 | -- | not run | -- |
| `mci_wp_lane` | both | SMALL=0 | 1,963 | pass | `7a38cd8` |
| `mci_wp_large` | large | SMALL=0 | -- | not run | -- |
| `mci_wp_small` | small | SMALL=1 | -- | not run | -- |
| `ref_data_large` | large | SMALL=0 | -- | not run | -- |
| `ref_data_small` | small | SMALL=1 | -- | not run | -- |
| `ref_large` | large | SMALL=0 | 17,232 | pass | `7a38cd8` |
| `ref_small` | small | SMALL=1 | 7,482 | pass | `7a38cd8` |
| `ref_tag_bank_large` | large | SMALL=0 | 13,852 | pass | `7a38cd8` |
| `ref_tag_bank_small` | small | SMALL=1 | 4,118 | pass | `7a38cd8` |
| `ref_tag_large` | large | SMALL=0 | 13,636 | pass | `7a38cd8` |
| `ref_tag_small` | small | SMALL=1 | 12,601 | pass | `7a38cd8` |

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
Verible, g++, ccache and ffmpeg with libx264 (Debian packages `ffmpeg` and
`ccache`). CI (`.ci/run`) runs

```
make lint test elab formal mutants coverage
```

one target at a time, prints each target's verdict with its wall and
processor time, and ends with `N passed, N failed`. `make lint` runs
Verilator `-Wall` and slang on both builds, with and without the RAM macro
models, and compares every offset and field position of
`include/ids_regs.h`, and every field width that it encodes, with the tables
of the Interface Specification (`dv/tests/check_header.py`). `make test` runs every unit test, the
reference model check against ffmpeg, the project-written streams and all
three top-level sets. The unit tests, the default set and the rows of
`dv/coverage/top_runs.txt` run on builds with coverage counters
(`test-top-cov`), and the other rows on plain builds (`test-top-rest`).
Tests listed in `dv/tests/known_issues.txt` are reported as expected
failures. `make elab` runs the Yosys elaboration checks
(latches, combinational loops, undriven and multiply driven nets) on both
builds side by side, `make formal` the SymbiYosys proofs of `dv/formal`, and
`make mutants` applies each deliberate test bug of `dv/mutants/mutants.tsv` to
a copy of the RTL and runs its test. The unmutated tests of a unit run there
again only when `make test` did not pass them on the same sources. `make
coverage` merges the counts that `make test` left, running first any group
without counts, and fails when a test fails, a cover point is missed, or a
unit below 90 percent of its lines or branches is not a known issue. The C++
builds go through ccache (`build/ccache`).

One CI run of revision `5e4925b` on a clean clone with an empty HOME, on
eight cores beside one layout run of six cores, passed every target in 27
minutes of wall time and 130 processor-minutes (user and system): 116 for
`make test`, 8 for `make mutants` and under 3 for each of the others. The run
of revision `ad39f6b`, beside two layout runs, had taken 23 minutes and 94
processor-minutes. This revision adds 16 top-level rows of about a second
each and the region and error checks of every row, and the machine was more
loaded. How much of the difference each part makes was not measured. The harness model is compiled at `-O2`, `make
elab` runs both builds side by side, each unit testbench build shares one
compiled Verilator runtime through ccache, the reference model is built once,
and `make mutants` does not repeat the unmutated tests that `make test`
passed. On two cores the run would take about 65 processor-bound minutes
at the processor time measured here, plus the package installation (Top-Level Verification, section 11).

Outside CI: `make synth` (ASAP7 synthesis and timing of both builds),
`make pnr` (layout of the blocks of `syn/blocks.txt`), `make gls` and
`make gls-unit` (gate-level runs), `make mutant-proofs` (eqy proofs of the
waived mutants), `make test-top-macros` (the default set on the RAM macro
models) and `make test-top-sweep` (the B, direct, weighting and MBAFF rows at
harness seeds 2 to 6).
