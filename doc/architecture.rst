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

The units below sit under ``pdc_top``. The types that cross a unit boundary
are defined once in ``pdc_pkg``, except the timing holds and flags that
``pdc_dfi`` and ``pdc_timing`` exchange, which are defined in
``pdc_timing_pkg``.

================  =============================================================
Unit              Contents
================  =============================================================
``pdc_axi_port``  AXI4 slave, line split, read buffer with per-ID order, write
                  buffer, B response, read statistics (one per port)
``pdc_map_arb``   port arbitration with the real-time class, admission, address
                  map, burst split, write-line hazard lookup, queue write
``pdc_sched``     read and write queues, bank table, dependencies, two-stage
                  pick, direction control, age limits, merge-slot allocation
``pdc_timing``    counters for every programmed constraint, legality per bank,
                  command and phase
``pdc_maint``     init, DFI init handshake, mode-register writes, refresh,
                  ZQCS, self-refresh, quiesce
``pdc_datapath``  write fetch, read-modify-write merge, DM mask, write DBI,
                  read DBI, read return routing
``pdc_dfi``       command encoding on two phases, write-data and read-enable
                  timing, read capture with the in-flight tag FIFO, ODT
``pdc_csr``       APB4 registers, configuration struct, status, statistics,
                  interrupt
================  =============================================================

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
after the clock of its CAS. A line is admitted only when its queue has
room for all of its bursts. A read line of a port other than the real-time
port is admitted only if at least ``cfg.rt_reserve`` read entries stay free
after its last burst, that is while ``rq_count_o + cfg.rt_reserve`` is at most
``QUEUE_DEPTH`` less the bursts of one line.

Before a write line is admitted, ``map_arb`` drives its burst-0 address on
``wr_lookup_o`` with ``wr_lookup_valid_o``. ``pdc_sched`` compares it in the
same clock on rank, bank group, bank, row and the column bits above the burst
index with every valid write entry and with the write burst in its allocation
register, which ``map_arb`` wrote in the previous clock and which is not yet a
valid entry. It returns ``wr_lookup_hit_o``. A write whose WRITE was chosen in
the previous clock no longer matches. Every matching entry is urgent in
the next clock, for each clock in which the lookup is presented. ``map_arb``
also compares the line against the write line in its own write stage, up to
and including the clock of its last burst, because the scheduler cannot yet
see it. A lookup in clock k of a line whose last burst left the write stage in
clock k - 1 therefore hits the allocation register. A line that hits is held
or parked as section 4.3 describes.

``map_arb`` also receives ``cas_cmd_o`` of the scheduler and registers the
rank, bank group, bank and column of every WRITE, which is the only use it
makes of that bus.

3.3 sched to timing and dfi
---------------------------

Stage 2 of the pick drives ``row_cmd_o`` and ``cas_cmd_o`` combinationally for
one clock. ``pdc_dfi`` registers them in its command register, so a command
chosen in clock k is on the DFI in clock k + 1 on its ``phase``. The chosen
commands feed only that register: the encoded command, CKE, the timing holds
(section 6.2), the read tag push and the enable, ODT and fetch entries of a
window that starts on the command's own DFI clock. ``pdc_dfi`` exports the
commands of its register (``row_sent_o``, ``cas_sent_o``) and the holds
(``hold_o``), and every later window and ``pdc_timing`` load from them at the
end of clock k + 1.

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
registers only, the timing counters and the DFI command register, so neither
depends on this clock's commands. Section 6 gives the counters and the part
the command register plays.

Every command but MRS and SRX waits tRFC after REF, tZQCS after ZQCS,
tZQinit after ZQCL, tMOD after MRS and tXS after SRX. MRS waits tMRD after
MRS and the same REF, ZQ and SRX distances. REF, ZQCS, ZQCL, SRE and MRS wait
tRP after the last PRE or PREA of the rank. In self-refresh only SRX is
legal, tCKESR after SRE. Across ranks the data windows (READ from command +
RL, WRITE from command + CWL, four memory clocks each) are tRTRS apart in
command order. WRITE after READ also needs RL + 6 - CWL on any rank. The row
command and the CAS of one clock must not share a bank, and a rank-wide row
command must not share the CAS's rank, because neither answer sees the
other. Loads pass two register stages from ``cfg_i``, so a timing or read DBI
change takes effect two clocks later.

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
ahead of its own row command, and raises ready in that clock. Ready depends
only on the command, its legality and the read phase, never on the CAS chosen
in the same clock. It still arrives late, so it only clears the valid
register. The maintenance unit registers it and takes its next step one clock
later, while the command is in the DFI command register. For MRS,
``{bg[0], bank}`` holds the register number and ``addr`` the opcode. After
init, the maintenance unit precharges a rank with PREA before REF, MRS, ZQCS
or SRE. During init every bank is still closed, so MRS and ZQCL go out
without it.

