Proofs and coverage
===================

The formal build (2 agents, 4 trackers, one 2-way set, ``rtl/nhn_formal.f``) is
checked by SymbiYosys through a harness, ``formal/nhn_formal_tb.sv``, that places
``nhn_top`` between two model agents and a model memory. The ``bmc`` and ``deep``
tasks of ``formal/nhn_formal.sby`` use smtbmc with bitwuzla, and every other task uses
smtbmc with yices.

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Target
     - Tasks
     - Checks
   * - ``make formal``
     - ``bmc``
     - The properties, the progress properties and the invariants to 18 cycles from
       reset with the I/O master sending, and beside it the same harness in Verilator
       with its choices drawn at random, where every property and invariant is checked
       again as a concurrent assertion.
   * - ``make formal-deep``
     - ``cover``, ``cover_chain``, ``deep``
     - The cover events, and the properties to 32 cycles from reset.
   * - ``make formal-prove``
     - ``prove``
     - k-induction of ``one_active`` and the invariants.
   * - ``make formal-one-active``
     - ``one_active``, ``rule_offer``, ``rule_walk``
     - k-induction of ``one_active`` on the request pipeline and the trackers alone
       (``formal/nhn_formal_pipe.sby``), and of the two input rules it assumes, each on
       the unit that drives the input.
   * - ``make formal-bounds``
     - ``bound_*``, ``cover_io``
     - k-induction of each progress property alone, and the I/O cover events.

Only ``make formal`` runs in CI, after the tests. ``make coverage`` reports the line,
branch and cover-point coverage of the last ``make test``, and CI runs it too.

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
held back in the cycle in which a snoop to its line arrives. A new request to a line
also waits until the agent's CompAck for that line has been sent, because the agent
rules count the earlier request as outstanding until then.

The agents are fair. An agent returns its SNP, RSP_OUT and DAT_OUT credits one per
cycle, offers two slots on each, and sends a waiting snoop response, CompAck or data
beat whenever it holds the credit, in an order chosen by the solver. Once a message
has waited 4 cycles with the credit at hand, the oldest waiting message of the
channel goes first, so every message leaves within 10 such cycles.

The memory is always ready and answers reads and writes in issue order, one cycle
after the address at the earliest. Read data, operands and copy-back data are zero,
because no property depends on data and the payloads only slow the solver. The APB
port is idle, so the connect sequencer is not exercised.

The I/O master (``formal/nhn_formal_io.sv``) sends to the agents' three lines on
IDs 0 and 1, in a class chosen by the solver:

* one-line reads (INCR, four beats of 16 bytes)
* full-line writes (INCR, four beats, every strobe set)
* partial writes (one beat with the low eight strobes set)

It keeps at most two reads and two writes outstanding, holds each address until it is
taken, sends the W beats of a write before its next AW, and keeps R and B ready. An
error response, or an R or B that answers no outstanding burst of its ID, counts as an
error report. The master sends only when the harness parameter ``IoTraffic`` is set,
as it is in the ``bmc`` and ``cover_io`` tasks and in the Verilator runs. The
``cover``, ``cover_chain``, ``deep``, ``prove`` and ``bound_*`` tasks keep the I/O
port idle.

``one_active`` and the tracker bounds below are checked on the trackers of I/O line
operations as on any other, and ``completes`` covers the agents' requests that wait
behind them. The specification gives an I/O burst no completion bound in the formal
build, so the I/O master only measures its bursts.

For the ``cover_chain`` task the agents are narrowed by ``NHN_FORMAL_GUIDE``. Both use
the first line only, send only ReadShared, ReadUnique and CleanShared in class 0, and
neither drops nor stores. Every trace of the narrowed agents is also a trace of the
full ones, so the step at which this task reaches an event bounds the first step of
the full harness from above.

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
     - No unit reports a protocol or memory error, and the I/O master receives no
       error response and no R or B it did not ask for.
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
       CreditGrant of that class within 128 cycles, when no I/O burst was in flight
       during the wait.
   * - ``answered``
     - No message of an agent waits more than 10 cycles in which the agent holds the
       credit of its channel. This checks the fairness of the harness itself.

The bounds are the specification's figures for the formal build, which the interface
specification gives under Completion and Grant bound. The grant figure is stated with
the I/O port idle, so a wait that overlaps an I/O burst is not held to it. The
counters of ``completes`` and ``granted`` start when a request is sent or retried, so
no proof of 18 or 32 cycles can break them. The progress properties below split them
into phases short enough for the proofs to reach.

Progress properties
-------------------

Each progress property bounds one phase of one tracker, one request or one owed grant
with a counter of its own (``formal/nhn_formal_bounds.sv``). The phases of a tracker
are its states. A request is in admission from the cycle it is sent until a tracker
holds it, and in delivery from the cycle no tracker holds it any more until its last
completion message arrives. An Evict that completes in the pipeline never takes a
tracker, so it spends its whole life in admission. The pass limit follows from the
design, because the pipeline never stalls after P0. The visit limit is the design's
aim: a woken successor inherits its predecessor's way pin, and P0 holds an eviction
tracker for a parked replay. Nothing is held for a woken successor whose miss needs a
victim, though, so a request that enters while it is woken can take the last way or
eviction tracker it needs, and the successor then passes a third time. The promote
limit is the specification's grant figure for the formal build (128 cycles) less the
64-cycle aging threshold. The other limits were set above the longest phase of the
Verilator runs (seeds 1 to 4 of 200,000 cycles, half of them with I/O bursts), by 10%
to 25% or at least a few cycles. The promote limit was set that way too, at 40 cycles,
until a rebuild of the harness with the same seed drew other random traffic and an
owed grant waited 119 cycles, 15 past that limit and within the specification's 128.
The longest phases in the table are those of seeds 1 to 4 on the commit that set the
promote limit to 64. Each property is asserted as ``f_<name>`` in the proofs and as
``a_formal_<name>`` in Verilator.

``make formal`` runs seeds 1 and 2. Of seeds 1 to 24 on commit 28aa441, seed 6 fails
``visit_bound`` in that way and seed 20 fails ``chain_bound``, which are known issues.

.. list-table::
   :header-rows: 1
   :widths: 22 50 14 14

   * - Property
     - Phase
     - Limit
     - Longest seen
   * - ``pass_bound``
     - A tracker in ``TRK_PASS``.
     - 4
     - 4
   * - ``visit_bound``
     - Passes of one tracker between allocation and free.
     - 2 passes
     - 2 passes
   * - ``reentry_bound``
     - A tracker in ``TRK_WAKE`` or ``TRK_REPLAY``.
     - 12
     - 10
   * - ``park_bound``
     - A tracker in ``TRK_PARK``.
     - 8
     - 2
   * - ``chain_bound``
     - A tracker in ``TRK_CHAIN``.
     - 40
     - 35
   * - ``exec_bound``
     - A tracker in ``TRK_EXEC``.
     - 48
     - 39
   * - ``admit_bound``
     - A request in admission.
     - 112
     - 96
   * - ``deliver_bound``
     - A request in delivery.
     - 60
     - 30
   * - ``promote_bound``
     - An owed grant after its first 64 cycles, with no I/O burst in flight.
     - 64
     - 55
   * - ``gap_bound``
     - Cycles without a CreditGrant while a grant is owed, with no I/O burst in
       flight.
     - 40
     - 36

Limits and the longest phases seen are in cycles unless stated. In the runs that the
limits were set from, the long admissions and deliveries were all Evicts.

Completion and grant bounds
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A request that is not retried spends its time in admission, in at most two passes, in
at most one wait behind another request or for a way with the re-entry after it, in
execution and in delivery. The wait behind another request has the larger limit, so
the completion bound is the sum below.

.. list-table::
   :header-rows: 1

   * - Phase
     - Limit
   * - admission
     - 112
   * - first pass
     - 4
   * - chain
     - 40
   * - re-entry
     - 12
   * - second pass
     - 4
   * - execution
     - 48
   * - delivery
     - 60
   * - sum of the limits
     - 280

The sum exceeds the specification's 256 cycles, so this chain cannot yet establish
that bound even where its parts are proved. Except for the pass, visit and promote limits, the
limits are the longest phases seen in the Verilator runs with a margin, not figures
derived from the design, so the specification's figure stands and the harness checks
256 cycles. The admission and delivery limits are the first to derive from the
design. The longest completion in the Verilator runs of seeds 1 to 4, on the commit that set
the promote limit to 64, is 113 cycles. Each sum holds only as far as its parts do, and of the
parts only ``pass_bound`` is proved unbounded (see Progress property results).

