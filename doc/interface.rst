=========================
Farandole-DIBR interface
=========================

1 Overview
==========

Farandole-DIBR is a single-clock block with one AXI4-Lite slave for its
registers, one AXI4 read master for the reference planes, a second AXI4 read
master for the history of temporal filling, one AXI4 write master for the eye
planes, two pulse inputs per reference camera from the ISP, and a row counter
per eye for the compositor. Software describes a frame as a job in
the staging registers and pushes it into a four-deep queue. The block fetches
the reference rows as the ISP reports them complete, and writes both eye frames.
Each eye frame is written either on the eye camera's own pixel grid or, with
the mesh enabled, on an output grid that a mesh in DRAM maps into the eye view,
so that the frame leaves the block pre-distorted for the display lens.
With per-strip poses enabled, each reference camera has a camera-to-rig pose
per strip of rows, read from a table in DRAM, and every reference row is
warped with the pose of its strip. This corrects the rolling-shutter readout
of a moving head. With temporal filling enabled, an eye pixel that neither
reference sees can take the previous frame's output of the same eye,
reprojected at the depth that the hole filler gives it, instead of its
spatial fill (section 6.7).

Every figure below that depends on the build uses the parameters of
``fdb_pkg`` (MAX_WIDTH, BAND, DEPTH_BITS, MESH_ROWS). The filtered depth ring
of each reverse warper holds ZROWS = MESH_ROWS + 4 rows, and a strip has at
least STRIP_MIN rows (section 6.6.1).

2 Ports
=======

2.1 Clock, reset and side-band
------------------------------

The clock, reset and side-band ports are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 6 8 60

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_clk``
     - in
     - 1
     - Clock for all logic and all AXI ports, 450 MHz nominal
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_isp_frame_start[1:0]``
     - in
     - 2
     - One-cycle pulse per reference: the ISP starts writing a new frame
   * - ``i_isp_row_done[1:0]``
     - in
     - 2
     - One-cycle pulse per reference: the ISP has finished one more row of all three planes
   * - ``o_eye_rows[1:0][15:0]``
     - out
     - 32
     - Per eye, output rows of frame ``o_eye_seq`` written with their responses (section 6.3)
   * - ``o_eye_seq[1:0][15:0]``
     - out
     - 32
     - Per eye, job sequence number of the frame that ``o_eye_rows`` counts
   * - ``o_frame_done``
     - out
     - 1
     - One-cycle pulse when both eyes of a frame are written and acknowledged
   * - ``o_irq``
     - out
     - 1
     - Level interrupt, the OR of the enabled interrupt causes

2.2 Register slave
------------------

The register slave is AXI4-Lite with 12-bit byte addresses and 32-bit data.
AWPROT and ARPROT are accepted and ignored. It handles one write and one read
at a time, and AW and W may arrive in either order or together. The read and
write channels are independent of each other.

.. list-table::
   :header-rows: 1
   :widths: 30 6 8 56

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_csr_awvalid``, ``o_csr_awready``
     - in, out
     - 1
     - Write address handshake
   * - ``i_csr_awaddr``, ``i_csr_awprot``
     - in
     - 12, 3
     - Write address, protection (ignored)
   * - ``i_csr_wvalid``, ``o_csr_wready``
     - in, out
     - 1
     - Write data handshake
   * - ``i_csr_wdata``, ``i_csr_wstrb``
     - in
     - 32, 4
     - Write data and byte strobes
   * - ``o_csr_bvalid``, ``i_csr_bready``, ``o_csr_bresp``
     - out, in, out
     - 1, 1, 2
     - Write response
   * - ``i_csr_arvalid``, ``o_csr_arready``
     - in, out
     - 1
     - Read address handshake
   * - ``i_csr_araddr``, ``i_csr_arprot``
     - in
     - 12, 3
     - Read address, protection (ignored)
   * - ``o_csr_rvalid``, ``i_csr_rready``
     - out, in
     - 1
     - Read data handshake
   * - ``o_csr_rdata``, ``o_csr_rresp``
     - out
     - 32, 2
     - Read data and response

Every access is to a whole word, and address bits [1:0] are ignored. The mapped
words are 0x000 to 0x03C, 0x040, 0x048 to 0x068, 0x100 to 0x1FC, 0x200 to
0x218, the three words 0x220 + 0x10·p + {0x0, 0x4, 0x8} of every plane p from 0
to 11, 0x2E0 to 0x2F8, 0x300, 0x304, the three words 0x310 + 0x10·e + {0x0,
0x4, 0x8} of each eye e, and 0x330 to 0x35C. An access to any other word
(0x044, 0x06C to 0x0FC, 0x21C, 0x22C + 0x10·p, 0x2FC, 0x308, 0x30C, 0x31C,
0x32C, and 0x360 up) returns SLVERR. A read of it returns zero
and a write to it is ignored. Writes to read-only registers are ignored and
return OKAY.

The timing of an access is given below. Cycle C is the cycle at whose end a
write changes the registers, and cycle S is the cycle whose register values a
read returns.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Event
     - Cycle
   * - AW and W handshakes
     - Either order, or the same cycle
   * - Write takes effect
     - C, one cycle after the later of the two handshakes
   * - BVALID asserted
     - C + 1, held until BREADY
   * - Next AW or W accepted
     - The cycle after the B handshake at the earliest
   * - AR handshake
     - A
   * - Registers sampled
     - S = A + 1
   * - RVALID asserted
     - S + 1, RDATA and RRESP held until RREADY
   * - Next AR accepted
     - The cycle after the R handshake at the earliest

A read returns the values as they stand at the start of cycle S. Events of
cycle S − 1 and earlier are visible, and events of cycle S are not, so a read
sampled in the cycle a write takes effect returns the value before the write.
With ready and valid always high the slave completes one write and one read
every three cycles, and the two can overlap.

2.3 Read master
---------------

The read master fetches the three planes of both references, with the mesh
enabled the mesh of each eye, and with strips enabled the pose table of each
reference. No two outstanding bursts share an ARID, so any burst may complete
in any order relative to bursts of other IDs. Beats of one ID must return in
order.

.. list-table::
   :header-rows: 1
   :widths: 30 6 8 56

   * - Port
     - Dir
     - Width
     - Function
   * - ``o_rd_arvalid``, ``i_rd_arready``
     - out, in
     - 1
     - Read address handshake
   * - ``o_rd_arid``
     - out
     - 5
     - Burst ID, 0 to 31
   * - ``o_rd_araddr``
     - out
     - 40
     - Byte address, aligned to 256 bytes
   * - ``o_rd_arlen``
     - out
     - 8
     - Beats minus one, 7, or less for the last burst of a row or knot row and for the last pose burst of a table
   * - ``o_rd_arsize``, ``o_rd_arburst``
     - out
     - 3, 2
     - Always 5 (32 bytes) and INCR
   * - ``i_rd_rvalid``, ``o_rd_rready``
     - in, out
     - 1
     - Read data handshake
   * - ``i_rd_rid``, ``i_rd_rdata``, ``i_rd_rresp``, ``i_rd_rlast``
     - in
     - 5, 256, 2, 1
     - Read data beat

Each of the six reference planes is read row by row in raster order, and
every byte of every row is requested exactly once per frame. A row of 2W bytes
is cut at each 256-byte boundary into bursts of eight beats (ARLEN 7). When W
is not a multiple of 128 the last burst of each row has four beats (ARLEN 3).
No burst crosses a 256-byte boundary or reads the padding up to the stride.

A mesh is read the same way, one knot row after the other, each knot row
exactly once per frame. The NK · 8 bytes of a knot row (section 3.2) are
rounded up to whole beats, so the last burst of a knot row has 1 to 8 beats
and may read up to 24 bytes past the last knot, which always lie inside the
stride. A frame with the mesh disabled reads no mesh.

A pose table is read entry by entry, each of its NS entries (section 6.6.1)
exactly once per frame, in bursts of up to four entries that never cross a
256-byte boundary. A burst of n entries has 2n beats (ARLEN 2n − 1), so every
burst has eight beats except the last of a table when NS is not a multiple of
four. The bursts of the two tables alternate, burst k of reference 0 before
burst k of reference 1 and burst k + 1 of reference 0, and both tables of a
frame are read before any entry of the next frame. A frame with strips
disabled reads no pose table.

A burst takes an ARID that has no burst outstanding, and the ID is free again
once the RLAST beat of its burst has been accepted. At most 32 bursts are
therefore outstanding, and an ID is never issued twice before its RLAST. The
block takes the lowest free ID, which the slave must not rely on. An ID can be
issued again from the third cycle after its RLAST handshake. Outside reset,
ARVALID stays high with stable fields until ARREADY.

Data is delivered to the block's consumers in the order the bursts were
requested, so the data of a burst that completes early is held until every
earlier burst has been delivered. The reorder buffer holds 256 beats in 64
entries of four, and a burst of five to eight beats takes two entries. Up to
64 bursts of four beats or fewer, or 32 of eight beats, can be requested and
not yet delivered.

A plane issues its next burst only when all of the conditions below hold. The
order between planes is free. One burst is chosen per cycle, round robin among
the planes that may proceed, and a plane that was chosen does not request in
the next cycle.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Plane
     - Condition
   * - Every plane
     - An ARID is free and the reorder buffer has an entry free for the burst, or two for a burst of more than four beats
   * - Luma, CbCr, depth
     - The row is ready under the rules of section 5
   * - Luma, CbCr
     - The running row number of the burst lies below the free limit of the reference's texture band. The limit is the oldest row still needed by either reverse warper of the reference plus TEX_ROWS luma rows, or TEX_CROWS CbCr rows. After reset the limits are TEX_ROWS and TEX_CROWS, so the first rows of the first frame can be fetched as soon as they are ready
   * - Depth
     - Both depth FIFOs of the reference (one per eye, 64 beats each) have room for the whole burst, counting the bursts still in flight
   * - Mesh
     - The running knot row of the burst lies below the free limit of the eye's mesh unit, which holds three knot rows. The ISP row counts do not apply
   * - Pose
     - The pose buffer of the burst's reference in the transform generator, which holds eight entries, has room for every entry of the burst, counting the bursts still in flight. The ISP row counts do not apply

TEX_ROWS is max(3 · BAND, 2 · BAND + 16) + MESH_ROWS and TEX_CROWS is half of
it. A slow forward warper therefore holds back only the depth plane of its own
reference, and a mesh is never held back by the ISP.

Running row numbers and free limits are internal and are not seen at any port
or register. Luma numbers are 14 bits wide and wrap every 16,384 rows, CbCr
numbers are 13 bits wide and wrap every 8,192 CbCr rows, and running knot rows
are 3 bits wide and wrap every 8 knot rows. A row lies below its
free limit when their difference at that width is positive (architecture
document, section 3.9).

``o_rd_rready`` is high from the second cycle after reset on, because space for
every burst is reserved before it is requested. A beat with RRESP other than
OKAY marks its burst: the block replaces the whole burst's data with zeros,
counts one read error and flags the frame. A zero depth code is an invalid
pixel, so a failed depth burst leaves holes and a failed texture burst reads as
black. The knots of a failed mesh burst read as zero, that is p = (0, 0), and
the frame completes. A failed pose burst is not used as data: each strip
whose entry it carried is formed with the job's own pose of its reference
(section 6.6.2), and the frame completes.

