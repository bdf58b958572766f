===============================================================================
Plasencia-DDRC Design Review
===============================================================================

1. Findings
===========

The plan was reviewed before design work by working concrete cases through
it: operations that meet on the same state, full queues, errors and resets in
mid-operation, and its timing and latency budgets. Every later change of the
architecture was reviewed in the same way. Each finding below was shown with
a failing case, and the last column names the test or run of this project
that exercises the case. The make targets that run the named tests and cases
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Named in the tables
     - Make target
   * - unit bench case, named as the bench prints it
     - ``make unit-<unit>``
   * - ``target1``, ``target2``, ``target2_rmw``, ``target3``, ``r1``,
       ``r2``, ``r10``, ``r11``, ``partial_race``, ``refresh_drain``,
       ``ref_idle_rank``, ``ref_after_act``
     - ``make test-sys``
   * - ``reg_access``, ``backpressure``, ``spec_reset_write``,
       ``rmw_rt_race``
     - ``make test-top``
   * - ``be_wait``, ``be_wait_order``, ``rt_bank_stream``
     - ``make test-cfg``
   * - ``quiesce_sr``, ``quiesce_mrs``
     - ``make test-cov``
   * - hazard and pick models
     - ``make model``
   * - age proof and its simulation
     - ``make formal-sched``, ``make formal-sched-sim``

1.1 First review
----------------

The findings of the review of the plan are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A READ on phase 1 loads tCCD_S = 4 as a plain count, and the next READ
       two clocks later sees 2 on phase 1 and waits a third clock, so a
       stream reaches only 67 percent of the bus. Loading T - 2 instead lets
       a PRE on phase 0 follow a READ on phase 1 by tRTP - 1.
     - high
     - A command on phase q loads T + q - 2, and phase p is legal when the
       counter is at most p.
     - ``unit-timing`` (phase-1 READ stream), ``r1``, ``target3``
   * - R2
     - A WRITE to one bank group is followed two clocks later by a READ to
       the other, which passes tWTR_S = 3 although the DRAM needs
       CWL + 4 + tWTR_S = 18 clocks.
     - high
     - Write-to-read counters load CWL + 4 + tWTR_S or tWTR_L.
     - ``unit-timing``, ``r2``, device model tWTR check
   * - R3
     - PRE to bank b issues in clock t while a read of the old row is written
       into the queue. The entry copies row-hit = 1 from the bank table and
       issues a READ to a closed bank at t + 2.
     - high
     - An entry written in the clock of a row command to its bank takes its
       row-hit bit from that command.
     - ``unit-sched`` case "R3 stale row hit", pick model (``make model``)
   * - R4
     - A real-time read depends on an urgent write. Urgency starts write
       mode, the waiting real-time read ends it at once, the write never
       issues and the real-time port hangs.
     - high
     - Only a real-time read eligible for its CAS ends write mode, and the
       write it depends on holds write mode until its WRITE.
     - ``unit-sched`` case "R4 real-time read waits on a write"
   * - R5
     - DM off, 24 partial writes reach the high watermark. Four merge slots
       fill, and write mode holds 20 unmerged writes that cannot issue and
       never falls to the low watermark.
     - high
     - Merge READs are eligible in either mode.
     - ``unit-sched`` case "R5 merge READs in both modes", ``partial_race``,
       ``target2_rmw``
   * - R6
     - Four DQ 16 bursts of one line expire together and each blocks the
       others' CAS, or an expired read blocks the CAS of the write it depends
       on.
     - high
     - Only the oldest expired entry of a bank reserves it, and the write it
       depends on is exempt.
     - ``unit-sched`` case "R6 age block deadlock"
   * - R7
     - A real-time read needs row X in a bank streaming best-effort row hits,
       and tRTP keeps pushing its PRE out. An expired entry and the real-time
       read can also take turns opening the bank every tRC.
     - high
     - While the real-time read needs its bank, no other entry issues ACT or
       CAS to that bank, and the real-time read is exempt from the age
       reservation.
     - ``unit-sched`` case "R7 real-time preparation", ``target2``
   * - R8
     - k partial writes to one line each need a merge READ and a WRITE in
       opposite modes, about 43 clocks each, and a real-time read of that
       line waits k times that.
     - high
     - At most one write per line is queued. A second write stays unanswered
       in its port buffer and makes the queued one urgent.
     - ``unit-map_arb`` case ``test_hold``, hazard model (``make model``)
   * - R9
     - Arbitration, map, a 32-entry compare and reduce and a stage-1 ranking
       in clock 1 of target 1 add to about 22 logic levels, about 2.9 ns
       against 1.875 ns.
     - high
     - Clock 1 writes the queue request and looks up the closed-bank bit
       only. Stage 2 takes the new entry as an ACT-only candidate in clock 2
       while the hazard reduce settles.
     - ``unit-sched`` case "R9 ACT in clock 2", ``target1``
   * - R10
     - Six refreshes owed and the postpone limit lowered to 2 at run time
       force four refreshes back to back, which breaks the single
       maintenance window of the real-time bound.
     - medium
     - The refresh limits are static registers.
     - ``r10``, ``unit-csr`` (static writes refused while running)
   * - R11
     - A run-time MR0 write with the DLL-reset bit set restarts admission
       after tMOD, and a READ follows 30 clocks later, long before tDLLK.
     - medium
     - An MR0 write with bit 8 set loads the rank's READ hold with tDLLK.
     - ``r11``, device model tDLLK check
   * - R12
     - tREFI 8324 at 0.9375 ns is 7803.75 ns, over the 7.8 us maximum, and
       tWR 18 and tRTP 9 divide the MR0 clock fields by tCK a second time.
     - medium
     - Reset values tREFI 8320, tWR 16 and tRTP 8.
     - ``reg_access``, ``unit-csr`` (reset value of every register)

