Protocol and pipeline models
============================

Two Murphi models are checked with Rumur. ``make model`` copies each model into
``build/model``, sets its size constants, generates the verifier with ``rumur``,
compiles it with ``gcc -O2 -mcx16`` and runs it. The models are run outside CI.
By default the protocol model runs in its quick configuration, which finishes in
under five minutes on two idle cores, and ``make model MODEL_CONFIG=full`` runs it
at full size. The script also reads these variables:

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Effect
   * - ``MODEL_SET``
     - empty
     - further constants, for example ``MaxOutstanding=3 EveryRequest=true``
   * - ``MODEL_ONLY``
     - empty
     - run only the named model
   * - ``MODEL_THREADS``
     - 2
     - checker threads
   * - ``MODEL_TIMEOUT``
     - 300
     - limit in seconds, 0 for none
   * - ``MODEL_MEMORY``
     - none
     - limit of the checker's address space in MB

A setting that names no constant of a model is an error. A run passes only when
the checker ends with "No error found", so a run stopped by its time or memory
limit fails.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 22 10 8 12 12 10 10 16

   * - Model and configuration
     - Commit
     - Threads
     - States
     - Rules fired
     - Time
     - Peak memory
     - Result
   * - ``nhn_protocol``, quick
     - f84bb9f
     - 1
     - 898,712
     - 3,286,328
     - 175 s
     - 84 MB
     - no error
   * - ``nhn_protocol``, full
     - e231c42
     - 2
     - 9,680,000 explored
     - about 37,000,000
     - 1,745 s
     - about 0.9 GB
     - not finished, no error in the states explored
   * - ``nhn_protocol``, full
     - 40fa8d3
     - 3
     - 100,660,000 explored
     - about 152,000,000
     - 4,112 s
     - 8,818 MB
     - not finished, out of memory, no error in the states explored
   * - ``nhn_protocol``, one line, three outstanding
     - f84bb9f
     - 2
     - 15,916,322
     - 60,062,449
     - 2,628 s
     - 1,448 MB
     - no error
   * - ``nhn_protocol``, both lines, three outstanding, five request types
     - f84bb9f
     - 2
     - 30,700,000 explored
     - about 141,000,000
     - 4,070 s
     - 2.9 GB
     - not finished, no error in the states explored
   * - ``nhn_pipeline``
     - f84bb9f
     - 1
     - 405,300
     - 1,161,188
     - 25 s
     - 34 MB
     - no error, liveness proved

The protocol model is the same in all three commits. The runs were made with
``scripts/run_models.sh``, which ``make model`` calls, and the settings of each
run are given under Configurations. Times are those reported by the checker.
The runs on e231c42 and f84bb9f shared an 8-core machine with a load average of 15 to 30, so the
checkers got less than their threads' worth of CPU and the times are upper
bounds.

Message model
-------------

``model/nhn_protocol.m`` contains the home, three caching agents and one I/O
agent on two line addresses. Channels are unordered: every message kind has its
own slot per agent and line, and any filled slot can be delivered next. Agents
follow the agent rules and the snoop table of the interface specification, and
a message that a state does not expect is an error. The home chains requests per
line in arrival order and runs the request table, with an SF entry that keeps
state, holders, a pointer or vector mode and the owner pointer. The SF holds one
entry, so a line that needs an entry while the other line holds it evicts the
other line first. Data is a one-bit value that every store inverts, with a ghost
copy of the latest value.

Both the agents and the lines are scalarsets, so Rumur's symmetry reduction
merges states that differ only by a renaming of agents or of lines. Fields that
mean nothing in a state (the data of an I line, the owner of an S entry, idle
tracker fields and empty channel slots) are undefined. Values are only ever
compared, so every line is stored with its latest value 0, and after a write
every value of the line is inverted. A counterexample trace therefore shows the
values of a line flip at each write.

Checked properties:

* Single writer or multiple readers, over copies with no invalidating snoop in
  flight to them.
* Every valid copy holds the latest value, under the same exception.
* Inclusion: every held line is listed, or has an invalidating snoop in flight,
  or is the requester of the running WriteBackFull, or is a holder still owed a
  response by the eviction of its line.
* At rest, memory holds the latest value unless a dirty copy holds it, memory is
  current for S and I entries, and in pointer mode the dirty copy is ``ptr0``.
* Memory is never written with a stale value, and atomics, partial I/O writes and
  reads from memory never use one.
* No deadlock: whenever work is outstanding, a message is in flight or the home
  can act.

Configurations
~~~~~~~~~~~~~~

The size constants at the top of the model select the configuration.

.. list-table::
   :header-rows: 1

   * - Constant
     - Quick
     - Full
     - Effect
   * - ``BothLines``
     - false
     - true
     - both lines carry requests
   * - ``MaxOutstanding``
     - 2
     - 3
     - requests in flight at once, over every agent and the I/O agent
   * - ``EveryRequest``
     - false
     - true
     - CleanShared from S and E, MakeUnique from S and O, and full-line I/O writes
   * - ``AllOps``
     - true
     - true
     - false keeps only ReadShared, ReadUnique, CleanUnique, WriteBackFull and
       Evict at the caching agents

Every configuration leaves out the following:

* An agent has at most one request outstanding over both lines, and the I/O
  agent at most one line operation.
* A pair vector lists every agent. Because three agents cannot reach a third
  holder with a partner listed, the home may also switch to the vector when it
  adds a second holder.
* Credits, retry, grants, disconnect, memory errors and the AXI ordering of the
  memory port are not modelled. A memory write takes effect when the home
  decides it. A snoop response and its data travel as one message.