2.4 Write master
----------------

The write master stores both eyes' luma and CbCr planes.

.. list-table::
   :header-rows: 1
   :widths: 30 6 8 56

   * - Port
     - Dir
     - Width
     - Function
   * - ``o_wr_awvalid``, ``i_wr_awready``
     - out, in
     - 1
     - Write address handshake
   * - ``o_wr_awid``
     - out
     - 1
     - Always 0
   * - ``o_wr_awaddr``, ``o_wr_awlen``
     - out
     - 40, 8
     - Byte address aligned to 256 bytes, beats minus one (7, or 3 for the last burst of a row)
   * - ``o_wr_awsize``, ``o_wr_awburst``
     - out
     - 3, 2
     - Always 5 and INCR
   * - ``o_wr_wvalid``, ``i_wr_wready``
     - out, in
     - 1
     - Write data handshake
   * - ``o_wr_wdata``, ``o_wr_wstrb``, ``o_wr_wlast``
     - out
     - 256, 32, 1
     - Write data, strobes (always all ones), last beat
   * - ``i_wr_bvalid``, ``o_wr_bready``
     - in, out
     - 1
     - Write response handshake
   * - ``i_wr_bid``, ``i_wr_bresp``
     - in
     - 1, 2
     - Response ID and status

Each eye's luma row and, on even rows, its CbCr row are written in bursts of
eight beats that cover pixels 128m to 128m + 127 of the row. An eye frame has
OUT_W × OUT_H pixels, which is W × H with the mesh disabled. When OUT_W is not
a multiple of 128 the last burst of each row has four beats. Every eye byte of
a frame, history planes included, is written exactly once, and nothing else is
written.

The block presents an address only when every beat of its burst is buffered.
The burst is passed to the W channel at the same moment, so its W beats may
come before the AW handshake, as AXI4 allows. AWVALID never waits for WREADY,
so a slave that needs the address first still works. W beats follow AW order,
one burst at a time, without gaps caused by the datapath. Within an eye,
bursts are issued in the order in which their last beat is buffered, so on an
even row the CbCr and luma bursts of the same pixels alternate, CbCr first.
When both eyes have a burst ready the address channel alternates between them.
The order between the eyes is otherwise free.

At most 32 bursts wait for a response and at most eight for their data.
Outside reset, ``o_wr_bready`` is high whenever a burst is outstanding.
Responses return in order because one ID is used. A response other than OKAY
(EXOKAY included) counts one write error and flags the frame, and the frame
still completes.

With TEMPORAL.ENABLE set each eye also writes its history row with every
luma row, in bursts that cover the same pixels (section 3.4). Within an eye
the bursts still issue in the order in which their last beat is buffered, so
the history, CbCr and luma bursts of the same pixels are interleaved, and the
order among them is free. A write error on any burst of a row also marks that
row of the eye as failed for the next job's history (section 6.7.3).

2.5 History read master
-----------------------

The history read master fetches the previous job's luma, CbCr and history
planes of both eyes for a job whose history is usable (section 6.7.2). It
has its own ID space, and its signals are those of the read master of
section 2.3 with the prefix ``hrd``.

.. list-table::
   :header-rows: 1
   :widths: 30 6 8 56

   * - Port
     - Dir
     - Width
     - Function
   * - ``o_hrd_arvalid``, ``i_hrd_arready``
     - out, in
     - 1
     - Read address handshake
   * - ``o_hrd_arid``
     - out
     - 5
     - Burst ID, 0 to 31
   * - ``o_hrd_araddr``
     - out
     - 40
     - Byte address, aligned to 256 bytes
   * - ``o_hrd_arlen``
     - out
     - 8
     - Beats minus one, 7, or 3 for the last burst of a row
   * - ``o_hrd_arsize``, ``o_hrd_arburst``
     - out
     - 3, 2
     - Always 5 (32 bytes) and INCR
   * - ``i_hrd_rvalid``, ``o_hrd_rready``
     - in, out
     - 1
     - Read data handshake
   * - ``i_hrd_rid``, ``i_hrd_rdata``, ``i_hrd_rresp``, ``i_hrd_rlast``
     - in
     - 5, 256, 2, 1
     - Read data beat

The six planes are read row by row in raster order, and every byte of every
row of the previous frame is requested exactly once by a job whose history is
usable. Rows are cut into bursts as on the first read master, eight beats,
and four for the last burst of each row when W is not a multiple of 128. A
job whose history is not usable, and a job with TEMPORAL.ENABLE clear, read
nothing on this port. The IDs, the reorder buffer and the delivery in request
order follow the rules of section 2.3 in an ID space of their own, so an ID of
this port may equal one in flight on the first port. At most 32 bursts are
outstanding.

A plane issues its next burst only when all of the conditions below hold. The
order between planes is free, and one burst is chosen per cycle, round robin.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Plane
     - Condition
   * - Every plane
     - An ARID of this port is free and its reorder buffer has room for the burst
   * - Luma and history row r of eye e
     - Row r of eye e of the previous frame has been written (section 6.7.3)
   * - CbCr row j of eye e
     - Rows 2j and 2j + 1 of eye e of the previous frame have been written
   * - History row 2j of eye e
     - CbCr row j lies below the CbCr free limit too, because the row also fills the words of the chroma sites of CbCr row j
   * - Every plane of eye e
     - The running row number lies below the free limit of the eye's history band, which is the oldest row that the eye's temporal filler still needs plus HROWS luma rows, or HCROWS CbCr rows

HROWS is max(3 · BAND, 2 · BAND + 16) and HCROWS is half of it. No ISP row
count gates this port.

``o_hrd_rready`` is high from the second cycle after reset on. A beat with
RRESP other than OKAY marks its burst: its data is never used, its span
(section 6.7.5) serves no pixel, and it counts one in
CNT_HIST_RD_ERR and sets HIST_RD_ERR and the frame flag DONE_INFO[26]. It
does not count in CNT_RD_ERR, and the frame completes.

3 Memory formats
================

3.1 Image planes
----------------

Every plane is stored as 16-bit little-endian containers with the value in the
low bits and zeros above it. Row i of a plane starts at ``base + i * stride``.
Only the bytes of the row are read or written, never the padding up to the
stride.

.. list-table::
   :header-rows: 1

   * - Plane
     - Samples per row
     - Rows
     - Row bytes
     - Value bits
   * - Luma (reference)
     - W
     - H
     - 2W
     - 10
   * - CbCr, interleaved, Cb first (reference)
     - W/2 pairs
     - H/2
     - 2W
     - 10
   * - Luma (eye)
     - OUT_W
     - OUT_H
     - 2 · OUT_W
     - 10
   * - CbCr, interleaved, Cb first (eye)
     - OUT_W/2 pairs
     - OUT_H/2
     - 2 · OUT_W
     - 10
   * - Depth (reference)
     - W
     - H
     - 2W
     - DEPTH_BITS
   * - History (eye)
     - W
     - H
     - 2W
     - 16

Beat k of a row holds row bytes 32k to 32k + 31. Sample i of a luma or depth
beat is in bits [16i +: 16], and pair i of a CbCr beat has Cb in bits
[32i +: 16] and Cr in bits [32i + 16 +: 16]. The block ignores the container
bits above the value when it reads and writes zeros there.

Chroma pair j of CbCr row i is co-sited with luma sample (2j, 2i). The frame
width W is a multiple of 64 from 64 to MAX_WIDTH, the height H is even from 2 to
2048, and every base address and stride is a multiple of 256 bytes.

The depth code d is linear in inverse depth. Code 0 means no depth. Code d from
1 to 2^DEPTH_BITS − 1 stands for the inverse depth

    w(d) = 1/far + d · Δw,  Δw = (1/near − 1/far) / (2^DEPTH_BITS − 1)

in 1/mm, so larger codes are nearer and the largest code is the near plane.

With the mesh disabled the eye planes have the frame size, OUT_W = W and
OUT_H = H. With it enabled OUT_W and OUT_H come from the OUT_SIZE register.
OUT_W is a multiple of 64 from 64 to W, and OUT_H is even from 2 to H.

3.2 Mesh
--------

Each eye has its own mesh, in plane 10 for eye 0 and plane 11 for eye 1. It is
a grid of knots spaced 32 output pixels apart, and knot (i, j) holds the
position p in the eye view that output pixel (32i, 32j) shows. Knot row j starts
at ``base + j * stride``, and knot i lies at byte 8i of its row. The sizes of a
mesh are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - Knots per row, NK
     - OUT_W/32 + 1
   * - Knot rows, NKR
     - ⌈OUT_H/32⌉ + 1
   * - Row bytes
     - 8 · NK
   * - Base address and stride
     - Multiples of 256 bytes, stride at least 8 · NK

The fields of one knot are listed below. Both are little-endian two's
complement words in eye-view pixels, with 8 fraction bits.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Bytes
     - Field
     - Format
   * - 0 to 3
     - x
     - Signed Q24.8
   * - 4 to 7
     - y
     - Signed Q24.8

When a knot is loaded each coordinate saturates to the signed 21-bit range
−2^20 to 2^20 − 1 in units of 1/256 pixel, which is −4096 to 4096 − 1/256
pixels. Beat k of a knot row holds knots 4k to 4k + 3, knot i in bits [64 (i
mod 4) +: 64] with x in the lower half. Bytes of the last beat past knot NK − 1
are ignored. Every knot row is needed. When OUT_H is a multiple of 32, the last
knot row serves only as the lower edge of the last cell row.

The pixel position that the mesh gives between its knots is defined in
section 6.2.1. An identity mesh, whose knot (i, j) holds (32i, 32j), gives the
same eye planes as the mesh disabled.

3.3 Pose table
--------------

With strips enabled each reference has a pose table of NS entries of 64
bytes, one per strip of the frame (section 6.6.1). Entry k, for strip k,
starts at ``base + 64 * k``, with the base from POSEr_LO and POSEr_HI. The
fields of one entry are listed below. Every word is little-endian.

.. list-table::
   :header-rows: 1
   :widths: 12 14 44 30

   * - Word
     - Bytes
     - Field
     - Format
   * - 0 to 8
     - 0 to 35
     - Camera-to-rig rotation R00 to R22, row-major
     - Signed Q2.30, as CAMc_R00 to CAMc_R22
   * - 9 to 11
     - 36 to 47
     - Camera centre in the rig, TX, TY, TZ
     - Signed Q12.20 mm, as CAMc_TX to CAMc_TZ
   * - 12 to 15
     - 48 to 63
     - Unused
     - Ignored

An entry fills two beats. Words 0 to 7 are in the first beat and words 8 to 15
in the second, word i of a beat in bits [32 (i mod 8) +: 32]. The entry values
are not checked, and the accuracy figures hold for strip poses inside the
operating range of the arithmetic and accuracy document (section 2).

3.4 History plane
-----------------

