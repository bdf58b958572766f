===============================================================================
Plasencia-DDRC Interface Specification
===============================================================================

1. Design
=========

Plasencia-DDRC is a DDR4 SDRAM controller with up to four AXI4 slave ports,
one APB4 register port and a DFI 1:2 interface to the PHY. It drives one
channel of DQ 16, 32 or 64 bits built from x16 or x8 devices in one or two
ranks. The whole block runs on one clock, ``clk_i``, at half the memory clock
(533 MHz for DDR4-2133), so every controller clock carries two command phases
and one AXI data beat of four DQ transfers.

AXI requests are split into 64-byte lines, queued as BL8 bursts and
reordered for the DRAM. Every read returns the newest bytes written under AXI
ordering, and section 7 gives the outcomes where requests meet on one line.
Once software has programmed the registers and set the start bit, the
controller runs init, refresh, ZQ calibration, self-refresh and mode-register
writes on its own.

2. Parameters
=============

The build is set by the parameters below. The default build uses the first
value of each row. ``pdc_top`` stops elaboration with a static assertion when
a parameter is outside its range.

================  ===========  ================================================
Parameter         Values       Meaning
================  ===========  ================================================
``DQ_WIDTH``      64, 32, 16   DRAM data width in bits (AXI data width
                               ``4 * DQ_WIDTH``)
``DEVICE_WIDTH``  16, 8        device width (x16 has two bank groups and x8
                               four, each of four banks with 16 row and 10
                               column bits)
``RANKS``         1, 2         ranks, each with its own CS_n, CKE and ODT
``QUEUE_DEPTH``   32, 8 to 32  bursts held in each of the read and write queues
``PORTS``         4, 1 to 4    AXI4 slave ports
``ID_WIDTH``      4, 1 to 8    AXI ID width
``BUFFER_LINES``  32, 4 to 32  lines in each port's read buffer and in its
                               write buffer
``MERGE_SLOTS``   4, 1 to 4    read-modify-write merges in flight
================  ===========  ================================================

A line is 64 bytes. A burst is one BL8 access of ``DQ_WIDTH`` bytes, so a line
is one burst at DQ 64, two at DQ 32 and four at DQ 16. The AXI address is 34
bits wide. Address bits above the capacity of the build (section 6) are
ignored, so a smaller build aliases.

3. Ports
========

3.1 Clock, reset and interrupt
------------------------------

The signals below are common to the block.

==========  ===  =====  =======================================================
Signal      Dir  Width  Description
==========  ===  =====  =======================================================
``clk_i``   in   1      controller clock, half the memory clock
``rst_ni``  in   1      asynchronous active-low reset, released
                        synchronously to ``clk_i``
``irq_o``   out  1      level interrupt, ``ERR_STATUS & IRQ_ENABLE`` not zero
==========  ===  =====  =======================================================

3.2 AXI4 slave ports
--------------------

Each port has the AXI4 signals below, prefixed ``axi_`` and suffixed ``_i``
or ``_o``. Every signal is an array indexed by port, ``[PORTS-1:0]``, of the
width given. ``DataWidth`` is ``4 * DQ_WIDTH``.

=======  ======================================================================
Channel  Signals (width)
=======  ======================================================================
AW       ``awvalid``, ``awready``, ``awid`` (ID_WIDTH), ``awaddr`` (34),
         ``awlen`` (8), ``awsize`` (3), ``awburst`` (2), ``awlock``,
         ``awcache`` (4), ``awprot`` (3), ``awqos`` (4)
W        ``wvalid``, ``wready``, ``wdata`` (DataWidth), ``wstrb`` (DataWidth /
         8), ``wlast``
B        ``bvalid``, ``bready``, ``bid`` (ID_WIDTH), ``bresp`` (2)
AR       ``arvalid``, ``arready``, ``arid`` (ID_WIDTH), ``araddr`` (34),
         ``arlen`` (8), ``arsize`` (3), ``arburst`` (2), ``arlock``,
         ``arcache`` (4), ``arprot`` (3), ``arqos`` (4)
R        ``rvalid``, ``rready``, ``rid`` (ID_WIDTH), ``rdata`` (DataWidth),
         ``rresp`` (2), ``rlast``
=======  ======================================================================

3.3 APB4 register port
----------------------

The register port is an APB4 slave with the signals below.

