Nenagh-HN microarchitecture
===========================

The home node is built around one request pipeline that owns the snoop filter.
Every request, chained successor and replay passes through it once per
decision, reads its SF set, compares its line with the live trackers, decides,
and writes the final SF entry in its last stage. Trackers then carry the
transaction through snoops, memory and data, and the data path moves lines
between the channels, the data buffer and AXI. The port-level behaviour is
specified in the interface specification. This document describes how it is
built and why the storage and rates meet the requirements.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Function
   * - ``nhn_ingress``
     - REQ checks and errors, per-agent and I/O request credits
   * - ``nhn_ingress_slots``
     - Request slots (2 per agent, 4 for the I/O port), admission per slot,
       class selection with aging for requests and grants, the offer register
       toward P0 and its skip of busy SF banks, the I/O grant flags
   * - ``nhn_ingress_retry``
     - RetryAck choice over the slots and the RetryAck or error Comp
   * - ``nhn_ingress_grant``
     - Grants owed, issued and held per agent and class, the tracker admission
       rule, CreditGrant
   * - ``nhn_req_pipe``
     - P0 to P4, SF banks and their write buffers, hazard compare, same-set
       interlock, SF initialization walk
   * - ``nhn_sf_decide``
     - Combinational P3 decision from the set words, request and hazards
   * - ``nhn_trackers``
     - One state machine per tracker, chain links, replay waiters, CompAck,
       deferred memory, snoop and buffer requests, completions
   * - ``nhn_snoop``
     - One snoop request per tracker, issue by SNP credit, response counting
       (up to four per cycle) and the response summary
   * - ``nhn_rsp_in``, ``nhn_rsp_out``
     - RSP_IN buffers and credits, RSP_OUT by credit
   * - ``nhn_data_path``
     - DAT_IN buffers, forwarding to DAT_OUT, R beat register and routing of
       memory data to agents, the I/O port and the data buffer, data buffer
   * - ``nhn_atomic``, ``nhn_atomic_alu``
     - Operand store per data buffer, shared three-stage ALU, atomic CompData
   * - ``nhn_mem_port``
     - AR and AW issue, write-tracking table, read-after-write and
       write-after-write holds, B handling, W data merged from the data buffer
       and the I/O slots
   * - ``nhn_ctrl``
     - APB registers (``nhn_regs``), error log and interrupt (``nhn_err_log``),
       connect and disconnect with the SF sweep (``nhn_connect``)
   * - ``nhn_io_port``
     - I/O-coherent port: AR and AW checks, splitting into line operations,
       line slots, same-line hold, credits toward the ingress, R and B order

Request pipeline
----------------

One pass enters per cycle. P0 picks, in priority order, a tracker re-entry (woken
successor or replay) and a new request from the ingress. A new request that needs a
tracker takes the lowest free index at P0, and the tracker entry is written from the
P1 registers in the next cycle, which keeps the admission compare off the entry
inputs. The tracker counts as busy from P1 for the P0 and P3 choices, and its owner
is in the counts the control unit reads from then on, as for an entry written at
P0. The registered tracker counts of the ingress take it from the next cycle, and
the ingress takes it off its margins until then. No other pass to the line reaches its P1 compare before
the entry is written, because the same-set interlock holds it at P0 until this pass
has left P4.

A disconnect sweep pass takes P0 when neither a re-entry nor a new request asks for
it, or first once it has waited three cycles, so a sweep of 8192 sets ends within
about 33,000 cycles under full traffic and takes at most a quarter of the passes
meanwhile. A sweep pass obeys the same-set interlock, reads its set at
P0 like any pass, and at P3 ``nhn_sf_sweep`` removes the disconnecting agents from
every way, so it is written at P4 with the tree bits unchanged. It takes no tracker
and acts on nothing else.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle after acceptance
     - Work
   * - Ingress
     - 0 to 1
     - request written to its slot at 0, admission and offer choice at 1
   * - P0
     - 2
     - arbitration, tracker choice, SF read issued to the bank
   * - P1
     - 3
     - macro read, tracker entry written, line and set compare against every live
       tracker
   * - P2
     - 4
     - macro output and hazard result registered
   * - P3
     - 5
     - tag compare, state decode, victim choice, decision, eviction tracker taken
       (highest free index)
   * - P4
     - 6
     - decision to the trackers, AR and snoop requests, final SF entry posted to
       the bank write buffer, tracker-less Evict Comp

AR valid and SNP valid reach the ports in the P4 cycle when their queues are
empty, so an unloaded filter miss reaches AR, and a filter hit reaches snoop
issue, 6 cycles after acceptance. The memory port loads its AR register from the
P3 decision for this reason, so the AR channel is driven from flops.

A pass decides once and writes once. There is no SF update after snoop
responses. Where the outcome depends on a response, P4 writes an entry that is
safe for every response, as the interface specification describes.

Hazards and chaining
~~~~~~~~~~~~~~~~~~~~

P1 compares the pass's line with every live tracker. A live tracker on the same
line without a successor is the chain tail. The pass then chains behind it (act
CHAIN), the predecessor records the successor, and on its own completion wakes
it to re-enter as WAKE. A tracker frees and wakes its successor only after its
last SF write has passed P4, and the successor's P0 is held by the same-set
interlock until that write has reached the macro. If the predecessor frees
between the pass's P1 and P3, its hazard bit is cleared and the pass executes on
the set it read, which already holds the predecessor's final entry. If the
predecessor frees after P3 has decided CHAIN, the pass is woken in its P4 cycle
and re-enters as WAKE.

A woken successor keeps its predecessor's way pin until its own pass has
decided, so the line cannot be evicted between the wake and the re-entry. A
tracker keeps its pin through its free cycle, and the successor takes it over at
the end of that cycle, whether it was already chained or is chained at P4 in
that cycle. The P2 pin mask counts a freeing tracker's pin while it has a
successor, because a pass whose P2 falls in the free cycle would otherwise see
the way unpinned. A pin is dropped in the cycle after the free cycle, so a
successor chained later finds none to take.

A chained successor keeps a copy of its predecessor's pin, which is loaded when it
chains and follows every later P4 decision for the predecessor. A tracker frees
only after a P4 decision of its own that came after any wake, so the copy equals
the pin it frees with, and no tracker has to select the pin of another. The copy is
not shown while the successor waits.

