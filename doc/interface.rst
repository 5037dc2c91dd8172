======================================
Chiffonade-RTU interface specification
======================================

1 Overview
==========

Chiffonade-RTU traces soft-shadow rays through a union of signed-distance-field
instances. Software places jobs on a ring in memory. Each job names an array of
ray records, an array of candidate lists and an array of results, and the scene
epoch that its rays use. The unit reads the rays, steps each one by sphere
tracing until it is shadowed, leaves the light's range or reaches the step
limit, and writes one 64-bit result per ray. A job completes when all of its
results and its status word have been written and acknowledged.

Every number in this document is exact. Where a value is computed, the
arithmetic is on integers of unlimited width unless a width is stated, and
``floor`` is rounding toward minus infinity (an arithmetic right shift).
A transaction-level model that follows sections 6 and 7 predicts every result
bit for bit.

2 Ports
=======

The unit has one clock, one active-low asynchronous reset and three
interfaces. The AXI4 and AXI4-Lite channels are carried in request and
response structs (``chf_pkg::axi_req_t``, ``axi_resp_t``, ``axil_req_t`` and
``axil_resp_t``), which are type parameters of ``chf_top``.

The following table lists the top-level ports.

=============== ========= =============== ==========================================
Port            Direction Type            Description
=============== ========= =============== ==========================================
``clk_i``       in        logic           Clock, 400 MHz target
``rst_ni``      in        logic           Asynchronous reset, active low
``axil_req_i``  in        ``axil_req_t``  AXI4-Lite requests (AW, W, B ready, AR, R ready)
``axil_resp_o`` out       ``axil_resp_t`` AXI4-Lite responses
``axi_req_o``   out       ``axi_req_t``   AXI4 master requests
``axi_resp_i``  in        ``axi_resp_t``  AXI4 master responses
``irq_o``       out       logic           Interrupt (section 3.6), level, synchronous to
                                          ``clk_i`` (sample it on ``clk_i``)
=============== ========= =============== ==========================================

The reset is synchronized on deassertion inside the unit. After reset every
register holds its reset value, no epoch is committed, every ray slot is free
and the AXI outputs are idle.

2.1 AXI4 master
---------------

The master has a 32-bit byte address, 256-bit data and 5-bit IDs. It follows
these rules, which a testbench may check.

* The master reads only posted descriptors, the ray records and lists of a
  job below its ray count, the indirection lines that a live epoch's
  instances reach and the bricks that they name, and it writes only results
  and status words.
* Every burst is INCR with AxSIZE = 5 (32 bytes), 32-byte aligned, of 1 to 16
  beats, and never crosses a 4 KB boundary.
* At most 32 reads are outstanding. Each outstanding read uses a distinct ARID,
  so read data may return in any order across IDs. Beats of one burst return
  in order, as AXI requires.
* Writes are single beats (AWLEN = 0). A result write has WSTRB covering
  exactly its 8 bytes and a status write exactly its 4 bytes. All writes use
  AWID 0 and their responses return in order.
* A response of SLVERR or DECERR is an error (section 8). EXOKAY is treated as
  OKAY.
* The master accepts R and B whenever it has a request outstanding, except that
  R may be held low while the brick fill buffer is full. It never holds R or B
  low indefinitely.
* AWVALID, WVALID and ARVALID, once asserted, stay asserted with stable
  payload until accepted. AW and W may be presented in either order.

2.2 AXI4-Lite slave
-------------------

The slave has a 32-bit address, of which bits 11:2 select a register (the map
repeats every 4 KB), and 32-bit data. It accepts one read and one write at a
time. A write takes effect when both AW and W have been accepted, and its
effects are visible to a read whose AR is accepted after BVALID rises.
Register bits that this section does not define read as 0. WSTRB is ignored (every write is a full
word). Unmapped addresses, writes to read-only registers and refused writes
(section 3.1) answer SLVERR and change nothing. Every refused or unmapped
write sets ERROR_STATUS bit 9. A read of an unmapped offset answers SLVERR
and returns 0. Reads of write-only registers return 0 with OKAY.

3 Registers
===========

3.1 Register map
----------------

The following table gives every register. Offsets are bytes from the base of
the slave. Access RW is read-write, RO read-only, WO write-only and RW1C
read with write-one-to-clear.

======== ================= ====== ========== =============================================
Offset   Name              Access Reset      Content
======== ================= ====== ========== =============================================
0x000    ID                RO     0x43484631 Identification ("CHF1")
0x004    CONFIG            RO     build      [8:0] rays, [12:9] sampler lanes, [16:13] cache ways,
                                             [21:17] MSHRs, [24:22] epoch slots,
                                             [25] smooth blending, [26] statistics
0x008    CONTROL           RW     0          [0] ENABLE, fetch jobs from the ring
0x00C    STATUS            RO     0x1        [0] IDLE, [1] STAGING_BUSY, [2] COMMIT_PENDING
0x010    RING_BASE         RW     0          Job ring byte address, bits 4:0 ignored and
                                             read as 0
0x014    RING_SIZE         RW     0          [4:0] log2 of ring entries, 0 to 16 (larger
                                             values are stored as written and act as 16)
0x018    RING_TAIL         RW     0          [15:0] index of the next free ring entry
0x01C    RING_HEAD         RO     0          [15:0] index of the oldest job not completed
0x020    ATLAS_BASE        RW     0          Brick atlas byte address, bits 8:0 ignored and
                                             read as 0
0x024    COMMIT            WO     \-         Write any value to commit the staging bank
0x028    EPOCH_CURRENT     RO     0          [7:0] sequence number of the newest committed epoch
0x02C    EPOCH_RETIRED     RO     0          [7:0] sequence number of the last retired epoch,
                                             [8] VALID, set at the first retirement
0x030    ABORT             WO     \-         [15:0] ring index of the job to abort
0x034    ERROR_STATUS      RW1C   0          Sticky error bits, table in section 8
0x038    IRQ_STATUS        RW1C   0          [0] JOB_DONE, [1] EPOCH_RETIRED, [2] ERROR
0x03C    IRQ_ENABLE        RW     0          Enables for IRQ_STATUS bits 2:0
0x040    K                 RW     0          [15:0] penumbra factor k, u8.8
0x044    EPSILON           RW     0          [15:0] epsilon, u0.16
0x048    STEP_LIMIT        RW     0          [15:0] step limit
0x04C    STEP_SCALE        RW     0          [15:0] step scale, u1.15
0x050    BLEND_RADIUS      RW     0          Smooth-blend radius r, u15.16, of which bits 19:0
                                             are used (0 there disables)
0x054    BLEND_FACTOR      RW     0          Smooth-blend factor q = 1/(4r), u15.16
0x058    IND_BASE          RW     0          Indirection table byte address, bit 0 ignored
                                             and read as 0
0x05C    INST_COUNT        RW     0          [4:0] number of instances, 0 to 16
                                             (17 to 31 in these bits is stored as 16)
0x060    IND_INVAL_BASE    RW     0          First byte address of the indirection range to
                                             invalidate, bits 4:0 ignored and read as 0
0x064    IND_INVAL_LINES   RW     0          [15:0] number of 32-byte lines in that range
0x080    INVAL[0..15]      RW     0          [14:0] atlas slot, [31] VALID
0x100    STAT[0..13]       RO     0          Statistics counters, table in section 3.5
0x13C    STAT_CLEAR        WO     \-         Write any value to clear every counter
0x400    INSTANCE[0..15]   RW     0          Instance records, 16 words each (section 4.6)
======== ================= ====== ========== =============================================

