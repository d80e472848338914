# Kerry-ACL

Kerry-ACL is an algorithmic five-tuple packet classifier written in SystemVerilog. It holds up to 4,096 IPv4 rules or 2,048 IPv6 rules, in any mix across eight run-time tables, and returns for each key the highest-priority matching rule with its 16-bit action. It uses no TCAM. An all-length Bloom filter holds every distinct source prefix, and each positive filter probe leads through a root table to a rule-priority trie built on destination prefixes, whose every node holds a complete rule.

```
              +----------+   +----------+   +-----------+   +----------+   +----------+
 key bus ---->| kac_keyq |-->| kac_hash |-->| kac_bloom |-->| kac_root |-->| kac_walk |<--+
              | contexts |   | 4 CRC-32 |   | 8 filter  |   | root     |   | 2 node   |   |
              | key store|   | length   |   | banks,    |   | table,   |   | banks,   |   v
              +----------+   | walker   |   | window    |   | visited  |   | trie     | +-----------+
                             +----------+   +-----------+   | set      |   | queues   | | kac_match |
                                                            +----------+   +----------+ | compare   |
 result bus <---------------------------------------- kac_rob <--------------------------| best match|
                                                      32 result slots                    +-----------+
 AXI4-Lite ----> kac_reg: table settings, staged commits to every RAM, epochs, counters
```

## Features

- Key bus (table ID, 8-bit tag, 296-bit key) and result bus (tag, hit, 12-bit rule ID, action, overrun and parity flags) with valid/ready handshakes. Results leave in key order.
- Eight tables, each IPv4 or IPv6, with its own length vector, wildcard trie, default action and node-read bound.
- Sixteen lookups in flight and 32 result slots, one clock (320 MHz target on ASAP7) and one active-low asynchronous reset.
- Hash: zlib's CRC-32 over the table ID, the masked source address and the length, four probes per cycle, k1 and k2 from the low and high 12 bits.
- Hitless update: nodes, root entries and filter words are staged and committed one word at a time through a 32-bit AXI4-Lite port, published with one write, and reclaimed after a drain epoch shows that every earlier lookup has returned.
- Parity on every node word and root entry, with a flagged default result on an error. Counters of lookups, hits, bound overruns and parity errors.
- Version 1.0, which the `VERSION` register reads as 0x00010000.

The ports, registers, table layouts, search order and update rules are specified in [doc/interface.rst](doc/interface.rst). The units are described in [doc/microarchitecture.rst](doc/microarchitecture.rst), the tests in [doc/verification_plan.rst](doc/verification_plan.rst) and the design review in [doc/design_review.rst](doc/design_review.rst). Software sees the block through the C header [sw/kac_regs.h](sw/kac_regs.h).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, file list `rtl/kac.f`, package `kac_pkg`, top level `kac_top` |
| `dv/tb/` | Top-level testbench, reference model, tests and the cover points seen at the ports |
| `dv/unit/` | Unit testbenches of kac_hash, kac_bloom, kac_rob and kac_walk with kac_match |
| `dv/scripts/` | Table builder, rule-set generator, search model, CRC vectors |
| `dv/tests/cases/` | Test inputs written by the project: the reference document's example rule set and the CRC vectors with their generator's name |
| `dv/formal/` | SymbiYosys proofs of kac_rob and kac_walk |
| `dv/mutants/` | Mutant table and scripts |
| `dv/coverage/` | Coverage exclusions and the report that checks the test plan's cover points |
| `dv/gate/` | Reset check of the synthesized netlist from unknown state, and cell models for the netlist in Verilator |
| `syn/` | Flow configuration, SDC, lint waivers, macro models, layout report |
| `sw/` | C register header |
| `doc/` | Specification, microarchitecture, verification plan, design review |

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with Yices, Icarus Verilog, Python 3 and the OpenROAD flow scripts with the ASAP7 platform. The test command is

```
make ci
```

which runs `make lint`, `make test`, `make elab`, `make coverage`, `make formal` and `make mutants` in turn, and took 18 minutes in `.ci/run` on eight cores while layouts ran beside it. `.ci/run` installs the Debian packages that the flow needs, checks the tools and calls `make ci`. Other targets:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation build and the macro build, and the testbenches. Waivers and their reasons are in `syn/lint_waivers.vlt` |
| `make test` | Generates the test cases, builds and runs every unit testbench and every top-level test with assertions on and random initial state, and prints the performance figures. A performance test fails when it misses its target |
| `make elab` | Yosys reads the whole design and fails on an unintended latch, a combinational loop, or an undriven or multiply driven net |
| `make coverage` | Line and branch coverage per unit, and every cover point of the test plan, counted per group |
| `make formal` | SymbiYosys proofs of kac_rob and kac_walk, each with a cover task |
| `make mutants` | Runs the mutant table of `dv/mutants/mutants.tsv` |
| `make synth` | Full-size synthesis on ASAP7 with cell counts per unit and slow-corner timing |
| `make pnr` | Layout of each unit with node memory reduced to 512 words, and the sign-off table. Not part of CI |
| `make gate-test` | `example13` on the netlist of `make synth` with the ASAP7 cell models and the project's macro models. Not part of CI |
| `make gate-reset` | The same netlist started from unknown state in Icarus, checking that every control output is known after reset. Not part of CI |
| `make run-<test>` | Runs one test |

