Tegmine-GCH microarchitecture
=============================

This document explains how the block is built inside. What is seen at the
ports and registers is specified in ``interface.rst``, and that document
decides wherever the two seem to differ.

Every unit runs on ``clk_i`` and on ``rst_ni`` after the synchronizer in
``tg_top`` (two flops, asynchronous assertion, synchronous release). Valid
bits and control state are flops with an asynchronous reset. RAM contents are
never reset, and no unit needs an initialization walk, because every valid
bit that guards a RAM lives in flops.

Shared definitions
------------------

``rtl/pkg/tg_pkg.sv`` holds every parameter and every message type that
crosses a unit boundary: the CU request and response, the AXI4 channel
structures, the request, response and probe flits of the crossbar, the
slice-to-memory messages, the configuration bus from ``tg_csr`` and the event
records back to it. Each folder may add a private package for types that stay
inside its units (``tg_l1_pkg``, ``tg_l2_pkg``, ``tg_mem_pkg``).

``rtl/common`` holds the blocks that every unit shares: a FIFO, the
round-robin and weighted round-robin arbiters, the reset synchronizer, and the
two RAM wrappers. A weighted winner keeps the grant for up to its weight in
takes, and the round-robin pointer moves past it at the first take of its
turn. A requester that keeps asking therefore waits at most ``N - 1`` turns,
which ``make formal`` proves for three requesters, even when the others drop
their requests before their turns are used up. ``tg_ram_sp`` is a one-port RAM and ``tg_ram_1r1w`` a
register file with one read port, one write port and a bit write mask. Both
read with one cycle of latency, and a register-file read of the address
written in the same cycle returns the old data. In simulation they are
behavioural arrays. Synthesis defines ``TG_ASAP7_MACROS``, and the wrappers
then tile any array above 4,096 bits from the ASAP7 ``fakeram7`` and
``fakeregfile`` macros, with a registered row select on the read side.

``tg_wfq`` is the weighted fair queueing scheduler for the slices' entry
grants. Every context has a virtual time, and a charge of B bytes
moves it on by B / 32 times ``round(8192 / w)``, where w is the context's
weight (a weight of 0 counts as 1). The costs come from a constant table, so
there is no divider. A 128-byte read costs 32,768 at weight 1 and 2,184 at
weight 15, and we call the cost of 128 bytes at a context's weight its
quantum. The eligible context with the lowest time wins, the lower index on
a tie. The scheduler's own time V is the largest start time of the grants
taken so far. A context that is not eligible is pulled up to V minus its
quantum whenever it falls further behind, so it comes back at most one
quantum behind and cannot bank credit while it has no work. It keeps any
lead, so a context that was charged ahead of its share still pays for it.

======================== ====== =====================================================================
port                     dir    meaning
======================== ====== =====================================================================
``eligible_i[N]``        in     the context has a message waiting and may be granted now
``weight_i[N]``          in     the ``WEIGHT`` registers
``grant_valid_o``        out    a grant is offered to ``grant_ctx_o`` (also one-hot on ``grant_o``)
``accept_i``             in     the grant is taken, and ``accept_bytes_i`` are charged to its context
``charge_valid_i``       in     ``charge_bytes_i`` are charged to ``charge_ctx_i``, which need not be the granted context
======================== ====== =====================================================================

Charges are whole 32-byte beats, at most four. A slice charges a read its
128 bytes on ``accept_i``. A write-back is charged the beats it puts on the W
channel, to the dirty owner recorded in its entry, through the charge port
and with no bytes on ``accept_i``. Both ports can charge one context in the
same cycle.

The minimum is found by a tree of two registered stages with two compare
levels each (16 to 4 and 4 to 1), so a grant is offered two cycles after the
eligibility and times it was computed from. The context must still be
eligible, must have been eligible in the cycle between, and must have taken
no charge in either of the two cycles. Otherwise the pick is stale and is
dropped instead of being granted on an old time, and the tree offers the
same context again two cycles later if it is still the lowest. A context
therefore takes at most one grant every three cycles, and so does the whole
scheduler while the lowest context keeps winning. That is well above the
rate at which memory frees entries (one line per four cycles per port).

The parameters ``LateAccept`` and ``LateCharge`` register the accept or the
charge port, and its charge is then added in the next cycle. We use them
where the port follows a long decision, such as S2's allocation behind the
regulator's grant, because otherwise that decision runs on into the adders
and compares of all sixteen virtual times. A pick is also dropped in the
cycle its context's late charge lands, so the tree still never grants on a
time that lacks a charge. With ``LateAccept`` a context takes at most one
grant every four cycles, which is still the rate of one memory port. Both
schedulers of a slice set both parameters.

Two grants that were picked before a context became eligible can still be
taken after it joins and move V on by up to their own quanta. A context that
comes back from idle time may therefore take a few grants in a row. In
``tb_wfq`` a weight-5 context returning beside a weight-3 one takes at most
five in a row, where the bound is ``(k - 1) * Q(5) < 2 * Q(3) + Q(5)``.

Times are 25 bits wide and ordered by the sign of their difference. That is
exact while all of them lie within 2\ :sup:`24` of each other. A context that
is not eligible is at most one quantum behind V, an eligible one at most one
quantum plus the rise of V from the two grants in flight when it joined, and
a charge is dropped for a context that is already 2\ :sup:`22` ahead of V
(128 lines at weight 1, which a write-back owner charged beyond its share can
reach). Every time therefore stays between ``V - 2^22 - 5Q`` and
``V + 2^22 + 4Q`` with Q = 32,768, which the concurrent assertions
``WfqSpanLow`` and ``WfqSpanHigh`` check in simulation and ``make formal``
checks at a small size for 20 cycles from reset. We chose this over rebasing, because a rebase would
have to subtract from all 16 times in the cycle where grants go on.

``tg_fifo`` keeps its entries in registers unless it holds more than 4,096
bits in at least 16 entries. Such a FIFO puts them in a ``tg_ram_1r1w`` and
prefetches the oldest ones into a three-entry output queue of flops, which
shows the head ahead like the register FIFO and still lets one entry leave
every cycle. The prefetch counts only the entries already queued or in flight
and never looks at the consumer's ready, so that signal stays off the RAM
address. A push that finds the RAM empty and no read in flight is written
straight into the output queue, so it is visible in the next cycle as in the
register FIFO. ``count_o`` counts every entry, including those in the RAM and
in flight, so a consumer must use ``out_valid_o`` and not a nonzero count to
see a head.

A wide and shallow FIFO stays in registers because the macros are at least 32
rows deep. The coalescer's input queue (two entries of 5,700 bits) would need
90 register-file macros with 2 of their 64 rows used, and the output queue
would add more flops than the RAM saves. The registers are a packed
array, which synthesis keeps as flops and not as a memory, so the flow's
memory limit does not apply to them.

The unit identities (CU number, slice number) are ports tied to constants in
``tg_top``, not parameters, so a simulator builds one copy of each unit.

L1
--

Each CU has one ``tg_l1``. It contains the coalescer, the request pipeline
(``tg_l1_pipe``), the read cache, the miss entries, the output queue and the
write path (``tg_l1_write``, which wraps the write cache and the
synchronization engine). ``tg_l1_syncreq`` feeds the synchronization engine
and queues its completions, and ``tg_l1_activity`` keeps the per-context
activity outputs and the release events.

Coalescer
~~~~~~~~~

``tg_coal`` takes one instruction per cycle into a two-place queue, checks
its fields and lane alignment, and then peels off one line group per cycle in
the grouping stage. Each line request carries a 128-bit byte mask, the store
bytes in place, the atomic slots in lane order, a lane map (active, word
offset and size of each lane) for the response, and a last flag. A
fully coalesced instruction leaves in one cycle and a divergent one takes one
cycle per line.

A group is found from its leader, the lowest lane not yet sent. Every lane's
line address is compared with the leader's line (32 comparators of 41 bits),
and the lanes that match and are still to be sent form the group. For
example, a load whose even lanes read line A and whose odd lanes read line B
leaves as two requests. Lane 0 leads the first group, which takes the even
lanes, and lane 1 leads the second.

The grouping stage keeps the current group in registers: its lane mask, its
line, every lane of the instruction on that line and, for an atomic, each
lane's slot. The first group is worked out from the head of the input queue
while the instruction is loaded, and each later group from the current one's
registers while the current one leaves. Neither step waits for the room
checks, which only pick what the registers take, so a group leaves without a
lane search in its cycle. An instruction of one line leaves in one cycle and
one of two lines in two, back to back with the next instruction. The chunk of
an atomic (its lowest eight performed lanes) and the slots come from a
logarithmic count of the performed lanes. The output register loads its
payload whenever it is free, and only its valid flag depends on the room
checks.

A line group takes its resource as it leaves the grouping stage. A load or
atomic reserves a miss entry there, and a store is promised a write-cache line
(and a place in the tracking FIFO), so neither waits in the pipeline for its
context's entries or lines. When the context has none left, we hand the
lanes not yet sent back to the CU. The grouping stage turns the group into a
retry request, an empty line request with ``retry`` set and those lanes in its
lane mask, which runs through the pipeline like any empty request, and
``tg_l1_rsp`` makes it a CU beat with ``retry`` and ``lane_retry``. The stage
then takes the next instruction, usually of another context. Instructions of
the same context that are still in the input queue go back whole, each as one
retry request from the grouping stage, so the retry beats of a context stay in
transfer order and nothing of the context overtakes them. A release store or
atomic that goes back this way has not started its release step yet, so it
gives its system place back, if it took one, as it enters the grouping stage. A refused
instruction is answered as usual.

Each context has a few flops for its hand-back: the resource it ran out of
(miss entry, miss entries for a whole atomic group, write-cache line, or the
sending of an older read), a separate flag for a system place, a flag that is
set while it hands instructions back, and a 3-bit count of retry beats that
the CU has not taken yet. The hand-back flag keeps the context's ready bit
low, and it clears once the input queue holds no instruction of the context
from the CU, the count is zero and the missing resource is back. The place
is kept apart from the other resources because a context can run out of
both with one hand-back, a load in the grouping stage and a system-scope
release queued behind it. For example, a gather of context 2 whose third line finds no
miss entry sends two line requests and then one retry request with the lanes
of the other lines, and a store of context 2 queued behind it follows as a
retry request with its whole lane mask. A store that ran out of write-cache
lines asks the write cache to write the context's oldest line through, for as
long as the context waits.

