===============================================================================
Plasencia-DDRC Verification Plan
===============================================================================

1. Design
=========

The controller is verified from its ports against "Plasencia-DDRC Interface
Specification". A class-based SystemVerilog testbench on Verilator drives the
AXI4 and APB4 ports of ``pdc_top`` and places a PHY model with one behavioral
DDR4 device per rank behind DFI. A scoreboard compares every read with a
transaction-level reference memory. The testbench and its models are written
from the specification and the DDR4 and AXI4 standards, and every expected
value comes from a model.

The hardest units also have testbenches of their own. The timing tracker and
the scheduler are proved with SymbiYosys, and two Murphi models check the
ordering rules. Planted one-line faults (mutants) check that the tests see a
broken line, and merged line, branch and cover point coverage shows what the
tests reach.

Every simulation runs with ``+define+PDC_ASSERT_ON`` and ``--assert``, so the
concurrent assertions of the RTL and of the testbench interfaces are live. In
the top-level testbench every flop starts from a random value
(``--x-initial unique`` and ``+verilator+rand+reset+2``), so no test relies
on an initial value.

2. Top-level testbench
======================

2.1 Environment
---------------

The testbench is ``dv/tb/tb_top.sv`` with the files below. One binary is
built per shipped build, and the test is chosen at run time with ``+test``,
``+seed`` and ``+build``.

==========================  ===================================================
File                        Contents
==========================  ===================================================
``pdc_tb_env.sv``           AXI4 master per port with random valid gaps and
                            ready stalls, whose monitor is the scoreboard's
                            only view of the port. APB4 master that programs
                            the block from ``sw/pdc_regs.h`` through DPI-C
                            (``pdc_sw.c``). Traffic generator of INCR, WRAP
                            and FIXED bursts, narrow and unaligned transfers,
                            partial strobes and hot lines
``pdc_tb_pkg.sv``           scoreboard and reference model
``pdc_phy_model.sv``        DFI 1:2 PHY model with one device per rank
``pdc_ddr4_pkg.sv``         DDR4 device model
``pdc_dram_cfg_pkg.sv``     programmed DRAM settings shared by both models
``pdc_dfi_checker.sv``      DFI checker
``pdc_tb_axi_if.sv``        AXI4 protocol assertions on every port
``pdc_tb_apb_if.sv``        APB4 protocol assertions
``pdc_tb_sys_probe.sv``     DFI data, AXI handshake and bus counters at the
                            pins for the performance tests
``pdc_tb_tests*.sv``        test classes
==========================  ===================================================

A test passes when it prints ``RESULT PASS``, which needs no error from the
scoreboard, the models or an assertion, and every transaction completed. A
watchdog fails the test when no AXI handshake happens for 20,000 clocks while
transactions are pending, or when the test runs past 2,000,000 clocks.
``dv/tests/run_top.sh`` also fails a run that exits with an error or runs
longer than ``TB_TIMEOUT`` (1,800 s).

2.2 Reference model
-------------------

The reference model is a memory of byte values, each with the write that
made it and the first clock in which that write could have reached the DRAM.
A write is ordered before a read when its B was received before the AR was
issued. A write is ordered before a later write of the same port in AW order,
and before any write whose AW was issued after its B. The accepted outcomes
below follow section 7 of the specification.

====================  =========================================================
Case                  Accepted outcome
====================  =========================================================
Never written         the PHY model's address pattern
Ordered writes        the newest write ordered before the read
Writes in flight      per burst, one state made of every ordered write plus a
                      set of the writes in flight that is closed under their
                      own order. Two unordered writes that both cover bytes of
                      one burst win the same way on every such byte
Over eight in flight  each byte on its own, old or any newer write
FIXED burst           SLVERR, ``arlen + 1`` beats of zero data, no memory
                      change
====================  =========================================================

Read data is checked on the active byte lanes of each beat. R order per ID,
interleaving only at line boundaries, ``RLAST`` framing, B order per port and
every response code are checked as well.

2.3 PHY and device models
-------------------------

The PHY model applies the programmed DFI latencies and returns read data as
two beats per burst in READ order, with an optional delay and random idle
clocks between beats. It raises ``dfi_init_complete_i`` a fixed time after
``dfi_init_start_o``, holds one device model per rank and checks the data
bus shared by the ranks. The device model stores data, decodes MR0 to MR6,
applies DM and write DBI on writes and read DBI on reads, and flags every
command that breaks bank state or a programmed constraint. Each distance is
taken from the value that the environment programmed. The checks are listed
below.

=========================  ====================================================
Group                      Checks
=========================  ====================================================
Power-up                   ``T_INIT_RESET``, ``T_INIT_CKE``, tXPR, CKE high
                           while RESET_n is low, MR0 to MR6 and ZQCL before
                           any other command, tZQinit
Bank state                 ACT to an open bank, CAS to a closed bank, REF,
                           SRE or MRS with a bank open
Bank timing                tRCD, tRAS, tRC, tRP, tRTP, tWR
Bank group and rank        tCCD_S, tCCD_L, tRRD_S, tRRD_L, tFAW, tWTR_S,
                           tWTR_L, rank switch on the shared data bus
Maintenance                tRFC, tMRD, tMOD, tZQCS, tDLLK after a DLL reset,
                           more than eight refreshes owed or pulled in
Self-refresh               tCKESR, tXS, tXSDLL, CKE falling without SRE
Mode registers             CL, WR, RTP, CWL and tCCD_L fields against the
                           programmed timings, BL8, DM and write DBI both set,
                           modes the controller does not use
=========================  ====================================================

2.4 DFI checker
---------------

The DFI checker sees only the DFI pins and the programmed values. It checks
the command encodings of section 9.1 of the specification, at most one
selected rank per phase, the CAS phase given by the latency parities, the
``dfi_wrdata_en`` and ``dfi_rddata_en`` windows, the ODT windows of
``ODT_MAP``, the write mask against the data mode, commands while CKE is
low, no command before the init handshake and no unknown control or write
data.

The test base class also keeps a refresh count model of each rank at the
DFI, written from sections 10.2 and 10.3 of the specification. It counts one
refresh per tREFI from INIT_DONE, less each REF, stops at the rank's SRE and
starts again tREFI after its SRX with only a pull-in credit carried over. It
fails a test when an SRE finds a refresh owed, or when a rank owes more than
eight (on two ranks only where tREFI is at least eight times
tRP + tRFC + tZQCS). INIT_DONE is seen only through the first ``arready``, so
the model knows the count's start to within four memory clocks and takes the
reading that favours the design.

2.5 Test lists
--------------

Each line of a test list gives the build, the test and the seed, and the
four lists hold 161 runs. ``dv/tests/top_tests.txt`` (83 runs) holds the
functional and ``spec_`` tests, ``dv/tests/sys_tests.txt`` (48) the
performance targets, the corner cases of the requirements, the maintenance
tests and the design review cases, ``dv/tests/cfg_tests.txt`` (24) the
random configurations and the checks beside the targets, and
``dv/tests/cov_tests.txt`` (6) the quiesce and write-mode cases. Tests named
in ``dv/tests/known_failing.txt`` are reported as known failures. The tests
are listed below, grouped by list.

=====================  ========================================================
Test                   Stimulus and check
=====================  ========================================================
``reg_access``         reset values, field masks and byte strobes of every
                       register
``reg_errors``         every refused access of section 11.3 of the
                       specification
``init``               the init sequence and its waits on DFI
``single_rw``          one write and one read
``burst_types``        every burst type, size and length class, written and
                       read back
``fixed_excl``         FIXED bursts answered SLVERR without access, exclusive
                       accesses answered OKAY
``rand_one_port``      random mixed traffic on one port
``rand_all_ports``     random mixed traffic on all ports
``narrow_wrap``        narrow and WRAP bursts on hot lines
``many_ids``           many IDs on one port to spread banks, so R returns out
                       of AR order
``backpressure``       valid gaps on AW, W and AR, ready stalls on B and R, W
                       before or after its AW
``read_stats``         per-port statistics against latencies measured at the
                       ports