=================  ===  =====  ================================================
Signal             Dir  Width  Description
=================  ===  =====  ================================================
``apb_psel_i``     in   1      select
``apb_penable_i``  in   1      access phase
``apb_pwrite_i``   in   1      write
``apb_paddr_i``    in   12     byte address (bits 1:0 ignored)
``apb_pwdata_i``   in   32     write data
``apb_pstrb_i``    in   4      byte strobes (a lane with strobe 0 keeps its
                               value)
``apb_pprot_i``    in   3      ignored
``apb_pready_o``   out  1      low only while ``rst_ni`` is low, so every
                               transfer completes in its first access clock
``apb_prdata_o``   out  32     read data
``apb_pslverr_o``  out  1      error, see section 11.3
=================  ===  =====  ================================================

3.4 DFI
-------

The DFI signals below connect to the PHY. Command signals carry one entry per
phase, indexed ``[1:0]``, and phase p of controller clock k is memory clock
2k + p. Per-rank signals are further indexed ``[RANKS-1:0]``.

=======================  ===  =================  ==============================
Signal                   Dir  Width per phase    Description
=======================  ===  =================  ==============================
``dfi_act_n_o``          out  1                  ACT_n
``dfi_address_o``        out  18                 A17:A0, with RAS_n, CAS_n and
                                                 WE_n on A16, A15 and A14
``dfi_bank_o``           out  2                  BA1:BA0
``dfi_bg_o``             out  2                  BG1:BG0 (BG1 is 0 on x16)
``dfi_cs_n_o``           out  RANKS              CS_n per rank
``dfi_cke_o``            out  RANKS              CKE per rank
``dfi_odt_o``            out  RANKS              ODT per rank
``dfi_reset_n_o``        out  1 (not per phase)  DRAM RESET_n
``dfi_wrdata_en_o``      out  1                  write data enable
``dfi_wrdata_o``         out  2 * DQ_WIDTH       write data, two transfers
``dfi_wrdata_mask_o``    out  DQ_WIDTH / 4       DM (1 = masked) or write DBI
                                                 (1 = inverted), one bit per
                                                 byte lane and transfer
``dfi_rddata_en_o``      out  1                  read data enable
``dfi_rddata_i``         in   2 * DQ_WIDTH       read data, two transfers
``dfi_rddata_valid_i``   in   1                  read data valid, set on both
                                                 phases together
``dfi_rddata_dbi_i``     in   DQ_WIDTH / 4       read DBI (1 = byte arrived
                                                 inverted)
``dfi_init_start_o``     out  1 (not per phase)  PHY initialization request
``dfi_init_complete_i``  in   1 (not per phase)  PHY initialization done
=======================  ===  =================  ==============================

4. Reset and readiness
======================

The block has one clock domain and one reset. While ``rst_ni`` is low every
queue, buffer pointer and counter is cleared, every register takes its reset
value of section 11, ``dfi_reset_n_o``, every CKE and ``dfi_init_start_o``
are low and no AXI ready is asserted. Every transaction in flight is dropped
without a response. The DRAM contents are lost, because the init sequence
resets the DRAM again.

APB transfers are accepted from the first clock after reset ends. The AXI
ready signals (``awready``, ``wready``, ``arready``) stay low until the clock
after ``STATUS.INIT_DONE`` is set, so a request presented in the first clock
after reset is held by the master until init completes. Once init is done, the
ports stay ready through refresh, self-refresh and mode-register writes,
subject only to their own buffer space.

5. AXI behavior
===============

5.1 Bursts
----------

INCR and WRAP bursts of every legal length and size are supported, including
narrow transfers (AxSIZE below the data width) and unaligned INCR start
addresses. A burst must not cross a 4 KB boundary. The response is OKAY for
INCR and WRAP.

A FIXED burst is answered SLVERR without a memory access. Its W beats are
consumed, a write gets one B with SLVERR, and a read gets ``arlen + 1``
beats with SLVERR and every data byte zero. ``ERR_STATUS.FIXED_BURST`` is
set.

AxLOCK is ignored, so an exclusive access is performed as a normal access and
answered OKAY, never EXOKAY. AxCACHE, AxPROT and AxQOS are ignored.

5.2 Reads
---------

An AR is split into 64-byte lines, one request per distinct line. Read data
of one ID is returned in AR order. Data of different IDs may be returned out
of AR order and may interleave, but only at line boundaries, so the beats of
one visit to a line are always contiguous on R. A WRAP burst that starts
inside a line and wraps back to it visits that line twice and reads it from
the DRAM once. In a narrow INCR or WRAP read the active byte lanes of each
beat carry the data, and the other lanes are undefined.

