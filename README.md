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

Every unit is built and wired into `tsh_top`. The known issues at the end
list what is not yet complete, every target that is missed or not measured,
and every test that still fails.

## Features

- Video input checked against the programmed format, with short lines
  padded, long lines and frames cut, and short frames ended.
- A pixel line buffer of 20 SRAM banks holding 20, 40 or 80 lines by frame
  width, with backpressure from the output reaching the input.
- Motion search per 16x8 block over up to eight candidates, a four-point
  integer refinement and two half-pel steps with a smoothness penalty, at
  64 absolute differences per clock.
- A reference tile cache of 60 KiB at `CACHE_KB` 64 in SRAM macros, with
  reads of runs of lines, one MSHR per read and invalidation at every
  buffer rotation.
- Bilinear half-pel prediction with clamping at the frame edges, two-pixel
  seams and a static-background fallback.
- The recursive filter out = mc + k(cur - mc), every output a convex
  combination of cur and mc.
- A shared radix-2^2 single-delay-feedback FFT engine and four refined
  phase-plane peaks per window of decimated luma.
- A temporal-difference histogram, confidence statistics and scene-cut
  detection that restarts the recursion.
- Reference frames written to DDR as 16x8 tiles over three rotating buffers.
- Shadowed APB4 registers, sticky error flags and one interrupt line.
- One AXI4 master with an ID pool for reads and priority for the pixel path.

The Release notes chapter of the reference manual describes every unit in
full.

## Using it

The top module is `tsh_top` with the parameters `MAX_LINE_WIDTH` (640 to
4096, default 1920), `CACHE_KB` (16 to 128, default 64) and
`MAX_OUTSTANDING_READS` (8 to 32, default 24). `rtl/tsh.f` lists the sources
in compile order. The ports, registers and memory layouts are specified in
the Topshell-TNR interface specification, and `sw/tsh_regs.h` is the
register header for software. The reference manual in `doc/` also holds
the microarchitecture, the design review, the verification plan and the
release notes.

## Building and testing

```
make ci
```

runs `lint`, `elab`, `test`, `coverage`, `formal` and `mutants`, and
`.ci/run` installs what it needs and calls it. At the end `make ci` prints
its own processor time, that of `pan` seed 32 in the same run and their
ratio, and reports a ratio above 100 as missed without failing.

| Target | What it runs | In `make ci` |
| --- | --- | --- |
| `lint` | Verilator `-Wall` and slang on the default build and at the edges of every parameter range | yes |
| `elab` | Yosys on the same builds, failing on any latch, combinational loop, undriven or multiply driven net | yes |
| `test` | The C model's self-test, the RAM, FIFO, cache and FFT unit tests, the NumPy checks (`test-numpy`) and the top-level tests (`test-top`) | yes |
| `coverage` | Line and branch coverage of `rtl/` and the cover points | yes |
| `formal` | The SymbiYosys proofs, one target per task (`formal-<name>`) | yes |
| `mutants` | The 38 test mutants of `dv/mutants/mutants.tsv`, each against its own test | yes |
| `test-long` | The top-level tests too long for CI, among them the 1,080-line frames | no |
| `model` | The Murphi models of the cache protocol (needs the rumur package) | no |
| `synth`, `synth-top` | Synthesis of every unit and of the whole design at 320 MHz | no |
| `pnr`, `pnr-min`, `pnr-top` | The stock OpenROAD flow on ASAP7 with one config and SDC | no |
| `gate-x`, `gate-test` | The min build's netlist from X in Icarus, and one top-level test on it | no |

`make pnr` lays out the units below 50,000 cells whole at the default
parameters (the ingress, the writer, control, the statistics unit and the
AXI arbiter). `make pnr-min` takes the line buffer, the matcher, the
correlation unit, the filter and the cache at the min build (640 pixels,
`CACHE_KB` 16, 8 reads). The search engine, the FFT engine and the MC fetch
stay above 50,000 cells at every size and are to be laid out by their
sub-modules. `make pnr-top` takes the whole design as far as the global
route. The Release notes chapter of the reference manual describes every
target in full.

## Measured results

Every figure was measured on the default parameters unless its row says
otherwise, by the make target in its row. The Release notes chapter of the
reference manual gives each figure with its conditions and the tree it was
taken on, the clocks of a block by cause, the standard-cell area of every
unit and the layout of every unit.

