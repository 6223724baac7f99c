==========================================
Scolecite-DMC Interface Specification
==========================================

1 Design
========

Scolecite-DMC is a DDR4-3200 memory controller for one 72-bit channel of x8
devices with one or two ranks. Four AXI4 slave ports accept bursts and split
them into 64-byte lines. One line is one BL8 burst of 72 bits, 64 data bytes
and eight check bytes. The controller schedules the lines into DRAM commands
and drives a DFI 4.0 PHY interface at a 1:4 frequency ratio, so one
controller clock carries four DRAM clock cycles (CK) of commands and eight
beats of data. The controller clock ``clk`` runs near 400 MHz against the
1,600 MHz CK of DDR4-3200.

Every DRAM timing is a register counted in CK, and firmware supplies every
mode-register opcode. After initialization the controller trains the PHY
delays and the DRAM VREFDQ, and it tracks the drift of the read capture
point during traffic. CA parity errors, write CRC errors and faults of the
read return are recovered by replaying the affected commands, so a master
sees added latency and an error response only for a read that keeps
failing. References to "the DDR4 reference document" name the
DDR4 primer on bank groups, POD signaling and the trained VREF, and
JESD79-4 is the DDR4 SDRAM standard.

2 Clocking and Reset
====================

All ports are synchronous to ``clk``. ``rst_n`` is synchronous and active
low, and it resets the whole controller, because the block has one clock
domain. While ``rst_n`` is low every AXI ready and ``s_apb_pready`` are low,
``m_dfi_reset_n`` and every ``m_dfi_cke`` bit are low, and no transfer is
accepted on any port. The AXI ports accept requests from the first clock
after ``rst_n`` rises. The requests wait inside the controller, before
address mapping, until initialization completes. A reset in mid-traffic
discards every queued request without a response, and the DRAM contents are
lost because the DRAM is reset and initialized again.

``m_dfi_alert_n`` is treated as asynchronous (section 8.4).

3 Build Parameters
==================

The following parameters of ``scd_top`` select features and sizes. The two
shipped builds are the default (every feature parameter 1) and the minimal
build (every feature parameter 0). The ports are the same in both builds.

=================  =======  ================================================
Parameter          Default  Meaning
=================  =======  ================================================
ECC_EN             1        SECDED, read-modify-write, scrubber, ECC logs
WCRC_EN            1        BL10 write CRC framing and CRC replay
CAPAR_EN           1        PAR generation and parity alert replay
DBI_EN             1        read and write DBI
DRIFT_EN           1        read capture drift tracking
RANKS              2        chip selects; one or two ranks are enabled by
                            FEATURE.TWO_RANKS
BANKS_PER_GROUP    4        2 only for formal proofs
RD_ENTRIES         64       read queue entries
WR_ENTRIES         48       write queue entries and write buffer lines
=================  =======  ================================================

With ECC built out or switched off, the check byte lane carries no code,
and a partial write line is written with DM_n following its byte mask
while FEATURE.DM is set. While FEATURE.DM is clear the devices would write
every byte, so such a line is not written at all and its burst ends with
SLVERR. The full lines of that burst are written.

4 Ports
=======

4.1 AXI4 Slaves
---------------

Each of the four ports ``s_axi0_`` to ``s_axi3_`` carries the full AW, W, B,
AR and R channels listed below.

==========================  ======  =====================================
Signal                      Width   Note
==========================  ======  =====================================
awid, arid, bid, rid        8
awaddr, araddr              40      byte address
awlen, arlen                8
awsize, arsize              3       only 5 (32 bytes) is supported
awburst, arburst            2       INCR and WRAP are supported
awlock, arlock              1       exclusive access always fails (OKAY)
awcache, arcache            4       ignored
awprot, arprot              3       ignored
awqos, arqos                4       urgent at or above ARB1.URGENT_QOS
wdata, rdata                256
wstrb                       32
bresp, rresp                2       OKAY or SLVERR
wlast, rlast                1
==========================  ======  =====================================

4.2 APB4 Slave
--------------

The register port ``s_apb_`` has ``psel``, ``penable``, ``pwrite``, a 12-bit
``paddr``, 32-bit ``pwdata`` and ``prdata``, ``pstrb``, ``pprot`` (ignored),
``pready`` and ``pslverr``. An access to an unmapped address completes with
``pslverr`` and reads zero. ``irq`` is a level output.

4.3 DFI
-------

The DFI signals are listed below. A signal marked per phase has one field
per phase, phase 0 in the lowest bits, and phase ``p`` of controller clock
``n`` is CK ``4n + p``. Read words and write beats are 72 bits, two per
phase.

=======================  ====================  ===============================
Signal                   Width                 Note
=======================  ====================  ===============================
m_dfi_address            4 x 18                per phase, A17 to A0
m_dfi_bank               4 x 2                 per phase, BA1 and BA0
m_dfi_bg                 4 x 2                 per phase, BG1 and BG0
m_dfi_act_n              4                     per phase
m_dfi_ras_n              4                     per phase, A16 on ACT
m_dfi_cas_n              4                     per phase, A15 on ACT
m_dfi_we_n               4                     per phase, A14 on ACT
m_dfi_cs_n               4 x RANKS             per phase, rank 0 lowest
m_dfi_cke                4 x RANKS             per phase
m_dfi_odt                4 x RANKS             per phase
m_dfi_reset_n            4                     per phase
m_dfi_parity_in          4                     per phase, even parity
m_dfi_wrdata             4 x 144               per phase, two beats
m_dfi_wrdata_en          4                     per phase
m_dfi_wrdata_mask        4 x 18                DM_n or DBI_n, two beats
m_dfi_rddata_en          4                     per phase
m_dfi_rddata             4 x 144               input, two beats per word
m_dfi_rddata_valid       4                     input, one per word
m_dfi_rddata_dbi_n       4 x 18                input, read DBI_n
m_dfi_alert_n            4                     input, one sample per phase
m_dfi_init_start         1                     output
m_dfi_init_complete      1                     input
m_dfi_ctrlupd_req, ack   1, 1                  output, input
m_dfi_phyupd_req, type   1, 2                  inputs
m_dfi_phyupd_ack         1                     output
=======================  ====================  ===============================

Within a 144-bit phase field, beat ``2p`` is bits 71:0 and beat ``2p+1`` is
bits 143:72. Within a beat, byte lane ``j`` (device ``j``) is bits
``8j+7:8j``, and lane 8 holds the check byte. Mask and DBI fields have one
bit per lane, lane ``j`` in bit ``j`` of the beat's nine bits.

4.4 PHY Training Ports
----------------------

The tap port writes one delay setting into the PHY with a valid/ready
handshake. ``m_phy_tap_valid`` is held with its fields stable until
``m_phy_tap_ready`` is high, and the transfer takes place in the clock where
both are high. The PHY must apply the new value before it serves a capture
request or read burst that follows the handshake by the settle time
(DRIFT_CFG1.SETTLE for the PROBE writes of a drift walk, TRN_WAIT1.SETTLE
for every other tap write). Every delay is kept per rank. The fields of a tap write
are listed in the following table.

=====================  =====  ================================================
Field                  Width  Meaning
=====================  =====  ================================================
m_phy_tap_rank         1      rank
m_phy_tap_lane         4      byte lane 0 to 8, or 15 for every lane
m_phy_tap_bit          4      DQ bit 0 to 7 of the lane, or 15 for every bit,
                              used by kind 2 only
m_phy_tap_kind         3      delay kind
m_phy_tap_value        8      tap number, unsigned for kinds 0 to 3 and two's
                              complement for kinds 4 and 5
=====================  =====  ================================================

The delay kinds are listed in the following table. The PHY ignores the
reserved kinds 6 and 7.

====  =====  ==================================================================
Kind  Name   Delay
====  =====  ==================================================================
0     WLVL   write DQS delay of the lane (write leveling result)
1     GATE   read DQS gate delay of the lane
2     RDQ    read capture delay of one DQ bit (per-bit deskew result)
3     WDQ    write DQ delay of the lane, DM_n/DBI_n included (write
             centering result)
4     RDOFS  signed read capture offset of the lane (drift result)
5     PROBE  signed read capture offset used while drift measures, 0
             otherwise
====  =====  ==================================================================

The read sample point of bit ``i`` of lane ``l`` is
``RDQ[8l+i] + RDOFS[l] + PROBE[l]`` taps. The delay line runs from tap 0 to
TRN_CFG0.LAST.

A capture request is ``m_phy_cap_req`` for one clock with ``m_phy_cap_rank``
and ``m_phy_cap_kind``, and at most one request is open. The PHY answers
with ``m_phy_cap_valid`` for one clock, 1 to 63 clocks after the request,
with 72 DQ samples on ``m_phy_cap_dq`` and nine DQS gate samples on
``m_phy_cap_dqs``. A request with no answer within TRN_WAIT1.CAP_TO clocks
counts as a failing sample on every lane. The capture kinds are listed in
the following table, and the other codes are reserved.

====  =====  ==================================================================
Kind  Name   Sample
====  =====  ==================================================================
0     WLVL   The PHY sends one DQS pulse on every lane of the rank at the
             lane's WLVL delay. The devices are in write leveling mode, and
             ``m_phy_cap_dq[8l]`` (DQ0 of lane ``l``) is the CK level they
             sampled, 1 for high.
1     GATE   The request is raised in the clock after a training MPR read is
             placed. The PHY opens each lane's gate at its GATE delay for
             that burst, and ``m_phy_cap_dqs[l]`` is 1 when the gate opened
             inside the DQS preamble. ``m_phy_cap_dq`` is unused.
====  =====  ==================================================================

Training owns both ports while it runs and has priority over drift.

5 DFI Timing
============

5.1 Commands
------------

Commands follow the command truth table of the DDR4 reference document.
A command to rank ``r`` on phase ``p`` drives ``cs_n`` of that rank low on
that phase only, and a phase without a command is a deselect with every
``cs_n`` high. On an ACT, ``act_n`` is low and ``ras_n``, ``cas_n`` and
``we_n`` carry row bits A16, A15 and A14, which also appear on
``m_dfi_address``. RD and WR carry the column in A9 to A0 with A2 to A0
zero, A10 as auto-precharge and A12 high (BL8). PRE has A10 low and PREA has
it high. ZQCL has A10 high and ZQCS has it low. An MRS selects its mode
register with BG0, BA1 and BA0 and carries the opcode in A17 to A0.
Self-refresh entry is a REF with CKE falling in the same CK. Power-down entry
and both exits are deselects with CKE changing.

With FEATURE.MIRROR set, every command to rank 1 has A3 and A4, A5 and A6,
A7 and A8, A11 and A13, BA0 and BA1, and BG0 and BG1 swapped, as on an
SO-DIMM with a mirrored second rank.

With FEATURE.GEAR_DOWN set, commands start only on phases 0 and 2 and hold
command and address for two CK. Chip select is held for both CK once the
rank is in 2N mode. A rank is in 1N mode from the DRAM reset and from a
self-refresh exit until its sync pulse (section 7.3), and a command to it
has chip select low in its first CK only. The sync pulse is a NOP with chip
select low for one CK.

With CA parity built in and FEATURE.CAPAR set, ``parity_in`` on every
command phase makes the count of ones over the pins ACT_n, RAS_n/A16,
CAS_n/A15, WE_n/A14, BG1, BG0, BA1, BA0, A17 and A13 to A0 even. Each pin
counts once, so A16 to A14 enter only through RAS_n, CAS_n and WE_n, whose
values ``m_dfi_address[16:14]`` repeats. It is 0 on deselects.

5.2 Write Data
--------------

