===============================
Chiffonade-RTU design review
===============================

1 Plan review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each row gives a failing case against the first
plan, its severity, the fix now in the design, and the test or run that
covers it. Tests are top-level tests of ``dv/top/tests.list`` unless a unit
test directory (``dv/unit/<name>``) or another target is named. The state of
every test is given by ``make test``, and the README lists any test that
does not pass.

The following table gives the findings.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Commit copies into the sampler-lane tables were placed in empty issue
       slots behind a FIFO whose backlog fills every bubble, so record writes
       met transform reads of old-epoch passes and rays left their epoch
     - High
     - Copy tokens, 16 pseudo-passes issued by the scheduler, each with an
       issue slot and a FIFO credit, writing one record at chf_box and
       chf_xform and one invalidate at chf_bcache
     - ``commit_in_flight``
   * - R2
     - Staging registers stayed writable while a commit still read them, so a
       write meant for epoch N+1 leaked into epoch N
     - High
     - STAGING_BUSY, with SLVERR on staging writes and on a second COMMIT
       until the tokens have passed
     - ``staging_busy``
   * - R3
     - A replay needed the pending mask at issue but only the fold RAM held
       it, behind a port used by another pass
     - High
     - An issue copy of the mask beside t in chf_rayq. chf_fold keeps its own
       mask and decides exactly-once folding
     - ``split_replay``, ``dv/unit/fold``
   * - R4
     - A merge in an MSHR's freeing cycle, and a wake-up in the cycle a pass
       group returned to park, were lost and the ray parked for ever
     - High
     - A lookup in the freeing cycle sees the line or joins that cycle's wake
       vector. The slot's next state comes from return, wake vector and wake
       flag together
     - ``make model`` (pipeline model), ``mshr_full``, ``backpressure``,
       ``random`` with the cycle watchdog, ``dv/unit/bcache``
   * - R5
     - sqrt(d^2 - y^2) of a negative number when d >= 2 d_prev, common after
       a loose box bound
     - High
     - y = 0 and h = d for such a step, in the specification, both models and
       the RTL
     - ``torus_hole``, ``dv/unit/cone``, scene ``shapes_small``
   * - R6
     - Waiter bits left by a freed slot marked its next ray with a memory
       error when an unrelated fill failed
     - High
     - Freeing a slot clears its waiter bits. A failed fill installs an error
       line, so only rays that hit it fail
     - ``fill_error_reuse``, ``make model`` (message model)
   * - R7
     - An epoch retired while a fetched job naming it waited behind a job for
       a future epoch
     - High
     - Each fetched job holds a reference until its admission ends.
       Retirement also waits for every job posted before the later commit to
       be fetched
     - ``epoch_wait``
   * - R8
     - Results had no flow control although nothing after the pass FIFO may
       stall, so results were lost under write back-pressure
     - High
     - Per-slot result RAM and a done queue as deep as the slot count. The
       slot is freed when its write is accepted
     - ``write_hold``, ``abort_running``, ``dv/unit/result``
   * - R9
     - The step rate did not close at four ways (about 0.71 to 0.75 steps
       per cycle)
     - High
     - Eight ways and eight 128 x 64 sub-banks per parity bank. Each
       sub-bank is kept in two copies, so two lanes can read different rows
       of it, and the rows of a line are rotated across the sub-banks. Fill
       beats wait, at most one cycle, for the sub-banks they write
     - ``perf`` and ``overlap_perf`` (``make perf``), ``split_replay``,
       ``dv/unit/bcache``
   * - R10
     - Waking every full-file waiter, and flushing the indirection cache at
       each commit, stalled steps for hundreds of cycles
     - High
     - Each freed MSHR is reserved for one full-file waiter, round-robin. A
       commit invalidates one indirection address range
     - ``mshr_full``, ``commit_perf`` (``make perf``)
   * - R11
     - Four-port tag and MSHR compare plus allocation in one cycle was about
       2.6 ns
     - Medium
     - Compare and register in one stage, allocate one MSHR per cycle in the
       next with a bypass compare. Other primary misses replay
     - ``four_miss``, ``make synth-unit UNIT=chf_bcache``

2 Protocol model findings
=========================

The Murphi models of the brick cache protocol found five faults in the rules
of the plan, and two in the first text of the priority turn (T1 and T2).
Each of C1 to C5 is described with its trace in the protocol models
document, section 6, and is fixed by the rule named there.

The following table gives the findings.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 25 22

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - An aborted ray still in the full-file mask is granted a reservation
       after its last pass, and its slot is freed holding it
     - High
     - Issue clears the ray's full-file bit, and freeing a slot drops its
       reservation
     - ``make model``, ``proto_c1``
   * - C2
     - A released reservation leaves an MSHR free while another ray waits in
       the full-file mask, a deadlock at three rays and two MSHRs
     - High
     - A released reservation passes to another full-file waiter, which is
       woken
     - ``make model``, ``proto_c2``
   * - C3
     - An MSHR freed at its invalidate receives the old fill, which fills a
       fresh allocation of the same slot with stale data
     - High
     - A poisoned MSHR stays allocated until its fill has returned and drops
       the beats
     - ``make model``, ``proto_c3``, ``invalidate_inflight``
   * - C4
     - A primary miss finds a free MSHR but every way of its set held by a
       live MSHR, and the plan gives no outcome
     - Medium
     - The miss waits on one of those MSHRs and allocates nothing
     - ``make model``, ``proto_c4``
   * - C5
     - A ray joins the full-file mask in the cycle the last beat frees an
       MSHR, and the reservation pick misses it
     - High
     - The reservation is picked after that cycle's joins
     - ``make model``, ``proto_c5``
   * - T1
     - The holder of the turn, blocked in its held set, stays in the way
       mask, so every way given back in another set wakes it and it
       issues passes that cannot allocate, without a bound on their number
     - Low
     - The holder does not join the way mask and is woken only by a way
       given back in its held set (design document, section 7.5)
     - ``make model`` (``protocol-two-ray``, "holder outside the masks").
       Not covered by a simulation
   * - T2
     - A ray that takes the turn while it waits in the full-file mask has
       no request until its next pass meets the full file again, so an
       MSHR freed before that goes to the round-robin, which can name
       another ray
     - Low
     - The ray's full-file bit becomes the holder's request when the turn
       lands (design document, section 7.5)
     - ``make model`` (``protocol-no-priority`` fails without the
       request), ``dv/unit/bcache_turn`` (``turn_full_file``)

3 Second plan review
====================

A second review of the plan worked five further cases through it. Each row
gives the case as it held for the plan, its severity, the fix now in the
design and the test that covers it.

