===========================
Brick cache protocol models
===========================

1 Design
========

The brick cache's miss, merge, fill, invalidate and wake-up protocol, and the
ray slot states that depend on it, are checked in Murphi before chf_bcache is
written. Two models are used. The message model (model/chf_cache_protocol.m)
treats every lookup, fill response, invalidate and wake-up as one atomic
message, and a message that arrives in a state that does not expect it is an
error. The pipeline model (model/chf_cache_pipeline.m) steps the lookup
pipeline one clock at a time, with only the stalls and bypasses that the
Chiffonade-RTU architecture states in sections 4.1, 4.2 and 5. Both are
explicit-state models for rumur, and each runs at the smallest size at which
requests from different rays collide on one slot, one MSHR and one way.

1.1 Message model
-----------------

Two ray slots step through free, ready, in flight, parked and done. A ready
ray issues a pass group of one pass, or of up to two passes in the two-pass
run, and each pass carries one lookup, which hits, hits an error line,
merges into a live MSHR, allocates an MSHR, waits for a way or joins
the full-file mask. A fill pins its line for the rays it wakes, and one ray
at a time owns the set for the next way given back. The pass group then
returns, and its next state is taken from the lookup result and the ray's
wake-up flag. Fills return good or with an error, in any order across
MSHRs. An invalidate of any slot can arrive at any time, so it meets lines,
live MSHRs and fills still in flight, and a new miss on the same slot can
allocate a fresh MSHR beside the poisoned one. One abort per run marks the
admitted rays aborted and wakes the parked ones. A done ray writes its result,
its slot is freed and later reused by a new ray.

Each ray holds at most one wait record, the waiter bit of one MSHR. A pass
that merges or allocates takes it when the ray holds none. A record of an
earlier group ends at the last pass of the next group, before that pass
looks up, and a pass that still misses takes a new one. A new wait that
meets a record still held is not recorded. When that record names a filled
MSHR the ray is woken at once, and when it names a live MSHR the ray parks
on it. A record of an earlier group met in this way by the first pass is
kept through the last pass (C3). A lane that hits and replays for a bank
entry or a fill beat keeps the ray's record of an earlier group through the
group and wakes the ray at once. The model places such replays only for rays
that hold a record of an earlier group.

Both picks of the design are registered, so each is a step of its own that
lands some time after the event that opened it. An MSHR that frees, or whose
reservation is released, stays free and unreserved until the full-file pick
reserves it, and no ray without a reservation allocates meanwhile. A turn
that ends leaves the owner vacant until the way-owner pick lands, and a way
given back while the owner is vacant wakes nobody. A pick names a ray that
is still in the way mask, so a pick of a ray that has left the mask is not
landed and the owner stays vacant until a later pick (C5). An owner whose
pass group finds the MSHR file full keeps its turn and waits in the
full-file mask, flagged for the next open MSHR.

Three races of one cycle are single rules, because they are decided by the
state of the cycle and not by an order of two steps. The hold is let go in
the cycle in which the owner's turn can end (C2), so another ray's miss in
the cycle of the owner's turn-ending return or slot free sees no owner. That
is the order of the turn end before the miss, so the rule is enabled only
with ``HOLD_RELEASED_AT_TURN_END`` false. The miss then sees the hold of the
start of the cycle and, because no turn runs at the end of the cycle, claims
the set with a way free. A pick that lands in the cycle in which the picked
ray issues arms the turn for that group (C6), and a block of that group names
the set. With ``PICK_ARMS_AT_ISSUE`` false the group is left unarmed. A pass
of a ray that already holds a reservation does not set the full-file flag
(design review, O1). A flagged owner's pass that finds the file full in the
cycle of its grant therefore leaves the flag clear, which is the order of
the pass before the grant, and the rule is enabled only with
``RESERVED_PASS_SETS_FLAG`` true, where that pass sets the flag again.

A ray that holds a reservation allocates its reserved MSHR in every pass, a
pass of a group issued before the grant included, so it never finds the file
full, never joins the full-file mask or sets the owner's flag again and
holds at most one reservation. With ``UNSERVED_LANE_KEEPS_TURN`` true, an
owner's group with a lane of the owned set left unserved keeps the turn
(design review, O7). With one set and one lane per pass the only such lane
is a hit that replays. The one-way run with the option explored the same
498,432 states as without it and missed the cover "owner keeps its turn on a
replayed hit", because an owner with one pass per group never holds a record
of an earlier group. O7 is therefore not checked, and a run with the option
fails on that cover.

1.2 Pipeline model
------------------

A pass group of up to two lanes goes through four stages, one per cycle: tag
and MSHR compare, allocation, bank read and return. The compare result is
registered, the allocation stage takes at most one MSHR per cycle and compares
each miss against the previous cycle's allocation, and the bank stage reads
row 0 of the line that the compare hit. Row r of the line in way w sits in
sub-bank (w + r) mod 2, the mapping of the design in set 0, so a lane reads
the sub-bank of its own way. A fill is two beats, one per row, which arrive
on R at any cycle after the request into a two-entry fill FIFO. The FIFO
head writes its row when no lane at the bank stage reads that sub-bank, and
takes the cycle after waiting one cycle, displacing those lanes. Beat 0
therefore meets lanes on the line that its way held before, and beat 1
lanes on the line of the other way. The last beat sets the tag valid, frees
the MSHR and drives that cycle's wake-up vector. The return computes the
ray's next state from the pass group, the wake-up vector and the flag
together. A pick register names a ray of the full-file mask as it was at the
start of the previous cycle. A reservation is made from it when the named ray
is still in the mask and an MSHR was free and unreserved at the start of the
cycle, so an MSHR freed or released in one cycle is reserved one or two
cycles later, and no ray without a reservation allocates while the mask
holds a ray.

