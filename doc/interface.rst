Bharal-RTU interface specification
==================================

Bharal-RTU is a ray-tracing unit that sits beside the shader cores of a GPU. You hand it rays on the ray
intake. It checks each ray, computes a sort key, and collects rays with equal keys in bins. A bin that is
released becomes a packet. In the full build the packet's rays traverse a two-level BVH in memory and every
ray returns its closest hit on the hit return port. In the sort-only build each packet is written to a
descriptor ring in memory and software traverses it.

This document specifies what you see at the ports and in the registers, fully enough to build a model of
the block from. Everything runs on one clock, ``clk``, with one synchronous active-low reset, ``rst_n``.

Builds
------

The top-level parameter ``BUILD`` selects the build.

.. list-table::
   :header-rows: 1

   * - Figure
     - Full build (``BUILD`` = 0)
     - Sort-only build (``BUILD`` = 1)
   * - Ray store
     - 1,024 rays
     - 2,048 rays
   * - Bins
     - 64
     - 128
   * - Lists (one per bin and epoch)
     - 128
     - 256
   * - Traversal slots
     - 256
     - none
   * - Output
     - hit return port
     - packets in per-context rings, hit return port for INVALID, ABORTED and FAULT results

Ports
-----

Every port is synchronous to ``clk``. A valid/ready transfer takes place in a cycle where both valid and
ready are high at the rising edge. A source that raises valid keeps valid high and the data unchanged until
the transfer takes place.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 400 MHz
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``ray_valid``, ``ray_ready``
     - in, out
     - 1, 1
     - Ray intake handshake
   * - ``ray_data``
     - in
     - 384
     - Ray (see Ray format)
   * - ``hit_valid``, ``hit_ready``
     - out, in
     - 1, 1
     - Hit return handshake
   * - ``hit_data``
     - out
     - 192
     - Result (see Result format)
   * - ``cand_valid``, ``cand_ready``
     - out, in
     - 1, 1
     - Candidate handshake
   * - ``cand_data``
     - out
     - 192
     - Candidate (see Candidate format)
   * - ``verdict_valid``, ``verdict_ready``
     - in, out
     - 1, 1
     - Verdict handshake
   * - ``verdict_data``
     - in
     - 64
     - Verdict (see Verdict format)
   * - ``irq``
     - out
     - 1
     - Level interrupt
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - APB4 byte address
   * - ``pwdata``, ``pstrb``, ``pprot``
     - in
     - 32, 4, 3
     - APB4 write data, byte strobes, protection (ignored)
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - 32, 1, 1
     - APB4 response
   * - ``m_axi_aw*``
     - out/in
     -
     - ``awid`` (6), ``awaddr`` (40), ``awlen`` (8), ``awsize`` (3), ``awburst`` (2), ``awcache`` (4),
       ``awprot`` (3), ``awvalid``, ``awready``
   * - ``m_axi_w*``
     - out/in
     -
     - ``wdata`` (128), ``wstrb`` (16), ``wlast``, ``wvalid``, ``wready``
   * - ``m_axi_b*``
     - in/out
     -
     - ``bid`` (6), ``bresp`` (2), ``bvalid``, ``bready``
   * - ``m_axi_ar*``
     - out/in
     -
     - ``arid`` (6), ``araddr`` (40), ``arlen`` (8), ``arsize`` (3), ``arburst`` (2), ``arcache`` (4),
       ``arprot`` (3), ``arvalid``, ``arready``
   * - ``m_axi_r*``
     - in/out
     -
     - ``rid`` (6), ``rdata`` (128), ``rresp`` (2), ``rlast``, ``rvalid``, ``rready``

Both builds have the same ports. In the sort-only build ``cand_valid`` and ``verdict_ready`` stay low and the
AXI read channels stay idle.

Reset and initialization
~~~~~~~~~~~~~~~~~~~~~~~~

``rst_n`` resets the whole block at once, and you hold it low for at least 10 cycles. From the first cycle in
which ``rst_n`` is low until initialization has finished, no port accepts a transfer and no output offers
one. The logic behind the ports registers ``rst_n`` and so enters and leaves reset one cycle after it,
while ``rst_n`` itself holds the outputs of the table below low from the first cycle. Initialization starts
in the cycle after ``rst_n`` rises. It walks the free lists of the ray store and takes at most 1,100
cycles in the full build and 2,100 in the sort-only build, counted from the rise of ``rst_n``. It ends in the
cycle in which ``ray_ready`` first rises.

.. list-table::
   :header-rows: 1

   * - Port
     - While ``rst_n`` is low and during initialization
     - When initialization ends
   * - ``ray_ready``
     - low, so a ray held on the port waits
     - rises, and a ray held through the reset is taken in that cycle
   * - ``pready``, ``pslverr``, ``prdata``
     - ``pready`` low, so an APB access held on the port waits
     - ``pready`` rises in the same cycle, and a held access completes then
   * - ``verdict_ready``
     - low, so a verdict held on the port waits
     - rises at most one cycle later; a held verdict is taken and discarded, because no candidate is
       outstanding
   * - ``hit_valid``, ``cand_valid``
     - low; ``hit_ready`` and ``cand_ready`` are ignored
     - stay low until a ray accepted after the reset has a result or a candidate
   * - ``irq``
     - low
     - follows IRQ_STATUS and IRQ_ENABLE, both at their reset values
   * - ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_arvalid``
     - low
     - stay low until a ray accepted after the reset needs memory
   * - ``m_axi_rready``, ``m_axi_bready``
     - low, so a response on the port is not taken
     - rise one cycle later

A reset discards every ray in the block, with its candidate, its stack, its lines in flight and its
in-flight count. No result, candidate or memory request of a ray accepted before the reset leaves the block
afterwards, so you must treat every tag outstanding at the reset as cancelled. AXI transactions outstanding
across a reset belong to the memory system, which must be reset with the block and must not answer them
afterwards. Registers return to their reset values.

Ray format
~~~~~~~~~~

Bit 0 is the least significant bit of ``ray_data``. Memory images of rays, such as the rays in a sort-only
packet, are little-endian, so byte *n* holds bits 8 *n* + 7 to 8 *n*.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 31:0, 63:32, 95:64
     - ``org``
     - Origin x, y, z (FP32)
   * - 127:96
     - ``tmin``
     - Start of the ray interval (FP32)
   * - 159:128, 191:160, 223:192
     - ``dir``
     - Direction x, y, z (FP32), need not be normalized
   * - 255:224
     - ``tmax``
     - End of the ray interval (FP32)
   * - 271:256
     - ``tag``
     - Returned unchanged with the ray's result
   * - 279:272
     - ``mask``
     - Instance mask; an instance is visited only if ``mask`` AND the instance mask is nonzero
   * - 287:280
     - ``flags``
     - Ray flags (below)
   * - 289:288
     - ``ctx``
     - Dispatch context, 0 to 3
   * - 321:290
     - ``time``
     - Time of the ray within the frame (FP32) in the full build (see Motion interpolation). In the sort-only
       build these bits belong to ``user``
   * - 383:322
     - ``user``
     - Carried unchanged into sort-only packets, otherwise ignored. In the sort-only build ``user`` takes
       bits 383:290