A store group must not leave while an older load or atomic of its context and
line is in the pipeline or has a miss entry whose message is not yet in the
output queue, because the store's write-through must not reach the slice
first. If it waited in P1 instead, it would wait there for that context's
room at the crossbar and stall every context's line requests. The check is
split at a register, so the room checks never wait for the miss-entry compare.
The grouping stage gives the line and context of its current group from
registers, the miss entries compare the line, and ``tg_l1_pipe`` registers the
answer. In the next cycle the answer is used only if the group is still the
same one, because then no older access of the context can have entered the
pipeline in between. A new store group therefore waits one cycle for the
answer. The coalescer also keeps one flop per context that is set when the
context had no load or atomic in the pipeline, unsent in the miss entries or
in the output register in the last cycle. A store group whose context's flop
is set, and whose context has no load or atomic in the output register now,
goes at once. A store that must wait is handed back once the answer is known,
and its context's ready bit comes back when the context has no unsent message.

Fences and release steps leave the coalescer as requests to the
synchronization engine. Such a request is offered only while the grouping
stage holds no instruction of its context and the context is not handing
instructions back, so the request comes from flops and not from the room
checks.

A store-release or an atomic with release and active lanes leaves the
coalescer with its release step, and nothing of it stays behind. When the step
has completed, ``tg_l1_syncreq`` turns the completion into a reissue beat, and
the CU issues the instruction again with ``released`` set. That issue skips
the synchronization request and goes straight to the grouping stage, where a
store's groups are marked for write-through and an atomic's groups keep their
``rel`` flag. It runs out of resources and is handed back like any other
instruction, with its ``released`` mark unchanged. A release of this kind
with no active lane is sent as a fence-like request marked last, which
answers it with one empty beat and no reissue.

Per wavefront the coalescer keeps a pending flag, set when the release step
is taken and cleared when the issue with ``released`` transfers, and a 7-bit
count per context of the flags that are set. A context with a nonzero count
is reported busy to ``tg_csr``, so its drained flag cannot be set while the
instruction is back in the CU. The count and the flags are control state and
are cleared by reset, along with the rest of the hand-back state.

For example, five wavefronts of context 2 that store-release together send
five release steps and keep five pending flags. Their stores come back one by
one as their reissue beats reach the CU, and another context that releases
at the same time is not held up by them.

An atomic or ``SC`` with ``rel`` is in no miss entry and in no coalescer stage
while it is back in the CU, so the snapshot of a later read drain of the
context would miss it. ``tg_sync`` therefore keeps one flag per wavefront for
an atomic with ``rel`` whose release step it has accepted, and clears it when
``tg_l1_amorel`` reports the atomic's last beat. A read drain at device or
system scope records the flags of its context when it is accepted and waits
for those atomics as well as for its miss entries. The coalescer sends a
context's requests in transfer order, so a drain only waits for older
atomics, and their release steps never wait for the drain. An atomic without
active lanes sets no flag, because it has no beat after the step. The
context's ready bit stays up meanwhile.

A system-scope release has its system step in ``tg_l1_sysrel``, which has 32
places, one per context and 16 shared. The place is picked when the release
transfers, the context's own if it is free and otherwise the lowest free
shared one. A release that finds neither is accepted all the same, with a
flag in its queue entry. It never starts its step. It goes back whole from
the grouping stage as a retry request, and sets its context's place flag,
which keeps the ready bit low until the context's own place or a shared one
is free. The places therefore never reach the ready bits, and the other
wavefronts of a context go on issuing loads and stores while its own place
and every shared one are taken. Each wavefront remembers its place, and the place number is the
ID of the release's SYS_RELEASE messages, so the slices' acknowledgments find
it. A place is given back when the completion leaves ``tg_l1_syncreq`` as a
beat (the reissue beat of a store or atomic, or the beat of a fence). An
issue with ``released`` set takes no place. For example, three wavefronts of
context 4 that each do a system-scope fence take place 4 and shared places 16
and 17, and each slice walks for them one after another.

``cu_req_ready_o[c]`` is low while context c hands instructions back or waits
for the CU to take its retry beats or for the resource it ran out of, while it
has no miss entry or output place left in its reservation and cap, while it
has an instruction in the input queue that is not sure to leave in the next cycle,
while the queue will be full, and during reset.

A context keeps at most one instruction in the input queue. Its ready bit
counts the last free place only when the context has no instruction there,
so one context can never fill both places and hold the other contexts'
ready bits low. For example, a context whose divergent load is in the
grouping stage can queue one more instruction behind it, and a second
context can still queue one beside it. The exception is an instruction that
is sure to leave the queue in the next cycle, which is the case when the
grouping stage will be empty and the instruction is neither a fence nor a
release step. Then its context may send the next one, which keeps a context
that is alone on the CU from losing every other cycle. The FIFO shows only
its head, so we keep one flop that tells whether the last instruction pushed
is neither a fence nor a release step. With two entries that is the one
behind the head, and the check uses it when the head leaves.

A full queue still lowers the ready bit of every context with no
instruction in it. A load, store or atomic at its head waits only for the
grouping stage, which spends at most two cycles on each line group while the
pipeline takes its line requests (the second one for the store-after-read
check). ``CoalFullQueueBound`` counts those cycles against the bound in the
interface specification ("Isolation"). A fence or
release step at the head also waits for ``tg_l1_syncreq`` to take it, and
that unit holds one coalescer request at a time until its drain is done.
Removing the coupling would take a queue place per context, 16 places of
5,700 bits, which the L1 storage budget does not leave room for.

The ready bits are registered. Each flop is loaded from the next cycle's
input-queue count and context flags and the hand-back flags, so
a transfer or a hand-back in one cycle already shows in the next. After the flop the bit is
only ANDed with ``ctx_ok_i``, the miss-entry grant's registered bit and the
output-queue room. The CU request therefore reaches the ready bits only
through flops. The room is the output queue's count after this cycle's claim
and message, selected late by the message's admission (see Output queue). It
is not registered, because a ready bit that lags the room by a cycle lets
``iso_wide_cas_release_pools`` and ``coh_read_read_partial`` reach their races
too seldom.

The table gives, for each interface of the coalescer, the side whose flops
drive or take the signals with at most a few gates between.

