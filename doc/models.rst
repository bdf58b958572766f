===============================================================================
Plasencia-DDRC Protocol Models
===============================================================================

1. Design
=========

Two Murphi models check the ordering rules of the controller. The hazard model
(``dv/model/pdc_hazard.m``) follows the messages of the same-line hazard
protocol between the ports, ``pdc_map_arb``, the queues and the DRAM. The pick
model (``dv/model/pdc_pick.m``) steps the two-stage pick of ``pdc_sched`` one
controller clock at a time, with every table the pick reads and writes.
``make model`` runs the hazard model in two configurations (section 2.1) and
the pick model in eight (section 3.1), each with rumur on one thread, and
compiles the C that rumur emits with ``-O2 -mcx16``. Every configuration is
cut to be checked within about two minutes on one core. Fields of idle entries are
undefined to keep the state space small.

Each rule that a counterexample showed is guarded by a switch at the top of
its model. The shipped models set every switch, and ``make model`` clears
each in turn and fails unless the run then gives a counterexample. Each
counterexample and the test that covers it are given in section 4.2.

2. Hazard protocol model
========================

2.1 Scope
---------

The model has two ports and one 64-byte line of two byte lanes. A full write
sets both lanes and a partial write lane 0 only. DM is off, so a partial
write issues a merge READ into the single merge slot and its WRITE fills
lane 1 from the slot. Each port presents reads and writes on separate
channels and has two write-buffer lines. The write path of ``pdc_map_arb``
holds a lookup stage and a write stage, and the lookup compares the write
queue, the scheduler's allocation register and the line in the write stage.
The queue of the model stands for the valid entries and the allocation
register together, because the lookup sees a burst from the clock after its
queue write in both.

A line whose lookup hits is held while no other port waits and no older write
of its line is parked or released, and is parked otherwise. A line that
misses while an older write of its line is parked or released gives way and
is released. Ports are ranked in the order of their first park, every WRITE
releases the parked ports, and released ports re-enter the lookup first. B is
sent at the queue write. A read that meets a queued write depends on it. The
scheduler issues any eligible command in any order, and READ data is
returned in order. The run sizes of ``pdc_hazard`` are listed below.

=============  =====  =========================================================
Constant       Value  Meaning
=============  =====  =========================================================
``PORTS``      2      AXI ports
``WRITES``     3      write transactions in a run, over all ports
``READS``      2      read transactions in a run, per port
``BUFFER``     2      write-buffer lines per port
``QUEUE``      2      write-queue entries, one more than the rule allows
``FLIGHT``     3      in-flight read tags
=============  =====  =========================================================

The second run, ``pdc_hazard_stream``, sets ``STREAM`` and lets three ports
write the line for ever. A write number is taken again once its write is
done, so ``WRITES`` = 3 bounds the writes in flight, not the run. This run
has no reads and keeps no data, so it checks the write path, parking and
progress only.

2.2 Checks
----------

A message that the receiving state does not expect is an error, such as read
data for a port that is not waiting, merge data with no merge READ open, a
WRITE of a write that is not queued or a partial WRITE without its merge
data. The properties are listed below.

==================  ===========================================================
Property            Rule
==================  ===========================================================
Read data           Every lane returns the write answered before the AR or a
                    write placed at the DRAM after it, and reset data only
                    when no write to the lane was answered before the AR.
Write order         A WRITE never reaches the DRAM ahead of a write answered
                    before its AW.
One write per line  At most one write of the line is in the write queue.
Merge slot          The merge slot belongs to a queued partial write.
Parking             A parked write is presented on its port and is in neither
                    stage.
Park order          No write is queued while a write of another port that was
                    parked or released at its first lookup is unqueued.
Overtaking          In ``pdc_hazard_stream``, after its first lookup a write is
                    passed by at most ``PORTS`` - 1 writes of other ports, the
                    one ahead of it in the write path and one parked before it
                    by every other port.