A pending maintenance command also stops the scheduler's own commands to its
rank and every row command of the scheduler. When the two CAS phases differ,
it also holds every WRITE, which would share its phase.

``rank_idle_o`` is set for a rank with no valid entry in either queue, no
burst of that rank in the allocation register and none arriving from the
arbiter in that clock, so the maintenance unit never sees a rank idle in the
clock in which its first request is being allocated.
``queues_empty_o`` is low from the second clock after the clock in which a
burst is written into a queue through the third clock after the clock of its
CAS (its final CAS, not a merge READ). A merge slot holds it low from the
third clock after the merge READ that took the free slot through the clock
after its ``merge_free`` pulse. Both flags are registered and are set after
reset.

3.6 sched, dfi and datapath for reads
-------------------------------------

A READ chosen in clock k pushes its tag into the in-flight FIFO of
``pdc_dfi_rd`` in clock k + 1. The scheduler issues a READ only while
``rd_fifo_ready_i`` is set. Ready is registered and set only while at least
three entries are free, so the READs chosen before it falls still fit when the
push comes one clock later.

The PHY returns each burst as two beats, each beat with both phases valid, in
READ order and possibly with idle clocks between beats. A beat is passed on in
the clock in which it is on the DFI, with the head tag and its beat index, and
no capture register sits in between. The head tag is held in a register in
front of the FIFO and is reloaded from the FIFO or the push when it is popped,
so the tag that steers a beat is driven by a flop. The tag is popped with
beat 1. A beat with no tag in the FIFO is discarded, and ``unexpected_rd_o``
pulses in the next clock.

With read DBI off, the datapath routes the beat to its port in the same clock
(``rbuf_wr_*``) and the port loads it into its R register. With read DBI on,
the datapath decodes and registers the beat first, which adds one clock. The
clocks of a beat that finds R idle are listed below.

=================================  ============  ===========
Event                              Read DBI off  Read DBI on
=================================  ============  ===========
Beat valid on the DFI              c             c
Beat on ``rbuf_wr_*`` at the port  c             c + 1
RVALID                             c + 1         c + 2
=================================  ============  ===========

A merge READ's beats go into the merge slot, and ``merge_filled_o`` pulses in
the clock after beat 1 is stored.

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
``rd_dbi_en``) are loaded from bits 10, 11 and 12 of the MR5 value that was
written to the DRAM, in the clock after the maintenance unit reports that
write done at the end of tMOD. This happens at init and at a run-time mode
change, so the modes change only while the controller is quiesced. A later
write of the MR5 image changes nothing until the next MR5 write to the DRAM.

4. Request path
===============

4.1 Ports
---------

An AR is split into lines, and each line takes a read-buffer slot before its
request is sent. An outstanding-transaction table returns data in AR order
per ID, and out of order across IDs, interleaving only at line boundaries.
The real-time port holds at most ``cfg.rt_max_lines`` read lines outstanding.
A WRAP burst that returns to its first line sends one request for that line.
A write keeps the line's slot until the last visit has filled it, and a read
delivers the line's beats in two runs from one slot, whose return visit holds
only a record. W data fills write-buffer slots, one line each, and B is sent
in AW order once every line of the burst is queued. A FIXED burst sends no
line request. A FIXED write takes no slot, and a FIXED read takes a
read-buffer slot for its record only.

The read side is built from the units below.

=========================  ====================================================
Unit                       Contents
=========================  ====================================================
``pdc_axi_port_rd``        AR handshake, line split, slot choice, line requests
                           and the real-time line limit
``pdc_axi_port_rd_table``  one ``rd_record_t`` per slot, per-ID links, arrival
                           bits, choice of the next waiting visit, slot release
``pdc_axi_port_rd_seq``    the visit on R, beat by beat, and the source of each
                           beat
``pdc_axi_port_rd_out``    two-entry R queue and the R register
=========================  ====================================================