The following table gives the findings.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - Epochs 1 and 2 share atlas slot S. Epoch 2 has no job and epoch 3,
       which drops S, is committed. Epoch 2 was reported retired while
       epoch 1 still had rays in flight, so software could rewrite S under
       them
     - High
     - Retirements are reported in sequence order. EPOCH_RETIRED = s means
       that s and every older epoch have retired
     - ``retire_order``, ``dv/unit/epoch``
   * - S2
     - A position inside a rotated instance's world box but outside its grid
       took the box bound, 0, as its sample and ended the ray in shadow
     - High
     - An outside candidate takes its margin, and every grid must extend at
       least the margin beyond the surface
     - ``outside_grid``, ``dv/unit/xform``, ``dv/unit/bcache``
   * - S3
     - More misses in one cache set than it has ways. A fill's line was the
       only victim left, and a retrying miss evicted it before the woken
       waiters looked it up, so no ray of the set finished
     - High
     - A filled line is pinned until every ray that waited on it has looked
       it up again. A miss that finds every way of its set held waits in a
       way mask of its own and is woken when a way is given back
     - ``set_thrash``, ``dv/unit/bcache`` (cases 0 and 1), ``make model``
   * - S4
     - MSHRs reserved for rays that were done after an abort were never used
       or released, so the last full-file waiter of another job hung
     - High
     - Did not hold for the design. Issuing a finish pass clears the ray's
       full-file bit and releases a reservation it carries (rule C1)
     - ``reserve_done``, ``dv/unit/bcache`` (case 2), ``proto_c1``
   * - S5
     - With every ray slot occupied, the first ray of a newly committed epoch
       waited for a freed slot behind the old job's remaining rays, about
       34,000 cycles against the 16-cycle target
     - High
     - One reserved ray slot per epoch slot for the first ray of each epoch,
       with the first ray of every fetched job read ahead
     - ``commit_full``, ``dv/unit/rayq``, ``overlap_commit`` (``make perf``)

4 Review of the architecture changes
====================================

The changes that the second plan review brought (in-order retirement,
reserved ray slots, the outside-grid margin and pinned fills) were reviewed
in the same way, by a reviewer who had only the requirements and the
specification. Each row gives the failing case against the change as first
specified, its severity, the fix or the reason for none, and what covers it.

The following table gives the findings.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - Epochs 2 to 5 live, a job for epoch 6 posted ahead of a job for epoch
       2 and a COMMIT held pending. Epochs 3 and 4 were idle but could not
       retire ahead of epoch 2, epoch 2 waited for its job, which waited
       behind the job for epoch 6, which waited for the commit
     - High
     - A slot is released by its own epoch's conditions and can take a
       pending commit. Only the EPOCH_RETIRED report waits for older epochs
     - ``dv/unit/epoch``, ``retire_order``, ``stress``
   * - A2
     - Four fetched jobs of the old epoch hold every job slot, so the new
       epoch's job is not fetched and its first ray cannot be read ahead.
       The 16-cycle bound does not hold for it
     - High
     - A job slot is released when the job closes, and completion is kept in
       a completion table of 32 entries (full and stripped) with status
       writes issued back to back. The bound holds with at most three older
       jobs not closed and at most 31 older jobs not completed (interface
       specification, sections 3.2 and 5.1). Beyond 31, descriptor fetch
       waits for a completion
     - ``dv/unit/result``, ``dv/unit/rayq``, ``overlap_commit``,
       ``commit_many_jobs``, ``commit_many_jobs_abort``
   * - A3
     - With one live epoch, three reserved slots stay empty, so a steady run
       has at most 253 rays in flight against the 256 of the requirement
     - Medium
     - The reserved slots are placed after the general ones (256 + 4 slots,
       64 + 4 in the layout build), so every general slot can hold a ray of
       the live epoch. The per-slot RAMs keep their macros and hold the four
       extra rows in flops
     - ``dv/unit/rayq`` (every general slot busy under one epoch, reserved
       slots only for first rays), ``dv/unit/ram`` (260- and 68-row
       mappings), ``perf`` and ``overlap_perf`` (mean occupancy of the
       steady window at least 255 of 256, 63 of 64 in the layout build)
   * - A4
     - Two unselected candidates within the blend radius of each other enter
       the blend as one box floor, so the blended distance exceeds the true
       one and a ray passes through the fillet between them
     - Medium
     - The two smallest box bounds of the unselected candidates travel with
       the pass as ``floor`` and ``floor_second`` and both enter the blend
       (interface specification, sections 6.3 and 6.7)
     - ``dv/unit/box``, ``dv/unit/fold`` (directed steps with two close
       floors), ``blend_fillet``, ``scene`` on ``fillet.scene``
   * - A5
     - The design document still gave the box bound as the value of an
       outside lane
     - Low
     - Design document corrected
     - Reading
   * - A6
     - In the two-way layout build, a ray that waited for a way on a filled
       MSHR became one of its pins. It missed again, waited on the same
       MSHR and never looked the line up, so the pin never ended
     - High
     - Only rays that merged on the MSHR's own line are pins. Rays waiting
       for a way are kept in a separate way mask, woken when a way is given
       back
     - ``dv/unit/bcache`` (cases 0 and 1, layout build), ``set_thrash``
   * - A7
     - A new epoch's invalidate list named the line of a filled MSHR. The
       MSHR kept its way and its pins, and a later miss could merge into a
       fill that never came
     - High
     - An invalidate ends the pin of a filled MSHR, which frees it and gives
       its way back
     - Random invalidates of ``dv/unit/bcache`` and ``stress``. No directed
       case reaches it by construction
   * - A8
     - A ray waiting for a way is woken when one is given back, but a new
       miss on the same set can take the way first, without bound
     - Medium
     - One ray at a time owns a set that has no way to give. No other ray
       allocates there while it owns it, a way given back wakes the owner,
       and the next owner is picked round-robin, so a waiting ray gets a way
       after at most one turn of every other ray slot
     - ``dv/unit/bcache`` (case 4), ``set_thrash``, ``make model``
   * - A9
     - A lane that hit its pinned line but replayed for a bank conflict or a
       fill beat lost its pin, so the line could be evicted before its
       replay
     - Low
     - A brick record stays through a group in which a lane that hit
       replays, and the ray is woken at once, so it is never parked with a
       pin
     - ``dv/unit/bcache`` (case 3)

5 Review of the two-copy sub-banks
==================================

