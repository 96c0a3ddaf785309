Nenagh-HN interface specification
=================================

Nenagh-HN is the home node of a coherent cluster. It keeps an inclusive snoop
filter (SF) of the lines held in the agents' private caches, orders every request
to a line, snoops the agents that may hold it, moves data between agents, memory
and the I/O-coherent port, and executes far atomics. This document specifies
what is seen at the ports and registers. Where two requests can meet on one
line or one resource, it gives the outcome or states that the order is free.

Builds
------

A build is selected by its file list (``rtl/nhn_large.f``, ``rtl/nhn_small.f``,
``rtl/nhn_formal.f``), which includes that build's ``nhn_cfg_pkg``. The formal
build exists for the proofs only.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large
     - Small
     - Formal
   * - ``BuildId``
     - 1
     - 2
     - 3
   * - Caching agents (``NumAgents``)
     - 16
     - 4
     - 2
   * - SF sets x ways
     - 8192 x 16
     - 2048 x 8
     - 1 x 2
   * - SF banks
     - 4
     - 1
     - 1
   * - Sharer field
     - 9 bits, two 4-bit pointers or 8-bit pair vector
     - 4-bit exact vector
     - 2-bit exact vector
   * - Trackers (``NumTrackers``)
     - 64
     - 16
     - 4
   * - Eviction reserve (``EvictReserve``)
     - 4
     - 1
     - 1
   * - Default class reservation
     - 1
     - 1
     - 0
   * - Data line buffers
     - 16
     - 6
     - 2
   * - Memory write-tracking entries
     - 64
     - 16
     - 2
   * - I/O line slots
     - 8
     - 4
     - 2
   * - Home REQ buffer slots per agent (``ReqCredits``)
     - 2
     - 2
     - 2
   * - Home REQ buffer slots for the I/O port (``IoReqCredits``)
     - 4
     - 4
     - 4
   * - Home RSP_IN buffer slots per agent (``RspInCredits``)
     - 4
     - 4
     - 4
   * - Home DAT_IN buffer slots per agent (``DatInCredits``)
     - 4
     - 4
     - 4

Addresses are 44 bits and lines are 64 bytes, so a line address is 38 bits. The
low ``log2(sets)`` bits of the line address select the SF set and the low
``log2(banks)`` bits of the set select the bank.

Clock and reset
---------------

The block has one clock (``clk_i``, 450 MHz) and one active-low reset
(``rst_ni``), which is asserted asynchronously and released synchronously to
``clk_i``. Every output is inactive while ``rst_ni`` is low and no port accepts a
transfer: the home returns no credit, holds every AXI ready low, and drives no
valid. After reset is released the home writes every SF set to invalid, which
takes 2048 cycles in every build, and it returns no credit before this walk ends.
Counting the first cycle with ``rst_ni`` high as cycle 0, ``HOME_STATUS[0]`` reads
1 in a transfer whose setup cycle is cycle 2048 or later, and the first credit
pulse on REQ, RSP_IN and DAT_IN of every connected agent appears in cycle 2049.
The home then returns one credit per cycle until every buffer slot has been
offered. The AXI manager issues nothing until a request needs it, and the APB
port answers from the first cycle after reset.

An agent must start every credit counter of its own at zero after the home's
reset and must return its SNP, RSP_OUT and DAT_OUT credits one per cycle once it
is itself out of reset. It returns no credit while the home's ``rst_ni`` is low,
because the home would lose that credit and a later snoop to the agent would
wait for it forever. A request sent in the first cycle in which the agent holds a
credit is accepted.

Ports
-----

.. list-table:: Top-level ports (``nhn_top``)
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``req_valid_i``, ``req_flit_i``, ``req_credit_o``
     - in, in, out
     - ``NumAgents`` x (1, ``req_flit_t``, 1)
     - REQ channel of each caching agent
   * - ``snp_valid_o``, ``snp_flit_o``, ``snp_credit_i``
     - out, out, in
     - ``NumAgents`` x (1, ``snp_flit_t``, 1)
     - SNP channel
   * - ``rspi_valid_i``, ``rspi_flit_i``, ``rspi_credit_o``
     - in, in, out
     - ``NumAgents`` x (1, ``rspi_flit_t``, 1)
     - RSP_IN channel (snoop responses, CompAck)
   * - ``rspo_valid_o``, ``rspo_flit_o``, ``rspo_credit_i``
     - out, out, in
     - ``NumAgents`` x (1, ``rspo_flit_t``, 1)
     - RSP_OUT channel (Comp, CompDBIDResp, RetryAck, CreditGrant)
   * - ``dati_valid_i``, ``dati_flit_i``, ``dati_credit_o``
     - in, in, out
     - ``NumAgents`` x (1, ``dati_flit_t``, 1)
     - DAT_IN channel
   * - ``dato_valid_o``, ``dato_flit_o``, ``dato_credit_i``
     - out, out, in
     - ``NumAgents`` x (1, ``dato_flit_t``, 1)
     - DAT_OUT channel
   * - ``m_axi_*``
     - manager
     - ID 6, address 44, data 256
     - AXI4 to memory (AW, W, B, AR, R)
   * - ``s_axi_*``
     - subordinate
     - ID 4, address 44, data 128
     - AXI4 I/O-coherent port, with ``s_axi_awqos_i`` and ``s_axi_arqos_i``
   * - ``apb_*``
     - subordinate
     - address 12, data 32
     - APB registers (``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``, ``pstrb``, ``pready``, ``prdata``, ``pslverr``)
   * - ``irq_o``
     - out
     - 1
     - level interrupt

Channels
--------

Each caching agent has its own six channels. A channel carries a valid bit and a
packed flit in one direction and a credit pulse in the other. A sender may assert
valid only while it holds a credit, and every valid cycle transfers one flit and
uses one credit. The receiver returns one credit per cycle at most, each time a
buffer slot frees. The home's counters for SNP, RSP_OUT and DAT_OUT credits are
4 bits wide, so an agent may offer at most 15 slots on each of them.

An agent must sink every SNP, RSP_OUT and DAT_OUT flit without waiting for any
request of its own to make progress. The home sinks every RSP_IN and DAT_IN flit
without waiting for a new request.

Widths in the flit tables are given as large / small where they differ. Fields
are listed from the most significant end.

.. list-table:: REQ flit (``req_flit_t``, 60 bits)
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``opcode``
     - 5
     - ``req_op_e``
   * - ``addr``
     - 44
     - byte address; the line offset is ignored except by atomics
   * - ``txn_id``
     - 8
     - requester's transaction identifier, returned in every response and data flit
   * - ``qos``
     - 2
     - class, 3 highest
   * - ``granted``
     - 1
     - set when the request uses a credit grant after a RetryAck

.. list-table:: SNP flit (``snp_flit_t``, 60 / 56 bits)
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``opcode``
     - 3
     - ``snp_op_e``
   * - ``fwd``
     - 1
     - forward the data to the requester
   * - ``line``
     - 38
     - line address
   * - ``trk``
     - 6 / 4
     - tracker, echoed in the snoop response and in forwarded data
   * - ``fwd_agent``
     - 4 / 2
     - requester to forward to
   * - ``fwd_txn_id``
     - 8
     - requester's ``txn_id``

.. list-table:: RSP_IN flit (``rspi_flit_t``, 14 / 12 bits)
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``opcode``
     - 2
     - ``rspi_op_e``
   * - ``trk``
     - 6 / 4
     - tracker named by the snoop or by the completion
   * - ``kept``
     - 3
     - agent's state after the snoop (``cstate_e``)
   * - ``fwded``
     - 1
     - data was forwarded to the requester
   * - ``data_home``
     - 1
     - data was sent to the home with ``DATI_SNP_DATA``
   * - ``dirty``
     - 1
     - the agent's copy was dirty (also set when SnpMakeInvalid drops an M or O copy)