For a write command at CK ``c``, ``m_dfi_wrdata_en`` is high for the four CK
from ``c + tphy_wrlat``, and the eight beats are driven from
``c + tphy_wrlat + tphy_wrdata``. ``tphy_wrlat`` must be at least 8 CK.
Firmware programs ``tphy_wrlat + tphy_wrdata`` plus the PHY's own write path
delay equal to the DRAM write latency WL. A PDA mode-register write is
followed by a write-timed burst in the same way, with DQ0 of each addressed
device low on every beat and every other bit high.

With write CRC on, every write burst is BL10 (section 8.3).
``m_dfi_wrdata_en`` is then high for five CK from ``c + tphy_wrlat``, and
beats 8 and 9 follow beat 7 in the fifth CK. A PDA burst is framed in the
same way. Reads keep the four-CK ``m_dfi_rddata_en`` window.

5.3 Read Data
-------------

For a read command at CK ``c``, ``m_dfi_rddata_en`` is high for the four CK
from ``c + trddata_en``. The PHY returns the burst as four valid words in
four consecutive CK, in order, starting on any phase. The first word of a
read to rank ``r`` is due at the DFI inputs at CK ``c + RDLAT``, where
RDLAT is the rank's field of DFI1 (the trained round trip), and it may
arrive as late as ``c + RDLAT + 4 * RD_TOL``. Bursts must return in issue
order, so the RDLAT values of the two ranks must differ by less than the
rank switch gap.

Each read word is checked against the oldest open read, and a word is only
taken into that read's burst. The following table lists the read faults.
Their codes are those of RD_LOG.

=====  ========  ===========================================================
Code   Fault     Condition
=====  ========  ===========================================================
0      MISSING   The start window of the oldest read closed with no first
                 word, or the next read's first word fell due before it
                 started.
1      LATE      A word arrived before the oldest open read's first CK.
2      SPURIOUS  A word arrived with no read open.
3      GAP       A started burst had no word in the next CK, the next read's
                 first word fell due before its fourth word, or the next
                 read's burst started directly after a burst that started
                 after its first CK.
=====  ========  ===========================================================

In a back-to-back read stream the next first word is due four CK after the
current one, so no lateness is allowed there, and a lost first word is
reported as GAP. Every fault is counted in RD_ERR_CNT and raises
INT_STATUS.RD_TIMING. A read already discarded by an alert is not reported
when its burst is missing, early or broken off, except in a run that holds
a kept line, as stated below. In the clock of a fault every outstanding read is
discarded, and none of their data is delivered. The reads are issued again
by the read return recovery of section 8.5.

A word in the CK directly after a completed burst that does not start the
next open read is reported as LATE, or as SPURIOUS when that read is already
discarded or no read is open, and the completed line is not delivered. Such
a word shows that the burst may have been taken from a stray word and the
first three words of a late burst.

A burst that started after its read's first CK must also be followed by a
CK without a word. When the next read's burst starts directly after it, the
late read is reported as GAP and neither line is delivered.

Back-to-back bursts form a run, which ends at the first CK after a burst
that holds no word. The nominal start of a burst is the CK of its read
command plus the rank's RDLAT, and a read whose nominal start is the nominal
end of the previous burst continues that run. The bank unit places at most
12 reads in one run (``SCD_RD_RUN``). The next read waits at least one CK
past its other timing rules, so that the data bus has one CK without a word
between runs. Reads to two ranks whose nominal bursts touch count as one
run.

A completed line is released to its port no earlier than
ERR_WINDOW.PAR_WIN clocks plus one clock after its read was issued, so that
a parity alert can still discard it (section 8.4). A line is also held until
the CK after its run has been checked. A word in that CK shows that the run
may have been taken one CK early (a stray word on the first CK of its first
read, followed by bursts that are each one CK late), so it is reported as
LATE, or as SPURIOUS when no read is open, and no line of the run is
delivered. Lines are released in issue order, one per clock. Up to 16 lines
can wait for their release, which holds every line of a run of 12 and every
line of a read stream at one read per clock for any PAR_WIN up to 15. At
most 32 reads of any source are outstanding, from the clock of the read
command until its line is delivered or dropped, and a further read waits
until one of them ends, whatever the RDLAT.

5.4 ODT
-------

A write to rank ``r`` drives the ODT pins selected by ODT0.WR_MAP of rank
``r`` high for ODT0.WR_LEN CK starting ODT0.WR_DELAY CK after the command,
and one CK longer with write CRC. A read uses ODT0.RD_MAP, ODT1.RD_DELAY
and ODT1.RD_LEN in the same way. The DRAM applies the termination WL - 2 CK
after it samples the pin (JESD79-4, section Synchronous ODT Mode), so the
reset values raise the pin with the write command.

5.5 Initialization and Updates
------------------------------

Initialization starts when firmware sets CTRL.INIT_START. The controller
raises ``m_dfi_init_start`` and waits for a rising edge of
``m_dfi_init_complete``. A PHY that still holds ``m_dfi_init_complete`` high
from an earlier initialization must lower it within 32 clocks of the rise of
``m_dfi_init_start`` to be waited for, and is otherwise taken as ready after
those 32 clocks. The controller then
runs the power-up sequence of the DDR4 reference document: RESET_n low for
INIT0 clocks, RESET_n high and CKE low for INIT1 clocks, CKE high and tXPR,
mode-register writes in the order MR3, MR6, MR5, MR4, MR2, MR1, MR0 with the
opcodes of each enabled rank (in gear-down with the sync pulses of section
7.3 after MR3), ZQCL, and the tDLLK and tZQinit waits. Each
step goes to rank 0 and then to rank 1 before the next step starts, so the
mode-register writes of the two ranks alternate. STATUS.INIT_DONE then rises
and stays high until reset.

When DFI2.CUPD_INT is not zero and CUPD_INT clocks have passed since the
last update, the controller stops placing commands, lets the data bus
drain and raises ``m_dfi_ctrlupd_req``. The request is held at least
DFI2.CUPD_MIN clocks and dropped on ``m_dfi_ctrlupd_ack`` or after
DFI2.CUPD_MAX clocks, and traffic waits until it drops. CUPD_INT must be at
least CUPD_MAX plus SCH0.AGE_CAP. On
``m_dfi_phyupd_req`` the controller stops issuing new commands, lets the
data bus drain, raises ``m_dfi_phyupd_ack`` within DFI3.PUPD_RESP clocks,
and resumes when the request drops.

6 Request Handling
==================

6.1 Bursts
----------

The ports accept INCR and WRAP bursts of the full width (AxSIZE = 5). Each
burst is split into 64-byte lines, at most 64 for a 4 KB INCR burst, and
each line of a burst is requested exactly once. A read line is always read
whole, and a write line carries a byte mask built from the burst's
addresses and WSTRB. A read line is requested in the order of the first
beat that falls in it, and a write line once its last beat has been taken
on W. For INCR bursts and for WRAP bursts that start in the lower half of a
line, both rules give the address order of the burst. A write line with
every mask bit set is a full write, and any other is a partial write, which
becomes a read-modify-write while ECC is on.

A WRAP burst of 4, 8 or 16 beats that starts in the upper half of a line
wraps back to the lower half of that line for its last beat. The read of
that line serves both beats, and the port keeps the line until the last
beat has been sent. The first beat of such a write is held until the last
beat has arrived, and the line is then written once. Another master
therefore never sees a line whose halves come from different writes. The
table below gives the line requests of an 8-beat WRAP burst that starts at
beat 5 of its 256-byte block (byte offset 0xA0).

==========  ======================  ======================
Request     Read line (in block)    Write line (in block)
==========  ======================  ======================
1           2                       3
2           3                       0
3           0                       1
4           1                       2
==========  ======================  ======================

The following bursts are answered with SLVERR and never hang:

* AxSIZE other than 5,
* AxBURST FIXED or reserved,
* WRAP with a length other than 2, 4, 8 or 16, or a start address not
  aligned to the transfer size,
* INCR crossing a 4 KB boundary.

A write burst in error still takes all of its W beats and then returns
SLVERR on B in its place in AW order. A read burst in error returns
ARLEN + 1 beats with SLVERR and RLAST, in its place in per-ID order. An
exclusive access is performed as a normal access and answered OKAY, so the
exclusive always fails.

Each port holds up to 32 read and 32 write bursts outstanding and accepts
one AR, one AW and one W beat per clock. A burst leaves the read count when
its beats enter the three-beat R output stage, so with R stalled a port
accepts up to 35 single-beat read bursts. It returns one R beat per clock and
sustains half a line per clock of single-line reads.

6.2 Responses
-------------

Read bursts of one ID are returned in AR order, and the beats of a burst are
contiguous. A burst starts on R only once every line of it has arrived (or
at once for a burst answered with SLVERR) and every older burst of its ID
has been sent. Among the bursts that may start, the oldest is sent first,
so a slow line holds back only the later bursts of its own ID. A
single-line burst whose line arrives while R is idle leaves in the clock of
its read return. A port holds at most 32 read bursts, counted from the
oldest burst whose beats have not entered the R output stage, which holds
three more beats.

A line whose data was uncorrectable returns every beat of that line with
SLVERR. B is sent once every line of the burst has entered the write queue
or has been dropped as section 3 describes, in AW order per ID. The write
queue is the ordering point, so a read issued after a B response always
returns the written data.

6.3 Same Address and Same Resource
----------------------------------

Requests that meet on one 64-byte line are ordered as the table below says.
Order is defined by the time a line enters the queues (its grant).

=============================  ============================================
Case                           Outcome
=============================  ============================================
Read after write, same line    The read returns the write's data, served
                               from the write buffer of the youngest older
                               write still held there, or from the DRAM
                               once no such write is held.
Write after read, same line    The read returns the data from before the
                               write. The write's column command waits
                               until the read's data has been delivered or
                               forwarded.
Write after write, same line   Written in grant order. Writes are never
                               merged, so the line ends with the younger
                               write's bytes over the older's.
Partial write                  Read-modify-write. The merged line is the
                               line as it stood after every older write,
                               with the new bytes on top. Later requests to
                               the line see the merged line.
Partial write over an          The merged line keeps the uncorrectable
uncorrectable line             mark. A later read of the line returns
                               SLVERR, also when it is served from the
                               write buffer.
Two ports, same line           Grant order of the arbiter.
One port, read and write       Order is free, as in AXI. A read and a write
channels, same line            that overlap in time may see either value.
One port, same ID              AXI order (R in AR order, B in AW order).
Scrub and write, same line     A scrub that meets a queued write to its
                               line is dropped, because the write replaces
                               the data. A write that arrives after the
                               scrub is queued is ordered behind it as a
                               write after write.
Read issued again, same line   A read issued again after a read fault or a
as a younger write             parity replay returns the data from before
                               the younger write (section 6.5).
=============================  ============================================

Lines of different ports are granted by weighted round robin with the
weights of ARB0, where a weight of 0 counts as 1. A request whose AxQOS is
at or above ARB1.URGENT_QOS is granted ahead of the weights and is
scheduled above non-urgent requests of its kind, but never above a request
that has waited past SCH0.AGE_CAP. At the arbiter, a line that has waited
SCH0.AGE_CAP clocks for its grant is granted ahead of urgent lines.

The round robin divides the grants only while every port keeps a line
waiting at the arbiter, and a port with single-line reads seldom does. The
weights therefore act on reads at two more points, the read queue quota and
the read pick, so that the ports share the data bus by their weights also
when the arbiter is not saturated. The pick alone does not reach the
shares, because the reads of a light port that fill the queue become late
and are then served by age.

A port is active while it holds read queue entries or has a read waiting at
the arbiter, and ``W`` is the sum of the weights of the active ports. The
quota of a port is ``64 x weight / W`` read queue entries. A port that holds
at least one entry and that one more entry would take above its quota is
over its quota. Such a port is not granted a non-urgent read while another
active port is not over its quota. A port that is active alone can
therefore fill the queue, and every port can hold at least one entry.

