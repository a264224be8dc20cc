=========
Test plan
=========

The top-level tests drive the block through its ports with the Python mesh,
the MESI agents of the harts and the memory model, and the reference model
checks every response, snoop and memory write against the Appleby-LLC
interface specification. You run them with ``make test``, or one suite with
``dv/run_tests.py SUITE``. A suite named ``NAME`` runs ``dv/tests/test_NAME.py``
on the default build, and ``NAME_reduced`` runs it on the build without the
stash engine, ECC and quotas.

Stash
=====

Directed tests
--------------

``test_stash.py`` builds each case from the harts' own requests, holds chosen
messages in the mesh to fix the order of a race, and then checks the holders
that the model expects and the memory writes that the memory port shows. Where
a test needs to know the way of a line, it gives the harts one-way or two-way
masks and lets a later fill show whether it evicts the line. On the reduced
build each test instead checks that a Stash gets an error Comp and changes
nothing.

.. list-table:: Stash tests
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Case
   * - ``test_stash_exclusive_read_wait``
     - A Stash of a line held M and another hart's ReadUnique of it, with each
       one arriving first and the offer accepted and declined, and with the
       reader as the target, which must decline
   * - ``test_stash_after_own_eviction``
     - The producer sends its Stash in the cycle in which the Comp of its own
       WriteBack or EvictClean of the line arrives
   * - ``test_stash_two_producers``
     - Two producers stash one line to two targets, to one target, and with
       the second producer as the first target
   * - ``test_stash_mask_update_in_flight``
     - The target's MaskUpdate is applied while the Stash waits for a way, and
       before the Stash is decoded
   * - ``test_stash_ways_busy``
     - Both ways of the target's mask hold fills that wait 400 cycles for
       memory, so the Stash waits and then evicts exactly one of them
   * - ``test_stash_relocation_ways_busy``
     - A hit outside the target's mask while both of its ways hold fills
       waits, then moves into one of them and leaves its old way free
   * - ``test_stash_dirty_victim``
     - A stash miss evicts an M{}, a dirty E{B} and an O{X} line
   * - ``test_stash_victim_readout_held``
     - A stash miss whose victim in the target's only way is an M{} line with
       known dirty data, sent while the mesh holds back every DAT out credit
       of the slice. Four hit reads of M{} lines in other sets use the eight
       credits that the slice holds, and four more wait for credits ahead of
       the victim's read-out. The producer answers DataPull at once, and the
       credits are released 400 cycles after the Stash arrives. The victim
       must be written to memory once with its dirty data, the stashed line
       must end O{T} with no memory write, and every hit read must return
       its line without the error flag
   * - ``test_stash_to_self``
     - The producer is the target, with the offer reaching it before and after
       its Comp
   * - ``test_stash_hit_in_mask``
     - A hit in a way of the target's mask stays in its way
   * - ``test_stash_hit_relocation``
     - A hit outside the target's mask moves into it, with the target's way
       free or holding a dirty line, and its old way is left free
   * - ``test_stash_rrpv``
     - A stashed line, placed on a miss or written in place, gets RRPV 0, so
       the next miss of its set evicts an older fill
   * - ``test_stash_pending_write``
     - A Stash of a line whose dirty eviction is still in the writeback
       buffer and waits 400 cycles for its write response
   * - ``test_stash_quota``
     - A Stash is refused when the producer's partition is at its quota and
       served when only the target's partition is
   * - ``test_stash_relocation_swap``
     - Two Stashes in one set whose targets' one-way masks each allow only
       the way of the other's line, queued behind open fills of their lines
       and sent in one cycle. Both complete, neither sends anything while the
       fills are open, and exactly one line is evicted and written to memory
   * - ``test_stash_relocation_chain``
     - The same with three Stashes whose one-way masks form a cycle over
       ways 0 to 2. One or two of the three lines are evicted
   * - ``test_stash_relocation_miss``
     - A relocating Stash waits while a fill holds its target's only way, and
       a miss whose only way holds the Stash's line arrives before or after
       the Stash gets its way. The miss evicts the line only in the first
       order

``test_stash_victim_readout_held`` runs on the seed in
``dv/tests/cases/stash_victim.txt`` (95) and logs, for each of its two rounds,
the cycles of the DataPull, of the WriteData flits that the slice takes and of
the victim's AW while the credits are held. On the RTL before the data array
held inbound beats for a victim's read-out, the test reached the overtaking in
its first round. The DataPull left 22 cycles after the Stash was sent, the
slice took both WriteData flits 2 and 5 cycles later, and no AW of the victim
had been issued when the credits were released. The data checker reported
``a_in_after_readout`` twice and ``a_readout_before_fill`` twice, and the
victim's memory write carried the stashed line's data (``f621c0dc..``) where
the model expected the dirty data (``c415f72b..``). With the hold in the data
array, both rounds pass on the same seed. The DataPull and the WriteData still
come while the credits are held (cycles 3614, 3616 and 3619 in the first
round, 8006, 8011 and 8014 in the second), and the victim's memory write
carries its dirty data.

``test_counters.test_counters_stash_swap`` repeats the swap of two Stashes in
each slice with the harts in four partitions, and compares the occupancy
counters with the reference model once both Stashes have ended. The evicted
line leaves its placer's partition, and both stashed lines count for their
targets' partitions.

The protocol model explores the stash races below, and each has a test named
after it.

.. list-table:: Stash races of the protocol model
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Race
   * - ``test_mc_stash_answer_and_data``
     - The producer's SnpMakeInvalid answer and its WriteData are in flight
       together, and either arrives last
   * - ``test_mc_stash_offer_to_busy_target``
     - The target's ReadShared or ReadUnique waits behind the Stash, so the
       target declines and its read finds M{}
   * - ``test_mc_stash_writeback_cross``
     - The owner's WriteBack crosses the SnpMakeInvalid of the Stash, in both
       orders
   * - ``test_mc_stash_evict_clean_cross``
     - The target's EvictClean of the line meets the Stash, in both orders
   * - ``test_mc_stash_victim_request``
     - A read of the stash's victim arrives while the victim's dirty owner has
       not yet answered its back-invalidation

Placement under random traffic
------------------------------

The reference model checks placement in two ways. For every resident line it
keeps the ways that the mask of the fill or stash that placed it allows. A
stash takes the target's mask, or any mask that the target has asked for in a
MaskUpdate still in flight when the Stash arrives, and a read takes its
hart's mask in the same way. When a victim's back-invalidation names the
tracker of a fill or stash in the victim's set, the victim must lie in a way
of that request's mask.

The second check covers every fill and stash, victims without holders
included. A line is known to be in the slice from the cycle in which the model
sees it placed (the first CompData beat of a fill, the write of a stash) up to
the arrival of the last request that the ports show found it there: a read
answered with a hit grant, a forwarding snoop, a CleanUnique upgrade, or a
read of a clean line that made no AXI read. When a line is placed, the lines
of its set known to be there from before its request arrived until after it
was placed held ways of their own masks at the same time as it. If more of
these lines have masks within a union of masks than the union has ways, the
model reports the placement. The model judges every placement at the end of
the test, when the later requests are known. Sets with a way damaged by a
directory error, and fills that end with an error, are left out.

Some placements cannot be decided from the ports, and the check then proves
less:

* A clean line without holders (S{}) can leave the slice with no message. A
  later read shows an AXI read if the line had left, and the model then treats
  the read as a miss that placed the line in the reader's mask. If the line's
  last memory write went through a writeback buffer entry (its AWID) that no
  later write has used, a miss may be filled from that entry with no AXI
  read, so the read may be a hit or a miss. The model then widens the line's
  ways by the reader's mask, counts the read as either a hit or a miss, and
  takes the line as counted under either partition.
* A line known only from its fill, with no later request that found it, is
  not counted beside later placements, because it may have been a victim
  whose eviction has not yet shown at the ports.

``test_random.test_random_placement`` runs random traffic with many stashes on
4 sets of each slice, with the harts' masks drawn from two-way and four-way
masks that are mostly disjoint. Its seed is in ``dv/tests/cases/placement.txt``.
The traffic runs in rounds of 250 requests per hart, and a new round starts
while fewer than 10 victims have been matched to the request that evicted
them, up to 4 rounds. The test fails if fewer than 10 victims were matched
after the last round, or if fewer than 10 placements met a union of masks
whose every way was known to be full, which guards only against a run in
which the checks never applied. The reduced build has no stash, so there the
test checks fills alone, and a round can match fewer than 10 victims.

``dv/units/model/test_placement.py`` feeds the second check hand-made
placements to show that it can fire. A third line placed within a two-way
mask while both older lines are shown present must be reported, and so must
five lines within the union of a two-way and a four-way mask. The same
placements with only one older line shown present, or with lines of other
sets and slices, must not be. ``make test`` runs it before the suites, and
fails if any of its cases fails. No fault was planted in the RTL for this
check.

Partition walks
---------------

``test_flush.py`` starts walks through ``FLUSH_CTRL_s`` and checks the lines
that a walk selected. After a flush, every selected line that no request
touched during the walk must be in memory with its latest data, held by no
hart, and missed by a later read. That read must make one AXI read, except for
a line whose last write went through a writeback buffer entry that no later
write has used, and the MISS counter must then match the model's miss.

A flush drops a clean line without holders with no message at the ports. The
model takes such a line as invalid at the end of a flush walk when the line
was placed before the walk started and its stored partition is the walk's,
because the walk then selected it whichever request was served first.
``test_flush_under_traffic`` reads every other clean line without holders left
in the flushed slice before it compares the counters, and the model settles
each read by its AXI read as above.

``test_walk_beside_grants`` holds the one tracker that partition 1 may use,
refuses 60 reads of that partition, parks their resends in the mesh and then
opens the quota, so that grants reserve 47 trackers of slice 0. A flush walk
of 96 dirty lines is started, a read of a hart that owes nothing is placed at
the head of the REQ buffer, and the held tracker is freed. The read must
complete within the 10,000 cycles of the no-hang rule while the walk runs.
Before the walk's tracker rule was changed, the walk kept the last unreserved
tracker and the hang watchdog ended the test with the read still waiting. In the reduced build nothing is refused,
and the test only checks that the walk and the reads complete.

``test_walk_with_cleans`` runs a clean walk and then a flush walk in each slice
while the harts clean, flush and invalidate the same lines, on the seeds in
``dv/tests/cases/walk_cleans.txt``. The model orders the walk's operation on a
line among the hart's requests by what the ports show. A SnpClean or
SnpInvalid group that no request claims belongs to the walk. Where the walk
and a hart's clean of the same kind meet, both orders send the same messages
and leave the same state, so the model gives the messages to the hart's
request. A flush that meets a CleanShared leaves the line invalid in either
order.

At the end of a flush walk, the model gives the walk every answered SnpInvalid
group still waiting on a selected line. On a line that a request touched
during the walk it does so only once every request on the line has ended,
because until then the group may be that request's. Such a line can stay
valid only if a fill placed it again after the walk started, since the walk
selected it and served it before or after each request. Once every operation
on the line has ended, the model therefore reports a line that is still valid
and was not placed since the start as left behind by the flush, as it does for
a line that no request touched. An unanswered SnpInvalid group is not settled,
so a walk that ends before its snoops are answered leaves such a line valid in
the model and is reported. The model settles the walk when the test reads
``DONE`` from ``FLUSH_STATUS_s``, which it polls every 64 cycles, so an answer
that arrives after ``flush_done_o`` but before that read is not caught.
``test_clean_after_line_taken_during_flush`` has a second hart take a dirty
line of the flushed partition in a high set after the flush walk starts and
before the walk reaches that set. The flush must leave the line invalid in
that hart, and a clean walk of the same partition afterwards must find nothing
left to clean. Before the model settled such groups, it kept the line in its
state from before the walk and reported it after the clean walk.

``test_walks_stashes_quotas`` gives every hart a narrow way mask, changes the
masks with MaskUpdates during the run, and starts a clean or flush walk of a
random partition in both slices in each round, while the harts send random
traffic with a high share of Stashes and the quotas of partitions 1 and 2 are
drawn again between rounds. Its cases are in ``dv/tests/cases/walk_stash.txt``.
The model judges data, states, placement within the masks, walk completion and
the counters, and the test fails when too few stashes are served or when the
quotas refused nothing. A walk holds up to 8 trackers against its partition,
so while a walk of a partition runs the model lets that partition's refusals
come up to 8 trackers early.

Request and eviction trackers
-----------------------------

``test_trackers.py`` checks the two tracker classes at the ports. Its seeds
are in ``dv/tests/cases/trackers.txt``.

.. list-table:: Tracker tests
   :header-rows: 1
   :widths: 34 66

   * - Test
     - What it checks
   * - ``test_eviction_beside_busy_request_trackers``
     - In each slice, 48 reads hold every request tracker with their CompAcks
       parked. An EvictClean and a WriteBack from another hart must then be
       answered within 400 cycles.
   * - ``test_evictions_while_resend_owed``
     - In each slice, a hart of a partition held at its quota of one has a
       read refused. Its WriteBack and EvictClean must be answered within 400
       cycles while the read is still owed, and the read is granted once the
       quota frees. The reduced build refuses nothing, so there only the
       evictions are checked.
   * - ``test_evictions_while_granted_resend_owed``
     - As above, but the holder's tracker is freed first, so the slice
       reserves it and sends the hart a CreditGrant, which the mesh parks.
       The WriteBack and EvictClean must be answered within 400 cycles while
       the granted resend is owed, and the read must then end as a granted
       resend. The grant is parked rather than the resend, because the mesh
       keeps a hart's requests to a slice in order. The reduced build only
       checks the evictions.
   * - ``test_slow_writebacks_hold_eviction_trackers``
     - Sixteen WriteBacks whose harts delay their WriteData by 2,500 cycles
       hold every eviction tracker of slice 0. Reads of 24 other lines must
       be served meanwhile, and a further EvictClean and a read that arrives
       behind it must both still wait 300 cycles later.
   * - ``test_grant_limit_quotas_past_48``
     - Four partitions with quotas of 12, 12, 12 and 13 (49 in all) each owe
       refused reads, with the resends parked in the mesh. Once the 48 held
       reads end, exactly 47 grants must be open, and a read from a hart of
       partition 0 must be served within 600 cycles. The reduced build has no
       quotas and only checks that every read ends.

Every test also runs under the reference model, which checks that an
EvictClean or WriteBack is never refused, that a WriteBack's DataPull names an
eviction tracker (48 to 63) and that snoops, CompData and ARID name request
trackers (0 to 47).

Answers that no tracker waits for
---------------------------------

A CompAck, StashAccept or StashDecline from a hart that the tracker did not
ask must be dropped without a log record, and the tracker must go on waiting
for the hart that it asked. The tests below send such an answer from hart 19
through the mesh. The reference model is told to expect it, drops it and still
waits for the real answer, so a slice that acts on the forged answer is caught
by the model as well as by the test's own checks. The seeds are in
``dv/tests/cases/unawaited_answers.txt``. The reduced build has no Stash, so
there the Stash test only starts and finishes the testbench.

.. list-table:: Tests of unawaited answers
   :header-rows: 1
   :widths: 34 66

   * - Test
     - What it checks
   * - ``test_races.test_unawaited_comp_ack``
     - Hart 6 reads a line that misses and holds its CompAck in the mesh, and
       hart 25 then sends a ReadUnique of the line. Hart 19 sends a CompAck
       naming the read's tracker while the tracker waits for hart 6's
       CompAck (``stray=waiting``) or while it still waits for memory
       (``filling``), or one CompAck naming each of the 48 request trackers
       while all are idle (``idle``). For 300 cycles no snoop of the line and
       no CompData to hart 25 may leave the slice, and the model must still
       hold the line E{6}. Once hart 6's CompAck is let go, the ReadUnique
       must end with the line E{25}, and the error log must be empty.
   * - ``test_stash.test_unawaited_stash_answer``
     - Hart 12 stashes a line to hart 30, which holds its answer to the
       StashOffer while hart 19 sends a StashAccept (``stray=accept``) or a
       StashDecline (``decline``) naming the offer's tracker. No CompData may
       go to hart 30 for 300 cycles. Hart 30 then declines (``accept``) or
       accepts (``decline``). After the decline the line must be M{} and hart
       30 must hold nothing, and after the accept hart 30 must get the
       stashed data within 300 cycles. A later read must return the stashed
       data, and the error log must be empty.

Tracker unit tests
------------------

The tracker unit bench (``dv/units/trk``, suites ``trk`` and ``trk_noquota``)
drives ``apl_trk`` alone and checks every output against its reference model.
The tests below inject the answers and failed writes that the random traffic
of the bench never makes.

.. list-table:: Stray answers and failed writes in the tracker unit bench
   :header-rows: 1
   :widths: 34 66

   * - Test
     - What it checks
   * - ``test_stray_ack_wrong_hart``
     - A ReadShared whose requester holds its CompAck gets a CompAck from
       another hart naming its tracker. The tracker must still be active 60
       cycles later and release only after the requester's own CompAck.
   * - ``test_stray_ack_not_waiting``
     - CompAcks name an active CleanShared's tracker (from its requester and
       from another hart), a free tracker and eviction trackers 48 and 63.
       None may change a tracker, and the checker's ``a_ack_owner`` fails if
       one is taken.
   * - ``test_wfail_queued_clean_shared_active``,
       ``test_wfail_queued_clean_invalid_active``
     - A CleanShared of a line is held active by its flush wait, and a
       second clean of the line waits behind it. A failed write of the line
       is reported while the second one waits. Both Comps must carry err,
       and the second one ends active after its replay.
   * - ``test_wfail_queued_clean_shared_done``,
       ``test_wfail_queued_clean_invalid_done``
     - As above, but the second clean completes at S4 after its replay, so
       its err must reach the Comp sent from the start.
   * - ``test_wfail_queued_make_invalid``
     - As above with a MakeInvalid queued. Only the first clean's Comp may
       carry err.
   * - ``test_wfail_before_first_lookup``
     - A CleanShared and a CleanInvalid are each taken with their first
       lookup held back until 6 cycles after the take, once completing at
       S4 and once active. A failed write of the line is reported in one
       cycle from the take cycle up to the lookup cycle, and every case uses
       its own line (28 cases). A failure is reported 3 cycles after its B
       response, so the Comp must carry err exactly when the report comes 4
       or more cycles after the take. The checker's ``a_clean_write_error``
       and ``a_clean_write_error_done`` follow the failures from the same
       cycle.