Only new passes look for a chain tail. A re-entry (WAKE or REPLAY) is already
the oldest transaction on its line, and every other live tracker on the line is
chained behind it, so chaining it again would make it wait for its own
successor. Its P1 compare supplies way pins only.

A pass that decides REPLAY waits for a tracker of its set or an eviction
tracker to free. A qualifying free that happens after its P3 decision and
before its P4 registers the waiter releases it at once, because that free
would otherwise be missed.

Tracker requests
~~~~~~~~~~~~~~~~

Every tracker asks for the shared resources on its own: P0 re-entry, the
RSP_OUT queue, the atomic ALU, CompData, I/O write completion and the snoop
unit. Each of these has a registered round-robin issue stage. The winner over
all trackers is registered and offered in the next cycle, and the offer is
replaced every cycle whether it is taken or not, so a receiver that cannot take
one tracker does not hold up the others. The offered tracker is left out of the
next choice and is kept only when no other tracker asks, which is the order a
plain round robin would give. The receiver's ready only forms the grant back to
the tracker and never reaches the arbiter, because the arbiter over 64 trackers
and the offer select do not fit in one cycle behind the P0 set compare or the
snoop unit's age bits. Deferred memory reads, memory writes and data buffer
requests are chosen by a plain round robin in the cycle they are taken.

Snoops decided at P4 go to the SNP ports in the P4 cycle. A deferred snoop (a
victim or request that waited for a data buffer) is offered from the trackers'
issue register, taken by the snoop unit only in a cycle without a P4 snoop, and
then stored and issued as described under the snoop unit below. The P4 snoop
goes straight out only in a cycle when the agent's port holds no stored snoop
and has a credit, and otherwise is stored like a deferred one. A forwarding
SnpUnique goes straight out only when every target of its request does. Stored
snoops to one agent leave in the order in which they were stored. No other
order between snoops to one agent is kept, because two live snoops are never
for the same line.

Second request from one agent
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The P1 compare also finds a new pass whose agent still has an earlier request to
the line outstanding. The same-set interlock keeps two passes of one line out of
P1 to P4 together, so by then the earlier request either holds a tracker or has
completed in the pipeline. An Evict completed in the pipeline stays outstanding
until RSP_OUT has sent its Comp, so the hazard unit keeps the line of every such
Comp in a queue per agent, as deep as the agent's REQ credits, and compares the
pass with its own agent's queue. Every tracker reports whether its request is
still outstanding for its agent. This holds from allocation, through chaining,
parking and replay, until its last Comp or CompDBIDResp has been queued for RSP_OUT and, for
reads, CleanUnique and MakeUnique, its CompAck has been taken. An atomic stops
counting once its CompData is queued for DAT_OUT, although its tracker
still writes the line, and a later request to the line is then chained behind it.
Eviction trackers and requests of the I/O port never count.

A request may legally follow its CompAck closely, and that CompAck can still be
in the RSP_IN buffer when the request reaches P1. The RSP_IN unit counts the
CompAcks buffered for each agent, and a tracker that waits for a CompAck is not
counted while its agent has one buffered. This includes a tracker that still
waits for its data or snoop responses, because the trackers do not follow
forwarded data, which can reach the requester before the owner's response
reaches the home.

The match is registered at P2 and again for P3, so P3 only selects on a flop.
The pass then decides REFUSE, which is held quiet like CHAIN: the set is not
written, nothing is snooped or read, and neither a victim tracker nor a data
buffer is taken. At P4 a tracker taken at P0 moves to EXEC only to send Comp with
``err``, and frees once it has been sent. It reports a successor, so no later
pass chains behind it. A tracker-less Evict receives its Comp with ``err`` on the
Evict path and leaves its slot as a completed Evict does. The pipeline reports
the refusal to the ingress, which counts and logs it with its REQ errors.

The cases that go undetected are listed in the interface specification, section
Errors.

Same-set interlock
~~~~~~~~~~~~~~~~~~

No pass enters P0 while an older pass to the same set is in P0 to P4 or its
write is still in the bank write buffer. Together with the single SF write at
P4, this ensures that no pass reads a set before every older decision on it is
written. It is the only pipeline stall besides a full write buffer.

SF banks and write buffer
~~~~~~~~~~~~~~~~~~~~~~~~~

Each bank is one port wide. A pass reads at P0 and posts its write at P4 into
the bank's write buffer, which drains in a cycle when the bank is not read.
Reads have priority, so a sequential stream never stalls on its own writes. A
full buffer stalls P0 for that bank. The large build has four banks and
sustains one pass per cycle. The small build's single bank sustains one pass
every two cycles under a continuous write load.

The stall flag of each bank is formed from the pipeline registers and also goes
to the ingress (``sf_bank_busy_o``), which orders requests around it as the
interface specification describes. Without this, a stream whose Evicts all fall
in one bank kept a request for that bank in the offer register, and P0 idled with
the other banks while the bank drained. Leaving the stalled banks out of every
choice, rather than only while the offer waits, also keeps a request that would
be refused in the next cycle out of the offer register. The bank of each slot is
two address bits of its register, and the mask joins the idle term of the slot,
ahead of the admission compare. An offer whose bank is stalled ranks below any
choice. A bank that a slot of a promoted class waits for is claimed in a
register, and while the claim stands the slots of classes that are not promoted
leave the choice for that bank as well. The claim is a cycle late, which only
delays the drain.

The rounds of each class are kept as one flag per slot and class, set when the
slot's request of that class enters P0. A slot whose flag is set leaves the
choice of that class until the round ends. The end is decided twice. For the
choice it is taken from registers alone, as a class with no waiting request whose
flag is clear, so the admission compare stays off the slot masks. For clearing the
flags it also counts a slot only while its request is admitted, and the clear
takes effect a cycle later, so a round never ends while an admitted request of
the class is still to enter.

Eviction
~~~~~~~~

