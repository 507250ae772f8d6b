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
- A pixel buffer of 20 single-port SRAM banks that holds 20, 40 or 80
  lines by frame width, written and read at four pixels per clock, with backpressure from the output reaching the
  input and no pixel lost.
- Motion search per 16x8 block over up to eight candidates (the zero
  vector where the window admits the static fallback or has only a weak
  first peak, the previous frame's vector once two searched frames precede,
  the window's phase-correlation peaks and the best peaks of the nearest
  windows), a four-point integer refinement and
  two half-pel steps, with a smoothness penalty to the median of the
  vectors above. Two blocks are searched interleaved, 64 absolute
  differences per clock.
- A 64 KiB reference tile cache of half-tile lines in SRAM macros, with
  region lookups walked a few sets per class bank a clock and repeated
  lines of a block dropped, read ports that probe only the sets of their
  lines, pins kept as block numbers,
  position-based victims, reads of runs of up to eight lines that are
  contiguous in DDR (24 beats) with one MSHR per read, a fill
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
- A temporal-difference histogram of flat, still blocks, still meaning a
  zero-vector SAD within five noise sigmas of the best SAD, and the frame's
  confidence statistics, published atomically per frame, and scene-cut
  detection that passes the rest of the cut frame through and restarts the
  next frame however late in the cut frame the cut is found.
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

which runs `lint`, `elab`, `test`, `coverage`, `formal` and `mutants`. `.ci/run` installs
what it needs and calls it.

| Target | What it runs |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on the default build and the builds at the edges of every parameter range; every waiver in `rtl/lint/waivers.vlt` has its reason |
| `elab` | Yosys with read_slang on the same builds, failing on any latch, combinational loop, undriven or multiply driven net |
| `test` | The C model's self-test, the RAM wrapper and FIFO tests, the cache unit testbench on three builds (`test-cache`), the FFT unit testbench against the C model (`test-fft`), the NumPy checks of the model's transform and peaks against double precision (`test-numpy`), and the top-level tests against the C model on three builds (`test-top`, `dv/tests/tests.list`) |
| `formal` | SymbiYosys proofs at small sizes of the AXI arbiter's read ID pool and routing at 8 IDs and of its write ordering, the line buffer's word ownership, the raster output order, the filter lane's convex output and the statistics queue, with their cover runs (see the Verification plan, section Formal proofs) |
| `mutants` | The 30 test mutants of `dv/mutants/mutants.tsv`, each against its own test in one switched copy of the tree, with the eqy proof of the proved survivor; fails on a survivor that is neither proved nor waived |
| `test-long` | Top-level tests too long for `make ci` (`dv/tests/long.list`, the 2160p120 engine load), outside CI |
| `coverage` | Line and branch coverage of `rtl/` and the cover points of `dv/coverage/cover_points.list`, merged from the `test-top` runs of the instrumented default build, with the figures per unit; fails below 90% of the lines or of the branches of `rtl/` (macro simulation models and the functions of `dv/coverage/exclusions.list` left out), on a missed cover point that the list does not mark as missed, and on a missing data file or an unparsed line. `coverage-report` gives the figures of the last run |
| `model` | The Murphi models of the cache protocol and the cache trace model (outside CI, needs the rumur package) |
| `synth` | OpenROAD-flow-scripts synthesis of every unit as its own top at the default parameters and 320 MHz, with area, cells, flip-flops, macro bits and the worst setup path at the slow corner per unit (outside CI). `synth-unit-<unit>` runs one unit, `synth-top` the whole design, `synth-summary` prints the table |
| `synth-cache` | Yosys generic synthesis of the cache alone, cells per instance (`dv/unit/cache/cache.mk`) |

## Measured results