.. list-table::
   :header-rows: 1

   * - Flag bit
     - Name
     - Meaning
   * - 0
     - TERMINATE_ON_FIRST_HIT
     - The ray ends at its first accepted hit
   * - 1
     - CULL_BACK
     - Back-facing triangles are not hit
   * - 2
     - CULL_FRONT
     - Front-facing triangles are not hit
   * - 3
     - FORCE_OPAQUE
     - Every triangle is treated as opaque
   * - 4
     - FORCE_NON_OPAQUE
     - Every triangle is treated as non-opaque (FORCE_OPAQUE wins if both are set)
   * - 5
     - SKIP_PROCEDURAL
     - Procedural leaves are skipped
   * - 7:6
     - reserved
     - Ignored

A ray is invalid if any of its FP32 fields is a NaN, if ``tmin`` is greater than ``tmax``, or if all three
direction components are zero (either sign). The full build checks nine FP32 fields, ``time`` included. The
sort-only build checks the other eight and never looks at bits 321:290, so any pattern there, a NaN pattern
included, leaves the ray valid. An invalid ray is accepted and returns a result with status INVALID after a
few cycles, in both builds, without entering a bin.

Every other value of ``time`` is valid. Where the time is used it is clamped to [0, 1]: a value below 0, -0
and -infinity included, acts as 0, and a value above 1, +infinity included, acts as 1. A ray that meets no
motion instance returns the same result whatever its time.

Result format
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 31:0
     - ``t``
     - Hit distance (FP32)
   * - 63:32, 95:64
     - ``u``, ``v``
     - Barycentric weights of vertices 1 and 2 (FP32)
   * - 127:96
     - ``prim_id``
     - Primitive index from the triangle record or the quantized line, or the procedural primitive index
   * - 159:128
     - ``inst_id``
     - Instance index from the instance record, 0xFFFFFFFF for a hit outside any instance
   * - 175:160
     - ``tag``
     - The ray's tag
   * - 177:176
     - ``ctx``
     - The ray's context
   * - 180:178
     - ``status``
     - 0 MISS, 1 HIT, 2 INVALID, 3 ABORTED, 4 FAULT
   * - 181
     - ``front_face``
     - The hit triangle is front-facing
   * - 182
     - ``epoch``
     - Epoch bit under which the ray was accepted
   * - 191:183
     - reserved
     - Zero

For every status other than HIT, the fields ``t``, ``u``, ``v``, ``prim_id``, ``front_face`` are zero and
``inst_id`` is 0xFFFFFFFF. A procedural hit has ``u`` = ``v`` = 0 and ``front_face`` = 0.

Every accepted ray returns exactly one result (full build), or exactly one of a result and a place in a
published ring entry (sort-only build). Results leave in any order. A result presented with ``hit_valid``
high does not change until it is taken.

Candidate and verdict formats
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The candidate port presents a hit on a non-opaque triangle, or a procedural leaf, for the shader to decide.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 95:0
     - ``t``, ``u``, ``v``
     - As in the result; zero for a procedural candidate
   * - 127:96
     - ``prim_id``
     - Primitive index
   * - 159:128
     - ``inst_id``
     - Instance index, or 0xFFFFFFFF
   * - 175:160
     - ``tag``
     - The ray's tag
   * - 177:176
     - ``ctx``
     - The ray's context
   * - 178
     - ``kind``
     - 0 triangle, 1 procedural
   * - 179
     - ``front_face``
     - As in the result
   * - 187:180
     - ``slot``
     - Traversal slot, to be echoed in the verdict
   * - 191:188
     - reserved
     - Zero

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 31:0
     - ``t``
     - Hit distance of a procedural hit (FP32), ignored for a triangle
   * - 39:32
     - ``slot``
     - Slot of the candidate being answered
   * - 41:40
     - ``kind``
     - 0 IGNORE, 1 ACCEPT, 2 TERMINATE
   * - 63:42
     - reserved
     - Ignored

A ray has at most one candidate outstanding. A verdict counts only if its slot's candidate was taken on the
candidate port before the verdict's own handshake. Any other verdict, a repeated one included, is accepted and
discarded. Verdicts may come back in any order. A verdict kind of 3 acts as IGNORE.

Once initialization is over, a verdict presented on the port is taken within 41 cycles: ``verdict_ready`` is
never low for more than 41 consecutive cycles while ``verdict_valid`` is high, whatever the triangle traffic,
the aborts and the rate at which the hit return port takes results.

Memory formats
--------------

All memory structures are little-endian and made of 64-byte lines aligned to 64 bytes. A line pointer is an
address shifted right by 6 (34 bits). The AXI port reads a line as one INCR burst of four 16-byte beats.

Box node
~~~~~~~~

A box node has up to four children. Each child box is stored as six 8-bit planes relative to the node's
origin, with one power-of-two scale per axis.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Description
   * - 0 to 11
     - ``org``
     - Origin x, y, z (FP32)
   * - 12, 13, 14
     - ``exp_x``, ``exp_y``, ``exp_z``
     - Scale exponents, signed 8-bit; the scale of axis *a* is 2^``exp_a``
   * - 15
     - reserved
     -
   * - 16 + 6 *c* to 21 + 6 *c*
     - ``planes[c]``
     - ``lo_x``, ``hi_x``, ``lo_y``, ``hi_y``, ``lo_z``, ``hi_z`` of child *c*, unsigned 8-bit
   * - 40 + 5 *c* to 44 + 5 *c*
     - ``child[c]``
     - 40 bits: line pointer in bits 33:0, kind in bits 36:34, record count minus one in bits 39:37
   * - 60 to 63
     - reserved
     -

.. list-table::
   :header-rows: 1

   * - Kind
     - Name
     - The pointer addresses
   * - 0
     - EMPTY
     - nothing; the child is never hit
   * - 1
     - BOX
     - a box node
   * - 2
     - TRIANGLE
     - count + 1 consecutive triangle records
   * - 3
     - INSTANCE
     - count + 1 consecutive instance records
   * - 4
     - PROCEDURAL
     - nothing; bits 31:0 of the pointer field are the primitive index of a procedural leaf (bits 33:32 and
       the count are ignored)
   * - 5
     - MOTION_INSTANCE
     - count + 1 consecutive motion instance records of two lines each
   * - 6
     - QTRIANGLE
     - count + 1 triangles in consecutive quantized triangle lines, four to a line

A node is built correctly when, for every non-empty child, ``lo`` is not greater than ``hi`` on every axis and
every dequantized plane is exact (see Box test). Kind 7 is treated as EMPTY, and so are INSTANCE and
MOTION_INSTANCE children in a node of a BLAS, because instances do not nest (see Traversal). A QTRIANGLE
child is tested and visited exactly as a TRIANGLE child, in a TLAS node and in a BLAS node.

Triangle record
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Description
   * - 0 to 11, 12 to 23, 24 to 35
     - ``v0``, ``v1``, ``v2``
     - Vertices, x, y, z each (FP32)
   * - 36 to 39
     - ``prim_id``
     - Primitive index
   * - 40
     - ``flags``
     - Bit 0 OPAQUE; bits 7:1 reserved
   * - 41 to 63
     - reserved
     -

