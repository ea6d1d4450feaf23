==============================
Farandole-DIBR architecture
==============================

1 Design
========

Farandole-DIBR synthesizes both eye views of a headset from two reference
cameras by depth-image-based rendering. Each reference delivers a 10-bit YCbCr
4:2:0 frame and a 12-bit inverse-depth map in DRAM. For every reference and
eye the block warps the depth forward into the eye, filters the warped depth,
and warps the texture back from the reference through it. It then blends the
two references per eye, fills the remaining holes and writes both eye frames
back to DRAM. The method follows "Analysis and Design of a View Synthesis
Engine" (homographies per depth level, forward depth warping with a median
post-filter, reverse texture warping, blending, bilinear hole interpolation and
line buffering) and "A Real-Time High-Quality Complete System for Depth
Image-Based Rendering on FPGA" (section III.B, hole expansion and horizontal
background extrapolation), generalized to full projective warping because the
cameras sit off the eyes' baseline.

Rows are processed once and in order. The whole block runs on one clock
(``i_clk``, 450 MHz in ASAP7) with one synchronous active-low reset. At one
pixel per clock per warper it delivers 2048 × 2048 eye frames at 90 frames per
second with 16% of the cycles left for memory stalls and row turnaround.

Each eye can also write its frame on an output grid given by a mesh in DRAM
instead of on the eye camera's own pixel grid, so that the frame leaves the
block pre-distorted for the display lens. The eye camera still defines the
pinhole view that the block synthesizes, the eye view. Output pixel (X, Y) of
an OUT_W × OUT_H output frame shows the eye view at the position p(X, Y),
interpolated exactly from knots 32 output pixels apart. With the mesh disabled
p(X, Y) = (X, Y) and the eye planes are bit for bit those of release 1.0.

Each reference camera can also carry a camera-to-rig pose per strip of rows,
read from a table in DRAM, so that the rolling-shutter readout of a moving
head is corrected (section 7). With temporal filling, a pixel that neither
reference sees can take the previous frame's output of its eye instead of a
spatial fill (section 8).

The build parameters and their tested ranges are listed below. The frame size
is set per job and may be smaller than the build maximum.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Range
     - Meaning
   * - MAX_WIDTH
     - 2048
     - 256 to 2048, a power of two
     - Largest frame width in pixels
   * - MAX_HEIGHT
     - 2048
     - fixed
     - Largest frame height in rows
   * - BAND
     - 32
     - 8 to 32, a multiple of 4
     - Largest vertical displacement in rows
   * - DEPTH_BITS
     - 12
     - 8 to 12
     - Depth code width
   * - RD_OUTSTANDING
     - 32
     - fixed
     - Read bursts in flight
   * - MESH_ROWS
     - 32
     - 8 to 64, even
     - Rows added to the filtered depth ring and the texture band for the range of one output row

Three builds are shipped and linted: the default, MAX_WIDTH 256 with BAND 8,
DEPTH_BITS 8 and MESH_ROWS 16, and MAX_WIDTH 512 with BAND 8, DEPTH_BITS 12 and
MESH_ROWS 8, which is the build placed and routed with SRAM macros. The
smallest strip height STRIP_MIN follows from BAND and MESH_ROWS (interface
document, section 6.6.1).

2 Block diagram
===============

The units and their instance counts are listed below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Count
     - Function
   * - Control
     - fdb_ctrl
     - 1
     - Register slave, job staging and queue, ISP row counts, flags, counters, completion queue, interrupt
   * - Transform generator
     - fdb_xfm
     - 1
     - Eight maps per frame on one binary64 multiplier and adder, ping-pong banks, bound, weights
   * - Read engine
     - fdb_rd
     - 1
     - AXI4 read master for eight streams (six reference planes, two meshes), 32 IDs, 64-entry reorder buffer, depth FIFOs
   * - Projective evaluator
     - fdb_proj
     - 8
     - Incremental map evaluation, reciprocal, position, in each warper
   * - Forward depth warper
     - fdb_fwd
     - 4
     - One per reference and eye, target pixel, band check, z-test with write-back register
   * - Depth band
     - fdb_dband
     - 4
     - Warped-depth ring of 3 × BAND rows in banked RAM
   * - Post-filter
     - fdb_median
     - 4
     - Read and clear of final rows, 3 × 3 median, written into the filtered depth ring
   * - Filtered depth ring
     - fdb_zring
     - 4
     - One per reference and eye, ZROWS = MESH_ROWS + 4 filtered rows, random reads by the reverse warper
   * - Mesh unit
     - fdb_mesh
     - 2
     - One per eye, knot rows, exact interpolation, row ranges, cell seeds to both reverse warpers of the eye, mesh and pace events
   * - Texture band
     - fdb_tband
     - 2
     - Per reference luma and CbCr ring of TEX_ROWS rows, duplicated per eye reader
   * - Reverse texture warper
     - fdb_rev
     - 4
     - One per eye and reference, walks the output grid, ring releases and admission, source position, bilinear sampling, eye inverse depth, mesh drops
   * - Blender
     - fdb_blend
     - 2
     - One per eye, hole expansion, depth test, distance weights, outside pixels passed black
   * - Hole filler
     - fdb_hfill
     - 2
     - One per eye, narrow-hole interpolation, wide-hole extrapolation, outside pixels treated as the frame edge
   * - Write engine
     - fdb_wr
     - 1
     - AXI4 write master for four streams, output row counters, frame done

Data flows from the read engine to the writer as follows::

                +--------+  depth  +-------+  +---------+  +----------+  +---------+
   AXI read --->| fdb_rd |-------->|fdb_fwd|->|fdb_dband|->|fdb_median|->|fdb_zring|--+
                |        |  (x4)   +-------+  +---------+  +----------+  +---------+  |
                |        |                                                            v
                |        | texture +---------+       2x2 footprints          +---------+
                |        |-------->|fdb_tband|------------------------------>| fdb_rev | (x4)
                |        |  (x2)   +---------+                               +---------+
                |        |  knots  +---------+           seeds                  ^    |
                |        |-------->|fdb_mesh |----------------------------------+    |
                +--------+  (x2)   +---------+                                       |
                                                                                     |
   AXI write <---- fdb_wr <---- fdb_hfill (x2) <---- fdb_blend (x2) <----------------+

   fdb_ctrl (registers, queue, ISP counts) --> fdb_xfm (table banks) --> every stage

3 Row pipeline and flow control
===============================

3.1 Row windows
---------------

A source row s of a reference can land only in target rows s − BAND to
s + BAND. A target row t of the warped depth is therefore final when source
row t + BAND has been warped and its z-test writes have all reached the band.
The median of row t can run once row t + 1 is final.

The reverse warp of eye row t reads luma rows t − BAND − 1 to t + BAND + 1 and,
on even rows, CbCr rows ⌊(t − BAND − 1)/2⌋ to ⌊(t + BAND + 1)/2⌋ + 1, clipped to
the frame. These two windows decide fetch gating, slot release and the window
check of the reverse warper. The hole filler emits eye row t once blended row
t + 2 exists, so eye row t waits for reference rows through t + BAND + 5 in all.
Rows past the last frame row do not exist, so the last rows of a frame are
released when its final source row is done. With the mesh enabled an output row
needs the eye-view rows of its range instead of its own row, and section 3.6
gives the windows that then apply.

3.2 Rings
---------

Each depth band holds 3 × BAND rows, each filtered depth ring ZROWS rows, and
each texture band TEX_ROWS = max(3 × BAND, 2 × BAND + 16) + MESH_ROWS luma
rows and TEX_CROWS = TEX_ROWS / 2 CbCr rows. All are circular buffers
addressed by a running row number that continues across frames. The slot of a row is kept by an increment-and-wrap counter. The ring
sizes are even, so a slot has the parity of its row.

The forward warper starts source row s only when the slot of target row
s + BAND has been cleared by the post-filter. The read engine fetches texture
row R only when R lies below the free limit reported by the texture band,
which is the oldest row still needed by either reverse warper of that
reference plus the ring size. With the mesh disabled, at BAND 8 the texture
ring leaves 13 + MESH_ROWS luma rows beyond the reverse windows, so the read
engine can run several rows ahead of the readers and hide the read latency.
The post-filter writes filtered row r into the ring only once the reverse
warper has released row r − ZROWS.

3.3 Credits and stalls
----------------------

Deep arithmetic pipelines never stall. Each is throttled at its input by a
credit count equal to the free space in the FIFO at its output, so no stall
signal fans out across a multiplier pipeline. Only short stages stall: the
z-test port, the band arbitration and the FIFO boundaries.

The read engine requests a burst only after space for all of its data has
been reserved at the destination (a depth FIFO or a texture ring slot). The
reorder buffer therefore never waits on a consumer, and one stream cannot
block another through it. The write engine issues a burst address only when
every beat of the burst is buffered. The streams of the two eyes are buffered
separately, and neither eye waits for the other except through the shared
depth stream of a reference and, with meshes, through its texture band.
Section 3.7 shows that these waits never close a circle.

3.4 Frame overlap
-----------------

Each stage processes one frame at a time and moves to the next as soon as its
own work for the current frame is done. Jobs fill the two table banks
alternately (job n fills bank n mod 2), and a stage starts frame n when bank
n mod 2 holds job n and the fields that the stage reads are final. Each stage
therefore starts on its own copy of the valid bit. The read engine and the
write engine's packers start at the take, because they need only the job's
addresses and sizes. The forward warpers and post-filters start once the
forward maps are final, each reverse warper once its own map is final, and
the blender and hole filler of each eye once that eye's blend items are
final. The control unit reads the bank only once it is valid. The transform
generator fills the idle bank for frame n + 1 while frame n runs. A bank is
released when the write engine completes its frame, which also waits for the
bank to be valid and for every read stream and post-filter to have finished
the frame. An unlit frame needs no reference row, so its write side can
finish while the forward side still waits for the frame's ISP rows. Each read
stream and post-filter reports its count of finished frames, and the write
engine completes frame n only when every count has passed n. A post-filter
finishes a frame after its forward warper has written back the frame's last
row, so the forward warpers need no count of their own. Errors are collected
per bank so that each frame's completion entry carries only its own flags.

3.5 Signals between units
-------------------------

Every data, valid and event signal that passes from one unit to another is
driven by a register of the sending unit, or by the head of one of its FIFOs
selected by the unit's own read pointer. No input of the sending unit reaches
such a signal in the same cycle, so the receiving unit has the whole period
for the logic behind its port. A ready, or a grant that answers a request,
may be formed combinationally.

A register must not drive more than about 64 loads, counted as cell input
pins through buffers and inverters. A register that would drive more is
replicated, one copy per slice of the word that it selects, gates or
enables. The copies carry the ``keep`` attribute, so that synthesis does not
merge them back into one register. The registers that still exceed the limit
are listed in the known issues.

The depth band is the RAM of its forward warper and post-filter, and its ports
are timed as RAM ports. The warper's read request and write announcement and
the post-filter's request are formed in the requester's cycle, and the band's
read data leave the bank multiplexer behind the RAM outputs.

The signals that cross units combinationally are listed below. The depth is
the longest chain of cells, buffers excluded, from a register of the sending
unit to its output port in the unit's own netlist at the layout build
(``make synth-unit``). A signal that the sending unit also forms from one of
its inputs gives that depth in parentheses.

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
     - Formed from
     - Depth
   * - ``o_dep_ready``
     - fdb_fwd
     - fdb_rd
     - Beat register state and the z-test credit count
     - 6 (1)
   * - ``o_band_ren``, ``o_band_wnext``
     - fdb_fwd
     - fdb_dband
     - Z-test op register, write-back register and band hold
     - 9 (2)
   * - ``o_pf_req``
     - fdb_median
     - fdb_dband
     - Row state and read queue count
     - 2
   * - ``o_pf_gnt``
     - fdb_dband
     - fdb_median
     - Warper read and write announcement against the post-filter word
     - 7 (7)
   * - ``o_pix_ready``
     - fdb_blend
     - fdb_rev
     - Window space and the other reference's valid
     - 3 (1)
   * - ``o_ready``
     - fdb_hfill
     - fdb_blend
     - Free line buffer slot and run table space
     - 2
   * - ``o_ready``
     - fdb_wr
     - fdb_hfill
     - Pixel register, ring space and descriptor queue space
     - 3 (3)
   * - ``o_job_take``
     - fdb_xfm
     - fdb_ctrl
     - Generator state and the valid bit of the job's bank
     - 3 (3)
   * - ``o_busy``
     - fdb_fwd, fdb_median, fdb_xfm
     - fdb_ctrl, through the OR in fdb_top
     - Frame, queue and pipeline state
     - 4

The reverse warper's ``o_med_ready`` of release 1.0 is replaced by the
filtered depth ring's ``o_wr_ready`` and the warper's ``o_seed_ready``. Their
depths at the layout build are measured by ``make synth-unit``.

The registers replicated under the load limit are listed below.

.. list-table::
   :header-rows: 1

   * - Register
     - Unit
     - Copies
     - Loads of one copy
   * - ``row_load_r``
     - fdb_proj
     - 36
     - Half of one map entry
   * - ``map_bank_r``
     - fdb_fwd, fdb_rev
     - 36
     - Half of one map entry in the bank multiplexer
   * - ``start_bank_r``
     - fdb_rev
     - 3
     - Frame width, frame height, or the bank valid and sequence check
   * - ``fwd_bank_r``, ``pf_bank_r``
     - fdb_dband
     - EWORD_BITS / 64, rounded up
     - 64 bits of the read data multiplexer
   * - ``t_odd_r``, ``t_top_is_center_r``, ``t_bottom_is_center_r``
     - fdb_median
     - EWORD_BITS / 16, rounded up
     - 16 bits of the triple multiplexers
   * - ``read_eye_r``
     - fdb_wr
     - 8
     - 32 bits of the beat multiplexer
   * - ``code_r``
     - fdb_proj
     - 3
     - One code multiplier
   * - ``m_hit_copy_r``
     - fdb_fwd
     - WORD_PIX / 2
     - Two lanes of the write-back forwarding multiplexer
   * - ``line_raddr_r``, ``yfill_raddr_r``, ``cfill_raddr_r``
     - fdb_hfill
     - One per line buffer and filled row
     - Read address of one RAM wrapper (8 macros at the layout build)
   * - ``d1_slot_r``
     - fdb_hfill
     - 4
     - Centre valid bit, Y, Cb and Cr, or q of the line buffer multiplexer