Each port can hold ``BUFFER_LINES`` read lines in flight. A FIXED read and
the return visit of a WRAP read to its first line each take a buffer line of
their own, without a read of the DRAM. The real-time port (``RT_PORT``) holds
at most ``RT_MAX_LINES`` read lines in flight, counted from the clock in which
the last burst of the line is written into the read queue to the last beat of
the line on R, and stalls further lines until one completes. The return visit
of a WRAP read to its first line is not counted again. A WRAP read that wraps
back into its first line holds that line while it visits the next one, so
``RT_MAX_LINES`` is at least 2. A read line of any other port enters the read
queue only if at least ``RT_RESERVE`` entries stay free after it. Entries of
real-time reads count as taken. Reads of other ports have no admission bound
and wait while fewer entries would stay free. With the real-time class
disabled, or with ``RT_PORT`` naming a port that the build does not have, no
port is real-time and the reserve applies to every read line.

A real-time stream holds writes back only for a bounded time. Once a write
has passed ``WR_AGE_LIMIT``, or the write queue holds at least ``WQ_HIGH``
bursts, the writes get one write turn after every ``RT_MAX_LINES`` real-time
lines, and a real-time read is delayed by at most one such turn.

5.3 Writes
----------

W beats are accepted into the port's write buffer in AW order. A line whose
byte strobes are not all set is a partial line, and the bytes without a
strobe keep their memory value. Every distinct line of a burst is written
once, so a WRAP burst that wraps back into its first line writes the bytes of
both visits together, as one line. The B response is sent, in AW order for the
port, once every line of the burst has been queued. From that clock on,
every read accepted by any port returns the written bytes or newer ones.

5.4 Read statistics
-------------------

Each port counts completed read transactions and their latency, from the AR
handshake to the first clock in which the last beat is valid on R. The
count, the latency sum and the maximum latency are in the per-port registers
of section 11. A FIXED read counts as well. The count and the sum saturate,
and all three are cleared through ``STATS_CLEAR``. A read that completes in
the access clock of its port's ``STATS_CLEAR`` write is cleared with the
rest. Each latency is measured modulo 2^16 clocks, so a read that waits
longer than 65,535 clocks is recorded short.

6. Address map
==============

The map is selected by ``MAP_MODE``. Bits 5:0 address the byte within the
line, and the fields are packed upward from bit 6 in the order given below.
At narrow DQ the burst index takes the column bits above bit 2 from address
bit 5 (DQ 32) or bits 5:4 (DQ 16), and the column field above bit 6 is shorter
by as many bits. The bank-group field is one bit on x16 and two bits on x8.
The rank bit exists only with two ranks, and higher address bits are ignored.

==========================  ===================================================
MAP_MODE                    Field order from bit 6 upward
==========================  ===================================================
0, row-bank-column          column, bank (2), bank group, row (16), rank
1, row-column-bank (reset)  bank group, bank (2), column, row (16), rank
2, XOR interleave           as mode 1, then the bank group is XORed with the
                            low bank-group-width bits of the row, and the bank
                            with the next two row bits
==========================  ===================================================

The address bits of every field are listed below for each build. In mode 2
the bank group and bank are then XORed with the row bits as stated above.
Column bits 2:0 of every access are zero.

========  ==  ======  ===========  ============  =====  ==========  =====  ====
MAP_MODE  DQ  Device  Burst index  Column above  Bank   Bank group  Row    Rank
                                   burst
========  ==  ======  ===========  ============  =====  ==========  =====  ====
0         64  x16     none         12:6          14:13  15          31:16  32
0         64  x8      none         12:6          14:13  16:15       32:17  33
0         32  x16     5            11:6          13:12  14          30:15  31
0         32  x8      5            11:6          13:12  15:14       31:16  32
0         16  x16     5:4          10:6          12:11  13          29:14  30
0         16  x8      5:4          10:6          12:11  14:13       30:15  31
1, 2      64  x16     none         15:9          8:7    6           31:16  32
1, 2      64  x8      none         16:10         9:8    7:6         32:17  33
1, 2      32  x16     5            14:9          8:7    6           30:15  31
1, 2      32  x8      5            15:10         9:8    7:6         31:16  32
1, 2      16  x16     5:4          13:9          8:7    6           29:14  30
1, 2      16  x8      5:4          14:10         9:8    7:6         30:15  31
========  ==  ======  ===========  ============  =====  ==========  =====  ====