Quantized triangle line
~~~~~~~~~~~~~~~~~~~~~~~

A QTRIANGLE child names count + 1 triangles, one to eight. Triangle *i* of the child is triangle *i* mod 4 of
the line at line pointer + *i* / 4, so a child of more than four triangles takes two consecutive lines, and
only the last line may hold fewer than four triangles that the child names. Each line holds a palette of six
vertices, stored as unsigned 16-bit offsets on a power-of-two grid from an FP32 origin.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Description
   * - 0 to 11
     - ``org``
     - Origin x, y, z (FP32)
   * - 12, 13, 14
     - ``exp_x``, ``exp_y``, ``exp_z``
     - Scale exponents, signed 8-bit; the scale of axis *a* is 2^``exp_a``
   * - 15
     - ``opaque``
     - Bit *j* is the OPAQUE flag of triangle *j* of the line; bits 7:4 reserved
   * - 16 to 19
     - ``prim_base``
     - Triangle *j* of the line has primitive index ``prim_base`` + *j*, modulo 2^32
   * - 20 + 6 *k* to 25 + 6 *k*
     - ``vtx[k]``
     - Vertex *k* (0 to 5): offsets x, y, z, unsigned 16-bit each
   * - 56 to 60 (bits 35:0 of bytes 56 to 60)
     - ``idx[j]``
     - Triangle *j* (0 to 3) takes its vertices ``v0``, ``v1``, ``v2`` from bits 9 *j* + 2 : 9 *j*,
       9 *j* + 5 : 9 *j* + 3 and 9 *j* + 8 : 9 *j* + 6 of that field
   * - 60 (bits 7:4), 61 to 63
     - reserved
     -

A triangle that names vertex 6 or 7 in any of its three indices is a miss. It still takes its step and its
triangle test. Vertex *k* of the line is (``deq(org_x, vtx[k].x, exp_x)``, ``deq(org_y, vtx[k].y, exp_y)``,
``deq(org_z, vtx[k].z, exp_z)``), with ``deq`` given under Dequantization, and the dequantized triangle is
tested exactly as a triangle record with those vertices, its OPAQUE bit and its primitive index. The block
ignores the reserved bits, which you should write as zero.

Instance record
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Description
   * - 0 to 47
     - ``xform``
     - World-to-object 3 x 4 matrix, row major: element (*r*, *c*) at byte 16 *r* + 4 *c* (FP32)
   * - 48 to 52 (bits 33:0)
     - ``blas_root``
     - Line pointer of the BLAS root box node
   * - 56 to 59
     - ``inst_id``
     - Instance index
   * - 60
     - ``mask``
     - Instance mask
   * - 61
     - ``flags``
     - Bit 0 TRIANGLE_CULL_DISABLE, bit 1 FLIP_FACING, bit 2 FORCE_OPAQUE, bit 3 FORCE_NON_OPAQUE, bits 7:4
       reserved
   * - 52 (bits 7:2), 53 to 55, 62, 63
     - reserved
     -

The block ignores the reserved bits and bytes of an instance record, flag bits 7:4 included, so they change
no result. You should write them as zero.

Motion instance record
~~~~~~~~~~~~~~~~~~~~~~

A motion instance moves over the frame. Its record is two lines (128 bytes), and record *i* of a
MOTION_INSTANCE child starts at line pointer + 2 *i*, so line 0 of record *i* is at line pointer + 2 *i* and
line 1 at line pointer + 2 *i* + 1. The record need not be aligned to 128 bytes.

.. list-table::
   :header-rows: 1

   * - Line
     - Bytes
     - Field
   * - 0
     - 0 to 63
     - An instance record as above, with the world-to-object matrix for time 0 in ``xform``
   * - 1
     - 0 to 47
     - ``xform1``, the world-to-object matrix for time 1, laid out as ``xform``
   * - 1
     - 48 to 63
     - reserved

Only the matrix moves. ``blas_root``, ``inst_id``, ``mask`` and ``flags`` are taken from line 0, and the
reserved bits and bytes of both lines are ignored. The ray is
transformed with the matrix interpolated at its clamped time (see Motion interpolation). The box of a
MOTION_INSTANCE child is tested against the world ray alone, so the TLAS builder must make it contain the
instance's BLAS at every time in [0, 1]. A box that bounds the two poses alone is not enough when the
instance rotates. An instance that does not move should be written as an INSTANCE child, because equal
matrices need not reproduce the static transform between the two times.

Stack spill area
~~~~~~~~~~~~~~~~

Slot *s* spills to the area that starts at SPILL_BASE + *s* x SPILL_STRIDE. The stack spills in groups of
four 8-byte entries (32 bytes, two beats). Group *k* of a slot goes to offset 32 *k* of its area, so an area
of SPILL_STRIDE bytes holds SPILL_STRIDE / 32 groups. A spill that would go past the area ends the ray with
status FAULT. The entry format is internal, and software only needs to provide the memory.

.. list-table::
   :header-rows: 1

   * - Bits of an entry
     - Field
   * - 33:0
     - line pointer
   * - 36:34
     - child kind
   * - 39:37
     - record count minus one
   * - 40
     - level (0 TLAS, 1 BLAS)
   * - 63:41
     - bits 31:9 of the entry distance, rounded toward minus infinity

Sort-only ring entry
~~~~~~~~~~~~~~~~~~~~

Each context has one ring of 2^RING_SIZE entries of 1,024 bytes at RING_BASE (aligned to 1 KB). Entry *i*
is at RING_BASE + 1024 x (*i* mod 2^RING_SIZE). An entry holds a 16-byte header and up to 16 rays in the
ray format, ray *j* at byte 16 + 48 *j*, and is written as one burst of 1 + 3 *n* beats for *n* rays. Bytes
past the last ray are not written.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Description
   * - 0
     - ``ctx``, ``epoch``
     - Context in bits 1:0, epoch bit in bit 2, bits 7:3 zero
   * - 1
     - ``bin``
     - Bin the packet came from
   * - 2
     - ``count``
     - Number of rays, 1 to 16
   * - 3
     - reserved
     - Zero
   * - 4 to 7
     - ``seq``
     - Ring pointer value of this entry (free-running, not reduced modulo the ring size)
   * - 8 to 15
     - reserved
     - Zero

The rays of one entry are rays of one (context, epoch, bin) list in their arrival order. The rays keep every
bit of the ray as accepted, ``user`` field included, which in this build takes bits 383:290.

Registers
---------

