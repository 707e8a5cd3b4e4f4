Dormouse-TBR interface specification
====================================

Dormouse-TBR takes a command stream from memory and post-transform vertices from the vertex
shader, bins triangles into 32x32-pixel bins in memory, and renders each bin's tiles through
raster, depth, stencil and blend into an on-chip tile buffer that is stored to memory. Quads go
out to the fragment shader and come back shaded, in any order. This document is everything that
can be seen at the block's ports and registers. A testbench built from it and from the shared
package ``dm_tbr_pkg`` must be able to predict every byte the block writes.

Memory layouts and command payloads are the packed structs of ``dm_tbr_pkg``. Bit 0 of a struct
is bit 0 of its first little-endian byte, and a payload of N bits takes ceil(N/32) dwords whose
unused top bits are zero. Reserved fields must be written as zero and are ignored on read.

Clock and reset
---------------

The block has one clock, ``clk_i``, specified at 320 MHz, and one active-low asynchronous reset,
``rst_ni``. The reset is released inside the block through a two-flop synchronizer, so the
block leaves reset at the second rising edge of ``clk_i`` after ``rst_ni`` rises.

While the block is in reset every ready and valid output is low, so no port accepts or offers a
transfer, and ``irq_o`` is low. An APB access or a vertex beat presented in the first cycle after
``rst_ni`` rises simply waits until the block has left reset and is then taken normally. Reset
clears every register, queue and counter and abandons every transfer in flight. Nothing in the
block depends on the contents of its RAMs at power-up.

Because reset abandons transfers, the block may only be reset in traffic in one of two ways.

* Quiesce first. Software sets ``CTRL.STOP``, which stops the command processor before its next
  packet header, inside a pass or not, and waits until ``STATUS.IDLE`` reads one (see Control
  and status). No AXI transaction, shader group or vertex of a started draw is then
  outstanding, and the block can be reset alone. A pass that is still open is abandoned. The
  vertex port has no signal that tells the vertex source which draws have started, so before
  such a reset the vertex source must also drop the vertices of every draw that has not started,
  or be reset with the block. A draw has not started when its ``DRAW`` packet was not taken
  whole, for example behind the stop or failing with a command error.
* Reset together. The SoC resets the AXI fabric, the vertex source and the fragment shader
  together with the block, so that no response to an abandoned transfer can arrive later.

A reset of the block alone in any other state leaves the AXI slaves and the shader with
transfers that the block no longer expects. The outcome is then undefined and is not tested.

Ports
-----

Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

========== ===== ===== ==========================================================
Port       Dir   Width Description
========== ===== ===== ==========================================================
clk_i      in    1     Clock
rst_ni     in    1     Asynchronous reset, active low
irq_o      out   1     Interrupt, level, high while any enabled cause is pending
========== ===== ===== ==========================================================

APB register slave
~~~~~~~~~~~~~~~~~~

APB4 with a 12-bit byte address and 32-bit data. The registers are listed in the register
section below.

================ ===== ===== ===============================================
Port             Dir   Width Description
================ ===== ===== ===============================================
apb_paddr_i      in    12    Byte address, dword aligned
apb_psel_i       in    1     Select
apb_penable_i    in    1     Access phase
apb_pwrite_i     in    1     Write
apb_pwdata_i     in    32    Write data
apb_pstrb_i      in    4     Byte strobes of a write
apb_pprot_i      in    3     Protection, ignored
apb_prdata_o     out   32    Read data
apb_pready_o     out   1     Transfer complete
apb_pslverr_o    out   1     Error: unmapped address or refused write
================ ===== ===== ===============================================

AXI4 manager ports
~~~~~~~~~~~~~~~~~~

There are two identical AXI4 manager ports, ``m0_axi_*`` and ``m1_axi_*``, with 256-bit data and
40-bit addresses. Every transaction is one 64-byte aligned line: an INCR burst of two beats
(``len`` = 1, ``size`` = 5). Reads always fetch whole lines. Writes may leave bytes out through
``wstrb``. The ID is 11 bits: the memory client in bits 10:8 (``client_e``) and a tag of that
client in bits 7:0. A client uses a tag again only after the transaction that last used it has
been answered, whatever the latency of other responses, so each ID has at most one transaction
in flight over both ports.