A read-type miss on a full set chooses a victim at P3. Ways pinned by a live
tracker are skipped, pointer-mode ways are preferred, and the tree pseudo-LRU
picks the least recently used eligible way. The request takes the way at once
and an eviction tracker, taken from any free tracker, takes the victim's line
and holders. It needs a data buffer first if the victim is U or O. If every way
is pinned or no tracker is free for the eviction, the pass replays when a
tracker of that set or any eviction tracker frees.

Tracker admission
~~~~~~~~~~~~~~~~~

A request may take a tracker only if the free trackers after taking it are at
least ``max(0, EvictReserve - live evictions)`` plus the shortfall of every class
that has a request waiting and holds fewer trackers than its reservation.
Eviction trackers take any free tracker. Counting live evictions against the
reserve keeps the reserve from idling while evictions are running.

A request that fails the rule, and an Evict that must chain and fails it, is
answered with RetryAck and leaves its slot. The ingress then owes that agent one
grant of the request's class from the cycle its RetryAck leaves on RSP_OUT, so a
CreditGrant never overtakes the RetryAck it answers, although the two wait in
separate queues. Grants are chosen by the same class order as
requests, round robin over agents within a class, and at most one RetryAck and
one CreditGrant leave the ingress per cycle. An agent takes its place in the
round robin of a class in the cycle after its RetryAck is chosen, which is no
later than the RetryAck leaves. While the agent whose turn it is has no grant
owed yet, because its RetryAck is still queued, or no room in its CreditGrant
queue, the class is not granted to another agent. Passing the turn on let the
agents behind it take more than ``NumAgents`` - 1 grants of the class while it
was owed one. An agent whose RSP_OUT traffic has not moved for 32 cycles (no
room in its CreditGrant queue, or a RetryAck chosen and not sent) is not sinking
it, so it leaves the round robin of every class until its traffic moves again,
and an agent that holds its RSP_OUT credit cannot stop the grants of other
agents. Requests and grants keep separate
ages, because an Evict or a new request of a class entering the pipeline says
nothing about how long that class has owed a grant. Promoted classes take turns
through a pointer that moves past each promoted class served, so a low aging
threshold on one class cannot hold off another promoted class.

I/O line operations are never retried, so under saturation they would hold no
grant while every freed tracker went to an owed CreditGrant, and the I/O port
would wait indefinitely. The grant choice of each class therefore also serves
the I/O port. It asks for a grant while an I/O request of that class waits in an
idle slot, the class was refused a tracker in the previous cycle, and no I/O
grant of that class is outstanding. It goes ahead of the agents unless it took
the previous grant of that class, which gives it at most every other grant under
contention. Its grant reserves a tracker exactly as a CreditGrant does, but it
sets a flag per class in the ingress instead of going to RSP_OUT, and the agent
round robin does not move. While the flag is set, a waiting I/O slot of that
class is admitted as a granted request. The flag is hidden while an I/O request
of that class sits in the offer register, so that two I/O requests never use one
grant. An I/O request that was offered without the grant, because the grant was
issued in the same cycle as the offer, returns the reservation when it enters
P0. The refusal is taken from a register and the request is built from registers
only, so the admission cone is unchanged. Without the refusal term the I/O port
took grants it did not need, each holding a tracker and a grant cycle, and the
backpressured I/O test in the small build completed fewer bursts.

The I/O port takes its grants early, backed by draining trackers, and holds one
in every class it waits in. If these grants counted toward the trackers of their
classes, a class below its reservation would stop being short as soon as its
I/O request held a grant, and the first freed tracker would go to the highest
class holding one. An I/O grant is therefore left out of the shortfall, and
while another class is short, a granted I/O request is admitted only if it also
passes the rule for a new request. The shortfall flags are registered with the
margins, so this adds one multiplexer to the admission of the I/O slots. Agent
grants still count, because a granted agent request is resent only after its
CreditGrant and would otherwise lose the tracker that was held for it.

That rule left a wait without a bound. While two classes are short and every free
tracker beyond the eviction reserve backs a grant, each short class needs a free
tracker beyond the shortfall of the other, but a granted request needs only one
outside the eviction reserve, so every tracker that frees can go to a granted
resend while the I/O requests of both classes wait. The short classes are
therefore served in turn, as the specification states. ``nhn_ingress_grant``
registers, with the margins, a flag per class that is short and can use a tracker
at once, and the shortfall of class 0. The spare trackers are the registered
margin of class 0 less that shortfall, compared with zero in the next cycle, so
no further sum of the shortfalls loads the margin cycle. In the same cycle a
pointer chooses the class with the turn from these flags and from the classes
that have a granted request idle in a slot, and the choice is registered as one
bit per class.
The margins themselves are formed as before. In the decision, the short class
with the turn compares the margin of a granted request in place of its own, which
is a select between two registers on the margin side of the compare, away from
the need. Granted requests of the other classes are taken out of the offer choice
for as long as a class has the turn, through the idle term of their slots, which
is formed from registers. The granted margin counts no held grant, so in a cycle
in which a granted offer in the register lowers the held grants, the need is one
short for the class with the turn, and its slots are taken out of the choice in
the same way for that cycle. The turn follows the counts by up to three cycles,
which the specification allows.

Because a class with the turn is granted whatever grants the other classes hold,
the grants held could outnumber the trackers. ``nhn_ingress_grant`` therefore
registers a room flag from the count of grants held and issues no agent or I/O
grant while it is clear. ``a_grant_reserve_held`` checks the bound, together
with ``a_grant_held_step`` (the count grows by at most one per cycle).
The flag gates the agent and I/O grant requests of each class ahead of the
margin compare, because the path from ``req_flit_i`` to the grant counts is the
longest of the large build. A short class that takes part in the turn only for
its owed grants stops taking part while the flag is clear. Otherwise it could
keep the turn with no grant to issue, while the granted requests of the other
classes, whose entry is what lowers the grants held, waited behind it.

RetryAcks take turns over the slots. With a fixed order, agents on low slots
that were refused and sent again at once kept the RetryAck from the others,
whose grants then stayed unused and held trackers, and the large build's
streaming rate over four classes fell to half. Each agent has a two-entry
RetryAck queue and a two-entry CreditGrant queue in ``nhn_rsp_out``. Both are
written from a register a cycle after the ingress decides, and the room reported
to the ingress counts that write, so the ingress sends only while the queue has
room. The two registers are placed to keep the longest paths of the ingress
inside one cycle:

.. list-table::
   :header-rows: 1

   * - Register
     - Unit
     - Holds
   * - ``fire_q``, ``gnt_q``, ``slot_q``
     - ``nhn_ingress_retry``
     - The RetryAck choice. The flit is read from the chosen slot in the next
       cycle and pushed into the queue as it arrives. The slot was freed by the
       choice, but a new request written into it lands no earlier than the end
       of that cycle.
   * - ``grant_push_q``, ``grant_flit_q``
     - ``nhn_rsp_out``
     - The CreditGrant, with its agent already decoded to one bit per queue, so
       the room of each queue is a function of two registers and feeds the grant
       and offer choice directly.

The round-robin arbiters form the grant from prefix ORs of the requests, with
no subtraction, and the offer register is loaded through the one-hot grant of
the chosen class rather than a decoded slot index. The mask of a class moves to
the slots above the offer in the cycle after the offer loads, from the offer
register, so neither P0 ready nor the choice reaches the masks. In that cycle
the offered slot is already out of the choice, and the order differs from a
plain round robin only when a slot of the class becomes ready in that cycle
between the class's previous offer and this one, which then goes ahead of the
slots above the offer. The mask moves when the offer loads rather than when it
enters P0, because an offer that P0 refuses is replaced by the next choice of
the same rank, and with the mask held two such offers could take turns while a
third request of their class waited.

A CreditGrant sent in a cycle changes which admission rule a waiting request of
each class meets in that cycle, and the grant is decided late, after the grant
round robin of every class. The offer is therefore chosen twice side by side,
once with the rule that holds without a grant and once with the rule that holds
with one, each through its own copy of the class arbiters' grant logic over one
shared mask per class. The grant then selects the offer class, the one-hot slot
choice and the next mask at the registers. Each agent and class also keeps a
registered flag of a nonzero owed-grant count, so the grant round robin reads no
zero test of the count, and the grant reservation counts are formed from every
other term before the grant and a completed granted Evict move them by one. Every
output is the same, cycle for cycle, as with a single offer choice made after
the grant.

An issued grant holds a tracker until its granted request takes one. The rule
counts these held grants as taken trackers. A grant may also be backed by a
draining tracker, which has its memory read issued and waits only for the data
return and CompAck. Backing grants with free trackers alone kept each tracker
idle for the whole resend and kept the large build's streaming rate below its
target. A new request takes a free tracker only beyond the grants that draining
trackers do not cover. A granted request needs only a free tracker outside the
eviction reserve, and it waits in its slot until one is free. A granted Evict
enters the pipeline at once, because it may complete without a tracker. Once it
has bounced, it waits in its slot in the same way, so it does not pass the
pipeline again while only the reserve is free.

A grant is issued only while the margin of its class stays at zero or above with
the grant held. If a draining tracker backs it, that leaves the free trackers
covering the eviction need and the shortfall of every other class, so a short
class with no free tracker is granted before any other. If no draining tracker
backs it, the grant needs a free tracker beyond the margin, as a new request
does. A class has demand while a request of its class waits in a slot, while
a RetryAck of its class has been chosen and not yet sent, or while it is owed a
grant. The RetryAck term closes the cycles in which a refused request has left
its slot but its grant is not yet owed.

Tracker counts
~~~~~~~~~~~~~~

``nhn_trackers`` keeps the counts that the rule reads in registers. Each is
loaded with a count of the trackers as they will be in the next cycle: the
trackers written at P1 and P4 in this cycle are added, and a draining tracker
whose read is done and whose CompAck arrives in this cycle is taken as free,
because it frees at the end of the cycle. No path runs from a tracker entry's
state to the margins of the ingress.

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - Count
     - Trackers counted
     - Lag, and the way it errs
   * - ``free_count_o``
     - Not busy
     - A tracker freed by its CompAck is counted from its first idle cycle. Any
       other free is counted a cycle later, which refuses.
   * - ``class_count_o``
     - Busy, not evicting, of the class
     - Leaves together with the free count. A tracker still counted in its
       class is also missing from the free count, so no margin of another
       class rises.
   * - ``evict_count_o``
     - Busy and evicting
     - Leaves together with the free count. The rule uses it only as the free
       trackers plus the live evictions up to the reserve, which never rises
       above the exact value.
   * - ``drain_count_o``
     - Waiting only for memory data and CompAck
     - Counted a cycle after the tracker starts to drain, which backs fewer
       grants, and no longer counted from the cycle its CompAck arrives.
   * - ``late_take_o``
     - A tracker taken at P4 in the last cycle that lowers the margins
     - Set for a chained Evict and for an eviction beyond the reserve, one
       cycle.

A simulation check in ``nhn_trackers`` compares every count register with a
count of the entries in every cycle, with a tracker that freed without its
CompAck in the last cycle counted as busy and a tracker counted as draining only
if it also drained in the last cycle.

Admission is pipelined so that neither the REQ inputs nor a tracker count
reaches the offer choice in the cycle it changes.

#. A request is written into its slot in the cycle it arrives. It can be offered
   from the next cycle, and class demand counts the slots from then on.
#. Each class's margin is computed from the registered counts and registered:
   the free trackers less the eviction need, the shortfall of the other classes
   and the held grants not backed by draining trackers. The tracker that P1
   writes in this cycle is not in the counts yet and is taken off. The margins
   are carry-save sums of the counts and of the negated registered terms, with a
   single carry chain at the end, and the clamp of the held grants that
   draining trackers do not back is a select between two such sums. In the
   shortfall, the reservation less the registered terms is formed first and
   the class count is taken off last.
#. The offer and grant choice compares the registered margins with a small
   number. It counts the tracker P0 took in the last cycle, a tracker taken at
   P4 in the last cycle (``late_take_o``) and the offer now in the register,
   and adds the growth of the held grants that draining trackers do not back.
   That growth is one function of the step in the held grants since the margins
   were taken: the grant sent in the last cycle, less the grant the offer in the
   register will use, plus one for the grant of this cycle. Three registered
   flags, which compare the held grants with the draining count, give its value
   for steps of -1 to 2. A new request needs the margin above that number, and a
   grant needs it at or above the number with its own grant counted.

