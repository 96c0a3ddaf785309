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
| `make lint` | Verilator -Wall and slang on the large, small, formal and pnr builds |
| `make test` | unit and top-level tests of both builds, prints the measured targets; every bench is built with line and branch coverage and the cover points, and each test writes its own coverage data |
| `make elab` | Yosys elaboration of the large, small and pnr builds: no latch, loop, undriven or multiply driven net |
| `make regress` | the random tests of both builds (names starting with `random`, at the top and in the unit benches, and `long_reset`) on 20 seeds each from seed 101 (`REGRESS_SEEDS`, `REGRESS_FIRST`), with `JOBS` runs at a time, in build/regress; prints one line per test with its failing seeds, then each failing run with its first error, the totals and the wall time, and keeps them in build/regress/summary.txt (not part of CI) |
| `make coverage` | merges the coverage data of the last full `make test` (running the test plan first if there is none for the current source), and reports the RTL's lines and branches per file against a goal of 90% and every cover point |
| `make formal` | SymbiYosys bounded proof of the properties, progress properties and invariants to 18 cycles on the formal build with the I/O master sending, and the same checks as concurrent assertions in a random Verilator run of the proof harness |
| `make formal-deep` | the cover tasks of the proof harness and the proof of the properties to 32 cycles with bitwuzla, which take too long for CI (not part of CI) |
| `make formal-prove` | k-induction of one active tracker per line with the invariants; it fails its induction step (not part of CI) |
| `make formal-bounds` | k-induction of each progress property of the completion and grant bounds alone, and the cover events of the I/O master (not part of CI) |
| `make mutants` | the mutation table in dv/mutants.tsv; each mutant is applied to a copy, built in the bench of its catching test with the flags of `make test` under ccache, and run against that test; the catching tests must have passed in a `make test` of the current source |
| `make model` | the rumur protocol and pipeline models (not part of CI) |
| `make synth` | OpenROAD flow synthesis of both builds on ASAP7 (`SYNTH_BUILDS=small` for one), then area, macros, SF bits per tracked line counted from the netlist's macros, and setup timing at 450 MHz (not part of CI) |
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

The benches are built once, by the test step. Their C++ is split into files of about
5,000 statements and compiled under ccache, with line and branch coverage and the
cover points compiled in. Each test writes its own coverage data, which the coverage
step merges. The mutants step takes its baseline from the test step's results, so
every catching test must have passed in a `make test` of the same sources and flags.
Each mutant is then built from a copy of the tree in the bench of its catching test
with the test step's flags, so ccache serves the C++ files that the fault leaves
unchanged.

Every generated C++ file includes the header of the model class, which declares every
signal and temporary of the design, so a fault that adds, drops or renames a member of
that class misses ccache in every file of its bench. The benches are therefore built
without Verilator's DFG optimization (`-fno-dfg`), whose temporaries are class members
numbered across the whole design. With DFG, the fault of M21 in nhn_req_pipe renamed or
moved 279 lines of the class header of the small top-level bench, so all 164 of its C++
files missed, although only 43 of them had changed. Without DFG the same fault leaves the
header as it was and changes 2 of 191 files.

Two more measures keep the class as it was for nearly every fault. Expression lifting is
off (`-fno-lift-expr`), because the temporaries that it adds for `&&`, `||` and function
calls settle in different tracker entries after an unrelated change. dv/tb/bench.vlt
declares every `_q` register `public_flat_rd`, so Verilator keeps a register that nothing
reads. The draw's `_q` to `_d` operator leaves a register with a single reader unread,
which is how M27 dropped `err_q` of nhn_rsp_in from the class. The 23 CI rows of the
small top-level bench were verilated (not compiled) with these flags on the RTL of commit
913ac3b, and 22 of them leave the class header unchanged. M27 changes 20 of the 232
generated files.

M23 still changes the class. Its fault makes the snoop ports read `issue_d`, which closes
a combinational loop through `load`, and Verilator adds two trigger variables to the
scheduler for the loop. Hierarchical Verilation of nhn_snoop would keep that change inside
its own block, but Verilator 5.052 refuses it (`--lib-create` with `--timing` and delays)
for a bench that contains delays. Each mutant's build therefore runs as many compile jobs
as the step has (`JOBS`), so that a mutant that compiles its whole bench takes the cores
that the others leave idle.

Disk use is bounded as follows. The test step keeps only the binary of each bench,
ccache lives in build/ccache and is limited to 1 GB (`CCACHE_MAXSIZE`), and a mutant's
tree and objects are deleted as soon as its result is known, leaving its run log and
the tail of its compile log. Each step prints its wall-clock time, its CPU time and
the size of build/, and a step that fails on a full disk says so.

The step times below were measured with
`env -i PATH=$PATH HOME=$(mktemp -d) CI=true bash .ci/run` on a fresh clone of commit
6eedc88, whose sources are the shipped sources apart from the README, with four jobs on
an 8-core machine that ran a layout, a synthesis and a gate-level build beside it (a
load average of about 3 to 9). The run passed in 1,302 s, and build/ peaked at about
1,664 MB. No run on an idle machine or on two cores was measured.

| step | wall-clock | CPU |
|---|---|---|
| lint | 35 s | 51 s |
| elab | 39 s | 53 s |
| test (319 tests, all pass) | 634 s | 2,880 s |
| coverage (100% of 2,520 lines and 2,055 branches, 11 of 11 cover points) | 14 s | 14 s |
| mutants (40 CI rows, all killed) | 255 s | 1,338 s |
| formal | 325 s | 411 s |