2 Size and omissions
====================

The sizes below are the smallest at which the collisions occur. Three slots
over two ways force evictions while two MSHRs are live, and two lanes per pass
are needed for a second primary miss in one cycle and for a full file with two
rays. With one way, two slots are enough to exhaust the set.

.. list-table::
   :header-rows: 1
   :widths: 26 12 10 10 10 10 22

   * - Model
     - Ray slots
     - Slots
     - MSHRs
     - Ways
     - Lanes
     - Other
   * - chf_cache_protocol
     - 2
     - 3
     - 2
     - 2
     - 1
     - one abort
   * - chf_cache_protocol, one way
     - 2
     - 2
     - 2
     - 1
     - 1
     - one abort
   * - chf_cache_protocol, earlier turn rule
     - 2
     - 2
     - 2
     - 1
     - 1
     - one abort, exact pointers
   * - chf_cache_protocol, held hold
     - 2
     - 2
     - 2
     - 1
     - 1
     - one abort, hold of the cycle start
   * - chf_cache_protocol, old flag
     - 2
     - 2
     - 2
     - 1
     - 1
     - one abort, flag set beside a grant
   * - chf_cache_protocol, two passes
     - 2
     - 2
     - 2
     - 2
     - 2
     - no error fill, abort or drain check
   * - chf_cache_protocol, released record
     - 2
     - 2
     - 2
     - 2
     - 2
     - as two passes, met record released
   * - chf_cache_pipeline
     - 2
     - 3
     - 2
     - 2
     - 2
     - 2 beats and rows, FIFO 2, wait 1

The one-way run of the message model is generated from the same file. It is
the only size at which a primary miss finds every way of its set held by a
live MSHR, which the full design reaches with 16 MSHRs over 8 ways. The run
with the earlier turn rule is generated from the one-way run. It sets
``OWNER_KEEPS_TURN`` to false, so that an owner's turn ends when its pass
group finds the file full, and ``EXACT_ROUND_ROBIN`` to true. It must fail
the bounded wait of a way waiter (section 6.6) and nothing else. The run
with the held hold is also generated from the one-way run, with
``HOLD_RELEASED_AT_TURN_END`` false, and must fail the invariant "parked ray
has a waker" (section 6.9). The run with the old flag is generated from the
one-way run with ``RESERVED_PASS_SETS_FLAG`` and ``FLAGGED_OWNER_WOKEN``
true and must fail the assertion "way owner reserved twice" (section
6.12). The one-way run was also run once with ``PICK_ARMS_AT_ISSUE`` false
and found no error (504,704 states, 115 s), because the slot free still
ends the turn. That run is not part of ``make model``.

The two-pass run sets ``LANE_COUNT`` to 2, so that a record can be met
before the last pass of a group. It has two slots and leaves out error fills
(``ERROR_FILLS``), the abort (``ABORT_ONCE``) and the drain check
(``DRAIN_CHECK``), so traffic never stops and only the invariants,
assertions and covers are checked. With the abort, error fills and drain
check it passed 2.0 million states in 290 s without finishing, and 2.4
million with one way. With the drain check alone it finished the search at
1.37 million states and was cut off in the liveness check. The run with the released record is generated from it with
``KEEP_MET_RECORD`` false and must fail the invariant "parked ray has a
waker" (section 6.10).

The message model leaves out the following:

- Pipeline timing. Every lookup, fill and invalidate is atomic.
- Fill beats and the fill FIFO. A fill is one response.
- Lanes. A pass group carries one lookup per pass, and two passes only in
  the two-pass run.
- Epochs. Any slot can be invalidated at any time, which is stronger than
  recycling a slot only after its last epoch retires.
- Indirection lines and MSHRs and the range invalidate, which use the same
  MSHR mechanism.
- More than one set and more than one job.
- The round-robin pointers of the full-file pick and of the way owner pick.
  With two ray slots a pick passes over the ray picked last while the other
  ray waits, which is the pointer's order. The last pick is forgotten once
  no other ray waited beside it, and every pick is then allowed, which
  saves states and allows every order the pointer allows. The run with the
  earlier turn rule keeps the last pick at all times, so its counterexample
  holds for the design.
- The cycle of each registered pick. A pick lands at any later step, so the
  model allows longer delays than the one or two cycles of the design, which
  the pipeline model checks for the full-file pick. The retry of a stale
  pick in the next cycle (C5) is therefore a retry at any later step.
- The indirection cache and its records. With one cache a record is met
  only by a wait of the first pass, and a ray holds a live record at an
  issue only after a reservation or a way given back woke it. The two-pass
  run has two ways and cannot exhaust its set, so there the record is met
  only after a full-file reservation, and the way owner is checked with one
  pass per group. Other replays of rule 10 are not stepped.
- Races of two events in one cycle other than the three of section 1.1.
  Every other step is atomic, so the model checks both orders of each pair
  of events. The hold release of C2 is checked against a miss of another
  ray, but the owner's own block on another set and the move of the hold to
  that set are not, because the model has one set.
