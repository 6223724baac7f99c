====================================
Scolecite-DMC Implementation Notes
====================================

1 Precharge Pick
================

The precharge candidate is picked in two stages so that the per-bank hit
summaries and the age-matrix pick do not share one clock. A bank may be
picked for a precharge when it is open, ``bank_pre_ok`` is set, its rank was
not held in the previous clock and no candidate on show touches it. It must
also have no pending hit, unless a late miss of the bus direction has
reserved it and no late hit still needs it, or its page timeout has expired
with no hit and no miss pending. The hit, late hit and miss summaries read
by the queue picks are those of the previous clock. The open state, the
ready hint and the candidates on show are those of the current clock. The
offered precharge is still masked with the rank hold of its own clock, so a
held rank never gets one.

In the clock of the pick the exact permission of every bank, computed from
the summaries of that clock, is registered beside the picked bank. In the
next clock the pick is offered only if the following hold:

- the exact permission of its bank was set when it was picked,
- the column candidate picked in the same clock is not on that bank.

A pick that fails either rule is dropped, and the scheduler offers no
precharge in that clock. Because both rules use values of the clock of the
pick, the offered precharge is always one that the single-clock pick would
also have allowed. A pick differs from the single-clock one only when a
bank's summaries changed in the clock before the pick, for example a hit
inserted for an open row, or a column candidate that was rejected and whose
entry counts as a hit again.

The table below lists the registers of the pick.

======================  ======  =============================================
Register                Width   Contents
======================  ======  =============================================
``hit_any_reg``         BANKS   Banks with a pending hit, previous clock
``late_hit_any_reg``    BANKS   Banks with a late pending hit, previous clock
``miss_any_reg``        BANKS   Banks with a pending miss, previous clock
``exact_ok_reg``        BANKS   Exact precharge permission of the pick clock
``pick_valid_reg``      1       A bank was picked
``pick_bank_reg``       BANK_W  The picked bank
``rank_hold_reg``       RANKS   ``rank_hold`` of the previous clock
======================  ======  =============================================

2 Maintenance Request Legality
==============================

The bank unit checks each maintenance request against the bank and rank
state of both ranks at once, and the request's ``mnt_rank`` selects the
result and the first legal phase. The rank bit therefore does not steer the
selection of the per-bank and per-rank masks. The activate, read, write and
precharge masks are each selected by bank before the command is decoded,
and the placed flag that keeps scheduler commands off the maintenance rank
is taken from the ready vector. The placement and the priority among
sources are unchanged.

3 Bank Timers
=============

The bank unit's timers are arranged by scope. One module computes the load
values of the commands placed in the clock, each as a 16-bit count and a
phase mask, and numbers them on one source bus. The rank, bank group and
bank modules each hold a timer array whose table gives, for every timer,
its width and the source it loads from for a scheduler command and for a
maintenance command. The table below lists the modules.

============================  ===================================================
Module                        Contents
============================  ===================================================
``scd_bank_timing``           Source bus, bus timers, rank-wide masks, bus idle
``scd_bank_lanes``            Load values of the placed commands
``scd_bank_rank_timers``      Timers and four-deep activate history of one rank
``scd_bank_group_timers``     tRRD_L, tCCD_L and tWTR_L of one bank group
``scd_bank_bank_timers``      Timers, legal phases and ready hints of one bank
``scd_bank_timer_array``      Timers with their load sources from a table
``scd_bank_run``              Read run count and the wait after a full run
============================  ===================================================

Each timer holds two registered phase masks, the legal phases of the
current clock and those of the next clock. A placed command loads both.
``scd_bank_delay`` forms both masks for every phase side by side, and the
placed phase selects them, so the second mask adds no logic between the
placement and the timer registers. The ready hints of a bank
(``bank_act_ok``, ``bank_rd_ok``, ``bank_wr_ok`` and ``bank_pre_ok``) are
the AND of the next-clock masks of its bank, bank group and rank timers,
reduced over the allowed phases. They therefore hold every command placed
up to the previous clock, and only the candidates on show are missing from
them. The hints leave the unit through this AND-OR of about four gates
after the timer registers and enter the scheduler's picks. They are not on
the path from the placement into the scheduler's issue.

The bank unit also reports, for each rank, that no read of the rank has a
legal phase in the current clock (``rank_rd_none``). It is the rank's read
mask from the rank timers and the read run timer, reduced over the allowed
phases, so a read on show to such a rank is refused whatever its bank. The
scheduler then treats that read as not in flight. The read queue may pick
it again in the same clock, and its bank group is not masked from the
column pick. The table below lists the signals between the bank unit and
the scheduler that take part.

==================  ======  ==================================================
Signal              Width   Contents
==================  ======  ==================================================
``bank_rd_ok``      BANKS   A read to the bank has a legal phase in the next
                            clock, from the commands placed up to the
                            previous clock
``bank_wr_ok``      BANKS   The same for a write
``bank_act_ok``     BANKS   The same for an activate, masked with the rank's
                            activate hold
``bank_pre_ok``     BANKS   The same for a precharge
``rank_rd_none``    RANKS   No read of the rank has a legal phase in the
                            current clock
==================  ======  ==================================================

With both, a lone read that waits only for the timing of its rank or bank
group (tCCD_S, tCCD_L, the rank switch, the write-to-read gaps and the read
run) is placed at its earliest legal CK. A read refused for a maintenance
command of its rank in the same clock is still kept out of one pick. Before
the next-clock hints a
read due 8 to 11 CK after the previous read was picked on a hint that did
not yet hold the previous read. It was refused in the next clock and kept
out of that clock's pick as a read in flight, so it was placed 12 CK after
the previous read. A read to the other rank is placed 4 CK plus R2R_RANK
after the previous read. This gap is the rank switch rule, not a loss of
the placement, because R2R_RANK counts the idle CK on the data bus between
the two bursts (interface specification, sections 5.3 and 7.1), and the
timing rules of the verification plan check the same gap.

The read run limit is kept by ``scd_bank_run``. It holds the nominal end of
the last read burst, in CK from phase 0 of the current clock, and the
number of reads in its run, which is cleared once the end has passed. The
nominal start of each rank and phase is compared with the end from these
registers alone, so a placed read only selects its match, and the count is
updated from the placed command. A read that fills the run loads one timer
per rank with the wait until a burst of that rank starts one CK after the
run's end: 5 CK for the rank of the read, and its RDLAT + 5 - RDLAT of the
other rank for the other rank (at least 0). The timer is an
``scd_bank_timer`` like the others, and its registered mask and hint enter
the rank's read mask and hint, so the placement path gains one AND input.

4 Synthesis
===========

The stock synthesis script of the flow is run with one change. Before the
flops are mapped, the reset or set term of every flop with a synchronous
reset is placed as an AND2 or OR2 standard cell in front of the flop
(``syn/scd_reset_map.v``), so ABC cannot fold it into the next-state logic.
Folded, the reset of the training sequencer's state landed inside an
OA211 whose other inputs depend on the state, and a gate-level reset from
X never cleared the state. The gate now forces the flop's input while the
reset is asserted, whatever the next-state logic holds, except that a
reset which the RTL places under a clock enable stays behind the enable
multiplexer. ``make synth`` runs the reset check of section 8.2 on its
netlist. The gate adds one cell delay on the input of each such flop. The
figures below were taken before this change.

ABC does not see the loads of the reset gates, so the reset net and the
nets of clears that Yosys takes as synchronous resets leave synthesis
unbuffered. The timing repair of the flow's floorplan step, which sizes
and swaps but does not buffer, therefore starts far below zero (-6.3 ns
in ``scd_regs``, -9.4 ns in ``scd_dfi``) and works through every failing
endpoint before placement buffers those nets. It took 8 minutes in
``scd_regs``. The layouts close after placement (README, Layout).

Each unit below was synthesized alone at full size on ASAP7 at 2,500 ps
with ``make synth SYNTH_TOP=<unit> NUM_CORES=1``, before placement, on the
release tree. Every port has 30 % of the period as input and output delay.
The margin target is 250 ps of setup slack on register-to-register paths
at the slow corner and positive slack on paths from and to ports, so the
table gives both. Slack is in ps.

==================  ========================  ========  ========  ==============  ========
Unit                Cells                     Any path  Any path  Register to     Register
                                              WC        BC        register WC     to reg.
                                                                  (levels)        BC
