Plasencia-DDRC
==============

Plasencia-DDRC is a DDR4 SDRAM controller in SystemVerilog for one channel of
DQ 16, 32 or 64 bits, built from x16 or x8 devices in one or two ranks, at
DDR4-2133. Up to four AXI4 ports share the channel through a bank-group-aware
reordering scheduler, and one of them can be given a bounded read latency. The
controller ends at a DFI 1:2 PHY interface and runs on one clock at half the
memory clock (533 MHz).

```
             +--------------+   +-------------+   +--------------+   +-----------+
 AXI4 x4 <-->| pdc_axi_port |-->| pdc_map_arb |-->|  pdc_sched   |-->|  pdc_dfi  |<--> DFI 1:2
             +------+-------+   +-------------+   +--+--------+--+   +-----+-----+
                    |                                |        |            |
                    |                     +----------+-+   +--+---------+  |
                    |                     | pdc_timing |   | pdc_maint  |  |
                    |                     +------------+   +------------+  |
                    |          +--------------+                            |
                    +<-------->| pdc_datapath |<-------------------------->+
                               | DM, DBI, RMW |
                               +--------------+
 APB4 <--> pdc_csr --> configuration to every unit
```

The ports and registers are specified in "Plasencia-DDRC Interface
Specification" and the design in "Plasencia-DDRC Microarchitecture", both in
`doc/` with the verification plan, the protocol models and the design review.

1. Features
-----------

- AXI4 slave ports with data four times the DQ width. INCR and WRAP bursts of
  any length and size, narrow and unaligned, are split into 64-byte lines, and
  read data keeps AR order per ID.
- Port buffers in one-port SRAM macros. A write is answered once queued, and at
  most one write per line is queued, a later one being parked in its port while
  other ports go on.
- Three address maps selected at run time (row-bank-column, row-column-bank
  with the bank group lowest, and an XOR interleave).
- Read and write queues of 8 to 32 bursts with an open-page policy, a two-stage
  first-ready pick with age limits, write drain between watermarks and
  bank-group alternation at tCCD_S.
- A real-time port with strict priority, reserved read-queue entries and a bank
  reservation, which bound its worst read latency.
- A timing tracker with phase-exact counters for all programmed constraints.
- Init, refresh with pull-in and postpone, ZQ short calibration, self-refresh
  and mode-register writes through a quiesce.
- DM or write DBI with read-modify-write for partial writes, read DBI, and APB4
  registers with a C header (`sw/pdc_regs.h`).

2. Builds
---------

The first five builds below are shipped and run in CI. Together they cover
every DQ width, device width, rank count and port count, queue depths of 8,
16, 24 and 32, and the smallest ID width, buffer depth and merge slot count.
The `layout` build is the reduced build of `make pnr` and `make gate`.

| Build         | DQ | Device | Ranks | Queue depth | Ports | ID width | Buffer lines | Merge slots |
|---------------|----|--------|-------|-------------|-------|----------|--------------|-------------|
| `default`     | 64 | x16    | 1     | 32          | 4     | 4        | 32           | 4           |
| `dq32_x8_r2`  | 32 | x8     | 2     | 16          | 2     | 4        | 32           | 4           |
| `dq16_r2_p1`  | 16 | x16    | 2     | 8           | 1     | 4        | 32           | 4           |
| `dq16_x8_d24` | 16 | x8     | 1     | 24          | 3     | 4        | 32           | 4           |
| `dq16_id1_b4` | 16 | x16    | 1     | 8           | 2     | 1        | 4            | 1           |
| `layout`      | 16 | x16    | 1     | 8           | 2     | 4        | 32           | 4           |

3. Running
----------

The test command is `make ci`. `.ci/run` installs any missing Debian package
and calls `make ci JOBS="$(nproc)"`, which runs `coverage`, `formal`,
`mutants`, `lint` and `elab` side by side and ends with one summary line.
`coverage` is the test run of CI, with assertions on and from random initial
state. The make targets are listed below.

