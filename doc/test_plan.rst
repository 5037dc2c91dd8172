==============================
Chiffonade-RTU top-level tests
==============================

1 Testbench
===========

The top-level testbench drives ``chf_top`` at its ports only. It is written
from the interface specification, and every expected value comes from its
own reference model. One harness serves the full and the stripped build,
because it reads the smooth-blending and statistics bits of CONFIG after
reset and adapts the model and the statistics checks to them.

1.1 Structure
-------------

The harness ``dv/top/tb_chf_top.sv`` instantiates the unit with its default
parameters, the two protocol checkers and the cover groups. The classes sit
in the package ``chf_tb_pkg`` under ``dv/tb``.

The following table lists the components.

===================== ======================= ==================================================
Component             File                    Function
===================== ======================= ==================================================
Interfaces            ``chf_tb_if.sv``        Clock, reset, cycle count, irq and the four port
                                              structs
AXI4 memory           ``chf_axi_slave.svh``   Slave on the 256-bit master, sparse memory,
                                              latency, reordering, back-pressure, faults
Memory and write log  ``chf_mem_model.svh``   Beats, error ranges, slow ranges, forbidden
                                              ranges and every write with its cycles
AXI4-Lite master      ``chf_axil_master.svh`` Register reads and writes with response codes,
                                              interrupt monitor
Reference model       ``chf_ref_model.svh``   Epoch contents and the bit-exact ray model
Scene builder         ``chf_scene.svh``       Baked spheres, boxes and tori, instances, rays
                                              and candidate lists
Scoreboard            ``chf_scoreboard.svh``  Jobs, ring, epoch log, priority turn log and
                                              every check on results, status words,
                                              completion and turns
Environment           ``chf_env.svh``         Register sequences, commits, job posting and
                                              end-of-test checks
Scene loader          ``chf_scene_file.svh``  Test ``scene``, expected results and dumps
Tests                 ``chf_tests*.svh``      Directed, random and performance tests
AXI4 checker          ``chf_axi_checker.sv``  Concurrent assertions on the master port
AXI4-Lite checker     ``chf_axil_checker.sv`` Concurrent assertions on the register port
Pipeline probe        ``chf_probe.sv``        Bound into ``chf_top`` on the inter-unit wires:
                                              pass groups, write-backs, admissions, slot frees,
                                              token requests, cache events and brick fills
===================== ======================= ==================================================

1.2 Timing
----------

Every testbench output changes on the falling clock edge, and the
testbench samples the ports one time step later, when the unit's
combinational outputs have settled. A handshake sampled then completes at
the next rising edge. All cycle numbers that the checks compare are taken
at this sampling point, so they are consistent across the channels.

The reset is asserted between clock edges, held for 4 to 12 cycles and
released on a falling edge. Non-reset storage starts random, because the
build runs with ``+verilator+rand+reset+2`` and ``--x-initial unique``.
Random decisions use a generator seeded from ``+seed``. Constrained
``randomize()`` is not used, because it is too slow for per-cycle work.

1.3 Reference model
-------------------

The model captures the staging bank at every accepted COMMIT as an epoch
with the sequence number the unit will give it. A ray is predicted when its
result arrives, under the epoch that its job names, from the memory as it
is then. This is exact because software rewrites bricks only after the
epochs that reach them have retired. The model follows the admission
checks, box bound and selection, grid transform, indirection, trilinear
sample, distance scale, smooth blend (only in a build with smooth blending
and a nonzero BLEND_RADIUS), cone step and visibility, each formula next to
a comment naming its section. It records the trajectory of t, the bricks and
indirection lines used and the numeric cases reached. Error ranges in the
memory model make it predict MEM_ERROR for a ray that uses a failing line.
A test can also name brick slots and indirection lines that stay cached as
error lines after the memory has been repaired. A write that changes bits
31:9 of ATLAS_BASE drops the named slots and keeps the named lines.

The job status is predicted from the register writes and reads. A COMMIT
takes its slot at its write when fewer taken epochs than slots have not been
read back as retired. Otherwise its take is known once STATUS shows
COMMIT_PENDING clear or EPOCH_CURRENT shows its number. A
job waiting for a future epoch is predicted EPOCH_STALLED when its epoch lies
beyond the count of takes at the posting of the first job behind it plus the
slots less one (the slots alone when no epoch had been taken). With a COMMIT
held at that posting, the count is tried with and without it, and where the
two disagree both EPOCH_STALLED and binding are accepted.

1.4 Checks
----------

The scoreboard decodes every write from its strobes. Eight strobed bytes
are a result, the top four bytes of a ring entry are a status word, and any
other write is an error.

The following table lists the checks.

============================== =====================================================================
Check                          Rule
============================== =====================================================================
Result value                   Equal to the model under the job's epoch. A ray of an aborted job may
                               instead be ABORTED with visibility 0 and the step count and t of a
                               step boundary of its own trajectory, unless it failed at admission
Exactly once                   Each result address is written once, before the job's status word,
                               and the written rays of a job form a prefix of its array
Status word                    DONE set, bits 30:8 clear, and the code from the job's history:
                               EPOCH_STALLED, WRITE_ERROR, EPOCH_RETIRED, DESC_ERROR, ABORTED or OK
Status order                   The status write is presented after the response of every result
                               write of its job
Completion                     RING_HEAD passes jobs in ring order, each after its status response
Retirement                     EPOCH_RETIRED = s retires s and every older epoch, and its value never
                               goes back. Each such epoch has a later commit, every job bound to it
                               has every result accepted, and no result of its jobs is accepted
                               after the read that reported it
Interrupt                      In ``stress``, a move of RING_HEAD or EPOCH_RETIRED since the last
                               clear finds its IRQ_STATUS bit set, and irq_o is high while an enabled
                               bit is set. In the ``commit_many_jobs`` tests, every rise of irq_o
                               for JOB_DONE finds RING_HEAD moved since the read before the last
                               clear
ERROR_STATUS                   Every bit caused by an observed event is set, no bit outside the
                               test's allowed faults is set, and IRQ_STATUS.ERROR follows it
AXI4 master                    Stable payload while not ready, INCR, size 5, aligned, at most 16
                               beats, no 4 KB crossing, distinct outstanding ARIDs, single-beat
                               writes with AWID 0, result or status strobes, B always accepted,
                               R never held off for 4,096 cycles, idle in reset
AXI4-Lite slave                Stable R and B while not ready, B only after AW and W, R only after
                               AR, OKAY or SLVERR only
Watchdog                       A test that runs past its cycle budget fails
============================== =====================================================================

1.5 Memory knobs
----------------

The memory model's default is a fixed read latency of 200 cycles with no
back-pressure. Tests change it through the knobs below.

==================== ================================================================
Knob                 Effect
==================== ================================================================
``read_latency``     Cycles from AR to the first beat, 200 by default
``random_latency``   Latency drawn per burst between ``latency_min`` and
                     ``latency_max``
``reorder``          Ready bursts are returned in random order across IDs
``interleave``       Beats of different IDs may interleave
``*_pct``            Per-cycle probability of AR, AW and W ready and of R and B valid
``b_latency``        Cycles from a paired write to its B, up to ``b_latency_max``
``hold_writes``      AW and W ready held low until cleared
``hold_period``      AW and W ready held low for ``hold_length`` cycles every period
Error range          SLVERR or DECERR on reads or writes of an address range
Slow range           A fixed latency for reads of an address range
Forbidden range      Any read of the range after a given cycle is an error
``capture_at_ar``    Read data is taken at AR, so a later rewrite stays invisible to
                     a fill already in flight
Read hold            Reads of an address range accepted while the hold is set wait until
                     the test releases them, one at a time oldest first or all at once
``log_reads``        Every read burst is kept with its AR and last-beat cycles
==================== ================================================================

1.6 Priority turns
------------------

The scoreboard keeps one log of the priority turn in every test. The probe
feeds it once a cycle from the fields ``turn_start``, ``turn_end`` and
``turn_slot`` of the cache's statistics record and from the admissions and
write-backs (interface specification, section 5.4). The bound T comes from
``chf_turn_bound_pkg::turn_terms`` with the inputs in the following table.

============== ==========================================================================
Input          Source
============== ==========================================================================
Ray slots S    Rays field plus epoch slots field of CONFIG, read at setup, or at the end
               of a test that never read it
Step loop      ``step_loop`` of the smooth-blending bit of CONFIG (107 or 100 cycles)
Memory latency The largest latency that the memory model has been set to give since the
               start of the test, never below the default of 200 cycles
============== ==========================================================================

The memory latency is the larger of the read latency and the write response
delay. The read latency is ``read_latency``, or ``latency_max`` under
``random_latency``, or the latency of a slow range. The write response delay
is ``b_latency_max`` or ``b_latency``. A read taken by a read hold counts
from its AR until its release, and a write hold adds its length to the
write response delay. Random ready and valid gaps (the ``*_pct`` knobs) and
reordering have no maximum and are not counted, so a test that uses them is
checked at its set latency only. A turn over T in such a test must first be
compared with the delays that the memory really gave.

The following table gives the checks. Each one fails the test with the
cycle, the slot and the figures of the bound.

============= =========================================================================
Check         Rule
============= =========================================================================
Turn length   No turn lasts more than T cycles from its ``turn_start`` cycle. A turn
              fails in the cycle in which it passes T, and a turn still held at the
              end of the test counts up to then
One holder    A turn lands only while none is held, ends only while one is held, and
              keeps its ``turn_slot`` from the cycle after the landing
Turn per step A slot takes at most one turn in each of its steps. Between two landings
              for one slot the probe must see a READY or DONE write-back or an
              admission of that slot, no earlier than four cycles before the first
              landing, because the cache can see the step end that late
============= =========================================================================

Whether a ray is starved is decided inside the cache, and the probe sees it
only for the holder, which is starved from the landing of its turn until its
step ends and the turn with it. The fairness rule of the interface
specification (no slot takes the turn twice while another slot stays
starved) is therefore checked in the form that the probe can see, by the
rows One holder and Turn per step. The order in which the turn passes among
starved rays that have not yet held it cannot be seen at the top level. The
unit bench ``dv/unit/bcache_turn`` checks it, because its cases know which
rays they have starved.

The wait W of a starved ray is not checked directly, because it is longer
than any run. In the layout build W is 15,388,196 cycles at a memory latency
of 200 (interface specification, section 5.4) and stays above 13,000,000
even at a latency of 0, and the other builds have about four times as many
slots. The largest cycle budget of the lists is 12,400,000 (``stress`` with
1,500 actions in ``soak.list``), so a run ends on its watchdog before a step
could reach W. The two checks imply W instead. Every turn lasts at most T,
and under the fairness rule a starved ray takes the turn after at most one
turn and one hand-over H of every other slot, so its step completes within
S (T + H), which is W.

2 Running
=========

A test is selected with ``+test=<name>`` and seeded with ``+seed=<n>``. It
ends by printing ``TEST PASSED``, or ``TEST FAILED`` followed by ``$fatal``.
The list ``dv/top/tests.list`` holds the regression, one test per line as
``<test> <seed> [plusargs]``, ``dv/top/perf.list`` holds the long
performance runs and ``dv/top/soak.list`` the long ``stress`` runs of
``make soak``, on both builds. The build and run commands are the following.

.. code-block:: sh

   verilator -f rtl/chf_full.f -f dv/top/files.f --top-module tb_chf_top \
     --binary --timing --assert --x-assign unique --x-initial unique -O2
   obj_dir/Vtb_chf_top +verilator+rand+reset+2 +verilator+seed+1 +test=single_job +seed=1

The following table gives the plusargs.

========================= =============================================================
Plusarg                   Effect
========================= =============================================================
``+test=<name>``          Test to run, ``single_job`` by default
``+seed=<n>``             Seed of every random choice
``+budget=<cycles>``      Replaces the test's cycle budget
``+error_limit=<n>``      Errors before the test stops, 20 by default
``+verbose``              Prints every result
``+trace``                Prints every model step
``+bp``                   Random test with write holds on top of random back-pressure
``+rays=<n>``             Ray count of ``perf`` and ``commit_perf``
``+small_jobs=<n>``       Small jobs of the ``commit_many_jobs`` tests, 16 by default
``+older_jobs=<n>``       Older jobs ahead of the new epoch's job there, 3 by default, and
                          in ``commit_window_wrap``, where the seed sets it
``+unclosed_jobs=<n>``    Older jobs of ``commit_window_wrap`` not closed at the COMMIT,
                          1 to 3
``+job_rays=<n>``         First n rays of each job of the overlap tests
``+short``                Short windows for the performance tests in the regression
``+scene=<path>``         Scene case for test ``scene``
``+dump=<path>``          Unit results of test ``scene``
``+model_dump=<path>``    Model results of test ``scene``, same format
``+model_only``           Test ``scene`` runs the model alone, without register traffic
``+stripped``             Model without smooth blending, with ``+model_only``
``+late_commit``          ``stall_free_slot`` and ``bind_free_slot`` write COMMIT (4) after
                          the lookup of X
``+early_enable``         ``stall_own_take`` sets ENABLE before the first post instead of
                          before COMMIT (4)
``+stress_actions=<n>``   Driver actions of ``stress``, 300 by default
``+stress_wait_jobs``     ``stress`` reuses a slot only after the jobs of its epochs have
                          also completed, so that a retirement fault does not spread into
                          the results
========================= =============================================================

3 Tests
=======

Each test builds its own scene and epochs, runs its jobs to completion and
ends with the scoreboard, ERROR_STATUS and completion checks. A test also
fails when its stimulus did not reach the case that it targets, judged from
the model's record of each ray.

3.1 Normal operation
--------------------

The following table lists the tests of normal operation.

================= ==========================================================================
Test              Stimulus and checks
================= ==========================================================================
regs              ID, CONFIG fields, reset value of every register, read-write fields
                  with undefined bits at 0, SLVERR and ERROR_STATUS bit 9 on read-only and
                  unmapped offsets, the 4 KB alias, INST_COUNT above 16, write-only reads,
                  RW1C on ERROR_STATUS and IRQ_STATUS, irq level, STAT_CLEAR
irq               JOB_DONE without and with enable, irq after the status response, clear,
                  EPOCH_RETIRED on the second commit, ERROR from a BAD_LIST ray
single_job        One job of 32 rays on a random scene
multi_job         Six jobs of 16, 0, 24, 1, 40 and 8 rays
ring_wrap         Eleven jobs on a ring of four entries, posted one at a time
ring_pair         Six jobs on a ring of two entries (RING_SIZE 1), posted one at a time,
                  so that the ring index and the job slot part after the second job
ring_enable       No traffic with CONTROL.ENABLE clear, ENABLE cleared with jobs in flight
cand_counts       Lists of every count from 0 to 8
split_replay      Seven instances sharing one brick set, so that seven-candidate steps take
                  two passes and lanes collide on sub-banks, mixed with one-candidate lists
inside_start      Rays starting inside a sphere finish SHADOW at step 1
grazing           Rays receding from a box face at about 30 degrees, giving t - y <= 0
torus_hole        Rays along a torus axis, a tight box bound followed by d >= 2 * d_prev
empty_interval    Rays with tmin equal to tmax and tmin above tmax
step_limit        STEP_LIMIT of 3, then a limit of 0 acting as 1, in two epochs
bad_list          Counts of 9 and 200 and indices at or above INST_COUNT, with indices past
                  the count ignored
stats             Counter consistency (RAYS, ADMITS, STEPS against the model), STAT_CLEAR,
                  counters at 0 in the stripped build
random            Random scene, parameters, blend, job sizes and memory knobs, four seeds
scene             Loads a scene case, checks it against the model and its expect lines,
                  run on smoke, shapes_small, shapes_blend, visibility, mixed and
                  mixed_blend
