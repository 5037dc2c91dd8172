===============================
Chiffonade-RTU design review
===============================

1 Plan review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each row gives a failing case against the first
plan, its severity, the fix now in the design, and the test or run that
covers it. A test named here is in ``dv/top/tests.list`` or a unit test
directory under ``dv/unit/``, and its state is the state given in the README's
known issues.

The following table gives the findings.

=== ============================================= ======== ============================================= ====================================
Row Failing case                                  Severity Fix                                           Covered by
=== ============================================= ======== ============================================= ====================================
R1  Commit copies into the sampler-lane tables    High     Copy tokens, 16 pseudo-passes issued by the   TBD
    were placed in empty issue slots behind a              scheduler, each with an issue slot and a
    FIFO whose backlog fills every bubble, so               FIFO credit, writing one record at chf_box
    record writes met transform reads of old-epoch         and chf_xform and one invalidate at
    passes and rays left their epoch                       chf_bcache
R2  Staging registers stayed writable while a     High     STAGING_BUSY with SLVERR on staging writes    TBD
    commit still read them, so a write meant for           and on a second COMMIT until the tokens
    epoch N+1 leaked into epoch N                          have passed
R3  A replay needed the pending mask at issue but High     An issue copy of the mask beside t in         TBD
    only the fold RAM held it, behind a port used          chf_rayq; chf_fold keeps its own mask and
    by another pass                                        decides exactly-once folding
R4  A merge in an MSHR's freeing cycle, and a     High     A lookup in the freeing cycle sees the line   TBD
    wake-up in the cycle a pass group returned to          or joins that cycle's wake vector; the slot's
    park, were lost and the ray parked for ever            next state comes from return, wake vector and
                                                           wake flag together
R5  sqrt(d^2 - y^2) of a negative number when     High     y = 0 and h = d for such a step, in the       TBD
    d >= 2 d_prev, common after a loose box bound          specification, both models and the RTL
R6  Waiter bits left by a freed slot marked its   High     Freeing a slot clears its waiter bits; a      TBD
    next ray with a memory error when an unrelated         failed fill installs an error line, so only
    fill failed                                            rays that hit it fail
R7  An epoch retired while a fetched job naming   High     Each fetched job holds a reference until its  TBD
    it waited behind a job for a future epoch              admission ends; retirement also waits for
                                                           every job posted before the later commit to
                                                           be fetched
R8  Results had no flow control although nothing  High     Per-slot result RAM and a done queue as deep  TBD
    after the pass FIFO may stall, so results were         as the slot count; the slot is freed when its
    lost under write back-pressure                         write is accepted
R9  Step rate did not close at four ways (about   High     Eight ways, one 128 x 64 sub-bank per way     TBD
    0.71 to 0.75 steps per cycle)                          and parity bank; fill beats wait for an idle
                                                           way, with a bounded wait
R10 Waking every full-file waiter and flushing    High     Each freed MSHR is reserved for one full-file TBD
    the indirection cache at each commit stalled           waiter, round-robin; a commit invalidates one
    steps for hundreds of cycles                           indirection address range
R11 Four-port tag and MSHR compare plus           Medium   Compare and register in one stage, allocate   TBD
    allocation in one cycle was about 2.6 ns               one MSHR per cycle in the next with a bypass
                                                           compare; other primary misses replay
=== ============================================= ======== ============================================= ====================================
