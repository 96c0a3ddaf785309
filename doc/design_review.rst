Design review
=============

The plan was reviewed twice against the requirements before the RTL was written.
Findings R1 to R12 come from the first review and S1 to S6 from the second. Every
finding was shown with a failing case and is resolved in the plan and the interface
specification. Tests are named ``<build>/<test>`` as listed in ``dv/tb/tests.list``
and, for the unit benches, ``dv/unit/tests.list``.
The model counterexamples and their tests are listed in
the model results document.

.. list-table::
   :header-rows: 1
   :widths: 5 33 9 33 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Agents 4, 8 and 12 share a line under a pair vector. Agent 4's CleanUnique
       waits while a CleanInvalid invalidates everyone and agent 5 re-reads. Agent
       4 sees its pair bit, gets Comp without data and writes a line it no longer
       holds.
     - critical
     - Only an exact listing completes CleanUnique without data. Otherwise it
       completes as ReadUnique.
     - ``large/r1_clean_unique``, ``small/r1_clean_unique``, protocol model
   * - R2
     - A chained ReadUnique reads the set before its predecessor's SF update
       after a late snoop response, and the update then overwrites its entry.
     - critical
     - The P4 entry is final and there is no update pass. A tracker frees and
       wakes its successor only after its last SF write has passed P4.
     - ``large/r2_late_response``, ``small/r2_late_response``, pipeline model
   * - R3
     - A two-line DMA read with one ID gets its second line first from memory.
       Holding R for AXI order stalls every core's reads, and I/O lines can hold
       every data buffer.
     - critical
     - The I/O port owns line slots for its data and merges. R toward memory never
       waits for I/O order or the DMA's RREADY.
     - ``large/io_port/order``, ``large/io_port/copy`` and their small-build runs at
       the port (home data returned out of order and held in slots until R order
       allows). ``large/r3_io_read_order``, ``small/r3_io_read_order`` and
       ``io_bp_independence`` in both builds at the top level, which need the home side
       of the I/O operations
   * - R4
     - An M holder's CleanShared leaves memory stale, and an O holder's ReadUnique
       overwrites its own dirty copy with memory data.
     - critical
     - Agent rules: M and O upgrade with CleanUnique or MakeUnique, CleanShared only
       without a dirty copy, CleanInvalid, MakeInvalid and atomics only for lines
       not held.
     - ``large/r4_clean_shared``, ``small/r4_clean_shared``, agent model assertions
   * - R5
     - Sixteen agents add to one counter. An atomic's write waits behind AWREADY,
       its tracker completes, and the next atomic reads the old value.
     - major
     - A tracker takes its write-tracking entry when it queues the write and
       completes only after that.
     - ``large/r5_write_held``, ``small/r5_write_held`` (write tracking held by AW
       backpressure, then a read of the line), ``large/r5_io_write_held`` and
       ``small/r5_io_write_held`` for an I/O write, ``large/atomic_counter_held`` and
       ``small/atomic_counter_held`` (every agent adds to one counter while AW is held),
       ``large/r5_counter_table_full`` and ``small/r5_counter_table_full`` (the same
       adds while write-backs waiting for B hold every write-tracking entry, and then
       while AW is held), and ``large/atomic_counter``, ``small/atomic_counter`` (the
       counter without backpressure)
   * - R6
     - A retried WriteBackFull loses its grant when the agent is disconnected,
       the sweep removes the agent, and a later read returns stale memory.
     - critical
     - Owed and issued grants count as outstanding. Disconnect keeps granting and
       waits for completion before the sweep.
     - ``large/ctrl/connect``, ``small/ctrl/connect`` (no sweep while the agent holds a
       request, grant, transaction or owed snoop response), and ``large/connect_mission``,
       ``small/connect_mission`` (an agent disconnects with a retried WriteBackFull and
       an unanswered snoop, and the written data reaches memory)
   * - R7
     - An idle agent is disconnected and reconnected and receives its credits
       twice, so its third request overruns the buffer.
     - critical
     - Disconnect ends with every credit counter at zero on both sides.
     - ``large/connect_sequence``, ``small/connect_sequence`` and ``connect_many`` in both
       builds (each credit offered exactly once after a reconnect)
   * - R8
     - A partial I/O write to an uncached line gets an R error, the merged line is
       written and B returns OKAY.
     - critical
     - An R error in a merge or atomic suppresses the write and returns the
       error, and is logged.
     - ``large/io_err_mem_read``, ``small/io_err_mem_read`` for the I/O port, and
       ``large/atomic_mem_error``, ``small/atomic_mem_error``, ``large/atomic_err``,
       ``small/atomic_err`` and ``random_atomic_err`` in both builds for atomics. A read
       error carried in CompData is exercised by ``random_err``
   * - R9
     - Once the SF is full every miss evicts. Two reserved eviction trackers and
       Evicts holding trackers cap the rate well below target.
     - critical
     - Evict of an idle line completes without a tracker. Evictions take any free
       tracker. The budget includes the SF-full phase.
     - ``tput_full_seq_c1``, ``tput_full_seq_c4``, ``tput_full_rand_c1``, ``tput_full_rand_c4`` in both builds
   * - R10
     - Class reservations leave trackers idle (small build 0.107 lines per cycle)
       and the formal build can never grant.
     - critical
     - A reservation binds only while its class has demand and a shortfall. The
       sum with the reserve must be below the tracker count. Formal reservations
       are zero.
     - ``tput_*_c4`` in both builds (agents spread over four classes). ``retry_starve``,
       ``retry_reserve_zero`` and ``retry_reserve_two`` in both builds (one class busy
       alone holds every tracker outside the eviction reserve, and a class with demand
       gets its reservation). The grant bound is checked by the Verilator run of the proof
       harness (``make formal``), because the bounded proof is too shallow to reach it
   * - R11
     - Read at P0 and write at P4 on one bank port collide on sequential streams,
       capping the pipeline at 0.8 passes per cycle.
     - critical
     - Posted write buffer per bank, drained when the bank is not read. The
       interlock holds until the write lands.
     - ``large/tput_*_seq_*``, ``large/sf_pipe/banks``, pipeline model
   * - R12
     - 32 write-tracking entries at 122 cycles each carry only 0.26 lines per
       cycle of write-backs.
     - major
     - 64 entries in the large build and 16 in the small.
     - ``large/wb_stream``, ``small/wb_stream``
   * - S1
     - An O holder's CleanUnique under a pair vector completes as ReadUnique with
       stale memory data, because no holder forwards.
     - critical
     - An agent that still holds the line keeps its own data on CompData and goes
       to M if it was in O.
     - ``large/case1_clean_unique_dirty_owner``, protocol model
   * - S2
     - I/O reads hold every line slot, so a write cannot enter and the reads wait
       on it in ID order.
     - critical
     - At least one slot is kept for reads and one for writes, and a write line
       enters only with all its data.
     - ``large/io_port/copy`` and ``small/io_port/copy`` at the port (RREADY held low
       until every write has its B), and every ``io_port`` test checks that a write
       line is sent only with all its beats. ``large/s2_io_write_slot`` and
       ``small/s2_io_write_slot`` at the top level, which need the home side
   * - S3
     - A woken successor has no way pin, so its line can be evicted before it
       re-enters, repeatedly.
     - major
     - The woken successor inherits its predecessor's way pin until its own pass
       decides.
     - ``large/case3_woken_successor_pin``, ``small/case3_woken_successor_pin``, pipeline model
   * - S4
     - A snoop issued to an agent during its disconnect sweep is answered after the
       agent's credits are cleared.
     - critical
     - The agent leaves the snoop target sets and its pending snoops drain before
       its credits are cleared.
     - ``large/ctrl/connect``, ``small/ctrl/connect`` (ports stay open while a snoop is
       owed or a transaction live at the mask is unfinished), ``large/connect_mission``,
       ``small/connect_mission`` (a snoop left unanswered during the disconnect), and
       ``large/connect_snoop_in_sweep``, ``small/connect_snoop_in_sweep`` (snoops taken
       during the sweep and held past it)
   * - S5
     - Two same-ID I/O writes to one line are reordered by a retry or by class
       selection, and the older data wins.
     - critical
     - The I/O port holds a line operation until older I/O operations to the same
       line complete.
     - ``large/io_port/hold`` and ``small/io_port/hold`` at the port (three lines,
       mixed reads and writes, the home model flags a second operation to a line it
       still holds). ``large/s5_io_same_line`` and ``small/s5_io_same_line`` at the
       top level, which need the home side
   * - S6
     - Live evictions were not counted against the eviction reserve, so the reserve
       of 2 ran dry under an SF-full stream and misses replayed.
     - major
     - The reserve counts live eviction trackers and is 4 in the large build.
     - ``large/case6_reserve``, ``small/case6_reserve``, ``tput_full_*`` in both builds