The second copy of every brick-cache sub-bank and the rotated row mapping
were reviewed by a reviewer who had only the requirements and the
specification. The reviewer worked fill beats against lane reads on both
copies, two fills to one set, invalidates of lines being filled and read,
four lanes on one bank, the last row and way, and the two-way layout build,
and recomputed the macro budget (128 macros of 128 x 64 bits in the full
build, 32 in the layout build). No case returned wrong data, lost or
duplicated a sample, hung or used a macro port twice in a cycle. The
following table gives the findings.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - A lane that will replay for a third sub-bank entry still holds off a
       fill beat on its sub-bank, so the beat is forced a cycle later and
       can displace a lane of the next pass
     - Low
     - None in this release, because only fill latency is lost. The
       specification states that every lane that hit on the sub-bank holds
       the beat off
     - Known issue
   * - B2
     - The protocol models still described fill beats that wait for an idle
       way, and were not rerun after the change
     - Medium
     - Rule 10 and the pipeline model follow the rotated sub-banks, and the
       models were rerun
     - ``make model``
   * - B3
     - The protocol models and the design document credited the wait for an
       idle sub-bank with keeping a beat from overwriting a line that a
       lookup had compared against. In the design the MSHR's settled flag
       does that
     - Low
     - Both documents describe the settled flag
     - Reading, ``dv/unit/bcache``
   * - B4
     - The specification did not say how the victim way is chosen, so the
       lanes that replay and the HITS, CONFLICTS, REPLAYS and PASSES counts
       could not be predicted
     - Low
     - The victim rule is specified
     - Reading

6 Review of the wait records and set owners
===========================================

The wait records, the per-MSHR counts, the set owners and the pins kept
through replays were reviewed by a reviewer who had only the requirements
and the specification. The reviewer worked two rays on one line and on
different lines of a set, a group missing in both caches, a fill and a
poison in one cycle, an invalidate against an MSHR with records, an owner
freed or hitting after all, every way of a set pinned by rays waiting on
it, the counts at 8 and 256 rays and the two-way layout build, and found no
fault in those. The fixes given for C2, C3, C5 and C6 change rules of the
cache and were reviewed on their own (section 7). The following table gives
the findings.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 32 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - The formal properties of the waiters still named the removed waiter
       masks, so the simulation builds did not compile
     - High
     - The properties were rewritten for the records and counts
     - ``make lint``, ``make formal``
   * - C2
     - An owner's job is aborted and its FINISH pass ends its turn in the
       cycle in which every way of its set has become free and another
       ray's first pass misses there. The hold still names the old owner,
       so the new ray claims the set, parks, and no way given back ever
       wakes it. The job never completes
     - High
     - The hold is let go in the cycle in which the owner's turn can end,
       so a miss on the set in that cycle allocates. The owner's own brick
       block is left out of that test to keep the hold off the block path.
       No other brick pass meets the hold in that cycle, and the block moves
       the hold to the owner's brick set
     - ``dv/unit/bcache`` (case 5, ``holder_leaves``, the same case
       under the priority turn), ``make formal`` (waiters)
   * - C3
     - A ray with a live brick record whose next group allocates an
       indirection MSHR is woken at once and reissues about once per step
       loop until the brick fill returns
     - Medium
     - A new wait that meets a record still held wakes the ray at once only
       when that record names a filled MSHR. Otherwise the ray parks on the
       old record, whose fill or poison wakes it. A record met in this way
       by the first pass of a group is kept through the last pass, because
       releasing it there would leave the parked ray without a wake-up
     - ``dv/unit/bcache`` (case 6), ``make formal`` (waiters)
   * - C4
     - With the MSHR file full, a reserved ray blocked by an owner's hold
       releases its reservation, and the owner's turn ends on the full file.
       The two can swap between the masks again and again, so the bound on
       a way waiter's wait does not hold under MSHR pressure
     - Medium
     - The set owner and its turn rules are replaced by the priority
       turn of the design document (section 7.5). A ray that finds the
       file full or its set held is starved, and the turn reaches it
       after at most one turn of every other slot. While the holder's
       served lane waits on a full file, a free MSHR is reserved for it
       ahead of the round-robin, and the set in which it blocked is held
       until it allocates there, so no other ray can take either from
       it. The bound is given in section 5.4 of the interface
       specification
     - ``dv/unit/bcache_turn`` (``turn_full_file``), ``make model``
       (``protocol-no-priority``, ``protocol-two-ray``)
   * - C5
     - A turn that ends one cycle after the picked waiter issued picks
       nobody, and a way given back in the next cycle wakes the whole way
       mask
     - Low
     - A turn that ends on such a stale pick leaves the owner vacant until
       a pick lands, which is in the next cycle while the way mask holds a
       ray, and a way given back meanwhile wakes no ray of the mask
     - ``dv/unit/bcache`` (case 7)
   * - C6
     - A pick made in the cycle in which the picked ray's group issues is
       not armed, so if that group is the ray's last, its turn lasts until
       its slot is freed and ways given back meanwhile wake nobody
     - Low
     - A pick made in the cycle in which the picked ray's group issues arms
       the turn for that group, and a block of that group names the set
     - ``dv/unit/bcache`` (case 8)
   * - C7
     - The cache testbench's pinned-lane case admitted its blocked ray only
       after seeing the pinned ray parked, which on some seeds never
       happened
     - Medium
     - The blocked ray is admitted once the pinned ray's miss is read
     - ``dv/unit/bcache`` (case 3)

7 Review of the hold release and the kept record
================================================

The fixes of C2, C3, C5 and C6 were reviewed by a reviewer new to the
change, with the requirements and the specification. The reviewer worked
the following cases cycle by cycle and ran the directed ones on a one-case
wrapper of the cache testbench (cases 0, 1, 4, 5 and 6, 1,171 runs over
seeds and memory timings, on the full build and, for case 5, the layout
build) and the waiters proof:

* the owner ending its turn in the cycle of a claimer's first pass, one
  cycle before it and one cycle after it (case 5 with the claimer moved
  from three cycles before the turn end to three after)
* the owner's last pass blocking on a brick set in the cycle its turn ends
* a fill or a poison in the first-pass and in the last-pass cycle of a
  group that met a live record
* the old MSHR freed and reallocated between the two passes of a group,
  which cannot happen because a filled record pins its MSHR and the passes
  are one cycle apart
* a FINISH of the picked ray before, in and after the pick cycle, and its
  slot freed
* two sets ending turns in one cycle, which cannot happen because both
  caches share one owner
* a full MSHR file with a reservation in the cycle a turn ends

No fault was found. The following table gives the weaknesses that the
review left.

