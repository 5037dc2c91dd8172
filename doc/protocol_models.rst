===========================
Brick cache protocol models
===========================

1 Design
========

The brick cache's miss, merge, fill, invalidate and wake-up protocol, the
priority turn and the ray slot states that depend on them are checked in
Murphi. Two models are used. The message model (model/chf_cache_protocol.m)
treats every lookup, fill response, invalidate, pick and wake-up as one
atomic message, and a message that arrives in a state that does not expect
it is an error. The pipeline model (model/chf_cache_pipeline.m) steps the
lookup pipeline one clock at a time, with only the stalls and bypasses that
the Chiffonade-RTU design states in sections 4 and 7. Both are
explicit-state models for rumur, and each runs at the smallest size at which
requests from different rays collide on one slot, one MSHR and one way.

1.1 Message model
-----------------

Four ray slots share two MSHRs and two sets of one way each. Brick slots 0
and 2 fall in set 0 and slot 1 in set 1, so a miss can find its only way
held by another slot's MSHR, and a second set is there for the hold to move
to and for rays that the hold does not block. A step has one candidate, so
the holder's served lane is its only lane. A ready ray issues its step or a
replay and looks up its slot in one step. The lookup hits, hits an error
line, merges into a live MSHR, allocates an MSHR, blocks on its set or finds
the file full. A ray whose lookup waits is then in flight until its return,
which parks it unless a wake-up arrived meanwhile. A ray that hits and is
neither starved nor the holder returns in the same step, because nothing in
the cache refers to it in flight. Fills return good or with an error, in any
order across MSHRs. An invalidate of any slot can arrive at any time, so it
meets lines, live MSHRs and fills still in flight, and a new miss on the
same slot can allocate a fresh MSHR beside the poisoned one. One abort per
run marks the admitted rays aborted and wakes the parked ones, and each of
them then issues a finish pass. A ray that finishes by an error line or a
finish pass frees its slot, and a new ray takes it.

Traffic can stop in any state. After the stop no ray is admitted and no new
step is issued, invalidates and the abort are no longer sent, and the rays
finish the steps in hand. A ray whose step is done leaves its slot. Traffic
resumes once no ray and no MSHR is in use. A run can also limit the steps
that each ray slot starts (``STEP_LIMIT``), counted across the rays that
take the slot. A slot that has used its steps is not admitted again, and
its ray leaves once its last step is done.

The starved flag, the turn, the holder's request, the hold and the kept
records follow the design document, section 7.5. A way given back in the
held set wakes only the holder, and one given back elsewhere wakes the way
mask. A group that carries a reservation and does not use it releases it,
the holder's included, and the holder's request is set again at its next
full-file lookup. The request is a level, so any free MSHR that is not
reserved can be reserved for it. The holder's FINISH issue ends its step and
its turn. A filled MSHR frees in the step in which its last pin ends. The full-file pick and
the turn pick are steps of their own, which land at any later step. The
full-file pick may name any waiter, which allows more orders than the
round-robin pointer, so a ray can be starved by it and must then be served
by the turn. The turn pick may name any starved ray that no other starved
ray has seen take a turn since its own flag was set, which every order of
the design's slot pointer meets.

Every wait of the holder's served lane takes its record. A record of the
holder that is not kept, because it was taken before the turn, is replaced,
or otherwise ends after the holder's next lookup. When the served lane is
decided its kept record becomes an ordinary record and ends at the ray's
next lookup.

Two parts of a ray's other lanes can be added to a run. With
``OTHER_LANE``, a second lane of a group whose lookup found the file full or
blocked merges into a live MSHR of another slot and takes the ray's record,
so a ray can take the turn while it holds a record that is not its served
lane's. With ``HIT_REPLAY``, a lane of a ray other than the holder can hit
and replay, as for a third sub-bank entry or a fill beat. Its record then
stays through the group if it pins the line and was not kept through the
group before, and the ray is woken at once.

