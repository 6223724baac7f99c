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

2 Bus Direction and Activates
=============================

The scheduler keeps the data bus in one direction at a time and counts the
column commands placed since the last turn. Ages are compared only within
a direction. An entry that passes SCH0.AGE_CAP raises the urgency of its
own direction, but it turns the bus only once the current direction has
placed MIN_RUN column commands, and a direction that holds late entries
keeps the bus until it has placed MIN_RUN column commands. Late entries of
both directions therefore alternate in runs of MIN_RUN bursts instead of
turning the bus for every entry that ages. The constants are localparams of
``scd_sched`` and are not programmable. They are listed in the following
table.

=================  =====  ==================================================
Constant           Value  Meaning
=================  =====  ==================================================
``MIN_RUN``        8      column commands a direction places after a turn
                          before a late entry of the other direction turns
                          the bus, and while it holds late entries
``TAIL_LINES``     4      writes above SCH0.WR_LO that form the tail of a
                          drain
``STALL_LIMIT``    16     clocks without a column command after which the
                          bus turns to the other direction
=================  =====  ==================================================

The bus turns when any condition of its row in the following table holds.
A drain starts when the write queue reaches SCH0.WR_HI.

=============  ===========================================================
Turn           Condition
=============  ===========================================================
read to write  A write waits, and either no column command has been placed
               for STALL_LIMIT clocks, or a late write waits and MIN_RUN
               column commands have been placed since the turn, or no late
               read holds the bus and either the write queue is at WR_HI
               or no read has an open row while a write has one.
write to read  No write waits, or no column command has been placed for
               STALL_LIMIT clocks and a read waits, or a late read waits
               and MIN_RUN column commands have been placed since the
               turn, or the drain is in its tail, a read waits and no write
               had an activate candidate or an open row in the previous
               clock. Otherwise, when no late write holds the bus, a drain
               ends at WR_LO, and outside a drain the bus turns when a read
               has an open row and either no write has one or the queue is
               at WR_LO.
=============  ===========================================================

A late merge read counts as a late read. The activate candidate comes from
the queue of the bus direction, and the other queue fills the clocks in
which it has none. In the tail of a drain the read queue goes first, so that
rows for the reads are open when the bus turns. A late miss of the bus
direction in the write queue (a late write, or a late merge read in a read
run) takes the activate ahead of every read that is not late, and late
reads and late merge reads take the activate in turn. A queue off the bus
direction opens a row only in a bank where the bus direction had no pending
miss in the previous clock, so that its row cannot hold a bank that the bus
direction needs. A bank whose reservation is spent is the exception: the
queue that placed its last column command leaves the next activate to a
late miss of the other queue of the direction, so late reads and late
merge reads of one bank take turns. A late miss reserves its bank only while its direction has
the bus, so a late write miss does not stop younger reads during a read
run, and a late read miss does not stop younger writes during a drain.

3 Result at the Test Settings
=============================

``target_random`` programs SCH0.WR_HI 32, WR_LO 8, AGE_CAP 256 (the reset
value), SCH1.PAGE_TO 64 and REF2.POSTPONE 8. Its generator keeps eight
requests waiting in front of each AXI master, and each master holds up to
32 reads and 32 writes open at the port. The figure that the design meets
on this traffic, over windows and seeds, is given once in the README
targets table. The breakdown below was taken on an earlier tree with the
earlier age count. On seed 1 the window held 8,770 bursts and 644
direction switches, and the ACTs ran at 94.5 percent of the tFAW limit. Nearly every burst needs its own ACT at
this traffic, so the bus use is close to the ACT rate times the tFAW bound
of 47.1 percent. No REF falls in the window, because POSTPONE 8 holds
refresh off for more than the 20,000 clocks while requests are queued.

4 Firmware Settings
===================

``target_random_sweep`` brings the controller up again for each setting
below and runs the traffic of ``target_random`` with it. The traffic, the
rank and the window are those of ``target_random``. Figures are the data
bus use over the window (``target_random_sweep``, the test of ``make sweep``,
run in the default build only, seed 1, on the tree before the scheduler
split).
The point named test_settings programs AGE_CAP 512, whereas
``target_random`` programs the reset value of 256.

====================================  ===========  =====  =====  =======  =======  ========  ===  ============
Setting                               Queue depth  WR_HI  WR_LO  PAGE_TO  AGE_CAP  POSTPONE  FGR  Bus use, %
====================================  ===========  =====  =====  =======  =======  ========  ===  ============
test_settings                         8            32     8      64       512      8         1x   42.5
queue_depth_16                        16           32     8      64       512      8         1x   42.8
queue_depth_32                        32           32     8      64       512      8         1x   42.4
watermarks_40_24                      8            40     24     64       512      8         1x   45.0
watermarks_36_28                      8            36     28     64       512      8         1x   44.4
watermarks_40_36                      8            40     36     64       512      8         1x   45.1
watermarks_40_36_page_to_8            8            40     36     8        512      8         1x   45.3
page_to_8                             8            32     8      8        512      8         1x   42.7
postpone_0                            8            32     8      64       512      0         1x   40.2
watermarks_40_36_postpone_0           8            40     36     64       512      0         1x   42.4
fgr_2x_postpone_0                     8            32     8      64       512      0         2x   38.9
fgr_4x_postpone_0                     8            32     8      64       512      0         4x   38.6
age_cap_256                           8            32     8      64       256      8         1x   43.6
watermarks_16_8                       8            16     8      64       512      8         1x   41.8
====================================  ===========  =====  =====  =======  =======  ========  ===  ============

