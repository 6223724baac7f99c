==================================
Scolecite-DMC Verification Plan
==================================

1 Approach
==========

Each unit has a self-checking unit testbench in ``dv/unit/<unit>``, and the
block has one top-level testbench in ``dv/tb``. Expected values come from
models written from the specification: the unit testbenches carry their
own models, and the top-level testbench has a transaction-level reference
memory with ECC fault injection, a DDR4 rank model that keeps the state of
every device and checks the truth table, every programmed timing, CA parity,
write CRC, the ODT pins of both ranks and the training modes, and a PHY
model with delay eyes applied as it returns read data, drift, noise and
fault injection. Concurrent assertions sit in bound checkers in
``dv/sva`` and run in every simulation. Every test has a cycle watchdog,
runs from random initial register values (``+verilator+rand+reset+2``) and
uses a fixed seed.

``make test`` builds every unit testbench and both top-level builds,
runs the lists below and prints ``N passed, N failed``. Tests named in
``dv/known_issues.txt`` still run, and their failures are reported as known
rather than counted.

Every unit and top-level test build is made with ``--coverage-line`` and
``--coverage-user`` (section 8). The generated C++ of the top-level builds
and of tb_bank, tb_scrub, tb_drift and tb_train is compiled at ``-O1``,
because their runs are long enough to repay it, and that of the other unit
testbenches at ``-O0``. The level is chosen per build by ``vmake_for`` in
``dv/scripts/vflags.sh``. The test sequences of the top-level testbench,
about 57 MB of the 156 MB of generated C++ of the default build, are the
exception. ``dv/scripts/test_groups.py`` moves them into four compile
groups of their own at ``-O0`` between Verilator's pass and make, because
they take about 0.1 percent of the run time (``train_accuracy`` sampled with
perf). Each top-level build then took about 9.5 CPU-minutes, Verilator's
pass included, against about 35 for each in the make test of the last CI
run before (84 CPU-minutes of builds, about 14 of them unit builds). The
Verilator runtime is compiled at ``-O1`` in every build, and the compiler
cache lives in ``$BUILD/ccache``. The generated C++ of every build is
compiled in eight groups
(``--output-groups 8``), and as many builds run at once as ``make test`` has
jobs. The runs start with the longest (tb_scrub, tb_sched, tb_bank and the
training, soak and drift tests at the head of the top-level list), so that
the last runs to finish are short ones.

The continuous integration run (``.ci/run``) is ``make lint elab test
coverage mutants formal``, which should finish within 60 minutes on two
cores. Its parts were measured one at a time in CPU time, user and system
together, with ``make lint elab`` and with the build and run commands of
``make test`` and ``make mutants`` for ``tb_sched`` alone, before and after
the changes of the group count, the mutant coverage flags and the number of
builds and rows at once. The table below lists the results. The whole run
then took 49 minutes wall and about 205 CPU-minutes on a shared 8-core
machine (``make test`` 26.8 minutes, ``make mutants`` 14.0, ``make formal``
6.1), so two cores need at least 103 minutes and the 60-minute aim is
missed. After the test sequences went to ``-O0`` and the mutant runs
came to stop at their first error, ``bash .ci/run`` on two pinned cores
(JOBS=2) passed in 76 min 37 s, still a miss. With the APB master of the
testbench driving its pins from one process, which took the top-level runs
to a third of their CPU time with every log unchanged apart from times, it
passed in 53 min 23 s on an earlier tree, within the aim. The tests,
mutant rows and bank unit testbench added since take this release's run
above the hour again, and ``dv/known_issues.txt`` (``check:ci_time``)
gives its parts.

==============================  ===============  ==================  ==================
Part                            Measured on      Before              After
==============================  ===============  ==================  ==================
``make lint elab``              both builds      141 s               141 s
Test build with coverage        ``tb_sched``     176 s               175 s
Mutant build, first of a unit   ``tb_sched``     126 s               39 s
Mutant build, later rows        ``tb_sched``     53 s                34 to 40 s
Unit run, coverage added        ``tb_sched``     19.4 s              21.1 s
==============================  ===============  ==================  ==================

A mutant row is built with the coverage flags of ``make test``, so its
unchanged groups are the objects that ``make test`` left in the compiler
cache, and with eight groups only about one eighth of the testbench is
compiled again. Of such a build about 24 seconds are Verilator's own pass,
which runs on one core, so ``make mutants`` runs as many rows at once as it
has jobs.

2 Unit Tests
============

The unit testbenches are listed below with what each checks.

==============  ============================================================
Testbench       Content
==============  ============================================================
tb_axi_port     every SLVERR case, 32 outstanding bursts of each kind,
                per-ID order with out-of-order line return against a per-ID
                reference model, a slow line holding back only its own ID,
                poison, WRAP and unaligned INCR, backpressure, reset in
                mid-burst, half a line per clock of single-line reads,
                partial lines dropped with SLVERR while ECC and DM are off
tb_arb_map      address map and bank fold against a model, weighted round
                robin shares, urgent bypass, free-entry backpressure,
                grants held until initialization, power-of-two streams on
                four banks, the scrub requester
tb_sched        every ordering rule with directed cases, no entry issued
                twice, hit and conflict on one bank, a row hit kept over a
                refresh of the other rank, empty queues from reset, age
                bound, also for a late merge read among late read misses of
                its bank, rollback, write retention, the forward wait hold
                and read failures, random streams at full and small size;
                with ``+late_other_direction`` a late miss against late hits
                of the other direction in its bank, which fails (see the
                known issues)
tb_bank         an independent timing model checks every placed command,
                the ready hints of the next clock, ``rank_rd_none`` and the
                slot bus, at two and four banks per group, with gear-down
                and its sync pulses, power states, BL10 write timing with TIM12, the DDR4-1600
                interleaved read, read streams past ``SCD_RD_RUN`` on one
                rank, across a rank switch and in gear-down with the gap
                after each run, and a lone read 5 to 16 CK after the
                previous one, by tCCD_S or by the rank switch, shown by a
                pick that follows the scheduler's and placed at the CK the
                timing rules give, and the read record hold
tb_refresh_pm   postponement and pull-in limits, urgent refresh under
                traffic, 2x and 4x refresh, power-down and self-refresh
                entry and exit, ZQCS interval, drift windows, self-refresh
                left by a recovery
tb_init         power-up order and delays for one and two ranks, software
                and PDA mode-register writes, no PREA to a rank in PDA
                mode, a redo that comes after the last power-up waits
                under the error unit's freeze, a PHY that keeps
                ``m_dfi_init_complete`` high at a restart, or drops it
                late, the gear-down entry at power-up and after
                self-refresh exits
tb_dfi          truth table, ACT overlay, mirroring, gear-down with 1N and
                2N ranks, parity,
                ODT, write and read alignment for every phase, BL10 write
                enables, per-phase read words, update handshakes
tb_datapath     SECDED against an independent code model, DBI, write path
                with CRC framing, read schedule, fault kinds, discard and
                release after the parity window, read-modify-write and
                scrub merges, poison, forwards, the ECC-off DM path, a
                stray word in the first clock after reset, a read stream
                at an RDLAT of 120 CK placed by the record room outputs
tb_wcrc         the CRC of every device against a bit-serial reference and
                against the CRC8_D72 equations as printed in the data
                sheets
tb_err          glitch filter, CRC and parity pulses, stuck alert, repeated
                alerts, pulses of CRC width in a parity series, replay
                limit, sleeping ranks and power commands in
                the window, a power-down exit and an MPR entry in the
                window, mode restore, no PDE or SRE to a rank in MPR,
                write leveling or VREFDQ training mode, software MRS, read
                recovery, read fatal count, an alert and a read fault
                together, reset during a recovery, both builds
tb_train        every step on both ranks with random eyes, 10 percent noise,
                a refresh pause and a restart, every window rule and
                failure code, failed lanes restored, firmware apply, a
                start that waits for the queues, the drift hold and a drift
                tap write, a second start during a run and during an apply
                (TRAIN_DONE clear until that run ends), VREFDQ windows over
                the whole swept range with a refresh pause in the VREFDQ
                search, a halt in the GATE sweep (request withdrawn,
                GATE taps back at their stored results, failure codes and
                interrupt unchanged, BUSY and DONE clear, TRAIN_START
                ignored) and the restart that follows, which clears RDOFS
                and PROBE and trains again from WLVL on rank 0, and
                starts with no rank, no step or only an absent rank
                enabled, each clearing RDOFS and PROBE
tb_drift        a slow ramp with 10 percent noise, each RDOFS move checked
                against the centres and medians of the sweeps the stand-in
                returned, ``maint_abort`` during a measurement, ``maint_ok``
                low for a pending self-refresh, ``drift_restart``, a stop at
                the hold limit that waits for ``maint_ok`` to fall, three
                training starts during a measurement with PROBE 6 or more
                taps from 0, each writing PROBE to 0 before the MPR exit
                and the release, every MPR exit at least TRN_WAIT1.SETTLE
                clocks after the PROBE write to 0 (4 clocks, and 60 for
                full and stopped measurements), a halt with PROBE between
                -10 and -4 (request withdrawn, PROBE back to 0, no MPR
                exit, no RDOFS move, no rank taken) and the rounds after
                the restart
tb_ecc_log      per-source counts, first and last entries, clears in the
                clock of an event, threshold, saturation, both builds
tb_scrub        full passes with one and two ranks on a scattered map,
                interval, enable, traffic and ECC gating, both builds
tb_regs         reset value of every register at the C header's offsets,
                read and write of every field, shadow and active copies,
                apply before initialization and at the safe point against
                each drain condition, every interrupt source, window
                forwarding and PSLVERR, the minimal build's feature bits
==============  ============================================================

The checkers bound in the top-level testbench beside those of the units are
listed below.

==========================  ===================================================
Checker                     Assertions
==========================  ===================================================
scd_bank_rules_checker      every command on the slot bus of every bank unit
                            instance against the DDR4 timing rules of
                            ``dv/sva/scd_bank_rules.sv`` (section 6.1)
scd_err_checker             freeze, mode register restore and recovery bounds
scd_err_top_checker         no command of another source while frozen, no MRS
                            to a rank with an open bank, every rolled-back
                            write issued again before its tag shows at
                            another address
scd_train_checker           training sequencer handshakes and results, start
                            only after the queues and drift have let go
scd_train_sweep_checker     results written only from accepted windows
scd_train_win_checker       window acceptance rules
scd_drift_checker           one-tap limit, held rank, release outside MPR
                            mode, MPR exit with PROBE at 0, no tap write
                            after a training start but the PROBE clear
scd_sched_order_checker     scheduler pick, order and age rules (section 6.2)
scd_axi_order_checker       AXI port response order and count rules
                            (section 6.2)
scd_cover_*                 no assertions, the cover points of section 8.2
==========================  ===================================================

Rolled-back reads are not checked by ``scd_err_top_checker``, because the
ports of ``scd_err`` do not show which of them had delivered. The reference
memory checks their data instead.

3 Top-Level Tests
=================

The top-level tests run in both builds unless the table says otherwise.
Their list with seeds is ``dv/tests/cases/top_tests.txt``, and their
content is given in the testbench document, section 4.

=======================  =======  ==========================================
Test                     Builds   Content
=======================  =======  ==========================================
ddr4_1600_interleave     both     the DDR4 reference document's DDR4-1600
                                  10-10-10 interleaved read, cycle-exact
dbi_example              default  the DDR4 reference document's DBI example
                                  at the pins
random_mixed_1rank       both     random traffic on four ports, backpressure
random_mixed_2rank       both     the same over two ranks
slverr_cases             both     every illegal burst
ordering_table           both     every row of the ordering table, including
                                  write, read, write from three ports
partial_write_masks      both     partial writes of every mask shape
ecc_rmw_poison           default  reads and read-modify-writes over planted
                                  single and double bit errors
gear_down                both     traffic with 2N command timing
reset_mid_traffic        both     reset in mid-traffic and an access in the
                                  first clock after reset
power_down_self_refresh  both     idle power-down and self-refresh
mrs_pda                  both     software and PDA mode-register writes
fault_rddata_drop        both     a dropped read word in a read stream
fault_rddata_late        both     a late read word
fault_rddata_spurious    both     a read word with no read outstanding
alert_accept_1rank       default  CA parity and write CRC faults at one per
                                  2,000 commands on one rank
alert_accept_2rank       default  the same over two ranks
alert_rtw_refresh        default  parity error on a read-to-write turn
                                  shortly before a REF
alert_init_mrs           default  parity error on a power-up MRS
alert_crc_overlap        default  overlapping CRC alerts from two devices
alert_open_banks         default  parity error on an ACT at one device
alert_read_write         default  read before a write, its RD failing
                                  parity and its word dropped
alert_sre                default  parity error on SRE at one device
alert_pde                default  parity error next to a power-down entry
alert_mpr                default  parity error while the other rank is in
                                  MPR mode
alert_pre_mpr            default  failing PRE followed by MPR entry
alert_glitch             both     a one-CK ALERT_n glitch is ignored
alert_stuck              default  ALERT_n held low
alert_back_to_back       default  a parity error on the replay, then a CRC
                                  error
alert_two_parity         default  two parity errors on one device
alert_par_crc            default  parity and CRC errors on one WR
alert_minimal            minimal  an alert raises INT_STATUS.ALERT only
rd_drop_position         both     read word faults in every burst position
rd_abcd                  both     a first word lost in four back-to-back
                                  reads
rd_persistent            both     every word of one rank lost
rd_fault_drain           both     a read fault during a write drain
rd_fault_rmw             default  a lost word of a read-modify-write read
rd_and_alert             default  a read fault and a parity error together
train_accuracy           both     trained delays against planted eyes at
                                  the reset settings of TRN_CFG0, one run
                                  on two ranks and one on rank 0, each
                                  judged on its own
train_accuracy_seeds     default  two runs at LAST 47 at seeds of the
                                  default build where 7 samples a tap
                                  leave a lane failing
