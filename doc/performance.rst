=================================
Scolecite-DMC Data Bus Use
=================================

1 Bus Time Monitor
==================

The testbench module ``scd_tb_busmon`` watches the DFI command bus and the
AXI request handshakes of ``scd_top`` and charges every CK of a measured
window to one cause. It sees nothing inside the design. Every RD and WR
is placed on the DRAM data bus as the device sees it, at its command CK
plus RL or WL, for four CK (five with write CRC). A CK that carries no
burst is charged to the next burst on the bus, and the command of that
burst is tested at the CK where it would have had to be placed to fill the
idle CK. The first rule in the table below that forbids it there gives the
cause. The bounds come from the programmed timings and the command history
of the rank.

============================  ==================================================
Cause                         Rule
============================  ==================================================
data transfer                 a burst occupies the CK
no request open at the ports  every line accepted on AR or AW has had its
                              column command
refresh                       the ACT of the burst lies within tRFC + tRCD of a
                              REF, or within tRP + tRCD of a precharge that was
                              followed by a REF
read-to-write turnaround      a WR within TIM10.RTW of an earlier RD
write-to-read turnaround      a RD within WL + burst + tWTR_S (tWTR_L in the
                              same bank group) of an earlier WR
activate-limited              the ACT of the burst within tFAW of the fourth
                              ACT before it, or within tRRD_S or tRRD_L of the
                              ACT before it
row conflict                  the ACT of the burst within tRP of the precharge
                              of the row before (explicit or auto-precharge),
                              or within tRC of the previous ACT to its bank
other                         none of the above, split into tCCD, an ACT placed
                              later than its bounds allowed, and a column
                              command placed later than its bounds allowed
============================  ==================================================

Each bound on an ACT is carried to the column command by adding tRCD. A
monitor that only sees the ports cannot tell which constraint the
scheduler was waiting on when two overlap, so the order matters where they
do. The monitor also prints the table with tFAW and tRRD charged ahead of
the turnarounds, the ACT rate against the tFAW limit, the number of row
hits and direction switches, and how far each ACT was placed past the tFAW
and tRRD rhythm, split into the time its bank still needed for tRP or tRC,
refresh, and time with no visible bound.

The lines start with ``BUSMON`` and are printed at the end of
``target_random`` and after every point of ``target_random_sweep``. The
busy share is counted at the device, so it can differ from the PHY count
of the ``TARGET`` line by a burst that straddles an edge of the window.

2 Breakdown at the Test Settings
================================

``target_random`` programs SCH0.WR_HI 32, WR_LO 8, AGE_CAP 512, SCH1.PAGE_TO
64 and REF2.POSTPONE 8. Its generator keeps eight requests waiting in front
of each AXI master, and each master holds up to 32 reads and 32 writes open
at the port. The breakdown over its 20,000-clock window is listed below
(``make test``, seed 1).

====================================  ==================  ==================
Cause                                 Default build, %    Minimal build, %
====================================  ==================  ==================
data transfer                         41.1                41.5
read-to-write turnaround              0.3                 0.3
write-to-read turnaround              4.5                 3.8
activate-limited, tFAW or tRRD        40.8                40.8
row conflict                          6.4                 6.2
refresh                               0.0                 0.0
no request open at the ports          0.0                 0.0
other                                 6.9                 7.5
====================================  ==================  ==================

Every burst needed its own ACT (no row hits in 8,223 bursts), so the bus
use is the ACT rate times the tFAW bound of 47.1 percent. The ACTs ran at
87.5 percent of the tFAW limit in the default build. Each ACT came 1.68 CK
after the tFAW and tRRD rhythm allowed on average, 1.51 CK of it because the
ACT went to a bank that was still within tRP of its last precharge or tRC
of its last ACT. The row conflict share of the table is the same effect
seen from the bus. The idle time charged to the turnarounds and to late
column commands mostly overlaps time the next ACT had to wait on tFAW
anyway, and with tFAW and tRRD charged first the activate share grows from
40.8 to 41.3 percent. No REF falls in the window, because POSTPONE 8 holds
refresh off for more than the 20,000 clocks while requests are queued.

3 Firmware Settings
===================

``target_random_sweep`` brings the controller up again for each setting
below and runs the traffic of ``target_random`` with it. The traffic, the
rank and the window are those of ``target_random``. Figures are the data
bus use over the window (``make test``, seed 1).

