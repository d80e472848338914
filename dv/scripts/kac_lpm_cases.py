#!/usr/bin/env python3
"""Kerry-ACL LPM engine test cases.

Usage:
  kac_lpm_cases.py --out DIR [CASE ...]

Writes one directory per case under DIR (every case when none is named),
each holding script.txt and keys.txt. Seeds are fixed, so every run writes
the same files. Each case is checked while it is written. A walk of the
encoded node words by the branch rule of the LPM engine interface
specification (section Search tree) is compared with a longest-prefix search
of the prefix list, for every key and for every endpoint and the address
below it, on the table versions before and after every publish. The search
looks the address up at each prefix length present, and on tables of up to
200 prefixes it is compared with a plain linear search. The written files are
then run once more as the testbench runs them, and every key is checked on
the final image. A failed check stops the script with a non-zero exit.

Case format
-----------

Numbers are hexadecimal without 0x unless stated, fields are separated by
one space, and '#' starts a comment line.

script.txt holds host and model operations, run in order by the
testbench's host thread:

  node ADDR WORD         Stage the 1,044-bit WORD (261 digits, most
                         significant first) in STAGE0 to STAGE32, then write
                         COMMIT with ADDR. Staging parts that did not change
                         may be skipped.
  root T VALUE           Write ROOT<T> (T decimal 0 to 7, VALUE 8 digits).
  add T PREFIX LEN HOP   Pending model change: add a prefix (PREFIX 32
                         digits, LEN decimal 0 to 128, HOP 4 digits).
  del T PREFIX LEN       Pending model change: remove that prefix.
  set T PREFIX LEN HOP   Pending model change: give the prefix a new hop.
  default T HOP          Pending model change: the table's default next hop.
  publish                The next node or root line is a publishing write.
                         Every pending change takes effect with it as one
                         new model version. A key accepted after the write's
                         response must see the new version, a key accepted
                         and finished before the write was issued must see
                         the old one, and any other key may see either.
  drain                  Read COMMIT_EPOCH as E, then poll DRAIN_EPOCH until
                         it has reached E, modulo 2^16.
  free ADDR ...          These words were reclaimed after the drain above.
                         Overwrite each with a poison word (all ones, which
                         fails parity in every slice), so that a lookup that
                         still reads one gets a parity error.
  stats WORDS D0 ... D7  The builder's accounting after an update: words in
                         use (decimal) and the depth of each table. Fail if
                         WORDS exceeds NodeWords or a depth exceeds 7, and
                         print the line.
  expect_slverr          The next node or root line must be answered SLVERR
                         and change nothing.
  mark NAME              A point that the test waits for or acts on.

The initial load is every node line, then for each table its add lines, a
default line, publish and its root line. An update is its model changes, its
new words, publish, the publishing write, drain, free and stats. A publish
with no pending change (a repack of three leaves into two, or a root write
that changes nothing) makes a new model version equal to the old one. In
root_then_commit and root_volley several publishes of different tables share
one drain, and publish_burst keeps a drain only where a free line follows it.
Keys may start at 'mark traffic', and 'mark end' closes every script. Other
marks:

  mark wrap              Step the commit epoch with root rewrites that
                         change nothing (each root register written with
                         its current value) until the lines that follow
                         cross 65,535. The first update after the mark
                         writes three or more words before its publish, so
                         it publishes and drains across the wrap to 0.
  mark reset             Reset the engine here. The root registers are then
                         zero, so a key returns a miss with next hop 0 until
                         its table's root line is written again. The root
                         lines that follow restore every table, whose prefix
                         lists did not change. Node memory is kept.
  mark stall             Hold the result bus with every context taken by a
                         lookup of the depth-7 table, then go on with the
                         update that follows while the bus stays stalled.
  mark release           Release the result bus.
  mark reset_commit      The next publish is one in-place node commit with
                         no new word. The test may reset the engine in any
                         cycle around that commit, rewrite every root
                         register from its last root line, and repeat the
                         commit.

keys.txt holds one key a line, 'T ADDR EXPECT', with T decimal, ADDR 32
digits and EXPECT one of ok, parity or format. ok means that the result must
equal the reference model's longest-prefix match on the model versions
allowed. parity or format means that the builder's walk reaches a corrupted
or malformed node, and the result must have hit clear, the table's default
next hop and that error flag. Every key of a case with updates is ok.

Before and after each publish the update cases check the address range of
the rewritten node, and every table in full at the load, at regular
intervals (every update in the smaller cases) and at the end. The case
format_ptr is meant for the testbench whose node memory has 512 words. The
throughput cases (full_one and depth7) hold 20,000 keys, half of them inside
a prefix.
"""

import argparse
import os
import random
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import kac_lpm_prefixes as kp  # noqa: E402
import kac_lpm_tables as kt  # noqa: E402

THROUGHPUT_KEYS = 20000
SMALL_WORDS = 512
LINEAR_LIMIT = 200
UPDATE_FORMS = (("auto", 0.70), ("root", 0.18), (1, 0.12))
LONG_FORMS = (("auto", 0.90), ("root", 0.05), (1, 0.05))


class CaseError(Exception):
    pass


def net(text, hop):
    """Build a prefix from 'address/length' text."""
    address, length = text.split("/")
    return kp.make(address, int(length), hop)


def count_prefixes(builder):
    return sum(len(state.prefixes) for state in builder.tables)


def linear_check(builder):
    """Compare the length-indexed reference with a plain linear search."""
    for check in builder.checks:
        if len(check.reference.prefixes()) > LINEAR_LIMIT:
            continue
        for addr in check.addrs:
            if check.reference.lookup(addr) != check.reference.linear(addr):
                raise CaseError(f"table {check.table}: reference searches disagree at "
                                f"{kp.show(addr)}")


