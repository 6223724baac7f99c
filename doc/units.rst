=====================================
Scolecite-DMC Unit Interfaces
=====================================

1 Conventions
=============

Every unit runs on ``clk`` with the synchronous active-low reset ``rst_n``.
The wires of ``rtl/top/scd_top.v`` are the unit interfaces, and their widths
and encodings are in ``rtl/common/scd_defs.vh``. This document gives the
timing and meaning of each group. A signal named ``*_valid`` with a matching
``*_ready`` or ``*_accept`` is a handshake, and the transfer takes place in a
clock where both are high. A signal with no ready is a one-clock event that
the receiver must always take.

Per-phase vectors are packed phase 0 lowest. A bank is indexed as
``((rank * 4) + bg) * BANKS_PER_GROUP + ba``. Queue entry indices, write
buffer slots and read information slots are all ``SCD_IDX_W`` bits wide, and
an entry index is also its write buffer slot. A configuration bus is its
register group, lowest register at the lowest bits, with the field positions
of ``scd_defs.vh``. Feature bits whose build parameter is 0 read as 0 on
``cfg_feat``.

2 Line Requests
===============

A port offers one 64-byte line at a time on ``m_line_*``. The arbiter's
``s_line_ready`` means that the line has been inserted into the scheduler in
that clock, so a port counts a write burst complete (and may send B) once all
its lines have seen ready. A read line carries the reorder buffer slot that
the port reserved for it in ``m_line_slot``. A write line carries 512 data
bits and a 64-bit byte mask, byte ``i`` of the line in bits ``8i+7:8i``.

Each port takes the ECC and DM bits of ``cfg_feat`` as ``ecc_on`` and
``dm_on``. While both are clear a write line whose mask is not all ones is
never offered. It completes like a line that has seen ready, and the B of
its burst is SLVERR.
The arbiter grants at most one line per clock, and none until
``init_done``. Lines are therefore mapped with the address map in force
when initialization completes. The arbiter takes the age cap from
``cfg_sched``, and a line that has waited that many clocks for its grant is
granted ahead of urgent lines.

3 Insert
========

The arbiter registers the mapped request and drives ``m_ins_valid`` for one
clock. In that clock the scheduler allocates entry ``rd_free_idx`` (read) or
``wr_free_idx`` (write), and the arbiter writes the line and mask into write
buffer slot ``wdb_wr_slot`` (equal to ``wr_free_idx``) and the request
information (port, reorder slot, line address) into slot ``info_wr_entry`` of
the data path. Information of a write entry holds ``SCD_PORT_SCRUB`` as port
for a scrub. The scheduler's ``*_free_ge1`` and ``*_free_ge2`` are registered,
and the arbiter grants a read only if ``rd_free_ge2``, or ``rd_free_ge1`` with
no read insert in the current clock (writes likewise).

``m_ins_full`` is set for a write whose mask is all ones. While ECC is on, a
write with ``m_ins_full`` clear becomes a read-modify-write. While ECC is off
(``cfg_feat`` ECC bit clear) it is written at once with DM_n, which the
port ensures is on, and because
its buffer line is not complete it is never a forwarding source: a read of
its line waits until it retires and then reads the DRAM. A scrub
(``m_ins_scrub``) is a write entry with an empty mask. ``m_ins_urgent`` is
set when the request's AxQOS is at or above the urgent threshold.

4 Scheduler Candidates
======================

Each clock the scheduler offers at most one column command (``m_cas_*``), one
activate (``m_act_*``) and one precharge (``m_pre_*``) from registers, never
two to one bank. The bank unit answers ``cas_accept``, ``act_accept`` and
``pre_accept`` combinationally in the same clock, and a candidate not
accepted is rejected. The scheduler then returns the entry to pending.

``m_cas_tag`` is ``{queue, entry}`` with queue 1 for the write queue.
A read-modify-write or scrub read is a column read (``m_cas_write`` clear)
with a write-queue tag. ``m_cas_ap`` requests auto-precharge.

At most four read-modify-write and scrub reads are outstanding, counted from
the accepted column read to ``rmw_done_valid``, so the data path's merge
queue of eight lines cannot overflow. A merge waits for write buffer ports
that outgoing writes and new lines win. When a merge is owed and none has
completed for 32 clocks, the scheduler holds back write column commands and
clears ``wr_free_ge2`` for up to 8 clocks. ``wr_free_ge1`` is cleared too,
except in a clock that carries a write insert, so that the merge can finish.

The bank unit exports, registered, the open state and open row of every bank
(``bank_open``, ``bank_row``), and four ready vectors formed from its timer
registers. ``bank_rd_ok[b]`` means that a read to bank ``b``, with its row
open, would be legal at some phase of the next clock, checked against every
bank, bank group, rank and data bus resource and every command placed up to
the previous clock, but not against the commands of the current clock. The
write, activate and precharge vectors are defined the same way. They are
hints for first-ready picking, and the bank unit still has the final word.
``rank_rd_none[r]`` means that no read of rank ``r`` has a legal phase in
the current clock, so a read on show to that rank is not accepted, and the
scheduler may pick its entry again in the same clock.

``rank_hold[r]`` keeps every scheduler candidate off rank ``r``. It is the OR
of the refresh unit's hold (refresh sequence, power-down, self-refresh) and
the initialization unit's hold (before ``init_done`` and during a software
MRS). The scheduler reports ``rank_pending[r]`` when any live entry of rank
``r`` has not had its column command accepted, and ``queues_empty`` when both
queues hold no live entry. ``queues_empty`` goes to the register unit and to
training (section 15).

5 Maintenance Ports
===================