.. list-table:: RSP_OUT flit (``rspo_flit_t``, 23 / 21 bits)
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``opcode``
     - 3
     - ``rspo_op_e``
   * - ``txn_id``
     - 8
     - request's ``txn_id``
   * - ``trk``
     - 6 / 4
     - tracker, to be named in CompAck and in copy-back or operand data
   * - ``grant``
     - 3
     - state granted by Comp
   * - ``qos``
     - 2
     - class of a RetryAck or CreditGrant
   * - ``err``
     - 1
     - error completion

.. list-table:: DAT_IN flit (``dati_flit_t``, 283 / 279 bits)
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``opcode``
     - 3
     - ``dati_op_e``
   * - ``trk``
     - 6 / 4
     - tracker from the snoop or from CompDBIDResp
   * - ``fwd_agent``
     - 4 / 2
     - requester, for ``DATI_FWD_DATA``
   * - ``fwd_txn_id``
     - 8
     - requester's ``txn_id``, for ``DATI_FWD_DATA``
   * - ``grant``
     - 3
     - state the requester takes, for ``DATI_FWD_DATA``
   * - ``dirty``
     - 1
     - line is dirty (copy-back and snoop data)
   * - ``beat``
     - 1
     - beat index, 0 carries bytes 0 to 31
   * - ``last``
     - 1
     - last beat of the message
   * - ``data``
     - 256
     - beat data

.. list-table:: DAT_OUT flit (``dato_flit_t``, 277 / 275 bits)
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``opcode``
     - 1
     - ``DATO_COMP_DATA``
   * - ``txn_id``
     - 8
     - request's ``txn_id``
   * - ``trk``
     - 6 / 4
     - tracker, to be named in CompAck
   * - ``grant``
     - 3
     - state granted to the requester
   * - ``err``
     - 1
     - the data is not valid (memory read error)
   * - ``beat``, ``last``, ``data``
     - 1, 1, 256
     - as on DAT_IN

Every line message carries two beats, beat 0 first, except ``DATI_COPY_CANCEL``,
which is a single flit with ``last`` set, and ``DATI_ATOMIC_DATA``, described with
the atomics. The beats of one message may be separated by other flits on the
same channel. Forwarded data reaches the requester through the home, which
copies ``fwd_txn_id``, ``trk`` and ``grant`` into the DAT_OUT flit.

Encodings
---------

.. list-table:: Request opcodes (``req_op_e``)
   :header-rows: 1

   * - Value
     - Name
     - Value
     - Name
   * - 0
     - ``REQ_READ_SHARED``
     - 9
     - ``REQ_MAKE_INVALID``
   * - 1
     - ``REQ_READ_UNIQUE``
     - 16
     - ``REQ_ATOMIC_ADD``
   * - 2
     - ``REQ_CLEAN_UNIQUE``
     - 17
     - ``REQ_ATOMIC_SWAP``
   * - 3
     - ``REQ_MAKE_UNIQUE``
     - 18
     - ``REQ_ATOMIC_COMPARE``
   * - 4
     - ``REQ_WRITE_BACK_FULL``
     - 19
     - ``REQ_ATOMIC_SMAX``
   * - 5
     - ``REQ_WRITE_CLEAN_FULL``
     - 20
     - ``REQ_ATOMIC_SMIN``
   * - 6
     - ``REQ_EVICT``
     - 21
     - ``REQ_ATOMIC_UMAX``
   * - 7
     - ``REQ_CLEAN_SHARED``
     - 22
     - ``REQ_ATOMIC_UMIN``
   * - 8
     - ``REQ_CLEAN_INVALID``
     - 24 to 26
     - I/O line operations, never valid on an agent's REQ channel

Every other value is undefined. The remaining encodings are:

.. list-table::
   :header-rows: 1

   * - Type
     - Encoding
   * - ``snp_op_e``
     - 0 SnpShared, 1 SnpUnique, 2 SnpOnce, 3 SnpCleanShared, 4 SnpCleanInvalid, 5 SnpMakeInvalid
   * - ``cstate_e``
     - 0 I, 1 S, 2 E, 3 O, 4 M
   * - ``rspi_op_e``
     - 0 SnpResp, 1 CompAck
   * - ``rspo_op_e``
     - 0 Comp, 1 CompDBIDResp, 2 RetryAck, 3 CreditGrant
   * - ``dati_op_e``
     - 0 CopyBack, 1 CopyCancel, 2 SnpData, 3 FwdData, 4 AtomicData
   * - ``dato_op_e``
     - 0 CompData

Agent rules
-----------

The home never snoops the requester of a transaction, so the following rules
keep an agent's own copy out of the way. A request that breaks them is not
detected unless the error table says so, and the outcome for the line is then
undefined.

* An agent has at most one request outstanding per line. A request is
  outstanding from the cycle it is sent until its last completion message
  (CompData, Comp or CompDBIDResp as listed below) is received, and, for reads,
  CleanUnique and MakeUnique, until CompAck is sent. The next request to the
  line may be sent in the cycle of that CompAck.
* ReadShared and ReadUnique are sent only for a line in I. An agent in S, O or M
  gains write permission with CleanUnique or MakeUnique.
* WriteBackFull and WriteCleanFull are sent only from M or O. Evict is sent
  only from E or S, and the line is in I from that cycle.
* CleanShared is sent only while the agent holds no dirty copy of the line.
  An agent in M or O sends WriteCleanFull first.
* CleanInvalid, MakeInvalid and the atomics are sent only for a line in I.
* E and S lines may be dropped without a request. Agents should send Evict so
  that the SF stays precise.
* After MakeUnique completes the agent writes the whole line.
* On Comp or CompData for a CleanUnique, an agent that still holds the line (S
  or O) keeps its own data and goes to M if it was in O or the grant is M, and
  to E otherwise. An agent that lost the line takes the data and the granted
  state.
* An agent sends CompAck for every CompData or Comp of a ReadShared,
  ReadUnique, CleanUnique or MakeUnique, and for no other completion.
* An agent applies every snoop it has received before it uses data or a
  completion that reaches it in a later cycle.

Snoops
------

An agent answers every snoop with exactly one SnpResp that names the snoop's
``trk``, and takes the state in the table. "fwd" means a ``DATI_FWD_DATA``
message to the requester with the granted state given in brackets. "home dirty"
and "home clean" mean a ``DATI_SNP_DATA`` message with ``dirty`` set or clear.
A line the agent does not hold is answered with ``kept`` = I and no data (a
miss). SnpShared is always sent with ``fwd`` set.

.. list-table:: Agent response to snoops (state before in the header)
   :header-rows: 1

   * - Snoop
     - M
     - O
     - E
     - S
   * - SnpShared, fwd
     - fwd (S), keep O
     - fwd (S), keep O
     - fwd (S), go S
     - keep S
   * - SnpUnique, fwd
     - fwd (M), go I
     - fwd (M), go I
     - fwd (E), go I
     - go I
   * - SnpUnique
     - home dirty, go I
     - home dirty, go I
     - go I
     - go I
   * - SnpOnce
     - home dirty, keep M
     - home dirty, keep O
     - home clean, keep E
     - keep S
   * - SnpCleanShared
     - home dirty, go S
     - home dirty, go S
     - go S
     - keep S
   * - SnpCleanInvalid
     - home dirty, go I
     - home dirty, go I
     - go I
     - go I
   * - SnpMakeInvalid
     - drop, go I
     - drop, go I
     - go I
     - go I

A snoop may reach an agent that has a WriteBackFull or WriteCleanFull
outstanding for the line and has not yet received CompDBIDResp. The agent then
answers from its copy-back buffer as if it were still in the state it held when
it sent the copy-back, and that state follows the table. When CompDBIDResp
arrives, the agent sends ``DATI_COPY_CANCEL`` if the snoops left it in I, and
otherwise ``DATI_COPY_BACK`` with ``dirty`` set only if it is still in M or O.
After WriteBackFull the agent is in I. After WriteCleanFull it is in E if it was
in M, in S if it was in O, and otherwise unchanged.

