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
the make target that produced it. Open items, including every listed known
failure, are in `doc/known_issues.rst`. Release 1.0 is not declared, because
whole-block timing and layout sign-off are not met.

| Quantity | Target | Measured | Make target |
|---|---|---|---|
| Eye planes against the bit-exact model | equal | equal in every top-level test and random seed | `test-top` |
| Mapped position error against double precision | 1/32 px | 0.00268 px worst, full pose range at the default build included | `test-top` |
| Y-PSNR below the double-precision path | at most 0.1 dB | 0.076 dB worst; 0.107 dB on seed 109 and 0.205 dB on seed 201 (known issues) | `test-top` |
| Frame time, 3 x 2048 x 128, default build | 1.1 x W x H | 1.0068 x W x H | `test-top-default-throughput` |
| Frame time, 3 x 512 x 256, layout build | 1.1 x W x H | 1.0021 x W x H | `test-top-layout-throughput` |
| Frame time, 128 x 128, BAND 8 | 1.1 x W x H | 1.0029 x W x H | `test-top-backtoback` |
| Frame time, 3 x 64 x 128 | 1.1 x W x H | 1.32 x W x H (known issue) | `test-top-narrow-throughput` |
| Eye-row latency, 2048 x 128, default build | 48 row times | 40.84 row times | `test-top-default-latency` |
| Eye-row latency, 2048 x 48, full pose range, default build | 48 row times | 40.83 row times | `test-top-default-fullpose` |
| Eye-row latency, 1024 x 256, BAND 16 | 48 row times | 25.19 row times | `test-top-middle-general` |
| Eye-row latency, 512 x 256, layout build | 48 row times | 17.62 row times | `test-top-layout-latency` |
| Eye-row latency, 256 x 256, BAND 32, job pushed as its frame starts | 48 row times | 43.18 row times | `test-top-general` |
| Eye-row latency, 64 x 128, job pushed as its frame starts | 48 row times | 91.3 (BAND 32) and 67.5 (BAND 8) row times (known issue) | `test-top-narrow-latency`, `-narrow-latency8` |
| Full 2048 x 2048 frames, default build | 1.1 x W x H, 48 row times | 1.0099 x W x H and 40.88 row times, measured on an earlier RTL and not rerun | `measure-full` |
| Transform generator, take to forward maps, reverse maps and whole bank | | 667, 877 to 1242, and 2655 cycles | `test-xfm` |
| Reverse warper rate, 256 x 64 | 1 px/clk | 0.9983 px/clk end to end | `test-rev` |
| Hole filler rate, 256-wide frames | 1 px/clk | 0.996 px/clk | `test-hfill` |
| RTL line and branch coverage, unit and top-level tests | 90% | 98.9% and 97.5%, 34 of 34 cover points hit | `coverage` |
| Mutation campaign, 30 deliberate one-line faults | all caught | 28 killed and m033 (drawn in place of m023, whose line is gone) killed; m027 survives as named equivalent, proved by the equivalence checker on an earlier RTL and not rerun | `mutants-parallel` |
| Proofs at small sizes: z-test, depth band, job and completion queues, read engine order and data, texture band footprints, write engine bursts and packer | proved | 13 proofs, all proved by k-induction (depth 1 to 4), each property also run in the simulator | `formal` |
| Unit synthesis at 2222 ps, both builds | no negative slack | every unit but `fdb_tband` and `fdb_hfill` at the layout build (known issue), table below | `synth-unit` |
| Synthesis of the default build at 2222 ps | no negative slack | 802,743 cells, 903,300 um2, worst slack −64.9 ps (known issue) | `synth` |
| Synthesis of the layout build at 2222 ps | no negative slack | 915,177 cells, 285,609 um2, worst slack −814.4 ps (known issue) | `synth SYN_BUILD=layout` |
| Unit layouts of the layout build, routed, DRC clean, WC and BC | 12 of 12 | every unit routed with no router DRC violation; `fdb_rd` 0.1 ps short of hold at BC; not rerun on the current RTL (known issue, `pnr/README.rst`) | `pnr-layout-<unit>` |
| Routed unit netlists equal to their RTL | 12 of 12 | 11 of 12 proved on the runs of the table, `fdb_tband` not finished | `pnr-layout-<unit>` |
| Gate-level netlist of the layout build | pass | not run on the current RTL (known issue) | `pnr-gate` |

The synthesis results of the units at 2222 ps are listed below, as worst
setup slack (ps), cells and area (um2) of each unit's netlist
(`make synth-unit UNIT=<module>`, with `SYN_BUILD=layout` for the layout
build). RAMs over 4,096 bits are black boxes at the default build and
register file macros (64x64 and 32x46) at the layout build.

| Unit | Default build | Layout build |
|---|---|---|
| `fdb_ctrl` | +242.6, 18,745, 2,904 | +376.1, 39,863, 11,085 |
| `fdb_xfm` | +238.1, 99,750, 15,468 | +6.9, 100,680, 16,359 |
| `fdb_rd` | +247.0, 20,810, 6,326 | +207.3, 26,193, 9,329 |
| `fdb_proj` | +297.9, 40,887, 5,958 | +233.4, 39,771, 5,870 |
| `fdb_recip` | +173.1, 4,844, 647 | +173.1, 4,844, 647 |
| `fdb_fwd` (with its evaluator) | +335.6, 47,444, 7,073 | +225.6, 48,038, 7,029 |
| `fdb_dband` | +594.8, 1,866, 79,479 | +248.2, 7,422, 9,313 |
| `fdb_median` | +394.2, 11,854, 3,477 | +164.3, 14,573, 3,601 |
| `fdb_tband` | +79.9, 11,867, 199,865 | −523.0, 30,358, 37,275 (known issue) |
| `fdb_rev` | +147.6, 80,427, 11,973 | +125.7, 79,912, 11,863 |
| `fdb_blend` | +39.1, 9,828, 1,399 | +121.3, 9,831, 1,398 |
| `fdb_hfill` | +313.6, 17,363, 31,940 | −541.3, 22,475, 18,911 (known issue) |
| `fdb_wr` | +371.3, 24,361, 4,627 | +355.0, 26,866, 5,781 |
