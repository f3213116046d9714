Verification
============

The block is checked at three levels. Unit benches in ``dv/unit`` drive the
units that carry most of the state, the top-level testbench in ``dv/tb``
runs the compute-unit, memory and host models against the reference model,
and ``make formal`` proves shared blocks, the write-tracking FIFO and the
memory ID table at small sizes with SymbiYosys. This page lists the proofs, because the tests are listed in
``dv/tests`` and described in the README.

Formal proofs
-------------

Each proof runs on a harness in ``formal/`` that instantiates the unit and
states its properties as one-expression assertions, which is what the Yosys
front end accepts. The same properties are also written as concurrent
assertions in the unit or its bench, so Verilator checks them in every
simulation. ``formal/proofs.txt`` lists the tasks, and a task that fails, times
out or ends undecided fails the target, and each task has four minutes. The
whole target takes two to three minutes with two jobs.

Most harnesses follow one pattern. The environment is reset in the first cycle
only, a reference count follows the handshakes, and one entry picked by a free
input (``mark_i``) is tracked with the number of entries ahead of it. When that
number reaches zero the entry must be the one that leaves, with its payload.
Because the marked entry can be any entry, this proves order, loss and
duplication for all of them.

.. list-table::
   :header-rows: 1
   :widths: 14 16 40 12 18

   * - unit
     - sizes
     - properties
     - method
     - concurrent form
   * - ``tg_fifo``, register build
     - depth 5 and 4, 4-bit payload
     - A marked entry leaves in order with its data and is still inside until
       then. Ready, valid and count are exact.
     - unbounded (PDR)
     - ``FifoHeadInOrder``, ``FifoFullExact``, ``FifoEmptyExact`` and
       ``FifoCountExact`` in ``tb_fifo``
   * - ``tg_fifo``, RAM build
     - depth 16, payload of 257 bits checked on 4
     - The same, except that the output valid may lag an entry by one cycle.
     - unbounded (4-induction)
     - ``RamFifoHeadInOrder``, ``RamFifoFullExact``, ``RamFifoCountExact`` and
       ``RamFifoEmptyLag`` in ``tb_fifo_ram``
   * - ``tg_rr_arb``
     - 4 and 5 requesters
     - The grant is one-hot and requested, valid and index match it, and a
       steady requester waits at most ``N - 1`` takes.
     - unbounded (PDR)
     - ``RrGrantOneHot``, ``RrGrantSubsetOfReq``, ``RrValidExact``,
       ``RrIndexMatches`` and ``RrWaitBound`` in the unit
   * - ``tg_wrr_arb``
     - 3 and 4 requesters, weights of 2 bits
     - The grant is one-hot and requested, and valid and index match it.
     - unbounded (PDR)
     - ``WrrGrantOneHot``, ``WrrGrantSubsetOfReq``, ``WrrValidExact`` and
       ``WrrIndexMatches`` in the unit
   * - ``tg_wrr_arb``, wait bound
     - 3 requesters, weights of 2 bits
     - A steady requester waits at most ``(N - 1) * (2^W - 1)`` takes, 6 here.
     - unbounded (PDR)
     - ``WrrWaitBound`` in the unit
   * - ``tg_mem_idpool``
     - 4 and 8 IDs
     - An offered ID is not held, the busy map equals the held IDs, and the
       free flag is exact from the second cycle after reset.
     - unbounded (PDR)
     - ``IdPoolOfferFree``, ``IdPoolAllocMarksBusy``, ``IdPoolFreeClearsBusy``
       and ``IdPoolAvailExact`` in the unit
   * - ``tg_l1wr_track``
     - 2 contexts, 16 places each, 4 write-cache lines, 1 generation bit
     - A marked record leaves its context's FIFO in order with its contents
       and is still inside until then. The count is exact and never passes
       16. A popped live line is handed out with its index, and nothing else
       is. A marker is placed alone, only when requested and once per
       release, and leaves only while placed. Lines done is raised exactly when
       every line of the context that was pending as the marker left has gone.
       A releasing context with records pops at least every ``NumCtx`` cycles.
       Every walker result is the context's head record.
     - unbounded (5-induction)
     - ``TrackTwin*`` in ``tb_l1wr_track``, at 16 contexts, 64 places and 32
       lines
   * - ``tg_l1wr_track``, cover
     - as above
     - A marked line is handed out, a record of a line gone is dropped, a
       release finishes, and a FIFO fills.
     - cover, depth 19
     - coverage counts checked at the end of ``tb_l1wr_track``
   * - ``tg_mem_ids``
     - 4 pool IDs, 2 slices, 1 hash bit, so 4 exclusive IDs
     - An issued AXI ID is not held by any burst in flight and has the right
       form. A response gives the pool ID and owner of the burst that holds
       its ID and is routed to that burst's slice a cycle later. Completions
       are reported only for finished bursts, with their context, line and
       error, and one is offered whenever a burst has finished. An exclusive
       slot is busy from its pick until a cycle after its burst completes.
     - unbounded (PDR)
     - ``IdsExclIdUnique``, ``IdsRspEntryMatchesId``, ``IdsRouteToIssuer``,
       ``RspOfBusyId`` and ``DoneOfBusyId`` in the unit, run by ``tb_tg_mem``

Notes on the harnesses
~~~~~~~~~~~~~~~~~~~~~~

The two arbiter harnesses share ``tg_arb_wait_formal``, which holds the
reset assumption and counts the takes a steady requester loses. The
weighted one saturates its counters one past the bound.

The RAM build of ``tg_fifo``, the tracking FIFO and the ID table read the
unit's own state through hierarchical names. For the induction proofs these
reads are lemmas that start the proof only from reachable states. In the RAM
build of ``tg_fifo``, the RAM, the read in flight and the output queue add up
to the count, the pointers agree with their counts, and the marked entry's
payload sits where its position says. In the tracking FIFO, the record in the
register file at the marked position is the marked record, exactly one
marker is inside while the context's marker is queued, the read pointer is
at the head or one past it with the head's read in flight, and the harness's
marker states match the unit's.

The tracking FIFO and the ID table take their sizes from the packages, so
their proofs read small packages of their own (``tg_track_pkg_formal.sv``,
``tg_ids_pkg_formal.sv`` and ``tg_ids_mem_pkg_formal.sv``) in place of
``tg_pkg`` and ``tg_mem_pkg``. These hold only the constants, types and
functions that the unit uses, with the same definitions and smaller values.
The tracking FIFO needs at least 16 places per context, because eight
records share a register-file word.

The environment of each proof is stated as assumptions in its harness. The
tracking FIFO gets no push into a context with 15 or more records, because
the write cache keeps a place for the marker. The ID table gets an exclusive
pick only on a free slot, an exclusive issue only after its pick, and
responses only for bursts in flight, with IDs of the form it issued.

The walker bound of ``NumCtx`` cycles is proven only at two contexts, where
it is exact (2 cycles). At 16 contexts the bench checks the same bound and
has seen at most 13 cycles.