- The wake-up of a flagged owner by a way given back while it waits on a
  full file, except in the run with the old flag (``FLAGGED_OWNER_WOKEN``).
  The design still wakes it, and its early pass finds the file full again
  and leaves the flag set. With the wake-up the one-way run fails the
  bounded wait (section 6.13).
- The wake-up of the whole way mask by a way given back while no ray owns
  and no pick is pending. In the model a pick is pending whenever a ray
  waits for a way and nobody owns, so a way given back then wakes nobody,
  which is the harder case for the liveness checks.
- The turn end of a pass group with lanes on other sets or in the
  indirection cache (design review, G2, O2 and O7). The model has one set
  and one cache, so every lane of the owner is on the owned set, and the way
  owner runs only in the one-pass runs. An owner's group therefore never
  waits on an indirection line or replays behind an allocation for a line of
  another set while its lane of the owned set is pending, which is the case
  of O7. Every allocation is in the owned set, so a reservation never serves
  the owner's indirection line (O2), and the pin of that line is not
  modelled.

The pipeline model leaves out the following:

- Invalidates, copy tokens, poisoned MSHRs, error fills and abort, which the
  message model covers. A new-epoch ray issues only after the last copy
  token has passed chf_bcache, so no lookup of a recycled slot can sit in the
  compare stage right behind its token.
- The stages between issue and compare and between bank read and return. The
  loop is four cycles instead of about sixty.
- More than one set, and with it the reads of other sets at the bank stage
  that made fill beats meet bank traffic when no modelled pass was there
  (``REMOTE_READS``, section 4). Beats still yield to the lanes of the
  model.
- Set exhaustion, which two ways and two MSHRs cannot reach.
- The round-robin pointer of the full-file pick. The pick register can name
  any ray of the mask.
- Pinned lines, the way mask and the way owner (rules 4, 23, 25, 26 and 27). The
  pipeline model still frees an MSHR at its last beat. Its two ways and two
  MSHRs cannot exhaust a set, so only the message model checks the pins and
  the owner, and the release of a pin at the allocation stage is argued in
  the architecture, section 7.3, instead of being stepped cycle by cycle.
- The third entry of a sub-bank (rule 10). With two lanes a pass needs at
  most two entries of a sub-bank, and a lane that replays for a third entry
  returns like a lane displaced by a fill beat.
- Lane rows other than 0, the rotation by the set and the lanes of the
  earlier model that read resident bricks of other sets. With those lanes
  kept the run took 327 s (354,547 states), past the limit of section 4, and
  with a free row for lane 0 as well it passed 820,000 states in 300 s
  without finishing. A lane of set 0 on the other way still meets the beats
  of either row.

3 Properties
============

The table lists the properties. An invariant is checked in every state, an
assertion at the point where it is written, a liveness property requires that
the named condition can be reached from every state, and a cover must be hit
at least once.

.. list-table::
   :header-rows: 1
   :widths: 14 50 18 18

   * - Class
     - Property
     - Kind
     - Models
   * - Ownership
     - At most one valid way per slot. At most one live MSHR per slot, each
       on its own way. Never a valid line and a live MSHR for one slot. The
       way of a live MSHR holds no valid tag. A filled MSHR with pins keeps
       its line valid in its own way, which no other MSHR holds.
     - Invariant
     - Both
   * - Data
     - No hit on a line filled by a read issued before the slot's invalidate,
       and no such line ever installed. A bank read returns the complete
       brick that the compare hit. A valid tag covers a complete brick.
     - Invariant, assertion
     - Both
   * - Order
     - A fill response or beat arrives only for an MSHR that is allocated,
       and each allocated MSHR owns exactly one outstanding fill. A merge or
       bypass writes only a live MSHR of its own slot. Beats queued, written
       and due add up to one fill. One pass group per stage.
     - Invariant, assertion
     - Both
   * - Wake-up
     - A parked ray holds a wait record naming a live MSHR, or is in the way
       mask or in the full-file mask. In the message model the event must
       also be one that will come, so a parked way waiter is not the owner,
       or no ray owns and a pick is pending, or it is the owner and every way
       of its set is held. A ray is reserved at most one MSHR. A ray holds
       at most one wait record, and a record
       is marked as of an earlier group or kept only while its ray is in
       flight. No MSHR is allocated without a
       reservation while a ray is in the full-file mask. In the pipeline
       model an MSHR is free and unreserved beside a full-file waiter at the
       start of at most two cycles in a row. A reservation belongs to a ray
       slot that is in use and will use or release it. Waiter, pin, way and
       full-file bits only name rays in use. A pinned ray is never parked. A
       wake-up never names a free ray slot.
     - Invariant, assertion
     - Both
   * - Bounded wait
     - From the lookup that finds no way for a ray until the lookup that
       allocates, hits, merges or ends the ray, at most one turn of each
       other ray slot begins. With two ray slots one turn of the other ray
       is allowed. A lookup that finds the file full does not end the wait.
     - Assertion
     - Message model
   * - Deadlock
     - The whole unit can drain to no ray and no MSHR in use from every
       state. Once drained there is no parked ray, no ray in flight, no
       MSHR in use or reserved, no open MSHR beside a full-file waiter and
       no way waiter without an owner, so each of these can be resolved
       from every state. No state is stuck.
     - Liveness, deadlock
     - Both
   * - Reachability
     - Each race named in sections 4.1 to 5 of the architecture happens at
       least once (for example a merge in the freeing cycle, a return meeting
       a wake-up, a fresh MSHR beside a poisoned one).
     - Cover
     - Both