Pipelining and area changes
---------------------------

The registered tracker allocation, the predecessor pin copy, the atomic and
second-request rules, the registered R beat, the one-cycle reservation drop with
the I/O grant rule, and the shared stored-snoop pick were reviewed in the same way
from the specification and the architecture document.

.. list-table::
   :header-rows: 1
   :widths: 5 33 9 33 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - A forward's first beat is loaded with the port's last DAT_OUT credit. Its
       second beat is offered in the next cycle, while the first is still in the
       flit register, and the document's credit condition lets it go without a
       credit.
     - critical (document)
     - The credit is taken when a flit is loaded or a memory beat is routed, not
       when the register sends, which the design already did. The architecture
       document now says so.
     - ``a_dat_out_no_credit`` in every test, ``direct_transfer`` and
       ``random_bp`` in both builds
   * - T2
     - Trackers 0 to 9 keep storing snoops for agent 2 while tracker 10 also waits
       for it. Each time port 2 frees, the round robin, moved on by another
       port's pick, reaches a lower tracker first, so tracker 10 waits without
       bound.
     - major
     - Stored snoops leave oldest first. One age bit per pair of trackers
       orders their snoop requests, the pick takes the oldest tracker that waits
       for a free port, and a port that frees in the cycle of a pick is left to
       the next pick. Stored snoops then reach each port in the order they were
       stored, so a waiting snoop follows at most ``NumTrackers`` - 1 others. A
       per-port pointer was not taken, because a multicast picked for another
       port can still load the port ahead of the pointer's tracker. The snoop
       unit grows from 49,426 to 58,096 cells in a synthesis of the unit alone.
     - ``snp_port_store_order`` and ``stored_snoop_starvation`` in both builds,
       ``a_snp_port_store_order`` in every test
   * - T3
     - A response names a tracker that was reused for a request without snoops.
       ERR_NOT_SNOOPED logs the line of the tracker's last snoop, or an unreset
       payload if it never snooped.
     - minor
     - The snoop unit classifies a bad response by the trackers' busy flags. A
       response to a live tracker that does not wait for it is ERR_NOT_SNOOPED
       and logs the line of the tracker's current transaction, read from the
       trackers. Only a tracker without a transaction gives ERR_IDLE_TRK. The
       specification states both rules.
     - ``err_not_snooped_reused``, ``err_not_snooped_address`` and
       ``err_snp_not_snooped`` in both builds
   * - T4
     - A retried request still counts as outstanding under the second-request
       table, so its own resend would be refused, and a real second request sent
       while the first waits for its grant is not detected.
     - minor (document)
     - The specification's table gives the retried request's window and lists
       the undetected case.
     - ``second_req_variants``, ``evict_grant_bounce`` and the ``retry_*`` tests
       in both builds (resends are never refused)