Each port has a service credit for the read pick. Every read issued from
the read queue adds its weight to the credit of every port that holds read
queue entries and charges the sum of those weights to its own port, so a
credit counts how far the port is behind its weighted share. A credit is
held within 32 times that sum, so a port that was held back catches up by
at most 32 lines. The preferred port is the port with the largest credit
among those that hold entries, the lower port number on a tie. The column,
activate and precharge picks of the read queue rank their candidates as
the following table shows. The choice between the queues and the bus
direction are not changed by the preference.

====  ==============  ==========================================
Rank  Candidates      Order within the rank
====  ==============  ==========================================
1     late reads      oldest first
2     urgent reads    preferred port first, then oldest first
3     other reads     preferred port first, then oldest first
====  ==============  ==========================================

Late reads keep their age order, so the preference never makes a read wait
past its age bound, and the same-line rules above are not affected by it.
The preference and the quota trail the queue by up to three clocks.

6.4 Scheduling
--------------

The scheduler issues first-ready, oldest-first, with an open-page policy,
and among reads of equal standing it takes the preferred port of section 6.3
first. A bank with no pending row hit is precharged after SCH1.PAGE_TO
clocks, and a column command carries auto-precharge when no queued request
hits its row and another queued request waits for that bank. Writes are
drained in groups between the SCH0.WR_HI and SCH0.WR_LO watermarks, and also
when no read is ready.

The data bus is kept in one direction at a time, and requests are ordered
by age only within their direction (reads and merge reads, or writes). A
request that has waited SCH0.AGE_CAP clocks is late. A late request is
served ahead of every younger request of its direction competing for its
bank or the data bus, except as the next paragraph allows for late hits of
a reserved bank. While the bus is in the other direction, a late
request turns it once that direction has placed 8 column commands since
the last turn, and a direction that holds late requests keeps the bus for
at least 8 column commands after a turn. Up to 8 column commands of the
other direction, younger requests included, can therefore be placed ahead
of a late request for every run of its own direction. The bus also turns
when no column command has been placed for 16 clocks and the other
direction has a request waiting.

A late row miss reserves its bank while its direction has the bus. The
late row hits of the bank that are older than every late miss of the bank
are then served from the open row, and the bank is precharged for the
oldest miss once none of them is left, so those hits never cause the row
to be opened again. Younger late hits of the open row can take at most
three column commands ahead of the miss for each activate of the bank,
and requests that are not late take none. The read and write queues keep
separate age orders, so a late miss of a merge read counts as older than
every read, and a late read miss as older than every merge read. Once the
three column commands have been placed, and whenever both queues hold a
late miss of the bank, the next activate of the bank goes to a late miss of
the queue that did not place the last column command of the bank. Late
reads and late merge reads of one bank therefore take the bank in turn.

A late miss of the bus direction takes the next activate ahead of every
request that is not late, in either queue and to any bank. Late read misses
and late merge read misses take turns for activates.

6.5 Issue Time and Write Retention
----------------------------------

The issue time of a column command is the controller clock in which the
command is placed, counted by the error unit modulo 4096. A
read-modify-write or scrub entry records the time of its merge read and
later the time of its write. An issue time ``t`` is at or after a bound
``s`` when ``(t - s) mod 4096`` is below 2048.

A written entry stays in the write queue, with its write buffer line, until
the larger of ERR_WINDOW.PAR_WIN and ERR_WINDOW.CRC_WIN has passed in
clocks since its issue time and at least SCH1.RETAIN clocks have passed. A
replay writes again every write of the parity and CRC windows (section
8.4), so either window can need the line. It also stays while a pending forward reads
its line, and no written entry leaves the queue while the error unit holds
placement.

The write after read rule of section 6.3 holds through every recovery. A
write's column command waits until every older read of its line has been
forwarded or has delivered its data. Waiting for the parity window alone is
not enough, because a read fault re-issues every undelivered read whatever
its issue time. A forwarded read is never issued again, so it holds the
write only until it has read the write buffer.

6.6 Freeze and Read Hold
------------------------

During a recovery the error unit stops the scheduler in one of two ways,
as the table below shows. A hold applies to the commands offered in the
clock in which it is raised, and forwards from the write buffer continue
under both. A command offered by the queues or the maintenance units in
the clock before the freeze is still placed in the freeze clock T0, so
placement stops from T0 + 1.

===========  ==================================================================
Hold         Effect
===========  ==================================================================
Freeze       No column command, activate or precharge is issued from the
             queues, no written entry leaves the write queue, and only the
             error unit places commands.
Read hold    No column read is issued (normal, read-modify-write or scrub),
             and training and drift wait. Writes, activates and precharges
             go on.
===========  ==================================================================

6.7 Rollback
------------

A rollback returns issued entries to pending in the clock after the
request. Each entry keeps its age, so it is issued again under the rules of
section 6.4 ahead of younger entries. Row hits are taken again from the
open-row state, so a row closed by the recovery is activated again. An
entry issued more than 2048 clocks before the bound is rolled back only by
a request for every undelivered read. The rollback of each kind of entry is
listed in the table below.

==============================  ==============================================
Entry                           Rolled back when
==============================  ==============================================
Read from the DRAM, not yet     Reads are rolled back, and either every
delivered                       undelivered read is selected or the issue
                                time is at or after the read bound.
Read, forwarded                 Never.
Read-modify-write or scrub,     As a read. The merge read is issued again.
merge read issued
Read-modify-write or scrub,     Never.
merged, write not yet issued
Write, read-modify-write or     Writes are rolled back and the issue time is
scrub, written                  at or after the write bound. Only the write is
                                issued again, with the merged line.
==============================  ==============================================

A write that leaves the queue in the clock of the request is not rolled
back. The error unit holds placement before it requests a rollback, which
keeps every write of the parity and CRC windows in the queue.

6.8 Read Failures
-----------------

A read fault rollback adds one to the failure count of the read whose data
was missing or wrong, merge reads included, and the other rolled-back reads
keep their counts. A fault that keeps recurring on one rank therefore does
not use up the retries of reads on the other. The count starts at zero when
the entry is allocated. A read whose count reaches ERR_WINDOW.RD_RETRY (0 acts as 1) is
not issued again. A read then returns SLVERR on every beat of its line, a
read-modify-write writes its line with the uncorrectable check pattern, and
a scrub completes without a write. A failed read raises no ECC event and is
counted in RD_COUNT.

6.9 Merge Reads and the Age Cap
-------------------------------

A read-modify-write or scrub read is a column read, and it is issued while
the bus is in the read direction. Once it passes SCH0.AGE_CAP it counts as
a late read for the bus direction, so a stream of full writes turns the bus
for it, and it is served within the age bound like any other request.

7 DRAM Protocol
===============

7.1 Timing
----------

The controller never issues a command that breaks a programmed minimum:
tRCD, tRP, tRAS, tRC, tRTP, tWR, tCCD_S and tCCD_L, tRRD_S and tRRD_L,
tWTR_S and tWTR_L, tFAW over any four activates of a rank, tRFC, tXP, tXS,
tXSDLL (before a read, the command that needs a locked DLL), tCKE, tCKESR,
tMOD, tMRD, tZQinit, tZQCS, the read-to-write gap
TIM10.RTW, the rank-switch gaps TIM10 and TIM11, and the data bus
occupancy of four CK per burst (five with write CRC). tCCD_S and tCCD_L
apply between any two column commands of a rank, a read and a write
included, also where RTW or WL + 4 + tWTR_S is shorter. Write-side timings
count from the end of the write burst. MRS, REF and ZQ commands are issued
only with every bank of the rank precharged.

An RDA or WRA precharges its bank once tRTP after the RDA (WL + burst + tWR
after the WRA) and tRAS after the ACT have both passed, and the next ACT of
the bank, or a REF, MRS or ZQ command of its rank, waits tRP after that
precharge (JESD79-4, READ and WRITE with auto-precharge). The timing fields
are independent, and tRC below tRAS + tRP is legal, so the next ACT of a
bank waits the larger of tRC and tRAS + tRP after its ACT.

A BL10 write occupies the data bus for five CK. Two writes to one rank are
at least max(tCCD_S, 5) CK apart, and two writes to different ranks
5 + W2W_RANK CK apart. Every write-side timing then counts from the end of
the five-CK burst. A read to the same rank waits WL + 5 + tWTR_S
(WL + 5 + tWTR_L in the same bank group), a precharge waits WL + 5 + tWR,
and a read to another rank waits until WL + 5 + W2R_RANK CK after the write,
less RL. A PDA burst counts as a write burst. When write CRC and DM are both
on, the TIM12 values replace tWR, tWTR_S and tWTR_L in these sums, including
the auto-precharge recovery of a WRA.

A PDA MRS changes its mode register only at the end of its burst
(JESD79-4, section Per DRAM Addressability). Every later command of the
rank, from any source and another MRS included, therefore waits
WL + 4 + tMOD CK after a PDA MRS, or WL + 5 + tMOD CK with write CRC on
(AL + CWL + BL/2 - 0.5 tCK + tMRD_PDA, rounded up). tMOD is used for both tMOD_PDA and
tMRD_PDA, because it is never shorter than tMRD_PDA. The wait is capped at
255 CK, which no DDR4 speed bin reaches. An MRS after a PDA MRS also waits
tMRD where that is longer.

7.2 Refresh and Power
---------------------

With FEATURE.REF set, each enabled rank gets a REF every tREFI, or every
tREFI/2 and tREFI/4 in fine-granularity 2x and 4x mode (FEATURE.FGR), rank 1
offset from rank 0 by half an interval. Up to REF2.POSTPONE refreshes (eight
by default, scaled by two and four in 2x and 4x mode) are postponed while
the rank has traffic, and up to REF2.PULLIN are pulled in while the rank is
idle. A rank has traffic while a request for it is queued and for 8 clocks
after its last queued request or command. A POSTPONE or PULLIN above 8
is taken as 8 (JESD79-4, section Refresh Command). A REF is also urgent once
8 intervals (16 in 2x and 32 in 4x mode) have passed since the last REF of
the rank, whatever the number owed, so that pulled-in REFs followed by
postponed ones never leave more than 9 tREFI between two REFs. A rank at
the postponement limit takes no new request until it has been refreshed. With FEATURE.DRIFT set, an owed REF is also placed while
traffic is pending once fewer than two postponements are left, so that
drift tracking gets its windows under steady traffic. The number of REFs is
unchanged. While training runs on a rank, that rank is refreshed only when
its refresh turns urgent, between training taps, and the other rank is
refreshed as usual. tRFC of the refresh mode plus tRP must stay below half
of the refresh interval (tREFI, tREFI/2 or tREFI/4), or queued requests can
wait past their age bound. With FEATURE.ZQCS set, ZQCS_INT counts from the
previous ZQCS of the rank and pauses while the rank is in self-refresh, and
the first REF after it has passed is followed by a ZQCS.

With FEATURE.PD set, a rank without traffic for REF1.PD_IDLE clocks enters
precharge power-down and leaves it when a request for it arrives or a
refresh is due. Power-down entry also waits until tRFC has passed after a
REF. Self-refresh is entered while CTRL.SR_REQ is set, or after
REF1.SR_IDLE idle clocks with FEATURE.SR_IDLE set, and left when SR_REQ
clears or, for idle entry, when a request arrives. No REF or ZQCS reaches a
rank in self-refresh. The devices leave self-refresh in 1N mode, so with
FEATURE.GEAR_DOWN set a rank takes the gear-down entry of section 7.3 after
each exit. Its MR3 is sent no earlier than tXS after the exit, and traffic
and refresh of the rank wait until tCMD_GEAR (tMOD + 4 CK) after its sync
pulse, reads until tXSDLL after it.

7.3 Mode Registers
------------------