train_accuracy_sweep     default  training runs at the reset settings,
                                  counting the runs below the accuracy
                                  target (long list, outside CI)
train_fail_windows       both     every failure code of a deskew sweep
drift_ramp               default  drift tracking under traffic
drift_self_refresh       default  self-refresh during drift measurements
drift_par_restart        default  parity errors on drift MPR reads with
                                  PROBE far from 0 and reads of the rank
                                  queued
drift_exit_parity        default  parity errors on the drift MPR exit with
                                  reads of the rank queued
drift_train_stop         default  training started during a drift
                                  measurement with PROBE far from 0 and
                                  reads of the rank queued
drift_settle_long        default  drift measurements stopped with PROBE far
                                  from 0 and reads of the rank queued, at a
                                  TRN_WAIT1.SETTLE of 60 clocks that the PHY
                                  model takes in full: the MPR exit waits
                                  SETTLE from the PROBE handshake, and no read
                                  is sampled before PROBE is back at 0
train_rd_fault_gate      both     a read word dropped in the GATE sweep
train_rd_fault_deskew    both     a read word dropped in the DESKEW sweep
axi_id_order             both     a slow ID does not hold back another ID
reg_apply                both     shadow registers and the safe point
int_sources              both     interrupt sources, masks and clears
scrub_ce_ue              default  scrub repair and poisoned lines
scrub_rmw_race           default  partial writes racing the scrub of their
                                  line
scrub_traffic            default  scrubbing under random traffic
target_stream            both     sequential read streaming target
target_random            both     random 2:1 traffic target, with the data
                                  bus time table of the window
target_random_sweep      both     the traffic of target_random after a fresh
                                  bring-up for each of 14 firmware settings
target_latency           default  idle page-hit read latency target
cover_axi_bursts         both     every WRAP length from both halves of a
                                  line, INCR over a 4 KB page, 40 write
                                  bursts on one port with B held back,
                                  exclusive reads and writes
cover_refresh_pullin     both     REF2.PULLIN 4 over 12 idle tREFI, then
                                  traffic
cover_refresh_postpone   both     a queue that never empties on rank 0 for
                                  12 tREFI
cover_sr_idle            both     three self-refresh entries on idle time
                                  (FEATURE.SR_IDLE), each left by a read
cover_dfi_update         both     controller and PHY updates under traffic
                                  and idle, no command or data while an
                                  update is acknowledged
cover_replay_limit       default  ERR_LIMIT.REPLAY 1 and one write CRC error
cover_sched_age          both     SCH0.AGE_CAP 24 under random traffic
cover_alert_drift        default  parity errors on two drift MPR reads, then
                                  the measurement restarts
cover_alert_train        default  a parity error on an MPR read of training
cover_drift_urgent       default  tREFI of 2,400 CK with the longest drift
                                  measurement
dev_replay_limit         default  a device failing parity on every replay
                                  until reset, REPLAY_LIMIT masked and
                                  cleared, ABANDON and INIT_START
dev_alert_stuck          both     a device holding ALERT_n low until reset,
                                  ALERT_STUCK masked and cleared, ABANDON
                                  and INIT_START
dev_rd_fatal             both     every read word dropped until reset,
                                  SLVERR, RD_FATAL masked and cleared,
                                  INIT_START with reads retrying
dev_halt_train           both     ABANDON in a GATE sweep and INIT_START in
                                  a VREF sweep: the step places no further
                                  command, its taps return to their stored
                                  results, no failure is recorded, and boot
                                  training runs again from its first step
dev_halt_drift           default  INIT_START during a drift measurement, with
                                  training on and off after the restart: no
                                  MPR exit, PROBE back at 0, RDOFS kept, and
                                  drift measures again after training
maint_pda_resend         default  parity error on a software PDA MRS, then
                                  PDA_MASK written before the recovery ends
maint_redo_two           default  parity errors on two software mode
                                  entries of different mode registers,
                                  the second before the first is sent again
maint_train_pda          default  parity error on a PDA MRS of training,
                                  VREFDQ of every device checked
maint_train_pda_vref     default  the same with the error on the device
                                  still in VREFDQ training mode
maint_train_vref_exit    default  parity error on a WR of the VREF step, so
                                  the MR6 restore ends VREFDQ training
maint_pda_exit_drop      default  parity error on one device on a software
                                  PDA write that leaves PDA mode
maint_exit_reads         default  reads waiting on MPR, write leveling and
                                  PDA exits, each exit dropped by one device
                                  or followed by a failing ACT, PAR_WIN 15
mrs_pda_exit_reads       both     reads waiting on a PDA exit, checked
                                  against tMOD_PDA by the DDR4 model
wcrc_random_dbi          default  random traffic on two ranks with write CRC
                                  and write DBI on and no fault, checked by
                                  the devices' CRC, with no alert or replay
wcrc_random_dm           default  the same with ECC off and DM in place of
                                  write DBI
qos_weights              both     four ports with weights 1, 2, 4 and 8 and
                                  32 single-line reads each (section 3.1)
qos_weights_burst        both     four saturating ports with weights 1, 2, 4
                                  and 8 and 32 reads of 8 lines each
                                  (section 3.1)
qos_urgent               both     urgent read latency while three ports
                                  saturate (section 3.1)
qos_weights_equal        both     four ports with weights 4, 4, 4 and 4
                                  and 32 single-line reads each
                                  (section 3.1)
qos_weights_age          both     the traffic of qos_weights, with the
                                  latency of the weight-1 port within its
                                  age bound (section 3.1)
qos_weights_apply        both     the traffic of qos_weights_burst with
                                  weights 8, 4, 2 and 1, then 1, 2, 4 and 8
                                  written and applied under traffic
                                  (section 3.1)
soak_short               default  mixed-fault soak of 300 requests a port
                                  (section 3.2)
rd_shift_run             both     16 page hits on one rank released
                                  together, a stray word and every burst of
                                  the run one CK late: no line of the run
                                  delivered, LATE or SPURIOUS, the reads
                                  issued again with OKAY
late_merge_read          default  read misses to 15 banks on three ports and
                                  one 32-byte write at a time to the other
                                  bank, AGE_CAP 128 and 256: each merge read
                                  and its write within the age bound
late_write_miss          both     the same with full-line writes
late_read_merges         default  32-byte writes to 15 banks on three ports
                                  and one read at a time to the other bank:
                                  each read within the age bound
=======================  =======  ==========================================

The PHY model counts every RD at the DFI into runs by its nominal window
(the command CK plus RDLAT, four CK), and a read whose window starts where
the previous one ends continues the run, across ranks too. The 13th read of
a run fails the test, because the interface specification (section 5.3)
allows at most 12. The rule is on in every top-level test.

The cases of the protocol models (Protocol Models, section 5) are covered
by the tests below.

============  ================================================
Model case    Test
============  ================================================
5.1           alert_crc_overlap
5.2, 5.8      rd_abcd, rd_drop_position, fault_rddata_*
5.3           alert_open_banks
5.4           alert_pre_mpr
5.5           alert_read_write
5.7           alert_two_parity, alert_back_to_back
5.9           alert_sre, alert_pde
5.10          alert_mpr
6.3, item 2   alert_par_crc
============  ================================================

A test that fails in a build that runs it is listed in
``dv/known_issues.txt`` with its reason.

3.1 Arbiter Shares and Urgent Latency
-------------------------------------

The weighted round robin of the interface specification, section 6.3,
divides the grants among the ports that have a line waiting. While all four
ports wait, a round is 15 grants and port ``p`` takes ``WEIGHT_p`` of them
in a row. Two tests give the ports weights 1, 2, 4 and 8, and each port
keeps 32 read bursts to random lines of one rank outstanding. In
``qos_weights`` every burst is one line, and in ``qos_weights_burst`` it is
8 lines (ARLEN 15). The shares are counted in R beats over 8,000 lines after
a warm-up of 3,000 clocks. At each edge of the window a port's count can be
off by a partial round (15 lines) and by its lines granted but not yet
returned, which the read queue (64) and the release queue (4) bound, or for
bursts its 64 reorder buffer slots. The tolerance is therefore 2 x 83 lines
of the total, 2.1 percentage points at 8,000 lines. The expected shares are
listed in the following table.

====  ======  ==============  ================
Port  Weight  Expected share  Accepted range
====  ======  ==============  ================
0     1       6.67 percent    4.6 to 8.7
1     2       13.33 percent   11.3 to 15.4
2     4       26.67 percent   24.6 to 28.7
3     8       53.33 percent   51.3 to 55.4
====  ======  ==============  ================

A testbench probe (``scd_tb_arb_probe``) counts per port the read grants,
the clocks with a read line at the arbiter, the read queue entries held and
the reads outstanding over the same window, and both tests print these
counts. ``qos_weights_burst`` also requires that at least 95 percent of the
grants find all four ports waiting, so that its shares measure the weights
rather than the stimulus.

The single-line reads of ``qos_weights`` do not keep the arbiter
saturated, so its shares rest on the read queue quota and the port
preference of the read pick. The probe counts of its default-build run
(seed 73, ``run_tests.sh all`` on the release tree before the tag record
registers) are given in the following table. The 8,000 lines took 17,165
clocks, near the tFAW bound, 2,948 of 8,004 grant clocks found all four
ports waiting, and no read was granted against the quota.

====  ======  ======  =================  =============  ===========
Port  Weight  Share   Line at arbiter    Entries held   Reads open
====  ======  ======  =================  =============  ===========
0     1       7.05 %  100.0 % of clocks  5.1            31.0
1     2       13.90 % 99.7 % of clocks   9.1            28.8
2     4       26.78 % 61.7 % of clocks   16.2           24.6
3     8       52.27 % 26.7 % of clocks   15.4           22.1
====  ======  ======  =================  =============  ===========

``qos_weights_equal`` runs the traffic of ``qos_weights`` with every weight
at 4. Every share must lie within the tolerance of ``qos_weights`` around
25 percent, where a round of the weights is 16 lines.

``qos_weights_age`` runs the traffic of ``qos_weights`` and records the
clocks from the AR handshake to the first R beat of every read accepted
after the warm-up. The interface specification gives no latency bound for
a port, so the bound is derived from its rules and is conservative. The
largest latency of the weight-1 port must stay within the sum of the terms
below, which the test computes from the programmed timings and prints. The
shares are printed but not checked, as ``qos_weights`` checks them.
Every read is costed at tFAW / 4 CK, as in ``qos_urgent``. The derivation
assumes that the lines of one port reach the arbiter in AR order and that
no urgent request or scrub takes a grant, which holds for this traffic. The
clocks are those of the default build.

=========  ==============================================  ========
Term       Rule                                            Clocks
=========  ==============================================  ========
idle       a lone read to a closed bank, the largest of    measured
           six
grant      at most 31 older lines of the port are served   1,080
           ahead of the line (32 bursts held), and the
           port takes at least one line in 15, its share
           by weight at the arbiter and at the read pick,
           so 480 lines
age        AGE_CAP, then the 63 older entries that a late  417
           read can still meet, and tRC for its bank
return     16 lines of the release queue and the two R     78
           beats of each of the 31 older bursts of the
           port
refresh    tRP + tRFC1 for every REF that can fall in the  292
           span, one per tREFI under traffic plus one
           already due (two)
=========  ==============================================  ========

``qos_weights_apply`` starts with weights 8, 4, 2 and 1 and reads of 8
lines, as in ``qos_weights_burst``, so that the arbiter stays saturated.
After the warm-up it writes weights 1, 2, 4 and 8 to ARB0, checks that the
shadow copy holds them and the active copy does not, and measures a first
window against the old weights. It then writes CTRL.APPLY under traffic,
polls STATUS.APPLY_BUSY until it clears, checks the active copy of ARB0 and
INT_STATUS.APPLY_DONE, waits another 3,000 clocks and measures a second
window against the new weights. Both windows use the tolerance of
``qos_weights`` and require that 95 percent of the grants find all four
ports waiting.

The three tests also check the read queue quota of the interface
specification, section 6.3, with the probe's counts. A read grant to a port
over its quota, made while another active port is not over its own, is
counted against the quota. Because the quota may trail the queue by three
clocks, the grant is counted only when the rule forbade it in each of the
four clocks up to the grant. Every window must count none.

In ``qos_urgent`` ports 0 to 2 keep 16 single-line reads and up to 16
full-line writes each in flight at ARQOS 0, and port 3 sends 150 urgent
single-line reads (ARQOS 15) one at a time, 0 to 40 clocks apart. At most
48 reads hold read queue entries, so the urgent line finds a free entry and
is granted ahead of the weights at once. Its latency from the AR handshake
to the last R beat must stay within the sum of the terms below, which the
test computes from the programmed timings and prints. Every column command
is costed at tFAW / 4 CK, the activate rate of one rank when each command
misses its page. The clocks are those of the default build.

===============  ===========================================  ========
Term             Rule                                         Clocks
===============  ===========================================  ========
idle             urgent read to a closed bank with no other   measured
                 traffic, the largest of six
write run        a late read turns the bus after at most      284
                 AGE_CAP clocks and 8 more writes, then
                 WL + burst + tWTR_L
older reads      at most 48 older late reads, 8 to a run,     291
                 with 8 writes, RTW and the write-to-read
                 turn between runs
bank             tRC, a precharge of another row and the      19
                 activate
refresh          tRP + tRFC1, one refresh of its rank         146
===============  ===========================================  ========

The urgent reads must also take less time on average than the reads of
ports 0 to 2 issued in the same window, because they are granted ahead of
the weights and scheduled above every read that is not late.

3.2 Soak
--------

``soak_short`` and ``soak_long`` run random traffic on four ports over two
ranks with rank-1 mirroring and every feature of the default build on: ECC,
write CRC, CA parity, read and write DBI, drift tracking with planted eyes
that drift by up to 3 taps, 2x refresh, ZQCS, idle power-down (PD_IDLE 16
to 64 clocks) and idle self-refresh (SR_IDLE 400 to 1,200 clocks).
Gear-down is on for odd seeds only, so that 1N command timing is soaked as
well. A fifth of the requests go to an ECC region of 1,024 lines on both
ranks, written before the faults start. The faults are listed in the
following table.

