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
| `make coverage` | Chosen suites on Verilator with line and branch coverage, merged and reported per unit with the cover points of the test plan (see [Test plan](doc/test_plan.rst), Coverage) |
| `make model` | The Murphi models of the protocol and the tag pipeline (outside CI, see [Model checks](doc/model_check.rst)) |
| `make synth`, `make synth-units`, `make pnr` | Synthesis of the full design, synthesis of each unit, and layout of one slice with its sign-off checks: timing at both corners, equivalence of the routed netlist and the RTL, one top-level test on a netlist and reset from an unknown state (outside CI, see [Synthesis and layout](tools/syn.rst)) |

The file lists are `rtl/apl_llc.f` for the design and `rtl/sim.f` for the RAM macro models used in simulation. Define `APL_SYNTH_MACROS` to tile the ASAP7 SRAM macros in the RAM wrappers instead of behavioral arrays. [Test plan](doc/test_plan.rst) describes the stash tests, the grid workload, the proofs and the coverage run.

The repository holds `rtl/` (one folder per unit, `rtl/include/` for the shared localparams), `dv/` (checkers, the Python testbench in `dv/tb`, top-level tests in `dv/tests`, unit testbenches in `dv/units`, the mutation table in `dv/mutants`, the proof harnesses in `dv/formal`, the coverage run in `dv/cover`), `doc/`, `model/`, `sw/` (the register header), `syn/` and `tools/`.

## Results

Each figure below names the make target that measured it. Tests run two slices of 256 KiB and eight harts, with 72 cycles of memory latency on reads and writes. The first three rows are per slice (slice 0, then slice 1).

| Target | Figure | Measured by |
| --- | --- | --- |
| Data path busy with uniform random hits from eight harts, at least 90% per slice | 91.4% and 92.9% | `make test` (`test_perf.test_hit_throughput`, DAT out flits per cycle) |
| AXI R busy with streaming misses, at least 90% | 86.0% and 85.6% (missed) | `make test` (`test_perf.test_stream`) |
| AXI R busy with half the victims dirty, at least 80% | 74.9% and 75.0% (missed) | `make test` (`test_perf.test_stream_dirty`) |
| Hart 0 hit rate with 4 ways while seven harts stream, at least 99% | 100.00% (1,147 reads, no AXI read) | `make test` (`test_isolation.test_isolation`) |
| Hart 0 mean read latency with the streams over without them, at most 1.2 | 15.04 / 15.01 cycles = 1.002 | `make test` (`test_isolation.test_isolation`) |
| Consumer reads needing no memory read in the ping-pong stash workload, at least 98% | 100.00% of 14,336 reads over 8 grids | `make test` (`test_stash_grid.test_stash_grid`) |

Set `APL_STEPLOG=1` to have the three `test_perf` tests log the cycle of every step of one request in slice 0. The last `make test` run, on the RTL of this landing, passed 253 tests, skipped 7 that do not apply to the reduced build (each with its reason) and listed 2 known failures. `.ci/run` on a clean clone with an empty HOME took 1,071 s on this 8-core machine, against an aim of half an hour for the six CI targets.

| Check | Figure | Measured by |
| --- | --- | --- |
| Line coverage of the RTL, at least 90% | 99.5% (2,470 of 2,483), every unit at 96.7% or more | `make coverage` |
| Branch coverage of the RTL, at least 90% | 98.1% (855 of 872), every unit but the shared pieces (85.7%, see the known issues) at 90.9% or more | `make coverage` |
| Cover points of the test plan | 73 of 73 hit | `make coverage` |
| No two trackers hold one line | bounded proof, 20 cycles, 8 trackers with at most 4 in use | `make formal` (`trk_holder`) |
| Every snoop gets exactly one response | full proof, 2 trackers, 2 harts | `make formal` (`home_snoop`) |
| No fill or stash writes a way outside the mask | full proof, 8 sets of 16 ways, with and without ECC | `make formal` (`tagpipe_mask`, `tagpipe_mask_ecc`) |
| Mutation rows caught | 28 of 30 killed, 2 waived (see the known issues) | `make mutants` |