Every R output is driven from the R register. The arrival bit of a beat comes
from the DFI read-valid input late in the clock. The sequencer therefore
computes its events and next state for both values of the bit and selects with
the bit at the end, and the record table uses the events only to gate slot
masks that are decoded early. The slot that holds the beats of the current
visit is registered with the visit, so the buffer probe and the match against
an arriving beat need no record lookup. The table reads the held record and
the arriving record side by side, and the sequencer's active bit picks between
them. A beat that finds the queue empty is loaded into the R register in its
arrival clock. A beat read from the buffer is loaded one clock after the read,
so a visit served from the buffer still streams one beat per clock.

Both buffers are one-port RAMs behind ``pdc_ram_1p``, in two banks by beat
parity (``pdc_axi_port_buffer``). The datapath side wins every conflict,
because its timing is fixed by the DRAM.

4.2 Arbitration and address map
-------------------------------

``map_arb`` starts at most one line per clock, and none while the bursts of
a line are still being written. A read of the real-time port goes first.
Best-effort reads are chosen round-robin, write lines come from the lookup
stage of section 4.3, and a waiting write line takes the start after every
read line. Addresses are decoded with the address map of "Plasencia-DDRC
Interface Specification", section 6. A read line is decoded in the clock of
its start, and a write line in every clock in which it is held in the lookup
or write stage.

4.3 Hazards
-----------

At most one write per line is queued, so every hazard resolves against one
entry. A read that matches a queued write burst depends on it, is not
eligible for its CAS until that WRITE has issued, and makes the write urgent.
A write meeting a queued read needs no action, because AXI leaves that order
free. The read's dependency is settled in the clock after its queue write,
before it can reach stage 2 as a CAS. Reads never enter the write lookup, so
no write line held in ``map_arb`` delays a read.

Write lines reach the queue through two stages of ``map_arb``. The lookup
stage takes one line from the pick among the ports and presents its lookup.
The write stage takes the line when the lookup misses and writes its bursts
into the queue. A lookup hits when the scheduler holds a write of the line or
the write stage holds a line with the same address. A line that hits is
neither queued nor answered.

Each port is in one of three park states: none, parked (waiting for a WRITE of
its line) or released (its WRITE has issued and it waits to be picked again).
A line that is parked or released stays on its port's request channel with
valid set, so that port's later writes wait behind it in the port and B order
is kept. A port joins the ranking of a park-order matrix, behind every ranked
port, in the clock in which its line is first parked or released. It stays
ranked while its line is parked, released or back in the lookup stage, and
leaves the ranking when the line moves to the write stage. A port ranked
ahead of another is older, and every ranked port is older than an unranked
one.

A port waits for the lookup stage when it presents a write line, owns neither
stage and is not parked. The pick fills the lookup stage from the first
non-empty group below, so released lines are served before new ones and the
writes of one line go on in the order of their first lookup.

==================================================  =======================
Group                                               Choice within the group
==================================================  =======================
released ports                                      oldest
waiting ports that are neither parked nor released  round-robin
parked ports, only when the lookup stage is free    oldest
==================================================  =======================

The outcome of a lookup is listed in the next table. A port is ahead of the
line in the lookup stage when it is parked or released on the same line and
is older.

======  ==================================  ===================================
Lookup  Condition                           Line in the lookup stage
======  ==================================  ===================================
miss    admission open, no port ahead,      moves to the write stage
        write stage free in the next clock
miss    admission open, no port ahead,      stays
        write stage busy
miss    a port is ahead, or admission       is released
        stopped
hit     admission open, no other port       stays and is presented again, so
        waits and no port is ahead          the queued write stays urgent
hit     another port waits, a port is       is parked
        ahead, or admission stopped
======  ==================================  ===================================

While admission is open, the pick fills the lookup stage in the clock in
which its line is parked or released. A line that hits is held, and a line
that misses moves on, only while it is the oldest write of its line in
``map_arb``. A miss with a port ahead happens when the WRITE that releases
that port issues in the clock of the pick, before the release is seen. A port
that rewrites one line without pause cannot pass a write of another port
parked on that line, because every rewrite finds the older port ranked ahead
and parks behind it, and the WRITE that releases them both lets the older one
be picked first.

