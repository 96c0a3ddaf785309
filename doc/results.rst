Measured results
================

Every figure below names the make target that measured it and the commit whose RTL and
testbench it was run on. Unless a row says otherwise, the runs were made on a shared
8-core machine that also ran layouts and syntheses, so wall-clock times depend on the
load average given beside them. The requirements' targets are listed with the figures
they apply to, and a missed target is also listed in the known issues of the README.

Performance
-----------

``make test`` prints each figure below as a ``TARGET`` or ``RESULT`` line. The figures
of this section were measured on commit 28aa441 with the fixed-latency memory model
(first R beat 120 cycles after AR, no backpressure). A streaming figure is the number of
lines per cycle over a 3,000-cycle window, with every agent in class 0 (c1) or the
agents spread over four classes (c4), on sequential (seq) or random (rand) addresses.
The caches start either empty or full, and with the SF full every miss back-invalidates
and every fill sends an Evict. The window variants fill 128 consecutive sets by
traffic, keep 16 misses in flight per agent to sets of that window, and send each Evict
to a line outside it, after 1,500 cycles of warm-up.

.. list-table::
   :header-rows: 1
   :widths: 46 14 14 26

   * - Figure (``make test``, 28aa441)
     - Large
     - Small
     - Requirement
   * - SF storage, bits per tracked line (configuration)
     - 39.00
     - 39.00
     - at most 40
   * - Latency, acceptance to AR for a filter miss
     - 6 cycles
     - 6 cycles
     - at most 6
   * - Latency, acceptance to SNP for a filter hit
     - 6 cycles
     - 6 cycles
     - at most 6
   * - Latency of a ReadUnique of a line two agents hold in S, acceptance to SNP, AR
       and first CompData (``latency_unique_shared``, 8ee0823)
     - 6, 10 and 132 cycles
     - 6, 10 and 132 cycles
     - SNP at most 6
   * - Streaming ReadShared, empty caches (all four variants)
     - 0.458
     - 0.113
     - 0.45 / 0.11
   * - Streaming ReadShared, SF full, seq c1
     - 0.458
     - 0.111
     - 0.45 / 0.11
   * - Streaming ReadShared, SF full, seq c4
     - 0.458
     - 0.111
     - 0.45 / 0.11
   * - Streaming ReadShared, SF full, rand c1
     - 0.457
     - 0.113
     - 0.45 / 0.11
   * - Streaming ReadShared, SF full, rand c4
     - 0.456
     - 0.114
     - 0.45 / 0.11
   * - Streaming ReadShared, window, seq c1
     - 0.454
     - 0.111
     - 0.45 / 0.11
   * - Streaming ReadShared, window, rand c4, seeds 1 to 8 (large)
     - 0.451, 0.452, 0.453, 0.452, 0.452, 0.452, 0.452, 0.451
     - 0.110
     - 0.45 / 0.11
   * - Streaming ReadShared, window, rand c4, Evicts spread over the banks
     - 0.453
     - 0.110
     - 0.45 / 0.11
   * - Write-back streaming (commit 9feea57)
     - 0.349, 63 writes in flight
     - 0.119, 16 in flight
     - none

The large build's window variant on random sets with four classes gives 0.451 to 0.453
on seeds 1 to 8 (the seeds other than 1 were run by hand on the bench of ``make test``).
The test places each agent's lines outside the window in sets 128 + agent + 16k, so the
Evicts of an agent all fall on the SF bank of its own class number. Classes are served
highest first, so class 3 takes about 1,050 of the 1,355 fills, and bank 3 carries most
of the Evicts on its one port. The ingress passes over requests to a bank whose write
buffer holds P0, which raised the figure from 0.437 (commit 66bfd61) to 0.448 to 0.452
(seeds 1 to 8, commit 36636db). Taking each class's request slots in rounds, in which a
slot enters at most once while another of its class waits, raised it to 0.451 to 0.453,
because the slots of class 3 that wait for bank 3 then hold the others of the class to
one entry each and the other classes, whose Evicts go to the other banks, enter instead.

Experiments on copies, none kept, bound what other changes could give. On commit 1758cfb
a bank whose writes never compete with its reads gave 0.453 on every seed, because the
trackers, each held about 129 cycles with 4 kept for evictions, then limit the stream to
about 0.465 less the trackers that are free while they are handed on, and classes always
served in turn gave 0.454 to 0.455. On copies of a strict round robin inside each class,
which gave 0.446 to 0.452, write buffers of 3 or 4 entries gave 0.449 to 0.452, an
eviction reserve of 3 or 2 gave 0.446 to 0.452, and a bank stall predicted a cycle ahead
for the offer choice gave 0.449 to 0.451 (seeds 1 to 4). The same stream with each
agent's lines outside the window turned through every bank
(``tput_window_spread_rand_c4``) gives 0.453.

With the SF full, the small build's ``tput_full_*`` tests keep 14.8 to 15.0 of its 16
trackers busy, 0.39 to 0.56 of them evicting, at 0.160 to 0.199 pipeline
passes per cycle. The small build's SF-full figures therefore have almost no margin
against 0.11.

I/O port
~~~~~~~~

The I/O port is measured in its unit testbench against a home model, as line
operations sent per cycle (the ``RESULT`` lines of the ``io_port/rate_*`` and
``io_port/bw_*`` tests). The model returns read data and takes write data at one
256-bit beat per cycle, so 0.5 lines per cycle is its ceiling in each direction. The
requirements set no target for these figures.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - I/O port unit figure (``make test``, 86ed8c8)
     - Large
     - Small
   * - Single-beat reads, home answers at once
     - 0.501
     - 0.403
   * - Single-beat writes, home answers at once
     - 0.476
     - 0.454
   * - Single-beat reads and writes together
     - 0.885
     - 0.543
   * - Full-line reads and writes (4 beats of 16 bytes)
     - 0.500
     - 0.357
   * - Full-line reads, home answers after 120 cycles
     - 0.054
     - 0.023
   * - Full-line writes, write done 120 cycles after the data
     - 0.055
     - 0.023
   * - Full-line reads and writes together, 120 cycles
     - 0.059
     - 0.029

At the top level, ``io_bandwidth`` sends bursts of four lines on 16 IDs against the
120-cycle memory. The line slots (8 in the large build and 4 in the small build, each
held about 130 cycles by a read) bound the rate well below the 0.25 lines per cycle of
the port's data bus.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - ``io_bandwidth`` (``make test``, 86ed8c8)
     - Large
     - Small
   * - Reads, lines per cycle
     - 0.051
     - 0.022
   * - Writes, lines per cycle
     - 0.049
     - 0.021

Synthesis and timing
--------------------

``make synth`` runs the stock OpenROAD flow's synthesis with ``syn/config.mk``. Every
unit larger than the platform's keep size (1,000 NAND2 equivalents) is mapped on its
own (``SYNTH_HIERARCHICAL``), because the flow's final ABC mapping of the flat large
build does not finish. ``SYNTH_ARGS = -noabc`` removes only the ABC call inside Yosys
``synth``, not that one. ABC maps the large and small builds for 1,872 ps, the period
less the wire allowance (``ABC_CLOCK_PERIOD_IN_PS`` in ``syn/config.mk``), because
against the whole period it gives back, for area, delay that the timing with the
allowance then misses. The pnr build, whose layouts time their own wires, is mapped for
the period. The netlist is loaded into OpenROAD, its high-fanout nets get
buffer trees from ``repair_design -pre_placement``, and setup is timed at the slow
corner (WC) against ``syn/constraints.sdc`` with no wire parasitics and with a setup
uncertainty of 350 ps, the wire allowance (see Wire allowance). The reset input is not
timed before placement. The target fails if a report section is missing or cannot be
read, if a register is not on the clock, if the SF macros hold more than 40 bits per
tracked line, or if the worst setup slack with the wire allowance is negative
(``scripts/synth_report.py``).

