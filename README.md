# Scolecite-DMC

Scolecite-DMC is a four-port DDR4-3200 memory controller for one 72-bit
channel of x8 devices with one or two ranks. It takes AXI4 bursts on four
ports, schedules them as DRAM commands with every programmed timing
enforced, and drives a DFI 4.0 PHY interface at a 1:4 frequency ratio. The
RTL is Verilog-2005, and the testbench is SystemVerilog.

```
 AXI4 x4    +--------------+   +-------------+   +-----------+   +----------+   +---------+
 s_axi0..3->| scd_axi_port |-->| scd_arb_map |-->| scd_sched |-->| scd_bank |-->| scd_dfi |--> DFI 1:4
          <-|  x4, ROB     |   | QoS, map    |   | 64R / 48W |   | timing,  |   | phases, |<-- rddata
            +--------------+   +-------------+   +-----------+   | placement|   | ODT,PAR |
                  ^                  |                 ^         +----------+   +---------+
                  |                  v                 |            ^   ^           |  ^
                  |          +-------------------------------+      |   |           |  |
                  +----------| scd_datapath: WDB, SECDED,    |<-----+---|-----------+  |
                             | RMW, DBI, read tags, poison   |----------|--------------+
                             +-------------------------------+          |
  APB --> scd_regs (irq)       scd_init -----------------------------+  |
                               scd_refresh_pm --------------------------+
```

## Features

| Feature | State |
|---|---|
| Four AXI4 ports, 256-bit data, 32 reads and 32 writes outstanding each, reads returned in per-ID order | built |
| QoS with per-port weights at the arbiter, the read queue and the read pick, urgent bypass, programmable address map with bank XOR | built |
| Scheduler with 64 read and 48 write entries, first-ready oldest-first, age cap, open page with timeout, write drain watermarks, same-line ordering and write-to-read forwarding | built |
| Bank timing for every DDR4 timing register, bank groups, tFAW, rank switch gaps, 2N gear-down, the 5-CK write burst with write CRC | built |
| Refresh with postponement and pull-in, 2x and 4x fine-granularity refresh, ZQCS, power-down, self-refresh | built |
| Power-up sequence, mode-register writes, per-DRAM addressability, rank-1 mirroring | built |
| SECDED ECC, read-modify-write, poison, read and write DBI, DM in the minimal build | built |
| CA parity generation, BL10 write CRC framing | built |
| ALERT_n filter, command history, CA parity and write CRC replay with scheduler rollback | built |
| Read return checking against the read schedule, discard, re-issue and SLVERR after the retry limit | built |
| Software recovery: channel halt by CTRL.ABANDON, queue flush that ends every open request, re-initialization with a DRAM reset by CTRL.INIT_START | built |
| Training (write leveling, read gate, per-bit read deskew, VREFDQ with write centering) and drift tracking | built; off after reset |
| Shadow registers with apply at a safe point, interrupts, ECC logs, patrol scrubber | built |

## Repository

| Folder | Content |
|---|---|
| `rtl/` | RTL, one module per file, and the file lists of both builds |
| `dv/` | unit testbenches, the top-level testbench, bound checkers, mutants |
| `doc/` | interface specification, unit interfaces, implementation notes, data bus use, design review, protocol models, verification plan |
| `model/` | Murphi models of the replay and ordering protocol |
| `syn/` | elaboration checks, synthesis and place-and-route configuration, constraints and checks |
| `sw/` | C register header |

## Build and Test

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys,
Icarus Verilog, the OpenROAD flow scripts with ASAP7, and rumur for the
protocol models. The test command is:

```
make lint elab test coverage mutants formal
```

`make lint` runs Verilator `-Wall` and slang on both builds. `make elab`
reads each build into Yosys and fails on a latch, combinational loop,
undriven or multiply driven net. `make test` runs every unit test and every
top-level test of both builds with assertions on and prints `N passed, N
failed`; every simulator is built with line, branch and cover point
coverage. `make coverage` merges the data of that run and fails below 90 %
of lines or branches or on a cover point that no test hits and the known
issues do not list. `make mutants` applies each deliberate one-line fault
of `dv/mutants/mutants.tsv` to a copy of the RTL and runs its unit test.
`make formal` runs the SymbiYosys proofs of `dv/formal`.

