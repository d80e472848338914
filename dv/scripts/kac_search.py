#!/usr/bin/env python3
"""Kerry-ACL search procedure and case checker.

Usage:
  kac_search.py CASE_DIR [CASE_DIR ...]

Replays CASE_DIR/prog.txt on a model of the host registers and RAMs, runs
the Search order procedure of the interface specification on the resulting
image for every key of keys.txt, and compares each result with a linear
search of the rule list. At every PUBLISH it checks the keys against the
versions before and after the publishing write. It also compares the reads
column of keys.txt with the procedure's count. A publish by a node commit
must rewrite a reachable word and change exactly one of its pointers. It
prints PASS or FAIL per case and exits non-zero on any failure.

Options:
  --sample N   check at most N keys at intermediate versions (default 500)
"""

import argparse
import bisect
import os
import sys
import zlib

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import kac_tables as kt  # noqa: E402

OK = 0
OVERRUN = 1
PARITY = 2


class Stop(Exception):
    def __init__(self, error):
        super().__init__(error)
        self.error = error


class Settings:
    __slots__ = ("ktype", "bound", "default_action", "wildcard", "lengths")

    def __init__(self):
        self.ktype = 0
        self.bound = 0
        self.default_action = 0
        self.wildcard = 0
        self.lengths = [0] * 5

    def copy(self):
        other = Settings()
        other.ktype = self.ktype
        other.bound = self.bound
        other.default_action = self.default_action
        other.wildcard = self.wildcard
        other.lengths = list(self.lengths)
        return other

    def length_vector(self):
        vector = 0
        for index, value in enumerate(self.lengths):
            vector |= value << (32 * index)
        return vector & ~1