The first 64 cycles of the wait for an owed grant, the aging threshold after reset,
are the time its class may need to be promoted. ``promote_bound`` limits the rest of
the wait to 64 cycles, so the grant bound is 64 + 64 = 128 cycles, the
specification's figure. ``gap_bound`` limits the time between CreditGrants while one is
owed, which bounds the wait between the grants that a promoted class can still lose
to other promoted classes.

Invariants
----------

The invariants below carry the induction. Each is a concurrent assertion through
``NHN_INVARIANT`` (``rtl/include/nhn_assert.svh``), which Yosys reads as a clocked
assertion under ``FORMAL``, so the ``bmc`` and ``prove`` tasks check it, and every
simulation checks it too. Yosys defines ``SYNTHESIS``, so the checks of the other
assertion macros never reach the proofs. Invariants that tie units together sit in
the harness, which sees both sides.

The line checks of ``nhn_trackers`` (two heads or two tails of a line, a chain without
a head, two chained trackers on one predecessor) compare every pair of trackers under
``FORMAL``. In simulation the same invariants are evaluated through arrays keyed by
line and by tracker, because the pair loop costs 4,096 iterations a cycle in the large
build.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Invariant
     - Module
     - Statement
   * - ``i_phase_known``, ``i_free_idle``
     - ``nhn_tracker_entry``
     - The phase is a defined state, and the free pulse comes only in ``TRK_IDLE``.
   * - ``i_buffer_in_exec``, ``i_work_in_exec``
     - ``nhn_tracker_entry``
     - A data buffer is held and work is left only in ``TRK_EXEC``.
   * - ``i_evict_in_exec``, ``i_refused_in_exec``
     - ``nhn_tracker_entry``
     - An eviction or refused tracker is in ``TRK_EXEC`` or idle.
   * - ``i_one_head_per_line``
     - ``nhn_trackers``
     - No two trackers of a line are heads (``TRK_EXEC``, ``TRK_WAKE``, ``TRK_PARK`` or
       ``TRK_REPLAY``, neither an eviction nor refused), and no two are tails (busy,
       outside ``TRK_PASS``, without a successor and not refused).
   * - ``i_one_successor``
     - ``nhn_trackers``
     - No two chained trackers share a predecessor or name each other.
   * - ``i_chain_pred_*``, ``i_chain_has_head``, ``i_successor_exists``
     - ``nhn_trackers``
     - A chained tracker's predecessor is another tracker of its line that is busy or
       in its free cycle and has the successor flag set, and its line has a head, an
       eviction or a tracker in its pass. A busy tracker with the flag set has a
       chained successor.
   * - ``i_hazard_*``
     - ``nhn_pipe_hazard``
     - The chain masks of P2 and P3 name at most one tracker, which is busy or in its
       free cycle, and the P3 mask names the tracker in ``p3_pred_q``.
   * - ``a_pipe_same_set``
     - ``nhn_req_pipe``
     - No two passes of one set are in P1 to P4.
   * - ``a_connect_set_range``
     - ``nhn_connect``
     - The SF walk names an existing set.
   * - ``i_sf_array_init_*``
     - ``nhn_sf_array``
     - The initialization walk is either running or done, on an existing row.
   * - ``i_stage_phase``, ``i_stage_line``, ``i_pass_staged``, ``i_walk_untracked``
     - harness
     - A tracked pass names a tracker in ``TRK_PASS`` (in ``TRK_IDLE`` for a new request
       in P1) with the pass's line, every tracker in ``TRK_PASS`` has a pass, and a walk
       pass has no tracker.
   * - ``i_reentry_alone``, ``i_reentry_held``, ``i_reentry_offer``
     - harness
     - A re-entering pass has no other tracker of its line outside ``TRK_CHAIN``, and the
       re-entry offer register holds the current offer of a tracker that wants to
       re-enter.
   * - ``i_chain_at_p*``, ``i_chain_tail_p*``, ``i_chain_line``, ``i_chain_not_own``,
       ``i_tails_at_p*``, ``i_new_no_successor``
     - harness
     - The chain masks are set only for a new request in their stage, name a tail of
       the request's line other than its own tracker, and include every tail of it. A new request that meets a
       tail at P4 chains or bounces, and a new request's tracker has no successor.
   * - ``i_no_refusal``, ``i_no_second``
     - harness
     - Legal agents never cause a second-request refusal.
   * - ``i_init_quiet``
     - harness
     - No pass and no tracker is busy before the SF initialization ends.
   * - ``i_read_current``, ``i_exec_pinned``
     - harness
     - P3 sees the set as the posted writes left it, and an executing tracker whose
       line is in the SF pins its way.
   * - ``i_fifo_count``, ``i_fifo_pointers``
     - ``nhn_fifo``
     - The count is within the depth, and the write pointer is the read pointer
       advanced by the count.
   * - ``i_issue_held``
     - ``nhn_trk_issue``
     - A held offer is still wanted by its tracker and equals that tracker's offer.
   * - ``i_hazard_pend_order``
     - ``nhn_pipe_hazard``
     - The lines of unsent Evict Comps fill the entries from the read pointer to the
       write pointer.
   * - ``i_dat_in_slots``, ``i_rspi_slots``
     - ``nhn_dat_in_port``, ``nhn_rsp_in``
     - Credits given and flits held never exceed the buffer.
   * - ``i_atomic_work``, ``i_merge_work``, ``i_wdone_work``, ``i_comp_work``,
       ``i_dbid_work``, ``i_evict_work``
     - ``nhn_tracker_entry``
     - A work flag is set only for the request types that use it, and an eviction
       tracker has only snoop, buffer, data and write work.
   * - ``i_dbid_first``, ``i_atomic_steps``
     - ``nhn_tracker_entry``
     - No memory write or ALU step is due before CompDBIDResp is sent, and the merge,
       ALU and CompData steps of an atomic come one at a time.
   * - ``i_req_one_place``, ``i_req_outstanding``, ``i_req_named``, ``i_slot_good``
     - harness
     - An agent's request to a line sits in at most one place at the home: an ingress
       slot, a pass, a tracker before its last completion, the atomic CompData
       engine, the RetryAck register or a completion queued for RSP_OUT. Every place
       names a model line through its transaction ID with the agent's opcode, and it
       exists only while the agent holds the request outstanding and not retried. No
       slot holds a bad request.
   * - ``i_ack_owed``, ``i_ack_alone``, ``i_acks_counted``
     - harness
     - A tracker that waits only for CompAck is owed it by its agent (the request is
       outstanding, the CompAck is waiting in the agent, or it is in the RSP_IN
       buffer), and another request of that agent to the line exists only once the
       CompAck is in the buffer. The buffer's CompAck count matches its contents.
   * - ``i_pend_queued``
     - harness
     - The unsent Evict Comps of the hazard check are those of the RSP_OUT Evict
       queue, line for line and in order.
   * - ``i_credit_req``, ``i_credit_rspi``, ``i_credit_dati``, ``i_credit_snp``,
       ``i_credit_rspo``, ``i_credit_dato``, ``i_links_up``
     - harness
     - The credits an agent holds are those its home port has given, less any credit
       still in the port's output register. The credits it still has to offer and
       those the home holds add up to the two slots offered. Both agents stay
       connected.
   * - ``i_data_one``, ``i_data_owed``, ``i_operand_one``, ``i_operand_owed``,
       ``i_copy_named``
     - harness
     - Each copy-back, snoop data or operand message on its way to the home (waiting
       in an agent, in DAT_IN, in the buffer stage or as its done pulse, and a
       CompDBIDResp not yet received) belongs to one executing tracker that waits for
       it, and a CompDBIDResp or copy-back names the tracker of its own request, a
       copy-back or an atomic of the agent's opcode.
   * - ``i_alu_owned``
     - harness
     - Each operation in the atomic ALU belongs to its own executing tracker, which
       waits for it.
   * - ``i_snoop_placed``, ``i_snoop_owned``
     - harness
     - Every snoop response that the snoop unit waits for is in exactly one place:
       still to be issued, held in the SNP port, owed by the agent model or in the
       RSP_IN buffer. A tracker collects snoop responses exactly while it executes,
       waits for them and has sent its snoop, and snoop data on its way to the home is
       announced by a response with ``data_home`` in flight or already collected. An
       agent has at most one snoop response per tracker in its RSP_IN buffer.
   * - ``i_copy_work``, ``i_read_work``, ``i_read_steps``, ``i_snp_steps``,
       ``i_buffer_steps``, ``i_line_steps``, ``i_ack_work``, ``i_refused_work``
     - ``nhn_tracker_entry``
     - A copy-back never snoops, reads memory or waits for CompAck. Only ReadShared,
       ReadUnique, CleanUnique and the operations merged or read at home read memory,
       and the check, the send and the wait of the read come one at a time. A snoop
       still to send is also waited for, a merge reads only into a held buffer, and the
       ALU, CompData and suppressed-write steps come once the line is complete. Only an
       agent's ReadShared, ReadUnique, CleanUnique and MakeUnique wait for CompAck, and a
       refused tracker has only its Comp left.
   * - ``i_p4_fwd``
     - ``nhn_req_pipe``
     - A forwarding snoop at P4 belongs to a tracker's execution that leaves the memory
       read to the outcome of the snoop and waits for CompAck.
   * - ``i_sf_bank_count``
     - ``nhn_sf_bank``
     - The valid bits of the write buffer mark the entries from the head, as many as the
       count.
   * - ``i_sf_stored``, ``i_read_p2``
     - harness
     - The set is held by the RAM, or by the write buffer while a posted write waits, as
       the posted writes left it, and P2 reads it so.
   * - ``i_stage_req``, ``i_stage_trackerless``, ``i_evict_slot``, ``i_retry_slot``
     - harness
     - A pass carries its tracker's request, and a pass without a tracker is a walk or
       a new Evict, which keeps its ingress slot. The RetryAck register reads the freed
       slot of the retried agent request that it was granted.
   * - ``i_queued_named``
     - harness
     - Every queued RSP_OUT message has the opcode of its queue and names a model line,
       and an RSP_IN buffer holds only known opcodes and at most one CompAck per
       tracker.
   * - ``i_reads_known``, ``i_read_one``, ``i_read_owned``, ``i_read_awaited``
     - harness
     - Each memory read is counted once: at P4, in the hold register, pending, in the AR
       register, in the memory model, as its last beat in the R buffer or as its done
       pulse. It belongs to its executing tracker, which waits for it, or at P4 to the
       tracker in its pass. Until its data reaches an agent, the agent's request is
       outstanding, its CompAck is not yet sent and the request has no other place at
       the home.
   * - ``i_fwd_one``, ``i_fwd_owed``, ``i_fwds_named``, ``i_fwd_no_read``,
       ``i_fwd_snoop``, ``i_snoops_named``
     - harness
     - Forwarded data, owed by the snooped agent, in DAT_IN, in the forward stage or in
       the DAT_OUT register, names its requester's request. It belongs to an executing
       tracker that waits for CompAck as above, reads no memory and has the forward
       announced by a response in flight or collected, and a tracker has at most one
       forward or read. A forwarding snoop not yet at the agent (every SnpShared
       forwards) belongs to such a tracker, and every snoop not yet sent names its
       tracker's line.
   * - ``i_out_data_named``
     - harness
     - The atomic CompData engine serves an outstanding atomic, and a last beat in the
       DAT_OUT register finds its request outstanding, of the kind the beat answers,
       with no other place at the home.
   * - ``i_cancel_last``
     - harness
     - A CopyCancel is a single flit, because the buffer stage acts on it whatever its
       last bit.
   * - ``i_owners_one``, ``i_owned_data_one``
     - harness
     - Every agent line has a defined MOESI state, at most one agent owns a line (E, M
       or O, in its cache or in the copy-back buffer that answers snoops), and while
       line data is on its way to a tracker no agent that its snoop has still to reach
       owns the line.

