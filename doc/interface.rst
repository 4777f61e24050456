==================================
Arneb-ATTN interface specification
==================================

Arneb-ATTN computes decode attention over a paged key-value cache. A job is one
decode step of one sequence, layer and KV head, or a chunk of consecutive tokens
of it with a causal mask between them. It appends the new tokens' K and V to the
sequence's cache, attends the keys that its layer allows, and writes BF16 output
for up to 16 query heads that share the KV head. You control the engine
through registers on an AXI4-Lite port and through submission and completion rings
in device memory. Descriptors, block tables, queries, new K and V, outputs and
completion records travel on one 128-bit AXI4 manager (``m_axi_sys``). KV pages are
read and appended on two 512-bit AXI4 managers (``m_axi_kv0`` and ``m_axi_kv1``).

This document specifies what you see at the ports and registers. It is written so
that a testbench and a reference model can be built from it without the RTL.
`Implementation status`_ lists what the RTL builds.


Sizes and conventions
=====================

Every size below is a field of the configuration struct ``arn_pkg::cfg_t``, which
is the value parameter ``CFG`` of ``arn_top``. Targets hold at the defaults. The
simulation configuration ``CFG_SIM`` differs only in ``POOL_PAGES`` (2,048).

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Field
     - Default
     - What you see
   * - ``NUM_SEQ``
     - 256
     - Sequence numbers 0 to 255 (0 to ``NUM_SEQ`` - 1 at a smaller configuration)
   * - ``NUM_RINGS``
     - 4
     - Submission and completion ring pairs
   * - ``MAX_LAYERS``
     - 64
     - Layers 0 to 63
   * - ``MAX_KV_HEADS``
     - 16
     - KV heads 0 to 15 in each layer
   * - ``POOL_PAGES``
     - 65,536
     - Largest size of each pool
   * - ``HZ_ENTRIES``
     - 64
     - Local pool margin kept out of reservations
   * - ``JOB_SLOTS``
     - 32
     - Jobs in the pipeline at once, and the range of append AWID values
   * - ``KV_OUTSTANDING``
     - 32
     - Reads outstanding on each KV port, and the range of their ARID values
   * - ``HEAD_DIM``
     - 128
     - Elements in every query, key, value and output row
   * - ``HEADS_PER_PASS``
     - 8
     - Query rows computed in one pass over the pages
   * - ``MAX_CHUNK``
     - 256
     - Largest chunk length ``C`` of a JOB, at most 256
   * - ``STAGING_SLOTS``
     - 32
     - Not visible except through performance
   * - ``TC_ENTRIES``
     - 512
     - Entries of the translation cache, visible through performance and through
       which block-table reads reach memory (see `Errors`_)

Every structure in memory is little endian. BF16 and FP32 are the IEEE-754 based
formats. FP8 is E4M3 with exponent bias 7, a largest finite value of 448,
subnormals, no infinities, and NaN encoded as ``S.1111.111``. Addresses are 48
bits wide, and the upper 16 bits of every 64-bit address field in memory are
ignored.

A position ``t`` is the index of a token in its sequence, counted from 0. A
logical page ``p`` holds positions ``32p`` to ``32p+31``, and a position's row is
``t mod 32``. Division in this document is integer division.


Clock and reset
===============

The engine runs on ``clk_i`` at 400 MHz, and every port is synchronous to it.
There is one clock and one reset domain, and a reset applies to the whole
engine. ``rst_ni`` is active low and asserted asynchronously.
Its release is synchronized, so the engine leaves reset on the second rising edge
of ``clk_i`` after ``rst_ni`` rises.

While the engine is in reset, every VALID and READY that it drives is low, and no
port accepts or starts a transfer. ``irq_ring`` and ``irq_error`` are low. A
request that you present during reset or in the first cycle after it simply waits
until the engine raises READY.

A reset abandons every transaction in flight on the three managers. You must reset
the interconnect and the memory with the engine, because a response that arrives
after reset for a request issued before it is a protocol error. Memory is not
changed by a reset, but a write that was in flight may have been partly done.

After reset the engine is in the following state.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - State after reset
   * - Registers
     - Reset values of `Register map`_. The scale table is not reset
   * - Both configuration banks
     - Layer table and ``NUM_LAYERS`` zero. ``EPOCH`` is 0
   * - Pools
     - Not initialized. ``POOL_READY`` is 0, every free and committed count is 0
   * - Sequences
     - All 256 closed, with no flag set
   * - Rings
     - Disabled, indices 0, not halted
   * - Errors and interrupts
     - ``ERR_STATUS`` 0, log empty, interrupts low
   * - ``STATUS.IDLE``
     - 1

Because every sequence is closed after reset, the pages that block tables in memory
name are meaningless. You must clear the block tables of a sequence (every entry
0) before you open it again, and you must initialize the pools before the first
descriptor.


Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 22 10 12 56

   * - Port
     - Kind
     - Width
     - Use
   * - ``clk_i``
     - in
     - 1
     - Clock, 400 MHz
   * - ``rst_ni``
     - in
     - 1
     - Reset, active low, asynchronous assertion
   * - ``s_axil_*``
     - AXI4-Lite subordinate
     - 32-bit data, 16-bit address
     - AXI4-Lite register port
   * - ``m_axi_sys_*``
     - AXI4 manager
     - 128-bit data, 48-bit address, 4-bit ID
     - Descriptors, block tables, queries, new K and V, outputs, records
   * - ``m_axi_kv0_*``
     - AXI4 manager
     - 512-bit data, 48-bit address, 6-bit ID
     - Page reads, K appends, copy-on-write reads and writes of K rows
   * - ``m_axi_kv1_*``
     - AXI4 manager
     - 512-bit data, 48-bit address, 6-bit ID
     - Page reads, V appends, copy-on-write reads and writes of V rows
   * - ``irq_ring[3:0]``
     - out
     - 4
     - Level, bit ``i`` high while completion ring ``i`` holds unconsumed records
   * - ``irq_error``
     - out
     - 1
     - Level, high while an enabled error status bit is set

The AXI signals carry the standard names with the port as prefix, and the
following table lists them per channel. Signals marked in are inputs of the
engine. On the managers ``awid``, ``bid``, ``arid`` and ``rid`` are as wide as the
ID of the port in the table above, ``wdata`` and ``rdata`` are as wide as its
data, and ``wstrb`` has one bit per data byte (16 on ``m_axi_sys``, 64 on the KV
ports).

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Channel
     - Signals (width)
   * - s_axil AW
     - ``awaddr`` (16), ``awprot`` (3, ignored), ``awvalid``, ``awready`` (out)
   * - s_axil W
     - ``wdata`` (32), ``wstrb`` (4), ``wvalid``, ``wready`` (out)
   * - s_axil B
     - ``bresp`` (2, out), ``bvalid`` (out), ``bready``
   * - s_axil AR
     - ``araddr`` (16), ``arprot`` (3, ignored), ``arvalid``, ``arready`` (out)
   * - s_axil R
     - ``rdata`` (32, out), ``rresp`` (2, out), ``rvalid`` (out), ``rready``
   * - manager AW
     - ``awid``, ``awaddr`` (48), ``awlen`` (8), ``awsize`` (3), ``awburst`` (2),
       ``awlock``, ``awcache`` (4), ``awprot`` (3), ``awvalid``, ``awready`` (in)
   * - manager W
     - ``wdata``, ``wstrb``, ``wlast``, ``wvalid``, ``wready`` (in)
   * - manager B
     - ``bid`` (in), ``bresp`` (2, in), ``bvalid`` (in), ``bready``
   * - manager AR
     - ``arid``, ``araddr`` (48), ``arlen`` (8), ``arsize`` (3), ``arburst`` (2),
       ``arlock``, ``arcache`` (4), ``arprot`` (3), ``arvalid``, ``arready`` (in)
   * - manager R
     - ``rid`` (in), ``rdata`` (in), ``rresp`` (2, in), ``rlast`` (in),
       ``rvalid`` (in), ``rready``

Register port
-------------

Reads and writes are independent, and each has at most one response outstanding.
AW and W may arrive in either order. Byte strobes apply to every writable field.
Address bits [1:0] are ignored. An address that names no register reads 0, ignores
writes, and responds OKAY. Every response is OKAY.

Manager ports
-------------

Every burst is INCR, never crosses a 4 KB boundary, and carries ``AxLOCK`` 0,
``AxCACHE`` 0b0011 and ``AxPROT`` 0. The engine accepts responses of different IDs
in any order, and read beats of different IDs may interleave on every manager. The
engine keeps the data of each burst apart by its ID.

The engine holds room for all the data of a read before it issues the address, and
it takes R without waiting for another transfer to complete. On the KV ports
``RREADY`` rises on the rising edge after the engine leaves reset, before it can
issue a read, and then stays high until the next reset. ``BREADY``, and ``RREADY``
on ``m_axi_sys``, may be low for a few cycles, but they never wait for another
transfer to complete.

.. list-table:: Use of ``m_axi_sys``
   :header-rows: 1
   :widths: 20 14 66

   * - Traffic
     - ID
     - Form
   * - Descriptor reads
     - AR 0
     - Up to four 64 B descriptors in one burst, never past the end of the ring
   * - Block-table reads
     - AR 1
     - 16 B beats
   * - New K and V reads
     - AR 2
     - 256 B per token
   * - Query reads
     - AR 3
     - 256 B per query row, only the job's rows
   * - Block-table writes
     - AW 0
     - 16 B beats, partial strobes allowed
   * - Outputs and records
     - AW 1
     - Full strobes, bursts of at most 64 beats

Beats on ``m_axi_sys`` are 16 B (``AxSIZE`` 4). Query reads have the lowest
priority among the reads. Whether a job's block-table reads go ahead of its
query and new K and V reads is free. The header line and the entry lines of a
local table are issued together, and none waits for the data of another.

.. list-table:: Use of ``m_axi_kv0`` and ``m_axi_kv1``
   :header-rows: 1
   :widths: 20 14 66

   * - Traffic
     - ID
     - Form
   * - Page reads
     - AR 0 to 31
     - Live rows only, at most 1 KB, on 256 B boundaries, never crossing a 1 KB
       boundary. K rows and V rows are never in one burst. Either port may be used
   * - K append
     - AW job slot
     - The K rows of one append on ``m_axi_kv0``, whole rows in bursts of at most
       1 KB that never cross a 1 KB boundary, full strobes. A one-token job
       writes one row, 256 B (BF16, ``AWLEN`` 3) or 128 B (FP8, ``AWLEN`` 1)
   * - V append
     - AW job slot
     - The same rows of the V half, on ``m_axi_kv1``
   * - Copy-on-write
     - AW job slot
     - Whole rows of the new page, at most 1 KB per burst, never crossing 1 KB,
       full strobes, on either port

Beats on the KV ports are 64 B (``AxSIZE`` 6). A page read burst in an FP8 page can
include one dead row next to a live one, because FP8 rows come in pairs of 256 B.


Register map
============

Access types are RO (read only), RW (read and write), W1C (write 1 to clear) and
W1P (write 1 to start an action, reads 0). Bits that a table does not list are
reserved, read 0 and ignore writes. Registers marked shadow belong to the
configuration that the next COMMIT makes active (see `Configuration and epochs`_).

Global registers
----------------

