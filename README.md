# Farandole-DIBR

Farandole-DIBR is a depth-image-based view synthesis engine for the passthrough
path of a standalone mixed-reality headset. It reads two reference cameras
(10-bit YCbCr 4:2:0 frames and inverse-depth maps in DRAM) and writes both eye
views with full projective warping, at one pixel per clock per warper on one
450 MHz clock in ASAP7.

```
             +---------+  depth  +-------+  +---------+  +----------+  +---------+
 AXI read -->| fdb_rd  |-------->|fdb_fwd|->|fdb_dband|->|fdb_median|->|fdb_zring|--+
             |         |  (x4)   +-------+  +---------+  +----------+  +---------+  |
             |         | texture +---------+  footprints  +---------+               |
             |         |-------->|fdb_tband|------------->| fdb_rev |<--------------+
             |         |  (x2)   +---------+              +---------+ (x4)
             |         |  knots  +---------+   cell seeds      ^   |
             |         |-------->|fdb_mesh |-------------------+   |
             +---------+  (x2)   +---------+                       |
 AXI write <-- fdb_wr <-- fdb_hfill (x2) <-- fdb_blend (x2) <------+

 AXI4-Lite --> fdb_ctrl (job queue, ISP rows) --> fdb_xfm (table banks, strip slots)
 pose tables: fdb_rd --> fdb_xfm (pose buffers)
```

## Features

- Two reference cameras, two eyes, frames up to 2048 x 2048, 90 frames per second.
- Homography per depth code between each reference and each eye, as a base
  matrix and a per-code increment, computed per frame in closed form on one
  binary64 multiplier and adder.
- Forward depth warping with a nearest-wins z-test in a 96-row band, 3 x 3
  median post-filter, reverse texture warping with bilinear sampling.
- Two-view blending with hole expansion, background-biased hole interpolation
  and horizontal background extrapolation.
- Lens-distortion mesh output grid: each eye can write an output frame of its
  own size on a grid given by a mesh of knots in DRAM (32-pixel cells,
  bilinear and exact in fixed point), pre-distorted for the display lens.
  Pixels that fall outside the eye view are written black. With the mesh
  disabled the eye planes are those of release 1.0, bit for bit.
- AXI4 256-bit read master with 32 read IDs, each free again at the last beat
  of its burst, and a 256-beat reorder buffer that holds up to 64 bursts and
  delivers them in request order. AXI4 256-bit write master, AXI4-Lite
  registers, four-deep job queue, row-ready gating from the ISP, per-eye
  output row counters, per-frame completion status.
- Per-strip poses for rolling-shutter cameras: each reference can take a
  camera pose per strip of STRIP_ROWS rows from a table in DRAM, and every
  source row is warped with the pose of its strip. The generator forms each
  strip's maps into a ring of four slots per reference while the warpers use
  the strips before it, and the depth codes carry a strip tag so that a pixel
  is mapped back with its own strip's map. With strips disabled the eye planes
  are those of release 1.1, bit for bit.
- Running row numbers of 14 bits (13 for CbCr rows, 3 for knot rows), the
  widths that their largest distances need, compared only modulo their width,
  and tested across their wrap.

The documents in `doc/` specify the block: `interface.rst` (ports, registers,
memory formats), `architecture.rst`, `accuracy.rst` (arithmetic and error
bounds), `verification.rst` (test plan), `design_review.rst` and
`known_issues.rst`. The C register header is `sw/fdb_regs.h`.

## Building and testing

The test command, also run by CI, is:

```
make lint test elab
```

`lint` runs Verilator and slang on the three shipped builds, `test` runs the
unit testbenches and the top-level tests at four builds (MAX_WIDTH 256 to
2048, BAND 8 to 32, DEPTH_BITS 8 to 12) with a random regression on fixed
seeds, and `elab` runs the synthesis tool's structural checks. Give make
`-j$(nproc)`, because every Verilator build compiles in make's own job slots.
The unit tests and the top-level tests of the two 256-wide builds run with
coverage counters (`COVERAGE=0` leaves them out).

CI (`.ci/run`) runs the three targets of the test command one after another,
then `make formal` (proofs at small sizes), `make coverage` (the line, branch
and cover point report of the data that `make test` left) and
`make -j$(nproc) mutants-parallel` (the mutation campaign), and prints the
start and end of each part. Their times are listed in the verification plan
(section 11).

The release regression is:

```
make regress
```