Registered tracker counts and grant rule
----------------------------------------

The registered tracker counts, the grant rule and the split of the ingress were
reviewed in the same way. The cases of the two grant tests that had failed were
taken from a cycle-by-cycle trace of the failing runs before the design was
changed.

.. list-table::
   :header-rows: 1
   :widths: 5 33 9 33 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U1
     - Fifteen of the small build's 16 trackers drain with their CompAcks held,
       class 0 reserves one tracker, and a request of each class arrives in cycle
       2,190. Class 3, 2 and 1 receive CreditGrants in cycles 2,196 to 2,198 and
       class 0 in cycle 2,199. The grant margin counted the draining trackers
       against the shortfall of class 0, although a grant that a draining
       tracker backs leaves the free trackers unchanged.
     - major
     - A grant is issued only while the margin of its class stays at zero or
       above with the grant held. For a grant that a draining tracker backs,
       the free trackers must then still cover the eviction need and the
       shortfall of every other class. The separate grant margin register is
       gone, because the offer margin with the grant counted gives the rule.
     - ``retry_drain_reserve``, ``retry_fair_prompt`` and the other
       ``retry_*`` tests in both builds
   * - U2
     - With U1 fixed, the same run grants class 3 and class 2 before class 0.
       Class 0's request leaves its slot when its RetryAck is chosen, and its
       grant is owed only from the cycle the RetryAck is sent on RSP_OUT. In the
       cycles between, class 0 has no demand and no shortfall.
     - major
     - A class also has demand while a RetryAck of its class has been chosen and
       not yet sent.
     - ``retry_drain_reserve`` in both builds
   * - U3
     - A tracker of a class below its reservation frees. The class counts were
       taken a cycle older than the free count, so the freed tracker was free
       for the rule while its class still held it, and another class could take
       the tracker that ended the shortfall.
     - minor
     - The counts are registers in ``nhn_trackers`` loaded in the same cycle
       from the same view of the trackers, so a tracker leaves its class in the
       cycle it joins the free count.
     - ``a_count_free``, ``a_count_class``, ``a_count_evict`` and
       ``a_count_drain`` in every test
   * - U4
     - Agents of the small build flood every class. Agent 3 is owed a class 0
       grant and its turn comes, but its CreditGrant queue is full of grants of
       other classes. The round robin skips it and restarts at agent 0, so agents
       0 and 1 are granted before it again, and agent 3 follows four or five
       class 0 grants to other agents (``agent_bound_io_waiting`` on the earlier
       RTL, ``retry_fair_prompt`` once the counts were registered), where the
       specification allows ``NumAgents`` - 1 = 3. An agent whose RetryAck is
       chosen but not yet sent was also outside the round robin, so a grant
       decided in that window could pass it too.
     - major
     - The round robin of a class takes every agent that is owed a grant or has
       a RetryAck of the class chosen and not yet sent. While the agent whose
       turn it is has no grant owed yet or no room in its CreditGrant queue, the
       class is not granted to an agent, and the turn stays with it.
     - ``agent_bound_io_waiting``, ``retry_fair_prompt``, ``retry_fair`` and
       ``io_grant_bound`` in both builds
   * - U5
     - Agent 0 holds its RSP_OUT credit while the other agents stream in every
       class. Its RetryAcks and CreditGrants stop, its turn comes in each class,
       and the fix of U4 holds the turn with it, so no class is granted to
       anyone again
       (``rspo_held_credit`` left 77 requests of other agents open after 40,001
       cycles in the large build).
     - critical
     - An agent whose RSP_OUT traffic has not moved for 32 cycles (no room in
       its CreditGrant queue, or a RetryAck chosen and not sent) leaves the
       round robin of every class until it moves again. The queues of an agent
       that sinks its RSP_OUT traffic drain within that time, so the bound of
       U4 still holds for every such agent.
     - ``rspo_held_credit``, ``agent_bound_io_waiting`` and ``retry_fair_prompt``
       in both builds
   * - U6
     - I/O reads of two classes with a reservation of one wait, neither class
       holds a tracker, every free tracker beyond the eviction reserve backs a
       grant, and agents of a third class hold granted resends. Each read needs
       a free tracker beyond the shortfall of the other class, while a resend
       needs only one outside the eviction reserve, so the tracker that frees
       goes to a resend (``io_reserve_one_free`` on the earlier RTL) and the
       specification could state J only while one such class waited. This case
       was read from the logic of the grant rule.
     - major
     - While two or more classes are short and no tracker is spare, the short
       classes are served in turn in class order. The class with the turn meets
       the eviction reserve alone and takes the next freed tracker, a granted
       request of another class waits in its slot, and a class with a granted
       request waiting takes part in the turn, so a granted request completes
       within S + 2H + 2(K - 1)(H + S) while another class has the turn.
     - ``io_reserve_one_free`` in both builds, ``io_reserve_two_classes`` and
       ``random_io_reserve`` in the small build (in the large build they do not
       reach their case, a known issue), and the ``a_grant_turn_*`` checks in
       every test
   * - U7
     - Class 0 holds 12 of the small build's 16 trackers and 8 unused grants while
       classes 1, 2 and 3 are short. In turn, each is granted against the free
       trackers whatever grants the others hold, so the grants held reach 17 and
       the granted requests outnumber the trackers (``turn_grants_held`` on the
       earlier RTL, where ``a_grant_reserve_held`` fired).
     - major
     - A grant is issued only while at most ``NumTrackers`` - 2 grants were held
       at the start of the cycle before, and a class owed only grants takes no
       part in the turn while there is no room for one, so the granted requests
       that make the room are not held behind it.
     - ``turn_grants_held`` in both builds, ``a_grant_reserve_held``,
       ``a_grant_held_step`` and ``a_grant_without_room`` in every test
   * - U8
     - Every Evict of a class falls on one SF bank, and the class served first
       sends most of them. That bank's write buffer stays full, the request
       offered to P0 waits for it, and P0 idles while the other banks could take
       passes (``tput_window_rand_c4`` at 0.437 lines per cycle in the large
       build on the earlier RTL).
     - minor
     - The offer choice passes over requests to a bank that holds the pipeline,
       and an offer that waits for such a bank gives way to a request to another
       bank.
     - ``tput_window_rand_c4`` and ``tput_window_spread_rand_c4`` in the large
       build, and the P0 check of the ``sf_pipe`` unit bench
   * - U9
     - Classes 3 and 0 keep one SF bank loaded, and a class 0 request to it is
       left out of every choice while the bank is stalled. The other class 0
       requests enter meanwhile and clear the class's age, so the class is never
       promoted, and an offer whose bank turns busy before P0 takes it is replaced
       and moves to the back of its class, because the mask moved when it loaded.
       The request waited more than 12,000 cycles (``bank_wait_bound`` on the
       earlier RTL).
     - major
     - Each class takes its requests in rounds, in which a slot enters at most
       once, and a round ends only when no admitted request of the class is left
       to enter, so a request passed over for its bank holds the other slots of
       its class to one entry each. The class then ages, and once it is promoted
       it claims the bank, which then drains.
     - ``bank_wait_bound`` in both builds and ``a_ingress_class_order`` in every
       test
