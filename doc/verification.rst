================================
Farandole-DIBR verification plan
================================

1 Approach
==========

The block has one transaction-level reference model, written in C++ from the
specification by engineers who do not read the RTL. It has a bit-exact
fixed-point path, against which the eye planes, counters and flags are
compared exactly, and a double-precision path of the same algorithm, against
which the mapped positions and the Y-PSNR are judged. Scenes come from a NumPy
ray caster of planes, boxes and slanted surfaces, which gives both reference
views with depth and the true eye views. Where the model and the RTL disagree,
the specification decides which one is fixed.

A C++ harness runs the top level under Verilator, which also measures line
and branch coverage, and can be built for the team simulator
(``TOP_SIM=team``). The hardest units
(transform generator, forward warper with depth band, read engine, reverse
warper with texture band, hole filler, mesh unit) also have testbenches of their own,
whose expected values come from independent implementations of the
specification written in the testbench.

The make targets below run the checks. ``make lint test elab`` is the
per-change suite, which CI runs, and ``make regress`` adds the long runs that
every release must also pass (section 11.3).

.. list-table::
   :header-rows: 1

   * - Target
     - Content
   * - ``lint``
     - Verilator -Wall and slang on each shipped build, waivers in ``rtl/lint/waivers.vlt`` with reasons, and the register header against the register map of the interface document (``lint-regs``)
   * - ``elab``
     - Structural checks of each shipped build by the synthesis tool: no latch, combinational loop, undriven or multiply driven net
   * - ``test``
     - Every unit test and the top-level tests that section 11.3 does not list
   * - ``regress``
     - The top-level tests of section 11.3, ``measure-full`` and ``mutants-equiv``
   * - ``test-<unit>``
     - One unit's testbench (ctrl, xfm, xring, rd, fwd, rev, wr, blend, hfill, mesh, zring, model)
   * - ``test-top-<name>``
     - One top-level test (general, generalahead, identity, rotation, bandedge, bandedge8, readerror, readerrornext, posechange, reset, backtoback, window, window8, the mesh tests of section 2.3, the wrap tests of section 2.4, the reset tests of section 4, the tests of section 10 and the strip tests of section 12)
   * - ``test-top-resetwait``
     - The nine tests of section 4 that reset the block while an AXI valid waits for its ready
   * - ``test-top-random``
     - The random seeds of section 2.1, each also runnable alone as ``test-top-random<seed>``
   * - ``measure-full``
     - Frame time and eye-row latency on full 2048 × 2048 frames at the default build, run by ``make regress``
   * - ``mutants``
     - The mutation campaign of section 8
   * - ``mutants-equiv``
     - Equivalence proofs of the survivors named in the mutation table, without their tests
   * - ``formal``
     - The proofs of section 9 and their properties in simulation

2 Top-level harness
===================

The harness contains the following models and checks.

.. list-table::
   :header-rows: 1

   * - Component
     - Behaviour
   * - AXI memory model
     - Read latency uniform from 200 to 600 cycles per burst, responses reordered across IDs, random RVALID gaps, error responses on chosen bursts, a fixed latency on chosen read bursts, 30% random backpressure on AWREADY, WREADY and BVALID, write errors on chosen bursts, and ARREADY, AWREADY or WREADY held low from a chosen handshake on. A second read port for the history streams has its own latency, reordering and random source, and returns the data that an address held before any write whose response has not been sent (``make test-top-axi-mem``). No top-level test drives it yet
   * - Protocol checks
     - Stable payload while valid waits, ARSIZE and AWSIZE 5, INCR, length and 256-byte boundary, WLAST placement, ID range, at most 32 reads outstanding
   * - Reset checks
     - Every AXI valid and ready of both masters and the register slave, and ``o_irq``, low in every cycle with ``i_rst_n`` low, the first included, sampled after the model is evaluated with the reset low and before the clock edge. ``o_frame_done`` low and the eye row counters at 0xFFFF and 0 from the second reset cycle on
   * - Register driver
     - AXI4-Lite with random valid and ready delays, programs and pushes jobs, reads status, counters and completion entries
   * - ISP model
     - Frame-start and row-done pulses per reference, paced, all at once, or late
   * - Scoreboard
     - Eye planes, counters and flags compared exactly with the fixed-point model
   * - Position monitor
     - Bound into every projective evaluator, compares each mapped position with the double-precision path, and requires each evaluator to announce every row of every frame exactly once
   * - Invariant checks
     - Each reference byte read once per frame and never before its row is ready, each eye byte written once per frame, nothing written outside the eye planes, and no frame done before the RLAST handshake of every read burst that it issued
   * - Watchdog
     - Fails a run that makes no progress for a set number of cycles

The harness reports a missed eye-row latency or frame time target (section 3)
apart from its other checks. A run whose only failures are such misses ends
with status 3 and names each missed figure, and a run with any other error
ends with status 1. The tests listed as known failures (known issues,
section 2) are named in the make variable ``TOP_KNOWN_FAIL`` together with
the figures they miss. Such a test passes the suite with status 0, reported
as a pass, or with status 3 where it misses only its listed figures, reported
as a known failure with their values. Any other status or missed figure fails
it, and the make checks that follow its run, on the report and the model's
counters, apply to it as to every other test. ``test-top-known-planted`` runs
the case of ``narrow-latency`` with the first eye byte written inverted in its
lowest bit in the memory model, and requires this rule to fail the run with
the sample mismatch.

2.1 Random seeds
----------------

``make test-top-random`` runs the top level on a fixed list of seeds. Each
seed draws its whole case from one generator (``dv/scenes/random_scene.py``):
a ray-cast scene of a back wall, a sloping floor, one to three boxes and up to
two slanted panels, one to four queued jobs with a new scene and pose each, a
frame size, the expansion width and narrow-hole limit of each job, and the bus
and ISP settings. Every camera of a job, references and eyes alike, gets its
own rotation within ±10° about each axis and translation within ±40 mm along
each. The seed also sets the harness random source and the random start state.

A seed marked band keeps each job inside the band. The drawn rotations and
translations of the job are scaled down together, in steps of 0.9, until the
vertical displacement over a 9 × 9 grid of the frame at the nearest and
farthest depth is at most BAND − 1.5 rows. A seed marked beyond keeps the full
draw and is redrawn until 0.5% to 50% of the warped source pixels land beyond
the band, and the test fails unless the model then reports band drops and the
pose flag for one of its jobs.

A seed marked edge puts wide holes against the frame edges. Its scene is a back
wall and four near panels at 1.02 to 1.3 times the near plane, and its poses
are scaled into the band as for a band seed. Both references stay near the rig
centre, while eye 0 is moved left and up and eye 1 right and down. Each eye
has a post beside its side edge and a bar beside its top or bottom edge, each
standing off the edge by 50% to 95% of its own parallax, so the background
around it is hidden from both references. Eye 0 then has holes that start at
x = 0 and end at the post, a foreground border, and holes along the top rows
above the bar. Eye 1 has the same at the right edge and the bottom rows. The
ray caster finds the eye pixels whose surface point neither reference sees, and
a job is redrawn unless eye 0 has five such pixels from x = 0 in some row and
five in a row along row 0, and eye 1 the same at the right edge and in the last
row.

A seed marked strip enables strips in every job. It keeps the job's poses
within two thirds of BAND − 1.5 rows and draws from a random stream of its
own, so the draws of the other seeds are unchanged. STRIP_ROWS is the smallest
power of two from STRIP_MIN that gives strips of at least STRIP_PIX_MIN
pixels, or twice it. The frame has two or three strips and a last strip of up
to a quarter of STRIP_ROWS more. Each job draws a head motion of section 12.1
(yaw, pitch, shift or combined) and a scale, which are applied to the job's
reference poses at the middle row of every strip and shrunk in steps of 0.9
until every strip keeps within BAND − 1.5 rows and the pose range.

Every seed is checked like the other top-level tests: eye planes, counters,
flags and completion entries against the fixed-point model, every mapped
position against the double path, the Y-PSNR margin of each eye and the byte
invariants. The read latency range is drawn inside 200 to 600 cycles, with
responses reordered as in every test, and the write backpressure from 0% to 30%.
The ISP model paces rows at one row time or delivers a frame at once (burst).
The width is MAX_WIDTH with a probability of one third and
otherwise a multiple of 64 below it, and the height is even, from 32 to 128.
Edge seeds use a width of 64 or 128, an even height from 40 to 80 and one or
two jobs.
Build b32d12 is MAX_WIDTH 256, BAND 32 and DEPTH_BITS 12, and b8d8 is
MAX_WIDTH 256, BAND 8 and DEPTH_BITS 8. The seeds from 201 run at the default
and layout builds of section 10. They were picked from the generator's draws
alone, before any run, for a paced ISP and at most about 300,000 pixels per
case.

Every seed measures the eye-row latency. The 48-row-time target of section 3
is checked on each job whose ISP delivers one row per row time. A burst ISP
makes a whole frame ready at once, and because the block writes about one row
per row time, the latency of row t then grows with t whatever the design. For
those jobs the latency is reported and not checked.

The seeds are listed below.