3.6 Row order with a mesh
-------------------------

With the mesh enabled, output row Y of an eye needs the eye-view rows of its
range rather than row Y. The mesh unit of the eye forms the range of every
output row from the knot column values of that row, clamps it to rows 0 to
H − 1 and marks a row whose knots all lie above or below the view as unlit
(interface document, section 6.2.2). Every report, admission and flag test
uses the clamped range, so a frame never asks for a row of the next frame. The
unit then sends the range and one seed per cell to both reverse warpers of the
eye, each over its own FIFO.

Each reverse warper keeps two releases, the oldest filtered row it holds in its
ring and the oldest texture row it needs. When it takes a lit row's range it
moves them to lo_eff and lo_eff − BAND − 1 (and the matching CbCr row) before
the row is admitted, and for a frame's first row too, so that rows which no
output row needs stream through the rings. A release never moves back. A
range that starts above the release is held from the release on, a range wider
than the ring is held through y_top = lo_eff + ZROWS − 1 only, and the pixels
outside the held rows become holes, counted as mesh drops. The new releases
take effect once the last ring and texture read of the previous row has
issued, as release 1.0 moves its texture need after a row's last band read. At
the frame's end they move to the frame's last row plus one, never into the
next frame.

The row is admitted once the ring holds filtered rows through y_top − 1, with
row y_top complete or in progress, and the texture band the rows of the row's
luma and CbCr windows. A cell of the row that can reach row y_top while that
row is still being written starts only once the ring has written every column
that the cell can read there. The cell's first and last pixels bound those
columns, because p is linear along a cell. The warper thus follows the
post-filter a cell behind within a row, as the stream of release 1.0 did,
instead of a whole row behind. A luma window spans
at most ZROWS + 2 · BAND + 2 rows, and the texture band holds
TEX_ROWS ≥ ZROWS + 2 · BAND + 12 luma rows at every BAND, so each window fits
with 10 luma rows and 3 CbCr rows to spare and admission never waits for a row
that the band cannot hold. An unlit row is not admitted, and it neither moves
the releases nor waits. With the mesh disabled every range is the row itself,
and the order is that of section 3.1.

The rings of one reference and eye are listed below.

.. list-table::
   :header-rows: 1

   * - Ring
     - Rows
     - Written by
     - Released by
   * - Depth band
     - 3 × BAND
     - Forward warper
     - Post-filter, as it reads and clears a final row
   * - Filtered depth ring
     - ZROWS = MESH_ROWS + 4
     - Post-filter
     - Reverse warper, at lo_eff of each lit row
   * - Texture band, luma (shared by the two eyes)
     - TEX_ROWS = max(3 × BAND, 2 × BAND + 16) + MESH_ROWS
     - Read engine
     - Both reverse warpers of the reference, at lo_eff − BAND − 1
   * - Texture band, CbCr (shared by the two eyes)
     - TEX_ROWS / 2
     - Read engine
     - Both reverse warpers of the reference, at ⌊(lo_eff − BAND − 1)/2⌋

For a radial pre-distortion p = c + (X − c) · (1 + k · r²), with r normalized
to the half height h, the range of the top output row is about k · h rows. At
2048 rows MESH_ROWS 32 therefore covers k up to about 0.03, which is 6%
displacement at the corners. A stronger lens needs a larger MESH_ROWS or
leaves a residual for the display.

3.7 Progress with two meshes
----------------------------

The two forward warpers of a reference share its depth stream, the two reverse
warpers of a reference share its texture band, and the two eyes' meshes may
place the same output row at different eye-view rows. The waits therefore
couple the eyes in eye-view rows. Every wait in the block is listed below, and
section 7.5 adds the waits of per-strip poses.
Rows are running rows, which number the rows of every ring alike because
every frame passes all H rows of its frame through each ring.

.. list-table::
   :header-rows: 1

   * - Waiter
     - Waits for
     - Until
   * - Forward warper (r, e)
     - Depth beats of reference r
     - The ISP row is ready, and the other forward warper of r has room in its depth FIFO
   * - Forward warper (r, e) starting source row s
     - The band slot of target row s + BAND
     - Post-filter (r, e) has cleared band row s − 2 · BAND
   * - Post-filter (r, e) reading band row j
     - Band row j final
     - Forward warper (r, e) has finished source row min(H − 1, j + BAND)
   * - Post-filter (r, e) writing filtered row t
     - A ring slot
     - Reverse warper (e, r) has released row t − ZROWS
   * - Reverse warper (e, r), admission
     - Ring rows through y_top
     - Post-filter (r, e)
   * - Reverse warper (e, r), admission
     - Texture rows of its windows
     - Read engine, texture streams of r
   * - Read engine, texture streams of r
     - A free slot
     - The ISP row is ready, and both reverse warpers of r have released the slot's old row
   * - Reverse warper (e, r)
     - Seeds
     - Mesh unit e, which waits for room in the seed FIFOs of both warpers of eye e and for knot rows
   * - Reverse warper (e, r)
     - Output credits
     - Blender e, which pairs the pixels of both warpers of eye e and passes them to the hole filler and the write engine
   * - Read engine, mesh stream of e
     - A free knot row
     - Mesh unit e has finished with an older knot row
   * - Read engine, any stream
     - A free ID and reorder entry
     - The slave returns the RLAST of an outstanding burst, or the data of an earlier burst has arrived, which waits on nothing in the block

Releases never wait on admission. A reverse warper moves its releases when it
takes a row's range, before it checks the row for admission. The new values
take effect once the reads of the previous row have issued, and those reads
leave a pipeline that never stalls a fixed number of cycles after the row's
last pixel entered it, which happened before the new row was checked. A
warper that waits for admission has therefore released everything below
lo_eff, whatever the wait.

Within an eye the waits point back along the output stream. The two reverse
warpers of an eye receive the same items from the mesh unit and the blender
joins their pixels in order, so a warper that waits for seeds or for output
credits waits for the other warper at the same or an earlier output pixel. A
warper that waits for seeds is ahead of the other in the stream and one that
waits for credits is behind it, so the two never wait on each other. The
hole filler waits only for blended rows up to two rows below the one it emits,
and the write engine only for the AXI slave. Both warpers see the same ranges,
and lo_eff never decreases along the output rows, so the warper that is behind
holds a release no later than the one ahead.

The warper with the oldest release can always be admitted. Let m be the
smallest release of the four reverse warpers, held by warper (e, r) at lit
output row Y, so that lo_eff(Y) = m and y_top(Y) ≤ m + ZROWS − 1. Every other
release is at least m.

* Ring. Post-filter (r, e) may write every filtered row below m + ZROWS, which
  covers y_top. To emit filtered row y_top it reads band row y_top + 1, which
  is final once the forward warpers of r have finished source row
  m + ZROWS + BAND. Each post-filter (r, e′) of the reference may clear band
  rows through its own release plus ZROWS, at least m + ZROWS, so both forward
  warpers of r may start every source row through m + ZROWS + 2 · BAND. That
  covers the rows needed with BAND rows to spare, and both warpers keep the
  shared depth stream moving up to them. The forward warpers' remaining waits
  are on the ISP and on band rows older than the row they start, which is
  release 1.0's forward loop.
* Texture. The free limit of reference r lies at least m − BAND − 1 + TEX_ROWS
  luma rows, while the row needs rows through y_top + BAND + 1 ≤
  m + ZROWS + BAND. Since TEX_ROWS ≥ ZROWS + 2 · BAND + 12, every needed row
  lies below the limit, and the CbCr rows likewise. The texture streams then
  wait only for the ISP, for IDs and for reorder entries.
* Partner. If warper (e, r) waits for seeds or credits instead, it waits for
  the other warper of its eye, whose release is at most m and so equal to m.
  The two points above apply to that warper with its own reference.

Every wait of the warper with the oldest release is thus either on a strictly
older eye-view row, or on a resource whose release does not depend on the
waiter, and its release advances. Because the oldest release always advances,
no set of waits can close a circle, for any pair of meshes. The cases below
are covered by the same argument.

* One eye many rows above the other. The eye with the lower release proceeds.
  The other eye waits until those releases let the forward path reach its
  rows. That wait is long, and the pace event reports it, but it is not
  circular.
* A mesh that goes back. lo_eff never decreases, so admission never needs a
  released row, and the rows above lo_eff are mesh drops.
* A range wider than the ring. y_top caps the held rows at lo_eff + ZROWS − 1,
  which the ring point above covers.
* Frame boundaries. A warper that has finished frame n holds no row of frame
  n + 1, and the bank of frame n + 1 depends only on frame n − 1 completing.

3.8 Pace and ring slack
-----------------------

An eye walks one output row in OUT_W cycles, while the forward path of a
reference starts at most one source row in W cycles. Let the front be the next
source row that the forward path starts. A reverse warper at lit row Y is
admitted only once the front has passed y_top + BAND + 1, because filtered row
t needs band row t + 1, which is final after source row t + 1 + BAND. With
ring release z, the eye holds the forward path when the front reaches
z + ZROWS + 2 · BAND + 1 (section 3.7). Its texture need holds the other eye's
texture when the front reaches z + TEX_ROWS − BAND − 2, which the CbCr ring
sets two rows below the luma ring. The eye can thus lag the front by

    C = ZROWS + min(2 · BAND + 1, max(2 · BAND, BAND + 16) − 6)

rows beyond its release before it holds anything shared. Take a row Y0 at
which the eye has caught up with the front and waits for it. From there the
eye walks one output row per OUT_W cycles and the front moves
(Y1 − Y0) · OUT_W / W rows by row Y1, so the eye holds nothing at Y1 while

    lo_eff(Y1) ≥ y_top(Y0) + (Y1 − Y0) · OUT_W / W − (C − BAND − 3)

With σ = y_top(Y0) − lo_eff(Y0), the part of the ring that row Y0 holds, the
slack is C − BAND − 3 − σ rows. A rule that tests y_lo alone, as the pace
event does, must allow for the widest held range, σ = ZROWS − 1, which leaves
a slack of

    S = min(BAND − 1, max(BAND, 16) − 8)

rows. S does not depend on MESH_ROWS, because in the worst case the MESH_ROWS
rows added to the rings are taken up by the range of row Y0 itself. A rule
that tested y_top(Y0) in place of y_lo(Y0) would have the slack
ZROWS + min(BAND − 2, max(BAND, 16) − 9) for every mesh.

The mesh unit raises its pace event with this slack (interface document,
section 6.2.3), so the event is sound for every held range.

A mesh that keeps pace lets both the frame time and the latency targets hold
(section 6). Radial pre-distortion and separable minification keep pace when
the eye view is chosen so that the mesh spans its rows. A mesh that magnifies a
region vertically, such as a zoom or a guard band, falls behind. It runs
correctly but slower, its eye holds the forward path and through it the other
eye, and the pace event reports it.

3.9 Running row numbers
-----------------------

The rings are addressed by running numbers, which count the rows that have
passed through a ring since reset and continue across frames. Running luma
rows, filtered depth rows, band rows, the ring releases and luma needs of the
reverse warpers, the luma frame bases and the luma free limits are ROW_BITS
(14) bits wide. Running CbCr rows, the CbCr needs and frame bases, and the
CbCr free limits are CROW_BITS (13) bits wide. Running knot rows and the knot
free limit of a mesh unit are KNOT_ROW_BITS (3) bits wide. The three widths
are plain literals in ``fdb_pkg``, and ``fdb_top`` refuses to elaborate if
one is too narrow for the bounds below or CROW_BITS is not below ROW_BITS.
Frame-relative numbers are not running numbers: the ISP row counts and the
rows of a frame (y_lo, y_hi, lo_eff, y_top and the relative releases) are
compared by magnitude within their frame, and frame sequence numbers, the
ISP's among them, through their 16-bit difference.

No unit compares two running numbers by magnitude. It takes their difference
at the width of the numbers and tests its sign or its range, which gives the
true order while the true distance d between them lies in
−2^(w − 1) ≤ d < 2^(w − 1) for width w.

Each unit works on one frame at a time, and a table bank is loaded with job
n + 2 only after the write engine has completed frame n (section 3.4), so no
unit starts frame n + 2 before the others have finished frame n. Two running
numbers of one ring therefore lie in frames n and n + 1, which hold at most
MAX_HEIGHT rows each. A number of a unit at the start of frame n is at least
the base of frame n. A number of a unit at the end of frame n + 1 is at most
two frames later, and this is reached by a release that jumps to the end of
its frame and by a frame base that steps there. A free limit adds the ring
size to a release, and the texture band is the largest ring at every build
(TEX_ROWS is above 3 · BAND and ZROWS). The largest distance between two
compared numbers is therefore

    ROW_SPAN = 2 · MAX_HEIGHT + TEX_ROWS

which is 4,224 rows at the default build, so ROW_BITS must satisfy
2^(ROW_BITS − 1) > ROW_SPAN. MAX_HEIGHT is 2048 at every build, so ROW_BITS
is 14, and the numbers wrap every 16,384 rows (8 frames of 2048 rows). At 13
bits the bound is already missed by the texture needs alone. An eye whose mesh
leaves two frames unlit can finish both while the other eye of the reference
waits for the ISP at the first row of the first frame. Their needs are then
2 · MAX_HEIGHT rows apart, which 13 bits read as the opposite order, so the
texture band would free rows that the waiting eye still needs.

A CbCr number advances half as fast as a luma number, so its distances are at
most CROW_SPAN = ⌈ROW_SPAN / 2⌉ (2,112 CbCr rows at the default build), and
CROW_BITS (13) satisfies 2^(CROW_BITS − 1) > CROW_SPAN. Frame heights are
even, so a CbCr frame base or need is bits CROW_BITS to 1 of the luma one, and
the CbCr numbers wrap at the same frame boundary as the luma numbers.

The bank rule assumes that the write engine completes a frame only after the
forward path has finished it. A frame whose output rows are all unlit needs
no reference row, so the write engine can complete it while the read engine
and the forward warpers still wait for the ISP (known issues). Running
numbers up to 2^13 − 1 rows (2^12 − 1 CbCr rows) apart still compare
correctly, which covers three
frames and the ring, and the range assertions below stop a simulation that
goes further than the bound.