==================  ========================  ========  ========  ==============  ========
``scd_sched``       266,386                   +46.2     +916.1    +275.4 (40)     +1,431.9
``scd_datapath``    112,790 and 25 macros     +302.5    +771.4    +372.2 (43)     +1,470.0
``scd_axi_port``    61,910 and 8 macros       +189.7    +1,023.2  +622.5 (33)     +1,619.2
``scd_bank``        59,100                    -101.5    +475.6    +463.7 (31)     +1,527.1
``scd_train``       45,623                    +428.1    +733.1    +897.7 (34)     +1,729.5
``scd_err``         41,998                    +529.8    +777.7    +1,545.7 (17)   +2,039.6
``scd_dfi``         23,480 and 15 macros      +901.3    +1,346.1  +1,613.5 (9)    +2,082.4
``scd_regs``        17,499                    +694.1    +852.1    +1,779.7 (14)   +2,154.4
``scd_arb_map``     15,922                    +194.5    +619.1    +1,417.3 (21)   +1,983.8
``scd_drift``       11,853                    +504.7    +763.0    +1,460.6 (19)   +2,006.9
``scd_init``        3,255                     +702.8    +863.6    +1,828.5 (12)   +2,184.2
``scd_refresh_pm``  2,913                     +163.4    +587.9    +1,400.9 (24)   +1,988.7
``scd_ecc_log``     2,893                     +454.3    +740.5    +1,821.0 (11)   +2,180.5
``scd_scrub``       2,428                     +715.7    +867.2    +1,977.6 (9)    +2,248.5
==================  ========================  ========  ========  ==============  ========

Every unit meets the register-to-register margin. Every unit but
``scd_bank`` has positive slack on its port paths. The runs took from
about 4 minutes to 18 minutes each, with at most 1.4 GB, and ran four at
a time on the shared machine.

The worst path of ``scd_sched`` at the slow corner runs from the
``rank_rd_none`` input through the column pick into the column candidate
register (42 levels), and the worst path into the queues from the row of
the inserted request (``s_ins_row``) into the line match register of a
write entry (35 levels, +101.8 ps). The free entry offered to the arbiter
and the watermark count of the write queue are registered (section 9), so
``s_ins_row`` no longer reaches the free index register, which missed by
57.1 ps before. The port preference of the read pick (section 9) added
about 16,000 cells.

``scd_bank`` fails at two endpoints, by at most 101.5 ps, on the
feed-through from the maintenance bank group input (``mnt_bg[1]``) to the
``act_accept`` output (19 levels), which gets 40 % of the period between
the two port delays. A version that placed every maintenance request from
a copy registered in the previous clock removed the feed-through and
closed the unit (+232.3 ps on port paths, +488.6 ps register to register),
but with it the top-level test ``alert_init_mrs`` failed (after a CA parity
error on an MRS of the power-up sequence, an MR5 reached rank 0 where MR0
was due), so it is not in the release. A trace showed the copies placing
the power-up sequence at half its rate, which moved the parity freeze
ahead of the MR0 of rank 0, and the testbench's DDR4 model accepting a
restart only on the rank that saw the parity error.

``scd_datapath`` had grown from 108,314 cells on the tree before the
channel halt to 147,359 on the tree with the release queue in flops. The
line queue of the read tag tracking (``u_tag.u_line``) alone took 55,885
cells and its tag information (``u_tag.u_info``) 27,675. The unit missed
the slow corner by 63.0 ps at 8 endpoints (252.6 ps in all), each reached
from a port. The worst path (43 levels) started at the discard time from
the error unit (``rd_discard_since``), passed the tag walk
(``u_tag.u_walk``) and ended at the kind field of the ECC output register
(``u_rd.out_kind_reg``). No path that started at a register failed. Section
7.1 gives the changes made since for this path and for the queue. On the
tree before the channel halt the worst path ended at ``fwd_ready`` with
+416 ps, and the read word inputs reached the same kind field with +605 ps.

On the tree with the record registers of the read tag walk,
``scd_datapath`` has 112,790 cells and 25 macros and closes both corners.
The worst path at the slow corner (+302.5 ps, 28 levels) starts at a read
word valid (``s_rword_valid[0]``), passes a copy of the walk and ends at
the count of the read release queue (``u_tag.u_line.count_reg``). Worst
hold before clock tree synthesis is +38.9 ps at the slow corner and
+19.3 ps at the fast corner. The timing step of ``make synth`` also
reports the worst register-to-register path of each corner, which the port
budgets can hide. The table below gives it for ``scd_datapath``.

======  ============  ======  ==========
Corner  Slack         Levels  Delay
======  ============  ======  ==========
WC      +372.2 ps     43      2,009.8 ps
BC      +1,470.0 ps   44      977.7 ps
======  ============  ======  ==========

At the slow corner this path starts at the walk pointer
(``word_ptr_reg``), passes a buffer tree of five levels and the compares
with the tail pointer that tell whether the head and next records exist,
runs through a copy of the walk and ends at the same queue count. Before
the record registers the walk pointer selected the head and next records
from the record store, through a buffer tree of ten levels and a select of
about five, ahead of the walk.

The worst path of ``scd_axi_port`` runs from ``rret_slot`` through the
bypass decision into ``has_pred_reg``. The R outputs are driven by the R
register and are not among the 1,000 worst endpoints.

The whole design was synthesized at full size (two ranks, 64 read and 48
write entries) with ``make synth NUM_CORES=2`` and the same constraints, on
the tree with the read run limit, the run hold of the read tag walk, the
wake order of the alert recovery and the PROBE clear of a training stop,
before the release queue of the read tag walk became an ``scd_fifo`` and
before the halt of training and drift. It maps every module above 2,000
gate equivalents on its own. Synthesis took 114 min on the shared machine
beside a layout, the long proofs and simulations (46 min and a peak of
3.3 GB on an earlier tree). The table below gives the result.

==================  =======================  ============  ============
Design              Cells                    Slack, slow   Slack, fast
==================  =======================  ============  ============
``scd_top``         860,002 and 57 macros    +88.6 ps      +964.3 ps
==================  =======================  ============  ============

No endpoint fails at either corner, and the cells and macros take
122,870.8 um2. The worst path (50 levels) starts at the walk pointer of
the read tag records and ends at the count of the read release queue,
through a buffer tree of ten levels that the pointer's fanout into the
16-line queue needs before placement. The table below gives the worst
path between units.

=================  =================  ==========  =========  ======
From               To                 Endpoints   Slack      Levels
=================  =================  ==========  =========  ======
``u_datapath``     ``u_datapath``     172         +88.6 ps   50
(top)              ``u_sched``        118         +355.6 ps  43
``u_sched``        ``u_sched``        35          +391.0 ps  38
(top)              ``u_bank``         674         +416.4 ps  40
``u_axi_port0``    ``u_axi_port0``    1           +500.2 ps  34
=================  =================  ==========  =========  ======

The timing script of that run put every cell whose path begins with a
module that synthesis kept apart (``u_err/``, ``u_init/``) under (top),
which has since been fixed. The worst path into the scheduler starts at
the parity window register of ``scd_err`` and ends at the pending count of
the write queue summary, and the worst path into the bank unit starts at
the redo queue head of ``scd_init``.
The earlier whole-design run (865,760 cells, +6.7 ps) had its worst path
from that redo queue head through the bank unit's placement and the
scheduler's issue into the write queue's pending count. Worst hold before
clock tree synthesis is +35.9 ps at the slow corner and +14.9 ps at the
fast corner.

The release tree was synthesized whole with ``make synth NUM_CORES=4``
(29 minutes of synthesis at 3.7 GB). The table below gives the result and
the worst path between units.

==================  =======================  ============  ============
Design              Cells                    Slack, slow   Slack, fast
==================  =======================  ============  ============
``scd_top``         854,958 and 72 macros    +351.9 ps     +964.3 ps
==================  =======================  ============  ============

=================  =================  ==========  =========  ======
From               To                 Endpoints   Slack      Levels
=================  =================  ==========  =========  ======
``u_datapath``     ``u_datapath``     64          +351.9 ps  45
``u_init``         ``u_bank``         776         +405.6 ps  42
``u_sched``        ``u_sched``        48          +415.4 ps  36
``u_init``         ``u_sched``        112         +425.1 ps  46
=================  =================  ==========  =========  ======

The worst path starts at the walk pointer of the read tag records and
ends at the read done flag of the output stage (``u_rd.rd_done_valid``),
and it is also the worst register-to-register path (+1,472.9 ps at the
fast corner). Hold before clock tree synthesis is +35.9 ps at the slow
corner and +14.9 ps at the fast corner, and the cells and macros take
122,249.3 um2. The design meets the 250 ps margin before placement.

The release tree before the tag record registers of section 7.1 was
synthesized whole with ``make synth NUM_CORES=3`` (50 minutes of
synthesis at 3.7 GB, beside unit runs and simulations). The table below
gives the result and the worst path between units.

==================  =======================  ============  ============
Design              Cells                    Slack, slow   Slack, fast
==================  =======================  ============  ============
``scd_top``         854,107 and 72 macros    +11.3 ps      +964.3 ps
==================  =======================  ============  ============

=================  =================  ==========  =========  ======
From               To                 Endpoints   Slack      Levels
=================  =================  ==========  =========  ======
``u_datapath``     ``u_datapath``     148         +11.3 ps   49
``u_init``         ``u_bank``         692         +405.6 ps  42
``u_sched``        ``u_sched``        48          +415.4 ps  36
``u_init``         ``u_sched``        112         +425.1 ps  46
=================  =================  ==========  =========  ======

