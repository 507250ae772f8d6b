# Topshell-TNR

Topshell-TNR is a motion-compensated recursive temporal noise reducer for
12-bit 4:2:2 YCbCr video at four pixels per clock, written in SystemVerilog
for one 320 MHz clock on ASAP7. It takes its motion vectors from phase-plane
correlation of decimated luma and keeps its reference frame in DDR as 16x8
tiles. Video enters and leaves on AXI4-Stream, memory is reached through one
AXI4 master (256-bit data, 40-bit addresses) and firmware programs the block
through APB4.

```
 s_axis --> ingress --> pixel line buffer <---------- filter <-- MC fetch <--+
              |            |        ^  |               |  ^          ^      |
              | decimated  | cur    |  +--> writer --> m_axis        |      |
              | luma       v luma   |        | tiles, vectors | records       |
              |          candidate matcher --+----------------+--> stats     |
              |            ^    |            |                              |
              |      peaks |    | regions    |       reference tile cache --+
              v            |    v            v                |  fills
        AXI arbiter <-- correlation <--> FFT engine           |
         (m_axi) <--------------------------------------------+
         control (APB4, shadow registers, rotation, irq) reaches every unit
```

The present state is the pixel path with zero vectors. The ingress, line
buffer, writer, control and AXI arbiter are built and run at the top level.
The motion path, the cache, the MC fetch, the filter and the statistics are
not built yet, so the block passes every frame through unchanged while it
writes the reference, the decimated luma and a zero vector field. The known
issues below list every missing feature and target.

## Features that work

- Video input checking against the programmed format: short lines padded,
  long lines cut, short frames ended after their last line with the next
  frame accepted at once, long frames cut at the programmed height.
- A 20-line pixel buffer on single-port SRAM macros, written and read at
  four pixels per clock, with backpressure from the output reaching the
  input and no pixel lost.
- Raster output at four pixels per clock under any backpressure.
- The reference frame written to DDR as 16x8 luma and chroma tiles of packed
  12-bit samples, rotating over three buffers, with each buffer read back
  from the address at which it was written.
- 4x4 luma decimation written window-tiled to DDR, with a window-row event
  once the writes of a window row have their responses.
- The vector field written to DDR (zero vectors for now).
- APB4 register file with every register shadowed and committed at the
  input start of frame, 40-bit bases entered as pairs, restart rules, sticky
  error flags and one interrupt line.
- One AXI4 master with an ID pool for reads, pixel-path priority with a
  bounded wait for the other readers, and in-order writes on one ID.

## Using it

The top module is `tsh_top` with the parameters `MAX_LINE_WIDTH` (640 to
4096, default 1920), `CACHE_KB` (16 to 128, default 64) and
`MAX_OUTSTANDING_READS` (8 to 32, default 24). `rtl/tsh.f` lists the sources
in compile order. The ports, registers and memory layouts are specified in
the Topshell-TNR interface specification, and `sw/tsh_regs.h` is the
register header for software. The reference manual in `doc/` also holds
the microarchitecture, one section per unit, the design review and the
verification plan.

## Building and testing

The test command is

```
make ci
```

which runs `lint`, `elab`, `test` and `formal`. `.ci/run` installs what it
needs and calls it.

| Target | What it runs |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on the default build and the builds at the edges of every parameter range; every waiver in `rtl/lint/waivers.vlt` has its reason |
| `elab` | Yosys with read_slang on the same builds, failing on any latch, combinational loop, undriven or multiply driven net |
| `test` | The C model's self-test, the RAM wrapper and FIFO tests, and the top-level tests against the C model (`dv/tests/tests.list`) |
| `formal` | SymbiYosys proof of the AXI arbiter's read ID pool and routing at 8 IDs (k-induction, depth 4), and its cover run |
| `model` | The Murphi models of the cache protocol and the cache trace model (outside CI, needs the rumur package) |
| `synth` | OpenROAD-flow-scripts synthesis of the default build at 320 MHz, area per unit and worst setup paths at the slow corner (outside CI) |

## Measured results

Every figure below was measured on the default build (1920 pixels,
CACHE_KB 64, 24 reads) by the make target named in its row.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Input held off at the 1080p480 raster (2200 x 1125 samples, 480 beats per 592.6-clock line), 128-clock read latency, no output backpressure | never, four pixels per clock sustained | `s_axis_tready` never low over three frames, 518,400 beats per frame leaving at the input rate, 488 clocks from the first input beat to the first output beat (pass-through path) | `make test` (test `throughput`) |
| Line buffer slots held at that raster | at most 20 | 11, so the slack is 9 lines (5,333 clocks) | `make test` (test `throughput`) |
| Reference read traffic on global pans | at most 1.35 frame sizes | not measured in RTL, because no unit reads the reference yet. The cache trace model predicts 1.012 to 1.297 on nine pans and 1.748 on a (+40, -20) pan | `make model` |
| Reference read traffic on a multi-object sequence | at most 2.5 frame sizes | not measured in RTL. The trace model predicts 1.268 | `make model` |
| PSNR gain after eight frames at sigma 32 | at least 6 dB | not measured, the filter is not built | none |
| Vectors within half a pixel of the true motion | at least 95% | not measured, the motion path is not built | none |
| FFT SQNR against double precision | at least 60 dB | not measured, the FFT engine is not built | none |
| SRAM macro capacity | at most 1,835,008 bits | 991,232 bits so far (line buffer 983,040, decimation accumulator 8,192), without the cache, FFT, peak table and error row | `make synth` |
| Worst setup slack at the slow corner, before placement, 320 MHz | at least 0 | +1.78 ns, on the path from `s_axis_tvalid` through the start of frame into the frame counter of control | `make synth` |