================================================== =============================================== =================================================================================================================================================
signals                                            unit                                            registered
================================================== =============================================== =================================================================================================================================================
``cu_req_valid_i``, ``cu_req_i``                   CU                                              coalescer side (input queue)
``cu_req_ready_o``                                 CU                                              coalescer side (ready register), combined with ``ctx_ok_i``
``ctx_ok_i``, ``entry_ok_i``, ``entry_group_ok_i`` ``tg_l1mshr``, ``tg_l1_oq``                     other side for the miss-entry grants, neither for the output-queue room, which counts this cycle's message and claim
``line_ok_i``                                      ``tg_l1_write``                                 other side (write-cache room)
``evict_req_o``                                    ``tg_l1_write``                                 neither, because the ask combines the group register with ``line_ok_i``
``reserve_o``, ``promise_o``, ``take_ctx_o``       ``tg_l1mshr``, ``tg_l1_write``                  neither, because the room checks drive the other unit's counters
``store_line_o``                                   ``tg_l1mshr``, ``tg_l1_pipe``                   coalescer side (group line register)
``store_wait_i``                                   ``tg_l1_pipe``                                  other side
``sent_ok_i``, ``reads_busy_i``                    ``tg_l1_pipe``                                  coalescer side, from pipeline and miss-entry flops
``lreq_valid_o``, ``lreq_o``                       ``tg_l1_pipe``                                  coalescer side (output register)
``lreq_ready_i``                                   ``tg_l1_pipe``                                  other side (skid empty)
``sync_req_valid_o``, ``sync_req_o``               ``tg_l1_syncreq``                               coalescer side (queue head, hand-back flags, group register)
``sync_req_ready_i``                               ``tg_l1_syncreq``                               neither, because the synchronization unit checks the request's own context and wavefront
``sync_clear_valid_i``                             ``tg_l1_syncreq``                               coalescer side (it only clears the wavefront's system place flag)
``retry_taken_i``, ``retry_ctx_i``                 ``tg_l1_rsp``                                   other side (CU response queue head), counted into the flops of the retry count
``wave_place_o``                                   ``tg_l1_syncreq``                               coalescer side (system place register per wavefront)
``reissue_busy_o``                                 ``tg_l1_activity``                              coalescer side (pending count per context)
``lines_busy_o``                                   ``tg_l1_syncreq``                               coalescer side
================================================== =============================================== =================================================================================================================================================

Pipeline
~~~~~~~~

Line requests run through the four stages of ``tg_l1_pipe``. P1 reads the
tag RAM, sends the write-cache request and compares the miss entries. P2
compares the tags. P3 reads only the data banks that the request needs. P4
answers a load from the read cache, from the write cache or from both, or
hands it to the miss entries.
The write cache answers two cycles after it accepts a request, which lines up
with P3.

A one-place skid sits in front of P1, and the coalescer sees only whether it
is empty. A line request that P1 cannot take waits there and enters P1 ahead
of the next one, so a stall in P4 reaches the coalescer a cycle later instead
of rippling through four stages and the grouping stage in the same cycle.
P1 still takes one request per cycle. The skid counts as P1 for the
synchronization holds and for the store-after-read check of the coalescer.

A load whose bytes are all dirty in its context's write-cache line is answered
from there. On a read hit the dirty bytes are laid over the read-cache data.
A miss with no overlap goes to the miss entries. A miss that partly overlaps a
dirty line first asks the write cache to write that line through, and the read
waits behind the write-through in the context's output queue.

Such a miss can return a store that reached the slice after the dirty word,
so the context's later loads of the line must not take the dirty word from
the write cache either. The write-through request carries the load's byte
mask, which hides the line from later lookups at once, as for an atomic. The
loads of the context and line that looked it up earlier are in P2 and P3 at
that moment. They drop their write-cache answer and go to the miss entries.
The miss's entry starts with *install* clear, so none of these loads uses the
read cache. The miss also closes its context's older entries of the line,
because their READs may have left before the store that these loads must see,
so the loads merge into the new entry or read behind it. For example, a
wavefront stores word 7 of a line and then issues an 8-byte load of words 6
and 7 and a 4-byte load of word 7. If the first load misses, the second
merges into its entry and returns the same fill. Answered from the write
cache, it would return the store while the fill may carry another CU's later
store to word 7, an older value than the first load's.

An atomic, ``LR`` or ``SC`` writes its context's line through, closes the
line's miss entries and clears its read-cache valid bit, and then leaves as an
ATOMIC message of one or two beats (four slots per beat). A miss entry holds
at most eight slots, so an instruction with more than eight lanes on one line
takes one entry per eight lanes, a group of up to four chunks, and the CU still
gets one beat for the line.

Each chunk of a group is a message of its own, under its own entry's id, and
the slice performs it as a line request of its own. The grouping stage sends
the chunks of a line one after another, before any other line of the
instruction, so their entries are adjacent in the context's send list and
they leave in lane order. At the slice a later chunk waits in its context's
places until the one before it has ended, under the same-line order rule. The
chunks keep their entries until the group's one beat is delivered, so the
grouping stage lets the first chunk go only when its context can reserve four
entries, and the later chunks never wait for one. The first context whose
group waits for those entries is marked in ``tg_l1mshr``, and until its group
starts the other contexts take no shared entry and start no group, so the
shared entries drain to it. No chunk is sent before the group's last chunk
has its entry, and each then needs only the ordinary output-queue room. The
slice answers every chunk with one result beat, which fills that chunk's
entry.

Read cache
~~~~~~~~~~

``tg_l1rd`` has 64 sets of four ways. Data lives in four one-port 256x256
RAMs, one per 32-byte bank, at row ``set * 4 + way``. The tags of the request
path live in a one-port RAM and the 256 valid bits in flops. A second copy of
the tags sits in register files, so probes and write-through starts look up
a line without using the request port. An install is written into the copies
one cycle after it, from registers, because choosing the way and spreading it
over the write data did not fit in the install cycle. A lookup corrects the
row it read for the install of the cycle before and checks the install of its
own cycle on its own. The
invalidation queue has 32 places, four per slice, and applies one probe per
cycle. It keeps an enqueue and a dequeue count that the synchronization
engine and the load-acquires use to wait for the probes accepted before a
given moment.

Miss entries
~~~~~~~~~~~~

``tg_l1mshr`` has 32 entries of up to eight subentries, tagged by line and
context, and each entry owns a 128-byte line buffer, so every response beat is
taken on arrival. An entry is reserved before its request enters the
pipeline, by the grant described below. Each entry
has an *open* flag (it may take subentries) and an *install* flag (its fill may
be written into the read cache). A probe, a write-through start or an atomic
on the line clears both. A fill is always delivered to the subentries, one
per cycle, and installed through a pipeline slot only while *install* is set.
A load is not answered from the read cache while a miss entry of its context
on its line has *install* clear. The READ of such an entry can be answered
after a newer store, and an older load of the same wavefront may be waiting
on it, so a hit could return an older value than that load. The load merges
into the entry instead or takes an entry of its own.

A fill that may not install (any load fill without an error whose *install*
is clear when it reaches P1) still takes a pipeline slot, as a *drop*. The
drop reads the tag RAM in P1, compares in P2 and clears the line's valid bit
in P3, and it closes every miss entry of the line on its way. The entry is
freed only after the drop has passed P3. We need this because the fill can
carry data newer than the read-cache copy. For example, a device-scope
acquire load that misses while its line is in the read cache reads the L2
after another CU's store, and the probe of that store travels on its own
network and can reach this L1 after the fill. Once the entry is freed nothing
else would keep a later load of the same wavefront off the old copy. Loads
that meet the drop are handled as follows:

* a load ahead of the drop still sees the busy entry in P3 and keeps off the
  read cache as above,
* a load right behind the drop compared its tags before the clear, so it is
  killed like a load behind an atomic,
* a later load finds the line gone.

Closing the other entries keeps one that was answered before the newer store
(of another context, or full and replaced by a second entry) from installing
its older data after the drop. The drop costs one pipeline slot per such
fill. Fills that do not install are those of acquire loads and loads behind
them on a line in the read cache, of streaming loads, of loads on a line with
an unacknowledged write of this CU, of misses that partly overlap a dirty
line, of a second entry on a line that another entry installs, and of entries
that a probe, write-through or atomic closed.

A fill of a context in streaming mode takes no pipeline slot and drops
nothing, because that context's loads never use the read cache. With every
context streaming, a drop for every fill took a slot from the line requests
and closed the entries that later loads of the line merge into, and
``target_l2_bandwidth`` fell from 0.946 to 0.572 of 512 bytes per cycle. A
context changes mode only once it is drained, so none of its entries is in
flight across the change.

The fill engine drains one filled entry at a time and takes them in
round-robin order. A 32-bit mask register marks the entries above the one it
took last, and the lowest filled entry inside the mask goes next, or the
lowest filled entry of all when none is above. The chunks of an atomic group
follow their head without a pick. A filled entry therefore waits for at most
31 other drains, and each drain lasts for its own subentries and its install
or drop slot. The rotation matters because allocation takes the lowest free
entry. With a lowest-first drain, contexts that keep reloading a few lines
keep filling the low entries, and in ``coh_read_read_wave_sweep`` a filled
entry with a high number waited from cycle 1,850 to 31,651.

The write-status table (``tg_l1mshr_wst``) lists the lines that have a write
from this CU without its acknowledgment. A miss entry allocated for such a
line starts with *install* clear, because its read may reach the slice ahead
of the write on another context's queue.

The table sees an acknowledgment one cycle after it arrives. The
acknowledgment and its line are registered first and the count drops in the
next cycle, so the crossbar response ends at a flop instead of running into
the count compare and the overflow count. A line therefore stays listed for
one cycle after its last acknowledgment, which only makes a lookup more
careful. The release steps count acknowledgments in ``tg_sync`` as they
arrive and never read the table, so a release completes in the same cycle as
before. A load that follows the release at once can still find its line
listed and then allocates with *install* clear, which costs that load the
read-cache install and nothing else.

READ and ATOMIC messages leave from per-context lists in allocation order
(``tg_l1mshr_send``). Each cycle the sender picks, round robin, one context
whose list head may go (output-queue room, no write-through under way, its
atomic group complete) and moves that entry into its send register, which
offers the message to the output queue until it is taken. An ATOMIC message is counted in its
context's open epoch in the first cycle of the send register rather than in
the pick cycle, and its flits carry that epoch. The output-queue room then
ends in the pick and the send lists and never reaches the epoch counters of
``tg_sync``. When a release of the context closes the open epoch in the
pick cycle, the atomic is counted in the next epoch, just as it would be if
the room had held the pick back by a cycle. Its result cannot arrive before
its message has left, so the entry's copy of the epoch, which the result's
acknowledgment carries to ``tg_sync``, is always in place first.

Miss-entry grant
~~~~~~~~~~~~~~~~

``tg_l1mshr_grant`` decides which contexts may reserve a miss entry. It
keeps a count of the entries each context holds, reserved ones included, and
registers the grants (``can_reserve_o`` and ``can_reserve_group_o``) from the
next cycle's counts, so they are exact and reach the coalescer straight from
flops. A context holding nothing may always reserve. Any other context needs
a shared entry to be free, room under its ``MISS_CAP``, and a time that is
not ahead of the floor by the window.

We grant by virtual time rather than by entries held because the latency of
a miss depends on its context. A grant that gives every context a part of
the entries in proportion to its weight was measured at full size: the
weight-1 contexts got up to 105% of their bandwidth share and the weight-4
ones as little as 96% (``target_bandwidth_share_mixed``), because fewer
weight-1 misses wait in the queues between the L1 and AXI, so the same
number of entries turned over faster. Charging each line started makes the
lines started, and so the bandwidth, follow the weights whatever the
latency.

The time registers are:

================== ==== =========================================================================
register           bits contents
================== ==== =========================================================================
``vt_q[c]``        17   virtual time of context ``c``, compared modulo 2^17
``group_min_q[g]`` 17   lowest time among contexts ``4g`` to ``4g+3`` that are in the floor's set
``floor_q``        17   lowest of the valid group minima, held while the set is empty
``want_q[c]``      1    the context wants entries (below)
================== ==== =========================================================================

A reservation adds ``Cost[WEIGHT]`` to the context's time, from a 16-entry
table of 13-bit values that a function builds at elaboration, so there is no
divider. The floor's set is the contexts that want entries and hold fewer
than their cap. A context outside it whose time is below ``floor_q`` is
pulled up to ``floor_q``. The floor is two registered stages behind the
times, so a context that joins the set can sit briefly below a floor that
rose meanwhile. That only gives it priority for a cycle or two.

The same lag would put a context that runs alone ahead of itself. Its charges
of the last two cycles are in ``vt_q`` but not yet in ``floor_q``, so after
two reservations in quick succession it would find its lead at the window and
hand its next line group back, although it is the floor. We therefore treat
a context that is the only member of the floor's set as never ahead, and it
reserves in every cycle up to its cap while shared entries are free. With
two or more contexts in the set each one is still judged against the lagging
``floor_q``.

Every comparison on the grant path starts from flops. The lead
``vt_q[c] - floor_q`` is compared with the window of 8192 twice, once as it
is and once with the context's own cost added, and the context's bit of
``reserve_i`` picks which one applies, because a reservation in this cycle
reaches ``vt_q`` only in the next. The add and the compare sit ahead of
that mux, so nothing new follows ``reserve_i``.

Two rules keep the comparison modulo 2^17 sound. A context whose lead is
12288 or more is not charged, and only a context reserving its reserved
entry, a started atomic line or the marked context can reserve with a lead
past the window, so the lead stays below 16384 plus the floor's lag. The
pull-up keeps an idle context from falling behind by a wrap. The assertion
``GrantLeadBounded`` checks that every lead stays within 49152 either way,
well inside the 65536 at which the order would turn.

A context wants entries from its last reservation until a five-bit counter
has seen 32 cycles in which the context could have reserved, its bit of
``cu_req_ready_o`` was high, and nobody on the CU reserved. A context whose
lanes were handed back keeps its ready low until the CU has them back, so
the wait for the reissue does not count. The coalescer shows no other sign
of demand, because the CU does not offer an instruction of a context whose
ready is low. A context that takes an entry now and then lets its want
lapse, leaves the floor's set, and so does not hold the floor down while the
others run.

The chunks of an atomic line reserve one per cycle, each while the chunk
before it sits in the coalescer's output register. When the first chunk
reserves, ``tg_l1mshr_grant`` sets three more entries aside in a 2-bit
count (``aside_q``) that the free-entry checks of every context add to the
entries held. A context whose non-last atomic chunk is in the output
register is granted from that count alone, and each later chunk takes one
entry out of it. The cap, the window and the free count are not looked at
again, because any of them can change after the line started (a backlog
lowers the cap to 4, for example), and a chunk handed back would leave the
first one holding its entry for a line response that never comes. The
coalescer's grouping stage holds one instruction, so only one line has
entries set aside at a time, and the rest of the count is dropped once the
last chunk is in the output register. The first chunk must either find its
context within the window or belong to the marked context. The mark,
set by ``group_want_i``, holds the first context whose line waits for its
entries, and until its line starts the other contexts start no line and
take a shared entry only while more than four stay free.

``tg_l1`` registers the mode, weight and ``MISS_CAP`` of every context once
as they enter the L1, and every unit inside uses that copy. It also
registers the OR of the slices' backlog bits, so no input of the L1 reaches
the grants without a register on the way.

Write cache and write tracking
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tg_l1wr`` holds 32 lines tagged by line and context, with a byte mask per
line in flops and the data in register files. A request is compared against
the tag flops in the cycle it is accepted and merged or read in the next. A
store merges with the register file's bit mask in one write, so there is no
read-merge-write, and a lookup that follows a store sees it because the write
happens a cycle before the read. Lines to be written through are read into a
two-line buffer and sent as two 64-byte WRITE beats. A line is read out only
when its context has two output-queue places at the start of the cycle, which
it claims at that moment, so a line in the buffer never waits for its
context's room at the crossbar and never holds up another context's line
behind it. A context without room
is skipped by the rotating pick. The entry is freed after its last beat has
left, and the read cache and miss entries are told when the write-through
starts. Each context has one line reserved and at most 17, counting the lines
promised to stores still on their way from the coalescer, and a context that
needs more writes through its own oldest line. This accounting lives in
``tg_l1wr_room``.

``tg_l1wr_track`` keeps, per context, a 64-place FIFO of the write-cache
entries in the order they became dirty, with release markers. A walker reads
one record per cycle, round robin over the contexts that release or evict, and
hands the live lines to the write-through path.

Synchronization
~~~~~~~~~~~~~~~

``tg_sync`` has one slot per wavefront, so a synchronization request is always
taken. ``tg_sync_epoch`` keeps four counters of outstanding write
acknowledgments per context, used in order: one open epoch that new writes
join and up to three closed ones. A write is counted in the open epoch when
its line is read out for write-through, and an atomic in the cycle after the
miss entries pick it. Each acknowledgment carries its epoch back.

A release at device scope is passed to ``tg_sync`` by ``tg_l1_syncreq`` only
once the context's older stores and atomics have left the coalescer and P1. A store still waiting
in P1 for room in the write cache would otherwise be merged after the marker
and miss the epoch that the release drains. A read drain is passed on once
the older loads and atomics have left P4. The request waits in a register of
``tg_l1_syncreq``, not at the head of the coalescer's input queue, so the
younger instructions of its context go on meanwhile. Because the pipeline
keeps its order, we count line requests instead of marking them: the request
takes the number that have entered the pipeline or wait in the coalescer's
output register in its first cycle, and the older ones are gone once as many
have left P1 (or P4). Younger requests that slip into the snapshot or the
release only make it wait a little longer. When the context has nothing in
the coalescer's stages or the pipeline at all, the request goes at once. The release then places a marker,
waits until the lines ahead of it have been read out, closes the open epoch (waiting for a free counter if all
four are busy) and completes when that epoch and every older one have
drained. A read drain waits for a snapshot of the context's busy miss entries,
and an acquire waits until the invalidation queue's dequeue count passes the
enqueue count seen when it started.

Releases of several wavefronts of one context can be in flight together, each
in its own slot. The marker is per context, so every release of the context
that is waiting when the marker is placed is bound to it, and they close one
epoch together. A release that arrives after the marker waits for the next
round. When the context already has three closed epochs, the round waits in
its close step until the oldest one drains. Completions go to a queue of 64
entries in ``tg_l1_syncreq``, which is enough because each wavefront has at
most one synchronization in flight. The queue holds the completion and two
release flags, not the latency, because the beat takes its start time from
``tg_l1_activity``. That start time is kept per wavefront and stamped when the
release transfers from the CU.

A system-scope release first runs its device-scope steps. ``tg_l1_sysrel``
then parks the completion in the place its wavefront took, sends one
SYS_RELEASE message to every slice and lets the completion go once every
slice has acknowledged. Parked completions move ahead of the queue head, so a
release that waits for its walks never holds another one's completion. The
messages leave through an output register, and a message is counted as sent
when it is loaded. The store of a system-scope store-release then leaves with
system scope. A SYS_RELEASE
message goes to the output queue ahead of the miss entries' messages, but it
waits while one of theirs is half sent, because an atomic line of several
beat pairs is pushed over several cycles and another wavefront of the context
may be sending one.

Many parked releases of one context make its other messages slow. A slice
walks for one release of a context at a time and keeps the context's
messages in arrival order, so the context holds its four places there with
SYS_RELEASE messages that wait for the walk ahead of them. Every later
message of the context, from any CU, then gets into the slice only when a
walk ends. In ``sync_wave_empty_releases`` (mid 2), for example, a
write-through of context 10 from CU 2 took 1,994 cycles from its epoch count
to its arrival at slice 0, while eleven walks of 155 to 181 cycles each
ended there. The device-scope releases that drained it waited
as long, and so did every release bound to a later round of the context,
because the round waits for a free epoch counter. This is the ``Y`` term of
the synchronization bound in the interface specification.

Modes
~~~~~

In write-through and streaming mode every store goes to the write cache with
the write-through flag, so its line leaves as soon as it is merged. Streaming
loads never look up or fill the read cache. In write-through mode the beat of
an acquire, or of a fence with an acquire side, clears every read-cache valid
bit and closes every miss entry.

Responses
~~~~~~~~~

``tg_l1_rsp`` takes one beat per cycle from the completed synchronizations,
the fill engine or the pipeline. It holds an acquire's beat until the
invalidations accepted ahead of it have been applied, merges the result
beats of an atomic group, one per chunk, and scatters the line to the lanes
of the CU response.

A completion of the synchronization engine becomes one of three beats. A
fence, or a release without active lanes, gets its empty beat. The release
step of a store or atomic with lanes gets a reissue beat, which carries no
release event, so it is never counted and never sets the drained flag. The
last step of a store issued again with ``released`` gets the beat of the
store's last line. That line's lanes and misaligned lanes are kept per
wavefront in ``tg_l1_syncreq`` from P4 until the beat, 64 bits for each of
the 64 wavefronts, with a flag that marks the completion as such a last step.
A write-back error of the release step is kept in one more flop per
wavefront and shown on that beat's lanes.

The lines of a store issued again with ``released`` at system scope also take
a place in a table of 31 in ``tg_l1_syncreq``. The place is taken when the
line request enters the pipeline, because the line's write can come back from
memory before the request reaches P4. Place c is kept for context c and the
other fifteen are shared, and a line takes its context's own place first. A
place holds the context, wavefront, tag, line address and lane masks. P4 lets
such a line go without a beat, and the beat of an earlier line leaves from
its place once it is answered, after the completions of the synchronization
engine. The last line still waits for its last step, and its place only adds
the write's error to that beat.

Nothing holds the pipeline input for a place. The coalescer's store group
goes through the same check as a store behind an unsent read, and we hand it
back when its context would find no place. ``tg_l1_syncreq`` answers that
check for the group in the grouping stage, counting the line in the output
register, which can take a place before the group does. It also lowers the
context's bit of ``sent_ok_o``, which lets a store group skip the check,
unless the context has its own place free and no group in the coalescer, or
three shared places are free. That bit also ends the hand-back. The check
does not know the group's scope, so a plain store of a context that has used
up its places is handed back as well.

An acknowledgment is matched to its place by the id of the write. When the
write cache accepts a line's store, P4 has not seen it yet, so P1 reports the
accepted system-scope store and its place is marked as stored. A write-through
that starts takes every stored place of its context and line that no earlier
write has taken. They are exactly the stores merged into that line, because
a store in the write cache's merge stage holds back the start of its line,
and a store that arrives later finds the line closed and opens a new one. The
lowest of those places becomes the write's id, kept in a queue of four until
the write's last beat leaves, and ``tg_l1`` puts it in the WRITE header.
Every other write-through carries id 31, which no place has. The slice echoes
the id in its acknowledgment, so an acknowledgment answers only the places of
its own write, with its error flag (``tg_l2_sysw`` sets it when memory
refused the write). An id cannot be in use twice, because the place that
gave it stays valid until its write has been answered.

The release event of the store goes on its last beat. When the last step
completes while lines of the wavefront still wait in the table, the
completion beat goes without the event and the wavefront's flag (with the
system bit) is set. The event then goes on the beat of the wavefront's last
line to leave the table, with the start time of the release, so
``REL_LAT_*`` and ``RELEASES`` are taken when that beat transfers. One
instruction of a wavefront is in the table at a time under the wait-count
contract, so the wavefront alone finds its lines.

