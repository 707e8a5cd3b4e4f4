Command processor
~~~~~~~~~~~~~~~~~

The command processor reads packets from a ring in memory and turns them into render passes and
draws. Software writes packets into the ring and then moves ``CMD_WPTR`` past them. The processor
fetches 64-byte lines through memory client 0, parses one dword per clock and reports in
``CMD_RPTR`` how far it has got. A pass is checked once, when its ``PASS_BEGIN`` packet is parsed,
and an invalid pass is dropped as a whole.

Command ring
^^^^^^^^^^^^

The ring is set by three registers. ``CMD_RING_BASE`` is a 40-bit byte address aligned to
64 bytes and ``CMD_RING_SIZE`` is a byte count that is a multiple of 64. ``CMD_WPTR`` and
``CMD_RPTR`` are byte offsets into the ring, aligned to dwords, in the range 0 to size - 4. Both
wrap to zero at the ring size, so the dword after offset size - 4 is at offset 0. The dwords from
``CMD_RPTR`` up to but not including ``CMD_WPTR`` are valid packets. The ring is empty when the
two pointers are equal, so software can fill at most size - 4 bytes.

``CMD_RPTR`` is the offset of the first packet that has not been fully parsed. It moves past a
packet once the packet's last dword has been parsed, and software may then reuse the space
behind it. A packet must therefore fit in the ring (at most size - 4 bytes with its header),
or software could never write its end. Both pointers are zero after reset.

Base and size may only be changed while ``CTRL.ENABLE`` is zero, ``STATUS.IDLE`` reads one and
no pass is open, that is once ``CMD_RPTR`` has passed the ``PASS_END`` of the last pass begun.
Software knows where its packets are, so it can tell this from ``CMD_RPTR``. To quiesce, it sets
``CTRL.STOP``, waits for ``STATUS.IDLE`` and then clears ``CTRL.ENABLE`` if it wants to. A
packet that ``CMD_WPTR`` does not cover completely keeps the processor busy (below), so software
first moves ``CMD_WPTR`` past the end of every packet it has begun. The pointers are kept across
the change, so software normally sets ``CMD_WPTR`` to ``CMD_RPTR`` before it starts writing into
the new ring.

While ``CTRL.ENABLE`` is one and ``CTRL.STOP`` is zero, the processor fetches every line that
holds valid dwords, up to 16 lines ahead of the parser. It may fetch a line before all of its
dwords are valid. It then uses only the dwords below ``CMD_WPTR`` and reads the line again when
``CMD_WPTR`` moves on. A dword is therefore read from memory only after ``CMD_WPTR`` has moved
past it. Each read is one line at address base + (offset rounded down to 64).

Clearing ``CTRL.ENABLE`` stops new reads. Dwords that have already been fetched are still
parsed. Setting ``CTRL.STOP`` stops the parser before the next packet header, inside a pass or
not, so every packet that has been started is finished, draws included. A draw counts as started
once the parser has taken its DRAW packet whole, and the vertex port then takes every vertex the
draw declares. Reads go on until the packet under way has been fetched and then stop. A packet
that ``CMD_WPTR`` does not yet cover completely keeps the processor busy until software moves the
pointer past its end. With ``CTRL.STOP`` set, the parser at a packet boundary and every read
returned, the processor is idle and ``STATUS`` no longer shows it busy. Clearing ``CTRL.STOP``
resumes from ``CMD_RPTR``, in the open pass if the parser stopped inside one.

Packets
^^^^^^^

A packet is a header dword followed by ``length`` payload dwords.

======== ======== ================================================
Bits     Field    Description
======== ======== ================================================
31:24    opcode   ``cmd_opcode_e``
23:16    reserved Ignored
15:0     length   Number of payload dwords
======== ======== ================================================

================ ====== ============== ==============================================
Opcode           Value  Length         Payload
================ ====== ============== ==============================================
``NOP``          0x00   any            Ignored
``PASS_BEGIN``   0x01   30             ``pass_state_t`` (954 bits)
``DRAW_STATE``   0x02   14             ``draw_state_t`` (427 bits)
``DRAW``         0x03   3              ``draw_cmd_t`` (96 bits)
``PASS_END``     0x04   0              None
================ ====== ============== ==============================================

Payload dword k holds bits 32k+31 to 32k of the payload struct, and the bits above the struct in
the last dword are zero. Reserved fields are ignored. The field positions are these, with target
i of the pass at bit 250 + 176i.

========================== ========= =========================================
Field                      Bits      Notes
========================== ========= =========================================
pass.reserved              5:0
pass.partial_irq_en        6         Raise ``IRQ_PARTIAL`` on a partial render
pass.msaa4                 7         Four samples per pixel
pass.tile_size             9:8       ``tile_size_e``
pass.tile_order            11:10     ``tile_order_e``
pass.width                 24:12     Render area width in pixels
pass.height                37:25     Render area height in pixels
pass.ring_base             77:38     Byte address of the pass's list ring
pass.ring_size             109:78    Bytes
pass.depth                 249:110   ``depth_cfg_t``, below
pass.target[i]             +175:+0   ``target_cfg_t``, below
========================== ========= =========================================

