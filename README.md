# Plasencia-DDRC

Plasencia-DDRC is a DDR4 SDRAM controller in SystemVerilog for one channel of
DQ 16 to 64 bits built from x16 or x8 devices, one or two ranks, at
DDR4-2133. Up to four AXI4 ports share the channel through a bank-group-aware
reordering scheduler, and one of them can be given a bounded read latency.
The controller ends at a DFI 1:2 PHY interface and runs on one clock at half
the memory clock (533 MHz).

```
             +-------------+    +---------+    +-----------+    +--------+
 AXI4 x4 --->| pdc_axi_port|--->| pdc_map |--->| pdc_sched |--->| pdc_dfi|---> DFI 1:2
             | rd/wr buffer|    |  _arb   |    | queues,   |    |        |<--- read data
             +------+------+    +---------+    | 2-stage   |    +---+----+
                    ^                          | pick      |        |
                    |        +--------------+  +-----+-----+        |
                    +--------| pdc_datapath |<------------------------+
                             | DM, DBI, RMW |        |  ^
                             +--------------+  +-----v--+--+   +-----------+
 APB4 ------> pdc_csr ---> configuration ----->| pdc_timing|   | pdc_maint |
                                               +-----------+   | init, ref |
                                                               +-----------+
```

## Features

- AXI4 slave ports with data four times the DQ width, INCR and WRAP bursts of
  every length and size, narrow and unaligned transfers, per-ID read order
  and 64-byte line splitting.
- Three address maps selectable at run time: row-bank-column, row-column-bank
  with the bank group lowest, and an XOR interleave.
- Read and write queues of 8 to 32 bursts with an open-page policy, two-stage
  first-ready pick with age limits, write drain between watermarks and bank
  group alternation at tCCD_S.
- A real-time port with strict priority, reserved queue entries and a bank
  reservation that bounds its worst read latency.
- Same-line write hazards resolved without blocking other ports: a write
  behind a queued write of its line is parked, and writes of one line are
  served in arrival order.
- A timing tracker with phase-exact counters for every programmed constraint.
- Init, refresh with pull-in and postpone, ZQ short calibration,
  self-refresh and mode-register writes with a quiesce.
- DM or write DBI with read-modify-write for partial writes, and read DBI.
- APB4 registers with a C header (`sw/pdc_regs.h`).

The interface is specified in `doc/interface.rst` and the microarchitecture is
described in `doc/architecture.rst`.

## Builds

The builds below are shipped and run in CI. Together they cover every value
of every parameter. The `layout` build is the reduced build of `make pnr` and
`make gate`.

| Build | DQ | Device | Ranks | Queue depth | Ports |
|---|---|---|---|---|---|
| `default` | 64 | x16 | 1 | 32 | 4 |
| `dq32_x8_r2` | 32 | x8 | 2 | 16 | 2 |
| `dq16_r2_p1` | 16 | x16 | 2 | 8 | 1 |
| `dq16_x8_d24` | 16 | x8 | 1 | 24 | 3 |
| `layout` | 16 | x16 | 1 | 8 | 2 |

## Running

The test command is `make ci`, which runs `lint`, `elab`, `coverage`,
`formal` and `mutants` side by side and ends with one summary line.
`coverage` is the test run of CI: it builds the testbenches with coverage,
runs every unit bench and every top-level test list with assertions on and
from random initial state, and checks the coverage figures. `.ci/run`
installs the tools it needs and calls `make ci`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build |
| `make test` | unit testbenches and the top-level tests on fixed seeds, without coverage |
| `make elab` | Yosys elaboration with latch, loop and driver checks |
| `make coverage` | the tests of `make test` on instrumented builds, then line, branch and cover point coverage |
| `make formal` | SymbiYosys proofs of the timing tracker and the age bound, and the age bound in Verilator |
| `make mutants` | planted one-line faults against their tests |
| `make model` | Murphi models of the ordering rules (outside CI) |
| `make synth` | Yosys and OpenROAD timing of the default build on ASAP7 at both corners (outside CI) |
| `make pnr` | layout of the `layout` build, unit by unit (outside CI) |
| `make gate` | the synthesized `layout` netlist in Icarus Verilog from X (outside CI) |
| `make depth UNIT=m` | longest gate path of one unit in generic gates, a quick check while pipelining |