| Target          | What it runs                                                                        |
|-----------------|-------------------------------------------------------------------------------------|
| `make lint`     | Verilator `-Wall` and slang on every build                                          |
| `make test`     | unit benches and top-level test lists on fixed seeds                                |
| `make elab`     | Yosys elaboration with latch, loop and driver checks                                |
| `make coverage` | the tests of `make test` on instrumented builds, then line, branch and cover points |
| `make formal`   | SymbiYosys proofs of the timing tracker and the age bound, also in Verilator        |
| `make mutants`  | the 30 one-line faults of `dv/mutants/mutants.tsv` against their tests              |
| `make model`    | Murphi models of the hazard protocol and the pick pipeline (outside CI)             |
| `make synth`    | synthesis and timing of the default build on ASAP7 (outside CI)                     |
| `make pnr`      | layout of the `layout` build, unit by unit (outside CI)                             |
| `make gate`     | the synthesized `layout` netlist in Icarus Verilog from X (outside CI)              |

4. Real-time read bound
-----------------------

The bound below is derived before any run from the reset timings of
"Plasencia-DDRC Interface Specification", section 11.2, in memory clocks (tCK).
The real-time port holds at most `RT_MAX_LINES` = 4 lines in flight, the PHY
model returns read data `tphy_rdlat` = 10 memory clocks after the read enable,
and read DBI is off, so RL is CL. `TurnClocks` = 64 and `RunClocks` = 32 are
the turn and row-run limits of the scheduler. Latency runs from the AR
handshake to RVALID of the last beat.

| Term                                        | Expression                                                                                                                                                                        | tCK  |
|---------------------------------------------|-----------------------------------------------------------------------------------------------------------------------------------------------------------------------------------|------|
| Admission, pick and DFI register            | 4 controller clocks                                                                                                                                                               | 8    |
| One maintenance window                      | max(tRAS, CWL + 4 + tWR) + tRP + tRFC + tZQCS                                                                                                                                     | 553  |
| Maintenance handshakes of that window       | 3 controller clocks, one per PREA, REF and ZQCS                                                                                                                                   | 6    |
| One write-to-read turnaround                | CWL + 4 + tWTR_L                                                                                                                                                                  | 23   |
| Bank reservation grant                      | 1 controller clock                                                                                                                                                                | 2    |
| Bank preparation                            | tRAS + tRP + tFAW + tRCD                                                                                                                                                          | 98   |
| CAS slot                                    | tCCD_L                                                                                                                                                                            | 6    |
| Read return                                 | trddata_en + tphy_rdlat + 4 + 2                                                                                                                                                   | 29   |
| One write service for a same-line hazard    | tCCD_L + RL + 4 + tphy_rdlat + (RL + 6 - CWL) + 4 + (CWL + 4 + tWTR_L) + 2 x (TurnClocks + 2)                                                                                     | 204  |
| Three earlier real-time lines               | 3 x (tRC + hazard write service)                                                                                                                                                  | 765  |
| One age holder of the bank                  | max(2 x (TurnClocks + 2), 2 x (RunClocks + 3) + tRP + tFAW + tRCD) + (tCCD_L + RL + 4 + tphy_rdlat) + 2 x (TurnClocks + 2) + (CWL + 4 + tWTR_L) + (RL + 6 - CWL) + 2 x tCCD_L + 2 | 346  |
| One write turn against the real-time stream | 2 x (TurnClocks + 2) + CWL + 4 + tWTR_L                                                                                                                                           | 155  |
| Total                                       |                                                                                                                                                                                   | 2195 |

The bound is 2195 tCK, which is 1098 controller clocks, rounded up. The PREA
of the maintenance window waits for tRAS after the last ACT of the rank or for
write recovery after its last WRITE, whichever ends later. A window that falls
between the real-time read's ACT and its CAS closes the row, and the ACT after
the refresh then takes the place of the first one in the bank preparation. The
last two terms are counted once each, because an expired request takes the
real-time bank at most once in `RT_MAX_LINES` real-time reservations and
writes take one turn against a real-time stream at most once in
`RT_MAX_LINES` lines ("Plasencia-DDRC Microarchitecture", sections 5.2 and
5.3). Self-refresh and mode changes are outside the bound.

5. Measured results
-------------------

The figures below were measured by `make coverage` on the shipped RTL, at the
pins of the testbench, on seed 1 of the default build unless stated.
`make test-sys` and `make test-cfg` run the same tests without coverage.