The worst path runs from the walk pointer of the read tag records into the
count of the read release queue, which the tag record registers cut
(+372.2 ps register to register in ``scd_datapath`` alone). Hold before
clock tree synthesis is +35.9 ps at the slow corner and +14.9 ps at the
fast corner. The whole design has not been synthesized with the tag record
registers.

A second whole-design run (``make synth NUM_CORES=4``, about 45 minutes of
synthesis beside unit runs) was made on a tree with the register-file
release queue, the registered discard start and the write queue changes
of section 9, but also with the registered maintenance copies of
``scd_bank`` that the release does not have, and before the port
preference of the read pick and the tag record registers. It gave 838,226
cells and 72 macros (120,576.9 um2) with +65.9 ps at the slow corner and
+964.3 ps at the fast corner. Its worst path (52 levels) starts at the
tFAW history pointer of a rank in ``scd_bank`` (``faw_ptr_reg``), runs
through the activate legality and the accepts into the scheduler and ends
at the merge count of ``u_sched.u_issue.u_merge``. The read release queue
count was next (+86.5 ps, 48 levels, from the walk pointer), which the
tag record registers of section 7.1 address. The bank to scheduler path
is not yet cut.

The read release queue of ``scd_datapath_tag_line`` keeps its lines in a
register file behind the RAM wrapper (section 7.1), so the flow's memory
limit (``SYNTH_MEMORY_MAX_BITS``) is back at 4,096 bits, the size above
which the wrapper maps an array to macros. The runs above were made with
the queue in flops and the limit at 10,368 bits. The ``scd_datapath`` row
above includes the register-file queue, the walk per discard outcome and
the record registers (section 7.1). The other ``scd_datapath`` figures of
this section, and the whole-design run, are those of the flop queue. The
registered discard start of the error unit has not been synthesized.

5 Bus Direction
===============

The bus direction of the scheduler (data bus use, section 2) is decided from
registered values, so that it stays off the column and activate picks. The
table below lists its registers.

=====================  ======  ===============================================
Register               Width   Contents
=====================  ======  ===============================================
``write_mode_reg``     1       The bus is in the write direction
``drain_reg``          1       A drain started at SCH0.WR_HI
``tail_reg``           1       The drain is in its last TAIL_LINES writes
``write_stuck_reg``    1       No write had an activate candidate or an open
                               row, previous clock
``run_reg``            4       Column commands since the turn, up to MIN_RUN
``stall_reg``          5       Clocks without a column command, up to
                               STALL_LIMIT
``late_turn_reg``      1       Queue that takes the next tie between a late
                               read and a late merge read
``act_turn_reg``       1       Queue that takes the next activate tie between
                               a late read and a late merge read
``act_tie_reg``        1       The activate shown was such a tie
``act_queue_reg``      1       The activate shown came from the write queue
=====================  ======  ===============================================

The miss summaries of the previous clock (``rq_miss_reg``, ``wq_miss_reg``)
keep a queue off the bus direction from opening a row in a bank where the
bus direction has a pending miss.

6 Training Sequencer
====================

The training sequencer is split into the modules listed below. The state
codes are kept in ``scd_train_defs.vh``.

======================  =======================================================
Module                  Contents
======================  =======================================================
``scd_train_seq``       State, step and rank, maintenance request, tap write
``scd_train_cmd``       Command and next state of every request state
``scd_train_mode``      Mode-register opcodes of the steps
``scd_train_sample``    Samples of a point, outstanding training reads
``scd_train_result``    Walk of the result registers and the PDA devices
======================  =======================================================

``scd_train_seq`` keeps ``mode_on_reg`` set from the placement of a WLVL,
GATE or DESKEW entry MRS until its exit MRS is placed. A restart that finds
it set goes to ``ST_EXIT`` with ``redo_reg`` set, and the wait after that
exit returns to ``ST_PREA`` in place of ``ST_RESULT`` or ``ST_PAUSE``. The
VREF step is left out, because VREFDQ training mode takes a PREA.

Results are stored at the end of the last sweep of a step, or of the write
centering part of the VREF step (``sweep_last``). In write centering, that
is the sweep after which no retry (``retry_more``) and no VREFDQ search code
(``search_more``) is left. ``search_reg`` holds the search code, and the
entry MRS after a pause or restart sets it in place of the copy's value. Each tracker of
``scd_train_win`` has a ``hold`` input, and ``scd_train_sweep`` holds the
trackers of the lanes and bits already accepted through the later sweeps
and restarts of the step, so their results are still there at the last
sweep. The failure codes of the step are replaced in the same clock rather
than cleared when the step starts. A step that ends early therefore leaves
TRN_LANE, TRN_RDQ and TRN_FAIL as they were before it.

The halt reaches training and drift as ``halt``, which ``scd_top`` drives
from ``err_flush`` or ``err_close``. It rises only after the freeze, so the
bank unit never sees the requests that the two units then withdraw.
``scd_train_seq`` takes the halt (``halt_take``) in any state of an open
step once no tap write is open. It drops its request, clears the mode,
pause, redo, restart and retry state, and walks every result of the step's
kind through ``ST_RESULT`` with ``halting_reg`` set, as it does for failed
lanes. A halt in ``ST_CLEAR``, ``ST_NEXT`` or ``ST_ADVANCE`` has no step
taps to restore. ``ST_HALTED`` follows, with TRAIN_BUSY and TRAIN_DONE
clear, step WLVL and rank 0, until ``halt`` falls in the clock after
``init_restart``. The rise of ``init_done`` at the end of the
re-initialization then starts boot training. A start request pending at the
halt is dropped, and the register unit ignores CTRL.TRAIN_START while
``halted`` is high.

7 Read Return Pipeline
======================

The word walk of the data path decides in one clock whether a line is
complete and may be released. After the DFI input register the line
passes two registers on its way to R, the ECC output register of the data
path and the R register of its port. The table below gives the clock of
each step for a line whose fourth word reached the DFI inputs
in clock ``k``.

=========  =====================================================================
Clock      Step
=========  =====================================================================
``k``      Fourth word at the DFI inputs
``k + 1``  Word walk, release, DBI removal and SECDED decode, ECC output register
``k + 2``  ``rret_valid``, ROB write, and the bypass into the R register
``k + 3``  First R beat on ``s_axi_rvalid``
=========  =====================================================================

The R register adds one clock to the idle read. With it, ``target_latency``
measured 11.5 clocks beyond CL for the first R beat of an idle page-hit read
(default build), within the limit of 12.

7.1 Word Walk and Release
-------------------------

The word walk checks each of the four phases of a clock against the head
and next read records. The window compares of both records (first word
due, start window open, start window closed) are made for every phase
ahead of the walk, so the walk only steers between their results and
carries the burst count and the record select from phase to phase.

The line data does not wait for the walk. Only the head can complete a
line, and its remaining words are contiguous from phase 0, so the window
of four words that forms the line follows from ``count_reg`` alone (the
line ends at phase ``3 - count_reg``). The released line is the queue head
when an older record waits (``rel_exists``) and the window otherwise. Both
selects are registers, so the words reach DBI removal and the SECDED
decode in parallel with the walk, and only ``rel_valid`` depends on the
walk.

The line queue holds 16 lines of 648 bits, enough for the longest parity
window (15 clocks) at one read per clock. The lines are kept in a
register file behind the RAM wrapper (``u_store``), which maps it to 15
``fakeregfile_32x46`` macros side by side, and the two oldest lines are
also kept in a head stage of two flop lines, selected by the low bit of
the read pointer. The head is therefore read in the clock of its pointer,
as from flops, and the release timing seen by the rest of the data path
is that of a flop queue. The line at the write pointer is written in every
clock in which the queue has room, into the head stage while fewer than
two lines wait and into the register file otherwise. A push only moves the
pointer, so the late push decision drives no data enable. A pop refills
the freed stage line in the next clock with the line two places behind the
old head, which the register file reads in the clock of the pop from an
address of registers alone. When exactly two lines wait, that line is the
one written in the clock of the pop, so it is also copied into
``fill_line_reg`` and taken from there. The table below lists the
registers of the queue.

===================  ======  ================================================
Register             Width   Contents
===================  ======  ================================================
``wr_ptr_reg``       4       Write pointer
``rd_ptr_reg``       4       Read pointer, the head line
``count_reg``        5       Lines waiting
``stage0_reg``       648     Head stage line at an even pointer
``stage1_reg``       648     Head stage line at an odd pointer
``fill_line_reg``    648     Line written while exactly two lines wait
``fill_reg``         1       A pop in the previous clock, refill the stage
``fill_bypass_reg``  1       Refill from ``fill_line_reg``
===================  ======  ================================================

A line that ends in phase 3 never takes the bypass, and because only a
burst that starts in phase 0 ends there, that choice also follows from
``count_reg``. The check of the word after a completed line adds one term
to two fault conditions of the walk and one register for the phase 3 case.

The discard of the error unit (``rd_discard_since``) arrives late in the
clock and is compared with the issue times of the head and next records.
Rather than wait for those compares, the walk is built four times
(``g_walk``), once for each outcome of the two compares, with the held
discard marks of the records in each copy, and the compares only select
the result. The discard rules are those of the single walk, and the path
from the discard time passes a compare and a four-way select instead of
the walk.