Snoops to one agent pass through its SNP port, which holds at most one snoop
that waits for a credit. A snoop is issued in the cycle its flit is valid on
SNP. It goes out in the cycle its request is decided if the port holds no snoop
and has a credit. Any other snoop is stored with its tracker until the port can
take it. Stored snoops for one agent leave in the order in which they were
stored, so a stored snoop follows at most ``NumTrackers`` - 1 other stored
snoops to that agent. A snoop that goes out at once can pass a stored snoop that
has not yet reached the port.

A SnpUnique with ``fwd`` set is never issued before another snoop of its
transaction. It goes out at once only if every snoop of its transaction does.
Otherwise it waits in its agent's port until every other snoop of the
transaction has been issued or is issued in the same cycle, and the snoops
stored behind it for that agent wait with it.

SF entry
--------

.. list-table:: SF states (``sf_state_e``)
   :header-rows: 1

   * - State
     - Meaning
   * - I (0)
     - entry free
   * - S (1)
     - holders are clean and memory is current
   * - U (2)
     - one holder, in E or M
   * - O (3)
     - holders may include one dirty owner and memory may be stale

In the large build the 9-bit sharer field (``sharer_ptr_t``) has a mode bit. With
``vector`` = 0 it holds two 4-bit pointers. A single holder has ``ptr0`` equal to
``ptr1``, and in U and O the owner is ``ptr0``. In pointer mode a dirty copy, if
any exists, is always held by ``ptr0`` of a U or O entry, while ``ptr0`` of an O
entry may also be a clean holder (memory is then current). With ``vector`` = 1,
bits 7 to 0 form the pair vector, in which bit k covers agents 2k and 2k+1.
A third holder switches the entry to the pair vector. Only ReadUnique,
CleanUnique and MakeUnique, which leave one holder, switch it back. The small
build has a 4-bit exact vector and the formal build a 2-bit exact vector. In
pair-vector mode and in the exact-vector builds the owner of an O line is not
known, so owner snoops go to every listed holder. An agent is exactly listed
when a pointer names it or when its bit of an exact vector is set. A pair-vector
bit never lists an agent exactly.

The entry written when a request is executed is final. Where the result
depends on a snoop response, the entry is a superset that is safe whatever the
response.

Requests
--------

R is the requester. "Holders" excludes R in every row, because the home never
snoops the requester. A request that needs an SF entry and misses allocates one,
which can start the eviction of another line of the set (see Eviction).

.. list-table:: Home behaviour per request
   :header-rows: 1
   :widths: 14 14 22 14 18 18

   * - Request
     - SF before
     - Snoops
     - Memory
     - SF after
     - Completion
   * - ReadShared
     - I
     - none
     - read
     - U, R
     - CompData E
   * - ReadShared
     - S
     - none
     - read
     - S, R added
     - CompData S
   * - ReadShared
     - U or O, R the only holder listed
     - none
     - read
     - U, R
     - CompData E
   * - ReadShared
     - U or O, another holder listed, owner known
     - SnpShared fwd to the owner, none if the owner is R
     - read only if nothing was forwarded
     - O, R added
     - CompData S from the owner or memory
   * - ReadShared
     - O, another holder listed, owner unknown
     - SnpShared fwd to every holder
     - read only if nothing was forwarded
     - O, R added
     - CompData S from the owner or memory
   * - ReadUnique
     - I
     - none
     - read
     - U, R
     - CompData E
   * - ReadUnique
     - S
     - SnpUnique to every holder
     - read once every SnpUnique has been issued
     - U, R
     - CompData E without waiting for the responses
   * - ReadUnique
     - U or O
     - SnpUnique fwd to the owner (to every holder if the owner is unknown or is R), SnpUnique to the others
     - read after every response, only if nothing was forwarded
     - U, R
     - CompData from the owner (M or E) or from memory (E)
   * - CleanUnique
     - R exactly listed
     - SnpMakeInvalid to every holder
     - none
     - U, R
     - Comp after every response, M if a response had ``dirty`` set, else E
   * - CleanUnique
     - R not exactly listed
     - as ReadUnique
     - as ReadUnique
     - U, R
     - as ReadUnique
   * - MakeUnique
     - any
     - SnpMakeInvalid to every holder
     - none
     - U, R
     - Comp M after every response
   * - WriteBackFull
     - any
     - none
     - write if the data is dirty
     - see below
     - CompDBIDResp, then the data
   * - WriteCleanFull
     - any
     - none
     - write if the data is dirty
     - O with R as ``ptr0`` becomes S, otherwise unchanged
     - CompDBIDResp, then the data
   * - Evict
     - any
     - none
     - none
     - see below
     - Comp
   * - CleanShared
     - any
     - SnpCleanShared to every holder
     - write returned dirty data
     - O becomes S, and U becomes S when its holder is not R, otherwise unchanged
     - Comp once the write holds its write-tracking entry
   * - CleanInvalid
     - any
     - SnpCleanInvalid to every holder
     - write returned dirty data
     - I
     - Comp once the write holds its write-tracking entry
   * - MakeInvalid
     - any
     - SnpMakeInvalid to every holder
     - none
     - I
     - Comp after every response
   * - Atomic
     - any
     - SnpUnique to every holder
     - read unless dirty data returned, then write the result
     - I
     - CompDBIDResp, then CompData with the old value

WriteBackFull and Evict remove R from the entry. In pointer mode R is removed,
and if R was ``ptr0`` of a U or O entry the entry becomes S (or I when no holder
is left). With an exact vector R's bit is cleared and the entry becomes I when no
bit is left. A pair vector is left unchanged. An Evict of ``ptr0`` from an O entry
makes it S, because an agent that sends Evict holds no dirty copy.

A ReadShared to an owner that answers with a miss (a dropped E line) reads
memory, and the entry still becomes O with the owner pointer naming a clean or
absent holder. This is safe because memory is then current. Memory is also
current when a U or O entry lists R alone, because R is in I under the agent
rules and a holder that left without a copy-back held a clean copy.

A MakeInvalid discards every dirty copy it finds. When its SnpMakeInvalid drops an
M or O copy, the line takes the value that memory holds at the MakeInvalid's place
in the line's order. That value includes the memory write of every request ordered
before it, also a write that the memory port has not yet made, because the port
performs the memory writes and reads of a line in the home's order (see
Write-tracking entries under Requests that meet).

Completion
----------

ReadShared, ReadUnique, CleanUnique and MakeUnique complete when the requester
sends CompAck. The home treats the line as blocked until that CompAck and every
snoop response of the transaction are in, and only then starts the next request
to the line. The home may send CompData E or M while invalidations of clean
copies are still in flight, but never before every snoop of the transaction has
been issued (see Snoops). Memory data is therefore read only after the last
SnpUnique has been issued, and data forwarded by an owner follows from the rule
for a forwarding SnpUnique. Other agents can observe the new value only after
every such invalidation has been answered. The CompAck may arrive before the
snoop responses.

WriteBackFull and WriteCleanFull complete when their data (or cancel) has
arrived and any write holds its write-tracking entry. They have no CompAck.
Evict is completed with Comp and has no CompAck. When the line has no
transaction in progress, Evict is completed in the pipeline without a tracker.
CleanShared, CleanInvalid and MakeInvalid are completed with Comp and have no
CompAck. An atomic completes when its CompData is queued for DAT_OUT and its
memory write holds its write-tracking entry, or, after a memory read error, when
its CompData is queued for DAT_OUT. The line is released then, so the CompData can
reach the requester after a later request to the line has completed.

An atomic is answered with CompDBIDResp once the home holds a data buffer for it,
and its ``trk`` names the tracker that takes the operand. The agent then sends
one ``DATI_ATOMIC_DATA`` message of two beats with that ``trk``. Beat 0 holds
the operand in bits 63 to 0 and beat 1 holds the compare value of a
compare-swap in bits 63 to 0. Other bits are ignored, and beat 1 is ignored by
the other operations. The address must be 8-byte aligned and selects the 64-bit
word of the line (bits 5 to 3, little-endian within the line). Once every other
copy is invalidated and the line is in the buffer, the operation below is
applied to the word, the whole line is written to memory, and the old value of
the word is returned in CompData (beat 0, bits 63 to 0, ``grant`` = I). The
other bits of CompData are zero. The atomic has no CompAck, and the requester
stays in I.