Cover task
----------

The cover tasks show which depth the proof needs to reach the cases that matter. Each
event is marked in the harness. The step is the first step at which the ``cover`` task
reaches it from reset, and for ``chain_done`` the step at which the ``cover_chain``
task reaches it, which bounds the first step from above.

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
     - 23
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

The steps in the table were measured before the agents were made to wait for their
CompAck before the next request to a line, and the cover tasks have not been run
since. The run of the ``cover`` task on that harness reached ``chained``,
``wb_crossing``, ``granted_retry``, ``snoop_done`` and ``chain_done`` and was stopped
in step 23 (see Results). The steps of ``back_invalidation`` and ``atomic_done`` come from an earlier
run of the task with the same agents and cover events, before the
invariants were added, which reached them in 37 minutes. ``chain_done`` had not been
reached by step 28 in that run, which was stopped after a further 47 minutes on step
28, although ``cover_chain`` now reaches it at step 23. The cause of that difference
was not found.

The earliest snoop of the cover traces leaves at step 17 (``wb_crossing``). A snoop
needs a line that an agent holds. The first CompData reaches an agent at step 12,
after the SF walk of one row, the first credit, the registered REQ input, the
pipeline and a memory read, and a request to that line executes only after the
requester's CompAck. None of these latencies is set by the configuration package of
the formal build, and the memory model already answers one cycle after the address,
so this horizon could not be moved. The harness
carries no data payloads. Before the proof the memories are mapped to registers and
the wide registers are split, so that the data bits that no property reads drop out of
the model. The 256-bit data flits and the 44-bit addresses are widths of the protocol,
which the configuration package of the formal build does not set. No payload bit
reaches the solver. The model of the ``deep`` task keeps 4,855 register bits after
structural hashing in ABC, which hold control state, SF words and the 38-bit lines of
the queues that compare addresses. Signal correspondence (ABC ``scorr``) merged none of
them.

Results
-------

The times are wall-clock times on a shared machine of eight cores that also ran two
layouts, a synthesis and other builds, with the load average during the run. Where the
load changed the wall-clock time most, the CPU time of the proof is given too. The
``bmc``, Verilator and ``deep`` rows were run on commit b2a24d2, which gave the ``bmc``
and ``deep`` tasks bitwuzla. The k = 4 ``prove`` row ran under a load average of about
10 to 12, and the k = 6 row beside a ``make formal`` under a load average of 20 to 30. The other rows are older and ran under a load average of 20 to
25, about 34 for ``make formal`` with the agent invariants, or 30 to 44 for the bound
and I/O rows.

.. list-table::
   :header-rows: 1

   * - Check
     - Target
     - Depth or length
     - Result
     - Time
   * - ``bmc`` task, the six properties, the progress properties that 18 cycles can
       break and every invariant, with the I/O master
     - ``make formal``
     - 18 cycles from reset
     - pass
     - 11 min 55 s (6 min 25 s of CPU time), and 11 min 57 s for the target, which
       ran ``make formal JOBS=2`` under a load average of 18 to 20
   * - Verilator run of the harness, concurrent assertions
     - ``make formal``
     - 200,000 cycles each, seeds 1 and 2, the second half with I/O bursts
     - pass, longest completion 83 cycles, longest wait for a grant 102 cycles
       (233 cycles with I/O bursts in flight), every phase within its limit, about
       2,350 I/O reads and 2,150 I/O writes each, longest I/O burst 322 cycles
     - beside the ``bmc`` task
   * - ``cover_chain`` task
     - ``make formal-deep``
     - 24 cycles
     - pass, ``chained`` at step 16 and ``chain_done`` at step 23
     - 6 min 9 s
   * - ``cover`` task, the seven events
     - ``make formal-deep``
     - 29 cycles
     - not finished, ``chained`` at step 16, ``wb_crossing`` at 17,
       ``granted_retry`` at 18, ``snoop_done`` and ``chain_done`` at 23, then stopped
       in step 23
     - stopped after 47 min
   * - ``deep`` task, the six properties, smtbmc with bitwuzla
     - ``make formal-deep``
     - 32 cycles from reset
     - fail, not finished, steps 0 to 26 passed, then stopped in step 27
     - 70 min for steps 0 to 26 after 7 min of front end, and 9 min of step 27
       (38 min of CPU time in all), run with sby on its own
   * - ``deep`` task on commit b8a1a58, in two runs, the second with sby's ``skip 26``
       so that it checks the assertions from step 26 on
     - ``make formal-deep`` (``FORMAL_TASKS=deep``), then sby
     - 32 cycles from reset
     - fail, not finished, steps 0 to 25 passed in the first run and steps 26 to 28 in
       the second, which was still in step 29 when it was stopped
     - 45 min 46 s for steps 0 to 25, then 1 h 27 min for step 26, 21 min for step 27
       and 19 min for step 28, at a load average of 20 to 30
   * - ``deep`` task on commit 40fa8d3 (RTL of 65550f5), in three runs side by side on
       copies of the task file: depth 26, depth 29 with ``skip 26``, and depth 32 with
       ``skip 29``
     - sby, with the ``deep`` task of ``make formal-deep``
     - 32 cycles from reset
     - fail, not finished, steps 0 to 30 passed, and the third run was still in step 31
       when this was recorded
     - 6 min 16 s for steps 0 to 25, 34 min 35 s for steps 26 to 28 (13 min, 8 min
       and 13 min), 44 min for step 29, 25 min 30 s for step 30 and more than 50 min in
       step 31, on an 8-core machine beside each other and a protocol model run of three threads
   * - ``prove`` task, k = 4, on commit 753c0aa
     - ``make formal-prove``
     - unbounded
     - fail, base case passes, induction step fails first (``i_buffer_steps``), and
       on ``i_req_named`` when every other property is assumed
     - 2 min 45 s (2 min 57 s of CPU time)
   * - ``prove`` task with k = 6, on a copy of the task file, with the files of the
       fourth induction attempt
     - sby
     - unbounded
     - fail, base case passes, induction step fails (``i_req_named``)
     - 14 min 32 s

