===============================================================================
Plasencia-DDRC Microarchitecture
===============================================================================

1. Design
=========

Plasencia-DDRC is a DDR4 controller for one channel of DQ 16, 32 or 64 bits,
built from x16 or x8 devices in one or two ranks. Up to four AXI4 ports share
the channel. Requests are split into 64-byte lines, mapped to DRAM
coordinates, checked for same-line hazards and written into a read queue and
a write queue of BL8 bursts. A two-stage scheduler reorders the bursts under a
timing tracker that knows every programmed constraint, and the DFI unit places
the commands on the two phases of each controller clock. Write data leaves the
port buffers through the datapath, and read data returns through it to the
owning port.

The block runs on one clock, ``clk_i``, at 533 MHz, half the DDR4-2133 memory
clock. All DRAM timing is counted in memory clocks (tCK 0.937 ns), two per
controller clock. Phase 0 of controller clock k is memory clock 2k and phase 1
is memory clock 2k + 1.

A line is 64 bytes and is the unit of AXI splitting, buffer allocation and
hazard checks. A burst is one BL8 access of ``DQ_WIDTH`` bytes and is the unit
of the queues. A line is one burst at DQ 64, two at DQ 32 and four at DQ 16,
always in one row of one bank. A burst is two AXI data beats, so every data
path moves one beat per controller clock.

2. Units
========

The units below sit under ``pdc_top``. Every type that crosses a unit boundary
is defined once in ``pdc_pkg``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Contents
   * - ``pdc_axi_port``
     - AXI4 slave, line split, read buffer with per-ID order, write buffer,
       B response, read statistics (one per port)
   * - ``pdc_map_arb``
     - port arbitration with the real-time class, admission, address map,
       burst split, write-line hazard lookup, queue write
   * - ``pdc_sched``
     - read and write queues, bank table, dependencies, two-stage pick,
       direction control, age limits, merge-slot allocation
   * - ``pdc_timing``
     - counters for every programmed constraint, legality per bank, command
       and phase
   * - ``pdc_maint``
     - init, DFI init handshake, mode-register writes, refresh, ZQCS,
       self-refresh, quiesce
   * - ``pdc_datapath``
     - write fetch, read-modify-write merge, DM mask, write DBI, read DBI,
       read return routing
   * - ``pdc_dfi``
     - command encoding on two phases, write-data and read-enable timing,
       read capture with the in-flight tag FIFO, ODT
   * - ``pdc_csr``
     - APB4 registers, configuration struct, status, statistics, interrupt

3. Unit interfaces
==================

Every interface is a valid/ready handshake or a registered broadcast. No
combinational path runs through two units and back.

3.1 Port to map_arb
-------------------

Each port presents read line requests and write line requests on separate
channels (``rd_line_req_t``, ``wr_line_req_t``). A valid request never waits
on ready, and ``map_arb`` may raise ready in the same clock as valid. The
first line of an AR is presented in the clock after its AR handshake. A read
line already owns its read-buffer slot, and a write line already holds all of
its data in its write-buffer slot. ``partial`` marks each burst of the line
whose byte strobes are not all set.

``map_arb`` raises ready in the clock in which the last burst of the line is
written into the queue. For a write, that handshake is the point at which the
line counts as queued for the B response.

3.2 map_arb to sched
--------------------

``map_arb`` writes at most one burst per clock through ``qreq_valid_o`` and
``qreq_o``. The bursts of one line are written in consecutive clocks in burst
order, and no other burst is written between them. The tag carries the port,
the buffer slot and the burst index, with ``merge`` clear. ``rt`` is set for
reads of the real-time port (``cfg.rt_en`` and ``cfg.rt_port``). ``partial``
is the burst's bit of the line's partial mask.

``rq_count_o`` and ``wq_count_o`` are registered and include every burst
written up to the previous clock. A burst leaves the count in the second clock
after the clock of its CAS. A line is admitted only when its queue has room for
all of its bursts, and a best-effort read only while more than
``cfg.rt_reserve`` read entries would stay free.

Before a write line is admitted, ``map_arb`` drives its burst-0 address on
``wr_lookup_o`` with ``wr_lookup_valid_o``. ``pdc_sched`` compares it in the
same clock with every valid write entry on rank, bank group, bank, row and the
column bits above the burst index, and returns ``wr_lookup_hit_o``. A write
whose WRITE was chosen in the previous clock no longer matches. A hit holds
the line and marks every matching entry urgent for as long as the lookup is
presented. ``map_arb`` also compares the line against the write line it is
splitting, which the scheduler cannot yet see.