==================  ========================================================
Fault               Injection
==================  ========================================================
CA parity           one device misses a command, on average one in 800
                    commands, at least 2,000 CK after the previous flip,
                    alternating with write CRC
write CRC           one DQ bit of the next write burst flipped on one lane
read return         one dropped, late or spurious word at a time, the kinds
                    in turn from a random first one, armed 1 to 64 words
                    ahead every 1,500 to 3,000 clocks
ECC                 one or two bits flipped in one beat of an ECC region
                    line every 200 to 600 clocks, each line once, and only
                    8,000 clocks after its last write
==================  ========================================================

Every read line is checked against the reference memory, and a double-bit
line must come back with SLVERR. Every write must end with OKAY, and every
illegal burst with SLVERR. The cycle watchdog and the 20,000-clock progress
limit catch a hang. At the end every line of the ECC region is read once
more, no read may have failed (RD_COUNT), because the read faults are too
far apart to name one read three times, and no read sample may have fallen
outside the drifting eye. Every fault kind of the table must have been
injected, and the devices must have reported at least one parity and one
CRC error. Each run prints ``SOAK`` lines with its mode, clocks, requests,
injected faults by kind and the error unit counters, and a note for each
read-return fault as it fires. ``+soak_drift=0`` and
``+soak_read_faults=0`` take drift tracking or the read-return faults out
to narrow a failure down.

``soak_short`` is in the test list. ``make soak`` runs the ``soak_long``
lines of ``dv/tests/cases/long_tests.txt`` (seeds 1 to 8, 3,000 requests a
port by ``+soak_requests``) with ``run_tests.sh long soak_long``, the runner
of ``make sweep``. It builds only the default top level, with coverage like
every test build, runs ``JOBS`` seeds at a time (2 unless set) with a
limit of two hours each, and prints ``N passed, N failed``.

The last soak run is given in the following table. The seeds of
``soak_long`` were run one by one on a default build without coverage, so
``make soak`` itself, with its coverage build, has not been run as a whole.
A failing seed stops at its first error, so its final checks were not
reached.

====  ==========  =============  ===========================================
Seed  Commands    Result         Clocks or failure
====  ==========  =============  ===========================================
1     gear-down   pass           170,679 clocks
2     1N          fail           cycle 108,920, SLVERR for an OKAY line
3     gear-down   pass           169,210 clocks
4     1N          fail           cycle 77,056, SLVERR for an OKAY line
5     gear-down   fail           cycle 129,607, SLVERR for an OKAY line
6     1N          pass           162,659 clocks
7     gear-down   fail           cycle 49,013, SLVERR for an OKAY line
8     1N          fail           cycle 11,355, SLVERR for an OKAY line
====  ==========  =============  ===========================================

Each passing seed completed 13,024 requests and checked about 17,100
lines with no eye miss. Seeds 1 and 3 saw 95 and 96 CA parity errors, as
many write CRC errors, 71 to 73 dropped, late or spurious read words and
320 to 336 planted ECC errors. Seed 6, in 1N, saw 47 CA parity and 46
write CRC errors, 68 read-return faults and 293 planted ECC errors. Every
failing read is placed shortly after an alert recovery that restored the
MR3 of a rank under drift measurement, and goes to that rank
(``test:soak_long`` in the known issues). On the same build ``soak_short``
passes at seed 75 with gear-down (23,255 clocks, 2,224 requests, 8 CA
parity and 8 write CRC errors, 2 dropped, 2 late and 2 spurious read words,
10 single-bit and 7 double-bit errors, 42 SLVERR beats, no eye miss).

3.3 Regression Tests Before Their Fixes
---------------------------------------

Each regression test of the read return, refresh and maintenance changes
was run on a copy of the tree with the RTL of its change reverted, to show
that it fails without the change. The read release change (596a27c) and
the refresh postponement change (198b407) touch different units and were
reverted together in one build. The software MRS redo change (42744b5) was
reverted together with the later change that sends a software MRS to a
rank in write leveling mode without a PREA (127aac7), because both edit
the same RTL lines. ``rd_shift_chain`` was run on a simulator of the tree
before the change that holds a back-to-back line for the burst behind it
(a6ff87b). Every run used the seed of the test list in the default build,
built without coverage, and the minimal build was not run. The results are
given in the following table.

====================  ===========  ==========================================  =======
Test                  Reverted     Result before the change                    Tree
====================  ===========  ==========================================  =======
rd_release_window     596a27c,     fails at cycle 16,844: RD_ERR_CNT 406,      passes
                      198b407      expected 0 (streaming reads at PAR_WIN 15)
rd_stray_before_late  596a27c,     fails at cycle 2,562: a line delivered      passes
                      198b407      with SLVERR where the reference memory
                                   holds written data (64 bytes differ)
rd_shift_chain        a6ff87b      fails at cycle 1,447: the first line of     passes
                                   the first pair delivered with SLVERR
                                   where the reference memory holds
                                   written data (63 bytes differ)
refresh_postpone_1x   596a27c,     fails at cycle 28,834: no REF on rank 0     passes
                      198b407      for 112,321 CK (limit 112,320)
refresh_postpone_4x   596a27c,     fails at cycle 26,564: no REF on rank 0     passes
                      198b407      for 102,961 CK (limit 102,960)
maint_pda_resend      42744b5,     fails at cycle 892: no dfi_wrdata_en at     passes
                      127aac7      DFI CK 3,570, in the parity recovery of
                                   the PDA MRS to MR6 (alert at CK 3,328),
                                   as the rank is in PDA mode
maint_redo_two        42744b5,     fails at cycle 1,312: rank 1 device 0 MR3   passes
                      127aac7      0x00000 after two recoveries, expected
                                   the MPR entry 0x00004
====================  ===========  ==========================================  =======

The activate hold after a mode change and the PDA wait of the bank unit
were checked in one build of the tree before that change with the
testbench of the change, in the default build at the list seeds.
``maint_exit_reads`` fails at cycle 2,445, because the parity replay of the
MPR exit that device 4 dropped never ends (INT_STATUS.PAR_REPLAY not set).
Rank 0 opened a row at CK 5,002, 36 CK after the exit and before the
freeze, and the MR3 restore then waits for every bank of the rank to close.
``mrs_pda_exit_reads`` fails at cycle 1,263 on the DDR4 model's check, with
an ACT at CK 5,054 that was legal only from CK 5,070. Both pass on the tree.
The minimal build was not run before the change.

The read spacing case of ``tb_bank`` (96 pairs: tCCD_S or 4 CK plus
R2R_RANK from 5 to 16 CK, each after a read whose phase tCCD_L sets) was
run on a copy of the tree before the next-clock hints and ``rank_rd_none``.
That tree has no ``rank_rd_none``, so the testbench's pick saw it low. The
case fails at cycle 1,100 (tCCD_S 5 after a read at phase 3, placed 9 CK
after it), and the first pair 8 CK apart fails at cycle 1,274 (placed 12 CK
after it). The hint checks of that run fail from cycle 4, because the hints
of that tree described the commands placed up to two clocks before. On the
tree every pair is placed at its CK.

The earlier failure of ``maint_redo_two`` at its clean-up MRS, a PREA sent
to rank 0 in write leveling mode, was seen on the tree before 127aac7
alone. ``tb_train`` fails on the RTL before the training restart change.

``drift_train_stop`` was run in the default build at its list seed on the
tree before the PROBE clear of a training stop, with the new test added and
the checkers of that tree. It fails at cycle 2,939, in its first round,
where training was started with PROBE at -12, on a queued read of rank 0
placed after drift had left MPR mode with PROBE still at the stopped
measurement's offset. The line came back OKAY with all 64 bytes wrong (byte
0 read 0xEB, the inverse of 0x14), as every captured bit failed and ECC did
not flag the inverted burst. On the tree it passes at cycle 13,820, with 12
of the 32 queued reads served before training ended in each round and no
data sample outside the eye. ``tb_drift`` with its new training start case
fails on the RTL before the change at cycle 262,233 (MPR mode left with
PROBE at -12, then the rank released with PROBE at -12). Neither was run in
the minimal build, which has no drift.

``halt_flush_forward`` was run at its list seed with the scheduler order
rules from before a write dropped unwritten by the halt flush stopped
hiding the older writes of its line. In the default build it fails at
cycle 1,738, 15 clocks after the ABANDON of its second halt, on
``a_forward_source`` (read 3 forwarded from write 13, the merged partial
write of its line that the flush kept for it). It passes with the rules of
the tree. The minimal build passes with both, because no partial write
forwards there.

The halt and settle cases of ``tb_train`` and ``tb_drift`` were run, at
seed 1, on the RTL before the halt change with only its new ports added
(``halt`` unused, ``trn_settle`` taken from TRN_WAIT1) and with the
checkers of that RTL. Their results are given in the following table.

===========  ==========================================  ==================
Test         Result before the change                    Tree
===========  ==========================================  ==================
tb_train     request still offered at cycle 195,218,     passes
             20 clocks after the halt, then BUSY still
             set, no GATE tap written back (lane 0 at
             20, stored 16), the GATE codes 0x000200C0
             cleared, TRN_STATUS 0x15 and TRAIN_START
             taken under the halt
tb_drift     MPR exit 3 clocks after the PROBE write to  passes, shortest
             0 at cycle 20,739 (settle 4) and 2 clocks   gap 62 clocks at
             after it at cycle 268,163 (settle 60),      settle 60
             request still offered at cycle 271,132
             under the halt, the rank still held and
             PROBE left at -10
===========  ==========================================  ==================

The top-level tests of the halt and settle rules were run at their list
seeds on the tree before the halt change, built without coverage with the
new testbench. ``drift_settle_long`` fails at cycle 3,411 in the default
build, where a measurement that ended by itself placed its MPR exit 4
clocks after the PROBE handshake at TRN_WAIT1.SETTLE 60. With
``+settle_note`` it goes on and fails at cycle 3,635, on a queued read of
rank 0 sampled with PROBE at -12 after a training start. ``dev_halt_drift``
fails at cycle 2,449, where the restart has initialized the devices with
PROBE at -10 on every lane of rank 0 after INIT_START at PROBE -11.
``dev_halt_train`` fails at cycle 38,475 in the default build, with
STATUS.TRAIN_BUSY still set in the halt, every GATE tap left at 24 instead
of its stored result, and TRAIN_BUSY set again after the TRAIN_START
written in the halt. The fail-before runs of ``dev_halt_train`` and
``dev_halt_drift`` used earlier versions of the tests, which differ in the
traffic after TRAIN_START and in the bound on the requests open at the
halt, and ``dev_halt_train`` was not run in the minimal build before the
change. On the tree with the change, ``drift_settle_long`` passes, with
the closest MPR exit 64 clocks after a PROBE handshake. ``dev_halt_drift``
passed its first round there (DESKEW retrained after the restart) and then
stopped on a fault of the test, which has been fixed, and the fixed version
passes on the final tree in the default build. ``dev_halt_train`` found
two faults there: the reads taken after the TRAIN_START write stayed open
in the halt, and a refresh request left waiting by the halt placed a PREA
during the re-initialization. With both fixed the test passed its GATE case
and failed its VREF case, where the restart initialized the devices while
training was still writing its taps back (STATUS 0x00000a02, TRAIN_BUSY
set). The restart now waits until training and drift are idle, and the
refresh unit drops a sequence left waiting by the halt itself when the
re-initialization starts, in place of the gate in ``scd_top``.
``dev_halt_train`` passes in both builds on that tree, ``tb_err`` checks the
wait of the restart, ``tb_train`` halts training in the VREF step, in write
centering and in the VREFDQ sweep, and ``tb_refresh_pm`` drops a waiting
sequence at a re-initialization. No halt in the DESKEW step is tested.

``train_accuracy_seeds`` was run in the default build with
``+trn_samples=7``, the SAMPLES reset value before it became 15. Both runs
miss the target. Seed 7000 on rank 0 ends with DESKEW ISLANDS on lane 2
(97 of 99 delays within 2 taps), and seed 4009 on two ranks ends with
DESKEW RAGGED on rank 0 lane 2 (196 of 198 delays, 17 of 18 devices within
one step). VREF then fails on that lane in both. At the reset value both
runs meet the target. The seeds were found with ``train_accuracy_sweep``
at LAST 47 and 7 samples.

4 Targets
=========

The targets are measured by ``make test`` and printed on ``TARGET`` lines.
Their figures are in the README. ``target_stream`` waits POSTPONE + 2 tREFI
after initialization, so that the refresh debt has reached its limit, and
reports the first 20,000-clock window in which at least as many REF were
issued per rank as fell due. The test fails when none of four windows
qualifies. The acceptance runs print ``alert_1rank_util_loss`` and
``alert_2rank_util_loss`` (at most 10 percent against the clean phase) and
``alert_1rank_data_mismatch`` and ``alert_2rank_data_mismatch`` (zero).

``train_accuracy`` judges each training run against the accuracy target
on its own, at the reset settings of TRN_CFG0, so that a failing lane of
one run cannot be hidden by the lanes of another. It prints
``train_delay_within_2_taps`` and ``train_vrefdq_within_1_step`` for its
run on two ranks (``_2rank``) and on one (``_1rank``).
``train_accuracy_sweep`` repeats such runs on two ranks outside CI
(``run_tests.sh long train_accuracy_sweep``, run k of seed s reseeded with
1000s + k) and prints the count of runs below the target.

The decision rule of the interface specification, section 7.4, gives the
chance of a miss at the reset settings with 10 percent of the samples
flipped. A tap is decided wrongly with a probability of 3.4e-5 and a sweep
of 64 taps is rejected with 2.0e-3, so a lane, bit or device fails all four
sweeps with 1.7e-11. A two-rank run trains 216 of them and misses the
target with a probability of about 3e-9, against about 9 percent at 7
samples. These figures are computed, not measured.

5 Planned Tests
===============