``reset_traffic``      reset under traffic, then traffic again
``spec_registers``     unmapped offsets, address bits 1:0, each ``ERR_STATUS``
                       bit against its own ``IRQ_ENABLE`` bit, ``MRS_CMD``
                       without the strobe of byte 1, image writes, and ``GO``
                       held until tMOD after the MRS of the last rank
``spec_reset``         reset in mid-traffic after every register group was
                       written. An APB read set up in reset ends with PSLVERR
                       and data 0, every register reads its reset value, and
                       an APB write in the first clock after reset is taken
``spec_reset_write``   as ``spec_reset``, with a write whose setup phase falls
                       in reset. It ends with PSLVERR and changes no register,
                       ``ERR_STATUS`` included
``spec_stats``         ``STATS_CLEAR`` of one port zeroes its count, sum and
                       maximum and keeps the other ports, absent ports read 0,
                       and a cleared port counts again from zero
``spec_refresh``       with ``REFRESH_EN`` clear no refresh is pulled in and
                       each is forced at eight owed, no ZQCS while ``ZQCS_EN``
                       is clear, rank 0 ahead of rank 1, then ZQCS after every
                       REF at a ``ZQCS_INTERVAL`` of 0
``spec_rt_lines``      the real-time lines between their first READ and their
                       last beat on R reach and never pass ``RT_MAX_LINES`` of
                       2 and 3, WRAP reads that return to their first line
                       complete at 2, and an ``RT_PORT`` the build does not
                       have leaves port 0 best-effort
``spec_lines``         WRAP bursts that return to their first line read and
                       write each line once, and INCR reads make one request
                       per distinct line
``spec_phases``        at the reset latencies and with CL 16 every maintenance
                       command takes the phase opposite the READ, and with both
                       CAS phases equal every ACT and PRE as well
``spec_odt``           traffic on every rank with ``ODT_MAP`` at 0xB6, 0x5F and
                       0
``spec_self_refresh``  a static register written in self-refresh, an
                       ``MRS_CMD`` held until after SRX, and a static write
                       refused as soon as ``SR_REQ`` clears
``target1``            AR handshake to ACTIVATE and last DFI beat to RVALID,
                       with and without read DBI
``target2``            real-time read latency against the bound of the README,
                       three ports saturating with refresh on
``target2_rmw``        ``target2`` with DM off, so partial writes become
                       read-modify-write
``target3``            data bus busy for sequential reads in map modes 1, 0 and
                       2
``partial_race``       partial writes with DM off racing reads of the line
``rmw_rt_race``        DM off, real-time reads of six lines, three in one
                       bank, racing another port's partial writes and reads
                       of them. Every request must be answered, with no
                       command gap of 4,000 clocks while requests are open
``refresh_drain``      refresh falling due during a write drain with the
                       real-time row open
``one_bank_group``     all traffic in bank group 0
``rd_dbi_switch``      read DBI switched on and off between bursts under
                       traffic
``reset_inflight``     reset with read data in flight, then APB and AXI in the
                       first clock after reset
``ref_idle``           refresh cadence when idle
``ref_traffic``        refresh cadence under traffic
``ref_postpone``       refresh cadence at the postpone limit
``ref_idle_rank``      design review case E2, rank 1 idle and pulling refreshes
                       in while rank 0 carries traffic. Rank 0 must not wait
                       longer than tRFC for a row command without a refresh
                       of its own, with the holds of back-to-back early
                       refreshes of rank 1 added up into one wait
``ref_after_act``      design review case F1, a refresh forced in the clock of
                       an ACT to its rank, swept over the AR offset of a read
                       to a closed bank. The case must be hit, every PREA must
                       come tRAS after the last ACT of its rank, and every
                       real-time read must meet the bound of the README
``zqcs``               ZQCS after every ``ZQCS_INTERVAL`` refreshes of a rank
``self_refresh``       self-refresh entry and exit with requests waiting in the
                       ports
``sr_refresh_count``   seven self-refresh entries with ``REFRESH_EN`` clear, each
                       timed so that a refresh falls due between the entry's
                       first REF and its SRE. The refresh count model of the
                       test base class must find nothing owed at each SRE
``sr_pullin_credit``   entries placed around a refresh falling due just after a
                       pulled-in REF, then saturating traffic. A credit must be
                       used up at the due, and no rank may owe more than eight
``sr_abandon``         51 clears of ``SR_REQ`` swept over the entry. A clear
                       accessed three or more clocks before the first SRE
                       abandons it with no entry command after the access
                       clock + 2, a later one lets every rank enter and exit,
                       and a write and a read of each rank then complete
``mrs_traffic``        mode-register writes while traffic runs
``r1``                 design review case R1, both CAS on phase 1 with
                       alternating bank groups at one READ every two clocks
``r2``                 design review case R2, a READ in one bank group after a
                       WRITE in another, write-to-read counted from the end of
                       the write data
``r10``                design review case R10, a static refresh limit written
                       while running is refused
``r11``                design review case R11, an MR0 write with DLL reset
                       while reads are queued holds every READ for tDLLK
``rand_config``        one legal configuration per seed (map and data modes,
                       timings at or above reset with matching mode registers
                       and PHY latencies, watermarks, age limits, real-time and
                       refresh settings), then mixed random traffic with
                       backpressure on every port
``be_wait``            target 2 traffic at the reset, shortest and largest age
                       limits. The worst best-effort wait (AR to the READ of
                       its first line, B to the WRITE) at the shortest limits
                       must not exceed that at the largest, and the real-time
                       bound must hold in every run
``be_wait_order``      ``be_wait`` traffic, failing when a row hit of a write
                       less than ``WR_AGE_LIMIT`` since its AW is served while
                       a write of the same bank more than ``WR_AGE_LIMIT`` and
                       64 clocks past its B waits. Section 7.1 lets five row
                       hits go ahead of a bank holder, so this test is stricter
                       and is a known failure
``write_hold_stream``  a streaming port must not lose more write throughput
                       beside a port that rewrites one line than the rewriter
                       takes
``wr_watermark``       with reads waiting and no urgent or expired write, a
                       drain must not start below a non-reset ``WQ_HIGH`` and
                       must start within tRAS + tRP + tFAW + tRCD + RL + 6 -
                       CWL memory clocks and four clocks of reaching it
``rt_reserve_edge``    best-effort line reads with ``RT_RESERVE`` at the queue
                       depth less one line, with the real-time class on and off
``rt_bank_stream``     the paragraph below
``quiesce_sr``         queues of row misses, then self-refresh. Every queued
                       command and answered write reaches the device before
                       SRE, a forced refresh falls inside the drain, no refresh
                       is owed at SRE, and every line reads back after exit
``quiesce_mrs``        as ``quiesce_sr``, for a mode-register write
``write_mode``         write mode started by ``WQ_HIGH``, by ``WR_AGE_LIMIT``
                       and by a read of a queued line, each alone while reads
                       wait, and never before its cause, then a drain to
                       ``WQ_LOW`` without a READ between
=====================  ========================================================

In ``rt_bank_stream`` the real-time port keeps ``RT_MAX_LINES`` line reads
in flight to one bank, first on one row, then on three, then to a
neighbouring bank, with refresh off. Another port sends single reads and
writes to other rows of the first bank, one at a time, with both age limits
at 32 clocks. Each must complete (last beat or last WRITE) within a bound
taken from the programmed timings. The bound adds admission, the W beats,
the age limit, the service of the line and the read return to
2 x ``RT_MAX_LINES`` real-time lines of the bank (section 7.1 of the
specification), within which a write also gets its write turn (section 5.2).
A read may first wait for the ``RT_MAX_LINES`` older real-time lines in
flight, so it is allowed 3 x ``RT_MAX_LINES``. Every line prepares the bank
(tRAS + tRP + tFAW + tRCD) and issues its CAS at tCCD_L, and a write adds the
read-to-write turn. A request still open at twice its bound fails the test,
and the real-time bound of target 2 must hold.

2.6 Specification coverage
--------------------------

The ``spec_`` tests check the rules of the specification that the other
tests leave out. The sections of the specification map to the tests below. The scoreboard, the device model,
the DFI checker and the interface assertions run in every test, so they are
named once for the rules they check on their own.