.. list-table::
   :header-rows: 1
   :widths: 5 45 8 20 22

   * - Row
     - Weakness
     - Severity
     - Fix
     - Covered by
   * - E1
     - ``hold_valid_o`` is now combinational from the slot-free input and
       the brick-stage compare into the MSHR grant path. The waiters alone
       meet 2.5 ns with +958 ps on that path, but the path through the
       MSHR file into the other units is timed only by ``make synth``
     - Low
     - The priority turn replaced the way owner, and the hold that
       ``chf_bcache_turn`` gives the MSHR file is a register
       (``hold_valid_q``)
     - Reading of ``chf_bcache_turn``
   * - E2
     - The waiters proof leaves the hold outputs unconnected and drives the
       blocks freely, so the C2 class of hang is covered in simulation
       only
     - Low
     - The proof connects the hold outputs, keeps each ray to one pass
       group in flight and never allocates in the held set for another
       ray. It proves that a set is never claimed while the hold names it
       for another ray, and that the hold is let go in a cycle in which
       the turn can end
     - ``make formal`` (waiters), ``dv/unit/bcache`` (case 5)
   * - E3
     - The specification's row for a group missing on several lines of one
       cache said that a group meeting an earlier wait made the ray ready at
       once
     - Low
     - The row gives the kept wait and the wake-up by its fill
     - Reading


8 Review of the full-file turn rule and the two box floors
===========================================================

The rule proposed for C4, that a way owner keeps its turn on a full MSHR
file, and the rule that the two smallest unselected box bounds both enter
the blend (A4) were reviewed by a reviewer new to both, with the
requirements and the specification only. G1 and G2 showed that it does not
bound the wait on its own, and a first build of it left a parked ray without
a wake-up in the cache testbench (seeds 1 and 3). The rule that followed
added the owner's reservation ahead of the round-robin and was reviewed in
section 9. Both were then replaced by the priority turn of the design
document (section 7.5), to which rows C4, G1 to G3 and O1 to O7 are
written. The reviewer worked the cases below by hand and with
two small scripts, an exact evaluation of sections 6.3 and 6.7 of the
interface specification and a cycle model of the reservation pick with the
full build's latencies (about 31 cycles from issue to the brick allocation
stage and 105 from issue to return):

* the owner's job aborted while the owner is parked in the full-file mask,
  and while its group is in flight, and the owner's slot freed
* an invalidate of an MSHR that holds a way of the owned set, or of the MSHR
  the owner has just allocated, and a fill error in the owned set
* blend at the step limit, one- and seven-candidate lists with a replayed
  sample, outside-grid and absent-brick values, a ray starting inside
  geometry, values near FIX_MAX with R near 2^20, the blend of more than two
  true distances and the rounding of floor(Z * Z * Q / 2^32)

The following table gives the faults found.

.. list-table::
   :header-rows: 1
   :widths: 5 45 8 20 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - The owner is woken by every way given back and leaves the full-file
       mask when it issues, so it is out of the mask for about 31 cycles
       after each wake-up. Two MSHRs freed about 10 cycles apart while the
       owner is in flight go to the other full-file waiters, and the
       round-robin pointer passes the owner's slot. A cycle model of the
       pick repeated this for 50 rounds, granting 100 MSHRs and none to the
       owner. The kept turn of C4 alone does not bound the wait
     - Medium
     - The starved flag stays set through the ray's wake-ups and issues
       until its step completes, so the round-robin of the turn never
       passes a ray in flight. The holder's reservation request is
       served ahead of every other full-file waiter, whether or not the
       holder is in the mask
     - ``dv/unit/bcache_turn`` (``turn_in_flight``), ``make model``
       (``protocol-old-flag``, ``protocol-two-ray``)
   * - G2
     - A turn ends when a group of the owner returns without finding its
       set held. An owner whose indirection line was evicted while it was
       parked allocates for that line, its brick lane stays pending, the
       group returns and the turn ends without a way taken. Repeated
       evictions of the line can make the owner lose every turn
     - Medium
     - The holder's records in both caches are kept until its served
       lane is decided, so its indirection line stays pinned while its
       brick lane waits, and the turn ends only at the holder's READY or
       DONE write-back, the issue of its next STEP or FINISH group or its
       slot free, never at a group's return
     - ``dv/unit/bcache_turn`` (``turn_ind_evict``). The message model
       has one cache (protocol models document, section 2)
   * - G3
     - No model or proof reaches an owner that meets a full MSHR file. In
       the formal build, a set with every way held fills both MSHRs, and
       the message model has one set, so the changed rule of C4 could not
       be checked
     - Low
     - The message model has two sets of one way and two MSHRs, with
       error fills and an abort, so a served lane can meet a full file and
       a held set in one run. Four ray slots are searched to depth 12 and
       two to the end (protocol models document, section 2)
     - ``make model`` (``protocol-four-ray`` to depth 12,
       ``protocol-two-ray``)
   * - G4
     - With two box floors in the blend, R = 4.0, Q = 1/16, margins of 0.5
       and a first position between two abutting boxes with both bounds
       near 0.6, D = -0.4 and the ray finishes with status SHADOW in open
       space. The true blended distance there is 3.02
     - Medium
     - The interface specification (section 4.6) requires the margin of
       every instance of a blending epoch to be at least
       floor(R * R * Q / 2^32) + floor(E * TMAX / 2^16)
     - Specification rule. The reference model does not flag an epoch
       that breaks it (known issue)
   * - G5
     - The blend is nondecreasing in m1 only while (2R - 1) * Q < 2^32.
       With R = 64 and Q = 67,373,072, the blend of (999, 1000) is 937 and
       that of (1000, 1000) is 936
     - Low
     - The interface specification (section 6.7) gives the limit on Q,
       which the raw value of q = 1/(4r) meets
     - Specification rule

Every other case of the list above was worked without a fault. The
reviewer notes that the design document's rule that the first ray joining
an empty way mask becomes owner must be read as applying while no turn
runs, because an owner in flight is outside the way mask.


9 Review of the completion table, the reserve slots and the full-file reservation
=================================================================================

Three changes were reviewed by a reviewer new to them, with the
requirements and the specification only: job slots released at close with
per-job completion in a completion table (A2), the first-ray reserve slots
placed after the 256 general slots (A3), and the way owner's reservation on
a full MSHR file (C4, G1 and G2). The reviewer worked these cases by hand
and with a cycle model of the owner's flag and reservation:

* a COMMIT during an ABORT with every ray slot busy, with the aborted job
  open and closed, and with the new-epoch job behind three open jobs
* a full completion table and one one short of full at a COMMIT, ring wrap
  with the table full, and an ABORT of a closed job found by its distance
  from the oldest entry
* an ABORT of a closed job with rays in flight and of a job whose status
  write has been issued, and a result or status write error in a closed job
* epoch reference counts and retirement with closed jobs in flight
* every general slot busy and four COMMITs in a row, a reserved slot's ray
  finishing while its epoch's later rays wait, and an ABORT of the job whose
  first ray holds a reserved slot
* the range of every slot number, count and mask that the specification
  gives, and the per-slot RAM mapping
* the owner's job aborted while it is flagged and parked, a poison or fill
  error in the owned set, the owner's indirection line evicted while it
  waits, MSHRs freed while the owner's group is in flight, and the formal
  build's two MSHRs