STATUS.IDLE is set while no fetched job (section 3.2) is still to complete,
no ray or copy token is in the pipeline, no MSHR of the brick cache is in
use, and no read or write of the master is outstanding, fills for aborted
rays included. Jobs posted and not fetched, and a COMMIT held pending, do
not clear it.

The staging bank is the group of registers from K to INSTANCE, apart from the
statistics. Its content becomes an epoch at COMMIT.

Some writes are refused because they would break state that the unit is
using. A refused write answers SLVERR, changes nothing and sets ERROR_STATUS
bit 9. The condition is evaluated in the cycle in which the write takes
effect. The following table gives every refusal apart from those of
section 2.2.

============================ ==========================================================
Write                        Refused when
============================ ==========================================================
RING_BASE                    STATUS.IDLE is clear, or RING_HEAD differs from RING_TAIL
RING_SIZE                    As RING_BASE, or RING_TAIL is at or above 2^n, where n is
                             the written value (16 when it is above 16)
RING_TAIL                    Bits 15:0 of the written value are at or above
                             2^RING_SIZE (never when RING_SIZE is 16 or more)
ATLAS_BASE                   STATUS.IDLE is clear
Staging registers and COMMIT STATUS.STAGING_BUSY is set (section 3.3)
============================ ==========================================================

A write that changes bits 31:9 of ATLAS_BASE removes every cached brick,
error lines included (section 8), and keeps the indirection lines. Because
the write is taken only while STATUS.IDLE is set, no brick lookup or fill is
in flight at it. The change takes the place of invalidating every slot and
needs no retirement and no invalidate list. Every ray admitted after the
write reads its bricks at the new base, whatever its epoch, and the unit
reads nothing at the old base after the write's response.

3.2 Job ring
------------

The ring holds 2^RING_SIZE descriptors of 32 bytes at RING_BASE. Software
writes descriptors at RING_TAIL and then advances RING_TAIL modulo the ring
size. While CONTROL.ENABLE is set the unit fetches descriptors in ring order
from its own fetch pointer, which starts at 0 after reset, up to RING_TAIL.
A job is fetched when the unit requests its descriptor, which can come many
cycles before the descriptor's AR. Jobs complete in ring order, and
RING_HEAD advances by one, modulo the ring size, as each job completes. The
ring is empty when RING_HEAD equals RING_TAIL and no job is in flight. A
full ring cannot be told from an empty one, so at most 2^RING_SIZE - 1 jobs
may be posted and not completed (section 10). A job is posted when a
RING_TAIL write that passes its entry takes effect. RING_BASE and RING_SIZE
can be written only while the ring is stopped, with STATUS.IDLE set and
RING_HEAD equal to RING_TAIL, and a RING_TAIL write must name an entry of
the ring (section 3.1).

A fetched job holds one of four job slots while it admits rays, and one entry
of the completion table from its descriptor fetch until it completes. A job
closes when it has admitted its last ray, or when it fails or is aborted
before that, and its job slot is then free for the next descriptor. Jobs
close in ring order, so a failed or aborted job closes only after every
older job has closed, and until then it counts as admitting (section 3.3). Its
entry stays until the job completes and holds what completion needs (the
count of results not yet acknowledged, abort, error and status state). The
following table gives the depth of the completion table.

========= ===================
Build     Completion entries
========= ===================
full      32
stripped  32
layout    16
formal    8
========= ===================

A descriptor is fetched only while a job slot and a completion entry are both
free. When every completion entry is held, descriptor fetch waits until the
oldest job completes, and jobs already fetched are not affected.

Status writes are issued in ring order, and the status write of a job can be
issued before the response to the status write of the job before it. A job
completes at the response to its own status write. RING_HEAD advances and
IRQ_STATUS.JOB_DONE is set three cycles after the B handshake of that write.

Clearing CONTROL.ENABLE stops further descriptor requests, and a descriptor
requested before the clear is still read. Jobs already fetched run to
completion.

3.3 Epochs and commit
---------------------

An epoch is the content of the staging bank at a COMMIT: the scalars K to
IND_INVAL_LINES, the INST_COUNT instance records and the invalidate list.
The unit holds up to four epochs (two in the formal build) in slots.

A COMMIT write takes a free slot at once if there is one. The epoch gets the
sequence number EPOCH_CURRENT + 1 modulo 256, and EPOCH_CURRENT is updated in
the cycle the write is accepted. If every slot is live, the commit is held
pending, STATUS.COMMIT_PENDING is set, and it takes the first slot that is
released. A COMMIT is also held pending while EPOCH_CURRENT is 127 ahead of
the oldest epoch not yet retired (modulo 256), so that the sequence numbers
of unretired epochs never alias. EPOCH_CURRENT changes when a pending commit
takes its slot. When an epoch takes its slot, the epoch before it is
superseded.

From the COMMIT write until the epoch's copy into the lane tables and its
invalidations have finished, STATUS.STAGING_BUSY is set. While it is set, a
write to any staging register or to COMMIT is refused with SLVERR, sets
ERROR_STATUS bit 9, and changes nothing. Reads are always allowed. A write
that is accepted in the cycle before STAGING_BUSY is set belongs to the
epoch that the COMMIT captures only if it was accepted before the COMMIT
write (the slave accepts writes one at a time, so the order is the order of
acceptance).

A job names an epoch by its sequence number. Jobs are looked up one at a
time in ring order. A job is looked up once its descriptor has returned and
every older job has been bound or has failed, and its epoch is then compared
with the live slots.

* If a live slot has that number, the job is bound to it.
* Otherwise, if (seq - EPOCH_CURRENT) modulo 256 lies in 1 to 127, the epoch is
  in the future. The job waits, admitting no ray, until that epoch takes its
  slot, and it then binds to it. The jobs behind it in the ring are not
  looked up while it waits. A waiting job can fail as stalled (section
  3.3.1).
* Otherwise the epoch is retired. The job fails with status EPOCH_RETIRED,
  admits no ray, and sets ERROR_STATUS bit 8.

After reset EPOCH_CURRENT is 0 and no slot is live, so the first COMMIT
creates epoch 1 and a job naming epoch 0 fails.

Every ray of a bound job uses that epoch's parameters, instance records and
indirection table from admission to result, whatever commits happen meanwhile.

An epoch's slot is released when all of these hold: the epoch has been
superseded, every job posted before the next epoch took its slot (every ring
entry below RING_TAIL in that cycle) has been looked up, no job bound to it
is still admitting rays, and every ray admitted under it has had its result
accepted by the memory, which is when the result write's response has
returned. From then on the unit issues no further read of that epoch's
indirection table or of a brick through it, apart from brick and
indirection fills already in flight, and the slot can take a new epoch. A
job looked up later that names the epoch fails as for a retired epoch.

An epoch retires when its slot has been released and every older epoch has
retired. Epochs therefore retire in sequence order, at most one per cycle,
and EPOCH_RETIRED = s means that epoch s and every earlier epoch have
retired, so no ray of any of them remains. An epoch whose slot is released
while an older epoch is still live retires after that older epoch, even if
its slot has taken a new epoch meanwhile. At each retirement EPOCH_RETIRED
is updated and IRQ_STATUS.EPOCH_RETIRED is set.

Software may rewrite a brick slot at the present ATLAS_BASE once every
epoch that can reach it has retired, and must then name the slot in the
invalidate list of the next epoch that can reach it. A change of ATLAS_BASE
removes every cached brick instead (section 3.1, rule C4). The invalidate list (up to 16 atlas slots) and the
indirection range (IND_INVAL_BASE, IND_INVAL_LINES lines) of an epoch are
applied to the brick cache before any ray of that epoch is issued. A range
that reaches the top of the address space ends there and does not wrap to
address 0. An invalidation removes the cached copy and also discards a fill
of that slot or line that is in flight, so a later ray reads the new content
from memory. The list may also name a slot whose content has not changed,
which is then simply read again.