``map_arb`` registers the rank, bank group, bank and column of every WRITE the
scheduler issues and compares them in the next clock with the mapped address
of every parked port, on the column bits above the burst index. A match
releases the port. Its repeated lookup misses if the twin has gone, or parks
the line again, still ranked, while bursts of the twin or a newer write of the
line are still queued. The row is not compared, because the CAS does not
carry it, so a WRITE to the same column of another row releases a port for
nothing and costs one lookup. The mapped addresses of parked ports are taken
from the request channel every clock, so a map change made in self-refresh
applies to them.

No parked line misses the WRITE it waits for. A lookup in clock k sees the
entries valid at the start of clock k, the burst in the scheduler's
allocation register and the line in the write stage, and each of these issues
its WRITE in clock k or later. A WRITE of clock j is compared in clock j + 1
with the park bits, which by then include a line parked in clock k, for every
j at or after k.

The queued write of a parked line is urgent only in the clocks in which a
lookup of its line is presented, so while other ports keep the lookup stage
busy it drains under the watermarks and age limits.

While admission is stopped, ``map_arb`` holds no line that has not started
its queue write. In the first clock of the stop the pick takes no line, the
line in the lookup stage is parked on a hit and released on a miss, and a
line in the write stage whose first burst has not been written is released
as the oldest ranked port. A line whose split has begun finishes it within
three clocks, and its bursts are seen by the scheduler's
``queues_empty_o`` before the drain guard of ``pdc_maint`` runs out. The
maintenance unit therefore needs no busy signal from ``map_arb``, and no line
is admitted or answered between the stop and the restart. WRITEs still
release parked ports during the stop, and released lines are picked first
once admission restarts.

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

Stage 1 ranks the entries of a group by class, the top class first, then
entries past their age limit, then age, and a CAS candidate is always a row
hit. The top class holds every real-time read, every reservation holder, and
the write that either of them depends on. Stage 2 ranks the group candidates
by the same two classes, then prefers a CAS to a bank group other than that of
the last CAS, so a stream alternating bank groups runs at tCCD_S. Equal
candidates in stage 2 take turns, so no bank is starved among them.

The reservation and bank summary flags lag the bank table by one to two
clocks, and the bank table lags the choice by one. A new entry joins its queue
in clock 2, after its ACT-only offer, so a row hit can have its first CAS in
clock 4.

A bank is reserved by a real-time read or by an age-expired entry, and a
reservation is never taken from its holder. In every clock the read queue
offers its oldest real-time read whose bank holds no reservation, and each
queue offers its oldest expired entry while that entry's bank holds no age
reservation. A younger expired entry is never offered in its place. The
offers are registered, so a grant comes one clock after the offer. An expired
entry takes a free bank only while no real-time read is queued for that bank.
A rank holds at most one age reservation at a time, and when an expired read
and an expired write could both take one rank in the same clock, the two
queues take turns. The reservation lasts until the holder's CAS has issued.

An expired entry stays offered while a real-time read holds its bank. In the
clock in which the command register holds the CAS of a real-time holder, an
expired entry offered for the same bank takes the reservation over, even when
its rank already holds an age reservation, as long as this CAS ends at least
the ``cfg.rt_max_lines``-th real-time reservation of the bank since its last
age grant. Every bank counts these ends in its own saturating counter, which
every age grant of the bank clears, whether a handover or a free take. When
both queues offer the bank, they take turns. A real-time read whose bank has
an age holder is not offered, so the real-time reads of other banks still
take their banks, and no other expired entry can take the bank after that
holder.

A real-time read meets at most one age holder between its own queue write
and its CAS. A real-time read of the bank is queued throughout that window,
so no expired entry takes the bank freely in it. At most
``RT_MAX_LINES`` - 1 earlier lines of the port are queued when the read is
written, so the window holds fewer than ``RT_MAX_LINES`` real-time
reservation ends before the read's own. A holder that has the bank when the
read is written cleared the count when it took the bank, so no handover
follows it, and without such a holder at most one handover falls in the
window. Counted from the queue write of an older line the window can hold
more ends, so the bound counts from the read's own queue write.

An offered expired entry whose bank keeps real-time reads queued takes the
bank at the end of at most ``RT_MAX_LINES`` real-time reservations of that
bank, or 2 x ``RT_MAX_LINES`` when the other queue offers the same bank and
has the turn. An entry that finds no real-time read queued takes the free
bank under the rank limit. A queue offers one expired entry at a time, oldest
first, and moves on once it is granted, so an expired entry with k older
expired entries in its queue takes its bank after at most
2 x ``RT_MAX_LINES`` x (k + 1) real-time reservations of the banks concerned.
Free takes add the wait for the rank limit, and earlier holders of the same
bank add their service.

