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
============================  ===================================================

4 Synthesis
===========

Each unit below was synthesized alone at full size on ASAP7 at 2,500 ps
with ``make synth SYNTH_TOP=<unit> NUM_CORES=2``, before placement. Every
port has 30 % of the period as input and output delay. The table gives the
results.

==================  =======================  ============  ============
Unit                Cells                    Slack, slow   Slack, fast
==================  =======================  ============  ============
``scd_sched``       247,473                  +4 ps         +883 ps
``scd_bank``        48,654                   +7 ps         +535 ps
``scd_datapath``    107,038 and 10 macros    -658 ps       +590 ps
``scd_dfi``         23,480 and 15 macros     +901 ps       +1,346 ps
``scd_err``         41,192                   +551 ps       +787 ps
``scd_train``       44,878                   +502 ps       +763 ps
==================  =======================  ============  ============

The row of ``scd_sched`` gives the scheduler before its bus direction logic
(section 5). With that logic it mapped to 244,854 cells and missed the slow
corner on two paths, from ``rank_hold`` through the precharge pick into
``u_pre.pre_bank`` (-14.4 ps) and from ``bank_open`` through the column
pick into ``m_cas_ap`` (-4.7 ps), with +883.9 ps at the fast corner.
Neither path passes the bus direction logic. Both are now cut by a
register. The precharge pick reads the rank hold of the previous clock
(section 1), and the auto-precharge flags of every bank are registered
beside the column pick (``cas_ap_bank_reg``), so that ``m_cas_ap`` is the
flag of the picked bank. This version has not been synthesized yet.

The worst path of ``scd_bank`` starts at a maintenance bank group input
(``mnt_bg``) and passes the maintenance legality, the scheduler command
placement and the activate load value before it reaches a bank timer.

``scd_datapath`` fails at the slow corner with 4,401 endpoints. All but one
run from the read word inputs (``s_rword_valid``) through the read tag
tracking into the merge push data of the read path, and the other runs from
the tag queue head to ``fwd_ready``.

The whole design was synthesized at full size with ``make synth`` and the
same constraints, on the tree before the last error unit, AXI port and
rollback changes. It maps every module above 2,000 gate equivalents on its
own. The table below gives the result.

==================  =======================  ============  ============
Design              Cells                    Slack, slow   Slack, fast
==================  =======================  ============  ============
``scd_top``         780,793 and 57 macros    -755 ps       +591 ps
==================  =======================  ============  ============

Every one of the 8,402 failing endpoints starts in ``scd_datapath``. The
read return bypass runs from the read data register of ``u_rd`` through
the AXI ports' R channel to the output ports (-755 ps with the 30 % output
budget) and to the ports' reorder buffers (up to -330 ps). The read tag head
pointer of ``u_tag`` reaches the merge push data of ``u_rd`` through 63
levels (-706 ps). Neither path is pipelined yet.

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