================= ==========================================================================

3.2 Epochs and abort
--------------------

The following table lists the tests of commits, retirement and abort.

====================== =======================================================================
Test                   Stimulus and checks
====================== =======================================================================
commit_in_flight       Commit of moved instances and new parameters while 96 eight-candidate
                       rays run, a job under each epoch and a late job naming the old one
staging_busy           Staging writes and a second COMMIT straight after a COMMIT are refused
                       while STAGING_BUSY is set, values and EPOCH_CURRENT unchanged, then jobs
                       under each epoch
epoch_wait             Jobs for epochs 5, 6 (not yet committed) and 5. Nothing runs past the
                       waiting job, epoch 5 retires only after the third job's results, and
                       EPOCH_RETIRED rises in order
retired_epoch          Jobs naming epoch 0 after reset, a retired epoch and one 128 ahead fail
                       with EPOCH_RETIRED
stall_held_commit      Sequence S1 of the interface specification, section 3.3.1: X for
                       epoch 5 and one job per epoch 1 to 3 behind it, COMMIT (4) and a held
                       COMMIT, then ENABLE. X must end EPOCH_STALLED within 256 cycles, the
                       jobs behind it complete, the held COMMIT becomes epoch 5 and a job
                       under it matches the model
stall_ahead            Sequence S2: as S1 with X for epoch 6 (EPOCH_CURRENT + 2 at its lookup)
                       and no held COMMIT, then a job under epoch 4
stall_free_slot        Sequence S3: X for epoch 5 names EPOCH_CURRENT + 2 at ENABLE with one
                       slot free. COMMIT (4) completes the stall whichever side of the lookup
                       it falls, and only EPOCH_STALLED is accepted. With ``+late_commit``
                       COMMIT (4) waits 600 cycles past the return of the descriptor of X,
                       which must not fail meanwhile. COMMIT (5) then takes the first slot
                       released
bind_free_slot         Sequence S3a: as S3 without the jobs behind X, which must bind to
                       epoch 5 and complete with every result matching the model
waiter_old_epochs      Design review H1: epochs 5 to 8 live, 5 to 7 held by jobs whose result
                       writes are held, X for epoch 9, jobs for 5, 6 and 7 behind it and a
                       held COMMIT. X must bind to epoch 9 and complete, and each job behind
                       it binds or ends EPOCH_RETIRED
stall_own_take         Sequence S4: X for epoch 4 and Y for epoch 1, then COMMIT (2) and (3),
                       ENABLE and COMMIT (4). COMMIT (4) fills the last slot three takes after
                       Y was posted and is the epoch of X, so X must bind to epoch 4 and
                       complete with every result matching the model, and Y completes. With
                       ``+early_enable`` ENABLE is set before the first post
stall_enabled          Sequence S1 with ENABLE set before the first post and COMMIT (5)
                       straight after COMMIT (4). Each COMMIT waits up to 2,000 cycles for the
                       descriptor of the job posted before it to be read, so Y1 to Y3 are
                       fetched but not looked up. X must still end EPOCH_STALLED within 256
                       cycles, and Y1 to Y3 bind and complete
abort_running          Abort of a 300-ray job, more rays than slots, while AW and W are held
                       low, then slow writes with B delayed up to 1,000 cycles
abort_unfetched        Abort before fetch, a later ABORT replacing an earlier one, ABORT of a
                       completed job
abort_commit_pending   Four live slots held by jobs whose results cannot be written, a COMMIT
                       during the abort of the oldest job is held pending, then taken
abort_close            Jobs of six rays whose ray and list reads are released together, with
                       the ABORT write moved one cycle per trial over 48 trials across the
                       admissions. Trials must fall on both sides of the closing of admission,
                       told apart by the number of rays with a result
invalidate             A brick set and its indirection entries rewritten after the epoch that
                       reached them retired, named in the next epoch's invalidate list and line
                       range, no read of them while no live epoch reaches them
invalidate_inflight    The same with the first fills slowed to 4,000 cycles, so that the
                       invalidation meets fills in flight carrying the old data
commit_many_jobs       Sixteen small jobs of 14 to 16 long lattice rays, three older jobs of
                       64 rays and a job of 32 rays for the next epoch, on a ring of 64
                       entries. The COMMIT follows once the probe has seen 16 admissions
                       past both the slot count and the small jobs' rays, and the new
                       job's descriptor, first ray record and list have been read. At
                       least 12 small jobs must still have rays in flight, and the new
                       job's first ray must be admitted within 16 cycles of the COMMIT
                       response. Every result against the model, completions and
                       JOB_DONE in ring order
commit_many_jobs_abort The same with an ABORT of the small job with the most rays running,
                       written just before or just after the COMMIT by the seed. The job
                       must end ABORTED with some of its rays ABORTED, and its completion
                       must still wait for every older job
commit_window_wrap     Older jobs of epoch 1 and a 20-ray job of epoch 2 behind them. Closed
                       jobs hold 27/32 of the general slots, one job admits the rest with
                       32 rays left over and up to two jobs wait behind it. The seed sets 1
                       to 16 older jobs with one to three not closed, and the seeds of
                       ``tests.list`` put the new job in a lower job slot than the oldest
                       unclosed job. The COMMIT follows once every general slot is busy
                       and the new job's descriptor, first ray record and list have been
                       read, with every older job still open. Its first ray must be
                       admitted within 16 cycles of the COMMIT response, and COMMIT_WAIT
                       must agree
====================== =======================================================================

In the two ``commit_many_jobs`` tests the stimulus is checked at the COMMIT.
ADMITS must exceed the rays of the small jobs. ADMITS minus RAYS, read as one
occupancy sample of section 5, must be at least the ray count of CONFIG less
one slot per epoch slot and one more for the spacing of the reads, which holds
whichever side of the general slots the reserved slots sit on. The new job's
reads must have returned before the COMMIT, which makes the 16-cycle bound a
rule of section 5.1 of the interface specification, and the test fails if they
have not returned within 20,000 cycles. The latency is measured as in
``overlap_commit`` (section 5.1).

The status writes must be presented in ring order, which the tests check from
the cycle in which each one first appears on AW or W. Twenty jobs are posted,
so the new job has 19 older jobs not completed at the COMMIT. That is within
the completion table of the full and stripped builds and beyond that of the
layout build, so the tests run in the regression and not in ``make perf``.

3.3 Faults, back-pressure and misses
------------------------------------

The following table lists the remaining tests.

================= ==========================================================================
Test              Stimulus and checks
================= ==========================================================================
backpressure      Random latency, reordering, interleaving and back-pressure on AR, R, AW,
                  W and B, AXI-Lite with staggered AW and W, two seeds
write_hold        AW and W held low for 1,000 of every 3,000 cycles, B delayed up to 1,000
reset_traffic     Reset with reads and writes outstanding, reset values and idle ports after
                  it, then a clean run on a new ring, two seeds
err_desc          Descriptor read error, job DESC_ERROR, neighbours unaffected
err_ray           SLVERR and DECERR on ray records, MEM_ERROR with exit t 0
err_list          Error on candidate lists, MEM_ERROR with exit t tmin
err_brick         Error on one beat of the most used brick
err_ind           Error on the most used indirection line
err_write         Result write errors (job WRITE_ERROR) and a status write error (job still
                  completes)
fill_error_reuse  Rays parked on a slow failing brick leave by abort, 300 rays reuse their
                  slots while the fill is outstanding, later rays sampling the brick fail
mshr_full         Sixteen instances of four large assets under a 600-cycle latency keep more
                  than 16 brick fills outstanding
four_miss         Four overlapping instances of four assets, so that one pass misses on four
                  bricks, first with a single ray on a cold cache
reads_full        Brick and indirection fills held until all 16 MSHRs are in use, then
                  the ray and list reads of three more jobs held, so that exactly 32
                  reads are outstanding
atlas_move        Eight bricks on atlas slots 300 to 349 behind one instance, sampled by
                  30 one-step rays at ATLAS_BASE 0x80000000. With STATUS.IDLE set the base
                  moves to 0x90000000, where the same slots hold the bricks raised by 0.35
                  grid units, and the next epoch keeps the instances and table with no
                  invalidation. Every result must come from the new bricks, which give
                  every ray another visibility, and every brick read must lie at the new
                  base, including that of a ninth slot first sampled after the move. A
                  write of the value already held follows, with a third job
atlas_move_edges  The atlas_move scene with two more single-brick instances. A write that
                  moves the base answers SLVERR and changes nothing while the brick fill of
                  an aborted ray is held, and as the next register write after a COMMIT
                  into a free slot. Both are taken once STATUS.IDLE is set. With every
                  epoch slot live and a COMMIT held the write is taken, and the held
                  epoch's rays read at the new base. A failed brick line and a failed
                  indirection line stay cached after the memory is repaired, and the move
                  drops the brick line and keeps the indirection line. A write of bits 8:0
                  alone adds no read, and no MISSES or FILLS where the build counts them
perf              Step rate at the target conditions (section 5)
commit_perf       Commit latency and throughput around a commit (section 5)
overlap_perf      Step rate on the baked case ``overlap.scene`` in a steady window, with
                  the probe's distributions (section 5.1)
overlap_commit    Commit under the load of ``overlap.scene`` with every slot busy
                  (section 5.1)
================= ==========================================================================

3.4 Cache protocol races
------------------------

The Murphi models of the brick cache found five counterexamples, C1 to C5 in
section 6 of the brick cache protocol models. Each test below drives one of
them at the top level on a single asset of 8 x 8 x 2 bricks, in which brick e
starts on atlas slot e and so sits in set e mod 16. Eight warm-up rays, one
per indirection line, use the bricks of set 15 first, so that later misses are
brick misses only. Brick fills are held in the memory model and released one
at a time, which fills the MSHR file or the ways of a set as in the trace. The
MSHR and way counts are taken from CONFIG. Where the trace ends in a state
inside the cache, the test checks its consequence at the ports: the number of
brick fills outstanding, the reads that follow a release and the progress of
the other rays. Each test then runs a job on fresh bricks and ends with the
scoreboard, watchdog and completion checks.

The following table lists the tests.

========= ==========================================================================
Test      Stimulus and checks
========= ==========================================================================
proto_c1  A job fills the MSHR file and parks rays on four more bricks in the
          full-file mask. One of its slots is invalidated, so that its rays replay
          into the mask, and the job is aborted. The dropped fill and then the
          job's other fills are released. Survivors admitted before the abort must
          take back every MSHR while their own fills are held, and the invalidated
          brick must be read again afterwards
proto_c2  Three holder jobs take every MSHR, 24 waiters park in the full-file mask
          and one invalidate poisons all 16 MSHRs. The dropped fills return 20
          cycles apart while the holder jobs are aborted at three points of that
          train. The waiters must take back every MSHR while their fills are held,
          and every waiter finishes
proto_c3  A fill is held while its rays leave by abort, the epoch retires, and the
          brick is rewritten and named in the next epoch's invalidate list. New
          rays miss at once and must issue a second read beside the held one. The
          old response returns first, and no new ray may finish on it. The results
          must match the rewritten brick, and a dry run of the model shows that the
          rewrite changes them
proto_c4  Nine bricks of one set of eight ways miss with memory stalled. Exactly
          eight fills are issued, at most eight fills of the set are outstanding at
          any cycle, the ninth brick is read only after a fill has returned, and
          every ray finishes
proto_c5  Fifteen MSHRs hold poisoned fills without waiters, so one more fill fills
          the file. A probe ray's record and the last beat of that fill are
          released at offsets swept in one-cycle steps across the probe's
          allocation, 41 trials. Every probe must read its brick while the
          poisoned fills are held, and the sweep must contain probes that allocate
          at once and probes that are woken by the free
========= ==========================================================================

Three of the traces end in a state that the ports do not show: a reservation
held by a freed ray slot (C1), a released reservation (C2) and a join in the
freeing cycle (C5). In C2 the unit alone decides whether an aborted holder
returns with a reservation, so the staggered aborts make the case likely but
cannot confirm it. In C5 the boundary between the two kinds of probe lies
inside the sweep, and the trial on it is the join in the freeing cycle.

3.5 Plan review cases
---------------------

The following table lists the directed tests of the plan review cases.

============ ==============================================================================
Test         Stimulus and checks
============ ==============================================================================
retire_order Epochs 1 and 2 reach one brick set, epoch 1 has 200 rays with the last 120 ray
             records held, epoch 2 has no job and epoch 3 drops the set. EPOCH_RETIRED must
             not report epoch 2 while epoch 1 is live. The set is rewritten after the report
             and named in epoch 4, and every epoch 1 ray must match its prediction taken
             before the rewrite
outside_grid A rod 20 long and 1 thick turned 45 degrees about z, with a world box of
             15 x 15. Rays through the empty corners of the box, 6.5 to 8.5 from the rod,
             must step outside the grid and must not end in SHADOW
set_thrash   Forty rays on forty bricks whose atlas slots agree in their low nine bits
             (slots 512 to 20,480), with a read latency of 200 to 400 cycles, then three
             rays per brick. Every ray must finish within the watchdog. The test prints
             the most fills of the forty outstanding at once, at most the ways of one set
             if the slots share a set
reserve_done Job A holds all 16 MSHRs and parks rays on eight more bricks, job B finishes
             three rays on cached bricks and parks its last one. With every write response
             held back 3,000 cycles, one fill returns and job A is aborted 0, 3 or 8 cycles
             later (three rounds). The other fills return one at a time, and job B must
             complete
commit_full  Every general ray slot is busy with a 1,000-ray job that still admits, and the
             next epoch's job has been fetched for 3,000 cycles. After the COMMIT,
             COMMIT_WAIT less the cycles from the write's acceptance to its response must be
             at most 16. The read of the waiting job's first ray record must precede the
             COMMIT
cache_turns  Scene ``overfill.scene``, the lattice of ``overlap.scene`` with its 81 bricks on
             every fourth atlas slot, so that they fall into four cache sets of about 20
             lines each, and 2,816 rays in four jobs. Every result must match the model,
             and besides the turn checks of section 1.6 no ray step may take longer than
             W. The step is timed from its first issue, which is stricter than W,
             counted from the first starved cycle. The test prints the turns taken and
             needs at least 2,000 in the layout build
============ ==============================================================================

``blend_fillet`` places two spheres 6 world units apart with a margin of 0.16
under a blend radius of 1.5 and sends 32 rays down the gap between them,
where both candidates are unselected and their box bounds are within the
blend radius of each other. Besides the scoreboard's check of every result,
the test predicts every ray again with one box floor and requires, in the
full build, that some result differs and that some ray ends in SHADOW only
under the two-floor rule. In the stripped build no result may differ.

Every run of the cache unit bench ``dv/unit/bcache`` ends with a directed
phase after the random traffic has drained, so that the cover point of a
fresh MSHR beside a poisoned one does not depend on the seed or on the
build. A ray of epoch 0 misses a cold brick whose fill is held for 3,000
cycles and is aborted once parked. The next commit of epoch 0 invalidates
that brick while its fill is in flight, and a new ray on the same entry must
then allocate a second MSHR for it. Memory answers every other read of the
phase after 20 cycles without errors. The phase fails if the cover point
does not rise in it or if it does not drain within 12,000 cycles.