Outside CI, `make formal-full` runs the long proof tasks, `make
formal-bugs` the deliberate test bugs of the proofs, `make sweep` the
random-traffic firmware sweep, `make soak` the mixed-fault soak at every
seed of `dv/tests/cases/long_tests.txt`, `make synth` the ASAP7 synthesis
(`SYNTH_TOP=<unit>` for one unit), `make pnr PNR_TOP=<unit>` the layout of
a unit with its checks (`PNR_PARAMS` for a reduced size), `make
netlist-test NETLIST_UNIT=<unit>` a top-level test with a unit netlist in
place of its RTL, and `make model` the protocol models.

## Release 1.0

Release 1.0 holds every feature of the table above. `CHANGELOG.md` lists
them, and `dv/known_issues.txt` gives every miss, weakness and open check
with its reason. The figures below name the make target that measured
them.

### Targets

The targets were measured by `make test` in the CI run below, in
the default build with 8 Gb x8 DDR4-3200 timings on one rank and the
scheduler's reset settings, unless the row says otherwise.

| Target | Required | Measured | Test |
|---|---|---|---|
| Four ports streaming sequential reads, data bus busy | at least 90 % over 20,000 clocks with refresh running | 92.6 % (default) and 92.4 % (minimal) in a steady-state window with 7 REF issued and 6 due | `target_stream` |
| Random lines, 2:1 read to write, data bus use | at least 55 % | about 40 to 44 % per 20,000-clock window and about 41 to 43 % as the mean of two windows, in both builds over seeds 1 to 5 (`target_random +windows=2`), a miss; the firmware sweep gave 45.6 % with its best settings on an earlier tree | `target_random`; `target_random_sweep` by `make sweep` |
| Idle page-hit read, first R beat beyond CL | at most 12 clocks | 11.5 clocks, of which the PHY model takes 1.75 | `target_latency` |
| Training accuracy with eye centres planted at random and 10 % of samples flipped | 98 % of bit lanes within 2 taps, VREFDQ within one step | measured at the TRN_CFG0 reset settings (SAMPLES 15, RETRY 3, MIN_WIDTH 4, LAST 63, TOGGLE 2), each training run judged on its own: 198 of 198 delays within 2 taps and 18 of 18 devices within one step on two ranks, 99 of 99 and 9 of 9 on one rank, in both builds; 0 of 80 two-rank runs below the target in the long sweep, against 4 of 80 at SAMPLES 7 | `train_accuracy`, `train_accuracy_seeds`; `train_accuracy_sweep` by `run_tests.sh long` |
| Utilization loss under CA parity and CRC errors at one per 2,000 commands | at most 10 %, zero mismatches | one rank: 6.5 % (46.3 % clean, 43.3 % with 9 faults); two ranks: 8.5 % (63.8 % clean, 58.4 % with 13 faults) at the list seed, and 5.0 to 11.2 % over seeds 1 to 8, three of them above 10 % (see the known issues); no mismatch | `alert_accept_1rank`, `alert_accept_2rank` |

The random-traffic figure is bounded by tFAW: every random line needs its
own activate, and four activates per tFAW allow at most 16/34 = 47.1 % of
the bus on one rank. `doc/performance.rst` breaks the idle bus time down by
cause.

### Tests and Coverage

