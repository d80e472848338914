#!/usr/bin/env python3
"""Kerry-ACL generated test cases.

Usage:
  kac_cases.py --out DIR [CASE ...]

Writes one directory per case under DIR (all cases when none is named):
tables.txt, rules.txt (and rules.<n>.txt for updates), prog.txt, keys.txt,
filter.txt, and expect.txt where a fault makes some keys differ from the
linear-search result. Every case is replayed and cross-checked with
kac_search.py before the script moves on, and a failed check stops it with
a non-zero exit. Seeds are fixed, so the output is the same on every run.
"""

import argparse
import os
import random
import sys
import time
import zlib

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import kac_tables as kt  # noqa: E402
import kac_ruleset as rs  # noqa: E402
import kac_search as ks  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))
HAND_CASES = os.path.join(HERE, "..", "tests", "cases")
ANY = (0, 0xFFFF)


def cfg(table, ktype, default_action=None, bound=kt.BOUND_MAX):
    if default_action is None:
        default_action = 0xD000 | table
    return kt.TableCfg(table, ktype, default_action, bound)


def rule(rid, table, ktype, src, slen, dst, dlen, sport=ANY, dport=ANY, proto=None,
         action=None):
    pany = 1 if proto is None else 0
    return kt.clean_rule(kt.Rule(rid, table, ktype, src, slen, dst, dlen, sport[0], sport[1],
                                 dport[0], dport[1], proto or 0, pany,
                                 0xA000 | rid if action is None else action))


def renumber(rules, first_id, stride=1):
    return [item._replace(rid=first_id + stride * position)
            for position, item in enumerate(sorted(rules, key=lambda r: r.rid))]


def load_model(program, node_words=kt.NODE_WORDS):
    """Replay the load part of a program and return the host model."""
    model = ks.HostModel(node_words)
    for line in program.lines:
        fields = line.split()
        if fields[0] in ("DRAIN", "PUBLISH"):
            break
        if fields[0] == "W":
            model.write(int(fields[1], 16), int(fields[2], 16))
    return model


def preview(tables, rules, extra=None):
    builder, program, _ = kt.build_program(tables, [rules], extra=extra)
    model = load_model(program)
    return builder, model, ks.Searcher(model)


def emit(out, name, tables, versions, keys, extra=None, readback=False, faults=None,
         reads=True, stats=None, forms=None):
    """Build, write and cross-check one case.

    forms maps a version to its publish form, as in kac_tables.build_program.
    """
    directory = os.path.join(out, name)
    os.makedirs(directory, exist_ok=True)
    for stale in os.listdir(directory):
        os.remove(os.path.join(directory, stale))
    builder, program, reports = kt.build_program(tables, versions, readback=readback,
                                                 extra=extra, forms=forms)
    kt.write_tables(os.path.join(directory, "tables.txt"), tables)
    kt.write_rules(os.path.join(directory, "rules.txt"), versions[0])
    for version in range(1, len(versions)):
        kt.write_rules(os.path.join(directory, f"rules.{version}.txt"), versions[version])
    with open(os.path.join(directory, "prog.txt"), "w") as handle:
        handle.write(program.text())
    kt.write_filter_list(os.path.join(directory, "filter.txt"), builder)

    counts = None
    if reads:
        model = load_model(program)
        searcher = ks.Searcher(model)
        counts = [searcher.run(table, key, bound=kt.BOUND_MAX)[1] for table, key in keys]
    rs.write_keys(os.path.join(directory, "keys.txt"), keys, counts)
    if faults:
        with open(os.path.join(directory, "expect.txt"), "w") as handle:
            handle.write("# key_index hit rule action error\n")
            for index in sorted(faults):
                hit, rid, action, error = faults[index]
                handle.write(f"{index:x} {hit:x} {rid:03x} {action:04x} {error:x}\n")
    if stats:
        with open(os.path.join(directory, "stats.txt"), "w") as handle:
            for line in stats:
                handle.write(f"# {line}\n")

    ks.check_case(directory, log=lambda text: None)
    words = sum(1 for bank in builder.image.banks for word in bank if word is not None)
    detail = f"{len(versions[0])} rules, {len(keys)} keys, {words} node words"
    if reports:
        copies = max(max(report["copies"]) for report in reports)
        detail += f", {len(reports)} updates (at most {copies} new words per bank)"
    if builder.moved:
        detail += f", {builder.moved} moved to wildcard"
    print(f"  {name}: {detail}, {len(program.lines)} program lines", flush=True)
    return builder, counts


def keys_from(seed, rules, tables, count, share=0.5):
    return rs.draw_keys(seed, rules, tables, count, share)


# Cases


def case_example13(out):
    folder = os.path.join(HAND_CASES, "example13")
    tables = kt.read_tables(os.path.join(folder, "tables.txt"))
    rules = kt.read_rules(os.path.join(folder, "rules.txt"))
    keys = [(table, key) for table, key, _ in ks.read_keys(os.path.join(folder, "keys.txt"))]
    paper = ks.linear_search(rules, keys[0][0], keys[0][1])
    if paper is None or paper.rid != 4:
        raise ks.CaseError("example13: the reference key does not give R4")
    rng = random.Random("example13")
    ports = [0, 25, 53, 67, 443, 1023, 1024, 2788, 5632, 65535]
    for _ in range(400):
        src = rng.getrandbits(6) << 26 | (rng.getrandbits(26) if rng.random() < 0.5 else 0)
        dst = rng.getrandbits(6) << 26 | (rng.getrandbits(26) if rng.random() < 0.5 else 0)
        keys.append((0, rs.make_key(src, dst, rng.choice(ports), rng.choice(ports),
                                    rng.choice([4, 6, 17]))))
    for item in rules:
        keys.append((0, rs.key_in_rule(rng, item)))

    def extra(builder, program):
        # Check unmapped addresses and out-of-range commits
        program.read_error(0x030)
        program.write_error(0x030, 0x1)
        program.write_error(0x05C, 0x1)
        program.read_error(0x100 + 0x24)
        program.read_error(0x300)
        program.write_error(kt.REG_COMMIT, kt.TARGET_FILTER << 16 | 0x100)
        program.write_error(kt.REG_COMMIT, kt.TARGET_NODE0 << 16 | builder.node_words)
        program.write_error(kt.REG_COMMIT, kt.TARGET_NODE1 << 16 | 0xFFF)
        program.read(kt.REG_VERSION, kt.VERSION_VALUE)
        program.read(kt.REG_COMMIT, 0)
        program.write(kt.REG_ID, 0)
        program.read(kt.REG_ID, kt.ID_VALUE)

    emit(out, "example13", tables, [rules], keys, extra=extra, readback=True)


def case_ipv4_random_1k(out):
    tables = {0: cfg(0, kt.IPV4)}
    rules = rs.random_rules("ipv4_random_1k", 1000)
    emit(out, "ipv4_random_1k", tables, [rules],
         keys_from("ipv4_random_1k-keys", rules, tables, 2500))


def case_ipv6_random(out):
    tables = {0: cfg(0, kt.IPV6)}
    rules = rs.random_rules("ipv6_random", 600, ktype=kt.IPV6)
    emit(out, "ipv6_random", tables, [rules],
         keys_from("ipv6_random-keys", rules, tables, 1500))


def case_tables8_mix(out):
    tables = {}
    rules = []
    first = 0
    for table in range(8):
        ktype = kt.IPV6 if table % 2 else kt.IPV4
        count = 150 if ktype == kt.IPV6 else 300
        tables[table] = cfg(table, ktype)
        rules += rs.acl_rules(f"tables8_mix-{table}", count, table, first, ktype)
        first += count
    emit(out, "tables8_mix", tables, [rules],
         keys_from("tables8_mix-keys", rules, tables, 3000), readback=True)


def find_collision(rng, table, ktype, length, target_k1, width):
    """Draw prefixes of length in table until one hashes to target_k1."""
    while True:
        src = rng.getrandbits(width) & kt.prefix_mask(length, width)
        if kt.hash_prefix(table, ktype, src, length)[0] == target_k1:
            return src


def case_k1_collision(out):
    rng = random.Random("k1_collision")
    tables = {0: cfg(0, kt.IPV4), 1: cfg(1, kt.IPV4)}
    rules = renumber(rs.acl_rules("k1_collision", 200, 0, 0), 100)
    first_src = 0x0A0B0C00
    k1 = kt.hash_prefix(0, kt.IPV4, first_src, 24)[0]
    same_table = find_collision(rng, 0, kt.IPV4, 16, k1, 32)
    other_table = find_collision(rng, 1, kt.IPV4, 20, k1, 32)
    forced = [(0, first_src, 24), (0, same_table, 16), (1, other_table, 20)]
    rid = 0
    for table, src, slen in forced:
        for dst_len in (32, 24, 16, 0):
            dst = rng.getrandbits(32)
            rules.append(rule(rid, table, kt.IPV4, src, slen, dst, dst_len,
                              dport=(rng.choice(rs.COMMON_PORTS),) * 2, proto=6))
            rid += 1
    keys = keys_from("k1_collision-keys", rules, tables, 600)
    for item in rules[-12:]:
        for _ in range(40):
            keys.append((item.table, rs.key_in_rule(rng, item)))
    emit(out, "k1_collision", tables, [rules], keys)