====================================  ===========  =====  =====  =======  =======  ========  ===  ==========  ==========
Setting                               Queue depth  WR_HI  WR_LO  PAGE_TO  AGE_CAP  POSTPONE  FGR  Default, %  Minimal, %
====================================  ===========  =====  =====  =======  =======  ========  ===  ==========  ==========
test_settings                         8            32     8      64       512      8         1x   41.1        41.5
queue_depth_16                        16           32     8      64       512      8         1x   41.3        42.1
queue_depth_32                        32           32     8      64       512      8         1x   40.6        41.8
watermarks_40_24                      8            40     24     64       512      8         1x   44.8        45.0
watermarks_36_28                      8            36     28     64       512      8         1x   44.7        45.1
watermarks_40_36                      8            40     36     64       512      8         1x   45.1        45.6
watermarks_40_36_page_to_8            8            40     36     8        512      8         1x   45.4        45.6
page_to_8                             8            32     8      8        512      8         1x   41.1        41.3
postpone_0                            8            32     8      64       512      0         1x   39.4        40.1
watermarks_40_36_postpone_0           8            40     36     64       512      0         1x   40.4        42.8
fgr_2x_postpone_0                     8            32     8      64       512      0         2x   36.0        38.1
fgr_4x_postpone_0                     8            32     8      64       512      0         4x   35.9        37.3
age_cap_256                           8            32     8      64       256      8         1x   23.9        11.4
watermarks_16_8                       8            16     8      64       512      8         1x   41.1        42.8
====================================  ===========  =====  =====  =======  =======  ========  ===  ==========  ==========

``target_random`` takes the plusargs below for exploration. The test list
passes none of them, so ``make test`` measures the test settings.

==================  ==============================================
Plusarg             Effect
==================  ==============================================
``+queue_depth=N``  requests waiting per port in front of the master
``+wr_hi=N``        SCH0.WR_HI
``+wr_lo=N``        SCH0.WR_LO
``+age_cap=N``      SCH0.AGE_CAP
``+page_to=N``      SCH1.PAGE_TO
``+postpone=N``     REF2.POSTPONE
``+pullin=N``       REF2.PULLIN
``+fgr=N``          FEATURE.FGR (0 1x, 1 2x, 2 4x)
==================  ==============================================

Of the fields that keep refresh out of the window, the write drain
watermarks are the only ones that move the figure. A drain of a few
writes (WR_LO close to WR_HI) gains about four points in both builds, and seeds 1 to 3 of ``target_random`` with ``+wr_hi=40 +wr_lo=36``
measured 45.2, 45.6 and 45.3 percent in the default build against 41.1,
41.6 and 41.3 at the test settings. The queue depth of the generator (4 to
32), the page timeout (PAGE_TO 0, 1, 8 and 256 were run with
``target_random`` plusargs) and the age cap above 512 change the figure by
less than the spread between seeds. Every port already keeps the scheduler
full, and with auto-precharge on almost every access the page timeout
rarely closes a row.

Refresh costs 1.4 to 4.7 points once it falls in the window (POSTPONE 0),
and the 2x and 4x fine-granularity modes cost more than 1x at this traffic,
because the longer total tRFC and the precharge before every REF outweigh
the shorter single refresh. POSTPONE is kept at 0 for the
fine-granularity points, because the DDR4 rank model does not accept the
scaled postponement (``dv/known_issues.txt``). AGE_CAP at its reset value of
256 and WR_HI 16 collapse the figure on some seeds (section 5).

The breakdown at the best setting (WR_HI 40, WR_LO 36) is listed below
next to the test settings (``target_random_sweep``, seed 1).

====================================  ==================  ==================
Cause                                 Test settings, %    WR_HI 40, WR_LO 36, %
====================================  ==================  ==================
data transfer                         41.1                45.1
read-to-write turnaround              0.3                 0.7
write-to-read turnaround              4.5                 11.9
activate-limited, tFAW or tRRD        40.8                31.4
row conflict                          6.4                 1.9
refresh                               0.0                 0.0
no request open at the ports          0.0                 0.0
other                                 6.9                 9.0
====================================  ==================  ==================

With drains of four writes the bus turns 586 times in the window instead
of 220, and the write-to-read share grows to 11.9 percent, but the ACTs run
at 96.1 percent of the tFAW limit against 87.5 percent, and each ACT comes
0.64 CK after the rhythm instead of 1.68 CK. The long drain of the test
settings ends with few writes left in the queue, and their banks are often
still within tRC of an earlier ACT, so the next ACT often goes to a bank
that is not ready. Short drains keep at least 36 writes and the reads in
the candidate set. The turnaround time is hidden behind the tFAW wait, so
it does not cost bus time at this rate.

4 Stream Target Refresh Count
=============================

``target_stream`` measures the first 20,000-clock window, after POSTPONE +
2 tREFI of streaming, in which rank 0 received at least as many REF
commands at the DFI as fell due. Both builds qualify in the first window.