.. list-table::
   :header-rows: 1
   :widths: 9 24 10 8 12 37

   * - Offset
     - Register and field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x000
     - ``ID``
     - [31:0]
     - RO
     - 0x41524E42
     - ASCII "ARNB"
   * - 0x004
     - ``VERSION``
     - [31:0]
     - RO
     - 0x00010000
     - Major version in [31:16], minor in [15:0]
   * - 0x008
     - ``CTRL.ENABLE``
     - [0]
     - RW
     - 0
     - Descriptors are read from the rings only while set
   * -
     - ``CTRL.POOL_INIT``
     - [1]
     - W1P
     - 0
     - Initialize both pools from the pool size registers
   * - 0x00C
     - ``STATUS.POOL_READY``
     - [0]
     - RO
     - 0
     - Pools are initialized
   * -
     - ``STATUS.INIT_BUSY``
     - [1]
     - RO
     - 0
     - Pool initialization in progress
   * -
     - ``STATUS.COMMIT_BUSY``
     - [2]
     - RO
     - 0
     - A window change is held for its flip, or the shadow is being refreshed
       after a flip. Shadow writes are dropped
   * -
     - ``STATUS.IDLE``
     - [3]
     - RO
     - 1
     - No job or command is in progress and no descriptor is waiting in the engine
   * -
     - ``STATUS.REMAP_BUSY``
     - [4]
     - RO
     - 0
     - Rings of a local layer are still being remapped after a window change
   * - 0x010
     - ``EPOCH``
     - [15:0]
     - RO
     - 0
     - Epoch of the active configuration, wraps at 2^16
   * - 0x014
     - ``KV_BASE_LO``
     - [31:0]
     - RW
     - 0
     - Base of the KV page area, bits [31:0]. Bits [13:0] must be 0
   * - 0x018
     - ``KV_BASE_HI``
     - [15:0]
     - RW
     - 0
     - Base of the KV page area, bits [47:32]
   * - 0x01C
     - ``PAGE_CFG.PAGE_16K``
     - [0]
     - RW
     - 0
     - Pages are 16 KB when set and 8 KB when clear
   * -
     - ``PAGE_CFG.BT_TABLE_LOG2``
     - [12:8]
     - RW
     - 0
     - Size of one block table in bytes as a power of two, 8 to 20
   * - 0x020
     - ``NUM_LAYERS`` (shadow)
     - [6:0]
     - RW
     - 0
     - Layers in use, 0 to 64
   * - 0x024
     - ``POOL_LOCAL_SIZE``
     - [16:0]
     - RW
     - 0
     - Pages in the local pool, at most ``POOL_PAGES``
   * - 0x028
     - ``POOL_GLOBAL_SIZE``
     - [16:0]
     - RW
     - 0
     - Pages in the global pool, at most ``POOL_PAGES``
   * - 0x02C
     - ``POOL_LOCAL_FREE``
     - [16:0]
     - RO
     - 0
     - Pages on the local free list
   * - 0x030
     - ``POOL_GLOBAL_FREE``
     - [16:0]
     - RO
     - 0
     - Pages on the global free list
   * - 0x034
     - ``POOL_LOCAL_COMMITTED``
     - [16:0]
     - RO
     - 0
     - Local pages promised to open sequences
   * - 0x038
     - ``MAX_CHUNK``
     - [8:0]
     - RO
     - ``MAX_CHUNK``
     - The configuration's ``MAX_CHUNK``, the largest chunk length that a JOB
       may carry
   * - 0x040
     - ``ERR_STATUS``
     - [18:0]
     - W1C
     - 0
     - Bit ``n`` for status code ``n`` (3 to 11), bit 16 for a ring halt, bit 17 for
       a dropped shadow write, bit 18 for a remap error
   * - 0x044
     - ``ERR_ENABLE``
     - [18:0]
     - RW
     - 0
     - ``irq_error`` is high while ``ERR_STATUS & ERR_ENABLE`` is not 0
   * - 0x048
     - ``ERR_LOG0.CODE``
     - [7:0]
     - RO
     - 0
     - Status code of the first logged error, 0x11 for a dropped shadow write
   * -
     - ``ERR_LOG0.OPCODE``
     - [15:8]
     - RO
     - 0
     - Opcode of the descriptor, 0 where there is none
   * -
     - ``ERR_LOG0.SEQ``
     - [23:16]
     - RO
     - 0
     - Low 8 bits of the descriptor's ``seq``
   * -
     - ``ERR_LOG0.RING``
     - [25:24]
     - RO
     - 0
     - Ring of the descriptor
   * -
     - ``ERR_LOG0.VALID``
     - [31]
     - RO
     - 0
     - The log holds an error. Any write to ``ERR_LOG0`` clears the log
   * - 0x04C
     - ``ERR_LOG1.INFO``
     - [31:0]
     - RO
     - 0
     - Detail of the logged error, see `Errors`_

Ring registers
--------------

Ring ``i`` (0 to 3) has its registers at 0x100 + 0x40 × ``i`` plus the offset
below. The four indices are free-running 16-bit counters, and the slot of an index
is the index modulo the ring size. Entries pending are tail minus head modulo 2^16.

.. list-table::
   :header-rows: 1
   :widths: 9 24 10 8 8 41

   * - Offset
     - Register and field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x00
     - ``SQ_BASE_LO``
     - [31:0]
     - RW
     - 0
     - Submission ring base, bits [31:0]. Bits [5:0] must be 0
   * - 0x04
     - ``SQ_BASE_HI``
     - [15:0]
     - RW
     - 0
     - Submission ring base, bits [47:32]
   * - 0x08
     - ``RING_SIZE.SIZE_LOG2``
     - [3:0]
     - RW
     - 0
     - Entries in each of the two rings as a power of two, 2 to 12
   * - 0x0C
     - ``SQ_TAIL``
     - [15:0]
     - RW
     - 0
     - Doorbell. You write the index past your last descriptor
   * - 0x10
     - ``SQ_HEAD``
     - [15:0]
     - RO
     - 0
     - Index past the last descriptor the engine has read. Slots behind it are free
   * - 0x14
     - ``CQ_BASE_LO``
     - [31:0]
     - RW
     - 0
     - Completion ring base, bits [31:0]. Bits [4:0] must be 0
   * - 0x18
     - ``CQ_BASE_HI``
     - [15:0]
     - RW
     - 0
     - Completion ring base, bits [47:32]
   * - 0x1C
     - ``CQ_HEAD``
     - [15:0]
     - RW
     - 0
     - Index past the last record you have consumed
   * - 0x20
     - ``CQ_TAIL``
     - [15:0]
     - RO
     - 0
     - Index past the last record the engine has written
   * - 0x24
     - ``RING_CTRL.ENABLE``
     - [0]
     - RW
     - 0
     - Descriptors are read from this ring only while set
   * -
     - ``RING_CTRL.RESET``
     - [1]
     - W1P
     - 0
     - Zero the four indices and clear the halt
   * -
     - ``RING_CTRL.WEIGHT``
     - [11:8]
     - RW
     - 0
     - Share of this ring in the weighted round robin, 0 acts as 1
   * - 0x28
     - ``RING_STATUS.HALTED``
     - [0]
     - RO
     - 0
     - The ring has stopped after an error
   * -
     - ``RING_STATUS.HALT_CODE``
     - [15:8]
     - RO
     - 0
     - Status code of the error that halted the ring

Layer table and scale table
---------------------------

The layer table and the scale table are shadow registers. Layer ``L`` (0 to 63)
has its entry at 0x1000 + 0x10 × ``L``. Layer ``L`` and KV head ``h`` have scale
entry ``n`` = 16 × ``L`` + ``h`` at 0x2000 + 8 × ``n``. You must write every scale
entry that a committed FP8 layer uses, because the scale table is not reset.

.. list-table::
   :header-rows: 1
   :widths: 9 24 10 8 8 41

   * - Offset
     - Register and field
     - Bits
     - Access
     - Reset
     - Meaning
   * - +0x0
     - ``LAYER_CFG.KIND``
     - [0]
     - RW
     - 0
     - 0 global layer, 1 local (sliding window) layer
   * -
     - ``LAYER_CFG.FMT``
     - [1]
     - RW
     - 0
     - KV format, 0 BF16, 1 FP8 E4M3
   * -
     - ``LAYER_CFG.KV_HEADS``
     - [8:4]
     - RW
     - 0
     - KV heads of the layer, 1 to 16
   * -
     - ``LAYER_CFG.SINKS``
     - [22:16]
     - RW
     - 0
     - Sink tokens ``S`` of a local layer, 0 to 64
   * - +0x4
     - ``LAYER_WINDOW.WINDOW``
     - [15:0]
     - RW
     - 0
     - Window ``W`` of a local layer, 1 to 32,768
   * - +0x8
     - ``LAYER_SM_SCALE``
     - [31:0]
     - RW
     - 0
     - Softmax scale, FP32
   * - 0x2000 + 8n
     - ``K_SCALE``
     - [31:0]
     - RW
     - none
     - K dequantization scale of an FP8 layer, FP32
   * - 0x2004 + 8n
     - ``V_SCALE``
     - [31:0]
     - RW
     - none
     - V dequantization scale of an FP8 layer, FP32

The scales apply to FP8 layers only. A BF16 layer uses 1.0 for both, whatever the
table holds. ``WINDOW`` and ``SINKS`` are ignored for a global layer.

At a configuration with fewer layers or KV heads (``MAX_LAYERS`` and
``MAX_KV_HEADS`` must be powers of two), the layer entries of layers at or
above ``MAX_LAYERS``, and the scale entries of such layers or of heads at or
above ``MAX_KV_HEADS``, are no registers. They read 0 and ignore writes.

Rules for the global registers
------------------------------

``KV_BASE``, ``PAGE_CFG`` and the pool sizes may be written only while no
sequence is open and the engine is idle. The engine does not check this, and the
result of a change at another time is not defined. A POOL_RESIZE changes both
size registers at its flip, and a later ``POOL_INIT`` uses the values they then
hold.

Writing 1 to ``CTRL.POOL_INIT`` sets ``INIT_BUSY`` and clears ``POOL_READY``. The
global pool is then filled with page IDs 0 to ``POOL_GLOBAL_SIZE`` - 1 and the
local pool with IDs ``POOL_GLOBAL_SIZE`` to ``POOL_GLOBAL_SIZE`` +
``POOL_LOCAL_SIZE`` - 1. The committed count becomes 0. When it is done,
``INIT_BUSY`` clears and ``POOL_READY`` is set. Each pool then hands out its IDs in
increasing order until a page returns to it, and in an order that is not specified
after that. No descriptor is dispatched while ``POOL_READY`` is clear. You may
start ``POOL_INIT`` only while no sequence is open and the engine is idle. A write
of ``POOL_INIT`` while ``INIT_BUSY`` is set is ignored.

``ERR_STATUS`` bits are set by the engine and cleared by writing 1. The log in
``ERR_LOG0`` and ``ERR_LOG1`` captures the first error after it was last cleared
and keeps it until you write ``ERR_LOG0``.


Memory layouts
==============

Rings
-----

A submission ring is an array of descriptors of 64 B at ``SQ_BASE``, and the
paired completion ring is an array of the same number of 32 B records at
``CQ_BASE``. The number of entries (the ring size) is 2 to the power
``SIZE_LOG2``. Descriptor ``i`` of a ring is at ``SQ_BASE`` + 64 ×
(``i`` mod size) and record ``i`` at ``CQ_BASE`` + 32 × (``i`` mod size).

To submit, you write descriptors into the slots from ``SQ_TAIL`` on and then write
the new ``SQ_TAIL``. Entries pending must not exceed the ring size. The engine
reads pending descriptors, advances ``SQ_HEAD``, and dispatches them in ring order.
To consume records, you read the records from ``CQ_HEAD`` up to ``CQ_TAIL`` and
then write the new ``CQ_HEAD``.

Every descriptor produces one record in the paired completion ring. Records are
written in completion order, which can differ from the submission order, and you
match a record to its descriptor by its tag. Records of a ring take consecutive
slots in the order in which they are written, and ``CQ_TAIL`` passes a slot only
when the B responses of its record and of every earlier record of the ring have
returned. The engine dispatches a descriptor
only while the records it still owes to that ring, plus ``CQ_TAIL`` - ``CQ_HEAD``,
stay below the ring size, so a record never overwrites one that you have not
consumed. A ring whose records you do not consume stops, which is not an error.

Bit 0 of a record's ``flags`` is the phase. It is bit ``SIZE_LOG2`` of the index at
which the record was written, so it is 0 in the first pass through the ring after
a ring reset, 1 in the second, and so on.

Descriptor
----------