A granted request that enters P0 drops its reservation a cycle later, so P0
ready reaches only single-bit registers and never the reservation counters. In
that cycle the margins take the request as a taken tracker and not also as a
held grant, and the shortfall counts it once, so the rule is the same as with
an immediate drop. Every reservation of a class is then one grant that is
issued to an agent and not yet used, held by the I/O port, carried by a request
in a slot, or used in the last cycle. A simulation check compares this count
with each reservation counter in every cycle, so a grant that is issued twice
or lost fails at once.

A tracker that frees on its CompAck reaches the offer and grant choice in the
cycle after its first idle cycle, as it did when the counts were popcounts, and
one that frees in any other way a cycle later, which only delays admission. A grant reservation that drops in the last
cycle is still counted, which is safe for the same reason. A tracker taken at P4
in the decision cycle is not seen. For an eviction within the reserve this
leaves the rule unchanged, because the free count and the live evictions both
miss it, and P0 allocates only a tracker that is free in its own cycle.

A chained Evict takes its tracker at P3 only if the free trackers plus the live
eviction trackers exceed ``EvictReserve``. An Evict in the reserve could hold
the eviction tracker that the transaction ahead of it needs for a miss on a full
set, and neither would proceed. The ingress admitted the Evict without a
tracker, so no margin was kept for it. While such an Evict is in P3, P0
therefore allocates only if the same count exceeds ``EvictReserve`` + 1, which
keeps a request entering in the same cycle from taking the pair into the
reserve.

P0 takes the lowest free tracker and P3 the highest, and both can allocate in
one cycle. While a pass is in P3, P0 admits a new request only if one more
tracker than the rule requires is free, so the two never take the same one.

P0 also holds a new allocation while the free trackers plus the live eviction
trackers do not cover the new pass's own possible eviction, every older pass in
P1 to P3 that may take a tracker, and one parked replay. Without this a stream of
new misses keeps taking the tracker that a replay waiting for an eviction tracker
was woken for, and with the SF full in the small build the same replay could park
ten times in a row. An eviction tracker taken at P4 counts as live in that cycle,
as it does in the counts of the ingress, although the eviction mask of the
trackers shows it only from the next cycle.

These counts are on the path from the P4 registers to P0 ready and on into the
offer choice of the ingress. Their adder trees therefore count the busy flags of
the tracker entries, which are registers, and not the busy view of the
pipeline, which also marks the tracker written at P1 and the one taken at P4
from the decision of this cycle. Both of those trackers are idle in the entries,
so each is taken off the tree's result as a single bit. The trees saturate at
15, above the largest claim plus the two trackers taken off.

Atomics and merges
------------------

An atomic takes a tracker and a data buffer like a write-back. Its pass sends
SnpUnique to every other holder and never reads memory at P4, because the read
data must land in the buffer and the buffer may still be owed. Once the buffer
is held and every response is in, the tracker reads memory unless a response
announced dirty data. CompDBIDResp goes out as soon as the buffer is held.

Each data buffer has a 64-bit operand, compare value and old word beside it in
``nhn_atomic``. The operand message is written there instead of into the
buffer. The old word is copied as the line enters the buffer, from snoop data or
from R, so the ALU never reads the buffer RAM and never competes with the W
channel for its read port. When line and operand are in, the tracker bids for
the ALU through the same registered round-robin issue as its other requests.
The ALU accepts one operation per cycle: the operands are read from the store
into its input registers, the 64-bit sum and the three compares are registered
in the second stage, and the third stage selects and registers the result, which
replaces the operand in the store. The tracker then sends CompData, whose engine
copies the old word when it accepts the request, and only after that queues the
memory write. The new word is put in place of the old one as the W channel
reads the buffer, so the buffer RAM keeps a single write port shared by DAT_IN
and R. The word is patched only while its buffer is held by that atomic, because
allocation clears the patch.

I/O line operations use the same paths. A partial write merges like an atomic,
with no ALU, and the W channel reads the slot beat from the I/O port in the same
cycle as the buffer beat and takes each byte from the slot where its strobe is
set. A full write has no buffer and takes the slot whole. Both carry the slot in
their write-tracking entry, which returns the memory B to the port as
``io_wdone``. A read error in a partial merge suppresses the write, and the
tracker itself reports the slot as done with an error. Snooped data of an I/O
read passes from the DAT_IN stage straight to ``io_rdata``, ahead of R data for
the port, so an I/O read never holds a data buffer.

Memory port
-----------

Every AR, AW and W output is driven from a register. The AR register is loaded
from one of the following, in priority order:

#. a pending read, chosen round robin among the pending reads that wait for no
   write;
#. a read entering in this cycle, which is a P4 read that was not loaded at P3,
   or else a deferred read from the hold register;
#. the read decided at P3, which then leaves on AR in its P4 cycle.

A read that cannot be loaded when it enters joins the pending set. A deferred
read from the trackers is taken only while no P4 read enters, and it waits one
cycle in the hold register, with its line, before it enters. The tracker AR
arbiter and the read-after-write compare therefore never fall in one cycle, and
a deferred read reaches AR two cycles after its handshake when AR is free.

Every read is compared with the write-tracking table before it can be loaded. The
table has two lookup ports, one for the P3 line and one for the hold register.
The P3 result is kept for the read's P4 cycle, where only a B in that cycle can
still change it. A read whose line has a tracked write waits for the B of the
youngest write of that line, the line's tail entry. A write whose B is taken in
the compare cycle is not waited for, because the AR leaves the register in the
next cycle at the earliest.

A write request is staged for one cycle before it takes a table entry, so the
compare with the table's tail entries and the successor link both start from
registers. The table count includes the staged write, which therefore always
finds a free entry, and the ready toward the trackers comes from that count. The
staged write counts as the youngest write of its line for every read compared
while it is staged. A read and a write of one line are never presented in the
same cycle, because only one tracker is active per line and a tracker frees in
the cycle after its write is taken. An assertion checks this on both lookup
ports.

Memory read data
----------------

Every R beat is written into a two-entry beat register before its ID is looked
up. RREADY is a flop, set for the next cycle when the register will then have
room, so it depends on no R input and on no route lookup. The requester of the
tracker named by the ID is stored with the beat as it enters, and the route of
that tracker at the head decides where the beat goes. A tracker keeps its
requester while it is busy, and it stays busy until its last beat has left:

* A beat for an agent is sent on the requester's DAT_OUT in the cycle it leaves
  the head, straight from the beat register and past the port's flit register.
  It needs a DAT_OUT credit and waits while the port sends a staged forward or
  shows a flit loaded in the previous cycle.
* A beat for a merge or an atomic is written into the data buffer. It waits while
  the DAT_IN buffer stage writes the buffer.
* A beat for an I/O read goes to the I/O port through the ``io_rdata`` register.
  It waits while snooped data takes that register.

The head blocks the beats behind it, and the register fills and drops RREADY
after two beats. The beat register takes the place of the DAT_OUT flit register
on this path, so a read beat reaches its agent in the cycle after R. The read
completion to the tracker is sent in the cycle after the last beat leaves the
head. The DAT_OUT valid comes from the stored requester, and the flit fields
taken from the route come through the route lookup from the head register, so
both reach the ports from logic rather than from flops.

Forwarded data
--------------

Forwarded data from DAT_IN is staged for one cycle in the registers of the DAT_IN
buffer stage and then takes its DAT_OUT port ahead of memory data and atomic
CompData. The forward and atomic CompData are loaded into the port's flit
register and sent in the next cycle. A port's DAT_OUT credit is taken when a flit
is loaded into its register or a memory beat is routed to it, not when the
register sends, so a flit already loaded holds its credit. The DAT_IN arbiter offers a forward only
when its port keeps a credit whatever that port sends in the choosing cycle:
two or more credits, or one credit with no staged forward to the port, no atomic
CompData for it, and no beat in the R beat register. The choice thus does not
wait for the R routing.

Snoop unit
----------

The snoop unit keeps one payload per tracker, written when the tracker's snoop
request is taken: the opcode, the line, the forwarding agent and transaction,
and a forward bit per agent. The state of every snoop is held in two matrices of
trackers by agents. A pending bit marks a target whose snoop has not yet been
handed to its port, and an owed bit marks a target whose response is still due.
The owed bits of a tracker are also its busy flag, so the payload needs no reset.

Stored snoops leave oldest first. For every pair of trackers one bit records
which of the two took its snoop request first, and a tracker that takes a
request becomes younger than all the others. Each cycle the oldest tracker with
a pending bit for a free port is picked. A port is free when it holds no snoop
or sends the one it holds in this cycle. The payload of the picked tracker is
read once and loaded into the holding register of every free port it waits for,
and those pending bits clear. Each port keeps its one held snoop until it has an
SNP credit, so the SNP flit leaves from a register. A stored multicast therefore
leaves to all its free ports in the same cycle, and stored snoops of different
trackers leave at one tracker per cycle in total, which is the rate at which the
unit takes requests. The latency of a filter hit does not depend on this path,
because its snoop leaves from P4.

Every tracker that waits for a free port is a candidate, so the oldest one
waiting for a port is also the oldest candidate whenever that port is free, and
stored snoops reach each port in the order they were stored. A waiting snoop is
therefore passed only by snoops stored before it, at most one per tracker. A
round robin over the trackers would not give this, because a pick for another
port can move it past a waiting tracker, and lower trackers that keep storing
snoops for the same agent then reach the port first every time it frees.

The pick works from registered requests, because the free flags, the reduction
of the pending bits and the age compare over every tracker do not fit in one
cycle together. Each cycle a request bit per tracker is registered from its
pending bits and the free flags. The tracker picked in that cycle keeps only the
requests of ports that were not free when its own request was registered,
because its other free ports are loaded now. A stored snoop is therefore loaded
into its port at the earliest two cycles after its request is taken. A port that
frees in the cycle of a pick was not among the requests behind that pick and is
left to the next one. Otherwise a younger snoop picked for another port could
take it ahead of an older snoop that waits for it. A picked tracker whose port
was loaded by the pick of the cycle before loads nothing and becomes a candidate
again when the port frees.

A forwarding SnpUnique makes its owner send CompData E or M, so it must not
leave ahead of another snoop of its transaction. At P4 its straight path is
taken only when every target's port is ready for a straight snoop, which is
known from port registers. A stored forwarding SnpUnique is loaded like any
other but is gated in its port register. While it is gated, no stored or
straight snoop passes it and its port is not free. Each cycle a tracker is
ready when none of its pending bits is set and every port register that holds
one of its snoops has a credit. The gated snoops of a ready tracker are released
and leave in the next cycle. Its other held snoops have left by then, because a
held snoop that is not gated leaves in the cycle it has a credit. When every
target may own the line (the owner is not known), all of them are gated and
leave together. The oldest tracker with stored snoops is never behind a gated
snoop of a younger one, because stored snoops reach each port oldest first, so
gated snoops cannot wait on each other.

The unit also keeps a registered flag per tracker that is set while the tracker
has a snoop that has not left on SNP. It is set from the cycle after a snoop
request is taken with a target stored and clears in the second cycle after the
last snoop leaves. A ReadUnique, or a CleanUnique that is not exactly listed, of
an S line has no owner to forward, so its memory data grants E and is read from
the tracker as a deferred read. The tracker holds the read in a work bit and
asks for it only in the cycle after it sees its flag clear, so the CompData
cannot leave before an invalidation that is still stored, and the tracker AR
arbiter still starts from tracker registers. Such a request needs no data
buffer, so its snoop request is always made at P4. This matters because the
flag does not cover a deferred snoop that still waits in the trackers or their
issue register. When every SnpUnique goes out from P4, the deferred read reaches
AR 4 cycles later than a P4 read would.

Responses arrive on the four RSP_IN lanes, and lane k carries only the agents
whose index is k modulo 4. Each lane decodes its tracker index once and looks up
the pending and owed bits of its own agents only. A response is accepted when
it is owed, not pending and not waiting in its agent's port register, and its
owed bit then clears through the decoded tracker and agent. Any other response
is a protocol error. It is ``ERR_IDLE_TRK`` when the tracker holds no transaction
and ``ERR_NOT_SNOOPED`` otherwise, even if the tracker's transaction sent no snoop.
The line of the report is read in the following cycle from the trackers' current
lines, by the registered tracker index. A tracker that frees in the cycle of the
response is not written again before then.

