Tegmine-GCH interface
=====================

Tegmine-GCH (top module ``tg_top``) is the cache hierarchy between sixteen
compute units (CUs) and four AXI4 memory ports. Every CU has an L1 made of a
read cache and a write-combining cache, the L1s reach eight L2 slices through
a crossbar, and each pair of slices shares one memory port. Coherence follows
scoped release consistency. Stores are tracked by byte and never read for
ownership, a release waits only for its own context's writes, and an acquire
invalidates only the lines that other writers have changed. Sixteen hardware
contexts share the block and are kept from delaying one another.

This document gives everything seen at the ports and registers. It is written
so that a reference model and the tests can be built from it alone.

Parameters and clock
--------------------

============ ================ ==========================================================
parameter    default          meaning
============ ================ ==========================================================
``NumCu``    16               compute units, each with its own request and response port
``NumSlice`` 8                L2 slices, a power of two and at least 2
memory ports ``NumSlice / 2`` AXI4 masters, not a separate parameter
contexts     16               fixed, a 4-bit context ID on every request
============ ================ ==========================================================

The whole block runs on one clock, ``clk_i`` (384 MHz in the target
technology), and has one active-low asynchronous reset, ``rst_ni``. Every
port is synchronous to ``clk_i``. There are no other clock or reset domains.

Ports
-----

The structure types come from the package ``tg_pkg``. Arrays are indexed by
CU or by memory port.

=================================================================== ============ ================ ===================================================
port                                                                dir          type             meaning
=================================================================== ============ ================ ===================================================
``clk_i``                                                           in           ``logic``        clock
``rst_ni``                                                          in           ``logic``        asynchronous reset, active low
``cu_req_valid_i[NumCu]``                                           in           ``logic``        CU request valid
``cu_req_ready_o[NumCu]``                                           out          ``logic [15:0]`` CU request ready, one bit per context
``cu_req_i[NumCu]``                                                 in           ``cu_req_t``     CU request
``cu_rsp_valid_o[NumCu]``                                           out          ``logic``        CU response valid
``cu_rsp_ready_i[NumCu]``                                           in           ``logic``        CU response ready
``cu_rsp_o[NumCu]``                                                 out          ``cu_rsp_t``     CU response beat
``m_axi_aw_valid_o[P]``, ``m_axi_aw_ready_i[P]``, ``m_axi_aw_o[P]`` out, in, out ``axi_ax_t``     write address channel of port p
``m_axi_w_valid_o[P]``, ``m_axi_w_ready_i[P]``, ``m_axi_w_o[P]``    out, in, out ``axi_w_t``      write data channel
``m_axi_b_valid_i[P]``, ``m_axi_b_ready_o[P]``, ``m_axi_b_i[P]``    in, out, in  ``axi_b_t``      write response channel
``m_axi_ar_valid_o[P]``, ``m_axi_ar_ready_i[P]``, ``m_axi_ar_o[P]`` out, in, out ``axi_ax_t``     read address channel
``m_axi_r_valid_i[P]``, ``m_axi_r_ready_o[P]``, ``m_axi_r_i[P]``    in, out, in  ``axi_r_t``      read data channel
``hinv_req_valid_i``                                                in           ``logic``        host invalidation valid
``hinv_req_ready_o``                                                out          ``logic``        host invalidation ready
``hinv_req_i``                                                      in           ``hinv_req_t``   line address (``addr[47:7]``, 41 bits) and 8-bit ID
``hinv_ack_valid_o``                                                out          ``logic``        acknowledgment valid
``hinv_ack_ready_i``                                                in           ``logic``        acknowledgment ready
``hinv_ack_id_o``                                                   out          ``logic [7:0]``  ID of the acknowledged invalidation
``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``                 in           ``logic``        APB4 control
``apb_paddr_i``                                                     in           ``logic [15:0]`` APB4 byte address
``apb_pwdata_i``                                                    in           ``logic [31:0]`` APB4 write data
``apb_pstrb_i``                                                     in           ``logic [3:0]``  APB4 write strobes
``apb_pprot_i``                                                     in           ``logic [2:0]``  APB4 protection, ignored
``apb_prdata_o``                                                    out          ``logic [31:0]`` APB4 read data
``apb_pready_o``, ``apb_pslverr_o``                                 out          ``logic``        APB4 ready and error
``irq_o``                                                           out          ``logic``        level interrupt
=================================================================== ============ ================ ===================================================

``P`` is ``NumSlice / 2``. Every channel uses the usual valid/ready rule: a
transfer happens in a cycle where both are high, and a source holds its
payload stable from raising valid until the transfer. The CU request port is
the exception and is described below.

Address map
-----------

Addresses are 48-bit physical byte addresses. A line is 128 bytes and its
line address is ``addr[47:7]``. Each line belongs to exactly one slice, and
the slice number is the XOR fold of the line address into ``log2(NumSlice)``
bits. With eight slices that is ``addr[9:7] ^ addr[12:10] ^ addr[15:13] ^
...``, up to bit 47, where the last group holds only ``addr[47:46]`` and
folds into the two low bits. Slices ``2p`` and ``2p+1`` send their traffic to
memory port ``p``, so every AXI transaction on port ``p`` carries a line that
folds to one of those two slices.

Inside a slice the L2 set index is ``addr[16:10]``. The L1 set index is
``addr[12:7]``. These two only matter for capacity and eviction tests, since
no rule of this document depends on where a line is placed.


Compute-unit request port
-------------------------

Each CU sends one wavefront instruction per transfer. ``cu_req_ready_o`` has
one bit per context, and a request of context ``c`` transfers in a cycle where
``cu_req_valid_i`` and ``cu_req_ready_o[c]`` are both high. A ready bit never
depends on the request presented in the same cycle, so the CU may look at the
ready vector and offer an instruction of a context that can go. Until it
transfers, a request may be changed or withdrawn. A low ready bit means that
the context has run out of its own L1 resources on that CU, that it has
instructions handed back that the CU has not taken or whose missing resource
has not come back, or that the L1's input queue has no place for it (see
"Isolation"). The CU is expected to offer another context's instruction
meanwhile.

================ ==== =========================================================================================
field            bits meaning
================ ==== =========================================================================================
``op``           3    operation, encoding below
``amo``          4    atomic operation, used when ``op`` is ``ATOMIC``
``size``         1    0 for 4 bytes, 1 for 8 bytes per lane
``acq``          1    acquire annotation
``rel``          1    release annotation
``fence_pred``   2    ``{r, w}`` accesses ordered before a fence
``fence_succ``   2    ``{r, w}`` accesses ordered after a fence
``scope``        2    scope of an annotation, a fence or an atomic
``ctx``          4    context
``wave``         6    wavefront number within the CU
``tag``          8    instruction tag, echoed in every response beat
``lane_mask``    32   active lanes
``released``     1    the release step of this instruction is done, set only on an issue that follows a reissue beat
``lane[i].addr`` 48   byte address of lane ``i``
``lane[i].data`` 64   store, atomic or SC operand of lane ``i``
``lane[i].cmp``  64   compare value of lane ``i``, used by ``CAS``
================ ==== =========================================================================================

====== ========== ===================================================
``op`` name       action
====== ========== ===================================================
0      ``LOAD``   read ``size`` bytes per lane
1      ``STORE``  write ``size`` bytes per lane
2      ``ATOMIC`` read-modify-write per lane, returning the old value
3      ``LR``     load-reserved, one lane
4      ``SC``     store-conditional, one lane
5      ``FENCE``  ordering only, no lanes
====== ========== ===================================================

======= ======== ==================================================
``amo`` name     new value (``old`` is memory, ``d`` is ``data``)
======= ======== ==================================================
0       ``ADD``  ``old + d``, wrapping
1       ``AND``  ``old & d``
2       ``OR``   ``old OR d`` (bitwise)
3       ``XOR``  ``old ^ d``
4       ``SMIN`` signed minimum of ``old`` and ``d``
5       ``SMAX`` signed maximum
6       ``UMIN`` unsigned minimum
7       ``UMAX`` unsigned maximum
8       ``SWAP`` ``d``
9       ``CAS``  ``d`` if ``old`` equals ``cmp``, otherwise ``old``
======= ======== ==================================================

========= ============= ==================================================
``scope`` name          agents it includes
========= ============= ==================================================
0         ``WAVEFRONT`` the issuing wavefront only
1         ``WORKGROUP`` every wavefront of the same context on the same CU
2         ``DEVICE``    every wavefront of every context on every CU
3         ``SYSTEM``    everything at device scope, and the host
========= ============= ==================================================

Data is little-endian. Byte ``k`` of a lane's access, at ``addr + k``, is
``data[8k+7:8k]``. A 4-byte access uses bits 31:0 of ``data`` and ``cmp``
and ignores the upper half, and a 4-byte ``SMIN`` or ``SMAX`` compares 32-bit
signed values. A lane address must be aligned to the access size.

The CU must keep ``(wave, tag)`` unique among its outstanding instructions
and may reuse the pair once the instruction has completed. A wavefront number
names one hardware wavefront of the CU, which runs one context at a time, so
the CU must not have instructions of two contexts outstanding with the same
``wave``. Fields that an
operation does not use are ignored: ``amo`` and ``cmp`` outside ``ATOMIC``,
``data`` on loads and ``LR``, ``fence_pred`` and ``fence_succ`` outside
``FENCE``, and the lanes of a fence. ``scope`` is ignored on a ``LOAD``
without ``acq`` and on a ``STORE`` without ``rel``.

Wait-count contract
~~~~~~~~~~~~~~~~~~~

A wavefront must not issue another instruction after an acquire, a release
or a fence until that instruction has completed. An acquire or release here
is any instruction with ``acq`` or ``rel`` set, at any scope. Other
instructions of a wavefront may be outstanding together in any number. The
block keeps one synchronization slot per wavefront and relies on this rule,
so its behaviour is not specified for a CU that breaks it.

Synchronizations of different wavefronts of one context may be in flight
together on a CU, and the other wavefronts of the context keep issuing loads
and stores while they wait.

A ``STORE``, ``ATOMIC`` or ``SC`` with ``rel`` and at least one active lane
starts its release step when it transfers, and the L1 hands it back to the CU
until the step is done (see "Releases handed back"). The store, or the atomic
operation, is performed only when the CU issues the instruction again after
the step, so a release of another wavefront of the context that transfers
meanwhile does not wait for it. The context's bit of ``cu_req_ready_o`` stays
up while the step runs, so releases of several wavefronts of a context can be
in flight together on a CU. The read of an ``ATOMIC`` or ``SC`` with ``rel``
counts as a load of the context from the cycle it first transfers. A read
drain at device or system scope of another
wavefront of the context on the CU that transfers later (a fence with
``fence_pred.r``, or the drain of a store-release or of an atomic or ``SC``
with ``rel``) therefore waits until the atomic's last response beat has been
taken by the CU. For example, when wavefront 1 has an ``ADD`` with ``rel`` at
device scope waiting for its release step and wavefront 2 of the same context
then issues a device-scope fence R,RW, the fence completes only after the
``ADD`` has been performed at the L2 and its beat has been taken. A release
fence without ``fence_pred.r`` of another wavefront does not wait for the
atomic.