.. list-table::
   :header-rows: 1

   * - Seed
     - Build
     - Kind
     - Frame
     - Jobs
     - Read latency (cycles)
     - Write stall
     - ISP
   * - 101
     - b32d12
     - band
     - 192 × 66
     - 1
     - 230 to 557
     - 16%
     - burst
   * - 102
     - b32d12
     - band
     - 256 × 84
     - 3
     - 236 to 522
     - 2%
     - burst
   * - 103
     - b32d12
     - band
     - 256 × 38
     - 1
     - 352 to 517
     - 16%
     - burst
   * - 104
     - b32d12
     - band
     - 128 × 98
     - 2
     - 389 to 564
     - 8%
     - paced
   * - 105
     - b32d12
     - band
     - 192 × 128
     - 3
     - 336 to 438
     - 8%
     - paced
   * - 106
     - b32d12
     - band
     - 128 × 34
     - 1
     - 304 to 441
     - 26%
     - paced
   * - 107
     - b8d8
     - band
     - 192 × 78
     - 4
     - 267 to 280
     - 30%
     - paced
   * - 108
     - b8d8
     - band
     - 192 × 92
     - 1
     - 363 to 586
     - 19%
     - burst
   * - 109
     - b8d8
     - band
     - 64 × 114
     - 2
     - 208 to 504
     - 6%
     - burst
   * - 110
     - b8d8
     - band
     - 128 × 82
     - 1
     - 382 to 433
     - 29%
     - paced
   * - 111
     - b32d12
     - beyond
     - 256 × 102
     - 1
     - 279 to 482
     - 6%
     - burst
   * - 112
     - b8d8
     - beyond
     - 256 × 106
     - 4
     - 280 to 351
     - 13%
     - burst
   * - 113
     - b32d12
     - beyond
     - 256 × 106
     - 1
     - 246 to 564
     - 1%
     - burst
   * - 114
     - b8d8
     - edge
     - 64 × 56
     - 2
     - 288 to 327
     - 27%
     - burst
   * - 115
     - b8d8
     - edge
     - 128 × 60
     - 2
     - 220 to 313
     - 26%
     - paced
   * - 116
     - b8d8
     - edge
     - 64 × 80
     - 2
     - 224 to 434
     - 13%
     - burst
   * - 117
     - b32d12
     - edge
     - 128 × 74
     - 1
     - 333 to 334
     - 6%
     - burst
   * - 118
     - b32d12
     - edge
     - 64 × 74
     - 1
     - 265 to 478
     - 28%
     - burst
   * - 119
     - b32d12
     - edge
     - 128 × 62
     - 1
     - 306 to 582
     - 5%
     - paced
   * - 201
     - layout
     - band
     - 64 × 84
     - 4
     - 320 to 571
     - 4%
     - paced
   * - 204
     - default
     - band
     - 1792 × 110
     - 1
     - 400 to 455
     - 16%
     - paced
   * - 212
     - layout
     - beyond
     - 384 × 60
     - 2
     - 369 to 418
     - 28%
     - paced
   * - 214
     - default
     - beyond
     - 2048 × 68
     - 2
     - 219 to 464
     - 15%
     - paced
   * - 408
     - b8d8
     - strip
     - 64 × 134
     - 4
     - 396 to 438
     - 7%
     - paced
   * - 409
     - b8d8
     - strip
     - 256 × 130
     - 2
     - 249 to 445
     - 20%
     - paced
   * - 414
     - layout
     - strip
     - 192 × 110
     - 1
     - 219 to 463
     - 15%
     - paced
   * - 420
     - layout
     - strip
     - 64 × 208
     - 4
     - 322 to 390
     - 10%
     - paced

2.2 Window drops
----------------

``test-top-window`` (BAND 32) and ``test-top-window8`` (BAND 8) give the eyes
focal lengths of 0.4 and 0.5 times that of the references, so one eye row spans
two or more reference rows. Where the displacement reaches BAND the forward
warp keeps some source pixels of an eye pixel and drops the others, and the
reverse footprint of the kept code then falls outside the luma window. The
test fails unless the model counts window drops. CNT_WIN and the WIN_DROP bits
of ERR_FLAGS and DONE_INFO are compared with the model like every other
counter and flag.

2.3 Mesh output grid
--------------------