OpenROAD links the netlist flat (``OPENROAD_HIERARCHICAL`` is not set), so paths that
cross units, for example from the CreditGrant queue of nhn_rsp_out into the ingress
arbiters, are timed whole. The kept hierarchy costs optimization across unit
boundaries, because constants and unused outputs are not propagated into the next unit
and a path through several units is mapped in pieces. The SF bits are counted from the
macros placed under the SF array instance.

The table below times commit 4884063 without the wire allowance. Its ingress chooses the offer both without
and with the CreditGrant of the cycle and lets the grant select one at the registers,
so the grant choice no longer runs in series with the offer choice. Commit 913ac3b has
the same logic with the earlier ingress, which chose the offer after the grant. Every
other RTL file that synthesis reads is the same in both. The large build was
synthesized from commit 86ed8c8 with the two ingress files of 4884063, which is the
RTL of 4884063.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Figure (``make synth``)
     - Large, 4884063
     - Small, 4884063
     - Large, 913ac3b
     - Requirement
   * - Standard cells
     - 649,356
     - 205,485
     - 647,928
     -
   * - Standard-cell area
     - 81,851 um^2
     - 26,936 um^2
     - 81,575 um^2
     -
   * - Macros
     - 64 fakeram7_2048x39, 6 fakeregfile_32x46
     - 8 fakeram7_2048x39
     - as 4884063
     -
   * - Macro area
     - 217,380 um^2
     - 27,096 um^2
     - 217,380 um^2
     -
   * - SF bits per tracked line (netlist macros)
     - 39.00
     - 39.00
     - 39.00
     - at most 40
   * - Buffers added on high-fanout nets
     - 52,550
     - 16,960
     - 51,995
     -
   * - Worst setup slack at 2,222 ps
     - +34.0 ps
     - +443.3 ps
     - -243.1 ps
     - 0 or more
   * - Total negative slack
     - 0
     - 0
     - -26,033 ps
     - 0
   * - Failing endpoints
     - 0
     - 0
     - 237
     - 0

Both builds meet setup at 450 MHz before placement at 4884063. The large build's worst
paths (+34.0 ps, 55 cells) start at a tracker entry's phase register and run through
the snoop arbiter of nhn_trackers into the snoop-done registers of nhn_snoop. The next
(+53.7 ps, 54 cells) start at a stage valid register of nhn_req_pipe, pass through
nhn_trackers and end in the request registers of nhn_ingress_slots. The small build's
worst path (+443.3 ps, 45 cells) runs from the ingress request valid register through
the grant choice into the request registers.

At 913ac3b every failing endpoint was in the ingress. The worst 18 were grant
reservation counts of nhn_ingress_grant (-243.1 ps, 58 cells), on paths from a stage
valid register of nhn_req_pipe through the request slots, the offer choice and the
grant choice into the counts, and the others were request registers and class arbiter
masks reached from an owed-grant count through the grant choice.

The large build took 89 minutes to synthesize and time at a load average of 10 to 16,
and the small build 21 minutes.

The figures above were timed without the wire allowance, which came later.

Wire allowance
~~~~~~~~~~~~~~

The netlist that ``make synth`` times has neither wires nor a clock tree, so
``syn/timing.tcl`` checks setup with a clock uncertainty of 350 ps. This wire allowance
is the largest loss of worst setup slack between the floorplan and the routed layout
among the routed units of ``make pnr``. ``NHN_WIRE_ALLOWANCE`` overrides it, and 0 times
without it. The layouts time their own wires and clock tree and do not use it.