3.3 sched to timing and dfi
---------------------------

Stage 2 of the pick drives ``row_cmd_o`` and ``cas_cmd_o`` combinationally for
one clock, and they feed only the DFI command register in ``pdc_dfi``. A
command chosen in clock k is therefore on the DFI in clock k + 1 on its
``phase``. ``pdc_timing`` loads its counters from the DFI command register, and
its answers for clock k + 1 already count the command held there.

A read CAS takes phase ``trddata_en mod 2`` and a write CAS takes phase
``(tphy_wrlat + tphy_wrdata) mod 2``, so the read enable or the write data
starts on phase 0. Read DBI adds two memory clocks and keeps the parity. The
row command takes the phase opposite the CAS of the current mode, that is
opposite the read CAS in read mode and opposite the write CAS in write mode.
When the two CAS phases differ, a merge READ in write mode would share that
phase, so in write mode no row command is chosen in a clock that has a merge
READ candidate. A CAS and a row command of one clock therefore never share a
phase.

A CAS tag is the owner of the burst. A merge READ carries ``merge`` set and
its merge slot. A WRITE carries ``merge`` set and its merge slot when it
completes a read-modify-write.

3.4 timing to sched and maint
-----------------------------

``legal_now_o`` tells, for every bank, command and phase, whether a command
issued in this clock on that phase breaks no constraint, given every command
issued in earlier clocks. ``legal_next_o`` gives the same answer for the next
clock, assuming no command issues in this clock. Both are decoded from
registered counters only, so neither depends on this clock's commands. A
counter for distance T that was loaded by a command on phase q holds
T + q - 2 and counts down by two each clock, saturating at zero. A command on
phase p is legal when the counter is at most p.

Every command but MRS and SRX waits tRFC after REF, tZQCS after ZQCS,
tZQinit after ZQCL, tMOD after MRS and tXS after SRX. MRS waits tMRD after
MRS and the same REF, ZQ and SRX distances. REF, ZQCS, ZQCL, SRE and MRS wait
tRP after the last PRE or PREA of the rank. In self-refresh only SRX is
legal, tCKESR after SRE. Across ranks the data windows (READ from command +
RL, WRITE from command + CWL, four memory clocks each) are tRTRS apart in
command order. WRITE after READ also needs RL + 6 - CWL on any rank. The row
command and the CAS of one clock must not share a bank, and a rank-wide row
command must not share the CAS's rank, because neither answer sees the
other. Loads are registered from ``cfg_i``, so a timing or read DBI change
takes effect one clock later.

Rank-level answers (``prea``, ``ref_cmd``, ``mrs``, ``zq``, ``sre``, ``srx``)
cover the rank's timing only. Bank state, such as an open row before REF, is
the scheduler's and the maintenance unit's concern.

3.5 maint to sched
------------------

``rank_block_o`` stops the scheduler's own ACT, PRE, READ and WRITE to a rank
from the clock it is seen, including stage-2 candidates already registered.
A maintenance command is held on ``maint_cmd_valid_o`` and ``maint_cmd_o``
until ``maint_cmd_ready_i``. The scheduler places it in the row slot on the
phase opposite the read CAS, in the first clock in which it is legal there,
and raises ready in that clock. Ready depends only on the command, its
legality and the read phase, never on the CAS chosen in the same clock. For
MRS, ``{bg[0], bank}`` holds the register number and ``addr`` the opcode. The
maintenance unit precharges a rank with PREA before REF, MRS, ZQ or SRE.

A pending maintenance command also stops the scheduler's own commands to its
rank and every row command of the scheduler. When the two CAS phases differ,
it also holds every WRITE, which would share its phase.

``rank_idle_o`` is set for a rank with no valid entry in either queue.
``queues_empty_o`` is low from the second clock after the clock in which a
burst is written into a queue through the third clock after the clock of its
CAS (its final CAS, not a merge READ). A merge slot holds it low from the
third clock after the merge READ that took the free slot through the clock
after its ``merge_free`` pulse. Both flags are registered and are set after
reset.

3.6 sched, dfi and datapath for reads
-------------------------------------

A READ chosen in clock k pushes its tag into the in-flight FIFO of
``pdc_dfi`` in clock k + 1. The scheduler issues a READ only while
``rd_fifo_ready_i`` is set, which promises room for it.