The run took 22 minutes, inside the half-hour aim. Its CPU time, about 79 minutes, would
take longer than that on two cores. The formal step's 18-cycle `bmc` task took 324 s,
with bitwuzla in place of yices and without the check of its reset assumption at each
step. The yices task had taken most of the 23 minutes of the formal step in the run
before, and from 47 to over 90 minutes in later runs under heavier load
(doc/verification.rst, Proof time). In the mutants
step M21 took 20 s, M27 40 s and M23, which still compiles its whole bench, 164 s.

M23 and M27 were timed on the RTL of commit 913ac3b with
`make mutants BUILD_DIR=build-mutants JOBS=2 MUTANTS_ARGS="M23 M27"`, each time after a
`make test` with `MATCH='^small (all_pinned|err_rsp_no_credit|random|connect_many|random_io|tput_full_seq_c1)$'`,
which builds the small top-level bench and runs the two catching tests and six others. Two
layouts and a synthesis ran beside them. With the earlier flags, which had expression
lifting on, no public registers and one compile job per mutant, M23 and M27 each compiled
their whole bench. With the current flags 198 of the 422 compilations of the two builds were
served from the cache, and M27 finished first, so M23 compiled with two jobs for most of
its build. Both mutants were killed each time. With the current flags M21 and M02, run
the same way after a `make test` of their catching tests at a load average of about 18,
took 33 s and 19 s and were killed, with 245 of their 249 compilations served from the
cache.

| measure | earlier flags | current flags |
|---|---|---|
| load average during the mutants step | 25 to 32 | 31 to 33 |
| M23 (`small all_pinned 1`) | 938 s | 529 s |
| M27 (`small err_rsp_no_credit 1`) | 937 s | 111 s |
| mutants step, wall-clock | 940 s | 530 s |
| mutants step, CPU | 1,088 s | 615 s |
| cold build of the small top-level bench, CPU, side by side at a load average of 28 to 34 | 542 s | 571 s |
| the eight tests, four runs each, CPU, side by side at a load average of 30 to 34 | 48.1 s | 48.4 s |

The `make test` runs themselves took 554 s of CPU time with the earlier flags and 624 s
with the current ones, at load averages of 19 to 25 and 30 to 31, so they cannot be
compared. The side-by-side build ran the test step's Verilator command without ccache for
both flag sets at once. The current flags cost 5% more CPU time there, about half of it in
the symbol tables that Verilator writes for public signals (1 MB of C++ against 7 kB). The
test runs are unchanged within 1%. The large bench, the unit benches and a CI run with the
current flags were not measured, and the large and unit benches were verilated but not
compiled.

The chain checks of nhn_trackers used to run twice in simulation, once in a
simulation-only block and once in the invariants, whose pair loop compares the lines of
every two trackers. Only the invariants remain, evaluated in simulation through arrays
keyed by line and by tracker. The CPU time of the test step was measured on six
large-build top-level tests (`tput_full_seq_c1` twice, `connect_many`, `random_reset`
seed 5, `random_io` seed 7 and `random` seed 2), each run from the bench binary of the
source before and after this change side by side, so that both saw the same load
(a load average of 35 to 40). Together they took 161.6 s of CPU time before and 135.5 s
after, 16% less. `connect_many` fell from 84.8 s to 66.5 s. A larger set of 14 tests run
before and after at different times, at load averages of about 22 and about 38, took
171.5 s and 178.7 s, so CPU times taken at different loads cannot be compared. A whole
`make test` was not measured before and after.

Without DFG the Verilator run of the proof harness, which is all RTL, took about 7% more
CPU time (2.73 s against 2.56 s, the mean of three runs each). The test benches were not
measured with and without DFG.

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
| streaming ReadShared, SF full, seq c1 | 0.458 | 0.110 | 0.45 / 0.11 |
| streaming ReadShared, SF full, seq c4 | 0.458 | 0.111 | 0.45 / 0.11 |
| streaming ReadShared, SF full, rand c1 | 0.456 | 0.111 | 0.45 / 0.11 |
| streaming ReadShared, SF full, rand c4 | 0.455 | 0.114 | 0.45 / 0.11 |
| write-back streaming (no requirement) | 0.349, 63 writes in flight | 0.119, 16 in flight | |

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

dv/mutants.tsv holds rows M01 to M45. M03 and M19 now name their lines in
rtl/core/nhn_ingress_slots.sv, where the class choice and the offer register moved when
nhn_ingress was split, and the other rows on the ingress and tracker files name the new
line numbers of the same text. M04 and M08 left the table because the atomic unit
rewrote their lines, and M14 because the way pin hand-over in nhn_trackers that it named
was replaced by a pin that lasts through the tracker's free cycle. M25 left it because
the snoop unit's response check no longer indexes the owed bits by the full agent number,
only by the agents of the response's own lane. M31 to M35 (control unit), M36 to M41
(I/O port) and M42 to M45 (atomic unit) were drawn with scripts/mutants_draw.py from each
unit's own files once its tests passed. 40 rows are
killed by their named tests and run in CI (`make mutants MUTANTS_ARGS=--ci`), most of
them in the small build. M45 is waived as equivalent with the reason in the table. M07
was waived as equivalent until the registered tracker counts began to read the
allocation bit it clears, and it is now killed by `small crossing` through the check of
the registered free count against the entries. `make formal` passes: the bounded proof of the properties, the progress
properties and the invariants to 18 cycles from reset with the I/O master sending, and
the proof harness run in Verilator for two seeds (doc/verification.rst). Its run time
with every addition of this release is given with the CI step times above. Of
`make formal-deep`, the chain cover task passes and reaches a chained request running
at step 23, while the cover task was stopped unfinished. The proof to 32 cycles, run
on its own with smtbmc and bitwuzla, passed steps 0 to 26 in 70 minutes
under a load average of 14 to 38 and was stopped in step 27, so it fails. Steps 19 to 26
took between 3 and 11 minutes each, where abc bmc3 had needed 23 minutes for step 20.
`make formal-prove` (k-induction with k = 4) passes its base case and fails its
induction step on `i_req_named`, the check that every place of a request at the home
names the agent's own request, so neither one active tracker per line nor inclusion is
proved unbounded. `make formal` passes with the invariants added for that proof (with yices in place of bitwuzla, its
`bmc` task took 47 min 33 s beside the prove runs). The tasks of
`make formal-bounds`, each run on its own with sby, prove the pass bound by
k-induction, and the other progress properties fail their induction step. `make model`
passes both models (results in doc/models.rst). `make lint` passes on the large, small,
formal and pnr builds, and `make elab` on the large, small and pnr builds.