.. list-table::
   :header-rows: 1
   :widths: 10 8 14 68

   * - Byte
     - Size
     - Field
     - Meaning
   * - 0
     - 1
     - ``opcode``
     - See `Opcodes and status codes`_
   * - 1
     - 1
     - ``num_heads``
     - JOB: query heads, 1 to 16
   * - 2
     - 1
     - ``layer``
     - JOB: layer
   * - 3
     - 1
     - ``kv_head``
     - JOB: KV head
   * - 4
     - 4
     - ``tag``
     - Any value, returned in the record
   * - 8
     - 2
     - ``seq``
     - Sequence, 0 to 255 (FORK: the parent)
   * - 10
     - 2
     - ``seq2``
     - FORK: the child
   * - 12
     - 4
     - ``arg``
     - JOB: position ``t`` of the first token. OPEN: initial length ``n``.
       POOL_RESIZE: page count in [30:0] and direction in [31]
   * - 16
     - 8
     - ``addr0``
     - JOB: queries. OPEN and FORK: block-table base of the new sequence
   * - 24
     - 8
     - ``addr1``
     - JOB: new K
   * - 32
     - 8
     - ``addr2``
     - JOB: new V
   * - 40
     - 8
     - ``addr3``
     - JOB: output
   * - 48
     - 2
     - ``chunk``
     - JOB: chunk length ``C``, 1 to ``MAX_CHUNK``. 0 reads as 1
   * - 50
     - 14
     - reserved
     - Ignored

Fields that an opcode does not use are ignored. In a JOB, ``addr0`` to ``addr3``
must be multiples of 16. With ``H`` = ``num_heads``, a JOB has ``C`` × ``H`` query
rows of 128 BF16. Row ``j`` = ``i`` × ``H`` + ``h`` belongs to token ``i`` (0 to
``C`` - 1, at position ``t`` + ``i``) and query head ``h``.

* Query row ``j`` is at ``addr0`` + 256 × ``j``.
* New K and new V are ``C`` rows of 128 BF16 each, row ``i`` at ``addr1`` + 256 ×
  ``i`` and at ``addr2`` + 256 × ``i``.
* Output row ``j`` is at ``addr3`` + 256 × ``j``, with element ``d`` at byte 256 ×
  ``j`` + 2 × ``d``. The engine writes exactly these ``C`` × ``H`` × 256 bytes and
  nothing around them.

For ``C`` = 1 the rows are the job's query heads, and the layout is that of a
one-token job. A block-table base must be a multiple of 64.

Completion record
-----------------

.. list-table::
   :header-rows: 1
   :widths: 10 8 14 68

   * - Byte
     - Size
     - Field
     - Meaning
   * - 0
     - 1
     - ``status``
     - See `Opcodes and status codes`_
   * - 1
     - 1
     - ``opcode``
     - Opcode of the descriptor
   * - 2
     - 1
     - ``flags``
     - [0] phase, other bits 0
   * - 3
     - 1
     - ``ring``
     - Ring number
   * - 4
     - 4
     - ``tag``
     - Tag of the descriptor
   * - 8
     - 2
     - ``seq``
     - ``seq`` of the descriptor
   * - 10
     - 2
     - ``epoch``
     - Epoch the job ran under. COMMIT and POOL_RESIZE: the new epoch, or the
       current one when they change nothing. Other
       commands and jobs completed at admission: the epoch at admission
   * - 12
     - 4
     - ``arg``
     - ``arg`` of the descriptor
   * - 16
     - 4
     - ``pages_read``
     - JOB: page references fetched over all passes
   * - 20
     - 2
     - ``pages_new``
     - Pages mapped into a block table, saturating at 65,535
   * - 22
     - 2
     - ``pages_freed``
     - Page references removed from a block table, saturating at 65,535
   * - 24
     - 8
     - reserved
     - Written as 0

For a one-token job that completes with ``ST_OK``, ``pages_read`` is the number of
pages the job attends times its passes, ``pages_new`` is 1 when it mapped a new
tail or sink page, or a copy-on-write page, and ``pages_freed`` counts a ring page
released by the slide and a shared page released by a copy. `Chunks`_ gives the
counts of a chunk. OPEN reports in ``pages_new`` the
pages it mapped, FORK the references it added, and CLOSE and ABORT report in
``pages_freed`` the references they removed.

A job that fails in its block-table stage (``ST_BT_INVALID``, ``ST_SEQ_STATE``, or
a read error on a block-table entry) maps and releases nothing, and its admission
pages return to the pool. A job that fails later, on a read of its queries, new K
or V, pages or copy source, or on a write of its append, its copy, its new
block-table entry or its output, has already mapped and released its pages. Its
``pages_new`` and ``pages_freed`` count as for ``ST_OK``, its sequence is faulted,
and the CLOSE or ABORT of the sequence removes the new page with the others. A job
whose new entry write fails counts that page in ``pages_new`` and does not count
the displaced page in ``pages_freed``. The engine removes the reference of the new
page when that write fails, so the CLOSE does not count it. The ``pages_read`` of
a job that completes with an error is any value from 0 to the full count. Every
other record carries 0 in the three counts.

Opcodes and status codes
------------------------

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Opcode
     - Name
     - Action
   * - 0x00
     - ``OP_NOP``
     - Completes with ``ST_OK`` and changes nothing
   * - 0x01
     - ``OP_JOB``
     - One decode step, or a chunk of ``C`` tokens
   * - 0x02
     - ``OP_OPEN``
     - Open a sequence
   * - 0x03
     - ``OP_FORK``
     - Open a child that shares the parent's pages
   * - 0x04
     - ``OP_CLOSE``
     - Close a sequence and release its pages
   * - 0x05
     - ``OP_ABORT``
     - Cancel a sequence's jobs in flight, then close it
   * - 0x06
     - ``OP_POOL_RESIZE``
     - Move free pages between the pools
   * - 0x07
     - ``OP_COMMIT``
     - Make the shadow configuration active

.. list-table::
   :header-rows: 1
   :widths: 10 24 66

   * - Code
     - Name
     - Meaning
   * - 0x00
     - ``ST_OK``
     - Done
   * - 0x01
     - ``ST_RETRY``
     - Pages or reservation not available, or the sequence is being forked.
       Nothing changed, and you may submit the descriptor again
   * - 0x02
     - ``ST_ABORTED``
     - The sequence was being closed or aborted
   * - 0x03
     - ``ST_SEQ_NOT_OPEN``
     - The job's sequence is not open
   * - 0x04
     - ``ST_BAD_PARAM``
     - A field is out of range
   * - 0x05
     - ``ST_BT_INVALID``
     - A block-table entry that the job needs is invalid
   * - 0x06
     - ``ST_READ_ERR``
     - A read returned SLVERR or DECERR
   * - 0x07
     - ``ST_WRITE_ERR``
     - A write returned SLVERR or DECERR
   * - 0x08
     - ``ST_CONFIG_INVALID``
     - The shadow configuration cannot be committed now
   * - 0x09
     - ``ST_SEQ_FAULTED``
     - The sequence is faulted and must be closed or aborted
   * - 0x0A
     - ``ST_SEQ_STATE``
     - The sequence or the table entry is not in the state the command needs
   * - 0x0B
     - ``ST_BAD_OPCODE``
     - Unknown opcode, or an opcode that the engine does not run

KV pages
--------

The page with ID ``id`` is at ``KV_BASE`` + ``id`` × page size, where the page size
is 16 KB with ``PAGE_16K`` set and 8 KB without. A page holds the K rows of 32
tokens followed by their V rows. A row is 128 elements, 256 B in BF16 and 128 B in
FP8. An FP8 layer in 16 KB pages uses only the first 8 KB of each page.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Format
     - K row ``r``
     - V row ``r``
   * - BF16
     - page + 256 × ``r``
     - page + 8,192 + 256 × ``r``
   * - FP8
     - page + 128 × ``r``
     - page + 4,096 + 128 × ``r``

Page IDs are 17 bits in one space shared by both pools, so a page keeps its
address when a pool resize moves it to the other pool. A BF16 layer needs 16 KB
pages.

Block tables
------------

Every (sequence, layer, KV head) has one block table at

    ``base`` + ((16 × ``layer`` + ``kv_head``) << ``BT_TABLE_LOG2``)

where ``base`` is the block-table base that OPEN or FORK gave the sequence. A table
has 2^(``BT_TABLE_LOG2`` - 2) entries of 32 bits.

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - Bits
     - Field
     - Meaning
   * - [31]
     - ``VALID``
     - The entry maps a page
   * - [30:17]
     - ``LPAGE``
     - Low 14 bits of the logical page that the entry maps
   * - [16:0]
     - ``PAGE``
     - Page ID

A global table maps logical page ``p`` at entry ``p``. A local table has a header
at entry 0, sink pages at entries 1 and 2, and a ring of ``R`` pages from entry 3
on, where ``R`` = ceil(``W``/32) + 1. Logical page ``p`` of the window lives at
entry 3 + (``p`` mod ``R``). A ring entry whose ``LPAGE`` differs from the low 14
bits of ``p`` does not map ``p``.

.. list-table:: Local table header (entry 0)
   :header-rows: 1
   :widths: 14 18 68

   * - Bits
     - Field
     - Meaning
   * - [31]
     - ``VALID``
     - The table is laid out as a ring
   * - [26:16]
     - ``RING_LEN``
     - ``R`` that the ring is laid out with, 2 to 1,025
   * - [12:11]
     - ``NEWEST_HI``
     - Bits [15:14] of the logical page of the newest mapped ring page, 0 when
       none is mapped
   * - [10:0]
     - ``NEWEST``
     - Entry offset (``p`` mod ``R``) of the newest mapped ring page, 0 when
       none is mapped

Sink entry ``k`` (1 or 2) maps the page that holds sink tokens 32 × (``k`` - 1) to
32 × (``k`` - 1) + 31, with ``LPAGE`` = ``k`` - 1. Only tokens below ``S`` are
stored there. Sink pages and global-layer pages come from the global pool, and
ring pages from the local pool. Each token is stored once. A token below ``S`` is
stored in its sink page and any other token of a local layer in its ring page, at
row ``t`` mod 32 in both cases.

While a sequence is open only the engine writes its block tables, and you must not
write them. You may read them, for example to find the pages that OPEN mapped so
that you can fill them with KV data. Before OPEN, every entry of every table of
the sequence must be 0. The engine leaves every entry 0 again when the sequence
closes. It keeps no copy of an entry across a CLOSE and the next OPEN of the same
sequence, so what you write into the tables while the sequence is closed is read
afresh.


Normal operation
================

The usual flow is as follows.

#. Write ``KV_BASE``, ``PAGE_CFG``, ``POOL_LOCAL_SIZE`` and ``POOL_GLOBAL_SIZE``,
   write 1 to ``CTRL.POOL_INIT``, and wait for ``STATUS.POOL_READY``.
#. Set up each ring you use (bases, ``RING_SIZE``, ``WEIGHT``), write
   ``RING_CTRL.RESET``, then ``RING_CTRL.ENABLE``, and set ``CTRL.ENABLE``.
#. Write ``NUM_LAYERS``, the layer table and, for FP8 layers, the scale table.
   Submit a COMMIT and wait for its record, which carries the new epoch.
#. Submit OPEN for each sequence, with an initial length ``n`` if its prompt was
   processed elsewhere. Fill the pages that OPEN mapped with the prompt's K and V.
#. Submit one JOB per decode step, layer and KV head. Read the output when its
   record arrives. A prompt that you did not give to OPEN can be submitted in
   chunks (see `Chunks`_).
#. Submit CLOSE when the sequence ends.

A ring dispatches its descriptors in ring order. The rings share the engine by
weighted round robin over the rings that are enabled, not halted, not blocked and
have descriptors pending. Over a long run, rings that always have work dispatch in
proportion to their ``WEIGHT``.

A turn of a ring reads up to four of its pending descriptors in one burst, and in
each round every eligible ring gets up to ``WEIGHT`` turns. Over any stretch in
which a set of rings stays eligible, the number of descriptors read from each of
them, divided by its weight, therefore differs between any two of them by at most
four. A ring reads ahead at most four descriptors per unit of its ``WEIGHT`` (0
counts as 1) that it has not yet dispatched, so ``SQ_HEAD`` runs ahead of the
descriptors dispatched by at most that many.

Jobs
----

A JOB of one token (``C`` = 1) at position ``t`` does the following, in effect in
this order.

#. It appends the new K and V at row ``t`` mod 32 of the page that holds position
   ``t``. The K row is written on ``m_axi_kv0`` and the V row on ``m_axi_kv1``.
#. It reads the pages of every key that it attends (see `Keys a job attends`_),
   including position ``t``. A read of row ``t`` is issued only after the B
   responses of both append writes have returned.