Every figure below was measured on the default build (1920 pixels,
CACHE_KB 64, 24 reads) unless its row says otherwise, by the make target
named in its row.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Input held off at the 1080p480 raster (2200 x 1125 samples, 480 beats per 592.6-clock line), 128-clock read latency, no output backpressure | never, four pixels per clock sustained | never in three frames of the (+8, +4) pan of `throughput`, 33.2, 33.7 and 34.3 clocks per block in the matcher, MC fetch and filter of the first searched frame, 8.68 reads in flight on average and 24 at most. Never in the three frames of each of the (+8, +4), (+8, +5), (+8, +6) and (+8, +7) pans and the multi-object sequence of `traffic` (seeds 50 to 54) or of the (0, -24) pan (seed 56). Held off in the third frame for 168,061 clocks on the (0, +24) pan (seed 55), 39,336 on the (+24, -24) pan (seed 57) and 183,975 on the (-16, +24) pan (seed 58), missed (see the known issues) | `make test` (test `throughput`, `+PERF`), and `traffic` seeds 50 to 58 run with `+PERF` added |
| Reference read traffic on global pans at the four vertical phases mod 4 | at most 1.35 frame sizes | 1.260, 1.232 and 1.227 frame sizes on a (+8, +4) to (+8, +6) pixel pan of 1920 x 1080, and 1.358 on the (+8, +7) pan, missed (see the known issues) | `make test` (tests `traffic`, seeds 50 to 53) |
| Reference read traffic on vertical and diagonal pans of 24 lines | at most 1.35 frame sizes | 1.719, 1.541, 1.583 and 1.767 frame sizes on (0, +24), (0, -24), (+24, -24) and (-16, +24) pixel pans, missed (see the known issues) | `make test` (tests `traffic`, seeds 55 to 58) |
| Reference read traffic on a multi-object sequence | at most 2.5 frame sizes | 1.444 frame sizes | `make test` (test `traffic`, seed 54) |
| Cache unit testbench, full-load stream of a pan with four moving objects at 128-clock fill latency | 41 clocks per block or less | 53.5 clocks per block, missed (see the known issues). 0.456 fill beats per clock, 2.03 frame sizes, 1.53 lines per read, 50% of reads with a whole tile and 2% with more than one, at most 22 reads and 44 lines in flight | `make test-cache` (test `full_load`, seed 110) |
| Input held off at the 1080p480 raster (2200 x 1125 samples, 480 beats per 592.6-clock line), 128-clock read latency, no output backpressure | never, four pixels per clock sustained | never in three frames. Line buffer at most 17 of 20 slots, 5,196 to 10,054 clocks from a frame's first input beat to its first output beat, 33.4, 33.9 and 34.6 clocks per block in the matcher, MC fetch and filter of the first searched frame, 8.88 reads in flight on average and 24 at most | `make test` (test `throughput`, `+PERF`) |
| Reference read traffic on global pans at the four vertical phases mod 4 | at most 1.35 frame sizes | 1.238, 1.188, 1.186 and 1.322 frame sizes on a (+8, +4) to (+8, +7) pixel pan of 1920 x 1080 | `make test` (tests `traffic`, seeds 50 to 53) |
| Reference read traffic on vertical and diagonal pans of 24 lines | at most 1.35 frame sizes | 1.232, 1.197, 1.207 and 1.290 frame sizes on (0, +24), (0, -24), (+24, -24) and (-16, +24) pixel pans | `make test` (tests `traffic`, seeds 55 to 58) |
| Reference read traffic on a multi-object sequence | at most 2.5 frame sizes | 1.379 frame sizes | `make test` (test `traffic`, seed 54) |
| Input held off on ten searched frames of the narrowest sustained width, 640 x 256 at the 1080p480 line period and blanking scaled to the frame | never | never, ERROR 0 | `make test` (test `narrow`, seed 70) |
| Input held off below that width, 128 x 256 and 128 x 128 | allowed, no pixel lost, no ERROR bit from the hold-off | 68,943 and 34,069 clocks over ten searched frames, every beat matched the model. ERROR 0 at 128 x 256, and PEAK_LATE alone at 128 x 128, whose one window row leaves the peaks to their own timing | `make test` (test `narrow`, seeds 71 and 79) |
| Noise sigma from the spread of the published histogram, static flat and textured scenes | the input sigma within the tolerance of the test | 15.81, 31.57 and 48.02 (flat) and 15.70, 31.82 and 47.77 (25% contrast) against 16, 32 and 48, every block counted, HIST equal to the model | `make test` (test `hist_sigma`, seeds 73 to 78) |
| Input held off at the 1080p480 raster (2200 x 1125 samples, 480 beats per 592.6-clock line), 128-clock read latency, no output backpressure | never, four pixels per clock sustained | never in three frames of the (4, 2) pixel pan of `throughput`, with the line buffer at most 18 of 20 slots, 5,196 to 10,268 clocks from a frame's first input beat to its first output beat, 33.4, 33.9 and 34.6 clocks per block in the matcher, MC fetch and filter of the first searched frame, 10.05 reads in flight on average and 24 at most. Never in three frames of the (+8, +4), (+8, +5) and (+8, +6) pixel pans (`traffic` 50 to 52). Missed on the (+8, +7) pan for 250 clocks (`traffic` 53), on the multi-object sequence for 99,604 clocks (`traffic` 54), on the 24-line vertical and diagonal pans for 163,245 to 351,951 clocks (`traffic` 55 to 58), each in its second searched frame, and on the range-limit objects for 418,164 to 496,574 clocks in each of frames 2 to 4 (`traffic` 59), see the known issues | `make test` (test `throughput` with `+PERF`, tests `traffic` seeds 50 to 59) |
| Reference reads that cover a whole tile plane or more (six beats or more) | reported | 13.6%, 14.8%, 15.2% and 5.9% of the reads on the pans of `traffic` 50 to 53, 6.5% on the multi-object sequence (54), 3.0% to 3.6% on the 24-line pans (55 to 58) and 4.5% on the range-limit objects (59). Every other reference read is a three-beat half tile | `make test` (tests `traffic`, seeds 50 to 59) |
| Reference read traffic on global pans at the four vertical phases mod 4 | at most 1.35 frame sizes | 1.257, 1.229, 1.224 and 1.333 frame sizes on a (+8, +4) to (+8, +7) pixel pan of 1920 x 1080 | `make test` (tests `traffic`, seeds 50 to 53) |
| Reference read traffic on vertical and diagonal pans of 24 lines | at most 1.35 frame sizes | 1.719, 1.541, 1.583 and 1.767 frame sizes on (0, +24), (0, -24), (+24, -24) and (-16, +24) pixel pans, missed (see the known issues) | `make test` (tests `traffic`, seeds 55 to 58) |
| Reference read traffic on a multi-object sequence | at most 2.5 frame sizes | 1.437 frame sizes | `make test` (test `traffic`, seed 54) |
| Reference read traffic on twelve objects moving by the vector range limits, five frames | at most 2.5 frame sizes | 2.178 frame sizes, 17.17 reads in flight on average and 24 at most | `make test` (test `traffic`, seed 59) |
| PSNR gain after eight frames at sigma 32, 256 x 128 textured pan of (3, 1) pixels a frame | at least 6 dB | 7.03 dB (42.28 dB in, 49.31 dB out) | `make test` (test `filter_pan`, seed 4) |
| The same on a half-pel pan of (2.5, 1.5) pixels a frame | at least 6 dB | 1.55 dB, missed (see the known issues) | `make test` (test `filter_pan`, seed 43) |
| The same on a 256 x 128 band-limited texture (luma up to 1/8 of the sampling rate) panned by (3, 1), (2.5, 1.5), (0.5, 0.5) and (-1.5, 2.5) pixels a frame, and on 512 x 256 by (7.5, -3.5) | at least 6 dB | 7.09 dB on the integer pan. Missed on the half-pel pans with 2.57, 2.47, 3.14 and 2.41 dB (see the known issues) | `make test` (test `band_pan`, seeds 70 to 74) |
| The same, pan with peaks taken after a restart | at least 6 dB | 6.46 dB | `make test` (test `pan_restart`, seed 45) |
| Vectors within half a pixel of the true motion after eight frames | at least 95% | 100% on both `filter_pan` pans and on `band_pan` 70 to 73, 99.9% on `band_pan` 74, 99.2% on `pan_restart` | `make test` (tests `filter_pan`, `band_pan`, `pan_restart`) |
| FFT SQNR against double precision, lowest window of each stimulus class | at least 60 dB | 69.4 dB (impulse), 74.2 dB (textured), 77.3 dB (low level), 78.8 dB (random), 80.9 dB (full scale), exact (constant); inverse path at least 74.9 dB | `make test` (`test-numpy`) |
| First phase-correlation peak against double precision on clean integer and sub-pixel shifts | within half a pel | within 0.5 half pel on every clear peak | `make test` (`test-numpy`) |
| FFT engine busy share at 1080p480 (120 windows a frame) | fits the frame time | 80.5% of the 666,667-clock frame, about 129,860 clocks to spare, 4,473 clocks per window | `make test` (test `fft_busy`, seed 61) |
| FFT engine busy share at 2160p120 (480 windows a frame, 4096-pixel build) | fits the frame time | 79.9% of the 2,666,667-clock frame, about 536,610 clocks to spare, 4,438 clocks per window | `make test-long` (test `fft_busy`, seed 62) |
| Longest memory write stall absorbed at the 1080p480 raster without holding off the input | stated by the specification | 4,480 clocks, and 4,520 clocks as well since the tile writer reads each column as soon as it is final. The longest has not been measured again | `make test` (tests `write_stall`, seeds 60 and 61) |
| SRAM macro capacity | at most 1,835,008 bits | 1,802,624 bits over all units, as the Memories document gives | `make synth` |
| Worst setup slack at the slow corner, before placement, 320 MHz | at least 0 | at least 0 in every unit, the least +993.7 ps in the cache (mapped with the ABC area script, `make synth-unit-tsh_cache`), +1,102.9 ps or more in every other unit. Whole design not timed | `make synth` |