With TEMPORAL.ENABLE set each eye writes a history plane beside its luma and
CbCr planes, at the base address in HISTe_LO and HISTe_HI with the stride in
HISTe_STRIDE. It holds one 16-bit word per eye pixel, W words per row and H
rows, laid out as a luma plane (section 3.1), and the next job with temporal
filling reads it back. The fields of a history word are listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Bits
     - Field
     - Value
   * - 15 to 13
     - age
     - 0 for a pixel that a reference saw, 1 to 7 for a pixel filled from the history
   * - 12 to 0
     - qi
     - Eye inverse depth of the pixel in whole code units, rounded half up and saturated at 8191

A word of zero means no history. A pixel filled spatially is written as zero.
A seen pixel whose depth rounds to zero code units is written as zero too and
serves as no history. The words are formed as the arithmetic and accuracy
document states (section 10.1). With TEMPORAL.ENABLE clear no history plane
is written or read.

4 Registers
===========

4.1 Register map
----------------

All registers are 32 bits wide. The access types are RO (read only), RW (read
and write), WO (write only, reads return zero) and W1C (write one to clear).
Partial writes update the bytes enabled by WSTRB. CTRL, IRQ_STATUS,
IRQ_ENABLE, MESH_STATUS, HIST_STATUS, MESH and TEMPORAL keep all their bits
in byte 0 and act only when WSTRB[0] is set. ERR_FLAGS clears bits [7:0] with
WSTRB[0] and bits [11:8] with WSTRB[1].
Bits not listed in the table read as zero and ignore writes. The access type
and reset value of a register apply to each of its fields.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 14 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x46444230
     - Block identifier
   * - 0x004
     - BUILD
     - RO
     - build
     - [15:0] MAX_WIDTH, [23:16] BAND, [27:24] DEPTH_BITS
   * - 0x008
     - CTRL
     - WO
     - 0
     - [0] PUSH, [1] CLR_CNT, [2] DONE_POP
   * - 0x00C
     - STATUS
     - RO
     - 0
     - [2:0] queue level (0 to 4), [3] queue full, [4] idle, [5] bank 0 valid, [6] bank 1 valid, [7] completion entry available
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - [0] FRAME_DONE, [1] QUEUE_SPACE, [2] ERROR, [3] POSE, [4] HIST_BAND
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - [4:0] same bits as IRQ_STATUS
   * - 0x018
     - ERR_FLAGS
     - W1C
     - 0
     - [0] RD_ERR, [1] WR_ERR, [2] PUSH_FULL, [3] PUSH_BAD, [4] ISP_SHORT, [5] POSE, [6] BAND_DROP, [7] WIN_DROP, [8] MESH, [9] HIST_BAND, [10] HIST_DROP, [11] HIST_RD_ERR
   * - 0x01C
     - JOB_SEQ
     - RO
     - 0
     - [15:0] sequence number of the next accepted push
   * - 0x020
     - CNT_BAND
     - RO
     - 0
     - Source pixels dropped beyond the band, one per source pixel and eye
   * - 0x024
     - CNT_WIN
     - RO
     - 0
     - Eye pixels made holes by the reverse window check, one per eye pixel and reference
   * - 0x028
     - CNT_RD_ERR
     - RO
     - 0
     - Read bursts with an error response
   * - 0x02C
     - CNT_WR_ERR
     - RO
     - 0
     - Write bursts with an error response
   * - 0x030
     - CNT_REFUSED
     - RO
     - 0
     - Refused pushes
   * - 0x034
     - CNT_FRAMES
     - RO
     - 0
     - Completed frames, including those lost to a full completion queue
   * - 0x038
     - CNT_MESH
     - RO
     - 0
     - Output pixels made holes because their row is not held, one per output pixel and reverse warper
   * - 0x03C
     - MESH_STATUS
     - W1C
     - 0
     - [0] PACE eye 0, [1] PACE eye 1
   * - 0x040
     - DONE_INFO
     - RO
     - 0
     - Head of the completion queue: [15:0] job sequence number, [16] read error, [17] write error, [18] ISP short frame, [19] pose beyond band, [20] band drops, [21] window drops, [22] mesh flag, [23] mesh pace, [24] history band, [25] history drops, [26] history read error, [27] history skipped, [30] overflow, [31] valid. All zero when the queue is empty
   * - 0x048
     - EYE0_ROWS
     - RO
     - 0xFFFF0000
     - [15:0] rows written, [31:16] job sequence number (same as the ports)
   * - 0x04C
     - EYE1_ROWS
     - RO
     - 0xFFFF0000
     - As EYE0_ROWS for eye 1
   * - 0x050
     - ISP0
     - RO
     - 0
     - [15:0] current ISP frame number, [30:16] rows done in it (saturates at 0x7FFF), [31] started
   * - 0x054
     - ISP1
     - RO
     - 0
     - As ISP0 for reference 1
   * - 0x058
     - BUILD_MESH
     - RO
     - build
     - [7:0] MESH_ROWS
   * - 0x05C
     - BUILD_STRIP
     - RO
     - build
     - [15:0] STRIP_MIN, [31:16] STRIP_PIX_MIN
   * - 0x060
     - CNT_HIST_DROP
     - RO
     - 0
     - Filled eye pixels refused the history because it was not available (section 6.7.5), one per eye pixel
   * - 0x064
     - CNT_HIST_RD_ERR
     - RO
     - 0
     - History read bursts with an error response
   * - 0x068
     - HIST_STATUS
     - W1C
     - 0
     - [0] SKIPPED
   * - 0x100 + 0x40·c
     - CAMc_FX, _FY, _CX, _CY
     - RW
     - 0
     - Intrinsics at +0x0, +0x4, +0x8, +0xC, unsigned Q16.16 pixels
   * - 0x110 + 0x40·c
     - CAMc_R00 .. CAMc_R22
     - RW
     - 0
     - Camera-to-rig rotation, nine words row-major, signed Q2.30
   * - 0x134 + 0x40·c
     - CAMc_TX, _TY, _TZ
     - RW
     - 0
     - Camera centre in the rig, signed Q12.20 mm
   * - 0x200
     - NEAR
     - RW
     - 0
     - Near plane, unsigned Q16.16 mm
   * - 0x204
     - FAR
     - RW
     - 0
     - Far plane, unsigned Q16.16 mm
   * - 0x208
     - SIZE
     - RW
     - 0
     - [15:0] width, [31:16] height
   * - 0x20C
     - BLEND_THR
     - RW
     - 0
     - [23:0] blend depth threshold, Q20.4 code units
   * - 0x210
     - BG_THR
     - RW
     - 0
     - [23:0] hole-filler background threshold, Q20.4 code units
   * - 0x214
     - HOLE
     - RW
     - 0
     - [1:0] hole expansion width (0 to 3), [6:4] narrow-hole limit (1 to 4)
   * - 0x218
     - ISP_FRAME
     - RW
     - 0
     - [15:0] ISP frame number read from reference 0, [31:16] from reference 1
   * - 0x220 + 0x10·p
     - PLANEp_LO
     - RW
     - 0
     - Plane base address [31:0]
   * - 0x224 + 0x10·p
     - PLANEp_HI
     - RW
     - 0
     - [7:0] plane base address [39:32]
   * - 0x228 + 0x10·p
     - PLANEp_STRIDE
     - RW
     - 0
     - Row stride in bytes
   * - 0x2E0
     - OUT_SIZE
     - RW
     - 0
     - [15:0] output width, [31:16] output height
   * - 0x2E4
     - MESH
     - RW
     - 0
     - [0] ENABLE
   * - 0x2E8
     - STRIP
     - RW
     - 0
     - [0] ENABLE, [31:16] STRIP_ROWS
   * - 0x2EC + 0x8·r
     - POSEr_LO
     - RW
     - 0
     - Pose table base address [31:0] of reference r
   * - 0x2F0 + 0x8·r
     - POSEr_HI
     - RW
     - 0
     - [7:0] pose table base address [39:32] of reference r
   * - 0x300
     - TEMPORAL
     - RW
     - 0
     - [0] ENABLE, [6:4] AGE_LIMIT (1 to 7)
   * - 0x304
     - HIST_THR
     - RW
     - 0
     - [23:0] history depth threshold, Q20.4 code units
   * - 0x310 + 0x10·e
     - HISTe_LO
     - RW
     - 0
     - History plane base address [31:0] of eye e
   * - 0x314 + 0x10·e
     - HISTe_HI
     - RW
     - 0
     - [7:0] history plane base address [39:32] of eye e
   * - 0x318 + 0x10·e
     - HISTe_STRIDE
     - RW
     - 0
     - History plane row stride in bytes of eye e
   * - 0x330
     - MOTION_R00 .. MOTION_R22
     - RW
     - 0
     - Rig rotation from the previous frame to this one, nine words row-major, signed Q2.30
   * - 0x354
     - MOTION_TX, _TY, _TZ
     - RW
     - 0
     - Rig translation from the previous frame to this one, signed Q12.20 mm

The camera index c of the CAMc registers is given below.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - c
     - Camera
   * - 0
     - Reference 0
   * - 1
     - Reference 1
   * - 2
     - Eye 0
   * - 3
     - Eye 1

The plane index p of the PLANEp registers is given below. The memory format of
each plane is given in section 3.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - p
     - Plane
   * - 0
     - Reference 0 luma
   * - 1
     - Reference 0 CbCr
   * - 2
     - Reference 0 depth
   * - 3
     - Reference 1 luma
   * - 4
     - Reference 1 CbCr
   * - 5
     - Reference 1 depth
   * - 6
     - Eye 0 luma
   * - 7
     - Eye 0 CbCr
   * - 8
     - Eye 1 luma
   * - 9
     - Eye 1 CbCr
   * - 10
     - Eye 0 mesh
   * - 11
     - Eye 1 mesh

Every counter is 32 bits, saturates at 0xFFFFFFFF and is cleared by
CTRL.CLR_CNT. CNT_BAND, CNT_WIN and CNT_MESH can add up to four in one cycle,
one for each warper that drops a pixel, and CNT_HIST_DROP up to two, one for
each temporal filler. Both reverse warpers of an eye see the
same output row ranges, so a pixel whose row is not held counts twice in
CNT_MESH. Events and the clear are registered before the count, so a counter
shows an event or a clear one cycle later than the other registers (section
4.5). The events of the clearing write's cycle are cleared with the count.

STATUS.idle is set when the job queue is empty, neither table bank is valid,
the transform generator is not computing a job, no stage holds data of a frame
(the mesh units, filtered depth rings, history read master, history bands and
temporal fillers included) and the depth bands have been cleared after reset. Software can reset the block without loss when it
reads idle. The bits of one CTRL write act together when the write takes
effect.

BUILD_STRIP gives the smallest strip height STRIP_MIN of the build and the
smallest strip STRIP_PIX_MIN in pixels (section 6.6.1). The reference index r
of POSEr_LO and POSEr_HI is the camera index c of that reference, 0 or 1. The
eye index e of the HISTe registers is 0 for eye 0 (camera 2) and 1 for eye 1
(camera 3).