It runs the long top-level tests that `make test` leaves out (the wrap tests,
the full frames of `make measure-full`, most tests of the default build, the
latency and frame time tests of the layout build, and the middle build), and
the equivalence proofs of the mutation table. The verification plan lists them (section 11.3). A
release must pass both the test command and `make regress`.

These targets also run outside CI: `make synth` and
`make synth-unit UNIT=<module>` (synthesis at the default build, or the
layout build with `SYN_BUILD=layout`), and `make pnr`
(place and route of the layout build unit by unit, with sign-off checks,
equivalence of each routed netlist and the gate-level tests, described in
`pnr/README.rst`). The programs behind each step and their versions are listed
in `tools/README.rst`.

## Status

Release 1.2 is release 1.1 (release 1.0 with the lens-distortion mesh output
grid) with per-strip poses for rolling-shutter cameras. It was signed off on
`make lint test elab`, `make coverage`, `make formal`,
`make mutants-parallel`, `make synth` and `make synth-units` at both builds,
`make measure-full` and `make pnr`. Its RTL differs from that of release 1.1
in these ways:

- The read engine frees each read ID at the last beat of its burst and keeps
  up to 64 bursts in its reorder buffer, and the blenders and hole fillers
  start on their own eye's blend items instead of the whole table bank. The
  frame time of 64-pixel frames and the eye-row latency of 64-pixel frames at
  BAND 8 now meet their targets.
- Running row numbers are 14 bits (13 for CbCr rows, 3 for knot rows), every
  comparison of them is modular, and the wrap tests cross their wrap.
- A table bank is released only once the read engine and the post-filters
  have finished its frame, which removes a hang after frames whose output rows
  are all unlit.
- Per-strip poses are built: the control unit's strip registers and checks,
  the read engine's pose stream, the generator's frame and strip programs
  with its strip ring, the strip tag in the depth path, and the reverse
  warpers' two strips per output row.

Since release 1.2 the RTL has changed in two ways, and the layouts and
syntheses below were run again on it:

- The AXI valids and readies of the read and write masters are low in every
  cycle with `i_rst_n` low, the first one included.
- A frame completes only once every read burst it issued has had its RLAST
  handshake and its error has reached the frame's flags, so a read error that
  returns late is reported with its own frame.

The unit layouts now time the hold of unit inputs from the earliest register
of each unit, and the sign-off check fails a layout whose reference lies
later than that by more than the hold uncertainty (`pnr/README.rst`). Known
failures are waived only for their listed latency or frame time figures, and
any other error fails them.

Four top-level tests are known failures, each waived for a missed latency or
frame time target only, with eye planes, counters and flags checked and equal
to the model: one on frames 64 pixels wide at BAND 32, two with a radial mesh
at the ring's limit and one with a mesh row range of exactly ZROWS rows. They
and the other open items are listed in `doc/known_issues.rst`.

## Measured results

The figures below were measured on the scenes of the test suite, each by the
make target it names. Those of `make test` and of the layouts and syntheses
are of the RTL of this tree. Those of the default build's long tests and the
wrap tests, which run in `make regress`, were measured on the RTL of
release 1.2, and a row that names release 1.1 gives that release's figure.
Every test of `make test` ran the same number of cycles on this RTL as on
the RTL before the two changes above.