Standard-cell area per unit at the slow corner, before placement, from
`make synth`:

| Unit | Area (um^2) | Cells | Flip-flops | Macros | Macro bits | Worst slack (ps) |
| --- | --- | --- | --- | --- | --- | --- |
| tsh_cache | 50,366.7 | 419,317 | 35,812 | 78 | 500,352 | 993.7 |
| tsh_filter | 23,158.2 | 166,158 | 28,177 | 4 | 32,768 | 1,596.2 |
| tsh_corr | 15,057.8 | 117,304 | 13,818 | 34 | 155,648 | 1,102.9 |
| tsh_mcfetch | 12,368.2 | 90,993 | 13,528 | 7 | 28,672 | 1,911.1 |
| tsh_matcher | 10,812.5 | 77,353 | 13,052 | 4 | 5,888 | 1,297.4 |
| tsh_linebuf | 8,501.1 | 85,646 | 2,961 | 120 | 983,040 | 1,244.0 |
| tsh_search | 7,218.3 | 55,641 | 5,561 | 0 | 0 | 1,427.6 |
| tsh_fft | 6,624.5 | 53,035 | 4,023 | 32 | 47,104 | 1,514.7 |
| tsh_ingress | 4,263.9 | 30,493 | 5,698 | 5 | 40,960 | 1,621.3 |
| tsh_ctrl | 3,597.3 | 25,968 | 4,279 | 0 | 0 | 1,615.7 |
| tsh_writer | 3,530.0 | 26,564 | 4,062 | 0 | 0 | 1,812.1 |
| tsh_stats | 1,687.3 | 12,933 | 1,733 | 1 | 8,192 | 1,554.8 |
| tsh_axi_arb | 1,206.7 | 9,289 | 1,375 | 0 | 0 | 1,548.5 |
| Total | 148,344.2 | 1,170,145 | 134,049 | 285 | 1,802,624 | |
| Total | 144,645.2 | 1,132,947 | 134,099 | 285 | 1,802,624 | |

