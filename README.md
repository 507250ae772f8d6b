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
- A reference tile cache of 640 half-tile lines in SRAM macros (`CACHE_KB`
  64, 60 KiB of line data), with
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
  and the chroma gain, every output a convex combination of cur and mc. In
  blocks with a half-pel vector the luma prediction is first moved towards
  cur by the smoothed signed error, cored by half of sigma.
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
| `test` | The C model's self-test, the RAM wrapper and FIFO tests, the cache unit testbench on three builds (`test-cache`), the FFT unit testbench against the C model (`test-fft`), the NumPy checks of the model's transform and peaks against double precision (`test-numpy`), and the top-level tests against the C model (`test-top`, `dv/tests/tests.list`) on the default build instrumented for coverage, the min and max builds, and the raster build, which has the default parameters without the instrumentation and runs the 1080p480 tests |
| `formal` | SymbiYosys proofs at small sizes of the AXI arbiter's read ID pool and routing at 8 IDs and of its write ordering, the line buffer's word ownership, the raster output order, the filter lane's convex output, the statistics queue, the clearing of every cache line at rotation and, bounded, the cache's MSHR ownership and fill placement, with their cover runs (see the Verification plan, section Formal proofs) |
| `mutants` | The 38 test mutants of `dv/mutants/mutants.tsv` (30 drawn by unit shares and the eight returned survivors of the first table), each against its own test in one switched copy of the tree, or in a copy of its own where the line is fixed at elaboration, with the proofs of the proved survivors. Prints the counts of the whole table, and fails on a result that differs from the table's outcome, on more than two waived rows and on a row that could not run. A row listed as survived is a known issue and does not fail it |
| `test-long` | Top-level tests too long for `make ci` (`dv/tests/long.list`, the 2160p120 engine load and 48 frames of 1920 x 1080 back to back), outside CI |
| `coverage` | Line and branch coverage of `rtl/` and the cover points of `dv/coverage/cover_points.list`, merged from the `test-top` runs of the instrumented default build, with the figures per unit; fails below 90% of the lines or of the branches of `rtl/` (macro simulation models and the functions of `dv/coverage/exclusions.list` left out), on a missed cover point that the list does not mark as missed, and on a missing data file or an unparsed line. `coverage-report` gives the figures of the last run |
| `model` | The Murphi models of the cache protocol and the cache trace model (outside CI, needs the rumur package) |
| `synth` | OpenROAD-flow-scripts synthesis of every unit as its own top at the default parameters and 320 MHz, with area, cells, flip-flops, macro bits and the worst setup path at the slow corner per unit (outside CI). `synth-unit-<unit>` runs one unit, `synth-top` the whole design, `synth-summary` prints the table |
| `synth-cache` | Yosys generic synthesis of the cache alone, cells per instance (`dv/unit/cache/cache.mk`) |
| `pnr` | The stock OpenROAD flow on ASAP7 with `syn/config.mk` and `syn/constraint.sdc`, at 320 MHz with input and output delays on every port and the WC and BC corners, on the units below 60,000 cells as their own tops (`PNR_UNITS`, largest first), to the end of routing or to `PNR_UNIT_STAGE`. `syn/pnr_report.tcl` reads the last stage of each, and the summary gives the stage, setup and hold WNS and TNS at both corners, core area, utilization, macros and router violations, and fails on a missing report, an unparsed line or a unit not closed (outside CI) |
| `pnr-top` | The same flow on the whole design, which at about 1.3 million cells cannot be routed in this machine's memory, as far as `PNR_TOP_STAGE` (global route by default, outside CI). Its 285 macros are placed in shelves by unit by `syn/macro_place.tcl` |

## Measured results

