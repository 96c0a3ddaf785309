# Nenagh-HN

Nenagh-HN is the directory home node of a coherent cluster of caching agents. It
keeps an inclusive snoop filter of every line held in the agents' private caches,
orders the requests to each line, snoops the agents that may hold it, moves data
between agents and memory, and writes dirty data back over an AXI4 manager port.
Two builds are shipped: the large build for 16 agents with 512 KiB caches and the
small build for 4 agents with 256 KiB caches. A third, formal build of 2 agents exists
for the proofs only.

```
  agents 0..N-1 (REQ, SNP, RSP_IN, RSP_OUT, DAT_IN, DAT_OUT, credit flow control)
     |  REQ              ^ SNP          | RSP_IN     ^ RSP_OUT      | DAT_IN  ^ DAT_OUT
     v                   |              v            |              v         |
 +---------+      +-------------+  +--------+  +---------+     +--------------------+
 | ingress |----->| request     |->| snoop  |  | rsp_out |<-+  | data path          |
 | classes |      | pipeline    |  | issue/ |  +---------+  |  | forwarding, R cut- |
 | aging   |      | P0..P4      |  | collect|<-| rsp_in  |  |  | through, data      |
 +---------+      | hazards     |  +--------+  +---------+  |  | buffers            |
                  |  +-------+  |      |           |        |  +--------------------+
                  |  | SF    |  |      v           v        |     |  ^        ^  |
                  |  | array |  |  +------------------------+--+  |  |        |  |
                  |  | banks |  |->| trackers (64 / 16)        |<-+  |        |  |
                  |  +-------+  |  | chaining, evictions,      |-----+        |  |
                  +-------------+  | completion                |              |  |
                         |         +---------------------------+              |  |
                         v                   |                                |  v
                  +----------------------------------------------------------------+
                  | memory port: AR, write tracking, AW/W, B, read-after-write     |
                  +----------------------------------------------------------------+
                                      AXI4 manager (256-bit, 44-bit address, 6-bit ID)
```

## Features

- Inclusive snoop filter of 16 ways x 8192 sets (large) or 8 ways x 2048 sets (small) in
  2048 x 39 single-port macros, 39 bits per tracked line, with a tree pseudo-LRU in
  spare bits and a posted write buffer per bank.
- Sharer field of two pointers or a pair vector (large), exact vector (small).
- One request per cycle through a five-stage pipeline with a same-set interlock and a
  hazard check against every live tracker; requests to a busy line are chained in
  arrival order, never retried.
- 64 or 16 transaction trackers covering ReadShared, ReadUnique, CleanUnique,
  MakeUnique, WriteBackFull, WriteCleanFull, Evict, CleanShared, CleanInvalid and
  MakeInvalid, with CompAck before the line unblocks.
- Back-invalidation with a victim choice that skips lines with a live tracker and
  prefers pointer-mode entries, and an eviction reserve counted with live evictions.
- Direct cache-to-cache transfer from an owner in M, O or E, falling back to memory
  when the owner answers with a miss.
- Four QoS classes with round robin, aging and class reservations that bind only under
  demand. A request that cannot take a tracker gets RetryAck, and its retry is granted
  later by CreditGrant, so no requester spins.
- Protocol-error detection at every input channel (undefined opcode, misaligned
  atomic, flit without credit, response or data naming an idle tracker or an agent not
  snooped, unexpected CompAck, memory read and write errors). A bad request gets an
  error completion and changes no state; a bad response or data flit is dropped.
- AXI4 I/O-coherent port (128-bit, 16 IDs, 16 read and 16 write bursts outstanding)
  that splits INCR and WRAP bursts of any size up to 16 bytes into line operations,
  holds their data in line slots with a reserve for each direction, keeps R and B in
  per-ID order, and answers the bursts it does not serve with SLVERR.
- AXI4 memory port with read-after-write and write-after-write ordering by line and a
  write-tracking table of 64 or 16 entries.
- Far atomics (load-add, swap, compare-swap, signed and unsigned max and min) on a
  64-bit word, executed at home after every other copy is invalidated, with a shared
  three-stage ALU and the new word put in place as the line is written to memory.
- Home side of the I/O line operations: reads that snoop an owner with SnpOnce and pass
  its data or memory data straight to the port, full-line writes without a memory read,
  and partial writes merged by byte strobe into owner or memory data on the way to W.

- APB registers for build identification, connection control and status, class
  reservations and aging thresholds, with an error log that keeps the first error's
  kind, source and address, counts every error even when several units and agents
  report in one cycle, and raises a level interrupt.