.. list-table:: Atomic operations (old is the word before, new the word written)
   :header-rows: 1

   * - Request
     - New value
   * - ``REQ_ATOMIC_ADD``
     - old + operand, modulo 2\ :sup:`64`
   * - ``REQ_ATOMIC_SWAP``
     - operand
   * - ``REQ_ATOMIC_COMPARE``
     - operand if old equals the compare value, otherwise old
   * - ``REQ_ATOMIC_SMAX``, ``REQ_ATOMIC_SMIN``
     - the larger or smaller of old and operand, as two's complement numbers
   * - ``REQ_ATOMIC_UMAX``, ``REQ_ATOMIC_UMIN``
     - the larger or smaller of old and operand, as unsigned numbers

The line is written even when the word does not change. If the memory read of
the line returns an error, CompData carries ``err``, its data is zero, memory is
not written and ``ERR_MEM_READ`` is logged with the requester as the source. The
operand message must still be sent.

An atomic is ordered with the other requests to its line, from agents and from
the I/O port, in arrival order at the request pipeline like any request (see
Requests that meet). Its old value is the word as left by every request ordered
before it, and every request ordered after it sees the new value, because the
line stays blocked until the atomic completes and the memory port performs the
atomic's write before any later read or write of the line. An I/O line write
that is outstanding together with the atomic may be ordered on either side of it,
but the outcome is that of one order, and the memory writes of the two are made at
the memory port in that order. Atomics to different lines execute concurrently.

In the formal build, with agents that send every waiting message within 10 cycles in
which they hold its channel's credit and return each SNP, RSP_OUT and DAT_OUT credit in
the cycle after the flit that used it, a request that is not retried receives its last
completion message within 256 cycles of being sent.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Two requests to one line from different agents
     - The second waits behind the first and executes, in arrival order at the
       request pipeline, when the first completes. It is never retried for this
       reason. The order between requests from different agents that arrive in
       the same cycle is free.
   * - WriteBackFull crossing a snoop to its requester
     - The snoop is answered from the copy-back buffer and the copy-back, when it
       executes, finds the SF already changed. If the snoop took the dirty data
       (forwarded or sent home), the agent later sends a cancel or clean data and
       memory is not written. If the snoop left the line dirty (SnpShared, SnpOnce),
       the copy-back writes it.
   * - WriteCleanFull crossing a snoop
     - As WriteBackFull. The agent keeps whatever state the snoop left, cleaned.
   * - Evict crossing a snoop
     - The agent is already in I and answers with a miss. The Evict completes
       later and changes only an entry that still lists the agent.
   * - CleanUnique crossing an invalidation
     - The agent is in I when its CleanUnique executes, is no longer exactly
       listed, and receives CompData as for ReadUnique.
   * - CleanUnique under a pair vector, requester in O
     - No holder forwards dirty data, so memory data is sent. The requester keeps
       its own dirty data and goes to M.
   * - Forwarding snoop answered with a miss
     - The tracker reads memory after the response.
   * - A request to a line being evicted
     - It waits behind the eviction and then misses in the SF.
   * - Requests to one SF set
     - They pass through the pipeline one at a time. Requests to other sets
       continue.
   * - A miss whose set has every way held by live transactions, or no free tracker for the eviction
     - It waits until a tracker of that set or an eviction tracker frees and then
       passes the pipeline again. It is not retried.
   * - Requests for trackers
     - A request is accepted into a tracker only if the free trackers left after
       it cover the eviction reserve less the live evictions, and the shortfall of
       every other class that has a request waiting and holds fewer trackers than
       its reservation. Otherwise it receives RetryAck.
   * - Data buffers
     - A transaction takes its buffer before it sends CompDBIDResp or a snoop that
       can return data to the home, so inbound data is always sunk. Transactions
       wait for a free buffer in no fixed order. An I/O read takes no buffer,
       because data returned by its SnpOnce passes straight to the I/O port.
   * - Write-tracking entries
     - A memory write and a later read or write of the same line are performed in
       that order at the AXI port. A write to a different line may pass.
   * - An agent's request credits
     - A request that receives RetryAck frees its slot and returns its credit.
       Granted requests are served in class order, round robin within a class,
       with the aging rule below.

Eviction
--------

A read-type miss on a full set takes a victim way at once. Ways held by a live
transaction (including a woken chain successor) are never chosen. Pointer-mode
ways are preferred, and then the set's tree pseudo-LRU chooses the least recently
used eligible way. An eviction tracker takes the victim line and its holders,
sends SnpCleanInvalid to them, writes returned dirty data, and completes when
every response is in and the write holds its write-tracking entry. Until it
completes, every agent that held the victim line is listed either by the SF or
by that tracker.

Retry and credit grants
-----------------------

Classes are chosen highest first, round robin inside a class. Each class also
takes its requests in rounds. A request slot that has entered the pipeline with a
request of a class takes no other request of that class into the pipeline until
the round of the class ends. The round ends once no slot is left whose request of
the class meets the admission rules below and has not entered in it, and then
every slot may enter once more. A request that waits in its slot, and is neither
refused a tracker nor held for the turn of a short class, therefore enters after
at most one entry of each other slot of its class, or two if its own slot had
already entered in the round under way when it arrived.

A request refused for lack of a tracker receives RetryAck with its ``txn_id``
and class, and the home owes that agent a grant for that class. At most one
RetryAck is sent per cycle, in turn over the request slots, so a refused request
whose agent has room in its RetryAck queue waits for at most one RetryAck per
other slot. Grants are sent as CreditGrant with the class when a tracker can be
given to it, round robin over the agents owed a grant of that class. The agent
resends the request with ``granted`` set. A granted request is never refused
again, so no requester is retried twice for one grant. An agent must never
resend a retried request without a CreditGrant, and each resend uses exactly one
grant of its class. CreditGrant carries only the class, so the agent may use it
for any retried request of that class. The grant is owed from the cycle the
RetryAck is sent on RSP_OUT, so an agent never receives a CreditGrant of a class
before the RetryAck of that class that it answers.

A grant holds a tracker from its issue until the granted request takes one, and
the granted request waits in its slot if that tracker has not freed yet. A grant is
issued only while the grants held at the start of the cycle before numbered at
most ``NumTrackers`` - 2. At most one grant is issued per cycle, so the grants
held never outnumber the trackers. An Evict that cannot
complete without a tracker is held to the same admission rule as any other
request, so it takes a tracker only if the free trackers left after it cover the
eviction reserve less the live evictions. Otherwise it receives
RetryAck, or, if it was sent with ``granted`` set, waits in its slot without a
second RetryAck. A request with ``granted`` set for which no grant of its class
is outstanding is dropped and logged as ``ERR_NO_CREDIT``.

I/O line operations are never retried. They wait in the I/O slots, and the I/O
port is owed a grant in each class in which one of its requests waits after
being refused a tracker. That class then has demand and ages as if an agent were
owed the grant. The I/O port takes the next grant of that class, unless the
previous grant of that class went to the I/O port and an agent is owed one. Its
grant is kept inside the home rather than sent on RSP_OUT, holds a tracker like
any other until a waiting I/O request of that class takes one, and at most one
such grant per class is outstanding. An I/O request that enters the pipeline
without the grant still ends it.

The I/O port's grant does not count toward the trackers its class holds. While
another class with demand holds fewer trackers than its reservation, an I/O
request that holds the grant is given a tracker only if the free trackers after
it cover the eviction reserve less the live evictions and that shortfall, as
for a new request. A class below its reservation therefore takes the first
freed tracker even when I/O requests of other classes hold grants.

