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

 AXI4-Lite --> fdb_ctrl (job queue, ISP rows) --> fdb_xfm (table banks)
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
- AXI4 256-bit read master with 32 reads in flight and a reorder buffer, AXI4
  256-bit write master, AXI4-Lite registers, four-deep job queue, row-ready
  gating from the ISP, per-eye output row counters, per-frame completion status.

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
unit testbenches and the top-level tests at five builds (MAX_WIDTH 256 to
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

These targets run outside CI: `make measure-full` (two full 2048 x 2048
frames), `make synth` and `make synth-unit UNIT=<module>` (synthesis at the
default build, or the layout build with `SYN_BUILD=layout`), and `make pnr`
(place and route of the layout build unit by unit, with sign-off checks,
equivalence of each routed netlist and the gate-level tests, described in
`pnr/README.rst`). The programs behind each step and their versions are listed
in `tools/README.rst`.

## Release 1.0

This is release 1.0 of the block. It has every feature listed above and no
known data corruption or hang, and its RTL was signed off on these runs:

- `make lint test elab` (and CI's `.ci/run`, which passed in 34 minutes on 4
  cores): every unit and top-level test passes, and every top-level test and
  random seed gives eye planes, counters, flags and completion entries equal
  to the bit-exact model.
- `make coverage`, `make formal` and `make mutants-parallel`: coverage,
  proofs and mutants as in the table below.
- `make synth` and `make synth SYN_BUILD=layout`: the whole block meets
  2222 ps at both builds, and `make synth-unit` every unit.
- `make pnr`: twelve unit layouts of the layout build with every net routed,
  no router DRC violation and no negative setup or hold slack at WC and BC,
  each routed netlist proved equal to its RTL, and the gate-level checks.

Four top-level tests are known failures, because frames 64 pixels wide miss
the eye-row latency and frame time targets, and CI took 78.5 minutes on 2
cores, on the make structure of this release but before its last RTL changes,
against the hour aimed at. Both are listed in `doc/known_issues.rst`.

## Mesh output grid

The lens-distortion mesh output grid was added after release 1.0. Its
specification is in the interface, architecture and accuracy documents, and
`make lint test elab`, `make formal`, `make coverage` and
`make mutants-parallel` pass with it: every test of release 1.0 gives the
same eye planes, and the mesh tests of the verification plan (section 2.3)
compare every output plane, counter and flag exactly with the model. Three mesh
tests are known failures: in two a radial pre-distortion at the ring's limit
falls behind the forward path, and in one a row range of ZROWS rows leaves too
many output rows to walk after the last reference row.

The closure of the mesh RTL is not complete, so this is not a release. In
synthesis it meets 2222 ps in every unit at both builds and in the whole
default build, and the whole layout build met it before the last change to
the forward warper. Every unit, the mesh unit and the filtered depth ring among them, was laid
out alone at the layout build with every net routed, no router DRC violation
and its routed netlist proved equal to its RTL, and every unit but
`fdb_ctrl`, which misses hold at BC by 1.4 ps, has no negative setup or hold
slack at WC and BC (`pnr/README.rst`, section 7). The full `make pnr` was not
run on the final RTL. Proofs of the filtered depth ring's held
rows and reads and of the reverse warper's row releases were added, and a
draw of twelve mutation rows over the mesh units, of which ten are killed,
m036 is proved equivalent and m042 is waived, so the table now holds its two
waivers (m034 and m042, each a reset value that every frame start
overwrites). The gate-level tests gained a scene posed for BAND 8 and a mesh
scene, both equal to the model on the netlist of the mesh RTL before its
timing fixes. CI passes in 44.8 minutes on 8 cores, and on 2 cores
it took 123.4 minutes on the tree where the mesh tests first passed, which is
over its two-hour limit. Each open item is listed in `doc/known_issues.rst`.

The figures below were measured on the RTL with the mesh, each by the make
target it names.

| Quantity | Target | Measured | Make target |
|---|---|---|---|
| Eye planes, counters and flags against the bit-exact model, mesh tests and mesh seeds | equal | equal in all 26 mesh tests and seeds 301 to 306, the known failures included | `test-top-mesh-*`, `test-top-random301` to `306` |
| Identity mesh, and mesh disabled with OUT_SIZE set | equal to the mesh disabled | equal | `test-top-mesh-identity`, `test-top-mesh-off` |
| Mapped position error at p(X, Y) against double precision | 1/32 px | 0.00261 px worst | `test-top-mesh-radial-default` |
| Y-PSNR below the double-precision path, through the mesh | at most 0.1 dB | 0.014 dB worst | `test-top-random306` |
| Frame time, separable minifying mesh, 2048 x 128, default build | 1.1 x W x H | 1.0039 x W x H | `test-top-mesh-minify-default` |
| Frame time, separable minifying mesh, 512 x 128, layout build | 1.1 x W x H | 1.0046 x W x H | `test-top-mesh-minify-layout` |
| Output-row latency, minifying mesh, default and layout builds | 48 row times | 39.94 and 16.70 row times | `test-top-mesh-minify-default`, `-layout` |
| Radial mesh at the ring's limit, default build | 48 row times | 87.0 row times (known issue) | `test-top-mesh-radial-default` |
| Radial mesh at the ring's limit, layout build | 1.1 x W x H, 48 row times | 1.119 x W x H (known issue), 29.5 row times | `test-top-mesh-radial-layout` |
| Range of exactly ZROWS rows, default build | 48 row times | 70.2 row times (known issue) | `test-top-mesh-zrows` |
| Guard-band mesh magnifying eye 0, frame time reported | reported | 1.057 x W x H, pace flag of eye 0 | `test-top-mesh-guard` |
| Mesh unit rate, header and seeds of a row, consumers always ready | within OUT_W cycles | 9, 11 and 23 cycles per row at OUT_W 64, 128 and 512 | `test-mesh` |
| Unit synthesis at 2222 ps, both builds, with `fdb_mesh` and `fdb_zring` | no negative slack | every unit, +32.9 ps worst (`fdb_xfm`, layout build), after five units were re-pipelined (`syn/README.rst`, section 5) | `synth-unit` |
| Synthesis of the default build at 2222 ps | no negative slack | 872,399 cells, 1,166,954 um2, worst slack +26.2 ps | `synth` |
| Synthesis of the layout build at 2222 ps | no negative slack | 1,027,115 cells, 342,348 um2, worst slack +13.9 ps, before the last forward warper change | `synth SYN_BUILD=layout` |
| Unit layouts of the layout build with `fdb_mesh` and `fdb_zring`, routed, DRC clean, WC and BC | 14 of 14 | 14 routed with no router DRC violation, each proved equal to its RTL, 13 with no negative slack and `fdb_ctrl` at −1.4 ps of hold at BC (known issue) | `pnr-layout-<unit>` |
| Gate-level scenes posed for BAND 8 and with the mesh, netlist of the layout build before the timing fixes | pass | both equal to the model (81,325 and 159,527 cycles) | `pnr-gate-band8`, `pnr-gate-mesh` |
| Proofs at small sizes, with the filtered depth ring's held rows and reads and the reverse warper's row releases | proved | 15 proofs, all proved by k-induction (depth 1 to 4), each property also run in the simulator | `formal` |
| Mutation campaign with twelve rows drawn over the mesh units | all caught | 42 rows: 38 killed, m027 and m036 proved equivalent, m034 and m042 waived | `mutants-parallel`, `mutants-equiv` |
| RTL line and branch coverage with the mesh | 90% | 98.8% and 97.4%, 40 of 40 cover points hit | `coverage` |
| CI time, `.ci/run` on a clean clone | 2 hours on 2 cores, aim 1 hour | 123.4 minutes on 2 cores (tree where the mesh tests first passed, known issue), 44.8 minutes on 8 cores (final tree) | `.ci/run` |

## Measured results

The figures below were measured on the RTL of release 1.0, on the scenes of
the test suite. Each names the make target that produced it. Open items,
including every listed known failure, are in `doc/known_issues.rst`.

| Quantity | Target | Measured | Make target |
|---|---|---|---|
| Eye planes against the bit-exact model | equal | equal in every top-level test and random seed | `test-top` |
| Mapped position error against double precision | 1/32 px | 0.00268 px worst, full pose range at the default build included | `test-top` |
| Y-PSNR below the double-precision path | at most 0.1 dB | 0.073 dB worst (window scene), every test and random seed inside the margin | `test-top` |
| Frame time, 3 x 2048 x 128, default build | 1.1 x W x H | 1.0068 x W x H | `test-top-default-throughput` |
| Frame time, 3 x 512 x 256, layout build | 1.1 x W x H | 1.0026 x W x H | `test-top-layout-throughput` |
| Frame time, 128 x 128, BAND 8 | 1.1 x W x H | 1.0029 x W x H | `test-top-backtoback` |
| Frame time, 3 x 64 x 128 | 1.1 x W x H | 1.32 x W x H (known issue) | `test-top-narrow-throughput` |
| Eye-row latency, 2048 x 128, default build | 48 row times | 40.84 row times | `test-top-default-latency` |
| Eye-row latency, 2048 x 48, full pose range, default build | 48 row times | 40.83 row times | `test-top-default-fullpose` |
| Eye-row latency, 1024 x 256, BAND 16 | 48 row times | 25.19 row times | `test-top-middle-general` |
| Eye-row latency, 512 x 256, layout build | 48 row times | 17.62 row times | `test-top-layout-latency` |
| Eye-row latency, 256 x 256, BAND 32, job pushed as its frame starts | 48 row times | 43.18 row times | `test-top-general` |
| Eye-row latency, 64 x 128, job pushed as its frame starts | 48 row times | 91.3 (BAND 32) and 67.5 (BAND 8) row times (known issue) | `test-top-narrow-latency`, `-narrow-latency8` |
| Full 2048 x 2048 frames, default build | 1.1 x W x H, 48 row times | 1.0090 x W x H (two frames back to back) and 40.88 row times (paced ISP) | `measure-full` |
| Transform generator, take to forward maps, reverse maps and whole bank | | 667, 877 to 1242, and 2655 cycles | `test-xfm` |
| Reverse warper rate, 256 x 64 | 1 px/clk | 0.9983 px/clk end to end | `test-rev` |
| Hole filler rate, 256-wide frames | 1 px/clk | 0.996 px/clk | `test-hfill` |
| RTL line and branch coverage, unit and top-level tests | 90% | 99.0% and 97.5%, 34 of 34 cover points hit | `coverage` |
| Mutation campaign, 30 deliberate one-line faults | all caught | 29 killed; m027 survives and is proved equivalent by the equivalence checker on the post-filter RTL of this release (`mutants-equiv`) | `mutants-parallel` |
| Proofs at small sizes: z-test, depth band, job and completion queues, read engine order and data, texture band footprints, write engine bursts and packer | proved | 13 proofs, all proved by k-induction (depth 1 to 4), each property also run in the simulator | `formal` |
| Unit synthesis at 2222 ps, both builds | no negative slack | every unit, +111.1 ps worst (`fdb_rev`, default build), table below | `synth-unit` |
| Synthesis of the default build at 2222 ps | no negative slack | 809,568 cells, 904,413 um2, worst slack +41.0 ps | `synth` |
| Synthesis of the layout build at 2222 ps | no negative slack | 915,193 cells, 286,198 um2, worst slack +63.5 ps (the synthesis that `make pnr` runs with this rule) | `synth SYN_BUILD=layout` |
| Unit layouts of the layout build, routed, DRC clean, WC and BC | 12 of 12 | 12 of 12: every net routed, no router DRC violation, no negative setup or hold slack at WC or BC, table below | `pnr` |
| Routed unit netlists equal to their RTL | 12 of 12 | 12 of 12 proved by the equivalence checker | `pnr` |
| Gate-level netlist of the layout build | pass | general scene (77,234 cycles) and error scene (20,919 cycles) equal to the model, every frame, eye row, write burst and DONE_INFO entry checked; every control output known after reset from X | `pnr-gate` (run by `pnr`) |

The synthesis results of the units at 2222 ps are listed below, as worst
setup slack (ps), cells and area (um2) of each unit's netlist
(`make synth-unit UNIT=<module>`, with `SYN_BUILD=layout` for the layout
build). RAMs over 4,096 bits are black boxes at the default build and
register file macros (64x64 and 32x46) at the layout build.

| Unit | Default build | Layout build |
|---|---|---|
| `fdb_ctrl` | +242.6, 18,745, 2,904 | +376.1, 39,863, 11,085 |
| `fdb_xfm` | +192.7, 99,552, 15,457 | +179.5, 100,722, 16,346 |
| `fdb_rd` | +247.0, 20,810, 6,326 | +207.3, 26,193, 9,329 |
| `fdb_proj` | +307.8, 40,859, 5,959 | +308.5, 39,895, 5,877 |
| `fdb_recip` | +173.1, 4,844, 647 | +173.1, 4,844, 647 |
| `fdb_fwd` (with its evaluator) | +259.6, 48,502, 7,172 | +234.5, 46,595, 7,098 |
| `fdb_dband` | +594.8, 1,866, 79,479 | +248.2, 7,422, 9,313 |
| `fdb_median` | +394.2, 11,854, 3,477 | +164.3, 14,573, 3,601 |
| `fdb_tband` | +202.1, 11,779, 199,856 | +130.5, 30,410, 37,326 |
| `fdb_rev` | +111.1, 80,383, 12,002 | +132.6, 80,147, 11,888 |
| `fdb_blend` | +247.2, 9,479, 1,376 | +272.4, 9,466, 1,373 |
| `fdb_hfill` | +462.4, 17,589, 31,971 | +568.1, 22,489, 18,940 |
| `fdb_wr` | +371.3, 24,361, 4,627 | +355.0, 26,866, 5,781 |

The layouts of the layout build are listed below (`make pnr`, unit by unit,
because the whole build has 915,193 cells). Cells include tap cells and
timing repair buffers, area includes the register file macros, and slacks are
the worst setup and hold slack in ps at each corner. Every layout has every
net routed and no router DRC violation. The flow and its settings are
described in `pnr/README.rst`.

| Unit | Cells | Area (um2) | DRC | WC setup / hold | BC setup / hold |
|---|---|---|---|---|---|
| `fdb_ctrl` | 77,081 | 14,461 | 0 | 149.5 / 68.5 | 823.4 / 16.2 |
| `fdb_xfm` | 205,330 | 25,111 | 0 | 260.0 / 46.1 | 563.6 / 18.1 |
| `fdb_rd` | 54,539 | 11,064 | 0 | 330.5 / 55.4 | 1036.5 / 15.1 |
| `fdb_proj` | 52,887 | 6,915 | 0 | 874.9 / 41.1 | 1224.9 / 17.6 |
| `fdb_fwd` | 75,809 | 9,172 | 0 | 292.0 / 45.5 | 623.2 / 17.2 |
| `fdb_dband` | 23,050 | 10,393 | 0 | 124.9 / 80.3 | 499.6 / 30.5 |
| `fdb_median` | 29,613 | 4,341 | 0 | 593.6 / 55.5 | 1102.8 / 14.4 |
| `fdb_tband` | 109,413 | 42,794 | 0 | 29.7 / 17.6 | 829.0 / 28.4 |
| `fdb_rev` | 117,006 | 14,613 | 0 | 95.1 / 35.5 | 871.6 / 15.6 |
| `fdb_blend` | 20,266 | 1,782 | 0 | 747.0 / 55.8 | 794.4 / 18.8 |
| `fdb_hfill` | 56,113 | 20,803 | 0 | 476.5 / 51.3 | 1032.4 / 11.6 |
| `fdb_wr` | 45,120 | 6,820 | 0 | 713.2 / 64.7 | 1050.4 / 13.8 |