The liveness checks would be met trivially if new traffic or an abort could
always rescue a stuck ray. New traffic can therefore stop at any time, after
which only replays, final passes, fills and frees run, and it resumes only
once the unit has drained. Abort is armed once per run.

4 Running and results
=====================

``make model`` at the top level calls ``make -C model``, which generates each
verifier with rumur into build/model/, compiles it with ``gcc -O2 -mcx16`` and
runs it with two threads (``THREADS``). The targets ``protocol`` (the six
message model runs) and ``pipeline`` run one model, and each run has a
target of its own (for example ``protocol-two-pass``). A run fails on any
error, deadlock, unmet liveness property or unhit cover, on a missing rumur,
and when it passes the 300 s limit. The runs with an earlier rule instead
fail unless the verifier stops on the property named in section 2.

The results below were measured with ``nice -n 10 make -C model protocol``
and ``nice -n 10 make -C model pipeline`` on an 8-thread host with rumur
2025.02.02, while other jobs loaded the host to more than twice its thread
count, so the run times are long. They include
the registered picks, the vacant owner, rule 27 with the owner's
reservation ahead of the round-robin, the kept record and conflict wake-up
of rule 26 and the races of section 1.1. With generating and compiling the
verifiers, the ``protocol`` target took 675 s and 531 s in two runs and the
``pipeline`` target about 95 s. The two-pass run took 208 s and 91 s in
those runs, which is the run nearest to the limit.

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 16 18

   * - Run
     - States
     - Rules fired
     - Run time
     - Result
   * - chf_cache_protocol
     - 602,840
     - 3,789,917
     - 174 s
     - No error
   * - chf_cache_protocol, one way
     - 498,432
     - 2,632,058
     - 81 s
     - No error
   * - chf_cache_protocol, earlier turn rule
     - 207,997
     - 986,491
     - 17 s
     - Bounded wait fails (section 6.6)
   * - chf_cache_protocol, held hold
     - 7,774
     - 29,325
     - 0 s
     - Parked ray has a waker fails (section 6.9)
   * - chf_cache_protocol, old flag
     - 93,143
     - 446,630
     - 9 s
     - Way owner reserved twice (section 6.12)
   * - chf_cache_protocol, two passes
     - 689,297
     - 3,883,230
     - 208 s
     - No error
   * - chf_cache_protocol, released record
     - 101,209
     - 451,756
     - 14 s
     - Parked ray has a waker fails (section 6.10)
   * - chf_cache_pipeline
     - 130,464
     - 444,387
     - 96 s
     - No error

Each run with an earlier rule stops at its counterexample, so its figures
are those explored until then. The two threads find each counterexample
along different traces from run to run, for example 36 and 41 steps for
the swap of section 6.6 and 21 and 38 steps for section 6.9, and the traces
of section 6 are those of one run.

Most of each other run is spent in the liveness check. The message model
checks only the drain, which implies its other liveness properties (section
3), because with each of them checked as well the two-way run was cut off
at 300 s, with the pipeline model running beside it. For the same reason the
pipeline model no longer places reads of other sets at the bank stage
(``REMOTE_READS``). With them it reached 255,474 states and was cut off at
300 s in the liveness check. The two-way message model cannot exhaust a set,
so the way owner stays idle there and its covers are met by the one-way run.
The message model was also run once with three ray slots and two slots
(1,405,826 states, 290 s, no error) before the pinned lines of
rule 23 were added. That run is not part of ``make model`` and was not
repeated.

5 Rules decided by the models
=============================

The rules below are the ones the models had to fix to run. Each holds in both
models where both contain it, and the RTL and its testbench can use them as
written. The source names the architecture section that states the rule, or
the counterexample of section 6 that forced it.