The PHY returns each burst as two beats, each beat with both phases valid,
in READ order and possibly with idle clocks between beats. A beat on the DFI
in clock c sits in the capture register in clock c + 1 and is presented to the
datapath with the head tag and its beat index. The tag is popped after beat 1.
A beat with no tag in the FIFO is discarded and pulses ``unexpected_rd_o``.

With read DBI off, the datapath routes a captured beat to its port in the
same clock (``rbuf_wr_*``). With read DBI on, it decodes and registers first,
which adds one clock. A port may drive the beat on R in the clock it arrives,
so the last beat reaches RVALID one clock after its DFI valid, or two with
read DBI. A merge READ's beats go into the merge slot, and
``merge_filled_o`` pulses after beat 1 is stored.

3.7 sched, dfi and datapath for writes
--------------------------------------

A WRITE chosen in clock k is on the DFI in clock k + 1 on phase q. Its data
starts at memory clock 2(k + 1) + q + tphy_wrlat + tphy_wrdata, which is
phase 0 of controller clock d. ``dfi_wrdata_en`` is raised from memory clock
2(k + 1) + q + tphy_wrlat for four memory clocks. ``pdc_dfi`` pulses
``wr_fetch_o`` with the tag in clock d - 3 for beat 0 and d - 2 for beat 1
(``WrFetchLead``).

In the fetch clock the datapath drives ``wbuf_rd_en_o`` to the owning port.
The port returns data and strobes in the next clock, the datapath merges the
old bytes from the merge slot, applies the mask or write DBI and registers the
beat, and ``pdc_dfi`` registers it again for the DFI. ``MinWriteDelay`` is the
smallest tphy_wrlat + tphy_wrdata that leaves this lead.

After fetching beat 1 of a burst, the datapath pulses ``wbuf_done_o`` for the
port and slot. The port frees the slot after one pulse per burst of the line.
After fetching beat 1 of a merged WRITE, the datapath pulses
``merge_free_o`` and the merge slot returns to the scheduler.

3.8 csr to every unit
---------------------

``cfg_o`` is registered. The active data modes (``dm_en``, ``wr_dbi_en``,
``rd_dbi_en``) are loaded from bits 10, 11 and 12 of the MR5 image when the
maintenance unit reports an MR5 write done, at init and at a run-time mode
change, so they change only while the controller is quiesced.

4. Request path
===============

4.1 Ports
---------

Each port accepts INCR and WRAP bursts of any legal length and size, narrow
and unaligned. FIXED bursts are answered SLVERR with no memory access, and
their W beats are consumed. AxLOCK is ignored, so an exclusive access is
performed as a normal one and answered OKAY. AxCACHE, AxPROT and AxQOS are
ignored.

An AR is split into lines, and each line takes a read-buffer slot before its
request is sent. An outstanding-transaction table returns data in AR order
per ID, and out of order across IDs, interleaving only at line boundaries.
The real-time port holds at most ``cfg.rt_max_lines`` read lines outstanding.
A WRAP burst that returns to its first line sends one request for that line.
A write keeps the line's slot until the last visit has filled it, and a read
delivers the line's beats in two runs from one slot, whose return visit holds
only a record.
W data fills write-buffer slots, one line each, and B is sent in AW order once
every line of the burst is queued.

Both buffers are one-port RAMs behind ``pdc_ram_1p``. The datapath side wins
every conflict, because its timing is fixed by the DRAM.

4.2 Address map
---------------

The map is selected at run time through ``MAP_MODE``. Fields are packed upward
from bit 6 in the order given below. The burst index sits in column bits
below bit 6 at narrow DQ (address bit 5 at DQ 32, bits 5:4 at DQ 16), the bank
group is two bits on x8, and the rank bit is present only with two ranks.

.. list-table::
   :header-rows: 1

   * - Mode
     - Field order from bit 6 upward
   * - Row-bank-column
     - column, bank, bank group, row, rank
   * - Row-column-bank (reset)
     - bank group, bank, column, row, rank
   * - XOR interleave
     - as row-column-bank, then bank group xor row[BG-1:0] and bank xor
       row[BG+1:BG]

4.3 Hazards
-----------

