Abony-MXU interface specification
=================================

Abony-MXU is a low-precision matrix engine. It takes GEMM jobs from split-ring
job queues in host memory, computes D = act(scale x (A x B) + bias) on an
output-stationary MAC array, and writes D, a status block and a used element
back through one AXI4 manager port. You configure it through a 32-bit
AXI4-Lite register port, and each queue drives one level interrupt. The block
runs on one clock (575 MHz in the reference flow) with one synchronous
active-low reset.

The queues use the split virtqueue layout and walk shown in *Virtqueue
processing* (part 4 of the virtio-serial FPGA device series, section "The state
machine"), kept many jobs deep and pipelined. The block claims no VIRTIO device
type. This document is the reference for the C model and the top-level tests.
Wherever it and the RTL disagree, this document decides which one is fixed.

Builds
------

Both builds come from one parameter package. A reduced simulation build also
exists for test speed. Everything below holds for it with its own sizes, which
you read from BUILD0 and BUILD1.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Parameter
     - Server
     - Edge
   * - Array rows x columns (plus one check column)
     - 64 x 32
     - 32 x 16
   * - MACs, INT8 / four-bit
     - 2,048 / 4,096
     - 512 / 1,024
   * - Input formats
     - INT8, INT4, E4M3, MXFP4
     - INT8, INT4
   * - Queues (NUM_QUEUES)
     - 8
     - 4
   * - Chain contexts
     - 8
     - 8
   * - Scratchpad
     - 1 MiB
     - 256 KiB
   * - Memory data width (DATA_W)
     - 512 bits
     - 256 bits
   * - Beat size (BEAT)
     - 64 bytes
     - 32 bytes
   * - QUEUE_W
     - 3
     - 2
   * - BUILD0 / BUILD1 reset value
     - 0x00F8_2040 / 0x0200_0400
     - 0x0034_1020 / 0x0100_0100

Ports
-----

Clock, reset and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 10 20 45

   * - Port
     - Dir
     - Width
     - Use
   * - i_clk
     - in
     - 1
     - The only clock. Every port is sampled on its rising edge.
   * - i_rst_n
     - in
     - 1
     - Synchronous active-low block reset, held low for at least 4 cycles.
   * - o_irq
     - out
     - NUM_QUEUES
     - Level interrupt of queue q on bit q.

Register port
~~~~~~~~~~~~~

The register port is an AXI4-Lite subordinate with 32-bit data and a 16-bit
byte address.

.. list-table::
   :header-rows: 1
   :widths: 30 10 10 50

   * - Port
     - Dir
     - Width
     - Use
   * - i_s_axil_awvalid, o_s_axil_awready
     - in, out
     - 1
     - Write address handshake
   * - i_s_axil_awaddr
     - in
     - 16
     - Write byte address, bits 1:0 ignored
   * - i_s_axil_awprot
     - in
     - 3
     - Ignored
   * - i_s_axil_wvalid, o_s_axil_wready
     - in, out
     - 1
     - Write data handshake
   * - i_s_axil_wdata
     - in
     - 32
     - Write data
   * - i_s_axil_wstrb
     - in
     - 4
     - Must be 4'b1111
   * - o_s_axil_bvalid, i_s_axil_bready
     - out, in
     - 1
     - Write response handshake
   * - o_s_axil_bresp
     - out
     - 2
     - OKAY, or SLVERR for a partial-strobe write
   * - i_s_axil_arvalid, o_s_axil_arready
     - in, out
     - 1
     - Read address handshake
   * - i_s_axil_araddr
     - in
     - 16
     - Read byte address, bits 1:0 ignored
   * - i_s_axil_arprot
     - in
     - 3
     - Ignored
   * - o_s_axil_rvalid, i_s_axil_rready
     - out, in
     - 1
     - Read data handshake
   * - o_s_axil_rdata
     - out
     - 32
     - Read data
   * - o_s_axil_rresp
     - out
     - 2
     - Always OKAY

The port handles one write and one read at a time, and the write and read sides
are independent. AW and W may arrive in either order. A write takes effect in
the cycle of the later of its AW and W handshakes. A read returns the register
contents from before any write that takes effect in the cycle of its AR
handshake. An IRQ_ACK write shows in IRQ_STATUS from the second cycle after it
takes effect. A write whose WSTRB is not 4'b1111 changes nothing and is
answered with SLVERR. Offsets that name no register, and pages of queues at or
above NUM_QUEUES, read as zero and ignore writes with OKAY.

Memory port
~~~~~~~~~~~

The memory port is an AXI4 manager with 64-bit addresses, DATA_W-bit data and
4-bit IDs. It has no lock, QoS or region signals.

.. list-table::
   :header-rows: 1
   :widths: 30 10 15 45

   * - Port
     - Dir
     - Width
     - Use
   * - o_m_axi_awvalid, i_m_axi_awready
     - out, in
     - 1
     - Write address handshake
   * - o_m_axi_awid
     - out
     - 4
     - See the ID table
   * - o_m_axi_awaddr
     - out
     - 64
     - Burst address, aligned to BEAT
   * - o_m_axi_awlen
     - out
     - 8
     - Beats minus one
   * - o_m_axi_awsize
     - out
     - 3
     - log2(BEAT), 6 (server) or 5 (edge)
   * - o_m_axi_awburst
     - out
     - 2
     - 2'b01 (INCR)
   * - o_m_axi_awcache
     - out
     - 4
     - 4'b0011
   * - o_m_axi_awprot
     - out
     - 3
     - 3'b000
   * - o_m_axi_awuser
     - out
     - QUEUE_W
     - Queue number
   * - o_m_axi_wvalid, i_m_axi_wready
     - out, in
     - 1
     - Write data handshake
   * - o_m_axi_wdata
     - out
     - DATA_W
     - Write data
   * - o_m_axi_wstrb
     - out
     - DATA_W/8
     - Set exactly on the bytes written
   * - o_m_axi_wlast
     - out
     - 1
     - Last beat of a burst
   * - i_m_axi_bvalid, o_m_axi_bready
     - in, out
     - 1
     - Write response handshake
   * - i_m_axi_bid
     - in
     - 4
     - Response ID
   * - i_m_axi_bresp
     - in
     - 2
     - Write response
   * - o_m_axi_arvalid, i_m_axi_arready
     - out, in
     - 1
     - Read address handshake
   * - o_m_axi_arid
     - out
     - 4
     - See the ID table
   * - o_m_axi_araddr
     - out
     - 64
     - Burst address, aligned to BEAT
   * - o_m_axi_arlen
     - out
     - 8
     - Beats minus one
   * - o_m_axi_arsize
     - out
     - 3
     - log2(BEAT)
   * - o_m_axi_arburst
     - out
     - 2
     - 2'b01 (INCR)
   * - o_m_axi_arcache
     - out
     - 4
     - 4'b0011
   * - o_m_axi_arprot
     - out
     - 3
     - 3'b000
   * - o_m_axi_aruser
     - out
     - QUEUE_W
     - Queue number
   * - i_m_axi_rvalid, o_m_axi_rready
     - in, out
     - 1
     - Read data handshake
   * - i_m_axi_rid
     - in
     - 4
     - Response ID
   * - i_m_axi_rdata
     - in
     - DATA_W
     - Read data
   * - i_m_axi_rresp
     - in
     - 2
     - Read response, per beat
   * - i_m_axi_rlast
     - in
     - 1
     - Last beat of a burst

Every burst is INCR with the full beat size, starts at a BEAT-aligned address
and never crosses a 4 KiB boundary, so AxLEN is at most 63 in the server build
and 127 in the edge build. AxUSER carries the number of the queue the
transaction serves, so that an IOMMU can translate per guest. The block reads
whole beats. Ring, chain and command-block reads fetch whole 64-byte aligned
blocks. Every other read covers only beats that hold at least one byte the
block needs, but it can return and discard the other bytes of those beats.
Writes set strobes on exactly the bytes of D rows, status blocks and ring
fields that this document says are written, and on no other byte. How D bytes
are grouped into bursts is free, and one burst can carry several rows that
follow each other in memory. W beats follow the order of their AW addresses,
and the first W beat of a burst may be presented before, with or after its AW.
o_m_axi_rready and o_m_axi_bready may be low at any time.

At most 64 reads (from the AR handshake to the handshake of the beat with
RLAST) and 32 writes (from the AW handshake to the B handshake) are outstanding.
R beats of different IDs may interleave, and beats and responses of one ID
return in request order, as AXI4 requires. OKAY and EXOKAY are success. SLVERR
and DECERR are errors.

.. list-table:: AXI IDs
   :header-rows: 1
   :widths: 25 75

   * - ID
     - Traffic
   * - q (0 to NUM_QUEUES - 1)
     - Ring, chain and completion traffic of queue q: avail.idx, avail ring
       entries, descriptors, indirect tables, command blocks, status blocks,
       used elements, used.idx and used.flags
   * - NUM_QUEUES + q
     - Operand traffic of queue q: reads of A, B, MX scales, bias and scale
       vectors, and writes of D (IDs 8 to 15 in the server build, 4 to 7 in the
       edge build, where IDs 8 to 15 are unused)

Registers
---------

Page 0 (offsets 0x0000 to 0x0FFF) holds global registers. Queue q has page
q + 1, based at ABX_QUEUE_PAGE(q) = 0x1000 x (q + 1), so a hypervisor can map
one queue into one guest. Bits not listed are reserved. They read as 0 and
ignore writes.

.. list-table:: Access types
   :header-rows: 1
   :widths: 10 90

   * - Type
     - Behaviour
   * - RO
     - Read only. Writes are ignored.
   * - RW
     - Read and write.
   * - W1S
     - Writing 1 starts an action. The bit reads 1 until the action ends, and
       writing 0 has no effect.
   * - WO
     - Write only, with a side effect. Reads return 0.
   * - RC
     - Read clears. The read returns the value and leaves 0. An increment in the
       same cycle as the read is kept, so the register then holds 1. Writes are
       ignored.

Global registers (page 0)
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 17 8 14 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4142_5831
     - "ABX1"
   * - 0x004
     - VERSION
     - RO
     - 0x0001_0000
     - [31:16] major, [15:0] minor
   * - 0x008
     - BUILD0
     - RO
     - build
     - [7:0] array rows, [15:8] array columns, [19:16] queues, [23:20] input
       formats (bit 20 INT8, 21 INT4, 22 E4M3, 23 MXFP4)
   * - 0x00C
     - BUILD1
     - RO
     - build
     - [15:0] scratchpad size in KiB, [31:16] memory data width in bits
   * - 0x010
     - CTRL
     - RW
     - 0
     - [0] QUIESCE
   * - 0x014
     - STATUS
     - RO
     - 0x0000_0001
     - [0] IDLE, [1] SPAD_READY
   * - 0x020
     - ERR_INFO
     - RO
     - 0
     - Oldest log entry: [7:0] CODE, [10:8] QUEUE, [15] VALID, [31:16] HEAD
   * - 0x024
     - ERR_ADDR_LO
     - RO
     - 0
     - Oldest log entry address, bits 31:0
   * - 0x028
     - ERR_ADDR_HI
     - RO
     - 0
     - Oldest log entry address, bits 63:32
   * - 0x02C
     - ERR_POP
     - WO
     - 
     - Any write removes the oldest entry. Ignored when the log is empty.
   * - 0x030
     - ERR_OVERFLOW
     - RC
     - 0
     - Entries dropped because the log was full
   * - 0x040
     - ECC_CORRECTED
     - RC
     - 0
     - Scratchpad codewords corrected on read
   * - 0x044
     - ECC_UNCORRECTABLE
     - RC
     - 0
     - Scratchpad codewords found uncorrectable on read
   * - 0x048
     - CSUM_MISMATCH
     - RC
     - 0
     - Passes marked bad by the checksum or by parity
   * - 0x04C
     - TILE_RETRY
     - RC
     - 0
     - Pass retries started
   * - 0x050
     - STRAY_RESPONSE
     - RC
     - 0
     - R beats and B responses that matched no outstanding request
   * - 0x060
     - SCRUB_CTRL
     - RW
     - 0x0010_0001
     - [0] ENABLE, [31:8] INTERVAL (cycles between two scrub reads, values
       below 16 act as 16)
   * - 0x064
     - SCRUB_COUNT
     - RO
     - 0
     - Complete scrub sweeps over the scratchpad, wrapping
   * - 0x068
     - SCRUB_CORRECTED
     - RC
     - 0
     - Codewords corrected by scrub reads
   * - 0x06C
     - SCRUB_UNCORRECTABLE
     - RC
     - 0
     - Codewords found uncorrectable by scrub reads
   * - 0x070
     - ARRAY_BUSY_LO
     - RO
     - 0
     - Array busy cycles, bits 31:0. A read also copies bits 63:32 into
       ARRAY_BUSY_HI.
   * - 0x074
     - ARRAY_BUSY_HI
     - RO
     - 0
     - Array busy cycles, bits 63:32, as copied by the last read of
       ARRAY_BUSY_LO

The counters at 0x030 to 0x06C are 32 bits and saturate at 0xFFFF_FFFF.

ARRAY_BUSY counts the cycles in which the feeder presents a pass to the array.
A pass counts from the cycle of its first K issue to the cycle of its last,
both included, with every bubble between them, so a late line inside a pass
shows as a lower rate. Cycles between passes are not counted. The count is 64
bits from block reset and is never cleared. You read it as ARRAY_BUSY_LO
first, then ARRAY_BUSY_HI, and the two words then belong to the same count.
The products a busy cycle of a job is its M x N x K over the increase of the
count across the job, when no other job runs.

Queue registers (page q + 1)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 15 12 8 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - DESC_LO
     - RW
     - 0
     - Descriptor table address, bits 31:0
   * - 0x004
     - DESC_HI
     - RW
     - 0
     - Descriptor table address, bits 63:32
   * - 0x008
     - AVAIL_LO
     - RW
     - 0
     - Available ring address, bits 31:0
   * - 0x00C
     - AVAIL_HI
     - RW
     - 0
     - Available ring address, bits 63:32
   * - 0x010
     - USED_LO
     - RW
     - 0
     - Used ring address, bits 31:0
   * - 0x014
     - USED_HI
     - RW
     - 0
     - Used ring address, bits 63:32
   * - 0x018
     - SIZE
     - RW
     - 0
     - [15:0] queue size S
   * - 0x020
     - CTRL
     - [0] RW, [1] W1S
     - 0
     - [0] ENABLE, [1] RESET
   * - 0x024
     - DOORBELL
     - WO
     - 
     - Any write is a doorbell
   * - 0x028
     - STATUS
     - RO
     - 0
     - [0] ENABLED, [1] ACTIVE, [2] NEEDS_RESET, [3] RESETTING, [4] RESET_DONE,
       [5] ENABLE_FAILED, [15:8] LAST_ERROR
   * - 0x030
     - IRQ_CTRL
     - RW
     - 0
     - [0] ENABLE, [31:16] THRESHOLD
   * - 0x034
     - IRQ_TIMER
     - RW
     - 0
     - [31:0] timeout in cycles, 0 turns the timer off
   * - 0x038
     - IRQ_STATUS
     - RO
     - 0
     - [15:0] PENDING, [16] ERROR, [17] TIMER_EXPIRED, [18] IRQ
   * - 0x03C
     - IRQ_ACK
     - WO
     - 
     - [15:0] COUNT, [16] ERROR
   * - 0x040
     - LAST_AVAIL
     - RO
     - 0
     - [15:0] consumed index (entries accepted so far, modulo 2^16)
   * - 0x044
     - USED_IDX
     - RO
     - 0
     - [15:0] last used.idx written with its B response

The ring registers (DESC, AVAIL, USED and SIZE) can be written only while the
queue is disabled, inactive, not resetting and not in needs-reset. CTRL.ENABLE
reads the same value as STATUS.ENABLED. STATUS.ACTIVE is 1 while the queue has
an accepted job that is not yet returned or any memory-port transaction
outstanding. In needs-reset and while resetting, ACTIVE can read 0. USED_IDX
shows a used.idx value within 8 cycles of that write's B handshake. LAST_ERROR
holds the code of the queue's latest error-log event, whether or not the log
had room for it. A ring fault is in LAST_ERROR by the time a STATUS read shows
NEEDS_RESET. The jobs that needs-reset aborts are logged later, when they are
returned, and their codes then replace it.

Queue setup and ring layout
---------------------------

All ring structures are little endian. S is the queue size, a power of two from
1 to 32,768. Indices are free-running 16-bit values, and an index i names ring
slot i mod S.

.. list-table::
   :header-rows: 1
   :widths: 22 25 53

   * - Structure
     - Address
     - Contents
   * - Descriptor i
     - DESC + 16 i
     - addr (8 bytes), len (4), flags (2), next (2)
   * - avail.flags
     - AVAIL + 0
     - 2 bytes, ignored by the block
   * - avail.idx
     - AVAIL + 2
     - 2 bytes, written by the driver
   * - avail.ring[i]
     - AVAIL + 4 + 2 (i mod S)
     - Head descriptor index, 2 bytes
   * - used_event
     - AVAIL + 4 + 2 S
     - Ignored by the block
   * - used.flags
     - USED + 0
     - 2 bytes, bit 0 NO_NOTIFY, written only by the block
   * - used.idx
     - USED + 2
     - 2 bytes, written only by the block
   * - used.ring[u]
     - USED + 4 + 8 (u mod S)
     - id (4 bytes), len (4 bytes)

Descriptor flags are NEXT = 1 (next is valid), WRITE = 2 (device-writable
buffer) and INDIRECT = 4 (the buffer is a table of descriptors). Other flag bits
are ignored.

To set up a queue, write DESC, AVAIL, USED and SIZE, clear avail.idx, used.flags
and used.idx in memory, and write CTRL.ENABLE = 1. The enable succeeds only if S
is a power of two from 1 to 32,768, DESC is 16-byte aligned, AVAIL is 2-byte
aligned and USED is 4-byte aligned. Otherwise ENABLED stays 0, ENABLE_FAILED is
set and the log records ENABLE_FAILED. A successful enable clears RESET_DONE and
ENABLE_FAILED and acts as a doorbell. Disabling and re-enabling a queue keeps
LAST_AVAIL and USED_IDX. Only a queue reset or the block reset returns them to
0.

Polling and notification
~~~~~~~~~~~~~~~~~~~~~~~~

A queue is idle or busy. A doorbell written to an enabled queue sets the queue's
doorbell latch, and the engine clears the latch each time it issues an avail.idx
read. An idle queue with its latch set becomes busy.

1. On becoming busy, the queue writes used.flags = 0x0001 (NO_NOTIFY) and reads
   avail.idx. The order of the two is free.
2. When avail.idx returns, the queue checks it (see Needs-reset) and only then
   reads the ring entries it covers. A ring entry is taken only from a read
   issued after the avail.idx read has returned all its data.
3. Each entry is accepted when a chain context is free for it and the queue has
   fewer than four accepted jobs that are not yet returned. LAST_AVAIL advances
   by one at each acceptance.
4. When every entry up to the last avail.idx read has been accepted, the queue
   reads avail.idx again. If it has moved, the queue goes on at step 2.
5. Otherwise the queue writes used.flags = 0x0000, waits for that write's B
   response and reads avail.idx once more. If avail.idx has not moved and the
   doorbell latch is clear, the queue becomes idle. Otherwise it writes
   used.flags = 0x0001 and goes on at step 2.

While a queue is busy, NO_NOTIFY stays set in memory. A disabled, draining,
quiesced or faulted queue leaves used.flags as it last wrote it. The block never
reads used.flags, and it may write used.flags and used.idx in one transaction.

Jobs
----

A job is one descriptor chain. Its first descriptor is a device-readable
command descriptor of exactly 64 bytes at a 64-byte aligned address. Then come
one to eight device-writable D descriptors that each hold whole rows of D, and
a device-writable status descriptor of at least 16 bytes ends the chain. The
chain lies in the queue's descriptor table, or the head descriptor carries
INDIRECT and points to a table whose entries chain with NEXT from entry 0. The
used element's id is always the head index as read from the avail ring.

Chain walk and malformed chains
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The walk below is exact. It stops at the first check that fails, and that
check's code becomes the job's status. A malformed chain fails only its own job.

1. Let h be the head index. If h >= S, the code is CHAIN_INDEX.
2. Read descriptor h. If it carries INDIRECT, the code is CHAIN_INDIRECT when it
   also carries NEXT or when its len is 0 or not a multiple of 16. Otherwise
   the chain continues in the table at its addr, with T = len / 16 entries,
   starting at entry 0, with the limit L = min(10, T). The block may read the
   table's first L entries before it knows where the chain ends. The head's
   WRITE flag is ignored. Without INDIRECT the chain starts at descriptor h
   itself, with L = min(10, S).
3. For the descriptor at chain position p (1 for the first):

   a. INDIRECT set gives CHAIN_INDIRECT.
   b. WRITE set at p = 1, or clear at p > 1, gives CHAIN_DIRECTION.
   c. NEXT clear ends the chain with P = p descriptors.
   d. NEXT set at p = L gives CHAIN_LENGTH. This also stops a NEXT loop.
   e. A next index at or above S (direct) or T (indirect) gives CHAIN_INDEX.
   f. Otherwise read the next descriptor and go on with p + 1.

4. P = 1 gives CHAIN_SHORT. A command len other than 64 gives CHAIN_SHORT. A
   status len below 16 gives CHAIN_SHORT. A command addr that is not a multiple
   of 64 gives CMD_ALIGN.
5. Read the command block. An error response gives READ_ERROR. A field check
   that fails gives CMD_INVALID (see Validity).
6. The D descriptors are positions 2 to P - 1. None at all, a D descriptor that
   holds no row, or fewer than M rows in total gives CHAIN_DBUF.

A job has a valid status buffer when the walk reached step 4 with P >= 2 and a
last descriptor of at least 16 bytes. Only such a job gets a status block. An
error response on a descriptor-table read puts the queue into needs-reset. An
error response on an indirect-table read fails the job with READ_ERROR.

The command block
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 10 80

   * - Byte
     - Size
     - Field
   * - 0
     - 2
     - M, rows of A and D (1 to 65,535)
   * - 2
     - 2
     - N, columns of B and D (1 to 65,535)
   * - 4
     - 2
     - K, the inner dimension (1 to 65,535)
   * - 6
     - 2
     - Format word
   * - 8
     - 4
     - lda, in elements
   * - 12
     - 4
     - ldb, in elements
   * - 16
     - 4
     - ldd, in elements of the output format
   * - 20
     - 4
     - Cycle budget in units of 256 cycles, 0 for none
   * - 24
     - 8
     - A address
   * - 32
     - 8
     - B address
   * - 40
     - 8
     - Bias address, N FP32 values
   * - 48
     - 8
     - Scale address, N FP32 values
   * - 56
     - 4
     - Clamp low, FP32
   * - 60
     - 4
     - Clamp high, FP32

.. list-table:: Format word
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Values
   * - 1:0
     - Input format
     - 0 INT8, 1 INT4, 2 E4M3, 3 MXFP4 (both operands)
   * - 2
     - A transposed
     - A is stored K x M
   * - 3
     - B transposed
     - B is stored N x K
   * - 5:4
     - Output format
     - 0 INT32, 1 INT8, 2 E4M3, 3 FP32
   * - 7:6
     - Activation
     - 0 none, 1 ReLU, 2 clamp, 3 invalid
   * - 8
     - Bias enable
     - Add bias[n]
   * - 9
     - Scale enable
     - Multiply by scale[n]
   * - 10
     - Ordered
     - Hold this job's operand reads until every earlier D write of its queue
       has its B response
   * - 15:11
     - Reserved
     - Must be 0

bias[n] and scale[n] are little-endian FP32 values at the bias or scale
address + 4 n, and each vector is read only when enabled. Output elements are 4
bytes (INT32, FP32) or 1 byte (INT8, E4M3), written oe below.

Validity
~~~~~~~~

A command block that fails any of these checks ends the job with CMD_INVALID.
The status detail byte gives the lowest-numbered check that failed.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Detail
     - Failing condition
   * - 1
     - M, N or K is 0
   * - 2
     - A reserved format bit is set
   * - 3
     - The input format is not supported by the build (BUILD0 [23:20])
   * - 4
     - Activation is 3
   * - 5
     - Output INT32 with an E4M3 or MXFP4 input, or with scale, bias or
       activation enabled
   * - 6
     - lda < K (A not transposed) or lda < M (A transposed)
   * - 7
     - ldb < N (B not transposed) or ldb < K (B transposed)
   * - 8
     - ldd < N
   * - 9
     - lda or ldb is odd in INT4 or MXFP4

Operand addresses need no alignment in any format. Every buffer must lie below
2^64, which the block does not check.

Operand layout
~~~~~~~~~~~~~~

A is M x K, B is K x N and D is M x N. Each operand is stored row by row with
its leading dimension ld as the row pitch in elements. Element (i, j) of a
stored matrix with base X lies at byte X + (i ld + j) in INT8 and E4M3. In INT4
and MXFP4 it lies at byte X + floor((i ld + j) / 2), in the low nibble when j is
even and in the high nibble when j is odd (ld is even).

.. list-table::
   :header-rows: 1
   :widths: 30 20 25 25

   * - Operand
     - Stored as
     - Element
     - Leading dimension
   * - A not transposed
     - M x K
     - A[m][k] at (m, k)
     - lda >= K
   * - A transposed
     - K x M
     - A[m][k] at (k, m)
     - lda >= M
   * - B not transposed
     - K x N
     - B[k][n] at (k, n)
     - ldb >= N
   * - B transposed
     - N x K
     - B[k][n] at (n, k)
     - ldb >= K

MXFP4 scales
~~~~~~~~~~~~

An MXFP4 operand has one E8M0 scale byte per 32-element block along K. Block kb
covers k = 32 kb to min(32 kb + 31, K - 1), so there are ceil(K / 32) blocks and
the last one is shorter when K is not a multiple of 32. The scales of an
operand lie right after its element matrix.

.. list-table::
   :header-rows: 1
   :widths: 25 30 45

   * - Operand
     - Scale base
     - Scale byte
   * - A not transposed
     - SA = A + M lda / 2
     - row m, block kb at SA + m ceil(lda / 32) + kb
   * - A transposed
     - SA = A + K lda / 2
     - block kb, column m at SA + kb lda + m
   * - B not transposed
     - SB = B + K ldb / 2
     - block kb, column n at SB + kb ldb + n
   * - B transposed
     - SB = B + N ldb / 2
     - row n, block kb at SB + n ceil(ldb / 32) + kb

D layout
~~~~~~~~

Let W = N oe be the bytes of one D row and pitch = ldd oe the distance between
rows. A D descriptor of length len holds no row when len < W, and otherwise
1 + floor((len - W) / pitch) rows. Rows are given to the D descriptors in chain
order, so descriptor j holds rows first_j onwards, where first_j is the sum of
the rows held by the descriptors before it. D[m][n] lies at
addr_j + (m - first_j) pitch + n oe in the descriptor j that holds row m. Rows
at or beyond M, the bytes between rows and the unused tail of a descriptor are
never written.

Computation
-----------

Number formats
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Format
     - Encoding and value
   * - INT8
     - Two's complement, -128 to 127
   * - INT4
     - Two's complement nibble, -8 to 7
   * - E4M3
     - OCP FP8 variant with no infinity. Bit 7 is the sign, bits 6:3 the
       exponent e (bias 7) and bits 2:0 the fraction f. The magnitude is
       f x 2^-9 for e = 0 and (1 + f / 8) x 2^(e - 7) otherwise. S.1111.111
       (0x7F, 0xFF) is NaN, and the largest magnitude is 448.
   * - E2M1
     - Bit 3 is the sign, bits 2:1 the exponent e (bias 1) and bit 0 the
       fraction f. The magnitude is f x 0.5 for e = 0 and (1 + f / 2) x
       2^(e - 1) otherwise, giving 0, 0.5, 1, 1.5, 2, 3, 4 and 6. There is no
       infinity or NaN.
   * - E8M0
     - Unsigned exponent e, value 2^(e - 127). 0xFF is NaN.
   * - FP32
     - IEEE 754 binary32 with round to nearest even (RNE), subnormal inputs and
       results kept, and 0x7FC0_0000 as the only NaN the block produces

Every FP32 multiply, add and conversion in this section rounds to nearest even
with gradual underflow and overflows to infinity. A NaN result is always
0x7FC0_0000. A sum of +0 and -0 is +0.

Accumulation
~~~~~~~~~~~~

For INT8 and INT4 inputs the raw result is S[m][n] = sum over k of
A[m][k] B[k][n] in 32-bit two's complement with wrap-around. Within the field
limits the sum never wraps.

For E4M3 and MXFP4 inputs each 32-element block kb along K gives an exact
fixed-point sum P of the products A[m][k] B[k][n]. The block's value is
v_kb = RNE_FP32(P) for E4M3 and v_kb = RNE_FP32(P x 2^(sa - 127) x 2^(sb - 127))
for MXFP4, rounded once, where sa and sb are the block's scales for row m of A
and column n of B. An exact zero converts to +0. v_kb is NaN when an E4M3
element of the block's A row or B column is NaN, or when either MXFP4 scale is
0xFF, even if the partner operand is zero. The raw result is folded in
ascending K order, starting from +0.0, with S = RNE_FP32(S + v_kb) for kb = 0 to
ceil(K / 32) - 1.

Post path
~~~~~~~~~

With INT32 output, D is the raw INT32 sum. Every other output runs the steps
below in this order, and a disabled step passes its value on unchanged.

1. Convert to FP32 (an INT32 sum with RNE, an FP32 sum as it is).
2. Multiply by scale[n] if scale is enabled.
3. Add bias[n] if bias is enabled.
4. Apply the activation. ReLU gives +0 for every non-NaN value with the sign
   bit set (including -0 and -inf), 0x7FC0_0000 for NaN, and the value
   otherwise. Clamp gives low if x < low, high if x > high, and x otherwise,
   with IEEE comparisons, so a NaN x stays NaN and a NaN bound has no effect.
   The bounds are returned with their own bits.
5. Convert to the output format.

.. list-table:: Output conversion
   :header-rows: 1
   :widths: 12 88

   * - Output
     - Rule
   * - FP32
     - The value's bits
   * - INT8
     - RNE to an integer, saturated to -128 .. 127. Infinities saturate, NaN
       gives 0 and -0 gives 0.
   * - E4M3
     - RNE at E4M3 precision (3 fraction bits, smallest step 2^-9), with
       magnitudes above 448 after rounding and infinities saturated to +-448
       (0x7E, 0xFE). NaN gives 0x7F. A zero or an underflow keeps its sign
       (0x00, 0x80).

D bytes are little endian in the element size of the output format.

Completion
----------

Status block
~~~~~~~~~~~~

A job with a valid status buffer gets exactly 16 bytes written at its start.

.. list-table::
   :header-rows: 1
   :widths: 10 10 80

   * - Byte
     - Size
     - Field
   * - 0
     - 1
     - Status code
   * - 1
     - 1
     - Detail, 0 unless the code table says otherwise
   * - 2
     - 1
     - Pass retries taken, saturating at 255
   * - 3
     - 1
     - 0
   * - 4
     - 4
     - Cycles used, in units of 256 (see Cycle budget), 0 for a job that issued
       no operand read
   * - 8
     - 8
     - Faulting address, 0 unless the code table says otherwise

.. list-table:: Status codes
   :header-rows: 1
   :widths: 8 18 74

   * - Code
     - Name
     - Meaning, detail and address
   * - 0x00
     - OK
     - D is complete and acknowledged
   * - 0x01
     - ABORTED
     - Aborted by a queue reset or by needs-reset
   * - 0x02
     - BUDGET
     - The cycle budget ran out. Cycles used equals the budget.
   * - 0x03
     - CHECKSUM
     - Detail 1: a pass mismatched again on its retry. Detail 2: a tile-buffer
       parity error at writeback.
   * - 0x04
     - POISON
     - Uncorrectable scratchpad data was used
   * - 0x05
     - READ_ERROR
     - SLVERR or DECERR on a job read. Detail 1 command block, 2 A, 3 B, 4 A
       scales, 5 B scales, 6 bias, 7 scale vector, 8 indirect table. The
       address is the AR address of the burst of the first failing beat.
   * - 0x06
     - WRITE_ERROR
     - SLVERR or DECERR on a D write. Detail 1. The address is the AW address
       of the failing burst.
   * - 0x10
     - CHAIN_INDEX
     - Head or next index out of range
   * - 0x11
     - CHAIN_LENGTH
     - Chain longer than 10 descriptors, the queue or the table
   * - 0x12
     - CHAIN_INDIRECT
     - Misplaced INDIRECT, INDIRECT with NEXT, or a bad table length
   * - 0x13
     - CHAIN_DIRECTION
     - WRITE flag wrong for the position
   * - 0x14
     - CHAIN_SHORT
     - Command length not 64, status shorter than 16, or no status descriptor
   * - 0x15
     - CHAIN_DBUF
     - No D descriptor, one that holds no row, or fewer than M rows
   * - 0x16
     - CMD_ALIGN
     - Command address not 64-byte aligned. The address is the command address.
   * - 0x17
     - CMD_INVALID
     - Detail is the failed check (see Validity)

When a job meets several runtime failures, the first one detected decides its
code. A job that has already failed keeps its code when a queue reset or
needs-reset later aborts it.

Used element
~~~~~~~~~~~~

Every job gets one used element, {id, len}. The id is the head index from the
avail ring, zero-extended to 32 bits. The len is M N oe + 16 for an OK job, 16
for any other job with a valid status buffer, and 0 for a job without one. A
failed status write does not change the used element. It is recorded in the
error log as WRITE_ERROR with the status buffer address.

For a job that does not end OK, every byte of its D rows is unspecified (its old
value, its final value or an intermediate value), and no byte outside its D
rows, its status block and the used ring is written.

Ordering rules
~~~~~~~~~~~~~~

1. avail.idx is read before the ring entries it covers, and read again before a
   queue idles (see Polling and notification).
2. A job's status block and used element are issued only after every D write of
   the job has its B response.
3. used.idx is written only after every D, status and used-element write of
   every job it covers has its B response. Consecutive completions of one queue
   may share one used-element burst and one used.idx write. A queue has at most
   one used.idx write outstanding. used.idx wraps past 65,535.
4. Completions are in acceptance order within a queue and in any order across
   queues.
5. Every available entry becomes exactly one used element. The only exception
   is a used ring that fails while aborted jobs are being returned (see Queue
   reset).
6. After a job fails or aborts, it issues no new request, and the next job of
   its queue issues no operand read until every transaction of the failed job
   has its response. Write bursts whose AW was already issued are completed,
   and their remaining beats may carry all-zero strobes. A failed job, and
   every job of a queue that faults, issues no new address more than 16 cycles
   after the last beat or B response of the failing transaction.
7. With the ordered bit set, a job issues no read of A, B, MX scales, bias or
   scale until every D write of every earlier job of its queue has its B
   response. The bit does not order chain or command-block reads.
8. Jobs use the array in dispatch order. Memory that answers slowly without an
   error is not a fault, so a job whose operand reads or D writes are answered
   slowly also delays the jobs dispatched after it, on every queue. Its cycle
   budget bounds that delay: once the budget expires, the job is aborted as in
   rule 6, its late responses drain on its own queue's ID, and the other queues
   go on.

Cycle budget
------------

A job's cycle count starts in the cycle in which it issues its first read of A,
B, MX scales, bias or scale. It runs until the last D write of the job has its
B response. It pauses while the job's first K step is fully loaded and the job
waits only because passes of another job still occupy the array. When the count
reaches 256 times a nonzero budget, the job aborts with BUDGET. Cycles used is
floor(count / 256), so an OK job reports less than its budget. The count of a
job that fails or is aborted for any other reason stops when the failure or
abort reaches the job, and its cycles used comes from that count. The drain of
its outstanding transactions is not counted.

The count starts inside the block up to 16 cycles before the request's
o_m_axi_arvalid, and stops up to 8 cycles after the B handshake. Take T as the
cycles from that first o_m_axi_arvalid to the last D write's B handshake in a
run with the same seed and no budget, while no other queue has work. Your
testbench must then expect OK when 256 x budget > T + 24, expect BUDGET when
256 x budget <= T, and accept either in between, with cycles used between
floor(T / 256) and floor((T + 24) / 256) for an OK job. When other queues have
work, the pause cannot be seen at the ports. A job must then not be aborted
when 256 x budget > 1.25 T + 24, and its cycles used must not exceed
floor((T' + 24) / 256), where T' is its own port-measured span. A job that
reaches its budget issues no new address more than 16 cycles later.

Interrupts
----------

IRQ_STATUS.PENDING counts completions of the queue. It grows by the number of
completions a used.idx write covers, within 8 cycles after the B handshake of
that write, and saturates at 65,535. An IRQ_ACK write lowers PENDING by COUNT
(down to 0) and clears ERROR when bit 16 is set. ERROR is set when the queue
enters needs-reset.

An acknowledgement and a completion that meet are both applied, the
acknowledgement first. A completion whose B handshake comes in or after the
cycle in which the IRQ_ACK write takes effect is therefore never removed by that
write, even when COUNT exceeds PENDING, and it keeps the interrupt condition
true if it meets the threshold. A completion whose B handshake comes up to 8
cycles before that cycle may be counted on either side of the acknowledgement.
To acknowledge without losing a completion, write the PENDING value you read as
COUNT.

The timer runs while PENDING is nonzero. It restarts from 0 when PENDING leaves
0 and at every IRQ_ACK write. TIMER_EXPIRED is set when the timer reaches a
nonzero IRQ_TIMER, and cleared by any IRQ_ACK write or when PENDING reaches 0.

o_irq[q] = IRQ_CTRL.ENABLE and (ERROR or TIMER_EXPIRED or (THRESHOLD != 0 and
PENDING >= THRESHOLD)). IRQ_STATUS.IRQ shows the same level. o_irq follows the
condition within 8 cycles, and a completion never raises it before the B
handshake of its used.idx write. It stays high until an acknowledgement (or
clearing IRQ_CTRL.ENABLE) makes the condition false. A queue reset leaves
IRQ_CTRL, IRQ_TIMER and IRQ_STATUS unchanged.

Error log and counters
----------------------

The error log is a FIFO of 16 entries. ERR_INFO, ERR_ADDR_LO and ERR_ADDR_HI
show the oldest entry, and ERR_POP removes it. An event that finds the log full
is dropped and counted in ERR_OVERFLOW, even when a pop happens in the same
cycle. Entries of one queue are in event order, and job entries of one queue
are in completion order. The order between entries of different queues is
free.

.. list-table:: Log codes
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Name
     - Event, HEAD and address
   * - 0x01 to 0x17
     - Status code
     - A job returned with a nonzero status, logged when the used.idx write
       that returns it has its B response, so the entry can reach the log a
       few cycles after used.idx shows in memory. HEAD is the head index and
       the address is the status block's faulting address.
       A failed status write adds WRITE_ERROR with the status buffer address.
   * - 0x20
     - RING_CORRUPT
     - avail.idx failed its check. HEAD is the avail.idx read, the address is
       AVAIL + 2.
   * - 0x21
     - RING_READ_ERROR
     - Error response on avail.idx, an avail entry or a descriptor-table read.
       The address is the burst address.
   * - 0x22
     - RING_WRITE_ERROR
     - Error response on a used.flags, used-element or used.idx write. The
       address is that of the first ring field that the failing write carries
       (used.flags, used.idx or the first used element).
   * - 0x23
     - ENABLE_FAILED
     - Enable with a bad size or misaligned ring address
   * - 0x24
     - REG_LOCKED
     - Ring register write ignored. HEAD is the register offset.
   * - 0x25
     - STRAY_RESPONSE
     - Response for no outstanding request. QUEUE is 0, HEAD bits 3:0 are the
       ID and bit 4 is 1 for a B response and 0 for an R beat. It belongs to no
       queue.
   * - 0x26
     - NOT_RETURNED
     - An accepted job that could not be returned because the used ring failed.
       HEAD is its head index.

The address is 0 where none is given. Each stray R beat or B response adds one
entry and one count, so a burst that arrives after a block reset alone fills
the log and the rest of its beats are counted in ERR_OVERFLOW. STRAY_RESPONSE
counts every stray, logged or not. The log takes every event of a cycle
(strays on both channels, a queue event and a register event) in that cycle.

Queue lifecycle
---------------

.. list-table::
   :header-rows: 1
   :widths: 15 30 55

   * - State
     - STATUS
     - Behaviour
   * - Disabled
     - ENABLED, ACTIVE, NEEDS_RESET and RESETTING 0
     - Ring registers writable. Doorbells dropped.
   * - Running
     - ENABLED
     - Polls, accepts and completes jobs
   * - Draining
     - ACTIVE only
     - Entered by clearing ENABLE. Accepts nothing more, finishes and returns
       the accepted jobs on the original ring, and becomes disabled when ACTIVE
       falls after its last used.idx write has its B response. Doorbells
       dropped.
   * - Needs-reset
     - NEEDS_RESET
     - Accepts nothing and drops doorbells and enable writes until a queue
       reset
   * - Resetting
     - RESETTING
     - Carries out a queue reset. Doorbells and enable writes dropped.
   * - Reset done
     - RESET_DONE only
     - Disabled with zero indices after a queue reset. The next enable or
       reset clears RESET_DONE.

Needs-reset
~~~~~~~~~~~

A queue enters needs-reset when avail.idx fails its check, or when an avail.idx,
avail-entry, descriptor-table, used.flags, used-element or used.idx access gets
an error response. The avail.idx check fails when (avail.idx - LAST_AVAIL) mod
2^16 > S, or when (avail.idx - previous avail.idx read) mod 2^16 > S, which
catches an index moving backwards. The previous value is 0 after a queue reset.

Entering needs-reset aborts every accepted job of the queue at once, as a queue
reset does, and sets IRQ_STATUS.ERROR. While the used ring works, the aborted
jobs are returned at once. After a used-ring error they are held and returned
by the queue reset. Other queues are not affected.

Queue reset
~~~~~~~~~~~

You start a queue reset by writing CTRL.RESET = 1. ENABLED and RESET_DONE clear
and RESETTING sets at once. The block then stops the queue's walk, drops the
data of every outstanding read of the queue as it arrives, and aborts every
accepted job. It returns every accepted job in acceptance order, with OK if the
job had finished, its earlier code if it had failed and ABORTED otherwise.
These returns take one round of status and used-element writes followed by one
used.idx write. Apart from these returns, the queue issues no new address more
than 64 cycles after CTRL.RESET takes effect. A job whose walk had not yet
found a valid status buffer returns with len 0. When no transaction of the
queue is outstanding, the block sets LAST_AVAIL, USED_IDX, the previous
avail.idx and the doorbell latch to 0, clears NEEDS_RESET, ENABLE_FAILED,
LAST_ERROR and RESETTING, and sets RESET_DONE. The queue is then disabled. If
the used ring fails during the returns, the returns stop, and the log records
RING_WRITE_ERROR and one NOT_RETURNED per job left.

After RESET_DONE you read the returned used elements, clear avail.idx,
used.flags and used.idx in memory, rewrite the ring registers if you want, and
enable the queue again.

Quiesce and idle
~~~~~~~~~~~~~~~~

Setting CTRL.QUIESCE stops every queue from reading avail.idx or ring entries
and from accepting entries. Accepted jobs go on, finish and are returned, and a
queue reset still runs. Doorbells to enabled queues are latched. Clearing
QUIESCE acts as a doorbell to every enabled queue. A queue that is disabled,
quiesced or faulted issues no new avail.idx or ring-entry read and no new
used.flags write more than 16 cycles after the register write takes effect or
after the last beat or B response of the failing transaction. A used.flags
write queued before a disable, quiesce or fault may still be issued.
STATUS.IDLE is 1 when no memory-port read or write is outstanding or waiting to
be issued and no accepted job is unreturned in any queue.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Doorbell to a disabled, draining, resetting or needs-reset queue
     - Dropped
   * - Doorbell to a busy enabled queue, or during quiesce
     - Latched (see Polling and notification)
   * - Ring register write while the queue is enabled, draining, resetting or
       in needs-reset
     - Ignored and logged as REG_LOCKED
   * - ENABLE cleared with jobs accepted or walking
     - Draining. Accepted jobs finish and are returned on the original ring.
   * - ENABLE set while draining or disabled
     - The enable check runs. On success the queue runs on the same rings and
       the enable acts as a doorbell.
   * - ENABLE set while already enabled
     - No effect
   * - RESET and ENABLE written together
     - The reset runs and the enable is ignored. The queue ends disabled.
   * - RESET while resetting, or ENABLE while resetting or in needs-reset
     - Ignored
   * - A needs-reset cause whose response comes less than 8 cycles before a
       queue reset takes effect
     - The reset runs and ends with NEEDS_RESET clear. The cause may go
       unlogged.
   * - Read and write of one register in the same cycle
     - The read returns the value from before the write
   * - RC read and an increment in the same cycle
     - The read returns the old value and the register holds 1
   * - IRQ_ACK and a completion in the same cycle
     - Both applied, the acknowledgement first (see Interrupts)
   * - ERR_POP and a new event on a full log in the same cycle
     - The entry is popped and the event is dropped and counted
   * - A job's operand overlaps the D of an earlier job of its queue
     - Order free unless the ordered bit is set
   * - A job's operand overlaps the D of a job of another queue
     - Order free
   * - Two jobs of one queue write the same D bytes
     - The later job's values remain
   * - Two jobs of different queues write the same D bytes
     - Order free
   * - A job's D overlaps its own operands, vectors or command block
     - D is unspecified
   * - Completions, or acceptances waiting for a context, of different queues
     - Order free, but no waiting queue is passed over twice by another queue
   * - Log events of different queues in the same cycle
     - Order free

Block reset and integration
---------------------------

While i_rst_n is low, no port accepts or offers a transfer. The AXI4-Lite
ready and valid outputs, every o_m_axi valid output, o_m_axi_rready,
o_m_axi_bready and o_irq are 0. The reset returns every register to its reset
value, every queue to disabled with zero indices, and empties the error log.
The block writes no host memory until a queue is enabled. A register access in
the first cycle after i_rst_n rises is served normally.

After reset the block writes every scratchpad line once with zero data before
any job uses the scratchpad, and STATUS.SPAD_READY rises when this is done,
about 1,100 cycles in the server build. Queues can be enabled and jobs accepted
meanwhile, and their operand reads wait. Scratchpad contents from before a reset
never reach a result or a counter.

AXI cannot abandon a burst. You must therefore assert i_rst_n together with the
interconnect's reset of both the register and the memory port, or only after
setting CTRL.QUIESCE and reading STATUS.IDLE = 1. If you reset the block alone
while transactions are outstanding, responses that arrive afterwards are
dropped and logged as STRAY_RESPONSE while no new request of their ID is
outstanding, so enable no queue until every such response has arrived. A write
burst whose W beats were not all sent is never completed.

Reliability
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - What you see
   * - Single-bit scratchpad error
     - Corrected. ECC_CORRECTED grows by one for each corrected codeword read,
       so a codeword read twice before it is repaired counts twice. Results are
       unchanged.
   * - Double-bit scratchpad error
     - ECC_UNCORRECTABLE grows. A job that uses the data, on a first pass or a
       retry, fails with POISON. Data that no job uses has no effect on jobs.
   * - Checksum or parity mismatch on a pass
     - CSUM_MISMATCH grows by one. On a first pass TILE_RETRY and the status
       retry count also grow by one and the pass is recomputed once from the
       scratchpad. A second mismatch on the same pass fails the job with
       CHECKSUM detail 1.
   * - Tile-buffer parity error at writeback
     - The job fails with CHECKSUM detail 2
   * - Scrubbing
     - With SCRUB_CTRL.ENABLE set, one line is read every INTERVAL cycles
       (16 to 16,777,215), later when the line's bank is busy. Corrected
       codewords are written back and SCRUB_COUNT counts full sweeps.
       Codewords that the scrubber finds corrected or uncorrectable are counted
       in ECC_CORRECTED and ECC_UNCORRECTABLE as above, and also in
       SCRUB_CORRECTED and SCRUB_UNCORRECTABLE.
   * - Double-bit error found by the scrubber
     - The codeword is left as it is, so a job that reads it still sees the
       poison. The scrubber does not know whether a job owns the line, so the
       error alone fails no job, adds no log entry and touches no queue. It is
       counted again on every sweep until a write replaces the codeword.

In the fault-injection campaign an upset is a miss when the job reports OK but
D differs from the model, or when the job hangs. Detected, corrected and
harmless upsets are not misses.

Inside the accumulator, an upset of a lane stash entry's column or value, or of
a preload counter while its preload runs, is seen as a parity mismatch on the
pass that the entry or the preload belongs to (see the table above). An upset
of a stash pointer or of the slot of a stash entry is corrected and has no
visible effect.

Limits
------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Limit
     - Value
   * - Queue size
     - Power of two, 1 to 32,768
   * - Accepted jobs not yet returned, per queue (LAST_AVAIL - USED_IDX)
     - 4
   * - Chain contexts, all queues
     - 8
   * - Descriptors per chain
     - 10 (1 command, 1 to 8 D, 1 status)
   * - Memory reads / writes outstanding
     - 64 / 32
   * - M, N, K
     - 1 to 65,535
   * - Error log entries
     - 16

You must never have more than S entries made available and not yet returned.
The block checks this only through the avail.idx check.

Performance targets
-------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Target
     - Measured as
   * - MAC utilization of at least 85 % on a 512 x 512 x 1024 INT8 job (server
       build), with 250-cycle read latency and 10 % random ready backpressure
     - At most 154,202 cycles from the first operand o_m_axi_arvalid to the
       last D write's B handshake
   * - At most 200 cycles between the last MAC of one queued 256 x 256 x 256
       INT8 job and the first MAC of the next
     - The span (first operand o_m_axi_arvalid to last D write B handshake) of
       two such jobs queued together exceeds the span of one by at most 8,392
       cycles
   * - A faulted or reset queue is idle within 1,000 cycles of its last
       outstanding response
     - From the last response to a request issued before the fault or reset,
       to the B handshake of the queue's last used.idx write, with write
       responses within 250 cycles
   * - A job on another queue meanwhile keeps at least 80 % of its solo
       throughput
     - Its span is at most 1.25 times its solo span
   * - At least 99 % of single-bit upsets forced into array, accumulator and
       feeder registers in integer modes are detected or corrected
     - The campaign prints every miss

Ring protocol model findings
----------------------------

Two Murphi models check the ring protocol (``make model``). The message model
has one queue of size 2 with indices modulo 4, three jobs, one context, one
disable and one reset per run. It leaves out the second queue, the chain walk,
AXI errors, indirect tables and interrupts. The pipeline model runs cycle by
cycle with three contexts, two queues with return FIFOs of depth 2, a queue
reset or none per queue and at most two ring faults. It leaves out the ordered
bit, disable, doorbells, write credits, malformed chains and D-write errors.
Both check ownership, order, loss and duplication, and deadlock. The rules
below came out of them and hold for the block.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case found by the models
     - Rule
   * - A queue reset or used-ring error lands in the cycle the walker accepts
       the queue's next entry. A one-cycle abort misses the new context, which
       is never dispatched or returned, and the reset never finishes.
     - The abort of a queue is a level held for the whole reset or needs-reset
       state and covers every context the queue owns, including one accepted
       in the same cycle.
   * - A released context still named by its return record is reused by
       another queue, and that queue's reset aborts the other job.
     - A released context's result is kept in its return record without the
       context number. An abort reaches only contexts the queue owns.
   * - A context released at abort while one of its reads is in flight starts
       a new transaction under the same tag, and the stale response is taken
       for the new one.
     - A context is released only after every transaction it issued has its
       response or has been marked dead.
   * - The walker idles after clearing NO_NOTIFY without reading avail.idx
       again, and a job posted in between is never seen.
     - A queue idles only after an avail.idx read issued after the clear's B
       response, with the doorbell latch clear.
   * - Work is posted and the doorbell rung while the queue is disabled.
     - A successful enable acts as a doorbell.
   * - A disable between an entry read and its acceptance, followed by a
       rewind of the consumed index, accepts a job twice.
     - Disable never moves LAST_AVAIL back. Entries read but not accepted are
       read again after the next enable.
   * - A stale avail.idx response of the old ring answers the first read after
       reset done.
     - Reset done waits for every read and write of the queue, dead or not.
   * - A used-ring error during the returns of a reset.
     - The returns stop, each job left is logged as NOT_RETURNED and reset done
       still follows. This is the only way a job is not returned.
   * - Two queues in needs-reset hold contexts while a third queue waits.
     - Entering needs-reset aborts every accepted job of the queue, and the
       four-job limit keeps contexts free for other queues.

