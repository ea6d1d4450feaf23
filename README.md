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
unit and top-level testbenches, and `elab` runs the synthesis tool's structural
checks. CI also runs `make formal` (the z-test proof) and `make
mutants-parallel` (the mutation campaign). `make coverage`, `make synth` and
`make synth-unit UNIT=<module>` run outside CI. The programs behind each step and their versions are listed in
`tools/README.rst`.

## Measured results

The figures below were measured on the default scenes of the test suite. Each
names the make target that produced it. Open items are listed in
`doc/known_issues.rst`.

| Quantity | Target | Measured | Make target |
|---|---|---|---|
| Eye planes against the bit-exact model | equal | equal in all 10 top-level tests | `test-top` |
| Mapped position error against double precision | 1/32 px | 0.0020 px worst | `test-top` |
| Y-PSNR below the double-precision path | at most 0.1 dB | 0.068 dB worst | `test-top` |
| Frame time, back-to-back jobs, 128 x 128, BAND 8 | 1.1 x W x H | 1.008 x W x H | `test-top-backtoback` |
| Eye-row latency, 256 x 256, BAND 32, job pushed ahead | 48 row times | 43.1 row times | `test-top-generalahead` |
| Eye-row latency, job pushed as its ISP frame starts | 48 row times | 50.5 row times (known issue) | `test-top-general` |
| Forward warper and post-filter rate, 2048 x 104 | 1 px/clk | 0.9995 and 0.9997 px/clk | `test-fwd` |
| Reverse warper rate, 256 x 64 | 1 px/clk | 0.9985 px/clk | `test-rev` |
| Blender and hole filler rate, 256-wide frames | 1 px/clk | 0.997 and 0.996 px/clk | `test-blend`, `test-hfill` |
| Write engine with 30% backpressure on AW, W and B | 1 px/clk per eye | 1.000 px/clk per eye | `test-wr` |
| Transform generator, take to valid tables | | 2872 cycles | `test-xfm` |
| RTL line and branch coverage, unit and top-level tests | 90% | 98.8% and 97.3% (14 cover points not yet counted) | `coverage` |
| Mutation campaign, 30 deliberate one-line faults | all caught | 28 caught, 1 equivalent and 1 test gap (both waived, known issues) | `mutants-parallel` |
| Z-test with forwarding, small widths | proved | proved by k-induction, depth 3 | `formal` |
| Synthesis of the default build at 2222 ps | no negative slack | 750,966 cells, worst slack -309 ps (known issue) | `synth` |