| Quantity | Target | Measured | Make target |
|---|---|---|---|
| Eye planes, counters and flags against the bit-exact model | equal | equal in every top-level test, mesh test and random seed, the known failures included | `test-top` |
| Identity mesh, and mesh disabled with OUT_SIZE set | equal to the mesh disabled | equal | `test-top-mesh-identity`, `test-top-mesh-off` |
| Mapped position error against double precision | 1/32 px | 0.00268 px worst without a mesh (full pose range at the default build), 0.00537 px worst through a mesh (`mesh-lateerror`) | `test-top` |
| Y-PSNR below the double-precision path | at most 0.1 dB | 0.073 dB worst (window scene), 0.014 dB worst through a mesh (seed 306) | `test-top` |
| Frame time, 3 x 2048 x 128, default build | 1.1 x W x H | 1.0064 x W x H | `test-top-default-throughput` |
| Frame time, 3 x 512 x 256, layout build | 1.1 x W x H | 1.0025 x W x H | `test-top-layout-throughput` |
| Frame time, 128 x 128, BAND 8 | 1.1 x W x H | 1.0117 x W x H | `test-top-backtoback` |
| Frame time, separable minifying mesh, 2048 x 128 and 512 x 128 | 1.1 x W x H | 1.0026 and 1.0045 x W x H | `test-top-mesh-minify-default`, `-layout` |
| Frame time, 3 x 64 x 128 | 1.1 x W x H | 1.0192 x W x H | `test-top-narrow-throughput` |
| Frame time, radial mesh at the ring's limit, default and layout builds | 1.1 x W x H | 1.274 and 1.120 x W x H (known issues) | `test-top-mesh-radial-default`, `-layout` |
| Frame time, guard-band mesh magnifying eye 0 | reported | 1.060 x W x H, pace flag of eye 0 | `test-top-mesh-guard` |
| Eye-row latency, 2048 x 128, default build | 48 row times | 40.85 row times | `test-top-default-latency` |
| Eye-row latency, 2048 x 48, full pose range, default build | 48 row times | 40.85 row times | `test-top-default-fullpose` |
| Eye-row latency, 1024 x 256, BAND 16 | 48 row times | 25.21 row times | `test-top-middle-general` |
| Eye-row latency, 512 x 256, layout build | 48 row times | 17.64 row times | `test-top-layout-latency` |
| Eye-row latency, 256 x 256, BAND 32, job pushed as its frame starts | 48 row times | 43.26 row times | `test-top-general` |
| Output-row latency, minifying mesh, default and layout builds | 48 row times | 39.98 and 16.74 row times | `test-top-mesh-minify-default`, `-layout` |
| Eye-row latency, 64 x 128, job pushed as its frame starts | 48 row times | 60.70 (BAND 32, known issue) and 38.51 (BAND 8) row times | `test-top-narrow-latency`, `-narrow-latency8` |
| Eye-row latency, 64 x 84, layout build, random poses | 48 row times | 41.62 row times | `test-top-random201` |
| Output-row latency, radial mesh at the ring's limit, default and layout builds | 48 row times | 87.01 (known issue) and 29.43 row times | `test-top-mesh-radial-default`, `-layout` |
| Output-row latency, row range of exactly ZROWS rows, default build | 48 row times | 70.18 row times (known issue) | `test-top-mesh-zrows` |
| Full 2048 x 2048 frames, default build | 1.1 x W x H, 48 row times | 1.0068 x W x H (two frames back to back) and 40.89 row times (paced ISP), position error 0.00245 px, Y-PSNR margin -0.006 dB, on the RTL before the seed operand copy, which changes no cycle | `measure-full` |
| Running row numbers across two wraps, reset in mid-frame between them, jobs with and without a mesh | equal to the model | 1,041 frames equal at the narrow build, 1,032 at the default build | `test-top-wrap8`, `test-top-wrap-default` |
| Two frames with every output row unlit queued ahead of ordinary ones, ISP late | complete, equal to the model | equal, frame done after the forward path | `test-top-mesh-unlit` |
| Read engine, bursts in flight with IDs returned at the last beat | up to 64 short bursts, 32 IDs | 63 bursts and 32 IDs at peak (responses reversed) | `test-rd` |
| Transform generator, strips disabled, take to first strip's forward maps, reverse maps 0 to 3, blend items and whole bank | release 1.1: 667, 877 to 1242, 1691 and 1695, 2669 | 669, 879, 968, 1165 and 1244, 1717 and 1719, and 2707 cycles | `test-xfm` |
| Transform generator, cycles per later strip, and to its forward maps | fewer than the strip's pixels (STRIP_PIX_MIN 4096) | 2333 and 540 cycles | `test-xfm` |
| Per-strip poses: eye planes, counters and flags against the bit-exact model | equal | equal in every strip test and strip seed | `test-top-strip-*`, `test-top-random408`, `-409`, `-414`, `-420` |
| Table of the job's own poses at STRIP_MIN and as one strip of H rows, and strips disabled with fields an enabled push would refuse | equal to strips disabled | equal | `test-top-strip-same`, `test-top-strip-off` |
| Mapped position error with strips, against the double path with each strip's pose | 1/32 px | 0.00220 px worst | `test-top-strip-*` |
| Y-PSNR with strips below the double-precision path | at most 0.1 dB | 0.064 dB worst (`strip-change`) | `test-top-strip-*` |
| Fast head turn at STRIP_MIN, 256 x 512, default build: Y-PSNR with strip poses, and with the job's pose alone | closer with strips | 30.70 and 30.84 dB, against 16.90 and 16.86 dB | `test-top-strip-headturn-default` |
| Pitch and combined motion at STRIP_MIN, layout build: Y-PSNR with strip poses, and with the job's pose alone | closer with strips | 29.39 and 29.49 dB against 20.70 and 20.70 dB, and 31.03 and 31.11 dB against 16.84 and 16.77 dB | `test-top-strip-pitch-layout`, `-combined-layout` |
| Frame time at STRIP_MIN, 2 x 1024 x 256 (default build) and 2 x 128 x 256 (layout build) | 1.1 x W x H | 1.0017 and 1.0094 x W x H | `test-top-strip-throughput-default`, `-layout` |
| Eye-row latency at STRIP_MIN, 1024 x 256 (default build) and 128 x 256 (layout build) | 48 row times | 41.23 and 29.03 row times | `test-top-strip-latency-default`, `-layout` |
| Reverse warper rate, 256 x 64 | 1 px/clk | 0.9968 px/clk end to end | `test-rev` |
| Hole filler rate, 256-wide frames | 1 px/clk | 0.996 px/clk | `test-hfill` |
| Mesh unit rate, header and seeds of a row, consumers always ready | within OUT_W cycles | 9, 11 and 23 cycles per row at OUT_W 64, 128 and 512 | `test-mesh` |
| RTL line and branch coverage, unit and top-level tests | 90% | 99.2% and 98.0%, 55 of 55 cover points hit | `coverage` |
| Mutation campaign, deliberate one-line faults (30 drawn for release 1.0, 12 more over the mesh units, 12 more over the lines of per-strip poses, m016 and m017 removed when their lines were replaced) | all caught | 52 rows: 46 killed, m027, m036, m050 and m058 proved equivalent, m034 and m042 waived (each a reset value that every frame start overwrites) | `mutants-parallel`, `mutants-equiv` |
| Proofs at small sizes: z-test on the key {code, inverted tag}, depth band, job and completion queues, read engine order, data, ID reuse and IDs in flight (4 and 8 IDs), texture band footprints, write engine bursts and packer, filtered depth ring's held rows and reads, reverse warper's row releases, the strips of a held window (at most two, consecutive), strip ring slot ownership, releases in order and once, and offers | proved | 20 proofs, all proved by k-induction (depth 1 to 4), each property also run in the simulator | `formal` |
| Unit synthesis at 2222 ps, both builds | no negative slack | every unit, +49.3 ps worst (`fdb_dband`, layout build), table below | `synth-units` |
| Synthesis of the default build at 2222 ps | no negative slack | 1,022,822 cells, 1,225,779 um2, worst slack +84.6 ps | `synth` |
| Synthesis of the layout build at 2222 ps | no negative slack | 1,177,741 cells, 379,637 um2, worst slack +88.3 ps | `synth SYN_BUILD=layout` |
| Unit layouts of the layout build, routed, DRC clean, WC and BC | 14 of 14 | 14 of 14: every net routed, no router DRC violation, no negative setup or hold slack at WC or BC, unit inputs timed from the earliest register (least: `fdb_xfm` WC setup +205.4 ps, `fdb_hfill` BC hold +6.3 ps), table below | `pnr-layout-<unit>` |
| Routed unit netlists equal to their RTL | 14 of 14 | 14 of 14 proved, `fdb_rev` from the end of a reset (`pnr/README.rst`, section 7.2) | `pnr-layout-<unit>` |
| Gate-level netlist of the layout build | pass | general, error, BAND 8, mesh and strip scenes equal to the model, every frame, eye row, write burst and DONE_INFO entry checked; every control output known after reset from X | `pnr-gate` |
| CI time, `.ci/run` on a clean clone | 2 hours on 2 cores, aim 1 hour | 99.1 minutes on 2 cores at release 1.2; 142.8 minutes on 2 cores for the tree before the reset and frame completion changes, with layouts and tests on the other six cores, above the two-hour limit (known issues); 49.3 minutes on 8 cores for this tree; no quiet two-core run of this tree (verification plan, section 11.1) | `.ci/run` |