For example, a released system-scope store of context 2 that touches three
lines takes three places. If memory answers the second line's write with
DECERR, that line's beat comes with every lane in ``lane_err`` once its
acknowledgment arrives, and the other two lines complete without error.

A fence or store-release reports its release to ``tg_csr`` when its last beat
is taken. An atomic or ``SC`` with ``rel`` has no such beat, because its
release step ends with the reissue beat, so ``tg_l1_amorel`` (inside
``tg_l1_activity``) counts the beats its line requests still owe and reports
the release with the last one, and tells ``tg_sync`` that the atomic is done
at any scope. It has one slot per wavefront (busy, sent and system flags,
the tag and a 6-bit count of owed beats), which is enough under the
wait-count contract, so it never holds a ready bit. A slot opens with the
first line request of the instruction after the step and stays open across a
hand-back of the rest of its lanes. A beat is matched by its wavefront and
tag, because older atomics of the wavefront without ``rel`` may still be
answering. A release keeps the start time of its first transfer when it is
issued again with ``released``, so its latency counts the time it spent back
in the CU.

The ready, activity, event and crossbar outputs of ``tg_l1`` come from flops
with at most a few gates after them, as the table shows. The stall and request
bits and the release event reach ``tg_csr`` one cycle after the CU port shows
them, while the busy bits are registered from the next cycle's counts and keep
their timing. The drained flag looks at the busy bits one cycle after a
release event and lets a request in either cycle win, so the one-cycle delay
of both the event and the request keeps that order.