The discard start itself leaves the error unit from a register
(``discard_since_reg`` of ``scd_err_seq``). A discard is raised only while
the recovery sequence is idle, where the start is the current time less
PAR_WIN, so the register is loaded in every clock with the time of the
next clock less the PAR_WIN of the next clock (``cfg_par_win_next`` of
``scd_err_regs``, which includes a register write in this clock). The data
path therefore sees the same start in the same clock as before, and the
error checker asserts it at every discard.

A line whose next CK holds a word does not take the bypass either,
because its run has not ended. That CK also follows from ``count_reg``, so
the choice needs only the word valids. Lines enter the queue and leave it
in record order, so the held lines of the open run are those from the
record pointer ``open_ptr_reg`` on. In the clock in which a completed burst
is followed by a CK without a word (``run_close``), the pointer moves to
the first record not yet walked, which closes all held lines together.
After a burst that ends in phase 3 that CK is phase 0 of the next clock,
which ``line_end_reg`` carries, and no line can complete in that clock. A
record dropped at the pointer moves it by one, so the pointer stays between
the release and walk pointers, and the oldest record is held when the two
are equal. A queued line leaves once its parity window has passed and its
run is closed or closes in the same clock. The lines of a run therefore
return in issue order, one per clock, from the clock in which the run's
last line could return on its own, and an isolated line keeps the latency
of section 7. The table below lists the registers of the run hold.

==================  ===========  ==============================================
Register            Width        Contents
==================  ===========  ==============================================
``open_ptr_reg``    6            First record of the open run, a record
                                 pointer with its wrap bit
``run_open_reg``    1            The current run holds a kept line
``line_end_reg``    1            A burst of such a run ended in phase 3 of the
                                 previous clock
==================  ===========  ==============================================

While ``run_open_reg`` is set, a word in the CK after a completed burst
that starts no burst is reported even where a discard would hide it, and so
is a started burst of a discarded read that breaks off. Both show that the
run may have been taken one CK early, and the fault drops every line of it.
The walk carries one more bit for this (``run_held``), and ``run_close``
joins ``complete`` with one word valid, as the adjacency check that it
replaces did, so the release decision gains no level.

The bank unit places at most ``SCD_RD_RUN`` (12) reads in one run, so the
16 places of the queue hold every held line. A line that finds the queue
full all the same is not written, and its read is reported as LATE in the
next clock, like a read that finds all 32 records in use. That fault
discards every outstanding read, so no held line is delivered unchecked.
The bound checker asserts that the queue never overflows, that no line
leaves before the close of its run and that ``open_ptr_reg`` stays between
the release and walk pointers.

The records are bounded the same way. ``rd_tag_full`` and ``rd_tag_one``
are registered from the record pointers, the issue stage and the read on
the slot bus, and the release of the same clock only selects between two
compares formed ahead of it. The bank unit forms its hold from them and
from the reads it placed in the current and last clock, registers it and
clears the read run mask with the register. No path then runs from the data
path to the accept outputs of the bank unit, and the scheduler's repick
through ``rank_rd_none`` covers a refused read. Because the register delays
the hold by a clock, both flags are raised one record earlier than the
count alone would need (Unit Interfaces, section 10).

The walk carries a flag beside the burst count that the burst started after
its first CK. The equality compares with the first CK of both records are
made per phase ahead of the walk, like the window compares. A burst that
starts directly behind a kept line with the flag set is a GAP of that
line, and the rank, tag and source of a line that ends in phase 3 are
registered for the check in the next clock.

The walk reads the head and next records from registers rather than from
the record store at the walk pointer, so the pointer's select of the
records is off the walk path. In every clock both registers are loaded
with the records at the walk pointer of the next clock, which has moved by
0, 1 or 2 records (``ends``). The candidates are the two registers
themselves and the records two and three places ahead of the pointer,
which are read from the store in the clock before, from the pointer
register alone. A candidate whose slot is written by the issue stage in
the same clock takes the issue data instead, and under reset the
registers take the first two records, because the pointers return to
zero. The discard marks of the two records are carried in the same way,
with the discards and faults of the clock applied. The registers therefore
equal the stored records at every clock, which the bound checker asserts,
and the walk's results and timing are those of the read from the store.
The table below lists the registers.

===================  ======  ===============================================
Register             Width   Contents
===================  ======  ===============================================
``head_rec_reg``     47      First and last CK, issue time, rank, source
                             and tag of the head record
``next_rec_reg``     47      The same fields of the next record
``head_marked_reg``  1       Discard mark of the head record
``next_marked_reg``  1       Discard mark of the next record
===================  ======  ===============================================

7.2 ECC Output Register
-----------------------

The data registers of the ECC output stage (``rret_data``, ``rret_port``,
``rret_slot``, the ECC flags and syndromes, and the raw training data) are
loaded from the released line in every clock in which a release is
possible (``rel_busy``). ``rel_busy`` is set when the parity window of the
oldest unreleased record has passed and either that record holds a line in
the queue or, with no older record waiting, a read word arrives. It is
computed from registers, the read word valids and ``err_now``, and every
release falls in a clock with ``rel_busy``. The valid registers
(``rret_valid``, ``rd_done_valid``, the merge push and ``mrd_valid``)
follow the walk.

A forward or failed read takes the output register only in a clock
without ``rel_busy``, and a forward whose buffer data lands in a clock with
``rel_busy`` waits in the hold register. ``fwd_ready`` is withheld while
forward data is in flight and a read word arrives or an older record waits
(``word_busy``), which covers ``rel_busy`` without the parity window
compare. The merge push data is the ECC output register, and its valid is
registered beside it.

7.3 Port R Register
-------------------

Each port drives R from its own register (``r_valid_reg``, ``r_beat_reg``).
A beat enters it when it is free or taken in that clock and nothing older
waits, and enters the two-beat hold queue otherwise. A beat is issued from
the ROB only while the R register, the hold queue and the stage register
together hold at most two beats, so R may stall at any time without loss,
and a port with R always ready sends one beat per clock.

The pick of the next burst reads registers only. A line written in a
clock makes its burst ready in the next clock. With no burst picked and
no beat staged or held, the line that completes a burst at its first slot
is bypassed. Its first beat enters the R register from the data path
register in parallel with the ROB write, and the burst continues from the
ROB. The table below lists the registers of the port's return path.

=====================  =========  ============================================
Register               Width      Contents
=====================  =========  ============================================
``stage_valid_reg``    1          ROB read in flight
``r_valid_reg``        1          R beat on show
``r_beat_reg``         BEAT_W     RID, RDATA, RRESP and RLAST on show
``u_hold_fifo``        2 beats    Beats that R has not taken, oldest first
=====================  =========  ============================================

A new burst of an ID records the tail burst of that ID as its predecessor
whether or not the tail retires in the same clock, and only ``has_pred`` is
cleared for a retiring predecessor, so ``pred_reg`` does not wait for the
issue decision.

7.4 Tag Walk Modules
--------------------

The read tag walk (``u_tag``) is split into the modules of the table
below, one per file, each below 750 lines.

===========================  ==================================================
Module                       Content
===========================  ==================================================
``scd_datapath_tag``         Read records, run hold, release decision, record
                             update and fault report
``scd_datapath_tag_issue``   Word-stage clock, read command capture, discard
                             rules and issue stage
``scd_datapath_tag_walk``    Window compares and the word walk over the four
                             phases, one instance per discard outcome
``scd_datapath_tag_line``    Line assembly and the 16-line release queue in a
                             register file with a two-line head stage
``scd_datapath_tag_info``    Request information tables and the released line
                             lookups
===========================  ==================================================

8 Place and Route
=================

Each unit is placed and routed alone on ASAP7 by the stock OpenROAD flow,
from the configuration and constraints that synthesis uses, at 2,500 ps.
``make pnr`` runs the units of ``PNR_TOP`` one after the other, by default
``scd_err`` and ``scd_dfi``, the two units under 40,000 cells, which are
placed whole. Each unit goes through synthesis, floorplan, placement, clock tree synthesis, global and detailed routing and
fill, and the routed layout is then checked. The run fails when any check
of any unit fails or cannot be evaluated.

.. code-block:: sh

   make pnr NUM_CORES=3                  # scd_err and scd_dfi
   make pnr PNR_TOP=scd_err NUM_CORES=3

The layouts go to ``build/pnr``, one folder per unit under ``results``,
``reports`` and ``logs``. A run at reduced size adds ``PNR_PARAMS``, the
parameter and value pairs of the unit, and goes to its own ``reduced``
folder, so it does not overwrite the full-size layout.

.. code-block:: sh

   make pnr PNR_TOP=scd_bank PNR_PARAMS="RANKS 1 BANKS_PER_GROUP 2" NUM_CORES=3

8.1 Flow Settings
-----------------

