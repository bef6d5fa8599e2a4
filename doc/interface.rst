Ilchester-ECC interface specification
=====================================

Ilchester-ECC reads sectors from four NAND channels, checks and corrects
them, and writes them to host memory. Firmware places read-job descriptors
in memory rings, rings a doorbell, and later finds one completion entry per
job. This document gives everything that is visible at the ports and
registers. Where it and any other document disagree, this one decides.

Every port runs on ``i_clk`` at 600 MHz. ``i_rst_n`` is a synchronous
active-low reset of the whole block.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - clock
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_csr_awvalid`` ``o_csr_awready`` ``i_csr_awaddr``
     - AXI4-Lite
     - 1, 1, 16
     - register write address (``i_csr_awprot`` is ignored)
   * - ``i_csr_wvalid`` ``o_csr_wready`` ``i_csr_wdata`` ``i_csr_wstrb``
     - AXI4-Lite
     - 1, 1, 32, 4
     - register write data
   * - ``o_csr_bvalid`` ``i_csr_bready`` ``o_csr_bresp``
     - AXI4-Lite
     - 1, 1, 2
     - write response, always OKAY
   * - ``i_csr_arvalid`` ``o_csr_arready`` ``i_csr_araddr``
     - AXI4-Lite
     - 1, 1, 16
     - register read address
   * - ``o_csr_rvalid`` ``i_csr_rready`` ``o_csr_rdata`` ``o_csr_rresp``
     - AXI4-Lite
     - 1, 1, 32, 2
     - read data, always OKAY
   * - ``o_m_aw*``, ``o_m_w*``, ``i_m_b*``
     - AXI4
     - see below
     - write channels of the memory master
   * - ``o_m_ar*``, ``i_m_r*``
     - AXI4
     - see below
     - read channels of the memory master
   * - ``o_phy_step_valid[c]`` ``i_phy_step_ready[c]`` ``o_phy_step_op[c]`` ``o_phy_step_ce[c]`` ``o_phy_step_arg[c]``
     - PHY
     - 1, 1, 3, 3, 16 per channel
     - step port of channel c
   * - ``i_phy_rb_n[c]``
     - PHY
     - 8 per channel
     - ready/busy of the eight dies, high when ready
   * - ``i_phy_rd_valid[c]`` ``i_phy_rd_nbytes[c]`` ``i_phy_rd_data[c]``
     - PHY
     - 1, 3, 32 per channel
     - read data of channel c
   * - ``o_irq``
     - out
     - 1
     - interrupt, level, active high

The PHY ports are packed arrays indexed by channel (``[3:0]``).

AXI4 master
~~~~~~~~~~~

The master has a 32-bit address and 128-bit data. Every transfer uses ID 0,
``INCR`` bursts, size 16 bytes (``AxSIZE`` = 4), and at most 16 beats. No
burst crosses a 4 KiB boundary. ``AxCACHE``, ``AxPROT``, ``AxLOCK`` and
``AxQOS`` are driven to zero and are not listed.

.. list-table::
   :header-rows: 1

   * - Channel
     - Signals
   * - AW
     - ``o_m_awvalid`` ``i_m_awready`` ``o_m_awid[3:0]`` ``o_m_awaddr[31:0]`` ``o_m_awlen[7:0]`` ``o_m_awsize[2:0]`` ``o_m_awburst[1:0]``
   * - W
     - ``o_m_wvalid`` ``i_m_wready`` ``o_m_wdata[127:0]`` ``o_m_wstrb[15:0]`` ``o_m_wlast``
   * - B
     - ``i_m_bvalid`` ``o_m_bready`` ``i_m_bid[3:0]`` ``i_m_bresp[1:0]``
   * - AR
     - ``o_m_arvalid`` ``i_m_arready`` ``o_m_arid[3:0]`` ``o_m_araddr[31:0]`` ``o_m_arlen[7:0]`` ``o_m_arsize[2:0]`` ``o_m_arburst[1:0]``
   * - R
     - ``i_m_rvalid`` ``o_m_rready`` ``i_m_rid[3:0]`` ``i_m_rdata[127:0]`` ``i_m_rresp[1:0]`` ``i_m_rlast``

Reads are descriptor and segment-list fetches. Writes are host data,
metadata and completion entries. A write burst never starts its W beats
before its AW handshake, and W beats follow AW order. At most 16 write
bursts are outstanding. A response of SLVERR or DECERR is an error.
Byte lanes are little-endian: byte ``k`` of a beat is ``wdata[8k+7:8k]``, at
address ``(awaddr & ~15) + k``.

Reset
~~~~~

While ``i_rst_n`` is low and in the cycle it is sampled low, every output
valid (``o_csr_bvalid``, ``o_csr_rvalid``, ``o_m_awvalid``, ``o_m_wvalid``,
``o_m_arvalid``, ``o_phy_step_valid``) is low and every ready
(``o_csr_awready``, ``o_csr_wready``, ``o_csr_arready``, ``o_m_bready``,
``o_m_rready``) is low, and ``o_irq`` is low. A register access presented in
the first cycle after reset is accepted and served normally.

A reset drops every job in flight without a completion. Every register
returns to its reset value, so queues are disabled and rings are empty. The
AXI fabric, the memory and the PHYs must be reset with the block, because
responses to requests issued before the reset are not expected.

A channel reset (``CHAN_RESET``) holds one channel's sequencer and buffer
fill port in reset. Its step port issues nothing and its read data is ignored.
A sector whose last byte had already arrived is still checked and then
discarded, so every sector that entered the buffer ends exactly once. Every job with a sector not yet finished on that channel
completes with ``CHANNEL_RESET``. Sectors of such a job that were already
written stay written. When the bit is cleared, the sequencer runs the die
reset program on every die of the channel, waits for ready, and then takes
jobs again.

Registers
---------

Registers are 32 bits wide at 4-byte aligned addresses in a 64 KiB space.
Writes honour ``WSTRB``. Reads of undefined addresses return zero, writes to
them are ignored, and both answer OKAY. A write and a read presented in the
same cycle are both served, and their order is free. A hardware event that
sets a W1C bit in the same cycle as software clears it leaves the bit set.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x494C4301
     - block identifier and version
   * - 0x0004
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [7:0] completion posted on queue q, [15:8] error on queue q, [19:16] mailbox slot m ready
   * - 0x0008
     - ``IRQ_MASK``
     - RW
     - 0
     - [19:0] enables for the bits of ``IRQ_STATUS``
   * - 0x000C
     - ``ERR_STATUS``
     - W1C
     - 0
     - [7:0] queue halted by a descriptor fetch error, [15:8] queue halted by a completion write error, [16] a mailbox cap write was ignored
   * - 0x0010
     - ``DIE_TIMEOUT``
     - RW
     - 0x000F_FFFF
     - [31:0] cycles a die may stay busy in one wait
   * - 0x0014
     - ``DIE_RCV_CAP``
     - RW
     - 8
     - [4:0] slots in recovery per die before its data-out stops (0 means no limit)
   * - 0x0018
     - ``CHASE_SHARE``
     - RW
     - 4
     - [4:0] background share of the Chien engines in sixteenths, 0 turns Chase off, values over 16 act as 16
   * - 0x001C
     - ``MBX_TIMEOUT``
     - RW
     - 0x0010_0000
     - [31:0] cycles a mailbox slot waits for firmware once it is ready
   * - 0x0020
     - ``CHAN_RESET``
     - RW
     - 0
     - [3:0] hold channel c in reset while set
   * - 0x0024
     - ``UCODE_ENTRY``
     - RW
     - 0
     - [6:0] array read, [14:8] data-out, [22:16] set offset, [30:24] die reset
   * - 0x0028
     - ``CHAN_STATUS``
     - RO
     - 0
     - [3:0] channel c runs a program or has a die waiting in ``WAIT_RDY`` (the bit falls when the last program ends, which can be while its last ``DOUT`` step still waits at the port and its data streams), [11:8] channel c is running its die reset pass
   * - 0x002C
     - ``XOR_SHARE``
     - RW
     - 1
     - [4:0] share of a die's time and of a channel's bus that member reads of an XOR rebuild may take while other work waits, in sixteenths, 0 turns the rebuild off, values over 16 act as 16
   * - 0x0030 + 4 k
     - ``XOR_GROUP[k]``
     - RW
     - 0
     - [31:0] die mask of XOR group k (0 to 3), bit 8 c + d for die d of channel c
   * - 0x0040
     - ``XOR_STATUS``
     - RO
     - 0
     - [0] ``BUSY``, a rebuild is in flight, [3:1] its queue, [8:4] its target die 8 c + d, [15:12] its rebuild number, [19:16] ``LAST``, how the last rebuild ended
   * - 0x0044
     - ``RSV_CAP``
     - RW
     - 8
     - [3:0] reserved buffer slots of each channel that one queue may hold; a write of 0 stores 1 and a write above 11 stores 11