The noise table in control takes about 2,186 um^2 of control's 3,597 um^2
(two banks of 1,536 flip-flops with their read and write paths, and the
register copy of 768 flip-flops), estimated from the cones of the same
synthesis.

## Known issues

Each line is a feature not yet complete, a target not yet met or measured,
or a weakness found and left, with its reason. The top-level tests that
fail for these reasons are listed in `dv/tests/known_failures.list`, so they
run in every `make test` and are reported as failures without failing it.

- On a half-pel pan the PSNR gain after eight frames is 1.55 dB against
  6 dB, although every vector is right (`filter_pan`, seed 43, a known
  failure). The test makes a half-pixel frame by averaging 2 x 2 texels of
  a texture with detail at the pixel scale (a 4-pixel lattice and a
  per-texel term), so every odd frame is a low-passed copy and the sharp
  measured frame is predicted by bilinear interpolation from it with an
  error of about one sigma even without noise. Odd frames gain 6.6 to
  7.3 dB, even frames 1.2 to 1.6 dB. In an instrumented copy of the model
  the best gain mapping reaches about 3.2 dB even from a noise-free
  reference, and a sweep of 200 mappings that kept the integer pan above
  6 dB reached at most 2.18 dB. The filter arithmetic cannot recover the
  target with the bilinear prediction the requirements fix, so the
  stimulus and its measurement need review. Without the per-texel term the
  same pan gains 5.41 dB, without it and the 4-pixel lattice 9.09 dB.