A system-scope release (a fence with ``fence_pred.w``, or a ``STORE``,
``ATOMIC`` or ``SC`` with ``rel``) also takes a system place in the L1 when it
transfers and keeps it until every slice has written back the context's dirty
lines for it. An issue again with ``released`` set takes no system place. The
L1 has one system place per context and sixteen that its contexts share, so
the write-back rounds of several wavefronts of a context can be under way
together while the context's other wavefronts keep issuing. The system
places never lower a ready bit. A system-scope release of context c that
transfers while c's own place is taken and every shared place is in use takes
no place and is handed back whole (see "Handed-back lanes"), as for any other
resource that c has run out of. A slice walks for one release of a context at a
time, so a second round of the same context waits at the slice until the first
has been acknowledged there.

Request checks
~~~~~~~~~~~~~~

An instruction is refused as a whole, and none of its lanes is performed,
when any of these holds:

* ``op`` is 6 or 7;
* ``op`` is ``ATOMIC`` and ``amo`` is 10 or above;
* ``acq`` is set on a ``STORE`` or an ``SC``;
* ``rel`` is set on a ``LOAD`` or an ``LR``;
* ``acq`` or ``rel`` is set on a ``FENCE``;
* ``op`` is ``LR`` or ``SC`` and more than one lane is active;
* ``released`` is set on an instruction that is not a ``STORE``, ``ATOMIC``
  or ``SC`` with ``rel``.

A refused instruction gets exactly one response beat with every active lane in
both ``lane_done`` and ``lane_err``. An accepted instruction can still have
misaligned lanes. Those lanes are not performed and are reported in
``lane_err`` of the beat of their line, and the other lanes proceed normally.
A refused instruction is logged as one ``REQ_FIELD`` error, also when it has
no active lane, and each beat that reports misaligned lanes as one
``REQ_ALIGN`` error.

Everything else is legal. Annotations on an atomic are free (``acq``, ``rel``,
both or neither), ``LR`` may carry ``acq`` and ``SC`` may carry ``rel``. A
fence with empty ``fence_pred`` and ``fence_succ`` is legal and does nothing.

Compute-unit response port
--------------------------

Responses use ordinary valid/ready, and the CU may hold ``cu_rsp_ready_i``
low for as long as it likes.

========================== ======= ===========================================================================
field                      bits    meaning
========================== ======= ===========================================================================
``op``                     3       ``op`` of the request
``ctx``, ``wave``, ``tag`` 4, 6, 8 identify the instruction
``lane_done``              32      lanes completed by this beat
``lane_err``               32      lanes of this beat that completed in error, a subset of ``lane_done``
``sc_fail``                32      ``SC`` lanes of this beat that failed, a subset of ``lane_done``
``retry``                  1       the beat hands lanes back to the CU instead of completing them
``lane_retry``             32      lanes handed back by this beat, zero unless ``retry`` is set
``reissue``                1       release step done, issue the instruction again with ``released`` set
``data``                   32 x 64 per lane, the loaded value, the old value of an atomic, or the ``LR`` value
========================== ======= ===========================================================================

An accepted instruction gets one beat per line it touches, that is, per
distinct ``addr[47:7]`` among its active lanes, and each beat completes the
lanes of its line, unless lanes are handed back or the instruction is handed
back for its release step (see below). The beats of one instruction may come
in any order, and
beats of different instructions, of any wavefront or context, may interleave.
An instruction is complete when the ``lane_done`` of its beats covers its
``lane_mask``. Each active lane is covered exactly once. A fence, and any
instruction with no active lane, gets exactly one beat with ``lane_done``,
``lane_err`` and ``sc_fail`` all zero. An acquire or release without active
lanes still performs its ordering actions before that beat.

A 4-byte value is zero-extended into bits 63:0 of its lane. The data of a lane
that is not completed without error by this beat, and the data of stores and
``SC`` lanes, is zero.

Handed-back lanes
~~~~~~~~~~~~~~~~~

The L1 keeps no copy of an instruction that has run out of its context's
resources. When a line group of context c finds no miss entry, output place
or write-cache line left for c, or is a store group that must wait for an
older unsent read of c on its line or for a system line place (see
"Releases handed back"), the L1 hands the lanes of that instruction
that it has not yet taken back to the CU. It sends one beat with ``retry``
set and those lanes in ``lane_retry``, and none of them is performed. Every
later instruction of context c that the L1 has accepted but not yet started
is handed back whole in the same way, a fence or an instruction without active
lanes with an empty ``lane_retry``. The retry beats of one context come in the
order in which their instructions transferred. A retry beat has ``lane_done``,
``lane_err``, ``sc_fail`` and ``data`` all zero. A system-scope release of c
that finds no system place for c (see the wait-count contract) is handed back
whole when it reaches the head of the input queue, with the same rule for c's
later instructions.

The CU must issue every handed-back instruction again, with all its fields
unchanged except ``lane_mask``, which becomes the beat's ``lane_retry``. A
wavefront's handed-back instructions must be issued again in their original
order and before any later instruction of that wavefront. The issue again
continues the same instruction under the same ``(wave, tag)``, and the
instruction is complete when the ``lane_done`` of all its beats covers its
original ``lane_mask``. Each issue performs its own ordering actions, so an
acquire load whose lanes were handed back in part acquires again once the
issued-again lanes are done, and the instruction is complete only after that.
A fence, and an instruction without active lanes, is complete with its one
beat without ``retry``.

After a hand-back, ``cu_req_ready_o[c]`` stays low until the CU has taken
every retry beat of context c and the resource that was missing is there
again (the miss entry or output place, the write-cache line, a system place
that c can take, or the older read has been sent and a system line place is
free for c). A context that runs out again when its lanes come back
hands them back again. The context still makes progress, because once its own
miss entries and write-cache lines have drained, its reserved ones take the
next line group. The same holds per wavefront only when the CU issues a
context's handed-back instructions again in the order in which their retry
and reissue beats came, except that the instructions of one wavefront keep
their original order, as the testbench's CU model does. A CU that picks
among them freely can leave one of them behind the others for as long as
they keep coming back, and the synchronization bound holds only for a CU
that keeps that order.

A refused instruction is never handed back, and gets its one beat as
described under the request checks.

A ``STORE``, ``ATOMIC`` or ``SC`` with ``rel`` that goes back in a retry beat
has not started its release step. It gives its system place back if it took
one, and its issue again starts the step as a new release. An issue with ``released`` set
is handed back like any other instruction, and the CU issues its lanes again
with ``released`` still set.

For example, a load of context 5 whose 32 lanes touch four lines, issued when
context 5 has two miss entries left, takes two of them and sends a retry beat
with the lanes of the other two lines. A store of context 5 already accepted
behind it gets a retry beat with its whole lane mask. The CU issues the load
again with those lanes, and then the store, once ``cu_req_ready_o[5]`` is
back.

Releases handed back
~~~~~~~~~~~~~~~~~~~~

The L1 keeps no copy of a release store or atomic while its release step
runs. A ``STORE``, ``ATOMIC`` or ``SC`` with ``rel`` and at least one active
lane leaves the L1 once its release step has started, with nothing performed
and no beat yet. When the step is done (at system scope, after every slice
has acknowledged the write-back round), the L1 sends a reissue beat. It has
``reissue`` set, the ``op``, ``ctx``, ``wave`` and ``tag`` of the
instruction, and every other field zero, so it completes nothing and is not a
retry beat. A reissue beat never lowers ``cu_req_ready_o``.

The CU must then issue the instruction again with ``released`` set and every
other field unchanged, ``lane_mask`` included. That issue performs the store
or the atomic without a second release step, and its beats complete the
instruction in the usual way, one per line. The beat of a store's last line
comes once the store is acknowledged at its scope. At system scope every
line's beat comes after the AXI write response of that line's write, and a
line whose write fails has every one of its lanes in ``lane_err``. If lanes
of the issue run out of resources, they come back in a retry beat and the CU
issues them again with ``released`` still set.

Each line of such an issue at system scope holds a system line place of its
CU from the cycle its line request enters the L1 pipeline until its beat
leaves. The L1 has one system line place per context and fifteen that its
contexts share, and the shared ones never lower a ready bit. A store line
group of context c, at any scope, is handed back while c's own place is
taken and every shared place is in use. No other context is held back.

An error of the write-back round of a system-scope store-release is
reported in ``lane_err`` of the beat of the store's last line.

The CU keeps the instruction of a reissue beat with the context's handed-back
instructions and issues them again in the order in which their retry and
reissue beats came, except that the instructions of one wavefront keep their
original order. The wait-count contract keeps the wavefront from issuing
anything else until the instruction is complete, so the release step is
ordered before the store or atomic, and no later access of the wavefront can
pass it. Reissue beats of one context come in the order in which their
release steps complete, which need not be the order of transfer.

For example, wavefront 3 of context 2 issues a system-scope store-release
whose lanes touch two lines. The L1 writes context 2's dirty lines through,
waits for their acknowledgments and runs the write-back round in every slice,
and then sends a reissue beat with ``op`` ``STORE``, ``ctx`` 2, ``wave`` 3 and
the instruction's tag. The CU issues the store again with ``released`` set.
The L1 writes both lines through to memory and sends two beats, each after
the AXI write response of its own line, and they cover the instruction's
``lane_mask``. If memory answers the write of the first line with DECERR, the
lanes of that line are in ``lane_err`` of its beat and the lanes of the
second line complete without error.

A ``STORE``, ``ATOMIC`` or ``SC`` with ``rel`` and no active lane is answered
like a fence. It performs its release step, and an ``ATOMIC`` with ``acq``
its acquire as well, and gets its one empty beat. It gets no reissue beat
and is not issued again.

A context is not drained while it has a reissue pending on any CU, from the
transfer of the release until the issue with ``released`` set has
transferred. The release of a handed-back instruction completes with the last
beat of its issue again, so ``STATUS.DRAINED`` stays clear and a ``MODE``
write that changes the context's mode is refused until then.

A reset abandons a pending reissue with every other outstanding instruction.
The L1 keeps nothing of it, so the CU must not issue the instruction again
with ``released`` after the reset, because it would be performed without its
release step.

Atomics and reservations
------------------------

Every atomic, ``LR`` and ``SC`` is performed at the L2 slice of its line, at
any scope below system, and in memory at system scope. The lanes of one line
request are applied in increasing lane order, so two lanes on one address see
each other's effect and each returns the value just before its own operation.