A clean can wait only for its line in this bench, because cleans allocate no
way and claim no writeback entry before they are active, so the set and
writeback waits are not reached.

Faults under random traffic
---------------------------

``test_random_faults.py`` runs the random traffic of ``test_random`` in
rounds, with a reset in mid-flight at the end of every round but the last.
Every 40 to 120 cycles it points each memory model's error address at a line
with a read in flight or a line that the slice does not hold (SLVERR on one or
both beats), or at a line about to be written (SLVERR on the write), switched
on for the share of moves that the case gives. A read fails only if its line
is the target when the memory model returns its data, a few cycles after the
AR, which is why lines that the next reader must fetch are targets too. The
model judges data, error flags, states and memory writes, the error logs must
read empty after each reset, and at the end each log must keep one of the
errors of its first 8 cycles, with the model's count of the others. While a
run has seen no failed read or no failed write, up to 4 more rounds of traffic
follow the last one, and a run that still lacks either fails. The targets come
from the model's view of the traffic, so a change of the model can change what
a seed does. The cases are in ``dv/tests/cases/random_faults.txt``.

Runs on new seeds
-----------------

The random tests take their seeds from their case files. When you pass
``--seed N`` to ``dv/run_tests.py`` with N above 1, ``test_random``,
``test_random_placement``, ``test_random_faults`` and
``test_walks_stashes_quotas`` use N in place of the seed of every case and
keep the case's other settings. The runner's default seed of 1 keeps the case
seeds. The traffic depends on that seed alone (a run on another simulator
seed was unchanged), so a run on a new seed can be kept as a case row with
seed N.

Each run below took one case, in turn, on one seed, with even seeds on the
default build and odd seeds on the reduced build. The seeds were 1001 to 1050
for the three random tests and 2001 to 2040 for ``test_random_placement``.
Seeds 1001 to 1033 ran before the reference model fixes described below, and
seeds 1034 to 1050 ran afterwards on the present RTL and model, taking case
number N modulo the number of cases for seed N. Every one of those 51 runs
passed.

.. list-table:: Runs on new seeds
   :header-rows: 1
   :widths: 34 14 10 10 10 22

   * - Test
     - Build
     - Runs
     - Passed
     - Failed
     - Cause
   * - ``test_random``
     - Default
     - 25
     - 24
     - 1
     - Reference model, twice (seed 1022)
   * - ``test_random``
     - Reduced
     - 25
     - 25
     - 0
     - -
   * - ``test_random_faults``
     - Default
     - 25
     - 25
     - 0
     - -
   * - ``test_random_faults``
     - Reduced
     - 25
     - 25
     - 0
     - -
   * - ``test_walks_stashes_quotas``
     - Default
     - 25
     - 24
     - 1
     - Reference model (seed 1016)
   * - ``test_walks_stashes_quotas``
     - Reduced
     - 25
     - 24
     - 1
     - Reference model (seed 1019)
   * - ``test_random_placement``
     - Default
     - 20
     - 20
     - 0
     - -
   * - ``test_random_placement``
     - Reduced
     - 20
     - 20
     - 0
     - -

The failures have three causes:

* Seed 1016, case ``stash_only`` of ``test_walks_stashes_quotas``, default
  build. Slice 0 writes line 0x4d58d0 to memory (AW at cycle 4496) with the
  data of a Stash from hart 23 whose offer hart 27 declined at cycle 4472.
  That Stash had moved the line into way 0 of set 104, the only way of hart
  27's mask (0x0001), and evicted line 0x4d76d0 from it. The ports fit the
  following order. A ReadUnique of line 0x4d70d0 from hart 9, decoded at
  cycle 3962 with the mask 0x0001, took way 0 once the declined Stash
  released it, with 0x4d58d0 in M{} as its victim (AR at cycle 4500). A
  second Stash of 0x4d58d0, from hart 0 to hart 23 (mask 0x0003), decoded at
  cycle 4302, was still queued behind the first, so it did not keep the way
  busy. It was then served as a Stash of a line that is not in the slice,
  and its tracker evicted line 0x4d64d0 (SnpInvalid to hart 23 at cycle
  4512, AW at cycle 4514) before its DataPull at cycle 4516. The
  specification allows this order. The model had taken the second Stash as
  served from M{} at its DataPull, and the write, whose last W beat came at
  cycle 4519, found the line held. The seed is kept as case ``stash_wb``.
* Seed 1019, case ``combined`` of ``test_walks_stashes_quotas``, reduced
  build. A clean walk wrote line 0x4d70d1 in slice 1 (O{0,14} to S{0,14})
  ahead of a queued ReadShared, which then got CompData S. The model gave the
  write to a silent eviction, because a CleanShared queued behind the read
  could not have written yet, and never tried the running walk. It now gives
  such a write to a clean walk that selects the line before it takes it as an
  eviction. The seed is kept as case ``walk_clean``.
* Seed 1022, case ``mixed_k`` of ``test_random``, default build. A
  CleanInvalid of line 0x272226 in slice 1, queued ahead of a ReadUnique while
  the line was S{}, was served with no step at the ports but its Comp, which
  arrived after the read's CompData. The model took only a CleanInvalid of an
  invalid line as silent, and presumed this one refused. It now takes a
  CleanInvalid of a clean line without holders as silent too. The seed is
  kept as case ``mixed_l``. Later in the run, slice 1 writes line 0x275428
  to memory (AW at cycle 8323) with the data of a WriteBack from hart 14
  that left the line M{} at cycle 8078. A Stash of the line from hart 14 to
  hart 9 (mask 0xFFFF), decoded at cycle 8247, had sent its DataPull and
  Comp and was waiting for the answer to its offer. The ports agree with an
  eviction chosen before the Stash arrived, by the ReadUnique of line
  0x273c29 from hart 31, the only miss in the set after the WriteBack (mask
  0x0001, CompData at cycle 8123). Slice 1 issued no AW between cycles 8088 and 8323 under the
  bursty memory back-pressure of this case, and then five in five cycles, so
  the write can have waited there. The model had placed the write behind the
  Stash and expected the Stash's data.

In both failures a Stash found its line in M{} with no holders, which sends
the same messages as a Stash of a line that is not in the slice, and the
eviction's write reached the port after the Stash's first message. The model
now places such a write ahead of the Stash while the Stash holds the line,
expects the data from before the Stash, and serves the Stash as one of an
absent line. After the Stash has ended, it does so only for a write that
carries the data from before the Stash. Both cases pass on the present RTL,
and with the model set to expect the Stash's data instead, ``mixed_l``
failed on that write again.

Seeds 1001 to 1020 ran on the model before the walk and CleanInvalid fixes,
and later seeds with the walk fix alone. The failures of seeds 1016 and 1019 were run again as
cases on the fixed model, and that of seed 1022 as above. In
``test_random_faults``, seeds 1007 and 1013 of the reduced build needed one
extra round to see a failed read. In ``test_random_placement``, round 1
matched 49 to 143 victims on the default build and 9 to 32 on the reduced
build, where seed 2021 took a second round and ended with 25. At least 86
placements (default) and 39 (reduced) met a full union of masks.

The two memory writes left open by earlier runs did not come back as such.
The write of line 0x272814 in ``test_random_faults`` was not seen in the 33
runs of that test. It carried the line's data from before a Stash that had
already been answered with Comp, which is the kind of write that the model
now places ahead of the Stash. The write of line 0x4d66d2 in
``test_walks_stashes_quotas`` was not seen either, and may be of the same
kind. Neither was run again.
Fewer than the planned 50 seeds per test were run, because each run took
about 50 to 270 s on the shared machine.

Error log and directory errors
------------------------------

``test_integrity.test_dir_double_error_two_ways`` arms a double-bit flip in
way 3 of a set, lets a read of a good line in way 5 write the row, arms a
flip in way 6, and lets a second read find the first error, so its row write
carries the second flip. A third read finds that. Ways 3 and 6 hold lines of
partitions 0 and 1, the second in M{}. Both ways must be fenced and logged,
and the occupancy counters must drop by one in each partition. The two
errors are found by two reads, because each injection of this test changes
one way of the next row written, and a read of the row finds the first error
before its own row write can carry the second.

``test_integrity.test_dir_double_error_row`` sets ``INJ_WAYS`` so that one
row write of slice 0 damages two or three ways, each holding a line in M{},
and one read of a good line in way 15 then finds them all. It damages four
sets in turn: three ways with the fence table empty, two ways with one entry
left, three ways with one entry left after entry 1 is freed, and two ways
after every entry is freed. After each set the fence entries, the kept error
and ``ERR_COUNT`` of the log, and the occupancy counters must match the
reference model, which fences the damaged ways in ascending order into the
lowest free entries. A read of every damaged line must then fail with no AXI
read.

``test_errors.test_err_count_saturation`` sends 65,535, then 1, then 64
snoop answers that no snoop waits for, on RSP in of slice 1, at most one a
cycle. After each batch the log must hold the first answer in full and
``ERR_COUNT_1`` must read the model's count of the answers after it,
0xFFFE, then 0xFFFF, then still 0xFFFF. Clearing the log must zero the count.
The run takes about 66,000 cycles.

``test_integrity.test_error_log`` and ``test_integrity.test_poison_table_full``
run once in each slice, so that each slice's error reporter builds every kind
of record that the ECC build can make. The seeds of these tests are in
``dv/tests/cases/error_log.txt``.

Stray answers
-------------

A DAT in beat is taken as WriteData only from the hart that received the
tracker's DataPull, and only while the tracker still waits for that beat. It
is taken as SnpRespData only from a hart that the tracker snooped and whose
answer it still waits for. Every other beat is dropped, changes nothing and
has its credit returned as usual. A dropped SnpRespData is logged with kind 10
(``PROTOCOL``) and the hart and tracker that it names, and a dropped WriteData
is not logged.

A SnpRespData is judged when its beat 0 arrives, and its beat 1 is taken only
from the hart whose beat 0 the tracker took. Of a hart's SnpResp and
SnpRespData to one snoop, the one that arrives first is taken, and the SnpResp
is taken when both arrive in one cycle. Two dropped answers of one slice that
reach the log in one cycle both count, so an empty log then keeps one and
``ERR_COUNT`` reads 1.

``test_stray_answers.py`` forges such beats with ``send_stray`` from the
testbench's stray module, which sends them through the mesh with ordinary
credits and announces each one to the reference model. A hart's real answer is
held in the mesh with ``gate_from_hart`` while the stray arrives, and is
released 40 cycles later. The model judges every announced beat by the rule
above when it reaches the slice, ignores it when no tracker takes it, and
expects one log event for each whole SnpRespData that it drops. The forging
harts are never snooped and never receive a DataPull.

Each test then checks that the model saw every forged beat dropped, that both
slices have returned every DAT in credit, and that each error log matches the
model. It ends with a read-back of every line that it touched. Every hart's
copy is evicted, a read that must hit returns the slice copy, and a
CleanInvalid writes it to memory, so the model sees the data of a stray that
reached the line in the CompData or in the memory write. The directed tests run
with a mesh latency of 1 cycle, no stalls, harts that answer at once and a
memory latency of 20 cycles.

.. list-table:: Stray answer tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Sequence and expected outcome
   * - ``test_deposit_stray``
     - Hart 4 reads line X (a miss) and writes it. At cycle 64 hart 17 reads
       X, and hart 4 forwards CompData S to it and holds its SnpRespData.
       Hart 29 then sends a SnpRespData (I, dirty, not forwarded) with other
       data naming the tracker of the snoop. The read must end normally, the
       log must hold hart 29 and that tracker, and after EvictClean from harts
       17 and 4 the slice copy must hold hart 4's data.
   * - ``test_writeback_stray_answer``
     - The same stray SnpRespData names the eviction tracker of a WriteBack
       whose WriteData is held after its DataPull. Comp must not be sent
       before the WriteData, and the line must hold the hart's data.
   * - ``test_writeback_stray_data``
     - As above, with a WriteData from hart 29. Nothing is logged.
   * - ``test_stash_stray_answer``, ``test_stash_stray_data``
     - A stray SnpRespData or WriteData names the tracker of a Stash of a
       missing line that waits for the producer's WriteData. The producer's
       Comp must follow its own data, and the target's CompData must carry
       it. In the reduced build the Stash is answered at decode and the stray
       names a tracker that waits for nothing.
   * - ``test_atomic_stray_operand``
     - A one-beat WriteData from hart 29 names the tracker of an Atomic ADD
       on an M{} line whose operand is held. AtomicData must wait for the
       real operand, and the old value and the new line must follow from it.
       In the reduced build every Atomic is answered at decode and the stray
       names a tracker that waits for nothing.
   * - ``test_idle_tracker_stray``
     - Two SnpRespData naming request tracker 7 and eviction tracker 50 of
       slice 0, and a WriteData and a single WriteData beat naming trackers 9
       and 60 of slice 1, all while the slices are idle. The log of slice 0
       must keep the first SnpRespData with a count of 1, and that of slice 1
       must stay empty.
   * - ``test_random_strays``
     - The random traffic of eight harts on 24 lines, 120 operations each,
       with Atomics in the default build. Every 2 to 24 cycles a hart outside
       the traffic sends a SnpRespData, a WriteData or a single WriteData
       beat, chosen at random, to a random slice and a random tracker number
       from 0 to 63. One SnpRespData is sent to each slice alone before the
       traffic, so the first error of each log is known.
   * - ``test_early_snoop_answer``
     - Hart 4 holds line X in M. The slice keeps one SNP credit, which is
       held and spent on another snoop, so the snoop of an Atomic ADD from
       hart 17 on X waits inside the slice. Once the DataPull names the
       tracker, hart 4 sends a SnpRespData (I, dirty) with other data naming
       it. The snoop is then let out and hart 4 answers for real. The forged
       answer must be dropped and logged, and the Atomic must use hart 4's
       data. X ends M{}. With ``hold=True`` the DAT in queue is held as
       described below, so both answers wait inside the slice while the snoop
       leaves. The reduced build checks the Atomic's decode error only.
   * - ``test_early_write_data``
     - Hart 4 writes back line X while the slice's one RSP out credit is held,
       so the DataPull waits inside the slice. Once the WriteBack is in the
       slice, hart 4 sends WriteData with other data naming eviction trackers
       48 to 51 and those that two earlier WriteBacks took. The WriteBack must
       take one of them, every forged beat must be dropped without a log
       event, and X must end M{} with the data sent after the DataPull. With
       ``hold=True`` the DAT in queue is held as well (default build only).
   * - ``test_fanout_second_answer``
     - Line X is O{0, 9} and line Y is E{4} with dirty data. Hart 17 sends
       ReadUnique X and hart 14 CleanInvalid Y. Once hart 0 has answered its
       SnpInvalid with SnpResp, hart 0 sends a SnpRespData naming the same
       tracker, with its beats interleaved at the port with those of hart 4's
       answer for Y, while hart 9's SnpResp is held. The forged answer must be
       dropped and logged with hart 0, and both lines must end as the model
       says.
   * - ``test_same_cycle_answers``
     - Hart 7 reads line X (a miss, CompData E), and hart 18 sends
       CleanShared of X. Hart 7's SnpResp (S) to the SnpClean and beat 0 of a
       forged SnpRespData (S, dirty) with other data arrive in one cycle, and
       beat 1 follows. The CleanShared must end with Comp and no memory
       write, the log must hold hart 7 and the tracker with a count of 0, and
       a ReadShared of X from hart 24 must return the line's data, which
       memory also holds.
   * - ``test_data_first_answers``
     - As above, with beat 0 one cycle before the SnpResp and beat 1 beside
       it. The SnpRespData is taken, so its data must be written to memory
       and returned to hart 24.
   * - ``test_answer_order_sweep``
     - As above, with the SnpResp from 4 cycles before to 4 cycles after
       beat 0. With ``dirty=True`` hart 7 writes X first and answers with its
       own SnpRespData, and the SnpResp is forged. The answer that arrives
       first decides the memory write, the data of memory and of the later
       read, and the logged answer.
   * - ``test_two_drops_one_cycle``
     - With the log of slice 0 empty, hart 11 sends a SnpResp naming idle
       tracker 5 and hart 28 a SnpRespData naming idle tracker 9, beat 0
       three cycles before the SnpResp, so both drops reach the log in one
       cycle. The log must keep one of them and ``ERR_COUNT_0`` must read 1.
   * - ``test_two_drops_spacing``
     - As above in slice 1, with beat 0 from 12 cycles before the SnpResp to
       the same cycle. The kept entry must be the earlier drop when the two
       are more than 8 cycles apart, and either one otherwise.

The DAT in queue is held with a Stash. Harts 14 and 31 get way mask 0x0001,
hart 14 leaves dirty data in way 0 of a set, and eight other lines of the
slice are made M{}. With the DAT out credits held, harts 0 and 9 read the eight
lines, so some reads wait for credits, and hart 27 then stashes a line of the
same set to hart 31. Its WriteData waits at the head of the DAT in queue until
the victim's read-out, which waits behind the reads, has passed, and every
beat behind it waits as well. The credits are released 200 cycles after the
snoop or the DataPull has left.

A hart holds an owned line alone, so the owner of
``test_fanout_second_answer`` answers the snoop of a second tracker. For the
same reason a tracker that takes one hart's data has snooped no other hart,
and no test sends it a second hart's SnpRespData.

The doubled answers are announced to the model, which takes the first and
drops the other. The line then holds what the taken answer says, the data of a
dirty SnpRespData or else the data of memory, and hart 7 is made to hold the
copy that the taken answer leaves it.

The seeds are in ``dv/tests/cases/stray_answers.txt``.

Poisoned lines and the writeback buffer
---------------------------------------

``test_errors.test_write_error_poison`` fails the memory write of a dirty
victim with SLVERR and reads the line twice, first from its writeback buffer
entry and then from memory, after dirty evictions of another set have taken
every entry that held it. Both reads must carry the error flag on both beats,
and the poisoned-line table must hold the line in entry 0. The entry is then
cleared by a ``POISON_CLEAR`` write, a Stash (default build only) or a
MakeInvalid, and a later read must be served normally. In a fourth round the
MakeInvalid is sent while the failed write waits for its response, so it must
get the error flag and leave the line in the table. The test fails if no
poisoned read was filled from the buffer or none from memory.

``test_errors.test_write_error_table_full`` fails the eviction writes of nine
lines of slice 1. The first eight must fill the poisoned-line table in order,
and the ninth must stay out of it and be read normally from its buffer entry,
while a line in the table still fails. After entry 3 is freed, the next
failed write must take it. The error log must keep the first write error and
count the others.