Six parts of the rule are taken out, one at a time, in runs that must
fail: the flag kept through issues (``FLAG_KEPT_IN_FLIGHT``), the hold on
the holder's set (``HOLD_KEPT``), without which the holder waits in the way
mask like any other ray, the holder's request ahead of the round-robin
(``PRIORITY_RESERVATION``), the request as a level (``REQUEST_LEVEL``),
without which an MSHR that was already free when the request rose is never
reserved for the holder, the replacement of the holder's record by its
served lane's wait (``RECORD_REPLACED``), and the limit of one replay group
on a kept pin (``REPLAY_KEEP_ONCE``). The run without the hold has five
slots, so that a third brick of set 0 lets another ray take the way
again. The request taken on its edge is also run with the drain check,
one step per ray slot and without the invariant that names the missed MSHR
(``MISSED_CHECK``), so that only the drain check can stop it.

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

The following table gives the runs of ``make model``. The four-ray run is
the size at which two sets, two MSHRs and four rays meet. It is searched to
the end on one thread with the drain check and the covers, which fits inside
the limit of section 4 only with one step per ray slot and without the abort
and the invalidate. The two-ray run keeps every event and is searched to the
end without the drain check. The runs with a part of the rule taken out use
two rays, which is enough for each fault, and stop at their counterexample.

.. list-table::
   :header-rows: 1
   :widths: 30 10 10 10 12 28

   * - Run
     - Rays
     - MSHRs
     - Slots
     - Sets x ways
     - Other
   * - chf_cache_protocol, four rays
     - 4
     - 2
     - 3
     - 2 x 1
     - error fills, one step per ray slot, no invalidate, no abort, drain
       check
   * - chf_cache_protocol, two rays
     - 2
     - 2
     - 3
     - 2 x 1
     - error fills, one abort, no drain check
   * - chf_cache_protocol, old flag
     - 2
     - 2
     - 3
     - 2 x 1
     - flag cleared at every issue
   * - chf_cache_protocol, loose hold
     - 2
     - 2
     - 5
     - 2 x 1
     - no hold, holder in the way mask, no invalidate, no abort
   * - chf_cache_protocol, no priority
     - 2
     - 2
     - 3
     - 2 x 1
     - holder waits in the round-robin
   * - chf_cache_protocol, edge request
     - 2
     - 2
     - 3
     - 2 x 1
     - holder's request taken on its rising edge
   * - chf_cache_protocol, other lane
     - 2
     - 2
     - 3
     - 2 x 1
     - error fills, one abort, second lane and hit replays, no drain check
   * - chf_cache_protocol, old record
     - 2
     - 2
     - 3
     - 2 x 1
     - second lane, served lane's wait not recorded beside an old record
   * - chf_cache_protocol, replay pin
     - 2
     - 2
     - 3
     - 2 x 1
     - hit replays, pin kept through every replay group
   * - chf_cache_protocol, edge drain
     - 2
     - 2
     - 3
     - 2 x 1
     - holder's request taken on its rising edge, one step per ray slot,
       drain check, no missed-MSHR invariant, no deadlock detection
   * - chf_cache_pipeline
     - 2
     - 2
     - 3
     - 1 x 2
     - 2 beats and rows, FIFO 2, wait 1

The message model leaves out the following:

- Pipeline timing. Every lookup, fill and invalidate is atomic, and a step's
  issue and lookup are one step.
- Fill beats, the fill FIFO and the bank stage, and with them the fill beats
  that can displace a lane, the displaced bit and the uncounted wait of a
  beat in the cycle before the served lane's bank read.
- Lanes. A step has one candidate and a group one pass, so the holder's
  other lanes, the served lane's choice and the holder's two records in one
  step are not checked. The second lane and the hit replays of section 1.1
  stand in for a ray's other lanes only in the runs that add them. A second
  lane merges only beside a full file or a block and is never looked up
  again, and a hit replay is never the served lane's, so the holder's lane
  that replays after a decision (design review row R3) is not stepped. No
  other lane of the holder meets an error line, so the end of its request
  and hold at the error exit (row R2) is not stepped either.
