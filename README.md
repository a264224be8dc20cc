# Appleby-LLC

Appleby-LLC is the shared last-level cache and coherence home agent of a 32-hart RISC-V chip. It has eight slices of 2 MiB (16 MiB in all), each 16-way set-associative with 64-byte lines, inclusive of the harts' private caches and with a full 32-bit sharer vector per line. The private caches are MESI. Each slice keeps five home states per line (I, S, E, O, M), forwards reads of an exclusive line cache to cache and deposits the data in the slice, and writes memory only when it evicts a dirty line. The RTL is Verilog-2005 with bound SystemVerilog checkers, and the testbench is cocotb.

The interface is specified in [Appleby-LLC interface](doc/interface.rst). That document is what the reference model and the tests are written from.

## Block diagram

```
                 mesh endpoint of slice s (credits per channel)
       REQ in  RSP in  DAT in        SNP out  RSP out  DAT out
          |       |       |              ^        ^        ^
   +------v-------v-------v--------------+--------+--------+------+
   | apl_ingress  buffers, credits, decode, way masks, reservation |
   +----+------------------+---------------+-------------+--------+
        | new requests     | RSP events    | inbound DAT | SNP/RSP/DAT out
   +----v---------------+  |          +----v-------------+---------+
   | apl_tagpipe S0..S4 |<-+--------->| apl_data  8 banks, 1 read, |
   | directory, RRIP,   |  |          | 2 write paths, SECDED      |
   | apl_home_xfn       |  |          +----^-----------------+-----+
   +----+----------^----+  |               | fill beats      | victim beats
        | starts   | CAM   |          +----+-----------------v-----+
   +----v----------+----+  |          | apl_mem  AXI4 master,      |
   | apl_trk 48 trackers|<-+          | writeback buffer (16),     |
   +--+---------+-------+             | pending-write table (32)   |
      | snoops  | victims             +-------------+--------------+
   +--v-------+ +v----------+ +-----------+         |
   | apl_home | | apl_evict | | apl_stash |   AXI4 to memory
   +----------+ +-----------+ +-----------+
   apl_maint (initialization and partition flush walks)
   apl_regs (APB4 for all slices: configuration, quotas, error log,
             injection, fence and poison tables, flush, counters)
```

## Address fold

A requester picks the home slice of byte address `A` from its line address `L = A[47:6]`. `L` is cut into `S`-bit chunks from bit 0 upward, with `S = log2(NUM_SLICES)` and the top chunk padded with zeros, and the home slice is the XOR of all chunks. The set is `L[S+SET_W-1:S]` and the tag is the rest above it. A slice rebuilds `L[S-1:0]` as its slice number XORed with the fold of the chunks above chunk 0.

For example, with 8 slices the address 0x0000_1234_5678 has `L` = 0x48D159. Its 3-bit chunks from bit 0 are 1, 3, 5, 0, 5, 1, 2 and 2, whose XOR is 3, so the line lives in slice 3. The set is `L[13:3]` = 0x22B and the tag is `L[41:14]` = 0x123. Slice 3 rebuilds `L[2:0]` as 3 XOR (3^5^0^5^1^2^2 = 2) = 1. With 2 slices the same line lives in slice 0 (`L` has an even number of ones).

## Features

The features below are in the RTL, and `make test` exercises each of them.