A mesh stream fetches a knot row only below the free limit of its mesh unit,
which is the number of knot rows the unit has consumed plus KNOT_SLOTS (3).
The unit consumes only rows it has loaded, and it loads only rows the stream
has fetched. The stream's next knot row, the row being loaded and the free
limit therefore lie within KNOT_SLOTS of each other in every frame, and
KNOT_ROW_BITS must satisfy 2^(KNOT_ROW_BITS − 1) > KNOT_SLOTS, which 3 bits
do. A frame has ⌈OUT_H / 32⌉ + 1 knot rows, so the knot rows wrap every 8
knot rows, within the first frame of every mesh of 224 output rows or more,
and any test with a mesh exercises the wrap.

The distances formed by the units are listed below. Each unit asserts the
range of its own distances.

.. list-table::
   :header-rows: 1
   :widths: 16 40 30 14

   * - Unit
     - Distance
     - Range in rows
     - Assertion
   * - ``fdb_rd_stream``
     - Luma free limit minus the stream's next row
     - 0 to ROW_SPAN
     - ``a_free_distance``
   * - ``fdb_rd_stream``
     - CbCr free limit minus the stream's next CbCr row
     - 0 to MAX_HEIGHT + TEX_CROWS
     - ``a_free_distance``
   * - ``fdb_rd_stream``
     - Knot free limit minus the stream's next knot row
     - 0 to KNOT_SLOTS
     - ``a_free_distance``
   * - ``fdb_tband``
     - Texture need of one reverse warper minus that of the other
     - ±2 · MAX_HEIGHT luma, ±MAX_HEIGHT CbCr
     - ``a_need_distance``
   * - ``fdb_zring``
     - Row being written, and rows complete, minus the release
     - −2 · MAX_HEIGHT to ZROWS
     - ``a_ahead_range``, ``a_held_range``
   * - ``fdb_rev_row``
     - Ring rows complete minus the frame base
     - −2 · MAX_HEIGHT to MAX_HEIGHT + ZROWS
     - ``a_zdiff_range``
   * - ``fdb_rev_row``
     - Texture rows complete minus the frame base
     - −2 · MAX_HEIGHT to MAX_HEIGHT + TEX_ROWS, half of each for CbCr
     - ``a_ldiff_range``, ``a_cdiff_range``
   * - ``fdb_fwd``
     - Rows cleared by the post-filter plus 2 · BAND, minus the next row announced
     - 0 to 2 · BAND
     - ``a_margin_range``
   * - ``fdb_median``
     - Source rows finished minus the source row that makes the band row final
     - −MAX_HEIGHT to 3 · BAND
     - ``a_final_distance``
   * - ``fdb_rev_rel``
     - CbCr frame base and need minus the luma ones halved
     - 0
     - ``a_cbase_half``, ``a_cneed_half``
   * - ``fdb_mesh_load``
     - Knot free limit minus one, minus the knot row being loaded
     - 0 to KNOT_SLOTS − 1
     - ``a_row_free``

4 Units
=======

4.1 Transform generator
-----------------------

For a source camera S and a destination camera D with relative rotation R and
translation t (D coordinates = R · S coordinates + t), a source pixel
x = (u, v, 1) with inverse depth w maps to the homogeneous point
K_D R K_S⁻¹ x + w K_D t. With w affine in the code d, the forward map is
H(d) = H0 + d · H1 with H0 = K_D R K_S⁻¹ + w_far K_D t e3ᵀ and
H1 = Δw K_D t e3ᵀ, whose only non-zero column is the third.

The reverse map takes an eye pixel and the reference code stored for it back
to the reference. With R′ = Rᵀ, t′ = −Rᵀt, M = K_S R′, e = K_S t′, n the third
row of R′ and x̃ = K_D⁻¹ x, the homogeneous reference point is
(M + w (e nᵀ − t′z M)) x̃. It is affine in w with a full increment matrix whose
third row is zero, so its third component W = n · x̃ does not depend on the
depth. The eye-frame inverse depth of the pixel is w W / (1 − w t′z).

The generator composes the relative poses from the four camera-to-rig poses,
inverts the intrinsics and forms the four forward and four reverse maps on one
pipelined binary64 multiplier and one adder, sequenced by a constant microcode
table. Reciprocals and square roots use Newton-Raphson iterations on the same
datapath. Per frame it also computes:

* the vertical displacement bound of each forward map, from the four corners
  and the stationary point of v′ − v down each side column at both extreme
  codes, and the pose flag when a bound exceeds BAND;
* the blend weight of each reference per eye from its distance to the eye,
  exactly one for a reference at zero distance and one half each when both are;
* the constants of the eye inverse-depth formula for each reverse map;
* the hole expansion direction of each reference and eye, from the side on
  which the reference centre lies in the eye frame.

The arithmetic formats and the operation order are given in the accuracy
document.

The microcode table holds three programs: the frame part, the frame part with
its first strip, and the strip part (section 7.6). The generator issues at
most one instruction per clock, in order, with a scoreboard on the 256
registers of the bank being formed. Every unit returns its
result nine cycles after its operands are registered, and a dependent
instruction can issue twelve cycles after its producer. The multiplier spends
six of those cycles on the mantissa product, whose final add is split into
four 28-bit chunks. The seventh normalizes the product and forms the guard and
sticky bits. The eighth rounds, incrementing the fraction in 13-bit chunks
while the exponent range is checked for both outcomes of the rounding, and the
ninth packs. The rounding has its own stage because, in the stage after the
product, it missed the clock in the whole-block synthesis of the layout build.
The adder orders its operands by exponent in its first stage and finishes the
magnitude compare in its second, where equal exponents with a larger second
operand swap the pair before alignment. The third stage adds in three 19-bit
parts, the upper two for both carries in. The sum is rounded over two stages
(the low 27 bits of the mantissa, then the high part with their carry), its
exponent range is checked in the eighth and it is packed in the ninth. The
maximum of the helper unit likewise compares in 16-bit chunks in its first
cycle and selects in its second. The table conversion takes five.

Each program runs in phases, in this order of priority: the forward maps of
both references, reverse maps 0 to 3 one phase each with their eye inverse-
depth constants (g goes with map 0), the blend items, and the bounds. A
program has only the phases of its part. The blend items of eye e are its
weight and the expansion directions of reverse maps 2e and 2e + 1. Each phase
ends with a PUBLISH instruction that names its tables, so each reverse warper
can start as soon as its own map is final. The microcode generator issues in
every cycle the ready operation of the earliest phase, and within a phase the
one with the longest dependent path to the end of the part, so later phases
fill the issue slots in which no earlier operation is ready and the long
reciprocal and bound chains start early. The schedule never waits on data
longer than planned, so every job and every strip takes the same number of
cycles to each step, except where a pose word waits for its entry. Section 7.6
lists them.

The reverse path does not need its map before reference row BAND + 5 has
been warped. The bounds, which only the pose event reads, come last in a
strip.

The generator shadows the job into the bank at the take, sets the bank's
loaded bit and clears every derived field, and it raises the bank's valid bit
when the program of the take ends. A release clears the loaded, forward, reverse,
blend and valid bits at the next clock edge and leaves the other fields as
they are. Reset clears these bits of both banks and abandons an item in
progress, whose bank stays invalid with partly written fields.

A bound candidate whose point lies behind the eye (W ≤ 0 at a frame corner)
saturates the bound at 65535 and so sets the pose flag. Skipping such a point
would leave the bound below the true maximum, because a line of W = 0 then
crosses the frame.

4.2 Read engine
---------------

Nine streams are read: luma, CbCr and depth of each reference, the mesh of
each eye and the pose tables (section 7.7). Each request is a 256-byte INCR
burst, shorter at a row end, with one of 32 IDs. A round-robin arbiter picks
among streams whose next row is ready and whose destination space is reserved,
while an ID and room in the reorder buffer are free. Beats land in the reorder
RAM, and bursts retire in allocation order at one beat per clock. Depth beats
go to one FIFO per forward warper. Texture beats are written into the texture
band of their reference. An error response replaces the burst's data with
zeros, which reads as invalid depth or black texture.

The six streams are numbered 3r + p, with p = 0 for luma, 1 for CbCr and 2
for depth of reference r. Each stream keeps its own frame counter, starts
frame n when bank n mod 2 holds job n (from the take, before the tables are
complete), and latches the frame's size, plane address, stride and ISP frame
number in the next cycle. A grant is registered in the stream and moves its
burst position one cycle later, so the arbiter drives a single register per
stream. A stream moves to frame n + 1 two cycles after the grant of the last
burst of frame n, so the streams of one reference may be in different frames.
The request of each stream is registered, so a change of the ISP counters
takes effect two cycles later and a change of a free limit three cycles later,
because the free limit is registered first. A stream that was granted does not
request in the next two cycles. Addresses and strides are kept in 256-byte
lines, so the row step adds 32 bits.

The reorder RAM holds 256 whole 256-bit beats, because a knot beat uses every
bit, and the texture and depth samples are taken from a beat as it leaves. It
is divided among the 64 entries of an order table, and entry e owns beats 4e
to 4e + 3. A grant takes the next entry in allocation order, or the next two
for a burst of five to eight beats, and the lowest free ID. The ID records its
entries and counts its beats, and each beat is written at its entry and beat
number. The fixed four-beat entries keep the write address a select rather
than an add, and they hold 64 bursts of four beats (a 64-pixel row) or 32 of
eight. An ID held until its burst retires would allow only 32 bursts, 128
beats at a 64-pixel row, which is too few to cover reads of 600 cycles. The
table holds the stream, word block, ring slot, row end and bank of each
entry. A pose burst keeps its reference in the ring slot field.

When the RLAST beat of a burst is registered its ID is free again, and its
entries are marked complete with the error flag of the whole burst. The
oldest entry retires once complete, and its beats leave at one per clock in
allocation order, with no gap between complete entries. When the burst is
the oldest, its first beat reaches the texture band 4 cycles after RLAST is
accepted and the depth FIFO output 6 cycles after it. Each of the four depth
FIFOs holds 64 beats in RAM plus three in its output stage. Space for a whole burst is
reserved in both FIFOs of the reference when the burst is granted and freed as
the warper takes each beat. Texture beats are written as 160-bit words of
sixteen 10-bit samples (Cb at even and Cr at odd samples for CbCr), and the
count of complete rows increments in the cycle after the row's last write.

Each stream reports a count of its finished frames to the write engine
(section 3.4). The order table marks the entry that ends a stream's frame,
the upper entry of a two-entry burst, and the stream's count advances two
cycles after that entry's last beat leaves the reorder RAM. Because entries retire in
request order and only once their burst's RLAST beat is in, every burst of the
frame has returned by then, and each failed one has raised its error pulse
with its first beat. A frame that reads nothing (a mesh stream with the
mesh disabled, the pose stream with strips disabled) is marked per bank at
its start and counted as soon as the count reaches it. The banks keep a stream
within two frames of its count, so one mark per bank suffices. Retirement
never waits for a completion, so the counts cannot hold up the reads they
count.

The mesh streams are numbered 6 + e for eye e. A mesh stream starts frame n
like the others, reads NKR knot rows of NK · 8 bytes rounded up to whole beats
when the job has the mesh enabled and none when it has not, and delivers its
beats to the mesh unit of its eye in row order. Its only gate is the mesh
unit's free limit in running knot rows, which reserves the space for a whole
row, so a mesh is never held back by the ISP and never waits on a consumer.
Running knot rows continue across frames like the other running rows.

4.3 Projective evaluator and forward warper
-------------------------------------------

The evaluator computes A = H0 · (x, y, 1) and B = H1 · (x, y, 1) incrementally
along the row, reloading the sums every 64 pixels from exact products of one
multiplier shared within the evaluator, and forms (X, Y, W) = A + d · B with
three multiplies. It takes 1/W from a 1024-entry table on the normalized
mantissa and one Newton-Raphson step, and forms u = X/W and v = Y/W with two
more multiplies. Every multiplier wider than 18 bits has at least two pipeline
stages, and no divide is used. The first stage of a multiplier forms the Booth
rows and half of the carry-save tree, and the next ends the tree in front of
the final add. That add and the other wide adds on late paths of the
evaluator, the reverse warper, the blender and the table conversion of the
transform generator are Brent-Kung prefix adders (fdb_add) whose steps are
kept through synthesis, because synthesis built a plain ``+`` of that width
as a ripple chain that missed the clock.

The forward warper skips code 0 and points with W ≤ 0, rounds the evaluator's
product to the nearest target pixel in one step and writes the source code
there. The evaluator gives, beside u and v, the first bit that the rounding of
each drops, and the warper subtracts it from the half-pixel offset that it adds
to u and v when it forms the target pixel. A target outside the
frame is dropped silently, and a target row farther than BAND from the source
row is dropped and counted. The z-test keeps the larger code, which is the
nearer surface: for points on one eye ray a larger reference code is nearer to
the eye too, because every reference views the scene from in front of the eye
plane. The band is read and written in words of 16 entries. The warper holds the
most recent word in a write-back register, merges back-to-back hits on it
without a RAM access, and forwards pending write data to any read of the same
word still in flight. At the end of every source row the register is written
back, and the row is reported warped only when every pending write has reached
the band.

The evaluator never stalls. A pixel leaves PROJ_LAT (16) cycles after it
enters, and a row is announced at least PROJ_ROW_SETUP (16) cycles before its
first pixel. One shared 13 × 48-bit multiplier of two stages forms the reseed
values and the six row terms, with the row setup taking priority. Three
multipliers of three stages form d · B, 13 × 64 bits for X and Y and 13 × 52
bits for W, whose product is kept only to the width of the sum. Two
40 × 32-bit multipliers of two stages form the position products. X, Y and W are reduced
to signed 52 bits, and a pixel with W ≥ 2^47 is not mapped because W must fit
the 48-bit reciprocal input. The reciprocal accepts one operand per clock
and answers RECIP_LAT (8) cycles later.

