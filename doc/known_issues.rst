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
fixed-point model, including the listed failures, which miss a latency or
frame time figure on 64-pixel frames or with a radial mesh at the ring's
limit. The RTL with the mesh output grid meets 2222 ps in synthesis in every
unit and in the whole default and layout builds, and every unit layout of the
layout build passes its sign-off with its routed netlist proved equal to its
RTL (``make synth``, ``make synth-unit``, ``make pnr``).

2 Missed targets and failing tests
==================================

The open items that miss a stated target are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Eye-row latency on 64-pixel frames (``test-top-narrow-latency``, ``test-top-narrow-latency8``, known failures)
     - With the job pushed as its ISP frame starts, 64 × 128 frames miss 48 row times (92.78 row times worst at BAND 32 and 62.60 at BAND 8, 91.3 and 67.5 on the RTL of release 1.0). The blenders and hole fillers start on their own eye's blend items, 1691 and 1695 cycles after the take, where they waited for the whole bank at 2655 before, which took BAND 8 from 64.82 to 62.60 row times and left BAND 32 at 92.78. At BAND 8 rows 0 to 31 of each eye now meet the limit, and the later rows, which miss it, wait on the read engine. A trace of every stage handoff on these frames showed that each stage after the read engine takes 65 cycles a row (63 of pixels and 2 of turnaround), so the row turnaround is not the limit. The read engine is. An ID is held until its burst leaves the reorder buffer in order, so the 32 IDs cover only 128 beats of the four-beat bursts of a 64-pixel row, and behind reads of 200 to 600 cycles the reference rows arrive about 80 cycles apart, in clumps with gaps of 100 to 430 cycles. Rows of 128 pixels and wider have longer bursts and meet the limit. A read engine that returns each ID with the last beat of its burst and retires bursts from an order table over the same reorder RAM gave 60.65 and 51.79 row times in these tests. It is not in the RTL, because its read engine proof did not close and its proof bench fired the depth reservation assertion ``a_dep_used``, which was not yet traced to the bench or the RTL. With it, BAND 32 would still miss on the 37-row window of the post-filter, the read latency and the hole filler's wait for blended row t + 2, and BAND 8 would next wait on the blend items (about 24 row times at this width). The weights take about 450 cycles after the last reverse map, because every issue slot before it is taken by the forward and reverse maps.
   * - Frame time on 64-pixel frames (``test-top-narrow-throughput``, known failure)
     - Three 64 × 128 frames back to back take about 1.32 × W × H cycles against 1.1, because the read engine delivers a 64-pixel reference row about every 80 cycles (previous item), which is above the 70.4 cycles of 1.1 × W. With the same build and reads of 100 to 140 cycles the frame time is 1.02 × W × H, and the read engine that returns IDs at the last beat gave 1.019 × W × H with reads of 200 to 600 cycles. At 128 pixels and wider the frame time is met.
   * - Eye-row latency on random seed 201 (``test-top-random201``, known failure)
     - At the layout build with 64 × 84 frames the eye rows miss 48 row times, as on every 64-pixel frame. The eye planes equal the model and the Y-PSNR margin is met (0.009 dB below the double-precision path).
   * - Latency of wide row ranges at the foot of the frame (``test-top-mesh-zrows``, known failure)
     - Every output row whose reference rows reach past the last frame row waits for that row, so after it arrives the eye still walks every output row whose y_hi + BAND + 5 reaches H − 1, one per row time. With the mesh disabled that is BAND + 5 rows, and with a row range of R rows about R + BAND + 5 rows. At the default build (BAND 32) a slanted mesh of range ZROWS (36 rows) on 2048 × 128 frames writes its last rows 70.2 row times after reference row 127 is ready, against 48, while the pace rule rightly finds that it keeps pace. The latency rule of the interface document (section 6.4) holds only where about R + BAND + 5 stays under 48 row times at the foot of the frame (R up to about 11 rows at BAND 32 and 35 rows at BAND 8). The eye planes, counters and flags equal the model.
   * - Radial pre-distortion at the ring's limit (``test-top-mesh-radial-default``, ``test-top-mesh-radial-layout``, known failures)
     - A barrel-shaped radial mesh whose row range fills the ring does not keep pace with the forward path: the centres of the lower rows lag by up to the row range, so about a range's worth of output rows is still to be walked when the last reference row arrives, and the pace flag is raised by the rule of the interface document (section 6.2.3). The tests hold these meshes to the targets anyway. At the default build (2048 × 128) the last lit rows are written up to 87.0 row times after reference row 127 is ready, against 48. At the layout build (512 × 128) the latency is met (29.5 row times), but the second of two frames takes 1.119 × W × H cycles with the ISP delivering at once, against 1.1. The eye planes, counters and flags equal the model. The plan expected radial pre-distortion to keep pace where the mesh spans the view's rows; a mesh that keeps pace must have row ranges within the ring slack S, and such meshes (the minifying and offset meshes) meet both targets.