Inclusion, one active tracker per line, the absence of error reports and the
fairness of the harness are proved from reset to 18 cycles with the invariants, and to
31 cycles (steps 0 to 30, commit 40fa8d3) without them. That covers the steps at which
``snoop_done`` and ``chain_done`` are first reached (23), ``back_invalidation`` (27) and
``atomic_done`` (28), the deepest cover event, but the depth of 32 cycles was not
reached, because step 31 did not finish. Steps 29 to 31 were run with ``skip 29``, so
that run checked no assertion before step 29 and relied on the other two runs of the
same commit for steps 0 to 28. The paragraph below describes the earlier run to 27 cycles. The ``deep`` task
ran under a load average of 31 to 38 up to about step 22 and of 14 to 20 after it. Steps 0 to
12 took 5 min together and steps 13 to 18 between 24 s and 95 s each. The later steps
took the times below, and step 27 was stopped after 8 min 46 s.

.. list-table::
   :header-rows: 1

   * - Step
     - 19
     - 20
     - 21
     - 22
     - 23
     - 24
     - 25
     - 26
   * - Time
     - 3 min 20 s
     - 6 min 39 s
     - 10 min 14 s
     - 6 min 36 s
     - 5 min 25 s
     - 7 min 21 s
     - 8 min 33 s
     - 10 min 21 s

With abc bmc3 an earlier version of the task, before the agents waited for their
CompAck, passed steps 0 to 20 in 35 minutes under a load average of
20 to 26, but each step took about 2.5 times as long as the one before (9 minutes for
step 19, 23 for step 20). A run of abc bmc3 with the Glucose solver after ``orpos``,
beside the bitwuzla run, took 4 min 14 s for step 17 alone and was stopped there.
With bitwuzla the step times grew more slowly after step 21, partly because the load
fell.
The Verilator runs issue about 40,000 requests, 8,200 snoops and 16,500 retries each
and reach every cover event at least 80 times, and a run fails if an event is never
reached.

The completion bound (256 cycles) and the grant bound (128 cycles) lie far beyond
every proof depth, so no bounded proof can violate them. The grant bound of the
specification for the other builds is larger, because it scales with the aging
threshold of 64 cycles and the longest tracker hold time.

Proof time
~~~~~~~~~~

The ``bmc`` task checks 337 assertions on commit 86ed8c8: the six properties, the four
progress properties that 18 cycles can break, 150 invariants of the harness and 177 of
the RTL, counted in the task's model after ``prep`` and its ``chformal`` steps. The
engine comparison below was recorded in commit 26f3584, before the invariants of the
fourth induction attempt, when the task checked 252 (99 invariants of the harness and
143 of the RTL). The Yosys front end (read_slang, prep and the SMT-LIBv2 model) took 82 s of it at a
load average of 4. With yices, steps 0 to 12 took 3.5 min together, and from step 13
on each step took several times as long as the one before. The engines were compared
on the whole task, side by side, from a load average of 4 that rose to 31 within
15 minutes. The times of the abc rows count only the engine, not the front end.

.. list-table::
   :header-rows: 1

   * - Engine
     - Result
     - Wall-clock time
     - CPU time
   * - smtbmc, yices (the task as it was)
     - not finished, stopped in step 17, the last, which had run for 18 min
     - over 91 min
     - 23 min 28 s in yices alone
   * - smtbmc, bitwuzla
     - pass
     - 38 min 37 s
     - 7 min 12 s
   * - smtbmc, boolector
     - stopped in step 8, when yices was in step 13
     - 6 min
     - not measured
   * - abc bmc3 on the flattened AIGER model
     - stopped in step 12, steps 0 to 11 in 9 min 26 s
     - 11 min
     - not measured
   * - abc bmc3 after ``orpos``, which joins the 252 outputs into one
     - stopped in step 13, steps 0 to 12 in 6 min 52 s
     - 13 min
     - not measured
   * - smtbmc, bitwuzla, without the check of the assumptions at each step
     - pass
     - 17 min 3 s, under a load average of 31 falling to 17
     - 6 min 6 s

Yices took 6 min for step 13, 12 min for step 14, 29 min for step 15 and 22 min for
step 16 under that load. Without the assumption checks, bitwuzla took 48 s to 108 s
for each of steps 13 to 17. Boolector ran behind yices from the first steps. Abc bmc3
solves each output of the model on its own, and it stayed behind smtbmc with yices
with the 252 outputs and also with them joined into one.

Before every step smtbmc also checks that the assumptions can be met. The harness
assumes only its reset sequence, and Yosys adds one assumption on the clock level, so
this check can never fail. Bitwuzla spent about a fifth of its time on it (40 s to
2 min a step from step 13), and the ``bmc`` and ``deep`` tasks skip it
(``--nopresat``). The cover tasks still show that the traces reach the events.

A split of the task was also tried, with the ten properties, the harness invariants
and the RTL invariants as three tasks of 18 cycles each, run in parallel. Together they
checked the same 252 assertions. In ``make formal`` with four jobs they passed in
16 min 49 s, 23 min 36 s and 16 min 1 s, and the target took 23 min 39 s under a load
average of 31 falling to 27. Their CPU times were 3 min 12 s, 5 min 10 s and 3 min 3 s,
together almost twice the 6 min 6 s of the one task, while the longest of them saved
less than a minute. Each task builds its own model, and a single task assumes at every
step the assertions proved at the steps before, so the invariants help the properties.
The split was not kept. The harness carries no data payloads and no payload bit reaches
the model, so no bits were left to remove.

The invariants of the fourth induction attempt were added to the harness and the RTL
after these runs. With them, the ``bmc`` task with bitwuzla took 5 min 24 s in
``.ci/run`` on commit 6eedc88, with four jobs at a load average of 3 to 9, and the
whole formal step 5 min 25 s.

Progress property results
~~~~~~~~~~~~~~~~~~~~~~~~~

Each progress property was run alone in a ``prove`` task of its own, k-induction with
smtbmc and yices, with the I/O port idle and no other assertion, so no invariant helps
it. The tasks are those of ``make formal-bounds``, each run on its own with sby rather
than through the target. Only the rerun of ``bound_pass`` used the final files. The
other runs used the files from before they were formatted with Verible and two
expressions were given names of their own, and ``bound_visit`` also from before an
unused output of the bounds module was removed. None of these changes alters a
property. The base case of each task is a bounded
proof from reset to the task's depth. A limit of 18 cycles or more cannot be reached
in the ``bmc`` task, so those properties are left out of it, and the Verilator runs are
the only check of them at their limits.

.. list-table::
   :header-rows: 1

   * - Task
     - k
     - Base case
     - Induction step
     - Time
   * - ``bound_pass``
     - 6
     - pass
     - pass
     - 5 min 58 s, and 2 min 39 s when rerun on the final files
   * - ``bound_visit``
     - 8
     - pass
     - fail
     - 6 min 12 s
   * - ``bound_reentry``
     - 14
     - pass
     - fail
     - 16 min 6 s
   * - ``bound_park``
     - 10
     - pass
     - fail
     - 4 min 29 s
   * - ``bound_chain``
     - 8
     - pass
     - fail
     - 3 min 15 s
   * - ``bound_exec``
     - 8
     - pass
     - fail
     - 4 min 54 s
   * - ``bound_admit``
     - 8
     - pass
     - fail
     - 7 min 24 s
   * - ``bound_deliver``
     - 8
     - pass
     - fail
     - 4 min 21 s
   * - ``bound_promote``
     - 8
     - pass
     - fail
     - 3 min 3 s
   * - ``bound_gap``
     - 8
     - pass
     - fail
     - 2 min 49 s