Synthesis runs at 480 MHz (2.083 ns) on ASAP7 with its SRAM macros (see [Synthesis and layout](tools/syn.rst)).

| Run | Figure | Measured by |
| --- | --- | --- |
| Full default design, 8 slices of 2 MiB | 3.17 million cells (534,716 registers), no latch, setup met with 16 ps to spare by the layout estimate at the slow corner, and by +368.7 ps (slow) and +872.0 ps (fast) in the corner timing of the netlist, hold +31.2 ps (slow) and -21.4 ps (fast, left to layout to repair); -263.6 ps with ideal clocks and wires by fan-out alone (see the known issues) | `make synth` |
| One slice at 256 KiB | setup met by the layout estimate (+8 ps), +211.4 ps (slow) and +798.1 ps (fast) in corner timing; worst ideal-clock slack -157.6 ps, on the quota input port's budget into the tracker allocation, a path that is register to register in the full design | `make synth-unit UNIT=apl_slice` |
| Tag pipeline at 256 KiB | worst ideal-clock slack -65.6 ps, in the write-queue bypass of the directory | `make synth-unit UNIT=apl_tagpipe` |
| One slice at 256 KiB, routed | every net routed (437,976), 0 router DRC violations, setup slack +126.4 ps (slow) and +751.4 ps (fast), hold slack +41.6 ps (slow) and +8.1 ps (fast) | `make pnr` |
| Routed slice against its RTL | equivalent, through the synthesized netlist, with the 100 RAM macros compared at their pins | `make pnr` (`pnr-equiv`) |
| Gate-level test on `apl_llc` at the test size | no verdict, time limit reached (see the known issues) | `make pnr` (`pnr-gates`) |
| Reset from an unknown state, every register starting unknown | every control output known in the 1,200 cycles after reset, on the routed slice and on the `apl_llc` netlist | `make pnr` (`pnr-reset-x`) |

`make synth` ran on the RTL of this landing. The two unit runs were made on it without two of its changes: the holder's directory update that a damaged way now drops (a few gates in `apl_tagpipe_decide`) and the separate drop event of a relocation's old way (one more port from the tag pipeline to the occupancy counters). `make synth-units` was not run on all units for this landing. `make pnr` ran on the RTL of this landing, on a machine that other runs kept busy, in about 2.5 hours, of which layout took 99 minutes. The bound checkers bind to RTL modules and signals, so the gate-level test runs without them. The tools that run each step, and the times and settings of each check, are in [Tools](tools/README.rst) and [Synthesis and layout](tools/syn.rst).

## Known issues

The list below holds every failing test, missed target, feature not yet built and weakness known so far. Failing tests and coverage shortfalls are listed in `dv/known_failures.txt` too, so `make test` and `make coverage` run and report them without failing.

Missed targets (second attempt, so each stands with its best figure):

* `test_perf.test_stream`: AXI R busy 86.0% and 85.6% on the landed RTL, against at least 90%. The best figure, 87.9% and 88.0%, came with requests handed to S0 in their decode cycle. That hand-off was tried again in this work (87.0% and 87.2%) but brought slice 0's hit figure down to 90.7%, so the one-cycle decode queue stays. Trackers are the limit: a streaming read holds its tracker for 96 to 101 cycles from decode to the next reservation, against the plan's budget of about 88, and each clean eviction from a hart holds a reservation until its Comp. About 3 cycles remain from S4 to the memory job and 3 to 5 from CompAck to the next reservation.
* `test_perf.test_stream_dirty`: AXI R busy 74.9% and 75.0% on the landed RTL, against at least 80%, with a best figure of 77.0% and 76.9% (76.5% and 76.6% with the hand-off in this work). The victim read-out runs alongside the memory read, and the tracker does not wait for the victim's write response. The rest is the same tracker limit, plus the trackers that WriteBacks hold through their DataPull and write data.
* Coverage of the branches of the shared pieces in `rtl/common`: 85.7% against 90% (`make coverage`), because no suite of the coverage run pushes an entry into the RAM of a FIFO over 4,096 bits. Every other unit, and the RTL as a whole, meets both coverage figures.
* Timing with ideal clocks and wires by fan-out: the full design misses 480 MHz by 263.6 ps (`make synth`), on the path from the S4 operation register of the tag pipeline (a writeback buffer claim) to the free-entry pick of the memory port (`mem_free_id_q` in `apl_mem_wbb`). The layout estimate and the corner timing meet the clock. Inside one slice (`make synth-unit UNIT=apl_slice`), apart from the quota input port's budget, the worst such paths also end in the memory port, at the same pick (-152.4 ps from the claim and -96.5 ps from the write-data forwarding queue) and at the poisoned-line table's insert.