3.3.1 Stalled jobs
~~~~~~~~~~~~~~~~~~

Let W be a job that waits for a future epoch. Because the jobs behind W are
not looked up, an epoch that is superseded after a job behind W was posted
keeps its slot until W binds or fails. This holds whether or not the
descriptor of that job has been fetched, because only its lookup counts.
The slot of EPOCH_CURRENT is held as well, because only a later epoch can
supersede it. Once every epoch slot is
held in one of these two ways, no COMMIT can take a slot while W waits and W
can never bind.

W is stalled when both of these hold while it waits:

* every epoch slot is live, and
* since the first job behind W in the ring was posted, at least as many
  epochs as there are slots less one have taken their slots (three, and one
  in the formal build).

A take that creates the epoch of W binds W, also when that take completes
the condition, so W is stalled only while its epoch holds no slot.

A stalled job fails with job status EPOCH_STALLED and sets ERROR_STATUS bit
10. It admits no ray, closes and completes as any failed job does, and the
jobs behind it are then looked up in turn. A held COMMIT stays held until a
slot is released in the usual way. A waiting job that is not stalled is
not failed, however long it waits and also when no COMMIT follows, because
a later COMMIT can still create its epoch.

The status write of a stalled job is issued within 256 cycles of the latest
of these events, counting only cycles in which AWREADY and WREADY are not
held low by the memory:

* the last read data beat for its descriptor, ray records or candidate
  lists (the unit reads some of its rays ahead while it waits),
* the take that completes the condition above, which is the response of its
  COMMIT write when that COMMIT found a free slot, and for a held COMMIT no
  later than the response to the first read of EPOCH_CURRENT that returns
  its sequence number,
* the status write of the job before it in the ring.

A job that names at most EPOCH_CURRENT + 1 when it is posted is never
stalled, because the first epoch to take a slot after it is posted is its
own.

The outcome of W is set by the order in which RING_TAIL writes take effect
and epochs take their slots. It does not depend on when the unit fetches or
looks up W, because a job behind W is never looked up before W binds or
fails. A COMMIT that finds a free slot takes it at its own write, so that
order is the order of the register writes. A held COMMIT takes its slot at a
release, whose cycle software does not see, so for a job behind W posted
while a COMMIT is held either order can occur, and W can then end either
way. A reference model predicts EPOCH_STALLED from the condition above and
accepts both outcomes in that case.

The jobs behind W that name a live epoch bind when they are looked up if
that epoch still holds its slot, and otherwise fail with EPOCH_RETIRED. A
job whose epoch was superseded after the job was posted always binds,
because the job holds that slot until it is looked up. A job for an epoch
that was superseded before it was posted binds or fails depending on whether
that epoch's slot is released before the job is looked up, and both outcomes
can occur.

The following table gives five sequences in the full build from reset, with
CONTROL.ENABLE clear until the last step. Post means write the descriptor
and advance RING_TAIL past it. After each COMMIT, software waits for
STATUS.STAGING_BUSY to clear before the next staging write or COMMIT, apart
from the held COMMIT of S1.

==== ============================================== ==================================
Name Sequence                                       Outcome
==== ============================================== ==================================
S1   COMMIT (epoch 1). Post X for epoch 5 and Y1    X fails with EPOCH_STALLED. Y1, Y2
     for epoch 1. COMMIT (2). Post Y2 for epoch 2.  and Y3 bind and complete. The held
     COMMIT (3). Post Y3 for epoch 3. COMMIT (4).   COMMIT takes the first slot
     COMMIT, which is held. Set CONTROL.ENABLE      released, as epoch 5
S2   As S1 with X for epoch 6 and without the held  X fails with EPOCH_STALLED. Y1, Y2
     COMMIT                                         and Y3 bind and complete
S3   COMMIT (1). Post X for epoch 5 and Y1 for      X fails with EPOCH_STALLED once
     epoch 1. COMMIT (2). Post Y2 for epoch 2.      epoch 4 takes the free slot. Y1
     COMMIT (3). Set CONTROL.ENABLE. COMMIT (4).    and Y2 bind and complete. Epoch 5
     COMMIT (5)                                     is held and takes the first slot
                                                    released
S3a  As S3 without Y1 and Y2                        X binds to epoch 5 and completes
S4   COMMIT (1). Post X for epoch 4 and Y for       X binds to epoch 4 when COMMIT (4)
     epoch 1. COMMIT (2). COMMIT (3). Set           takes the last free slot. X and Y
     CONTROL.ENABLE. COMMIT (4)                     complete
==== ============================================== ==================================

S1, S2 and S4 end in the same way when CONTROL.ENABLE is set before the
first post, whatever the order in which the descriptors are fetched.

In S3 and S3a, X names EPOCH_CURRENT + 2 when it is looked up if the lookup
comes before COMMIT (4), and EPOCH_CURRENT + 1 if it comes later. The outcome
is the same in both cases.

3.4 Abort
---------

A write to ABORT names a ring index. If the job at that index is in flight,
its remaining rays are not admitted, its parked rays are woken, and each of
its admitted rays finishes at its next pass through the pipeline with status
ABORTED. The job completes with status ABORTED when the results of its
admitted rays have been written. Which rays finish normally and which are
aborted is decided by timing, so the order is free, but every admitted ray
has exactly one result. A ray that already failed at admission keeps its own
status.

If the job has been posted and not yet fetched (section 3.2), the abort is
remembered (one entry, which a later ABORT of another such job replaces),
and the job fails at its lookup (section 3.3) with status ABORTED, or
DESC_ERROR or EPOCH_RETIRED where those apply (section 4.1), admitting no
ray. An ABORT naming a completed job, or an index that holds no posted job,
has no effect. The index must name an entry of the ring (rule C10 of
section 10). ABORT is never refused, also while STAGING_BUSY is set.

A job's status code is fixed when its status write is queued, which is
after the response to the job's last result write and before the status
write's AWVALID. An ABORT that takes effect from the cycle before that
response (for a job without results, from the cycle before it closes) until
the AWVALID can give either code, and a later one does not change it.

An ABORT of a job that waits for a future epoch makes it fail with ABORTED,
admitting no ray. For a stalled job (section 3.3.1) the outcome depends on
the order. An ABORT that takes effect before the unit fails the job gives
ABORTED, and a later one leaves EPOCH_STALLED, which ranks above ABORTED.
Within the bound of section 3.3.1 a testbench must accept either code.

3.5 Statistics
--------------

The statistics counters exist in the full build. In the stripped build they
read as 0. Each is a 32-bit counter that wraps, cleared by reset and by a
write to STAT_CLEAR. An event within two cycles of a STAT_CLEAR write taking
effect may be counted on either side of the clear.

The following table gives the counters.

====== ============= ======================================================
Offset Name          Counts
====== ============= ======================================================
0x100  CYCLES        Cycles in which STATUS.IDLE is clear
0x104  STEPS         Steps completed, counted as each step ends, so that over a
                     run it is the sum of the step counts of the results
                     (section 4.4)
0x108  PASSES        Passes pushed into the pass FIFO, tokens included
0x10C  TWO_PASS      Steps whose selection needed two passes
0x110  REPLAYS       Replay pass groups issued
0x114  TOKENS        Copy tokens issued
0x118  LOOKUPS       Sampler lanes that looked up a brick
0x11C  HITS          Lookups served from the cache
0x120  MISSES        Lookups that missed (primary or merged, brick or indirection)
0x124  CONFLICTS     Lookups replayed for a bank conflict, a second primary miss,
                     a full MSHR file or a fill write