``pass_bound`` is proved unbounded. ``visit_bound``, ``reentry_bound`` and
``park_bound`` are proved to 18 cycles by the ``bmc`` task and to k cycles by their
own base cases. The other six are proved only to 8 cycles, far short of their limits.
Every property but ``pass_bound`` fails its induction step from a state that no run
from reset reaches. Their counters run longer than any affordable k, and they need
invariants of the home that do not exist yet: for
``visit_bound`` that a woken successor holds its predecessor's way pin and that P0
holds an eviction tracker for a parked replay, for ``park_bound`` and
``reentry_bound`` that some tracker of the set frees or the pipeline takes the
re-entry within the limit, and for the others that tie each executing tracker's
outstanding work to the snoops, responses and data in flight and to the memory
model's queues, so that the agents' and memory's fairness reaches the tracker.

The I/O master joins the ``bmc`` task. The ``cover_io`` task, run to the same 18
cycles, shows how far into I/O traffic that depth reaches. The tracker of an I/O line
operation first reaches ``TRK_EXEC`` at step 13, and no I/O read or write completes
within the 18 cycles, so the task fails on its two completion events (4 min 23 s). The
``bmc`` task therefore checks ``one_active`` and inclusion with I/O trackers executing
from step 13 on, and never sees an I/O burst end.

Each change below was made on a copy of the tree, never in the shipped files, to show
that the new checks can fail. In the Verilator runs a fault stops the run at the first
failing assertion, so each row names the first check to fail.

.. list-table::
   :header-rows: 1

   * - Change on the copy
     - Check
     - First failure
   * - A tracker never clears its memory-read wait (``nhn_tracker_entry``, tracker 0)
     - Verilator, seed 1
     - ``exec_bound``
   * - Tracker 0 never offers a re-entry (``nhn_trackers``)
     - Verilator, seed 1
     - ``reentry_bound``
   * - Tracker 0 never leaves ``TRK_CHAIN`` (``nhn_tracker_entry``)
     - Verilator, seed 1
     - ``i_chain_has_head``, an invariant
   * - No CreditGrant is sent (``nhn_ingress_grant``)
     - Verilator, seed 1
     - ``a_ingress_grants_held``, an assertion of the ingress
   * - IoWriteFull snoops nobody (``nhn_sf_decide``)
     - Verilator, seed 1
     - ``included``
   * - IoWriteFull snoops nobody (``nhn_sf_decide``)
     - ``bmc`` task
     - none within 18 cycles, the task passes (16 min 4 s), in line with
       ``cover_io``, where the first I/O tracker executes at step 13
   * - ``PassLimit`` of 3
     - ``bound_pass`` task
     - induction step, on ``f_pass_bound``. The base case passes, because no tracker
       reaches ``TRK_PASS`` within its 6 cycles
   * - Every limit below its longest phase (pass 3, visits 1, re-entry 8, park 1,
       chain 24, execution 30, admission 60, delivery 30, promotion 10, gap 20), with
       the error limit raised so the run goes on
     - Verilator, seed 1
     - every one of the ten progress properties fails

Unbounded proofs
----------------

No unbounded proof of the six properties has closed on the whole-block harness.
``one_active`` is proved unbounded on a harness of the request pipeline and the trackers
alone, for every tracker that was not refused (see One active tracker per line on the
pipeline). The first attempt ran ``abc pdr``
on all six properties for 26 minutes, through ten passes up to frame 13, without a
result, and k-induction of ``one_active`` and ``included`` with k = 6 and no
invariants failed its induction step from a state in which a line reaches an agent
that neither the SF nor a tracker lists.

The second attempt introduced the ``prove`` task, k-induction with k = 4 of
``one_active`` and the invariants. Inclusion was left out after its first induction
step failed on a line whose data was on its way to an agent while neither the SF nor
a tracker listed the agent, which needs invariants over the SF, the data path and
response queues and the agents' state. Each run took about two minutes. The table
lists what each failed induction step started from and what answered it.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Failed check
     - Start state of the induction step
     - Answered by
   * - ``i_one_head_per_line``
     - Several stages of P1 to P4 valid at once in the single set.
     - ``a_pipe_same_set``, ``i_stage_phase``, ``i_pass_staged``
   * - ``a_pipe_same_set``
     - The SF walk names a set past the last one, so the interlock compares unequal
       sets, and passes are in flight before the SF initialization ends.
     - ``a_connect_set_range``, ``i_init_quiet``
   * - ``i_one_head_per_line``
     - Eviction and refusal flags on trackers in ``TRK_CHAIN`` and ``TRK_WAKE``, and
       two chains on one line.
     - ``i_evict_in_exec``, ``i_refused_in_exec``, one tail per line
   * - ``i_one_successor``
     - A new request's tracker in P3 already has a successor, and the P3 chain mask
       names two trackers.
     - ``i_new_no_successor``, ``i_hazard_one_tail_*``, ``i_no_refusal``
   * - ``i_one_successor``
     - Two chained trackers name each other, and the P3 chain mask names an idle
       tracker.
     - ``i_one_successor`` (mutual names), ``i_chain_has_head``,
       ``i_hazard_tail_live_*``
   * - ``i_one_successor``
     - A walk pass in P3 carries a tracker and a chain mask.
     - ``i_walk_untracked``, ``i_chain_at_p*``
   * - ``i_chain_pred_other``
     - The P3 chain mask and ``p3_pred_q`` name different trackers, and the mask names
       a tracker with a successor.
     - ``i_hazard_pred``, ``i_chain_tail_p*``
   * - ``i_chain_pred_line``
     - The line of a pass in P3 differs from the line of its tracker.
     - ``i_stage_line``, ``i_chain_line``
   * - ``i_init_quiet``
     - The SF initialization walk has stopped without finishing.
     - ``i_sf_array_init_*``
   * - ``i_stage_phase``
     - The re-entry offer register holds an offer of a tracker that no longer wants
       to re-enter.
     - ``i_reentry_held``, ``i_reentry_offer``
   * - ``i_reentry_alone``
     - A woken head re-enters with chained successors behind it, which is legal.
     - ``i_reentry_alone`` narrowed to trackers outside ``TRK_CHAIN``
   * - ``i_chain_has_head``
     - A request chained behind an eviction tracker, which is legal.
     - evictions count as chain heads
   * - ``f_one_active``
     - An eviction of a line whose executing tracker holds no pin on its way.
     - ``i_read_current``, ``i_exec_pinned``
   * - ``i_one_head_per_line``
     - A new request in P2 counted as a second tail of its line, which is legal.
     - tails exclude ``TRK_PASS``
   * - ``i_no_second``
     - A second request of one agent to a line whose tracker is still open, which the
       hazard check refuses.
     - not answered
   * - ``i_chain_has_head``, ``i_chain_pred_other``
     - A new request chained behind its own tracker, because the P3 chain mask named
       it.
     - ``i_chain_not_own``
   * - ``i_exec_pinned``
     - An executing tracker whose line is in the SF holds no pin on its way.
     - not answered

The second attempt ended on two open failures, the second request and the unpinned
executing tracker, and took about 55 minutes of wall-clock time in 20 runs of two to
four minutes each.