The hit target is met on the landed RTL (91.4% and 92.9%), but by a small margin in slice 0, which measured between 89.4% and 92.3% on the RTL states of this work.

Checks without a result yet:

* The gate-level test of `make pnr` (`test_transitions.test_read_unique_rows` on the `apl_llc` netlist at the test size) has no verdict on this RTL. Its run passed the rows I, S{} and S{X} in the first 19 minutes (3.8 of the 10.3 us that it simulates) but runs into its time limit of 2,400 s, which is now 7,200 s. Every other check of that run passed. The runner and the netlist's file list were tried on the RTL beforehand and read a failed test as a failure.

Weaknesses found and not yet mended:

* The one-holder proof (`make formal`, `trk_holder`) is bounded to 20 cycles from reset with at most 4 of 8 trackers in use, and assumes that a victim is never a held line or another tracker's victim. That relation between the tag pipeline and the trackers is checked in simulation (`a_line_owner`, `a_way_owner`), not proven, and no proof covers the two units together.
* A hart that holds a line when a double-bit directory error empties the line's way keeps its copy, and the slice no longer lists it. The specification states this (Errors). A double-bit error on a second way of the same row is not taken off the occupancy counter, because only the first damaged way raises the lost-line event.
* A double-bit data error on a read leaves the requester listed without a copy, because the directory entry was written as for a successful read. The specification states this, so inclusion holds (a listed hart without a copy is allowed), but the sharer vector is wider than needed until the hart is next snooped.
* The reference model checks stash and fill placement under random traffic only where a victim's back-invalidation names a tracker, so victims without holders (M{} and S{}) are not checked, and a hit on such a line widens its allowed ways. Where a walk's operation and a hart's own clean of the same kind meet on a line, the model accepts either reading of the snoops and writes, and in one such case keeps the line as S{} where it is invalid. `test_flush_under_traffic` settles a few reads of clean lines with the MISS counter, which is itself under test.
* ERR_COUNT saturation at 0xFFFF is not tested.
* Mutation rows M14 and M27 are waived by argument (`dv/mutants/waivers.tsv`), which uses both waivers allowed. M14 changes only snoop fields that the specification lets the sender drive freely, so no test can catch it and the ports are not strictly equal. An equivalence proof of M27 was tried on `apl_evict` alone and did not finish.
* Line coverage counts Verilator's statement blocks, and the figures are merged over instances and over both builds, so a gap in one slice or one build alone does not show. The random, model-check, performance, isolation and grid suites do not run in `make coverage`.
* A REQ credit can trail the decode of the request that it frees by more cycles than the credit logic seems to allow by reading (a port measurement saw up to 171 cycles after the request's first response). The specification sets no bound, and the credit-grant check of the testbench relies only on what the ports prove.
* Verilator reports SYNCASYNCNET once per reset net, at one synchronous use, and drops the report when that use is waived. The waivers for the checkers' `disable iff` and for the reset synchronizer can therefore hide a synchronous use of a reset in the design from the two full-build runs of `make lint`. The slice run reads no checkers and covers every unit, but not the logic of `apl_llc` itself.
* The testbench mesh returns its credits only after the block leaves reset, which the specification allows but does not require.
* `apl_regs.v` holds about 480 lines of logic, near the split guideline.