Every figure below was measured on the default parameters (1920 pixels,
CACHE_KB 64, 24 reads) unless its row says otherwise, by the make target
named in its row. The 1080p480 runs use the `raster` build, which has the
default parameters without coverage instrumentation.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Input held off at the 1080p480 raster (2200 x 1125 samples, 480 beats per 592.6-clock line), 128-clock read latency, no output backpressure | never, four pixels per clock sustained | never in the three frames of each of these sequences: the (+4, +2) pan of `throughput`, the (+8, +4), (+8, +5), (+8, +6) and (+8, +7) pans (`traffic` 50 to 53), the multi-object sequence (54) and the (0, +24), (0, -24), (+24, -24) and (-16, +24) pans (55 to 58). Missed on the range-limit objects (`traffic` 59), held off for 300,306, 287,346 and 253,674 clocks in frames 2 to 4 (see the known issues). On `throughput` the line buffer held at most 16 of 20 slots, with 8.43 reads in flight on average and 24 at most | `make test` (tests `throughput` with `+PERF` and `traffic` 50 to 59) |
| Reference read traffic on global pans at the four vertical phases mod 4 | at most 1.35 frame sizes | 1.240, 1.188, 1.187 and 1.328 frame sizes on the (+8, +4) to (+8, +7) pans of 1920 x 1080 | `make test` (tests `traffic`, seeds 50 to 53) |
| Reference read traffic on vertical and diagonal pans of 24 lines | at most 1.35 frame sizes | 1.232, 1.197, 1.208 and 1.283 frame sizes on the (0, +24), (0, -24), (+24, -24) and (-16, +24) pans | `make test` (tests `traffic`, seeds 55 to 58) |
| Reference read traffic on a multi-object sequence | at most 2.5 frame sizes | 1.383 frame sizes | `make test` (test `traffic`, seed 54) |
| Reference read traffic on twelve objects moving by the vector range limits, five frames | at least 2 and at most 2.5 frame sizes | 2.290 frame sizes, 16.51 reads in flight on average and 24 at most | `make test` (test `traffic`, seed 59) |
| Reference reads of a whole tile plane or more (six beats or more) | reported | 37.0%, 24.4%, 21.7% and 15.3% of the reads (54.6%, 39.5%, 35.8% and 26.7% of their beats) on `traffic` 50 to 53, 30.2% (47.0%) on the multi-object sequence, 11.6% to 16.6% (21.0% to 28.6%) on the 24-line pans and 30.2% (47.2%) on the range-limit objects | `make test` (tests `traffic`, seeds 50 to 59) |
| Cache unit testbench, full-load stream of a pan with four moving objects at 128-clock fill latency | 41 clocks per block or less | 52.5 clocks per block, missed (see the known issues). 0.465 fill beats per clock, 2.03 frame sizes, 16.4 luma and 11.2 chroma lookup clocks per block | `make test-cache` (test `full_load`, seed 110) |
| Input held off on ten searched frames of the narrowest sustained width, 640 x 256 at the 1080p480 line period and blanking scaled to the frame | never | never, ERROR 0 | `make test` (test `narrow`, seed 70) |
| Input held off below that width, 128 x 256 and 128 x 128 | allowed, no pixel lost, no ERROR bit from the hold-off | 71,765 clocks at 128 x 256 with ERROR 0, and at 128 x 128 PEAK_LATE alone, whose one window row leaves the peaks to their own timing. Every beat matched the model | `make test` (test `narrow`, seeds 71 and 79) |
| Noise sigma from the spread of the published histogram, static flat and 25%-contrast textured scenes at sigma 16, 32 and 48 | the input sigma within the tolerance of the test (2.57, 3.37 and 4.17 codes) | 15.81, 31.57 and 48.02 (flat), 15.70, 31.82 and 47.77 (textured), every block counted, HIST equal to the model | `make test` (test `hist_sigma`, seeds 73 to 78) |
| A scene cut, a vector read error in the restarted frame and SLVERR on a reference read in the frame after it | the restarted frame reads no reference, vectors or peaks | 0 bytes read from the errored vector slot, 0 peak requests, 14 blocks of the next frame degraded, ERROR shows REF_READ alone | `make test` (test `cut_errors`, seed 72) |
| PSNR gain after eight frames at sigma 32, 256 x 128 textured pan of (3, 1) pixels a frame | at least 6 dB | 7.07 dB (42.28 dB in, 49.35 dB out) | `make test` (test `filter_pan`, seed 4) |
| The same on a half-pel pan of (2.5, 1.5) pixels a frame of the same texture, half-pixel frames made by 2 x 2 averaging | at least 6 dB | 1.92 dB, missed (see the known issues) | `make test` (test `filter_pan`, seed 43) |
| The same on a band-limited texture (luma up to 1/8 of the sampling rate) panned by (3, 1), (2.5, 1.5), (0.5, 0.5) and (-1.5, 2.5) pixels a frame on 256 x 128, and by (7.5, -3.5) on 512 x 256 | at least 6 dB | 7.12 dB on the integer pan. Missed on the half-pel pans with 4.90, 4.36, 5.59 and 4.62 dB (see the known issues) | `make test` (test `band_pan`, seeds 70 to 74) |
| The same on a second band-limited texture panned by (4.5, 0), (-1, 2.5) and (-3.5, -1.5) pixels a frame on 256 x 128 | at least 6 dB | 6.27 dB on (-1, 2.5). Missed on the other two with 5.20 and 4.80 dB (see the known issues) | `make test` (test `band_pan`, seeds 80 to 82) |
| The same, pan with peaks taken after a restart and after a cut | at least 6 dB | 6.52 and 6.53 dB | `make test` (test `pan_restart`, seed 45) |
| Vectors within half a pixel of the true motion after eight frames | at least 95% | 100% on both `filter_pan` pans and on `band_pan` 70 to 73, 99.9% on `band_pan` 74, 99.2% and 98.8% on `pan_restart` | `make test` (tests `filter_pan`, `band_pan`, `pan_restart`) |
| FFT SQNR against double precision, lowest window of each stimulus class | at least 60 dB | 69.4 dB (impulse), 74.2 dB (textured), 77.3 dB (low level), 78.8 dB (random), 80.9 dB (full scale), exact (constant); inverse path at least 74.9 dB | `make test` (`test-numpy`) |
| First phase-correlation peak against double precision on clean integer and sub-pixel shifts | within half a pel | within 0.5 half pel on every clear peak | `make test` (`test-numpy`) |
| FFT engine busy share at 1080p480 (120 windows a frame) | fits the frame time | 80.5% of the 666,667-clock frame, about 129,700 clocks to spare, 4,475 clocks per window at most on average | `make test` (test `fft_busy`, seed 61) |
| FFT engine busy share at 2160p120 (480 windows a frame, 4096-pixel build) | fits the frame time | 79.9% of the 2,666,667-clock frame, about 536,610 clocks to spare, 4,438 clocks per window. Not run again on the current RTL | `make test-long` (test `fft_busy`, seed 62) |
| Longest memory write stall absorbed at the 1080p480 raster without holding off the input | stated by the specification | 4,480 and 4,520 clocks pass. The longest has not been measured again | `make test` (tests `write_stall`, seeds 60 and 61) |
| Line and branch coverage of `rtl/` | at least 90% each | 98.7% of 1,007 line points and 97.2% of 1,986 branch points, every unit at 91.7% or more. 63 of 68 cover points hit (see the known issues) | `make coverage` |
| SRAM macro capacity | at most 1,835,008 bits (1.75 x 2^20) | 1,802,624 bits in 285 macros | `make synth-top` |
| Worst setup slack of the whole design at the slow corner, before placement, 320 MHz, data pins only | at least 0 | +1,266.7 ps over 45 logic levels, from the cache's frame width register (`u_cache/width`) to the luma port's error flag. The worst path between two units, from the cache's luma tags to the matcher's prefetch queue, has +1,268.0 ps. Mapped with the ABC area script, on the RTL before the correlation hold-off | `make synth-top` |
| Layout of the whole design, 320 MHz, WC and BC corners | no negative setup or hold slack at either corner | floorplan only, not placed. Without wires and with only the drivers of overloaded nets sized, setup +1,266.8 ps (WC) and +1,845.7 ps (BC), hold +47.9 ps (WC) and -1.9 ps (BC, 384.5 ps in all, see the known issues), core 596,835.0 um^2 at 40.5% utilization, 285 macros | `make pnr-top` |
| Layout of the units below 60,000 cells as their own tops, 320 MHz, slow (WC) and fast (BC) corners | routed, no DRC, no negative setup or hold slack | the statistics unit and the AXI arbiter routed to the end with 0 DRC and no negative slack. The other units are not routed (see the layout table below and the known issues) | `make pnr` |
| Test mutants of `dv/mutants/mutants.tsv` killed or proved equivalent | every mutant, at most two waived | 32 killed, 3 proved equivalent, 2 waived and 1 survived (mutant 32, see the known issues) of 38 | `make mutants` |
| `.ci/run` on a clean clone, empty HOME | at most 35 minutes on 8 cores, and under 100 minutes on 2 | 8 cores: 20.8 minutes (1,250 s, 8,649 s of processor time). 2 cores (`taskset -c 0,1`): 60.1 minutes (3,603 s) on the tree before the cache proofs, the correlation hold-off, the returned mutants and the back-to-back tests, with the other six cores loaded (see the Verification plan, section CI time) | `.ci/run` |

