===========================
Chiffonade-RTU design
===========================

1 Design
========

The unit is a single clock domain with one step pipeline shared by every ray.
``chf_rayq`` issues one record per cycle: a step of a ray, a replay of the
samples still pending from a ray's last pass group, a commit copy token, or a
finish record for a ray that ends without sampling. The record passes the box
stage, the pass FIFO, the transform, the brick cache, the trilinear samplers,
the fold and the cone update, and returns to ``chf_rayq`` as a write-back.
Nothing after the pass FIFO stalls. A lane that cannot be served is marked
pending and replayed later, so every stage after the FIFO has one fixed
latency.

The block diagram below gives the units and the main data flow.

::

  AXI4-Lite -> chf_regs -> chf_epoch -> parameters, slot tables, tokens
                  ^ irq         ^ reference counts
  AXI4 <-> chf_mem <-> chf_rayq -> chf_box -> FIFO -> chf_xform -> chf_bcache
              ^             ^  ^                                      |
              |             |  +--- wake-ups <------------------------+
              |             +------ write-back <- chf_cone <- chf_fold <- chf_trilin
              +---- results and job status <- chf_result <- finished rays

2 Conventions
=============

Each unit is a directory under ``rtl/`` and takes the configuration struct
``chf_pkg::chf_cfg_t`` as its ``CFG`` parameter. Record types between units
are defined in ``chf_pkg``. A record travels as a valid bit and a packed
struct. Valid bits are reset and payloads are not, so a payload is
meaningful only while its valid bit is set.

Every datapath stage declares its latency as a localparam. A unit that joins
two operands delays the earlier one by the difference, and an elaboration
check compares the two latencies. Side-band fields travel in the ``side_t``
struct through ``chf_delay`` lines sized from those localparams. Every RAM
wrapper has a read latency of ``RAM_READ_LATENCY`` (2) cycles.

The N-way minimum is ``chf_min_tree``, the pipelined tree fold of the Clash
delay-typed signal library (*Clash.Explicit.Signal.Delayed*, section
"Delay-annotated synchronous signals"): one register per level, latency
ceil(log2 N), and an odd operand passed straight up a level.

3 Step pipeline records
=======================

3.1 Record kinds
----------------

The following table gives the record kinds (``pass_kind_e``).

========== ================================================================
Kind       Meaning
========== ================================================================
STEP       A new step of a ray at its current t
REPLAY     The candidates in ``side.group_mask`` that are still pending
TOKEN      Copy token ``side.token_index`` for epoch slot ``side.epoch``
FINISH     A ray that ends without sampling, with ``side.finish_status``
========== ================================================================

``side.first_step`` is set while the ray has completed no step.
``side.t`` and ``side.tmax`` are the ray's current t and its tmax.

3.2 Issue and credits
---------------------

``chf_rayq`` drives ``issue_valid_o`` and ``issue_o`` for at most one record
per cycle. Every record reserves two pass FIFO credits at issue, and
``chf_box`` returns exactly two for it: one when its first pass is popped and
one either when its second pass is popped or, for a record that builds only
one pass, when the pass builder finds that out. ``credit_o`` is the number
returned in that cycle (0 to 2). The scheduler starts with
``CFG.pass_fifo_depth`` credits and issues only while it holds at least two.

3.3 Passes
----------

For STEP the box stage computes the bound of every existing candidate and
selects those within their margin (``group_mask``). The two smallest bounds
of the others are the box floors (``floor`` and ``floor_second``), formed by
a ``chf_min2_tree`` with one register per level. For REPLAY ``group_mask`` is
the issued pending mask and the floors are not used. The pass builder places the candidates of ``group_mask`` in
candidate order, four to a pass, in ceil(popcount / 4) passes with a minimum
of one. The passes of one group are pushed together and leave the FIFO on
consecutive cycles. ``group_first`` and ``group_last`` mark them. TOKEN and
FINISH records build one pass with no lane.

The pass FIFO takes up to two pushes and gives one pop per cycle. It holds
``CFG.pass_fifo_depth`` passes in two ``chf_ram_1r1w`` banks and a head of
four registered slots. Pass n in bank order is written to bank n mod 2, so
the two pushes of a cycle always meet different banks, and one bank is read
per cycle. While the banks are empty and the head has room, pushes are
written straight into the head, and a pass pushed in one cycle can be popped
in the next. Otherwise pushes go to the banks and the head is refilled from
them. A head slot is taken in FIFO order when its bank read is issued and is
filled ``RAM_READ_LATENCY`` cycles later, so the head keeps one pop per cycle
while passes wait in the banks. The FIFO pops whenever its oldest head slot
is filled. A pass holds its credit while it is in a bank or a head slot.

In a build without smooth blending ``floor_second`` is held at FIX_MAX. The
floor tree builds no second value, the pass FIFO banks leave out the field
(it is the top field of ``pass_t``), and ``chf_xform``, ``chf_bcache`` and
``chf_trilin`` register the constant, which synthesis removes.

3.4 Lanes after the box stage
-----------------------------

A box lane carries the candidate number, instance, bound, margin, indirection
offset and distance scale. ``chf_xform`` turns it into a grid lane: the
``outside`` flag, the entry index N, the cell and the weights.
``chf_bcache`` gives each lane an outcome:

* VALUE with ``value`` the margin, for an outside lane or an entry without
  PRESENT.
* SAMPLE with the eight footprint bytes (``sample[b]`` from parity bank b),
  the parity of the footprint's base cell and the weights.
* PENDING when the lane could not be served in this pass.
* ERROR when the lane hit an error line.

``park`` is set on a pass in which some lane joined an MSHR's waiters or the
full-file waiters, so a wake-up will follow. ``chf_trilin`` turns SAMPLE into
VALUE with the distance of section 6.6 of the interface specification.

3.5 Fold
--------

``chf_fold`` keeps its own pending mask per ray. On the first pass of a STEP
group the accumulator pair starts at the two box floors and the mask at
``group_mask``. On the first pass of a REPLAY group both are read from the
fold RAM, which was written when the previous group ended with samples
pending. A VALUE lane is folded only if its candidate is pending, and its
bit is then cleared. An ERROR lane sets the ray's error flag. On the last
pass of a group it emits one ``fold_t``: ``complete`` when the mask is empty
or the error flag is set, and the step distance of section 6.7. TOKEN records
end at the fold. FINISH records pass through as complete.

3.6 Cone and write-back
-----------------------

``chf_cone`` keeps the aperture, previous distance and step count per ray.
For a complete group it applies section 7 of the interface specification,
with the step count and aperture taken as 0 and 1.0 when ``first_step`` is
set. It answers every ``fold_t`` with one write-back.

The following table gives the write-back actions.

======== ==================================================================
Action   Meaning for the slot
======== ==================================================================
READY    Step done, t is ``writeback.t``, pending mask cleared, ready
REPLAY   Step not done, pending mask is ``writeback.pending``, ready
PARK     As REPLAY, but parked until a wake-up (or ready if a wake-up
         arrived while the group was in flight)
