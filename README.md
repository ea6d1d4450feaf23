# Farandole-DIBR

Farandole-DIBR is a depth-image-based view synthesis engine for the passthrough
path of a standalone mixed-reality headset. It reads two reference cameras
(10-bit YCbCr 4:2:0 frames and inverse-depth maps in DRAM) and writes both eye
views with full projective warping, at one pixel per clock per warper on one
450 MHz clock in ASAP7.

```
             +---------+  depth  +-------+  +---------+  +----------+
 AXI read -->| fdb_rd  |-------->|fdb_fwd|->|fdb_dband|->|fdb_median|--+
             |         |  (x4)   +-------+  +---------+  +----------+  |
             |         | texture +---------+  footprints  +---------+  |
             |         |-------->|fdb_tband|------------->| fdb_rev |<-+
             +---------+  (x2)   +---------+              +---------+ (x4)
                                                               |
 AXI write <-- fdb_wr <-- fdb_hfill (x2) <-- fdb_blend (x2) <--+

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

## Measured results

The figures below were measured on the scenes of the test suite. Each names
the make target that produced it. Open items are listed in
`doc/known_issues.rst`.

| Quantity | Target | Measured | Make target |
|---|---|---|---|
| Eye planes against the bit-exact model | equal | equal in every top-level test and random seed | `test-top` |
| Mapped position error against double precision | 1/32 px | 0.00245 px worst | `test-top`, `measure-full` |
| Y-PSNR below the double-precision path | at most 0.1 dB | 0.076 dB worst; 0.107 dB on random seed 109 (known issue) | `test-top` |
| Frame time, 2 x 2048 x 2048, default build | 1.1 x W x H | 1.0099 x W x H | `measure-full` |
| Frame time, 3 x 2048 x 128, default build | 1.1 x W x H | 1.0050 x W x H | `test-top-default-throughput` |
| Frame time, 3 x 512 x 256, layout build | 1.1 x W x H | 1.0021 x W x H | `test-top-layout-throughput` |
| Frame time, 128 x 128, BAND 8 | 1.1 x W x H | 0.9992 x W x H | `test-top-backtoback` |
| Eye-row latency, 2048 x 2048, default build | 48 row times | 40.88 row times | `measure-full` |
| Eye-row latency, 2048 x 128, default build | 48 row times | 40.85 row times | `test-top-default-latency` |
| Eye-row latency, 1024 x 256, BAND 16 | 48 row times | 25.18 row times | `test-top-middle-general` |
| Eye-row latency, 512 x 256, layout build | 48 row times | 19.75 row times | `test-top-layout-latency` |
| Eye-row latency, 256 x 256, BAND 32, job pushed as its frame starts | 48 row times | 43.11 row times | `test-top-general` |
| Transform generator, take to forward maps and to the whole bank | | 680 and 2911 cycles | `test-xfm` |
| Forward warper and post-filter rate, 2048 x 104 | 1 px/clk | 0.9995 and 0.9997 px/clk | `test-fwd` |
| Reverse warper rate, 256 x 64 | 1 px/clk | 0.9984 px/clk | `test-rev` |
| Blender and hole filler rate, 256-wide frames | 1 px/clk | 0.997 and 0.996 px/clk | `test-blend`, `test-hfill` |
| Write engine with 30% backpressure on AW, W and B | 1 px/clk per eye | 1.000 px/clk per eye | `test-wr` |
| RTL line and branch coverage, unit and top-level tests | 90% | 98.9% and 97.4%, 34 of 34 cover points hit | `coverage` |
| Mutation campaign, 30 deliberate one-line faults | all caught | 29 killed and 1 (m027) proved equivalent by the equivalence checker, no waiver | `mutants-parallel`, `mutants-equiv` |
| Proofs at small sizes: z-test, depth band grant and row window, job and completion queues, read engine retire order | proved | all proved by k-induction (depth 1 to 3) | `formal` |
| Unit synthesis at 2222 ps, both builds | no negative slack | worst +70.6 ps (`fdb_tband`, default build), table below | `synth-unit` |
| Synthesis of the default build at 2222 ps | no negative slack | 785,265 cells, 899,791 um2, worst slack −182.2 ps (known issue) | `synth` |
| Synthesis of the layout build at 2222 ps | no negative slack | 891,030 cells, 231,248 um2, worst slack −195.7 ps (known issue) | `synth SYN_BUILD=layout` |
| Unit layouts of the layout build, routed, DRC clean, WC and BC | 12 of 12 | 8 of 12 (four with router DRC violations), worst setup +14.8 ps, worst hold +1.6 ps, on the RTL before the last timing changes (known issues) | `pnr` |
| Routed unit netlists equal to their RTL | 12 of 12 | 12 of 12 | `pnr` |
| Gate-level netlist of the layout build, general scene | pass | pass, 0 sample mismatches | `pnr-gate-general` |
| Control outputs known after reset from X, gate level | all | all | `pnr-gate-xstart` |

The synthesis results of the units at 2222 ps are listed below, as worst
setup slack (ps), cells and area (um2) of each unit's netlist
(`make synth-unit UNIT=<module>`, with `SYN_BUILD=layout` for the layout
build). RAMs over 4,096 bits are black boxes at the default build and
register file macros at the layout build.

| Unit | Default build | Layout build |
|---|---|---|
| `fdb_ctrl` | +74.0, 18,716, 2,890 | +101.6, 39,799, 11,073 |
| `fdb_xfm` | +198.7, 100,207, 15,510 | +173.2, 100,869, 15,640 |
| `fdb_rd` | +247.0, 20,810, 6,326 | +203.6, 25,728, 8,207 |
| `fdb_proj` | +293.4, 39,675, 5,690 | +269.9, 38,742, 5,606 |
| `fdb_recip` | +173.1, 4,844, 647 | +173.1, 4,844, 647 |
| `fdb_fwd` (with its evaluator) | +268.2, 46,186, 6,746 | +179.8, 46,634, 6,696 |
| `fdb_dband` | +355.7, 1,825, 79,475 | +135.0, 6,679, 7,584 |
| `fdb_median` | +473.3, 12,127, 3,460 | +217.5, 14,871, 3,046 |
| `fdb_tband` | +70.6, 11,865, 199,865 | +97.0, 29,408, 23,791 |
| `fdb_rev` | +137.0, 78,263, 11,506 | +97.2, 77,863, 11,406 |
| `fdb_blend` | +123.6, 9,546, 1,382 | +153.3, 9,491, 1,378 |
| `fdb_hfill` | +223.7, 16,945, 31,839 | +219.9, 20,683, 12,420 |
| `fdb_wr` | +394.2, 24,426, 4,630 | +191.3, 26,831, 5,769 |