`make regress JOBS=3` runs every random test of both builds, 640 runs for 20 seeds. On
the shipped design and testbench it passed every run (640 of 640, seeds 101 to 120, 38 min
47 s on the shared machine while a synthesis, two layout jobs and CI ran beside it).

Before the ingress timing changes, the oldest-first snoop pick and the proof invariants
were merged, it was run three times, on the testbench as it stood at each run. The wall
times are those of the shared machine, with the benches served from the compiler cache
except in the first run, where building the large testbench took about 14 minutes of its
time.

| seeds | testbench | large | small | wall time |
|---|---|---|---|---|
| 101 to 120 | before the fixes below | 313 of 320 | 313 of 320 | 44 min 12 s |
| 101 to 120 | every fix but the last | 320 of 320 | 320 of 320 | 18 min 37 s |
| 121 to 140 | every fix but the last | 319 of 320 | 319 of 320 | 24 min 5 s |

Every failure came from the testbench, and none from the design.

| test | build | seeds | cause | fix |
|---|---|---|---|---|
| `sf_pipe/random` | large | 117 | the bench counted a woken pass's own way pin against its victim, although on a miss that pin names a way its line has left | the pass's own pin is left out |
| `random_io`, `random_mix` | large | 110, 120 | the reference model took the pending I/O writes of a line only as a prefix on top of an agent's full-line write, while the home had placed the oldest of them ahead of that write | a read may show a run that skips writes taken before the agent's write |
| `random_io_bp` | large | 101, 103, 119 | fewer than 50 I/O bursts in the fixed window, a floor with no basis in the specification (see the known issues) | traffic runs until 50 bursts have completed |
| `random_io_bp` | small | 102, 105, 107, 113, 114, 115, 118 | as above | as above |
| `random_io` | large | 102 | as above | as above |
| `random_io`, `random_mix` | large, small | 129, 122 | an I/O read that returned the value from before an I/O write settled the line to that value, although the read can be placed anywhere from its acceptance to its last beat | an I/O read settles nothing |

The last fix was checked on the CI list and on seeds 101 to 140 of the I/O random tests,
with no new failure: `random_io`, `random_io_bp`, `random_io_reset`, `random_io_err` and
`random_mix` in the small build (200 of 200 passed) and the first four in the large build
(160 of 160), and then by the whole run on the shipped design above. Each seed that found a
fault joined the CI list (`sf_pipe/random` 117, `random_io` 110 and 129,
`random_mix` 120 and 122, and small `random_io_bp` 118).

The reference model now places each I/O line write at its own memory write and compares
every atomic's memory write with its result (doc/verification.rst). With it, the
affected directed tests and the I/O, atomic and mix random tests pass on their CI seeds
(58 of 58 in the small build, 60 of 60 in the large build, counting the I/O port unit
bench), and `make regress` of the nine random tests `random_io`, `random_io_bp`,
`random_io_reset`, `random_io_err`, the four `random_atomic` tests and `random_mix`
passed 180 of 180 runs in the small build (seeds 101 to 120) and 90 of 90 in the large
build (seeds 101 to 110). Of the 22,711 I/O line writes of the small runs one was placed
ahead of a MakeUnique and one was left undecided, and of the 18,255 of the large runs
three and three (see the known issues). The whole test list of both builds passed except the
three tests listed as known issues (152 of 154 small, 158 of 159 large).

The retry monitor judges every wait for a CreditGrant in every top-level test against the
specification's grant bound for its situation (doc/verification.rst, Retry monitor). With
`make test MATCH='^(large|small) [^/]*(retry|grant|io|credit|connect|random|smoke)'` at
commit cdd8e50, the 125 top-level tests of both builds that the pattern selects passed,
and so did the 31 I/O port unit tests it also selects. The top-level tests judged 86,660
waits, 27,092 of them with an I/O burst of their class in flight. Another 29,794 waits,
of agents that stalled their RSP_OUT traffic, have no stated bound and were counted
only. The least margin, 885 cycles, was that of `small evict_reserve_retry`, and H
measured at the ports reached 35,157 cycles in `large connect_snoop_in_sweep`, so most
of these bounds are loose (see the known issues).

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
inside them. Paths that cross units, for example from nhn_rsp_out's CreditGrant queue
into the ingress arbiters, are timed whole. What the hierarchy costs is
optimization across boundaries: constants and unused outputs are not propagated into
the next unit, and a path through several units is mapped in pieces, so such paths and
the cell count can come out worse than a flat mapping would give.

The SF bits are counted from the macros placed under the SF array instance. Each
top-level unit's cells, standard-cell area and flop share are printed from the flow's
synthesis statistics, and the target fails if they are missing.