- The indirection cache. The records, the hold and the reservation are
  checked in one cache, so the kept indirection record of the design
  document (section 7.5) and the single allocation shared by the two
  caches, and the starved flag that the loser of it sets, are not stepped.
- Epochs. Any slot can be invalidated at any time, which is stronger than
  recycling a slot only after its last epoch retires.
- The removal of every brick line at a change of ATLAS_BASE. The register
  takes the write only while no MSHR is in use and no lookup is in flight,
  so the removal never meets a message of the protocol.
- More than one job, and records that outlast an error finish, because with
  one lane a group cannot both take a record and meet an error line.
- The order of the two round-robin pointers, which the model replaces by
  freer picks (section 1.1).
- The release of an unused reservation at the group's return. It is
  released at the lookup, which only allows more orders. The holder's
  request is therefore set again only by a later lookup, as in the design.
- In the four-ray run, a second step of a ray slot and a new ray in a slot
  freed by an error line. No slot can therefore take the turn twice there,
  and the bound of one turn of each other slot over a starved ray is only
  checked at two rays. The invalidate, poisoned MSHRs and the abort are
  also checked only at two rays. The four-ray searches that were tried
  and did not finish are listed in section 4.
- The drain check in the two-ray and other-lane runs. rumur proves a
  liveness property after the last state is found by expanding every state
  that has not yet met it again, until no more is learnt, and at two rays
  with every event this does not fit inside the limit. An earlier two-ray
  run with the drain check passed 2.4 million states in 300 s without
  finishing.
- Unfair orders in the drain. The drain check requires that some order of
  the messages empties the unit from every state after the stop, so a ray
  that only a repeated order of the picks keeps waiting is not found by it.
- Three rays. A three-ray run without error fills, abort and drain check
  passed 820,000 states in 150 s without finishing.

The pipeline model leaves out the following:

- The priority turn. The uncounted beat wait before the served lane's bank
  read, the holder's request ahead of the registered pick and the starved
  flag, which
  the rule reads at the bank and allocation stages in cycles after they are
  written, are not stepped cycle by cycle.
- Invalidates, copy tokens, poisoned MSHRs, error fills and abort, which the
  message model covers. A new-epoch ray issues only after the last copy
  token has passed chf_bcache, so no lookup of a recycled slot can sit in the
  compare stage right behind its token.
- The stages between issue and compare and between bank read and return. The
  loop is four cycles instead of about a hundred.
- More than one set, and with it the reads of other sets at the bank stage
  that made fill beats meet bank traffic when no modelled pass was there
  (``REMOTE_READS``). Beats still yield to the lanes of the model.
- Set exhaustion, which two ways and two MSHRs cannot reach.
- The round-robin pointer of the full-file pick. The pick register can name
  any ray of the mask.
- Pinned lines and the way mask. The pipeline model still frees an MSHR at
  its last beat, so only the message model checks the pins.
- The third entry of a sub-bank. With two lanes a pass needs at most two
  entries of a sub-bank, and a lane that replays for a third entry returns
  like a lane displaced by a fill beat.