0x128  RAYS          Result writes, counted as each is queued, before its AWVALID
0x12C  FILLS         Brick and indirection fills completed
0x130  ADMITS        Rays admitted
0x134  COMMIT_WAIT   Cycles from the most recent commit taking its epoch slot
                     to the admission of the first ray under that epoch. It
                     counts while no such ray has been admitted and holds
                     its value afterwards
====== ============= ======================================================

Passes per step is PASSES / STEPS. The sample hit rate is
1 - MISSES / LOOKUPS, the fraction of lookups that found their line in the
cache. HITS / LOOKUPS is lower than that by the lookups that found their
line but were replayed for a conflict or a fill write.

3.6 Interrupt
-------------

IRQ_STATUS.JOB_DONE is set when a job completes, EPOCH_RETIRED when an epoch
retires and ERROR when an error sets an ERROR_STATUS bit that is 0, or one
that a write clears in the same cycle. ``irq_o`` is high while
(IRQ_STATUS & IRQ_ENABLE) is not zero. A write of one clears an
IRQ_STATUS bit, and an event in the same cycle as the clear sets it again.

4 Memory formats
================

All structures are little-endian. Word n is bytes 4n to 4n+3.

4.1 Job descriptor
------------------

A descriptor is 32 bytes on the ring, at RING_BASE + 32 * index.

==== ========================================================================
Word Content
==== ========================================================================
0    Ray array byte address, bits 4:0 ignored
1    Candidate list array byte address, bits 4:0 ignored
2    Result array byte address, bits 2:0 ignored
3    Ray count (0 is allowed)
4    [7:0] epoch sequence number, [31:16] job tag (not used by the unit)
5, 6 Reserved
7    Status word, written by the unit at completion
==== ========================================================================

The unit writes the status word once, as a 4-byte write, after every result
write of the job has been acknowledged. Bit 31 is DONE (always 1) and bits
7:0 hold the job status code. Bits 30:8 are 0.

The following table gives the job status codes. When several apply, the
highest in the table wins.

==== ============== =========================================================
Code Name           Meaning
==== ============== =========================================================
5    EPOCH_STALLED  The job waited for an epoch that could never take a slot
                    (section 3.3.1), no ray was admitted
4    WRITE_ERROR    A result write of the job answered an error
3    EPOCH_RETIRED  The job named a retired epoch, no ray was admitted
2    DESC_ERROR     The descriptor read answered an error, no ray was admitted
1    ABORTED        The job was aborted
0    OK             Every ray ran to its own end
==== ============== =========================================================

If the status write itself answers an error, ERROR_STATUS bit 6 is set and
the job still completes.

4.2 Ray record
--------------

Ray i of a job is 32 bytes at ray array + 32 * i.

==== ========================================================================
Word Content
==== ========================================================================
0-2  Origin x, y, z, s15.16
3    [15:0] direction x, [31:16] direction y, s1.14
4    [15:0] direction z, s1.14, [31:16] reserved
5    tmin, u15.16
6    tmax, u15.16
7    Ray ID (not used by the unit)
==== ========================================================================

The direction should have unit length. The unit does not normalize it.

4.3 Candidate list
------------------

The list of ray i is 32 bytes at list array + 32 * i. Byte 0 is the
candidate count and bytes 1 to 8 are the instance indices of candidates 0 to
7. Other bytes are ignored. A count above 8 or an index (among the first
count bytes) at or above the epoch's INST_COUNT makes the ray finish at
admission with status BAD_LIST, which takes precedence over EMPTY. An index
may appear more than once, and each occurrence is a candidate of its own.

4.4 Result
----------

The result of ray i is 8 bytes at result array + 8 * i.

===== =====================================================================
Bytes Content
===== =====================================================================
0     Visibility, 0 (full shadow) to 255 (fully lit)
1     Ray status code
2-3   Completed step count
4-7   Exit t, u15.16
===== =====================================================================

The following table gives the ray status codes and the other fields for
each.

==== ========== ============================ ================== =================
Code Name       Reason                       Visibility         Exit t
==== ========== ============================ ================== =================
0    LIT        t passed tmax                from the aperture  tmax
1    SHADOW     d < epsilon * t              0                  t of that step
2    STEP_LIMIT step count reached the limit from the aperture  t after the step
3    EMPTY      tmin >= tmax                 255                tmin
4    BAD_LIST   bad candidate list           0                  tmin
5    MEM_ERROR  read error on its ray, list, 0                  t when it stopped,
                or a brick or indirection                       0 if the ray
                line that it used                               record failed
6    ABORTED    its job was aborted          0                  t when it stopped
==== ========== ============================ ================== =================

EMPTY, BAD_LIST and a ray or list read error finish the ray with a step
count of 0. Other statuses report the steps completed.

4.5 Indirection table
---------------------

The indirection table of an epoch is an array of 16-bit entries at
IND_BASE. Entry and brick addresses wrap at 32 bits. Bit 15 is PRESENT and bits 14:0 are the atlas slot of the brick.
An entry is read with its whole 32-byte line (16 entries).

4.6 Instance record
-------------------

Instance n occupies the 16 words at 0x400 + 64 * n of the register space.

===== ========================================================================
Word  Content
===== ========================================================================
0-2   World box minimum x, y, z, s15.16
3-5   World box maximum x, y, z, s15.16
6     Brick margin, u15.16
7     [15:0] indirection offset in entries, [31:16] distance scale, u4.12
8     [15:0] m00, [31:16] m01 (transform coefficients, s5.10)
9     [15:0] m02, [31:16] m10
10    [15:0] m11, [31:16] m12
11    [15:0] m20, [31:16] m21
12    [15:0] m22, [18:16] log2 grid x, [21:19] log2 grid y, [24:22] log2 grid z
13-15 Translation x, y, z, s15.16
===== ========================================================================

The grid of an instance is 2^Lx by 2^Ly by 2^Lz bricks, L from 0 to 7, and
one grid unit is one brick. The box must contain the instance's geometry, and
the margin must not exceed the distance that a sample of the instance can
represent, so that a candidate beyond its margin may be bounded by its box
alone. The grid must extend at least the margin beyond the instance's
surface, so that every point outside the grid is at least the margin away
from the geometry. A margin at or above 2^31 is accepted. It selects every
existing candidate of the instance, because the compare of section 6.3 is
unsigned, and where it stands as the candidate's value (sections 6.4 and
6.5) it is read as a signed s15.16 number, which is negative, so that step
finishes the ray with SHADOW. In an epoch with smooth
blending, every instance's margin must also be at least
floor(R * R * Q / 2^32) + floor(E * TMAX / 2^16) for the largest TMAX of
the epoch's rays (section 6.7). Otherwise two box floors can blend below the
shadow threshold in open space, and the ray finishes with status SHADOW.

4.7 Brick
---------

A brick is 8 x 8 x 8 signed 8-bit distance samples over 7 x 7 x 7 cells,
512 bytes at ATLAS_BASE + 512 * slot, stored in bank order. Sample (x, y, z),
each 0 to 7, belongs to parity bank b = (x & 1) + 2 * (y & 1) + 4 * (z & 1)
and, within it, to row r = 2 * (z >> 1) + ((y >> 1) >> 1) and position
i = 4 * ((y >> 1) & 1) + (x >> 1). Beat n (bytes 32n to 32n + 31) holds
rows r = n & 7 of banks 4 * (n >> 3) to 4 * (n >> 3) + 3, and byte
8 * j + i of the beat is position i of row r of bank 4 * (n >> 3) + j. So
sample (x, y, z) is at byte offset

  32 * (8 * (z & 1) + r) + 8 * ((x & 1) + 2 * (y & 1)) + i.

