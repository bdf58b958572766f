===============================================================================
Plasencia-DDRC Protocol Models
===============================================================================

1. Design
=========

Two Murphi models check the ordering rules of the controller. The first
(``dv/model/pdc_hazard.m``) follows the messages of the same-line hazard
protocol between the ports, ``pdc_map_arb``, the queues and the DRAM. The
second (``dv/model/pdc_pick.m``) steps the two-stage pick of ``pdc_sched`` one
controller clock at a time, with every table the pick reads and writes. Both
are run by ``make model`` with rumur, whose C output is compiled with
``-O2 -mcx16``. Fields of idle entries are undefined in both models to keep
the state space small.

2. Hazard protocol model
========================

2.1 Scope
---------

The model has two ports and one 64-byte line split into two byte lanes. A full
write sets both lanes, and a partial write sets lane 0 only. DM is off, so a
partial write issues a merge READ into the single merge slot and its WRITE
fills lane 1 from the slot. Each port presents reads and writes on separate
channels and has two write-buffer lines. The write path of ``pdc_map_arb``
holds a lookup stage and a write stage, and its lookup compares the write
queue, the scheduler's allocation register and the line in the write stage.
The queue of the model stands for the valid entries and the allocation
register together, because a burst is seen by the lookup from the clock after
its queue write in both. A line whose lookup hits stays in the lookup stage
while no other port waits and no older write of its line is parked or
released, and is parked otherwise. A line that misses with an older write of
its line parked or released gives way and is released. Parked and released
ports are ranked in the order of their first park. Every WRITE releases the
parked ports, released ports are taken back into the lookup stage first,
oldest first, and a parked port, oldest first, when no other port waits. B
is sent at the queue write.
A read that meets a queued write takes a dependency on it. The scheduler
issues any eligible command in any order, and READ data is captured at the
READ and returned in order.

The run sizes are listed below.

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
     - Meaning
   * - ``PORTS``
     - 2
     - AXI ports
   * - ``WRITES``
     - 3
     - write transactions in a run, over all ports
   * - ``READS``
     - 2
     - read transactions in a run, per port
   * - ``QUEUE``
     - 2
     - write-queue entries, one more than the rule allows, so a second
       queued write is seen
   * - ``FLIGHT``
     - 3
     - in-flight read tags

2.2 Checks
----------

A message that the receiving state does not expect stops the run with an
error. This covers read data for a port that is not waiting, merge data with
no merge READ open, a WRITE of a write that is not queued and a partial WRITE
without its merge data. The properties are listed below.

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - Read data
     - Every lane returns the write answered (B sent) before the AR, or a
       write placed at the DRAM after it. Reset data is allowed only when no
       write to that lane was answered before the AR.
   * - Write order
     - A WRITE never reaches the DRAM ahead of a write answered before its AW.
   * - One write per line
     - At most one write of the line is in the write queue.
   * - Merge slot
     - The merge slot belongs to a queued partial write.
   * - Parking
     - A parked write is presented on its port and is in neither stage.
   * - Park order
     - No write is queued while a write of another port that was parked or
       released at its first lookup is still unqueued.
   * - Progress
     - From every reachable state, a state with every transaction finished
       is reachable (rumur ``liveness``).

2.3 Decisions
-------------

The read check takes its set of answered writes at the AR, and counts a write
as answered when it is written into the queue. This is stricter than the AXI
rule, which counts a write only once its B has reached the master. Two lanes
are enough to tell a merged partial write from a full one, and one line is
enough because every hazard is per line. The lookup and the queue write of
the write stage are evaluated on the state of the same clock, so the line in
the lookup stage can move up in the clock in which the write stage writes its
last burst.

The model releases parked ports in the rule of the WRITE itself, where the
RTL compares the registered WRITE one clock later. A port that parks in the
clock of the WRITE is released by it in the RTL, which in the model is the
order in which the parking rule fires before the WRITE. Parking and the
pick of the waiting port are two rules, where the RTL does both in one clock,
so the model also reaches the state between them. The park-order check
compares against the writes that were parked or released when a write first
entered the lookup stage, which is the order the ranking keeps. With one line, every WRITE
is to the parked line, so the release on a WRITE to the same column of
another row, which only repeats a lookup, is not modelled.

2.4 Omissions
-------------

The model leaves out the address map, the burst split, arbitration and the
real-time reserve, which change the order of events but not the rules. It
leaves out the stop of admission, in which ``pdc_map_arb`` sends every
unstarted line back to its port, because no line is then looked up or
queued. The map_arb unit bench checks the stop with a held line. It
leaves out DM on, because partial writes then need no merge, and the taking of
a filled merge slot by a reserved write, because that needs two queued lines.
The scheduler's choice is free, so direction and bank rules are in the pick
model instead. Every run is finite, so the liveness property cannot show a
parked write starved by an endless write stream from other ports. The park
order check shows the first overtaking of such a starvation instead, and the
bound on the answer under an endless same-line stream is checked by the
map_arb unit bench.

3. Pick pipeline model
======================

3.1 Scope
---------

