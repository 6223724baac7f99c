=====================================
Scolecite-DMC Design Review Findings
=====================================

1 Findings
==========

The plan was reviewed before design work by reading concrete cases through
it. Each row below gives the failing case, its severity, the fix now in the
design or the reason for none, and the test or run that covers it. A row
whose covering test does not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A pipelined pick offers the same entry again before the bank unit's
       answer arrives, so the DDR4-1600 interleaved read issues a second RD
       at CK 15 and moves the second ACT to CK 8.
     - High
     - An offered entry is in flight and left out of the next pick, and its
       command's effects mask the next pick until the answer arrives.
     - top ``ddr4_1600_interleave``, unit ``tb_sched`` (no entry issued
       twice), top ``target_stream``
   * - DR-2
     - A PRE and a CAS to one bank in one clock, checked only against the
       state at the start of the clock, reach a closed bank or break tRTP.
     - High
     - Never two commands to one bank in a clock, maintenance excludes
       scheduler commands to its rank, resolution order maintenance, CAS,
       PRE, ACT, and the PRE pick skips the CAS pick's bank.
     - unit ``tb_bank`` (hit and conflict in one clock), unit ``tb_sched``
       (no PRE to the CAS bank), bound checker of ``scd_bank``
   * - DR-3
     - Write, read, write to one line: the read returns the younger write's
       data, or another line's data after the slot is reused.
     - High
     - No merging, the pending forward pins its source entry, younger
       same-line writes wait, and a forward that has waited holds back one
       write CAS.
     - unit ``tb_sched`` (write, read, write), top ``ordering_table``
   * - DR-4
     - A write merged into a scrub or RMW entry is lost or poisoned, and an
       RMW racing a scrub overwrites newer data.
     - High
     - No merging. Scrub and RMW reads follow the read-after-write rule, and
       a scrub that meets a live write at insert is dropped.
     - unit ``tb_sched`` (scrub dropped on a live write), unit ``tb_scrub``,
       top ``scrub_rmw_race``
   * - DR-5
     - The latency budget left out parity latency and the alert hold on read
       data.
     - High
     - Twelve clocks counted beyond CL with every feature on, separate
       parity and CRC windows, bypass insert and pick, alignment and decode
       in one clock, R driven from the ECC output register.
     - top ``target_latency``
   * - DR-6
     - Uniform random lines on one rank cannot exceed 16/34 = 47 percent of
       the data bus because of tFAW, below the 55 percent target.
     - High
     - The target stays. The design must reach the tFAW bound, and the
       figure is reported against both.
     - top ``target_random``
   * - DR-7
     - Earliest-legal-CK placement over every resource does not fit one
       clock.
     - High
     - Per-resource down-counters register a legal-phase mask one clock
       ahead, and placement is an AND with the free-slot mask.
     - unit ``tb_bank``; synthesis timing of ``scd_bank`` not run yet
   * - DR-8
     - Power-of-two aligned port bases land on one bank in each group.
     - Medium
     - The default map folds the bank bits with the row bits.
     - unit ``tb_arb_map``, top ``target_stream``
   * - DR-9
     - Parity recovery left the DRAM's parity check off and resumed before
       the alert's maximum width.
     - High
     - The parity recovery waits for ALERT_n high and ERR_PARITY.PAR_PW CK
       from the first filtered low sample, writes MR5 with A4 clear on every
       rank taking part, and waits tMOD before the second PRE-all and the
       rollback. The MR5 write is in the history, so a fault on it starts
       the recovery again.
     - unit ``tb_err`` (sections parity pulse, stuck, back to back). Top
       ``alert_back_to_back`` and ``alert_two_parity`` pass
   * - DR-10
     - A missing or late read-valid shifts data onto the wrong reads.
     - High
     - Every read opens a record with the CK of its first word and a start
       window that closes no later than the next read's first word. A
       missing, late, broken or spurious word discards every outstanding
       read and stops read issue, and after the quiet time the error unit
       re-issues every undelivered read. A read that fails
       ERR_WINDOW.RD_RETRY times returns SLVERR.
     - unit ``tb_datapath`` and ``tb_dfi`` (detection, discard, release
       after the parity window), unit ``tb_err`` (read recovery, read fatal
       count), top ``fault_rddata_drop``, ``fault_rddata_late``,
       ``fault_rddata_spurious``, ``rd_drop_position``, ``rd_abcd``,
       ``rd_fault_drain``, ``rd_fault_rmw``, ``rd_persistent`` (a failure
       is counted only for the read named by the fault, so the healthy
       rank's reads stay correct) and ``rd_and_alert``
   * - DR-11
     - A parity error on self-refresh entry, or recovery touching a sleeping
       rank.
     - High
     - Power commands are in the history. A rank asleep before the window is
       left out, and a rank with SRE, SRX, PDE or PDX in the window is woken
       (tCKESR, exit, tXSDLL) and gets PRE-all, MR5 and a REF. The refresh
       unit takes the exit and decides again about self-refresh.
     - unit ``tb_err`` (asleep rank, SRE in window, SRX in window, PDE in
       window), unit ``tb_refresh_pm`` (self-refresh left by recovery). Top
       ``alert_pde`` and ``alert_sre`` pass
   * - DR-12
     - Refresh, power-down, recovery or traffic reaches a rank in MPR mode.
     - High
     - The bank unit tracks each rank's mode and places only the owner's
       commands in a non-normal mode. The error unit tracks the modes from
       the slot bus, restores MR3, MR1 or MR6 from the active copy before
       its first PRE-all and restarts the owner's step or measurement. Drift
       starts only on ``maint_ok`` and aborts on ``maint_abort``, leaving
       MPR mode and waiting tMOD before it releases the rank, with no tap
       moved.
     - unit ``tb_bank`` (mode ownership), unit ``tb_err`` (mode restore),
       unit ``tb_refresh_pm`` (drift windows), unit ``tb_drift``
       (``maint_abort`` during a measurement, ``maint_ok`` low as in a
       pending self-refresh entry, ``drift_restart`` and a training start
       during a measurement) with the drift checker's one-tap, held-rank and
       MPR-exit assertions. Top ``alert_pre_mpr``, ``alert_mpr`` and
       ``drift_self_refresh`` pass

2 Second Review
===============

A second reading of the plan found the cases below. Each row gives the
fix as built and the test that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - Two CRC alerts from different devices overlap into one long pulse
       that is classified as parity, and writes older than the parity window
       are never replayed.
     - High
     - Every alert, whatever its width, rolls back the writes of the CRC
       window, and a parity classification adds the writes and reads of the
       parity window.
     - unit ``tb_err`` (CRC pulse, parity pulse). Top ``alert_par_crc``
       and ``alert_crc_overlap`` (the pulses of devices 2 and 7 overlap
       into one pulse longer than the CRC limit) pass
   * - R2-2
     - With a read-valid tolerance of one clock, a lost word lets the next
       read's word be taken one clock late for the lost read.
     - High
     - A read's start window closes when the next read's first word falls
       due, so the lost read is reported and discarded with every
       outstanding read, and the next read is issued again with its own
       data.
     - unit ``tb_datapath`` (a missing line followed by the next read), top
       ``rd_abcd`` and ``fault_rddata_drop``
   * - R2-3
     - Parity recovery writes MR5 while devices that saw good parity, and
       the other rank, still have open banks.
     - High
     - PRE-all and tRP precede the MR5 write on every rank taking part, and
       the top-level error checker reports any MRS to a rank with an open
       bank.
     - unit ``tb_err`` (command order and waits in every parity section).
       Top ``alert_open_banks`` passes with ``scd_err_top_checker`` bound
   * - R2-4
     - A request accepted before initialization waits in the queues, so the
       first register apply cannot drain them and the line was mapped with
       the reset address map.
     - High
     - The arbiter grants nothing until initialization and boot training
       have completed, and nothing while an apply waits, so requests wait in
       the ports, unmapped.
     - unit ``tb_arb_map`` (init gating), unit ``tb_regs`` (apply before
       initialization and at the safe point), top ``reset_mid_traffic`` and
       ``reg_apply``
   * - R2-5
     - A read ordered before a write to its line is lost and re-issued after
       the write has reached the DRAM, and returns the younger data.
     - High
     - A write's column command waits until every older read of its line has
       delivered its data or been forwarded, and every rollback returns
       reads with their age, ahead of the younger write.
     - unit ``tb_sched`` and the bound checker of ``scd_sched``. Top
       ``alert_read_write`` passes, because every read of the parity window
       is discarded at the alert and issued again
   * - R2-6
     - A forward from the write buffer returns an uncorrectable RMW or scrub
       line as good data.
     - High
     - Each write buffer line carries a poison bit, and a forward of a
       poisoned line returns SLVERR. A read that fails its retries completes
       poisoned.
     - unit ``tb_datapath``