5 Ray processing
================

5.1 Admission
-------------

The rays of a job are admitted in index order, and jobs in ring order, into
free general ray slots. A ray is admitted under its job's epoch. The number
of general slots is the ray field of CONFIG (256 in the full and stripped
builds, 64 in the layout build), and any general slot can hold a ray of any
epoch, so a single live epoch can have that many rays in flight.

Beyond the general slots there is one reserved ray slot per epoch slot (four
in the full build, so 260 slots in all). It holds only the first ray admitted
under each epoch that takes that epoch slot. That ray is admitted ahead of
the remaining rays of earlier jobs, so a new epoch starts without waiting for
a general slot to be freed. The reserved slot is always free when its epoch
slot is taken, because an epoch slot is reused only after its slot has been
released, which needs the result of every ray of its epoch. Every other ray
uses the general slots in the order above. If a COMMIT takes its epoch slot at once, and the first
job bound to that epoch was fetched and its first ray record and list were
read before the COMMIT, that ray is admitted within 16 cycles of the COMMIT
write's response. The unit reads ahead the first ray record and list of a
fetched job bound to an epoch that has admitted no ray, including a job that
waits for a future epoch. For a job posted before the COMMIT the bound
therefore holds when, at the COMMIT write's response, at most three older
jobs have not closed, at most 31 older jobs have not completed (15 in the
layout build, 7 in the formal build), and the job's descriptor, ray record
and list reads have returned. The number of closed jobs whose rays are still
in flight does not change the bound within that limit. A job further back in
the ring is admitted once it has been fetched and its reads have returned.

At admission the list is checked (section 4.3) and tmin is compared
with tmax. A ray that fails either check, or whose ray record or list read
answered an error, finishes without a step, with the status of section 4.4.
When several apply, a ray record read error wins over a list read error,
which wins over BAD_LIST, which wins over EMPTY.

5.2 Steps
---------

Each step of a ray computes the distance d to the scene at the ray's current
t by the rules of section 6, and then updates the ray by section 7. The first
step uses t = tmin. Steps of one ray are strictly sequential. Steps of
different rays are interleaved in an order that is free, and results are
written in the order in which rays finish, which is free.

A step samples its selected candidates in passes through the four sampler
lanes, and a step that selects five or more candidates takes two passes.
The rate in steps per cycle is therefore the pass rate divided by the passes
per step (section 3.5).

5.3 Exactly-once rules
----------------------

The following rules hold under every timing.

* Every admitted ray yields exactly one result, written once.
* Every read that a ray causes uses its admission epoch.
* No epoch retires while a ray admitted under it has no accepted result.
* A ray's t never decreases and its aperture never increases.
* In each step every candidate is counted exactly once, either as its box
  bound or as its sample.
* Results of a job are all acknowledged before its status word is written,
  and its completion (RING_HEAD and JOB_DONE) follows the status write's
  response (section 3.2).

5.4 Forward progress
--------------------

The brick cache serves one starved ray at a time ahead of the others, by the
priority turn of the design document (*Chiffonade-RTU design*, section 7.5).
A ray is starved from the first cycle in which a lane of its current step
blocks on a set with no way to give, finds no MSHR to allocate, loses the
cycle's allocation to the other cache, or is displaced by a fill beat for
the second time in the step, until that step ends. A step ends at the ray's
READY or DONE write-back, at the issue of its next STEP or FINISH group
(the cycle in which its first pass reaches the cache's line allocation
stage), or at the free of its slot. The turn goes round-robin over the ray
slots to the starved rays, so a starved ray takes it after at most one turn
of every other slot, and it keeps the turn until its step ends. Any ray's step
therefore completes within the bound W below, counted from the first cycle
in which the ray is starved. A ray that is never starved parks only on its
own fills and merges, each of which wakes it within F of the miss.

A turn serves the holder's pending lanes one at a time, lowest candidate
first. In each cache a lane waits for at most four events in series. The
first is a wait for an MSHR, which frees only after its own fill and the
next pass group of each waiter, or the group after it when a lane of that
group hit and replays. Every MSHR can already be reserved for another ray
when the holder's request is set, and such a reservation is allocated only
by that ray's next pass, so the first fill can start a pass later. The
second is a wait for a way of a set whose ways were taken meanwhile by MSHRs
allocated from later frees. The third is a second wait for an MSHR, because
a reservation that the holder's group carried while it blocked is released
at the end of that group. The fourth is the lane's own fill. Every wait of
the lane takes its record in that cache and replaces any other record of the
holder there, so the lane's MSHR counts the holder as a waiter and its line
stays until the lane is decided. Each event is followed by a pass of the
holder, which waits for its group in flight to return, for its place in the
ready round-robin and for the pipeline from the pick to the brick allocation
stage. An indirection line that the lane found resident is not pinned and
can be evicted while the lane waits in the brick cache, which costs one more
MSHR wait and one more way wait once per lane. An invalidate of a line that
the holder pins, which only a commit can cause, costs one more round. A
brick fill beat never displaces the served lane, so brick beats add no
passes to a turn. An indirection fill write that would meet the served
lane's indirection line read is held for one cycle, so a fill never leaves
the served lane pending. Only the first pass of each pass group of the
holder can hold a write, and it holds at most one. The hold delays that
fill's install, its MSHR free and its wake-up by one cycle. Beats that
arrive behind the held one are taken one cycle late until the indirection
beats pause, and a second hold within such a run drops the indirection
beat-ready, which stops the read channel for one cycle. Two holds are at
least 76 cycles apart, because the holder's next group comes a step loop
later and a new holder takes the turn only after the old one's write-back.
An indirection fill is one beat and at most 16 are outstanding, so at a
memory latency of 20 cycles or more no run of indirection beats lasts from
one hold to the next. A beat is then held at most once and is written two
cycles after it arrives, which the last term of F already allows, and the
beat-ready never drops. The bound still adds one cycle to each counted pass
of the holder (term Pb) as a margin, because a wake-up during the holder's
flight can send a group that the chain does not count, and that group can
hold a write too.

The figures assume the following of the memory, which the unit cannot
enforce:

* Read bursts return in the order of their AR handshakes, and the first
  beat of each is offered at most the memory latency after its handshake.
* A write response returns at most the memory latency after its W beat.
* AWREADY and WREADY are not held low while a result write waits, because a
  waiter finished by an error line pins its line until its result is
  written (term E).

The unit queues each cache's fill requests in the order of their MSHR
grants, and ``chf_mem`` grants fills ahead of the other reads, with one other
read after every four fill grants. A memory that returns bursts out of order
across IDs (section 2.1 allows it) keeps every result correct, but the
bound then depends on how long that memory can hold one burst back.

The following table gives the terms, with their figures for the full build,
the stripped build and the layout build at a memory latency of 200 cycles,
the step-rate target. Figures are in cycles and come from the stage
latencies and the step loop latency of the design document (sections 3.7,
3.9 and 7.1), its ready round-robin (section 4) and the MSHR, read and slot
counts of CONFIG.