HIST_STATUS.SKIPPED is set by the take of a job whose history is skipped
(section 6.7.2) and stays set until software writes one to it. It is neither
an error nor an interrupt cause.

Bit e of MESH_STATUS is set by a pace event of eye e (section 6.2.3) and stays
set until software writes one to it. It reports a mesh that runs slower than
the forward path, and it is neither an error nor an interrupt cause. BUILD_MESH
gives the MESH_ROWS of the build, from which software can tell whether a mesh
fits the filtered depth ring.

4.2 Job staging and the queue
-----------------------------

The registers from 0x100 up form the staging set. Writing CTRL.PUSH checks the
staging set as it stands when the write takes effect and, if it passes, copies
it into the job queue at the end of that cycle with the job sequence number in
JOB_SEQ. JOB_SEQ is 0 after reset and increments, modulo 2^16, with every
accepted push. A refused push uses no sequence number. The staging set keeps
its contents, so the next job may change only what differs.

A push is refused when any of the conditions below holds as the write takes
effect. A refused push is counted once in CNT_REFUSED and sets the flag of
every condition that it meets in ERR_FLAGS, so a push that fails a check and
finds the queue full sets both flags.

.. list-table::
   :header-rows: 1
   :widths: 28 56 16

   * - Item
     - Refused when
     - Flag
   * - Job queue
     - It holds four jobs before any take of the same cycle
     - PUSH_FULL
   * - SIZE width
     - Not a multiple of 64, or outside 64 to MAX_WIDTH
     - PUSH_BAD
   * - SIZE height
     - Odd, or outside 2 to 2048
     - PUSH_BAD
   * - PLANEp address and stride
     - Not a multiple of 256 for any of planes 0 to 9, or for plane 10 or 11 while MESH.ENABLE is set
     - PUSH_BAD
   * - PLANEp_STRIDE
     - Below twice the SIZE width for any of planes 0 to 9, or below 8 · (OUT_W/32 + 1) for plane 10 or 11 while MESH.ENABLE is set
     - PUSH_BAD
   * - OUT_SIZE width, while MESH.ENABLE is set
     - Not a multiple of 64, or outside 64 to the SIZE width
     - PUSH_BAD
   * - OUT_SIZE height, while MESH.ENABLE is set
     - Odd, or outside 2 to the SIZE height
     - PUSH_BAD
   * - NEAR, FAR
     - NEAR is zero, or NEAR is not below FAR (compared unsigned)
     - PUSH_BAD
   * - HOLE narrow-hole limit
     - Outside 1 to 4
     - PUSH_BAD
   * - CAMc_FX, CAMc_FY
     - Outside 64 to 8192 pixels for any of the four cameras
     - PUSH_BAD
   * - STRIP_ROWS, while STRIP.ENABLE is set
     - Not a power of two, below STRIP_MIN or above 2048
     - PUSH_BAD
   * - STRIP_ROWS · SIZE width, while STRIP.ENABLE is set
     - Below STRIP_PIX_MIN
     - PUSH_BAD
   * - POSEr address, while STRIP.ENABLE is set
     - Not a multiple of 256 for reference 0 or reference 1
     - PUSH_BAD
   * - TEMPORAL.ENABLE
     - Set together with MESH.ENABLE
     - PUSH_BAD
   * - HISTe address and stride, while TEMPORAL.ENABLE is set
     - Not a multiple of 256 for eye 0 or eye 1
     - PUSH_BAD
   * - HISTe_STRIDE, while TEMPORAL.ENABLE is set
     - Below twice the SIZE width for eye 0 or eye 1
     - PUSH_BAD
   * - TEMPORAL AGE_LIMIT, while TEMPORAL.ENABLE is set
     - Outside 1 to 7
     - PUSH_BAD

With MESH.ENABLE clear, OUT_SIZE and planes 10 and 11 are not checked, and the
job's output size is its frame size whatever OUT_SIZE holds. With STRIP.ENABLE
clear, STRIP_ROWS and the POSEr registers are not checked and no pose table is
read. With TEMPORAL.ENABLE clear, AGE_LIMIT and the HISTe registers are not
checked, and no history plane is read or written. The principal points,
rotations, translations, thresholds, expansion width, ISP frame numbers, knot
values, pose table entries and the rig motion are not checked, and neither is
an overlap between planes. The outcome of an overlap between a job's planes
and those of the job before it is given in section 6.7.6.
The accuracy figures hold only inside the operating range of the arithmetic and
accuracy document (section 2), which the checks do not enforce. A near plane of
1 mm is accepted, for example. The thresholds and the HOLE fields act as that
document describes in sections 8.2 and 8.3, and HIST_THR and AGE_LIMIT as in
section 10.5, with depths in units of Δw.

The transform generator takes the oldest job when it is not computing another
one, no strip of a taken job can be formed, and the table bank that the job
will fill is not valid. The job with sequence number n fills bank n mod 2. A
job pushed into an empty queue can be taken three cycles after its push takes
effect at the earliest. At the take the job's parameters are shadowed into the
bank. On an idle generator with strips disabled the bank becomes valid with g,
the blend weights and the expansion directions final 2,707 cycles later,
together with the frame's first strip. A job taken while an earlier frame
still has strips to form gets its frame part alone, and its bank becomes
valid 502 cycles after the take. The generator forms every later strip in
2,333 cycles (section 6.6.5) and can take the next job between two strips if
its bank is free. The queue level
in STATUS counts the job offered to the generator until it is taken.

4.3 Completion and interrupts
-----------------------------

Each table bank has its own set of frame flags, the twelve flags of DONE_INFO.
An event sets the flags of the bank of the frame it belongs to, so an error in
the first rows of frame n + 1 while frame n drains is reported with n + 1 only.
The take of a job clears the flags of the bank it will fill. An event for that
bank in the same cycle is lost, because the frame it belongs to has already
completed. A read error is never such an event, because a frame completes
only once every read burst that it issued has returned and its error has been
recorded (section 6.1).

When a frame completes, its sequence number and the flags of its bank,
including events of the same cycle, are appended to a four-entry completion
queue read through DONE_INFO and advanced by CTRL.DONE_POP. Entries stay in
completion order. A completion that arrives while four entries are held is
lost and sets the overflow bit, unless a DONE_POP takes effect in the same
cycle, in which case the entry is kept. The overflow bit stays set until the
next DONE_POP that removes an entry.

The ERR_FLAGS bits and the status bits of MESH_STATUS and HIST_STATUS are listed below with the
DONE_INFO bit that records the same event for the frame it belongs to. Every
one of them stays set until software writes one to it.

.. list-table::
   :header-rows: 1
   :widths: 14 30 12 44

   * - Flag
     - Set by
     - Frame flag
     - Software action
   * - RD_ERR
     - A read burst with an error response
     - DONE_INFO[16]
     - Treat the flagged frame as damaged (section 2.3)
   * - WR_ERR
     - A write burst with an error response
     - DONE_INFO[17]
     - Treat the eye planes of the flagged frame as incomplete in memory
   * - PUSH_FULL
     - A push refused because the queue is full
     - None
     - Push the job again after QUEUE_SPACE, with ISP_FRAME updated if the ISP has moved on (section 5)
   * - PUSH_BAD
     - A push refused by a check of section 4.2
     - None
     - Correct the staging registers and push again
   * - ISP_SHORT
     - An ISP frame that ends with fewer rows than a job that reads it (section 5)
     - DONE_INFO[18]
     - Treat the flagged frame as damaged (section 5)
   * - POSE
     - A strip whose displacement bound exceeds BAND in either reference, once the generator has formed its maps (section 6.6.5)
     - DONE_INFO[19]
     - None needed, the frame runs. Pixels that land beyond the band are dropped as for BAND_DROP
   * - BAND_DROP
     - Any source pixel dropped beyond the band
     - DONE_INFO[20]
     - Read CNT_BAND for the number of pixels dropped
   * - WIN_DROP
     - Any eye pixel made a hole by the reverse window check
     - DONE_INFO[21]
     - Read CNT_WIN for the number of pixels made holes
   * - MESH
     - A lit output row whose clamped range is wider than the filtered depth ring, or which goes back above released rows (section 6.2.2)
     - DONE_INFO[22]
     - Read CNT_MESH for the number of pixels made holes. A mesh that stays within the ring of the build (BUILD_MESH) raises no such event
   * - PACE (MESH_STATUS)
     - A lit output row of eye e that falls behind the forward path's pace (section 6.2.3), in bit e
     - DONE_INFO[23]
     - None needed, the frame completes more slowly. The latency limit of section 6.4 does not apply to its eye
   * - HIST_BAND
     - A history map whose displacement bound exceeds BAND, once the generator has formed it (section 6.7.4)
     - DONE_INFO[24]
     - None needed, the frame runs. Filled pixels whose footprint leaves the history window keep their spatial fill and count in CNT_HIST_DROP
   * - HIST_DROP
     - Any filled pixel refused the history because it was not available (section 6.7.5)
     - DONE_INFO[25]
     - Read CNT_HIST_DROP for the number of pixels
   * - HIST_RD_ERR
     - A history read burst with an error response (section 2.5)
     - DONE_INFO[26]
     - None needed, the pixels that would use the burst keep their spatial fill
   * - SKIPPED (HIST_STATUS)
     - The take of a job with temporal filling enabled whose history is not usable (section 6.7.2)
     - DONE_INFO[27]
     - None needed, the frame is filled spatially and writes its history plane

The IRQ_STATUS bits are listed below. ``o_irq`` is driven from registers, is
low during reset, and is high while any bit of IRQ_STATUS AND IRQ_ENABLE is
set.

.. list-table::
   :header-rows: 1
   :widths: 14 28 34 24

   * - Bit
     - Set by
     - Software action
     - Cleared by
   * - FRAME_DONE
     - Every completion
     - Drain the completion queue (section 6.5)
     - Writing one
   * - QUEUE_SPACE
     - A take while the queue holds four jobs
     - Push the next job
     - Writing one
   * - ERROR
     - Every cycle in which ERR_FLAGS is non-zero or an error event arrives
     - Read ERR_FLAGS, act on each bit set and write the value read back to ERR_FLAGS
     - Writing one once ERR_FLAGS is zero
   * - POSE
     - A strip whose displacement bound exceeds BAND in either reference, once the generator has formed its maps
     - As for ERR_FLAGS.POSE
     - Writing one
   * - HIST_BAND
     - A history map whose displacement bound exceeds BAND, once the generator has formed it
     - As for ERR_FLAGS.HIST_BAND
     - Writing one

ERROR is a level cause that follows ERR_FLAGS. The cycles in which the bits
and ``o_irq`` change are given in section 4.5.

4.4 Concurrent events
---------------------