====================== ===== ===== ===============================================
Port (m0 and m1)       Dir   Width Description
====================== ===== ===== ===============================================
mN_axi_awvalid_o       out   1     Write address valid
mN_axi_awready_i       in    1     Write address ready
mN_axi_awid_o          out   11    {client, tag}
mN_axi_awaddr_o        out   40    Line address, 64-byte aligned
mN_axi_awlen_o         out   8     Always 1
mN_axi_awsize_o        out   3     Always 5 (32 bytes)
mN_axi_awburst_o       out   2     Always INCR
mN_axi_awcache_o       out   4     From ``AXI_ATTR``
mN_axi_awprot_o        out   3     From ``AXI_ATTR``
mN_axi_wvalid_o        out   1     Write data valid
mN_axi_wready_i        in    1     Write data ready
mN_axi_wdata_o         out   256   Write data
mN_axi_wstrb_o         out   32    Byte strobes
mN_axi_wlast_o         out   1     Second beat of the burst
mN_axi_bvalid_i        in    1     Write response valid
mN_axi_bready_o        out   1     High from the edge after leaving reset
mN_axi_bid_i           in    11    Write response ID
mN_axi_bresp_i         in    2     Write response
mN_axi_arvalid_o       out   1     Read address valid
mN_axi_arready_i       in    1     Read address ready
mN_axi_arid_o          out   11    {client, tag}
mN_axi_araddr_o        out   40    Line address, 64-byte aligned
mN_axi_arlen_o         out   8     Always 1
mN_axi_arsize_o        out   3     Always 5
mN_axi_arburst_o       out   2     Always INCR
mN_axi_arcache_o       out   4     From ``AXI_ATTR``
mN_axi_arprot_o        out   3     From ``AXI_ATTR``
mN_axi_rvalid_i        in    1     Read data valid
mN_axi_rready_o        out   1     High from the edge after leaving reset
mN_axi_rid_i           in    11    Read data ID
mN_axi_rdata_i         in    256   Read data
mN_axi_rresp_i         in    2     Read response
mN_axi_rlast_i         in    1     Last beat
====================== ===== ===== ===============================================

R and B are never back-pressured, because each client reserves room for a response before it
issues the request. The slave may return responses of different IDs in any order and may
interleave read beats of different IDs. W beats on a port follow the order of AW on that port.
Which port a line goes to is given in the memory section below.

The block relies on the slave keeping to the AXI protocol. Read data comes only for a read in
flight on that port with that ID, and a write response only for a write in flight. A response
whose ID has nothing in flight is not detected, and it can corrupt the state of the client that
the ID names.

Vertex port
~~~~~~~~~~~

The vertex shader model delivers the vertices of each DRAW in order, exactly the DRAW's vertex
count, including restart vertices. A beat carries one or two vertices, lane 0 first. A beat
never holds vertices of two draws, so a draw with an odd count ends with a beat of one vertex.

=================== ===== ======= ==================================================
Port                Dir   Width   Description
=================== ===== ======= ==================================================
vtx_valid_i         in    1       Beat valid
vtx_ready_o         out   1       Beat taken
vtx_lane_valid_i    in    2       Lanes holding a vertex: 01 or 11
vtx_index_i         in    2x32    Vertex index per lane
vtx_x_i             in    2x32    Clip-space x per lane, FP32
vtx_y_i             in    2x32    Clip-space y per lane, FP32
vtx_z_i             in    2x32    Clip-space z per lane, FP32
vtx_w_i             in    2x32    Clip-space w per lane, FP32
=================== ===== ======= ==================================================

Group port
~~~~~~~~~~

A group is up to four quads of one 8x8-pixel block of one tile. Every group that leaves through
this port has a tag that is in flight until all of its shaded beats have come back. The fields
are defined in the raster section below.

==================== ===== ========= =====================================================
Port                 Dir   Width     Description
==================== ===== ========= =====================================================
grp_valid_o          out   1         Group valid
grp_ready_i          in    1         Group taken by the shader
grp_tag_o            out   7         Sequence tag
grp_buffer_o         out   1         Tile buffer of the group (bit 0 of its tile slot)
grp_block_x_o        out   9         Block x in the render area, in 8-pixel units
grp_block_y_o        out   9         Block y in the render area, in 8-pixel units
grp_quad_valid_o     out   4         Quad slot holds a quad
grp_quad_x_o         out   4x2       Quad x within the block, in 2-pixel units
grp_quad_y_o         out   4x2       Quad y within the block, in 2-pixel units
grp_coverage_o       out   4x16      Sample coverage per quad
grp_b1_o             out   16x32     Barycentric b1 per pixel, FP32
grp_b2_o             out   16x32     Barycentric b2 per pixel, FP32
grp_depth_o          out   16x32     Depth z/w per pixel, FP32
grp_index_o          out   3x32      Vertex indices of the primitive
grp_draw_id_o        out   16        Draw id from the draw state
grp_front_facing_o   out   1         Primitive is front facing
grp_may_discard_o    out   1         The draw declares that the shader may discard
grp_targets_o        out   3         Number of render targets, so of return beats
==================== ===== ========= =====================================================

