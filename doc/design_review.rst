============================
Farandole-DIBR design review
============================

1 Scope
=======

The plan of the block was reviewed before design work by reviewers who had no
part in it and worked only from the requirements and the plan. Each fault was
shown with a concrete case worked through the plan step by step. A second
reading of the revised plan added three cases on frame bookkeeping, and the
random top-level regression found one on reset. Later changes for timing,
layout and latency were reviewed the same way, and the cases they raised are
rows L1 to L9. The mesh output grid was reviewed before its design by a
reviewer who had no part in its plan, and its cases are rows M1 to M5. Rows
M6 to M8 were found in its tests, and M9 by reading the RTL while the running
row widths were derived.
Per-strip poses were reviewed the same way before their design, and their
cases are rows P1 to P4. The tests named for these rows pass
(verification plan, section 12).
The table below records each fault, its severity, the change made and the
test or run that covers it.

2 Findings
==========

The findings and their resolution are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Warped depth re-encoded as an eye-frame code overflowed the code range. With the eye 40 mm ahead of the reference and a surface at 200 mm the eye code 5140 clamps to 4095 and the reverse position is 33 pixels off. Rounding alone cost 0.39 pixel at 8 bits, and clamped surfaces tied in the z-test.
     - High
     - The depth band stores the reference code unchanged. The reverse map is exactly affine in that code with a full increment matrix, and the blender's eye inverse depth is derived from it in the reverse warper.
     - Position check of the reverse evaluator against the double-precision model at the near plane with the eye 40 mm ahead and to the side, DEPTH_BITS 8 and 12 (``test-xfm``, ``test-model``), and the position monitor on all eight evaluators in every ``test-top-*`` test
   * - R2
     - The z-test write-back register held a row's last word after the row was declared final. With an identity pose the post-filter read 16 zeros from the last source row, and the late write put phantom near codes into the next frame's row.
     - High
     - The register is written back at the end of every source row, and a row is final only when all its writes have reached the band.
     - Forward warper and band unit test with a row ending on a merged word and a slot reused across frames (``test-fwd``); ``test-top-identity``, and ``test-top-posechange``, whose second frame starts after an idle gap
   * - R3
     - Chroma footprints reach one CbCr row beyond the luma window. At BAND 32, eye row 100 sampling v = 132.25 needs CbCr row 67, whose luma rows 134 and 135 were not yet fetched, so its slot still held an old row.
     - Medium
     - Separate luma and CbCr windows gate fetches, slot release and the window check. Eye row t waits for reference rows through t + BAND + 5 in all.
     - Reverse warper unit test with displacements of exactly BAND rows downward and late rows (``test-rev``); ``test-top-bandedge`` and ``test-top-bandedge8`` compare chroma exactly
   * - R4
     - The displacement bound taken at the four corners missed the largest displacement, which lay inside a side column. With a pitch of 0.8° and 10 mm vertical translation the corners gave 28.9 rows against a true maximum of 40.8, and pixels were dropped with no pose flag.
     - Medium
     - The bound also evaluates the stationary point of v′ − v down each side column at both extreme codes.
     - Generator unit test of the bound against a brute-force scan of the double-precision mapping (``test-xfm``); pose flag and drop counter compared with the model in ``test-top-bandedge`` and ``test-top-bandedge8``
   * - R5
     - An identity pose was not returned bit for bit: a foreground sample from the other reference landed on a background pixel and won the depth-threshold rule.
     - Medium
     - A reference with weight exactly one is taken wherever it is valid, and two references both at zero distance get one half each.
     - Blender unit test with weights 1024, 0 and 512 (``test-blend``); identity scene in the model (``test-model``) and at the top level (``test-top-identity``)
   * - R6
     - The row-ready check went wrong when the streams of one reference were in different frames. The luma stream moved to frame n + 1 row 0 while depth was still in frame n, and passed the ready test against frame n's row count.
     - High
     - Each stream compares against the ISP frame named in its own job (see S1), with frame-start and row-done pulses per reference.
     - Read engine unit test with late ISP rows and back-to-back frames of different sizes (``test-rd``); queued pose change with late rows (``test-top-posechange``)
   * - R7
     - A reset of the block alone in mid-frame left the row count out of step with the ISP for every later frame, and a read response issued before the reset could match an ID reused after it.
     - Medium
     - Row pulses before the first frame start after reset are ignored. The AXI side must be reset with the block or be quiescent, as the interface document states.
     - Control unit test of row pulses before the first frame start and of an access in the first cycle after reset (``test-ctrl``); reset in mid-traffic followed by three frames checked exactly (``test-top-reset``)
   * - R8
     - A narrow-hole limit of 7 is more than a window nine pixels wide can bracket, so some pixels of the run saw only a foreground border.
     - Low
     - The narrow-hole limit is at most 4, and wide runs use a table of their borders.
     - Hole filler unit test with runs of 4 and 5 pixels bordered by foreground on one side (``test-hfill``)
   * - R9
     - With a texture ring of 3 × BAND rows, BAND 8 leaves one CbCr row of slack, so at width 256 every row waits a full read latency.
     - Medium
     - The texture ring holds max(3 × BAND, 2 × BAND + 16) luma rows.
     - Frame time with back-to-back jobs at the MAX_WIDTH 256, BAND 8 build, 128 × 128 frames and reads of 200 to 600 cycles (``test-top-backtoback``, 1.008 × W × H)
   * - R10
     - With the chroma windows, the eye-row latency estimate at width 256 rises to about 43 of 48 row times. With the job pushed as its ISP frame starts, the 2872 cycles from take to valid bank came on top and gave 50.5 row times.
     - Low
     - The generator computes the forward maps first and publishes them with a valid bit of their own 680 cycles after the take. The read engine starts at the take and the forward warpers at the forward maps, and only the reverse path waits for the whole bank.
     - Latency at MAX_WIDTH 256, BAND 32, reads of 200 to 600 cycles and 30% write backpressure: 43.1 row times with the job pushed 3500 cycles ahead (``test-top-generalahead``) and with the job pushed as its ISP frame starts (``test-top-general``)
   * - S1
     - Matching jobs to ISP frames by count lets the block read unwritten rows. If software misses ISP frame 10, job 10 names the buffers of ISP frame 11, and when frame 11 starts every row of job 10 counts as ready. A reset between the two references' frame starts offsets one reference by a frame.
     - High
     - Each job names the ISP frame it reads for each reference (ISP_FRAME), rows are gated on that number, and both ISP frame counts are readable (ISP0, ISP1).
     - Read engine unit test with explicit ISP frame numbers and late rows (``test-rd``); control unit test of the ISP counters (``test-ctrl``); late ISP frames at the top level (``test-top-posechange``)
   * - S2
     - Sticky error flags blame the wrong frame when frames overlap. A read error in row 5 of frame n + 1 sets the flag while frame n drains, software discards the good frame n and clears the flag, and the corrupted frame n + 1 is accepted.
     - Medium
     - Flags are collected per table bank, and at frame done they are copied with the job sequence number into a completion queue entry (DONE_INFO) held until software pops it.
     - Control unit test with an error tagged to the next frame's bank before the current frame completes (``test-ctrl``); read errors in the first rows of the second frame while the first drains, with each completion entry checked (``test-top-readerrornext``)
   * - S3
     - The eye row counters do not say which frame they count. A counter that restarts at a new frame makes a lagging compositor wait a whole frame, and one that holds the old height lets a compositor that moved on read unwritten rows.
     - Medium
     - Each eye has a job sequence number beside its row count, on the ports and in the same register word, and both change in the same cycle.
     - Write engine unit test of the counter and sequence across back-to-back frames (``test-wr``)
   * - S4
     - A register that the reset sets keeps its random start state until the first clock edge in reset. The texture band's write valid then wrote a random address in reset, which at BAND 32 lies past the end of the 96-row ring in a quarter of start states.
     - Low
     - The texture band's RAM write enables also take the reset, as its read enables do.
     - Random top-level seeds 101 and 104, whose start states hit it (``test-top-random101``, ``test-top-random104``)
   * - L1
     - A 2048-row frame's next-row check compared the row plus one with the height on 11 bits. After row 2047 the sum wrapped to 0, so every reverse evaluator announced a row 0 that still held the finished frame's map.
     - Low
     - The evaluator compares the row with the frame's last row, and an assertion counts each frame's announcements against its height.
     - Reverse warper unit test with a 64 × 2048 frame (``test-rev``, assertion ``a_row_in_frame``); the harness checks that every evaluator announces each row of every frame once (``test-top-layout-tall``)
   * - L2
     - With a valid bit per reverse map, a reverse warper could start while its inverse-depth constants and g were still being written, because those stores followed the map's last entry in the microcode.
     - Medium
     - Each map's publish step issues after its entries, its constants and g. The blend items of each eye (weights and expansion directions) are published the same way, after their last store, and the blender and hole filler of an eye start on them. Frame done and the bank release still wait for the whole-bank valid, because the bounds and the pose flag are written last.
     - Assertions in the generator (``a_reverse_stored_before_publish``, ``a_reverse_whole``, ``a_reverse_g``, ``a_reverse_hold``, ``a_blend_final``, ``a_blend_once``), in the blender (``a_bank_held``) and in ``fdb_top`` (``a_reverse_held``, ``a_reverse_before_bank``); the generator testbench copies each map and blend item when it is published and compares it with the bank at bank valid (``test-xfm``), and the write engine test completes banks late (``test-wr``)
   * - L3
     - Loading the evaluator's map entries one cycle after the row announcement, to cut the announcement's fan-out, took a map that had changed in that cycle.
     - High
     - The map is registered every cycle, and the announced row's entries are loaded from that register by copies of the announcement.
     - Evaluator unit test, which changes the map in the announcement cycle (``test-fwd``, proj builds)
   * - L4
     - The router could not reach the 128x64 register file pins that lie in line with the macro's M4 power shapes, which end 0.024 um from the pins where 0.072 um is needed. Every unit that used the macro kept router DRC violations.
     - High
     - The RAM wrapper no longer maps to the 128x64 macro and picks, among the 64x64 and 32x46 register files, the one with the least floor area including halos.
     - ``make pnr-layout-fdb_rd``, ``-fdb_dband``, ``-fdb_tband`` and ``-fdb_hfill``, each with no router DRC violation
   * - L5
     - The texture band serves a CbCr footprint from two RAM halves chosen by row parity, but only the luma footprint had an assertion that its two rows differ in parity.
     - Low
     - An assertion on the CbCr rows was added beside the luma one.
     - Assertion ``a_crows`` in every test that builds the texture band; the texture band proof assumes it (``make formal``)
   * - L6
     - On 64-pixel frames a frame takes 1.33 × W × H cycles and the eye rows miss 48 row times. A trace of the stage handoffs later showed 2 cycles of turnaround per row after the read engine, not the 21 first estimated, and the read engine's ID retirement in grant order as the limit: 32 IDs cover only 128 beats of four-beat bursts.
     - Medium
     - The read engine frees each ID at the RLAST beat of its burst and retires bursts from a 64-entry order table, so 64 four-beat bursts can be in its reorder buffer, and the blenders and hole fillers start on their own eye's blend items instead of the whole table bank. The frame time is met (1.019 × W × H) and the eye rows meet 48 row times at BAND 8 (38.07). At BAND 32 they still miss (60.82 row times, known issue).
     - ``test-top-narrow-throughput``, ``test-top-narrow-latency8``, ``test-top-random201``, the read engine unit test's reordered sessions (``test-rd``) and its proof (``make formal``), and ``test-top-narrow-latency`` listed as a known failure
   * - L7
     - Random seeds 109 and 201 missed the Y-PSNR margin (by 0.007 and 0.105 dB). The forward target pixel was rounded from the 8-bit position, which is itself rounded, so a source within 1/512 px below a half-pixel boundary landed one pixel over in the fixed-point path only. A wide hole at the frame edge then started one pixel apart in the two paths and copied a different border.
     - Low
     - The target pixel is rounded once from the evaluator's product, with the guard bit that the rounding of u drops (accuracy document, section 5.3). Target pixels that differ from the double path fell from 1,945 to 14 of 541,545 sources in the model self-test.
     - Model self-tests ``half_pixel_tie`` and ``target_pixels`` (``test-model``), the half-pixel session of the forward warper test (``test-fwd``), ``test-top-random109`` and ``test-top-random201``
   * - L8
     - The reverse warper's word register fed the read address of every texture bank of its reader through the band's own address arithmetic, 27 macro select registers and many macro pins, which misses 2222 ps at the layout build (−523 ps in the texture band alone, −607 ps in the whole block).
     - Medium
     - The reverse warper forms each bank's enable and address in its last stage and registers them once per bank, so each register drives one bank. The texture latency is unchanged.
     - ``make synth-unit UNIT=fdb_tband SYN_BUILD=layout``; assertions ``a_lren``, ``a_cren``, ``a_laddr`` and ``a_caddr`` (``test-rev``); properties ``p_luma_addr`` and ``p_chroma_addr`` (``make formal``)
   * - L9
     - Running row numbers were 32 bits and wrapped after about 6.5 hours at 2048 rows and 90 frames per second, and no test came near the wrap, so a comparison that was not modular in the rings, releases or read gating would have failed only in the field.
     - Medium
     - Running rows and releases are 14 bits, CbCr rows 13 and knot rows 3, each the width that its largest distance needs (architecture document, section 3.9), and every comparison is a difference at that width with a range assertion on it.
     - ``test-top-wrap8`` (narrow build, jobs with and without a mesh, reset in mid-frame between two wraps) and ``test-top-wrap-default``; the range assertions in every test
   * - M1
     - Rows were released only after an output row. With the mesh p = (X, Y + 40), output row 0 needs ring row 40, but the post-filter can write only rows 0 to 35 until row 0 is released, so row 0 is never admitted. A centred inset p = (X + 512, Y + 512) blocks the texture band the same way.
     - High
     - When the reverse warper takes an output row's range it moves its ring and texture releases to the row's clamped y_lo, before admission and for a frame's first row too.
     - ``test-top-mesh-offset40-default``, ``test-top-mesh-offset40-layout``, ``test-top-mesh-offset512-default`` and ``test-top-mesh-offset512-layout``; a range of exactly ZROWS rows (``test-top-mesh-zrows``); properties ``p_held_kept`` and ``p_watched_held`` (``make formal``)
   * - M2
     - Ranges were not clamped to the eye view. A radial mesh at k = 0.03 gives output row 2047 a y_lo of 2078, which is row 30 of the next frame, and the next frame's post-filter overwrites rows 0 to 29 that its own first lit output rows still need.
     - High
     - Every range is clamped to rows 0 to H − 1 before any report, admission or flag test, rows wholly outside are unlit, and a frame's end releases only its own rows.
     - Radial mesh with unlit rows at top and bottom over three back-to-back frames, planes equal to the model (``test-top-mesh-frames``); ``test-top-mesh-radial`` and ``test-top-mesh-radial8``; properties ``p_in_frame`` and ``p_idle_held`` (``make formal``)
   * - M3
     - Texture admission was not capped at the rows the ring holds, so at BAND 32 any range of 62 rows or more could never be admitted. A panel rolled 2° spans 71 rows per output row and hangs.
     - High
     - Admission and the window check stop at y_top = min(y_hi, lo_eff + ZROWS − 1), and TEX_ROWS exceeds the widest window by at least 10 rows at every BAND.
     - Rolled mesh whose range exceeds the ring at BAND 32 and BAND 8, which completes with mesh drops and flag equal to the model (``test-top-mesh-rolled32``, ``test-top-mesh-rolled8``); a range of ZROWS + 1 rows (``test-top-mesh-zrows1``)
   * - M4
     - A magnifying mesh on one eye throttles the shared forward path. With eye 0 at p = c + 0.8 (X − c) and eye 1 without a mesh, the frame takes about 1.17 × W × H cycles and eye 1's latency is about 340 row times.
     - Medium
     - The frame time and latency targets hold for meshes that keep pace with the forward path. A mesh that falls behind raises the pace status flag, runs correctly and has its frame time reported.
     - Guard-band mesh on one eye, equal to the model with the pace flag raised and the frame time reported (``test-top-mesh-guard``); frame time of the radial and minifying meshes (``test-top-mesh-radial-default``, ``test-top-mesh-radial-layout``, ``test-top-mesh-minify-default``, ``test-top-mesh-minify-layout``)
   * - M5
     - Latency was counted from y_hi(Y), but the hole filler waits for output row Y + 2. With a separable 16× minification row Y waits for luma row 16Y + 67, at least 61 row times after row 16Y.
     - Medium
     - Latency is counted from reference row min(H − 1, max(y_hi(Y), y_hi(Y + 1) − 1, y_hi(Y + 2) − 2)), which is row Y with the mesh disabled.
     - Latency with a separable minifying mesh (``test-top-mesh-minify-default``, ``test-top-mesh-minify-layout``, ``test-top-mesh-minify16``) and with the radial mesh (``test-top-mesh-radial-default``, ``test-top-mesh-radial-layout``)
   * - M6
     - The latency rule counted an unlit row from reference row 0. With p = (X, Y + 40) on 128 rows, output rows 88 to 127 are unlit and were counted from row 0, although they are written after the lit rows above them, so a correct run reported 143 row times.
     - Low
     - Output rows are written in order, so row Y is counted from the largest reference row that any row S ≤ Y needs, and the target applies to lit rows, because an unlit row needs no reference row and is walked at one output row per OUT_W cycles after the rows above it (interface document, section 6.4). With the mesh disabled this is still row Y.
     - ``test-top-mesh-offset40-layout``, ``test-top-mesh-radial-layout`` (unlit rows at the bottom)
   * - M7
     - A barrel-shaped radial pre-distortion at the ring's limit does not keep pace. The row centres of the lower half lag the forward path by up to the row range, so about a range's worth of output rows is left when the last reference row arrives. At 2048 × 128 on the default build the last lit rows are written 87.0 row times after that row.
     - Medium
     - None. The pace rule flags these meshes, the planes stay equal to the model, and the miss is listed as a known issue.
     - ``test-top-mesh-radial-default`` and ``test-top-mesh-radial-layout``, listed as known failures
   * - M8
     - The latency rule cannot hold for wide row ranges at the foot of the frame. After the last reference row arrives the eye still walks every output row whose y_hi + BAND + 5 reaches H − 1, about R + BAND + 5 rows for a range of R rows. A slanted mesh of range ZROWS at BAND 32 writes its last rows 70.2 row times after reference row 127.
     - Medium
     - None. The miss is listed as a known issue with the range for which the rule holds.
     - ``test-top-mesh-zrows``, listed as a known failure
   * - M9
     - A frame whose output rows are all unlit needs no reference row, so the write engine completed it and released its bank while the read engine and the forward warpers still waited for the frame's ISP rows. With two such jobs queued ahead of two ordinary ones and the ISP 100,000 cycles late, jobs 2 and 3 were loaded into both banks before the first reference row, the forward path waited for jobs 0 and 1 for ever, and the run stopped at the watchdog with two of four frames done.
     - Hang
     - Every read stream and post-filter reports its count of finished frames, and the write engine completes a frame and releases its bank only once every count has passed it (architecture document, section 3.4). An assertion in the top level checks each release against the counts.
     - ``test-top-mesh-unlit``
   * - P1
     - The reverse warper took its strips from the texture window round(y_lo) to round(y_hi), which the rows it holds do not bound. A mesh read error zeroes knot row 32 of an identity mesh at the default build with STRIP_ROWS 128, so output row 1000 gets the range 744 to 1000 while the release is already at 992. Its window meets strips 5 to 8, strip 5 was reloaded long before, and the warper waits for it forever. At the layout build a range of rows 60 to 100 meets strips 1, 2 and 3, of which 1 and 3 share a parity, so codes take the wrong pose.
     - Hang
     - The strips of an output row come from the source rows of the rows it holds, lo_eff − BAND − 1 to y_top + BAND + 1 clamped to the frame. That is at most ZROWS + 2 · BAND + 2 rows and so at most two consecutive strips, and a row that holds no rows waits for none (interface document, section 6.6.4).
     - Proof ``p_strip_pair`` at the default, layout and middle builds (``make formal``), assertion ``a_strip_pair`` and strip frames with rolled and offset meshes in ``make test-rev``. ``test-top-strip-mesherror-default``, ``test-top-strip-knotback-default``, ``test-top-strip-zrows-layout``, ``test-top-strip-rolled-layout`` and ``test-top-strip-back-layout``, with positions and planes equal to the model
   * - P2
     - No strip was released at a frame's end. Eye 1 with the mesh p = (X, Y − 1100) on 2048 rows ends its frame holding strip 7, strips 8 to 10 fill the other slots, strip 11 never loads and the frame never completes. Two crop meshes with OUT_H 1024 stop the forward path at row 1408 the same way.
     - Hang
     - Slots are released by the texture need of the reverse warpers, which moves to the frame's end when a warper finishes its frame, so every strip of a frame is released once both eyes have finished it (architecture document, section 7.3).
     - Assertion ``a_need_end`` and the end-of-run release check of ``make test-rev``. ``test-top-strip-offset-layout`` and ``test-top-strip-crop-layout``, three frames back to back, completing equal to the model
   * - P3
     - The tag was the parity of the running strip number, so the tie between equal codes of two strips depended on the jobs before and on resets. A job run after a job of 16 strips and after one of 15 strips keeps the codes of different strips in the same pixel and gives different planes.
     - High
     - The tag is the parity of the strip's index within its frame, with strip 0 even in every frame. Running strip numbers only address slots.
     - ``make test-fwd`` checks equal codes of two strips in one target pixel in both arrival orders against its own model of the key. ``test-top-strip-tie`` and ``test-top-strip-tie-reset``, with planes equal to the model after jobs of 16 and of 15 strips and after a reset
   * - P4
     - The z-test compares codes of two strips as if they came from one pose. With 5° of yaw across the readout, a point 45° off axis at 0.5 m changes its code by about 4 between neighbouring strips, so two surfaces that close can be ordered wrongly at a strip boundary.
     - Low
     - None in the order. The specification states that the z-test and the median order by the key {code, inverted tag}, and the nearest-wins invariant, the model and the proofs are stated on that key (interface document, section 6.6.3). The weakness is listed as a known issue.
     - The z-test proof on the key (``make formal``). ``test-top-strip-headturn-default``, ``test-top-strip-headturn-layout``, ``test-top-strip-pitch-layout`` and ``test-top-strip-combined-layout``, which report the Y-PSNR against the true view with and without strip poses