Every case of the plan has a passing top-level test. The last two were a
parity alert during a drift measurement (``cover_alert_drift``) and an
urgent refresh during a drift measurement (``cover_drift_urgent``).

6 Formal Proofs
===============

The SymbiYosys proofs of ``dv/formal`` are bounded: each shows that no
trace of the stated depth from reset breaks the property. ``make formal``
runs the tasks that fit in 15 minutes on two cores, and ``make
formal-full`` runs the tasks named ``full_``: the covers, the larger
depths, the fixed timing profiles, the age bound and the replay with all
eight lines. The proofs are listed below, and section 6.4 gives every task
with its depth, time and test bugs.

============  ================  ====================  ===========  ===========================
Proof         Design            Size                  Depth        Property
============  ================  ====================  ===========  ===========================
dfi_timing    ``scd_bank`` and  two ranks, four bank  9 to 11      no command on the DFI bus
              ``scd_dfi``       groups of two banks   clocks       breaks a rule of the
                                                                   interface specification,
                                                                   section 7.1
sched_order   ``scd_sched``     one rank, two banks   14 to 38     every entry is issued
                                per group, four read  clocks       exactly once between
                                and four write                     rollbacks and retires once,
                                entries, rollback,                 in order per line, within
                                freeze, read hold                  its age bound, and late
                                and rank hold                      reads first (section 6.2)
axi_order     ``scd_axi_port``  whole port, reads     8 and 10     R and B in request order
                                and writes of two     clocks       per ID, complete and with
                                IDs together                       the right response
                                                                   (section 6.2)
alert_replay  ``scd_sched``     one rank, two banks   21 and 17    after an alert, every write
              and parts of      per group, four read  clocks       of the window lands once and
              ``scd_err``       and four write                     in order, and no read of the
                                entries, up to three               window or stale read is
                                requests (four in                  delivered (section 6.3)
                                ``full_replay``)
============  ================  ====================  ===========  ===========================

6.1 Command Timing
------------------

The timing rules are kept in ``dv/sva/scd_bank_rules.sv``, written from the
DDR4 timing definitions and the interface specification, section 7.1, and
not from the bank unit. They cover every timing register of section 9.3:
the bank, bank group and rank timings with tFAW over the last four
activates of a rank, the data bus occupancy of four or five CK, the
rank-switch gaps R2R_RANK, W2W_RANK and W2R_RANK with RTW across ranks,
tRFC of the refresh mode in force, tMOD and tMRD, tZQinit and tZQCS, and
the power timings tXPR (first CKE rise), tXP, tCKE (both CKE levels),
tCKESR, tXS and tXSDLL, with every burst finished before CKE falls.
Read bursts form runs on the data bus (interface specification, section
5.3), and no read may start its burst at or before the end of a run of
``SCD_RD_RUN`` reads. The rules take RDLAT of both ranks for this.
Nothing but the exit reaches a rank with CKE low, and MRS, REF, ZQ and SRE
need every bank of the rank closed. The register map has no tCKSRE or
tCKSRX field, so the clock stop around self-refresh is not checked.

``dv/sva/scd_dfi_rules.sv`` decodes the DFI command bus and feeds the
decoded commands to the same rules. Per phase it reads CS_n of each rank,
ACT_n, RAS_n, CAS_n, WE_n and A10 by the truth table, undoes rank-1
mirroring, and reads CKE edges: a falling CKE with a REF is SRE, a falling
CKE alone is PDE, and a rising CKE is SRX or PDX by the rank's
self-refresh state. With gear-down a command counts at its first phase,
and the second phase must repeat it exactly. Two chip selects in one
phase, a reserved command code, a broken 2N pair or two events in one
phase also count as a violation.

The two rule modules are bound in simulation as follows.

============================  ============  ========================================
Checker                       Bound to      Runs in
============================  ============  ========================================
``scd_bank_rules_checker``    ``scd_bank``  tb_bank and every top-level test
``scd_dfi_rules_checker``     ``scd_top``   every top-level test
============================  ============  ========================================

With the DFI rules bound, ddr4_1600_interleave, random_mixed_2rank,
gear_down, power_down_self_refresh and target_stream of the default build
pass. The other top-level tests have not yet been run with them. The DFI
unit testbench drives slot commands with no regard to timing, so the DFI
rules are not bound there.

6.1.1 Proof Environment
~~~~~~~~~~~~~~~~~~~~~~~

The harness ``dv/formal/scd_dfi_timing_formal.sv`` connects ``scd_bank`` to
``scd_dfi`` as ``scd_top`` does: the slot bus, CKE and DRAM reset go
straight to the DFI unit, and ``dfi_hold`` and ``bus_idle`` run between
the two. The rules check the DFI command outputs. The size is two ranks of
four bank groups with two banks each. The rules follow one bank, picked by
the solver as a free constant, with its group and both ranks, because a
rule broken at any bank is then broken at the picked one.

Gear-down, write CRC, DM, CA parity, rank-1 mirroring and the refresh mode
(1x, 2x or 4x) are free and held constant. The DFI configuration and the
PHY update handshakes are free, so updates may hold the bank unit at any
time. The environment follows the unit interfaces: column and precharge
candidates go to open banks, activates to closed banks and never two to
one bank, maintenance requests are held until ready, the refresh source
issues REF, PREA, ZQCS and the power commands (PDE and SRE only from CKE
high, PDX only from power-down or after reset, SRX only from self-refresh,
by its own record of the commands placed), initialization issues MRS and
ZQCL, recovery issues MRS and PREA, and the training and drift sources stay
idle. MRS commands carry an all-zero opcode, so no rank enters MPR, PDA,
write-leveling or VREFDQ training mode, and the DRAM reset is high from the
first clock on.

The timing registers are taken from one of two profiles, listed below in
CK, or free. A free field is a constant from 1 to 3 CK (PL from 0, with
RL and WL at least PL, the only relation that the specification asks of
firmware among these fields), tFAW from 1 to 20 CK, because a rank
takes at most one activate per clock and tFAW below 17 CK can never bind,
and tXP from 1 to 7 CK. A rank takes commands only from the clock after the
one in which its CKE rose, so after a PDX in phase 0 a tXP of 4 CK or less
never binds.

The RDLAT of each rank is a free constant from 0 to 7 CK, taken from the
DFI configuration as in ``scd_top``, and the bank unit and the rules take
a read run limit of one read (``RD_RUN``) in place of ``SCD_RD_RUN``. A
rank's first read is placed in clock 4 at the earliest, so only two reads
fit in the depth, and with a limit of one every read fills its run and
the wait after a full run is checked for every phase, rank pair and RDLAT
of the range.

==================================  =========  =========
Field                               profile0   profile1
==================================  =========  =========
tRCD, tRP, tRAS, tRC                2 2 3 5    3 2 5 7
tRTP, tWR, tWR_CRC_DM               2 2 3      3 1 2
tCCD_S, tCCD_L, tRRD_S, tRRD_L      4 5 2 5    5 6 5 6
tWTR_S, tWTR_L (CRC and DM)         2 3 (3 4)  3 4 (4 5)
tFAW                                17         19
RL, WL, PL                          5 2 0      6 3 2
tRFC1, tRFC2, tRFC4                 5 4 3      7 5 4
tXP, tCKE, tCKESR, tXPR             2 2 3 2    3 3 4 3
tMOD, tMRD                          3 2        4 3
tXS, tXSDLL, tZQinit, tZQCS         6 8 6 4    8 10 7 5
RTW, R2R_RANK, W2W_RANK, W2R_RANK   7 2 2 2    6 1 3 1
==================================  =========  =========

6.1.2 Depth
~~~~~~~~~~~

Commands are placed from clock 2, when the derived delays have loaded, and
a command placed in clock ``t`` is on the DFI bus in clock ``t+2``. The
assertions are sampled at the clock edge, so a command on the DFI bus in
clock ``c`` that breaks a rule fails the proof at step ``c+1``, and a proof
of depth ``d`` checks the DFI bus up to clock ``d-2``. Both ranks start with
CKE low, so the first command of a rank is its PDX, and the rank's first
activate is placed in clock 3 at the earliest. At depth 9 the tasks
``free`` and ``full_profile1`` check every command placed up to clock 5
(CK 20 to 23), which holds every rule between two commands of a rank whose
chain from the rank's PDX fits in that time: tRCD, tRAS, tRP, tRC, tRRD,
tCCD, tWTR, tRTP, tWR, the rank switch gaps, RTW, tRFC, tMOD, tMRD, tZQCS
and the 2N placement among them. tCKE and tXP after a second PDX are
reached as well, because a rank can power down in clock 3, power up again
in clock 4 and take its next command in clock 5. The following are not
reached:

* tFAW, which needs five activates of a rank. A rank takes at most one
  activate per clock, so the fifth is placed in clock 7 at the earliest and
  is on the DFI bus in clock 9, which needs depth 11. With profile1, four
  times tRRD_S is 20 CK, more than tFAW (19 CK), so tFAW can never bind;
  the task ``faw`` therefore uses profile0 (tRRD_S 2, tFAW 17), where five
  activates in consecutive clocks are 16 CK apart. It offers only
  activates, precharges and the PDX that powers a rank up, so that depth 11
  fits in the time of ``make formal``.
* The longest chain of the profiles, a WRA followed by an ACT to its bank
  (WL + 5 + tWR_CRC_DM + tRP = 12 CK), which reaches the DFI bus in clock
  8. ``full_profile0`` at depth 10 covers it for profile0.
* tXSDLL, which cannot be broken in either profile, because the bank unit
  also holds the activate tXS after SRX and the read tRCD after it, and
  tXS + tRCD is at least tXSDLL in both.
* A rule broken only after a first pass of the same rule, such as a second
  lap of the tFAW history.
* The count of a run longer than one read, which the unit test of the bank
  unit and the bound rules of the top-level tests check at ``SCD_RD_RUN``.

The task ``free`` takes every timing field as a free constant and covers
the same chains for every value whose chain fits in clock 5. It is the
timing proof of ``make formal``, and the test bugs F01, F02 and F04 to F08
run against it. An earlier run of the same harness with fields of 1 to 6 CK
took 529 s for its ninth step alone, which is why the free range is 1 to 3
CK for every field but tFAW and tXP. The fixed profiles reach longer
timings (tRC 7, tXSDLL 10, tFAW 19) and run in ``make formal-full``.

6.1.3 Results
~~~~~~~~~~~~~

The timing tasks and the test bugs F01 to F08 are listed with the other
proofs in section 6.4.

6.2 Order, Exactly-Once and Age
-------------------------------

The scheduler and the AXI port are proved against rules written from the
unit interfaces and the interface specification, sections 6.2 to 6.8, and
not from the RTL. The rules see the ports of the unit and, for the
scheduler, the retirement of each write entry, which no port shows. It is
taken from the write queue's ``wr_freeing`` inside ``scd_sched``, by a
hierarchical reference in the proof harness and by name through the bind in
simulation. The same modules are used by the proof harnesses and by the
bound checkers, as the following table shows.

===========================  ================  ====================================
Module                       Bound to          Content
===========================  ================  ====================================
``scd_sched_order_rules``    ``scd_sched``     line shadow of every read and write
                                               entry, rollback selection, pick,
                                               retirement, order and age rules
``scd_sched_order_checker``  ``scd_sched``     one concurrent assertion per rule
``scd_axi_order_rules``      ``scd_axi_port``  AR and AW lists in request order,
                                               W beat and line counts, R and B
                                               rules
``scd_axi_order_checker``    ``scd_axi_port``  one concurrent assertion per rule
===========================  ================  ====================================

The checkers are bound in ``tb_sched``, ``tb_axi_port`` and the top-level
testbench (``scd_tb_bind.sv``), so every one of these simulations asserts
the rules that the proofs check. A rename of ``wr_freeing`` breaks the
build of these testbenches and of the proof, never the check alone.

6.2.1 Scheduler Rules
~~~~~~~~~~~~~~~~~~~~~

The rules keep, for each entry, the line it was inserted with and the
events seen since then: the accepted column command, the forward,
``rd_done_valid``, ``rmw_done_valid``, ``rd_fail_valid``, the rollbacks of
the unit interfaces, section 12, and the retirement of a write entry. A
read entry is followed from its insert to ``rd_done_valid`` and a write
entry from its insert to its retirement. A write that retires after its
column command hides the older writes of its line, which then count for no
read as a forward source or as an older write. A write that the halt flush
drops unwritten hides none, because a read inserted before it still
forwards from the youngest write older than the read (interface
specification, sections 6.3 and 8.6). A scrub inserted while a write of
its line is queued, that is live and not retiring in that clock, is
dropped and takes no entry. The rollback selection follows the table of
the unit interfaces, section 12, with the issue time taken from the slot
bus. A rolled-back entry must be picked again, and an entry that retires
or delivers in the clock of the rollback is not rolled back. The rules
are listed in the following table.

=================  ========================================================
Rule               Broken when
=================  ========================================================
allocation         An insert names a read entry that is live, or a write
                   entry that has not retired.
read pick          A column read is offered for a read entry that is not
                   live, or that has been accepted or forwarded and not
                   rolled back since.
write pick         A column write is offered for a write entry that is not
                   live, that has been written and not rolled back since,
                   that is a scrub which completed clean, or whose merge
                   has not completed.
merge pick         A merge read is offered for a full write, after the
                   merge or the write, or a second time with no rollback
                   in between.
forward pick       A forward is offered for a read that is not live or
                   already served.
completion         ``rd_done_valid`` or ``rmw_done_valid`` names an entry
                   with no read or merge read outstanding.
retirement         A write entry retires unwritten, before the larger of
                   CRC_WIN and PAR_WIN and SCH1.RETAIN clocks have passed
                   since its issue time, under the freeze, while a
                   forward names it, or while a read inserted behind it
                   still waits to forward from it (it is the youngest
                   write of the read's line, and full, a scrub or ECC is
                   on). A scrub that completed clean may
                   retire at once.
failure report     ``rd_fail_valid`` names an entry that has not failed, or
                   names it a second time.