==== ================================== =============================== ========== ========== ==========
Term Meaning                            Value                           Full       Stripped   Layout
==== ================================== =============================== ========== ========== ==========
S    Ray slots                          CONFIG                          260        260        68
G    Groups of 16 slots in the pick     ceil(S / 16)                    17         17         5
N    Picks ahead of a ready slot        15 + 16 (G - 1)                 271        271        79
R    Wait in the ready round-robin      2 N + 32                        574        574        190
L    Step loop with two passes          Step loop latency + 1           108        101        108
A    Pick to brick allocation stage     3 + 15 + 1 + 11 + 6             36         36         36
Pa   Pass of a woken ray                L + R + A                       718        711        334
Pb   Pass of the holder                 Pa + 1                          719        712        335
F    Fill, grant to last beat written   4 + 2 x 200 + 3 x 16 x 16       1,750      1,750      1,750
                                        + 36 x 16 + 2
E    Error waiter to its slot free      2 L + R + (S - 1) + 202         1,251      1,237      675
U    Fill to the free of its MSHR       max(2 Pa, E)                    1,436      1,422      675
Ra   Wait for an MSHR                   F + U + 2 + Pa + Pb             4,625      4,597      3,096
Rb   Wait for a way of the held set     F + U + Pb                      3,905      3,884      2,760
Rc   Own fill                           F + Pb                          2,469      2,462      2,085
K    Round of one lane in one cache     2 Ra + Rb + Rc                  15,624     15,540     11,037
C    Rounds of one lane                 Pb + 2 K + Ra + Rb              40,497     40,273     28,265
T    Turn                               8 C + L                         324,084    322,285    226,228
H    Hand-over                          2 + (S - 1)                     261        261        69
W    Wait of a starved ray, no commit   S (T + H)                       84,329,700 83,861,960 15,388,196
W1   Added by each commit               C + 16                          40,513     40,289     28,281
==== ================================== =============================== ========== ========== ==========

The terms are made up as follows. N holds 15 other members of the ray's own
group and one pick of each other group between two picks of its group. Every
pick can be followed by a record of two passes, and the pass FIFO can hold
32 passes ahead, which gives R. A counts the pick to the issue (3),
``chf_box`` (15), the pass FIFO (1), ``chf_xform`` (11) and ``chf_bcache``
up to its brick allocation stage (6). F allows 4 cycles from the grant to
the read request and the memory latency twice, once for the read entries
that the request waits for and once for its own burst. Ahead of its last
beat the read channel carries at most 52 bursts of 16 beats: the 32 reads
that can be outstanding at the request, 15 other fills and 4 other reads
granted ahead of it, and its own. At most 16 of them are brick fills, whose
beats take up to three cycles each at the banks. A beat is written two
cycles after it arrives at the earliest. A woken waiter pins a filled line
through its next pass group, and through one more when a lane of that group
hit and replays, which gives 2 Pa in U. Every pass of the holder is counted
as Pb, which adds the one-cycle hold of an indirection write that the pass
can cause. Ra holds two passes, Pa for the other ray that carries a
reservation granted before the holder's request and Pb for the holder's own
pass after its grant. E is the time for which a
waiter finished by an error line pins the line. Its group in flight returns,
it issues again, finds the error line and writes back, and its result then
waits behind up to S - 1 others in the done queue and for a write response
of 200 cycles. The slot free follows two cycles later. C holds the first
pass, one round in each cache and the MSHR and way waits of an indirection
line evicted during the brick wait. H is the registered pick and one dropped
pick for each other slot whose step ends in the cycle in which the pick
would land. A commit can invalidate a line that the holder pins, which costs
one round, and places 16 copy tokens ahead in the ready round-robin, which
gives W1.

The following table gives the probe by which a test counts and times turns.
It is a field of the statistics record of ``chf_bcache`` (``bcache_stat_t``),
present in every build.

============== ===== ==========================================================
Field          Width Meaning
============== ===== ==========================================================
``turn_start`` 1     A turn lands in this cycle
``turn_end``   1     The turn ends in this cycle (the holder's step ends or its
                     slot is freed)
``turn_slot``  9     The holder's slot, valid from the cycle after
                     ``turn_start`` while the turn is held
============== ===== ==========================================================

A testbench can check that every turn lasts at most T cycles, that no slot
takes the turn twice while another slot stays starved, and that the wait of
a starved ray is at most W cycles. The watchdogs of the testbench are set
from T and W.

6 Distance numerics
===================

6.1 Formats
-----------

The following table gives the fixed-point formats. A raw value is the stored
integer. sA.B is signed two's complement with B fraction bits, uA.B unsigned.

============= ======== =====================================================
Quantity      Format   Raw value of x
============= ======== =====================================================
Position, d   s15.16   x * 2^16, 32 bits
t, tmin, tmax u15.16   x * 2^16, 32 bits
Direction     s1.14    x * 2^14, 16 bits
Coefficient   s5.10    x * 2^10, 16 bits
Dist scale    u4.12    x * 2^12, 16 bits
k             u8.8     x * 2^8, 16 bits
epsilon       u0.16    x * 2^16, 16 bits
Step scale    u1.15    x * 2^15, 16 bits
Aperture      u1.16    x * 2^16, 0 to 65536
============= ======== =====================================================

Below, capital letters are raw values and FIX_MAX = 2^31 - 1.

6.2 Position
------------

For each axis a, P_a = O_a + floor(T * DIR_a / 2^14), kept as a 32-bit two's
complement value (it wraps). Scenes keep positions within the s15.16 range.

6.3 Box bound and selection
---------------------------

For candidate c with instance n (box MIN, MAX, margin MARGIN), for each axis

  E_a = max(MIN_a - P_a, P_a - MAX_a, 0)

computed exactly (33 bits). Then

  B = min(FIX_MAX, max(E_x, E_y, E_z, floor(9 * (E_x + E_y + E_z) / 16)))

is a lower bound of the Euclidean distance from the position to the box,
because 9/16 is less than 1/sqrt(3). Candidate c is selected when B <= MARGIN.
Candidates at or above the list's count do not exist. The box floors
F1 <= F2 are the two smallest values of B over the existing candidates that
are not selected. F2 is FIX_MAX when fewer than two of them are not
selected, and F1 is FIX_MAX when none is.

6.4 Grid transform
------------------

For a selected candidate, the grid coordinate on axis a is

  G_a = floor((M_a0 * P_x + M_a1 * P_y + M_a2 * P_z) / 2^10) + TR_a

exactly (41 bits), where M are the raw coefficients and TR the raw
translation. G is s.16 in grid units. The candidate is outside its grid if,
on any axis, G_a < 0 or G_a >= 2^(16 + L_a). An outside candidate's value is
its MARGIN, as for an absent brick (section 6.5). The box bound would be wrong
here, because a point can lie inside a rotated instance's world box and far
from its grid, where B = 0 would read as a hit.

Otherwise the brick index is I_a = G_a >> 16, the fraction is
F_a = G_a & 0xFFFF, and with S_a = 7 * F_a the in-brick cell is
C_a = S_a >> 16 (0 to 6) and the weight is W_a = (S_a >> 8) & 0xFF.

6.5 Indirection
---------------

The brick's entry index is

  N = ind_offset + I_x + (I_y << L_x) + (I_z << (L_x + L_y))

and the entry is the 16-bit word at IND_BASE + 2 * N of the ray's epoch. If
PRESENT is clear, the candidate's value is its MARGIN. Otherwise the brick is
atlas slot entry[14:0].

6.6 Trilinear sample
--------------------

Let s(a, b, c), with a, b and c each 0 or 1, be the sample at brick position
(C_x + a, C_y + b, C_z + c), a signed 8-bit value. With U_a = 256 - W_a,

  X(b, c) = s(0, b, c) * U_x + s(1, b, c) * W_x
  Y(c)    = X(0, c) * U_y + X(1, c) * W_y
  V       = floor((Y(0) * U_z + Y(1) * W_z) / 2^8)