def positive_lengths(searcher, table, key):
    trace = {}
    searcher.run(table, key, bound=kt.BOUND_MAX, trace=trace)
    return trace


def case_false_positive(out):
    tables = {0: cfg(0, kt.IPV4)}
    rules = rs.acl_rules("false_positive", 3000)
    builder, model, searcher = preview(tables, rules)
    rng = random.Random("false_positive")
    chosen = []
    tries = 0
    while len(chosen) < 300 and tries < 200000:
        tries += 1
        key = rs.random_key(rng, kt.IPV4)
        src = key >> 168
        trace = positive_lengths(searcher, 0, key)
        for length, k1 in trace["positive"]:
            masked = src & kt.prefix_mask(length, 32)
            entry = model.roots[k1]
            if (0, length, masked) not in builder.prefix_count and entry >> 26 & 1:
                chosen.append((0, key))
                break
    if len(chosen) < 300:
        raise ks.CaseError("false_positive: too few false-positive keys found")
    keys = chosen + keys_from("false_positive-keys", rules, tables, 300, 1.0)
    emit(out, "false_positive", tables, [rules], keys,
         stats=[f"{len(chosen)} false-positive keys from {tries} random keys"])


def nested_rules(base, lengths, table, first_id, dport_hit, dport_miss, rng):
    """One rule per nested source prefix of base, longest prefix lowest priority."""
    rules = []
    for position, length in enumerate(sorted(lengths)):
        port = dport_hit if position == 0 else dport_miss
        rules.append(rule(first_id + len(lengths) - 1 - position, table, kt.IPV4, base, length,
                          rng.getrandbits(32), 0, dport=(port, port), proto=6))
    return rules


def case_visited_full(out):
    rng = random.Random("visited_full")
    tables = {0: cfg(0, kt.IPV4)}
    lengths = list(range(32, 12, -1))
    rules = []
    bases = []
    while len(bases) < 6:
        base = rng.getrandbits(32)
        k1s = [kt.hash_prefix(0, kt.IPV4, base, length)[0] for length in lengths]
        if len(set(k1s)) != len(k1s):
            continue
        bases.append(base)
    while True:
        base = rng.getrandbits(32)
        k1s = [kt.hash_prefix(0, kt.IPV4, base, length)[0] for length in lengths]
        if len(set(k1s[:16])) == 16 and set(k1s[16:]) & set(k1s[:16]):
            bases.append(base)
            break
    for group, base in enumerate(bases):
        rules += nested_rules(base, lengths, 0, group * 32, 80, 443, rng)
    keys = []
    for base in bases:
        for _ in range(20):
            src = base ^ rng.getrandbits(12) if rng.random() < 0.5 else base
            keys.append((0, rs.make_key(src, rng.getrandbits(32), 1234,
                                        rng.choice([80, 443, 22]), 6)))
    emit(out, "visited_full", tables, [rules], keys,
         stats=["20 nested source prefixes per group", "last group repeats a k1 after the "
                "visited set is full"])


def pick_trie(builder, limit, rng, exclude=()):
    """Return the key of a k1 trie with at most limit rules, largest first."""
    candidates = [(len(trie.rules), key) for key, trie in builder.tries.items()
                  if key[0] == "k1" and 4 <= len(trie.rules) <= limit and key not in exclude]
    candidates.sort(reverse=True)
    return candidates[rng.randrange(min(3, len(candidates)))][1]


def modify(rng, item):
    port = rng.choice(rs.COMMON_PORTS)
    return item._replace(action=rng.getrandbits(16), dplo=port, dphi=port, pany=0,
                         proto=rs.PROTO_TCP)


def case_commit_in_flight(out):
    rng = random.Random("commit_in_flight")
    tables = {0: cfg(0, kt.IPV4)}
    rules = renumber(rs.acl_rules("commit_in_flight", 1000), 1, 2)
    builder, _, _ = preview(tables, rules)
    key = pick_trie(builder, 40, rng)
    trie_rules = sorted(builder.tries[key].rules.values())
    changed = {item.rid: modify(rng, item) for item in trie_rules}
    first = trie_rules[0]
    inserted = first._replace(rid=first.rid - 1, action=0xBEEF, dlen=0, dst=0)
    version1 = [changed.get(item.rid, item) for item in rules] + [inserted]
    keys = keys_from("commit_in_flight-keys", rules, tables, 500)
    for _ in range(1500):
        item = rng.choice(trie_rules + list(changed.values()) + [inserted])
        keys.append((0, rs.key_in_rule(rng, item)))
    emit(out, "commit_in_flight", tables, [rules, version1], keys, reads=False)


def case_back_to_back_publish(out):
    rng = random.Random("back_to_back_publish")
    tables = {0: cfg(0, kt.IPV4)}
    rules = renumber(rs.acl_rules("back_to_back_publish", 1000), 1, 2)
    builder, _, _ = preview(tables, rules)
    first_key = pick_trie(builder, 40, rng)
    second_key = pick_trie(builder, 40, rng, exclude=(first_key,))
    first_rules = sorted(builder.tries[first_key].rules.values())
    second_rules = sorted(builder.tries[second_key].rules.values())
    version1 = [modify(rng, item) if item in first_rules else item for item in rules]
    inserted = second_rules[0]._replace(rid=second_rules[0].rid - 1, action=0xCAFE)
    version2 = [modify(rng, item) if item in second_rules[1:] else item
                for item in version1] + [inserted]
    keys = keys_from("back_to_back_publish-keys", rules, tables, 500)
    for _ in range(1500):
        item = rng.choice(first_rules + second_rules)
        keys.append((0, rs.key_in_rule(rng, item)))
    emit(out, "back_to_back_publish", tables, [rules, version1, version2], keys, reads=False)


def case_wildcard_key_type(out):
    tables = {0: cfg(0, kt.IPV4), 1: cfg(1, kt.IPV6)}
    rules4 = [item for item in rs.acl_rules("wildcard_key_type-4", 300, 0, 16) if item.slen]
    rules6 = [item for item in rs.acl_rules("wildcard_key_type-6", 200, 1, 400, kt.IPV6)
              if item.slen]
    rules = rules4 + rules6

    def extra(builder, program):
        # Leave an all-matching trie of the other key type behind each WILDCARD
        program.comment("wildcard tries of the other key type")
        stale6 = rule(0, 0, kt.IPV6, 0, 0, 0, 0)
        addr6 = builder.memory.alloc_pair()
        words = kt.encode_node(stale6, 0, kt.NULL_PTR, kt.NULL_PTR, kt.NULL_PTR)
        for bank in range(2):
            builder.image.banks[bank][addr6] = words[bank]
            program.node(bank, addr6, words[bank])
        stale4 = rule(1, 1, kt.IPV4, 0, 0, 0, 0)
        addr4 = builder.memory.alloc_pair()
        word = kt.encode_node(stale4, 0, kt.NULL_PTR, kt.NULL_PTR, kt.NULL_PTR)[0]
        poisoned = 1 << 223
        for bank, value in ((0, word), (1, poisoned)):
            builder.image.banks[bank][addr4] = value
            program.node(bank, addr4, value)
        for table, ktype, addr in ((0, kt.IPV6, addr6), (1, kt.IPV4, addr4)):
            value = kt.encode_wildcard(1, ktype, addr, 0)
            builder.image.settings[table].wildcard = value
            program.table_reg(table, kt.TBL_WILDCARD, value)

    keys = keys_from("wildcard_key_type-keys", rules, tables, 1500)
    emit(out, "wildcard_key_type", tables, [rules], keys, extra=extra)