holds              A candidate is offered under the freeze, a column read
                   under the read hold, or any candidate to a held rank.
read after write   A read is offered to the DRAM while the youngest older
                   write of its line (not a scrub) is queued.
forward source     A forward names a write that is not queued, not older
                   than the read, not of its line, partial and not merged,
                   or not the youngest older write of the line.
write after read   A write is offered while an older read of its line has
                   neither delivered nor been forwarded.
write after write  A write is offered while an older write or scrub of its
                   line is unwritten, also when the older write has been
                   rolled back after the younger one was written.
age                An entry has waited more than SCH0.AGE_CAP plus a slack
                   for its column command (section 6.2.2).
late read          A read is placed while an older read of its bank has
                   been late for two clocks (section 6.2.2).
=================  ========================================================

An entry is issued exactly once between two rollbacks, and it retires
exactly once. The bounded proof shows the first half of that and the
absence of a second retirement. That every entry is issued again after a
rollback and retires at all is a liveness property, which the age rule
bounds.

6.2.2 Age Bound
~~~~~~~~~~~~~~~

The wait of an entry counts the clocks in which it waits for its column
command, from its insert or from the rollback that returned it to pending.
A read-modify-write or scrub waits for its merge read and then for its
write. Clocks in which the specification stops the scheduler from serving
the entry are not counted. The following table lists them with the reason.

========================================  ==================================
Clock not counted                         Reason
========================================  ==================================
rank held by refresh, power-down,         No candidate may go to that rank
self-refresh or initialization            (Unit Interfaces, section 4).
(``rank_hold``)
rank held in a training mode by training  The bank unit refuses every
or drift (``train_hold``,                 scheduler command to the rank. A
``drift_busy``)                           drift measurement can hold a rank
                                          for several thousand clocks.
freeze (``err_freeze``)                   No candidate is offered.
read hold (``err_rd_hold``), for reads    No column read is offered. Writes
and merge reads only                      go on.
candidate refused with nothing placed,    A controller or PHY update stops
and the clocks after it until the next    the bank unit for as long as the
placement (``cas_accept``,                PHY asks, and the scheduler sees
``act_accept``, ``pre_accept``)           it only as refused candidates.
========================================  ==================================

The specification promises no bound across those clocks, so none is
checked there. After a rollback the bound is checked from the clock after
the rollback. The entry keeps its age in the scheduler (interface
specification, section 6.7), so it is late at once if it was late before,
but the specification does not say that the first wait and the wait after
the rollback add up to one bound. The unit testbench and the proof have no
training or drift unit and tie the training-mode hold to 0. In simulation
the slack is 4,096 clocks.

The age bound is loose, so it does not show that aging works: a scheduler
that never marks a read late still meets it at the proof size. The late
read rule counts exactly instead. It follows the interface specification,
section 6.4, for reads of the read queue: a read that has waited AGE_CAP
clocks is late and is served ahead of every younger read of its bank. The
wait counts from the clock after the insert, in which the entry is first
queued, and goes on through holds and rollbacks, because an entry keeps its
age (interface specification, section 6.7). Because the bank reservation
and the candidate register each take one clock, a read is judged two clocks
after it turns late. The rule is not applied to a placed read that is late
itself, to a late read that was offered and refused in the clock before, or
when no other read of the read queue was offered in the clock before,
because the bus may have turned to reads only then and a late read reserves
its bank only in the read direction. Reads that wait for a forward are never
late.

6.2.3 AXI Port Rules
~~~~~~~~~~~~~~~~~~~~

The rules keep the accepted AR and AW bursts in request order. An R beat
belongs to the oldest open burst of its ID, and a B response to the oldest
open write burst of its ID. The W beats and the write lines that each
write burst needs are counted from its length, start address and burst
type, with no line for a burst answered with SLVERR. The rules are listed
in the following table.

==============  ==========================================================
Rule            Broken when
==============  ==========================================================
R extra         An R beat is offered for an ID with no open read burst.
RLAST           RLAST is not set on exactly beat ARLEN of the burst.
R response      A read burst in error is answered without SLVERR.
R interleave    An R beat of another ID is offered inside a burst.
B extra         A B response is offered for an ID with no open write
                burst.
B early         A B response is offered before every W beat and every
                line of its burst has been taken.
B response      BRESP is SLVERR for a legal burst or OKAY for a burst in
                error.
tracking        More than 63 bursts of one kind are open.
==============  ==========================================================

6.2.4 Proof Environment
~~~~~~~~~~~~~~~~~~~~~~~

The scheduler is proved at the smallest size the module accepts. Inserts
use two bank groups, bank 0, two rows and two columns, so that lines meet
and rows conflict, and they follow the arbiter's grant rule on the
registered free flags. The bank unit is modelled by its open state, which
follows the accepted candidates, and by free ready hints. A candidate to a
bank in the matching state whose hint is set is accepted, and each hint of
each bank is set at least once in every FAIR clocks. Accepted candidates
appear on the slot bus in the next clock. Forwards are taken in every clock
with no WR on the slot bus, and lines are returned in issue order 2 to
RETURN clocks after issue. ``err_now`` starts at any value, so issue times
wrap.

The error unit is modelled from the interface specification, sections 8.4
and 8.5. The freeze, the read hold and the rank hold are free. A rollback
is a free one-clock event with free qualifiers. It comes only under a
freeze, or under a read hold with ``rb_wr_en`` clear, raised at least one
clock before, and never in a clock with a read on the slot bus. Its bounds
``rb_rd_since`` and ``rb_wr_since`` lie less than 2,048 clocks behind
``err_now``, as the error unit's do, because a bound further away would
select an older write of a line without the younger one. ``full_order``
found such a trace at step 15 before this constraint was added. Because
the error unit rolls back only once no read is outstanding, every DRAM line
still queued in the data path model must be selected by the rollback, and
those lines are discarded in its clock. A read named on ``rd_fail_valid``
is completed in issue order with the other lines, a scrub with
``rmw_done_keep`` clear. The configuration is WR_HI 2, WR_LO 1, PAGE_TO 4,
FWD_WAIT 2, a parity window of 1 and one read retry. The CRC window and
RETAIN are 1 and 0 in the tasks ``order``, ``late`` and ``full_age``, and 2
and 3 in ``full_order`` and ``full_order_ecc``. AGE_CAP is 8, and 2 in
``full_age``. Scrubs and read-modify-writes occur only with ECC on, which
``full_order_ecc`` and ``full_cover`` set.

The order task is bounded at 14 clocks, and ``full_order`` and
``full_order_ecc`` at 15. The longest programmed time in these tasks is the
retention of a written entry. A write is placed in clock 9 at the earliest
(``full_cover`` shows the first forward in clock 7 and the first write in
clock 9) and is on the slot bus in clock 10, which is its issue time. It
retires once more than CRC_WIN (the larger window in these tasks) and at
least RETAIN clocks have passed, so
in clock 13 with a CRC window of 1 and no retention, and in clock 14 with 2
and 3. The assertions are sampled at the clock edge, so an event in clock
``c`` is judged at step ``c+1``, and a depth of 14 judges the first
retirement of the order task, which is why that task uses the shorter
windows. ``full_cover`` (ECC on) also shows a written entry rolled back in
clock 11, and a retirement and a read issued again after a rollback in
clock 12. A depth of 15 judges the first retirement with the windows of 2
and 3, one clock after that of the order task, and test bug F27 (a written
entry retires under the freeze) fails ``full_order`` at step 14 at that
depth. Both full tasks were first set to 16 clocks, but neither finished
step 15 within 40 minutes (section 6.4), so they are bounded at 15.

The late task is bounded at 16 clocks. The first read is inserted in clock
2 at the earliest, is queued from clock 3 and, with AGE_CAP 8, is late in
clock 11 and judged from clock 13. Another read must have been offered in
the clock before, and a younger read of its bank placed, which the test
bugs F20 and F26 reach at step 15. F26 marks a read late one clock after
the age cap, so the rule leaves no clock of slack.

The age bound is AGE_CAP + E(FAIR + RETURN) clocks from insert for E
entries, which allows one ready hint and one line return for every entry
that may be served first. E counts the entries of both queues, so the
bound also covers the column commands of the other bus direction that may
pass a late entry (interface specification, section 6.4). With AGE_CAP 2,
FAIR 2, RETURN 2 and eight entries the bound is 34 clocks. The task
``full_age`` is bounded at 38 clocks and the first insert is in clock 2,
so it covers the entry inserted in that clock against every request
inserted after it. It has the holds and the rollbacks of the order tasks,
and runs in ``make formal-full`` only, because ``make formal`` must finish
within its time on two cores (section 6.4).

The AXI port has no size parameter, so it is proved whole, with reads and
writes of both IDs live in one harness. The master uses two IDs, addresses
below 256 bytes, bursts of up to four beats of any size and type, holds
every request until it is taken, and drives RREADY and BREADY freely. The
data path returns each requested read line once, in any order, tagged with
its line address in both halves, and also sends lines of other ports.
Every R beat must carry the line and half of its address. A cover shows a
read and a write burst of one ID open together while R and B are both
offered.

6.2.5 Results
~~~~~~~~~~~~~

The scheduler and AXI port tasks and the test bugs F20 to F29 are listed
in section 6.4. The AXI port covers (``full_port_cover``) reach a read and
a write burst of one ID open together with R and B both offered in clock
5, and two read bursts and two write bursts of one ID answered in clock 7.

Each proof is bounded, so a rule broken only after the stated depth, or
only at a larger size, is not found by it. The simulations cover the full
size with rollbacks, scrubs and holds, because the checkers are asserted in
``tb_sched``, ``tb_axi_port`` and every top-level test (for example
rd_fault_rmw and scrub_rmw_race). The pending forward part of the
retirement rule has passed ``tb_sched`` (seed 1) and has not yet run in the
top-level tests. The late read rule with the AGE_CAP limit has passed
``tb_sched`` (seeds 1 and 2) and has not been run in the top-level tests.

The replay property of the statement of work (a replayed write lands
exactly once with no stale read) is proved in section 6.3.

6.3 Alert Replay
----------------

The alert replay proof joins ``scd_sched`` to the parts of ``scd_err`` that
fix the windows and drive the rollback: ``scd_err_alert``,
``scd_err_hist`` and ``scd_err_seq``, wired as ``scd_err`` wires them. The
register block and the read recovery are left out, and their outputs are
replaced by the fixed configuration below and by an idle read recovery. The
harness is ``dv/formal/scd_alert_formal.sv`` and its tasks are in
``dv/formal/alert_replay.sby``.

The rules that see only the ports of ``scd_sched`` are kept in
``dv/sva/scd_alert_replay_rules.sv``. The proof harness uses them, and
``scd_alert_replay_checker`` binds the same module to every ``scd_sched`` of
the top-level testbench. The rules that need the DRAM contents stay in the
harness, because in simulation the reference memory of the testbench checks
the data.

6.3.1 Proof Environment
~~~~~~~~~~~~~~~~~~~~~~~

The scheduler has the size of the order proof (one rank, two banks per
group, four read and four write entries) and ECC off. The environment is
listed in the following table.

=====================  ======================================================
Item                   Content
=====================  ======================================================
Configuration          PAR_WIN 2, CRC_WIN 3, CRC_PW 6 CK, PAR_PW 8 CK,
                       GLITCH 4 CK, STUCK never reached, tRP and tMOD 1 CK,
                       WCRC and CAPAR on, RD_RETRY 1, SCH0 and SCH1 as in
                       the order proof with AGE_CAP 8.
Requests               At most three, inserted up to clock 8 under the
                       arbiter's grant rule, reads and full or partial
                       writes to two lines that share bank 0 and a column
                       and differ in row, so that they conflict.
Placement              One command per clock on the slot bus. The first
                       legal command is placed, in the order recovery
                       command, column, activate, precharge, and the
                       placement keeps the open state of every bank. The
                       recovery's PREA closes every bank.
ALERT_n                Free samples in every phase, so the pulse start and
                       width are chosen by the solver.
Data path              Forwards in every clock with no WR on the slot bus.
                       Lines are released in issue order, a DRAM line no
                       earlier than PAR_WIN + 1 clocks after issue. The
                       discard marks every read with an issue time at or
                       after its bound, including the read on the slot bus.
                       ``rd_inflight`` is high while a DRAM read is
                       outstanding.
Data                   Each request carries its insert number, and the line
                       starts at 0.
=====================  ======================================================

The device holds one tracked line, which the solver picks and holds. It
follows the error rules of JESD79-4, sections Command/Address Parity and
Write CRC, as the interface specification, section 8.4, and the protocol
models, section 6.3, state them:

* A command with a parity error is ignored. Every later command is executed
  or ignored, free for each command, until the alert rollback. This covers
  both the unknown time before ALERT_n falls and the time in which it is
  low or the pulse width has not passed.
* A write with a CRC error leaves the line as it was or writes garbage. The
  protocol models drop it, and garbage covers the reading in which the
  device completes the write.
* A read that is ignored returns garbage.

A fault falls on a scheduler command on the slot bus while no recovery runs.
Every fault lies in the window of the next alert, so the alert time T0 is at
most PAR_WIN (parity) or CRC_WIN (CRC) clocks after the faulty command, and
a pulse that ends while a parity error is pending is wider than CRC_PW.
Column commands execute on the row that the controller opened. A dropped
ACT or PRE could only put a later column command on another row if an ACT
and a column command followed it before ALERT_n fell, which takes tRP plus
tRCD, more than tPAR_UNKNOWN.

6.3.2 Properties
~~~~~~~~~~~~~~~~

The properties are listed in the following table. The first five are the
port rules of ``scd_alert_replay_rules``.

==================  ===========================================================
Property            Broken when
==================  ===========================================================
window read         A read or merge read that was out with an issue time in
                    the parity window at T0 delivers before it is issued
                    again. T0 is the clock in which ``err_freeze`` rises.
write once          A write entry is written again with no alert rollback
                    of it in between.