The APB4 slave has a 4 KB space. Every access takes three cycles (setup, one wait state and access), with
``pready`` low in the first access cycle and high in the second, except during reset and initialization, when
``pready`` stays low. Byte strobes apply to
every writable register. ``pslverr`` is raised, and the write has no effect, for an access to an unmapped
address, a write to a read-only register, a write to a context's shadow set while that context has a commit
pending, and a write to RING_RPTR that moves it backward or past RING_WPTR. Reads of unmapped addresses
return zero with ``pslverr``. The register header ``include/bhr_regs.h`` gives the same map.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x42485201
     - Block identifier
   * - 0x004
     - BUILD
     - RO
     - build
     - Bit 0 build (0 full, 1 sort-only), bits 23:8 store size in rays, bits 31:24 bin count
   * - 0x010
     - SPILL_BASE_LO
     - RW
     - 0
     - Spill area base, address bits 31:5 (bits 4:0 read as zero)
   * - 0x014
     - SPILL_BASE_HI
     - RW
     - 0
     - Spill area base, address bits 39:32 in bits 7:0
   * - 0x018
     - SPILL_STRIDE
     - RW
     - 0x100
     - Bytes per slot, bits 15:5 (bits 4:0 read as zero)
   * - 0x01C
     - STORE_HWM
     - RW
     - 7/8 of the store
     - High watermark of the rays in open lists, bits 11:0
   * - 0x020
     - IRQ_STATUS
     - RO / W1C
     - 0
     - Bits 3:0 ring at watermark (RO, level), bits 7:4 fault record nonzero (RO, level), bits 11:8 epoch
       retired (W1C)
   * - 0x024
     - IRQ_ENABLE
     - RW
     - 0
     - Enables of the IRQ_STATUS bits, bits 11:0
   * - 0x03C
     - PERF_CTRL
     - RW
     - 0
     - Bit 0 written as 1 clears every counter (reads as 0), bit 1 freezes the counters
   * - 0x040 + 4 *i*
     - PERF_i
     - RO
     - 0
     - Performance counter *i*, 32 bits, wrapping

``irq`` is registered. It is high in every cycle that follows a cycle in which (IRQ_STATUS AND IRQ_ENABLE)
is nonzero.

.. list-table::
   :header-rows: 1

   * - *i*
     - Counts
   * - 0
     - rays accepted on the intake
   * - 1
     - results taken on the hit return port
   * - 2
     - cycles with ``ray_valid`` high and ``ray_ready`` low
   * - 3
     - packets drained from the store
   * - 4
     - node-line reads issued on AXI (IDs 0 to 31)
   * - 5
     - nodes taken by the box tester
   * - 6
     - triangles tested
   * - 7
     - node cache hits
   * - 8
     - node cache misses
   * - 9
     - stack spills
   * - 10
     - stack refills
   * - 11
     - lists released by age

Context registers
~~~~~~~~~~~~~~~~~

Context *c* has a block at 0x100 + 0x100 *c*. The shadow set (offsets 0x00 to 0x40) is written by software
and takes effect at a commit. The other registers act at once.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x00, 0x04, 0x08
     - SCENE_MIN_X, _Y, _Z
     - shadow
     - 0
     - Lower corner of the scene bounds (FP32)
   * - 0x0C, 0x10, 0x14
     - RCP_EXT_X, _Y, _Z
     - shadow
     - 0x3F800000
     - Reciprocal of the scene extent per axis (FP32)
   * - 0x18
     - GRID
     - shadow
     - 0x444
     - Grid bits of x, y, z in bits 2:0, 6:4, 10:8; values below 2 act as 2 and above 4 as 4
   * - 0x1C
     - HASH_MASK
     - shadow
     - 0x1FFFFF
     - Mask applied to the 21-bit sort key
   * - 0x20
     - BIN_RANGE
     - shadow
     - 0x600
     - Bin base in bits 7:0, log2 of the range size in bits 10:8
   * - 0x24
     - RELEASE
     - shadow
     - 0
     - Bit 0 threshold 16 (else 8), bit 1 bypass (sort key zero)
   * - 0x28
     - AGE_LIMIT
     - shadow
     - 0x400
     - Age limit in cycles, bits 15:0
   * - 0x2C, 0x30
     - TLAS_ROOT_LO, _HI
     - shadow
     - 0
     - Byte address of the TLAS root node (bits 5:0 ignored), bits 31:0 and 39:32
   * - 0x34, 0x38
     - RING_BASE_LO, _HI
     - shadow
     - 0
     - Byte address of the ring (bits 9:0 ignored), bits 31:0 and 39:32
   * - 0x3C
     - RING_SIZE
     - shadow
     - 0
     - log2 of the ring entry count, 0 to 16, bits 4:0
   * - 0x40
     - RING_WATERMARK
     - shadow
     - 0
     - Ring level at which the ring interrupt is raised; 0 disables it
   * - 0x50
     - QUOTA
     - RW
     - 64
     - Traversal slots the context may hold, bits 8:0 (see Lists and releases)
   * - 0x60
     - CMD
     - WO
     -
     - Bit 0 COMMIT, bit 1 ABORT, bit 2 FLUSH; reads as zero
   * - 0x64
     - STATUS
     - RO
     - 0x10
     - Bit 0 COMMIT_PENDING, bit 1 ABORT_BUSY, bit 2 FLUSH_BUSY, bit 3 EPOCH, bit 4 RING_EMPTY (as of the
       cycle before)
   * - 0x68
     - EPOCH_SEQ
     - RO
     - 0
     - Sequence number of the current epoch, bits 15:0
   * - 0x6C
     - RETIRED_SEQ
     - RO
     - 0xFFFF
     - Sequence number of the last retired epoch, bits 15:0
   * - 0x70, 0x74
     - INFLIGHT0, INFLIGHT1
     - RO
     - 0
     - Rays in flight under epoch bit 0 and 1
   * - 0x78
     - RING_WPTR
     - RO
     - 0
     - Completion pointer, free-running
   * - 0x7C
     - RING_RPTR
     - RW
     - 0
     - Read pointer, free-running, written by software as it consumes entries
   * - 0x80, 0x84
     - FAULT_ADDR_LO, _HI
     - RO
     - 0
     - Address of the first fault since the record was cleared
   * - 0x88
     - FAULT_INFO
     - RW
     - 0
     - Bits 2:0 kind of the first fault, bits 4:3 its AXI response, bits 31:16 fault count (saturating);
       any write clears the record

Both active banks of a context take the reset values of the shadow set.

Fault kinds: 1 FILL (node, triangle, instance or motion instance line read), 2 REFILL (stack refill read),
3 SPILL (stack spill write), 4 PACKET (sort-only ring entry write), 5 OVERFLOW (stack push past the spill
area; the response field is zero).

Contexts and epochs
-------------------

Every ray carries the context in its ``ctx`` field and is stamped at acceptance with its context's epoch bit.
Each context has two active banks of configuration, one per epoch bit, and every unit reads the bank of the
ray's own (context, epoch) for as long as the ray is in the block. The in-flight count of (context, epoch)
rises when a ray is accepted, including an invalid ray, and falls when its result is taken on the hit return
port or, in the sort-only build, when its ring entry is published.

Commit
~~~~~~

Writing CMD.COMMIT sets COMMIT_PENDING. The commit fires in the first cycle in which the bank of the other
epoch has no ray in flight, no abort of the context is busy and, when the shadow RING_BASE or RING_SIZE differs
from the active ring, the context is idle: both in-flight counts are zero and the ring was empty in the cycle
before (RING_WPTR equalled RING_RPTR and no entry was being written). When it fires, in one cycle:

- the shadow set is copied into the bank of the other epoch, and the ring registers into the active ring;
- EPOCH flips, EPOCH_SEQ increments and COMMIT_PENDING clears;
- every open list of the context under the old epoch bit is released;
- the node cache drops its lines for this context.

A ray of the context accepted in the cycle the commit fires keeps the old epoch bit. A ray accepted in a later
cycle gets the new one. With the commit free to fire, the APB write completes in cycle *T*, the commit fires
in *T* + 1 and a ray accepted in *T* + 2 or later carries the new epoch. A commit never stalls the intake or
another context. Writing COMMIT while a commit is pending has no further effect.

When the old epoch's in-flight count reaches zero after a commit (at once, if it is zero when the commit
fires), RETIRED_SEQ takes the old epoch's sequence number and IRQ_STATUS sets the context's retire bit. From
then on software may free or rewrite the old acceleration structure. Memory that rays use must not be changed
while a ray that may read it is in flight.

Abort
~~~~~

Writing CMD.ABORT sets ABORT_BUSY. While it is set, every ray of the context that has not yet returned ends
with status ABORTED, including rays accepted while it is set, except that a ray whose result is already on its
way to the hit port may still return HIT, MISS, INVALID or FAULT. Rays in bins return without traversal and,
in the sort-only build, without a packet. A ray waiting for a verdict stops waiting no later than 776 cycles
after the write of CMD.ABORT completes, however many leaf results the other rays keep producing. The
scheduler then ends it within 280 cycles, unless spill write responses arrive in every one of them, and its
result takes its turn at the hit port like any other. The verdict that later comes back for its slot is discarded. A candidate already
queued for the candidate port may still be presented, and its verdict is discarded too. ABORT_BUSY clears
when both in-flight counts of the context are zero. Packets of the context already being written to its ring
complete normally.

Flush
~~~~~

Writing CMD.FLUSH releases every ray of the context that the intake accepted in or before the cycle in which
the write completes and that has not yet been released. Rays in open lists, under both epoch bits, leave with
their lists. Rays that are still being keyed, wait in the intake queue or have not yet joined a list join or
open a list when they reach the store, and that list is released by the flush as well. While the store is
full, these rays wait in front of it and the flush waits for them. FLUSH_BUSY is set from the cycle after the
write completes until every one of these rays has left its list in a release. An invalid ray returns INVALID
as usual. In the sort-only build a full store empties only as ring entries are consumed, so software that
waits for FLUSH_BUSY must go on consuming the rings meanwhile.

A ray of the context accepted after the write may go with the flush's releases or land in a new list, and
which of the two happens is free. At most two more such rays go with the flush than the context had rays
accepted up to the write that had neither reached the store nor returned INVALID when the write completed,
so new rays cannot keep FLUSH_BUSY set.

Binning
-------

Sort key
~~~~~~~~

The key of a valid ray is computed from its origin and direction with the bank of its (context, epoch). The
time and the other fields do not enter it. The FP32 operations are those of the arithmetic section, in round
to nearest even.

1. For each axis *a*: ``d = add(org_a, -SCENE_MIN_a)``, ``s = mul(d, RCP_EXT_a)``, ``g`` = GRID bits of *a*
   limited to 2 to 4, ``q = to_fixed(s, g)`` and ``Q_a = q << (4 - g)``, a 4-bit value.
2. ``morton`` (12 bits) interleaves the axes from the most significant bit down: bit 11 is ``Q_x[3]``, bit 10
   ``Q_y[3]``, bit 9 ``Q_z[3]``, bit 8 ``Q_x[2]``, and so on down to bit 0, ``Q_z[0]``.
3. ``octant`` (3 bits) holds the sign bits of ``dir`` z, y, x in bits 2, 1, 0. A negative zero counts as
   negative.
4. ``face`` (2 bits) is the axis of the largest direction magnitude, 0 for x, 1 for y, 2 for z. Magnitudes are
   compared as the unsigned integers in bits 30:0, and a tie goes to the lower axis.
5. ``u`` and ``v`` (2 bits each) are the face coordinates, the magnitudes of the two other components
   relative to the dominant one in four equal steps. With ``m`` the dominant axis and (``a``, ``b``) the
   other two, (y, z) for face 0, (z, x) for face 1 and (x, y) for face 2, ``u`` is the number of ``k`` in
   {1, 2, 3} for which ``4 |d_a| >= k |d_m|`` holds exactly, and ``v`` the same for ``b``.
6. ``key = {v, u, face, octant, morton}`` (21 bits: ``v`` in bits 20:19, ``u`` in 18:17, ``face`` in 16:15,
   ``octant`` in 14:12), ``masked = key AND HASH_MASK``.
7. With ``w`` = log2 range size from BIN_RANGE, ``fold`` is the XOR of the ``w``-bit fields of ``masked``
   starting at bit 0 (the last field is zero-extended), or zero when ``w`` is zero.
8. ``bin = (BIN_BASE + fold) mod B``, where B is the bin count of the build. In bypass mode ``bin = BIN_BASE mod
   B``.

The face coordinates are compared without rounding. A magnitude is read from bits 30:0 as ``M x 2^E``, with
the 24-bit significand ``M`` (the fraction field, plus ``2^23`` when the exponent field ``e`` is not zero) and
``E = max(e, 1)``, so a subnormal component is exact and an infinity counts as a value above every finite one.
Then ``4 |d_a| >= k |d_m|`` is ``M_a x 2^(E_a - E_m + 2) >= k x M_m``. Because ``|d_a|`` is at most ``|d_m|``,
``E_a`` is at most ``E_m``, and for ``E_m - E_a`` of 3 or more the comparison is false for every ``k``. So a
ratio that falls exactly on a step boundary takes the upper step, a component of either zero gives 0, and a
component equal in magnitude to the dominant one gives 3.

Lists and releases
~~~~~~~~~~~~~~~~~~

A list gathers the rays of one (bin, epoch bit) in arrival order. It is owned by the context of its first ray.
A ray whose list is owned by another context first causes that list to be released, so a list never mixes
contexts or epochs. A list is released for the first of these reasons that holds:

- its age, counted from its first ray's arrival, reaches the AGE_LIMIT of its (context, epoch);
- its context is being aborted;
- it reaches the threshold (8 or 16 rays) of its (context, epoch); the ray that reaches the threshold is its
  last, and the next ray of that bin and epoch opens a new list;
- a ray of another context arrives for it;
- the open lists together hold more than STORE_HWM rays, oldest list first (released rays that wait for the
  consumer are not counted);
- a flush of its context;
- a commit of its context, for lists of the old epoch.

A list released by age leaves the bin no later than AGE_LIMIT + 40 cycles after its first ray arrived,
however the drain is stalled. A ray arrives in its bin when the bin manager takes it from the key generator,
which it does only while the store has a free entry for it. While the store is full, rays wait in the key
generator's intake queue and then behind ``ray_ready``, and that wait is not part of their age. A
released list leaves as packets of at most 16 rays, in arrival order, the full packets first. The packets of one
context leave in the order in which their lists were released, except that a packet joins the newest waiting
packet of its (bin, epoch) in its context while that packet's group is open, and then leaves directly after
it. The groups, their closing and the bound of 2 x DEPTH rays that may pass a packet are given in the Release
order section of the Bin manager document. When only threshold releases and flushes occur,
the packets of a (context, epoch, bin) are therefore the consecutive groups of threshold rays of that bin's
arrival sequence, followed by the remainder at the flush.