| Figure                                                           | Requirement                            | Measured                                        | Test                |
|------------------------------------------------------------------|----------------------------------------|-------------------------------------------------|---------------------|
| AR handshake to ACTIVATE, idle bank                              | at most 3 clocks                       | 3 clocks on four builds                         | `target1`           |
| DFI valid of the last read beat to RVALID                        | 1 clock                                | 1 clock on four builds                          | `target1`           |
| Same, read DBI on                                                | 2 clocks                               | 2 clocks on four builds                         | `target1`           |
| Real-time worst read latency, three ports saturating, refresh on | at most 1098 clocks                    | 381 (seed 1), 358 (seed 2)                      | `target2`           |
| Same, DM off with partial writes                                 | at most 1098 clocks                    | 443                                             | `target2_rmw`       |
| Data bus busy, sequential 64-byte reads, map mode 1              | at least 90 percent                    | 94.3 percent                                    | `target3`           |
| Same stream, map mode 0 (row-bank-column)                        | none                                   | 64.0 percent                                    | `target3`           |
| Same stream, map mode 2 (XOR interleave)                         | none                                   | 94.4 percent                                    | `target3`           |
| Streaming writes beside a port rewriting one line                | no loss beyond what the rewriter takes | 333.3 lines per 1000 clocks alone and beside it | `write_hold_stream` |
| Best-effort requests to the bank of a real-time stream           | each within the bound of its test      | worst read 110, worst write 90 clocks           | `rt_bank_stream`    |

6. Verification
---------------

The sign-off checks are listed below. "Plasencia-DDRC Verification Plan" gives
the tests, proofs and settings behind them.

| Check                                         | Result                                                                                                                                                                                                                                                                                                        | Target                      |
|-----------------------------------------------|---------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------|-----------------------------|
| CI time                                       | eight cores, beside no other job: `ci: 5 passed, 0 failed` in 16.4 minutes (coverage 977 s, formal 969 s, mutants 867 s side by side). Two cores (`taskset -c 0,1`, alone on the machine): `ci: 5 passed, 0 failed` in 63.5 minutes (coverage 3,767 s, formal 1,657 s, mutants 2,083 s, longest mutant 196 s) | `.ci/run`                   |
| Unit benches and top-level tests, every build | 19 unit bench builds and 168 top-level runs passed, `be_wait_order` failed as listed, and the `unit-dfi` bench counted its listed case `entry_refi_two_ranks` apart                                                                                                                                           | `make coverage`             |
| Line, branch and cover point coverage         | lines 2,778 of 2,804 (99.1 percent), branches 817 of 821 (99.5 percent) with the listed exclusions, 97 cover point and exclusion checks passed (95 in the CI run, and 97 from its data with two self-refresh points added after it)                                                                           | `make coverage`             |
| Mutants                                       | 28 killed, 2 waived, no survivor                                                                                                                                                                                                                                                                              | `make mutants`              |
| Timing tracker proof                          | k-induction of depth 8 passed on x16 with one and two ranks and on x8 at one timing set, and on x16 with one and two ranks at a second set                                                                                                                                                                    | `make formal-timing`        |
| Age bound, local properties at queue depth 4  | grant, gap, order and shape properties proved unbounded (abc pdr), miss and closed phases of the holder service proved by k-induction of depth 14, turn properties checked to depth 30                                                                                                                        | `make formal-sched`         |
| Age bound, hit phase and whole holder service | not proved                                                                                                                                                                                                                                                                                                    | `make formal-sched-service` |
| Age bound in simulation                       | every property held for all eight entries on random traffic (200,000 clocks each), on two directed patterns and on one seeded run, longest wait 103 clocks (95 on random traffic) against the composed bound of 860                                                                                           | `make formal-sched-sim`     |
| Lint and elaboration                          | passed on every build                                                                                                                                                                                                                                                                                         | `make lint`, `make elab`    |
| Murphi models                                 | no error in ten runs of 180,349 to 4,376,941 states, and each of 18 planted faults gives a counterexample (models unchanged in this revision and not run again)                                                                                                                                               | `make model`                |

7. Synthesis
------------

`make synth` synthesizes the default build with Yosys and the slang front end
through the OpenROAD flow for ASAP7 and times it per unit at the slow (WC) and
fast (BC) corners at 1.875 ns. Port delays are 375 ps maximum, and 40 ps
minimum on inputs and 0 ps on outputs. Reset paths are timed only after
placement, because the reset net is unbuffered until then. The worst slack of
each unit is given below in ps, with the logic levels of its worst WC path.
Every unit meets the clock at both corners, and the 16 macros are the port
buffers.