DONE     The ray has finished and its result is in ``chf_result``
======== ==================================================================

For an incomplete group the action is PARK when ``park`` is set and REPLAY
otherwise. A finish writes ``finish_o`` in the same cycle as the DONE
write-back. A FINISH record reports exit t = ``side.t``, visibility 255 for
EMPTY and 0 otherwise, and the step count from the cone RAM for ABORTED (0
when ``first_step`` is set) and 0 for the others. A group with its error flag
set finishes as MEM_ERROR with the completed step count and exit t =
``side.t``.

3.7 Stage latencies
-------------------

The following table gives the fixed latencies around the pass FIFO, in
cycles from a record entering the unit to its result leaving it.

============================ ======= ==========================================
Stage                        Latency Made of
============================ ======= ==========================================
``chf_box``, issue to push   15      Table access (3) and read (2), bound (6),
                                     selection (1), floor pair tree (3)
Pass FIFO, push to pop       1       Through the head when the banks are empty
``chf_xform``                11      Table access (3) and read (2), partial
                                     products (1), adder tree (3),
                                     translation (1), decode (1)
``chf_trilin``               8       x and y products (1 each) and sums
                                     (1 each), z (2), distance scale (2)
============================ ======= ==========================================

3.8 Cone pipeline
-----------------

``chf_cone`` answers a fold record after 46 cycles. Beside the aperture, DP
and the step count, the cone RAM keeps the reciprocal of 2 DP in the form
that ``chf_recip_seed`` gives (a 1.34 mantissa, the position of the leading
one and a zero flag). It is formed from D in the last stages of the step that
stores D, so a later step of the ray needs only the quotient half of the
divider to find y. The square root and T − Y both start from y, and the
reciprocal of T − Y is formed while the square root runs, so the aperture
quotient waits only for K·H. The square root takes X / H0 from the reciprocal
of its table estimate H0 without the remainder step of the divider, which can
leave the Heron result one low, and picks the root among three candidates.

The following table gives the stages, counted from the cycle of
``fold_valid_i``.

===== ======================================================================
Stage Operation
===== ======================================================================
0     Cone RAM read, and E·T, S·D and D·D started
2     RAM data, shadow test, T', and the case Y = 0 (first step or D >= 2 DP)
3     D·D and the stored reciprocal enter the y quotient
10    Y
11    D − Y, D + Y and T − Y registered
14    (D − Y)(D + Y) enters the square root
29    T − Y enters its reciprocal
36    H, and 2 D enters its reciprocal
38    K·H·2^8 enters the aperture quotient
45    Aperture quotient, outcome and visibility
46    Write-back, finish record and cone RAM write
===== ======================================================================

A first step reads a cone RAM entry that may never have been written, so a
step with Y = 0 does not enter the y quotient. The side band from stage 11 to
stage 36 (25 cycles of 164 bits) is a ``chf_delay`` with ``ON_RAM`` set, on a
``chf_ram_1r1w`` whose read pointer trails the write pointer, because as flops
it would exceed the 4,096-bit limit on inferred memories.

3.9 Step loop latency
---------------------

The step loop latency is the number of cycles from the pick of a ray slot in
``chf_rayq`` to that slot's write-back from ``chf_cone``, for a step of one
pass that finds the pass FIFO empty. It is 107 cycles in the full build and
100 in the stripped build, which has no blend stage in ``chf_fold``. Of these,
46 are in ``chf_cone``. A second pass or a wait in the pass FIFO adds to it.
The testbench probe of the scheduler measured 107 cycles for every step in
the steady window of test ``perf`` (full build, ``make perf``), which has one
pass per step, and 107.3 on average and at most 111 in ``overlap_perf``.
The stripped figure was measured at 93 cycles before the box, transform and
trilinear stages of section 3.7 gained seven cycles between them and has not
been measured since.

With 256 general slots and a loop of 107 cycles about 156 slots are ready on
average, so the pick always finds a ray. The issue rate is set by the
pass FIFO credits of section 3.2 instead. Every credit is held from the pick
until it is returned, and the following table gives where the two credits of
a record of one pass are held, for a record that finds the FIFO empty.

============================== ====== ======= ==============================
Place                          Cycles Credits Returned at the end
============================== ====== ======= ==============================
Scheduler, pick to issue       3      2       None
``chf_box``, issue to select   12     2       One, at the selection
``chf_box``, select to push    3      1       None
Pass FIFO, push to pop         1      1       The other, at the pop
============================== ====== ======= ==============================

Such a record holds credits for 34 credit-cycles, so one issue per cycle
would need 34 credits, two more than the 32 of ``CFG.pass_fifo_depth``. The
rate can therefore not exceed 32 / 34 (0.941) records per cycle. The
measured rate is 0.933 because the scheduler waits for two credits at once,
which leaves 0.27 credits idle in its counter on average. A record of two
passes holds both credits until its two pops and takes 39 credit-cycles.
Before the token index register of ``chf_epoch_tables`` added a cycle to the
table access of ``chf_box``, the selection came 11 cycles after the issue, a
record took exactly 32 credit-cycles and test ``perf`` issued a record in
every cycle.

The following table gives the share of the cycles of the steady window for
each outcome at the pick and the mean number of credits held in each place,
as counted by the probe (full build, seed 1, ``make perf``).

========================================= ========= ================
Figure                                    ``perf``  ``overlap_perf``
========================================= ========= ================
Window, cycles                            113,595   52,103
STEP record issued                        0.933     0.895
REPLAY record issued                      0.000     0.024
No issue, fewer than two credits          0.067     0.081
No issue, no ready slot                   0.000     0.000
Copy token issued                         0.000     0.000
Ready slots, mean                         155.7     156.6
Credits in the scheduler stages           5.60      5.51
Credits of records before the selection   22.40     22.05
Credits of passes before the push         2.80      2.85
Credits of passes in the pass FIFO        0.93      1.21
========================================= ========= ================

Every cycle without an issue was a wait for credits while a ray was ready.
The pass FIFO never holds back a pass, the write-back never delays a pick,
and no copy token was issued in the window. In ``overlap_perf`` the REPLAY
records (2.6% of the steps, for sub-bank conflicts) and the groups of two
passes (3.5% of the steps) take issue cycles and credits beside the steps,
which gives its 0.895 steps per cycle.