All lanes of one atomic instruction that fall on one line make one line
request, up to all 32 of them. Its performed lanes are split in lane order
into chunks of at most eight, and each chunk is performed as one operation.
Below system scope that is one read-modify-write of the line in its slice,
with no other write of the line between the chunk's first lane and its last.
At system scope it is one exclusive pair, and a pair that fails is retried
with every lane of the chunk applied again. The chunks of one line request
are performed in lane order, one after the other, but a write of another
agent to the line may fall between two of them. For example, 20 ``ADD``
lanes of one instruction on one word make chunks of 8, 8 and 4 lanes and
cause three exclusive reads and three exclusive writes when no pair fails.
Atomics on one address are performed one after the other whatever their
scope, CU or context, so each reads exactly the value that the previous write
in the coherence order left.

``LR`` reads its lane and sets a reservation for its CU, context and
wavefront on the lane's address. A slice keeps eight reservations, and a new
``LR`` of the same wavefront replaces that wavefront's old one. An ``SC``
writes its lane and clears ``sc_fail`` only when its wavefront holds a valid
reservation on the same address. A reservation is lost when the line is
written, when a host invalidation or range invalidation reaches the line, and
when an ``LR`` of another wavefront needs its place in a full table. An
``SC`` that fails writes nothing.

Every write of a line that the slice performs clears the reservations of
every scope on that line, whether it is a store, an atomic or a successful
``SC``, and whatever its agent and scope. A system-scope atomic, and a
system-scope ``SC`` that does not fail, clear them too, although the write
goes to memory and the slice keeps no copy of the line. For example, a
wavefront on CU 0 does a device-scope ``LR`` on ``X``, and a wavefront on
CU 1 then performs a system-scope ``ADD`` on ``X``. The ``SC`` of the first
wavefront on ``X`` must fail, and ``X`` keeps the sum. A system-scope ``SC``
that fails (``sc_fail``), in the slice or at memory, clears only the
reservation of its own wavefront. For example, wave 2 does a system-scope
``LR`` on ``X`` and wave 1 of its context a device-scope ``LR`` on ``X``.
When memory answers the exclusive write of wave 2's ``SC`` with OKAY, that
``SC`` fails, and the ``SC`` of wave 1 that follows must still succeed.

An ``SC`` must succeed when its wavefront's ``LR`` to the same address has
completed, no other ``LR`` has been sent to that slice since, and nothing has
written or invalidated the line since. Any other ``SC`` may fail.

A reservation also records whether its ``LR`` was at system scope, and an
``SC`` matches only a reservation of its own kind, so a system-scope ``SC``
after a device-scope ``LR`` fails, and the reverse too. A system-scope
reservation can also be lost when another system-scope atomic, ``LR`` or
``SC`` of the same slice goes to memory (see exclusive accesses below), and a
system-scope ``SC`` fails when its exclusive write is answered OKAY, for
example because the host wrote the line in memory after the ``LR``. At system
scope the rule above holds only when, in addition, no other system-scope
atomic, ``LR`` or ``SC`` has been sent to that slice since the ``LR``, no
agent has written the line in memory, and the memory has an exclusive
monitor.

When several lanes of one store cover the same word, the highest of those
lanes leaves its value, and lanes of one load on the same word return the
same value.


Memory model
------------

The rule below decides which values a load may return. It is the same in
every mode. The modes change where data is kept and how long
synchronization takes, never which results are allowed.

Words and agents
~~~~~~~~~~~~~~~~

The model works on aligned 4-byte words. Every store writes whole words,
because accesses are 4 or 8 bytes and aligned. A 4-byte access is one word
access. An 8-byte load or store is two word accesses with no order between
them, so a load may take its two halves from different stores. An 8-byte
atomic, ``LR`` or ``SC`` is a single indivisible access to both words.

Lanes of one instruction that fall on the same word are ordered among
themselves by lane number. Atomic lanes on one word are performed one after
the other in increasing lane order, with no other write between two lanes of
one chunk (see Atomics and reservations), so such a lane returns exactly the
value that the lane before it on that word left. For example, two ``ADD``
lanes of 1 on a word holding 5 return 5 and 6 and leave 7. Store lanes on
one word are ordered the same way, so the highest of them is the one later
loads can see. The lanes of one instruction on different words are separate
accesses with no order among them, so an acquire that reads one lane of a
release synchronizes with that lane's write alone.

An agent is a wavefront, named by CU, context and wavefront number, or the
host. Program order (po) is the order in which an agent's instructions
transfer on its CU port. The initial content of memory counts as a store to
every word that precedes all others.

Synchronization
~~~~~~~~~~~~~~~

A *release* is a ``STORE``, ``ATOMIC`` or ``SC`` with ``rel``, or a fence with
``fence_pred.w``. An *acquire* is a ``LOAD``, ``ATOMIC`` or ``LR`` with
``acq``, or a fence with ``fence_succ.r``. An atomic counts as both a read and
a write, ``LR`` as a read and ``SC`` as a write.

Each agent keeps these pairs in order, which we call ordered-before (ob):

* an acquire that is not a fence before every later instruction of the
  agent;
* every earlier instruction of the agent before a release that is not a
  fence (earlier loads included, see below), and every earlier access whose
  type is in its ``fence_pred`` before a release fence;
* across a fence F, every earlier access whose type is in ``fence_pred``
  before every later access whose type is in ``fence_succ``.

A release R *synchronizes with* an acquire Q of another agent when:

* the signalling store is R's own write, or, for a release fence, a store
  that follows R in program order and is ordered after it by the fence;
* the observing load is Q's own read, or, for an acquire fence, a load that
  precedes Q in program order and is ordered before it by the fence (so the
  fence needs ``fence_pred.r``);
* the observing load reads the signalling store, or an atomic or successful
  ``SC`` that follows it in coherence order through atomics and successful
  ``SC`` only (a release sequence);
* the scope of R includes the agent of Q, and the scope of Q includes the
  agent of R.

*Happens-before* (hb) is the transitive closure of ob and synchronizes-with.
For example, a wavefront on CU 0 stores ``X``, then does a device-scope
store-release of ``F``. A wavefront of another context on CU 5 does a
device-scope load-acquire of ``F`` and reads the released value. The store of
``X`` then happens before every later access of the second wavefront, which
therefore reads the new ``X`` or a later value.

Coherence
~~~~~~~~~

For every word there is one total coherence order (co) of all stores to it,
host stores included, and every agent's observations agree with it:

* if S1 hb S2, then S1 is before S2 in co;
* an agent's stores to a word are in co in program order;
* a load never returns a value older in co than one its agent has already
  read or written on that word;
* a store of an agent is later in co than every store its agent has already
  read on that word;
* the write of an atomic or successful ``SC`` immediately follows, in co, the
  store its read returned.

A host store and a GPU write to the same word without synchronization leave
the word with either value, and an atomic is indivisible only against GPU
agents and against host stores whose lines were invalidated before it.

Load values
~~~~~~~~~~~

A load L of word x may return the value of a store S to x exactly when all of
these hold:

* L does not happen before S, and S does not follow L in L's program order;
* no store S' to x exists with S before S' in co and S' hb L;
* a coherence order exists that satisfies the rules above together with
  this choice and every earlier observation.

Where no synchronization orders a store and a load, the load may return that
store or any store it does not hide, old or new. A store of a wavefront can
be seen early by other wavefronts of the same context on the same CU, because
they share the write cache, and it becomes visible to other CUs only in
coherence order. A plain store can stay in its L1 until its context releases,
so a spin loop only terminates if the writer releases at device or system
scope.

Visibility to the host
~~~~~~~~~~~~~~~~~~~~~~

Memory is what the host sees. When a system-scope release R of context c
responds, every word x in memory holds the value of the co-latest store of
context c to x that happens before R, or of a store later in co. Stores of
other contexts that happen before R are not covered. They reach memory through
a system-scope release of their own context, a range flush of that context, or
an eviction. Data that one context writes and another passes on to the host
must therefore be released at system scope by the writer's context.

The host releases to the GPU through the host invalidation port. A host store
to x counts as ordered before the host's later stores once the host has
received the acknowledgment of an invalidation of x's line sent after the
store was written to memory. The host's signalling store is a release at
system scope, and its line must also be invalidated. A GPU acquire at system
scope that reads it then synchronizes with it.

Cumulativity follows from hb being transitive. It holds within a context at
every scope and across contexts at device scope, and it does not hold through
a load that merely read a value: if CU 1 reads ``X`` written by CU 0 without
synchronizing with CU 0, a release by CU 1 does not carry ``X`` to its
acquirers.

Modes and scopes
~~~~~~~~~~~~~~~~

The modes differ in where plain accesses are performed.

=============== =================================================================================================== ===================================================================================================================================================================================================
mode            plain load                                                                                          plain store
=============== =================================================================================================== ===================================================================================================================================================================================================
release-tracked L1 read cache, with the context's unwritten bytes from its write cache on top, and the L2 on a miss merged into the context's line in the CU's write cache and written through on a release, when the context evicts its oldest line, and before an atomic, ``LR`` or ``SC`` of the context to the line
write-through   as release-tracked                                                                                  merged into the write cache and written through at once
streaming       performed at the L2, never kept in the L1                                                           sent to the L2 at once
=============== =================================================================================================== ===================================================================================================================================================================================================

Wavefront and workgroup scope need no cache action, because all wavefronts of
a context on a CU already share its write cache. Device scope is performed at
the L2 and system scope in memory. The actions at device and system scope are:

======================================== ================================================================================================================================================= ====================================================== ============================
operation                                release-tracked                                                                                                                                   write-through                                          streaming
======================================== ================================================================================================================================================= ====================================================== ============================
release                                  write through the context's lines dirty before it on this CU, then wait for the acknowledgment of every earlier write of the context from this CU same, with every line of the context                   wait for the acknowledgments
acquire                                  read from the L2, never from the read cache, then apply every invalidation the L1 accepted before the read returned                               read from the L2, then invalidate the whole read cache read from the L2
read drain (fence with ``fence_pred.r``) wait for the loads of the context on this CU that were outstanding at the fence                                                                   same                                                   same
system scope, in addition                after the device steps, every slice writes the context's dirty L2 data to memory and waits for the write responses                                same                                                   same
======================================== ================================================================================================================================================= ====================================================== ============================

An acquire fence has no read of its own. It applies every invalidation that
the L1 accepted before the loads it drains had returned.

A store-release, or an atomic or ``SC`` with ``rel``, also waits, in every
mode and at every scope, until every load of its context on its CU that
transferred before it has returned its value, and only then is its own write
performed. A plain store may respond as soon as it is merged in the L1 or
sent to the L2, which says nothing about its visibility to other agents.

A store-release responds when its store is acknowledged at its scope, that is
merged in the L1 (sent to the L2 in streaming mode) at wavefront and
workgroup scope, performed at the L2 at device scope, and written to memory
(after the AXI write response) at system scope. An atomic with ``rel`` is performed after its release and at the place
its scope names.

A system-scope release of context c writes back, in every slice, each line
whose dirty data belongs to c or to several contexts, and waits for the AXI
write responses of those write-backs. It also waits for every write-back of
such data that was already in a write-back buffer when its walk started, and
for every write-back of such data that entered a write-back buffer while the
walk ran, which covers victims evicted during the walk. If any of these
writes fails, the release reports its active lanes in ``lane_err``. A
system-scope acquire needs nothing beyond the device steps, because host
invalidations keep the L2 coherent with memory for every line the host
releases.