- Agent connect and disconnect: requests without a grant are refused, outstanding
  transactions and owed snoop responses complete, the SF is swept through the
  request pipeline between other passes, the agent leaves every new snoop target set
  and its snoops drain, and only then are its credits cleared on both sides.

All units of the requirements are built.

## Documents

| document | contents |
|---|---|
| doc/interface.rst | ports, flits, credits, protocol, ordering, errors, reset (the specification) |
| doc/architecture.rst | units, pipeline, storage and budgets |
| doc/design_review.rst | review findings, fixes and the tests that cover them |
| doc/models.rst | protocol and pipeline model results |
| doc/verification.rst | proofs, proof harness and coverage |
| sw/include/nhn_regs.h | register offsets and fields for software |

## Running

| command | what it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the large, small and formal builds |
| `make test` | unit and top-level tests of both builds, prints the measured targets; every bench is built with line and branch coverage and the cover points, and each test writes its own coverage data |
| `make elab` | Yosys elaboration of both builds: no latch, loop, undriven or multiply driven net |
| `make coverage` | merges the coverage data of the last full `make test` (running the test plan first if there is none for the current source), and reports the RTL's lines and branches per file against a goal of 90% and every cover point |
| `make formal` | SymbiYosys bounded proofs on the formal build, and the same properties as concurrent assertions in a random Verilator run of the proof harness |
| `make mutants` | the mutation table in dv/mutants.tsv; each mutant is applied to a copy, built in the bench of its catching test with the flags of `make test` under ccache, and run against that test; the catching tests must have passed in a `make test` of the current source |
| `make model` | the rumur protocol and pipeline models (not part of CI) |
| `make synth` | OpenROAD flow synthesis of both builds on ASAP7 (`SYNTH_BUILDS=small` for one), then area, macros, SF bits per tracked line counted from the netlist's macros, and setup timing at 450 MHz (not part of CI) |

The test command is `make test`; `.ci/run` runs lint, elab, test, coverage, the CI mutants and formal, and prints the results of the test step last.
Tools: Verilator 5.052, slang 11, Yosys 0.69 with read_slang, ccache (`.ci/run` installs it), rumur 2025.02 (`make model` only, `apt-get install rumur`), and the OpenROAD flow scripts for `make synth`.

### Continuous integration

`.ci/run` installs the host packages it uses and then runs `make lint`, `make elab`,
`make test`, `make coverage`, the CI rows of `make mutants` and `make formal` with
min(nproc, 4) jobs (`CI_JOBS` sets the count). The test step's results are printed
last, and its summary line is the last line of the run.

The benches are built once, by the test step. Their C++ is split into files of about
5,000 statements and compiled under ccache, with line and branch coverage and the
cover points compiled in. Each test writes its own coverage data, which the coverage
step merges. The mutants step takes its baseline from the test step's results, so
every catching test must have passed in a `make test` of the same sources and flags.
Each mutant is then built from a copy of the tree in the bench of its catching test
with the test step's flags, so ccache serves every C++ file that the fault leaves
unchanged.

Disk use is bounded as follows. The test step keeps only the binary of each bench,
ccache lives in build/ccache and is limited to 1 GB (`CCACHE_MAXSIZE`), and a mutant's
tree and objects are deleted as soon as its result is known, leaving its run log and
the tail of its compile log. Each step prints its wall-clock time, its CPU time and
the size of build/, and a step that fails on a full disk says so.

The step times below were measured with
`env -i PATH=$PATH HOME=$(mktemp -d) CI=true bash .ci/run` on a fresh clone, with four
jobs on an 8-core machine running one synthesis job beside it. The run passed in
1,232 s, and build/ peaked at about 1.46 GB.

| step | wall-clock | CPU |
|---|---|---|
| lint | 46 s | 59 s |
| elab | 43 s | 54 s |
| test (277 tests, 274 pass, 3 fail as listed known issues) | 428 s | 2,407 s |
| coverage | 15 s | 15 s |
| mutants (40 CI rows, all killed) | 601 s | 2,087 s |
| formal | 98 s | 215 s |

On two idle cores the CPU time alone would come to about 40 minutes, past the
half-hour aim. Most mutants take 10 s to 70 s, but M21, M23 and M27 take about 440 s
each, almost all of it C++ compilation, because their faults change most of the
generated C++ of their bench and miss in ccache. Why these faults change so many of
the generated files was not examined.

## Measured results

