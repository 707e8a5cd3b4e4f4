Registers
~~~~~~~~~

The registers sit on the APB4 slave. Every register is 32 bits wide at a dword-aligned byte
address. A transfer completes in its first access cycle (``pready`` is high there), so every
access takes two clocks. Read data and the error response are decided from the address and
write data of the setup phase. A write takes effect at the end of its access phase and only in
the bytes whose ``pstrb`` bit is set. ``pprot`` is ignored.

``pslverr`` is raised with the transfer, and the transfer has no effect, in these cases:

* the address is not in the table below, or is not dword aligned (a read returns zero),
* a write to a read-only register,
* a write to ``SHAREn`` that would make the five shares add up to more than 16.

Register map
^^^^^^^^^^^^

==================== ======= ====== ============ ===================================================
Register             Offset  Access Reset        Contents
==================== ======= ====== ============ ===================================================
ID                   0x000   RO     0x444D5442   Block identifier, "DMTB"
VERSION              0x004   RO     0x00010000   Major and minor version
CTRL                 0x008   RW     0            Enable and stop
STATUS               0x00C   RO     see below    Idle, halted and busy bits
CMD_RING_BASE_LO     0x010   RW     0            Ring base address, bits 31:6
CMD_RING_BASE_HI     0x014   RW     0            Ring base address, bits 39:32
CMD_RING_SIZE        0x018   RW     0            Ring size in bytes
CMD_WPTR             0x01C   RW     0            Write offset in bytes
CMD_RPTR             0x020   RO     0            Read offset in bytes
IRQ_STATUS           0x024   W1C    0            Pending causes, one bit per ``irq_cause_e``
IRQ_ENABLE           0x028   RW     0            Enabled causes, one bit per ``irq_cause_e``
CMD_ERROR            0x030   RO     0            First command error code
CMD_ERROR_OFFSET     0x034   RO     0            Ring offset of that error
CFG_ERROR            0x038   RO     0            First configuration error code
AXI_ERROR            0x040   RO     0            Recorded memory error, see below
AXI_ERROR_ADDR_LO    0x044   RO     0            Its byte address, bits 31:0
AXI_ERROR_ADDR_HI    0x048   RO     0            Its byte address, bits 39:32
TAG_ERROR            0x04C   RO     0            First bad return tag and the count of bad returns
SHARE0 .. SHARE4     0x050   RW     4,3,4,2,3    Switch share of client n at 0x050 + 4n
AXI_ATTR             0x064   RW     0            Cache and protection attributes of every transaction
COUNTERn             0x080   RO     0            Counter n (``counter_e``) at 0x080 + 4n, n = 0..11
==================== ======= ====== ============ ===================================================

The fields of every register but ``STATUS``, ``IRQ_STATUS``, ``IRQ_ENABLE`` and ``AXI_ERROR``
are listed below. Those four have tables of their own in the sections that follow.

==================== ====== ========== ========================================================
Register             Bits   Field      Contents
==================== ====== ========== ========================================================
ID                   31:0   VALUE      "DMTB" in ASCII
VERSION              31:16  MAJOR      Major version
VERSION              15:0   MINOR      Minor version
CTRL                 0      ENABLE     Let the command processor fetch from the ring
CTRL                 1      STOP       Stop the parser before the next packet header
CMD_RING_BASE_LO     31:6   ADDR       Ring base address bits 31:6
CMD_RING_BASE_HI     7:0    ADDR       Ring base address bits 39:32
CMD_RING_SIZE        31:6   SIZE       Ring size in bytes, bits 31:6
CMD_WPTR             31:2   OFFSET     Write offset in bytes, bits 31:2
CMD_RPTR             31:0   OFFSET     Read offset in bytes
CMD_ERROR            3:0    CODE       Code of the first command error (see the command processor)
CMD_ERROR_OFFSET     31:0   OFFSET     Ring offset of that error
CFG_ERROR            3:0    CODE       Code of the first invalid pass (see pass validation)
AXI_ERROR_ADDR_LO    31:0   ADDR       Byte address bits 31:0
AXI_ERROR_ADDR_HI    7:0    ADDR       Byte address bits 39:32
TAG_ERROR            6:0    TAG        First bad return tag
TAG_ERROR            31:16  COUNT      Bad returns since reset
SHAREn               4:0    SLOTS      Slots of client n in the switch schedule
AXI_ATTR             3:0    ARCACHE    ``arcache`` of every read
AXI_ATTR             7:4    AWCACHE    ``awcache`` of every write
AXI_ATTR             10:8   PROT       ``arprot`` and ``awprot``
COUNTERn             31:0   COUNT      Events of ``counter_e`` value n
==================== ====== ========== ========================================================

Bits not named in a register read as zero and are ignored on write, so the low bits of
``CMD_RING_BASE_LO``, ``CMD_RING_SIZE`` and ``CMD_WPTR`` always read as zero.

Control and status
^^^^^^^^^^^^^^^^^^

``CTRL.ENABLE`` lets the command processor fetch from the ring and ``CTRL.STOP`` stops its
parser before the next packet header, inside a pass or not (see the command processor section).

===== ============= ===========================================================================
Bit   STATUS field  Meaning
===== ============= ===========================================================================
0     IDLE          One when bits 13:8 are all zero
1     HALTED        The command processor has halted on a command error (``CMD_ERROR`` is not 0)
8     BUSY_CMD      Command processor has reads in flight or packets in its pipeline
9     BUSY_FRONT    Assembly, setup or binner holds work, or a started draw has vertices left
10    BUSY_LIST     List writer holds work that needs no further input: tokens or
                    primitives in its pipeline (a pass end included), records to write, a
                    flush, header dump or job push under way, a partial render waiting for
                    its reads, writes in flight, a job in its queue, or the table sweep after
                    reset. An open pass waiting for more primitives is not busy