Where requests meet
~~~~~~~~~~~~~~~~~~~

===================================================================================== =================================================================================================================================================
case                                                                                  outcome
===================================================================================== =================================================================================================================================================
stores from two CUs to the same word, no synchronization                              either order, and all agents agree on one co order
two CUs write disjoint bytes of one line, also while one of them evicts it            both kept, because a write-back carries only the words written
store then load of one wavefront, same word                                           the load returns that store or a later one in co
load then store of one wavefront, same word                                           the load never returns that store
store then load of one wavefront, different words                                     no order
two loads of one wavefront, same word                                                 the second never returns an older value in co
atomic, ``LR`` or ``SC`` after a store of the same context on the same CU to the line the store is written through first, so the atomic operates on it
atomic after a store of another CU or context, no synchronization                     either order, and a later write-through of the other store overwrites the atomic's result
atomics to one word from any CUs, contexts and scopes                                 performed one at a time, each returning the value just before it
a release racing an eviction of one of its lines from the write cache                 the release waits for the evicted write as well
invalidation (probe) meets a read-cache hit                                           the hit may return the old value until the L1 applies the invalidation, at most 32 cycles after accepting it, and an acquire applies it first
invalidation meets an in-flight read miss                                             the miss returns old or new data to its loads and is not installed in the L1, and loads that the writer's release happens before get the new data
host invalidation meets an in-flight L2 fill of the line                              the invalidation waits for the fill and then removes the line
host write and GPU write to the same word                                             either order, and GPU data still dirty in the L2 when the invalidation arrives is written back over the host's
host write and GPU write to different words of one line                               both kept
a write or atomic to a line that has probes outstanding, including back-invalidations acknowledged only after those earlier probes have been accepted as well
host invalidation during a system-scope release of the line's dirty owner             the invalidation's write-back counts for the release, which waits for it
range operation and traffic of the range, of ``CTX`` or another context               no order for data written or fetched after the start, while data of ``CTX`` dirty in the L2 at the start reaches memory (see Range operations)
===================================================================================== =================================================================================================================================================


Isolation
---------

The contexts share the block but not its waiting. The following hold at the
ports:

* A release or acquire of context c waits only for c's own writes, loads and
  write-backs. The bound below grows with other contexts' traffic only
  through their weights at the arbiters.
* An accepted instruction of context c that runs out of c's own L1 resources
  on its CU (miss entries, write-cache lines, output places, system places,
  system line places)
  delays no
  instruction of another context on that CU. ``cu_req_ready_o[d]`` of every
  other context d behaves as if c's instruction and its hand-back were
  absent, and d's accepted instructions, fences and annotated accesses
  included, proceed without waiting for it, except that a wide atomic line
  of d waits while c is marked (see Miss-entry shares).
* ``cu_req_ready_o[c]`` goes low only while context c itself cannot take a new
  line request on that CU, has handed instructions back that the CU has not
  taken or whose missing resource has not come back, or the L1's input queue
  has no place for it. The input queue has two places shared by the contexts
  of the CU and holds at most one instruction of each context. It has no
  place for c in a cycle in which it holds two instructions, or holds one
  instruction of c that is not sure to leave in that cycle. An instruction is
  sure to leave when the grouping stage is empty and the instruction is
  neither a fence nor a release step. An instruction waits in the queue only
  for the line requests and synchronization requests of the instructions
  ahead of it to be formed, never for its own context's resources, because
  the instructions of a context that runs out are handed back. The
  instructions of one other context therefore never lower
  ``cu_req_ready_o[c]``.
* Instructions of two other contexts that fill the input queue lower
  ``cu_req_ready_o[c]`` until the head of the queue leaves. A load, store or
  atomic at the head leaves in the cycle in which the grouping stage finishes
  the instruction it holds. That instruction has at most 32 line groups, and
  each group leaves after at most two cycles (one of them for the
  store-after-read check) in which the request pipeline takes line requests,
  so the queue is full for at most 64 cycles plus the cycles in which the
  pipeline holds the coalescer's line request. A fence or release step at the
  head leaves once the grouping stage holds no instruction of its context and
  the synchronization engine takes it. The request waits in front of the
  engine only while the request before it, of any context, waits for the
  older line requests of its own context to leave the request pipeline (at
  most five), and the engine takes every request at once, so a fence at the
  head waits for the pipeline and never for another context's drain.
* Each context has
  one miss entry, one write-cache line, two output places, one system place
  and one system line place of every CU reserved for it, and may hold at
  most ``MISS_CAP`` miss entries and 17 write-cache lines.
* A write-through of context c leaves the L1 without waiting for any other
  context's room at the crossbar, and a store of c that must follow c's
  unsent read of the same line waits without holding other contexts' line
  requests.
* A context allocates L2 lines only in the ways of its ``WAY_MASK``, holds at
  most ``QUOTA.TXN`` general transaction entries and ``QUOTA.WB`` general
  write-back entries in each slice, and starts regulated AXI bursts only as
  its token bucket allows.
* Each context has its own waiting places at every slice input. A message of
  context c that cannot proceed waits in c's places and holds back only c's
  later messages at that slice, never a message of another context. While c
  has a backlog at its quota in a slice, it takes no new miss entry on a CU
  where it holds four or more (see "Slice input").
* The shares of memory bandwidth are set where an L1 grants its shared miss
  entries (see "Miss-entry shares") and where a slice grants its general
  transaction entries and write-back entries (see "Downstream shares"). The
  L1 output, the crossbar and AXI issue use weighted round robin with the
  same ``WEIGHT`` registers, but no standing queue forms in front of them.
* Invalidation probes and their acknowledgments never wait behind requests or
  responses, so no context can hold back the invalidations that another
  context's release depends on.

Slice input
~~~~~~~~~~~

Every slice input keeps the messages of each context apart. A message (a
read, a write-through, an atomic chunk or a system release) is placed in one
of the 32 message places of the slice input when it arrives. Each place holds
one whole message of up to two beats. Sixteen places are reserved, one for
each context, and the other sixteen are shared. A context holds at most four
places in a slice (its reserved place and up to three shared ones). The
crossbar offers a message of context c to a slice only while c has a place
there: the slice stalls c while c holds four places, or while c holds its
reserved place and every shared place is taken. A message is admitted only
where all its beats fit, and the slice takes every beat that the crossbar
sends it, so the request channel into a slice never waits for a context.

The messages of one context in one slice are decided in the order they
arrived. The oldest one, the head of the context, is tried in the pipeline.
A head that can proceed is performed, or takes the entry it needs, and leaves
its place. A head that cannot proceed now stays in its place, and its
context waits until the reason has ended:

============================================================================================= ==========================================================================================
the head needs                                                                                the context waits until
============================================================================================= ==========================================================================================
a general transaction entry (a miss, an atomic, ``LR`` or ``SC``)                             it has room under ``QUOTA.TXN`` and the read scheduler grants it an entry
a general write-back entry (a dirty victim of a store below system scope)                     it has room under ``QUOTA.WB`` and the write scheduler grants it an entry
a general write-back entry (a dirty victim of a read, which waits in its park place)          an entry is free to it and the write scheduler grants it (see "Downstream shares")
a reserved release entry (a write with the release flag while every general entry is taken)   its reserved release entry frees, or a general entry frees
regulator tokens                                                                              its level is back at zero or above (see Regulator)
an atomic staging buffer                                                                      a buffer is free
the end of an earlier read or atomic of its L1 and context on the same line                   the earlier access ends
a way of its ``WAY_MASK`` that is not locked, or a place for a victim                         the fill or atomic that locks the way ends, or the write-back place frees
the end of the exclusive pair on its line (a store)                                           the system-scope atomic, ``LR`` or ``SC`` ends
the end of its own system-release walk (a system release)                                     the walk ends
============================================================================================= ==========================================================================================

Every other context goes on meanwhile. A head that waits for its entry or its
tokens is tried again when it has them. A read or atomic that misses and
finds every way of its ``WAY_MASK`` locked takes no transaction entry and
asks for no tokens, so the entries stay with misses that can fetch. It is
tried again when a line of its own set unlocks, or after at most 32 cycles.
This holds also for a read or atomic that was granted an entry from its park
place. It goes back to its park place, and its next grant is not charged
again. Any other waiting head is tried again when an entry, a write-back
place, a staging buffer, an acknowledgment place or a locked line of the
slice frees, or after at most 32 cycles. Such a try takes one pipeline slot
and holds no other context. Nothing is replayed in a way that holds the slice
input. For example, if context 3 fills its quota with misses, its next read
waits in its places, context 3 is stalled at the crossbar once it holds four
places, and the reads and writes of the other fifteen contexts at that slice
are decided as if context 3 were absent.

A context whose read or atomic waits in its park place at a slice because
the context holds ``QUOTA.TXN`` general entries there, while the context has
a message in its places at that slice (a parked atomic keeps its own), has a
backlog at that slice. The backlog lasts until the context's places at that
slice are empty, also across the few cycles between one parked request
taking its entry and the next one parking. While a context has a backlog at
any slice, it acts on every CU as if its ``MISS_CAP`` were 4, from the
third cycle after the backlog starts to the third cycle after it ends. It
keeps the miss entries it holds until they free and takes a new one only
while it holds fewer than four. The later chunks of an atomic line that
started before are the exception, because their entries were set aside when
the line started (see "Miss-entry shares"). Its queue therefore waits in its
own places at the slices and in the CU, which gets its lanes handed back, and does not
take the shared miss entries that other contexts on its CUs need. For
example, context 15 with a quota of one entry, gathering lines that miss
from every CU, would otherwise keep its 17 miss entries busy on each CU
while its misses drain at one per slice and memory round trip, and leave the
four other active contexts of a CU one shared entry each. A context whose
parked request waits only for its regulator or for a free entry in the pool
has no backlog.

Request messages are at most two beats. A read, a system release and an
atomic, ``LR`` or ``SC`` of at most four lanes are one beat, and a
write-through is two. An atomic chunk carries up to four lanes, each with its
operand and compare value, in a beat, so a chunk of five to eight lanes is
two beats. An atomic line request of more than eight lanes leaves the L1 as
same-line chunks in lane order, one message each, and is answered with one
result message per chunk. At the slice every chunk is a line request of its
own, so a later chunk waits behind the earlier ones of its line under the
same-line order rule below. For example, a 32-lane ``CAS`` on one line is
four two-beat messages, each waiting at the slice until the one before it has
been performed.

An atomic, ``LR`` or ``SC`` takes one of the slice's two staging buffers
together with its transaction entry, after its regulator has granted its
bytes, and keeps it until its response. Its beats wait in its context's
places until then. An atomic that waits for tokens, for an entry, for a
staging buffer or behind an earlier read or atomic of its L1 and context on
the same line holds neither an entry nor a staging buffer.