## Real-time read bound

The bound below is derived from the reset timings before any run, term by
term, in memory clocks (tCK). The real-time port reads one line per
transaction with at most `RT_MAX_LINES` = 4 lines in flight, and the PHY
model returns read data at most `tphy_rdlat` = 10 memory clocks after the
read enable. Latency is counted from the AR handshake to RVALID of the last
beat.

| Term | Expression | tCK |
|---|---|---|
| Admission, pick and DFI register | 4 controller clocks | 8 |
| One maintenance window | CWL + 4 + tWR + tRP + tRFC + tZQCS | 548 |
| Maintenance handshakes of that window | 3 controller clocks, one per PREA, REF and ZQCS | 6 |
| One write-to-read turnaround | CWL + 4 + tWTR_L | 23 |
| Bank reservation grant | 1 controller clock | 2 |
| Bank preparation | tRAS + tRP + tFAW + tRCD | 98 |
| CAS slot | tCCD_L | 6 |
| Read return | trddata_en + tphy_rdlat + 4 + 2 | 29 |
| One write service for a same-line hazard | tCCD_L + RL + 4 + tphy_rdlat + (RL + 6 - CWL) + 4 + (CWL + 4 + tWTR_L) | 72 |
| Three earlier real-time lines | 3 x (tRC + hazard write service) | 369 |
| Total | | 1161 |

The bound is 1161 tCK, which is 581 controller clocks. The maintenance unit
takes each step one clock after the scheduler accepts its command, and a bank
reservation is granted one clock after it is requested, so these two terms
were added when the issue path was pipelined. Target 2 prints the measured
maximum against the bound and fails above it.

## Measured results

The figures below were printed by the system tests of `make test` (list
`dv/tests/sys_tests.txt`) on the default build, seed 1 unless stated. Every
figure is measured at the DFI and AXI pins of the testbench. `target1` also
ran on the other three builds with the same figures.

| Figure | Requirement | Measured | Test |
|---|---|---|---|
| AR handshake to ACTIVATE, idle bank | at most 3 clocks | 3 clocks (48 reads, all four builds) | `target1` |
| Last read beat DFI valid to RVALID | 1 clock | 1 clock | `target1` |
| Same, read DBI on | 2 clocks | 2 clocks | `target1` |
| Real-time worst read latency, three ports saturating, refresh on | at most 577 clocks | 418 (seed 1), 440 (seed 2) | `target2` |
| Same with DM off and partial writes | at most 577 clocks | 417 | `target2_rmw` |
| Data bus busy, sequential 64-byte reads, map mode 1 | at least 90 percent | 94.3 percent | `target3` |
| Same stream, map mode 0 (row-bank-column) | none | 63.9 percent | `target3` |

## Synthesis

`make synth` synthesizes the default build (DQ 64, x16, one rank, queue depth
32, four ports) with Yosys and the slang front end through the OpenROAD flow
for ASAP7. `syn/report.sh` then times the netlist per unit at the slow (WC)
and fast (BC) corners against an ideal 1.875 ns clock. The port buffers are
placed as 16 `fakeram7_64x256` macros. Port delays assume a register on the
far side of every port (375 ps maximum, 40 ps minimum on inputs and 0 ps on
outputs). Reset paths are timed only after placement, because the reset net
is unbuffered until then. The last run read commit 83c398c, which holds every
change of this release but the second round of age-limit rules in the
scheduler. It took 36 minutes for synthesis and 9 for timing on two cores.
The table below gives the worst slack of each unit in ps, with the logic
levels of its worst WC path.

