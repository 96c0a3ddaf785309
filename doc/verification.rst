Proofs and coverage

The formal build (2 agents, 4 trackers, one 2-way set, ``rtl/nhn_formal.f``) is
checked by SymbiYosys through a harness, ``formal/nhn_formal_tb.sv``, that places
``nhn_top`` between two model agents and a model memory. ``make formal`` runs the
proof tasks of ``formal/nhn_formal.sby`` and then runs the same harness in Verilator
with its choices drawn at random, where every property is checked again as a
concurrent assertion. ``make coverage`` reports the line, branch and cover-point
coverage of the last ``make test``. CI runs both after the tests.

Formal harness
--------------

Each agent keeps its MOESI state for two lines, both in the single SF set. The agents
follow the agent rules and the snoop table of the specification, and send only a
subset of the legal requests:

* ReadShared, ReadUnique, CleanInvalid and MakeInvalid from I
* CleanUnique and MakeUnique from S or O
* WriteBackFull from M or O, with snoops answered from the copy-back buffer until
  CompDBIDResp, and then CopyBack or CopyCancel as the snoops left the line
* Evict from E or S, and the silent drop of an E or S line

A retried request is resent with ``granted`` set as soon as the agent holds a grant
of its class. An agent returns its SNP, RSP_OUT and DAT_OUT credits one per cycle,
offers two slots on each, and sends a waiting snoop response, CompAck or data beat
whenever it holds the credit, in an order chosen by the solver. A request is held
back in the cycle in which a snoop to its line arrives. The memory is always ready,
answers reads and writes in issue order, and returns free read data.

The harness does not send WriteCleanFull, CleanShared or atomics, and leaves the I/O
port and the APB port idle, so the connect sequencer, the I/O line operations and the
atomic unit are not exercised.

Properties
----------

Inclusion is stated against the logical SF, which the harness rebuilds from the
posted writes of P4. A tracker lists an agent while a snoop to it is deferred in the
tracker or unanswered in the snoop unit.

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
       CreditGrant of that class within 64 cycles.

The two bounds are the harness's own figures for the formal build with these agents
and this memory. The grant bound of the specification is larger for this build,
because it scales with the aging threshold of 64 cycles and the longest tracker hold
time.

Results
-------

.. list-table::
   :header-rows: 1

   * - Check
     - Engine
     - Depth or length
     - Time
     - Result
   * - ``bmc`` task, all five properties
     - smtbmc with bitwuzla
     - 14 cycles from reset
     - 58 s
     - pass
   * - ``cover`` task, first CompData to an agent
     - smtbmc with bitwuzla
     - 14 cycles
     - 72 s
     - reached at cycle 12
   * - Verilator run of the harness, concurrent assertions
     - random choices, seeds 1 and 2
     - 200,000 cycles each
     - built and run within the step
     - pass, longest completion 89 cycles, longest wait for a grant 18 cycles

The two proof tasks run side by side, and ``make formal`` took 98 s in all in the
``.ci/run`` whose figures the coverage section gives.

The proof is bounded and shallow. The first CompData reaches an agent 12 cycles after
reset, one cycle later than before the REQ input was registered in the ingress. A
cover run found no snoop within 13 cycles, because a snoop needs a line that an earlier transaction has granted, so the bounded
proof of ``included``, ``one_active`` and ``no_error`` covers only the
first read transactions, and the two bounds are longer than the depth and are not
reached by it. Deeper traces, snoops, retries, grants and both bounds are checked
only by the Verilator runs, which issue about 30,000 requests, 10,000 snoops and
5,000 retries per seed. No unbounded proof (k-induction or PDR) was attempted.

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
merge the data of 274 of the 277 tests of the plan, unit benches included. The three
tests that fail as listed known issues (``io_qos_class`` in both builds and
``random_mix`` seed 12 in the large build) leave no data. The benches are built with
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
     - 2303
     - 2303
     - 100.0%
     - 90%
   * - Branches
     - 1929
     - 1930
     - 99.9%
     - 90%

The branch not hit in that run is a granted Evict that is bounced again, which
``evict_grant_bounce`` now reaches, and the figures above were not measured again
after that test was added. Every cover point is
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