| Target | Measured | Make target |
| --- | --- | --- |
| Four pixels per clock sustained at the 1080p480 raster, 128-clock read latency, no output backpressure | never held off on the throughput pan, the traffic sequences and the still object on a (+24, -12) pixel pan (`static_pan` 90), on 256 and 1,080 lines, except on the range-limit objects (`traffic` 59), missed at both sizes | `make test`, `make test-long` (`throughput`, `traffic`, `static_pan`) |
| 41 clocks per block under full load | 52.5 on the cache unit testbench's full-load stream, missed, and 49.9 on the range-limit objects at the top level, of which 30.7 search and 17.1 luma fills | `make test-cache` (`full_load`), `make test` (`traffic` 59, 256 lines, `+PERF`) |
| Reference read traffic on global pans, at most 1.35 frame sizes | 1.231, 1.177, 1.175 and 1.310 on the (+8, +4) to (+8, +7) pans of 1920 x 256, 1.207, 1.158, 1.153 and 1.301 on the 24-line pans, 1.226 with a still object on a (+24, -12) pixel pan | `make test` (`traffic` 50, 53, 55 and 58, `static_pan` 90), the others run by hand on 256 lines before they moved to `make test-long` |
| Reference read traffic on a multi-object sequence, at most 2.5 frame sizes | 1.393, and 2.290 (1,080 lines) and 2.250 (256 lines) on the range-limit objects | `make test` (`traffic` 54 and 59), `make test-long` (`traffic` 59) |
| PSNR gain at least 6 dB after eight frames, sigma 32 | 7.10 dB on both integer pans, 7.52 dB on a still object and 6.74 dB on its (4, 2) pixel background. Missed on most half-pel pans (1.92 to 5.62 dB) and on the pans of a detailed texture of twice the resolution (0.13 to 0.17 dB) | `make test` (`filter_pan`, `band_pan`, `tracked_player`, `pan_restart`, `halfpel_pan`) |
| At least 95% of vectors within half a pixel | 98.8% or more on every pan but those of textures of more detail or contrast (`texture_pan`, 96.5% to 100%), among them 100% on the detailed half-pel pans, and 100% on the still objects of `tracked_player` 84 and `static_pan` 90 and on their backgrounds. Every figure is judged in every run, also in the runs listed for another miss | `make test` (the same tests, `texture_pan` and `static_pan`) |
| FFT at least 60 dB SQNR against double precision | 69.4 dB forward at the lowest window, 74.9 dB inverse | `make test-numpy` |
| The model's correlation peaks checked by NumPy | within 0.5 half pel on every clear peak | `make test-numpy` |
| Total SRAM at most 1.75 Mbit in the default build | 1,835,008 bits in 307 macros on main at db34e8d, exactly the budget read as 1.75 x 2^20 bits | `make synth-top` |
| Standard-cell area reported per unit | 144,216.1 um^2 in all on main at db34e8d, of which the cache 51,659.5 um^2 | `make synth-top`, `make synth-unit-<unit>` |
| The full-size design synthesized and timed at 320 MHz | worst setup slack +1,067.3 ps at the slow corner before placement, no negative path, on main at db34e8d | `make synth-top`, `make synth-unit-<unit>` |
| Every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners, with delays on all ports | met by the statistics unit, the writer, the AXI arbiter, the ingress and control, each routed whole with the port timing budget of the interface specification (inputs may change 0 ps after the edge, outputs hold 50 ps), 0 violations: setup +759.9 / +1,610.5, +482.4 / +1,604.8 and +965.6 / +1,419.7 ps, hold +74.9 / +11.8, +75.1 / +33.5 and +77.0 / +15.3 ps (WC / BC) on main at 4ef7d5b, and setup +640.7 / +1,289.8 and +588.5 / +1,277.2 ps, hold +96.3 / +2.8 and +99.9 / +23.5 ps on main at 48c7e26. The larger units have no layout and the whole design is floorplanned only. Missed | `make pnr`, `make pnr-top` |
| The netlist passes one top-level test and, started from X, leaves reset with every control output known | `make gate-x` passes on the min netlist of main at 7f34674 (Icarus, every control output known after reset). `make gate-test` not run, missed | `make gate-test`, `make gate-x` |
| Coverage at least 90% of the lines and of the branches | 98.7% of 1,068 lines, 97.2% of 2,032 branches, 73 of 78 cover points, the other five listed with their reasons | `make coverage` |
| Test mutants killed or proved equivalent, at most two waived | 33 killed, 3 proved equivalent, 2 waived, 0 survived of 38 | `make mutants` |
| Processor time of `make ci` at most 100 times that of `pan` seed 32 | 188.2 times (6,943.1 s against 36.9 s), missed | `make ci` |
| `.ci/run` at most 35 minutes on 8 cores and under 100 minutes on 2 | passed in 16.5 minutes on 8 cores on a clean clone of main at dd1f96b, with a synthesis run of two threads beside it. Not timed on 2 cores, where its 6,943.1 s of processor time would take at least about 58 minutes | `.ci/run` |

