============
Model checks
============

Two Murphi models check the coherence protocol and the tag pipeline of one
slice. ``model/protocol.m`` contains the messages between three harts and the
slice. ``model/pipeline.m`` contains the tag pipeline with its directory
write queue, the tracker line CAM with request and eviction trackers, the
line chains and the writeback buffer entry count, cycle by cycle. Both are
checked with rumur, an explicit-state model checker, which explores every
reachable state of the model and stops at the first state that breaks a
property.

Running the checks
==================

``make model`` runs ``model/run``. It is not part of CI. You need rumur (the
Debian package ``rumur``), a C compiler and ``/usr/bin/time`` (the Debian
package ``time``). For every check the script writes a configured copy of
the model, generates its verifier for two threads and compiles it with
``-O2 -mcx16``. A verifier whose configured copy, rumur version and thread
count are unchanged is kept from the last run. The script then runs two
checks at a time, each on two threads, the longest first, and prints one
result line per check with its states, wall time and processor time. You can
name checks on the command line (``model/run protocol_core``) to run only
those.

Each check has a limit of processor time, summed over its threads, so that
its verdict does not depend on what else the machine runs. The verifier is
stopped at its limit, and the check fails. The checks are cut to take about
five minutes on two threads of a quiet machine (600 seconds of processor
time), and their limit is twice that. A planted fault is a check of its own
that passes only when the verifier stops with a counterexample (see
`Counterexamples`_). The script exits non-zero when rumur or the compiler
fails, when a check finds an error, a failed property or a deadlock, when a
planted fault finds none, when a log holds no verdict, or when a check runs
past its limit.

.. list-table:: Settings of ``model/run``
   :header-rows: 1
   :widths: 30 20 50

   * - Variable
     - Default
     - Meaning
   * - ``MODEL_BUILD_DIR``
     - ``build/model``
     - Folder for the configured models, the verifiers and their logs
   * - ``MODEL_THREADS``
     - 2
     - Threads of each verifier
   * - ``MODEL_JOBS``
     - 2
     - Checks run at once, and verifiers built at once
   * - ``MODEL_CPU_LIMIT``
     - 1,200 for a check, 300 for a planted fault
     - Seconds of processor time allowed to every check of the run in place
       of its own limit

A failing check leaves its counterexample trace in ``<name>.log`` in the build
folder. The trace lists every rule fired from the start state and the state
variables that each one changed. The result line of each check is kept in
``<name>.result``.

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
request takes a request tracker, a Stash included. A refusal needs no free
tracker. A miss whose way is held waits for the next release. The row is
written at decision time with the planned outcome and is changed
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

With ``ATOMICS`` set, a hart may also send an Atomic for a line in any state
of its own copy. The slice sends DataPull when it decodes the Atomic, whether
the tracker then goes on or waits behind another transaction on the line, and
the hart sends its operand as WriteData at once. When the tracker holds the
line, the slice sends SnpInvalid to every listed hart, the requester included,
writes the dirty data of an E owner into the slice, fills a miss from memory
and writes M{} with no sharers. The requester keeps its copy until the
SnpInvalid reaches it, and it may write that copy meanwhile. Once every snoop
has been answered and the operand is in, the slice applies the atomic, sends
AtomicData with the old value and releases the tracker in the same step. No
CompAck follows.

Each line carries a write counter modulo ``VALUE_COUNT`` and a ghost copy of
the latest value. A hart in E or M may write at any time. A Stash writes a new
value when its data and every invalidation answer are in. An Atomic adds one
to the slice copy, so every write, Stash and Atomic of a line advances its
counter once. A MakeInvalid sets the latest value to memory's once every
holder has answered.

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
* Every Atomic updates the latest value. The slice copy that an Atomic reads,
  after its snoops and its deposit, holds the line's latest value, so no
  earlier write is lost under the Atomic.
* Every AtomicData carries the value that its Atomic replaced, which is the
  line's latest value at that point of the line's order, and it reaches a
  hart that holds no copy.