The cache unit bench also runs eight directed cases, each on a cache of
its own (``bcache_scenario``). Case 5, ``holder_leaves``, replaces the case
of the leaving set owner, which the priority turn removed, and drives the
same situation under the turn. Held line fills take every way of
indirection set 0, and a ray that misses there blocks and takes the turn
with that pass in flight. A block before the turn sets no hold (design
review row D5), so the pass returns 100 cycles after its outcome and the
wake-up of the new holder makes it issue its first group of the turn. That
group blocks on set 0 again and sets the hold. It is kept in flight while
the held fills return, and the ray is aborted when it comes back. Nine
claimers on other lines of set 0 then reach the line allocation stage one a
cycle, from four cycles before to five cycles after the holder's FINISH
pass. The turn and the hold end when that pass reaches the stage
(interface specification, section 5.4). The case checks that the holder
held the turn at its first group of the turn, that the turn ends in
exactly the cycle of the FINISH pass, that no claimer looking up the set
before it takes a way there, that every claimer that blocked there is
woken within two cycles of the turn end, and that every ray of the case
finishes within 40,000 cycles. It drives the write-backs of its rays,
which the other cases do not.

Case 7, ``atlas_move``, sends eight one-step rays through one indirection
line to eight bricks in distinct sets (slots 300 to 349, seven apart), in
three rounds. A round starts when the rays of the one before are freed and
the cache is idle. The first round fills the bricks at the atlas base
0x0400_0000. The second starts in the cycle in which the base moves to
0x0800_0000, where the bench memory holds other bytes for the same slots.
Every brick must then be read again at the new base and none at the old,
every lane must return the bytes at the new base, and no brick line may be
valid four cycles after the move. The third round keeps the base and must
read no brick, which at the cache port is also what a write of ATLAS_BASE
with its own value gives. The indirection line must be read once in the
whole case.

The random traffic of the bench no longer covers the slot free of a ray in
the full-file mask. A ray finished by an error line now leaves the mask one
cycle after its error pass (design document, section 7.4), so that state
no longer occurs. Its counterpart under the priority turn, a holder
finished by an error line while its served lane waits on a full file, is
covered by the case ``turn_error_line`` below.

The unit bench ``dv/unit/bcache_turn`` runs the priority turn cases of
``bcache_progress`` (kept with the cache bench in ``dv/unit/bcache``) on one
cache, which is reset before each case. The cases drive chf_bcache at its
ports with a ray loop of 96 cycles outside the cache and drive every
write-back, so the turn probe of the statistics record (interface
specification, section 5.4) can be checked against them. The bench is
separate from ``dv/unit/bcache``, so that a failing case does not hide the
state of the random test there. Held fills take every way of one set (the held
set) or the whole MSHR file, and the case then gives ways and MSHRs back in
the order of its row. The following checks apply to every case.

* A turn lands only while none is held, its slot does not change from the
  cycle after the landing, and it ends within four cycles of the holder's
  READY or DONE write-back or its slot free, and at no other time. The
  cases write back READY before a ray's next STEP group, so the end at
  that group's issue never comes first.
* No turn lasts longer than T, and no ray step waits longer than W. Both
  are computed from the terms of section 5.4 for the build, with the case's
  longest fill latency in place of the 200-cycle memory latency (400 cycles,
  and 120 in ``turn_overfill``). U is the larger of 2 Pa and E at that
  latency.
* A slot takes the turn at most once while a ray that the case has made
  starved waits for it.
* Where the first starved ray's served lane blocks on the held set, the
  first way allocated there goes to that ray, and so does the next way of a
  second starved ray that takes the turn after it.
* A fill caused by the priority ray is for its served candidate.
* Every lane returns the bytes of its own brick, and the case drains within
  60,000 cycles of its last held fill.

The following table lists the cases, with the design review row that each
one drives.

======================== ==== ============================================================
Case                     Row  Stimulus
======================== ==== ============================================================
``turn_full_file``       C4   The first starved ray blocks on the held set, the file is
                              then filled and a second ray on the held set and three
                              others wait for MSHRs, while 20 background rays keep the
                              file full with fills of 150 to 400 cycles
``turn_in_flight``       G1   As ``turn_full_file``, with the starved ray 31 cycles from
                              its wake-up to its issue and two MSHRs freed 10 cycles
                              apart after each way given back
``turn_ind_evict``       G2   The starved ray's indirection line is evicted by five new
                              lines of its set and its refill is held when the way comes
                              back. The ray may read the line once in its turn. A second
                              round puts its other lane first, behind a held line
``turn_one_reservation`` O1   The starved ray waits on the full file and merged on a held
                              indirection line, and MSHRs free 0 to 9 cycles before its
                              issue and 30 cycles after it (ten trials, each after a
                              reset). The MSHR assertion that a ray holds at most one
                              reservation must not fire
``turn_ind_thrash``      O2   Background rays take a new line of the starved ray's
                              indirection set at every step while the file stays full
``turn_error_line``      O3,  The starved ray is finished by an error line on its other
                         R2   lane while its served lane is blocked on the held set. The
                              error pass returns after 1,500 cycles and the slot is freed
                              5,000 cycles later. A way of the held set and three MSHRs
                              are then given back, and the second starved ray, blocked on
                              the set, must allocate there before the DONE write-back,
                              because the hold ends one cycle after the error pass. The
                              turn must end at the DONE write-back. The error pass must
                              find the served lane pending with no fill of its own
``turn_two_lanes``       O7   The starved ray's lane on another set waits behind a held
                              indirection line, which returns with the way of the held
                              set free before the ray issues again
``turn_overfill``        \-   Random phase. Up to 128 ray slots (every slot of the layout
                              build) step on one to four candidates, 80% of them on four
                              sets with three lines for every way, with fills of 40 to
                              120 cycles, for 1,150,000 cycles in the layout build and
                              640,000 in the full build. At least 2,000 turns must be
                              taken in the layout build and 20 in the full build
``turn_prior_record``    \-   The starved ray's lane 1 merges on another ray's held fill
                              while lane 0 finds the file full, so it holds that record
                              when its turn lands. One MSHR then frees for the served
                              lane, whose fill returns after 40 cycles, and 24 (full) or
                              6 (layout) new lines of that brick's set follow while the
                              held fill stays out for about 3,400 cycles. The served
                              lane's brick must be read exactly once in the turn
``turn_hold_start``      D5   The starved ray blocks on the held set and takes the turn
                              with that pass in flight, and is kept from issuing. A way
                              given back there must then reach a second ray blocked on
                              the set. The first group of the turn blocks again, a third
                              ray blocks, and the next way given back must be the
                              holder's
``turn_same_line``       R3   The starved ray's lanes 0 and 2 are on one brick of the
                              held set at cells four rows apart, and lane 1 on a brick of
                              the set four above, whose fill is held until the served
                              lane has allocated. When the served lane's 300-cycle fill
                              returns, lane 0 and lane 1 hit and lane 2 must replay for a
                              third sub-bank entry, while three rays block on the set.
                              The brick must be read once. The case runs only where four
                              is a multiple of the way count (the layout build). With
                              eight ways the two rows fall on different sub-banks, so
                              lane 2 never needs a third entry
``turn_ind_write``       V6   The starved ray holds the turn on the held set, and a
                              second ray is starved there behind it. Before each pass
                              of the holder six other rays miss on new indirection lines
                              whose fills are held. The fills are then returned one a
                              cycle, with the holder's issue zero to two cycles after the
                              first, so that one of them is written in the cycle of its
                              indirection lookup. The served lane must be decided and the
                              turn must end within T, taken at a fill latency of 100
                              cycles
``turn_all_reserved``    V1   The starved ray holds the turn on the held set and is kept
                              from issuing after its first group of the turn, so that no
                              pass of it meets the full file. The file is then filled and
                              seven waiters join the full-file mask. A way and six MSHRs
                              are given back together, and each of the seven MSHRs freed
                              must wake a waiter. The waiters issue R after their
                              wake-ups, and the holder issues once all are woken. Its
                              served lane then meets the full file and must allocate
                              within Ra of its issue
``turn_error_request``   R2   The starved ray's served lane meets the full file, so its
                              request is set when it takes the turn, and its other lane
                              merges on a fill that returns with an error. Its first
                              group of the turn ends on the error line, and the error
                              pass returns after 1,500 cycles. An MSHR freed after the
                              error pass must reach a ray of the full-file mask before
                              the DONE write-back, because the request ends one cycle
                              after the error pass
``turn_every_slot``      O6   Fillers take the whole MSHR file with held fills, and every
                              other slot misses on a held brick and finds the file full.
                              The fillers' fills then return one at a time, so that each
                              filler's lane 0 hits and its lane 1 finds the file full,
                              while every MSHR freed is allocated again for a held fill.
                              Every slot (260 in the full build, 68 in the layout build)
                              must be seen starved at once before the held fills return.
                              The case reads its indirection lines in first, so a lane
                              left pending with no read of its brick has found the file
                              full or its set without a way
``turn_reorder``         F4   The steps of ``turn_full_file`` run twice. The first run
                              uses the bench memory and is checked against T and W. In
                              the second, every other burst requested while a turn is
                              held is returned 500 cycles late, the newest burst that is
                              due goes first, and a burst due for 500 cycles goes ahead
                              of newer ones. T and W are not checked in that run. The
                              case prints the longest turn of each run, and at least one
                              burst must go ahead of an older one
``turn_dropped_pick``    F5   Fillers take the file with held fills, and the holder and
                              the 12 slots after it find it full. When all 13 steps are
                              decided their write-backs are held. The holder's write-back
                              gives the cycle in which the next pick lands, and in three
                              later hand-overs the write-backs of the next two, three and
                              three slots fall one a cycle from that cycle. The turn must
                              land on the first slot whose step goes on, never on a slot
                              whose step ended in or before the landing cycle, and within
                              2 cycles plus one per slot passed, which is within H. At
                              least one hand-over must pass two slots
======================== ==== ============================================================

No case yet drives design review row R4 (section 11), a way of the held
set pinned by another ray whose hit lane is displaced by a forced fill beat
in every group. The case must keep one unrelated beat waiting for exactly
one counted cycle behind a lane of a third ray and then offer it in the
bank-read cycle of the pinning ray's pass, group after group. The ports
show neither the bank stage of a pass nor the cycle in which a beat is
offered to the banks, only that a beat can be written two cycles after it
arrives, so the offsets must be found by trial at the ports, and that was
not done. Until then the two-group limit on the pin is checked only by
``make model`` and by the watchdogs of the random cases.

Row R2 (section 11) is driven by ``turn_error_line`` for the end of the hold
and by ``turn_error_request`` for the end of the request. Without that end the
freed MSHR would be reserved for the holder, which issues no further pass, and
the waiter would allocate only after the turn ends.

3.6 Scene-change stress
-----------------------

Test ``stress`` acts as the driver software for a long run. Each of its
actions, drawn at random, posts a job, commits a changed epoch, commits five
epochs back to back (so that four slots are live and the fifth commit
waits), aborts an open job or waits. An epoch changes some of the instance
placements, the instance count, K, EPSILON, STEP_LIMIT, STEP_SCALE, the
blend radius (builds with smooth blending) and the indirection table. Staging
and COMMIT writes that answer SLVERR are retried.

A changed indirection table is written to one of four table buffers that no
live epoch reads, and gives some bricks new content on atlas slots taken
from a pool of 48. A slot leaves the pool when its entry is remapped, and it
returns, and may be rewritten, once EPOCH_RETIRED shows that every epoch
whose table maps it has retired. A rewritten slot that was used before is
named in the invalidate list of the epoch that maps it, and a reused table
buffer in its line range. Reads of a free slot or table buffer are errors.
Before any rewrite, the scoreboard predicts every ray of every open job
whose epoch is committed, because a result can be acknowledged after its
epoch has retired.

Jobs name the newest epoch, the next one (posted ahead of its COMMIT), a
superseded live one or a retired one. A job for an older epoch is posted
only while no job waits for a commit, because a job bound to an old epoch
behind a waiting one would stop retirement. The knobs drawn per seed are
read latency between 20 and 400 cycles, reordering and interleaving across
IDs, ready and valid rates on every channel, B delay, periodic write holds,
three slow slots, permanent errors on one brick beat and one indirection
line, occasional errors on ray records, lists and result writes, the ring
size (8 to 32 entries) and, in some seeds, a reset in traffic followed by a
fresh start on a new ring.

4 Cover points
==============

The scoreboard and the tests push cover samples, and the harness samples
them into cover groups. The checkers carry cover properties for stalls,
W ahead of AW, a full set of read IDs, 16-beat bursts and refused writes.

The following table lists the cover groups.

=================== ======================================= ===============================
Cover group         Bins                                    Reached by
=================== ======================================= ===============================
``cg_ray``          Status 0 to 6 crossed with candidate    Every test, cand_counts,
                    count 0 to 8 and above 8                bad_list, abort tests
``cg_step``         Selected candidates 0 to 8, one or two  split_replay, cand_counts,
                    passes                                  commit_in_flight
``cg_job``          Job status codes 0 to 4                 err_desc, err_write,
                                                            retired_epoch, abort tests
``cg_epochs``       Live epochs 1 to 4, commit pending      epoch_wait,
                                                            abort_commit_pending
``cg_abort``        Before fetch, running, draining,        abort tests,
                    completed                               invalidate_inflight
``cg_error``        ERROR_STATUS bits 0 to 9                err tests, bad_list,
                                                            staging_busy, retired_epoch
``cg_backpressure`` Ready, R gaps, write hold, B delay,     backpressure, write_hold,
                    reorder, interleave, random latency     random, abort_running
``cg_numeric``      Grazing step, d >= 2 * d_prev, start    grazing, torus_hole,
                    inside, blend, outside grid, absent     inside_start, random
                    entry
=================== ======================================= ===============================

Test ``stress`` prints its own counters as ``COVER <name> <count>`` lines.
The following table gives them and what the ports show of each.

=================================== ==================================================================
Counter                             Event
=================================== ==================================================================
invalidate_hits_fill                A read of an invalidated slot or line outstanding from the COMMIT
                                    until STAGING_BUSY is seen clear, so the invalidation met it
recycled_fill_at_invalidate         The same for a slot rewritten with a different brick
commit_four_busy_abort              STATUS.COMMIT_PENDING read after a COMMIT while an aborted job is
                                    open, or an ABORT while the commit waits
commit_pending                      STATUS.COMMIT_PENDING read after a COMMIT
pending_commit_taken_at_retirement  A waiting commit seen to take its slot, which it does in the
                                    cycle of a retirement
retirement_beside_commit            EPOCH_RETIRED changed between the reads just before and after
                                    a COMMIT write
mshr_full_during_tokens             At least as many brick and indirection fills outstanding as CONFIG
                                    gives MSHRs, in a cycle between a COMMIT and STAGING_BUSY clear
=================================== ==================================================================

Two of these are proxies, because the ports do not show the event itself.
A retirement in exactly the cycle of a COMMIT write is not visible, since
EPOCH_RETIRED is only read back, so ``retirement_beside_commit`` bounds it to
the few cycles between the two reads. The copy tokens are not visible
either, so ``mshr_full_during_tokens`` uses the STAGING_BUSY window, which
holds them, and fills at the ports, which count a poisoned fill whose MSHR
may already be free (those met by an invalidate are left out).

5 Measured targets
==================

The performance tests read the statistics counters over a window and print
``METRIC <name> <value>`` lines and ``TARGET <name> <value> <target>
MET|MISSED`` lines. A MISSED line counts as an error, so the test fails. A
figure taken outside the conditions of its target gets a METRIC line and an
INFO line with the reason, and no TARGET line. The step rate and the hit rate
are checked only in a build with 256 general ray slots (the rays field of
CONFIG), and the throughput ratio only over 4,000 cycles around the commit. The commit latency is checked wherever
it is measured. In the stripped build the counters are absent, so ``perf`` and
``commit_perf`` check correctness only, and the overlap tests check their
targets from the probe.