====================================== =========================== ==============================================================================
output                                 unit                        flops
====================================== =========================== ==============================================================================
``cu_req_ready_o``                     ``tg_coal``                 ready register, ANDed with the grant's bits and the output queue's room
``ctx_busy_o``                         ``tg_l1_activity``          busy register, ORed with the write path's and the coalescer's pending flags
``ctx_stall_o``, ``ctx_request_o``     ``tg_l1_activity``          stall and request registers, one cycle after the CU port
``rel_evt_o``                          ``tg_l1_activity``          event register, one cycle after the release and atomic event registers
``err_evt_o``                          ``tg_coal``                 error register of the grouping stage
``req_valid_o``, ``req_flit_o``        ``tg_l1_oq``                output register, loaded through the pick of this cycle's ready bits
``probe_credit_o``                     ``tg_l1rd``                 credit register of the probe queue
``range_flush_done_o``                 ``tg_sync``                 done register
====================================== =========================== ==============================================================================

Output queue
~~~~~~~~~~~~

``tg_l1_oq`` keeps per-context flit lists in one shared buffer, with two places
reserved per context. A context's places are counted as taken from the moment
a message is queued or a write-through claims them, so a claimed line always
finds its places. A message starts only once all its beats are queued, so its
beats leave back to back, and a flit is offered only for a context whose
``req_ctx_ready`` bit is high.

The output register holds a copy of the head of one context's list, and the
head is popped only when the flit transfers. The crossbar can lower a
context's ready bit after its flit was chosen and keep it low for hundreds of
cycles while a slice holds that context. A first beat whose ready bit has
dropped therefore gives way to a message of another context, and its context
is chosen again once the bit is back. A message whose first beat has
transferred keeps the register until its last beat, so the crossbar sees
every message whole. For example, if a read of context 6 is chosen and the
crossbar then fills context 6's places, a queued write-through of context 7 on
the same CU is offered in the next cycle.

A write-through claims its two places from the counts at the start of the
cycle, and the message of the same cycle is admitted only to the places left
after the claim. The write cache's issue therefore never waits for the
admission, and no path runs through the queue's counts twice in one cycle.
The places that each context can still take are kept in a register beside
the counts, and every context's places are compared with each threshold from
0 to 7 straight from that register. A claim or a message only raises the
threshold that matters. The claiming context needs two more places, and
every other context as many more as the claim takes from the shared pool,
and the message raises them in the same way. The inputs therefore only
select among compares made at the start of the cycle, so the admission, the
miss entries' pick and the CU ready bits follow the inputs by a few levels
of muxes. For example, when context 4 claims with no place of its own left
it takes two shared places, so context 9, with flits queued, has room for
the next pick only if it had at least five places at the start of the cycle.
A claim needs two places of its own context and therefore never takes more
shared places than are free, so the raised threshold gives the same answer
as counting the places down. The SYS_RELEASE messages come from the output
register of ``tg_l1_sysrel`` and the miss entries' messages from their send
register, so the admission starts at flops too.

While an atomic group's message is half queued,
no write-through flit of its context is queued and no write-through claims
places, so write-throughs do not take the places the group found at its start.

Storage
~~~~~~~

The table lists every structure of more than 2 kbit in one L1, and the input
queues of the crossbar. Widths are those of the full-size design as
elaborated, and the macro counts follow the shape rule of the RAM wrappers,
which picks the fewest macros and then the least area. Arrays of 4,096 bits
or less, and FIFOs that stay in registers, are flops. By that rule one L1 has
69 macros (4 ``fakeram7_256x256``, 9 ``fakeregfile_128x64`` and 56
``fakeregfile_64x64``), 552 kbit of macro capacity. The structures in the
table hold 517 kbit in one L1, 261 kbit of it outside the read-cache data and
235 kbit outside the read-cache data and tags.

========================== ================== ============= ========================= ========== ===================================================================================================================
structure                  unit               rows x bits   built as                  rows used  what it buys
========================== ================== ============= ========================= ========== ===================================================================================================================
coalescer input queue      ``tg_coal``        2 x 5,700     11,400 flops                         one instruction per cycle from the CU while the head is grouped or sent to synchronization
grouping-stage instruction ``tg_coal``        1 x 5,699     5,699 flops                          the lanes of the instruction whose groups are leaving
store-release last lanes   ``tg_l1_syncreq``  64 x 64       4,096 flops                          the lanes of a released store's last line until its last step completes
system-scope store lines   ``tg_l1_syncreq``  31 x 134      4,154 flops                          the beats of a released system-scope store's lines until their writes are acknowledged
read-cache data            ``tg_l1rd``        4 x 256 x 256 4 ``fakeram7_256x256``    256 of 256 32 KB of lines in four 32-byte banks
read-cache tags            ``tg_l1rd``        4 x 64 x 35   8,960 flops                          the request path's tags, one array per way
tag copies                 ``tg_l1rd``        2 x 64 x 140  6 ``fakeregfile_64x64``   64 of 64   probe and write-through lookups without the request port
miss-entry line buffers    ``tg_l1mshr``      2 x 32 x 512  16 ``fakeregfile_64x64``  32 of 64   every response beat is taken as it arrives
subentries                 ``tg_l1mshr``      256 x 242     8 ``fakeregfile_128x64``  256 of 256 eight lane maps per miss entry
atomic payloads            ``tg_l1mshr_send`` 32 x 1,089    18 ``fakeregfile_64x64``  32 of 64   an atomic message's slots until it is sent
write-cache data           ``tg_l1wr``        32 x 1,024    16 ``fakeregfile_64x64``  32 of 64   32 dirty lines merged with the bit mask
write-cache byte masks     ``tg_l1wr``        32 x 128      4,096 flops                          masks read and merged in the cycle a store arrives
write-through line buffer  ``tg_l1wr``        2 x 1,206     2,412 flops                          two lines read out for write-through
write-tracking records     ``tg_l1wr_track``  128 x 64      1 ``fakeregfile_128x64``  128 of 128 64 dirty-order records per context, eight to a word
write-cache answers        ``tg_l1_pipe``     4 x 1,153     4,612 flops                          the write cache's answers until P4 takes them
CU response queue          ``tg_l1_rsp``      2 x 2,228     4,456 flops                          response beats while the CU holds its ready low
atomic result beat         ``tg_l1_rsp``      1 x 2,198     2,198 flops                          the result beats of an atomic group merged into one CU beat
output-queue places        ``tg_l1_oq``       40 x 679      27,160 flops                         two places per context and eight shared
request input queues       ``tg_xbar``        16 x 64 x 679 176 ``fakeregfile_64x64`` 64 of 64   per-context lists of each L1 input, two places reserved per context
response input queues      ``tg_xbar``        8 x 32 x 575  72 ``fakeregfile_64x64``  32 of 64   the response flits of each slice input
========================== ================== ============= ========================= ========== ===================================================================================================================

The coalescer holds whole 32-lane instructions only in its input queue and
grouping stage, because any lane may still be sent. An instruction that runs
out of its context's entries or lines is handed back to the CU, and so is a
release store or atomic while its release step runs, so no queue of whole
instructions is kept beyond those two stages. The holding queues that did the
first before took 64 places of 5,732 bits in 90 ``fakeregfile_64x64``, and a
park RAM that did the second took 24 rows of 5,698 bits in 90 more. With both,
one L1 had 249 macros (236 ``fakeregfile_64x64``), 1,272 kbit of macro
capacity and 1,001 kbit in the structures of the table. The hand-back keeps
about 450 flops of state (per context the resource it ran out of, its retry
count, its flags and its count of pending reissues, and per wavefront the
pending flag, the last-step flag and the write-back error flag), and the
retry and reissue fields widen the CU beat by 34 bits.
The flops of the input queue and the grouping stage (17,097 in all) stay,
because they feed the group compare and the request builder every cycle.

Cells of one L1
~~~~~~~~~~~~~~~

The table gives the cells, flops and macros of each submodule of one L1 from
``make synth-unit UNIT=tg_l1 SYNTH_HIERARCHICAL=1`` at 0bc2664, before the
park RAM left the coalescer and before the weighted grant (978,700 cells,
116,275 flops and 159 macros in all). Submodules are counted with the FIFOs,
RAM wrappers and arbiters they instantiate. The whole L1 has not been synthesized since, so the coalescer row still holds the park RAM, whose 90 macros have left it (the coalescer alone maps to 231,791 cells and no macro, ``make synth-unit UNIT=tg_coal SYNTH_HIERARCHICAL=1``).

