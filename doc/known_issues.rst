=============================
Farandole-DIBR known issues
=============================

1 Status
========

Every unit is built and passes its own testbench (``make test``). The
top-level tests run the whole block against the reference model. Each known
failing test, missed target, unbuilt feature and weakness is listed below with
its reason. A listed failing test stays in the suite and is reported by it,
and it does not fail the per-change suite.

2 Open items
============

The open items are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Eye-row latency with a job pushed as its ISP frame starts (``test-top-general``, listed as a known failure)
     - The transform generator needs 2872 cycles from taking a job to a valid table bank. When the job is pushed in the same cycle as its ISP frame starts, the first 27 eye rows at MAX_WIDTH 256 and BAND 32 are written up to 50.5 row times after their reference rows became ready, against a limit of 48. With the job pushed 3500 cycles ahead (``test-top-generalahead``) the worst row takes 43.1 row times. At MAX_WIDTH 2048 the generator time is 1.3 row times.
   * - No place and route
     - ``make pnr`` does not exist yet. No layout, routed-netlist equivalence or gate-level test has been run.
   * - Timing not closed
     - After two rounds of pipelining, unit synthesis at 2222 ps and the default build (``make synth-unit``) still shows these worst setup slacks on the synthesized netlist before buffering: ``fdb_xfm`` −52 ps (the binary64 multiplier's last add and rounding increment, and the table conversion), −106 ps at the layout build; ``fdb_fwd`` −135 ps (the ring check from ``i_clr_rows`` into the evaluator's row start); ``fdb_proj`` −47 ps and ``fdb_rev`` −28 ps (final adds of the 64-bit code multiply and of the reciprocal's 50-bit multiply). At the layout build the control unit's job queue, tiled from register-file macros, reads in −1.7 ns. The synthesis tool's layout-aware estimate meets the clock on all of these except ``fdb_xfm`` and ``fdb_proj`` (−5 ps). Synthesis of the whole default build (``make synth``, 750,966 cells) gives a worst slack of −309 ps on the same ring check, from the post-filter's cleared-row count into the forward warper's row wait.
   * - Coverage target fails on cover points and is not in CI
     - ``make coverage`` measures 98.8% of RTL lines and 97.3% of branches against the 90% target, but 14 of the 27 cover points of the test plan are not yet counted by any test: a source row ending on a merged word, a refused post-filter read winning after its wait, the four read engine events (32 slots in use, out-of-order completion, read errors on depth and on texture counted apart), CbCr window drops, hole-filler run lengths 1 to 4, edge runs and whole invalid rows counted apart, the blender's weight cases and depth test, and simultaneous AW, W and B backpressure. Verilator also does not count an ``if`` arm that ends in ``return`` inside a function, which leaves a few reachable lines unmeasured.
   * - MAX_WIDTH must be a power of two
     - The depth band splits its address into slot and word fields, so MAX_WIDTH 256, 512, 1024 and 2048 are the supported builds.
   * - Identity pose exact only for an orthogonal register rotation
     - A rotation matrix that is not exactly orthogonal in Q2.30 gives map entries a few units off the identity, well under 1/1000 pixel.
   * - Hole filler storage above the plan's budget
     - The two hole fillers hold about 0.22 MB of line buffers and run tables at MAX_WIDTH 2048, against about 0.1 MB planned for all line buffers.
   * - Reverse warper unit test covers reference 0 only
     - Reference 1 uses the same RTL and is exercised only at the top level.
   * - Double-precision path computes luma only
     - Only Y-PSNR needs it.
   * - No scene produces reverse window drops
     - Window drops are covered by the reverse warper's unit test, not by a top-level scene.
   * - Equivalent mutant waived, not proved
     - Row m027 of the mutation table (``<`` to ``<=`` in a select of the post-filter's median where both arms are equal when the operands are) survives, because the fault cannot change the result. It is waived with that reason. The proof path with eqy did not finish on a whole unit, so no survivor is proved equivalent by a tool.
   * - Mutant m013 survives, waived as a test gap
     - The fault inverts the depth band's wait counter, so a post-filter read refused many times in a row is never forced through. The first campaign run caught it with the bounded-wait assertion, but after the post-filter's row start moved two cycles later the forward warper's unit test no longer refuses one bank for more than four cycles in a row. A directed test of a long refusal streak (for example a map that sends a row down one column) is needed. Until then the row is waived, the second of the two waivers allowed.
   * - Proof of the z-test covers the band word and forwarding only
     - ``make formal`` proves the z-test with forwarding by k-induction at small widths. The post-filter's clear, the ring order of the depth band and the logic ahead of the z-test are covered by simulation only.