.. list-table:: Rules decided by the models
   :header-rows: 1
   :widths: 6 76 18

   * - No.
     - Rule
     - Source
   * - 1
     - A lookup is resolved in this order. A valid tag for its slot is a hit,
       and a hit on an error line ends the ray with a memory-error status.
       Otherwise a live MSHR for the slot takes the ray as a waiter, by the
       ray's wait record (a merge, rule 24). Otherwise the lookup is a primary miss. A poisoned MSHR
       never matches.
     - Section 5
   * - 2
     - A primary miss allocates a free MSHR that is not reserved. A ray whose
       pass group carries a reservation allocates exactly its reserved MSHR.
       When no MSHR can be allocated, the ray joins the full-file mask and
       parks.
     - Section 4.2, decided
   * - 3
     - The victim is any way of the set that no live or filled MSHR holds,
       valid or not, and its tag is cleared in the allocation cycle. A
       poisoned MSHR holds no way. The replacement order is free.
     - Section 5, decided
   * - 4
     - When every way of the set is held by a live or filled MSHR, or the set
       is owned by another ray (rule 25), a primary miss that could otherwise
       allocate joins the way mask, parks and allocates nothing. A poison or
       the end of a pin wakes the way owner, or the whole way mask while
       there is no owner and no pick of one is pending. A join in the cycle
       of the event is woken at once when it is the owner's or when no turn
       runs in that cycle.
     - C4, decided
   * - 5
     - The compare stage sees the tags and MSHRs as they are at the start of
       the cycle, plus the free made by that cycle's last fill beat (tag
       valid, MSHR no longer live). It does not see that cycle's allocation,
       victim tag clear or merges.
     - Section 5, decided
   * - 6
     - The allocation stage allocates from the MSHR state at the start of the
       cycle, so an MSHR that frees in a cycle can be allocated from the next
       cycle on.
     - Decided
   * - 7
     - At most one MSHR is allocated per cycle, lane 0 first. A miss whose
       slot equals the previous cycle's allocation merges into that MSHR.
       Any further primary miss in the pass replays. Its sample stays
       pending, and the ray parks only if another lane of the pass waits.
     - Section 5, decided
   * - 8
     - A merge into an MSHR whose fill ends in the same cycle sets the ray's
       bit in that cycle's wake-up vector and can also take the ray's wait
       record (rule 24), which the fill keeps as a pin. A merge into an MSHR
       poisoned in that cycle sets only the wake-up bit.
     - Section 5
   * - 9
     - A free MSHR that is not reserved is reserved for one full-file
       waiter by a registered pick. The pick is taken round-robin from the
       mask at the start of the previous cycle and is used only while the
       named ray is still in the mask, so the reservation comes one or two
       cycles after the free and a ray that joins in the freeing cycle can be
       picked. No ray without a reservation allocates while the mask holds a
       ray. The picked ray is woken.
     - C5, registered pick
   * - 10
     - Row r of the line in way w of set s is entry (s, r) of sub-bank
       (w + r + s) mod W, and each sub-bank serves two entries per cycle in
       lane order. A lane that needs a third entry replays. A fill beat writes
       its row only in a cycle in which no lane at the bank stage reads the
       sub-bank that the row sits in. A beat that has yielded for one cycle
       takes the next, and the lanes at the bank stage that read that
       sub-bank replay, whichever way and set they read.
     - Section 5, wait decided
   * - 11
     - A beat is never written into a way before every lookup that compared
       against the way's old tag has read the banks. With compare,
       allocation and bank read in consecutive stages the last such read is
       one cycle after the allocation. Each MSHR's settled flag is set two
       cycles after its allocation, and its beats are offered only once it
       is set, so this rule does not depend on rule 10. A bank read placed
       further from the compare needs a longer hold.
     - Section 5, decided
   * - 12
     - The last beat writes its row, sets the tag valid and turns the MSHR
       filled in one cycle. The rays whose wait records name it, with the
       merges of rule 8, form that cycle's wake-up vector, and the records
       stay as pins.
     - Section 5, decided
   * - 13
     - An error response installs an error line in the MSHR's way, turns the
       MSHR filled and wakes and pins its waiters like a good fill.
     - Section 5
   * - 14
     - An invalidate clears a valid tag of its slot and poisons a live MSHR
       of its slot. Poisoning releases the way, and wakes and clears
       every wait record that names the MSHR at once. An MSHR that is already poisoned is left
       as it is.
       A filled MSHR of the slot loses its pins and frees.
     - Section 5, decided
   * - 15
     - A poisoned MSHR stays allocated until its fill has fully returned on
       its read ID. It drops every beat, writes no tag and wakes nobody, and
       its free is then reserved for a full-file waiter like any other free.
       A fresh MSHR for the same slot can be allocated meanwhile.
     - C3
   * - 16
     - At a return, a pass with a waiting lane parks unless the ray's flag or
       its bit in that cycle's wake-up vector is set, in which case the ray is
       ready. A pass with a replayed lane and no waiting lane is ready. A pass
       with every lane served ends the step. The flag is cleared at every
       return.
     - Section 4.1
   * - 17
     - A wake-up bit sets the flag of a ray in flight that is not returning,
       makes a parked ray ready and is dropped for a ready or done ray. It
       never names a free ray slot, because freeing clears the slot's waiter
       bits first, and the models treat one as an error.
     - Section 4.1, decided
   * - 18
     - Issuing a pass group clears the ray's full-file bit. A replay that
       still finds the file full joins the mask again.
     - C1
   * - 19
     - A ray that holds a reservation allocates only its reserved MSHR, in
       whichever pass group its primary miss comes. The reservation is armed
       by the first pass group that reaches the cache after the grant, and
       an armed reservation that is not used is released when that group
       returns. A group already in the cache at the grant can use the
       reservation but does not release it, and if that group ends the ray,
       the slot free drops the reservation (rule 21).
     - Section 4.2, decided
   * - 20
     - A released reservation leaves its MSHR free and unreserved, and rule 9
       reserves it again for the next full-file waiter.
     - C2, registered pick
   * - 21
     - Freeing a ray slot clears its wait records, its bits in the way mask
       and in the full-file mask and its flag, drops its reservation and
       ends its turn as way owner.
     - Section 4.1
   * - 22
     - Abort makes every parked ray ready. An aborted ray's next pass ends it
       without a lookup. An aborted ray that is in flight at the abort returns
       by rule 16, so it can park, and is then woken by its fill.
     - Section 6, decided
   * - 23
     - A filled MSHR keeps its way until no wait record names it and then
       frees, and the free is reserved for a full-file waiter like any other.
       A ray's indirection record ends at the first pass of its next pass
       group, and its brick record at the last pass (rule 26), and a pass
       that still misses takes a new record. An aborted ray's final pass ends
       them too. A pinned ray is therefore never parked, and each waiter of a
       fill finds the line at its next lookup.
     - Architecture 7.3, decided
   * - 24
     - A ray holds at most one wait record per cache, the MSHR that it waits
       on or, once that MSHR has filled, pins. The record is taken by the
       first pass of a group that merges into or allocates an MSHR of that
       cache (an allocation before a merge, else the lowest-numbered merge).
       The ray's other missing lanes wait for the same wake-up and look up
       again. A fill or poison wakes every ray whose record names the MSHR,
       and a range invalidate that poisons or frees an indirection MSHR with
       records wakes and clears every indirection record. Each MSHR counts
       the records that name it, and is pinned while the count is not zero.
     - Decided
   * - 25
     - One ray at a time owns a set for a way. The first ray that joins
       the way mask while the mask is empty becomes owner, and its set is
       known. No other ray allocates in a known owner's set, so the owner
       takes the next way given back there. A turn ends when a pass group
       that the owner issued after it became owner returns without finding
       its set held or the MSHR file full (rule 27), or when the owner's
       slot is freed. The set is not held in the cycle in which the turn
       ends, so a miss there in that cycle can allocate. Nor is it held in the cycle in which the last
       pass of such a group blocks on a brick set, which then becomes the
       owner's set. The other rays of the way mask stay parked, so the
       next owner is picked round-robin over the ray slots from a mask
       that still holds every waiting ray, and is woken. A pick that names
       a ray which has just left the mask is retried in the next cycle, and
       until then the owner is vacant and a way given back wakes no ray of
       the mask. A ray picked in the cycle its pass group issues owns that
       group. Its
       set is known once it finds the set held. No other slot owns twice
       before a waiting ray owns once, so a waiting ray gets a way after
       at most one turn of every other ray slot. As owner it takes the
       first way given back in its set after it has found the set held.
     - Decided
   * - 26
     - A brick record of an earlier group stays through a pass group in
       which a lane that hit replays for a third entry or a fill beat, and
       the ray is woken at once, so it returns ready and is never parked
       with a pin. A new wait that meets a record still held is not
       recorded. The ray is woken at once to look up again when that record
       names a filled MSHR. When it names a live MSHR, the ray parks on it
       and is woken by its fill or poison, and a record met in this way by
       the first pass of a group stays through the last pass of the group.
     - Decided
   * - 27
     - An owner whose pass group finds the MSHR file full keeps its turn and
       joins the full-file mask, and its set stays held. The owner is also
       flagged, and while the flag is set the next open MSHR is reserved for
       the owner ahead of the round-robin of rule 9, whether or not the
       owner is still in the mask, and no other ray allocates a free MSHR.
       The flag clears when the owner is reserved or its turn ends. A
       reserved ray that the hold blocks releases its reservation, which
       then goes to the owner. Under the earlier rule that group ended the
       turn, and two rays can swap between the masks (section 6.6)
     - C4, G1

