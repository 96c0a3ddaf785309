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
 | classes |      | pipeline    |  | issue/ |  +---------+  |  | forwarding, R beat |
 | aging   |      | P0..P4      |  | collect|<-| rsp_in  |  |  | register, data     |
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
  hazard check against every live tracker. Requests to a busy line are chained in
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
  later by CreditGrant, so no requester spins. While two or more classes are short of
  their reservation and no tracker is spare, the short classes are served in turn.
- Protocol-error detection at every input channel (undefined opcode, misaligned
  atomic, flit without credit, response or data naming an idle tracker or an agent not
  snooped, unexpected CompAck, memory read and write errors). A bad request gets an
  error completion and changes no state, and a bad response or data flit is dropped.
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
| doc/results.rst | measured results: performance, synthesis, layout, gate-level simulation, CI, regression, mutants |
| sw/include/nhn_regs.h | register offsets and fields for software |

## Running

| command | what it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the large, small, formal and pnr builds |
| `make test` | unit and top-level tests of both builds, prints the measured targets; every bench is built with line and branch coverage and the cover points, and each test writes its own coverage data |
| `make elab` | Yosys elaboration of the large, small and pnr builds: no latch, loop, undriven or multiply driven net |
| `make regress` | the random tests of both builds (names starting with `random`, at the top and in the unit benches, and `long_reset`) on 20 seeds each from seed 101 (`REGRESS_SEEDS`, `REGRESS_FIRST`), with `JOBS` runs at a time, in build/regress; prints one line per test with its failing seeds, then each failing run with its first error, the totals and the wall time, and keeps them in build/regress/summary.txt (not part of CI) |
| `make coverage` | merges the coverage data of the last full `make test` (running the test plan first if there is none for the current source), and reports the RTL's lines and branches per file against a goal of 90% and every cover point |
| `make formal` | SymbiYosys bounded proof of the properties, progress properties and invariants to 18 cycles on the formal build with the I/O master sending, and the same checks as concurrent assertions in a random Verilator run of the proof harness. `FORMAL_TASKS` names other sby tasks to run in place of `bmc`, and `FORMAL_TASKS=none` runs no sby task, only the Verilator runs |
| `make formal-deep` | the cover tasks of the proof harness and the proof of the properties to 32 cycles with bitwuzla, which take too long for CI (not part of CI) |
| `make formal-prove` | k-induction of one active tracker per line with the invariants; it fails its induction step (not part of CI) |
| `make formal-one-active` | k-induction of one active tracker per line on the request pipeline and the trackers alone, and of the two input rules it assumes on the units that drive them (not part of CI) |
| `make formal-bounds` | k-induction of each progress property of the completion and grant bounds alone, and the cover events of the I/O master (not part of CI) |
| `make mutants` | the mutation table in dv/mutants.tsv; each mutant is applied to a copy, built in the bench of its catching test with the flags of `make test` under ccache, and run against that test; the catching tests must have passed in a `make test` of the current source |
| `make model` | the rumur protocol and pipeline models (not part of CI) |
| `make synth` | OpenROAD flow synthesis of both builds on ASAP7 (`SYNTH_BUILDS=small` for one), then area, macros, SF bits per tracked line counted from the netlist's macros, and setup timing at 450 MHz with the 350 ps wire allowance; fails on negative worst setup slack (not part of CI) |
| `make pnr` | OpenROAD flow layout of each unit of the pnr build on ASAP7, then routing, router DRC, and setup and hold at the slow and fast corners (not part of CI) |
| `make gls` | the `smoke` test on the synthesized netlist of the pnr build, in Verilator with the ASAP7 cell models (not part of CI) |
| `make gls-x` | the same netlist in Icarus Verilog from X through reset, with every control output checked for X and Z (not part of CI) |

The test command is `make test`; `.ci/run` runs lint, elab, test, coverage, the CI mutants and formal, and prints the results of the test step last.
`ONLY` runs one test (`ONLY=smoke`, or `ONLY="large smoke"` for one build), `MATCH` the
tests whose build and name match an extended regular expression
(`MATCH='^small [^/]*atomic'`), and `SIM_ARGS` adds plusargs to each run
(`SIM_ARGS=+VERBOSE` prints every flit and every change of the reference model, and
`SIM_ARGS=+GRANT_TRACE` prints every REQ, RetryAck, CreditGrant, Comp, CompData, CompAck
and memory AR with the home's free-tracker count, limited to a window by
`+GRANT_TRACE_FROM=` and `+GRANT_TRACE_TO=`). A bench
binary run by hand writes `coverage.dat` into the current directory unless it is given
`+verilator+coverage+file+`, so failures are rerun through `make test`, which keeps logs
and coverage data in build/test.
Tools: Verilator 5.052, slang 11, Yosys 0.69 with read_slang, SymbiYosys with yices and bitwuzla, ccache (`.ci/run` installs it), rumur 2025.02 (`make model` only, `apt-get install rumur`), the OpenROAD flow scripts for `make synth` and `make pnr`, and Icarus Verilog 13 for `make gls-x`.

### Continuous integration