Standard-cell area per unit at the slow corner, before placement, from one
run of `make synth-top`, which synthesizes the whole design with the unit
hierarchy kept. It is mapped with the ABC area script. The speed script,
which takes about 95 minutes on the cache alone, was not run on the whole
design. The run was made on the RTL before the correlation's hold-off,
which changed the correlation scheduler, the decimated luma writer and the
framer. Those units have not been synthesized since.

| Unit | Area (um^2) | Cells | Flip-flops | Macros | Macro bits |
| --- | --- | --- | --- | --- | --- |
| tsh_cache | 52,105.9 | 433,551 | 37,704 | 78 | 500,352 |
| tsh_filter | 23,617.0 | 170,608 | 27,755 | 4 | 32,768 |
| tsh_corr | 17,665.0 | 141,054 | 13,820 | 34 | 155,648 |
| tsh_mcfetch | 12,549.0 | 96,921 | 13,528 | 7 | 28,672 |
| tsh_matcher | 11,154.1 | 81,083 | 13,052 | 4 | 5,888 |
| tsh_search | 8,700.2 | 75,478 | 5,561 | 0 | 0 |
| tsh_linebuf | 8,544.6 | 86,609 | 2,961 | 120 | 983,040 |
| tsh_fft | 8,419.5 | 73,502 | 4,023 | 32 | 47,104 |
| tsh_ingress | 4,386.0 | 30,723 | 5,698 | 5 | 40,960 |
| tsh_ctrl | 4,077.0 | 29,500 | 4,279 | 0 | 0 |
| tsh_writer | 3,659.8 | 28,104 | 4,044 | 0 | 0 |
| tsh_stats | 1,935.4 | 15,344 | 1,733 | 1 | 8,192 |
| tsh_axi_arb | 1,215.0 | 8,837 | 1,375 | 0 | 0 |
| top's own logic | 296.3 | 1,828 | 441 | 0 | 0 |
| Total | 158,324.8 | 1,273,142 | 135,974 | 285 | 1,802,624 |

