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
  vector where the window admits the static fallback, the previous frame's
  vector, the window's phase-correlation peaks and the best peaks of the
  nearest windows), a four-point integer refinement and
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

which runs `lint`, `elab`, `test`, `formal` and `mutants`. `.ci/run` installs
what it needs and calls it.

| Target | What it runs |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on the default build and the builds at the edges of every parameter range; every waiver in `rtl/lint/waivers.vlt` has its reason |
| `elab` | Yosys with read_slang on the same builds, failing on any latch, combinational loop, undriven or multiply driven net |
| `test` | The C model's self-test, the RAM wrapper and FIFO tests, the cache unit testbench on three builds (`test-cache`), the FFT unit testbench against the C model (`test-fft`), the NumPy checks of the model's transform and peaks against double precision (`test-numpy`), and the top-level tests against the C model on three builds (`test-top`, `dv/tests/tests.list`) |
| `formal` | SymbiYosys proofs at small sizes of the AXI arbiter's read ID pool and routing at 8 IDs and of its write ordering, the line buffer's word ownership, the raster output order, the filter lane's convex output and the statistics queue, with their cover runs (see the Verification plan, section Formal proofs) |
| `mutants` | The 30 test mutants of `dv/mutants/mutants.tsv`, each against its own test in one switched copy of the tree, with the eqy proof of the proved survivor; fails on a survivor that is neither proved nor waived |
| `test-long` | Top-level tests too long for `make ci` (`dv/tests/long.list`, the 2160p120 engine load), outside CI |
| `coverage` | Line and branch coverage of `rtl/` over a subset of the top-level tests, and the cover points of `dv/coverage/cover_points.list`, outside CI (see the known issues) |
| `model` | The Murphi models of the cache protocol and the cache trace model (outside CI, needs the rumur package) |
| `synth` | OpenROAD-flow-scripts synthesis of every unit as its own top at the default parameters and 320 MHz, with area, cells, flip-flops, macro bits and the worst setup path at the slow corner per unit (outside CI). `synth-unit-<unit>` runs one unit, `synth-top` the whole design, `synth-summary` prints the table |
| `synth-cache` | Yosys generic synthesis of the cache alone, cells per instance (`dv/unit/cache/cache.mk`) |

## Measured results

Every figure below was measured on the default build (1920 pixels,
CACHE_KB 64, 24 reads) unless its row says otherwise, by the make target
named in its row.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Input held off at the 1080p480 raster (2200 x 1125 samples, 480 beats per 592.6-clock line), 128-clock read latency, no output backpressure | never, four pixels per clock sustained | never in three frames. Line buffer at most 18 of 20 slots, 5,196 to 10,268 clocks from a frame's first input beat to its first output beat, 33.4, 33.9 and 34.6 clocks per block in the matcher, MC fetch and filter of the first searched frame, 10.05 reads in flight on average and 24 at most | `make test` (test `throughput`, `+PERF`) |
| Reference read traffic on global pans at the four vertical phases mod 4 | at most 1.35 frame sizes | 1.257, 1.229, 1.224 and 1.333 frame sizes on a (+8, +4) to (+8, +7) pixel pan of 1920 x 1080 | `make test` (tests `traffic`, seeds 50 to 53) |
| Reference read traffic on vertical and diagonal pans of 24 lines | at most 1.35 frame sizes | 1.719, 1.541, 1.583 and 1.767 frame sizes on (0, +24), (0, -24), (+24, -24) and (-16, +24) pixel pans, missed (see the known issues) | `make test` (tests `traffic`, seeds 55 to 58) |
| Reference read traffic on a multi-object sequence | at most 2.5 frame sizes | 1.437 frame sizes | `make test` (test `traffic`, seed 54) |
| PSNR gain after eight frames at sigma 32, 256 x 128 textured pan of (3, 1) pixels a frame | at least 6 dB | 7.03 dB (42.28 dB in, 49.31 dB out) | `make test` (test `filter_pan`, seed 4) |
| The same on a half-pel pan of (2.5, 1.5) pixels a frame | at least 6 dB | 1.55 dB, missed (see the known issues) | `make test` (test `filter_pan`, seed 43) |
| The same, pan with peaks taken after a restart | at least 6 dB | 6.46 dB | `make test` (test `pan_restart`, seed 45) |
| Vectors within half a pixel of the true motion after eight frames | at least 95% | 100% on both `filter_pan` pans, 99.2% on `pan_restart` | `make test` (tests `filter_pan`, `pan_restart`) |
| FFT SQNR against double precision, lowest window of each stimulus class | at least 60 dB | 69.4 dB (impulse), 74.2 dB (textured), 77.3 dB (low level), 78.8 dB (random), 80.9 dB (full scale), exact (constant); inverse path at least 74.9 dB | `make test` (`test-numpy`) |
| First phase-correlation peak against double precision on clean integer and sub-pixel shifts | within half a pel | within 0.5 half pel on every clear peak | `make test` (`test-numpy`) |
| FFT engine busy share at 1080p480 (120 windows a frame) | fits the frame time | 80.5% of the 666,667-clock frame, about 129,860 clocks to spare, 4,473 clocks per window | `make test` (test `fft_busy`, seed 61) |
| FFT engine busy share at 2160p120 (480 windows a frame, 4096-pixel build) | fits the frame time | 79.9% of the 2,666,667-clock frame, about 536,610 clocks to spare, 4,438 clocks per window | `make test-long` (test `fft_busy`, seed 62) |
| Longest memory write stall absorbed at the 1080p480 raster without holding off the input | stated by the specification | 4,480 clocks, and 4,520 clocks as well since the tile writer reads each column as soon as it is final. The longest has not been measured again | `make test` (tests `write_stall`, seeds 60 and 61) |
| SRAM macro capacity | at most 1,835,008 bits | 1,802,624 bits over all units, as the Memories document gives | `make synth` |
| Worst setup slack at the slow corner, before placement, 320 MHz | at least 0 | at least 0 in every unit, the least +494.6 ps in the cache (mapped with the ABC area script), +1,102.9 ps or more in every other unit. Whole design not timed | `make synth` |