Where two requests meet on one register or resource in the same cycle, the
outcome is fixed as below.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Event
     - Outcome
   * - Two source pixels land on one target pixel
     - The larger key {code, inverted tag} is kept, in any arrival order, so of two equal codes from two strips the even strip's is kept (section 6.6.3)
   * - PUSH in the cycle the generator takes a job
     - Both happen. The full test uses the queue level before the take, so a push to a full queue is refused
   * - A register is read in the cycle a write to it takes effect
     - The read returns the value before the write
   * - A counter is read in the cycle it increments
     - The read returns the value before the increment
   * - CLR_CNT in the cycle of a counted event
     - The counter becomes zero, also when the event is a refused push of the same write
   * - A staging write and a push
     - The slave handles one write at a time, so the push copies the staging set as it was before the later write
   * - W1C clear of a bit in the cycle its cause occurs again
     - The bit stays set
   * - W1C clear of IRQ_STATUS.ERROR while ERR_FLAGS is non-zero
     - The bit stays set
   * - A push that fails a check and finds the queue full
     - Refused once, both PUSH_FULL and PUSH_BAD set
   * - DONE_POP with an empty completion queue
     - No effect
   * - Completion while the completion queue is full
     - The new entry is lost and the overflow bit is set
   * - Completion and DONE_POP in one cycle with the completion queue full
     - Both happen, and the new entry is kept
   * - The take of a job and a frame-flag event for the bank it fills
     - The take wins, the flags are cleared and the event is lost
   * - The take of a job whose history is skipped
     - The take clears the flags of the bank and sets its history skipped flag, DONE_INFO[27], in the same cycle, so the flag is kept
   * - ISP row-done and frame-start pulses of one reference in one cycle
     - The row counts toward the ending frame, then the count restarts at zero
   * - Two eyes with a write burst ready
     - The address channel alternates between them
   * - Several planes ready to issue a read burst, the two meshes and the pose tables included
     - One is chosen round robin, the order is free. The pose bursts keep their own order (section 2.3)
   * - The read engine delivering pose entries, and the generator taking entries from its pose buffer
     - Cannot meet on one entry. A pose burst is requested only once its reference's buffer has room for all its entries, and an entry is freed only when the generator has read it
   * - The generator writing the maps of a strip into a slot, and a warper reading the maps of the strip that the slot held
     - Cannot meet. The slot of strip s + 4 is written only once both forward warpers of the reference have finished strip s and the texture need of both reverse warpers of the reference lies past the last row of strip s (architecture document, section 7.3). A reverse warper's need moves only once every texture read of its previous output row has issued, and a pixel has left the evaluator before its texture read
   * - A warper waiting for the maps of a strip, and the generator completing them
     - The maps become visible as a whole. The warper reads a slot only once the slot's valid bit shows the maps of the strip it waits for, and it may start its row from the cycle after that
   * - POSE events of two strips, or a POSE event and a W1C clear of ERR_FLAGS.POSE, in one cycle
     - The generator forms one strip at a time, so two POSE events never meet. A clear in the cycle of an event leaves the flag set
   * - Mesh events of both eyes, or a mesh event and a pace event, in one cycle
     - Each sets its flag, and ERR_FLAGS.MESH and the frame flag are set once
   * - The post-filter writing a filtered row into a ring slot, and the reverse warper reading that slot
     - Cannot meet on one word. Filtered row t is written only once the reverse warper has released row t − ZROWS. The warper reads complete rows it holds, and of the row in progress only columns written in an earlier cycle, because a cell that can reach that row waits until the ring has written every column the cell can read
   * - A reverse warper releasing ring or texture rows while reads of its previous output row are still to issue
     - The release takes effect only once every ring and texture read of the previous row has issued, so a slot is never refilled under a pending read
   * - Both reverse warpers of a reference releasing texture rows in one cycle
     - The read engine's free limit follows the older of the two needs
   * - The read engine writing a texture slot that a reverse warper reads
     - Cannot occur while the read engine obeys the free limit (section 2.3)
   * - The read engine delivering a knot row, and the mesh unit using the knot rows it holds
     - Cannot meet on one row. The read engine fetches a knot row only below the mesh unit's free limit, which passes a row only once the unit has finished with the row that its buffer slot held
   * - A history read of row r of eye e, and the previous job's writes of that row
     - Cannot meet. The read is requested only once every burst of the row in every plane has its response (section 6.7.3), and the row's write error bit is final then
   * - The history read master writing a history band slot, and the temporal filler reading it
     - Cannot meet on one slot. A row is fetched only below the band's free limit, which passes a slot only once the temporal filler has released the row it held
   * - History read errors on the luma, CbCr and history bursts of one span, in any order of their responses
     - The span serves no pixel. The temporal filler reads a history row only once every burst of that row in its planes has been delivered with its error mark, so the order of the responses does not change which pixels use the span
   * - A take while the job before it still reads its own history
     - Both proceed. Each job reads with its own frame record, and the take writes only the record of the job it takes
   * - History drops of both eyes in one cycle
     - CNT_HIST_DROP adds two, and HIST_DROP and the frame flag are set once
   * - A history band event, and a W1C clear of ERR_FLAGS.HIST_BAND or IRQ_STATUS.HIST_BAND, in one cycle
     - The flag stays set

4.5 Update timing
-----------------

The first read that shows each kind of change is given below as its sample
cycle S (section 2.2), or for a port as the first cycle that shows it. E is the
cycle of the event and C the cycle in which a register write takes effect.

.. list-table::
   :header-rows: 1
   :widths: 40 34 26

   * - Change
     - Visible in
     - From
   * - Register write
     - The register written
     - S = C + 1
   * - Accepted push
     - JOB_SEQ, STATUS queue level
     - S = C + 1
   * - Interrupt cause
     - IRQ_STATUS
     - S = E + 1
   * - Interrupt cause, IRQ_STATUS or IRQ_ENABLE write
     - ``o_irq``
     - Cycle E + 1 or C + 1
   * - Error event, pace event, or the take of a job whose history is skipped
     - ERR_FLAGS, MESH_STATUS, or HIST_STATUS
     - S = E + 1
   * - Counted event
     - CNT_BAND to CNT_MESH, CNT_HIST_DROP, CNT_HIST_RD_ERR
     - S = E + 2
   * - CTRL.CLR_CNT
     - CNT_BAND to CNT_MESH, CNT_HIST_DROP and CNT_HIST_RD_ERR, which read zero
     - S = C + 2
   * - Completion (``o_frame_done`` high in E)
     - DONE_INFO, STATUS[7]
     - S = E + 1
   * - CTRL.DONE_POP
     - DONE_INFO, which shows the next entry
     - S = C + 1
   * - ISP pulse
     - ISP0, ISP1
     - S = E + 1
   * - A table bank valid bit, ``o_eye_rows`` or ``o_eye_seq`` shows a new value from cycle E
     - STATUS[6:5], EYE0_ROWS, EYE1_ROWS
     - S = E

5 Reference row readiness
=========================

Each reference has a frame-start pulse and a row-done pulse from the ISP. The
block counts, per reference, the ISP frame number (the first frame start after
reset is frame 0) and the rows done in the current frame. Row-done pulses before
the first frame start after reset are ignored, so a reset of the block alone
realigns with the ISP at its next frame. The ISP frame number and row count of
both references are readable in ISP0 and ISP1.

The first frame-start pulse after reset sets the started bit and leaves the
frame number at 0. Every later one increments the frame number modulo 2^16.
Both set the row count to zero. A row-done pulse while started is set
increments the row count, which saturates at 0x7FFF. A row-done pulse in the
same cycle as a frame start counts toward the frame that ends, and the count
then restarts at zero. The counters change at the end of the pulse cycle.

Each job names, in ISP_FRAME, the ISP frame that fills its buffers for each
reference. A stream of reference r fetching row s of a job whose ISP frame is
F may proceed when the ISP has started a frame later than F (in 16-bit serial
arithmetic), or is writing frame F and has finished more than s rows. Luma and
depth row s need more than s rows done, and CbCr row j needs more than 2j + 1.
The mesh streams are not gated by the ISP, because a mesh belongs to the
display and not to the camera frame.
Software that misses an ISP frame, or whose push is refused, writes the correct
frame number in the next job, and nothing is read before the ISP has written it.

When a frame start arrives for a reference whose started bit is set, every
valid table bank whose job reads the frame that is ending for that reference,
and whose height exceeds the rows done including a row-done pulse of the same
cycle, gets ISP_SHORT in its frame flags and in ERR_FLAGS. Jobs still in the
queue or still being computed by the transform generator are not checked. The
rows beyond the short frame are read as they are.

6 Operation
===========

6.1 Frame flow
--------------

Rows are processed once, in order. Two frames may be in flight, one in each
table bank, and the forward warpers start frame n + 1 while the later stages
drain frame n. The read engine may fetch rows of frame n from the take of job
n, and the write engine may take its pixels from the take as well. The forward
warpers start frame n once the forward maps of its first strip are final, 669
cycles after the take on an idle generator with strips disabled. Reverse
warper 2e + r starts once its own reverse map of the first strip is final,
879, 968, 1,165 and 1,244 cycles after the take for warpers 0 to 3, and the
blender and hole filler of eye e once the blend items of eye e are final,
1,717 cycles after the take for eye 0 and 1,719 for eye 1. The read engine
fetches a mesh and the pose tables from the take as well. With strips enabled
a forward warper starts each strip once the forward maps of the strip are
final, and a reverse warper starts each output row once the reverse maps of
the row's strips are final (section 6.6). A frame is complete when both eyes
have written every output row, every write response has returned, bank n mod 2
is valid, and the read engine and the four post-filters have finished the
frame. The read engine has finished a frame once every burst that it issued
for the frame has had its RLAST handshake and the error of each such burst
has reached the frame's flags. A post-filter has finished it once it has read
its last row from the depth band. ``o_frame_done`` pulses for one cycle two
cycles after the later of the two responses that complete the last row of
each eye, or one cycle after the first cycle in which the bank valid bit shows
in STATUS, or up to four cycles after the last post-filter has finished,
whichever is latest, and never in the cycle after another frame's pulse. On
the read side it pulses at the earliest seven cycles after the RLAST handshake
of the frame's last burst, and later while the reorder buffer still delivers
the data of earlier bursts (section 2.3). The forward side decides only for a
frame whose output needs none of the last reference rows, such as a frame
whose rows are all unlit. A frame with
temporal filling completes by the same rule. Its history reads all end before
its last row can be written, because the temporal filler needs them. The frame's table
bank is released and the completion entry is queued in the same cycle, so the
generator can take the job for that bank from the next cycle. Frames complete
in order.

6.2 Pixels
----------

For each output pixel (X, Y) of an eye the block outputs the eye view at the
position p(X, Y), blended from the two references warped to the eye, with the
remaining holes filled. With the mesh disabled p(X, Y) = (X, Y), and the eye
planes are bit for bit those of release 1.0. The arithmetic is bit exact and
is specified in the accuracy document, so a reference model can match the
planes exactly. The invariants below hold for every frame.

* Each target pixel of the warped depth holds the largest key of all source
  pixels that land there, whatever their arrival order. With strips disabled
  the key orders as the code, and this is the nearest surface (section 6.6.3).
* Every reference byte, every knot row and every pose table entry is fetched
  once, and every eye byte written once.
* Nothing outside the eye planes is written.

6.2.1 Output grid
~~~~~~~~~~~~~~~~~