Every top-level test ends with ``METRIC turns <n>``, the turns of the
priority turn that the probe counted from the ``turn_start`` field of the
cache's statistics record, so ``make perf`` prints the turns of each run.

Before ``perf`` and ``overlap_perf`` report a step rate, they check the mean
slot occupancy of the steady window against the ray count of CONFIG less one
(255 of 256, or 63 of 64 in the layout build). The occupancy is taken at the
ports. Every 200 cycles in the window, RAYS, ADMITS and RAYS are read one
after another, and ADMITS less the mean of the two RAYS values is one
sample. A window of fewer than 8 samples is outside the target's conditions
and gets a METRIC line only. The stripped build has no counters, so the
occupancy is not measured there. The probe's count is not used for this
check, because the interface specification does not define the wires that it
watches.

The scene has 16 instances of three small assets (24 bricks) on a lattice,
and a 256-ray job warms the cache before the counters are cleared. Every
ray crosses the lattice with a list of eight candidates and takes about 28
steps, so admission keeps the 256 slots full. ``commit_perf`` first
measures COMMIT_WAIT with 128 rays running and the next job waiting for
the new epoch with its rays fetched, then commits again with every slot
busy and compares the step rate around that commit with the rate before
it.

The following table gives the measurements.

=========================== =========== ============================================================
Metric                      Target      Window
=========================== =========== ============================================================
steps_per_cycle             >= 0.8      STEPS over CYCLES from 300 admissions to 300 before the end
passes_per_step             reported    PASSES over STEPS in the same window
two_pass_per_step           reported    TWO_PASS over STEPS
replays_per_step            reported    REPLAYS over STEPS
tokens_per_step             reported    TOKENS over STEPS
hit_rate                    >= 0.99     1 - MISSES over LOOKUPS
served_rate                 reported    HITS over LOOKUPS
steps_per_ray               reported    STEPS over RAYS
rays_in_flight              reported    ADMITS minus RAYS, mean of both ends of the window
slots_occupied_mean         >= rays - 1 ADMITS minus RAYS, mean of the samples every 200 cycles
                                        over the window, against the ray count of CONFIG
commit_wait                 <= 16       COMMIT_WAIT with free slots and the next job waiting
commit_wait_loaded          reported    COMMIT_WAIT with every slot busy at the commit
commit_throughput_ratio     >= 0.9      Step rate over the 4,000 cycles around the commit against
                                        the 4,000 cycles before them
=========================== =========== ============================================================

The counters are read one after another over the AXI4-Lite port, so a
ratio of two counters can be off by a few events, and a hit rate can read
slightly above 1.

The regression runs ``perf`` and ``commit_perf`` with ``+short`` at 600 and
800 rays, and ``make perf`` runs them at 4,096 rays. ``make perf`` prints
the METRIC and TARGET lines of every run, each followed by its test and
seed. It also runs ``commit_many_jobs`` and ``commit_many_jobs_abort``
(seed 1), whose ``commit_latency`` is the cycles from the COMMIT write's
response to the first admission under the new epoch, with a target of at
most 16. The short window of
``commit_perf`` spans 1,000 cycles around the commit, so its throughput ratio
is printed as a METRIC line. The regression checks that target on
``overlap_commit`` (section 5.1).

5.1 Overlapping instances
-------------------------

The lattice scene above selects at most one candidate per step, so it never
takes a second pass or a sub-bank conflict. The tests ``overlap_perf`` and
``overlap_commit`` load the baked case ``overlap.scene`` instead. Its 16
instances of four assets sit on a lattice with a pitch of 0.63 against a
reach of box plus margin near 0.56, so the instances of a list overlap. The
lists hold the eight instances nearest to each ray. The baker's integer
model gives 2 to 4 selected candidates for 79% of the steps and 5 or more
for 3.4%, printed in the case's header. The pitch was 0.68 before the boxes
were fitted to the baked cells, which made them smaller.

``overlap_perf`` posts the four jobs of 1,024 rays at once. Its window opens
after 1,024 admissions and closes 300 admissions before the end, both taken
from the probe. The only register traffic inside it is the occupancy sampling
of section 5. The rate is computed
twice: from CYCLES and STEPS read at both ends, and from the probe's count of
write-backs with ``step_done`` over its own cycle count, each probe total
taken when the matching counter read returns. The two must agree within
0.5%, which is far above the few cycles between a counter's sampling and its
read response. The probe also prints, over the window, the distributions of
selected candidates, passes and replay groups per step, the slots occupied,
and the replayed lanes per step by cause. The cause is attributed per cycle
from the cache's statistics events: a lookup counted in MISSES is a miss, and
a lookup counted in CONFLICTS is an MSHR-full replay while 16 brick fills are
outstanding, a fill displacement within 16 cycles of a brick fill beat, and a
sub-bank conflict otherwise.

``overlap_commit`` posts the first three jobs and then a copy of the first
job under the next epoch, which is fetched and read ahead while the second
job still admits. Once half of the second job has been admitted it writes K
and COMMIT. The latency runs from the cycle of the COMMIT write's response to
the first admission under the new epoch slot, which the probe takes from the
admission wires. COMMIT_WAIT must agree within 4 cycles with the probe's count
from the token request, which marks the slot being taken, to that admission.
The step rate over the 4,000 cycles around the commit is compared with the
4,000 cycles before them, from probe samples every 50 cycles.

``make perf`` runs both tests on the whole case. The regression runs them on
the first rays of each job (``+job_rays``), which keeps the conditions of
each target and shortens the run. The following table gives the short forms.

=============== ======================== ========================================= ==========================
Test            Plusargs                 Window                                    Targets
=============== ======================== ========================================= ==========================
overlap_perf    ``+short +job_rays=256`` From 300 to 924 of the 1,024 admissions   slots_occupied_mean,
                                                                                   probe_steps_per_cycle,
                                                                                   steps_per_cycle, hit_rate
overlap_commit  ``+job_rays=512``        COMMIT after 768 of the 1,536 old rays,   commit_latency,
                                         the same 4,000-cycle windows              commit_throughput_ratio
=============== ======================== ========================================= ==========================

The sample hit rate of section 3.5 is 1 - MISSES over LOOKUPS. A lookup that
replays for a conflict counts in LOOKUPS and not in HITS, so the tests print
HITS over LOOKUPS beside it as the served rate.

5.2 Layout build
----------------

``make perf BUILD=layout`` runs the same list on the layout build, whose
CONFIG reads 0x07204840 (64 ray slots, four sampler lanes, two cache ways,
16 MSHRs, four epoch slots). The harness takes the build from CONFIG, so
the list has no entry of its own. The occupancy check of section 5 requires
at least 63 rays in flight on average there. The stimulus of
``commit_many_jobs`` and ``commit_many_jobs_abort`` needs more open jobs
than the layout build fetches, so both fail there (section 9).

The lattice scene of ``perf`` and ``commit_perf`` has 24 bricks and fits the
16 KB cache, so these tests measure the step rate of 64 rays in flight at the
200-cycle memory latency with every lookup a hit. The 81 bricks of
``perf.scene`` and ``overlap.scene`` do not fit, so the runs on those cases
miss on a fifth to a quarter of their lookups and fall outside the condition of
the step-rate target. That target is stated for 256 rays in flight, so the
layout build prints its step rate and hit rate as METRIC lines. Its slot
occupancy, commit latency and throughput ratio are checked against their
targets.

6 Scene cases
=============

Test ``scene`` runs a case from ``dv/tests/cases`` given by ``+scene``. It
places the job ring at 0xF0000000 with 256 entries and skips ``reg`` lines
for CONTROL and the ring registers, which belong to the testbench. Every
ray is checked against the model, and every ``expect`` line against both
the model and the unit, so a disagreement between the two models fails the
test as well. ``+dump`` writes the unit's results and ``+model_dump`` the
model's, one ``ray`` line per ray in the case format. With ``+model_only``
the case runs through the model alone, which compares the two models
without the unit. The expect lines assume smooth blending, so a build
without it skips them for a case whose epochs blend and checks the unit
against its own model only. The hand-made case ``smoke.scene`` has one brick, one
instance and six rays covering SHADOW, LIT, EMPTY, BAD_LIST, an empty list
and a start inside geometry.

The other cases are generated by ``dv/scripts/bake_scene.py``, and each names
its command in its first line. ``mixed.scene`` and ``mixed_blend.scene`` are
the visibility cases: the same 2,048 rays over every shape kind, turned and
scaled instances, with smooth blending off and on, and with rays that start
inside geometry, graze, leave a face along its normal, pass a torus hole or
reach the step limit of 40. They obey the box and grid rules of section 4.6
of the interface specification. The capsule of ``shapes_small.scene`` and
``shapes_blend.scene`` is baked tight on purpose, so that selected positions
beyond its box fall outside its grid, and those two cases are kept apart from
the visibility figure for that reason.

Every box must contain its instance's geometry. The interpolated distance can
be below zero only in a cell that has a negative sample at one of its corners,
so the geometry is taken as the union of those cells of the present bricks.
The baker and the scene builder derive each box from these cells under the
record's own coefficients and translation, widen it by one raw step of G
because G is floored, and round it outward. Both then check the finished
record. The baker reads every present brick back from the scene's memory
image, maps the eight corners of each such cell into world space with the
inverse of the record's map, and refuses the scene if a corner lies outside
the box. ``bake_scene.py --check <files>`` runs the same check on existing
cases. The builder checks the extent of those cells against the box words
when an instance is placed, together with the margin rules, and a test that
writes its own box words (``outside_grid``) calls the same check. An instance
that breaks a rule on purpose names its reason at the call and is reported
instead of refused. The brick grid of ``proto_c1`` to ``proto_c5``,
``reserve_done`` and ``set_thrash`` does so, because rays aimed at its corner
bricks outside the box must still select it. The builder also refuses a brick
rewritten with a negative offset, which would grow the geometry out of its
boxes, so the brick rewrites of ``stress`` raise distances by 0 to 0.2 grid
units instead of moving them by up to 0.2 either way.

``fillet.scene`` places two slabs 0.04 apart under a blend radius of 0.4,
with a margin of 0.04, so that a ray 0.05 to 0.1 above their tops lies in the
fillet between them while neither candidate is selected. Its expect lines
take the two smallest box bounds of the unselected candidates (F1 and F2)
into the blend, as the models do. Without blending both rules give the same
distance, so the stripped build passes. The margin of 0.04 is below the
blend depth of R / 4, which breaks the margin rule of a blending epoch
(interface specification, section 4.6) on purpose, and the header line
``# allow margin_rule`` says so. ``bake_scene.py`` checks every instance
margin of a blending epoch against floor(R * R * Q / 2^32) + floor(E * TMAX
/ 2^16) for the largest TMAX of the epoch's rays. It refuses to bake a
recipe that breaks the rule unless the recipe allows it, and its ``--check``
option fails on a case file that breaks it without that header line. Of the
baked cases only ``fillet.scene`` breaks it.

``dv/scripts/compare_vis.py`` checks a dump against the integer model bit for
bit and measures visibility against the float64 model. It prints every ray
more than 2 LSB away with its record, both values, the first step at which
the two apertures differ by more than 1 LSB, with t and d of both runs, and
whether the rule of section 7.3 differs there or d / (2 d_prev) is at least
0.9, where h falls steeply to 0. With ``--also`` it adds the rays of other
cases, whose expect lines stand for the unit because their own runs check
them, to a total figure. The regression runs both visibility cases whole on
each build, and the line of ``mixed_blend`` prints the total over the two.

7 Traceability
==============

The following table maps the corner cases and invariants of the
requirements and the rows of the plan review to the tests that cover them.

=========================================== ================================================
Item                                        Tests
=========================================== ================================================
Invalidate hitting an in-flight fill        invalidate_inflight, stress
Commit with four slots busy during an abort abort_commit_pending, stress
Ray starting inside geometry                inside_start, scene
One- and seven-candidate lists split across split_replay
passes with one sample replayed
Grazing step with t - y <= 0                grazing
Every admitted ray has exactly one result   every test, abort_running, reset_traffic
Reads use the admission epoch, no early     commit_in_flight, epoch_wait, invalidate
retirement
t never decreases, aperture never increases every test through bit-exact results
Each candidate folded exactly once          split_replay, cand_counts, random
R1 commit copy against a backlogged FIFO    commit_in_flight
R2 staging writes after COMMIT              staging_busy
R3 replay of a seven-candidate step         split_replay
R4 wake-up races in the freeing cycle       mshr_full, backpressure, random (watchdog)
R5 d >= 2 * d_prev                          torus_hole, random
R6 waiter bits of a freed slot              fill_error_reuse
R7 epochs 5, 6 and 5                        epoch_wait
H1 jobs behind a waiting job                waiter_old_epochs, stall_held_commit,
                                            stall_ahead, stall_free_slot, bind_free_slot,
                                            stall_own_take, stall_enabled
R8 results under write back-pressure        abort_running, write_hold
R9 step rate                                perf, overlap_perf
R10 full-file waiters, commit throughput    mshr_full, commit_perf, overlap_commit
R11 four misses in one pass                 four_miss
Cache model counterexamples C1 to C5        proto_c1 to proto_c5
Retirement in sequence order                retire_order, stress
Candidate outside a turned instance's grid  outside_grid
Many bricks of one cache set                set_thrash
Cached bricks after an ATLAS_BASE change    ``dv/unit/bcache`` (``atlas_move``)
Priority turn and its bounds T and W        every top-level test (section 1.6), cache_turns,
                                            ``dv/unit/bcache`` (turn cases)
Reservation across an abort with B held     reserve_done
Commit with every ray slot busy             commit_full
First ray with the job slot window wrapped  ``dv/unit/rayq`` (commit across the wrap)
Slot recycling with fills in flight         invalidate_inflight, stress
=========================================== ================================================

8 Interpretations
=================

Where the specification leaves a choice, the model and the checks take the
reading below.

* A brick or indirection error ends the ray at the step that used the line
  with the step count of the steps completed before it and the t of that
  step. The failing step is not counted.
* An aborted ray may stop at any step boundary. Its result is accepted when
  its step count and t match one boundary of the model's trajectory.
* A job aborted while in flight may still report OK if all of its rays ran
  to their own end before the abort took effect. A job aborted before fetch
  must report ABORTED.
* Ignored low address bits of RING_BASE, ATLAS_BASE, IND_BASE and
  IND_INVAL_BASE are not compared on read-back. Every other bit outside a
  field must read as 0.
* The multiset of the smooth blend always contains both box floors F1 and
  F2, also when either is FIX_MAX.
* STEPS counts the step that finishes a ray with SHADOW, as the result's
  step count does.
* A ray's result counts as accepted by the memory at its W handshake for
  the retirement check.
* The specification does not say how an atlas slot maps to a cache set.
  ``set_thrash`` and the protocol tests assume that the set is taken from
  the low bits of the slot, as 16 sets of CONFIG's eight ways in a 128-line
  cache need. ``set_thrash`` uses slots that agree in their low nine bits,
  so it holds for any such mapping.
* The first admission under a new epoch is not visible at the ports.
  ``commit_full`` measures it with COMMIT_WAIT in the full build only and
  checks the read-ahead of the job's first ray record in both builds.
* A job naming an epoch that a later commit superseded before the job was
  posted may bind or fail with EPOCH_RETIRED.
* The master accepts B in every cycle and may hold R only for a bounded time.
* Read beats of different IDs may interleave, which the specification's
  any order across IDs allows. Only random tests use it.
* The status words of different jobs may be written out of ring order.
  Only RING_HEAD is checked for ring order.