Queue registers
~~~~~~~~~~~~~~~

Queue q (0 to 7) has a block at 0x0100 + 0x40 q.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``SQ_BASE``
     - RW
     - 0
     - [31:5] submission ring base, 32-byte aligned, [4:0] read as zero
   * - 0x04
     - ``SQ_SIZE``
     - RW
     - 2
     - [10:0] entries, 2 to 1,024
   * - 0x08
     - ``SQ_TAIL``
     - RW
     - 0
     - [9:0] doorbell, index of the next free entry
   * - 0x0C
     - ``SQ_HEAD``
     - RO
     - 0
     - [9:0] index of the next descriptor to fetch
   * - 0x10
     - ``CQ_BASE``
     - RW
     - 0
     - [31:5] completion ring base, 32-byte aligned
   * - 0x14
     - ``CQ_SIZE``
     - RW
     - 2
     - [10:0] entries, 2 to 1,024
   * - 0x18
     - ``CQ_HEAD``
     - RW
     - 0
     - [9:0] doorbell, index of the next entry software will read
   * - 0x1C
     - ``CQ_TAIL``
     - RO
     - 0
     - [9:0] index after the last completion whose write has its response
   * - 0x20
     - ``Q_CTRL``
     - RW
     - 0
     - [0] ``ENABLE``, [1] ``ABORT`` (write 1 to abort, reads 0)
   * - 0x24
     - ``Q_STATE``
     - RO
     - 0
     - [1:0] 0 ``DISABLED``, 1 ``ACTIVE``, 2 ``ABORTING``, 3 ``HALTED``
   * - 0x28
     - ``WEIGHT``
     - RW
     - 1
     - [7:0] WDRR weight, for job admission and decoder grants (0 acts as 1)
   * - 0x2C
     - ``OUT_LIMIT``
     - RW
     - 8
     - [6:0] jobs of this queue in the job table at once (0 stops admission)
   * - 0x30
     - ``SHARED_CAP``
     - RW
     - 12
     - [5:0] shared buffer slots this queue may hold
   * - 0x34
     - ``SOFT_CAP``
     - RW
     - 1
     - [2:0] shared soft slots this queue may hold
   * - 0x38
     - ``MBX_CAP``
     - RW
     - 0
     - [2:0] mailbox slots this queue may hold
   * - 0x3C
     - ``XOR_COUNT``
     - RO
     - 0
     - [15:0] rebuilds of this queue that passed their check, [31:16] rebuilds of this queue that ended otherwise, each wrapping at 65,536

``SQ_BASE``, ``SQ_SIZE``, ``CQ_BASE`` and ``CQ_SIZE`` can be written only
while the queue is ``DISABLED``. Other writes to them are ignored. A size
below 2 acts as 2 and a size above 1,024 acts as 1,024, and the register
stores and reads back the size it acts as (a write of 0 reads 2, and one of
2,047 reads 1,024). Setting ``ENABLE``
from 0 to 1 clears ``SQ_HEAD``, ``SQ_TAIL``, ``CQ_HEAD``, ``CQ_TAIL`` and
the internal completion issue index, sets the phase to 1, and moves the
queue to ``ACTIVE``. A doorbell value at or above the ring size is ignored.
Clearing ``ENABLE`` stops the fetch of new descriptors. Jobs already fetched
run to completion, and the queue is ``DISABLED`` once none is left.

Writing ``ABORT`` in ``ACTIVE`` or ``HALTED`` moves the queue to
``ABORTING``. Fetch and admission stop. Jobs that have not started on a die
complete at once with ``ABORTED``. Sectors of the queue that are in the
buffer are discarded without a host write. Writes already issued drain. Every
open job of the queue completes ``ABORTED``. When none is left the queue is
``DISABLED`` and ``ENABLE`` reads 0. An abort touches no other queue. A
write with ``ABORT`` set acts the same whether it writes ``ENABLE`` as 0 or
1. It clears ``ENABLE``, and its ``ENABLE`` bit never starts the queue.

A queue is ``HALTED`` after a descriptor fetch error or a completion write
error. It fetches nothing more, its jobs in flight complete, and
``IRQ_STATUS`` bit 8 + q is set. Clearing ``ENABLE`` moves it to
``DISABLED`` once its jobs are done.

The sum of the ``MBX_CAP`` fields must stay at most four. A write that would
take it past four is ignored and sets ``ERR_STATUS`` bit 16.

Mode table
~~~~~~~~~~

Each queue has one mode word per page type (0 to 3), at 0x0400 + 0x10 q +
4 p. A descriptor is checked against the mode word of its queue and page
type as it stands in the cycle before admission, and its job copies that same
word, so a later write affects only later jobs.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [0]
     - ``SECT_1K``
     - 0 for 512-byte sectors, 1 for 1,024-byte sectors
   * - [3:1]
     - ``TSEL``
     - t = 8, 16, 24, 40, 60, 72 for 0 to 5; 6 and 7 act as 5
   * - [5:4]
     - ``KIND``
     - 0 normal read, 1 scrub (detect only), 2 metadata only, 3 acts as 0
   * - [6]
     - ``SOFT5``
     - 0 for three soft reads, 1 for five
   * - [9:7]
     - ``CHASE_L``
     - least reliable bits for Chase, 0 to 6; 7 acts as 6
   * - [13:10]
     - ``RETRIES``
     - retry-table rows to try, 0 to 15
   * - [17:14]
     - ``SOFT_BASE``
     - first retry-table row of the soft reads
   * - [18]
     - ``MBX_EN``
     - hand sectors that soft decoding fails to the mailbox
   * - [19]
     - ``XOR_EN``
     - rebuild sectors that every other step fails from their XOR group

Every mode word resets to 0, which is 512-byte sectors at t = 8, normal
reads, no retry and no soft reads.

Retry table
~~~~~~~~~~~

Page type p has 16 rows at 0x0600 + 0x40 p + 4 r. A row holds four offset
bytes, ``OFS0`` in [7:0] to ``OFS3`` in [31:24], which the set-offset
program sends to the die. Row 0 is the default read level and is used for
every normal read. All rows reset to 0.

Microcode store
~~~~~~~~~~~~~~~

128 words at 0x0800 + 4 i. They reset to zero, which is ``END``. Reads
return what was written. A write while a channel is running a program takes
effect at once, so firmware writes programs only while every queue is
disabled and ``CHAN_STATUS`` is zero.

Mailbox registers
~~~~~~~~~~~~~~~~~

Mailbox slot m (0 to 3) has an 8 KiB window at 0x8000 + 0x2000 m. Its
registers take a write only when all four ``WSTRB`` bits are set, and other
writes to them are ignored.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``MB_STATUS``
     - RO
     - 0
     - [1:0] state: 0 ``FREE``, 1 ``FILL``, 2 ``READY``, 3 ``APPLYING``; [15:8] ``GEN``
   * - 0x004
     - ``MB_SELECT``
     - RW
     - 0
     - [7:0] generation that data accesses are meant for
   * - 0x008
     - ``MB_CMD``
     - WO
     - 0
     - [7:0] ``GEN``, [15:8] ``COUNT`` of positions, [16] ``APPLY``, [17] ``RELEASE``
   * - 0x00C
     - ``MB_ERR``
     - W1C
     - 0
     - [0] command rejected, [1] data access rejected, [2] apply list rejected
   * - 0x010
     - ``MB_TAG``
     - RO
     - 0
     - [15:0] descriptor ``TAG`` of the sector's job, [26:24] queue
   * - 0x014
     - ``MB_ADDR``
     - RO
     - 0
     - [4:0] sector of the page, [9:8] channel, [14:12] die, [17:16] page type
   * - 0x018
     - ``MB_ROW``
     - RO
     - 0
     - [23:0] row of the page
   * - 0x01C
     - ``MB_LOC``
     - RO
     - 0
     - [6:0] locator degree (127 when above 72), [7] degree above t, [14:8] t, [16] ``SECT_1K``, [19:17] N
   * - 0x100 + 4 j
     - ``MB_SYND``
     - RO
     - 0
     - [13:0] S_(2j+1), for j = 0 to 71
   * - 0x280 + 4 j
     - ``MB_LAMBDA``
     - RO
     - 0
     - [13:0] locator coefficient of x^j, for j = 0 to 72
   * - 0x400 + 4 i
     - ``MB_POS``
     - RW
     - 0
     - [13:0] error position i, for i = 0 to 127
   * - 0x1000 + 32 k + 4 j
     - ``MB_REL``
     - RO
     - 0
     - reliability classes of stream bits 80 k + 16 j + b for b = 0 to 15, class of bit b in [2b+1:2b], for k = 0 to 114 and j = 0 to 4

