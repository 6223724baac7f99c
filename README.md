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
| `syn/` | elaboration checks, synthesis configuration and constraints |
| `sw/` | C register header |

## Build and Test

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys,
and rumur for the protocol models. The test command is:

```
make lint elab test mutants formal
```

`make lint` runs Verilator `-Wall` and slang on both builds. `make elab`
reads each build into Yosys and fails on a latch, combinational loop,
undriven or multiply driven net. `make test` runs every unit test and every
top-level test of both builds and prints `N passed, N failed`. `make
mutants` applies each deliberate one-line fault of `dv/mutants/mutants.tsv`
to a copy of the RTL and runs its unit test. `make formal` runs the
SymbiYosys proofs of `dv/formal`. `make coverage` rebuilds every unit
testbench and the default top-level build with Verilator line coverage and
reports the RTL's covered line and branch points. `make model` runs the
protocol models. `make synth` runs the OpenROAD flow's synthesis on ASAP7
with the RAM wrappers mapped to the PDK's register file macros, and times
the netlist at both corners. The last three are not part of CI.

## Measured Results

The targets below were measured by `make test` in the default build with
8 Gb x8 DDR4-3200 timings on one rank, unless the row says otherwise.

| Target | Required | Measured | Test |
|---|---|---|---|
| Four ports streaming sequential reads, data bus busy | at least 90 % over 20,000 clocks with refresh running | 93.9 % over a 20,000-clock window in steady state, in which 7 REF were issued and 6 fell due; the same in the minimal build | `target_stream` |
| Random lines, 2:1 read to write, data bus use | at least 55 % | 41.1 % (minimal build 41.5 %), a miss; 45.4 % (minimal build 45.6 %) with the best drain watermarks of the sweep | `target_random`, `target_random_sweep` |
| Idle page-hit read, first R beat beyond CL | at most 12 clocks | 10.5 clocks, of which the PHY model takes 1.75 | `target_latency` |
| Training accuracy with eye centres planted at random and 10 % of samples flipped | 98 % of bit lanes within 2 taps, VREFDQ within one step | 100 % of 594 delays within 2 taps and 54 of 54 devices within one VREFDQ step, in both builds | `train_accuracy` |
| Utilization loss under CA parity and CRC errors at one per 2,000 commands | at most 10 %, zero mismatches | one rank: 3.6 % (43.6 % clean, 42.0 % with 8 faults); two ranks: none (38.7 % clean, 39.3 % with 10 faults); zero mismatches in both | `alert_accept_1rank`, `alert_accept_2rank` |

The random-traffic figure is bounded by tFAW: every random line needs its
own activate, and four activates per tFAW allow at most 16/34 = 47.1 % of
the bus on one rank. `doc/performance.rst` breaks the idle bus time down by
cause and lists what the design would have to change.

`make test` builds 15 unit testbenches and runs 78 top-level tests over
both builds. Every unit test and every top-level test passes. `make
mutants` kills 41 of the 45 deliberate test bugs of the mutant table, and
the Yosys equivalence passes prove the other 4 equivalent.

`make formal` proves at depth 10 (40 CK) that the bank unit, at one rank
and two banks per group, places no command that breaks a timing rule of the
interface specification, for two fixed timing profiles. The same rules are
bound to every bank unit in simulation. The other three properties of the
statement of work have no proof yet. `make coverage` measured 92.9 % of the
RTL's line points and 93.3 % of its branch points over every unit test and
the default-build top-level tests, on the tree before the last scheduler,
error unit and AXI port changes.

`make synth SYNTH_TOP=<unit>` synthesizes one unit alone at full size on
ASAP7 at 2,500 ps, before placement. Flat mapping of the whole design did
not finish ABC in 50 minutes, so the configuration maps each module above
2,000 gate equivalents on its own (SYNTH_HIERARCHICAL with
SYNTH_MINIMUM_KEEP_SIZE). High-fanout nets are buffered before timing, as
the flow does after placement. Every port has 30 % of the period as input
and output delay, so a path from an input port through to a register sees
1,750 ps, and a path from an input port to an output port sees 1,000 ps.

| Unit | Cells | Worst setup slack, slow corner | Worst setup slack, fast corner |
|---|---|---|---|
| scd_sched | 247,473 | +4 ps | +883 ps |
| scd_bank | 48,654 | +7 ps | +535 ps |
| scd_err | 23,867 | +446 ps | +739 ps |
| scd_train | 45,275 | +496 ps | +763 ps |
| scd_dfi | 23,480 and 15 register file macros | +901 ps | +1,346 ps |
| scd_datapath | 107,038 and 10 register file macros | -658 ps, 4,401 endpoints from the read word inputs through the read tag tracking | +590 ps |
| scd_axi_port | 42,565 and 8 register file macros | +366 ps | +714 ps |
| scd_arb_map | 13,866 | +316 ps | +675 ps |

The first six rows were measured on the tree before the last scheduler,
error unit and AXI port changes; the last two before the error recovery
work and without the buffering step.

`make synth` of the whole design at full size (two ranks, 64 read and 48
write entries) finished on the tree before the last error unit, AXI port
and rollback changes: 780,793 standard cells and 57 RAM macros. The worst
setup slack is -755 ps at the slow corner, with 8,402 failing endpoints,
all of them starting in `scd_datapath`: the read return bypass from the
read data register through the AXI ports' R channel to the output ports and
the ROB, and the read tag head pointer into the merge push data. The fast
corner has +591 ps. These read path stages are not yet pipelined for
2.5 ns, as the known issues list.

## Known Issues

`dv/known_issues.txt` lists every feature not yet built, every failing
test, every missed target and every check not yet in place, one line each
with its reason.