At most one write per line is queued, so every hazard resolves against one
entry. A read that matches a queued write burst depends on it, is not
eligible for its CAS until that WRITE has issued, and makes the write urgent.
A second write to a queued line stays unanswered in its port buffer until the
queued write has issued its WRITE. A write meeting a queued read needs no
action, because AXI leaves that order free. The read's dependency is settled
in the clock after its queue write, before it can reach stage 2 as a CAS.

5. Scheduling
=============

5.1 Queues and bank table
-------------------------

Each queue holds ``QUEUE_DEPTH`` bursts in flops, with coordinates, tag, class,
age and a row-hit bit. An age matrix gives the oldest entry of any subset. The
bank table holds the open row of every bank. An ACT or PRE updates the row-hit
bits of every entry of its bank, and an entry written in the same clock takes
its row-hit bit from the command.

The stage-2 choice is registered, and every table follows that register one
clock later: the queue valid bits and row-hit bits, the bank table, the
reservations, the merge slots, the direction counters and the queue counts.
A command chosen in clock k therefore reaches the tables at the end of clock
k + 1, and nothing deeper than the DFI command register and this register
follows the choice in clock k.

5.2 Two-stage pick
------------------

Stage 1 finds, per rank and bank group, the best entry ready for a CAS and the
best entry needing a row command, using ``legal_next``, and registers them.
Stage 2 chooses at most one CAS and one row command from the registered
candidates with ``legal_now``. A burst written in the previous clock is also
offered to stage 2 as an ACT-only candidate when its bank is closed.

Stage 1 works from tables that do not yet hold the commands of the last two
clocks. It leaves out every bank that was sent a command two clocks before,
and stage 2 drops every candidate whose bank was sent a command in the
previous clock. A rank-wide command counts for every bank of its rank. The
ACT-only candidate is offered only when its bank was sent no command in the
two clocks before it. The row choice does not wait for the CAS choice of the
same clock. A row winner whose bank has a CAS candidate is dropped for the
clock instead, so the CAS and the row command go to different banks.

Candidates rank by class: the real-time read and the write it depends on,
entries past their age limit, row hits, then age. Stage 2 prefers a CAS to a
bank group other than that of the last CAS, so a stream alternating bank
groups runs at tCCD_S.

Equal candidates in stage 2 take turns, so no bank is starved among them.
The reservation and bank summary flags lag the bank table by one to two
clocks, and the bank table lags the choice by one. A new entry joins its queue
in clock 2, after its ACT-only offer, so a row hit can have its first CAS in
clock 4.

A bank is reserved by the oldest real-time read that needs it, which also
takes the bank from an age holder, or otherwise by an age-expired entry. In
every clock each queue offers its oldest expired entry whose bank is not
reserved, and the offer is registered, so a grant comes one clock after it.
A rank holds at most one age reservation at a time, and when an
expired read and an expired write could both take one rank in the same clock,
the two queues take turns. The reservation lasts until the holder's CAS has
issued.

While a real-time reservation lasts, no other entry issues ACT, PRE or CAS to
the bank, except the write the holder depends on. An age reservation stops the
ACT and PRE of other entries at once, but their CAS only once the open row has
served its run, which is ``MinRun`` (4) CAS or ``RunClocks`` (32) clocks since
its ACT, whichever comes first. An age holder, or the write it depends on,
closes an open row only after that run, or when no entry of the current mode
hits the row. The clock bound ends a run whose hits cannot issue, and it is
short enough that a holder of the other direction prepares its bank within
one direction turn (``TurnClocks``). The
holder's own PRE and ACT are allowed in either direction mode, whatever
entries of the current mode need the bank.

These limits keep an age limit from lengthening the worst wait. Without them,
every bank could hold an age reservation at once, and each holder cut the
row-hit run of its bank to one CAS, so the row changes of every bank were
serialized. One reservation per rank alone still left short limits above the
worst wait with no limit, and a run of ``MinRun`` CAS alone let a holder wait
for hits that could not issue. The limits were chosen by measurement in the
scheduler's unit testbench, which keeps both queues full with reads and
writes spread over four rows of every bank and prints the worst wait from
queue write to CAS of a best-effort burst. The table below gives the largest
of seeds 1 to 3 on the default build, in clocks. The first three columns were
measured before the reservation requests were registered, which now delays a
grant by one clock.