``MB_SYND``, ``MB_LAMBDA``, ``MB_POS``, ``MB_REL``, ``MB_TAG``, ``MB_ADDR``,
``MB_ROW`` and ``MB_LOC`` are data registers. Stream bit s is the s-th
codeword bit in flash order, that is codeword bit n - 1 - s. A data access is served only
while the slot is ``READY`` or ``APPLYING`` and ``MB_SELECT`` equals the
slot's ``GEN``, and a write only while it is ``READY``. Any other data read
returns zero, any other data write is ignored, and both set ``MB_ERR`` bit
1. Data registers outside the ranges above read zero without a flag.
``MB_SYND`` entries from j = t on, and ``MB_REL`` bits of stream bits at or
above n, read zero. ``MB_POS`` reads return what was written for the slot's
current sector, and zero for entries not written since the slot was
granted.

Sector layout on flash
----------------------

A page holds up to 32 sectors. A sector is stored as data, BCH parity, and
metadata, with no gap.

.. list-table::
   :header-rows: 1

   * - Field
     - Bytes
     - Notes
   * - data
     - S = 512 or 1,024
     - scrambled before encoding
   * - parity
     - P = 14t/8 (14, 28, 42, 70, 105, 126)
     - stored inverted
   * - metadata word 0
     - 8
     - little-endian 64-bit word
   * - check 0
     - 1
     - SEC-DED check byte of word 0, stored inverted
   * - metadata word 1
     - 8
     - little-endian 64-bit word
   * - check 1
     - 1
     - SEC-DED check byte of word 1, stored inverted

A sector takes L = S + P + 18 bytes, and sector k of a page starts at column
k L. A page holds 32 sectors of 512 bytes or 16 of 1,024 bytes. The parity and
check bytes are inverted on flash so that a page that reads as all zeros is
not a valid codeword. The block inverts them back as they arrive, before any
syndrome, buffer or soft use. Every statement below about parity and check
bits is about the uninverted values.

BCH code
~~~~~~~~

The field is GF(2^14) with p(x) = x^14 + x^10 + x^6 + x + 1 (0x4443), and
alpha is a root of p(x). The generator g(x) for t is the least common
multiple of the minimal polynomials of alpha, alpha^3, ..., alpha^(2t-1). Its
degree is 14 t for every t except 72, where it is 1,001, because alpha^129
lies in GF(2^7) and its minimal polynomial has degree 7.

The parity field always has 14 t bits. With d(x) the data polynomial, the
codeword is c(x) = x^(14t) d(x) + (x^(14t) d(x) mod g(x)), of length
n = 8 S + 14 t. At t = 72 the top 7 bits of the parity field are therefore
zero.

Bit i of the codeword is the coefficient of x^i. Bytes are taken in flash
order and each byte from bit 7 down to bit 0, so bit 7 of data byte 0 is
x^(n-1) and bit 0 of the last parity byte is x^0.

The syndromes are S_j = c(alpha^j) for odd j from 1 to 143. S_j is an element
of GF(2^14) written in the polynomial basis, bit k the coefficient of
alpha^k. A sector is clean when S_1, S_3, ..., S_(2t-1) are all zero.

Decoding finds the error locator with Berlekamp-Massey from the 2t
syndromes (even ones by squaring) and its roots by a Chien search over the n
positions. An error at codeword bit i shows as the root alpha^(-i). The
decode fails, and nothing is changed, when the locator degree exceeds t or
when the number of roots found within the n positions differs from the
degree. A successful decode flips the bits found and is accepted only when
S_1, S_3, ..., S_(2t-1) of the corrected word are all zero. The locator degree
is the length of the Berlekamp-Massey register. Errors in the top 7 parity bits
at t = 72 are positions of the code like any other.

Metadata SEC-DED
~~~~~~~~~~~~~~~~

Each metadata word d[63:0] has a check byte c[7:0]. Number the data bits by
the 7-bit codes that are not powers of two, in increasing order: d[0] has
code 3, d[1] code 5, d[2] code 6, d[3] code 7, d[4] code 9, and so on, up to
d[63] with code 71. Check bit c[i] for i from 0 to 6 is the XOR of every data
bit whose code has bit i set. c[7] is the XOR of all 64 data bits and
c[6:0].

On a read, s is c[6:0] recomputed XOR c[6:0] read, and e is the XOR of all 72
bits read. s = 0 and e = 0 is clean. e = 1 is a single error: at the data bit
whose code is s, or in the check bits when s is zero or a power of two; a data
bit is corrected. s not zero and e = 0 is a double error: the word is passed on
unchanged and the sector's bit in the completion's ``META_DBL`` bitmap is set.
e = 1 with an s that names no bit (not zero, not a power of two and no data
code) shows three or more errors, and is reported like a double error.
Metadata never fails a sector and BCH never touches it.

Scrambler
~~~~~~~~~