- Lane rows other than 0 and the rotation by the set.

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
     - At most one live MSHR per slot and per way. Never a valid line and a
       live MSHR for one slot. A filled MSHR with pins keeps its line valid
       in its own way, which no other MSHR holds. No ray allocates in a set
       held for another ray.
     - Invariant, assertion
     - Both
   * - Data
     - No hit on a line filled by a read issued before the slot's invalidate,
       and no such line ever installed. In the pipeline model a bank read
       returns the complete brick that the compare hit.
     - Invariant, assertion
     - Both
   * - Order
     - A fill response or beat arrives only for an MSHR that is allocated,
       and each allocated MSHR owns exactly one outstanding fill. In the
       pipeline model a merge or bypass writes only a live MSHR of its own
       slot, and one pass group is at each stage.
     - Invariant, assertion
     - Both
   * - Wake-up
     - A parked ray holds a wait record naming a live MSHR, or is in the way
       mask or the full-file mask, or is the holder with its request set or
       with its held set's way held. A ray holds at most one wait record and
       at most one reservation. A reservation belongs to a ray slot in use.
       Waiter, way, full-file and starved bits only name rays in use. A
       wake-up never names a free ray slot.
     - Invariant, assertion
     - Both
   * - Turn
     - The holder is in use and starved, and outside the way mask. Its
       request is set only while it holds no reservation, and every MSHR
       that is free and unreserved while the request is set can be
       reserved for it. No MSHR is reserved for another ray while the
       holder waits for one. A fill of an MSHR that the served lane waited
       on in the turn counts the holder as a waiter. A ray other than the
       holder issues at most two pass groups while its record pins a filled
       line. A starved ray is
       passed over by at most one turn of each other ray. The holder issues
       at most five pass groups in its turn, counted from the grant or from
       the last invalidate of a line that it waits on or pins.
     - Invariant, assertion
     - Message model
   * - Drain
     - The whole unit can drain to no ray and no MSHR in use from every
       state. In the message model this is required of every state after
       traffic stops, which the stop can enter from any state. No state is
       stuck.
     - Liveness, deadlock
     - Pipeline model, four-ray and edge-drain runs of the message model
   * - Reachability
     - Each race and each state of the turn named in the design happens at
       least once (for example the holder parked on its held set, the holder
       reserved ahead of a full-file waiter, a ray blocked by the hold).
     - Cover
     - Both, four-ray, two-ray and other-lane runs of the message model

4 Running and results
=====================

``make model`` at the top level calls ``make -C model``, which generates each
verifier with rumur into build/model/, compiles it with ``gcc -O2 -mcx16`` and
runs it with two threads (``THREADS``), except the four-ray run, which
always uses one. The targets ``protocol`` (the ten message model runs) and
``pipeline`` run one model, and each run has a target of its own (for
example ``protocol-four-ray``). A run fails on any error, deadlock, unmet
liveness property or unhit cover, on a missing rumur, and when it passes
the 300 s limit. The runs with a part of the rule taken out instead fail
unless the verifier stops on the property that their section 6 entry
names, which for the edge-drain run is the liveness property. That run is
generated with ``--deadlock-detection off``, because its hang is a state in
which no rule can fire, which the deadlock check would otherwise report
first.

The results below were measured with ``make model`` on an 8-thread host
with rumur 2025.02.02, while other jobs loaded it to between 14 and 28
runnable threads. The whole target took 16 min 35 s, of which 5 min 42 s
went to generation and compilation. The edge-drain run was changed after
that run, and its figures are from a run of its own target. Each run has
one invalidate (``INVALIDATE_LIMIT``) and at most one abort, except the
four-ray and loose-hold runs, which have neither.

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 16 18

   * - Run
     - States
     - Rules fired
     - Run time
     - Result
   * - chf_cache_protocol, four rays
     - 443,030
     - 1,933,883
     - 142 s
     - No error
   * - chf_cache_protocol, two rays
     - 760,535
     - 3,332,908
     - 78 s
     - No error
   * - chf_cache_protocol, other lane
     - 1,504,677
     - 6,805,980
     - 246 s
     - No error
   * - chf_cache_protocol, old flag
     - 156,874
     - 606,966
     - 15 s
     - Passed over twice (section 6.10)
   * - chf_cache_protocol, loose hold
     - 176,238
     - 528,576
     - 23 s
     - Pass bound exceeded (section 6.11)
   * - chf_cache_protocol, no priority
     - 15,474
     - 51,805
     - 1 s
     - Reserved past the holder (section 6.12)
   * - chf_cache_protocol, edge request
     - 1,580
     - 4,115
     - 0 s
     - Free MSHR missed by the request (section 6.13)
   * - chf_cache_protocol, old record
     - 43,784
     - 149,782
     - 4 s
     - Served lane's fill without the holder (section 6.14)
   * - chf_cache_protocol, replay pin
     - 2,403
     - 6,463
     - 1 s
     - Pin past two groups (section 6.15)
   * - chf_cache_protocol, edge drain
     - 96,149
     - 364,656
     - 15 s
     - Unit cannot drain (section 6.16)
   * - chf_cache_pipeline
     - 130,464
     - 444,387
     - 121 s
     - No error

