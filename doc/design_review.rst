=============
Design review
=============

The plan was reviewed before design work against the requirements alone.
Concrete cases were worked through it, and a fault was reported only when a
failing case showed it. A second reading of the plan later found six more
cases, and all six held. Two later changes to the credit rules and to tracker
release were reviewed the same way, independently of their design (cases 19
and 20). A review of the Stash and way choice rules of the specification found
case 21, and a review of the walk's tracker rule against credit grants found
case 22. The split of the trackers into request and eviction trackers was
reviewed with its design (cases 23 and 24) and then independently of it
(cases 25 to 29). That independent review found cases 25 and 29 again, which
were already fixed as cases 22 and 21.
The change that holds write waits in the trackers, issues a miss's AXI read
at its start beside a dirty victim and gives the release cycles of trackers
was reviewed independently of its design (cases 30 to 42). Same-line requests
beside a third hart's eviction, a WriteBack crossing a forwarding snoop, a
read beside cleans that wait for slow writes, a fill that comes before its
victim's read-out and a reset in mid-flight held.
The plan of far atomics was reviewed before their design, and that review
found cases 43 to 45. The specification of far atomics was then reviewed
independently of its design (cases 46 to 49). Atomics of two harts on one
line with a third hart's read between them, an Atomic beside its requester's
own dirty copy, a Stash, a walk, a mask change, quota refusal and reset, a
late or early operand and the options register held.
Cases 50 to 52 are faults of the tree with far atomics that were found while
it was built and were listed with it, and cases 53 and 54 are two cases of
the atomic plan's review that the RTL already handled and no test showed. No
new review was held for them.
Cases 55 to 59 are faults of release 1.1 that were found after it landed,
each with a failing case at the ports or in a sign-off run. Cases 60 and 61
are faults of release 1.2 of the same kind. The mend of case 60 was reviewed
independently of its design, and that review found case 62.

The table gives each case, its severity, the fix now in the design or the fix
still needed, and the test or run that covers it. Every test named here runs
in ``make test``, and ``make model`` runs outside CI.