The third attempt kept k = 4 and ``one_active`` and answered the second request. Its
start state held an unsent Evict Comp in the hazard check whose valid bits disagreed
with its pointers, on the line of a new request. The invariants that answered it tie
every outstanding request of an agent model to one place at the home, and with them
the credits, the copy-back and operand data, the snoop responses and the atomic ALU.
The agent model was
also found to send the next request to a line before its CompAck for the line had
left, which the agent rules forbid and which the home refuses as a second request
once the CompAck comes after the comparison. The bounded runs never produced it, and
the agent now waits for its CompAck. The runs were made under a load average of about
30.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Failed check
     - Start state of the induction step
     - Answered by
   * - ``i_no_second``
     - An unsent Evict Comp of the hazard check, its valid bits out of step with its
       pointers, names the line of a new request.
     - ``i_hazard_pend_order``, ``i_pend_queued``, ``i_req_one_place``,
       ``i_req_outstanding``
   * - ``i_req_one_place``
     - Bad requests in the ingress slots, and place counts that wrap.
     - ``i_slot_good``, wider counts
   * - ``i_issue_held``
     - A held offer of a tracker with work flags of another request type (an I/O
       write result on another request, a Comp on an atomic, a CompDBIDResp on an
       eviction).
     - ``i_wdone_work``, ``i_atomic_work``, ``i_merge_work``, ``i_comp_work``,
       ``i_dbid_work``, ``i_evict_work``, ``i_dbid_first``, ``i_atomic_steps``
   * - ``i_atomic_work``
     - An ALU result for a tracker that waits for none.
     - ``i_alu_owned``
   * - ``i_issue_held``
     - Line data for a tracker that already has its data, so its Comp is held back.
     - ``i_data_one``, ``i_data_owed``, ``i_operand_one``, ``i_operand_owed``
   * - ``i_operand_owed``, ``i_operand_one``
     - Copy-back data waiting in an agent model for a tracker that sent no
       CompDBIDResp, and an agent and a tracker that disagree on the opcode.
     - CompDBIDResp counted as the data it asks for, ``i_copy_named``, the opcode in
       ``i_req_named``
   * - ``i_fifo_count``
     - A DAT_IN buffer overfilled by an agent that holds more credits than it was
       given.
     - ``i_credit_*``, ``i_dat_in_slots``, ``i_rspi_slots``, ``i_acks_counted``
   * - ``i_credit_req``, ``i_credit_rspi``
     - A credit in the output register of the ingress or RSP_IN port, counted by the
       port but not yet by the agent, which is legal.
     - the credit register added to the agent's count
   * - ``i_credit_snp``
     - A disconnected agent.
     - ``i_links_up``
   * - ``i_credit_dato``
     - Credit counts that wrap.
     - bounds on the credits still to offer
   * - ``i_credit_rspi``
     - An RSP_IN buffer fuller than its credits allow, which ``i_rspi_slots`` missed
       because its sum wrapped.
     - the sum in ``i_rspi_slots`` widened
   * - ``i_data_owed``, ``i_operand_owed``, ``i_copy_named``
     - Snoop data for a tracker whose snoop responses are not all accounted for.
     - ``i_snoop_placed``, ``i_snoop_owned``
   * - ``i_snoop_placed``
     - A snoop response waiting in an agent model under one tracker's slot that names
       another tracker.
     - the tracker field checked in ``i_snoop_placed``
   * - ``i_req_outstanding``
     - CompData that reaches an agent from a memory read or as data forwarded by a
       snooped owner, while its request still has a place at the home. No invariant
       yet ties the memory reads in the memory port, the memory model and the R
       buffer, or the forwarded data on its way to the requester, to their trackers.
     - not answered

The third attempt ended on ``i_req_outstanding``, with CompData from memory reads and
snooped owners that no invariant tied to its tracker.

The fourth attempt kept k = 4 and ``one_active``. It tied the memory reads and the
forwarded data in flight to their trackers, the SF storage to the harness's copy of
the set, and the agents' MOESI states to each other, and it gave the work flags of a
tracker the order of their steps. The new invariants were checked from reset in the
Verilator runs of the harness as they were added. On the final files the Verilator
runs of ``make formal`` pass for both seeds, and its ``bmc`` task passes all 18 steps
with them (47 min 33 s beside the prove runs, of which the last two steps took about 26
minutes).
The small build's tests of ``make test`` (155) and twelve top-level tests of the
large build (``smoke``, ``crossing`` and the ``random``, ``random_mix``,
``random_atomic`` and ``random_io`` runs) pass with the new RTL invariants. The prove
runs were made under a load average of about 30, and each took two to six minutes.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Failed check
     - Start state of the induction step
     - Answered by
   * - ``i_req_outstanding``, ``i_copy_named``
     - The atomic CompData engine serves a request whose agent holds a ReadShared, and a
       WriteBackFull tracker waits for snoops and a memory read.
     - ``i_out_data_named``, ``i_copy_work``, ``i_read_work``, ``i_ack_work``,
       ``i_refused_work``, the read and forward invariants
   * - ``i_req_outstanding``
     - A Comp in an RSP_OUT queue names transaction 4, which the agent takes for line 0.
     - ``i_queued_named``
   * - ``i_fwd_one``, ``i_fwd_owed``
     - A forwarding snoop reaches an agent for a tracker that reads memory.
     - ``i_read_steps``, ``i_p4_fwd``, ``i_stage_req``, ``i_snoops_named``,
       ``i_fwd_snoop``, ``i_fwd_no_read``
   * - ``i_req_outstanding``
     - The CreditGrant queue holds a Comp.
     - queue opcodes in ``i_queued_named``
   * - ``i_copy_named``, ``i_snoop_owned``
     - A tracker has a snoop to send but does not wait for it, and an atomic sends its
       CompData while its memory read is outstanding.
     - ``i_snp_steps``, ``i_buffer_steps``, ``i_line_steps``
   * - ``i_data_owed``
     - A CopyCancel without its last bit in the buffer stage gives an atomic tracker a
       data done pulse.
     - ``i_cancel_last``
   * - ``i_read_current``
     - The SF RAM holds another set than the harness's copy, and the valid bits of the
       write buffer disagree with its count.
     - ``i_sf_bank_count``, ``i_sf_stored``, ``i_read_p2``
   * - ``i_acks_counted``
     - Two CompAcks of one tracker sit in an RSP_IN buffer, which the count of trackers
       with a CompAck hid, and the CompAck count wraps.
     - one CompAck per tracker in ``i_queued_named``
   * - ``i_snoop_placed``
     - Two snoop responses of one agent for one tracker sit in an RSP_IN buffer.
     - one response per tracker and agent in ``i_snoop_placed``
   * - ``i_fwd_one``, ``i_fwd_owed``
     - A held SnpShared without the forward bit, on which the agents forward anyway,
       for a tracker that reads memory.
     - SnpShared counted as forwarding
   * - ``i_no_second``
     - A tracker-less Evict at P1 without its ingress slot, so not counted as a place,
       beside a re-entering tracker of the same agent and line.
     - ``i_evict_slot``
   * - ``i_data_one``
     - Snoop data of an atomic in DAT_IN while its snoop has still to reach another
       agent that holds the line dirty.
     - ``i_owners_one``, ``i_owned_data_one``
   * - ``i_data_one``
     - An agent line in an undefined MOESI encoding answers SnpOnce with data.
     - defined states in ``i_owners_one``
   * - ``i_operand_owed``
     - A CompDBIDResp queued for a tracker that is neither a copy-back nor an atomic,
       while the agent's request to the line is an atomic.
     - opcode checks in ``i_copy_named``
   * - ``i_req_named``
     - A pass without a tracker that is neither a walk nor a new Evict.
     - ``i_stage_trackerless``
   * - ``i_req_named``
     - The RetryAck register built from an I/O slot, a slot still valid or a slot that
       was not granted.
     - ``i_retry_slot``
   * - ``i_req_named``
     - A tracker in ``TRK_CHAIN`` with the same request fields as the executing tracker
       ahead of it, which frees in the step before the failure. The place that breaks
       the check was not identified.
     - not answered

At the end of the fourth attempt the ``prove`` task (k = 4) passed its base case and
failed its induction step on ``i_req_named`` from the last state in the table, in 2 min
46 s beside a ``make formal``. On commit 753c0aa, ``make formal-prove`` passes its base
case and fails its induction step first on ``i_buffer_steps``, an invariant of
nhn_tracker_entry, in tracker entry 2, in 2 min 45 s (2 min 57 s of CPU time). A copy of
the task file outside the repository, which turns every other assertion of the task into
an assumption (``chformal -assert2assume``), passes its base case and fails its
induction step on ``i_req_named`` in 2 min 54 s, so ``i_req_named`` is not yet inductive
even with the other properties given. The unpinned executing tracker of the second
attempt has not come up again as a failure, but no run has shown that it is closed. A
run with k = 6, made with a copy of the task whose depth alone was changed, outside the
repository, passed its base case and failed its induction step on ``i_req_named`` as
well, so the deeper induction does not remove this state. Inclusion was not attempted
again. ``i_owners_one`` ties the agents' MOESI states to each other, but nothing yet
ties them to the SF entries and the snoops in flight, which inclusion needs. The fourth
attempt took about 80 minutes of wall-clock time in 18 runs, so neither ``one_active``
nor ``included`` is proved unbounded on this harness, and the prove task is not part of
CI.

