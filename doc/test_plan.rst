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