``test_errors.test_poison_clear_during_read`` poisons a line in a buffer entry
47 times, by a failed write or by a double-bit data error (default build
only), and reads it back from the buffer while a ``POISON_CLEAR`` write of its
entry starts from 6 cycles before the read to 40 cycles after it. The test
places each clear against the read's decode and the cycles in which the two
CompData beats leave the slice, and prints how many clears landed before the
decode, before beat 0, between the beats and after beat 1. Both beats must
carry the same flag. The flag must be set when the clear completes after beat
0 has left, and clear when the read is decoded after the clear. With ``gap``
= 12 the mesh holds beat 0 for 12 cycles and the slice has one DAT out
credit, so beat 1 leaves about 16 cycles after beat 0. The test fails when a
placement is not reached or when the offsets of the clears from beat 0 are
not contiguous, because then the cycles of the two buffer reads may have been
missed.

``test_errors.test_poison_cleared_by_good_write`` fails the write of a
CleanShared of a line in M{} with SLVERR, so the line enters the poisoned-line
table and its copy stays in the slice. A hart then takes the copy with a
ReadUnique, which must be served normally, and stores to it. The line is
written again in one of four ways, each a test case of its own: the hart
writes it back and a fill of another line of the set evicts it
(``rewrite=eviction``), a CleanInvalid takes the hart's dirty data
(``flush``), a CleanShared does the same (``clean``), or the hart writes it
back with a double-bit error injected into its first beat before the eviction
(``poisoned``, default build only). A read sent after the eviction's memory
write and before its response must carry the error flag, because the line is
still in the table. A clean holds the line until its write is answered, so no
read is sent then in the ``flush`` and ``clean`` cases. Once the write has
its OKAY response, the table must hold the line only after the poisoned write,
and a read filled from memory must then fail only after the poisoned write. The
expected table and flags come from the reference model. Memory writes take 400
cycles, and the seed is ``good_write`` in ``dv/tests/cases/error_log.txt``
plus the case number 0 to 3.

A second read is sent as soon as the test sees the write's response. It must
fail only after the poisoned write, as the specification gives no err to a
read decoded after the OKAY response of a write of sound data. These reads
were decoded 5 to 11 cycles after the response, so they do not sweep the
cycles in which the line leaves the table, which the memory port unit bench
does (``test_apl_mem.test_read_around_good_write``).

On the RTL before a good write cleared the table, the command below failed
the ``eviction``, ``flush`` and ``clean`` cases (seeds 120 to 122), whose
lines stayed in the table after the OKAY response, and passed the
``poisoned`` case (seed 123). With the change in the RTL all four passed.

.. code-block:: none

   python dv/run_tests.py --build build/test errors --filter poison_cleared_by_good_write

``test_errors.test_queued_clean_write_error`` gives hart 5 the way mask
0x0001, leaves a line M{} in way 0 and evicts it by a read of another line of
its set, with the memory write failing (SLVERR) and its B response held. Hart
13 sends a CleanShared of the line 5 cycles after the write, and 20 cycles
later a second clean queues behind it: a CleanShared of hart 26
(``queued=CleanShared``), a CleanInvalid of hart 26 (``CleanInvalid``), both
of these from harts 26 and 31 (``both``), or a MakeInvalid of hart 26
(``MakeInvalid``). The response is let go 56 cycles after the last queued
clean is decoded. The test fails unless every queued clean was decoded before
the response and answered after it. Hart 13's Comp and the Comp of every
queued CleanShared or CleanInvalid must carry err. A queued MakeInvalid looks
up its line only after the response, so its Comp must carry no err, the
poisoned-line table must then not hold the line, and a later read of the line
must get no err. The reference model requires err on the Comp of every
CleanShared or CleanInvalid decoded before a failed B response of its line
and answered after it, and it allows either flag on a MakeInvalid queued this
way. The seed is in ``dv/tests/cases/queued_cleans.txt``.

``test_evictions.test_evict_twice_forward`` reads, writes and evicts one line
dirty, does the same again, and reads the line once more, which must return
the second write's data. Its 16 rounds add dirty evictions of other sets beside
either eviction, send the last read 2 to 24 cycles after the fill that evicts
the line the second time, or hold the write responses until after the read.
The test counts the rounds in which the line was read from the buffer while
the entry of its first write was still unused by a later write, and fails
when there is none. Its seed is in ``dv/tests/cases/evict_twice.txt``.

Double-bit data errors on reads
-------------------------------

``test_errors.test_read_error_followups`` injects a double-bit error (bits 3
and 17 of a beat) into the slice copy of a line and lets a hit read it. Every
hart has the way mask 0x0001. Three home states give the three grants, and
the injection goes into the write that brings the copy into the slice.

.. list-table:: Damaged hits
   :header-rows: 1
   :widths: 12 20 40 28

   * - Grant
     - Home state
     - How the copy is damaged
     - Failed read
   * - E
     - S{}
     - The fill of a ReadShared, then EvictClean
     - ReadShared
   * - M
     - M{}
     - The WriteBack of a hart that stored to the line
     - ReadUnique
   * - S
     - S{X}
     - The fill of a ReadShared, then a CleanShared that leaves the owner
       as sharer
     - ReadShared

The failed read must get CompData with the flag from the damaged beat on, the
grant of the table and no copy, and the error log must keep ``DATA_UE`` with
the set, way 0 and the syndrome. One of three follow-ups then acts on the
line: a fill of another line of the set, which evicts it (``eviction``), a
CleanInvalid (``flush``) or a CleanShared (``clean``). The test compares the
snoops of the follow-up, its memory writes, the poisoned-line table read over
APB and the error flag of the next read, from another hart, with the
reference model, and the failed requester must never be snooped. Each grant
and follow-up is a test case of its own (for example
``test_read_error_followups/grant=M/followup=eviction``). The seed is
``read_followup`` in ``dv/tests/cases/error_log.txt`` plus the case number 0
to 8, in the order E, M, S and eviction, flush, clean. The reduced build skips
the test, because with ``ECC_EN`` = 0 no error can be injected.

.. list-table:: Outcomes by the reference model
   :header-rows: 1
   :widths: 12 22 66

   * - Grant
     - After the read
     - Follow-up
   * - E
     - I
     - No snoop and no memory write. The next read is filled from memory
       without the flag.
   * - M
     - M{}, damaged
     - No snoop. The damaged copy is written to memory as read and its line
       enters the poisoned-line table, and the next read fails. After a
       CleanShared the damaged copy stays in S{} and the next read fails on
       it.
   * - S
     - S{X}
     - SnpInvalid to X for an eviction or a CleanInvalid, after which the
       next read is filled from memory without the flag. A CleanShared sends
       nothing, and the next read fails on the damaged copy.

The nine cases were run on the RTL before the later pass, which wrote the
directory entry of a damaged hit as for a good read, with ``python
dv/run_tests.py --build build/test errors --filter
'read_error_followups|poison_cleared_by_good_write'`` (runner seed 1). Eight
of them failed, the M case with every follow-up among them, and only S with a
CleanShared passed. Hart 14 made the failed read and hart 0 was X. The first
check that failed was the snoop to hart 14, and a run with the model's checks
reported at the end showed the rest.

.. list-table:: Damaged hits on the RTL before the later pass
   :header-rows: 1
   :widths: 16 8 76

   * - Case
     - Seed
     - Seen, against the outcome of the model above
   * - E, eviction
     - 110
     - SnpInvalid to hart 14 for a line that should be invalid
   * - E, flush
     - 111
     - SnpInvalid to hart 14
   * - E, clean
     - 112
     - SnpClean to hart 14. The line stayed S{} with the damaged copy, so the
       next read failed
   * - M, eviction
     - 113
     - SnpInvalid to hart 14, answered without data. No memory write and an
       empty poisoned-line table, and the next read got memory's older data
       (0xf2b1a235 in its first word, where the latest store wrote
       0x9a5dee24) without the flag
   * - M, flush
     - 114
     - The same with a CleanInvalid. No memory write, and the next read got
       older data without the flag
   * - M, clean
     - 115
     - SnpClean to hart 14, no memory write and an empty table. The damaged
       copy stayed, so the next read failed
   * - S, eviction
     - 116
     - SnpInvalid to hart 0 and to hart 14
   * - S, flush
     - 117
     - SnpInvalid to hart 0 and to hart 14
   * - S, clean
     - 118
     - Passed

With the later pass in the RTL, the same command passed all nine cases. In
the M cases the damaged copy was written to memory as read, the line took
entry 0 of the poisoned-line table and the next read failed, and no case
snooped hart 14.

``test_errors.test_stash_offer_read_error`` arms a double-bit error before a
Stash whose WriteData therefore writes a damaged beat, and the accepted
StashOffer then reads it. The target must get CompData with the error flag and
install nothing, and the reference model leaves the line M{} with its damaged
copy. A fill of another line of the set must then evict it with no snoop and
one poisoned memory write, the poisoned-line table must hold it, and a read
must fail. Its seed is ``stash_offer_error`` in
``dv/tests/cases/error_log.txt``, and the reduced build skips it. On the RTL
before the later pass it failed on a SnpInvalid to the target, and it passed
with the later pass in the RTL (``python dv/run_tests.py --build build/test
errors --filter stash_offer_read_error``).

Write waits and dirty victims
-----------------------------

These tests in ``test_evictions.py`` check when a read may go to memory while
writes of lines are outstanding, and what a dirty victim carries when the
fill of its miss is ready first. Their seeds are in
``dv/tests/cases/write_waits.txt``, and each test checks the data with its own
assertions beside the reference model.

.. list-table:: Write wait and victim tests
   :header-rows: 1
   :widths: 34 66

   * - Test
     - What it checks
   * - ``test_victim_behind_busy_read_path``
     - Five harts read 256 resident lines of slice 0 over and over, so the
       data array's read path stays busy, while a miss evicts a dirty victim
       from a one-way mask. In ten rounds the miss is for a line that another
       miss has just evicted dirty, sent 0 to 40 cycles after that miss or
       after it ends, so the fill can come from the writeback buffer. In
       eight more rounds the line comes from memory with a read latency of 1
       to 16 cycles. The fill must carry the line's newest data and the
       victim's memory write the data that its owner wrote. The test fails
       when DAT out was busy in less than 70% of the cycles or when no round
       was filled from the buffer.
   * - ``test_read_beside_slow_write_waits``
     - Nine dirty lines of slice 0 are evicted with write responses that take
       8,000 cycles, then written again and cleaned, so nine CleanInvalids
       wait for their second writes. A miss into an empty way, a miss with a
       dirty victim and a hit, sent together, must each complete within
       ``READ_BESIDE_WAITS_BOUND`` (300 cycles). The test logs how many
       cleans still waited when each read ended.
   * - ``test_write_response_beside_read_lookup``
     - A line is evicted dirty with its write response held, and sixteen
       dirty victims of other sets are written through the buffer entries
       until none holds the line. A read of the line is sent, and the
       response is let go 0 to 25 cycles later, one more cycle in each of 26
       rounds, with every mesh and hart delay fixed. The read must make
       exactly one AXI read, after the B response, and get the written data.
       The test fails unless the B responses came 0 to 19 cycles after the
       read's decode (``LOOKUP_WINDOW``), each distance at least once.
   * - ``test_clean_behind_two_writes``
     - A line is evicted dirty, read back, written and evicted again while
       the first write waits 600 cycles for its response, and a CleanInvalid
       of the line follows. Its Comp must leave the slice after the response
       of the second write. The test fails when no round had the first write
       still outstanding at the clean's arrival.

Inbound answers at the data array
---------------------------------

The data unit bench (suite ``data``) drives DAT in beats that no tracker waits
for between the real answers. The bench sets the collector's bits of awaited
snoop answers itself and clears each one when its answer is reported, as the
collector does. It checks the array contents with reads of its own, the data
completions, and which answers reach the collector as counted or as strays.

.. list-table:: Stray inbound beats
   :header-rows: 1
   :widths: 34 66

   * - Test
     - What it checks
   * - ``test_deposit_ignores_stray_answers``
     - A deposit gets snoop data from a hart that was never snooped, WriteData
       from the requester with no DataPull, the snooped hart's answer and a
       second copy of it. Only the snooped hart's first answer lands, the
       deposit completes once, and the stray and the copy each reach the
       collector once as strays
   * - ``test_writeback_ignores_stray_answers``
     - An eviction tracker (number 50) waiting for WriteData gets snoop data
       and WriteData of another hart. Neither writes the array or completes
       the WriteBack, which completes once on its own hart's data
   * - ``test_stash_ignores_second_copies``
     - A second copy of a Stash's WriteData arrives after the tracker has
       moved on to a deposit. The copy is dropped and the deposit holds the
       snooped hart's data
   * - ``test_operand_waits_for_its_hart``
     - An atomic's operand store ignores WriteData of another hart, snoop
       data of the pulled hart and a second operand flit
   * - ``test_waiting_beat_hold_bit_falls``
     - A WriteData beat waits at the queue input while the read-out of its
       victim beat clears its hold bit. The test fails when that never
       happens, and the queue checks pass
   * - ``test_stray_snoop_data_report_dropped``
     - Snoop data from hart 9 waits at the queue input behind a held queue
       head, and the snoop to hart 9 goes out before it is reported. The
       report is flagged as dropped and counts as a stray, nothing lands, and
       hart 9's real answer that follows is counted and lands
   * - ``test_second_hart_snoop_data_dropped``
     - Hart 4 and hart 12 are both snooped and send snoop data whose beats
       interleave, with hart 4's beat 0 repeated. Only hart 4's line lands,
       the deposit completes once, and hart 12's data reaches the collector
       as a stray
   * - ``test_write_data_waits_for_data_pull``
     - WriteData from the pulled hart arrives after the expectation is taken
       but before its DataPull leaves on RSP out. It is dropped, and the same
       data sent after the DataPull lands and completes once
   * - ``test_answers_early_at_arrival_dropped``
     - WriteData and snoop data that the ingress marked as not due at arrival
       reach the queue input after their DataPull or snoop has gone out. Both
       are dropped, the snoop data counts as a stray, and the real answers
       that follow land and complete once

Each of these tests fails on the RTL before the data array compared the hart
and the kind of a beat with what its tracker waits for (seed 1). The first four
found stray data in the array, an early completion or a stray operand, and the
last one failed ``a_in_hold`` of the inbound queue.

``test_answers_early_at_arrival_dropped`` fails on the RTL before the ingress
marked each beat at arrival (seed 1), where the early snoop data was taken as
the hart's answer. The ingress bench's ``test_answers_checked_at_arrival``
covers the marking itself. It holds eleven beats and three SnpResp, sent before,
during and after the cycle their snoop or DataPull leaves, in the DAT in buffer
while the snoops go out, and compares each mark with the answer records at
arrival.

The last three tests fail on the RTL before the snoop data report carried the
array's decision and before WriteData waited for its DataPull (seed 1). Only
one hart can hold a line dirty, so two snooped harts never both send snoop
data to one tracker legitimately, and the second hart's data is dropped.

Ping-pong grid
--------------

``test_stash_grid.py`` measures the stash target. A grid is 14 OFDM symbols of
2,048 subcarriers (1,200 data and 848 null) of 16-bit I and 16-bit Q, so a
symbol is 8 KiB or 128 lines and a grid is 1,792 lines. The buffer holds two
grids at consecutive line addresses from line 0x40_0000, one per half. In
every grid the producer writes every line of one half in address order, each
with one Stash to the consumer, while the consumer reads every line of the
other half in address order. A Stash carries the whole line, so the producer
neither reads nor stores the line first. When both harts are done and idle,
the halves swap. The first grid only fills the buffer, and the consumer reads
in each of the eight grids after it.

.. list-table:: Grid setup
   :header-rows: 1
   :widths: 34 66

   * - Item
     - Setting
   * - Build
     - Default, test configuration (2 slices of 256 KiB)
   * - Producer
     - Hart 5, partition 1, mask 0x00FF, 32 transactions in flight
   * - Consumer
     - Hart 9, partition 2, mask 0xFF00, 32 transactions in flight, private
       cache of 256 lines with random replacement, accepts every offer
   * - Mesh
     - 1 to 4 cycles of latency, no stalls
   * - Memory
     - 72 cycles on reads and writes, reordered responses
   * - Grids
     - 1 to fill, then 8 measured (14,336 consumer reads)

A consumer read needs no memory read when it hits the consumer's private
cache, or when the slice issues no AXI read of its line between the read's
issue and its completion. The test prints the share of such reads and fails
below 98%.

.. list-table:: Grid result, make test
   :header-rows: 1
   :widths: 34 66

   * - Measure
     - Result
   * - Consumer reads of grid lines
     - 14,336, of which none hit the private cache and none caused an AXI
       read
   * - Share needing no memory read
     - 100.00% (target at least 98%)
   * - Run
     - 44,000 cycles, about 5,100 cycles a grid, 8 minutes of wall time on a
       machine shared with other simulations

A line is read a grid after it was stashed, and by then the consumer's
256-line private cache has replaced it, so every read is served by the slice
from the consumer's ways.

Far atomics
===========

``test_atomics.py`` sends Atomics through the hart agents and checks every
answer with its own arithmetic beside the reference model. For each Atomic it
computes the old value field of AtomicData (a 4-byte old value sign-extended
to 64 bits) and the whole line after the operation from the line's latest
value, little-endian, and it reads the line back from another hart and
compares all 64 bytes. Where a test evicts the line, it gives every hart the
way mask 0x0001, so that a fill of another line of the set evicts it, and then
compares the line in the memory model with the value it computed. The seeds
are in ``dv/tests/cases/atomics.txt``. On the reduced build (``AMO_EN`` = 0)
every test other than ``test_invalid_requests`` only checks that a valid
Atomic on a line held dirty by a hart gets an error Comp and leaves the line
and the hart's copy as they were, and says so in its log.