* Eight slices by default (`NUM_SLICES`), each with 2,048 sets (`SETS`) of 16 ways and a directory row per set holding state, tag, sharer vector, 2-bit RRPV and allocating partition of every way.
* One endpoint of the chip's coherent protocol per slice, with REQ, RSP and DAT in and SNP, RSP and DAT out, 256-bit data flits and credits per channel.
* MOESI home: ReadShared, ReadUnique, CleanUnique (with the rule for a hart that lost its copy), WriteBack with DataPull, EvictClean, forwarding of exclusive lines with deposit into O, the forwarded flag and its fallbacks, back-invalidation of every victim's sharers, and CleanShared, CleanInvalid and MakeInvalid by address, completed after the memory write response.
* A five-stage tag pipeline that accepts one operation per cycle, with a whole-row read-modify-write, a write queue, a bypass of registered rows and a same-set hold, and masked SRRIP victim choice.
* 48 trackers per slice with per-line serialization in arrival order, set and writeback-entry waits with race-free wakeups, reservation at decode, per-partition quotas set over APB, RetryAck and CreditGrant with at most 47 grant reservations.
* Way partitioning: a 16-bit way mask per hart, updated by MaskUpdate in order behind the hart's earlier requests, with fills allocating only within the mask captured at decode.
* Line stash (`apl_stash`): a Stash pulls the producer's line, invalidates every private copy, writes the line dirty into the target's ways (in place on a hit inside them, moved on a hit outside them, allocated through the normal miss flow on a miss) and offers it to the target, which may accept or decline.
* Eight data banks behind one 32-byte read path and two 32-byte write paths, with SECDED on every 64-bit word.
* An AXI4 master per slice with ARID per tracker and AWID per writeback entry, out-of-order reads, a 16-entry writeback buffer that forwards to later reads of the line, and a 32-entry pending-write table.
* SECDED on directory ways, with a 4-entry fence table for ways with double-bit errors, and an 8-entry poisoned-line table for double-bit errors in lines written to memory.
* A partition flush walk per slice, started over APB, that cleans or flushes the lines of one partition or of chosen ways alongside requests, using trackers by the same rules as requests.
* One APB4 register block with identification, configuration, the hart-to-partition map, the tracker quotas, a per-slice error log that drives `irq_o`, error injection into the next directory or data write, fence and poisoned-line clearing, partition flush controls, and per-slice, per-partition hit, miss and occupancy counters. Software sees the block through the register header `sw/apl_llc_regs.h`, from which the testbench also reads its offsets.
* Build options `STASH_EN`, `ECC_EN` and `QUOTA_EN` (default 1). CI lints and tests the default build and the build with all three at 0.

## Release

This tree is release 1.0. It has every feature listed above and no known data corruption or hang, and `make pnr` passes on its RTL (see Results). It ships with the missed throughput and ideal-clock targets and the weaknesses listed under Known issues.

## Using it

You need the programs listed in [Tools](tools/README.rst), which also says which tool runs each step. `.ci/run` installs the Python packages into `build/venv` and runs the CI targets.

| Command | What it does |
| --- | --- |
| `make lint test elab mutants formal coverage` | The CI targets (what `.ci/run` runs) |
| `make lint` | Verilator `-Wall` and slang on both shipped builds with the bound checkers, and Verilator on one slice, with the waivers in `rtl/lint.vlt` and `rtl/lint_slang.f` |
| `make test` | Every unit and top-level cocotb test on the simulator, ending with `N passed, N failed` |
| `make elab` | Synthesis lint of the whole design, refusing latches, loops and undriven or multiply driven nets |
| `make mutants` | The mutation check: each row of `dv/mutants/mutants.tsv` planted in a copy of the RTL and run against its test |
| `make formal` | The SymbiYosys proofs of `dv/formal/` (see [Test plan](doc/test_plan.rst), Formal) |
| `make coverage` | Chosen suites on Verilator with line and branch coverage, reported per unit for each build, each slice and merged, with the cover points of the test plan (see [Test plan](doc/test_plan.rst), Coverage) |
| `make model` | The Murphi models of the protocol and the tag pipeline (outside CI, see [Model checks](doc/model_check.rst)) |
| `make synth`, `make synth-units`, `make pnr` | Synthesis of the full design, synthesis of each unit, and layout of one slice with its sign-off checks: timing at both corners, equivalence of the routed netlist and the RTL, one top-level test on a netlist and reset from an unknown state (outside CI, see [Synthesis and layout](tools/syn.rst)) |

The file lists are `rtl/apl_llc.f` for the design and `rtl/sim.f` for the RAM macro models used in simulation. Define `APL_SYNTH_MACROS` to tile the ASAP7 SRAM macros in the RAM wrappers instead of behavioral arrays. [Test plan](doc/test_plan.rst) describes the stash tests, the grid workload, the proofs and the coverage run.

The repository holds `rtl/` (one folder per unit, `rtl/include/` for the shared localparams), `dv/` (checkers, the Python testbench in `dv/tb`, top-level tests in `dv/tests`, unit testbenches in `dv/units`, the mutation table in `dv/mutants`, the proof harnesses in `dv/formal`, the coverage run in `dv/cover`), `doc/`, `model/`, `sw/` (the register header), `syn/` and `tools/`.