## Known issues

Each line is a feature not yet complete or a target not yet met or
measured, with its reason. The Release notes chapter of the reference
manual, section Known issues, gives each in detail. The top-level tests that
fail for these reasons are listed in `dv/tests/known_failures.list`, and the
cache unit tests in `dv/unit/cache/known_failures.list`, so they run in
every `make test` and are reported as failures without failing it.

### Targets missed

- Most half-pel pans miss the 6 dB PSNR gain although every vector is right,
  because the bilinear half-pel prediction attenuates the texture and the
  loss builds up in the recursion (`filter_pan` 43, `band_pan` 71 to 74, 80
  and 82).
- Textured half-pel pans whose half-pixel frames are 2 x 2 means of a
  detailed texture gain only 0.13 to 0.17 dB after eight frames, with no
  scene cut and every vector right, because the bilinear interpolation
  error exceeds the noise and the gain confidence keeps k near 128
  (`halfpel_pan` 130 to 133).
- The pans of texture that is not smoothed at scale 0.85 and 1.0 and of
  texture smoothed once leave some frames 0.00 dB below their input, for
  the same reason (`texture_pan` 164, 165 and 170 to 175).
- A cut between two independent textures of scale 0.5, not smoothed, is
  not declared (106 low blocks against 128, `texture_cut` 203), because an
  unrelated block of such a texture reaches the ratio of excess to detail
  of a right match. In reference-model runs 7 of 276 cuts stay undeclared,
  most of them between textures of the same low contrast.
- In reference-model runs 10 of 624 pans of texture that is not smoothed
  end with 93.0% to 94.9% of their vectors right, because the search takes
  a noise peak or the integer peak next to the motion in the first frame
  with peaks.
- The FALLBACK blocks of a window that has a valid peak and passes the zero
  test keep gains that read no confidence. The zero test also passes on
  pans below about 2 pixels a frame and at PEAK_FRAC 0, so such blocks can
  leave noisier than their input where the zero-vector prediction is
  misregistered. A gate per 8 x 4 quadrant of the block would cover them
  and is not built.
- The tracked-player sequence on a (3.5, 1.5) pixel pan misses the gain of
  its half-pel background (5.58 dB, every vector right), for the same reason
  (`tracked_player` 83).
- An object moving by (+3, +1) pixels a frame against a (2.5, 1.5) pixel
  half-pel pan gains 5.62 dB on its background, with every vector right
  (`tracked_player` 85), for the reason of the half-pel pans. The object
  gains 6.10 dB.
- The half step from an integer step goes back towards the best candidate
  on every strictly convex cost curve, so a candidate two pixels off the
  motion ends a pixel off. A test at the vertex of the parabola through
  the three costs would reach it and is not built.
- A flat, still, noisy picture gains 10.68 dB with the half-pel correction,
  but only 21.1% of its vectors lie within half a pixel of zero, because
  nothing in a flat picture fixes the vector (`flat_still` 89).
- Frames of 1920 x 256 back to back (`back_to_back` 401) are held off for
  about 9,375 clocks a frame from frame 10 and their peaks are late from
  frame 9, because the correlation runs about one frame behind the input.
- The range-limit objects hold the input off for 47,409, 67,477 and 64,394
  clocks in frames 2 to 4 of 256 lines and for 300,468, 286,133 and
  254,824 clocks at 1,080 lines (`traffic` 59), because the read IDs limit
  the fill at about 1.33 lines a read and the sequence needs more than the
  2.2 frame sizes that carries.
- The cache unit testbench's full-load stream takes 52.5 clocks per block
  against 41 (`make test-cache`, `full_load`, a listed failure on the
  default and large builds), of which 20.2 wait on luma fills and 20.5 on
  chroma fills.
