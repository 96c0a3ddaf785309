Proofs and coverage
===================

The formal build (2 agents, 4 trackers, one 2-way set, ``rtl/nhn_formal.f``) is
checked by SymbiYosys through a harness, ``formal/nhn_formal_tb.sv``, that places
``nhn_top`` between two model agents and a model memory. ``make formal`` runs the
``bmc`` task of ``formal/nhn_formal.sby`` and, beside it, the same harness in
Verilator with its choices drawn at random, where every property is checked again as a
concurrent assertion. ``make formal-deep`` runs the ``cover`` and ``deep`` tasks,
which take too long for CI. ``make coverage`` reports the line, branch and cover-point
coverage of the last ``make test``. CI runs ``make formal`` and ``make coverage``
after the tests.

Formal harness
--------------

Each agent keeps its MOESI state for three lines, all in the single SF set, so that
a third line held at once forces an eviction. The agents follow the agent rules and
the snoop table of the specification and send every request type:

* ReadShared, ReadUnique, CleanInvalid, MakeInvalid and the seven atomics from I
* CleanUnique and MakeUnique from S or O
* WriteBackFull and WriteCleanFull from M or O, with snoops answered from the
  copy-back buffer until CompDBIDResp, and then CopyBack or CopyCancel as the snoops
  left the line
* CleanShared from I, S or E
* Evict from E or S

An agent may also drop an E or S line silently and store to an E line, which takes it
to M without a request. After CompDBIDResp for an atomic it sends the two beats of
its operand, and it sends no CompAck for the CompData. A retried request is resent
with ``granted`` set as soon as the agent holds a grant of its class. A request is
held back in the cycle in which a snoop to its line arrives.

The agents are fair. An agent returns its SNP, RSP_OUT and DAT_OUT credits one per
cycle, offers two slots on each, and sends a waiting snoop response, CompAck or data
beat whenever it holds the credit, in an order chosen by the solver. Once a message
has waited 4 cycles with the credit at hand, the oldest waiting message of the
channel goes first, so every message leaves within 10 such cycles.

The memory is always ready and answers reads and writes in issue order, one cycle
after the address at the earliest. Read data, operands and copy-back data are zero,
because no property depends on data and the payloads only slow the solver. The I/O
port and the APB port are idle, so the connect sequencer and the I/O line operations
are not exercised.

Properties
----------

Inclusion is stated against the logical SF, which the harness rebuilds from the
posted writes of P4. A tracker lists an agent while a snoop to it is deferred in the
tracker or unanswered in the snoop unit, which covers the holders of a line under
eviction.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Statement
   * - ``no_error``
     - No unit reports a protocol or memory error.
   * - ``one_active``
     - No two trackers in ``TRK_EXEC`` hold the same line.
   * - ``included``
     - Every line an agent holds in S, E, O or M is listed for that agent by a valid
       SF entry with its tag, or by an executing tracker of the line.
   * - ``completes``
     - A request that was not retried receives its last completion message within
       256 cycles of being sent.
   * - ``granted``
     - An agent with a retried request and no grant of its class receives a
       CreditGrant of that class within 128 cycles.
   * - ``answered``
     - No message of an agent waits more than 10 cycles in which the agent holds the
       credit of its channel. This checks the fairness of the harness itself.

Cover task
----------

The cover task shows which depth the proof needs to reach the cases that matter. Each
event is marked in the harness and is reached from reset in the step given.

.. list-table::
   :header-rows: 1
   :widths: 24 60 16

   * - Cover
     - Event
     - Step
   * - ``snoop_done``
     - A tracker that sent a snoop has its answer and returns to idle.
     - 23
   * - ``back_invalidation``
     - An eviction tracker sends SnpCleanInvalid to an agent that holds the victim.
     - 27
   * - ``chained``
     - A request waits in ``TRK_CHAIN`` behind another request to its line.
     - 16
   * - ``chain_done``
     - A tracker chained behind another request to its line reaches ``TRK_EXEC``.
     - not reached by 28
   * - ``granted_retry``
     - A request is resent with ``granted`` set, after its RetryAck and a CreditGrant.
     - 18
   * - ``wb_crossing``
     - A SnpUnique reaches an agent for the line of its WriteBackFull before
       CompDBIDResp.
     - 17
   * - ``atomic_done``
     - The last CompData beat of an atomic reaches its requester.
     - 28