all exact. V is the interpolated sample with 16 fraction bits. The
candidate's value is the distance

  D = floor(V * DSCALE / 2^12)

where DSCALE is the instance's distance scale. A brick line whose fill
answered an error gives no value. The ray finishes with status MEM_ERROR at
the end of the pass group that sampled it.

6.7 Step distance
-----------------

The values of the step are the value of every selected candidate and the two
box floors F1 and F2. Without smooth blending (stripped build, or
BLEND_RADIUS = 0) the step distance is their minimum, d = m1, and F2 has no
effect.

With smooth blending, let m1 <= m2 be the two smallest values of that
multiset. With R = BLEND_RADIUS bits 19:0 and Q = BLEND_FACTOR,

  Z = max(R - (m2 - m1), 0)
  D = m1 - floor(Z * Z * Q / 2^32)

exactly. The blend is order-independent, so the order in which candidates
are sampled does not change the result. The higher bits of BLEND_RADIUS
are stored but not used.

D does not exceed the blend of the true distances, because the blend is
nondecreasing in m1 and in m2 and the two smallest of a set of lower bounds
are lower bounds of the two smallest true values. This holds while
(2R - 1) * Q < 2^32, which the raw value of q = 1/(4r), floor(2^30 / R),
meets. A larger Q can make D fall as m1 rises, and the bound then does not
hold.

The blend can lower D below the smallest of its values by up to
floor(R * R * Q / 2^32), also where both values are box floors or MARGIN
values and no geometry is near. The margin rule of section 4.6 keeps such a
step above the shadow threshold.

7 Cone step
===========

7.1 Inputs
----------

A step has the ray's raw T, TMAX, its completed step count n, its aperture A
(65536 at admission), the previous step's distance DP, and the step
distance D. The epoch gives K, E (epsilon), LIMIT and S (step scale).

7.2 Order of checks
-------------------

The step is computed in this order.

1. If D < floor(E * T / 2^16), the ray finishes with status SHADOW and
   visibility 0. The step count becomes n + 1 and the exit t is T. A ray
   that starts inside geometry has D < 0 at its first step and finishes
   here.
2. Otherwise y and h are computed (section 7.3) and the aperture is updated
   (section 7.4).
3. The step count becomes n + 1 and T' = T + floor(S * D / 2^15), computed
   in 34 bits.
4. If T' > TMAX, the ray finishes with status LIT, exit t TMAX.
5. Otherwise, if n + 1 >= LIMIT, the ray finishes with status STEP_LIMIT,
   exit t T' (which is at most TMAX, so it fits 32 bits).
6. Otherwise T becomes T' and the ray takes another step.

LIMIT = 0 behaves as LIMIT = 1.

7.3 y and h
-----------

At the first step (n = 0), and whenever D >= 2 * DP, Y = 0 and H = D.
Otherwise

  Y = floor(D * D / (2 * DP))
  H = floor(sqrt(D * D - Y * Y))

where sqrt is the exact real square root. Then 0 <= Y <= D, so H is real
and not negative. The unit computes both with reciprocal and square-root pipelines
that return these exact floors.

7.4 Aperture
------------

If T - Y > 0,

  A = min(A, 65536, floor(K * H * 2^8 / (T - Y)))

otherwise (a grazing step with t - y <= 0) A is unchanged. DP becomes D.

7.5 Visibility
--------------

For LIT and STEP_LIMIT the visibility is floor((A * 255 + 2^15) / 2^16),
0 to 255.

7.6 Precision
-------------

The rules above are exact, and the results differ from those of real
arithmetic mainly through the trilinear weight of section 6.4. W keeps 8 of
the 16 fraction bits of S, so each weight is below the exact cell fraction by
less than 1/256. The sample V is then within (Dx + Dy + Dz) / 256 sample units
of its value at exact weights, where Da is the largest difference between two
samples of the cell along axis a. For a field of unit gradient this is below
sqrt(3) / 256 of a cell in world units.

The aperture is proportional to H / (T - Y), so the relative error of d enters
the visibility directly where d is a small fraction of a cell. A ray that
passes a surface at 0.2 to 0.5 cells can therefore end 3 to 4 LSB of
visibility away from a model with exact weights. In the baked case
``shapes_small.scene`` (cell 0.05) three of 96 rays do so. At their parting
step d is 0.013 to 0.023, and the weights move it by 1.0 to 1.4%
(0.00015 to 0.00022, against the bound of 0.00034). With the weights
truncated as in section 6.4, a float64 model agrees with the unit within
1 LSB on every ray of that case.

8 Errors
========

The following table gives every error and its effect. Each sets its sticky
bit in ERROR_STATUS. It also sets IRQ_STATUS.ERROR if the bit was 0 or a
write clears the bit in the same cycle (section 3.6).

=== ============== ============================================================
Bit Name           Cause and effect
=== ============== ============================================================
0   DESC_READ      Descriptor read answered an error. The job fails with
                   DESC_ERROR and no ray admitted
1   RAY_READ       Ray record read answered an error. That ray finishes with
                   MEM_ERROR at admission
2   LIST_READ      Candidate list read answered an error. That ray finishes
                   with MEM_ERROR at admission
3   BRICK_READ     Brick fill answered an error on any beat. The line is kept
                   as an error line, and every ray whose step samples it
                   finishes with MEM_ERROR at the end of that step. The line
                   stays until it is evicted or invalidated, or until
                   ATLAS_BASE changes (section 3.1)
4   IND_READ       Indirection fill answered an error. Handled as bit 3 for
                   every ray that needs an entry of that line, except that
                   an ATLAS_BASE write keeps the line
5   RESULT_WRITE   A result write answered an error. The job completes with
                   WRITE_ERROR
6   STATUS_WRITE   A status write answered an error. The job still completes
7   BAD_LIST       A ray finished with BAD_LIST
8   EPOCH_RETIRED  A job named a retired epoch
9   REG_REFUSED    A register write was refused with SLVERR
10  EPOCH_STALLED  A job failed with EPOCH_STALLED
=== ============== ============================================================

Only rays that use failed data fail. A ray that waited on a line and left
before the fill failed is unaffected, and so is the ray that next uses its
slot.

9 Ordering where requests meet
==============================

The following table gives the outcome wherever two requests can meet on one
address or resource. "Free" means that the order is decided by timing and a
testbench must accept either.

=============================================== =================================================
Meeting                                         Outcome
=============================================== =================================================
Lanes of one pass on one entry of a sub-bank    Served by one read
Lanes of one pass on different entries of one   Two entries are read, taken in lane order. A
sub-bank                                        lane that needs a third entry in any bank
                                                replays. Results are unchanged
Fill beat and lanes on a sub-bank that it       The beat yields for at most one counted
writes                                          cycle, then writes, and those lanes replay.
                                                Every lane that hit on the sub-bank holds the
                                                beat off, a lane that replays for a third
                                                entry included. A cycle in which the beat
                                                waits while the served lane of the priority
                                                ray (section 5.4) is one cycle from its bank
                                                read is not counted, so that lane is never
                                                displaced
Two lanes missing on two bricks in one cycle    One MSHR is allocated, the other lane replays
Lookup in the cycle a fill ends                 The lookup sees the line valid (a hit), or, if
                                                it merged, the ray is woken in the same cycle
                                                and can be a waiter of that fill (next rows)