The order of requests has one exception, an SF bank whose posted writes hold the
pipeline. Requests to such a bank are passed over for as long as it holds the
pipeline, and a request already offered that waits for it gives way to the first
request to another bank in the usual order, whatever the class of either. The
rounds still hold, so while a request waits for its bank the other slots of its
class enter at most once more each, and its class then waits and keeps aging.
From the cycle after a promoted class starts to wait for a bank, the requests of
classes that are not promoted are passed over for that bank too. The bank then
drains, because only the passes already in the pipeline, re-entering passes and
sweep passes still use it, and the waiting request enters once it has drained,
after at most ``NumClasses`` - 1 entries of other promoted classes. The bound
above therefore holds however long other traffic keeps the bank loaded, and each
entry of a class that waits only for such a bank follows the previous one within
its ``AGING_THRESHOLD``, the drain of one bank and those entries. The small and
formal builds have one bank, so there the order has no exception.

Reservations and aging
~~~~~~~~~~~~~~~~~~~~~~

A class holds the trackers of its running requests and the grants issued to its
agents and not yet used. A grant used by a flit that is dropped with an error is
held until the end of the cycle after the flit. It has demand while a request of that class waits in the
request slots or for its RetryAck, or a grant of that class is owed. ``CLASS_RESERVE`` binds only under
demand. A class without demand reserves nothing, and a class that is busy alone
can hold every tracker outside the eviction reserve. While a class with demand
holds fewer trackers than its reservation, no other class is given a tracker or a
grant that would leave fewer free trackers than that shortfall.

A tracker that waits only for its memory data and CompAck (a draining tracker)
can back a grant in place of a free tracker. Free trackers that back grants not
covered by draining trackers are not free for this rule. A grant backed by a
draining tracker still leaves the free trackers unchanged, so it is given to a
class only while the free trackers beyond the eviction reserve less the live
evictions cover the shortfall of every other class. While one class is short and
no tracker beyond the eviction reserve less the live evictions is free, the
short class is granted before any other class.

Requests and grants age separately. The request age of a class counts the cycles
in which it has a request waiting in the slots and none of its requests enters
the pipeline. The grant age counts the cycles in which the class owes a grant and
receives none. A class whose age has reached its ``AGING_THRESHOLD`` is promoted
and is served ahead of every class that is not promoted. Promoted classes are
served in turn, so a promoted class waits for at most ``NumClasses`` - 1 grants
(or pipeline entries) of other promoted classes, and a request whose SF bank holds
the pipeline also for that bank to drain.

Short classes in turn
~~~~~~~~~~~~~~~~~~~~~

A class is short while it has demand and holds fewer trackers than its
reservation, and its shortfall is the difference. A tracker is spare when it is
free and is needed neither for the eviction reserve less the live evictions, nor
for a grant held that no draining tracker covers, nor for the shortfall of a
short class. With F free trackers, E the eviction reserve less the live
evictions, G the grants held (issued to an agent and not yet used, carried by a
granted request in its slot, or held by the I/O port), D the draining trackers
and s\ :sub:`c` the shortfall of class c, the spare trackers number
F - E - max(0, G - D) - (s\ :sub:`0` + s\ :sub:`1` + s\ :sub:`2` + s\ :sub:`3`).

While at least two classes are short and no tracker is spare, the classes are
served in turn. A short class takes part while it can use a tracker at once, that
is, while a request of its class that needs a tracker waits in the request slots
or an agent that has not given up its turn (see "Grant bound") is owed a grant of
its class. A class owed grants takes no part for them while the grants held leave
no room for another grant (see "Retry and credit grants"), because in its turn
the granted requests of the other classes, which make that room, would wait. A
class also takes part while a granted request of its class (sent with
``granted`` set) waits in the request slots. The turn passes in class order
(0, 1, 2, 3, then 0 again) to the next class that takes part. A short class keeps
the turn until it is no longer short or can no longer use a tracker at once, and
a class that takes part only for a granted request keeps it until one of its
granted requests has taken a tracker. The turn moves by the same rule while fewer
than two classes are short or a tracker is spare, but then no class has it and the
rules above apply alone.

While the class whose turn it is is short, it is held to the eviction reserve
alone. A request or an I/O request of that class is given a tracker whenever the
free trackers left after it cover the eviction reserve less the live evictions,
even though other classes are still short and even when the tracker backs a
grant of another class. A grant of that class is issued whenever a tracker is
free beyond the eviction reserve less the live evictions, or the draining
trackers outnumber the grants held, whatever grants the other classes already
hold, as long as the grants held leave room for it. A grant counts toward its
class at once, so the turn can pass on before the granted request has taken its
tracker, and the next class can be granted against the same free tracker. Grants
issued in turn can therefore outnumber the free trackers, and their granted
requests wait in their slots until trackers free. The class whose turn it is
therefore takes the next freed tracker, or a grant for it. Its granted requests
need a free tracker beyond the eviction reserve less the live evictions, as at
any time. Meanwhile a granted request of any other class waits in its slot
without a second RetryAck, and the requests and grants of the other classes keep
the rules above, in which the class whose turn it is counts as short. Requests
that need no tracker are not held back.

The turn is decided from the tracker counts, the grants held and the demand of
up to three cycles before. A class can therefore take trackers for up to three
cycles after its turn has ended, and a granted request of another class can wait
for up to three cycles after no other class has the turn. A request of the class
whose turn it is can also wait one cycle while a granted request chosen before
it enters the pipeline.

Grant bound
~~~~~~~~~~~

The bound is stated in terms of these quantities.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Symbol
     - Meaning
   * - N
     - ``NumAgents`` (16 in the large build, 4 in the small)
   * - K
     - ``NumClasses`` (4)
   * - M
     - ``IoReqCredits``, the I/O slots (4)
   * - T\ :sub:`c`
     - ``AGING_THRESHOLD`` of class c, in cycles
   * - R\ :sub:`c`
     - ``CLASS_RESERVE`` of class c
   * - H
     - The longest tracker hold time seen in the run, from the cycle a request
       takes its tracker to the end of its transaction (its CompAck, or its last
       response or data when it has no CompAck). Waiting in a request slot is
       not part of it. For a read that misses in the SF the tracker is taken no
       earlier than 6 cycles before its AR, which is how the hold is observed
   * - S
     - The longest time in the run from a CreditGrant to the resent request
       that uses it, counted only while the agent holds a REQ credit

Grants of one class to one agent are matched to that agent's RetryAcks of that
class in order, so the wait that is bounded is that of the agent's oldest owed
grant. It is measured from the later of its RetryAck and the agent's previous
CreditGrant of that class, so the bound does not grow with the number of
requests an agent has retried. These rules hold while every agent sinks its
RSP_OUT and DAT_OUT traffic and resends within S.

* A class that owes a grant receives one within G\ :sub:`c` = T\ :sub:`c` +
  2 (H + S) cycles of the later of the RetryAck that made it owe one and its
  previous grant. It is promoted once it has owed a grant for T\ :sub:`c`
  cycles without receiving one, and then takes the next grant the admission
  rule and the room for grants allow it, after at most K - 1 grants to other
  promoted classes. Every tracker held at that moment frees within H + S
  cycles.
* A class with R\ :sub:`c` of at least 1 receives at least R\ :sub:`c` grants in
  every 2 (H + S) cycles in which it owes grants, whatever the load of the other
  classes and whatever T\ :sub:`c`.