7. Ordering and collisions
==========================

7.1 Rules
---------

A write is ordered before a read when its B response was received before the
AR was issued. Such a read returns the written bytes or newer ones. The
outcomes of requests that meet on one line, or on one resource, are listed
below. "Old" and "new" refer to the memory value before and after the write.
Where a read and a write of one line are in flight together, each burst of
the read (``DQ_WIDTH`` bytes) returns either the old or the new value of every
byte of that burst, never a mix within the burst. Bursts of one line may
differ at DQ 16 and 32.

====================================  =========================================
Case                                  Outcome
====================================  =========================================
Read after B of a write, any ports    new data
Read and write of a line in flight    per burst old or new, in either order
Two writes of a line, one port        the later in AW order wins, byte by byte
Two writes of a line, two ports       order free, each byte holds one of the
                                      two values, and within a burst every
                                      byte written by both comes from the
                                      same write
Second AW issued after the first B    the second write wins
Partial write, DM on, racing read     per burst old or new, and only strobed
                                      bytes change
Partial write, DM off, racing read    per burst old or new, and only strobed
                                      bytes change. No other write to the
                                      line can slip between the merge read
                                      and the write
Reads of one ID                       R data in AR order
Reads of different IDs                order free, interleaving only at line
                                      boundaries
Writes of one port, any IDs           B in AW order
Requests of several ports to a bank   order chosen by the scheduler, within
                                      the age rules below
====================================  =========================================

A request is past its age limit once ``RD_AGE_LIMIT`` or ``WR_AGE_LIMIT``
clocks have passed since its burst was queued. In each direction (read or
write) the oldest such request takes a reservation of its bank. It takes a
free bank only while no real-time read of that bank is queued and its rank
holds no other age reservation. Otherwise it is handed the bank when a
real-time read of the bank issues, at most once in every ``RT_MAX_LINES``
real-time reads of the bank, and a rank holds a second age reservation only
through such a handover. While the request holds the bank, no other request
opens or closes a row there, except a write that the request depends on, and
at most five row hits of the open row go ahead of it. Real-time reads of its
bank may still go first, but once the request is the oldest past its limit in
its direction, at most 2 x ``RT_MAX_LINES`` real-time reads of its bank take
the bank before it.

7.2 Mode changes, refresh and self-refresh with traffic
-------------------------------------------------------

A mode-register write or data-mode change (section 10.4) stops admission to
the queues. Requests already queued complete under the old mode, requests
still in the port buffers or not yet accepted wait and complete under the new
mode, and no data is lost. The AXI ports stay ready while buffer space lasts.

Refresh and ZQ calibration are invisible to AXI except as latency. A
self-refresh request stops admission, lets every queued request complete and
then enters self-refresh. New requests are accepted into the port buffers
while space lasts and are served after exit. Memory contents are kept.

8. Data modes
=============

DM and write DBI share the DM_n/DBI_n pin and exclude each other. The mode is
the MR5 image written at init or by a mode-register write (section 10.4):
bit 10 enables DM, bit 11 write DBI and bit 12 read DBI. The register block
refuses an MR5 image with both bits 10 and 11 set. ``MODE`` shows the active
modes, which are listed below.

=====================  ===========================  ===========================
Mode                   Partial burst                DFI mask
=====================  ===========================  ===========================
DM on (reset)          written directly with the    1 for every byte without a
                       mask                         strobe
DM off, write DBI on   read-modify-write            1 for every byte with more
                                                    than four zero bits, which
                                                    is sent inverted
DM off, write DBI off  read-modify-write            0
=====================  ===========================  ===========================

Read DBI is independent. With it on, the DRAM read latency is CL + 2, the
controller raises ``dfi_rddata_en`` two memory clocks later, and bytes with
``dfi_rddata_dbi_i`` set are inverted back.

9. DFI behavior
===============

9.1 Commands
------------

Commands are driven from registers. A phase with every CS_n high is a
deselect. The encodings below use ACT_n and RAS_n, CAS_n and WE_n on A16, A15
and A14. Address bits not named are zero.