* Freedom from deadlock is checked per state. Livelock is not checked.

The quick configuration also leaves out the following:

* At most two requests are outstanding at once, so no three-party race is
  checked.
* The second line carries no requests. Its misses are modelled by a rule that
  evicts the first line's entry whenever that line has no live tracker and no
  waiting request, so no request on one line meets an eviction or a request on
  the other.
* Agents in S or E send no CleanShared and agents in S or O no MakeUnique. The
  I/O agent sends reads and partial writes but no full-line writes.

The runs below used ``MODEL_THREADS=2``, ``MODEL_TIMEOUT=0`` and
``MODEL_MEMORY=8192``. The full configuration did not finish. Its run was killed
from outside after 1,745 s, with 9,680,000 states explored, about 3.4 million
states queued and the queue still growing. It explored about 5,500 states per
second. Two configurations that keep three outstanding requests were then run
instead. The full configuration was run again on commit 40fa8d3 with
``MODEL_THREADS=3``, ``MODEL_TIMEOUT=0`` and ``MODEL_MEMORY=11000`` on an 8-core
machine, beside three single-threaded proof runs. It explored about 24,500 states per second and
stopped after 4,112 s when the checker ran out of memory, with 100,660,000 states
explored, about 9.3 million still queued and no error found. Each state takes 68
bytes, and the checker's resident memory peaked at 8,818 MB of its 11,000 MB address
space.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Run
     - Settings
     - What it leaves out beyond every configuration
   * - full
     - ``MODEL_CONFIG=full``
     - nothing
   * - one line, three outstanding
     - ``MODEL_SET="MaxOutstanding=3 EveryRequest=true"``
     - requests on the second line, so no request on one line meets an eviction
       or a request on the other
   * - both lines, three outstanding, five request types
     - ``MODEL_SET="BothLines=true MaxOutstanding=3 AllOps=false"``
     - MakeUnique, WriteCleanFull, CleanShared, CleanInvalid, MakeInvalid and
       atomics at the caching agents, and full-line I/O writes

The run with both lines and five request types was stopped after 4,070 s, with
30,700,000 states explored and about 10.3 million still queued, the queue still
growing. Neither run with requests on both lines finished, so a request on one
line meeting an eviction or a request on the other is checked only in the states
that those runs explored. The one-line run checks every request type with three
requests outstanding.

With the exact-listing rule for CleanUnique removed on purpose, the model
finds the first design review finding (Comp without data reaches an agent that
has lost the line).

Pipeline model
--------------

``model/nhn_pipeline.m`` steps the request pipeline one clock at a time: P0
arbitration and tracker allocation, the SF read at P0, the P1 hazard compare,
the P3 decision with victim choice, and the P4 write into the bank write buffer,
which drains in a cycle without a read. It contains the same-set interlock,
chaining and wake-up, replay, eviction trackers, tracker-less Evict, the
successor's inherited way pin, the clearing of hazards of trackers that free
while a pass is in flight, and the admission rule with the eviction reserve. The
configuration is two agents, two lines in one set of one way, three trackers, an
eviction reserve of one and a write buffer of two.

Checked properties:

* No pass reads a set before an older decision on it is written (the set a pass
  read must equal the set when it writes).
* At most one active tracker per line, and no victim line with a live tracker.
* Inclusion against the SF as seen through the write buffer, or the eviction
  tracker of the line.
* A line has at most one entry, and one pass per set is in flight.
* Liveness: from every state, every outstanding request can complete.

What the cut-down model leaves out: several ways and sets, so the pseudo-LRU
order and reads of other sets during a write-buffer drain are not covered (a
run with one agent, two sets, two ways and four lines found no error in 319,412
states). Snoops, memory and data are abstracted into one completion event per
tracker. The model writes a new tracker at P0. The RTL writes the entry from the P1
registers and shows the tracker as busy from P1, and the same-set interlock keeps
every other pass to the line out of P1 until then, so the difference cannot be seen
by the pipeline. The model hands a successor its predecessor's pin when the
predecessor frees. The RTL's successor keeps a copy instead, and a simulation
assertion in the trackers checks that the copy equals that pin in the free cycle.

Findings
--------

Each finding below was fixed in the architecture and the RTL, and each
counterexample is a directed test in both builds.

.. list-table::
   :header-rows: 1
   :widths: 8 36 30 26

   * - ID
     - Counterexample
     - Decision
     - Test
   * - M1
     - A pass decides CHAIN at P3 and its predecessor frees before P4 writes the
       link, so the successor waits for a tracker that no longer exists.
     - The pass is woken in its P4 cycle, takes over the pin, and re-enters as WAKE.
     - ``large/m1_pred_frees_at_chain``, ``small/m1_pred_frees_at_chain``
   * - M2
     - P0 takes the lowest free tracker for a new request in the cycle P3 takes the
       highest for an eviction, and only one is free.
     - While a pass is in P3, P0 needs one more free tracker than the admission
       rule.
     - ``large/m2_last_tracker_p0_p3``, ``small/m2_last_tracker_p0_p3``
   * - M3
     - A replay decided at P3 misses the free of the tracker it waits for, because
       the free comes before P4 registers it, and the line hangs.
     - A qualifying free between P3 and P4 releases the replay at once.
     - ``large/m3_replay_free_in_flight``, ``small/m3_replay_free_in_flight``
   * - M4
     - A woken successor re-enters, finds its own successor as the line's chain tail
       and chains behind it. Both wait forever.
     - Re-entries never chain. Only new passes look for a chain tail.
     - ``large/m4_wake_with_queued_successor``, ``small/m4_wake_with_queued_successor``