.. list-table:: Atomic tests
   :header-rows: 1
   :widths: 34 66

   * - Test
     - What it checks
   * - ``test_every_state``
     - An Atomic on a line in I, S{}, S{X} and E{B} without and with the
       requester listed, E{B} with a clean and a dirty owner, O{X} without
       and with the requester, and M{}, each with another operation, size and
       offset. The old value must match, no hart may hold the line
       afterwards, the model must have the line in M{}, a read from another
       hart must return the new line, and its eviction must write it to
       memory. Two more Atomics are sent as soon as the memory write of the
       line's dirty eviction is seen, one of them with the write responses
       held for 300 cycles. A third is sent after later dirty evictions have
       taken the line's writeback buffer entry while its write, answered
       after 12,000 cycles, is still open, and it must not be answered before
       that write response. The hit and miss counters must then match the model.
   * - ``test_operations``
     - Each of the nine operations at both sizes, on a line of its own, with
       seven harts at once. For each of 11 pairs of edge values (0, -1, the
       most negative and most positive values, 1, and a bit pattern) a SWAP
       sets the word and the operation follows, at offsets 0, the last word
       of beat 0, the first word of beat 1 and the last word of the line, and
       two offsets inside the beats. The hart agent fills the WriteData bits
       above the operand with random bits, which must be ignored. Four 4-byte
       ADDs at each of four offsets carry out of bit 31, and the word above
       must not change. Every line is read back whole at the end.
   * - ``test_invalid_requests``
     - The reserved operations 9 to 15, the reserved sizes 0 and 1, and
       misaligned offsets of both sizes, each on a line held dirty by a hart,
       on a resident line without holders and on a missing line. Each must
       get an error Comp within 400 cycles and no RetryAck, in a quiet slice,
       while partition 1 is held at its quota of one, again while the sender
       owes a refused read (both default build only), and while 48 reads with
       parked CompAcks hold every request tracker of the slice. No memory read may follow, and the states, values and the
       owner's dirty copy must be unchanged. On the reduced build, valid
       Atomics must get the same answer.
   * - ``test_quota_retry``
     - An XOR from a hart of partition 1, held at its quota of one by another
       hart's read with a parked CompAck, on a line in I, M{} and S{X}. It
       must be refused, must not complete within 200 cycles, and once the
       read ends it must be resent with the granted flag and get the right
       old value.
   * - ``test_operand_late_after_read_error``
     - In each slice an Atomic misses on a line whose AXI read fails, while
       its WriteData is parked in the mesh. 47 Atomics of other harts on
       other lines then take the other request trackers with their operands
       parked too, and a read is sent. For 1,500 cycles neither the first
       Atomic nor the read may be answered. The first operand is released 40
       cycles ahead of the others. The first Atomic must get AtomicData with
       the error flag and old value 0, each of the 47 must get its own old
       value and leave its own new value, and a later read of the failed
       line must miss and return memory's data.
   * - ``test_operand_late_on_fenced_set``
     - The same with an Atomic that misses every good way of a set whose way
       3 is fenced after a double-bit directory error. It must make no memory
       read. An Atomic that hits the good way is then served, and after the
       fence is cleared the miss is served. Default build only.
   * - ``test_double_bit_error_clean_and_dirty``
     - A double-bit error in the Atomic's beat. The injection is armed before
       the fill of a clean line, the Atomic's own fill of a line in I or the
       fill of a read that leaves, after an EvictClean, S{} or, in the last
       case of the test, E{B}, so it lands in beat 0.
       The Atomic must get AtomicData with the error flag, the log must
       record an uncorrectable data error at the line's set and way 0, and a
       later read must miss and return memory's data. For a dirty line the
       damaged beat is beat 0 of a WriteBack (M{}), with the injection armed
       before it, or beat 1 of the owner's SnpRespData deposited for the
       Atomic (E{B} dirty), with the injection armed while beat 1 is held in
       the mesh. Beat 0 is never held, because the mesh keeps the beats of a
       line in order. The model must keep the line in M{}, and a later read
       must hit it with the error flag. A single-bit error in a line in M{} must be corrected, logged as
       correctable and the new value written and evicted. Default build
       only.
   * - ``test_atomic_error_after_deposit``
     - A hart is granted E, from a miss and from S{}, and stores to the line
       without telling the slice. The injection is armed before another
       hart's Atomic on word 0 of the line, so the owner's dirty data that
       the Atomic's snoop deposits takes two flips in that word. The Atomic
       must get AtomicData with the error flag, the log must record an
       uncorrectable data error at the line's set and way 0, and the line
       must stay M{} with the owner's data. Its eviction must write memory
       with the data as read (the two flips in place) and enter the line in
       the poisoned-line table with a ``POISON`` log entry, and a later read
       must fail. Default build only.
   * - ``test_atomic_double_and_single_error``
     - A WriteBack puts beat 0 of a line in M{} with two flips in word 0 and
       one flip in word 1, armed through ``INJ_BIT2`` and ``THREE``. Two reads
       from different harts must each get the error flag and leave an
       uncorrectable data error in the log, which fails if the first read
       wrote the corrected beat back with fresh check bits. An Atomic on word
       1 must then get AtomicData with the error flag and leave the line M{}
       and unchanged. Its eviction must write memory with the data as read,
       with word 1 corrected or not, and poison the line, and a later read
       must fail. Default build only. On the RTL with ``INJ_BIT2``, every
       read and the Atomic left ``DATA_UE`` with the syndrome of word 0 and
       ``ERR_COUNT`` 0, and the eviction wrote word 1 corrected.
   * - ``test_poisoned_line_not_installed``
     - A line enters the poisoned-line table through a failed eviction write.
       An Atomic on it must get AtomicData with the error flag, first while
       the line's writeback buffer entry still holds it and again after other
       dirty evictions have taken the entry, and a read after each must still
       fail. After ``POISON_CLEAR`` an Atomic must be served.
   * - ``test_contended_counter``
     - The eight harts add 1 to one 8-byte word, all at once, each sending
       its next ADD when the AtomicData of the last one arrives, until
       12,600 cycles have passed. For n ADDs the old values must be exactly 0
       to n - 1 and the word must read n at the end. The test prints the
       Atomic spacing as the specification measures it (Measured targets):
       the window that leaves out the first and last 10% of the run, which
       must be at least 10,000 cycles, divided by the AtomicData flits sent
       in it (see Atomic spacing).
   * - ``test_reset_mid_atomics``
     - Random traffic with 40% Atomics on 24 lines, with reset asserted in
       mid-traffic three times, as in ``test_reset.py``. In the first cycle
       with ``rst_n`` high a hart sends a 4-byte MAX on a line that only
       memory holds, which must be served with the right old value once the
       links are up. A last round of traffic runs without reset.
   * - ``test_atomics_beside_stash_and_walk``
     - An Atomic that arrives while a Stash of its line waits for the
       producer's WriteData must return the stashed data, and a Stash that
       arrives while an Atomic waits for its operand must end with its own
       data in the line (default build only for both). Then 20 lines of
       partition 0 in slice 0, in five home states, each get ADDs one after
       another while a flush walk of partition 0 runs, and each line must
       read back with every ADD applied. The walk must leave no selected
       line that no request touched.

``dv/run_tests.py atomics --seed N`` adds a runner seed N other than 1 to the
seed of every test. On an earlier RTL state, before the data array queued
every atomic job and the tracker kept an E line after an Atomic's double-bit
error, the suite passed with runner seeds 1, 3, 4 and 5, and with runner seed
2 ``test_reset_mid_atomics`` passed its own checks while the FIFO checker of
the data array's inbound queue failed during its random traffic. On a later
state ``test_double_bit_error_clean_and_dirty`` failed in its last case with
every seed, and it passes on the present RTL, where the whole suite passed in
the CI run. ``test_reset_mid_atomics`` is given on runner seeds 1 to 20 in
Runs on runner seeds below.

Atomic races
------------

``test_atomic_races.py`` holds an Atomic's tracker in the cases where a late
message could reach the wrong request. To make a reused tracker visible, the
first three tests take the other request trackers of the slice with reads
whose CompAcks are parked in the mesh, so that a read of another line sent
after the Atomic (the probe) can only take the Atomic's tracker. The probe must
not issue its AR before the event that frees that tracker, it must take the
Atomic's tracker, and it must return its own line. The memory shim can hold
back beat 1 of every read of one line until the test releases it
(``hold_last_read_beat``). The harts send every operand within a few cycles of
its DataPull.

The next three tests come from the atomics check of the protocol model: an
operand that overtakes its own CompAck (see Model checks, Decisions) and the
two planted atomic faults (see Model checks, Counterexamples). Each parks one
message in the mesh for 1,500 cycles (a CompAck, a dirty snoop answer or an
operand) while the messages that the specification lets pass it reach the
slice. The Atomic must not be answered
during the hold and must be answered within 10,000 cycles of the release, the
hang limit of the specification. Expected old values and line values come
from the arithmetic of the reference model (``model_amo.apply``) on the value
that the test wrote or the model holds. No planted copy of the RTL has been
run against these three tests, so what a slice with each fault would show, as
their comments give it, is reasoned and not observed.

The seeds are in ``dv/tests/cases/atomic_races.txt``. On the reduced build
(``AMO_EN`` = 0) every test but ``test_malformed_atomic_with_trackers_full``
is skipped with its reason.

.. list-table:: Atomic race tests
   :header-rows: 1
   :widths: 34 66

   * - Test
     - What it checks
   * - ``test_slow_victim_answer_holds_atomic_tracker``
     - An ADD misses on a line whose dirty eviction is still in the
       writeback buffer, and its victim is E{B} with B's dirty copy. B's
       SnpRespData is parked for 1,500 cycles. The AtomicData must arrive
       during the hold with the right old value and without a memory read,
       and the probe must not complete during the hold. Once the answer is
       released, memory must receive B's data for the victim, and the
       Atomic's line must read back with its new value.
   * - ``test_poisoned_miss_holds_tracker_until_last_beat``
     - A line enters the poisoned-line table through a failed eviction
       write, and dirty evictions then take its writeback buffer entry. An
       ADD misses on it with a read latency of 900 cycles for its own AR,
       and the probe is sent 112 cycles after that AR. The Atomic must get
       AtomicData with the error flag and make exactly one memory read, and
       the probe's AR must come after the Atomic's last R beat.
   * - ``test_read_error_on_first_beat_late_last_beat``
     - In each slice a 4-byte SWAP misses on a line whose AXI read answers
       SLVERR on beat 0, while beat 1 is held in the shim for 1,500 cycles.
       The probe is sent after beat 0 has come and must not issue its AR
       before beat 1. The Atomic must get AtomicData with the error flag, the
       log must hold ``AXI_READ`` with the line address, and a later read
       must miss and return memory's data.
   * - ``test_double_bit_error_on_owner_without_copy``
     - B's WriteBack carries a double-bit error in beat 0 (both beats are
       parked while the injection is armed), so the line is M{}. C's
       ReadUnique must get CompData M with the error flag and leave the line
       M{} without C. An ADD on beat 0 then must get AtomicData with the
       error flag. The line
       must stay M{}, so a later read must hit it with the error flag and
       make no memory read. Each step must log ``DATA_UE`` at the line's set
       and way 0.
   * - ``test_operand_before_own_compack``
     - Hart R reads a line and sends an ADD of it, while the CompAck of its
       read is parked. The read is a ReadShared of a line in I (R gets E), a
       ReadShared of S{X} (R gets S) and a ReadUnique of M{} (R gets M). R's
       operand must reach the slice during the hold, the Atomic must be
       answered only after the CompAck is released, with the value that R
       read as its old value, and the line must end M{} and read back with
       the ADD applied.
   * - ``test_atomic_after_own_dirty_write``
     - R reads a line with ReadUnique, is granted E (from I) or M (from
       M{}), writes its copy and sends an ADD of it. R's SnpRespData (I,
       dirty) is parked, and its operand reaches the slice first. In the E
       round the CompAck is parked as well, until 100 cycles after the
       operand is in. The Atomic must compute on R's written data, whose
       addressed bytes differ from the slice copy, and the line must read
       back with R's data under the ADD.
   * - ``test_back_to_back_atomics_two_harts``
     - Two harts send Atomics to one word, the second once the first one's
       operand is parked: an 8-byte ADD then SWAP on a line in I in slice 0,
       and a 4-byte SWAP then ADD on S{X} in slice 1. The second operand must
       reach the slice during the hold and neither Atomic may be answered.
       After the release the first must return the word's value and the
       second the first one's result (sign-extended for 4 bytes), and the
       word must read back with the second's result.
   * - ``test_malformed_atomic_with_trackers_full``
     - In each slice 48 reads with parked CompAcks hold every request
       tracker. An Atomic with a reserved operation, then one with a reserved
       size and then one with a misaligned offset is sent with an EvictClean
       of the same hart right behind it, both released together from the
       mesh. The Atomic must get an error Comp and the EvictClean its Comp
       within 400 cycles, with no RetryAck and no memory read, while every
       CompAck stays parked. Runs on both builds.

``atomic_races`` passed with runner seed 1, and its three newest tests also
passed with runner seeds 2 to 5. ``atomic_races_reduced`` passed with seed 1,
with the seven tests that need atomics skipped.

Runs on runner seeds
--------------------

``test_reset_mid_atomics`` and the whole ``test_atomic_races`` module were run
outside CI on runner seeds 1 to 20 of both builds, one simulation at a time
for each seed and module, with these commands for seed N:

* ``python dv/run_tests.py --build build/seedN atomics atomics_reduced
  --filter test_reset_mid_atomics --seed N -j 1``
* ``python dv/run_tests.py --build build/seedN atomic_races
  atomic_races_reduced --seed N -j 1``

Runner seed N above 1 gives ``test_reset_mid_atomics`` the test seed 1410 +
N. Each set of runs used the RTL and testbench of one commit, named in the
table. A run of ``test_atomic_races`` counts as passed when all eight tests
passed on the default build, and when ``test_malformed_atomic_with_trackers_full``
passed and the other seven were skipped on the reduced build.

.. list-table:: Runs on runner seeds 1 to 20
   :header-rows: 1
   :widths: 26 10 30 8 8 18

   * - Test
     - Build
     - Commit
     - Passed
     - Failed
     - Failed seeds
   * - ``test_reset_mid_atomics``
     - Default
     - e38bdcb, reference model before the change below
     - 17
     - 3
     - 3, 8, 16 (reference model)
   * - ``test_reset_mid_atomics``
     - Reduced
     - e38bdcb
     - 20
     - 0
     - -
   * - ``test_atomic_races``
     - Both
     - e38bdcb
     - 20 and 20
     - 0
     - -
   * - ``test_reset_mid_atomics``
     - Default
     - e38bdcb with the model change below
     - 20
     - 0
     - -
   * - ``test_reset_mid_atomics``
     - Reduced
     - e38bdcb with the model change below
     - 20
     - 0
     - -
   * - ``test_atomic_races``
     - Both
     - e38bdcb with the model change below
     - 20 and 20
     - 0
     - -
   * - ``test_reset_mid_atomics``
     - Default
     - b7bed6f, the parent of 0891517
     - 17
     - 3
     - 3, 8, 16 (reference model)
   * - ``test_reset_mid_atomics``
     - Reduced
     - b7bed6f
     - 20
     - 0
     - -

The three failures on e38bdcb came from one fault of the reference model. A
line whose memory write was open when reset was asserted holds unknown data
(see the Appleby-LLC interface specification, Reset and link-up), and the
model took the first value read after reset as memory's value too. When an
Atomic was the first request of such a line, its old value could not be
checked, and the next read returned the slice copy with the Atomic's change.
The model then took that copy as memory's value. After the next reset, which
drops the slice copy, the read of the line from memory returned the value
that memory held, and the model reported stale data and a wrong old value.
The model now keeps a line's memory value unknown when an Atomic changed the
slice copy before the first read after reset. A line's value is then learned
again only from a memory write or from the first read after a later reset.
Seeds 3, 8 and 16 each had an Atomic with an unknown old value on the line
that failed, followed by a read of the changed copy.