One active tracker per line on the pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Whether two trackers of a line can execute at once is settled by the hazard check, the
chaining and the life of a tracker, not by the agents. ``make formal-one-active`` therefore
proves it on a harness, ``formal/nhn_formal_pipe_tb.sv``, that holds ``nhn_req_pipe``
(with its SF array, hazard check, decision and sweep) and ``nhn_trackers`` of the formal
build, connected as in ``nhn_top``. Every other input of the two units is a free input of
the harness: the ingress offer, the sweep passes and the connected mask of the control
unit, the CompAck lanes and held CompAcks of RSP_IN, the Evict Comps sent by RSP_OUT, the
snoop completions, the data buffer grants, the events of the data path, the atomic unit and
the memory port, and every ready. The inputs may do anything their units can do and much
that they cannot, such as a snoop completion for a tracker that sent no snoop, so the
result holds for any behaviour of those units within the input rules below.

The free offer includes a second request of one agent to a line. The hazard check refuses
it, and its tracker executes only to send the error Comp, on the line of the agent's open
request, so ``one_active`` as stated does not hold on this harness. It proves instead that
no two trackers in ``TRK_EXEC`` that were not refused hold the same line. ``one_active``
follows from this and ``i_no_refusal`` (legal agents never cause a refusal), which the
whole-block harness proves to 18 cycles in ``make formal`` and checks in its Verilator
runs, so that part of ``one_active`` is bounded only.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Input rule
     - Asserted by
     - Proof
   * - Reset in the first cycle only.
     - the harness
     - none needed
   * - An offer that enters without a tracker is an Evict.
     - ``nhn_req_pipe`` (``a_pipe_trackerless_op``, simulation)
     - proved unbounded on ``nhn_ingress_slots`` alone with every input free
       (``rule_offer``, ``i_offer_trackerless_evict`` in
       ``formal/nhn_formal_offer_rule.sv``)
   * - A sweep pass names an existing set.
     - ``nhn_connect`` (``a_connect_set_range``)
     - proved unbounded on ``nhn_connect`` alone (``rule_walk``), and to 18 cycles in
       ``make formal``

The task proves 123 assertions together: the property, the invariants of
``nhn_req_pipe``, ``nhn_pipe_hazard``, ``nhn_sf_array``, ``nhn_sf_bank`` and
``nhn_trackers``, the phase invariants of ``nhn_tracker_entry`` and the re-entry
``i_issue_held``, and the pipeline invariants of the whole-block harness restated for this
harness. The work-flag invariants of ``nhn_tracker_entry`` (``i_*_work``, ``i_*_steps``,
``i_dbid_first``), ``i_hazard_pend_order`` and ``i_issue_held`` of the other issue units
are left out, because they hold only for the real snoop unit, data path, memory port and
RSP_OUT, and none of them bears on the phase of a tracker. In the restated invariants a
refused tracker is no tail and needs no pin, a re-entering pass may share its line with a
refused tracker, a refusal counts as a chain at P4, and sweep passes read the set as the
posted writes left it like every other pass. The invariants below are new.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Invariant
     - Statement
   * - ``i_chain_acyclic``
     - Every chain of trackers in ``TRK_CHAIN`` ends in a tracker that is not chained. The
       pair check of ``nhn_trackers`` misses a loop of three.
   * - ``i_refused_alone``
     - A refused tracker, busy or in its free cycle, has no successor, is in no chain mask
       and no chain decision at P4, is no eviction and holds no pin.
   * - ``i_second_at_p2``, ``i_second_at_p3``
     - The refusal flags of the hazard check are set only for a new pass in their stage.
   * - ``i_pins_held``
     - The pinned ways held for P2 and P3 cover every other live tracker.
   * - ``i_pin_copy``
     - A chained tracker's hidden pin is its predecessor's while the predecessor executes
       or frees.
   * - ``i_exec_pinned``
     - As in the whole-block harness, and also for a woken tracker and a freeing tracker
       with a successor.
   * - ``i_unlisted``
     - The line of a live or freeing eviction tracker, and of a parked or replaying
       tracker, has no valid SF entry.
   * - ``i_sf_unique``
     - A line has at most one valid SF entry.
   * - ``i_p4_set``
     - The decision in P4 agrees with the set it will write: a quiet pass or a sweep takes
       no way, the written way holds the pass's tag and the other ways are unchanged, a
       sweep only clears entries, a victim is valid, unpinned and the eviction's line, the
       eviction tracker is idle and not the pass's own, a tracker is taken at P3 only for a
       chain, and a chain's predecessor is the only tail of the line.
   * - ``i_sf_stored``
     - As in the whole-block harness, and the valid bits of the write buffer agree with
       its count.

Yosys checks a clocked assertion on the values sampled at the clock edge, so it judges the
state of the step before. An invariant written with ``NHN_INVARIANT`` and assumed in a
k-induction therefore constrains one state fewer than k. The harness invariants are
written as immediate assertions under ``FORMAL`` (``NHN_PIPE_INVARIANT`` in the harness),
and the RTL invariants keep their clocked form.

The invariants were found from the induction counterexamples of about 30 runs, each
answered by the invariant that its start state broke: a chain loop of three trackers, two
eviction trackers of one line, two SF entries of one line, a sweep that read another set
than the posted writes left, chains and pins on refused trackers, refusal flags on a
re-entering pass, a parked or woken tracker whose line was in the SF without a pin, a hidden
pin that disagreed with the predecessor's, and decisions at P4 with an undefined outcome,
an eviction of the pass's own tracker or a chain on a tracker that was not the tail.

.. list-table::
   :header-rows: 1
   :widths: 28 30 22 20

   * - Task
     - Engine
     - Result
     - Time
   * - ``one_active``
     - smtbmc with bitwuzla, k = 2
     - pass, base case and induction step
     - 45 s
   * - ``rule_offer``
     - smtbmc with yices, k = 2
     - pass
     - 3 s
   * - ``rule_walk``
     - smtbmc with yices, k = 2
     - pass
     - 1 s
   * - ``one_active`` with smtbmc and yices, k = 2 to 4
     - smtbmc with yices
     - no answer, stopped
     - 10 to 15 min in the last induction step
   * - ``one_active_pdr``, the property alone
     - abc pdr
     - no result, 13 passes each timed out on the property in frame 6, stopped
     - 29 min
   * - ``one_active_cover``, the cases the input rules must leave open
     - smtbmc with bitwuzla, 22 steps
     - pass, a chain behind an executing tracker and a refused tracker beside the
       executing one at step 12, a woken pass at P4 and an eviction tracker beside an
       executing request at step 17
     - 14 min 6 s to the last event, 25 min 22 s with the traces written

``make formal-one-active`` passed on commit e307b74 in 46 s with ``JOBS=2`` under a load
average of 31, and on commit 445d02f in 57 s with ``JOBS=1``. The other rows were run with sby on the task file, the yices rows before the
last invariants were added and the PDR and cover rows on commit 445d02f beside each other.
The ``one_active_pdr`` and ``one_active_cover`` tasks are not part of the target. The PDR
model has 1,444 latches, most of them the 38-bit lines of the trackers, the stages and
the SF tags.

Each fault below was applied to a copy of the tree. The induction step of ``one_active``
fails on each, and a bounded proof from reset of ``f_one_active`` alone, with the same
harness and input rules and smtbmc with bitwuzla, finds the property broken.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Fault
     - ``one_active``
     - Bounded proof from reset
   * - The hazard check never chains (``p2_chain_q`` held at 0 in ``nhn_pipe_hazard``).
     - fails on ``i_tails_at_p2``, 26 s
     - ``f_one_active`` fails at step 12, 3 min 10 s
   * - The victim choice ignores the pins (``pinned_i`` of ``nhn_sf_decide`` tied to 0 in
       ``nhn_req_pipe``).
     - fails on ``i_p4_set``, 33 s
     - ``f_one_active`` fails at step 17, 10 min 32 s

Inclusion was not attempted on a decomposed harness. It concerns the agents' copies, so
its harness must keep the SF, the trackers, the snoop unit and the agent models, and it
needs invariants that tie each agent's MOESI state to the SF entry, to the executing
tracker of the line and to the snoops and data in flight, which neither harness has yet.

Coverage
--------