MRn of rank ``r`` is written from its register during initialization. A
software mode-register write (MRS_CMD) is executed after initialization at
a safe point: the rank is closed by PREA, the MRS is issued, and tMOD passes
before traffic resumes. A rank in MPR, write leveling or PDA mode gets no
PREA, because none of these modes takes one.
With MRS_CMD.PDA set, the MRS is followed by the PDA burst
of section 5.2 for the devices in PDA_MASK. PDA_MASK is taken with the
MRS_CMD write, so a later write of PDA_MASK does not reach that MRS.
Firmware must enable PDA in MR3 first. STATUS.MRS_BUSY is high from the
MRS_CMD write until tMOD has passed (the PDA wait of section 7.1 for a PDA
MRS), and also while a software MRS sent again by a parity recovery
(section 8.4) waits to be sent and for that wait.

With FEATURE.GEAR_DOWN set, MR3 of every enabled rank must have A3 set, and
gear-down is entered as in JESD79-4, Gear-down Mode. The power-up MR3 is the
gear-down MRS and is sent in 1N form, with command and address held for two
CK and chip select low in the first. A sync pulse then goes to rank 0 and
to rank 1, each on an even CK and at least tSYNC_GEAR, taken as tMOD + 4 CK,
after the MR3 of the last enabled rank. The command bus carries no other
command in the two CK before and the three CK after a sync pulse
(tGEAR_setup and tGEAR_hold). Every command of a rank waits
tCMD_GEAR, taken as tMOD + 4 CK, after its sync pulse, and the rest of the sequence
runs in 2N mode. After a self-refresh exit the same MR3 and sync pulse are
sent to the rank, and a software MRS waiting for that rank is sent after
them. Both waits are derived from tMOD (TIM6), so they have no timing field
of their own. A gear-down MR3 is always sent in 1N form, also to a rank
that is in 2N mode, which happens only when a parity recovery repeats the
entry (section 8.4).

7.4 Training
------------

Training runs when initialization completes, on every rank enabled in
TRN_CTRL.RANK_EN, and again when firmware sets CTRL.TRAIN_START. While it
runs STATUS.TRAIN_BUSY is set, and no line is granted to the queues. The
steps run per rank, rank 0 first, in the order WLVL, GATE, DESKEW and VREF,
and a step disabled in TRN_CTRL.STEP_EN is skipped. Both enables are 0
after reset, so no step runs until firmware enables one.

When training starts, STATUS.TRAIN_DONE falls at once and no further line
is granted. A TRAIN_START written while training or an APPLY runs is held,
and a new run starts once the current one has ended. STATUS.TRAIN_DONE
stays clear from that write until the new run has finished. A drift
measurement that is open is stopped (section 7.5), and its rank is kept
from traffic until PROBE is back at 0 and MPR mode has been left. STATUS.TRAIN_BUSY is set once drift has released its rank, a
drift tap write under way has completed and the lines already queued have
been issued, so training can be started under traffic and never shares the
tap port with drift. Training then writes RDOFS and PROBE to 0 on every
lane of every present rank before its first step. A run with no rank or no
step enabled starts in the same way and ends after these writes. A step does
not start on a rank while a refresh sequence runs on it.

Mode-register opcodes are built from the active MR copies with only the
training bits changed. tMOD and tMRD are taken from the timing registers
and rounded up to whole clocks, and the other waits are training register
fields in clocks. Every step starts with PREA. MPR and write leveling modes
are left with the exit MRS alone, because neither mode takes a PREA. The
steps are listed in the following table.

======  =============================================  ========================
Step    Entry and exit                                 Samples per tap
======  =============================================  ========================
WLVL    MR1 with A7 set, wait tMOD and WLMRD. Exit     capture kind 0
        with the MR1 copy, wait tMOD.
GATE    MR3 with A2 set (MPR page 0, serial), wait     MPR RD, then capture
        tMOD. Exit with the MR3 copy, wait tMOD.       kind 1
DESKEW  as GATE                                        MPR RD, each DQ bit
                                                       compared
VREF    MR6 with A7 set and the copy's value, wait     ACT, WR of the write
        VREFDQE. Exit with the MR6 copy with A7 set,   pattern and RD, each
        then with A7 clear, wait VREFDQX.              lane compared
======  =============================================  ========================

MPR reads use page 0 in serial format at location 0, so the RD is placed
with bank group 0, bank 0 and column 0. Every DQ of every device carries the
same eight UIs, and the expected pattern is TRN_PATTERN.MPR with bit 7 as
UI 0. Training writes carry byte ``b mod 4`` of TRN_WPAT in every byte of
beat ``b``. Read data is compared as received, after DBI is undone. Writes
and reads of training go to the row, bank group and bank of TRN_CFG2,
column 0, which are overwritten.

The VREF step runs in two parts inside VREFDQ training mode. Write centering
first sweeps WDQ at the copy's VREFDQ value, and VREFDQ is then swept over
MR6 A5:A0 from TRN_CFG1.VREF_LO to VREF_HI with WDQ at the new centres.
Each VREFDQ point is PREA, MR6, the wait and ACT. The range bit MR6 A6 is
taken from the active copy and never changed. The final value of each
device is written through PDA: the MR3 copy with A4 set and tMOD, then for
each device MR6 with A7 set and its value, VREFDQE, MR6 with A7 clear and
VREFDQX, and last the MR3 copy with A4 clear to every device and tMOD.
Device ``d`` of a rank is byte lane ``d``.

A sweep walks the delay line from tap 0 to TRN_CFG0.LAST. At each tap the
tap is written to every lane or bit, the settle time is waited and SAMPLES
samples are taken, and the tap passes when more than half of them pass.
Every lane (every bit for DESKEW, every device for the VREFDQ sweep) keeps
its first passing run and the number of runs. A window is accepted when it
is exactly one run that holds neither tap 0 nor tap LAST and is wider than
MIN_WIDTH taps (VREF_MIN codes for VREFDQ). The result is the centre of the
run, rounded down, except for WLVL, whose result is the start of the run
(the rising CK edge).

A lane that is not accepted is swept again with the whole step, up to RETRY
more sweeps, and lanes already accepted keep their results. A lane that
still fails gets a failure code in TRN_FAIL, its tap is written back to its
stored result from before the step, and INT_STATUS.TRAIN_FAIL is raised
once for the step. A device that fails the VREF step keeps the VREFDQ value
of the MR6 copy, and its TRN_LANE VREF field keeps its stored result. A DESKEW lane fails when any of its bits fails, and its
passing bits still take their results. The failure codes are listed in the
following table. When several apply, the lowest code other than 0 is
reported.

====  =======  ================================================================
Code  Name     Cause
====  =======  ================================================================
0     OK       window accepted
1     NONE     no tap passed
2     RAGGED   two or more runs separated by gaps of at most TOGGLE taps
3     ISLANDS  two or more runs with a gap wider than TOGGLE taps
4     EDGE     one run that holds tap 0 or tap LAST
5     NARROW   one run no wider than the minimum
====  =======  ================================================================

When lanes are still not accepted after the retries of write centering,
WDQ is swept again at the VREFDQ codes VREF_LO, VREF_LO + VREF_MIN + 1 and
so on up to VREF_HI, until every lane is accepted. Each code is set as a
VREFDQ point, so every VREFDQ window wider than VREF_MIN codes holds one of
them. A code is swept again, up to RETRY more times, only while a lane not
yet accepted has code RAGGED or ISLANDS. Lanes already accepted keep their
results, and a lane accepted at none of the codes fails with the code of
its last sweep. After a refresh pause or a restart during the search, the
entry MR6 carries the search code in place of the copy's value.

Between taps, training gives way to an urgent refresh or a self-refresh
request of its rank. It leaves the step's mode with the exit sequence and
PREA, waits until the refresh has been served, enters the mode again and
continues at the same tap. When the
error unit has restored a mode register of the rank, training starts the
step again from PREA without counting a retry. A restart by the read return
recovery (section 8.5) also counts no retry, but it finds the rank still in
the mode of the step, because that recovery restores no mode register. In
the WLVL, GATE and DESKEW steps, whose modes take no PREA, the exit MRS is
then placed and tMOD waited before the PREA.

7.5 Drift Tracking
------------------

Drift tracking runs when DRIFT_CFG.EN and FEATURE.DRIFT are set and
training has finished. Every DRIFT_CFG.INTERVAL times 16 clocks it starts a
round on each present rank. The wait counts from the clock in which drift is
enabled and is compared with the current INTERVAL, so a new INTERVAL applies
to the wait under way. A round takes MEAS
measurements and then updates every lane. A measurement waits until the
rank is awake with no self-refresh or power-down entry wanted, no owed REF
that the refresh unit would place at once, and at least two REFs of
postponement left. A measurement that has held the rank for two refresh
intervals (tREFI, tREFI/2 or tREFI/4 by FEATURE.FGR) is stopped like one
hit by an urgent refresh, so the longest measurement must fit in two
intervals. It places PREA and the MPR entry (MR3 copy with A2 set), waits
tMOD, and walks the PROBE offset of every lane from -RANGE to +RANGE. At each offset
DRIFT_CFG1.SETTLE clocks are waited from the PROBE handshake, then
DRIFT_CFG1.SAMPLES MPR reads are placed, and the offset passes on a lane
when more than half of them match DRIFT_CFG1.MPR. PROBE is then written
back to 0, TRN_WAIT1.SETTLE clocks are waited from its handshake so that
the PHY has applied it (section 4.4), MPR mode is left with the MR3 copy,
and tMOD is waited. Every PROBE write back to 0 below is followed by the
same settle wait before the MPR exit. While a
measurement runs, refresh of that rank, power-down entry and self-refresh
entry wait, and refresh runs between measurements. An urgent refresh stops
the measurement as described below and is placed once drift has released
the rank.

The measurement of a lane is the centre of its longest run of passing
offsets, rounded down. It is invalid when no offset passed or when the run
holds -RANGE or +RANGE. After MEAS measurements the median of each lane is
taken. A median above 0 moves RDOFS up by one tap and a median below 0
moves it down by one tap, and a lane with an invalid measurement is left
alone. No update moves RDOFS by more than one tap.

An urgent refresh, the end of the two intervals, a self-refresh request, a
new training run or a mode restore by the error unit stops the measurement at the next point where no
read is open. Drift then waits for its outstanding MPR reads and discards
the partial measurement without moving a tap. After a refresh or
self-refresh request, PROBE is written to 0, MPR mode is left and the
measurement is taken again in the next window, which opens once the owed
REFs of an idle rank have been placed. A measurement stopped at the end of
the two intervals takes its rank again only after the refresh unit has
closed the window once, so that the REFs owed by then are placed first.
Before training, PROBE is written to 0 and MPR mode is left in the same
way before the rank is released, and the reads queued on the rank are
issued after the release at the normal sample point. Drift then waits
until training has finished. After a mode restore or a read fault, PROBE is
written to 0, MPR mode is left and the measurement starts again from PREA
with the rank still held. The exit is needed after a read fault, which
leaves MPR mode on, and after a mode restore it repeats the restored MR3.

Once STATUS.TRAIN_DONE has fallen, drift starts a tap write only to write
PROBE back to 0 on the rank it still holds, and training takes the tap port
only after drift has released that rank. A tap write offered in the clock
in which STATUS.TRAIN_DONE falls was chosen a clock earlier and completes
as usual. An RDOFS update that has not started when training starts is
dropped, and one already offered completes on the PHY before training
writes RDOFS to 0. Every RDOFS field of DRIFT_LANE reads 0 from the fall
of STATUS.TRAIN_DONE, also when that update completes after the fall.