The flow keeps its defaults except for the settings in the table below.
Every port keeps the input and output delays of the synthesis constraints,
30 % of the period as maximum, and as minimum 50 ps on inputs and -20 ps on
outputs (a 20 ps receiver hold), taken at the reference flop of section
8.1.1 in every unit.

======================  ==========  ==========================================
Setting                 Value       Reason
======================  ==========  ==========================================
``CORE_UTILIZATION``    40 %        Room for hold buffers and routing
``PLACE_DENSITY``       0.60        Platform default, kept
``MACRO_PLACE_HALO``    2 um        Register file macros of ``scd_dfi``
``HOLD_SLACK_MARGIN``   20 ps       Margin for extraction after routing
======================  ==========  ==========================================

Hold is repaired after clock tree synthesis and again after global routing
against the estimated wires. The 20 ps margin covers the difference
between those estimates and the extracted parasitics of the sign-off
timing.

8.1.1 Port Reference
^^^^^^^^^^^^^^^^^^^^

A register of a neighbouring block hangs on the same balanced clock tree
as the registers of the unit, so it launches an input and captures an
output late by the insertion delay of that tree. The constraints model
this with a reference flop in every unit. Its port delays are taken
against the clock at that flop (``-reference_pin``), which after clock
tree synthesis carries the insertion delay of the unit's own tree at each
corner, and which is the ideal clock at the port before the tree is built.

The reference flop is the first flop of the synthesized netlist in name
order, RAM macros left out, so one rule serves every unit. On a balanced
tree its arrival differs from that of any other flop by no more than the
skew of the tree. ``syn/cts_latency.tcl`` reports the arrival range of a
built tree with the commands below.

.. code-block:: sh

   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/config.mk WORK_HOME=$PWD/build/pnr \
     FLOW_VARIANT=probe SYNTH_TOP=scd_dfi NUM_CORES=2 SKIP_CTS_REPAIR_TIMING=1 cts
   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/config.mk WORK_HOME=$PWD/build/pnr \
     FLOW_VARIANT=probe SYNTH_TOP=scd_dfi run RUN_SCRIPT=$PWD/syn/cts_latency.tcl \
     RUN_LOG_NAME_STEM=4_2_cts_latency

The table below gives the clock arrival at the flops of three trees
measured that way (earliest arrival at the fast corner, latest at the slow
corner, in ps), and the flop nearest the mean arrival at both corners.

===============  =====  ===================  ===================  ====================================================
Unit             Flops  BC mean (range)      WC mean (range)      Flop nearest the mean
===============  =====  ===================  ===================  ====================================================
``scd_dfi``      4,613  210.5 (199.8-226.1)  336.5 (323.3-354.8)  ``u_rd.m_rword_data[31]$_DFF_P_``
``scd_drift``    1,296  105.8 (98.5-111.6)   183.9 (173.5-191.2)  ``g_lane[5].u_lane.best_length_reg[2]$_SDFFE_PP0P_``
``scd_arb_map``  667    138.7 (107.6-155.1)  214.4 (178.6-235.8)  ``wdb_wr_data[44]$_DFFE_PP_``
===============  =====  ===================  ===================  ====================================================

A fixed source latency on a virtual clock does not fit both corners,
because one SDC serves both and the ``scd_dfi`` tree is 126 ps slower at WC
than at BC. It was timed on the ``scd_dfi`` tree before repair, with the
earliest BC arrival (199.8 ps) as early latency and the latest WC arrival
(354.8 ps) as late latency: 789 input endpoints failed hold at WC (worst
-98.5 ps) and 1,446 output endpoints at BC (worst -64.2 ps). A network
latency would not survive in any case, because ``set_propagated_clock``,
which the flow applies to every clock after the tree is built, removes
it, and ``-network_latency_included`` only leaves out the latency that an
ideal clock would add. The table below compares the worst hold slack of the port paths on
that tree before repair.

========================  ================  ================  ================  ================
Port delays taken at      Inputs WC         Inputs BC         Outputs WC        Outputs BC
========================  ================  ================  ================  ================
Clock port                -298.3 (4,011)    -189.1 (4,337)    +464.3            +290.6
Virtual clock, latency    -98.5 (789)       +10.7             +109.5            -64.2 (1,446)
Reference flop            +18.7             +21.6             +147.2            +80.0
========================  ================  ================  ================  ================

The slack is in ps, with the number of failing endpoints in parentheses.
On the ``scd_arb_map`` tree the clock port reference gives the failure of
its second run again (inputs -99.4 ps at WC, 626 endpoints), and against
its reference flop no port path fails hold (worst +64.1 ps, outputs at
BC).

8.2 Checks
----------

The checks below are made on the routed layout (``5_route.odb``) by
``syn/pnr_check.tcl``, and on its netlist by ``syn/pnr_xreset.sh``.

=========================  ====================================================
Check                      Pass rule
=========================  ====================================================
Unrouted nets              No signal net with two or more pins lacks a wire
Router DRC                 Last violation count of the detailed router is 0
Setup slack, WC and BC     Worst slack at least 0, extracted parasitics
Hold slack, WC and BC      Worst slack at least 0, extracted parasitics
Reset from X               No control output bit X or Z after reset
=========================  ====================================================

Timing uses the parasitics that OpenRCX extracts with the platform's rules,
with propagated clocks. The slow corner (WC) reads the SS libraries and
the fast corner (BC) the FF libraries, with the Liberty views of the RAM
macros at both. A corner without any timed path, or a missing extraction
rule file, fails its checks. Every check's value and result is written to
``reports/asap7/<unit>/base/pnr_check.txt``, with the worst failing paths
by start and end point, and full reports of the worst setup and hold paths
are written beside it.

For the reset check the routed netlist is simulated in Icarus with the
ASAP7 cell models and models of the RAM macros. Every register and RAM
starts at X, every input other than the clock is held at 0 and ``rst_n``
is held low for 16 clocks. Every output bit is then sampled on each of the
next 8 clocks. A control output (valids, readies, DFI command and control,
APB, interrupts and status) must be 0 or 1 on every sample. A payload
output may be X while its valid is 0, because the datapath stage registers
behind it have no reset, and the script then lists it by name. A payload
output that is X while its valid is 1 or X fails the check. The payload
outputs are the R and B channel fields of an AXI port (``s_axi0_rdata``
belongs to ``s_axi0_rvalid``) and every output that extends the name of a
``_valid`` or ``_en`` output without that suffix, the longest such name
taken (``m_wbeat_mask_n`` belongs to ``m_wbeat_valid`` and ``wdb_wr_data``
to ``wdb_wr_en``).

The reset check was also run on the synthesized netlists (``1_2_yosys.v``)
of every unit of the current tree, each from ``make synth
SYNTH_TOP=<unit>``, and on the synthesized netlist of the whole design. The
table below gives the results.

=======================  =======  ======  ==========================================================
Netlist                  Outputs  Result  Payload outputs X while the valid is 0
=======================  =======  ======  ==========================================================
``scd_err``              45       Pass    None
``scd_dfi``              22       Pass    None
``scd_refresh_pm``       13       Pass    None
``scd_ecc_log``          4        Pass    None
``scd_scrub``            4        Pass    None
``scd_init``             14       Pass    None
``scd_regs``             28       Pass    None
``scd_arb_map``          23       Pass    ``wdb_wr_data``, ``wdb_wr_mask``
``scd_drift``            16       Pass    None
``scd_bank``             23       Pass    None
``scd_train``            24       Pass    None
``scd_axi_port``         18       Pass    ``m_line_data``, ``s_axi_bid``, ``s_axi_bresp``
``scd_datapath``         33       Pass    12: ``m_wbeat_*``, ``mrd_*``, ``rret_*``, ``*_done_entry``
``scd_sched``            30       Pass    None
``scd_top`` (section 4)  76       Pass    24 outputs, the R and B fields of the four ports
=======================  =======  ======  ==========================================================

The rows of ``scd_bank``, ``scd_datapath`` and ``scd_sched`` were run
again on the unit netlists of section 4 that section 8.5 puts on gates,
with the same result. Their checks took 18 s, 33 s and 75 s, at 0.6, 1.5
and 2.6 GB. The whole-design netlist is the one of section 4. Its check
took 4 min 21 s in Icarus; on the netlist of an earlier tree, with the
same result, the peak was 8.5 GB.

With ``rst_n`` held high from the start instead, 296 output samples of
``scd_err`` stay unknown, among them ``m_mnt_valid``, so the check does see
an unknown control output.

.. code-block:: sh

   bash syn/pnr_xreset.sh build/pnr/results/asap7/scd_err/base/1_2_yosys.v scd_err build/pnr/xreset_synth

The platform's register file models do not compile in Icarus, so the check
uses ``syn/scd_asap7_macro_sim.v``. Its macros hold ``rdata_out`` while
``ren_in`` is low, as the RAM wrapper assumes, take the write mask, and
turn the array or the read word to X on an unknown enable or address.

8.3 Results
-----------

The layouts taken with the port model of section 8.1.1 in every unit are
given in the README (Layout). The figures of this section were taken with
the port delays at the clock port in every unit but ``scd_dfi``,
``scd_drift`` and ``scd_arb_map``, and on earlier RTL where the text says
so.