Primary miss in a set holding a line filled     The line is not evicted before every waiter
for rays that have not looked it up             of its fill has issued its next pass group,
                                                and the group after it when a lane of that
                                                group hit and replays, or been freed, or the
                                                line is invalidated. A woken waiter's next
                                                pass finds the line, and a lane of it that
                                                replays for a bank conflict or a fill beat
                                                finds the line again once. A lane that
                                                replays in the following group too looks up
                                                again and can miss. The priority ray's lines
                                                stay until its served lane is decided
                                                (section 5.4), and then as the lines of any
                                                waiter
Lanes of one pass group missing on several      The ray is a waiter of one MSHR of each cache,
lines of one cache                              taken from the first pass of the group that
                                                merges into or allocates one (which one of
                                                that pass is free). Its other missing lanes
                                                stay pending and look up again when it is
                                                woken. A group that would wait while the ray
                                                still holds the wait of an earlier group
                                                keeps that wait. The ray is made ready at
                                                once if that wait's line has filled, and is
                                                otherwise woken by its fill. A wait of the
                                                priority ray's served lane replaces the
                                                earlier wait instead (section 5.4)
Wake-up in the cycle a ray's pass group returns The ray becomes ready, never parked for ever
Wake-up for a slot that was freed               Ignored; the next ray in the slot is unaffected
Invalidate against a fill in flight             The fill is discarded and its waiters replay;
                                                they read memory again
Fill of a line whose rays all left              The line is installed normally
ATLAS_BASE write after a COMMIT that took its   Refused with SLVERR until the epoch's copy
slot                                            tokens have left the pipeline (section 3.1)
ATLAS_BASE write while a COMMIT is held         Taken. The held epoch's invalidate list is
pending                                         applied when its COMMIT takes a slot
Primary miss with every way of its set held by  The ray parks until a way is given back (a
live MSHRs or filled lines not yet looked up    poison, or a filled MSHR freed), which wakes
                                                every such ray. A way given back in the set
                                                held for the priority ray goes to that ray,
                                                and no other ray allocates there meanwhile.
                                                The ray is starved, and the bound of section
                                                5.4 holds
Primary miss with every MSHR live or filled     The ray waits for a free MSHR, which is
                                                reserved for one waiting ray, round-robin.
                                                While the priority ray's served lane waits
                                                on a full file and the ray holds no
                                                reservation, a free MSHR is reserved for it
                                                ahead of the others. Its next pass group
                                                allocates it or releases it at its end
Turn pick in the cycle its slot is freed, or    The pick is dropped and made again from the
its step ends                                   flags of the next cycle
Several rays starved at once                    The turn goes to them in slot order, starting
                                                after the slot that held it last
Way given back in the held set in the cycle     The way is the priority ray's. No other ray
the hold is set or moved                        allocates in the held set from the cycle after
                                                the block that set it
Ray joining those waiters in the cycle an MSHR  The ray can be picked for that MSHR, which
frees                                           stays free and unreserved until a waiter is
                                                picked. The same holds for the priority
                                                ray's request set in that cycle
Reservation not used by its ray's next pass     It passes to another waiting ray, which is
                                                woken
Abort of a job whose rays wait on a full MSHR   Each aborted ray leaves the full-file waiters
file, with their results held by write          with its finish pass, so no freed MSHR is
back-pressure                                   reserved for it and the other waiters get
                                                every freed MSHR
Fill response for an invalidated (poisoned)     The data is dropped. A new miss on the slot
MSHR                                            reads memory again into a fresh MSHR
Commit while every slot is live, also during    Held pending until a slot retires
an abort
Staging write or COMMIT while STAGING_BUSY      SLVERR, nothing written
ABORT in the cycle a ray of that job finishes   Free: the ray finishes normally or ABORTED,
                                                exactly one result
Result writes against a job's status write      The status write follows every result write
                                                response of its job
Result writes of different jobs                 Free order; each job's status after its own
Status writes of different jobs                 Ring order, without waiting for the response
                                                to the previous one
Completion table full at a descriptor fetch     The fetch waits for the oldest job to complete
ABORT of a closed job not yet completed         Its rays in flight finish ABORTED, and the job
                                                takes ABORTED by the precedence of section 4.1
                                                unless its code has been fixed (section 3.4)
Two epochs ready to retire in one cycle         Reported one cycle apart, older first
Slot released behind an older live epoch        The slot can take a new epoch, and the
                                                retirement is reported after the older one's
=============================================== =================================================

Each parity bank of the brick cache (section 4.7) has one sub-bank per way,
and every sub-bank serves two entries per cycle. Row r of the line of set s
in way w is entry (s, r) of sub-bank (w + r + s) mod W of its bank, where W
is the way count (CONFIG) and s is the brick's slot modulo the set count
(16). Lanes are placed in lane order, and a lane that replays takes no entry.
Fill beat n of a line writes entry (s, n & 7) of one sub-bank in each of the
banks 4 * (n >> 3) to 4 * (n >> 3) + 3.

A primary miss takes as its victim the lowest-numbered way of its set that
holds no valid line and that no live or filled MSHR holds. Where there is
none, it takes the first way at or after the set's pointer that no MSHR
holds, counting up modulo W. Each set's pointer is zero after reset and is
set to the way after the victim at every allocation in that set. The
victim way fixes the sub-bank rows of the line, so it decides which lanes
replay and the counts of HITS, CONFLICTS, REPLAYS and PASSES.

10 Software contract
====================

The unit gives a defined outcome to every breach of this specification that
it checks: a refused register write (section 3.1), an out-of-range field
that is clamped or ignored, a failed job (sections 3.3 and 4.1) or a failed
ray (section 4.4). The rules below are not checked by the unit, and software
must keep them. A breach of C1 to C7 does not stop the unit, but the results
and status words that it writes are then not specified.

The following table gives the rules that software must keep.

===== =====================================================================
Rule  Content
===== =====================================================================
C1    At most 2^RING_SIZE - 1 jobs are posted and not completed, and
      RING_TAIL moves forward only, over entries whose descriptors are
      written (section 3.2)
C2    A descriptor, and the ray records and candidate lists of its job,
      are not changed from its posting until the job completes
C3    The result array and status word of a job in flight do not overlap
      the ring, any ray or list array, indirection table or brick in use,
      or the result array of another job in flight
C4    A brick slot at the present ATLAS_BASE is rewritten only after every
      epoch that can reach it has retired, and it is then named in the
      invalidate list of the next epoch that can reach it (section 3.3).
      Neither is needed when the slot is rewritten while STATUS.IDLE is
      set and a write that changes ATLAS_BASE is taken before the next job
      is fetched (section 3.1)
C5    An indirection line that a live epoch can read is not changed, and
      a changed line is covered by the indirection range of the next epoch
      that reads it, which does not wrap (section 3.3)
C6    Each instance record meets the box, margin and grid rules of
      section 4.6, so that the box bound and the margin value are lower
      bounds of the true distance
C7    Ray directions have unit length and positions stay within the s15.16
      range (sections 4.2 and 6.2)
C8    A job that names a future epoch is followed by the COMMITs that
      create it, or by an ABORT, because the unit waits for it without a
      time limit unless it is stalled (section 3.3.1)
C9    The memory answers every AXI request of the master (section 2.1)
C10   An ABORT names an entry of the ring (section 3.4)
===== =====================================================================

With C1 broken, a RING_TAIL write can make the ring look empty while jobs
are posted, and the unit then fetches none of them. With C8 broken, the ring
waits behind the job until software ends it with an ABORT. With C9 broken,
the jobs that need the missing response never complete. With C10 broken, the
ABORT aborts the closed job, if there is one, whose index equals its value
modulo the ring size. Otherwise it can take the place of the remembered
ABORT, and it then aborts no job unless RING_SIZE is enlarged.