The write that the holder depends on is exempt from both kinds of
reservation. Its ACT, PRE and CAS are never stopped by the reservation, and it
closes an open row under the same rule as the holder. While a real-time
reservation lasts, no other entry issues ACT, PRE or CAS to the bank. An age
reservation stops the ACT and PRE of other entries, but their CAS only once
the open row has served its run, which is ``MinRun`` (4) CAS or ``RunClocks``
(32) clocks since its ACT, whichever comes first. Every CAS to the bank counts
in the run, merge READs and the dependency's WRITE included.

An age holder, or the write it depends on, closes an open row only after that
run, or when no entry of the current mode has a hit that can issue. A hit can
issue when it is a read with no open dependency, a write that needs no merge
or has its old data in its slot, or a merge READ (in either mode) while a
slot is free. The clock bound ends a run whose hits are stopped for other
reasons, such as a bank timing or the other direction, and it is short enough
that a holder of the other direction prepares its bank within one direction
turn (``TurnClocks``). The holder's own PRE and ACT are allowed in either
direction mode, whatever entries of the current mode need the bank.

These gates act on what stage 1 sees. A reservation granted in clock t is in
the holder register from clock t + 1 and in the per-entry flags from clock
t + 2, so stage 2 can still choose an ACT, PRE or CAS of another entry of the
bank up to clock t + 2. The run counters follow the command register, and
stage 1 in clock k sees every CAS chosen up to clock k - 3. After the CAS that
ends a run, other entries can therefore still be chosen in the next three
clocks. A bank is sent at most one command in three clocks, because stage 2
drops a bank sent a command in the previous clock and stage 1 leaves it out
in the clock after. One more CAS therefore fits in those three clocks,
whatever tCCD_L, and the largest run served before the gate closes is
``MinRun`` + 1 (5) CAS.

Waiting for one age holder adds its service once to the real-time bound. The
holder may need the other direction after a full turn of the current one, and
a partial write, or a read whose write needs a merge, adds a merge READ and a
second turn. The holder prepares its bank during the first turn, because its
PRE and ACT are allowed in either direction mode. The table below gives the
added time in memory clocks, at the reset timings with read DBI off,
``TurnClocks`` = 64 and ``RunClocks`` = 32.

==================================  ===  ======================================
Part                                tCK  Expression
==================================  ===  ======================================
First turn, or holder preparation   132  max(2 x (TurnClocks + 2),
                                         2 x (RunClocks + 3) + tRP + tFAW +
                                         tRCD)
Merge READ and its data             35   tCCD_L + RL + 4 + tphy_rdlat
Second turn                         132  2 x (TurnClocks + 2)
Turnarounds                         33   (CWL + 4 + tWTR_L) + (RL + 6 - CWL)
CAS of the holder and of its write  12   2 x tCCD_L
Grant to the real-time read         2    1 controller clock
Total                               346
==================================  ===  ======================================

The real-time read then prepares its bank within the bank preparation that
its own line already counts, as long as the write recovery after the holder's
WRITE (CWL + 4 + tWR, 31 tCK at reset) is no longer than tRAS (36 tCK). Like
the write service term of the bound, the table counts no wait for a merge
slot, which the holder takes under the same rule as the write that a
real-time read depends on.

The write that a real-time read depends on can itself wait for one read turn.
While an expired read claims turns, write mode is entered only once the read
turn is done (section 5.3), and the hold of that write does not end the turn.
The write service of the bound for a same-line hazard therefore includes
2 x (``TurnClocks`` + 2) tCK, 132 at reset, for every real-time line that
has such a write.