`.ci/run` installs the host packages it uses and then runs `make lint`, `make elab`,
`make test`, `make coverage`, the CI rows of `make mutants` and `make formal` with
min(nproc, 4) jobs (`CI_JOBS` sets the count). The test step's results are printed
last, and its summary line is the last line of the run.

The step times of the last recorded run, the build flags that keep the mutants' builds
in ccache, and their cost are given in doc/results.rst (Continuous integration).

## Measured results

The figures below are printed by `make test` as `TARGET` and `RESULT` lines and were
measured on commit 28aa441 with the fixed-latency memory model (first R beat 120 cycles
after AR, no backpressure). A streaming figure is the number of lines per cycle over a
3,000-cycle window, from empty caches or with the caches and SF full, so that every miss
back-invalidates and every fill sends an Evict. The window variants keep 16 misses per
agent in flight to a window of 128 full sets. doc/results.rst (Performance) gives every
variant, the write-back streaming figures and the I/O port rates.

| figure (`make test`, 28aa441) | large | small | requirement |
|---|---|---|---|
| SF storage, bits per tracked line (configuration) | 39.00 | 39.00 | at most 40 |
| latency, acceptance to AR for a filter miss | 6 cycles | 6 cycles | at most 6 |
| latency, acceptance to SNP for a filter hit | 6 cycles | 6 cycles | at most 6 |
| streaming ReadShared, empty caches (all four variants) | 0.458 | 0.113 | at least 0.45 / 0.11 |
| streaming ReadShared, SF full (lowest of four variants) | 0.456 | 0.111 | at least 0.45 / 0.11 |
| streaming ReadShared, window, in order, one class | 0.454 | 0.111 | at least 0.45 / 0.11 |
| streaming ReadShared, window, random sets, four classes (seeds 1 to 8 in the large build) | 0.451 to 0.453 | 0.110 | at least 0.45 / 0.11 |
| streaming ReadShared, window, random sets, four classes, Evicts over every bank | 0.453 | 0.110 | at least 0.45 / 0.11 |

The other checks of a release have these results.

| check | target | commit | result |
|---|---|---|---|
| SF bits per tracked line, netlist macros | `make synth` | 28aa441 | 39.00 in both builds |
| setup at 450 MHz before placement, no wire allowance | `make synth` | 4884063 | both builds pass, large with +34.0 ps and small with +443.3 ps to spare |
| setup at 450 MHz before placement, 350 ps wire allowance | `make synth` | d694dca | small passes with +5.6 ps register to register; large fails by -187.1 ps at 640 endpoints (-187.1 ps register to register) |
| layout of the pnr build, unit by unit, with the port budgets of syn/constraints.sdc | `make pnr` | 4af8d8b, d5ad484, ea1d2d5, 1758cfb, 1e1da2e, 806de4f | 10 of 10 units pass, with no DRC violation and no negative setup or hold slack at WC and BC; nhn_data_path was not laid out again after commit 70ac05a changed it |
| netlist smoke test, netlist from X through reset | `make gls`, `make gls-x` | 08b06dd | pass |
| lint of the large, small, formal and pnr builds | `make lint` | 28aa441 | pass |
| CI, four jobs | `.ci/run` | b489f96 | pass in about 1,590 s while a synthesis, two layouts and netlist runs ran (966 s on an idle machine on f18f463), with 362 of 364 tests (the two failures are listed known issues), 100% of lines and branches, 11 of 11 cover points, 40 of 40 CI mutants killed |
| random tests, 20 seeds | `make regress` | be8ea88 | 640 of 640 runs (the list then had 32 random tests, and now has 36) |
| bounded proof to 18 cycles and proof harness in Verilator | `make formal` | 28aa441 | pass |
| k-induction of one active tracker per line | `make formal-prove` | 753c0aa | fails its induction step on `i_buffer_steps` |
| k-induction of one active tracker per line on the pipeline and trackers | `make formal-one-active` | e307b74 | pass in 46 s, for trackers that were not refused |

## Release status

Release 1.0 is declared only when every unit is built, both builds meet timing in `make
synth` with the wire allowance, `make pnr` passes for every unit on the shipped RTL,
`make gls` and `make gls-x` pass on its netlist, and the known issues hold no data
corruption or hang. Every unit is built. These are missing:

- The large build fails setup in `make synth` with the 350 ps wire allowance on commit
  d694dca by -187.1 ps at 640 endpoints (doc/results.rst, Wire allowance).
- nhn_data_path was last laid out on commit 4af8d8b. Commit 70ac05a, which stores the
  requester of a memory read beat as it enters, was not laid out.

## Known issues

Each item names what fails or is missing and why. dv/known_issues.txt lists the same
items, one line each, with the figures.

- The large build fails setup at 450 MHz in `make synth` with the 350 ps wire
  allowance, by -187.1 ps at 640 endpoints on commit d694dca (-417.6 ps at 1,030
  endpoints on 69403d1). The worst paths run from an agent's stall count through the
  grant arbiters and the grant class choice into the owed and issued grant counts
  (-187.1 ps), from the taken-tracker flag through the admission margins into the offer
  registers (-127.7 ps) and from the RSP_IN buffer counts into the tracker class counts
  (-122.7 ps). The allowance is the largest loss of worst slack from floorplan to
  routed layout among the units, and single paths lost up to 715 ps (doc/results.rst,
  Wire allowance). Only the units of the pnr build are laid out.
