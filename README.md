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
| `make lint test elab mutants` | The CI targets (what `.ci/run` runs) |
| `make lint` | Verilator `-Wall` and slang on both shipped builds with the bound checkers, and Verilator on one slice, with the waivers in `rtl/lint.vlt` and `rtl/lint_slang.f` |
| `make test` | Every unit and top-level cocotb test on the simulator, ending with `N passed, N failed` |
| `make elab` | Synthesis lint of the whole design, refusing latches, loops and undriven or multiply driven nets |
| `make mutants` | The mutation check of the units listed in `dv/mutants/run.py` (see `dv/mutants/mutants.tsv`) |
| `make model` | The Murphi models of the protocol and the tag pipeline (outside CI, see [Model checks](doc/model_check.rst)) |
| `make synth`, `make synth-units`, `make pnr` | Synthesis of the full design, synthesis of each unit, and layout of one slice (outside CI, see [Synthesis and layout](tools/syn.rst)) |

The file lists are `rtl/apl_llc.f` for the design and `rtl/sim.f` for the RAM macro models used in simulation. Define `APL_SYNTH_MACROS` to tile the ASAP7 SRAM macros in the RAM wrappers instead of behavioral arrays. [Test plan](doc/test_plan.rst) describes the stash tests and the grid workload.

The repository holds `rtl/` (one folder per unit, `rtl/include/` for the shared localparams), `dv/` (checkers, the Python testbench in `dv/tb`, top-level tests in `dv/tests`, unit testbenches in `dv/units`, the mutation table in `dv/mutants`), `doc/`, `model/`, `sw/` (the register header), `syn/` and `tools/`.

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

Set `APL_STEPLOG=1` to have the three `test_perf` tests log the cycle of every step of one request in slice 0. The last `make test` run, on the RTL of this landing, passed 240 tests, skipped 6 that do not apply to the reduced build (each with its reason) and listed 2 known failures. `make mutants` killed 23 of the 24 rows of the units in CI and waived the other one.

Synthesis runs at 480 MHz (2.083 ns) on ASAP7 with its SRAM macros (see [Synthesis and layout](tools/syn.rst)).

| Run | Figure | Measured by |
| --- | --- | --- |
| Full default design, 8 slices of 2 MiB | 3.15 million cells, no latch, setup met with 32 ps to spare by the layout estimate at the slow corner, and by +298 ps (slow) and +877 ps (fast) in the corner timing of the netlist, hold +31 ps (slow) and -21 ps (fast, left to layout to repair); -344.6 ps with ideal clocks and wires by fan-out alone (see the known issues) | `make synth` |
| Each unit at 256 KiB, and one slice | setup met in every unit and in the slice by the layout estimate, worst 5 ps (tag pipeline and memory port); worst ideal-clock slack -81.2 ps (tag pipeline), -45.5 ps (memory port) and -194.1 ps (slice) | `make synth-units` |

Both runs were made on the RTL of this landing except for two small changes that came after them: the memory port no longer sends a read straight to AR (which removes logic), and the snoop fan-out selects its next job with an AND-OR mux. `make synth-units` ran before the second change, and neither run saw the first. `make pnr` was not run on this RTL. Its last run, on the RTL of the previous landing, routed one slice of 256 KiB with every net routed, 0 router DRC violations, setup slack +130 ps (slow) and +732 ps (fast) and hold slack +41 ps (slow) and +6.8 ps (fast).

## Known issues

The list below holds every failing test, missed target, feature not yet built and weakness known so far. Failing tests are listed in `dv/known_failures.txt` too, so `make test` runs and reports them without failing.

Missed targets (second attempt, so each stands with its best figure):

* `test_perf.test_stream`: AXI R busy 86.0% and 85.6% on the landed RTL, against at least 90%. The best figure, 87.9% and 88.0%, came with requests handed to S0 in their decode cycle, a change that was taken out again (see the weaknesses). Trackers are the limit: a streaming read holds its tracker for 96 to 101 cycles from decode to the next reservation, against the plan's budget of about 88, and each clean eviction from a hart holds a reservation until its Comp. About 3 cycles remain from S4 to the memory job and 3 to 5 from CompAck to the next reservation.
* `test_perf.test_stream_dirty`: AXI R busy 74.9% and 75.0% on the landed RTL, against at least 80%, with a best figure of 77.0% and 76.9%. The victim read-out runs alongside the memory read, and the tracker does not wait for the victim's write response. The rest is the same tracker limit, plus the trackers that WriteBacks hold through their DataPull and write data.