========================== ========= ========================== =========
``target_cfg_t`` field     Bits      ``depth_cfg_t`` field      Bits
========================== ========= ========================== =========
reserved                   4:0       reserved                   2:0
enable                     5         enable                     3
format                     7:6       load_op                    5:4
load_op                    9:8       store_op                   7:6
store_op                   11:10     clear_depth                31:8
base                       51:12     clear_stencil              39:32
pitch                      71:52     base                       79:40
clear_color                135:72    pitch                      99:80
ms_base                    175:136   ms_base                    139:100
========================== ========= ========================== =========

``draw_state_t`` holds the front-end state in bits 135:0 and the back-end state
``be_state_t`` in bits 426:136. The front-end state is used by primitive assembly. The back-end
state goes with the draw's triangles into a state record.

========================== =============== =========================================
Field                      Bits            Notes
========================== =============== =========================================
fe.reserved                4:0
fe.front_face              5               ``front_face_e``
fe.cull_mode               7:6             ``cull_mode_e``
fe.vp_x_scale              39:8            FP32
fe.vp_x_offset             71:40           FP32
fe.vp_y_scale              103:72          FP32
fe.vp_y_offset             135:104         FP32
be.reserved                141:136
be.draw_id                 157:142
be.may_discard             158
be.depth_test              159
be.depth_write             160
be.depth_func              163:161         ``compare_e``
be.stencil_enable          164
be.stencil_front           203:165         ``stencil_face_t``
be.stencil_back            242:204         ``stencil_face_t``
be.blend[i]                272+30i:243+30i ``blend_target_t``
be.blend_constant          426:363         Four FP16 values, R in the low bits
========================== =============== =========================================

``stencil_face_t`` from its bit 0: reserved (3 bits), write_mask (8), read_mask (8), ref_value
(8), zpass_op (3), zfail_op (3), fail_op (3), func (3). ``blend_target_t`` from its bit 0:
reserved (3), write_mask (4), eq_alpha (3), dst_alpha (4), src_alpha (4), eq_rgb (3), dst_rgb
(4), src_rgb (4), enable (1).

``draw_cmd_t`` has reserved bits 28:0, restart_enable in bit 29, topology in bits 31:30,
vertex_count in bits 63:32 and restart_index in bits 95:64.

The enumerated fields take these values.

================== ================================= =============================================
Enum               Fields                            Values
================== ================================= =============================================
``topology_e``     draw topology                     ``TOPO_TRI_LIST`` 0, ``TOPO_TRI_STRIP`` 1,
                                                     ``TOPO_TRI_FAN`` 2
``cull_mode_e``    fe.cull_mode                      ``CULL_NONE`` 0, ``CULL_FRONT`` 1,
                                                     ``CULL_BACK`` 2
``front_face_e``   fe.front_face                     ``FRONT_CW`` 0, ``FRONT_CCW`` 1
``tile_size_e``    pass.tile_size                    ``TILE_32X32`` 0, ``TILE_32X16`` 1,
                                                     ``TILE_16X16`` 2
``tile_order_e``   pass.tile_order                   ``ORDER_ROW_MAJOR`` 0, ``ORDER_SERPENTINE`` 1,
                                                     ``ORDER_MORTON`` 2
``color_format_e`` target format                     ``FMT_RGBA8`` 0, ``FMT_RGB10A2`` 1,
                                                     ``FMT_RGBA16F`` 2
``load_op_e``      target and depth load_op          ``LOAD_DONT_CARE`` 0, ``LOAD_LOAD`` 1,
                                                     ``LOAD_CLEAR`` 2
``store_op_e``     target store_op                   ``STORE_NONE`` 0, ``STORE_RESOLVE`` 1,
                                                     ``STORE_SAMPLES`` 2, ``STORE_BOTH`` 3
``depth_store_e``  depth store_op                    ``DEPTH_STORE_STORE`` 0,
                                                     ``DEPTH_STORE_DISCARD`` 1
``compare_e``      be.depth_func, stencil func       ``CMP_NEVER`` 0, ``CMP_LESS`` 1,
                                                     ``CMP_EQUAL`` 2, ``CMP_LEQUAL`` 3,
                                                     ``CMP_GREATER`` 4, ``CMP_NOTEQUAL`` 5,
                                                     ``CMP_GEQUAL`` 6, ``CMP_ALWAYS`` 7
``stencil_op_e``   stencil fail_op, zfail_op,        ``SOP_KEEP`` 0, ``SOP_ZERO`` 1,
                   zpass_op                          ``SOP_REPLACE`` 2, ``SOP_INCR_SAT`` 3,
                                                     ``SOP_DECR_SAT`` 4, ``SOP_INVERT`` 5,
                                                     ``SOP_INCR_WRAP`` 6, ``SOP_DECR_WRAP`` 7