Standard-cell area per unit at the slow corner, before placement, from
`make synth`:

| Unit | Area (um^2) | Cells | Flip-flops | Macros | Macro bits | Worst slack (ps) |
| --- | --- | --- | --- | --- | --- | --- |
| tsh_cache | 46,619.4 | 381,570 | 35,832 | 78 | 500,352 | 494.6 |
| tsh_filter | 23,158.2 | 166,158 | 28,177 | 4 | 32,768 | 1,596.2 |
| tsh_corr | 15,057.8 | 117,304 | 13,818 | 34 | 155,648 | 1,102.9 |
| tsh_mcfetch | 12,368.2 | 90,993 | 13,528 | 7 | 28,672 | 1,911.1 |
| tsh_matcher | 10,791.2 | 77,109 | 13,042 | 4 | 5,888 | 1,297.4 |
| tsh_linebuf | 8,501.1 | 85,646 | 2,961 | 120 | 983,040 | 1,244.0 |
| tsh_search | 7,218.3 | 55,641 | 5,561 | 0 | 0 | 1,427.6 |
| tsh_fft | 6,624.5 | 53,035 | 4,023 | 32 | 47,104 | 1,514.7 |
| tsh_ingress | 4,263.9 | 30,493 | 5,698 | 5 | 40,960 | 1,621.3 |
| tsh_ctrl | 3,597.3 | 25,968 | 4,279 | 0 | 0 | 1,615.7 |
| tsh_writer | 3,530.0 | 26,564 | 4,062 | 0 | 0 | 1,812.1 |
| tsh_stats | 1,660.3 | 12,628 | 1,713 | 1 | 8,192 | 1,554.8 |
| tsh_axi_arb | 1,206.7 | 9,289 | 1,375 | 0 | 0 | 1,548.5 |
| Total | 144,596.9 | 1,132,398 | 134,069 | 285 | 1,802,624 | |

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
- Reference read traffic on 24-line vertical and diagonal pans misses
  1.35 frame sizes in the three-frame `traffic` runs (seeds 55 to 58, known
  failures). The zero-vector region is now looked up only where the window
  admits the fallback, but the first frame after the restart has no peaks,
  finds vectors near zero, and the next frame reads the zero band again
  through those temporal candidates. On a five-frame run of seed 55 the
  frames after that settle at about 1.16 frame sizes, so the miss is the
  start-up of a pan.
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
- The cache's tags stay in flip-flops, about 165,000 (luma) and 51,000
  (chroma) of the cache's 317,000 generic gates (`make synth-cache`). Every
  lookup window covers one line of every set of its group, so an SRAM tag
  store would need one bank per set for a lookup per clock, or a serial
  lookup of up to 81 clocks that breaks the 41-clock block budget, and
  fewer ways miss the traffic target (1.477 at four luma ways on the
  (+8, +7) pan).
- The cache's worst path before placement has +494.6 ps of slack over 50
  logic levels (luma tag decision window to `pin_chroma.ready`), mapped
  with the ABC area script because the speed script ran for over an hour.
  The previous run of the same script gave +26.0 ps over 74 levels, so the
  figure moves by hundreds of picoseconds between runs, and the path may
  fail after placement.
- On its own stream of a pan with four moving objects and 128-clock fill
  latency, the cache unit testbench reaches 61.8 clocks per block at 64 KiB
  with 24 reads, against 39.5, at 0.40 fill beats per clock. Only 13 to 20%
  of its fills are whole tiles, so the pixel-class read IDs limit the rate.
  The top-level throughput test meets its target on the project's pan.
- The cache's victim ranks estimate the reach of the next block row from
  the lookups it has seen, because no port carries the matcher's candidate
  vectors, so they only approximate the traced policy.
- At CACHE_KB 16 a footprint can need more ways of a set than it has. The
  cache then completes the oldest block's lookup unplaced after three
  clocks and that block passes through with an error mark, which avoids
  the hang but degrades blocks on adversarial vectors.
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
- A frame restarted by a scene cut still reads the previous vector rows,
  asks for its peaks (the answers are dropped) and requests a cache
  rotation without lookups. The model sets AUX_READ only for searched
  blocks, so a vector read error in such a frame would differ, and no test
  combines the two.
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
- The histogram test needs a noise sigma of about 12 codes or less. Above
  that a half-pixel vector averages away more SAD than LAMBDA 255 costs and
  blocks stop being still. The snapshot check sees a publication only when
  the confidence or PEAK_LATE outputs change, so whether a read falls in a
  publication clock depends on the seed.
- The end of a short frame is only known when the next frame starts, so a
  short frame that is the last input is never counted in FRAME_OUT and its
  context is not retired until a new frame arrives.
- `make coverage` is not part of `make ci`. On ten top-level runs it
  measured 96.5% of 983 line points and 96.0% of 1,902 branch points of
  `rtl/`, with `rtl/common` (66.7% of lines), the MC fetch's lines (83.1%)
  and the correlation unit's branches (89.9%) under 90%, and 6 of the 17
  listed cover points not hit (`shared_ports_collide`,
  `c_retire_waits_for_response`, `cover_luma_set_pinned`,
  `cover_chroma_set_pinned`, `cover_error_table_full`,
  `cover_rotation_with_fills`), so the target fails. Its build half has not
  run end to end with the flags it now uses.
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