With the mesh enabled, output pixel (X, Y) lies in mesh cell (X >> 5, Y >> 5),
and p(X, Y) is the bilinear interpolation of the cell's four knots after their
saturation. Because the knots are 32 pixels apart the interpolation is exact in
fixed point: down every knot column the block adds a step per row, and along
the row a step per pixel, to a position with 18 fraction bits (accuracy
document, section 5.6). With the mesh disabled the same logic runs on the
identity knots (32i, 32j), generated inside the block, so p = (X, Y) exactly
and no mesh is read.

Positions are rounded to pixels as round(v) = ⌊v + 1/2⌋. An output pixel is
outside when round(p) lies outside columns 0 to W − 1 or rows 0 to H − 1 of
the eye view. An outside pixel is written black (Y 0, Cb 512, Cr 512), the
black of the hole filler's empty first row. It is not a hole: it is neither
filled nor counted, and the hole filler treats it as it treats the frame edge,
never as a run border or a candidate. Both reverse warpers of an eye use the
same p, so they agree on which pixels are outside. Output chroma pair
(X/2, Y/2), for even X and Y, is sampled at the p of output pixel (X, Y) and
is black when that pixel is outside.

The reverse warper reads the filtered depth code at round(p) and maps the
pixel with its fractional p. Its texture windows are those of section 6.2.2
in place of the eye row's.

6.2.2 Row ranges and held rows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every output row has a range of eye-view rows, which decides the rows of the
filtered depth ring and of the texture band that it needs. For output row Y,
lo is the least and hi the greatest of round(P_i.y) over the knot columns
i = 0 to NK − 1, where P_i is the position of knot column i interpolated to
row Y (accuracy document, section 5.6). Because p is linear along a row inside
a cell, round(p.y) of every pixel of the row lies in lo to hi. The row is lit
when hi ≥ 0 and lo ≤ H − 1. Its clamped range is y_lo = min(max(lo, 0), H − 1)
to y_hi = min(max(hi, 0), H − 1). An unlit row is outside in every pixel, so it
needs no row, releases nothing and is never held back by admission.

Each reverse warper holds the ring rows from its release on, and the release
is 0 at the start of a frame. For every lit row it forms the values listed
below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Value
     - Definition
   * - rel_prev
     - The release before the row, the largest y_lo of the earlier lit rows of the frame, or 0
   * - lo_eff
     - max(y_lo, rel_prev), the new release
   * - y_top
     - min(y_hi, lo_eff + ZROWS − 1), the last row that the row holds
   * - Luma window
     - Rows lo_eff − BAND − 1 to y_top + BAND + 1
   * - CbCr window
     - Rows ⌊(lo_eff − BAND − 1)/2⌋ to ⌊(y_top + BAND + 1)/2⌋ + 1

When the warper takes a lit row's range, before the row is admitted and for the
first row of a frame too, it moves its ring release to lo_eff, its luma need to
max(0, lo_eff − BAND − 1) and its CbCr need to max(0, ⌊(lo_eff − BAND − 1)/2⌋),
none of them ever below its previous value. The new values take effect once
every ring and texture read of the previous row has issued. The row is then
admitted when the ring holds filtered rows through y_top − 1, row y_top being
complete or in progress, and the texture band
holds luma rows through min(H − 1, y_top + BAND + 1) and CbCr rows through
min(H/2 − 1, ⌊(y_top + BAND + 1)/2⌋ + 1). At the end of a frame the warper
releases every row of the frame and no row of the next one.

A pixel that is not outside and whose round(p.y) lies outside lo_eff to y_top
becomes a hole and counts one in CNT_MESH for each reverse warper. The
footprint of every other pixel is checked against the two windows, and a
failure makes a hole counted in CNT_WIN, as with the mesh disabled. With the
mesh disabled y_lo = y_hi = lo_eff = y_top = Y, and these rules are those of
release 1.0.

The mesh unit of the eye raises a mesh event for a lit row whose clamped range
is wider than the ring (y_hi − y_lo ≥ ZROWS) or goes back above released rows
(y_lo < rel_prev). Each such row gives one event, which sets ERR_FLAGS.MESH
and the frame flag DONE_INFO[22]. The frame runs normally. A mesh whose rows
never trigger the event has no mesh drops.

6.2.3 Pace
~~~~~~~~~~

An eye walks one output row in OUT_W cycles, and the forward path produces at
most one eye-view row in W cycles. A mesh keeps pace when the y_lo of its rows
advances at least as fast as the forward path, less a ring slack of
S = min(BAND − 1, max(BAND, 16) − 8) rows (7 at BAND 8, 8 at BAND 16 and 24 at
BAND 32). The mesh unit raises a pace event for lit output row Y1 when

    y_lo(Y1) · W − Y1 · OUT_W < M − S · W

where M is the largest y_lo(Y0) · W − Y0 · OUT_W over the earlier lit rows Y0
of the frame. The first lit row of a frame raises none. A pace event sets bit e
of MESH_STATUS for eye e and the frame flag DONE_INFO[23]. It is a status, not
an error. A mesh that falls behind holds the forward path once the rings fill,
and through the shared depth stream and texture band it holds the other eye
too, so the frame completes correctly but more slowly. The frames queued
behind it start late, so the frame time and latency targets apply only to
frames that keep pace and follow no frame that fell behind since the block was
last idle. The slack is derived in the architecture document, section 3.8.

6.3 Eye row counters
--------------------

``o_eye_rows[e]`` counts the rows of frame ``o_eye_seq[e]`` whose luma bursts,
on even rows CbCr bursts, and with temporal filling history bursts, have all
returned a response, and whose earlier rows have too. Error responses count as
responses. Row t counts one cycle after the response of the eye's last burst
of that row, which responses in issue order make the last to return. Without
temporal filling that is its last luma burst. The count therefore steps by one. It
counts output rows and keeps the previous frame's final value (its output
height, OUT_H) until row 0 of the next frame is complete, and then the sequence
number and the count change in the same cycle to (n + 1, 1). After reset the
sequence number is 0xFFFF and the count 0. EYE0_ROWS and EYE1_ROWS hold both
values in one word, so one read returns a consistent pair.

The rows of frame n that a compositor may read from eye e are given below.
Sequence numbers are compared in 16-bit serial arithmetic.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - ``o_eye_seq[e]``
     - Rows of frame n written
   * - Earlier than n
     - None
   * - Equal to n
     - Rows 0 to ``o_eye_rows[e]`` − 1
   * - Later than n
     - Every row

6.4 Eye row latency
-------------------

The latency of output row t of frame n is measured between the events below.
The push matters only for rows that were ready before it. Row t waits for
reference row

    R(t) = min(H − 1, max over s ≤ t of max(y_hi(s), y_hi(s + 1) − 1, y_hi(s + 2) − 2))

because the hole filler writes row s only after row s + 2 has been blended,
and output rows are written in order, so row t also waits for every row above
it. Rows past OUT_H − 1 are left out of the maximum, and an unlit row counts
with y_hi = 0. The target applies to lit rows. An unlit row needs no reference
row and is written in order after the rows above it, at one output row per
OUT_W cycles, so a mesh with many unlit rows below its last lit row ends its
frame that many output rows later. With the mesh disabled R(t) = t.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Item
     - Definition
   * - Start
     - The later of the row-done pulse that completes reference row R(t) (the pulse that brings the row count to R(t) + 1) of the ISP frame that job n names in ISP_FRAME, on the later of the two references, and the cycle in which the CTRL write that pushed job n takes effect
   * - End
     - The first cycle in which the eye row counters show row t of frame n as written (section 6.3)
   * - Row time
     - 1.1 × W cycles
   * - Limit
     - 48 row times for every output row, while both references deliver their rows no faster than one per row time and no pace event is raised for the eye in the frame

A reference whose rows all arrive at once (a frame already in memory) makes
rows ready faster than the block can write them, because the block writes
about one eye row per row time. The latency of row t then grows with t, and
the limit does not apply.

6.5 Programming sequence
------------------------

A driver brings the block up and runs frames as follows.

1. Reset the block together with its AXI interconnect (section 8). Read ID,
   which must be 0x46444230, and read MAX_WIDTH, BAND and DEPTH_BITS from
   BUILD, MESH_ROWS from BUILD_MESH, and STRIP_MIN and STRIP_PIX_MIN from
   BUILD_STRIP. A job can be pushed before
   STATUS.idle is first set, because the first frame waits until the depth
   bands are cleared.
2. Write IRQ_ENABLE with the interrupt causes to be signaled on ``o_irq``.
3. Write the staging set: CAMc for the four cameras, NEAR, FAR, SIZE,
   BLEND_THR, BG_THR, HOLE, PLANEp for the ten image planes, MESH and
   STRIP. With MESH.ENABLE set, also write OUT_SIZE and PLANEp for the two
   meshes, and place both meshes in memory before the push. A mesh is read
   between the take of its job and the job's completion entry, so it must not
   change in that time. With STRIP.ENABLE set, STRIP also holds STRIP_ROWS.
   Then write POSEr for both references and place both pose tables in memory
   before the push. They must not change until the job's completion entry
   either (section 6.6.5). With TEMPORAL.ENABLE set, also write AGE_LIMIT,
   HIST_THR, HISTe for both eyes and the rig motion in MOTION, and give the
   job eye planes that do not overlap those of the job before it (section
   6.7.6). The history is used only while TEMPORAL.ENABLE, SIZE, NEAR and FAR
   stay the same from job to job (section 6.7.2). For later jobs only the
   words that change need to be written.
4. Write ISP_FRAME with the number of the ISP frame that holds the job's
   images for each reference. ISP0 and ISP1 show the frame the ISP is writing,
   and the first frame start after reset is frame 0.
5. Read JOB_SEQ, write CTRL.PUSH, and after its write response read JOB_SEQ
   again. If it advanced by one (modulo 2^16), the job was queued with the
   first value as its sequence number. Otherwise the push was refused, and
   PUSH_FULL or PUSH_BAD in ERR_FLAGS gives the reason (section 4.2). These
   flags also raise ERROR, and step 9 clears them.
6. Repeat steps 3 to 5 for the next frames, and read STATUS before each push.
   If STATUS[3] shows the queue full, write one to IRQ_STATUS.QUEUE_SPACE,
   read STATUS again after the write response, and wait for QUEUE_SPACE if
   the queue is still full.
7. Read the eye rows of each frame as they become ready (section 6.3).
8. On FRAME_DONE, write one to IRQ_STATUS.FRAME_DONE and wait for its write
   response. Then read DONE_INFO and, while its valid bit is set, record the
   sequence number and frame flags, write CTRL.DONE_POP, and read DONE_INFO
   again after the write response. The overflow bit shows that completions
   were lost, but CNT_FRAMES still counts them. A frame flagged with mesh pace
   completed more slowly than its target. MESH_STATUS shows which eye fell
   behind, and writing the value read back to it clears it. A frame flagged
   with history skipped was filled spatially, and writing one to
   HIST_STATUS.SKIPPED clears the status.
9. On ERROR, read ERR_FLAGS, act on each bit set (section 4.3), write the
   value read back to ERR_FLAGS, and then write one to IRQ_STATUS.ERROR.
