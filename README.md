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

- APB registers for build identification, connection control and status, class
  reservations and aging thresholds, with an error log that keeps the first error's
  kind, source and address, counts every error even when several units and agents
  report in one cycle, and raises a level interrupt.
- Agent connect and disconnect: requests without a grant are refused, outstanding
  transactions and owed snoop responses complete, the SF is swept through the
  request pipeline between other passes, the agent leaves every new snoop target set
  and its snoops drain, and only then are its credits cleared on both sides.

Not built yet: far atomics (an atomic request invalidates the other copies but is not
answered) and the home side of the I/O line operations (the I/O port accepts bursts and
sends line operations to the ingress, but no tracker serves them yet).

## Documents

| document | contents |
|---|---|
| doc/interface.rst | ports, flits, credits, protocol, ordering, errors, reset (the specification) |
| doc/architecture.rst | units, pipeline, storage and budgets |
| doc/design_review.rst | review findings, fixes and the tests that cover them |
| doc/models.rst | protocol and pipeline model results |
| sw/include/nhn_regs.h | register offsets and fields for software |

## Running

| command | what it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the large, small and formal builds |
| `make test` | unit and top-level tests of both builds, prints the measured targets |
| `make elab` | Yosys elaboration of both builds: no latch, loop, undriven or multiply driven net |
| `make coverage` | the test plan with Verilator line, branch and cover-point coverage, against a goal of 90% of the RTL's lines and branches |
| `make formal` | SymbiYosys bounded proofs on the formal build, and the same properties as concurrent assertions in a random Verilator run of the proof harness |
| `make mutants` | the mutation table in dv/mutants.tsv |
| `make model` | the rumur protocol and pipeline models (not part of CI) |
| `make synth` | OpenROAD flow synthesis of the large build (`SYNTH_BUILD=small` for the other) on ASAP7, with the SF storage counted from the netlist's macros (not part of CI) |

The test command is `make test`; `.ci/run` runs lint, elab, the CI mutants, test, coverage and formal.
Tools: Verilator 5.052, slang 11, Yosys 0.69 with read_slang, rumur 2025.02 (`make model` only, `apt-get install rumur`), and the OpenROAD flow scripts for `make synth`.

## Measured results

Every figure below is printed by `make test` as a `TARGET` or `RESULT` line and was
measured with the fixed-latency memory (first R beat 120 cycles after AR, no
backpressure). Streaming figures are lines per cycle over a 3,000-cycle window,
with all agents in class 0 (c1) or spread over four classes (c4), sequential (seq) or
random (rand) addresses, from empty caches or with the caches and SF full so that every
miss back-invalidates and every fill sends an Evict.

| figure | large | small | requirement |
|---|---|---|---|
| SF storage, bits per tracked line (configuration) | 39.00 | 39.00 | at most 40 |
| latency, acceptance to AR for a filter miss | 5 cycles | 5 cycles | at most 6 |
| latency, acceptance to SNP for a filter hit | 5 cycles | 5 cycles | at most 6 |
| streaming ReadShared, empty caches (all four variants) | 0.462 | 0.115 | 0.45 / 0.11 |
| streaming ReadShared, SF full, seq c1 | 0.457 | 0.111 | 0.45 / 0.11 |
| streaming ReadShared, SF full, seq c4 | 0.456 | 0.110 | 0.45 / 0.11 |
| streaming ReadShared, SF full, rand c1 | 0.456 | 0.113 | 0.45 / 0.11 |
| streaming ReadShared, SF full, rand c4 | 0.457 | 0.114 | 0.45 / 0.11 |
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
almost no margin. Of the first 30 rows of dv/mutants.tsv, 27 are killed by their named tests and run in CI
(`make mutants MUTANTS_ARGS=--ci`), 2 are waived as equivalent with the reason in the
table, and 1 (M14) survived every large-build top-level test it was run against. The
control unit's share, M31 to M35, was drawn from its own files when its bench tests
first passed, and every one is killed by those tests and runs in CI. `make model` passes both
models (results in doc/models.rst). `make lint` and `make elab` pass on the large, small
and formal builds and the two shipped builds respectively.

## Known issues

Each line names what fails or is missing and why.

- Mutant M14 (`nhn_trackers`, the way pin a successor takes over when its predecessor
  frees in the cycle the successor chains) survives every test: only a chain behind an
  eviction tracker that frees in that cycle, followed by a victim choice in the same set
  within a few cycles, can tell it apart. A directed test for it is still to be written.
- Far atomics and the home side of the I/O line operations are not built. Their rules are in
  doc/interface.rst and their review cases (R3, R5 for atomics, R8, S2, S5) have
  planned tests only.
- The control unit is tested by its own bench (registers, error log, connect and
  disconnect sequencing against a modelled pipeline and activity). Top-level tests of
  disconnect with the SF sweep, review cases R6, R7 and S4, are still to run.
- The I/O port's bandwidth against the 120-cycle memory is bounded by its line slots
  (8 or 4, each held about 130 cycles by a read) to about 0.05 lines per cycle in the
  large build, well under the 0.25 lines per cycle of its data bus. It is not measured
  at the top level yet.
- Timing at 450 MHz and area are not measured: `make synth` and the place-and-route
  flow were not run to completion for this landing. Paths that look long (64-wide
  round-robin arbiters in the snoop unit, the P3 decision, grant selection in the
  ingress) are unverified.
- The SymbiYosys proof on the formal build is bounded to 14 cycles from reset, which
  ends before the first snoop. Snoops, retries and the completion and grant bounds
  are checked only by Verilator runs of the proof harness (doc/verification.rst).
- The gate-level check is not written yet.
- `.ci/run` took 18 minutes on an 8-core machine (four jobs), 16 of them building and
  running the 27 CI mutants one Verilator build each, against an aim of ten minutes.
  On a 2-core machine it will take longer.
- The protocol model is cut down to finish within five minutes (doc/models.rst lists
  what it leaves out).