The hit target is met on the landed RTL (91.4% and 92.9%), but by a small margin in slice 0, which measured between 89.4% and 92.3% on the RTL states of this work.

Features not built yet:

* The coverage and formal targets of the sign-off plan (`make coverage`, `make formal`). The test runner has an option to run the suites on Verilator with coverage and assertions (`dv/run_tests.py --verilator`), which was not run in this work, so no line or branch figure exists, and no SymbiYosys proof exists.
* `make pnr` does not yet run the equivalence check, the gate-level test or the reset-from-unknown check.

Weaknesses found and not yet mended:

* With requests handed from decode to S0 in their decode cycle (a throughput change that was tried and taken out), the reduced build's random cases `mixed_d` and `mixed_e` reached the state that the tracker checker's `a_one_holder` refuses, two active trackers on one line. The cause was not found. The landed design keeps the one-cycle decode queue and passes every random case, but one-writer ownership may depend on that cycle.
* A double-bit directory error zeroes the damaged way, but a tracker that still holds the line can later write the way valid again with tag 0 by its directory update. The occupancy counter then misses the line, and once software clears the fence the way could match a wrong line.
* A double-bit data error on a read leaves the requester listed without a copy, because the directory entry was written as for a successful read. The specification states this, so inclusion holds (a listed hart without a copy is allowed), but the sharer vector is wider than needed until the hart is next snooped.
* The stash engine holds one deferred drop event for the occupancy counters. Two relocations that each also evict a valid line, with no drop-free cycle between them, would lose a drop. The tag pipeline unit test checks against this, but no bound checker does.
* The reference model does not track ways, so stash placement and relocation are checked only by the directed fill patterns of `test_stash`, not under random traffic. The walk tests leave the harts' own CleanShared and CleanInvalid out of the traffic during walks, because their snoops look the same as the walk's, and `test_flush_under_traffic` settles a few reads of clean lines with the MISS counter, which is itself under test.
* The hart agent refuses CompData whose two beats disagree on the error flag, which the specification allows after an AXI read error or a data error on beat 1, so that case is not tested. ERR_COUNT saturation at 0xFFFF is not tested.
* A miss waits while fewer than two writeback buffer entries are free or while all 32 pending-write records wait for write responses. This was confirmed by reading the RTL, and no test fills the pending-write table.
* The full design misses the clock by 344.6 ps with ideal clocks and wires by fan-out (`make synth`), on the path from the partition flush walk's way selection (`mt_left_q` in `apl_maint`) through the tracker take that the walk shares with ingress into the grant wait registers of `apl_trk_alloc`. The layout estimate meets it. The release broadcast that failed this view before now carries its set and partition from registers and is no longer the worst path.
* Mutation rows M07 (`apl_data`) and M14 (`apl_maint`) survive their named tests and the other tests tried (`test_axi_errors`, `test_flush_partition`), so the rows of `apl_data` and `apl_maint` do not run in CI yet. M27 is waived by argument, not proved equivalent (`dv/mutants/waivers.tsv`).
* A REQ credit can trail the decode of the request that it frees by more cycles than the credit logic seems to allow by reading (a port measurement saw up to 171 cycles after the request's first response). The specification sets no bound, and the credit-grant check of the testbench relies only on what the ports prove.
* Verilator reports SYNCASYNCNET once per reset net, at one synchronous use, and drops the report when that use is waived. The waivers for the checkers' `disable iff` and for the reset synchronizer can therefore hide a synchronous use of a reset in the design from the two full-build runs of `make lint`. The slice run reads no checkers and covers every unit, but not the logic of `apl_llc` itself.
* The testbench mesh returns its credits only after the block leaves reset, which the specification allows but does not require.
* `apl_regs.v` holds about 480 lines of logic, near the split guideline.
* `.ci/run` took 780 s and 744 s in two runs on this 8-core machine, from a clean clone with an empty HOME, while synthesis runs shared the machine, against an aim of ten minutes. The longest suites in that run were the performance tests (570 s), the default build's random cases (444 s), the ping-pong grid (391 s), the model-check cases (320 s) and the isolation test (304 s).