Progress            From every state, a state with every transaction finished
                    is reachable (rumur ``liveness``).
==================  ===========================================================

2.3 Decisions
-------------

A write counts as answered once it is written into the queue, which is
stricter than AXI and is the rule of section 5.3 of "Plasencia-DDRC Interface
Specification". Two lanes tell a merged partial write from a full one, and
one line is enough because every hazard is per line.

The lookup and the queue write are evaluated on the state of one clock, so
the line in the lookup stage can move up in the clock in which the write
stage writes its last burst. The model releases parked ports in the rule of
the WRITE itself, where the RTL compares the registered WRITE one clock
later, so a port that parks in the clock of the WRITE is released by it.
Parking and the pick of the waiting port are two rules, where the RTL does
both in one clock, so the model also reaches the state between them. These
rules and the park order that case 10 required are stated in section 4.3 of
"Plasencia-DDRC Microarchitecture".

2.4 Omissions
-------------

The model leaves out the address map, the burst split, arbitration and the
real-time reserve, which change the order of events but not the rules. It
leaves out the stop of admission and DM on. With one line, the release on a
WRITE to the same column of another row is not modelled. The scheduler's
choice is free, so the direction and bank rules are in the pick model. The
endless stream of ``pdc_hazard_stream`` has at most three writes in flight
over three ports, because a fourth write number makes the run exceed five
minutes. Its progress property asks only that an idle state stays
reachable, which does not rule out starvation, so the overtaking bound is
what shows that a parked write is answered under an endless stream. The
map_arb unit testbench checks the admission stop with a held line and the
answer under an endless same-line stream.

The model does not check the rule for taking a filled merge slot (section
5.3 of "Plasencia-DDRC Microarchitecture"). With one line at most one write
is queued, so its single slot is never contested, and it has no banks, rows
or reservations, so no write is privileged. The pick model has the
reservations but no merge slots (section 3.5). The case that the rule must
handle needs one merge slot and four requests to one bank. Partial write W1
of row 1 fills the slot, partial write W2 of row 0 has none, a real-time
read of the line of W1 is queued, and a real-time read of the line of W2
holds the bank with row 0 open. If every write that a real-time read depends
on kept its slot, W2 could never take the slot and W1 could never reopen
row 1, so nothing would issue again.

3. Pick pipeline model
======================

3.1 Scope
---------

The model has one rank with two banks in two bank groups, up to two rows per
bank, and two read-queue and two write-queue entries. Each row holds one
line, so a read and a write to one bank and row collide. ``RT_MAX_LINES`` is
2, the smallest value at which a real-time reservation can end without a
handover. ``make model`` runs the model in the eight configurations below,
which ``dv/model/model.mk`` makes by editing the constants at the top of the
model. Bank 1 is the side bank of the cuts.

===================  ==========  =============  ========  ===================================
Run                  Banks used  Rows per bank  Requests  Cut
===================  ==========  =============  ========  ===================================
``pdc_pick``         2           1              3
``pdc_pick_rows``    1           2              3
``pdc_pick_bank``    1           1              6
``pdc_pick_mixed1``  2           2, 1           3         bank 0 takes row 0 and then row 1,
                                                          bank 1 takes request 1
``pdc_pick_mixed2``  2           2, 1           3         as above, bank 1 takes request 2
``pdc_pick_mixed3``  2           2, 1           3         as above, bank 1 takes request 3
``pdc_pick_limit``   2           1              5         ``RT_MAX_LINES`` = 1, bank 1 takes
                                                          a write as request 1, bank 0 reads
``pdc_pick_run``     1           2              3         ``MIN_RUN`` = 2
===================  ==========  =============  ========  ===================================