- Four pixels per clock is sustained from 640 pixels, as the specification
  states, and narrower frames hold the input off (`narrow` seeds 71 and 79,
  68,943 and 34,069 clocks over ten frames of 128-pixel lines). The first
  block of a row waits for the final record of the second block above, so
  a row of eight blocks cannot hide the search latency. The 640-pixel test
  runs on the default build, where such a frame has the 40-line layout. A
  testbench built by hand at MAX_LINE_WIDTH 640, CACHE_KB 64 and 24 reads
  (`make tb-build-w640 TB_BUILDS=w640 TB_PARAMS_w640="640 64 24"`, then
  `narrow` seed 70 with `+PERF`) held the input off for 252 clocks in the
  tenth searched frame. In the 20-line layout the first block row of every
  frame, which starts with an empty cache after the rotation and waits for
  the previous vectors, leaves 29 to 282 clocks of line buffer slack. The
  specification therefore gives the 640-pixel rate for the default build
  only, and the 640-pixel build falls short of it at its own width. Fetching
  the first vector rows when the frame opens rather than at its line 7
  would recover about 130 clocks, and is not done. On the min build
  (CACHE_KB 16, 8 reads) `fft_busy` at 640 x 1080 with `+PERF` needed 117.7
  clocks per block and held the input off for 487,506 clocks in a frame,
  because the cache stalls the lookups.
- On 128 x 128 frames (`narrow` seed 79) ERROR reads PEAK_LATE. With one
  window row the window's first block is the frame's first block, about 13
  lines of 39.5 clocks after the frame before ends, and the correlation of
  the window needs about 4,400 clocks. The specification leaves the peaks
  of such frames to their own timing, so the test accepts PEAK_LATE there
  and no other bit.
- The first block of a searched frame now waits in the matcher's gather
  stage for the reference of the frame before, and only then reads the
  previous vectors and asks for its peaks, because a scene cut in that
  frame must be known first. Their latency then follows the last tile
  write, which in every listed raster ends within the vertical blanking.
  With back-to-back frames of a few block rows the wait can hold the input
  off for longer than before.
- A window whose first peak is below 8,192 admits the zero vector. On a pan
  across flat content (sky, a wall) those windows pin the zero-vector band
  as well, and no traffic test has flat regions, so their cost is not
  measured.
- `hist_sigma` takes the noise sigma from the histogram only on still
  scenes without filtering (K_MIN and K_MAX 128), where the reference
  carries the full noise of the input. A filtered reference carries less
  noise, so the histogram then gives a lower sigma, and no test measures by
  how much.
  The same motion on the band-limited texture of `band_pan`, whose frames
  are all rendered the same way, misses as well (next item).
- On half-pel pans of the band-limited texture the PSNR gain after eight
  frames is 2.57, 2.47, 3.14 and 2.41 dB against 6 dB, although at least
  99.9% of the vectors are right (`band_pan`, seeds 71 to 74, known
  failures). The integer pan of seed 70 gains 7.09 dB. The bilinear
  half-pel prediction attenuates the texture near its band limit by up to
  15% a frame. That error is below one sigma, so the filter takes it for
  noise and keeps k near K_MIN, and the blur then compounds through the
  recursive reference. From a noise-free input the output of seed 71 is
  26.6 codes rms off the picture. In an instrumented copy of the model, a
  6-tap half-pel luma interpolator in the SAD and the MC prediction brings
  seeds 71, 73 and 74 to 7.26, 7.36 and 6.50 dB and seed 72 to 5.55 dB,
  while a tighter filter gate loses the integer pan. The requirements fix
  bilinear interpolation, so meeting the target on such pans needs a
  change of the specification.
