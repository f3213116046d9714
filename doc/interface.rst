Tegmine-GCH interface
=====================

Tegmine-GCH (top module ``tg_top``) is the cache hierarchy between sixteen
compute units and four AXI4 memory ports. Every CU has an L1 made of a read
cache and a write-combining cache, the L1s reach eight L2 slices through a
crossbar, and each pair of slices shares one memory port. Coherence follows
scoped release consistency, and sixteen hardware contexts are kept apart from
one another. This document gives everything seen at the ports and registers.
Sections other than the registers are still being completed.

Registers
---------

The APB4 slave holds 32-bit registers at byte addresses on the 16-bit
``apb_paddr_i``. Global registers sit at the bottom of the map. Each context
has a block of registers at ``0x1000 + ctx * 0x100``, so the address of a
per-context register is that base plus its offset in the context table. For
example, the weight of context 5 is at ``0x1000 + 5 * 0x100 + 0x0C``, which is
``0x150C``.

Every access completes with ``apb_pready_o`` high after at most three wait
states, and a testbench must not assume a fixed number. ``apb_pprot_i`` is
ignored. Bytes of a write whose ``apb_pstrb_i`` bit is clear keep their old
value, and the checks below apply to the value formed that way. Reserved bits
read as zero and ignore writes. The access types are:

==== ======================================================
type meaning
==== ======================================================
RO   read only, and a write returns PSLVERR
RW   read and write
W1C  writing 1 clears the bit, writing 0 has no effect
W1S  writing 1 starts an action, and the bit always reads 0
==== ======================================================

Global registers
~~~~~~~~~~~~~~~~

========== ================== ======= ====================================
offset     name               access  reset
========== ================== ======= ====================================
``0x0000`` ``ID``             RO      ``0x0110_0810`` in the default build
``0x0004`` ``EXCL_RETRY``     RW      ``0x0000_0003``
``0x0008`` ``IRQ_ENABLE``     RW      ``0x0000_0000``
``0x000C`` ``IRQ_STATUS``     W1C     ``0x0000_0000``
``0x0010`` ``ERR_ADDR_LO``    RO      ``0x0000_0000``
``0x0014`` ``ERR_ADDR_HI``    RO      ``0x0000_0000``
``0x0018`` ``ERR_INFO``       RO, W1C ``0x0000_0000``
``0x001C`` ``ERR_COUNT``      RW      ``0x0000_0000``
``0x0020`` ``RANGE_BASE_LO``  RW      ``0x0000_0000``
``0x0024`` ``RANGE_BASE_HI``  RW      ``0x0000_0000``
``0x0028`` ``RANGE_LIMIT_LO`` RW      ``0x0000_0000``
``0x002C`` ``RANGE_LIMIT_HI`` RW      ``0x0000_0000``
``0x0030`` ``RANGE_CTRL``     RW, W1S ``0x0000_0000``
``0x0034`` ``RANGE_STATUS``   RO      ``0x0000_0000``
========== ================== ======= ====================================

================== ===== ============== ====== =========================================================================================================
register           bits  field          access meaning
================== ===== ============== ====== =========================================================================================================
``ID``             7:0   ``NUM_CU``     RO     number of compute units (``NumCu``)
\                  15:8  ``NUM_SLICE``  RO     number of L2 slices (``NumSlice``), twice the number of memory ports
\                  23:16 ``NUM_CTX``    RO     number of contexts, always 16
\                  31:24 ``VERSION``    RO     interface version, 1
``EXCL_RETRY``     7:0   ``LIMIT``      RW     retries of a failed exclusive pair (0 means one attempt and no retry)
``IRQ_ENABLE``     0     ``ERROR``      RW     enables the error interrupt
\                  1     ``RANGE_DONE`` RW     enables the range-done interrupt
``IRQ_STATUS``     0     ``ERROR``      W1C    set by every logged error, also when the log already holds one
\                  1     ``RANGE_DONE`` W1C    set when a range operation completes
``ERR_ADDR_LO``    31:0  ``ADDR``       RO     bits 31:0 of the first logged error's address
``ERR_ADDR_HI``    15:0  ``ADDR``       RO     bits 47:32 of the first logged error's address
``ERR_INFO``       3:0   ``CTX``        RO     context of the first logged error
\                  11:8  ``KIND``       RO     kind of the first logged error
\                  31    ``VALID``      W1C    the log holds an error; clearing it also clears ``ADDR``, ``CTX`` and ``KIND`` and rearms the log
``ERR_COUNT``      15:0  ``COUNT``      RW     errors logged since the count was last written, saturating at ``0xFFFF``; a write loads the written value
``RANGE_BASE_LO``  31:7  ``ADDR``       RW     bits 31:7 of the first line of the range (bits 6:0 read as zero)
``RANGE_BASE_HI``  15:0  ``ADDR``       RW     bits 47:32 of the first line of the range
``RANGE_LIMIT_LO`` 31:7  ``ADDR``       RW     bits 31:7 of the last line of the range, which is included
``RANGE_LIMIT_HI`` 15:0  ``ADDR``       RW     bits 47:32 of the last line of the range
``RANGE_CTRL``     3:0   ``CTX``        RW     context whose dirty data a flush writes back
\                  9:8   ``OP``         RW     1 flush, 2 invalidate, 3 flush then invalidate
\                  16    ``START``      W1S    starts the operation with the ``CTX`` and ``OP`` written in the same access
``RANGE_STATUS``   0     ``BUSY``       RO     a range operation is running
\                  1     ``ERROR``      RO     the last completed range operation saw an AXI write error (cleared by ``START``)
================== ===== ============== ====== =========================================================================================================

