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
| `make test` | unit and top-level tests of both builds, prints the measured targets |
| `make elab` | Yosys elaboration of both builds: no latch, loop, undriven or multiply driven net |
| `make coverage` | the test plan with Verilator line, branch and cover-point coverage, against a goal of 90% of the RTL's lines and branches (not part of CI) |
| `make formal` | SymbiYosys bounded proofs on the formal build, and the same properties as concurrent assertions in a random Verilator run of the proof harness |
| `make mutants` | the mutation table in dv/mutants.tsv; each mutant is built in its test's build only, under ccache when it is installed |
| `make model` | the rumur protocol and pipeline models (not part of CI) |
| `make synth` | OpenROAD flow synthesis of both builds on ASAP7 (`SYNTH_BUILDS=small` for one), then area, macros, SF bits per tracked line counted from the netlist's macros, and setup timing at 450 MHz (not part of CI) |

The test command is `make test`; `.ci/run` runs lint, elab, the CI mutants, test and formal.
Tools: Verilator 5.052, slang 11, Yosys 0.69 with read_slang, ccache (`.ci/run` installs it), rumur 2025.02 (`make model` only, `apt-get install rumur`), and the OpenROAD flow scripts for `make synth`.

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
| write-back streaming (no requirement) | 0.388, 64 writes in flight | 0.120, 16 in flight | |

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
per cycle for reads and 0.050 for writes in the large build, 0.022 and 0.022 in the
small build. The line slots bound it (see the known issues).

dv/mutants.tsv holds rows M01 to M45. M04 and M08 left the table because the atomic
unit rewrote their lines. M31 to M35 (control unit), M36 to M41 (I/O port) and M42 to
M45 (atomic unit) were drawn with scripts/mutants_draw.py from each unit's own files
once its tests passed. 40 rows are killed by their named tests and run in CI
(`make mutants MUTANTS_ARGS=--ci`), most of them in the small build. M07 and M45 are
waived as equivalent with the reason in the table, and M14 survives (see the known
issues). `make formal` passes: the bounded proof
(depth 14) and its cover task, and the proof harness run in Verilator for two seeds
(doc/verification.rst). `make model` passes both
models (results in doc/models.rst). `make lint` and `make elab` pass on the large, small
and formal builds and the two shipped builds respectively.

### Synthesis and timing

`make synth` runs the stock flow's synthesis with syn/config.mk and maps each unit on
its own (`SYNTH_HIERARCHICAL`). Mapped flat, the large build did not finish, because
the flow's final ABC mapping with its speed script runs over the whole flattened
netlist, and `SYNTH_ARGS = -noabc` removes only the ABC call inside Yosys `synth`, not
that one. Mapped by unit, the large build takes about 55 minutes and the small build
about 7 on a loaded 8-core machine. The netlist is then loaded into OpenROAD, its
high-fanout nets get buffer trees from `repair_design -pre_placement`, and setup is
timed at the slow corner (WC) against syn/constraints.sdc with no wire parasitics.
The reset input is not timed before placement. The target prints the worst path into
every failing unit and fails if a report section is missing.

| figure (`make synth`) | large | small | requirement |
|---|---|---|---|
| standard cells | 667,816 | 180,713 | |
| standard-cell area | 77,658 um^2 | 23,753 um^2 | |
| macros | 64 fakeram7_2048x39, 6 fakeregfile_32x46 | 8 fakeram7_2048x39 | |
| macro area | 217,380 um^2 | 27,096 um^2 | |
| SF bits per tracked line (netlist macros) | 39.00 | 39.00 | at most 40 |
| buffers added on high-fanout nets | 50,283 | 14,749 | |
| worst negative slack at 2,222 ps | -2,324 ps | -1,773 ps | 0 |
| total negative slack | -8,818,901 ps | -1,044,681 ps | 0 |
| failing endpoints | 17,793 | 867 | 0 |

The large build was measured on the design before the I/O port, the atomic unit, the
control unit and the split of the ingress admission into nhn_ingress_grant, because a
run of it takes about 75 minutes. The small build was measured with every unit. Its
worst path starts at the REQ input, because a flit arriving in the cycle is offered at
once. The I/O port and the control unit meet timing there.

Failing paths by unit, worst slack first (large build, then the small build where it
fails too). Every one starts at a tracker state flop or at the REQ input.

| endpoint unit | large | small | logic on the worst path |
|---|---|---|---|
| ingress admission and class arbiters | -2,324 ps | meets, +178 ps | before: tracker counts, admission compares, class choice, round robin, slot mux. Small now: P0 ready into the grant reservations |
| RetryAck and CreditGrant queues in nhn_rsp_out | -2,063 ps | meets, +672 ps | before: the ingress cone above, then the response queue write |
| AXI AR valid output | -793 ps | -360 ps | tracker AR arbiter, read-after-write check against write tracking |
| memory port wait entries | -367 ps | | as the AR output |
| DAT_OUT flit registers in nhn_data_path | -344 ps | | tracker data request, data path selection |
| tracker re-entry requests | -296 ps | | tracker re-entry arbiter, pipeline ready, back into the entries |
| SNP flit and valid outputs | -192 ps | | tracker snoop arbiter, snoop unit bypass to the port |
| write tracking successor links | -181 ps | | tracker write arbiter, write tracking compare |

