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
| QoS arbiter with per-port weights, urgent bypass, programmable address map with bank XOR | built |
| Scheduler with 64 read and 48 write entries, first-ready oldest-first, age cap, open page with timeout, write drain watermarks, same-line ordering and write-to-read forwarding | built |
| Bank timing for every DDR4 timing register, bank groups, tFAW, rank switch gaps, 2N gear-down, the 5-CK write burst with write CRC | built |
| Refresh with postponement and pull-in, 2x and 4x fine-granularity refresh, ZQCS, power-down, self-refresh | built |
| Power-up sequence, mode-register writes, per-DRAM addressability, rank-1 mirroring | built |
| SECDED ECC, read-modify-write, poison, read and write DBI, DM in the minimal build | built |
| CA parity generation, BL10 write CRC framing | built |
| ALERT_n filter, command history, CA parity and write CRC replay with scheduler rollback | built |
| Read return checking against the read schedule, discard, re-issue and SLVERR after the retry limit | built |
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
coverage. `make coverage` merges the data of that run, prints the RTL's
line and branch coverage per file and every cover point of the test plan,
and fails below 90 % of lines or branches or on a cover point that no test
hits and the known issues do not list. `make mutants` applies each
deliberate one-line fault of `dv/mutants/mutants.tsv` to a copy of the RTL
and runs its unit test. `make formal` runs the SymbiYosys proofs of
`dv/formal`.

`make sweep` runs the random-traffic firmware sweep (`target_random_sweep`)
and `make soak` the mixed-fault soak over `SOAK_SEEDS`, both outside CI.

`make synth` runs the OpenROAD flow's synthesis on ASAP7 with the RAM
wrappers mapped to the PDK's register file macros and times the netlist at
both corners; `SYNTH_TOP=<unit>` synthesizes one unit. `make pnr` places
and routes units one by one (`PNR_TOP`, by default `scd_err` and
`scd_dfi`, the units under 40,000 cells) and checks routing, DRC, setup
and hold at both corners and a reset of the routed netlist from X in
Icarus. `make model` runs the protocol models. These three are not part of
CI.

## Measured Results

The targets below were measured by `make test` in the default build with
8 Gb x8 DDR4-3200 timings on one rank and the scheduler's reset settings,
unless the row says otherwise.

| Target | Required | Measured | Test |
|---|---|---|---|
| Four ports streaming sequential reads, data bus busy | at least 90 % over 20,000 clocks with refresh running | 93.9 % over a 20,000-clock window in steady state, in which 7 REF were issued and 6 fell due; the same in the minimal build | `target_stream` |
| Random lines, 2:1 read to write, data bus use | at least 55 % | 43.8 % (minimal build 42.8 %), a miss; 45.6 % (minimal build 45.7 %) with the best firmware settings of the sweep, last run on an earlier tree | `target_random`; `target_random_sweep` by `make sweep` |
| Idle page-hit read, first R beat beyond CL | at most 12 clocks | 11.5 clocks, of which the PHY model takes 1.75 | `target_latency` |
| Training accuracy with eye centres planted at random and 10 % of samples flipped | 98 % of bit lanes within 2 taps, VREFDQ within one step | 100 % of 594 delays within 2 taps and 54 of 54 devices within one VREFDQ step, in both builds | `train_accuracy` |
| Utilization loss under CA parity and CRC errors at one per 2,000 commands | at most 10 %, zero mismatches | one rank: 8.5 % (46.3 % clean, 42.4 % with 6 faults); two ranks: 2.3 % (45.3 % clean, 44.3 % with 7 faults); zero mismatches in both | `alert_accept_1rank`, `alert_accept_2rank` |

The random-traffic figure is bounded by tFAW: every random line needs its
own activate, and four activates per tFAW allow at most 16/34 = 47.1 % of
the bus on one rank. `doc/performance.rst` breaks the idle bus time down by
cause and lists what the design would have to change.

