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

Every unit of the plan is built and wired into `tsh_top`: the ingress, the
pixel line buffer, the candidate matcher with its SAD search engine, the
reference tile cache, the MC fetch, the recursive filter, the noise and
scene statistics, the FFT engine, the correlation and peak unit, the writer,
control and the AXI arbiter. The known issues below list what is not yet
complete, every target that is missed or not measured, and every test that
still fails.

## Features

- Video input checking against the programmed format: short lines padded,
  long lines cut, short frames ended after their last line with the next
  frame accepted at once, long frames cut at the programmed height.
- A 20-line pixel buffer on single-port SRAM macros, written and read at
  four pixels per clock, with backpressure from the output reaching the
  input and no pixel lost.
- Motion search per 16x8 block over up to eight candidates (zero vector,
  the previous frame's vector, the window's phase-correlation peaks and the
  best peaks of the nearest windows), a four-point integer refinement and
  two half-pel steps, with a smoothness penalty to the median of the
  vectors above. Two blocks are searched interleaved, 64 absolute
  differences per clock.
- A 64 KiB reference tile cache of half-tile lines in SRAM macros, with
  region lookups of a whole footprint, pins kept as block numbers,
  position-based victims, one MSHR per line, whole-tile reads, a fill
  buffer into idle banks, a per-frame table of errored lines and
  invalidation at every buffer rotation.
- Motion-compensated prediction with bilinear half-pel luma and
  quarter-sample chroma, clamping at the frame edges and two-pixel seams
  blended from the vectors of the neighbours above and on the left, and a
  static-background fallback.
- The recursive filter out = mc + k(cur - mc), with k from the 3x3-smoothed
  error normalized by the noise table, K_MIN, K_MAX, the block confidence
  and the chroma gain, every output a convex combination of cur and mc.
- A radix-2^2 single-delay-feedback FFT engine with a 32x32 transpose
  buffer, raised-cosine window and block floating point, shared by the
  forward and inverse transforms of every 32x32 window of decimated luma.
- Window spectra normalized by a table-seeded reciprocal square root and
  stored in DDR, the cross-power with the previous frame's spectra, four
  phase-plane peaks per window refined by a parabolic fit on a serial
  divider, and a double-buffered peak table.
- A temporal-difference histogram of flat, still blocks and the frame's
  confidence statistics, published atomically per frame.
- The reference frame written to DDR as 16x8 luma and chroma tiles of packed
  12-bit samples, rotating over three buffers, each read back from the
  address at which it was written; the decimated luma, the spectra and the
  vector field in two slots each.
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
| `test` | The C model's self-test, the RAM wrapper and FIFO tests, the cache unit testbench on three builds (`test-cache`), the FFT unit testbench against the C model (`test-fft`), the NumPy checks of the model's transform and peaks against double precision (`test-numpy`), and the top-level tests against the C model on three builds (`test-top`, `dv/tests/tests.list`) |
| `formal` | SymbiYosys proof of the AXI arbiter's read ID pool and routing at 8 IDs (k-induction, depth 4), and its cover run |
| `model` | The Murphi models of the cache protocol and the cache trace model (outside CI, needs the rumur package) |
| `synth` | OpenROAD-flow-scripts synthesis of the default build at 320 MHz, area per unit and worst setup paths at the slow corner (outside CI) |

## Measured results