Layout of the units as their own tops with `syn/config.mk` and
`syn/constraint.sdc`, at 320 MHz with the WC and BC corners, each run by
`make pnr-run-<unit>` of `make pnr`. The slacks are in ps and are taken at
the last stage reached, after global routing with its parasitics or from
the detailed route. DRC is the number of router violations left after
detailed routing.

| Unit | Stage reached | Setup WNS / TNS WC | Setup WNS / TNS BC | Hold WNS WC / BC | Core (um^2) | Utilization | DRC |
| --- | --- | --- | --- | --- | --- | --- | --- |
| tsh_stats | routed to the end | +1,184.2 / 0.0 | +1,750.9 / 0.0 | +63.7 / +11.4 | 5,605.7 | 36.2% | 0 |
| tsh_axi_arb | routed to the end | +1,245.5 / 0.0 | +1,540.8 / 0.0 | +95.9 / +44.7 | 8,591.6 | 16.7% | 0 |
| tsh_search | global route, ended in detailed routing | +854.7 / 0.0 | +1,860.9 / 0.0 | +102.5 / +47.7 | 17,970.7 | 41.8% | not routed |
| tsh_fft | not run | | | | | | |
| tsh_ingress | global route, stopped in detailed routing | +948.1 / 0.0 | +1,683.8 / 0.0 | +92.9 / +11.9 | 14,132.7 | 41.9% | not routed |
| tsh_writer | global route, detailed routing not run | +1,287.2 / 0.0 | +1,989.4 / 0.0 | +74.0 / +33.0 | 23,477.9 | 16.5% | not routed |
| tsh_ctrl | global route, detailed routing not run | +1,193.0 / 0.0 | +1,667.7 / 0.0 | +89.4 / +38.4 | 8,955.8 | 41.7% | not routed |

The arbiter was run on an earlier tree, whose arbiter sources differ from
the current ones only in package constants that the arbiter does not read.
The search engine's figures are from the report step of `make pnr` on its
global route, run after its detailed route had ended unfinished.
Its die is set by its 3,376 pins, not by its cells, and the writer's and
the statistics unit's core utilization is lowered for the same reason.

## Known issues

Each line is a feature not yet complete, a target not yet met or measured,
or a weakness found and left, with its reason. The top-level tests that
fail for these reasons are listed in `dv/tests/known_failures.list`, so they
run in every `make test` and are reported as failures without failing it.

