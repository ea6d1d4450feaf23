=============================
Farandole-DIBR known issues
=============================

1 Status
========

Every unit is built and passes its own testbench (``make test``). The
top-level tests run the whole block against the reference model at five
builds that span the parameter range, and a random regression runs on fixed
seeds. Each known failing test, missed target, unbuilt feature and weakness is
listed below with its reason. A listed failing test stays in the suite and is
reported by it, and it does not fail the per-change suite.

No known data corruption or hang remains. Every top-level test and random
seed gives eye planes, counters, flags and completion entries equal to the
fixed-point model, including the listed failures, which miss a latency,
frame time or Y-PSNR figure only. Release 1.0 is not declared, because the
timing and layout sign-off items of section 2 are not met.

2 Missed targets and failing tests
==================================

The open items that miss a stated target are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Timing of the whole block not closed in synthesis (``make synth``, both builds)
     - At the default build (``make synth``, 802,743 cells, 903,300 um2) the worst slack is −64.9 ps on 132 endpoints, all from one forward warper's hit register (``m_hit_r``, about 400 loads through the forwarding multiplexer) into its write-back data. At the layout build (``make synth SYN_BUILD=layout``, 915,177 cells, 285,609 um2) it is −814.4 ps on 294 endpoints: the hole filler's column register into the line buffer macro addresses (−814 ps) and the reverse warper's luma word address into the texture band's macro addresses and side selects (−607 ps), both nets to many macro pins that synthesis leaves unbuffered since the 64x64 register files replaced the 128x64. The control unit counters, the generator's rounding and conversion negate, the hole filler's narrow-run check, the blender's depth sum and the reverse warper's announcement and denominator paths no longer fail. The generator's microcode issue path has a unit margin between −43 and +228 ps depending on unrelated netlist changes.
   * - Unit synthesis of the texture band and hole filler at the layout build (``make synth-unit``)
     - With the 64x64 register files in place of the 128x64, ``fdb_tband`` gives −523.0 ps and ``fdb_hfill`` −541.3 ps at the layout build. Both paths end in nets to many macro pins that synthesis leaves unbuffered (an input port into 27 macro select registers, and a column address register into 53 macro address pins behind one INVx1 at 242 fF). A design-rule transition limit in the SDC did not change them. The routed layouts of both units, where the flow buffers these nets, meet 2222 ps at WC and BC (section 4 of the layout flow README). Every other unit meets the clock at both builds.
   * - Layout sign-off not complete on the current RTL (``make pnr``)
     - ``fdb_rd``, ``fdb_dband``, ``fdb_tband`` and ``fdb_hfill`` now route with no router DRC violation after the 128x64 register file was dropped from the RAM wrapper. ``fdb_rd`` missed hold at BC by 0.1 ps in its run before ``HOLD_SLACK_MARGIN`` was added, and has not been rerun. ``fdb_xfm`` and ``fdb_median``, whose macros changed, and every unit after the hold margin and the last RTL changes, have not been laid out again. The equivalence proof of the ``fdb_tband`` layout did not finish. ``make pnr`` has not been run end to end in one call on the current RTL.
   * - Gate-level checks not run on the current RTL (``make pnr-gate``)
     - The extended gate-level test (latency limit, read and write error scene, every frame and completion entry compared) and the reset-from-X check need the synthesized netlist of the whole layout build, which was not produced on the current RTL.
   * - Eye-row latency on 64-pixel frames (``test-top-narrow-latency``, ``test-top-narrow-latency8``, known failures)
     - With the job pushed as its ISP frame starts, 64 × 128 frames miss 48 row times (67.5 row times worst at BAND 8). The reverse warpers now start on their own maps (877 to 1242 cycles after the take), but the blenders latch their weights and expansion directions at frame start and still wait for the whole bank (2655 cycles, about 38 row times at this width). The row turnaround of the next item adds to it.
   * - Frame time on 64-pixel frames (``test-top-narrow-throughput``, known failure)
     - Three 64 × 128 frames back to back take about 1.33 × W × H cycles against 1.1, because each row carries about 21 cycles of turnaround in the pipeline, which is 33% of a 64-pixel row. At 256 pixels and wider the frame time is met.
   * - Y-PSNR margin missed on random seed 109 (``test-top-random109``, known failure)
     - At BAND 8, frame 64 × 114, eye 1 is 0.107 dB below the double-precision path, with the RTL equal to the model. In row 0 a wide hole at the right frame edge starts at x 42 in the fixed-point path and at x 41 in the double path, so each copies a different left border (Y 585 against 423) whose depths are 0.02 code apart. Source pixel (39, 0) of reference 1 maps to u = 39.5 exactly in fixed point (39.4987 in double), within the position bound, and rounds to the next column, and the median's clamped edge window keeps (41, 0) valid. The border rule itself agrees with the double path (accuracy document, section 8.4), so no rule change closes the gap.
   * - Y-PSNR margin and latency missed on random seed 201 (``test-top-random201``, known failure)
     - At the layout build with 64 × 84 frames and a focal length of 64 pixels, eye 0 of job 0 is 0.205 dB below the double-precision path, with the RTL equal to the model, and the eye rows miss 48 row times as on every 64-pixel frame (104 row times worst). The cause of the Y-PSNR gap has not been analysed.
   * - CI time above its aims (one hour on 2 cores, half an hour on 8)
     - Measured on clean clones side by side (verification plan, section 11): on 6 cores ``lint`` 2.9, ``test`` 22.4, ``elab`` 0.1, ``formal`` 2.5, ``coverage`` 0.1 and ``mutants-parallel`` 8.1 min, about 36 min in all. On 2 cores ``lint`` took 5.7 min and ``test`` had not finished after 35 min. The Verilator front end of the full design, in lint and in each of the five top-level builds, and the counter-instrumented unit builds dominate.