## Results

Each figure below names the make target that measured it. Tests run two slices of 256 KiB and eight harts, with 72 cycles of memory latency on reads and writes. The first three rows are per slice (slice 0, then slice 1).

| Target | Figure | Measured by |
| --- | --- | --- |
| Data path busy with uniform random hits from eight harts, at least 90% per slice | 91.5% and 91.0% | `make test` (`test_perf.test_hit_throughput`, DAT out flits per cycle) |
| AXI R busy with streaming misses, at least 90% | 89.2% and 89.3% (missed) | `make test` (`test_perf.test_stream`) |
| AXI R busy with half the victims dirty, at least 80% | 76.8% and 76.8% (missed) | `make test` (`test_perf.test_stream_dirty`) |
| Hart 0 hit rate with 4 ways while seven harts stream, at least 99% | 100.00% (1,148 reads, no AXI read) | `make test` (`test_isolation.test_isolation`) |
| Hart 0 mean read latency with the streams over without them, at most 1.2 | 15.04 / 15.02 cycles = 1.002 | `make test` (`test_isolation.test_isolation`) |
| Consumer reads needing no memory read in the ping-pong stash workload, at least 98% | 100.00% of 14,336 reads over 8 grids | `make test` (`test_stash_grid.test_stash_grid`) |

Set `APL_STEPLOG=1` to have the three `test_perf` tests log the cycle of every step of one request in slice 0. The two stream tests also report the trackers held by request kind and the phases of a read miss (see [Test plan](doc/test_plan.rst), Throughput). The figures above come from the `make test` run of `.ci/run` on the present RTL, which passed 302 tests, skipped 10 that do not apply to the reduced build or to the unit bench without ECC (each with its reason) and listed 2 known failures. `make test` also runs the placement check of the reference model on hand-made placements before the suites. `.ci/run` on a clean clone with an empty HOME took 1,252 s on this 8-core machine, against an aim of half an hour for the six CI targets, The commits after that run change the text of the README, the test plan and the reasons of the coverage shortfalls in `dv/known_failures.txt`, and move the shared setup of the two write error tests behind the memory port's waiters into one helper, after which both tests were run again on both builds and passed.

| Check | Figure | Measured by |
| --- | --- | --- |
| Line coverage of the RTL, at least 90% | 99.6% merged (2,528 of 2,539), 99.4% in the default build, 96.6% in the reduced build, 99.6% in slice 0 and 99.4% in slice 1, every unit at 90.3% or more in each of them | `make coverage` |
| Branch coverage of the RTL, at least 90% | 99.3% merged (898 of 904) with every unit at 98.1% or more, 98.9% in the default build, 94.1% in the reduced build, 98.3% in slice 0 and 98.0% in slice 1. The shared pieces in the reduced build (85.7%) and in slice 1 (85.0%) and `apl_regs` in the reduced build (80.0%) miss 90% (see the known issues) | `make coverage` |
| Cover points of the test plan | 73 of 73 hit | `make coverage` |
| No two trackers hold one line | full proof, 8 trackers, 4 sets, assuming the victim relation of the next row, which it takes from the same check (`trk_lines`) that `trk_victim` asserts | `make formal` (`trk_holder`) |
| A victim is never a held line or another tracker's victim, on the trackers and the tag pipeline together | bounded proof, 16 cycles, 8 trackers, 8 sets of 4 ways, without walk operations or ECC | `make formal` (`trk_victim`) |
| Every snoop gets exactly one response | full proof, 2 trackers, 2 harts | `make formal` (`home_snoop`) |
| No fill or stash writes a way outside the mask or a way busy with another tracker | full proof, 8 sets of 16 ways, with and without ECC | `make formal` (`tagpipe_mask`, `tagpipe_mask_ecc`) |
| Mutation rows caught | 28 of 30 killed, 2 waived (see the known issues) | `make mutants` |

Synthesis runs at 480 MHz (2.083 ns) on ASAP7 with its SRAM macros (see [Synthesis and layout](tools/syn.rst)). Every run below was made on the present RTL.