| Unit                  | Cells   | Macros | WC setup | WC hold | BC setup | BC hold | Levels |
|-----------------------|---------|--------|----------|---------|----------|---------|--------|
| `pdc_axi_port` (four) | 229,744 | 16     | +258     | +46     | +1,070   | +28     | 34     |
| `pdc_csr`             | 3,792   | 0      | +972     | +41     | +1,242   | +37     | 11     |
| `pdc_datapath`        | 18,226  | 0      | +1,036   | +81     | +1,276   | +38     | 12     |
| `pdc_dfi`             | 6,033   | 0      | +726     | +67     | +1,326   | +31     | 22     |
| `pdc_maint`           | 1,733   | 0      | +1,193   | +71     | +1,381   | +40     | 15     |
| `pdc_map_arb`         | 1,509   | 0      | +506     | +83     | +1,220   | +39     | 29     |
| `pdc_sched`           | 137,862 | 0      | +552     | +70     | +1,249   | +32     | 25     |
| `pdc_timing`          | 7,522   | 0      | +1,152   | +78     | +1,530   | +37     | 12     |
| `pdc_top` glue        | 48      | 0      | +1,004   | +80     | +1,266   | +38     | 10     |

8. Layout and gate-level test
-----------------------------

`make pnr` lays out the `layout` build with the stock OpenROAD flow, from the
config, clock and port delays of `make synth`. The build is far past 40,000
cells, so its units are laid out one after another, and `pdc_axi_port` as its
read and write halves. A unit fails on negative slack, an unrouted net, a
router DRC violation or a report that cannot be read. The units are listed
below, with slack in ps.

| Unit              | Cells  | Area (um2) | WC setup | WC hold | BC setup | BC hold | Nets routed      | DRC |
|-------------------|--------|------------|----------|---------|----------|---------|------------------|-----|
| `pdc_map_arb`     | 1,521  | 184.9      | +507     | +7      | +829     | +24     | 1,676 of 1,676   | 0   |
| `pdc_maint`       | 2,300  | 265.6      | +1,008   | +8      | +1,276   | +20     | 2,518 of 2,518   | 0   |
| `pdc_csr`         | 4,709  | 539.9      | +731     | +5      | +1,057   | +12     | 4,920 of 4,920   | 0   |
| `pdc_dfi`         | 7,337  | 934.3      | +936     | +3      | +1,039   | +8      | 7,728 of 7,728   | 0   |
| `pdc_datapath`    | 5,290  | 701.5      | +670     | +13     | +911     | +19     | 5,500 of 5,500   | 0   |
| `pdc_timing`      | 9,367  | 1,216.1    | +683     | +13     | +911     | +14     | 9,572 of 9,572   | 0   |
| `pdc_sched`       | 36,510 | 4,093.0    | +220     | +90     | +696     | +41     | 37,005 of 37,005 | 0   |
| `pdc_axi_port_rd` | 26,014 | 3,987.2    | +65      | +72     | +860     | +9      | 26,122 of 26,122 | 0   |
| `pdc_axi_port_wr` | 28,711 | 4,527.9    | +57      | +74     | +785     | +13     | 28,783 of 28,783 | 0   |

Every unit closes. `pdc_sched` and `pdc_maint` were laid out from this
revision's RTL, and the RTL of the other units has not changed since their
runs. The areas of `pdc_axi_port_rd` and `pdc_axi_port_wr` include their two
buffer macros each. The build has not been laid out whole.

`make gate` runs the synthesized `layout` netlist in Icarus Verilog, with all
flops starting at X. The control outputs must be known from the second clock of
reset, and eight lines written through each port must read back. The result
is listed below. The routed netlists of the units have not been simulated.

| Netlist                    | Result                                                                       | Target      |
|----------------------------|------------------------------------------------------------------------------|-------------|
| Synthesized, 158,252 cells | passed in 2,454 clocks, control outputs known from the second clock of reset | `make gate` |

9. Known issues
---------------

This revision is release 1.0. Every feature is built, every unit of the
`layout` build closes in `make pnr`, the synthesized netlist passes
`make gate`, and no data corruption or hang is known within the timing
conditions of the specification. The age bound is proved only in part, the
real-time bound leaves out the hazard write waits below, and two tests fail as
listed. Each open item is listed below with its reason.