`make test` builds 15 unit testbenches and makes 214 runs of 137 top-level
tests over both builds. On the tree of this release (`bash .ci/run`,
CI=true, empty HOME, clean clone, on the eight cores of the machine with
nothing else running, 19 min 47 s for `make test`, 3,488 CPU-seconds of
builds and 3,327 of runs) it passed every unit test and 211 top-level
runs. The three failing runs are listed in the known issues:
`target_random` in both builds, which fails on its target miss, and
`gear_parity_srx` in the default build, where the DDR4 model rejects the
gear-down entry that the parity recovery repeats
(`weakness:gear_recovery_1n`).
`soak_short` runs two ranks with every feature on through injected faults
of nine kinds with no mismatch. `make coverage` after that run measured
95.1 % of the RTL's line points (5,472 of 5,756) and 98.2 % of its branch
points (1,864 of 1,898), and all 69 cover points of the test plan hit. The
run of `gear_parity_srx` leaves no coverage data, and the `target_random`
runs count, because a target miss ends with `$finish`.

`make soak` runs `soak_long` at seeds 1 to 8 (3,000 requests a port, two
ranks, every fault kind). Its last run passed every seed (133,500 to
150,700 clocks, 13,024 requests and 17,030 to 17,350 lines checked each,
no data mismatch), on the tree before the PROBE clear of a training stop
and the changes that followed it.

`bash .ci/run` passed on a clean clone of this release (CI=true, empty
HOME, on the eight cores of the machine with nothing else running) in
44 min 42 s, as below. On two cores it took 111 min 57 s on the tree
before this release's last scheduler change, so the one-hour aim on two
cores is missed (`check:ci_time` in the known issues).

| Target | Wall | Result |
|---|---|---|
| `make lint` | 48 s | pass |
| `make elab` | 34 s | pass |
| `make test` | 19 min 47 s | 226 passed, 3 listed runs failing |
| `make coverage` | 6 s | 95.1 % lines, 98.2 % branches, 69 of 69 cover points |
| `make mutants` | 17 min 29 s | 97 killed, 10 proved equivalent, none surviving |
| `make formal` | 5 min 57 s | six tasks pass |

### Proofs

`make formal` runs six SymbiYosys tasks at two banks per group and four
read and four write entries. Every task is bounded at the depth given, and
none closed by induction (`abc pdr` on every task, k-induction on the
late task). `doc/verification.rst`, section 6.5, gives for each depth the
longest timing or age bound it covers.

| Property | Design | Depth | Task |
|---|---|---|---|
| No command on the DFI bus breaks a programmed timing, rank gaps and CKE timings included, with every timing field a free constant from 1 to 3 CK (tFAW to 20 CK, tXP to 7 CK) | `scd_bank` with `scd_dfi`, two ranks, gear-down, write CRC and refresh mode free and held | 9 clocks | `dfi_timing` free |
| tFAW over five activates of a rank | the same, activates and precharges only, profile0 | 11 clocks | `dfi_timing` faw |
| Every entry is issued once between rollbacks and retires once, same-line order holds, forwards come from the youngest older write, under free rollback, freeze, read hold and rank hold | `scd_sched`, one rank | 14 clocks | `sched_order` order |
| A read that has waited SCH0.AGE_CAP clocks (8) is placed ahead of younger reads of its bank | `scd_sched`, one rank | 16 clocks | `sched_order` late |
| R and B in request order per ID, with reads and writes of one ID in flight together | `scd_axi_port` | 8 clocks | `axi_order` port |
| After an alert, every write of the window lands once and in order and no stale read is delivered, against an abstract device with one tracked line | `scd_sched` with `scd_err_alert`, `scd_err_hist`, `scd_err_seq` | 22 clocks, up to three requests | `alert_replay` replay |

`make formal` passed all six tasks on the RTL of this release in the
CI run above (5 min 57 s on eight cores), with the replay task at 22
clocks. The harness of the replay task ties the gear-down enable of the
error unit low. The eleven rows of `make formal-bugs` on the scheduler
(F20 to F28, F41 and F42) were each caught by their proof on the
scheduler of this release (`bash dv/formal/bugs.sh` with those ids), and
the other rows and `make formal-full` were not run on this RTL.

`make formal-full` passed all ten long tasks in 62 min 25 s (JOBS=2, on
the shared machine beside a synthesis and simulations), on the tree with
the training and drift halt not yet merged and before the next-clock ready
hints of the bank unit. Times are SymbiYosys wall clock.