Every figure below was measured on the default build (1920 pixels,
CACHE_KB 64, 24 reads) by the make target named in its row.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Input held off at the 1080p480 raster (2200 x 1125 samples, 480 beats per 592.6-clock line), 128-clock read latency, no output backpressure | never, four pixels per clock sustained | missed: `s_axis_tready` low for 1,116 clocks in frame 0 and 332 clocks in frame 2 of three, the line buffer full (20 of 20 slots, no slack), 5,196 to 10,243 clocks from a frame's first input beat to its first output beat, 10.2 reads in flight on average and 24 at most | `make test` (test `throughput`) |
| Reference read traffic on global pans at the four vertical phases mod 4 | at most 1.35 frame sizes | 1.259, 1.230, 1.226 and 1.334 frame sizes on a (+8, +4) to (+8, +7) pixel pan of 1920 x 1080 | `make test` (tests `traffic`, seeds 50 to 53) |
| Reference read traffic on vertical and diagonal pans of 24 lines | at most 1.35 frame sizes | 1.724 on a (0, +24) pixel pan, missed (see the known issues) | `make test` (test `traffic`, seed 55) |
| Reference read traffic on a multi-object sequence | at most 2.5 frame sizes | 1.434 frame sizes | `make test` (test `traffic`, seed 54) |
| PSNR gain after eight frames at sigma 32, 256 x 128 textured pan of (3, 1) pixels a frame | at least 6 dB | 7.03 dB (42.28 dB in, 49.31 dB out) | `make test` (test `filter_pan`, seed 4) |
| The same on a half-pel pan of (2.5, 1.5) pixels a frame | at least 6 dB | 1.55 dB, missed (see the known issues) | `make test` (test `filter_pan`, seed 43) |
| Vectors within half a pixel of the true motion after eight frames | at least 95% | 100% on both pans above | `make test` (test `filter_pan`) |
| FFT SQNR against double precision, lowest window of each stimulus class | at least 60 dB | 69.4 dB (impulse), 74.2 dB (textured), 77.3 dB (low level), 78.8 dB (random), 80.9 dB (full scale), exact (constant); inverse path at least 74.9 dB | `make test` (`test-numpy`) |
| First phase-correlation peak against double precision on clean integer and sub-pixel shifts | within half a pel | within 0.5 half pel on every clear peak | `make test` (`test-numpy`) |
| SRAM macro capacity | at most 1,835,008 bits | not measured, see the known issues | `make synth` |
| Worst setup slack at the slow corner, before placement, 320 MHz | at least 0 | not measured, see the known issues | `make synth` |

## Known issues

Each line is a feature not yet complete, a target not yet met or measured,
or a weakness found and left, with its reason. The top-level tests that
fail for these reasons are listed in `dv/tests/known_failures.list`, so they
run in every `make test` and are reported as failures without failing it.

- Scene-cut detection is built in the statistics unit but not enabled. The
  matcher does not yet tell it which frames hold valid peaks, and does not
  take its restart of the frame after a cut, so the top ties
  `frame_has_peaks` low and no cut is ever declared. The tests `scene_cut`
  (seeds 13 and 44) fail for this reason.
- The specification does not say what a window's peaks give a
  neighbouring block that asks for them before they are ready. The RTL
  gives that block no candidate from the window and counts the window late
  only when it is not ready at its own first block, while the model and
  its peak monitor treat every not-ready answer as a late window for the
  whole frame. The rule has to be settled in the specification and one side
  changed. `pan` (seed 32, 512 x 256) and `pan_restart` fail for this
  reason. `pan` on the 4096-pixel build (seed 40, 32 windows in a row that
  take longer to correlate than the frame lasts) also fails on an output
  pixel, most likely for the same reason, which is not yet confirmed.
- On a half-pel pan the PSNR gain after eight frames is 1.55 dB against
  6 dB, although every vector is right. The bilinear half-pel prediction
  blurs the recursively filtered reference, so the error grows and k rises.
  `filter_pan` (seed 43) fails for this reason. On integer pans the gain is
  7.03 dB.
- `random` on the 640-pixel build (seed 201) ends with 427 bytes of the
  memory image that differ from the model, the first at 0x1_0600_241C. Not
  yet diagnosed.
- The throughput target is missed at the 1080p480 raster. The pipeline
  from a line's arrival to the end of its block row's filtering is too long
  for the 20-line buffer, which fills, so the input is held off for 1,116
  clocks in the first frame and 332 in the third (`throughput`, a known
  failure). The first frame is a restarted one, so the delay is in the
  block pipeline's handling of rows and not only in the search. Where the
  time goes is not yet measured per unit.