``pdc_pick_bank`` is the smallest run in which 2 x ``RT_MAX_LINES`` + 1
real-time reads can go before an expired entry. The three ``pdc_pick_mixed``
runs together hold every run of the full configuration (two banks of two
rows, three requests) in which two rows of one bank meet a request to the
other bank. With three requests only one bank can hold two rows, and the
banks are symmetric, so that bank is taken as bank 0. ``pdc_pick``,
``pdc_pick_rows`` and the mixed runs then hold all of the full
configuration, which is not part of ``make model`` (section 3.5).
``pdc_pick_limit`` is the smallest run in which a handover past the rank
limit decides the age bound. An expired write of bank 1 holds the age
reservation of the rank, and without the handover three real-time reads of
bank 0 go before an expired read of that bank.

One step is one controller clock. Stage 2 chooses a CAS and a row command
from the stage-1 registers and the ACT-only candidate and registers them, and
the DRAM receives the commands. The tables then follow the choice registered
in the previous clock. Stage 1 registers new candidates, the bank table
grants reservations from the offers registered in the previous clock, and
the queues register new offers. A new request is held for one clock, in
which it is offered as an ACT-only candidate, and is written into its queue
at the end of that clock. The environment acts in every clock through the
inputs below.

=========  ====================================================================
Input      Choice
=========  ====================================================================
Request    none, a read, a real-time read or a write to any bank and row while
           its queue has room, a write only while no write of its line stays
           queued, a real-time read only while fewer than ``RT_MAX_LINES`` are
           queued or held
Legality   every CAS legal or none, and every row command legal or none
Event      an age limit passed by the oldest unexpired read or write, or
           ``TurnClocks`` reached in a claimed turn
Pick       the winner among stage-2 candidates of equal rank
=========  ====================================================================

3.2 Rules modelled
------------------

The model applies the rules of sections 5.1 to 5.3 of the microarchitecture as
follows.

==================  ===========================================================
Rule                Model
==================  ===========================================================
Registered choice   Every table follows the choice one clock after stage 2
                    makes it.
Stale candidates    Stage 1 leaves out and stage 2 drops the banks named by
                    the stage-2 register. The ACT-only candidate needs its bank
                    closed and not commanded in its first clock.
Row choice          A row candidate yields to a registered CAS candidate of
                    its bank.
Row-hit bits        ACT and PRE update every entry of the bank, and a new entry
                    takes its bit from that clock's command.
Dependency          A new read leaves out the write whose WRITE is registered.
Offers              Each queue offers its oldest expired entry while that
                    entry's bank held no age reservation, and the read queue
                    its oldest real-time read whose bank held none.
Grants              A real-time read takes a bank with no holder. An expired
                    entry takes a free bank only with no real-time read of it
                    queued. A rank holds one age reservation, and a read and a
                    write offered together take turns.
Handover            At the CAS of a real-time holder that ends the
                    ``RT_MAX_LINES``-th real-time reservation of the bank since
                    its last age grant, the expired entry offered for the bank
                    takes it over, past the rank limit. The count is kept per
                    bank and cleared by every age grant.
Row-hit runs        A run is over after ``MIN_RUN`` CAS to the bank since its
                    ACT, or when the environment signals that ``RunClocks``
                    have passed, which it may do in any clock.
Reservation gates   Stage 1 sees the holder one clock late. A reserved entry
                    issues no row command, and no CAS once the run is over.
                    The holder and its write may prepare the bank in either
                    mode.
Direction           ``pdc_sched_dir`` with watermarks of 2 and 1, counting only
                    entries free to use their bank, with turns claimed for an
                    expired entry ending after ``BURST_LIMIT`` CAS or at
                    ``TurnClocks``. A bank is prepared for the other mode only
                    when no entry of the current mode needs it.
==================  ===========================================================

3.3 Checks
----------

The properties below are checked in every clock. Two cover properties must
also be reached, in which a real-time reservation ends while an expired entry
is offered for its bank, once without a handover and once with one.

=================  ============================================================
Property           Rule
=================  ============================================================
Bank state         No CAS to a closed bank or another row, no ACT to an open
                   bank and no PRE to a closed bank.