The model has one rank with two banks in two bank groups, two rows per bank,
two read-queue entries and two write-queue entries. Each row holds one line,
so a read and a write to the same bank and row collide. One step of the model
is one controller clock, in which stage 2 chooses from the stage-1 registers,
the ACT-only candidate of the entry written in the previous clock is offered,
the tables are updated, stage 1 registers new candidates from the state at the
start of the clock, and ``pdc_map_arb`` may write one request. The timing
tracker is free to refuse every CAS or every row command in any clock, and any
entry may pass its age limit in any clock.

The state is listed below.

.. list-table::
   :header-rows: 1

   * - Table
     - Contents
   * - Queue entries
     - bank, row, real-time class, age-expired, row-hit bit, written last
       clock, dependency settled, dependency (write slot), request number
   * - Bank table
     - open row of every bank
   * - Stage-1 registers
     - per bank group, a read CAS, a write CAS and a row command candidate
   * - Stage-2 history
     - banks commanded and entries issued in the previous clock, bank group of
       the last CAS, reservation holders of the previous clock
   * - Direction
     - write mode, WRITEs since write mode began, expired-read turn

3.2 Rules modelled
------------------

The model applies the rules of the microarchitecture sections 5.1 to 5.3 as
follows.

.. list-table::
   :header-rows: 1

   * - Rule
     - Model
   * - Row-hit bits
     - ACT and PRE update every entry of the bank in their clock, and an entry
       written in that clock takes its bit from the command.
   * - Dependency
     - A read compares the write queue of its first clock and settles at the
       end of it. A write that issues its WRITE in that clock is left out.
       The WRITE clears every settled dependency on it.
   * - Stage-2 kill
     - A candidate is dropped if its entry issued, or its bank was sent any
       command, in the previous clock.
   * - One bank per clock
     - The row command never goes to the bank of the CAS of the same clock.
   * - ACT-only candidate
     - Offered when its bank is closed and was not commanded in the previous
       clock, under the bank reservation.
   * - Reservation
     - Held by the oldest real-time read of the bank, else by its oldest
       expired entry. Only the holder and the write it depends on may issue
       ACT, PRE or CAS to the bank. The holder's row command is allowed in
       either mode.
   * - Row commands
     - An entry of the other mode may prepare a bank only when no entry of the
       current mode is in it, and a PRE waits while an entry of the current
       mode hits the open row.
   * - Direction
     - Write mode starts with a full write queue, an urgent or expired write,
       or no read waiting. It ends for an eligible real-time read, for an
       empty write queue, for a waiting read once no write holds it, and for
       an expired read after ``BURST_LIMIT`` WRITEs.

The model follows the pick as it was before the stage-2 choice was registered
and before the age reservation was limited to one per rank. The following
rules of the microarchitecture are not in it, so its result does not cover
them:

- the registered stage-2 choice, and tables that follow it one clock later;
- stage 1 leaving out the banks commanded two clocks before;
- one age reservation per rank, with turns between an expired read and an
  expired write;
- the row-hit run (``MinRun`` and ``RunClocks``) and the hits that can issue;
- merge slots and the slot taken by a write of the top class;
- the turns claimed by free entries while the other direction has an expired
  entry, and the ``TurnClocks`` limit.

3.3 Checks
----------

The properties are listed below. Each is checked in every clock.

.. list-table::
   :header-rows: 1

   * - Property
     - Rule
   * - Bank state
     - No CAS to a closed bank or to another row, no ACT to an open bank and
       no PRE to a closed bank.
   * - Single issue
     - A CAS names an entry that is still in its slot and has not issued.
   * - Dependency
     - No READ issues before the WRITE of the line that was queued at its
       queue write. A settled dependency names that write's slot.
   * - Row-hit bits
     - Every row-hit bit equals the bank table.
   * - Reservation
     - A reservation seen by stage 1 in the previous clock lets no command
       of another entry into its bank.
   * - Direction
     - A CAS comes from the queue of the current mode.
   * - Progress
     - No state other than the drained one stutters (rumur deadlock
       detection, ``stuttering``).

3.4 Decisions
-------------

The reservation holder and the candidate rank use request age across both
queues, where the RTL uses its age counts. Stage 1 treats every command as
legal in the next clock, so ``legal_next`` is not modelled, and stage 2 draws
legality once for all CAS and once for all row commands. A PRE is held back by
a row hit of the current mode, except for the reservation holder, which
section 5.2 leaves open. ``BURST_LIMIT`` is 1.

3.5 Omissions
-------------

The model leaves out merge READs and merge slots, refresh and the rank block,
a second rank, urgency raised by a held write lookup (it acts as the urgency
of a dependent read), the watermark registers (the high watermark is a full
queue and the low one is empty) and more than three requests in a run. The
stuttering check finds a pipeline that stops. It does not find a cycle of
useless commands, because the run with a rumur ``liveness`` property did not
finish within five minutes. The ACT-only candidate obeys the bank
reservation, but in this model a registered row candidate always wins over
it, so removing that rule leaves the state space unchanged and the rule is
not checked here.

4. Findings
===========

4.1 Results
-----------