Standard-cell area after synthesis at the slow corner (`make synth`):

| Unit | Cell area (um2) | Macro area (um2) | Macros |
| --- | --- | --- | --- |
| top level | 23.8 | 0.0 | 0 |
| `tsh_axi_arb` | 1222.6 | 0.0 | 0 |
| `tsh_ctrl` | 4832.9 | 0.0 | 0 |
| `tsh_ingress` | 4127.9 | 280.9 | 1 |
| `tsh_linebuf` | 7682.6 | 43338.2 | 120 |
| `tsh_writer` | 3235.9 | 0.0 | 0 |
| total | 21125.7 | 43619.1 |  |

## Known issues

Each line is a feature not yet built, a target not yet met or measured, or
a weakness found and left, with its reason.

- The FFT engine, the correlation and peak unit and the candidate matcher
  are not built, so no motion is estimated and every vector is zero.
- The reference tile cache is not built. Its protocol is model-checked and
  its replacement policy traced (`make model`), and its RTL, unit testbench
  and top-level wiring remain to be written.
- The MC fetch and the recursive filter are not built, so no frame is
  filtered. A frame with EN set leaves unchanged and is written as the
  reference with a zero vector field, as a restarted frame is.
- The noise and scene statistics unit is not built. CONFIDENCE, PEAK_LATE
  and HIST read zero, and no scene cut is ever declared.
- The PSNR, vector accuracy, FFT SQNR and RTL reference-traffic targets are
  not measured, because the units that they measure are not built.
- The cache trace model predicts 1.748 frame sizes of reference reads on a
  (+40, -20) pan against the target of 1.35, because the zero-vector band and
  the pan band lie 20 rows apart and do not fit the 512-line luma group
  together (`make model`).
- The trace model shows that at CACHE_KB 16 a worst-case chroma footprint
  can place 20 lines in one 16-way set, so adversarial vectors could hang
  that build. A fallback for a footprint that cannot be allocated is not yet
  designed.
- No unit reads memory yet, so the read half of the AXI arbiter, the DDR
  model's read latency, reordering, interleaving and error injection, and
  the REF_READ and AUX_READ error bits are not exercised by any top-level
  test. The read half is proved by SymbiYosys at 8 IDs (`make formal`,
  k-induction). The proof at 24 IDs passed once outside CI in about six
  minutes and the one at 32 IDs did not finish in 25 minutes.
- Write-error ranges in the testbench must cover whole 4 KiB pages,
  because the DDR model refuses whole bursts and the block may split its
  writes into bursts as it likes. Spectrum writes are not exercised, since no
  unit writes spectra yet.
- The tests `filter_pan`, `fast_pan`, `objects`, `read_error` and
  `scene_cut` drive the stimulus of their features but can only check the
  pass-through output, because those features are not built.
- Status registers are compared with the model only at quiescent points,
  and only with full-word APB strobes on write-1-to-clear registers.
- The window-row event of the ingress carries the window column count in
  five bits, so a 4096-pixel build reports 32 columns as 0, and it has no
  end-of-frame signal for a short frame. The correlation unit, its only
  consumer, is not built.
- The end of a short frame is only known when the next frame starts, so a
  short frame that is the last input is never counted in FRAME_OUT and its
  context is not retired until a new frame arrives.
- A scene cut declared after the next frame has been committed restarts the
  frame after that one.
- If memory holds off the decimated-luma writes for hundreds of clocks,
  the ingress write queue fills and the input stalls.
- The `coverage` and `mutants` targets and `make pnr` are not yet part of
  the build. A routed layout and a gate-level simulation have not been run.
- The flow is not run past synthesis, and the setup figure above is from
  synthesis with ideal clocks and wire-load estimates. The start-of-frame
  enable reaches about 5,000 flip-flops in control (context ring and noise
  table banks) and has no buffer tree yet, so that path will lose slack in
  layout.
- A probe of 30 deliberate one-line RTL faults, each applied to a copy of
  the RTL and run against the top-level tests (table in `dv/mutants/`),
  caught 22 and left eight. Three are test weaknesses: two in the read half
  of the AXI arbiter, which no unit drives yet, and one that turns DECERR
  into EXOKAY, which `write_error` misses because it injects SLVERR and
  DECERR in the same frames. Five are argued equivalent, without an eqy or
  mcy proof. The probe is not yet a make target.