The four-ray run found no error in the model as written, after traffic
stops or before, and hit every cover. Run on its own, it took between
116 s and 203 s with the load, and 170 s with the liveness property
required of every state instead of the drain states only. Its margin to
the 300 s limit is therefore small on a loaded host. The four-ray searches in the table below were
tried on one thread and stopped by hand, with the drain check in an earlier
form that let rays start steps after the stop. Each was still growing its
queue, so none is near the end of its search.

.. list-table::
   :header-rows: 1
   :widths: 16 48 12 12 12

   * - Steps per slot
     - Events
     - States
     - Time
     - Queued
   * - no limit
     - every event
     - 440,000
     - 40 s
     - 257,122
   * - no limit
     - no error fill, abort or invalidate
     - 900,000
     - 154 s
     - 259,050
   * - 1
     - every event
     - 440,000
     - 103 s
     - 257,853
   * - 2
     - every event
     - 440,000
     - 101 s
     - 279,817
   * - 2
     - no error fill, abort or invalidate
     - 270,000
     - 71 s
     - 121,080
   * - 1
     - invalidate, no error fill or abort
     - 870,000
     - 219 s
     - 250,967
   * - 1
     - abort, no error fill or invalidate
     - 360,000
     - 93 s
     - 135,205

Each run with a part of the rule taken out stops at its counterexample, so
its figures are those explored until then. With one thread the search is
breadth first and stops on a shortest trace (19, 33, 13, 9, 14, 9 and 16
steps for the runs of sections 6.10 to 6.16). With more threads the trace can
differ from run to run, and sections 6.10 to 6.13 give traces of earlier
two-thread runs. The message model found no fault in
the rule as written in the design document, section 7.5. Writing it showed
that a holder left in the way mask was woken by every way given back in
other sets and issued passes that could not allocate, and that a ray taking
the turn from the full-file mask could be reserved an MSHR by the
round-robin after its turn began. Both are now rules of section 7.5. The
second lane and the hit replays reproduce rows R1 and R4 of the design
review (section 11) once their fixes are taken out (sections 6.14 and
6.15), and the other-lane run passes with the rule as now written. With
the invalidates unlimited and no drain check the two-ray run passed 1.6
million states in 290 s without finishing, and with two invalidates, before
a poisoned MSHR dropped its slot in the model, 2.0 million.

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
     - When every way of the set is held by a live or filled MSHR, or
       the set is held for the holder of the turn (rule 25), a primary
       miss that could otherwise allocate blocks. The ray joins the way
       mask, parks, is starved and allocates nothing. A way given back,
       by a poison or the free of a filled MSHR, wakes the way mask,
       except in the held set, where it wakes only the holder.
     - C4, Architecture 7.3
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
     - A ray that holds a reservation allocates only its reserved MSHR,
       in whichever pass group its primary miss comes. A group that
       carried the reservation and did not use it releases it, which the
       message model does at the lookup and the design at the return.
       The holder's reservation follows the same rule, and its request
       is set again when its served lane next meets a full file. The
       slot free drops any reservation (rule 21).
     - Architecture 7.4, 7.5
   * - 20
     - A released reservation leaves its MSHR free and unreserved, and rule 9
       reserves it again for the next full-file waiter.
     - C2, registered pick
   * - 21
     - Freeing a ray slot clears its wait records, its bits in the way
       mask and in the full-file mask, its starved flag and its wake
       flag, drops its reservation and ends its turn.
     - Architecture 7.4
   * - 22
     - Abort makes every parked ray ready. An aborted ray's next pass ends it
       without a lookup. An aborted ray that is in flight at the abort returns
       by rule 16, so it can park, and is then woken by its fill.
     - Section 6, decided
   * - 23
     - A filled MSHR keeps its way until no wait record names it and
       then frees, and the free is reserved for a full-file waiter like
       any other. A ray's record ends at its next pass group whatever
       that group finds, except the holder's, which is kept until its
       served lane is decided (rule 27). A pass that still misses takes
       a new record, and a finish pass ends the ray's records.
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
     - The starved flag is set by a block or a full file of a lane of
       the step and cleared only when the step ends, at its READY or
       DONE write-back, at the issue of the ray's next STEP or FINISH
       group, or at the slot free. When no ray holds the turn it goes to
       a starved ray by a registered pick, and the new holder is woken.
       No slot takes the turn twice while a starved ray waits. The holder
       keeps the turn until its step ends or its slot is freed.
     - Architecture 7.5
   * - 26
     - A new wait that meets a record still held is not recorded. The
       ray is woken at once to look up again when that record names a
       filled MSHR. When it names a live MSHR, the ray parks on it and
       is woken by its fill or poison, and a record met in this way by
       the first pass of a group stays through the last pass of the
       group.
     - Decided
   * - 27
     - The holder's full-file lookup sets its request instead of its
       full-file bit, and a ray that takes the turn from the full-file
       mask has its bit turned into the request. A ray that takes the
       turn with a reservation keeps it and sets no request. While the
       request is set, any open MSHR is reserved for the holder ahead of
       every other waiter. The request ends at that grant, at the
       holder's FINISH issue, when the served lane is decided and when
       the turn ends. The holder's
       block holds its set, where no other ray allocates, and a way
       given back there wakes only the holder. The hold ends when the
       holder allocates there, its served lane is decided or the turn
       ends, and its end wakes the way mask. Every wait of the served
       lane takes its record and replaces a record of the holder that
       is not kept. A kept record becomes an ordinary record when the
       served lane is decided, and ends earlier only when an invalidate
       poisons or frees its MSHR.
     - Architecture 7.5, sections 6.10 to 6.14
   * - 28
     - A record that pins a line whose lane hit and replays stays through
       that group once, and the ray is woken at once. The record ends at
       the ray's next group whatever its lanes do, so a waiter pins a
       filled line for at most two groups.
     - Architecture 7.3, section 6.15