Pixel ``p`` of quad slot ``q`` is pixel ``4q + p`` of the group in the 16-wide fields, with
``p`` = 0..3 for (0,0), (1,0), (0,1), (1,1) inside the quad.

Shaded return port
~~~~~~~~~~~~~~~~~~

The shader returns one beat per render target of a group, ``grp_targets_o`` beats per tag. Beats
of one tag come back to back, but tags come back in any order. The discard mask of a tag's first
beat applies to all of its beats. For a group with ``grp_may_discard_o`` clear, the shader must
return a discard mask of zero.

================== ===== ========== =====================================================
Port               Dir   Width      Description
================== ===== ========== =====================================================
ret_valid_i        in    1          Beat valid
ret_ready_o        out   1          Beat taken
ret_tag_i          in    7          Tag of the group
ret_target_i       in    2          Render target of this beat
ret_color_i        in    16x64      Colour per pixel: FP16 R (15:0), G, B, A (63:48)
ret_discard_i      in    16         Pixel discarded by the shader
================== ===== ========== =====================================================

A beat whose tag is not in flight is taken, dropped and reported as a tag error.

.. include:: spec/commands.rst

.. include:: spec/assembly.rst

.. include:: spec/setup.rst

.. include:: spec/lists.rst

.. include:: spec/tiles.rst

.. include:: spec/raster.rst

.. include:: spec/pixels.rst

.. include:: spec/surfaces.rst

.. include:: spec/memory.rst

.. include:: spec/registers.rst

.. include:: spec/fp32.rst

Errors
------

No error hangs the block, and every error leaves the current job able to finish.

================================== ==============================================================
Case                               Outcome
================================== ==============================================================
Command error in a packet          Code and ring offset recorded, interrupt, and the command
                                   processor halts until reset. A valid pass open at the error
                                   ends at the failing packet, and its draws parsed before it
                                   are rendered and stored. A failing ``PASS_BEGIN`` opens no
                                   pass and sends nothing down the pipeline
Invalid pass configuration         Configuration error recorded, interrupt, the pass's draws are
                                   consumed with their vertices and dropped, nothing is written
Vertex with NaN or Inf             The triangle is rejected and counted
AXI SLVERR or DECERR               The first error's client, response and address are recorded,
                                   interrupt. A failed list or record read ends that tile's list.
                                   The job still completes
List pointer outside its ring      Handled like a read error
Ring exhausted                     Partial render, counted, optional interrupt
Return with a tag not in flight    Recorded and dropped
================================== ==============================================================

Ordering
--------

These are the places where two requests can meet on one address or one piece of state, with the
outcome that the block guarantees.

================================================ ================================================
Requests that meet                               Outcome
================================================ ================================================
Two groups covering one sample                   Depth, stencil and blend happen in submission
                                                 order, whatever order the shader returns them in
A late group and a later group at one quad       The later group is tested after the earlier
                                                 group's late depth and stencil write
Shaded beats of different tags                   Accepted in any order
Bins of one triangle                             Each listed bin lists the triangle once; each
                                                 bin's list is in submission order
List writes and back-end reads of one job        The back end reads a job only after every write
                                                 of that job has been acknowledged on B
Ring reuse after a partial render                The ring is rewritten only after every read of
                                                 the partial job has returned its data
A load or store of the first job of a pass and   The load or store is issued only after every
a store of an earlier job                        store of the earlier jobs has been
                                                 acknowledged
A load or store and the store of the same tile   The load or store is issued only after every
by an earlier job of the same pass               write of the earlier store has been
                                                 acknowledged. Loads and stores of other tiles
                                                 do not wait for it
Tile load and stores of earlier tiles of the     No order. The load may be issued before them,
same job                                         because tiles share no line
Two stores to one line                           The later store is issued only after the earlier
                                                 one has been acknowledged, so memory holds the
                                                 later data
Software writing the command ring                Packets must be in memory before ``CMD_WPTR``
                                                 moves past them; space behind ``CMD_RPTR`` may
                                                 be reused
A write and a later read of one line on AXI      Both ports reach one coherent system cache, so
                                                 a read issued after the write's B response
                                                 returns the written data
================================================ ================================================