* No two trackers hold one line, the partition count matches the request
  trackers, and the directory entry is well formed.
* Every busy tracker holds a request of its own class, and an active eviction
  tracker has no snoop, victim or CompAck outstanding.
* No deadlock. A rule can stop new requests at any time. After that the harts
  only answer, acknowledge and resend, and every started transaction must
  finish. A state in which nothing can move before that is a deadlock.

With ``ATOMICS`` set, the check must also reach every race in the table
below at least once. Rumur counts a cover point that is never reached as an
error, so a configuration that cannot produce one of these races fails.

.. list-table:: Cover points of the atomics check
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - State reached
   * - Operand while waiting
     - The operand of an Atomic is in while its tracker still waits behind
       another transaction on the line
   * - Operand after the line
     - An Atomic's tracker holds the line with every snoop answered and waits
       only for its operand
   * - Requester's dirty data
     - The requester's SnpRespData with its dirty copy is on its way to the
       Atomic's tracker
   * - WriteBack crossing
     - Another hart's WriteBack of the line is outstanding while the Atomic's
       SnpInvalid to that hart is unanswered
   * - EvictClean crossing
     - The same for an EvictClean
   * - Behind a Stash
     - An Atomic waits behind an active Stash of its line
   * - Behind a read
     - An Atomic waits behind an active ReadShared of its line
   * - ReadUnique behind
     - A ReadUnique waits behind an active Atomic of its line
   * - CleanUnique behind
     - A CleanUnique waits behind an active Atomic of its line
   * - Behind a clean
     - An Atomic waits behind an active CleanShared, CleanInvalid or
       MakeInvalid of its line
   * - Clean behind
     - A CleanShared, CleanInvalid or MakeInvalid waits behind an active
       Atomic of its line
   * - Refused
     - An Atomic has been refused at its quota and waits for its grant

Configurations
--------------

The full model does not finish in five minutes, so ``model/run`` checks it in
six configurations. All use two request trackers, one eviction tracker and
values modulo 2. The core, stash and evictions checks have two harts and the
others three. The transaction limit counts the requests outstanding over all
harts. What each configuration leaves out is listed in `Cuts`_.

.. list-table:: Protocol configurations
   :header-rows: 1
   :widths: 14 8 8 22 48

   * - Check
     - Harts
     - Lines
     - Transactions
     - Requests
   * - core
     - 2
     - 2
     - 2, one per hart
     - reads, CleanUnique, WriteBack, EvictClean
   * - stash
     - 2
     - 2
     - 2, one per hart
     - reads, WriteBack, EvictClean, Stash
   * - operations
     - 3
     - 1
     - 3
     - every request type but Atomic
   * - retry
     - 3
     - 1
     - 3
     - reads, CleanUnique, WriteBack, EvictClean, with a quota of one
       tracker that software may raise to two
   * - evictions
     - 2
     - 2
     - 3, and an EvictClean or WriteBack beside a hart's other request
     - reads, WriteBack, EvictClean, with a quota of one tracker
   * - atomics
     - 3
     - 1
     - 2, one per hart
     - every request type, Atomic included, with a quota of one tracker that
       software may raise to two

Two harts and two transactions are the least at which an Atomic meets
another request. The atomics check has three harts, so that an Atomic can
invalidate two sharers and a Stash can offer its line to a hart that is
neither its producer nor the requester of the Atomic.

The constants ``FAULT_APPLY_BEFORE_DEPOSIT`` and ``FAULT_STALE_ANSWER``
plant two faults in the atomic path. Both are off by default. ``make model``
runs the atomics check once with each of them set, and each run must end in
its counterexample (see `Counterexamples`_).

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
* The operation, size and offset of an Atomic. Every Atomic adds one to its
  line's counter, and Atomics answered at decode (a reserved field, or
  ``AMO_EN`` at 0) are not sent.
* The error outcomes of an Atomic (ECC, an AXI read error, poison, a fenced
  set). On its one path in the model an Atomic's tracker waits for the
  operand, but the rule that it does so on every error path is not checked
  here.