=======  ========  ===========  ==============================================
Command  ACT_n     A16 A15 A14  Other fields
=======  ========  ===========  ==============================================
ACT      0         row          BG, BA, A15:A0 = row
MRS      1         0 0 0        {BG0, BA1:BA0} = register, A13:A0 = opcode
REF      1         0 0 1
SRE      1         0 0 1        CKE falls on this phase
SRX      deselect               CKE rises on this phase
PRE      1         0 1 0        BG, BA, A10 = 0
PREA     1         0 1 0        A10 = 1
WR       1         1 0 0        BG, BA, A12 = 1 (BL8), A10 = 0, A9:A0 = column
RD       1         1 0 1        BG, BA, A12 = 1 (BL8), A10 = 0, A9:A0 = column
ZQCL     1         1 1 0        A10 = 1
ZQCS     1         1 1 0        A10 = 0
=======  ========  ===========  ==============================================

A READ is placed on phase ``DFI_RDDATA_EN mod 2`` and a WRITE on phase
``(DFI_WRLAT + DFI_WRDATA) mod 2``, so read enable and write data always start
on phase 0. ACT and PRE take the phase opposite the READ while reads are
served and opposite the WRITE during a write drain. Maintenance commands
(PREA, REF, ZQCS, ZQCL, MRS, SRE and SRX) take the phase opposite the READ.
At most one command is sent per phase.

9.2 Write data
--------------

A WRITE on memory clock t raises ``dfi_wrdata_en`` for memory clocks
t + tphy_wrlat to t + tphy_wrlat + 3 and drives its data and mask on memory
clocks t + tphy_wrlat + tphy_wrdata to t + tphy_wrlat + tphy_wrdata + 3. Phase
p carries transfers 2p and 2p + 1 of the clock, in bits ``[DQ_WIDTH-1:0]``
and ``[2*DQ_WIDTH-1:DQ_WIDTH]``, and the mask carries one bit per byte lane in
the same order. Transfers 0 to 3 of a burst form AXI beat 0 of the burst and
transfers 4 to 7 beat 1, with transfer i in beat bits
``[i*DQ_WIDTH +: DQ_WIDTH]``. The PHY places the data on the DRAM at t + CWL.
``DFI_WRLAT + DFI_WRDATA`` must be at least 6.

9.3 Read data
-------------

A READ on memory clock t raises ``dfi_rddata_en`` for memory clocks
t + trddata_en to t + trddata_en + 3, or two memory clocks later with read
DBI on. The PHY returns each burst as two beats in READ order, each with
``dfi_rddata_valid_i`` set on both phases, and may leave idle clocks between
beats. A beat in clock c is taken by the owning port in clock c, and its
RVALID rises in clock c + 1 at the earliest, or c + 2 with read DBI. Read
data that arrives with no READ outstanding is discarded, counted in
``UNEXPECTED_COUNT`` and sets ``ERR_STATUS.UNEXPECTED_READ``. A READ is
outstanding from the clock after it is on the DFI until its second beat.

9.4 ODT
-------

ODT is raised for the burst window of every CAS on the ranks selected by
``ODT_MAP``. For a WRITE to rank r, bit k of the write map of rank r raises
the ODT of rank k from memory clock t + CWL - 2 for six memory clocks. For a
READ to rank r, the read map of rank r does the same from t + RL - 2. The
reset map terminates writes on the written rank only.

9.5 Init handshake
------------------

The controller raises ``dfi_init_start_o`` when init starts and keeps it high
until ``dfi_init_complete_i`` is seen. No DRAM command is sent before that.

10. Maintenance
===============

10.1 Init
---------

After reset the DRAM is held with RESET_n and CKE low. Software programs the
registers and writes ``CTRL.START``. The controller then completes the DFI init
handshake, keeps RESET_n low for ``T_INIT_RESET``, releases it, waits
``T_INIT_CKE``, raises CKE, waits tXPR and writes MR3, MR6, MR5, MR4, MR2, MR1
and MR0 from the image. Each register is written to every rank, rank 0 first,
and tMOD passes before the next register. The controller then issues ZQCL to
every rank, waits the longer of tZQinit and tDLLK after the last ZQCL, and sets
``STATUS.INIT_DONE``.

10.2 Refresh and ZQ calibration
-------------------------------

Each rank owes one refresh per tREFI, counted from the clock in which
``STATUS.INIT_DONE`` is set, with an average period of exactly tREFI. While
the rank has no queued request and ``CTRL.REFRESH_EN`` is set, its owed
refreshes are issued and further ones are pulled in, up to ``REF_PULLIN``
ahead. Under traffic they are postponed, and when the rank owes
``REF_POSTPONE`` refreshes (eight with ``REFRESH_EN`` clear) a refresh is
forced. Every refresh stops the rank's activates and column commands, issues
PREA once it is legal and then REF. Refreshes are issued one rank at a time,
lowest rank first. A forced refresh goes ahead of a pending self-refresh
entry or mode-register write, even during its drain, and these go ahead of
an idle-rank refresh. No rank ever owes more than eight refreshes. On a
two-rank build this holds while tREFI is at least eight times
tRP + tRFC + tZQCS.