| Run | Figure | Measured by |
| --- | --- | --- |
| Full default design, 8 slices of 2 MiB | 3.24 million cells (536,356 registers), no latch, setup met with 19 ps to spare by the layout estimate at the slow corner, and by +333.6 ps (slow) and +891.5 ps (fast) in the corner timing of the netlist, hold +31.7 ps (slow) and -21.0 ps (fast, left to layout to repair); -202.9 ps with ideal clocks and wires by fan-out alone (see the known issues) | `make synth` |
| One slice at 256 KiB, routed | every net routed (438,929), 0 router DRC violations, setup slack +125.5 ps (slow) and +756.4 ps (fast), hold slack +26.5 ps (slow) and +4.6 ps (fast) | `make pnr` |
| Routed slice against its RTL | equivalent, through the synthesized netlist, with the 100 RAM macros compared at their pins | `make pnr` (`pnr-equiv`) |
| Gate-level test on `apl_llc` at the test size | `test_transitions.test_read_unique_rows` passed on the netlist | `make pnr` (`pnr-gates`) |
| Reset from an unknown state, every register starting unknown | every control output known in the 1,200 cycles after reset, on the routed slice and on the `apl_llc` netlist | `make pnr` (`pnr-reset-x`) |

Each unit and the slice were synthesized at the test size (`SETS=256`, `NUM_SLICES=2`) by `make synth-units`. Every one of them meets the clock by the layout estimate and by the corner timing of its netlist. Slack is in ps, and hold at the fast corner is left to layout.

| Unit | Cells | Registers | Layout estimate | Ideal clocks | Hold, slow | Hold, fast |
| --- | --- | --- | --- | --- | --- | --- |
| `apl_ingress` | 11,341 | 3,091 | +31.0 | +118.4 | +34.2 | +11.3 |
| `apl_tagpipe` | 95,624 | 15,096 | +3.0 | -64.5 | +42.6 | +1.0 |
| `apl_home` | 19,052 | 4,305 | +2.0 | +131.3 | +55.3 | +14.5 |
| `apl_trk` | 97,593 | 18,009 | +2.0 | +58.9 | +52.3 | +12.9 |
| `apl_data` | 34,516 | 6,269 | +42.0 | +28.0 | +52.2 | +8.2 |
| `apl_mem` | 54,217 | 11,529 | +8.0 | -4.3 | +34.2 | +12.5 |
| `apl_evict` | 23,188 | 4,761 | +58.0 | +162.1 | +54.2 | +14.0 |
| `apl_stash` | 12,846 | 3,168 | +291.0 | +328.3 | +57.7 | +16.0 |
| `apl_maint` | 2,791 | 671 | +176.0 | +379.2 | +53.0 | +13.2 |
| `apl_regs` | 9,683 | 1,728 | +14.0 | +28.9 | +58.5 | +16.6 |
| `apl_slice` | 344,054 | 66,589 | +5.0 | -155.3 | +31.7 | -21.0 |

`make pnr` took about 42 minutes on this 8-core machine, which `.ci/run` shared for part of that time. Its gate-level test runs beside synthesis and layout. `make synth` took about 9 minutes, and `make synth-units` under 3. The bound checkers bind to RTL modules and signals, so the gate-level test runs without them. The tools that run each step, and the times and settings of each check, are in [Tools](tools/README.rst) and [Synthesis and layout](tools/syn.rst).

## Known issues

The list below holds every failing test, missed target, feature not yet built and weakness known so far. Failing tests and coverage shortfalls are listed in `dv/known_failures.txt` too, so `make test` and `make coverage` run and report them without failing.

Missed targets, each after three attempts, with its best figure:

* `test_perf.test_stream_dirty`: AXI R busy 76.8% and 76.8% (`make test`), against at least 80%. The best figure, 77.7% and 77.6%, came with both cuts described below, which were taken out again. Trackers are still the limit in slice 0 (the head of the REQ buffer waits for a tracker in 19% of cycles). A read with a dirty victim waits until the victim's read-out is queued before its memory job, so S4 to AR takes about 8.7 cycles, and its tracker lives about 99 cycles. WriteBacks hold about 5.6 trackers from decode to their data write, grant reservations about 2, and EvictCleans about 2.1 until their Comp. Holding a WriteBack's tracker only from its DataPull, returning the trackers of requests answered at S4 in the cycle S4 decides, and moving the CompAck wait into a line table were not built.
* `test_perf.test_stream`: AXI R busy 89.2% and 89.3% (`make test`), against at least 90%. The best figure, 92.2% and 92.0%, came with the AR cut described below, which was taken out again. A read miss holds its tracker for about 93 cycles against the budget of 88. S4 to AR takes 4 cycles against 3, because the read still passes the memory port's job stages and a read waiter, and beat 0 leaves DAT out 4 cycles after its R beat rather than 2. A CompAck release that meets another waiting release goes through the release arbiter, so the tracker is reservable 2.5 cycles after the CompAck on average rather than 2. EvictCleans hold about 4.9 trackers until their Comp.
* Two cuts were built and taken out again because random runs changed under them. A read that waits for no write sent straight to the AR register (S4 to AR in 3 cycles, `test_stream` 92.2% and 92.0%) left `test_random.test_random_placement` on the reduced build matching only 4 victims to the request that evicted them, under its guard of 10 (11 to 19 without it). A pass around the memory port's fill queue (R beat to DAT out in 3 cycles) came with a failed memory-write check in `test_random` case `mixed_b` (the reference model expected a CleanShared's write of line 0x1f4c0b, decoded first, to carry the data of a ReadUnique and a Stash whose messages on the line reached the ports before the CleanShared's Comp), which passed again with any one of the three read-path changes taken out. The first was not traced to its cause. The second matches a reference model fault fixed since (a clean queued behind a Stash was matched with a memory write made before the Stash), but the cut was not run again to confirm it.
* With the reset quota of 48, a partition whose trackers are all held has its reads refused with RetryAck rather than queued, so some REQ slots in the stream tests carry refused reads and resends, and grant reservations hold trackers for a round trip.
* Coverage shortfalls of single builds and slices (`make coverage`), against 90% for each. Every merged figure meets the target.
  * Branches of the shared pieces in `rtl/common`: 85.7% in the reduced build and 85.0% in slice 1 (95.2% in the default build and 95.0% in slice 0). The design's only FIFO over 4,096 bits, the DAT in buffer of `apl_ingress`, takes its RAM path only in slice 0 of the default build, which the coverage run first showed after `test_flush.test_walks_stashes_quotas` joined the flush suite. The default-build and slice 0 lines stay in `dv/known_failures.txt` until more runs show that the path is taken every time. `test_evictions.test_dat_in_burst` sends bursts of WriteData, SnpRespData and Stash data into one slice at one flit a cycle, with the slice's outputs held back, and the buffer never held more than two flits in any of its rounds, because the slice takes a DAT in flit every cycle. The FIFO unit suite takes the RAM path, which brings the merged figure to 100%.
  * Branches of `apl_regs` in the reduced build: 80.0%. Error injection, fence clearing, the read-out of fenced ways and poisoned lines and the ECC error records are built without ECC but cannot be reached, which accounts for 15 of the 16 missed branches, and no reduced suite clears a poisoned-line entry in the way that the last one needs.
* Timing with ideal clocks and wires by fan-out, after two attempts at these paths: the full design misses 480 MHz by 202.9 ps (`make synth`), with more than 500 endpoints negative in that view, and the slice run at the test size by 155.3 ps (`make synth-units`, `apl_slice`), where `apl_tagpipe` alone misses by 64.5 ps and `apl_mem` alone by 4.3 ps. In the full design the worst paths run from the partition counts of the tracker allocation to its grant wait, count and reservation registers (-202.9 ps to -106.9 ps), from the S4 operation register of the tag pipeline (a writeback buffer claim) to the buffer's free-entry pick (`mem_free_id_q` in `apl_mem_wbb`, -161.0 ps), from the write-data forwarding job queue of the memory port to the buffer's free and freed flags (-152.2 ps), and from the S4 operation register to the tracker CAM's tail and the eviction unit's state (-137.9 ps and -135.6 ps). The layout estimate and the corner timing meet the clock in every run, and the routed slice meets it at both corners (`make pnr`). The buffer's and the pending-write table's next offers are selected by the late claim, the poisoned-line insert is staged by a cycle and the quota is registered at the slice boundary, which took the quota port and the poisoned-line insert off the list. These figures are the best reached and stand as the final miss of this release.