The synthesis results of the units at 2222 ps are listed below, as worst
setup slack (ps), cells and area (um2) of each unit's netlist
(`make synth-units`, which runs `make synth-unit UNIT=<module>` for every unit
at both builds). RAMs over 4,096 bits are black boxes at the default build
and register file macros (64x64 and 32x46) at the layout build.

| Unit | Default build | Layout build |
|---|---|---|
| `fdb_ctrl` | +188.1, 20,460, 3,184 | +261.1, 43,475, 12,065 |
| `fdb_xfm` (with its strip ring) | +434.7, 174,984, 26,620 | +311.2, 178,661, 28,592 |
| `fdb_rd` | +146.2, 29,536, 7,996 | +199.8, 35,081, 11,407 |
| `fdb_proj` | +304.7, 39,939, 5,881 | +314.0, 39,497, 5,812 |
| `fdb_fwd` (with its evaluator) | +261.1, 49,054, 7,309 | +313.2, 48,343, 7,255 |
| `fdb_dband` | +590.6, 2,008, 86,101 | +49.3, 8,022, 12,150 |
| `fdb_median` | +247.5, 12,214, 3,686 | +502.8, 15,292, 3,156 |
| `fdb_zring` | +222.3, 1,300, 32,390 | +334.4, 3,358, 5,993 |
| `fdb_tband` | +747.0, 11,226, 265,841 | +414.3, 30,266, 48,410 |
| `fdb_mesh` | +507.4, 14,168, 2,542 | +295.5, 29,256, 4,295 |
| `fdb_rev` | +130.8, 107,448, 16,012 | +181.1, 107,426, 15,994 |
| `fdb_blend` | +274.4, 9,625, 1,398 | +329.9, 9,644, 1,398 |
| `fdb_hfill` | +475.5, 17,657, 32,357 | +228.4, 22,601, 18,954 |
| `fdb_wr` | +369.3, 24,439, 4,626 | +311.4, 26,925, 5,778 |