When ``CTRL.ZQCS_EN`` is set, ZQCS follows the first REF that brings the
rank's count of refreshes since its last ZQCS to ``ZQCS_INTERVAL`` or more (an
interval of 0 counts as 1). The count also runs while ``ZQCS_EN`` is clear. A
ZQCL or ZQCS holds only its own rank, so the channel is not kept quiet during
calibration.

10.3 Self-refresh
-----------------

Setting ``CTRL.SR_REQ`` stops admission. Once the queues and the reads in
flight have drained, every rank is precharged. The ranks then enter
self-refresh one at a time, rank 0 first. A rank's refresh count runs until
its SRE is on the DFI, and every refresh that the rank owes by then is issued
before the SRE, with any ZQCS that falls due with it, so the count stops with
nothing owed. On a one-rank build the entry ends while tREFI is at least
tRFC + tZQCS + 24 memory clocks. On a two-rank build rank 1 counts on while
rank 0 finishes, so the entry needs the two-rank condition of section 10.2. Refreshes pulled in before SRE still count after SRX, as the
DDR4 standard requires. ``STATUS.SR_ACTIVE`` is set once every rank has taken
SRE. Clearing ``SR_REQ`` then sends SRX to each rank after tCKESR, clears
``SR_ACTIVE`` and restarts the refresh count, with the next refresh owed tREFI
later. Commands other than READ follow after tXS, and READ after tXSDLL.

A write that clears ``SR_REQ`` with its access clock at least three clocks
before the first SRE is on the DFI abandons the entry and restarts admission.
A drain stops at once. A PREA, REF or ZQCS already on the DFI completes, and
no further command of the entry is on the DFI later than two clocks after the
access clock. A ZQCS that was due after the entry's last REF then follows the
rank's next REF. After a later clear every rank still enters self-refresh,
``SR_ACTIVE`` is set and SRX follows after tCKESR.

10.4 Mode-register writes and data-mode changes
-----------------------------------------------

Writing ``MRS_CMD`` with ``GO`` set and an index writes that mode register from
the image to every rank. Admission stops, the queues and the reads in flight
drain, the ranks are precharged, the register is written, tMOD passes and
admission restarts. The image is read once, in the clock in which the last
PREA of the drain is on the DFI, so a later image write waits for the next
``MRS_CMD``. ``STATUS.MRS_BUSY`` is set meanwhile, and each register is
written to rank 0 and then rank 1 before tMOD. A pending mode-register write
goes ahead of a self-refresh request, whose drain then follows. One
requested after the self-refresh entry has issued its PREAs waits until the
entry is abandoned or self-refresh is left. A write of MR5
also switches the data modes of section 8 at the end of tMOD, while nothing is
queued. A write of MR0 with bit 8 (DLL reset) set holds every READ for tDLLK
after it.

11. Registers
=============

11.1 Access
-----------

Every register is 32 bits at a word offset, and address bits 1:0 are ignored.
Bits not listed read as zero and ignore writes. A transfer whose setup phase
fell in reset ends with PSLVERR and has no effect. It is not a refused access,
so it leaves ``ERR_STATUS`` unchanged. A refused read returns 0. Access
classes are RW (read and write), RO (read-only), W1C (write 1 to clear), W1S
(write 1 to set, cleared only by reset) and WO (write only, reads 0). Static
registers hold the DRAM and PHY setup and may be written only before
``CTRL.START`` is set, or while both ``STATUS.SR_ACTIVE`` and ``CTRL.SR_REQ``
are set (clearing ``SR_REQ`` closes them during the exit from self-refresh).
Dynamic registers may be written at any time and take effect within a few
clocks. The C header ``sw/pdc_regs.h`` gives the offset of every register and
the position of every field outside the statistics registers. It gives the
reset value of every register that does not reset to zero, except ``MODE``,
which follows the MR5 image, and the watermarks, which depend on
``QUEUE_DEPTH``.

11.2 Register map
-----------------

The control and status registers are listed below.