10. On POSE, write one to IRQ_STATUS.POSE. The frame runs, and the same event
    sets ERR_FLAGS.POSE, so ERROR is raised as well.
11. On HIST_BAND, write one to IRQ_STATUS.HIST_BAND. The frame runs, and the
    same event sets ERR_FLAGS.HIST_BAND, so ERROR is raised as well.

FRAME_DONE is cleared before the completion queue is read, so a frame that
completes during the read raises the interrupt again.

The read and write channels of the register slave are independent (section
2.2), so a read issued before the response of an earlier write can return the
value from before that write. The sequence therefore waits for the write
response wherever a read depends on a write.

6.6 Per-strip poses
-------------------

A rolling-shutter camera exposes its rows one after another, so while the
head moves each row sees the scene from a slightly different pose. With
STRIP.ENABLE set, a job gives each reference a camera-to-rig pose per strip of
STRIP_ROWS rows in its pose table (section 3.3), and every source row is
warped with the pose of its strip. The eyes stay global-shutter views with the
single pose of the job.

6.6.1 Strips
~~~~~~~~~~~~

A frame of H rows has NS = max(1, ⌊H / STRIP_ROWS⌋) strips. Strip k holds
rows k · STRIP_ROWS to (k + 1) · STRIP_ROWS − 1 for k < NS − 1, and the last
strip holds the remaining rows, (NS − 1) · STRIP_ROWS to H − 1. The last strip
therefore has STRIP_ROWS to 2 · STRIP_ROWS − 1 rows, or all H rows when H is
below STRIP_ROWS. Row y lies in strip min(⌊y / STRIP_ROWS⌋, NS − 1). With
STRIP.ENABLE clear the frame has one strip, formed from the job's poses, and
no pose table is read.

STRIP_ROWS is a power of two from STRIP_MIN to 2048. STRIP_MIN is the
smallest power of two no less than ZROWS + 2 · BAND + 2, the largest number of
source rows that the codes of one output row can come from (section 6.6.4), so
that these rows meet at most two strips. STRIP_PIX_MIN is 4096 pixels at every
build. A push whose STRIP_ROWS · W lies below it is refused, because the
transform generator would then need longer to form a strip than the forward
path spends in one (architecture document, section 7.6). Both values are read
from BUILD_STRIP. Their values at the builds under test are listed below,
with the smallest STRIP_ROWS that a push of the narrowest frame, 64 pixels
wide, may use.

.. list-table::
   :header-rows: 1

   * - Build
     - MAX_WIDTH
     - BAND
     - MESH_ROWS
     - ZROWS + 2 · BAND + 2
     - STRIP_MIN
     - Strips of 2048 rows at STRIP_MIN
     - Smallest STRIP_ROWS at W = 64
   * - default
     - 2048
     - 32
     - 32
     - 102
     - 128
     - 16
     - 128
   * - small (b8d8)
     - 256
     - 8
     - 16
     - 38
     - 64
     - 32
     - 64
   * - layout
     - 512
     - 8
     - 8
     - 30
     - 32
     - 64
     - 64
   * - b32d12
     - 256
     - 32
     - 64
     - 134
     - 256
     - 8
     - 256
   * - middle
     - 1024
     - 16
     - 24
     - 62
     - 64
     - 32
     - 64

Unit testbenches that leave MESH_ROWS at 32 have a STRIP_MIN of 64 at BAND 8
and 128 at BAND 32.

6.6.2 Strip maps
~~~~~~~~~~~~~~~~

For strip k of reference r the transform generator forms the forward maps
from the reference into both eyes, the reverse maps from both eyes back to
the reference, their displacement bounds and the constants of the eye
inverse-depth formula. It uses the operations of the frame maps of release
1.1 with entry k of the pose table in place of the job's pose of reference r
(accuracy document, section 9). The eye poses and every intrinsic come from
the job. The depth constants, the blend weights and the hole expansion
directions stay per frame and are formed from the job's own poses.

Source row y is warped forward with the maps of its strip. A strip whose
entry came in a pose burst with an error response is formed from the job's
pose of its reference (CAMr_R00 to CAMr_TZ). With STRIP.ENABLE clear the eye
planes are bit for bit those of release 1.1. A table whose entries all equal
the job's reference poses gives the same eye planes, counters and frame flags
as strips disabled, at any STRIP_ROWS.

6.6.3 Tags and the depth key
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every code written into the warped depth carries a one-bit tag, the parity of
the strip index of its source row, counted from strip 0 of the frame (k mod 2
for strip k). Strip 0 is even in every frame, so the result of a frame depends neither on the jobs before it
nor on a reset. A code and its tag form the key {code, inverted tag}, whose
least significant bit is the inverted tag. An empty entry and every hole have
code 0 and tag 0.

The z-test keeps the larger key, so equal codes from two strips resolve to the
even strip whatever their arrival order. The post-filter takes the median of
the nine keys of its window, which is one of the nine keys. Its code is the
median of the nine codes, as before, and a crack that the median fills takes
the tag of the key it copies. Every valid key is larger than the key of a hole,
so a pixel stays a hole exactly where it would with codes alone. With strips
disabled every tag is 0 and keys order as codes do.

The nearest-wins invariant of section 6.2 is stated on the key: each target
pixel of the warped depth holds the largest key of all source pixels that land
there, whatever their arrival order. Within a strip the larger code is the
nearer surface. Codes of two strips are compared as they are, although each
is an inverse depth in the camera frame of its own strip. Across a strip
boundary during fast motion, two surfaces a few codes apart can therefore be
ordered as their codes say rather than by their distance to the eye. With 5°
of yaw across the readout, for example, a point 45° off axis at 0.5 m changes
its code by about 4 between neighbouring strips.

The forward band of target row t takes codes from source rows t − BAND to
t + BAND, and the post-filter window of row t from rows t − BAND − 1 to
t + BAND + 1. Both spans are shorter than STRIP_MIN, so each meets at most two
strips, which are consecutive and so differ in parity. No window spans two
frames.

6.6.4 Reverse warp
~~~~~~~~~~~~~~~~~~

The strips of a lit output row that holds rows (y_top ≥ lo_eff, section
6.2.2) are those that contain a row of lo_eff − BAND − 1 to y_top + BAND + 1,
clamped to rows 0 to H − 1. Every code that the row can read comes from these
source rows. The span has at most ZROWS + 2 · BAND + 2 rows, also for a range
wider than the ring or one that goes back, so the row has one strip or two
consecutive ones. An unlit row and a lit row that holds no rows
(y_top < lo_eff) have no strip.

A pixel that reads a code is mapped back with the reverse map and the
inverse-depth constants of the strip of its row whose parity equals the
code's tag, which is the strip of the source pixel that the key came from. The
window checks and the rest of section 6.2 are unchanged. With the mesh
disabled lo_eff = y_top = t for eye row t, and the strips are those of rows
t − BAND − 1 to t + BAND + 1.

6.6.5 Generator, flags and tables
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At the take the transform generator forms the job's frame part (intrinsics,
depth constants, blend weights and expansion directions), and then the strips
of both references one after another, each into a ring of four slots per
reference (architecture document, section 7.3). It takes the entries from a
pose buffer that the read engine fills ahead of it from the take on. A
frame's first strip follows its frame part with its forward maps issued
first. With strips disabled a frame that starts on an idle block therefore
waits 669 cycles for the forward maps of its first rows, two more than in
release 1.1, and each reverse warper waits for its own reverse map, which is
published as soon as it is final.
With strips enabled it also waits for the first entries of its pose tables,
less the operations that need none. Every later strip is formed while the forward path works on the
strip before it. The generator takes a job only between two strips, and the
next strip of a running frame goes before a take. The bank becomes valid once
the frame part is final, and STATUS.idle also requires that no strip is being
formed and that both pose buffers are empty. The cycle figures of sections
4.2 and 6.1 are those of the generator with strips, measured by ``make
test-xfm``.

When the generator has formed the maps of a strip for both references, it
raises one pose event if any of the four forward bounds of that strip
exceeds BAND. The event sets ERR_FLAGS.POSE, IRQ_STATUS.POSE and the frame
flag DONE_INFO[19] of the frame, and the frame runs, with the pixels that land
beyond the band dropped and counted in CNT_BAND. A strip's bound covers rows
0 to H − 1 of the frame, as the bound of release 1.1 does, and not only the
rows of the strip. With STRIP.ENABLE clear the frame's one strip raises the
event.

A pose burst with an error response counts one in CNT_RD_ERR and sets
ERR_FLAGS.RD_ERR and the frame flag DONE_INFO[16], and the strips whose
entries it carried use the job's poses (section 6.6.2). No counter or flag
is added for strips.

A pose table is read between the take of its job and the job's completion
entry. Software must therefore write a frame's tables before it pushes the job
and must not change them until that frame's completion entry has been read
from DONE_INFO. A table that does not change may serve several jobs.

6.7 Temporal hole filling
-------------------------

With TEMPORAL.ENABLE set, a job writes a history plane per eye beside its
luma and CbCr planes (section 3.4), and each eye pixel that neither reference
sees can take the previous frame's output of the same eye instead of its
spatial fill. The pixel is mapped into the previous frame at the depth q that
the hole filler gives it, and it takes the history there when the previous
frame showed a surface at that depth. A pixel that a reference saw is never
changed. The spatial fill stays wherever the history cannot serve.

With TEMPORAL.ENABLE clear no history plane is written or read, nothing is
requested on the history read master, and the eye planes, counters and flags
are bit for bit those of release 1.2. A job whose rig motion is the identity
(MOTION_R00, MOTION_R11 and MOTION_R22 at 2^30, every other MOTION word 0),
whose eye cameras equal the previous job's and whose eye rotations are
exactly orthogonal in Q2.30, as R = I is, maps every pixel onto itself. Over a
static scene it takes back exactly the previous frame's value at each filled
pixel whose four footprint words pass their checks. The footprint of a pixel
mapped onto itself is the pixel and its neighbours to the right and below,
with zero weight, and their words are checked too.

6.7.1 Rig motion
~~~~~~~~~~~~~~~~

The MOTION registers give the rig motion from the previous frame to this
one, a rotation Rm and a translation tm in the formats of the camera
registers. A point with rig coordinates P in the previous frame has the
coordinates Rm · P + tm in the current one. The pose of the previous eye in
the current rig is the previous job's eye pose with the motion applied, and
the history map of each eye maps the current eye into it (accuracy document,
section 7.10). The intrinsics of each eye come from its own job.

6.7.2 Usable history and the frame record
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The history of a job is the output of the job taken just before it, the
previous job. Frames overlap, so the previous job has usually written none of
its rows when the job is taken, and the take decides only on what it knows.
The history of a job with TEMPORAL.ENABLE set is usable when all of the
conditions below hold at its take.

* Another job has been taken since the last reset.
* The previous job had TEMPORAL.ENABLE set.
* The previous job had the same SIZE, NEAR and FAR register values.

Otherwise the history is skipped. The job then fills every hole spatially,
writes its history plane and reads nothing on the history read master, and
its take sets HIST_STATUS.SKIPPED and the frame flag DONE_INFO[27]. A skipped
history is a status, neither an error nor an interrupt cause. The first job
with temporal filling after a reset is always skipped. Equal NEAR and FAR are
required because a history word holds q in code units of the job that wrote
it.

