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

The ports, registers, table layouts, search order and update rules are specified in [doc/interface.rst](doc/interface.rst). The units are described in [doc/microarchitecture.rst](doc/microarchitecture.rst), the tests in [doc/verification_plan.rst](doc/verification_plan.rst) and the design review in [doc/design_review.rst](doc/design_review.rst). Software sees the block through the C header [sw/kac_regs.h](sw/kac_regs.h).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, file list `rtl/kac.f`, package `kac_pkg`, top level `kac_top` |
| `dv/tb/` | Top-level testbench, reference model and tests |
| `dv/unit/` | Unit testbenches of kac_hash, kac_bloom and kac_walk with kac_match |
| `dv/scripts/` | Table builder, rule-set generator, search model, CRC vectors |
| `dv/tests/cases/` | Test inputs written by the project: the reference document's example rule set and the CRC vectors with their generator's name |
| `dv/formal/` | SymbiYosys proofs of kac_rob and kac_walk |
| `dv/mutants/` | Mutant table and scripts |
| `syn/` | Flow configuration, SDC, lint waivers, macro models |
| `sw/` | C register header |
| `doc/` | Specification, microarchitecture, verification plan, design review |

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Python 3 and the OpenROAD flow scripts with the ASAP7 platform. The test command is

```
make ci
```

which runs `make lint`, `make test`, `make elab`, `make coverage`, `make formal` and `make mutants` in turn, and takes about ten minutes on eight cores. `.ci/run` installs the Debian packages that the flow needs, checks the tools and calls `make ci`. Other targets:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation build and the macro build, and the testbenches. Waivers and their reasons are in `syn/lint_waivers.vlt` |
| `make test` | Generates the test cases, builds and runs every unit testbench and every top-level test with assertions on and random initial state, and prints the performance figures |
| `make elab` | Yosys reads the whole design and fails on an unintended latch, a combinational loop, or an undriven or multiply driven net |
| `make coverage` | Line and branch coverage per unit, and the test plan's cover points |
| `make formal` | SymbiYosys proofs of kac_rob and kac_walk |
| `make mutants` | Runs the mutant table of `dv/mutants/mutants.tsv` |
| `make synth` | Full-size synthesis on ASAP7 with cell counts per unit and slow-corner timing |
| `make run-<test>` | Runs one test |

`make test` ends with a line `N passed, M failed`. Tests listed in `dv/known_issues.txt` still run and count, but do not fail the target.

## Measured results

Each figure below was measured by the make target named beside it, on the full-size design (2,096 node words per bank). Targets are those of the requirements.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| IPv4 throughput, 4,096-rule ACL-style set (12 enabled source lengths), 20,000 lookups, half matching, no back-pressure | at most 8.6 cycles per lookup | 6.03 | `make test` (`acl4k`) |
| The same set size with 16, 24 and 32 enabled source lengths | at most 8.6 | 6.17, 7.86, **10.64** | `make test` (`acl4k_len16`, `_len24`, `_len32`) |
| IPv6 throughput, 2,048 rules, 20,000 lookups | at most 17.2 cycles per lookup | 5.79 | `make test` (`ipv6_2k`) |
| Idle latency, IPv4 with all 32 lengths enabled and the only positive in the last probe group | at most 48 cycles | 29 | `make test` (`latency_ipv4_32`) |
| Idle latency, IPv6 with 128 lengths enabled and the only positive at length 3 | at most 48 cycles | **59** | `make test` (`latency_ipv6_128`) |
| Standard cells outside macros, full size | fewer than 50,000 | 48,678 | `make synth` |
| Setup slack at the slow corner (WC), 320 MHz, synthesized netlist with ideal clocks | not negative | +212 ps worst | `make synth` |
| SRAM bits per IPv4 rule at 4,096 rules (filter, root table and nodes, words times width) | at most 260 | 259.25 | array sizes of `rtl/kac_pkg.sv` |
| Tests | all pass | 33 passed, 0 failed (3 unit testbenches, 30 top-level tests) | `make test` |
| Line and branch coverage per unit | at least 90% | 97.1% to 100% lines, 100% branches | `make coverage` |
| Proofs | proved | kac_rob proved by k-induction (8 result slots, depth 12); kac_walk bounded to 13 cycles (4 pool entries, 4 node words per bank, 3 contexts) and its covers reached | `make formal` |
| Mutants | every mutant killed, at most two waived | 29 killed, 2 waived as equivalent | `make mutants` |

Cells per unit from `make synth`: kac_walk 15,532, kac_hash 10,023, kac_match 7,609, kac_bloom 5,470, kac_reg 5,090, kac_root 2,662, kac_keyq 1,345, kac_rob 946. The macros are 14 fakeram7_2048x39, 2 fakeram7_64x256, 8 fakeram_32x46 and 19 fakeregfile_32x46. The key store, the trie-queue pool and the result slots use the register files.

Verilator counts coverage per statement block, so its line figures are coarser than a count of source lines. Two statement blocks of kac_reg are not covered.

## Known issues

Each line is a missed target, a check not yet run, or a weakness that is known. No test fails.

- IPv4 throughput with 32 enabled source lengths is 10.64 cycles per lookup against 8.6 (`make test`, `acl4k_len32`). The filter window sustains about 3.1 probes per cycle at full groups, and 32 lengths need 3.7. It met the target up to 24 lengths after two restructurings of the window.
- IPv6 latency with 128 lengths enabled and the only positive at a short length is 59 cycles against 48 (`make test`, `latency_ipv6_128`). Four CRC units need one cycle for every four lengths ahead of that probe, as the design review found.
- The SRAM bits per rule meet the target by array size, but the ASAP7 fakeram macros come in fixed shapes, so the macros that `make synth` places hold 283.9 bits per rule.
- `make pnr` is not yet provided, and no layout has been run. Timing is known only after synthesis, at the slow corner with ideal clocks. Hold, the fast corner and the gate-level simulation of the netlist from unknown state have not been run.
- The unbounded proof of kac_walk did not converge in 25 minutes, so only the 13-cycle bounded proof at reduced size is claimed. kac_rob is proved at 8 result slots. At 32 slots the induction did not finish in 25 minutes.
- The changes found after the first RTL (DR15 and DR16 in the design review) have not had an independent review.
- The update tests publish only by a root-entry commit or a `WILDCARD` write. A publish by a node commit that changes one pointer is specified but not tested. Epoch wrap-around at 2^16 and a flipped filter bit are not tested.
- The filter words carry no parity, as specified. A flipped filter bit makes the lookups that use it miss their rules without an error flag.
- Latency is measured on the two directed latency sets, not on keys drawn from the generated ACL-style sets.