======  ================  ======  ==========  ================================
Offset  Name              Access  Reset       Fields
======  ================  ======  ==========  ================================
0x000   CTRL              RW      0x0000000C  0 START (W1S), 1 SR_REQ,
                                              2 REFRESH_EN, 3 ZQCS_EN
0x004   STATUS            RO      0           0 INIT_DONE, 1 SR_ACTIVE,
                                              2 MRS_BUSY, 3 WRITE_MODE,
                                              15:8 RQ_COUNT, 23:16 WQ_COUNT
0x008   MRS_CMD           RW      0           2:0 INDEX, 8 GO (write 1 to
                                              start, reads 1 while busy)
0x00C   ERR_STATUS        W1C     0           0 UNEXPECTED_READ,
                                              1 REFUSED_WRITE, 2 FIXED_BURST
0x010   IRQ_ENABLE        RW      0           2:0 enable per ERR_STATUS bit
0x014   UNEXPECTED_COUNT  RO      0           15:0 read beats discarded,
                                              saturating
0x018   MODE              RO      0x00000001  0 DM, 1 WR_DBI, 2 RD_DBI (active
                                              modes)
0x01C   ID                RO      0x50444331  block identifier
0x020   STATS_CLEAR       WO      0           bit p clears the statistics of
                                              port p
======  ================  ======  ==========  ================================

The timing registers below are static and hold memory clocks. Each holds one
value in its low bits, of the width given.

======  ============  ====  ======
Offset  Name          Bits  Reset
======  ============  ====  ======
0x040   T_CL          6     15
0x044   T_CWL         6     11
0x048   T_RCD         6     15
0x04C   T_RP          6     15
0x050   T_RAS         7     36
0x054   T_RC          8     51
0x058   T_RTP         5     8
0x05C   T_WR          6     16
0x060   T_CCD_S       4     4
0x064   T_CCD_L       4     6
0x068   T_RRD_S       5     6
0x06C   T_RRD_L       5     7
0x070   T_FAW         7     32
0x074   T_WTR_S       5     3
0x078   T_WTR_L       5     8
0x07C   T_RFC         10    374
0x080   T_REFI        16    8320
0x084   T_XPR         10    385
0x088   T_XS          10    385
0x08C   T_MRD         5     8
0x090   T_MOD         6     24
0x094   T_ZQINIT      11    1024
0x098   T_ZQCS        8     128
0x09C   T_DLLK        11    768
0x0A0   T_XSDLL       11    768
0x0A4   T_RTRS        3     2
0x0A8   T_CKESR       5     7
0x0B0   T_INIT_RESET  20    213334
0x0B4   T_INIT_CKE    20    533334
======  ============  ====  ======

The reset values are the DDR4-2133 set of an 8 Gb x16 device from "Notes on
the Xilinx DDR4 memory controller" (DDR4 component timing section), with the
remaining values from the DDR4 standard at tCK 0.937 ns. tWR and tRTP are the
MR0 fields of the default image, which are already in clocks. tREFI is
rounded down at 0.9375 ns to stay within 7.8 us. The init waits are 200 us
and 500 us. ``T_RTRS`` is the number of idle memory clocks between the data
bursts of CAS commands to different ranks.

The remaining setup registers are listed below. Those marked static follow the
static rule of section 11.1, and D is ``QUEUE_DEPTH``.

==========  =============  =======  =========  ================================
Offset      Name           Class    Reset      Fields
==========  =============  =======  =========  ================================
0x0C0       REF_POSTPONE   static   8          3:0 refreshes owed before a
                                               refresh is forced, 1 to 8
0x0C4       REF_PULLIN     static   8          3:0 refreshes issued ahead at
                                               most, 0 to 8
0x0C8       ZQCS_INTERVAL  static   128        7:0 refreshes per ZQCS
                                               (section 10.2)
0x0D0       DFI_WRLAT      static   9          5:0 tphy_wrlat
0x0D4       DFI_WRDATA     static   2          3:0 tphy_wrdata
0x0D8       DFI_RDDATA_EN  static   13         5:0 trddata_en
0x0DC       ODT_MAP        static   0x09       1:0 write rank 0, 3:2 write
                                               rank 1, 5:4 read rank 0,
                                               7:6 read rank 1
0x0E0       MAP_MODE       static   1          1:0 address map (section 6)
0x100       WQ_HIGH        dynamic  D - D / 4  5:0 write queue high watermark
0x104       WQ_LOW         dynamic  D / 4      5:0 write queue low watermark
0x108       RD_AGE_LIMIT   dynamic  256        11:0 age limit of a queued read
                                               burst in clocks (section 7.1)