def replay_files(directory, node_words):
    """Run a written case as the testbench will and check every key at the end.

    Catches a case whose files differ from what the builder checked: a word
    or root line garbled on the way out, a model change out of step with the
    publishes, a reclaimed word that is still reachable or an accounting slip.
    """
    image = {}
    roots = [0] * kt.TABLES
    models = [{} for _ in range(kt.TABLES)]
    defaults = [0] * kt.TABLES
    pending = []
    publishing = False
    refused = False
    live = {}
    walker = kt.Walker(node_words)

    def fail(number, text):
        raise CaseError(f"{os.path.basename(directory)} script line {number}: {text}")

    def subtree(table, addr, level):
        """Return the words that a lookup can read from one node down."""
        depth = roots[table] >> kt.ROOT_DEPTH_LSB & 0x7
        found = {}
        stack = [(addr, level)]
        while stack:
            ptr, at = stack.pop()
            found[ptr] = (table, at)
            try:
                node = walker.node(image, ptr)
            except kt.CheckError as error:
                raise CaseError(f"{os.path.basename(directory)}: {error}") from error
            if at < depth - 1 and node.parity_ok:
                stack.extend((slot & kt.POINTER_MASK, at + 1)
                             for slot in node.slots[:node.count + 1]
                             if slot & kt.POINTER_MASK < node_words)
        return found

    def commit_model(number):
        for kind, table, key, hop in pending:
            if kind == "default":
                defaults[table] = hop
            elif (kind == "add") == (key in models[table]):
                fail(number, f"{kind} of a prefix that is {'' if kind == 'add' else 'not '}there")
            elif kind == "del":
                del models[table][key]
            else:
                models[table][key] = hop
        pending.clear()

    with open(os.path.join(directory, "script.txt")) as handle:
        lines = list(enumerate(handle, start=1))
    for number, line in lines:
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        kind = fields[0]
        if kind in ("node", "root"):
            if kind == "node":
                addr = int(fields[1], 16)
                if len(fields[2]) != kt.WORD_DIGITS:
                    fail(number, "node word of the wrong length")
                beyond = addr >= node_words
            else:
                table = int(fields[1])
                value = int(fields[2], 16)
                beyond = (value >> kt.ROOT_PTR_LSB & kt.POINTER_MASK) >= node_words
            if refused != beyond:
                fail(number, "SLVERR expected on an address in range" if refused
                     else "write beyond the node memory")
            if refused:
                refused = False
                continue
            if kind == "node" and addr in live:
                owner, level = live[addr]
                for word in subtree(owner, addr, level):
                    live.pop(word, None)
                image[addr] = int(fields[2], 16)
                live.update(subtree(owner, addr, level))
            elif kind == "node":
                image[addr] = int(fields[2], 16)
            else:
                for word in [word for word, (owner, _) in live.items() if owner == table]:
                    del live[word]
                roots[table] = value
                if value >> kt.ROOT_DEPTH_LSB & 0x7:
                    live.update(subtree(table, value >> kt.ROOT_PTR_LSB & kt.POINTER_MASK, 0))
            if publishing:
                commit_model(number)
                publishing = False
        elif kind in ("add", "del", "set"):
            key = (int(fields[2], 16), int(fields[3]))
            hop = int(fields[4], 16) if kind != "del" else None
            pending.append((kind, int(fields[1]), key, hop))
        elif kind == "default":
            pending.append((kind, int(fields[1]), None, int(fields[2], 16)))
        elif kind == "publish":
            publishing = True
        elif kind == "drain":
            if publishing or pending:
                fail(number, "drain before the publishing write")
        elif kind == "free":
            for text in fields[1:]:
                if int(text, 16) in live:
                    fail(number, f"word {text} is reclaimed while a lookup can still read it")
                image[int(text, 16)] = kt.POISON
        elif kind == "stats":
            depths = [int(text) for text in fields[2:]]
            if depths != [root >> kt.ROOT_DEPTH_LSB & 0x7 for root in roots]:
                fail(number, "depths differ from the root registers")
            if len(live) != int(fields[1]):
                fail(number, f"{len(live)} reachable words against {fields[1]} in use")
        elif kind == "expect_slverr":
            refused = True
        elif kind != "mark":
            fail(number, f"unknown operation {kind}")
    if pending or publishing or refused:
        fail(len(lines), "the script ends inside an operation")

    references = [kt.Reference(kp.Prefix(value, length, hop)
                               for (value, length), hop in model.items()) for model in models]
    with open(os.path.join(directory, "keys.txt")) as handle:
        for number, line in enumerate(handle, start=1):
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            table, addr, expect = int(fields[0]), int(fields[1], 16), fields[2]
            hit, hop, flag, _ = walker.walk(image, roots[table], addr)
            if roots[table] & kt.HOP_MASK != defaults[table]:
                raise CaseError(f"{directory}: table {table} default differs from the model")
            wanted = references[table].lookup(addr)
            wanted = (0, defaults[table]) if wanted is None else (1, wanted)
            if flag != expect or (flag == kt.OK and (hit, hop) != wanted):
                raise CaseError(f"{directory} key line {number}: the written case gives "
                                f"{(hit, hop, flag)}, the key expects {expect} {wanted}")


def write_case(out, name, title, builder, keys, expects, detail=""):
    directory = os.path.join(out, name)
    os.makedirs(directory, exist_ok=True)
    for stale in os.listdir(directory):
        os.remove(os.path.join(directory, stale))
    with open(os.path.join(directory, "script.txt"), "w") as handle:
        handle.write(f"# {name}: {title}\n")
        handle.write(builder.script.text())
    with open(os.path.join(directory, "keys.txt"), "w") as handle:
        handle.write(f"# {name}: table address expect\n")
        for (table, addr), expect in zip(keys, expects):
            handle.write(f"{table} {addr:032x} {expect}\n")
    replay_files(directory, builder.node_words)
    errors = sum(1 for expect in expects if expect != kt.OK)
    flagged = f" ({errors} expect an error)" if errors else ""
    print(f"  {name}: {count_prefixes(builder)} prefixes, {len(keys)} keys{flagged}, "
          f"{len(builder.memory.used)} words, depths {builder.depths()}{detail}", flush=True)


def static(out, name, title, sets, keys, depths=None, defaults=None,
           node_words=kt.NODE_WORDS, inject=None, high_first=(), before_traffic=None,
           fill=kt.FANOUT):
    """Load the tables once, check them and write a case without updates.

    inject(builder) writes corrupted words and returns the flag that each of
    them must raise and extra keys aimed at them. fill is the number of
    entries in each node of the bulk load.
    """
    builder = kt.Builder(node_words, defaults=defaults)
    builder.load(sets, depths, fill=fill, high_first=high_first)
    faults = {}
    if inject:
        faults, extra = inject(builder)
        keys = keys + extra
    if before_traffic:
        before_traffic(builder)
    builder.include_keys(keys)
    builder.check_all(name, allow_errors=bool(faults))
    linear_check(builder)
    expects = [builder.expect_key(table, addr) for table, addr in keys]

    # Check that every fault is reached with its own flag
    reached = {}
    for (table, addr), expect in zip(keys, expects):
        if expect != kt.OK:
            _, _, flag, word = builder.lookup(table, addr)
            if faults.get(word) != flag:
                raise CaseError(f"{name}: key {kp.show(addr)} of table {table} gets {flag} "
                                f"at word {word:03x}, which holds no such fault")
            reached[word] = reached.get(word, 0) + 1
    missed = sorted(set(faults) - set(reached))
    if missed:
        raise CaseError(f"{name}: no key reaches the faults at words "
                        + " ".join(f"{word:03x}" for word in missed))
    builder.script.mark("traffic")
    builder.script.mark("end")
    write_case(out, name, title, builder, keys, expects,
               f", {len(faults)} faults" if faults else "")
    return builder


def range_keys(rng, table, lower, upper, count):
    return [(table, lower + rng.randrange(upper - lower)) for _ in range(count)]


def interleave(seed, keys):
    keys = list(keys)
    random.Random(seed).shuffle(keys)
    return keys


# Directed sets


def case_regs(out):
    sets = {0: kp.random_set("regs", 12), 5: kp.random_set("regs-5", 4)}
    keys = kp.draw_keys("regs-keys", sets, 32)
    static(out, "regs", "a small table for the register test", sets, keys)


def case_empty(out):
    defaults = {table: 0x1000 * table + 0x0E0 + table for table in range(kt.TABLES)}
    rng = random.Random("empty")
    keys = []
    for table in range(kt.TABLES):
        keys += [(table, 0), (table, kp.ALL_ONES)]
        keys += [(table, rng.getrandbits(kp.ADDR_BITS)) for _ in range(30)]
    static(out, "empty", "every table empty with its own default next hop", {},
           interleave("empty-order", keys), defaults=defaults)


def case_default_route(out):
    sets = {0: [net("::/0", 0x0042)]}
    rng = random.Random("default_route")
    keys = []
    for table in range(kt.TABLES):
        keys += [(table, 0), (table, 1), (table, kp.ALL_ONES), (table, 1 << 127),
                 (table, (1 << 127) - 1)]
        keys += [(table, rng.getrandbits(kp.ADDR_BITS)) for _ in range(30)]
    static(out, "default_route", "a /0 route alone in table 0, the other tables empty", sets,
           interleave("default_route-order", keys))