==========  ============  ================  ============
Build       Bus busy, %   REF at the DFI    REF due
==========  ============  ================  ============
default     93.9          7                 6
minimal     93.9          7                 6
==========  ============  ================  ============

5 Changes Needed for the Remaining Time
=======================================

The requirement of 55 percent is above the tFAW bound of one rank for
uniformly random lines, so no scheduler change reaches it. The cases below
name what the design would have to change to close the gap to the bound,
and the two firmware settings that collapse the figure. Each case gives
the stimulus, the expected behaviour and what was observed with the
default build at seed 1.

5.1 Row Hits for the 55 Percent Target
--------------------------------------

Stimulus
  ``target_random`` at the test settings.
Expected
  55 percent of the data bus, which needs at least 14 percent of the bursts
  to hit an open row, because tFAW allows at most 16/34 = 47.1 percent with
  one ACT per burst.
Observed
  No row hit in 8,223 bursts, 41.1 percent. Two queued lines of uniformly
  random traffic share a row too rarely for any queue depth that the
  scheduler could hold, so the target can only be met with more than one
  rank or with traffic that has row locality.

5.2 ACT Candidates at the End of a Write Drain
----------------------------------------------

Stimulus
  ``target_random`` at the test settings (SCH0.WR_HI 32, WR_LO 8).
Expected
  An ACT at every tFAW and tRRD slot while the queues hold a request to a
  bank outside tRP and tRC, which is nearly always with 112 queued lines
  over 16 banks.
Observed
  ACTs at 87.5 percent of the tFAW limit, each 1.68 CK past the rhythm on
  average, of which 1.51 CK waited on tRP or tRC of the chosen bank. With
  WR_LO 36 the same traffic runs at 96.1 percent with 0.40 CK of bank wait,
  so the loss comes from drains that run the write queue down to a few
  entries. The ACT pick would need a candidate from a free bank through the
  tail of a drain, for example by ending the drain when no queued write has
  a free bank, or by a deeper lookahead that opens rows for the reads that
  follow. This is worth about 4 points, as the watermark sweep shows.

5.3 ACT Placement Against the tFAW Rhythm
-----------------------------------------

Stimulus
  ``target_random +wr_hi=40 +wr_lo=36``.
Expected
  The fifth ACT exactly tFAW (34 CK) after the first whenever a request to
  a free bank is queued.
Observed
  The fifth ACT came at 34 CK in 64.6 percent of cases, at 35 CK in 17.9
  percent and at 36 CK in 6.1 percent. The ACTs ran at 96.1 percent of the
  tFAW limit, and per ACT 0.42 CK waited on the bank and 0.24 CK had no
  visible bound. Placing the ACT on the phase at which
  tFAW expires and offering a second candidate when the first one's bank
  is busy would recover most of the remaining 3.9 percent of ACT rate,
  about 1.8 points of bus use.

5.4 Column Commands After tRCD
------------------------------

Stimulus
  ``target_random`` at the test settings.
Expected
  A RD or WR at ACT + tRCD when the data bus and tCCD allow it.
Observed
  5.0 percent of the window is idle while the next column command could
  already have been placed, typically one to four CK after tRCD
  expired. At the present ACT rate this time overlaps the tFAW wait of the
  next ACT and costs no bus use, but it will once ACTs reach the tFAW
  limit.

5.5 AGE_CAP at Its Reset Value
------------------------------

Stimulus
  ``target_random +age_cap=256``, the reset value of SCH0.AGE_CAP. The
  testbench programs 512.
Expected
  About the bus use of AGE_CAP 512, because the age cap only bounds the
  wait of old requests.
Observed
  8.9, 10.1 and 9.8 percent on seeds 1 to 3 (23.9 percent in the sweep), ACTs
  at 19 percent of the tFAW limit, each 38.7 CK past the rhythm on average,
  33.4 CK of it on tRP or tRC of the chosen bank, and 59.6 percent of the
  window with a column command placed after every visible bound. Requests
  to one bank appear to be served one at a time while other banks stay
  idle. This is listed as ``weakness:age_cap_collapse`` in
  ``dv/known_issues.txt``.

5.6 Write Watermarks of 16 and 8
--------------------------------

Stimulus
  ``target_random +wr_hi=16 +wr_lo=8``.
Expected
  About 41 percent, as with the other watermarks below 40.
Observed
  6.4 percent on seed 1 (41.7 and 41.0 on seeds 2 and 3), with 632
  direction switches in the window and ACTs at 13.5 percent of the tFAW
  limit. The ACTs waited 49 CK each on average for tRP or tRC of their
  bank, most of them going to the bank that the previous access had just
  closed. This is listed as ``weakness:wr_hi_16_collapse``.