`make test` ends with a line `N passed, M failed`. Tests listed in `dv/known_issues.txt` still run and count, but do not fail the target.

## Measured results

Each figure below was measured by the make target named beside it, on the full-size design (2,096 node words per bank) unless it says otherwise. Targets are those of the requirements.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| IPv4 throughput, 4,096-rule ACL-style set (12 enabled source lengths), 20,000 lookups, half matching, no back-pressure | at most 8.6 cycles per lookup | 6.03 | `make test` (`acl4k`) |
| The same set size with 16 and 24 enabled source lengths | at most 8.6 | 6.17, 7.86 | `make test` (`acl4k_len16`, `acl4k_len24`) |
| The same set size with 25, 26, 27, 28 and 32 enabled source lengths | at most 8.6 | **8.62, 8.63, 8.98, 9.19, 10.64** | `make test` (`acl4k_len25` to `acl4k_len28`, `acl4k_len32`) |
| IPv6 throughput, 2,048 rules, 20,000 lookups | at most 17.2 cycles per lookup | 5.79 | `make test` (`ipv6_2k`) |
| Idle latency over every qualifying key of the generated sets (at most four positive lengths and eight node reads), each key alone | at most 48 cycles | worst 43, mean 25.8 (10,203 IPv4 keys); worst 41, mean 27.5 (17,059 IPv6 keys) | `make test` (`latency_acl4k`, `latency_ipv6_2k`) |
| Idle latency, IPv4 with all 32 lengths enabled and the only positive in the last probe group | at most 48 cycles | 29 | `make test` (`latency_ipv4_32`) |
| Idle latency, IPv6 with 128 lengths enabled and the only positive at length 3 | at most 48 cycles | **59** | `make test` (`latency_ipv6_128`) |
| Standard cells outside macros, full size | fewer than 50,000 | 48,678 | `make synth` |
| Setup slack at the slow corner (WC), 320 MHz, synthesized netlist with ideal clocks | not negative | +212 ps worst | `make synth` |
| Layout of each unit at 320 MHz, node memory reduced to 512 words: routing, DRC, setup and hold at WC and BC | every net routed, no DRC violation, no negative slack | 8 of 8 units clean | `make pnr` |
| Gate-level run of `example13` on the synthesized netlist, and control outputs known after reset from unknown state | pass | both pass on the full-size netlist | `make gate-test`, `make gate-reset` |
| SRAM bits per IPv4 rule at 4,096 rules (filter, root table and nodes, words times width) | at most 260 | 259.25 | array sizes of `rtl/kac_pkg.sv` |
| Tests | all pass, and every figure meets its target | 42 passed, 6 failed, the 6 being the missed targets listed as known issues (4 unit testbenches, 44 top-level tests) | `make test` |
| Line and branch coverage per unit | at least 90% | 97.1% to 100% lines, 99.2% to 100% branches | `make coverage` |
| Cover points of the test plan | every point hit | 50 of 50 in five groups | `make coverage` |
| Proofs | proved | kac_rob and kac_walk proved by k-induction at reduced sizes (kac_rob 8 result slots, kac_walk 4 pool entries, 4 node words per bank and 3 contexts), and all 15 cover statements reached | `make formal` |
| Mutants | every mutant killed, at most two waived | 29 killed, 2 waived as equivalent | `make mutants` |

Cells per unit from `make synth` on the final RTL: kac_walk 15,532, kac_hash 10,023, kac_match 7,609, kac_bloom 5,470, kac_reg 5,090, kac_root 2,662, kac_keyq 1,345, kac_rob 946. The macros are 14 fakeram7_2048x39, 2 fakeram7_64x256, 8 fakeram_32x46 and 19 fakeregfile_32x46. The key store, the trie-queue pool and the result slots use the register files. `make gate-test` and `make gate-reset` need the netlist of `make synth` (about 3 minutes) and then take about 4 minutes.

Verilator counts coverage per statement block, so its line figures are coarser than a count of source lines. Two statement blocks of kac_reg and one branch of kac_walk are not covered.

## Layout

`make pnr` lays out each of the eight units as its own design, from the one flow configuration `syn/config.mk` and the one SDC `syn/constraint.sdc`, because the block is past 40,000 cells, where the requirements allow a layout unit by unit, and one layout of that size would take about two hours and most of the 24 GB of a machine here. The node memory is reduced to 512 words (256 per bank), and every port has its own minimum and maximum delay against the clock. `syn/pnr_report.py` reads each unit's flow reports into the table below and fails on a missing figure, negative slack, a DRC violation or an unrouted net. Timing repair may insert as many buffers as a unit has cells (`syn/repair.tcl`), because a unit laid out alone sees its inputs arrive with no clock tree ahead of them and needs hold buffers on every bit that enters a register-file macro.