No bound on the best-effort wait is derived from the age limits. The rules
make every entry progress, because expired entries take the reservations one
at a time, a holder closes a row after a bounded run and the two directions
take turns of bounded length, but the worst wait under an age limit can be
longer than without one. The scheduler bench (``make unit-sched``, case "Age
limits bound the worst wait") keeps both queues full with reads and writes
spread over four rows of every bank and fails when a best-effort burst waits
longer than 2,000 clocks from queue write to CAS. The worst waits it printed
on the default build are listed below in clocks, for seed 1 of the make
target and seeds 2 and 3 of the same binary. Each row draws its own stimulus,
so the schedule alone moves a worst wait by more than a hundred clocks, and a
margin between two rows is not a property of the design.

==================================  ======  ======  ======
Read and write age limits (clocks)  Seed 1  Seed 2  Seed 3
==================================  ======  ======  ======
256 and 512 (reset)                 489     539     566
0 and 0                             611     522     498
1 and 1                             485     564     580
4095 and 0                          660     651     768
0 and 4095                          548     533     526
4095 and 4095 (no wait reaches it)  562     532     621
==================================  ======  ======  ======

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
write mode at once, except in a write turn taken against a real-time stream,
described below. An age-expired read ends write mode after at most
``WriteBurstLimit`` WRITEs, and expired reads and expired writes then take
turns, so neither direction starves. While an entry of one direction is past
its age limit, every entry of the other direction that may use its bank (a
read also needs its dependency settled) claims turns as an expired entry does.
Write mode also ends after ``TurnClocks`` (64) clocks
while an expired read waits, because a write turn may have no WRITE it can
issue, and a read turn is bounded the same way. ``WriteBurstLimit`` is 16. A
real-time read counts as eligible only when its dependency is settled and no
other entry holds its bank. Only an entry that may use its bank under the
reservations holds, starts or ends a direction. An expired read ends write
mode at once when every queued write is blocked by a reservation, and an
expired read that waits on a write claims no turn. Row commands may prepare
banks for the other mode when no entry of the current mode needs that bank.

A real-time port that keeps its lines in flight without a gap keeps a
real-time read eligible in nearly every clock, and would hold every write
back for as long as it streams. Direction control therefore counts the
real-time CAS since the last write turn taken against a real-time read, up to
``cfg.rt_max_lines`` lines (one CAS per burst of a line). Once the count is
full and an age-expired write waits, or the write queue is at or above
``cfg.wq_high``, write mode starts although a real-time read is eligible, and
the count is cleared. The real-time read does not end this turn. It ends like
any other turn, after ``WriteBurstLimit`` WRITEs, after ``TurnClocks`` clocks,
at the low watermark or when no write is left. Two such turns are at least
``cfg.rt_max_lines`` real-time lines apart. When the stream pauses, no
real-time read is eligible and write mode starts under the ordinary rules.

A real-time read waits behind at most ``RT_MAX_LINES`` - 1 earlier lines of
its port, so at most one such turn falls between its AR and its CAS. The
table below gives the term that this turn adds to the real-time bound, in
memory clocks at the reset timings.

========================  ====================  ===
Part                      Expression            tCK
========================  ====================  ===
Write turn                2 x (TurnClocks + 2)  132
Write-to-read turnaround  CWL + 4 + tWTR_L      23
Total                                           155
========================  ====================  ===

The read-to-write turnaround at the start of the turn is counted in its
``TurnClocks``. The real-time holder prepares its bank during the turn,
because its PRE and ACT are allowed in either direction mode, and writes of
other entries do not touch a bank under a real-time reservation. The turn is
bounded by ``TurnClocks`` alone, because ``WriteBurstLimit`` WRITEs with row
changes can take longer.

A write behind a real-time stream waits until it passes its age limit
(``cfg.wr_age_limit``) or the write queue reaches ``cfg.wq_high``. From then
on it gets a write turn after at most ``RT_MAX_LINES`` real-time lines, each
within the per-line term of the real-time bound (tRC plus one hazard write
service). The wait for one turn is therefore RT_MAX_LINES x (tRC + hazard
write service) + 155 tCK, which is 1,175 tCK (588 clocks) at the reset
timings with the hazard write service of 204 tCK that the real-time bound
counts, plus a maintenance window and an age holder's service when they fall
in it. A turn serves up to ``WriteBurstLimit`` WRITEs, and fewer when
``TurnClocks`` ends it, so a write waits for its age limit and then for one
such interval per turn that it needs.

The scheduler bench (``make unit-sched``, case "Writes behind a real-time
stream") streams real-time reads to two banks with four always queued, while
24 writes to two other banks pass an age limit of 64 clocks. Every write must
issue within its age limit and, for each of three turns, four real-time lines
of 80 clocks and one turn with its turnarounds (1,264 clocks). The worst
write wait it printed is 148 clocks on seeds 1 to 3 of the default build.

With DM off, a partial write first issues a merge READ into a free merge slot,
in either mode, then its WRITE once the old data is in the slot. A write that
holds a bank reservation, or that a reservation holder depends on, may take a
filled slot from any other write, whatever its age or class, and that write
repeats its merge READ later. These privileged writes never take a slot from
one another, so two of them cannot trade a slot without end, and each of them
owns its bank, so it can always issue its WRITE. Other writes of the top class
wait for a free slot. Protecting every write of the top class would deadlock
once all slots belong to writes whose rows another holder keeps closed. The
owner's privilege is the one it had in the previous clock, so an owner that
has just become privileged can still lose its slot once. Stage 1 sees the
registered slot states, and stage 2 also sees the command in its own
register, so a slot is never taken in the clock in which its WRITE, or a
merge READ into it, has just been chosen.

6. Timing tracker
=================

6.1 Counters
------------

The tracker keeps a counter per constraint and target, listed below.

==========  ===================================================================
Scope       Constraints
==========  ===================================================================
bank        tRCD, tRAS, tRC, tRP, tRTP, write recovery (CWL + 4 + tWR)
bank group  tCCD_L, tRRD_L, write-to-read (CWL + 4 + tWTR_L)
rank        tCCD_S, tRRD_S, write-to-read (CWL + 4 + tWTR_S), four-activate
            window, tRFC, tZQCS, tZQinit, tMOD, tMRD, tXS, tXSDLL or tDLLK
            before a READ, tCKESR, the largest tRAS, tRTP and write recovery of
            its banks for PREA, tRP of its last PRE or PREA
data bus    read-to-write (RL + 4 + 2 - CWL), rank switch (tRTRS)
==========  ===================================================================

RL is CL, or CL + 2 with read DBI. An MR0 write with bit A8 set loads the
rank's READ hold with tDLLK.

Each counter is a ``pdc_timing_count``, loaded by one kind of command with
one distance T. The counters of a bank sit in ``pdc_timing_bank`` and those of
a rank in ``pdc_timing_rank``. A counter is loaded from the DFI command
register, one clock after the issue clock of its command. For a command on
phase q it takes T + q - 4, floored at zero, and counts down by two each
clock, saturating at zero. A command on phase p is then legal against the
counter when the count is at most p in this clock, or at most p + 2 in the
next. Each counter gives these four answers for its next count, and the
tracker combines them per command, bank and phase and registers the result,
so its answers start from flops. A later load of a counter is never below
what is left of an earlier one, so no counter compares before it loads. The
four-activate window is a shift of four counters, one per ACT of the rank.

6.2 Command register
--------------------

The counters hold every command issued two or more clocks before the current
one. The only other command that can break a constraint is the one issued in
the previous clock, which is in the DFI command register. Against a register
command on phase q, a command on phase p is 2 + p - q memory clocks later in
this clock and 4 + p - q in the next. The pair breaks distance T when
T + q - 2 > p, or T + q - 2 > p + 2 for the next clock. These flags are
registered from ``cfg_i`` for every distance, register phase and answer.
``pdc_timing_hold`` sits in ``pdc_dfi`` beside the command register. It
selects the flags by the op and phase of each chosen command, qualifies them
by the command's rank, and registers them as holds per rank with one-hot bank
and bank-group targets. ``pdc_timing_mask`` then clears the registered
answers where a hold hits, in about four gates.

The answers are exact because legality is a conjunction of bounds on the
distance between two commands, and the counters and the register command
together cover every earlier command. Two rules are not such bounds. tFAW
looks four ACTs back, so with an ACT in the register the third ACT in the
counters decides, and the rank gives its next-clock answer to the hold
decode. Self-refresh is a state, so a register SRE allows only SRX, tCKESR
after it, and a register SRX ends the state before its counters are loaded.

A register command blocks every command it constrains only where the distance
is at least four memory clocks, which is two clocks. The timing registers
accept every value of their fields (section 11.2 of "Plasencia-DDRC Interface
Specification"), so tCCD_S, tRRD_S, tRCD, tRP, tRTP, tCKESR and the other
fields can be programmed below four, and so can the derived distances. At the
reset timings the write-to-read rank switch, CWL + 4 + tRTRS - RL, is already
two memory clocks. The flags therefore decide every pair, which keeps the
answers exact at every accepted value.

7. Maintenance
==============

``pdc_maint`` is one sequencer that runs the init, refresh, quiesce and
self-refresh sequences of "Plasencia-DDRC Interface Specification", section
10, and a refresh unit (``pdc_maint_refresh``) that keeps the refresh count of
each rank. Every wait counts memory clocks, two per clock. The handshake with
the scheduler is registered, so each step of a sequence starts one clock after
the scheduler accepted the previous command. After init every REF, MRS and
SRE is preceded by PREA to its rank.

The refresh count of a rank is signed. It grows by one at each tREFI tick and
falls by one at each REF, so a negative count is a pulled-in credit. A refresh
is forced at the postpone limit (eight with refresh disabled), and requested
while refresh is enabled, the rank is idle and the count is above minus the
pull-in limit. A requested refresh starts only in a clock in which its PREA is
legal, because a pending maintenance command stops every row command of the
scheduler and would hold the other rank's traffic for up to tRFC. A rank
counts ticks until its CKE register falls at SRE, and a credit it holds then
is kept through self-refresh. The tREFI timer runs until the last rank's CKE
falls and restarts after the last SRX. It reloads from three registered
values, tREFI - 2, tREFI - 1 and tREFI, chosen by what is left in the timer at
the tick, so no adder sits in front of it. The ZQCS due flag of a rank is
registered and is computed ahead for each next count.

In the run state a forced refresh goes ahead of a quiesce, and a quiesce
ahead of an idle-rank refresh. A forced refresh is also taken during the
drain of a quiesce. The drain waits for ``queues_empty_o`` and the in-flight
read FIFO only after a guard of seven clocks, because a line whose split has
begun is still being written into the queue and the flags are registered
(section 4.3).

The self-refresh entry starts once the drain has ended and every rank has
taken its PREA. It then finishes one rank at a time, lowest first. In every
clock in which no command of the entry is pending, the sequencer looks again
at ``SR_REQ``, the rank's count and its ZQCS flag, and picks at most one
command. ZQCS comes first when the rank's last REF completed a ZQCS interval,
then REF while the rank owes a refresh, then SRE. A command is picked only in
a clock in which the tracker answers it legal on either phase. Nothing else
issues during the entry, so it is still legal on the maintenance phase in the
next clock, and the scheduler takes it there. The waits for tRP, tRFC and
tZQCS are therefore spent before the choice, never in the scheduler. After
the rank's SRE the sequencer moves to the next rank, and after the last it
sets ``SR_ACTIVE``.

If ``SR_REQ`` is clear while rank 0 has not taken SRE, the entry is
abandoned. The ranks are unblocked and admission restarts, and the command
already taken completes. The quiesce PREAs before the entry are chosen the
same way, each only once it is legal and while a self-refresh or
mode-register request is still pending, so a clear during the last WRITE's
recovery also stops the quiesce. An abandoned entry drops a ZQCS that was
still waiting for the tRFC of its REF, and that ZQCS follows the rank's next
REF instead.

The clocks from the choice of an SRE to the stop of the rank's count are
listed below.

=====  ===========================================================
Clock  Step
=====  ===========================================================
t      SRE chosen
t + 1  SRE taken by the scheduler
t + 2  SRE on the DFI and accepted by the sequencer
t + 3  CKE register low, the rank counts no more ticks
=====  ===========================================================

A tick in clocks t to t + 2 would be owed at SRE or counted after it, so SRE
is not chosen while the timer holds six memory clocks or fewer. The sequencer
waits for the tick, which then makes a refresh owed or uses up a credit, so
no rank owes a refresh when its count stops. A rank in self-refresh counts no
ticks while a later rank finishes its entry.

8. Budgets
==========

The pipeline below gives the target of "AR handshake to ACTIVATE in at most
3 clocks" for a read to an idle bank. Clock 1 holds no hazard compare and no
ranking. The compare with the write queue runs in clock 2 beside the ACT
choice and only sets the dependency of the new entry.

=====  ========================================================================
Clock  Stage
=====  ========================================================================
0      AR handshake
1      line request, arbitration, address map and queue request, closed-bank
       lookup into the scheduler's allocation register
2      ACT-only candidate chosen by stage 2 with ``legal_now``, queue write
       with the settled dependency and row-hit bit
3      ACTIVATE on the DFI
=====  ========================================================================

A returned beat reaches RVALID one clock after its DFI valid, or two with
read DBI (section 3.6). One burst enters the queues per clock and holds the
data bus for two clocks, so admission has twice the bus rate. The terms of the
real-time bound that the scheduler adds are the age holder's service of
section 5.2 and the write turn of section 5.3. The README derives the whole
bound from the reset timings.