- `be_wait_order` fails (listed in `dv/tests/known_failing.txt`), because it
  lets no young row hit pass an expired write of its bank, while
  "Plasencia-DDRC Interface Specification", section 7.1, lets five pass once
  the write holds the bank.
- The five-hit limit of that section is not visible at the pins, so only
  `make unit-sched` checks it, with the bench's tCCD_L of 3 clocks. It rests
  on a bank taking at most one command in three clocks, not on tCCD_L, and a
  run by hand of that case with tCCD_L cut to one clock also gave five hits,
  but no target runs it so.
- Under the traffic of `target2`, best-effort waits reach 2,437 clocks for
  reads and 4,150 for writes (`be_wait`), mostly in the port buffers, where no
  age counts, and the check that the shortest age limits do no worse than the
  largest depends on the stimulus.
- Under the traffic of `target2`, many rows are opened and closed with no READ
  or WRITE, because an eligible real-time read ends a write turn at once and
  the other direction may close a row to prepare its bank. No make target
  measures this.
- Stage 1 of the scheduler picks among a whole queue in one clock and is the
  deepest logic of the block. It is not split, because that would change the
  pipeline clocks of the microarchitecture.
- The age bound of 860 clocks at queue depth 4 is composed from local
  properties by a written argument and checked whole only in simulation
  ("Plasencia-DDRC Verification Plan", sections 4.5 and 4.6).
- Of those properties, `HitPhaseBounded` (23 of the 39 clocks of a holder's
  service) is not proved, because k-induction of depth 24 did not end within
  its 15-minute time-out. `make formal-sched-sim` holds it on random traffic,
  with 22 clocks reached.
- `ReadTurnKept` and `WriteTurnKept` are checked to depth 30 only, because
  abc pdr did not finish them in 15 minutes.
- The planted bug of the holder's PRE gives a counterexample from reset only
  in the bounded one-bank check (`make formal-sched-narrow`, depth 24), which
  is outside CI. The `phases` base case gives none at depth 14.
- The age harness leaves out real-time reads, maintenance, merges, a second
  rank and read FIFO back-pressure, which the scheduler bench and the
  top-level tests cover instead ("Plasencia-DDRC Verification Plan",
  section 4.3).
- The proof of the timing tracker covers two small timing sets. Other timing
  values, and the rank-switch read-to-write distance, which decides no answer
  in either set, are covered by the unit bench only.
- A write turn that the high watermark starts against the real-time stream
  counts writes that the bank reservation blocks, so it can idle until
  `TurnClocks` (64 clocks) ends. On `dq16_r2_p1`, whose one port is the
  real-time port, rank 0 then waits up to 119 clocks for a row command. No
  rule of the specification is broken and the real-time bound counts one such
  turn, but the scheduler is laid out and has not been changed for it.
- The protocol models do not reach a count shared by two banks (design review
  C7), whose run gave no counterexample in 450,000 states before it was
  stopped, and check row-hit runs of two CAS where the RTL allows four
  ("Plasencia-DDRC Protocol Models", section 3.5).
- The row-hit limit of the pick model has not been shown to fail, because its
  planted fault gave no counterexample (Protocol Models, section 4.2).
- The endless-stream run of the hazard model has at most three writes in
  flight, and the full configuration of the pick model (310 s) is run only by
  hand (Protocol Models, sections 2.4 and 3.5).
- The replay of `KILL_STALE` covers only the stage-1 candidate path, because
  its drop of the ACT-only candidate cannot be reached while `SKIP_TOUCHED` is
  set (Protocol Models, section 4.2).
- An expired read that claims a turn after a long read period can set write
  mode for one clock while the grant flags lag, and a dependent read written
  beside the only queued write can end write mode for one clock. No rule is
  broken, but each costs a few clocks.
- The cover points `AllSlotsBusy` and `ReadTagsBackpressured` are also hit by
  tests without AXI traffic, so their counts do not show the traffic cases.
- A WRITE to the same column of another row releases a parked write for
  nothing, because the CAS carries no row. It costs one lookup.
- A WRAP read that returns to its first line takes a second read-buffer slot
  for the record of its return visit.