The following table gives the faults found.

.. list-table::
   :header-rows: 1
   :widths: 5 45 8 20 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - Epochs 5 to 8 live, a job X for epoch 9 posted, then jobs for epochs
       5, 6 and 7, and a COMMIT held pending. Each job behind X is bound at
       fetch and holds its epoch live while it waits behind X, so no slot is
       released, the COMMIT stays pending and X never binds. The same hang
       was in the design before the change
     - High
     - Jobs behind a waiting job are looked up only after it binds or
       fails, and a waiting job that can never bind fails with
       EPOCH_STALLED (interface specification, section 3.3.1). The rule on
       the epochs named behind a waiting job is removed
     - ``waiter_old_epochs``, ``stall_held_commit``, ``stall_ahead``,
       ``stall_free_slot``, ``bind_free_slot``, ``dv/unit/epoch``,
       ``dv/unit/rayq``
   * - H2
     - A job bound to a superseded epoch and aborted before it admits a ray
       was said to close at the abort, while the design closes jobs in ring
       order, so behind a long open job its epoch stays live and a pending
       COMMIT waits
     - Medium
     - The interface specification (section 3.2) states that jobs close in
       ring order and that a failed or aborted job counts as admitting until
       it closes
     - Reading
   * - H3
     - The README gave the old condition of the commit bound
     - Low
     - The README gives the conditions of section 5.1
     - Reading
   * - S1
     - The README said that four of the 256 ray slots are reserved
     - Low
     - The README gives the slot layout and the measured occupancy
     - Reading
   * - S2
     - With the completion entry (5 bits) in the admission record of
       ``chf_result``, the per-slot RAM table of the design document gives
       widths from before the merge, and a static RAM of ``chf_rayq`` that
       grew by two more bits would move past the 1,024-bit split limit to 15
       macros
     - Low
     - The design document's RAM table (section 9) is recomputed from the
       elaborated widths. Every wrapper instance states its mapping, and the
       wrapper stops elaboration when the array maps otherwise
     - ``make lint``, ``make elab``
   * - S3
     - The test plan checked the step-rate target only in a build with 256
       ray slots, which no build has after the change
     - Low
     - The condition is 256 general ray slots, the rays field of CONFIG
     - Reading
   * - O1
     - The owner, flagged and parked, is woken by another candidate's
       indirection fill and issues. An MSHR is reserved for it after the
       issue, which clears the flag, but its group does not carry it, meets
       the full file again and sets the flag, and a second MSHR is
       reserved for the same ray. No rule says which of the two it carries
       or releases
     - Medium
     - The holder's reservation request is set only while it holds no
       reservation, a ray that holds one allocates it in every pass and
       never meets a full file, and a reservation that a group does not
       use is released at the end of that group, the holder's included. A
       ray therefore holds at most one reservation
     - ``dv/unit/bcache_turn`` (``turn_one_reservation``), ``make model``
       (``protocol-two-ray``, ``protocol-four-ray``)
   * - O2
     - The owner's indirection line is not pinned while it waits flagged, so
       another ray can take its way, the owner's reservation is spent on
       the indirection miss, and the round can repeat without a bound
     - Medium
     - The holder's indirection record is kept until its served lane is
       decided, so the reservation serves the brick miss behind a pinned
       entry (design document, section 7.5)
     - ``dv/unit/bcache_turn`` (``turn_ind_evict``,
       ``turn_ind_thrash``). The message model has one cache
   * - O3
     - The owner, flagged on a full file, is finished with MEM_ERROR by an
       error line of another candidate, without a finish pass, so its flag,
       reservation and turn last until its slot is freed at its result's
       write response
     - Medium
     - A finish by an error line is a DONE write-back, which ends the
       turn and clears the starved flag. Any ray whose pass leaves the
       output stage with a lane error leaves both masks one cycle later
       and releases a reservation granted to it, the holder included
     - ``dv/unit/bcache_turn`` (``turn_error_line``)
   * - O4
     - A pick registered with the owner's flag set names the owner in the
       cycle its FINISH issues, so an MSHR freed in that cycle is reserved
       for a ray with no further pass until its result is acknowledged
     - Low
     - A registered pick of the full-file round-robin is not used in the
       cycle in which its ray issues a finish pass. The turn pick lands
       only on a slot whose flag is still set and which is not freed in
       that cycle
     - ``make model`` (``protocol-two-ray``, abort with the holder's
       finish pass). Not covered in simulation
   * - O5
     - The two-group bound of the design document counts from events that
       can come before the owner's set is known, so the wait is set by later
       events than the ones named
     - Low
     - The bound is stated once, with every term, in section 5.4 of the
       interface specification, and counts from the first cycle in which
       the ray is starved
     - Reading. The watchdogs of ``dv/unit/bcache_turn`` and
       ``cache_turns`` check W
   * - O6
     - The way-mask bound was given as RAYS turns, while the mask covers
       every ray slot, the reserved ones included
     - Low
     - The turn's round-robin covers every ray slot, the reserved ones
       included, and the bound counts S turns (260, 68 in the layout
       build)
     - ``dv/unit/bcache_turn`` (``turn_every_slot``, 260 slots starved at
       once in the full build and 68 in the layout build)
   * - O7
     - A group of the owner whose lane of the owned set replays because
       another lane allocated for a line of another set ends the turn with
       the way still free, so a way waiter can lose one turn per other
       candidate of its step
     - Medium
     - Only the served lane allocates, merges or blocks while it is
       pending, and the holder's other lanes are served only by hits, so
       another lane's allocation never ends the turn or costs the served
       lane its way
     - ``dv/unit/bcache_turn`` (``turn_two_lanes``)
   * - O8
     - The README still listed the owner bench as failing and the kept turn
       as not built
     - Low
     - The README gives the rule now in the design
     - Reading

10 Review of the stalled-job rule
=================================

The rule that fails a waiting job as stalled, the refused ring and atlas
writes and the software contract (interface specification, sections 3.1 to
3.4, 4.1 and 10) were reviewed by a reviewer new to them, with the
requirements and the specification only. The reviewer worked by hand the
H1 sequence, a job for EPOCH_CURRENT + 2 with every epoch slot held and with
a slot free and two COMMITs, an ABORT of a waiting job, a COMMIT pending
while the waiting job fails, and a reset in the middle of each. All of
these give the outcomes of the table in section 3.3.1 apart from the two
faults below, both in the text.

The following table gives the faults found.