Every figure in the first table below is printed by `make test` as a `TARGET` or `RESULT` line and was
measured with the fixed-latency memory (first R beat 120 cycles after AR, no
backpressure). Streaming figures are lines per cycle over a 3,000-cycle window,
with all agents in class 0 (c1) or spread over four classes (c4), sequential (seq) or
random (rand) addresses, from empty caches or with the caches and SF full so that every
miss back-invalidates and every fill sends an Evict.

| figure | large | small | requirement |
|---|---|---|---|
| SF storage, bits per tracked line (configuration) | 39.00 | 39.00 | at most 40 |
| latency, acceptance to AR for a filter miss | 6 cycles | 6 cycles | at most 6 |
| latency, acceptance to SNP for a filter hit | 6 cycles | 6 cycles | at most 6 |
| streaming ReadShared, empty caches (all four variants) | 0.458 | 0.113 | 0.45 / 0.11 |
| streaming ReadShared, SF full, seq c1 | 0.453 | 0.111 | 0.45 / 0.11 |
| streaming ReadShared, SF full, seq c4 | 0.452 | 0.111 | 0.45 / 0.11 |
| streaming ReadShared, SF full, rand c1 | 0.453 | 0.112 | 0.45 / 0.11 |
| streaming ReadShared, SF full, rand c4 | 0.453 | 0.114 | 0.45 / 0.11 |
| write-back streaming (no requirement) | 0.357, 64 writes in flight | 0.119, 16 in flight | |

The I/O port is measured in its unit testbench against a home model, as line
operations sent per cycle (`RESULT` lines of the `io_port/rate_*` and `io_port/bw_*`
tests). The model returns read data and takes write data at one 256-bit beat per cycle,
so 0.5 lines per cycle is its ceiling in each direction.

| I/O port figure (no requirement) | large | small |
|---|---|---|
| single-beat reads, home answers at once | 0.501 | 0.403 |
| single-beat writes, home answers at once | 0.476 | 0.454 |
| single-beat reads and writes together | 0.885 | 0.543 |
| full-line reads and writes (4 beats of 16 bytes) | 0.500 | 0.357 |
| full-line reads, home answers after 120 cycles | 0.054 | 0.023 |
| full-line writes, write done 120 cycles after the data | 0.055 | 0.023 |
| full-line reads and writes together, 120 cycles | 0.059 | 0.029 |

With the SF full the small build keeps 15.0 of its 16 trackers busy, 0.45 of them
evicting, at 0.17 pipeline passes per cycle; the small build's SF-full figures have
almost no margin.

The I/O port's line bandwidth at the top level, with bursts of four lines on 16 IDs
against the 120-cycle memory, is printed by `make test` (`io_bandwidth`): 0.051 lines
per cycle for reads and 0.049 for writes in the large build, 0.022 and 0.021 in the
small build. The line slots bound it (see the known issues).

dv/mutants.tsv holds rows M01 to M45. M04 and M08 left the table because the atomic unit
rewrote their lines, and M14 because the way pin hand-over in nhn_trackers that it named
was replaced by a pin that lasts through the tracker's free cycle. M25 left it because
the snoop unit's response check no longer indexes the owed bits by the full agent number,
only by the agents of the response's own lane. M31 to M35 (control unit), M36 to M41
(I/O port) and M42 to M45 (atomic unit) were drawn with scripts/mutants_draw.py from each
unit's own files once its tests passed. 39 rows are
killed by their named tests and run in CI (`make mutants MUTANTS_ARGS=--ci`), most of
them in the small build. M07 and M45 are waived as equivalent with the reason in the
table. `make formal` passes: the bounded proof
(depth 14) and its cover task, and the proof harness run in Verilator for two seeds
(doc/verification.rst). `make model` passes both
models (results in doc/models.rst). `make lint` and `make elab` pass on the large, small
and formal builds and the two shipped builds respectively.

### Synthesis and timing

`make synth` runs the stock flow's synthesis with syn/config.mk. Every unit larger than
the platform's keep size (1,000 NAND2 equivalents) is mapped on its own
(`SYNTH_HIERARCHICAL`), because the flow's final ABC mapping over the flat large build
does not finish, and `SYNTH_ARGS = -noabc` removes only the ABC call inside Yosys
`synth`, not that one. The netlist is loaded into OpenROAD, its high-fanout nets get
buffer trees from `repair_design -pre_placement`, and setup is timed at the slow
corner (WC) against syn/constraints.sdc with no wire parasitics. The reset input is
not timed before placement. The target fails if a report section is missing, if a
register is not on the clock, or if the SF macros hold more than 40 bits per tracked
line.