The tracker counts that the ingress admission and grant rules read are registers in
nhn_trackers, so no path runs from a tracker entry's state into the margins. The table
gives the full runs. Commit 2114e38 is the RTL before that change. Commit c6df95a
registers the counts, splits the ingress and fixes the grant rule and round robin.
Commit 913ac3b, whose logic is the shipped RTL, also counts the RetryAcks in flight from
the registered RetryAck choice, takes the grant round robin's requests from registered
counts, and lets an agent whose RSP_OUT traffic does not move give up its turn.

| figure (`make synth`) | large, 2114e38 | large, c6df95a | large, 913ac3b (shipped) | small, 913ac3b (shipped) | requirement |
|---|---|---|---|---|---|
| standard cells | 646,961 | 647,260 | 647,928 | 204,706 | |
| standard-cell area | 81,270 um^2 | 81,596 um^2 | 81,575 um^2 | 26,873 um^2 | |
| macros | 64 fakeram7_2048x39, 6 fakeregfile_32x46 | as before | as before | 8 fakeram7_2048x39 | |
| macro area | 217,380 um^2 | 217,380 um^2 | 217,380 um^2 | 27,096 um^2 | |
| SF bits per tracked line (netlist macros) | 39.00 | 39.00 | 39.00 | 39.00 | at most 40 |
| buffers added on high-fanout nets | 52,362 | 52,307 | 51,995 | 16,688 | |
| worst slack at 2,222 ps | -172.0 ps | -222.0 ps | -243.1 ps | +375.7 ps (no failing endpoint) | 0 or more |
| total negative slack | -2,105 ps | -26,179 ps | -26,033 ps | 0 | 0 |
| failing endpoints | 28 | 276 | 237 | 0 | 0 |

At 2114e38 every failing endpoint is a grant offer or grant register of
nhn_ingress_grant, and the worst path (58 cells) starts at a tracker entry's phase
register and runs through the tracker counts into the margin sums. From c6df95a on, no
failing path starts in nhn_trackers. At 913ac3b every failing endpoint is in the ingress.
The worst 18 are grant reservation counts of nhn_ingress_grant (-243.1 ps, 58 cells),
on paths that start at a stage valid register of nhn_req_pipe and run through the
request slots into the counts. 75 request registers of nhn_ingress_slots (-151.4 ps)
and 144 class arbiter masks (-135.8 ps) fail from an owed-grant count through the grant
choice. The small build meets setup before placement, with 375.7 ps to spare at
913ac3b (262.6 ps at c6df95a), on its worst path from the ingress request valid register
through the grant choice into the offer register.