Each routed unit was taken through the flow on commit b8a1a58 up to the floorplan (the
command of ``make pnr`` with the flow's ``floorplan`` target in place of ``finish``), and
nhn_req_pipe's floorplan is that of its own layout. Each floorplan database was then timed by ``syn/timing.tcl`` with
``NHN_TIMING_DESIGN=2_1_floorplan`` and ``NHN_WIRE_ALLOWANCE=0``, as ``make synth`` times
a netlist. The logic that synthesis reads for these units is the same on b8a1a58 as on
the commits of their routed layouts, because the later changes to their files are
assertions and invariants, which synthesis leaves out. The floorplan stage of the flow
removes dead logic, inserts tie cells and runs ``repair_timing`` for setup (unbuffering,
upsizing and pin swaps, no buffering). That repair found no violation in any unit, so
every floorplan figure equals the figure of the unit's synthesized netlist. The routed
figures are those of Routed units, timed with extracted parasitics and a propagated
clock. The register-to-register column counts the SF and data-buffer macros as
registers.

.. list-table::
   :header-rows: 1
   :widths: 20 16 16 16 16 16

   * - Unit
     - RTL of the layout
     - Floorplan, worst setup slack
     - Floorplan, register to register
     - Routed, worst setup slack
     - Loss
   * - nhn_rsp_in
     - 208a20a
     - 1,185.0 ps
     - 1,775.7 ps
     - 986.1 ps
     - 198.9 ps
   * - nhn_rsp_out
     - 208a20a
     - 728.4 ps
     - 1,724.3 ps
     - 703.7 ps
     - 24.7 ps
   * - nhn_ctrl
     - 208a20a
     - 711.2 ps
     - 1,258.6 ps
     - 657.2 ps
     - 54.0 ps
   * - nhn_snoop
     - 208a20a
     - 724.4 ps
     - 1,741.3 ps
     - 687.5 ps
     - 36.9 ps
   * - nhn_mem_port
     - 208a20a
     - 710.3 ps
     - 1,591.3 ps
     - 544.1 ps
     - 166.2 ps
   * - nhn_trackers
     - 913ac3b
     - 437.5 ps
     - 1,441.9 ps
     - 284.3 ps
     - 153.2 ps
   * - nhn_ingress
     - 4884063
     - 120.4 ps
     - 778.0 ps
     - 80.2 ps
     - 40.2 ps
   * - nhn_io_port
     - 86ed8c8
     - 809.0 ps
     - 1,313.7 ps
     - 748.2 ps
     - 60.8 ps
   * - nhn_data_path
     - 86ed8c8, flow of a9a2459
     - 685.0 ps
     - 1,473.2 ps
     - 335.0 ps
     - 350.0 ps
   * - nhn_req_pipe
     - b8a1a58
     - 410.1 ps
     - 1,571.8 ps
     - 161.8 ps
     - 248.3 ps

Every unit loses slack, from 24.7 ps to 350.0 ps. The worst floorplan path of every
unit starts or ends at a port, and in nhn_data_path it runs from ``trk_route_i`` straight
through to ``dato_valid_o``. A unit laid out alone has its ports on the die edge, with a
buffer at each, so a path from an input to an output crosses the die, and nhn_data_path
has the largest die (about 126 um on a side). A path from a register to an output also
starts after the insertion delay of the clock tree, while the output budget is taken
from the ideal clock edge. The routed reports of the table are gone, so their worst
paths are known only where a unit was routed again.

nhn_rsp_in, nhn_rsp_out, nhn_snoop and nhn_ctrl were routed again on commit b8a1a58
and gave the same worst setup slacks as in the table. The worst routed path of
nhn_rsp_in runs from a read pointer register, which the clock tree reaches 119.5 ps
after the clock port, through a buffer placed on a net of 28 loads, to ``lane_o[4]``.
Those of nhn_rsp_out and nhn_snoop run from an input to an output, and that of nhn_ctrl
from an APB input to a register, whose late clock gives the path more time. Their
register-to-register worst slacks, where the insertion delay cancels, lost 56 ps to
118 ps. Reset recovery, which the routed figures include and the floorplan figures
leave out, is not the worst check in any of the four.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Register to register, b8a1a58
     - Floorplan
     - Routed
     - Loss
   * - nhn_rsp_in
     - 1,775.7 ps
     - 1,691.8 ps
     - 83.9 ps
   * - nhn_rsp_out
     - 1,724.3 ps
     - 1,668.4 ps
     - 55.9 ps
   * - nhn_snoop
     - 1,741.3 ps
     - 1,659.9 ps
     - 81.4 ps
   * - nhn_ctrl
     - 1,258.6 ps
     - 1,140.2 ps
     - 118.4 ps

These worst paths are short (446 ps to 963 ps of delay at the floorplan), and their
losses are 11% to 19% of that delay.

nhn_data_path was taken on to clock tree synthesis on commit b8a1a58 and timed there by
the flow, with placement parasitics and a propagated clock. Its path from
``trk_route_i[5]`` to ``dato_valid_o[0]`` fell from 699.9 ps at the floorplan to
482.3 ps after placement, through nets of four and five loads with slews of up to
185 ps. After clock tree synthesis the worst path ran from a register that the clock
reaches 346 ps after the clock port to ``wbuf_rd_data_o[155]``, with 274.7 ps. Its worst
register-to-register path, from ``buf_trk_q[1]`` to ``u_atomic.old_q[0][60]``, had
1,508.3 ps at the floorplan and 793.3 ps after clock tree synthesis, a loss of 715 ps
on one path, with seven buffers placed on its long nets. The core of nhn_data_path is
sized for its ports and is 30% full. In the routed nhn_req_pipe, whose logic lies
between its two macros, the worst register-to-register path (``stage_valid_q[1]`` to
``alloc_req_o[47]``) had 1,665.7 ps at the floorplan and 1,025.9 ps routed, a loss of
639.8 ps. The loss of one path can therefore be twice the allowance. The allowance covers the loss of worst slack that the units showed, not the
loss of every path, and it does not measure the wires between the units of the large
build, which is not laid out.

With the allowance, the large build of commit b8a1a58 fails setup. Its netlist has the
same 649,356 cells and 52,550 added buffers as that of 4884063, and its worst slack
without the allowance is the +34.0 ps above, so the allowance moves every figure by
350 ps. ``make synth`` took 57 minutes for the synthesis and a first timing run that
ended on a termination signal, and the timing run alone took 10 minutes with OpenROAD at
3.8 GB, at a load average of 20 to 30.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure (``make synth``, large, b8a1a58, 350 ps allowance)
     - Result
   * - Worst setup slack, every endpoint and register to register
     - -316.0 ps
   * - Total negative slack
     - -1,840,522.9 ps
   * - Failing endpoints
     - 10,366

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Failing endpoints by unit
     - Endpoints
     - Worst slack
     - Cells on the worst path
   * - u_snoop
     - 8,736
     - -316.0 ps
     - 55
   * - u_data_path/u_atomic
     - 976
     - -49.4 ps
     - 53
   * - u_ingress/u_slots
     - 327
     - -296.3 ps
     - 54
   * - u_ingress/u_grant
     - 292
     - -290.3 ps
     - 35
   * - u_trackers
     - 24
     - -200.8 ps
     - 48
   * - u_mem_port
     - 11
     - -19.8 ps
     - 44

The 20 worst endpoints fall into two groups. Three snoop-done registers of nhn_snoop
(-316.0 ps to -301.3 ps, 55 cells) are reached from the phase register of tracker 36
through the tracker entry, the snoop arbiter of nhn_trackers and nhn_trackers' own
logic. Seventeen request registers of nhn_ingress_slots (-296.3 ps and -296.2 ps, 54
cells) are reached from a stage valid register of nhn_req_pipe through nhn_trackers,
the top level and nhn_req_pipe again. The worst paths into u_ingress/u_grant start at
the ``req_flit_i`` input, those into u_trackers at a buffer count of nhn_rsp_in, and
those into u_data_path/u_atomic and u_mem_port at the same stage valid register of
nhn_req_pipe.

The large build of commit 65550f5, which holds the served-in-turn ingress, fails setup
with the allowance by -359.3 ps (TNS -1,715,541.3 ps) at 10,979 endpoints, with 649,783
cells and 52,358 added buffers. Its worst register-to-register slack is -302.2 ps. The
worst paths run from the ``req_flit_i`` input into the grant reservation counts of
nhn_ingress_grant (-359.3 ps, 36 cells, 907 endpoints), from a stage valid register of
nhn_req_pipe through nhn_trackers into the class masks of nhn_ingress_slots (-302.2 ps,
53 cells, 328 endpoints) and from a tracker entry's phase register through the snoop
arbiter into nhn_snoop (-292.2 ps, 54 cells, 8,736 endpoints). The data path's atomic
unit (-67.3 ps), nhn_trackers (-171.2 ps) and nhn_mem_port (-18.6 ps) fail as at
b8a1a58. The served-in-turn rule costs the input path into the grant counts about 69 ps
against b8a1a58. The synthesis took 24 minutes and the timing about 10 minutes, at a
load average of 5 to 14.

The small build of commit 65550f5, which holds the served-in-turn ingress, meets setup
with the allowance. Its worst register-to-register path (+88.6 ps, 43 cells) runs from
the request valid register of nhn_ingress_slots through the grant choice into the offer
class register, and no endpoint fails. It took 8.5 minutes at a load average of 20 to 30.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure (``make synth``, small, 65550f5, 350 ps allowance)
     - Result
   * - Standard cells
     - 206,225
   * - Standard-cell area
     - 27,051.2 um^2
   * - SF bits per tracked line (netlist macros)
     - 39.00
   * - Worst register-to-register slack
     - +88.6 ps
   * - Failing endpoints, total negative slack
     - 0, 0 ps

The small build of commit 604f03d met setup with the allowance, with 205,738 cells, no
failing endpoint and a worst register-to-register path of +55.9 ps (45 cells) from the
request valid register of nhn_ingress_slots through the grant choice into the class
masks. The large build of commit 2c827c8, with the same RTL, fails by -374.7 ps (TNS
-1,545,164.2 ps) at 10,608 endpoints, with 650,850 cells and -288.2 ps register to
register. Its worst paths are those of 65550f5: the ``req_flit_i`` input into the grant
reservation counts (-374.7 ps, 40 cells, 375 endpoints), a tracker entry's phase
register through the snoop arbiter into nhn_snoop (-288.2 ps, 54 cells, 8,736
endpoints) and a stage valid register of nhn_req_pipe through nhn_trackers into the
class masks of nhn_ingress_slots (-274.1 ps, 53 cells, 312 endpoints). It took about
32 minutes on an otherwise idle machine.

Commit 152cbf4 added the snoop issue rule in nhn_snoop, nhn_trackers and
nhn_req_pipe. Both builds failed setup with the allowance there.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Figure (``make synth``, 152cbf4, 350 ps allowance)
     - Large
     - Small
   * - Standard cells
     - 659,426
     - 206,262
   * - Standard-cell area
     - 82,935.5 um^2
     - 27,044.8 um^2
   * - SF bits per tracked line (netlist macros)
     - 39.00
     - 39.00
   * - Worst setup slack
     - -366.7 ps
     - -0.9 ps
   * - Worst register-to-register slack
     - -360.2 ps
     - -0.9 ps
   * - Failing endpoints, total negative slack
     - 9,483, -2,018,253.6 ps
     - 2, -1.7 ps

In the large build the worst paths run from the ``req_flit_i`` input into the grant
reservation counts of nhn_ingress_grant (-366.7 ps, 35 cells, 322 endpoints), from a
tracker entry's phase register through the snoop arbiter into the age bits of nhn_snoop
(-360.2 ps, 56 cells, 8,800 endpoints) and from a stage valid register of nhn_req_pipe
through nhn_trackers into the class masks of nhn_ingress_slots (-341.6 ps, 57 cells,
327 endpoints). ``dato_valid_o`` (-112.9 ps) and nhn_trackers (-83.6 ps) also fail,
while the atomic unit of nhn_data_path and nhn_mem_port, which failed on 2c827c8, pass.
The second path lost 72 ps against 2c827c8. The take decode of the snoop request on
it now also drives the per-tracker flags of snoops not yet issued, which is a likely
cause that was not measured. The small build fails at two class-mask registers of
nhn_ingress_slots, reached from the grant's taken register through the grant choice
(-0.9 ps, 45 cells). That path lies inside nhn_ingress, whose sources did not change
since 604f03d, where the same kind of path had +55.9 ps, and a second run of the small
build on commit f18f463, with the same RTL, gave the same -0.9 ps. The Yosys netlist
of nhn_ingress_slots before mapping (``1_1_yosys_canonicalize.rtlil`` of ``make synth
SYNTH_BUILDS=small`` on 604f03d and on 9350d0d, whose RTL is that of 152cbf4) is the
same on both commits
once the numbers of generated names and the source paths are removed. Yosys counts
those numbers over the whole design, so they shift when any other unit changes, and
they set the order of the logic that ABC receives. ABC mapped the module to 6,466
cells on 604f03d and to 6,274 on 9350d0d, while nhn_ingress_grant mapped to
6,342 cells on both. The path has no margin against such a change. The large build took about 38 minutes and the small build about 9 minutes at
a load average of 4 to 8.

On commit 1758cfb the deferred snoops leave nhn_trackers from
a registered issue stage, the P0 tracker counts of nhn_req_pipe add up the entries'
own busy flags, the round-robin masks of nhn_ingress_slots follow the offer register a
cycle late, and the grant that a refused flit gives back leaves the reservation counts
a cycle late. The small build met setup with the allowance again, and the large
build's worst register-to-register slack was 70.6 ps better than on 2c827c8.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Figure (``make synth``, 1758cfb, 350 ps allowance)
     - Large
     - Small
   * - Standard cells
     - 657,627
     - 206,176
   * - Standard-cell area
     - 82,848.1 um^2
     - 27,129.2 um^2
   * - SF bits per tracked line (netlist macros)
     - 39.00
     - 39.00
   * - Buffers added on high-fanout nets
     - 55,096
     - 17,439
   * - Worst setup slack
     - -217.6 ps
     - +74.8 ps
   * - Worst register-to-register slack
     - -217.6 ps
     - +74.8 ps
   * - Failing endpoints, total negative slack
     - 576, -36,836.5 ps
     - 0, 0 ps

In the large build the worst paths run from the request valid register of
nhn_ingress_slots through the grant choice into the offer registers (-217.6 ps, 52
cells, 86 endpoints), from the RetryAck choice into the registered margins of
nhn_ingress_grant (-213.9 ps, 318 endpoints), from the RSP_IN buffer counts into the
tracker class counts (-117.2 ps), from ``m_axi_bid_i`` into the AR ID of nhn_mem_port
(-73.3 ps) and from a stage valid register of nhn_req_pipe to ``dato_valid_o``
(-69.4 ps). The path from ``req_flit_i`` into the grant counts, the snoop path into
nhn_snoop and the path from the P4 stage into the class masks no longer fail. The
small build's worst path (+74.8 ps, 44 cells) runs from the request valid register of
nhn_ingress_slots through the grant choice into the offer registers. The large build
took about 45 minutes and the small build about 12 minutes, while layouts and CI ran.

Commit 28aa441 takes each class's request slots in rounds in nhn_ingress_slots, and a
promoted class claims the SF bank it waits for. Both builds then fail setup with the
allowance, each on the path from the offer valid register of nhn_ingress_slots through
the grant choice into the offer registers, which lost 179.7 ps in the large build and
125.6 ps in the small build against 1758cfb.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Figure (``make synth``, 28aa441, 350 ps allowance)
     - Large
     - Small
   * - Standard cells
     - 660,420
     - 206,327
   * - Standard-cell area
     - 83,190.4 um^2
     - 27,132.9 um^2
   * - SF bits per tracked line (netlist macros)
     - 39.00
     - 39.00
   * - Buffers added on high-fanout nets
     - 55,363
     - 17,079
   * - Worst setup slack
     - -397.3 ps
     - -50.8 ps
   * - Worst register-to-register slack
     - -397.3 ps
     - -50.8 ps
   * - Failing endpoints, total negative slack
     - 1,278, -114,204.1 ps
     - 69, -2,884.0 ps

In the large build the worst paths run from the offer valid register through the grant
choice into the offer registers (-397.3 ps, 57 cells, 138 endpoints), through the
RetryAck choice into the grant registers (-222.7 ps, 877 endpoints), from the RSP_IN
buffer counts into the tracker class counts (-142.9 ps), from a stage valid register of
nhn_req_pipe to ``dato_valid_o`` (-83.3 ps), from ``m_axi_bid_i`` into the AR ID of
nhn_mem_port (-73.3 ps) and into the atomic unit's operand registers (-10.1 ps). In the
small build all 69 failing endpoints are offer registers on the first path (45 cells).
The round flags are set from the offer register's fire through a decode of the offered
slot and class, which loads the offer valid register, but a copy that set them a cycle
later from registers failed the small build by -133.9 ps on the same path, so that load
is not the cause. A cause not yet checked is that each slot's admission term, which the
round end also reads, no longer folds into the candidate gates. The large build took
about 38 minutes and the small build about 10 minutes, while CI, a layout and netlist
runs ran.

Commits 1126513 to d694dca shorten the failing paths without changing the behaviour at
the ports. nhn_ingress_grant compares each class margin with every level of need from
registers, decodes each need to one line per level to pick a comparison, and lets the
offer in the register pick last, from a flag of its own. nhn_ingress_slots holds the
offered slot one-hot beside its index, and a CreditGrant is counted from the one-hot
grant of its class. nhn_write_track decodes BID in each entry for the read-after-write
lookups, and nhn_data_path stores the requester of a memory read beat as the beat
enters. ABC maps for 1,872 ps (see above). A Yosys equivalence check of nhn_ingress
against 69403d1, with registers matched by name, passes in both builds, as does one of
nhn_write_track. The data path change was checked by a bounded SymbiYosys miter of the
old and new nhn_data_path in the formal build to 12 cycles, under the tracker rules it
relies on. ``make test`` on each of the three changes alone gave the same 362 passes as
69403d1, no ``TARGET`` or ``RESULT`` line moved, and a port-level trace added to a copy
of the testbench was identical in all 379 top-level runs.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Figure (``make synth``, d694dca, 350 ps allowance)
     - Large
     - Small
   * - Standard cells
     - 660,677
     - 206,049
   * - Standard-cell area
     - 83,157.0 um^2
     - 27,193.5 um^2
   * - SF bits per tracked line (netlist macros)
     - 39.00
     - 39.00
   * - Buffers added on high-fanout nets
     - 54,871
     - 17,370
   * - Worst setup slack
     - -187.1 ps
     - 0 or more (no failing endpoint)
   * - Worst register-to-register slack
     - -187.1 ps
     - +5.6 ps
   * - Failing endpoints, total negative slack
     - 640, -37,424.3 ps
     - 0

In the large build 468 of the failing endpoints are the owed and issued grant counts of
nhn_ingress_grant (-187.1 ps, 52 cells), on paths from an agent's stall count through
the grant arbiters, the grant class choice in nhn_ingress_slots and back into the
counts. The next are 113 offer registers of nhn_ingress_slots (-127.7 ps, 51 cells),
reached from the taken-tracker flag through the admission margins, and 59 tracker class
counts of nhn_trackers (-122.7 ps, 45 cells), reached from the RSP_IN buffer counts of
nhn_rsp_in. No path into nhn_mem_port or to ``dato_valid_o`` fails. The same RTL
without the ABC setting was not synthesized; commit 1126513 with it, before the BID,
data path and need changes, gave -202.8 ps at 698 endpoints.

The small build's worst path still runs from the offer registers of nhn_ingress_slots
through the admission margins into the offer registers. Variants of the ingress tried
on copies gave between -53.4 ps and +66.2 ps on that path, and 1126513 with the ABC
setting gave -44.5 ps, so the margin of +5.6 ps does not hold against a further change
there. The small build took about 13 minutes and the large build about 79 minutes,
while layouts, CI and other syntheses ran.

Units synthesized alone
~~~~~~~~~~~~~~~~~~~~~~~

A unit is synthesized alone by the same flow with ``NHN_UNIT`` set, and timed with
``syn/timing.tcl`` and the port budgets of ``syn/constraints.sdc``. ``syn/timing.tcl``
prints the worst slack over every endpoint, ports included, so the
register-to-register figures were read from the same netlist after the same set-up
with OpenROAD's ``find_timing_paths -from [all_registers] -to [all_registers]``.

.. list-table::
   :header-rows: 1
   :widths: 18 22 14 14 16 16

   * - Unit alone, large
     - RTL
     - Cells
     - Area
     - Worst register-to-register slack
     - Failing register-to-register endpoints
   * - nhn_trackers
     - c6df95a
     - 169,651
     - 17,895 um^2
     - +642.5 ps
     - 0
   * - nhn_ingress
     - 0bd2143 (offer chosen beside the grant)
     - 37,860
     - 5,070 um^2
     - +162.1 ps
     - 0
   * - nhn_ingress
     - 913ac3b (offer chosen after the grant)
     - 36,257
     - 4,885 um^2
     - -7.0 ps
     - 7

The ingress of 0bd2143 alone fails against the port budgets, by -238.8 ps at 255
request registers of nhn_ingress_slots reached from its ``trk_late_take_i`` input,
because the budget gives that input 667 ps. In the full build that input is driven by
nhn_trackers, and every path meets timing (above).

The retimed ingress was checked against the earlier one cycle for cycle before it was
shipped. A Verilator testbench that drove both with the same random inputs and compared
every output in every cycle found no difference in about 36 million cycles of the
formal, small and large configurations, and it caught a fault planted in a copy of the
new offer choice within 2,139 cycles. A bounded SymbiYosys proof of the same
equivalence from reset, with bitwuzla, passed 8 steps for the whole ingress, 6 for
nhn_ingress_grant alone and 17 for nhn_ingress_slots alone before it was stopped. The
testbenches of this check were not kept.

nhn_snoop picks the oldest stored snoop. Its flow synthesis alone in the large build,
timed at the slow corner before placement, was made on commit ef49f40, which introduced
that pick, and on its parent, which picked round robin over the trackers. The 2,016 age
bits and the oldest-first compare account for the growth.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - nhn_snoop alone, large (``make synth``, ``NHN_UNIT=nhn_snoop``)
     - Round robin (parent of ef49f40)
     - Oldest first (ef49f40)
   * - Standard cells
     - 49,426
     - 58,096
   * - Standard-cell area
     - 6,744 um^2
     - 8,177 um^2
   * - Flops
     - 7,922
     - 9,890
   * - Worst register-to-register slack at 2,222 ps
     - +916 ps
     - +1,332 ps
   * - Worst slack, ports included
     - +458 ps
     - +555 ps

Units of the full runs
~~~~~~~~~~~~~~~~~~~~~~

The per-unit figures of the full ``make synth`` runs come from the flow's synthesis
statistics, without the macros, the few cells at the top level and the buffers of the
timing run, so their sums differ slightly from the totals above. Each entry gives the
cells and the standard-cell area.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Unit
     - Large, 4884063
     - Small, 4884063
     - Large, 913ac3b
     - Small, 913ac3b
   * - u_trackers
     - 169,095, 17,866 um^2
     - 35,426, 3,868 um^2
     - 169,100, 17,867 um^2
     - 35,577, 3,879 um^2
   * - u_snoop
     - 58,559, 8,221 um^2
     - 9,393, 1,295 um^2
     - 58,559, 8,221 um^2
     - 9,393, 1,295 um^2
   * - u_data_path
     - 173,226, 23,289 um^2
     - 67,703, 9,386 um^2
     - 173,856, 23,298 um^2
     - 67,773, 9,399 um^2
   * - u_io_port
     - 70,142, 8,684 um^2
     - 42,520, 5,562 um^2
     - 70,096, 8,680 um^2
     - 42,437, 5,563 um^2
   * - u_req_pipe
     - 58,046, 8,047 um^2
     - 12,769, 1,838 um^2
     - 58,046, 8,047 um^2
     - 12,769, 1,838 um^2
   * - u_mem_port
     - 51,329, 6,606 um^2
     - 16,166, 2,090 um^2
     - 51,220, 6,604 um^2
     - 16,061, 2,085 um^2
   * - u_ingress
     - 38,057, 5,122 um^2
     - 13,143, 1,751 um^2
     - 35,912, 4,836 um^2
     - 12,399, 1,673 um^2
   * - u_rsp_out
     - 18,257, 2,550 um^2
     - 4,219, 600 um^2
     - 18,251, 2,545 um^2
     - 4,146, 596 um^2
   * - u_rsp_in
     - 6,627, 910 um^2
     - 1,463, 203 um^2
     - 6,646, 910 um^2
     - 1,468, 203 um^2
   * - u_ctrl
     - 5,772, 756 um^2
     - 2,392, 331 um^2
     - 5,996, 770 um^2
     - 2,392, 331 um^2

Layout
------

``make pnr`` runs the stock OpenROAD flow on ASAP7 (synthesis, floorplan, placement,
clock tree, routing and the final report) for the pnr build, from the same
``syn/config.mk`` and ``syn/constraints.sdc`` as ``make synth``. The pnr build
(``rtl/cfg/pnr/nhn_cfg_pkg.sv``, ``rtl/nhn_pnr.f``) is the shipped RTL with the agent
and tracker counts of the formal build, and its SF keeps 2,048 sets, so each of its two
ways is one fakeram7_2048x39 macro.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Parameter
     - pnr
     - small
   * - Agents
     - 2
     - 4
   * - SF sets and ways
     - 2,048 by 2
     - 2,048 by 8
   * - SF macros (fakeram7_2048x39)
     - 2
     - 8
   * - Trackers
     - 4
     - 16
   * - Trackers reserved for evictions, for each class
     - 1, 0
     - 1, 1
   * - Data buffers
     - 2
     - 6
   * - Write-tracking entries
     - 4
     - 16
   * - I/O line slots
     - 2
     - 4

The flow's flat synthesis of the whole pnr build gives 90,855 standard cells and the
two macros. Most of these cells do not scale with the configuration, because the
256-bit memory and DAT data path alone has 32,185 of them and the I/O port keeps its
128-bit data and 16-entry AW and AR queues in every build. The pnr build cannot be
brought near 40,000 cells, so ``make pnr`` lays out each of the ten units under nhn_top
as a block of its own (``NHN_UNIT`` in ``syn/config.mk``), each elaborated from the pnr
configuration package. ``PNR_UNITS`` selects units (``make pnr PNR_UNITS=nhn_req_pipe``),
and each unit's flow runs in ``build/pnr``.

Every port of a unit gets the budgets of ``syn/constraints.sdc`` against the 2,222 ps
clock, the reset input included. The delays are 30% and 5% of the period.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Budget
     - Constraint
     - Value
   * - Latest change of an input after the edge
     - ``set_input_delay -max``
     - 667 ps
   * - Earliest change of an input after the edge
     - ``set_input_delay -min``
     - 111 ps
   * - Cell that drives every input
     - ``set_driving_cell``
     - BUFx4_ASAP7_75t_R
   * - Time before the next edge by which an output is valid
     - ``set_output_delay -max``
     - 667 ps
   * - Time after the edge for which an output holds its value
     - ``set_output_delay -min``
     - 111 ps, given as -111 ps
   * - Load on every output
     - ``set_load``
     - 3 fF

Because every output holds its value until the earliest change that every input
assumes, the hold checks of two units that meet at a port join up. The inputs of
nhn_data_path are timed from a copy of the clock that reaches the launching registers
200 ps late, for setup and hold alike (``NHN_IO_LATENCY`` in ``syn/config.mk``, see
Routed units). The units around it must therefore launch its inputs from registers
that the clock reaches 200 ps after its clock port. Setup of a path that crosses units
is timed in layout only against these budgets, and whole only by ``make synth`` before
placement.

After routing, each unit's layout is timed at the slow (WC) and fast (BC) corners with
the extracted parasitics, reset recovery and removal included (``syn/pnr_report.tcl``).
The target fails on a missing report, on a report section that is missing or cannot be
read, on an unrouted net, on a router DRC violation, or on negative setup or hold slack
at either corner (``scripts/pnr_report.py``).

Floorplan
~~~~~~~~~

A unit laid out alone carries every port on its die edge, where the pin placer puts
them on M4 and M5 at least two tracks (96 nm) apart. Each core is sized from its cells
at 30% utilization and grown where the ports need more than 0.24 um of die perimeter
each, which keeps them to 40% of the pin slots (``NHN_PORT_EDGE`` in
``syn/config.mk``, applied by ``syn/floorplan.tcl`` before the floorplan is made). Cells
are then spread to a placement density of 0.45. nhn_mem_port, nhn_data_path and, by a
small margin, nhn_trackers are sized by their ports, and the other units by their
cells.

The cells were spread this thin because the router ran short of M2 and M3 tracks to
the cell pins. At 40% utilization and a placement density of 0.60 on commit 2114e38,
nhn_trackers ended its first detailed routing pass with 2,831 violations, 2,669 of them
on M2 and M3, while global routing used under 8% of M5 to M7 and the ports took 47% of
their slots.

nhn_req_pipe has its own floorplan, a die of 92.0 by 199.8 um. Its two SF macros
(20.33 by 166.6 um, every pin on M4 along one long edge) are placed by
``syn/macro_place.tcl`` against the left and right edges of the core, the left one
mirrored, so both pin edges face the logic between them. The macros block M1 to M4, so
no port is placed on the die edge beside them, and their halo is 4 um. Macros and
cells take 44% of the core.

Routed units
~~~~~~~~~~~~

Every unit was laid out again with the port budgets above (``make pnr
PNR_UNITS=<unit>``), and the table gives the commit of each run. Every unit passes. The
sources of each unit are those that ship, with one difference of no effect: after
commit d5ad484 the package gained a source code that marks an eviction tracker, and the
source field keeps its width in the pnr build. nhn_rsp_out, nhn_snoop,
nhn_trackers and nhn_req_pipe were laid out on commit 1758cfb, after the deferred snoop
issue stage, the busy-bank offer rule, the grant room flag, the P0 tracker counts and
the CreditGrant priority changed them. nhn_mem_port was laid out on commit 1e1da2e and
nhn_ingress on commit 806de4f, after the changes for ``make synth`` with the wire
allowance. For those four, nhn_mem_port and nhn_ingress the memory figure is the peak the
flow prints for its routing step, and for the others that of the detailed router.
nhn_data_path was laid out on commit 4af8d8b, before the hold margin below was set, and
meets hold at both corners without it. Commit 70ac05a changed nhn_data_path afterwards
(the requester of a memory read beat is stored as the beat enters), and that RTL was
not laid out.

Hold is repaired with 20 ps to spare (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``),
because on commit 4af8d8b detailed routing left nine outputs of nhn_rsp_in 2.3 ps
short of the fast-corner hold limit after the repair at global routing had found none.
nhn_req_pipe is repaired to zero slack and checked again after routing (see
nhn_req_pipe).

.. list-table::
   :header-rows: 1

   * - Figure (``make pnr``)
     - nhn_ctrl
     - nhn_rsp_in
     - nhn_rsp_out
     - nhn_snoop
     - nhn_mem_port
     - nhn_trackers
     - nhn_ingress
     - nhn_req_pipe
     - nhn_io_port
     - nhn_data_path
   * - Commit
     - ea1d2d5
     - d5ad484
     - 1758cfb
     - 1758cfb
     - 1e1da2e
     - 1758cfb
     - 806de4f
     - 1758cfb
     - d5ad484
     - 4af8d8b
   * - Standard cells
     - 2,468
     - 696
     - 2,035
     - 2,748
     - 8,313
     - 7,559
     - 9,113
     - 6,814
     - 34,807
     - 33,118
   * - Standard-cell area
     - 316.3 um^2
     - 96.9 um^2
     - 291.4 um^2
     - 358.7 um^2
     - 1,068.4 um^2
     - 926.4 um^2
     - 1,234.1 um^2
     - 883.8 um^2
     - 4,515.9 um^2
     - 4,785.1 um^2
   * - Core area
     - 917.7 um^2
     - 310.8 um^2
     - 921.0 um^2
     - 1,076.1 um^2
     - 6,017.3 um^2
     - 2,918.9 um^2
     - 3,839.6 um^2
     - 17,759.1 um^2
     - 13,366.6 um^2
     - 15,905.5 um^2
   * - Die area
     - 1,049.6 um^2
     - 391.5 um^2
     - 1,056.4 um^2
     - 1,223.5 um^2
     - 6,356.9 um^2
     - 3,145.6 um^2
     - 4,118.9 um^2
     - 18,384.8 um^2
     - 13,861.5 um^2
     - 16,430.1 um^2
   * - Utilization
     - 34.5%
     - 31.2%
     - 31.6%
     - 33.3%
     - 17.8%
     - 31.7%
     - 32.1%
     - 43.1%
     - 33.8%
     - 30.1%
   * - Nets routed, unrouted
     - 3,134, 0
     - 818, 0
     - 2,172, 0
     - 3,113, 0
     - 9,298, 0
     - 8,518, 0
     - 10,028, 0
     - 7,624, 0
     - 35,775, 0
     - 33,882, 0
   * - Router DRC violations
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - Worst setup slack, WC
     - 649.1 ps
     - 960.0 ps
     - 656.2 ps
     - 473.9 ps
     - 530.7 ps
     - 263.8 ps
     - 35.1 ps
     - 161.7 ps
     - 644.1 ps
     - 277.1 ps
   * - Worst hold slack, WC
     - 24.6 ps
     - 30.6 ps
     - 32.6 ps
     - 35.4 ps
     - 44.4 ps
     - 38.6 ps
     - 49.2 ps
     - 52.1 ps
     - 80.7 ps
     - 83.6 ps
   * - Worst setup slack, BC
     - 838.1 ps
     - 1,286.6 ps
     - 782.6 ps
     - 704.1 ps
     - 728.0 ps
     - 592.9 ps
     - 501.2 ps
     - 548.8 ps
     - 1,101.7 ps
     - 499.0 ps
   * - Worst hold slack, BC
     - 12.0 ps
     - 13.6 ps
     - 35.3 ps
     - 10.9 ps
     - 35.0 ps
     - 15.8 ps
     - 26.1 ps
     - 19.9 ps
     - 36.3 ps
     - 37.3 ps
   * - Flow time, router peak memory
     - 6 min, 1.8 GB
     - 6 min, 1.3 GB
     - 9 min, 1.7 GB
     - 13 min, 2.6 GB
     - 46 min, 4.3 GB
     - 28 min, 3.3 GB
     - 57 min, 4.0 GB
     - 28 min, 6.2 GB
     - 118 min, 11.3 GB
     - 85 min, 12.8 GB

nhn_data_path has a core of about 126 um on a side, sized for its 2,103 ports, and at
the fast corner its clock tree reaches the registers about 238 ps after the clock port.
With the inputs timed from the ideal clock edge, the registers fed straight from the
inputs, and the reset removal checks, failed hold by up to 231 ps against the 111 ps
minimum input delay at 3,191 endpoints, and hold repair in clock tree synthesis stopped
at the flow's buffer limit after 7,110 buffers with -180 ps left (commit 86ed8c8). In a
chip the registers that drive these inputs sit on the same late clock tree, so the
unit's inputs are timed from a copy of the clock that reaches the launching registers
200 ps late, for setup and hold alike (``NHN_IO_LATENCY`` in ``syn/config.mk``, applied
by ``syn/constraints.sdc``). Hold repair then needed one buffer, and the worst setup
path runs from ``trk_route_i`` to ``dato_valid_o``.

nhn_io_port was held for about 36 minutes at the start of detailed routing, so that its
router and that of nhn_data_path did not run at once, and its flow time includes that
wait.

nhn_req_pipe
~~~~~~~~~~~~

nhn_req_pipe keeps its own floorplan (see Floorplan). Its clock tree reaches the
registers behind its inputs late, so their hold is repaired with buffers. With the 20 ps
margin, on commit 180ce6c, hold repair in clock tree synthesis reached the resizer's
buffer limit after 1,548 buffers with -21 ps left, and the flow stopped. Repaired to zero
slack, on commit 6975e4a, the unit routed with no DRC violation but failed hold at the
fast corner by 1.9 ps at one endpoint, a write-data pin of an SF macro fed from the
bank's write buffer, because the repairs before routing time estimated wires. With
5 ps to spare, on commit 652f8d9, the same endpoint failed by 2.0 ps.

The unit is therefore repaired to zero slack before routing, and after detailed routing
``syn/route_hold.tcl`` extracts the routed wires and, while the worst hold slack is
negative, repairs hold with 5 ps to spare, places the new buffers and routes the changed
nets again, at most three times. On commit c61b246, with one repair and the RTL before
the snoop issue rule, this took the endpoint from -1.9 ps to a pass with 10 buffers (worst
BC hold +0.2 ps). On commit 1758cfb, the run in the table, detailed routing left a worst
BC hold slack of +19.9 ps, so the step made no repair.


Gate-level simulation
---------------------

``make gls`` builds the top-level testbench against the flow's synthesized netlist of
the whole pnr build (``1_2_yosys.v``), with the platform's ASAP7 combinational cell
models and the behavioral models of the flops and of fakeram7_2048x39 in ``dv/gls``, and
runs ``smoke``. Compiled with ``NHN_GATE_LEVEL``, the testbench reads its white-box
views of the home (tracker occupancy, internal error reports) as idle, because the
netlist keeps none of those names, so error reports are seen only through the registers
and ``irq_o``. The cells are inlined and the C++ is compiled without optimization. The
build took 5 to 7 minutes under load and ``smoke`` ran in about 1 second.

The platform's model of the macro is not used, because it ORs written data into the
word and reads X after an idle cycle. Its flop models are not used in Verilator either.
Verilator 5.052 runs the primitive table of DFFASRHQNx1 so that, when set or reset is
driven by a net, the flop takes the value that another flop loads on the same clock
edge. The flops in ``dv/gls`` are the library's rising-edge flops without scan
(DFFHQNx1 to x3, DFFHQx4 and DFFASRHQNx1), written with nonblocking assignments, and a
netlist with any other sequential cell fails to build.

``make gls-x`` runs the same netlist in Icarus Verilog (``dv/gls/nhn_gls_x_tb.sv``) with
the platform's own cell models. Every flop and macro word starts at X, every input is
idle and known, and reset is held for 10 cycles and then released for 3,000 cycles,
which covers the SF initialization of 2,048 cycles. From the second cycle of reset on,
every valid, ready and credit output, ``apb_pready_o`` and ``irq_o`` are checked for X
and Z in each cycle. With reset never asserted, the bench reports X on every agent valid
and credit output, so the check can fail.

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Check
     - Netlist
     - Result
   * - ``make gls`` (``smoke``, seed 1)
     - commit 08b06dd, 91,505 cells
     - pass
   * - ``make gls-x``
     - commit 08b06dd, 91,505 cells
     - pass
   * - ``make gls`` (``smoke``, seed 1) with the platform's flop models
     - commit 913ac3b, 90,064 cells
     - fail, the first ReadShared miss is granted I where E is expected

Continuous integration
----------------------

``.ci/run`` was run with ``env -i PATH=$PATH HOME=$(mktemp -d) CI=true CI_JOBS=4 bash
.ci/run`` on a fresh clone of commit 28aa441, with four jobs, while two syntheses, a unit
layout and the gate-level runs shared the machine. The run passed in about 940 s, about
16 minutes, and ``build/`` peaked at about 1,470 MB. The two failing tests are listed
known issues. No run on two cores was measured.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Step (``.ci/run``, 28aa441)
     - Wall-clock
     - CPU
   * - ``make lint``
     - 29 s
     - 44 s
   * - ``make elab``
     - 28 s
     - 37 s
   * - ``make test`` (364 tests, 362 pass, the 2 failures known issues)
     - 482 s
     - 2,146 s
   * - ``make coverage`` (100% of 2,718 lines and 2,155 branches, 11 of 11 cover
       points)
     - 10 s
     - 10 s
   * - ``make mutants`` (40 CI rows, all killed)
     - 184 s
     - 962 s
   * - ``make formal``
     - 206 s
     - 271 s

The run used about 58 minutes of CPU time. The run on
commit f18f463 on an otherwise idle machine, passed in about 966 s with about 66
minutes of CPU time (test 2,331 s, mutants 1,237 s, formal 291 s), so on two cores it
would take at least 33 minutes, more than the half-hour aim.

Mutant builds
~~~~~~~~~~~~~

The benches are built once, by the test step, with their C++ split into files of about
5,000 statements, compiled under ccache. Each mutant is built from a copy of the tree
in the bench of its catching test with the same flags, so ccache serves the files that
the fault leaves unchanged. Every generated file includes the model class header, so a
fault that changes a member of that class misses the cache in every file of its bench.
The benches are therefore built without DFG (``-fno-dfg``) and without expression
lifting (``-fno-lift-expr``), whose temporaries are class members that move after an
unrelated change, and ``dv/tb/bench.vlt`` declares every ``_q`` register
``public_flat_rd`` so that a register with no reader stays in the class.

Verilated with these flags on commit 913ac3b, 22 of the 23 CI rows of the small
top-level bench leave the class header unchanged, and M27 changes 20 of the 232
generated files. M23 makes the snoop ports read ``issue_d``, which closes a
combinational loop through ``load``, and Verilator adds two scheduler triggers for it,
so M23 still compiles its whole bench. Hierarchical verilation of nhn_snoop would
contain that change, but Verilator 5.052 refuses ``--lib-create`` with ``--timing`` for a
bench with delays. Each mutant's build therefore runs ``JOBS`` compile jobs.

The runs below were made with
``make mutants BUILD_DIR=build-mutants JOBS=2 MUTANTS_ARGS="M23 M27"`` on commit 913ac3b,
each after a ``make test`` with
``MATCH='^small (all_pinned|err_rsp_no_credit|random|connect_many|random_io|tput_full_seq_c1)$'``,
at a load average of 31 to 33. 198 of the 422 compilations were served from the cache.
With expression lifting on, no public registers and one compile job per mutant, both
mutants compiled their whole bench and the step took 940 s. M21 and M02, run the same
way after a ``make test`` of their catching tests at a load average of about 18, took
33 s and 19 s with 245 of their 249 compilations served from the cache. Every one of
these mutants was killed.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Measure (``make mutants``, 913ac3b)
     - Result
   * - M23 (``small all_pinned 1``)
     - 529 s, killed
   * - M27 (``small err_rsp_no_credit 1``)
     - 111 s, killed
   * - Mutants step, wall-clock
     - 530 s
   * - Mutants step, CPU
     - 615 s

The public registers cost 5% more CPU time in a cold Verilator build of the small
top-level bench (571 s against 542 s, both built side by side without ccache at a load
average of 28 to 34), about half of it in the symbol tables of the public signals. The
eight tests above, four runs each, took 48.4 s of CPU time against 48.1 s. Without DFG,
the Verilator run of the proof harness took 2.73 s of CPU time against 2.56 s (the mean
of three runs each). The large bench, the unit benches and a CI run were not measured
with and without these flags.

The chain checks of nhn_trackers run once, in its invariants, which are evaluated in
simulation through arrays keyed by line and by tracker. Six large-build top-level tests
(``tput_full_seq_c1`` twice, ``connect_many``, ``random_reset`` seed 5, ``random_io``
seed 7 and ``random`` seed 2), run side by side from the bench binaries before and after
the second copy of the checks was removed at a load average of 35 to 40, took 161.6 s
and 135.5 s of CPU time. A whole ``make test`` was not measured before and after.

Regression
----------

``make regress`` runs every random test of both builds on 20 seeds from seed 101. The
list now has 36 random tests, 720 runs for 20 seeds, and no ``make regress`` of that
list has been run. The last whole run was made on the RTL of commit be8ea88 with
``make regress JOBS=3``, when the list had 32 random tests. It passed 640 of 640 runs
(seeds 101 to 120) in 38 min 47 s while a synthesis, two layout jobs and CI ran beside
it.

The earlier regressions found six faults, all in the testbench and none in the design,
and each seed that found one joined the CI list (``sf_pipe/random`` 117, ``random_io``
110 and 129, ``random_mix`` 120 and 122, and small ``random_io_bp`` 118). One of them
was a floor of 50 I/O bursts in a fixed window, which has no basis in the
specification, so the random I/O tests now run until 50 bursts have completed.

The reference model places each I/O line write at its own memory write and compares
every atomic's memory write with its result (doc/verification.rst, Reference model).
The runs below were made when that model was introduced, and their results were
recorded in commits 40f1c5c and d1fae97.

.. list-table::
   :header-rows: 1
   :widths: 55 15 15 15

   * - Run
     - Large
     - Small
     - Recorded in
   * - Affected directed tests and I/O, atomic and mix random tests on their CI
       seeds (``make test``), I/O port unit bench included
     - 60 of 60
     - 58 of 58
     - 40f1c5c
   * - ``make regress`` of ``random_io``, ``random_io_bp``, ``random_io_reset``,
       ``random_io_err``, the four ``random_atomic`` tests and ``random_mix``
     - 90 of 90 (seeds 101 to 110)
     - 180 of 180 (seeds 101 to 120)
     - 40f1c5c
   * - I/O line writes of those runs placed ahead of a MakeUnique, left undecided
     - 3 and 3 of 18,255
     - 1 and 1 of 22,711
     - 40f1c5c
   * - Whole test list (``make test``)
     - 158 of 159
     - 152 of 154
     - d1fae97

The three tests that failed in the last row were listed as known issues then and were
fixed later. Every one of the 319 tests passed in the CI run on commit 6eedc88.

Retry monitor
~~~~~~~~~~~~~

The retry monitor judges every wait for a CreditGrant in every top-level test against
the specification's grant bound for its situation (doc/verification.rst, Retry monitor).
With ``make test MATCH='^(large|small) [^/]*(retry|grant|io|credit|connect|random|smoke)'``
on commit cdd8e50, the 125 top-level tests and the 31 I/O port unit tests that the
pattern selects passed.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Grant waits (``make test``, cdd8e50)
     - Result
   * - Waits judged against their bound
     - 86,660
   * - Of them, with an I/O burst of their class in flight
     - 27,092
   * - Waits of agents that stalled RSP_OUT, counted only
     - 29,794
   * - Least margin (``small evict_reserve_retry``)
     - 885 cycles
   * - Largest H measured at the ports (``large connect_snoop_in_sweep``)
     - 35,157 cycles

Most of these bounds are loose, because H and S are measured at the ports from above.

Lint, elaboration and models
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Check
     - Scope
     - Result
   * - ``make lint`` on commit 86ed8c8
     - large, small, formal and pnr builds
     - pass
   * - ``make elab`` in the CI run on commit 6eedc88
     - large, small and pnr builds
     - pass
   * - ``make model`` on commit f84bb9f
     - protocol model (quick configuration) and pipeline model
     - pass

Protocol and pipeline models (doc/models.rst) lists every run with its commit,
including the larger configurations of the protocol model, and what each leaves out.

Mutants
-------

``dv/mutants.tsv`` holds rows M01 to M45. M04 and M08 left the table because the atomic
unit rewrote their lines, M14 because the way pin hand-over in nhn_trackers that it
named was replaced, and M25 because the snoop unit's response check no longer indexes
the owed bits by the full agent number. M31 to M35 (control unit), M36 to M41 (I/O port)
and M42 to M45 (atomic unit) were drawn with ``scripts/mutants_draw.py`` from each
unit's own files once its tests passed.

40 rows are killed by their named tests and run in CI
(``make mutants MUTANTS_ARGS=--ci``), most of them in the small build, and all 40 were
killed in the CI run on commit 6eedc88. M45 is waived as equivalent, with the reason in
the table. M07 is killed by ``small crossing`` through the check of the registered free
count against the tracker entries.

Formal
------

Proofs and coverage (doc/verification.rst) gives the properties, the invariants and
every proof run with its commit and time. The current results are these:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Result
   * - ``make formal``
     - pass on commit 6eedc88 in CI, with the properties, the progress properties and
       the invariants proved to 18 cycles from reset with the I/O master sending, and
       the Verilator runs of the proof harness for two seeds
   * - ``make formal-deep``
     - the chain cover task passes, the cover task was stopped unfinished, and the
       proof to 32 cycles passed steps 0 to 28 on commit b8a1a58 (two runs, the second
       skipping the steps the first had checked) and was stopped in step 29, so it
       fails
   * - ``make formal-prove`` (k = 4)
     - fail on commit 753c0aa, because the base case passes and the induction step
       fails first on ``i_buffer_steps``, an invariant of nhn_tracker_entry, and on
       ``i_req_named`` when every other property is assumed
   * - ``make formal-bounds``
     - the pass bound is proved by k-induction, and the other progress properties fail
       their induction step