6 Counterexamples
=================

Each counterexample below is a failing trace against the rules of the
Chiffonade-RTU architecture, found on the way to the rules of section 5. Each is to be driven by a directed
top-level test that reproduces the trace and checks the rule that fixed it.
Rays are A and B, slots s0 to s2, MSHRs M0 and M1.

6.1 C1, reservation kept by a freed ray slot
--------------------------------------------

Message model, invariant "reservation owner can use it", 16 steps.

1. A misses s0 and allocates M1. B misses s2 and allocates M0.
2. s0 is invalidated, so M1 is poisoned and A is woken.
3. A replays s0, finds no MSHR to allocate, joins the full-file mask and
   parks.
4. The abort makes A ready. A's final aborted pass issues and returns done,
   and A is still in the full-file mask.
5. M1's dropped fill returns and M1 is reserved for A.
6. A's slot is freed. M1 stays reserved for a free slot, and no full-file
   waiter can ever get it.

Fixed by rule 18. The test aborts a job while one of its rays waits on a full
MSHR file and checks that every MSHR is allocated again afterwards.

6.2 C2, released reservation left idle
--------------------------------------

Message model, invariant "full-file waiters only while no MSHR is free", 19
steps.

1. A misses s0 and allocates M1, and s0 is invalidated, which poisons M1.
   B misses s0 and allocates M0, and s0 is invalidated again, which poisons
   M0.
2. A and B replay s0, find no MSHR and join the full-file mask.
3. M0's dropped fill returns and M0 is reserved for A.
4. The abort makes A's next pass its last, and its return releases M0.
5. M0 is free and unreserved while B waits in the mask.

At three rays and two MSHRs the model deadlocks instead. After traffic stops,
a ray is left in the full-file mask with both MSHRs free. Fixed by rule 20. The test fills every MSHR with poisoned fills, parks more rays than
MSHRs in the full-file mask, aborts the job that holds the reservations and
checks that every other waiter finishes.

6.3 C3, poisoned MSHR freed at the invalidate
---------------------------------------------

Message model, unexpected message "fill response for a free MSHR", 5 steps.

1. A misses s2 and allocates M1.
2. s2 is invalidated, and M1 is freed as well as poisoned.
3. M1's fill response arrives for a free MSHR.