Each maintenance source drives one request (``mnt_valid``, command, rank,
bank group, bank, address, tag) and holds it until ``mnt_ready``, which the
bank unit drives combinationally in the clock it places the command. The
exceptions are drift, which withdraws a waiting request on
``drift_restart`` (section 15), and training and drift, which withdraw
theirs once a halt has taken over (section 12). Sources
are served in the priority order error recovery, initialization, urgent
refresh (``mnt_ref_urgent``), training, drift, scheduler candidates, and
refresh that is not urgent. At most one maintenance command is placed per
clock, and a maintenance command to a rank keeps every scheduler candidate of
that rank out of that clock.

A maintenance command waits for every timing that applies to it. MRS, REF,
ZQCL and ZQCS wait until every bank of the rank is closed and tRP has passed,
so a source precharges first (``SCD_CMD_PREA``). For MRS the bank group and
bank fields carry the mode register number (``{bg[0], ba}``) and the address
carries the opcode.

The power commands drive CKE. ``SCD_CMD_PDE`` lowers CKE with a deselect,
``SCD_CMD_PDX`` raises it (and raises CKE once after reset, for the
initialization unit), ``SCD_CMD_SRE`` is a REF with CKE lowered in the same
CK, and ``SCD_CMD_SRX`` raises CKE from self-refresh. The bank unit enforces
tCKE, tCKESR, tXP, tXS and tXSDLL around them and places nothing but the
exit on a rank whose CKE is low.

The bank unit tracks each rank's mode from the MRS commands it places (MR3
MPR and PDA bits, MR1 write leveling, MR6 VREFDQ training). While a rank is
not in normal mode only the source that set the mode may place commands on
it. The MPR, write leveling and PDA bits of every rank are exported as
``rank_mpr``, ``rank_wlev`` and ``rank_pda``, and the initialization unit
sends a software MRS to a rank in any of these modes without the PREA in
front of it, because none of them takes a PREA and all have every bank
closed.

With ``FEATURE.GEAR_DOWN`` set, ``SCD_CMD_NOP`` from a source is the
gear-down sync pulse. It is placed with the legal phases of a REF, on
phase 0 of a clock that follows one with nothing placed in phases 2 and 3,
and nothing else is placed in its clock. A sync pulse that has waited a
clock keeps phases 2 and 3 free for every source. It is shown on the slot
bus as a NOP, which the DFI unit drives with chip select low for one CK. Every later command of the rank waits tMOD after it and a read
tXSDLL. An SRX leaves the rank in 1N mode, and from the SRX to its sync
pulse the rank takes commands from the initialization unit and error
recovery only. The bank unit shows this wait as ``rank_gear_wait``, on
which the initialization unit sends the MR3 and the sync pulse (interface
specification, section 7.2). The DFI unit keeps the 1N or 2N mode of each
rank from the slot bus: 2N from a sync pulse, 1N after an SRE and while
``slot_reset_n`` is low, and 1N from an MRS whose tag has ``SCD_TAG_GEAR``
set, that MRS included. The initialization unit sets that tag on every
gear-down MR3 it sends, and error recovery on the MR3 it sends again.

Error recovery follows the gear-down entry of each rank on the slot bus.
An SRX with ``FEATURE.GEAR_DOWN`` set or a tagged MR3 opens the entry, a
tagged MR3 makes its sync pulse due, and a NOP closes it. A tagged MR3 in the
parity window, one of error recovery included, is marked like the other
events of the window. A rank taking part in a parity recovery gets a sync pulse first
when one is due, and the tagged MR3 and a sync pulse when its entry is open
without a due pulse or its MR3 is marked. This comes after the wake and
before the restores, and every sync pulse is requested tMOD + 4 CK after
the step before it, measured as for the other waits of the recovery
(interface specification, section 8.4). The gear-down MR3 is not a
software MRS for the history, so it is neither sent again in step 5 nor
copied as a software opcode.

Two mode-register rules of the interface specification (sections 7.1 and
8.4) are enforced by the bank unit for every source. After a PDA MRS every
command of the rank waits WL + 5 + tMOD CK (WL + 4 + tMOD without write CRC),
an MRS also tMRD, and with ``FEATURE.CAPAR`` set
no ACT reaches a rank for ``cfg_par_win`` + 5 clocks after an MRS of a
source other than error recovery that changes the MPR, PDA or write
leveling bit. The scheduler sees the second rule through ``bank_act_ok``.

6 Slot Bus
==========