Data bytes are scrambled with a 32-bit Galois LFSR of x^32 + x^22 + x^2 + x +
1. One step is ``out = s[31]; s = (s << 1) ^ (out ? 0x0040_0007 : 0)``. The
seed of sector k of row r (a 24-bit row, k the sector index within the page)
is ``{r[23:0], 3'b000, k[4:0]} ^ 0x9E37_79B9``, which is never zero. Step j of the sequence, from j = 0, gives the bit that is XORed
into data bit j, where bit j is bit 7 - (j mod 8) of data byte j/8. Parity and
metadata are not scrambled. The block writes the descrambled data to the host.

Descriptors
-----------

Each queue has a submission ring of 32-byte descriptors at ``SQ_BASE`` + 32 i
and a completion ring of 32-byte entries at ``CQ_BASE`` + 32 i. The rings are
empty when head equals tail. Software writes descriptors, then the new tail
to ``SQ_TAIL``. A submission ring holds at most ``SQ_SIZE`` - 1 descriptors.

Descriptors are fetched in ring order, one at a time per queue, and admitted
in that order. Queues are fetched round-robin.

.. list-table::
   :header-rows: 1

   * - Dword
     - Bits
     - Field
   * - 0
     - [15:0]
     - ``TAG``, returned in the completion
   * - 0
     - [17:16]
     - ``CHANNEL``
   * - 0
     - [20:18]
     - ``DIE`` within the channel
   * - 0
     - [22:21]
     - ``PTYPE``, page type, which selects the mode word and the retry rows
   * - 1
     - [23:0]
     - ``ROW``, the page address
   * - 2
     - [4:0]
     - ``FIRST``, first sector in the page
   * - 2
     - [13:8]
     - ``COUNT``, sectors, 1 to 32
   * - 2
     - [20:16]
     - ``SEGS``, host segments, 1 to 16
   * - 2
     - [24]
     - ``META_EN``, write each sector's metadata to ``META_ADDR``
   * - 3
     - [31:0]
     - ``SEG_ADDR``, segment list address, 8-byte aligned
   * - 4
     - [31:0]
     - ``META_ADDR``, 16-byte aligned
   * - 5 to 7
     - 
     - reserved, ignored

A segment list holds ``SEGS`` entries of 8 bytes: the host address in dword
0 and the length in bytes in dword 1 [23:0]. The job's data is COUNT x S
bytes, with sector ``FIRST`` + i at job offset i S, laid into the segments in
list order. Bytes of the segments past the job's data are not written.
Where segments of one job overlap, the host keeps the bytes written last. A
sector's bytes are written in list order, so a later segment's bytes stay,
and sectors are written as they finish, so between sectors the outcome is
free.

A descriptor fails its checks and completes with ``DESC_ERROR``, without any
NAND operation, when:

* ``COUNT`` is 0 or above 32, or ``FIRST`` + ``COUNT`` exceeds the sectors of
  a page for the mode;
* ``SEGS`` is 0 or above 16, or ``SEG_ADDR`` is not 8-byte aligned (not
  checked for a metadata-only mode);
* ``META_EN`` is set and ``META_ADDR`` is not 16-byte aligned, or the mode is
  metadata-only and ``META_EN`` is clear;
* a segment has length 0, or the segment lengths add up to less than
  ``COUNT`` x S.

The last rule is checked when the segment list has arrived.

When ``META_EN`` is set, the two corrected metadata words of sector ``FIRST``
+ i are written as 16 bytes (word 0 in the low 8 bytes) at ``META_ADDR`` +
16 i.

Completions
-----------

A job gets exactly one completion entry, written after every data and
metadata write of the job has its response. Entries are written to
``CQ_BASE`` + 32 i for consecutive i, wrapping at ``CQ_SIZE``. An entry is
written only while the ring has room, that is while the next index is not
``CQ_HEAD``, and a full ring holds back only that queue. ``CQ_TAIL`` moves
past an entry, and ``IRQ_STATUS`` bit q is set, when its write response
arrives. Entries of one queue are written in the order their jobs finish,
which need not be ring order of their descriptors.

.. list-table::
   :header-rows: 1

   * - Dword
     - Bits
     - Field
   * - 0
     - [15:0]
     - ``TAG``
   * - 0
     - [19:16]
     - ``STATUS``
   * - 0
     - [20]
     - ``PHASE``, 1 on the first pass through the ring, inverted on each wrap
   * - 1
     - [9:0]
     - ``SQ_INDEX``, ring index of the descriptor
   * - 1
     - [29:24]
     - ``COUNT`` from the descriptor
   * - 2
     - [31:0]
     - ``FAIL``, bit i set when sector ``FIRST`` + i was not delivered
   * - 3
     - [31:0]
     - ``META_DBL``, bit i set for a double metadata error in sector ``FIRST`` + i
   * - 4
     - [15:0]
     - ``BITS``, BCH bit errors corrected or, for scrub, found, over the job (metadata corrections are not counted, and a corrected sector whose host write had an error response still counts here and in ``MAX_BITS``; whether a sector discarded by an abort or a channel reset counts is free)
   * - 4
     - [23:16]
     - ``MAX_BITS``, the largest count in one sector
   * - 5
     - [31:0]
     - ``RECOVERED``, bit i set when sector ``FIRST`` + i needed more than hard decode
   * - 6
     - [31:0]
     - ``REBUILT``, bit i set when sector ``FIRST`` + i was delivered by an XOR rebuild
   * - 7
     - 
     - zero

Unused fields are zero. A ``FETCH_ERROR`` entry has ``TAG`` 0 and the
``SQ_INDEX`` of the descriptor that could not be read.

Status codes
~~~~~~~~~~~~

The job's status is the highest-precedence status of any of its events.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Cause
   * - 0
     - ``OK``
     - every sector delivered
   * - 1
     - ``UNCORRECTABLE``
     - a sector could not be corrected
   * - 2
     - ``MBX_TIMEOUT``
     - a sector's mailbox slot timed out
   * - 3
     - ``NAND_TIMEOUT``
     - the die stayed busy past ``DIE_TIMEOUT``
   * - 4
     - ``AXI_ERROR``
     - a write of the job had an error response, or its segment list read did
   * - 5
     - ``CHANNEL_RESET``
     - the job was on a channel that was reset
   * - 6
     - ``ABORTED``
     - the queue was aborted
   * - 7
     - ``FETCH_ERROR``
     - the descriptor read had an error response
   * - 8
     - ``DESC_ERROR``
     - the descriptor failed its checks

Precedence is by code: a higher code wins. A sector with a write error is
marked in ``FAIL``. The other sectors of an ``AXI_ERROR`` job are still read
and written. A segment list read error completes the job with ``AXI_ERROR``
and ``FAIL`` all ones for its sectors, without a NAND operation.

A descriptor read error writes a ``FETCH_ERROR`` completion and halts the
queue. A completion write error halts the queue, sets ``ERR_STATUS`` bit 8 +
q and ``IRQ_STATUS`` bit 8 + q, and does not move ``CQ_TAIL``.

Interrupt
~~~~~~~~~

``o_irq`` is high while any bit of ``IRQ_STATUS`` AND ``IRQ_MASK`` is set.

Read modes
----------

A normal read delivers each sector that is clean or corrected. A sector
that cannot be corrected is not written, and its ``FAIL`` bit is set. A scrub
read decodes each sector without correcting and writes nothing to the host
(not even metadata). It counts bit errors into ``BITS`` and ``MAX_BITS``. Its
sectors that cannot be decoded are marked in ``FAIL`` and the job is
``UNCORRECTABLE``.

A metadata-only read, for mount scans, fetches only the 18 metadata bytes of
each sector and runs no BCH. For each sector the data-out program runs with
the column at k L + S + P, and its ``DOUT`` step sends the 18 bytes of that
sector alone. The corrected words are written to ``META_ADDR`` + 16 i, a
double error sets the sector's ``META_DBL`` bit, and ``BITS`` stays zero. No
segment list is read for such a job, and ``SEGS`` and ``SEG_ADDR`` are not
checked, but ``META_EN`` must be set.

Recovery
--------

A sector of a normal read goes through these steps in order and skips the
steps its mode disables: fast path (zero syndromes), hard decode, retry
through the table, soft reads, Chase, mailbox, XOR rebuild, uncorrectable. Scrub and
metadata-only reads never enter recovery. A sector keeps its buffer slot
from its first read until it is written or ends.

Each step is taken at most once, and the retry rows in rising order, so the
time a sector spends in recovery is bounded. Take a sector alone in
recovery, and let every unit around the recovery controller answer it within
K cycles of being asked (all N reads of a soft read set, and for the mailbox
firmware's answer or ``MBX_TIMEOUT``). The sector passes at most 3 places in
the fast path, 4 in hard decode, 9 in each retry row, 16 in the soft reads
and Chase and 18 in the mailbox, a place being a waiting list, a responder
or a stage of the controller, and it leaves each place within P = 2K + 7
cycles. It therefore ends, or is queued for the writer, within (41 + 9R) P
cycles of its first result, with R = ``RETRIES``. Sectors ahead of it in the
same list, on Chase or in the mailbox add to this. A sector that joins a
rebuild wait list instead of ending is bounded further by the rebuild's own
bound below.

Retry
~~~~~

When hard decode fails and ``RETRIES`` = R is above zero, the sector is read
again at retry rows 1, 2, ..., R of its job's page type, one read per row.
Each retry read is a full read of that one sector into the same slot: the
sequencer runs the set-offset program when the die's offset record differs
from the row, then the array-read program for the sector's page, then the
data-out program for that sector alone. The read goes through the fast path
and hard decode like a first read. The first row whose read is clean or
decodes delivers the sector. The die returns to its row-0 offsets through the
set-offset program before its next normal read.

Soft reads
~~~~~~~~~~

When every retry row has failed (or R is zero) and ``SOFT_BASE`` is not zero,
the sector takes a soft slot and is read N times (N = 3, or 5 with
``SOFT5``), at rows ``SOFT_BASE`` + i for i = 0 to N - 1, modulo 16. The last
read is the centre read. For every codeword bit (data and parity, metadata
excluded) the soft store counts the reads in which the bit was 1, after
parity is inverted back. Count c gives the reliability r = ``|2c - N|``, which is
odd. The centre read alone fills the slot, the syndrome store and the
metadata, and goes through the fast path and hard decode. If that succeeds
the sector is delivered.

During the centre read the least reliable positions are chosen: the six
positions of smallest r, and among equal r the one earlier in flash order
(the higher codeword bit index) first. Chase uses the first L of them.

Chase
~~~~~

When the centre read fails hard decode, ``CHASE_L`` = L is above zero and
``CHASE_SHARE`` is above zero, Chase runs on the centre read's syndromes.
Pattern k, for k = 1 to 2^L - 1, flips least reliable position b for every
set bit b of g = k XOR (k >> 1). Each pattern's syndromes are those of the
centre read plus the parity-check columns of its flipped positions. A
pattern succeeds when its locator degree is at most t and its Chien search
finds exactly that many roots. Its distance is the sum of r over the
positions that differ between the centre read and the pattern's corrected
word, that is the flipped positions and the roots, with a position in both
counted in neither. The successful pattern with the smallest distance wins,
and a tie goes to the smaller k. The winner's positions are flipped in the
slot and the syndromes are recomputed. The sector is delivered only if all of
S_1 to S_(2t-1) are zero. Otherwise, or when no pattern succeeds, the sector
goes on to the mailbox or ends ``UNCORRECTABLE``. Chase never writes the
syndrome store. It works on one sector at a time and takes sectors from the
queues round-robin.

The recovery controller registers ``CHASE_SHARE`` and decides on Chase in the
cycle after it takes the centre read's hard-decode result from the pool. A
write of ``CHASE_SHARE`` therefore takes effect for this decision from the
cycle after the first cycle in which the register holds the written value,
and the decision follows the value held in the cycle the result was taken.

Mailbox
~~~~~~~

The mailbox hands a sector that the block could not correct to firmware,
which may find the errors by other means and send their positions back. It
has four slots. A sector of a normal read goes to the mailbox when its
centre read has failed hard decode and Chase (or Chase did not run), its
mode has ``MBX_EN`` and ``SOFT_BASE`` is not zero. Otherwise the sector
ends ``UNCORRECTABLE`` there.

The sector first gives back its soft slot and waits for a mailbox slot in
its queue's mailbox list, in order. A queue may hold at most ``MBX_CAP``
mailbox slots. Free slots are granted round-robin over the queues that
have a waiting sector and are under their cap, the lowest free slot first.
A sector at the head of a queue whose ``MBX_CAP`` is zero ends
``UNCORRECTABLE``. A grant adds one to the slot's ``GEN`` (8 bits,
wrapping) and moves the slot to ``FILL``.

In ``FILL`` the sector repeats its soft reads to fill the slot's
reliability map: it takes a soft slot under the rules of the soft reads and
is read N times at the same rows, the last read again the centre read. If
that centre read is clean the sector is delivered and the slot returns to
``FREE``. Otherwise the block copies into the slot, for every stream bit of
the codeword, the class (r - 1) / 2 of its reliability r (0 least reliable,
2 at most), releases the soft slot, and runs one Berlekamp-Massey decode of
the centre read at foreground class for the queue. The slot receives
S_1, S_3, ..., S_(2t-1) of the centre read, the locator coefficients as
the decoder leaves them (not normalised, Λ_0 not zero) and its degree L.
When L is at most t, the ``MB_LAMBDA`` entries above L read zero and
Λ_0 S_j + Λ_1 S_(j-1) + ... + Λ_L S_(j-L) = 0 for j = L + 1 to 2t, with
the even syndromes taken as squares. The slot then
becomes ``READY``, sets ``IRQ_STATUS`` bit 16 + m and starts its timer.
Nothing of the sector is corrected until firmware answers.

Firmware finds the slot through the interrupt or ``MB_STATUS``, writes the
slot's ``GEN`` to ``MB_SELECT``, reads the data registers, writes up to 128
positions to ``MB_POS`` and then writes ``MB_CMD``:

* ``APPLY`` with ``COUNT`` from 1 to 128: the slot moves to ``APPLYING``
  and its timer stops. Positions 0 to ``COUNT`` - 1 are flipped in the
  buffer slot, as codeword bit indexes (x^pos), and S_1 to S_(2t-1) are
  recomputed. The sector is delivered if they are all zero and otherwise
  ends ``UNCORRECTABLE``. A position that appears twice is flipped twice.
* ``RELEASE``, or ``APPLY`` with ``COUNT`` 0: the sector ends
  ``UNCORRECTABLE`` at once.

A command is rejected, and ``MB_ERR`` bit 0 set, when the slot is not
``READY``, when ``GEN`` differs from the slot's ``GEN``, or when the slot
times out in the cycle the command reaches it. An ``APPLY`` whose ``COUNT``
is above 128 or whose list holds a position at or above n is rejected with
``MB_ERR`` bit 2 set but not bit 0, and the slot stays ``READY`` with its
timer running. A command with neither bit set does nothing.

A ``READY`` slot times out in its ``MBX_TIMEOUT``-th cycle in ``READY``
(the first one when ``MBX_TIMEOUT`` is 0 or 1), and its sector ends
``MBX_TIMEOUT``. The register is read live, so a value lowered below a
slot's time in ``READY`` times that slot out at once. At the ports, let R be the first cycle in which
``o_irq`` is high for the slot's ready bit (its mask bit set and no other
bit pending). The timeout falls in cycle R + ``MBX_TIMEOUT`` - 2. An
``MB_CMD`` write whose later address or data handshake is in cycle h, with
``BREADY`` high, reaches the slot in cycle h + 1, so an ``APPLY`` with h + 1
at or after the timeout cycle is rejected.