================================ ======= ====== ====== ==========================================================================================================
submodule                        cells   flops  macros what the cells buy
================================ ======= ====== ====== ==========================================================================================================
``tg_coal``                      249,240 20,887 90     the input queue of two whole instructions, the lane compares of grouping by leader, the store data and atomic slot selects of the request builder, and the park RAM
``tg_l1_oq``                     213,501 28,657        40 output places of 679 bits in flops and the per-context head selects over them
``tg_l1_rsp``                    140,357 7,916         the scatter of a line's words to 32 lanes of 64 bits, the merge of atomic results and the CU response queue
``tg_l1wr`` with its tracking    68,513  10,830 17     the tag and context compares, the byte masks in flops, the write-through line buffer and the tracking FIFO
``tg_sync``                      65,798  10,849        64 wavefront slots with their miss-entry snapshots and invalidation positions, and the epoch counters
``tg_l1_pipe``                   64,341  12,263        the P1 to P4 stage registers and the queue of write-cache answers
``tg_l1rd``                      60,865  11,292 10     the request tags in flops (8,960 bits), the probe and write-through tag copies and the invalidation queue
``tg_l1mshr``                    60,563  5,142  42     the line compares of 32 entries, the entry state, the send lists and the fill engine
``tg_l1_syncreq`` and sysrel     34,766  5,371         the waiting synchronization requests and the system places
``tg_l1_activity`` and amorel    18,028  3,067         the per-context activity counts and the atomics with ``rel`` that a read drain waits for
================================ ======= ====== ====== ==========================================================================================================

The output places and the response former are the largest after the
coalescer. The places are flops, and a register file with
per-context lists, as the crossbar's input queues use, could hold their
27,160 bits in macros, which has not been tried. The response former gives each of the 32 lanes
a 64-bit value selected from the 32 words of the line, which is most of its
cells. Neither structure has been cut.

Crossbar
--------

``tg_xbar`` carries three networks that share nothing, so probes never wait
behind requests or responses.

The request network has one shared 64-flit buffer per L1 input, with a linked
list per context (``tg_xbar_queue``). Each context owns two places, the rest is
shared under a per-context cap, and a small tail pool is kept for the
remaining beats of a message that an L1 has started.

Allocation is split over two cycles so that it fits the clock. In the first
cycle each slice output chooses a proposal (``tg_xbar_req_pick``): a context
by weighted round robin and, in parallel for every context, an input by one
round-robin pointer, after which the winning context selects its input. The
proposal is registered. In the second cycle each input accepts one of the
proposals offered to it by round robin among the outputs and pops that head,
and a multi-beat message then holds its input and output until its last beat.

A proposal waits in its register until its input accepts it, because the head
it names goes to that output only and nothing else can pop it. The next
proposal is chosen while the current ones are on offer, and the choice assumes
that every proposal of an open output will be accepted. A head proposed by an
open output is therefore seen as the message behind it, with that message's
slice, which the queue keeps next to the head. For example, if CU 3 holds two
reads of context 5, the first for slice 1 and the second for slice 6, slice 6
can propose the second read in the same cycle in which slice 1's proposal of
the first is on offer, and CU 3 sends one read in each of the two cycles.

When the guess fails (the input accepted another output), the proposal built on
it names a head that is not bound to its output, and it is dropped in the next
cycle. A proposal is also dropped when its context stalls at the slice. When
its input accepts another output's multi-beat message, the proposal is
replaced in the same cycle rather than dropped in the next one, because the
input will stay locked for the rest of that message and an output that waits
a cycle to find this out proposes nothing in that cycle. The weighted round
robin counts a turn when a proposal is registered, which matches the accepted
messages except for the few proposals that are dropped or replaced.

The crossbar samples a slice's per-context stall vector when an input accepts
a proposal, so up to three flits accepted earlier can still arrive after a
stall rises, and the slice absorbs them.

The response network has a shared buffer per slice input with a linked list
per destination CU, so a busy CU does not hold up responses to the others.
Each CU output picks a slice by round robin. The L1 never backpressures.

The probe network takes one probe per slice at a time, with one more waiting,
and keeps the mask of CUs that still have to get it. A CU takes at most one
probe per cycle, and only with a credit for that slice (four per slice, one
per invalidation-queue place). The slice gets its done pulse once every copy
has been taken.

L2 slice
--------

``tg_l2`` is one slice of 128 sets and 16 ways. One operation enters the
pipeline every two cycles, so a line read and a read-merge-write each hold the
data array for one of their two cycles, and the read bandwidth is one 64-byte
beat per cycle. The stages are pick, tag read (S0), compare and victim choice
(S1), decision with state update and data read (S2), merge and data write
(S3), and the second response beat (S4). Every decision is taken in S2 on
registered compare results. An operation that cannot finish there is replayed,
parked or left in its transaction entry, so the stages never stall.

