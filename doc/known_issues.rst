=============================
Farandole-DIBR known issues
=============================

1 Status
========

Every unit is built and passes its own testbench (``make test``). The
top-level tests run the whole block against the reference model at five
builds that span the parameter range, and a random regression runs on fixed
seeds. Each known failing test, missed target and weakness is listed below
with its reason. Per-strip poses are built in every unit that the
architecture document (section 7) names and are tested at the top level. A
listed failing test stays in the suite and is reported by it, and the figures
that section 2 gives for it do not fail the per-change suite.

No known data corruption or hang remains. A hang after frames whose output
rows are all unlit was found by reading the RTL and fixed (design review, row
M9). Every top-level test and random seed gives eye planes, counters, flags
and completion entries equal to the fixed-point model, the strip tests and
strip seeds included. This includes the listed failures, which miss a latency
figure on 64-pixel frames at BAND 32, or a latency or frame time figure with a
radial mesh at the ring's limit or a row range of ZROWS rows. The RTL of
this tree meets 2222 ps in synthesis at both builds, whole and unit by unit,
and in every unit layout of the layout build (``make synth``,
``make synth-units``, ``make pnr``), with the results in the README.

2 Missed targets and failing tests
==================================

The open items that miss a stated target are listed below. A known failure
is waived for the figures that its row gives and for nothing else, and its
eye planes, counters, flags and completion entries are checked as in every
other test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Eye-row latency on 64-pixel frames at BAND 32 (``test-top-narrow-latency``, known failure)
     - With the job pushed as its ISP frame starts, 64 × 128 frames at BAND 32 write their eye rows up to 60.70 row times after the matching reference row is ready, against 48 (93.0 while each read ID was held until its burst left the reorder buffer, and 92.78 on the RTL of release 1.0). Two changes were made for these frames. The read engine frees each ID at the RLAST beat of its burst and keeps up to 64 four-beat bursts in its reorder buffer, which brought their frame time under its target (1.019 × W × H, ``test-top-narrow-throughput``). The blenders and hole fillers start on their own eye's blend items, 1691 and 1695 cycles after the take, instead of the whole table bank at 2669. Together they brought BAND 8 to 38.51 row times (``test-top-narrow-latency8``) and random seed 201 to 41.62 (``test-top-random201``), and both now pass. BAND 32 did not move with the second change. At this width a row time is 70.4 cycles, so the 37 reference rows that eye row t waits for (through t + BAND + 5) take 37 of the 48 row times, and a read latency of up to 600 cycles is another 8.5. The remaining excess lies in the pipeline from the last of those rows to the write response, which was not traced again. Frames of 256 pixels meet the target at BAND 32 (``test-top-general``, 43.26 row times).
   * - Latency of wide row ranges at the foot of the frame (``test-top-mesh-zrows``, known failure)
     - Every output row whose reference rows reach past the last frame row waits for that row, so after it arrives the eye still walks every output row whose y_hi + BAND + 5 reaches H − 1, one per row time. With the mesh disabled that is BAND + 5 rows, and with a row range of R rows about R + BAND + 5 rows. At the default build (BAND 32) a slanted mesh of range ZROWS (36 rows) on 2048 × 128 frames writes its last rows 70.2 row times after reference row 127 is ready, against 48, while the pace rule rightly finds that it keeps pace. The latency rule of the interface document (section 6.4) holds only where about R + BAND + 5 stays under 48 row times at the foot of the frame (R up to about 11 rows at BAND 32 and 35 rows at BAND 8).
   * - Radial pre-distortion at the ring's limit (``test-top-mesh-radial-default``, ``test-top-mesh-radial-layout``, known failures)
     - A barrel-shaped radial mesh whose row range fills the ring does not keep pace with the forward path: the centres of the lower rows lag by up to the row range, so about a range's worth of output rows is still to be walked when the last reference row arrives, and the pace flag is raised by the rule of the interface document (section 6.2.3). The tests hold these meshes to the targets anyway. At the default build (2048 × 128) the last lit rows are written up to 87.0 row times after reference row 127 is ready, against 48, and the second of two frames takes 1.274 × W × H cycles with the ISP delivering at once, against 1.1. At the layout build (512 × 128) the latency is met (29.5 row times), but the second of two frames takes 1.120 × W × H cycles with the ISP delivering at once, against 1.1. The plan expected radial pre-distortion to keep pace where the mesh spans the view's rows; a mesh that keeps pace must have row ranges within the ring slack S, and such meshes (the minifying and offset meshes) meet both targets.