The best point (WR_HI 40, WR_LO 36, PAGE_TO 8, AGE_CAP 512) was tried as the
reset values of SCH0 and SCH1 on a copy of the tree, and every top-level test
of the default build was run on it (seed of the test list, without coverage).
``target_random`` reached 45.4 percent at reset and ``target_stream``,
``target_latency`` and ``train_accuracy`` passed, but ``qos_urgent`` failed.
Under the longer write runs that WR_LO 36 gives, its bound grew from 766 to
1,022 clocks, and an urgent read completed while the three other ports
returned no read, which the test takes as traffic that does not saturate.
The reset values therefore stay at WR_HI 32, WR_LO 8, PAGE_TO 64 and
AGE_CAP 256, and software programs the sweep's settings where random traffic
matters more than urgent reads. The minimal build was not run with them.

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
watermarks move the figure most. A drain of a few writes (WR_LO close to
WR_HI) gains 1.9 to 2.8 points over test_settings. The queue depth of the
generator, the page timeout and AGE_CAP 256 change the figure by about one
point or less. Every port already keeps the scheduler full, and with
auto-precharge on almost every access the page timeout rarely closes a row.

Refresh costs 2.7 to 3.6 points once it falls in the window (POSTPONE 0),
and the 2x and 4x fine-granularity modes cost 0.7 and 1.8 points more than
1x at this traffic, because the longer total tRFC and the precharge before
every REF outweigh the shorter single refresh. POSTPONE is kept at 0 for
the fine-granularity points, because the DDR4 rank model does not accept
the scaled postponement (``dv/known_issues.txt``).

5 Stream Target Refresh Count
=============================

``target_stream`` measures the first 20,000-clock window, after POSTPONE +
2 tREFI of streaming, in which rank 0 received at least as many REF
commands at the DFI as fell due. Both builds qualify in the first window.
The read run limit (interface specification, section 5.3) leaves one CK
without a word after every ``SCD_RD_RUN`` back-to-back bursts, at most one
CK in 49, and took both builds from 93.9 to 92.1 percent. The results
are listed in the following table.

==========  ============  ================  ============
Build       Bus busy, %   REF at the DFI    REF due
==========  ============  ================  ============
default     92.1          7                 6
minimal     92.1          7                 6
==========  ============  ================  ============

6 Changes Needed for the Remaining Time
=======================================

The requirement of 55 percent is above the tFAW bound of one rank for
uniformly random lines, so no scheduler change reaches it. The cases below
name what the design would have to change to close the gap to the bound,
and a firmware setting that lowers the figure. Each case gives the
stimulus, the expected behaviour and what was observed with the default
build at seed 1.

6.1 Row Hits for the 55 Percent Target
--------------------------------------

Stimulus
  ``target_random`` at the test settings.
Expected
  55 percent of the data bus, which needs at least 14 percent of the bursts
  to hit an open row, because tFAW allows at most 16/34 = 47.1 percent with
  one ACT per burst.
Observed
  The figure of the README targets table. Two queued lines of uniformly random traffic share a row
  too rarely for any queue depth that the scheduler could hold, so the
  target can only be met with more than one rank or with traffic that has
  row locality.

6.2 ACT Placement Against the tFAW Rhythm
-----------------------------------------

Stimulus
  ``target_random`` at the test settings.
Expected
  The fifth ACT exactly tFAW (34 CK) after the first whenever a request to
  a free bank is queued.
Observed
  ACTs at 94.5 percent of the tFAW limit. Placing the ACT on the phase at
  which tFAW expires and offering a second candidate when the first one's
  bank is busy would recover most of the remaining 5.5 percent of ACT rate,
  about 2.6 points of bus use.

6.3 Column Commands After tRCD
------------------------------

Stimulus
  ``target_random`` at the test settings.
Expected
  A RD or WR at ACT + tRCD when the data bus and tCCD allow it.
Observed
  The monitor charges idle CK to column commands placed later than their
  bounds allowed (section 1). This time overlaps the tFAW wait of the next
  ACT while ACTs run below the tFAW limit, and it costs bus use as they
  approach it.

6.4 AGE_CAP Below the Reset Value
---------------------------------

Stimulus
  ``target_random +age_cap=64``.
Expected
  About the bus use at the reset value, because the age cap only bounds
  the wait of old requests.
Observed
  Every queued entry is late, the bus directions alternate in runs of
  MIN_RUN column commands, and each write run empties the write queue down
  to writes whose banks are busy. The loss and the figure for AGE_CAP 128
  are listed as ``weakness:age_cap_64`` in ``dv/known_issues.txt``.