* The beat read, the beat write and the bank's write slot. An Atomic is
  applied, answered and released in one step.
* Atomics on two lines. In the atomics check an Atomic misses only on the
  first fill of the line, never evicts a victim, and its line is never a
  victim while it waits. With two lines, two harts and a fixed quota of one
  tracker the check ran for 4 minutes (past 1.2 million states) without a
  verdict. With one line, three transactions and a quota of two trackers it
  passed with 2,795,464 states in 580 s, every cover point reached, which is
  past the five-minute limit, so ``make model`` uses two transactions. That
  run and the one with two lines had no CleanShared, CleanInvalid or
  MakeInvalid.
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
  tracker on its line's chain, a victim hold on its line and which lines of
  the set are busy. A line is busy while an active tracker holds it, as its
  line or as its victim. A waiting tracker makes no line busy.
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
  lowest allowed way whose line is not busy and install the line. A woken
  tracker whose line was evicted while it waited chains behind the victim hold
  instead.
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

With ``STASHES`` set, a request in the first set may also be a Stash whose
target has a one-way mask, given as the target's way. A Stash found in that
way is written in place. Otherwise it moves its line there, or fills it there
on a miss, and frees the line's old way in the same row write. It evicts the
line in that way when the line is not busy and waits for the way when it is.
A Stash takes a request tracker. The stash check sends requests to the first
set only (``REQUEST_SETS``), with two lines per set, two request trackers and
the eviction tracker, so EvictClean and WriteBack meet Stashes on one line,
and it must reach two cover points: a waiting tracker whose line is another
tracker's victim, and a Stash chained behind the victim hold of its line.
Without ``STASHES`` both cover points are met in every state.

With ``WRITE_WAITS`` set, trackers wait for pending writes of their lines. A
line has at most two pending writes in the model. A write is decided for a
line that no tracker holds, as an earlier eviction would decide it, and it
retires with its B response. A cycle carries either a decided or retired
write or the request offer and a tracker event. A read that fills a line, and
a clean, start a memory job at S4. The clean takes a request tracker, changes
no row and ends with its finish event once its job is done. The memory port
looks up one job per cycle, in the pending-write counts as they stand at the
start of the cycle. A job that finds no pending write is done (the read issues
its AR, the clean may complete). Otherwise it waits, and its comparator is
live from the next cycle. A retirement wakes every waiting job of its line,
and a woken job looks up again. The ``writes`` check sends requests to the
first set only, with two lines per set, and must reach a clean that waits
while two writes of its line are pending.

The constants ``FIX_READ_BYPASS``, ``FIX_RELEASE_RACE``, ``FIX_ENTRY_CHECK``,
``FIX_STASH_WAIT``, ``FIX_RETIRE_WINDOW`` and ``FIX_LOOK_AGAIN`` switch the six
fixes below. Set one to ``false`` to get the counterexample back.
``make model`` does so for each of them, in the default check for the first
three, in the stash check for ``FIX_STASH_WAIT`` and in the writes check for
the last two.
``FIX_STASH_WAIT`` shows its counterexample only with ``STASHES`` set, and the
last two only with ``WRITE_WAITS`` set.

Properties
----------

* No two trackers hold one line as the head of its chain, except a waiting
  head and the active tracker that holds the line as its victim.
* A busy way is never chosen as victim (checked at the eviction against the
  active trackers).
* The row used at S3 is the latest row written for its set.
* A writeback buffer entry is never claimed twice, and the counts add up.
* Every waiting tracker will be woken. A chained tracker has exactly one live
  predecessor on its line, a tracker waiting for a way has every allowed way
  of its set busy, and a tracker waiting for an entry has none free.
* An active tracker's line is resident.
* An eviction tracker never chooses a victim or waits for a way or an entry,
  and every busy tracker holds a request of its own class.