The earliest snoop of the cover traces leaves at step 17 (``wb_crossing``). A snoop
needs a line that an agent holds. The first CompData reaches an agent at step 12,
after the SF walk of one row, the first credit, the registered REQ input, the
pipeline and a memory read, and a request to that line executes only after the
requester's CompAck. None of these latencies is set by the configuration package of
the formal build, and the memory model already answers one cycle after the address,
so this horizon could not be moved. The proof is taken past it instead. The harness
carries no data payloads, and the memories are mapped to registers before the proof,
because bitwuzla needs minutes to read a trace back from the array theory.

Results
-------

The times are wall-clock times on a shared machine of eight cores under heavy load
(a load average of about 30).

.. list-table::
   :header-rows: 1

   * - Check
     - Target
     - Engine
     - Depth or length
     - Result
   * - ``bmc`` task, all six properties
     - ``make formal``
     - smtbmc with bitwuzla
     - 18 cycles from reset
     - pass
   * - Verilator run of the harness, concurrent assertions
     - ``make formal``
     - random choices, seeds 1 and 2
     - 200,000 cycles each
     - pass, longest completion 113 cycles, longest wait for a grant 102 cycles
   * - ``cover`` task, the seven events
     - ``make formal-deep``
     - smtbmc with bitwuzla
     - 30 cycles
     - not run to completion
   * - ``deep`` task, all six properties
     - ``make formal-deep``
     - smtbmc with bitwuzla
     - 30 cycles from reset
     - not run to completion

``make formal`` took 3 min 58 s and 7 min 42 s in two runs with two jobs. The proof
task takes almost all of it, and the Verilator build and runs finish beside it. Each
Verilator run issues about 43,000 requests, 8,700 snoops and 15,600 retries and
reaches every cover event hundreds of times. It fails if an event is never reached.

Inclusion, one active tracker per line and the absence of error reports are proved
from reset to 18 cycles, which is past ``chained``, ``wb_crossing`` and
``granted_retry`` but short of the other events. The ``deep`` task is meant to prove
them to the depth of the cover task, and it has not been run to completion. In trial
runs of the same model, smtbmc had not finished step 19 after 8 minutes on it, and
``abc bmc3`` needed 4 minutes for the first 18 steps and almost 10 minutes for step
19 alone, so a proof to step 30 was out of reach on this machine.

The cover steps come from two runs of the cover task's model. The first, to depth 40
without ``chained``, reached five events by step 28 in 37 minutes and had not reached
``chain_done`` when it was stopped after a further 47 minutes on step 28. The
second reached ``chained`` at step 16. A chained request can execute only after the
request ahead of it completes and it has passed the pipeline again, so
``chain_done`` lies well beyond step 16.

Two unbounded proofs were tried and neither finished:

* ``abc pdr`` on all six properties ran for 26 minutes and worked through ten passes
  up to frame 13 without proving or refuting any of them.
* k-induction (smtbmc with yices) on ``one_active`` and ``included`` alone, with k =
  6, failed its induction step. The counterexample starts from a state that cannot be
  reached from reset, in which a line reaches an agent that neither the SF nor a
  tracker lists. Ruling such states out needs invariants that tie the SF, the
  trackers, the snoop unit, the channels in flight and the agents together, and these
  were not written.

The completion bound (256 cycles) and the grant bound (128 cycles) lie far beyond
every proof depth, so a bounded proof cannot violate them, and they are checked only
by the Verilator runs. The bounds are the harness's own figures for this build and
these agents. The grant bound of the specification is larger, because it scales with
the aging threshold of 64 cycles and the longest tracker hold time.