============  =================================================================
Section       Tests
============  =================================================================
2             the five CI builds of the lists
3.1           ``reg_errors``, ``spec_registers``
3.2           interface assertions
3.3           interface assertions, ``reg_access``, ``spec_registers``,
              ``spec_reset``, ``spec_reset_write``
3.4           DFI checker, device model
4             ``reset_traffic``, ``reset_inflight``, ``spec_reset``,
              ``spec_reset_write``
5.1           ``burst_types``, ``narrow_wrap``, ``fixed_excl``, scoreboard
5.2           scoreboard, ``many_ids``, ``spec_lines``, ``spec_rt_lines``,
              ``rt_reserve_edge``, ``rt_bank_stream``
5.3           scoreboard, ``narrow_wrap``, ``spec_lines``,
              ``write_hold_stream``
5.4           ``read_stats``, ``target2``, ``spec_stats``
6             scoreboard (bytes never written are compared with the device
              pattern at the coordinates of the map), ``rand_config``,
              ``one_bank_group``, ``target3``
7.1           scoreboard, ``partial_race``, ``rmw_rt_race``,
              ``rand_all_ports``, ``rt_bank_stream``, ``be_wait_order``
7.2           ``mrs_traffic``, ``rd_dbi_switch``, ``quiesce_sr``,
              ``quiesce_mrs``, ``self_refresh``, ``refresh_drain``
8             ``target2_rmw``, ``partial_race``, ``rd_dbi_switch``,
              ``rand_config``, DFI checker
9.1           DFI checker, ``r1``, ``spec_phases``
9.2, 9.3      DFI checker, device model, ``target1``
9.4           DFI checker, ``spec_odt``
9.5, 10.1     ``init``, device model
10.2          ``ref_idle``, ``ref_traffic``, ``ref_postpone``, ``zqcs``,
              ``spec_refresh``, device model
10.3          ``self_refresh``, ``quiesce_sr``, ``spec_self_refresh``,
              ``sr_refresh_count``, ``sr_pullin_credit``, ``sr_abandon``,
              refresh count model
10.4          ``mrs_traffic``, ``r11``, ``rd_dbi_switch``,
              ``spec_registers``, ``spec_self_refresh``
11            ``reg_access``, ``reg_errors``, ``r10``, ``spec_registers``,
              ``spec_reset``, ``spec_stats``
12            ``target1``, ``target2``, ``target2_rmw``, ``target3``
============  =================================================================

The rules below have no top-level check.

=======  ======================================================================
Section  Rule and reason
=======  ======================================================================
2        A parameter outside its range stops elaboration. A build that must
         fail cannot be in a test list.
5.2      ``RT_PORT`` naming an absent port on ``default`` and ``dq16_r2_p1``.
         The default build has every port, and the queue of ``dq16_r2_p1``
         leaves room for one best-effort line only.
5.2      The ``RT_RESERVE`` reserve applies to every read line when no port is
         real-time. It is checked with the class disabled only, by
         ``rt_reserve_edge``.
5.4      The latency sum and count saturate, and a latency is kept modulo 2^16.
         This needs 2^32 reads or a read held for 65,536 clocks.
7.1      At most five row hits go ahead of a request that holds its bank. The
         pins do not show the holder, and ``unit-sched`` checks it.
9.1      ACT and PRE take the phase opposite the WRITE in a write drain when
         the CAS phases differ. The pins do not show when a drain starts and
         ends.
9.3      Read data with no READ outstanding is counted and sets
         ``ERR_STATUS.UNEXPECTED_READ``. The PHY model cannot send it, and
         ``unit-dfi`` checks it.
11.2     An error event in the clock of its own write 1 to clear leaves the bit
         set. The clock of an error event cannot be placed from the pins.
=======  ======================================================================

The check of ``be_wait`` that the shortest age limits give no longer worst
wait than the largest is not a rule of the specification, which bounds only
the service of the oldest expired request of a bank.

3. Unit benches
===============

Each unit testbench is a self-checking SystemVerilog module with its own
reference functions. ``make test`` and ``make coverage`` run it on fixed
seeds in the builds below, and its target fails unless its closing line
reports no failure. Benches whose runs take seconds compile their C++
unoptimized, and the scheduler bench at ``-O1``, to shorten the builds.

=================  ============================================================
Target             Builds
=================  ============================================================
``unit-axi_port``  DQ 64, 32 and 16
``unit-map_arb``   twelve builds in one binary over every DQ and device width,
                   one and two ranks, depths 8 to 32 and one to four ports
``unit-sched``     default, and DQ 16 x8 with two ranks at depth 8
``unit-timing``    x16 and x8, one and two ranks
``unit-dfi``       ``pdc_dfi`` with ``pdc_maint`` at two ranks, and a one-rank
                   ``pdc_maint`` switched in for the cases that need it
``unit-datapath``  default, DQ 32 with three ports and two merge slots, DQ 16
                   with one port and one slot
``unit-csr``       four ports at depth 32, two ports at depth 16, one port at
                   depth 8 and DQ 16
``unit-models``    DQ 64 x16 with two ranks, DQ 16 x8 with one rank
=================  ============================================================

Each testbench checks the items below.

=================  ============================================================
Target             Checks
=================  ============================================================
``unit-axi_port``  random legal bursts against a reference memory, B order, R
                   order per ID and interleaving, WRAP returning to its first
                   line, FIXED bursts, full-rate W and R streams, the R bypass
                   and the last beat on R in the clock after its arrival,
                   statistics, the real-time line limit, reset in traffic and
                   an access right after it, no ready before enable
``unit-map_arb``   map, split order, admission room and the real-time reserve,
                   priority and round-robin, the lookup hold (``test_hold``),
                   the compare of the line being split (``test_in_split``),
                   parking and release (``test_park``, ``test_park_shared``),
                   arrival order under an endless rewrite
                   (``test_park_order``), the admission stop with a held line
                   (``test_stop_held``), aliasing above capacity, random
                   traffic
``unit-sched``     the cases that the design review names for R3 to R7, R9, S1
                   to S5, B1 to B4, C1, C2, C4, C6 to C9 and G6, and
                   "Bank-group stream at tCCD_S", "Write mode at the high
                   watermark", "Random traffic, DM on", "Row hits ahead of an
                   age holder" (at most five), "Privileged writes never trade
                   a merge slot", and the two cases in which an expired entry
                   behind a reservation must neither start a real-time write
                   turn nor end a write turn. Every case runs against the
                   bench's bank and timing model, with ``queues_empty_o``
                   checked in every clock
``unit-timing``    every answer for this clock and the next against a shadow
                   model at the reset timings, the largest field values and
                   small random sets, tCCD_S streams and read DBI changes, with
                   the DFI command register modelled in front of the tracker
                   and the properties of section 4.2 instantiated
``unit-dfi``       command encoding on both phases, write and read enable,
                   data, mask, fetch and ODT timing at several latencies, read
                   capture and tag pairing, unexpected read data, init, refresh
                   debt, self-refresh and mode-register writes. The
                   self-refresh entry is checked against the refresh count,
                   against clears of ``SR_REQ`` during its REF and ZQCS and in
                   every clock in which the last WRITE's recovery (CWL + 4 +
                   tWR) holds the quiesce PREA, and against clears swept
                   across the first SRE on one and two ranks. At tREFI = tRFC
                   + tZQCS + 24 with a ZQCS after every REF, each rank must
                   take SRE within (L + 2) tREFI of the start of its entry,
                   where L is the age in memory clocks of its oldest owed
                   refresh. The specification gives the entry no time, so the
                   bound assumes only that a REF and its ZQCS take less than
                   tREFI, without which a late rank could never finish. On two
                   ranks, rank 1 keeps counting through a long entry of rank
                   0, and in one run its count wraps and it takes SRE owing
                   refreshes. These runs are listed as
                   ``unit-dfi/entry_refi_two_ranks``, and failures of a case
                   listed in ``dv/tests/known_failing.txt`` are counted apart
                   as known
``unit-datapath``  every output in every clock against reference DM, DBI, merge
                   and routing functions, in every write mode with read DBI off
                   and on