When the response is accepted instead, B's miss on the same slot after the
invalidate is given M1, and the response of A's read fills B's fresh
allocation with data from before the invalidate (invariant "no stale line
installed", 8 steps). Fixed by rule 15. The test invalidates a slot while its
fill is held in memory, misses the slot again at once, then releases the old
response first and checks that the new ray reads the rewritten brick.

6.4 C4, no victim way
---------------------

Message model with one way, unexpected state "primary miss with every way held
by a live MSHR", 6 steps.

1. A misses s0 and allocates M1, which takes the only way.
2. B misses s2. M0 is free, but every way of the set is held, and the
   architecture gives no outcome.

Fixed by rule 4. The test misses nine bricks of one set with memory stalled,
so that eight fills hold every way, and checks that the ninth ray waits and
finishes once a way frees.

6.5 C5, full-file join in the freeing cycle
-------------------------------------------

Pipeline model with one MSHR, deadlock, 11 cycles. With two MSHRs the same
race fails the invariant "full-file waiters only while no MSHR is free" after
11 cycles. There the ray is woken later, by another free or by its other lane,
so only the single-MSHR case hangs.

1. Cycles 1 to 3: A issues s0, misses and allocates the MSHR.
2. Cycles 4 and 5: B issues s2 and misses. The beats for s0 arrive, and A
   parks.
3. Cycle 6: B finds the file full at the allocation stage and joins the
   full-file mask, in the cycle in which the last beat frees the MSHR and
   wakes A. The reservation is picked from the mask as it was at the start of
   the cycle, which is empty.
4. Cycles 7 to 11: B parks in the mask. A replays, hits and finishes. The
   MSHR is free and unreserved, and B is never woken.

Fixed by rule 9. The test sets the fill latency so that a full-file miss
reaches the allocation stage in the cycle of another fill's last beat, and
checks that the joining ray is reserved the freed MSHR.

6.6 C4, owner's turn ended on a full file
-----------------------------------------

Message model with one way and the earlier turn rule, assertion "way waiter
passed over by a second turn of a ray", 36 steps. The earlier RTL ended the
turn in chf_bcache_waiters without looking at a join of the full-file mask,
and rule 27 removes the fault. W is the only way of the set.

1. B misses s1 and allocates M1 on W. A misses s0, finds W held and becomes
   the set's owner.
2. s1 is invalidated, so M1 is poisoned with its read outstanding, W is
   given back and both rays are woken. B misses s1 again and is blocked by
   A's hold. A allocates M0 on W, and its turn ends with no pick landed.
3. M0's fill returns with an error and s0 is invalidated, so M0 is filled
   without pins and still holds W. A looks up s0 and finds the file full.
4. M1's dropped fill returns and M1 is reserved for A. A's group finds W
   held and joins the way mask.
5. The pick names B as owner. B's group finds the file full, because M1 is
   reserved for A, and B's turn ends when the group returns. A returns and
   releases M1.
6. M1 is reserved for B, and the pick names A as owner. A's group finds the
   file full, because M1 is reserved for B, and A's turn ends.
7. B's group finds W held and, with the way mask empty, B owns the set
   again. This is B's second turn while A waits for a way since step 4.

Steps 5 to 7 repeat for as long as W stays held. With rule 27, B keeps its
turn at step 5, M1 is reserved for it ahead of any other full-file waiter
once A releases it, and B takes W when it is given back. In the design a filled MSHR without pins frees at once, so
the test holds the ways with fills held in memory instead of M0. It holds
every way of brick set 0 in this way and every other MSHR with held fills of other sets, one of them
poisoned by an invalidate. Two rays then miss on set 0 and reach the two
masks as in steps 4 and 5, and the poisoned read is released. The test
checks that neither ray owns the set twice while the other waits, and that
both rays finish once the holders' fills are released.

6.7 Model faults found with the registered pick
-----------------------------------------------

Two faults of the pipeline model itself showed when the registered pick was
added, both as the invariant "reservation owner can use it". The RTL
already behaves as rules 19 and 21 state, and needs no new test for them.

1. A reservation granted in the cycle in which the ray's pass group issued
   was left to the ray's next group. The group in flight then found the
   file full and joined the mask again, and the next free gave the same ray
   a second reservation (34 cycles). In chf_bcache_mshr a ray that holds a
   reservation allocates it in any group, and only the arming waits for the
   next group.
2. A reservation granted in that cycle to a ray whose group then finished
   stayed with the freed slot (43 cycles). In chf_bcache_mshr the slot free
   drops the reservation.

6.8 Plan faults found again
---------------------------

The models were also run with fixes from the design review taken out again,
to show that they catch the original faults. The table gives the
change, the property that failed and the length of the trace.

.. list-table::
   :header-rows: 1
   :widths: 48 30 22

   * - Change
     - Failed property
     - Trace
   * - A merge in the freeing cycle sets a waiter bit and is not added to the
       wake-up vector (design review row R4)
     - Parked ray has a waker
     - Pipeline model, 8 cycles
   * - A return ignores a wake-up of its own cycle (design review row R4)
     - Parked ray has a waker
     - Pipeline model, 6 cycles
   * - No compare against the previous cycle's allocation (design review row R11)
     - One live MSHR per slot
     - Pipeline model, 4 cycles
   * - Freeing a ray slot keeps its waiter bits (design review row R6)
     - Waiter bits only for live rays
     - Message model, 8 steps

6.9 C2, hold of the start of the cycle
--------------------------------------

Message model with one way and ``HOLD_RELEASED_AT_TURN_END`` false,
invariant "parked ray has a waker", 21 steps. W is the only way.

1. B misses s1 and allocates M1 on W, whose fill returns with an error. The
   abort marks B, its final pass ends it, and its slot is freed and taken by
   a new ray B.
2. A misses s0 and finds W held by M1. The way mask is empty, so A becomes
   the set's owner and parks.
3. M1's pin ends, W is given back and A is woken. A's next group allocates M0
   on W. Then s0 is invalidated, so M0 is poisoned, W is free and A is woken.
4. In one cycle A's group returns, which ends A's turn, and B misses s0. B
   sees the hold of the start of the cycle, and because no turn runs at the
   end of the cycle it becomes owner of the set and parks.
5. No MSHR holds W, so no way is given back and B is never woken.

The design lets the hold go in that cycle (design review, C2), and B's miss
allocates W. dv/unit/bcache case 5 drives the shared cycle.

6.10 C3, met record released at the last pass
---------------------------------------------

Two-pass run with ``KEEP_MET_RECORD`` false, invariant "parked ray has a
waker", 18 steps, one ray A with lanes on s0 and s1.

1. A's first group allocates M1 for s1, and s1 is invalidated, which poisons
   M1 and wakes A. Its second pass allocates M0 for s0 and takes the record.
2. A replays both lanes. M1's dropped fill returns and M1 frees, and s0 is
   invalidated, which poisons M0, clears the record and wakes A. The first
   pass allocates M1 for s1 and takes the record, and the second pass
   allocates M0 again without a record, because the ray holds one.
3. A replays both lanes. The first pass merges into M1, which still holds
   the record of the earlier group, so the ray parks on it. M0's fill
   returns, and the last pass hits s0 and ends the record on M1.
4. A returns parked, with no record and in neither mask, and M1's fill wakes
   nobody.

The design keeps a record met by the first pass through the last pass
(rule 26), and dv/unit/bcache case 6 drives the kept record.

6.11 Model faults found with the two-pass groups
------------------------------------------------

Two faults of the message model itself showed when groups of two passes
were added, and the model was changed as follows.

1. A lane that hit and replayed still counted as waiting for a way, so the
   bounded-wait assertion failed when the next owner's turn began while the
   ray was ready to look up its pinned line again (28 steps). A replayed
   hit now ends the wait like a hit.
2. A ray ended by an error line in its second pass, after its first pass
   had joined the way mask, stopped its wait while it was still in the mask
   (8 steps). Such a ray now stays in the mask until its slot is freed, as
   in the design, and is no longer counted by the bounded wait.

6.12 O1, flag set again beside the owner's grant
------------------------------------------------

Message model with one way and ``RESERVED_PASS_SETS_FLAG`` true, assertion
"way owner reserved twice", 30 steps. W is the only way.

1. A misses s0 and allocates M0 on W. B misses s1, finds W held and becomes
   the set's owner.
2. s0 is invalidated, so M0 is poisoned with its read outstanding and W is
   given back. A is held by B's hold and joins the way mask, and B
   allocates M1 on W, which ends B's turn.
3. A is picked as owner. Its group finds the file full, because M0 and M1
   are in use, so A keeps its turn and is flagged.
4. M0's dropped fill returns and M0 frees, and its registered pick for A
   has not landed yet. s1 is invalidated, M1 is poisoned and W is given back,
   which wakes A, and A issues an early pass.
5. M1's dropped fill returns. In one cycle M1 is reserved for A, which
   clears the flag, and A's pass finds the file full and sets the flag
   again.
6. M0 is reserved for A as well, and A holds two reservations.

The design gives no rule for this case (design review, O1), and
chf_bcache_mshr asserts that a ray holds at most one reservation. With the
rule that a pass of a reserved ray does not set the flag, the model finds no
error. The test drives the flagged owner's early pass to the allocation
stage in the cycle in which its reservation is granted and checks that the
owner holds one reservation and allocates it.

6.13 Way waiter passed while it is in flight
--------------------------------------------

One-way message model with ``FLAGGED_OWNER_WOKEN`` true, assertion "way
waiter passed over by a second turn of a ray", 67 steps. W is the only way.
The way-mask bound of the architecture (section 7.3) holds for a ray that
stays in the way mask, and this trace breaks only the stricter bound of the
model, which counts from the lookup that found no way.

1. A's filled MSHR M0 keeps W without pins after s0 is invalidated. B misses
   s1, finds W held and owns the set, and A's next lookup joins the way mask.
2. M0 frees and B allocates on W, which ends its turn. A is picked, finds
   the file full and is flagged. A way given back wakes the flagged A, its
   early pass is reserved M0 and allocates it on W, and A's turn ends. B
   finds W held and joins the way mask.
3. M0's fill returns with an error while A's group is in flight, and s0 is
   invalidated. A's next lookup finds W held by M0 and joins the way mask,
   but the fill's wake-up makes it ready at its return, and it issues
   again, which takes it out of the mask.
4. M0 frees. B is picked and allocates on W, a first turn of B while A
   waits. M0 fills again for B and s1 is invalidated.
5. B's next lookup finds W held. The way mask is empty, because A is in
   flight, so B becomes owner without a pick, a second turn of B while A
   waits.

Step 1 and step 3 rely on a filled MSHR that keeps its way after its
invalidate, which the design frees at once (rule 14), and step 5 needs B's
fill and two of its groups inside one group of A. The case therefore shows
that a ray woken while in the way mask can be passed by a ray that joins the
empty mask, and not that the design's bound fails. The wake-up stays off in
the runs that must pass.