Single issue       A CAS names an entry that is in its slot and has not
                   issued.
Order              No READ issues before the WRITE of its line that was queued
                   at its queue write, and its dependency names that write.
Row-hit bits       Every row-hit bit equals the bank table.
Ownership          A reservation held for three clocks lets no ACT or PRE of
                   another entry into its bank, and a real-time one no CAS,
                   the holder's write excepted. No reservation is granted over
                   a holder whose CAS has not issued.
Age reservations   A rank holds at most one age reservation besides one taken
                   over by a handover.
Age bound          Once an entry is the oldest expired entry of its queue, at
                   most 2 x ``RT_MAX_LINES`` real-time READs of its bank issue
                   before it while it does not hold the bank.
Row hits ahead     From its grant, at most ``MIN_RUN`` + 1 CAS of other
                   entries reach the bank of an age holder, the write it
                   depends on excepted.
Real-time window   From its queue write until its CAS, a real-time read meets
                   at most one age holder of its bank.
Direction          A CAS comes from the queue of the current mode.
Progress           No state other than the drained one stutters.
=================  ============================================================

3.4 Decisions
-------------

A reservation granted in clock t reaches stage 1 in clock t + 2, so the
ownership check binds stage 2 from clock t + 3, as section 5.2 of the
microarchitecture states. Entries are ranked by request number, the order the
age matrix keeps, and any of the equal stage-2 candidates may win, which
covers every round-robin and bank-group preference. The banks are therefore
symmetric, so the first request goes to bank 0 and row 0 without loss.

``BURST_LIMIT`` is 1. ``MIN_RUN`` is 1 in every run but ``pdc_pick_run``,
where it is 2, against 4 in the RTL. With ``MIN_RUN`` = 1 a run is over
after one CAS since the ACT and the ``RunClocks`` signal is not offered.
The row-hit limit is ``MIN_RUN`` + 1 because the CAS that stage 2 registers
in the clock in which the run ends still issues, which gives the five hits of
section 7.1 of the specification at ``MinRun`` = 4. Stage 1 reads the run and
the bank summaries one clock earlier than the RTL, which reads both through
per-entry copies. Both steer only row commands and the direction.

The age bound counts every real-time READ of the bank, whether or not it held
the bank, against each entry that is the oldest expired entry of its queue,
except READs that issue while that entry holds the bank. Those are row hits
ahead of the holder and fall under the row-hit limit.
It is kept only in runs of at least 2 x ``RT_MAX_LINES`` + 2 requests, and it
is the rule of section 7.1 of the specification. The real-time window opens
at the read's own queue write, the window that adds to its latency, as
section 5.2 of the microarchitecture states. With ``WINDOW_FROM_AHEAD`` set
it opens at the queue write of the real-time read ahead of it and can meet
two age holders (case 17).

The port counts a real-time line until its data returns and the model only
until its CAS, so the model allows more real-time traffic than the port does.

3.5 Omissions
-------------

The model leaves out merge READs and merge slots (section 2.4), refresh and
the rank block, a second rank, urgency raised by a held write lookup,
``legal_next`` (stage 1 treats every command as legal in the next clock),
read FIFO back-pressure, the write turn against a real-time stream, more
than three requests in ``pdc_pick``, ``pdc_pick_rows``, ``pdc_pick_run`` and
the mixed runs, more than six requests in ``pdc_pick_bank`` and more than
five in ``pdc_pick_limit``. In ``pdc_pick_bank`` every read depends on the
queued write, and writes are queued one at a time. ``pdc_pick_limit`` sends
no write to bank 0 and no request to bank 1 but the first.