write kept          A write with an issue time in the write window at the
                    alert rollback (CRC_WIN or PAR_WIN, the larger while
                    WCRC is on) is allocated again or leaves the queues
                    before its next write, or no rank is pending while it
                    waits for it.
read kept           A read of the parity window rolled back at the alert
                    leaves the queues before its next command, or no rank
                    is pending while it waits for it.
freeze              A candidate is offered while ``err_freeze`` is high.
read data           A read of the tracked line delivers anything but the
                    number of the youngest write of the line inserted
                    before it.
write order         A write of the tracked line is placed while a younger
                    write of the line is written and not rolled back.
final line          The queues are empty and no freeze is held, and the
                    tracked line does not hold the number of the youngest
                    write of the line.
==================  ===========================================================

The final line is checked where the scheduler reports empty queues, not in
the clock of the rollback, because the rolled-back writes are written
again only after it. An owed write that is never written again is caught by
the write kept rule once its entry leaves the queue or once nothing else is
pending.

6.3.3 Depth
~~~~~~~~~~~

The cover task (``full_cover``, 26 clocks) shows the clocks at which the
cases are first reached. The following table gives them for the current
tree and for the earlier tree on which the depth of the replay task was
chosen.

==============================================================  ======  =======
Case                                                            Clock   Earlier
==============================================================  ======  =======
CRC replay, rollback                                            8       8
Parity replay, rollback                                         12      11
Tracked write written again after a CRC replay                  17      17
Tracked write written again after a parity replay               21      20
Queues empty after a CRC replay that wrote the tracked line     25      25
==============================================================  ======  =======

The earliest rollback comes 2 clocks (CRC) or 6 clocks (parity) after the
first write could be on the slot bus, because a parity recovery waits for
PAR_PW and places PREA, MR5 and the second PREA with tRP and tMOD between
them. A written-again write then needs its activate and column command,
and the queues empty only CRC_WIN clocks (the larger window there) after its issue. The replay task is
bounded at 22 clocks. It covers both kinds of rollback and the
written-again write after a CRC replay (clock 17) and after a parity replay
(clock 21). The first settled point after a
CRC replay (clock 25) is beyond the bound as well, and on the earlier tree
no settled point after a parity replay was reached within 26 clocks. The
final line property is therefore not exercised after any replay by the
tasks of ``make formal``, and a lost write is caught there by the write
kept rule and the read data property instead.

The ``full_replay`` task widens the environment to four requests on all
eight lines of the order proof, inserted up to clock 12, with free
placement. Its solver time roughly triples with every step past step 13
(82 s for step 15 and 248 s for step 16 on the shared machine), so it is
bounded at 17 clocks, which covers the rollbacks of both kinds of replay
but not the writes written again after them. It runs with ``make
formal-full`` only.

6.3.4 Results
~~~~~~~~~~~~~

The replay tasks and the test bugs F40 to F44 are listed in section 6.4.
The cover steps of the current tree in section 6.3.3 come from
``full_cover`` in the ``make formal-full`` runs of section 6.4, and both
runs reached every cover at the same step. The earlier steps come from a
run at depth 28 (206 s), which also held a cover of a settled point after
a parity replay and failed only on that cover.

6.3.5 Against the Protocol Models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The Murphi models (Protocol Models) check the protocol exhaustively for
three requests and one or two faults, with several devices per rank, MPR
and power states, read word loss and its recovery, and the recovery's own
command legality, but on an abstraction of the scheduler and with time as
an order of window ages. This proof checks the RTL of the scheduler and of
the recovery sequence against the same rules: the real window bounds in
clocks, the discard and rollback in the clocks where they happen, the
entry states, bus turns, row conflicts and re-activation after the
recovery's PREA. It is bounded and small, has one device and one tracked
line, no ECC, no read recovery, no training, drift or power commands, and
no faults on the recovery's own commands. A fault that needs more than
three requests, or a row conflict on more than one bank, is covered only
by the models and the simulations.

6.4 Results
-----------

The tasks run with ``abc bmc3`` and the covers with yices. Every task is
bounded at the depth given, and none is proved by induction; section 6.5
gives the reason. Times are those of SymbiYosys's summary for each task,
wall clock with the CPU time in brackets, including elaboration, measured
on the shared 8-core build machine at a load of 10 to 16. The tasks of
``make formal`` were timed in one run of ``taskset -c 0,1 make formal``
with JOBS=2 on the current tree. The ``full_`` tasks were timed in the
second of the two runs of ``make formal-full`` described below the table.
A test bug is a row of ``dv/formal/bugs.tsv``, and the step is that of the
first failing trace from ``make formal-bugs``. The results are listed in
the following table.

===================  ===========  ========  =======  ==================  ======================
Task                 Target       Depth     Result   Time                Test bugs that fail it
===================  ===========  ========  =======  ==================  ======================
dfi_timing free      formal       9         pass     462 s (277 s) [2]   F01, F02, F04 to F08
dfi_timing faw       formal       11        pass     353 s (246 s) [2]   F03
sched_order order    formal       14        pass     153 s (119 s)       F21 to F25, F27, F28
sched_order late     formal       16        pass     35 s (32 s)         F20, F26
axi_order port       formal       8         pass     135 s (85 s)        F29
alert_replay replay  formal       22        pass     275 s (271 s) [3]   F40 to F44
full_profile0        formal-full  10        pass     799 s (556 s)
full_profile1        formal-full  9         pass     213 s (166 s)
full_age             formal-full  38        pass     410 s (275 s)
full_order           formal-full  15        pass     553 s (409 s) [1]
full_order_ecc       formal-full  15        pass     699 s (557 s) [1]
full_port            formal-full  10        pass     309 s (210 s)
full_replay          formal-full  17        pass     329 s (247 s)
full_cover (sched)   formal-full  14        pass     56 s (46 s)
full_port_cover      formal-full  8         pass     88 s (84 s)
full_cover (replay)  formal-full  26        pass     77 s (70 s)
===================  ===========  ========  =======  ==================  ======================

[1] Bounded at 15 clocks after neither task finished 16 (section 6.2.4).
On a copy with test bug F27, ``full_order`` at 15 clocks fails at step 14
(285 s, ``sby`` alone), where the first retirement with the windows of 2
and 3 is judged.
[2] Timed before the read run limit. With it, free and faw were run again
alone with ``sby`` and pass (221 s (214 s) and 299 s (287 s)), and F08
fails free at step 8. The ``full_`` tasks have not been run with the read
run limit.
[3] Raised from 21 to 22 clocks, so that it reaches the rewrite of the
tracked write after a parity rollback, and timed alone with ``sby``.

``taskset -c 0,1 make formal`` with JOBS=2 took 13 min 1 s (780 s wall,
952 s of user CPU) for the six tasks, within the 15 minutes aimed at. The
machine was shared with other work at a load of about 15, and the two cores
of ``taskset`` were not reserved for the run.

``make formal-full`` was run twice on the current tree with JOBS=2, at a
load of 11 to 17. In the first run, which took 63 min 16 s, ``full_order``
and ``full_order_ecc`` were bounded at 16 clocks. Both passed steps 0 to
14, in 579 s and 876 s of solver time, and were stopped after 40 minutes on
step 15 with no result, so both failed. The other eight tasks passed at
the depths of the table. With the two tasks bounded at 15 clocks, the
second run passed every task in 30 min 59 s. An earlier run on the tree
before the exact late mark had failed both tasks at step 15 on a rollback
bound that the error unit cannot give, which led to the constraint of
section 6.2.4.

The deliberate test bugs of ``dv/formal/bugs.tsv`` are applied one at a
time to a copy of the RTL by ``make formal-bugs``, and each must fail its
task. These are deliberate test bugs and never part of the product. One
run of ``make formal-bugs`` with JOBS=2 on the current tree caught all 22
rows in 22 min 17 s. The results are listed in the following table, with
the wall time of each row.

=====  ===================================================  ======  ==============
Id     Test bug                                             Task    Result
=====  ===================================================  ======  ==============
F01    tRCD one CK short                                    free    step 7, 201 s
F02    read rank switch gap one CK short                    free    step 8, 231 s
F03    tFAW history with three of its four places           faw     step 10, 272 s
F04    gear-down commands placed on phases 1 and 3          free    step 5, 174 s
F05    write rank switch gap one CK short                   free    step 8, 186 s
F06    DFI second gear-down phase not repeated              free    step 6, 145 s
F07    tXP one CK short                                     free    step 8, 148 s
F20    a rolled-back read stays issued and is never issued  late    step 15, 35 s
       again
F21    a forwarded read is rolled back and issued a second  order   step 10, 46 s
       time
F22    a write ignores the older write of its line          order   step 9, 51 s
F23    a read goes to the DRAM while an older write of its  order   step 8, 49 s
       line is queued
F24    a write retires while a read still waits to forward  order   step 13, 123 s
       from it
F25    the forward source is the oldest queued write of     order   step 8, 44 s
       the line, not the youngest
F26    the late mark of an entry is set one clock after     late    step 15, 41 s
       the age cap
F27    a written entry retires under the freeze             order   step 13, 124 s
F28    a write rollback leaves the entry written            order   step 13, 77 s
F29    a read burst of an ID starts before the older burst  port    step 6, 131 s
       of that ID
F40    write window of the rollback request one clock       replay  step 19, 229 s
       short (``scd_err_seq``)
F41    write window compared one clock short in the write   replay  step 19, 195 s
       queue
F42    write entry 0 never rolled back                      replay  step 16, 71 s
F43    discard bound one clock short, so the oldest read    replay  step 12, 40 s
       of the parity window is delivered
F44    no discard at the alert                              replay  step 12, 35 s
=====  ===================================================  ======  ==============

F20 and an earlier form of F26, in which a read never became late, passed
the age bound before the late read rule was added, because a read that is
never late still meets a bound of 34 clocks at the proof size. F07 passed
the free task while tXP was taken from 1 to 3 CK, because no such tXP
binds after a PDX in phase 0. F24 and F27 passed the order task at 14
clocks while it used a CRC window of 2 and RETAIN 3, because the first
written entry then retires in clock 14, and F24 also needed the pending
forward part of the retirement rule. F03 cannot fail a task with profile1, whose tRRD_S of 5
CK keeps five activates more than tFAW apart.

6.5 Induction
-------------

Each task of ``make formal`` was also run in ``prove`` mode with ``abc
pdr``, and the late task with k-induction (``smtbmc`` with yices, 16
steps). None closed, so every result of section 6.4 is bounded. The runs
are listed in the following table. The time is the wall time of
SymbiYosys on the shared machine, elaboration included, and the frame is
the last one that ``abc pdr`` reached before the time limit.

==========  ===========  =======  ===========================================
Task        Engine       Time     Result
==========  ===========  =======  ===========================================
free        abc pdr      420 s    open at frame 6, stopped at the limit
faw         abc pdr      180 s    open at frame 5, stopped at the limit
order       abc pdr      180 s    open at frame 7, stopped at the limit
late        abc pdr      300 s    open at frame 6, stopped at the limit
late        k-induction  239 s    base case passes 16 steps, and the
                                  induction step fails on the late read
                                  rule from an unreachable state
port        abc pdr      420 s    open at frame 5, stopped at the limit
replay      abc pdr      180 s    open at frame 8, stopped at the limit
==========  ===========  =======  ===========================================

An induction step on these harnesses starts from any state of the rule
shadows and of the RTL. It would need invariants that tie each rule age to
the matching timer of the bank unit, each shadow entry to its queue entry
and its late count, and the 12-bit issue times of both to ``err_now``.
Without them the step fails on unreachable states, as the late task shows.
The depths are instead chosen from the longest programmed timing or age
bound in the proved range, as sections 6.1.2, 6.2.4 and 6.3.3 give and the
following table sums up. A rule that can only be broken after the stated
depth is not covered.

==============  =====  ==========================================================
Task            Depth  Longest bound reached
==============  =====  ==========================================================
free            9      Commands placed up to clock 5 on every chain from a rank's
                       PDX that fits there, with every field up to 3 CK, tXP
                       after a second PDX with tXP up to 7 CK included.
faw             11     The fifth activate of a rank, placed in clock 7 and on the
                       DFI bus in clock 9, against tFAW 17 CK.
order           14     The first retirement of a written entry with a CRC window
                       of 1 and no retention.
full_order      15     The first retirement of a written entry with a CRC window
                       of 2 and RETAIN 3, in clock 14. 16 clocks did not finish
                       in 40 minutes.
full_order_ecc  15     The same with ECC on.
late            16     The first read late after AGE_CAP 8 clocks, in clock 11,
                       judged from clock 13.
port            8      Two read bursts and two write bursts of one ID answered,
                       which the cover reaches in clock 7.
replay          22     The rewrite of the tracked write after a parity
                       replay, which the cover reaches in clock 21 (clock 17
                       after a CRC replay).
==============  =====  ==========================================================

7 Mutants
=========

``dv/mutants/mutants.tsv`` holds the deliberate test bugs. Each row is a
one-line fault in the RTL with its id, file, line, old text, new text and
the unit test that must catch it. ``dv/mutants/run.sh`` applies each row to
a copy of ``rtl/``, ``dv/`` and ``sw/``, never to the product, builds the
row's unit testbench with the flags, coverage and optimization level of
``make test``, and runs it with seed 1 and ``+first_error_fatal``, which
makes every unit testbench stop with ``$fatal`` at its first error (tb_axi_port
always does). Every compile group without the
mutated module is then taken from the compiler cache that ``make test``
filled. The first row of every unit is run ahead of the others, so that
the later copies of a unit find the cache filled when ``make mutants`` runs
alone.

7.1 Drawing Rows
----------------

``dv/mutants/draw.sh SEED COUNT TEST FILE...`` picks lines of the given
files with ``shuf`` and applies the first fault operator that fits each
line. Half of the rows of a draw fall on control lines (conditions, states,
handshakes), and a unit with fewer control lines than that takes the rest
from its data lines. New rows are numbered from the highest id in the table,
so the id of a removed row is never used again. Later draws only add rows.

Rows M31 to M46 were drawn with seed 7 in one run per unit, as listed in
the following table.