11    BUSY_BACK     Tile scheduler, fetcher, raster, depth, interpolator, blend or resolve
                    holds work
12    BUSY_SHADER   At least one group is with the fragment shader
13    BUSY_MEMORY   The memory switch holds a request or a response is outstanding
===== ============= ===========================================================================

``STATUS.IDLE`` reads one once every busy bit is zero. After a stop request this comes once the
work already started has drained, and a pass may still be open. Software waits for it before it
resets the block alone.

Interrupts
^^^^^^^^^^

``IRQ_STATUS`` bit n is set by cause n and cleared by writing one to it. A cause that arrives in
the cycle of the clearing write keeps the bit set. ``irq_o`` is high while any bit of
``IRQ_STATUS`` and ``IRQ_ENABLE`` is set in both.

===== ==================== ===========================================================
Bit   Cause                Set when
===== ==================== ===========================================================
0     IRQ_CMD_ERROR        The command processor finds a command error
1     IRQ_CONFIG_ERROR     A pass fails validation
2     IRQ_AXI_ERROR        A read or write returns SLVERR or DECERR, or the tile fetcher
                           finds a list pointer outside its ring
3     IRQ_PARTIAL          A partial render starts in a pass with partial_irq_en set
4     IRQ_TAG_ERROR        A shaded beat returns with a tag that is not in flight
5     IRQ_PASS_DONE        The last render of a pass has been stored
6     IRQ_RING_ERROR       The list writer finds its ring unusable
===== ==================== ===========================================================

Error records
^^^^^^^^^^^^^

``CMD_ERROR`` and ``CMD_ERROR_OFFSET`` keep the first command error and ``CFG_ERROR`` the first
configuration error, until reset.

``AXI_ERROR`` records the first memory error, from an AXI response or from a list pointer outside
its ring, together with its address. It keeps it until software writes one to
``IRQ_STATUS`` bit 2. That write clears ``AXI_ERROR``, ``AXI_ERROR_ADDR_LO`` and
``AXI_ERROR_ADDR_HI`` to zero unless an error arrives in its cycle, which is then recorded.
Otherwise the next error after the write is recorded. When both kinds arrive in one cycle the
AXI response wins.

===== =============== =======================================================
Bits  AXI_ERROR field Meaning
===== =============== =======================================================
2:0   CLIENT          ``client_e`` of the request
5:4   RESP            The response (``SLVERR`` or ``DECERR``), as the fetcher
                      reports it for a pointer error
8     POINTER         One for a list pointer outside its ring
31    VALID           A record is held
===== =============== =======================================================

``TAG_ERROR`` holds the tag of the first bad return since reset and, in bits 31:16, the number of
bad returns since reset, which stops at 65535.

Switch shares and AXI attributes
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``SHAREn`` is the number of slots that client n (``client_e``) has in the switch's 16-slot
schedule. The five shares must add up to at most 16, and a write that would break this is
refused. A client with share zero is served only when no client with a share requests the same
port, so its wait has no bound (see the memory switch section).
``AXI_ATTR`` drives ``arcache``, ``awcache`` and both ``prot`` signals of every transaction.

Counters
^^^^^^^^

Counter n at 0x080 + 4n counts the events of ``counter_e`` value n. The counters are 32 bits
wide, wrap to zero, cannot be written and are cleared only by reset.

===== =================== ======================================================
n     Counter             Counts
===== =================== ======================================================
0     CNT_TRI_IN          Triangles built by primitive assembly
1     CNT_TRI_NAN         Triangles rejected for a NaN or infinite value
2     CNT_TRI_FRUSTUM     Triangles rejected outside one clip plane
3     CNT_TRI_CULLED      Triangles rejected by the cull mode
4     CNT_TRI_ZERO_AREA   Triangles rejected with zero area
5     CNT_TRI_HOMOG       Triangles that take the homogeneous path to setup
6     CNT_TRI_BINNED      Triangles that left the binner
7     CNT_BIN_HITS        Bins listed, up to four per clock
8     CNT_PARTIAL         Partial renders
9     CNT_TILES           Non-empty tiles started
10    CNT_GROUPS          Groups sent to the fragment shader
11    CNT_PASSES          Valid passes started
===== =================== ======================================================

``CNT_GROUPS`` counts each group once when the depth unit sends it to the shader, which is
when the scoreboard pulses ``group_issued_o``. Marker groups are not counted, and neither is a
group that loses all of its coverage before the shader: an early group whose every sample fails
its test, a group that hierarchical Z removes, or a late group with no sample in the depth
range. A group of a ``may_discard`` draw is late and counts when it has a sample in range. A group
whose draw tests depth or stencil may be late, depending on timing, when its block is not yet
ready for its tile (see Early and late tests in the pixel section). Any other group is early and
counts when a sample survives its test, unless an earlier group of the same tile that is or may
be late shares one of its quad locations. Such a group may be late itself, depending on timing,
and then counts when it has a sample in range. The counter is therefore exact for a pass in which
no draw has ``may_discard`` set and none tests depth or stencil, and otherwise lies between the
count with every group that may be late early and the count with every one late.

Reset
^^^^^

Reset returns every register to its reset value. While the block is in reset ``pready`` is low,
so no transfer completes. A transfer whose access phase begins in reset waits with ``pready`` low
until the internal reset has been released, two clock edges after ``rst_ni`` rises, and completes
in the first cycle after that edge with the reset values.