The units in the table below passed ``make pnr`` at full size, the first
three with ``NUM_CORES=3``, one after another, on a machine shared with
simulator builds, on earlier RTL than the layouts of the README. Each has every net
routed, no router DRC violation, setup and hold met at both corners with
extracted parasitics, and every output known after
a reset from X of its routed netlist. The slack columns give the worst
setup and hold slack of ``pnr_check.txt``.

==================  ======  =========  ===========  ========  ========  ========  ========  =======
Unit                Cells   Area       Utilization  Setup WC  Hold WC   Setup BC  Hold BC   Flow
                            (um2)                                                           time
==================  ======  =========  ===========  ========  ========  ========  ========  =======
``scd_refresh_pm``  2,897   339.1      41.2 %       +96.3     +27.8     +589.6    +37.4     20 min
``scd_ecc_log``     2,975   397.7      41.8 %       +275.6    +29.9     +641.4    +34.9     28 min
``scd_scrub``       2,644   291.6      43.3 %       +592.4    +22.3     +818.0    +33.5     61 min
``scd_init``        3,790   450.0      45.6 %       +670.4    +23.9     +848.1    +31.8     39 min
``scd_regs``        19,131  2,427.9    43.4 %       +486.4    +79.0     +832.4    +45.8     126 min
``scd_drift``       11,607  1,513.8    41.3 %       +266.3    +74.9     +652.2    +37.8     92 min
==================  ======  =========  ===========  ========  ========  ========  ========  =======

The cell count and area are those of the standard cells without tap and
fill cells, and the slack is in ps. None of these units holds a RAM
macro. ``scd_drift`` is the only one laid out with the reference flop of
section 8.1.1, with ``NUM_CORES=2`` while the layouts of ``scd_dfi`` and
``scd_arb_map`` ran beside it. It needed no hold buffer after clock tree
synthesis or global routing, and its detailed routing ended with no
violation after 2,845 in the first iteration. ``scd_init`` and ``scd_regs`` were run with ``NUM_CORES=2`` on the
tree before the channel halt and the PDA wait of the initialization unit,
which have changed their RTL since (39 and 14 lines), and have not been
laid out again. The first run of ``scd_arb_map`` stopped in pin placement
(PPL-0024): its 3,619 pins need a die edge of 347 um, and the core at 40 %
utilization gave 255 um, so ``syn/config.mk`` sizes its core at 20 %.
The second run, at 20 %, stopped in clock tree synthesis with RSZ-0060:
654 endpoints failed hold after the clock tree (worst -99.4 ps, at
``info_wr_slot`` and ``wdb_wr_mask`` registers fed from the ports), and the
repair reached its limit after 3,438 buffers. The first ``scd_dfi`` run
failed the same way (5,548 buffers, the read word inputs
``u_rd.m_rword_data`` still 246.6 ps short of hold, 4,602 endpoints
failing by up to 298 ps). Both came from the 50 ps minimum input delay
taken against the clock at the port while the capturing registers see the
clock after its tree, which section 8.1.1 replaces with the reference
flop.

With the reference flop, the second run of ``scd_dfi`` and the third of
``scd_arb_map`` passed clock tree synthesis and global routing. Neither
finished detailed routing, so neither is a pass and the checks of section
8.2 have not run on them. The table
below gives their figures after global routing, with estimated wires,
the slack being the worst of both corners.

=================  =========  ===========  ============  ===========  ===========
Unit               Instances  Utilization  Hold buffers  Setup        Hold
=================  =========  ===========  ============  ===========  ===========
``scd_dfi``        27,766     43.0 %       45            +438.3 ps    +29.2 ps
``scd_arb_map``    17,182     23.1 %       0             +211.6 ps    +53.9 ps
=================  =========  ===========  ============  ===========  ===========

The instance counts include the 15 macros of ``scd_dfi`` and the hold
buffers, which were inserted after clock tree synthesis for 38 endpoints
of ``scd_dfi`` inside the 20 ps margin. The detailed router of ``scd_dfi``
ended without a message at 10 % of its second iteration, after 9,566
violations at the end of the first, while it held 8.6 GB of the shared
23 GB machine beside the CI builds, most likely stopped for memory, so
``scd_dfi`` is a layout miss after two runs. ``scd_arb_map`` was stopped in its first iteration
(2,645 violations at 60 %), when the three detailed routers together held
15.6 GB of the shared machine, to leave memory for the other two.
``scd_arb_map`` therefore has no routed layout after three runs.

Two runs of ``scd_err`` were made and neither finished, so its layout is
listed as a miss with the best figures below. The first run took 14
minutes with ``NUM_CORES=3`` from synthesis through clock tree synthesis,
and global routing took 21 minutes, 17 of them in pin access. Detailed
routing repeats the pin access and then ran with about 1.1 cores. Its
first iteration ended after 85 minutes with 9,050 violations (most of them
end-of-line keep-out on M2) left for the later iterations to repair, and
the run was stopped in the second iteration, so the checks of section 8.2
have not run on a routed layout of ``scd_err``.

================  =========  ==========  ===========  ===========  ===========
Unit              Instances  Die (um)    Utilization  Setup        Hold
================  =========  ==========  ===========  ===========  ===========
``scd_err``       24,532     88.5 x      41.0 %       +214.5 ps    +39.9 ps
                             88.5
================  =========  ==========  ===========  ===========  ===========

The ``scd_err`` instance count is that after clock tree synthesis, with
its 1,397 hold buffers, and the slack is the worst of both corners after
global routing, with estimated wires.

A second run of ``scd_err`` with ``NUM_CORES=4``, on a machine shared with
many simulator builds, took about 2 h 20 min from synthesis through clock
tree synthesis and 35 minutes of global routing. After global routing the
cells took 5,107 um2 at 41 % utilization, with a worst setup slack of
+93.2 ps at the slow corner and a worst hold slack of +49.8 ps at the fast
corner (estimated wires). Its detailed routing reported 12,783 violations at
60 % of the first iteration after 27 minutes and was stopped there, before
it finished, to free the machine.

After clock tree synthesis 1,407 endpoints failed hold by up to 142 ps
before repair. The endpoints that the repair reported were registers of
``u_regs`` (``cfg_*``), ``u_hist``, ``u_seq``, ``u_rd`` and the alert synchronizer. The repair closed them with 20 ps margin at a cost of 3.5 % of the cell area and no
setup violation. Global routing reported no setup or hold violation at
either corner after its own repair.

The fast-corner (FF) libraries of the platform hold combinational arcs on
the XOR2, XNOR2 and HAxp5 cells that the slow-corner (SS) libraries lack,
and OpenSTA warns about each (STA-1111). Every arc of the slow libraries
has its fast counterpart, so the extra arcs are not used and the fast
corner is timed from the FF libraries throughout.

8.4 Reduced Units
-----------------

The other units have more than 40,000 cells at full size and would be
placed and routed at a reduced size with ``PNR_PARAMS``. The table below
gives the parameters of the reduced runs and the cell counts that
synthesis gave for them, on an earlier tree except for ``scd_sched``.
``scd_bank`` and ``scd_sched`` passed at their
reduced size, ``scd_train`` was placed and not routed, and ``scd_datapath``
has not been placed.

================  =====================================  =============
Unit              ``PNR_PARAMS``                         Cells
================  =====================================  =============
``scd_bank``      ``RANKS 1 BANKS_PER_GROUP 2``          23,402
``scd_train``     ``RANKS 1``                            43,111
``scd_datapath``  ``RD_ENTRIES 16 WR_ENTRIES 12``        87,137
``scd_sched``     ``RANKS 1 BANKS_PER_GROUP 2``          32,079
                  ``RD_ENTRIES 16 WR_ENTRIES 8``
================  =====================================  =============

``scd_train`` has no parameter that brings it under 40,000 cells, because
its sweep engine (``u_sweep``, 24,302 cells) and register block
(``u_regs``, 16,480 cells) do not depend on the rank count. It would be run
unit by unit instead, with ``PNR_TOP=scd_train_sweep`` and
``PNR_TOP=scd_train_regs``, whose ports then carry the 30 % port budgets of
the constraints. ``scd_datapath`` stays above 40,000 cells with 16 read and
12 write entries, because the read tag tracking (``u_tag`` with its line
queue, 38,660 cells) and the read-modify-write line queue (20,063 cells)
remain large, and it would also be run unit by unit. ``scd_sched`` at its
reduced size passed
``make pnr`` in one run of 55 minutes with ``NUM_CORES=6``, and the README
gives its figures.

``scd_bank`` passed ``make pnr PNR_TOP=scd_bank PNR_PARAMS="RANKS 1
BANKS_PER_GROUP 2"`` with ``NUM_CORES=4``, on the tree before the
registered maintenance copies of section 2, with every check of section
8.2. The table below gives its figures, with the slack in ps.

================  ======  =========  ===========  ========  ========  ========  ========  =======
Unit              Cells   Area       Utilization  Setup WC  Hold WC   Setup BC  Hold BC   Flow
                          (um2)                                                           time