- `short_frames` (seed 16) hangs: after nine restarted short frames, the
  filter takes the jobs of two FILTER blocks of the next searched frame but
  never a prediction row, so the MC fetch waits for prediction space and
  the input is held off until the watchdog fires. The cause in the filter's
  fetch or row stages is not yet found. This is a hang and blocks a
  release.
- `truncated_long` (seed 7) holds the input off for 1,203 clocks in its
  second frame, which the test does not allow. Not yet diagnosed.
- `reset_traffic` (seeds 11 and 111) counts more read bursts accepted than
  completed when reset meets reads in flight. Not yet diagnosed, so it is
  not known whether the block or the DDR model's reset is at fault.
- The zero vector is always the first candidate, so its region is always
  looked up and read, although the plan prefetches it only where a window
  admits the fallback. On vertical pans of 24 lines the two bands do not
  fit the luma group (the second review's third case), and a (0, +24) pixel
  pan reads 1.724 frame sizes against 1.35. The `traffic` tests of seeds 55
  to 58 (vertical and diagonal pans of 24 lines) are known failures for
  this reason.
- The cache's luma tags are flip-flops compared over every set of a lookup
  window in one clock, about 166,000 cells in a synthesis of the cache
  alone, and the two region assemblers about 94,000 more. Least area is the
  point of the block, and banked tag SRAMs are the next step.
- On its own stream of a pan with four moving objects and 128-clock fill
  latency, the cache unit testbench reaches 61.8 clocks per block at 64 KiB
  with 24 reads, against 39.5, at 0.40 fill beats per clock. Only 13 to 20%
  of its fills are whole tiles, so the pixel-class read IDs limit the rate.
  The RTL traffic and throughput tests at the 1080p480 raster give the
  figures on the project's sequences.
- The cache's victim ranks estimate the reach of the next block row from
  the lookups it has seen, because no port carries the matcher's candidate
  vectors, so they only approximate the traced policy.
- At CACHE_KB 16 a footprint can need more ways of a set than it has. The
  cache then completes the oldest block's lookup unplaced after three
  clocks and that block passes through with an error mark, which avoids
  the hang but degrades blocks on adversarial vectors.
- `make synth` of the whole design was started and had not finished its
  technology mapping after an hour, in the cache's luma tags. No area,
  SRAM or timing figure of the full design is therefore reported, and the
  figures of the earlier pixel-path synthesis no longer describe it.
- The peak table holds 32 window rows of every window column (122,880
  bits at 1920 pixels), more than the plan's 46,080, which brings the
  estimated SRAM total to about 1.71 Mbit of the 1.75 Mbit budget. The MC
  fetch's prediction store (28,672 bits) and the 12-bit error row
  (32,768 bits) are not in the plan's table.
- The specification judges a previous vector record by the 32-byte read
  beat that carries it, as the matcher does, while the model still judges
  each 4-byte record. The tests use beat-aligned error ranges, so they do
  not see the difference.
- The Memories document still gives the planned array shapes of the
  cache, the FFT buffers, the peak table and the error row. The unit
  documents give the arrays as built.
- Frames of one or two windows arriving faster than the FFT engine can
  process them can lose a late peak entry (Correlation and peak unit,
  Throughput).
- Status registers are compared with the model under traffic only where
  the model passes through the value, and only the tests named in the
  verification plan read them that way.
- The end of a short frame is only known when the next frame starts, so a
  short frame that is the last input is never counted in FRAME_OUT and its
  context is not retired until a new frame arrives.
- If memory holds off the decimated-luma writes for hundreds of clocks,
  the ingress write queue fills and the input stalls. The longest write
  stall the block absorbs is not yet stated.
- The `coverage` and `mutants` targets and `make pnr` are not part of the
  build. The mutation probe in the test mutants document covers the
  pixel path of an earlier state only.