| Unit | Cells | Area (um2, with macros) | Macros | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted |
|---|---|---|---|---|---|---|---|---|---|
| kac_reg | 9,277 | 1,408.7 | 0 | 1457.8 / 0 | 5.1 / 0 | 1682.1 / 0 | 6.7 / 0 | 0 | 0 |
| kac_keyq | 7,525 | 1,980.9 | 13 | 972.7 / 0 | 5.3 / 0 | 1424.2 / 0 | 8.5 / 0 | 0 | 0 |
| kac_hash | 10,965 | 1,374.3 | 0 | 451.1 / 0 | 11.3 / 0 | 1598.4 / 0 | 14.2 / 0 | 0 | 0 |
| kac_bloom | 7,437 | 1,473.9 | 8 | 1375.6 / 0 | 20.7 / 0 | 1650.0 / 0 | 17.9 / 0 | 0 | 0 |
| kac_root | 5,443 | 7,483.8 | 2 | 1731.8 / 0 | 120.3 / 0 | 2116.8 / 0 | 47.2 / 0 | 0 | 0 |
| kac_walk | 27,697 | 9,158.1 | 6 | 9.4 / 0 | 21.9 / 0 | 1024.9 / 0 | 7.7 / 0 | 0 | 0 |
| kac_match | 9,471 | 1,172.6 | 0 | 1491.1 / 0 | 11.7 / 0 | 2037.0 / 0 | 14.1 / 0 | 0 | 0 |
| kac_rob | 1,727 | 402.6 | 2 | 1565.9 / 0 | 11.1 / 0 | 1735.5 / 0 | 0.01 / 0 | 0 | 0 |

Slack is worst / total in ps. Cells exclude fillers and tap cells. The units were laid out with the flow command, corner step and report script that `make pnr` runs, started by hand one unit at a time so that they could share the machine with other work, and `make pnr` itself has not yet been run from start to end. The cell counts are well above those of `make synth` because timing repair adds hold buffers at the unit inputs (kac_keyq goes from 1,345 to 7,525 cells).

kac_walk took four layouts. At 40% core utilization global routing was still iterating after 85 minutes and was stopped. At 30% it ended with 5,756 overflowing edges, in a 20 um strip along the left edge of the core where the pin placer had put 1,058 of the unit's 2,600 ports beside a node RAM and two register files. With the pins at least four tracks apart the ports spread over the four sides and the overflow fell to 268 edges. The fourth layout added a 10 um macro halo and routed clean. Those settings are the kac_walk floorplan in `syn/config.mk`. The layouts were run on the RTL at the start of this release. `make synth` on the final RTL gives the same cell count for every unit, because the later changes are assertions, cover points and simulation models.

## Known issues

Each line is a missed target, a check not yet run, or a weakness that is known. The failing tests are listed in `dv/known_issues.txt`.

- IPv4 throughput misses 8.6 cycles per lookup from 25 enabled source lengths on: 8.62 at 25, 8.63 at 26, 8.98 at 27, 9.19 at 28 and 10.64 at 32 (`make test`, `acl4k_len25` to `acl4k_len28`, `acl4k_len32`). The largest count that meets it is 24 lengths, at 7.86 (`acl4k_len24`). The filter window retires about 3.0 probes per cycle on these sets and every lookup probes every enabled length. The window was restructured twice for this figure.
- IPv6 latency with 128 lengths enabled and the only positive at a short length is 59 cycles against 48 (`make test`, `latency_ipv6_128`). Four CRC units need one cycle for every four lengths ahead of that probe, as the design review found. On the generated IPv6 set the worst qualifying key takes 41 cycles.
- The SRAM bits per rule meet the target by array size, but the ASAP7 fakeram macros come in fixed shapes, so the macros that `make synth` places hold 283.9 bits per rule.
- kac_walk meets setup at the slow corner by 9.4 ps after layout, the smallest margin of the eight units.
- `make pnr` has not been run from start to end as one target. Its flow command, corner step and report were run by hand unit by unit for the layout table.
- The layout is run unit by unit at reduced node memory, not on the whole block. The paths between units are timed only against the port delays of the SDC, and the hold buffers at unit inputs are sized for a port with no clock tree ahead of it.
- The proofs run at reduced sizes. At 32 result slots the kac_rob induction did not finish in 25 minutes, and kac_walk at 8 pool entries and 4 contexts did not finish in 25 minutes. Neither proof covers liveness, which is shown by the cover traces and by simulation.
- Some formal cover statements of kac_rob (the watched lookup leaving after each refill collision) have no twin in simulation. The unit testbench `tb_kac_rob` forces the same timings and counts them.
- The filter words carry no parity, as specified. A flipped filter bit makes the lookups that use it miss their rules without an error flag, and no test injects one.
- A test that fails stops before it writes coverage, so the failing performance tests add nothing to `make coverage`.