def case_host_route(out):
    rng = random.Random("host_route")
    base = kp.parse("2001:db8::")
    hosts = {kp.fill(rng, base, 32) for _ in range(40)}
    for _ in range(4):
        pair = kp.fill(rng, base, 32) & ~1
        hosts.update((pair, pair + 1))
    hosts.update((0, 1, 2))
    table0 = [kp.make(addr, 128, rng.getrandbits(16)) for addr in sorted(hosts)]

    block = kp.parse("2001:db8:100::")
    subnet = kp.parse("2001:db8:100:5::")
    table1 = [kp.make(block, 48, 0x0B48), kp.make(subnet, 64, 0x0B64),
              kp.make(subnet, 128, 0x0C01), kp.make(subnet | (1 << 64) - 1, 128, 0x0C02),
              kp.make(subnet | 0x10, 128, 0x0B64), kp.make(subnet | 0x11, 128, 0x0C03),
              kp.make(block | 7, 128, 0x0B48), kp.make(block | (1 << 80) - 1, 128, 0x0C04)]
    table1 += [kp.make(kp.fill(rng, subnet, 64), 128, rng.getrandbits(16)) for _ in range(20)]
    sets = {0: table0, 1: table1}
    keys = []
    for table, prefixes in sets.items():
        for prefix in prefixes:
            if prefix.length == 128:
                for addr in (prefix.value - 1, prefix.value, prefix.value + 1):
                    keys.append((table, addr & kp.ALL_ONES))
    keys += kp.draw_keys("host_route-keys", sets, 100, tables=range(4))
    static(out, "host_route", "/128 routes, keys at each, one below and one above", sets,
           interleave("host_route-order", keys))


def case_all_ones(out):
    top = kp.ALL_ONES
    sets = {
        0: [kp.make(top, 128, 0x0A01)],
        1: [net("8000::/1", 0x0A11)],
        2: [net("ffff::/16", 0x0A21), net("ffff:ffff::/32", 0x0A22), kp.make(top, 128, 0x0A23)],
        3: [net("::/0", 0x0A31), net("ff00::/8", 0x0A32), kp.make(top - 1, 127, 0x0A33)],
        4: kp.random_set("all_ones", 200) + [net("ffff::/16", 0x0A41), net("fffe::/15", 0x0A42)],
        6: [kp.make(top ^ (top >> length), length, 0x0A60 + length) for length in range(1, 9)],
        7: [net("ffff::/16", 0x0A71), net("ffff:ffff:ffff:ffff::/64", 0x0A71)],
    }
    rng = random.Random("all_ones")
    keys = []
    for table in range(kt.TABLES):
        keys += [(table, top), (table, top - 1), (table, top - 2), (table, 0)]
        for prefix in sets.get(table, []):
            low, _ = kp.span(prefix)
            keys += [(table, low), (table, (low - 1) & top)]
        keys += [(table, kp.fill(rng, top, rng.choice((1, 8, 16)))) for _ in range(8)]
    keys += kp.draw_keys("all_ones-keys", sets, 100)
    static(out, "all_ones", "prefixes that end at the all-ones address", sets,
           interleave("all_ones-order", keys))


def case_nested(out):
    rng = random.Random("nested")
    table0 = []
    for lengths in ((16, 24, 32, 40, 48, 56, 64, 128), (8, 20, 33, 47, 52, 60, 96, 127),
                    (12, 16, 29, 32, 44, 48, 64, 120), (24, 25, 26, 27, 28, 29, 30, 31)):
        table0 += kp.chain(rng, lengths)

    # Chain with a sibling beside each level
    table1 = kp.chain(rng, (16, 24, 32, 40, 48, 56, 64, 128))
    for outer, inner in zip(table1[:-1], table1[1:]):
        sibling = inner.value ^ (1 << (kp.ADDR_BITS - 1 - outer.length))
        table1.append(kp.make(sibling & kp.mask(outer.length + 1), outer.length + 1,
                              rng.getrandbits(16)))

    # Chains sharing their first address, and chains sharing their last
    shared_low = kp.parse("2001:db8::")
    shared_high = kp.parse("2001:db9::")
    table2 = [kp.make(shared_low, length, 0x0200 + length)
              for length in (32, 40, 48, 56, 64, 96, 112, 128)]
    for length in (32, 40, 48, 56, 64, 96, 112, 128):
        value = (shared_high | (kp.ALL_ONES >> 32)) & kp.mask(length)
        table2.append(kp.make(value, length, 0x0300 + length))

    sets = {0: table0, 1: table1, 2: table2, 3: kp.random_set("nested-3", 300)}
    for table, prefixes in sets.items():
        depth = max(kp.nesting(prefixes).values())
        if depth > kp.MAX_NESTING or (table < 3 and depth != kp.MAX_NESTING):
            raise CaseError(f"nested: table {table} nests {depth} deep")
    keys = []
    for table, prefixes in sets.items():
        keys += kp.boundary_keys(table, prefixes)
    keys += kp.draw_keys("nested-keys", sets, 400)
    static(out, "nested", "prefixes nested up to eight deep", sets,
           interleave("nested-order", keys))


def case_adjacent(out):
    table0 = [net("2001:db8::/48", 0x0001), net("2001:db8:1::/48", 0x0001),
              net("2001:db8:2::/48", 0x0002), net("2001:db8:3::/48", 0x0003)]
    hops = [5, 5, 5, 6, 6, 5, 7, 7, 7, 7, 8, 5, 5, 9, 9, 9, 6, 6, 6, 5]
    for index, hop in enumerate(hops):
        table0.append(kp.make(kp.parse("2001:db8:100::") | index << 64, 64, hop))
    table1 = [net("2001:db8:200::/48", 0x0009), net("2001:db8:201::/64", 0x0009),
              net("2001:db8:201:1::/64", 0x000A), net("2001:db8:202::/47", 0x000A),
              net("2001:db8:204::/46", 0x000B), net("2001:db8:208::/48", 0x000B),
              net("2001:db8:209::/56", 0x000C), net("2001:db8:209:100::/56", 0x000D)]
    table2 = [net("2001:db8:300::/40", 0x0014), net("2001:db8:300::/48", 0x0014),
              net("2001:db8:3ff::/48", 0x0015), net("2001:db8:380::/48", 0x0014),
              net("2001:db8:400::/47", 0x001E), net("2001:db8:400::/48", 0x001F),
              net("2001:db8:401::/48", 0x0020)]
    table3 = [kp.make(kp.parse("2001:db8:500::") + index, 128, hop)
              for index, hop in enumerate([1, 1, 2, 2, 1, 3, 3, 3, 4], start=1)]
    sets = {0: table0, 1: table1, 2: table2, 3: table3}
    keys = []
    for table, prefixes in sets.items():
        keys += kp.boundary_keys(table, prefixes)
    keys += kp.draw_keys("adjacent-keys", sets, 100)
    static(out, "adjacent", "adjacent prefixes of equal and different lengths and hops", sets,
           interleave("adjacent-order", keys))


def case_endpoints(out):
    sets = kp.spread("endpoints", 300, (0, 1))
    keys = []
    for table, prefixes in sets.items():
        keys += kp.boundary_keys(table, prefixes)
    static(out, "endpoints", "keys at every endpoint, one below and one above", sets,
           interleave("endpoints-order", keys))


# Generated sets


def case_depths(out):
    sizes = {1: 3, 2: 20, 3: 100, 4: 300, 5: 300, 6: 300, 7: 300}
    sets = {table: kp.random_set(f"depths-{table}", size) for table, size in sizes.items()}
    depths = {table: table for table in sizes}
    keys = kp.draw_keys("depths-keys", sets, 3000, tables=range(kt.TABLES))
    builder = static(out, "depths", "table t built at depth t, keys of every table interleaved",
                     sets, keys, depths=depths)
    if builder.depths() != list(range(kt.TABLES)):
        raise CaseError(f"depths: tables built at {builder.depths()}")


def case_depth7(out):
    sets = {0: kp.random_set("full", 4096)}
    keys = kp.draw_keys("depth7-keys", sets, THROUGHPUT_KEYS)
    static(out, "depth7", "4,096 prefixes in one table built at depth 7", sets, keys,
           depths={0: 7})