In the full build a packet of a context enters traversal only while the context has quota left for all of
the packet's rays, or holds no traversal slot and has a nonzero QUOTA. A packet larger than QUOTA therefore
enters alone, and a QUOTA of 0 holds back every packet of the context. In the sort-only build each packet
becomes one ring entry.

Arithmetic
----------

All arithmetic is IEEE binary32 with denormal inputs and outputs and no fused multiply-add. ``add``, ``mul``
are rounded to nearest even unless a mode is named (``add_rd`` rounds toward minus infinity, ``add_ru``
toward plus infinity). Subtraction is ``add`` with the second operand's sign bit flipped. Any NaN result is
the quiet NaN 0x7FC00000. Compares treat both zeros as equal and are false if either operand is a NaN.
``min(a, b)`` is ``b`` if ``b < a`` and ``a`` otherwise, and ``max(a, b)`` is ``b`` if ``a < b`` and ``a``
otherwise. The order of every operation below is part of the specification, because a different order rounds
differently.

Reciprocal
~~~~~~~~~~

``rcp(a)`` is computed from a table and two Newton-Raphson steps in integer arithmetic, without a divide.

1. A NaN gives 0x7FC00000, a zero gives an infinity of its sign, an infinity gives a zero of its sign.
2. Otherwise ``a`` is normalized to a 24-bit significand ``m`` with ``m[23]`` set (denormals are shifted
   up) and an unbiased exponent ``E``, so that ``|a| = m / 2^23 x 2^E``.
3. The table index is ``i = m[22:16]``. ``T[i] = floor((2^25 + 257 + 2i) / (2 (257 + 2i)))``, which is
   2^24 / (257 + 2 *i*) rounded half up, and ``y0 = T[i] x 2^16``.
4. Two steps, each ``p = floor(m y / 2^23)``, ``e = 2^33 - p``, ``y = floor(y e / 2^32)``, in unsigned
   integers wide enough not to wrap.
5. The result is ``y2 / 2^32 x 2^-E`` with the sign of ``a``, rounded once to FP32 with round to nearest
   even, denormal results included. A result too large for FP32 is an infinity, and the reciprocal is then
   said to overflow.

The result is within one ulp of the correctly rounded reciprocal.

Conversion to fixed point
~~~~~~~~~~~~~~~~~~~~~~~~~

``to_fixed(s, g)`` is ``floor(s x 2^g)`` limited to 0 to 2^g - 1, computed exactly. A negative value, either
zero or a NaN gives 0, and +infinity or any value of at least 1.0 gives 2^g - 1.

Ray setup
~~~~~~~~~

When a ray enters traversal, and again when it enters an instance, its direction ``d`` and origin ``o`` give:

- ``r_a = rcp(d_a)`` and the flag ``ovf_a``, set when ``d_a`` is nonzero and ``rcp`` overflowed, for each
  axis;
- ``kz``, the axis of the largest ``|d_a|`` (bits 30:0 compared as unsigned integers, ties to the lower axis),
  ``kx = (kz + 1) mod 3``, ``ky = (kx + 1) mod 3``, with ``kx`` and ``ky`` swapped when ``d_kz`` has its sign
  bit set;
- ``rz = rcp(d_kz)``, ``Sx = mul(d_kx, rz)``, ``Sy = mul(d_ky, rz)``, ``Sz = rz``.

Box test
~~~~~~~~

A node is tested against a ray with interval [``tmin``, ``tc``], where ``tc`` is the ray's closest hit
distance so far (``tmax`` before any hit). For each child *c* whose kind is BOX, TRIANGLE, INSTANCE,
PROCEDURAL or MOTION_INSTANCE, and each axis *a*:

1. ``e`` is ``exp_a`` limited to -126 to 127 and ``P = 2^e`` (a normal FP32 value). ``lo = add_rd(org_a,
   mul_rd(float(lo_a), P))`` and ``hi = add_ru(org_a, mul_ru(float(hi_a), P))``, where ``float(q)`` is the
   exact FP32 value of the 8-bit plane and ``mul_rd`` and ``mul_ru`` round toward minus and plus infinity.
   The product is exact unless it overflows, which gives the largest finite value for ``lo`` and +infinity
   for ``hi``.
2. For each plane value ``p`` of ``lo`` and ``hi``, ``D = add(p, -o_a)``. The plane is far if ``D`` is an
   infinity while ``p`` and ``o_a`` are finite, and ``D`` is then replaced by the largest finite value with
   the sign of ``D``. ``t1 = mul(D, r_a)``. If ``ovf_a`` is set, also ``t2 = mul(D, R)`` with ``R`` the
   largest finite FP32 value with the sign of ``d_a``, otherwise ``t2 = t1``.
3. Each product ``t`` of ``t1`` and ``t2`` gives bounds [``t_lo``, ``t_hi``]:

   - [-infinity, +infinity] if ``t`` is a NaN (zero times infinity);
   - otherwise [``t``, ``t``], with two exceptions. If ``t`` is an infinity although both of its operands
     are finite, its bound toward zero is the largest finite value with the sign of ``t``. On a far plane,
     the bound away from zero is the infinity with the sign of ``t``.

   The plane's interval is [``min(t1_lo, t2_lo)``, ``max(t1_hi, t2_hi)``].
4. ``near_a = min(lo_near, hi_near)`` and ``far_a = max(lo_far, hi_far)``. Then ``near_a`` is moved ``k``
   ulps toward minus infinity and ``far_a`` ``k`` ulps toward plus infinity (``widen`` below), with ``k`` 16
   if ``r_a`` is a denormal and 4 otherwise.
5. ``entry = max(max(max(near_x, near_y), near_z), tmin)`` and ``exit = min(min(min(far_x, far_y), far_z),
   tc)``.

The child is hit when ``entry <= exit``. The hit children are returned sorted by ``entry``, the lower child
index first among equal entries.

``widen(x, k)`` moves ``x`` by ``k`` ulps in the order of FP32 values: ``x`` is mapped to the signed integer
``+bits[30:0]`` or ``-bits[30:0]`` by its sign (both zeros map to 0), ``k`` is added or subtracted, and the
integer is mapped back (0 is +0, a magnitude of 0x7F800000 or more is an infinity). Infinities and NaNs pass
unchanged.