``unit-csr``       every offset, field mask, position and reset value of
                   ``sw/pdc_regs.h`` through DPI-C, strobes, random accesses
                   against a register model, the static window, every refusal
                   rule, ``MRS_CMD``, ``ERR_STATUS``, the interrupt and a reset
                   in mid-transfer. The target first fails on any name of the
                   header that the bench does not read
``unit-models``    scripted DFI streams that break one rule each, so that the
                   PHY model, device model and DFI checker raise exactly the
                   expected error. PREA is placed one memory clock before and
                   exactly at tRAS, tRTP and write recovery of a bank other
                   than bank 0, and REF, SRE, ZQCS and MRS one clock before
                   and exactly at tRP after the last precharge, as is SRE at
                   tRFC. The early command must raise its error once and the
                   one on time none. A PREA beside a fresh ACT of the other
                   rank must raise none
=================  ============================================================

4. Formal proofs
================

4.1 Proofs
----------

The proofs below run under SymbiYosys in ``make formal``. Each property is
also written as concurrent SVA and run in Verilator.

=======================  ======================================================
Target                   Property
=======================  ======================================================
``make formal-timing``   every answer of ``pdc_timing`` equals that of a shadow
                         model, and every command it calls legal meets every
                         constraint (``dv/formal/timing``, section 4.2)
``make formal-sched``    the age bound of every queue entry of ``pdc_sched``
                         (``dv/formal/sched``, sections 4.3 to 4.6)
=======================  ======================================================

4.2 Timing tracker
------------------

The harness ``pdc_timing_fv`` lets the solver choose one row command and one
CAS in every clock. They are assumed to be legal by the tracker's answer for
this clock, to exist in the build and to take different phases and targets,
which is the contract the scheduler keeps. The tracker sees each command one
clock later from the DFI command register, as in the RTL. The shadow model
``pdc_timing_props`` keeps the age in memory clocks of the last command of
each kind per bank, bank group and rank. Its legality properties compare the
distance of every issued command on its phase with the programmed value. Its
exactness properties require every answer of the tracker, for this clock and
the next, to equal the shadow model's, so the tracker allows exactly the
legal commands. One more property requires the next-clock answer of an idle
clock to equal the answer one clock later.

The legality properties fall into the groups below.

===================  ==========================================================
Group                Distances checked
===================  ==========================================================
Bank                 ACT after ACT (tRC) and after PRE (tRP), PRE after ACT
                     (tRAS), after READ (tRTP) and after WRITE (write
                     recovery), CAS after ACT (tRCD)
Bank group and rank  tRRD_L, tRRD_S, tFAW, tCCD_L, tCCD_S, write-to-read from
                     the end of the write data (tWTR_L, tWTR_S), tRFC,
                     tZQinit, tZQCS, tMOD and tXS before any command but MRS
                     and SRX, tMRD between MRS commands, tRP after the last
                     PRE before REF, ZQ, SRE and MRS
Self-refresh         no command but SRX in self-refresh, SRX after SRE
                     (tCKESR), READ after SRX (tXSDLL) and after a DLL reset
                     (tDLLK)
PREA                 every bank of its rank as for PRE
Data bus             WRITE after READ (RL + 6 - CWL), data windows of
                     different ranks tRTRS apart
===================  ==========================================================

The proof is k-induction of depth 8 with smtbmc and bitwuzla at two small
timing sets, which the harness parameter ``TIMING_SET`` selects. Set 1 runs
in three tasks: x16 devices with one rank (``r1``) and two ranks (``r2``),
and x8 devices with four bank groups (``x8``). Set 2 runs on x16 devices with
one rank (``r1_set2``) and two ranks (``r2_set2``). Other timing values are
checked only by the timing unit testbench, which instantiates the same
properties.

The two sets are listed below in memory clocks, with the distances that the
tracker derives from them. Their odd and even values make both phases
matter.

==========================================  ===========  ===========
Value                                       Set 1        Set 2
==========================================  ===========  ===========
CL, read DBI, RL                            5, on, 7     12, off, 12
CWL                                         4            5
tRCD, tRP                                   3, 3         4, 4
tRAS, tRC                                   7, 10        8, 11
tRTP, tWR                                   2, 3         3, 3
tCCD_S, tCCD_L                              4, 5         4, 6
tRRD_S, tRRD_L                              2, 3         3, 3
tFAW                                        9            13
tWTR_S, tWTR_L                              1, 3         3, 3
tRFC, tXS                                   9, 10        10, 11
tMRD, tMOD                                  3, 5         4, 4
tZQinit, tZQCS                              11, 6        12, 7
tDLLK, tXSDLL                               8, 7         9, 12
tRTRS, tCKESR                               1, 3         2, 4
Write recovery (CWL + 4 + tWR)              11           12
Write to read (CWL + 4 + tWTR)              9, 11        12, 12
Read to write (RL + 6 - CWL)                9            13
Rank switch (same, read-write, write-read)  5, 8, 2      6, 13, -1
==========================================  ===========  ===========

Set 2 changes the relations that set 1 fixes. Read DBI is off, tRAS is past
tRC - tRP, tCCD_L is two clocks above the JEDEC minimum tCCD_S of 4, the tRRD
and tWTR pairs are equal and tXSDLL is above tXS. The rank-switch
write-to-read distance is -1, so a READ may follow a WRITE to the other rank
with no wait of its own, and most values have the other parity. A counter
whose distance is always covered by another one never decides an answer, so a
fault in it can only show in the other set. These counters are listed below.

====================================  =======================  ===============
Counter                               Set 1                    Set 2
====================================  =======================  ===============
tXSDLL                                covered by tXS           decides
tRRD_L, tWTR_L                        decide                   covered by the
                                                               equal S values
Rank switch, write to read            decides                  never loaded
Rank switch, read to write            covered by read to       equal to read
                                      write                    to write
====================================  =======================  ===============

Note that the rank-switch read-to-write counter decides no answer in either
set, because it passes the read-to-write turnaround only when tRTRS is above
2. A set with tRTRS 3 and a negative write-to-read switch has a longest
distance of 15 memory clocks and needs depth 10, at which its two-rank task
took 483 s, so it is not run. That counter is checked only by ``unit-timing``,
whose largest set has tRTRS 7 and whose random sets draw it from 0 to 7.

The depth must let the base case reach the first clock in which a count one
memory clock short on the longest distance passes a command. A read-to-write
turnaround one clock short fails in step 7 at 13 memory clocks (second row
below), which is the last step of depth 8. A fault on the 15-clock distance of
the set with tRTRS 3 gave only an induction failure at depth 8, and a
counterexample in step 8 at depth 10. Depth 8 therefore covers the longest
distance of set 2 (13, for tFAW, the read-to-write turnaround and the
rank-switch read-to-write distance) and that of set 1 (11).

The runs below were made outside ``make formal`` to check that the new tasks
can fail. Each applies one change to a copy of ``rtl/`` in the build folder,
with ``PDC_ROOT`` pointed at it.

.. list-table::
   :header-rows: 1

   * - Change
     - Old text
     - New text
     - Task
     - Result
   * - Register-command hold compared unsigned, ``pdc_timing.sv``
     - ``return distance + phase - 2 > limit;``
     - ``return unsigned'(distance + phase - 2) > unsigned'(limit);``
     - ``r2_set2``
     - counterexample to ``ExactRead`` at step 3 in 18 s. ``r2`` passes with
       the same change (118 s), because no distance of set 1 is below 2
   * - Read-to-write turnaround one memory clock short, ``pdc_timing.sv``
     - ``distance[DistRtw]        = rl + 6 - cwl;``
     - ``distance[DistRtw]        = rl + 5 - cwl;``
     - ``r1_set2``
     - counterexample to ``ExactWrite`` at step 7 in 39 s

The tasks took the wall-clock times below in one run of ``make formal-timing
SBY="sby --sequential"``, which runs them one after another, while the
machine had every core busy with other work. Each task runs its base case
and its induction as two processes. The run took 405 s, of which the tasks of
set 2 took 154 s.

=============  ===========  ===========
Task           Set          Time
=============  ===========  ===========
``r1``         1            46 s
``r2``         1            121 s
``x8``         1            80 s
``r1_set2``    2            51 s
``r2_set2``    2            103 s
=============  ===========  ===========