6 Counterexamples
=================

Each counterexample below is a failing trace against the rules of the
Chiffonade-RTU design, found on the way to the rules of section 5. Each is
to be driven by a directed top-level test that reproduces the trace and
checks the rule that fixed it. Rays are A, B, C and D, slots s0 to s2, MSHRs
M0 and M1. Sections 6.1 to 6.9 were found by earlier versions of the models
(one set, two ray slots and, for section 6.8, groups of two passes) and
still hold for the present rule. Sections 6.10 to 6.16 are the runs of
section 2 with a part of the priority turn taken out.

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

6.6 Model faults found with the registered pick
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

6.7 Plan faults found again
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

6.8 C3, met record released at the last pass
--------------------------------------------

Earlier two-pass run with the met record released at the last pass,
invariant "parked ray has a waker", 18 steps, one ray A with lanes on s0 and
s1.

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

6.9 Model faults found with the two-pass groups
-----------------------------------------------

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

6.10 Starved flag cleared at every issue
----------------------------------------

Two-ray run with ``FLAG_KEPT_IN_FLIGHT`` false, assertion "starved ray
passed over twice by one slot", 21 steps on the earlier model. The present
model stops on the same assertion after 24 steps, on a trace that also
passes through the abort and a finish issue.

1. B misses s1 and allocates M0. s1 is invalidated, which poisons M0 with
   its read outstanding and wakes B, and B misses s1 again and allocates M1.