A child that a float64 slab test hits is never culled, over the whole range of finite origins, directions,
nodes and ``tmin`` and any ``tc``. The widening covers the rounding of the subtraction (half an ulp), the
multiplication (half an ulp) and the reciprocal (one ulp), a relative error below 2^-22, which is at most four
ulps of the result at any magnitude. Where ``|d_a|`` is 2^126 or more, the reciprocal is a denormal whose ulp
can reach 2^-21 of its value, and the 16 ulps cover the resulting error below 14 x 2^-24. The planes are exact
for a correctly built node, and otherwise the directed rounding of the offsets and of ``lo`` and ``hi`` keeps
the box containing the float64 box, also where an offset or a plane overflows. A product that overflows lies
beyond the largest finite value, so that value bounds it from the side of zero. A far plane lies at least the
largest finite value from the origin, so its distance is at least the product taken with that value and
unbounded the other way. A zero direction component gives an infinite reciprocal, so the slab is either
everything or nothing, and a zero times infinity on a plane counts as inside. A denormal component whose
reciprocal overflows is bracketed by the largest finite value and infinity.

Dequantization
~~~~~~~~~~~~~~

A component of a quantized vertex is ``deq(o, q, e) = add(o, mul(q, 2^e))``, where ``q`` is the unsigned
16-bit offset converted to FP32 exactly and ``2^e`` is the exact power of two for the signed exponent ``e``
(-128 to 127, so 2^-127 and 2^-128 are denormals). Both operations round to nearest even and follow the
rules above for every input: the product overflows to +infinity, a product below the normal range is a
rounded denormal, and an origin that is an infinity or a NaN gives what ``add`` gives. A leaf is built
correctly when neither the product nor the sum rounds, and then a vertex shared by two lines that lie on one
grid per axis, with their origins on that grid, has the same FP32 value in both.

Triangle test
~~~~~~~~~~~~~

The test follows the watertight algorithm of Woop, Benthin and Wald with the ray's shear constants and no
fallback to higher precision. For a triangle ``v0``, ``v1``, ``v2`` and ray origin ``o``:

1. ``A = v0 - o``, ``B = v1 - o``, ``C = v2 - o``, each component an ``add`` with the origin negated.
2. ``Ax = add(A_kx, -mul(Sx, A_kz))``, ``Ay = add(A_ky, -mul(Sy, A_kz))``, and the same for ``B`` and ``C``.
3. ``U = add(mul(Cx, By), -mul(Cy, Bx))``, ``V = add(mul(Ax, Cy), -mul(Ay, Cx))``, ``W = add(mul(Bx, Ay),
   -mul(By, Ax))``.
4. The triangle is missed if one of ``U``, ``V``, ``W`` is below zero and another above zero.
5. ``det = add(add(U, V), W)``. The triangle is missed if ``det`` is a zero.
6. ``Az = mul(Sz, A_kz)``, ``Bz = mul(Sz, B_kz)``, ``Cz = mul(Sz, C_kz)`` and ``T = add(add(mul(U, Az),
   mul(V, Bz)), mul(W, Cz))``.
7. ``rd = rcp(det)``, ``t = mul(T, rd)``, ``u = mul(V, rd)``, ``v = mul(W, rd)``.
8. The triangle is front-facing when ``det`` is above zero, inverted when the instance has FLIP_FACING. Unless
   the instance has TRIANGLE_CULL_DISABLE, CULL_BACK misses back-facing and CULL_FRONT front-facing triangles.
9. The triangle is hit when ``tmin <= t <= tc``.

Because every edge function is computed from the two vertices of its edge alone, and ``add(x, -y)`` is
exactly the negation of ``add(y, -x)``, the triangles that share an edge see that edge's function with
opposite signs, so a ray through a shared edge hits at least one of them. This holds for triangles that share
the edge with opposite winding and are tested in the same ray frame, that is in the same BLAS and instance or
both outside instances.

A triangle is opaque if the ray has FORCE_OPAQUE; otherwise non-opaque if the ray has FORCE_NON_OPAQUE;
otherwise opaque if the instance has FORCE_OPAQUE; otherwise non-opaque if the instance has FORCE_NON_OPAQUE;
otherwise as its OPAQUE flag says (bit 0 of ``flags`` for a triangle record, bit *j* of ``opaque`` for
triangle *j* of a quantized line).

Instance transform
~~~~~~~~~~~~~~~~~~

An instance is visited only if the ray's mask AND the instance mask is nonzero. The instance-space ray is,
for rows *r* = 0, 1, 2 of the matrix ``m``:

- ``o'_r = add(add(add(mul(m[r][0], o_x), mul(m[r][1], o_y)), mul(m[r][2], o_z)), m[r][3])``
- ``d'_r = add(add(mul(m[r][0], d_x), mul(m[r][1], d_y)), mul(m[r][2], d_z))``

and it goes through the ray setup above. ``tmin`` and the closest hit distance are the same in both spaces,
so ``t`` needs no conversion. Leaving the BLAS restores the world-space ray.

Motion interpolation
~~~~~~~~~~~~~~~~~~~~

A motion instance record is transformed with the matrix ``m`` interpolated from its time-0 matrix ``m0``
(line 0) and its time-1 matrix ``m1`` (line 1) at the clamped time ``t`` of the ray. For each of the 12
elements:

- at ``t`` = 0, ``m = m0``, and at ``t`` = 1, ``m = m1``, both selected bit for bit and not computed;
- for 0 < ``t`` < 1, ``m = add(mul(sub(1, t), m0), mul(t, m1))``.

``m`` then goes through the instance transform above unchanged. Because the ends are selected, the element is
exact at ``t`` = 0 and 1 whatever the other matrix holds, an infinity or a NaN included, and a -0 stays -0.
Between the ends the formula rounds, so two equal matrices can give a slightly different element (3.0 at
``t`` = 0.1 gives 0x403FFFFF).

Closest hit
~~~~~~~~~~~

A hit (``t``, ``prim_id``, ``inst_id``) becomes the closest hit if the ray has none yet, if ``t`` is below
the closest ``t``, or if ``t`` is equal and ``prim_id`` is lower, or ``t`` and ``prim_id`` are equal and
``inst_id`` is lower (unsigned). ``tc`` is ``tmax`` until the first accepted hit and the closest ``t``
afterwards.

The closest hit does not depend on the order of traversal as long as every accepted hit lies at or beyond the
entry distance of the boxes that lead to it. That holds for triangles whenever the box test's widening covers
the triangle test's rounding, and for procedural hits whenever the shader returns a ``t`` inside the leaf's
box. Otherwise a box can be culled against a ``tc`` that another hit lowered, and the result is the closest of
the hits whose boxes were not culled.

An opaque triangle hit is accepted at once. A hit on a non-opaque triangle, or a procedural leaf that the ray
reaches (unless the ray has SKIP_PROCEDURAL), is presented on the candidate port and the ray waits for its
verdict. ACCEPT accepts the candidate, with the verdict's ``t`` for a procedural leaf, which is accepted only if
``tmin <= t <= tc`` (``u``, ``v`` and ``front_face`` are zero). TERMINATE accepts it the same way and, if it
was accepted, ends the ray. A procedural TERMINATE whose ``t`` is refused acts as IGNORE. IGNORE drops the
candidate. A ray with TERMINATE_ON_FIRST_HIT ends at its first accepted hit, so its result is a hit
the ray can have, not necessarily the closest.

Traversal
---------