- The processor time of `make ci` is 188.2 times that of `pan` seed 32
  against at most 100, because the testbench builds, `test-top`, `mutants`
  and `formal` each cost many times that test.
- `.ci/run` has not been timed on two cores. Its 6,943.1 s of processor
  time would take at least about 58 minutes there, against under 100.
- The stepped lookup made the cache larger after mapping, because its tags
  stay in flip-flops and the multiplexers of the set reads map to more cells
  than the all-set compare did.
- On the 640-pixel build a testbench built by hand held the input off for
  252 clocks in the tenth frame of `narrow` 70, because the first block row
  of a frame leaves only 29 to 282 clocks of line buffer slack.
- At `CACHE_KB` 64 the cache holds 60 KiB against the 64 KiB of the
  requirements, because a 96-byte half-tile line does not divide 64 KiB and
  the SRAM budget has no room for the other 4 KiB.

### Not yet built or not yet measured

- No change to the cache's reads has been made after the breakdown of a
  block's clocks, which shows the read IDs as the limit at the top level,
  because longer reads need a change of the read rules with its model run
  and review.
- The whole design has not been placed (`make pnr-top`), because at about
  1.3 million cells global placement could not end in the time left beside
  the other layout runs.
- At the floorplan the fast corner has -1.9 ps of hold slack from flip-flops
  that drive macro pins directly, and the hold repair of the flow has not
  run on the whole design.
- With inputs that may change right after the clock edge at the port, every
  flip-flop reached from an input needs the block's clock insertion delay
  in hold buffers, which cost the AXI arbiter 31% of its area.
- At the min build the line buffer, the correlation unit, the filter, the
  cache and the matcher stay above 50,000 cells, so they have no layout, and
  the sub-module layouts of the search, the FFT engine and the MC fetch
  (`make pnr-sub`) have not run.
- `make gate-test` has not run, because the Verilator build of the
  1.16-million-cell min netlist needs about 20 GB, more than this machine
  leaves free.
- The cache's rotation is proved at `CACHE_KB` 16 only, and the MSHR, line
  buffer and raster proofs are bounded (8, 24 and 20 clocks), because
  induction did not finish in 10 minutes and the raster order grows
  exponentially harder with depth.
- The cache's pipeline model (`make model-tsh_cache_pipe`) leaves out the
  sweep, the error table and a second read ID, because it already takes
  264 s of its 300-s limit.
- Five of the 78 listed cover points are not hit, and each is marked as
  missed with its reason in `dv/coverage/cover_points.list`.
- No test grants a filter write-back in the clock in which the line
  buffer's processed count steps past a block row (cover point
  `row_edge_write`), so the filter checker's measure of the write-back offset
  from the row of that clock is run by `stall_pan` and `short_long_pan` but
  not at that event. In the top-level runs the first write-back of a row
  comes one or two clocks after the step, and a filter unit testbench that
  could hold a write-back back by one more clock is not built.
- Coverage leaves out four constant functions of the RAM wrappers
  (`dv/coverage/exclusions.list`), which run only at elaboration.
- The (+8, +5), (+8, +6), (0, -24) and (+24, -24) pans (`traffic` 51, 52,
  56 and 57) run in `make test-long` only, to save processor time in
  `make ci`, so `make test` checks the pan traffic at two vertical phases.

### Weaknesses found and left

The weaknesses found and left, each with its reason, are given in the
Release notes chapter of the reference manual, section Weaknesses found and
left. Among them:

- The cache's full-load stream waits on lines allocated again after the
  reading block's lookup, for a cause not yet found.
- A still object whose records still carry the pan gets the zero vector
  only once its search comes within two half pixels of zero.
- On detailed textures a block a pixel or more off the motion is rated
  confident where its SAD surface shows a minimum, so it is filtered
  instead of falling back.
- Cuts of low contrast to or from a flat picture or between textures of
  scale 0.23 cannot be declared, because their excess stays below the
  4,096 at which CONF_GAIN 32 gives low confidence.
- The cut count (CUT_FRAC x B) >> 8 is 0 for frames of fewer than
  256/CUT_FRAC blocks, so every such frame with peaks is declared a cut.
- Above CUT_FRAC 220 some cuts between textures smoothed once at scale 1.0
  are lost.