def forced_moves(rng, claim_rules, table, ktype, first_id, count):
    """Rules of table whose source prefixes share k1 with claim_rules' prefixes."""
    width = kt.WIDTH[ktype]
    targets = sorted({kt.hash_prefix(item.table, item.ktype, item.src, item.slen)[0]
                      for item in claim_rules if item.slen})
    rng.shuffle(targets)
    moved = []
    for position, k1 in enumerate(targets[:count]):
        length = rng.choice([48, 64, 128] if ktype == kt.IPV6 else [16, 24, 32])
        src = find_collision(rng, table, ktype, length, k1, width)
        for copy in range(2):
            moved.append(rule(first_id + 2 * position + copy, table, ktype, src, length,
                              rng.getrandbits(width), rng.choice([0, width // 2, width]),
                              dport=(rng.choice(rs.COMMON_PORTS),) * 2 if copy else ANY,
                              proto=6 if copy else None))
    return moved


def case_type_mismatch_k1(out):
    rng = random.Random("type_mismatch_k1")
    tables = {0: cfg(0, kt.IPV4), 1: cfg(1, kt.IPV6)}
    rules4 = rs.acl_rules("type_mismatch_k1-4", 1000, 0, 0)
    rules6 = rs.acl_rules("type_mismatch_k1-6", 1000, 1, 1000, kt.IPV6)
    rules = rules4 + rules6
    rules += forced_moves(rng, rules4, 1, kt.IPV6, 2000, 10)
    rules += forced_moves(rng, rules6, 0, kt.IPV4, 2100, 10)
    builder, model, searcher = preview(tables, rules)
    chosen = []
    tries = 0
    while len(chosen) < 300 and tries < 100000:
        tries += 1
        table = rng.randrange(2)
        key = rs.random_key(rng, tables[table].ktype)
        trace = positive_lengths(searcher, table, key)
        for k1 in trace["roots"]:
            entry = model.roots[k1]
            if entry >> 26 & 1 and entry >> 25 & 1 != tables[table].ktype:
                chosen.append((table, key))
                break
    if len(chosen) < 300:
        raise ks.CaseError("type_mismatch_k1: too few keys reach a root of the other type")
    keys = chosen + [(item.table, rs.key_in_rule(rng, item)) for item in rules[2000:]
                     for _ in range(10)]
    keys += keys_from("type_mismatch_k1-keys", rules, tables, 500)
    emit(out, "type_mismatch_k1", tables, [rules], keys,
         stats=[f"{len(chosen)} keys reach a root entry of the other key type "
                f"from {tries} random keys"])


def case_moved_to_wildcard(out):
    rng = random.Random("moved_to_wildcard")
    tables = {0: cfg(0, kt.IPV6), 1: cfg(1, kt.IPV4)}
    claim = rs.acl_rules("moved_to_wildcard-4", 400, 1, 0)
    own = [item for item in rs.acl_rules("moved_to_wildcard-6", 300, 0, 500, kt.IPV6)
           if item.slen]
    moved = forced_moves(rng, claim, 0, kt.IPV6, 1000, 12)
    rules = claim + own + moved
    extra_move = forced_moves(random.Random("moved_to_wildcard-update"), claim, 0, kt.IPV6,
                              1100, 1)[:1]
    version1 = [item._replace(action=item.action ^ 0x5555) if item in moved[:6] else item
                for item in rules] + extra_move
    keys = [(0, rs.key_in_rule(rng, item)) for item in moved + extra_move for _ in range(20)]
    keys += keys_from("moved_to_wildcard-keys", rules, tables, 600)
    emit(out, "moved_to_wildcard", tables, [rules, version1], keys, reads=False)


def case_long_list(out):
    tables = {0: cfg(0, kt.IPV4, bound=1100), 1: cfg(1, kt.IPV4, bound=1099)}
    rules = []
    for table in range(2):
        for position in range(1100):
            port = 1000 + position
            rules.append(rule(table * 1100 + position, table, kt.IPV4, 0, 0, 0, 0,
                              dport=(port, port), proto=17))
    keys = []
    for table in range(2):
        for port in (2099, 1000, 1549, 999, 2100):
            for proto in (17, 6):
                keys.append((table, rs.make_key(0x0A000001, 0xC0A80001, 5000, port, proto)))
    emit(out, "long_list", tables, [rules], keys,
         stats=["table 0 bound 1100 equals the reads of its longest key",
                "table 1 bound 1099 is one below"])


def case_bound_cases(out):
    rng = random.Random("bound_cases")
    tables = {table: cfg(table, kt.IPV4) for table in range(4)}
    rules = []
    for table in range(4):
        rules += rs.acl_rules(f"bound_cases-{table}", 300, table, 300 * table)
    keys = keys_from("bound_cases-keys", rules, tables, 4000)
    _, _, searcher = preview(tables, rules)
    reads = [searcher.run(table, key, bound=kt.BOUND_MAX)[1] for table, key in keys]
    chosen = []
    bounds = {}
    for table in range(4):
        counts = sorted(reads[position] for position in range(len(keys))
                        if keys[position][0] == table)
        present = set(counts)
        goal = [0, 1, counts[len(counts) // 2], counts[-1] - 1][table]
        pairs = [count for count in present if count + 1 in present]
        if not pairs:
            raise ks.CaseError(f"bound_cases: table {table} has no keys one read apart")
        wanted = min(pairs, key=lambda count: (abs(count - goal), count))
        bounds[table] = wanted
        for position, (key_table, key) in enumerate(keys):
            if key_table == table and reads[position] in (wanted, wanted + 1, wanted + 2):
                chosen.append((key_table, key))
        chosen += [key for key in keys if key[0] == table][:100]
    rng.shuffle(chosen)
    tables = {table: cfg(table, kt.IPV4, bound=bounds[table]) for table in range(4)}
    emit(out, "bound_cases", tables, [rules], chosen,
         stats=[f"table {table} bound {bounds[table]}" for table in range(4)])


def case_node_parity(out):
    tables = {0: cfg(0, kt.IPV4), 1: cfg(1, kt.IPV6)}
    rules = rs.acl_rules("node_parity-4", 500, 0, 0)
    rules += rs.acl_rules("node_parity-6", 200, 1, 500, kt.IPV6)
    keys = keys_from("node_parity-keys", rules, tables, 3000)
    _, model, searcher = preview(tables, rules)
    usage = {0: {}, 1: {}}
    traces = []
    for table, key in keys:
        trace = positive_lengths(searcher, table, key)
        traces.append(trace["nodes"])
        for ptr in set(trace["nodes"]):
            usage[table][ptr] = usage[table].get(ptr, 0) + 1
    ranked4 = sorted(usage[0].items(), key=lambda item: (-item[1], item[0]))
    ranked6 = sorted(usage[1].items(), key=lambda item: (-item[1], item[0]))
    bad4 = [next(ptr for ptr, _ in ranked4[len(ranked4) // 20:] if ptr >> 12 == bank)
            for bank in range(2)]
    bad6 = [ranked6[0][0], ranked6[len(ranked6) // 10][0]]
    faults = {}
    for position, (table, key) in enumerate(keys):
        bad = bad4 if table == 0 else bad6
        if set(bad) & set(traces[position]):
            faults[position] = (0, 0, tables[table].default_action, ks.PARITY)

    def extra(builder, program):
        # Flip the parity of an IPv4 word in each bank and of each word of an IPv6 pair
        program.comment("words committed with wrong parity")
        for ptr in bad4:
            bank, addr = ptr >> 12, ptr & 0xFFF
            program.node(bank, addr, builder.image.banks[bank][addr] ^ 1 << 223)
        for bank, addr in enumerate(bad6):
            program.node(bank, addr, builder.image.banks[bank][addr] ^ 1 << 223)

    emit(out, "node_parity", tables, [rules], keys, extra=extra, faults=faults,
         stats=[f"IPv4 words {bad4[0]:04x} and {bad4[1]:04x} fail parity",
                f"bank-0 word of IPv6 pair {bad6[0]:03x} and bank-1 word of pair "
                f"{bad6[1]:03x} fail parity",
                f"{len(faults)} keys reach them"])


def case_root_parity(out):
    rng = random.Random("root_parity")
    tables = {0: cfg(0, kt.IPV4), 1: cfg(1, kt.IPV6)}
    rules = rs.acl_rules("root_parity-4", 1000, 0, 0)
    rules += rs.acl_rules("root_parity-6", 800, 1, 1000, kt.IPV6)
    keys = keys_from("root_parity-keys", rules, tables, 2000)
    for _ in range(6000):
        keys.append((0, rs.random_key(rng, kt.IPV4)))
    _, model, searcher = preview(tables, rules)
    traces = [positive_lengths(searcher, table, key)["roots"] for table, key in keys]
    same_type = {}
    other_type = {}
    for position, (table, key) in enumerate(keys):
        for k1 in traces[position]:
            entry = model.roots[k1]
            if table == 0 and entry >> 26 & 1:
                target = same_type if entry >> 25 & 1 == 0 else other_type
                target[k1] = target.get(k1, 0) + 1
    bad_same = max(same_type.items(), key=lambda item: (item[1], -item[0]))[0]
    bad_other = max(other_type.items(), key=lambda item: (item[1], -item[0]))[0]
    faults = {}
    for position, (table, key) in enumerate(keys):
        if bad_same in traces[position] or bad_other in traces[position]:
            faults[position] = (0, 0, tables[table].default_action, ks.PARITY)
    keys_kept = []
    kept_faults = {}
    for position, item in enumerate(keys):
        if position in faults or position < 2000:
            if position in faults:
                kept_faults[len(keys_kept)] = faults[position]
            keys_kept.append(item)

    def extra(builder, program):
        # Flip the parity of a root entry of each key type
        program.comment("root entries committed with wrong parity")
        for k1 in (bad_same, bad_other):
            program.root(k1, builder.image.roots[k1] ^ 1 << 27)

    emit(out, "root_parity", tables, [rules], keys_kept, extra=extra, faults=kept_faults,
         stats=[f"root entries {bad_same:03x} (IPv4) and {bad_other:03x} (IPv6, reached "
                "by IPv4 false positives) fail parity", f"{len(kept_faults)} keys reach them"])


def case_full_update(out):
    rng = random.Random("full_update")
    tables = {0: cfg(0, kt.IPV4)}
    rules = rs.acl_rules("full_update", 4096)
    builder, _, _ = preview(tables, rules)
    versions = [rules]
    touched = []
    used = set()
    current = {item.rid: item for item in rules}
    for _ in range(12):
        key = pick_trie(builder, 40, rng, exclude=used)
        used.add(key)
        members = sorted(builder.tries[key].rules)
        picked = rng.sample(members, min(3, len(members)))
        for rid in picked:
            item = current[rid]
            if rng.random() < 0.5:
                item = item._replace(dst=rng.getrandbits(32), dlen=rng.choice([24, 32]))
            current[rid] = modify(rng, kt.clean_rule(item))
            touched.append(current[rid])
            touched.append(builder.rules[rid])
        versions.append(sorted(current.values()))
    keys = keys_from("full_update-keys", rules, tables, 2000)
    keys += [(0, rs.key_in_rule(rng, rng.choice(touched))) for _ in range(2000)]
    emit(out, "full_update", tables, versions, keys, reads=False)


def case_many_tries(out):
    rng = random.Random("many_tries")
    tables = {0: cfg(0, kt.IPV4)}
    lengths = [8, 11, 14, 16, 18, 20, 22, 24, 27, 30]
    rules = []
    bases = [rng.getrandbits(32) for _ in range(150)]
    rid = 0
    for base in bases:
        for position, length in enumerate(sorted(lengths, reverse=True)):
            for copy in range(2):
                port = rng.choice(rs.COMMON_PORTS)
                rules.append(rule(4095 - rid, 0, kt.IPV4, base, length, rng.getrandbits(32),
                                  rng.choice([0, 8, 16]), dport=(port, port), proto=6))
                rid += 1
    keys = []
    for _ in range(2000):
        base = rng.choice(bases)
        keys.append((0, rs.make_key(base ^ rng.getrandbits(2), rng.getrandbits(32), 40000,
                                    rng.choice(rs.COMMON_PORTS), 6)))
    emit(out, "many_tries", tables, [rules], keys,
         stats=["10 nested source prefixes per key, longest prefix lowest priority"])


def with_upper_bits(rng, key):
    """Fill the 96 unused bits above each IPv4 address of key, never with zeros."""
    modes = ["random", "random", "mapped", "mapped", "ones", "lowest", "highest", "single"]
    fields = []
    for _ in range(2):
        mode = rng.choice(modes)
        if mode == "random":
            upper = rng.getrandbits(96) or 1
        elif mode == "mapped":
            upper = 0xFFFF
        elif mode == "ones":
            upper = (1 << 96) - 1
        elif mode == "lowest":
            upper = 1
        elif mode == "highest":
            upper = 1 << 95
        else:
            upper = 1 << rng.randrange(96)
        fields.append(upper << 32)
    low = key & ~((1 << 128) - 1 << 168) & ~((1 << 128) - 1 << 40)
    src, dst = key >> 168 & 0xFFFFFFFF, key >> 40 & 0xFFFFFFFF
    return low | (fields[0] | src) << 168 | (fields[1] | dst) << 40


def edge_rules(rng, table, count):
    """Rules with /1 and /32 source prefixes crossed with /32 and /1 destinations."""
    rules = []
    for position in range(count):
        slen, dlen = [(1, 32), (32, 1), (1, 1), (32, 32), (1, 0), (0, 1), (0, 32)][position % 7]
        dport = ANY if rng.random() < 0.5 else (rng.choice(rs.COMMON_PORTS),) * 2
        rules.append(rule(position, table, kt.IPV4, rng.getrandbits(32), slen,
                          rng.getrandbits(32), dlen, dport=dport,
                          proto=None if dport == ANY else rs.PROTO_TCP))
    return rules


def interleave(rng, ordered, extra, first_id):
    """Insert extra rules at random ranks of ordered, then number them from first_id."""
    merged = list(ordered)
    for item in extra:
        merged.insert(rng.randrange(len(merged) + 1), item)
    return [item._replace(rid=first_id + rank) for rank, item in enumerate(merged)]


def case_ipv4_upper_bits(out):
    rng = random.Random("ipv4_upper_bits")
    tables = {table: cfg(table, kt.IPV4) for table in (1, 2, 4, 6)}

    # Nest source prefixes of every length in table 1
    nested = []
    for _ in range(4):
        base = rng.getrandbits(32)
        for length in range(1, 33):
            dport = ANY if rng.random() < 0.4 else (rng.choice(rs.COMMON_PORTS),) * 2
            nested.append(rule(0, 1, kt.IPV4, base, length, rng.getrandbits(32),
                               rng.choice([0, 1, 16, 24, 32]), dport=dport,
                               proto=None if dport == ANY else rs.PROTO_TCP))
    rng.shuffle(nested)
    rules = [item._replace(rid=position) for position, item in enumerate(nested)]

    # Fill the other tables with ACL, random and edge-length rules
    acl = rs.acl_rules("ipv4_upper_bits-2", 300, 2, 0)
    rules += interleave(rng, acl, edge_rules(rng, 2, 42), 200)
    rules += rs.random_rules("ipv4_upper_bits-4", 200, 4, 600)
    rules += interleave(rng, [], edge_rules(rng, 6, 49), 900)
    lengths = {item.slen for item in rules if item.table == 1}
    if lengths != set(range(1, 33)):
        raise ks.CaseError("ipv4_upper_bits: table 1 lacks a source length")

    # Draw keys and set their upper bits
    plain = keys_from("ipv4_upper_bits-keys", rules, tables, 1200)
    for item in rules:
        if item.table in (1, 6) or item.slen in (1, 32) or item.dlen in (1, 32):
            plain += [(item.table, rs.key_in_rule(rng, item)) for _ in range(2)]
    keys = [(table, with_upper_bits(rng, key)) for table, key in plain]

    # Count the hits that a leak into the prefix compare would change
    index = ks.FieldIndex(rules)
    prefixed = 0
    for table, key in keys:
        if key >> 200 & (1 << 96) - 1 == 0 or key >> 72 & (1 << 96) - 1 == 0:
            raise ks.CaseError("ipv4_upper_bits: a key has zero upper bits")
        found = index.search(table, key, kt.IPV4)
        if found is not None and (found.slen or found.dlen):
            prefixed += 1
    if prefixed < len(keys) // 3:
        raise ks.CaseError(f"ipv4_upper_bits: only {prefixed} keys hit a prefixed rule")
    emit(out, "ipv4_upper_bits", tables, [rules], keys,
         stats=[f"{len(keys)} keys, every one with non-zero upper bits in both addresses",
                f"{prefixed} keys hit a rule with a source or destination prefix",
                "table 1 enables all 32 source lengths"])


def trie_nodes(builder, key):
    """Return (node, depth, path, floor) for every node of a placed trie.

    floor is the highest rule ID that a rule added at or below the node must
    exceed: the trie's threshold and every priority rule from the root down
    to the node.
    """
    trie = builder.tries[key]
    width = kt.WIDTH[trie.ktype]
    root = kt.build_trie(list(trie.rules.values()), width)
    nodes = []

    def walk(node, depth, path, floor):
        if node is None:
            return
        if node.prio:
            floor = max(floor, node.rules[0].rid)
        nodes.append((node, depth, path, floor))
        walk(node.left, depth + 1, path << 1, floor)
        walk(node.right, depth + 1, path << 1 | 1, floor)

    walk(root, 0, 0, trie.threshold())
    return nodes


def subtree_rules(node):
    found = []
    pending = [node]
    while pending:
        item = pending.pop()
        if item is not None:
            found += item.rules
            pending += [item.left, item.right]
    return found


def free_ids(rng, used, floor, count=1, ceiling=4095):
    """Return count unused rule IDs above floor, drawn from the lowest 64 free."""
    choices = [rid for rid in range(floor + 1, ceiling + 1) if rid not in used]
    if len(choices) < count:
        return None
    return rng.sample(choices[:64], count)


def rule_under(rng, model_rule, rid, depth, path, width):
    """A new rule of model_rule's source prefix whose destination lies under path."""
    dlen = rng.randint(depth, width)
    dst = path << (width - depth) | rng.getrandbits(width - depth) if depth < width else path
    port = rng.choice(rs.COMMON_PORTS)
    return kt.clean_rule(model_rule._replace(
        rid=rid, dst=dst, dlen=dlen, dplo=port, dphi=port, proto=rs.PROTO_TCP, pany=0,
        action=rng.getrandbits(16)))


def node_publish_step(rng, builder, kind, trie_key, current, deep):
    """Return the new rule list, the rules to draw keys from, and the rule ID and
    depth of the word to rewrite.

    The change is shaped so that it publishes by rewriting one pointer of an
    existing word: a list insert or delete rewrites the word ahead of it, and
    a subtree replaced, grafted or pruned rewrites its parent's child pointer.
    """
    trie = builder.tries[trie_key]
    width = kt.WIDTH[trie.ktype]
    used = set(current)
    nodes = [item for item in trie_nodes(builder, trie_key) if (item[1] > 0) == deep]
    rng.shuffle(nodes)
    rules = dict(current)

    if kind in ("list_middle", "list_tail", "list_delete"):
        for node, depth, _, floor in nodes:
            if node.prio or (kind != "list_tail" and len(node.rules) < 2):
                continue
            members = node.rules
            if kind == "list_delete":
                position = rng.randrange(1, len(members))
                gone = members[position]
                del rules[gone.rid]
                return rules, [gone], members[position - 1].rid, depth
            position = rng.randrange(len(members) - 1) if kind == "list_middle" else -1
            after = members[position]
            ceiling = members[position + 1].rid - 1 if kind == "list_middle" else 4095
            rid = free_ids(rng, used, max(after.rid, floor), 1, ceiling)
            if rid is None:
                continue
            rid = rid[0]
            port = rng.choice(rs.COMMON_PORTS)
            added = after._replace(rid=rid, dplo=port, dphi=port, proto=rs.PROTO_UDP, pany=0,
                                   action=rng.getrandbits(16))
            rules[rid] = added
            return rules, [added, after], after.rid, depth
    for node, depth, path, floor in nodes:
        if depth >= width:
            continue
        for side, child in ((0, node.left), (1, node.right)):
            child_path = path << 1 | side
            if kind == "subtree_graft" and child is None:
                ids = free_ids(rng, used, floor, 2)
                if ids is None:
                    continue
                added = [rule_under(rng, node.rules[0], rid, depth + 1, child_path, width)
                         for rid in ids]
                for item in added:
                    rules[item.rid] = item
                return rules, added, node.rules[0].rid, depth
            if child is None:
                continue
            below = subtree_rules(child)
            if kind == "subtree_prune" and trie.threshold() not in {item.rid for item in below}:
                for item in below:
                    del rules[item.rid]
                return rules, below, node.rules[0].rid, depth
            ids = free_ids(rng, used, floor)
            if kind == "subtree_replace" and len(below) >= 3 and ids is not None:
                changed = [child.rules[0]] + rng.sample(below[1:], min(2, len(below) - 1))
                for item in changed:
                    rules[item.rid] = modify(rng, item)
                added = rule_under(rng, below[0], ids[0], depth + 1, child_path, width)
                rules[added.rid] = added
                draw = below + [added] + [rules[item.rid] for item in changed]
                return rules, draw, node.rules[0].rid, depth
    return None


def list_groups(rng, table, ktype, first_id, groups, depth):
    """Groups of depth + 4 rules on one source prefix and one destination prefix.

    The priority nodes above the destination prefix take depth rules of a
    group, which leaves a list of four at that depth.
    """
    width = kt.WIDTH[ktype]
    rules = []
    for _ in range(groups):
        src, dst = rng.getrandbits(width), rng.getrandbits(width)
        ports = rng.sample(rs.COMMON_PORTS, depth + 4)
        for port in ports:
            rules.append(rule(first_id + len(rules), table, ktype, src, width * 3 // 4, dst,
                              depth, dport=(port, port), proto=rs.PROTO_TCP))
    return rules


def node_publish_case(out, name, ktype, table, count, plan):
    """Updates of one table that each publish by a node commit, under traffic.

    The updates come back to the same few tries where they can, and most keys
    are drawn inside the rules of those tries, so that the lookups in flight
    across each publish are likely to walk the word it rewrites.
    """
    rng = random.Random(name)
    tables = {table: cfg(table, ktype)}
    rules = rs.acl_rules(name, count, table, 0, ktype)
    rules = renumber(rules + list_groups(rng, table, ktype, count, 4, 6), 4, 4)
    builder, program, _ = kt.build_program(tables, [rules])
    versions = [rules]
    touched = []
    anchors = []
    used_tries = []
    current = {item.rid: item for item in rules}
    for number, kind in enumerate(plan, 1):
        pool = [key for key, trie in builder.tries.items()
                if len(trie.rules) >= 6 and (key[0] == "wild") == kind.startswith("wild_")]
        pool.sort(key=lambda key: -len(builder.tries[key].rules))
        largest = pool[:8]
        rng.shuffle(largest)
        candidates = [key for key in used_tries if key in pool]
        candidates += [key for key in largest + pool[8:] if key not in used_tries]
        deep = not kind.startswith(("wild_", "top_"))
        step = None
        for trie_key in candidates:
            step = node_publish_step(rng, builder, kind.split("_", 1)[1] if not deep else kind,
                                     trie_key, current, deep)
            if step is not None:
                break
        if step is None:
            raise ks.CaseError(f"{name}: no trie admits a {kind} update")
        if trie_key not in used_tries:
            used_tries.append(trie_key)
        touched += builder.tries[trie_key].rules.values()
        current, draw, anchor_rid, depth = step
        versions.append(sorted(current.values()))
        report = builder.update(versions[-1], number, program, "node")
        if report["anchor"][0] != anchor_rid:
            raise ks.CaseError(f"{name}: {kind} publishes at rule {report['anchor'][0]:#x}, "
                               f"not at {anchor_rid:#x}")
        anchors.append(f"update {number}: {kind} in trie {trie_key[0]} {trie_key[1]:#x}, "
                       f"one pointer of rule {anchor_rid:#x} at depth {depth} rewritten")
        touched += draw

    keys = keys_from(f"{name}-keys", rules, tables, 400)
    keys += [(table, rs.key_in_rule(rng, rng.choice(touched))) for _ in range(1600)]
    rng.shuffle(keys)
    emit(out, name, tables, versions, keys, reads=False,
         forms={number: "node" for number in range(1, len(versions))},
         stats=anchors + [f"{len(used_tries)} tries updated"])


NODE_PUBLISH_PLAN = ["list_middle", "list_tail", "list_delete", "subtree_replace",
                     "subtree_graft", "subtree_prune", "top_list_middle"]


def case_update_node_publish_v4(out):
    node_publish_case(out, "update_node_publish_v4", kt.IPV4, 0, 960,
                      NODE_PUBLISH_PLAN + ["wild_list_tail"])


def case_update_node_publish_v6(out):
    node_publish_case(out, "update_node_publish_v6", kt.IPV6, 1, 600, NODE_PUBLISH_PLAN)


def filter_stats(builder, searcher, keys, tables):
    """Filter fill and the false-positive rate over the probes of absent prefixes."""
    ones = [sum(bin(word).count("1") for word in builder.image.filter[half * 128:
                                                                     half * 128 + 128])
            for half in range(2)]
    probes = 0
    false = 0
    for table, key in keys:
        settings = searcher.model.settings[table]
        width = kt.WIDTH[settings.ktype]
        src = ks.split_key(key, settings.ktype)[0]
        vector = settings.length_vector()
        for length in range(width, 0, -1):
            if not vector >> length & 1:
                continue
            masked = src & kt.prefix_mask(length, width)
            if (table, length, masked) in builder.prefix_count:
                continue
            probes += 1
            k1, k2 = ks.hash_key(table, settings.ktype, src, length)
            model = searcher.model
            if (model.filter[k1 >> 5] >> (k1 & 31) & 1
                    and model.filter[128 + (k2 >> 5)] >> (k2 & 31) & 1):
                false += 1
    lengths = bin(searcher.model.settings[0].length_vector()).count("1")
    return [f"prefixes {len(builder.prefix_count)}, enabled lengths {lengths}",
            f"filter fill k1 half {ones[0]}/4096 ({100 * ones[0] / 4096:.1f}%), "
            f"k2 half {ones[1]}/4096 ({100 * ones[1] / 4096:.1f}%)",
            f"false positives {false}/{probes} probes of absent prefixes "
            f"({100 * false / max(probes, 1):.2f}%)"]


def big_case(out, name, ktype, count, lengths=None):
    tables = {0: cfg(0, ktype)}
    rules = rs.acl_rules(name, count, 0, 0, ktype, lengths)
    keys = keys_from(f"{name}-keys", rules, tables, 20000)
    builder, _, searcher = preview(tables, rules)
    stats = filter_stats(builder, searcher, keys, tables)
    emit(out, name, tables, [rules], keys, stats=stats)
    for line in stats:
        print(f"    {line}", flush=True)


def case_acl4k(out):
    big_case(out, "acl4k", kt.IPV4, 4096)


def case_acl4k_len16(out):
    big_case(out, "acl4k_len16", kt.IPV4, 4096, rs.spread_lengths(16, 32))


def case_acl4k_len24(out):
    big_case(out, "acl4k_len24", kt.IPV4, 4096, rs.spread_lengths(24, 32))


def case_acl4k_len25(out):
    big_case(out, "acl4k_len25", kt.IPV4, 4096, rs.spread_lengths(25, 32))


def case_acl4k_len26(out):
    big_case(out, "acl4k_len26", kt.IPV4, 4096, rs.spread_lengths(26, 32))


def case_acl4k_len27(out):
    big_case(out, "acl4k_len27", kt.IPV4, 4096, rs.spread_lengths(27, 32))


def case_acl4k_len28(out):
    big_case(out, "acl4k_len28", kt.IPV4, 4096, rs.spread_lengths(28, 32))


def case_acl4k_len32(out):
    big_case(out, "acl4k_len32", kt.IPV4, 4096, rs.spread_lengths(32, 32))


def case_ipv6_2k(out):
    big_case(out, "ipv6_2k", kt.IPV6, 2048)


def latency_case(out, name, ktype, target_length):
    """One rule per source length, and keys whose only positive is target_length."""
    rng = random.Random(name)
    width = kt.WIDTH[ktype]
    tables = {0: cfg(0, ktype)}
    while True:
        key_src = rng.getrandbits(width)
        rules = []
        for length in range(1, width + 1):
            src = rng.getrandbits(width)
            if length == target_length:
                src = key_src
            else:
                while not (src ^ key_src) & kt.prefix_mask(length, width):
                    src = rng.getrandbits(width)
            rules.append(rule(length, 0, ktype, src, length, rng.getrandbits(width),
                              rng.choice([0, 8, width])))
        _, model, searcher = preview(tables, rules)
        keys = []
        for _ in range(64):
            src = key_src ^ (rng.getrandbits(width - target_length) if rng.random() < 0.7
                             else 0)
            key = rs.make_key(src, rng.getrandbits(width), 1000, 80, 6)
            trace = positive_lengths(searcher, 0, key)
            if [length for length, _ in trace["positive"]] == [target_length]:
                keys.append((0, key))
        if len(keys) >= 16:
            break
    emit(out, name, tables, [rules], keys[:16],
         stats=[f"all {width} source lengths enabled, only positive at length "
                f"{target_length}"])


def case_latency_ipv4_32(out):
    latency_case(out, "latency_ipv4_32", kt.IPV4, 2)


def case_latency_ipv6_128(out):
    latency_case(out, "latency_ipv6_128", kt.IPV6, 3)


# CRC bits that pick the filter bank of k1 and of k2
BANK_CRC_BITS = (10, 11, 30, 31)
WINDOW_ROWS = 4


class FilterTiming:
    """Idle-engine timing of one key's probes in the filter window.

    The hash unit offers one group of four probes a cycle while a window row
    is free. Each half grants every bank to its oldest waiting probe, and the
    group being accepted takes the banks left idle. A bank holds 32 words of
    its half, so the bank of an index is k[11:10]. The head row retires its
    probes in lane order in the cycle their reads return. Result latency
    follows the retirement of the positive probe by a fixed number of cycles.
    """

    def __init__(self, table, top, ktype=kt.IPV6):
        self.width = kt.WIDTH[ktype]
        size = self.width // 8
        self.lengths = list(range(top, 0, -1))
        empty = zlib.crc32(bytes(size + 2))
        self.base = {}
        self.masks = {}
        self.change = {}

        # Hash every length with a zero address
        for length in self.lengths:
            crc = zlib.crc32(bytes([table]) + bytes(size) + bytes([length]))
            self.base[length] = self.bank_pair(crc)

        # Find the bank bits that each address bit flips
        rows = [0] * len(BANK_CRC_BITS)
        for bit in range(self.width):
            crc = zlib.crc32(bytes(1) + (1 << bit).to_bytes(size, "big") + bytes(1)) ^ empty
            self.change[bit] = self.bank_pair(crc)
            for position, crc_bit in enumerate(BANK_CRC_BITS):
                rows[position] |= (crc >> crc_bit & 1) << bit
        for length in self.lengths:
            self.masks[length] = [row & kt.prefix_mask(length, self.width) for row in rows]

    @staticmethod
    def bank_pair(crc):
        bits = [crc >> crc_bit & 1 for crc_bit in BANK_CRC_BITS]
        return bits[0] | bits[1] << 1, bits[2] | bits[3] << 1

    def banks(self, src, length):
        low, high = self.base[length]
        parity = [(src & mask).bit_count() & 1 for mask in self.masks[length]]
        return low ^ (parity[0] | parity[1] << 1), high ^ (parity[2] | parity[3] << 1)

    def probe_banks(self, src):
        return [self.banks(src, length) for length in self.lengths]

    @staticmethod
    def retire(probes, target, first=4):
        """Cycle at which probe target retires, the first group offered in cycle 0.

        probes lists (k1 bank, k2 bank) in issue order. The first group holds
        first probes and every later one four.
        """
        starts = [0] + list(range(first, len(probes), 4))
        ends = starts[1:] + [len(probes)]
        low_done = [0] * len(probes)
        high_done = [0] * len(probes)
        cycle = 0
        entered = 0
        head = 0
        lane = 0
        while True:

            # Grant each bank to the oldest probe that waits for it
            low_busy = 0
            high_busy = 0
            for row in range(head, entered):
                for index in range(starts[row], ends[row]):
                    low, high = probes[index]
                    if not low_done[index] and not low_busy >> low & 1:
                        low_busy |= 1 << low
                        low_done[index] = cycle + 1
                    if not high_done[index] and not high_busy >> high & 1:
                        high_busy |= 1 << high
                        high_done[index] = cycle + 1

            # Retire the head row in lane order
            if head < entered:
                while starts[head] + lane < ends[head]:
                    index = starts[head] + lane
                    if not (0 < low_done[index] <= cycle and 0 < high_done[index] <= cycle):
                        break
                    if index == target:
                        return cycle
                    lane += 1
                if starts[head] + lane == ends[head]:
                    head += 1
                    lane = 0

            # Accept the next group into a free row
            if entered < len(starts) and entered <= cycle and entered - head < WINDOW_ROWS:
                for index in range(starts[entered], ends[entered]):
                    low, high = probes[index]
                    if not low_busy >> low & 1:
                        low_busy |= 1 << low
                        low_done[index] = cycle + 1
                    if not high_busy >> high & 1:
                        high_busy |= 1 << high
                        high_done[index] = cycle + 1
                entered += 1
            cycle += 1

    def estimate(self, src, rule_length):
        return self.retire(self.probe_banks(src), self.lengths.index(rule_length))

    def slow_sources(self, rng, prefix, rule_length, beam_width, count):
        """Search source addresses whose positive probe retires late.

        Bit W - 1 - L of a W-bit address first enters the hash at length
        L + 1, so the lengths are decided from the rule's length upwards, two
        choices each. The search keeps the beam_width best address prefixes,
        ranked by the retirement of the positive probe over the lengths
        decided so far.
        """
        top = len(self.lengths)
        beam = [(prefix, [self.banks(prefix, rule_length - step)
                          for step in range(rule_length)])]
        for length in range(rule_length + 1, top + 1):
            bit = self.width - length
            flip_low, flip_high = self.change[bit]
            first = min(4 - (top - length) % 4, length)

            # Rank both values of the new address bit
            ranked = []
            for src, tail in beam:
                low, high = self.banks(src, length)
                for choice, pair in ((src, (low, high)),
                                     (src | 1 << bit, (low ^ flip_low, high ^ flip_high))):
                    probes = [pair] + tail
                    ranked.append((self.retire(probes, length - rule_length, first),
                                   rng.random(), choice, probes))
            ranked.sort(key=lambda item: (-item[0], item[1]))
            beam = [(src, probes) for _, _, src, probes in ranked[:beam_width]]
        below = (1 << (self.width - top)) - 1
        return [src | rng.getrandbits(self.width) & below for src, _ in beam[:count]]


def enable_lengths(table, top):
    """Return a load step that enables source lengths 1 to top of table."""
    vector = (1 << top + 1) - 2

    def extra(builder, program):
        program.comment(f"enable lengths 1 to {top}")
        builder.image.settings[table].lengths = vector
        for index in range(5):
            program.table_reg(table, kt.TBL_LENGTH0 + 4 * index,
                              vector >> 32 * index & 0xFFFFFFFF)

    return extra


def retire_stats(timing, rule_length, groups):
    """Return the latest estimated retirement of the positive probe in each key group."""
    stats = []
    for label, group in groups:
        if group:
            latest = max(timing.estimate(src, rule_length) for src in group)
            stats.append(f"{len(group)} {label} keys, positive retires by filter cycle {latest}")
    return stats


def one_rule_latency_case(out, name, top, rule_length, random_count, slow_count, beam_width):
    """One IPv6 rule in table 2 with lengths 1 to top enabled.

    Every key has the rule's prefix, and its only positive probe is the
    rule's length. The random keys come first, then the slowest keys that the
    filter timing search finds.
    """
    rng = random.Random(name)
    table = 2
    tables = {table: cfg(table, kt.IPV6, bound=100)}
    prefix = rng.getrandbits(128) & kt.prefix_mask(rule_length, 128)
    rules = [rule(5, table, kt.IPV6, prefix, rule_length, 0, 0, action=0x1234)]
    extra = enable_lengths(table, top)
    _, _, searcher = preview(tables, rules, extra)

    def one_positive(src):
        key = rs.make_key(src, rng.getrandbits(128), 1000, 80, 6)
        trace = positive_lengths(searcher, table, key)
        return key if [length for length, _ in trace["positive"]] == [rule_length] else None

    # Draw random keys, then search slow ones
    sources = []
    keys = []
    while len(keys) < random_count:
        src = prefix | rng.getrandbits(128 - rule_length)
        key = one_positive(src)
        if key is not None:
            sources.append(src)
            keys.append((table, key))
    timing = FilterTiming(table, top)
    slow = []
    if slow_count:
        slow = timing.slow_sources(rng, prefix, rule_length, beam_width, slow_count)
    for src in slow:
        key = one_positive(src)
        if key is None:
            raise ks.CaseError(f"{name}: searched source {src:032x} has another positive")
        keys.append((table, key))

    # Record the estimated retirement of the positive probe
    stats = [f"lengths 1 to {top} enabled, one rule at length {rule_length}"]
    stats += retire_stats(timing, rule_length, (("random", sources), ("searched", slow)))
    emit(out, name, tables, [rules], keys, extra=extra, stats=stats)


def case_latency_ipv6_len49(out):
    one_rule_latency_case(out, "latency_ipv6_len49", 49, 1, 2000, 16, 1000)


def case_latency_ipv6_len50(out):
    one_rule_latency_case(out, "latency_ipv6_len50", 50, 1, 2000, 16, 1000)


def case_latency_ipv6_len128(out):
    one_rule_latency_case(out, "latency_ipv6_len128", 128, 3, 2000, 16, 100)


def path_latency_case(out, name, ktype, top, depths, wildcard_depth, random_count, slow_count,
                      beam_width):
    """Eight rules on one destination path, spread over the tries of one lookup.

    Lengths 1 to top are enabled in table 1 (IPv4) or 2 (IPv6). depths gives
    the node count of each source-prefix trie, longest prefix first, under
    nested prefixes of lengths len(depths) down to 1, and wildcard_depth that
    of the wildcard trie. Each node holds one ordinary rule, and only the last
    rule read matches the keys, so the best match stays empty and every trie
    is searched. Every key must have positive probes at exactly those lengths,
    read all eight nodes and return the last rule. The random keys come
    first, then the keys whose first positive probe retires latest in the
    filter timing search.
    """
    rng = random.Random(name)
    width = kt.WIDTH[ktype]
    table = 1 if ktype == kt.IPV4 else 2
    tables = {table: cfg(table, ktype, bound=100)}
    lengths = list(range(len(depths), 0, -1))

    # Draw nested source prefixes with distinct k1 values
    while True:
        prefix = rng.getrandbits(width) & kt.prefix_mask(len(depths), width)
        hashes = [kt.hash_prefix(table, ktype, prefix, length) for length in lengths]
        if len({k1 for k1, _ in hashes}) == len(hashes):
            break
    dst = rng.getrandbits(width)

    # Place one rule per node, matching the keys only in the last one
    tries = [("k1", k1) for k1, _ in hashes]
    groups = list(zip(lengths, depths))
    if wildcard_depth:
        tries.append(("wild", table))
        groups.append((0, wildcard_depth))
    total = sum(count for _, count in groups)
    rules = []
    for length, count in groups:
        for depth in range(count):
            index = len(rules)
            port = 80 if index == total - 1 else 1000 + index
            rules.append(rule(10 + index, table, ktype, prefix, length, dst, depth,
                              dport=(port, port)))
    extra = enable_lengths(table, top)
    builder, model, searcher = preview(tables, rules, extra)

    # Check each trie for single-rule nodes and its root entry or WILDCARD value
    if sorted(builder.tries) != sorted(tries):
        raise ks.CaseError(f"{name}: the rules are not in the {len(tries)} tries expected")
    owner = {}
    for key, (_, count) in zip(tries, groups):
        trie = builder.tries[key]
        if len(trie.words) != count:
            raise ks.CaseError(f"{name}: trie {key[0]} {key[1]:03x} has {len(trie.words)} "
                               f"nodes, not {count}")
        for ptr in trie.words:
            fields = searcher.node(ktype, ptr)
            if fields[3] or fields[0] & 0xFFF != kt.NULL_ADDR:
                raise ks.CaseError(f"{name}: node {ptr:04x} is not one ordinary rule")
            owner[ptr & 0xFFF if ktype == kt.IPV6 else ptr] = key
        entry = model.roots[key[1]] if key[0] == "k1" else model.settings[table].wildcard
        if entry >> 12 & 0x1FFF != trie.root:
            raise ks.CaseError(f"{name}: trie {key[0]} {key[1]:03x} is not published")
    if not wildcard_depth and model.settings[table].wildcard:
        raise ks.CaseError(f"{name}: WILDCARD is set")

    # Check that the filter holds the prefixes alone
    filter_set = {(word, bit) for word, value in enumerate(model.filter)
                  for bit in range(32) if value >> bit & 1}
    prefix_bits = {bit for k1, k2 in hashes for bit in kt.filter_bits(k1, k2)}
    if filter_set != prefix_bits:
        raise ks.CaseError(f"{name}: {len(filter_set)} filter bits set, not the prefixes' "
                           f"{len(prefix_bits)}")

    positives = [(length, k1) for length, (k1, _) in zip(lengths, hashes)]
    visits = [(key, count) for key, (_, count) in zip(tries, groups)]
    last = (1, rules[-1].rid, rules[-1].action, ks.OK)

    def path_key(src, redraw=False):
        key = rs.make_key(src, dst, 1000, 80, 6)
        trace = {}
        result, reads = searcher.run(table, key, trace=trace)
        if redraw and trace["positive"] != positives:
            return None
        seen = []
        for ptr in trace["nodes"]:
            if seen and seen[-1][0] == owner.get(ptr):
                seen[-1] = (seen[-1][0], seen[-1][1] + 1)
            else:
                seen.append((owner.get(ptr), 1))
        if trace["positive"] != positives or reads != total or seen != visits or result != last:
            found = [length for length, _ in trace["positive"]]
            split = "+".join(str(count) for _, count in seen)
            raise ks.CaseError(f"{name}: source {src:x} has positive lengths {found}, "
                               f"{reads} node reads ({split}) and result {result}")
        return table, key

    # Draw random keys, again where a false positive adds a probe
    sources = []
    keys = []
    while len(keys) < random_count:
        src = prefix | rng.getrandbits(width - len(depths))
        key = path_key(src, redraw=True)
        if key is not None:
            sources.append(src)
            keys.append(key)

    # Search slow keys for the first positive length
    timing = FilterTiming(table, top, ktype)
    slow = []
    if slow_count:
        slow = timing.slow_sources(rng, prefix, len(depths), beam_width, slow_count)
    keys += [path_key(src) for src in slow]

    # Record the estimated retirement of the first positive probe
    stats = [f"lengths 1 to {top} enabled, eight nodes read on one path"]
    if len(tries) > 1:
        split = "+".join(str(count) for _, count in groups)
        wildcard = " and the wildcard trie" if wildcard_depth else ""
        stats.append(f"{split} node reads over positive lengths {len(depths)} to 1{wildcard}")
    stats += retire_stats(timing, len(depths), (("random", sources), ("searched", slow)))
    emit(out, name, tables, [rules], keys, extra=extra, stats=stats)


def deep_latency_case(out, name, ktype, top, random_count=2000, slow_count=16,
                      beam_width=1000):
    """All eight nodes in one trie, under a length-1 source prefix."""
    path_latency_case(out, name, ktype, top, (8,), 0, random_count, slow_count, beam_width)


def multi_latency_case(out, name, ktype, top, random_count=2000, slow_count=16,
                       beam_width=1000):
    """Eight nodes over four source-prefix tries and the wildcard trie.

    The reads split 2+2+1+1+2. Every change of trie costs the walk one more
    cycle than a read within a trie, and the first trie waits only for the
    length-4 probe, so the keys are searched for a late length-4 probe.
    """
    path_latency_case(out, name, ktype, top, (2, 2, 1, 1), 2, random_count, slow_count,
                      beam_width)


def case_latency_deep_ipv4_26(out):
    deep_latency_case(out, "latency_deep_ipv4_26", kt.IPV4, 26)


def case_latency_deep_ipv4_27(out):
    deep_latency_case(out, "latency_deep_ipv4_27", kt.IPV4, 27)


def case_latency_deep_ipv4_32(out):
    deep_latency_case(out, "latency_deep_ipv4_32", kt.IPV4, 32)


def case_latency_deep_ipv6_33(out):
    deep_latency_case(out, "latency_deep_ipv6_33", kt.IPV6, 33)


def case_latency_deep_ipv6_34(out):
    deep_latency_case(out, "latency_deep_ipv6_34", kt.IPV6, 34)


def case_latency_deep_ipv6_128(out):
    deep_latency_case(out, "latency_deep_ipv6_128", kt.IPV6, 128, beam_width=100)


def case_latency_multi_ipv4_25(out):
    multi_latency_case(out, "latency_multi_ipv4_25", kt.IPV4, 25)


def case_latency_multi_ipv4_26(out):
    multi_latency_case(out, "latency_multi_ipv4_26", kt.IPV4, 26)


def case_latency_multi_ipv4_32(out):
    multi_latency_case(out, "latency_multi_ipv4_32", kt.IPV4, 32)


def case_latency_multi_ipv6_29(out):
    multi_latency_case(out, "latency_multi_ipv6_29", kt.IPV6, 29)


def case_latency_multi_ipv6_30(out):
    multi_latency_case(out, "latency_multi_ipv6_30", kt.IPV6, 30)


def case_latency_multi_ipv6_128(out):
    multi_latency_case(out, "latency_multi_ipv6_128", kt.IPV6, 128, beam_width=100)


CASES = {
    "example13": case_example13,
    "ipv4_random_1k": case_ipv4_random_1k,
    "ipv6_random": case_ipv6_random,
    "tables8_mix": case_tables8_mix,
    "k1_collision": case_k1_collision,
    "false_positive": case_false_positive,
    "visited_full": case_visited_full,
    "commit_in_flight": case_commit_in_flight,
    "back_to_back_publish": case_back_to_back_publish,
    "wildcard_key_type": case_wildcard_key_type,
    "type_mismatch_k1": case_type_mismatch_k1,
    "moved_to_wildcard": case_moved_to_wildcard,
    "long_list": case_long_list,
    "bound_cases": case_bound_cases,
    "node_parity": case_node_parity,
    "root_parity": case_root_parity,
    "full_update": case_full_update,
    "many_tries": case_many_tries,
    "ipv4_upper_bits": case_ipv4_upper_bits,
    "update_node_publish_v4": case_update_node_publish_v4,
    "update_node_publish_v6": case_update_node_publish_v6,
    "acl4k": case_acl4k,
    "acl4k_len16": case_acl4k_len16,
    "acl4k_len24": case_acl4k_len24,
    "acl4k_len25": case_acl4k_len25,
    "acl4k_len26": case_acl4k_len26,
    "acl4k_len27": case_acl4k_len27,
    "acl4k_len28": case_acl4k_len28,
    "acl4k_len32": case_acl4k_len32,
    "ipv6_2k": case_ipv6_2k,
    "latency_ipv4_32": case_latency_ipv4_32,
    "latency_ipv6_128": case_latency_ipv6_128,
    "latency_ipv6_len49": case_latency_ipv6_len49,
    "latency_ipv6_len50": case_latency_ipv6_len50,
    "latency_ipv6_len128": case_latency_ipv6_len128,
    "latency_deep_ipv4_26": case_latency_deep_ipv4_26,
    "latency_deep_ipv4_27": case_latency_deep_ipv4_27,
    "latency_deep_ipv4_32": case_latency_deep_ipv4_32,
    "latency_deep_ipv6_33": case_latency_deep_ipv6_33,
    "latency_deep_ipv6_34": case_latency_deep_ipv6_34,
    "latency_deep_ipv6_128": case_latency_deep_ipv6_128,
    "latency_multi_ipv4_25": case_latency_multi_ipv4_25,
    "latency_multi_ipv4_26": case_latency_multi_ipv4_26,
    "latency_multi_ipv4_32": case_latency_multi_ipv4_32,
    "latency_multi_ipv6_29": case_latency_multi_ipv6_29,
    "latency_multi_ipv6_30": case_latency_multi_ipv6_30,
    "latency_multi_ipv6_128": case_latency_multi_ipv6_128,
}


def case_node_parity_bank0(out):
    tables = {0: cfg(0, kt.IPV4)}
    rules = rs.acl_rules("node_parity_bank0", 500, 0, 0)
    keys = keys_from("node_parity_bank0-keys", rules, tables, 1500)
    _, model, searcher = preview(tables, rules)
    traces = [positive_lengths(searcher, table, key)["nodes"] for table, key in keys]

    # Corrupt one busy bank-0 word, which is then the only word that fails parity
    usage = {}
    for trace in traces:
        for ptr in set(trace):
            if ptr >> 12 == 0:
                usage[ptr] = usage.get(ptr, 0) + 1
    ranked = sorted(usage.items(), key=lambda item: (-item[1], item[0]))
    bad = ranked[len(ranked) // 20][0]
    faults = {position: (0, 0, tables[0].default_action, ks.PARITY)
              for position, trace in enumerate(traces) if bad in trace}

    def extra(builder, program):
        program.comment("bank-0 word committed with wrong parity")
        program.node(0, bad, builder.image.banks[0][bad] ^ 1 << 223)

    emit(out, "node_parity_bank0", tables, [rules], keys, extra=extra, faults=faults,
         stats=[f"IPv4 word {bad:04x} fails parity", f"{len(faults)} keys reach it"])


def case_deep_trie(out):
    rng = random.Random("deep_trie")
    tables = {0: cfg(0, kt.IPV4), 1: cfg(1, kt.IPV6)}
    rules, keys = [], []
    for table, ktype in ((0, kt.IPV4), (1, kt.IPV6)):
        width = kt.WIDTH[ktype]
        src, dst = rng.getrandbits(width), rng.getrandbits(width)

        # One rule per destination length on one path, so every depth holds a list
        first_id = len(rules)
        for length in range(width + 1):
            rules.append(rule(first_id + width - length, table, ktype, src, width // 2, dst,
                              length))

        # Keys that leave the path at every depth, down to the leaf at depth W
        for _ in range(200):
            depth = rng.choice([width, width, rng.randrange(width + 1)])
            below = rng.getrandbits(width - depth) if depth < width else 0
            key_src = src ^ rng.getrandbits(width // 2)
            keys.append((table, rs.make_key(key_src, dst ^ below, rng.getrandbits(16),
                                            rng.getrandbits(16), rng.getrandbits(8))))
    emit(out, "deep_trie", tables, [rules], keys,
         stats=["one trie per table with a list at every depth of one destination path"])


CASES["node_parity_bank0"] = case_node_parity_bank0
CASES["deep_trie"] = case_deep_trie


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--out", required=True)
    parser.add_argument("cases", nargs="*")
    args = parser.parse_args()
    names = args.cases or list(CASES)
    unknown = [name for name in names if name not in CASES]
    if unknown:
        print(f"FAIL kac_cases: unknown case {' '.join(unknown)}")
        return 1
    os.makedirs(args.out, exist_ok=True)
    start = time.monotonic()
    for name in names:
        began = time.monotonic()
        try:
            CASES[name](args.out)
        except (ks.CaseError, AssertionError, ValueError, MemoryError) as error:
            print(f"FAIL kac_cases: {name}: {error}", flush=True)
            return 1
        print(f"    {time.monotonic() - began:.1f} s", flush=True)
    print(f"PASS kac_cases: {len(names)} cases in {time.monotonic() - start:.1f} s", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