Lines of two banks that share a count (design review C7) are not reached by
``make model``. The smallest run that shows them needs five requests over
two banks, with writes and real-time reads in bank 0 and a real-time read in
bank 1, and with the count of bank 0 serving both banks
(``COUNT_PER_BANK`` cleared) it gave no counterexample in 125 s and 450,000
states on one thread, after which it was stopped. Three requests cannot show
the phase lock of design review D1. Row-hit runs reach two CAS in
``pdc_pick_run``, and a run of four, as in the RTL, is not checked. The
row-hit limit is checked in every run but has not been shown to fail
(section 4.2). The
stuttering check finds a pipeline that stops, not a cycle of useless
commands.

The full configuration is left out of ``make model`` because it runs close
to five minutes, and the three mixed runs hold the part of it that
``pdc_pick`` and ``pdc_pick_rows`` leave out (section 3.1). Examples of that
part are a PRE of one bank chosen in stage 2 against a row command of the
other, a row miss in one bank while the age reservation of the rank is held
in the other, and a bank summary that shows a row conflict while the
direction follows the entries of the other bank. The mixed runs have no
real-time reservation end with a handover, because only two requests reach
bank 0, so they drop that cover. The full configuration is run by hand with
``make model-pdc_pick MODEL_EDIT_pdc_pick=`` (section 4.1).
``pdc_pick_limit`` without the cut to reads in bank 0 took 1,018,414 states and 262 s on one thread, with no
error and all three covers hit, and is likewise run only by hand.

The verifiers of the first three configurations were also compiled with gcov
(``-O1 --coverage``) outside ``make model`` and run to the end. Of the 2,572
lines and 1,245 branches of the rules, functions and properties that the full
configuration reached, ``pdc_pick`` and ``pdc_pick_rows`` together reached
every line and all branches but one. That branch is the drop of the ACT-only
candidate given under case 4 of section 4.2, which cannot be taken while
``SKIP_TOUCHED`` is set. It was counted once in the full configuration by
counters that two threads update without locks, and a copy of the model that
stops on that drop passed the full configuration. This measure covers lines
and branches of the verifier, not combinations of states.

4. Findings
===========

4.1 Results
-----------

The runs below were made by one ``make model`` command on one thread each, on
a shared eight-core machine under a load average of 5 to 11. The time is the
search time that the verifier reports, and each run adds 15 to 25 s of
generating and compiling the verifier. A run with a cover that it drops
(section 3.1) counts only the covers it keeps.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Time
     - Result
   * - ``pdc_hazard``
     - 4,376,941
     - 11,268,144
     - 109 s
     - no error
   * - ``pdc_hazard_stream``
     - 374,437
     - 1,261,704
     - 9 s
     - no error
   * - ``pdc_pick``
     - 371,801
     - 1,490,934
     - 75 s
     - no error, both covers hit
   * - ``pdc_pick_rows``
     - 182,922
     - 598,183
     - 44 s
     - no error, both covers hit
   * - ``pdc_pick_bank``
     - 522,462
     - 2,017,043
     - 117 s
     - no error, both covers hit
   * - ``pdc_pick_mixed1``
     - 223,777
     - 884,912
     - 67 s
     - no error, cover hit
   * - ``pdc_pick_mixed2``
     - 239,394
     - 934,160
     - 72 s
     - no error, cover hit
   * - ``pdc_pick_mixed3``
     - 259,892
     - 961,816
     - 65 s
     - no error, cover hit
   * - ``pdc_pick_limit``
     - 180,349
     - 789,010
     - 45 s
     - no error, all three covers hit
   * - ``pdc_pick_run``
     - 294,545
     - 1,197,206
     - 66 s
     - no error, both covers hit

Two runs are made only by hand. The full configuration passed with 1,211,942
states and 4,672,923 rules in 310 s on one thread, with both of its covers
hit. ``pdc_pick_limit`` without the cut to reads in bank 0 passed
with 1,018,414 states in 262 s on one thread.

Two more runs of the pick model were made once each outside ``make model``,
before the changes of this revision, with one constant changed. They are listed below, with the time that the
verifier reports for its own search in place of the time of a make target.