The request pipeline with the P3 decision and the snoop unit's 64-wide arbiters meet
timing in both builds. The SNP output path has since been cut: a deferred snoop from
the trackers is stored and issued from the snoop unit's own state a cycle later, and
only the P4 snoop goes straight to the port. This was not yet re-timed.

Both builds are far past 40,000 cells, and single units of the large build are too
(the snoop unit with its ports, the trackers), so `make pnr` will run at reduced sizes:
the top level with a reduced configuration package, from the same syn/config.mk and
syn/constraints.sdc. The full-size design is covered by `make synth` only. The layout
has not been run.

## Known issues

Each line names what fails or is missing and why.

- Mutant M14 (`nhn_trackers`, the way pin a successor takes over when its predecessor
  frees in the cycle the successor chains) survives every test: only a chain behind an
  eviction tracker that frees in that cycle, followed by a victim choice in the same set
  within a few cycles, can tell it apart. The directed test `chain_behind_freeing_eviction`
  builds that chain, with the eviction's snoop response swept across the successor's chain
  cycle and a miss to the same set right behind it, and M14 survives it too (large build).
- A second request to a line from one agent is tested at top level behind a held
  CompAck and behind an Evict whose Comp waits in RSP_OUT. It is missed when the first
  request waits for its CompAck while the agent has any CompAck buffered in RSP_IN. The
  request-pipeline unit bench ties the new hazard inputs off, so it never sees a
  refusal. An atomic counts as outstanding for as long as its tracker is busy, so a
  legal request sent right after its CompData can be refused.
- The I/O port's bandwidth against the 120-cycle memory is bounded by its line slots
  (8 or 4, each held about 130 cycles by a read) to about 0.05 lines per cycle in the
  large build (0.022 in the small build), well under the 0.25 lines per cycle of its
  data bus.
- Setup timing at 450 MHz fails before placement in both builds (table above): the
  ingress admission by -2,324 ps (large), the response queues it feeds, the AXI AR
  output, the memory port, the data path and the tracker re-entry by up to -793 ps.
  A fix is proposed for each path and none is made yet. The SNP output fix is not
  re-timed, and the large build was not synthesized after the I/O port, atomic and
  control units were added.
- The ingress admission is now pipelined (REQ written to the slots first, per-class
  margins registered, RetryAck and CreditGrant queue writes registered) and meets
  450 MHz in the small build before placement (ingress +178 ps, nhn_rsp_out +672 ps,
  small worst path now the AXI AR output at -410 ps). The large build was not
  synthesized again. The I/O grant share below was not re-timed in its final form
  (dv/known_issues.txt).
- I/O line operations, which are never retried, take a share of the grants of their
  class once refused a tracker (at most every other grant while an agent is owed
  one), so they progress under agent streaming. An agent's grant bound inside a
  class grows from N to 2 N grants of the class while the I/O port is busy. The
  retry tests check the bound with the I/O port idle.
- The SymbiYosys proof on the formal build is bounded to 14 cycles from reset, which
  ends before the first snoop. Snoops, retries and the completion and grant bounds
  are checked only by Verilator runs of the proof harness (doc/verification.rst).
- Coverage is not part of CI and its figures for the whole test plan are not measured:
  the coverage build of the large testbench did not finish within 40 minutes on a
  loaded machine. Two small-build tests alone reach 86.2% of lines and 80.9% of
  branches. Three cover points (c_atomic_coarse, c_io_partial_owned,
  c_disconnect_owed) have no test that can reach them yet.
- Unconfirmed: in an uncommitted small-build experiment, a miss waiting in replay was
  not served within 400 cycles while another agent's CleanInvalid Comp waited for an
  RSP_OUT credit held back by that agent. It may be head-of-line blocking on one
  agent's RSP_OUT credit or a fault of the experiment; no committed test shows it.
- The gate-level check and `make pnr` (the layout) are not written or run yet.
- The DMA master's random tests accept either value of a line when an agent changed
  it after an I/O write to it was accepted, so a lost I/O write in that window is seen
  only by the directed tests. No test checks the mapping of AxQOS to request class.
- `.ci/run` took 21 minutes on an 8-core machine with four jobs and a light load,
  against an aim of ten: lint 61 s, elab 41 s, mutants 811 s (363 s of it building and
  running the baseline benches, then 40 mutants, most in the small build under
  ccache), formal 100 s and test 262 s. The mutants' baseline builds repeat the test
  step's builds. Coverage, which CI still has to add, would need another instrumented
  build of every bench.
- The protocol model is cut down to finish within five minutes. Requests on both
  lines, and three requests outstanding, did not finish in that time, so no request
  on one line meets an eviction or a request on the other and no three-party race is
  checked (doc/models.rst lists the runs and what the model leaves out).
