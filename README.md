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
   | directory, RRIP,   |  |          | 2 write paths, SECDED,     |
   | apl_home_xfn       |  |          | apl_amo atomic ALU         |
   |                    |  |          +----^-----------------+-----+
   +----+----------^----+  |               | fill beats      | victim beats
        | starts   | CAM   |          +----+-----------------v-----+
   +----v----------+----+  |          | apl_mem  AXI4 master,      |
   | apl_trk 64 trackers|<-+          | writeback buffer (16),     |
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
* One endpoint of the chip's coherent protocol per slice, with REQ, RSP and DAT in and SNP, RSP and DAT out, 256-bit data flits and credits per channel. Every answer is taken only from the hart, and of the kind, that its tracker waits for, judged against the snoops and DataPulls that had left the slice when it arrived. Any other answer is dropped with its credit returned, and a dropped snoop answer is logged.
* MOESI home: ReadShared, ReadUnique, CleanUnique (with the rule for a hart that lost its copy), WriteBack with DataPull, EvictClean, forwarding of exclusive lines with deposit into O, the forwarded flag and its fallbacks, back-invalidation of every victim's sharers, and CleanShared, CleanInvalid and MakeInvalid by address, completed after the memory write response.
* A five-stage tag pipeline that accepts one operation per cycle, with a whole-row read-modify-write, a write queue, a bypass of registered rows and a same-set hold, and masked SRRIP victim choice.
* 48 request trackers and 16 eviction trackers per slice, with per-line serialization in arrival order across both classes, set and writeback-entry waits with race-free wakeups, reservation at decode, per-partition quotas of request trackers set over APB, RetryAck and CreditGrant with at most 47 grant reservations. EvictClean and WriteBack take an eviction tracker, are never refused and count against no quota, and a request that the tag pipeline completes at S4 frees its tracker at once while its Comp waits in a queue of four.
* Way partitioning: a 16-bit way mask per hart, updated by MaskUpdate in order behind the hart's earlier requests, with fills allocating only within the mask captured at decode.
* Line stash (`apl_stash`): a Stash pulls the producer's line, invalidates every private copy, writes the line dirty into the target's ways (in place on a hit inside them, moved on a hit outside them, allocated through the normal miss flow on a miss) and offers it to the target, which may accept or decline.
* Far atomics (`apl_amo`): an Atomic request has the home slice run a RISC-V AMO (SWAP, ADD, AND, OR, XOR, MIN, MAX, MINU, MAXU) of 4 or 8 naturally aligned bytes on its line. It takes a request tracker like a read, pulls its operand with DataPull at its first pass through the tag pipeline, takes every private copy away, reads, computes and writes the one beat in the slice, and returns the old value in AtomicData, leaving the line M with no holder. Malformed Atomics are answered at decode with an error Comp.
* Eight data banks behind one 32-byte read path and two 32-byte write paths, with SECDED on every 64-bit word. A read that finds a double-bit error in the slice copy gets CompData with the error flag, and its tracker takes the requester off the line before it is released: a line granted E is written invalid, one granted M stays M{} with its damaged copy, and a requester granted S leaves the sharers.
* An AXI4 master per slice with ARID per tracker and AWID per writeback entry, out-of-order reads, a 16-entry writeback buffer that forwards to later reads of the line, and a 32-entry pending-write table. A read or clean that finds a pending write of its line waits in its own tracker and is woken by the memory port's announcement of each write response, and a read with nothing pending goes from S4 to AR in 3 cycles.
* A miss issues its AXI read at its start also when its victim is dirty. Victim read-outs go ahead of hit reads on the data array's read path, and a fill beat or an inbound beat (WriteData, snoop data kept by the slice or Stash data) for a way whose victim beat has not been read out yet waits at the head of its queue.
* SECDED on directory ways, with a 4-entry fence table that takes every way of a row found with a double-bit error while it has room, and an 8-entry poisoned-line table for double-bit errors in lines written to memory and for lines whose memory write failed. An OKAY response to a later write of the line's sound data takes the line out of the table.
* A reset whose release passes a first stage in `apl_llc` and a second stage in each slice and in the register block, so that every unit leaves reset at the same edge and the release of each unit is timed from its own stage.
* A partition flush walk per slice, started over APB, that cleans or flushes the lines of one partition or of chosen ways alongside requests, using trackers by the same rules as requests.
* One APB4 register block with identification, configuration, the hart-to-partition map, the tracker quotas, a per-slice error log that drives `irq_o`, error injection of up to three bit flips into one or several ways of the next directory write or into the next data write, fence and poisoned-line clearing, partition flush controls, and per-slice, per-partition hit, miss and occupancy counters. Software sees the block through the register header `sw/apl_llc_regs.h`, from which the testbench also reads its offsets.
* Build options, each 1 by default. CI lints and tests the default build and the build with all four at 0.

| Option | At 0 the build leaves out | and then |
| --- | --- | --- |
| `STASH_EN` | `apl_stash` | every Stash gets an error Comp |
| `ECC_EN` | the check bits, encoders and checkers of the directory and data arrays, the fence table and the injection flips | the injection and fence registers read zero |
| `QUOTA_EN` | the per-partition tracker counts and quota checks of the allocation | no request is refused |
| `AMO_EN` | `apl_amo`, the data array's atomic job, the Atomic plan of the transition function and the trackers' operand and atomic steps | every Atomic gets an error Comp at decode |

## Release