3 Weaknesses and limits
=======================

The items below do not miss a stated target but limit the block or its
verification.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Latency not checked for a reference delivered at once
     - The 48-row-time limit holds while the references deliver rows no faster than one per row time (interface document, section 6.4). Random seeds with a burst ISP report their latency without checking it.
   * - Registers above the 64-load limit
     - The rule of the architecture document, section 3.5, is met on the outputs of every unit, but inside the units some registers still drive more than 64 loads: the texture band's response selects (320 to 640), the reverse warper's footprint selects (160 to 320), the generator's bank select (about 4,450) and conversion operands (300 to 350), the job queue's read and write selects and its RAM wrapper's side select (2,100 to 4,500), the read engine's beat and texture valid (404 and 344), the evaluator's shift and code registers (230 to 280), the forward warper's hit register (205), the hole filler's slot register (239), and the bank selects and FIFO pointers of several units (120 to 190). A lane-group copy of the texture band's selects made its layout-build synthesis −173.7 ps, so it was not kept.
   * - MAX_WIDTH must be a power of two
     - The depth band splits its address into slot and word fields, so MAX_WIDTH 256, 512, 1024 and 2048 are the supported builds.
   * - Identity pose exact only for an orthogonal register rotation
     - A rotation matrix that is not exactly orthogonal in Q2.30 gives map entries a few units off the identity, well under 1/1000 pixel.
   * - Hole filler storage above the plan's budget
     - The two hole fillers hold about 0.22 MB of line buffers and run tables at MAX_WIDTH 2048, against about 0.1 MB planned for all line buffers.
   * - Double-precision path computes luma only
     - Only Y-PSNR needs it.
   * - A CbCr window drop cannot occur without a luma drop
     - The CbCr window reaches one CbCr row beyond half the luma window, so a footprint inside the luma window is inside the CbCr window. The cover point counts dropped CbCr sites whose own footprint lies outside the CbCr window (``make coverage``).
   * - Coverage of a function arm that ends in ``return``
     - Verilator 5.052 places the counter after the jump, so a reachable ``if`` arm that ends in ``return`` inside a function (the reverse warper's ``clamp`` and ``wrap``) is reported as missed. These arms are not excluded.
   * - Proofs cover parts of the block only
     - The proofs of ``make formal`` cover the z-test with forwarding, the depth band's grant bound and row window, the job and completion queues with refused-push counting and the held job input, the read engine's retire order and the data of a watched beat, the texture band's footprints against a watched luma and CbCr word, and the write engine's bursts and packer lanes. Burst addresses and lengths, the pairing of descriptors with beats inside the packer, frame done, the error outputs and ``o_eye_seq`` are covered by simulation only, as are the streams and depth FIFOs, the reverse warper, the blender and the hole filler. The proof harnesses read internal register names of the units they wrap.
   * - Mutant m027 not proved equivalent on the current RTL
     - m027 survives its test and is named equivalent. Its proof by the equivalence checker (``make mutants-equiv``) ran on an earlier RTL of the post-filter, before its row selects were copied, and has not been rerun.
   * - Equivalence proofs treat unknown RTL values as free
     - The RTL reference of some units reports reads that can go out of range (the read engine's slot metadata selected by a stream index and the FIFO read pointer at depths that are not a power of two), so the equivalence checker runs with unknown reference values taken as free.
   * - Gate-level top-level test checks no positions
     - The position monitor binds into the evaluators, which the flat netlist no longer has, so ``pnr-gate-general`` runs with positions unchecked.
   * - Three units laid out whole above 40,000 cells
     - ``fdb_xfm``, ``fdb_rev`` and ``fdb_fwd`` are the smallest units that synthesis lists, and their logic does not shrink with MAX_WIDTH or BAND.