The bank unit registers the commands it placed and shows them on the slot
bus in the next clock, one slot per phase. The slot bus is the issue event
for every other unit and the input of the DFI unit's output stage. A slot
holds the command code, rank, bank group, bank, the 18-bit DRAM address, the
source and the tag. The address is complete: the row for ACT, ``{col,3'b000}``
with A10 set for auto-precharge and A12 high for RD and WR, A10 set for PREA
and ZQCL, and the opcode for MRS. ``slot_cke[p*RANKS+r]`` is the CKE of rank
``r`` during phase ``p``, and ``slot_reset_n`` is the DRAM reset.

A command placed in the clock with slot bus time ``t`` reaches the DFI
command bus at clock ``t+1`` (the DFI unit's output register). Its DFI CK
index is ``4(t+1) + p`` for phase ``p``.

The bank unit bounds the runs of back-to-back read bursts on the data bus
(interface specification, section 5.3). The nominal burst of a read starts
at its command CK plus the RDLAT of its rank, and a read whose nominal
start is the nominal end of the previous burst continues that run. Reads
of both ranks and of every source count. After ``SCD_RD_RUN`` reads in one
run, the next read is placed no earlier than one CK after the run's nominal
end, which in gear-down is the next even CK. ``bank_rd_ok`` includes this
wait. The bank unit takes RDLAT on the ports of the following table.

==================  =====  ==============================================
Port                Width  Meaning
==================  =====  ==============================================
``cfg_rdlat_r0``    8      RDLAT of rank 0, ``cfg_dfi[SCD_DFI_RDLAT_R0]``
``cfg_rdlat_r1``    8      RDLAT of rank 1, ``cfg_dfi[SCD_DFI_RDLAT_R1]``
==================  =====  ==============================================

7 Write Data
============

For each WR on the slot bus in clock ``t`` the data path reads write buffer
slot ``tag[5:0]`` in clock ``t`` and presents the encoded burst on
``m_wbeat_*`` in clock ``t + SCD_WBEAT_LAT`` with the command's phase. The
ports are listed in the following table.

=======================  ==================  ==================================
Signal                   Width               Meaning
=======================  ==================  ==================================
``m_wbeat_valid``        1                   burst present
``m_wbeat_phase``        2                   phase of the command
``m_wbeat_data``         SCD_BURST_W         beats 0 to 7
``m_wbeat_mask_n``       SCD_BURST_MASK_W    DM_n or DBI_n of beats 0 to 7
``m_wbeat_bl10``         1                   burst is BL10
``m_wbeat_tail_data``    SCD_PHASE_DATA_W    beats 8 and 9, beat 8 in the low
                                             72 bits
``m_wbeat_tail_mask_n``  SCD_PHASE_MASK_W    pins of beats 8 and 9, all ones
=======================  ==================  ==================================

Beat ``i`` is ``m_wbeat_data[72i+71:72i]``, and ``m_wbeat_mask_n[9i+8:9i]``
holds its DM_n or DBI_n bits, one per byte lane, active low. The tail is
presented in the same clock as the first eight beats and is ignored while
``m_wbeat_bl10`` is low. Beat 8 holds the CRC of each lane and beat 9 is all
ones (interface specification, section 8.3). An init MRS with
``tag[SCD_TAG_PDA]`` set produces a PDA burst in the same way: DQ0 of every
lane in ``pda_mask`` is low on all beats, every other bit is high. The data
path's ``pda_mask`` is the initialization unit's ``burst_pda_mask``, the
PDA_MASK taken with the software request or the mask of a redo, held from
the start of the request to the start of the next. An error unit MRS with
``tag[SCD_TAG_PDA]`` set produces the burst for every device. A training
WR and a training PDA MRS take their data from the training unit (section
14).

The DFI unit raises ``dfi_wrdata_en`` ``tphy_wrlat`` CK after the command
and drives the beats ``tphy_wrdata`` CK after that. This needs
``tphy_wrlat`` of at least ``SCD_TPHY_WRLAT_MIN`` CK. For a BL10 burst the
enable is five CK long, and the tail word is placed one CK after the fourth
word, so the burst reaches ``m_dfi_wrdata`` and ``m_dfi_wrdata_mask`` over
five CK.

8 Read Data
===========

The DFI unit raises ``dfi_rddata_en`` ``trddata_en`` CK after each RD, for
four CK. It registers the DFI read words and passes them on to the data
path per phase, without counting them into lines. The ports
are listed in the following table, phase ``p`` of the data in bits
``144p+143:144p``.

=====================  ==================  ====================================
Signal                 Width               Meaning
=====================  ==================  ====================================
``m_rword_valid``      SCD_PHASES          one bit per phase, a read word
``m_rword_data``       SCD_BURST_W         two beats per phase
``m_rword_dbi_n``      SCD_BURST_MASK_W    read DBI_n, 18 bits per phase
=====================  ==================  ====================================

Every RD and RDA on the slot bus opens a read record in the data path, in
issue order. The record holds the first word's DFI CK, the end of its start
window, the issue time (``err_now`` in the clock the command is on the slot
bus), the rank, the source and the tag. For a RD on the slot bus in clock
``t`` at phase ``p`` to rank ``r`` the first word is due at DFI CK
``c0 = 4(t+1) + p + rd_lat[r]``, and the burst may start as late as
``c0 + 4 * rd_tol``. The data path checks each phase against the oldest
open record and takes a word only into that record's burst. A line whose
fourth word reached the DFI inputs in clock ``k`` is complete in clock
``k + 1``. Because records are checked in issue order, the read latencies
of the two ranks must differ by less than the rank switch gap.

The data path removes DBI, decodes SECDED, and registers the line in its
ECC output register once it is released (section 13). In the next clock
``rret_valid`` shows the line with its port, reorder slot and poison bit,
and the owning port must write it. ``rd_done_valid`` names the read entry
at the same time. The data of ``rret_*`` and ``mrd_*`` may change in a
clock without its valid and must be read only with it. A read-modify-write
read is merged into its write buffer slot instead, and a scrub read is
corrected there, after which ``rmw_done_valid`` names the write entry, with
``rmw_done_keep`` clear for a scrub that found no correctable error.

Each AXI port drives R from a register. The first R beat of a line that
arrives while the port has nothing else to send is on R in the clock after
``rret_valid``.

9 Forwarding
============

The scheduler requests a forward with ``fwd_valid``, the read entry and the
source write entry, and holds it until ``fwd_ready``. The data path drives
``fwd_ready`` in every clock in which no WR is on the slot bus, reads the
source slot in that clock, and returns the line like read data with
``rd_done_valid`` for the read entry. A forward from a slot that holds
poisoned data returns the line poisoned.

A forward is first shown in the clock in which ``fwd_valid`` rises, or in
the clock after a taken forward while ``fwd_valid`` stays high. If it is not
taken in that clock or in the FWD_WAIT clocks after it (interface
specification, section 9.5), the scheduler picks no write in the next clock,
and its column offer in the clock after that is not a write.

10 Holds and Updates
====================

``dfi_hold`` from the DFI unit stops the bank unit from placing anything new
during a controller or PHY update, and so does ``apply_settle`` from the
register unit in the clock after an apply has loaded the active copies,
because the bank unit registers the timings once more. The timing inputs
change only at such a load, with no timer running. A load that raises a
derived delay, once a command has been issued since reset, restarts every
timer loaded from that delay with the new value, as if a command had been
placed in phase 0 of the second clock after ``apply_settle``, and the bank
unit places nothing in the two clocks after ``apply_settle`` so that the
restarted timers show. ``rd_tag_full`` and ``rd_tag_one`` from
the data path stop it from placing a read, of any source, that would find no
read record. Both are registered and count every record taken by a read
that is on the slot bus, in the issue stage or outstanding, less the one
released in the clock they are formed. ``rd_tag_full`` means that at most
one record is free, and ``rd_tag_one`` that two are free. The bank unit
registers its hold, so a flag stops placement from the next clock, and the
reads it placed in the two clocks before are not yet counted. It holds after
``rd_tag_full``, and after ``rd_tag_one`` when a read was placed in that
clock or the one before. One record can therefore stay unused. ``bus_idle``
from the bank unit says that no read or write burst is outstanding on the
data bus, and its registered ``timers_idle`` that no timer restricted any
command in the clock before.
``dram_reset_n`` from the initialization unit reaches the DFI through the
bank unit's slot bus.

11 Error Unit Time and Holds
============================

The error unit (``scd_err``) drives ``err_now``, a ``SCD_TIME_W``-bit count
of controller clocks that starts at 0 after reset and wraps. The scheduler
and the data path record the issue time of a command as the value of
``err_now`` in the clock in which the command is on the slot bus. A time
``t`` is at or after ``since`` when ``(t - since) mod 2^SCD_TIME_W`` is below
``2^(SCD_TIME_W-1)``.

``err_freeze`` stops placement. While it is high the scheduler offers no
candidate and no written entry leaves the write queue, and the top level
masks the maintenance requests of initialization, refresh, training and
drift, which keep holding them. The one exception is a gear-down entry of
the initialization unit after a self-refresh exit, which it drops once
``rank_gear_wait`` of its rank falls, because error recovery has then sent
the MR3 and the sync pulse itself. Only the error unit's maintenance port places commands.
The initialization unit also takes ``err_freeze`` and ends its last
power-up wait only while it is low, so that a recovery can still send the
sequence back to an MRS step.
``err_rd_hold`` stops read issue. While it is high the scheduler offers no
column read (normal, read-modify-write or scrub), and the top level masks
the training and drift maintenance requests. Both holds apply in the clock
in which they rise, and forwards continue under both.

The error unit drives ``cfg_err`` from its ERR_WINDOW register with the
fields ``SCD_ERR_PAR_WIN`` (parity window in clocks), ``SCD_ERR_CRC_WIN``
(CRC window in clocks) and ``SCD_ERR_RD_RETRY`` (read failures allowed per
entry).

12 Rollback
===========

The scheduler records the issue time of each entry's last column command. A
read-modify-write or scrub entry records the time of its merge read and
later the time of its write. A written entry retires only after its issue
time plus the larger of the parity and CRC windows has passed, not before
the ``SCD_SCH_RETAIN`` time, never while a pending forward reads its line
and never while ``err_freeze`` is high. A scrub whose merge read completes clean is never
written and retires with its read data, also under ``err_freeze``, because
it holds nothing to replay. A write's column command waits until every older
read of its line has been forwarded or has delivered its data. An issue
time older than the parity window is not enough, because a read fault rolls
back every undelivered read whatever its issue time.

The error unit requests a rollback with the one-clock event ``rb_valid``
and the qualifiers in the following table.

===================  ============  ============================================
Signal               Width         Meaning
===================  ============  ============================================
``rb_rd_all``        1             Every issued read not yet delivered,
                                   whatever its issue time.
``rb_rd_since``      SCD_TIME_W    Otherwise, issued reads not yet delivered
                                   with an issue time at or after this.
``rb_rd_count``      1             The rollback follows a read fault and may
                                   count a failure.
``rb_fail_valid``    1             ``rb_fail_tag`` names the read whose data
                                   was missing or wrong.
``rb_fail_tag``      SCD_TAG_W     That read, in the tag format of
                                   ``m_cas_tag``.
``rb_wr_en``         1             Roll back writes.
``rb_wr_since``      SCD_TIME_W    Writes with an issue time at or after this.
===================  ============  ============================================

Every rollback covers reads, and ``rb_wr_en`` is set only by the alert
recovery.

Reads include the merge reads of read-modify-write and scrub entries, and a
forwarded read is never rolled back. A merged entry whose write has not
issued is not rolled back, and a rolled-back written entry issues only its
write again, with the merged line. A rolled-back entry returns to pending
with its age kept, in the clock after ``rb_valid``, and is picked again
under the ordering rules. The candidates picked in the clock of
``rb_valid`` are dropped, and row hits are taken again from the open-row
state. A write that retires in the clock of ``rb_valid`` is not rolled
back, and an entry issued more than ``2^(SCD_TIME_W-1)`` clocks ago is
rolled back only with ``rb_rd_all``. An entry that has been freed and
allocated again is judged by the issue time of its new request only.

The failure count of an entry starts at zero when it is allocated. A
rollback with ``rb_rd_count`` and ``rb_fail_valid`` both set adds one to
the count of the entry named by ``rb_fail_tag``, if that entry is rolled
back. Every other rolled-back read returns to pending with its count
unchanged, so a fault that keeps recurring on one rank does not use up the
retries of reads on the other. A read whose count reaches
``SCD_ERR_RD_RETRY`` (0 acts as 1) is not returned to pending. The
scheduler instead names it once on ``rd_fail_valid`` and ``rd_fail_tag``
(one per clock, read queue first, in the tag format of ``m_cas_tag``),
leaves it out of later rollbacks, and the data path completes it
(section 13).

The error unit takes ``rb_fail_tag`` from the first read fault of a read
recovery that names a scheduler read (``SCD_RDF_MISSING``, ``SCD_RDF_GAP``
or ``SCD_RDF_LATE`` with ``rd_fault_src`` equal to ``SCD_SRC_SCHED``). A
recovery whose faults name no such read counts no failure. The alert
recovery's rollback has ``rb_rd_count`` clear, so it counts no failure
whatever ``rb_fail_valid`` shows.

The following table gives the discard and rollback requests of the error
unit for each kind of recovery. Times are in controller clocks, and T0 is
the clock in which the freeze rises.

==================  ==========================  ============================
Request             Alert recovery              Read recovery
==================  ==========================  ============================
Discard             At T0, since T0 - PAR_WIN   None, the data path discards
                                                on the fault
``rb_rd_all``       0                           1
``rb_rd_since``     T0 - PAR_WIN                Not used
``rb_rd_count``     0                           1
``rb_wr_en``        1                           0
``rb_wr_since``     T0 - the larger window      Not used
==================  ==========================  ============================

Note that the larger window is the CRC window only while write CRC is on.

A halt (interface specification, section 8.6) drives the signals below
from the error unit's ``scd_err_halt``. ``err_freeze`` is high from the
halt request to the clock after ``init_restart``.

==================  =====================================================
Signal              Meaning
==================  =====================================================
``err_flush``       Level. The scheduler ends every read entry that is
                    neither forwarded nor waiting for a forward, as a
                    failed read named on ``rd_fail_valid``, ends an
                    outstanding merge read likewise, and frees every
                    write entry in the RMW state and every pending or
                    written entry that no forward pins. It names no
                    failure in a clock in which it shows a forward, and
                    ``rb_valid`` stays low. Raised only once no read is
                    outstanding in the data path. An entry whose
                    completion arrives before it is named is not named.
                    One whose completion arrives after it was named
                    completes with its data, and the data path drops
                    the failure (section 13).
``err_close``       Level. The arbiter grants no line.
``init_restart``    One clock, with both queues empty and ``train_idle``
                    high. The initialization unit restarts from the PHY
                    step with a DRAM reset, and the refresh unit drops a
                    waiting sequence as ``init_done`` falls.
``train_idle``      Level, into the error unit: ``train_busy``,
                    ``drift_busy`` and ``drift_tap_valid`` all low. The
                    restart waits for it, so the taps of an ended step or
                    measurement are written back before the PHY is
                    initialized again.
``halted``          Level. The AXI ports answer every new burst with
                    SLVERR, as an illegal burst, and the register unit
                    lets a pending apply hold no grant and ignores
                    CTRL.TRAIN_START.
``halt``            Level, ``err_flush`` or ``err_close``, to training
                    and drift. Both withdraw their maintenance request,
                    let an open tap write finish and place nothing more.
                    Training writes the taps of an open step back from
                    its result registers and drops ``train_busy``, and
                    drift writes PROBE to 0 on the rank it holds and
                    drops ``drift_busy``. Both then stay idle until
                    ``halt`` falls at the restart, which waits for
                    ``train_idle``.
==================  =====================================================

``dram_reset_n`` low also resets the error unit's command history, because
the devices leave every mode. The recovery sequencer is held in reset from
the clock in which the halt takes over to the restart. An alert from the
flush to the restart is counted in ALERT_COUNT and raises
INT_STATUS.ALERT, but it starts no recovery, snapshot or discard.

13 Read Faults and Discard
==========================

The data path checks each read word against the read records (section 8)
and reports a fault on ``rd_fault_valid`` one clock after the word stage
saw it, with ``rd_fault_kind``, ``rd_fault_rank``, ``rd_fault_tag`` and
``rd_fault_src``. ``rd_fault_src`` is the source of the named read as it
was on the slot bus (``SCD_SRC_SCHED`` for a spurious word), so that a
training or drift tag is not mistaken for a scheduler entry of the same
number. ``rd_timing_err`` equals ``rd_fault_valid``. The kinds are listed in the
following table.

=====================  ===============================================  ========
Kind                   Condition                                        Tag
=====================  ===============================================  ========
``SCD_RDF_MISSING``    The start window of the oldest read closed with  that
                       no first word, or the next read's first word     read
                       fell due before it started.
``SCD_RDF_GAP``        A started burst had no word in the next CK, the  that
                       next read's first word fell due before its       read
                       fourth word, or the next read's burst started
                       directly after a burst that started after its
                       first CK.
``SCD_RDF_LATE``       A word arrived before the oldest open read's     that
                       first CK, a line found the release queue full,   read
                       or a read found all 32 records in use, which
                       the bank unit's record hold prevents.
``SCD_RDF_SPURIOUS``   A word arrived with no read open.                0
=====================  ===============================================  ========

In the clock of a fault the data path marks every outstanding read for
discard, including a line completed in that clock and the read on the slot
bus in that clock. From then on every newly issued read is discarded too,
and stray words are not reported again, until ``rd_quiet`` has been seen
high. Words of a discarded read are taken into its burst as usual and
dropped, and its missing or late words are not reported. A discarded read
produces no ``rret_valid``, ``rd_done_valid``, ``rmw_done_valid`` or
``mrd_valid``.

The error unit discards reads with the one-clock event
``rd_discard_valid``, for every outstanding read when ``rd_discard_all`` is
set and otherwise for those with an issue time at or after
``rd_discard_since``. A read is outstanding from the clock after its
command is on the slot bus until its line is released or dropped.
``rd_inflight`` is high while a read command is on the slot bus or any
read is outstanding. While ``rd_quiet``
is high a word with no outstanding read is dropped without a fault.

A completed line is released in the first clock in which ``err_now`` minus
its issue time is at least the parity window, so ``rret_valid``, the merge
and ``mrd_valid`` follow at least the parity window plus one clock after
issue. A line is also held until the CK after its run (back-to-back bursts,
interface specification, section 5.3) has been checked, and a line whose
fourth word is in phase 3 is therefore held for at least one clock. Lines
are released in issue order, one per clock, and a line that must wait is
held in a release queue of 16 lines. A word in the CK after a completed
burst that starts no burst is reported even while a discard or ``rd_quiet``
would hide it, when the run holds a kept line (as ``SCD_RDF_SPURIOUS`` when
the read it falls before is discarded), so that every line of the run is
dropped and read again. A started burst of a discarded read that breaks off
in such a run is reported as ``SCD_RDF_GAP`` for the same reason. When the
first word of a kept line came after its first CK and the next burst starts
in the CK after it, that word is reported instead, as ``SCD_RDF_GAP`` of
the line's read. A line that finds the release queue full is dropped and
reported as ``SCD_RDF_LATE``, which discards every outstanding read.

A tag on ``rd_fail_valid`` is completed from the request information table
with no DRAM data. A read entry returns an all-zero line with
``rret_poison`` set and ``rd_done_valid``. A read-modify-write is merged as
an uncorrectable line, so its buffer line is written back poisoned and
``rmw_done_keep`` is set. A scrub completes with ``rmw_done_keep`` clear.
Failed reads wait behind DRAM lines and forwards for the ECC output
register and raise no ECC event.

A halt flush can name a read or merge read close to the release of its
line, and the entry must still end exactly once. A tag whose entry has
released a line since its insert (``info_wr_en``) is therefore dropped, in
its clock on ``rd_fail_valid`` and again when it would take the ECC output
register, which it does only in a clock in which no line can be released.
The entry then ends with its line alone. A line released after its failure
has taken the output register would end the entry a second time, so the
scheduler must name a read only when no line of it can still be released.
At the top level this holds, because the halt flushes the queues only once
no read is outstanding, and a read reaches its retry limit only in a
rollback, whose reads have had their data discarded. The data path reports each ECC event's
source on ``ecc_src`` (0 read, 1 read-modify-write, 2 scrub) beside
``ecc_ce``, ``ecc_ue`` and ``ecc_log``.

14 Training and Drift Data
==========================

A RD from the training or drift source (``SCD_SRC_TRAIN``,
``SCD_SRC_DRIFT``) is checked and released like any read, and its burst is
shown raw (as received, before DBI removal and ECC) on ``mrd_valid`` with
``mrd_src``, ``mrd_data`` (``SCD_BURST_W``) and ``mrd_dbi_n``
(``SCD_BURST_MASK_W``), in the clock in which a port read would show
``rret_valid``. A WR from the training source takes its burst from
``trn_wdata`` (``SCD_BURST_W``, held by the training unit until its data
has been sent) in place of the encoded line, and DBI and CRC framing apply
as for any write. With DM on, every DM_n pin of a training write is high.
An MRS from the training source with ``tag[SCD_TAG_PDA]`` set produces the
PDA burst with ``trn_pda_mask`` in place of ``pda_mask``, and an
initialization PDA MRS still uses ``pda_mask``.

The training and drift units drive the top-level PHY tap and capture ports
(interface specification, section 4.4). A tap write is a valid/ready
handshake, and training has priority over drift on the port while
``train_busy`` is high. A capture request is a one-clock ``m_phy_cap_req``,
and its samples return with ``m_phy_cap_valid``.

When training starts, ``train_done`` falls at once, so the arbiter grants
no further line and drift stops its measurement. Drift writes PROBE to 0,
leaves MPR mode and waits out the exit before it drops ``drift_busy``, and
its traffic hold keeps the queued lines of the rank back until then.
``train_busy`` rises once drift holds no rank (``drift_busy`` low), a drift
tap write under way has completed (``drift_tap_valid`` low) and the lines
already queued have been issued (``queues_empty``). Only then does training
write RDOFS and PROBE to 0. There is no deadlock, because the drift hold
stops only the scheduler, and the MPR exit goes through drift's own
maintenance source.

Training passes TRN_WAIT1.SETTLE to drift on ``trn_settle``. Drift waits
that many clocks from the handshake of every PROBE write to 0 before its
MPR exit.

A ``train_restart`` is taken in the states of a sweep, in the result write,
in the per-device VREFDQ writes and in the waits that return to them, once
an open tap write has finished. In a sweep the sweep starts again from PREA.
In the result write the step starts again from its beginning, because the
last samples of the sweep can have been discarded. In the VREFDQ writes
training places PREA and runs every write again from the MR3 PDA entry,
because the MR6 restore of the error unit has set every device to the copy's
value.

15 Recovery Requests to the Owners
==================================

The error unit asks the owners of rolled-back maintenance commands to
issue them again with one-clock events per rank.

=====================  ==============  ========================================
Signal                 To              Meaning
=====================  ==============  ========================================
``redo_ref[r]``        refresh         One REF of rank r was rolled back and is
                                       owed again.
``redo_zqcs[r]``       refresh         A ZQCS of rank r is due after its next
                                       REF.
``init_redo_valid``    initialization  Go back to the MRS step of the mode
                                       register ``init_redo_index``.
``train_restart[r]``   training        Restart the current step of rank r.
``drift_restart[r]``   drift           Discard and restart the measurement of
                                       rank r.
``sw_redo_valid``      initialization  Send again the software MRS given by
                                       the five fields below.
``sw_redo_rank``       initialization  Rank of that MRS.
``sw_redo_index``      initialization  Mode register number, 3 bits.
``sw_redo_opcode``     initialization  Opcode, ``SCD_MR_OPCODE_W`` bits.
``sw_redo_pda``        initialization  The MRS is a PDA write.
``sw_redo_mask``       initialization  Devices of the PDA write,
                                       ``SCD_DQ_BYTES`` bits.
=====================  ==============  ========================================

``redo_ref[r]`` adds one REF to the refresh debt of rank r. An SRX or PDX
from the error source on the slot bus wakes the rank in the refresh unit,
which then drops a pending exit of that rank. ``init_redo_valid`` during
the MRS, ZQCL or ZQ wait steps of the power-up sequence sends the sequence
back to the MRS step of ``init_redo_index``, rank 0 first, and MRS, ZQCL,
tDLLK and tZQinit follow again. Outside those steps it has no effect.
Training restarts its step from PREA without counting a retry. Drift
writes PROBE to 0, leaves MPR mode and restarts its measurement from PREA
with the rank still held. The MPR exit is needed after a read fault, which
restores no mode register. A maintenance command
that drift has raised and that is not yet accepted when ``drift_restart[r]``
arrives is withdrawn in the next clock, because the restored MR3 can leave
the rank out of MPR mode and the bank unit would then never accept a
waiting MPR read. From the clock of a stop request (restart, ``maint_abort``,
the hold limit or the fall of training) drift starts no new MPR read and no
PROBE offset other than 0, so no offset write or MPR read is started after
the restored MR3 has left MPR mode. A tap write already waiting completes,
because the tap port keeps a request until it is taken.

The error unit does not send a software mode entry itself. The bank unit
makes the source of the MRS that leaves normal mode the owner of the mode
(section 5), and only the owner can send the MRS that ends it. When a
recovery restores the mode register of a mode that software owns (MR3 MPR
or PDA, MR1 write leveling, MR6 VREFDQ training), the error unit hands the
mode back to the initialization unit. After the second PRE-all and before
the rollback it raises ``sw_redo_valid`` once per clock: for each rank in
rank order the MR3, MR1 and MR6 entries, each with the last opcode that
software wrote to that register of the rank without PDA, and then the last
software MRS of the parity window when it is a PDA write and its rank has
got PDA mode back, with the PDA_MASK it was sent with. The error unit takes
that mask from ``init_pda_mask`` when the MRS is shown on the slot bus.
A software PDA write of MR3 that leaves PDA mode is handed back in the same
way. The MR3 restore has taken every device out of PDA mode, so the MR3
entry with the last software opcode (PDA set) goes first, and the PDA write
follows it. This needs PDA mode to have been entered by software.

The initialization unit queues the requests and runs each as a software
MRS of its own (rank held, PREA unless the rank is in MPR or write
leveling mode, MRS, tMOD),
ahead of a software request still pending and in the order received. An
entry leaves the queue when its MRS is placed. A recovery hands over at
most one entry per rank and mode register and one PDA write, and the
entries of an earlier recovery are either still queued or already placed,
so seven entries are the most the queue can hold, and it has eight.
``mrs_busy`` stays high while an entry is queued and until the last MRS has
waited tMOD.

The refresh unit gives drift its windows. ``maint_ok[r]`` is high while
rank r is in use, awake, with no self-refresh or power-down entry wanted,
no refresh sequence of its own running on it, no owed REF that it would
place now (the rank has no traffic, or drift needs refresh kept up), and at
least two more REFs of postponement left before the refresh turns urgent.
The unit counts rank r as having traffic while ``rank_pending[r]`` is high
and for 8 clocks after it or after a command of another source to the
rank. A REF is urgent at the postponement limit and also once 8 intervals
(scaled by the fine-granularity mode) have passed since the rank's last
REF. Drift itself stops a measurement that has held its rank for two
refresh intervals. ``maint_abort[r]`` is
high while a refresh of rank r is urgent, or while a self-refresh entry is
wanted and the rank is not in self-refresh.

Training holds the rank it trains with ``train_hold[r]``, high while
training runs on rank r, also between its steps, and low during an APPLY
of stored results and while a step waits out ``maint_abort``. Training
runs one rank at a time, so at most one bit is set. In ``scd_top`` the
refresh unit's ``drift_busy`` input is the OR of drift's ``drift_busy`` and
``train_hold``. While it is high for rank r, the refresh unit starts
nothing on rank r, neither a REF (urgent or not) nor a power-down or
self-refresh entry, and the other rank is refreshed as usual. A refresh
sequence that is not urgent and has not yet requested a command is dropped
when its rank becomes held, and the choice is made again, so that the
refresh unit does not wait in front of a rank whose mode blocks its PREA. A
sequence that has already requested its PREA runs to its end, and training
waits for it before the PREA of its step, so that the REF is not kept
behind the step's mode.

Training takes the inputs listed in the following table.

=====================  ===========  ===========================================
Signal                 From         Use
=====================  ===========  ===========================================
``ref_hold[r]``        refresh      The refresh unit's ``rank_hold``. The PREA
                                    that starts a step on rank r is requested
                                    only while it is low.
``queues_empty``       scheduler    ``train_busy`` rises only while both
                                    queues are empty.
``drift_busy``         drift        The OR of drift's ``drift_busy``.
                                    ``train_busy`` rises only while drift
                                    holds no rank.
``drift_tap_valid``    drift        ``train_busy`` rises only while no drift
                                    tap write is under way.
=====================  ===========  ===========================================

An urgent refresh reaches a held rank through ``maint_abort``. Training
checks it between taps, leaves the step's mode with the exit sequence and
PREA, drops its hold, and continues at the same tap after the REF. Drift
discards its measurement. The urgent REF waits for the hold to drop
because the bank unit does not time tVREFDQX (240 CK) after the VREFDQ
training exit. A REF of a rank under training therefore comes at most one
tREFI after the postponement limit. The longest stretch of training with
no tap boundary is the per-device VREFDQ write through PDA, about 1,200
clocks.

``train_done`` is high once the run that follows ``init_done`` has
finished. With no rank or no step enabled that run is the clear of RDOFS
and PROBE alone. It is low while a ``train_start`` taken during a run or an apply
waits for its own run. The arbiter grants lines only while ``init_done`` and
``train_done`` are both high and the register unit's ``apply_hold`` is low.

16 Register Windows and Interrupts
==================================

The register unit decodes the byte addresses 0x200 to 0x2FF for the error
unit, 0x300 to 0x3FF for the ECC logs and scrubber, and 0x400 to 0x7FF for
training and drift. For a write in a window it raises that unit's
``*_reg_wr`` for one clock with ``xreg_addr`` (byte address) and
``xreg_wdata``, whole words only. Each unit returns ``*_reg_rdata`` and
``*_reg_hit`` combinationally for ``xreg_addr``, and the register unit
answers PSLVERR for an address in a window whose ``*_reg_hit`` is low. The
unit prefixes are ``err``, ``ecc`` and ``trn``.

The register unit also drives and takes the signals below.

=================  ======  ==============================================
Signal             Dir     Meaning
=================  ======  ==============================================
``apply_hold``     out     An apply waits for its safe point. The arbiter
                           grants no line while it is high.
``train_start``    out     One-clock pulse from CTRL.TRAIN_START.
``abandon``        out     One-clock pulse from CTRL.ABANDON.
``halted``         in      The channel is halted (section 12).
``cfg_feat``       out     Active copy of FEATURE, loaded by an apply.
``maint_busy``     in      A maintenance source holds a request (the OR
                           of ``mnt_req`` in ``scd_top``).
``rd_inflight``    in      A read is outstanding in the data path.
``timers_idle``    in      No bank unit timer is running, for the safe
                           point of an apply.
=================  ======  ==============================================

Every configuration bus is driven from an active copy. ``err_busy``,
``train_busy`` and ``drift_busy`` are levels that the register unit uses for
its safe point and its status register. The ECC log takes ``ecc_ce``,
``ecc_ue``, ``ecc_log`` and ``ecc_src`` from the data path. The scrubber
requests on the arbiter's scrub port with ``m_scrub_valid`` and
``m_scrub_addr`` and holds the request until ``m_scrub_ready``, unless its
ENABLE or FEATURE.ECC is cleared.

Interrupt sources reach the register unit as one-clock events, listed in
the following table. INIT_DONE, MRS_DONE and APPLY_DONE are raised inside
the register unit.

=======================  ==============  =====================================
Event                    From            Status bit
=======================  ==============  =====================================
``rd_timing_err``        data path       ``SCD_INT_RD_TIMING``
``int_rd_recover``       error unit      ``SCD_INT_RD_TIMING``
``int_par_replay``       error unit      ``SCD_INT_PAR_REPLAY``
``int_crc_replay``       error unit      ``SCD_INT_CRC_REPLAY``
``int_replay_limit``     error unit      ``SCD_INT_REPLAY_LIMIT``
``int_alert_stuck``      error unit      ``SCD_INT_ALERT_STUCK``
``int_rd_fatal``         error unit      ``SCD_INT_RD_FATAL``
``int_alert``            error unit      ``SCD_INT_ALERT``
``int_ecc_ce``           ECC log         ``SCD_INT_ECC_CE``
``int_ecc_ue``           ECC log         ``SCD_INT_ECC_UE``
``int_train_fail``       training        ``SCD_INT_TRAIN_FAIL``
=======================  ==============  =====================================

The ECC log raises ``int_ecc_ce`` and ``int_ecc_ue`` one clock after the
data path's event.

17 RAM Wrappers
===============

Every array above 4,096 bits sits behind one of two wrappers in
``rtl/common``, which map it to flops or to the platform's macros at the
same size. Their ports are listed in the following table.

=================  ==============================  ==============================
Wrapper            Ports                           Read timing
=================  ==============================  ==============================
``scd_ram_1p``     ``en``, ``we``, ``addr``,       With ``en`` high and ``we``
                   ``wr_data``, ``rd_data``        low, ``rd_data`` shows the
                                                   addressed word from the next
                                                   clock and holds it until the
                                                   next read. ``rd_data`` after
                                                   a write clock is undefined.
``scd_ram_1r1w``   ``wr_en``, ``wr_addr``,         With ``rd_en`` high,
                   ``wr_data``, ``rd_en``,         ``rd_data`` shows the
                   ``rd_addr``, ``rd_data``        addressed word from the next
                                                   clock and holds it until the
                                                   next read. A read of the
                                                   address written in the same
                                                   clock is undefined.
=================  ==============================  ==============================