From the MPR entry until the wait after the MPR exit has passed, drift
holds the scheduler off the rank, so no column command, activate or
precharge of the queues reaches it. This covers the time after a mode
restore, when the rank is out of MPR mode but PROBE still holds the offset
of the stopped measurement. The wait after the exit is tMOD, but at least
16 clocks. An alert recovery restores MR3 ahead of its first PREA when its
parity window holds an MPR exit (section 8.4), and that MRS needs every
bank of the rank closed, so no row may be opened before the exit has left
the longest parity window of 15 clocks. Requests to the rank wait while
drift measures on it, up to two refresh intervals per measurement, and with
DRIFT_CFG.INTERVAL times 16 shorter than a round the rounds follow back to
back. The hold applies to the scheduler only. The error unit's commands never wait for it, while drift waits under
the freeze and the read hold (section 6.6), so a recovery always finishes
and the measurement continues after it.

8 Data Integrity
================

8.1 ECC
-------

With ECC built in and FEATURE.ECC set, every 64-bit beat carries an 8-bit
SECDED check byte on lane 8. A single-bit error in a beat is corrected,
counted in ECC_COUNT, logged in ECC_LOG and ECC_ADDR and in the log of
its source, and raises INT_STATUS.ECC_CE as section 9.8 describes. A
double-bit error makes the line uncorrectable. Its R beats return SLVERR,
it is counted and logged, and INT_STATUS.ECC_UE is raised. A partial write
over an uncorrectable line stores the merged line with a check pattern that
stays uncorrectable. Each line is counted once: as uncorrectable when any
beat is, else as correctable when any beat was corrected.

8.2 DBI
-------

With DBI built in, FEATURE.WDBI inverts every written byte that has more
than four zeros on a beat and drives its DBI_n low, and FEATURE.RDBI undoes
the same rule on read data using ``m_dfi_rddata_dbi_n``. This follows the
data bus inversion section of the DDR4 reference document: a byte of
0000 0010 is sent as 1111 1101 with DBI_n low. Write DBI is not applied
while FEATURE.DM is set, because DM_n and write DBI share the pin.

8.3 Write CRC
-------------

With write CRC built in and FEATURE.WCRC set, every write burst is sent as
BL10. FEATURE.WCRC must match the write CRC bit of MR2 (A12). Beats 0 to 7
carry the line after ECC encoding and write DBI, as in BL8. Each of the
nine devices gets its own CRC-8 in beat 8, and beat 9 is all ones. The
checksum follows JESD79-4, write CRC section.

The code word of one device has 72 bits. Bit ``8k + b`` is DQk of beat
``b``, and bit ``64 + b`` is the DM_n/DBI_n pin of beat ``b``. While write
DBI and DM are both off, the pin bits enter the checksum as ones. The
polynomial is x^8 + x^2 + x + 1 with an all-zero start, and code word bit 71
is the first serial bit. Because the CRC is computed after DBI, it covers the
pins as driven. The tail of each device is laid out as follows.

======  ===================  ==================
Beat    DQ0 to DQ7           DM_n/DBI_n
======  ===================  ==================
8       CRC bit 0 to 7       1
9       1                    1
======  ===================  ==================

8.4 Alert Handling and Replay
-----------------------------

``m_dfi_alert_n`` carries one sample per phase. It passes a two-stage
synchronizer and a glitch filter that counts consecutive low samples in CK.
A low pulse shorter than ERR_FILTER.GLITCH CK is discarded and counted as a
glitch, at most one per controller clock, so two glitches that end in one
clock count once. A setting below 4 acts as 4, because a shorter filter would let one
clock hold the end of one pulse and the start of the next. Every filtered
pulse raises INT_STATUS.ALERT and is counted in ALERT_COUNT, in every
build.

The first filtered low sample is the one that completes GLITCH low samples.
Placement is frozen (section 6.6) exactly three clocks after the clock whose
samples contain it, and that clock is the alert time T0. When the pulse
ends, its width in CK classifies it as the table below shows.

============================  =================================================
Width                         Class
============================  =================================================
up to ERR_FILTER.CRC_PW       write CRC error
above ERR_FILTER.CRC_PW       CA parity error
above ERR_PARITY.STUCK        stuck, INT_STATUS.ALERT_STUCK raised while the
                              pulse is still low
============================  =================================================

A stuck alert holds the freeze while ALERT_n stays low. When the device
lets ALERT_n return high, the parity recovery runs as for any parity error,
following JESD79-4, section Command/Address Parity. A device that keeps
ALERT_n low holds every request of the channel until software abandons the
recovery (section 8.6). Write CRC replay needs WCRC_EN and
FEATURE.WCRC, and parity replay needs CAPAR_EN and FEATURE.CAPAR. With both,
the width decides. With one of them, every pulse is of that class, and with
neither (the minimal build) no replay starts and placement is not frozen.

Both windows are counted back from T0 in controller clocks, and a command
belongs to a window by the clock in which it was placed. The parity window
starts at T0 - ERR_WINDOW.PAR_WIN and the CRC window at
T0 - ERR_WINDOW.CRC_WIN, and both reach up to and include T0, so a command
placed in T0 belongs to both. The parity window
must cover the path from a failing command to T0: up to 7 CK to the DFI,
the PHY command delay, tPAR_ALERT_ON (at most PL + 6 ns), the PHY alert
delay and GLITCH - 1 CK, followed by three clocks. The CRC window covers the
same path for write data, with the write latency, the five-CK burst and
tCRC_ALERT (at most 13 ns) in place of tPAR_ALERT_ON. The reset values
below fit DDR4-3200 at PL 6 with a PHY whose command and alert delays are
2 CK each.

======  =================================  ============  =====
Window  Main terms                         Total path    Reset
======  =================================  ============  =====
parity  tPAR_ALERT_ON of 16 CK             11 clocks     11
CRC     CWL + PL of 22 CK, tCRC_ALERT of   19 clocks     21
        21 CK
======  =================================  ============  =====

Every read issued in the parity window is discarded at T0, in the clock in
which placement is frozen, whatever the class of the pulse. The data path
releases a completed line once the parity window has passed since its
issue, so the oldest read of the window is released in that same clock,
and a later discard would let a read that a failing device answered with
garbage reach its master. The class is only known when the pulse ends,
which is why the discard does not wait for it.

A CRC error is replayed without a DRAM command. When the pulse has ended
and no read is outstanding, every write of the CRC window and every read of
the parity window are rolled back, the freeze drops in the next clock, and
INT_STATUS.CRC_REPLAY is raised. The wait for outstanding reads lets the
words of the discarded reads drain before their entries are issued again,
so a CRC replay holds traffic for up to the read return time beyond the
pulse. A CRC pulse is recovered with the parity steps below when the
parity window holds a command of training or drift, because only those
steps restore a mode that training or drift set before their step or
measurement starts again. Such a recovery raises INT_STATUS.PAR_REPLAY in
place of CRC_REPLAY.

A parity error is recovered with the steps below, in order. Every wait is
counted from the placement of the command in its worst phase.

1. The freeze holds until ALERT_n is high and ERR_PARITY.PAR_PW CK have
   passed since the first filtered low sample.
2. For each rank taking part, in rank order, the wake sequence, the
   gear-down entry and the mode-register restore where the table below asks
   for them, PREA, tRP, MR5 with the rank's active opcode and A4 (parity
   error status) clear, tMOD, and a REF for a woken rank.
3. The controller waits until no read is outstanding. The reads of the
   parity window were discarded at T0.
4. PREA on each rank taking part, in rank order.
5. A software MRS of the parity window is sent again, after tRP, unless it
   is a PDA write or sets a mode bit (MR3 A2 or A4, MR1 A7, MR6 A7).
   Software modes that step 2 ended and a software PDA write of the window
   are handed back to software's own MRS path, as the table below states.
6. Every write of the CRC or the parity window and every read of the parity
   window are rolled back. INT_STATUS.PAR_REPLAY is raised, and the freeze
   drops in the next clock.

A rank whose only mode to restore is VREFDQ training gets PREA and tRP
before its MR6 restore, and a second PREA and tRP after the restore's wait,
before its MR5 write. That mode takes activates, so the rank can hold open
rows, and an MRS needs every bank of the rank closed. A rank in MPR or
write leveling mode is restored before its first PREA as the table below
states, because neither mode takes a PREA, and its MR6 restore, if any,
goes out with the others. A rank woken with CKE high gets its PDE only
once every restore has been waited for, because JESD79-4 allows no
power-down entry in MPR or write leveling mode (sections Multipurpose
Register, Write Leveling and Power-Down Modes). VREFDQ training is ended
before the PDE as well.

A restore before the first PREA needs every bank of the rank closed on
every device. A device that finds a CA parity error ignores the failing
command and every later one until its pulse ends, and then closes its
banks (JESD79-4, section Command/Address Parity). When the failing command
is an MRS that leaves MPR, write leveling or PDA mode, that device is still
in the mode, where it takes an MRS (and RD in MPR mode) but no PREA. The
other devices of the rank, and every device when the failing command went
to another rank or came later, executed the exit and the commands after
it. The recovery cannot tell these cases apart, so no device may hold a row
open at that point. With FEATURE.CAPAR set, no ACT is placed to a rank for
ERR_WINDOW.PAR_WIN + 5 clocks after an MRS of another source that changes
MPR, PDA or write leveling mode. The five clocks cover the slot register,
the age step of the command history and the scheduler's registered
candidates. A mode change in the parity window then leaves every bank of
the rank closed, the restore is legal on a device in either mode, and the
PREA after it reaches devices that are all back in normal mode.

With FEATURE.GEAR_DOWN set, a device that drops the gear-down MR3 of
section 7.3 stays in 1N mode, while the other devices of its rank take
nothing but the sync pulse until it arrives. The
recovery therefore sends no command to a rank whose gear-down entry is
unfinished until it has completed the entry itself, as the table below
states. A sync pulse that is due goes first, at least tSYNC_GEAR after the
MR3 before it. The MR3 is then sent again in 1N form with the rank's active
opcode, and a second sync pulse follows at least tSYNC_GEAR after it. Both
sync pulses keep the tGEAR_setup and tGEAR_hold spacing, and the rest of
the rank's recovery waits tCMD_GEAR after the last one. A device that took
the first sync pulse is in 2N mode when the repeated MR3 arrives. The MR3
starts on an even CK like every command in gear-down, so chip select is low
on the CK at which that device samples it. The initialization unit drops an
entry that the recovery has completed, and the gear-down MR3 is not sent
again in step 5 as a software MRS.

The last restore of a rank waits tMOD before its PREA. An MR3 restore
through PDA takes effect only after its burst, so any next command waits
the PDA wait of section 7.1. An MR6 restore can end VREFDQ training on a device,
so the PREA after it waits tVREFDQX, taken as 240 CK (150 ns at tCK
0.625 ns, JESD79-4, section VREFDQ Calibration).

A rank takes part when it is in use (FEATURE.TWO_RANKS for rank 1) and
either awake or with a power command in the parity window. Every command of
the recovery meets the timings of section 7.1. The rank states and
commands of the parity window are handled as the following table lists.

======================================  ======================================
Case                                    Action
======================================  ======================================
Rank in self-refresh or power-down      Left out of the recovery.
with no power command in the window
SRE, SRX, PDE or PDX of the rank in     Woken. With CKE high: PDE, tCKESR,
the window                              PDX, after the mode restores below
                                        and their waits. With CKE low: SRX if
                                        the last SRE was not followed by SRX,
                                        else PDX, before the restores. Then
                                        max(tXS, tXSDLL), and a REF after the
                                        MR5 write. Self-refresh is then
                                        decided again.
MPR or PDA mode in force, or an MRS     MR3 restored from the active copy,
that changed either in the window       then tMOD, before the first PREA.
                                        In PDA mode, or after an MRS that
                                        changed PDA mode in the window, the
                                        restore is a PDA write to every
                                        device.