### Targets missed

- On most half-pel pans the PSNR gain after eight frames misses 6 dB
  although every vector is right: 4.90, 4.36, 5.59 and 4.62 dB on the
  band-limited pans (`band_pan` seeds 71 to 74), 5.20 and 4.80 dB on two of
  the three pans of a second texture (`band_pan` seeds 80 and 82), and
  1.92 dB on the pan whose half-pixel frames are 2 x 2 averages of a texture
  with pixel-scale detail (`filter_pan` seed 43), all known failures. The
  third pan of the second texture (`band_pan` seed 81) gains 6.27 dB, and
  the integer pans 7.12 and 7.07 dB. The bilinear half-pel prediction that
  the requirements fix attenuates the texture by less than one sigma a
  frame (0.85 at 1/8 cycle in both axes), and the attenuated output becomes
  the next reference, so the loss builds up in the recursion. The filter
  corrects the luma prediction of half-pel blocks by the smoothed signed
  error, cored by half of sigma (see the interface specification, section
  Filter). Without it the same pans gained 2.57, 2.47, 3.14, 2.41, 3.36,
  4.55, 2.54 and 1.55 dB. The correction costs a flat, static, noisy
  picture whose blocks take half-pel vectors about 1.8 dB (10.8 against
  12.6 dB in a prototype of the reference model, with no such test in the
  suite). Coring by a quarter of sigma gave up to 0.4 dB more on the pans
  and 2.2 dB less on the flat picture, and taking the gain from the error
  that the correction leaves gave about 0.4 dB more on the pans but let an
  object moving against the pan smear. With bilinear interpolation a band
  limit of about 1/16 of the sampling rate is needed for the (2.5, 1.5) pan
  to reach 6 dB.
- Frames of 1920 x 256 back to back at one beat a clock (`back_to_back`
  seed 401, a (+8, +4) pan) are held off by the correlation for about 9,375
  clocks a frame from frame 10, so a frame takes about 132,300 clocks. The
  correlation then runs about one frame behind the input. Late windows
  grow from 3 in frame 2 to all 30 from frame 9 (746 in all, ERROR shows
  PEAK_LATE alone), so the peaks are not used from then on. The
  specification allows this for frames of few window rows (Sustained rate),
  but such a sequence is not motion compensated from the peaks. At 1920 x
  1080 (seed 402) the input is held off for about 10,190 clocks a frame
  from frame 7 and no window is late, and 48 such frames (seed 404 of
  `make test-long`) pass with 442,030 clocks held off in all and no window
  late.
- The input is held off on the range-limit objects (`traffic` seed 59, a
  known failure) for 300,306, 287,346 and 253,674 clocks in frames 2 to 4,
  with 16.51 reads in flight on average at 2.290 frame sizes. Every other
  traffic sequence and the throughput pan keep the input never held off.
- The cache unit testbench's full-load stream reaches 52.5 clocks per block
  against 41 (`make test-cache`, `full_load`), after two attempts at the
  read issue (56.0 with luma reads held open for 32 clocks, then 53.5 with
  8 idle or 32 open clocks and three fill lines per MSHR, 52.5 with the
  stepped lookup). Reads carry 1.53 lines on average and half of them a
  whole tile, but few more than one, because adjacent tile columns of a
  region are allocated in different lookup steps, and a run of lower and
  upper halves of two tile rows is not contiguous in the page layout. A
  page order with the lower halves after the upper halves was not
  evaluated.
- The stepped lookup removes the all-set compare, but it made the cache
  larger after mapping: 50,366.7 um^2, 419,317 cells and 35,812 flip-flops
  against 46,619.4 um^2, 381,570 cells and 35,832 flip-flops before, with
  the ABC area script (`make synth-unit-tsh_cache`). The generic gates
  fell from 317,208 to 302,307 (`make synth-cache`). The tags stay in
  flip-flops, so every set read is a multiplexer over a class bank, and
  those multiplexers map to more cells than the compare did. The worst path
  improved from +494.6 ps over 50 levels to +993.7 ps over 38 (`pin_luma.x`
  through the first lookup step), and the ABC speed script now finishes
  (about 95 minutes, 50,516.9 um^2, +912.0 ps). In the whole design the
  cache grew from 46,489.4 to 52,105.9 um^2 and from 35,832 to 37,704
  flip-flops (`make synth-top`, before and after the stepped lookup and
  the run reads). The least-area goal of the change is not met.