- The real-time bound of section 4 counts no wait of a write that a
  real-time read depends on for a turn against the real-time stream. While
  later lines of the real-time port keep a real-time read eligible, that
  write gets a turn only once it passes `WR_AGE_LIMIT` or the write queue
  reaches `WQ_HIGH`. With DM off it can also wait for a merge slot filled by
  the write of an age holder of another bank. Both waits were found by
  reading the rules ("Plasencia-DDRC Design Review", finding H6), no test
  provokes them, and the direction control and the pick were not changed for
  them in this revision.
- A T_REFI below tRFC + tZQCS + 24 memory clocks is accepted by the register
  block, but a self-refresh entry may then never end ("Plasencia-DDRC
  Interface Specification", section 10.3).
- `unit-dfi/entry_refi_two_ranks` fails (listed in
  `dv/tests/known_failing.txt`). It runs the self-refresh entry on two ranks
  at that smallest T_REFI, below the two-rank condition of section 10.2, and
  there rank 1 counts on through a long entry of rank 0 until its five-bit
  refresh count wraps past 15 and it takes SRE owing refreshes. The
  assertion `AtMostEightOwed` flags the count at nine.
- A mode-register write requested after the self-refresh entry's PREAs and
  followed by a cleared `SR_REQ` has no directed test, and neither has the
  ZQCS that an abandoned entry leaves to the rank's next REF.
- The device model keeps its refresh count through self-refresh, where the
  specification restarts it at SRX, and the older `refresh_extremes` check
  of `self_refresh` and `quiesce_sr` drops a pull-in credit at SRX. Neither
  fires in the listed tests, which rely on the refresh count model of the
  test base class for self-refresh.
- `rmw_rt_race` hangs the RTL before the merge slot fix on `dq16_id1_b4` and
  `dq32_x8_r2`, but on the `default` build its stimulus did not reach the
  hang in 34 seeds, so there it guards only against regressions.
- Neither Murphi model has merge slots, so the merge slot rule is checked by
  the scheduler bench and the top-level tests only ("Plasencia-DDRC Protocol
  Models", section 2.4).
- The real-time bound of section 4 counts the maintenance window of one rank.
  On a two-rank build a pending refresh of the other rank also stops row
  commands, so a second window can fall in one read's wait. No bound is
  derived for two ranks, and the tests apply 1098 clocks there too (worst
  502 in `ref_after_act` on `dq32_x8_r2`).
- Setting `CTRL.REFRESH_EN` while a rank owes more than `REF_POSTPONE`
  refreshes forces refreshes back to back, and each pending PREA holds all row
  commands for tRFC. The real-time bound does not cover this.
- The distance and flag registers of `pdc_timing` and the head tag of
  `pdc_dfi_rd` have no reset. They are loaded from the configuration or with
  the data before use, but the house rule asks for reset control state.
- `pdc_timing.sv` and `pdc_timing_mask.sv` repeat one 39-line block that ties
  absent banks and ranks to zero. It has not been shared, because both units
  are laid out.
- `pdc_maint.sv`, `pdc_dfi.sv`, `pdc_axi_port_wr.sv`, `pdc_sched.sv`,
  `pdc_map_arb.sv`, `pdc_csr.sv` and `pdc_sched_queue.sv` are 608 to 701 lines,
  at the split guideline of about 600 lines of logic.
- `.ci/run` takes 63.5 minutes on two cores (42 for the previous revision),
  over the half-hour aim but inside the 120-minute limit.
- `ID_WIDTH`, `BUFFER_LINES` and `MERGE_SLOTS` are linted and tested at the
  top level only at their defaults and at their smallest values
  (`dq16_id1_b4`, ten tests). Only the datapath bench runs two merge slots.
- Yosys crashes now and then when it runs threads on a loaded machine, so
  `make elab` and the proofs run it on one thread ("Plasencia-DDRC
  Verification Plan", section 4.6). `make synth` and `make gate` keep the
  flow's threads. Valgrind also reports reads of uninitialized memory inside
  Yosys on the RTL and the harnesses, which have not been traced further.
- The `layout` build is laid out unit by unit, so the paths between units are
  timed only against the port delays of `make synth`, and the routed netlists
  have not been simulated. `make gate` runs the synthesized netlist.
- Verilator is two-state, so the checks of the device model for unknown
  command, address and data bits cannot fire. The gate-level run checks the
  control outputs for X.