The present release is 1.4. It has every feature above, far atomics included, and its known issues hold no case of data corruption or hang by a hart that keeps the protocol. They list missed targets, coverage shortfalls of single builds, limits of the checks, the error containment limits that the specification names and logs as uncontained (a memory write error while the poisoned-line table is full, and a hart's copy of a line whose directory way a double-bit error emptied), and what a hart that breaks its own obligations can still do to its own answers. `make pnr` passed on it with every sign-off check (see the results).

Release 1.4 brings back the ideal-clock figures of the slice and of `apl_data` at the test size, which the mends of releases 1.2 and 1.3 had slowed. The snoop collector clears and masks its expected harts from the decoded answer instead of looking the expectation up. The data array judges each DAT in beat against the records of every tracker at once, lets the beat's tracker number select last, and judges both read slots before the first-slot flag picks. Each change keeps the behaviour of release 1.3 at every port and register, and equivalence runs outside the tree showed it, except that the collector's error record now also loads in cycles where its flag is low. The full design's ideal-clock figure is worse than in release 1.3 (see the known issues).

Release 1.3 mends faults of release 1.2. A hart's SnpResp and SnpRespData to one snoop could both act, so the data of an answer that was not taken could reach the slice copy. The two channels are now judged together at arrival, and exactly one answer of a hart to a snoop acts. Two dropped snoop answers in one cycle are both counted by the error log. The tracker CAM's tail choice and the S4 decode were shortened, and the start records of the stash engine, the memory port and the eviction unit are loaded earlier, which brought the full design's ideal-clock figure from -273.7 ps to -131.6 ps.

Release 1.2 mends faults of release 1.1. The slice took an inbound answer by its tracker number alone, so a hart that was never asked could put its data into a line, complete a WriteBack, Stash or Atomic with it, or end a read's wait for its CompAck or a Stash's offer. Every answer is now taken only from the hart, and of the kind, that its tracker waits for, judged in the cycle of its arrival. A CleanShared or CleanInvalid queued behind another transaction of its line now gets err from a memory write of the line that fails after its decode. The reset release passes a second stage in each slice and in the register block and is timed by synthesis and layout, the layout drives and loads every port, and the inbound queue's assertion no longer fails on a correct hold bit.

Between releases 1.0 and 1.1 the slice gained far atomics (`apl_amo`, build option `AMO_EN`) and 16 eviction trackers beside its 48 request trackers. It holds the waits for pending writes in the trackers instead of the memory port's eight shared waiters, issues a miss's AXI read at its start beside a dirty victim, and precomputes the quota room and grant picks of the tracker allocation and the writeback buffer's next offers. It fences every damaged directory way of a row and logs each, puts a line whose memory write failed into the poisoned-line table, gives both beats of a forwarded read one error flag, takes a way mask and a third bit for error injection (`INJ_WAYS`, `INJ_BIT2`), and keeps the flush walk from holding the last unreserved tracker against the request at the head of the REQ buffer. A read that finds a double-bit error in the slice copy now takes its requester off the line before its tracker is released, an inbound beat for a dirty victim's way waits until the victim's read-out has read it, and an OKAY response to a write of a poisoned line's sound data takes the line out of the poisoned-line table. The first two closed cases that could lose or corrupt data after a double-bit error or behind a held read-out. Both streaming targets are met. The hit target is missed on one seed at the test size and the clean stream target on one seed at 2,048 sets, both outside CI (see the known issues).

## Using it

You need the programs listed in [Tools](tools/README.rst), which also says which tool runs each step. `.ci/run` installs the Python packages into `build/venv` and runs the CI targets.

| Command | What it does |
| --- | --- |
| `make lint test elab mutants formal coverage` | The CI targets (what `.ci/run` runs) |
| `make lint` | Verilator `-Wall` and slang on both shipped builds with the bound checkers, and Verilator on one slice, with the waivers in `rtl/lint.vlt` and `rtl/lint_slang.f` |
| `make test` | Every unit and top-level cocotb test on the simulator, ending with `N passed, N failed` (on fewer than four cores, all but the suites of `make test-long`) |
| `make test-long` | The nine longest suites, which `make test` leaves out on a machine of fewer than four cores (see [Test plan](doc/test_plan.rst), CI run) |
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
| Data path busy with uniform random hits from eight harts, at least 90% per slice | 90.9% and 91.8% | `make test` (`test_perf.test_hit_throughput`, DAT out flits per cycle) |
| AXI R busy with streaming misses, at least 90% | 90.9% and 91.0% | `make test` (`test_perf.test_stream`) |
| AXI R busy with half the victims dirty, at least 80% | 87.3% and 87.3% | `make test` (`test_perf.test_stream_dirty`) |
| Hart 0 hit rate with 4 ways while seven harts stream, at least 99% | 100.00% (1,339 reads, no AXI read) | `make test` (`test_isolation.test_isolation`) |
| Hart 0 mean read latency with the streams over without them, at most 1.2 | 15.06 / 15.01 cycles = 1.003 | `make test` (`test_isolation.test_isolation`) |
| Consumer reads needing no memory read in the ping-pong stash workload, at least 98% | 100.00% of 14,336 reads over 8 grids | `make test` (`test_stash_grid.test_stash_grid`) |

The three `test_perf` figures were also measured on two more seeds (`APL_PERF_SEED=1` and `2`), each from one run of `dv/run_tests.py perf` outside CI on the RTL before far atomics, slice 0 then slice 1. They were not repeated on the present RTL, where seed offset 0 gave the same three figures as before. The hit target is missed on seed offset 2 in slice 1 (see the known issues). The isolation and grid tests were not repeated on other seeds. Each `test_perf` test logs its figures as a row of this table (`README row:` in the log), and `--seed N` of `dv/run_tests.py` with N above 1 sets the offset when `APL_PERF_SEED` is not set.

| Seed offset | Data path busy (hits) | AXI R busy, clean | AXI R busy, dirty |
| --- | --- | --- | --- |
| 0 (as in CI) | 90.9%, 91.8% | 90.9%, 91.0% | 87.3%, 87.3% |
| 1 | 91.0%, 90.9% | 92.8%, 92.8% | 87.8%, 87.9% |
| 2 | 91.7%, 88.0% (missed) | 94.0%, 94.0% | 87.4%, 87.6% |

At the specification's slice size of 2,048 sets the three figures were measured once for each seed offset, outside CI, with `APL_PERF_SEED=K dv/run_tests.py perf --param SETS=2048`, on the tree before the read pass, the inbound hold and the poison clearing (each run about 32 minutes).

| Seed offset, 2,048 sets | Data path busy (hits) | AXI R busy, clean | AXI R busy, dirty |
| --- | --- | --- | --- |
| 0 | 98.8%, 98.8% | 90.8%, 91.1% | 87.2%, 87.2% |
| 1 | 98.2%, 98.6% | 95.7%, 95.7% | 87.0%, 87.2% |
| 2 | 99.0%, 96.0% | 89.6%, 89.3% (missed) | 87.1%, 87.2% |

Set `APL_STEPLOG=1` to have the three `test_perf` tests log the cycle of every step of one request in slice 0. The two stream tests also report the trackers of both classes held by request kind and the phases of a read miss (see [Test plan](doc/test_plan.rst), Throughput). The hit test also reports, for each slice over its measured window, the S0 cycles by use, the read starts by source, the idle DAT out cycles split by cause, the REQ flits and buffering, and the hart transactions waiting on the slice. A read miss of the clean stream takes 3.0 cycles from S4 to AR and holds its request tracker 91.7 and 95.0 cycles from decode to reservable, in slice 0 and slice 1.

The figures of this section, except where a row or paragraph names another run, come from one run of `.ci/run` on a clean clone of the present RTL (commit 7727f96, whose later commits change documents, and the data checker, which now takes its destination codes from the data array's header) with an empty HOME on this 8-core machine, which took 1,988 s while steps of `make pnr` shared the machine, and from the reruns named here. `make lint`, `make elab`, `make mutants` (43 of its 45 rows killed, 2 waived), `make formal` (7 of 7) and `make coverage` (every figure met or listed, 115 of 115 cover points hit) passed in it, and its `make test` passed 619 tests and skipped 34 that do not apply to the reduced build or to the unit benches without ECC (each with its reason). The long random, fault and error suites run as pieces side by side (see [Test plan](doc/test_plan.rst), CI run). The runs of the CI targets share make's job slots, one a core, and their limits count processor time. On two cores (`taskset -c 0,1`), where `make test` leaves nine long suites to `make test-long`, `.ci/run` took 6,276 s on an earlier tree.

| Check | Figure | Measured by |
| --- | --- | --- |
| Line coverage of the RTL, at least 90% | 99.8% merged (3,054 of 3,061), 99.8% in the default build, 96.6% in the reduced build. Every unit met 90% in every build and slice | `make coverage` |
| Branch coverage of the RTL, at least 90% | 99.9% merged (1,135 of 1,136), 99.8% in the default build, 93.0% in the reduced build. `apl_regs` (80.7%) and `apl_trk` (88.7%) in the reduced build miss 90% (see the known issues). The shared pieces met it in every build and slice | `make coverage` |
| Cover points of the test plan | 115 of 115 hit | `make coverage` |
| No two trackers hold one line | full proof, 5 request and 2 eviction trackers, 4 sets, with Atomics started, 43 s of processor time, assuming the victim relation of the next row, which it takes from the same check (`trk_lines`) that `trk_victim` asserts | `make formal` (`trk_holder`) |
| A victim is never a held line or another tracker's victim, on the trackers and the tag pipeline together | bounded proof, 15 cycles, 6 request trackers and 1 eviction tracker, 8 sets of 4 ways, with Atomics started (an Atomic reaches its job within the 15 cycles and its release only from cycle 19), without walk operations or ECC, 60 s of processor time | `make formal` (`trk_victim`) |
| Every snoop gets exactly one response | full proof, 2 trackers, 2 harts | `make formal` (`home_snoop`) |
| No fill or stash writes a way outside the mask or a way busy with another tracker | full proof, 8 sets of 16 ways, with and without ECC | `make formal` (`tagpipe_mask`, `tagpipe_mask_ecc`) |
| Mutation rows caught | 43 of 45 killed, 2 waived (see the known issues) | `make mutants` |

Synthesis runs at 480 MHz (2.083 ns) on ASAP7 with its SRAM macros (see [Synthesis and layout](tools/syn.rst)). Every row of the table below was measured on the present RTL (commit 7727f96, whose later commits change documents and a checker only). The gate-level test comes from a second run of that step of `make pnr`, because the first ran without the project's Python and found no cocotb.

| Run | Figure | Measured by |
| --- | --- | --- |
| Full default design, 8 slices of 2 MiB | 3.82 million cells (626,724 registers), no latch, setup met with 28 ps to spare by the layout estimate at the slow corner, and by +346.3 ps (slow) and +869.5 ps (fast) in the corner timing of the netlist, hold +31.5 ps (slow) and -21.2 ps (fast, left to layout to repair); -213.8 ps with ideal clocks and wires by fan-out alone (see the known issues) | `make synth` |
| Reset release in the full design | the first stage reaches the 9 second stages with setup slack +1,809.5 ps (slow) and +1,904.1 ps (fast) and hold slack +69.6 ps and +25.5 ps. From the second stages to their 181,242 reset pins on an ideal release net, recovery +1,914.6 ps and +1,951.0 ps, removal +11.8 ps and -11.9 ps (fast, left to the buffer tree of layout) | `make synth` |
| One slice at 256 KiB, routed | 528,801 nets extracted with no wiring fault at either corner, 0 router DRC violations, setup slack +157.8 ps (slow) and +751.9 ps (fast), hold slack +47.4 ps (slow) and +12.4 ps (fast) | `make pnr` |
| Reset release of the routed slice | one second stage reaches all 21,623 reset pins and no other source reaches any, recovery slack +769.5 ps (slow) and +1,395.4 ps (fast), removal slack +206.1 ps and +92.0 ps | `make pnr` (`pnr-signoff`) |
| Ports of the routed slice with their loads and driving cells | inputs: setup +157.8 ps (slow), hold +140.8 ps (fast); outputs: setup +409.0 ps (slow), hold +225.9 ps (fast) | `make pnr` (`pnr-signoff`) |
| Routed slice against its RTL | equivalent, through the synthesized netlist, with the 100 RAM macros and the reset wrapper compared at their pins | `make pnr` (`pnr-equiv`) |
| Gate-level test on `apl_llc` at the test size | `test_transitions.test_read_unique_rows` passed on the netlist | `make pnr` (`pnr-gates`) |
| Reset from an unknown state, every register starting unknown | every control output known in the 1,200 cycles after reset, on the routed slice and on the `apl_llc` netlist | `make pnr` (`pnr-reset-x`) |

Each unit and the slice were synthesized at the test size (`SETS=256`, `NUM_SLICES=2`) by `make synth-units` on the present RTL, and every one of them met the clock by the layout estimate and by the corner timing of its netlist. With ideal clocks and wires by fan-out alone, only the slice missed it (see the known issues). Slack is in ps, and hold at the fast corner is left to layout.

| Unit | Cells | Registers | Layout estimate | Ideal clocks | Hold, slow | Hold, fast |
| --- | --- | --- | --- | --- | --- | --- |
| `apl_ingress` | 16,912 | 3,587 | +69.0 | +155.0 | +44.3 | +11.5 |
| `apl_tagpipe` | 95,937 | 15,131 | +3.0 | +15.4 | +42.6 | +8.2 |
| `apl_home` | 19,343 | 4,306 | +6.0 | +200.9 | +53.8 | +13.4 |
| `apl_trk` | 132,667 | 22,662 | +1.0 | +52.9 | +52.7 | +13.0 |
| `apl_data` | 64,577 | 12,690 | +33.0 | +72.8 | +51.8 | +12.3 |
| `apl_amo` | 20,047 | 5,055 | +5.0 | +178.7 | +51.4 | +12.2 |
| `apl_mem` | 56,769 | 10,937 | +22.0 | +102.9 | +34.2 | +12.5 |
| `apl_evict` | 23,224 | 4,761 | +79.0 | +112.7 | +53.8 | +13.9 |
| `apl_stash` | 13,901 | 3,413 | +302.0 | +470.2 | +56.9 | +15.6 |
| `apl_maint` | 2,791 | 671 | +176.0 | +379.2 | +53.0 | +13.2 |
| `apl_regs` | 9,906 | 1,777 | +14.0 | +14.8 | +59.2 | +16.9 |
| `apl_slice` | 428,861 | 77,760 | +61.0 | -14.7 | +31.7 | -21.0 |

`make pnr` ran on the present RTL beside the CI run, and every check passed except the gate-level test, which was started without the project's Python (no `build/venv` and no `PYTHON` given) and found no cocotb. That step was run again with `PYTHON` set and passed, and `pnr-check` then passed with every check. The layout took 27 minutes beside the CI run and the gate-level test 23 minutes with its synthesis. `make synth` took about 10 minutes with its corner timing, which needs about 16 GB, and `make synth-units` about 9 minutes. The bound checkers bind to RTL modules and signals, so the gate-level test runs without them. The tools that run each step, and the times and settings of each check, are in [Tools](tools/README.rst) and [Synthesis and layout](tools/syn.rst).

## Known issues

The list below holds every failing test, missed target, feature not yet built and weakness known so far. Failing tests and coverage shortfalls are listed in `dv/known_failures.txt` too, so `make test` and `make coverage` run and report them without failing.

Missed targets and checks, with their best figures:

* `test_perf.test_hit_throughput` on seed offset 2 (`APL_PERF_SEED=2`, outside CI): DAT out busy 91.7% and 88.0% against at least 90% per slice, where seeds 0 and 1 meet it in both slices. Counted with `APL_STEPLOG=1`, the lost cycles of slice 1 come from the traffic of that seed. In the measured window slice 1 got 49.2% of the new requests, and slice 0 ran at the limit of its tag pipeline (a new request in 95.6% of cycles, the rest lost to same-set holds, tracker operations and a full directory write queue). Because a hart holds at most 16 requests and most of them waited on slice 0, S0 of slice 1 found nothing to take in 396 cycles (4.0%). The data array, victim read-outs, fills, DAT out credits, tracker availability and the REQ decode cost slice 1 at most 0.2% of cycles. A run of the seed with 32 requests a hart, in a copy of the testbench only, kept both slices fed and gave 90.7% and 89.6%. Slice 1 would reach the target on this traffic only if the same-set hold were nearly removed, which stays because forwarding the row of S4 into S3 cannot close at 480 MHz. At the specification's 2,048 sets the same seed gives 99.0% and 96.0% (see the throughput table of the results), so the target is met at that size. The same-set hold was not counted there.
* `test_perf.test_stream` on seed offset 2 at 2,048 sets (`APL_PERF_SEED=2 dv/run_tests.py perf --param SETS=2048`, outside CI, on the RTL before the read pass, the inbound hold and the poison clearing of this tree): AXI R busy 89.6% and 89.3% against at least 90%. The same seed at 256 sets gives 94.0% in both slices, and seed offsets 0 and 1 at 2,048 sets meet the target. Slice 0 had no request waiting for a tracker but received fewer requests than at 256 sets (0.895 REQ flits a cycle against 0.942), and why the harts sent fewer was not traced.
* With ideal clocks and wires by fan-out alone, the full design misses the clock by 213.8 ps (`make synth` on the present RTL), worst from the S4 request to the next sharers of a tracker entry (`tp_op_s4_q` to `fl_nsharers_q`). Release 1.3 gave -131.6 ps in the same run, so this figure is worse than the one stated before. Its failing paths lie in RTL that the present release did not change. With the collector's change alone the run gave -188.2 ps, worst in the collector's start path (`hm_fo_left_q` to `hm_all_sent_q`), and the two runs share none of their worst five paths. Synthesis repeats a run to the cell on the same RTL, but it trades spare time for area until its layout estimate is met, so a change in one unit moves the paths of units it does not touch. For example, `al_wait_q` of the tracker allocator, whose RTL has not changed since release 1.2, is at -14.4 ps in the slice run of release 1.2 and at -58.6 ps in that of release 1.3. Bringing the full design back to -131.6 ps would need repairs in units that this release left alone, and they were not made. At the test size (`make synth-units`) the slice misses by 14.7 ps, worst in the tag pipeline (`tp_set_q` to `tp_vic_sharers_s4_o`), against -57.3 ps for release 1.1, and `apl_data` alone meets it with +72.8 ps against +35.8 ps for release 1.1. Every run meets the clock by the layout estimate and by the corner timing of its netlist, and the routed slice meets it (`make pnr`).
* With the reset quota of 48, a partition whose trackers are all held has its reads refused with RetryAck rather than queued, so some REQ slots in the stream tests carry refused reads and resends, and grant reservations hold trackers for a round trip.
* Coverage shortfalls of single builds and slices (`make coverage`), against 90% for each. Every merged figure meets the target.
  * Branches (80.7%) of `apl_regs` in the reduced build. Error injection, fence clearing, the read-out of fenced ways and poisoned lines and the ECC error records are built without ECC but cannot be reached, which accounts for most of the missed branches. No reduced suite clears a poisoned-line entry in the way that one branch needs, and none of the coverage run drops two snoop answers in one cycle. Its lines (90.2%) meet the target.
  * Branches (88.7%) of `apl_trk` in the reduced build. The Atomic steps of the tracker entries are built only with `AMO_EN`, but the Atomic arm of the data job choice in the tracker flow is still built with `AMO_EN` at 0, and the later pass after a read of the slice copy with a double-bit error needs ECC, so neither can be reached there, beside the branches that only a Stash or the quotas reach.
  * The branches of the shared pieces in `rtl/common` met 90% in every build and slice in the last two runs, and their four lines were taken off `dv/known_failures.txt`, so a run that misses it again fails `make coverage`. The design's only FIFO over 4,096 bits, the DAT in buffer of `apl_ingress`, seldom holds more than two flits, so its RAM path in `apl_fifo` may not be taken in a single build or slice.
* A WriteBack from the listed owner releases its eviction tracker through its Comp and the release port, 5 cycles after the data unit reports its second beat written when no other tracker contends (5 to 6 cycles in `test_apl_trk.test_release_cycles`), rather than when the beat is written. A request completed at S4 while the Comp queue has room leaves its state and its line in the decision cycle D and D+1, and its count and free-list bit come back at the end of D+1 through a second release register, so it can be taken by a request decoded in D+3. The specification (Trackers, retry and credit grants) gives these cycles. Returning the count and free-list bit at the end of D was built and taken out again after two top-level cases failed with it (`test_flush.test_walks_stashes_quotas` case `walk_clean` and `test_random` case `mixed_g`). Rebuilt on the present RTL, both pass with it, and both failures were traced to the reference model. In `mixed_g` the model took the memory write of a victim that came before the queued Comp of an EvictClean completed at S4 as a second eviction, which the model has handled since. In `walk_clean` it left a flush walk's SnpInvalid on a line requested during the walk open, so the next clean walk reported the line, which the model now settles and `test_flush.test_clean_after_line_taken_during_flush` covers. The early return was not kept: it would make a tracker reusable one cycle sooner, and its timing cost was not measured.
* The specification bounds the release of an eviction tracker at 428 cycles with an RSP out credit, counted from port events. The tracker checker (`a_evict_release_bound`) checks the same figure from internal events, counting only the cycles in which RSP out has a credit and the tag pipeline takes an offered re-entry, so it does not check the specification's count exactly. The figure is the worst case of the re-entry, response and release ports, far above the 10 counted cycles measured at most in the unit tests. Holds of the tag pipeline between S1 and S4 are counted in it and have no bound of their own.

* `make model` runs through: its 10 checks pass and its 8 planted faults each give their counterexample (see [Model checks](doc/model_check.rst), Results). Each check runs on two threads with a limit of 1,200 s of processor time. The protocol core and stash checks have two harts, and each check leaves out what [Model checks](doc/model_check.rst), Cuts, lists. The pipeline default check, at full size, took 578 s of processor time, about the five minutes aimed at, because a cut to one set lost its planted fault. The figures come from a run at a load of 25 to 40, before a change of the script that only reads a stopped check's time from another line; the planted faults were run again after it. The protocol model has one partition, so it cannot show the hang that the limit of 47 grant reservations prevents, which only `test_trackers.test_grant_limit_quotas_past_48` covers. Neither model has a data error path.

Weaknesses found and not yet mended:
* Atomics of many harts on one word follow one another every 23.4 cycles in `test_atomics.test_contended_counter` (gaps of 23 to 26 cycles, measured as the window over the AtomicData flits in it), because each Atomic of the line waits for the release of the one before it (see [Appleby-LLC interface](doc/interface.rst), Measured targets). The specification sets no pass mark for it.
* The tracker proofs start Atomics. `trk_holder` covers an Atomic through its operand, its job with and without an error, the directory pass after it and its release, but plans no snoops or deposit for an Atomic hit. Within the 15 cycles of `trk_victim` an Atomic reaches its job but not its release.
* The protocol model's atomics check has one line, so an Atomic there never evicts a victim and its line is never evicted while it waits, and it leaves out the Atomic's error paths, its operation and offset and the answers at decode (see [Model checks](doc/model_check.rst)).
* After a double-bit error in an Atomic's beat, a line that was E stays M{} whatever its owner answered (design review row 48), because the slice keeps no record of whether it granted the owner E or M. A clean E line whose beat is damaged is therefore kept and later written to memory with the poisoned-line mark, although memory held good data.
* A DJK_AMO job that carries an error (a fenced miss or a failed fill) holds a read slot of the data array until its bank is free, although it reads nothing.

* A victim read-out waits for a free slot of the data array's read path. When both slots hold hit reads that wait for DAT out credits, the read-out waits for DAT out, and a fill beat held for it keeps RREADY low for every read of the slice until then. The data unit bench shows the wait (`test_apl_data.test_readout_ahead_of_hit_reads`, no read-out beat while DAT out is stalled). It cannot deadlock, because DAT out does not wait for fills. An inbound beat held for a read-out (WriteData, snoop data kept by the slice or Stash data for the victim's way) stops the data array's DAT in queue, so the DAT in flits of every tracker wait behind it (`test_apl_data.test_inbound_waits_for_readout`). That cannot deadlock either, because DAT out waits for neither fills nor DAT in, and a tracker sends its DataPull only once the read-out job is in the data array. The data checker's `a_dat_in_progress` does not count the cycles in which the head beat waits for its read-out, so a read-out that never came would be found only by a test's time-out.
* The one-holder proof (`make formal`, `trk_holder`) is a full proof at 5 request and 2 eviction trackers, but assumes that a victim is never a held line or another tracker's victim. At 8 request trackers its induction step ran past the limit. Its 7 trackers share one group of the issue arbiters, so the arbitration between groups is checked only in simulation. The victim relation is checked on the trackers and the tag pipeline together only to 15 cycles from reset (`trk_victim`), at 6 request trackers, 1 eviction tracker and 8 sets of 4 ways, and without walk operations or ECC. With eviction trackers a 16th cycle did not fit within the limit. An unbounded proof of it by PDR was stopped after 9 minutes without a result, and k-induction would need helper properties that tie the directory, its write queue and the rows and busy ways in flight to the CAM entries, which are not written yet. Only its tag pipeline half, that a way busy with another tracker never takes a new line, is a full proof (`tagpipe_mask`). Simulation checks the whole relation in every test (`a_victim_free`, `a_line_owner`, `a_way_owner`). The tracker proof reads internal state of `apl_trk` through helper properties, which must follow changes to the trackers (see [Test plan](doc/test_plan.rst), Formal).
* A hart that holds a line when a double-bit directory error empties the line's way keeps its copy, and the slice no longer lists it. The specification states this (Errors).
* Fencing of several damaged ways of one row is checked by the tag pipeline unit bench (`test_double_errors_one_row` and `test_injected_ways`), by the checkers (`a_damaged_fenced`, `a_fenced_in_way_order`, `a_report_fenced`, `a_log_recount`) and at the top level by `test_integrity.test_dir_double_error_row`, which injects into two and three ways of a row through `INJ_WAYS` and reads the fence table, the log and `ERR_COUNT` after each row. The write and read branches of `INJ_WAYS` in `apl_regs` are not reached in `make coverage`, which was not run again.
* The placement check of the reference model judges a fill or stash only against the lines of its set that later requests show were in the slice at the same time (see the test plan, Placement under random traffic). A line known only from its fill counts for nothing, because it may be a victim whose eviction has not yet shown at the ports.
* A read of a clean line without holders whose last memory write went through a writeback buffer entry that no later write has used may be a hit or a miss filled from that entry, and the ports do not tell which. The model then widens the line's ways, and the counter check accepts either outcome for that read and either partition for the line. The slice does fill such misses from the buffer after the write's response (a flushed line read after the walk and its write responses made no AXI read, and the MISS counter counted a miss). The specification (Memory port) allows this until a later write takes the entry, which the ports show only as a later AW with the same AWID.
* After a flush walk, the model takes a clean line without holders as invalid only if the line was placed before the walk started and its stored partition is the walk's. Other such lines stay S{} in the model until a later read settles them, or stay unsettled as above.
* The reference model judges a flush walk at the poll of `FLUSH_STATUS` that reads DONE, up to about 64 cycles after the walk ends, so a walk that ended before its last SnpInvalid was answered, with the answer inside that window, would not be caught. The model checks a line requested during a flush walk for being left valid once every operation on it has ended and no fill has placed it since the walk started.
* `test_flush.test_clean_after_line_taken_during_flush` assumes that the walk has not yet reached the line's set when the second hart's ReadUnique is served. If the walk got there first, the line would be refilled and stay valid, which is correct, and the test would fail with a message that the hart still holds the line.
* A read or a clean that finds a pending write of its line waits in its own tracker and sends its memory job again after the memory port announces a retirement of the line. The woken job passes the tracker issue port and the three job cycles again, so such a read reaches AR 9 cycles after the B response, where the shared waiters of the memory port took 4. Only a read whose line has a write still pending and no forwarding entry waits this way.
* A cancelled write leaves the pending-write table one cycle after the cancel is taken, and the write response pipeline stalls for that cycle, so that the port announces at most one retirement a cycle.
* The memory port unit bench sweeps a retirement across the cycles around a waiting job's lookup (`test_retire_in_wait_window`) with flush waits only. Reads take the same lookup and answer, but no read was swept, and the unit bench shows a job woken by the older of two writes waiting again only with flush waits, because a read of such a line forwards from the younger write's buffer entry.
* `test_random` cases `mixed_j` and `mixed_k` failed on this change before two faults of the reference model were mended: it closed a victim's back-invalidation before the SnpInvalid to a hart with a queued EvictClean, which the slice may send later, and it took the write of an eviction that it had just moved behind a request as a new silent victim. Both cases pass with the mended model. Neither ordering has a directed test, so only these random cases reproduce them.
* `test_evictions.test_victim_behind_busy_read_path` cannot see at the ports whether a fill was held behind its victim's read-out. It checks the fill and the victim's memory write in every round, and the data checker (`a_fill_after_readout`, `a_readout_before_fill`) checks the order itself. `test_evictions.test_write_response_beside_read_lookup` measures its distances from the decode cycle that the reference model infers from the REQ credit, which is exact only while no earlier credit is owed, as in that quiet test.
* A forward from the writeback buffer decides its error flag from the poisoned-line table 2 cycles after the memory port takes the read's job, so a failure answered 1 to 3 cycles before that decision may not set the flag. The buffer entry holds the newest data of the line, and the specification allows either flag for a read decoded before the failed response.
* A memory write answered with SLVERR or DECERR while the poisoned-line table is full is logged, but its line does not enter the table, so a later read of the line from memory gets the older data without err. The specification names this case an uncontained error.
* An OKAY response takes a line out of the poisoned-line table only when its write carried sound data. A write that carried a line read with a double-bit error never removes it, and neither does a write of sound data answered after a later write of the line with such a copy was decided. A forward from the writeback buffer that decides its flag in the cycle of the removal still gets err, which the specification allows for a read decoded before the response. The memory port unit bench checks the table against its model every cycle (`test_read_around_good_write`, `test_removal_beside_good_write`), and `a_pz_okay_report`, `a_pz_okay_leaves` and `a_ar_after_good_clean` run in every test. `test_errors.test_poison_cleared_by_good_write` reads the line 5 to 11 cycles after the response, so only the unit bench sweeps the cycles in which the line leaves the table.
* The reference model lets a read that arrived before the OKAY response of a sound write of a poisoned line carry err even when it was decoded after the response, and lets a read from memory decoded before that response carry err although its AR came after it, where the specification forbids both.
* A cancel holds the write response pipeline for one cycle, and cancels can come in consecutive cycles, so the bound of 7 cycles for a failed write's line to enter the poisoned-line table, and for a good write's line to leave it, is not guaranteed by construction. `a_fail_prompt` checks the failed side in simulation, and no assertion bounds the removal.
* The reference model knows of a damaged slice copy only from the test that injects it, and a damaged dirty copy whose values the test does not name is reported as a wrong memory write when it is evicted.
* A read from memory is marked poisoned by a lookup of the poisoned-line table and of the line entering it in the same cycle, when its AR leaves. A failed write's line enters the table a few cycles after its B response, which the memory port checker bounds at 6 cycles to the report (`a_fail_prompt`), and the checker also checks the mark of every AR after a failed response of its line (`a_ar_after_fail_poisoned`). The memory port unit bench sweeps the failed response around a read job (`test_apl_mem.test_read_around_failed_write`), which found the one cycle that the RTL missed before.
* The memory port unit bench takes the cycle in which a failed write's line enters the poisoned-line table from the port's own failed-write report, so only the bound of `a_fail_prompt` and the report deadline of the bench (12 cycles) check that timing. For a forward, the bench cannot see the cycle of the first buffer read, so it accepts either flag on beat 0 when the entry's mark changed between the forwarding decision and beat 0, and checks only that beat 1 repeats it.
* A failed write is reported to the trackers one cycle after its response. A clean whose Comp is loaded in that cycle misses the report, which is correct, because that clean cannot have waited for the write (its Comp needs its write wait to end first), and the tracker checker (`a_clean_write_error`) checks only a Comp loaded after the cycle of the report, for a clean that had started before it.
* While a walk of a partition runs, and for 64 cycles after it reports DONE, the reference model lets that partition's requests be refused up to 8 trackers below its quota, because each walk operation holds a tracker against the partition. Its check that no request is refused below quota therefore cannot fail there for a quota of 8 or less.
* A Stash that finds its line in M{} with no holders sends the same messages as a Stash of a line that is not in the slice, and it does not wait for a memory write of its line. The ports therefore do not tell whether the line was evicted before the Stash was served, which the specification allows, or while the Stash held it, which it forbids. The reference model takes a write of the line that comes while the Stash holds it as the first and expects the data from before the Stash, so only the tracker checker (`a_victim_free`, a victim is never a held line) would catch the second. After the Stash has ended, the model places such a write ahead of it only if the write carries the data from before the Stash and no later request has acted on the line, and it would report a write held back past a later request, which the specification allows too. `test_flush.test_walks_stashes_quotas` case `stash_wb` (seed 1016) and `test_random` case `mixed_l` (seed 1022) failed on writes of this kind before the model placed them, and pass on the present RTL (see the test plan, Runs on new seeds). A write of line 0x272814 in `test_random_faults`, which carried the line's data from before a Stash already answered with Comp, was seen once with an earlier model and did not come back in the runs on new seeds. It is of the same kind, but was not run again.
* The outcome of a random case can depend on the cases that ran before it in the same simulation, and the error targets of `test_random_faults` come from the model's view of the traffic, so a model change can change what a seed of that test does. The random, fault and error suites run as pieces side by side in CI (see [Test plan](doc/test_plan.rst), CI run), so a case now follows fewer cases than before, and each piece was run once after the split.
* Mutation rows M14 and M27 are waived by argument (`dv/mutants/waivers.tsv`), which uses both waivers allowed. M14 changes only snoop fields that the specification lets the sender drive freely, so no test can catch it and the ports are not strictly equal. An equivalence proof of M27 was tried on `apl_evict` alone and did not finish.
* Line coverage counts Verilator's statement blocks. The random, model-check, performance, isolation and grid suites do not run in `make coverage`, nor do `stash`, `races`, `tagpipe`, `trk`, `trk_noquota` and the other reduced suites, so the coverage figures leave them out. The random and model-check suites were tried under `make coverage` and would each take about half an hour on Verilator, which is the aim for the whole CI run.
* Verilator reports SYNCASYNCNET once per reset net, at one synchronous use, and drops the report when that use is waived. The waiver for the checkers' `disable iff` can therefore hide a synchronous use of a reset in the design from the two full-build runs of `make lint`. The slice run reads no checkers and covers every unit, but not the logic of `apl_llc` itself.
* The line of a Stash that waits for a way can be evicted by another miss or Stash in its set (see [Appleby-LLC interface](doc/interface.rst), Stash). Its holders then get SnpInvalid and dirty data is written to memory, although the Stash will replace the line. In `test_stash.test_stash_relocation_swap` one of the two lines is written each time, and in `test_stash.test_stash_relocation_chain` one or two of the three. Emptying the line's way with SnpMakeInvalid before the Stash waits would save that write, but it needs a tracker step that turns an active tracker back into a waiting one, and it was not built.
* The testbench mesh returns its credits only after the block leaves reset, which the specification allows but does not require.
* After the walk takes the last unreserved tracker by its wait, it cannot take another last unreserved tracker that way until a request other than a granted resend takes a tracker, or the walk takes one while another is free. With the REQ buffer empty and one unreserved tracker free, the walk therefore waits for a second tracker to come free. This follows from the rule and was not probed by a test.
* `test_atomics.test_reset_mid_atomics` and `test_atomic_races` passed on runner seeds 1 to 20 of both builds outside CI (`dv/run_tests.py atomics atomics_reduced --filter test_reset_mid_atomics --seed N` and `dv/run_tests.py atomic_races atomic_races_reduced --seed N`), after a fault of the reference model that failed seeds 3, 8 and 16 of the reset test was mended (it took the first value read after reset as memory's value when an Atomic with an unknown old value had changed the slice copy). The FIFO checker failure of the data array's inbound queue (`a_in_hold` on `g_slice[0].u_slice.u_data.u_in_q`) seen once with runner seed 2 came from the assertion, which required the entry's looked-up hold bit to stay put while the beat waited. The queue's checker now lets that bit change, and the data checker requires every other bit of a waiting entry to hold (see [Test plan](doc/test_plan.rst), Runs on runner seeds).
* `apl_regs.v` holds about 510 lines of logic, near the split guideline, after `INJ_WAYS` and `INJ_BIT2` added 16 each.
* `test_evictions.test_evict_twice_forward` passed in all 16 rounds on the RTL from before only the newest buffer entry of a line forwarded it, with the entry of the first write still holding the line in 15 of them. A longer run of the test there, with 62 more rounds that read the line 0 to 30 cycles after the fill that evicts it the second time, with and without the write responses held, passed as well. The test has therefore not shown the fault that the change mends. It fails when a read returns the data of an older entry.
* `test_errors.test_poison_clear_during_read` with a double-bit data error gave both beats the same flag at every offset of the clear from 21 cycles before beat 0 to 25 cycles after it, with beat 1 right behind beat 0 and 16 cycles behind it, on the RTL from before both beats were given one flag. A run with reads of other harts hitting the slice during the sweep saw no split either. The split that the earlier RTL was said to make was therefore not reproduced, and the test shows only that the present RTL keeps one flag. The variant with a failed write could not run on that RTL, which did not poison such lines.
* A directory injection flips at most two positions, because the tag pipeline takes two. With `THREE` set, `BIT2` replaces a position that flips nothing or repeats `BIT0`, so only three distinct positions inside one way entry lose `BIT2`, an outcome that the specification leaves open. No top-level test sets `THREE` for the directory.
* The reference model requires the error flag only on fills of lines that a failed write surely put in the poisoned-line table. When the table may have been full, or a Stash or MakeInvalid of the line was decoded within 8 cycles of the failed write's response, the flag is allowed but not required. Fills of lines poisoned by double-bit data errors must fail only in the tests that poison them.
* An Atomic that finds its line in M{} with no AXI read may have been filled from the writeback buffer after an eviction chosen before it, and only that eviction's memory write, which can come later, shows it. The reference model takes the first memory write of the line after such an Atomic as that eviction when it carries the value from before the Atomic, so that write alone cannot show a lost atomic update. A later read of the line still checks the Atomic's value.
* The ports show no order between an Atomic's DataPull, its snoops and its AXI read, so the reference model checks that the DataPull comes exactly once and before the AtomicData, but not that it comes at the Atomic's first pass. It knows of a double-bit error in an Atomic's beat only from the test that injects it.
* A failed write is reported to the trackers 3 cycles after its B response when the memory port's error take is free, and a CleanShared or CleanInvalid counts reports from the fourth cycle after its decode. When the error take waits (failed writes back to back with read errors, or a cancel), the report comes later, so a clean decoded just before such a B response can get Comp with err, which the specification does not give it. No test reaches that timing.
* A beat 0 of SnpRespData with no beat 1 is dropped without a log record, because the data array reports an answer on its last beat. A second snooped hart whose SnpRespData is dropped because its tracker holds another hart's beat 0, which breaks the private cache's obligations, leaves its tracker waiting for that hart's answer unless the hart also sends a SnpResp.
* The check of a DAT in beat or SnpResp at arrival assumes one outstanding snoop per tracker and hart, which the collector keeps. The ingress unit bench's `test_answers_checked_at_arrival` could fail on the RTL before the check only for the missing ports, and the WriteData half of `test_apl_data.test_answers_early_at_arrival_dropped` did not catch the fault there. The top-level `test_stray_answers.test_early_snoop_answer` and `test_early_write_data` did, with and without the held DAT in queue. `test_early_write_data` forges beats for the eviction trackers that a WriteBack takes in that test, and covers a WriteBack only, not a Stash.
* The random phase of `test_stray_answers.test_random_strays` forges from the 24 harts outside the traffic, which are never snooped and never get a DataPull, with about 140 strays over 960 operations.
* The port loads and driving cells of the layout assume 100 um of wire to a mesh router and 150 um to the memory controller and the APB bridge, not figures from a chip floorplan.
* Before layout the release of every second reset stage is timed on an ideal release net (`make synth`), so those figures show that the paths are constrained, not how a buffer tree behaves. The slice's tree is built and timed by `make pnr`. The register block is not laid out, so the tree of its 1,776 reset pins is left to the top-level layout.
* The equivalence of the synthesized slice and its RTL compares the reset wrapper `apl_rst_release` at its pins, as it does the RAM macros, because the equivalence checker does not pair a register that drives asynchronous clears. The routed netlist is proven equal to the synthesized one register by register, and the wrapper's single register is checked by the reset tests and by the reset run from an unknown state.
* The CI targets share make's job slots, one a core, and the simulator counts as one job, although it starts a thread for each core and at times uses more than one. On fewer than four cores, `make test` leaves nine suites to `make test-long`, outside CI (see [Test plan](doc/test_plan.rst), CI run).