Set 2 also passed once on x8 devices with one rank in 92 s, outside ``make
formal``. That task is left out to keep the added time small, because the
group counters it adds are those of ``x8`` and set 2 hides two of the three
group distances behind their rank values.

4.3 Scheduler age bound
-----------------------

The harness ``pdc_sched_fv`` wraps ``pdc_sched`` at queue depth 4 and drives
it from free request and legality inputs. The age bound is not checked as one
property. It is split into the local properties of section 4.4, each with a
bound derived from the offer, reservation, turn and run rules and the
settings below, and the bound of a tracked entry is composed from them in
section 4.5. Every property is a clocked assertion of one expression over the
counters of the harness, and the same assertions run as concurrent SVA in
``make formal-sched-sim``.

The harness runs at the smallest settings at which every rule still acts.
They are listed below.

.. list-table::
   :header-rows: 1

   * - Item
     - Setting
   * - Scheduler
     - ``QUEUE_DEPTH`` 4, one rank of x16 devices (two bank groups of four
       banks), one merge slot, ``WRITE_BURST_LIMIT`` 1, ``TURN_CLOCKS`` 2,
       ``RUN_CLOCKS`` 2
   * - Configuration
     - DM on, read and write age limits 1, ``WQ_HIGH`` 3, ``WQ_LOW`` 1,
       real-time class off
   * - Requests
     - free in every clock, to both bank groups and all four banks, rows 0
       and 1, columns 0 to 3
   * - Legality
     - every ACT, PRE, READ and WRITE bit of a bank is free, with a fairness
       window of 1 clock

The environment assumptions are listed below with their reasons. No helper
invariant is assumed. Helpers are assertions of the same run.