* Inside a class the agents owed a grant are served round robin, and no two
  grants in a row go to the I/O port while an agent is owed one. An agent joins
  the round robin of a class no later than the cycle its RetryAck is sent, and
  keeps its turn while its CreditGrant cannot be sent at once. An agent whose
  RSP_OUT traffic has not moved for 32 cycles (no room for a CreditGrant, or a
  RetryAck waiting to be sent) gives up its turn in every class until it moves
  again. An agent's oldest owed grant of class c therefore follows at most N - 1
  grants of class c to other agents. The count holds on RSP_OUT while each agent's
  port holds an RSP_OUT credit in the cycle its CreditGrant would be sent, because
  a CreditGrant is sent ahead of every other message waiting for its agent, two
  cycles after the grant choice and in the order the grants were chosen. A
  CreditGrant that waits for a credit can arrive after grants chosen later. A
  CreditGrant sent in the cycle of an agent's RetryAck or the cycle after was
  therefore chosen before that RetryAck was sent, possibly before the agent
  joined, and does not count against it. While the I/O port is owed grants of
  class c it also follows at most N grants to the I/O port, and it is issued within
  B\ :sub:`c` = 2 N G\ :sub:`c` cycles, or, when R\ :sub:`c` is at least 1,
  within 2 ceil(2 N / R\ :sub:`c`) (H + S) cycles if that is less. While the
  I/O port is owed no grant of class c, the factor 2 N becomes N in both.
* The I/O port receives a grant of class c within 2 G\ :sub:`c` cycles of the
  later of its request's refusal in class c and the use of its previous grant
  of class c, because it takes one of any two grants in a row of a class it is
  owed.
* An I/O request that holds the grant enters the pipeline within
  H + 2 (K - 1) (H + S) cycles of the grant. The tracker its grant holds frees
  within H, and each other class below its reservation holds it back for at
  most 2 (H + S) cycles, in which that class receives its reservation. While
  two or more classes are short this holds because they are served in turn.
* The I/O slots of one class take the grants of that class in turn, so an I/O
  request of class c that was refused a tracker enters the pipeline within
  J\ :sub:`c` = M (2 G\ :sub:`c` + H + 2 (K - 1) (H + S)) cycles of its
  refusal.
* A granted request completes within S + 2 H cycles of its CreditGrant while
  no other class has the turn. The tracker its grant holds may still be
  draining when the grant is sent, and it frees within H. If another class has
  the turn at any time between the CreditGrant and the completion, the request
  completes within S + 2 H + 2 (K - 1) (H + S) cycles of its CreditGrant,
  because its class takes part in the turn while the request waits, and at most
  K - 1 other classes have the turn before it.
* A class keeps the turn for at most 2 (H + S) cycles. It takes every tracker
  that frees and every grant that can be issued in its turn, and every tracker
  and grant held when its turn begins frees or is used within H + S.

An agent that withholds its SNP, RSP_OUT or DAT_OUT credits delays only the
transactions that must send to it, and the trackers of those transactions stay
busy. A forwarding SnpUnique of such a transaction that waits in another agent's
SNP port also delays the snoops stored behind it. Every bound above still holds
for the other agents, with H and S measured on their own traffic while every
agent returns its credits, as long as none of their snoops waits behind such a
forward and the busy trackers leave at least one tracker beyond the eviction
reserve and the reservations of the classes with demand.

With the same agents and the I/O port idle, an agent of the formal build that holds a
retried request and no grant of its class receives a CreditGrant of that class within
128 cycles.

No class starves while a higher class is busy, because each of these bounds is
independent of the load of the other classes.

Memory port
-----------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Read
     - ARID = tracker, ARLEN = 1, ARSIZE = 5, ARBURST = INCR, ARADDR line aligned
   * - Write
     - AWID = write-tracking entry, AWLEN = 1, AWSIZE = 5, AWBURST = INCR, WSTRB all ones
   * - Ordering
     - AR or AW to a line with a write awaiting B waits for that B
   * - R error
     - A CompData beat passed from R carries ``err`` when its own R beat had an
       error, and the requester treats the message as failed when either beat
       carries ``err``. One ``ERR_MEM_READ`` is counted per line read, with the byte
       address of the line. In an atomic or a merge the write is also not made
   * - B error
     - ``ERR_MEM_WRITE`` is logged, nothing else changes

Memory read data for an agent passes from R to the requester's DAT_OUT through a
read-data register of two beats, without a line buffer. A beat taken at R is sent
on DAT_OUT in the next cycle at the earliest. The beats leave the register in R
order, so a beat whose DAT_OUT has no credit or is carrying another message holds
back the beats after it. RREADY is driven from a flop and never depends on the R
inputs of the same cycle. It is high while the register can take another beat,
so it goes low while two beats are held. It is low during reset and in the first
cycle after it. Beats of different IDs may interleave at R.

I/O-coherent port
-----------------

The I/O port is an AXI4 subordinate (``s_axi_*``) with 128-bit data, 4-bit IDs and
44-bit addresses. Every address is coherent memory, so DECERR is never returned.
The port splits each burst into line operations, which enter the home as
requests from source ``NumAgents`` and are ordered there like the agents'
requests.

.. list-table:: Line operations
   :header-rows: 1

   * - Operation
     - Home action
     - SF after
   * - IoRead
     - SnpOnce to the owner (to every holder if unknown) when the SF is U or O,
       returned data if any, else memory read. Dirty data returned by SnpOnce is
       not written to memory
     - unchanged
   * - IoWriteFull
     - SnpMakeInvalid to every holder, memory write without a read
     - I
   * - IoWritePartial
     - SnpUnique to every holder, merge into returned dirty data or a memory
       read, full-line write
     - I

Bursts served
~~~~~~~~~~~~~

A burst is served when every check below passes.

.. list-table::
   :header-rows: 1

   * - Field
     - Served
   * - AxBURST
     - INCR (1) or WRAP (2)
   * - AxSIZE
     - 0 to 4 (1 to 16 bytes)
   * - AxLEN
     - 0 to 255 for INCR, and 1, 3, 7 or 15 for WRAP
   * - AxADDR
     - any byte address for INCR, aligned to the size for WRAP
   * - 4 KiB
     - the last byte of an INCR burst lies in the 4 KiB page of its first byte

Beat addresses follow the AXI4 rules. The first beat of an unaligned INCR burst
carries the bytes from its address to the end of its size-aligned container, and
every later beat is aligned to the size. A beat carries its bytes on the lanes
of their addresses modulo 16. In R the other lanes are driven with the bytes of
the same line at those lane positions and must be ignored. In W only the bytes
whose lanes belong to the beat and whose WSTRB bit is set are written, and every
other strobe bit is ignored. Bytes of a line that no beat enables keep their
value.

Bursts not served
~~~~~~~~~~~~~~~~~

A burst that fails any check (a FIXED burst or AxBURST = 3, AxSIZE above 4, an
INCR burst that crosses 4 KiB, a WRAP burst whose length is not 2, 4, 8 or 16
beats or whose address is not aligned to the size) is answered with SLVERR and
sends nothing to the home. No line, SF entry or register changes and no error is
logged.

.. list-table::
   :header-rows: 1

   * - Burst
     - Response
   * - Read
     - AxLEN + 1 R beats, each with RRESP = SLVERR, RLAST on the last one and
       RDATA undefined
   * - Write
     - AxLEN + 1 W beats accepted and discarded, then one B with BRESP = SLVERR

An answer to a burst not served keeps its place in the order of its ID like any
other burst.

Line operations
~~~~~~~~~~~~~~~

A served burst is split into one line operation for each run of consecutive beats
that fall in one 64-byte line. An INCR burst of AxLEN + 1 beats of size 2^s
starting at address A makes as many operations as lines it touches. A WRAP burst
whose container (beats times size) is 64 bytes or less makes one operation. A
WRAP burst with a 128 or 256-byte container makes one operation per line in
beat order, and when its start is not line aligned the last run returns to the
start line, which then gets a second operation.

A write line operation is IoWriteFull when the burst's enabled bytes in that line
cover all 64 bytes, and IoWritePartial otherwise (also when no byte is enabled).
Each line operation carries request class AxQOS[3:2], so QoS 12 to 15 is class 3,
the highest.