* The holder of a turn is read from ``turn_slot`` one cycle after
  ``turn_start``, because the unit shows the new holder's slot from that
  cycle. The turn counts from the ``turn_start`` cycle.
* The wait of a ray step is counted from its first issue, or in the cache
  cases from the return of a fill that the case holds for it. Both come no
  later than the first cycle in which the ray is starved, so a step within
  W meets the bound of section 5.4 of the interface specification.
* A slot whose content has not changed may be named in an invalidate list
  while an epoch that reaches it is live. It only removes the cached copy and
  poisons a fill in flight, so results do not change. The protocol tests use
  it to poison MSHRs.

9 Status
========

Every test of ``tests.list`` passed in ``make test`` on the full and the
stripped build of an earlier tree. On the tree with the
priority turn only the following tests were run again, each on the seeds
and plusargs of ``tests.list``, and every run passed:

* full build: ``random``, ``stress``, every ``scene`` line, ``proto_c1`` to
  ``proto_c5`` and ``cache_turns``
* stripped build: ``stress``, every ``scene`` line, ``proto_c1`` to
  ``proto_c5`` and ``cache_turns``
* layout build: ``stress``, every ``scene`` line and ``cache_turns``

With the turn checks of section 1.6 in place, every line of ``tests.list``
was run on the full, stripped and layout builds by ``scripts/regress.py``
with two jobs, on the tree before the indirection write hold, whose T was
88 cycles lower. No turn check fired. The following table gives the results.

========= ==== ====== ====== ====== ============ ==================
Build     Runs Passed Failed Turns  Longest turn T at 200 cycles
========= ==== ====== ====== ====== ============ ==================
Full      92   92     0      2,147  3,209        323,996
Stripped  92   92     0      2,096  3,195        322,197
Layout    92   84     8      20,094 22,174       226,140
========= ==== ====== ====== ====== ============ ==================

Four of the layout failures are ``commit_many_jobs`` and
``commit_many_jobs_abort`` on both seeds, which are listed in
``dv/known_failures.list``. The other four fail on expectations of the
build size, not on a turn check, and had not been run on the layout build
before: ``regs`` reads 64 rays in CONFIG, ``commit_full`` and ``reads_full``
do not reach their stimulus conditions, and job B of ``reserve_done`` has no
result before the abort. The longest turn of the layout build is in
``reserve_done``, whose held reads give a memory latency of 22,664 cycles
there. ``cache_turns`` took 918 turns in the full build (longest 1,704 cycles,
longest ray step 8,797), 914 in the stripped build (1,735 and 11,547) and
2,170 in the layout build (2,709 and 35,674).

The ``stress`` runs take 540 to 2,840 turns each in the layout build and at
most 13 in the other two. The following table gives the measurements of
``perf`` and ``commit_perf`` on that tree, taken by ``make perf`` and
``make perf BUILD=layout`` with the seeds of ``perf.list``.

=========================== =========== ===========
Metric                      Full        Layout
=========================== =========== ===========
steps_per_cycle             0.933       0.584
passes_per_step             1.00        1.00
hit_rate                    1.00        1.00
steps_per_ray               30.4        29.6
rays_in_flight              256         64
slots_occupied_mean         255.7       63.8
commit_wait                 4           4
commit_wait_loaded          4           4
commit_throughput_ratio     0.996       1.006
turns                       0           0
=========================== =========== ===========

The full build gave 1.00 steps per cycle on an earlier tree. With one pass
per step, every hit and no turn, the present 0.933 means that about 7% of
cycles issue no pass. The cause was not measured, and the figure is above
the target. Sixty-four rays at 0.584 steps per cycle in the layout build
give about 110 cycles from one step of a ray to its next, which points to
the length of the step loop, not the issue rate, as the limit of that
build.

The following table gives the measurements of ``overlap_perf`` and
``overlap_commit``, taken by the same commands. In the full build the
window has no miss, no fill and no full MSHR file, and the step rate is
below the inverse of the passes per step (0.942) by about 5%. In the layout
build the 81 bricks of the case exceed the cache, and most replayed lanes
are misses or fill displacements.

=================================== =========== ===========
Metric                              Full        Layout
=================================== =========== ===========
steps_per_cycle (counters)          0.895       0.106
steps_per_cycle (probe)             0.895       0.106
selected candidates 5 or more       3.5%        3.4%
passes per step                     1.06        2.96
replay groups per step              0.026       1.93
replayed lanes per step, miss       0.000       1.21
replayed lanes per step, fill       0.000       1.47
replayed lanes per step, sub-bank   0.026       0.23
hit_rate (1 - MISSES / LOOKUPS)     1.000       0.783
served_rate (HITS / LOOKUPS)        0.990       0.480
slots occupied, mean (probe)        255.7       64.0
commit_latency                      6 cycles    6 cycles
commit_wait                         4           4
commit_throughput_ratio             1.004       1.094
turns, overlap_perf                 10          1,911
turns, overlap_commit               10          1,895
=================================== =========== ===========

Test ``scene`` with ``+measure`` on ``perf.scene`` gives 0.823 steps per
cycle over the whole run in the full build (1.01 passes and 0.013 replays
per step, hit rate 0.992, 17 turns), and 0.238 in the layout build (1.78
passes and 0.78 replays per step, hit rate 0.755, 642 turns).

``commit_many_jobs`` and ``commit_many_jobs_abort`` pass in the full build
with a commit latency of 6 cycles and no turn. In the layout build both
fail on their stimulus conditions and are listed in
``dv/known_failures.list``. That build fetches a descriptor only while at
most 15 older jobs are not completed (interface specification, section
5.1), so the new epoch's job is fetched only after most of the 16 small jobs
have completed. At the commit 1 small job and 44 rays were in flight, and
the commit latency was 6 cycles. ``make perf`` took 99.8 CPU-seconds of
runs in the full build and 244.7 in the layout build.

The probe sees the epoch slot taken 2 cycles after the COMMIT write's
response, and COMMIT_WAIT counts from there.

The baked cases ``perf``, ``shapes_small``, ``shapes_blend``,
``visibility``, ``overlap``, ``mixed`` and ``mixed_blend`` were baked again
with boxes taken from their baked cells, and every box of every case passes
``bake_scene.py --check``. They agree with the model on every expected
result, and the unit matches the model in both builds. Against the float64
model, 99.71% of the 4,096 rays of ``mixed`` and ``mixed_blend`` are within
2 LSB (2,042 of 2,048 in each), and 798 of the 800 rays of ``visibility``.
Of the 12 misses of the two mixed cases, 6 part where d / (2 d_prev) is
between 0.95 and 0.997 with both runs on the same branch of section 7.3, and
6 part at t below 0.3 through a difference of 1.6 to 2.3% in d. A float64 model
that truncates the trilinear weights as the unit does (interface
specification, section 7.6) is within 2 LSB of the unit on every one of
them. ``shapes_small`` gives 93 of 96 (96.9%), and its three misses come
from the same weights, as section 7.6 of the interface specification gives.
Section 11 gives the coverage status.

The tests of sections 3.5 and 3.6 pass on both builds in ``make test``,
among them ``outside_grid``, ``set_thrash``, ``reserve_done``,
``retire_order``, ``commit_full`` and every seed of ``stress``.

The priority turn cases were run by ``scripts/regress.py --unit bcache_turn``
on seeds 1 to 3 in the full and the layout build, against the cache of this
tree. Every case passed on every seed of both builds, and no assertion
fired. The following table gives the turns that each case took on seeds 1,
2 and 3.

======================== ====================== ======================
Case                     Full                   Layout
======================== ====================== ======================
``turn_full_file``       13, 8 and 8            4, 4 and 7
``turn_in_flight``       5, 4 and 4             6, 5 and 3
``turn_ind_evict``       3, 4 and 4             4, 4 and 4
``turn_one_reservation`` 23, 21 and 18          11, 12 and 11
``turn_ind_thrash``      11, 8 and 17           11, 10 and 11
``turn_error_line``      3, 3 and 3             3, 3 and 3
``turn_two_lanes``       1, 1 and 1             1, 1 and 1
``turn_overfill``        1,263, 1,308 and 1,279 2,326, 2,289 and 2,280
``turn_prior_record``    1, 1 and 1             1, 1 and 1
``turn_hold_start``      2, 2 and 2             2, 3 and 3
``turn_same_line``       not run                4, 4 and 4
``turn_ind_write``       2, 2 and 2             2, 2 and 2
``turn_all_reserved``    1, 1 and 1             1, 1 and 1
``turn_error_request``   1, 1 and 1             1, 1 and 1
``turn_every_slot``      223, 223 and 223       52, 52 and 52
``turn_reorder``         6, 6 and 7             5, 4 and 6
``turn_dropped_pick``    5, 5 and 5             5, 5 and 5
======================== ====================== ======================

The following table gives the bounds and the longest turn and wait of any
case and seed. T and W are those of the bench at its own fill latency
(400 cycles, and 120 in ``turn_overfill``), with the MSHR wait Ra of design
review row V1 and the holder's pass Pb of row V6. The longest turns and
waits were measured with the bounds before V1, which were lower, so the runs
also meet the present bounds.

====== ============= ======= ============== ========== ===========
Build  Longest turn  T       Longest wait   W          Latency
====== ============= ======= ============== ========== ===========
full   3,779         357,044 4,936          92,899,300 400
full   1,815         311,284 9,129          81,001,700 120
layout 2,740         271,028 4,391          18,434,596 400
layout 2,011         212,980 17,166         14,487,332 120
====== ============= ======= ============== ========== ===========

The cases ``turn_ind_write``, ``turn_all_reserved`` and ``turn_error_request``
were run later, on the tree that holds
an indirection write for one cycle when it meets the served lane's line read
(design review, row V6). Their turn counts come from that run, which was
made with the binaries that ``scripts/regress.py`` builds, started by hand
with its command line, and in which every case of the bench passed on every
seed of both builds. Before that hold, ``turn_ind_write`` failed on seed 1
of both builds. The served lane was left pending in 1,414 of 1,415 passes of
the holder in the layout build and in 2,078 of 2,079 in the full build, and
the turn passed the T of that tree at the case's 100-cycle fill latency
(209,692 and 307,996 cycles) at cycles 210,129 and 308,451. With the hold,
the second pass of the holder, the first that hit its brick, decided the
served lane on every seed. In ``turn_all_reserved`` all seven MSHRs freed
were reserved for waiters when the holder issued, and its served lane
allocated 523 cycles (layout) and 1,291 cycles (full) after its miss on
every seed, against Ra of 3,696 and 5,040. In ``turn_error_request`` the
waiter allocated 11 cycles after the error pass on every seed, about 1,500
cycles before the DONE write-back. The whole bench took 30.0, 35.9 and 28.2
CPU-seconds on layout seeds 1 to 3 and 58.8, 57.1 and 54.0 on full seeds 1
to 3 in that run.

In ``turn_prior_record`` the served lane's brick was read once on every seed,
with 26 (full) and 8 (layout) brick fills in its set. In
``turn_hold_start`` the second ray allocated in the held set before the
holder's first group of the turn on every seed, and the holder took the
next way given back there 37 cycles after it was given back. In
``turn_error_line`` the second starved ray allocated in the held set
between the error pass and the DONE write-back 1,500 cycles later on every
seed. In ``turn_same_line`` lane 2 replayed behind lane 0 in one pass and
the brick was read once on every layout seed.

The cases ``turn_every_slot``, ``turn_reorder`` and ``turn_dropped_pick``
were added at the same time on the tree before that hold, and run with the
whole bench there by
``scripts/regress.py --unit bcache_turn --jobs 2``, seeds 1 to 3 of both
builds, and every case passed. In ``turn_every_slot`` all 260 slots (full)
and all 68 slots (layout) were seen starved at once on every seed. The
longest turn was 7,377 cycles (full) and 7,185 (layout), the turn that
held through the setup, and the longest wait was 11,959 and 8,326 cycles.
In ``turn_dropped_pick`` the three later hand-overs passed two, three and
three slots on every seed of both builds. The turn landed 1 cycle after
the end of a turn with no slot passed and 4, 5 and 5 cycles after it with
slots passed, against H of 261 (full) and 69 (layout).

The following table gives the longest turns of ``turn_reorder`` on seeds
1, 2 and 3. The first run uses the bench memory, in which no burst went
ahead of an older ready one, and is checked against T. The second is the
reordered run, in which 31 to 39 bursts went ahead of an older one and an
unheld burst waited up to 554 cycles from its ready cycle to its first
beat. T was not checked there.

====== ======================= ======================= ======================
Build  Bench memory            Reordered               Added
====== ======================= ======================= ======================
full   1,598, 1,613 and 1,726  2,299, 2,126 and 2,071  701, 513 and 345
layout 1,315, 1,261 and 1,342  2,492, 2,600 and 2,655  1,177, 1,339 and 1,313
====== ======================= ======================= ======================

Run alone on seed 1 (``+progress=11`` to ``+progress=13``), the three cases
took 1.3, 0.7 and 0.3 CPU-seconds in the full build and 0.5, 0.4 and 0.2 in
the layout build. The whole bench, with the three cases, took 79.4, 79.4
and 64.2 CPU-seconds on full seeds 1 to 3 and 62.1, 62.8 and 49.8 on layout
seeds 1 to 3 on the shared machine.

The overfill phase of the layout build took 42.7 CPU-seconds when run alone
on seed 1 (``+progress=7``, 1,150,000 cycles, 2,302 turns), against 25.2
for the same phase at 640,000 cycles (1,298 turns), run in the same way
and at the same machine load. The whole bench took 45.6, 45.6 and 36.7 CPU-seconds on layout seeds
1 to 3 and 63.8, 65.2 and 68.5 on full seeds 1 to 3.

The top-level test ``cache_turns`` was run on seed 1 in the three builds
by ``scripts/regress.py`` with the plusargs of ``tests.list``, against the
cache with the priority turn, on the 2,816 rays of ``overfill.scene``. The
following table gives its figures. CPU is the run's own process time.

======== ========= ===== ============ ============ ===== ======
Build    Cycles    Turns Longest turn Longest step CPU s Result
======== ========= ===== ============ ============ ===== ======
full     305,495   918   1,704        8,797        44.0  pass
stripped 303,629   914   1,735        11,547       47.4  pass
layout   1,562,002 2,170 2,709        35,674       154.9 pass
======== ========= ===== ============ ============ ===== ======

In every build each of the 2,816 results matched the model, no assertion
fired, and no turn or step came near T or W. The layout run took 130.4
CPU-seconds on a less loaded host. With the earlier 1,536 rays of the case
the layout build took 1,219 turns in 864,020 cycles, below the minimum of
2,000, so the case was baked again with ``--rays 2816``. After the cache's
record and turn changes that followed, ``cache_turns`` was run again in the
three builds and gave the same cycles and turns (149.2 CPU-seconds in the
layout build).

The cache unit bench ``dv/unit/bcache`` was run by ``scripts/regress.py
--unit bcache`` on seeds 1 to 3 in the full and the layout build, on the
same tree. Every seed of both builds passed, the random traffic and every
directed case included, and no assertion fired. In ``holder_leaves`` the
holder issued its first group of the turn in bench cycle 1,610, its FINISH
pass in 4,020 and the turn ended in 4,023 on every seed, and no claimer
took a way of the held set before the turn end. The case was done by
cycles 5,944, 5,675 and 5,542 in the full build and 5,949, 5,781 and 6,114
in the layout build. The earlier time-out at cycle 40,000 came from the
bench, whose end test waited for ray 0, which the case never admits.

