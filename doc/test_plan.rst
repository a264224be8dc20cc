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

The reference model keeps, for every resident line, the ways that the masks of
the fills and stashes that placed it allow. A stash takes the target's mask,
or any mask that the target has asked for in a MaskUpdate still in flight when
the Stash arrives. When a victim's back-invalidation names the tracker of a
fill or stash in the victim's set, the victim must lie in a way of that
request's mask. A fill or stash that puts a line outside its mask therefore
shows when a later request with a disjoint mask evicts the line. Victims
without holders (M{} and S{}) name no tracker at the ports and are not checked.

``test_random.test_random_placement`` runs random traffic with many stashes on
4 sets of each slice, with the harts' masks drawn from two-way and four-way
masks that are mostly disjoint. Its seed is in ``dv/tests/cases/placement.txt``.
It fails if fewer than 10 victims could be matched to the request that evicted
them, which guards only against a run in which the check never applied. The
reduced build has no stash, so there the test checks fills alone.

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

.. list-table:: Grid result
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

Formal
======

Three properties that random simulation reaches only rarely are proven with
SymbiYosys on the unit that owns each of them. A harness in ``dv/formal/``
instantiates the unit, drives its inputs as freely as its interface allows,
and states the property as immediate assertions, because the proof flow reads
only immediate assertions and single-expression ``assert property``. The same
properties are concurrent assertions in the bound checkers, so every ``make
test`` run checks them in simulation as well.

You run every proof with ``make formal``. It runs the proofs at once,
prints each one's result and wall time, and fails when a proof fails, ends
undecided, or runs past its limit (540 seconds for ``trk_holder`` and 300 for
the others). Each proof writes its log and, on a failure, its trace under
``build/formal/NAME/``. To run one proof, or to run against a copy of the
RTL, call ``dv/formal/run`` with the proof's name and ``--rtl DIR``.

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
       the same request line, and no holding tracker's request line is
       another tracker's victim line
     - 8 trackers with at most 4 in use, 4 harts, 2 slices, 4 sets, 16 line
       addresses
     - Bounded, 20 cycles from reset (SAT-based BMC)
   * - ``home_snoop`` (``apl_home``)
     - Every snoop goes out once, to a target of its job. A job completes
       exactly once, and only after every target has answered. An answer
       with no snoop waiting for it is reported as a protocol error in the
       next cycle, is never counted, and nothing else is reported
     - 2 trackers, 2 harts
     - Full proof (PDR)
   * - ``tagpipe_mask`` (``apl_tagpipe``)
     - A request's row write never gives a way outside its mask a new line,
       and a start that allocates names a way inside the mask
     - 2 slices, 8 sets of 16 ways, 16 tags, 4 harts, ECC off
     - Full proof (k-induction, depth 10)
   * - ``tagpipe_mask_ecc`` (``apl_tagpipe``)
     - As ``tagpipe_mask``
     - As ``tagpipe_mask``, ECC on
     - Full proof (k-induction, depth 10)

.. list-table:: Run times of ``make formal`` on 8 cores shared with other jobs
   :header-rows: 1
   :widths: 40 60

   * - Proof
     - Wall time
   * - ``trk_holder``
     - 69 s
   * - ``trk_holder_cover``
     - 62 s
   * - ``home_snoop``
     - 44 s
   * - ``tagpipe_mask``
     - 19 s
   * - ``tagpipe_mask_ecc``
     - 36 s
   * - ``make formal``, all at once
     - 70 s

The sizes are set in a copy of the configuration that ``dv/formal/run``
writes into the build folder, so the RTL is proven as it is. The tracker
harness keeps eight trackers because the tracker issue arbiters take groups
of eight. Four trackers in use is enough for two requests on one line and a
third request whose victim is that line. With all eight trackers in use,
the bounded check did not reach 20 cycles within its limit, and PDR had not
closed after ten minutes.

The tracker proof does not close by induction or by PDR within the budget,
so it is a bounded check. A second run of the same harness
(``trk_holder_cover``) fails unless two cover points are reached within the
same 20 cycles: a start that waits behind a holder of its line (first reached
at cycle 12) and a re-entry that starts active and holds its line (cycle 15).
Longer sequences, such as several waits on one line in a row, are left to
simulation, where ``a_one_holder`` runs in every test.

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
       victim, hit, allocation and way are free
     - The CompAck and victim waits already let a tracker hold its line for
       any number of cycles
   * - An active start's victim is in the request's set, is another line,
       is not the line of a holding tracker and is not another tracker's
       victim
     - The directory holds a line in one way, a holding tracker's line is
       either not resident or in a busy way, and a victim's way already holds
       the new line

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
   * - SnpResp and SnpRespData are free: any tracker, hart and cycle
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

Planted faults
--------------

Each proof was run once against a copy of the RTL with one planted fault,
and each failed with a trace.

.. list-table:: Planted faults
   :header-rows: 1
   :widths: 24 46 30

   * - Proof
     - Fault
     - Failed assertion
   * - ``trk_holder``
     - The CAM ignores victim holds (``cm_hit_d`` without ``cm_match_vic``)
     - ``p_one_holder``
   * - ``home_snoop``
     - A collection row completes without waiting for its answers
       (``hm_ready`` without ``hm_zero_q``)
     - ``p_done_answered``
   * - ``tagpipe_mask``
     - The victim candidates ignore the mask (``tp_cand`` without
       ``tp_mask_s3_i``)
     - ``p_row_in_mask`` and ``p_fill_way_in_mask``

The tag pipeline fault was also run in simulation, where ``a_row_in_mask``
and ``a_fill_in_mask`` failed in the tag pipeline unit test, together with
the older ``a_victim_in_mask``.
