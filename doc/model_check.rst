============
Model checks
============

Two Murphi models check the coherence protocol and the tag pipeline of one
slice. ``model/protocol.m`` contains the messages between three harts and the
slice. ``model/pipeline.m`` contains the tag pipeline with its directory
write queue, the tracker line CAM with request and eviction trackers, the line
chains and the writeback buffer entry count, cycle by cycle. Both are checked with rumur, an explicit-state
model checker, which explores every reachable state of the model and stops at
the first state that breaks a property.

Running the checks
==================

``make model`` runs ``model/run``. It is not part of CI. You need rumur (the
Debian package ``rumur``) and a C compiler. For every check the script writes
a configured copy of the model and generates and compiles its verifier with
``-O2 -mcx16``, all checks in parallel. It then runs the verifiers one after
the other, each on every core. It prints one line per step and one result
line per check, and it exits non-zero when rumur or the compiler fails, when a
check finds an error, a failed property or a deadlock, when a log holds no
verdict, or when a model runs past its time limit.

.. list-table:: Settings of ``model/run``
   :header-rows: 1
   :widths: 30 20 50

   * - Variable
     - Default
     - Meaning
   * - ``MODEL_BUILD_DIR``
     - ``build/model``
     - Folder for the configured models, the verifiers and their logs
   * - ``MODEL_TIME_LIMIT``
     - 300
     - Seconds allowed for each model, counting the parallel build of all
       verifiers and the model's own checks

A failing check leaves its counterexample trace in ``<name>.log`` in the build
folder. The trace lists every rule fired from the start state and the state
variables that each one changed.

Protocol model
==============

Contents
--------

The harts are MESI caches. Each hart holds a state and a data value per line,
keeps a dirty line in its writeback buffer from its WriteBack until DataPull
or Comp, may turn E into M silently and reports every clean eviction. A hart
answers every snoop from its state at the time, forwards from its writeback
buffer, and may accept or decline a StashOffer when it has no transaction on
the line.

The slice has one set of one way, so the two lines evict each other. Its
directory entry holds the home state (S, E, O or M), the sharer vector and the
slice's data value. Trackers hold a line from allocation to their last step
and hold a victim line until its back-invalidation answers are in. A request
whose line is held, as request line or as victim, takes a tracker and waits in
a chain in decode order, so WriteBack and EvictClean are judged only when no
tracker holds the line.