=========================  =================  =========  =====  ===============
Change                     Configuration      States     Time   Result
=========================  =================  =========  =====  ===============
``WINDOW_FROM_AHEAD`` set  ``pdc_pick_bank``  283,420    50 s   real-time
                                                                window fails
``RT_MAX_LINES`` = 1       1 bank, 2 rows,    1,576,296  315 s  first cover
                           4 requests                           property not
                                                                reached, no
                                                                other error
=========================  =================  =========  =====  ===============

With ``WINDOW_FROM_AHEAD`` set, the counterexample presents W1, T2, T3, W4 and
T5 in the order of case 17. At ``RT_MAX_LINES`` = 1 the age bound allows two
real-time reads before an expired entry, and three can be presented. Every
real-time reservation end then hands the bank over, so the first cover
property cannot be reached and the verifier reports it as its one error.

4.2 Counterexamples
-------------------

``make model-replay`` clears each switch in the run named below and requires
a counterexample, so each row also shows that its run can reach the fault.
The replays run on one thread, where the search is breadth-first, so every
counterexample is a shortest one. Its length is given in model steps, which
are clocks in the pick model. Every replay of the table below was run by the
same ``make model`` command as section 4.1.

====================  =====================  ==================  =====  =====
Switch                Run                    Property broken     Steps  Case
====================  =====================  ==================  =====  =====
``WRITE_HOLD``        ``pdc_hazard``         One write per line  8      1
``IN_SPLIT_COMPARE``  ``pdc_hazard``         One write per line  7      2
``READ_DEPENDS``      ``pdc_hazard``         Read data           8      3
``RETRY_LOOKS_UP``    ``pdc_hazard``         Park order          13     9
``PARK_ORDER``        ``pdc_hazard``         Park order          12     10
``KILL_STALE``        ``pdc_pick``           Bank state          4      4
``SKIP_TOUCHED``      ``pdc_pick``           Bank state          4      11
``HIT_FROM_COMMAND``  ``pdc_pick``           Row-hit bits        3      7
``DEP_MASK_ISSUING``  ``pdc_pick``           Order               6      8
``ONE_AGE_PER_RANK``  ``pdc_pick``           Age reservations    6      13
``RT_WAITS_FOR_AGE``  ``pdc_pick``           Ownership           6      14
``TURN_NEEDS_BANK``   ``pdc_pick_rows``      Progress            7      12
``RESERVED_WAITS``    ``pdc_pick_rows``      Ownership           8      16
``FREE_TAKE_NO_RT``   ``pdc_pick_bank``      Real-time window    13     19
``SPACED_HANDOVER``   ``pdc_pick_bank``      Real-time window    12     18
``PARK_ON_YIELD``     ``pdc_hazard_stream``  Overtaking          17     20
``PAST_RANK_LIMIT``   ``pdc_pick_limit``     Age bound           20     21
``FREE_TAKE_CLEARS``  ``pdc_pick_bank``      Real-time window    16     22
====================  =====================  ==================  =====  =====

Each counterexample is given below as a command sequence that a testbench can
replay without a seed, with its switch, the property it breaks and the test
that covers the rule. Addresses are one line L in bank B, row R, unless
another bank or row is named.

1. ``WRITE_HOLD`` (hazard), one write per line. Ports 0 and 1 write L in the
   same clock. The second write must stay unanswered until the first has
   issued its WRITE. ``unit-map_arb`` ``test_hold``.
2. ``IN_SPLIT_COMPARE`` (hazard), one write per line. As case 1, with the
   second lookup in the clock in which the first write is in the write stage,
   or in the clock after its last burst, where the allocation register holds
   it. ``unit-map_arb`` ``test_in_split`` presents the second write at every
   offset up to two clocks past the bursts of the line, and at an address
   that differs only above the build's capacity.