================  ======  =========  ===========  ========  ========  ========  ========  =======
``scd_bank``      30,726  3,605.2    43.2 %       +17.5     +64.5     +548.2    +34.4     97 min
================  ======  =========  ===========  ========  ========  ========  ========  =======

Synthesis gave 28,612 cells at this size, and clock tree synthesis added
337 hold buffers. Its die is 93.6 um square. Detailed routing took 76
minutes at 9.3 GB, and its violations fell from 10,994 after the first
iteration to none after the seventh.

``scd_train`` was run whole at ``RANKS 1`` (43,310 instances, 5,474 um2),
with its core at 30 % utilization and a placement density of 0.50 in
``config.mk`` to give the detailed router room. Clock tree synthesis
inserted 1,657 hold buffers, and global routing finished with no overflow
and +3.9 ps of setup slack on estimated wires. The first detailed route,
on four threads, was stopped by the out-of-memory killer at 20 % of its
first iteration with no violation and 9.9 GB. The second, resumed from
the global route on two threads, was stopped at 50 % of its first
iteration with 2,166 violations and 11.0 GB, to free memory for other
runs of the shared machine. A later run at ``RANKS 1``, with six threads
and the reset gates of section 4, passed every check of section 8.2, and
the README gives its figures.

8.5 Netlist Simulation
----------------------

The top-level testbench can run with synthesized netlists in place of the
RTL of chosen units. ``make netlist-test`` takes the ``1_2_yosys.v`` of
``make synth SYNTH_TOP=<unit>`` for each unit of ``NETLIST_UNIT``, builds
the testbench with Verilator and runs one test.

.. code-block:: sh

   make synth SYNTH_TOP=scd_err NUM_CORES=1
   make netlist-test NETLIST_UNIT="scd_err scd_dfi" NETLIST_TEST=ddr4_1600_interleave NETLIST_SEED=1

Each netlist is wrapped in a module with the unit's name and parameters,
and the rest of ``scd_top`` stays RTL. A netlist holds its unit at the
default parameters, so an instance with other values keeps the RTL, built
with the parameters of that instance. In the default build this applies to
AXI ports 1 to 3 (``PORT_ID`` 1 to 3), and
only ``u_axi_port0`` runs on gates when ``scd_axi_port`` is named. The
simulation log names every instance on gates. The combinational cells are
the platform's models, the ``DFFHQx4`` flop (the only register cell of the
netlists) has a Verilator model in ``syn/netlist_test.sh``, and the
register file macros use ``syn/scd_asap7_macro_sim.v``. The checkers bound
into the RTL hierarchy are left out, so a pass rests on the testbench's own
checks of data, responses and DDR4 protocol. Verilator has no X, and every
register starts at a random value (``+verilator+rand+reset+2``), so the
run also shows that the units leave reset from an arbitrary state. The
reset from X is checked by ``syn/pnr_xreset.sh`` (section 8.2).

The whole design has not been simulated as one netlist. A lint-only run of
Verilator on the whole-design netlist of section 4 (115 MB) ran out of
memory at 6.3 GB after 88 s, and Icarus does not compile the testbench
(unpacked structures and other constructs of its package). The units are
substituted instead. The table below gives the runs on the default build.
The nine units of the first build are ``scd_err``, ``scd_dfi``,
``scd_refresh_pm``, ``scd_ecc_log``, ``scd_scrub``, ``scd_init``,
``scd_regs``, ``scd_arb_map`` and ``scd_drift``. Its first test ran through
``make netlist-test``, and the two random tests (1,440 requests each) ran
on the same simulator (``build/netlist/obj/sim``) with the run flags of
the top-level tests.

================================  ============================  =========================  =====
Units on gates                    Test (seed)                   Result                     Run
================================  ============================  =========================  =====
Nine units (above)                ``ddr4_1600_interleave`` (1)  Pass, 2 lines checked      0.9 s
Nine units (above)                ``random_mixed_1rank`` (11)   Pass, 2,040 lines checked  11 s
Nine units (above)                ``random_mixed_2rank`` (12)   Pass, 1,874 lines checked  11 s
13 units (all but ``scd_sched``)  ``ddr4_1600_interleave`` (1)  Not built                  None
``scd_train``                     ``ddr4_1600_interleave`` (1)  Pass, 2 lines checked      1.4 s
``scd_train``                     ``random_mixed_1rank`` (11)   Pass, 2,046 lines checked  155 s
``scd_train``                     ``random_mixed_2rank`` (12)   Pass, 1,977 lines checked  154 s
``scd_axi_port`` (port 0)         ``ddr4_1600_interleave`` (1)  Pass, 2 lines checked      1.5 s
``scd_axi_port`` (port 0)         ``random_mixed_1rank`` (11)   Pass, 2,058 lines checked  15 s
``scd_axi_port`` (port 0)         ``random_mixed_2rank`` (12)   Pass, 1,945 lines checked  16 s
``scd_bank``                      ``ddr4_1600_interleave`` (1)  Pass, 2 lines checked      1.6 s
``scd_bank``                      ``random_mixed_1rank`` (11)   Pass, 2,034 lines checked  16 s
``scd_bank``                      ``random_mixed_2rank`` (12)   Pass, 1,940 lines checked  17 s
``scd_datapath``                  ``ddr4_1600_interleave`` (1)  Pass, 2 lines checked      2.1 s
``scd_datapath``                  ``random_mixed_1rank`` (11)   Pass, 2,034 lines checked  25 s
``scd_datapath``                  ``random_mixed_2rank`` (12)   Pass, 1,940 lines checked  23 s
``scd_sched``                     ``ddr4_1600_interleave`` (1)  Pass, 2 lines checked      2.9 s
``scd_sched``                     ``random_mixed_1rank`` (11)   Pass, 2,034 lines checked  35 s
``scd_sched``                     ``random_mixed_2rank`` (12)   Pass, 1,940 lines checked  36 s
================================  ============================  =========================  =====

The build of the nine units took 24 min on two cores (2,115 CPU-s), 12 min
of it in Verilator at 2.5 GB. In the build of the 13 units Verilator held
4.5 GB and was still elaborating after 34 CPU-min, when the run was
stopped. ``scd_train``, ``scd_axi_port``, ``scd_bank``, ``scd_datapath``
and ``scd_sched`` were then built one at a time on the current tree, each
with ``make netlist-test`` and the random tests run on its simulator. Run times are wall times on the shared machine at a
load of 11 to 17 (``random_mixed_1rank`` on the ``scd_train`` simulator
used 15.6 CPU-s of its 155 s). The builds took the following.

================  ===========  =======  ================  =============
Unit on gates     Wall         CPU      Verilator memory  Build at most
================  ===========  =======  ================  =============
``scd_train``     19 min 47 s  1,449 s  1.3 GB            3.8 GB
``scd_axi_port``  23 min 3 s   1,619 s  1.5 GB            4.1 GB
``scd_bank``      25 min 19 s  1,907 s  1.5 GB            4.2 GB
``scd_datapath``  44 min 51 s  2,993 s  2.9 GB            6.0 GB
``scd_sched``     46 min 54 s  3,727 s  5.4 GB            5.5 GB
================  ===========  =======  ================  =============

The last column is the resident memory of the whole build, sampled every
5 seconds, with its two C++ compile jobs.

The ``scd_axi_port`` rows are from a build of the current script. An
earlier version of ``syn/netlist_test.sh`` instantiated the RTL of a
wrapper with no parameters, so ports 1 to 3 ran with ``PORT_ID`` 0. They
took the read returns of port 0 into their own reorder buffers and dropped
their own returns, and both random tests failed on reads of port 1 that
returned all zeros (cycles 3,383 and 3,355). The wrapper now passes every
parameter of the unit to its RTL instance. The netlist, the register file
models and the RAM wrapper were not at fault, and the RTL is unchanged.
The build took 16 min 13 s wall and 1,532 CPU-s.

The traffic of a seed still differs between this build and an all-RTL
build with the same flags, made on the tree before the last change of
``scd_err`` (``random_mixed_1rank`` seed 11 checks 2,058 lines against
2,046). Each build keeps its own line trace with ``+verilator+rand+reset+0``
and with ``+verilator+seed+2``, so initial values do not cause it. The unit testbench was built twice with ``PORT_ID`` 0,
once on the RTL and once with the netlist in place of the RTL. Every
output of ``scd_axi_port`` matches between the two up to cycle 954, except
the R and B payload while RVALID and BVALID are low. In cycle 954 the
testbench drives WVALID differently in the two builds, so the first
difference is in the stimulus, not in the design. The testbench drivers
draw from one generator state in several blocks on the same clock edge,
and the draws each block gets follow the evaluation order that Verilator
chooses for the build, which is the likely cause. The top-level testbench
draws from ``$urandom`` in the same way. Neither this nor a use of the
payload while its valid is low has been shown, because no input sequence
was replayed into both builds.