The three scheduler cycles are the registered pick, the state RAM read and
the issue register, and the stages of ``chf_box`` are registered for the
2.5 ns clock, so neither side of the loop can be shortened in the scheduler
or the pass FIFO. A pop in the cycle of the push would put the pass builder
on the input of ``chf_xform`` through the FIFO head select and would save
only one of the two missing credits. A rate of one record per cycle for
records of one pass needs at least 34 credits, that is a pass FIFO of at
least 34 entries, or the single-pass credit returned two cycles earlier in
``chf_box``. A trial build of the full configuration with
``pass_fifo_depth`` set to 64, which is not a shipped build, gave 1.000 steps
per cycle in test ``perf`` and 0.933 in ``overlap_perf`` (seed 1,
``make perf``). In ``overlap_perf`` it reached one pass per cycle at the FIFO
output (1.07 passes per step), which is the limit of the stages after the
FIFO, and the FIFO held 31.6 passes on average. The shipped builds keep 32
entries and the rates above, which meet the requirement of 0.8.

4 Ray slots
===========

A build has ``ray_slots(CFG)`` ray slots, the ``CFG.rays`` general slots
followed by one reserved slot per epoch slot (slot ``rays + e`` for epoch
slot e). The full and stripped builds have 260 slots, the layout build 68 and
the formal build 10. Every general slot can hold a ray of any epoch, so a run
with a single live epoch keeps all ``CFG.rays`` of them busy. A general slot
is held from its hand-out to its ``slot_free``, and the free ones are picked
round-robin in two stages, like the ready slots below. A freed slot can be
handed out again two cycles after its ``slot_free``.

A reserved slot takes only the first ray admitted under each epoch that
occupies its epoch slot, so a new epoch never waits for a general slot to be
freed. A reserved slot is free again before its epoch slot can be reused,
because the epoch slot is released only after that ray's ``slot_free``.
General rays never take a reserved slot. The slot index (``slot_t``) has
``SLOT_W`` (9) bits, enough for 256 general and four reserved slots, and
every per-slot array, mask and RAM of ``chf_rayq``, ``chf_bcache``,
``chf_fold``, ``chf_cone`` and ``chf_result`` is sized by ``ray_slots(CFG)``.

A slot is free, ready, in flight, parked or done. The scheduler picks one
ready slot per cycle, round-robin, in two stages. The first stage picks within
groups of 16 slots and the second among the groups, so the 260 slots of the
full build form 17 groups, the last of which holds only the four reserved
slots. A pick is taken only while the scheduler holds two pass FIFO credits,
which limits the issue rate as section 3.9 describes. A record for a slot is
issued only when the slot's epoch has finished its copy tokens. A ray of an
aborted job is issued as FINISH with ABORTED. Tokens of a new epoch are
issued ahead of any ray.

The state of every slot, its job, its epoch slot and its wake flag are kept
in flops, because the ready vector and the abort wake-up need all of them at
once. The first-step flag and the flag that marks the pending mask as valid
are flops read through one select from the registered pick. Everything read
one slot at a time sits in two ``chf_ram_1r1w`` RAMs read at the pick. The
following table gives them.

=========== ============= ==================================================
RAM         Written at    Contents
=========== ============= ==================================================
Static      Admission     Job, epoch slot, origin, direction, tmin, tmax,
                          candidate count and instances, admission finish
                          and its status
Progress    Every READY,  t and the pending mask. A READY write-back writes
            REPLAY and    an empty mask. A REPLAY or PARK write-back carries
            PARK          the t its group was issued with (``chf_cone``
            write-back    asserts it), so it keeps t.
=========== ============= ==================================================

The per-slot RAMs are 260 rows deep in the full build. A macro array of
that depth would need a third row of macros for four rows, so ``chf_ram_1r1w``
and ``chf_ram_sp`` keep the macros of the power-of-two part and hold the rows
above it in flops (``macro_spare_rows`` in ``chf_pkg``). The split is taken
when it needs less macro area than the whole depth and the extra rows hold at
most 1,024 bits. The spare rows are written and read in the same cycles as
the macro rows, their read data is registered like a macro read, and the
output register selects between the two, so the read latency stays
``RAM_READ_LATENCY`` and the output holds between reads. A per-slot RAM on
macros keeps the macros of its power-of-two part, 256 rows in the full and
stripped builds and 64 in the layout build. Section 9 gives the mapping of
each of them.

Wake-ups arrive as ``wake_mask_i`` with ``wake_valid_i``. A parked slot in
the mask becomes ready. A slot in flight records the wake-up in its wake flag,
and a PARK write-back with the flag set (or with the slot in that cycle's
mask) makes it ready. The flag is cleared at every write-back. A wake-up of a
free, ready or done slot is ignored. An abort makes every parked ray of the
job ready.

5 Rays, jobs and results
========================

``chf_rayq`` fetches descriptors in ring order into one of ``CFG.jobs`` job
slots, allocated round-robin. Each fetch also takes the next entry of the
completion table (``CFG.completions`` entries), and the entry index travels
with the job and with each of its rays as ``completion``. A job slot is held
until the job closes, which is when ``job_admitted`` is reported, while the
completion entry is held until the job completes. ``chf_rayq_jobs`` keeps
three pointers over the entries (next to take, next to close, oldest not
completed) and the ring index of the oldest, so an entry's ring index is its
distance from the oldest. A fetch waits while every job slot or every entry
is held. ``chf_rayq`` then reports, in this order:

* ``job_start`` when the descriptor has been read, with the entry, the status
  address (descriptor address + 28) and the result array address,
* ``admit`` for each admitted ray (slot, entry, epoch slot, ray index), in
  ray order,
* ``job_admitted`` when the job closes, with the number admitted and the code
  OK, ABORTED, DESC_ERROR, EPOCH_RETIRED or EPOCH_STALLED,
* ``job_abort`` if an abort reaches the job after ``job_admitted``.

An ABORT that names a job in a job slot is matched against the ring index of
each job slot. One that names a closed job is found by its distance from
the oldest entry, and the entry's abort flag is set and reported. The abort
flags are kept per entry (``job_aborted``), because the scheduler looks up
each ray's flag by its entry after the job slot has been given to a later
job.

Jobs are bound to epochs one at a time in ring order by a bind pointer
that runs behind the fetch. The job at the bind pointer is looked up once
its descriptor has returned. Its sequence number is registered before the
compare in ``chf_epoch``, so the compare comes one cycle after the job
reaches the bind pointer. A job whose epoch is live binds and takes its
reference (``job_ref``). A job for a future epoch stays at the bind pointer
and is compared again in every cycle, and the jobs behind it are not looked
up, even when their descriptors have returned. At the first lookup of
each job, ``chf_rayq_jobs`` pulses ``job_fetched`` and then advances
``fetch_ptr``. Despite their names,
both count lookups, not descriptor reads, so ``fetch_ptr`` is the ring index
of the oldest job not yet looked up.

Ray 0 of a job is never part of the burst walk. As soon as a descriptor
has been read, and the job is neither failed nor aborted and has rays,
``chf_rayq_prefetch`` reads ray 0's record and list with one-beat reads
(tag bit 7 set, job slot in the low bits) into a lead buffer of one entry
per job slot. The burst walk of the ray buffer starts at ray 1. A lead read
goes ahead of the next burst, so it is not held up by a full ray buffer or
by a job that waits for a future epoch. A job does not close while its lead
reads are outstanding.

