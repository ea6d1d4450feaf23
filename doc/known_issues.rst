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

2 Missed targets and failing tests
==================================

The open items that miss a stated target are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Timing of the whole block not closed in synthesis (``make synth``, both builds)
     - Synthesis of the whole default build (``make synth``, 785,265 cells) gives a worst setup slack of −182.2 ps at 2222 ps. Two paths remain: the control unit's event counters, cleared or written from the decoded CSR write address (−182 ps), and the reverse warper's row announcement into the evaluator's row registers, about 900 flops behind one net (−90 ps). The same announcement path of the forward warper was fixed by registering the announcement. At the layout build (``make synth SYN_BUILD=layout``, 891,030 cells) the worst slack is −195.7 ps on 23 endpoints: the generator's rounding step after the multiplier's last sum (−196 ps), the hole filler's narrow-run check from a line buffer macro's read (−82 ps), the same control unit counters (−47 ps) and the reverse warper's denominator multiply (−41 ps). Every unit meets the clock in its own synthesis (``make synth-unit``) at both builds, because the whole-block run optimizes less per path and leaves high fan-out nets unbuffered. The forward warper's ring check (−309 ps), the generator's multiplier, adder, conversion and compare, the control unit's job queue at the layout build (−1.7 ns) and the evaluator's and reverse warper's final adds were fixed in two rounds of RTL changes.
   * - Router DRC violations in four unit layouts (``make pnr``)
     - ``fdb_rd`` (277), ``fdb_dband`` (1,724), ``fdb_hfill`` (2,396) and ``fdb_tband`` (6,279) end with router DRC violations, so they have no routed timing. They are the units with many 128x64 register file macros, and the violations lie on M4 at the macro pins and the power shapes that the macros carry there. Macro halos of 2 and 6 um (``fdb_rd`` went from 1,183 to 277) and, on ``fdb_tband``, 10 um halos at 20% utilization (6,904) were tried. The other eight units route clean and meet 2222 ps at WC and BC.
   * - Layouts run on the RTL before the last timing changes
     - The unit layouts and their equivalence proofs were run on the RTL before the timing changes of the evaluator, reverse warper, blender, hole filler, control unit, write engine and transform generator were merged. ``make pnr`` has not been run end to end in one call on the current RTL.
   * - Y-PSNR margin missed on random seed 109 (``test-top-random109``, listed as a known failure)
     - At BAND 8, frame 64 × 114, eye 1 is 0.107 dB below the double-precision path, with the RTL equal to the fixed-point model. The gap comes from a 23-pixel hole in row 0 (x 41 to 63) that the fixed-point path fills with 585 and the double path with 423, because the two paths pick a different background border.

3 Weaknesses and limits
=======================

The items below do not miss a stated target but limit the block or its
verification.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Eye-row latency below MAX_WIDTH 256 with the job pushed at frame start not measured
     - The forward path starts 680 cycles after the take, but the reverse path waits for the whole table bank, 2911 cycles. At a frame width of 64 that is about 45 row times, so narrow frames at BAND 8 may exceed 48 row times. The random seeds use widths down to 64 but do not check latency.
   * - Reverse warpers start one row past the end of a 2048-row frame
     - At frame height 2048 all four reverse evaluators announce one extra row, numbered 0 and still holding the finished frame's map, about one row time after row 2047. It produces no position, sample or counter and costs one row time per frame (``test-top-layout-tall``, seen through the position monitor). It looks like a row count that wraps at 2^11.
   * - Small poses at full width
     - The general and multiframe scenes of the 512, 1024 and 2048-wide builds scale each pose until every row shift is at most 0.7 × BAND, which leaves 10% to 28% of the nominal ±10° and ±40 mm. Large rotations at these widths are covered by the band-edge scene only. The random band seeds at BAND 8 are scaled to 9% to 17% for the same reason.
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
     - The z-test with forwarding, the depth band's grant bound and row window, the job and completion queues with refused-push counting, and the read engine's retire order are proved at small sizes (``make formal``). The reorder buffer's data, the streams and depth FIFOs, the texture band, the reverse warper, the blender, the hole filler and the write engine are covered by simulation only. The proof harnesses read internal register names of the units they wrap. The job queue proof assumes that the lower half of a pushed job is held for the cycle after the push, which the control unit's staging registers do and the queue's own assertion checks in simulation, but no proof covers.
   * - Synthesis leaves nets to many macro pins unbuffered
     - A net from one register to many register file macro pins was left unbuffered (353 fF on an INVx1). The job queue avoids it by splitting each job over two RAMs of about 33 macro columns each. A wider wrapper instance would meet it again.
   * - Equivalence proofs treat unknown RTL values as free
     - The RTL reference of some units reports reads that can go out of range (the read engine's slot metadata selected by a stream index and the FIFO read pointer at depths that are not a power of two), so the equivalence checker runs with unknown reference values taken as free.
   * - Gate-level top-level test checks samples only
     - The position monitor binds into the evaluators, which the flat netlist no longer has, so ``pnr-gate-general`` runs with positions and latency unchecked.
   * - Three units laid out whole above 40,000 cells
     - ``fdb_xfm``, ``fdb_rev`` and ``fdb_fwd`` are the smallest units that synthesis lists, and their logic does not shrink with MAX_WIDTH or BAND.
   * - CI time near or above the half-hour aim
     - Measured on an 8-core machine: ``make -j8 lint test elab`` 11.9 min, ``make formal`` 1.4 min and ``make -j8 coverage`` 6.8 min. The mutation campaign's forward warper rows take about three minutes each, because each rebuilds the unit test's eight Verilator builds, and run one after another took about 40 minutes. The campaign now runs them in groups of four side by side, which should bring it to about 15 minutes, but the grouped campaign has not been timed as a whole.