Every way out of the mailbox returns the slot to ``FREE``. The ready bit
in ``IRQ_STATUS`` stays set until firmware clears it.

Cross-die XOR rebuild
~~~~~~~~~~~~~~~~~~~~~

Firmware may write a stripe across the dies of an XOR group: the same row of
every die of the group holds a page, and one of those pages holds the XOR of
the others' sectors before the parity and check bytes are inverted
(scrambled data, parity and the metadata words with their check bytes). That
XOR is itself a codeword, and it is written to flash as any other sector,
with its parity and check bytes inverted. BCH and the metadata code are
linear and the scrambler seed depends only on the row and the sector index,
so the XOR of the other members' corrected sectors is the failed sector as it
was written, for a group of any size. The block needs to know neither which
member holds the XOR page nor the order of the others. A member page written
in a mode other than the target's job mode fails its member decode or the
check.

Groups
^^^^^^

A die belongs to the lowest group k whose ``XOR_GROUP[k]`` has its bit, and
to no group when no mask has it. The dies of group k are therefore the bits
of ``XOR_GROUP[k]`` that no lower group has. A group of G dies needs G of
at least 2. The target is the die of the failed sector, and its members are
the other G - 1 dies of its group. Member reads use the target's row, page
type, sector index and job mode.

Joining
^^^^^^^

A sector of a normal read that would end ``UNCORRECTABLE`` in recovery
(whichever step it failed last) instead joins its queue's rebuild wait list
when all of the following hold in the cycle of that decision:

* its job's mode has ``XOR_EN``,
* its die belongs to a group of two or more dies,
* ``XOR_SHARE`` is not zero,
* the sector is not discarded by an abort or a channel reset.

A sector that ends ``MBX_TIMEOUT``, and every sector of a scrub or
metadata-only read, never joins. A waiting sector keeps its buffer slot and
still counts against ``DIE_RCV_CAP`` and its queue's slot caps.

The block rebuilds one sector at a time. It takes the head of a wait list
round-robin over the queues, from the queue after the one last served, and
gives each rebuild a 4-bit rebuild number, one more than the last (wrapping).
The number travels with every member read, accumulator grant and member
result, and a message whose number is not that of the rebuild in flight is
refused. At the start the block looks up the group from ``XOR_GROUP`` as the
registers stand then, and keeps that member set to the end of the rebuild. A
later write changes only later rebuilds. If the group then has fewer than two
dies, the rebuild ends at once as failed.

Member reads
^^^^^^^^^^^^

The block sends one member read to the sequencer of each member die, in
rising order of 8 c + d, one a cycle. A sequencer runs a member read once the
die has no job running, so no job is cut. It goes ahead of parked and new
jobs of the die and behind its re-reads. The read uses the set-offset program
when the die's offset record differs from row 0 of the page type, then the
array-read program for the row at the column of the sector, then the data-out
program for that sector alone. The array reads of all members overlap.

The slot of the failed sector is the accumulator, and no other slot is taken.
Before its data-out a member asks for the accumulator instead of a buffer
slot. Asks are taken one a cycle, round-robin over the channels from the one
after the channel last taken, and granted one member at a time in the order
taken. The next grant
is given only after the member granted before has ended, so a fill and a
correction never meet in one word. The first grant of a rebuild, whichever
member receives it, writes the slot's words and its metadata entry plainly.
Every later grant XORs the member's bytes into the slot words and its
corrected metadata words into the metadata entry, and ORs a double metadata
error into the entry's flag. Each member's syndromes replace the slot's
syndrome entry, for the member's own decode.

A member with zero syndromes has ended once its syndrome result is in. A
member with non-zero syndromes is decoded as foreground work of the target's
queue, one unit of its weight, and its roots are flipped in the accumulator
without the recompute pass. It has ended when its decode has ended. The
member's own sector is never written to the host.

Check
^^^^^