- On the 640-pixel build (MAX_LINE_WIDTH 640, CACHE_KB 64, 24 reads) a
  testbench built by hand held the input off for 252 clocks in the tenth
  frame of `narrow` seed 70, because the first block row of a frame, with
  a cold cache and the vector fetch, leaves only 29 to 282 clocks of line
  buffer slack in the 20-line layout. The specification gives the 640-pixel
  rate for the default build only. On the min build (CACHE_KB 16, 8 reads)
  a 640 x 1080 frame needs 117.7 clocks per block and holds the input off
  for about 487,000 clocks, because the cache stalls the lookups.

- The requirements ask for a 64 KiB reference tile cache. At `CACHE_KB`
  64 the cache holds 512 luma and 128 chroma lines of 96 bytes, 61,440
  bytes (60 KiB), and every size holds 960 x `CACHE_KB` bytes. A half-tile
  line of 96 bytes does not divide 64 KiB, the set counts are powers of two
  for the class banks, and the 32,384 bits left in the SRAM budget are less
  than the 32,768 of the missing 4 KiB.

### Not yet built or not yet measured

- The whole design has not been placed (`make pnr-top`). Its floorplan is
  complete: a 774.7 um square die at 40% core utilization, the 285 macros
  placed by `syn/macro_place.tcl` in shelves by unit in the lower 331.5 um
  of the core, the tap cells and the power grid. Global placement was not
  started, because at about 1.3 million cells it could not end in the time
  left beside the other layout runs, so there is no timing after placement
  and no clock tree. The floorplan step alone took 38 minutes and about
  6 GB. Three runs were made. In the first the macro placer found no
  placement for the line buffer's 120 macros (MPL-0040). The second, with
  the macros placed by the script, stopped in the power grid (PDN-0179) at
  channels of about 4 um between macros that no M5 strap crossed. The third,
  with 14.8 um channels, completed the floorplan.
- At the floorplan the fast corner has a hold slack of -1.9 ps (384.5 ps in
  all) with ideal clocks, from flip-flops that drive macro pins directly.
  The worst is `u_stats/u_hist/update_index` to the write address of its
  count macro, 48 ps against the macro's 50 ps hold time. The flow's hold
  repair after clock tree synthesis has not run on the whole design. The
  flow's own floorplan report, taken before the repair of slew and
  capacitance limits, gives -153.3 ps of setup slack at the slow corner,
  where one inverter of the matcher's `u_above/final_col` drives the 72
  write-mask pins of one macro. The placement steps buffer such nets.
- Of the units below 60,000 cells, only the statistics unit and the AXI
  arbiter have been routed to the end (`make pnr`). The ingress reached
  global routing with positive slack at both corners. Its detailed route had
  7,691 violations after the first iteration and 5,802 at 40% of the second,
  at 10.9 GB, when a memory guard on the machine stopped it, because the
  free memory had fallen below 1.8 GB. The writer and
  control were taken to global routing only (`PNR_UNIT_STAGE=grt`), because
  a detailed route of either beside the whole design's floorplan and the
  ingress route would have passed the memory left on the shared machine. The
  search engine's run (75,478 cells) ended unfinished in the first
  iteration of detailed routing, with 7,260 violations at 80% and 15.0 GB,
  together with every other layout run then on the machine, and the FFT
  engine, queued behind it, was not run. The synthesized netlist has not
  been simulated, neither from X in Icarus nor by a top-level test.
- The cache's rotation is proved at `CACHE_KB` 16 only, and the rule that a
  fill completes only a line with a fill in flight, which the tag store
  proof assumes, is checked in simulation and not proved. Its MSHR proof
  (`tsh_cache_mshr.sby`, 8 reads) is bounded at 8 clocks from reset,
  because 1-induction over its invariants did not finish in 10 minutes.
  Within the bound no line completes and no fill line or MSHR is reused, so
  completions and reuse are checked only by `tsh_cache_mshr_chk` in
  simulation. The line buffer and raster output proofs of `make formal`
  are bounded, at 24 and 20 clocks from reset, because k-induction of the
  line buffer with its invariants did not finish in 10 minutes and the
  raster order grows exponentially harder with depth. The line buffer
  bound does not reach the reuse of a slot after the 80-line
  ring wraps, and the only raster frame that leaves whole within its bound
  is 16 x 2 pixels. The statistics proof was not checked against a fault.