- On band-limited half-pel pans the PSNR gain after eight frames misses
  6 dB although every vector is right. `make test` (test `band_pan`)
  measures 2.57, 2.47, 3.14 and 2.41 dB on seeds 71 to 74, and the integer
  pan of seed 70 gains 7.09 dB. The bilinear half-pel prediction attenuates
  the texture by less than one sigma a step (0.85 at 1/8 cycle in both
  axes), so the gain stays near K_MIN, the blurred prediction becomes the
  next reference and the loss builds up in the recursion. Two sets of
  changes were tried in modified copies of the reference model outside the
  repository, and neither is in the design. The first tried a tighter gate
  for every pixel, which took the integer pan down to 1.65 dB, and, on its
  own, a 6-tap half-pel interpolator, which the requirements do not allow
  and which still left seed 72 at 5.55 dB. The second changed the
  filter alone in blocks whose vector has a half-pel component. A gain
  floor, a gate offset or a finer noise scale there reached at most 3.79,
  3.44, 4.42 and 3.60 dB on seeds 71 to 74. A gain computed from the true
  blur error of each pixel, which no hardware can know, reached 5.29, 4.71,
  5.96 and 4.90 dB, which suggests that no per-pixel gain on the present
  error terms can meet the target. The best rule found takes the correction from the 3x3
  smoothed signed error, limited to lie between the prediction and cur, and
  reached 6.28, 5.40, 7.00 and 5.84 dB with the integer pans at 7.13 dB
  (`band_pan` seed 70), 7.05 dB (`filter_pan` seed 4) and 6.48 dB
  (`pan_restart`). It still misses seeds 72 and 74, so the filter is
  unchanged.
- Reference read traffic on 24-line vertical and diagonal pans misses
  1.35 frame sizes in the three-frame `traffic` runs (seeds 55 to 58, known
  failures). The zero-vector region is now looked up only where the window
  admits the fallback, but the first frame after the restart has no peaks,
  finds vectors near zero, and the next frame reads the zero band again
  through those temporal candidates. On a five-frame run of seed 55 the
  frames after that settle at about 1.16 frame sizes, so the miss is the
  start-up of a pan.
- The input is held off at the 1080p480 raster with 128 clocks of read
  latency on every traffic sequence but the three lightest pans: for 250
  clocks on the (+8, +7) pan (`traffic` 53), 99,604 clocks on the
  multi-object sequence (54), 163,245 to 351,951 clocks on the 24-line pans
  (55 to 58), all in the second searched frame, and 418,164 to 496,574
  clocks in every frame with peaks of the range-limit objects (59), all
  known failures. At most 15.2% of the reference reads cover a whole tile
  plane, and the others are three-beat half tiles, so 24 read IDs at 128
  clocks of latency carry at most about 0.55 beats a clock. The mean reads
  in flight rise from 9.7 to 10.1 on the passing pans to 11.4 to 17.2 on
  the failing sequences. With `+PERF`, the input stalls of seeds 53 and
  54 come with a full line buffer, and on the rows of seed 54 that hold it
  off the matcher takes 45 to 50 clocks per block, against 39.5 at the
  raster, with 4,600 to 5,600 clocks of cache lookup stalls per block row.
  Longer reference reads are not built yet. The range-limit sequence reads 2.178 frame sizes,
  within the 2.5 of the target.
- On 128-pixel lines the matcher averages 56.3 clocks per block, held up by
  the search engine, so a searched row of eight blocks takes about 490
  clocks against 316 of input and the line buffer's lag grows by about 180
  clocks a row. One 128-line frame fits in the 80-line layout
  (`truncated_long` held at most 65 lines), but a run of searched narrow
  frames would hold the input off. This is extrapolated from the measured
  rate, and no test runs such a sequence.
- The line buffer's 40- and 80-line layouts cost 808 um^2 in the line
  buffer and 262 um^2 in the writer (`make synth-unit-tsh_linebuf` and
  `synth-unit-tsh_writer`), mostly the 80 entries of line meta and their
  80-to-1 selection. The drain at a layout change is exercised only by
  `random` on the min build, its length is not measured, and the clocks the
  raster loses to the ingress on a shared bank are not counted.
- The cache's lookup reads 8 luma and 4 chroma sets a clock instead of
  comparing every set, but its tags stay in flip-flops, so every set read
  is a multiplexer over a class bank. The generic gates of the cache
  (`make synth-cache`) fell only from 317,208 to 302,307: luma tags with
  their read probes from 174,375 (tags and line scan) to 169,719, chroma
  from 51,134 to 41,431. The storage with its write enables, the sweep's
  read of any set and the pin raise of the written sets are most of what
  is left.
- The cache's read ports probe the sets of their own lines rather than
  taking the set and way from a table kept per block, because such a table
  would bound the blocks in flight and the shape of a footprint, which the
  pin interface does not bound.
- The stepped lookup made the cache larger after mapping, although its
  generic gates fell. With the ABC area script (`make
  synth-unit-tsh_cache`) the cache takes 50,366.7 um^2, 419,317 cells and
  35,812 flip-flops, against 46,619.4 um^2, 381,570 cells and 35,832
  flip-flops before, of which the luma tags take 24,976.9 um^2 and the
  chroma tags 6,838.4 um^2. The least-area goal of the change is not met.
  The read multiplexers over the flip-flop tags, which replaced the
  all-set compare, map to more cells than the compare did.