.. list-table:: Snoop unit storage and selection
   :header-rows: 1

   * - Structure
     - Large
     - Small
   * - Payload store (trackers x bits)
     - 64 x 69
     - 16 x 55
   * - Pending and owed matrices
     - 2 x 64 x 16
     - 2 x 16 x 4
   * - Port registers (held flit, valid, gate, release, free flag, credit count)
     - 16 x 68
     - 4 x 64
   * - Flags of trackers with a snoop not yet sent
     - 64
     - 16
   * - Age bits, one per pair of trackers
     - 2,016
     - 120
   * - Registered pick requests
     - 64
     - 16
   * - Payload reads over all trackers
     - 1 (53 bits and a forward bit per agent)
     - 1 (51 bits and a forward bit per agent)
   * - Lookup per response lane (trackers x agents)
     - 64 x 4
     - 16 x 1

No structure is repeated per agent over the payload of every tracker. Beyond the
storage, the logic that grows with trackers times agents is a few gates per bit
of the two matrices (the pick requests, the load and forward selection, and the
response update) and a decode of each port's held tracker for the flags and the
release. The age bits and the oldest-first compare grow with the square
of the trackers, at a few gates per pair.

Snoop filter storage
--------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Large
     - Small
   * - Line address bits
     - 38
     - 38
   * - Set index bits
     - 13
     - 11
   * - Tag bits
     - 25
     - 27
   * - State bits
     - 2
     - 2
   * - Sharer bits
     - 9
     - 4
   * - Entry bits
     - 36
     - 33
   * - Macro word (entry, one pseudo-LRU node, spare)
     - 39
     - 39
   * - Macros (2048 x 39, one port)
     - 64 (16 ways x 4 banks)
     - 8
   * - Tracked lines
     - 131072
     - 16384
   * - Bits per tracked line
     - 64 x 2048 x 39 / 131072 = 39.0
     - 8 x 2048 x 39 / 16384 = 39.0

Each way's word holds one node of the set's pseudo-LRU tree (15 nodes for 16
ways, 7 for 8), so every SF change is a read-modify-write of the whole set.
Both builds stay below the limit of 40 bits per line. The cached capacity they
track is 16 x 512 KiB = 8 MiB and 4 x 256 KiB = 1 MiB, exactly one entry per
cached line.

Control unit
------------

``nhn_regs`` decodes an APB transfer in its setup cycle and answers from registers
in the access cycle, so PREADY, PRDATA and PSLVERR leave the block from flops. Every
unit that checks flits reports its first error of a cycle with ``err_valid_o`` and
``err_o`` and the number it found with ``err_num_o``. ``nhn_err_log`` registers the
first report by unit order and the sum, and updates the log, the saturating count
and the pending interrupt in the next cycle, which keeps the six-input sum and the
16-bit count in separate cycles.

``nhn_connect`` keeps one link state per agent and one set counter for the sweep
passes. A link leaves ``UP`` when its ``CONNECT_CTRL`` bit clears, which closes the
agent's requests without a grant in the ingress. It waits in ``REFUSE`` until the
registered activity of the agent is clear (no tracker whose source is the agent, no REQ
slot or grant in the ingress, no snoop response owed, no RSP_OUT message queued). It
then joins the sweep in ``SWEEP``, noting the set before the counter's next one as its
last, and is removed by every pass from then on. Passes run while any agent sweeps,
so an agent that joins late shares them and leaves after one full turn of the counter.
After its last pass the agent leaves the snoop target mask (``MASK``), and in the next
cycle (``SNAP``) the trackers live then are added to a shared copy. In ``DRAIN`` it
waits until that copy has freed, it owes no snoop response and no RSP_OUT message is
queued for it. The copy covers data that an agent sends after its snoop response, and
the queue check an error completion for a request sent during the sweep. Its ports
then close (``DOWN``), which clears every credit counter for it. An agent stays in the
removal mask until then, because its last pass reads the mask at P3, three cycles after
it left P0. The pair-vector rule uses the agents being removed and those already
disconnected, both read live, so an agent that connects during a sweep keeps its pair
bits from then on.

I/O port
--------

The I/O port turns AXI bursts into line operations and keeps the data of each
line in a line slot on the port side, so nothing in the home waits for the DMA
master. It has four parts.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Function
   * - ``nhn_io_rd``
     - AR checks, a 16-entry burst queue and the read splitter, which offers one
       line run per cycle
   * - ``nhn_io_wr``
     - AW checks, 16 write tags with their per-ID age masks, W intake into write
       slots, the queue of complete write lines and B selection
   * - ``nhn_io_slots``
     - Slot state, line storage with byte enables, slot reservation, the
       same-line compare and the registered write-data port toward the home
   * - ``nhn_io_r``
     - R selection by per-ID age mask and beat generation for narrow, unaligned
       and wrapping bursts

A burst is checked when its address is accepted. A burst that is not served
keeps only its beat count and travels through the same queues, so its SLVERR
answer takes its place in the order of its ID without a separate path. The
splitter works from the burst's current line offset, its size and the
remaining beat count. The beats left in the line are the line size less the
size-aligned offset, shifted right by the size, so no divide is needed. A wrap
container of at most one line is handled inside the line by masking the
offset, and a larger one by wrapping the low line-address bits.

Slots are allocated from one pool of ``NumIoSlots``. A read takes the lowest
free slot at issue and a write the highest free slot with its first W beat, so
both can allocate in one cycle. Each direction keeps free slots for the other:
while the other has work, as many as it lacks of half the pool and at least
one, and otherwise one while it holds none. A direction that holds no slot may
take any free slot. Without the half share, reads waiting on a slow R channel
would hold every slot but one and leave writes a single slot against the
memory latency. The data store is 512 bits per slot held in flops (4,096
bits in the large build, at the limit where a RAM macro would be needed), with
64 byte enables per slot for writes. W beats and home read data never write the
same slot, so the store has two independent write ports.

