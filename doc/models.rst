Protocol and pipeline models
============================

Two Murphi models are checked with Rumur. ``make model`` generates each
verifier with ``rumur model/<name>.m --output build/model/<name>.c``, compiles it
with ``gcc -O2 -mcx16`` and runs it. The models are run outside CI. Each was cut
down until it finishes in under five minutes on two cores, and what a cut leaves
out is listed with it.

Results
-------

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time (2 threads)
     - Memory
     - Result
   * - ``nhn_protocol``
     - 1,829,642
     - 6,713,990
     - 249 s
     - 170 MB
     - no error
   * - ``nhn_pipeline``
     - 405,300
     - 1,161,188
     - 15 s
     - 35 MB
     - no error, liveness proved

The times were measured on a shared machine and are an upper bound. The message
model was run again after its size constants were added, with the same state and
rule counts, in 720 s on a machine loaded with about 20 jobs on 8 cores.

Message model
-------------

``model/nhn_protocol.m`` contains the home, three caching agents and one I/O
agent on two line addresses. Channels are unordered: every message kind has its
own slot per agent and line, and any filled slot can be delivered next. Agents
follow the agent rules and the snoop table of the interface specification, and
a message that a state does not expect is an error. The home chains requests per
line in arrival order and runs the request table, with an SF entry that keeps
state, holders, a pointer or vector mode and the owner pointer. Data is a one-bit
value that every store inverts, with a ghost copy of the latest value.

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

What the cut-down model leaves out:

* At most two requests are outstanding at once, over all agents, so no
  three-party race is checked.
* The second address carries no requests. Its misses are modelled by a rule that
  evicts the first line's entry whenever that line has no live tracker and no
  waiting request. The SF holds one entry. No request on one line therefore meets
  an eviction or a request on the other.
* Agents in S or E send no CleanShared and agents in S or O no MakeUnique. The
  I/O agent sends reads and partial writes but no full-line writes.
* A pair vector lists every agent. Because three agents cannot reach a third
  holder with a partner listed, the home may also switch to the vector when it
  adds a second holder.
* Credits, retry, grants, disconnect, memory errors and the AXI ordering of the
  memory port are not modelled. A memory write takes effect when the home
  decides it. A snoop response and its data travel as one message.
* Freedom from deadlock is checked per state. Livelock is not checked.

Larger configurations are selected by the constants at the top of the model:
``BothLines`` lets both lines carry requests (the runs below also made the line
index a scalarset, so that symmetry reduction covers it), ``MaxOutstanding`` sets the
number of requests in flight and ``AllOps`` = false keeps only ReadShared,
ReadUnique, CleanUnique, WriteBackFull and Evict at the caching agents. None of
the configurations below finished within five minutes, so the model is run in
the one above. They were run with Rumur's default heuristic symmetry reduction
on a shared machine under heavy load, and the counts are the states explored
when the run was stopped, with a queue of unexplored states still growing. No
property failed in the states they explored.

.. list-table::
   :header-rows: 1

   * - Lines with requests
     - Outstanding
     - Request types
     - Threads
     - Stopped after
     - States explored
   * - 2
     - 3
     - all
     - 2
     - 300 s
     - over 410,000
   * - 2
     - 3
     - five above
     - 2
     - 300 s
     - 1,220,000
   * - 2
     - 3
     - five above, exhaustive symmetry
     - 2
     - 300 s
     - over 410,000
   * - 2
     - 2
     - all
     - 2
     - 300 s
     - 1,620,000
   * - 2
     - 2
     - five above
     - 4
     - 600 s
     - 3,200,000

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