``blend_factor_e`` blend src_rgb, dst_rgb,           0 to 14 in the order of the factor table
                   src_alpha, dst_alpha              of the blend section, from ``BF_ZERO`` 0
                                                     to ``BF_SRC_ALPHA_SATURATE`` 14
``blend_eq_e``     blend eq_rgb, eq_alpha            ``BEQ_ADD`` 0, ``BEQ_SUBTRACT`` 1,
                                                     ``BEQ_REVERSE_SUBTRACT`` 2, ``BEQ_MIN`` 3,
                                                     ``BEQ_MAX`` 4
================== ================================= =============================================

A ``DRAW`` uses the front-end and back-end state of the latest ``DRAW_STATE`` before it that is
not inside an invalid pass. That state is kept from one pass to the next and is zero after reset.

Command errors
^^^^^^^^^^^^^^

A packet is checked when its header is parsed. The first rule that applies gives the error code.

===== ==================== ===== =========================================================
Order Code                 Value Case
===== ==================== ===== =========================================================
1     ``CMD_ERR_READ``     4     The read that brought the dword back had ``SLVERR`` or
                                 ``DECERR`` on either beat
2     ``CMD_ERR_OPCODE``   1     The opcode is not one of the five above
3     ``CMD_ERR_LENGTH``   2     A known opcode other than ``NOP`` with a length other
                                 than the one in the table
4     ``CMD_ERR_SEQUENCE`` 3     ``DRAW_STATE``, ``DRAW`` or ``PASS_END`` outside a pass,
                                 or ``PASS_BEGIN`` inside a pass
===== ==================== ===== =========================================================

A read error is also found on a payload dword. A pass starts at its ``PASS_BEGIN`` and ends
at its ``PASS_END`` or at a command error, whether or not the pass is valid. On the first
command error the processor records the code and the ring offset of the dword that failed (the
header for ``CMD_ERR_OPCODE``, ``CMD_ERR_LENGTH`` and ``CMD_ERR_SEQUENCE``), raises
``IRQ_CMD_ERROR`` and halts. It parses and fetches nothing more until reset, and
``CMD_RPTR`` stays at the start of the failing packet. Packets parsed before the error are
carried out normally. A command error inside a valid pass ends the pass at the failing packet,
and the draws parsed before it are rendered and stored as the pass's last job.

A ``PASS_BEGIN`` with a command error, in its header or as a read error on a payload dword,
opens no pass. It is neither validated nor counted and sends nothing down the pipeline. When a
pass is already open, the ``PASS_BEGIN`` is a sequence error and ends that pass at the failing
packet like any other command error inside a pass.

Pass validation
^^^^^^^^^^^^^^^

With Bx = ceil(width / 32) and By = ceil(height / 32), a pass is checked against the rules
below when its ``PASS_BEGIN`` is parsed. The first rule that fails gives the code, and a pass
gets at most one code.

===== ======================== ===== ==============================================================
Order Code                     Value The pass is invalid when
===== ======================== ===== ==============================================================
1     ``CFG_ERR_AREA``         1     width or height is 0 or above 4096
2     ``CFG_ERR_BIN_BANKS``    2     ceil(Bx / 2) x ceil(By / 2) > 2048
3     ``CFG_ERR_FORMAT``       5     no target is enabled, or an enabled target follows a disabled
                                     slot (the enabled targets must be slots 0 to n-1), or
                                     tile_size or tile_order is 3, or an
                                     enabled target has format 3 or load_op 3, or its base, pitch
                                     or (with msaa4) ms_base is not a multiple of 64, or the depth
                                     surface is enabled and has load_op 3, store_op above 1, or a
                                     base, pitch or (with msaa4) ms_base not a multiple of 64
4     ``CFG_ERR_TILE_BYTES``   3     samples x (sum of the enabled targets' sizes) is above 64 for
                                     32x32 tiles, 128 for 32x16 or 256 for 16x16. A target takes
                                     4 bytes in ``FMT_RGBA8`` and ``FMT_RGB10A2`` and 8 bytes in
                                     ``FMT_RGBA16F``. Samples is 4 with msaa4 and 1 otherwise
5     ``CFG_ERR_RING``         4     ring_base or ring_size is not a multiple of 64, or ring_size is
                                     below ceil(Bx x By / 8) x 64 + 192 + 64 x Bx x By
===== ======================== ===== ==============================================================

The ring limit is the bin header array, one state record, one 128-byte primitive record and one
64-byte list chunk for every bin. For example a 1920x1080 pass has 60x34 bins and needs a ring of
at least 255 x 64 + 192 + 130560 = 147072 bytes.

A valid pass pulses the pass counter and goes down the pipeline with its draws. An invalid pass
records its code in ``CFG_ERROR`` (the first one since reset is kept) and raises
``IRQ_CONFIG_ERROR``. Its draws still take exactly their vertices from the vertex port, but
nothing else of the pass has any effect. A ``DRAW_STATE`` inside an invalid pass has no effect.
No triangle is counted, nothing is written to memory and no tile is rendered. The processor then
carries on with the next packet.