- The cache's worst path before placement now has +993.7 ps of slack over
  38 logic levels (`pin_luma.x` through the first lookup step to the luma
  decide stage), against +494.6 ps over 50 levels before, both with the
  ABC area script. The speed script now finishes, in about 95 minutes on
  a heavily loaded machine (`make synth-unit-tsh_cache SYNTH_AREA_UNITS=`):
  50,516.9 um^2, 432,591 cells and +912.0 ps over 33 levels
  (`pin_luma.y` to the luma decide stage), so the area script stays the
  default for the cache.
- On its own stream of a pan with four moving objects and 128-clock fill
  latency, the cache unit testbench reaches 53.5 clocks per block at 64 KiB
  with 24 reads against a target of 41, at 0.456 fill beats per clock
  (`make test-cache`, test `full_load`), so the target is missed after two
  attempts. The first attempt, with luma reads held open for 32 clocks and
  two fill lines per MSHR, reached 56.0. Reads carry 1.53 lines on
  average, and 50% of them hold a whole tile but only 2% more than one,
  because the lookup allocates the lines of a window in set order, which
  puts adjacent tile columns in different clocks. The pixel-class read IDs
  then still limit the rate (22 in flight at the peaks).
- The (+8, +7) pan reads 1.358 frame sizes of reference, above 1.35
  (`traffic`, seed 53), where the cache with one read per line or tile read
  1.333. Reads now wait up to 8 clocks for a join, so lines stay pending
  longer and the victim choice on this pan, whose band does not fit, finds
  fewer evictable ways. The test is not in the known failures, so it fails
  `make test`.
- On the 24-line vertical and diagonal pans the input is held off in the
  third frame (`traffic` seeds 55, 57 and 58 with `+PERF`), for 168,061
  clocks on the (0, +24) pan at 42.3 clocks per block and 20.3 reads in
  flight on average. The new lines of each block are a lower and an upper
  half of two tile rows, which are not contiguous, so almost every read is
  3 beats and the read IDs limit the rate. These runs are already known
  failures for their traffic.
- A reference read joins only the next line of its page, so a footprint
  edge that leaves a lower half of one tile row and the upper half of the
  next is fetched as 3-beat reads, and the next block's tile column of a
  pan, about 40 clocks later, is read on its own because a longer wait
  does not fit beside the 128-clock latency. A page order with the lower
  halves after the upper halves was not evaluated.
- The fill lines bound the fill rate at about 140 clocks a line. The
  8-read build has 24 of them and sustains about 1.4 frame sizes at 39.5
  clocks per block, which is computed, not measured.
- The cache's victim ranks estimate the reach of the next block row from
  the lookups it has seen, because no port carries the matcher's candidate
  vectors, so they only approximate the traced policy.
- A client region larger than the matcher sends can need more ways of a set
  than it has. The cache then completes the oldest block's lookup unplaced
  after three clocks and that block passes through with an error mark. No
  cache unit test looks up such a region, so the path is not exercised.
- The cache's pipeline model (`make model-tsh_cache_pipe`) took 264 s of its
  300-s limit on a heavily loaded machine, and it leaves out the sweep, the
  error table and a second read ID.
- Synthesis covers each unit as its own top. Every unit but the FFT
  engine, the correlation unit and the AXI arbiter was synthesized on the
  current RTL, and those three have not changed since their runs. The
  whole design
  (`make synth-top`) has not been synthesized or timed, so paths across
  units and the few flip-flops of the top are not timed, and the unit runs
  give port-to-port paths 60% of the period. No figure is after placement.
- The SRAM estimate is 1,802,624 bits of the 1,835,008-bit budget (98.2%),
  which leaves 32,384 bits. The peak table holds 32 window
  rows of every window column (122,880 bits at 1920 pixels), more than the
  plan's 46,080, and the MC fetch's prediction store (28,672 bits) and the
  12-bit error row (32,768 bits) are not in the plan's table.
- The absorbed memory write stall (4,480 clocks at the 1080p480 raster,
  4,520 also passing) was measured at one phase (line 515 of a restarted
  frame) only, and its edge has not been measured since the tile writer
  change. The line buffer, whose lines the reference tile writes hold, set
  the edge before that change. The decimated-luma burst queue keeps 68
  entries of 56 bits in flip-flops, and no test fills the sample queue to
  its limit.
