Verification
============

The block is checked at three levels. Unit benches in ``dv/unit`` drive the
units that carry most of the state, the top-level testbench in ``dv/tb``
runs the compute-unit, memory and host models against the reference model,
and ``make formal`` proves a few shared blocks at small sizes with
SymbiYosys. This page lists the proofs, because the tests are listed in
``dv/tests`` and described in the README.

Formal proofs
-------------

Each proof runs on a harness in ``formal/`` that instantiates the unit and
states its properties as one-expression assertions, which is what the Yosys
front end accepts. The same properties are also written as concurrent
assertions in the unit or its bench, so Verilator checks them in every
simulation. ``formal/proofs.txt`` lists the tasks, and a task that fails, times
out or ends undecided fails the target.

=============================== =============================== =================================================================================================================== ======================
unit                            sizes                           properties                                                                                                          method
=============================== =============================== =================================================================================================================== ======================
``tg_fifo``, register build     depth 5 and 4, 4-bit payload    a marked entry leaves in order with its data and is still inside until then; ready, valid and count are exact      unbounded proof
``tg_fifo``, RAM build          depth 16, payload checked on 4  the same, except that the output valid may lag an entry by one cycle                                              4-induction
                                of 257 bits
``tg_rr_arb``                   4 and 5 requesters              the grant is one-hot and requested, valid and index match it, and a steady requester waits at most ``N - 1`` takes unbounded proof
``tg_wrr_arb``                  3 and 4 requesters, weights of  the grant is one-hot and requested, and valid and index match it                                                   unbounded proof
                                2 bits
``tg_wrr_arb``, wait bound      3 requesters, weights of 2 bits a steady requester waits at most ``(N - 1) * (2^W - 1)`` takes, 6 here                                           unbounded proof
``tg_mem_idpool``               4 and 8 IDs                     an offered ID is not held, the busy map equals the held IDs, and the free flag is exact from the second cycle     unbounded proof
                                                                after reset
=============================== =============================== =================================================================================================================== ======================

The RAM build of ``tg_fifo`` is proven by induction over four cycles. Its
harness adds lemmas that read the FIFO's own state, so induction starts only
from reachable states: the RAM, the read in flight and the output queue add up
to the count, the pointers agree with their counts, and the marked entry's
payload sits in the place that its position gives. The write-tracking FIFO of ``tg_l1wr_track`` takes
its sizes from the package and is not proven.