The slice has ``TRACKER_COUNT`` request trackers and ``EVICT_TRACKER_COUNT``
eviction trackers, which share the line chains. WriteBack and EvictClean take
an eviction tracker at decode and wait at the head of the request buffer only
while none is free. They are never refused, the partition count leaves them
out, and a hart may send them while it owes a granted resend. Every other
request takes a request tracker. A refusal needs no free tracker. A miss whose way is held waits for the next release.
The row is written at decision time with the planned outcome and is changed
again only when the outcome changes (a forward that found no copy, a stash
offer's answer). Every read type ends with CompAck.

The model contains ReadShared, ReadUnique, CleanUnique (served as ReadUnique
when the hart is no longer listed), WriteBack with DataPull, EvictClean,
SnpSharedFwd and SnpUniqueFwd with the forwarded flag and the fallback when
the owner has no copy, the deposit into O, SnpInvalid on eviction,
CleanShared with SnpClean, CleanInvalid, MakeInvalid with SnpMakeInvalid,
Stash with its DataPull, StashOffer, StashAccept and StashDecline, and
RetryAck with CreditGrant, the owed count, the reserved tracker of each grant,
the limit on reserved grants and the hold rule of the hart.

REQ from one hart to the slice is kept in order by a single request buffer at
the slice, which any interleaving of harts may fill. Every other message sits
in its own slot and is taken in any order. A message that its receiver does
not expect stops the check. Memory writes of victims and cleans take effect at
once.

Each line carries a write counter modulo ``VALUE_COUNT`` and a ghost copy of
the latest value. A hart in E or M may write at any time. A Stash writes a new
value when its data and every invalidation answer are in. A MakeInvalid sets
the latest value to memory's once every holder has answered.

Properties
----------

* One writer or many readers per line.
* Every private copy holds the latest write, and every CompData carries it.
* Every private copy is listed in the slice. Its sharer bit is set in the
  directory, or the tracker holding the line has a snoop to that hart
  outstanding.
* A hart in E holds what memory holds.
* The slice never drops the latest write. While no tracker holds a line, the
  latest value is in memory (line not resident), in the slice (S, O or M, and
  in memory too for S), or with the E owner (in its copy or its writeback
  buffer).
* No two trackers hold one line, the partition count matches the request
  trackers, and the directory entry is well formed.
* Every busy tracker holds a request of its own class, and an active eviction
  tracker has no snoop, victim or CompAck outstanding.
* No deadlock. A rule can stop new requests at any time. After that the harts
  only answer, acknowledge and resend, and every started transaction must
  finish. A state in which nothing can move before that is a deadlock.

Configurations
--------------

The full model does not finish in five minutes, so ``model/run`` checks it in
five configurations. All use two request trackers, one eviction tracker and
values modulo 2, and all but the evictions check use three harts. The
transaction limit counts the requests outstanding over all harts.

.. list-table:: Protocol configurations
   :header-rows: 1
   :widths: 14 8 18 40 20

   * - Check
     - Lines
     - Transactions
     - Requests
     - States
   * - core
     - 2
     - 2, one per hart
     - reads, CleanUnique, WriteBack, EvictClean
     - 9,557,642
   * - stash
     - 2
     - 2, one per hart
     - reads, WriteBack, EvictClean, Stash
     - not run
   * - operations
     - 1
     - 3
     - every request type
     - 4,601,876
   * - retry
     - 1
     - 3
     - reads, CleanUnique, WriteBack, EvictClean, with a quota of one
       tracker that software may raise to two
     - 400,388
   * - evictions
     - 2
     - 3, and an EvictClean or WriteBack beside a hart's other request
     - reads, WriteBack, EvictClean, with a quota of one tracker, two
       harts
     - 2,743,449

Left out
--------

* MaskUpdate and way masks, because they do not change coherence. The order
  of a hart's resends therefore does not matter here, and a hart may resend
  any refused request.
* REQ credits. The request buffer holds every request that the harts can
  have outstanding.
* The writeback buffer, the pending-write table and AXI. Memory writes take
  effect at once.
* Errors (ECC, AXI, fences, poison) and walks.
* Requests from one slice only. Partitions are one partition with one quota.
  A request at the head of the buffer is then refused whenever grants hold
  the quota, so the hang that the limit on grant reservations prevents, which
  needs a second partition below its quota, cannot occur here (see
  Counterexamples).
* A Stash is sent only by a hart holding the line in M, and never to itself.
* Combinations cut by the configurations above. No check has maintenance or
  CleanUnique together with two lines, and the retry and operations checks
  have one line. A hart has at most one request outstanding, except that in
  the evictions check it may send one EvictClean or WriteBack beside another
  request, for example a refused one. The hold rule after a refusal is
  therefore exercised only for evictions, and the order of a hart's other
  requests is not. With two requests of any kind per hart the stash check ran
  past five minutes on a busy machine, and the evictions check ran for 12
  minutes (past 2.4 million states) without a verdict.
* Tracker indices. Trackers are symmetric identities in the model, so the
  index ranges of the two classes in flits (0 to 47 and 48 to 63) are left to
  the reference model.

Pipeline model
==============

Contents
--------

The model steps the slice one clock cycle at a time. In each cycle one new
request may be offered and one tracker event may occur. The event is a
tracker finishing (its CompAck or last answer arrives), a tracker's victim
being done, or a writeback buffer entry being freed.

* S0 picks the operation for S1: a woken tracker first, then the new request
  (which takes a free tracker of its class as its reservation). A request is
  offered only while a tracker of its class is free.
* S1 holds an operation while an older one on the same set is in S2, S3 or
  S4, using the stage contents at the start of the cycle. When it leaves S1 it
  reads the directory row and looks up the trackers, recording the last
  tracker on its line's chain and which lines of the set are held.
* The directory is one single-port bank for both sets. S4 puts every written
  row into the write queue, and the queue writes its oldest row in every cycle
  in which S1 does not read the bank. S4 stalls while the queue is full.
* S3 takes the newest queued row of its set in place of the row read at S1
  (the bypass of registered rows) and checks the writeback buffer entry count.
  With the first fix below, the read at S1 takes the newest queued row too.
* S4 decides: chain behind the recorded tracker, complete a clean or stale
  eviction in the pipeline and return the reservation, start a WriteBack of a
  resident line active until its data is written (a finish event), serve a
  hit, fill an invalid way, wait for an entry, wait for a way, or evict the
  lowest allowed way whose line no tracker holds and install the line.
* A release of a line wakes the next tracker on its chain and every tracker
  waiting for a way of that set. A freed entry wakes every tracker waiting for
  an entry.

Sizes are two sets of two ways, three lines per set, two request trackers,
one eviction tracker, one write queue entry and one writeback buffer entry.
Requests to the second set may fill only way 0, as with a one-way mask, so
evictions happen in both sets. EvictClean and WriteBack are requested only in
the first set, and reads in both. The lines of a set are symmetric, which rumur
uses to cut the states.

A second check (``evictions``) has two lines per set and requests EvictClean
and WriteBack in both sets. In the second set a WriteBack then holds the only
allowed way while a miss of the other line waits for it, and reads and
evictions of one line chain behind each other.

The constants ``FIX_READ_BYPASS``, ``FIX_RELEASE_RACE`` and
``FIX_ENTRY_CHECK`` switch the three fixes below. Set one to ``false`` to get
the counterexample back.

Properties
----------

* No two trackers hold one line as the head of its chain.
* A busy way is never chosen as victim (checked at the eviction against the
  live trackers).
* The row used at S3 is the latest row written for its set.
* A writeback buffer entry is never claimed twice, and the counts add up.
* Every waiting tracker will be woken. A chained tracker has exactly one live
  predecessor on its line, a tracker waiting for a way has every allowed way
  of its set held by a tracker, and a tracker waiting for an entry has none
  free.
* An active tracker's line is resident.
* An eviction tracker never chooses a victim or waits for a way or an entry,
  and every busy tracker holds a request of its own class.
* No deadlock.

The property on waiting trackers is the check that every started request
completes. Every reason to wait has a tracker or an entry whose release will
end it, a woken tracker re-enters with priority, and an active tracker ends
with its finish event.

Left out
--------

* Hit and miss data, the home transition and snoops. A tracker's work is one
  finish event, and its victim's work one victim-done event.
* Directory update passes of trackers. ``UPDATES`` switches them on. That
  setting is not part of ``make model`` and was not run at the final sizes.
* RRIP. The victim is the lowest allowed way that is not busy.
* Walk operations, errors and fences, masks other than the one-way mask of
  the second set, and quotas.
* Writeback buffer addresses. The forwarding cases of the buffer (a stale
  entry matching a line, an entry reused while it is a fill source) are left
  to directed tests.
* More than one tracker event per cycle, and evictions in the second set in
  the default check.
* A third request tracker. Release 1.0 checked three trackers shared by reads
  and clean evictions. With three request trackers beside the eviction
  tracker the check ran for 10 minutes on the loaded machine (past 1.1
  million states) without a verdict, so the default check has two.
* The owner test of a WriteBack. A WriteBack of a resident line always pulls
  its data and holds the line until its finish event, and one of a missing
  line completes at S4. A stale WriteBack of a resident line acts as an
  EvictClean, which the model offers on its own.
* The order of the request buffer. A request is offered whenever a tracker of
  its class is free, so an eviction can enter while every request tracker is
  busy even where a read at the head of the buffer would hold it back. This
  allows more orders than the slice has, not fewer. The protocol model keeps
  the buffer's order.
* The cycles between a release at S4 and the Comp. A request completed at S4
  returns its tracker, of either class, in the step of its decision, as the
  specification requires, so no state has the Comp still to leave.

Results
=======

Each check below was run on its own, from the configured copy that
``model/run`` writes and with the same rumur (2025.02.02) and compiler flags
(``-O2 -mcx16``), one to four verifiers at a time. The machine was shared with
other jobs at load averages between 30 and 70 on its 8 cores, so a verifier got
well under one core and building one took 1 to 10 minutes. The check times are
therefore many times those of a quiet machine, and ``make model`` as a whole,
which stops each model at five minutes, was not run.

.. list-table:: Checks of the tracker classes
   :header-rows: 1
   :widths: 26 20 16 38

   * - Check
     - States
     - Check time
     - Result
   * - protocol, core
     - 9,557,642
     - 2,520 s
     - passed
   * - protocol, stash
     - not run
     - none
     - not run on this change
   * - protocol, operations
     - 4,601,876
     - 1,847 s
     - passed
   * - protocol, retry
     - 400,388
     - 89 s
     - passed
   * - protocol, evictions
     - 2,743,449
     - 935 s
     - passed
   * - pipeline, default
     - 1,308,381
     - 568 s
     - passed
   * - pipeline, evictions
     - 621,087
     - 351 s
     - passed

The eviction tracker makes the core check three and a half times as large as
in release 1.0 (2,723,588 states), and the operations check five times. At
the rates of the release 1.0 run, the protocol checks that were run would take
about nine minutes in all on a quiet machine, past the five-minute limit of
``make model``, before the stash check. The protocol model therefore still has
to be cut down (the operations check is the largest), which was not done. The
stash check was not started, because its verifier could not have been built
and run in the time left at that load.
Two larger settings were also stopped without a verdict and without an
error: the pipeline with three request trackers (10 minutes, past 1.1 million
states) and the evictions check with three harts (36 minutes, past 4 million
states). Rumur stops at the first error it finds, so every stopped check met
no fault in the states that it explored, but none of them is a proof.

With ``GRANT_LIMIT`` raised to 2, the retry check passed with 424,336 states
(see Counterexamples).

Decisions
=========

The models had to settle these rules, which the architecture leaves open.

#. The directory row of a request is written at its decision with the planned
   final state, before its snoops are answered. A hart being snooped may
   therefore hold the line while its sharer bit is clear. The slice knows of
   that copy through the tracker's outstanding snoop, and the inclusion
   property counts it so.
#. ReadUnique and CleanUnique of a line in S or O invalidate the other holders
   with SnpInvalid, and the grant is sent only after every answer is in.
#. WriteBack of a listed owner gets DataPull, then the slice writes the data
   and sends Comp.
#. SnpClean leaves a hart's copy in S, because a snoop answer has only I and
   S. A CleanShared of E{B} leaves S{B}, or S{} when B answers I.
#. The deposit of a SnpSharedFwd always carries data, also from a clean E
   owner, and the line becomes O.
#. A Stash writes its data when its WriteData and every SnpMakeInvalid answer
   are in, then sends Comp to the producer, then the StashOffer. The producer
   is snooped and pulled at once, so its snoop answer and its WriteData for
   the line can be in flight together.
#. MakeInvalid discards dirty data. Once every holder has answered, the
   line's value is memory's.
#. EvictClean and WriteBack take an eviction tracker at decode and wait at the
   head of the request buffer only while no eviction tracker is free. Quota
   never refuses them, the partition count leaves them out, and grants never
   reserve an eviction tracker.
#. A CreditGrant can overtake the RetryAck of the request it answers. The hart
   keeps the grant and resends when it learns of the refused request.
#. The S0 pick enters S1 in the next cycle, so the window between lookup and
   decision is S1 to S4.
#. The directory write queue writes a row only in a cycle in which its bank is
   not read, and S4 stalls while the queue is full.
#. A waiting tracker keeps its place. Later requests for its line chain
   behind it, and its line counts as busy. A tracker that holds a victim line
   has a second successor for requests of that line.
#. A miss that finds no free writeback buffer entry at S3 waits and is woken
   by every entry release, like a miss that finds no free way.
#. An eviction tracker is released in the step that decides an EvictClean or
   a stale WriteBack, or that writes a WriteBack's data, and its Comp is sent
   in the same step. The next request on the line can therefore be served
   while that Comp is still on its way to the hart.
#. A refusal needs no free tracker. The request at the head of the buffer is
   refused at its quota whatever the trackers hold, so the evictions behind it
   move on. Release 1.0's model waited for a free tracker before it refused.
#. A hart that owes a granted resend may send EvictClean and WriteBack for
   lines on which it has no transaction outstanding, and they are served
   before the resend when they reach the slice first.

Counterexamples
===============

Each counterexample is the case of a top-level test in
``dv/tests/test_model_cases.py``.

.. list-table:: Counterexamples and fixes
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Case
     - Fix
   * - ``test_mc_grant_reserve_all``
     - Hart 1 reads a line and holds a tracker. ReadUniques of harts 2 and 0
       are refused for quota. Hart 1 writes and evicts the line, so its
       WriteBack queues behind them. Hart 1's CompAck frees its tracker,
       software raises the quota to both trackers, and the slice grants
       harts 2 and 0, reserving both trackers. The WriteBack at the head of
       the request buffer waits for a tracker, and both resends wait behind
       it. The slice hangs.
     - At most one tracker less than all is reserved for grants whose resends
       have not been decoded (47 in a slice of 48).
   * - ``test_mc_stale_directory_row``
     - A read installs line A at S4, and the new row goes to the write
       queue. The next request of the same set leaves S1 in the following
       cycle and reads the old row from the bank. In the cycle after that no
       operation reads the bank, so the queue writes the row and drops it.
       At S3 the younger request finds nothing to bypass and uses the row
       without A, so it would miss on a resident line or choose a way
       wrongly.
     - The row read at S1 takes the newest queued row of its set in place of
       the bank's output. Every older row of the set is then in the bank or in
       the queue at the read, because of the S1 hold.
   * - ``test_mc_release_before_chain``
     - A tracker holds line X and waits only for a CompAck. A new read of X
       looks up the CAM at S1 and records that tracker as the last on X's
       chain. The CompAck frees the tracker before the read reaches S4, and
       the read is started waiting behind a free tracker, which never wakes
       it.
     - S4 compares the recorded tracker with every release since the lookup,
       that cycle included. If it was released, the new tracker is started
       holding its line and re-enters at S0.
   * - ``test_mc_release_before_set_wait``
     - In the set whose requests may fill only way 0, line Y1 sits in way 0
       and a tracker holds it. A read of Y2 looks up at S1 and sees the way
       busy. The tracker finishes before the read reaches S4, and the read is
       recorded as waiting for a way after the only release that could have
       woken it.
     - A miss that would wait for a way re-enters at S0 instead when a line
       of its set was released since its lookup, that cycle included.
   * - ``test_mc_entry_double_claim``
     - Both sets are full and one writeback buffer entry is free. A miss in
       set 1 reaches S4 and claims the entry for its victim in the same cycle
       in which a miss in set 0 checks the count at S3 and finds it free. The
       second miss claims the same entry at S4.
     - S3 takes the entry when the check passes, and S4 gives it back when
       the victim needs none or the miss waits. Giving it back counts as a
       release of an entry.
   * - ``test_mc_entry_freed_before_wait``
     - A miss finds no free entry at S3. The entry is freed in the next
       cycle, before the miss is recorded as waiting at S4, and no later
       release wakes it.
     - As for a way, a miss that would wait for an entry re-enters at S0
       when an entry was freed since its S3 check, that cycle included.

The tracker classes gave no counterexample in the checks that finished (see
Results), so no directed test was added for them. With ``GRANT_LIMIT`` set to
2, so that grants may reserve both request trackers, the retry check still
passes (424,336 states). With one partition a request at the head of the
buffer is refused at the quota rather than left waiting, and the hang that the
limit prevents needs a second partition whose count is below its quota.
``test_trackers.test_grant_limit_quotas_past_48`` covers that case at the
ports, and the counterexample of ``test_mc_grant_reserve_all`` above, whose
WriteBack now takes an eviction tracker, cannot arise in the model any more.

The protocol model also finds the faults of the first review when their fixes
are taken out (a forward from a writeback buffer answered as a clean
eviction, a dataless upgrade of a hart no longer listed, and a stale WriteBack
judged while its line is a victim). These runs are not part of
``make model``.