The slice registers the configuration bus as it enters, because the
registers sit in ``tg_csr`` across the block and the way mask, quotas,
weights and retry limit feed deep logic (the quota tests and the read
scheduler's virtual times among them). The copy resets to the reset values of
the registers, which ``tg_l2_pkg`` repeats as ``CfgReset``, so a slice acts on
a register write from the second cycle after the access.

Each stage has a module of its own, and ``tg_l2`` only connects them.
``tg_l2_pick`` takes turns among the sources and holds the stage registers up
to S2. ``tg_l2_decide`` takes the S2 decision, with ``tg_l2_step`` deciding the
walk and range steps and ``tg_l2_atom_track`` keeping the state of the atomic
staging buffers. ``tg_l2_merge`` merges and writes the data array in S3 and
sends the two response beats. ``tg_l2_ack`` queues acknowledgments in front of
``tg_l2sync`` and mirrors its places in the credits that S2 checks.

The input (``tg_l2_in``) keeps every message in a place of its own context.
It has 32 places, each holding a message header in flops and up to two beats
of write data in a register file. The crossbar claims a place when it accepts
the first beat of a message for the slice, and the input counts the claims
of each context. A context is stalled at the crossbar while it has four
claims, or while it has one or more and the sixteen places beyond the
reserved ones are all claimed. Because the claim is counted before the flit
arrives, every flit that reaches the input has a place, and the flit FIFO in
front of the places never waits for one context.

A beat is written to the register file in the cycle after it leaves the flit
FIFO. The write enable, place number, data and mask are registered first,
with the mask held in one flop for every 32 bits (18 flops for the 576 bits of
a place), because the beat number of the FIFO's head would otherwise select
the mask of every macro bit through one net. The flops are marked to be kept,
so synthesis does not merge them. A message can be read two cycles after its
last beat at the earliest (the tail pointer moves, then the registered pick
takes it), so a read never meets the write of its own place in flight, and an
assertion checks that no read names the place being written.

Each context keeps its places in arrival order in a ring of four place
numbers with a tail, an issue and a head pointer. A context may send its
next message to the pipeline when it has one, is not parked or held by its
regulator, has no message of its own in S2, and is not waiting after a
failed try. The pick over the sixteen contexts is a round robin whose result
is registered, and the registered candidate is checked again in the next
cycle against the context's issue pointer and holds, so the 16-way choice and
the header read never share a cycle. A message is freed when it commits in
S2. When it fails or is parked, only its own context's issue pointer goes
back, and a message of the same context picked right behind it is dropped in
S0. A context whose message failed waits until something in the slice frees
(an entry, a write-back place, a staging buffer, an acknowledgment place or a
locked line) or a 32-cycle timer wraps, so it does not spend pipeline slots
on tries that cannot succeed. For example, a store that finds every way of
its way mask locked waits in its place while the reads of other contexts go
through, and it is tried again after the fill that locks the way lands.

A read or atomic that misses into a set with every way of its mask locked
fails in S2 as well. It used to take a transaction entry and wait there for
the set, and in ``review_dr9_misses_set_conflicts`` (mid, seed 1), where
every line falls into four sets per slice, such misses held 10.4 of the 32
general entries of each slice on average. Now the input keeps the set number
of such a head and offers the context again only after an unlock in that set
(or the 32-cycle timer), so the failed tries do not crowd the pipeline. A
read that comes from the park place is sent back there in the same way, and
the park remembers that its grant was already charged, so the read scheduler
does not charge the next grant. If a line event happened in the cycle before
S2, a way may have freed after the S1 lookup, and the head waits for any
event instead.

The input also keeps a backlog bit per context. It is set when the
context's read or atomic is parked at its quota while the context has a
message in its places, and cleared once its places are empty, so the gap
between one parked request taking its entry and the next one parking does
not clear it. Every L1 receives the bits of all slices, ORs them per
context and takes a ``MISS_CAP`` of 4 for every context whose bit is set. Without this, context
15 at a quota of one entry in ``iso_quota_held_mixed`` (mid, seed 1) kept
16.5 of its 17 miss entries busy on every CU, with about 13 of its reads in
the crossbar input queue of each CU, while its four neighbours on a CU found
no shared entry in 84% of the cycles and their four-line gathers took 890
cycles instead of 287. The slices themselves were nearly idle, with every
pool below a third full. A first version that set the bit only while the
context was also stalled at the crossbar left gaps, in which the L1s handed
the context bursts of entries, and the other contexts kept 89.0% to 101.2%
of their bytes.

An atomic's beats wait in its place like a write's, with the slot words and
operation kept where a write keeps its byte mask. It takes a staging buffer
only in the cycle it takes its transaction entry, when S2 copies the place
into the buffer. An atomic that finds no buffer free, or an earlier read or
atomic of its L1 and context on its line, fails and stays in its place, and
one that is parked for its entry or its tokens keeps its place, the head of
its context, until it leaves the park. The read scheduler passes over a
parked atomic while both buffers are taken.

The tag array (``tg_l2tag``) reads the state of all 16 ways of a set in one
cycle, from one register file per way: tag, sector-valid and sector-dirty
masks (one bit per 4-byte word), dirty owner with a multiple-owner flag, and
the sharer-group mask. Valid, lock and pseudo-LRU bits live in flops. The victim is chosen by
tree pseudo-LRU among the unlocked ways of the context's way mask.

The S2 update of a way is registered and written to the register file and
the flops one cycle later, because the decision logic behind the chosen way
is too deep to also fan out into the 128 sets of flops in the same cycle.
Each way's register file has its own write-enable and set registers and no
write mask. With one register file for the whole set, the mask bits decoded
from the chosen way would each drive the mask pins of about a hundred macro
bits, which does not fit the cycle before placement buffers the nets.
Until it lands, the S1 compare forwards the pending update into the valid,
lock and pseudo-LRU bits and the way state it reads. A lookup therefore sees
the same state as if the update had been applied in S2, and no pseudo-LRU hint
is stale.

A fill beat from memory is registered before it is written to its entry's
fill buffer. The entry leaves the fetch state with the last beat, and the
fill is read in S2 of its replay at least two cycles later, so the buffer is
complete by then. The buffer is four register files, one per 32-byte beat,
each with its own write-enable and entry registers loaded on its beat. A
single line-wide buffer would need a write mask decoded from the beat number,
and each mask bit would drive 256 macro pins.

Data (``tg_l2_data``) lives in four 32-byte chunk columns of eight one-port
banks. A line lives in one bank, chosen by the low way bits, so one access
moves the whole line. The row address is gated per bank and held at zero in
the banks not accessed, so the way and set chosen in S2 drive eight gates
instead of the address pins of all 32 macros.

A write merges by byte at once, marks its sectors valid and dirty and records
the owner, whether or not a fill or write-back of the line is in flight. A
write to a missing line allocates it with only the written sectors valid. A
read of a line with invalid sectors fetches the line and fills only the
invalid sectors.

The transaction table (``tg_l2mshr``) holds misses, same-line waits, atomics
and host invalidations, 32 general entries and four for probe-class work, each
with its own fill buffer, so memory responses are always taken. A request that
finds no entry within its context's quota waits in that context's park place
(``tg_l2_park``) and is granted once the quota and the pool have room, while
the context's later messages wait in its places at the input. The parked
contexts with room are offered to the read scheduler (``tg_wfq``), which
picks the lowest virtual time through a two-stage registered tree. A grant
that the pipeline takes charges its context one line, and so does every
general entry that a read or atomic from the input takes in S2 while no
parked context competes, so the virtual times count every line fetched.
Both charges land a cycle later.

Entries woken by one line event are issued in round-robin order, which says
nothing about their age. To keep one wavefront's accesses to a word in
program order, a read or atomic that reaches S2 while an earlier read or
atomic of its L1 and context on the line is unfinished takes an entry of its
own. The entry notes those earlier entries in a 32-bit mask, and it is not
issued until every one of them is free or only waits to acknowledge. Such an
entry is taken to fetch the line, so it is granted by the regulator first,
and a miss that finds every way of its mask locked takes none. It fails and
waits for its set like any other miss of that kind, and the order is checked
again on its next try. For example, a device-scope add that waits for a
locked line and a system-scope add sent just after it leave the slice in that
order, although both may be woken together. The write-back buffer
(``tg_l2_wb``) keeps 16 entries with the dirty owner and the dirty sectors of
each evicted line. A second write-back of a line links behind the first and
waits for its response. A read miss can take a whole line back from the
write-back buffer.

The buffer also counts, per context, the general entries held by store
victims, walks and range flushes against ``QUOTA.WB``. A store whose dirty
victim finds no entry free to it fails in S2 and sets its context's wait
bit, which holds the context at the input like a parked one. A second
``tg_wfq`` picks among the waiting contexts with room, and a grant keeps one
general entry for the winner: the entry no longer counts as free for anyone
else, and the bit is dropped when the winner's next message reaches S2,
whether or not it used the entry. Grants are charged nothing. Every entry
allocated, general or reserved, counted or not, charges its dirty owner one
line through the charge port, which lands a cycle after the allocation, so
the virtual times follow the written lines however the entry was found. S2
allocates at most one write-back entry every two cycles, so the one charge
port is enough.

Walk and range steps take their general entries through the same
scheduler. ``tg_l2_step`` sees ``step_ok_o`` of its context, which is true for
a context with an entry kept for a step, and for any other only while a
general entry is free, the context has room and nobody is eligible. A step
whose line needs an entry and finds none sets the context's
``step_wait_q`` bit instead of ``wait_q``, so the context's messages are not
held, and the walk tries the set again on its next turn. The grant sets
``step_kept_q``, which the context's next walk or range step in S2 drops,
whether or not it used the entry. A step that reaches S2 without needing an
entry clears ``step_wait_q``, and a step grant to its context in that cycle
is not taken, because the walk may have no further step to use it. A
context's waiting store goes before its waiting step. We keep the two kept
bits apart so that a load of a walking context in S2 does not drop the
walk's entry, and a step cannot take the entry its head store was granted.
For example, a walk that holds all twelve general entries makes its context
wait at each step, so when an entry frees, a read of another context that
waits for a victim entry gets it in proportion to the two weights, and the
read waits for about one of the walk's write-backs instead of the whole
walk.

A release-flagged store below system scope goes the same way, with one more
route. When no general entry is free to it, it takes a reserved entry if one
is free and its context holds none in this slice. The buffer keeps one bit
per context for that, set on the allocation and cleared by the entry's write
response, and S2 sees the bit of its own context through ``wb_rel_ok_o``
beside ``wb_store_ok_o``. Only when neither is open does the store set its
wait bit. The choice between a general and a reserved entry is made in S2
from these two registered flags, and ``tg_l2_wb`` takes it as it comes, so
no new logic sits between the victim's tag compare and the buffer. A
reserved entry does not ask the regulator and goes out marked as not
charged, so the port charges its dirty owner at its first beat without
waiting. A context whose victims keep taking reserved entries therefore
runs its virtual time and its level into debt, and its next stores and
regulated requests wait for the other contexts. Host invalidations still
take a reserved entry whenever no general one is free, without the bit,
because probe-class work belongs to no context.

A read miss whose dirty victim finds no general entry free to it does not
fail. S2 parks it (``wb_park_o``), from the input or back from its park
place, and the park sets the context's ``wb_wait_q`` bit. ``tg_l2_wb`` takes
the bits as ``read_wait_i``, and such a context is eligible in the write
scheduler beside the contexts whose stores wait (``wait_q``), without the
``QUOTA.WB`` room check. A read's grant is taken under the same rule as a
store's (``sched_accept``, which counts the allocation in S2 of the same
cycle), is charged one line to the reader, and sets ``read_kept_q`` instead
of ``kept_q``. That bit counts as a kept entry and is dropped when the
context's parked read reaches S2. ``read_ok_o``
gives ``wb_ok`` for a read's victim in ``tg_l2_decide``. It is true for a
context with a kept entry, and for any other only while a general entry is
free and nobody is eligible in the write scheduler, so a read cannot pass
the reads and stores that wait.

In ``tg_l2_park`` a context whose ``wb_wait_q`` bit is set is eligible in
the read scheduler only once ``read_kept_q`` is set for it. Until then the
read scheduler takes it as ``waiting_i``, and ``tg_wfq`` leaves its virtual
time alone instead of pulling it up to one quantum behind. The reader has
work and lacks only the entry. Pulled up like an idle context, a weight-1
reader would come back with four times the credit of a weight-4 one after
every wait.

We arbitrate the entries of reads' victims in the write scheduler because
every context that takes part there waits for the same entries, so a winner
that cannot be served yet holds up nobody who could. A reader that waited in
the read scheduler would win on its low virtual time and hold up the parked
reads of every other context while no entry was free. The reader is charged
at the write scheduler because the write-back of its victim is charged to
the dirty owner. Without that charge its virtual time there would never
move, and the readers would take every entry that frees while stores wait.

``tg_l2sync`` gates every write and atomic acknowledgment on probes. A job
takes a place in the pending table, sends one probe to the sharer groups of
the line (not to the writer's CU) and comes back once its own probe and every
probe that was outstanding on its line when it arrived have been accepted.
The same-line check is a CAM compare in a stage of its own, and the waits are
kept as a dependency matrix. The table has 32 general places and four each for
release-flagged writes and probe-class work. A release-flagged write takes a
general place when one is free. ``tg_l2_ack`` keeps one bit per context for
the release places, and the release credit it offers to S2 is refused to the
context in S2 while its bit is set, so a context holds at most one of them. It also keeps, per context, one
bit per set that says the set holds a line dirty for that context.

A system release of context c is run by ``tg_l2_walk``. It snapshots c's
dirty-set bits and the write-back entries that hold data of c or of several
contexts, then sends one step per slot into the pipeline, each cleaning one
line of a set in the snapshot (the line stays valid and clean). Every
write-back entry allocated for data of c while the walk runs joins its wait
list, which covers victims evicted during the walk. The release is
acknowledged once the snapshot is empty and every entry on the list has its
write response. Each context has its own walk, and walks take turns by
weight. A system-scope write merges like any other write and also sends its
words to memory through a write-back entry, and ``tg_l2_sysw`` holds its
acknowledgment until that write has its response. The written words leave
the line clean. When some of them were dirty for another context, or for
several, the entry is marked as holding data of several contexts, because it
now carries the newest value of that other context's words and that
context's next system release must wait for it. The entry is still charged
to the storing context. For example, if context 6 has word x dirty in the L2
and context 7 stores x at system scope, a system release of context 6 that
starts before the write response waits for context 7's entry.

A range flush first sends the context to every L1. ``tg_sync`` runs the
context's release sequence for it without taking a wavefront slot (marker,
write-through of the lines ahead of it, close of the open epoch) and answers
``tg_csr`` when that epoch has drained, so the lines are dirty in the slices
before they are walked. ``tg_csr`` starts the slices after the last answer.
An invalidation alone starts the slices one cycle after the write.

A range operation is run in every slice by ``tg_l2_range``. After a start
from ``tg_csr`` it spends two cycles turning the bounds into a mask of the
sets the range can reach (for a flush alone, only the sets dirty for the
context). It then offers one set per pipeline slot and does not wait for the
step to come back, so the walk moves at the rate of the slice pipeline. The
walk slot of the pipeline alternates between range steps and release-walk
steps. In S1 the tag array compares the line address of all 16 ways with
the bounds, and S2 acts on the first unlocked way that needs work. It writes
the line back if it is dirty for the context, and for an invalidation it
drops the clean sectors and sends a back-invalidation to the sharers. A step
that left work in its set (another way, a locked way, or no write-back entry
or probe credit) puts the set back in the mask. The range's
back-invalidations carry a transaction number of their own, so their
acknowledgments can be counted. Like a release walk, the operation waits for
the write-back entries of the context that were in the buffer at the start
or were allocated while it runs. Each slice reports once, and ``tg_csr``
clears ``BUSY`` and raises ``RANGE_DONE`` on the last report.

The range compare in S1 is two 41-bit magnitude compares per way. It sits
after the tag register file read, next to the hit compare.