nhn_ingress was also synthesized alone in the large build (`NHN_UNIT=nhn_ingress`, the
flow's synthesis with syn/config.mk, timed with syn/timing.tcl and the port budgets of
syn/constraints.sdc). syn/timing.tcl prints the worst slack over every endpoint, ports
included, so the register-to-register figures were read by hand from the same netlist
after the same set-up, with OpenROAD's `find_timing_paths -from [all_registers] -to
[all_registers]`. nhn_trackers alone meets timing with its registered counts.

| unit alone, large (`NHN_UNIT`) | RTL | cells | area | worst register-to-register slack | failing register-to-register endpoints |
|---|---|---|---|---|---|
| nhn_trackers | c6df95a | 169,651 | 17,895 um^2 | +642.5 ps | 0 |
| nhn_ingress | before the stall flag | 35,612 | 4,789 um^2 | -70.2 ps | 138 |
| nhn_ingress | 913ac3b (shipped) | 36,257 | 4,885 um^2 | -7.0 ps | 7 |

Alone, the shipped ingress fails register to register only in the offer register, from
an owed-grant count through the grant round robin and the grant choice, and the full
build adds the paths that enter it from nhn_req_pipe and nhn_trackers. A version of the
ingress that chose the offer both with and without the grant of the cycle, and let the
grant select one at the registers, met timing alone with +162.1 ps to spare. It was not
shipped, because the Verilator run of the proof harness showed a different grant order
with it. On seed 1 an agent then waited 119 cycles for a grant, against 102 cycles
with the shipped ingress and the 104-cycle limit of `promote_bound`, so the change was
not the pure retiming it was meant to be, and the cause was not found.

Per unit, from the full runs (`make synth`):

| unit | large, 2114e38 | large, c6df95a | large, 913ac3b | small, c6df95a | small, 913ac3b |
|---|---|---|---|---|---|
| u_trackers | 171,337 cells, 17,944 um^2 | 167,764 cells, 17,808 um^2 | 169,100 cells, 17,867 um^2 | 36,136 cells, 3,895 um^2 | 35,577 cells, 3,879 um^2 |
| u_snoop | 57,945 cells, 8,133 um^2 | 58,559 cells, 8,221 um^2 | 58,559 cells, 8,221 um^2 | 9,393 cells, 1,295 um^2 | 9,393 cells, 1,295 um^2 |
| u_data_path | 173,448 cells, 23,293 um^2 | 174,672 cells, 23,348 um^2 | 173,856 cells, 23,298 um^2 | 67,426 cells, 9,370 um^2 | 67,773 cells, 9,399 um^2 |
| u_io_port | 70,127 cells, 8,684 um^2 | 69,862 cells, 8,678 um^2 | 70,096 cells, 8,680 um^2 | 42,497 cells, 5,578 um^2 | 42,437 cells, 5,563 um^2 |
| u_req_pipe | 58,795 cells, 8,126 um^2 | 58,073 cells, 8,048 um^2 | 58,046 cells, 8,047 um^2 | 12,721 cells, 1,836 um^2 | 12,769 cells, 1,838 um^2 |
| u_mem_port | 51,440 cells, 6,625 um^2 | 51,408 cells, 6,608 um^2 | 51,220 cells, 6,604 um^2 | 16,355 cells, 2,098 um^2 | 16,061 cells, 2,085 um^2 |
| u_ingress | 33,384 cells, 4,498 um^2 | 36,620 cells, 4,891 um^2 | 35,912 cells, 4,836 um^2 | 12,313 cells, 1,662 um^2 | 12,399 cells, 1,673 um^2 |
| u_rsp_out | 18,083 cells, 2,539 um^2 | 17,964 cells, 2,568 um^2 | 18,251 cells, 2,545 um^2 | 4,180 cells, 598 um^2 | 4,146 cells, 596 um^2 |
| u_rsp_in | 6,662 cells, 911 um^2 | 6,515 cells, 906 um^2 | 6,646 cells, 910 um^2 | 1,462 cells, 204 um^2 | 1,468 cells, 203 um^2 |
| u_ctrl | 5,494 cells, 720 um^2 | 5,577 cells, 724 um^2 | 5,996 cells, 770 um^2 | 2,456 cells, 339 um^2 | 2,392 cells, 331 um^2 |

The per-unit figures come from the synthesis statistics, without the macros, the few
cells at the top level and the buffers of the timing run, so their sums differ slightly
from the totals of the first table. The large build took about 90 minutes to synthesize
and 20 minutes to time on the shared 8-core machine, the small build about 30 minutes
in all. At 913ac3b, beside two layouts and a load average of 10 to 30, the large build
took about 2 h 20 min to synthesize and 20 minutes to time, and the small build 12 minutes
in all.

The shipped snoop unit picks the oldest stored snoop rather than round robin over the
trackers. A flow synthesis of nhn_snoop alone in the large build (`NHN_UNIT=nhn_snoop`,
timed with syn/timing.tcl at the slow corner before placement) compares the two picks:

| nhn_snoop, large | round-robin pick | oldest-first pick |
|---|---|---|
| standard cells | 49,426 | 58,096 |
| standard-cell area | 6,744 um^2 | 8,177 um^2 |
| flops | 7,922 | 9,890 |
| worst register-to-register slack at 2,222 ps | +916 ps | +1,332 ps |
| worst slack, ports included | +458 ps | +555 ps |

The 2,016 age bits and the oldest-first compare account for the growth.

### Layout

`make pnr` runs the stock OpenROAD flow on ASAP7 (synthesis, floorplan, placement, clock
tree, routing and the final report) for the pnr build, from the same syn/config.mk and
syn/constraints.sdc as `make synth`. The pnr build (rtl/cfg/pnr/nhn_cfg_pkg.sv,
rtl/nhn_pnr.f) is built from the shipped RTL with the agent and tracker counts of the
formal build, and its snoop filter keeps 2,048 sets, so each of its two ways is one
fakeram7_2048x39 macro.

| parameter | pnr | small |
|---|---|---|
| agents | 2 | 4 |
| SF sets and ways | 2,048 by 2 | 2,048 by 8 |
| SF macros (fakeram7_2048x39) | 2 | 8 |
| trackers | 4 | 16 |
| trackers reserved for evictions, for each class | 1, 0 | 1, 1 |
| data buffers | 2 | 6 |
| write-tracking entries | 4 | 16 |
| I/O line slots | 2 | 4 |

The flow's synthesis of the whole pnr build, mapped flat, gives 90,855 standard cells
and the two macros. Most of these cells do not scale with the configuration. The
256-bit memory and DAT data path alone has 32,185 of them, and the I/O port keeps its
128-bit data and 16-entry AW and AR queues in every build. The parameters left to
reduce size only small queues, so the top level cannot be brought near 40,000 cells.
The layout therefore runs at the size of the pnr build, one unit at a time: `make pnr`
lays out each of the ten units under nhn_top as a block of its own (`NHN_UNIT` in
syn/config.mk), with every unit elaborated from the pnr configuration package.
`PNR_UNITS` selects units, for example `make pnr PNR_UNITS=nhn_req_pipe`, and each
unit's flow runs in build/pnr.

Every port of a unit gets the budgets of syn/constraints.sdc against the 2,222 ps
clock. Every input and output has an external delay of at most 667 ps and at least
111 ps (30% and 5% of the period), the reset input included. A path that crosses
units is therefore timed only against these budgets, and the whole path is timed by
`make synth`, before placement.

#### Floorplan

A unit laid out alone carries every port on its die edge, where the pin placer puts
them on M4 and M5 at least two tracks (96 nm) apart. Each core is sized from its cells
at 30% utilization, and grown where the ports need more than 0.24 um of die perimeter
each, which keeps them to 40% of the pin slots (`NHN_PORT_EDGE` in syn/config.mk,
applied by syn/floorplan.tcl before the floorplan is made). Cells are then spread to a
placement density of 0.45. nhn_mem_port, nhn_data_path and, by a small margin,
nhn_trackers are sized by their ports, and the other units by their cells.

The figures below come from floorplan and pin placement runs of each unit at the
earlier setting of 40% utilization, on the RTL of commit 2114e38. The pin placer puts
each port near its logic, so even a unit with a quarter of its slots taken fills every
slot along part of its edge.

| unit | ports | cells | die side at 40% | pin slots | slots taken | edge with every slot taken |
|---|---|---|---|---|---|---|
| nhn_ctrl | 502 | 1,999 | 28.3 um | 1,116 | 45% | 20 um |
| nhn_snoop | 508 | 2,301 | 30.0 um | 1,188 | 43% | 15 um |
| nhn_trackers | 873 | 6,386 | 46.5 um | 1,872 | 47% | 35 um |
| nhn_ingress | 494 | 6,977 | 51.6 um | 2,088 | 24% | 5 um |
| nhn_mem_port | 1,295 | 6,892 | 50.3 um | 2,032 | 64% | 75 um |
| nhn_io_port | 1,047 | 30,202 | 102.3 um | 4,200 | 25% | 35 um |
| nhn_data_path | 2,103 | 32,185 | 108.8 um | 4,472 | 47% | 115 um |

The ports are not what stopped nhn_trackers. nhn_ctrl and nhn_snoop had routed with
no violation at the same share of taken slots. Laid out at 40% utilization and a
placement density of 0.60, nhn_trackers ended the first pass of detailed routing with
2,831 violations, of which 2,669 were on M2 and M3 (end-of-line keep-out and spacing,
metal spacing and shorts) and 104 on M4 and M5, the pin layers. Global routing had no
overflow and used 19% of the routing capacity, 41% on M2 and 36% on M3 but under 8%
on M5 to M7. The placed cells stood at 50% to 58% of every 4 um square of the core,
with about 25 cell pins per um^2. The router runs short of M2 and M3 tracks to the cell
pins, so the cells are now spread thinner. The first pass took 24 minutes on the loaded
machine, and the second was stopped half way with 2,155 violations.

nhn_req_pipe has its own floorplan, a die of 92.0 by 199.8 um. Its two SF macros
(20.33 by 166.6 um, every pin on M4 along one long edge) are placed by
syn/macro_place.tcl against the left and right edges of the core, the left one
mirrored, so both pin edges face the logic between them. The macros block M1 to M4,
so no port is placed on the die edge beside them, and their halo is 4 um. Macros and
cells take 44% of the core.

After routing, each unit's layout is timed at the slow (WC) and fast (BC) corners with
the extracted parasitics, reset recovery and removal included (syn/pnr_report.tcl).
The target fails on a missing report or report section, on an unrouted net, on a
router DRC violation, or on negative setup or hold slack at either corner
(scripts/pnr_report.py).

#### Results

Seven units pass `make pnr` with the floorplan above (`make pnr PNR_UNITS=...` for
each). nhn_ctrl, nhn_rsp_in, nhn_rsp_out, nhn_snoop and nhn_mem_port were run on commit
208a20a at a load average of about 6 to 10, nhn_trackers on commit 913ac3b at a load
average of about 15 to 30, and nhn_ingress on commit 6eedc88 at a load average of about
3 to 9. For every one of them the logic that synthesis reads is the shipped RTL, because
the later commits add only invariants and checks to these units. nhn_ingress took
35 minutes in all, and its detailed routing passes ended with 2,004, 230, 101 and 0
violations. An earlier layout of nhn_ingress, on the RTL before the stall flag of the
grant round robin, also passed.

| figure (`make pnr`) | nhn_ctrl | nhn_rsp_in | nhn_rsp_out | nhn_snoop | nhn_mem_port | nhn_trackers | nhn_ingress |
|---|---|---|---|---|---|---|---|
| standard cells | 2,414 | 677 | 1,993 | 2,635 | 8,087 | 7,199 | 7,984 |
| standard-cell area | 312.4 um^2 | 96.2 um^2 | 289.8 um^2 | 346.3 um^2 | 1,053.6 um^2 | 868.6 um^2 | 1,101.8 um^2 |
| core area | 917.7 um^2 | 310.8 um^2 | 919.4 um^2 | 1,039.3 um^2 | 6,021.4 um^2 | 2,729.5 um^2 | 3,410.7 um^2 |
| die area | 1,049.6 um^2 | 391.5 um^2 | 1,053.5 um^2 | 1,182.3 um^2 | 6,362.8 um^2 | 2,962.4 um^2 | 3,664.5 um^2 |
| utilization | 34.0% | 31.0% | 31.5% | 33.3% | 17.5% | 31.8% | 32.3% |
| nets routed, unrouted | 3,080, 0 | 799, 0 | 2,134, 0 | 2,990, 0 | 9,075, 0 | 8,096, 0 | 8,825, 0 |
| router DRC violations | 0 | 0 | 0 | 0 | 0 | 0 | 0 |
| worst setup slack, WC | 657.2 ps | 986.1 ps | 703.7 ps | 687.5 ps | 544.1 ps | 284.3 ps | 44.8 ps |
| worst hold slack, WC | 11.6 ps | 20.2 ps | 9.5 ps | 15.4 ps | 25.0 ps | 23.4 ps | 25.5 ps |
| worst setup slack, BC | 845.6 ps | 1,300.3 ps | 805.4 ps | 796.5 ps | 734.9 ps | 613.9 ps | 501.3 ps |
| worst hold slack, BC | 29.1 ps | 38.4 ps | 38.6 ps | 37.8 ps | 37.1 ps | 36.0 ps | 36.8 ps |

nhn_trackers, which had not finished detailed routing in two earlier attempts, took
88 minutes of detailed routing at a load average of 15 to 30. Its five passes ended
with 2,452, 404, 281, 1 and 0 violations, and the router peaked at 3.4 GB.

Three units have no routed layout. Each was stopped in detailed routing, or before it,
because it could not finish in the time available. The figures are the last ones the
flow reported, with the parasitics of that stage.

| figure (`make pnr`, last stage reached) | nhn_req_pipe | nhn_io_port | nhn_trackers, earlier settings |
|---|---|---|---|
| RTL commit | 2114e38 | 913ac3b | 2114e38 |
| last stage finished | global routing | global routing | global routing |
| standard cells, with tap, end and buffer cells | 9,211 | 30,861 | 7,834 |
| standard-cell area | 966.0 um^2 | 4,538 um^2 | 879.0 um^2 |
| macro area | 6,774.0 um^2 | | |
| core area | | 13,379.1 um^2 | |
| die area | 18,384.8 um^2 | | 2,160.4 um^2 |
| utilization | 43.6% | 34% | 44.7% |
| worst setup slack, WC | 137.4 ps | 690.8 ps | 259.9 ps |
| detailed routing when stopped | first pass 1,135 violations in 40 minutes, second pass at 30% with 815 | first pass 6,186 violations in 36 minutes, the router at 10.8 GB, second pass at 10% | first pass 2,831 violations in 24 minutes, second pass at 50% with 2,155 |

nhn_io_port (30,202 cells before placement) was laid out for the first time. Its
router grew past 10 GB while two other layouts, two syntheses and the CI steps shared
the 24 GB machine, so it was stopped to keep the others running. The nhn_trackers run
at the earlier settings is the one read in the floorplan section, and nhn_req_pipe was
run at a load average of about 33.

nhn_data_path was started on the RTL of commit 2114e38 with the earlier settings and
stopped after 77 minutes, in the pin access of global routing, because its detailed
routing could not have finished in the time available. Its placement stood at the same
50% to 56% cell density as that of nhn_trackers at those settings, and its figures up to
the clock tree were not kept. It has not been laid out with the floorplan above.

Two earlier attempts at nhn_req_pipe used a 20% square core of 38,194 um^2 with the
macros placed by the flow's macro placer. One stopped at 80% of the first routing pass
with 901 violations and the detailed router at 9.4 GB. The one before it, with a 2 um
halo, ended the first pass with 1,815 violations.

### Gate-level simulation

`make gls` builds the top-level testbench against the flow's synthesized netlist of
the whole pnr build (1_2_yosys.v), with the platform's ASAP7 combinational cell models,
behavioral models of the flops and of fakeram7_2048x39 (dv/gls), and runs `smoke`. The
platform's own model of the macro is not used, because it ORs written data into the
word and reads X after an idle cycle. Compiled with `NHN_GATE_LEVEL`, the testbench
reads its white-box views of the home (tracker occupancy, internal error reports) as
idle, because the netlist keeps none of those names, so its error reports are seen only
through the registers and `irq_o`. The cells are inlined and the C++ is compiled without
optimisation. On the shared 8-core machine under load, the build took 5 to 7 minutes and
`smoke` ran in about 1 second.

The platform's flop models are not used in Verilator either. Their function is a
primitive table, and Verilator 5.052 runs the table of DFFASRHQNx1 (the flop with
asynchronous set and reset) so that, when set or reset is driven by a net rather than a
constant, the flop takes the value that another flop loads on the same clock edge. With
those models, `smoke` failed at its first ReadShared miss, which was granted I where E
is expected, with seeds 1 and 2, with every flop starting at zero, and on the netlists
of two RTL versions. The flops in dv/gls are the rising-edge flops of the library
without scan (DFFHQNx1 to x3, DFFHQx4 and DFFASRHQNx1), written with nonblocking
assignments. A netlist with any other sequential cell fails to build.

`make gls-x` runs the same netlist in Icarus Verilog (dv/gls/nhn_gls_x_tb.sv), with
the platform's own cell models. Every flop and macro word starts at X, every input is
idle and known, and reset is held for 10 cycles and then released for 3,000 cycles,
which covers the SF initialization of 2,048 cycles.
From the second cycle of reset on, every valid, ready and credit output, `apb_pready_o`
and `irq_o` are checked for X and Z on each cycle.

| check | netlist | result |
|---|---|---|
| `make gls` (`smoke`, seed 1) | shipped RTL (commit 6eedc88), 90,457 cells | passes |
| `make gls-x` | shipped RTL (commit 6eedc88), 90,457 cells | passes |
| `make gls` (`smoke`, seed 1) | RTL of commit c6df95a, 90,337 cells | passes |
| `make gls-x` | RTL of commit c6df95a, 90,337 cells | passes |
| `make gls` (`smoke`, seed 1) with the platform's flop models | RTL of commit 913ac3b, 90,064 cells | fails, the first ReadShared miss granted I |

With reset never asserted, the `make gls-x` bench reports X on every agent valid and
credit output, so that check can fail.

## Release status

Release 1.0 is declared only when every unit is built, both builds meet timing in `make
synth`, `make pnr` passes, and the known issues hold no data corruption or hang. Every
unit is built, and the small build meets timing at commit 913ac3b. These are missing:

- The large build fails setup in `make synth` by -243.1 ps at 237 endpoints of the
  ingress at commit 913ac3b, whose logic is the shipped RTL (see Synthesis and timing).
- `make pnr` passes for seven units. nhn_req_pipe, nhn_io_port and nhn_data_path have
  no routed layout (see Layout).
- The known issues hold one wait that no bound is shown for: I/O requests of two
  reserved classes that may lose every freed tracker to granted agent resends, read
  from the logic and not seen in simulation.

## Known issues

Each line names what fails or is missing and why. dv/known_issues.txt lists the same
items for `make test`.

- Setup timing at 450 MHz fails in the large build (`make synth`, see Synthesis and
  timing). At commit 913ac3b, whose logic is the shipped RTL, 237 endpoints of the
  ingress fail, the worst by -243.1 ps (TNS -26,033 ps), from a stage valid register of
  nhn_req_pipe through the request slots into the grant reservation counts, and the
  others from an owed-grant count through the grant choice into the request registers
  and class arbiter masks. No failing path starts in nhn_trackers. The best full-build
  figure is -172.0 ps at 28 endpoints (commit 2114e38). The small build meets timing at
  913ac3b.
- While I/O requests of two reserved classes both wait with no tracker of their
  classes, granted agent resends can take every tracker that frees. The specification's
  I/O bound J holds only while at most one class is below its reservation with waiting
  I/O requests as its only demand. This was read from the logic and has not been seen in
  simulation. The tests `io_reserve_two_classes` and `random_io_reserve` build the case in
  both builds, with I/O reads of classes 1 and 2 waiting together (978 cycles in the large
  and 1,045 in the small directed run) while granted requests of the agents' classes are
  resent, and hold every read to J. At commit 0588a5b no read waited more than 310 cycles
  against a J of at least 11,186 cycles, in `make test` and in `random_io_reserve` on
  seeds 101 to 140 of the small build and 101 to 120 of the large build (bench binaries of
  that `make test` run by hand).
- The specification gives the I/O port no line rate under load. Reads and writes are
  each sent in the order of their own channel, so one page-long INCR burst holds the line
  operations of every later burst in its direction. In `random_io_bp` seed 118 of the
  small build, a 61-line read took about 4,100 cycles, and a one-beat read on another ID
  that was accepted after it completed only after it. The random I/O tests
  therefore run until 50 bursts have completed rather than for a fixed time, and they
  check that a burst completes at least every 40,000 cycles, not a rate. A loss of I/O
  bandwidth under agent load would not fail them.
- The miss and hit latency is 6 cycles, the specification's limit, and the small
  build's SF-full streaming figures are 0.110 to 0.114 against 0.11, so neither has
  margin for another cycle on the miss path.
- The I/O port's bandwidth against the 120-cycle memory is bounded by its line slots
  (8 or 4, each held about 130 cycles by a read) to about 0.05 lines per cycle in the
  large build (0.022 in the small build), well under the 0.25 lines per cycle of its
  data bus.
- No unbounded proof of inclusion or one active tracker per line has closed.
  k-induction of one active tracker per line with the invariants (`make formal-prove`,
  k = 4, 2 min 46 s) passes its base case and fails its induction step on
  `i_req_named`, from a state in which a chained tracker holds the same request fields
  as the executing tracker ahead of it. Inclusion has no induction invariants that tie
  the agents' MOESI states to the SF entries and the snoops in flight yet. The properties are proved to 18 cycles with the
  invariants (`make formal`) and to 27 cycles without them (`make formal-deep` with
  bitwuzla, stopped in step 27 of 32), short of the cover events at steps 27 and 28. Of the progress properties that make up the completion and grant bounds, only
  the pass bound is proved by k-induction (`make formal-bounds`). The others fail their
  induction step, and six of them have limits that no bounded proof reaches, so only the
  Verilator runs of the proof harness check them. The harness leaves the APB port idle,
  and its I/O master runs only in the `bmc` and `cover_io` tasks, where the first I/O
  tracker executes at step 13 and no I/O burst completes within the 18 cycles
  (doc/verification.rst).
- An I/O line write and a MakeUnique of its line that completes while the write's memory
  write is still queued at the home may be ordered either way (interface specification,
  Line operations). The reference model takes the order from the data of that memory
  write, from whether the MakeUnique's CompAck had been sent, or from a SnpMakeInvalid
  that only the I/O write can have sent. When none of these shows it, which needs a
  full-line write, both values stay possible until a transfer of the line shows which
  one the home took. The random I/O tests print the count as `RESULT io_writes`.
- `make pnr` passes for nhn_ctrl, nhn_rsp_in, nhn_rsp_out, nhn_snoop, nhn_mem_port,
  nhn_trackers and nhn_ingress on their shipped logic, with the floorplan of
  syn/config.mk. Three units have no routed layout.
  nhn_req_pipe met timing through global routing and was stopped in detailed routing,
  with 815 violations in its second pass, the best of three attempts. nhn_io_port,
  laid out once, met timing through global routing (+690.8 ps at WC) and was stopped in
  its second routing pass after a first pass with 6,186 violations, its router at
  10.8 GB. nhn_data_path was stopped in global routing with the earlier settings and
  has not been run with the current floorplan. Routing, router DRC and post-route
  timing are therefore unknown for these three units. The pnr build has about 90,000
  cells, so the units are laid out one at a time and a path between units is timed only
  against the port budgets.
- At the fast corner (BC), OpenSTA reports that the timing arcs of the XOR and XNOR
  cells of the platform's FF library are not found in the SS library cells (STA-1111),
  so the fast-corner delays of those cells are in doubt.
- `.ci/run` took 22 minutes with four jobs in its last run, at a load average of 3 to 9,
  and about 79 minutes of CPU time, so on two cores it would take past the half-hour
  aim. No run on an idle machine or on two cores was measured. M23 closes a
  combinational loop in nhn_snoop, which adds scheduler triggers to the model class, so
  it still compiles its whole bench in the mutants step (164 s in that run).
- The retry monitor measures H and S at the ports from above: a request's hold from its
  REQ, and a line operation's hold as its whole I/O burst. Tests that hold responses or
  run long bursts on purpose therefore raise the grant bound far above the wait it
  judges. A wait in which the agent stalled its RSP_OUT traffic has no stated bound and
  is only counted, which is the case for most waits of the backpressure tests. The I/O
  port's own grant waits are not seen at the ports.
- The protocol model is cut down to finish within five minutes. Requests on both
  lines, and three requests outstanding, did not finish in that time, so no request
  on one line meets an eviction or a request on the other and no three-party race is
  checked (doc/models.rst lists the runs and what the model leaves out).