* A memory job that waits has a pending write of its line to wake it, and a
  job is done only while no write of its line is pending.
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
* Walk operations, errors and fences, and quotas. Masks are the one-way mask
  of the second set and the one-way target masks of Stashes.
* The write and the offer of a Stash. A Stash is a request with a target way,
  and its work is one finish event like a read's.
* Writeback buffer addresses. The forwarding cases of the buffer (a stale
  entry matching a line, an entry reused while it is a fill source) are left
  to directed tests.
* In the ``writes`` check, the results of writes, the writes that cleans make
  themselves, forwarding from the writeback buffer to a woken read, and more
  than two pending writes of a line. The AR and the fill of a read are one
  step, its job being done.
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

Cuts
====

Every check of ``make model`` is cut to finish in about five minutes on two
threads. The cut of each check, beyond what its model leaves out (see Left
out above), is given below. A case that a cut leaves out may still be in
another check.

.. list-table:: What each check leaves out
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Left out
   * - protocol, core
     - A third hart. With two harts no line has a sharer besides the
       requester and the owner, so a forward while another hart shares the
       line, and a ReadUnique or CleanUnique that invalidates two sharers,
       are not checked on two lines. The operations and atomics checks have
       them on one line. With three harts the check passed with 9,557,642
       states in an earlier run on three threads outside ``make model``,
       twice the states of the operations check, which takes about 320 s
       of processor time (see Results).
   * - protocol, stash
     - A third hart. A Stash is sent by the owner in M, so it always offers
       its line to the only other hart, which holds no copy, and no third
       hart reads or evicts the line around the Stash. The operations check
       has Stashes beside three harts on one line. With three harts an earlier
       run outside ``make model`` was stopped past 3,660,000 states without
       a verdict.
   * - protocol, operations
     - A second line, so no request meets the eviction of its line as
       another request's victim, and no Atomic.
   * - protocol, retry
     - A second line, maintenance, Stashes and Atomics.
   * - protocol, evictions
     - A third hart, CleanUnique, maintenance, Stashes and Atomics.
   * - protocol, atomics
     - A second line and a third transaction (see Left out).
   * - pipeline, default
     - Stashes, write waits, and EvictClean and WriteBack in the second set.
   * - pipeline, stash
     - The second set and a third line per set, so a Stash meets only one
       other line of its set.
   * - pipeline, evictions
     - A third line per set, so the first set, with two ways, never chooses
       a victim.
   * - pipeline, writes
     - The second set and a third line per set.

The planted faults run in the configuration of the check that guards
against each of them, so every fault still shows its counterexample at the
cut sizes.

Results
=======

The figures below come from one run of ``make model`` with rumur 2025.02.02
(Debian package 2025.02.02-1) on the machine's 8 cores, which other jobs
shared at a load average of 25 to 40. Each check ran on two threads, two
checks at a time, and got about a quarter of a core, so the wall times are
many times those of a quiet machine. The processor time, summed over both
threads, is what the limit counts and what the cuts were judged by. Five
minutes on two threads of a quiet machine is 600 seconds of it.

.. list-table:: Checks of ``make model``
   :header-rows: 1
   :widths: 24 16 14 16 30

   * - Check
     - States
     - Wall time
     - Processor time
     - Result
   * - protocol, core
     - 1,708,460
     - 555 s
     - 156 s
     - passed
   * - protocol, stash
     - 2,102,362
     - 370 s
     - 190 s
     - passed
   * - protocol, operations
     - 4,601,876
     - 1,229 s
     - 321 s
     - passed
   * - protocol, retry
     - 400,388
     - 30 s
     - 31 s
     - passed
   * - protocol, evictions
     - 2,743,449
     - 606 s
     - 260 s
     - passed
   * - protocol, atomics
     - 2,245,532
     - 429 s
     - 227 s
     - passed, all twelve cover points reached
   * - pipeline, default
     - 1,339,903
     - 2,018 s
     - 578 s
     - passed
   * - pipeline, stash
     - 146,866
     - 51 s
     - 50 s
     - passed, both cover points reached
   * - pipeline, evictions
     - 633,061
     - 385 s
     - 190 s
     - passed
   * - pipeline, writes
     - 307,608
     - 114 s
     - 103 s
     - passed, its cover point reached