At every take the control unit copies the previous job's eye cameras (CAMc
for c = 2 and 3) and the addresses and strides of its luma, CbCr and history
planes of both eyes into the new job's frame record, together with the
decision. The record stays with the job until its last history read, so a
later take never changes the history of a frame in flight, however early in
the previous frame it comes. Write errors of the previous frame are not known at the take
and are handled row by row (section 6.7.3).

6.7.3 History rows
~~~~~~~~~~~~~~~~~~

The history rows of a job are rows that the previous job writes, often while
the job is already running. AXI orders a read after a write to the same
address only once the write's response has returned, so the history read
master requests row r of eye e only once row r of eye e of the previous frame
has been written, that is once every burst of its luma row, its CbCr row on
even rows and its history row has returned a response, and every earlier row
of the eye has too. A CbCr row j waits for rows 2j and 2j + 1. The write
engine gives this gate with its count of written rows per eye, which counts
as ``o_eye_rows`` does (section 6.3) and continues across frames. No other
gate applies besides space in the history band.

The write engine keeps one write error bit per row and eye for each of the
last two frames. The bit of row r is set by an error response to any burst of
row r of the eye, in any of its planes. When the gate of a history row
passes, the row's bit is final and is taken with the row. A luma or history
row whose bit is set serves no pixel, and a CbCr row j serves no pixel when
the bit of row 2j or of row 2j + 1 is set.

The temporal filler of eye row t uses the history luma rows t − BAND − 1 to
t + BAND + 1 and CbCr rows ⌊(t − BAND − 1)/2⌋ to ⌊(t + BAND + 1)/2⌋ + 1,
clamped to the frame, the window of the reverse warp. Each eye's temporal
filler works on one frame at a time, so row t of a frame passes it only after
the frame before has passed it completely. It releases history row r once
its output row r + BAND + 1 has passed, and every row of the frame at the
frame's end, and the history read master prefetches the next frame's rows
into the released slots. The previous job's writes never wait for the history
of the job after it, so the history of a frame cannot hold up the frame that
writes it, and no wait is circular.

6.7.4 History maps and the band flag
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For a job whose history is usable the transform generator forms a history map
per eye in the frame part, with the current eye as the source, the previous
eye as the destination and q as the depth variable, and its vertical
displacement bound over the range of q that the reverse warpers can produce
for the frame, from 0 to the largest eye inverse depth of the frame's reverse
maps (accuracy document, section 7.10). When the bound of either eye exceeds
BAND, the generator raises one history band event for the frame, which sets
ERR_FLAGS.HIST_BAND, IRQ_STATUS.HIST_BAND and the frame flag DONE_INFO[24].
The frame runs, and pixels whose footprint leaves the window keep their
spatial fill and are counted as history drops. The bound is rounded up, and
the window admits a footprint whose position lies up to nearly one row beyond
it on either side, so a frame without the event drops no pixel for the
window. A job whose history is skipped forms no history map and raises no
event. The cycle figures of sections 4.2 and 6.1 are those of jobs without
temporal filling.

6.7.5 Pixels, drops and read errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The temporal filler of each eye takes the hole filler's output with each
pixel's class (seen or filled) and depth q, and passes every pixel to the
write engine. The arithmetic and the order of the checks are specified in the
accuracy document (section 10). The outcome for a filled pixel of a job whose
history is usable is listed below, in the order of the checks.

.. list-table::
   :header-rows: 1
   :widths: 50 30 20

   * - Condition
     - Pixel
     - Counted
   * - Not mapped: q of 16384 code units or more, W ≤ 0, or a position out of range
     - Spatial fill
     - No
   * - Rounded position outside the previous frame
     - Spatial fill
     - No
   * - Luma footprint outside the window of its row
     - Spatial fill
     - History drop
   * - Luma footprint on a row whose write failed, or on a span whose luma or history read failed
     - Spatial fill
     - History drop
   * - One of the four luma words zero, as old as the age limit or older, or of another depth
     - Spatial fill
     - No
   * - Otherwise
     - History luma
     - No
   * - Chroma site whose luma took the history, chroma footprint on a CbCr row that serves no pixel or on a span whose CbCr or history read failed
     - Hole filler's chroma
     - History drop
   * - Chroma site whose luma took the history, one of the four site words fails its checks
     - Hole filler's chroma
     - No

A span is the 256 bytes of one burst: luma or history pixels 128s to
128s + 127 of a row, or CbCr pairs 64s to 64s + 63. An error response to a
history burst makes its span serve no pixel for the frame, whatever the order
in which the bursts of the three planes of that span return. A span of CbCr
row j also serves no chroma when the history burst of the same span of row 2j
failed, because the history band keeps the words of the chroma sites beside
the CbCr pairs.

A pixel counts at most one history drop, so CNT_HIST_DROP adds at most two in
one cycle, one per eye, and any drop sets HIST_DROP and the frame flag
DONE_INFO[25]. A drop means that the history existed but could not be read.
A pixel that is not mapped, falls outside the previous frame or whose words
fail their checks is not counted.

6.7.6 Overlapping planes
~~~~~~~~~~~~~~~~~~~~~~~~

Software must give each job eye planes (the luma, CbCr and history planes of
both eyes) that do not overlap those of the previous job, because the job
reads the previous job's planes while it writes its own. Where they do
overlap, every frame still completes, nothing is written outside each job's
own planes, and the counters, flags, completion entries and eye row counters
are those of the same jobs without the overlap, because no drop depends on
the data read. Each history burst of an overlapped address returns either the
previous job's data or data that the current job has written over it, so the
values and history words of the filled pixels that read such an address are
unspecified, and so is the next frame that reads those words.

A job whose planes are exactly those of the previous job is an exception.
Row t of a frame is written only after the temporal filler has passed it,
which needs history rows through t + BAND + 1, so every history row has been
read before the job writes the same row, and the history is exactly the
previous frame.

7 Errors and limits
===================

The block's response to each abnormal condition is listed below. Every counter
saturates and every flag is sticky until software clears it.

.. list-table::
   :header-rows: 1

   * - Condition
     - Response
   * - Target row more than BAND rows from its source row
     - Pixel dropped, CNT_BAND, BAND_DROP flag
   * - Vertical displacement bound of a strip beyond BAND (of the frame's one strip with strips disabled)
     - POSE flag and interrupt cause once the strip's maps are formed, the frame runs, pixels beyond BAND dropped and counted in CNT_BAND
   * - A frame corner behind the eye (W ≤ 0) at the nearest or farthest code
     - Bound saturates at 65535, POSE flag and interrupt cause, the frame runs
   * - Reverse footprint outside the row window
     - Pixel becomes a hole, CNT_WIN, WIN_DROP flag
   * - Depth code 0, or the point lies behind the camera
     - Pixel not warped
   * - Read error response
     - Burst data replaced by zeros, CNT_RD_ERR, RD_ERR flag
   * - Read error response on a mesh burst
     - Its knots read as zero, CNT_RD_ERR, RD_ERR flag, the frame completes
   * - Read error response on a pose table burst
     - Each strip whose entry it carried is formed from the job's pose of its reference, CNT_RD_ERR, RD_ERR flag, the frame completes
   * - Knot coordinate beyond ±4096 pixels
     - Saturated on load to −4096 or 4096 − 1/256 pixels
   * - Output row range wider than the filtered depth ring, or going back above released rows
     - Pixels whose row is not held become holes, CNT_MESH, MESH flag
   * - Mesh falling behind the forward path's pace by more than the ring slack
     - Pace flag in MESH_STATUS and DONE_INFO, not an error, the frame runs more slowly
   * - round(p) outside the eye view
     - Pixel outside, written black, not a hole and not counted
   * - Write error response
     - CNT_WR_ERR, WR_ERR flag, the frame completes
   * - Push to a full queue or of an invalid job, including an output size out of range or a misaligned or short mesh plane while the mesh is enabled
     - Push refused, CNT_REFUSED, PUSH_FULL or PUSH_BAD flag
   * - Push with strips enabled and STRIP_ROWS not a power of two, below STRIP_MIN or above 2048, a strip of fewer than STRIP_PIX_MIN pixels, or a pose table base that is not a multiple of 256
     - Push refused, CNT_REFUSED, PUSH_BAD flag
   * - History map bound beyond BAND
     - HIST_BAND flag and interrupt cause once the map is formed, the frame runs, filled pixels whose footprint leaves the window keep their spatial fill, CNT_HIST_DROP, HIST_DROP flag
   * - Read error response on a history burst
     - Its span serves no pixel, CNT_HIST_RD_ERR, HIST_RD_ERR flag, the frame completes
   * - Write error on a row of the previous frame
     - The row serves no pixel of the next job's history, the pixels that would use it keep their spatial fill, CNT_HIST_DROP, HIST_DROP flag
   * - History not usable at the take (first job after reset, previous job without temporal filling, SIZE, NEAR or FAR changed)
     - Temporal filling off for the frame, SKIPPED status, the history plane is written
   * - Push with temporal filling and the mesh both enabled, a history plane misaligned or with a stride below 2W, or an age limit outside 1 to 7
     - Push refused, CNT_REFUSED, PUSH_BAD flag
   * - Job planes overlapping those of the previous job
     - No hang, filled pixels that read the overlap unspecified (section 6.7.6)
   * - ISP frame shorter than its job's height
     - ISP_SHORT flag, rows read as they are
   * - Row-done pulse before the first frame start after reset
     - Ignored

8 Reset
=======

The block has one clock domain and one synchronous reset. Reset returns every
register to the value in section 4, empties the job queue, the completion
queue and every pipeline, the mesh units and the filtered depth rings, and
invalidates both table banks and every strip slot. A job that the transform
generator is computing is abandoned, and the pose buffers are emptied. The ISP
counters return to the unstarted state, the eye row counters to sequence
0xFFFF and count 0, and every running row number, running knot row number,
running strip number and release to zero. A reset in mid-frame with the mesh
or strips enabled needs nothing more, because the next job's mesh and pose
tables are read again from their start.

A reset also forgets the history. It clears the record of the previous job,
so the first job with temporal filling after a reset is skipped (section
6.7.2), and it clears the counts of written rows, the write error bits of the
last two frames, the history bands with their span error bits, and the frame
records of the jobs in flight. A history plane that a frame was writing when
the reset came is never read, because the next job skips its history.

While ``i_rst_n`` is low no AXI valid or ready output is high, so no port
accepts a transfer. A register access in progress at reset is dropped without
a response. The register slave's AWREADY, WREADY and ARREADY are high in the
first cycle after reset, and an access in that cycle is served normally. Both
read masters raise ARVALID and RREADY from the second cycle after reset. After
reset the block clears its depth bands before the first frame can start, and
STATUS.idle stays low until that sweep is done.

The AXI interconnect must be reset with the block, or be quiescent when the
block is reset, because a response to a burst issued before the reset could
otherwise match a slot reused after it. Software can wait for STATUS.idle
before it resets the block.