The kept hierarchy bounds only what one ABC run maps. OpenROAD links the netlist flat
(`OPENROAD_HIERARCHICAL` is not set), so the timing run sees one top-level netlist and
times every path between flops, macros and ports, across unit boundaries as well as
inside them. Most of the worst paths below cross units, for example from a tracker
entry through the tracker counts into the ingress arbiters. What the hierarchy costs is
optimization across boundaries: constants and unused outputs are not propagated into
the next unit, and a path through several units is mapped in pieces, so such paths and
the cell count can come out worse than a flat mapping would give.

The SF bits are counted from the macros placed under the SF array instance. On a
loaded 8-core machine the large build took 70 minutes to synthesize and 25 minutes to
time, the small build about 25 minutes in all.

| figure (`make synth`) | large, before the timing changes | small, with the timing changes | requirement |
|---|---|---|---|
| standard cells | 864,674 | 210,026 | |
| standard-cell area | 99,489 um^2 | 27,231 um^2 | |
| macros | 64 fakeram7_2048x39, 6 fakeregfile_32x46 | 8 fakeram7_2048x39 | |
| macro area | 217,380 um^2 | 27,096 um^2 | |
| SF bits per tracked line (netlist macros) | 39.00 | 39.00 | at most 40 |
| buffers added on high-fanout nets | 68,285 | 17,340 | |
| worst slack at 2,222 ps | -2,405 ps | -145 ps | 0 or more |
| total negative slack | -10,310,087 ps | -819 ps | 0 |
| failing endpoints | 17,358 | 13 | 0 |

Both columns contain every unit. The large column is the design before the timing
changes: the registered REQ input and admission margins in the ingress, RetryAck and
CreditGrant written to their queues from a register, deferred reads and stored snoops
offered from registers in the trackers, the AR channel driven from a register loaded
at the P3 decision, and staged write requests and forwarded data in the memory port
and data path. The small column is the shipped design with all of them. Its 13
failing endpoints are the grant reservation registers of nhn_ingress_grant (worst
-145 ps), reached from a tracker's state through the request pipeline's P0 ready and
the drop of a granted reservation. The large build with these changes has not been
measured.

Failing endpoints of the large build before the timing changes, by unit:

| endpoint | worst slack | failing endpoints | start of the worst path |
|---|---|---|---|
| ingress class arbiters, offer and grant state | -2,405 ps | 1,581 | tracker entry state, through the tracker counts |
| RetryAck queues in nhn_rsp_out | -2,168 ps | 784 | as above, through the ingress |
| CreditGrant queues in nhn_rsp_out | -1,595 ps | 784 | as above |
| AXI AR valid and address outputs | -872 ps | 39 | tracker entry state, AR arbiter, read-after-write check |
| atomic unit output valid | -499 ps | 2 | R ID input, through the data path |
| DAT_OUT flit registers and data path state | -477 ps | 4,774 | R ID input |
| memory port wait entries | -475 ps | 513 | tracker entry state, AR arbiter |
| tracker entries | -377 ps | 8,192 | tracker entry state, through the request pipeline |
| write tracking links | -227 ps | 576 | tracker entry state, write arbiter |
| DAT_IN arbiter and DAT_IN FIFO counts (since cut) | -177 ps | 38 | R ID input, R routing into the DAT_IN eligibility |
| tracker re-entry offers | -148 ps | 73 | pipeline stage valid, SF bank stall |
| request pipeline | -61 ps | 1 | tracker entry state |
| AXI RREADY output | -11 ps | 1 | R ID input, in the same cycle |

The SF array, banks, decision and sweep, the snoop unit and its ports, the control unit
and the I/O port meet timing in both builds.

### Layout plan

The large build has about 865,000 cells and single units of it are far past 40,000
(the trackers with their entries about 229,000, the snoop unit with its ports about
173,000). The small build has about 211,000 cells, and its largest units are under
40,000, but its worst paths run from the trackers through the request pipeline into
the ingress, which a layout unit by unit would time only against port budgets. `make
pnr` will therefore lay out the whole top level at reduced sizes, with a reduced
configuration package that keeps the SF macros, from the same syn/config.mk and
syn/constraints.sdc. The full-size design is timed by `make synth` only, before
placement. Neither the reduced package nor the layout exists yet.

## Known issues

Each line names what fails or is missing and why.