After exactly G - 1 grants, the first of them written plainly, and once the
last granted member has ended without a failure, the syndromes of the whole
slot are recomputed (an apply with no positions, foreground work of the
target's queue). When S_1 to S_(2t-1) are all zero the sector goes to the
writer as delivered. Otherwise the rebuild has failed.

Ends
^^^^

These end a rebuild before its check:

* a member decode that fails,
* a die timeout of a member before its data-out step was sent,
* a member whose channel is in reset when its read is sent or later, up to
  its syndrome result,
* a discard of the target (an abort of its queue or a reset of its channel),
  which also ends a rebuild during its check,
* ``XOR_SHARE`` at zero.

Every end goes through one drain. No more member reads are sent. Member reads
not yet granted are cancelled, and the sequencers drop them and free their
dies. A member that has been granted runs its data-out and its decode to
their end, and a decode for a discarded slot writes nothing. The slot is
released only when no member read of the rebuild is outstanding. A
discarded target then ends ``ABORTED`` or ``CHANNEL_RESET`` as any discarded
sector does, and any other target ends ``UNCORRECTABLE``. A member channel's
reset and a member's sequencer never free the target slot.

While ``XOR_SHARE`` is zero no rebuild starts, and the sector at the head of
each rebuild wait list ends ``UNCORRECTABLE``. Every unit that uses
``XOR_SHARE`` registers it first, so a written value acts from the second
cycle in which the register holds it.

What firmware sees
^^^^^^^^^^^^^^^^^^

A rebuilt sector is delivered with the host data and metadata of the XOR.
Its ``REBUILT`` and ``RECOVERED`` bits are set, its ``META_DBL`` bit is set
when any member had a double metadata error, and it counts zero in ``BITS``.
A sector whose rebuild failed has its ``FAIL`` bit set and its ``REBUILT``
and ``RECOVERED`` bits clear, and the job is ``UNCORRECTABLE`` unless a
higher status applies. ``XOR_COUNT`` of the queue counts the rebuild in one
of its two fields, and ``XOR_STATUS`` shows the cause in ``LAST``.

.. list-table::
   :header-rows: 1

   * - ``LAST``
     - Rebuild end
   * - 0
     - no rebuild has ended since reset
   * - 1
     - the check passed and the sector was delivered
   * - 2
     - the check found non-zero syndromes
   * - 3
     - a member decode failed
   * - 4
     - a member die timed out
   * - 5
     - a member channel was reset
   * - 6
     - the target was discarded
   * - 7
     - ``XOR_SHARE`` was zero
   * - 8
     - the group had fewer than two dies at the start

When several ends meet, ``LAST`` shows the first one seen, and of ends seen
in one cycle the one with the lowest code. A sector that leaves a wait list
without a rebuild, because ``XOR_SHARE`` is zero, is counted nowhere.

Sharing
^^^^^^^

Member reads take other queues' dies and channel buses, and ``XOR_SHARE`` = S
(over 16 acts as 16) limits them while other work waits there. Each
sequencer keeps a debt for each of its dies and one for its bus, in
sixteenths of a cycle, which start at zero and stop growing at 2^24 - 1.

* A die's debt grows by 16 - S in each cycle in which a member read holds
  the die (from the first step of its set-offset or array-read program to
  the last beat of its data-out, waits included) while a job, parked job
  or re-read waits for the die. It falls by S, down to zero, in each cycle in
  which such work waits and no member read holds the die. A member read
  starts only while the die's debt is zero or no other work waits for it.
* The bus debt grows by 16 - S in each cycle in which a member's data-out
  program runs while another die of the channel waits for a program, and
  falls by S, down to zero, in each cycle in which a die waits for a program
  and no member data-out runs. A member asks for the accumulator only while
  the bus debt is zero or no other die of the channel waits for a program.

A granted member therefore never waits on a debt. Over any time in which
other work waits on a die or a bus throughout, member reads hold it for at
most S/16 of that time, plus the member reads that had started or asked
when it began. With the default S = 1 the member reads of a rebuild always
in flight cost channels 1 to 3 at most 1/16 of their die time and of their
bus time.

Member data-outs on a channel
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A data-out program runs on a channel from the cycle its first step is
issued to the cycle its ``END`` step is taken, and a sector's data-out runs
from the issue of its ``DOUT`` step to its last stream beat. A member asks for
the accumulator only while its channel runs no data-out program. From its ask to the last beat of its data-out, no job or re-read
data-out program starts on the channel, and once it is granted its data-out
program is the next program the channel starts. A data-out program that is
already running is never cut. A job's data-out on the member's channel
therefore waits at most for the member's wait for the accumulator, which
the bank lease below bounds, and for the member's own data-out.

Bank lease
^^^^^^^^^^

The accumulator's bank is the bank of the failed sector's slot, and its own
channel is the channel whose reserved slots it holds (bank b belongs to
channel b / 2). An XOR fill reads and writes every word it fills, so at the
PHY's peak rate that bank cannot also take the fills of two or three other
channels. While a rebuild is in flight, from the cycle its sector is taken
from the wait list to the cycle its slot is released, the bank is leased:

* A data-out of a job sector or a re-read into a slot of that bank, on any
  channel other than the bank's own, starts only once it holds a lease, and
  holds it to its last beat. Between the sectors of a page the next sector
  waits for its lease as it waits for its slot, holding the die and the bus.
  A soft read that does not fill its slot needs no lease, and neither do the
  bank's own channel, a member's decode corrections and the check.
* The block gives the bank either to one granted member for its data-out or
  in leases to any number of data-outs, never both at once, so the stream
  beats of a member's sector and of a leased sector never go to the bank in
  overlapping windows (each from its ``DOUT`` step to its last beat).
* A data-out that was already running into the bank when the rebuild was
  taken counts as leased until its last beat, so the first grant of the
  rebuild waits for it.
* Asks are served first asked, first served. A member's ask counts from the
  cycle in which it could be granted but for leases (the member granted
  before it has ended). Leases asked before that cycle or in it are granted
  first, and leases asked later wait for that member's data-out to end. A
  lease asked in the cycle in which a member is granted waits for that
  member.

A data-out that asks for a lease therefore waits at most for one leased
data-out that was granted before it and one member's data-out, plus 32
cycles. The bank then sees at most the fill of its own channel and either
the XOR fill of one member or the fills of the other channels.

Bound
^^^^^

Let every unit around the rebuild answer within K cycles: a sequencer asks
for the accumulator or ends a member read within K cycles of receiving it
(array read and debt waits included) and ends a cancelled one within K, a
granted member's syndrome result comes within K of its grant, the decoder
pool starts and ends a member decode within K of its request and answers the
check within K, and the recovery controller takes the rebuild's result
within K. A rebuild of a group of G dies then ends within (2G + 2)(K + 8)
cycles of the cycle in which its sector is taken from the wait list, by any
of its ends. Sectors ahead of it in the rebuild wait lists add to this.

Outcome of a recovered sector
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A sector delivered after a retry read, a soft read, Chase or the mailbox
has its ``RECOVERED`` bit set, and so does a rebuilt sector. A sector that was not delivered has its ``FAIL`` bit
set and its ``RECOVERED`` bit clear. The metadata, the ``META_DBL`` bit and
the host data come from the read that was delivered (the retry read or the
centre read), except for a rebuilt sector, whose outcome the XOR rebuild
section gives. The sector's count in ``BITS`` is the number of bits flipped in
that read: the roots of its hard decode, for Chase the positions of the
winner, and for the mailbox the ``COUNT`` of the accepted apply. A sector
delivered from a clean fill read of the mailbox counts zero.

Sharing rules
~~~~~~~~~~~~~

* A decode lane flips at most t bits of the word it was given. Chase adds at
  most L flips at the positions its lane selected. Only the mailbox and the
  XOR rebuild may change more bits of a sector's raw read. A sector reported delivered always has all-zero recomputed syndromes.
  This is how the block reads the requirement that a delivered sector flips
  at most t bits from its raw read, because Chase runs only after hard decode
  has failed.
* Decoder grants for foreground work (hard decodes, mailbox locator runs
  and mailbox applies) are weighted round-robin over queues with the
  ``WEIGHT`` registers, one unit per grant. A mailbox apply counts against
  the queue of its sector and takes its turn in that queue with the queue's
  decode list and locator runs. Once granted, it starts on a Chien engine
  after every hard decode that was granted before it.
* While foreground work waits, background work (Chase candidates and the
  Chase apply) uses at most ``CHASE_SHARE``/16 of the Chien engines' cycles.
  A candidate is charged for a whole scan when its scan starts. The Chase
  apply is charged t + L + 1 cycles when it starts, which is the longest it
  holds a Chien engine. A scan or apply that has started always runs to its
  end. A background decode granted while no foreground work waited starts
  its scan without waiting for share credit, and so does a Chase apply that
  starts while no foreground work waits.
* A sector is in recovery from the failure of its first hard decode until
  its slot is freed. Sectors in recovery are counted per die and queue. When a
  queue's count on a die reaches ``DIE_RCV_CAP`` (not zero), that queue's
  jobs on the die get no new slot and park, and other queues' jobs on the die
  go ahead.
* A job that is refused a slot parks at that sector and gives its die back.
  The die is free for dispatch as if it held no job, so another queue's job
  can run on it. The parked job keeps its place in its own queue's order on
  that die: later jobs of its queue on the die wait behind it, and other
  queues' jobs pass it. Jobs of one die are otherwise dispatched in
  admission order within a queue and round-robin over queues, and a parked
  job that may be offered goes before the other queues' jobs of its die.
* A parked job is offered to its die again only when the allocator would now
  give it a slot: a reserved slot of its channel is free while its queue is
  under ``RSV_CAP`` on the channel, or a shared slot is free while its queue
  is under ``SHARED_CAP``, and its queue is under ``DIE_RCV_CAP`` on the die.
  Only a free, a recovery end of its queue on that die, or a write of
  ``SHARED_CAP``, ``RSV_CAP`` or ``DIE_RCV_CAP`` can bring that about, so a parked job never repeats an array read while nothing has
  changed. The first two offers after the job's last grant hold no slot, so
  no slot stays idle through the job's array read, and its next slot
  request is decided like any other. A job that is refused again after two
  such offers is offered with a hold: the allocator holds one slot for it
  from the cycle after the offer. The held slot counts as taken for every
  other request and, if shared, against the job's queue, until the job's
  next slot request. That request is granted a slot of the held kind, even
  if the queue has since reached a cap. So a job is refused at most three
  times between two grants, and a parked job repeats its array read at most
  three times before it gets its slot. The allocator makes at most one
  offer a cycle, round-robin over the parked jobs that can take a slot, so
  once a slot is free for it a parked job waits for at most one offer to
  each other parked job that can take a slot.
* A hold that its job does not use is dropped when the job ends (a die
  timeout before its first slot request, for example), and a hold and a
  parked job are dropped when the job's queue aborts or its channel resets.
  A parked job of an aborting queue or of a channel in reset is never
  offered again. It ends once with ``ABORTED`` or ``CHANNEL_RESET`` for its
  sectors from the refused one on, and a refusal answered while the queue
  aborts or the channel resets ends the job the same way instead of parking
  it.
* The offered job resumes from its refused sector with an array read, as a
  new job would, and takes its first slot after that read.
* A job of another queue waiting for a parked job's die is dispatched to it
  so that its first program step on the die is sent on the PHY port at most
  64 cycles after the parked job's last step on that die, when no program
  of another die of the channel runs in that time.
* Re-reads (retry and soft reads) have priority on their die over new and
  parked jobs. A job streaming on that die is parked at its next sector
  boundary. It keeps its die and later resumes with an array read at row 0.
* There are 96 buffer slots in eight banks of 12. Channel c owns the first
  six slots of banks 2c and 2c+1 as its reserved slots, and the other 48
  slots are shared. A sector takes a free reserved slot of its channel while
  its queue holds fewer of that channel's reserved slots than ``RSV_CAP``,
  otherwise a shared one while its queue holds fewer shared slots than
  ``SHARED_CAP``. A slot counts against its queue's caps from its grant to
  its free, in every state of its sector, recovery, the mailbox and the
  rebuild wait list included. ``RSV_CAP`` is at most 11, so at least one
  reserved slot of every channel stays open to the other queues however
  long one queue's sectors wait, and 12 - ``RSV_CAP`` of them at the reset
  value of 8 leave a page of another queue streaming. A slot held for a
  parked job counts as taken for every other request, and counts against
  the parked job's queue under the cap of its kind. A request of a die and
  queue that holds a slot is always granted a slot of the held kind. Any
  other refusal that the ``DIE_RCV_CAP`` rule does not cause, answered in
  cycle n, is allowed only when the channel has no free reserved slot beyond
  its reserved holds or the queue's reserved slots and reserved holds of
  that channel reach ``RSV_CAP``, and either no shared slot is free beyond
  the shared holds or the queue's shared slots and shared holds reach
  ``SHARED_CAP``. For this rule a slot freed in cycle n-3 or later still
  counts as held, a slot freed in cycle n-4 still counts against its queue's
  cap of its kind, and a hold dropped in cycle n-3 or later still counts as
  held. Frees are registered where they enter the buffer, and the counts lag
  further because the freed slot's queue is looked up and registered before
  a count moves. A request answered in cycle n is judged, for its grant and
  for this rule, against the ``SHARED_CAP`` and ``RSV_CAP`` that the
  registers held in cycle n-2, so a cap write applies to answers from the
  second cycle after the register takes the new value.
* There are eight soft slots. Soft slot c is reserved for channel c, and the
  other four are shared. A sector takes its channel's reserved soft slot when
  it is free, otherwise a shared one while its queue holds fewer shared soft
  slots than ``SOFT_CAP``. Each reserved soft slot and the pool of shared
  ones serve their waiting queues round-robin on their own, so a queue that
  may use only its channel's reserved slot is passed over at most once by
  each other queue. Reserved slots are granted first. Each queue's sectors
  take soft slots in their own order. A soft slot is released when the
  centre read decodes, when Chase ends, when the sector ends, or before the
  sector waits for a mailbox slot. A sector that later gets a mailbox slot
  repeats its soft reads to fill the mailbox's reliability map.
* Mailbox waits and retry state of one queue never hold back another queue's
  completions.
* An abort or a channel reset ends a sector in any recovery state exactly
  once, without a host write, and frees its slot, soft slot and mailbox
  slot. It never touches another queue's sectors. A sector in a ``READY``
  mailbox slot ends at once. One in ``FILL`` ends once its map copy and
  locator run are back, and one in ``APPLYING`` when its correction has
  finished. Neither is delivered.
* A sector in the mailbox keeps its buffer slot and still counts against
  ``DIE_RCV_CAP`` for its die and queue and against its queue's slot caps. Mailbox locator runs are
  foreground decodes of the sector's queue.

Decoder pool
~~~~~~~~~~~~

The pool grants foreground work (hard decodes, mailbox locator runs and
mailbox applies) one at a time, by weighted deficit round-robin over the
queues with one unit per grant. A queue's request flag is high while its
decode list has a head, while a locator run of the queue waits, or while a
mailbox apply of the queue waits and the apply stage will be free.

* Each grant is decided from the request flags registered in the cycle
  before.
* A turn gives its queue ``WEIGHT`` grants (0 acts as 1).
* The turn ends when it has no grant left, or in any cycle of the turn in
  which the queue's flag is down in the registered view, with or without a
  grant in that cycle. The rest of the turn's grants are dropped, as in plain
  DRR.
* The next turn goes to the first queue after the one whose turn ended, in
  rising queue order and wrapping round, whose registered flag is high. The
  queue that ended comes last. The cycle in which the turn passes has no
  grant. A turn that ends on a lowered flag passes in that same cycle, and
  one that has used its last grant passes in the next cycle. After reset the
  turn has just ended at queue 0.
* A turn whose queue is flagged but cannot be granted, because no
  Berlekamp-Massey engine is free or a syndrome read is under way, waits
  and keeps its grants.

Under four saturating queues weighted 4:2:1:1, the grants stay within 5% of
the weights in every window of 4,096 grants. A queue saturates when a sector
of it waits for a decoder grant in every cycle of the window (the test that
measures it counts a queue with a sector waiting at 99% of the grants as
saturated).

Chase and the mailbox share one apply stage, which holds one apply until its
last position. A mailbox apply enters it on its grant. A Chase apply waits at
its port until it can start on a Chien engine, with its share credit while
foreground work waits, and enters the stage in the cycle it starts, from the
second cycle of its request on. A mailbox apply therefore never waits behind
a Chase apply that lacks credit. When a Chase apply that can start meets a
waiting mailbox apply at a free stage, the two take turns, and on the
mailbox's turn the Chase apply waits until the mailbox apply is granted.

The share credit of the background work is taken off one cycle after the
start it pays for. A scan or Chase apply that needs credit therefore never
starts in the cycle right after another background start, when the count
does not yet show that start's charge.

The pool registers ``CHASE_SHARE`` before it uses it. A written value
therefore governs background grants, starts and the share credit from the
second cycle in which the register holds it. After a write of 0, one more
background grant can be made, in the first of those cycles, and none after
it.

PHY port
--------

Each channel has a step port and a read-data port. The block sends steps; the
PHY executes them in order on the channel bus.

.. list-table::
   :header-rows: 1

   * - ``op``
     - Step
     - ``arg``
   * - 0
     - ``CMD``, a command cycle to die ``ce``
     - [7:0] command byte
   * - 1
     - ``ADDR``, an address cycle
     - [7:0] address byte
   * - 2
     - ``DIN``, a data-in byte
     - [7:0] byte
   * - 3
     - ``WAIT``, the bus idles
     - [15:0] cycles
   * - 4
     - ``DOUT``, read data out of die ``ce``
     - [15:0] bytes, 1 to 1,168

A step is taken in a cycle with valid and ready both high. An offered step
stays offered, with ``op``, ``ce`` and ``arg`` unchanged, until it is taken,
unless a channel reset withdraws it. ``i_phy_step_ready``
is high only while the PHY has finished every earlier step, so a step that
follows a taken step waits until that one is done on the bus. The bytes of a
``DOUT`` step arrive on the read-data port in order, as beats of 1 to 4 bytes
with ``i_phy_rd_valid`` high, byte 0 of a beat in ``i_phy_rd_data[7:0]``.
There is no backpressure. The beats of one ``DOUT`` step end before the next
step is started.

A die drops its ``i_phy_rb_n`` bit in the cycle in which the PHY finishes
the command step that starts an array operation, and raises it when the
operation is over. A die ignores a command while it is busy, except the
reset command.

The testbench PHY takes 4 cycles for each ``CMD``, ``ADDR`` and ``DIN`` step,
``arg`` cycles for ``WAIT`` and one cycle per beat for ``DOUT``, at 8 bytes in
3 cycles on average (1,600 MT/s x8).

Microcode
---------

The sequencer of each channel runs firmware programs from the microcode
store. There are four programs, at the addresses in ``UCODE_ENTRY``. Each
instruction is 32 bits.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [31:28]
     - ``OP``: 0 ``END``, 1 ``CMD``, 2 ``ADDR``, 3 ``DIN``, 4 ``WAIT``, 5 ``WAIT_RDY``, 6 ``DOUT``
   * - [27:24]
     - ``SRC`` for ``CMD``, ``ADDR`` and ``DIN``: 0 immediate, 1 column low byte, 2 column high byte, 3 to 5 row bytes 0 to 2, 6 to 9 ``OFS0`` to ``OFS3`` of the current retry row
   * - [15:0]
     - ``IMM``: the byte in [7:0], or the cycles of ``WAIT``

``CMD``, ``ADDR``, ``DIN`` and ``WAIT`` each send one step. ``WAIT_RDY``
releases the channel bus until the die is ready, so other dies' programs run
meanwhile. ``DOUT`` sends one ``DOUT`` step of L bytes per sector, for the
job's sectors from the current one, back to back, each only once a buffer
slot has been reserved for it. In a metadata-only read it sends the 18
metadata bytes of the current sector only, and the data-out program runs again
for the next sector. ``END`` ends the program. An opcode above 6
acts as ``END``.

The column is the byte address of the first sector to read, k L. The
programs are:

* array read: load the page into the die's page register, from the first
  sector still to read. Run before a job's first data-out, when a job parked
  beneath a re-read resumes, and after a retry row change.
* data-out: position the column and stream the job's sectors.
* set offset: send the current retry row's offset bytes.
* die reset: after a channel reset and after a die timeout.

One program runs at a time on each channel. When the engine is free, the
sequencer resumes a suspended program whose die is ready, else starts a die
reset, else an array read or set offset, else a data-out, round-robin over the
dies within each kind. The die is chosen one cycle ahead, and its program
starts only if the die then waits for a program of that kind. The choice looks
ahead where the next state is already known, so these programs start at the
earliest:

* a suspended program in the cycle after its die's ``i_phy_rb_n`` is first
  seen high,
* an array read in the cycle after the die's start column is computed,
* the program that follows a resumed array read or set offset, and the next
  data-out of a metadata-only read, in the cycle after the running program
  ends.

Any other program starts at the earliest one cycle after the change of die
state that allows it, for example the array read of a job parked beneath a
re-read two cycles after its slot is granted.

On a channel that runs nothing else, the program that follows an array read
or a set offset offers its first step 7 cycles after the die's
``i_phy_rb_n`` rises.

The microcode store is empty after ``i_rst_n``, so the die reset pass that
follows a block reset runs no step. Firmware loads the programs and then sets
and clears ``CHAN_RESET`` on each channel to reset its dies before the first
job.

The sequencer keeps, for each die, the four offset bytes it last sent. Before
an array read it runs the set-offset program when the offsets of the row to
be used differ from that record. A normal read uses row 0 of the job's page
type, so two page types with different row-0 offsets on one die each get
their own offsets. The die reset program returns a die's offsets to zero, and
the record with it.

A die that stays busy for ``DIE_TIMEOUT`` cycles in one ``WAIT_RDY`` ends its
job with ``NAND_TIMEOUT`` for the sectors not yet read. The die reset program
then runs on that die, and the die takes no other job until it is ready. If it
stays busy through the reset as well, its next jobs fail in turn with
``NAND_TIMEOUT`` without a read.

A typical program set, used by the tests, with ONFI opcodes:

.. list-table::
   :header-rows: 1

   * - Program
     - Instructions
   * - array read
     - CMD 00h, ADDR col low, ADDR col high, ADDR row 0, ADDR row 1, ADDR row 2, CMD 30h, WAIT_RDY, END
   * - data-out
     - CMD 05h, ADDR col low, ADDR col high, CMD E0h, WAIT 16, DOUT, END
   * - set offset
     - CMD EFh, ADDR 89h, DIN OFS0, DIN OFS1, DIN OFS2, DIN OFS3, WAIT_RDY, END
   * - die reset
     - CMD FFh, WAIT_RDY, END

Ordering and shared resources
-----------------------------

These are the cases where requests meet on one address or resource.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - ``SQ_TAIL`` write in the cycle a descriptor fetch reads the tail
     - the order is free; the fetch sees the old or the new tail, and a new descriptor is fetched at the latest after the write
   * - ``CQ_HEAD`` write in the cycle a completion is checked for room
     - the order is free; the room check sees ``CQ_HEAD`` one cycle late, so the completion may wait up to two more cycles
   * - W1C write and a hardware set of the same ``IRQ_STATUS`` bit
     - the bit stays set
   * - several channels ask for a buffer slot in one cycle
     - every request is answered in one allocation cycle, the lowest channel first among shared slots; reserved slots are never taken by another channel
   * - channel fill, correction, recompute and writer access to one buffer bank
     - an XOR fill's write-back first, then fills, correction, recompute and writer, round-robin within a class; the PHY is never held back
   * - completions of several queues ready in one cycle
     - served round-robin over queues
   * - descriptor fetches of several queues
     - round-robin over queues with work, one descriptor at a time. A queue has work while its ring holds a descriptor not yet fetched and fewer than two of its fetched descriptors wait for admission
   * - two sectors of a job finishing in one cycle
     - both are counted; the completion follows the later one
   * - abort and a completion of the same queue in one cycle
     - the completion keeps its status if its last write already had its response; otherwise it completes ``ABORTED``
   * - admission of several queues
     - weighted deficit round-robin with cost equal to the sector count
   * - ``MB_CMD`` ``APPLY`` in the cycle its slot times out
     - the timeout wins: the sector ends ``MBX_TIMEOUT`` and the command is rejected
   * - ``MB_CMD`` or a data access meant for an earlier sector of the slot
     - rejected by ``GEN`` or ``MB_SELECT``, flagged in ``MB_ERR``, the current sector untouched
   * - queue abort or channel reset while a sector waits for a mailbox slot, holds one or is being applied
     - the sector ends once with ``ABORTED`` or ``CHANNEL_RESET``; a ``READY`` slot is freed at once, a ``FILL`` slot once its map copy and locator run are back, an ``APPLYING`` one after its correction, and later commands for it are rejected
   * - a mailbox data read in the cycle its slot leaves ``READY``
     - the order is free; the read returns the data, or zero with ``MB_ERR`` bit 1 set
   * - ``MBX_CAP`` write that takes the sum past four while slots are held
     - ignored and flagged; a lower cap takes effect for later grants, and held slots stay held
   * - several queues waiting for mailbox slots
     - round-robin over queues under their cap, lowest free slot first
   * - two mailbox apply lists, or an apply and a Chase winner, for the correction stage
     - served one at a time, round-robin between Chase and the mailbox
   * - sectors at the heads of several rebuild wait lists
     - one rebuild at a time, round-robin over queues from the queue after the one last served
   * - members of one rebuild asking for the accumulator in one cycle
     - taken one a cycle, round-robin over channels, and granted in the order taken, one member at a time
   * - a member read and a job, parked job or re-read of the same die
     - a running job is never cut; the re-read goes first, then the member read, then parked and new jobs, within the ``XOR_SHARE`` debt
   * - a member's data-out and a job's or re-read's data-out on the same channel
     - a running program is never cut; from the member's ask to its last beat no other data-out program starts on the channel
   * - a member's accumulator ask and a lease ask of another channel's data-out into the accumulator's bank
     - first asked, first served, with the member's ask counted from the cycle in which only leases keep it waiting; leases asked in that cycle go first
   * - ``XOR_GROUP`` written while a rebuild is in flight
     - the rebuild keeps the member set it found at its start; the join test and later rebuilds use the new value
   * - abort or channel reset of the target while a member is granted
     - the member's data-out and decode run to their end without writing a discarded slot, other members are cancelled, and the sector then ends once as discarded
   * - two ends of one rebuild in one cycle, or an end during its drain
     - one drain; ``LAST`` keeps the first end seen, the lowest code among ends of one cycle
   * - a member read, grant or result of a rebuild that has ended
     - refused by its rebuild number; a refused ask is answered as refused