#. It computes attention for heads 0 to ``num_heads`` - 1 and writes the output.
   A job of 9 to 16 heads reads its pages twice, heads 0 to 7 in the first pass and
   the others in the second. Only the first pass appends.
#. After the B responses of the output writes and of every append write of the
   job, whatever its status, it writes its completion record. ``CQ_TAIL``
   advances and ``irq_ring`` rises only after the B response of the record.

The engine keeps no position per table. The keys below ``t`` must have been
written earlier, by earlier jobs or by you after OPEN. On a global layer, a job
with ``t`` mod 32 = 0 takes a fresh page for position ``t`` at admission and maps
it, and any other job needs the page of position ``t`` already mapped. The rule for
local layers is given in `Keys a job attends`_.

Jobs on one ring are dispatched in ring order, and jobs of one table run through
the engine in dispatch order. A job therefore sees the token appended by every
earlier job of its table on the same ring. The order between rings is free. You
must therefore put the jobs of one table on one ring, or wait for a job's record
before you submit the next job of its table on another ring.

Keys a job attends
------------------

A job of a global layer attends positions 0 to ``t``. A job of a local layer with
sink count ``S`` and window ``W`` attends the sinks [0, ``S``) and the window
(``t`` - ``W``, ``t``], each key once. In closed form the keys are

* sinks: [0, min(``S``, ``t`` + 1)),
* window: (max(``t`` - ``W``, ``S`` - 1), ``t``].

Where the two ranges meet, the window part starts above the last sink, so no key
is counted twice. A window key whose logical page the ring does not map is not
attended, which happens only after a window grow (see `Window resize`_). The job
reads only the pages that hold attended keys, and only their live rows.

.. list-table:: Worked examples
   :header-rows: 1
   :widths: 24 10 33 33

   * - Layer
     - ``t``
     - Keys
     - Pages read (rows)
   * - Global
     - 41
     - 0 to 41
     - Page 0 (0 to 31), page 1 (0 to 9)
   * - Local, ``S`` = 4, ``W`` = 8
     - 2
     - 0 to 2 (all sinks, ``t`` < ``S``)
     - Sink page 0 (0 to 2)
   * - Local, ``S`` = 4, ``W`` = 8
     - 9
     - 0 to 3 and 4 to 9 (window (1, 9] clipped at ``S``)
     - Sink page 0 (0 to 3), ring page 0 (4 to 9)
   * - Local, ``S`` = 4, ``W`` = 8
     - 40
     - 0 to 3 and 33 to 40
     - Sink page 0 (0 to 3), ring page 1 (1 to 8)
   * - Local, ``S`` = 40, ``W`` = 16
     - 35
     - 0 to 35 (``t`` below ``S``)
     - Sink pages 0 (0 to 31) and 1 (0 to 3)
   * - Local, ``S`` = 40, ``W`` = 16
     - 50
     - 0 to 39 and 40 to 50 (``t`` below ``S`` + ``W``)
     - Sink pages 0 (0 to 31) and 1 (0 to 7), ring page 1 (8 to 18)
   * - Local, ``S`` = 40, ``W`` = 16
     - 60
     - 0 to 39 and 45 to 60
     - Sink pages 0 and 1 (0 to 7), ring page 1 (13 to 28)
   * - Local, ``S`` = 0, ``W`` = 64
     - 95
     - 32 to 95 (window starts on a page boundary)
     - Ring pages 1 and 2 (0 to 31)
   * - Local, ``S`` = 0, ``W`` = 64
     - 100
     - 37 to 100 (window starts mid-page)
     - Ring pages 1 (5 to 31), 2 (0 to 31), 3 (0 to 4)
   * - Local, ``S`` = 4, ``W`` = 1,024
     - 1,100
     - 0 to 3 and 77 to 1,100
     - Sink page 0 (0 to 3), ring pages 2 (13 to 31) to 34 (0 to 12), 33 pages