``irq_o`` is high while any bit of ``IRQ_STATUS`` is set together with its
bit of ``IRQ_ENABLE``. The error log keeps the first error after it was last
cleared and counts all of them. The kinds are:

======== ============== ==================================================== ===================================================
``KIND`` name           event                                                logged address
======== ============== ==================================================== ===================================================
0        ``NONE``       log empty                                            0
1        ``REQ_ALIGN``  a CU request lane is misaligned                      address of the lowest such lane
2        ``REQ_FIELD``  a CU request has a bad opcode or field combination   address of its lowest active lane, or 0 without one
3        ``AXI_READ``   an AXI read returned SLVERR or DECERR                line address (bits 6:0 zero)
4        ``AXI_WRITE``  an AXI write returned SLVERR or DECERR               line address
5        ``EXCL_NOMON`` an exclusive read returned OKAY                      line address
6        ``EXCL_FAIL``  an exclusive pair still failed after the retry limit line address
======== ============== ==================================================== ===================================================

Per-context registers
~~~~~~~~~~~~~~~~~~~~~

Offsets are from the context's base, ``0x1000 + ctx * 0x100``. Offsets of the
block that are not listed are unmapped.

======== ==================== ====== ===============
offset   name                 access reset
======== ==================== ====== ===============
``0x00`` ``MODE``             RW     ``0x0000_0000``
``0x04`` ``WAY_MASK``         RW     ``0x0000_FFFF``
``0x08`` ``QUOTA``            RW     ``0x000C_0020``
``0x0C`` ``WEIGHT``           RW     ``0x0000_0001``
``0x10`` ``RATE``             RW     ``0x0000_0800``
``0x14`` ``DEPTH``            RW     ``0x0000_1000``
``0x18`` ``STATUS``           RO     ``0x0000_0001``
``0x1C`` ``CNT_CLEAR``        W1S    ``0x0000_0000``
``0x20`` ``RD_BYTES_LO``      RO     ``0x0000_0000``
``0x24`` ``RD_BYTES_HI``      RO     ``0x0000_0000``
``0x28`` ``WR_BYTES_LO``      RO     ``0x0000_0000``
``0x2C`` ``WR_BYTES_HI``      RO     ``0x0000_0000``
``0x30`` ``RELEASES_LO``      RO     ``0x0000_0000``
``0x34`` ``RELEASES_HI``      RO     ``0x0000_0000``
``0x38`` ``REL_LAT_TOTAL_LO`` RO     ``0x0000_0000``
``0x3C`` ``REL_LAT_TOTAL_HI`` RO     ``0x0000_0000``
``0x40`` ``REL_LAT_MAX_LO``   RO     ``0x0000_0000``
``0x44`` ``REL_LAT_MAX_HI``   RO     ``0x0000_0000``
``0x48`` ``STALL_LO``         RO     ``0x0000_0000``
``0x4C`` ``STALL_HI``         RO     ``0x0000_0000``
======== ==================== ====== ===============

============= ===== =========== ====== ==============================================================================
register      bits  field       access meaning
============= ===== =========== ====== ==============================================================================
``MODE``      1:0   ``MODE``    RW     0 release-tracked, 1 write-through, 2 streaming
``WAY_MASK``  15:0  ``WAYS``    RW     L2 ways in which the context may allocate, the same in every slice
``QUOTA``     5:0   ``TXN``     RW     general transaction entries the context may hold in each slice, 1 to 32
\             19:16 ``WB``      RW     general write-back entries the context may hold in each slice, 1 to 12
``WEIGHT``    3:0   ``WEIGHT``  RW     weight at every arbiter that orders contexts, 1 to 15
``RATE``      11:0  ``RATE``    RW     token-bucket fill in 1/64 byte per cycle (``0x800`` is 32 bytes per cycle)
\             31    ``EN``      RW     regulator enabled
``DEPTH``     15:0  ``DEPTH``   RW     token-bucket depth in bytes
``STATUS``    0     ``DRAINED`` RO     the context is drained and may change mode
``CNT_CLEAR`` 0     ``CLEAR``   W1S    clears the six counters of the context and their latched high halves
``*_LO``      31:0  ``COUNT``   RO     bits 31:0 of the counter; the read latches bits 47:32 for the ``_HI`` register
``*_HI``      15:0  ``COUNT``   RO     bits 47:32 of the counter as latched by the last read of its ``_LO`` register
============= ===== =========== ====== ==============================================================================