Write leveling in force or changed in   MR1 restored likewise.
the window
VREFDQ training in force or changed in  MR6 restored likewise.
the window
REF in the window                       One more REF owed to the rank.
ZQCS in the window                      A ZQCS owed after the next REF.
Power-up MRS or ZQCL in the window      Initialization goes back to the MRS
during initialization                   step of the earliest mode register
                                        in the window (MR0 for a ZQCL
                                        alone). STATUS.INIT_DONE does not
                                        rise before the recovery has ended.
Software MRS in the window              Sent again in step 5, except a PDA
                                        write or one that sets a mode bit.
Software mode in force or entered in    Entered again after the rollback as
the window, restored in step 2          a software MRS (section 7.3) with
                                        the last opcode that software wrote
                                        to that register without PDA, so
                                        that software stays the owner of the
                                        mode.
Software PDA write in the window        Sent again after the rollback as a
                                        software MRS with its PDA_MASK,
                                        after PDA mode is entered again. A
                                        PDA write that leaves PDA mode
                                        follows the MR3 entry with the last
                                        MR3 opcode that software wrote
                                        without PDA.
Command of training or drift in the     The step or measurement of the rank
window, or a restored mode they own     starts again. In the per-device
                                        VREFDQ writes of training, every
                                        device is written again.
Gear-down MR3 sent, sync pulse not yet  Sync pulse, then the gear-down MR3
sent                                    in 1N form and a second sync pulse,
                                        before any other command of the rank.
Self-refresh exit with no gear-down     Gear-down MR3 in 1N form and sync
MR3 since, the recovery's own SRX       pulse, after the exit wait and before
included, or a gear-down MR3 in the     any other command of the rank.
window
======================================  ======================================

The owner of a mode is the source of the MRS that left normal mode. A new
alert during a recovery restarts it at step 1 once the command in flight has
been placed. The windows keep the first T0, which covers both alerts, and a
parity class is kept, so one rollback ends the series. A replay whose alert
starts within CRC_WIN clocks of the previous rollback is consecutive to it.
ERR_STATUS.REPLAY_RUN counts consecutive replays, and
INT_STATUS.REPLAY_LIMIT is raised once when the count reaches
ERR_LIMIT.REPLAY. The controller goes on replaying after the limit, and
only software abandons the series (section 8.6).

At the alert the history log (HIST_LOG0 to HIST_LOG2) is loaded with
the oldest command of the parity window. A new alert during a recovery
loads it again, counted back from its own T0, while the recovery keeps the
windows of the first. The history holds the last 64
placed commands of every source with their CK time (``4n + p``), and an
entry expires 2048 clocks after it was written. That is one command per
phase in each of the 15 clocks of the longest parity window and in the
alert clock. ERR_WINDOW.PAR_WIN must therefore be 15 or less. A larger
value is stored, but the log can then name a command of the alert clock
instead of the oldest of the window. Because the window is sized for the
longest tPAR_ALERT_ON, the failing command is no older than the logged one.

During a replay a master loses no request and sees no response out of
order. Requests still enter the queues, and R and B are delayed by the
freeze and by the commands issued again. Every write of the CRC or the
parity window is written again in its original order, and every read of
the parity window reads the DRAM again after those writes. A parity replay holds traffic for
about PAR_PW / 4 clocks plus about 25 clocks per rank, 60 clocks more for
a rank whose MR6 is restored, about 16 clocks more for each gear-down
entry it sends, and a CRC replay for a few clocks beyond the pulse.

8.5 Read Return Recovery
------------------------

A read fault (section 5.3) stops column reads at once (the read hold of
section 6.6), and training and drift wait. Stray words are then dropped
without a further report for ERR_QUIET.QUIET clocks, and every further
fault starts that time again. Once the quiet time has passed and no read is
outstanding, every undelivered read is rolled back, the read named by the
fault with one failure counted (section 6.8), and column reads resume in
the next clock. QUIET must be at
least the PHY's longest read latency in clocks. A training or drift read
placed within QUIET clocks before the fault restarts the step or
measurement of its rank.

ERR_STATUS.FAULT_RUN counts consecutive recoveries, and INT_STATUS.RD_FATAL
is raised once when the count reaches ERR_LIMIT.RD_FATAL. The run ends when
a read placed after a recovery has been followed by QUIET clocks with no
fault. An alert recovery and a read recovery can run at the same time, and
each keeps its own hold until its own rollback. If both roll back in one
clock, the alert rollback goes first and the read rollback follows in the
next clock.

A read that reaches its retry limit ends with SLVERR, so a rank whose reads
keep failing does not hold the channel, while its writes go on. The software
steps of section 8.6 take the failing device back through a DRAM reset.

8.6 Halt and Re-initialization
------------------------------

Software ends a recovery that cannot complete by halting the channel. A
write of 1 to CTRL.ABANDON after initialization halts it, and a write of 1
to CTRL.INIT_START after initialization halts it and then initializes the
devices again. STATUS.HALTED is set from the write until the initialization
restarts. Placement from the queues is frozen from the second clock after
the APB access phase of the write, so a command can still be placed in the
clock after it. Once no read is
outstanding on the data bus and the alert recovery has no command waiting
to be placed, the alert recovery is ended without a rollback, the queues
are flushed as the table below gives, and no command of any source reaches
the devices until the restart. Refresh stops as well, so the memory content
is lost. A read whose DRAM read was placed before the freeze ends as
usual, no read is placed after it, and every other read that is
not forwarded ends with SLVERR as the table below gives. A read recovery that runs at the halt completes after the
restart.

A training step or a drift measurement that runs at the halt ends once the
halt has taken over. Its waiting command is withdrawn, a tap write under
way completes, and no MPR exit, mode exit or other command of the step or
measurement is placed, because the restart resets the devices. The tap
port reaches the PHY only, so training then writes the taps of the step
back to their stored results from before the step, and drift writes PROBE
back to 0 on every lane of its rank. In the VREF step the WDQ results of
write centering are stored when write centering ends, before the VREFDQ
sweep, so a halt after that point writes those results back. The ended step raises no
INT_STATUS.TRAIN_FAIL and changes no TRN_FAIL code, and the ended
measurement moves no RDOFS tap. An ended training run clears
STATUS.TRAIN_BUSY and leaves STATUS.TRAIN_DONE clear, and both units stay
idle until the restart. After CTRL.ABANDON, lines that the run held at the
grant are granted while the channel is halted and end as the table below
gives. INIT_START closes the grants first, so such a line waits at the
arbiter and is served after the restart, as stated below the table.
CTRL.TRAIN_START is ignored while the channel is halted. After the restart
boot training runs from its first step, and drift starts once training has
finished.

=================================  ==========================================
Request                            End
=================================  ==========================================
Other read not yet delivered       SLVERR on every beat, without a DRAM read
Read waiting for a forward         Forwarded from the write buffer, OKAY
Write or scrub in the write        Dropped, its B was sent when it was
queue, written or not              queued
Partial write whose merge read     The merge ends as uncorrectable, and the
is outstanding                     write is then dropped
Line granted while halted          As above, so a read ends with SLVERR
Burst taken on AR or AW while      SLVERR without a line request, as an
halted                             illegal burst (section 6.1)
=================================  ==========================================

Every request that a master has open therefore ends while the channel is
halted, and no read returns DRAM data from the halt to the restart. A write
whose B was OKAY before or during the halt may be lost. After the
re-initialization a line that has not been written again holds undefined
data, which a read may return with OKAY, so software writes every line
before it is read. Alert pulses are filtered, counted and raise their
interrupts while the channel is halted, and they start no recovery.
ERR_STATUS.REPLAY_RUN starts again from 0 at the halt.

A line that still waits at the arbiter when INIT_START closes the grants
is not part of the halt. It is granted after the restart and served as a
new request, so a read of it returns the undefined data above.

INIT_START closes the grants and waits until both queues are empty and
training and drift are idle, which includes the write-back of an ended step
or measurement and an apply under way. It then restarts initialization from
the PHY step of section 5.5 with RESET_n low for INIT0.RESET_LOW clocks. No
tap write reaches the PHY while it initializes again, and STATUS.TRAIN_BUSY
is clear once STATUS.HALTED has fallen. STATUS.INIT_DONE is clear from the
restart and INT_STATUS.INIT_DONE is raised again at its end. A refresh,
power-down or self-refresh sequence left waiting by the halt is dropped at
the restart, and refresh counts its postponed REFs again from zero once
initialization has completed. Boot training then runs as after the first
initialization, and lines are granted again once STATUS.TRAIN_DONE is set.
The shadow copies are applied as the initialization restarts. A software MRS
still pending is sent once the devices are ready, and the mode re-entries of
an ended recovery are dropped, because the DRAM reset ends every mode.
CTRL.ABANDON and a restart request are ignored before initialization has
completed and while it runs again.

The recovery steps for software are listed below. They apply to
INT_STATUS.REPLAY_LIMIT, to INT_STATUS.ALERT_STUCK while ERR_STATUS bit 2
stays set, and to INT_STATUS.RD_FATAL.

1. Stop the masters from issuing new requests, and read HIST_LOG0 to
   HIST_LOG2, RD_LOG and the counters of section 9.10 for the report.
2. Write 1 to CTRL.ABANDON and poll STATUS.HALTED until it is set. Every
   request that a master has open ends.
3. Write 1 to CTRL.INIT_START and poll STATUS.INIT_DONE and then
   STATUS.TRAIN_DONE.
4. Clear the interrupts, write the memory content again, and let the
   masters resume.

Step 2 can be left out for RD_FATAL, because no request is held then, and
INIT_START halts the channel itself.


9 Registers
===========

9.1 Register Map
----------------

The registers are 32 bits wide at the byte offsets below. Every register
not marked RO, WO or W1C is read-write. Reserved bits read 0 and ignore
writes, and a write to an RO register is ignored. An access to an offset
that is not listed is answered with PSLVERR and reads 0, and a write
answered with PSLVERR changes nothing. PSTRB selects the bytes written in
the registers from 0x000 to 0x1FF. The windows from 0x200 to 0x7FF ignore
PSTRB and take whole words.

===============  ================  ======  ===================================
Register         Offset            Access  Reset
===============  ================  ======  ===================================
ID               0x000             RO      0x5CD40001
BUILD            0x004             RO      build parameters
CTRL             0x008             RW      0
FEATURE          0x00C             RW      ECC (if built), REF, ZQCS set
STATUS           0x010             RO      0x00000200 (IDLE set)
INT_STATUS       0x014             W1C     0
INT_ENABLE       0x018             RW      0
MRS_CMD          0x01C             RW      0
PDA_MASK         0x020             RW      0
ECC_COUNT        0x024             RO      0
RD_ERR_CNT       0x028             RO      0
ECC_LOG          0x02C             RO      0
ECC_ADDR         0x030             RO      0
TIM0-TIM12       0x040             RW      DDR4-3200 values, section 9.3
DFI0-DFI3        0x080             RW      section 9.4
ODT0-ODT1        0x090             RW      section 9.4
INIT0-INIT1      0x0A0             RW      section 9.4
ARB0-ARB1        0x0C0             RW      section 9.5
SCH0-SCH1        0x0D0             RW      section 9.5
REF0-REF2        0x0E0             RW      section 9.5
MRn_R0           0x100+4n          RW      0 (n = 0 to 6)
MRn_R1           0x120+4n          RW      0 (n = 0 to 6)
MAP0-MAP9        0x140             RW      section 9.6
error unit       0x200-0x2FF       window  section 9.10
ECC logs         0x300-0x37F       window  section 9.8
scrubber         0x380-0x3FF       window  section 9.9
training, drift  0x400-0x7FF       window  section 9.11
active copies    0x800+offset      RO      section 9.7
===============  ================  ======  ===================================

FEATURE and every register from TIM0 to MAP9 is a shadow register. A write
changes only the shadow copy, and a read returns the shadow copy. The
controller works from the active copy, which an apply loads from the shadow
copy (section 9.7). The active copy of a shadow register is read at the
register's offset plus 0x800 (TIM0 at 0x840, FEATURE at 0x80C). These
copies are read-only, so a write to one is ignored without PSLVERR, and
every other offset from 0x800 is unmapped.