.. list-table::
   :header-rows: 1

   * - Assumption
     - Reason
   * - Reset is asserted in the first clock and released after it
     - The proof starts from the reset state
   * - A request is dropped when its queue is full or when it writes a line
       that has a queued write
     - ``pdc_map_arb`` admits no other request ("Plasencia-DDRC
       Microarchitecture", section 4.3)
   * - A legality bit that has been low for ``FAIR_WINDOW`` clocks is forced
       high, and ``legal_now`` is ``legal_next`` of the previous clock
     - The timing tracker releases every constraint after its programmed
       distance. Without a window a bank could be held illegal forever and no
       wait would be bounded
   * - The tracked queue and index are held constant after reset
     - One tracked entry per run. The solver chooses it, so every entry is
       covered
   * - In the ``gap``, ``turns`` and ``order`` tasks, the registered command of
       stage 2 (``issue``) is cut free by ``cutpoint``, and a merge READ is
       marked as a write-queue command
     - The cut model holds every command sequence of the design and more, so
       a proof on it holds for the design. A read-queue candidate never
       carries a merge READ, and ``IssueShape`` asserts this on the full
       design
   * - In the ``narrow`` task, every request goes to bank 0 of bank group 0
       and to column 0 or 1
     - The task checks the phases from reset at a depth that finishes. The
       assumption only removes requests, so every counterexample it gives is
       a run of the design

The items below are left out of the harness. Each is covered by the test
named instead.

.. list-table::
   :header-rows: 1

   * - Left out
     - Covered by
   * - Real-time reads, their reservations and the handover
     - ``make unit-sched``, cases "C4 real-time reads before a free take", "C7
       handover count per bank", "Writes behind a real-time stream" and "R4
       real-time read waits on a write". Top-level test ``target2``
   * - Maintenance commands and rank blocks
     - ``make unit-sched``, cases "Random traffic, DM on" and "Random traffic,
       DM off" (refresh every 400 to 800 clocks). Top-level tests
       ``refresh_drain``, ``ref_traffic`` and ``target2``
   * - Merges (DM off)
     - ``make unit-sched``, cases "Random traffic, DM off", "R5 merge READs in
       both modes", "Rule 2 merge slot displacement", "Expired holder takes
       a slot from an expired write", "G6 merge slots held by top-class
       writes" and "Privileged writes never trade a merge slot". Top-level
       test ``target2_rmw``
   * - A second rank
     - ``make unit-sched`` on the build ``dq16_x8_r2_d8``, which runs every
       case above with two ranks
   * - Read FIFO back-pressure
     - ``make unit-sched``, cases "Random traffic, DM on" and "Random traffic,
       DM off" (FIFO busy in 10 percent of clocks)

Every random case of ``make unit-sched`` fails when an entry waits longer
than 2,000 clocks.

4.4 Local bounds of the age bound
---------------------------------

The counters of the harness and the bounds they are held to are given below.
Each bound is derived from the rules before any run. The age holder is the
valid reservation of a rank that is not real-time. One rank holds at most one
(``AgeHolderUnique``), so holders are served one after another. A queue event
of a queue is a grant to that queue or the clock in which its oldest expired
entry leaves.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
     - Bound
   * - ``HolderServed``
     - an age holder is released within ``HolderService`` clocks of its first
       clock
     - 39
   * - ``MissPhaseBounded``
     - past its grant lag, an age holder spends at most ``MissPhase`` clocks
       with its bank open on another row
     - 9
   * - ``ClosedPhaseBounded``
     - past its grant lag, an age holder spends at most ``ClosedPhase``
       clocks with its bank closed
     - 4
   * - ``HitPhaseBounded``
     - past its grant lag, an age holder spends at most ``HitPhase`` clocks
       with its bank open on its own row
     - 23
   * - ``PhasesInOrder``
     - past the grant lag, the holder's bank moves only from another row to
       closed to the holder's row
     - none
   * - ``ReadGrantFollows``, ``WriteGrantFollows``
     - while the queue has an expired entry and its oldest expired entry does
       not leave, a clock without an age holder comes at most ``GrantGap``
       times in a row
     - 3
   * - ``ReadTurnKept``, ``WriteTurnKept``
     - while the queue has an expired entry, the other queue takes at most
       ``OtherGrants`` grants between two events of the queue
     - 4
   * - ``AgeHolderUnique``
     - a rank holds at most one age holder
     - none
   * - ``GrantToOldest``
     - a grant goes to a valid expired entry, and no valid expired entry of
       its queue is older
     - none
   * - ``AheadNeverJoined``
     - an entry that stays valid never gains an older entry
     - none
   * - ``ExpiryInOrder``
     - every valid entry older than an expired entry is expired
     - none
   * - ``ExpiryOnTime``
     - the tracked entry is expired from its (``AGE_LIMIT`` + 1)-th clock
     - none

``HolderService`` is split by the state of the holder's bank. Every clock
of a holder is one of its first three clocks (the grant lag) or falls in
exactly one of three phases, and each phase has a counter of the holder's
clocks in it. ``HolderService`` is the sum of the grant lag and the three
phase bounds, which are listed below.

.. list-table::
   :header-rows: 1

   * - Part of a holder's service
     - Expression
     - Clocks
   * - Grant lag, the grant to the holder register and the gates of stage 1
     - 3
     - 3
   * - Miss phase, with the bank open on another row. It holds the run of
       that row, the three clocks in which hits can still be chosen after it
       ends, and the holder's PRE
     - (``RUN_CLOCKS`` + 3) + (``FAIR_WINDOW`` + 3)
     - 9
   * - Closed phase, with the bank closed. It holds the holder's ACT
     - ``FAIR_WINDOW`` + 3
     - 4
   * - Hit phase, with the bank open on the holder's row. It holds the
       WRITE that a read holder depends on, the holder's CAS and the
       direction turns around them
     - 7 x (``TURN_CLOCKS`` + 1) + 2
     - 23
   * - Total, ``HolderService``
     -
     - 39

Each command of the holder waits up to ``FAIR_WINDOW`` clocks for legality
and three clocks for the tables, because stage 1 skips a bank that was sent a
command in the two clocks before. The direction does not count in the miss
phase, because the holder's PRE is allowed in either mode.

In the hit phase a read holder with a dependency keeps both directions
claiming, so the modes take turns of ``TURN_CLOCKS`` + 1 clocks. In each
turn, stage 1 has two clocks whose choice stage 2 still makes in the same
turn. The dependency WRITE can lose both clocks of one write turn, to a row
hit that another entry sends to the bank before the row's run is done and to
one illegal clock. The holder's CAS can lose both clocks of one read turn, to
the clock in which its dependency clears and to one illegal clock. Neither
loses a second turn, because once the run is done no other entry may send a
command to the bank, and the fairness window leaves one of every two clocks
legal. In the worst case the bank opens in the last clock of a write turn.
The WRITE then issues after four more turns, the CAS after three turns more,
and the holder keeps the bank in the clock of its CAS, so the phase is
1 + 4 x 3 + 3 x 3 + 1 = 23 clocks.

The first derivation of the hit phase gave 20 clocks, with ``HolderService``
at 36 and ``AgeBound`` at 800. It let each command wait ``FAIR_WINDOW`` + 3
clocks within its own turns and missed the lost turns. The induction
counterexample of ``hit`` showed a dependency WRITE that lost a write turn in
this way, and random traffic on the harness in Verilator then broke
``HitPhaseBounded`` from reset (section 4.6). The bounds above were derived
again after that run. With ``HitPhase`` raised to 40 in a copy of the
testbench, 60 random runs of 300,000 clocks (seeds 1 to 30,
``+legal_scale=45``, ``+bank_mask=4`` and ``+bank_mask=6``) reached a hit
phase of 22 clocks and a holder of 30 clocks.

``GrantGap`` is 3. A release reaches the bank flags of the entries two
clocks after the holder's last clock, and the offer is registered, so the
head of a queue in the released bank is granted in the third clock without a
holder. An entry that has just expired is offered in the clock after its
expiry and granted in the same clock.

``OtherGrants`` is 4. Between two events of a queue, the other queue can take
the rank in the clock in which the new head is not yet offered, and once more
in the two clocks after that holder's release when it held the head's bank,
because the stale bank flag hides the head. It can win one contest on the
turn, which can again be followed by a grant in the hidden clocks. The turn
then gives the next contest to the queue. A grant in the hidden clocks goes to
another bank, because the other queue's entries of the head's bank are hidden
by the same flag, so no third hidden window follows. The count of 4 is
reached on the full design (``OtherAtLimit``).

4.5 Composed age bound
----------------------

The bound of a tracked entry is composed from the properties of section 4.4.
The entry is expired from its (``AGE_LIMIT`` + 1)-th clock
(``ExpiryOnTime``). The entries older than it are then expired
(``ExpiryInOrder``) and none joins them (``AheadNeverJoined``), so at most
``QUEUE_DEPTH`` - 1 are ahead of it. Every grant to its queue goes to the
oldest expired entry (``GrantToOldest``), which is the entry or one ahead of
it, and that holder leaves within ``HolderService`` clocks. Each entry ahead
and the entry itself therefore leave once, by a grant and its service or as a
row hit, and each queue event removes one of them. Before each event the
other queue takes at most ``OtherGrants`` grants (``ReadTurnKept``,
``WriteTurnKept``). A holder in progress when the entry expires is among those
grants or one of the entries ahead. Each clock after expiry either has an
age holder, or belongs to a stretch without one that ends within
``GrantGap`` clocks in a grant or in the clock in which the oldest expired
entry leaves (``ReadGrantFollows``, ``WriteGrantFollows``). The terms are
listed below.

.. list-table::
   :header-rows: 1

   * - Term
     - Expression
     - Clocks
     - Property
   * - Before expiry
     - ``AGE_LIMIT``
     - 1
     - ``ExpiryOnTime``
   * - Holders, ``Holders``
     - ``QUEUE_DEPTH`` x (``OtherGrants`` + 1) x ``HolderService``
     - 780
     - ``HolderServed``, ``GrantToOldest``, ``AheadNeverJoined``,
       ``ExpiryInOrder``, ``ReadTurnKept``, ``WriteTurnKept``
   * - Stretches without a holder
     - (``Holders`` + ``QUEUE_DEPTH`` + 1) x ``GrantGap``
     - 75
     - ``ReadGrantFollows``, ``WriteGrantFollows``
   * - Clocks in which an entry ahead leaves with no holder
     - ``QUEUE_DEPTH``
     - 4
     - ``AheadNeverJoined``
   * - Total, ``AgeBound``
     -
     - 860
     -

The composition is an argument, not a solver run. ``TrackedAgeBound`` checks
the composed bound in simulation only.

4.6 Age bound runs
------------------

The sby file ``dv/formal/sched/sched.sby`` holds nine tasks. ``make
formal-sched`` runs ``cover``, ``shape``, ``phases``, ``gap``, ``turns`` and
``order`` one after another, each with a timeout that fails the target (30
minutes for ``phases``, 15 for the others). ``make formal-sched-service``
runs ``service`` and ``hit`` outside ``make formal``, because neither has
been proved. ``make formal-sched-narrow`` runs ``narrow`` outside ``make
formal``, because it repeats a bounded part of what ``phases`` proves. Its
use is to reach a planted fault of the phases from reset. The tasks are
listed below.

.. list-table::
   :header-rows: 1

   * - Task
     - Model
     - Properties
     - Engine
     - Result
   * - ``cover``
     - full design
     - ``TrackedAfterTurn``, ``BothQueuesRefilled``, ``GapAtLimit``,
       ``OtherAtLimit``
     - smtbmc yices, depth 30
     - passed in 47 s. ``GapAtLimit`` at step 11, ``TrackedAfterTurn`` at
       step 13, ``BothQueuesRefilled`` at step 16, ``OtherAtLimit`` at step 21
   * - ``shape``
     - full design
     - ``IssueShape``
     - abc pdr
     - proved in 4 s
   * - ``phases``
     - full design
     - ``MissPhaseBounded``, ``ClosedPhaseBounded``, ``PhasesInOrder``,
       ``AgeHolderUnique``, and the helpers ``HolderConsistent``,
       ``DependencyQueued``, ``CountsMatch``, ``TableMatches`` and
       ``EntriesSane``
     - smtbmc yices, k-induction of depth 14
     - proved in 233 s. Induction fails at depth 12
   * - ``hit``
     - full design
     - ``HitPhaseBounded``, the properties and helpers of ``phases``, and
       the helpers ``PhasesMatchService``, ``RunMatchesPhase``,
       ``TurnWithinLimit``, ``IssueMatchesTable`` and
       ``DependencySameAddress``
     - smtbmc yices, k-induction of depth 24
     - not proved. Stopped by its 15-minute timeout, with the base case at
       step 18 and the induction on its full window of 24 steps. With the
       first bound of 20 the induction failed with a dependency WRITE that
       lost a write turn, the case of section 4.4. With the bound of 23 and
       without ``RunMatchesPhase`` and ``TurnWithinLimit`` it failed in 608 s
       from a state whose run counter had missed the clocks since the ACT
   * - ``narrow``
     - full design, requests to one bank
     - ``MissPhaseBounded``, ``ClosedPhaseBounded``, ``PhasesInOrder``
     - abc bmc3, depth 24
     - passed in 203 s
   * - ``gap``
     - ``issue`` cut free
     - ``ReadGrantFollows``, ``WriteGrantFollows``
     - abc pdr
     - proved in 290 s. Earlier runs of the same model took 50 s, 70 s, 290 s
       and 411 s
   * - ``order``
     - ``issue`` cut free
     - ``AgeHolderUnique``, ``GrantToOldest``, ``AheadNeverJoined``,
       ``ExpiryInOrder``, ``ExpiryOnTime``
     - abc pdr
     - proved in 9 s
   * - ``turns``
     - ``issue`` cut free
     - ``ReadTurnKept``, ``WriteTurnKept``
     - abc bmc3, depth 30
     - passed in 126 s
   * - ``service``
     - full design
     - ``HolderServed``, ``IssueShape``, the properties of ``order``, and the
       helpers ``HolderConsistent``, ``DependencyQueued`` and ``CountsMatch``
     - smtbmc yices, k-induction of depth 40
     - not finished. A run with ``HolderServed``, ``AgeHolderUnique``,
       ``IssueShape`` and the helpers was stopped after 28 minutes, when the
       induction had unrolled 31 of its 40 steps and the base case had
       checked 18. abc pdr on ``HolderServed`` and ``AgeHolderUnique`` proved
       the second and ran 8 minutes without a result on the first. abc bmc3 with ``HolderServed`` alone checked 43 steps in 45 s
       and did not finish step 44, the first at which a holder granted after
       reset can pass 36 clocks (the first bound), in 11 minutes

The ``hit`` task adds the helpers below to those of ``phases``. Each also
runs as concurrent SVA in ``make formal-sched-sim``.

.. list-table::
   :header-rows: 1

   * - Helper
     - Statement
   * - ``PhasesMatchService``
     - the three phase counters add up to the holder's clocks past its grant
       lag
   * - ``RunMatchesPhase``
     - in the hit phase, the row-run clock counter of the holder's bank has
       counted at least the clocks of the phase, up to ``RUN_CLOCKS``
   * - ``TurnWithinLimit``
     - the CAS count of a turn stays within ``WRITE_BURST_LIMIT``
   * - ``IssueMatchesTable``
     - the registered ACT goes to a closed bank, and the registered PRE and
       CAS to an open one
   * - ``DependencySameAddress``
     - the write that a read depends on has the read's address

``make formal-sched`` took 712 s with the tasks run one at a time, on eight
cores with a load average of about 3.

Yosys and its slang front end run on one thread in every proof
(``YOSYS_MAX_THREADS=1`` and ``read_slang --threads 1``), because with
threads Yosys crashed now and then while it prepared a model on a loaded
machine. With twelve preparations of the ``order`` model side by side, 9 of
280 runs crashed with threads and none of 240 on one thread. Valgrind also
reports reads of uninitialized memory in ``SigSpec::extract`` after
``read_slang`` and ``opt_clean``, which have not been traced further.

The bounded ``turns`` check can fail only after the other queue has taken its
fourth grant in one interval. On the cut model that count is first reached at
step 16 (the run with ``OtherGrants`` lowered to 3 below fails there), and on
the full design at step 21 (``OtherAtLimit``). Both queues have been filled,
drained and refilled at step 16. Depth 30 therefore checks 14 clocks past the
first state in which a fifth grant could come. It does not cover every
reachable state.

The runs below were made outside ``make formal`` to check that the proofs can
fail. Each applies one change to a copy of the RTL (``sed`` on a copy of
``rtl/`` in the build folder, with ``PDC_ROOT`` pointed at it), or runs the
harness with one bound lowered below its derivation.

.. list-table::
   :header-rows: 1

   * - Change
     - Old text
     - New text
     - Task
     - Result
   * - Earlier offer rule, ``pdc_sched_queue.sv``
     - ``assign exp_win = pick_first(valid_q & ~leaving & expired_q, older_q) & ~age_held_q;``
     - ``assign exp_win = pick_first(valid_q & ~leaving & expired_q & ~age_held_q, older_q);``
     - ``order``
     - counterexample to ``GrantToOldest`` at step 14 in 25 s. The same change on the full design (``issue`` not cut, abc bmc3, depth 25) fails ``GrantToOldest`` at step 10 in 18 s
   * - Age matrix update of the older entries dropped, ``pdc_sched_queue.sv``
     - ``older_q[i] <= older_q[i] | alloc_onehot;``
     - ``older_q[i] <= older_q[i];``
     - ``gap``
     - counterexample to ``WriteGrantFollows`` at step 12 in 20 s
   * - Oldest expired entry left out of the offer in a clock whose registered
       command holds a row command, ``pdc_sched_queue.sv``
     - ``assign exp_win = pick_first(valid_q & ~leaving & expired_q, older_q) & ~age_held_q;``
     - ``assign exp_win = pick_first(valid_q & ~leaving & expired_q, older_q) & ~age_held_q & ~{QUEUE_DEPTH{issue_i.row_valid}};``
     - ``gap``
     - counterexample to ``ReadGrantFollows`` at step 9 in 22 s
   * - ``GrantGap`` lowered to 2 (``-G GRANT_GAP=2``)
     - 3
     - 2
     - ``gap``
     - counterexample to ``ReadGrantFollows`` at step 12 in 31 s
   * - ``OtherGrants`` lowered to 3 (``-G OTHER_GRANTS=3``)
     - 4
     - 3
     - ``turns``
     - counterexample to ``WriteTurnKept`` at step 16 in 34 s
   * - Early PRE of a write holder blocked, ``pdc_sched_queue.sv``
     - ``pre_ok = (privileged_q[e] && run_done_q[e]) ||``
     - ``pre_ok = (privileged_q[e] && run_done_q[e] && !WRITE) ||``
     - ``phases``, ``narrow``
     - ``phases``: induction step fails on ``MissPhaseBounded``, with a write
       holder ten clocks in the miss phase. Its base case was stopped before
       it ended. ``narrow``: counterexample to ``MissPhaseBounded`` from reset
       at step 20 in 21 s. ``make formal-sched-sim`` fails
       ``MissPhaseBounded`` at 37,695 ps of simulation time
   * - ``HitPhase`` at its first derivation, ``pdc_sched_fv_pkg.sv``
     - ``localparam int unsigned HitPhase = 1 + 4 * TurnLength + 3 * TurnLength + 1;``
     - ``localparam int unsigned HitPhase = 20;``
     - ``make formal-sched-sim``, last run
     - fails ``HitPhaseBounded`` at 508,385 ps, in clock 50,838

``make formal-sched-sim`` runs the harness with every property above and
``TrackedAgeBound`` as concurrent SVA. Its results are listed below.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - Random traffic, 200,000 clocks for each of the eight entries
     - passed for all eight entries. Longest wait 95 clocks against the bound of 860. Longest holder 23 of 39 clocks, longest hit phase 13 of 23, longest stretch without a holder 3 of 3, most grants of the other queue 4 of 4
   * - ``DIRECTED`` at 1, 20,000 clocks for each entry
     - passed. Longest wait 98 clocks (read entries 1 to 3). Write entries 2 and 3 are never written. Longest holder 14 clocks, stretch 3, grants of the other queue 3
   * - ``DIRECTED`` at 2, 20,000 clocks for each entry
     - passed for all eight entries. Longest wait 103 clocks (read entry 1). Longest holder 14 clocks, stretch 3, grants of the other queue 4
   * - Seed 8, entry 0, ``+legal_scale=45 +bank_mask=4``, 100,000 clocks
     - passed. Longest hit phase 22 of 23, longest miss phase 8 of 9
   * - Stress runs outside ``make formal``, 300,000 clocks on seeds 1 to 3
       with ``+legal_scale=0``, ``+legal_scale=50``, ``+bank_mask=4
       +col_mask=1`` with either legality scale, and ``+bank_mask=5
       +legal_scale=0``
     - passed against the first bounds (``AgeBound`` 800, ``HolderService``
       36). Longest wait 136 clocks, longest holder 28 clocks, stretch 3 of
       3, grants of the other queue 4 of 4

5. Protocol models
==================

The same-line hazard protocol and the two-stage pick are model-checked with
rumur by ``make model``, outside CI. "Plasencia-DDRC Protocol Models" gives
their scope, checks, omissions and results, and lists in its section 4.2
each counterexample with the test that covers it. ``make model`` also clears
each protocol switch of the models in turn and fails unless every one gives
a counterexample.

6. Mutants
==========

6.1 Method
----------

``dv/mutants/mutants.tsv`` holds 30 planted faults, one line each, with the
file, the line, the old and new text and the test that must catch it.
``dv/mutants/draw.sh`` draws the lines with ``shuf`` across the units, half
of them in control logic, and picks each fault from a fixed list of
operators. Rows are only added, and a row leaves the table only when it does
not build or its line is gone.

``make mutants`` applies each mutant to a copy of the RTL and runs its test.
When the line has moved, the runner finds it by its old text, and a row whose
text is no longer in the file is reported as broken. The tests run in
parallel, and the mutants of one test run one after another in one copy of
the tree, so that their Verilator C++ names the same source paths and ccache
reuses every file that the fault leaves unchanged. A mutant is killed when
its test fails, including by the testbench's cycle watchdog. A build error, a
missing verdict or a run past 1,800 s of wall-clock time is reported as such
and is never a kill.

A mutant that no test can catch may instead be proved equivalent by eqy
(``dv/mutants/equivalence``), with the ``abc pdr`` engine on every partition.
The proof refuses a row whose old text differs from the proved text. The
original design starts unknown, and an output bit is compared only where the
original is known, so a changed reset value must not be visible in any clock
after the reset. A survivor that is neither killed nor proved is listed with
its reason in ``dv/mutants/waivers.tsv`` (at most two) or in
``dv/mutants/known_survivors.tsv``, which the README repeats as known issues.

6.2 Survivors
-------------

The mutants below survive their tests and are waived.

======  =======================================================================
Mutant  Reason
======  =======================================================================
M5      The DFI write-enable parity register is reloaded from the
        configuration in every clock after reset, and no command reaches the
        DFI in the first clock after reset.
M20     The read-DBI beat index is loaded with every captured beat and is
        never read before its first load.
======  =======================================================================

7. Coverage
===========

7.1 Method
----------

``make coverage`` is the test run of CI. It builds the top-level testbench of
every build in the test lists with ``--coverage-line --coverage-user``,
builds and runs every build of every unit testbench through its own make
target with the same flags, and runs every line of the four test lists
through ``dv/tests/run_top.sh`` under the rules of ``make test``. Only a
passing run keeps its data file. The files are merged with
``verilator_coverage``, and ``dv/coverage/cov_report.py`` prints the figures
of the RTL under ``rtl/`` per unit, every line and branch missed and the
cover point checks.

A line counts as covered when any coverage point that spans it was reached.
A branch is one arm of an ``if`` or a ``case``, or one side of a conditional
operator, as Verilator places its points. Instances of one module are added
together. The target fails on any of the conditions below and ends with the
line ``coverage: N passed, M failed``.

* A testbench or unit testbench build fails.
* A run fails that ``dv/tests/known_failing.txt`` does not list. A listed run
  is reported and left out of the merge.
* A passing run left no data file, or a data file holds a line that the
  report cannot parse.
* The line or branch total is below 90 percent, compared before rounding.
* An RTL cover property was never hit, or a scenario cover point of section
  8.2 was not hit in its own run.
* An exclusion no longer holds its token on its first line.

7.2 Exclusions
--------------

``dv/coverage/exclusions.txt`` gives each excluded line range with a token
that must stay on its first line and the reason. The report fails when the
token has moved, so every exclusion is looked at again after an RTL edit. The
exclusions are listed below by group.

======================================  =======================================
Lines                                   Reason
======================================  =======================================
``pdc_dfi`` default encoding arm        every command has an arm of its own
``pdc_dfi`` ODT lead clamps             CWL and CL are at least 9
``pdc_maint_refresh`` limit clamps      the register block refuses
                                        ``REF_POSTPONE`` of 0 and
                                        ``REF_PULLIN`` above 8
``pdc_sched_banks`` ``bank_used``       called only in generate conditions
``pdc_maint`` init order                Verilator does not count case arms
                                        that end in ``return``, although the
                                        function runs
``pdc_axi_port_stats`` saturation       needs 2^32 reads or clocks
======================================  =======================================

Note that the last two are not proved unreachable. The arms that end in
``return`` are not measured, and saturation of the statistics is not tested.

8. Cover points
===============

8.1 RTL cover properties
------------------------

Every ``PDC_COVER`` property of the RTL (68 in all) is a cover point, and
``make coverage`` fails if one was never hit in the merged data of every run.
Most are reached by the functional tests of ``dv/tests/top_tests.txt``, and
20 of them are also the scenario cover points of section 8.2, checked in
their own runs. ``UnexpectedReadData`` is reached only by ``unit-dfi``,
because the PHY model cannot send unrequested data.

Note that ``AllSlotsBusy`` and ``ReadTagsBackpressured`` are hit in ``init``
and ``reg_access``, which send no AXI traffic, so their counts do not show
that traffic reached the case their names describe.

8.2 Scenario cover points
-------------------------

The scenarios below are the cover points of this plan.
``dv/coverage/cover_points.txt`` maps each to a cover property and to the run
that must hit it, and ``make coverage`` checks the count of that property in
the data file of that run alone. A scenario whose property is not in the RTL
fails its check. Each run is of the default build on seed 1 unless another
build or a unit testbench is named.

==============================  ===============================================
Cover property                  Run and scenario it reaches
==============================  ===============================================
``RefreshForced``               ``ref_postpone`` forces a refresh at the
                                postpone limit
``PulledInRefresh``             ``ref_idle`` pulls a refresh in while idle
``RefreshInWriteDrain``         ``refresh_drain`` requires a refresh to fall
                                due during a write drain
``ForcedRefreshWhileDraining``  ``quiesce_sr`` and ``quiesce_mrs`` (two points)
                                each require a forced refresh in the drain
                                before SRE or the MRS
``ZqcsAfterRefresh``            ``zqcs`` issues ZQCS after a refresh
``SelfRefreshEntered``          ``self_refresh`` enters self-refresh
``SelfRefreshExit``             ``self_refresh`` leaves self-refresh
``SreWaitsForTick``             ``sr_refresh_count`` holds an SRE back for a
                                refresh about to fall due
``EntryAbandoned``              ``sr_abandon`` abandons a self-refresh entry
``RunTimeModeWrite``            ``mrs_traffic`` writes a mode register under
                                traffic
``CoverMergeFill``              ``partial_race`` fills a merge slot by a merge
                                READ
``MergeSlotTaken``              ``unit-sched-default`` lets the holder's
                                write take a filled merge slot ("Rule 2 merge
                                slot displacement")
``WriteTurnAgainstRt``          ``unit-sched-default`` gives the writes a turn
                                against a real-time stream ("Writes behind a
                                real-time stream")
``CoverWriteDbi``               ``target2_rmw`` encodes write DBI
``CoverReadDbi``                ``rd_dbi_switch`` decodes read DBI
``WriteModeByWatermark``        ``write_mode`` enters write mode at the high
                                watermark as its only cause
``WriteModeByUrgency``          ``write_mode`` enters write mode for an urgent
                                write
``WriteModeByExpiry``           ``write_mode`` enters write mode for an
                                age-expired write
``BankGroupAlternation``        ``target3`` alternates bank groups at tCCD_S
``RtBankReserved``              ``target2`` reserves a bank for a real-time
                                read
``CoverReserveBlocks``          ``target2`` holds a best-effort read by the
                                real-time reserve
``CoverLookupHold``             ``partial_race`` holds a second write of a line
                                at the same-line lookup
``RankSwitchRead``              ``rand_all_ports`` of ``dq32_x8_r2`` reads the
                                second rank
==============================  ===============================================

9. Results
==========

The figures below come from the CI run of this revision (``make ci``), whose
steps are the make targets named. ``make model`` runs outside CI, and its
results are given in "Plasencia-DDRC Protocol Models". ``make synth``, ``make
pnr`` and ``make gate`` also run outside CI, and the README gives their
results.

.. list-table::
   :header-rows: 1

   * - Check
     - Result
     - Target
   * - Top-level runs of the four test lists on the five builds
     - 168 passed, 0 failed, ``be_wait_order`` failed as listed
     - ``make coverage``
   * - Unit testbenches, every build
     - 19 passed, 0 failed
     - ``make coverage``
   * - Line and branch coverage with the exclusions of section 7.2
     - lines 2,778 of 2,804 (99.1 percent), branches 817 of 821 (99.5 percent)
     - ``make coverage``
   * - RTL and scenario cover points
     - 97 passed, 0 failed (95 in the run, and 97 from the same data with
       the two self-refresh points added after it)
     - ``make coverage``
   * - Mutants
     - 28 killed, 0 proved equivalent, 2 waived, no survivor
     - ``make mutants``
   * - Timing tracker proof, tasks ``r1``, ``r2``, ``x8``, ``r1_set2`` and
       ``r2_set2``
     - passed, k-induction of depth 8 on every task
     - ``make formal``
   * - Lint and elaboration, every build
     - passed
     - ``make lint``, ``make elab``

The age-bound results are given in section 4.6. ``dv/tests/known_failing.txt``
lists two known failures, the top-level test ``be_wait_order`` and the case
``entry_refi_two_ranks`` of ``unit-dfi``, which its bench counts apart.