============  =====  ========  ============================
Rows          Count  Test      Files
============  =====  ========  ============================
M31 to M34    4      err       ``rtl/err/scd_err*.v``
M35 and M36   2      train     ``rtl/train/scd_train*.v``
M37 and M38   2      drift     ``rtl/train/scd_drift*.v``
M39 and M40   2      wcrc      ``rtl/common/scd_wcrc.v``
M41 and M42   2      ecc_log   ``rtl/err/scd_ecc_log.v``
M43 and M44   2      scrub     ``rtl/err/scd_scrub.v``
M45 and M46   2      regs      ``rtl/regs/*.v``
============  =====  ========  ============================

``scd_wcrc`` has no control line, so both of its rows are on data lines,
and 7 of the 16 rows are on control lines.

``dv/mutants/draw.sh SEED each FILE:TEST...`` draws one row per file, each
with its own test. The files are ranked by their share of control lines, and
the upper half of the ranking (rounded down) gives control lines and the
rest data lines. A file without a line of its kind takes one of the other
kind. Rows M47 to M86 were drawn this way with seed 11, one on every RTL
file that had no row, each with the unit test of its unit. ``scd_fifo``
takes the AXI port test, and the other files of ``rtl/common`` take the
test of the unit that instantiates them. 20 of the 40 rows are on control
lines. The following files were left out of the draw.

==========================  ==================================================
File                        Reason
==========================  ==================================================
``scd_top.v``               only instances and wiring of the units
``scd_bank.v``              no line that the candidate filter accepts
``scd_sched_queue_pick.v``  no line that the candidate filter accepts
``scd_ram_1p.v``            not instantiated in either build
``scd_ram_1r1w.v``          every candidate line is in the ASAP7 macro branch,
                            which no simulation compiles
==========================  ==================================================

Rows M89 to M102 were drawn the same way with seed 2026122201, one on each
file split out of a larger file after the seed 11 draw, and one each on
``scd_sched_queues.v`` and ``scd_err.v``, which hold logic of their own
besides their instances.
The four files of ``rtl/datapath`` take the data path test, the ten files of
``rtl/sched`` the scheduler test, ``scd_bank_timer_array.v`` the bank test
and ``scd_err.v`` the error unit test. 7 of the 14 rows are on control
lines. The following files were left out of this draw.

===========================  =================================================
File                         Reason
===========================  =================================================
``scd_sched_queue_banks.v``  no line that the candidate filter accepts
``scd_sched_queue_pick.v``   no line that the candidate filter accepts
``scd_sched.v``              only instances and wiring
``scd_bank.v``               its one line of logic, the activate hold mask, is
                             not a candidate, and the only candidate is the
                             header of its generate loop
``scd_top.v``                its gating logic is reached only by the top-level
                             tests, and a row runs a unit test
===========================  =================================================

7.2 Verdicts
------------

A row is killed when its test fails, which includes a failed assertion and
the testbench's cycle watchdog. A build error or the 600-second wall-clock
limit of ``run.sh`` is no kill, and ``run.sh`` reports such a row as
``NOBUILD`` or ``TIMEOUT`` and counts it as not run. A row that survives
gets a new test case in its unit testbench, or is proved equivalent by
``dv/mutants/equiv.sh`` and listed as ``equivalent:<id>`` in
``dv/known_issues.txt``. At most
two rows of the whole table can be waived, each listed as ``waived:<id>``
with its reason. The design is never changed to kill a row.

A row leaves the table only when its mutant no longer builds or its line is
gone. A line that has only moved is followed, and the row keeps its id with
the new line number and text. ``run.sh ID...`` runs only the named rows.

7.3 Results
-----------

The table holds 107 rows, M01 to M113 without M02, M17, M56, M69, M97 and
M101. M56 left it because it does not build (a zero-width timer in the extra
generate pass), and M69 and M02 because their lines are gone (M02 mutated
the completed-burst counter of ``scd_axi_port_wr``, which a queue of
completion marks replaced). M97 and the first M107 were run before they
were committed and then left out; they are back as M108 and M109. M87 was
drawn with seed 2026122101 on ``scd_err_halt.v``, the file of the channel
halt, with the error unit test (``draw.sh 2026122101 1 unit/err
rtl/err/scd_err_halt.v``), and M88 with seed 88 on ``scd_bank_run.v``, the
file of the read run limit, with the bank unit test. The table below gives
the result of one run of ``make mutants`` on the RTL of this release, in
the CI run on eight cores (17 min 29 s wall), in which every row was killed
or proved equivalent.

==========  ====  ======  ==========  =========
Test        Rows  Killed  Equivalent  Surviving
==========  ====  ======  ==========  =========
axi_port    6     6       0           0
arb_map     4     4       0           0
datapath    16    14      2           0
dfi         5     4       1           0
bank        13    10      3           0
sched       24    23      1           0
refresh_pm  3     3       0           0
init        2     2       0           0
regs        5     5       0           0
err         9     8       1           0
train       11    10      1           0
drift       3     2       1           0
wcrc        2     2       0           0
ecc_log     2     2       0           0
scrub       2     2       0           0
Total       107   97      10          0
==========  ====  ======  ==========  =========

M73 makes every leaf of the two-or-more sum of ``scd_sched_bank_sum`` one,
so no column command carries auto-precharge. The scheduler changes of this
release removed the path by which ``tb_sched`` caught it, and it survived.
``tb_sched`` now queues two reads to two rows of one bank in each bank
group and requires a column command with auto-precharge for each pair
(interface specification, section 6.4).

M91 was drawn on the count decrement of the release queue in
``scd_datapath_tag_line.v``. While that queue was an ``scd_fifo`` the row
followed the decrement into ``scd_fifo.v``. The queue now keeps its lines
in a register file with its own pointers and count, so the row is back on
the decrement in ``scd_datapath_tag_line.v`` and keeps the data path test.

M103 and M104 were written by hand on the halt and settle logic rather
than drawn. M103 leaves ``halting_reg`` clear when a halt is taken, so the
halted step continues through the normal result write, and ``tb_train``
kills it at cycle 196,196 (``train_busy`` still set 1,000 clocks after the
halt, no GATE tap written back). M104 waits DRIFT_CFG1.SETTLE in place of
TRN_WAIT1.SETTLE after the PROBE write to 0, and ``tb_drift`` kills it at
cycle 269,638 (MPR exit 6 clocks after the PROBE write, settle 60). Both
were run with ``run.sh M103 M104`` (JOBS=1, 147 CPU-seconds of builds and
14 of runs).

M105 was written by hand on the next-clock mask of ``scd_bank_timer``,
which loads the current mask in place of the next-clock one after an
update. ``tb_bank`` kills it at cycle 423 on a ``bank_act_ok`` hint
(``run.sh M105`` alone).

M106 was written by hand on the head stage of the read release queue. It
never refills the stage from ``fill_line_reg``, so a pop with exactly two
lines waiting refills the freed stage line from the register file before
that line has been written there. ``tb_datapath`` kills it on the head
assertion of the queue checker. With the register-file queue, the walk
per discard outcome and the registered discard start in place, ``run.sh``
was run on M89, M91, M92 and M106 (data path) and on M31, M32, M33 and
M102 (error unit, whose lines moved), and every one of them was killed.

M107 was written by hand on the port preference of ``scd_sched_rdq_pick``
and puts every entry in plain age order. ``tb_sched`` kills it at cycle
1,921, where 1 of the first 16 reads of its port preference case comes
from the weight-3 port against at least 8 expected (``run.sh M107`` alone,
78 CPU-seconds of build and 43 of run).

M108 takes the no-discard walk of ``scd_datapath_tag`` when a discard by
time hits the next read record but not the head. ``tb_datapath`` places
such a discard in the clock of the kept head's last word, with two early
words of the discarded next read in that clock behind an empty CK. The
mutant reports the first as ``SCD_RDF_LATE`` of the next read at cycle 4,475,
which drops the head line, and the test fails at cycle 4,476 with a missing
read return. M109 takes the forward wait hold of ``scd_sched_fwd`` one
clock later, as M97 did. ``tb_sched`` now queues 32 writes to four bank
groups behind a read of the last line and checks the column offer after
the forward wait (unit interfaces, section 9) with FWD_WAIT 0, 2 and 5. It
kills M109 at cycle 9,425 in the full instance (write offered 2 clocks
after a forward was shown, FWD_WAIT 0). Both rows were run with ``run.sh
M108 M109`` (JOBS=2, 123 CPU-seconds of builds and 6 of runs).

M110 and M111 were written by hand on the late-miss logic of the
scheduler. M110 sets the read queue's mark of an older late miss of its
bank without the age order, and ``tb_sched`` kills it at cycle 2,349 (a
row of older late hits activated again before the late miss). M111 makes
the wrong queue yield the activate of a spent bank, and the late merge
read case of ``tb_sched`` kills it at cycle 5,448. Both were run with
``run.sh M110 M111``. M112, also written by hand, drops the late write
queue activate from the pick across the queues, and the stream of read
misses against a late merge read in ``tb_sched`` kills it at cycle 14,707
(``run.sh M112``).

M113, also written by hand, drops the activate turn of a bank with late
misses in both queues, and the late merge read among late read misses of
its bank in ``tb_sched`` kills it at cycle 13,909 (placed 2,909 clocks
after it turned late, bound 765). ``run.sh M111 M112 M113`` killed all
three.

M101 does not build for the same reason as M56. It was the only candidate
line of ``scd_bank_timer_array.v``, which therefore has no row. Of the
other rows of that draw, M89, M94 and M99 first survived. M89 sets the line
end flag of ``scd_datapath_tag`` at reset. ``tb_datapath`` now resets the
data path a second time and places a stray word in the first clock out of
reset with ``rd_quiet`` high, and expects no fault, because no read is open
after reset. M94 clears the row hits of the other rank on a PREA, REF or
SRE from the slot bus. ``tb_sched`` now holds a row hit of rank 1 under the
freeze while rank 0 is refreshed and expects its read with no new activate
(open-page policy). M99 resets ``queues_empty`` low, and ``tb_sched`` now
expects ``queues_empty`` high and ``rd_fail_valid`` low from the first
reset clock until the first insert.

No row is waived. The draw of seed 11 (M47 to M86) first left M69 and M81
alive, which the checks below kill, and M71 and M77 alive after the error
and scheduler changes. ``tb_err`` now expects no drift restart after a read
fault with no drift read outstanding, which kills M71, and M77 is proved
equivalent. M83 is killed by the cycle watchdog of ``tb_train``. The run
took 42 minutes wall with four rows at a time on a shared 8-core machine,
and 72 CPU-minutes for the builds, 20 for the runs and 7 for the
equivalence proofs.

M34 and M38 each add one pass to a loop. The pass of M34 in
``scd_err_hist`` only writes bits past the end of its vectors, which
Verilog ignores, and the guard of the pass of M38 in ``scd_drift_lane``
never holds because the three-bit measurement count cannot exceed 7. M43
lets the scrubber's timer run on while traffic is closed, so the timer
wraps after 2^24 clocks. ``tb_scrub`` kills it by holding traffic closed
for 2^24 + 100 clocks and expecting the request within 3 clocks of traffic
opening.

M81 enters the VREF step with MR6 A7 clear. The device stand-in of
``tb_train`` takes that MR6 as a plain value write, so the step still
centres every device. ``tb_train`` now fails any MR6 with A7 clear, not
under PDA, to a rank whose last such MR6 did not have A7 set, because the
step enters VREFDQ training with A7 set and leaves it with A7 set and then
clear (interface specification, training steps). ``tb_err`` fails any
maintenance command of the error unit other than an MRS that carries the
PDA tag, because only the MR3 restore of a rank in PDA mode goes through
PDA. M69, which drove that tag all ones, left the table when the error unit
came to drive its maintenance tag in a submodule and its line was gone.

Run one row at a time with two compiler jobs, rows M31 to M46 took 9
minutes. The scrubber row M43 takes 2.5 minutes, because its test runs for
2^24 clocks, and the error unit rows take 45 to 120 seconds each. These
were measured before ``make mutants`` ran as many rows at once as it has
jobs (section 1).

Rows M47 to M86 were run one at a time with two compiler jobs on the shared
machine while it was heavily loaded. Their builds took from 25 seconds
(``tb_train`` from the compiler cache) to 32 minutes (``tb_bank`` for M51),
and the first builds of ``tb_err`` and ``tb_sched`` took 31 and 23 minutes,
so what these rows add to ``make mutants`` has not been measured.

7.4 Equivalence Proofs
----------------------

``dv/mutants/equiv/<id>.ys`` reads the original module as gold and the
mutated copy as gate, flattened with their memories mapped, and matches
them by name with Yosys ``equiv_make``. ``equiv_simple -seq 5`` and
``equiv_induct -seq 5`` must prove every match, which ``equiv_status
-assert`` checks. A net that the fault itself changes and that reaches no
output, such as the loop variable of M38, is hidden from the match. The
eqy sat strategy is not used, because it proved a copy of ``scd_err_hist``
whose ``rank_sleep`` stays low after SRE equivalent to the original, a
change that ``equiv_induct`` reports. The proofs take 1 second (M38), 25
seconds (M34), 70 seconds (M13) and 175 seconds (M16).

Five rows of the seed 11 draw are proved equivalent. Each adds one pass to a
loop, and that pass only writes past the end of its vectors or writes a
slot that a later loop of the same block writes again. The delay module of
M52 is proved inside ``scd_bank_lanes``, which holds every instance of it
with the parameters of the design, and its scratch variables (``k``, ``p``,
``q``, ``sum``) are hidden from the match. M57 and M79 are proved in
``scd_bank_timing`` and ``scd_train`` with their submodules as black boxes,
one copy shared by gold and gate, so the proof holds for any behaviour of
the submodules. A changed net behind a black box leaves its match unproven,
which was checked on M79 with a gate whose write pattern repeats every two
beats (288 matches unproven). Run alone with ``dv/mutants/equiv.sh`` on the
loaded machine, the proofs took 2 seconds (M61 and M79), 130 seconds (M52),
145 seconds (M57) and 180 seconds (M54).

8 Coverage
==========

8.1 Collection
--------------

Every unit and top-level test build is made with ``--coverage-line`` and
``--coverage-user``, and every run writes its data to
``$BUILD/coverage/data`` (``+verilator+coverage+file``). A failed run
writes no data. ``make coverage`` builds nothing. It checks that every run
of ``make test`` left its data, except the runs of a failing test listed
in ``dv/known_issues.txt``, which it names and leaves out, merges the files with
``verilator_coverage`` into ``$BUILD/coverage/merged.dat`` and
``coverage.info`` (lcov), and prints the covered lines and branches of each
RTL file and the hit count of each cover point. It fails when one of the
goals below is missed.

=========================  =====================================================
Figure                     Goal
=========================  =====================================================
RTL lines                  90 percent of the lines of ``rtl/``
RTL branches               90 percent of the branch points of ``rtl/``
Cover points               every cover point of section 8.2 hit at least once,
                           or listed as ``check:cover_<name>`` in
                           ``dv/known_issues.txt``
=========================  =====================================================

A line counts once however many instances and builds contain it, and is
covered when any point on it was hit. A cover point is summed over
instances and builds. The mutant builds carry no coverage.

Over ``make test`` of both builds, ``make coverage`` reported 94.0 percent
of the 4,819 RTL line points and 98.2 percent of the 1,528 branch points,
and 68 of the 69 cover points hit. The run of ``cover_drift_urgent``, a
listed failing test, was left out, and ``cover_ref_postponed_8`` is the
listed cover point that no test hits.

Exclusions are listed with their reasons in ``dv/coverage_waivers.txt``.
``dv/scripts/waivers.sh`` turns the list into a Verilator configuration
file of ``coverage_off`` lines before the test builds, so the RTL carries
no pragma. A waiver names a whole file pattern, a function up to its
``endfunction`` or one line by its exact text, and a waiver that matches
nothing or more than one place stops ``make test``. The testbench, the
models and the checkers (``dv/*``) are excluded from line coverage, and
their cover points are still counted. The constant functions of
``scd_secded_enc`` and ``scd_secded_dec`` are waived, because they run only
at elaboration to set the ``COVER`` and ``POSITION`` parameters, and the
rest of both modules is continuous assignments, on which Verilator places
no line or branch point.

8.2 Cover Points
----------------

The cover points of the test plan are cover properties labelled
``cover_<name>``, clocked on ``clk`` with ``disable iff (!rst_n)``. They
read only the top-level ports or the unit ports of the unit interfaces
document. The checkers are bound by ``dv/tb/scd_tb_cover_bind.sv`` into
both top-level builds and are listed in the following table.

=======================  ==================  ========  =========================================
Checker                  Bound to            Points    Signals
=======================  ==================  ========  =========================================
scd_cover_axi            ``scd_top``         16        AXI ports of all four ports, ``rst_n``,
                                                       ``s_apb_psel``
scd_cover_dfi            ``scd_top``         4         DFI update handshakes, PHY tap port, APB
scd_cover_arb            ``scd_arb_map``     4         line requests, insert, request information
scd_cover_sched          ``scd_sched``       13        insert, candidates and accepts, forwards
scd_cover_refresh        ``scd_refresh_pm``  12        slot bus, refresh configuration,
                                                       ``sr_req``, drift hold and abort
scd_cover_err            ``scd_err``         13        ``alert_n``, slot bus, rollback, read
                                                       faults, recovery requests, interrupts
scd_cover_datapath       ``scd_datapath``    7         ECC events, write beats, read words
=======================  ==================  ========  =========================================

Some points need history that no single port shows. The checkers keep it
themselves from the same ports, as follows.

* A page hit is a column command to a bank that has had a column command
  since its ACT. A conflict is an ACT to another row within 32 clocks of the
  scheduler's PRE or auto-precharge of that bank, and a miss is any other
  ACT.
* Queue depths for the write drain are inserts less accepted column
  commands at the scheduler ports. A drain entry is a read-to-write turn at
  a depth of at least SCH0.WR_HI with reads queued, and an exit is a
  write-to-read turn at a depth of at most SCH0.WR_LO with writes left.
  Rollbacks make the depths low, so they only steer the points.
* The age of a column command is counted from the insert of its entry
  (``rd_free_idx`` or ``wr_free_idx``) to the accepted command with that
  entry in ``m_cas_tag``.
* The refresh debt of a rank counts tREFI intervals (divided by the
  fine-granularity factor) from its first REF against the REFs placed
  since, restarting at self-refresh. An on-time REF is placed at a debt of
  1, so ``postponed_k`` means a debt of k + 1. A REF placed on an idle rank
  with REF2.PULLIN set, no debt and more than a quarter interval left
  before the next one falls due is pulled in.
* A scrub and a partial write of one line race when their inserts are at
  most 64 clocks apart.
* An alert belongs to a read-to-write turn when its first low sample is at
  most 32 clocks after the turn's first WR, and a refresh was due when a
  REF follows within 512 clocks.

The cover points are listed below by feature, with the tests that hit each
most often in a run of the top-level list in both builds.

======================================  ============  ==============================================  ==========================
Name                                    Feature       Shows                                           Test
======================================  ============  ==============================================  ==========================
cover_axi_wrap_2                        AXI           WRAP burst of 2 beats accepted                  drift_ramp
                                                                                                      reg_apply
cover_axi_wrap_4                        AXI           WRAP burst of 4 beats accepted                  drift_ramp
                                                                                                      random_mixed_2rank
cover_axi_wrap_8                        AXI           WRAP burst of 8 beats accepted                  drift_ramp
                                                                                                      alert_two_parity
cover_axi_wrap_16                       AXI           WRAP burst of 16 beats accepted                 cover_axi_bursts
cover_axi_wrap_upper_write              AXI           WRAP write of 4 or more beats from the upper    drift_ramp
                                                      half of a line                                  reg_apply
cover_axi_incr_page                     AXI           INCR burst over a whole 4 KB page               cover_axi_bursts
cover_axi_narrow                        AXI           AxSIZE below the bus width (SLVERR)             random_mixed_2rank
                                                                                                      slverr_cases
cover_axi_cross_4k                      AXI           INCR burst crossing a 4 KB boundary (SLVERR)    random_mixed_1rank
                                                                                                      random_mixed_2rank
cover_axi_exclusive                     AXI           exclusive read or write accepted                drift_ramp
                                                                                                      alert_two_parity
cover_axi_aw_stall                      AXI           AWVALID held with AWREADY low                   cover_axi_bursts
cover_axi_w_stall                       AXI           WVALID held with WREADY low                     drift_ramp
                                                                                                      target_random_sweep
cover_axi_ar_stall                      AXI           ARVALID held with ARREADY low                   target_random_sweep
                                                                                                      drift_ramp
cover_axi_r_stall                       AXI           RVALID held with RREADY low                     drift_ramp
                                                                                                      random_mixed_1rank
cover_axi_b_stall                       AXI           BVALID held with BREADY low                     cover_axi_bursts
                                                                                                      drift_ramp
cover_arb_four_ports                    AXI           all four ports request a line in one clock      drift_ramp
                                                                                                      target_random_sweep
cover_arb_urgent                        AXI           urgent line inserted (AxQOS at or above the     drift_ramp
                                                      threshold)                                      reg_apply
cover_reset_mid_traffic                 Reset         reset applied while a channel is active         reset_mid_traffic
cover_reset_first_access                Reset         AXI or APB request in the first clock after     reset_mid_traffic
                                                      reset
cover_sched_page_hit                    Scheduler     second column command to an open row            target_stream
                                                                                                      drift_ramp
cover_sched_page_miss                   Scheduler     ACT to a bank that was closed                   target_random_sweep
                                                                                                      drift_ramp
cover_sched_page_conflict               Scheduler     PRE of an open row, then ACT of another row     target_random_sweep
                                                                                                      alert_accept_2rank
cover_sched_auto_precharge              Scheduler     column command with auto-precharge              target_random_sweep
                                                                                                      alert_accept_1rank
cover_sched_drain_enter                 Scheduler     write drain started at the WR_HI watermark      target_random_sweep
                                                                                                      drift_ramp
cover_sched_drain_exit                  Scheduler     write drain left at the WR_LO watermark         target_random_sweep
                                                                                                      alert_accept_1rank
cover_sched_read_to_write               Scheduler     read-to-write turnaround on one rank            target_random_sweep
                                                                                                      drift_ramp
cover_sched_write_to_read               Scheduler     write-to-read turnaround on one rank            target_random_sweep
                                                                                                      drift_ramp
cover_sched_age_cap                     Scheduler     column command of an entry older than AGE_CAP   drift_ramp
                                                                                                      target_random_sweep
cover_sched_raw_forward                 Scheduler     read after write served from the write buffer   drift_ramp
                                                                                                      partial_write_masks
cover_sched_rank_switch                 Scheduler     column commands alternate between ranks         alert_accept_2rank
                                                                                                      random_mixed_2rank
cover_sched_gear_down                   Scheduler     column command with gear-down on                gear_down
cover_ref_postponed_1                   Refresh       one REF postponed                               train_accuracy
                                                                                                      drift_self_refresh
cover_ref_postponed_4                   Refresh       four REFs postponed                             none
cover_ref_postponed_8                   Refresh       eight REFs postponed                            none
cover_ref_pulled_in                     Refresh       REF pulled in on an idle rank                   none
cover_ref_fine_granularity              Refresh       REF in 2x or 4x mode                            target_random_sweep
cover_ref_per_rank                      Refresh       REF of one rank beside traffic to the other     train_accuracy
                                                                                                      random_mixed_2rank
cover_ref_urgent_while_held             Refresh       urgent refresh aborts drift or training on its  cover_alert_train
                                                      rank
cover_pm_power_down                     Power         precharge power-down entry                      alert_pde
                                                                                                      power_down_self_refresh
cover_pm_self_refresh_entry             Power         self-refresh entry                              alert_sre
                                                                                                      cover_sr_idle
cover_pm_self_refresh_exit              Power         self-refresh exit                               alert_sre
                                                                                                      cover_sr_idle
cover_pm_self_refresh_idle              Power         self-refresh entered on idle time, without      cover_sr_idle
                                                      SR_REQ
cover_drift_during_sr_entry             Power         drift measurement running when self-refresh is  drift_self_refresh
                                                      requested
cover_ecc_read_corrected                ECC           single-bit error corrected on a read            ecc_rmw_poison
                                                                                                      int_sources
cover_ecc_read_uncorrectable            ECC           uncorrectable error on a read                   ecc_rmw_poison
                                                                                                      int_sources
cover_ecc_rmw_corrected                 ECC           single-bit error corrected in a merge read      ecc_rmw_poison
                                                                                                      scrub_rmw_race
cover_ecc_scrub_corrected               ECC           single-bit error corrected by the scrubber      scrub_rmw_race
                                                                                                      scrub_ce_ue
cover_ecc_rmw_partial                   ECC           partial write inserted as a read-modify-write   drift_ramp
                                                                                                      random_mixed_2rank
cover_ecc_rmw_scrub_race_write_first    ECC           scrub of a line whose partial write was just    scrub_rmw_race
                                                      inserted
cover_ecc_rmw_scrub_race_scrub_first    ECC           partial write to a line whose scrub was just    scrub_rmw_race
                                                      inserted
cover_dbi_write                         DBI and CRC   write burst with an inverted byte               target_random_sweep
                                                                                                      drift_ramp
cover_dbi_read                          DBI and CRC   read word with an inverted byte                 target_random_sweep
                                                                                                      target_stream
cover_wcrc_burst                        DBI and CRC   BL10 write burst with CRC                       alert_accept_1rank
                                                                                                      alert_accept_2rank
cover_err_parity_replay                 Errors        CA parity replay                                alert_accept_2rank
                                                                                                      alert_accept_1rank
cover_err_crc_replay                    Errors        write CRC replay                                alert_accept_2rank
                                                                                                      alert_accept_1rank
cover_err_write_rollback                Errors        writes rolled back for replay                   alert_accept_2rank
                                                                                                      alert_accept_1rank
cover_err_replay_limit                  Errors        REPLAY_LIMIT interrupt                          cover_replay_limit
cover_err_alert_stuck                   Errors        ALERT_STUCK interrupt                           alert_stuck
cover_err_init_mrs_parity               Errors        parity error on an MRS during initialization    alert_init_mrs
cover_err_alert_rtw_refresh             Errors        alert after a read-to-write turn, with a REF    alert_accept_2rank
                                                      due                                             alert_rtw_refresh
cover_err_train_restart                 Errors        alert restarts a training step                  cover_alert_train
cover_err_drift_restart                 Errors        alert restarts a drift measurement              none
cover_err_read_fault                    Errors        read data fault reported                        rd_persistent
                                                                                                      rd_drop_position
cover_err_read_recovery                 Errors        read recovery rolls back every undelivered      rd_persistent
                                                      read                                            rd_drop_position
cover_err_read_fatal                    Errors        RD_FATAL interrupt                              rd_persistent
cover_train_vrefdq_entry                Training      MR6 with VREFDQ training enable from training   train_accuracy
                                                                                                      cover_alert_train
cover_train_two_islands                 Training      TRN_FAIL read with the ISLANDS code             train_fail_windows
cover_drift_rdofs_tap                   Training      drift writes a non-zero RDOFS tap               drift_ramp
                                                                                                      drift_self_refresh
cover_dfi_ctrlupd                       DFI           controller update acknowledged                  cover_dfi_update
cover_dfi_phyupd                        DFI           PHY update acknowledged                         cover_dfi_update
======================================  ============  ==============================================  ==========================

A point that no test hits is listed in ``dv/known_issues.txt`` as
``check:cover_<name>`` with its reason. The directed tests
``cover_alert_drift``, ``cover_drift_urgent`` and ``cover_refresh_pullin``
(section 3) aim at points that the rest of the list misses, and are
listed there as failing.