A line operation takes one of the port's line slots (``NumIoSlots``: 8 in the large
build, 4 in the small, 2 in the formal) and keeps it until its data has left the
port. A read takes its slot when it is sent to the home and releases it when its
last R beat is presented on R. A write takes its slot with its first W beat and releases it when
the home has the line's memory B. A burst not served takes no slot. At least one
slot is kept for reads and one for writes: a read is not given the last free
slot while no write holds a slot, and the other way round. While both
directions have bursts waiting, each is also kept up to half of the slots. A write line operation
is sent to the home only once every W beat of that line is in its slot, and
WREADY is low while the next beat needs a slot and none can be given.

A line operation is sent to the home only when every line operation sent before
it to the same line has completed. A read is complete when the home has returned
its data, and a write when the home has its memory B (or has suppressed its
write). Reads and writes are sent in the order of their own channel, but the
order in which a read and a write that are outstanding together are sent is
free. A master that needs its write to be seen by a read waits for B. At most
one line operation is sent per cycle.

At the home a line operation is ordered with the agents' requests to its line
like any other request. A write takes effect at that point, which can be long
before the burst's B because B also waits for the burst's other lines and for
older bursts of its ID. An agent request ordered after the line write sees its
bytes, and a full-line write by an agent (a MakeUnique followed by a store)
ordered after it replaces them. A read returns the line as it stands at its own
point in that order.

The order between a line operation and an agent request to the same line that is
outstanding at the same time is free, because the master does not see when the port
sends the operation to the home. The outcome is that of one order. Each line write
makes exactly one memory write of the whole line, unless its merge is suppressed by
a read error. That write is made at the memory port after the memory write of every
request ordered before the line write and before any memory access of a request
ordered after it. The line has no holder after a line write, so the only request
ordered after it that can complete before its memory write is made is one that
needs no memory access, such as a MakeUnique.

Order and outstanding bursts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Up to 16 read and 16 write bursts, 32 in all, may be outstanding. A read is
outstanding from its AR handshake to its last R beat, and a write from its AW
handshake to its B. ARREADY is low while 16 reads are outstanding, and AWREADY
while 16 writes are.

R beats and B responses of one ID are returned in the order of the AR or AW
handshakes of that ID. Bursts of different IDs complete in any order, and R
beats of different IDs may interleave. W beats are taken in AW order, and WREADY
stays low until the AW of the beat's burst has been accepted. WLAST is not used:
the port counts AxLEN + 1 beats.

B is sent once every line of the burst holds its memory B (or its write was
suppressed) and every agent that the line's write snooped has answered its
invalidation. R backpressure never stops writes and B backpressure never stops
reads, because the two directions have their own outstanding limits and their
own reserved slots.

Errors
~~~~~~

.. list-table::
   :header-rows: 1

   * - Event
     - Response
   * - Memory read error on an IoRead
     - RRESP = SLVERR on every R beat of that line, OKAY on the other lines
   * - Memory read error in an IoWritePartial merge
     - that line is not written, BRESP = SLVERR on the burst
   * - Memory write error (B not OKAY)
     - BRESP = SLVERR on the burst

The home logs these errors with source ``NumAgents``. A burst's other lines are
written or read normally. RDATA of an R beat with SLVERR is undefined.

Reset
~~~~~

While ``rst_ni`` is low every port ready and valid is low, and everything the port
held is lost. After reset ARREADY, AWREADY and WREADY stay low until the SF walk
has ended. They are first asserted in the cycle after the walk ends, which is the
cycle of the agents' first credit pulse, and an AR or AW presented in that cycle
is accepted.

Registers
---------

The registers sit on the APB port in the ``clk_i`` domain. Every transfer takes its
setup cycle and one access cycle, in which ``pready`` is high, so no wait state is
inserted. A write takes effect at the end of its setup cycle, ``pstrb`` selects the
bytes written, and read data is sampled in the setup cycle. The first transfer may
start in the first cycle after reset. Registers are 32 bits and word aligned. Unused
bits read as zero and ignore writes. An access to an offset not listed, including one
that is not word aligned, completes with PSLVERR and changes nothing. A write to a
read-only register is ignored and completes without PSLVERR.

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 16 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``BUILD_ID``
     - RO
     - build constant
     - [7:0] ``BuildId``, [15:8] agents, [23:16] trackers, [31:24] data buffers
   * - 0x004
     - ``SF_GEOMETRY``
     - RO
     - build constant
     - [15:0] sets, [23:16] ways, [24] pair vector
   * - 0x008
     - ``HOME_STATUS``
     - RO
     - 0
     - [0] the SF initialization walk has ended, [1] a disconnect sweep, or the drain after it, is in progress
   * - 0x010
     - ``CONNECT_CTRL``
     - RW
     - all ones
     - bit a set requests agent a connected, clear requests it disconnected
   * - 0x014
     - ``CONNECT_STATUS``
     - RO
     - all ones
     - bit a set when agent a is connected
   * - 0x018
     - ``CONNECT_BUSY``
     - RO
     - 0
     - bit a set while a connect or disconnect of agent a is in progress
   * - 0x020
     - ``CLASS_RESERVE``
     - RW
     - default reservation in every field
     - [8c+7:8c] trackers reserved for class c
   * - 0x024
     - ``AGING_THRESHOLD``
     - RW
     - 64 in every field
     - [8c+7:8c] cycles class c may wait before it is served first
   * - 0x030
     - ``ERR_STATUS``
     - RW1C
     - 0
     - [0] valid, [1] multiple, [7:4] kind (``err_kind_e``), [12:8] source (agent, or ``NumAgents`` for the I/O port)
   * - 0x034
     - ``ERR_ADDR_LO``
     - RO
     - 0
     - address bits 31 to 0 of the logged error
   * - 0x038
     - ``ERR_ADDR_HI``
     - RO
     - 0
     - [11:0] address bits 43 to 32
   * - 0x03C
     - ``ERR_COUNT``
     - RW1C
     - 0
     - [15:0] errors seen, saturating. Writing any value clears it
   * - 0x040
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [0] error interrupt enable
   * - 0x044
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - [0] error interrupt pending

A write to ``CLASS_RESERVE`` whose four fields plus the eviction reserve are not
below the tracker count completes with PSLVERR and leaves the register unchanged. The
check applies to the value after the byte strobes are merged. ``CLASS_RESERVE`` and
``AGING_THRESHOLD`` take effect in the ingress in the cycle after the write.

``ERR_STATUS`` logs the first error while ``valid`` is clear. ``multiple`` is set
once a second error has been counted since the log was last armed, including two
counted in one cycle. Only bit 0 is write-1-to-clear. Writing 1 to it clears the
whole log, including ``ERR_ADDR_LO`` and ``ERR_ADDR_HI``, and arms it again, and the
other bits ignore writes. A write to ``ERR_COUNT`` with any byte strobe set clears
it. Writing 1 to ``IRQ_STATUS[0]`` clears it. An error counted in the cycle of any
of these writes is kept: it is logged, counted from zero, or sets ``IRQ_STATUS[0]``
again. ``irq_o`` is high while ``IRQ_STATUS[0]`` and ``IRQ_ENABLE[0]`` are both set,
with no further delay.

Errors
------

.. list-table::
   :header-rows: 1

   * - Kind
     - Cause
     - Action
   * - 1 ``ERR_NO_CREDIT``
     - flit sent without a credit, or a request with ``granted`` set and no grant outstanding
     - flit dropped
   * - 2 ``ERR_BAD_OPCODE``
     - undefined request, RSP_IN or DAT_IN opcode
     - error completion (Comp with ``err``) for a request, no state change, and an
       RSP_IN or DAT_IN flit is dropped
   * - 3 ``ERR_MISALIGNED``
     - atomic not 8-byte aligned
     - error completion, no state change
   * - 4 ``ERR_SECOND_REQ``
     - second request to a line from one agent
     - error completion, no state change
   * - 5 ``ERR_IDLE_TRK``
     - response or data naming an idle tracker
     - flit dropped
   * - 6 ``ERR_NOT_SNOOPED``
     - snoop response from an agent the tracker did not snoop
     - flit dropped
   * - 7 ``ERR_BAD_ACK``
     - CompAck that no transaction expects
     - flit dropped
   * - 8 ``ERR_DISCONNECTED``
     - request without a grant from a disconnecting agent, or any flit from a disconnected agent
     - error completion for the request, no state change, and a flit from a disconnected agent is dropped
   * - 9 ``ERR_MEM_WRITE``
     - B response not OKAY
     - logged only
   * - 10 ``ERR_MEM_READ``
     - R response not OKAY
     - error returned to the requester in CompData, and in an atomic or merge the write is suppressed