After the brick lines were made to drop at an atlas base change, the bench
with the ``atlas_move`` case was run by ``make test-bcache JOBS=2``, and all
six runs (seeds 1 to 3, full and layout builds) passed with no assertion
firing. The case was done by cycles 2,093, 2,130 and 2,049 in the full build
and 2,141, 2,244 and 1,952 in the layout build, with 16 bricks read. The
same bench was run on a copy of the tree with the earlier ``rtl/chf_bcache``,
where all six runs failed with 18 errors each, every one of them in
``atlas_move``. There the brick lines were still valid four cycles after
the move, no brick was read at the new base, and every lane of the second
and third rounds returned the bytes at the first base. On the new tree
``make test-bcache_turn JOBS=2`` passed on all six runs, and ``make lint``
and ``make elab`` passed on the full and stripped builds. The top-level
tests ``single_job``, ``random``, ``reset_traffic`` and ``cache_turns`` (with
the scene of its ``tests.list`` line) passed on seed 1 of the full build,
and ``cache_turns`` took 918 turns, the longest 1,704 cycles, as before.

10 Formal proofs
================

``make formal`` proves the invariants of the requirements with SymbiYosys on
the formal build (``rtl/chf_formal.f``: 8 rays, two epoch slots, two MSHRs).
Each proof takes the smallest cluster that holds the state of its property,
here one unit, or for the served-lane decision the brick stages with the
fill unit, in a harness under ``formal/`` that drives the unit's inputs
within what the specification and the neighbouring units guarantee.
``scripts/formal.sh`` runs every ``formal/*.sby`` job, ``FORMAL_JOBS`` at a
time (four unless set), and fails unless each one ends with the status PASS,
so an undecided proof, a counterexample or a missing tool fails the target.
Jobs named on its command line (for example ``scripts/formal.sh waiters
waiters_cover``) run alone, under the same rule.

10.1 Properties in the RTL
--------------------------

The properties sit at the end of each unit in a block that is compiled when
``CHF_FORMAL`` is defined, which the sby read step does, or when
``SYNTHESIS`` is not, so the Verilator builds of every unit test and
top-level test check the same properties as concurrent assertions. Each is a
clocked ``assert property`` of one expression, and the ghost state that a
property needs (per-slot admission epochs, folded candidates, rays owed a
wake-up) is kept in the same block. Two properties of chf_rayq_sched
(``f_static_epoch``, ``f_static_read_epoch``) read the flop model of the
static RAM and are compiled for the formal build only, because the full
build maps that RAM to macros. The harnesses add their own assumptions and
a few lemmas (``l_*``), which are proved together with the properties and
help k-induction close.

10.2 Results
------------

The following table lists the proofs. Times are the wall-clock seconds of
each job and, in parentheses, its processor seconds. The rows of the epoch
table, the scheduler, the fold and the cone were measured on this tree by
``scripts/formal.sh`` with ``JOBS`` set to 1 or 2, on a shared machine at a
load average between 16 and 22. The rows of the brick cache come from an earlier
run of each job alone, at a load average of about 14, and were not run
again.

======================================== ============================= =========== ================= ====== ========
Property                                 Cluster (job)                 Engine      Depth             Result Time
======================================== ============================= =========== ================= ====== ========
No slot released with a reference        chf_epoch (``epoch``)         smtbmc      k-induction, 8,   pass   16 (5)
(``f_release_unreferenced``), a slot                                   yices       full proof
with references stays live
(``f_referenced_live``,
``p_outstanding_live`` against the
harness's own count)
A referenced slot keeps its sequence     chf_epoch (``epoch``)         smtbmc      k-induction, 8,   pass
number and parameters                                                  yices       full proof
(``f_held_epoch_stable``)
Retirement in sequence order, one at a   chf_epoch (``epoch``)         smtbmc      k-induction, 8,   pass
time, never of a live epoch                                            yices       full proof
(``f_retire_in_sequence``,
``f_live_unretired``,
``f_retire_behind_current``)
Every pass belongs to an admitted ray    chf_rayq_sched (``sched``)    smtbmc      k-induction, 8,   pass   251 (107)
without a result and is its only pass                                  yices       full proof
in flight, one DONE write-back per
admission, a slot offered again only
after its free (``f_issue_open_ray``,
``f_one_result``,
``f_free_slot_settled`` and the
slot-state lemmas)
Every pass carries the admission epoch:  chf_rayq_sched (``sched``)    smtbmc      k-induction, 8,   pass
the static RAM holds it for every open                                 yices       full proof
slot, its first read stage and its
output return it beside the slot
flags, and the issued record carries it
(``f_static_epoch``,
``f_static_read_epoch``,
``f_issue_admission_epoch``,
``f_epoch_kept``)
A wake-up is never lost, and a parked    chf_rayq_sched (``sched``)    smtbmc      k-induction, 8,   pass
ray is ready the cycle after it                                        yices       full proof
(``f_wake_not_lost``, ``f_wake_held``)
A pass after a READY write-back issues   chf_rayq_sched (``sched_t``)  smtbmc      k-induction, 4,   pass   196 (46)
the t last written back for its slot                                   yices       full proof
(``p_t_read_back``), and no pass issues
a t below that of the slot's pass before
it, if that pass was issued with t at
most tmax (``p_t_never_decreases``)
Each candidate of a step is folded at    chf_fold (``fold``)           abc pdr     full proof        pass   748 (183)
most once, only if selected, and a
complete step has folded all of them;
the pending mask is the selected
candidates not yet folded
(``f_fold_once``, ``f_fold_selected``,
``f_fold_complete``, ``f_fold_pending``)
The aperture written for the next step   chf_cone, arithmetic cut      smtbmc      k-induction, 8,   pass   7 (2)
never exceeds the step's own, a first    (``cone_step``)               yices       full proof
step starts at 1.0, and t after a step
that continues is at least t
(``f_aperture_never_increases``,
``f_first_aperture``, ``f_early_t``)
t written back is never below the        chf_cone, arithmetic cut      smtbmc      BMC, 64 cycles    pass   124 (42)
step's t (``f_t_never_decreases`` and    (``cone_t``)                  yices       from reset
the stage checks ``f_middle_t`` to
``f_last_t``)
An MSHR is granted only when free or to  chf_bcache_mshr (``mshr``)    smtbmc      k-induction, 10,  pass   3 (1)
the ray that reserved it, a reserved                                   yices       full proof
MSHR holds nothing, one reservation per
ray, one MSHR per key, and the
reservation report names exactly the
rays that hold one
(``f_grant_exclusive``,
``f_reserved_unheld``,
``f_one_reservation_per_ray``,
``f_one_mshr_per_key``,
``f_check_reserved``)
A cache way is held by at most one fill  chf_bcache_mshr (``mshr``)    smtbmc      k-induction, 10,  pass
or pinned line (``f_way_exclusive``),                                  yices       full proof
and no ray but the holder is granted an
MSHR in the held set (``f_held_set``)
Nothing is lost from a wait record: a    chf_bcache_waiters            smtbmc      k-induction, 10,  pass   185 (228)
ray that took a record, joined the       (``waiters``)                 bitwuzla    full proof
full-file or way mask or waits on the
holder's request keeps one of them until
it is woken, freed or reissued
(``f_waiter_kept``)
Every ray whose record names an MSHR     chf_bcache_waiters            smtbmc      k-induction, 10,  pass
that fills or is poisoned, and every     (``waiters``)                 bitwuzla    full proof
indirection record at a poison of the
indirection cache, is woken in the next
cycle (``f_wake_bound``), and a way
given back or a hold that ends wakes the
whole way mask (``f_way_woken``)
A reservation is offered only to a ray   chf_bcache_waiters            smtbmc      k-induction, 10,  pass
without one, a pick made for the holder  (``waiters``)                 bitwuzla    full proof
names the holder, and every slot number
of the two units lies within the build
(``f_one_reservation``,
``f_holder_first``, ``f_slot_range``)
A starved ray takes the turn after at    chf_bcache_turn               smtbmc      k-induction, 10,  pass
most ``RAYS`` turns of other rays        (``waiters``)                 bitwuzla    full proof
(``f_turn_bound``), the pointer and each
fresh pick lie no further round than
that (``f_turn_pointer``), and the
holder is starved, with the hold and the
request only inside a turn
(``f_holder_starved``)
Only the served lane waits in a turn     chf_bcache_turn               smtbmc      k-induction, 10,  pass
group, as lane 0 of its issue and of its (``waiters``)                 bitwuzla    full proof
first brick pass, so the holder's two
records and its reservation serve one
lane (``f_served_lane``)
The holder is not offered an MSHR while  chf_bcache_turn               smtbmc      k-induction, 10,  pass
it holds a reservation                   (``waiters``)                 bitwuzla    full proof
(``f_holder_one_reservation``)
The holder's full-file request starts    chf_bcache_turn               smtbmc      k-induction, 10,  pass
only at a join of the holder or a take   (``waiters``)                 bitwuzla    full proof
and clears in the cycle after its grant,
the decision, a release or an error
finish (``f_request_start``,
``f_request_end``), and an error finish
of the holder ends the hold in the next
cycle (``f_hold_error_end``)
Each MSHR's count equals the number of   chf_bcache_records            smtbmc      k-induction, 10,  pass
records that name it (``f_count_exact``) (``waiters``)                 bitwuzla    full proof
A kept record names a record of the      chf_bcache_records            smtbmc      k-induction, 10,  pass
holder and is never ended by a pass      (``waiters``)                 bitwuzla    full proof
group of the holder (``f_kept_held``,
``f_kept_stays``), a wait of the served
lane leaves the holder a kept brick
record (``f_served_wait_kept``), and the
deciding pass turns that record into a
record of its own group
(``f_decided_record_stays``)
A brick record is kept through one group chf_bcache_records            smtbmc      k-induction, 10,  pass
in which a lane that hit replays, and    (``waiters``)                 bitwuzla    full proof
ends at the last pass of the next group
(``f_replay_once``)
A served lane that reaches the brick     chf_bcache_brick and          smtbmc      k-induction, 4,   pass   29 (16)
lookup with its entry found while its    chf_bcache_fill (``decide``)  yices       full proof
filled line is pinned is decided at
that pass, with a sample read or an
error (``f_served_decided``,
``f_served_outcome``), because the
pinned line keeps its way and tag
(``l_pin_line``)
No fill beat is forced in the bank read  chf_bcache_brick and          smtbmc      k-induction, 4,   pass
cycle of the served lane                 chf_bcache_fill (``decide``)  yices       full proof
(``f_served_beat_unforced``,
``l_force_settled``)
A served lane whose indirection lookup   chf_bcache_ind and            smtbmc      k-induction, 5,   pass   85 (21)
meets its pinned indirection line reads  chf_bcache_fill               bitwuzla    full proof
that line at the pass, with no fill      (``decide_ind``)
write in the cycle of its line read, and
its entry stage gives a brick slot, a
margin value or an error
(``f_served_ind_hit``,
``f_served_ind_unwritten``,
``f_served_ind_decided``), because the
pinned line keeps its way and tag
(``l_pin_line``)
The served lane's indirection line read  chf_bcache_fill (``fill``)    smtbmc      k-induction, 4,   pass   17 (5)
never meets a write, a free or an                                      yices       full proof
install (``f_served_read_unmet``), a
beat not taken is taken in the next
cycle (``f_held_written``), every beat
is freed once, in order and with its
own data (``f_beat_order``,
``f_beat_room``), and the beat-ready
drops only for a second hold within a
run of beats (``f_ready_drop``,
``l_ind_state``)
Every priority turn ends within 2,832    chf_bcache_turn               smtbmc      k-induction, 8,   pass   24 (8)
cycles of its take                       (``turn_end``)                bitwuzla    full proof
(``f_turn_ends``), under the pass
period, wait and write-back bounds of
section 10.3, because the cycles spent
stay within the lanes decided, the
passes of the served lane and the
cycles since its last pass (``l_age``,
``l_phase``, ``l_tries``)
======================================== ============================= =========== ================= ====== ========

The waiters job now also holds the turn and the wait records
(``chf_bcache_turn`` and ``chf_bcache_records`` sit inside
``chf_bcache_waiters``), and it takes the most processor time of the jobs.
``sched_t`` closes at depth 4. Its lemmas (``l_t_*``) tie the progress RAM,
its two read stages and the issued record to the harness's copy of the last
write-back of each slot.

The following table lists the cover jobs. Each one reads the harness of its
proof and passes only when every cover statement of the harness is reached.
The step column gives the step in which the last cover was reached, and
times are given as for the proofs.

==================== =============== ===== ====== ==== ====== =========
Job                  Engine          Depth Covers Step Result Time
==================== =============== ===== ====== ==== ====== =========
``mshr_cover``       smtbmc yices    16    2      3    pass   2 (1)
``waiters_cover``    smtbmc bitwuzla 24    14     13   pass   125 (123)
``decide_cover``     smtbmc yices    12    10     6    pass   25 (13)
``cone_step_cover``  smtbmc yices    52    5      48   pass   176 (46)
``cone_t_cover``     smtbmc yices    52    3      48   pass   105 (49)
``epoch_cover``      smtbmc yices    42    9      39   pass   74 (27)
``fold_cover``       smtbmc yices    28    10     25   pass   92 (40)
``sched_cover``      smtbmc yices    16    11     13   pass   153 (61)
``fill_cover``       smtbmc yices    12    5      5    pass   6 (1)
``decide_ind_cover`` smtbmc yices    16    10     8    pass   76 (20)
``turn_end_cover``   smtbmc bitwuzla 30    9      15   pass   63 (27)
==================== =============== ===== ====== ==== ====== =========

The first three rows were not run again on this tree. Among them,
``c_served_wait``, ``c_decide_keep`` and ``c_hold_error_end`` reach the
cases that ``f_served_wait_kept``, ``f_decided_record_stays`` and
``f_hold_error_end`` constrain.

The new cover jobs reach the following cases:

* ``cone_step_cover``, a first step, a step that advances t and one that
  ends LIT, both at the stage of ``f_early_t``, and an aperture written to
  the cone RAM that shrinks and one that is kept;
* ``cone_t_cover``, at the write-back, a READY step that moved t, a LIT
  finish whose exit t lies above the step's t, and a replay;
* ``epoch_cover``, both slots live, a stalled and a future lookup, a ray and
  a job bound to one epoch, a superseded epoch still awaiting lookups, the
  release of an epoch that held a ray, a retirement, and a COMMIT held until
  a slot frees;
* ``fold_cover``, a complete and an incomplete step, a second pass that
  folds, every lane folding in one pass, an error, a park, a FINISH pass, a
  replay that completes the step or leaves it incomplete again, and a second
  replay that completes it;
* ``sched_cover``, a pick of every kind (first step, next step, replay,
  FINISH of a ray whose result was set at admission and of an aborted job,
  copy token), a parked ray woken, a wake-up held across a PARK write-back,
  every slot open, a slot admitted again after its free, and a next step
  whose t read back lies above the t of the slot's pass before it.

The two cone jobs read one harness and keep their own covers with
``chformal``. A write-back cover lies 48 steps after reset and costs about
12 processor seconds, so ``cone_t_cover`` keeps three. A first version with
five more (SHADOW, STEP_LIMIT and ABORTED finishes, a PARK write-back and
write-backs in consecutive cycles) reached all eight in 121 processor
seconds. In the same way, ``sched_cover`` leaves out the pass FIFO running
out of credits and a replay that reads the t of a REPLAY write-back. Both
need 19 steps, and a run with them and without VCD traces reached all 13
covers in 84 processor seconds. The COMMIT held in ``epoch_cover`` takes 39
steps, because the 16 copy tokens of a commit must finish before the next
COMMIT is accepted. The fold and scheduler cover jobs run ``memory_map``
before ``prep``, because their flop RAMs as solver arrays made the scheduler
job several times slower. In the cone jobs the same pass made each step
slower, so they keep the arrays.

The whole ``make formal`` of ``.ci/run`` then passed all 23 jobs on this
tree, in 304 s of wall time and 1,074 CPU-seconds at four jobs. The t property of the
cone is bounded because k-induction through the 46-cycle pipeline, whose
longest side-band delay sits on a RAM, did not finish within ten minutes.
The depth of 64 cycles covers the reset and a full pass of the pipeline with
a new record in every cycle. The waiters job runs on bitwuzla because yices
took more than five minutes for step 7 of the base case. The ``decide`` row
and ``decide_cover`` were run alone by ``scripts/formal.sh decide
decide_cover`` at a load average of about 19. The ``fill`` row and
``fill_cover`` were run by ``JOBS=2 scripts/formal.sh fill fill_cover`` at a
load average of about 16. ``fill_cover`` reaches a held write (``c_held``)
and the beat-ready drop (``c_ready_drop``). ``turn_end_cover`` reaches ``c_turn_ends_after_fill``, a
turn that writes back after its served lane was decided behind its own brick
fill, and ``c_lane_after_waits``, a served lane decided after three waits.
Both turn-end jobs were run by ``JOBS=2 scripts/formal.sh turn_end
turn_end_cover`` at a load average of about 19. ``decide_ind`` runs on bitwuzla
because yices had not closed step 5 of the base case after three minutes, in
a run made before the fill unit joined that cluster. The ``decide_ind`` row
and ``decide_ind_cover`` were run by ``JOBS=2 scripts/formal.sh decide_ind
decide_ind_cover`` at a load average of about 22. After them ``decide``,
``decide_cover``, ``waiters`` and ``mshr`` passed again on this tree, run by
``JOBS=2 scripts/formal.sh`` at a load average of about 25, in 95 s (16),
39 s (13), 550 s (270) and 6 s (1). With the drop of the brick lines at an
atlas base change, ``decide`` fails in induction on ``l_pin_line`` unless
the base is held (section 10.3). With that assumption ``decide``,
``decide_cover``, ``decide_ind`` and ``decide_ind_cover`` passed, run by
``JOBS=2 scripts/formal.sh decide decide_cover decide_ind decide_ind_cover``
at a load average of about 8, in 12, 10, 12 and 14 s of wall time. The other
jobs were not run again.

10.3 Assumptions
----------------

The following table gives what each harness assumes of the unit's inputs.
Every harness asserts reset in the first cycle, and except for the cone it
leaves reset free afterwards. A cover job keeps the assumptions of its proof.

=========== ===================================================================
Job         Assumptions
=========== ===================================================================
epoch       No COMMIT and no staging change while STAGING_BUSY is set. A job
            binds the cycle after a lookup that found its slot live, at most
            four jobs and eight rays are bound, a ray is admitted under a
            bound job and freed or unbound only with a count above zero, the
            fetch pointer moves on job_fetched over an eight-entry ring, and
            copy tokens finish in index order after their request.
sched       Admission into a free slot of the build. Every issued pass returns
            one write-back, a free follows a DONE write-back, and credits come
            back only for passes issued. Copy tokens, wake-ups and aborts are
            free.
sched_t     As for sched. A write-back that leaves the ray in its slot carries
            a t at least that of the slot's pass in flight, if that pass was
            issued with t at most tmax, which is what ``f_t_never_decreases``
            of the cone proves. The properties and lemmas that the sched job
            proves are taken as assumptions. ``sched_cover`` also reads the
            harness with ``FV_SCHED_T`` defined and runs under the added
            write-back assumption, so its covers are also reached under the
            assumptions of sched.
fold        Passes of a group are consecutive, of one slot and one kind, and
            lanes of a pass name distinct candidates. A step starts for a slot
            with no group in the fold and no replay owed, and a replay starts
            only for a slot whose last group ended incomplete, with the mask
            it left.
cone_step,  No copy token, and a record that steps has t at most tmax. Reset
cone_t      is asserted in the first cycle only. The multipliers, the square
            root and both reciprocal units are cut points whose outputs are
            free in every cycle, so the proofs hold whatever they compute.
mshr        A request that found a way names a key that no active MSHR of its
            kind holds and a way that the held mask of its set shows free.
            Fill ends name live MSHRs of their kind and never a poisoned one
            with data, and a reservation goes to a ray without one while a
            full-file waiter exists and an MSHR is open. The hold (its ray,
            kind and set) and the turn inputs are free in every cycle.
decide      The stage valids follow the pass carry of chf_bcache. The MSHR
            file grants only a request that found a way, and a brick fill
            installs into a way that holds no valid line. The pin stands for
            the filled MSHR that the served lane's kept record names. It is
            taken at any brick install, ends in any cycle and at an
            invalidate of its key, and while it stands the held mask of a
            request in its set contains the pinned way. The head beat of the
            fill FIFO stays settled from its first settled cycle until it is
            taken. The atlas base stays at its reset value of zero, because
            ATLAS_BASE is written only while the unit is idle, with no line
            pinned, and the cluster does not model that. Every other input of
            the two units is free, the flag that marks the holder's first
            pass at the brick lookup stage included.
decide_ind  The stage valids and the lane valid and outside flags follow the
            pass carry of chf_bcache. The MSHR file grants only a request that
            found a way, and an indirection fill installs into a way that
            holds no valid line. The pin stands for the indirection MSHR that
            the served lane's kept record names. It is taken at any
            indirection install, ends in any cycle and at a range invalidate
            that covers its key, and while it stands the held mask of a
            request in its set contains the pinned way. The fill unit's flag
            of the served lane's line read is the harness's served flag at
            the lookup stage. Every other input of the two units is free, the
            served flag included.
fill        The served lane's indirection line read is never flagged in two
            cycles running, and the memory keeps an indirection beat that was
            not taken. Every other input of chf_bcache_fill is free.
waiters     MSHRs are allocated when idle, at most one per cycle, then filled
            and released, or poisoned and drained, and take the kind of the
            cache that allocated them. Merges target live MSHRs of their own
            cache outside their fill and poison cycles. At most one brick
            MSHR is poisoned or loses its pins in a cycle, and each cache ends
            at most one fill per cycle. Brick events come with a pass at the
            brick stage, a pass group is one pass or two in consecutive
            cycles of one ray, and a group reaches the brick stage only after
            its issue at the indirection stage. A way is given back at every
            poison and release. A reservation follows a valid pick, and a ray
            that holds one never joins the full file. The MSHR file never
            allocates in the held set for another ray. The served lane is
            decided only at a pass that waits nowhere, after no wait in the
            indirection cache of its group, and not while a kept record names
            an MSHR whose fill is still due. Steps end and slots are freed
            only with no pass group of the ray in flight.
turn_end    Every ray has at most one pass group between its issue and its
            first pass at the brick allocation stage, which comes within 4
            cycles of the issue, and a group's later passes are left out. The
            holder issues within 16 cycles of its last pass, or of the event
            that the pass waited for, and does not issue while it waits. Each
            wait ends within 8 cycles, which stands for the own fill under
            the memory bound, and for a reservation, a way or a write response
            under the MSHR file's priority to the holder. The pass after the
            served lane's own brick fill decides it, which stands for the
            ``decide`` and ``decide_ind`` jobs and for ``f_kept_stays`` and
            ``f_wake_bound`` of the waiters job. A lane waits at most 9 times
            for anything else, which is the count of section 5.4 of the
            interface specification and is not proved. A step has at most 8
            lanes and writes back within 16 cycles of its last decision.
            Every other input of chf_bcache_turn is free.
=========== ===================================================================

10.4 Limits
-----------

The proofs hold per unit under the assumptions above. They do not cover the
reads of the lane tables and the brick cache by epoch slot beyond the pass
records. The monotonic t and aperture are proved in the cone for each step.
The cone RAM holds the aperture, the last distance, its reciprocal and the
step count, but not t. The cone writes t back to the progress RAM of
chf_rayq_sched, which returns it for the slot's next pass, and ``sched_t``
proves that link by k-induction at 8 rays. With the write-back assumption
of ``sched_t`` removed, its induction fails at ``l_t_order``. The claims
across steps still rest on three links that are not proved together:

* the cone's own half of the t claim (``f_t_never_decreases``), which is
  bounded at 64 cycles (``cone_t``);
* the pass records from chf_box to chf_fold, which carry t and tmax of the
  issue unchanged to the cone;
* the cone RAM, which must return the aperture last written for the slot,
  and which the unit testbench of chf_cone checks against its model of the
  stored entry.

The admission epoch of a pass is proved through the flop model of the
static RAM, so the macro mapping of the full build relies on the RAM
wrapper's own tests. Every harness has a cover job, and every cover
statement is reached (section 10.2), so the assumptions of each harness can
be met. The reach of four properties was checked by hand.
``f_way_exclusive`` fails within four cycles once the way assumption of the
indirection request is removed. On a copy of the RTL in which the
fill unit counts a wait in the cycle before the served lane's bank read,
``f_served_beat_unforced`` and ``f_served_decided`` fail at step 6, and on a
copy whose victim choice ignores the held mask, ``l_pin_line`` fails at
step 7. On a copy in which the fill unit takes the indirection beat
whatever the flag, ``f_served_read_unmet`` fails at step 3.

``f_waiter_kept`` owes nothing to a wait that a pass group takes after the
ray was already woken since the group's issue, because that wake-up is held
in the ray's flag in chf_rayq_sched (``f_wake_held``) and the ray returns
ready. The claim across the two units rests on that pairing and is not
proved as one cluster. In the same way, ``f_held_set`` proves in the MSHR
file that no other ray allocates in the held set, and the waiters harness
assumes it.

The turn proofs bound the number of turns that a starved ray sees before it
takes the turn, not the cycles. The cycle bound W of the interface
specification (section 5.4) also needs every turn to end, which rests on the
served lane being decided within a bounded number of passes after its fills.
The ``decide`` job proves the last step of that bound on the brick side. A
pass of the holder whose served lane finds its indirection entry, while the
lane's filled brick line is pinned, decides the lane at that pass, so the
own fill costs the one pass that Rc allows. The waiters proofs show that the
records which keep the served lane's lines stay until the decision
(``f_kept_stays``, ``f_served_wait_kept``) and that its fill wakes the holder
in the next cycle (``f_wake_bound``).

Three links of the bound are not proved. The harness pin stands for
``served_pinned`` of chf_bcache_waiters, and the claim across the two
clusters rests on that pairing. The served lane is taken to look up the key
of the MSHR that its kept record names, because one candidate of one step
maps to one brick slot under the admission epoch. The pass must also find
its indirection entry, which the ``decide_ind`` job covers below. Removing
any one of the harness assumptions alone leaves the induction of ``decide``
failing.

The ``decide_ind`` job proves the same step on the indirection side. A pass
of the holder whose served lane looks up the indirection line that its kept
record pins reads that line, and the lane leaves the entry stage with a
brick slot, a margin value or an error. An indirection line that the lane
found resident is not pinned and can be evicted while the lane waits in the
brick cache. The lane then misses on it once more, and its new wait takes a
kept record, whose line the job shows to keep its way and tag until the pin
ends (``l_pin_line``), so the eviction costs the lane one extra round and
happens once. The cover ``c_decided_after_eviction`` reaches a served lane
decided on a line that it had found resident, that a grant then evicted and
that a fill installed again. With the held-mask assumption removed,
``l_pin_line`` fails at step 5 of a BMC run.

A lane that hits its indirection line in the cycle in which an indirection
beat is written is left pending (chf_bcache_ind), so the fill unit holds
that write in the cycle that chf_bcache flags as the served lane's line
read. The ``fill`` job proves the hold in the fill unit alone, and
``decide_ind`` proves it against the lookup of the pinned line
(``f_served_ind_unwritten``). The covers ``c_served_write_held`` and
``c_served_beat_skid`` reach a served line read with a beat held, and with
a second beat arriving behind it. With the flag tied low, as before the fix
of design review row V6, ``f_served_ind_unwritten`` fails at step 4 of a
BMC run. The flag itself is checked in simulation only
(``a_served_read_unmet`` of chf_bcache).

The ``turn_end`` job proves the cycle bound of a turn in a reduced form.
Its cluster is chf_bcache_turn alone, and the lookup outcome of each turn
pass is a free input under the assumptions of section 10.3. The proof shows
that the turn logic itself carries every decided lane to the next one and
ends the turn at the write-back (the take arms the holder's next issue, the
armed first pass decides the served lane, and the step end ends the turn).
The figure follows the terms of T = 8 C + L in the interface specification
(section 5.4). Each of the 8 lanes takes at most 11 passes, 10 waits and the
deciding pass, as C counts them. Every pass is charged 32 cycles, which is
a group in flight at the take (4), one wait (8), the holder's pass period
(16) and the issue to the brick stage (4), so 8 x 11 x 32 + 16 gives 2,832
cycles, with the write-back of 16 cycles in place of L. T has the same
form with each wait and pass at the build's own term (Ra, Rb, Rc and Pb),
and it was not proved at those figures.

Three links of this bound are not proved. The count of 9 waits other than
the own brick fill is the argument of section 5.4 of the interface
specification. The wait lengths stand for the MSHR file, the memory and the
other rays' passes, because chf_bcache_mshr and chf_bcache_waiters are not
in the cluster, so the priority of the holder's request and the held set
(``f_one_reservation``, ``f_holder_first``, ``f_held_set``) are paired with
this job only by argument. The deciding pass after the own fill rests on the
``decide`` and ``decide_ind`` jobs in the same way. The job depends on the
RTL. On a copy whose take never arms the holder's issue, ``l_phase`` fails
at step 6 of the base case, and on a copy that never decides the served
lane ``l_age`` fails at step 7 of the base case.

The ``a_*`` checks of the cache units are compiled out of the formal read and
run in simulation only. Among them, the following have no formal
counterpart:

* ``a_holder_request_served`` (chf_bcache), a free MSHR is reserved for the
  holder's request in the same cycle;
* ``a_holder_out_of_mask`` (chf_bcache_waiters), the holder is never in the
  full-file mask while it waits on its request;
* the record checks of chf_bcache_records (``a_second_pass_follows``,
  ``a_write_not_dropped`` and the others).

``a_served_pinned_decided`` and ``a_served_beat_unforced`` (chf_bcache) are
matched by ``f_served_decided`` and ``f_served_beat_unforced`` of the
``decide`` harness, which reads the brick stages and the fill unit but not
the signals of chf_bcache itself.

In simulation the cache properties were run on this tree by the unit test
of the turn (``dv/unit/bcache_turn``, full and layout builds, seeds 1 to 3),
which passes with no assertion firing. The unit test of chf_bcache
(``dv/unit/bcache``, full and layout builds, seeds 1 to 3) runs its random
traffic and every directed case with no assertion firing (section 9). The
unit tests of chf_rayq, chf_epoch, chf_fold and chf_cone were not run again
on this tree outside ``make coverage``.

11 Coverage
===========

``make coverage`` builds every unit testbench and the top level with
Verilator line and user coverage (``--coverage-line --coverage-user``) into
``build/cov``, runs the same lists as ``make test`` there, and merges the data
file of every run with ``verilator_coverage``. ``scripts/coverage.py`` counts
the line and branch points of each directory of ``rtl/`` from the merged file.
A point counts as reached when any instance, parameter set or build reaches
it, so the unit suites' layout and formal configurations add to the full and
stripped builds. Verilator gives a branch point to each arm of a conditional
operator and of some if statements, and a line point to every other block,
the arms of the remaining if and case statements among them. Code that no
build elaborates has no point.

The script takes its list of runs from the plan of ``scripts/regress.py``,
so every build and seed of every unit bench and every top-level test of
``make test`` must have left a data file. A run that ``build/cov/regress.log``
reports as a known failure is left out, with or without a data file. The
target fails in any of these cases:

* ``build/cov/regress.log`` is missing, has no summary line or reports a
  failing run
* a run that counts wrote no data file
* ``verilator_coverage`` is not on the path or fails
* a line of the merged file does not parse
* a file of ``rtl/chf_full.f`` or ``rtl/chf_stripped.f`` that holds a
  procedural block or a conditional operator outside its assertion section
  has no point
* an exclusion matches no point
* a cover group of section 4 has no bin, or a ``stress`` counter of
  section 4 was never printed
* a unit is below 90% of its line or branch points, or a cover group bin,
  cover property or ``stress`` counter is not reached, and
  ``dv/coverage/known_misses.list`` does not list it with its reason

Plain assignments and instances carry no point, and Verilator folds a
parameter check in an initial block at elaboration, leaving no point either.
``chf_trilin.sv`` and ``chf_top.sv`` hold nothing else, so they may have none.

Every exclusion sits in ``dv/coverage/exclusions.txt`` with its reason. The
only ones are constant functions, which Verilator runs at elaboration to fill
a localparam table and never at run time. The report, written to
``build/cov/report.txt``, holds every failure, the figures per unit, every
cover point with its count and every missed point. The annotated sources are
written to ``build/cov/annotated``.

Verilator 5.052 never counts an arm of an if or case statement whose body is
a return statement, because the return leaves the function before the arm's
counter. This was shown on a small function whose returning arms are taken.
Such arms stay in the figures as missed points, so the figures of the units
that contain them are lower bounds. They are ``access`` and ``ring_mask`` of
chf_regs, ``ring_mask`` of chf_epoch and ``record_dropped`` of
chf_bcache_waiters.

The tests ``reads_full`` and ``abort_close`` target the two cases that the
regression had not reached: 32 reads outstanding (``c_reads_full``) and an
ABORT in the cycle in which its job closes admission.

11.1 Status
-----------

``make coverage JOBS=6`` completed on the tree before the last coverage
script, recip bench and document changes, whose RTL is that of the present
tree. Every run passed (207 passed, 0 failed), and the present
``scripts/coverage.py``, run on its data, reports no problem. The
following table gives the merged figures after the exclusions.

============ ================ ================ =====================================
Unit         Lines            Branches         Missed points
============ ================ ================ =====================================
chf_bcache   155/155 (100%)   257/264 (97.3%)  Five assertion-section compares, the
                                               fill-wait count held while the fill is
                                               forced, a returning arm
chf_box      47/47 (100%)     48/48 (100%)
chf_cone     18/18 (100%)     36/36 (100%)
chf_epoch    34/34 (100%)     37/38 (97.4%)    Returning arm of ``ring_mask``
chf_fold     35/35 (100%)     47/48 (97.9%)    Repeated-candidate flag of an assertion
chf_mem      39/39 (100%)     52/52 (100%)
chf_rayq     139/140 (99.3%)  220/220 (100%)   Default arm of the slot state
chf_regs     75/79 (94.9%)    66/70 (94.3%)    Returning arms of ``access`` and
                                               ``ring_mask``
chf_result   21/22 (95.5%)    48/48 (100%)     Default arm of the status state
chf_trilin   23/23 (100%)     4/4 (100%)       (``chf_trilin.sv`` has no point)
chf_xform    22/22 (100%)     2/2 (100%)
common       72/72 (100%)     56/56 (100%)     14 points of constant functions
                                               excluded
macros       10/10 (100%)     20/20 (100%)
top          6/6 (100%)       0/0
All          696/702 (99.1%)  893/906 (98.6%)
============ ================ ================ =====================================

Every unit meets the target of 90% of its lines and of its branches, and
``dv/coverage/known_misses.list`` lists nothing. Every bin of the eight
cover groups of section 4, every cover property of the two protocol
checkers (``c_reads_full`` among them, 2,110 cycles with 32 reads
outstanding) and every ``stress`` counter was reached. Six points were
reached exactly twice: ``mshr_full_during_tokens``, ``cg_job`` code 2,
``cg_abort`` at ``completed`` and at ``draining``, and ``cg_error`` bits 0
and 6.

The run took 2,162 s of wall time with six jobs, on an eight-core host also
running a layout and other builds at a load average of 9 to 19. Building the
top level first and starting each bench's runs as soon as its build is done
keeps the longest builds off the end of the run. The chf_bcache bench is the
largest build, at about 1,200 CPU-seconds with coverage at ``-O1``.

On the rayq bench at that load, a coverage build took 189 s at ``-O2`` and
72 s at ``-O1``, and seed 1 ran in 1.1 s and 1.5 s. On the box bench,
coverage raised the CPU time of the build and runs from 55 s to 80 s, and
that of the runs alone from 2.4 s to 2.6 s.

``make coverage`` runs the lists of ``make test`` and stops on any failing
test, so CI runs it in place of ``make test``. The cost of coverage in CI
is then the instrumentation overhead of the build and the runs, not a second
regression.

``.ci/run`` runs the steps of ``make ci`` one at a time and prints the wall
and CPU time of each. ``scripts/regress.py`` and ``scripts/mutants.py``
print the wall and CPU time of every build, run and proof and a total at the
end. The CPU time is that of the command's whole process group. For a group
killed on its time-out it is read from the live processes before the kill.

Within one regression the Verilator runtime is compiled once and copied into
the later benches, which takes about 22 CPU-seconds off every bench build
(the instrumented fifo bench went from 30.6 to 8.3 CPU-seconds). The
unmutated builds of ``make mutants`` share their runtime in the same way. A
top-level mutant runs with the plusargs of its line in ``dv/top/tests.list``.
``ring_pair`` passes after 19,994 cycles and has a cycle budget of 100,000,
so M24 meets the watchdog at 100,000 cycles instead of 400,000 (11.3
CPU-seconds for the run). The M24 pair of top-level builds, unmutated and
mutated, still takes 937 CPU-seconds, because the fault reorders the bench's
class header and every generated file is compiled again. No unit test of the
rayq bench kills M24 (seeds 1 to 3), so M24 stays on ``top/ring_pair``.

The compile time-out of the instrumented builds is 3,600 s. On the loaded
host the former limit of 1,800 s stopped both instrumented top-level builds
and both bcache builds on main, and both top-level builds on this tree. Each
of the 148 failures of that ``make coverage`` run on main was such a
time-out.

Every bench build sets its optimization level (``-O1`` with coverage,
``-O2`` without, ``-O1`` for mutants) through ``OPT_FAST`` and ``OPT_GLOBAL``
only, so the ``__Slow`` files, which run once at start, are compiled at
``-O0``. The largest ``__Slow`` file of the instrumented top-level bench took
15 CPU-seconds at ``-O0`` and more than 200 at ``-O1``. With this change the
instrumented top-level build of the full build took 523 CPU-seconds (198 s
of wall time with four jobs), where the same build with ``-O1`` throughout
was stopped at 1,800 s of wall time on the loaded host. On that binary
``single_job``, ``random``, ``ring_pair``, ``reads_full``, ``err_brick`` and
``scene`` (``smoke.scene``) pass in 0.3 to 2.7 CPU-seconds each. The
stripped build took 531 CPU-seconds, and ``ring_pair`` passes on it after
19,350 cycles. The two instrumented bcache builds took 835 and 679
CPU-seconds, and their six runs pass in 348 CPU-seconds. The figures of M24
above were taken before this change.

Compiling the whole of the mutant builds at ``-O0`` was measured and
rejected. It cut the
compile time of a large generated file of the bcache bench from 12.8 to 4.8
CPU-seconds, but the cone bench's seed 1 then ran in 38.3 CPU-seconds
instead of 5.4.

The following table gives the steps of ``.ci/run``, each timed on a clean
clone with an empty ``HOME`` on the shared eight-core host at a load average
of about 30. The main figures were taken with ``JOBS=8``, those of this tree
with ``JOBS=4``. CPU is user and system time.

=========== =================== =================== ================================
Step        Main wall / CPU     Tree wall / CPU     Result
=========== =================== =================== ================================
lint        33 s / 34 s         76 s / 38 s         Passed
elab        48 s / 48 s         92 s / 48 s         Passed
coverage    2,495 s / 1,352 s   stopped at 2,307 s  Failed on the compile time-out,
                                                    CPU of the killed builds not
                                                    counted
formal      785 s / 421 s       859 s / 397 s       Passed, 7 proofs
mutants     not finished        not run             Not measured as a whole
=========== =================== =================== ================================

The last complete mutant run took 82.5 CPU-minutes (section 12.4), before
the changes above. The M24 pair and the M29 proof (482 CPU-seconds) are its
largest items after the bcache mutants. An instrumented ``stress`` run takes
87 CPU-seconds (seed 1, 535,437 cycles), so the 16 ``stress`` runs of
``make coverage`` take about 1,400 CPU-seconds, while the other top-level
tests measured take under 3 CPU-seconds each. No complete coverage run and
no complete CI run were measured on this tree, so the two-core time of CI
is an estimate only. From the parts above, the rest of the unit suite at
about 900 CPU-seconds and the mutant step at its former 82.5 CPU-minutes, CI
needs about 10,900 CPU-seconds, or about 91 minutes on two cores. The
``scene`` cases other than ``smoke.scene``, the ``perf`` and ``commit_perf``
runs and the mutant step with the present flags were not measured.

12 Mutation check
=================

``make mutants`` plants 30 one-line faults in copies of the RTL and runs each
against the test that must catch it. The faults are deliberate test bugs.
None of them is a build option, and the sources in ``rtl/`` are never
changed. The table ``dv/mutants/mutants.tsv`` holds one fault a row with its
file, the old text, the new text, the killing test, its seed and the result.

12.1 Draw
---------

``scripts/mutants.py --pool <folder>`` writes two pools from the files of
``rtl/chf_*/`` and ``rtl/common/``, without the packages and the macro
models. A pool line is a line of logic outside the assertion section whose
text appears exactly once in its file. A condition, a select, a line with a
Boolean or comparison operator and an assignment to a handshake, state,
count or pointer signal goes in the control pool, and every other
assignment in the data pool. Fifteen lines were drawn from each pool with
the commands below. The pools as drawn are kept beside the table.