In the reverse warpers the evaluator is built with the mesh parameter set.
It then reloads its sums at the first pixel of every 32-pixel cell from the
cell's seed, A = H0 · (x, y, 1) and B = H1 · (x, y, 1), and adds the
increments H0 · (dx, dy, 0) and H1 · (dx, dy, 0) per pixel. The position and
step have MESH_FRAC = 18 fraction bits, so the sums carry 18 more fraction
bits than in forward use. They are truncated back to the forward formats and
then pass through the same code products as in forward use. Exact seeds and
exact increments make the running sums equal the direct products, so the position error stays that of the table
entries and the reciprocal (accuracy document, section 5.1). The shared
multiplier, a 32 × 48-bit multiplier of three stages in this use, forms 24
products per cell (each term from x, y, dx and dy) at one product per clock,
and no row terms are needed. A seed may be given once the previous cell's
first pixel has entered, and a cell's first pixel enters no earlier than
PROJ_CELL_SETUP (30) cycles after its seed. A seed job reads the map of the
last announced row, so a row is announced only after the last seed job of the
row before has ended, and its first seed follows the announcement by at least
one cycle. For integer positions, which the mesh disabled gives, every output
equals release 1.0's bit for bit.

The evaluator samples its map in the cycle of the row announcement. The map
is registered in every cycle, and the 18 entries of the announced row are
loaded from that register one cycle later by 36 copies of the announcement,
one per half entry, so that no single net enables every entry. The setup job
reads its first entry two cycles after the announcement.

The forward warper starts source row R (a running number across frames) only
when R + BAND lies below the post-filter's count of cleared rows plus
DBAND_ROWS. The count is registered on arrival and the check is registered
too, so a cleared slot allows an announcement two cycles later. The first row of a frame waits PROJ_ROW_SETUP + 5 cycles, three of which find its strip, and later
rows are announced while the previous one is fed. The announcement is
registered once more on its way to the evaluator, and it still arrives at
least 17 cycles ahead of the row's first pixel. The evaluator input is throttled by a credit of PROJ_LAT + 4,
the size of the z-test queue. A pixel
is checked in this order: invalid code or failed evaluation (skipped), target
outside the frame (skipped), target row beyond the band (dropped and
counted), z-test. The drop pulses come in pixel order, 19 cycles after the
pixel entered the evaluator or later. The z-test accepts one pixel per clock
and loses one cycle per source row for the write-back, plus one cycle for each
post-filter hold.

The warper takes the four strip slots of its reference on ``i_strip``
(section 7.3) and uses the maps of eye INDEX mod 2. For the next source row y
of its frame it forms the strip k = min(y >> log2 STRIP_ROWS, NS − 1), the
running strip number strip_base + k of the frame's bank and the slot, that
number mod 4, in three register steps. The row is announced only once that
slot shows the forward maps with that running number, which is checked one
cycle ahead, so every row and not only the first of a strip waits for its
maps. The slot select is copied once per half map entry like the bank select
of release 1.1, and it moves to the next row's slot only after the evaluator
has sampled the announced row's map. The first row of a frame is therefore
announced three cycles later than in release 1.1, and later rows are still
announced while the row before is fed. With strips disabled the frame's one
strip sits in slot strip_base mod 4, so the same logic runs.

The tag of a row is k mod 2. It is taken at the announcement and then travels
with every pixel of the row through the evaluator and the z-test queue. The
z-test orders entries by the key {code, inverted tag} in the band read, the
write-back merge and the forwarded write-back alike, and writes the winning
code with its tag. The count of source rows warped (``o_done_rows``) is the
generator's release input. A row is counted only once its write-back has
reached the band, which is after its last pixel has left the evaluator, and
an assertion checks that order. Further assertions require that the slot of
a row is valid with the row's running number when the row is announced, and
that it stays so until the row is counted.

4.4 Depth band and post-filter
------------------------------

Each depth band holds 3 × BAND rows of MAX_WIDTH codes in banks interleaved by
word, each a one-read one-write RAM. The forward warper has priority. The
post-filter reads and clears whole words of the oldest final row, taking any
bank that the forward warper leaves free within a short look-ahead, and wins a
bank after a bounded number of refused cycles, so both sides always progress.
Clearing on read leaves every slot empty before its next use. After reset a
sweep clears every band word before the first frame can start.

The post-filter keeps the two previous rows in its own line buffers and
outputs the 3 × 3 median of every pixel. Holes enter the median as code 0, so a
pixel stays a hole when five or more of its nine neighbours are holes, and
one-pixel cracks close. Outside the frame the window repeats the edge row or
column.

A band entry is a code with the strip tag of its source row, DEPTH_BITS + 1
bits with the tag in the lowest bit, and its key is the entry with that bit
inverted. An empty entry is all zero, which is code 0 with tag 0. A band word
holds 16 entries (EWORD_BITS = 16 × (DEPTH_BITS + 1) bits), lane l in bits
l · (DEPTH_BITS + 1) upward, and the line buffers and the filtered depth ring
use the same word format.

The RAM wrapper tiles the wider words like any other. At the layout build a
band bank of 192 words of 208 bits takes twelve 64x64 register files (three
rows of four), a post-filter line buffer of 32 words five 32x46 register
files, and a filtered depth ring of 384 words 24 64x64 register files. Without
the tag they took 9, three 64x64 and 18, so the tag adds 22 macros to each
reference and eye and 88 to the block (``make synth-unit SYN_BUILD=layout``).

Word w of a row is placed in bank w mod 4 at address {slot, w / 4}, so each
of the four banks holds DBAND_ROWS × WORDS_PER_ROW / 4 words of 16 entries. This
address split is why MAX_WIDTH must be a power of two. The initialization
sweep writes one address per cycle in all banks at once and takes 3,072
cycles at the default build, 96 at 256/8/8 and 192 at 512/8/12. A post-filter
request is granted in a cycle in which the warper neither reads the same bank
nor has announced a write to it. After four refused cycles the band holds the
warper for one cycle, so a post-filter request is granted within five cycles.

The post-filter reads row j of a frame once the warper's count of flushed rows
shows source row min(H − 1, j + BAND) done. Reading row j emits filtered row
j − 1, and the last row of the frame is emitted from the line buffers alone.
Band words pass a four-word queue, the two line buffers (one-read one-write
RAMs of WORDS_PER_ROW words) and a two-entry queue of word triples, and a
serializer turns each triple into 16 columns. Columns are sorted once, and
each median is the median of the largest low, the middle median and the
smallest high of three sorted columns. Entries are sorted by key, so the
result is one of the nine entries with its tag, and a filled crack takes the
tag of the entry it copies. A busy post-filter gives one pixel per
clock, because the last pixel of a row leaves together with the first column
of the next. Reading row 0 of a frame emits nothing and takes W/16 cycles.
Filtered codes go into the filtered depth ring of the reference and eye
(section 4.12), with a flag on the last code of each row, and the ring holds
the post-filter back while the row it writes is still held.

The forward path rates measured by ``make test-fwd`` on identity frames with
no input gaps and no output backpressure are listed below.

.. list-table::
   :header-rows: 1

   * - Build
     - Frame
     - Warper, pixels per clock
     - Post-filter, pixels per clock
   * - 2048 / 32 / 12
     - 2048 × 104
     - 0.9995
     - 0.9997
   * - 256 / 8 / 8
     - 256 × 32
     - 0.9965
     - 0.9973

4.5 Texture band
----------------

Each reference's texture band holds its luma ring in four banks by row parity
and word parity, so any 2 × 2 footprint touches each bank at most once. The
banks are duplicated, one copy per eye reader, and every copy is a one-read
one-write RAM written by the read engine. Chroma is organized the same way at
chroma resolution. Every clock each reader receives a 2 × 2 luma footprint and,
on chroma sites, a 2 × 2 CbCr footprint, without conflicts and without stalls.

The ring holds TEX_ROWS luma rows and TEX_CROWS CbCr rows as 160-bit words of
sixteen 10-bit samples. A footprint response arrives TBAND_LAT (2) cycles after
its request. A written word is readable one cycle after the write, and the
band passes the read engine's complete-row counts to the readers two cycles
late, so a reader never sees a row before its last word is readable. The free
limits follow the readers' oldest needed rows two cycles late and are TEX_ROWS
and TEX_CROWS after reset. A read and a write of one slot in the same cycle
cannot occur while the read engine obeys the free limits.

Besides its slots and left word, a request carries a read enable and an
address for each bank of its reader. The reverse warper registers them once
per bank, and the band forms no read address of its own. Each bank's address
and enable pins are then driven by one register, which the rule of section
3.5 requires at the layout build, where a luma bank is twelve register file
macros.

4.6 Reverse texture warper
--------------------------

The reverse warper walks the OUT_W × OUT_H output pixels of its eye. For each
lit output row it takes the row's range from the mesh unit, moves its
releases, waits for admission (section 3.6), and then takes one seed per cell.
It reads the filtered code at round(p) from its ring, ZRING_LAT (2) cycles
after the read enable, and maps the pixel with its fractional p and that code
back to its reference through the evaluator with the reverse map. It then
samples luma bilinearly with six fraction bits, and on chroma sites (even row
and even column of the output) Cb and Cr at half the position. A hole stays a
hole. A position outside the frame clamps to the edge sample. A footprint
outside the row's luma or CbCr window makes the pixel a hole and is counted.
The warper also forms the pixel's eye-frame inverse depth with a reciprocal of
the denominator, which lies near one.

A pixel whose round(p) lies outside the eye view leaves the warper with its
outside bit set and every other field zero, and reads no code and no texture.
A pixel whose rounded row lies outside lo_eff to y_top reads no code, becomes
a hole and raises a mesh drop pulse. An unlit row gives OUT_W outside pixels
without waiting for admission. With the mesh disabled the mesh unit sends the
identity seeds, and the warper reads the code of row Y at column X, which the
ring holds because lo_eff = y_top = Y.

Each warper has its own evaluator (index 4 + 2e + r) and reciprocal. A lit
output row is admitted once the ring reports filtered rows through y_top − 1
(row y_top may still be in progress, under the cell rule of section 3.6) and
the texture band luma rows through min(H − 1, y_top + BAND + 1) and CbCr rows
through min(H/2 − 1, ⌊(y_top + BAND + 1)/2⌋ + 1) complete. The CbCr condition
is applied to odd rows too. Rows follow each other without a bubble, and a
frame start costs PROJ_ROW_SETUP + 9 cycles (section 7.8). The row announcement reaches the evaluator from a
register, a cycle after the strip check, because it enables every row register
there, and each half map entry is selected by its own copy of the strip slot. A row
is announced only while the current row is not the frame's last, so a
2048-row frame ends after row 2047. The inverse-depth path registers its bank constants
before the multipliers, and the pixel leaves the warper from a register that
the FIFO refills in the cycle it is taken. The FIFO holds 64 pixels, and
pixels are admitted only against credits for free entries. The new releases
of a row reach the ring and the texture band once the ring read and band read
of the previous row's last pixel have issued. Only the luma window check is
built, because the CbCr check cannot fail when
the luma check passes (accuracy document, section 5.4).

``make test-rev`` measured 0.9966 pixels per clock end to end over two
256 × 64 frames at the small and default builds, with the texture ahead and
no backpressure.

4.7 Blender
-----------

The blender joins the two reverse warpers of its eye pixel by pixel. It first
expands each reference's hole map horizontally by the expansion width (0 to 3
pixels) in that reference's expansion direction. A reference with weight
exactly one is taken wherever it is valid, so an eye that coincides with a
reference reproduces it. Otherwise pixels valid after expansion in both
references are blended with the distance weights, unless their eye inverse
depths differ by more than the depth threshold, in which case the nearer one
is taken. A pixel valid after expansion in one reference takes that one. A
pixel that is a hole after expansion in both takes whichever references are
valid before expansion by the same rules, and a pixel valid in neither is a
hole for the filler.

Both reverse warpers of an eye mark the same pixels outside. The blender
passes such a pixel on as outside and black, and counts it as valid in the hole
expansion, as it counts a position beyond the frame, so that the unlit area
never widens the holes next to it.

A pixel pair transfers only when both references have a pixel and the
expansion window has room, so neither input is taken alone. A pixel is
released once the next three pixels of its row, or the row's last pixel, have
arrived, and leaves 5 cycles later when the output is not stalled. The
datapath feeds an eight-entry output queue against credits and never stalls
inside. A new frame starts once the window and the pipeline have drained,
about 5 cycles after the last pixel, and once the bank holds the frame's job
with the blend bit of the blender's eye set. The blender then takes its
weight, the two expansion directions and the job's threshold, expansion width
and sizes into registers. It does not wait for the bounds and the pose flag,
which only the control unit uses, so it can start 1,691 or 1,695 cycles after
the take instead of 2,669. The bank is released only after the frame's last
pixel has been written, so these fields stay final while the frame runs.
``make test-blend`` measured 0.997 pixels per clock on four back-to-back
256 × 8 frames with no input gaps and the output always ready.

4.8 Hole filler
---------------

The hole filler keeps the blended rows in line buffers and works on a 9 × 5
luma window. A horizontal hole run no longer than the narrow-hole limit (at
most 4, so that every pixel of the run sees both borders within the window)
is filled by background-biased interpolation: the nearest valid pixels left,
right, above (already filled) and below are taken, those nearer than the
farthest of them by more than the background threshold are discarded, and the
rest are combined with inverse-distance weights normalized by a constant
reciprocal table. A longer run, or one that touches the frame edge, is filled
by horizontal background extrapolation with the border pixel of the farther
side (or the only side). A row with no valid pixel copies the filled row above,
and black in the first row. Run borders and depths are recorded in a run table
as each row enters, because the right border is not known until the run ends.
Chroma is handled the same way at chroma resolution with a 5 × 3 window.
Outside pixels pass the filler black and unchanged. The filler treats them as
it treats the frame edge, so they never border a run and are never
candidates. The filler works on OUT_W × OUT_H pixels, and its logic is split
into modules of at most about 600 lines each.

The filler holds four line buffers, so its input may run three rows ahead of
the row being emitted. Row t is emitted once row min(OUT_H − 1, t + 2) has
been taken in full. Its first pixel leaves 15 cycles after the last pixel of
that row was taken, and the rest follow at one per clock. The line buffer and
filled-row reads are registered as they leave the RAMs, before the run
tracking uses them. The filler starts a frame on the same bank bit as the
blender of its eye, and reads only job fields. The input of frame n + 1 may
start while frame n is still being emitted, and the emission of frame n + 1
starts once the pipeline of frame n has drained, about 14 cycles. The
reciprocal table of the weight sums holds only the 32 sums that four
candidates with weights 256, 128, 85 and 64 can form. ``make test-hfill``
measured 0.996 pixels per clock on 256 × 10 frames with no input gaps and the
output always ready.