The hit target is met on the present RTL (91.5% and 91.0%) by a small margin. In `test_perf.test_hit_throughput` slice 0 measured between 89.3% and 92.3% on recent RTL states (89.3% with the AR cut described above, which does not touch hits).

The table below repeats the three `test_perf` figures on two more seeds (`APL_PERF_SEED=1` and `2` with `dv/run_tests.py perf`, outside CI, on the present RTL), slice 0 then slice 1. The isolation and grid tests were not repeated on other seeds.

| Seed offset | Data path busy (hits) | AXI R busy, clean | AXI R busy, dirty |
| --- | --- | --- | --- |
| 0 (as in CI) | 91.5%, 91.0% | 89.2%, 89.3% | 76.8%, 76.8% |
| 1 | 91.3%, 90.7% | 89.5%, 89.5% | 76.8%, 76.7% |
| 2 | 91.8%, 91.1% | 89.1%, 89.6% | 76.9%, 76.8% |

Eviction trackers are specified but not yet built. The specification gives each slice 16 eviction trackers beside the 48 request trackers (see [Appleby-LLC interface](doc/interface.rst), Trackers, retry and credit grants), and the RTL in this tree still puts EvictClean and WriteBack on request trackers. Until it follows:

* `test_trackers.test_eviction_beside_busy_request_trackers`, `test_trackers.test_evictions_while_resend_owed` and `test_trackers.test_slow_writebacks_hold_eviction_trackers` fail on both builds. The EvictClean and WriteBack wait for a request tracker, a WriteBack of a partition at its quota is refused, and a WriteBack's DataPull names a request tracker where the specification gives 48 to 63.
* The reference model reports the last two faults in every test that makes the slice refuse or pull a WriteBack, so other suites with WriteBacks fail on this RTL for the same reasons.

Weaknesses found and not yet mended:

* The one-holder proof (`make formal`, `trk_holder`) is a full proof at 8 trackers, but assumes that a victim is never a held line or another tracker's victim. That relation is checked on the trackers and the tag pipeline together only to 16 cycles from reset (`trk_victim`), at 8 trackers and 8 sets of 4 ways, and without walk operations or ECC. An unbounded proof of it by PDR was stopped after 9 minutes without a result, and k-induction would need helper properties that tie the directory, its write queue and the rows and busy ways in flight to the CAM entries, which are not written yet. Only its tag pipeline half, that a way busy with another tracker never takes a new line, is a full proof (`tagpipe_mask`). Simulation checks the whole relation in every test (`a_victim_free`, `a_line_owner`, `a_way_owner`). The tracker proof reads internal state of `apl_trk` through helper properties, which must follow changes to the trackers (see [Test plan](doc/test_plan.rst), Formal).
* A hart that holds a line when a double-bit directory error empties the line's way keeps its copy, and the slice no longer lists it. The specification states this (Errors).
* When one read finds double-bit errors in two or more ways of a row, every damaged way is written invalid and taken off the occupancy counters, but only the lowest of them is fenced and reported to the error log. The specification fences every damaged way while the fence table has room and logs every error. Injection through the ports reaches one way per row write, so only a flip in the RAM itself (`test_double_errors_one_row` in the tag pipeline unit) can show this. That test fills the fence table first, so it checks the counters and the written row but not the fencing.
* A double-bit data error on a read leaves the requester listed without a copy, because the directory entry was written as for a successful read. The specification states this, so inclusion holds (a listed hart without a copy is allowed), but the sharer vector is wider than needed until the hart is next snooped.
* The placement check of the reference model judges a fill or stash only against the lines of its set that later requests show were in the slice at the same time (see the test plan, Placement under random traffic). A line known only from its fill counts for nothing, because it may be a victim whose eviction has not yet shown at the ports.
* A read of a clean line without holders whose last memory write went through a writeback buffer entry that no later write has used may be a hit or a miss filled from that entry, and the ports do not tell which. The model then widens the line's ways, and the counter check accepts either outcome for that read and either partition for the line. The slice does fill such misses from the buffer after the write's response (a flushed line read after the walk and its write responses made no AXI read, and the MISS counter counted a miss). The specification (Memory port) allows this until a later write takes the entry, which the ports show only as a later AW with the same AWID.
* After a flush walk, the model takes a clean line without holders as invalid only if the line was placed before the walk started and its stored partition is the walk's. Other such lines stay S{} in the model until a later read settles them, or stay unsettled as above.
* A clean's write wait and a read's memory job share the memory port's 8 waiters. While every waiter holds a wait for slow writes of other lines, reads and waits of lines with nothing pending queue behind them (about 3,800 cycles in `test_errors.test_own_write_error_behind_waiters`, whose writes take 8,000 cycles). This is a performance limit, not a hang, because the waits end with the writes' responses.
* A read forwarded from a poisoned writeback buffer entry samples the poison mark at each beat's buffer read, so a POISON_CLEAR that lands between the two reads gives the error flag on beat 0 alone, where the specification gives it on both beats. The requester treats either flag as a failed read.
* A failed write is reported to the trackers one cycle after its response. A clean whose Comp is loaded in that cycle misses the report, which is correct, because that clean cannot have waited for the write (its Comp needs its write wait to end first), and the tracker checker (`a_clean_write_error`) checks only a Comp loaded after the cycle of the report, for a clean that had started before it.
* `test_random.test_random_placement` needs at least 10 victims matched to the request that evicted them, as a guard that the check applied. On the reduced build, seed 5036 matched 7 (other seeds 11 to 25), so a change of that test's seed or traffic can trip the guard without any fault.
* While a walk of a partition runs, and for 64 cycles after it reports DONE, the reference model lets that partition's requests be refused up to 8 trackers below its quota, because each walk operation holds a tracker against the partition. Its check that no request is refused below quota therefore cannot fail there for a quota of 8 or less.
* Two memory writes seen once each in runs with new seeds were not explained and did not come back after the reference model was changed, so no test holds them. In a run of `test_random_faults` with an earlier model, a write of line 0x272814 in slice 0 carried the line's data from before a Stash that had already been answered with Comp. The miss that made the write was decoded before the Stash and shared its set, so the write may be the eviction of that miss, served first as the specification allows, and the model may have failed to place it. In an early run of `test_flush.test_walks_stashes_quotas`, a write of line 0x4d66d2 was reported as unexplained when the case ran alone. Neither was traced to its cause.
* The outcome of a random case can depend on the cases that ran before it in the same simulation, and the error targets of `test_random_faults` come from the model's view of the traffic, so a model change can change what a seed of that test does.
* Mutation rows M14 and M27 are waived by argument (`dv/mutants/waivers.tsv`), which uses both waivers allowed. M14 changes only snoop fields that the specification lets the sender drive freely, so no test can catch it and the ports are not strictly equal. An equivalence proof of M27 was tried on `apl_evict` alone and did not finish.
* Line coverage counts Verilator's statement blocks. The random, model-check, performance, isolation and grid suites do not run in `make coverage`, nor do `stash`, `races`, `tagpipe`, `trk`, `trk_noquota` and the other reduced suites, so the coverage figures leave them out. The random and model-check suites were tried under `make coverage` and would each take about half an hour on Verilator, which is the aim for the whole CI run.
* Verilator reports SYNCASYNCNET once per reset net, at one synchronous use, and drops the report when that use is waived. The waivers for the checkers' `disable iff` and for the reset synchronizer can therefore hide a synchronous use of a reset in the design from the two full-build runs of `make lint`. The slice run reads no checkers and covers every unit, but not the logic of `apl_llc` itself.
* The testbench mesh returns its credits only after the block leaves reset, which the specification allows but does not require.
* `apl_regs.v` holds about 480 lines of logic, near the split guideline.
* The specification lets a partition flush walk take the last request tracker after waiting 15 cycles, also while grants hold the other 47, so with quotas past 48 and every partition owing, the head request and the resends behind it can wait for the whole walk (Design review, case 23). No test makes this case.
* The specification gives no bound on the release of an eviction tracker that a test can check, because its only bound counts from the transaction's own Comp, which follows the release (Design review, case 24).
* Two Stashes of lines in one set, each of which must move into the way that the other holds because of their targets' masks, wait for each other forever under the specification's placement rules (Design review, case 27). No test makes this case.