A write with the release flag takes one of the four reserved release entries
of the slice when no general entry is free to it. A context holds at most one
reserved release entry in each slice, so a second release-flagged write of
the same context waits for the first, or for a general entry. The same holds
for an atomic or ``SC`` with the release flag. These entries are the places
in which a slice keeps a write's acknowledgment until its probes are
accepted, so a context that keeps writing with the release flag while every
general place is taken gets one such write through at a time, and the other
three reserved entries stay open for other contexts' releases.

The holds that can keep a head waiting for memory round trips are these. Each
holds back only its own context's messages at that slice:

============================================================================================== ===============================================
hold                                                                                           ends within
============================================================================================== ===============================================
a miss or a write to a missing line finds every way of its ``WAY_MASK`` locked                 ``2L + 64`` cycles
a write to a missing line finds no place for a victim                                          ``2L + 64`` cycles
a store meets the line of a system-scope atomic, ``LR`` or ``SC`` whose pair is at memory      ``(3 + 2 * LIMIT) * L + 64`` cycles
an atomic, ``LR`` or ``SC`` finds both staging buffers taken                                   ``H`` cycles
a read or atomic waits for an earlier one of its L1 and context on the same line               when the earlier one ends
============================================================================================== ===============================================

A way is locked from the allocation of its fill or atomic to the merge. The
fill's read was granted by the regulator when its entry was taken, so it
waits only for the AXI issue arbiter and lands within ``2L + 64`` cycles, the
``H`` of the bound below. A write-back entry is freed by its B response within
the same time. A system-scope atomic holds its line from its write-back to
the end of the pair, which is one write-back and at most ``1 + LIMIT``
exclusive reads and as many exclusive writes, each within ``L``. That is less
than the ``(6 + 4 * LIMIT) * L + 128`` that the bound charges while such an
atomic is in flight. A staging buffer is held only by an atomic that has its
entry and its tokens, so it frees within ``H`` whatever the ``RATE`` of any
context, and every hold in the table fits in the synchronization bound.

Miss-entry shares
~~~~~~~~~~~~~~~~~

Each CU has 32 miss entries. Every context keeps one of them reserved, and
the other entries are shared by weight among the contexts that want entries
on that CU. A context that holds none can always take its reserved entry.

The L1 keeps a virtual time for each context. Every entry that the context
reserves, its reserved entry included, advances the context's time by
``4096 / WEIGHT`` rounded to the nearest whole number, where a ``WEIGHT`` of 0
counts as 1. A line therefore costs 4096 at weight 1, 1024 at weight 4 and
273 at weight 15. The floor is the lowest time among the contexts that want
entries and hold fewer than their ``MISS_CAP``. A context may take a shared
entry while a shared entry is free, it holds fewer than its ``MISS_CAP``, and
its time is less than 8192 (two lines at weight 1) ahead of the floor.

For example, when contexts 0 to 3 at weights 1 to 4 keep missing on a CU,
context 3 starts four lines for every line context 0 starts, because each
line moves context 3 a quarter as far. The entries are divided by the lines
started, not by the entries held, so a context whose misses take longer to
come back holds more entries for the same share of the lines. With memory
saturated the lines started are the bandwidth, so the bandwidth follows the
weights. ``MISS_CAP`` is only an upper bound. At its reset value of 17 it
limits none of these contexts, and a context at its cap leaves the floor, so
it never holds the others back.

A context that does not want entries is pulled up to the floor, so it banks
no credit while it is idle and does not take a burst of entries when it
starts again. A context that runs alone on a CU is the floor itself and may
take every shared entry up to its ``MISS_CAP``. When another context starts,
it starts at the floor, and the two share the entries that free from then on
by their weights. A context that took more than its share pays it back,
because its time runs ahead and it takes no shared entry until the floor is
within 8192 again. Only the reserved entry and the atomic lines described
below can take a context past the window. Reservations are not charged while
the context is 12288 (three lines at weight 1) or more ahead of the floor,
so no context owes more than that.

The L1 does not see the instructions that the CU holds back while
``cu_req_ready_o[c]`` is low, so it judges demand from reservations. A
context is taken to want entries from each entry it reserves until 32
cycles have passed in which it could have reserved one and
``cu_req_ready_o[c]`` was high, while no context of its CU reserved any.
A context whose want has lapsed is out of the floor, so the free entries go
to the contexts that still ask for them.

An atomic line of more than eight lanes needs an entry for each of its up to
four chunks at once (see "Atomics and reservations"), and its first chunk
leaves the coalescer only when the context can take four entries. The
context must hold at most ``MISS_CAP - 4``, four shared entries must be
free, and its time must be within the window unless the context is marked
as described next. As the first chunk takes its entry, three more are set
aside for the line, and no other context can take them. The later chunks
take those entries whatever the time, the cap, a backlog or the other
contexts do meanwhile, so a line that has started always finishes. Entries
set aside for chunks that the line does not have are free again once its
last chunk has its entry. When the first chunk finds no room, its context is
marked as waiting, unless another context already is. The marked context starts its
line as soon as four entries are free, whatever its time, and the entries
are charged to it like any others. Until then no other context starts such a
line, and the other contexts take a shared entry only while more than four
are free. The marked context therefore waits only for entries already in
flight on its CU, and its line starts at the latest when four of those
misses have been delivered.

The floor follows the charges a few cycles late, because the L1 works it out
from registered times (see "Register rules" for the delay of a ``WEIGHT`` or
``MISS_CAP`` write).

Downstream shares
~~~~~~~~~~~~~~~~~

Two schedulers in each slice set the contexts' shares of memory bandwidth.
The read scheduler grants general transaction entries to misses, atomics,
``LR`` and ``SC``. The write scheduler grants general write-back entries to
the dirty victims of stores below system scope, with or without the release
flag, and to those of reads. Every line that leads to AXI traffic is charged
128 bytes to a virtual time: the bytes one line moves on the R channel, or the four beats a
write-back puts on the W channel, beats without a strobe set included. A
read is charged to the read scheduler when its entry is taken. Every
write-back that a slice starts is charged to the write scheduler when its
write-back entry is allocated, whichever entry it takes and whether or not
the scheduler granted it, to the dirty owner recorded with its data (the
storing context for a system-scope store, and the releasing context for a
system-release walk). Every charge, including the charge of a grant that is
taken, reaches the virtual time in the cycle after the entry is taken or
allocated. No grant goes to a context on a virtual time that still lacks one
of its charges.

A store whose dirty victim needs a general write-back entry takes one at
once when an entry is free, its context has room under ``QUOTA.WB`` and no
other context waits for the write scheduler. Otherwise the store stays in
its context's places and the context waits there, as it would for its
transaction quota. When an entry frees, the scheduler grants it to one of
the waiting contexts, and the entry is kept for that context until its head
is tried again, so no other write-back can take it in between. The
write-backs of system-release walks and range flushes are counted under the
releasing context's ``QUOTA.WB`` and take their entries under the same rule
as stores. A step whose line needs a general write-back entry takes one at
once when an entry is free, its context has room under ``QUOTA.WB`` and no
context waits for the write scheduler. Otherwise the step marks its context
as waiting for the write scheduler, beside the contexts whose stores wait,
and the walk tries the set again on its next turn. A grant for a step is kept for the
context until its next walk or range step is tried, and that step takes the
entry if it still has a line to write back. A context whose store and step
both wait is granted for the store first. The context's messages are not
held while only its walk waits. The victims of atomics, system-scope stores
and the removals of host invalidations and system-scope atomics take free
general entries without a scheduler. None of these, nor the victims of
reads, are counted under ``QUOTA.WB``.

A read miss whose dirty victim needs a general write-back entry takes one at
once when an entry is free and no context waits for the write scheduler.
Otherwise the read waits in its context's park place, marked as waiting for
a write-back entry, and the context waits for the write scheduler beside the
contexts whose stores wait, with no need of room under ``QUOTA.WB``. The
context's later messages wait in its places
as for any parked read, while the reads of other contexts go on. When the
scheduler grants the context an entry, the entry is kept for it until its
read is tried again, and only then does the read scheduler offer the read.
The write scheduler charges such a grant one line to the reading context,
because the write-back itself is charged to the victim's dirty owner, who is
another context. The read scheduler charges the read one line when it takes
its transaction entry, like any other read, and a read that has to wait
again after that is not charged again there.

For example, when the readers' misses evict the writers' dirty lines and
the write-back entries are what binds, the waiting readers and writers get
the freed entries in proportion to their weights, and the readers' shares of
the read bytes follow their weights. The writers' shares of the written bytes
do not. Every line a writer makes dirty is written back once, by whichever
miss evicts it, so a writer's written bytes follow the rate at which its
stores reach the slice. A store that lands on a clean line, which a reader's
miss has just emptied of the writer's data, needs no write-back entry and
passes no scheduler. The readers' misses pick their victims whatever the
writers' weights, so a weight-1 writer gets as many such free stores as a
weight-4 one. The charges for the readers' evictions slow a writer only
while its own stores wait for the write scheduler.

Reserved grants
^^^^^^^^^^^^^^^

Entries reserved for release-flagged writes and probe-class work are granted
outside the schedulers, so that a release or a host invalidation goes on
while every general entry is busy. A release-flagged store below system
scope whose dirty victim finds no general write-back entry free to it, as
above, takes one of the four reserved write-back entries of the slice. A
context holds at most one reserved write-back entry in each slice, as it
holds at most one reserved release place, so the other three stay open for
the releases of other contexts. When the context already holds one, the
store waits for the write scheduler like any other store. A host
invalidation takes a reserved write-back entry when no general one is free,
whatever context owns the line, and so do the victim of a release-flagged
atomic and the write of a system-scope store-release.

A victim that takes a reserved entry never waits for a virtual time or for
tokens, but its bytes are charged like any other. Its write-back is charged
one line to its dirty owner's virtual time in the write scheduler when its
entry is allocated, and to the dirty owner's token bucket when the port
takes its first beat (see Regulator). Apart from the limits that keep the
counts from wrapping, neither charge is refused, so the virtual time can run
ahead of the scheduler's and the level can fall below zero. We call this
debt. A waiting context is only ever pulled up to one quantum
behind the scheduler's virtual time, never down, so it keeps its debt, and
its later stores wait at the write scheduler until the other waiting
contexts have been granted as many bytes by weight. Its later regulated
requests wait until its level is back at zero. An entry that is allocated
never waits on a regulator, because every ask comes before the allocation.

The release-flagged write itself takes an acknowledgment place, general or
reserved, and moves no bytes on AXI. The line it writes is charged when it is
written back, to its dirty owner, like the line of any other write. For
example, a weight-1 context that releases after every line it stores evicts
one of its own dirty lines with each write once its ways are full. Each such
write-back is charged to it, whether the entry came from the scheduler or
from the reserved ones, so its virtual time moves by one quantum for every
line it writes and it gets no more than its share of the written bytes while
other writers wait.