The FIFO checker failure of ``test_reset_mid_atomics`` on runner seed 2
(``a_in_hold`` of ``apl_fifo_chk`` on ``g_slice[0].u_slice.u_data.u_in_q``)
did not come back on b7bed6f, the parent of 0891517 ("Hold an operand's queue
entry steady while it waits"), on any of the 20 seeds. Its three failures
there are the model fault above, with the same messages as on e38bdcb. The
failure does come back on cd04acf, the commit on which it was first listed,
where runner seed 2 ends with ``a_in_hold`` at 2,050 ns, as it did then. To find
the change that ends it, runner seed 2 was run on the testbench and RTL of
cd04acf with the data unit (``rtl/data`` and ``apl_data_chk.sv``) of a later
commit in place of its own.

.. list-table:: Runner seed 2 of test_reset_mid_atomics on the testbench of cd04acf
   :header-rows: 1
   :widths: 50 50

   * - Data unit
     - Result
   * - As in cd04acf (0cfa00e)
     - ``a_in_hold`` at 2,050 ns
   * - 5895d30
     - ``a_in_hold`` at 2,050 ns
   * - 5895d30 with the change of 0891517 applied
     - Passed, with the same transaction counts as the failing runs at every
       progress report (13 at cycle 2,000) and in the model's closing summary
       (1,168 transactions)
   * - 91acf56, 2038332 and 2a2bf92
     - Passed, with other traffic (10 transactions at cycle 2,000)
   * - Whole RTL and checkers of b7bed6f
     - Passed, with the counts of 91acf56
   * - 0891517 itself, its own testbench
     - Passed

The change of 0891517 alone removes the failure from the traffic that showed
it, but the assertion was the fault. It required the whole queue entry to
hold while the entry waited, and the entry carries a hold bit that is looked
up every cycle from the victim beats not yet read out, so the bit could fall
while the beat waited for a correct reason. The inbound queue's checker now
lets that bit change and ``a_in_entry_hold`` of the data checker requires
every other bit to hold, which
``test_apl_data.test_waiting_beat_hold_bit_falls`` shows with a beat that waits
while its victim's read-out reads it. From 91acf56 on, the data unit's timing changes this seed's traffic, so
the later RTL need not meet the case on this seed, and b7bed6f did not meet
it on any of the 20 seeds. The
whole tree of cd04acf was also run on runner seeds 1 and 3 to 20 of both
builds. No checker of the design failed on any of them. Seeds 6, 7, 9, 16 and
19 failed on the default build on checks of that older reference model, which
were not traced.

Atomic spacing
--------------

``test_contended_counter`` reports the Atomic spacing of the specification's
Measured targets, which has no pass mark. The specification expects about 23
cycles from one release to the next.

.. list-table:: Atomic spacing, dv/run_tests.py atomics, seed 1
   :header-rows: 1
   :widths: 34 66

   * - Measure
     - Result
   * - Cycles per Atomic
     - 23.39 (437 AtomicData flits in a window of 10,220 cycles)
   * - Cycles between successive AtomicData flits
     - 23 at the median, 23 at least and 26 at most
   * - Run
     - 545 ADDs from 8 harts in 12,774 cycles, old values 0 to 544 each
       returned once

The test sends every operand within a cycle of its DataPull, so the operands do
not set the pace. On the earlier RTL state named above the spacing was 22.34
cycles with seed 1 and 22.28 to 22.44 with runner seeds 3, 4 and 5.

Atomic cover points
-------------------

The reference model records the cover points below for Atomics. The counts
are the tests of one run of ``atomics`` and ``atomics_reduced`` (seed 1, on
the present RTL) that reached each point, taken from the coverage exports of
that run, because ``make coverage`` was not run with these suites. A test that
fails exports nothing, so the two points of double-bit data errors, which only
``test_double_bit_error_clean_and_dirty`` reaches, showed no test in that run,
where it failed in its last case. It passes on the present RTL, and the
``make coverage`` of the CI run hit both points.

.. list-table:: Atomic cover points, atomics and atomics_reduced
   :header-rows: 1
   :widths: 60 40

   * - Cover point
     - Tests that reach it
   * - Atomic in I, S{}, S{X}, S{X} with R
     - 9, 2, 2, 1
   * - Atomic in E{B}, E{R}, O{X}, O{X} with R, M
     - 3, 3, 4, 3, 6
   * - RetryAck of an Atomic
     - 1
   * - Operand later than the line, later than a failed fill
     - 7, 1
   * - Requester snooped, DataPull while the line is held
     - 3, 2
   * - SnpRespData (I, dirty) for an Atomic
     - 3
   * - SWAP, ADD, AND, OR, XOR, MIN, MAX, MINU, MAXU of 4 bytes
     - 3, 2, 2, 3, 2, 2, 3, 3, 2
   * - The same of 8 bytes
     - 3, 8, 3, 3, 4, 3, 2, 3, 3
   * - Reserved operation, reserved size, misaligned offset
     - 2, 2, 2
   * - Atomic with ``AMO_EN`` = 0
     - 11
   * - Fenced miss, AXI read error, poisoned fill
     - 1, 1, 1
   * - Double-bit data error on a clean line, on a dirty line
     - none in this run (1 and 1 on the earlier RTL state)

Throughput
==========

``test_perf.py`` measures the three throughput targets of the Appleby-LLC
interface specification (Measured targets) on the default build, with the
perf suite (``dv/run_tests.py perf``, part of ``make test``). Each test runs
12,500 cycles of traffic and measures the middle 10,000, and each figure is
given per slice. The mesh returns credits at once and memory answers after 72
cycles, so neither limits the result. Set ``APL_STEPLOG=1`` to log every step
of one request in slice 0.

.. list-table:: Throughput tests
   :header-rows: 1
   :widths: 28 44 28

   * - Test
     - Workload
     - Measure and target
   * - ``test_hit_throughput``
     - Eight harts read random resident lines and evict clean
     - DAT out flits per cycle, at least 90%
   * - ``test_stream``
     - Eight harts stream reads of lines that miss, with 4-way masks, and
       evict clean
     - AXI R beats per cycle, at least 90%
   * - ``test_stream_dirty``
     - As above, with half of the lines written and written back
     - AXI R beats per cycle, at least 80%

The two stream tests also report, per slice and over the measured window,
where the trackers go. A tracker counts from its take at decode (or by the
walk) to the first cycle after its release, in which it can be offered again.
A release is seen at the tracker release port and, for a transaction that
ends when S4 decides it, at the trackers' own release register. The means
are given for each class, for request trackers by reads, EvictClean,
WriteBack and other requests and by grant reservations not yet used by their
resend, and for eviction trackers by EvictClean, WriteBack and other
requests. For the read misses decoded in the window, the test reports the
mean cycles of each phase below.

.. list-table:: Phases of a read miss
   :header-rows: 1
   :widths: 36 64

   * - Phase
     - Ends with
   * - Decode to S4
     - The start that makes the read active
   * - S4 to AR
     - The AR handshake of the read
   * - AR to first R beat
     - The first R handshake of the read
   * - First R beat to DAT out beat 0
     - Beat 0 of the CompData at DAT out
   * - DAT out beat 0 to CompAck decoded
     - The CompAck leaving the RSP in decode
   * - CompAck decoded to reservable
     - The first cycle after the tracker's release

The tests also report the REQ flits and the takes of each class per cycle,
and the share of cycles in which S0 refuses a new request. A cycle counts as
a tracker wait when the request at the head of the REQ buffer is neither
decoded nor refused and no tracker of its class is free, given separately for
request and eviction trackers. A head held while a tracker of its class is
free is counted apart. Every test prints its figures as a row of the table of
seeds in the README (``README row:`` in the log), with ``not run`` for the
tests that the run left out. You set the seed offset with ``APL_PERF_SEED``,
or with ``--seed N`` of the runner for N above 1 when that variable is not
set.

The figures below were measured with ``make test`` (``test_perf``), slice 0
then slice 1, on the RTL before and after the change that sends a read's
memory job from its start rather than through the memory job arbiter, and
releases a tracker whose CompAck is its last step in the cycle after the
CompAck.

.. list-table:: Stream figures
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Before
     - After
   * - ``test_stream``, AXI R busy
     - 86.0%, 85.6%
     - 89.2%, 89.3%
   * - Trackers held by reads
     - 42.2, 42.0
     - 41.5, 41.3
   * - Trackers held by EvictClean
     - 4.6, 4.6
     - 4.9, 4.9
   * - Grant reservations
     - 0.6, 1.1
     - 1.2, 0.1
   * - REQ flits per cycle
     - 0.90, 0.91
     - 0.94, 0.90
   * - Head waiting for a tracker
     - 10.0%, 12.7%
     - 9.8%, 1.6%
   * - Decode to S4
     - 5.0, 5.0
     - 5.0, 5.0
   * - S4 to AR
     - 7.0, 7.0
     - 4.0, 4.0
   * - AR to first R beat
     - 74.0, 73.9
     - 74.0, 73.5
   * - First R beat to DAT out beat 0
     - 4.0, 4.0
     - 4.0, 4.0
   * - DAT out beat 0 to CompAck decoded
     - 4.0, 4.0
     - 4.0, 4.0
   * - CompAck decoded to reservable
     - 4.6, 4.6
     - 2.5, 2.5
   * - Read miss from decode to reservable
     - 98.7, 98.5
     - 93.5, 93.0
   * - ``test_stream_dirty``, AXI R busy
     - 74.9%, 75.0%
     - 76.8%, 76.8%
   * - Trackers held by reads, EvictClean, WriteBack and grants (dirty)
     - 38.0, 2.0, 5.5, 2.0 and 37.8, 2.1, 5.3, 0.3
     - 37.8, 2.1, 5.6, 2.0 and 37.7, 2.1, 5.5, 0.3
   * - S4 to AR (dirty)
     - 10.0, 9.9
     - 8.7, 8.6
   * - Read miss from decode to reservable (dirty)
     - 101.9, 101.4
     - 99.0, 98.6

On release 1.0 a read miss held its tracker for about 93 cycles in the clean
stream, against the architecture's budget of 88. Its memory job passed the
memory port's two job stages and a read waiter, so its AR came 4 cycles after
S4 rather than 3. A fill beat passes the read queue and the fill queue of the
memory port and the fill queue of the data unit, so beat 0 leaves DAT out 4
cycles after its R beat rather than 2, which is still so. In the dirty stream
a read with a dirty victim waited until the victim's read-out was queued
before its AR, and WriteBacks held request trackers from decode to their data
write.

With eviction trackers, write waits held in the trackers and reads issued at
the start beside dirty victims, the stream tests gave the figures below in
the ``make test`` run of ``.ci/run`` on the present RTL (seed offset 0), slice
0 then slice 1. EvictClean and WriteBack no longer hold request trackers, and
a read with nothing pending reaches AR 3 cycles after S4 with a clean or a
dirty victim. In slice 1 of the clean stream, and in slice 0 of the dirty
stream, the stream's partition reaches its quota of 48, so some reads are
refused and grant reservations hold about 3 trackers.

.. list-table:: Stream figures with eviction trackers
   :header-rows: 1
   :widths: 52 24 24

   * - Figure
     - ``test_stream``
     - ``test_stream_dirty``
   * - AXI R busy
     - 90.9%, 91.0%
     - 87.3%, 87.3%
   * - Request trackers held by reads
     - 41.5, 43.0
     - 43.9, 42.6
   * - Grant reservations
     - 0.0, 3.1
     - 3.2, 0.1
   * - Eviction trackers held by EvictClean
     - 3.2, 3.2
     - 1.5, 1.5
   * - Eviction trackers held by WriteBack
     - 0.0, 0.0
     - 7.7, 6.2
   * - Head waiting for a request tracker
     - 0.0%, 0.0%
     - 0.0%, 0.0%
   * - Head waiting for an eviction tracker
     - 0.0%, 0.0%
     - 0.3%, 0.0%
   * - S4 to AR
     - 3.0, 3.0
     - 3.0, 3.0
   * - Read miss from decode to reservable
     - 91.7, 95.0
     - 101.1, 98.2

The tests run at 256 sets a slice. At the specification's 2,048 sets, they
were run outside CI on the RTL of e38bdcb with ``APL_PERF_SEED=K python
dv/run_tests.py --build build/perf2048_oK perf --param SETS=2048 -j 1`` for
seed offsets K of 0, 1 and 2. The hit test then warms 32,768 lines and the
stream tests fill 16,384 ways before they measure, and each run of the three
tests took about 32 minutes (about 860 s of processor time). The table gives the figures
slice 0 then slice 1, beside those at 256 sets from the README, which for
seed offsets 1 and 2 were measured on the RTL before far atomics.

.. list-table:: Throughput at 2,048 sets
   :header-rows: 1
   :widths: 16 28 28 28

   * - Seed offset
     - Data path busy (hits)
     - AXI R busy, clean
     - AXI R busy, dirty
   * - 0
     - 98.8%, 98.8% (90.9%, 91.8% at 256 sets)
     - 90.8%, 91.1% (90.9%, 91.0%)
     - 87.2%, 87.2% (87.3%, 87.3%)
   * - 1
     - 98.2%, 98.6% (91.0%, 90.9%)
     - 95.7%, 95.7% (92.8%, 92.8%)
     - 87.0%, 87.2% (87.8%, 87.9%)
   * - 2
     - 99.0%, 96.0% (91.7%, 88.0%)
     - 89.6%, 89.3% (94.0%, 94.0%), missed
     - 87.1%, 87.2% (87.4%, 87.6%)

The hit figures rise by 5 to 8 points, which fits the same-set holds of the
tag pipeline becoming rarer with eight times as many sets, although the holds
were not counted at this size. The stream figures
stay within a few points of those at 256 sets. On seed offset 2 the clean
stream misses its target of 90% in both slices. Slice 0 took 0.447 reads a
cycle with 40.8 request trackers held by reads on average, no grant
reservation and no request waiting for a tracker, so the harts did not send
it enough reads to fill its trackers. Slice 1 held 42.5 trackers for reads
and 4.0 for grant reservations, and its AXI reads waited 77.5 cycles for
their first beat against 73.5 in slice 0. At 256 sets the same test on the
same RTL and seed offset gave 94.0%, 94.0% (``APL_PERF_SEED=2 python
dv/run_tests.py --build build/perf256_o2 perf --filter 'test_stream$' -j
1``), with 0.942 REQ flits a cycle into slice 0 against 0.895 at 2,048 sets.
Why the harts sent slice 0 fewer requests at 2,048 sets was not traced.

Formal
======

Properties that random simulation reaches only rarely are checked with
SymbiYosys, each on the unit that owns it, and the victim relation that the
tracker proof assumes is checked on the trackers and the tag pipeline
together. A harness in ``dv/formal/`` instantiates the units, drives their
inputs as freely as their interfaces allow, and states each property as
immediate assertions, because the proof flow reads only immediate assertions
and single-expression ``assert property``. The same properties are
concurrent assertions in the bound checkers, so every ``make test`` run
checks them in simulation as well.

You run every proof with ``make formal``. It runs up to three proofs at a
time (``FORMAL_JOBS`` sets how many), and a full proof runs its base case and
induction step side by side, each taking a job slot as described in CI run
below. It prints each proof's kind, depth, result, wall time and processor
time, and fails when a proof fails, ends undecided, or runs past its limit of
processor time (500 seconds for ``trk_holder``, 600 for ``trk_victim`` and
300 for the others). Each proof writes its log and, on a failure, its trace
under ``build/formal/NAME/``. To run one proof, or to run against a copy of
the RTL, call ``dv/formal/run`` with the proof's name and ``--rtl DIR``.
``-j N`` sets how many proofs run at once.

The harnesses share what they have in common. ``fv_lib.sv`` holds the reset
in the first cycle (``fv_reset``) and the valid/ready rule of the sources
that a harness drives (``fv_hold``, which assumes that a source holds valid
and payload until they are taken). ``trk_lines.sv`` computes the victim
relation and the one-holder relation from the CAM entries of ``apl_trk``,
so the relation that ``trk_victim`` asserts is the very one that
``trk_holder`` assumes. ``trk_ports.vh`` lists, declares and connects the
tracker ports that both tracker harnesses leave free, and ``tp_ports.vh``
connects the tag pipeline outputs that no property reads and ties off error
injection. ``dv/formal/run`` places these files beside every harness.

Proofs
------

.. list-table:: Formal proofs
   :header-rows: 1
   :widths: 24 32 22 22

   * - Proof
     - Property
     - Sizes
     - Result
   * - ``trk_holder`` (``apl_trk``)
     - No two trackers that hold a line (active, done or releasing) have
       the same request line, no holding tracker's request line is
       another tracker's victim line, and no two trackers have the same
       victim line
     - 5 request and 2 eviction trackers, all usable, 4 harts, 2 slices, 4
       sets, 16 line addresses
     - Full proof (k-induction, depth 2, with helper assertions)
   * - ``trk_victim`` (``apl_trk`` and ``apl_tagpipe``)
     - An active start's victim is another line of the request's set, is
       not the request line of a holding tracker and is not another
       tracker's victim. No two trackers hold one line, as in
       ``trk_holder``
     - 6 request trackers and 1 eviction tracker, all usable, 4 harts, 2
       slices, 8 sets of 4 ways, 4 tags, ECC off
     - Bounded, 15 cycles from reset (SAT-based BMC)
   * - ``home_snoop`` (``apl_home``)
     - Every snoop goes out once, to a target of its job. A job completes
       exactly once, and only after every target has answered. An answer
       with no snoop waiting for it, or snoop data that the data array
       dropped, is reported as a protocol error in the next cycle, is never
       counted, and nothing else is reported
     - 2 trackers, 2 harts
     - Full proof (PDR)
   * - ``tagpipe_mask`` (``apl_tagpipe``)
     - A request's row write never gives a new line to a way outside its
       mask or to a way that the CAM marked busy at its lookup. A start that
       allocates names a way inside the mask, and an active one a way that
       was not busy
     - 2 slices, 8 sets of 16 ways, 16 tags, 4 harts, ECC off
     - Full proof (k-induction, depth 10)
   * - ``tagpipe_mask_ecc`` (``apl_tagpipe``)
     - As ``tagpipe_mask``
     - As ``tagpipe_mask``, ECC on
     - Full proof (k-induction, depth 10)

.. list-table:: Run times of ``make formal`` on 8 cores shared with other jobs
   :header-rows: 1
   :widths: 40 30 30

   * - Proof
     - Wall time
     - Processor time
   * - ``trk_holder``
     - 46 s
     - 43 s
   * - ``trk_holder_cover``
     - 84 s
     - 80 s
   * - ``trk_victim``
     - 66 s
     - 60 s
   * - ``trk_victim_cover``
     - 80 s
     - 76 s
   * - ``home_snoop``
     - 13 s
     - 13 s
   * - ``tagpipe_mask``
     - 6 s
     - 6 s
   * - ``tagpipe_mask_ecc``
     - 13 s
     - 11 s
   * - ``make formal``, two at a time (``FORMAL_JOBS=2``)
     - about 320 s
     -

The times were taken with the Atomic starts in the tracker harnesses, two
proofs at a time at a load average of about 25 from simulations of other
work, which stretches the wall times about twofold. Before the Atomic
starts, ``make formal`` took 448 seconds three at a time at a load average of
45 to 55, with 115 seconds of processor time for ``trk_holder`` and 136 for
``trk_victim``. On release 1.0, before the eviction trackers,
``make formal`` took 317 seconds two at a time beside a layout run at a load
of about 16 to 20, with ``trk_holder`` at 227 seconds and ``trk_victim`` at
181, and 145 seconds at a load of about 4 before ``trk_victim`` went to 16
cycles. At a load of about 35 each proof took two to three times as long,
and ``trk_holder`` took 951 seconds in one run.

The sizes are set in a copy of the configuration that ``dv/formal/run``
writes into the build folder, so the RTL is proven as it is. ``trk_holder``
takes two eviction trackers, so that two evictions can queue on one line,
and five request trackers. That is enough for two requests on one line, a
third request whose victim is that line, and two more. With eight request
trackers, as on release 1.0, the induction step ran past its limit (see
Unbounded tracker proof below). The seven trackers fit in one group of the
issue arbiters, so the arbitration between groups is not part of the proof
and is left to simulation, where the ``trk`` unit suite runs 48 request and
16 eviction trackers. The tracker field is 3 bits wide and index 7 names no
tracker, so the harness still proves that every tracker index held in a
register names a tracker that exists. ``trk_victim`` takes six request
trackers and one eviction tracker. An eviction tracker never has a victim,
so in this relation it only holds a line or waits for one, and one such
tracker is enough. Two evictions on one line are left to ``trk_holder``.
``trk_holder`` and ``trk_victim`` let every tracker be used. An eviction
tracker in ``trk_holder`` never allocates, never has a victim and waits for
no CompAck, as the tag pipeline plans it, and ``trk_victim`` sends EvictClean
and WriteBack on eviction trackers and every other request on request
trackers.
``trk_holder_cover`` keeps at most four in use, which is enough for two
requests on one line and a third request whose victim is that line. The
joint harness takes four ways instead of sixteen, so that a set fills after
a few requests, and eight sets, the fewest that the directory's four
set-banks allow.

Both tracker harnesses start Atomics beside the other requests. In
``trk_holder`` a new request may be an Atomic, and a re-entry keeps the
request of its tracker's first start. An Atomic's start plans the atomic
response, M with no sharers and no CompAck, and is never completed at S4.
It fills a miss from memory unless the start carries an error, and the
state that the lookup found is free, so a failed job on a line that memory
still holds is followed by a directory update pass. In ``trk_victim`` the
ingress may send an Atomic on a request tracker and the tag pipeline plans
it. In both, the data completion port is free, so the operand arrives, the
atomic job completes with or without an error, and a fill ends, in any cycle
that the tracker allows. The snoops and the deposit that an Atomic hit plans
are left out of ``trk_holder``, as they are for every request there, because
the waits that remain already let a tracker hold its line for any number of
cycles. In ``trk_victim`` the earliest Atomic's job is taken in cycle 15 and
its release comes in cycle 19, so the bounded proof sees Atomics start, hold
their lines and reach their jobs, and only ``trk_holder`` sees them release.

``trk_holder_cover`` and ``trk_victim_cover`` run the same harnesses in
cover mode and fail unless every cover point is reached within their depth,
so neither proof passes only because its assumptions shut out the case that
it is meant to see. A trace with four trackers in use is also a trace of
the tracker harness with all seven usable.

.. list-table:: Cover points of the bounded proofs
   :header-rows: 1
   :widths: 30 45 25

   * - Run
     - Cover point
     - First reached
   * - ``trk_holder_cover``, 20 cycles, at most 4 trackers in use
     - A start that waits behind a holder of its line
     - Cycle 12
   * - ``trk_holder_cover``, 20 cycles, at most 4 trackers in use
     - A re-entry that starts active and holds its line
     - Cycle 15
   * - ``trk_holder_cover``, 20 cycles, at most 4 trackers in use
     - A release sent from the fast register, in the cycle after the
       tracker's last CompAck
     - Cycle 10
   * - ``trk_holder_cover``, 20 cycles, at most 4 trackers in use
     - A tracker freed at S4 giving its counts back
     - Cycle 9
   * - ``trk_holder_cover``, 20 cycles, at most 4 trackers in use
     - A replayed tracker freed at S4, leaving the CAM and waking the
       requests behind it
     - Cycle 16
   * - ``trk_holder_cover``, 20 cycles, at most 4 trackers in use
     - An eviction tracker that waits behind a holder of its line
     - Cycle 12
   * - ``trk_holder_cover``, 20 cycles, at most 4 trackers in use
     - An Atomic's tracker holding its line with the atomic job taken
     - Cycle 15
   * - ``trk_holder_cover``, 20 cycles, at most 4 trackers in use
     - An Atomic's job completing without an error, and with one
     - Cycle 15
   * - ``trk_holder_cover``, 20 cycles, at most 4 trackers in use
     - A directory update pass of an Atomic after its job, as a failed job
       on a line that memory still holds needs
     - Cycle 16
   * - ``trk_holder_cover``, 20 cycles, at most 4 trackers in use
     - An Atomic's operand stored while its tracker waits behind a holder
       of its line
     - Cycle 17
   * - ``trk_holder_cover``, 20 cycles, at most 4 trackers in use
     - The release of an Atomic's tracker after its job
     - Cycle 19
   * - ``trk_victim_cover``, 20 cycles
     - An active start that evicts a valid line
     - Cycle 8
   * - ``trk_victim_cover``, 20 cycles
     - An Atomic's tracker holding its line with the atomic job taken, and
       the job completing without an error and with one
     - Cycle 15
   * - ``trk_victim_cover``, 20 cycles
     - The release of an Atomic's tracker
     - Cycle 19

Longer sequences, such as several waits on one line in a row, are left to
simulation, where ``a_one_holder`` and ``a_victim_free`` run in every test.

Unbounded tracker proof
~~~~~~~~~~~~~~~~~~~~~~~

``trk_holder`` is a full proof by k-induction at depth 2 (one step), with
smtbmc and bitwuzla. The one-holder property alone is not inductive, so the
harness asserts helper properties on the state that induction leaves free.
They are proven together with the property, never assumed:

* A tracker has a CAM entry exactly while it is past its start, only a
  holding tracker has a victim, and only a tracker in the CAM is a tail.
* Every line in the CAM has one tail. A tracker that waits on a request
  waits on an older request of its line that is not the tail, and no two
  trackers wait on the same request.
* At most one request of a line is not waiting on another, and no holding
  tracker's line is another tracker's victim.
* Re-entries and releases in the issue registers, the release in the fast
  register, and operations in the pipeline model name a tracker in the
  matching state, once each, and the operations in S2 to S4 are on
  different sets.
* What a lookup found still holds when its operation starts, and a tail
  that was released since the lookup has not started again.
* A tracker freed at S4 is the one whose release the direct release register
  holds, and it is in the CAM then only if it was a replay. The register's
  CAM flag is set only with its valid bit.
* A free tracker is in its class's free pool or on offer, not both, and a
  tracker that is not free is in neither.
* An eviction tracker's flow needs no CompAck and no victim and has had no
  snoop, cancel or flush job taken, and the fast release register never
  holds an eviction tracker.

A tracker whose last step is its CompAck is released in the cycle after
the CompAck, from a fast release register beside the release issue port.
When this timing came in, induction failed on ``p_inv_state``,
``p_inv_before`` and ``p_inv_order``. The induction trace began with the
fast register holding a tracker that still waited on its line, a state that
cannot be reached from reset, and the unchanged harness passed a bounded
run of 21 cycles from reset (steps 0 to 20) with every tracker usable. The
release helper property was then extended to the fast register, and the
full proof passes again.

With two eviction trackers the induction step was harder. On the way to
the present helper properties, induction failed five times on states that
cannot be reached from reset: a second group of the issue ports left free,
tracker indices beyond the tenth tracker in the lookup records and stage
registers, and a direct release register whose CAM flag was set without its
valid bit. The RTL now gates that flag with the valid bit, and the helper
properties cover the other three. The next run passed its base case and was
still solving the induction step when it was stopped at 1,500 seconds, at a
load average of about 33. A bounded run of the same harness from reset, with
``abc bmc3`` and every tracker usable, was run outside ``make formal`` to
look for a real failure. It found none in cycles 0 to 12 and was stopped after
30 minutes.

Run alone at a load average of 20 to 45, the harness at eight request
trackers was still in the induction step after 833 seconds of processor time
in bitwuzla and was stopped. The same harness at six request trackers passed
in 167 seconds of processor time, and at five in 109 seconds. The free pool
and eviction helper properties above were then added. They did not shorten
the proof measurably (110 seconds at five request trackers, 260 seconds at
six under a load of about 45), and at eight request trackers the proof with
them was still in the induction step when it reached the former limit of 900
seconds of processor time. The proof therefore runs at five request trackers,
where it took 43 seconds of processor time in ``make formal`` with the Atomic
starts. At that size
smtbmc with yices was still in the induction step after 242 seconds of
processor time and was stopped, so the proof keeps bitwuzla.

Circular waits are ruled out with an order of arrival that the harness keeps
for the trackers in the CAM. The helper properties speak of the harness's
own pipeline model and arrival order, so they have no twin in the checkers.
``p_one_holder`` has its twin, ``a_one_holder``.

On release 1.0, at eight trackers, the proof took 145 seconds of wall time
in ``make formal`` (151 seconds of processor time) at a load of about 4, and
246 seconds when run alone at a load of about 20. Its earlier helper
properties took 951 seconds in one run under a load of about 30. Other runs
on this harness, or on an earlier set of its helper properties, did not
finish and were stopped. Yices was
stopped at depth 2 after 25 minutes, at depth 3 after 10 minutes and at
depth 8 after 7 minutes, boolector at depth 3 after 7 minutes, and PDR after
15 minutes. Before the full proof, the bounded check with at most four
trackers in use was run towards 25 cycles, passed cycle 20 after 411 seconds
of solver time and was stopped.

Joint proof of the victim relation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``trk_holder`` assumes that an active start's victim is in the request's
set, is another line, is not the line of a holding tracker and is not
another tracker's victim. ``trk_victim`` connects the tracker unit to the
tag pipeline as the slice does, with the CAM, the directory, the starts and
the re-entries all real, and asserts that relation at every start together
with the one-holder property. It is bounded to 15 cycles from reset (steps 0
to 14), two more than the planted busy-way fault below needs to show at
these sizes, with every tracker usable, six request trackers, one eviction
tracker and 8 sets of 4 ways. The directory starts
with any contents in which a set holds each valid tag at most once, so a
victim can already be chosen at the first start. The assumptions that remain
are those of the joint harness below: no walk operations and no tracker
reserved by the walk, ECC off with no error injection and no fence clear,
quotas off, and new requests formed as the ingress forms them.

The depth is what the limit allows. Each further cycle costs the solver
about three to five times the one before. On release 1.0, with eight
trackers and abc ``bmc3`` at a load of about 15 to 20, step 13 was done
after 9 seconds of solver time, step 14 after 37 and step 15 after 125, and
step 16 was not done after 240 more seconds. smtbmc with yices was slower,
at 61 seconds for steps 0 to 13. Two ways and two harts instead of four each
(``NUM_WAYS`` 2, ``NUM_HARTS`` 2) saved little, step 15 after 120 seconds,
so the proof keeps the larger sizes. Eight sets are the fewest that the
directory's four set-banks allow.

With eviction trackers every step costs several times more. The runs below were made
one proof at a time at a load average of 20 to 45, and the times of the
steps are the solver's wall times.

.. list-table:: Bounded runs of ``trk_victim`` with eviction trackers
   :header-rows: 1
   :widths: 30 25 45

   * - Trackers (request and eviction)
     - Engine
     - Result
   * - 8 and 2
     - abc ``bmc3``
     - Step 13 after 114 s, step 14 not done after 6 more minutes
   * - 6 and 2
     - abc ``bmc3``
     - Step 12 after 9 s, step 13 after 58 s, step 14 after 401 s
   * - 6 and 2
     - abc ``bmc3 -c`` (CaDiCaL)
     - Step 11 after 58 s, against 1.5 s for the default solver
   * - 6 and 2
     - abc ``bmc3 -g`` (Glucose)
     - Step 12 after 31 s
   * - 6 and 2
     - abc ``dc2`` and ``&scorr``, then ``bmc3``
     - About a fifth fewer gates and a tenth fewer latches, step 12 after
       24 s
   * - 6 and 2
     - btormc
     - Step 13 after about 110 s of processor time
   * - 6 and 2
     - smtbmc with bitwuzla
     - Step 9 after 40 s of processor time
   * - 6 and 1
     - abc ``bmc3``
     - Step 14 after 294 s (about 120 s of processor time), step 15 not
       done after 390 s of processor time in all

The proof therefore runs to 15 cycles with six request trackers and one
eviction tracker on abc ``bmc3``, and took 88 seconds of processor time in
``make formal``.

An unbounded proof was tried with abc ``pdr`` and did not finish. At 8
trackers and 8 sets of 4 ways it was stopped after 540 seconds (about 520
of them in the solver), and with 2 ways and 2 harts after about 280 seconds
in the solver. Both runs kept timing out on both properties in frames 7 to
9 and starting new passes, without settling either.

k-induction was not tried, because the relation alone is not inductive. It
says nothing of the directory, so an induction step may start where the
directory holds a holding tracker's line in a way that the CAM does not
mark busy, or still holds a victim's line. Helper assertions would have to
tie every holding tracker's line and way, and every victim line, to the
directory as its write queue will leave it, tie the rows and busy ways
carried in S2 to S4 to the CAM entries, and carry over the tracker helper
properties of ``trk_holder``, which speak of that harness's pipeline model
and not of the real tag pipeline. That was more than this change could
write and prove within the run time that CI allows, so the relation is
still bounded.

The relation rests on two halves. The tag pipeline half, that a way busy
with another tracker at the lookup never takes a new line and is never an
active start's victim, is a full proof in ``tagpipe_mask``. The tracker
half, that the CAM marks the way of every holding tracker and of every
victim in the set and that the directory holds those lines in those ways,
is checked only within the 15 cycles of ``trk_victim`` and in simulation.

Internal signals
~~~~~~~~~~~~~~~~

Besides the ports, the harnesses read these internal signals, so a rename
fails the elaboration of the harness and with it the proof. A change to the
trackers' states, lookup records or issue registers can also break a helper
property of ``trk_holder``, which then fails and has to follow the RTL.

.. list-table:: Internal signals read by the harnesses
   :header-rows: 1
   :widths: 30 70

   * - Harness
     - Signals
   * - ``trk_holder``
     - ``trk_hold``, ``trk_startable``, ``trk_rel_valid``, ``trk_rel_id``,
       ``trk_done_direct``, the free pools and offers of ``u_alloc``
       (``al_free_q``, ``al_cur_valid_q``, ``al_cur_id_q``,
       ``al_evt_free_q``, ``al_evt_cur_valid_q``, ``al_evt_cur_q``), the
       state register ``en_state_q``, the request ``en_op_q`` and the operand
       state ``en_opnd_q`` of every ``g_entry[N].u_entry`` with their
       encodings and the step vectors ``fl_need_q``, ``fl_load_q`` and
       ``fl_seen_q`` of its ``u_flow``, the data completion decode
       ``trk_ddone_oh``, the candidate and output registers of ``u_op_issue`` and
       ``u_rel_issue``, the fast release register (``trk_fast_valid_q``,
       ``trk_fast_id_q``, ``trk_fast_pick``), the direct release register
       (``trk_drel_valid_q``, ``trk_drel_line_q``, ``trk_drel_id_q``), and in
       ``u_cam``
       the entries (``cm_req_valid_q``, ``cm_req_line_q``,
       ``cm_vic_valid_q``, ``cm_vic_line_q``, ``cm_tail_q``), the lookup
       records (``cm_holder_q``, ``cm_holder_vic_q``, ``cm_gone_line_q``)
       and the S2 answer (``trk_cam_hit_s2_o``, ``trk_cam_tail_s2_o``,
       ``cm_valid_s2_q``, ``cm_trk_s2_q``, ``cm_tail_vic_s2_q``,
       ``cm_rel_d_q``, ``cm_rel_id_d_q``, ``cm_drel_d_q``, ``cm_drel_id_d_q``)
   * - ``trk_victim``
     - ``trk_hold`` and the ``u_cam`` entries ``cm_req_valid_q``,
       ``cm_req_line_q``, ``cm_vic_valid_q`` and ``cm_vic_line_q`` of
       ``apl_trk``, for the cover points ``trk_rel_valid``, ``trk_rel_id``,
       ``trk_ddone_oh`` and the ``en_op_q``, ``en_state_q`` and
       ``fl_load_q`` of every request tracker, and the directory RAM of ``apl_tagpipe``
       (``u_dir.g_bank[B].u_ram.g_flop.ram_store_q``)
   * - ``tagpipe_mask``
     - ``tp_op_s4_q``, ``tp_valid_s4_q``, ``tp_push``, ``tp_push_row`` and
       ``tp_row_s4`` of ``apl_tagpipe``

Assumptions
-----------

Each harness constrains its unit's inputs as follows. Every harness asserts
reset in the first cycle only, and an input that no row names is free in
every cycle.

.. list-table:: Tracker harness
   :header-rows: 1
   :widths: 45 55

   * - Assumption
     - Reason
   * - A tracker is taken only while one is offered, and quotas are off
       (``QUOTA_EN`` = 0), so no take is granted and nothing is refused
     - The ingress takes only the offered tracker, and quotas decide only
       which request gets one
   * - A model of the tag pipeline holds one operation at S1 while an older
       one of its set is in S2 to S4, looks it up as it leaves S1, and starts
       it three cycles later
     - These are the stage timing and set hazard of the tag pipeline
   * - A new request names a tracker that is reserved, not yet started and
       not in the pipeline
     - The ingress sends each reserved tracker's request once
   * - Re-entries are the trackers' own operations, taken in any order with
       new requests
     - The tag pipeline prefers re-entries, and any order includes that one
   * - A start whose lookup hit waits behind the tail that the CAM gave, and
       any other start is active, done, or waits for its set or for a
       writeback entry
     - These are the tag pipeline's start rules, with the directory's answer
       left free
   * - A start plans no snoop, data or memory job, and its CompAck wait,
       victim, hit, allocation and way are free. A new request may be an
       Atomic, which waits for no CompAck, is never completed at S4, fills
       a miss from memory unless refused with an error, and takes the
       directory state at its lookup freely. A re-entry keeps its
       tracker's request
     - The CompAck and victim waits already let a tracker hold its line for
       any number of cycles. The Atomic's fields are those that the home
       transition gives it
   * - An active start's victim is in the request's set, is another line,
       is not the line of a holding tracker and is not another tracker's
       victim
     - The directory holds a line in one way, a holding tracker's line is
       either not resident or in a busy way, and a victim's way already holds
       the new line. ``trk_victim`` asserts the same relation, from the
       same ``trk_lines`` module, on the real tag pipeline to its depth of
       15 cycles

.. list-table:: Joint harness of the trackers and the tag pipeline
   :header-rows: 1
   :widths: 45 55

   * - Assumption
     - Reason
   * - A tracker is taken only while one is offered, and quotas are off
     - As in the tracker harness
   * - A new request names a tracker that was reserved and whose request
       was not sent yet, has a known opcode (Atomic included), carries a line that hashes to
       this slice and no way, state or sharers, and is held until taken
     - This is how the ingress forms and sends a request
   * - The walk sends no operation and reserves no tracker
     - Keeps the proof small, so the walk's initialization, flush and
       clean operations are not covered here
   * - The directory starts with any contents in which a set holds each
       valid tag at most once
     - The directory never holds one line twice, and the all-invalid rows
       that the walk writes after reset are included
   * - ECC is off, and there is no error injection and no fence clear
     - Keeps the proof small, and damaged ways are left to the tag pipeline
       proofs
   * - Tracker completions and answers and the writeback buffer are free
     - As in the tracker harness

.. list-table:: Home harness
   :header-rows: 1
   :widths: 45 55

   * - Assumption
     - Reason
   * - Each job source and the offer completions hold valid and payload
       until taken
     - Valid/ready rule of the job interfaces
   * - A tracker has at most one snoop job outstanding, from itself or from
       its eviction
     - A tracker waits for its snoop completion before it sends another job
   * - Only the stash engine sends offers, each to one target, one per
       tracker until it is sent, and offer completions name the stash source
     - Offer rules of the stash engine
   * - SnpResp and SnpRespData are free in tracker, hart and cycle
     - A stray answer is a protocol error that the home must report, so it
       is checked, not assumed away

.. list-table:: Tag pipeline harness
   :header-rows: 1
   :widths: 45 55

   * - Assumption
     - Reason
   * - Each source holds its operation until taken, and sends only its own
       kinds (re-entries and updates, new requests, and initialization, walk
       and new operations from the walk)
     - Valid/ready rule and operation kinds of the three sources
   * - Error injection is tied off
     - Injection only flips directory bits, and the directory's contents are
       already free from reset
   * - CAM answers, busy ways and writeback buffer state are free
     - The property must hold whatever the other units answer

The directory RAM starts with any contents in both tag pipeline proofs, which
includes the all-invalid rows that the walk writes after reset.

Assertions in simulation
------------------------

.. list-table:: Formal properties and their checker assertions
   :header-rows: 1
   :widths: 40 60

   * - Formal property
     - Concurrent assertion
   * - ``p_one_holder``
     - ``a_one_holder`` in ``apl_trk_chk``
   * - ``p_snoop_once``
     - ``a_snp_due`` in ``apl_home_chk``
   * - ``p_done_answered``
     - ``a_done_complete`` in ``apl_home_chk``
   * - ``p_stray_reported``
     - ``a_err_reported`` and ``a_err_only_bad`` in ``apl_home_chk``
   * - ``p_row_in_mask``
     - ``a_row_in_mask`` in ``apl_tagpipe_chk``
   * - ``p_fill_way_in_mask``
     - ``a_fill_in_mask`` in ``apl_tagpipe_chk``
   * - ``p_row_not_busy``
     - ``a_row_not_busy`` in ``apl_tagpipe_chk``
   * - ``p_victim_not_busy``
     - ``a_victim_not_busy`` in ``apl_tagpipe_chk``
   * - ``p_victim_free``
     - ``a_victim_free`` in ``apl_trk_chk``

Three assertions of ``apl_trk_chk`` have no formal twin and compare the
trackers with records that the checker keeps itself, not with the RTL's own
fields. The checker notes the partition of every tracker when it is taken
(the request's partition, or the walk's for a walk operation) and the line of
its last start. It also counts the grant reservations of each partition,
adding one for every CreditGrant and taking one away for every granted
resend, both under the partition of the hart's last refusal. Because a hart
keeps its partition while it owes a refused request, that is the partition
of the grant.

.. list-table:: Assertions on tracker records
   :header-rows: 1
   :widths: 25 75

   * - Assertion
     - Rule
   * - ``a_release_set``
     - A release carries the set of its tracker's line, whether it leaves
       through the fast release register or the release arbiter
   * - ``a_release_part``
     - A release carries the partition that its tracker was taken for, on
       either path
   * - ``a_count_held``
     - The count of every partition equals the trackers that it holds plus
       the trackers reserved for its credit grants

Planted faults
--------------

Each proof in the table below was run once against a copy of the RTL with
one planted fault, and none passed. The copies were made in the build folder
and are not part of the repository.

.. list-table:: Planted faults
   :header-rows: 1
   :widths: 24 46 30

   * - Proof
     - Fault
     - Failed assertion
   * - ``trk_holder``, bounded to 20 cycles before it became a full proof
     - The CAM ignores victim holds (``cm_hit_d`` without ``cm_match_vic``)
     - ``p_one_holder``
   * - ``trk_holder``
     - A release wakes every tracker that waits on a line, whatever its
       holder (``line_now`` without the compare with ``holder``)
     - Induction fails on ``p_inv_order``. The run ends in an error, not a
       pass, because smtbmc fails while it writes the induction trace
   * - ``home_snoop``
     - A collection row completes without waiting for its answers
       (``hm_ready`` without ``hm_zero_q``)
     - ``p_done_answered``
   * - ``tagpipe_mask``
     - The victim candidates ignore the mask (``tp_cand`` without
       ``tp_mask_s3_i``)
     - ``p_row_in_mask`` and ``p_fill_way_in_mask``
   * - ``trk_victim``, bounded to 14 cycles
     - The victim candidates keep way 0 when the CAM marks it busy
       (``tp_cand`` ignores bit 0 of ``tp_busy_s3_i``)
     - ``p_victim_free`` at cycle 12, where a second request of the set
       evicts the line that a holding tracker has in way 0
   * - ``tagpipe_mask``
     - The same fault
     - ``p_row_not_busy`` at cycle 6
   * - ``trk_victim``, bounded to 16 cycles, with the shared harness files
     - The victim choice ignores the busy ways (``tp_cand`` without
       ``~tp_busy_s3_i``, in ``apl_tagpipe_hit.v``)
     - ``p_victim_free`` at step 12, after 48 seconds, where an active
       start in set 6 evicts the line that holding tracker 0 has in its
       busy way
   * - ``trk_victim``, 6 request trackers and 1 eviction tracker, bounded
       to 16 cycles
     - The same fault
     - ``p_victim_free`` at step 12, after 48 seconds of processor time
   * - ``trk_holder``, 5 request and 2 eviction trackers
     - The wake fault above (``line_now`` without the compares with
       ``holder``)
     - Induction fails on ``p_inv_order``, and the run ends in an error as
       above

The tag pipeline fault was also run in simulation, where ``a_row_in_mask``
and ``a_fill_in_mask`` failed in the tag pipeline unit test, together with
the older ``a_victim_in_mask``.

After the harnesses were folded onto the shared files of ``dv/formal/``, the
faults of ``home_snoop``, ``tagpipe_mask`` and ``trk_holder`` were planted
again and still failed. ``home_snoop`` failed on ``p_done_answered`` at step 7,
``tagpipe_mask`` on ``p_row_in_mask`` and ``p_fill_way_in_mask`` at step 6,
and ``trk_holder``, now a full proof, in induction, on ``p_inv_order`` for
the wake fault and on ``p_inv_look`` for the fault that ignores victim
holds. Both ``trk_holder`` runs end in an error, not a pass, as above.

The assertions on tracker records were checked in the same way in
simulation. Each fault below was planted in a copy of the RTL in the build
folder, and the ``trk`` suite was run on the copy through the test runner.
The table names the assertion that failed first and the test in which it
did.

.. list-table:: Planted faults in simulation
   :header-rows: 1
   :widths: 46 24 30

   * - Fault
     - Failed assertion
     - Test
   * - The fast release takes its partition from the neighboring tracker
       (``trk_fast_fields`` reads ``trk_part`` of entry ``N ^ 1``)
     - ``a_release_part``, then ``a_count_held`` and ``a_count_floor``
     - ``test_quota_refusals``. The tests that keep every hart in partition
       0 pass, because both trackers have the same partition
   * - The release arbiter takes its set from the next tracker's line
       (``u_rel_issue`` loaded with the set of entry ``N + 1``)
     - ``a_release_set``
     - ``test_random_mixed`` and every other test
   * - A partition count misses a release in a cycle with a take of the
       same partition (``count_down`` gated by ``!count_up``)
     - ``a_count_held``
     - ``test_random_mixed``, in its 24th cycle, before the
       testbench saw a wrong full flag

The ``quota`` suite, run on the same three copies, failed the same
assertions, the set fault only in ``test_stream_quota``.

Coverage
========

Line and branch coverage of the RTL is measured on Verilator, because the
simulator that runs ``make test`` counts neither. The same cocotb testbench
runs there with assertions on and the bound checkers in place, and each test
also exports the cover points of the test plan (see Cover points below).
You run it with ``make coverage``. It runs the chosen suites on Verilator,
merges their data with ``verilator_coverage``, and reports the lines and
branches of ``rtl/`` by unit for each shipped build, for each slice instance
and merged over everything, and every cover point with its hits.
``COVER_JOBS`` sets how many suites run at once (4 by default).

What is measured
----------------

Verilator places a line point on every block of procedural statements and a
branch point on each arm of every ``if``, ``case`` and ``?:``. A source line
is counted when it lies in the span of such a point, and it is covered when a
point whose span holds it was reached. Each branch point counts as one
branch. The unit is the folder under ``rtl/`` (``rtl/trk`` is apl_trk,
``rtl/common`` the shared pieces, ``rtl/top`` apl_llc and apl_slice).

The models are built and run with ``--coverage-per-instance``. Without it,
Verilator keeps one counter for all instances of a module with the same
parameters, so the two slices of a test could not be told apart. The cocotb
harness keeps the counters apart only when the model is also started with
that option, which the runner does. The report
sums the points of each scope below over its instances, so a line covered in
any instance of the scope counts for it.

.. list-table:: Scopes of the report
   :header-rows: 1
   :widths: 18 50 32

   * - Scope
     - Points summed
     - Name of a shortfall
   * - merged
     - Every suite, build and instance, the unit testbenches included
     - ``coverage/KIND/UNIT``
   * - ``default``, ``reduced``
     - The top-level suites of that build, every instance
     - ``coverage/KIND/BUILD/UNIT``
   * - ``slice0``, ``slice1``
     - The instance of apl_slice with that index and everything below it,
       in the top-level suites of both builds
     - ``coverage/KIND/SLICE/UNIT``
   * - ``units``
     - The unit testbenches alone. Reported, but not held to the target,
       because a unit testbench drives its unit alone and does not place it
       in a build
     - none

A slice is found as an instance of module apl_slice in the data, and it is
named by the last index in its path (``apl_tb_top.u_llc.g_slice[1].u_slice``
is ``slice1``), so a renamed instance or generate block still reports. The
report fails when it finds no slice, or when Verilator merged instances into a
record whose path has a ``*`` in place of part of a slice's path.

Note that only elaborated code has points. A generate branch that no chosen
suite elaborates, and a continuous assignment without ``?:``, is not counted
at all, neither as hit nor as missed. The reduced build therefore has fewer
lines than the default build, and units outside apl_slice (apl_regs and
apl_llc) are not in the slice scopes. The testbench, the harness and the
checkers in ``dv/`` are not measured.

The target is 90% of the lines and 90% of the branches, in all and for each
unit, in every judged scope, and at least one hit on every cover point.
``make coverage`` fails when a tool or a data file is missing, a data file
has a line it cannot parse, a suite crashes or a test fails, no suite of a
shipped build was run, a scope holds no point, an exclusion matches nothing,
or a figure or cover point misses its target. A shortfall listed in
``dv/known_failures.txt`` prints a ``known shortfall`` line instead of
failing. Its name is the one in the table above, with ``line`` or ``branch``
for KIND and ``all`` for the total of a scope
(``coverage/branch/reduced/trk``), or ``coverage/cover/`` followed by the
cover point's fields joined by ``/`` with spaces written as ``_``
(``coverage/cover/StashOffer/declined``).

Exclusions
----------

Lines are excluded in ``dv/cover/exclusions.txt``, one entry a line with a
path, the lines and a reason. The behavioral RAM models inside the RAM
wrappers are excluded, because synthesis replaces them with the macros. The
report gives the number of lines and branches that each entry removes, and
every exclusion applies to every scope.

Outputs
-------

.. list-table:: Coverage outputs in ``build/coverage``
   :header-rows: 1
   :widths: 34 66

   * - File
     - Contents
   * - ``merged.dat``
     - Verilator's data merged over the suites. ``verilator_coverage
       --annotate DIR merged.dat`` writes each source file with its counts
   * - ``default.dat``, ``reduced.dat``, ``units.dat``
     - The data of each build and of the unit testbenches, with a record per
       instance
   * - ``summary.tsv``
     - Every figure of the report, one line per scope, unit and kind
   * - ``uncovered.txt``
     - Every line and branch of ``rtl/`` that no suite reached
   * - ``uncovered_SCOPE.txt``
     - The same for one scope
   * - ``verilator/SUITE/``
     - Each suite's log, results, ``coverage.dat`` and cover point exports

FIFO RAM path
-------------

A FIFO over 4,096 bits keeps its entries in a RAM wrapper behind a two-entry
output stage. The design's only such FIFO is the DAT in buffer of
apl_ingress. In the coverage run of ``.ci/run`` on the present RTL its RAM was
written in slice 0 of the default build, after
``test_flush.test_walks_stashes_quotas`` had joined the flush suite, and never
in slice 1 or in the reduced build.

``test_evictions.test_dat_in_burst`` tries to fill that buffer. The mesh
parks the data flits bound for slice 0, then sends them at one a cycle, with
every latency at one cycle and no stalls. Each round releases 32 WriteData
flits of 16 WriteBacks, alone, with eight reads that hit or eight reads that
fill in the same slice, and with the slice's CompData parked in the mesh
until it holds no DAT out credit. Further rounds release 16 SnpRespData
flits of reads that snoop M lines, 30 SnpRespData flits of CleanInvalids
while 16 CleanShareds keep the writeback buffer full with their write
responses held, 32 WriteData flits of Stashes while the slice's snoops and
CompData are parked (default build only), and the snoop data of 15 dirty
victims of one-way misses together with the WriteData of 8 WriteBacks. The test logs the most DAT in flits that the slice had taken
without returning their credits, a count that also holds the flits whose
credits are on their way back. On the present RTL that count was 3 in
every round and in both builds, and the coverage run shows the RAM arms of
the buffer never taken in either slice. In every round the slice took the
DAT in flits as fast as the link brought them, one a cycle, so the buffer
never held more than two, and the burst test alone does not reach the RAM.

The unit testbench in ``dv/units/fifo``
(suite ``fifo``) builds apl_fifo with 60 entries of 72 bits (4,320 bits) and
binds its checker. Its reference is a queue of the pushed entries. Every pop
is compared with the head of the queue, and in every cycle the count must
equal the queue's length, the input must be ready exactly while fewer than 60
entries are held, and the output must be valid whenever the head was pushed
two or more cycles earlier and the entry ahead of it has left. The tests are
a fill to capacity and drain, three times over, and random pushes and pops
with backpressure on the seeds of ``dv/tests/cases/fifo.txt``, two of which
assert reset between clock edges while the RAM holds entries. The suite runs
in ``make test`` too.

Suites
------

``make coverage`` runs these suites, with four at once:

* on the default build ``evictions``, ``flush``, ``integrity``, ``errors``,
  ``atomics``, ``transitions``, ``quota``, ``reset``, ``counters``,
  ``registers`` and ``stray_answers``,
* on the reduced build ``evictions_reduced``, ``flush_reduced``,
  ``integrity_reduced``, ``errors_reduced``, ``atomics_reduced``,
  ``transitions_reduced``, ``counters_reduced`` and ``registers_reduced``,
* the unit suites ``mem``, ``tagpipe_noecc`` and ``fifo``.

``errors`` and ``errors_reduced`` run as four pieces each (see CI run, Split
suites), and the report merges their data.

The default-build suites other than ``errors``, with ``integrity_reduced``,
``mem`` and ``tagpipe_noecc``, reach the same merged lines, branches and cover
points as a run of 21 suites that also held ``stash``, ``races``, ``errors``,
``tagpipe``, ``trk`` and five reduced suites. With ``integrity_reduced``
alone, whose tests mostly need ECC and are skipped, the reduced build reached
86.0% of its lines and 81.0% of its branches, so the five other reduced suites
were added for its figures. ``errors`` was added because it is the suite that
makes AXI errors in slice 1, which brought the lines of apl_regs in that slice
from 84.2% to 92.1% on an earlier RTL state. ``errors_reduced`` was added because its
``test_err_count_saturation`` is the only test that takes the error count of
the reduced build to 0xFFFF. ``atomics`` and ``atomics_reduced`` were added
for the atomic unit and for the atomic cover points, which no other suite of
the list reaches. ``stray_answers`` was added because it is the only suite
that drops snoop answers on purpose, so it alone reaches two protocol errors
of one cycle in the error reporter and the log record of a dropped data
answer. The figures below were measured before these were added.

On later RTL the lines of apl_regs in slice 1 fell to 86.8%, because the
only data ECC error of the coverage run in slice 1 came from the random
traffic of ``test_integrity.test_single_bit_random``. On the earlier RTL the
beat damaged by its slice 1 data injection was read out for a memory write
and reported as a correctable error. The later RTL serves the same traffic
with different timing, and its slice 1 data injection is never reported.
``test_error_log`` and ``test_poison_table_full`` therefore run in each slice
now, so that slice 1 makes every record of its error reporter on purpose.

Suites of one build share one Verilator model. The model is compiled without
optimization, because at ``-O1`` the model of the whole block took about
three times as long to compile. To run other suites, give ``COVER_SUITES`` on
the command line.

The figures leave out the random traffic (``random``, ``random_reduced``),
the model-check cases (``model_cases``, ``model_cases_reduced``), the
measured targets (``perf``, ``isolation``, ``stash_grid``) and ``stash``,
``races``, ``tagpipe``, ``trk``, ``trk_noquota`` and the other reduced
suites. The random and model-check suites were tried in
``make coverage`` and stopped after 14 minutes of simulation, when
``random`` had finished 3 of its 8 tests and ``model_cases`` 6 of its 16.
Each would therefore take about half an hour on Verilator, which is the aim
for the whole CI run. That trial, like the runs below, was made on a
machine whose 8 cores were shared with other jobs (load average 20 to 38).
The runs below took three suites at once (``COVER_JOBS=3``), and the first
two used earlier suite lists.

.. list-table:: Cost of make coverage, with three suites at once
   :header-rows: 1
   :widths: 40 20 20 20

   * - Suites
     - Wall time
     - CPU time
     - Load average
   * - 11 suites, the default-build suites other than ``errors`` with
       ``integrity_reduced``, ``mem`` and ``tagpipe_noecc``
     - 1,236 s
     - 2,289 s
     - about 20
   * - The 17 suites of the list above other than ``errors``
     - 2,310 s
     - 3,209 s
     - 30 to 38
   * - The 18 suites of the list above, with the four models already built
     - 802 s
     - 1,934 s
     - about 20

The first two runs include the build of the models, which takes about ten
minutes for each top-level build on a loaded machine. With ``errors_reduced``
and the tests added for slice 1 and the DAT in buffer, a run with two suites
at once took 877 s with every model already built (load average about 11), of
which ``errors`` and ``errors_reduced`` took 241 s and 208 s.

Results
-------

The tables give the figures of ``make coverage`` over the suites above, after
the exclusions, from the ``make coverage`` run of ``.ci/run`` on the RTL before
far atomics, where every cover point was reached (73 of 73). On the present
RTL, ``make coverage`` gave 99.8% of lines (3,054 of 3,061) and 99.9% of
branches (1,135 of 1,136) merged and reached 115 of 115 cover points. In its
reduced build the branches of ``apl_regs`` (80.7%) and ``apl_trk`` (88.7%)
miss 90%, for the reasons that the README's known issues give. The tables
were not redone for that run.

.. list-table:: Line and branch coverage merged over every suite, make coverage
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Unit
     - Lines hit
     - Line coverage
     - Branches hit
     - Branch coverage
   * - common
     - 60 of 60
     - 100.0%
     - 42 of 42
     - 100.0%
   * - data
     - 218 of 218
     - 100.0%
     - 124 of 126
     - 98.4%
   * - evict
     - 177 of 179
     - 98.9%
     - 57 of 58
     - 98.3%
   * - home
     - 270 of 272
     - 99.3%
     - 51 of 52
     - 98.1%
   * - include
     - 3 of 3
     - 100.0%
     - 2 of 2
     - 100.0%
   * - ingress
     - 119 of 120
     - 99.2%
     - 36 of 36
     - 100.0%
   * - maint
     - 107 of 107
     - 100.0%
     - 30 of 30
     - 100.0%
   * - mem
     - 401 of 401
     - 100.0%
     - 168 of 168
     - 100.0%
   * - regs
     - 265 of 267
     - 99.3%
     - 80 of 80
     - 100.0%
   * - stash
     - 83 of 85
     - 97.6%
     - 22 of 22
     - 100.0%
   * - tagpipe
     - 269 of 269
     - 100.0%
     - 94 of 94
     - 100.0%
   * - top
     - 10 of 10
     - 100.0%
     - 8 of 8
     - 100.0%
   * - trk
     - 546 of 548
     - 99.6%
     - 184 of 186
     - 98.9%
   * - all
     - 2,528 of 2,539
     - 99.6%
     - 898 of 904
     - 99.3%

.. list-table:: Coverage of each scope, make coverage
   :header-rows: 1
   :widths: 16 21 21 42

   * - Scope
     - Line coverage
     - Branch coverage
     - Units below 90%
   * - merged
     - 99.6% (2,528 of 2,539)
     - 99.3% (898 of 904)
     - none
   * - default
     - 99.4% (2,523 of 2,539)
     - 98.9% (894 of 904)
     - none
   * - reduced
     - 96.6% (2,297 of 2,378)
     - 94.1% (804 of 854)
     - common branches 85.7%, regs branches 80.0%
   * - slice0
     - 99.6% (2,295 of 2,305)
     - 98.3% (822 of 836)
     - none
   * - slice1
     - 99.4% (2,292 of 2,305)
     - 98.0% (819 of 836)
     - common branches 85.0%
   * - units
     - 99.8% (964 of 966)
     - 99.7% (343 of 344)
     - not judged

Every shortfall of a scope is listed in ``dv/known_failures.txt`` with its
reason, as follows.

* The branches of the shared pieces miss the target in the reduced build and
  in slice 1. The design's only FIFO over 4,096 bits is the DAT in buffer of
  apl_ingress, and its RAM path is taken only in slice 0 of the default build
  (see FIFO RAM path above). Suite ``fifo`` takes that path too, and the
  merged figure meets the target. The default build and slice 0 stay listed
  until more runs show that the path is taken there every time.
* The branches of apl_regs miss the target in the reduced build. Error
  injection, fence clearing, the read-out of fenced ways and poisoned lines
  and the ECC error records are built there but need ECC to be reached, which
  accounts for 15 of the 16 missed branches. No reduced suite takes the last,
  in the clearing of a poisoned-line entry.

The lines and branches that no chosen suite reaches in the merged data of
that run are these, by unit:

* apl_evict: the start of an owned victim with no hart left to snoop,
* apl_ingress: the credit count of an inbound buffer when an entry leaves
  and no credit is sent in that cycle,
* apl_regs: the occupancy counter's underflow guard,
* apl_stash: the default arm of the offer states,
* apl_trk: a tracker whose start completes it at once without the direct
  completion.

Simulator differences
---------------------

Verilator has two states, so the testbench's checks for unknown outputs can
never fire there, and the RAM models give random data where they give X in
the other simulator. Verilator starts every port at a random value and
evaluates the first clock edge before a scheduled write from cocotb lands, so
the testbench drives ``rst_n`` low at once, before it starts the clock.
Verilator does not check the sequence operators ``or``, ``within`` and
``[->N]``, and the checkers use none of them.

Cover points
============

The cover points are the rows of the home transition tables and the outcomes
of the races and answers that the Appleby-LLC interface specification leaves
free or that depend on a hart's state. The reference model records every row
and outcome that it checks, and when a top-level test finishes, its rows and
outcomes are sampled into cocotb-coverage and exported to
``coverage_TEST.yml`` in the suite's run folder. A test that fails exports
nothing. ``make coverage`` adds the exports of every test of the chosen
suites, so a cover point's hits are the number of tests that reached it, and
it fails on a cover point that no test reached.

Home states are written as in the Home states section of the specification.
``R`` is the requester, and "with R" means that the requester is listed.

.. list-table:: Transition rows
   :header-rows: 1
   :widths: 30 40 30

   * - Request
     - Home state
     - Tests that hit it
   * - ReadShared
     - I
     - 30
   * - ReadShared
     - S{}
     - 10
   * - ReadShared
     - S{X}
     - 7
   * - ReadShared
     - E{B}
     - 20
   * - ReadShared
     - O{X}
     - 10
   * - ReadShared
     - M
     - 8
   * - ReadUnique
     - I
     - 28
   * - ReadUnique
     - S{}
     - 6
   * - ReadUnique
     - S{X}
     - 5
   * - ReadUnique
     - S{X} with R
     - 3
   * - ReadUnique
     - E{B}
     - 5
   * - ReadUnique
     - O{X}
     - 5
   * - ReadUnique
     - M
     - 5
   * - CleanUnique
     - S{X} with R
     - 5
   * - CleanUnique
     - O{X} with R
     - 5
   * - CleanUnique
     - O{X}
     - 2
   * - CleanUnique
     - E{B}
     - 4
   * - WriteBack
     - E{R}
     - 18
   * - EvictClean
     - E{R}
     - 16
   * - EvictClean
     - S{X} with R
     - 5
   * - EvictClean
     - O{X} with R
     - 5
   * - CleanShared
     - I
     - 5
   * - CleanShared
     - S{X}
     - 4
   * - CleanShared
     - E{B}
     - 8
   * - CleanShared
     - E{R}
     - 4
   * - CleanShared
     - O{X}
     - 12
   * - CleanShared
     - M
     - 6
   * - CleanInvalid
     - I
     - 6
   * - CleanInvalid
     - S{}
     - 2
   * - CleanInvalid
     - S{X}
     - 4
   * - CleanInvalid
     - E{B}
     - 4
   * - CleanInvalid
     - E{R}
     - 4
   * - CleanInvalid
     - O{X}
     - 4
   * - CleanInvalid
     - M
     - 4
   * - MakeInvalid
     - I
     - 7
   * - MakeInvalid
     - S{X}
     - 4
   * - MakeInvalid
     - E{B}
     - 5
   * - MakeInvalid
     - O{X}
     - 5
   * - MakeInvalid
     - M
     - 5
   * - Stash
     - I
     - 4
   * - Stash
     - S{X}
     - 2
   * - Stash
     - E{B}
     - 2
   * - Stash
     - O{X}
     - 2
   * - Stash
     - M
     - 2

.. list-table:: Outcomes
   :header-rows: 1
   :widths: 30 40 30

   * - Event
     - Outcome
     - Tests that hit it
   * - SnpSharedFwd
     - forwarded, owner keeps S
     - 20
   * - SnpSharedFwd
     - forwarded from the writeback buffer
     - 4
   * - SnpSharedFwd
     - owner had no copy
     - 4
   * - SnpUniqueFwd
     - forwarded
     - 5
   * - SnpUniqueFwd
     - owner had no copy
     - 4
   * - WriteBack
     - E{B}, stale
     - 4
   * - WriteBack
     - O{X}, stale
     - 4
   * - WriteBack
     - I, stale
     - 5
   * - EvictClean
     - E{B}, stale
     - 4
   * - CleanUnique
     - O{X}, as ReadUnique, hit
     - 2
   * - CleanUnique
     - E{B}, forward
     - 4
   * - eviction
     - S{X}
     - 4
   * - eviction
     - E{B}
     - 15
   * - eviction
     - O{X}
     - 6
   * - eviction
     - M
     - 8
   * - eviction
     - dirty data returned
     - 9
   * - CleanShared on E{B}
     - SnpRespData(S, dirty)
     - 8
   * - CleanShared on E{B}
     - SnpResp(S)
     - 5
   * - CleanShared on E{B}
     - SnpRespData(I, dirty)
     - 3
   * - CleanInvalid snoop
     - SnpRespData(I, dirty)
     - 4
   * - StashOffer
     - accepted
     - 3
   * - StashOffer
     - declined
     - 3
   * - MaskUpdate
     - applied
     - 21
   * - MaskUpdate
     - zero
     - 4
   * - RetryAck
     - ReadShared
     - 4
   * - RetryAck
     - MaskUpdate
     - 2
   * - CreditGrant
     - (any)
     - 4
   * - CompData
     - read error
     - 6
   * - axi
     - write error
     - 2

CI run
======

``.ci/run`` runs ``make -k -j N lint test elab mutants formal coverage``, where
N is the number of cores that ``nproc`` reports (a ``taskset`` mask lowers
it). Make's jobserver then holds N job slots for the whole run. Each make
recipe takes one, and the test, coverage, proof and mutant runners take one
more from the jobserver for every suite, model build, proof or mutant test
that they start beside their first, and give it back when that job ends. The
Verilator compile and sby, which start jobs of their own side by side, get
the same jobserver, so the run never has more than N jobs at once. Note that
the simulator starts a thread for each core and at times uses more than one,
although it counts as one job. When you
start a runner by hand, it makes a jobserver of its own with a slot for each
core (or for each of its ``-j``, where that is more), and ``-j`` still sets how
many suites, proofs or tests it runs at once.

Split suites
------------

The longest suites run as pieces, so that they share the job slots side by
side and no single simulation holds the run for long. A piece is a suite of
its own, named after its suite with a number, that runs the same test module
with a filter on the test and case names. ``SPLITS`` in ``dv/run_tests.py``
names the tests of each piece, and the last piece of a suite runs every test
that the others do not name, so a case added to a case file runs without a
change to the runner. The reduced build is split in the same way, with
``_reduced`` before the number (``random_reduced_1``).

.. list-table:: Pieces of the split suites
   :header-rows: 1
   :widths: 28 18 54

   * - Suite
     - Piece
     - Tests
   * - ``random``, ``random_reduced``
     - 1
     - cases ``mixed_j``, ``mixed_f``, ``mixed_c``, ``mixed_d``, ``mixed_a``
   * -
     - 2
     - cases ``mixed_k``, ``mixed_l``, ``quota_b``, ``mixed_b``
   * -
     - 3
     - the other cases and ``test_random_placement``
   * - ``random_faults``, ``random_faults_reduced``
     - 1
     - cases ``fault_a``, ``fault_b``
   * -
     - 2
     - the other cases
   * - ``errors``, ``errors_reduced``
     - 1
     - ``test_poison_clear_during_read`` with ``cause=write``
   * -
     - 2
     - ``test_poison_clear_during_read`` with ``cause=data``
   * -
     - 3
     - ``test_err_count_saturation``
   * -
     - 4
     - the other tests

A suite's name stands for all of its pieces wherever you give it: to the
runner, in ``LONG_SUITES`` of the Makefile and in ``COVER_SUITES`` of
``make coverage``, whose report merges the data of the pieces as it merges
suites. A test keeps its suite's name in the runner's results and in
``dv/known_failures.txt`` (``random/test_random.test_random/case=mixed_j``),
so the list does not depend on the split. The runner's ``--filter`` applies
within each piece, and a piece that it leaves without a test does not fail.
Note that a random case now runs after fewer cases in its simulation than
before, and its outcome can depend on the cases before it, so a case moved
to another piece must be run again there.

Each new random piece was run once after the split, on the RTL that takes a
line out of the poisoned-line table after a good write, with
``dv/run_tests.py --build build/split SUITE -j 3`` for the random suites and
``-j 2`` for the fault suites. The 8-core machine was shared with other jobs
(load average 25 to 34), so the wall times are about three times the
processor times.

.. list-table:: Runs of the random pieces after the split
   :header-rows: 1
   :widths: 30 34 18 18

   * - Piece
     - Result
     - Wall time
     - Processor time
   * - ``random_1``
     - 5 passed
     - 655 s
     - 218 s
   * - ``random_2``
     - 4 passed
     - 710 s
     - 240 s
   * - ``random_3``
     - 9 passed
     - 952 s
     - 354 s
   * - ``random_reduced_1``
     - 5 passed
     - 325 s
     - 162 s
   * - ``random_reduced_2``
     - 4 passed
     - 345 s
     - 170 s
   * - ``random_reduced_3``
     - 9 passed
     - 401 s
     - 201 s
   * - ``random_faults_1``
     - ``fault_a`` passed, ``fault_b`` failed
     - 69 s
     - 32 s
   * - ``random_faults_2``
     - 2 passed
     - 107 s
     - 50 s
   * - ``random_faults_reduced_1``
     - ``fault_a`` passed, ``fault_b`` failed
     - 37 s
     - 18 s
   * - ``random_faults_reduced_2``
     - 2 passed
     - 61 s
     - 33 s

``fault_b`` (seed 7102) failed in both builds on a read without err of a line
that the reference model still held in the poisoned-line table after a later
write of the line had been answered OKAY (see the README's known issues). The
same two cases passed together on the RTL before that change, with
``dv/run_tests.py random_faults --filter "fault_a|fault_b"``. ``.ci/run`` was
not run after the split, so its wall time on a quiet machine is not measured.

The pieces of ``errors`` and ``errors_reduced`` were run once on Verilator
with coverage, one at a time, with ``dv/run_tests.py --build build/coverage
--verilator -j 1 errors`` and the same for ``errors_reduced``, and
``dv/cover/report.py`` merged the data of the eight pieces. All 22 tests
passed and 2 were skipped on the reduced build. The simulation of each piece
of ``errors`` took 304 to 325 s (242 to 293 s of processor time), and each
piece of ``errors_reduced`` that ran a test took 200 to 347 s, beside the
builds of the two models. The report of that run missed many figures, because only
these suites ran, and ``make coverage`` with its full list was not run.

Limits
------

Every limit counts the processor time (user and system) of the job's whole
process tree, which the runner reads from ``/proc`` every second. Other jobs
on the machine stretch the wall time of a job but change its processor time
little, so a job fails on its limit only when it does not finish. A job past
its limit is stopped and fails with a line that gives the processor time it
used. A job is also stopped when its wall time passes five times its limit,
which ends a job that waits without using the processor.

The limits were wall-clock limits before. In a CI run on the 8-core machine
with a load average of 16 to 18, ``trk_victim`` ran past its 540 seconds and
``random`` past its 1,200 seconds with no results file, although both had
passed in the run before. Every limit therefore moved to processor time, with
the values below. The measured times were taken on two cores under load
averages of 25 to 60. Processor time is not quite free of load either (the
same suite took 86 s in one run and 139 s in another), so every limit is at
least about four times the time measured.

.. list-table:: Limits of processor time
   :header-rows: 1
   :widths: 34 22 22 22

   * - Job
     - Limit
     - Measured
     - Wall-clock limit before
   * - ``trk_holder``
     - 500 s
     - 115 s
     - 1,500 s
   * - ``trk_victim``
     - 600 s
     - 136 s
     - 540 s
   * - ``trk_holder_cover``, ``trk_victim_cover``, ``home_snoop``,
       ``tagpipe_mask``, ``tagpipe_mask_ecc``
     - 300 s each
     - 54, 51, 26, 16 and 30 s
     - 300 s each
   * - A top-level suite
     - 3,600 s
     - 951 s for ``random``, 322 s for ``errors``, 306 s for ``flush``,
       166 s for ``model_cases``
     - 1,200 s
   * - ``fifo``
     - 600 s
     - 15 s
     - 600 s
   * - ``tagpipe``, ``tagpipe_noecc``
     - 1,800 s each
     - 78 and 40 s
     - 1,800 s each
   * - ``trk``, ``trk_noquota``
     - 3,600 s each
     - 139 and 138 s
     - 3,600 s each
   * - Verilator build of one model, first the verilation and then the compile
     - 3,600 s each
     - 94 s and 342 s for the default build
     - the suite's limit
   * - A suite on Verilator in ``make coverage``
     - the suite's limit
     - 41 s for ``registers``
     - the suite's limit
   * - A mutant's test
     - five times the test's time on the unchanged RTL, plus 60 s
     - 5 to 73 s on the unchanged RTL
     - the same in wall time

The limits of ``trk_holder`` and ``trk_victim`` were set again, from the
``make formal`` run given under Formal, when the proofs took their present
sizes with eviction trackers.

Within a top-level test, the testbench's cycle watchdog fails the test when it
runs past its cycle limit (200,000 cycles, 400,000 in the scenario tests) or
when no transaction completes for 10,000 cycles while requests are
outstanding. The tracker, tag pipeline and memory port benches have cycle
limits of their own, and the FIFO bench has none. Compiles, elaboration,
Python work between clock edges and a simulator that stops advancing time lie
outside these, and the limit of processor time covers them.

A mutant whose test fails on a cycle watchdog is killed, because the watchdog
is a check of the testbench. A mutant stopped at its limit of processor time
or at the wall-clock back-stop is a time-out, which is never killed and fails
``make mutants``.

Machines with few cores
-----------------------

On a machine where ``nproc`` reports fewer than four cores, ``make test``
leaves out the nine longest suites, and ``make test-long`` runs them:
``random``, ``random_reduced``, ``random_faults``, ``random_faults_reduced``,
``model_cases``, ``model_cases_reduced``, ``perf``, ``isolation`` and
``stash_grid``. ``random`` alone took 951 s of processor time and
``model_cases`` 166 s, and a two-core run with every suite had done 7 of its
37 suites and 26 of the 30 mutants after 28 minutes, a rate at which it would
have run well past the two hours that CI allows. On four cores or more, ``make
test`` runs every suite, and the figures in the README's Results come from
that run. The lint, synthesis lint, mutation, proof and coverage targets run
in full on every machine.

The run below was held to two cores while other jobs kept the load average of
the 8-core machine between 2 and 70, so its jobs got about 1.4 of the two
cores on average. A two-core machine of its own would give the same processor
time in about 75 minutes, which is within the two hours of CI but not within
the aim of half an hour. The run on all eight cores was not made.

.. list-table:: Run times of .ci/run on a clean clone with an empty HOME
   :header-rows: 1
   :widths: 22 26 26 26

   * - Cores
     - Wall time
     - Processor time
     - Load average of the machine
   * - 2 (``taskset -c 0,1``)
     - 6,276 s (all six targets passed)
     - about 8,700 s
     - 2 to 70