.. list-table::
   :header-rows: 1
   :widths: 5 45 8 20 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - J1
     - From reset COMMIT creates epoch 1. X is posted for epoch 4, then Y
       for epoch 1, and COMMIT (2), (3) and (4) each take a free slot. At
       the take of epoch 4 every slot is live and three epochs have taken
       slots since Y was posted, so the stall condition holds in the same
       cycle in which X's own epoch takes its slot, and the text both binds
       and fails X. In the formal build, with two slots, a job for
       EPOCH_CURRENT + 1 with a job behind it meets the condition at the
       next COMMIT, which section 3.3.1 says can never happen
     - High
     - The specification states that a take that creates the waiting job's
       epoch binds it, also when that take completes the condition (section
       3.3.1, sequence S4). The design already did so, because a lookup that
       finds a live slot is decided before the stall
     - Top-level test ``stall_own_take`` (sequence S4, also with
       ``+early_enable``)
   * - J2
     - S1 of section 3.3.1 with CONTROL.ENABLE set before the first post.
       The design document counts the ring entries posted but not yet
       fetched, so a superseded slot is released once the jobs behind X have
       been fetched, although they have not been looked up. If the design
       did so, X would bind to epoch 5 and Y1 to Y3 would fail with
       EPOCH_RETIRED, where the specification gives EPOCH_STALLED for X and
       completion for Y1 to Y3, whenever the unit fetches
     - High
     - The specification states that a job behind W holds its slots until
       it is looked up, whether or not its descriptor has been fetched. The
       design already counted lookups (``job_fetched`` pulses at a job's
       first lookup), so only the text of the design document was wrong.
       Section 6 of the design document now says so
     - Top-level test ``stall_enabled`` (S1 with CONTROL.ENABLE set before
       the first post, each descriptor behind X read before the next COMMIT)

11 Review of the priority turn
==============================

A review of the priority turn of the design document (section 7.5) and of
its bound (interface specification, section 5.4) found the faults F1 to F6
in the text. Rows D1 to D3 are the places where the first RTL of the rule
departed from the text because checks of other units forbid the text. D4 is
the probe timing that the cache testbench found, and D5 is the start of the
hold as the RTL sets it. The bound was also recomputed from the present
stage tables, with ``chf_box`` at 15 cycles, ``chf_xform`` at 11, a step
loop of 107 cycles (100 stripped) and the fill head register. A second
review of the corrected text found R1 to R4, whose fixes raise U to max(2
Pa, E) and T to 295,276 cycles in the full build (interface specification,
section 5.4). A third review found V1 to V5. V1 raises Ra by one pass and T
to 323,996 cycles in the full build. V6 was found while the served lane's
decision was proved. Its fix holds an indirection write for one cycle and
raises T to 324,084 cycles in the full build.

The following table gives the findings.