.. code-block:: sh

   shuf -n 15 --random-source=<(yes chiffonade-mutants) dv/mutants/pool_control.txt
   shuf -n 15 --random-source=<(yes chiffonade-mutants) dv/mutants/pool_data.txt

12.2 Run
--------

The script copies ``rtl/`` and ``dv/`` under ``build/mutants/<id>``, replaces
the old text by the new text and builds the killing bench with its
run-time code at ``-O1``. The old text must match exactly one whole line of its
file, so an edit of that line makes the check fail rather than skip it.

Every bench is first built once on the unmutated sources, and each killing
test and seed must pass there. A mutant's tree starts from a copy of that
build's objects. After Verilator has run on the mutated sources, every
generated file equal to its unmutated version gets back its old time stamp,
so make compiles only the files that the fault changed. The generated files
are not grouped into larger compile units (``--output-groups 0``), because
a group is rebuilt when any one of its files changes. A fault that changes
a class header still rebuilds every file that includes it, which is most of
the top-level bench for M24.

``make ci`` runs the mutant step with ``MUTANT_BASELINE=build/cov/regress.log``,
so the unmutated runs are shared with the coverage step, which has just run
every killing test and seed on the full build of the same tree. A bench
whose killing tests that log reports as passed is not run again unmutated.
Its unmutated build is still made when it has several mutants, because they
reuse its objects, and it is left out when it has one (the top-level bench,
cone, ram, box and xform), because that mutant is then built whole for about
the cost of the unmutated build alone. A bench with a test that the log does
not report as passed is built and run unmutated as above, and ``make
mutants`` on its own reads no log. With the logs of ``make test-cone`` and
``make test-regs``, ``scripts/mutants.py --only M04,M08,M22 --jobs 1`` took
162.7 CPU-seconds, against 186.5 without a log. The cone bench then took
29.3 CPU-seconds for the mutated build alone, against 36.2 for the
unmutated build, 4.3 for the reused rebuild and 5.6 for the unmutated run.