| Unit | Cells | Macros | WC setup | WC hold | BC setup | BC hold | Levels |
|---|---|---|---|---|---|---|---|
| `pdc_axi_port` (four) | 221,843 | 16 | -302 | +46 | +826 | +28 | 47 |
| `pdc_csr` | 3,859 | 0 | +995 | +32 | +1,261 | +35 | 11 |
| `pdc_datapath` | 17,594 | 0 | +1,021 | +82 | +1,273 | +38 | 11 |
| `pdc_dfi` | 6,013 | 0 | +776 | +65 | +1,354 | +31 | 21 |
| `pdc_maint` | 1,670 | 0 | +1,178 | +71 | +1,376 | +39 | 14 |
| `pdc_map_arb` | 1,509 | 0 | +448 | +83 | +1,195 | +39 | 28 |
| `pdc_sched` | 133,109 | 0 | +567 | +70 | +1,256 | +32 | 23 |
| `pdc_timing` | 7,595 | 0 | +1,144 | +75 | +1,527 | +36 | 14 |
| `pdc_top` glue | 48 | 0 | +1,004 | +80 | +1,266 | +38 | 10 |
| Total | 393,240 | 16 | -302 | +32 | +826 | +28 | |

The worst path left runs from the head of the in-flight read tag FIFO in
`pdc_dfi_rd` through the read-data steering into the read sequencer and the
record table of a port, which pass the arrival of a beat back and forth three
times (47 levels). Every other unit meets the clock at both corners. Before
this release the same run missed by 12.0 ns, and the tree before the last
pipelining changes by 1,019 ps.

## Layout and gate-level test

«LAYOUT»

## Known issues

- `make synth` misses the 533 MHz clock by 12.0 ns at the slow corner. The
  worst path was the scheduler's bank summaries, which were coded as a
  64-step chain of indexed ORs (269 logic levels). They are now decoded per
  entry and reduced per bank, but that change has not been synthesized yet.
  Stage 2 of the pick drives the timing counters, the row-hit bits, the DFI
  command register and the maintenance handshake through about 47 levels
  (-1,034 ps), and the R outputs are combinational from the DFI capture
  register through the datapath and the port (-69 ps against the output
  budget). Both need pipelining in the RTL, which has not been done.

- The age-bound proof of the scheduler (`make formal`) is bounded: it checks
  the first 48 clocks after reset at queue depth 4, follows the entries
  written in the first three clocks, and runs with the turn limits shrunk to
  4 WRITEs and 8 clocks. Real-time reads, maintenance and merges are outside
  it.
- The proof of the timing tracker (`make formal`) covers one small timing
  set on x16 devices. x8 devices and other timing values are covered by the
  unit testbench only.
- Four mutants survive their tests and are listed in
  `dv/mutants/known_survivors.tsv` with their reasons. M24 and M26 change a
  value that is never read (a reset value seen only after a load, and a bit
  that is overwritten), but neither is proved equivalent. M28 and M31 show two
  gaps in the scheduler's unit testbench: `queues_empty_o` is not compared
  with the bench's model, and the clock in which write mode starts at the
  high watermark is not checked.
- `make coverage` fails and is not yet part of CI. It measured 99.4 percent
  of RTL lines and 99.5 percent of branches with the exclusions of
  `dv/coverage/exclusions.txt` (98.5 and 96.6 percent without them), but one
  RTL cover property (a forced refresh while the queues drain for
  self-refresh or a mode-register write) is never hit, and six scenario
  cover points of `doc/verification.rst` have no cover property in the RTL
  yet.
- The testbench binaries are rebuilt by timestamp, so an RTL edit made while
  a binary is being built can leave a stale binary in a working tree. A
  fresh clone, as in CI, is not affected.
- A write line held by the same-line lookup also holds the writes of every
  other port until the queued write has issued its WRITE, because
  `pdc_map_arb` has one lookup stage. Reads are not held.
- A WRAP read that returns to its first line takes two read-buffer slots, one
  of them only for the record of its return visit.
- Under a heavy best-effort load with short age limits the scheduler's unit
  testbench sees waits above 1000 clocks from queue write to column command,
  because expired-entry reservations serialize the row changes of a bank.
- The pick model runs three requests and leaves out refresh, rank blocks, two
  ranks, merge-slot displacement and DM-on mode. Its liveness run did not
  finish within five minutes (`make model`).
- `pdc_axi_port_rd.sv` (about 930 lines) and `pdc_timing.sv` (about 790
  lines) are past the split guideline of about 600 lines of logic.
- Verilator is two-state, so the device model's checks for unknown command,
  address and data bits cannot fire in these tests.