Order uses age masks rather than queues. A read line records, when it takes its
slot, the other read slots of its ID. It may start on R once all of them have
left. A write tag records the older write tags of its ID at AW, and its B is
chosen once its W beats are in, every line has its write-done, and no older tag
of the ID is waiting. Both masks are cleared column-wise as entries leave, and
the oldest eligible entry of every ID is always free to go, so neither
direction can block the other.

Line operations are issued at most one per cycle, alternating between reads and
writes when both are ready. The issue checks a credit, and compares the line
with the line of every slot whose operation is still at the home. A held
operation stalls its own direction only. The request is registered toward the
ingress, and the slot index is its ``txn_id``.

.. list-table:: I/O port rates
   :header-rows: 1
   :widths: 30 50 20

   * - Figure
     - Arithmetic
     - Result
   * - AXI data
     - 16 bytes per beat, one beat per cycle on R and on W
     - 0.25 lines per cycle each way
   * - Home read data
     - 2 beats of ``io_rdata`` per line
     - 0.5 lines per cycle
   * - Read slots, 120-cycle memory
     - a read slot is held for about 130 cycles from issue to its last R beat,
       with at most ``NumIoSlots`` - 1 slots in use by reads
     - 0.054 (large), 0.023 (small) lines per cycle

The slot count, not the port logic, bounds the bandwidth against the 120-cycle
memory. The unit testbench measures the issue rate with a home model that
answers without delay.

Budgets
-------

The rates assume a fixed 120-cycle memory latency and count a tracker from
allocation to free.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Figure
     - Arithmetic
     - Result
   * - Miss latency
     - acceptance to AR or snoop issue
     - 6 cycles (limit 6)
   * - Tracker time per streaming miss
     - 5 to AR, 120 memory, 1 second beat, 1 R beat register, 3 CompAck round trip, 1 free
     - 131 cycles
   * - Eviction tracker time
     - SnpCleanInvalid out, clean response in, free
     - 7 cycles
   * - Large, caches filling
     - 64 trackers less a reserve of 4, 60 / 131
     - 0.458 lines per cycle (target 0.45)
   * - Large, SF full
     - 0.458 x 7 = 3.2 live evictions, so requests may hold 64 - 3.2 - 0.8 = 60
     - 0.458
   * - Small, caches filling
     - 16 less a reserve of 1, 15 / 131
     - 0.115 (target 0.11)
   * - Small, SF full
     - 0.115 x 7 = 0.8 live evictions, requests hold 16 - 0.8 - 0.2 = 15
     - 0.115
   * - Pipeline passes, SF full
     - miss plus the agent's Evict, 2 x rate
     - 0.92 of 1 (large), 0.23 of 0.5 (small)
   * - Data buffers, SF full
     - one per eviction of a U victim, rate x 7
     - 3.2 of 16 (large), 0.8 of 6 (small)
   * - Write tracking
     - 0.5 lines per cycle x 122 cycles from AW to B
     - 61 of 64 (large)
   * - Write tracking, small
     - 16 entries / 122 cycles
     - 0.13 lines per cycle

The large build's margin over its target is 1.8 percent, so every extra cycle on
the miss path and every idle cycle of a tracker between free and reuse counts.
The AXI data bus limits both builds to 0.5 lines per cycle. Class reservations
bind only while a class has a request waiting and holds fewer trackers than its
reservation, so streams in any mix of classes reach these rates.

Logic area
----------

The SF macros take 217,380 um^2 in the large build and 27,096 um^2 in the small
build. The standard-cell logic beside them is shown per unit below, from ``make
synth`` of the large build before the area changes described in this document
(821,511 cells, 97,285 um^2 in all). Flops are a small share of the largest units,
so most of their cells are selection and comparison logic.

.. list-table::
   :header-rows: 1
   :widths: 16 11 11 9 53

   * - Unit
     - Cells
     - Area (um^2)
     - Flops
     - What the logic is
   * - trackers
     - 216,095
     - 21,760
     - 16%
     - 64 entries with their request, way, snoop and buffer state. Each entry
       selected its predecessor's free and pin state from all 64 entries, and each
       completion channel selects a payload over all 64 entries.
   * - snoop unit
     - 193,978
     - 20,935
     - 16%
     - Each of the 16 SNP ports kept a round robin and a payload select over the
       stored snoops of all 64 trackers, and every response lane compared against
       every agent's owed bits.
   * - data path
     - 166,419
     - 22,624
     - 44%
     - 16 DAT_IN buffers of two 256-bit flits in flops (93,728 cells, half of them
       flops), the DAT_OUT flit registers and the routing of memory, forwarded and
       atomic data.
   * - I/O port
     - 69,881
     - 8,686
     - 39%
     - Line slots with data and byte masks in flops, and the burst queues.
   * - request pipeline
     - 58,729
     - 8,131
     - 38%
     - Stage registers, the hazard compare against every tracker, the SF decision
       and the bank write buffers.
   * - memory port
     - 52,064
     - 6,701
     - 29%
     - The 64-entry write-tracking table with its line compares and the AR and AW
       registers.
   * - ingress
     - 34,194
     - 4,493
     - 35%
     - Request slots, class arbiters and the grant bookkeeping.
   * - RSP_OUT, RSP_IN, control
     - 29,905
     - 4,158
     - 46%
     - Response queues per agent, the RSP_IN buffers and the registers.

The two structures that grew with trackers times agents or trackers times trackers
were replaced. Stored snoops now leave through one pick over the trackers
(described under the snoop unit), which takes the snoop unit from about 200,000 to
about 45,000 cells in a generic Yosys mapping of the large build. A chained tracker
now keeps its own copy of its predecessor's way pin, which removes the 64-way pin
select from every entry and takes the trackers from about 167,000 to about 136,000
cells in the same mapping. These generic figures compare structures only; the
synthesized figures are in the README, each naming ``make synth``. The DAT_IN
buffers are sized by the credits an agent holds, and the memory port's table by
the write-back rate, so neither was reduced.

Verification structure
----------------------

Two Murphi models check the protocol and the pipeline (see the model results).
SymbiYosys proves inclusion, at most one active tracker per line, and
completion and grant within a stated bound on the formal build. The top-level
testbench connects behavioral MOESI agents, a reordering AXI memory, a DMA
master and an APB driver, and checks every response against the
transaction-level reference model.