The results of the last ``make model`` run are listed below. Each verifier
ran on two threads of a shared eight-core machine under a load average of
about 9 to 14, so the times are longer than on an idle machine. The same run
found every counterexample of section 4.2.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - ``pdc_hazard``
     - 4,376,941
     - 11,268,144
     - 126 s
     - no error
   * - ``pdc_pick``
     - 261,685
     - 3,979,308
     - 86 s
     - no error

4.2 Counterexamples
-------------------

Every switch at the top of a model that is listed below guards one rule.
``make model`` clears each switch in turn and requires a counterexample, so
each row is also a check that the model can see the fault. Rows 5 and 6 were
found in the direction rules as first written, and their fixes are in the
pick model. Clearing ``TURN_NEEDS_BANK`` replays row 5 only, because row 6
was found after the first half of that fix.

.. list-table::
   :header-rows: 1

   * - No.
     - Switch cleared
     - Property broken
   * - 1
     - ``WRITE_HOLD`` (hazard)
     - one write per line
   * - 2
     - ``IN_SPLIT_COMPARE`` (hazard)
     - one write per line
   * - 3
     - ``READ_DEPENDS`` (hazard)
     - read data
   * - 4
     - ``KILL_STALE`` (pick)
     - bank state (ACT to an open bank)
   * - 5
     - ``TURN_NEEDS_BANK`` (pick), first case
     - progress
   * - 6
     - ``TURN_NEEDS_BANK`` (pick), second case
     - progress
   * - 7
     - ``HIT_FROM_COMMAND`` (pick)
     - row-hit bits
   * - 8
     - ``DEP_MASK_ISSUING`` (pick)
     - dependency
   * - 9
     - ``RETRY_LOOKS_UP`` (hazard)
     - park order, which the search reaches before one write per line
   * - 10
     - ``PARK_ORDER`` (hazard)
     - park order

4.3 Test cases
--------------

Each counterexample is given below as a command sequence that a testbench can
replay without a seed. Addresses are one line L in bank B, row R, unless
another bank or row is named.

1. Port 0 writes L (full) and port 1 writes L (full) in the same clock. The
   second write must stay unanswered until the first has issued its WRITE.
   Without the hold both are queued.
2. As case 1, with the second write presented so that its lookup falls in the
   clock in which the first is in the write stage of ``pdc_map_arb``. The
   compare against the write stage holds it. A lookup in the clock after the
   last burst is held by the scheduler's allocation register instead. The
   map_arb unit bench replays this case with the second write presented from
   0 clocks up to two clocks more than the bursts of one line after the
   first, which reaches the clock after the last burst, and with the second
   address differing only above the build's capacity.
3. Port 0 writes L and receives B. Port 1 then reads L. The read must return
   the new data, so its READ must follow the WRITE.
4. A read of closed bank B is written in clock k - 1. In clock k its ACT-only
   candidate opens B, and stage 1 in the same clock registers an ACT for the
   same entry from the state at the start of the clock. Without the kill rule
   that candidate issues a second ACT to the open bank in clock k + 1.
5. Reads E1 and E2 and then write E3, all to L, are queued. All three pass
   their age limit. E1 reserves B, E3 holds write mode, and no WRITE can issue
   while E1 holds the bank, so write mode never ends. The fix lets only
   entries that may use their bank hold or end a direction, and lets an
   expired read end write mode at once when every queued write is blocked by
   a reservation.
6. Write W0 to bank 0, write W1 to L, then a real-time read of L, which
   depends on W1. All pass their age limits. After one WRITE the expired
   read claims its turn and holds read mode, but it waits on W1, which needs
   write mode. The fix drops the turn of an expired read that has an open
   dependency.
7. A PRE to B issues in clock k while a read of the old row of B is written
   into the queue. The new entry must take row-hit 0 from the PRE, not 1 from
   the bank table, or its READ issues to a closed bank.
8. A read of L is written in clock k while the write of L is queued. The WRITE
   issues in clock k + 1, the clock in which the read's dependency settles. If
   the settle ignores the issuing WRITE, the read waits for a slot that has
   been freed, and hangs or waits on an unrelated write.
9. Port 0 writes L (full) and it is queued. Port 0 and port 1 then both write
   L. The lookup of port 0 hits and parks it because port 1 waits, and the
   lookup of port 1 hits and holds. The WRITE of the queued line releases
   port 0, and the line of port 1 moves on and is queued. If the released
   write skipped its repeated lookup, it would be queued as a second write of
   L. The map_arb unit bench replays this case with two to four ports and
   requires exactly one answer for each WRITE of the line.
10. Port 0 writes L (full) and it is queued as T0. Port 0 then presents A1
    of L and port 1 presents P1 of L. The lookup of P1 hits T0 and parks it
    because port 0 waits. A1 takes the lookup stage and hits T0. Without the
    park order A1 is held because no port waits, the WRITE of T0 releases
    port 1, and A1 moves on and is queued while P1 is still unqueued. Repeated
    for every later rewrite of L by port 0, P1 is never answered. With the
    park order, A1 parks behind P1, and P1 is queued first. The map_arb unit
    bench replays this case with one port rewriting L without pause and
    requires the single write of the other port to be answered before three
    rewrites.