3. ``READ_DEPENDS`` (hazard), read data. Port 0 writes L and receives B, then
   port 1 reads L, whose READ must follow the WRITE. The scoreboard checks it
   in every top-level test that reads a line after the B of its write.
4. ``KILL_STALE`` (pick), bank state. Reads E1 and E2 of closed bank B arrive
   in consecutive clocks and the row command after E1 is refused. In clock k
   the ACT-only candidate of E2 opens B while stage 1 registers an ACT for E1,
   which would issue to the open bank in clock k + 1. The replay reaches
   only this stage-1 candidate. The drop of the ACT-only candidate by
   ``KILL_STALE`` cannot be reached while ``SKIP_TOUCHED`` is set, because
   the request then takes its closed flag after the command to its bank is
   registered. ``unit-sched`` "Model cases 4 and 11 ACT-only candidate of a
   closed bank", and the RTL assertion ``ActToClosedBank`` and the device
   model in every simulation.
5. No switch. Reads E1 and E2 and write E3 of L expire. E1 reserves B and E3
   holds write mode, which never ends because no WRITE can issue. Only
   entries that may use their bank steer the direction (section 5.3 of the
   microarchitecture). ``unit-sched`` "Model case 5 expired write holds
   write mode".
6. No switch. Write W0 to bank 0, write W1 to L and a real-time read of L
   that depends on W1 all expire. The read claims a turn and holds read mode
   while it waits on W1. An expired read with an open dependency claims no
   turn (section 5.3). ``unit-sched`` "Model case 6 waiting real-time read
   claims no turn".
7. ``HIT_FROM_COMMAND`` (pick), row-hit bits. A PRE to B issues in the clock
   in which a read of its old row is written, and the entry must take
   row-hit 0 from the PRE. The model reaches the ACT form first, a read of R
   written while the ACT of R to B is in the stage-2 register.
   ``unit-sched`` "R3 stale row hit" replays the PRE form.
8. ``DEP_MASK_ISSUING`` (pick), order. A read of L is written in the clock in
   which the WRITE of L is in the stage-2 register and its entry leaves. A
   dependency on the leaving write names a freed slot, and the read hangs or
   waits on an unrelated write. ``unit-sched`` "Model case 8 read beside a
   leaving write".
9. ``RETRY_LOOKS_UP`` (hazard), park order. L is queued, then ports 0 and 1
   both write L. Port 0 parks and port 1 holds. The WRITE releases port 0 and
   port 1 is queued, and port 0 must repeat its lookup or it is queued as a
   second write. ``unit-map_arb`` ``test_park_shared`` requires one answer
   per WRITE of the line with two to four ports.
10. ``PARK_ORDER`` (hazard), park order. T0 of L is queued. Port 1's P1 of L
    parks because port 0 waits, and port 0's A1 of L takes the lookup. Without
    the park order A1 is queued first on every rewrite by port 0, and P1 is
    never answered. ``unit-map_arb`` ``test_park_order`` requires the single
    write to be answered within three rewrites.
11. ``SKIP_TOUCHED`` (pick), bank state. A read opens closed bank B with its
    ACT-only candidate in clock k. Stage 1 in clock k + 1 still sees B closed
    and registers an ACT, which issues to the open bank in clock k + 2 unless
    stage 1 leaves out the bank commanded in clock k. Replayed with case 4.
12. ``TURN_NEEDS_BANK`` (pick_rows), progress. Write W of L, a real-time
    read T of another row of B and a read E of L are queued, and W holds the
    age reservation of B. If T counts as eligible while it cannot use B, it
    keeps write mode from starting, and W and E never issue.
    ``unit-sched`` "Model case 12 real-time read without its bank".
13. ``ONE_AGE_PER_RANK`` (pick), age reservations. An expired read of bank 0
    and an expired write of bank 1 are offered in one clock, and only one age
    reservation of the rank may be granted. ``unit-sched`` "Model case 13
    one age reservation per rank" shows it through the row hits of both
    banks, of which exactly one may issue.