.. list-table:: Planted faults in ``make model``
   :header-rows: 1
   :widths: 18 24 12 46

   * - Check
     - Fault
     - States
     - Result
   * - protocol, atomics
     - ``FAULT_APPLY_BEFORE_DEPOSIT`` on
     - 40,859
     - counterexample, assertion "atomic updates a stale value" failed
   * - protocol, atomics
     - ``FAULT_STALE_ANSWER`` on
     - 29,776
     - counterexample, assertion "atomic returns a stale value" failed
   * - pipeline, default
     - ``FIX_READ_BYPASS`` off
     - 609
     - counterexample, assertion "S3 sees an old directory row" failed
   * - pipeline, default
     - ``FIX_RELEASE_RACE`` off
     - 4,131
     - counterexample, invariant "every waiting tracker will be woken" failed
   * - pipeline, default
     - ``FIX_ENTRY_CHECK`` off
     - 290,024
     - counterexample, assertion "writeback buffer entry claimed twice" failed
   * - pipeline, stash
     - ``FIX_STASH_WAIT`` off
     - 46,215
     - counterexample, invariant "every waiting tracker will be woken" failed
   * - pipeline, writes
     - ``FIX_RETIRE_WINDOW`` off
     - 1,378
     - counterexample, invariant "a waiting memory job has a write to wake it" failed
   * - pipeline, writes
     - ``FIX_LOOK_AGAIN`` off
     - 1,418
     - counterexample, invariant "a memory job ends only when no write of its line is pending" failed

``make model`` passed, with the checks taking 2,952 s after the verifiers
were built. Rumur counts a cover point that is never reached as an error, so
a check that passed reached every cover point of its configuration. The core
and stash checks of the protocol model ran at two harts for the first time.
The other checks explored the same states as in earlier runs at the same
sizes. The pipeline default check is at the five-minute goal, and the others
are below it.

``make model`` printed 0 s for the planted faults, because the script read
their times from the wrong line of the timing file when the verifier stopped
with an error. After that was mended, ``model/run`` with the names of the
eight faults ran them again from the same verifiers. Each again ended in a
counterexample, within 88 s of processor time (``FIX_ENTRY_CHECK`` off) and
13 s or less for the others. In that run ``FAULT_APPLY_BEFORE_DEPOSIT`` on
stopped first on "the slice never drops the latest write", which the same
lost write breaks. The threads of the verifier can stop at different traces,
so the states explored before a counterexample, and the property that it
breaks first, can differ from run to run. The ``FIX_ENTRY_CHECK`` fault needs
both sets with three lines each, which is why the default check is not cut.

Neither model has the error outcomes of a read (ECC, poison, an AXI read
error). The rule for a requester that got CompData with an error is
therefore left to simulation.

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
#. A waiting tracker keeps its place, and later requests for its line chain
   behind it, but it makes no way busy. A miss may therefore evict the line
   of a waiting tracker, which chains behind that victim hold when it comes
   back to S4. A tracker that holds a victim line has a second successor for
   requests of that line, and a new request chains behind the last request on
   its line before it chains behind a victim hold.
#. A miss that finds no free writeback buffer entry at S3 waits and is woken
   by every entry release, like a miss that finds no free way.
#. A memory job looks up the pending writes of its line once, and its wait
   starts in the next cycle. A retirement of its line in the lookup cycle
   sends it to look up again, and one in any later cycle wakes it. A woken
   job looks up again, so a job woken by the older of two writes of its line
   waits for the younger.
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
#. The DataPull of an Atomic is sent at decode, which stands for its first
   pass through the tag pipeline, also when its tracker then waits. The
   operand can therefore reach the slice before the tracker is active and
   before the CompAck of the requester's previous transaction on the line.
   CompAck and WriteData have separate slots in the model, as they travel on
   RSP in and DAT in, and the slice takes the operand in any tracker state.