Admission takes at most one ray per cycle from one of two sources, and the
first has priority:

* The first-ray path. Among the bound jobs that have not closed, the oldest
  one that is not aborted, has rays and still holds ray 0, and whose epoch
  slot has admitted no ray since it was taken, admits ray 0 from the lead
  buffer into the reserved slot of its epoch slot, out of ring order.
* The general path, in ring order. The job at the admission pointer admits
  ray 0 from the lead buffer and then rays 1 onwards from the ray buffer
  head, into general slots.

With the descriptor and lead reads done before the COMMIT, the first ray of
the new epoch is admitted five cycles after ``token_request_i``. Both paths
share the two-cycle buffer read and the check stage, so the admission report
and the record written to the slot are the same for either source.

``chf_result`` keeps the admission record (entry, epoch slot, ray index) and
the result of each slot and a done queue as deep as the number of slots. It
writes each result as one 8-byte write at result array + 8 * index. When the
write's response has returned it reports ``slot_free`` with the slot and its
epoch slot, in the order of the responses, which frees the slot in
``chf_rayq``, clears its waiter records in ``chf_bcache`` and drops its
reference in ``chf_epoch``.

The done queue holds the finished slots in finish order. Every slot is in it
at most once, so it is a ``chf_ram_1r1w`` as deep as the number of slots,
which never fills, behind a head buffer of four entries in flops. A finished
slot goes straight into the head buffer while the RAM holds nothing, no read
of it is in flight and the head has room, so a lone result drains in the same
cycles as from a queue in flops. Otherwise the slot is written into the RAM.
The RAM is read whenever the head entries and the reads in flight leave room
for one more, which keeps one pop per cycle after the
``RAM_READ_LATENCY`` cycles of the first read.

The statistics events of all units are registered in ``chf_result`` before
they reach the counters, because they arrive late in the cycle from the
cache's fill and outcome logic. A counter therefore shows an event two
cycles after the cycle in which it happened. Events of the cycle of a
STAT_CLEAR are dropped, so the counters read 0 from the cycle after the
clear, as they did without the register.

The completion table of ``chf_result`` holds, per entry, the status address,
the result array address, the count of admitted rays whose result write has
no response yet, the close code and the abort and write-error flags. Every
field is written by its entry number, and the result base for a write is read
by the entry number from the slot's admission record, so no step searches the
table. The count rises at each ``admit`` and falls at each result write
response. An issue pointer walks the entries in ring order and issues the
status write of an entry that has closed and has a count of zero, at most one
per cycle and without waiting for earlier status responses. The code is fixed
when the write is issued. Status write responses return in order, and each
completes the oldest entry, pulses ``job_complete_o`` (RING_HEAD and
JOB_DONE in ``chf_regs``) and frees the entry in ``chf_rayq``.

The depth of the table in each build is given in section 3.2 of the
interface specification. The layout and formal builds have smaller tables
because with 64 and 8 rays fewer small jobs can be in flight, and the smaller
tables save flops and proof state.

A job's epoch reference is dropped when it closes (``job_unref``), and each of
its rays keeps its own reference until its ``slot_free``, so releasing the
job slot at close leaves the epoch reference counts of ``chf_epoch``
unchanged.

6 Epochs and tokens
===================

The scalars and the invalidate list of the staging bank are registers in
``chf_regs`` and reach ``chf_epoch`` as ``staging_i``. The instance records
are kept in ``chf_regs`` on a ``chf_ram_sp`` of 16 rows of 512 bits, one row
per record, which maps to ASAP7 macros. A word write over AXI4-Lite reads its
row and writes it back merged two cycles later, which is before the next
write can be accepted. An AXI4-Lite read of an instance word takes a free
port cycle and answers ``RAM_READ_LATENCY`` cycles after it. The port serves
the write half of a word update first, then an epoch copy read, then the
read half of a word update, and then an AXI4-Lite read. The epoch copy runs
only while STAGING_BUSY is set, when word writes are refused, so it is never
held off, and an AXI4-Lite read waits at most for the 16 cycles of a copy.

A COMMIT accepted by ``chf_regs`` pulses ``commit_i``. ``chf_epoch`` takes a
free slot (or holds the commit pending), copies the scalars of
``staging_i`` into the slot, and pulses ``token_request_o`` with the slot.
From that cycle on it reads the 16 instance records from the record port of
``chf_regs``, one per cycle, into a copy of the box-lane and sampler-lane
views. Each view is kept in a ``chf_ram_1r1w`` of 16 rows, set to macros with
``FORCE_MACROS`` (four ``fakeregfile_64x64`` each), and record k can be read
from k + ``RAM_READ_LATENCY`` + 2 cycles after the take. ``chf_rayq`` then
issues 16 tokens, index 0 to 15. Token k reaches ``chf_box`` no earlier than
k + 6 cycles after the take and reads the copy one cycle later, so it always
finds its record in the copy and never reads the row being written, as the
assertions of ``chf_epoch`` and its RAMs check. A token
writes record ``index`` into every box-lane and sampler-lane slot table at
entry (slot, index) as it passes ``chf_box`` and ``chf_xform``. Each unit
drives ``token_valid_o`` and ``token_index_o`` from the first access register
of ``chf_epoch_tables``, one cycle after the token enters the unit, and the
view returns ``RAM_READ_LATENCY`` cycles later from the output register of
the copy RAM, in the cycle of the table write. The path to the copy RAM's
read address therefore starts at a register in the unit. At ``chf_bcache``
the token applies invalidate entry ``index`` and, for index 0, the
indirection range of the slot's scalars, and then ``token_done_o`` reports it
(``last`` for index 15). The last one clears STAGING_BUSY in ``chf_epoch``
and releases the epoch's rays for issue in ``chf_rayq``. The staging bank
cannot change while tokens are in flight, so the invalidate list is read by
index from ``staging_i``.

The slot tables are ``chf_epoch_table`` instances placed beside the lanes
that read them, one per lane, each a single-port RAM of
``epoch_slots * instances`` entries. ``chf_epoch_tables`` holds one unit's
tables with their two access stages, and both ``chf_box`` and ``chf_xform``
use it. Every table access, read or write, is made three cycles after its
record enters the unit. A token therefore occupies
the pass slot in which it writes, so no lane reads a table in that cycle.

A slot's reference count counts admitted rays that have not been freed and
fetched jobs bound to it that are still admitting. ``job_ref`` and
``job_unref`` come from ``chf_rayq`` (a job waiting for a future epoch takes
its reference when that epoch is committed and it binds). At each commit,
every older live slot that is not yet superseded is marked superseded and
records how many ring entries were posted but not yet looked up (RING_TAIL
minus ``fetch_ptr``, modulo the ring size, less one for a ``job_fetched``
pulse in that cycle). ``job_fetched`` pulses count that number down. A
superseded slot is released when that number and its reference count are
both zero and no lookup that hits it is binding a job in that cycle. A job
whose descriptor has returned while it waits behind a job for a future epoch
therefore still holds every slot superseded after it was posted, as the
interface specification requires.