14. ``RT_WAITS_FOR_AGE`` (pick), ownership. E of B expires and is granted B,
    and a real-time read T of B is queued. T must not take B before the CAS
    of E. ``unit-sched`` "B5 expired entries behind a real-time stream".
15. No switch, the first cover property. E of row R expires while real-time
    read T1 of row R' holds B and T2 of B is queued. The CAS of T1 hands
    nothing over and T2 takes B, and the CAS of T2 hands B to E.
16. ``RESERVED_WAITS`` (pick_rows), ownership. E of row R holds B, and a
    write of another row of B is queued, whose PRE must not close the row
    that E waits for. ``unit-sched`` "Row hits ahead of an age holder".
17. ``WINDOW_FROM_AHEAD`` set, real-time window. Expired W1 of L takes B
    freely as real-time read T2 of L is written, and T3 of L is queued. T2's
    CAS hands nothing over, T3 holds B, W4 of L expires and T5 of L is queued
    behind T3. T3's CAS hands B to W4, so a window of T5 opened at T3's queue
    write meets W1 and W4, while T5 itself waits for W4 only.
18. ``SPACED_HANDOVER`` (pick_bank), real-time window. As case 17 up to the
    CAS of T2, with W4 expired. If every reservation end hands the bank over,
    W4 takes B at the CAS of T2 and T3 waits for two age holders.
    ``unit-sched`` "B5 expired entries behind a real-time stream", "B5
    expired entries behind a sparse real-time stream" and "C7 handover count
    per bank".
19. ``FREE_TAKE_NO_RT`` (pick_bank), real-time window. As case 18 with the
    spaced handover. At the CAS of T2 the age offer of W4 is up while the
    real-time offer of T3 waits for the holder flags. If an expired entry may
    take a free bank while a real-time read of it is queued, W4 takes B and
    T3 waits for W1 and W4. ``unit-sched`` "C4 real-time reads before a free
    take".
20. ``PARK_ON_YIELD`` (hazard stream), overtaking. Ports 0, 1 and 2 each
    present a write of L. Port 0's write moves to the write stage, and port
    1's write hits it in the lookup and gives way to port 2. If a write that
    gives way goes back to its request channel instead of parking, it joins
    no park order, and ports 0 and 2 are answered on every rewrite while it
    waits. ``unit-map_arb`` ``test_park_order``.
21. ``PAST_RANK_LIMIT`` (pick_limit), age bound. A write of bank 1 passes
    its age limit and takes the age reservation of the rank, and it cannot
    issue while row commands are refused. A read E of bank 0 passes its age
    limit behind real-time reads of bank 0. If the handover keeps to the rank
    limit, the bank is never handed to E, and the third real-time READ of
    bank 0 goes before it (design review C2). ``unit-sched`` "B5 expired
    entries behind a real-time stream".
22. ``FREE_TAKE_CLEARS`` (pick_bank), real-time window. Real-time read T0 of
    L ends a reservation of B. Write W1 of L then passes its age limit and
    takes B freely, and T1 and T2 of L are queued behind it. W1 issues, W2 of
    L is queued and passes its age limit. If the free take of W1 leaves the
    count of T0, the CAS of T1 hands B to W2, and T2 waits for W1 and W2
    (design review C7). ``unit-sched`` "C7 handover count per bank".

No switch shows the row-hit limit failing. With ``RUN_COUNTS_CAS`` cleared,
so that only the ``RunClocks`` signal ends a run, ``pdc_pick_run`` (294,545
states) and ``pdc_pick_bank`` (570,696 states, 134 s) gave no counterexample.
Three requests cannot put ``MIN_RUN`` + 2 hits ahead of a holder, and in one
row the holder is itself a hit of the top class. The check fires in 6 steps
in ``pdc_pick`` with ``HIT_LIMIT`` set to 0, which shows only that it is
evaluated. It is therefore not part of ``make model-replay``.