| Task | Design | Depth | Result | Time |
|---|---|---|---|---|
| `dfi_timing` full_profile0 | `scd_bank` with `scd_dfi`, profile0 | 10 clocks | Pass | 1,392 s |
| `dfi_timing` full_profile1 | `scd_bank` with `scd_dfi`, profile1 | 9 clocks | Pass | 304 s |
| `sched_order` full_age | `scd_sched`, AGE_CAP 2 | 38 clocks | Pass | 756 s |
| `sched_order` full_order | `scd_sched`, ECC off | 15 clocks | Pass | 1,040 s |
| `sched_order` full_order_ecc | `scd_sched`, ECC on | 15 clocks | Pass | 1,384 s |
| `sched_order` full_cover | `scd_sched`, ECC on | 14 clocks | Pass, every cover reached | 124 s |
| `axi_order` full_port | `scd_axi_port` | 10 clocks | Pass | 603 s |
| `axi_order` full_port_cover | `scd_axi_port` | 8 clocks | Pass, every cover reached | 141 s |
| `alert_replay` full_replay | `scd_sched` with parts of `scd_err`, four requests on all eight lines | 17 clocks | Pass | 944 s |
| `alert_replay` full_cover | the same, three requests | 26 clocks | Pass, every cover reached | 425 s |

With the next-clock ready hints, `dfi_timing` free and faw pass (305 s and
308 s, sby alone); the scheduler tasks tie the new refusal input low and
were not run again. `make formal-bugs` applies each deliberate test bug of
`dv/formal/bugs.tsv` and expects its task to fail; at its last run every
one of its rows failed its task (`doc/verification.rst`, section 6.4). The
rules of every proof are also bound as concurrent SVA in the unit and
top-level simulations.

### Mutants