Each scheduler keeps a virtual time per context. A charge advances the
context's virtual time by its quantum, four times ``round(8192 / WEIGHT)``
for the 128 bytes of a line. Only
contexts whose head waits for what the scheduler grants, that have room
under their quota and that their regulator does not hold take part. Among
them the context with the lowest virtual time wins, and on equal times the
lower context number. A context that had nothing waiting rejoins at most one
of its own quanta behind the virtual time of the scheduler's latest grant,
so it neither banks credit while idle nor loses its turn for want of a deep
queue. A context whose read waits in its park place for a write-back entry
takes no part in the read scheduler until the entry is kept for it, but it
keeps its virtual time there, down to at most 2^22 (128 lines at weight 1)
behind the scheduler's, so it does not lose its turn for a transaction entry
while it waits for the write scheduler. For example, with contexts 0 and 1
at weights 1 and 4 both waiting all the time, context 1 wins four grants for
every one of context 0.

The regulators charge the same 128 bytes per line as the schedulers (see
Regulator). Whatever their weights, contexts that keep a message waiting at
a slice get that slice's entries in proportion to their weights, and the
requirement of 5% of the weighted share over every 20,000-cycle window
applies to the read bytes of readers and the written bytes of writers
separately.

A context keeps a message waiting only if it has enough misses in flight.
With memory of at most 200 cycles, a miss spends at most ``2L + 96`` cycles
(496 cycles) from the grant of its transaction entry to its response beat at
the CU, which the share tests report as the L1 miss round trip.

Synchronization bound
---------------------

The testbench checks every synchronization against the bound below. The
latency of an instruction S is the number of cycles from its transfer on the
CU port to the transfer of its last response beat (the difference of the two
cycle numbers), not counting cycles in
which that CU holds ``cu_rsp_ready_i`` low. When lanes of S are handed back,
the latency runs from S's first transfer, and cycles in which the CU has taken
every retry beat of S and ``cu_req_ready_o[c]`` is high but S has not been
issued again are not counted. The same holds for a release handed back for
its release step, from the cycle its reissue beat is taken until it is
issued again. The bound holds when the
regulator of S's context is disabled. A regulated context only gets a
progress guarantee.

The bound uses these quantities, which the testbench can compute from the
traffic it sends:

=============== ===================================================================================================================================================================================================================================
name            meaning
=============== ===================================================================================================================================================================================================================================
c, w            context of S and its ``WEIGHT``
W               sum of the weights of all contexts with a request in flight, on any CU, at any time while S is in flight, c included, plus 15 while a host invalidation is in flight (a running range operation counts as a request of its ``CTX``)
R               ``ceil(W / w)``
q, q\ :sub:`wb` ``QUOTA.TXN`` and ``QUOTA.WB`` of c
m               the lowest ``MISS_CAP`` of c while S is in flight, or 4 if that is lower and c has a backlog at any slice while S is in flight
G               ``max(R, ceil(32 / q), ceil(17 / m))``
G\ :sub:`wb`    ``max(R, ceil(12 / qwb))``
L               the longest time the memory takes for any transaction of the run, from the first cycle its address is offered to its last R beat or its B transfer
H               ``2L + 64``, or ``(6 + 4 * LIMIT) * L + 128`` while a system-scope atomic, ``LR`` or ``SC`` of any context is in flight (``LIMIT`` from ``EXCL_RETRY``)
H\ :sub:`wb`    ``2L + 64``
a               number of line requests of S (0 for a fence)
N               line requests of stores, atomics, ``LR`` and ``SC`` of c on S's CU that transferred before S and after the latest device- or system-scope release of c on that CU that had completed when S transferred (since reset if none)
K               other line requests of c, on any CU, in flight at any time while S is, not counted in N and not of S
D               distinct lines written by c, or by two or more contexts, since the start of the latest system-scope release of c that had completed when S transferred (since reset if none)
Y               system-scope releases of c other than S, on any CU, in flight at any time while S is
=============== ===================================================================================================================================================================================================================================

An atomic line request of more than eight lanes counts once for each of its
chunks in a, N and K.

One system-release walk is charged

``Twalk = 512 * R + 2 * R * D + Hwb * (3 + Gwb * D / 12)``

cycles. Every instruction that is not at system scope, annotated or not,
completes within

``Tdev = 300 + 16 * R * (N + K + a) + H * (1 + G * (N + K + a) / 32) + Y * Twalk``

cycles, where the last two terms are dropped when ``N + K + a`` is 0. A
system-scope release completes within

``Tsys = Tdev + Twalk``

cycles, where the ``Y`` term is kept even when ``N + K + a`` is 0, plus
``Hwb`` for a store-release. The ``Y`` term is there because a slice walks
for one release of a context at a time and decides the context's messages in
the order they arrived. A write, read or SYS_RELEASE message of c that
reaches a slice behind the SYS_RELEASE message of another release of c
therefore waits there for that release's walk. So does a release of c that
drains the write, and an instruction handed back behind a release of c that
found no system place, because a place frees only when a walk ends. A
system-scope atomic, ``LR`` or ``SC`` adds
``(6 + 4 * LIMIT) * L + 128`` to the bound it would have at device scope, or
to ``Tsys`` when it also releases. A system-scope acquire has the device
bound.

For example, a device-scope release fence with 8 dirty lines, by a context
alone in the block (R = 1, K = 0, quotas at reset) against memory of at most 200 cycles has
``Tdev = 300 + 128 + 464 * 1.25 = 1008`` cycles. The bound allows for a miss
waiting behind 32 busy entries and for queueing at every arbiter, which is
why it is far above the typical latency. The constants leave roughly a
factor of two over the worst case we expect from the design.

Performance targets
~~~~~~~~~~~~~~~~~~~

These are measured by dedicated tests rather than checked per instruction.

==================== ====================================================================================================================================== ===================================================================
target               conditions                                                                                                                             required
==================== ====================================================================================================================================== ===================================================================
L2 read bandwidth    all 16 CUs issue random hits spread over the slices                                                                                    at least 85% of 512 bytes per cycle
device-scope release one context releases 8 dirty lines at device scope while another releases 2,000 dirty lines at system scope, memory latency 200 cycles within 150 cycles of issue
bandwidth share      16 contexts saturate the memory ports with weights 1 to 4                                                                              each within 5% of its weighted share over every 20,000-cycle window
==================== ====================================================================================================================================== ===================================================================


AXI4 memory ports
-----------------

Each port is an AXI4 master with 48-bit addresses and 256-bit data. Every
transaction moves one line as an INCR burst of four 32-byte beats.

========= ===============================================
field     value
========= ===============================================
``id``    see below
``addr``  line address, bits 6:0 zero
``len``   3 (four beats)
``size``  5 (32 bytes per beat)
``burst`` 1 (INCR)
``lock``  1 for an exclusive access, otherwise 0
``cache`` ``4'b0011`` (normal, non-cacheable, bufferable)
``prot``  ``3'b000`` (unprivileged, secure, data)
``qos``   0
========= ===============================================

A port has at most 64 reads and 64 writes outstanding. No two outstanding
reads of a port share an ARID and no two outstanding writes share an AWID.
The exclusive write of an atomic or ``SC`` carries the same ID as the
exclusive read it pairs with. Apart from these rules the ID values carry no
meaning for the memory. Responses may return in any order, and read beats of
different IDs may interleave. ``m_axi_r_ready_o`` and ``m_axi_b_ready_o`` are
high whenever the block is out of reset and initialization.

Write beats go out in address order with ``last`` on the fourth. The data of a
burst follows the bursts' AW order, and no W beat is presented before the AW
of its burst has been presented. Strobes are set in groups of four bytes:
a word's four strobe bits are set exactly when the word is dirty in a
write-back, or written by the store or atomic in a system-scope write. A beat
whose strobes are all clear is still sent. A write-back therefore never
carries a word that the GPU did not store.

On each port a line has at most one transaction outstanding at any time. A
read never overlaps a write of the same line, two writes of a line never
overlap, and the exclusive write of a pair is issued only after its exclusive
read has returned EXOKAY.

Exclusive accesses
~~~~~~~~~~~~~~~~~~

A system-scope atomic, ``LR`` or ``SC`` is performed in memory as an AXI
exclusive pair, one chunk of a line request at a time. The slice of the
line works through these steps for each chunk:

1. It waits behind every earlier operation of the slice on the line, as any
   atomic does.
2. It removes the line as a host invalidation would. Dirty words of the line,
   of any context, are written to memory with an ordinary write and the slice
   waits for its write response. The line is invalidated in the L2, and every
   L1 that may hold it must accept an invalidation probe before the next step.
3. It reads the line with an exclusive read (``lock`` 1). An ``SC`` skips
   this read.
4. When every beat of the read has come back EXOKAY, the lanes are applied in
   lane order to the returned line, exactly as at device scope. An ``LR``
   sets its reservation here and ends.
5. It writes the line with an exclusive write that carries the ID of the
   exclusive read. Its strobes cover every word that a lane of the request
   operated on, also where the value did not change (a failed ``CAS``, for
   example), and no other word. An ``SC`` writes the word or words of its
   lane. The exclusive write is never issued before its read has returned
   EXOKAY. An ``SC`` without a matching reservation fails without an
   exclusive access, although step 2 may already have written dirty words
   back.
6. It answers the CU once the exclusive write has its response. The line is
   not installed in the L2, so the next access to it reads memory.

For example, a system-scope ``ADD`` of 1 on a word that holds 5 in memory and
9 dirty in the L2 first writes 9 back, reads 9 with EXOKAY, writes 10 with
EXOKAY and returns 9.

An exclusive pair that fails is retried from the exclusive read. The retry
limit is ``EXCL_RETRY.LIMIT`` as the slice holds it when the pair fails (see
"Register rules"), and 0 means one
attempt and no retry. The results are:

============================ ============== ================================================================================================================================================
transaction                  response       result
============================ ============== ================================================================================================================================================
exclusive read of an atomic  EXOKAY         the lanes are applied and the exclusive write follows
\                            OKAY           the memory has no exclusive monitor: lanes in error, nothing written, ``EXCL_NOMON`` logged, no retry
\                            SLVERR, DECERR lanes in error, nothing written, ``AXI_READ`` logged, no retry
exclusive write of an atomic EXOKAY         lanes complete with the old values of this attempt
\                            OKAY           the pair failed: retried from the exclusive read while fewer than ``LIMIT`` retries were made, otherwise lanes in error and ``EXCL_FAIL`` logged
\                            SLVERR, DECERR lanes in error, ``AXI_WRITE`` logged, no retry
exclusive read of an ``LR``  EXOKAY         value returned, reservation set
\                            OKAY           lane in error, ``EXCL_NOMON`` logged, no reservation
\                            SLVERR, DECERR lane in error, ``AXI_READ`` logged, no reservation
exclusive write of an ``SC`` EXOKAY         ``SC`` succeeds
\                            OKAY           ``SC`` fails (``sc_fail``, not ``lane_err``), not retried, nothing logged
\                            SLVERR, DECERR lane in error, ``AXI_WRITE`` logged
write-back of step 2         SLVERR, DECERR ``AXI_WRITE`` logged for the write-back, and the request ends with its lanes in error and no exclusive access
============================ ============== ================================================================================================================================================