The eqy proof and the top-level bench start first, and the mutants of a
bench are queued as soon as its unmutated build is done. ``--jobs`` sets the
number of builds and runs side by side, each with one compile job. Every
build, run and proof is started in a process group of its own. The group is
killed on a time-out and when the script is stopped, so no compiler or
solver is left running.

A mutant is killed when the run prints a failing check, a failed assertion
or the cycle watchdog of the bench. A build error, a wall-clock time-out of
``MUTANT_TIMEOUT`` seconds (300 by default), a compile time-out of 1,800
seconds, a crash and a model that does not settle are failures of the
target, not kills. The target passes when every mutant is killed or proved
equivalent, with at most two waived, each with its reason in the result
column. ``scripts/mutants.py --only M04,M24`` runs the listed mutants with
their baselines.

12.3 Results
------------

``make mutants JOBS=2`` was run on the merged tree with the table as it
stands, and it passed: 29 mutants are killed, M29 is proved equivalent, and
none is waived. Every baseline passes. The following table counts the
mutants by killing test.

=================== ======= ======= ==========================================
Killing test        Control Data    Kind of kill
=================== ======= ======= ==========================================
unit/rayq           5       4       Failing checks, prefetch assertions
unit/result         4       1       Failing checks, result queue assertions
unit/bcache         1       5       Failing checks, MSHR and pin assertions
unit/regs           1       1       Failing checks
unit/fold           1       1       Failing checks
unit/box            1       0       Lane bound assertion
unit/xform          0       1       Failing checks
unit/cone           1       0       Failing checks
unit/ram            1       0       Failing checks
top/ring_pair       0       1       Cycle watchdog
eqy                 0       1       Proved equivalent
=================== ======= ======= ==========================================

M23 was drawn again after its first line left the RTL (the command is in the
table's header). On the merged tree it is killed by ``unit/bcache`` with
failing sample checks.

M24 takes the job slot from the ring index instead of the job counter. The
two agree in their low bits on every ring of four or more entries, so on the
tree on which the table was drawn the rayq bench (a ring of 16) passed with
seeds 1 to 5. ``ring_pair`` was added for it, on a ring of two entries. It passes on the unmutated sources, and
with M24 it stops on the cycle watchdog at 100,000 cycles.

M29 changes the default of a structure whose fields are all assigned after
it, which holds at every configuration. The script proves it equivalent with
eqy (``sat`` at depth 5) on ``chf_rayq_sched`` of the formal build (8 rays,
two epoch slots, two MSHRs), the smallest configuration of the project, with
the macro models as black boxes. The proof has 1,166 partitions and took
135.5 CPU-seconds (``scripts/mutants.py --only M29``, at a load average of
about 20 on eight cores). On the full build it had 3,355 partitions.

12.4 Run time
-------------

The run of section 12.3 took 47.4 minutes of wall time with 2 jobs and used
82.5 CPU-minutes, on a shared machine at a load average of about 25 on
eight cores. The bcache bench accounts for the largest share, because it
holds several cache instances and its unmutated build compiles 64 generated
files, and each of its mutants verilates the whole bench again (about 70
CPU-seconds) before compiling the files it changed.

Without the reuse and the split compile units, a run on the same tree and
at the same load passed the 1,800-second compile limit on the unmutated
bcache bench, whose 78 MB of generated C++ was then compiled as one unit.
In the CI run given in the README, on eight cores, the mutant step took
865 s of wall time and 3,426 CPU-seconds, which on two cores needs at least
29 minutes.