`dv/mutants/mutants.tsv` holds 107 deliberate test bugs, one line each,
spread over every unit. `make mutants` applies each to a copy of the RTL
and runs its unit test. Its run on the RTL of this release, in the CI run
on eight cores (17 min 29 s), killed 97 rows,
and the Yosys equivalence passes of `dv/mutants/equiv.sh` proved the other
10 equivalent. None survived and none is waived (`doc/verification.rst`,
section 7.3, gives each row's result).

### Synthesis

`make synth SYNTH_TOP=<unit>` synthesizes one unit alone at full size on
ASAP7 at 2,500 ps, before placement, with 30 % of the period as input and
output delay on every port. It was last run on an earlier tree, before
the changes listed in `CHANGELOG.md` under Changes before release, and has
not been run on this release's RTL. There every unit had at least 250 ps
of register-to-register setup slack at the slow corner, the margin target.
Port paths closed in every unit but `scd_bank`, whose feed-through from
the maintenance bank group input to `act_accept` missed by 101.5 ps
(`target:unit_synth_slack` in the known issues). The reduced layout of
`scd_bank` on this release's RTL meets every port path (see Layout).

| Unit | Cells | Any path, slow / fast (ps) | Register to register, slow / fast (ps) |
|---|---|---|---|
| scd_sched | 266,386 | +46.2 / +916.1 | +275.4 / +1,431.9 |
| scd_datapath | 112,790 and 25 register file macros | +302.5 / +771.4 | +372.2 / +1,470.0 |
| scd_axi_port | 61,910 and 8 register file macros | +189.7 / +1,023.2 | +622.5 / +1,619.2 |
| scd_bank | 59,100 | -101.5 / +475.6 | +463.7 / +1,527.1 |
| scd_train | 45,623 | +428.1 / +733.1 | +897.7 / +1,729.5 |
| scd_err | 41,998 | +529.8 / +777.7 | +1,545.7 / +2,039.6 |
| scd_dfi | 23,480 and 15 register file macros | +901.3 / +1,346.1 | +1,613.5 / +2,082.4 |
| scd_regs | 17,499 | +694.1 / +852.1 | +1,779.7 / +2,154.4 |
| scd_arb_map | 15,922 | +194.5 / +619.1 | +1,417.3 / +1,983.8 |
| scd_drift | 11,853 | +504.7 / +763.0 | +1,460.6 / +2,006.9 |
| scd_init | 3,255 | +702.8 / +863.6 | +1,828.5 / +2,184.2 |
| scd_refresh_pm | 2,913 | +163.4 / +587.9 | +1,400.9 / +1,988.7 |
| scd_ecc_log | 2,893 | +454.3 / +740.5 | +1,821.0 / +2,180.5 |
| scd_scrub | 2,428 | +715.7 / +867.2 | +1,977.6 / +2,248.5 |

`make synth` of the whole design at full size (two ranks, 64 read and 48
write entries) on this release's flow, with the reset gates of
`doc/implementation.rst`, section 4, and on the RTL before the data path's
read count change and the scheduler's bank turn for late misses of both
queues (NUM_CORES=4, 31 minutes of synthesis at 4.2 GB), gives
926,699 standard cells and 72 RAM macros. Its reset from X passes: every
control output is known after reset. The timing step ignores the reset
net, which is buffered at placement, and buffers the other high-fanout
nets as the flow does before placement (1,021,249 cells, 137,849.8 um2
with the macros). It gives +20.1 ps of setup slack at the slow corner,
below the 250 ps margin, and +958.5 ps at the fast corner, with +35.9 ps
and +23.3 ps of hold. The worst path (61 levels, 19 of them buffers of
that step) runs from the redo queue of `scd_init` into the bank timers,
and the next from the read tag records of the data path (+79.9 ps). The
earlier tree gave +351.9 ps, with ABC's own buffering and without the
reset gates; no run separates the two changes.

### Layout

Every layout takes its port delays (30 % of the period as maximum, 50 ps
on inputs and -20 ps on outputs as minimum) against the clock at the
first flop of the unit in name order, the same rule for every unit
(`doc/implementation.rst`, section 8.1.1). With that port model `make pnr
PNR_TOP=<unit>` has taken twelve units to a routed layout that passes
every check (every net routed, no DRC violation, setup and hold met at
both corners with extracted parasitics, every output known after a reset
from X of the routed netlist). Units above 40,000 cells are laid out at
the reduced size that the table gives. `scd_train` has no parameter that
brings it under 40,000 cells and is laid out whole at one rank. The worst setup slack of a unit is
often that of a path from an input straight to an output, so the worst
input-to-register slack is given beside it.

The ten units of the table below were laid out on this release's RTL
and flow, with the reset gates of `doc/implementation.rst`, section 4, one
run each (NUM_CORES=6, on the shared machine).

| Unit | Cells | Area (um2) | Utilization | Setup WC / BC (ps) | Input to register WC (ps) | Hold WC / BC (ps) | DRC | Target |
|---|---|---|---|---|---|---|---|---|
| scd_refresh_pm | 3,022 | 349.8 | 41.0 % | +157.5 / +615.1 | +386.9 | +99.7 / +44.4 | 0 | `make pnr PNR_TOP=scd_refresh_pm` |
| scd_ecc_log | 2,917 | 393.1 | 41.1 % | +307.9 / +670.6 | +826.6 | +102.4 / +44.2 | 0 | `make pnr PNR_TOP=scd_ecc_log` |
| scd_scrub | 2,573 | 291.5 | 43.8 % | +589.8 / +812.6 | +1,121.5 | +105.4 / +35.0 | 0 | `make pnr PNR_TOP=scd_scrub` |
| scd_init | 3,817 | 468.8 | 43.1 % | +589.1 / +810.1 | +894.4 | +79.8 / +46.1 | 0 | `make pnr PNR_TOP=scd_init` |
| scd_drift | 12,630 | 1,596.2 | 42.0 % | +250.5 / +645.0 | +702.9 | +74.6 / +37.7 | 0 | `make pnr PNR_TOP=scd_drift` |
| scd_arb_map | 22,015 | 2,295.9 | 24.3 % | +72.9 / +577.9 | +106.3 | +100.8 / +48.6 | 0 | `make pnr PNR_TOP=scd_arb_map` |
| scd_regs | 18,183 | 2,373.1 | 42.6 % | +441.2 / +818.6 | +441.2 | +42.3 / +35.9 | 0 | `make pnr PNR_TOP=scd_regs` |
| scd_dfi (15 RAM macros, 1,532.2 um2) | 26,554 | 3,906.0 | 43.2 % | +364.5 / +1,115.3 | +364.5 | +34.2 / +35.9 | 0 | `make pnr PNR_TOP=scd_dfi` |
| scd_train, reduced (`RANKS 1`) | 45,438 | 5,839.5 | 30.9 % | +100.8 / +548.3 | +531.7 | +85.4 / +45.7 | 0 | `make pnr PNR_TOP=scd_train PNR_PARAMS="RANKS 1"` |
| scd_err, reduced (`RANKS 1`) | 37,977 | 4,846.1 | 40.2 % | +295.8 / +716.6 | +295.8 | +64.6 / +43.1 | 0 | `make pnr PNR_TOP=scd_err PNR_PARAMS="RANKS 1"` |

The two units below have no layout on this release's RTL and flow.
`scd_sched` passed with the reset gates on the RTL before the activate turn
of a bank with late misses in both queues, and `scd_bank` passed on this
release's RTL with the stock synthesis script, before the reset gates. Both
are part of the whole-design netlist with the reset gates, which passes the
reset check from X at its own ports (see Synthesis).

| Unit | Cells | Area (um2) | Utilization | Setup WC / BC (ps) | Input to register WC (ps) | Hold WC / BC (ps) | DRC | Target |
|---|---|---|---|---|---|---|---|---|
| scd_bank, reduced (`RANKS 1 BANKS_PER_GROUP 2`) | 37,742 | 4,438.3 | 39.4 % | +17.7 / +536.5 | +60.4 | +74.0 / +41.9 | 0 | `make pnr PNR_TOP=scd_bank PNR_PARAMS="RANKS 1 BANKS_PER_GROUP 2"` |
| scd_sched, reduced (`RANKS 1 BANKS_PER_GROUP 2 RD_ENTRIES 16 WR_ENTRIES 8`) | 31,538 | 4,084.1 | 40.2 % | +80.6 / +796.9 | +80.6 | +68.1 / +40.9 | 0 | `make pnr PNR_TOP=scd_sched PNR_PARAMS="RANKS 1 BANKS_PER_GROUP 2 RD_ENTRIES 16 WR_ENTRIES 8"` |

The first run of `scd_bank` on this port model failed setup at the slow
corner by 105.1 ps, on the path from the read record input `rd_tag_one`
to `act_accept`. The bank unit now registers the record hold, and the data
path raises its record flags one record earlier, which costs one of the 32
read tag records at the end of a long read round trip. Its worst path is
the feed-through from the maintenance bank input (`mnt_ba`) to
`act_accept`. `scd_datapath` and `scd_axi_port` have no layout with this
port model, and the whole design is not laid out. Their earlier runs, and
those of the other units with the port delays at the clock port, are
listed in `doc/implementation.rst`, section 8.

The reset check from X (`syn/pnr_xreset.sh`) passes on the routed netlist
of every unit in the tables above and on the `make synth` netlist of the
whole design with the reset gates, where the R and B payload outputs of
the four ports stay unknown while RVALID and BVALID are low, and on the
`make synth SYNTH_TOP=<unit>` netlists with the reset gates of the units
without such a layout (`scd_bank`, `scd_err` at full size, `scd_datapath`,
`scd_axi_port`, and `scd_train` at full size). Before the
reset gates, the synthesized and routed netlists of `scd_train` failed it
(136 output samples unknown after reset).

### Netlist Tests

The whole netlist cannot be simulated under the top-level testbench on
this machine (Verilator ran out of memory at 6.3 GB reading it, and Icarus
does not compile the testbench), so `make netlist-test` puts unit netlists
in place of their RTL, on the default build with the bound checkers left
out. Every unit has passed these three tests on gates, on netlists of the
stock synthesis script of earlier trees. With the reset gates of this
release, `scd_train` at full size on gates (`make synth SYNTH_TOP=scd_train`,
then `make netlist-test NETLIST_UNIT=scd_train`, a 24-minute build) passes
ddr4_1600_interleave seed 1, random_mixed_1rank seed 11 (1,953 lines
checked) and random_mixed_2rank seed 12 (1,913 lines checked); no other
unit was put on gates with them.

| Units on gates | ddr4_1600_interleave (1) | random_mixed_1rank (11) | random_mixed_2rank (12) |
|---|---|---|---|
| scd_err, scd_dfi, scd_refresh_pm, scd_ecc_log, scd_scrub, scd_init, scd_regs, scd_arb_map, scd_drift together | Pass, 2 lines | Pass, 2,040 lines | Pass, 1,874 lines |
| scd_train | Pass, 2 lines | Pass, 2,046 lines | Pass, 1,977 lines |
| scd_axi_port (port 0) | Pass, 2 lines | Pass, 2,058 lines | Pass, 1,945 lines |
| scd_bank | Pass, 2 lines | Pass, 2,034 lines | Pass, 1,940 lines |
| scd_datapath | Pass, 2 lines | Pass, 2,034 lines | Pass, 1,940 lines |
| scd_sched | Pass, 2 lines | Pass, 2,034 lines | Pass, 1,940 lines |

Each random run makes 1,440 requests. The first three rows were run on
earlier trees (Implementation Notes, section 8.5), and the last three on
the tree of the whole-design synthesis. The builds of the last three took
25, 45 and 47 minutes, and the C++ of the `scd_sched` build was compiled
apart from Verilator to keep the peak at 5.5 GB (Implementation Notes,
section 8.5). When `scd_axi_port` is named, only port 0 runs on gates,
because its netlist holds `PORT_ID` 0.

### Known Issues

`dv/known_issues.txt` lists every open item with its reason. The misses
and weaknesses of this release are:

| Item | Kind | State |
|---|---|---|
| Utilization loss under alerts on two ranks (`alert_accept_2rank`) | target miss at some seeds | 8.5 % at the list seed, 5.0 to 11.2 % over seeds 1 to 8 against at most 10 % |
| Random 2:1 traffic at 55 % of the data bus (`target_random`) | target miss, failing test | see the targets table; tFAW bounds it at 47.1 %, and the test fails on the miss |
| Unit synthesis with 30 % port budgets (`scd_bank`, `scd_axi_port`) | target miss before placement | the feed-through from `mnt_bg` to `act_accept` misses by 101.5 ps, also on this release's RTL, whose reduced layout meets it; `scd_axi_port` misses by 6.8 ps from `rret_slot` with the reset gates (`target:unit_synth_slack`) |
| Layout of the units not placed (`scd_datapath`, `scd_axi_port`), of `scd_bank` with the reset gates and of `scd_sched` on this release's RTL | layout miss | see Layout |
| Whole-design synthesis margin of 250 ps | target miss | +20.1 ps at the slow corner before placement, see Synthesis |
| Parity error on the gear-down MR3 after a self-refresh exit (`gear_parity_srx`) | weakness, failing test | the recovery repeats the MR3 and sync pulse to every device of the rank, which JESD79-4 defines only at initialization and self-refresh exit; the DDR4 model rejects it |
| Two-core CI time | target miss | see `check:ci_time` in the known issues |
| Late miss against late hits of the other direction in its bank | weakness, failing cases outside `make test` | a late write or read waits about 3,800 clocks past turning late in `tb_sched +late_other_direction`, against bounds near 1,000 clocks, and `late_read_merges` misses its age bound at six of ten further seeds (`weakness:late_miss_other_direction`) |
| SCH0.AGE_CAP 64 | weakness | 34.9 % of the bus on random traffic |
| Halt of the whole channel for one failing rank | weakness | the memory content of both ranks is lost |

Every proof is bounded, and the other lines of the list record checks that
are partial or were run on an earlier tree.