- The cache's pipeline model (`make model-tsh_cache_pipe`) took 264 s of
  its 300-s limit on a heavily loaded machine, and it leaves out the sweep,
  the error table and a second read ID. The message model's reads hold at
  most 3 lines of one run, so the 8-line limit, the page end and the two
  groups' open reads are not covered by it. The fallback path of an
  oversized footprint is not exercised by any cache unit test.
- Five of the 68 listed cover points are not hit, and each is marked as
  missed with its reason in `dv/coverage/cover_points.list`:
  `c_retire_waits_for_response` (no test holds the write channels across
  the end of a frame), `cover_luma_set_pinned` (no top-level frame pins a
  whole luma set of the 64 KiB cache, which the cache unit tests reach),
  `eight_candidates` (no scene gives a block eight candidates more than two
  half pixels apart), `cover_all_mshrs_busy` (the property names every
  fill line, 64 at 24 reads, which reads of about 1.5 lines never fill) and
  `cover_rotation_with_fills` (the first block of a searched frame now waits
  for the reference of the frame before, so no top-level run requests a
  rotation with a fill outstanding). The last two were hit before the run
  reads and the new search rules, and the multi-object sequence run on the
  instrumented build by hand reaches neither.
- Coverage leaves out 23 functions whose arms end in `return`, which
  Verilator 5.052 does not count, and four constant functions of the RAM
  wrappers (`dv/coverage/exclusions.list`). Coverage instrumentation makes
  a run about three times slower, which is why the 1080p480 runs use the
  raster build.
- The 2-core time of `.ci/run` (60.1 minutes) was measured on the tree
  before the cache proofs, the correlation hold-off, the returned mutants
  and the back-to-back tests, with the other six cores loaded. The released
  tree takes 8,649 s of processor time against 7,101 s for that tree, so a
  2-core run of it needs at least about 72 minutes. It was not timed.

### Weaknesses found and left

- The SRAM budget of 1.75 Mbit is read as 1.75 x 2^20 bits (1,835,008),
  the binary megabit of memory sizes. Against 1,750,000 bits the default
  build's 1,802,624 bits would be 52,624 over.
- A window whose first peak is at or above 8,192 gives its blocks no
  zero-vector candidate, although the requirements list the zero vector
  among every block's candidates. A static overlay inside a strongly
  panning window then gets only the pan, temporal and neighbour vectors,
  each refined by at most three half pixels. No test has a static overlay
  on a pan, so the effect on the picture is not measured.
- The requirements estimate the FFT engine at about 37% for 120 windows a
  frame at one point per clock. A forward and an inverse 32 x 32 transform
  take 4,096 points a window at that rate, 73.7% of the 1080p480 frame
  before any overhead, and the engine measures 80.5% (`fft_busy` seed 61).

- A window whose first peak is below 8,192 admits the zero vector. On a pan
  across flat content those windows pin the zero-vector band as well, and
  no traffic test has flat regions, so their cost is not measured.
- The first block of a searched frame waits in the matcher's gather stage
  for the reference of the frame before, because a scene cut in that frame
  must be known first. With back-to-back frames of a few block rows the
  wait can hold the input off for longer than before.
- A block counts as still when its zero-vector SAD is within 5 sigma of
  its best SAD, with sigma from NOISE_LUT, so the histogram depends on a
  noise table close to the true noise. `hist_sigma` takes the noise sigma
  from the histogram only on still scenes without filtering, and at sigma
  48 a few percent of the blocks saturate into the last difference bin.
  The snapshot check sees a publication only when the confidence or
  PEAK_LATE outputs change, so whether a read falls in a publication clock
  depends on the seed.
- On 128 x 128 frames (`narrow` seed 79) ERROR reads PEAK_LATE, because
  with one window row the correlation of the window cannot finish before
  its first block. The specification leaves the peaks of such frames to
  their own timing, so the test accepts PEAK_LATE there and no other bit.
- The cache's victim ranks estimate the reach of the next block row from
  the lookups it has seen, because no port carries the matcher's candidate
  vectors, so they only approximate the traced policy. The read ports probe
  the sets of their own lines rather than taking the set and way from a
  table kept per block, because such a table would bound the blocks in
  flight and the shape of a footprint, which the pin interface does not
  bound.