The table is of the RTL of this tree. The rows of `fdb_rd` and `fdb_wr` were
measured again by `make synth-unit` at both builds after their reset and read
completion changes. The whole layout build first missed the
clock by 24.9 ps in the mesh seed unit of the reverse warper, whose two strip
multipliers shared one Booth encoder behind one operand register. Each now
takes the seed from a register of its own (`syn/README.rst`, section 5). The
figures before and after the running row numbers were narrowed are in
`syn/README.rst`, section 5.1.

The layouts of the layout build are listed below (`make pnr-layout-<unit>`,
the layout targets of `make pnr`, unit by unit, because the whole build has
1,177,741 cells). Hold buffers are those that
timing repair inserted, and slacks are the worst setup and hold slack in ps at
each corner. Every layout has every net routed, no router DRC violation and a
passed sign-off check. The flow and its settings are described in
`pnr/README.rst`, with the run in its section 7.1.

| Unit | Signal nets | Hold buffers | DRC | WC setup / hold | BC setup / hold | Equivalence |
|---|---|---|---|---|---|---|
| `fdb_ctrl` | 63,091 | 6,172 | 0 | 536.5 / 57.9 | 916.5 / 7.5 | proved |
| `fdb_xfm` | 263,521 | 28,917 | 0 | 205.4 / 9.9 | 657.2 / 8.7 | proved |
| `fdb_rd` | 51,498 | 5,397 | 0 | 433.5 / 18.6 | 868.4 / 8.9 | proved |
| `fdb_proj` | 45,404 | 235 | 0 | 1056.9 / 13.0 | 1269.0 / 12.5 | proved |
| `fdb_fwd` | 61,999 | 1,181 | 0 | 671.9 / 39.6 | 758.6 / 11.0 | proved |
| `fdb_dband` | 20,299 | 3,626 | 0 | 223.4 / 56.4 | 545.3 / 24.7 | proved |
| `fdb_median` | 18,472 | 888 | 0 | 886.0 / 32.7 | 1190.6 / 11.1 | proved |
| `fdb_zring` | 8,121 | 1,018 | 0 | 969.0 / 69.8 | 1238.1 / 10.9 | proved |
| `fdb_tband` | 89,355 | 19,505 | 0 | 502.1 / 38.4 | 1007.4 / 14.8 | proved |
| `fdb_mesh` | 32,123 | 26 | 0 | 742.5 / 35.9 | 999.5 / 21.3 | proved |
| `fdb_rev` | 134,275 | 3,530 | 0 | 613.8 / 38.4 | 755.8 / 9.8 | proved from the end of a reset |
| `fdb_blend` | 11,065 | 12 | 0 | 748.1 / 46.2 | 794.6 / 13.7 | proved |
| `fdb_hfill` | 35,245 | 685 | 0 | 683.6 / 11.9 | 1085.0 / 6.3 | proved |
| `fdb_wr` | 32,766 | 974 | 0 | 741.0 / 23.8 | 1012.8 / 6.7 | proved |