Every bench of ``make test`` is built with ``--coverage-line`` and
``--coverage-user`` and with the cover points, and each test writes its own data file
under ``build/test/coverage``. The testbench files are left out of the
instrumentation. ``make coverage`` merges the data of the last ``make test`` with
``verilator_coverage`` and counts the lines and branches of the files under ``rtl/``.
If there is no data, or the last run covered only part of the plan or was built from
other sources or flags, the test plan is run first. The goal is 90% of each. Points are
excluded by file and line range in ``dv/coverage_exclusions.txt``, each with its reason
and every line of the range quoted as the file has it, without indentation. An
exclusion whose lines no longer read as quoted fails the target before the test plan
runs, with the lines where the quoted text now stands if it is still in the file.

The report gives the lines and branches hit and found for every file, then the totals
as ``COVERAGE`` lines, every cover point as a ``COVER`` line with its count, and the
tests that left no data. A test that fails or times out writes no data. The target
fails below the goal in either figure, when a cover point is not hit, or when an
exclusion matches no point.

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

The figures below are those of ``make coverage`` in a ``.ci/run`` on a fresh clone of
commit 6eedc88. They merge the data of all 319 tests of the plan, unit benches included,
and all of them passed. The benches are built with ``--output-split-cfuncs 1000``
and ``OPT_SLOW=-O0``, because without them the coverage registration function of the
large testbench alone did not compile within 90 minutes. Exclusions and their reasons
are listed in ``dv/coverage_exclusions.txt``.

.. list-table::
   :header-rows: 1

   * - Measure
     - Hit
     - Found
     - Figure
     - Goal
   * - Lines
     - 2520
     - 2520
     - 100.0%
     - 90%
   * - Branches
     - 2055
     - 2055
     - 100.0%
     - 90%

All 11 cover points are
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

Reference model
---------------

The top-level testbench checks every response and every memory write of a line
against one transaction-level model (``nhn_tb_ref`` in ``dv/tb/nhn_tb_pkg.sv``), which
keeps the value of each line in the home's order. Agent stores, MakeUnique, atomics
and MakeInvalid change the value when the agent sees their completion.

An I/O line write is placed at its own memory write. The model takes the first memory
write of the line, after the last W beat of that line, whose data equals the write's
bytes merged into the line's value. Every memory write of the line seen before it
belongs to a request ordered ahead of it (interface specification, Line operations).
The agents that the write snooped have answered its invalidation by then, and at the
burst's B the testbench checks that every agent has answered the SnpMakeInvalid of each
of its lines. Agent copies are compared only by the final check of a test. The burst's
B otherwise only retires the write, and a write that reaches B without a memory write
fails unless its merge was suppressed by a read error.

A MakeUnique that completes while the line write's memory write is still queued at the
home can be ordered on either side of it, because that order is free (Line operations).
The model places the line write ahead of the MakeUnique when only that order explains
the memory write's data, or when the MakeUnique's CompAck had not been sent, and after
it when a SnpMakeInvalid reaches a holder while no agent has a request to the line
outstanding, because only the line write can have sent that snoop. Otherwise both
values stay possible until a transfer of the line shows which one the home took. The
random I/O tests print these counts as ``RESULT io_writes``.

An atomic takes the line's value at the first of its CompData and its memory write. An
I/O line write that is still unplaced then either follows the atomic or precedes a
MakeUnique that replaced its bytes, because an atomic ordered after it takes memory
data only after the write's B (Memory port). The
atomic's memory write must equal its result, or one of its results where the line
still had several possible values, and it settles the line.

When a MakeInvalid drops a dirty copy, the line follows memory in the home's order
(Requests), so a memory write that the port makes later for a request ordered before
the MakeInvalid still sets the value.

Retry monitor
-------------

The retry monitor (``nhn_tb_retry_monitor``, with its counts in ``nhn_tb_retry_stats``)
runs in every top-level test. It sees REQ, RSP_OUT, RSP_IN, DAT_OUT and DAT_IN of every
agent, the AR channel of the memory port, the AR, R, AW and B channels of the I/O port,
and the APB writes to ``CLASS_RESERVE`` and ``AGING_THRESHOLD``. Its one view inside the
home is the free-tracker count, which only the fewest-free checks of the retry tests
read. Each check below fails the test in the cycle it is broken, except the grant wait,
which is judged when the test ends.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Fails when
   * - Granted request refused
     - A RetryAck names a request that was sent with ``granted`` set.
   * - Grant owed
     - A CreditGrant of a class reaches an agent that is owed no grant of that class.
   * - Resend
     - A request is sent with ``granted`` set by an agent that holds no unused
       CreditGrant of its class.
   * - Round robin
     - An agent owed a grant of a class sees N CreditGrants of that class go to other
       agents during one wait. Grants of one cycle do not count against each other,
       nor do grants sent in the cycle of the agent's RetryAck or the cycle after,
       and a wait in which the agent stalled its RSP_OUT traffic is not held to it.
   * - Class reservation
     - A CreditGrant of one class is sent while another class that owes a grant holds
       fewer trackers than its reservation, and the free trackers beyond the eviction
       reserve cannot cover that shortfall. The holdings and the free count are bounded
       at the ports so that the check errs toward passing.
   * - Grant wait
     - A wait for a CreditGrant lasts longer than the bound of the interface
       specification (Grant bound) for its situation.

A wait is that of an agent's oldest owed grant of a class, from the later of its
RetryAck and the agent's previous CreditGrant of that class. Its bound is
N (T + 2 (H + S)) cycles, or 2 ceil(N / R) (H + S) cycles where R is at least 1 and that
is less. If an I/O burst of the class was in flight in any cycle of the wait, N becomes
2 N in both forms, because the I/O port can be owed a grant of a class only while one
of its bursts of that class is in flight. T is the highest ``AGING_THRESHOLD`` and R the
lowest ``CLASS_RESERVE`` of the class in force during the wait, and a written value is
taken to settle two cycles after its APB access.

H and S are taken over the whole run, across resets, and from above, so the bound is
never tighter than the specification's. H is the longest time from a REQ that was not
retried to the end of its transaction (its CompAck, or its last response or data), or
from an I/O burst's AR or AW handshake to its last R beat or its B. The tracker hold of
every request and line operation lies inside one of these. S is the longest time from a
CreditGrant to the resend that uses it, with the cycles in which the agent held no REQ
credit included. A long I/O burst therefore sets H in the I/O tests, and there the bound
is far looser than the specification's.

A wait cut short by a reset, or by a test that clears the counts, and a wait still open
when the test ends are judged by the cycles they have lasted.

The specification states the grant bound only while every agent sinks its RSP_OUT
traffic, and it states none for an agent that withholds it. A wait in which the waiting
agent stalled its RSP_OUT sink or held back an RSP_OUT credit is therefore counted as
having no stated bound and is not checked. Stalls of SNP and DAT_OUT are not seen at the
ports. They lengthen tracker holds, which H covers, so those waits are checked, which is
stricter than the specification for an agent that withholds its own SNP or DAT_OUT
credits. The waits of the other agents while one agent withholds credits are checked, as
the specification states, with H and S of the whole run. The I/O port's own waits for a
grant are kept inside the home and are not seen at the ports, so the monitor checks
none of them. ``io_grant_bound`` holds each one-line I/O read of its flood to
2 G + H + S + 6 cycles from its AR handshake to the AR of its memory read.

When a test ends the monitor prints these lines:

.. code-block:: text

   RESULT grant waits H <H> S <S>
   RESULT grant waits class <c>: <n> checked (<m> with I/O in flight), longest <w> bound <b>,
       least margin <d>; <u> without a stated bound (agent stalled RSP_OUT), longest <x>;
       <k> cut by reset, <o> open at the end

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Count
     - Meaning
   * - ``H``, ``S``
     - H and S of the run as measured above.
   * - ``checked``
     - Waits of the class judged against their bound.
   * - ``with I/O in flight``
     - Those of them judged with the factor 2 N.
   * - ``longest``, ``bound``
     - The longest checked wait and its bound.
   * - ``least margin``
     - The smallest bound less wait over the checked waits, negative when a wait
       failed.
   * - ``without a stated bound``
     - Waits in which the waiting agent stalled its RSP_OUT traffic, and the longest
       of them.
   * - ``cut by reset``
     - Waits ended by a reset or by a test that cleared the counts, whether checked or
       not.
   * - ``open at the end``
     - Waits still owed when the test ended, whether checked or not.

The retry tests and ``agent_bound_io_waiting`` also hold the longest wait of each class
they flood to the grant bound, with H measured on their own requests, and print it in
their own ``RESULT`` lines.