Each counter is 48 bits wide and has its own latch for the high half, so
software reads the low half first and the high half second. The counters wrap
at 2\ :sup:`48`, except the maximum latency, which saturates.

================= ==============================================================================================================================
counter           counts
================= ==============================================================================================================================
``RD_BYTES``      bytes of AXI read data accepted for bursts charged to the context (32 per beat)
``WR_BYTES``      bytes of AXI write data sent for bursts charged to the context (32 per beat, whatever the strobes)
``RELEASES``      device- and system-scope releases of the context that have responded
``REL_LAT_TOTAL`` sum of their latencies, each from the cycle the request transfers to the cycle its last response beat transfers
``REL_LAT_MAX``   the largest of those latencies
``STALL``         cycles in which some CU holds ``cu_req_valid_i`` high with a request of the context while its bit of ``cu_req_ready_o`` is low
================= ==============================================================================================================================

A release here is a store-release, an atomic with ``release``, or a fence with
``fence_pred.w`` set, at device or system scope. The charging of bursts to
contexts is given with the regulator below.

Register rules
~~~~~~~~~~~~~~

An access that returns PSLVERR changes nothing. The register keeps its value,
no action starts, no counter is cleared and no high half is latched. A read
with PSLVERR returns zero. The cases are:

* an address outside both tables, including any address whose bits 1:0 are not zero;
* a write to a register whose access type is RO;
* a ``WAY_MASK`` write of 0;
* a ``QUOTA`` write whose ``TXN`` is 0 or above 32, or whose ``WB`` is 0 or above 12;
* a ``WEIGHT`` write of 0;
* a ``RATE`` write whose ``RATE`` is 0, whatever ``EN`` holds;
* a ``MODE`` write of 3;
* a ``MODE`` write that changes the mode while ``STATUS.DRAINED`` of the context is clear (writing the current mode is accepted);
* a write to any ``RANGE_*`` register while ``RANGE_STATUS.BUSY`` is set;
* a ``RANGE_CTRL`` write that sets ``START`` with ``OP`` of 0.

``ERR_INFO`` and ``RANGE_CTRL`` are writable because of their W1C and W1S
bits, so a write to them is never refused as a write to a read-only register.

New values of ``WAY_MASK``, ``QUOTA``, ``WEIGHT``, ``RATE`` and ``DEPTH``
apply to decisions taken from the cycle after the access. Lines already in
ways outside a new way mask stay and can still hit, and entries held above a
new quota are kept until they free. A ``MODE`` write applies to requests that
transfer after the access completes, and software must hold the context's
traffic until then.

``STATUS.DRAINED`` is set by reset. It is set again when a system-scope
release of the context completes while no other request of the context is in
flight anywhere in the block and every L1 reports that it holds no
write-cache line and no unacknowledged write of the context. It is cleared in
the cycle after any request of the context transfers on any CU port.

Regulator
~~~~~~~~~

Every memory port keeps a token bucket for each context, with the rate and
depth of that context's registers. The level counts 1/64 bytes and may go
negative. While ``RATE.EN`` is clear the bucket is held full and grants
everything. While it is set, ``RATE`` is added every cycle and the level is
capped at ``DEPTH * 64``.

Each AXI line burst costs 128 bytes, charged to one context on the port that
carries it. Reads are charged to the context whose miss, atomic or LR caused
them. Writes are charged to the dirty owner of the data (one of its writers
when several contexts wrote the line). A read miss, an allocating or
streaming write that needs an L2 entry, an exclusive access, and a walk or
range write-back start only while the level is zero or above, and subtract
their cost when they start. Victim write-backs and the write-backs caused by
host invalidations and back-invalidations never wait. They are charged to
the dirty owner when they start and can drive the level below zero, and the
owner's new misses and allocating writes are then held until the level is
back at zero.

Over any window of T cycles, the non-victim bursts charged to one context on
one port carry no more than ``DEPTH + 128 + RATE * T / 64`` bytes.

Range operations
~~~~~~~~~~~~~~~~

A range operation covers every line whose address lies between
``RANGE_BASE`` and ``RANGE_LIMIT``, both included, and acts on the L2 and the
L1 read caches. L1 write caches are not touched, so data still held there
must first be released at system scope. A base above the limit gives an empty
range, which completes in a few cycles.

============= ===================================================================================================================================
``OP``        action
============= ===================================================================================================================================
1, flush      every L2 sector in the range that is dirty for ``CTX`` (alone or with other contexts) is written to memory and left valid and clean
2, invalidate every clean L2 sector in the range is invalidated and every L1 read cache drops the lines of the range, while dirty sectors stay
3, both       the flush, then the invalidation, so no line in the range keeps data of ``CTX``
============= ===================================================================================================================================

``RANGE_STATUS.BUSY`` is set by the starting write. It is cleared, and
``IRQ_STATUS.RANGE_DONE`` set, when every write-back of the operation, and
every write-back of ``CTX`` data already in a write-back buffer when it
started, has its AXI write response, and every probe it caused has been
accepted. A write error sets ``RANGE_STATUS.ERROR`` and is logged.