``tg_atom`` applies the slots of an atomic line request in lane order, one per
cycle, to a copy of the line, and returns the new line, the written sectors
and every slot's old value. Each slot goes through a select stage and two
arithmetic stages (low 32 bits with registered carry and flags, then the high
half and the decision), which keeps the 64-bit add and compare inside the
clock. LR/SC reservations (eight per slice) are checked and updated when a
request is accepted. Every write the slice performs drops the reservations
of both kinds on its line, at one of the points below.

=========================================== ==================================================================
write                                       where the line's reservations are dropped
=========================================== ==================================================================
store, at any scope                         write snoop from S2, also when the line is missing
host invalidation                           write snoop from S2, also when the line is missing
range invalidation                          every reservation inside the bounds, when the slice reports done
atomic below system scope                   when ``tg_atom`` accepts it, and by the write snoop of its merge
successful ``SC`` below system scope        when ``tg_atom`` accepts it (its merge sends no snoop)
system-scope atomic                         when ``tg_atom`` accepts it, after the exclusive read
system-scope ``SC`` without ``sc_fail``     when its pair ends, through the SC write port of ``tg_atom``
=========================================== ==================================================================

The range drop waits for the end of the operation because lines that the
steps never found in the slice can still be reserved. An ``LR`` or ``SC``
accepted in the cycle of a snoop or range drop on its line is treated as if
the drop came first. Fills, reinstalls from the write-back buffer and
write-backs do not drop reservations, because they copy values between the
slice and memory without changing them.

A system-scope atomic has no merge that writes the line, so its drop is the
one in ``tg_atom``, taken on every run of the pair. The exclusive write goes
out after that run, and the line stays held until the pair ends, so no ``LR``
can reserve the line again before memory has the result. ``tg_l2_atq`` marks
each system-scope buffer from its first run to the end of its pair and
asserts that no ``LR`` of the same line is accepted meanwhile
(``L2AtqNoReservationUnderSystemWrite``).

A system-scope ``SC`` is different, because memory can still fail it after
``tg_atom`` has found its reservation. When it is accepted, ``tg_atom`` drops
only the reservation of the ``SC``'s own wavefront. The other reservations on
the line are dropped when ``tg_l2_excl`` reports the end of the pair without
``sc_fail``, which ``tg_l2_atq`` passes on to the SC write port of
``tg_atom`` (``sc_write_valid_i``, ``sc_write_line_i``). The line is still held
then, since the merge that releases it comes later. An ``SC`` that fails at
memory (exclusive write answered OKAY) or in ``tg_atom`` sends nothing, so the
other reservations survive it. An ``SC`` that ends with an error (a failed
write-back, or an AXI error on the exclusive write) drops them as well,
because the line in memory is then uncertain. In
``tg_atom``, ``AtomSystemScKeepsOtherReservations`` checks that the accepted
``SC`` leaves the line's other reservations, and
``AtomScWriteClearsLineReservations`` that the port drops them.

A system-scope atomic, ``LR`` or ``SC`` takes the same staging buffer and a
general entry, but the slice does not keep the line. In S2 it is treated like
a host invalidation: dirty sectors go to a write-back entry, the line is
invalidated and its sharers are probed, and the entry waits for both. Both
removals use the same step, and the write-back entry counts only the dirty
words as valid. A later read miss therefore never takes the clean words back
from the write-back buffer, since they may be older than memory. The
entry then moves to ``TXN_EXCL`` and ``tg_l2_excl`` takes over. It has one
sequencer per staging buffer, which sends the exclusive read, feeds the
returned line to ``tg_atom`` through the buffer's run port, and sends the
exclusive write from the buffer with strobes on the words the slots touched.
An OKAY write sends it back to the read while retries are left. When the pair
ends, the entry goes to ``TXN_MERGE`` with its error flag, and the merge step
answers through ``tg_l2sync`` without touching the tag or data arrays.

While the pair runs, the buffer's line is marked held. Reads, atomics and host
invalidations of that line wait in their entries and are woken by the merge,
and stores to it replay from the input. We remove the line rather than lock
it, because a locked line would still take plain stores (the DR-7 rule) and
those would be lost behind the exclusive write. The AXI exclusive ID is
``{slice, hash of the line}``, so two pairs whose lines hash alike are run one
after the other, and every exclusive read or write clears the system-scope
reservations of its hash. Without that, an ``SC`` could send its exclusive
write after another pair had moved the monitor of its ID to a different line.
``tg_l2_excl`` also sits between the transaction table and the memory port.
It alternates the two sides, keeps a request that is offered and not yet taken,
and keeps a write burst together to its last beat. Its responses are told
apart by their transaction number or tag (48 and up, 32 and up).

The exclusive read's beats are registered before the sequencer and the
buffer's line registers see them, which adds a cycle to the pair. A write
enable decoded at the memory port would otherwise steer all 1,024 bits of
both line registers.

Memory ports
------------

``tg_mem`` is one AXI4 master for slices 2p and 2p+1. Reads and writes each
keep 64 AXI IDs in a free list, a queue per slice and context with weighted
round robin over the contexts, and an ID table that routes responses back to
the slice and transaction in any order. The picked head waits in an issue
register, so the arbitration ends at a flop. RREADY and BREADY stay high,
because the slices reserve their buffers before they ask. The per-context
token buckets (``tg_mem_reg``) grant the slices' asks from a registered level.
The settings are used as they arrive from the registers, and the cap test
and the refilled sum are formed from flops, so only the last subtraction
waits for the grants. A write burst that its slice already paid for (a walk
write-back or a system-scope write) carries a flag, and the port charges only
the bursts without it.

``tg_hinv`` sends each host invalidation to the slice that owns its line,
through a small queue per slice, and merges the acknowledgments round robin.

Registers
---------

``tg_csr`` decodes and checks an APB access in its setup cycle and completes
it in the access cycle. The per-context configuration drives the
configuration bus straight from the registers. ``tg_csr_stats`` sums the
events of every CU and port per context over two stages before they reach the
48-bit counters, and ``tg_csr_errlog`` keeps the first error and the count.
Error events come from the CUs and the slices only. A failed AXI burst is
reported by the slice that issued it, which knows the request's context and
whether an exclusive pair was involved, so the ports do not report it again.

Fixed-priority picks
--------------------

Most picks among waiting entries or requests are round-robin, weighted or
ordered by age. The table lists the picks that give a fixed order instead,
with the bound that keeps each of them safe or the change that replaced it.
A pick marked open has no bound yet and is a known weakness. The choice of a
free place (the lowest free entry, row, slot, buffer or ID) is not listed,
because nothing waits for one place in particular. Neither are orders inside
one operation, such as the lanes of an atomic in ``tg_atom`` or the sets of
one walk in ``tg_l2_walk``, which visit each lane or set once.

================= ================================================================================= =====================================================================================================================================================================================================
file              what is picked                                                                    bound or fix
================= ================================================================================= =====================================================================================================================================================================================================
``tg_l1mshr``     the filled miss entry that the fill engine drains next                            made round-robin, so a filled entry waits for at most 31 other drains
``tg_l1_pipe``    the P1 slot, a fill install or drop ahead of the skid's line request              the next drain asks for a slot only after this install or drop has passed P3, so a line request waits at most one cycle in four
``tg_l1_oq``      the second push port, a miss-entry message ahead of a write-through flit          the flit waits only in a cycle that takes a two-beat message. Each such message takes two places while at most one flit leaves per cycle, so the 40 places stop them within 40 cycles
``tg_l1wr``       the read port, a lookup in stage 1 ahead of the write-through read                a read that was held refuses the next request, so it waits at most two cycles
``tg_l1wr_track`` the write port, a store's record ahead of a release marker                        every record takes a free write-cache line, and lines are freed at most one every two cycles (two write-through flits), so records come in at most 64 cycles in a row
``tg_l1_rsp``     the response former, a fill delivery ahead of a beat from P4                      P4 allocates and merges nothing while its beat waits, so the fill engine has at most 32 entries of eight subentries to deliver first
``tg_l1_rsp``     the response former, a completion ahead of fill deliveries and P4 beats           open. Fences of other contexts can keep completions coming for as long as the CU issues them
``tg_l1``         the output-queue port, a SYS_RELEASE message ahead of the miss entries'           open. Each system-scope release sends one message per slice and at most 32 are parked, but a place given back can be taken by the next release
``tg_l1_sysrel``  the completion output, a finished system-scope release ahead of the queue head    no release parks while a finished one waits, so the head waits for at most the 32 places
``tg_coal``       the replay of a parked release, lowest pending park row first                     open. A row whose replay runs out waits for its resource and can then win again before a higher row
``tg_l2``         the exclusive pair's run, after a run of the pipeline                             S3 runs at most every other cycle, so the pair waits at most one cycle
``tg_l2``         the error event, the transaction table's ahead of the exclusive pair's            open. A stream of failed memory responses can hold the pair's error back
``tg_l2mshr``     the error event, a read error ahead of a write error                              a read error ends a line of four beats, so a write error waits at most one cycle
``tg_l2_excl``    the lower of the two atomic buffers at write start, read start, run, log and done a picked buffer leaves that state and can return only after a whole exclusive pair, so a buffer waits for at most one turn of the other
``tg_l2_wb``      the lowest READY write-back, queued for sending                                   one READY entry is queued at least every other cycle, while write-backs finish at most one per burst of four beats and each turns at most one successor READY, so the READY entries cannot stay ahead
``tg_l2_walk``    the lowest finished context, whose walk is acknowledged first                     open. An acknowledged context can finish again after a new SYS_RELEASE, and no bound is given
``tg_l2_range``   the lowest set of the range still to visit                                        a set leaves the mask when it is stepped. One that meets a locked line comes back at once and holds the later sets until that fill lands
``tg_l2_sysw``    the lowest system-scope write place whose write-back is done                      open. The acknowledgment path may take one only now and then, and a lower place can be done again in between
``tg_mem_ids``    the lowest done AXI ID, reported to the slice first                               reports run at least every other cycle, reads and writes taking turns, while IDs become done at most one per burst of four beats, so the done IDs cannot stay ahead
================= ================================================================================= =====================================================================================================================================================================================================