Verilator elaborated the ``scd_bank`` build in 8 min and the
``scd_datapath`` build in 23 min, and the C++ compile then took 17 and
20 min. Verilator stays resident at its peak while the compile runs, so
the ``scd_datapath`` build reached 6.0 GB with two compile jobs of 1.5 GB
each. The ``scd_sched`` build was therefore split. ``make netlist-test``
ran Verilator, which elaborated for 27 min 58 s (1,603 CPU-s) and reached
5.4 GB. Verilator and its make were stopped as the make started, and the
same make (``make -C build/netlist/obj -f Vscd_tb.mk -j 2``, with the
optimization flags of the top level) was run alone on the generated C++.
It took 18 min 56 s (2,124 CPU-s) and at most 3.6 GB. The three tests
then ran on ``build/netlist/obj/sim`` with the run flags of the top-level
tests. The wall and CPU figures of the table are the sums of the two
steps.

The ``scd_bank``, ``scd_datapath`` and ``scd_sched`` builds give the same
request, line and command counts for each seed.

Verilator time grows faster than the cell count on these netlists. A
lint-only run took 50 s on the ``scd_err`` netlist and 334 s on the
``scd_datapath`` netlist, which has about 3.5 times as many cells.

9 Scheduler Modules
===================

The scheduler ``scd_sched`` is split in two halves that its top level
connects by name. ``u_queues`` (``scd_sched_queues``) holds the read and
write queues (``u_rdq`` and ``u_wrq``), the insert decode, the bank
summaries over both queues, the failed read report and the queue state
outputs. ``u_issue`` (``scd_sched_issue``) holds the column, activate and
precharge picks across the queues, the per-bank permissions, the bus
direction, the merge credits, the forward request and the candidate
outputs. The registers and their reset values and cycle timing are those
of the scheduler before the split. The signals that the bound checkers and
the unit testbench read (``write_mode_reg``, ``merge_hold_reg``,
``merge_count_reg``, ``reserved_reg``, ``rd_failed``, ``wr_failed``,
``wr_merging``, ``wr_freeing``) are wires of ``scd_sched``, and the unit
testbench reads ``drain_reg`` and ``stall_reg`` in ``u_issue``.

The halt flush (``err_flush``) enters at ``scd_sched`` and reaches
``u_rdq`` and ``u_wrq`` through ``u_queues``, where each entry ends or frees
itself. ``scd_sched_fail`` names no failure while the flush is up and a
forward is shown, because the data path takes a failed line only in a clock
without a forward. A flush can free many write entries in one clock, so the
watermark count of ``scd_sched_wrq_sum`` subtracts the population count of
the waiting entries that free in the clock. The same count covers a merge
that frees its entry.

Every event of the watermark count is registered: the insert, the write
issue, the number of rolled-back writes and the number of waiting entries
that free. The output ``pending_count`` is the count register plus and
minus these event registers, and it is written back into the count
register. It is therefore the exact number of waiting entries in every
clock, while neither the insert's line match, the bank unit's accept nor a
flush reaches a register of the count in the clock it occurs. The count
adds an adder of five operands after the registers, ahead of the
watermark compares of ``scd_sched_bus``.

The free entry offered to the arbiter (``free_index``, ``free_ge1`` and
``free_ge2``) is registered. Two picks run on the entry states and the
entries that free in the clock, one over every free entry and one with the
entry on offer left out. An insert in the clock takes the entry on offer,
so it selects the second pick, and otherwise the first is taken. The line
match that drops a scrub insert reaches these registers only through that
selection, and the offered entry is the lowest free entry as before.

The split was checked with ``dv/scripts/sched_equiv.sh``, which flattens
``scd_sched`` of the work tree and of an earlier revision, gives every
register the instance path it had in that revision and proves the two
equivalent with Yosys (``equiv_make``, ``equiv_simple`` and
``equiv_induct``). It passes against the revision before the split with
one rank, two banks per group and four read and four write entries (the
size of the order proofs), with two ranks at the same queue sizes, and
with two ranks, four banks per group and eight read and eight write
entries. That proof was made before the halt flush was added, and it has
not been repeated since.

Each queue entry has a 16-bit count in ``scd_sched_age``, loaded with
SCH0.AGE_CAP at its insert and lowered by one in every clock. The entry's
late mark is a register set in the clock in which the entry has waited
AGE_CAP clocks, so the picks see a register output. Holds and rollbacks do
not stop the count, and with a cap of zero the mark is set at the insert.
The cap is registered once in each queue, and an entry keeps the cap that
it was inserted with.

The table below lists the modules of the scheduler.

=========================  ====================================================
Module                     Content
=========================  ====================================================
``scd_sched``              Configuration fields and the two halves
``scd_sched_queues``       Queues, insert decode, bank summaries, failed
                           reads and queue state
``scd_sched_issue``        Picks across the queues, permissions, bus direction,
                           merge credits, forward request and candidate outputs
``scd_sched_bank_both``    Bank summaries over both queues, reservation and
                           activate masks
``scd_sched_fail``         Failed read report, read queue first
``scd_sched_state``        Rank pending and queues empty outputs
``scd_sched_bank_ok``      Row state events, per-bank permissions, reservation
                           count and page timeout
``scd_sched_bus``          Bus direction, watermarks, run and stall counts
``scd_sched_merge``        Merge read credits and merge hold
``scd_sched_cand``         Column and activate picks across the queues, with
                           the empty-queue bypass
``scd_sched_pre_pick``     Precharge pick across the queues (section 1)
``scd_sched_fwd``          Forward request and forward wait
``scd_sched_rdq``          Read queue entries and pickers
``scd_sched_wrq``          Write queue entries, ordering and pickers
``scd_sched_wrq_sum``      Write queue status, watermark count, failed merge
                           reads and free entry
``scd_sched_queue_banks``  Hit, miss and late bank summaries of one queue
``scd_sched_queue_pick``   Column, activate and precharge pickers of a
                           queue
``scd_sched_rdq_pick``     Pick order of the read queue with the port
                           preference, ahead of its queue pickers
``scd_sched_share``        Read entries held per port, service credits and
                           preferred port
``scd_sched_pick``         Four-level oldest or youngest picker
``scd_sched_age``          Age matrix and late counts of a queue
``scd_sched_first``        Lowest set bit, any and two-or-more
``scd_sched_bank_sum``     Per-bank any and two-or-more of entry flags
``scd_sched_count``        Population count
=========================  ====================================================

Every file of the scheduler is below 600 lines.

The port shares of the interface specification, section 6.3, are kept in
``u_rdq``. Each read entry holds its port, and ``u_share``
(``scd_sched_share``) counts the entries per port from the allocations and
releases and keeps the credits from the column reads issued, each event
registered before it is counted. The entry counts leave ``scd_sched`` as
``rd_held`` for the quota of ``scd_arb_map``. The arbiter registers the
weight sum of the active ports and, per port, whether it is at or over its
quota and whether it is active and under it, so the quota hold is a gate of
registers in front of the round robin and acts three clocks after an
allocation.

The preferred port is a register. The read pickers of
``scd_sched_rdq_pick`` take the age matrix of ``scd_sched_age`` through one
multiplexer per row, which puts the entries of the preferred port ahead of
the others unless the row entry is late. The port of each entry, the
preference and the late marks are registers, so the changed matrix is ready
before the requests of the pick and adds no logic between them and the
grant. The port preference and the share counts took the scheduler from
249,936 to 266,386 cells (``make synth SYNTH_TOP=scd_sched`` on the tree
before them and on the release tree).

10 Drift Traffic Hold
=====================

``scd_drift`` drives ``drift_hold`` into the scheduler's rank hold beside
the refresh and initialization holds. The hold is a register, set in the
clock after ``mpr_on_reg`` and kept through the wait that follows the MPR
exit (``ST_WAIT`` returning to ``ST_RELEASE`` or ``ST_PREA``). Its first
clock is covered by the bank unit, which keeps scheduler commands off a
rank in MPR mode from the clock in which the entry MRS is placed. The
register keeps the hold off the column pick path, which starts at
``rank_hold`` (section 4). The wait after the exit is the larger of tMOD
in clocks and 16 clocks (``EXIT_HOLD``).

Every PROBE write to 0 in ``ST_ZERO`` is followed by a wait of
TRN_WAIT1.SETTLE clocks (``trn_settle`` from ``scd_train``) before the
state that comes next, which is the MPR exit, the PREA of a restart or the
release. The exit MRS is offered SETTLE + 2 clocks after the tap handshake
at the earliest. The PROBE steps of the walk keep DRIFT_CFG1.SETTLE.

A halt is taken (``halt_now``) once no tap write is open. Drift clears its
round, measurement, stop, restart and refresh wait state and goes to
``ST_HALT``. If it holds a rank, it writes PROBE to 0 on every lane of that
rank and releases it with ``mpr_on_reg`` cleared, because the devices are
reset by the restart. It places no MPR exit and writes no RDOFS. It returns
to ``ST_IDLE`` when ``halt`` falls, and ``ST_IDLE`` waits for
``train_done``, which the restart has cleared.