- The RAM wrapper testbench runs the shapes 1024x36, 1024x32, 256x48,
  1920x10 and 4096x10, not every shape of the Memories table (the 128x256
  decimated-luma queue among them).
- The top's checker of the OR-merged event buses holds its own table of
  which unit owns which field, and nothing checks it against the unit
  checkers.
- Frames of one or two windows arriving faster than the FFT engine can
  process them can lose a late peak entry (Correlation and peak unit,
  Throughput). Late windows are reached at the top level only on frames of
  one window row (`peak_late`, `stats_pan` seed 62).
- A block counts as still when its zero-vector SAD is within 5 sigma of its
  best SAD, with sigma from NOISE_LUT, so the histogram depends on a noise
  table that is close to the true noise. With a table far below it, still
  blocks drop out. The difference bins are four codes wide and the last
  collects everything from 60 codes, so at sigma 48 a few percent of the
  blocks saturate into it (`hist_sigma` seed 75 still gives 48.02). The
  snapshot check sees a publication only when the confidence or PEAK_LATE
  outputs change, so whether a read falls in a publication clock depends on
  the seed.
- The end of a short frame is only known when the next frame starts, so a
  short frame that is the last input is never counted in FRAME_OUT and its
  context is not retired until a new frame arrives.
- `make coverage` takes its data from the `test-top` runs of the default
  build, which is instrumented for it, and each of those runs takes about
  three times the CPU time of a plain build (3.1 times on six lines of the
  list). The time of the whole `make ci` on eight and on two cores has not
  been measured with it. Under the load of a shared machine the instrumented
  `throughput` and `fft_busy` runs took about 1,300 s of wall-clock time
  (390 s of CPU time), more than the 900 s limit of the test runner, so a
  loaded CI machine can kill them.
- Coverage of rtl/ was measured on the runs of 61 of the 65 lines of the
  test list for the default build (the known failures `traffic` 55 to 58
  were not run). They reach 98.7% of the
  lines and 97.5% of the branches, with no unit under 90%. The figures
  leave out the 24 functions whose arms end in `return`, which Verilator
  5.052 does not count, and four constant functions of the RAM wrappers
  (`dv/coverage/exclusions.list`). Without those exclusions rtl/common, the
  lines of rtl/linebuf and rtl/mcfetch and the branches of rtl/corr are
  under 90%.
- Four of the 68 listed cover points are not hit, and each is marked
  as missed with its reason in `dv/coverage/cover_points.list`:
  `c_retire_waits_for_response` (no test holds the write channels across
  the end of a frame), `cover_luma_set_pinned` and `cover_chroma_set_pinned`
  (no top-level frame pins a whole set of the 64 KiB cache, which the cache
  unit tests reach) and `eight_candidates` (no scene gives a block eight
  candidates more than two half pixels apart). The FFT point
  `inverse_then_forward_transform` was defined anew after the full run,
  because its first form cannot occur. On the rebuilt build only 26 lines
  of the list were run, and `pan` 30 and 32 among them hit it.
- One of the 30 test mutants is waived: the reset value of the cache's
  `forced_valid`, because lookups before the first rotation after reset
  are not defined. The proof of the framer's reset-value mutant assumes
  that every register without a reset starts at zero in both copies. Each
  mutant runs against one test only. Mutant 28 (the statistics queue hold)
  is caught only by the unit's proof, because no top-level input brings the
  queue within four entries of its limit, and that proof treats the MC
  fetch as holding any number of jobs. The equivalence proofs compare the
  module's outputs, not the bound checkers' view of its internal state.
  The arbiter proof runs at 8 IDs, so the branch that only a 32-ID pool
  builds is checked in simulation only. `make pnr` does not exist yet.
- The line buffer and raster output proofs of `make formal` are bounded,
  at 24 and 20 clocks from reset, because k-induction of the line buffer
  with its invariants did not finish in 10 minutes and the raster order
  grows exponentially harder with depth. The line buffer bound does not
  reach the reuse of a slot after the 80-line ring wraps, and the only
  raster frame that leaves whole within its bound is 16 x 2 pixels. The
  line buffer proof takes 192 seconds. The reference tile cache
  has no proof of its rotation, MSHR ownership or fill placement.