2. A looks up s0 and finds the file full. It joins the full-file mask and is
   starved.
3. M1's fill returns with an error. B hits its error line and finishes,
   which frees M1, and a new ray B looks up s0, finds the file full because
   A waits on it, and is starved.
4. M1 is reserved for A. A's pass clears its flag at the issue, misses s0 and
   allocates M1, and the good fill returns.
5. The turn goes to B, which hits s0 and ends its turn with its write-back.
6. B's next step looks up s2 and finds the file full, because M0 is still
   poisoned and A pins M1. B is starved, and the turn goes to B a second time
   while A's step, begun in step 2, has not completed.

With the flag kept until the step completes, A is still starved at step 5,
so the pick at step 6 must name A. The test poisons one MSHR with its read
held in memory, parks two rays on the full file, lets one of them issue in
flight while the other takes the turn, and checks with the turn probe that
the first takes the next turn.

6.11 Holder without a hold
--------------------------

Two-ray run with five slots and ``HOLD_KEPT`` false, without invalidates
and the abort, assertion "holder issued more pass groups than its bound",
35 steps. Slots s0, s2 and s4 fall in set 0, whose only way is W0. Every
fill in the trace returns with an error, and each ray B below is a new ray
in the slot of the one before.

1. B misses s0 and allocates M1 on W0. A looks up s2, blocks and is starved.
2. M1's fill returns. The turn goes to A, whose first pass finds W0 pinned by
   B and blocks.
3. B hits its error line and finishes, which gives W0 back. The next B
   misses s4 and takes W0 with M1 before A looks up again, and A's second
   pass blocks.
4. Step 3 repeats with s0 and again with s4, and A's third and fourth passes
   block.
5. B finishes once more, A's fifth pass allocates M1 on W0, and its sixth
   finds its line.

With the hold, A's first block holds set 0, B's miss in step 3 blocks, and
A takes W0 at its second pass. The test holds both ways of a layout-build
set with fills held in memory, starves a ray on another brick of that set
and, once it has the turn, releases the fills while other rays miss further
bricks of the set.
It checks that those rays block, that the holder allocates the first way
given back, and that the turn lasts at most three pass groups of the holder
after the release.

6.12 Holder waiting in the round-robin
--------------------------------------

Two-ray run with ``PRIORITY_RESERVATION`` false, assertion "MSHR reserved
past the holder", 14 steps.

1. A misses s1 and allocates M1. B misses s0 and allocates M0.
2. M1's fill returns with an error. s0 is invalidated, which poisons M0 with
   its read outstanding and wakes B.
3. B looks up s0 and finds the file full, because M0 is poisoned and M1 is
   pinned by A. B joins the full-file mask and is starved.
4. A hits its error line and finishes, which frees M1. A new ray A looks up
   s0 and finds the file full, because B waits on it, and is starved.
5. The turn goes to B, and the round-robin reserves M1 for A.

With the rule, B's bit in the full-file mask becomes its request when the
turn lands, and M1 is reserved for B. The test fills every MSHR with held or
poisoned fills, parks two rays in the full-file mask, lets one of them take
the turn and checks that the next freed MSHR goes to the holder.

6.13 Holder's request taken on its edge
---------------------------------------

Two-ray run with ``REQUEST_LEVEL`` false, invariant "free MSHR reaches the
holder's request", 10 steps.

1. B misses s1 and allocates M0. s1 is invalidated, which poisons M0 with
   its read outstanding and wakes B.
2. A misses s0 and allocates M1.
3. B looks up s1 and finds the file full, joins the full-file mask and is
   starved.