.. list-table::
   :header-rows: 1
   :widths: 4 32 9 31 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The dirty E owner of a line evicts it while a read of the line is
       forwarded to it. It forwards from its writeback buffer and answers I,
       which looked like a clean eviction, so the reader got a second, stale
       copy and the owner's WriteBack was later judged stale and lost.
     - High
     - Snoop answers carry a forwarded flag. An owner forwarding a
       SnpSharedFwd from its writeback buffer also returns the line as
       SnpRespData (I, dirty, forwarded). The slice sends data itself only
       after an answer that was not forwarded.
     - ``test_fwd_writeback_cross`` (``dv/tests/test_races.py``),
       ``make model``
   * - 2
     - A request that completes in the pipeline ignored trackers holding its
       line. A WriteBack could be judged stale while its line was a victim
       being back-invalidated, and an old EvictClean could clear the bit of a
       hart that had just accepted a stash of the line.
     - High
     - A request whose line is held by any tracker, as its line or its victim,
       takes a tracker and waits. WriteBack and EvictClean are judged only
       when no tracker holds the line.
     - ``test_s4_held_line`` (``dv/tests/test_races.py``), ``make model``
   * - 3
     - A miss whose allowed ways all held lines in use waited for a fill that
       never came, or could evict a line whose data was still in flight.
     - High
     - A way is busy while any tracker holds its line, and a busy way is
       never a victim. Every release of a line in a set wakes the misses
       waiting for that set.
     - ``test_busy_way_wait`` and ``test_partition_ways_in_flight``
       (``dv/tests/test_evictions.py``), ``make model``
   * - 4
     - A CleanUnique from a hart whose copy was invalidated while the request
       was in flight was served as a dataless upgrade, so the hart owned a
       line without its data.
     - High
     - A CleanUnique is a dataless upgrade only while its hart is listed.
       Otherwise it is served as a ReadUnique with data.
     - ``test_upgrade_lost_copy`` (``dv/tests/test_races.py``),
       ``make model``
   * - 5
     - After a quota refusal and its CreditGrant, the hart's MaskUpdate
       arrived before the granted resend and was applied, so a request issued
       before the mask write filled under the new mask.
     - Moderate
     - A refused request stays owed until its granted resend arrives, and a
       MaskUpdate from a hart that owes a request is itself refused.
     - ``test_mask_update_owed`` (``dv/tests/test_quota.py``)
   * - 6
     - A double-bit error in one directory way failed an unrelated hit and
       wrote the way invalid, after which a miss granted E from memory while
       another hart still held the line dirty.
     - High
     - The damaged way is fenced, never matched and never a victim. Hits in
       good ways are served, a miss in a fenced set gets an error response,
       and the error is logged as uncontained.
     - ``test_integrity.test_dir_double_error`` and
       ``test_integrity.test_fence_holder_update``
   * - 7
     - A dirty victim with a double-bit error was written to memory as read,
       and later reads returned it with no error flag.
     - High
     - The writeback buffer entry is marked poisoned and the line enters a
       poisoned-line table. Reads of the line get an error response until a
       Stash, a MakeInvalid or a register write clears it.
     - ``test_integrity.test_dirty_victim_double_error``
   * - 8
     - A CleanInvalid of a line whose write to memory was still outstanding
       missed the directory and completed before the data was in memory.
     - Medium
     - A clean, invalidate or flush of a line in the writeback buffer or the
       pending-write table completes only after the write response.
     - ``test_clean_pending_write`` (``dv/tests/test_evictions.py``)
   * - 9
     - With half the streamed lines written back by harts, fills and inbound
       data needed about 1.2 write beats per cycle on one write path, capping
       the dirty streaming target near 67%.
     - High (target)
     - The data array has two write paths, fills and inbound data, to
       different banks in the same cycle.
     - ``test_stream_dirty`` (``dv/tests/test_perf.py``)
   * - 10
     - Holding each writeback buffer entry until its write response left too
       few entries for the dirty streaming target and forced extra passes
       when the buffer was full.
     - High (target)
     - An entry is reused once its W beats are accepted and forwards its data
       until then. A 32-entry pending-write table keeps each address until its
       write response, and a read of such a line waits for it.
     - ``test_wbb_reuse_forward`` (``dv/tests/test_evictions.py``),
       ``test_stream_dirty``
   * - 11
     - Refusing requests at S4 when no tracker was free cost about three
       pipeline passes and three REQ messages per line, capping streaming.
     - High (target)
     - Trackers are reserved at decode. Only quota refusals get RetryAck, at
       decode, and with no tracker free the REQ buffer stops draining. A hart
       holds its other refusable requests to the slice until its granted
       resend.
     - ``test_stream_quota`` (``dv/tests/test_quota.py``), ``make model``
   * - 12
     - Forwarding the row that S4 computes into S3 in the same cycle could
       not close at 480 MHz.
     - High (clock)
     - An operation meeting an older one of the same set in S2 to S4 is held
       at S1, and only registered rows are bypassed. The model showed that a
       queued row written to the bank while the younger operation is in S2
       escapes the S3 bypass, so the read at S1 also takes the newest queued
       row of its set.
     - ``test_same_set_back_to_back`` (``dv/tests/test_races.py``),
       ``make model``, ``make synth-units`` (timing of apl_tagpipe)
   * - 13
     - A line evicted dirty twice left two writeback buffer entries matching
       it. When the newer one was reused first, the older one filled a later
       read with the first, stale value.
     - High
     - Claiming an entry for a line stops every older entry of that line from
       forwarding. Their memory writes and pending-write records go on.
     - ``test_wbb_stale_entry`` (``dv/units/mem/test_apl_mem.py``)
   * - 14
     - A miss that matched a writeback buffer entry at S1 could see that entry
       claimed for its own dirty victim, or for another miss, and overwritten
       before the fill read it.
     - High
     - The source entry is pinned from the S4 recheck until both fill beats
       are read, and a pinned entry is not free for any claim.
     - ``test_wbb_pinned_source`` (``dv/units/mem/test_apl_mem.py``)
   * - 15
     - Credit grants reserved every tracker while their resends waited behind
       a request at the head of the REQ buffer that needed a tracker, so the
       slice hung.
     - High
     - At most 47 trackers are reserved for grants whose resends have not
       been decoded, over all partitions.
     - ``test_grant_reservation_limit`` (``dv/units/trk/test_apl_trk.py``),
       ``test_grant_limit_quotas_past_48`` (``dv/tests/test_trackers.py``)
   * - 16
     - A tracker released between a request's S1 lookup and its S4 start,
       with no pipeline pass, left the request waiting behind it for a wakeup
       that had passed. A miss that found all its ways busy had the same gap
       when the last release came before it was recorded as waiting.
     - High
     - S4 compares the recorded holder with every release since the lookup,
       that cycle included, and a miss that would wait for a way or an entry
       checks the releases of its set and of entries the same way. When the
       reason to wait is gone, the tracker holds its line and re-enters at S0.
     - ``test_release_before_start`` (``dv/tests/test_races.py``),
       ``make model``
   * - 17
     - A stash that hit the line in the producer's ways wrote it in place, so
       it stayed outside the target's ways and the producer's streaming could
       evict it.
     - Medium
     - A stash hit outside the target's mask moves the line into a way of the
       target's mask through the normal victim choice, and the old way is
       invalidated in the same row write.
     - ``test_stash_target_ways`` (``dv/tests/test_evictions.py``)
   * - 18
     - A reset in mid-traffic let the mesh spend credits it still held, so
       requests sent during reset were lost, or the slice later issued more
       credits than its buffers hold, while the slice's cleared outbound
       counters left it unable to send.
     - High
     - The mesh endpoint and the private caches are reset with the block.
       Both ends hold no credits after reset, and the slice returns its
       credits only after its directory walk.
     - ``test_reset_link`` (``dv/tests/test_reset.py``)
   * - 19
     - A bound of 16 cycles from a request's decode to the return of its REQ
       credit contradicted the rule that no REQ credit is returned while the
       head request waits for a tracker. With about 12 credits owed at one
       decode a cycle and every tracker then taken by long misses, the last
       decoded request's credit would trail its decode by about 190 cycles.
     - Moderate
     - While the head request waits, no further credit is earned, but credits
       already owed still go out at one a cycle. The bound of 16 cycles holds.
     - ``a_req_credit_lag`` and ``a_req_credit_due`` in the ingress checker,
       in every top-level test
   * - 20
     - A proposed early release of the trackers of requests answered with
       Comp alone let a CleanShared of a line whose victim write still waited
       for its response complete before the data was in memory. A CleanUnique
       on S{R} also read as answered with Comp alone, so a later read could
       take its tracker and forward from R while R was still upgrading, and
       R's CompAck would name the reused tracker.
     - Moderate
     - The early release was withdrawn from the specification and not built.
       An early release built later must leave out CleanUnique and every
       clean that waits for a write of its line.
     - None, because the change was not built
   * - 21
     - Two Stashes in one set each hit outside the target's mask, and each
       target's one-way mask allowed only the way that held the other's line.
       The specification made a way busy while any transaction held its line,
       so each Stash, waiting for a way, kept the way that the other needed,
       and both waited forever. Three Stashes whose one-way masks formed a
       cycle over their ways hung the same way. The RTL never made the way of
       a waiting tracker busy and did not hang.
     - High
     - Only a transaction that has stopped waiting makes its line's way busy.
       The line of a Stash that waits for a way can be chosen as a victim and
       is evicted as any victim, and the Stash then decides again as a Stash
       of a line that is not in the slice. The mask rule is unchanged.
     - ``test_stash_relocation_swap``, ``test_stash_relocation_chain`` and
       ``test_stash_relocation_miss`` (``dv/tests/test_stash.py``),
       ``make model``
   * - 22
     - Quotas added up to more than 48, every partition owed refused
       requests, and a partition flush walk was running. Grants reserved 47
       trackers, and the last one was the only tracker that the request at
       the head of the REQ buffer could take. The walk always waits for more
       trackers, so it had waited 15 cycles whenever that tracker came free
       and took it again. The head request and the granted resends behind it
       waited for the whole walk, far past the no-hang rule.
     - High
     - The walk takes the last unreserved tracker by its 15-cycle rule only
       if its previous take was not such a take. A take by a request other
       than a granted resend, or a walk take while another tracker is free,
       allows the next one.
     - ``test_walk_beside_grants`` (``dv/tests/test_flush.py``)
   * - 23
     - With quotas adding up to more than 48 and every partition owing
       refused requests, each released request tracker could be reserved for
       a grant until all 48 were. A request that owed nothing then reached the
       head of the REQ buffer and found no tracker, and the granted resends
       behind it never arrived.
     - High
     - At most 47 request trackers are reserved for grants whose resends have
       not been decoded. Eviction trackers are never reserved, and EvictClean
       and WriteBack take only eviction trackers.
     - ``test_grant_limit_quotas_past_48`` (``dv/tests/test_trackers.py``),
       ``test_grant_reservation_limit`` (``dv/units/trk/test_apl_trk.py``)
   * - 24
     - Clean evictions and write-backs held request trackers, so the 48
       trackers could not carry the streaming targets at the read lives
       measured on release 1.0 (93 and 99 cycles).
     - High (target)
     - EvictClean and WriteBack take one of 16 eviction trackers. The 48
       request trackers then carry the clean and dirty targets (about 42 and
       40 held), and the dirty stream needs about 7 eviction trackers.
     - ``test_stream`` and ``test_stream_dirty`` (``dv/tests/test_perf.py``),
       ``test_slow_writebacks_hold_eviction_trackers`` and
       ``test_eviction_beside_busy_request_trackers``
       (``dv/tests/test_trackers.py``)
   * - 25
     - Quotas add up past 48, every partition owes refused requests, and a
       partition flush walk is running. Grants reserve 47 request trackers,
       whose resends wait behind a ReadShared at the head of the REQ buffer
       that owes nothing, and the 48th tracker is held by a walk operation.
       When that operation releases it, the walk's next operation has waited
       more than 15 cycles for a tracker, so the walk may take it again, and
       so on each time. The head request may then wait until the walk ends,
       which for a walk of a few hundred dirty lines is far past the
       10,000-cycle hang limit, and the resends behind it wait as long.
     - High
     - Already fixed as case 22, which is the same case. The walk takes the
       last free request tracker that is not reserved for a grant only if its
       previous take was not such a take, so the head request is decoded when
       that tracker next comes free.
     - ``test_walk_beside_grants`` (``dv/tests/test_flush.py``)
   * - 26
     - Sixteen WriteBacks from listed owners hold every eviction tracker, and
       an EvictClean waits at the head of the REQ buffer. The second WriteData
       beat of one WriteBack arrives. The only bound on a release is 32
       cycles after the last message of the transaction, and for this
       WriteBack that message is its own Comp, which leaves after the
       release. A slice that keeps the tracker until an RSP out credit lets
       the Comp go, or for several thousand cycles, still meets the
       specification, so no test can check how long the EvictClean and the
       requests behind it wait. EvictClean and stale WriteBacks, which
       release at their decision, have the same gap.
     - Moderate
     - Trackers, retry and credit grants now gives the release cycles and
       bounds the release of an eviction tracker by 428 cycles with an RSP out
       credit after port events, as described for case 30.
     - None yet. The REQ credit of the waiting EvictClean in
       ``test_slow_writebacks_hold_eviction_trackers`` can show the bound.
   * - 27
     - A hart holds line X in S, and its CleanUnique of X is refused. The
       tracker section let a hart that owes a refused request send
       EvictClean and WriteBack with no condition on the line, and the
       conflicts table said that the resend is served after the eviction,
       which means something only when both are for X. The obligations of a
       private cache forbid an eviction of X here, because the refused
       request stays outstanding on X. A hart model written from the first
       two would send the EvictClean of X, which a checker written from the
       third calls a protocol error.
     - Low
     - Trackers, retry and credit grants now allows only evictions of lines
       on which the hart has no transaction outstanding, never the line of a
       refused request, and the conflicts row in Ordering and conflicts says
       that the order of the eviction and the resend is free.
     - None. The tests were not read in this review, so whether the hart
       agent keeps the rule was not checked.
   * - 28
     - Every request tracker is held, one of them by a ReadShared from R
       forwarded to B on E{B}. B's WriteBack of that line reaches the head,
       takes an eviction tracker at once, and gets its Comp (stale, with no
       DataPull) only after R's CompAck and B's answer release R's tracker.
       The conflicts table said that such an eviction is answered without
       waiting for a request tracker, so a test written from it would expect
       the Comp early.
     - Low
     - The row in Ordering and conflicts now says that the eviction needs no
       free request tracker but still waits behind any transaction that
       holds its line.
     - None
   * - 29
     - In one set, line Y1 is in way 1 and Y2 in way 2. Hart T1 has the way
       mask 0x0004 and hart T2 the mask 0x0002. A Stash of Y1 for T1 and a
       Stash of Y2 for T2 are decoded in consecutive cycles. Each holds its
       line from decode, so both ways are busy, and each must move its line
       into the way that the other holds. Each waits with no candidate for a
       release in the set that only the other can make, sends no DataPull,
       and both hang. The tracker classes play no part.
     - High
     - Already fixed as case 21, which is the same case. Only a transaction
       that has stopped waiting makes its line's way busy, so each Stash may
       evict the line of the other, which then decides again as a Stash of a
       line that is not in the slice.
     - ``test_stash_relocation_swap``, ``test_stash_relocation_chain`` and
       ``test_stash_relocation_miss`` (``dv/tests/test_stash.py``),
       ``make model``
   * - 30
     - Sixteen EvictCleans hold every eviction tracker, each behind a
       ReadShared of its own line whose requester is slow with its CompAck,
       and another EvictClean waits at the head of the REQ buffer. The bound
       of 428 counted cycles on the release of an eviction tracker starts at
       the release of the read ahead, which the ports do not show. A cycle
       counts only when the tag pipeline takes the re-entry of a waiting
       transaction that is offered to it. Read literally, a cycle in which no
       re-entry is offered does not count, so the bound does not limit a wait
       in a quiet slice, and a test cannot tell which cycles count. Where the
       count starts for an eviction whose line is free at decode is left to
       the general phrase.
     - Moderate
     - The bound now starts at the last of three port events (the decode,
       the second WriteData beat of a WriteBack from the listed owner, or the
       last inbound message of the transaction ahead on the line) and counts
       every cycle in which the slice holds an RSP out credit. The
       arbitration is part of the figure of 428 cycles.
     - None yet
   * - 31
     - A WriteBack from the listed owner gets its second WriteData beat, and
       its Comp leaves the slice in the next cycle, before the release. The
       general rule then bounds the release by 32 cycles after that Comp. The
       new text lets releases of other trackers delay the release by a cycle
       or more, with no limit, and allows up to 428 counted cycles. A slice
       that keeps the new text can break the 32-cycle rule, and a test of
       the waiting head request written from the 32-cycle rule would fail it.
     - Low
     - For an eviction tracker the counted bound of 428 cycles takes the
       place of the 32-cycle rule, and the open-ended delay by other releases
       is gone from the text.
     - None yet
   * - 32
     - Line X is evicted dirty (write W1, slow response), refilled from the
       writeback buffer, dirtied and evicted again (write W2), and W2's AW
       waits for W1's response. A CleanInvalid of X decoded next is woken by
       W1's response, waits again for W2 and gets its Comp after W2's
       response. The rule at the ports in Waits for writes requires the Comp
       only after writes whose AW or first W beat came before the clean was
       decoded. W2's AW comes after W1's response, so W2 is not covered when
       its W beats follow its AW. A slice that completes the clean at
       W1's response, before the newest data is in memory, passes a test
       written from that rule.
     - Moderate
     - The Comp of a clean comes after the B response of every write of its
       line whose AW or first W beat came before the Comp.
     - None yet. The reference model already flags a clean's Comp while a
       write of its line that it expects or has seen lacks its response.
   * - 33
     - A CleanShared of X on O{A,B} writes the slice copy (W2) while an older
       write W1 of X still waits for its response. W1 fails, and the clean,
       woken by a failed write, completes at once with err, before its own
       write has its response. Maintenance by address says that a clean waits
       for the writes that it issues itself, and Completion says that
       ``flush_done_o`` follows every write that the walk's operations made
       or waited for. Both contradict the new exception, which also lets a
       walk operation end while a younger write of its line is in flight.
       The reference model flags the early Comp as an error.
     - Moderate
     - A clean or walk operation woken by a failed write keeps the error and
       waits for every younger write of its line, its own included, before
       its Comp with err. The exception is gone from the rule at the ports.
     - None yet
   * - 34
     - A write of X fails. A CleanInvalid of X decoded 2 cycles before the B
       response looks its line up after the response, finds no pending write
       and completes without err, although the write was outstanding at
       decode and memory holds older data than the slice wrote. Decoded a few
       cycles earlier, the same clean waits and gets err. The lookup cycle is
       not visible and no window is given, so the flag is not decided for a
       failed response shortly after decode, and a requester can be told that
       X is clean in memory when it is not.
     - Moderate
     - A clean gets err whenever a failed B response of its line comes after
       its decode and before its Comp, and may get err when it is decoded no
       more than 7 cycles after such a response.
     - None yet. The reference model allows either flag for a failed
       response up to 40 cycles after decode, a window of its own.
   * - 35
     - A write of X fails, and a ReadShared of X decoded 2 cycles earlier
       looks its line up after the B response, finds no pending write and
       issues its AR. With a memory that answers in a few cycles, the fill can
       come before the line enters the poisoned-line table, which may take 7
       cycles, and the read gets the older data from memory without err.
       Errors says that such a read gets err because a read from memory
       waits for the response, which the new lookup rule no longer ensures.
     - Moderate
     - A read from memory checks its line against the poisoned-line table,
       and against the line entering it in that cycle, when its AR leaves,
       so a read whose AR comes after the failed response gets err. The RTL
       missed one cycle of this (an AR 3 cycles after the response, one
       cycle before the entry was valid), which the unit test below showed
       and which was fixed.
     - ``test_apl_mem.test_read_around_failed_write`` (unit bench), and the
       memory port checker (``a_ar_after_fail_poisoned``)
   * - 36
     - Line X has a write W1 waiting for its response and a younger write
       W2. W2's AW waits for W1's response, but the memory port allows W
       beats before their AW, so W2's beats can be accepted while W1 is
       outstanding. A write counts from its AW or first W beat, so two AXI
       transactions of X are then outstanding, which the rule of one
       transaction per line forbids. The old text held the whole younger
       write, and the new sentence holds only its AW.
     - Low
     - A write of a line sends neither its AW nor its first W beat until the
       B response of every older write of that line, which is what the RTL
       does.
     - None yet. The reference model counts a write against its line from
       its AW only.
   * - 37
     - Thirty-two cleans wait for slow writes of their lines, one write each,
       and sixteen more requests of those lines wait behind them, so every
       request tracker is held. A ReadShared of line Y, which has no pending
       write, reaches the head of the REQ buffer and is not decoded until one
       of those writes gets its response. In another case, 32 dirty evictions
       of other lines wait for slow responses, and a miss of Y with a dirty
       victim waits for a pending-write record, which only one of those
       responses gives back. Waits for writes says that a transaction waiting
       for a slow write never holds up a transaction of another line, and
       that a read with no pending write waits for nothing in the memory port
       but the AR channel, whether its victim is clean or dirty. A test
       written from those sentences would fail a slice that keeps the tracker
       and record rules.
     - Low
     - Waits for writes now says that a wait holds nothing up in the memory
       port, and names the request trackers, pending-write records and
       writeback buffer entries through which waits can still delay another
       line.
     - None yet
   * - 38
     - A dirty victim's beat holds a single-bit error. The victim read-out
       corrects it, and Errors says that corrected data is written back to
       the array. The miss's fill from the writeback buffer is held only
       until the victim's beat has been read, so it can be written into the
       way before the corrected word, which then overwrites the new line with
       the victim's data. Later hits return that data with no error flag.
     - High
     - A correction is written back only if that row of the array has not
       been written since the read that found the error, so it never lands
       over the line that replaces a dirty victim. The RTL already drops such
       a write-back.
     - None yet
   * - 39
     - A Stash of a line that is not in the slice chooses a way whose line V
       is dirty. Once it has the way it sends DataPull, and the producer's
       WriteData can arrive within a few cycles. The hold in Evictions by the
       slice covers fill beats only, so nothing stops the WriteData from
       being written into the way before V's read-out reads it, and V's
       memory write would then carry the stashed line. A Stash that moves a
       line found outside its target's mask has the same gap. The old text
       had it too.
     - High
     - The hold covers every write into the way of a dirty victim. A Stash
       that evicts a dirty victim sends its DataPull only once the victim's
       read-out can no longer be overtaken.
     - None yet
   * - 40
     - A miss of X has chosen its way and its victim and waits for a pending
       write of X before its AR. The way rule lists the waits that leave a
       way free (behind an earlier transaction on the line, for a way, for a
       writeback buffer entry) without saying whether the list is complete.
       Now that write waits are held in trackers, a reader can count them
       among those waits, and another miss in the set could then choose the
       way of X as its victim while X's own miss is pending, so two trackers
       would hold X.
     - Low
     - Way masks and way choice now says that no other wait leaves a way
       free, and that a transaction waiting for a write of its line keeps the
       ways of its line and of its victim busy.
     - None yet
   * - 41
     - A read woken by the B response of the older write of its line looks
       its line up again, as if it had just started. Read literally, it would
       choose a victim and decide its state again, although it already holds
       a way and a victim. The text also says that a line can have two
       pending writes, but a line refilled from the writeback buffer, dirtied
       and evicted while two of its writes wait for responses gets a third,
       and a model that allows at most two would call that an error.
     - Low
     - A woken transaction looks up only the writeback buffer and the
       pending-write table, keeps its way, victim and planned state, and
       waits until no write of its line is pending, however many there are.
     - ``make model`` (pipeline ``writes`` check, with at most two pending
       writes of a line)
   * - 42
     - A write of X gets its B response in the cycle in which a read of X
       looks its line up, or one cycle before or after. In each case the text
       decides the outcome, the AR after the response, and the wait is never
       lost. No bound is given from the response that wakes a transaction to
       its AR or Comp, so a test finds a lost wakeup only through the hang
       limit of 10,000 cycles, and a wakeup rescued later by another response
       of the line passes.
     - Low
     - Memory port (Waits for writes) now gives 7 cycles from the waking B
       response to the AR of a woken read, with no other tracker asking for
       the issue port and the AR channel ready. For a woken clean the
       specification gives no figure of its own, and a clean's lost wakeup
       still shows only through the hang limit.
     - ``test_apl_mem.test_retire_in_wait_window`` and
       ``test_apl_trk.test_mem_waits`` (unit benches), and
       ``test_evictions.test_write_response_beside_read_lookup``, which
       checks only the order of the B response and the AR
   * - 43
     - An Atomic misses and its DataPull goes out. Its AXI read fails after
       about 72 cycles while the operand is still in flight. The tracker
       answered with AtomicData and was released, another hart's Atomic took
       it, and the late operand landed in the operand entry of the reused
       tracker, so the second Atomic wrote a wrong value. An Atomic that
       misses in a set with a fenced way, answered as soon as it is decided,
       had the same gap.
     - High
     - An Atomic's tracker answers and is released only after its operand
       has arrived, on every path, the error outcomes included (Trackers,
       retry and credit grants, and Errors).
     - ``test_atomics.test_operand_late_after_read_error``,
       ``test_atomics.test_operand_late_on_fenced_set``
   * - 44
     - An Atomic on a clean S{X} line wrote M{} at its decision and then
       found a double-bit error in its beat, so the later eviction of the
       line would write the damaged data over the good copy in memory. An
       Atomic that missed on a poisoned line installed the data from memory
       with fresh check bits, and a later read hit it without the error
       flag.
     - High
     - An Atomic that writes nothing changes the line afterwards: a missed
       line is not installed, a line whose slice copy was clean before the
       Atomic is written invalid, and a dirty one stays M{}. No fill of a
       poisoned line is installed, for an Atomic as for a read (Errors).
     - ``test_atomics.test_double_bit_error_clean_and_dirty``,
       ``test_atomics.test_poisoned_line_not_installed``
   * - 45
     - Atomics of many harts on one line were planned at about one every 15
       cycles. The next Atomic of the line passes the tag pipeline only after
       the release of the one before it, so they follow one another about
       every 17 cycles. The first operation stage of the atomic unit also had
       no room left for the selection of the addressed bytes.
     - Low
     - The design takes about 23 cycles from one release to the next,
       because the release follows the beat write, the completion and the
       release port. The figure is reported and not required (Measured
       targets). The selection of the addressed
       bytes and their extension are made in the correction stage.
     - ``test_atomics.test_contended_counter``, which reports the cycles per
       Atomic, and the unit bench of the atomic unit (``dv/units/amo``)
   * - 46
     - An Atomic misses and its victim is E{B} with dirty data. The fill comes
       from the writeback buffer within a few cycles and the operand is
       already there, so the beat is written while B has not yet answered its
       SnpInvalid. The release rule of an Atomic named only the written beat,
       or the AtomicData on an error path, so the tracker could be released
       and taken by another request before B's SnpRespData arrived. B's dirty
       data then reached the wrong tracker or was dropped as a stray answer,
       and memory kept the victim's older data.
     - High
     - An Atomic's release also waits until every snoop of its victim is
       answered and the victim's dirty data is collected, as a read's does.
       The beat may still be written before that (Atomics, and Trackers,
       retry and credit grants).
     - ``test_atomic_races.test_slow_victim_answer_holds_atomic_tracker``
   * - 47
     - An Atomic misses on a line in the poisoned-line table, and its operand
       has already arrived. The error is known when its AR leaves, so the
       rule let it send AtomicData with err and release its tracker about 70
       cycles before the R beats of its read. The next miss that took the
       tracker issued an AR with the same ARID while the first read was
       outstanding, and could be filled with the other line's data. An AXI
       read error on beat 0 with beat 1 held back behind other IDs left the
       same gap.
     - High
     - An Atomic's release also waits for the last R beat of its own read,
       on every path (Trackers, retry and credit grants).
     - ``test_atomic_races.test_poisoned_miss_holds_tracker_until_last_beat``,
       ``test_atomic_races.test_read_error_on_first_beat_late_last_beat``
   * - 48
     - B writes a line back, and a data injection damages one word of beat 0,
       so the line is M{} with a double-bit error. C's ReadUnique gets
       CompData M with err and stays listed, so the line is E{C} while C holds
       no copy and the slice copy holds the newest data. R's Atomic on beat 0
       snoops C, which answers SnpResp (I), and then finds the error. The
       text wrote the line invalid because the owner returned no dirty data,
       and a later read got beat 1 from memory, older than B's write, without
       err.
     - Medium
     - After a double-bit error in its beat an Atomic writes the line invalid
       only when it was I or S, and leaves every E line M{}, whatever the
       owner answered (Errors). The plan does not decide how the slice tells
       a dirty E copy from a clean one, and the slice does not record whether
       it granted E or M, so the rule that needs no new state was chosen. A
       clean E line is then kept with its damage and is poisoned when it is
       evicted, which costs the line but never returns stale data. A slice
       eviction or a CleanInvalid of such an E{C} line still drops the slice
       copy, because C answers without data. That older gap is closed by
       case 50.
     - ``test_atomic_races.test_double_bit_error_on_owner_without_copy``
   * - 49
     - Every request tracker is held, and an Atomic with a reserved operation
       reaches the head of the REQ buffer with an EvictClean behind it. One
       rule said that such an Atomic needs no tracker, so it would be answered
       at once and the EvictClean decoded. The decode steps said that every
       request other than an eviction or a granted resend waits for a free
       request tracker, so both would wait. An undefined opcode, and every
       Atomic of the build with ``AMO_EN`` at 0, had the same two readings.
     - Low
     - An undefined opcode and an Atomic answered with an error at decode
       wait for no tracker. They are answered with their error Comp as soon
       as there is room for the response, take no tracker and are never
       refused or owed, as the slice has always answered an undefined opcode
       (Trackers, retry and credit grants), so the EvictClean behind is
       decoded next.
     - ``test_atomic_races.test_malformed_atomic_with_trackers_full``
   * - 50
     - B writes a line back and a data injection damages beat 0, so the line
       is M{} with a double-bit error. C's ReadUnique gets CompData M with
       err, installs nothing and stays listed, so the line is E{C}. A
       CleanInvalid of the line snoops C, which answers SnpResp (I) without
       data, and the slice drops its copy as clean. Memory keeps the data
       from before B's write, and a later read returns it without err. A
       slice eviction or a CleanShared does the same.
     - High
     - A read whose data from the slice has a double-bit error takes a
       directory pass before its tracker is released, and the pass takes the
       requester off the line by its grant. Grant E writes the line invalid,
       grant M leaves it M{} with its damaged copy, which is written to memory
       poisoned when evicted, and grant S removes the requester from the
       sharers, an O line left without sharers becoming M{} (Errors, and
       Trackers, retry and credit grants).
     - ``test_errors.test_read_error_followups``,
       ``test_apl_trk.test_read_double_bit_error`` and
       ``test_apl_trk.test_read_errors_random`` (``dv/units/trk``), and the
       tracker checker (``a_read_error_holds``)
   * - 51
     - A Stash misses with an M victim. Two hit reads fill both read slots
       and wait for DAT out credits, so the victim's read-out job waits in
       the data array behind them, while the DataPull data for the victim's
       way arrives and is written at once. The read-out then carries the new
       data to memory and the dirty victim is lost.
     - High
     - The data array holds an inbound beat (WriteData, kept snoop data or
       Stash data) aimed at the way of a dirty victim at the head of its DAT
       in queue until the victim's read-out has read that beat, as it holds
       fill beats. The read-out never waits for DAT in, so the hold always
       ends (Evictions by the slice).
     - ``test_stash.test_stash_victim_readout_held``,
       ``test_apl_data.test_inbound_waits_for_readout`` (data unit suite)
   * - 52
     - A victim's memory write fails and its line enters the poisoned-line
       table. The line is read again, written by its hart and evicted, and
       that write is answered OKAY, so memory holds the newest data. The
       line stayed in the table, and every later read of it got CompData
       with err until software cleared the entry.
     - Medium
     - An OKAY response of a write of sound data removes its line from the
       table, in the cycle in which a failed write would enter it, and the
       table lookup at the AR leaves out the line leaving. A write that
       carried a line read with a double-bit error never removes it, and
       neither does an older write of the line answered after such a write
       was decided (Errors, and Conflicts).
     - ``test_errors.test_poison_cleared_by_good_write``, and
       ``test_apl_mem.test_good_write_clears_poison``,
       ``test_apl_mem.test_read_around_good_write`` and
       ``test_apl_mem.test_removal_beside_good_write`` (unit bench)
   * - 53
     - B holds a line in E after a grant from S{} or from a miss and dirties
       it silently. H's Atomic snoops B, B's dirty data is deposited into the
       slice, and the deposited beat has a double-bit error in the word that
       the Atomic reads. A rule keyed on the line being clean before the
       Atomic would write the line invalid, so B's write would be lost and the
       next read would return memory's older data without err.
     - High
     - After a double-bit error in its beat an Atomic writes the line invalid
       only when it was I or S, and an E line stays M{} with its damaged copy,
       which is written to memory with the poisoned-line mark when it is
       evicted (Errors). The RTL already followed this rule.
     - ``test_atomics.test_atomic_error_after_deposit``
   * - 54
     - Beat 0 of an M{} line holds a double-bit error in word 0 and a
       single-bit error in word 1. If the correction write-back, or an Atomic
       on word 1, wrote the corrected beat back whole, word 0 would get fresh
       check bits and later reads would return it without err.
     - Medium
     - A beat that holds an uncorrectable word is never written back, by the
       correction or by an Atomic, and it is logged as for its double-bit
       error (Errors). The RTL already skipped such beats. Error injection
       gained a third flip (``INJ_BIT2``), so that a test can damage two words
       of one write (Error injection).
     - ``test_atomics.test_atomic_double_and_single_error``, and
       ``test_apl_data.test_double_beside_single_not_written_back`` (data
       unit suite)
   * - 55
     - Hart A holds line X dirty and is snooped by tracker t for hart B's
       read. Hart C, which was never snooped, sends a SnpRespData naming t
       before A answers. The data array chose the destination of a DAT in
       beat from its tracker number alone, so C's data went into the slice
       copy, and later hits and the memory write returned it. The same stray
       named to a WriteBack's or Stash's tracker was taken as its WriteData,
       so the Comp left before the hart's own data, and one named to an
       Atomic's tracker was taken as its operand.
     - High
     - A DAT in beat is taken as WriteData only from the hart that received
       the tracker's DataPull, after the DataPull has left, and as
       SnpRespData only from a hart that the tracker snooped and that has
       not answered yet. Every other beat is dropped with no write and no
       completion, and the collector counts a snoop answer only when the data
       array took its data, logging a dropped one as ``PROTOCOL`` (Errors).
     - ``test_stray_answers`` (every test), and
       ``test_apl_data.test_deposit_ignores_stray_answers``,
       ``test_writeback_ignores_stray_answers``,
       ``test_stash_ignores_second_copies``,
       ``test_operand_waits_for_its_hart``,
       ``test_stray_snoop_data_report_dropped``,
       ``test_second_hart_snoop_data_dropped`` and
       ``test_write_data_waits_for_data_pull`` (data unit suite)
   * - 56
     - Hart A's ReadShared of X misses and A holds its CompAck. Hart C sends a
       CompAck naming A's tracker, and the tracker releases the line, so hart
       D's ReadUnique snoops A before A has acknowledged its CompData. A
       StashAccept or StashDecline from a hart other than the target likewise
       decided the target's offer.
     - High
     - A tracker takes a CompAck only while it waits for one and only from
       the requester of its read, or from the target of an accepted
       StashOffer. The stash engine takes a StashAccept or StashDecline only
       from the target of the tracker's outstanding offer. Others are dropped
       and not logged (Errors).
     - ``test_races.test_unawaited_comp_ack``,
       ``test_stash.test_unawaited_stash_answer``, and
       ``test_apl_trk.test_stray_ack_wrong_hart`` and
       ``test_apl_trk.test_stray_ack_not_waiting`` (tracker unit suite)
   * - 57
     - Line Y is evicted dirty and its memory write will fail. Hart A's
       CleanShared of Y finds the write pending and waits, and hart B's
       CleanShared of Y is decoded 20 cycles later and waits behind A's. The
       failed B response reached only a clean that was active or starting in
       that cycle, so B's Comp carried no err although memory does not hold
       the line.
     - Medium
     - The trackers get a request's line at its decode, and a CleanShared or
       CleanInvalid keeps every failed write of its line reported from its
       decode to its Comp, whatever it waits for. A MakeInvalid gets err only
       when its own lookup finds the failed write pending (Waits for writes).
     - ``test_errors.test_queued_clean_write_error``, ``test_random_faults``
       cases ``fault_a``, ``fault_b`` and ``fault_e``, and
       ``test_apl_trk.test_wfail_queued_clean_shared_active``,
       ``test_wfail_queued_clean_invalid_active``,
       ``test_wfail_queued_clean_shared_done``,
       ``test_wfail_queued_clean_invalid_done``,
       ``test_wfail_queued_make_invalid`` and
       ``test_wfail_before_first_lookup`` (tracker unit suite)
   * - 58
     - One synchronizer in ``apl_llc`` released the reset of the register
       block and of every slice, about 614,000 registers. Synthesis cut every
       path to an asynchronous pin and the layout gave the slice's reset port
       the general input budget, so no run checked that the release reached
       every register within the clock period.
     - Medium
     - The first stage stays in ``apl_llc``, and each slice and the register
       block has its own second stage, which drives only its own registers.
       Every unit is released at the same edge. The first stage to the nine
       second stages is timed by the synthesis of the full design, and the
       recovery and removal of every register of the slice from its second
       stage by the layout (Reset and link-up).
     - ``make pnr`` (recovery and removal at both corners) and ``make synth``
       (first stage to second stages)
   * - 59
     - The port constraints set no load on the outputs and no driving cell on
       the inputs, so the layout timed every output cell driving no wire and
       every input with an ideal edge.
     - Low
     - Every output drives a load and every input is driven by a cell of the
       library, by port group (mesh, AXI, APB), with the far side's pins and
       wire as the reason.
     - ``make pnr`` (port slack at both corners)
   * - 60
     - Hart A holds X clean and is snooped for a CleanShared. In one cycle A
       sends SnpResp and beat 0 of a SnpRespData with other data. The
       SnpResp was taken and the CleanShared completed without a memory
       write, but beat 0 had been written into the slice copy, so a later hit
       returned it. With beat 0 one to three cycles ahead of the SnpResp, both
       beats were written and the SnpResp was still taken, so dirty data was
       held in a line that the slice took as clean.
     - High
     - The ingress judges both answer channels together at arrival. Of a
       hart's two answers to one snoop the first to arrive is taken, the
       SnpResp on a tie, and a per-tracker record of the hart whose beat 0
       was taken holds off its SnpResp and any other hart's data (Errors).
     - ``test_stray_answers.test_same_cycle_answers``,
       ``test_data_first_answers`` and ``test_answer_order_sweep``, and the
       ``test_answer_*`` tests of the ingress unit suite
   * - 61
     - A dropped SnpResp and a dropped SnpRespData reached the collector in
       one cycle. The collector reported one protocol error a cycle, so the
       log kept one and ``ERR_COUNT`` stayed 0.
     - Low
     - The collector reports a second protocol error of the cycle, which the
       log counts (Error log and interrupt).
     - ``test_stray_answers.test_two_drops_one_cycle`` and
       ``test_two_drops_spacing``
   * - 62
     - With the mend of case 60, hart A's SnpRespData is taken and A's
       SnpResp, sent three cycles after beat 0, is dropped at arrival. Both
       reach the collector in one cycle, and the collector dropped a data
       answer beside any SnpResp of its hart, so both answers were dropped
       and the tracker waited for ever. A SnpResp repeated in the cycle
       after the first was also marked due at arrival.
     - High
     - The collector drops a data answer only beside a SnpResp that the
       ingress judged due, and the ingress drops a SnpResp whose twin waits
       in its event register.
     - ``test_stray_answers.test_answer_order_sweep`` (offset 3) and
       ``test_apl_ingress.test_answer_snpresp_repeated``