The mesh tests (``dv/top/mesh.mk``) render a scene whose eye views are seen
through a mesh. The ray caster gives the true view at p(X, Y), interpolated
in double precision from the same knots that the block reads, and black where
round(p) lies outside the eye view. The harness writes OUT_SIZE, MESH and the
mesh planes only for jobs whose case file names them, so every case without a
mesh keeps the register sequence of release 1.0. It places the knots in the
memory model at the mesh stride, checks that every knot byte is read exactly
once per frame with the mesh enabled and never with it disabled, compares the
eye planes of OUT_W × OUT_H exactly with the model, compares CNT_MESH,
MESH_STATUS, ERR_FLAGS.MESH and DONE_INFO bits 22 and 23 with the model's
counters, checks reverse positions against the double path at p(X, Y), and
measures latency by the rule of the interface document (section 6.4) from its
own fixed-point row ranges, which it also compares with the model's. Frame
time and latency are reported for every job and checked for jobs that keep
pace and follow no job of the run that fell behind, unless the test asks for
the targets regardless (the radial tests at the ring's limit).

The tests are listed below. Each compares the eye planes, counters and flags
exactly with the model and checks positions and the Y-PSNR margin.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Mesh and purpose
   * - mesh-off
     - b32d12
     - Mesh disabled with OUT_SIZE and mesh planes that an enabled push would refuse. The model must give the planes of the same case without mesh registers
   * - mesh-identity
     - b32d12
     - Identity mesh. Planes must equal those of the same case with the mesh disabled
   * - mesh-radial, mesh-radial8
     - b32d12, b8d8
     - Radial pre-distortion filling the ring, with unlit rows at top and bottom. At b32d12 the ISP starts late and the knots must be read before any reference row
   * - mesh-radial-default, mesh-radial-layout
     - default, layout
     - Radial at the ring's limit, frame time and latency (review row M5)
   * - mesh-frames
     - b32d12
     - Three radial frames back to back (review row M2)
   * - mesh-pincushion
     - b32d12
     - Pincushion pre-distortion
   * - mesh-minify-default, mesh-minify-layout
     - default, layout
     - Separable minification to half the size, frame time and latency (M5)
   * - mesh-minify16
     - b32d12
     - Vertical 16× minification (M5)
   * - mesh-offset40-default, -layout, mesh-offset512-default, -layout
     - default, layout
     - p = (X, Y + 40), and a centred inset at Y + 512 (M1)
   * - mesh-zrows, mesh-zrows1
     - default, layout
     - Row ranges of exactly ZROWS and ZROWS + 1 rows
   * - mesh-rolled32, mesh-rolled8
     - b32d12, b8d8
     - A rolled mesh whose range exceeds the ring (M3), mesh flag and drops required
   * - mesh-back
     - b32d12
     - A mesh that goes back above released rows, mesh flag and drops required
   * - mesh-partial
     - b32d12
     - A mesh partly outside the eye view, outside pixels required
   * - mesh-apart
     - b8d8
     - Eye meshes 64 rows apart, beyond the ring
   * - mesh-guard
     - b8d8
     - Guard-band mesh magnifying eye 0 only, pace flag of eye 0 only, frame time reported (M4)
   * - mesh-unlit
     - b32d12
     - Two jobs whose meshes put every output pixel of both eyes outside the view, ahead of two ordinary jobs, all queued, with the ISP started 100,000 cycles late (M9)
   * - mesh-readerror
     - b32d12
     - Error responses on two mesh bursts and one reference burst, against the model run on zeroed knots
   * - mesh-lateerror
     - b8d8
     - Three 64 × 72 jobs, the first with output rows 0 to 32 lit and the rest unlit, so its reverse warpers hold the last texture rows until the frame ends. Its last read burst, CbCr row 35 of reference 1, fails with a latency of 2,000 cycles. The harness fails unless that burst is the job's last read burst, and logs its AR and RLAST cycles and the frame's completion against them. DONE_INFO must show RD_ERR for job 0 and none for job 2, which takes the same bank
   * - mesh-change
     - b32d12
     - Radial, disabled, minifying and partly outside jobs queued while the previous frame drains, later frames delivered late
   * - mesh-reset
     - b8d8
     - Reset in mid-frame with the mesh on and a register access in the first cycle after it
   * - random301 to random306
     - b32d12, b8d8
     - Seeds that draw mesh kind and output size from a random stream of their own

The mesh unit has a testbench of its own (``make test-mesh``, default and
layout builds and a run in the team simulator), which plays the read engine
and both reverse warpers with random backpressure and checks every header,
seed, mesh flag and pace event against a reference written from the
interface document, including a reset in mid-frame and its rate at full
speed. The filtered depth ring has a unit test of its own (``make test-zring``,
four builds) with random stalls and releases against a ring model.

The read engine unit test (``make test-rd``, default, small and layout
builds and a run in the team simulator) drives the engine from a slave model with reads of
200 to 600 cycles. Each session returns its bursts in one order: in issue
order, fully reversed in batches, interleaved beat by beat across IDs, or with
row-end and knot bursts ahead of full bursts issued earlier. Further sessions
add error responses on one or several beats of reordered bursts, and long
ARREADY stalls and RVALID gaps. Every texture, depth and knot beat must reach
its destination once, in row order, with the memory contents (zeros for a
failed burst) and only after every beat of its burst has arrived. The slave
fails an ARID reused before the RLAST of its burst and more than 32 IDs in
flight. A monitor checks the address rules of the interface document
(section 2.3) and stable fields while ARVALID waits, and each error pulse must
come once per failed burst and name the bank that still holds the burst's
job. A stream's frame count may pass a job only once every burst of the job
in its plane has had its RLAST handshake, and every count must equal the
number of jobs at the end of each session. In one session the last luma burst
of a job fails on its RLAST beat 2,000 cycles after its address, and the luma
stream must not count that job before the burst is delivered and its error
pulse has named the job's bank in an earlier cycle. Every session logs its peak number of IDs in flight and of bursts in
flight, counted from the address handshake to the last beat at the
destination.

Seven sessions add pose tables. Their jobs mix strips enabled and disabled,
with NS from 1 to NS_MAX = MAX_HEIGHT / STRIP_MIN (16 at the default build, 32
at the small build and 64 at the layout build, whose MESH_ROWS of 8 gives the
smallest STRIP_MIN). The testbench lists every pose burst of a session from
the interface document (reference 0 then reference 1 per group of four
entries, job after job), and each pose address must match the next burst of
that list in address, length and order. Each pose beat must match the next
beat of the list in reference, entry and beat, with the memory contents when
its burst did not fail and with the error flag set on every beat of a burst
that did. The generator stand-in frees complete entries at 1% to 100% of
cycles, and the entries of pose bursts accepted and not yet freed must never
exceed POSE_BUF_ENTRIES per reference. The responses come at random, fully
reversed, short bursts first or interleaved. One session resets the engine
with pose bursts outstanding and entries held, and two measure throughput with
both tables at NS_MAX, counting pose beats with the others. While the pose
stream can issue, no more than eight grants may go to other streams before it.
The session with slow frees fails if the pose buffer is never filled, the
sessions with a pose error rate of their own fail if no pose burst fails, and
every session checks that the pose stream's frame count equals the number of
jobs at its end. The bank model releases a job only once the pose stream has
passed its frame, as the top level does.

2.4 Wrap of the running numbers
-------------------------------

The rows of the rings, the releases of the reverse warpers and the knot rows
of the mesh units carry running numbers that continue across frames, and
every comparison of them must be modular. A comparison that is not fails only
after the numbers wrap. The wrap tests (``dv/top/wrap.mk``) therefore repeat
one small case until each number has passed its wrap. Make reads the widths
as the plain integer literals of ROW_BITS (luma rows and releases, 14 bits)
and KNOT_ROW_BITS (knot rows, 3 bits) in ``rtl/common/fdb_pkg.sv``, and a
missing or unparsable literal fails the test. The harness takes the jobs of
the case in turn until the rows of the frames reach twice 2^ROW_BITS and the
knot rows of the mesh frames twice 2^KNOT_ROW_BITS, and adds eight frames
(256 rows) beyond. The CbCr rows (CROW_BITS, 13 bits) advance half as fast
and wrap with the luma rows. Each repeat of the case is moved to addresses of
its own, and every frame is compared with the model, with the byte maps,
position checks and Y-PSNR margin of any other test.

Where a test resets the block, one wrap and the margin are passed before the
reset, which comes while eye 0 of the next frame has written some but not all
of its rows. The plan then starts again from its first job and must pass the
wrap once more, and the harness fails a run whose frames fall short of a wrap
in either phase. The ISP delivers one row every 88 cycles, which is slower
than the block, so it is in mid-frame at the reset. Its remaining row pulses
come before the first frame start after the reset and must be ignored
(interface document, section 5), and the test fails unless there are some. A
register access is made in the first cycle after the reset, and every frame
after it must equal the model's frame for its job. The counters and
ERR_FLAGS are compared with the model at the end of the run, so they cover
the frames after the reset, and the flags of every frame are compared through
its DONE_INFO entry.

The tests and their runs are listed below. The CPU times are of ``make
test-top-wrap8`` and ``make test-top-wrap-default`` on a machine of eight
cores shared with other builds, and they include the build of the harness.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Case
     - Reset
     - Frames compared
     - Cycles
     - CPU (min)
   * - wrap8
     - b8d8
     - Jobs of 64 × 32 that alternate an identity mesh and the mesh disabled, on the poses of the multiframe scene, ISP at 88 cycles a row. The knot rows wrap as well
     - In mid-frame between the wraps
     - 1,041
     - 2,940,290
     - 14.6
   * - wrap-default
     - default
     - The three poses of the multiframe scene, 64 × 32, every reference row ready at once
     - None
     - 1,032
     - 2,992,463
     - 14.6

A row width above 14 bits, or a knot row width above 10 bits, would take too
long to wrap. A test then runs six frames without a wrap, with the reset in
frame 3, and says so.

3 Targets
=========

The customer's targets and where each is measured are listed below.

.. list-table::
   :header-rows: 1

   * - Target
     - Measurement
   * - Mapped positions within 1/32 pixel of the double-precision model at every pixel
     - Position monitor on all eight evaluators, every mapped pixel of every top-level test, including the full-pose scene at the default and layout builds (section 10) and the beyond seeds; evaluator unit test on random maps; model self-test over random poses within ±10° and ±40 mm
   * - Mapped positions within 1/32 pixel with per-strip poses
     - Model self-tests (``make test-model``): random strip poses within ±10° and ±40 mm against each strip's double-precision geometry (``strip_positions_1_32``), and every mapped pixel of the four rolling-shutter scenes (``strips_*``). No RTL test yet
   * - Y-PSNR no more than 0.1 dB below the double-precision model's
     - Harness, per eye, against the ray caster's true view; model self-test on the general scene and on the four rolling-shutter scenes
   * - A fast head turn corrected with its strip poses is measurably closer to the true view than with the job's pose alone
     - Model self-test ``strip_yaw_correction`` on the yaw turn of 8° across the readout (256 × 512, four strips of 128 rows): double-path Y-PSNR of 30.70 and 30.84 dB per eye with the strip poses and 16.89 and 16.86 dB with the job's pose alone, at least 1 dB apart required
   * - Frame time within the limit of the interface document (section 6.1)
     - Harness, largest interval between consecutive frame-done pulses with back-to-back jobs, every reference row ready at the start, reads of 200 to 600 cycles reordered and 30% write backpressure, at MAX_WIDTH 256, 512 and 2048, on 64-pixel frames at MAX_WIDTH 256, and with the radial mesh at the ring's limit and the minifying mesh at the default and layout builds (section 2.3)
   * - Each eye row within 48 row times of its reference row becoming ready
     - Harness, per eye row, from the later of the row-done pulse of the matching reference row and the push of its job to the eye row counter passing it, with the ISP delivering one row every 1.1 × W cycles, at MAX_WIDTH 256, 512, 1024 and 2048, at MAX_WIDTH 256 and BAND 32 with the job pushed as its ISP frame starts and 3500 cycles ahead, on 64-pixel frames at BAND 8 and 32 with the job pushed as its ISP frame starts, in every random seed with a paced ISP, and for the mesh tests of section 2.3 by the rule of the interface document (section 6.4)

4 Corner cases
==============

Every corner case of the requirements has a directed test.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - Identity pose returns the input bit for bit
     - Identity scene (eye 0 equal to reference 0, reference 1 40 mm away, a box edge in view): model self-test and ``test-top-identity``
   * - Pure rotation makes the mapping depth-independent
     - Generator unit test (zero increments exactly), rotation scene in the model and ``test-top-rotation``
   * - Displacements of exactly 32 and 33 rows
     - Band-edge scene with shifts of BAND and BAND + 1 rows in every build under test (``test-top-bandedge``, ``test-top-bandedge8`` and the band-edge tests of section 10) and the generator unit test
   * - A row of entirely invalid depth
     - Invalid-row scene at the top level (``test-top-readerror``), hole filler unit test with whole invalid rows including the first
   * - A pose change queued while the previous frame drains, with reference rows late
     - ``test-top-posechange``: the second job is pushed while the first drains and its ISP rows arrive late
   * - Reset of the block in mid-traffic and an access in the first cycle after reset
     - Every unit test with handshakes, ``test-top-reset``, and ``test-top-wrap8`` between two wraps of the running numbers (section 2.4)
   * - No port accepts a transfer while the block is in reset
     - Nine tests, ``test-top-reset-CHwait8`` at b8d8 and ``test-top-reset-CHwait-default`` and ``-layout`` at those builds, for CH = ar, aw and w (``make test-top-resetwait``). The slave holds ARREADY low after the 20th read burst, AWREADY after the 4th write burst or WREADY after the 24th write beat, and once the master's valid has waited two cycles the block is reset for three cycles. The reset checks of section 2 apply from the first of them, and the run then repeats both 128 × 32 jobs of the multiframe scene against the model

5 Invariants
============

The three invariants of the block are checked as follows.

.. list-table::
   :header-rows: 1

   * - Invariant
     - Check
   * - Each target pixel's depth is the nearest of all source pixels that map there, whatever their order
     - Forward warper unit test against a reference z-buffer with random and adversarial orders; model self-test of order independence; a proof of the z-test with forwarding at small widths (``make formal``, not yet in the per-change suite). With strips the invariant holds on the key {code, inverted tag}, and the model self-test ``strip_equal_codes`` keeps the even strip of equal codes in raster, reversed and shuffled order
   * - Every reference pixel fetched once and every eye pixel written once per frame
     - Byte maps in the harness memory model; read engine and write engine unit tests
   * - Nothing outside the band is written
     - Assertions in the forward warper on the band row range, and the band-edge tests

6 Cover points
==============

The cover points below must each be hit by the suite.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Where
   * - Back-to-back z-test hits on one band word, merged in the write-back register
     - Forward warper
   * - Forwarding of a pending write to a read in flight of the same word
     - Forward warper
   * - A source row ending on a merged word
     - Forward warper
   * - Post-filter read refused by the forward warper and winning after the bounded wait
     - Depth band
   * - All 32 read IDs or all 64 reorder entries in use
     - Read engine
   * - Read responses completing out of order
     - Read engine
   * - Read error on depth and on texture
     - Read engine
   * - Read responses in issue order, fully reversed, and interleaved beat by beat across IDs
     - Read engine unit test
   * - The RLAST of a row-end burst ahead of a full burst issued earlier
     - Read engine unit test
   * - Error responses on several beats of reordered bursts, on depth, texture and knot bursts
     - Read engine unit test
   * - ARREADY stalls and RVALID gaps of 300 cycles or more
     - Read engine unit test
   * - Footprints clamped at each frame edge, window drops in luma and in CbCr
     - Reverse warper
   * - Narrow runs of 1 to 4, wide runs, edge runs, whole invalid rows
     - Hole filler
   * - Blend with weight 1024, 512, 0 and general, depth test taken both ways
     - Blender
   * - Write backpressure on AW, W and B at once
     - Write engine
   * - Read error on a mesh burst
     - Read engine
   * - Read error on a pose burst, and the pose stream waiting for buffer credits
     - Read engine
   * - Pose tables of 1 to NS_MAX entries, with entries freed slowly and at once, in every response order
     - Read engine unit test
   * - Outside pixel, mesh drop
     - Reverse warper
   * - Output rows whose window meets two strips, codes of both tags, a warper waiting for the reverse maps of a strip
     - Reverse warper
   * - A row range at the ring's limit, pace event, a mesh job whose output is smaller than the frame
     - Mesh unit
   * - Push to a full queue, push in the cycle of a take, W1C colliding with a new cause, completion queue overflow
     - Control

7 Review findings
=================

Every review finding has its covering test named in the design review
document.

8 Mutation campaign
===================

Thirty one-line faults are drawn once with ``shuf`` over the units' RTL, half
in control logic, each with an operator from a fixed list. The table
``dv/mutants/mutants.tsv`` holds the old and new text of each line and the unit
test target expected to catch it, which is one build of a unit test or its
team simulator run. These are deliberate test bugs, applied only to a copy of
the tree. ``make mutants`` runs each against its target, and a survivor
fails the target unless it is proved equivalent or waived with a reason (at
most two waivers).

A second draw of twelve rows (m036 to m047) covers the lines that the mesh
added or changed after release 1.0 in the mesh unit, the filtered depth ring,
the reverse warper's pixel, release and row logic, the read engine, the
control unit and the median filter. It has a seed line of its own, and the
forward projection, transform and back end were left out. The draw put no row
in the ring, the read engine or the median filter. Each row was run by
``make mutants`` with its row ids in ``MUTANTS_FLAGS``, and the outcomes are
listed below with the wall time of each row's test on one core of a loaded
machine.

.. list-table::
   :header-rows: 1

   * - Row
     - Block
     - Target
     - Outcome
     - Time (s)
   * - m036
     - Mesh check idle term
     - ``test-mesh-sim``
     - Survived, proved equivalent by ``mutants-equiv-mesh-idle``
     - 3 + 37
   * - m037
     - Reverse warper row header
     - ``rev-small``
     - Killed (ring read of a row not held)
     - 260
   * - m038
     - Mesh knot loader
     - ``test-mesh-sim``
     - Killed (knot beat outside a frame)
     - 5
   * - m039
     - Mesh knot loader
     - ``test-mesh-sim``
     - Killed (knot beat outside a frame)
     - 4
   * - m040
     - Reverse warper row walk
     - ``rev-small``
     - Killed (seed and row announcement out of order)
     - 142
   * - m041
     - Mesh pass control
     - ``test-mesh-sim``
     - Killed (stall check)
     - 2
   * - m042
     - Reverse warper row walk
     - ``rev-small``
     - Survived, also at ``rev-default``, waived (reset value never read)
     - 156
   * - m043
     - Reverse warper releases
     - ``rev-small``
     - Killed (pixel checks)
     - 160
   * - m044
     - Control unit plane checks
     - ``test-ctrl-sim``
     - Killed (queue check)
     - 3
   * - m045
     - Control unit plane checks
     - ``test-ctrl-sim``
     - Killed (queue check)
     - 4
   * - m046
     - Reverse warper pixel stage
     - ``rev-small``
     - Killed (pixel order)
     - 105
   * - m047
     - Reverse warper pixel stage
     - ``rev-small``
     - Killed (ring read of a row not held)
     - 109

The new rows add one group of ``test-mesh-sim`` to ``mutants-parallel`` and
join the existing groups of ``rev-small`` and ``test-ctrl-sim``, so that the
ten ``rev-small`` rows run in one group after one unchanged run. The proof of
m036 takes about 40 s.

A third draw of twelve rows (m048 to m059) covers the lines that per-strip
poses added or changed after release 1.1 in the transform generator with its
strip ring and strip logic, the read engine with its pose stream, the forward
warper and projection, the reverse warper's row walk and queue, and the
control unit's stage. It has a seed line of its own and was narrowed with
one ``--file`` option of ``draw.py`` per file and ``--since`` on the release
1.1 commit. The strip ring belongs to the ``xfm`` test under the
naming rule of the draw, whose testbench contains the ring. The draw put eight
rows in the generator and its ring, three in the read engine and one in the
projection, and none in the strip logic, the pose stream, the reverse warper
or the control unit. The rows were run by ``make mutants`` with their ids in
``MUTANTS_FLAGS``, and the outcomes are listed below with the wall time of
each row's test on a loaded machine (and of its proof after the plus sign).

.. list-table::
   :header-rows: 1

   * - Row
     - Block
     - Target
     - Outcome
     - Time (s)
   * - m048
     - Read engine burst grant
     - ``test-rd-sim``
     - Killed (order table overflow)
     - 4
   * - m049
     - Generator item end
     - ``test-xfm``
     - Killed in ``test-xfm-d12``
     - 37
   * - m050
     - Generator first-word read address
     - ``test-xfm``
     - Survived, proved equivalent by ``mutants-equiv-rtl``
     - 36 + 162
   * - m051
     - Generator job take
     - ``test-xfm``
     - Survived (83 s), killed once the testbench checks the take
     - 36
   * - m052
     - Read engine row-end tag
     - ``test-rd-sim``
     - Killed (luma row count)
     - 2
   * - m053
     - Strip ring pose write
     - ``test-xfm``
     - Killed in ``test-xfm-d12``
     - 38
   * - m054
     - Projection row load
     - ``fwd-proj-small``
     - Killed (projection checks)
     - 59
   * - m055
     - Read engine output select
     - ``test-rd-sim``
     - Killed (cycle watchdog)
     - 4
   * - m056
     - Strip ring slot write
     - ``test-xfm``
     - Killed in ``test-xfm-d12``
     - 37
   * - m057
     - Strip ring slot end row
     - ``test-xfm``
     - Survived (85 s), killed once the testbench checks slot holding
     - 37
   * - m058
     - Strip ring write data copies
     - ``test-xfm``
     - Survived, proved equivalent by ``mutants-equiv-rtl``
     - 88 + 43
   * - m059
     - Generator pose event bank
     - ``test-xfm``
     - Killed in ``test-xfm-d12``
     - 33

Rows m051 and m057 exposed two checks that the generator's testbench lacked.
Under m051 the generator reads the valid bit of the other bank before a take
for half of the sequence numbers, so it holds a job back while the frame
before it is valid. The testbench now asserts that a job is taken only into a
bank that is not valid, and that an idle generator with a waiting job whose
bank is free either takes it or starts a strip in the same cycle. Under m057
the ring frees a strip's slot once the strip is formed, before the warpers
have passed its last row. The testbench now checks, every cycle, that each
checked strip stays in its slot until its release rows are driven. The
unchanged tree passes every build of ``test-xfm`` with these checks, and
``test-xfm-d12`` kills both rows.

Rows m050 and m058 widen a value that its assignment truncates again, so
they cannot change the design. Both were proved by ``mutants-equiv-rtl``, and
``dv/mutants/README.rst`` lists the proofs. With the rows of this draw, the
table holds 52 rows, of which 46 are killed, four are proved equivalent
(m027, m036, m050, m058) and two are waived (m034, m042).

The seven killed rows of the generator and its ring that named ``test-xfm``
(m033, m049, m051, m053, m056, m057, m059) now name ``test-xfm-sim``, the
simulator rerun of both generator testbenches. Each was run against it and
killed, in 11 to 23 s of wall time per row after an unchanged run of 18 s,
while ``test-xfm-d8`` took 32 to 46 s per row after an unchanged run of 62 s.
The four proved rows still run their tests in the campaign, and their proofs
run in ``make regress`` (``mutants-equiv``).

9 Coverage and proofs
=====================

The unit testbenches and the top-level harness of the two builds at MAX_WIDTH
256 run with Verilator line and branch coverage in ``make test``, and
``make coverage`` merges the data of those runs and reports it per unit for
the RTL alone. The branch points are the arms of every ``if`` (both arms,
also without an ``else``), both arms of ``?:`` and every case item. The
exclusions, each with its reason, are listed in
``dv/coverage/exclusions.txt``: the assertion blocks, the simulation models of
the SRAM macros and functions that only compute parameters at elaboration.
The target also requires every cover point of section 6 to be counted by a
test, either by a counter that the test prints or by an SVA cover property
bound into the RTL from ``dv/coverage/``, and to be hit. The reverse warper's
unit test runs the readers of reference 0 at two builds and those of
reference 1 at the default build. The forward warper's band test includes a
session in which the warper keeps two band banks busy in every cycle, so the
post-filter's reads wait the whole five-cycle bound of the depth band
(Farandole-DIBR architecture, section 4.4), and a session whose positions lie
on half-pixel boundaries, which fails unless some source whose 8-bit position
reads exactly half a pixel lands on the lower pixel (Farandole-DIBR arithmetic
and accuracy, section 5.3).

``make formal`` proves the properties below at small sizes, each by
k-induction, so every proof is unbounded. Each proved property is also a
concurrent assertion, run with random stimulus in the team simulator at the
proof sizes and the shipped builds. The harnesses, sizes, lemmas and results
are described in ``dv/formal/README.rst``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Proved
     - Size
   * - Forward warper z-test with forwarding
     - Once a row is flushed every lane holds the largest key {code, inverted tag} written to it, in any arrival order, no lane exceeds it, nothing is lost or written twice, no word outside the addressed one changes, and a flush is counted within three cycles
     - 16 and 64 word addresses of 16 lanes, 2-bit codes with their tags, depth 3
   * - Depth band with the forward warper
     - A refused post-filter read is granted within WAIT_MAX + 1 = 5 cycles, and the warper never reads or writes a slot outside the band window of its source row
     - MAX_WIDTH 128 and 256, BAND 2 and 4, depth 3
   * - Job queue, completion FIFO and control unit
     - Order kept, nothing lost or duplicated, a push to a full job queue refused and counted in CNT_REFUSED, a completion to a full FIFO lost and flagged until the next pop
     - Four entries each, as shipped, depth 2
   * - Job input of the control unit
     - In the cycle after a push the queue's job input still holds the pushed job's lower slice, which the job queue proof assumes
     - Whole control unit, as shipped, depth 2
   * - Read engine
     - No ID is reused before its RLAST and no two bursts of one ID are in flight. Every burst's beats leave the reorder buffer exactly once, in grant and beat order and after the whole burst has arrived, whatever the response order, each with the slave's data for it (zero after an error response) and, for texture, knots and pose entries, reach the band, mesh or pose port with it, pose beats with the error flag of their burst, and no order entry is reused before its last beat has left
     - 4 and 8 IDs (8 and 16 order entries), bursts of 1 to 8 beats, depth 1
   * - Texture band
     - Both readers' 2 × 2 luma and CbCr footprints return the last written words in every cycle, so both are served in the same cycle without a bank conflict
     - MAX_WIDTH 64 with BAND 2 and MAX_WIDTH 128 with BAND 8, depth 3
   * - Write engine
     - Every burst taken from the packers appears on the address and data channels exactly once, in order, with its own eye and plane on each beat and WLAST on its last beat only, before its response, and a row end response counts its row
     - Shipped queue depths (8, 4, 32), bursts of 1 to 8 beats, depth 4
   * - Write engine packer
     - Every accepted luma sample and CbCr site is read out of the burst ring exactly once, in its own lanes of its own beat
     - Rows of 64 or 128 pixels, one width per reset, ring of 32 beats, depth 4
   * - Filtered depth ring
     - No RAM write goes into a slot whose row is at or above the reverse warper's release, so no held row is overwritten, every word goes to the slot of its row, and every read of a held row, complete or within the written columns of the row in progress, returns the code written for its row and column
     - MAX_WIDTH 64, MESH_ROWS 8 (12 rows of 4 words), depth 3, 18 s on one core (``make formal-proof``, task ``hold:ring``)
   * - Reverse warper releases
     - Every row of every frame is released exactly once and in its own frame, for the ring and both texture needs, a frame retires only after all its reads, and the release never passes the lo_eff of a lit row whose reads are issuing
     - Any height up to MAX_HEIGHT, BAND 1, depth 3, 41 s on one core (``make formal``, task ``hold:release``)
   * - Strips of a held window
     - The source rows lo − BAND − 1 to top + BAND + 1 of an output row, clamped to the frame, meet one strip or two consecutive ones, and the last of them is below the strip count
     - Default, layout and middle builds, depth 1 (``make formal``, tasks ``rev_strip:default``, ``rev_strip:layout`` and ``rev_strip:middle``)
   * - Strip ring of the transform generator
     - A slot is started or written only once the strip four before it is released in both references, and never in the cycle in which its own strip's release takes effect. Every strip is released once, in running order, and only after all four release inputs of its reference have passed its end row. A strip is offered only with a free slot and, with strips enabled, a pose entry of each reference, and the start flags, take base and ``o_pose_free`` pulses match the frames taken
     - MAX_WIDTH 64, BAND 1, MESH_ROWS 8 (STRIP_MIN 16), frames of up to 64 rows with the control unit's strip counts, depth 4, 22 s on one core (``make formal-proof-one PROOF=ring:slots``)

Some parts are left out. The write engine proofs cover every sample from
the pixel port to the bus, but not the burst addresses and lengths, which
are checked by the write engine's unit test and the byte maps of the
top-level harness. The texture band proof covers words written since
the last reset. The read engine proof follows one sample of each watched
beat, and it frees the stream sequencers, so the pose stream's addresses,
alternation and credit gate are checked by the unit test only. The release proof drives the release unit from a model of the
reverse warper's row unit. The ring proof checks only the reads that the
interface allows, and that the reverse warper keeps to that rule is checked
in simulation.

10 Parameter range
==================

The top-level tests run on the five builds below, which span MAX_WIDTH 256 to
2048, BAND 8 to 32 and DEPTH_BITS 8 to 12. Frames use the full width of
their build, except where a test names a narrower frame. The default build runs 2048 × 128 frames,
the layout build 512 × 256 and the middle build 1024 × 256, and band-edge
frames are 128 rows high. The middle build's tests, most tests of the
default build and the latency and frame time tests of the layout build run
in ``make regress`` (section 11.3). ``test-top-layout-tall`` runs two 128 × 2048
frames, the largest height, at the layout build. ``make measure-full`` runs
two full 2048 × 2048 frames at the default build.

.. list-table::
   :header-rows: 1

   * - Build
     - MAX_WIDTH
     - BAND
     - DEPTH_BITS
     - Tests (``test-top-...``)
   * - b32d12
     - 256
     - 32
     - 12
     - general, generalahead, identity, bandedge, readerror, posechange, narrow-latency, narrow-throughput
   * - b8d8
     - 256
     - 8
     - 8
     - backtoback, rotation, bandedge8, readerrornext, reset, reset-arwait8, reset-awwait8, reset-wwait8, narrow-latency8, wrap8
   * - middle
     - 1024
     - 16
     - 10
     - middle-general, middle-bandedge
   * - layout
     - 512
     - 8
     - 12
     - layout-latency, layout-throughput, layout-bandedge, layout-tall, layout-fullpose, reset-arwait-layout, reset-awwait-layout, reset-wwait-layout
   * - default
     - 2048
     - 32
     - 12
     - default-latency, default-throughput, default-bandedge, default-fullpose, wrap-default, reset-arwait-default, reset-awwait-default, reset-wwait-default, full-latency and full-throughput (``make measure-full``)

The general and multiframe scenes are drawn for these builds with a focal
length of half the width, and at least 64 pixels, the smallest that a push
accepts. Because a row shift grows with the focal length and
the frame height, the ray caster scales each nominal pose (rotation, head
translation and the cameras' offset from the eyes' baseline) down until the
largest row shift of every forward map, sampled over the frame at the near and
far planes, is at most 0.7 × BAND. These frames therefore carry no pose flag
and no band drops, and the band-edge scene covers both. At the default and
layout builds the multiframe scene, three poses of the general scene, serves
as the general test.

The full-pose scene is not scaled. Its five jobs, of 48 rows at the full width
of the build, place the cameras at the limits of the operating range
(Farandole-DIBR arithmetic and accuracy, section 2), as listed below.

.. list-table::
   :header-rows: 1

   * - Job
     - Eye 0
     - Eye 1
     - References
   * - 0
     - Yaw 10° at (−32, 0, 0) mm
     - Pitch −10° at (32, 0, 0) mm
     - Not turned, at (∓34, 22, 12) mm
   * - 1
     - Roll 10° at (−32, 0, 0) mm
     - Not turned, at (40, 0, 0) mm
     - As job 0
   * - 2
     - Not turned, at (−32, −40, 0) mm
     - Not turned, at (32, 0, −40) mm
     - As job 0
   * - 3
     - Yaw 10°, pitch −10°, roll 10°, at (−40, −40, −40) mm
     - As eye 0, at (40, −40, −40) mm
     - Yaw −10°, pitch 10°, roll −10°, at (∓40, 40, 40) mm
   * - 4
     - Yaw 10°, pitch −10°, roll 10°, at (−40, 40, −40) mm
     - As eye 0, at (40, 40, −40) mm
     - As the eyes, at (∓40, −40, 40) mm

Besides the room of the general scene, a wall crosses the upper half of the
view from just beyond the near plane to just inside the far plane, so nearly
every depth code is mapped. Every job sets the pose flag, and at 48 rows a
shift of BAND + 1 to 47 rows stays in the frame, so the model counts band
drops in jobs 1 to 4 at the default build and in every job at the layout
build. Every mapped position, including those of
pixels that the band drops, is checked against the double path.

The narrow tests run 64 × 128 frames, the narrowest width, where a row time is
70.4 cycles. The fixed time from the push to the table fields that the
blenders wait for and any overhead per row weigh most at this width. The
latency tests push the job as its ISP frame starts, and the throughput test
runs three frames back to back.

Each latency test paces the ISP at one row every 1.1 × W cycles and checks
every eye row. Each throughput test makes every reference row ready at once,
pushes its jobs back to back and checks the interval between consecutive
frame-done pulses, which leaves out the first frame's fill.

10.1 Gate level
---------------

The gate-level tests run the top-level harness around the synthesized
netlist of the whole layout build (Layout flow, section 5). They run with
``make pnr`` or ``make pnr-gate``, never in the per-change suite. Every eye
plane, counter and DONE_INFO entry is compared exactly with the fixed-point
model at the layout build, and positions are not checked. The general scene
of ``pnr-gate-general`` was posed for BAND 32 and loses over a quarter of its
forward pixels to the band at BAND 8. The two scenes below are sized for the
layout build so that the z-test and the mesh path carry the traffic they are
for.
Their frames are 512 × 128, the width of the build with the height of the
top-level mesh tests. The strip scene is the timing scene of the top-level
strip tests at this build.

.. list-table::
   :header-rows: 1

   * - Target
     - Scene
     - Condition beyond the comparison
   * - ``pnr-gate-band8``
     - General scene sized for BAND 8 (row shifts at most 0.7 × BAND), one
       frame, paced, 48 row time latency limit
     - CNT_BAND reads 0 and the model sends pixels to the z-test
   * - ``pnr-gate-mesh``
     - Mesh scene with the minifying mesh (256 × 64 output) and then the
       radial mesh, whose widest row range of 11 rows fills the ring of
       MESH_ROWS 8, paced, 48 row time latency limit where the model raises
       no pace flag
     - Knots were read, a row reached the ring's limit and a frame was
       smaller than its references
   * - ``pnr-gate-strip``
     - Two 128 × 256 frames of eight strips at STRIP_MIN, the first turning
       in yaw and the second in pitch across the readout, each strip with a
       pose of its own, paced, 48 row time latency limit
     - Pose bursts were read, both frames ran with strips and the model sends
       pixels to the z-test

The runs below were made by ``make pnr-gate-band8`` and ``make pnr-gate-mesh``
on the RTL with the mesh output grid, at the same time on a machine whose load
was about four times its core count, so their CPU time is the better guide.
The netlist has no z-test counter, so the z-test count is the model's for the
case, and the run checks the netlist against it through CNT_BAND and the eye
planes. For comparison, the model counts 62,393 band drops and 159,625 pixels
to the z-test in the 256 × 256 general scene of ``pnr-gate-general`` at this
build. The strip row is the run of ``make pnr`` on the RTL of this tree,
whose netlist gave the same cycle count as the RTL, with eye-row latency
at most 29.00 row times.

.. list-table::
   :header-rows: 1

   * - Target
     - Cycles
     - Band drops (CNT_BAND)
     - Pixels to the z-test
     - Run time (min)
     - Result
   * - ``pnr-gate-band8``
     - 81,325
     - 0
     - 252,202
     - 14.3 wall, about 5 CPU
     - Pass
   * - ``pnr-gate-mesh``
     - 159,527
     - 0
     - 505,490
     - 20.2 wall, 9.8 CPU
     - Pass
   * - ``pnr-gate-strip``
     - 75,186
     - 0
     - 247,847
     - 3.5 wall
     - Pass

11 Run time
===========

Every Verilator build is made once per make call and compiles in the job
slots of that make, at -O1 for the generated code and -O0 for its set-up
code. The Verilator lint of each shipped build is the verilation of the
top-level harness build of equal parameters (default, b8d8 and layout) with
-Wall, and ``make test`` compiles the C++ that this verilation wrote, so the
whole design is verilated once per build and per CI run. The tests of the
builds that coverage counts run instrumented in ``make test``, so
``make coverage`` only merges and checks their data.

The choices below keep the CPU of a run down. None of them changes what
``make test`` and ``make regress`` check together.

.. list-table::
   :header-rows: 1

   * - Choice
     - Reason
   * - The step arrays of the prefix adder (``fdb_add``) are split into one variable per step by ``rtl/lint/split.vlt``, in the harness and mutant builds
     - Held as one array, every adder tree looks like a combinational loop to Verilator, which untangled it again in each instance. This took 56 of the 133 s of CPU of a lint of the whole design, and a fifth to a third of the verilation of the reverse warper, band and projection testbenches
   * - The small unit testbenches (blend, hole filler, write and read engines, mesh unit, depth ring, transform generator, reciprocal) compile their generated code as one file, without precompiled headers
     - Built file by file, such a testbench spent about as much CPU on its two precompiled headers as on its model (blend 18.1 s against 6.2 s of C++ compile). The control, projection, band and reverse warper testbenches keep the split build, where one file compiles their large set-up code at -O1 and cost up to three times as much
   * - The compiler cache hashes paths relative to the tree (``CCACHE_BASEDIR``) and ignores the working folder and the times of freshly written headers
     - Equal compiles in other build folders hit, those of the Verilator runtime objects among them. Generated code that holds absolute source paths (in assertion messages) still misses in copies of the tree
   * - Top-level tests of one build that render the same scene with the same options share one rendered case and one model run
     - 51 ray-cast tests use 45 cases, and the tests that compare against a zeroed copy do not run the model on the original
   * - The top-level tests take ``fdb_ref`` from the model's own build
     - A second compile of the model cost 20 s, and both binaries gave byte-identical eye planes and counters
   * - Mutation rows that name one target run in one group, with one baseline, and a target that is a prerequisite of another joins that target's group
     - The group's rows share a folder in which the compiler cache rebuilds only what a mutant changes, and the joined baseline builds the shared builds once
   * - ``make test`` lists the top-level tests ahead of the unit tests, longest first, and the mutation campaign starts its costliest groups first
     - Few long runs are left to finish alone
   * - The generated code stays at -O1
     - At -O2 the C++ compile of the default harness took 407 s of CPU instead of 192 s, for a test-top-default-latency run 3% shorter
   * - Long top-level tests whose checks shorter tests also make run in ``make regress`` (section 11.3)
     - The two wrap tests alone took about 21 minutes of CPU, and the middle build's harness is built only for its two tests
   * - Each mutation row names the fastest target seen to kill it, and the proofs of the equivalent rows run in ``make regress``
     - Seven generator rows take about 20 s each in ``test-xfm-sim`` instead of minutes in ``test-xfm``, and the proof of m050 alone took 5.6 minutes of CPU
   * - ``.ci/run`` keeps the compiler cache in the build folder (``CCACHE_DIR``) and installs ccache
     - The cache works with an empty home folder, and the Verilator runtime objects and unchanged files of each mutation group are compiled once per run

A profile of the top-level runs (``perf``) put 95 to 97% of their CPU in the
Verilated model itself and under 3% in the harness and its checks, so the
harness offers no further saving. The largest item outside the model's own
blocks is wide-word insertion (``_vl_insert_WW``, 8 to 10%), much of it in
copies of the job queue's 10,560-bit entries.

11.1 Measured
-------------

``.ci/run`` was run on clean clones with an empty home folder, so that the
compiler cache started empty, pinned with ``taskset``. The table below gives
the wall time of each part. The first column is the tree with per-strip poses
pinned to two cores (``taskset -c 0,1``, ``nproc`` gives 2), while the other
six cores ran layouts, syntheses and the two full-frame runs of
``make measure-full``. It is the tree before the last two changes, the seed
operand register of each strip multiplier and the strip counts of the strip
ring proof, which change no test's cycles and no part's work beyond one proof
of 22 seconds. It ran with the timing shell of section 11.2 given to make. The
second column is the final tree on 8 cores. The third is the tree just
before per-strip poses were built, on two cores, and the fourth the tree of
release 1.1 on two cores, before the read engine, row width, blend item and
strip tag changes and the wrap tests.

.. list-table::
   :header-rows: 1

   * - Part
     - Make target
     - 2 cores, per-strip poses (min)
     - 8 cores, final tree (min)
     - 2 cores, before per-strip poses (min)
     - 2 cores, release 1.1 (min)
   * - Lint
     - ``lint``
     - 2.3
     - 1.3
     - 3.0
     - 2.1
   * - Tests
     - ``test``
     - 67.6
     - 25.3
     - 55.5
     - 37.3
   * - Structural checks
     - ``elab``
     - 0.1
     - 0.0
     - 0.1
     - 0.0
   * - Proofs
     - ``formal``
     - 3.2
     - 2.4
     - 2.2
     - 1.6
   * - Coverage report
     - ``coverage``
     - 0.1
     - 0.1
     - 0.0
     - 0.0
   * - Mutation campaign
     - ``mutants-parallel``
     - 25.9
     - 14.1
     - 9.9
     - 10.6
   * - All parts, with the package installation
     - ``.ci/run``
     - 99.1
     - 43.1
     - 70.8
     - 51.7

Every part passed on two cores in 99.1 minutes, inside the two-hour limit of
a CI run with 21 minutes to spare and above the hour aimed at. The tests took
12 minutes more than before per-strip poses. Their longest runs are the two
wrap tests of section 2.4, 9.1 and 12.1 minutes of CPU for about three
million cycles each, and the default build's latency, frame time, full-pose
and mesh tests at 1.9 to 3.1 minutes each. The 30 top-level strip tests and
strip seeds add little, because their frames are small. The C++ compile and
verilation of the five harness builds take about 25 minutes of CPU before any
top-level test can start. The mutation campaign grew from 9.9 to 25.9
minutes. The twelve rows over the strip lines add a group of generator unit
tests, and the equivalence proofs of the equivalent rows run again in every
campaign (m050 alone takes 5.6 minutes of CPU). The generator's group now
starts together with the reverse warper's, the two longest groups. With that
order the campaign alone took 23.7 minutes on two cores from an empty
compiler cache (``make -j2 mutants-parallel``, with layouts running on the
other cores). The eight-core run of the final tree shared the machine with the
gate-level checks of a layout run for its first 16 minutes.

A run of the tree with the tests of ``make regress`` (section 11.3) moved out
of ``make test``, mutation rows on their fastest killing targets, the
compiler cache in the build folder and mutation groups of six rows, pinned to
two cores, passed every part in 120.0 minutes (lint 3.4, test 73.6, elab 0.1,
formal 6.8, coverage 0.1, mutants 35.9). The other six cores ran a second
``.ci/run`` and several unit builds at the same time, with a load average
near 11, so this figure is not comparable with the quiet runs above, and no
quiet two-core run of this tree was made. The aim of an hour on two cores is
not shown to be met (known issues). Line and branch coverage of ``make test``
stayed at 99.2% and 98.0% (``make coverage``), the figures of release 1.2.

The same tree was run again pinned to two cores while the other six ran the
layouts of every unit and unit and top-level tests, at a load average of 10
to 29. It passed every part in 142.8 minutes (lint 2.9, test 92.7, elab 0.2,
formal 8.3, coverage 0.1, mutants 38.6), above the two-hour limit of a CI run.
The tree with the reset and frame completion changes of the read and write
masters, the reset-wait and late read error tests and the known-failure
rule then passed every part on eight cores in 49.3 minutes (lint 2.1,
test 22.2, elab 0.1, formal 5.1, coverage 0.1, mutants 19.6), with
``make regress`` running beside the mutation campaign. No quiet two-core run
of either tree was made. Line and branch coverage of ``make test`` is 99.2%
and 98.0% (``make coverage``) with every cover point hit.

Earlier runs on two cores took 78.5 minutes at release 1.0 and 123.4 minutes
on the tree where the mesh tests first passed. The latter used 231 minutes of
CPU while the other six cores of the machine ran other work. The four-core
run above, on a later tree with more proofs and mutation rows, used 136, so
the load on the other cores is the likely cause of the difference.

11.2 CPU of the parts
---------------------

The CPU figures below were measured with a timing shell given to make as
``SHELL``, which logs the user and system time of every recipe line, or with
the runner's own count. The timing shell is a measuring aid and is not part of
the flow. Each run started from an empty build folder and compiler cache on
four cores of a machine at a load of 18 to 30, which inflates CPU times by up
to about 30%, so only figures taken side by side are compared.

.. list-table::
   :header-rows: 1

   * - Part
     - CPU (s)
     - Content
   * - Unit testbenches
     - 1,261
     - Verilation and link 228, Verilator runtime files 63, precompiled headers 200, generated model files 604, testbench C++ 23, runs and simulator reruns 141. The one-file compile took the seven changed targets from 432 to 323 s
   * - Top-level harness runs
     - about 2,300 over 57 of the 82 tests, the other 25 not measured
     - test-top-default-latency 211, test-top-default-throughput 188, test-top-mesh-radial-default 171, test-top-mesh-minify-default 133, test-top-default-fullpose 133, test-top-layout-tall 112, every other measured test under 100
   * - Scene renders and model runs
     - about 105
     - 76 for the 45 shared ray-cast cases, the rest random scenes
   * - Mutation campaign
     - about 1,600
     - Verilation of a mutant (20 to 29 s for rev-small) cannot come from the cache, whole rebuilds took 30 to 86 s a row, and a simulator row 2 to 8 s

11.3 Tests of make regress
--------------------------

The top-level tests below run in ``make regress`` and not in ``make test``.
Each is a long run, and the tests of ``make test`` named next to it make its
checks on shorter frames or at another build. The exception is the wrap of
the running row and knot row numbers, which only the two wrap tests pass, so
a change to that logic should also be run with ``make regress``. Every other
top-level test and every unit test runs in ``make test``, and so in CI. A new
test is placed in ``make regress`` by adding its name to ``TOP_REGRESS`` in
``dv/top/top.mk``. Every release must pass both targets.

.. list-table::
   :header-rows: 1

   * - Test (``test-top-...``)
     - Build
     - Nearest tests of ``make test``
   * - wrap8, wrap-default
     - b8d8, default
     - Reset in mid-frame (reset, strip-reset, mesh-reset), jobs with the mesh on and off (mesh-change), frames back to back (backtoback)
   * - full-latency, full-throughput (``measure-full``)
     - default
     - The latency and frame time checks of the tests below and of every random seed
   * - default-latency, default-throughput, layout-latency, layout-throughput
     - default, layout
     - general, generalahead, backtoback, narrow-throughput, strip-latency-layout, strip-throughput-layout, and every random seed, which checks the eye-row latency
   * - strip-latency-default, strip-throughput-default
     - default
     - strip-latency-layout, strip-throughput-layout
   * - default-fullpose
     - default
     - layout-fullpose
   * - default-bandedge
     - default
     - bandedge, bandedge8, layout-bandedge
   * - mesh-radial-default, mesh-minify-default, mesh-offset40-default, mesh-offset512-default
     - default
     - mesh-radial-layout, mesh-minify-layout, mesh-offset40-layout, mesh-offset512-layout
   * - mesh-zrows (known failure)
     - default
     - strip-zrows-layout (a range of exactly ZROWS rows), mesh-zrows1
   * - random204, random214
     - default
     - The band and beyond seeds of the other builds (101 to 113, 201, 212)
   * - middle-general, middle-bandedge
     - middle
     - general, bandedge and bandedge8 at BAND 32 and 8, layout-bandedge

``make regress`` also runs ``mutants-equiv``, the equivalence proofs of the
mutation table's proved rows (section 8).

12 Per-strip poses
==================

Per-strip poses are specified in the interface document (section 6.6). The
harness reads strip cases as the model does (model README, section 2): the keys
STRIP_EN, STRIP_ROWS, POSE0_ADDR and POSE1_ADDR, the tables ``s{j}_{r}.raw``
and the failed bursts of ``s{j}_fail.txt``. For a job that names the keys it
writes STRIP and both POSEr registers with the other staging registers, and in
a strip case it reads BUILD_STRIP after reset. Every write to a staging
register must return OKAY. Each table is placed at its base in the memory
model, and each burst that ``s{j}_fail.txt`` lists is answered with an error
response on one of its beats.

The harness adds the checks below to those of section 2.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Table bytes
     - Every byte of the NS entries of each table read exactly once per frame with strips enabled, and no table byte read with them disabled
   * - Pose bursts
     - Each burst is one 256-byte chunk of its table, or the rest of the table at its end. Burst k of reference 0 comes before burst k of reference 1 and burst k + 1 of reference 0, and the tables of a frame are read before any entry of the next frame
   * - Maps and positions
     - A forward table must equal the model's map of the strip of its source row, and each position is compared with that strip's double path. A reverse table must equal the map of one of the strips that its output row can read, and each position is compared with the nearer of their double-path positions
   * - Refusals (``--strip-refusals``)
     - Ahead of the first job, one push for each strip check with that field broken. The model must refuse each, and the block must count it in CNT_REFUSED, set PUSH_BAD and keep JOB_SEQ. PUSH_BAD is then expected at the end of the run

The strip jobs of the tests are written at test time by
``dv/top/strip_case.py`` from a scene rendered by the ray caster. A derived job
keeps the reference planes and true views of its source job, moves its planes
to addresses of its own and writes both tables. A table holds the job's own
poses (job), small turns that differ from strip to strip and between the
references (step: 0.25° or 0.375° of yaw, up to 0.02° of pitch and up to 1 mm
of shift), or the job's poses with one strip pitched by a given angle. A job
with strips disabled writes STRIP_ROWS 3 and table bases 64 bytes past a
256-byte boundary, which an enabled push would refuse. Because the references
are rendered from the job's poses, the Y-PSNR of these tests says nothing
about rolling-shutter correction, and only its margin against the double path
is checked.

The tests below are in the suite. Each compares the eye planes, counters,
flags and completion entries exactly with the model, checks every position
against the double path and makes the checks of the table above.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Case and purpose
   * - strip-off
     - b32d12
     - General scene, 64 × 256. Strips disabled with STRIP_ROWS 3 and table bases 64 bytes past a 256-byte boundary, then the same job with no strip register written. The planes and counters of the two jobs must be equal
   * - strip-same
     - b32d12
     - General scene, 64 × 512. Tables of the job's poses at STRIP_MIN (two strips) and at twice it (one strip of H rows), then the job with strips disabled. The model's planes and counters of the three jobs must be equal, and so must the planes written
   * - strip-longlast
     - layout
     - General scene, 128 × 176, step tables. Five strips of STRIP_MIN with a last strip of 48 rows, two strips of 64 rows with a last strip of 112, and STRIP_ROWS 2048, so that the frame is shorter than STRIP_ROWS
   * - strip-pose
     - b32d12
     - General scene, 64 × 512. Strip 1 of reference 0 pitched by −8°, for which the model must raise POSE and count band drops, then the job with strips disabled, for which it must not raise POSE
   * - strip-readerror
     - b32d12
     - General scene, 64 × 512, step tables. The pose burst of reference 0 fails in job 0 and that of reference 1 in job 1, and a depth burst of job 0 fails. Against the model run on the zeroed depth, with two pose read errors required
   * - strip-mesherror-default
     - default
     - Radial mesh, 256 × 256, step tables at STRIP_MIN. Error responses on two mesh bursts zero knot rows 1 and 2 (review row P1)
   * - strip-change
     - b32d12
     - Multiframe scene, 64 × 512. Strips at STRIP_MIN, disabled, and at twice it, queued while the previous frame drains, with every frame after the first delivered late
   * - strip-reset
     - b8d8
     - Multiframe scene, 128 × 128, step tables at 64, 64 and 128 rows. Reset while eye 0 of the second frame is written, a register access in the first cycle after it, and every job again
   * - strip-refused
     - layout
     - General scene, 64 × 128, step tables at 64 rows, with ``--strip-refusals``: STRIP_ROWS 16, 48, 4096 and 32 (2,048 pixels), and each table base moved off its 256-byte boundary

The scene tests of section 12.1 and the strip seeds of the random regression
are in the suite too. Two tests planned here were not written: one with poses
that change from strip to strip so that windows meet two strips, and one with
strips of STRIP_PIX_MIN pixels and late pose reads so that the warpers wait
for their maps. The conditions they aimed at are counted by the strip cover
points below, which the tests above and the scene tests reach
(``make coverage``).

The control unit test (``make test-ctrl``) covers the strip registers. It
checks the reset values, read-back and byte strobes of BUILD_STRIP, STRIP and
the POSEr words, and pushes every strip refusal at its boundary, both with
strips enabled and with the same staging and strips disabled: STRIP_ROWS at
STRIP_MIN, STRIP_MIN/2, 2048 and 4096, values that are not a power of two,
strips of exactly 4096 and 2048 pixels, and pose table bases that are not a
multiple of 256. For every accepted job it compares the strip enable, log2
(STRIP_ROWS), NS and both table bases offered to the generator with values
computed in the testbench from the interface document, including frames with
a long last strip and frames shorter than STRIP_ROWS. Strips of 4096 and 2048
pixels occur only where a legal width meets them, so the test runs at the
default build and again at the layout build (STRIP_MIN 32). The read engine
test checks the pose stream's order, burst lengths, credit gate and error
flags (``test-rd``, interface document, section 2.3).

The generator test (``make test-xfm``, at both of its builds and in the
simulator) feeds pose entries on the pose ports, with random gaps between
beats and one failed burst in each of two jobs, and drives the releases of
the fwd_rows and rev_need inputs from the testbench, some of them thousands of
cycles late. Its jobs have one to eight strips, and one pose stream holds back
its second bursts, so the generator takes the next job between two strips of
a frame and runs its frame part alone. The test fails if no failed entry is
sent, no such take occurs or no job runs its frame part with its first strip.
Every strip's maps, c0, c1 and bounds are compared with the model's transform
generator and with the testbench's own operation list for the strip's pose,
whose positions are checked within 1/32 pixel. Each pose event must follow the
strip whose bound exceeds BAND, and a bank's pose flag must be the OR of its
strips'. The generator runs with its strip ring, ``fdb_xfm_ring``, which has
a testbench of its own (section 12.2).

The depth path's own cases are in the suite. The forward path test
(``make test-fwd``, at the three builds of ``test-fwd-band``) stands in for
the transform generator with a strip ring of its own. It forms the strips of
every taken frame one at a time into slot run mod 4, only once the strip four
before is released, and releases a slot, overwriting its map with noise, once
the warper's done count passes the strip's last running row and a random
delay that stands in for the reverse warpers has passed. The slots hold
the complement of the map in the other eye's place, and the running numbers
start at a different value in each session. Every pixel's filtered code and
tag are checked against the testbench's own z-buffer and median on the key,
with each source row warped by the map of its strip, and every announced row
is checked to have its strip's maps in place. The sessions that exercise
strips are listed below.

.. list-table::
   :header-rows: 1

   * - Session
     - Frames
     - Required to occur
   * - strip tags
     - Strips of 1 to 8 rows, one map for every strip, equal codes of two strips in one target pixel
     - Ties of two strips in both arrival orders with the held entry from a band read, a write-back merge and a forwarded write-back, a median tie across tags, a hole filled with tag 1
   * - strip slots
     - Two or three strips of STRIP_MIN or twice STRIP_MIN rows with a map of their own each, maps made valid up to four strip times late, slots released up to six strip times late, running numbers that pass 255, strips whose offsets fall by one row or by BAND / 2 rows from one strip to the next
     - A row that waits for its strip's maps, a row that waits while its slot still holds the strip four before, ties of two strips in both arrival orders from a band read and from a merged or forwarded write-back
   * - median key
     - One-row strips over cracks in a field of one code
     - Holes filled with each tag, a median tie across tags, and every crack in a uniform field taking the code of the field and the tag of its neighbours' rows

The filtered depth ring test (``make test-zring``) and its proof carry a
random tag with every code, and the z-test proof of ``make formal`` is stated
on the key (section 9).

The cover points of per-strip poses are listed below (``make coverage``,
user cover points of the instrumented builds).

.. list-table::
   :header-rows: 1

   * - Cover point
     - Where
   * - ``c_fwd_strip_wait``: a forward row waits for its strip's forward maps
     - Forward warper
   * - ``c_fwd_strip_tie``: equal codes of two strips meet in the z-test
     - Forward warper
   * - ``c_rev_strip_wait``: an output row waits for the reverse maps of its strips
     - Reverse warper
   * - ``c_rev_strip_switch``: an output row whose window meets two strips
     - Reverse warper
   * - ``c_rd_err_pose``: an error response on a pose burst
     - Read engine
   * - ``c_rd_pose_credits``: the pose stream waits for entry credits
     - Read engine
   * - ``c_xfm_pose_one_strip``: a POSE event from one strip of a frame of several
     - Transform generator
   * - ``c_ring_long_last``: a last strip longer than STRIP_ROWS is offered
     - Strip ring

The push refusals of each strip check are counted by the control unit test
(``make test-ctrl``) and by ``test-top-strip-refused``.

12.1 Scene tests
----------------

Every scene test runs at STRIP_MIN of its build. The references move across
their readout, and each reference row is rendered from the head pose at the
middle row of its strip. The job's reference poses and both eyes are those at
mid-readout, so the frame warped with the job's poses alone shows the error
that strips correct. Each test compares the eye planes, counters, flags,
positions and table reads as in section 12, and the tests are listed below.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Purpose
   * - strip-headturn-default, strip-headturn-layout, strip-pitch-layout, strip-combined-layout
     - default, layout
     - A fast head turn, a pitch and the combined motion across one frame's readout. The Y-PSNR against the true view is reported with strip poses and with the job's pose alone, and the strip run must be the closer (review row P4)
   * - strip-tie, strip-tie-reset
     - b8d8
     - Equal codes from two strips in one target pixel, in a job run first, after a job of 16 strips, after one of 15 strips and after a reset, with planes equal to the model each time (P3)
   * - strip-zrows-layout, strip-rolled-layout, strip-back-layout
     - layout
     - A mesh at the ring's limit, a range wider than the ring and a mesh that goes back (P1)
   * - strip-knotback-default
     - default
     - A failed knot burst of each eye sends output rows back above released rows (P1)
   * - strip-offset-layout, strip-crop-layout
     - layout
     - An offset mesh on eye 1 and crop meshes on both eyes, three frames back to back, each completing with planes equal to the model (P2)
   * - strip-throughput-default, strip-throughput-layout, strip-latency-default, strip-latency-layout
     - default, layout
     - Frame time and eye-row latency within the limits of the interface document (sections 6.1 and 6.4), measured as by ``test-top-default-throughput`` and ``test-top-default-latency``
   * - random408, random409, random414, random420
     - b8d8, layout
     - Random seeds that draw STRIP_ROWS, the frame height and a head motion per job (section 2.1)

The scenes and their sizes are listed below.

.. list-table::
   :header-rows: 1

   * - Scene
     - Tests
     - Content
   * - strips_yaw, strips_pitch, strips_combined
     - strip-headturn-default, strip-headturn-layout, strip-pitch-layout, strip-combined-layout
     - A yaw turn of up to 8°, a pitch that moves neighbouring strips against each other, and both with a translation on a frame whose last strip is 1.5 STRIP_ROWS. Four strips, 256 × 512 at the default build and 128 × 128 at the layout build
   * - strips_tie
     - strip-tie, strip-tie-reset
     - Job B is the pitch scene on 64 × 256 (four strips of 64 rows), run as jobs 0, 2 and 4 around a job of 16 strips (64 × 1024) and one of 15 strips. The scene projects every source pixel from its code in double and fails unless some target pixel takes its largest code from both strip parities (201 pixels). A copy of the model in which the odd strip wins ties, built by hand outside the suite, changed 56 and 64 luma and 20 and 24 CbCr samples of B's eye planes. Each run of B is compared with the model, and the eye planes that the block wrote for the three runs must be equal. The reset comes in job 3, and the plan then runs again from job 0
   * - strips_frames
     - strip-throughput-default, strip-latency-default, strip-throughput-layout, strip-latency-layout
     - Frames of equal size turning from yaw to pitch, 1024 × 256 at the default build (two strips of 128 rows) and 128 × 256 at the layout build (eight strips of 4,096 pixels). The throughput tests run two frames and the latency tests one
   * - mesh with ``--strips yaw``
     - strip-zrows-layout, strip-rolled-layout, strip-back-layout, strip-offset-layout, strip-crop-layout, strip-knotback-default
     - The mesh kinds of section 2.3 on frames with strips. The offset1 kind places eye 1 at p = (X, Y − 5H/8), and crop writes the top 3H/8 rows of both eyes, so each eye finishes its frame while strips further down are still to be formed. Knot row 14 of eye 0 and knot row 6 of eye 1 fail in strip-knotback-default, which in the model raises the mesh flag with 57,856 mesh drops

A motion test first runs the model on the case with its strip keys removed
and requires the double path with strip poses to be closer to the true view
than the double path with the job's poses. After the harness run, which
compares planes and positions with the model and the Y-PSNR with its double
path, the Y-PSNR of the block's eye planes must exceed that of the model with
the job's poses. The model-side figures of ``make test-top-strip-headturn-default``
and the other motion tests are listed below (Y-PSNR in dB, eye 0 and eye 1).

.. list-table::
   :header-rows: 1

   * - Test
     - Double path, strip poses
     - Double path, job's poses
     - Smaller gain
   * - strip-headturn-default
     - 30.70, 30.84
     - 16.90, 16.86
     - 13.80
   * - strip-headturn-layout
     - 28.28, 28.13
     - 17.01, 16.98
     - 11.15
   * - strip-pitch-layout
     - 29.39, 29.48
     - 20.70, 20.70
     - 8.69
   * - strip-combined-layout
     - 31.04, 31.11
     - 16.84, 16.77
     - 14.20

Every scene test and strip seed passes on the RTL of this tree, with eye
planes, counters and flags equal to the model (``.ci/run`` on six cores). The
figures of the block are listed below. Positions are the worst error against
the double path in pixels, the margin is the least Y-PSNR of the block minus
that of the double path over both eyes, and the latency is the worst eye-row
latency in row times. The gain is the smaller of the two eyes' gains of the
block's Y-PSNR with strip poses over the model's double path with the job's
poses alone.

.. list-table::
   :header-rows: 1

   * - Test
     - Block Y-PSNR, eye 0 and eye 1 (dB)
     - Gain (dB)
     - Position error (px)
     - Margin (dB)
   * - strip-headturn-default
     - 30.70, 30.84
     - 13.81
     - 0.00206
     - −0.001
   * - strip-headturn-layout
     - 28.28, 28.13
     - 11.15
     - 0.00199
     - −0.003
   * - strip-pitch-layout
     - 29.39, 29.49
     - 8.69
     - 0.00198
     - +0.003
   * - strip-combined-layout
     - 31.03, 31.11
     - 14.19
     - 0.00199
     - −0.009

The timing tests at STRIP_MIN give 1.0017 × W × H at the default build and
1.0094 × W × H at the layout build (``test-top-strip-throughput-default``,
``-layout``), and eye-row latencies of 41.23 and 29.03 row times
(``test-top-strip-latency-default``, ``-layout``). Over all strip tests and
strip seeds the worst position error is 0.00220 px and the least Y-PSNR margin
−0.064 dB (``test-top-strip-change``). The monitor found no strip for 184,
226, 234 and 960 output rows of ``strip-back-layout``,
``strip-knotback-default``, ``strip-mesherror-default`` and
``strip-offset-layout``, whose pixels it did not check (known issues).

12.2 Strip ring
---------------

The generator's strip ring (``fdb_xfm_ring``, architecture document, section
7.10) has a testbench of its own (``make test-xring``), run in Verilator at the
default, small and layout builds (STRIP_MIN 128, 64 and 32) and in the
simulator at the default build. Its
reference, written from the interface document (section 6.6.1) and the
architecture document (sections 7.3 to 7.6), keeps every frame and strip since
reset with unwrapped running rows and strip numbers. It drives the ring as the
core, the read engine and the four forward and four reverse warpers would:

* Jobs with strips enabled and disabled, STRIP_ROWS from STRIP_MIN to 2048,
  and heights that are multiples of STRIP_ROWS, not multiples (a long last
  strip), below STRIP_ROWS (one strip of H rows) and equal to STRIP_MIN. A job
  is taken only when the frame two before it has released all its strips, as
  the two banks allow.
* Pose bursts of up to four entries that alternate between the references,
  each granted only with room for all its entries and credited back by
  ``o_pose_free``. Bursts carry random words, including words 12 to 15, and
  error responses on every beat or on one beat.
* A core that starts each offered strip after a random delay, writes every
  map entry and c0 and c1 of both references and eyes in random order (some
  twice, the last value standing), publishes the forward maps, then the
  reverse ones, and ends the strip. A publish step comes in the cycle of the
  last write of its maps or later, and the end of the strip in the cycle of
  the last publish step or later.
* Forward rows that enter a strip only once its slot shows the strip's
  forward maps, and texture needs that trail the forward rows of their own eye
  and jump to the frame end once that eye has passed a random crop row.

The testbench checks each offer (strip order, bank, first and last flags, the
pose words of both head entries and the use of the job's pose), that an offer
is held while its strip is formed, and that it is never shown early nor later
than the architecture document allows (section 7.10.3). It checks the run
number and all maps and qc of every valid slot, that the valid bits rise
exactly in the third cycle after the publish steps, and that each release
comes in running order, once, never before all four row inputs have passed
the strip's last row, and no later than the cycles of section 7.10.3. It also
checks ``o_take_base``, one ``o_pose_free`` pulse per reference and strip with
strips enabled in the cycle after the strip ends, and ``o_busy``. The ring's own assertions run in every
session. The sessions and the strips they formed at seed 1 are listed below.

.. list-table::
   :header-rows: 1

   * - Session
     - Content
     - default
     - small
     - layout
   * - mixed
     - 24 jobs, 70% with strips, errors on 10% of bursts
     - 85
     - 112
     - 100
   * - wrap
     - 150 short jobs at STRIP_MIN (250 at the layout build), past the wrap of the strip numbers (256) and the running rows (16,384)
     - 361
     - 332
     - 574
   * - slow rows
     - Rows slower than the core, so that four strips are held and both pose buffers fill to eight entries
     - 53
     - 75
     - 258
   * - no strips
     - 16 jobs with strips disabled
     - 16
     - 16
     - 16
   * - reset, after reset
     - A reset between 3,000 and 9,000 cycles into traffic, then 12 jobs from a take in the first cycle after it (strips after the reset)
     - 26
     - 105
     - 175

The mixed session fails unless it had a frame shorter than its STRIP_ROWS, a
long last strip and a failed entry, the wrap session unless both wraps were
passed and every reference released the four strips after the strip number
wrap, and the slow rows session unless a reference held four strips and eight
entries at some time. The test was run once at the default build against
copies of the ring with one planted fault each, listed below, and failed on
each.

.. list-table::
   :header-rows: 1

   * - Planted fault
     - First failure
   * - Forward rows of eye 1 left out of the release
     - A strip released before its rows passed
   * - Texture needs indexed 2 · ref + eye
     - A strip not released in time after its rows passed
   * - A release that needs the forward rows past the strip's last row
     - A strip not released in time after its rows passed
   * - Slot taken as free with four strips held
     - A strip offered before the reference allows
   * - Entry words 8 to 11 taken from the wrong beat lanes
     - Rotation word 8 and translation words of the offer
   * - Failed bit from the second beat only
     - use_job of a strip whose entry failed
   * - Last strip ended at the next multiple of STRIP_ROWS
     - A strip not released in time after its rows passed
   * - Release allowed before the last writes of a strip land
     - Assertion that a released slot holds a formed strip
   * - Forward valid bit set one cycle before the writes land
     - Forward maps of a valid slot