The storage of one hole filler is listed below. Every array goes through the
RAM wrapper.

.. list-table::
   :header-rows: 1

   * - Item
     - Depth × width
     - Bits at MAX_WIDTH 2048
   * - Line buffers, four
     - MAX_WIDTH × 56 each
     - 458,752
   * - Filled luma row (Y, q, outside)
     - MAX_WIDTH × 35
     - 71,680
   * - Filled chroma row (Cb, Cr, q, outside)
     - MAX_WIDTH/2 × 45
     - 46,080
   * - Luma run table
     - 2 · MAX_WIDTH × (X_BITS + 36)
     - 192,512
   * - Chroma run table
     - MAX_WIDTH × (X_BITS + 45)
     - 114,688

This is about 108 KB per eye.

4.9 Write engine
----------------

The write engine packs each eye's luma and CbCr rows into 256-bit beats and
issues 256-byte bursts on one AXI ID, so responses return in order. A FIFO of
outstanding bursts records the eye, plane, row and frame of each. An eye row
counts as written when every burst of its luma row, and of its CbCr row on even
rows, has its response. Each eye has a row counter and the frame's sequence
number on ports and in a register. Rows are output rows, OUT_W pixels wide and
OUT_H to a frame. Frame done is raised when both eyes have written every
output row and the forward side has finished the frame (section 3.4). An outside pixel is written as any other, with the black that the
hole filler gives it.

Each eye has a 64-beat RAM (32 luma and 32 CbCr beats, four bursts of each)
and a 16-entry burst descriptor queue. Each eye's input passes through one
pixel register, which is packed while the frame is active, both rings have a
free beat and the descriptor queue has room, so neither eye waits on the
other. The register can take the first pixel of a frame before the frame
starts. The step from one row address to the next is added a cycle ahead of
its use. Up to 32 bursts wait for a response and eight
for their data. Row t of an eye counts one cycle after the response of its last
luma burst, and frame done pulses two cycles after the later of the two eyes'
final responses, together with the bank release. The packers start a frame at
the take, because they read only the job's sizes and plane addresses. Frame
done and the release also wait until the bank is valid, because a short frame
can be written before the generator has finished the bounds and the pose flag
of its bank. The forward side's flag is registered from the next frame's
sequence number, so two frames never complete in consecutive cycles. ``make
test-wr`` measured
1.000 pixels per clock per eye, with both eyes running, 30% backpressure on AW
and W, 30% delayed responses and widths of 256 to 512.

4.10 Control
------------

Software fills a staging register set and pushes it into a four-deep job
queue. A push to a full queue, or of a job that fails its checks, is refused
and flagged. The transform generator takes the oldest job when a table bank is
free, and the job's parameters are shadowed then. The control unit counts ISP
frames and rows per reference, and each job names the ISP frame it reads.
Status, sticky error flags, saturating counters, the completion queue and the
per-eye row counters are readable, and one level interrupt combines the
masked causes. The register map is in the interface document.

A job carries the mesh enable, the output size and the mesh planes 10 and 11.
With the mesh disabled the unit shadows the output size as the frame size and
ignores OUT_SIZE and the mesh planes, which it then does not check. It counts
the mesh drop pulses of the four reverse warpers in CNT_MESH, turns a mesh
event of either eye into ERR_FLAGS.MESH and the mesh frame flag of the event's
bank, and a pace event of eye e into bit e of MESH_STATUS and the pace frame
flag of its bank. Each event arrives with the bank of its frame, as the other
frame events do.

A job also carries the strip enable, both pose table bases, log2(STRIP_ROWS)
and the strip count NS. STRIP_ROWS itself is held beside the staging set, and
the two counts are registered one cycle behind it, as 11 and 1 while strips
are disabled. Because an accepted STRIP_ROWS has a single bit set, an OR over
its set bits gives both log2(STRIP_ROWS) and H >> log2(STRIP_ROWS), so neither
a priority encoder nor a shifter is needed. The strip checks join the other
push checks. The strip pixel check needs no multiplier, because each power of
two of STRIP_ROWS is paired with the narrowest width that reaches
STRIP_PIX_MIN with it. While strips are disabled the strip checks pass
whatever STRIP_ROWS and the POSEr registers hold.

The register slave takes a write one cycle after the later of its AW and W
handshakes and samples a read one cycle after its AR handshake.
``make test-ctrl`` measured one write and one read every three clocks with
ready always high, and the two channels overlap. The four queue entries
(about 11.9 kbit before the mesh fields were added) sit in two RAMs behind the wrapper, each holding half of
every job, with the head held in their read registers. The lower half is
written and read one cycle after the upper half, so that no macro address or
enable net spans a whole job. A job pushed into an empty queue is offered to
the generator three cycles after the push, and the job behind a take three
cycles after the take. The push checks are two register stages
behind the staging registers, which is safe because writes are at least three
cycles apart. The frame flags are kept in two sets, one per bank, the
completion queue holds four entries, and the ISP counters are registers that
change in the cycle after a pulse.

4.11 Mesh unit
--------------

Each eye has a mesh unit, which turns the eye's knots into the row ranges and
cell seeds of section 3.6. It follows the bank sequence numbers frame by
frame like every unit. For a job with the mesh enabled it receives the NKR
knot rows of its mesh from the read engine, saturates each coordinate to 21
bits on arrival and keeps three knot rows, and it passes the read engine a
free limit in running knot rows that never lets a row overwrite one still in
use. For a job with the mesh disabled it generates the identity knots
(32i, 32j) itself and reads nothing.

For every output row it forms the knot column values P_i of the row by adding
each column's step D_i to the previous row's value, and reloads them from the
knots at the first row of each cell row. The least and greatest rounded P_i.y
give the row's range, which the unit clamps and marks lit or unlit. It sends
one header item with the range and then OUT_W/32 seed items, one per cell,
each holding p at the cell's first pixel and the step per pixel along the row
(accuracy document, section 5.6). The items of each reverse warper of the eye
pass a FIFO of their own under credits, and the unit sends an item only when
both FIFOs have room.

The unit also tracks the release of its eye to raise the mesh event of a lit
row that is wider than the ring or goes back, and the largest
y_lo · W − Y · OUT_W of the frame to raise the pace event (interface
document, sections 6.2.2 and 6.2.3). Each event is a pulse with the bank of
its frame.

4.12 Filtered depth ring
------------------------

Each reference and eye has a filtered depth ring between its post-filter and
its reverse warper, which replaces the stream between them. It holds ZROWS
rows of MAX_WIDTH entries (code and strip tag) in one-read one-write RAM
behind the RAM wrapper, in words of WORD_PIX entries. The post-filter writes the codes of each row in
order, the ring packs them into words, and it counts complete rows in running
row numbers and the written columns of the row in progress, a word at a
time. A row is written only while it lies below the warper's release
plus ZROWS, so the ring holds back the post-filter while the slot it needs
still holds a row the warper may read. The reverse warper reads one code per
cycle anywhere in the rows it holds, by slot and column, and the code arrives
ZRING_LAT (2) cycles after the read enable, with its tag. The slot of a running row is kept
by increment-and-wrap counters, never by a division. A read of the row in
progress is only of a word written in an earlier cycle, and every other read
is of a complete row, so no read meets a write of its word.

5 Errors
========

The response to every abnormal condition is given in the interface document,
section 7. Errors are collected per frame and reported with the frame's
completion entry as well as in the sticky flags and counters. The mesh flag
reports output rows whose range the ring cannot hold, and the pace flag, which
is a status, reports a mesh that falls behind the forward path (section 3.8).
With per-strip poses the pose flag is raised per strip, and a failed pose
read leaves its strips with the job's pose (section 7.6). With temporal
filling, a failed history read or a failed write of a history row leaves the
pixels that would use it with their spatial fill, and a history map whose
bound exceeds BAND raises the history band flag (section 8).

6 Budgets
=========

The figures below are for the default build at 2048 × 2048 and 90 frames per
second, with MESH_ROWS 32. A frame must complete in at most 1.1 × W × H
cycles, measured as the steady-state interval between frame-done events with
back-to-back jobs. With the mesh enabled the limit holds for meshes that keep
pace (section 3.8), and the frame time of a mesh that raises the pace event is
reported rather than held to it.

.. list-table::
   :header-rows: 1

   * - Item
     - Figure
   * - Pixel rate per eye
     - 377.5 Mpixel/s, 84% of a 450 MHz clock
   * - DRAM reads per frame
     - 41.9 MB (two references × luma 8.4 + CbCr 4.2 + depth 8.4)
   * - DRAM writes per frame
     - 25.2 MB (two eyes × luma 8.4 + CbCr 4.2)
   * - Average read data per clock
     - 9.1 bytes, 28% of the read channel
   * - Average write data per clock
     - 5.5 bytes, 17% of the write channel
   * - Reads in flight
     - 32 × 256 bytes, covering 900 cycles (2.0 µs) at the average read rate
   * - Depth bands
     - 4 × 96 × 2048 × 13 bits = 1.28 MB (codes and strip tags)
   * - Texture bands, duplicated per reader
     - 4 copies × (128 × 2048 × 10 + 64 × 1024 × 20) bits = 1.97 MB, 0.49 MB for the MESH_ROWS rows (TEX_ROWS is 32 + MESH_ROWS at BAND 8)
   * - Filtered depth rings
     - 4 × 36 × 2048 × 13 bits = 0.48 MB
   * - Knot buffers
     - 2 × 3 × 65 × 64 bits, about 3 KB
   * - Line buffers, FIFOs and reorder RAM
     - about 0.26 MB, of which the two hole fillers hold 0.22 MB
   * - Mesh reads
     - 2 × 65 × 65 × 8 bytes = 68 KB per frame, 0.1% of the traffic
   * - Shared multiplier of a reverse evaluator
     - About 20 products per 32-pixel cell and 6 per row, against one per clock
   * - Eye row latency
     - Reference rows through t + BAND + 5, then about six row times of pipeline at W = 256, about 43 row times against a limit of 48

The SRAM total is about 4.0 MB, above the customer's 2 MB estimate, because
the texture bands are duplicated for the two readers, the hole fillers keep
four full rows with their run tables, and the mesh adds MESH_ROWS rows to
every texture band and a filtered depth ring to every reverse warper. The clock period is
2.22 ns. At the slow corner a 32-bit add takes about 1.1 ns and a 16 × 16
multiply 1.5 ns, so every pipeline stage holds at most one wide add or half of
a wide multiply.

With the mesh enabled, output row Y must be written within 48 row times
(1.1 × W cycles each) of reference row R(Y) becoming ready, the largest
min(H − 1, max(y_hi(S), y_hi(S + 1) − 1, y_hi(S + 2) − 2)) over rows S ≤ Y,
with clamped ranges, for meshes that keep pace (interface document, section
6.4). The later rows count because the hole filler needs output row S + 2
before it writes row S, and the rows above count because output rows are
written in order, which matters for unlit rows below lit ones. With the mesh
disabled that reference row is row Y, the rule of release 1.0. Frame time and
latency are measured with a radial pre-distortion at the ring's limit
(``make test-top-mesh-radial-default`` and ``test-top-mesh-radial-layout``)
and with a separable minifying mesh whose output is smaller than the frame
(``test-top-mesh-minify-default`` and ``test-top-mesh-minify-layout``). A
guard-band mesh that magnifies one eye must complete equal to the model with
its frame time reported (``test-top-mesh-guard``).

7 Per-strip poses
=================

Per-strip poses let each reference camera carry a camera-to-rig pose per strip
of STRIP_ROWS rows, so that the rolling-shutter readout of a moving head is
corrected. What software and the ports see is specified in the interface
document (section 6.6) and the arithmetic in the accuracy document (section
9). This section gives the design. The feature changes the transform
generator, the read engine and the path of the depth codes, and leaves
texture, blending, hole filling and writing as they are.

7.1 Units that change
---------------------

The units that change are listed below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Change
   * - Control
     - fdb_ctrl
     - STRIP, POSEr and BUILD_STRIP registers, job fields for the strip enable, STRIP_ROWS and both table bases, and their push checks
   * - Transform generator
     - fdb_xfm
     - Microcode split into a frame part and a strip part, pose buffer, ring of four strip slots per reference with its releases, a bound and pose event per strip
   * - Read engine
     - fdb_rd
     - A ninth stream for the pose tables, gated by the pose buffer
   * - Evaluator, forward use
     - fdb_proj
     - No change. The forward warper selects the slot of each row's strip, and the evaluator loads the map with the row setup of every row
   * - Forward warper
     - fdb_fwd
     - Strip tag of each source row beside its code in the z-test key, the write-back register and forwarding, wait for the strip's forward maps
   * - Depth band, post-filter, filtered depth ring
     - fdb_dband, fdb_median, fdb_zring
     - One more bit per code, median on the key
   * - Evaluator, reverse use
     - fdb_proj, fdb_proj_seed
     - Sums of two strips, seeds of both on a second seed multiplier, selection by tag
   * - Reverse warper
     - fdb_rev
     - Strips of each output row's window, wait for their reverse maps, texture need reported for the slot releases

7.2 Strip windows and tags
--------------------------

Three windows decide which source rows the codes of one result can come from.
The forward band of target row t spans source rows t − BAND to t + BAND, the
post-filter window of row t rows t − BAND − 1 to t + BAND + 1, and an output
row that holds rows lo_eff to y_top rows lo_eff − BAND − 1 to
y_top + BAND + 1. The last is the widest, ZROWS + 2 · BAND + 2 rows, because
y_top never exceeds lo_eff + ZROWS − 1, and that holds for a range wider than
the ring or one that goes back too. STRIP_MIN is the smallest power of two
that covers it, so every such window meets at most two strips, and two strips
that one window meets are consecutive and differ in parity. A one-bit tag,
the parity of the strip within its frame, therefore tells the strips of a
window apart. Windows never span two frames, and the tag restarts at strip 0
in every frame, so no result depends on the jobs before it or on a reset.