A local job needs a new page when its token is the first of a page in its store.
That is a sink page when ``t`` < ``S`` and ``t`` mod 32 = 0, and a ring page when
``t`` >= ``S`` and either ``t`` mod 32 = 0 or ``t`` = ``S``. A new ring page for
logical page ``p`` goes to entry 3 + (``p`` mod ``R``). If that entry maps another
logical page, the engine replaces it. When the jobs of the table run in order that
page is ``p`` - ``R``, whose tokens have all left the window. The job writes the
entry, removes the reference of the displaced page once that write has completed
with OKAY, and sets ``NEWEST`` to ``p`` mod ``R`` and ``NEWEST_HI`` to bits [15:14]
of ``p`` in the header. If the entry write fails, the entry still names the
displaced page, which keeps its reference, and the new page is released (see
`Completion record`_ for the job's counts). The job completes with
``ST_WRITE_ERR`` and the sequence is faulted.

A sink or window page whose entry is invalid, or whose ``LPAGE`` differs from the
low 14 bits of its logical page, is left out of the job's page list and its keys
are not attended. Only the page of position ``t``, when it is not new, must be
mapped, and a job whose page of ``t`` is missing completes with ``ST_BT_INVALID``.

Chunks
------

A JOB with a chunk length ``C`` above 1 carries ``C`` consecutive tokens at
positions ``t`` to ``t`` + ``C`` - 1, for example a slice of a prompt. It stands for
``C`` one-token jobs at ``t``, ``t`` + 1, and so on up to ``t`` + ``C`` - 1,
submitted in that order on the same ring. The chunk leaves the block tables, the
page contents, the reference counts, the committed count and the free counts
exactly as those jobs would, up to which free page IDs it is given. Row (``i``,
``h``) of its output is the output of head ``h`` of the one-token job at ``t`` +
``i``, within the limits of `Accuracy`_. The rules below follow from this one and
say how the chunk reads, writes and counts.

Each row attends the keys that a one-token job at its own position attends. For
the row of token ``i``, at position ``q`` = ``t`` + ``i``, the closed form of
`Keys a job attends`_ with ``q`` in place of ``t`` gives

* global layer: [0, ``q``],
* local layer, sinks: [0, min(``S``, ``q`` + 1)),
* local layer, window: (max(``q`` - ``W``, ``S`` - 1), ``q``].

A row therefore attends no position after its own, so none of the chunk's later
tokens. K and V of a key that a row does not attend have no effect on that row's
output, NaN and infinity included, also when other rows of the same pass attend
the key.

Passes
~~~~~~

The engine computes the ``C`` × ``H`` rows in passes, taken in row order. A pass
starts at the first row that no earlier pass holds and takes the rows after it,
up to 8 in all, but stops before the first row whose position lies in another
logical page than the first row's. A chunk therefore has at most
ceil(``C`` × ``H`` / 8) + ceil(``C``/32) passes. For ``C`` = 1 this gives the passes
of a one-token job, so a job of 9 to 16 heads keeps its two passes.

Let ``qa`` and ``qb`` be the positions of the first and the last row of a pass.
The pass reads the union of its rows' keys, which is [0, ``qb``] on a global layer,
and on a local layer the sinks [0, min(``S``, ``qb`` + 1)) and the window
(max(``qa`` - ``W``, ``S`` - 1), ``qb``]. Its page list holds every page of that
union that the table maps, under the rules of `Keys a job attends`_, and only the
live rows of the union are read from each page.

Appends
~~~~~~~

Token ``i`` is stored where the one-token job at ``t`` + ``i`` would store it. The
chunk appends in segments. A segment is a run of the chunk's positions that is
stored in one page, that is the positions of one logical page, split once more at
``S`` on a local layer, because positions below ``S`` go to a sink page and the
others to a ring page. A local logical page ``p`` with 32 × ``p`` < ``S`` < 32 ×
``p`` + 32 therefore has two segments.

A segment's page is mapped as the one-token job at the segment's first position
would map it: on a global layer a page taken at admission, for a sink a sink page
taken at admission, and for a new ring page the window slide of `Keys a job
attends`_. The new K and V rows of a segment are read from ``addr1`` and ``addr2``
when its append starts, and written as one append on each KV port (see `Manager
ports`_). Only the first segment can go into a partly filled page, because every
later segment starts a page. A chunk of a shared sequence therefore copies at most
the page of position ``t``, under the rule of `FORK`_ applied at ``t``.

Appends and passes are ordered by logical page. Before the first pass with rows in
logical page ``p`` reads, the chunk maps the pages of every segment of ``p`` and
starts their appends. A read of a row that the chunk writes is issued only after
the B responses of both writes of that row, as for a one-token append.

A slide can displace a ring page that an earlier pass of the chunk, or an earlier
job, still reads, because rows in page ``p`` - 1 can attend page ``p`` - ``R``,
which the slide to page ``p`` displaces. The engine releases the displaced page
only after it has registered with its tracker every page that it listed for the
table in earlier passes and earlier jobs. The page then returns to its pool only
after those reads have landed. A chunk may be longer than ``W``, and its slides
then displace pages that it appended itself. The ring still maps at most ``R``
pages, plus one during a slide.

Record
~~~~~~

A chunk is one job. It takes one job slot and one completion credit, runs under
one configuration snapshot, and writes one record. A ring that a window grow left
at a smaller length is remapped before the chunk's first pass. The record's
``pages_new`` and ``pages_freed`` are the sums of those of the ``C`` one-token
jobs, and ``pages_read`` is the sum of the page-list lengths of its passes.

Accuracy
--------

The score ``s_j`` of key ``j`` for a head is the dot product of the BF16 query and
the key, computed in FP32. For an FP8 layer the key and the value are decoded
exactly from E4M3 first. The output of the head is the softmax-weighted sum of the
values,

    ``o[d]`` = ``v_scale`` × (sum of ``e_j`` × ``v_j[d]``) / (sum of ``e_j``), with ``e_j`` = exp(``sm_scale`` × ``k_scale`` × ``s_j``),

where both sums run over the attended keys. ``k_scale`` and ``v_scale`` are 1 for a
BF16 layer. The result is rounded to BF16 with round to nearest even.

Compared with float64 attention over the same stored K and V and the same queries,
at least 99.9% of the outputs of a test lie within 1 BF16 ulp or within 2^-12 of
the largest \|V\| of the job, whichever is larger, and every output lies within 4
times that bound. The largest \|V\| is taken over the attended values multiplied
by ``V_SCALE``. Subnormal inputs are kept. A NaN or infinity in a query or key
makes every output of that head NaN. A value row acts by element instead. A NaN
in element ``d`` of an attended value makes element ``d`` of every output of the
job NaN. An infinite element ``d`` (BF16 only) makes element ``d`` of every output
infinite with its sign times the sign of ``V_SCALE``, or NaN where the attended
values hold infinities of both signs in element ``d``.

The partial results of a job's pages are merged in the order in which their data
arrives, not in page-list order. Two runs of the same job can therefore round an
output differently when the read latencies differ, and both results meet the
limits above.

An FP8 layer stores the new K as E4M3(``k`` / ``K_SCALE``) and the new V as
E4M3(``v`` / ``V_SCALE``). The quotient is formed as the product with the FP32
reciprocal of the scale, rounded once to E4M3 with round to nearest even. Values
beyond ±448, infinities included, saturate to ±448, and NaN stays NaN.

The reciprocal is the IEEE binary32 quotient 1 / scale with round to nearest
even, so a scale of ±0 gives an infinite reciprocal, an infinite scale gives
±0, and a subnormal reciprocal is kept. The product of the BF16 element and the
reciprocal is exact and is not rounded to FP32 first. BF16 subnormal elements
are kept, and results below 2^-6 round on the E4M3 subnormal grid of 2^-9. The
sign of a result is the sign of the product, also when it rounds to zero, so a
small negative element is stored as 0x80. A NaN result, which comes from a NaN
element, a NaN scale, or zero times an infinite reciprocal, is stored as 0x7F.


Control commands
================

Every control command (OPEN, FORK, CLOSE, ABORT, POOL_RESIZE, COMMIT) blocks its
ring from the moment it reaches the head until its record has been written.
Nothing behind it on that ring is dispatched before it completes, and the other
rings keep running. A command is dispatched when it leaves the head of its ring and
starts. Its record is written when it has finished.

Two control commands of one sequence do not run at the same time. A command whose
sequence (parent or child for FORK) has another control command in progress is
held at the head of its ring without setting any flag. When the other command
completes, the held command checks its sequence's state again before it starts.

OPEN
----

OPEN opens sequence ``seq`` with block-table base ``addr0`` and initial length
``n`` = ``arg``. For local layers it reserves ``RES`` = sum over local layers of
``KV_HEADS`` × ``R`` local pages (see `Reservations`_) and writes the header of
every local table. With ``n`` > 0 it maps the following pages in every table
(``layer`` < ``NUM_LAYERS``, ``kv_head`` < ``KV_HEADS``), each a fresh page that
only this entry references:

* in a global table, logical pages 0 to ceil(``n``/32) - 1,
* in a local table, the sink pages of positions below min(``S``, ``n``), the ring
  pages of positions max(``S``, ``n`` - ``W`` + 1) to ``n`` - 1, and the ring page
  of position ``n`` when ``n`` > ``S`` and ``n`` mod 32 is not 0.

The first job of the sequence is then at ``t`` = ``n``. A job needs the page of
its position mapped unless its token is the first of a page in its store (see
`Keys a job attends`_), so OPEN maps the ring page of ``n`` when ``n`` > ``S`` and
``n`` mod 32 is not 0. That page holds position ``n`` - 1 as well unless ``W`` is
1, so only a window of one token makes it an extra page. ``pages_new`` is the
number of pages mapped, each counted once.

OPEN fails with ``ST_SEQ_STATE`` if the sequence is open, and with
``ST_BAD_PARAM`` if ``seq`` is at or above ``NUM_SEQ`` or a global table is too
small for ``n``. A global table too small for ``n`` is found before the check of
pages and reservation below, and such an OPEN changes nothing.

If the pools cannot supply every page, or the reservation does not fit, OPEN
completes with ``ST_RETRY`` and leaves no page mapped, no reservation taken and the
sequence closed. The check is made once, before any page is taken, against the
global pages the OPEN maps (every global-table page and every sink page) and its
``RES``. From the check until the OPEN maps them, its global pages are held. They
stay on the free list and in ``POOL_GLOBAL_FREE``, but no admission and no
POOL_RESIZE can take them. An OPEN that is refused a page after it has mapped
others gives back every page that it mapped, past entries whose write failed too,
clears their entries and completes with ``ST_RETRY``.

CLOSE
-----

CLOSE of an open sequence sets the closing flag at dispatch. From then on a job of
the sequence from any ring completes at admission with ``ST_ABORTED`` and changes
nothing. CLOSE waits until the sequence's jobs in flight have all written their
records, then removes one reference from the page of every valid entry of every
table, writes every entry 0, and releases the sequence's reservation. A page whose
last reference goes returns to its pool once no read of it is in flight.
``pages_freed`` is the number of references removed. The header of a local table
maps no page. It is cleared but not counted. The sequence is closed when the
record is written, and its faulted and shared flags are cleared.

CLOSE fails with ``ST_BAD_PARAM`` if ``seq`` is at or above ``NUM_SEQ``, and with
``ST_SEQ_STATE`` if the sequence is not open.

For a local table, CLOSE releases as many pages of reservation as the largest of
the following:

* the current ``R`` of the layer,
* the header's ``RING_LEN``, when the header is valid and can be read,
* the ``R`` of the layer before a window change whose remap has not reached the
  table yet, when the sequence was open at the flip of that change.

This is the reservation that the table holds, so a table gives its reservation
back once, also when its header is invalid.

CLOSE reads a local table from the header on, and clears every valid entry of
entries 0 to 2 + the largest ring length that the table can have had. That is the
largest ``R`` that any table of its layer has been laid out with since reset, by
an OPEN, a FORK or a remap, or ``RING_LEN`` when a valid header holds more. It
covers every ``R`` that the table was laid out with since its sequence was opened,
also when the header is invalid. CLOSE reads a global table up to entry ``E`` - 1,
where ``E`` is the largest page count that any global table of the sequence has
had: ceil(``n``/32) of its OPEN, the ``E`` of the parent at the FORK that opened
it, and ``p`` + 1 for every page ``p`` that a job of the sequence wrote into a
global table, capped at the table size. An invalid entry does not end the walk of
either kind of table, and CLOSE removes the reference of every page that the table
maps, whatever entries below it are invalid. A read error on an entry does not
stop the walk. The entry that could not be read is left as it is, the page it maps
keeps its reference until the next ``POOL_INIT``, and the walk goes on with the
next entry. The record then carries ``ST_READ_ERR`` and ``pages_freed`` counts the
references that were removed. You must clear the entries that could not be read
before you open the sequence again.

ABORT
-----

ABORT is CLOSE that also cancels. Jobs of the sequence that are in flight when it
is dispatched skip their output writes where they can and complete with
``ST_ABORTED``. A job that was already writing its output may complete with its
own status, and its output buffer may be partly written. You must therefore treat
the output of every job in flight at the ABORT as undefined. ABORT then closes the
sequence as CLOSE does.

A cancelled job still appends its token, and maps and releases pages as it would
have. Its record's ``pages_new`` and ``pages_freed`` count as for ``ST_OK``. Its
``pages_read`` is any value from 0 to the full count. ``ST_ABORTED`` replaces any
error that the job met before its output was skipped, and such a job does not
fault the sequence.

FORK
----

FORK opens child ``seq2`` as a copy of the open parent ``seq``, with block-table
base ``addr0``.

At dispatch FORK sets the forking flag on the parent. From then on a job of the
parent from any ring completes at admission with ``ST_RETRY``. FORK waits until the
parent's jobs in flight have written their records, reserves ``RES`` local pages
for the child (``ST_RETRY`` if they do not fit), brings every ring of the parent to
the current ring length, copies every table of the parent to the child, and adds
one reference to every page that the copy maps. The partly filled tail page is
shared too. Both sequences are then marked shared until each is closed. A FORK
takes no page from either pool and holds no global page.

The copy is made entry for entry, with the header of a local table copied as it
is, and a global table is copied up to its first invalid entry. A page is
referenced by at most one table of each sequence. It therefore has at most 256
references, and FORK can always add one. ``pages_new`` of the FORK record is the
number of references added.

FORK fails, checked in this order, with ``ST_BAD_PARAM`` if either number is at or
above ``NUM_SEQ`` or they are equal, with ``ST_SEQ_STATE`` if the parent is not
open or the child is open, and with ``ST_SEQ_FAULTED`` if the parent is faulted.
A read error on an entry of the parent does not stop the copy of the other tables.
In a local table the entry that could not be read is left 0 in the child. In a
global table it ends the copy of that table, and the entry and every entry after
it stay 0 in the child and gain no reference. The CLOSE of the child meets every
reference that the FORK added. FORK then completes with ``ST_READ_ERR``, which
leaves the child open and faulted.

A job of a shared sequence whose token goes into a partly filled page (``t`` mod 32
not 0, and for a local layer ``t`` not equal to ``S``) copies the page first if it
is still shared:

#. At admission a global-layer job, or a local job with ``t`` < ``S``, takes a spare
   page from the global pool (``ST_RETRY`` if there is none). A ring page copy
   takes its page from the sequence's reservation, and waits while the local
   pool is empty (see `Reservations`_).
#. The engine removes the job's reference from the old page only if another table
   still references it. If it did, the live rows of the old page (rows 0 to ``t``
   mod 32 - 1 of both halves) are copied to the new page, the new page is mapped
   in the job's table, and the token is appended there.
#. Otherwise the job appends in place and the spare returns to its pool.

The sharer that removes the last other reference appends in place, so a page is
copied at most once per extra sharer. Which sharer copies is decided by the order
in which their jobs reach the block-table stage.

The copy runs beside the job and does not hold up the block-table stage. It issues
every read of its source within one read latency of its first, with K and V rows
in separate buffers. The old page is registered as a page with reads in flight
before its reference is removed, and stays out of its pool until the copy's last
read has landed. The new page is mapped and handed to the read side at once, and
from then on reads of its rows 0 to ``t`` mod 32 wait in the read gate until both
the copy's writes and the append's writes have their B responses. The copy reads
the K rows of the old page on ``m_axi_kv0`` and its V rows on ``m_axi_kv1``, in
bursts of at most 1 KB, and holds a buffer slot for every burst, so all of its
reads are issued without waiting for its writes. The copy's writes and the
append's carry the same ``AWID`` (the job slot), and the engine never has writes
of both in flight at once. The append waits for at most one copy burst, and the
copy starts no burst while the append's writes are in flight. A copy always
finishes, because its reads wait only for appends to the old page, which never
wait for a copy of another job, and they pass page reads that wait in the read
gate.

POOL_RESIZE
-----------

POOL_RESIZE moves ``N`` = ``arg`` [30:0] free pages from the local pool to the
global pool when ``arg`` [31] is 0, and the other way when it is 1. It is an epoch
change (see `Configuration and epochs`_).

Like COMMIT, it blocks its ring, waits until an earlier epoch change has been
acknowledged, increments ``EPOCH`` at its flip, and writes its record after every
job of the old epoch has completed. It does not change the active configuration.
At the flip, both free counts, both size registers, the limit on
``POOL_LOCAL_COMMITTED`` and ``EPOCH`` change at once. A register read returns
either the values of all of them before the flip or the values of all of them
after it. The record's ``pages_new`` and ``pages_freed`` are 0. The page IDs move
in the background and keep their addresses. Until they have moved, the
receiving pool takes its pages from the giving pool's stack, and a page taken there
belongs to the receiving pool and returns to it when it is freed. A resize that
flips while IDs of an earlier resize in the other direction are still owed cancels
up to ``N`` of them and owes only the rest, so IDs are only ever owed in one
direction. After a resize, the order in which a pool hands out its IDs is not
specified.

The free counts include the pages whose IDs are still moving, and the receiving
pool can hand them out at once. A later POOL_RESIZE may follow before the IDs of
an earlier one have moved. A freed page returns to the pool that it was allocated
from, whatever its ID.

A POOL_RESIZE completes with ``ST_RETRY`` and no change when

* local to global: fewer than ``N`` local pages are free,
  ``POOL_LOCAL_SIZE`` - ``N`` < ``POOL_LOCAL_COMMITTED`` + ``HZ_ENTRIES``, or
  ``POOL_GLOBAL_SIZE`` + ``N`` > ``POOL_PAGES``,
* global to local: fewer than ``N`` global pages are free and not held for an
  OPEN, or
  ``POOL_LOCAL_SIZE`` + ``N`` > ``POOL_PAGES``.

Global pages held for an OPEN in progress (see `Ordering and shared resources`_)
are not free for these checks.

``N`` may be any value of the field. A count above ``POOL_PAGES`` cannot find
enough free pages and completes with ``ST_RETRY`` too. A POOL_RESIZE with
``N`` = 0 that passes these checks is an epoch change that moves nothing.

NOP
---

NOP completes at once with ``ST_OK``. It is not a fence, and its record can pass
the records of jobs ahead of it.


Configuration and epochs
========================

The engine keeps two banks of the configuration (``NUM_LAYERS``, the layer table
and the scale table). One bank is active, and the other is the shadow that your
register writes go to. Reads of these registers return the shadow. Each job takes
a snapshot of the active bank at admission (layer kind, format, ``W``, ``S``,
``KV_HEADS``, scales and softmax scale) together with the current epoch, and runs
wholly under that snapshot.

COMMIT
------

COMMIT checks the shadow and, if it passes, makes the shadow active. The steps are
as follows.

#. The COMMIT blocks its ring. If another epoch change (COMMIT or POOL_RESIZE) has
   not been acknowledged, it waits.
#. It checks the shadow. Any failure completes the COMMIT with
   ``ST_CONFIG_INVALID`` and changes nothing.
#. It flips the banks and increments ``EPOCH``. Jobs dispatched after the flip take
   the new snapshot, and those dispatched before keep the old one. The old active
   bank becomes the shadow and is refreshed with the new values in the background,
   with ``STATUS.COMMIT_BUSY`` set until that is done.
#. It waits until every job of the old epoch has written its record, and then
   writes the acknowledgement record (``ST_OK``, ``epoch`` = the new epoch). A
   record counts as written when its B response has returned, so the AW of the
   acknowledgement record follows the B responses of the records of every
   old-epoch job. The ring is unblocked when that record has been written.

The acknowledgement record is written within 256 cycles after the B response of
the record of the last old-epoch job. When you see it, every job of the old epoch,
on every ring, has completed. A COMMIT is a barrier on its ring only. The
other rings keep dispatching throughout, and their jobs near the flip can run
under either epoch. The record's ``epoch`` field tells you which.

The check fails in these cases.

* A value is out of range for a layer below ``NUM_LAYERS``: ``KV_HEADS`` 0 or above
  ``MAX_KV_HEADS``, ``SINKS`` above 64, ``WINDOW`` 0 or above 32,768 for a local
  layer, or ``NUM_LAYERS`` above ``MAX_LAYERS``. ``NUM_LAYERS`` holds any value
  written, and only this check refuses one that is too large.
* A BF16 layer exists while ``PAGE_16K`` is clear.
* A local table would not fit in its block table, because 3 + ``R`` exceeds
  2^(``BT_TABLE_LOG2`` - 2).
* A sequence is open and ``NUM_LAYERS``, or the ``KIND``, ``FMT``, ``SINKS`` or
  ``KV_HEADS`` of a layer below ``NUM_LAYERS``, would change, or the ``K_SCALE`` or
  ``V_SCALE`` of a head below ``KV_HEADS`` of such a layer in FP8 would change.
  Scales of BF16 layers, of heads at or above ``KV_HEADS`` and of layers at or
  above ``NUM_LAYERS`` do not count. A sequence counts as open from the dispatch
  of its OPEN or FORK until its CLOSE or ABORT completes.

The softmax scale may change at any time. ``K_SCALE`` and ``V_SCALE`` of FP8
layers may change only while no sequence is open, because the stored pages were
quantized with the old scales.

You should finish your shadow writes before you ring the doorbell of the COMMIT.
A shadow write that the engine accepted before the check is part of the commit. A
shadow write while ``COMMIT_BUSY`` is set is dropped and sets ``ERR_STATUS`` bit
17. A write after that goes to the next commit. A read of a shadow entry that the
commit changed returns, while ``COMMIT_BUSY`` is set, either its value before the
commit or the committed one, and the committed one once ``COMMIT_BUSY`` has
cleared.

Window resize
-------------

A window resize is a COMMIT whose shadow changes ``WINDOW`` of a local layer.
Sequences stay open through it. Only a change of the ring length ``R`` (see
`Block tables`_) of a layer below ``NUM_LAYERS`` that is local in both banks is
held and remapped as below. A change of ``W`` that keeps ``R`` takes effect at the
flip like a softmax scale. The engine follows the discipline of the
"Reconfigurable cache architecture study", section 5. It keeps resident data
across the change and reorders it rather than invalidating it, and it tells the
host when it is done.

* A COMMIT that changes ``R`` and passes the check holds its flip until no OPEN,
  FORK, CLOSE or ABORT is in progress and ``STATUS.REMAP_BUSY`` is clear. A
  command is in progress from its dispatch until its record has been written.
  From the check until the flip, or until the grow is refused, no further OPEN,
  FORK, CLOSE or ABORT is dispatched on any ring, which lets the wait end, and
  ``COMMIT_BUSY`` is set and shadow writes are dropped. The grow is therefore
  counted against a stable set of sequences, and every ring that an earlier
  window change remaps has its new length before the next change flips.
* Once the wait is over, a grow adds (``R_new`` - ``R_old``) × ``KV_HEADS`` pages
  per open sequence, faulted ones included, to the committed count, and the
  COMMIT flips. If that does not fit, the COMMIT completes with ``ST_RETRY`` and
  changes nothing. ``COMMIT_BUSY`` clears and the shadow keeps its values, so you
  can submit the COMMIT again.

After the flip, each ring is remapped to its new length ``R_new``. A ring is only
ever remapped forward to the current length. The header's ``RING_LEN`` tells you
which layout a table has. Let ``N`` be the logical page mapped at entry 3 +
``NEWEST``. A remap keeps the mapped ring pages of logical pages ``N`` - ``R_new``
+ 1 to ``N``, writes each of them to entry 3 + (``p`` mod ``R_new``), releases every
other mapped ring page, clears the entries left over, and writes the header with
``RING_LEN`` = ``R_new``. A grow therefore keeps every resident page, and a shrink
keeps exactly the pages that the next token of the table can attend. Sink entries
are not touched.

* After a shrink, jobs use the ring length in the table header with their new
  ``W``. The remap and the page releases are done by a background walker, one table
  per step. A job whose table is being remapped waits for that step, and so does
  the walk of a CLOSE, ABORT or FORK of its sequence. Jobs of other tables in
  layers that are not being remapped run beside a step, and their table lookups
  go ahead of the step's. Jobs of layers that are being remapped and control
  commands wait for the whole step.
  The walker starts on a layer only after every job of the old epoch has
  completed. The committed count of a ring drops by
  ``R_old`` - ``R_new`` when the ring is remapped. The walker does not lay out a
  table whose header is invalid, but when it reaches such a table of a sequence
  that was open at the flip, it still lowers the committed count by ``R_old`` -
  ``R_new``, so the reservation of that table follows the ``R`` of its layer.
* After a grow, the first job of the new epoch that meets a ring laid out with a
  smaller length remaps it before it builds its page list, and the walker remaps
  the rings that no job visits. No page is released by a grow. The window covers
  only the pages still resident and fills as tokens arrive.

``STATUS.REMAP_BUSY`` is set from the flip of a window change until every ring of
every open sequence in the changed layers has been remapped. The pages that a
remap releases are counted in no record. Until the walker has remapped a table
after a shrink, a job that maps a new ring page of that table releases the page
in entry 3 + (``p`` mod ``RING_LEN``), which may be a page that the remap would
have released, so the ``pages_freed`` of such a job can differ by one from the
same job after the remap. Once ``REMAP_BUSY`` is clear, the tables, the free
counts and ``POOL_LOCAL_COMMITTED`` do not depend on that timing.

Besides the hold of the flip, two rules keep the committed count exact across a
change.

* A FORK waits until ``REMAP_BUSY`` is clear before it reserves for the child, so
  that it copies tables laid out with the current length.
* A CLOSE or ABORT lowers ``POOL_LOCAL_COMMITTED`` by the reservation of every
  local table of the sequence as given in `CLOSE`_, also when it runs before the
  walker has remapped the table.

A released page is returned to its pool only after every read of it in flight has
landed, so a shrink while reads of the reclaimed pages are in flight is safe. A
page that a job has listed for reading counts as in flight from then on, because
the engine registers every page of a job with its tracker before it releases a
page for any later job.

An entry holds only the low 14 bits of its logical page, and the header holds bits
[15:14] of ``N`` in ``NEWEST_HI``, so a remap finds the whole of ``N`` at every
position that a JOB can carry.

A remap reads the header and every old ring entry before it writes any entry. A
remap that meets an error stops, and its sequence becomes faulted:

* a read error on the header or on an old ring entry leaves the table as it is,
  with its old ``RING_LEN``, and releases no page,
* a write error on a ring entry or on the header leaves a table from which a later
  CLOSE or ABORT removes the reference of every page that the engine still counts
  for it exactly once.

In both cases no page is released twice or lost, ``POOL_LOCAL_COMMITTED`` keeps
the reservation of the table until its sequence is closed (CLOSE releases it as
`CLOSE`_ gives it), and ``REMAP_BUSY`` clears when every other table has been
remapped. A remap by the walker reports its error by setting ``ERR_STATUS`` bit 18
(see `Errors`_). A job that remaps its own table reports the error in its record,
with ``ST_READ_ERR`` or ``ST_WRITE_ERR``, like any other block-table error of the
job.


Admission and reservations
==========================

Admission
---------

A JOB is checked when it reaches the head of its ring. The first check that fails
decides the record, which is written at once without any change of state.

.. list-table::
   :header-rows: 1
   :widths: 8 62 30

   * - Order
     - Check
     - Status if it fails
   * - 1
     - ``num_heads`` 1 to 16, ``C`` at most ``MAX_CHUNK`` (0 reads as 1), ``seq``
       below ``NUM_SEQ``, ``layer`` below the active ``NUM_LAYERS``, ``kv_head``
       below the layer's ``KV_HEADS``, the last position ``t`` + ``C`` - 1 at most
       2^21 - 1, and for a global layer its page (``t`` + ``C`` - 1)/32 below the
       table's entry count
     - ``ST_BAD_PARAM``
   * - 2
     - The sequence is open
     - ``ST_SEQ_NOT_OPEN``
   * - 3
     - The sequence is not closing
     - ``ST_ABORTED``
   * - 4
     - The sequence is not being forked
     - ``ST_RETRY``
   * - 5
     - The sequence is not faulted
     - ``ST_SEQ_FAULTED``
   * - 6
     - The global pool supplies every page the job may need
     - ``ST_RETRY``

The pages of check 6 are every global-pool page that the job starts, and a spare
for a copy.

* On a global layer, one page for each position in [``t``, ``t`` + ``C`` - 1] that
  is a multiple of 32.
* On a local layer, one sink page for each position in [``t``, ``t`` + ``C`` - 1]
  that is a multiple of 32 and below ``S``.
* The spare, when the sequence is shared and position ``t`` goes into a partly
  filled global-pool page, that is ``t`` mod 32 is not 0 and the layer is global
  or ``t`` < ``S``.

A job takes at most ceil(``C``/32) + 1 pages, and for ``C`` = 1 at most one. It
takes all of them in one step or none. If the global pool cannot supply every one,
the job completes with ``ST_RETRY`` and changes nothing, so other admissions and
POOL_RESIZE see only the pages that remain. Global pages held for an OPEN do not
count as free for this check. A job that passes takes a job slot and a completion
credit and is dispatched. A job waits, and is not failed, while no job slot or
credit is free.

A job that passes admission can still fail in the block-table stage. It completes
with ``ST_BT_INVALID`` if an entry that it needs is invalid (on a global layer, any
of pages 0 to (``t`` + ``C`` - 1)/32 other than the new ones, and on a local layer,
the page of position ``t`` when it is not new). It completes with ``ST_SEQ_STATE``
if the table already maps the logical page of any page that it would map new. In
both cases it writes no output and maps no page, and its admission pages return to
the pool. The engine checks every entry that the job needs before it writes the
table, so a chunk that fails these checks changes no entry, where ``C`` one-token
jobs would have run up to the failing one.

Reservations
------------

Local pages are promised at OPEN and FORK, not at admission. A sequence reserves
``R`` pages (see `Block tables`_) for every local table, and the committed count
of the local pool (``POOL_LOCAL_COMMITTED``) must stay at or below
``POOL_LOCAL_SIZE`` - ``HZ_ENTRIES``. A request that would pass it completes with
``ST_RETRY``.

A ring maps at most one page in each of its ``RING_LEN`` entries, and the
reservation of its table is never below ``RING_LEN`` (see `CLOSE`_). A ring page
copy removes the job's reference from the old page before it takes the new one. A
slide takes its new page first and removes the reference of the displaced page
once the new entry is written (see `Keys a job attends`_), so for that moment the
ring holds one page more than it maps.

The margin of ``HZ_ENTRIES`` pages covers the frees that the tracker defers, but
not freed pages that are still on their way back to the pool, nor the extra pages
of earlier slides. If the local pool is empty when a slide or a ring page copy asks
for its page, the job waits in the block-table stage and asks again until a page
returns, and the jobs behind it in that stage wait with it. Those pages return
without any help from the waiting job, so a local job never fails for want of a
page. A refused request changes no count, and the job's record counts only the
page that it was given.


Ordering and shared resources
=============================

The following table gives the outcome wherever two requests meet on one address or
resource, or states that the order is free.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Case
     - Outcome
   * - Two jobs of one table on one ring
     - They run in ring order. The later job reads the earlier job's token, and
       its read of that row waits for the earlier append's B responses
   * - Two jobs of one table on two rings
     - The order is free. The later one may read the row before the earlier one
       writes it, or fail with ``ST_BT_INVALID`` or ``ST_SEQ_STATE``. Submit
       dependent jobs on one ring
   * - Two jobs with the same ``t`` in one table
     - Both append the same row. Which data stays is free. At ``t`` mod 32 = 0 the
       second completes with ``ST_SEQ_STATE``
   * - A read and an append of the same row
     - A burst of the appending job or of a later job of the table that holds
       the row is issued only after both B responses of the append, and in an
       FP8 page so is one that holds the other row of the 256 B pair. Bursts of
       other rows of the page are not held. A page read of an earlier job can
       hold the written row as the dead row of an FP8 pair, and a copy-on-write
       read can hold it as a row that it does not copy. Either may be issued
       before, during or after the append
   * - A page released while reads of it are in flight
     - It returns to its pool only after the last of those reads has landed. A page
       is never reused while a read of it is in flight
   * - Two allocations from one pool
     - Each page goes to one requester. The order between requesters is free
   * - Jobs of a sequence and CLOSE or ABORT on another ring
     - A job admitted before the closing flag runs (CLOSE waits for it). A job
       admitted after it completes with ``ST_ABORTED``
   * - Jobs of a parent and FORK
     - A job admitted before the forking flag runs (FORK waits for it). A job
       admitted after it completes with ``ST_RETRY``. Jobs of the child complete
       with ``ST_SEQ_NOT_OPEN`` until the FORK record is written
   * - Jobs and OPEN of their sequence on another ring
     - A job admitted before the OPEN completes gets ``ST_SEQ_NOT_OPEN``
   * - An OPEN and allocations of other rings
     - The OPEN checks its reservation and the global pages it maps in one step,
       before it takes any page. From that step on those global pages are held
       for it, and an allocation of another ring that finds only held pages left
       completes with ``ST_RETRY``. An OPEN that does not fit changes nothing
   * - Two control commands for one sequence
     - The second is held at its ring head, sets no flag, and checks the state
       again when the first completes. Of two OPENs, exactly one succeeds
   * - FORK and a command naming its child
     - The FORK reserves the child at dispatch. An OPEN, FORK or CLOSE that names
       the child is held at its ring head until the FORK completes
   * - COMMIT flip and dispatch on other rings
     - A job dispatched before the flip runs in the old epoch, after it in the
       new. The order between rings is free. The record's ``epoch`` tells which
   * - Two epoch changes on two rings
     - The second waits until the first is acknowledged. Which is first is free
   * - Shadow writes and COMMIT
     - A write accepted before the check is part of this commit. A write during
       ``COMMIT_BUSY`` is dropped and sets ``ERR_STATUS`` bit 17. A later write
       goes to the next commit
   * - Window COMMIT and OPEN, FORK, CLOSE or ABORT
     - The flip waits until every such command in progress has written its
       record. One that has not been dispatched by the COMMIT's check waits at
       its ring head until the flip, or until the grow is refused (see
       `Window resize`_)
   * - Window shrink and jobs of a table being remapped
     - The job uses ``RING_LEN`` from the header. A job and a walker step on one
       table do not overlap. Both layouts give the same keys
   * - FP8 scale change while a sequence is open
     - ``ST_CONFIG_INVALID``
   * - Two sharers append to one shared partial page
     - One copies and the other appends in place. Which one copies is free
   * - A copy-on-write and jobs or commands of other sequences
     - The copy holds back only the copying job's reads of the new page and the
       later jobs of the same table, through the read gate of the append. Jobs and
       control commands of other sequences are translated and dispatched while
       the copy runs. Only a ring page copy that waits for its local page holds
       the block-table stage, until a page returns (see `Reservations`_)
   * - A copy-on-write and the append of the same job
     - They write disjoint rows of the new page in either order. A read of rows 0
       to ``t`` mod 32 of the new page waits for both
   * - A sharer closes while another copies from the shared page
     - The copy source stays out of the pool until the copy's reads have landed
   * - Records and output writes on ``m_axi_sys``
     - A record may pass queued output bursts of other jobs at a burst boundary. A
       job's record is written only after its own output B responses
   * - A chunk and the jobs dispatched after it
     - Compute follows dispatch order, so a long chunk delays the records of the
       jobs dispatched after it, on every ring, by about the time of its passes.
       You bound that delay by your choice of ``C``
   * - Records and ``CQ_HEAD``
     - A record never overwrites a slot you have not consumed
   * - ``SQ_TAIL`` write while the engine reads the ring
     - The engine reads only up to the tail it has seen, and reads the rest after
   * - KV read beats of different ARIDs
     - They may interleave. The engine assembles each 256 B word by burst tag
   * - Register read and write of one register in one cycle
     - The read returns the old or the new value. The order is free


Errors
======

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Case
     - Status
     - Effect
   * - Unknown opcode
     - ``ST_BAD_OPCODE``
     - Record, nothing changes
   * - Field out of range
     - ``ST_BAD_PARAM``
     - Record, nothing changes
   * - Job of a sequence that is not open
     - ``ST_SEQ_NOT_OPEN``
     - Record, nothing changes
   * - Needed block-table entry invalid
     - ``ST_BT_INVALID``
     - No output, no page mapped
   * - Table already maps the job's new page, OPEN of an open sequence, CLOSE of
       a closed one
     - ``ST_SEQ_STATE``
     - Record, nothing changes
   * - Pool, spare, reservation, grow or resize short, or parent being forked
     - ``ST_RETRY``
     - Record, nothing changes, no ``ERR_STATUS`` bit
   * - Sequence closing
     - ``ST_ABORTED``
     - Record, no ``ERR_STATUS`` bit
   * - Read error on a page, query, new K or V, copy source or block table
     - ``ST_READ_ERR``
     - No output, except rows of a chunk as given below. The sequence becomes
       faulted
   * - Write error on an append, a copy, an output or a block table
     - ``ST_WRITE_ERR``
     - The output may be partly written. The sequence becomes faulted
   * - Job of a faulted sequence
     - ``ST_SEQ_FAULTED``
     - Record, nothing changes
   * - Shadow check fails
     - ``ST_CONFIG_INVALID``
     - Record, nothing changes
   * - Read error on a descriptor
     - none
     - The ring halts with ``HALT_CODE`` ``ST_READ_ERR``
   * - Write error on a completion record
     - none
     - The ring halts with ``HALT_CODE`` ``ST_WRITE_ERR``
   * - Shadow write during ``COMMIT_BUSY``
     - none
     - The write is dropped

A write error on a block-table entry that a job writes (its new entry, or the
header when it maps a ring page) is reported in that job's record as
``ST_WRITE_ERR``, unless the job has already failed otherwise.

A sequence becomes faulted on any read or write error of one of its jobs. The
record does not say which access failed. A failed new K or V read or a failed
append leaves the token unwritten, and later jobs of the sequence would read a
stale row. A faulted sequence completes every job with ``ST_SEQ_FAULTED`` until
you close or abort it.

A chunk that passes its block-table checks and then meets a read error, on a page,
a query row or a block-table entry in any pass, completes with ``ST_READ_ERR``.
Every pass still makes every read of its page list, and every append and table
update of the chunk is still made, so the table and the pages are as after a
chunk that succeeded. The engine writes no output row of the pass that met the
error or of any later pass. Rows of earlier passes may already be written, and
they stay, so the output of a failed chunk is unspecified. A one-token job of two
passes that fails in either pass writes no output at all. A read error on the new
K or V of a chunk of more than one token leaves those rows missing from pages that
are otherwise written, and one on the copy source of a chunk leaves the copied
rows missing from its new page. Neither stops the passes, so any output row of
such a chunk may be written. The sequence is faulted as after any other read
error.
An ABORT withholds the output of the passes that have not yet written, and their
reads still run. Like a one-token job, a chunk writes its record only after the B
responses of every append write of the job, whatever its status, so no write of a
failed chunk lands in a page that a CLOSE behind it has freed.

A record with a status other than ``ST_OK``, ``ST_RETRY`` and ``ST_ABORTED``, a
ring halt, a dropped shadow write and a remap error of the background walker each
set their bit of ``ERR_STATUS`` (see `Global registers`_). The log holds the first
of these events.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - ``ERR_LOG0`` fields and ``ERR_LOG1``
   * - Error record
     - ``CODE`` = status, ``OPCODE``, ``SEQ``, ``RING`` of the descriptor.
       ``ERR_LOG1`` = its tag
   * - Ring halt
     - ``CODE`` = halt code, ``OPCODE`` 0, ``SEQ`` 0, ``RING``. ``ERR_LOG1`` = the
       index of the descriptor whose read failed, or of the record whose write
       failed
   * - Dropped shadow write
     - ``CODE`` 0x11 (the ``ERR_STATUS`` bit), ``OPCODE`` 0, ``SEQ`` 0, ``RING`` 0.
       ``ERR_LOG1`` = the register address
   * - Remap error of the background walker
     - ``CODE`` = ``ST_READ_ERR`` or ``ST_WRITE_ERR``, ``OPCODE`` 0, ``SEQ`` = the
       sequence, ``RING`` 0. ``ERR_LOG1`` = the table index, 16 × ``layer`` +
       ``kv_head``

A control command that meets a read or write error completes with that status. A
command or job reports only the errors of the accesses that it needs. A failed
read of a beat that holds none of the entries it reads or writes does not change
its status, and the engine does not write back bytes of a block that were not read
successfully. The engine can read the 64 B block that holds an entry before it
writes the entry, but the write carries only the 4 bytes of the entry and needs no
read. A failed read of a block that an OPEN or FORK only writes therefore leaves
its status as it is.

An OPEN or FORK that meets an error on the tables of its new sequence leaves that
sequence open and faulted, and you must close it. When the write of an entry that
maps a page fails, the engine removes the reference that the OPEN or FORK gave
that page, and ``pages_new`` does not count it. When the write of a local table's
header fails, the header stays invalid and the sink and ring entries that were
written keep their pages. CLOSE reaches them, because it reads a table whose
header is invalid up to the largest ring length that the table has had.

Every global page that an OPEN held (see `OPEN`_) and that its walk did not map is
returned to the global pool when the OPEN completes, whatever its status, so
``POOL_GLOBAL_FREE`` after the record counts every page that no table references.
A FORK holds no global page (see `FORK`_).

A block-table access can be answered from the translation cache, so whether it
reads memory and can meet a read error is free. The walk of a CLOSE or ABORT is
the exception. It starts with no entry of its sequence in the cache, so every
entry that it reads is read from memory.

A block-table write that fails leaves the entry in memory unknown to the engine,
and the engine does not answer a later read of that entry from a copy it kept. It
reads the entry from memory again. This holds too for the lookups that were
already waiting on the line when the write failed. Each is answered from the
line as read again from memory, or its job completes with ``ST_WRITE_ERR``. A
CLOSE or ABORT that fails this way still closes the sequence, and pages that it
could not release stay allocated until the next ``POOL_INIT``.

A descriptor whose read failed is not counted in ``SQ_HEAD``. A record whose write
failed is counted in ``CQ_TAIL`` like any other, and ``irq_ring`` rises for it, but
its slot holds undefined data. The command or job it reports has completed, and the
failed record write does not fault its sequence. A halted ring reads no more
descriptors. Every descriptor that ``SQ_HEAD`` counts, dispatched or still waiting
in the engine, is dispatched and completes, and its record is written and counted
in ``CQ_TAIL``. To restart a halted ring, clear ``RING_CTRL.ENABLE``, wait until
the ring owes no record, write ``RING_CTRL.RESET``, program the ring again and set
``ENABLE``.


Interrupts
==========

``CQ_TAIL`` advances within 4 cycles after the B response of the record, and never
before it. ``irq_ring[i]`` is the registered value of ``CQ_TAIL`` != ``CQ_HEAD``
for ring ``i``, so it follows a change of either index one cycle later. It
therefore rises within 5 cycles after the B response of the record, and it falls
when you write ``CQ_HEAD`` equal to ``CQ_TAIL``. A ``RING_CTRL.RESET`` of a ring
that holds no unconsumed record leaves ``irq_ring[i]`` low throughout. ``irq_error`` is the
registered value of ``(ERR_STATUS & ERR_ENABLE)`` != 0. Both are level signals.


Ring control
============

Clearing ``RING_CTRL.ENABLE`` or ``CTRL.ENABLE`` stops the reading of descriptors.
Descriptors that the engine has already read (``SQ_HEAD`` has passed them) are
still dispatched and completed. ``RING_CTRL.RESET`` zeroes ``SQ_TAIL``,
``SQ_HEAD``, ``CQ_HEAD`` and ``CQ_TAIL``, clears the halt, and restarts the
engine's record index for the ring. You may use it only while the ring is disabled
and owes no record, and you must change ``RING_SIZE`` and the bases only then. A
ring owes no record when its ``CQ_TAIL`` equals its ``SQ_HEAD`` while
``RING_CTRL.ENABLE`` is clear. A descriptor read that is still in flight when you
write ``RESET`` is dropped, and it is not counted in ``SQ_HEAD``.


Performance targets
===================

The figures below are the targets that the tests measure. The measured values are
in the section "Results" of the README, each with the make target that produced
it.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Target
     - Conditions
   * - KV read utilization at least 85% of 128 B per cycle
     - FP8 decode of 32 sequences, half local (``W`` = 1,024, ``S`` = 4) and half
       global (``t`` up to 4,096), read latency uniform from 100 to 400 cycles, 10%
       random ready backpressure. Live KV bytes landed per cycle, steady state.
       Because the engine holds ``RREADY`` high, the memory applies the
       backpressure by holding ``ARREADY`` and ``RVALID`` (and the ready and
       valid signals it drives on the KV write channels) low in a random 10% of
       cycles, which caps the two ports at 90% of 128 B per cycle. Live bytes are
       the R beats of rows that a job attends, so the dead row of an FP8 pair is
       left out. Steady state is the window from the cycle by which 5% of the
       run's live bytes have landed to the cycle by which 95% have
   * - Chunk KV read utilization at least 85% of 128 B per cycle
     - 8 sequences that each run chunks of 64 tokens at 4 query heads, half local
       (``W`` = 1,024, ``S`` = 4) and half global (``t`` up to 4,096), FP8, with
       the read latency, backpressure, live bytes and steady state of the decode
       target above
   * - Job latency within 1,500 cycles
     - One sink page and 128 window tokens, 200-cycle read and write-response
       latency, BF16 and FP8, warm and cold. From acceptance of the doorbell write to
       acceptance of the record's last W beat. The time to ``irq_ring`` is reported
       beside it
   * - Acknowledgement within 256 cycles
     - COMMIT, POOL_RESIZE and window resize. From the latest of the B response
       of the record of the last old-epoch job on any ring, the last R beat of
       the descriptor burst that carries the command, and the B response of the
       previous epoch change's acknowledgement record, to acceptance of the
       acknowledgement record's last W beat. The time to that record's B response
       is reported beside it
   * - No dispatch bubble for other sequences
     - While an epoch change waits for its old-epoch jobs, jobs of the other rings
       are dispatched as fast as without it. For each such job, the time from
       acceptance of its doorbell write to acceptance of the AR of its new K or V
       read is compared with the same stimulus with a NOP in place of the
       command. It may grow by at most 8 cycles, which allows for a different
       arbitration turn. The same bound holds while ``REMAP_BUSY`` is set after
       a window change, for jobs of the layers that the change leaves alone,
       against the same jobs before the COMMIT

The chunk read rate is measured by ``test_chunk_kv_rate_short`` (suite
``top_chunk_perf``, part of ``make test``) and on a longer run by
``test_chunk_kv_rate_full`` (suite ``top_chunk_perf_long``, outside CI). Each pass
of a chunk reads its own keys, so a chunk of 64 tokens at 4 heads, which has 32
passes when ``t`` is even, reads its pages about 32 times.

A copy-on-write has no target of its own. The time that it adds to the copying
job, from acceptance of the doorbell write to acceptance of the record's last W
beat, is measured against the same job (8 heads, ``t`` = 63) of a sequence that
was not forked, at 200-cycle read and write-response latency, with a tail page of
31 rows (``test_cow_timing_bf16`` and ``test_cow_timing_fp8``, suite ``top_cow``).
The copy is 16 reads of 1 KB in BF16 and 8 in FP8, issued as `FORK`_ gives. The
rest of the added time is the copy's writes, which go one 1 KB burst at a time and
wait for the B responses of the job's append, and the B responses of the last
burst.

A cold job's latency is set by a chain of round trips, each of which needs the
data of the one before. In the cold local BF16 case of the latency target
(``test_local_latency_cold``, suite ``top_local``), the chain is as follows.

#. The descriptor read, from the doorbell to the job's dispatch.
#. The job's block-table read, one 64 B line that holds the header and the
   entries, which is issued ahead of the job's query and new K and V reads.
#. The KV reads of the page list, whose first data arrives one read latency
   (200 cycles) after the list is built. The six pages carry about 66 KB of live
   rows, which take about 520 cycles at 128 B per cycle.
#. The compute tail, the 128 output beats and the 200-cycle B response of the
   output, which the record waits for.

A warm job has no table round trip, and an FP8 job reads half the page bytes.

Protocol models
===============

Three Murphi models check the page lifecycle, and ``make model`` runs them with
rumur. Each run must end with no error, and a model that runs past five minutes
fails. The same target then applies 25 deliberate test bugs, one at a time, to
copies of the models and expects each to be caught, so that a check that cannot
fail is noticed.

The message model (``model/lifecycle.m``) has two sequences, three pages of two
tokens, tables of two logical pages and one window shrink from two pages to
one. Its rules are admission with a tail page or a copy spare, translation with
tracker registration, lazy remap, the window slide, release-if-shared and
copy-on-write, the append write and its B response with the read gate, read
issue and landing, CLOSE, ABORT, FORK with its walker, the background remap, the
flip and the acknowledgement. It checks that every page is on its stack or has a
count equal to its references minus one, that every pending read is registered
with the tracker, that no read lands on a row that is unwritten or belongs to
another sequence or page, and that the acknowledgement waits for the old epoch.

The pipeline model (``model/pipeline.m``) steps the count read-modify-write of
``arn_alloc``, the tracker of ``arn_hz`` and one line of the translation cache
of ``arn_bt`` one clock at a time. In one cycle it takes a count operation, a
registration, a retirement and the free that the count pipeline produces, in
any combination on the same page. It checks the counts against a reference
count, that a page goes back to its stack only with no reference and no pending
read, that no freed page is lost, and that a cached entry always equals the
last block-table write.

The pool model (``model/reconfig.m``) covers what a change of configuration does
to page ownership. It has two sequences of one local table each, five pages split
four local and one global, a tracker of one entry with a margin (``HZ_ENTRIES``)
of one, one token per page, three tokens per sequence, two jobs of one table in
flight, and ring lengths of one and two pages. A run allows two epoch changes,
each a window grow, a window shrink or a POOL_RESIZE of one page in either
direction. Because the two sequences are alike, sequence 1 is the first to open.
Its rules are OPEN with its reservation and the hold of its sink page, the OPEN
walker that maps the sink page and writes the header, CLOSE and its walk, FORK
with its reservation and walker, admission, the block-table stage with the grow
remap and the slide, registration and landing of reads, the background walker,
which waits for the old epoch and reads a table in one step and writes it back
in the next, the flips and the acknowledgement, and the move of owed IDs. It
checks the following.

* Every page is on exactly one stack, deferred by the tracker, or referenced with
  a count equal to its references minus one.
* The free counts match the stacks and the IDs owed, the global pages held for
  OPEN commands are free, ring pages belong to the local pool and sink pages to
  the global pool.
* ``POOL_LOCAL_COMMITTED`` stays at or below ``POOL_LOCAL_SIZE`` -
  ``HZ_ENTRIES``, and at every step it equals the sum over the reserved sequences
  of max(``RING_LEN``, ``R``), or of the reservation of an OPEN or FORK that has
  not written its header yet. With every sequence closed it is 0.
* A ring takes a local page only while the pages that the rings hold are fewer
  than the committed count, and every allocation finds a page on its stack. The
  model returns a freed page that no read holds to its stack in the step that
  frees it, so it does not show the wait of `Reservations`_ for pages still on
  their way back.
* No page is taken while a read of it is in flight or listed by a job, and every
  pending read is registered with the tracker.

The models found two faults and settled seven open points. The following table
gives the rule that this specification states for each.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Finding
     - Rule in this specification
   * - FORK dispatched with the child closed, then OPEN of the child on another
       ring before the fork walker runs. The walker overwrites the child's
       tables, and the pages the OPEN mapped are never freed
     - The FORK reserves the child at dispatch, and a command naming the child
       waits for the FORK (see `Ordering and shared resources`_). Top-level test:
       ``test_m1_open_of_child_during_fork``
   * - A line fill of the translation cache can reach memory before a
       block-table write of ``arn_bt`` that was issued earlier
     - A fill merges the engine's own block-table writes that have no B
       response yet, and a write updates a fill in flight of the same line
   * - Two updates of one count word in consecutive cycles
     - The count read-modify-write forwards the value being written to the read
       behind it
   * - A free and the last retirement of the same page in one cycle
     - The page returns to its stack in that cycle, and no deferred entry is left
   * - Jobs of one table
     - The message model allows one job of a table in flight at a time, as a
       host that submits decode steps in order does. The pool model allows two.
       Several tables of one sequence are not modelled
   * - With every global page in use, POOL_RESIZE from local to global is
       acknowledged while its IDs still move, and POOL_RESIZE from global to
       local follows. One ID is owed in each direction and the global stack is
       empty, so the ID owed to the local pool cannot be moved, and a local
       allocation that pops the global stack for it finds no page
     - A resize cancels the IDs still owed in the other direction first (see
       `POOL_RESIZE`_). Top-level test: ``test_m2_resize_back_and_forth``
   * - The next job of a table slides out a page that the job ahead has
       listed but not yet registered with the tracker (a registration waits
       while the tracker is full). The page goes back to the stack and is taken
       again at once
     - The engine registers every page of a job before it releases a page for
       a later job (see `Window resize`_). Top-level test:
       ``test_m3_slides_tracker_full``
   * - The walker reads a table for its remap after a shrink, and the CLOSE of
       the sequence walks the same table before the walker writes it back. Both
       return the shrink's pages of reservation, and the walker writes a ring
       into the table of a closed sequence
     - The walk of a CLOSE, ABORT or FORK waits for a walker step on a table of
       its sequence (see `Window resize`_). Top-level test:
       ``test_close_behind_shrink``
   * - An OPEN checks its global pages, and a POOL_RESIZE from global to local
       flips before the OPEN has mapped them and moves them away. The OPEN
       walker then finds no free page
     - An OPEN holds its global pages from its check until it maps them, and a
       resize counts only pages that are not held (see `OPEN`_). Unit test of
       the allocator: ``test_move_refused``

Removing the FORK's wait for ``REMAP_BUSY`` breaks no check of the pool model,
because the fork walker brings the parent's rings to the current length before it
copies them.

What the models leave out: AXI interleaving and error responses, the cancelling
part of ABORT, several tables, heads or layers of one sequence, global-layer
jobs and copy-on-write in the pool model, a resize of more than one page, and an
epoch change that fails its check. Each sequence opens at most once per run. In
the pool model a CLOSE walk, a FORK walk and the block-table stage of a job up to
its page list are each one step. Its ring of ``R`` pages holds a window
of ``R`` pages, one fewer than the engine's ceil(``W``/32) + 1 allows for, so its
slide releases a page that the job ahead still reads. In the engine that needs
three or more jobs of one table in flight.


Implementation status
=====================

The RTL builds global and local layers in BF16 and FP8, sinks, reservations and
the committed count, OPEN with and without an initial length, JOB, CLOSE, ABORT
with the cancelling of jobs in flight, FORK with copy-on-write, COMMIT with its
acknowledgement, POOL_RESIZE, window resize with the ring remap and the background
walker, the ring halt on an error, and the handoff of pages to the compute
pipeline in the order their data lands. Page reads use both KV ports, K rows on
``m_axi_kv0`` and V rows on ``m_axi_kv1``, and so do the appends.

Chunked prefill (a JOB with ``C`` above 1, the ``chunk`` field of the descriptor
and the ``MAX_CHUNK`` register) is specified here. The README's list of features
says how much of it the RTL builds, and its known issues list where the RTL
differs.

Where the RTL differs from this specification in a feature that it builds, the
difference is listed in the known-issues list of the repository.