3 Weaknesses and limits
=======================

The items below do not miss a stated target but limit the block or its
verification.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Timing margin below release 1.0
     - The whole layout build meets 2222 ps with +5.9 ps and the whole default build with +24.0 ps (``make synth SYN_BUILD=layout``, the synthesis that ``make pnr`` runs, and ``make synth``), against +63.5 and +41.0 ps at release 1.0, and unit slack in synthesis is down to +74.1 ps (``fdb_rev``, layout build). The worst path of the default build lies in the reverse warper's row release, and that of the layout build runs from the generator's multiplier operand register into its mantissa product, which the unit alone meets with +132.2 ps. The whole layout build had +14.1 ps, in the reverse warper's pixel walk, before the blend items were published ahead of the bank, which added no logic on that path.
   * - Gaps in the proofs and mutants of the mesh
     - The ring and release proofs of ``make formal`` (tasks ``hold:ring`` and ``hold:release``) leave three gaps. The release proof drives the release unit from a model of the reverse warper's row unit, so that ``fdb_rev_row`` admits a row only after its release and reads only between lo_eff and y_top is checked in simulation only. The ring proof checks the data of reads that keep to the interface rule, and that the reverse warper keeps to it is checked by ``a_read_held`` in simulation. The mutation rows over the mesh (m036 to m047) include none in ``fdb_zring``, ``fdb_rd`` or ``fdb_median``, where the draw landed no line.
   * - Pace flag raised for every mesh whose ranges exceed the ring slack
     - The pace rule of the interface document (section 6.2.3) tests y_lo alone, so it must allow for the widest held range and flags meshes whose row ranges exceed S (7 rows at BAND 8, 24 at BAND 32), such as every radial mesh at the ring's limit. Such meshes can fall behind by about their range, and the flag is then correct, but a mesh with wide ranges that still keeps pace is flagged too.
   * - Latency target for lit rows only
     - An unlit output row needs no reference row and is walked after the rows above it at one output row per OUT_W cycles, so a mesh whose lower output rows are unlit ends its frame that many rows after its last lit row (``test-top-mesh-offset40-layout`` reports 52.5 row times for its unlit rows, which are not held to 48).
   * - Eye-row latency slightly above release 1.0 on narrow frames
     - A reverse warper reads the filtered depth ring, where release 1.0 took the post-filter's stream, and a cell that reaches the row still being written waits until the ring has written every column the cell can read. On 128-pixel frames this adds about 0.4 row times (random seed 104: 47.56 row times against 47.17 on the RTL of release 1.0, limit 48). At 256 pixels and wider the difference is under 0.05 row times.
   * - Latency not checked for a reference delivered at once
     - The 48-row-time limit holds while the references deliver rows no faster than one per row time (interface document, section 6.4). Random seeds with a burst ISP report their latency without checking it.
   * - Registers above the 64-load limit
     - The rule of the architecture document, section 3.5, is met on the outputs of every unit, but inside the units some registers still drive more than 64 loads: the texture band's response selects (320 to 640), the reverse warper's footprint selects (160 to 320), the generator's bank select (about 4,450) and conversion operands (300 to 350), the job queue's read and write selects and its RAM wrapper's side select (2,100 to 4,500), the read engine's beat and texture valid (404 and 344), the evaluator's shift and code registers (65 to 280), the hole filler's frame selects (116 to 148) and reciprocal registers (68 to 138), the RAM wrapper's side select at the layout build (91 to 167), and the bank selects and FIFO pointers of several units (73 to 190). Each unit and the whole block meet 2222 ps with them (``make synth-unit``, ``make synth``). A lane-group copy of the texture band's selects made its layout-build synthesis −173.7 ps, so it was not kept.
   * - Frame time of three frames measured in a transient
     - ``test-top-backtoback`` reports the longer of the two frame intervals after the first frame, 1.0124 × W × H, where it reported 1.0067 before the blenders started on their blend items. The first frame now completes 346 cycles earlier, and the next two intervals are each about 90 cycles longer while the later stages settle behind the read engine. Three frames end before the intervals have settled, so the figure depends on how the first frame started as well as on the steady rate.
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
     - The proofs of ``make formal`` cover the z-test with forwarding, the depth band's grant bound and row window, the job and completion queues with refused-push counting and the held job input, the read engine's retire order and the data of a watched beat, the texture band's footprints against a watched luma and CbCr word, and the write engine's bursts and packer lanes, the filtered depth ring's held rows and reads, and the reverse warper's row releases. Burst addresses and lengths, the pairing of descriptors with beats inside the packer, frame done, the error outputs and ``o_eye_seq`` are covered by simulation only, as are the streams and depth FIFOs, the reverse warper, the blender and the hole filler. The proof harnesses read internal register names of the units they wrap.
   * - Equivalence proofs treat unknown RTL values as free
     - The RTL reference of some units reports reads that can go out of range (the read engine's slot metadata selected by a stream index and the FIFO read pointer at depths that are not a power of two), so the equivalence checker runs with unknown reference values taken as free.
   * - Gate-level top-level test checks no positions
     - The position monitor binds into the evaluators, which the flat netlist no longer has, so the gate-level scenes (``pnr-gate-general``, ``pnr-gate-band8``, ``pnr-gate-mesh``) run with positions unchecked.
   * - Gate-level general scene dominated by band drops
     - The 256 × 256 general scene was posed for BAND 32, so at the layout build's BAND 8 about 62,000 forward pixels are band drops and POSE is flagged (``pnr-gate-general``). The model agrees and the completion flags are compared, but fewer pixels reach the z-test than at the RTL level. The general scene sized for BAND 8 (``pnr-gate-band8``) drops none and sends 252,202 pixels to the z-test.
   * - Hold buffers on paths from the block ports
     - Hold repair inserted 56,512 buffers in ``fdb_xfm``, 26,514 in ``fdb_tband`` and 20,654 in ``fdb_rev`` at release 1.0, because every unit input had its minimum delay counted from the ideal clock edge while the clock tree puts the unit's registers 245 to 666 ps later, and a 20 ps repair margin applied to every path. Unit inputs driven inside the block are now timed from the clock at a unit register, the 20 ps apply as hold uncertainty at the register file clock pins only, and hold is repaired to 5 ps above met (``pnr/README.rst``, section 8). In ``make pnr`` this left 2,868 buffers in ``fdb_xfm``, 1,864 in ``fdb_rev`` and 1,312 in ``fdb_fwd``. The block ports, ``i_rst_n`` among them, still count from the ideal edge, so ``fdb_tband`` keeps 15,663 buffers on reset paths and ``fdb_rd`` 7,041 on the read channel, reset and macro pins. Timing the reset from the tree is a change of the interface budgets or the RTL and was not made.
   * - Four units laid out whole above 40,000 cells
     - ``fdb_xfm``, ``fdb_rev``, ``fdb_fwd`` and ``fdb_ctrl`` are the smallest units that synthesis lists, and their logic does not shrink with MAX_WIDTH or BAND.