An OKAY to an exclusive read is never retried, because the write would then
be performed as an ordinary one and the operation could be applied twice.
SLVERR and DECERR are never retried either. A beat that is not EXOKAY decides
the read: SLVERR or DECERR on any beat counts as a read error, and otherwise
OKAY on any beat counts as no monitor.

An error reaches the CU as ``lane_err`` on every lane of the chunk, with
zero data and ``sc_fail`` clear. It is logged once per chunk, with the line
address and the request's context, and it sets
``IRQ_STATUS.ERROR``, which raises ``irq_o`` when ``IRQ_ENABLE.ERROR`` is
set. A failed attempt that is retried is not logged. A system-scope atomic
or ``SC`` with ``rel`` counts as a release in ``RELEASES`` and ``REL_LAT_*``
of its context, whether it ends in error or not, with its latency measured
to its last response beat.

Other requests meet a system-scope atomic, ``LR`` or ``SC`` on its line as
follows, whatever their CU, context or scope:

================================================================================= ================================================================================================================================
case                                                                              outcome
================================================================================= ================================================================================================================================
load, store, atomic, ``LR`` or ``SC`` on the line reaching the slice after it     performed after the exclusive pair has ended, so a load returns the atomic's result or a later value, and a store is later in co
load, store, atomic, ``LR`` or ``SC`` on the line reaching the slice before it    performed first, and a store still dirty in the L2 is written back in step 2
store to the line while the pair is at memory                                     held at the slice input until the atomic ends, then merged in the L2
host invalidation of the line arriving while it runs                              acknowledged after the exclusive pair has ended
system-scope atomic arriving while a host invalidation of the line is in progress waits for that invalidation's acknowledgment
host write to memory between the exclusive read and the exclusive write           the exclusive write is answered OKAY and the pair is retried, so the host write is never lost
================================================================================= ================================================================================================================================

A slice has two atomic staging buffers, which device- and system-scope
atomics, ``LR`` and ``SC`` share, so at most two system-scope chunks are in
flight per slice, and at most one per line. Two whose lines map to the
same exclusive AXI ID run their pairs one after the other. Every other request
of the slice, of any line, proceeds while an exclusive pair is at memory,
except a store to the line of a system-scope atomic, as the table says, and
the later requests of that store's context in the slice. A
system-scope request holds a general transaction entry of its context from
step 1 to its response. It asks its context's regulator once, when it takes
that entry, as a read miss does, and its retries do not wait for the
regulator.

Host invalidation port
----------------------

The host sends line addresses (``addr[47:7]``) with an 8-bit ID. The block
returns the ID on the acknowledgment channel once all of these hold:

* every dirty word of the line, of any context, has been written to memory
  and has its AXI write response;
* the line is invalid in the L2;
* every L1 that may hold the line has accepted an invalidation probe for it.

Acknowledgments may return in any order. The host must keep the IDs of its
outstanding invalidations distinct, and ``hinv_req_ready_o`` may stay low for
as long as the block is busy. A line that is not cached is acknowledged too.
Two invalidations of one line may be outstanding, and each gets its own
acknowledgment. A write error of the write-back is logged and the
acknowledgment is still sent. L1 write caches are not touched, so GPU stores
not yet written through can later overwrite host data in the same words,
which is the free order of unsynchronized writers.

The host's contract, to release data to the GPU, is:

1. write the data to memory;
2. send an invalidation for every line written;
3. wait for all of their acknowledgments;
4. write the signalling word to memory and invalidate its line.

To acquire data from the GPU, the host waits until a system-scope release by
the writing context has completed, for example by polling a word that the
context writes with a system-scope store-release, and then reads memory.


Registers
---------

The APB4 slave holds 32-bit registers at byte addresses on the 16-bit
``apb_paddr_i``. Global registers sit at the bottom of the map. Each context
has a block of registers at ``0x1000 + ctx * 0x100``, so the address of a
per-context register is that base plus its offset in the context table. For
example, the weight of context 5 is at ``0x1000 + 5 * 0x100 + 0x0C``, which is
``0x150C``.

Outside reset initialization, every access completes with ``apb_pready_o``
high after at most three wait states, and a testbench must not assume a fixed
number. ``apb_pprot_i`` is ignored. Bytes of a write whose ``apb_pstrb_i`` bit is clear keep their old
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

================== ===== ============== ====== ==========================================================================================================
register           bits  field          access meaning
================== ===== ============== ====== ==========================================================================================================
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
\                  31    ``VALID``      W1C    the log holds an error, and clearing it also clears ``ADDR``, ``CTX`` and ``KIND`` and rearms the log
``ERR_COUNT``      15:0  ``COUNT``      RW     errors logged since the count was last written, saturating at ``0xFFFF`` (a write loads the written value)
``RANGE_BASE_LO``  31:7  ``ADDR``       RW     bits 31:7 of the first line of the range (bits 6:0 read as zero)
``RANGE_BASE_HI``  15:0  ``ADDR``       RW     bits 47:32 of the first line of the range
``RANGE_LIMIT_LO`` 31:7  ``ADDR``       RW     bits 31:7 of the last line of the range, which is included
``RANGE_LIMIT_HI`` 15:0  ``ADDR``       RW     bits 47:32 of the last line of the range
``RANGE_CTRL``     3:0   ``CTX``        RW     context whose dirty data a flush writes back
\                  9:8   ``OP``         RW     1 flush, 2 invalidate, 3 flush then invalidate
\                  16    ``START``      W1S    starts the operation with the ``CTX`` and ``OP`` that the register holds after the access
``RANGE_STATUS``   0     ``BUSY``       RO     a range operation is running
\                  1     ``ERROR``      RO     the last completed range operation saw an AXI write error (cleared by ``START``)
================== ===== ============== ====== ==========================================================================================================

``irq_o`` is high while any bit of ``IRQ_STATUS`` is set together with its
bit of ``IRQ_ENABLE``. The error log keeps the first error after it was last
cleared and counts all of them. The kinds are:

======== ============== ==================================================== ===================================================
``KIND`` name           event                                                logged address
======== ============== ==================================================== ===================================================
0        ``NONE``       log empty                                            0
1        ``REQ_ALIGN``  a response beat reports misaligned lanes             address of the lowest such lane
2        ``REQ_FIELD``  an instruction is refused by the request checks      address of its lowest active lane, or 0 without one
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
``0x50`` ``MISS_CAP``         RW     ``0x0000_0011``
======== ==================== ====== ===============

============= ===== =========== ====== ==================================================================================
register      bits  field       access meaning
============= ===== =========== ====== ==================================================================================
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
``*_LO``      31:0  ``COUNT``   RO     bits 31:0 of the counter, and the read latches bits 47:32 for the ``_HI`` register
``*_HI``      15:0  ``COUNT``   RO     bits 47:32 of the counter as latched by the last read of its ``_LO`` register
``MISS_CAP``  5:0   ``CAP``     RW     miss entries the context may hold in each L1, 4 to 32
============= ===== =========== ====== ==================================================================================

``MISS_CAP`` is an upper bound on the miss entries of the context in each
L1. The shared entries are divided by ``WEIGHT`` (see "Miss-entry shares"),
so the reset value needs no change for the shares to follow the weights.
Every context that holds no entry on a CU keeps one reserved there, so a cap
above 17 acts as 17. The cap is at least 4 because an atomic line of more
than eight lanes takes an entry for each of its up to four chunks at once,
and keeps them until the line's one response beat. A context with a backlog
at its quota in a slice acts as if its cap were 4 (see "Slice input").

Each counter is 48 bits wide and has its own latch for the high half, so
software reads the low half first and the high half second. The counters wrap
at 2\ :sup:`48`, except the maximum latency, which saturates.

================= ==============================================================================================================================
counter           counts
================= ==============================================================================================================================
``RD_BYTES``      bytes of AXI read data accepted for bursts charged to the context and for the exclusive reads of its retried pairs (32 per beat)
``WR_BYTES``      bytes of AXI write data sent for bursts charged to the context (32 per beat, whatever the strobes)
``RELEASES``      device- and system-scope releases of the context that have responded
``REL_LAT_TOTAL`` sum of their latencies, each from the cycle the request transfers to the cycle its last response beat transfers (the difference of the two cycle numbers)
``REL_LAT_MAX``   the largest of those latencies
``STALL``         cycles in which some CU holds ``cu_req_valid_i`` high with a request of the context while its bit of ``cu_req_ready_o`` is low
================= ==============================================================================================================================

A read whose setup phase starts 16 or more cycles after an event shows it.
``CNT_CLEAR`` clears every event more than 16 cycles before its access and
none after it. An event in between may be counted or cleared.

A release here is any release of the memory model (a store, atomic or ``SC``
with ``rel``, or a fence with ``fence_pred.w``) at device or system scope.
Every such release is counted, also when several of one context are in
flight on a CU. A release handed back for its release step counts once, when
the last beat of its issue again transfers, and its latency runs from its
first transfer.
The charging of bursts to contexts is given with the regulator below.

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
* a ``MISS_CAP`` write below 4 or above 32;
* a ``RATE`` write whose ``RATE`` is 0, whatever ``EN`` holds;
* a ``MODE`` write of 3;
* a ``MODE`` write that changes the mode while ``STATUS.DRAINED`` of the context is clear (writing the current mode is accepted);
* a write to any ``RANGE_*`` register while ``RANGE_STATUS.BUSY`` is set;
* a ``RANGE_CTRL`` write that sets ``START`` with ``OP`` of 0.

``ERR_INFO`` and ``RANGE_CTRL`` are writable because of their W1C and W1S
bits, so a write to them is never refused as a write to a read-only register.

New values of ``WEIGHT``, ``RATE`` and ``DEPTH`` apply to decisions taken
at the crossbar and the memory ports from the cycle after the access. Each
slice takes the configuration through a register of its own, so new values of
``WAY_MASK``, ``QUOTA``, ``WEIGHT`` and ``EXCL_RETRY`` apply to decisions
taken in the slices from the second cycle after the access. Lines already in ways outside a new way mask stay and can
still hit, and entries held above a new quota are kept until they free. The
L1s take their configuration through a register of their own, so a new
``MISS_CAP`` applies to the miss entries that they hand out from the third
cycle after the access, and a new ``WEIGHT`` sets the charge of the miss
entries reserved from the third cycle after the access. In between, an L1
may grant or charge by either value. Time already charged stays, so the
shares move to the new weights over the next few lines. A context that holds
more entries than a lowered cap keeps them, and takes no new one until it
holds fewer than the cap. A ``MODE`` write applies to requests that
transfer after the access completes, and software must hold the context's
traffic until then.

``STATUS.DRAINED`` is set by reset. It is set again, at most ten cycles
after the response beat, when a system-scope release of the context completes
while no other request of the context is in
flight anywhere in the block and every L1 reports that it holds no
write-cache line and no unacknowledged write of the context. A reissue
pending on any CU counts as a request in flight (see "Releases handed back").
It is cleared in the second cycle after any request of the context transfers
on any CU port.