#. An Atomic takes SnpRespData only from the owner of E{B}. Dirty data from
   any other holder stops the check.
#. An Atomic is applied when its operand is in and every snoop of its line has
   been answered, a deposit included. Its AtomicData and its release come in
   the same step, so its tracker is never released before the operand
   arrives.
#. A hart that keeps its copy while its Atomic waits may write the copy in E
   or M. The write reaches the slice with the deposit, so it is ordered
   before the Atomic.
#. A hart sends its Atomic only after the Comp of its own EvictClean or
   WriteBack of the line, so the model has no Atomic whose requester has an
   eviction of the line queued ahead of it or crossing its SnpInvalid. The
   evictions of other harts do cross it.

Counterexamples
===============

Each counterexample is the case of a top-level test in
``dv/tests/test_model_cases.py``, except the Stash case, whose tests are in
``dv/tests/test_stash.py``, the two planted atomic faults, whose tests are in
``dv/tests/test_atomic_races.py``, and the two write-wait cases, which have no
directed test yet. The planted faults are not fixes of the design. They show
that the atomic properties can fail, and their tests check at the ports that
the slice does not show them.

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
   * - ``test_stash_relocation_swap``, ``test_stash_relocation_chain``
     - With the lines of waiting trackers busy, line 1 sits in way 0 and
       line 0 in way 1. A Stash of line 1 to way 1 and a Stash of line 0 to
       way 0 each find the other's line busy and wait for a way, and a read of
       line 1 waits behind the first. Nothing can move. The check stops
       earlier on the wake property: a Stash waits for way 0 while the line
       there belongs to a waiting Stash, which then moves its line out without
       a release. The deadlock above was found with that property taken out
       of a copy of the model.
     - A waiting tracker makes no way busy (``FIX_STASH_WAIT``). A Stash that
       finds its target's way holding the line of a waiting Stash evicts that
       line.
   * - None yet
     - A write of line B is decided while a clean of B is in the tag
       pipeline, and the clean starts its memory job at S4. In the next
       cycle the job looks up the pending writes of B while that write
       retires, finds it pending and starts to wait after the only
       retirement that could wake it (``FIX_RETIRE_WINDOW`` off).
     - A retirement of its line in the lookup cycle sends the job to look up
       again, so it finds the write gone and completes.
   * - None yet
     - A read of line B misses while a write of B is pending, and a second
       write of B is decided before the read's decision. The read's job waits,
       and the retirement of the older write ends its wait while the younger
       write is still pending, so its AR would overtake that write
       (``FIX_LOOK_AGAIN`` off).
     - A woken job looks up again and waits for the younger write.
   * - ``test_atomic_after_own_dirty_write``
     - Hart R reads the line, gets E as its only holder and writes it. It
       sends an Atomic while its CompAck is still on its way. After the
       CompAck the Atomic finds E{R}, sends R SnpInvalid and DataPull and
       writes M{}. R answers SnpRespData (I, dirty) and sends its operand.
       The operand arrives first, and when the snoop answer arrives the slice
       applies the Atomic before it writes the dirty data, so the Atomic
       reads the value from before R's write
       (``FAULT_APPLY_BEFORE_DEPOSIT`` on, "atomic updates a stale value").
     - Planted. The Atomic is applied only after the deposit is written.
   * - ``test_back_to_back_atomics_two_harts``
     - Two Atomics of the line follow each other, from one hart or from two.
       The first finds the line holding v (from memory on the first fill),
       changes it to v + 1 once its operand is in, and releases its tracker.
       The second finds M{}, changes v + 1 to v + 2 once its operand is in,
       and answers v, the old value of the Atomic before it
       (``FAULT_STALE_ANSWER`` on, "atomic returns a stale value" when its
       hart takes the AtomicData).
     - Planted. The answer is taken from the beat that the Atomic changes.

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