- `io_qos_class` fails in both builds. With one tracker reserved for one class and an
  I/O line operation of each class waiting, the operations are admitted in the order
  3, 2, 1, 0 instead of the reserved class first. The I/O port's share of the grants
  of a class, which lets its line operations progress under agent streaming, is taken
  without regard to the class reservation.
- `random_mix` seed 12 fails in the large build (seed 11 and the small build pass,
  and seeds 13 to 15 were also run and pass). A ReadUnique served from memory after
  an atomic on the same line is reported stale by the reference model at cycle
  32358, and so are the copies made from it later. Whether the design or the atomic
  part of the reference model is at fault is not known yet. The test is new, and the
  reference model was loosened for it to accept an atomic result computed from any
  value the line may still hold.
- Setup timing at 450 MHz before placement fails in the small build by -145 ps at 13
  endpoints, the grant reservation registers of nhn_ingress_grant, reached from a
  tracker's state through the request pipeline's P0 ready (`make synth`). The large
  build with the timing changes has not been measured. Before them it failed by
  -2,405 ps at 17,358 endpoints. Two of its paths were not worked on: the R cut-through
  routes a beat in its own cycle, so `m_axi_rid_i` reaches the atomic unit (-499 ps),
  the DAT_OUT flit registers (-477 ps) and RREADY (-11 ps), and the P0 allocation path
  from the tracker busy bits through the admission compare into every tracker entry
  fails by -377 ps. Registering the R beat before the route lookup and registering
  the allocation into the tracker entries are the proposed fixes.
- The snoop unit's stored snoop pick (the SNP ports' free flags, one round robin over
  64 trackers and its mask update) has not been timed by `make synth`. A unit-level
  estimate before placement, with plain Yosys ABC mapping and the flow's buffering,
  put it 18 to 131 ps short of 2.22 ns in the large build, where the former per-port
  pick had 210 ps of slack in the same estimate. Registering the pick's requests is
  the proposed fix if the flow confirms it, because a filter hit does not use this path.
- While the I/O port waits for a tracker it takes at most every other grant of its
  class, so an agent's grant bound inside a class grows from N to 2N grants of the
  class. The retry tests check the bound with the I/O port idle, and no test checks
  the I/O port's own grant bound.
- The miss and hit latency is 6 cycles, the specification's limit, and the small
  build's SF-full streaming figures are 0.111 to 0.114 against 0.11, so neither has
  margin for another cycle on the miss path.
- A second request to a line from one agent is missed when the first request waits
  for its CompAck while the agent has any CompAck buffered in RSP_IN, as the
  specification allows. `second_req_ack_buffered` saw the miss only with that CompAck
  one cycle after the request. An atomic counts as outstanding for as long as its
  tracker is busy, so a legal request sent right after its CompData could be refused;
  `second_req_after_atomic` saw no refusal in 24 cases, but no test reaches a tracker
  that outlives its CompData. The request-pipeline unit bench ties the hazard inputs
  off.
- The I/O port's bandwidth against the 120-cycle memory is bounded by its line slots
  (8 or 4, each held about 130 cycles by a read) to about 0.05 lines per cycle in the
  large build (0.022 in the small build), well under the 0.25 lines per cycle of its
  data bus.
- The SymbiYosys proof on the formal build is bounded to 14 cycles from reset, which
  ends before the first snoop. Snoops, retries and the completion and grant bounds
  are checked only by Verilator runs of the proof harness (doc/verification.rst).
- No test bounces a granted Evict a second time, so one branch of nhn_ingress is never
  taken (doc/verification.rst).
- `rspo_held_credit` did not reproduce the head-of-line blocking on one agent's RSP_OUT
  credit suspected earlier, but the bound it checks takes H from the run itself, so a
  slow but finite stall only widens the bound.
- The DMA master's random tests accept either value of a line when an agent changed
  it after an I/O write to it was accepted. `io_write_then_agent` checks the exact
  value where the order is defined.
- The gate-level check and `make pnr` (the layout) are not written or run yet.
- `.ci/run` passes in about 21 minutes with four jobs, but its CPU time (about 80
  minutes) would take about 40 minutes on two cores, past the half-hour aim. The test
  step and three slow mutants (M21, M23, M27) take most of it.
- The protocol model is cut down to finish within five minutes. Requests on both
  lines, and three requests outstanding, did not finish in that time, so no request
  on one line meets an eviction or a request on the other and no three-party race is
  checked (doc/models.rst lists the runs and what the model leaves out).