3 Weaknesses and limits
=======================

The items below do not miss a stated target but limit the block or its
verification.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Timing margin
     - Both whole builds of this tree meet 2222 ps in synthesis, the default build with +84.6 ps and the layout build with +88.3 ps (``make synth``, ``make synth SYN_BUILD=layout``), against +78.8 and +54.9 ps before per-strip poses. Two paths of the strip work missed the clock and were fixed in the RTL. The first layout-build synthesis of the generator with its strip ring missed by 112.8 ps, on the path from the head instruction's source fields through the register file's doubled macro address pins and the hazard check to the instruction queue, and the register file now reads its addresses from a copy of those fields of its own. The whole layout build then missed by 24.9 ps in the mesh seed unit of the reverse warpers, where one operand register fed the Booth encoder that synthesis shared between the two strip multipliers, and each multiplier now has a register of its own. The least unit slack is +49.3 ps, in the depth band at the layout build, whose worst path runs from the post-filter's word through the grant into a RAM wrapper's read enable (``make synth-units``).
   * - CI run above the hour aimed at on two cores, and above two hours beside other work
     - ``.ci/run`` took 99.1 minutes on two cores with per-strip poses (verification plan, section 11.1), inside the two-hour limit with 21 minutes to spare and above the hour aimed at (70.8 minutes before per-strip poses, 51.7 at release 1.1). The tests take 67.6 minutes, of which the two wrap tests need about 21 minutes of CPU, because two wraps of 14-bit rows need about 33,000 rows of 64-pixel frames at each build. The mutation campaign took 25.9 minutes, with the generator's group started last. Started next to the reverse warper's group, as it now is, the campaign alone took 23.7 minutes on two cores from an empty compiler cache (``make -j2 mutants-parallel``, with layouts running on the other cores). No test was removed or shortened to save time. Moving the long tests to ``make regress`` and naming each mutation row's fastest killing target was not yet measured on a quiet machine. A two-core run of that tree beside another CI run on the other six cores passed in 120.0 minutes (test 73.6, mutants 35.9), at the two-hour limit. A second two-core run of that tree, with layouts and tests on the other six cores, passed in 142.8 minutes (test 92.7, mutants 38.6), above the two-hour limit, and the tree with the reset and frame completion changes passed in 49.3 minutes on eight cores (verification plan, section 11.1). No quiet two-core run was made, so whether ``.ci/run`` keeps within two hours on two cores that do nothing else is not known.
   * - Routed reverse warper proved equal from the end of a reset only
     - The equivalence check of the routed ``fdb_rev`` needs more memory than the 23 GB of the machine it ran on. Compared from any power-up state, as every other unit is, its search was ended by the kernel at 13 to 19 GB in three runs, after which the checker found no relation between the registers of the two designs. Compared from the end of a reset held for two cycles (``PNR_EQUIV_RESET`` in ``pnr/pnr.mk``), it ran out of memory as well, and passed in 11 minutes once a swap file of 16 GB was added (``make pnr-layout-fdb_rev``). Its proof therefore assumes the reset that the interface requires, and a routed netlist that differs from the RTL only in a state that reset leaves unreachable would pass. The check from any power-up state was not tried with the swap file.
   * - Gaps in the proofs and mutants of the mesh
     - The ring and release proofs of ``make formal`` (tasks ``hold:ring`` and ``hold:release``) leave three gaps. The release proof drives the release unit from a model of the reverse warper's row unit, so that ``fdb_rev_row`` admits a row only after its release and reads only between lo_eff and y_top is checked in simulation only. The ring proof checks the data of reads that keep to the interface rule, and that the reverse warper keeps to it is checked by ``a_read_held`` in simulation. The mutation rows over the mesh (m036 to m047) include none in ``fdb_zring``, ``fdb_rd`` or ``fdb_median``, where the draw landed no line.
   * - Pace flag raised for every mesh whose ranges exceed the ring slack
     - The pace rule of the interface document (section 6.2.3) tests y_lo alone, so it must allow for the widest held range and flags meshes whose row ranges exceed S (7 rows at BAND 8, 24 at BAND 32), such as every radial mesh at the ring's limit. Such meshes can fall behind by about their range, and the flag is then correct, but a mesh with wide ranges that still keeps pace is flagged too.
   * - Latency target for lit rows only
     - An unlit output row needs no reference row and is walked after the rows above it at one output row per OUT_W cycles, so a mesh whose lower output rows are unlit ends its frame that many rows after its last lit row (``test-top-mesh-offset40-layout`` reports 52.5 row times for its unlit rows, which are not held to 48).
   * - Eye-row latency slightly above release 1.0 on narrow frames
     - A reverse warper reads the filtered depth ring, where release 1.0 took the post-filter's stream, and a cell that reaches the row still being written waits until the ring has written every column the cell can read. On 128-pixel frames this adds about 0.4 row times (random seed 104: 47.56 row times against 47.17 on the RTL of release 1.0, limit 48). At 256 pixels and wider the difference is under 0.05 row times.
   * - Late read error test tied to the burst order
     - ``test-top-mesh-lateerror`` fails CbCr row 35 of reference 1 in job 0 and requires that burst to be the job's last read burst, which holds for the read engine's order at seed 1 on the BAND 8 build. A change of the read engine's arbitration can make another burst the last, and the test then fails with a message that names the burst, so a new burst must be chosen from the harness's burst log.
   * - A read engine unit check that rests on a random draw
     - The mesh session of ``test-rd`` requires at least one failed knot burst, and the slave fails each knot burst at random with a chance of 30%. With 30 to 45 knot bursts a session draws none in fewer than 1 in 40,000 schedules, so a change of the read engine's timing alone can still fail the test in principle. At 10%, as before, a variant of the read engine that left one of the 64 order entries unused drew none at the default build with seed 1.
   * - Latency not checked for a reference delivered at once
     - The 48-row-time limit holds while the references deliver rows no faster than one per row time (interface document, section 6.4). Random seeds with a burst ISP report their latency without checking it.
   * - Registers above the 64-load limit
     - The rule of the architecture document, section 3.5, is met on the outputs of every unit, but inside the units some registers still drive more than 64 loads: the texture band's response selects (320 to 640), the reverse warper's footprint selects (160 to 320), the generator's bank select (about 4,450) and conversion operands (300 to 350), the job queue's read and write selects and its RAM wrapper's side select (2,100 to 4,500), the read engine's beat and texture valid (404 and 344), the evaluator's shift and code registers (65 to 280), the hole filler's frame selects (116 to 148) and reciprocal registers (68 to 138), the RAM wrapper's side select at the layout build (91 to 167), and the bank selects and FIFO pointers of several units (73 to 190). Each unit and the whole block meet 2222 ps with them (``make synth-unit``, ``make synth``). A lane-group copy of the texture band's selects made its layout-build synthesis −173.7 ps, so it was not kept.
   * - Frame time of three frames measured in a transient
     - ``test-top-backtoback`` reports the longer of the two frame intervals after the first frame, 1.0117 × W × H, where it reported 1.0067 before the blenders started on their blend items. The first frame now completes 346 cycles earlier, and the next two intervals are each about 90 cycles longer while the later stages settle behind the read engine. Three frames end before the intervals have settled, so the figure depends on how the first frame started as well as on the steady rate.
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
     - The proofs of ``make formal`` cover the z-test with forwarding, the depth band's grant bound and row window, the job and completion queues with refused-push counting and the held job input, the read engine's ID rules, retire order and the data of a watched beat (at 4 and 8 IDs, where an induction at the shipped 32 IDs had not finished after 35 minutes and was stopped), the texture band's footprints against a watched luma and CbCr word, and the write engine's bursts and packer lanes, the filtered depth ring's held rows and reads, the reverse warper's row releases, the strips of a held window at the default, layout and middle builds (``rev_strip``), and the strip ring's slot ownership, releases and offers (``ring:slots``). Burst addresses and lengths, the pairing of descriptors with beats inside the packer, frame done, the error outputs and ``o_eye_seq`` are covered by simulation only, as are the streams and depth FIFOs, the rest of the reverse warper and of the transform generator, the blender and the hole filler. The proof harnesses read internal register names of the units they wrap.
   * - Equivalence proofs treat unknown RTL values as free
     - The RTL reference of some units reports reads that can go out of range (the read engine's slot metadata selected by a stream index and the FIFO read pointer at depths that are not a power of two), so the equivalence checker runs with unknown reference values taken as free.
   * - Read engine unit test stricter than the interface on error pulses
     - The unit test releases a table bank as soon as its own consumers hold every beat of the job, which is earlier than the frame completes in the block. It requires each read error pulse to name a bank that still holds the failed burst's job, so a read engine that pulses after its consumers have taken the last beat of the job would fail the unit test, although the interface document (section 4.3) allows the pulse until the frame completes.
   * - Read engine unit test reads a signal inside the engine
     - The count of cycles with a full depth FIFO, and the texture ring session's check that the FIFOs filled, read ``dep_space`` of the read engine by its hierarchical name, so a rebuilt engine must keep that signal or the testbench does not compile.
   * - Gate-level top-level test checks no positions
     - The position monitor binds into the evaluators, which the flat netlist no longer has, so the gate-level scenes (``pnr-gate-general``, ``pnr-gate-band8``, ``pnr-gate-mesh``, ``pnr-gate-strip``) run with positions unchecked.
   * - Gate-level general scene dominated by band drops
     - The 256 × 256 general scene was posed for BAND 32, so at the layout build's BAND 8 about 62,000 forward pixels are band drops and POSE is flagged (``pnr-gate-general``). The model agrees and the completion flags are compared, but fewer pixels reach the z-test than at the RTL level. The general scene sized for BAND 8 (``pnr-gate-band8``) drops none and sends 252,202 pixels to the z-test.
   * - Hold buffers on paths from the block ports
     - Hold repair inserted 56,512 buffers in ``fdb_xfm``, 26,514 in ``fdb_tband`` and 20,654 in ``fdb_rev`` at release 1.0, because every unit input had its minimum delay counted from the ideal clock edge while the clock tree puts the unit's registers 245 to 666 ps later, and a 20 ps repair margin applied to every path. Unit inputs driven inside the block are now timed from the clock at the earliest register of their unit, the 20 ps apply as hold uncertainty at the register file clock pins only, and hold is repaired to 5 ps above met (``pnr/README.rst``, section 8). In ``make pnr`` on release 1.1 this left 2,868 buffers in ``fdb_xfm``, 1,864 in ``fdb_rev`` and 1,312 in ``fdb_fwd``. The block ports, ``i_rst_n`` among them, still count from the ideal edge, so ``fdb_tband`` kept 15,663 buffers on reset paths and ``fdb_rd`` 7,041 on the read channel, reset and macro pins. Timing the reset from the tree is a change of the interface budgets or the RTL and was not made. On the RTL of this tree hold repair inserted 28,917 buffers in ``fdb_xfm``, 19,505 in ``fdb_tband``, 6,172 in ``fdb_ctrl`` and 5,397 in ``fdb_rd`` (``make pnr-layout-<unit>``, ``pnr/README.rst``, section 7.1). Most chains in ``fdb_xfm`` end at the table bank registers and at the strip ring's pose offer and pose data registers, whose data come from the read engine's pose port. Why these paths need so much delay was not traced.
   * - Codes of two strips compared as they are
     - With per-strip poses the z-test and the median order the codes of two strips by the key {code, inverted tag}, although each code is an inverse depth in its own strip's camera frame (interface document, section 6.6.3). Across a strip boundary during fast motion two surfaces a few codes apart can be ordered by their codes rather than by their distance to the eye, about 4 codes at 0.5 m for a point 45° off axis under 5° of yaw across the readout. The effect has not been measured.
   * - Pose flag of a strip taken over the whole frame
     - A strip's displacement bound covers every row of the frame, as the frame bound of release 1.1 does, so a strip whose pose would exceed the band only on rows of other strips still raises POSE although its own rows drop nothing. CNT_BAND and the BAND_DROP flag count the real drops.
   * - First strip waits for its pose entries
     - With strips enabled the forward maps of a frame's first strip wait for their pose entries, which the read engine requests at the take, so a frame pushed as its ISP frame starts writes its first rows about one read latency later than with strips disabled. At STRIP_MIN the eye-row latency is 41.23 row times on 1024 × 256 frames at the default build and 29.03 on 128 × 256 frames at the layout build (``test-top-strip-latency-default``, ``-layout``). On 64-pixel frames at BAND 32 with strips, ``test-top-strip-same`` and ``-pose`` write rows up to 69 row times after their reference rows, where the same frames miss the target with strips disabled too (section 2, 60.82 row times); these two tests do not check latency.
   * - Eye-row latency of 256-pixel frames at the default build
     - The 256 × 512 yaw scene of the default build, with its strip keys removed, wrote eye rows 12 to 14 up to 49.06 row times after their reference rows were ready, against 48, with a paced ISP, and with strips at STRIP_MIN up to 53.59 row times (``test-top-strip-headturn-default``, which reports the figure and does not check it). The job without strips is a release 1.1 job at MAX_WIDTH 2048, where 256-pixel frames at MAX_WIDTH 256 meet the target (``test-top-general``).
   * - Eye-row latency of a mesh at the ring's limit on 128-pixel frames
     - The zrows mesh (row range ZROWS − 1, 11 rows) on the 128 × 128 yaw scene of the layout build, with its strip keys removed, wrote output row 64 of each eye 48.5 row times after its last reference row was ready, and every later row later still, up to 77.19 row times, with a paced ISP and planes equal to the model. The rule of section 2 for wide row ranges (R + BAND + 5 under 48 row times) predicts a pass here, so the eyes fall behind by more than the foot of the frame explains. It was run by hand with the harness and is not in the suite, so ``test-top-strip-zrows-layout`` does not check latency.
   * - Reverse positions of output rows that meet two strips
     - The position monitor does not see the tag of the code that a reverse evaluator maps, and it sees only the even strip's map input. For an output row that can read two strips it accepts that map when it equals the map of either strip, and compares each position with the nearer of the two double-path positions. A pixel that used the wrong strip's map passes this check where the two strips' positions lie close together, and the odd strip's map input is not checked. The eye planes are still compared exactly with the model, which selects the strip by the tag. The candidate strips are those of rows lo_eff − BAND − 1 to y_top + BAND + 1 (interface document, section 6.6.4). With strips enabled, an unlit row and a lit row that holds no rows have no strip, so their maps and positions are not checked. The harness report counts them as ``rows_without_strip`` and ``positions_without_strip``.
   * - Identity and shared-centre map checks use the job's poses
     - The position monitor's exact checks of identity maps and zero increments compare the job's reference and eye registers. A strip table whose poses differ from the job's for a job whose reference and eye coincide would be held to the job's relation. No test has such a job.
   * - Strip refusals pushed ahead of the first job only
     - ``--strip-refusals`` pushes its six broken jobs before the first job of the run, with the queue empty, so a refusal that meets a full queue or a take in the same cycle is not exercised at the top level.
   * - Second strip of a frame at STRIP_PIX_MIN
     - A frame's first strip is formed together with its frame part, and strip 1 starts only when that program ends, 2,707 + 2,333 = 5,040 cycles after the take (``make test-xfm``). With strips of 4,096 pixels at full speed the forward path can reach strip 1 from 4,765 cycles after the take, so it may wait up to about 280 cycles at that boundary. Two frames of eight such strips (128 × 256 at the layout build) take 1.0094 × W × H (``test-top-strip-throughput-layout``).
   * - Frame taken between two strips starts later
     - A job taken while the frame before it still has strips to form runs its frame part alone, and its first strip follows the strips of that frame. Its first forward maps are then valid at the earliest 502 + 540 cycles after the take, against 669 for a job taken on an idle generator. This happens only while the frame before waits for a slot or for its pose entries.
   * - First strip's maps two cycles behind release 1.1
     - A slot's valid bits pass the two write registers of the strip ring, so with strips disabled the forward maps of a frame's first strip are valid 669 cycles after the take and reverse maps 0 to 3 after 879, 968, 1,165 and 1,244, two cycles later than in release 1.1. The blend items follow at 1,717 and 1,719 (release 1.1: 1,691 and 1,695) and the bank at 2,707 (2,669), because the frame part computes the expansion directions and weight distances on its own (architecture document, section 7.6, ``make test-xfm``). The eye-row latency of ``test-top-random104``, ``-random106``, ``-random119``, ``-random408``, ``-random420``, ``-general`` and ``-identity`` is 47.56, 47.02, 47.19, 47.16, 46.29, 43.26 and 47.17 row times against 48, so seed 104 has 0.44 row times to spare.
   * - Generator register file and microcode table doubled
     - The generator keeps one set of 256 registers per bank (architecture document, section 7.6), so both copies of its register file are 512 × 64 bits, twice the macros of release 1.1, and its microcode table holds 5,356 words against 2,637. With its strip ring the whole default build grew from 875,847 to 1,015,403 cells and the layout build from 1,025,660 to 1,168,954 (``make synth``), about 115,000 of them in the ring, whose slots are flip-flops.
   * - Narrowest strips refused at the layout build
     - At STRIP_MIN (32 rows) a 64-pixel frame has strips of 2,048 pixels, below STRIP_PIX_MIN, so such a job must use STRIP_ROWS of 64 or more. Every other build under test accepts STRIP_MIN at every width.
   * - Later first row of a frame in the reverse warper
     - A frame's first output row is announced seven cycles after its header is taken, because the strips of its window are found first, so a frame start costs PROJ_ROW_SETUP + 9 cycles instead of PROJ_ROW_SETUP + 2 (architecture document, section 7.8). Between rows the strip steps run under the walk of the row before.
   * - Four units laid out whole above 40,000 cells
     - ``fdb_xfm``, ``fdb_rev``, ``fdb_fwd`` and ``fdb_ctrl`` are the smallest units that synthesis lists, and their logic does not shrink with MAX_WIDTH or BAND.
   * - Strip ring trusts the strip fields of the job
     - The ring takes ``strips``, ``strip_log2`` and ``height`` of a job as given and does not check that ``strips`` is max(1, ⌊H / STRIP_ROWS⌋). Only the control unit, which forms them at the push, guards them (``make test-ctrl``).
   * - History words saturate at 8191 code units
     - A history word holds q in whole code units up to 8191, so at DEPTH_BITS 12 a surface nearer the eye than near · far / (2 · (far − near)) mm saturates its word and fails any depth check of a smaller threshold (arithmetic and accuracy document, section 10.7). Temporal filling serves the whole depth range only with the far plane at least twice as far as the near plane.
   * - History bound at the job's reference poses
     - The history map's bound is taken over the eye depths of the reverse maps at the job's own reference poses (arithmetic and accuracy document, section 7.10). With per-strip poses a strip whose pose differs from the job's can give slightly larger depths, so a pixel can leave the history window without the history band flag.
   * - Model self-test of the strip pose flag at BAND 8 and 16
     - ``strip_pose_flag`` of ``make test-model`` fails when the model is built with ``MODEL_BAND=8`` or ``16``, also on the model of release 1.2, and passes at the default ``MODEL_BAND=32`` that CI runs. The cause was not traced.
   * - Generator unit test log keeps only its own lines
     - The Verilator builds of ``make test-xfm`` pass their output through a filter for lines that start with ``xfm:``, so the simulator's assertion messages are not in the log. A failing build still fails the target, but the cause must be found by running the test binary again.

4 Features not yet built
========================

The feature below is specified in the interface document and not yet built.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Temporal hole filling (interface document, section 6.7)
     - Specified and not yet built in the RTL, whose units are being built one by one, so the registers at 0x060 to 0x068 and 0x300 to 0x35C still return SLVERR and TEMPORAL.ENABLE has no effect. Bit 4 of IRQ_STATUS and IRQ_ENABLE, ERR_FLAGS bits 9 to 11 and DONE_INFO bits 24 to 27 read as zero.