The forward warper takes the maps of a new strip with the row setup of the
strip's first row, which the evaluator performs for every row. The strip switch
therefore costs no cycle. The tag travels with its code through the z-test,
whose compare, write-back register and forwarding work on the key {code,
inverted tag}, then through the depth band, the post-filter and the filtered
depth ring, which each store one more bit per code. The post-filter sorts keys
instead of codes. Because the inverted tag is the least significant bit of the
key, a hole (code 0, tag 0) is still smaller than every valid key, and the
median's code is the median of the codes.

In the depth path ``fdb_fwd`` finds the strip of each source row, waits for
its forward maps in the strip slots and takes its tag (section 4.3), and
``fdb_dband``, ``fdb_median`` and ``fdb_zring`` store entries of code and tag
(section 4.4). The filtered depth ring gives the tag of each read on
``o_rd_tag``, which the reverse warper takes on ``i_zr_tag`` beside the code
(section 7.8). With strips disabled a frame is one strip
and every tag is 0, so keys order as codes do and the eye planes are those of
release 1.1.

7.3 Strip ring and release
--------------------------

The generator keeps the strip maps of each reference in a ring of four slots,
addressed by a running strip number that continues across frames like the
running rows. Both references have the same number of strips in a frame, so
strip s has the same running number in both. A slot holds the two forward
maps of its strip, the two reverse maps with their c0 and c1, the running
strip number, a valid bit for the forward maps and one per eye for the
reverse maps (``strip_t`` in the package). The increment entries that the program never
stores, six of each forward map and three of each reverse map, read as zero
and have no storage. The ring keeps each slot's last running row for its
releases, the generator's core keeps the strip's displacement bounds for its
pose event, and every warper forms the tag from the strip index of its own
row. The slot of a running strip number is its two low bits. The frame-level
results stay in the two ping-pong banks, which no longer hold maps.

The slot of strip s + 4 of reference r may be written once both of the
conditions below hold.

* Both forward warpers of r have finished strip s, that is, reported its last
  source row warped.
* The texture need of both reverse warpers of r lies past the last row of
  strip s. The need is the oldest luma row a warper still needs (section 3.6),
  in running rows.

The need moves to lo_eff − BAND − 1 when a warper takes a lit row's range, and
to the frame's last row plus one when the warper finishes its frame. Every
strip of a frame is therefore released once both eyes have finished the
frame, whatever their meshes, and a crop or offset mesh that never reaches the
last rows cannot hold a slot. The need takes effect only once every texture
read of the previous output row has issued, and a pixel has left the
evaluator before its texture read, so no map is overwritten while a pixel
that uses it is in flight.

The forward warper announces the first row of a strip only once the slot
shows the forward maps of that strip. The reverse warper takes a lit row's
range and moves its releases first, as before, and only then finds the
strips of the row's window (interface document, section 6.6.4) and waits
until the slots show their reverse maps. Releases therefore never wait on a
strip.

The reverse warper reads a strip's maps from the slot when it announces the
row to its evaluator, and c0 and c1 in the cycle after a pixel leaves the
evaluator, four cycles before the pixel's texture read issues. A row's new
need takes effect only after the last texture read of the row before it, and
it never lies above the first row of the row's own window, so neither read
can meet a released slot. Assertions in ``fdb_rev`` check both reads against
the need in every unit test (``a_map_need``, ``a_strip_need``), and that the
slot shows the pixel's strip when c0 and c1 are read (``a_strip_slot``).

7.4 Strips in use
-----------------

A strip is in use from the write of its slot until its release. The bound on
strips in use follows from the ring sizes and holds across frame boundaries,
as derived below in running rows.

1. The forward warper starts source row R only when R + BAND lies below the
   post-filter's count of cleared band rows plus DBAND_ROWS = 3 · BAND, so
   R ≤ C + 2 · BAND − 1 for C cleared rows.
2. The post-filter writes filtered row t only while t < z + ZROWS, for ring
   release z. When it waits at row t = z + ZROWS, its word, triple and
   output queues hold at most seven words and eight codes, less than two rows
   at W = 64, so it has cleared band rows through t + 1 at most and
   C ≤ z + ZROWS + 2.
3. A forward warper of reference r and eye e therefore starts no row beyond
   z_e + ZROWS + 2 · BAND + 1, where z_e is the ring release of reverse warper
   (e, r). The texture need of that warper is at least z_e − BAND − 1.
4. The two forward warpers of a reference share the depth stream. A depth
   burst is granted only when both depth FIFOs of 64 beats have room, so one
   warper can have taken at most 64 beats of 16 codes more than the other,
   and it announces a row while it feeds the one before. The leading warper
   is at most L = 2 + 1024 / W rows ahead of the other, 18 rows at W = 64.
5. The eye with the lower ring release has the lowest texture need of the
   reference. By items 3 and 4 no forward warper of the reference starts a
   row more than D = ZROWS + 3 · BAND + 4 + 1024 / W rows beyond that need,
   so the rows in use span at most D + 1 running rows. A forward warper that
   lags below the lowest need, behind a reverse warper that jumped ahead with
   its mesh, spans at most L rows, which is fewer.
6. Every strip has at least STRIP_ROWS rows except the only strip of a frame
   shorter than STRIP_ROWS, and at most two frames are in flight, because
   frame n + 1 starts only once bank (n + 1) mod 2 is free and frame n − 1
   has released all its strips. While D ≤ 2 · STRIP_ROWS, the D + 1 running
   rows in use therefore meet at most three strips, inside one frame and
   across a frame boundary alike.

The texture band does not widen the span. TEX_ROWS holds back the texture
streams and, through admission, the reverse warpers, but never the forward
path, and a reverse warper admits a row only once the forward path has warped
every source row of its window, so each window lies inside the span above.
The lead D at the narrowest frame, W = 64, is compared with twice STRIP_MIN at
each build under test below.

.. list-table::
   :header-rows: 1

   * - Build
     - ZROWS
     - BAND
     - D at W = 64
     - 2 · STRIP_MIN
   * - default
     - 36
     - 32
     - 152
     - 256
   * - small (b8d8)
     - 20
     - 8
     - 64
     - 128
   * - layout
     - 12
     - 8
     - 56
     - 64
   * - b32d12
     - 68
     - 32
     - 184
     - 512
   * - middle
     - 28
     - 16
     - 96
     - 128

Since STRIP_MIN ≥ ZROWS + 2 · BAND + 2, twice STRIP_MIN exceeds D by at least
ZROWS + BAND − 16 rows, which is 4 or more for every MESH_ROWS and BAND in
range. At most three strips of a reference are thus in use at any time. When
the leading forward warper enters strip s, no row of strip s − 3 or earlier is
in use, so the fourth slot can take strip s + 1 while the forward path works
on strip s. Four slots suffice at every build, and the ring is not made
larger.

7.5 Progress
------------

The waits that strips add are listed below.

.. list-table::
   :header-rows: 1

   * - Waiter
     - Waits for
     - Until
   * - Forward warper (r, e), first row of strip s
     - The forward maps of strip s
     - The generator has formed strip s
   * - Reverse warper (e, r), admission
     - The reverse maps of the strips of the row's window
     - The generator has formed them
   * - Generator, strip s
     - The slots of strip s − 4 of both references
     - Both forward warpers of each reference have finished strip s − 4, and the texture needs of its reverse warpers lie past it
   * - Generator, strip s
     - The entries of strip s
     - The pose stream has delivered them
   * - Read engine, pose stream
     - Room in the pose buffer of the burst's reference, and a reorder slot
     - The generator has taken older entries, and the data of an earlier burst has arrived

The argument of section 3.7 carries over. Let m be the oldest ring release of
the four reverse warpers, held by warper (e, r). Every texture need is at
least m − BAND − 1, so every strip that ends above that row is past every
need. The window of (e, r) meets the strips a and possibly a + 1 that contain
rows m − BAND − 1 to m + ZROWS + BAND. Strip a + 1 needs the slot of strip
a − 3, whose last row lies more than 2 · STRIP_ROWS above row m − BAND − 1,
so that slot waits only for the forward warpers. Those can start every row
through m + ZROWS + 2 · BAND (section 3.7). A forward warper entering a strip
b within these rows needs the slot of strip b − 4, whose last row lies at
least 3 · STRIP_ROWS rows before the start of b. Because b starts at row
m + ZROWS + 2 · BAND or earlier and 3 · STRIP_ROWS exceeds ZROWS + 3 · BAND,
that row lies above row m − BAND − 1. Each strip wait thus
depends only on rows that the forward path reaches without it, and on the
generator and the pose stream, which wait on nothing else. The oldest release
still advances, so no wait closes a circle.

The generator forms strip s of both references together, so the forward
path of one reference can lead that of the other by at most three strips. The
blender pairs the two references of an eye, so their reverse warpers, and
through their rings the forward paths, stay much closer than that anyway.

7.6 Transform generator
-----------------------

The generator's program splits into a frame part, formed once per job, and a
strip part, formed per strip from the pose entry of each reference. An
operation of release 1.1's program belongs to the strip part of reference r
when it depends on a rotation or translation register of r and feeds a map,
an inverse-depth constant or a bound of r. The operations that feed only the
blend weights and expansion directions from the job's poses stay in the frame
part. Their sizes, without the PUBLISH and END words, are listed below.

.. list-table::
   :header-rows: 1

   * - Part
     - Instructions
   * - Frame part: focal-length reciprocals and principal-point products of the four cameras, depth scale and g, blend weights and expansion directions
     - 371
   * - Strip part of one reference, in all
     - 1,148
   * - Of which conversion of the twelve entry words
     - 12
   * - Of which relative rotations and translation differences to both eyes
     - 96
   * - Of which the two forward maps
     - 156
   * - Of which the two reverse maps with c0 and c1
     - 250
   * - Of which the two displacement bounds
     - 634
   * - Strip part of both references
     - 2,296

The strip part reads the twelve rotation and translation words of reference r
through job operand codes 96 + 16r + 4 to 96 + 16r + 15, which select the head
entry of that reference's pose buffer, or the job's pose of r where the ring
reports strips disabled or a failed entry. Every other input of the strip part
is a value that the frame part leaves in a register: the converted intrinsics,
the reciprocals and principal-point products of all four cameras, the eye
rotations and translations, w_far, Δw and the frame's last column and row, 60
values in all. The microcode generator keeps these registers out of the
allocation of the strip part. Within a part it schedules as before, by phase
and then by the longest dependent path, and it holds back an operation whose
result would need more than the 256 registers. Within a strip the forward maps
of both references come first, then reverse maps 0 to 3 in turn, each with its
c0 and c1, then the four bounds. The same operations in the same grouping give
a strip whose pose equals the job's exactly the maps, constants and bounds of
release 1.1.

``fdb_xfm_ucode.py`` places three programs in the microcode table, which has
5,356 words and a 13-bit program counter. They are listed below.

.. list-table::
   :header-rows: 1

   * - Program
     - First word
     - Words
     - Runs
   * - Frame part alone
     - 0
     - 379
     - At a take while an earlier frame has strips left to form
   * - Frame part with the first strip
     - 379
     - 2,675
     - At any other take
   * - Strip part
     - 3,054
     - 2,302
     - For every later strip

The second program holds the operations of both parts scheduled together, with
the forward maps of the first strip as the first phase, then each reverse map
in turn with g in the first, then the blend items, then the bounds, as release
1.1 orders them. It leaves the 60 values that later strips read in the same
registers as the frame part alone does. Its reads of pose words wait in the
issue stage until the ring offers the frame's first strip, which then starts,
so with strips enabled the operations that need no pose entry go ahead while
the entries are read.

The frame part of job n + 1 can run between two strips of job n, and it
rewrites the registers that the strips of job n still read. The register file
therefore holds two sets of 256 registers, selected by the bank of the item
being formed, so each bank's frame values stay in place until its next take.
The two copies that give the two read ports are 512 words deep each.

The generator works on one item at a time: a job at its take, or one strip
of both references. It starts an item only when idle, and a strip that the
ring offers goes before a take, so the next strip of a running frame always
goes first. It takes a job only when no strip is offered and the job's bank
is not valid, which lets it take the next job while a running frame waits
for a slot or for its entries. Such a job runs the frame part alone, because
its first strip cannot start before the strips of the frame before it. The
generator counts the taken frames whose last strip is not yet formed to
choose the program. Each item runs to its END word and drains the pipeline
before the next one starts. The first word of an item is a constant of the
microcode table. While the generator is idle, the table banks that hold the
second words of the three programs look them up, so any program can start
without a lost cycle.

The frame part stores g, the blend weights and the expansion directions into
the bank. Its PUBLISH words set the bank's forward bit and the four reverse
bits once g is stored, and each eye's blend bit once that eye's items are
stored, and its END word makes the bank valid. The strip part writes the map
entries and c0 and c1 into the slots of the strip being formed through the
ring. Its five PUBLISH words, marked by entry bit 0, make the ring set the
forward valid bit of both references and then, one map at a time, bit e of
``rev_valid`` in the slot of reference r for reverse map 2e + r. In the
program of a frame and its first strip these words also carry entry bit 1,
which sets the bank's forward bit or reverse bit k in the same cycle. That
program therefore has no PUBLISH words of its own for g, which would each take
an issue slot ahead of reverse map 0. The four bounds of the strip are kept in
the core. At the strip's END write back the generator tells the ring that the
strip is complete, and in the next cycle it raises one pose event with the
strip's bank if any bound exceeds BAND. The bank's pose flag is the OR of the
events of its strips. The strip ring of section 7.3 holds the pose buffers,
the slots and their releases, and it chooses the next strip.

Every item takes the same number of cycles unless a pose word waits for its
entry, because the schedule never waits on data longer than planned. The
figures below were measured by ``make test-xfm`` at both of its builds, on an
idle generator with strips disabled. Release 1.1 is given for comparison. A
slot's valid bits are set two cycles after the bank's bits would be, because
the publish passes the two write registers of the ring (section 7.10.2).

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
     - Release 1.1
   * - Take to first strip's forward maps valid
     - 669
     - 667
   * - Take to first strip's reverse maps 0, 1, 2 and 3 valid
     - 879, 968, 1,165 and 1,244
     - 877, 966, 1,163 and 1,242
   * - Take to blend items of eye 0 and of eye 1
     - 1,717 and 1,719
     - 1,691 and 1,695
   * - Take to bank valid and first strip complete
     - 2,707
     - 2,669
   * - Take to bank valid, frame part alone
     - 502
     -
   * - Take to blend items of eye 0 and of eye 1, frame part alone
     - 493 and 501
     -
   * - Strip start to forward maps valid
     - 540
     -
   * - Strip start to strip complete
     - 2,333
     -