Every error increments ``ERR_COUNT``, sets ``IRQ_STATUS[0]``, and is logged if the
log is armed. Each unit that checks flits counts every error it finds in a cycle,
so errors of several agents in one cycle are all counted. Errors that depend on a
transaction (``ERR_IDLE_TRK``, ``ERR_NOT_SNOOPED``, ``ERR_BAD_ACK``) and an
undefined DAT_IN opcode are found when the flit leaves its input buffer,
``ERR_SECOND_REQ`` when the request leaves the request pipeline, ``ERR_MEM_READ``
in the cycle after the line's last beat leaves the read-data register, and the
others when the flit is at the port or the AXI response is taken.

.. list-table:: Delay until an error reaches ``ERR_COUNT`` and ``IRQ_STATUS``, in every build
   :header-rows: 1
   :widths: 40 60

   * - Error found
     - Delay
   * - at the port, at the AXI response, or as the request leaves the request
       pipeline
     - 3 cycles after that cycle
   * - as an RSP_IN flit leaves its input buffer
     - 4 cycles after the flit is at the port, and later while other RSP_IN
       flits wait
   * - as a DAT_IN flit leaves its input buffer
     - 5 cycles after the flit is at the port, and later while other DAT_IN
       flits wait
   * - ``ERR_MEM_READ``
     - 5 cycles after the line's last R beat, and later while that beat waits in
       the read-data register

``ERR_SECOND_REQ`` is reported for a request when an earlier request from the
same agent to the same line still counts as outstanding at the home in the cycle
the later one is compared in the request pipeline. The earlier request counts
from its acceptance until the event below, with one exception. A ReadShared,
ReadUnique, CleanUnique or MakeUnique that the home has started to serve does
not count while its agent has a CompAck of any transaction in its RSP_IN buffer.
It is being served from the cycle after its pass leaves the request pipeline
with the decision to proceed, rather than to wait behind another request to the
line or for a victim way. The exception holds while the request still waits for
its data or snoop responses, because data forwarded by a snooped owner can reach
the requester before the owner's response reaches the home. A request sent after
the earlier one has completed under the agent rules is therefore never refused.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Earlier request
     - Counts until
   * - ReadShared, ReadUnique, CleanUnique, MakeUnique
     - its CompAck has left the RSP_IN buffer
   * - WriteBackFull, WriteCleanFull
     - its CompDBIDResp is queued for RSP_OUT
   * - CleanShared, CleanInvalid, MakeInvalid, refused request
     - its Comp is queued for RSP_OUT
   * - Evict
     - its Comp has been sent on RSP_OUT, or is queued for RSP_OUT if the Evict
       waited behind another request to the line
   * - Atomic
     - its CompData is queued for DAT_OUT
   * - Request answered with RetryAck
     - its RetryAck is queued for RSP_OUT. The granted resend is compared as a new
       request.

A second request is not detected in three cases, and is then chained behind the
earlier request like a request from another agent:

* The earlier request is a ReadShared, ReadUnique, CleanUnique or MakeUnique
  that the home has started to serve, and the agent has at least one CompAck in
  its RSP_IN buffer in the comparison cycle, because the home cannot tell
  whether that CompAck is the earlier request's own. This includes an earlier
  request that has not yet received its data.
* The second request is compared after the earlier request's completion was
  queued but before the agent received it.
* The earlier request was answered with RetryAck and has not been resent, because
  the home keeps nothing of a retried request but the grant it owes.

When both requests wait in the REQ buffer together, the one that reaches the
pipeline second is refused, which can be the earlier one if it has the lower class.

A snoop response that names a tracker without a transaction is ``ERR_IDLE_TRK``.
One that names a live tracker which does not wait for a response from the sender
is ``ERR_NOT_SNOOPED``, also when the tracker's transaction sent no snoop.

The logged source is the agent that sent the flit, the requester for
``ERR_MEM_READ`` (``NumAgents`` for the I/O port), and 0 for ``ERR_MEM_WRITE``, except
``NumAgents`` for the write of an I/O line operation. The logged address is the
request's address for an error on REQ, the byte address of the line of the named
tracker for ``ERR_NOT_SNOOPED``, for ``ERR_BAD_ACK`` (the line it held last, if it is
idle) and for the memory errors, and 0 for every other error. For
``ERR_NOT_SNOOPED`` the line is that of the request the tracker serves when the
response is checked.

When several errors are found in one cycle, the log takes the first in this order:
REQ (ingress), RSP_IN, snoop responses, CompAck and memory read errors, DAT_IN, and
memory write errors. Within one of these, the lowest agent comes first. A DAT_IN
error of an agent that already has one waiting to be reported is counted but
reaches the log only if the log is still armed when its turn comes, so the log then
holds the earliest reported rather than the earliest found.

Connect and disconnect
----------------------

After reset every agent is connected. Setting an agent's bit in ``CONNECT_CTRL``
connects a disconnected agent. In the cycle after the access cycle of the write
``CONNECT_STATUS`` is set, and from then on the home returns the agent's REQ, RSP_IN
and DAT_IN credits from zero, one per cycle, and counts its SNP, RSP_OUT and DAT_OUT
credits from zero. Software quiesces and flushes an agent before it clears the bit.
Disconnect then proceeds in this order, and ``CONNECT_BUSY`` is set from the write
until the last step:

#. Requests from the agent that hold no grant receive an error completion and are
   logged as ``ERR_DISCONNECTED``. This applies from the cycle after the access
   cycle of the write that clears the bit, and a request sent up to that access
   cycle is served. A grant that is owed or issued counts as an outstanding
   transaction, so grants are still issued and honoured.
#. The home waits until the agent has no request in its REQ buffer, no grant owed or
   issued, no live transaction, no snoop response owed and no RSP_OUT message waiting
   for it.
#. The SF is swept. One sweep pass per set enters the request pipeline between
   other passes, so traffic continues, and it rewrites every way of the set. The
   agent is removed from pointer and exact-vector entries, and an entry left without
   a holder becomes I. A pointer entry that loses ``ptr0`` becomes S with the other
   pointer as its single holder. A pair-vector bit is cleared only when neither agent
   of its pair is connected, and is kept while the partner is connected. An agent
   that ends step 2 while sweep passes run for others joins them at the next set, and
   its sweep ends once the passes have gone through every set, so agents leaving at
   different times share the passes.
#. The agent is removed from the target set of every new snoop. The home waits
   until no snoop to it is pending or unanswered, every transaction that was live
   when it was removed has completed, so no data from the agent is still due, and no
   RSP_OUT message waits for it.
#. Every credit counter the home keeps for the agent is cleared, and
   ``CONNECT_STATUS`` and ``CONNECT_BUSY`` are cleared.

The agent must answer every snoop it receives before step 5, which a flushed agent
does with a miss. ``HOME_STATUS[1]`` is set from the start of a sweep to the end of
step 5. A sweep pass waits at most three cycles for other passes before it takes the
pipeline, so a sweep takes between one and about four cycles per SF set (8192 or 2048
sets), and it passes no set that an older pass is still changing.

A disconnected agent holds no credit on either side. It must clear its own counters
when it is disconnected, so a later connect starts both sides from zero and offers
each credit once. Software sets an agent's bit only once its ``CONNECT_STATUS`` bit
reads 0 and the agent has cleared its own counters. Any flit from a disconnected
agent is dropped and logged as ``ERR_DISCONNECTED``, and credit pulses from it are
ignored. A reset during a sweep leaves every agent connected and the SF invalid, as
any reset does.