class HostModel:
    """Registers and RAMs as seen through the host port."""

    def __init__(self, node_words=kt.NODE_WORDS):
        self.node_words = node_words
        self.stage = [0] * 7
        self.filter = [None] * kt.FILTER_WORDS
        self.roots = [None] * kt.ROOT_ENTRIES
        self.banks = [[None] * node_words, [None] * node_words]
        self.settings = [Settings() for _ in range(8)]
        self.epoch = 0

    def snapshot(self):
        other = HostModel.__new__(HostModel)
        other.node_words = self.node_words
        other.stage = list(self.stage)
        other.filter = list(self.filter)
        other.roots = list(self.roots)
        other.banks = [list(self.banks[0]), list(self.banks[1])]
        other.settings = [settings.copy() for settings in self.settings]
        other.epoch = self.epoch
        return other

    def decode(self, addr):
        """Return the kind of register at addr, None when unmapped."""
        if addr in (kt.REG_ID, kt.REG_VERSION, kt.REG_PARAMS, kt.REG_COMMIT_EPOCH,
                    kt.REG_DRAIN_EPOCH, 0x020, 0x024, 0x028, 0x02C, kt.REG_COMMIT):
            return "global"
        if kt.REG_STAGE0 <= addr <= kt.REG_STAGE0 + 24 and addr % 4 == 0:
            return "stage"
        if kt.REG_TABLE <= addr < kt.REG_TABLE + 8 * kt.TABLE_STRIDE and addr % 4 == 0:
            if (addr - kt.REG_TABLE) % kt.TABLE_STRIDE <= kt.TBL_LENGTH0 + 16:
                return "table"
        return None

    def write(self, addr, data):
        """Apply a host write. Returns False when it is answered SLVERR."""
        kind = self.decode(addr)
        if kind is None:
            return False
        if kind == "stage":
            self.stage[(addr - kt.REG_STAGE0) // 4] = data
        elif kind == "table":
            table, offset = divmod(addr - kt.REG_TABLE, kt.TABLE_STRIDE)
            settings = self.settings[table]
            if offset == kt.TBL_KEY_TYPE:
                settings.ktype = data & 1
            elif offset == kt.TBL_BOUND:
                settings.bound = data & 0x1FFF
            elif offset == kt.TBL_DEFAULT:
                settings.default_action = data & 0xFFFF
            elif offset == kt.TBL_WILDCARD:
                settings.wildcard = data & 0x83FFFFFF
            else:
                index = (offset - kt.TBL_LENGTH0) // 4
                settings.lengths[index] = data & (0xFFFFFFFE if index == 0 else 0xFFFFFFFF)
            self.epoch = (self.epoch + 1) & 0xFFFF
        elif addr == kt.REG_COMMIT:
            target = data >> 16 & 3
            index = data & 0xFFF
            if target in (kt.TARGET_NODE0, kt.TARGET_NODE1):
                if index >= self.node_words:
                    return False
                word = 0
                for position in range(7):
                    word |= self.stage[position] << (32 * position)
                self.banks[target][index] = word
            elif target == kt.TARGET_ROOT:
                self.roots[index] = self.stage[0] & 0xFFFFFFF
            else:
                if index >= kt.FILTER_WORDS:
                    return False
                self.filter[index] = self.stage[0]
            self.epoch = (self.epoch + 1) & 0xFFFF
        return True

    def read(self, addr):
        """Return the read data, or None when answered SLVERR."""
        kind = self.decode(addr)
        if kind is None:
            return None
        if kind == "stage":
            return self.stage[(addr - kt.REG_STAGE0) // 4]
        if kind == "table":
            table, offset = divmod(addr - kt.REG_TABLE, kt.TABLE_STRIDE)
            settings = self.settings[table]
            if offset == kt.TBL_KEY_TYPE:
                return settings.ktype
            if offset == kt.TBL_BOUND:
                return settings.bound
            if offset == kt.TBL_DEFAULT:
                return settings.default_action
            if offset == kt.TBL_WILDCARD:
                return settings.wildcard
            index = (offset - kt.TBL_LENGTH0) // 4
            value = settings.lengths[index]
            return value | (settings.wildcard >> 31) if index == 0 else value
        fixed = {kt.REG_ID: kt.ID_VALUE, kt.REG_VERSION: kt.VERSION_VALUE,
                 kt.REG_PARAMS: kt.params_value(self.node_words),
                 kt.REG_COMMIT_EPOCH: self.epoch, kt.REG_DRAIN_EPOCH: self.epoch,
                 kt.REG_COMMIT: 0}
        return fixed.get(addr, 0)


# Search procedure


class Searcher:
    """The Search order procedure run on one image."""

    def __init__(self, model):
        self.model = model
        self.nodes = {}
        self.root_cache = {}

    def node(self, ktype, ptr):
        """Return the decoded node at ptr, or None when it fails parity."""
        cache_key = (ktype, ptr & 0xFFF if ktype else ptr)
        if cache_key in self.nodes:
            return self.nodes[cache_key]
        addr = ptr & 0xFFF
        if addr >= self.model.node_words:
            raise AssertionError(f"pointer {ptr:#x} is past the node banks")
        if ktype == kt.IPV4:
            word = self.model.banks[ptr >> 12][addr]
            if word is None:
                raise AssertionError(f"read of unwritten word {ptr >> 12}:{addr:#x}")
            if kt.parity(word):
                decoded = None
            else:
                decoded = decode_common(word) + (
                    word >> 44 & 0xFFFFFFFF, word >> 38 & 0x3F,
                    word >> 6 & 0xFFFFFFFF, word & 0x3F)
        else:
            low = self.model.banks[0][addr]
            high = self.model.banks[1][addr]
            if low is None or high is None:
                raise AssertionError(f"read of unwritten pair {addr:#x}")
            if kt.parity(low) or kt.parity(high):
                decoded = None
            else:
                dst = (high & ((1 << 79) - 1)) << 49 | (low & ((1 << 49) - 1))
                decoded = decode_common(low) + (
                    high >> 79 & ((1 << 128) - 1), high >> 215 & 0xFF,
                    dst, high >> 207 & 0xFF)
        self.nodes[cache_key] = decoded
        return decoded

    def run(self, table, key, bound=None, trace=None):
        """Return ((hit, rule, action, error), reads) for key in table.

        bound overrides the table's BOUND setting. trace, when a dict, receives
        the positive k1 values, root reads and node pointers read.
        """
        model = self.model
        settings = model.settings[table]
        ktype = settings.ktype
        width = kt.WIDTH[ktype]
        limit = settings.bound if bound is None else bound
        src, dst, sport, dport, proto = split_key(key, ktype)
        state = {"best": None, "action": 0, "reads": 0}
        visited = []
        vector = settings.length_vector() & ((1 << (width + 1)) - 1)
        if trace is not None:
            trace.setdefault("positive", [])
            trace.setdefault("roots", [])
            trace.setdefault("nodes", [])
            trace.setdefault("tries", 0)

        def read(ptr):
            if state["reads"] >= limit:
                raise Stop(OVERRUN)
            state["reads"] += 1
            if trace is not None:
                trace["nodes"].append(ptr & 0xFFF if ktype else ptr)
            fields = self.node(ktype, ptr)
            if fields is None:
                raise Stop(PARITY)
            return fields

        def matches(fields):
            (_, _, _, _, rule, action, rtable, pany, rproto, dphi, dplo, sphi, splo,
             rsrc, rslen, rdst, rdlen) = fields
            if rtable != table or not splo <= sport <= sphi or not dplo <= dport <= dphi:
                return False
            if not pany and rproto != proto:
                return False
            if rslen > width or rdlen > width:
                return False
            smask = ((1 << rslen) - 1) << (width - rslen)
            dmask = ((1 << rdlen) - 1) << (width - rdlen)
            return (src ^ rsrc) & smask == 0 and (dst ^ rdst) & dmask == 0

        def update(fields):
            hit = matches(fields)
            best = state["best"]
            if hit and (best is None or fields[4] < best):
                state["best"] = fields[4]
                state["action"] = fields[5]
            return hit

        def search(ptr):
            if trace is not None:
                trace["tries"] += 1
            depth = 0
            while ptr & 0xFFF != kt.NULL_ADDR:
                head = read(ptr)
                if head[3]:
                    best = state["best"]
                    stop = matches(head) or (best is not None and head[4] >= best)
                    update(head)
                    if stop:
                        return
                else:
                    word = head
                    while True:
                        best = state["best"]
                        stop = (matches(word) or (best is not None and word[4] >= best)
                                or word[0] & 0xFFF == kt.NULL_ADDR)
                        update(word)
                        if stop:
                            break
                        word = read(word[0])
                if depth == width:
                    return
                ptr = head[1] if dst >> (width - 1 - depth) & 1 else head[2]
                depth += 1

        try:
            for length in range(width, 0, -1):
                if not vector >> length & 1:
                    continue
                k1, k2 = hash_key(table, ktype, src, length)
                if not (model.filter[k1 >> 5] >> (k1 & 31) & 1
                        and model.filter[128 + (k2 >> 5)] >> (k2 & 31) & 1):
                    continue
                if trace is not None:
                    trace["positive"].append((length, k1))
                if k1 in visited:
                    continue
                if len(visited) < kt.VISITED_MAX:
                    visited.append(k1)
                entry = model.roots[k1]
                if entry is None:
                    raise AssertionError(f"read of unwritten root entry {k1:#x}")
                if trace is not None:
                    trace["roots"].append(k1)
                if kt.parity(entry):
                    raise Stop(PARITY)
                if not entry >> 26 & 1 or entry >> 25 & 1 != ktype:
                    continue
                if state["best"] is not None and entry & 0xFFF >= state["best"]:
                    continue
                search(entry >> 12 & 0x1FFF)
            wild = settings.wildcard
            if (wild >> 31 & 1 and wild >> 25 & 1 == ktype
                    and (state["best"] is None or wild & 0xFFF < state["best"])):
                search(wild >> 12 & 0x1FFF)
        except Stop as stop:
            return (0, 0, settings.default_action, stop.error), state["reads"]
        if state["best"] is None:
            return (0, 0, settings.default_action, OK), state["reads"]
        return (1, state["best"], state["action"], OK), state["reads"]


def decode_common(word):
    """Return (next, right, left, prio, rule, action, table, pany, proto,
    dport_hi, dport_lo, sport_hi, sport_lo)."""
    return (word >> 210 & 0x1FFF, word >> 197 & 0x1FFF, word >> 184 & 0x1FFF,
            word >> 183 & 1, word >> 171 & 0xFFF, word >> 155 & 0xFFFF,
            word >> 152 & 7, word >> 151 & 1, word >> 143 & 0xFF,
            word >> 127 & 0xFFFF, word >> 111 & 0xFFFF, word >> 95 & 0xFFFF,
            word >> 79 & 0xFFFF)


def split_key(key, ktype):
    src = key >> 168 & ((1 << 128) - 1)
    dst = key >> 40 & ((1 << 128) - 1)
    if ktype == kt.IPV4:
        src &= 0xFFFFFFFF
        dst &= 0xFFFFFFFF
    return src, dst, key >> 24 & 0xFFFF, key >> 8 & 0xFFFF, key & 0xFF


def make_key(src, dst, sport, dport, proto):
    return src << 168 | dst << 40 | sport << 24 | dport << 8 | proto


def hash_key(table, ktype, src, length):
    width = kt.WIDTH[ktype]
    masked = src & (((1 << length) - 1) << (width - length))
    crc = zlib.crc32(bytes([table]) + masked.to_bytes(width // 8, "big") + bytes([length]))
    return crc & 0xFFF, crc >> 20 & 0xFFF


# Reference searches


def rule_matches(rule, table, key):
    src, dst, sport, dport, proto = split_key(key, rule.ktype)
    width = kt.WIDTH[rule.ktype]
    return (rule.table == table
            and (src ^ rule.src) & kt.prefix_mask(rule.slen, width) == 0
            and (dst ^ rule.dst) & kt.prefix_mask(rule.dlen, width) == 0
            and rule.splo <= sport <= rule.sphi and rule.dplo <= dport <= rule.dphi
            and (rule.pany or rule.proto == proto))


def linear_search(rules, table, key):
    """Return the lowest-ID matching rule by scanning the whole list, or None."""
    for rule in sorted(rules, key=lambda item: item.rid):
        if rule_matches(rule, table, key):
            return rule
    return None


class FieldIndex:
    """Exact match of a rule list by per-field rule bitmaps.

    Each field's value line is cut at every range boundary, and each piece
    holds the bitmap of rules whose range covers it. A key's result is the
    lowest set bit of the AND of its five pieces and its table's bitmap. It
    gives the linear-search answer fast enough for 20,000 keys on 4,096 rules,
    and is itself checked against linear_search on a sample.
    """

    def __init__(self, rules):
        self.rules = {rule.rid: rule for rule in rules}
        self.tables = {}
        for rule in rules:
            self.tables[rule.table] = self.tables.get(rule.table, 0) | 1 << rule.rid
        self.fields = []
        for getter in (self.src_range, self.dst_range, self.sport_range,
                       self.dport_range, self.proto_range):
            self.fields.append(self.cut([(getter(rule), rule.rid) for rule in rules]))

    @staticmethod
    def src_range(rule):
        width = kt.WIDTH[rule.ktype]
        low = rule.src & kt.prefix_mask(rule.slen, width)
        return low, low + (1 << (width - rule.slen)) - 1

    @staticmethod
    def dst_range(rule):
        width = kt.WIDTH[rule.ktype]
        low = rule.dst & kt.prefix_mask(rule.dlen, width)
        return low, low + (1 << (width - rule.dlen)) - 1

    @staticmethod
    def sport_range(rule):
        return rule.splo, rule.sphi

    @staticmethod
    def dport_range(rule):
        return rule.dplo, rule.dphi

    @staticmethod
    def proto_range(rule):
        return (0, 255) if rule.pany else (rule.proto, rule.proto)

    @staticmethod
    def cut(ranges):
        starts = {}
        ends = {}
        for (low, high), rid in ranges:
            starts.setdefault(low, []).append(rid)
            ends.setdefault(high + 1, []).append(rid)
        points = sorted(set(starts) | set(ends) | {0})
        bitmap = 0
        bounds = []
        maps = []
        for point in points:
            for rid in ends.get(point, ()):
                bitmap &= ~(1 << rid)
            for rid in starts.get(point, ()):
                bitmap |= 1 << rid
            bounds.append(point)
            maps.append(bitmap)
        return bounds, maps

    def search(self, table, key, ktype):
        values = split_key(key, ktype)
        bitmap = self.tables.get(table, 0)
        for (bounds, maps), value in zip(self.fields, values):
            if not bitmap:
                break
            bitmap &= maps[bisect.bisect_right(bounds, value) - 1]
        if not bitmap:
            return None
        return self.rules[(bitmap & -bitmap).bit_length() - 1]


def expected(rule, settings):
    if rule is None:
        return (0, 0, settings.default_action, OK)
    return (1, rule.rid, rule.action, OK)


def apply_bound(result, reads, bound, settings):
    if reads > bound:
        return (0, 0, settings.default_action, OVERRUN)
    return result


# Case files


def read_keys(path):
    keys = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            table, key, reads = line.split()
            keys.append((int(table, 16), int(key, 16), int(reads, 16)))
    return keys


def read_program(path):
    steps = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            steps.append(line.split())
    return steps


class CaseError(Exception):
    pass


def check_keys(model, rules, keys, label, sample=None, reads_column=False, faults=None,
               index=None, must=()):
    """Compare the procedure with the reference for keys on model.

    faults maps a key index to the result expected instead of the reference
    (parity cases). With sample, at most that many keys are checked, evenly
    spread, plus the keys listed in must. Returns the list of (result, reads).
    """
    searcher = Searcher(model)
    if index is None:
        index = FieldIndex(rules)
    chosen = range(len(keys))
    if sample is not None and len(keys) > sample:
        step = len(keys) / sample
        chosen = sorted({int(position * step) for position in range(sample)} | set(must))
    outcomes = []
    for position in chosen:
        table, key, reads_listed = keys[position]
        settings = model.settings[table]
        result, reads = searcher.run(table, key)
        if result[3] == OVERRUN:
            reads = searcher.run(table, key, bound=kt.BOUND_MAX)[1]
        found = index.search(table, key, settings.ktype)
        if position % 97 == 0:
            plain = linear_search(rules, table, key)
            if plain != found:
                raise CaseError(f"{label}: field index disagrees with linear search "
                                f"on key {position}")
        want = apply_bound(expected(found, settings), reads, settings.bound, settings)
        if faults is not None and position in faults:
            want = faults[position]
        if result != want:
            raise CaseError(f"{label}: key {position} table {table} key {key:074x}: "
                            f"tries give {result}, reference gives {want}")
        if reads_column and reads_listed != 0xFFFF and reads_listed != reads:
            raise CaseError(f"{label}: key {position} reads column {reads_listed} "
                            f"but the procedure needs {reads}")
        outcomes.append((result, reads))
    return outcomes


def reachable(model, kinds=None):
    """Return the (bank, addr) cells reachable from roots and wildcard registers.

    kinds, when a dict, receives the key type of every cell.
    """
    cells = set()
    starts = []
    for entry in model.roots:
        if entry is not None and entry >> 26 & 1 and not kt.parity(entry):
            starts.append((entry >> 25 & 1, entry >> 12 & 0x1FFF))
    for settings in model.settings:
        if settings.wildcard >> 31 & 1:
            starts.append((settings.wildcard >> 25 & 1, settings.wildcard >> 12 & 0x1FFF))
    while starts:
        ktype, ptr = starts.pop()
        if ptr & 0xFFF == kt.NULL_ADDR:
            continue
        addr = ptr & 0xFFF
        cell_list = [(0, addr), (1, addr)] if ktype else [(ptr >> 12, addr)]
        if cell_list[0] in cells:
            continue
        cells.update(cell_list)
        if kinds is not None:
            for cell in cell_list:
                kinds[cell] = ktype
        word = model.banks[cell_list[0][0]][addr]
        if word is None:
            continue
        for shift in (210, 197, 184):
            starts.append((ktype, word >> shift & 0x1FFF))
    return cells


def decode_rule(model, ktype, ptr):
    """Return (rule, prio, next, right, left) of the node at ptr, parity ignored."""
    addr = ptr & 0xFFF
    if ktype == kt.IPV4:
        word = model.banks[ptr >> 12][addr]
        src, slen = word >> 44 & 0xFFFFFFFF, word >> 38 & 0x3F
        dst, dlen = word >> 6 & 0xFFFFFFFF, word & 0x3F
    else:
        word = model.banks[0][addr]
        high = model.banks[1][addr]
        src, slen = high >> 79 & ((1 << 128) - 1), high >> 215 & 0xFF
        dst = (high & ((1 << 79) - 1)) << 49 | (word & ((1 << 49) - 1))
        dlen = high >> 207 & 0xFF
    (nxt, right, left, prio, rid, action, table, pany, proto, dphi, dplo, sphi,
     splo) = decode_common(word)
    rule = kt.Rule(rid, table, ktype, src, slen, dst, dlen, splo, sphi, dplo, dphi, proto,
                   pany, action)
    return rule, prio, nxt, right, left


def stored_rules(model):
    """Return every rule held in a trie that a lookup of its own key type can reach."""
    found = []
    starts = []
    for index, entry in enumerate(model.roots):
        if entry is not None and entry >> 26 & 1:
            starts.append((f"root {index:03x}", entry >> 25 & 1, entry >> 12 & 0x1FFF,
                           entry & 0xFFF))
    for table, settings in enumerate(model.settings):
        wild = settings.wildcard
        if wild >> 31 & 1 and wild >> 25 & 1 == settings.ktype:
            starts.append((f"wildcard {table}", settings.ktype, wild >> 12 & 0x1FFF,
                           wild & 0xFFF))
    for name, ktype, root, threshold in starts:
        members = []
        pending = [root]
        while pending:
            ptr = pending.pop()
            if ptr & 0xFFF == kt.NULL_ADDR:
                continue
            rule, _, nxt, right, left = decode_rule(model, ktype, ptr)
            members.append(rule)
            pending += [nxt, right, left]
        if members and min(rule.rid for rule in members) != threshold:
            raise CaseError(f"{name}: threshold {threshold:#x} is not the lowest rule ID")
        found += members
    return found


def check_stored(model, rules, label):
    """Every rule of the list is stored exactly once, and nothing else."""
    stored = stored_rules(model)
    wanted = set(rules)
    if len(stored) != len(set(stored)):
        raise CaseError(f"{label}: a rule is stored twice")
    if set(stored) != wanted:
        extra = sorted(set(stored) - wanted)[:1]
        missing = sorted(wanted - set(stored))[:1]
        raise CaseError(f"{label}: stored rules differ from the list, "
                        f"extra {extra}, missing {missing}")


def check_settings(model, tables):
    """The program sets every table of tables.txt as listed."""
    for cfg in tables.values():
        settings = model.settings[cfg.table]
        if (settings.ktype, settings.default_action, settings.bound) != (
                cfg.ktype, cfg.default_action, cfg.bound):
            raise CaseError(f"table {cfg.table}: program settings differ from tables.txt")


def check_case(case_dir, sample=500, log=print):
    """Replay and check one case directory. Raises CaseError on a mismatch."""
    tables = kt.read_tables(os.path.join(case_dir, "tables.txt"))
    versions = [kt.read_rules(os.path.join(case_dir, "rules.txt"))]
    while os.path.exists(os.path.join(case_dir, f"rules.{len(versions)}.txt")):
        versions.append(kt.read_rules(os.path.join(case_dir, f"rules.{len(versions)}.txt")))
    keys = read_keys(os.path.join(case_dir, "keys.txt"))
    faults = None
    fault_path = os.path.join(case_dir, "expect.txt")
    steps = read_program(os.path.join(case_dir, "prog.txt"))
    node_words = kt.NODE_WORDS
    for step in steps:
        if step[0] == "R" and int(step[1], 16) == kt.REG_PARAMS:
            node_words = int(step[2], 16) & 0xFFFF
    model = HostModel(node_words)
    if os.path.exists(fault_path):
        faults = read_faults(fault_path)

    indexes = [FieldIndex(rules) for rules in versions]
    touched = [()]
    for number in range(1, len(versions)):
        before = set(versions[number - 1])
        after = set(versions[number])
        changed = before ^ after
        touched.append([position for position, (table, key, _) in enumerate(keys)
                        if any(rule_matches(rule, table, key) for rule in changed)])
    live = set()
    kinds = {}
    version = 0
    publish_next = None
    loaded = False
    for number, step in enumerate(steps, 1):
        op = step[0]
        if op in ("DRAIN", "PUBLISH") and not loaded:
            check_keys(model, versions[0], keys, "load", reads_column=True, faults=faults,
                       index=indexes[0])
            check_stored(model, versions[0], "load")
            check_settings(model, tables)
            loaded = True
            live = reachable(model, kinds)
        if op == "W":
            addr, data = int(step[1], 16), int(step[2], 16)
            if publish_next is None and loaded and addr == kt.REG_COMMIT:
                target = data >> 16 & 3
                if target in (0, 1) and (target, data & 0xFFF) in live:
                    raise CaseError(f"prog line {number}: writes a reachable word "
                                    "outside a publish")
            if publish_next is not None and addr == kt.REG_COMMIT and data >> 16 & 3 < 2:
                check_node_publish(model, live, kinds, data >> 16 & 3, data & 0xFFF, number)
            if not model.write(addr, data):
                raise CaseError(f"prog line {number}: write answered SLVERR")
            if publish_next is not None:
                check_keys(model, versions[publish_next], keys,
                           f"after publish {publish_next}", sample=sample,
                           index=indexes[publish_next], must=touched[publish_next])
                check_stored(model, versions[publish_next], f"publish {publish_next}")
                version = publish_next
                publish_next = None
                kinds = {}
                live = reachable(model, kinds)
        elif op == "X":
            if model.write(int(step[1], 16), int(step[2], 16)):
                raise CaseError(f"prog line {number}: write expected SLVERR is accepted")
        elif op == "R":
            value = model.read(int(step[1], 16))
            if value is None or value != int(step[2], 16):
                raise CaseError(f"prog line {number}: read gives {value}")
        elif op == "RX":
            if model.read(int(step[1], 16)) is not None:
                raise CaseError(f"prog line {number}: read expected SLVERR is mapped")
        elif op == "PUBLISH":
            target_version = int(step[1])
            if target_version != version + 1:
                raise CaseError(f"prog line {number}: publish {target_version} "
                                f"after version {version}")
            check_keys(model, versions[version], keys,
                       f"before publish {target_version}", sample=sample,
                       index=indexes[version], must=touched[target_version])
            publish_next = target_version
        elif op == "DRAIN":
            pass
        else:
            raise CaseError(f"prog line {number}: unknown step {op}")
    if not loaded:
        check_keys(model, versions[0], keys, "load", reads_column=True, faults=faults,
                   index=indexes[0])
        check_stored(model, versions[0], "load")
        check_settings(model, tables)
    elif len(versions) > 1:
        if version != len(versions) - 1:
            raise CaseError(f"program ends at version {version} of {len(versions) - 1}")
        check_keys(model, versions[version], keys, "final", index=indexes[version])
    log(f"  {os.path.basename(case_dir)}: {len(keys)} keys, {len(versions)} versions checked")
    return model


def check_node_publish(model, live, kinds, bank, addr, number):
    """A publishing node commit changes exactly one pointer of a reachable word."""
    if (bank, addr) not in live:
        raise CaseError(f"prog line {number}: publishes to word {bank}:{addr:#x}, "
                        "which no lookup reaches")
    if kinds[(bank, addr)] == kt.IPV6 and bank == 1:
        raise CaseError(f"prog line {number}: publishes to the bank-1 word of an IPv6 "
                        "pair, which holds no pointer")
    new = 0
    for position in range(7):
        new |= model.stage[position] << (32 * position)
    if kt.parity(new):
        raise CaseError(f"prog line {number}: node publish to {bank}:{addr:#x} "
                        "has wrong parity")
    changes = kt.pointer_changes(model.banks[bank][addr], new)
    if changes is None or len(changes) != 1:
        raise CaseError(f"prog line {number}: node publish to {bank}:{addr:#x} changes "
                        f"{changes if changes is not None else 'more than pointers'}, "
                        "not one pointer")


def read_faults(path):
    """Read expect.txt: key index and the result that replaces the reference."""
    faults = {}
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            index, hit, rule, action, error = (int(field, 16) for field in line.split())
            faults[index] = (hit, rule, action, error)
    return faults


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("cases", nargs="+")
    parser.add_argument("--sample", type=int, default=500)
    args = parser.parse_args()
    failures = 0
    for case_dir in args.cases:
        name = os.path.basename(os.path.normpath(case_dir))
        try:
            check_case(case_dir, args.sample)
            print(f"PASS {name}", flush=True)
        except (CaseError, AssertionError, OSError, ValueError) as error:
            print(f"FAIL {name}: {error}", flush=True)
            failures += 1
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