The blend items come 26 and 24 cycles later than in release 1.1, because the
frame part forms the expansion directions and the distances of the weights
from the job's poses. These 38 operations, which release 1.1 shared with its
maps, run in the blend phase after reverse map 3.

With strips enabled the first strip's maps come later by the time that its
entries arrive after the take, less the operations that need none. In the
test, with the first bursts 50 to 600 cycles after the take, its forward maps
were valid 1,016 cycles after the take at the earliest.

The forward path spends at least STRIP_ROWS · W cycles in a strip, at one
pixel per clock. Section 7.4 gives the generator that whole time to form the
next strip, and in it the generator may also have to form the frame part of
the next job, 2,333 + 502 = 2,835 cycles measured, or 3,119 with a margin of
10%. STRIP_ROWS · W is a multiple of 2,048, because STRIP_ROWS is a power of
two of at least 32 and W a multiple of 64, so STRIP_PIX_MIN is set to 4,096.
The push check then refuses exactly the jobs whose strips hold 2,048 pixels,
which at STRIP_MIN occur only at the layout build on 64-pixel frames
(interface document, section 6.6.1). The first strip boundary of a frame is
the exception, because strip 1 starts only when the combined program ends,
2,707 + 2,333 = 5,040 cycles after the take, while the forward path may
reach it 669 + 4,096 = 4,765 cycles after the take (see the known issues).

The pose buffer holds eight entries per reference in running strip order,
each with its twelve words and a failed bit, and an entry is freed once the
generator has formed its strip. A failed entry makes the generator read the
job's pose of the reference instead.

7.7 Read engine
---------------

The pose tables are read as a ninth stream, number 8, by its own sequencer
(``fdb_rd_pose``). The stream starts frame n like the mesh streams, from the
take of job n, and with strips disabled it counts the frame finished in the
cycle after it starts, without a read. Otherwise it latches NS and both table
bases and reads the NS entries of both tables in bursts of up to four entries,
burst k of reference 0, then burst k of reference 1, then burst k + 1. Each
reference keeps its own address in 256-byte lines, which steps by one line
after each of its grants, and one count of entries left serves both tables
because they have the same length. A burst of n entries has 2n beats, so the
last pair of bursts of a table is shorter when NS is not a multiple of four.

The stream's only gate is a credit count per reference, POSE_BUF_ENTRIES (8)
after reset. A burst requests only when the count of its reference covers
every entry of the burst. The grant takes the credits one cycle late, like
the depth reservation, and each ``i_pose_free`` pulse returns one. The stream
therefore never waits on the ISP or on a consumer, and the reorder buffer never
holds a pose beat that the generator cannot take. Beyond that the stream takes
part in the round robin like the others, so while it can issue it waits for
at most eight other grants (checked by ``make test-rd``), and its bursts take
IDs and reorder entries like any other burst of their length. At NS = 64, the
largest table, a frame of 512 × 2048 pixels reads 256 pose beats beside
327,680 beats of its planes. The unit test loads the stream far harder, with
NS_MAX entries per table on frames of 16 rows, and the engine still retires
the same number of beats per clock with and without the pose tables, as
listed below (``make test-rd``, default build, two frames of 2048 × 16
pixels, pose beats counted with the others).

.. list-table::
   :header-rows: 1

   * - Read latency
     - Without pose tables
     - With two tables of 16 entries per frame
   * - 20 to 40 cycles
     - 1.000 beats per clock
     - 1.000 beats per clock
   * - 200 to 600 cycles
     - 0.448 beats per clock
     - 0.450 beats per clock

Pose beats leave the reorder buffer in order with the other streams and reach
``o_pose_*`` one cycle after the retire stage, with the reference and the
beat's position in its entry (``o_pose_beat``, 0 for words 0 to 7). They share
the 256-bit output register of the knot beats, because one beat retires per
clock. An error response on any beat of a pose burst sets ``o_pose_err`` on
every beat of the burst, and its data reads as zeros like every failed
burst. It is counted once on ``o_rd_err`` with the bank of the frame that
issued it. The generator marks the entries of a flagged burst as failed and
does not use their data.

7.8 Reverse evaluator
---------------------

The reverse evaluator keeps the running homogeneous sums of both strips of
its output row along the row, which costs adds only. At each cell it forms
the seeds of both strips, and per pixel it selects the sums of the strip
whose parity equals the pixel's tag before the code products, the reciprocal
and the eye inverse depth, which run once per pixel as before. The reverse
evaluators reload their sums at every 32-pixel cell whether the mesh is
enabled or not, so they have no 64-pixel reseed. The forward evaluators keep
it and use one strip per row.

The products that the shared seed multiplier must form in a block of pixels
are compared below with its issue slots, one product per clock and
multiplier. A forward block counts its reseed and, at most, the row setup of
the row it starts.

.. list-table::
   :header-rows: 1

   * - Use
     - Block
     - Products, one strip
     - Products, two strips
     - One multiplier
     - Two multipliers
   * - Forward, 64-pixel reseed
     - 64 pixels
     - 12 (6 for the reseed, 6 for the row setup)
     - 24, not needed because a source row has one strip
     - Fits, 12 of 64 slots
     - Not needed
   * - Reverse, mesh cell
     - 32 pixels
     - 24
     - 48
     - Does not fit, 48 products in 32 slots
     - Fits, 24 of 32 slots each

With one multiplier, two strips would take 48 cycles per 32-pixel cell, two
thirds of the pixel rate. Each reverse evaluator therefore gets a second seed
multiplier of the same kind, 32 × 48 bits in three stages, which forms the
seeds of the second strip in parallel with the first, so the cell setup keeps
its PROJ_CELL_SETUP of 30 cycles. The forward evaluators keep their one
multiplier.

The reverse warper takes the strips on the two ports below, beside those of
release 1.1.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``i_strip``
     - In
     - ``strip_t [STRIP_SLOTS-1:0]``
     - The four slots of the warper's reference. The warper uses ``rev``, ``qc``, ``rev_valid`` and ``run`` of its eye.
   * - ``i_zr_tag``
     - In
     - 1 bit
     - Strip tag of ``i_zr_code``, with the same timing

In ``fdb_proj_seed`` both multipliers take the same seed operand in the same
cycle, each with the map entries of one strip, so each is busy in 24 of the
32 issue slots of a cell and a seed job ends 29 cycles after its seed, as
with one strip. The sums are kept per tag, the even strip's in set 0 and the
odd strip's in set 1. A row whose window meets one strip loads that strip's
map into both sets, so the selection needs no special case, and with strips
disabled both sets hold the frame's map. Bit 0 of the evaluator's tag carries
the code's strip tag (0 for a hole), and the evaluator selects the terms of
that set in the cycle before the code products. The selection adds no
pipeline stage, so PROJ_LAT and the warper's output timing are unchanged.

The row control takes a row's header as soon as the row before it has
started, and runs six steps on it: the held rows, the window, the first and
last rows of the strip window, their strip indices, the running strip of each
tag, and the slot check, which repeats every cycle until both slots show
their reverse maps with the expected running number. It then announces the
row once the seed job of the last cell before it has ended, as before. The
steps run under the walk of the row before, so the strips add no cycle
between rows when their maps are ready. The first row of a frame is
announced seven cycles after its header is taken instead of in the next
cycle, so a frame start costs PROJ_ROW_SETUP + 9 cycles. The throughput test
of ``make test-rev`` (two 256 × 64 frames, build ``rev-small``) took 32,880
cycles, seven more than the RTL before strips, which is the later first row
of its second frame.

Synthesis of the reverse warper with strips (``make synth-unit UNIT=fdb_rev``)
gave the results below, against 87,613 and 87,139 cells for the warper
before strips. The worst path of both builds lies in the bilinear interpolator,
which strips leave unchanged. The forward evaluator alone
(``make synth-unit UNIT=fdb_proj SYN_BUILD=layout``) gave 39,497 cells and
+314.0 ps, as before.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Area (µm²)
     - Worst slack (ps)
   * - default
     - 107,563
     - 15,997.6
     - +215.7
   * - layout
     - 107,236
     - 15,968.9
     - +244.3

The unit test drives the strip slots from the testbench. Its strip frames
have strips of STRIP_MIN and twice STRIP_MIN rows, codes whose tag is drawn
from the strips of their post-filter window, and a rolled and an offset mesh.
Slot writes are delayed at random, and strip 1 of each frame without a mesh
is written only once the warpers have output every row that can do without
it, so that they must wait. Every pixel is compared with the testbench's
bit-exact model evaluated with the map and constants of the code's strip,
and the test fails unless both warpers waited and codes of both tags were
read. The results of ``make test-rev`` are listed below. The strip frames
are the same at the default and ``ref1`` builds, which differ only in the
reference under test.

.. list-table::
   :header-rows: 1

   * - Build
     - Checks passed
     - Code reads, tag 0 and tag 1
     - Cycles waiting for a strip, eye 0 and eye 1
   * - ``rev-small``
     - 1,107,507
     - 81,373 and 58,996
     - 57,571 and 55,834
   * - ``rev-default``
     - 1,423,276
     - 184,351 and 117,746
     - 141,317 and 157,403
   * - ``rev-ref1``
     - 1,423,276
     - 184,351 and 117,746
     - 141,317 and 157,403

7.9 Budgets and targets
-----------------------

The storage and traffic that strips add at the default build are listed
below.

.. list-table::
   :header-rows: 1

   * - Item
     - Figure at the default build
   * - Tag bits in the depth bands, post-filter line buffers and filtered depth rings
     - 4 × (96 + 2 + 36) × 2048 bits, about 0.14 MB
   * - Strip slots
     - 2 references × 4 slots × 3,680 bits, about 3.7 KB, whose maps are twice the map storage that the two banks give up
   * - Pose buffers
     - 2 × 8 entries × 384 bits
   * - Pose reads
     - 2 × NS × 64 bytes per frame, 2 KB at 2048 rows and STRIP_MIN (16 strips)
   * - Seed multipliers
     - Four more, one per reverse evaluator
   * - Generator load
     - 2,296 instructions per strip against at least 262,144 cycles per strip on full-width frames at STRIP_MIN

Every target of the block must hold with strips enabled at any STRIP_ROWS,
for strip poses within ±10° and ±40 mm. Mapped positions are held to the
double-precision path that applies each strip's pose (accuracy document,
section 9.5), and the Y-PSNR is judged against a true view rendered from
references whose rows each have the pose of their strip. The frame time and
the eye-row latency are to be measured at STRIP_MIN at the default and layout
builds. The first strip of a frame waits for its pose entries (section 7.6),
which adds about one read latency to the latency of a frame pushed as its
ISP frame starts. The tests include a fast head turn of several degrees across
one frame's readout. Corrected with its strip poses, such a frame must come
out closer to the true view than the same frame warped with the job's pose
alone, and the tests report both. The measured figures are in the
verification plan (section 12.1).

7.10 Strip ring
---------------

The strip ring (``fdb_xfm_ring``) is the part of the transform generator that
holds the pose buffers, the records of the taken frames, the four slots per
reference and their releases. It offers the next strip to the generator's
core, which forms the strip, writes its maps into the slot field by field and
publishes them. The core instantiates the ring and passes the pose stream,
the slots and both release inputs straight through to its own ports.

7.10.1 Ports
~~~~~~~~~~~~

The ports of the ring are listed below. The ports that ``fdb_xfm`` passes
through keep their names there.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``i_take``, ``i_take_job``
     - in
     - The core takes a job. Only ``seq[0]``, ``height``, ``strip_en``, ``strip_log2`` and ``strips`` are read
   * - ``o_take_base``
     - out
     - Running number of strip 0 of a job taken in this cycle, for ``strip_base`` of its bank
   * - ``o_next_valid``
     - out
     - A strip is offered: its frame is taken, its slot is free in both references and, with strips enabled, the head entries of both pose buffers are present
   * - ``o_next_bank``, ``o_next_first``, ``o_next_last``
     - out
     - Bank (``seq[0]``) of the strip's frame, and whether it is the frame's first or last strip
   * - ``o_next_pose``, ``o_next_use_job``
     - out
     - Head entry of each pose buffer, and per reference whether the core uses the job's pose instead (strips disabled or entry failed)
   * - ``i_form_start``, ``i_form_done``
     - in
     - The core starts the offered strip, and later has written and published every result of it
   * - ``i_wr_en``, ``i_wr_ref``, ``i_wr_eye``, ``i_wr_field``, ``i_wr_entry``, ``i_wr_data``
     - in
     - One map entry, c0 or c1 of the strip being formed (``strip_field_e``, entry 0 to 8 for maps)
   * - ``i_pub_fwd``, ``i_pub_rev``
     - in
     - The forward maps of both references are final, or (bit 2e + r of ``i_pub_rev``) reverse map 2e + r with its c0 and c1 is final
   * - ``i_pose_*``, ``o_pose_free``
     - in, out
     - Pose stream from the read engine, and one pulse per entry freed and reference
   * - ``o_strip``, ``i_fwd_rows``, ``i_rev_need``
     - out, in
     - Slots per reference, forward rows (index 2 · ref + eye) and texture needs (index 2 · eye + ref)
   * - ``o_busy``
     - out
     - Pose entries are held, or a taken frame has strips not yet formed

7.10.2 Operation
~~~~~~~~~~~~~~~~

At a take the ring stores a record of the frame with its running row base
(the sum of the heights of the frames taken since reset, in ROW_BITS) and the
running number of its strip 0, which is also given on ``o_take_base``. The
record is dropped when the frame's last strip is done. Two records are
enough because the core takes a job only when that job's bank is free.