def case_full_one(out):
    sets = {0: kp.random_set("full", 4096)}
    keys = kp.draw_keys("full_one-keys", sets, THROUGHPUT_KEYS)
    static(out, "full_one", "4,096 prefixes in one table at its own depth", sets, keys)


def case_full_eight(out):
    sets = kp.spread("full_eight", 4096, range(kt.TABLES))
    keys = kp.draw_keys("full_eight-keys", sets, 8000)
    static(out, "full_eight", "4,096 prefixes spread over eight tables", sets, keys)


def case_random(out):
    sets = kp.spread("random", 1000, (0, 2, 5, 7))
    keys = kp.draw_keys("random-keys", sets, 6000, tables=range(kt.TABLES))
    static(out, "random", "about 1,000 prefixes over four tables", sets, keys)


# Error cases


def case_parity(out):
    sets = kp.spread("parity", 3200, range(kt.TABLES))
    places = [(0, 2, 1), (1, 0, 1), (2, 1, 2), (3, 2, 3), (4, 3, 3), (5, 1, 2), (6, 2, 3),
              (7, 3, 2)]
    bits = []
    rng = random.Random("parity")
    for index in range(kt.NODE_KEYS):
        bits.append(kt.KEY_BITS * index + rng.randrange(kt.KEY_BITS))
    bits.append(kt.KIND_BIT)
    bits.append(kt.SLOTS_LSB + rng.randrange(kt.SLOT_BITS * kt.FANOUT))
    bits += [kt.PARITY_LSB + index for index in range(kt.PARITY_SLICES)]

    def inject(builder):
        faults = {}
        extra = []
        remaining = list(bits)
        for table, level, count in places:
            nodes = builder.nodes_at(table, level)
            for pick in range(count):
                node, lower, upper = nodes[(2 * pick + 1) * len(nodes) // (2 * count)]
                bit = remaining.pop(0)
                if node.addr in faults:
                    raise CaseError(f"parity: word {node.addr:03x} picked twice")
                builder.write_raw(node.addr, kt.flip(builder.image[node.addr], bit))
                faults[node.addr] = kt.PARITY
                extra += range_keys(rng, table, lower, upper, 12)
        return faults, extra

    keys = kp.draw_keys("parity-keys", sets, 3000)
    static(out, "parity", "a flipped bit in each slice and each parity bit at several levels",
           sets, keys, inject=inject)


def case_format_kind(out):
    sets = {table: kp.random_set(f"format_kind-{table}", 150) for table in range(kt.TABLES)}
    depths = {table: kt.MAX_DEPTH for table in range(kt.TABLES)}
    rng = random.Random("format_kind")

    def inject(builder):
        faults = {}
        extra = []
        for table in range(kt.MAX_DEPTH):
            nodes = builder.nodes_at(table, table)
            node, lower, upper = nodes[len(nodes) // 2]
            kind = kt.KIND_INTERNAL if node.leaf else kt.KIND_LEAF
            builder.write_raw(node.addr, kt.set_kind(builder.image[node.addr], kind))
            faults[node.addr] = kt.FORMAT
            extra += range_keys(rng, table, lower, upper, 16)
        return faults, extra

    keys = kp.draw_keys("format_kind-keys", sets, 3000)
    static(out, "format_kind", "a wrong kind at each level 0 to 6 of depth-7 tables", sets,
           keys, depths=depths, inject=inject)


def case_format_ptr(out):
    sets = {table: kp.random_set(f"format_ptr-{table}", size)
            for table, size in ((0, 250), (1, 250), (2, 120))}
    rng = random.Random("format_ptr")

    def inject(builder):
        faults = {}
        extra = []
        for table, level, slot, pointer in ((0, 1, 2, SMALL_WORDS), (1, 0, 0, 0x7FF),
                                            (2, 1, 1, 600)):
            nodes = [item for item in builder.nodes_at(table, level)
                     if len(item[0].slots) > slot]
            node, lower, upper = nodes[len(nodes) // 2]
            builder.write_raw(node.addr, kt.set_slot(builder.image[node.addr], slot, pointer))
            faults[node.addr] = kt.FORMAT
            low = lower if slot == 0 else node.keys[slot - 1]
            high = node.keys[slot] if slot < len(node.keys) else upper
            extra += range_keys(rng, table, low, high, 16)
            extra += range_keys(rng, table, lower, upper, 8)
        return faults, extra

    def refused(builder):
        used = builder.memory.used
        if 0 not in used or SMALL_WORDS - 1 not in used:
            raise CaseError("format_ptr: words 0 and 511 must both be live")
        script = builder.script
        script.comment("commits beyond the node memory, which must not alias words 0 and 511")
        script.expect_slverr()
        script.node(SMALL_WORDS, kt.POISON)
        script.expect_slverr()
        script.node(0x7FF, kt.POISON)
        script.comment("root writes with a pointer beyond the node memory")
        for table, pointer in ((1, 600), (0, SMALL_WORDS)):
            value = builder.roots[table]
            value = value & ~(kt.POINTER_MASK << kt.ROOT_PTR_LSB) | pointer << kt.ROOT_PTR_LSB
            script.expect_slverr()
            script.root(table, value)

    keys = kp.draw_keys("format_ptr-keys", sets, 1500, tables=range(4))
    static(out, "format_ptr", "child pointers and host writes beyond a 512-word node memory",
           sets, keys, node_words=SMALL_WORDS, inject=inject, high_first=(1,),
           before_traffic=refused)


def scramble(rng, word):
    """Return a node word with its used keys out of order and its unused fields random.

    The branch is a count of keys, so reordering them changes no result, and
    unused keys and slots must be ignored whatever they hold.
    """
    node = kt.Decoded(word)
    keys = list(node.keys)
    while len(keys) > 1 and keys == sorted(keys):
        rng.shuffle(keys)
    keys += [rng.getrandbits(kt.KEY_BITS) for _ in range(node.count, kt.NODE_KEYS)]
    slots = node.slots[:node.count + 1]
    slots += [rng.getrandbits(kt.SLOT_BITS) for _ in range(node.count + 1, kt.FANOUT)]
    out = word & (0xF << kt.COUNT_LSB)
    for index, key in enumerate(keys):
        out |= key << (kt.KEY_BITS * index)
    for index, slot in enumerate(slots):
        out |= slot << (kt.SLOTS_LSB + kt.SLOT_BITS * index)
    return kt.with_parity(out)


def case_key_order(out):
    sets = {0: kp.random_set("key_order-0", 400), 1: kp.random_set("key_order-1", 150),
            2: kp.random_set("key_order-2", 60), 3: [net("::/0", 0x0030)]}
    depths = {1: 5, 2: 3}
    rng = random.Random("key_order")

    def inject(builder):
        faults = {}
        extra = []

        # Reorder the keys and randomize the unused fields of every node
        scrambled = 0
        for table in sorted(sets):
            for level in range(builder.tables[table].depth):
                for node, _, _ in builder.nodes_at(table, level):
                    builder.write_raw(node.addr, scramble(rng, builder.image[node.addr]))
                    scrambled += 1

        # Stack internal nodes with no key above the roots of tables 2 and 3
        for table, levels in ((2, 2), (3, 1)):
            value = builder.roots[table]
            for _ in range(levels):
                addr = builder.memory.take()
                word = scramble(rng, kt.encode(kt.KIND_INTERNAL, [],
                                               [value >> kt.ROOT_PTR_LSB & kt.POINTER_MASK]))
                builder.write_raw(addr, word)
                depth = (value >> kt.ROOT_DEPTH_LSB & 0x7) + 1
                value = kt.root_value(depth, addr, value & kt.HOP_MASK)
            builder.roots[table] = value
            builder.tables[table].depth = value >> kt.ROOT_DEPTH_LSB & 0x7
            builder.script.root(table, value)

        # Flip one bit of an unused key and one of an unused slot, which parity must catch
        picks = [(node, lower, upper) for node, lower, upper in builder.nodes_at(1, 4)
                 if len(node.keys) < kt.NODE_KEYS]
        if len(picks) < 2:
            raise CaseError("key_order: too few leaves with unused keys")
        for (node, lower, upper), field in zip((picks[len(picks) // 3], picks[-1]),
                                               ("key", "slot")):
            count = len(node.keys)
            if field == "key":
                bit = kt.KEY_BITS * rng.randrange(count, kt.NODE_KEYS) + rng.randrange(kt.KEY_BITS)
            else:
                bit = (kt.SLOTS_LSB + kt.SLOT_BITS * rng.randrange(count + 1, kt.FANOUT)
                       + rng.randrange(kt.SLOT_BITS))
            builder.write_raw(node.addr, kt.flip(builder.image[node.addr], bit))
            faults[node.addr] = kt.PARITY
            extra += range_keys(rng, 1, lower, upper, 12)
        print(f"  key_order: {scrambled} nodes reordered", flush=True)
        return faults, extra

    keys = []
    for table, prefixes in sets.items():
        keys += kp.boundary_keys(table, prefixes)
    keys += kp.draw_keys("key_order-keys", sets, 600, tables=range(5))
    static(out, "key_order", "keys out of order, random unused fields and keyless internal "
           "nodes", sets, interleave("key_order-order", keys), depths=depths, inject=inject)


# Updates


class Updater:
    """Draw random updates in step with a builder."""

    def __init__(self, seed, builder, tables, target=None, reserve=kt.REPACK_RESERVE,
                 defaults=0.0, forms=UPDATE_FORMS):
        self.rng = random.Random(seed)
        self.forms = forms
        self.builder = builder
        self.tables = list(tables)
        self.target = target
        self.reserve = reserve
        self.defaults = defaults
        self.pools = {}
        for table in self.tables:
            pool = kp.PrefixSet(random.Random(f"{seed}-{table}"))
            for prefix in builder.tables[table].prefix_list():
                pool.add(prefix)
            self.pools[table] = pool
        self.touched = []
        self.steps = []

    def total(self):
        return sum(len(pool) for pool in self.pools.values())

    def draw(self):
        rng = self.rng
        table = rng.choice(self.tables)
        pool = self.pools[table]
        roll = rng.random()
        if roll < self.defaults:
            return table, [("default", rng.getrandbits(16))]
        if roll < 0.25 and len(pool):
            value, length = rng.choice(pool.lows)
            return table, [("set", kp.Prefix(value, length, rng.getrandbits(16)))]
        total = self.total()
        if self.target is None:
            grow = rng.random() < 0.5
        else:
            grow = total < self.target and (total < self.target - 16 or rng.random() < 0.5)
        if grow or not len(pool):
            return table, [("add", pool.draw())]
        value, length = rng.choice(pool.lows)
        return table, [("del", kp.Prefix(value, length, pool.hops[(value, length)]))]

    def form(self):
        roll = self.rng.random()
        for form, share in self.forms:
            if roll < share:
                return form
            roll -= share
        return "auto"

    def step(self):
        """Plan and apply one random update, drawing again when it does not fit."""
        for _ in range(100):
            table, changes = self.draw()
            form = self.form()
            try:
                plan = self.builder.plan(table, changes, form)
            except kt.NoRoom:
                continue
            self.builder.apply(plan)
            self.record(table, changes)
            self.steps.append((table, changes, form))
            self.builder.tidy(table, self.reserve)
            return
        raise CaseError("no update fits in the free words")

    def record(self, table, changes):
        pool = self.pools[table]
        for kind, prefix in changes:
            if kind == "add":
                pool.add(prefix)
            elif kind == "del":
                pool.remove(prefix)
            elif kind == "set":
                pool.hops[(prefix.value, prefix.length)] = prefix.hop
            if kind != "default":
                self.touched.append((table, prefix))


def replay(builder, steps, reserve):
    for table, changes, form in steps:
        builder.update(table, changes, form)
        builder.tidy(table, reserve)


def update_keys(seed, sets, touched, count):
    """Draw keys inside the loaded and the changed prefixes, and uniform ones."""
    pool = {}
    for table, prefixes in sets.items():
        pool.setdefault(table, []).extend(prefixes)
    for table, prefix in touched:
        pool.setdefault(table, []).append(prefix)
    return kp.draw_keys(seed, pool, count)


def finish_updates(out, name, title, builder, keys, extra=""):
    builder.check_all(f"{name} end")
    linear_check(builder)
    expects = [builder.expect_key(table, addr) for table, addr in keys]
    if any(expect != kt.OK for expect in expects):
        raise CaseError(f"{name}: a key of an update case expects an error")
    builder.script.mark("end")
    used = builder.in_use_range
    depth = builder.depth_range
    write_case(out, name, title, builder, keys, expects,
               f", {builder.updates} publishes ({builder.repacks} repacks), words "
               f"{used[0]} to {used[1]}, peak {builder.memory.peak}, depth {depth[0]} to "
               f"{depth[1]}{extra}")


def random_updates(out, name, title, sets, count, keys_count, target=None, defaults=0.0,
                   reserve=kt.REPACK_RESERVE, full_every=1, forms=UPDATE_FORMS, warmup=0,
                   needed_drains=False):
    """Write a case of count random updates, drawn in a first pass and checked in a second.

    The first warmup updates only shape the tables that the case then loads.
    With needed_drains, only the drains that come before a reclaim are kept.
    """
    draft = kt.Builder()
    draft.checking = False
    draft.load(sets)
    updater = Updater(name, draft, sorted(sets), target, reserve, defaults, forms)
    for _ in range(warmup):
        updater.step()
    start = draft.snapshot()
    loaded = {table: draft.tables[table].prefix_list() for table in sets}
    updater.touched = []
    updater.steps = []
    done = draft.updates
    for _ in range(count):
        updater.step()
    keys = update_keys(f"{name}-keys", loaded, updater.touched, keys_count)

    builder = kt.Builder()
    builder.full_every = full_every
    builder.adopt(*start)
    builder.include_keys(keys)
    builder.check_all(f"{name} load")
    builder.stats()
    builder.script.mark("traffic")
    replay(builder, updater.steps, reserve)
    if builder.updates != draft.updates - done:
        raise CaseError(f"{name}: {builder.updates} publishes on replay, "
                        f"{draft.updates - done} drawn")
    extra = f", after {warmup} updates to shape the load" if warmup else ""
    if needed_drains:
        dropped = drop_drains(builder.script)
        if dropped < count // 4:
            raise CaseError(f"{name}: only {dropped} drains could be dropped")
        extra += f", {dropped} drains dropped"
    finish_updates(out, name, title, builder, keys, extra)


def drop_drains(script):
    """Remove every drain that no reclaim follows, and return how many went.

    A publish that frees no word needs no drain before the next publish, so
    the publishes that remain meet lookups that started before the last one.
    """
    kept = []
    dropped = 0
    lines = script.lines
    for index, line in enumerate(lines):
        if line == "drain":
            following = next((text for text in lines[index + 1:] if not text.startswith("#")), "")
            if not following.startswith("free"):
                dropped += 1
                continue
        kept.append(line)
    script.lines = kept
    return dropped


def case_update_mix(out):
    sets = kp.spread("update_mix", 1000, (0, 1, 2, 3))
    random_updates(out, "update_mix", "random inserts, deletes and next-hop changes under "
                   "traffic, each published, drained and reclaimed", sets, 200, 4000,
                   target=1000, defaults=0.04, reserve=kt.NODE_WORDS - 340, full_every=10)


def case_update_long(out):
    sets = {0: kp.random_set("update_long", 4096)}
    random_updates(out, "update_long", "a long random update sequence at 4,096 prefixes",
                   sets, 1500, 4000, target=4096, full_every=250, forms=LONG_FORMS,
                   warmup=4000)


def load_for_updates(sets, keys, depths=None, full_every=1):
    builder = kt.Builder()
    builder.full_every = full_every
    builder.load(sets, depths)
    builder.include_keys(keys)
    builder.check_all("load")
    builder.stats()
    builder.script.mark("traffic")
    return builder


def pick_prefixes(rng, builder, table, count):
    prefixes = sorted(builder.tables[table].prefix_list())
    return rng.sample(prefixes, count)


def fresh_prefixes(seed, builder, table, count):
    pool = kp.PrefixSet(random.Random(seed))
    for prefix in builder.tables[table].prefix_list():
        pool.add(prefix)
    drawn = []
    for _ in range(count):
        prefix = pool.draw()
        pool.add(prefix)
        drawn.append(prefix)
    return drawn


def mixed_changes(rng, builder, table, seed, adds, dels, sets):
    changes = [("add", prefix) for prefix in fresh_prefixes(seed, builder, table, adds)]
    chosen = pick_prefixes(rng, builder, table, dels + sets)
    changes += [("del", prefix) for prefix in chosen[:dels]]
    changes += [("set", prefix._replace(hop=prefix.hop ^ 0x5A5A)) for prefix in chosen[dels:]]
    return changes


def directed_updates(out, name, title, sets, rounds, keys_count, depths=None):
    """Write a case of given update rounds, run twice so that the keys see every version.

    rounds(builder, rng) yields (table, changes, form, depth) and may add
    script lines between them.
    """
    touched = []
    draft = kt.Builder()
    draft.checking = False
    draft.load(sets, depths)
    for table, changes, _, _ in rounds(draft, random.Random(name), lambda *args: draft.update(
            args[0], args[1], args[2], depth=args[3])):
        touched += [(table, prefix) for kind, prefix in changes if kind != "default"]
    keys = update_keys(f"{name}-keys", sets, touched, keys_count)

    builder = load_for_updates(sets, keys, depths)
    for _ in rounds(builder, random.Random(name), lambda *args: builder.update(
            args[0], args[1], args[2], depth=args[3])):
        pass
    finish_updates(out, name, title, builder, keys)
    return builder


def case_publish_root(out):
    sets = kp.spread("publish_root", 600, (0, 1))

    def rounds(builder, rng, update):
        for index in range(6):
            table = index % 2
            changes = mixed_changes(rng, builder, table, f"publish_root-{index}", 3, 2, 2)
            if index == 4:
                changes.append(("default", 0x0D0D))
            form = "rebuild" if index in (2, 5) else "root"
            depth = builder.tables[table].depth + 1 if index == 2 else None
            update(table, changes, form, depth)
            yield table, changes, form, depth

    directed_updates(out, "publish_root", "root register publishes with lookups in flight",
                     sets, rounds, 3000)


def case_publish_subtree(out):
    sets = {0: kp.random_set("publish_subtree", 1200)}

    def rounds(builder, rng, update):
        for index in range(8):
            if index % 2:
                changes = mixed_changes(rng, builder, 0, f"publish_subtree-{index}", 1, 0, 0)
            else:
                changes = mixed_changes(rng, builder, 0, f"publish_subtree-{index}", 0, 0, 1)
            level = builder.tables[0].depth - 2
            plan = update(0, changes, level, None)
            if plan.publish != "node" or plan.root.leaf:
                raise CaseError("publish_subtree: the publish is not an internal node commit")
            yield 0, changes, level, None

    directed_updates(out, "publish_subtree", "in-place commits of live internal nodes with "
                     "lookups in flight", sets, rounds, 3000)


def case_epoch_wrap(out):
    sets = kp.spread("epoch_wrap", 400, (0, 1))

    def rounds(builder, rng, update):
        builder.script.mark("wrap")
        for index in range(6):
            table = index % 2
            changes = mixed_changes(rng, builder, table, f"epoch_wrap-{index}", 1, 1, 1)
            plan = update(table, changes, "root", None)
            if len(plan.fresh) < 3:
                raise CaseError("epoch_wrap: an update writes fewer than three words")
            yield table, changes, "root", None

    directed_updates(out, "epoch_wrap", "updates published and drained across the epoch wrap",
                     sets, rounds, 2000)


def case_drain_stalled(out):
    sets = {0: kp.random_set("drain_stalled", 500)}

    def rounds(builder, rng, update):
        builder.script.mark("stall")
        changes = mixed_changes(rng, builder, 0, "drain_stalled", 2, 2, 2)
        plan = update(0, changes, "root", None)
        if len(plan.freed) < kt.MAX_DEPTH:
            raise CaseError("drain_stalled: the publish frees too few words")
        builder.script.mark("release")
        yield 0, changes, "root", None

    builder = directed_updates(out, "drain_stalled", "a publish, drain and reclaim while the "
                               "result bus holds eight depth-7 lookups", sets, rounds, 400,
                               depths={0: kt.MAX_DEPTH})
    if builder.tables[0].depth != kt.MAX_DEPTH:
        raise CaseError("drain_stalled: the table is not at depth 7")


def case_reset_commit(out):
    sets = kp.spread("reset_commit", 600, (0, 1))

    def rounds(builder, rng, update):
        done = 0
        candidates = [(table, prefix) for table in (0, 1)
                      for prefix in pick_prefixes(rng, builder, table, 40)]
        for table, prefix in candidates:
            changes = [("set", prefix._replace(hop=prefix.hop ^ 0x3C3C))]
            try:
                plan = builder.plan(table, changes)
            except kt.NoRoom:
                continue
            if plan.publish != "node" or plan.fresh:
                continue
            builder.script.mark("reset_commit")
            builder.apply(plan)
            yield table, changes, "auto", None
            done += 1
            if done == 4:
                return
        raise CaseError("reset_commit: too few in-place commits found")

    directed_updates(out, "reset_commit", "in-place commits that a reset may cut", sets, rounds,
                     2000)


def case_epoch_admission(out):
    sets = {7: kp.random_set("epoch_admission", 300)}
    rng = random.Random("epoch_admission")
    builder = load_for_updates(sets, [], depths={7: kt.MAX_DEPTH})
    reference = kt.Reference(sets[7])
    keys = []

    # Each update gives one prefix a new next hop and rewrites the root in place, and its key
    # gets a different result from the old and the new table
    for prefix in pick_prefixes(rng, builder, 7, 60):
        changed = prefix._replace(hop=prefix.hop ^ 0x0F0F)
        low, high = kp.span(prefix)
        addr = low + rng.randrange(high - low + 1)
        old = reference.lookup(addr)
        reference.remove(prefix)
        reference.add(changed)
        if reference.lookup(addr) == old:
            reference.remove(changed)
            reference.add(prefix)
            continue
        plan = builder.update(7, [("set", changed)], 0)
        if plan.publish != "node" or plan.parent is not None:
            raise CaseError("epoch_admission: the publish is not a root commit")
        keys.append((7, addr))
        if len(keys) == 10:
            break
    if len(keys) < 10:
        raise CaseError("epoch_admission: too few prefixes change a key's result")
    builder.include_keys(keys)
    finish_updates(out, "epoch_admission", "root commits of a depth-7 table, each with a key "
                   "whose result it changes", builder, keys)


def case_reset_traffic(out):
    sets = kp.spread("reset_traffic", 800, (0, 1, 2, 3))
    keys = kp.draw_keys("reset_traffic-keys", sets, 3000, tables=range(kt.TABLES))

    def restore(builder):
        builder.script.mark("traffic")
        builder.script.mark("reset")
        for table in range(kt.TABLES):
            builder.script.root(table, builder.roots[table])

    builder = kt.Builder()
    builder.load(sets)
    restore(builder)
    builder.include_keys(keys)
    builder.check_all("reset_traffic")
    expects = [builder.expect_key(table, addr) for table, addr in keys]
    builder.script.mark("end")
    write_case(out, "reset_traffic", "a reset in mid-traffic, then the root registers "
               "rewritten", builder, keys, expects)


# Harder cases


def place_plan(builder, plan):
    """Write the new words of a planned update, before its publish."""
    if plan.publish == "node":
        builder.place(plan.root, False)
    elif plan.root is not None and plan.root.addr is None:
        builder.place(plan.root, True)


def publish_plan(builder, plan):
    """Write the model changes and the publishing write of a placed update, with no drain."""
    state = builder.tables[plan.table]
    check = builder.checks[plan.table]
    script = builder.script
    for kind, prefix in plan.changes:
        if kind == "add":
            script.add(plan.table, prefix)
        elif kind == "del":
            script.delete(plan.table, prefix)
        elif kind == "set":
            script.set_hop(plan.table, prefix)
        else:
            script.default(plan.table, prefix)
        if builder.checking:
            check.change(kind, prefix)
    state.prefixes = plan.prefixes
    state.lows = plan.lows
    state.lengths = plan.lengths
    state.default = plan.default
    state.starts, state.results = plan.starts, plan.results
    script.publish()
    if plan.publish == "node":
        builder.write(plan.root)
        if plan.parent is None:
            state.root = plan.root
        else:
            plan.parent.slots[plan.index] = plan.root
    else:
        state.root = plan.root
        state.depth = plan.depth
        builder.roots[plan.table] = state.value()
        script.root(plan.table, builder.roots[plan.table])
    builder.updates += 1


def reclaim(builder, plans, where):
    """Drain once after several publishes and reclaim every word that they freed."""
    builder.script.drain()
    freed = sorted(addr for plan in plans for addr in plan.freed)
    if freed:
        builder.script.free(freed)
        for addr in freed:
            builder.image[addr] = kt.POISON
        builder.memory.give(freed)
    if builder.checking:
        builder.check_all(where)
    builder.stats()


def case_root_then_commit(out):
    name = "root_then_commit"
    hot = net("3fff:1234::/32", 0x0A0A)
    table0 = [prefix for prefix in kp.random_set(f"{name}-0", 400)
              if (prefix.value, prefix.length) != (hot.value, hot.length)]
    sets = {0: table0 + [hot], 1: kp.random_set(f"{name}-1", 150)}
    rng = random.Random(name)
    keys = [(0, kp.key_inside(rng, hot)) for _ in range(1500)]
    keys += kp.draw_keys(f"{name}-keys", sets, 500)
    builder = load_for_updates(sets, keys, depths={0: kt.MAX_DEPTH})

    # Each round publishes table 1 by its root, then at once a leaf of table 0 in place, and
    # only then drains. A table 0 key accepted before the root write may read the new leaf.
    for index in range(30):
        changes = mixed_changes(rng, builder, 1, f"{name}-{index}", 0, 0, 1)
        root_plan = builder.plan(1, changes, "root")
        place_plan(builder, root_plan)
        hop = builder.tables[0].prefixes[(hot.value, hot.length)]
        leaf_plan = builder.plan(0, [("set", hot._replace(hop=hop ^ 0x0F0F))])
        if leaf_plan.publish != "node" or not leaf_plan.root.leaf or leaf_plan.fresh:
            raise CaseError(f"{name}: the table 0 publish is not an in-place leaf commit")
        publish_plan(builder, root_plan)
        publish_plan(builder, leaf_plan)
        reclaim(builder, [root_plan, leaf_plan], f"round {index}")
    finish_updates(out, name, "a root publish of table 1, then at once an in-place leaf "
                   "publish of table 0", builder, keys)


def case_root_volley(out):
    name = "root_volley"
    sets = {table: kp.random_set(f"{name}-{table}", 150) for table in range(kt.TABLES)}
    depths = {table: kt.MAX_DEPTH for table in range(0, kt.TABLES, 2)}

    # Write the new paths of all eight tables first, then their eight root writes back to back
    # and one drain, which the update rules allow because each write publishes its own table
    def rounds(builder, rng, _):
        for index in range(12):
            plans = []
            for table in rng.sample(range(kt.TABLES), kt.TABLES):
                changes = mixed_changes(rng, builder, table, f"{name}-{index}-{table}",
                                        rng.randint(0, 2), rng.randint(0, 1), 1)
                if rng.random() < 0.1:
                    changes.append(("default", rng.getrandbits(16)))
                try:
                    plan = builder.plan(table, changes, "root")
                except (kt.BuildError, kt.NoRoom):
                    continue
                place_plan(builder, plan)
                plans.append(plan)
            for plan in plans:
                publish_plan(builder, plan)
                yield plan.table, plan.changes, "root", None
            reclaim(builder, plans, f"volley {index}")

    directed_updates(out, name, "root publishes of eight tables back to back, then one drain",
                     sets, rounds, 2000, depths=depths)


def case_publish_burst(out):
    sets = kp.spread("publish_burst", 1600, range(kt.TABLES))
    random_updates(out, "publish_burst", "random updates with no drain after a publish that "
                   "frees nothing, so in-place publishes follow each other", sets, 150, 2000,
                   defaults=0.04, full_every=10, forms=(("auto", 1.0),), needed_drains=True)


def case_parity_bits(out):
    name = "parity_bits"
    sets = kp.spread(name, 1700, range(kt.TABLES))
    rng = random.Random(name)

    # Flip word bit b in leaf b alone. Thin leaves leave most staging parts unchanged from one
    # word to the next, which keeps the load short.
    def inject(builder):
        leaves = []
        for table in range(kt.TABLES):
            depth = builder.tables[table].depth
            leaves += [(table, item) for item in builder.nodes_at(table, depth - 1)]
        rng.shuffle(leaves)
        if len(leaves) < kt.WORD_BITS:
            raise CaseError(f"{name}: {len(leaves)} leaves for {kt.WORD_BITS} bits")
        faults = {}
        extra = []
        for bit, (table, (node, lower, upper)) in enumerate(leaves[:kt.WORD_BITS]):
            builder.write_raw(node.addr, kt.flip(builder.image[node.addr], bit))
            faults[node.addr] = kt.PARITY
            extra += range_keys(rng, table, lower, upper, 2)
        return faults, extra

    keys = kp.draw_keys(f"{name}-keys", sets, 500)
    static(out, name, "each of the 1,044 word bits flipped in a leaf of its own", sets, keys,
           inject=inject, fill=3)


def every_length(addr, hop):
    """Return a prefix of every length 0 to 128 on one address."""
    return [kp.make(addr & kp.mask(length), length, (hop + length) & 0xFFFF)
            for length in range(kp.ADDR_BITS + 1)]


def sibling_pairs(addr, hop):
    """Return for each length 1 to 128 the prefix on addr and its sibling one bit apart."""
    pairs = []
    for length in range(1, kp.ADDR_BITS + 1):
        other = addr ^ (1 << (kp.ADDR_BITS - length))
        pairs.append(kp.make(addr & kp.mask(length), length, (hop + 2 * length) & 0xFFFF))
        pairs.append(kp.make(other & kp.mask(length), length, (hop + 2 * length + 1) & 0xFFFF))
    return pairs


def distinct(prefixes):
    found = {}
    for prefix in prefixes:
        found.setdefault((prefix.value, prefix.length), prefix)
    return list(found.values())


def corner_keys(name, sets, count):
    """Keys at every endpoint, one bit away from the first prefixes, and at the address ends."""
    keys = []
    for table, prefixes in sets.items():
        keys += kp.boundary_keys(table, prefixes)
        for prefix in prefixes[:16]:
            keys += [(table, prefix.value ^ (1 << bit)) for bit in range(0, kp.ADDR_BITS, 7)]
    for table in range(kt.TABLES):
        keys += [(table, 0), (table, kp.ALL_ONES), (table, 1 << 127), (table, (1 << 127) - 1)]
    keys += kp.draw_keys(f"{name}-keys", sets, count, tables=range(kt.TABLES))
    return interleave(f"{name}-order", dict.fromkeys(keys))


def case_all_lengths_d7(out):
    name = "all_lengths_d7"
    rng = random.Random(name)
    top = kp.ALL_ONES
    half = 1 << 127
    sets = {
        0: every_length(rng.getrandbits(kp.ADDR_BITS), 0x1000),
        1: every_length(top, 0x2000),
        2: every_length(0, 0x3000),
        3: distinct(every_length(half, 0x4000) + every_length(half - 1, 0x4100)),
        4: distinct([prefix for _ in range(3)
                     for prefix in every_length(rng.getrandbits(kp.ADDR_BITS),
                                                rng.getrandbits(16))]),
        5: [kp.make(addr & kp.mask(length), length, length) for length in range(129)
            for addr in [rng.getrandbits(kp.ADDR_BITS)]],
        6: distinct(sibling_pairs(rng.getrandbits(kp.ADDR_BITS), 0x6000)
                    + sibling_pairs(top, 0x6400) + sibling_pairs(0, 0x6800)),
        7: [kp.make(0, 128, 0x7001), kp.make(1, 128, 0x7002), kp.make(0, 127, 0x7003),
            kp.make(top, 128, 0x7004), kp.make(top - 1, 127, 0x7005),
            kp.make(top - 1, 128, 0x7006), kp.make(half - 1, 128, 0x7007),
            kp.make(half, 128, 0x7008), kp.make(half, 1, 0x7009), kp.make(0, 1, 0x700A),
            kp.make(0, 0, 0x700B), kp.make(top & kp.mask(64), 64, 0x700C),
            kp.make(0, 64, 0x700D), kp.make(top & kp.mask(2), 2, 0x700E)],
    }
    depths = {table: kt.MAX_DEPTH for table in sets}
    static(out, name, "every length 0 to 128 on one address, chains at both ends of the "
           "address space and siblings one bit apart, all at depth 7", sets,
           corner_keys(name, sets, 1000), depths=depths)


def case_sparse_d7(out):
    sets = {
        0: [net("::/0", 0x0100)],
        1: [net("2001:db8::1/128", 0x0101)],
        2: [net("8000::/1", 0x0102)],
        3: [kp.make(kp.ALL_ONES, 128, 0x0103)],
        4: [net("::/128", 0x0104), net("::/0", 0x0105)],
        6: [net("::/0", 0x0106)],
        7: [net("2001:db8::/32", 0x0107), net("2001:db8::/48", 0x0108)],
    }
    depths = {0: 7, 1: 7, 2: 7, 3: 7, 4: 6, 6: 1, 7: 2}
    defaults = {table: 0xE000 + table for table in range(kt.TABLES)}
    static(out, "sparse_d7", "tables of one or two prefixes stretched to depth 7, so that "
           "nodes hold no key", sets, corner_keys("sparse_d7", sets, 1000), depths=depths,
           defaults=defaults)


def equivalent(rng, node):
    """Encode a node again so that every address gets the same branch.

    One key is stored twice with a slot after it that no address selects,
    the stored next hop of every miss is random, and the keys are shuffled
    with random unused fields.
    """
    keys = list(node.keys)
    if node.leaf:
        values = [slot if slot & kt.HIT else rng.getrandbits(kp.HOP_BITS) for slot in node.slots]
    else:
        values = [child.addr for child in node.slots]
    # Leave a single key alone, since scramble must find an order of the keys that is not sorted
    if 1 < len(keys) < kt.NODE_KEYS:
        index = rng.randrange(len(keys))
        keys.insert(index + 1, keys[index])
        values.insert(index + 1, rng.getrandbits(kt.SLOT_BITS) if node.leaf else values[0])
    kind = kt.KIND_LEAF if node.leaf else kt.KIND_INTERNAL
    return scramble(rng, kt.encode(kind, keys, values))


def case_rewrite_storm(out):
    name = "rewrite_storm"
    sets = {table: kp.random_set(f"{name}-{table}", 300) for table in range(4)}
    keys = kp.draw_keys(f"{name}-keys", sets, 1500)
    builder = load_for_updates(sets, keys, depths={table: kt.MAX_DEPTH for table in sets})
    expects = [builder.expect_key(table, addr) for table, addr in keys]

    # Take the first and a middle node of every level of every table
    hot = {}
    for table in sets:
        for level in range(kt.MAX_DEPTH):
            nodes = builder.nodes_at(table, level)
            for node, _, _ in (nodes[0], nodes[len(nodes) // 2]):
                hot[node.addr] = node
    free = sorted(set(range(builder.node_words)) - builder.memory.used)
    rng = random.Random(name)

    # Rewrite every hot word in random order, then poison a burst of free words
    for index in range(12):
        for node in rng.sample(list(hot.values()), len(hot)):
            word = equivalent(rng, node) if index % 2 == 0 else node.word()
            builder.write_raw(node.addr, word)
        if index < 2:
            builder.check_all(f"{name} round {index}")
        builder.script.free(rng.sample(free, 64))
    builder.check_all(f"{name} end")
    if any(builder.expect_key(table, addr) != expect
           for (table, addr), expect in zip(keys, expects)):
        raise CaseError(f"{name}: a rewrite changed the outcome of a key")
    builder.script.mark("end")
    write_case(out, name, "hot live words rewritten between equivalent encodings under "
               "traffic", builder, keys, expects, f", {len(hot)} hot words")


CASES = {
    "regs": case_regs,
    "empty": case_empty,
    "default_route": case_default_route,
    "host_route": case_host_route,
    "all_ones": case_all_ones,
    "nested": case_nested,
    "adjacent": case_adjacent,
    "endpoints": case_endpoints,
    "depths": case_depths,
    "depth7": case_depth7,
    "full_one": case_full_one,
    "full_eight": case_full_eight,
    "random": case_random,
    "parity": case_parity,
    "format_kind": case_format_kind,
    "format_ptr": case_format_ptr,
    "key_order": case_key_order,
    "publish_root": case_publish_root,
    "publish_subtree": case_publish_subtree,
    "update_mix": case_update_mix,
    "epoch_wrap": case_epoch_wrap,
    "epoch_admission": case_epoch_admission,
    "reset_traffic": case_reset_traffic,
    "drain_stalled": case_drain_stalled,
    "reset_commit": case_reset_commit,
    "update_long": case_update_long,
    "root_then_commit": case_root_then_commit,
    "root_volley": case_root_volley,
    "publish_burst": case_publish_burst,
    "parity_bits": case_parity_bits,
    "all_lengths_d7": case_all_lengths_d7,
    "sparse_d7": case_sparse_d7,
    "rewrite_storm": case_rewrite_storm,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--out", required=True)
    parser.add_argument("cases", nargs="*")
    args = parser.parse_args()
    names = args.cases or list(CASES)
    unknown = [name for name in names if name not in CASES]
    if unknown:
        print(f"FAIL kac_lpm_cases: unknown case {' '.join(unknown)}")
        return 1
    os.makedirs(args.out, exist_ok=True)
    start = time.monotonic()
    for name in names:
        began = time.monotonic()
        try:
            CASES[name](args.out)
        except (CaseError, kt.BuildError, kt.CheckError, kt.NoRoom, ValueError) as error:
            print(f"FAIL kac_lpm_cases: {name}: {error}", flush=True)
            return 1
        print(f"    {time.monotonic() - began:.1f} s", flush=True)
    print(f"PASS kac_lpm_cases: {len(names)} cases in {time.monotonic() - start:.1f} s",
          flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