A slot is held while it is live and either not superseded or still waiting
for lookups. When every slot is held, no slot can be released before the job
at the bind pointer binds, so a lookup of a future epoch then returns
``EPOCH_STALLED`` instead of ``EPOCH_FUTURE``, and the job fails with that
code. The cycle of a ``job_fetched`` pulse is left out, because the count
drops one cycle later. ``chf_rayq_jobs`` acts on a stall only after the
job's own first lookup has been counted. A lookup that hits a live slot
returns ``EPOCH_LIVE`` before the stall is considered, so a take of the
waiting job's own epoch, also when it fills the last free slot, binds the
job. This is the stall condition of the interface specification, because
every held superseded slot waits for a job behind the waiting one, and each
of those slots was superseded by a take after that job was posted.

The retirement report is separate. It names the successor of the
last retired epoch (``retire_seq_o`` + 1) once that epoch has been committed
and no slot holds it, which keeps the reports in sequence order with one
compare per slot. A commit waits while the newest epoch is 128 ahead of the
last retired one, so that the compare never meets an aliased number.

Each unit from ``chf_box`` to ``chf_cone`` is given only the parameter bits
it reads. ``chf_epoch`` drives one view per unit, typed in the parameter-view
section of ``chf_pkg``. The per-slot views are field selections of the slot's
scalars, with one entry for each of the ``MAX_EPOCHS`` slots, and an entry
beyond ``epoch_slots`` is zero. The instance views are the two halves of the
epoch copy. The following table gives the views, with their width per slot or
per instance.

=================== ============== ==== ================================================
Type                Unit           Bits Fields
=================== ============== ==== ================================================
``box_view_t``      ``chf_box``    256  Box bounds, margin, IND_OFFSET and distance scale
``xform_view_t``    ``chf_xform``  249  Matrix, translation and grid sizes
``cache_params_t``  ``chf_bcache`` 74   IND_BASE bits 31:1, IND_INVAL_BASE bits 31:5,
                                        IND_INVAL_LINES
``fold_params_t``   ``chf_fold``   52   BLEND_RADIUS bits 19:0, BLEND_FACTOR
``cone_params_t``   ``chf_cone``   64   K, EPSILON, STEP_LIMIT, STEP_SCALE
``rayq_params_t``   ``chf_rayq``   6    Live flag, INST_COUNT
=================== ============== ==== ================================================

A build without smooth blending keeps the fields of ``fold_params_t`` but
drives them with zero, and ``chf_fold`` asserts that they are zero.

7 Brick cache
=============

7.1 Stages
----------

``chf_bcache`` looks up the indirection entry of every lane and then its brick,
in a fixed pipeline of nine cycles. Each cache has a compare stage, which
compares the lanes' keys with the tags and with the live MSHRs and registers
the result, and an allocation stage in the next cycle, which resolves hits,
merges and primary misses. The following table gives the stages and the
module that holds each.

============== ===== ====================== ===========================================
Stage          Cycle Module                 Work
============== ===== ====================== ===========================================
Address        0     ``chf_bcache_ind``     Entry address, indirection range of token 0
Line compare   1     ``chf_bcache_ind``     Indirection tags and MSHRs, four lanes
Line allocate  2     ``chf_bcache_ind``     Merge, allocation, line read
Entry          4     ``chf_bcache_ind``     Entry select, PRESENT
Brick compare  5     ``chf_bcache_brick``   Brick tags and MSHRs, invalidate of a token
Brick allocate 6     ``chf_bcache_brick``   Merge, allocation, bank read
Outcome        9     ``chf_bcache_outcome`` Lane outcome, statistics
============== ===== ====================== ===========================================

Both caches share the MSHR file (``chf_bcache_mshr``), the waiter records
(``chf_bcache_waiters``) and one allocation per cycle. Fill beats are taken by
``chf_bcache_fill``.

7.2 MSHR states and wait records
--------------------------------

An MSHR is free, live, poisoned or filled. A primary miss makes a free MSHR
live and claims a victim way, whose tag is cleared. The last fill beat
installs the line and turns the MSHR filled. An invalidate turns a live MSHR
poisoned, which holds no way and drops its fill. A poisoned MSHR frees when
its fill has returned, and a filled MSHR frees when its pin ends.

Each ray slot holds one wait record per cache, a valid bit and the index
of the MSHR that the ray waits on, and each MSHR counts the records that
name it. While an MSHR is live its records are those of the ray that
allocated it and of the rays that merged into it. A fill or a poison wakes
every ray whose record names the MSHR, by one compare per slot, and after a
fill the records stay as the line's pins. A merge in the cycle of the last
beat wakes the ray at once and can also take its record. A ray waits on at
most one MSHR of each cache, so lanes of a pass group that miss on other
lines of that cache stay pending and look up again when the ray is woken.
A new wait that meets a record still held is not recorded. The ray is woken
at once when that record names a filled MSHR, and otherwise parks on it, and
a record met in this way by the first pass of a group is kept through the
last pass of that group. The served lane of the priority ray always takes
its record (section 7.5).

Beside its records, each slot has a bit in the way mask (section 7.3), a bit
in the full-file mask (section 7.4), its starved flag and its displaced bit
(section 7.5). The following table gives the per-slot state of the waiters.

================ ===== ========================================================
State            Bits  Meaning
================ ===== ========================================================
Wait record      2 x 5 Valid and MSHR index, one per cache
Way mask         1     A lane blocked on a set with no way to give
Full-file mask   1     A lane found no MSHR to allocate
Starved          1     A lane of the current step was blocked, found the file
                       full, lost the allocation or was displaced twice
Displaced        1     A lane of the current step was displaced by a fill beat
================ ===== ========================================================

7.3 Pinned lines
----------------

A filled line is pinned while its MSHR's count is not zero, and its way is
never chosen as a victim. An indirection record ends at the first pass of
the ray's next pass group, and a brick record at the last pass of that
group, when these passes reach the cache's allocation stage. Those passes
come after the compare of every pass of the group, and the way hit keeps
its data for one more cycle, because a new fill cannot write it earlier.

A lane that hit and replays for a third sub-bank entry or a fill beat must
find its line again. A brick record therefore stays through a group in
which such a lane replays, and the ray is then woken at once, so a pinned
ray is never parked. The record stays through one such group only, and it
ends at the last pass of the following group whatever that group's lanes
do. Without this limit a ray whose hit lane is displaced in every group
could pin a line for ever. A waiter therefore pins a filled line for at
most two pass groups, except that a waiter finished by an error line
issues no further group and pins it until its slot is freed.

A pass that still misses takes a new record in the same cycle, and a FINISH
pass ends both records. A pin also ends when the slot is freed or the line
is invalidated. The records of the priority ray are kept longer (section
7.5). Apart from the keep through a replay, which only the brick cache has,
the indirection cache follows the same rules. A filled MSHR is not free, so
each miss holds its MSHR for up to two loops of its waiters after the fill.