0x10C       WR_AGE_LIMIT   dynamic  512        11:0 age limit of a queued
                                               write burst in clocks
0x110       RT_PORT        dynamic  0x100      1:0 real-time port, 8 real-time
                                               class enable
0x114       RT_RESERVE     dynamic  4          5:0 read-queue entries kept
                                               free for the real-time port
0x118       RT_MAX_LINES   dynamic  4          5:0 read lines in flight on the
                                               real-time port, 2 to
                                               ``BUFFER_LINES``
0x140 + 4n  MR0 to MR6     dynamic  see below  13:0 mode-register image A13:A0
==========  =============  =======  =========  ================================

The mode-register image resets to the values of the mode-register section of
"Notes on the Xilinx DDR4 memory controller": MR0 0x0730 (BL8, CL 15, WR 16,
RTP 8, DLL reset), MR1 0x0301, MR2 0x0010 (CWL 11), MR3 0, MR4 0, MR5 0x0400
(DM on) and MR6 0x0814 (tCCD_L 6).
An image write changes nothing on the DRAM until init or an ``MRS_CMD``.

The per-port statistics are read-only at offset 0x200 + 0x10 p for port p.
Registers of ports that the build does not have read 0.

==============  ===============  ==============================================
Offset          Name             Fields
==============  ===============  ==============================================
0x200 + 0x10 p  PORT_RD_COUNT    31:0 read transactions completed
0x204 + 0x10 p  PORT_RD_LAT_SUM  31:0 sum of their latencies in controller
                                 clocks
0x208 + 0x10 p  PORT_RD_LAT_MAX  15:0 largest latency in controller clocks
==============  ===============  ==============================================

``MRS_CMD.INDEX`` reads back, and ``GO`` reads 1 from an accepted write until
tMOD has passed after the write to the last rank. A write of ``MRS_CMD``
without the strobe of byte 1 updates ``INDEX`` only. An error event in the same
clock as a write 1 to clear its ``ERR_STATUS`` bit leaves the bit set, and
``irq_o`` follows an event by two clocks. Read data in clock c with no READ
outstanding is an event of clock c + 1.

11.3 Refused accesses
---------------------

The accesses below end with ``apb_pslverr_o`` set and change nothing. A
refused write also sets ``ERR_STATUS.REFUSED_WRITE``.

=================================  ============================================
Access                             Condition
=================================  ============================================
read or write of unmapped offset   always
write of a read-only register      always (STATUS, UNEXPECTED_COUNT, MODE, ID
                                   and the statistics)
write of a static register         ``CTRL.START`` set, unless
                                   ``STATUS.SR_ACTIVE`` and ``CTRL.SR_REQ``
                                   are both set
write of DFI_WRLAT or DFI_WRDATA   new sum tphy_wrlat + tphy_wrdata below 6
write of MR5                       bits 10 and 11 both set
write of MRS_CMD with GO set       a mode-register write in progress, init not
                                   done, or INDEX 7
write of MAP_MODE                  value 3
write of RT_RESERVE                value above ``QUEUE_DEPTH`` less the bursts
                                   of one line
write of WQ_HIGH or WQ_LOW         value 0 or above ``QUEUE_DEPTH``, or low not
                                   below high afterwards
write of a limit register          value outside the range of section 11.2
                                   (REF_POSTPONE, REF_PULLIN, RT_MAX_LINES)
=================================  ============================================

For RT_RESERVE, WQ_HIGH and WQ_LOW the whole 32-bit value after the byte
strobes is checked. For the other registers only the bits of the field are
checked, so a write of 0x42 to RT_MAX_LINES is accepted as 2.

12. Performance
===============

The figures below are requirements of the block. Each is measured at the
pins by the test named beside it, which ``make test-sys`` runs.

========================================  ========================  ===========
Figure                                    Requirement               Test
========================================  ========================  ===========
AR handshake to ACTIVATE, idle bank       at most 3 clocks          ``target1``
Last read beat, DFI valid to RVALID       1 clock, 2 with read DBI  ``target1``
Data bus busy, sequential 64-byte reads   at least 90 percent of    ``target3``
                                          clocks, default build,
                                          one port other than the
                                          real-time port, map
                                          mode 1
Worst real-time read latency              within the bound that     ``target2``
                                          the README derives from
                                          the programmed timings,
                                          three other ports
                                          saturating, refresh on
========================================  ========================  ===========