An access to an offset in a window that its unit does not decode is
answered with PSLVERR. In the build without ECC the ECC log and scrubber
windows decode nothing, so every access from 0x300 to 0x3FF is answered
with PSLVERR. In the build without drift the drift registers from 0x700
decode nothing and are answered with PSLVERR.

9.2 Control and Status Fields
-----------------------------

The control and status fields are listed below.

=============  =======  ==================================================
Register       Bits     Field
=============  =======  ==================================================
BUILD          0 to 4   ECC_EN, WCRC_EN, CAPAR_EN, DBI_EN, DRIFT_EN
BUILD          11:8     RANKS
BUILD          15:12    BANKS_PER_GROUP
CTRL           0        INIT_START, write 1 to start, reads 0
CTRL           1        SR_REQ, self-refresh request
CTRL           2        APPLY, write 1 to apply, reads APPLY_BUSY
CTRL           3        TRAIN_START, write 1 to start training, reads 0
CTRL           4        ABANDON, write 1 to halt the channel, reads 0
FEATURE        0        ECC
FEATURE        1        WCRC, write CRC (writable when WCRC_EN is 1)
FEATURE        2        CAPAR
FEATURE        3        RDBI
FEATURE        4        WDBI
FEATURE        5        DM, data mask on DM_n, which a partial write
                        line needs while ECC is off (section 3)
FEATURE        6        DRIFT (writable when DRIFT_EN is 1)
FEATURE        7        GEAR_DOWN
FEATURE        9:8      FGR: 0 1x, 1 2x, 2 4x
FEATURE        10       TWO_RANKS
FEATURE        11       MIRROR, rank-1 address mirroring
FEATURE        12       REF
FEATURE        13       ZQCS
FEATURE        14       PD, idle power-down
FEATURE        15       SR_IDLE, idle self-refresh
STATUS         0        INIT_DONE
STATUS         1        INIT_BUSY
STATUS         3:2      rank in self-refresh (bit 2 rank 0)
STATUS         5:4      rank in power-down
STATUS         8        MRS_BUSY
STATUS         9        IDLE, both queues empty
STATUS         10       APPLY_BUSY, an apply waits for its safe point
STATUS         11       TRAIN_BUSY, training is running
STATUS         12       TRAIN_DONE, boot training finished
STATUS         13       ERR_BUSY, an error recovery is running
STATUS         14       HALTED, the channel is halted (section 8.6)
MRS_CMD        17:0     OPCODE
MRS_CMD        20:18    INDEX, mode register number
MRS_CMD        24       RANK
MRS_CMD        28       PDA
MRS_CMD        31       GO, write 1 to issue, reads MRS_BUSY
PDA_MASK       8:0      devices addressed by a PDA write
ECC_COUNT      15:0     correctable lines, saturating
ECC_COUNT      31:16    uncorrectable lines, saturating
RD_ERR_CNT     31:0     read faults, saturating
ECC_LOG        7:0      syndrome of the first failing beat
ECC_LOG        10:8     beat
ECC_LOG        11       uncorrectable
ECC_LOG        13:12    line address bits 33:32
ECC_ADDR       31:0     line address bits 31:0
=============  =======  ==================================================

A CTRL write can set several bits at once. INIT_START also applies the
shadow copies (section 9.7), so firmware that programs the registers and
then starts initialization needs no separate apply. After initialization,
INIT_START halts the channel and initializes it again (section 8.6). ECC_COUNT, ECC_LOG and
ECC_ADDR count and log the events of all three ECC sources together, and
the logs of section 9.8 hold the detail per source.

INT_STATUS holds one bit per interrupt source, listed in the following
table. A bit is set by its event and cleared by writing 1 to it, and an
event in the clock of the clear leaves the bit set. INT_ENABLE has the same
bits, and ``irq`` is high, one clock after the status changes, while any
enabled status bit is set.

=====  ============  ====================================================
Bit    Name          Event
=====  ============  ====================================================
0      ECC_CE        a correctable error left its source's correctable
                     count above ECC_CE_THRESH (section 9.8)
1      ECC_UE        an uncorrectable error from any source
2      RD_TIMING     a read fault (section 5.3)
3      INIT_DONE     initialization finished
4      MRS_DONE      a software MRS finished
5      PAR_REPLAY    a CA parity replay
6      CRC_REPLAY    a write CRC replay
7      REPLAY_LIMIT  consecutive replays reached ERR_LIMIT.REPLAY
8      ALERT_STUCK   ALERT_n stayed low past ERR_PARITY.STUCK
9      RD_FATAL      consecutive read recoveries reached ERR_LIMIT.RD_FATAL
10     TRAIN_FAIL    a training step failed on a lane
11     APPLY_DONE    an apply loaded the active copies
12     ALERT         a filtered ALERT_n pulse
=====  ============  ====================================================

9.3 DRAM Timing
---------------

The timing fields below are counted in CK. Their reset values are those of
an 8 Gb x8 DDR4-3200 device at CL 22, CWL 16 and PL 6.

========  =======  =============  =====
Register  Bits     Field          Reset
========  =======  =============  =====
TIM0      7:0      tRCD           22
TIM0      15:8     tRP            22
TIM0      23:16    tRAS           52
TIM0      31:24    tRC            74
TIM1      7:0      tRTP           12
TIM1      15:8     tWR            24
TIM1      23:16    tCCD_S         4
TIM1      31:24    tCCD_L         8
TIM2      7:0      tRRD_S         4
TIM2      15:8     tRRD_L         8
TIM2      23:16    tWTR_S         4
TIM2      31:24    tWTR_L         12
TIM3      7:0      tFAW           34
TIM3      15:8     RL             28
TIM3      23:16    WL             22
TIM3      31:24    PL             6
TIM4      15:0     tRFC1          560
TIM4      31:16    tRFC2          416
TIM5      15:0     tRFC4          256
TIM5      31:16    tREFI          12480
TIM6      7:0      tXP            10
TIM6      15:8     tCKE           8
TIM6      23:16    tCKESR         9
TIM6      31:24    tMOD           24
TIM7      15:0     tXS            576
TIM7      31:16    tXSDLL         1024
TIM8      15:0     tZQinit        1024
TIM8      31:16    tZQCS          128
TIM9      15:0     tDLLK          1024
TIM9      31:16    tXPR           576
TIM10     7:0      tMRD           8
TIM10     15:8     RTW            12
TIM10     23:16    R2R_RANK       6
TIM10     31:24    W2W_RANK       6
TIM11     7:0      W2R_RANK       4
TIM12     7:0      tWR_CRC_DM     30
TIM12     15:8     tWTR_S_CRC_DM  10
TIM12     23:16    tWTR_L_CRC_DM  18
========  =======  =============  =====

RL and WL include the parity latency PL. RTW is the minimum gap from a read
command to a write command. R2R_RANK, W2W_RANK and W2R_RANK are the minimum
gaps between column commands to different ranks, and RTW also applies
across ranks. TIM12 (0x070) holds the write recovery and write-to-read
times that apply while write CRC and DM are both on (section 7.1).

9.4 DFI, ODT and Initialization
-------------------------------

The DFI, ODT and initialization fields are listed below. DFI latencies are in
CK, and the other values are in controller clocks.

========  =======  ============  ======
Register  Bits     Field         Reset
========  =======  ============  ======
DFI0      7:0      TPHY_WRLAT    20
DFI0      15:8     TPHY_WRDATA   2
DFI0      23:16    TRDDATA_EN    20
DFI1      7:0      RDLAT_R0      32
DFI1      15:8     RDLAT_R1      32
DFI1      23:16    RD_TOL        0
DFI2      15:0     CUPD_INT      0
DFI2      23:16    CUPD_MIN      4
DFI2      31:24    CUPD_MAX      16
DFI3      7:0      PUPD_RESP     64
ODT0      1:0      WR_MAP_R0     1
ODT0      3:2      WR_MAP_R1     2
ODT0      5:4      RD_MAP_R0     0
ODT0      7:6      RD_MAP_R1     0
ODT0      15:8     WR_DELAY      0
ODT0      23:16    WR_LEN        6
ODT1      7:0      RD_DELAY      0
ODT1      15:8     RD_LEN        0
INIT0     19:0     RESET_LOW     80000
INIT1     19:0     CKE_LOW       200000
========  =======  ============  ======

9.5 Arbiter, Scheduler and Refresh
----------------------------------

These fields are in controller clocks unless noted.

========  =======  ============  =========
Register  Bits     Field         Reset
========  =======  ============  =========
ARB0      8p+7:8p  WEIGHT of     4
                   port p
ARB1      3:0      URGENT_QOS    15
SCH0      7:0      WR_HI, lines  32
SCH0      15:8     WR_LO, lines  8
SCH0      31:16    AGE_CAP       256
SCH1      15:0     PAGE_TO       64
SCH1      23:16    FWD_WAIT      8
SCH1      31:24    RETAIN        0
REF0      25:0     ZQCS_INT      51200000
REF1      15:0     PD_IDLE       256
REF1      31:16    SR_IDLE       65535
REF2      3:0      POSTPONE      8
REF2      7:4      PULLIN        8
========  =======  ============  =========

A weight is the number of consecutive grants a port may take while others
wait. FWD_WAIT is the number of clocks a forward waits for the write buffer
before one write column command is held back for it. A write stays in the
write queue for at least RETAIN clocks after its column command, and also
for the larger of the parity and CRC windows (section 6.5). RETAIN must be
zero while write CRC and CA parity are off.

9.6 Address Map
---------------

The address map selects every DRAM address bit from one bit of the line
address, which is the AXI address divided by 64. MAP0 to MAP7 hold 32
six-bit fields, field ``k`` in bits ``8(k mod 4)+5 : 8(k mod 4)`` of
register ``k/4``. Fields 0 to 29 are, in order, the rank bit, BG0, BG1, BA0,
BA1, column bits 3 to 9 (the line column C0 to C6) and row bits R0 to R17.
A position of 34 or more gives a constant 0. With MAP8 bit 31 set, the bank
address is folded with the row: BA0 is XORed with the parity of the row
bits selected by MAP8[17:0], and BA1 with those selected by MAP9[17:0].

The reset map places BG0 and BG1 on line bits 0 and 1, C0 to C6 on bits 2
to 8, BA0 and BA1 on bits 9 and 10, R0 to R15 on bits 11 to 26, the rank on
bit 27, and R16 and R17 at constant 0. The fold is on with masks 0x15555
and 0x2AAAA. Consecutive lines therefore rotate over the bank groups, and
streams whose base addresses differ by a power of two land in different
banks.

9.7 Shadow Registers and Apply
------------------------------

Writing 1 to CTRL.APPLY requests an apply, and STATUS.APPLY_BUSY is set
from the request until the active copies are loaded. Every active copy is
then loaded from its shadow copy in one clock, STATUS.APPLY_BUSY clears and
INT_STATUS.APPLY_DONE is set, also for the apply made by INIT_START.

Before initialization and boot training have both finished, an apply loads
the active copies in the clock after the write. After that, an apply waits
for a safe point. The controller stops granting new lines to the queues
(AXI requests are still accepted and wait in the ports, and the scrubber
waits), and the apply completes at the end of the first run of 4
consecutive clocks in which all of the following hold:

* both queues are empty,
* no burst is outstanding on the data bus and no read is outstanding in the
  data path,
* no maintenance source (error recovery, initialization, refresh, training,
  drift) holds a request, and no software MRS or initialization is running,
* no error recovery, training step or drift measurement is running,
* the scheduler offers no column, activate or precharge command, which
  includes the precharge that closes an idle page after its timeout,
* no DRAM timing minimum started by an earlier command is still running.