A record names an MSHR, so a lane that finds its line resident takes no
record and does not pin it. Such a line can be evicted before the ray's
next pass, which then misses on it again.

The victim of a primary miss is a way of its set that no live or filled MSHR
holds. In the held set (section 7.5) only the priority ray takes a victim. A
primary miss that finds none blocks. Its lane stays pending, the ray's bit
is set in the way mask and the ray parks. A way is given back when a poison
releases it or a filled MSHR frees. A way given back wakes every ray of the
way mask, except in the held set, where it wakes only the priority ray. The
end or the move of the hold also wakes the way mask. A block in the cycle of
such a wake-up is woken at once. Issuing a pass group clears the ray's bit
in the way mask.

7.4 Full MSHR file
------------------

A primary miss that finds no MSHR to allocate joins the full-file mask and
parks. An MSHR that is free and not reserved is reserved for one waiting
ray, and that ray is woken. The condition is tested in every cycle, not only
when an MSHR frees, so an MSHR that freed before its waiter joined the mask
or before the priority ray's request was set is still reserved. The priority
ray's request is served first (section 7.5). Otherwise the ray is picked
round-robin from the mask by a registered pick, which is used only while its
ray is still in the mask and not in the cycle in which that ray issues a
finish pass. The pick never names a ray that holds a reservation, nor the
priority ray while its request is set. No ray without a reservation
allocates while the mask holds a ray or the priority ray's request is set,
so every free MSHR reaches a waiter.

A ray's next pass group carries its reservation and either allocates the
reserved MSHR or releases it at the end of the group, and a released
reservation is offered like a freed MSHR. This holds for the priority ray as
well. A reservation granted while a group of the ray is already in the cache
can be used by that group, and is otherwise carried by the next. A ray holds
at most one reservation, and a pass of a ray that holds one allocates it and
never meets a full file. Issuing a pass group, a finish included, clears the
ray's full-file bit, so a ray of an aborted job leaves the mask with its
finish pass. A ray whose pass leaves the output stage with a lane error has
no further pass. It leaves both masks one cycle later, and a reservation
granted to it is released then. Freeing a slot clears its bits in every mask
and drops its reservation.

7.5 Priority turn
-----------------

The paths of sections 7.3 and 7.4 serve nearly every miss, but they do not
bound a ray's wait, because the ways and MSHRs that free can always go to
other rays. At most one ray, the priority ray P, therefore holds the turn,
and the cache serves P's lanes one at a time ahead of every other ray. Every
other ray keeps the paths above. The rule is given below, and the bound
that follows from it is given in section 5.4 of the interface
specification.

The starved flag of a slot is set when a lane of the ray's current step, in
either cache, does one of the following:

* blocks on a set with no way to give, the held set included,
* finds no MSHR to allocate,
* loses the cycle's single allocation to a lane of the other cache,
* is displaced by a fill beat in a pass group of a step in which a lane
  was displaced before (the displaced bit).

The flag stays set through the ray's wake-ups, issues and replays. The flag
and the displaced bit are cleared when the step ends, which is the first of
the write-back of the slot with action READY or DONE, the issue of the ray's
next STEP or FINISH group, and the free of the slot. At the top level a
READY write-back always comes before the next STEP group, and a finish by a
result, an error line or an abort is a DONE write-back. The cache takes a
group's issue in the cycle in which its first pass reaches the line
allocation stage (section 7.1). A FINISH group has no lane to serve, so its
issue ends the step at once. A block in the cycle of a STEP issue belongs
to the new step and sets the flag.

When no ray holds the turn, it goes to the first slot with its starved flag
set after the slot that held it last, in slot order and wrapping around.
The pick is registered. It is made from the flags at the start of a cycle
and lands in the next cycle if that slot's flag is still set and its step
does not end and its slot is not freed in that cycle. Otherwise the pick is
dropped and made again in the next cycle. A pick made before the pointer
last moved is not used. The new holder is woken if it is in the way mask or
the full-file mask or holds a record, so a holder in flight with a record
can make one early pass. P keeps the turn until its step ends. No other
event ends the turn. Because a flag is never cleared while its step is
pending, the pointer passes every other slot at most once before it reaches
a starved ray.

The served lane is P's lowest pending candidate. Candidates are placed in
candidate order, so it is lane 0 of the first pass of each pass group that
P issues, and no two lanes of P are ever served at once. Only the served
lane takes a record, merges, allocates, blocks or meets a full file.
Another lane of P is served when it hits or takes a value without a read,
and is otherwise left pending. The served lane wins the cycle's allocation
against the other cache and is never displaced by a brick fill beat, and
an indirection fill write that would meet its indirection line read is held
for one cycle (section 7.6). The served lane is decided when its outcome is
SAMPLE, VALUE or ERROR.

P's state is kept as follows.

* Reservation. P's request is set while its served lane waits on a full file
  in either cache and P holds no reservation, and P does not join the
  full-file mask. A ray that takes the turn leaves the mask. If it holds a
  reservation, one granted in the cycle in which the turn lands included, it
  keeps that one and its request stays clear. Otherwise its request is set
  if it was in the mask. While the request is set, an MSHR that is free and
  not reserved is reserved for P ahead of the round-robin of section 7.4,
  and P is woken. The request ends at that grant, at the issue of a FINISH
  group of P, when the served lane is decided, in the cycle in which P
  leaves the masks after a lane error (section 7.4), when the turn ends and
  when P's slot is freed. P's reservation is then carried and released by
  section 7.4, and it is also released when the served lane is decided, at
  the issue of a FINISH group of P and when the turn ends. A group that
  releases it unused has blocked or merged, and the request is set again
  when the served lane next meets a full file. P therefore holds at most one
  reservation.
* Hold. The set in which the served lane last blocked in a pass group of the
  turn is held. A block before the turn lands sets no hold. P is woken from
  the way mask when the turn lands, and its first pass group sets the hold
  if it blocks again. From the next cycle no other ray allocates a way
  there, while hits and merges go on, and a way given back there is P's and
  wakes P. P does not join the way mask, so no other way given back wakes
  it. Only a block of the served lane moves the hold. It ends when the
  served lane allocates in the held set, when the served lane is decided, at
  the issue of a FINISH group of P, in the cycle in which P leaves the masks
  after a lane error, or when the turn ends.