Coverage
--------

Every bench of ``make test`` is built with ``--coverage-line`` and
``--coverage-user`` and with the cover points, and each test writes its own data file
under ``build/test/coverage``. The testbench files are left out of the
instrumentation. ``make coverage`` merges the data of the last ``make test`` with
``verilator_coverage`` and counts the lines and branches of the files under ``rtl/``.
If there is no data, or the last run covered only part of the plan or was built from
other sources or flags, the test plan is run first. The goal is 90% of each. Points are
excluded by file and line in ``dv/coverage_exclusions.txt``, each with its reason.

The report gives the lines and branches hit and found for every file, then the totals
as ``COVERAGE`` lines, every cover point as a ``COVER`` line with its count, and the
tests that left no data. A test that fails or times out writes no data. The target
fails below the goal in either figure or when a cover point is not hit.

The test plan's cover points are SVA cover properties in
``dv/cover/nhn_cover_points.sv``, bound to ``nhn_top`` in every top-level bench.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Event
   * - ``c_wb_crossing_snp_unique``
     - A SnpUnique sent to an agent for the line of its WriteBackFull after the
       request and before its CompDBIDResp.
   * - ``c_victim_beside_live``
     - An eviction taken while another way of its set is held by a live tracker.
   * - ``c_atomic_coarse``
     - Dirty snoop data returned to an atomic that snooped more than one holder
       under a pair vector.
   * - ``c_io_partial_owned``
     - Dirty snoop data returned to an I/O partial write, which merges into it.
   * - ``c_disconnect_owed``
     - A disconnect requested while a snoop response from the agent is owed.
   * - ``c_disconnect_masked_owed``
     - An agent removed from new snoops while a snoop response from it is owed.

Results
~~~~~~~

The figures below are those of ``make coverage`` in a ``.ci/run`` on a fresh clone. They
merge the data of 293 of the 299 tests of the plan, unit benches included. The six
tests that fail as listed known issues (``second_req_variants`` and
``retry_drain_reserve`` in both builds, ``agent_bound_io_waiting`` in the small build
and ``random_io_bp`` seed 8 in the large build) leave no data. The benches are built with
``--output-split-cfuncs 1000`` and ``OPT_SLOW=-O0``, because without them the coverage
registration function of the large testbench alone did not compile within 90 minutes.
Exclusions and their reasons are listed in ``dv/coverage_exclusions.txt`` (24 points).

.. list-table::
   :header-rows: 1

   * - Measure
     - Hit
     - Found
     - Figure
     - Goal
   * - Lines
     - 2375
     - 2375
     - 100.0%
     - 90%
   * - Branches
     - 1982
     - 1982
     - 100.0%
     - 90%

Every cover point is
hit. The I/O slot reservation is counted by the cover points ``c_io_reserve_*`` in
``dv/cover/nhn_cover_io_slots.sv``, because the line counters of the arms of
``slot_reserve`` that end in a return never count.

Cost of the instrumentation
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The coverage instrumentation and the split C++ were measured on the small top-level
bench, on a machine with a load of about 30 on 8 cores, so CPU time is given
rather than wall-clock time.

.. list-table::
   :header-rows: 1

   * - Small top-level bench
     - Build, CPU
     - Run of ``random``, ``tput_full_rand_c4`` and ``random_bp``, CPU
   * - Unsplit, no coverage, all C++ at -O1
     - 248 s
     - 0.43 s, 0.69 s, 0.39 s
   * - Split under an empty ccache, line and branch coverage and cover points,
       run-once C++ at -O0
     - 375 s
     - 0.59 s, 1.49 s, 0.81 s

Coverage builds with the run-once C++ at -O1 did not finish within 30 minutes under
the same load (one such file of the large bench compiled for 24 minutes), so that code
is compiled at -O0.
