# Changelog

## 1.0

First release of Scolecite-DMC, a DDR4-3200 memory controller for one
72-bit channel of x8 devices with one or two ranks, four AXI4 ports and a
1:4 DFI 4.0 PHY interface.

### Changes before release

- Gear-down entry as JESD79-4 gives it: 1N power-up commands, the
  gear-down MRS and sync pulse, and the same entry after each self-refresh
  exit.
- Reads wait while the 32 read tag records are full, whatever the read
  latency.
- Stale marks of the scheduler are counted outside the freeze, so a long
  stuck alert rolls back its whole window; a series of the parity class
  stays one; a parity error on MR0 or ZQCL of the power-up sequence is
  recovered before INIT_DONE.
- Partial writes with ECC and DM off end with SLVERR and write nothing.
- Lines that have waited SCH0.AGE_CAP at the arbiter are granted ahead of
  urgent lines; AGE_CAP 0 marks every entry late at insert; older late
  hits are served before a late miss closes their row.
- STATUS and MRS_CMD.GO show a write's effect from the write; a
  TRAIN_START during a run keeps TRAIN_DONE clear until the run it asked
  for has finished; training searches the VREFDQ range when write
  centering finds no window at the programmed value.
- REF2.PULLIN is capped at 8; no PREA reaches a rank in PDA mode; a
  re-initialization waits for the PHY's new m_dfi_init_complete; an apply
  waits until no bank timer is running.
- A missed target fails its test.
- The data path drops a halt flush's failure report for an entry that has
  already released its line, so the entry ends exactly once.
- The parity recovery completes an unfinished gear-down entry and repeats
  one whose MR3 is in the parity window.
- The bank unit registers the read record hold, and the data path raises
  its record flags one record earlier, so no record input reaches an
  accept output in the same clock.
- An alert during a halt flush or restart is counted but starts no part of
  the recovery.
- The RTL is formatted with Verible throughout.
- The next ACT of a bank waits the larger of tRC and tRAS + tRP, so an
  auto-precharge early in a long tRAS keeps tRP; tCCD_S holds between a
  read and a write of one rank; an MRS after a PDA MRS also waits tMRD.
- An apply restarts every raised timing minimum from the load, so a raise
  of any size is met against the commands before it.
- A late row miss no longer makes its bank thrash: late hits older than
  every late miss of their bank keep the row, and the bank is then
  precharged for the miss.
- Written entries stay in the write queue for the larger of the parity and
  CRC windows, so a parity replay writes every write of its window again.
- The recovery marks of the parity window end at T0 - PAR_WIN; the history
  log includes the commands placed in T0; a replay series ends CRC_WIN + 1
  clocks after the rollback.
- Drift holds its RDOFS copies at 0 while training is not done, and a
  training start with no rank or no step enabled clears RDOFS and PROBE
  like any other run.
- A late miss of the bus direction takes the next activate ahead of every
  request that is not late, so a late merge read no longer waits behind
  activates of younger reads to other banks; a bank with late misses in
  both queues gives its activates in turn.
- The halt waits for a read placed in the last clock before the freeze, so
  no entry ends twice.
- TRN_CFG0.SAMPLES resets to 15.
- Synthesis keeps each synchronous reset as a gate of its own ahead of its
  flop, so the mapped netlist leaves a reset from X with every control
  output known.

### Features

- Four AXI4 ports with 256-bit data, 32 reads and 32 writes outstanding
  each, reads returned in per-ID order, illegal bursts answered with SLVERR.
- QoS with per-port weights at the arbiter's round robin, at a read queue
  quota and at the read pick, which prefers the port furthest behind its
  weighted share among reads of equal standing; an urgent bypass; a
  programmable address map with bank XOR.
- Scheduler with 64 read and 48 write entries: first-ready oldest-first,
  age cap, open page with timeout, write drain watermarks, same-line
  ordering and write-to-read forwarding.
- Bank timing for every DDR4 timing register, bank groups, tFAW, rank
  switch gaps, 2N gear-down, the 5-CK write burst with write CRC, and a
  bound of 12 back-to-back reads per run.
- Refresh with postponement and pull-in, 2x and 4x fine-granularity
  refresh, ZQCS, power-down and self-refresh.
- Power-up sequence, mode-register writes from software, per-DRAM
  addressability and rank-1 address mirroring.
- SECDED ECC with read-modify-write and poison, read and write DBI, and DM
  in the minimal build.
- CA parity and BL10 write CRC, ALERT_n filtering, command history, and
  replay of the parity or CRC window with scheduler rollback.
- Read return checking against the read schedule, with discard, re-issue
  and SLVERR after the retry limit.
- Software recovery: channel halt by CTRL.ABANDON that ends every open
  request, training and drift, and re-initialization with a DRAM reset by
  CTRL.INIT_START.
- Training (write leveling, read gate, per-bit read deskew, VREFDQ with
  write centering) and drift tracking of the read capture point, both off
  after reset.
- Shadow registers applied at a safe point, interrupts, ECC error logs and a
  patrol scrubber; C register header in `sw/`.

### Limits of this release

- Random 2:1 traffic on one rank misses the 55 % data bus target
  (`target_random`, figure in the README targets table); tFAW bounds it
  at 47.1 %.
- Utilization loss under CA parity and CRC errors on two ranks measures
  8.5 % at the list seed of `alert_accept_2rank`, and 5.0 to 11.2 % over
  seeds 1 to 8 against at most 10 %.
- `scd_bank` synthesized alone misses the port-to-port budget on the
  feed-through from the maintenance bank group input to `act_accept`; the
  whole design closes with +351.9 ps.
- The software recovery halts and re-initializes the whole channel, so
  memory content of both ranks is lost.
- The whole design is not laid out; units are laid out one by one, and
  several are layout misses (README, Release 1.0).

`dv/known_issues.txt` lists every miss and open check with its reason.