Each reference has a pose buffer of POSE_BUF_ENTRIES entries in running strip
order, filled beat by beat. Beat 0 carries words 0 to 7 and beat 1 words 8 to
15, of which 12 to 15 are dropped. An entry counts once its second beat is in,
and it is marked failed if either beat came with an error response. The core
frees the head entry of both buffers when a strip of a frame with strips
enabled is done, and ``o_pose_free`` then pulses once per reference.

Strips are offered one at a time in running order. The offer is registered and
is held, with every field, from ``i_form_start`` to ``i_form_done``. It is
withdrawn for one cycle after ``i_form_done``. The strip's first and last
flags and its end row (one past its last running row) come from the record.
Strip k ends at row base + (k + 1) · STRIP_ROWS, and the last strip at row
base + H. At ``i_form_start`` the run number of both slots of the strip is
written and the end row is stored with the slot.

Slot writes and publish steps pass two registers. The first holds the write
as it comes from the core, and the second holds one-hot selects per reference,
eye, field and entry, a one-hot slot per reference and a copy of the data per
reference. The enable of each slot flop is thus the AND of two flops, and the
48 data bits fan out to at most 304 flops each. A valid bit is set in the
same cycle as the last write before its publish step lands. A strip counts as
formed for its release only once ``i_form_done`` has passed the same two
registers, so a release never meets a write in flight.

The release inputs are registered on entry. For the oldest formed strip s of
reference r that is not yet released, the ring forms the four ROW_BITS
differences i_fwd_rows[2r + e] − end(s) and i_rev_need[2e + r] − end(s) for
both eyes e from those registers, and releases the strip when none is
negative. A release clears every valid bit of the slot one cycle later, and the
next decision of that reference waits for it. Releases of one reference
therefore follow running order, never repeat and come at most every other
cycle. The two references release independently, and a slot is offered again
only once both have released it.

7.10.3 Timing
~~~~~~~~~~~~~

The cycles from an event at the ring's inputs to its effect at the outputs are
listed below. The event's cycle is cycle 0, and an output is named by the
first cycle in which it shows the effect.

.. list-table::
   :header-rows: 1

   * - Event
     - Effect
     - Cycle
   * - ``i_take``
     - ``o_take_base`` moves past the frame, and the frame's first strip can be offered
     - 1, 2
   * - Beat 1 of an entry
     - The entry can be offered
     - 3
   * - ``i_form_done``
     - ``o_next_valid`` low, ``o_pose_free`` pulse, next offer at the earliest
     - 1, 1, 2
   * - ``i_wr_en``, ``i_pub_fwd``, ``i_pub_rev``
     - Slot field written, valid bit set
     - 3
   * - ``i_form_done``
     - Earliest release of the strip
     - 5
   * - Release inputs past a formed strip
     - Every valid bit clear, slot offered again at the earliest
     - 3, 4

The slot contents leave the ring straight from their flops. With 3,659 bits
per slot (four maps of 864 bits, two pairs of c0 and c1 of 96 bits, the
run number and three valid bits), the slots hold 29,272 flops and the pose
buffers 6,160. Synthesized alone at the slow corner (``make synth-unit
UNIT=fdb_xfm_ring``), the ring meets 2222 ps with the results below. They
were measured with one reverse valid bit per slot, and the second bit was
not synthesized again. Both
worst paths start at ``i_take`` under the port budget of the constraints.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Area (µm²)
     - Worst setup slack (ps)
   * - default
     - 115,657
     - 17,322.6
     - +253.0
   * - layout
     - 115,710
     - 17,326.9
     - +475.9

The ring has not been laid out, and its slot outputs have not been timed
against the warpers that read them.

8 Temporal hole filling
=======================

With temporal filling enabled, an eye pixel that neither reference sees can
take the previous frame's output of the same eye, reprojected at the depth
that the hole filler gives it, instead of its spatial fill. What software and
the ports see is specified in the interface document (section 6.7) and the
arithmetic in the accuracy document (section 10). This section gives the
design. The forward path, the depth bands, the texture bands, the reverse
warpers and the blenders do not change. The mesh and temporal filling are
refused together, and per-strip poses work with temporal filling because the
eyes stay global-shutter views. Temporal filling is specified and not yet
built in the RTL.

8.1 Units
---------

The units that are added or change are listed below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Count
     - Change
   * - History read engine
     - fdb_hrd
     - 1
     - New. AXI4 256-bit read master on the second read port for six streams, the previous luma, CbCr and history planes of each eye, numbered 3e + p with p = 0 for luma, 1 for CbCr and 2 for history. 32 IDs and a reorder buffer of 256 beats, built from the read engine's own ID, order-table and reorder modules, so both ports keep one implementation of the ID and retire rules
   * - History band
     - fdb_hband
     - 2
     - New, one per eye. HROWS luma rows of previous luma and history words and HCROWS CbCr rows of CbCr pairs with the words of their chroma sites, a span error bit per burst of each slot, one conflict-free 2 × 2 luma and word footprint and one 2 × 2 CbCr and site-word footprint per clock
   * - Temporal filler
     - fdb_tfill
     - 2
     - New, one per eye, between the hole filler and the write engine. An evaluator in forward use with q as its depth input, q′, the frame and window checks, the row and span checks, the word checks, bilinear sampling, selection, the history word of every pixel, and the band's releases. One pixel per clock
   * - Control
     - fdb_ctrl
     - 1
     - TEMPORAL, HIST_THR, HISTe and MOTION registers and their push checks, the record of the last taken job's eye planes and cameras, the usability decision and the frame record of each bank at the take, HIST_STATUS, CNT_HIST_DROP, CNT_HIST_RD_ERR, the three new flags and the HIST_BAND interrupt cause
   * - Transform generator
     - fdb_xfm
     - 1
     - Frame part extended by steps 32 to 39 of the accuracy document for both eyes, with the previous eye cameras from the frame record and the rig motion. The history maps and their bounds sit in the table bank. Step 36 needs the row 2, c0 and c1 of the four reverse maps at the job's reference poses, which with strips enabled the frame part forms besides the strips
   * - Hole filler
     - fdb_hfill
     - 2
     - Passes each pixel's class (seen or filled) and depth q beside its value (``tpix_t``). Its output values do not change
   * - Write engine
     - fdb_wr
     - 1
     - Six streams, the history plane of each eye added, with 32 more beats per eye in its beat RAM. A row counts as written when its history bursts have their responses too. A running count of written rows per eye that continues across frames, the running row at which each of the last two frames started, and a write error bit per row of the last two frames, all for the history read engine
   * - Top
     - fdb_top
     - 1
     - Second AXI4 read port, the new units and their wiring

8.2 History band
----------------

Each eye's history band keeps HROWS = max(3 · BAND, 2 · BAND + 16) luma rows
and HCROWS = HROWS / 2 CbCr rows (``hist_rows`` and ``hist_crows`` in
``fdb_pkg``). A luma slot holds, per pixel, the 10-bit luma sample and the
16-bit history word. A CbCr slot holds, per pair, the Cb and Cr samples and
the history word of the pair's chroma site, luma pixel (2j, 2i) for pair j of
CbCr row i. The history stream of an even row 2i therefore writes the
words of luma slot 2i and the site words of CbCr slot i, and a history row is
fetched only when both slots are free. Luma and word lanes are split into
four banks by row parity and word parity, and the CbCr lanes likewise at
chroma resolution, as in the texture band, so that any 2 × 2 footprint
touches each bank once. The band has one reader, its eye's temporal filler,
so no bank is duplicated. Every array over 4,096 bits goes through the RAM
wrapper.

Each slot has one error bit per 256-byte span, HSPANS = MAX_WIDTH / 128 bits.
The bit of a luma slot is set by an error on the luma or history burst of the
span, and the bit of a CbCr slot by an error on the CbCr burst of the span or
on the history burst of the same span of luma row 2i. A bit is cleared when
its slot is refilled, before the first write of the new row, so the order in
which the bursts of a span retire does not matter. The bits are flip-flops,
because a pixel on a chroma site reads eight of them at once, two spans of
two luma rows and two spans of two CbCr rows.

A row counts as complete in the band once the last beat of each of its
streams has been written, luma and history for a luma row, CbCr and the
history of row 2i for CbCr row i, with the error bits of its spans final.

8.3 Rings and releases
----------------------

Both rings are addressed by running row numbers that continue across frames,
ROW_BITS and CROW_BITS wide like the texture band's, and the slot of a row is
kept by an increment-and-wrap counter. The history read engine fetches a row
only below the band's free limit, the oldest row that the temporal filler
still needs plus HROWS, or HCROWS for CbCr. The temporal filler of eye row t
needs luma rows t − BAND − 1 to t + BAND + 1 and CbCr rows
⌊(t − BAND − 1)/2⌋ to ⌊(t + BAND + 1)/2⌋ + 1, clamped to the frame. It starts
row t when the band holds those rows, releases luma row t − BAND − 1 and the
matching CbCr row when row t has passed, and releases every row of the frame
at the frame's end, never a row of the next frame.

HROWS exceeds the luma window of 2 · BAND + 3 rows by at least 13 rows at
every BAND, and HCROWS exceeds the CbCr window by 5 rows at BAND 8 and 13 at
BAND 32. The slot of the next frame's row k held the previous frame's row
H − HROWS + k, so the next frame's first window, rows 0 to BAND + 1, is
fetched while the temporal filler still has HROWS − 2 · BAND − 3 rows of its
frame to go. At least 13 row times at every BAND, that is 915 cycles on the
narrowest frames of 64 pixels, covers a read latency of 600 cycles, and the
first row of a frame does not wait for its history.

Running numbers of the history band keep the bound of section 3.9. A history
free limit adds HROWS to a release, and HROWS is below TEX_ROWS at every
build, so ROW_SPAN covers it. The written-row count and the frame bases of
section 8.4 lie within the frame being read and the frame after it, at most
2 · MAX_HEIGHT rows apart.

8.4 Written-row gate and write errors
-------------------------------------

The history rows of frame n are the output rows of frame n − 1, which the
block writes itself, often while frame n has started. AXI orders a read
after a write to the same address only once the write's response has
returned, so the history read engine fetches row r of eye e for frame n only
when the write engine's running count of written rows of eye e has passed
row r of frame n − 1. The count advances as the eye row counter does (all
planes of the row, history included, with their responses, and every earlier
row), and continues across frames. The write engine also reports the running
row at which each of its last two frames started, and the frame record names
the frame whose rows the job reads. A CbCr row i waits for luma row 2i + 1.
This is the only gate of the history streams besides band space, and no ISP
row takes part.

The write engine keeps a write error bit per row and eye for each of the last
two frames, 2 × 2 × MAX_HEIGHT bits, in two banks selected by the parity of
the frame's sequence number. The bit of row r is cleared when the frame
issues the first burst of row r and set by an error response on any burst of
the row. The history read engine takes it when the gate of row r passes, so
the bit is final, and passes it with the row into the band. Frame n + 1
writes its first burst only after frame n has passed the temporal filler,
which needs every history row of frame n, so the bank of frame n − 1 is free
again when frame n + 1 clears it.

Frame n's row t passes the temporal filler only after frame n − 1 has passed
it completely, and frame n − 1's writes never wait on frame n. The history of
frame n therefore cannot hold up the frame that writes it, and the gates form
no circle.

8.5 Temporal filler
-------------------

The temporal filler takes the hole filler's pixels in raster order, one per
clock, with their class and q, and hands every pixel with its history word to
the write engine under the write engine's ready. Its evaluator is the forward
evaluator (``fdb_proj``) with an 18-bit depth input (``HQ_BITS``), whose row
terms and 64-pixel reseeds come from the eye's history map in the table bank.
It evaluates every pixel, seen pixels included, so the stream stays in order
at a fixed latency, and it forms q′ from the reciprocal of W with one more
18 × 31 product. The footprint request goes to the band in the cycle after
the position is known, and the band answers after a fixed latency with four
luma samples and words and, on chroma sites, four CbCr pairs and site words,
with the span error bits. The word checks, the bilinear products of luma and
chroma and the selection follow in a short pipeline. Like the other deep
pipelines it never stalls inside and is throttled at its input by a credit
count equal to the free space in its output FIFO.

A frame whose history is not usable passes the filler without waiting for the
band. It still forms every history word, {0, qi} for seen pixels and 0 for
filled ones.

8.6 Budgets
-----------

The figures below are for the default build at 2048 × 2048 and 90 frames per
second with temporal filling enabled. They are computed from the formats and
were not measured.

.. list-table::
   :header-rows: 1

   * - Item
     - Figure
   * - History reads per frame
     - 2 eyes × (luma 8.4 + CbCr 4.2 + history 8.4) MB = 41.9 MB on the second read port, 9.1 bytes per clock at 1.1 × W × H cycles, 28% of that port
   * - Reads in flight on the second port
     - 32 × 256 bytes, covering 900 cycles (2.0 µs) at that rate
   * - History plane writes per frame
     - 16.8 MB, so writes in all are 42.0 MB, 9.1 bytes per clock, 28% of the write channel
   * - DRAM traffic
     - 125.8 MB per frame, 11.3 GB/s
   * - History bands
     - 2 × (96 × 2048 × 26 + 48 × 1024 × 36) bits = 1.72 MB, 143 KB at the layout build (HROWS 32, MAX_WIDTH 512)
   * - Span error bits
     - 2 × (96 + 48) × 16 = 4,608 flip-flops
   * - Reorder RAM of the history read engine
     - 256 × 256 bits = 8 KB, as in the read engine
   * - Write error bits
     - 2 × 2 × 2048 = 8,192 bits in the write engine
   * - Write engine beat RAM
     - 32 more beats per eye, 2 KB in all
   * - Temporal filler
     - One evaluator per eye, a few tens of cycles of pipeline, no RAM beyond its FIFOs, no row wait in steady state

With temporal filling the SRAM of the block grows from about 4.0 MB to about
5.7 MB. The second read port is needed because on the first port alone the
reads would double to 18.2 bytes per clock, and 32 reads in flight (8 KB)
would cover only 450 cycles at that rate, less than the 600-cycle read
latency that the targets are measured with, so every frame would be bound by
latency. Every target of the block holds with temporal filling enabled, with
read latency drawn from 200 to 600 cycles on both read ports. The tests run
sequences of several frames in which the head moves, so that background
disoccluded in one frame was seen in an earlier one, and report Y-PSNR over
the filled pixels with temporal filling and with spatial filling alone.