A ray starts at the TLAS root of its (context, epoch) bank with level 0. A box node's hit children are visited
nearest first, and the others are pushed on the ray's stack. In a node of a BLAS an INSTANCE or
MOTION_INSTANCE child is EMPTY whatever its box. It is neither visited nor pushed, takes no stack entry and
causes no memory access, and the other hit children of the node are visited and pushed as if it were absent.
A triangle leaf tests its records one after the other, and a quantized triangle leaf tests its triangles one
after the other, each as its own step with its own read of its line. An instance leaf transforms the ray into each instance
in turn and traverses its BLAS from the root with level 1. A motion instance leaf does the same with each
motion record in turn. A procedural leaf becomes a candidate. When the stack is empty, or the ray ends, the
ray returns HIT with its closest hit or MISS. A stack entry whose entry distance is above the closest ``t`` is
skipped when popped.

A motion record takes two steps of the ray, because a ray has one memory operation in flight at a time. The
first reads line 0 and tests the mask. A failed mask ends the record as for a static instance, and the ray goes
on to the next record (two lines further) or leaves the leaf, without reading line 1. A passing mask is followed
by a read of line 1 for the same ray, and only then is the ray transformed and its BLAS traversed. No other
step of the ray comes between the two reads. A ray whose context is aborted between the two steps returns
ABORTED, and whether it still reads line 1 is free. A read error on either line ends the ray with FAULT
and records a FILL fault with the address of the line that failed (see Memory port). The node cache keeps both
lines as it keeps any other line, so either line may be answered from the cache or merged with another ray's
read of the same line.

The stack holds eight entries per slot and spills the four oldest to the spill area when a push finds it
full, and refills the four most recent when a pop finds it empty and spilled groups remain.

The traversal scheduler serves every waiting ray within a bound, whatever the contexts, trees and memory
traffic of the other rays. With every slot busy, and with *L* the longest time from a stack burst's address
reaching the memory port to its last read beat or write response, the scheduler holds a ray for at most:

- 1,025 cycles per lookup, not counting cycles in which the node cache holds that bank's lookups back;
- 4 cycles per box result, 280 more if it ends the ray or names a procedural leaf, and 280 per triangle,
  instance or procedural result, where a motion record whose mask passes counts as two lookups and two
  instance results;
- 16 (*L* + 14) + 4 cycles per spill;
- 17 (*L* + 42) + 280 cycles per refill.

A ray's time from intake to result is at most the sum of these, its time in its bin (at most AGE_LIMIT + 40 cycles),
its wait for quota and free slots, and the time the node cache, the testers and the hit unit take for its
lookups, for which no bound is specified. The Traversal scheduler document derives the figures (Progress
bounds).

Memory port
-----------

The AXI4 master issues INCR bursts of 16-byte beats (``size`` 4), never crossing a 4 KB boundary, with
``cache`` 0b0011 and ``prot`` 0. Reads of different IDs may return interleaved and in any order. A write burst's
beats are all sent before the next burst's first beat.

.. list-table::
   :header-rows: 1

   * - IDs
     - Use
     - Bursts
   * - read 0 to 31
     - node, triangle and instance lines, one ID per MSHR
     - 4 beats
   * - read 32 to 47
     - stack refills, at most 16 outstanding
     - 2 beats
   * - write 0 to 15
     - stack spills, at most 16 outstanding
     - 2 beats
   * - write 16 to 19
     - sort-only ring entries, one ID per context
     - 1 + 3 *n* beats

An SLVERR or DECERR response is handled as follows, and every error also updates the context's fault record.
The record keeps the first fault's address, kind and response, and the count increments. The response in
FAULT_INFO is the one that came back, 2 for SLVERR and 3 for DECERR, for FILL, REFILL, SPILL and PACKET faults
alike. For a line read it is the response of the first beat with an error.

- On any beat of a line read: every ray waiting on the read ends with FAULT, the record's AXI response is that
  of the first failing beat, and the line is not cached. A ray that looks the line up after the read has
  ended reads it again.
- On a refill: the ray ends with FAULT.
- On a spill: the ray ends with FAULT at its next step, or, if it has already returned, only the record is
  updated. The slot is not reused until every spill write of the slot has its response.
- A push past the spill area ends the ray with FAULT and records OVERFLOW.
- On a ring entry write: see below.

No response is waited for without bound by logic that another context needs, and no error leaves a ray without
a result.

Sort-only rings
---------------

Each context writes its packets to its own ring, in the order in which its lists were released. The block
keeps an issue pointer and the completion pointer RING_WPTR, and software keeps RING_RPTR. All three count
entries and run free. A packet is written to entry issue pointer, which then increments, only while the issue
pointer minus RING_RPTR is below the ring size, so a full ring holds only its own context's packets. Several
entries of a context may be in flight. When an entry's write response returns OKAY, and every earlier entry of
the context is complete, RING_WPTR increments past it and its rays are published: their in-flight counts fall.
An entry is therefore valid for software once RING_WPTR has passed it.

When an entry's write returns an error, the context stops issuing, waits for its other entries in flight,
returns the rays of the failed entry and of every later one in flight with status FAULT on the hit port, and
sets the issue pointer back to RING_WPTR before it resumes. Such rays are not published. The ring interrupt of a
context is high while RING_WATERMARK is nonzero and RING_WPTR minus RING_RPTR is at least RING_WATERMARK.

Ordering and meeting points
---------------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Two rays missing on one line
     - One line read. Both rays get the line. The order of their next steps is free.
   * - Results of one context, or of one packet
     - Any order.
   * - Packets of one context
     - Release order, within one ring. Packets of different contexts are in any relative order.
   * - Rays of one list
     - Arrival order within the packets, which leave in order.
   * - Line 0 and line 1 of a motion record, for one ray
     - Line 1 is read only after the answer to line 0, and never when the mask failed. Another ray's read of
       either line may come in between, and the node cache may answer from a line it holds.
   * - Steps of one ray on one quantized triangle line
     - Each step looks the line up on its own, in triangle order. The node cache usually answers the later
       steps from the line that the first step fetched, but an eviction, or a commit of the ray's context, in
       between makes a later step read the line again, so a line takes one to four reads for one ray. An
       error on any read of either line of the leaf ends the ray with FAULT, whatever the earlier steps hit,
       and records a FILL fault with the address of the line that failed.
   * - A spill and a later refill of one slot
     - The refill read is issued only after every earlier spill write of the slot has its response.
   * - Commit and a ray of the context in one cycle
     - The ray keeps the old epoch bit.
   * - A line read open at a commit, and a later miss of the committing context on that line
     - The later miss reads the line again, because the open read may return data older than the commit. Rays
       of other contexts may still share the open read.
   * - Commit and abort of one context
     - A commit is held while the abort is busy. An abort does not cancel a pending commit.
   * - Flush and rays arriving
     - Rays accepted in or before the cycle in which the FLUSH write completes leave in the flush's
       releases. A later ray may go with them or open a new list.
   * - A verdict for a slot that has no candidate outstanding
     - Accepted and discarded.
   * - Clearing FAULT_INFO and a new fault in one cycle
     - The new fault is recorded with a count of one.
   * - Clearing a retire bit and a new retire in one cycle
     - The bit stays set.
   * - Clearing the counters and a count in one cycle
     - The counter reads zero.