- The small build passes `make synth` with +5.6 ps on commit d694dca. Variants of the
  ingress tried on copies moved its worst path, from the offer registers through the
  admission margins back into them, between -53.4 ps and +66.2 ps, so a further change
  on that path can make it fail again.
- nhn_data_path was last laid out on commit 4af8d8b. Commit 70ac05a changed it and was
  not laid out again, so `make pnr` of that unit on the shipped RTL is unchecked.
- In the large build `io_reserve_two_classes` and `random_io_reserve` fail because they
  do not reach their case. Under the served-in-turn rule the I/O reads of two reserved
  classes never wait together while an agent holds a granted request. The small build
  reaches the case and passes both.
- The specification gives the I/O port no line rate under load. One page-long INCR
  burst holds the line operations of every later burst in its direction, so the random
  I/O tests check only that a burst completes at least every 40,000 cycles. A loss of
  I/O bandwidth under agent load would not fail them.
- The miss and hit latency is 6 cycles, the specification's limit, and the small
  build's SF-full streaming figures are 0.110 to 0.114 against 0.11, so neither has
  margin for another cycle on the miss path.
- The I/O port's line slots bound its bandwidth against the 120-cycle memory to about
  0.05 lines per cycle in the large build and 0.022 in the small build, well under the
  0.25 lines per cycle of its data bus.
- One active tracker per line is proved unbounded only on a harness of the request
  pipeline and the trackers (`make formal-one-active`), and there only for trackers
  that were not refused. That legal agents cause no refusal is proved to 18 cycles.
  On the whole-block harness `make formal-prove` fails its induction step first on
  `i_buffer_steps`, an invariant of nhn_tracker_entry, and on `i_req_named` when every
  other property is assumed. Inclusion is not proved unbounded and has no induction
  invariants yet, and only the pass bound among the progress properties is proved by
  k-induction (doc/verification.rst, Unbounded proofs).
- `make formal` runs the proof harness in Verilator on seeds 1 and 2. Of seeds 1 to
  24, seed 20 exceeds the 40-cycle chain limit, which was set from seeds 1 to 4, and
  seed 6 sees a woken chain successor pass the pipeline a third time, because a
  request that entered while it was woken pinned the last way it needed a victim from
  (doc/verification.rst, Progress properties).
- The proof harness leaves the APB port idle, and its I/O master runs only in the
  `bmc` and `cover_io` tasks and the Verilator runs, where no I/O burst completes within
  the 18 cycles of the `bmc` task. A fault planted on a copy that makes an IoWriteFull
  snoop nobody is missed by the `bmc` task and caught by the Verilator runs.
- An I/O line write and a MakeUnique of its line that completes while the write's
  memory write is still queued may be ordered either way (interface specification, Line
  operations). When nothing at the ports shows the order, the reference model keeps both
  values possible until a transfer of the line shows it. The random I/O tests print the
  count as `RESULT io_writes`.
- The units are laid out one at a time, so the setup of a path between units is timed
  only against the port budgets in `make pnr`, and whole only by `make synth` before
  placement. The inputs of nhn_data_path are timed from a clock 200 ps late, which the
  units that drive them must meet in a chip.
- At the fast corner (BC), OpenSTA reports that the timing arcs of the XOR and XNOR
  cells of the platform's FF library are not found in the SS library cells (STA-1111),
  so the fast-corner delays of those cells are in doubt.
- `.ci/run` took about 16 minutes with four jobs on an otherwise idle machine and about
  66 minutes of CPU time, so on two cores it would take at least 33 minutes, more than
  the half-hour aim. No run on two cores was measured.
- The retry monitor measures H and S at the ports from above, so tests that hold
  responses or run long bursts raise the grant bound far above the waits it judges. It
  states no bound for a wait in which the agent stalled its RSP_OUT traffic, and it
  does not see the I/O port's own grant waits.
- The rule that a granted request completes within S + 2H, or S + 2H + 2(K-1)(H+S)
  while another class has the turn, is checked in `rspo_held_credit`,
  `io_reserve_two_classes` and `io_reserve_one_free`, where H and S are known. The flood
  retry tests print it as unchecked, because their H is measured from the REQ and
  includes slot waiting.
- The protocol model's full configuration (requests on both lines, three outstanding,
  every request type) did not finish. Its second run, on commit 40fa8d3, ran out of
  memory after 100,660,000 states (8.8 GB resident, about 9.3 million states still
  queued) with no error found.
  With three requests outstanding, the run with requests on one line and every request
  type passes, and the run with requests on both lines and five request types stopped
  at 30,700,000 states with no error. No finished run has a request on one line meet an
  eviction or a request on the other, and `make model` runs the quick configuration,
  two requests outstanding on one line (doc/models.rst).