`make test` builds 15 unit testbenches and makes 115 runs of 76 top-level
tests over both builds. Every unit test and 111 of the top-level runs pass;
the known issues list the four that fail: `cover_drift_urgent` (drift starts
no measurement at a tREFI of 2,400 CK), `maint_train_pda` (a write enable
missing at the DFI after a training restart in its PDA writes) and
`qos_weights` in both builds (the weight-1 port gets about 20 % of the lines
where its weight gives 6.7 %). The urgent port of `qos_urgent` waits at most
551 clocks for a read while three ports saturate, within the 766 clocks that
the test derives from the specification, and `soak_short` runs two ranks
with every feature on through 24 injected faults of eight kinds with no
mismatch. `make coverage` then reports 94.1 % of the RTL's line points and
98.2 % of its branch points, and all 69 cover points of the test plan hit
(measured on the tree before the scheduler was split into more files).
`make mutants` kills 73 of the 83 deliberate test bugs of the mutant table,
and the Yosys equivalence passes prove the other 10 equivalent; none is
waived.

`make formal` runs ten proof tasks, each bounded at the depth given, at
two banks per group and four read and four write entries:

| Property | Design | Depth | Tasks |
|---|---|---|---|
| No command on the DFI bus breaks a programmed timing, rank gaps and CKE timings included | `scd_bank` with `scd_dfi`, two ranks, two fixed timing profiles | 9 clocks | `dfi_timing` profile0, profile1 |
| Every entry is issued once between rollbacks and retires once, same-line order holds, forwards come from the youngest older write, under free rollback, freeze, read hold and rank hold | `scd_sched`, one rank | 14 clocks, ECC off and on | `sched_order` order, order_ecc |
| Every entry issues within its age bound, with holds and rollbacks | `scd_sched`, one rank | 38 clocks | `sched_order` age |
| R and B in request order per ID, with reads and writes of one ID in flight together | `scd_axi_port` | 8 clocks | `axi_order` port |
| After an alert, every write of the window lands once and in order and no stale read is delivered, against an abstract device with one tracked line | `scd_sched` with `scd_err_alert`, `scd_err_hist`, `scd_err_seq` | 21 clocks, up to three requests | `alert_replay` replay |

Each task has a cover task that shows the depth reaches its cases. The
longer `full_*` tasks (free timing values, larger depths, all lines of the
replay proof) run by `make formal-full`, which has not yet completed a run.
`make formal-bugs` applies each deliberate test bug of
`dv/formal/bugs.tsv` to a copy of the RTL and expects its proof to fail;
`doc/verification.rst`, section 6, gives which of them have been run and
where they fail. The rules of every proof are also bound as concurrent SVA
in the unit and top-level simulations.

`make synth` at full size (two ranks, 64 read and 48 write entries) on
ASAP7 at 2,500 ps, before placement, gives 808,805 standard cells and 57
RAM macros with +301 ps of setup slack at the slow corner and +955 ps at
the fast corner, on the tree before the scheduler's last two timing cuts
and the last error unit, drift and apply changes. Flat mapping of the whole
design did not finish ABC in 50 minutes, so the configuration maps each
module above 2,000 gate equivalents on its own (SYNTH_HIERARCHICAL with
SYNTH_MINIMUM_KEEP_SIZE). High-fanout nets are buffered before timing, as
the flow does after placement. Every port has 30 % of the period as input
and output delay.

`make synth SYNTH_TOP=<unit>` gives the following for each unit alone,
with the same constraints.

| Unit | Cells | Worst setup slack, slow corner | Worst setup slack, fast corner |
|---|---|---|---|
| scd_sched | 237,664 | +125 ps | +901 ps |
| scd_bank | 48,654 | +7 ps | +535 ps |
| scd_datapath | 108,314 and 10 register file macros | +416 ps | +844 ps |
| scd_axi_port | 61,593 and 8 register file macros | +190 ps | +1,023 ps |
| scd_err | 41,192 | +551 ps | +787 ps |
| scd_train | 44,878 | +502 ps | +763 ps |
| scd_dfi | 23,480 and 15 register file macros | +901 ps | +1,346 ps |

No unit has passed `make pnr` yet: the layout of `scd_err` had no setup or
hold violation after global routing, but its detailed routing has not
finished on this machine, and `scd_dfi` has not been placed. The reset
check from X passes on the synthesized netlists of both.

## Known Issues

`dv/known_issues.txt` lists every feature not yet built, every failing
test, every missed target and every check not yet in place, one line each
with its reason.