- The read IDs bound the cache's fill rate more tightly than its fill
  lines: a read holds its ID for about 128 + 3L + 3 clocks for a run of L
  lines, and at the measured 1.4 to 1.5 lines a read the 22 reads of the
  default build allow about 2.2 frame sizes of 1920 x 1080 at 39.5 clocks
  per block, and the 8 reads of the min build (6 for the cache) about 0.6.
  The range-limit objects need 2.29 (`traffic` 59, a known failure). With 8
  outstanding reads a (+8, +4) pan of 640 x 1080 at the 1080p480 line
  period and blanking scaled to the width holds the input off for 454,713
  and 276,103 clocks in its two searched frames of 213,233 clocks, at 1.294
  frame sizes and 3.48 beats per reference read (`pan_reads` seed 403 on
  the min build). The specification gives the 1080p480 rate for 24 reads
  only. Longer runs would raise both limits.
- The line buffer's 40- and 80-line layouts cost 808 um^2 in the line
  buffer and 262 um^2 in the writer (`make synth-unit-tsh_linebuf` and
  `synth-unit-tsh_writer`). The drain at a layout change is exercised only
  by `random` on the min build, its length is not measured, and the clocks
  the raster loses to the ingress on a shared bank are not counted.
- The SRAM estimate is 1,802,624 bits of the 1,835,008-bit budget (98.2%),
  which leaves 32,384 bits. The peak table holds 32 window rows of every
  window column (122,880 bits at 1920 pixels), more than the plan's
  46,080, and the MC fetch's prediction store (28,672 bits) and the 12-bit
  error row (32,768 bits) are not in the plan's table.
- The absorbed memory write stall was measured at one phase (line 515 of a
  restarted frame) only, and its edge has not been measured since the tile
  writer change. The decimated-luma burst queue keeps 68 entries of 56 bits
  in flip-flops, and no test fills the sample queue to its limit.
- The RAM wrapper testbench runs random traffic on the shapes 1024x36,
  1024x32, 256x48, 1920x10 and 4096x10, not on every shape of the Memories
  table. The `tiling` run checks the macros of every shape of the table but
  sends no traffic.
- The top's checker of the OR-merged event buses holds its own table of
  which unit owns which field, and nothing checks it against the unit
  checkers.
- A frame without a window (a frame end alone) empties the table bank
  whose peaks the matcher of the frame before may still be asking for, so
  those later requests find their windows not ready (Correlation and peak
  unit, Requests that meet). Late windows are reached at the top level on
  frames of one window row (`peak_late`, `stats_pan` seed 62) and on
  frames of two window rows back to back (`back_to_back` seed 401).
- The end of a short frame is only known when the next frame starts, so a
  short frame that is the last input is never counted in FRAME_OUT and its
  context is not retired until a new frame arrives.
- Mutant 32 of the 38 test mutants survives and is listed as survived:
  the decimated-luma writer's window fields load on every write response.
  The 63 default-build top-level tests that pass without it pass with it,
  and it was not proved, because a `frame_end` without a response can carry
  an older tag into the correlation unit's bank order, so a proof needs the
  ingress and the correlation unit together.
- Two of the test mutants are waived: the reset value of the cache's
  `forced_valid`, because lookups before the first rotation after reset
  are not defined, and the register-file padding written as ones (row 34),
  because the write mask of every padding bit is low and eqy did not
  finish on the wrapper's 1,464 partitions. The proof of the framer's
  reset-value mutant assumes that every register without a reset starts at
  zero in both copies. A miter of the register-file wrapper built in the
  same way but without the reset step, which the wrapper lacks, passed a
  fault that inverts `rdata`, so that form was not used, and the cause is
  not known. In the recorded run eqy ran past its limit on mutant 11, which
  the miter from reset then proved. That miter fails, as it must, when the
  row tag of the same module is inverted as well. Each mutant runs against one test only. Mutant 28 (the statistics queue hold)
  is caught only by the unit's proof, because no top-level input brings the
  queue within four entries of its limit. The equivalence proofs compare
  the module's outputs, not the bound checkers' view of its internal state.
  The arbiter proof runs at 8 IDs, so the branch that only a 32-ID pool
  builds is checked in simulation only (mutant 37 is killed there by
  `wide_objects` 302 of the max build). Mutant 36, an owner entry
  overwritten while the pool is full, is caught only by the bounded run of
  the arbiter harness from reset (`tsh_axi_arb.sby bmc`, 32 clocks), which
  `make formal` does not run, and cannot show at 24 IDs.