* Kept records. The records that the served lane takes in both caches, and
  the lines that they pin, are kept across P's pass groups, so P can be
  parked while it pins a line. Every wait of the served lane takes the
  record of its cache. A record of P there that is not kept, which is one
  that P held when its turn began or one left by an earlier served lane, is
  replaced, and the count of its MSHR drops in the same cycle. Otherwise
  such a record ends by section 7.3. When the served lane is decided, its
  kept records become ordinary records of the deciding group and end by
  section 7.3, so a lane of P that hit the same line and replays finds it
  again. A replacement is made at the allocation stage of the group's first
  pass, which is no earlier than the compare of its last pass, so a lane of
  P that hit the old line in that group still reads it. A kept record also
  ends when its MSHR is poisoned or freed by an invalidate (which wakes P),
  at a FINISH pass of P, or at the free of P's slot. After the turn ends,
  P's records follow section 7.3 again, so those of a ray finished by an
  error line last until its slot is freed.

In each cache the served lane therefore waits for at most four events in
series: an MSHR, a way of the held set, an MSHR again when the group that
carried the first one blocked on the set, and its own fill. A way given back
in the held set stays P's and a kept record keeps its line, so a miss or
replay of another lane, or another ray's allocation, never costs P its
place. Every wait of the served lane takes its record, so the MSHR that it
allocates or merges into counts P and pins its line for P from the fill.
Every other pin in the held set ends within two pass groups of its waiter
(section 7.3), or at the slot free of a waiter finished by an error line, so
the way wait is bounded. Only two cases make the lane look up again. An
invalidate of a line that P pins, which only a commit can cause, restarts
that cache. An indirection line that the served lane found resident is not
pinned (section 7.3), so it can be evicted while the lane waits in the brick
cache. The lane then misses on it once more, and if it blocks there the hold
moves to the indirection set, which can cost one more MSHR and one more way
in the brick cache. Its new indirection record is kept, so this happens at
most once per lane. While P waits for a brick MSHR it pins its indirection
line and, for at most two of its pass groups, the brick line of an earlier
served lane, so the rule needs at least two MSHRs, which every build has. In
the full build a set is exhausted only when eight of the 16 MSHRs hold ways
in it, and the file is full only with 16 misses outstanding, so the turn is
expected to be rare there. Turns are counted through the probe of section
5.4 of the interface specification.

7.6 Banks
---------

``chf_bcache_banks`` holds the brick lines in the eight parity banks. Each
bank has one sub-bank per way, and each sub-bank is two ``chf_ram_sp``
copies of 128 x 64 bits that take the same writes, so it can serve two
entries in one cycle. Rows are placed in sub-banks by the rule of the
interface specification, section 9, which rotates the way by the row and by
the set. The rotation by row spreads the rows of one brick over the
sub-banks. The rotation by set keeps the lines of neighbouring sets, which
take the lowest empty way when they are filled, from stacking in one
sub-bank.

In each bank the lanes are placed in lane order. The first served lane that
needs an entry of a sub-bank reads it from copy 0, the first that needs a
second entry reads copy 1, and later lanes on either entry share the read.
A lane that would need a third entry of a sub-bank in any bank is not
served, and it replays with the rest of the pass group's pending lanes.
Lane 0 always reads.

Brick fill beats wait in a FIFO of four entries in ``chf_bcache_fill``, and
the oldest is moved into a head register, from which it is offered to the
banks. A beat can be written two cycles after it arrives at the earliest.
The register keeps the FIFO's read pointer off the fill index, which feeds
the per-slot wake-up compares of every ray slot. The write of the last beat
installs the line, turns the MSHR filled and wakes its waiters in the same
cycle. An indirection beat is registered once and written in the cycle
after it arrives, into every lane copy of ``chf_bcache_lines``. Each copy
has one port, so a lane that hits its indirection line in the cycle of the
write is left pending and replays.

A fill beat writes one entry in both copies of four sub-banks, one in each
bank of its half. It takes the first cycle in which no lane at the bank
stage reads any of them. A beat that has waited for one cycle is forced,
so it writes in the following cycle, and the lanes that read those
sub-banks then replay. The forced write is never held off. A cycle in which the beat waits
while the priority ray's served lane is at the brick compare stage is not
counted as a wait, so no beat is forced in the cycle of the served lane's
bank read, and the served lane is never displaced. P has at most one pass
group in flight and its served lane is in the first pass, so every beat
writes within three cycles of its first offer. A lookup that compared against a victim's old tag reads the banks one cycle
after the victim's MSHR is granted. Each MSHR has a settled flag that is set
two cycles after its grant, and its beats are offered only once the flag is
set, so such a read always returns the old line.

The following table gives the bank macros of each build, all of them
``fakeram7_128x64`` as chosen by ``chf_ram_sp``. The area is the macro
outline of 16.72 by 21.60 um, without halo.

======== ==== ====== ================
Build    Ways Macros Area (um^2)
======== ==== ====== ================
full     8    128    46,228
stripped 8    128    46,228
layout   2    32     11,557
======== ==== ====== ================

The served lane's indirection line read is never met by a write. In the
cycle in which the served lane's pass is at the line compare stage,
``chf_bcache`` flags it to ``chf_bcache_fill`` (``served_read_ahead``),
comparing the pass with the holder of the next cycle so that a turn taken in
that cycle counts. The fill unit registers the flag, and in the cycle of
the read the indirection beat register is held and written one cycle later,
with its free, its install and its wake-up. A beat that arrives in the
cycle of the hold waits in a one-entry skid, and the beats behind it pass
through the skid one cycle late until a cycle without a beat. If a second
hold meets such a run, the skid is full and the indirection beat-ready is
dropped for that cycle. The decision is made a cycle ahead to keep the
holder compare off the write enable of the line RAMs. A ray has one pass
group in flight and only the first pass of a group holds the served lane,
so the read is never flagged in two cycles running and a held beat is
always written in the next cycle. The following table gives the registers
of the indirection fill.

==================== ===== ======================================================
Register             Bits  Meaning
==================== ===== ======================================================
``ind_beat_q``       272   Beat at the write stage and its valid bit
``ind_skid_q``       272   Beat behind a held one and its valid bit
``ind_held_q``       1     The served lane's indirection line read is in this
                           cycle
==================== ===== ======================================================

7.7 Tag stores
--------------

Both caches keep their tags in flops (``chf_bcache_tags``), because every
lane reads a set in each cycle and an invalidate compares every entry at
once. The indirection tag store of the layout build is 29,213 cells against
5,720 for the brick tags (per-module statistics of ``make synth-unit
UNIT=chf_bcache BUILD=layout``). The difference follows from its size and
from the range invalidate. The following table gives the two stores of the
layout build.

=========================== ================================ ==========================
Property                    Indirection tags                 Brick tags
=========================== ================================ ==========================
Sets and ways               16 x 4 (64 entries)              16 x 2 (32 entries)
Key and stored tag          27 and 23 bits (line address)    15 and 11 bits (atlas slot)
Tag flops                   1,472                            352
Bits read per lane          4 ways of 25 bits                2 ways of 13 bits
Invalidate compare          Range, two magnitude compares of Equality on one key
                            27 and 28 bits per entry
=========================== ================================ ==========================

