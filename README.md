# Kerry-ACL

Kerry-ACL holds three blocks for one 25 Gb/s port, written in SystemVerilog: the packet classifier `kac_top`, first released as 1.0, its companion, the IPv6 longest-prefix-match engine `kac_lpm_top` (see [LPM engine](#lpm-engine)), released with it as 1.1, and the exact-match flow table `kac_flow_top` (see [Flow table](#flow-table)), added in release 1.2. This is release 1.2. The classifier differs from 1.0 in its `VERSION` register, the AXI4-Lite slave that it shares with the other two blocks, and its walk unit, which issues a dependent node read in the cycle of the verdict on the previous one, two cycles a read instead of three. The LPM engine is unchanged from 1.1 apart from its `VERSION` register and the select of its node memory's address, which a reset no longer moves during a commit's write.

The classifier is an algorithmic five-tuple packet classifier. It holds up to 4,096 IPv4 rules or 2,048 IPv6 rules, in any mix across eight run-time tables, and returns for each key the highest-priority matching rule with its 16-bit action. It uses no TCAM. An all-length Bloom filter holds every distinct source prefix, and each positive filter probe leads through a root table to a rule-priority trie built on destination prefixes, whose every node holds a complete rule.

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
- Release 1.2, which the `VERSION` register reads as 0x00010002 (1.0 read 0x00010000 and 1.1 read 0x00010001).

The ports, registers, table layouts, search order and update rules are specified in [Kerry-ACL interface specification](doc/interface.rst). The units are described in [Kerry-ACL microarchitecture](doc/microarchitecture.rst), the tests in [Kerry-ACL verification plan](doc/verification_plan.rst) and the design review in [Design review](doc/design_review.rst). Software sees the block through the C header [sw/kac_regs.h](sw/kac_regs.h).

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL. Classifier: file list `rtl/kac.f`, package `kac_pkg`, top level `kac_top`. LPM engine: `rtl/kac_lpm.f`, `kac_lpm_pkg`, `kac_lpm_top`. Flow table: `rtl/kac_flow.f`, `kac_flow_pkg`, `kac_flow_top`. Shared: the RAM, register-file and clock-gate wrappers, the AXI4-Lite slave `kac_axil_slave` and the assertion macros |
| `dv/tb/` | Top-level testbenches of the three blocks (`kac_tb`, `kac_lpm_tb`, `kac_flow_tb`), their reference models, tests and the cover points seen at the ports, and the shared AXI4-Lite master `kac_axil_master`, key source and result sink |
| `dv/unit/` | Unit testbenches of kac_hash, kac_bloom, kac_rob, kac_walk with kac_match, kac_lpm_node and kac_flow_upd |
| `dv/scripts/` | Classifier: table builder, rule-set generator, search model, CRC vectors. LPM engine: table builder, prefix generator and case writer (`kac_lpm_*.py`). Flow table: flow set and case generator (`kac_flow_*.py`) |
| `dv/tests/cases/` | Test inputs written by the project: the reference document's example rule set and the CRC vectors with their generator's name |
| `dv/formal/` | SymbiYosys proofs of kac_rob, kac_walk, kac_lpm_ctx, kac_lpm_walk, kac_flow_mem, kac_flow_match and kac_flow_upd, and the flow units' property checkers that every flow simulation binds in |
| `dv/mutants/` | Mutant table, its scripts and the eqy proofs of equivalent mutants |
| `dv/coverage/` | Coverage exclusions and the report that checks the test plan's cover points |
| `dv/gate/` | Reset checks of the synthesized netlists from unknown state, the flow table's netlist wrapper for its testbench, and cell models for the netlist in Verilator |
| `syn/` | Flow configuration, SDC, lint waivers, macro models, layout report |
| `sw/` | C register headers `kac_regs.h`, `kac_lpm_regs.h` and `kac_flow_regs.h` |
| `doc/` | Specification, microarchitecture and verification plan of each block, and the design review |

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with Yices and Bitwuzla, eqy, Icarus Verilog, Python 3 and the OpenROAD flow scripts with the ASAP7 platform. The test command is

```
make ci
```

which runs `make lint`, `make test`, `make elab`, `make coverage`, `make formal` and `make mutants` in turn. `.ci/run` on this tree, in a fresh clone with an empty `HOME` and limited to two cores with `taskset`, passed in 4,570 s, 76 minutes (lint 24 s, test 1,769 s, elab 5 s, coverage 1,295 s, formal 376 s, mutants 1,097 s). The flow table's testbench builds now take about 120 CPU seconds and 0.5 GB each, because each test is its own task and Verilator keeps functions apart (`-fno-inline-funcs-eager`). The largest remaining costs are `make test` and `make coverage`, which run the same tests twice, and the mutant rows. `.ci/run` installs the Debian packages that the flow needs, checks the tools and calls `make ci`. Other targets:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation build and the macro build of each block, and the testbenches. Waivers and their reasons are in `syn/lint_waivers.vlt`, and those of the flow table's build alone in `syn/lint_flow_waivers.vlt` |
| `make test` | Generates the test cases of the three blocks, builds and runs every unit testbench and every top-level test with assertions on and random initial state, and prints the performance figures. Four classifier tests (`macro_example13`, `macro_many_tries`, `macro_ipv6_random`, `macro_full_update`) run on a second build in which the RAM and register-file wrappers tile the ASAP7 macros, on the models in `syn/models`. A performance test fails when it misses its target |
| `make elab` | Yosys reads each block whole, in its simulation and macro builds, and fails on an unintended latch, a combinational loop, or an undriven or multiply driven net |
| `make coverage` | Line and branch coverage per unit, and every cover point of the verification plans of the three blocks, counted per group |
| `make formal` | SymbiYosys proofs of kac_rob, kac_walk, kac_lpm_ctx, kac_lpm_walk, kac_flow_mem, kac_flow_match and kac_flow_upd, each with a cover task |
| `make mutants` | Runs the rows of the mutant table `dv/mutants/mutants.tsv` whose `ci` column is yes, and runs the eqy proof that a surviving row names (`dv/mutants/equiv/`) |
| `make synth` | Full-size synthesis of the three blocks on ASAP7 with cell counts per unit and slow-corner timing. `make synth-flow` runs the flow table's part alone |
| `make pnr` | Layout of each classifier unit with node memory reduced to 512 words, of the LPM engine whole at its full 2,048 node words and of the flow table whole at 64 buckets per way, and the sign-off table. Not part of CI |
| `make gate-test` | `example13` on the netlist of `make synth` with the ASAP7 cell models and the project's macro models. Not part of CI |
| `make gate-reset` | The same netlist started from unknown state in Icarus, checking that every control output is known after reset. Not part of CI |
| `make gate-lpm-test`, `make gate-lpm-reset` | The same two checks on the LPM engine's netlist, with `lpm_depths` as the test. Not part of CI |
| `make gate-flow-test`, `make gate-flow-reset` | The same two checks on the flow table's netlist of `make synth-flow`, with `flow_basic` as the test. `make gate` runs all six. Not part of CI |
| `make test-flow` | The flow table's top-level tests and `tb_kac_flow_upd` alone |
| `make run-<test>` | Runs one test, for example `make run-example13`, `make run-lpm_depths` or `make run-flow_basic` |

`make test` ends with a line `N passed, M failed`. A test listed in `dv/known_issues.txt` still runs and counts. It does not fail the target when it fails on its own missed target, with a figure no worse than the listed one. Any other failure of a listed test fails the target, and so does a listed test that passes, whose line must then be removed. `make test-flow` and `make coverage` apply the same rule.

## Measured results

Each figure below was measured by the make target named beside it, on the full-size design (2,096 node words per bank) unless it says otherwise. Targets are those of the requirements. The synthesis figures are those of the current RTL.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| IPv4 throughput, 4,096-rule ACL-style set (12 enabled source lengths), 20,000 lookups, half matching, no back-pressure | at most 8.6 cycles per lookup | 6.01 | `make test` (`acl4k`) |
| The same set size with 16 and 24 enabled source lengths | at most 8.6 | 6.14, 7.86 | `make test` (`acl4k_len16`, `acl4k_len24`) |
| The same set size with 25, 26, 27, 28 and 32 enabled source lengths | at most 8.6 | **8.62, 8.63, 8.98, 9.19, 10.61** | `make test` (`acl4k_len25` to `acl4k_len28`, `acl4k_len32`) |
| IPv6 throughput, 2,048 rules, 20,000 lookups | at most 17.2 cycles per lookup | 5.79 | `make test` (`ipv6_2k`) |
| Idle latency over every qualifying key of the generated sets (at most four positive lengths and eight node reads), each key alone | at most 48 cycles | worst 36, mean 22.5 (10,203 IPv4 keys); worst 34, mean 23.7 (17,059 IPv6 keys) | `make test` (`latency_acl4k`, `latency_ipv6_2k`) |
| Idle latency, IPv4 with all 32 lengths enabled and the only positive in the last probe group, lookups of one node read | at most 48 cycles | 29 | `make test` (`latency_ipv4_32`) |
| Idle latency, IPv6 with 128 lengths enabled and the only positive at length 3, lookups of one node read | at most 48 cycles | **59** | `make test` (`latency_ipv6_128`) |
| Idle latency, IPv6, one rule at length 1 with lengths 1 to 49 enabled, 2,000 random and 16 searched source addresses, one node read | at most 48 cycles | 48 | `make test` (`latency_ipv6_len49`) |
| Idle latency, the same with lengths 1 to 50 enabled | at most 48 cycles | **49** | `make test` (`latency_ipv6_len50`) |
| Idle latency, IPv6, one rule at length 3 with all 128 lengths enabled, 2,000 random and 16 searched source addresses, one node read | at most 48 cycles | **101** (50 to 70 on the random addresses) | `make test` (`latency_ipv6_len128`) |
| Idle latency, eight node reads in one trie after the only positive, at length 1, IPv4 lengths 1 to 26, 1 to 27 and 1 to 32 enabled, 2,000 random and 16 searched source addresses | at most 48 cycles | 48, **49**, **52** (up to 46 on the random addresses at 32) | `make test` (`latency_deep_ipv4_26`, `latency_deep_ipv4_27`, `latency_deep_ipv4_32`) |
| The same on IPv6 with lengths 1 to 33, 1 to 34 and 1 to 128 | at most 48 cycles | 48, **49**, **117** (64 to 86 on the random addresses at 128) | `make test` (`latency_deep_ipv6_33`, `latency_deep_ipv6_34`, `latency_deep_ipv6_128`) |
| Idle latency, eight node reads over positive lengths 4 to 1 (2, 2, 1 and 1 reads) and the wildcard trie (2 reads), IPv4 lengths 1 to 25, 1 to 26 and 1 to 32 enabled, 2,000 random and 16 searched source addresses | at most 48 cycles | 48, **49**, **53** (up to 50 on the random addresses at 32) | `make test` (`latency_multi_ipv4_25`, `latency_multi_ipv4_26`, `latency_multi_ipv4_32`) |
| The same on IPv6 with lengths 1 to 29, 1 to 30 and 1 to 128 | at most 48 cycles | 48, **49**, **119** (67 to 88 on the random addresses at 128) | `make test` (`latency_multi_ipv6_29`, `latency_multi_ipv6_30`, `latency_multi_ipv6_128`) |
| Standard cells outside macros, full size | fewer than 50,000 | 48,189 | `make synth` |
| Setup slack at the slow corner (WC), 320 MHz, synthesized netlist with ideal clocks | not negative | +120 ps worst | `make synth` |
| Layout of each unit at 320 MHz, node memory reduced to 512 words: routing, DRC, setup and hold at WC and BC | every net routed, no DRC violation, no negative slack | 8 of 8 units clean, all by `make pnr`: kac_hash, kac_match and kac_rob on the 1.1 RTL, which they keep, and kac_walk, kac_reg, kac_bloom, kac_keyq and kac_root on the 1.2 RTL | `make pnr` |
| Gate-level run of `example13` on the synthesized netlist, and control outputs known after reset from unknown state | pass | both pass on the full-size netlist | `make gate-test`, `make gate-reset` |
| SRAM bits per IPv4 rule at 4,096 rules (filter, root table and nodes, words times width) | at most 260 | 259.25 | array sizes of `rtl/kac_pkg.sv` |
| Tests of the three blocks | all pass, and every figure meets its target | 135 passed, 16 failed, the 16 being the classifier's missed targets, all listed as known issues (6 unit testbenches, 63 classifier top-level tests, 4 of them on the macro build, 37 LPM engine and 45 flow table top-level tests) | `make test` |
| Line and branch coverage per unit | at least 90% | 96.8% to 100% lines, 99.2% to 100% branches | `make coverage` |
| Cover points of the test plan | every point hit | 52 of 52 in five groups | `make coverage` |
| Proofs | proved | kac_rob and kac_walk proved by k-induction at reduced sizes (kac_rob 8 result slots, kac_walk 4 pool entries, 4 node words per bank and 3 contexts), and all 15 cover statements reached | `make formal` |
| Mutants | every mutant killed or proved equivalent, at most two waived | 29 killed, 2 proved equivalent by eqy (M21, M30), none waived (rows M01 to M32 without M18, whose line moved into the shared AXI4-Lite slave, and M27, whose line was removed, and M102 on the register-file wrapper's macro build) | `make mutants` |

Cells per unit from `make synth` on the current RTL: kac_walk 15,663, kac_hash 10,050, kac_match 7,599, kac_bloom 5,237, kac_reg 4,730 (with kac_axil_slave), kac_root 2,661, kac_keyq 1,335, kac_rob 913. At release 1.0 the same target gave 48,678 cells and +212 ps. Since then kac_reg takes its host-port handshakes from the shared AXI4-Lite slave and returns the release version, kac_walk bids for a dependent read in the verdict cycle, and the counts of the other units moved by up to 233 cells with no change to their RTL. The worst synthesized path runs from the key queue's free list through the allocation strobe into the trie-queue pool. The macros are 14 fakeram7_2048x39, 2 fakeram7_64x256, 8 fakeram_32x46 and 19 fakeregfile_32x46. The key store, the trie-queue pool and the result slots use the register files. Every RAM and register-file macro must hold its read data while it is disabled and leave them unchanged on a write, as the models in `syn/models` do. `make gate-test` and `make gate-reset` need the netlist of `make synth` (about 3 minutes) and then take about 4 minutes.

Verilator counts coverage per statement block, so its line figures are coarser than a count of source lines. Two statement blocks of kac_reg and one branch of kac_walk are not covered, and in the LPM engine one branch each of kac_lpm_ctx and kac_lpm_walk.

## Layout

`make pnr` lays out each of the eight classifier units as its own design, the LPM engine whole (see [LPM engine](#lpm-engine)) and the flow table whole at 64 buckets per way (see [Flow table](#flow-table)), from the one flow configuration `syn/config.mk` and the one SDC `syn/constraint.sdc`, because the classifier is past 40,000 cells, where the requirements allow a layout unit by unit, and one layout of that size would take about two hours and most of a 24 GB machine. The node memory is reduced to 512 words (256 per bank), and every port has its own minimum and maximum delay against the clock. `syn/pnr_report.py` reads each unit's flow reports into the table below and fails on a missing figure, negative slack, a DRC violation or an unrouted net. Timing repair may insert as many buffers as a unit has cells (`syn/repair.tcl`), because a unit laid out alone sees its inputs arrive with no clock tree ahead of them and needs hold buffers on every bit that enters a register-file macro.

| Unit | Cells | Area (um2, with macros) | Macros | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted | Run, RTL |
|---|---|---|---|---|---|---|---|---|---|---|
| kac_reg | 9,508 | 1,428.1 | 0 | 1466.0 / 0 | 5.4 / 0 | 1737.8 / 0 | 11.3 / 0 | 0 | 0 | `make pnr`, 1.2 |
| kac_keyq | 7,525 | 1,980.9 | 13 | 972.7 / 0 | 5.3 / 0 | 1424.2 / 0 | 8.5 / 0 | 0 | 0 | `make pnr`, 1.2 |
| kac_hash | 10,965 | 1,374.3 | 0 | 451.1 / 0 | 11.3 / 0 | 1598.4 / 0 | 14.2 / 0 | 0 | 0 | `make pnr`, 1.1 |
| kac_bloom | 7,437 | 1,473.9 | 8 | 1375.6 / 0 | 20.7 / 0 | 1650.0 / 0 | 17.9 / 0 | 0 | 0 | `make pnr`, 1.2 |
| kac_root | 5,443 | 7,483.8 | 2 | 1731.8 / 0 | 120.3 / 0 | 2116.8 / 0 | 47.2 / 0 | 0 | 0 | `make pnr`, 1.2 |
| kac_walk | 26,968 | 9,129.3 | 6 | 3.2 / 0 | 32.9 / 0 | 1025.5 / 0 | 12.6 / 0 | 0 | 0 | `make pnr`, 1.2 |
| kac_match | 9,471 | 1,172.6 | 0 | 1491.1 / 0 | 11.7 / 0 | 2037.0 / 0 | 14.1 / 0 | 0 | 0 | `make pnr`, 1.1 |
| kac_rob | 1,727 | 402.6 | 2 | 1565.9 / 0 | 11.1 / 0 | 1735.5 / 0 | 0.01 / 0 | 0 | 0 | `make pnr` (second run), 1.1 |

Slack is worst / total in ps. Cells exclude fillers and tap cells. The cell counts are well above those of `make synth` because timing repair adds hold buffers at the unit inputs (kac_keyq goes from 1,335 cells in `make synth` to 7,525).

Every row comes from `make pnr`, in runs limited to some of its units with `PNR_UNITS`. On the release 1.1 RTL a run of the whole list, two units at a time with four cores each, laid out kac_hash and kac_match, and a second run laid out kac_rob. On the current RTL `make pnr PNR_UNITS=kac_walk PNR_JOBS=1 NUM_CORES=5` laid out kac_walk alone in 71 minutes, with no other layout on the machine. On the release 1.2 RTL `make pnr PNR_UNITS="kac_reg kac_bloom kac_keyq kac_root" PNR_JOBS=2 NUM_CORES=4` laid out the other four, two at a time with two cores each beside the flow table's layouts: kac_keyq in 39 minutes, kac_root in 40, kac_bloom in 74 and kac_reg in 2 hours 49 minutes, 2 hours 40 of them in detailed routing. kac_bloom, kac_keyq and kac_root have the RTL of release 1.0 and gave exactly the figures of their 1.0 layouts. kac_reg now holds the shared AXI4-Lite slave and the release 1.2 version.

kac_walk took four layouts at release 1.0. At 40% core utilization global routing was still iterating after 85 minutes and was stopped. At 30% it ended with 5,756 overflowing edges, in a 20 um strip along the left edge of the core where the pin placer had put 1,058 of the unit's 2,600 ports beside a node RAM and two register files. With the pins at least four tracks apart the ports spread over the four sides and the overflow fell to 268 edges. The fourth layout added a 10 um macro halo and routed clean. Those settings are the kac_walk floorplan in `syn/config.mk`.

## LPM engine

The LPM engine returns, for a 128-bit IPv6 destination address and a table ID, the 16-bit next hop of the longest stored prefix that covers the address. It holds eight run-time tables, one per VRF, in one node memory of 2,048 words of 1,044 bits. The prefixes of a table cut the address space into intervals, and each table is a B+tree of the interval boundaries with a fan-out of eight and up to seven levels, so a lookup reads exactly one node per level whatever the prefix lengths. Eight lookups are in flight, one per context, and results leave in key order from the context ring.

```
 key bus ----> kac_lpm_ctx ---start---> kac_lpm_walk <---read/step---> kac_lpm_node
               8 contexts               node memory                    parity, 7 x 128-bit
               key store                commit-first arbiter           compares, branch,
               ring order               pointer and level              format, select
 result bus <- kac_lpm_ctx <---done-------'
 AXI4-Lite ---> kac_lpm_reg (kac_axil_slave): root registers, staged node word, commit, epochs, counters
```

Features:

- Key bus (table ID, 8-bit tag, 128-bit address) and result bus (tag, hit, next hop, parity and format flags) with valid/ready handshakes. Results leave in key order, and lookups finish their node reads while the result bus is stalled.
- A 32-bit root register per table (depth 0 to 7, root pointer, default next hop) that publishes a table in one write. A depth-0 table returns its default next hop without a read.
- One node read per cycle with a three-cycle dependent read loop, so a lookup at depth D costs D cycles of the node memory.
- Hitless update: node words are staged in 33 registers and committed one at a time, published with a root write or with a commit that rewrites one live node, and reclaimed once the drain epoch shows that every lookup that could read them has finished its reads. The drain epoch is not held back by results waiting on the result bus.
- Parity over eight fixed slices of every node word, and format checks of the node kind against the level and, in builds with a smaller node memory, of the child pointer range. Either error returns the default next hop with its flag. Counters of lookups, hits, parity errors and format errors.
- First released in 1.1. Its `VERSION` register reads 0x00010002 in release 1.2, in the same format as the classifier's.

The ports, registers, node word, search rule and update rules are specified in [Kerry-ACL LPM engine interface specification](doc/lpm_interface.rst). The units are described in [Kerry-ACL LPM engine microarchitecture](doc/lpm_microarchitecture.rst) and the tests in [Kerry-ACL LPM engine verification plan](doc/lpm_verification_plan.rst). The findings of the plan's review are rows L1 to L5 of [Design review](doc/design_review.rst). Software sees the engine through [sw/kac_lpm_regs.h](sw/kac_lpm_regs.h).

The LPM engine's tests are written from its specification. A Python table builder (`dv/scripts/kac_lpm_tables.py`) turns prefix lists from a generator with fixed seeds into node words, bulk-loaded trees with full leaves and copy-on-write update sequences, with leaf splits and the sibling repack that keeps 4,096 prefixes within 2,048 words. It checks every case with its own walk of the encoded words against a longest-prefix search before the testbench sees it. The testbench loads each case through the host port and checks every result against an SV reference model that searches the table's prefix list linearly, accepting the old or the new table for lookups that overlap a publish.

### Measured results

Each figure was measured by the make target named beside it on the full-size engine (2,048 node words) unless it says otherwise. The targets are the engine's own and are given beside each figure.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Throughput, 20,000 lookups on a generated set of 4,096 prefixes in one table at its own depth (5), half the keys inside a prefix, no back-pressure | at most 8.6 cycles per lookup | 5.00 | `make test` (`lpm_throughput`) |
| Throughput, the same with a table built at depth 7 | at most 8.6 cycles per lookup | 7.00 | `make test` (`lpm_throughput_d7`) |
| Latency on an idle engine at depth 7, key acceptance to result valid, 20,000 keys one at a time | at most 32 cycles | 22 | `make test` (`lpm_latency_d7`) |
| SRAM bits per prefix at 4,096 prefixes (2,048 words of 1,044 bits) | at most 544 | 522 by array size, 526.5 in the 27 fakeram7_2048x39 macros | array size of `rtl/kac_lpm_pkg.sv`, macros of `make synth` |
| Node words used by 4,096 prefixes | at most 2,048 | 1,164 in one table (depth 5), 1,188 over eight tables (depth 4 each) | `make lpm-cases` (run by `make test`; cases `full_one`, `full_eight`) |
| Words and depth through 1,500 random updates with 151 repacks at 4,080 to 4,096 prefixes under traffic | at most 2,048 words, depth at most 7 | 1,888 to 1,891 words after every update, 1,900 at the peak, depth 5 | `make lpm-cases` (case `update_long`) and `make test` (`lpm_update_long`) |
| Standard cells outside macros, full size | fewer than 20,000 | 16,354 | `make synth` |
| Setup slack at the slow corner (WC), 320 MHz, synthesized netlist with ideal clocks | not negative | +1,091 ps worst | `make synth` |
| Tests | all pass, and every figure meets its target | 37 of 37 top-level tests and `tb_kac_lpm_node` pass | `make test` |
| Line and branch coverage per unit | at least 90% | 100% lines in every unit, 96.2% to 100% branches | `make coverage` |
| Cover points of the LPM verification plan | every point hit | 59 of 59 in five groups | `make coverage` |
| Proofs | proved | kac_lpm_ctx (eight contexts) and kac_lpm_walk (eight contexts, four node words) proved by k-induction, and every cover statement of both reached | `make formal` |
| Gate-level run of `lpm_depths` on the synthesized full-size netlist, and control outputs known after reset from unknown state | pass | both pass | `make gate-lpm-test`, `make gate-lpm-reset` |
| Mutants, 30 rows drawn across the LPM units and the shared AXI4-Lite slave (M33 to M62) | every mutant killed or proved equivalent, at most two waived | 29 killed, M41 proved equivalent by eqy, none waived | `make mutants` |
| Layout of `kac_lpm_top` whole at 320 MHz with its full 2,048 node words | every net routed, no DRC violation, no negative slack at WC and BC | **not met**: detailed routing has never finished, and on the current RTL global routing had no overflow but an estimated worst setup slack of -15.45 ps (see the known issues) | `make pnr` |

Cells per unit from `make synth`: kac_lpm_ctx 5,679, kac_lpm_node 4,692, kac_lpm_reg 4,774 (with kac_axil_slave) and kac_lpm_walk 1,209, with the node memory in 27 fakeram7_2048x39 macros. The worst synthesized path runs from the head index of the context ring through the arbiter to the address pins of the 27 node-memory macros, driven by one gate before placement.

## Flow table

The flow table returns, for a five-tuple key and a table ID, the 16-bit action and 16-bit flow ID of the stored flow with that key, or a miss with the table's default action. It holds 8,192 flows in any mix of IPv4 and IPv6 keys across eight run-time tables, in two ways of 1,024 buckets with four slots each. The hardware places each flow by cuckoo hashing, moving resident flows to their other bucket to make room, and ages out flows that no lookup hits. The block is complete at its top level with its tests, coverage, proofs, mutants and gate-level checks, and is released as 1.2. Its cell count is above its target and it has no finished layout (see the known issues).

```
 key bus ---> kac_flow_front ---> kac_flow_mem ---> kac_flow_match ---> result bus
              mask, CRC-32        2 way RAMs        parity, 8 compares,
              bucket pair         arbiter, lock     hit select, result queue
                                      ^                  | refresh posts
                                      |                  v
 AXI4-Lite -> kac_flow_reg ----> kac_flow_upd <---> kac_flow_age
              (kac_axil_slave)    init sweep,        step timer, refresh queue,
              settings, commands  commands, moves    age decisions, eviction queue
```

Features:

- Key bus in the classifier's key format (table ID, 8-bit tag, 296-bit key) and result bus (tag, hit, action, flow ID, parity-error flag) with valid/ready handshakes. Results leave in key order. With no updates a lookup is accepted every cycle.
- Per-table key type and default action. An IPv4 table ignores the upper 96 bits of both addresses.
- Host commands through the AXI4-Lite port: `INSERT` (update in place, free slot of the emptier bucket, or a cuckoo path of up to `KICK_BOUND` victims found by a search that reads the other bucket of every candidate before it picks a victim, and moved from the end of the path back), `DELETE`, `SEARCH`, `READ` and `INVALIDATE` by position, and `FLUSH` of one table or all. The write response of `COMMAND` follows the command's completion, and `STATUS` gives its outcome.
- Every change is a read-modify-write of bucket words during which no lookup reads, so a lookup sees a bucket pair before or after it, and no installed flow is ever missing from its buckets during a move.
- Aging by a sweep of steps, one bucket index every `AGE_PERIOD` cycles, with refreshes on hits and a 16-entry eviction queue that the host pops.
- Valid stored three times and read by majority, and parity over twelve slices of every slot. A bad slot is never a hit, is flagged on the result, and is cleared as a scrub by the next write of its bucket. Counters of lookups, hits, parity errors, insertions, failed insertions, deletions, evictions and scrubs, and an occupancy register.

The ports, registers, slot layout, hash, commands and their outcomes, aging and the outcome wherever requests meet are specified in [Kerry-ACL flow table interface specification](doc/flow_interface.rst). The units are described in [Kerry-ACL flow table microarchitecture](doc/flow_microarchitecture.rst) and the tests in [Kerry-ACL flow table verification plan](doc/flow_verification_plan.rst). The findings of the plan's review are rows F1 to F5 of [Design review](doc/design_review.rst), and those of the review of the lookahead search rows F6 to F9. Software sees the table through [sw/kac_flow_regs.h](sw/kac_flow_regs.h).

### Measured results

Each figure was measured by the make target named beside it on the full-size table (1,024 buckets per way) unless it says otherwise. The targets are the flow table's own.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Throughput, 20,000 lookups at 90% occupancy (7,373 flows), half hitting, no back-pressure, no updates | at most 1.05 cycles per lookup | 1.00 | `make test` (`flow_throughput`) |
| Throughput with the host inserting and deleting back to back at 90% occupancy and aging at its shortest period | at most 8.6 cycles per lookup | 2.80 | `make test` (`flow_throughput_updates`) |
| Latency on an idle engine, key acceptance to result valid | at most 12 cycles | 4 | `make test` (`flow_latency`) |
| Occupancy at the first failed insertion into an empty table, default kick bound 16, four generated flow sets | above 90% for each set | 94.43, 94.57, 91.92, 94.82 | `make test` (`flow_capacity_0` to `flow_capacity_3`) |
| Mean insertion time at 90% occupancy, `COMMAND` write acceptance to its response, lookups at the port rate | at most 64 cycles | 24.01 | `make test` (`flow_insert_time`) |
| SRAM bits per flow at 8,192 flows (2 x 1,024 words of 1,400 bits) | at most 352 | 350 by array size, 384 in the 48 fakeram7_256x256 macros | array size of `rtl/kac_flow_pkg.sv`, macros of `make synth` |
| Standard cells outside macros, full size | fewer than 30,000 | **50,408** | `make synth-flow` (the flow part of `make synth`) |
| Setup slack at the slow corner (WC), 320 MHz, synthesized netlist with ideal clocks | not negative | +1,269 ps worst | `make synth-flow` |
| Tests | all pass, and every figure meets its target | 45 of 45 top-level tests and `tb_kac_flow_upd` pass | `make test`, `make test-flow` |
| Line and branch coverage per unit | at least 90% | 100% of lines and branches in each of the six units | `make coverage` |
| Cover points of the flow verification plan | every point hit | 101 of 103; the other two cannot occur or need 2^32 results, and the plan gives the reason for each | `make coverage` |
| Proofs | proved | kac_flow_mem (two buckets per way) by PDR, unbounded; kac_flow_match by k-induction; kac_flow_upd at four buckets per way, its command time bound by k-induction at kick bound 1, and that a key installed before a move chain stays in one of its buckets, unbounded by k-induction at kick bounds 1 and 2; every cover statement reached, a chain of two victims among them | `make formal` |
| Mutants, 31 rows across the flow table's units (M63 to M101, without the eight whose code was rewritten) | every mutant killed or proved equivalent, at most two waived | 28 killed, M64 proved equivalent by eqy, M70 and M98 waived | `make mutants` |
| Gate-level run of `flow_basic` on the synthesized full-size netlist, and control outputs known after reset from unknown state | pass | `flow_basic` passes. **The reset check fails**: every control output is known, but after the init sweep the top bit of `OCCUPANCY` reads unknown (see the known issues) | `make gate-flow-test`, `make gate-flow-reset` |
| Layout of `kac_flow_top` whole at 320 MHz, at 64 buckets per way (the block is past 40,000 cells) | every net routed, no DRC violation, no negative slack at WC and BC | **not finished**: placed, clock tree built and hold repaired, global routing left 38,251 track overflows after 10 of its 30 extra iterations (see the known issues) | `make pnr` |

Cells per unit from `make synth-flow`: kac_flow_upd 23,415, kac_flow_match 9,212, kac_flow_mem 6,900 (the one-hot row selects of the 48 macros), kac_flow_reg 4,959 (with kac_axil_slave), kac_flow_age 3,518, the front end's CRC-32 1,426, and 978 cells of the front end's and memory's registers, which synthesis places at the top level. The worst synthesized path runs from the result queue's head index through the room count and the arbiter to the row-select registers of the way RAMs. `make gate-flow-test` and `make gate-flow-reset` need the netlist of `make synth-flow` (about 3 minutes). The first takes about 9 minutes, half of it to build the testbench on the netlist, and the second about 2.

## Known issues

Each line is a missed target, a check not yet run, or a weakness that is known. The failing tests are listed in `dv/known_issues.txt`.

- IPv4 throughput misses 8.6 cycles per lookup from 25 enabled source lengths on: 8.62 at 25, 8.63 at 26, 8.98 at 27, 9.19 at 28 and 10.61 at 32 (`make test`, `acl4k_len25` to `acl4k_len28`, `acl4k_len32`). The largest count that meets it is 24 lengths, at 7.86 (`acl4k_len24`). The filter window retires about 3.0 probes per cycle on these sets and every lookup probes every enabled length. The window was restructured twice for this figure.
- The idle-latency target of 48 cycles is missed from 26 enabled source lengths on IPv4 tables and from 30 on IPv6 tables. The hash unit sends four lengths a cycle from its four CRC units, and each of the four filter banks of a half reads for one probe a cycle, so probes whose banks collide are replayed, as the requirements specify. A lookup's first trie starts when the filter retires the probe of its longest positive length. At N enabled lengths that takes from about N/4 cycles, with no bank conflict, up to N cycles, when every probe waits for its bank, and which it takes depends on the source address. On every key that was checked against a cycle model of the filter window, about 300,000 of one node read and the keys of the eight-read tests below, the result followed that retirement by exactly 12 cycles for one node read, plus two cycles for each further node read and one for each further trie, the wildcard trie included. These offsets are measured, not derived. Under them and that model, a search of every source address at each length count finds the smallest counts at which a lookup with at most four positive lengths and eight node reads can exceed 48 cycles. They are 26 IPv4 lengths and 30 IPv6 lengths. The table ID changes the bank of every probe by the same exclusive OR, so the counts hold for every table. The slowest such lookup has positives at lengths 4 to 1 and its eight reads spread over their tries and the wildcard trie. It takes 48 cycles at 25 IPv4 and 29 IPv6 lengths and 49 at 26 and 30 (`latency_multi_ipv4_25`, `latency_multi_ipv4_26`, `latency_multi_ipv6_29`, `latency_multi_ipv6_30`). With all lengths enabled it takes 53 cycles at 32 IPv4 lengths and 119 at 128 IPv6 lengths on searched source addresses (`latency_multi_ipv4_32`, `latency_multi_ipv6_128`), and up to 50 and 88 cycles on 2,000 random ones. Eight reads in one trie under a single positive at length 1 exceed 48 cycles from 27 IPv4 and 34 IPv6 lengths on, and take 52 and 117 cycles with all lengths enabled (`latency_deep_ipv4_27`, `latency_deep_ipv4_32`, `latency_deep_ipv6_34`, `latency_deep_ipv6_128`). Lookups of one node read exceed 48 cycles only on IPv6, from a count between 37 and 50 (49 cycles at 50 lengths on a searched address in `latency_ipv6_len50`, and none at 49 in `latency_ipv6_len49`), and take 101 cycles at 128 lengths (`latency_ipv6_len128`). A dependent node read takes two cycles, because the node word is compared before the next pointer is chosen. With all 128 IPv6 lengths the miss would remain even at one cycle a read, because the filter alone takes 32 cycles with no bank conflict.
- The SRAM bits per rule meet the target by array size, but the ASAP7 fakeram macros come in fixed shapes, so the macros that `make synth` places hold 283.9 bits per rule.
- kac_walk meets setup at the slow corner by 3.2 ps after layout, the smallest margin of the eight units. The path runs from the trie input through the hold buffers that its minimum input delay needs into the head registers of the trie-queue pool.
- `make pnr` has not been run from start to end as one target since release 1.0. Its first run, two units at a time on four cores, had finished none after two hours and was stopped. Every classifier unit has since been laid out clean by runs limited to some units (see Layout), and the LPM engine and the flow table have no finished layout (see below). A run of the whole list would take well over the four hours that its units took in those runs.
- The layout is run unit by unit at reduced node memory, not on the whole block. The paths between units are timed only against the port delays of the SDC, and the hold buffers at unit inputs are sized for a port with no clock tree ahead of it.
- The proofs run at reduced sizes. At 32 result slots the kac_rob induction did not finish in 25 minutes, and kac_walk at 8 pool entries and 4 contexts did not finish in 25 minutes. Neither proof covers liveness, which is shown by the cover traces and by simulation.
- Some formal cover statements of kac_rob (the watched lookup leaving after each refill collision) have no twin in simulation. The unit testbench `tb_kac_rob` forces the same timings and counts them.
- The classifier's `regs` test does not check the read-back of unaligned addresses or of the `LENGTH1` to `LENGTH4` bits above length 32 of an IPv4 table, which the interface specification defines.
- The filter words carry no parity, as specified. A flipped filter bit makes the lookups that use it miss their rules without an error flag, and no test injects one.
- A test that fails stops before it writes coverage, so the failing performance tests add nothing to `make coverage`.
- Only the classifier runs tests on its macro build in `make ci`. The macro builds of the LPM engine and the flow table are linted and elaborated, and run only in their gate-level checks on the synthesized netlists, which are outside CI. A fault in the macro branch of a wrapper that only they use, such as the row selects of the flow table's way RAMs, is therefore not found by `make ci`.
- LPM engine: the layout target is missed. `make pnr` lays out `kac_lpm_top` whole at its full 2,048 node words, in 27 fakeram7_2048x39 macros on a 500 x 420 um die, and detailed routing has never finished at that size. On the current RTL, `make pnr PNR_UNITS=kac_lpm_top PNR_JOBS=1 NUM_CORES=4` placed the engine, built its clock tree and ended global routing with no overflow (4.33% of the routing resources used, 586,647 um of wire) and an estimated worst setup slack of -15.45 ps at WC (total -26.80 ps). The failing path is the recovery check of a `kac_lpm_walk` level register against `rst_ni`, which arrives 625 ps after the clock edge by the SDC and then passes a chain of hold buffers that the SDC's minimum input delay needs. The same steps on the RTL before the address-select change gave +3.47 ps on the same kind of path. Neither the RTL nor the constraints were changed for it, because the path was never timed after detailed routing. Detailed routing reached 11.1 GB at 10% of its first iteration after 2 minutes 22 seconds and was stopped at 16.7 GB, to keep the machine's other builds alive. Earlier runs on the 1.2 RTL behaved alike (19.7 GB at 12% with four threads, 11.5 GB at 10% after 11 minutes with one), so the router's memory grows with the part of the die routed, about 6 GB a tenth, and its first iteration would need several times the machine's 23 GB. No routed DRC, slack or unrouted-net figure of the engine exists.
- Three mutants change only a reset value (M21, M30, M41) and survive their tests. `make mutants` proves each equivalent to the design with eqy's sby strategy. M21 is proved with every register of kac_rob except arrive_q and arrive_complete_q matched by name, and M30 on kac_walk_sched under a harness that lets only contexts allocated since reset request, which kac_walk meets but which the proof does not show.
- LPM engine: the long update test holds 4,080 to 4,096 prefixes, not exactly 4,096, and its table was shaped by 4,000 earlier updates that the test does not replay. The table builder checks each update of the long sequence only in the address range of the rewritten node, and the whole table every 250 updates. The testbench checks every result of the test against the linear-search model.
- LPM engine: `lpm_root_then_commit` needs its fast host port and unstalled keys and results to see a key cross another table's root write and a later commit. Its seed then changes nothing, so the test is one fixed sequence.
- LPM engine: the testbench keeps 32 model versions. A result stalled across more than 31 publishes would stop the test with a testbench error, not a design failure. No test stalls that long.
- LPM engine: the proofs assume that commits come at most once in three cycles and, for kac_lpm_walk, model the compare stage and the context unit by assumptions. The kac_lpm_ctx proof assumes that a walk ends within 106 cycles, which the kac_lpm_walk proof shows.
- Flow table: the cell target is missed, with 50,408 cells outside macros against fewer than 30,000 (`make synth-flow`), after two rounds of reduction from 75,086. The update engine now forms its writes from the RAM outputs, which hold a locking read's data until its write, and keeps one 1,400-bit bucket buffer instead of two, and the way RAMs select their row output with a one-hot AND-OR. The engine still has 23,415 cells, most of them the multiplexers that form two 1,400-bit write words slot by slot, its bucket buffer with its way multiplexer and about 3,150 buffers of wide fan-out, and the match unit has 9,212, most of them its eight 300-bit compares and parity trees. The plan's estimate of about 22,000 cells left out the write-word multiplexers and the macro tiling.
- CI on two cores takes 76 minutes (`.ci/run` limited to two cores with `taskset`, see Build and test), inside its 120 minutes but well above the half hour aimed at. Running the tests once for both `make test` and `make coverage` would save about a fifth of it.
- Flow table: the layout target is missed, with no routed figure. `make pnr` lays out `kac_flow_top` whole. At its full 1,024 buckets per way (48 fakeram7_256x256 macros and about 60,000 cells after buffering, 77% of a 470 x 410 um die with the macros) global placement did not converge. Its timing-driven repair added 28,477 and then 13,919 buffers, its overflow rose back from 0.19 to 0.98 and stayed there for 100 minutes, and the run was stopped. The LPM engine's router needed 6.1 GB for each tenth of its first iteration on a die of about that size, so the full-size die is not expected to route on this 23 GB machine either. Because the block is past 40,000 cells, `make pnr` now lays it out at 64 buckets per way (12 fakeram7_64x256 macros), which the requirements allow. On a 240 x 170 um die the legalizer could not place the 11,019 hold buffers that clock tree synthesis adds. On the 260 x 190 um die of `syn/config.mk`, with a wider legalizer window, the clock tree and 13,586 hold buffers were placed at 59% utilization, but global routing still had 38,251 track overflows in 10,014 grid cells after 10 of its 30 extra iterations (42,466 after 5), falling by about 850 an iteration, and was stopped after 14 iterations. The overflow lies along the left edge, where the key inputs, their hold-buffer chains and the front end's CRC meet. The hold buffers come from the SDC, which gives every input a minimum delay of 50 ps against a clock that reaches the flip-flops after the clock tree's insertion delay, so the path of each key bit needed up to 584 ps of added delay. An input delay that includes the clock tree's latency, a larger die, or a layout unit by unit are the next steps.
- Flow table: the update engine's proofs run at four buckets per way and prove move chains of at most two victims (kick bounds 1 and 2). Longer chains are checked only by the property checker bound into every simulation. These proofs do not define `FORMAL`, so the assertions in the engine's own formal block run only in simulation, and the chain invariants of the harness name the engine's internal registers and state codes, so a change of them must be followed in the harness.
- Flow table: two mutants survive under a waiver, the two that the mutant table allows, without an eqy proof. M70 changes the reset value of the memory arbiter's turn bit, which the init sweep sets before any lookup, and an eqy proof under that environment did not close, because the matched grant outputs cut the arbiter's feedback. M98 changes the reset value of a bit that is set before every read of it.
- Flow table: `make gate-flow-reset` fails on the release 1.2 netlist of `make synth-flow`, which passed on the netlist of the release 1.1 RTL, whose flow table differed only in its `VERSION` constant. Started from unknown state, the netlist leaves reset with every control output known and runs its keys, commands and second reset as specified, but bit 13 of the update engine's occupancy register turns unknown at the first read-modify-write after the init sweep (cycle 1,043), while its other bits stay known and count the insertion, so `OCCUPANCY` reads 0x0000X001 where 0x00000001 is expected. The engine's state register is reset and the occupancy changes only in its modify state, so either a register without reset reaches the count's top bit through the new netlist's logic, or that logic is more pessimistic about unknown values than the RTL. Which one has not been found. Every RTL test on random initial state checks `OCCUPANCY` against the model and passes.
- Flow table: the gate-level run is `flow_basic` alone, with the fast host port. A generated-set test cannot run on the netlist, because its read-back of the table reaches RAM arrays that the netlist does not have.
- Flow table: a candidate slot that turns bad and is scrubbed by a refresh before its step takes it as victim is still taken, and its move writes the receiving slot empty. No flow is lost, and the specification states it, but the `STATUS` moves field counts that victim.
- Flow table: `flow_refresh_search` and `flow_refresh_hole` need a refresh to come during the search in some round. The specification allows an engine to hold refreshes until the moves, and such an engine would fail these tests without breaking a rule. In `flow_refresh_hole` every round completes its path, so its checks of a search that ends full have not run.
- Flow table: two flipped valid copies of one victim make its move write an empty slot, and that flow is lost. This is outside the single-fault model of the parity design.
- Flow table: the key is masked and hashed in the cycle of its acceptance, straight from the input ports, which relies on the input delay of the SDC (625 ps at 320 MHz). Synthesis gives that path +1,850 ps of slack with ideal wires.
- Flow table: a write of `AGE_CTRL` that leaves the enable set, a raised `AGE_PERIOD` while a step waits and the saturation of the step timer are checked only by assertions.
- Flow table: the coverage exclusions of `dv/coverage/exclusions.vlt` name line ranges, and must be redone whenever a flow unit changes. The report fails when an excluded range no longer holds the names that its reason gives.
- Flow table: with `AGE_LIMIT` 1 a flow is evicted at the first step at its index whatever its hits, because a hit on a slot of age zero posts no refresh. The specification states it. At limits of 2 and more a flow hit within the last limit minus one sweeps is kept.