1.2 Second review
-----------------

A second reading of the plan found the cases below.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - In write mode the remaining writes hit the open row 1 of bank 0. A
       real-time read of row 5 reserves bank 0, which stops the writes, but
       the direction rule bars its PRE because writes need the bank. The
       queue never falls to the low watermark and nothing issues again.
     - high
     - The reservation holder may issue its PRE and ACT in either mode,
       whatever entries of the current mode need the bank.
     - ``unit-sched`` case "Rule 1 holder prepares in write mode"
   * - S2
     - DM off. Four partial writes to row 1 of bank 0 hold every merge slot.
       A real-time read of row 5 depends on a partial write W of the same
       line, which has no slot. The holders need row 1 and the real-time
       read keeps reopening row 5, forever.
     - high
     - A write that holds a reservation, or that the holder depends on, may
       take a filled slot from a lower-class write, which repeats its merge
       READ later.
     - ``unit-sched`` case "Rule 2 merge slot displacement"
   * - S3
     - Two ports stream full-line writes at one line per clock, faster than
       the DRAM drains them. Write mode never reaches the low watermark, and
       an age-expired read waits as long as the writes last.
     - high
     - An age-expired read ends write mode after a bounded number of WRITEs,
       and expired reads and writes take turns.
     - ``unit-sched`` case "Rule 3 write burst limit"
   * - S4
     - One write below the low watermark is made urgent by a read of its
       line, but reads from other ports end write mode at once, and every
       READ restarts its read-to-write turnaround.
     - medium
     - Every urgent or age-expired write holds write mode until its WRITE
       has issued, except against an eligible real-time read.
     - ``unit-sched`` case "Rule 4 urgent write holds write mode"
   * - S5
     - The real-time read's ACT issues during a write drain. Before its READ
       becomes legal, tRAS ends and a best-effort read that misses in the
       bank precharges it, so preparation repeats.
     - high
     - The reservation lasts until the holder's CAS has issued and bars
       other entries' PRE too, except the write the holder depends on.
     - ``unit-sched`` case "Rule 5 reservation with its write",
       ``refresh_drain``
   * - S6
     - The real-time port issues eight single-line reads to eight rows of one
       bank. The eighth waits about 7 x tRC, and the bound counts each term
       once.
     - high
     - The real-time port holds at most ``RT_MAX_LINES`` lines in flight,
       and the bound adds the service of the earlier lines.
     - ``target2``, ``unit-axi_port`` case "real-time outstanding line
       limit"