The indirection key is a 32-byte line address, where the brick key is an
atlas slot, and the indirection cache keeps four ways in every build. The
range invalidate of token 0 compares every valid entry with the low and high
ends of the epoch's indirection range in one cycle, which takes 128
magnitude compares, and it is the largest part of the store. In the full
build the brick tags have eight ways (128 entries), and the two stores are
29,299 and 21,893 cells (``make synth-unit UNIT=chf_bcache BUILD=full``).

The brick key holds no part of ATLAS_BASE, so a write that changes the base
removes every cached brick. ``chf_bcache_brick`` registers the base, and in
the cycle after the base differs from the registered value every valid bit
of the brick tags is cleared, which also removes the error lines. The write
is taken only while the unit is idle, with no MSHR live or filled and no
line pinned (``a_atlas_flush_idle``). The indirection tags hold byte
addresses and are kept. The cell counts above were measured before the
brick tags had this flush and were not measured again.

8 Memory ports
==============

``chf_mem`` serves five read sources (descriptors, rays, lists, brick fills,
indirection fills) and two write sources (results, job status). A read
request gives a 32-byte aligned address, a beat count of 1 to 32 and a tag.
Its beats return with the tag, the beat number, ``last`` and ``error``. Beats
of one AXI burst return in order, but the bursts of a request that
``chf_mem`` split may return in any order, and ``last`` marks the
highest-numbered beat. A source requests a read only when it has room for
every beat, so every source but two holds ``rd_beat_ready`` high. Brick
fills hold it low while the banks are busy, and indirection fills drop it
for one cycle when a second hold for the served lane meets a run of beats
(section 7.6).
Bursts are split at 4 KB and at 16 beats by ``chf_mem``. A write request is
one 8-byte aligned address, 64 bits of data and 8 byte strobes. Responses
return per source in request order. ``chf_mem`` sets the read and write error
bits of ERROR_STATUS by source.

9 RAM wrappers
==============

Every RAM sits behind ``chf_ram_1r1w`` or ``chf_ram_sp``. A wrapper maps an
array of up to 4,096 bits to flops and a larger one to the ASAP7 macros of
least placed area, with the split of section 4 where it applies.
``FORCE_MACROS`` of ``chf_ram_1r1w`` maps a smaller array to macros where
the macro is much smaller than the flops of its rows. This is set for the
record RAM and the done queue of ``chf_result`` and for the two epoch
copies of ``chf_epoch``.

Each instance states the mapping it expects in the ``MAP`` parameter
(``ram_map_e`` of ``chf_pkg``), and the wrapper stops elaboration with an
error when the array that it builds maps otherwise. The following values
are used.

=============== ============================================================
``MAP``         Array
=============== ============================================================
``RAM_FLOPS``   Every row in flops
``RAM_MACROS``  Every row in macros
``RAM_SPLIT``   Macros for the power-of-two part, the rows above it in flops
=============== ============================================================

The following table gives every wrapper instance with its size and its
macros in each build. The stripped build equals the full build except where
noted. Macro names are shortened (``regfile 128x64`` is
``fakeregfile_128x64``, ``ram 64x256`` is ``fakeram7_64x256``), and a
count covers every copy of the instance in its unit.

.. list-table::
   :header-rows: 1
   :widths: 22 14 22 22 20

   * - RAM
     - Unit
     - Full build
     - Layout build
     - Formal build
   * - Brick sub-bank copies
     - ``chf_bcache``
     - 128 x 64, 128 ram 128x64
     - 128 x 64, 32 ram 128x64
     - 128 x 64, 32 ram 128x64
   * - Indirection lines
     - ``chf_bcache``
     - 64 x 256, 4 ram 64x256
     - As full
     - As full
   * - Box slot tables
     - ``chf_box``
     - 64 x 256, 8 ram 64x256
     - As full
     - 32 x 256, 8 ram 64x256
   * - Transform slot tables
     - ``chf_xform``
     - 64 x 249, 4 ram 64x256
     - As full
     - 32 x 249, 4 ram 64x256
   * - Pass FIFO banks
     - ``chf_box``
     - 2 of 16 x 548 (516 stripped), 18 regfile 64x64
     - 2 of 16 x 548, 18 regfile 64x64
     - 2 of 16 x 516, 18 regfile 64x64
   * - Box and transform copies
     - ``chf_epoch``
     - 16 x 256 and 16 x 249, 8 regfile 64x64
     - As full
     - As full
   * - Instance records
     - ``chf_regs``
     - 16 x 512, 2 ram 64x256
     - As full
     - As full
   * - Cone side band
     - ``chf_cone``
     - 32 x 165, 3 regfile 64x64
     - As full
     - As full
   * - Ray buffer
     - ``chf_rayq``
     - 64 x 224, 4 regfile 64x64
     - 32 x 224, 4 regfile 64x64
     - 16 x 224, flops
   * - List buffer
     - ``chf_rayq``
     - 64 x 72, 2 regfile 64x64
     - 32 x 72, flops
     - 16 x 72, flops
   * - Lead ray and lead list
     - ``chf_rayq``
     - 4 x 224 and 4 x 72, flops
     - As full
     - As full
   * - Static
     - ``chf_rayq``
     - 260 x 255, 8 regfile 128x64 and 1,020 flop bits
     - 68 x 255, 4 regfile 64x64 and 1,020 flop bits
     - 10 x 255, flops
   * - Progress
     - ``chf_rayq``
     - 260 x 40, 2 regfile 128x64 and 160 flop bits
     - 68 x 40, flops
     - 10 x 40, flops
   * - Fold
     - ``chf_fold``
     - 260 x 72, 4 regfile 128x64 and 288 flop bits (stripped 260 x 40, 2
       regfile 128x64 and 160 flop bits)
     - 68 x 72, 2 regfile 64x64 and 288 flop bits
     - 10 x 40, flops
   * - Cone
     - ``chf_cone``
     - 260 x 105, 4 regfile 128x64 and 420 flop bits
     - 68 x 105, 2 regfile 64x64 and 420 flop bits
     - 10 x 105, flops
   * - Record
     - ``chf_result``
     - 260 x 36, 2 regfile 128x64 and 144 flop bits
     - 68 x 36, 1 regfile 64x64 and 144 flop bits
     - 10 x 36, 1 regfile 64x64
   * - Result
     - ``chf_result``
     - 260 x 64, 2 regfile 128x64 and 256 flop bits
     - 68 x 64, 1 regfile 64x64 and 256 flop bits
     - 10 x 64, flops
   * - Done queue
     - ``chf_result``
     - 260 x 9, 2 regfile 128x64 and 36 flop bits
     - 68 x 9, 1 regfile 64x64 and 36 flop bits
     - 10 x 9, 1 regfile 64x64

The full build has 205 macros, the stripped build 203 and the layout build
94. The static RAM of the full and layout builds holds 1,020 bits above
its power-of-two part, 4 bits below the split limit. Two more bits of width
would put every row in macros (15 in the full build), and its ``MAP`` check
would then stop the build.