4. M0's dropped fill returns with an error, and M0 is free and not yet
   reserved.
5. The turn goes to B, and its full-file bit becomes its request. A request
   taken on its rising edge waits for an MSHR that frees later, so M0 is
   never reserved for B, and no other ray may allocate it while the request
   is set.

With the request as a level, M0 is reserved for B in the next step. In the
formal build, with two MSHRs, the same order hangs the unit. The turn case
``turn_one_reservation`` frees MSHRs from 0 to 9 cycles before the
holder's issue, which includes a free in the cycle in which the request is
set.

6.14 Served lane's wait beside an old record
--------------------------------------------

Two-ray run with ``OTHER_LANE`` true and ``RECORD_REPLACED`` false,
assertion "served lane's fill without the holder as a waiter", 14 steps.

1. B misses s0 and allocates M1. A misses s1 and allocates M0. s0 is
   invalidated, which poisons M1 with its read outstanding and wakes B.
2. B looks up s0 and finds the file full. It joins the full-file mask and
   is starved, and its second lane merges into M0, so B's record names M0.
3. M1's dropped fill returns and M1 is reserved for B. The turn lands on B,
   which keeps that reservation.
4. B's served lane allocates M1 for s0. The wait meets the record on M0,
   which is still held, so it takes none, and B parks on M0.
5. M1's fill returns with no waiter, so M1 frees at once and its line can
   be evicted before B looks up s0 again.

With the rule, the served lane's wait in step 4 replaces the record on M0,
and M1's fill wakes B with its line pinned. The test parks a starved ray on
a full file with a second lane merged into another ray's live MSHR, gives
it the turn and a reservation, and checks that its served lane's fill is
counted for it and that no other ray evicts the line before its next pass.

6.15 Pin kept through every replay group
----------------------------------------

Two-ray run with ``HIT_REPLAY`` true and ``REPLAY_KEEP_ONCE`` false,
assertion "filled line pinned past two groups of its waiter", 9 steps.

1. B misses s0 and allocates M0, and M0's fill returns and wakes B.
2. B's lane hits s0 and replays, so its record stays and B is woken at
   once. This repeats in B's second group.
3. B's third group issues while its record still pins the line.

Each repetition keeps the way of set 0 from being given back, so a holder
blocked on that set would wait without a bound. With the rule the record
ends at B's second group. The test holds a line for the holder's held set
through a ray whose hit lane is displaced by a forced fill beat in every
group, and checks that the way is given back to the holder within two
groups of that ray.

6.16 Holder's request taken on its edge, found by the drain
-----------------------------------------------------------

Two-ray run with one step per ray slot, ``REQUEST_LEVEL`` false, the drain
check, ``MISSED_CHECK`` false and no deadlock detection, liveness property
"unit drains", 16 steps to the state that cannot drain.

1. B misses s0 and allocates M1. s0 is invalidated, which poisons M1 with
   its read outstanding and wakes B, and B misses s0 again and allocates
   M0.
2. A looks up s2 and finds the file full, because M1 is poisoned and M0 is
   live. A joins the full-file mask and is starved.
3. M1's dropped fill returns and M1 frees. M0's fill returns with an error
   and wakes B. Neither MSHR is reserved for A yet.
4. B hits its error line and finishes, which frees M0. B's slot has used
   its step and is not admitted again.
5. The turn goes to A, and its full-file bit becomes its request. The
   request rises with both MSHRs already free, so both are missed.
6. A looks up s2 again. No ray may allocate while the request is set, so A
   finds the file full and parks.
7. Traffic stops. Both MSHRs stay free and missed, and A is never woken.

With the request as a level, M1 is reserved for A at step 5. With the
invariant of section 6.13 in the run, the same order stops at the turn
pick, and with deadlock detection the state after the stop is reported as
a deadlock. The test is that of section 6.13.