.. list-table::
   :header-rows: 1
   :widths: 5 45 8 20 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - The holder's request was set in the cycle in which an MSHR freed and
       was taken only by MSHRs freed afterwards. With no other ray in the
       full-file mask the free MSHR stayed unreserved, no other ray could
       allocate it while the request was set, and the formal build's two
       MSHRs hung
     - High
     - The request is a level, set while the served lane waits on a full
       file and the holder holds no reservation, and an MSHR that is free
       and not reserved is reserved in any cycle in which a waiter or the
       request is there (design document, sections 7.4 and 7.5)
     - ``make model`` (``protocol-edge-request`` must fail, the other
       runs pass). ``dv/unit/bcache_turn`` (``turn_one_reservation``,
       MSHRs freed 0 to 9 cycles before the holder's issue)
   * - F2
     - The holder's request had no stated end, so a holder decided by an
       error line or ended by a FINISH kept blocking every allocation
       without a reservation
     - High
     - The request ends at its grant, at the issue of a FINISH group of
       the holder, when the served lane is decided, when the turn ends and
       at the free of the holder's slot
     - ``dv/unit/bcache_turn`` (``turn_error_line``), ``make model``
       (``protocol-two-ray``, abort of the holder)
   * - F3
     - An indirection hit takes no record, so the served lane's
       indirection line is not pinned while the lane waits in the brick
       cache. Its eviction sends the lane round the indirection cache
       again and can move the hold off the brick set, which the round of
       the bound did not count
     - Medium
     - The bound counts one more MSHR wait and one more way wait of the
       brick cache per lane (term C). The new indirection record is kept,
       so this happens at most once per lane. No way to pin a resident
       line is added
     - ``dv/unit/bcache_turn`` (``turn_ind_evict``, one second read of
       the line allowed in the turn)
   * - F4
     - The fill term F assumed that the memory returns read bursts in
       request order and that ``chf_mem`` serves a fill at the next free
       read entry, neither of which the text stated
     - Medium
     - The specification states the memory's order and latency that the
       bound assumes, and F counts the fills and other reads that
       ``chf_mem`` can grant ahead of a fill (interface specification,
       section 5.4)
     - ``dv/unit/bcache_turn`` (``turn_reorder``). T is checked with the
       bench memory only. With bursts returned out of order during a turn
       the case checks every result and the fairness rule and prints the
       longest turn, because the bound then depends on the memory
   * - F5
     - A turn pick that lands on a slot whose step ends in that cycle is
       dropped and made again, so the hand-over can take more than the 2
       cycles of H
     - Medium
     - H counts one dropped pick for each other slot. A slot that is
       picked and dropped twice in one hand-over needs a step that
       starts, starves and ends within it, which H does not count
     - ``dv/unit/bcache_turn`` (``turn_dropped_pick``, up to three picks
       dropped in a row in each of three hand-overs). A slot dropped twice
       in one hand-over is not driven
   * - F6
     - A full-file waiter that holds a round-robin reservation and then
       takes the turn could also have its request set and be reserved a
       second MSHR
     - Low
     - A ray that takes the turn while it holds a reservation keeps that
       one and its request stays clear. Only a ray without a reservation
       has its full-file bit turned into the request
     - ``make model`` (invariants "one reservation per ray" and "holder's
       request only without a reservation", ``protocol-two-ray``,
       ``protocol-four-ray``), ``dv/unit/bcache_turn``
       (``turn_one_reservation``)
   * - D1
     - The text held off a forced fill beat that would displace the served
       lane. ``chf_bcache_fill`` asserts that a forced beat writes in the
       cycle in which it is forced, and the cache testbench's bank model
       expects that write, so the RTL kept the old beat rule and the served
       lane could be displaced. Displaced passes are not bounded by any
       count of beats, and the assertion that a served lane on its pinned
       line is decided fires in ``turn_overfill`` and ``cache_turns``
     - High
     - A forced beat always writes at once. A cycle in which a beat waits
       while the served lane is at the brick compare stage is not counted
       as a wait, so no beat is forced in the cycle of the served lane's
       bank read, and every beat writes within three cycles of its first
       offer (design document, section 7.6)
     - ``dv/unit/bcache_turn`` (``turn_overfill``), ``cache_turns``, the
       assertions ``a_served_beat_unforced`` and ``a_served_pinned_decided``
       of ``chf_bcache``
   * - D2
     - The text kept the holder's reservation across its pass groups. The
       cache testbench's check that no reservation is kept unused past its
       group encodes the release of section 7.4, and the RTL released the
       holder's reservation like any other
     - Medium
     - The release at the end of an unused group applies to the holder.
       Its request is set again when the served lane next meets a full
       file, and the bound counts a second MSHR wait in each cache (term
       K)
     - ``dv/unit/bcache`` (check "reservation of MSHR n kept unused"),
       ``make model`` (``protocol-two-ray``, ``protocol-four-ray``)
   * - D3
     - The text ended the turn only at the holder's READY or DONE
       write-back or its slot free, while the RTL also ends it at the issue
       of the holder's next STEP or FINISH group. A FINISH group has no
       lane, and the cache testbench has no write-back to end a turn on
     - Low
     - The step ends at the first of the write-back, the issue of the next
       STEP or FINISH group and the slot free, and the turn, the starved
       flag and the displaced bit end with it
     - ``dv/unit/bcache`` (case 5, ``holder_leaves``), ``make model``
       (``protocol-two-ray``, the holder's finish issue ends its turn)
   * - D4
     - ``turn_slot`` shows the holder from the cycle after ``turn_start``,
       while the probe table said it was valid in the ``turn_start`` cycle
     - Low
     - The probe table gives ``turn_slot`` as valid from the cycle after
       ``turn_start``
     - ``dv/unit/bcache_turn`` (every case)
   * - D5
     - The text held the set in which the served lane last blocked, a block
       before the turn included, while the RTL sets the hold only at a block
       in a pass group of the turn. A holder that takes the turn from the
       way mask and is then aborted holds no set, and other rays allocate
       there before its turn ends
     - Low
     - Only a block in a pass group of the turn sets the hold. The new
       holder is woken from the way mask, and its first group sets the hold
       if it blocks again, which term C already counts
     - ``dv/unit/bcache_turn`` (``turn_hold_start``), ``dv/unit/bcache``
       (``holder_leaves``)
   * - R1
     - The holder's lane 0 finds the file full in group G0 while lane 1
       merges into live brick MSHR m0, so the ray's record names m0. The
       turn lands on the ray, and in G1 the served lane allocates m1. The
       record on m0 ends only at the last pass of G1, so the served lane's
       wait meets a record still held and takes none. m1 fills and frees
       with no waiter, another ray evicts its line, and the served lane
       repeats a whole round once per turn, which C and T do not count
     - Medium
     - Every wait of the served lane takes its record. A record of the
       holder that is not kept, from before the turn or from an earlier
       served lane, is replaced and the old MSHR's count drops (design
       document, section 7.5)
     - ``dv/unit/bcache_turn`` (``turn_prior_record``), ``make model``
       (``protocol-old-record`` must fail, ``protocol-other-lane``
       passes)
   * - R2
     - A holder finished by an error line of another lane kept its request
       and its hold until the DONE write-back, with one MSHR idle and the
       held set closed to other rays
     - Low
     - The request and the hold also end in the cycle in which the holder
       leaves the masks after a lane error, as the design already does
     - ``dv/unit/bcache_turn`` (``turn_error_line`` for the end of the
       hold, ``turn_error_request`` for the end of the request)
   * - R3
     - The holder's lanes 0 and 2 hit one brick line. Lane 0 decides the
       served lane in pass 1, lane 2 needs a third sub-bank entry and
       replays, and the kept record ends at that pass's allocation stage.
       The line can be evicted before the replay group, although a
       replaying lane must find its line again
     - Low
     - At the decision the kept records become ordinary records of the
       deciding group and end by section 7.3 of the design document
     - ``dv/unit/bcache_turn`` (``turn_same_line``, layout build only,
       because with eight ways two rows of one brick never need a third
       entry of one sub-bank)
   * - R4
     - The holder's served lane blocks on held set X, whose way w holds
       line L of filled MSHR m, pinned by ray Q. Q's lane hits L and is
       displaced by a forced beat in each group, so its record is kept
       through each group and Q is woken at once. While other fills cycle
       this can repeat without limit, m never frees, w is never given back
       and the turn exceeds T
     - Medium
     - A brick record is kept through one group with a replaying hit lane
       only, and ends at the last pass of the following group, so a waiter
       pins a filled line for at most two pass groups. U becomes
       max(2 Pa, E), which gives T 295,276 and W 76,839,620 in the full
       build (interface specification, section 5.4)
     - ``make model`` (``protocol-replay-pin`` must fail,
       ``protocol-other-lane`` passes). Not covered by a simulation
   * - V1
     - Every MSHR is free but reserved for another ray of the full-file
       mask when the holder's served lane misses, so the holder meets a
       full file and sets its request. Each reservation is allocated only by
       its ray's next pass, up to Pa later, and the MSHR then fills and
       frees before it can be reserved for the holder. The wait is about
       4,620 cycles in the full build against Ra of 3,906
     - Medium
     - Ra counts the carry of a reservation granted before the request and
       becomes F + U + 2 + 2 Pa, which gives T 323,996 and W 84,306,820 in
       the full build and T 226,140 and W 15,382,212 in the layout build
       (interface specification, section 5.4)
     - ``dv/unit/bcache_turn`` (``turn_all_reserved``, whose served lane
       must allocate within Ra of its miss). The watchdogs of
       ``dv/unit/bcache_turn`` and ``cache_turns`` are computed from the new
       Ra
   * - V2
     - The watchdog figures that the test plan gave for ``turn_overfill``
       at 120-cycle fills matched U = max(Pa, E), the U before R4
     - Low
     - The benches compute U = max(2 Pa, E) and Ra of V1, and the test
       plan gives the figures that they print
     - ``dv/unit/bcache_turn``
   * - V3
     - The memory holds AWREADY low while the result of a waiter finished
       by an error line waits to be written. Its slot is never freed, so
       the line it pins never returns to the held set and the turn passes T
     - Low
     - The memory assumptions of section 5.4 of the interface
       specification say that AWREADY and WREADY are not held low while a
       result write waits, because term E depends on it
     - Reading
   * - V4
     - A ray whose lanes miss one after another in each cache is not
       starved until a lane blocks, so its step can pass W by the part
       before the first starved cycle, while ``cache_turns`` checked every
       step against W
     - Low
     - W is counted from the first starved cycle, as section 5.4 of the
       interface specification says, and the test plan states what the
       top-level check times
     - Reading
   * - V5
     - The test plan still described ``holder_leaves`` as holding the set
       from a block made before the turn, which D5 no longer sets
     - Low
     - The case and its description follow D5
     - ``dv/unit/bcache`` (``holder_leaves``)
   * - V6
     - An indirection fill is written in the cycle after its beat arrives
       and is never held off, and a lane whose indirection lookup hits in
       the cycle of that write is left pending. The served lane can meet
       such a write on every pass while other rays' indirection fills
       return, so its turn has no bound, and the bound of section 5.4 of the
       interface specification does not count it
     - Medium
     - The served lane's pass is flagged to ``chf_bcache_fill`` at the line
       compare stage, and an indirection write that would meet its line
       read is held for one cycle, with its free, install and wake-up. A
       beat behind it waits in a one-entry skid, and the beat-ready drops
       only when a second hold meets a run of beats in the skid (design
       document, section 7.6). The bound counts one cycle for each pass of
       the holder (term Pb), which gives T 324,084 and W 84,329,700 in the
       full build (interface specification, section 5.4)
     - ``dv/unit/bcache_turn`` (``turn_ind_write``), the formal job
       ``fill`` with ``fill_cover``, the assertions
       ``a_served_read_unmet`` of ``chf_bcache`` and
       ``a_ind_held_written`` of ``chf_bcache_fill``

12 Review of the indirection write hold
=======================================

The hold of row V6 was reviewed against the requirements and the interface
specification by a reviewer who had no part in it. The reviewer worked back
to back indirection beats, holder changes in the cycle of the flag, error and
poisoned beats in the hold cycle, an abort of the holder and the dropped
beat-ready through the change, and recomputed every term of the bound for the
three builds. No hang, data corruption or wrong figure was found in the hold
itself. The step-rate measurement of the same change found the pass FIFO's
credit budget short of the step loop (row P1).

The following table gives the findings.

.. list-table::
   :header-rows: 1
   :widths: 5 45 8 20 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - X1
     - The case named as the cover of row V6 was not yet in the cache bench
       of the reviewed tree, so no simulation aimed a fill at the served
       lane's line read and the new assertions ran only where random
       traffic lined one up
     - Medium
     - The directed case returns six indirection fills one a cycle around
       the holder's line read on every pass of its turn
     - ``dv/unit/bcache_turn`` (``turn_ind_write``)
   * - X2
     - The cover of the dropped beat-ready needs a second hold within one
       run of delayed indirection beats. Two holds are at least about 76
       cycles apart, and an indirection fill is one beat with 16 MSHRs, so
       no memory latency of the suite makes such a run and no simulation
       shows the drop
     - Medium
     - The cover stays in the RTL, and the formal job reaches the drop and
       proves that no beat is lost or taken twice there
     - ``fill`` and ``fill_cover`` (``c_ready_drop``)
   * - X3
     - The README and the test plan still gave the figures of T and W from
       before the hold and still listed V6 as open
     - Low
     - Figures and the known issues follow the present bound
     - Reading
   * - X4
     - Section 5.4 justified Pb as one cycle for each pass of the holder, but
       a way given back while the holder's pass is in flight sets its wake
       flag and sends a group that the chain does not count
       (``turn_in_flight`` drives such wake-ups). The figures still hold,
       because at 200 cycles a beat is held at most once, and a held or
       skidded beat is written two cycles after it arrives, which the last
       term of F already allows
     - Low
     - The text gives that reason and the latencies that it needs, and keeps
       Pb as a margin
     - Reading
   * - P1
     - A one-pass record holds two pass FIFO credits for 15 cycles (3 in
       the scheduler and 12 in ``chf_box`` up to the selection) and one for
       4 more (3 to the push and 1 in the FIFO), 34 credit-cycles in all.
       The pool is 32 credits, so one pass a cycle needs 34 and the step
       rate cannot pass 32 / 34 = 0.941. It measures 0.933 in ``perf`` and
       0.895 in ``overlap_perf``. The token index register of
       ``chf_epoch_tables`` added the cycle of ``chf_box`` that made the
       loop 34
     - Low
     - Not fixed. A pass FIFO of at least 34 entries (40 for a two-pass
       record) removes the limit and changes R of the bound and the FIFO's
       area. A trial build with 64 entries ran 1.000 and 0.933. The target
       of 0.8 is met
     - ``make perf`` (``perf``, ``overlap_perf``), with the issue counts of
       the perf probe

13 Review of the brick drop on an atlas move
============================================

The brick tags hold the atlas slot alone, so after a write that moved
ATLAS_BASE the cache went on serving bricks read at the old base
(``atlas_move``, ``dv/unit/bcache``). The brick side now registers the base
and clears every brick valid bit in the cycle after the base changes. The
change was reviewed against the requirements, the interface specification
and the design document by a reviewer who had no part in it. The reviewer
worked fills held back for aborted rays, copy tokens and held COMMITs around
the write, pinned lines, reservations and the priority turn at idle, error
lines, refused and same-value writes, back-to-back moves, the victim
pointers, the counters, the three builds and reset. The cache side held in
every case. Each finding is a gap in the specification around the rule.

The following table gives the findings.

.. list-table::
   :header-rows: 1
   :widths: 5 45 8 20 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - STATUS.IDLE had no definition. Under a reading of "no job and no
       ray", a fill held back by the memory for an aborted ray is still
       outstanding when ATLAS_BASE is taken, and it installs the old
       brick after the drop
     - Low
     - Section 3.1 defines IDLE, which an MSHR in use, a fill or any read
       outstanding keeps clear, and says that the rule relies on it. The
       assertion ``a_atlas_flush_idle`` checks the drop against idle
     - ``atlas_move_edges``
   * - A2
     - Section 8 kept a brick error line until it was evicted or
       invalidated, so a ray after a move was predicted MEM_ERROR where the
       unit reads the slot again at the new base
     - Low
     - Section 8 drops brick error lines at a change of ATLAS_BASE and keeps
       indirection error lines
     - ``atlas_move_edges``
   * - A3
     - Rule C4, read literally, made every move a breach while an epoch
       that reaches the slots is live, and nothing said which base a ray of
       an epoch committed before the move reads
     - Low
     - Section 3.1 states that the move takes the place of invalidating
       every slot, that every later ray reads the new base and that nothing
       is read at the old one, and C4 covers writes at the present base
     - ``atlas_move``
   * - A4
     - A write that changes only the ignored bits 8:0 was a change of
       ATLAS_BASE to a model that stores them, which then predicted one
       more miss and fill per cached brick
     - Low
     - The rule names bits 31:9, and bits 8:0 read as 0
     - ``atlas_move_edges``
   * - A5
     - Section 9 gave no outcome for an ATLAS_BASE write after a COMMIT
       that took its slot, nor while a COMMIT is held
     - Low
     - Two rows give SLVERR until the copy tokens have left and a taken
       write while the COMMIT is held
     - ``atlas_move_edges``