The load restarts every minimum that it raises with the new value, as if a
command had been placed at the start of the third clock after the load, and
no command is placed up to the end of that clock. Every command after the
apply therefore meets the new minimums against the commands before it,
whatever the size of the change, and until a restarted minimum has run out
a command can wait longer than the new minimum needs.

Granting resumes in the clock after the load. A second APPLY write while
one is pending is absorbed by the pending apply, and shadow writes that
arrive before the load clock are loaded by it. A reset discards a pending
apply. While the channel is halted (section 8.6) a pending apply stops no
grant and reaches no safe point, so it loads in the clock after the
initialization restarts, with both queues empty.

9.8 ECC Logs
------------

Every ECC event is logged by its source, which is 0 for a read, 1 for a
read-modify-write read and 2 for a scrub read. Each source has a block of
registers at 0x300 + 0x20 * source, listed with the shared registers in the
following table.

=================  ===========  ======  =====================================
Register           Offset       Access  Content
=================  ===========  ======  =====================================
ECC_CNT_s          +0x00        RO      correctable (15:0) and uncorrectable
                                        (31:16) lines, each saturating at
                                        0xFFFF
ECC_FIRST_s        +0x04        RO      first error since the last clear
ECC_FIRST_ADDR_s   +0x08        RO      its line address bits 31:0
ECC_LAST_s         +0x0C        RO      latest error
ECC_LAST_ADDR_s    +0x10        RO      its line address bits 31:0
ECC_CLEAR          0x360        WO      bit s clears source s, reads 0
ECC_CE_THRESH      0x364        RW      correctable threshold (15:0), reset 0
=================  ===========  ======  =====================================

ECC_FIRST_s and ECC_LAST_s have the layout of ECC_LOG (section 9.2) with
VALID in bit 31, set when the entry holds an error.

Writing 1 to bit s of ECC_CLEAR zeroes both counts and both entries of
source s. An event of source s in the clock of its clear is logged after
the clear, so it becomes the first entry and is counted once. A correctable
error sets INT_STATUS.ECC_CE when it leaves its source's correctable count
above ECC_CE_THRESH, so with the reset threshold of 0 every correctable
error sets it. Every uncorrectable error sets INT_STATUS.ECC_UE.

9.9 Patrol Scrubber
-------------------

The scrubber reads every line of the populated ranks in turn and writes a
line back only when its read found a correctable error. A line whose data
is uncorrectable stays poisoned. A scrub is queued like a write and follows
the ordering rules of section 6.3. The scrubber requests nothing while
FEATURE.ECC is clear. Its registers are listed in the following table.

=================  ======  ======  ==========================================
Register           Offset  Access  Content
=================  ======  ======  ==========================================
SCRUB_CTRL         0x380   RW      ENABLE (0), reset 0
SCRUB_INTERVAL     0x384   RW      clocks from one grant to the next
                                   request (23:0), reset 4096
SCRUB_LINE         0x388   RO      line address bits 31:0 of the next line
SCRUB_STATUS       0x38C   RO      next line address bits 33:32 (1:0),
                                   PENDING (8), PASSES (31:16)
=================  ======  ======  ==========================================

The walk visits the DRAM coordinates of the active address map (section
9.6): every column, bank, bank group and row bit whose map position is
below 34, and the rank bit only while FEATURE.TWO_RANKS is set. Each step
counts through those fields, lowest map field first (rank, BG, BA, column,
row), and the line address is built by placing each field bit at its map
position. One pass therefore visits every line of the populated ranks once,
whatever the map. With the reset map and one 8 Gb rank a pass is 2^27 lines.
PASSES counts completed passes and saturates at 0xFFFF.

With ENABLE set, the scrubber raises a request SCRUB_INTERVAL clocks after
the previous grant (or after ENABLE is set), and PENDING is high until the
arbiter grants it. An interval below 2 counts as 2, because the next line
address is registered after each grant. Measured at the arbiter, a request
follows the previous grant after SCRUB_INTERVAL + 2 clocks. Requests are
raised only while lines may be granted, that is, after boot training and
outside an apply. The interval is counted from the previous grant also
while traffic is closed, so a larger SCRUB_INTERVAL written during that wait
moves the request to SCRUB_INTERVAL clocks after the grant. Clearing ENABLE
withdraws a request not yet granted and keeps the walk position.

9.10 Error Unit Registers
-------------------------

The error unit registers are listed in the following table. A write of any
value to a counter register clears both of its counters, and the counters
saturate at 0xFFFF. The reset values fit DDR4-3200 at PL 6 with the PHY
delays of section 8.4. tPAR_ALERT_PW is 96 to 192 CK and tCRC_ALERT_PW 6 to
10 CK at DDR4-3200, from the data sheets of 8 Gb DDR4 devices.

==============  ======  ======  ========  ====================================
Register        Offset  Bits    Reset     Field
==============  ======  ======  ========  ====================================
ERR_FILTER      0x200   5:0     4         GLITCH, filter width in CK
                        13:8    10        CRC_PW, longest CRC pulse in CK
ERR_PARITY      0x204   9:0     192       PAR_PW, longest tPAR_ALERT_PW in CK
                        25:16   200       STUCK, longest parity pulse in CK
ERR_WINDOW      0x208   7:0     11        PAR_WIN, parity window in clocks,
                                          at most 15
                        15:8    21        CRC_WIN, CRC window in clocks
                        19:16   3         RD_RETRY, read failures per entry
ERR_LIMIT       0x20C   7:0     8         REPLAY, consecutive replays
                        15:8    4         RD_FATAL, consecutive read
                                          recoveries
ERR_QUIET       0x210   15:0    16        QUIET, read quiet time in clocks
ERR_STATUS      0x214   0       0         alert recovery running (RO)
                        1       0         read recovery running (RO)
                        2       0         ALERT_n low after the filter (RO)
                        15:8    0         REPLAY_RUN (RO)
                        23:16   0         FAULT_RUN (RO)
ALERT_COUNT     0x218   15:0    0         filtered alerts
                        31:16   0         discarded glitches, at most one
                                          per clock
REPLAY_COUNT    0x21C   15:0    0         parity replays
                        31:16   0         CRC replays
RD_COUNT        0x220   15:0    0         read recoveries
                        31:16   0         reads failed (section 6.8)
STUCK_COUNT     0x224   15:0    0         stuck alerts
HIST_LOG0       0x228   0       0         entry valid
                        1       0         last replay was parity
                        7:4     0         command code
                        8       0         rank
                        14:12   0         source
                        17:16   0         bank group
                        19:18   0         bank
HIST_LOG1       0x22C   17:0    0         DRAM address or opcode
HIST_LOG2       0x230   13:0    0         CK time of the command
                        29:16   0         CK time of T0
RD_LOG          0x234   1:0     0         code of the last read fault
                        4       0         rank
                        14:8    0         tag
                        31      0         entry valid
==============  ======  ======  ========  ====================================

An ERR_LIMIT.REPLAY or ERR_LIMIT.RD_FATAL of 0 raises no interrupt.

The command codes of HIST_LOG0 are listed in the following table, and its
source field is 0 for the queues, 1 error recovery, 2 initialization,
3 refresh and power, 4 training and 5 drift.

====  =======  ====  =======  ====  =======  ====  =======
Code  Command  Code  Command  Code  Command  Code  Command
====  =======  ====  =======  ====  =======  ====  =======
0     NOP      4     WR       8     REF      12    SRE
1     ACT      5     WRA      9     MRS      13    SRX
2     RD       6     PRE      10    ZQCL     14    PDE
3     RDA      7     PREA     11    ZQCS     15    PDX
====  =======  ====  =======  ====  =======  ====  =======

9.11 Training and Drift Registers
---------------------------------

The training and drift registers are listed in the following table. Bits not
listed read 0.

======  ============  ====  ========================================  ==========
Offset  Register      Type  Fields                                    Reset
======  ============  ====  ========================================  ==========
0x400   TRN_CTRL      RW    RANK_EN [1:0], STEP_EN [5:2] (WLVL,       0x00000000
                            GATE, DESKEW, VREF), APPLY0 [8] and
                            APPLY1 [9] (write 1, read 0)
0x404   TRN_CFG0      RW    SAMPLES [3:0], RETRY [7:4],               0x023F043F
                            MIN_WIDTH [15:8], LAST [23:16],
                            TOGGLE [27:24]
0x408   TRN_CFG1      RW    VREF_LO [5:0], VREF_HI [13:8],            0x00023200
                            VREF_MIN [23:16]
0x40C   TRN_CFG2      RW    ROW [17:0], BG [21:20], BA [25:24]        0x00000000
0x410   TRN_WAIT0     RW    WLMRD [7:0], VREFDQE [15:8],              0x003C3C0A
                            VREFDQX [23:16], in clocks
0x414   TRN_WAIT1     RW    CAP_TO [7:0], RD_TO [15:8],               0x00044040
                            SETTLE [23:16], in clocks
0x418   TRN_PATTERN   RW    MPR [7:0]                                 0x00000055
0x41C   TRN_WPAT      RW    write pattern bytes, beat b mod 4         0x3CC3AA55
0x420   TRN_STATUS    RO    BUSY [0], DONE [1], FAIL [3:2] per rank,  0x00000000
                            STEP [5:4], RANK [6]
0x440   TRN_FAIL      RO    rank r, step s at 0x440 + 0x10r + 4s,     0x00000000
                            code of lane l at [3l+2:3l]
0x500   TRN_LANE      RW    rank r, lane l at 0x500 + 0x40r + 4l:     0x00000000
                            WLVL [7:0], GATE [15:8], WDQ [23:16],
                            VREF value [29:24]
0x600   TRN_RDQ       RW    rank r at 0x600 + 0x80r + 4k, RDQ of bit  0x00000000
                            4k+j at [8j+7:8j], k from 0 to 17
0x700   DRIFT_CFG     RW    EN [0], MEAS [3:1], RANGE [11:8],         0x03E80C0A
                            INTERVAL [31:16] in units of 16 clocks
0x704   DRIFT_CFG1    RW    MPR [7:0], RD_TO [15:8],                  0x03044055
                            SETTLE [23:16], SAMPLES [27:24]
0x708   DRIFT_STATUS  RO    BUSY [1:0], ABORTS [15:8],                0x00000000
                            UPDATES [23:16], both counts wrap
0x740   DRIFT_LANE    RO    rank r, lane l at 0x740 + 0x40r + 4l:     0x00000000
                            RDOFS [7:0] and last median [15:8], both
                            signed, median valid [16]
======  ============  ====  ========================================  ==========

TRN_WAIT1.RD_TO and DRIFT_CFG1.RD_TO are the clocks that training and
drift wait for the data of an MPR read before the read counts as failing
on every lane. The median fields of DRIFT_LANE belong to the rank updated
last. A write of
TRN_LANE or TRN_RDQ changes the stored result only. Setting APPLY0 or
APPLY1 writes every stored WLVL, GATE, WDQ and RDQ tap of that rank to the
PHY, and VREFDQ is set by firmware through MRS_CMD with PDA. An APPLY is
taken once training has finished, and it does not clear STATUS.TRAIN_DONE.

10 Limits of This Release
=========================

The following limits are seen at the ports and registers:

* A parity error on a command of the recovery itself is recovered only by the
  alert it raises, which restarts the recovery.
* A stray word on the first CK of a read is taken as the first word of its
  burst. When that burst and at least the two back-to-back bursts after it
  are each one CK late, every line of the run is shifted by one word, and
  only the word after the run is reported. Every line of the run but the
  last two can be delivered before that, once its parity window has
  passed. Such a run looks like an on-time read stream up to its last word,
  so its lines could only be held back by holding every streamed line
  until the stream ends.
* Training writes and reads the row, bank group and bank of TRN_CFG2 on every
  device, so that location must hold no data needed after training.