Regulator
~~~~~~~~~

Every memory port keeps a token bucket for each context, set by that
context's ``RATE`` and ``DEPTH`` registers. The level counts 1/64 bytes and
may go negative. While ``RATE.EN`` is clear the level is held at
``DEPTH * 64`` and every burst may start. While it is set, the level at the
end of each cycle is

``min(level + RATE, DEPTH * 64) - charges``

where ``level`` is the value at the start of the cycle and ``charges`` is the
sum of the costs taken in that cycle. The cap applies before the charges, so
a ``DEPTH`` written below the current level brings the level down to the new
depth in the first cycle it applies. A bucket whose ``EN`` is set starts from
``DEPTH * 64``, because it was held full while disabled. In the first cycle
after the APB access that writes them, the level test already uses the new
``EN``, and the refill and cap at the end of that cycle use the new ``RATE``
and ``DEPTH``.

Each AXI line burst costs 128 bytes and is charged exactly once, to one
context, on the port that carries it. The one exception is the exclusive
read of a retried pair, which is not charged:

======================================================== ======================= ===== ============================================================================================
burst                                                    charged to              waits charged in
======================================================== ======================= ===== ============================================================================================
read for a load miss, an atomic or ``LR``                the requesting context  yes   the cycle its slice allocates the transaction entry
first exclusive read of a system-scope atomic or ``LR``  the requesting context  yes   the cycle its slice allocates the transaction entry
exclusive write of a system-scope atomic or ``SC``       the requesting context  no    the cycle after the port takes the burst's first beat from the slice, before its AW is offered
write-back of a system-scope release or a range flush    the releasing context   yes   the cycle its slice allocates the write-back entry
write of a system-scope store                            the storing context     yes   the cycle its slice allocates the write-back entry
victim of the dirty owner's store in a general entry     the storing context     yes   the cycle its slice allocates the write-back entry
any other victim write-back                              the dirty owner         no    the cycle after the port takes the burst's first beat from the slice, before its AW is offered
write-back of a host invalidation                        the dirty owner         no    the same
======================================================== ======================= ===== ============================================================================================

The dirty owner of a line is the last context that wrote it. A burst that
waits starts only in a cycle where its context's level is zero or above. When
both slices of a port start waiting bursts of one context in the same cycle,
the second one needs a level of at least 128 bytes, and the two slices take
turns at being first. Bursts that do not wait can drive the level below zero,
and the context's waiting bursts then stay held until the level is back at
zero. A charge is dropped while the level is below -261,120 bytes, so the
level cannot wrap.

A slice asks for the bytes of a waiting burst in the cycle it decides on the
request, and the port answers in that cycle. Every ask is for 128 bytes. The
askers are:

================================================================= ==================================================================
request                                                           asks when
================================================================= ==================================================================
load, atomic or ``LR`` without a transaction entry                it would take an entry to fetch its line (a miss, or a hit on a line with invalid sectors)
system-scope atomic or ``LR`` without a transaction entry         it takes its entry
store below system scope that misses in the L2                    its victim is dirty, the storing context is its dirty owner, and the victim can be evicted now into a general write-back entry (a write-back place and any probe credit it needs are free)
system-scope store                                                it would merge and take its write-back entry
system-release walk step                                          it finds a line dirty for the releasing context and a general write-back entry is free to it
range flush step                                                  it finds a line of the range dirty for ``CTX`` and a general write-back entry is free to it
================================================================= ==================================================================

A granted ask is always used in the same cycle, so a burst is charged once
however often it was refused. A miss that is granted while an earlier miss
fetches the same line waits in its entry, and when that fill completes the
line it is answered from the L2 and its charge is not returned. A store
whose victim has another dirty owner does not ask, because it would then wait
on that context's bucket, and neither does a release-flagged store whose
victim takes a reserved write-back entry, because a reserved grant never
waits for tokens. Such a write-back is charged to its dirty owner at the
port and can take the level below zero (see "Reserved grants").

A refused request holds no transaction entry, no write-back entry and no
staging buffer, and stays in its context's places at the slice input. From
the refusal on, the slice holds the context. Its head and its walk and range
steps are not tried, and its further requests fill only its own places. The
hold ends two cycles after the context's level is back at zero or above, and
the held requests are then tried in their usual order. A waiting context
therefore spends a pipeline slot only on the first refused try after each
time its level reaches zero, and two slices of one port may each spend one.
Note that a waiting context keeps the L1 miss entries, write-cache
lines and output places it holds, up to the caps above, so another context
on the same CU can count only on the ones reserved for it.

While ``RATE``, ``DEPTH`` and ``EN`` stay unchanged and ``EN`` is set, the
waiting bursts charged to one context on one port start no more than
``DEPTH + 128 + RATE * T / 64`` bytes in any window of T cycles.

Range operations
~~~~~~~~~~~~~~~~

A range operation covers every line whose address lies between
``RANGE_BASE`` and ``RANGE_LIMIT``, both included, and acts on the L1 write
caches, the L2 and the L1 read caches. A base above the limit gives an empty
range, which completes in a few cycles.

A flush (``OP`` 1 or 3) starts in the L1s. Every L1 writes the lines that
``CTX`` holds in its write cache through to the slices, as a device-scope
release of the context would, and the slices start once every L1 has had
all of those writes acknowledged. A store of ``CTX`` that completed before
the starting write therefore reaches memory without a fence. Note that the
L1 step writes through all of the context's write-cache lines, inside the
range or not. An invalidation alone (``OP`` 2) starts in the slices at once.

============= ===================================================================================================================================
``OP``        action
============= ===================================================================================================================================
1, flush      every dirty L2 sector in the range, in a line that holds dirty data of ``CTX`` (alone or with other contexts), is written to memory and left valid and clean
2, invalidate every clean L2 sector in the range is invalidated and every L1 read cache drops the lines of the range, while dirty sectors stay
3, both       the flush, then the invalidation, so no line in the range keeps data of ``CTX``
============= ===================================================================================================================================

For example, a flush and invalidate (``OP`` 3) of context 6 over the lines
``0x1_9C00_0000`` to ``0x1_9C00_0180`` writes back the sectors of those four
lines that hold data of context 6, then drops every clean sector of them
from the L2 and drops the lines from every L1 read cache. Lines that hold
no dirty data of context 6 stay dirty in the L2.

``RANGE_STATUS.BUSY`` is set by the starting write. It is cleared, and
``IRQ_STATUS.RANGE_DONE`` set, when every write-back of the operation, and
every write-back of ``CTX`` data already in a write-back buffer when it
started or put there while it runs, has its AXI write response, and every
probe it caused has been accepted. A write error sets
``RANGE_STATUS.ERROR`` and is logged.

Requests are never held for a range operation. Every context, ``CTX``
included, may load, store and run atomics in the range while it runs, and
every rule of the memory model still holds for them. Each slice visits the
lines of the range in an order of its own and acts on a line as it finds it,
so the outcome for data that is written or fetched after the starting write
is free:

* a store that enters an L1 write cache after that L1 has started its step
  stays there until a release or an eviction writes it through;
* a write that merges in the L2 before its line is visited is flushed with
  it, and a write that merges later stays dirty;
* a line fetched again after its visit stays valid, and so does its copy in
  the L1 read cache that fetched it.

What does not depend on the traffic is this. When ``BUSY`` clears, memory
holds every byte of ``CTX`` that was dirty in the L2 within the range when
the starting write completed, or a newer value of that byte, even if the
line was evicted, written again by another context, or written back by a
host invalidation or a system-scope release in the meantime. After an
invalidation, a line of the range that was clean when the starting write
completed and that nobody fetched or wrote since is held by no cache, once
the L1s have applied the probes they accepted (at most 32 cycles later).
Software that needs one outcome for the other data holds its traffic to the
range until ``RANGE_DONE``.

Errors
------

Every error is seen at a port or in the error log, and none of them stops the
block.

=============================================================================================== ================================================================================================================================================================================================================================================
event                                                                                           seen as
=============================================================================================== ================================================================================================================================================================================================================================================
refused instruction (bad opcode or field combination, ``LR`` or ``SC`` with more than one lane) one beat with every active lane in ``lane_err``, ``REQ_FIELD`` logged
misaligned lane                                                                                 the lane in ``lane_err`` of its line's beat, the other lanes performed, ``REQ_ALIGN`` logged
AXI read error on a fill                                                                        the loads of the fill get ``lane_err``, the line is installed neither in the L2 nor in the L1, ``AXI_READ`` logged
AXI write error on a write-back                                                                 ``AXI_WRITE`` logged with the line and its dirty owner, the error reported by a system-scope release (``lane_err`` on its active lanes) or range operation (``RANGE_STATUS.ERROR``) that waited on it, and the data possibly missing from memory. The L2 drops the data, so a later load of its words may return any older value
AXI write error on a system-scope store or atomic write                                         its lanes get ``lane_err``, ``AXI_WRITE`` logged
exclusive access errors                                                                         lanes in error and logged as in the exclusive access table
APB access errors                                                                               PSLVERR as in the register rules, nothing changed
=============================================================================================== ================================================================================================================================================================================================================================================

A fence has no lanes, so an error that a system-scope fence waited on is seen
only in the log. The logged context is the one the failed transaction was
charged to. When several errors occur in one cycle, any one of them may be
the one kept as the first, and all of them are counted.

Reset
-----

``rst_ni`` resets the whole block. Its assertion acts at once, and its
deassertion is synchronized to ``clk_i`` inside the block. While ``rst_ni`` is
low every valid output (``cu_rsp_valid_o``, the AXI ``valid`` outputs,
``hinv_ack_valid_o``), every ready output (``cu_req_ready_o``,
``hinv_req_ready_o``, ``apb_pready_o``, ``m_axi_r_ready_o``,
``m_axi_b_ready_o``) and ``irq_o`` are low.

After deassertion the block clears its caches. The ready outputs stay low
until that has finished and all rise in the same cycle, at most 256 cycles
after the first rising edge of ``clk_i`` with ``rst_ni`` high. No port
accepts a transfer before then. An APB access that is presented earlier
simply waits for ``apb_pready_o``.

In the first cycle in which the ready outputs are high, every port accepts a
transfer, and the access sees the reset state. Registers hold their reset
values (every context release-tracked and drained, way mask all ones, quota
32, weight 1, regulator disabled, miss-entry cap 17). Caches are empty, so a load returns the
memory content, and a host invalidation is acknowledged without a write-back.
The counters start at zero at that cycle and count nothing during reset and
initialization.

A reset in mid-traffic abandons every transaction in flight. Outstanding
instructions get no response, outstanding host invalidations get no
acknowledgment, and data held in the caches is lost. The AXI slaves must be
reset together with the block, so no response of an abandoned AXI transaction
arrives afterwards. Memory keeps its content, and a word being written when
reset arrived holds either its old or its new value. The CUs and the host are
expected to reset their own state of the abandoned transactions too.