1.3 Review of write parking
---------------------------

Parking a same-line write outside the arbiter ("Plasencia-DDRC
Microarchitecture", section 4.3) changed the architecture and was reviewed
before its RTL was accepted. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - Port 1's write of line L parks behind a queued write of port 0.
       Port 0 rewrites L, its next write is held in the lookup stage, and
       the WRITE that releases port 1 also lets port 0's newer write into
       the queue first. Port 1 parks again on every rewrite and never gets
       its B.
     - high
     - Writes of one line are served in arrival order. A line that finds an
       older parked or released write of its line parks behind it, and
       released ports are picked first, oldest park first.
     - ``unit-map_arb`` case ``test_park_order``, hazard model switch
       ``PARK_ORDER`` (counterexample 10)
   * - A2
     - A line held in the lookup stage when a quiesce stops admission moves
       into the write stage once its twin's WRITE issues. The queues are
       seen empty in between, so the mode change or SRE goes out while an
       answered write is still on its way into the queue.
     - medium
     - While admission is stopped a hit parks and a miss releases, and a line
       in the write stage that has not started is returned to its port. A
       split already started finishes within the maintenance unit's drain
       guard.
     - ``unit-map_arb`` case ``test_stop_held``, ``quiesce_sr``,
       ``quiesce_mrs``
   * - A3
     - The lookup as written compared the queue entries and the write stage
       only. A line whose last burst sits in the scheduler's allocation
       register would miss, and a second write of the line would be queued.
     - low
     - The allocation register is named in the lookup. The RTL already
       compared it.
     - ``unit-map_arb`` case ``test_in_split``

1.4 Review of the age limits
----------------------------

The expiry rules were changed so that short age limits no longer serialize the
row changes of a rank. A rank holds at most one age reservation, and a holder
closes a row only after a short run of row hits ("Plasencia-DDRC
Microarchitecture", section 5.2). The change was reviewed together with the
pipelined stage 2 it runs on, and the findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - An expired read takes the rank's age reservation while the write it
       depends on is stopped by the row-hit run, as the text exempted that
       write from real-time reservations only. Neither can go on.
     - high
     - The holder's dependency is exempt from both kinds of reservation, as
       the RTL already did.
     - ``unit-sched`` case "Expired read with its write on a served row"
   * - B2
     - An age holder may not close a row while entries hit it, but the only
       hits are a partial write without a merge slot and a read that
       depends on it, so nothing raises the run until a forced refresh.
     - high
     - Only hits that can issue their CAS keep a holder from closing the
       row, as the RTL already counted them.
     - ``unit-sched`` case "Age holder closes a row whose hits cannot
       issue"
   * - B3
     - An expired partial write that holds the reservation cannot take a
       merge slot from other expired writes of the same class, and their
       rows are barred by its reservation.
     - high
     - A holder and its dependency take a filled slot from any write outside
       the top class, as the RTL already did.
     - ``unit-sched`` case "Expired holder takes a slot from an expired
       write"
   * - B4
     - With the write age limit 0 and the read limit 4095 every write is
       expired, write mode never ends at the low watermark, and a read waits
       about 4,095 clocks. The mirror case showed in a second seed.
     - medium
     - While an entry of one direction is expired, every free entry of the
       other direction claims direction turns as an expired one does.
     - ``unit-sched`` case "Age limits bound the worst wait" (pairs
       4095/0 and 0/4095), ``be_wait``
   * - B5
     - Real-time reads that keep one bank reserved without a gap hold back
       every best-effort entry of that bank, past its age limit.
     - medium
     - Left open by this review and fixed by the handover of section 1.5.
     - cases C1 to C9
   * - B6
     - The pick model still models the per-bank reservation and no
       registered stage 2, so its result covers neither change.
     - medium
     - The pick model was brought up to one age reservation per rank, the
       row-hit run and the registered stage 2 ("Plasencia-DDRC Protocol
       Models", section 3.2), with a run of one CAS.
     - pick model (``make model``)
   * - B7
     - "At once" does not fit the pipeline: a reservation taken in clock t
       cannot stop a PRE that stage 1 registered in clock t.
     - low
     - The gates are stated against what stage 1 sees, with the first clock
       and the largest run (five CAS).
     - ``unit-sched`` cases "R7 real-time preparation" and "Row hits ahead
       of an age holder"
   * - B8
     - The measurement table did not support the claim, because its
       differences were within the spread of the schedule alone.
     - low
     - The table is given per seed as a measurement, with the margin the
       bench applies.
     - ``unit-sched`` case "Age limits bound the worst wait"

1.5 Best-effort wait behind real-time reservations
--------------------------------------------------

Finding B5 was fixed by a handover of the bank from a real-time holder to an
expired entry ("Plasencia-DDRC Microarchitecture", section 5.2), and the
handovers are spaced to limit their cost to the real-time bound. The failing
case and the cases that the fix had to settle are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - Three real-time reads of row 1 of bank 1 are queued at all times, and
       reads and writes of row 5 of the same bank pass their age limits. A
       new real-time read takes the bank as soon as the last one issues, and
       takes it from an age holder too, so the expired entries wait for as
       long as the stream lasts.
     - high
     - A real-time read no longer takes a bank from an age holder. An
       expired entry stays offered while a real-time read holds its bank,
       and takes the bank in the clock of the real-time CAS. The queues take
       turns when both offer the bank.
     - ``unit-sched`` case "B5 expired entries behind a real-time stream"
   * - C2
     - In C1 an expired write of another bank, which cannot issue, holds
       the age reservation of the rank. The expired entries of bank 1 cannot
       take the bank under the rank limit, and the stream takes it back.
     - high
     - The handover ignores the rank limit, so a rank can hold a second age
       reservation, taken over from a real-time holder.
     - ``unit-sched`` case "B5 expired entries behind a real-time stream"
   * - C3
     - With C1 fixed, the oldest real-time read waits for an expired write
       that holds its bank, and the single real-time offer stays on that
       read. A younger real-time read of another bank gets no reservation
       and does not issue, but it counts as eligible and keeps read mode, so
       the write never issues either.
     - high
     - A real-time read whose bank has an age holder is not offered, so the
       younger read takes its bank and issues.
     - ``unit-sched`` case "C3 real-time offer skips a held bank", which
       fails on a copy of the RTL without the rule
   * - C4
     - With C3 fixed, the waiting real-time read is offered again two clocks
       after the age holder's CAS. Another expired entry of the bank can be
       granted first, and so on for every expired entry of the bank.
     - high
     - An expired entry takes a free bank only while no real-time read is
       queued for it, and otherwise only by the handover.
     - ``unit-sched`` case "C4 real-time reads before a free take", which
       fails on a copy of the RTL without the rule. ``target2`` and
       ``target2_rmw`` measure the real-time bound
   * - C5
     - A real-time read now waits for the age holder of its bank, which may
       need a merge and two direction turns. The real-time bound of the
       README counts no such wait.
     - high
     - The bound adds the service of one age holder, once because of the
       fix of C6 ("Plasencia-DDRC Microarchitecture", section 5.2).
     - ``target2``, ``target2_rmw``
   * - C6
     - With C5 fixed, a handover can follow every real-time reservation, so
       every line of a real-time read's window can wait for an age holder.
       The bound grows by 346 tCK per line, to about 1,273 controller clocks
       at ``RT_MAX_LINES`` = 4.
     - medium
     - A bank is handed over only at the ``RT_MAX_LINES``-th real-time
       reservation end since its last age grant, so the window meets one
       age holder in all.
     - ``unit-sched`` cases "B5 expired entries behind a real-time stream"
       and "B5 expired entries behind a sparse real-time stream",
       ``target2``, ``target2_rmw``
   * - C7
     - The fix of C6 with one count for all banks. Three lines of one bank
       wait behind age holders while the fourth line slot carries reads of
       other banks, which complete and refill the count during every
       holder's service, so each line of the bank can still meet a handover.
       An expired entry that took the bank freely before the first line
       arrived adds a second holder.
     - high
     - The count is kept per bank and is cleared by a free take as well as
       by a handover.
     - ``unit-sched`` case "C7 handover count per bank", which fails on a
       copy of the RTL with one count for all banks and on a copy whose
       count a free take leaves
   * - C8
     - The write that a real-time read depends on needs write mode. While an
       expired read claims turns, write mode starts only once the read turn
       is done, so the write waits up to 2 x (``TurnClocks`` + 2) tCK, which
       the hazard write service of the README bound does not count.
     - medium
     - None in the RTL. The hazard write service term of the bound adds one
       read turn.
     - ``unit-sched`` case "C8 hazard write behind a read turn", which fails
       on a copy of the RTL with a longer read turn. ``target2_rmw``
   * - C9
     - A real-time port keeps its lines in flight to a bank other than that
       of the queued writes. A real-time read is eligible in nearly every
       clock, so write mode is never entered, the write queue fills and the
       writers' AW channels stall for as long as the stream lasts.
     - high
     - After ``cfg.rt_max_lines`` real-time lines since the last such turn, an
       expired write or a write queue at the high watermark takes one write
       turn that the real-time read does not end. The real-time bound adds one
       turn, 155 tCK ("Plasencia-DDRC Microarchitecture", section 5.3).
     - ``unit-sched`` case "Writes behind a real-time stream", phase "other
       bank" of ``rt_bank_stream``

1.6 Age offers of younger entries
---------------------------------

The case below was found with directed traffic to two banks in the
age-bound testbench of the scheduler and checked against the reservation
rules of "Plasencia-DDRC Microarchitecture", section 5.2.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - A queue offered its oldest expired entry whose bank had no age
       holder. Take banks A and B, an old expired write of A and an old
       expired read of B, and a younger read of A and a younger write of B
       arriving in every period. While A is held the queues offer the old
       read and the young write of B, and while B is held the young read and
       the old write of A. The contests alternate between the banks and the
       turn of the rank alternates with them, so once the turn falls in
       phase the young entries win every contest and the old ones are never
       served.
     - high
     - A queue offers only its oldest expired entry, and not while an age
       holder has that entry's bank.
     - ``make formal-sched-sim``, both directed patterns of the age-bound
       testbench

1.7 Read return and idle-rank refresh
-------------------------------------

Two changes of the plan were reviewed from the RTL. The plan captured read
data in a register at the DFI boundary and drove R from it, and issued an
early refresh whenever a rank was idle. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - Beat 0 of a burst meets an idle R channel and is driven from the
       shared capture register in clock c + 1. The master holds RREADY low,
       and beat 1, which the PHY cannot be stopped from sending, arrives in
       c + 1 and overwrites the capture register, so RDATA changes while
       RVALID is high.
     - high
     - No capture register. The beat is steered by a registered head tag in
       its DFI clock into the port's read buffer and, when it is next on R,
       into the port's own R register behind a two-entry R queue, so RVALID
       still rises in c + 1 ("Plasencia-DDRC Microarchitecture", section 3.6).
     - ``unit-axi_port`` cases "last beat on R in the clock after its
       arrival" and "random round" with slave backpressure,
       ``backpressure``, ``target1``, assertion ``RStable``
   * - E2
     - Two ranks. Rank 1 is idle and pulls in refreshes while rank 0
       carries traffic. The PREA of rank 1's next early refresh is held for
       tRFC after its last REF, and a pending maintenance command stops every
       row command of the scheduler, so each of up to eight early refreshes
       of rank 1 holds the ACT and PRE of rank 0 for tRFC, with only one or
       two of them between holds, well past the single maintenance window of
       the real-time bound.
     - high
     - An early refresh starts only in a clock in which its PREA is legal
       ("Plasencia-DDRC Microarchitecture", section 7). A forced refresh still
       waits, and holds row commands for tRFC when it follows another REF of
       its rank.
     - ``ref_idle_rank`` on both two-rank builds. With the fix undone, the
       holds of rank 1 add up to a wait of about 1,770 clocks against its
       limit of 186

1.8 Real-time bound
-------------------

The derivation of the real-time bound in the README was checked term by term
against the timing tracker. The finding below changed one term.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - A refresh of the rank becomes forced in the clock of an ACT to the
       rank. Its PREA waits tRAS (36 tCK) after that ACT, but the maintenance
       window of the bound counted only write recovery (CWL + 4 + tWR,
       31 tCK) before the PREA, so the bound was 5 tCK short.
     - low
     - The window counts max(tRAS, CWL + 4 + tWR) before the PREA, and the
       bound is 1098 clocks.
     - ``ref_after_act``, and ``target2`` and ``target2_rmw`` against the
       corrected bound

1.9 Findings of the tests and proofs
------------------------------------

The findings below came from tests and bounded proofs rather than from a
reading of the plan. Each changed the specification, a derived figure or the
RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - The age bound of the scheduler harness was set to the longest wait
       seen in random simulation, 120 clocks. A bounded check with every
       request to one bank found a read written at step 19 still queued at
       step 145.
     - medium
     - The bound is derived from the offer, reservation, turn and run rules
       and the harness settings before any run, never from a measured wait.
     - ``make formal-sched``, ``make formal-sched-sim``
   * - G2
     - An APB write whose setup phase falls in reset ends with PSLVERR, and
       the register block set ``ERR_STATUS.REFUSED_WRITE`` for it, against
       "Plasencia-DDRC Interface Specification", section 11.1.
     - low
     - A transfer set up in reset leaves ``ERR_STATUS`` alone.
     - ``spec_reset_write``
   * - G3
     - "Plasencia-DDRC Interface Specification", section 7.1, said that a
       request past its age limit goes ahead of row hits. ``be_wait_order``
       saw young row hits of a bank served while an expired write of that
       bank waited.
     - medium
     - Section 7.1 states the rule the design has: one age reservation per
       rank, oldest first, and at most five row hits of the open row ahead
       once a request holds its bank.
     - ``unit-sched`` "Row hits ahead of an age holder". ``be_wait_order``
       still checks the earlier wording and is listed as a known failure.
   * - G4
     - The row-run clock limit of ``pdc_sched_banks`` was a local constant
       of 32, so every holder in the age proof carried a run term of 35
       clocks and the bounds were out of reach of the solver.
     - low
     - ``RUN_CLOCKS`` is a parameter of ``pdc_sched`` with the default 32, so
       the shipped netlist is unchanged, and the age harness runs it at 2.
     - ``make formal-sched``, ``make unit-sched``
   * - G5
     - The first derivation of the grants that the other queue can take
       between two events of a queue gave 3. After a holder of the head's
       bank is released, the stale bank flags hide the head for two clocks,
       and the other queue can take the rank in that time as well as on its
       turn. The age-bound testbench saw a read head wait behind four write
       grants.
     - medium
     - The bound ``OtherGrants`` is 4, derived again from the rules. The
       design is unchanged, and the count of 4 is reachable on the full
       design.
     - ``make formal-sched`` (``turns`` and the ``OtherAtLimit`` cover),
       ``make formal-sched-sim``
   * - G6
     - DM off, one merge slot (``dq16_id1_b4``). A real-time read H holds a
       bank with row 0x7F56 open and depends on a partial write of that
       row, which needs its merge READ. The slot is filled by a partial
       write of row 0x8C13 of the same bank, and another real-time read
       depends on it, so that write is in the top class and keeps the slot.
       Row 0x8C13 is closed, and the reservation of H stops every other PRE
       and ACT of the bank, so neither write issues and the controller
       hangs. On ``dq32_x8_r2`` all four slots were held in the same way.
     - high
     - Only a reservation holder or the write that a holder depends on may
       take a filled slot, and only from a write that is neither. Other
       writes of the top class wait for a free slot and can lose a filled
       one ("Plasencia-DDRC Microarchitecture", section 5.3).
     - ``unit-sched`` cases "G6 merge slots held by top-class writes", which
       hangs on the RTL before the fix, and "Privileged writes never trade
       a merge slot". ``rmw_rt_race``

1.10 Review of the merge slot and self-refresh entry rules
----------------------------------------------------------

The merge slot rule of finding G6 and the self-refresh entry that chooses
each command only once it is legal were reviewed from the requirements, the
microarchitecture and the interface specification alone. The findings are
listed below. Twenty-one other cases were worked without a fault, among them
two privileged writes passing one slot back and forth, a refresh forced on
rank 1 during the entry of rank 0, a credit kept through self-refresh and a
clear during each wait of the entry.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - Two ranks, DM off. A privileged write takes a filled slot in the
       clock after the owner's WRITE was chosen, because the slot table
       follows the stage-2 register one clock later. The owner's
       ``merge_free`` then frees the slot under the taker.
     - none
     - No fault in the design. Stage 2 also sees the command in its own
       register, so a slot is never taken in the clock after its WRITE was
       chosen. The microarchitecture did not say so and now does.
     - Assertions ``ReadIntoFreeOrFilled`` and ``WriteFromFilled`` of the
       merge slots, on in every test
   * - H2
     - ``SR_REQ`` is cleared in the clock in which rank 0's SRE is chosen.
       The SRE still reaches the DFI, the entry goes on with rank 1 and then
       exits, and the specification called any clear before the first SRE
       an abandon.
     - high
     - The specification gives the boundary: a clear accessed three or more
       clocks before the first SRE is on the DFI abandons the entry, and a
       later one lets every rank enter, sets ``SR_ACTIVE`` and exits.
     - ``unit-dfi``
   * - H3
     - A quiesce PREA is presented as soon as the drain ends and waits for
       the last WRITE's recovery. ``SR_REQ`` is cleared meanwhile, and the
       PREA reaches the DFI about 12 clocks after the clearing write.
     - high
     - Each quiesce PREA is chosen only once it is legal and while a request
       is pending, as the entry's own commands are.
     - ``unit-dfi``
   * - H4
     - A mode-register write requested after the entry's PREAs waits for the
       exit, but the entry is then abandoned, so no exit follows.
     - medium
     - No change of the design. The specification now says that the write
       runs once the entry is abandoned or self-refresh is left.
     - No directed test
   * - H5
     - ZQCS after every refresh and tREFI = tRFC + tZQCS + 4. Every tick is
       followed by REF and ZQCS, and SRE is never allowed before the next
       tick, so the entry never ends, although the specification named
       tREFI above tRFC + tZQCS as enough.
     - medium
     - The specification asks for tREFI of at least tRFC + tZQCS + 24
       memory clocks, which counts the command latencies and the SRE guard.
     - ``unit-dfi``
   * - H6
     - A real-time read depends on a queued write, so it is not eligible,
       while later lines of the real-time port keep another real-time read
       eligible. The write gets no write turn until it passes its age limit
       or the write queue reaches its high watermark. With DM off and one
       merge slot, the write can also wait for a slot filled by a
       privileged write of an age holder of another bank, which needs a
       write turn of its own. The real-time bound counts neither wait.
     - medium
     - None in this revision. Letting the write that a real-time holder
       depends on start a turn against the stream, and take a slot from an
       age holder's write, would change the direction control and stage 2
       of the pick. Both waits are listed in the README's known issues.
     - Not covered