.. list-table::
   :header-rows: 1

   * - Read and write age limits (clocks)
     - One per bank
     - One per rank, ``MinRun`` 8
     - One per rank, ``MinRun`` 4
     - One per rank, ``MinRun`` 4, ``RunClocks`` 32 (chosen)
   * - 256 and 512 (reset)
     - 1049
     - 592
     - 642
     - 650
   * - 0 and 0
     - 1645
     - 584
     - 550
     - 790
   * - 1 and 1
     - 2159
     - 659
     - 594
     - 717
   * - 4095 and 4095
     - 704
     - 646
     - 632
     - 868

No wait reaches a limit of 4095, so the last row is the worst wait with no age
limit. It moves by up to 270 clocks between seeds with the schedule alone,
because the stimulus follows the queue room (593 to 868 clocks in the last
column). The unit testbench fails when a limited worst wait exceeds the worst
wait with no limit by more than a quarter.

5.3 Direction and write drain
-----------------------------

CAS commands come only from the queue of the current mode. Write mode starts
at the high watermark, when an urgent or age-expired write exists, or when no
read is waiting. The mode is registered from ``wq_count_o`` and the queue
flags, so with reads waiting it is set in the clock after ``wq_count_o`` first
reaches ``cfg.wq_high``, unless a real-time read is eligible or an expired
read holds its turn. It ends when the write queue is at or below the low
watermark and a read is waiting. An urgent or age-expired write holds write
mode until its WRITE has issued. A real-time read eligible for its CAS ends
write mode at once. An age-expired read ends write mode after at most
``WriteBurstLimit`` WRITEs, and expired reads and expired writes then take
turns, so neither direction starves. Write mode also ends after ``TurnClocks`` (64) clocks while
an expired read waits, because a write turn may have no WRITE it can issue,
and a read turn is bounded the same way. ``WriteBurstLimit`` is 16. A
real-time read counts as eligible only when its dependency is settled and no
older real-time read holds its bank. Only an entry that may use its bank
under the reservations holds, starts or ends a direction. An expired read ends write
mode at once when every queued write is blocked by a reservation, and an
expired read that waits on a write claims no turn. Row commands may prepare banks for the
other mode when no entry of the current mode needs that bank.

With DM off, a partial write first issues a merge READ into a free merge
slot, in either mode, then its WRITE once the old data is in the slot. A write
that holds a bank reservation, or that the reservation holder depends on, may
take a filled slot from a lower-class write, which repeats its merge READ
later. The owner's class is the one it had in the previous clock, so an owner
that has just joined the top class can still lose its slot once.

6. Timing tracker
=================

The tracker keeps a counter per constraint and target, listed below.

.. list-table::
   :header-rows: 1

   * - Scope
     - Constraints
   * - bank
     - tRCD, tRAS, tRC, tRP, tRTP, write recovery (CWL + 4 + tWR)
   * - bank group
     - tCCD_L, tRRD_L, write-to-read (CWL + 4 + tWTR_L)
   * - rank
     - tCCD_S, tRRD_S, write-to-read (CWL + 4 + tWTR_S), four-activate window,
       tRFC, tMRD, tMOD, tZQCS, tZQinit, tXS, tXSDLL or tDLLK before a READ,
       tCKESR
   * - data bus
     - read-to-write (RL + 4 + 2 - CWL), rank switch (tRTRS)

RL is CL, or CL + 2 with read DBI. An MR0 write with bit A8 set loads the
rank's READ block with tDLLK.

7. Maintenance
==============

After reset the DRAM is held in reset with CKE low until software sets
``CTRL.START``. The maintenance unit then runs the DFI init handshake, keeps
RESET_n low for ``T_INIT_RESET``, releases it, waits ``T_INIT_CKE``, raises
CKE, waits tXPR, writes MR3, MR6, MR5, MR4, MR2, MR1 and MR0, issues ZQCL and
waits for tZQinit and tDLLK before ``STATUS.INIT_DONE``.

Each rank owes one refresh per tREFI. A refresh is issued early while the rank
is idle, up to the pull-in limit, and otherwise postponed up to the postpone
limit, where it becomes forced. A forced refresh blocks the rank, then issues
PREA and REF. ZQCS follows a refresh of the same rank once
``ZQCS_INTERVAL`` refreshes have passed.

A mode-register write goes through a quiesce: admission stops, the queues and
the in-flight reads drain, the ranks are blocked, PREA is issued, the register
is written to every rank, tMOD passes, the data modes switch and admission
restarts. Self-refresh is entered the same way after the drain, with SRE in
place of the register write, and left when ``CTRL.SR_REQ`` clears.
