#!/usr/bin/env python3
"""Kerry-ACL LPM table builder.

Usage:
  kac_lpm_tables.py PREFIXES [--depth D] [--node-words N] [--out FILE]

Reads prefixes as '<table> <prefix> <len> <hop>' lines (hexadecimal prefix and
hop, decimal table and length), bulk-loads one B+tree per table and writes
the load as an LPM case script (node, add, default, publish and root lines).
The node word, root register and update rules are those of the LPM engine
interface specification (sections Search tree, Node word, Root registers and
Updates). Every load and update is checked by an independent walk of the
encoded words against a longest-prefix search of the prefix list, and a
failed check stops the builder with an error.
"""

import argparse
import bisect
import copy
import heapq
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import kac_lpm_prefixes as kp  # noqa: E402

# Tree shape
FANOUT = 8
NODE_KEYS = FANOUT - 1
MAX_DEPTH = 7
TABLES = 8
NODE_WORDS = 2048
TOP = 1 << kp.ADDR_BITS

# Node word layout
KEY_BITS = 128
KEY_MASK = (1 << KEY_BITS) - 1
SLOT_BITS = 17
SLOT_MASK = (1 << SLOT_BITS) - 1
SLOTS_LSB = NODE_KEYS * KEY_BITS
COUNT_LSB = 1032
KIND_BIT = 1035
PARITY_LSB = 1036
PARITY_SLICES = 8
TAIL_BITS = PARITY_LSB - SLOTS_LSB
WORD_BITS = 1044
WORD_DIGITS = (WORD_BITS + 3) // 4
DATA_MASK = (1 << PARITY_LSB) - 1
KIND_INTERNAL = 0
KIND_LEAF = 1
HIT = 1 << 16
HOP_MASK = 0xFFFF
POINTER_BITS = 11
POINTER_MASK = (1 << POINTER_BITS) - 1
POISON = (1 << WORD_BITS) - 1

# Filler for fields that the engine must ignore: unused slots read as a hit
# with next hop ffff (child 7ff in an internal node), and the spare bits of
# every used child slot are set, so a design that uses them gives wrong results.
UNUSED_SLOT = SLOT_MASK
SPARE_POINTER_BITS = 0x2D << POINTER_BITS

# Root register
ROOT_DEPTH_LSB = 28
ROOT_PTR_LSB = 16

# Flags of a walk result
OK = "ok"
PARITY = "parity"
FORMAT = "format"

# Repack leaves while fewer words than this are free
REPACK_RESERVE = 160
REPACK_LIMIT = 16


class BuildError(Exception):
    pass


class CheckError(Exception):
    pass


class NoRoom(Exception):
    pass


def root_value(depth, ptr, default):
    return depth << ROOT_DEPTH_LSB | ptr << ROOT_PTR_LSB | default & HOP_MASK


def slice_of(word, index):
    if index < NODE_KEYS:
        return word >> (KEY_BITS * index) & KEY_MASK
    return word >> SLOTS_LSB & ((1 << TAIL_BITS) - 1)


def with_parity(word):
    """Set parity bit s so that slice s and the bit XOR to zero."""
    word &= DATA_MASK
    for index in range(PARITY_SLICES):
        word |= (slice_of(word, index).bit_count() & 1) << (PARITY_LSB + index)
    return word


def encode(kind, keys, values):
    if len(keys) > NODE_KEYS or len(values) != len(keys) + 1:
        raise BuildError(f"node with {len(keys)} keys and {len(values)} slots")
    word = 0
    for index, key in enumerate(keys):
        word |= key << (KEY_BITS * index)
    for index in range(FANOUT):
        if index < len(values):
            value = values[index] if kind == KIND_LEAF else values[index] | SPARE_POINTER_BITS
        else:
            value = UNUSED_SLOT
        word |= value << (SLOTS_LSB + SLOT_BITS * index)
    word |= len(keys) << COUNT_LSB | kind << KIND_BIT
    return with_parity(word)


def flip(word, bit):
    return word ^ (1 << bit)


def set_kind(word, kind):
    """Return word with its kind replaced and its parity made good again."""
    return with_parity(word & ~(1 << KIND_BIT) | kind << KIND_BIT)


def set_slot(word, index, value):
    shift = SLOTS_LSB + SLOT_BITS * index
    return with_parity(word & ~(SLOT_MASK << shift) | value << shift)


# Intervals


def intervals(prefixes):
    """Return the merged interval starts and slot results of a prefix list."""
    items = sorted(prefixes, key=lambda prefix: (prefix.value, prefix.length))
    out = [(0, 0)]
    stack = []

    def cut(addr, result):
        if out[-1][0] == addr:
            out[-1] = (addr, result)
        else:
            out.append((addr, result))

    def close(bound):
        while stack and stack[-1][0] < bound:
            high, _ = stack.pop()
            cut(high + 1, stack[-1][1] if stack else 0)

    for prefix in items:
        low, high = kp.span(prefix)
        close(low)
        stack.append((high, HIT | prefix.hop))
        cut(low, HIT | prefix.hop)
    close(kp.ALL_ONES)
    starts = []
    results = []
    for addr, result in out:
        if results and results[-1] == result:
            continue
        starts.append(addr)
        results.append(result)
    return starts, results


def splice(prefixes, lows, lengths, starts, results, prefix):
    """Recompute the intervals inside one prefix span after a change there.

    prefixes, lows (sorted value and length pairs) and lengths describe the
    new prefix set. Results outside the span cannot change, so only the
    prefixes covering or inside the span are swept.
    """
    low, high = kp.span(prefix)
    items = set()
    for length in lengths:
        if length <= prefix.length and (low & kp.mask(length), length) in prefixes:
            items.add((low & kp.mask(length), length))
    position = bisect.bisect_left(lows, (low, 0))
    while position < len(lows) and lows[position][0] <= high:
        items.add(lows[position])
        position += 1
    local_starts, local_results = intervals(
        [kp.Prefix(value, length, prefixes[(value, length)]) for value, length in items])
    inside = bisect.bisect_right(local_starts, low) - 1
    middle = [(low, local_results[inside])]
    for index in range(inside + 1, bisect.bisect_right(local_starts, high)):
        middle.append((local_starts[index], local_results[index]))
    head = bisect.bisect_left(starts, low)
    tail = len(starts)
    if high != kp.ALL_ONES:
        tail = bisect.bisect_right(starts, high + 1)
        middle.append((high + 1, results[tail - 1]))

    # Merge at the two seams only, because the rest is merged already
    middle_starts = []
    middle_results = []
    last = results[head - 1] if head else None
    for addr, result in middle:
        if result != last:
            middle_starts.append(addr)
            middle_results.append(result)
            last = result
    if tail < len(starts) and results[tail] == last:
        tail += 1
    return (starts[:head] + middle_starts + starts[tail:],
            results[:head] + middle_results + results[tail:])


def split_even(items, parts):
    base, extra = divmod(len(items), parts)
    groups = []
    position = 0
    for part in range(parts):
        size = base + (1 if part < extra else 0)
        groups.append(items[position:position + size])
        position += size
    return groups


def ceil_div(value, divisor):
    return -(-value // divisor)


def shape(count, depth=None, fill=FANOUT):
    """Return the node count of each level, root first, for count intervals.

    With depth None every node holds up to fill entries. A larger depth
    spreads the same intervals over thinner nodes.
    """
    levels = [ceil_div(count, fill)]
    while levels[0] > 1:
        levels.insert(0, ceil_div(levels[0], fill))
    if depth is None or depth == len(levels):
        return levels
    if depth < len(levels) or depth > MAX_DEPTH:
        raise BuildError(f"{count} intervals cannot make a tree of depth {depth}")
    leaves = max(levels[-1], min(count, 1 << (depth - 1)))
    levels = [max(1, round(leaves ** (level / (depth - 1)))) for level in range(depth)]
    levels[-1] = leaves
    for level in range(1, depth):
        levels[level] = max(levels[level], levels[level - 1])
        if levels[level] > FANOUT * levels[level - 1]:
            raise BuildError(f"cannot shape {count} intervals to depth {depth}")
    return levels


# Tree in the builder


class Node:
    __slots__ = ("leaf", "lower", "keys", "slots", "addr")

    def __init__(self, leaf, lower, keys, slots):
        self.leaf = leaf
        self.lower = lower
        self.keys = keys
        self.slots = slots
        self.addr = None

    def word(self):
        if self.leaf:
            return encode(KIND_LEAF, self.keys, self.slots)
        return encode(KIND_INTERNAL, self.keys, [child.addr for child in self.slots])

    def bounds(self, upper):
        """Yield each slot with its own lower and upper bound."""
        for index, slot in enumerate(self.slots):
            low = self.lower if index == 0 else self.keys[index - 1]
            high = self.keys[index] if index < len(self.keys) else upper
            yield index, slot, low, high


def make_leaf(lower, starts, results):
    return Node(True, lower, list(starts[1:]), list(results))


def make_parent(children):
    return Node(False, children[0].lower, [child.lower for child in children[1:]],
                list(children))


def leaves_of(starts, results, parts):
    nodes = []
    for group in split_even(list(range(len(starts))), parts):
        first, last = group[0], group[-1] + 1
        nodes.append(make_leaf(starts[first], starts[first:last], results[first:last]))
    return nodes


def parents_of(children, parts):
    return [make_parent(group) for group in split_even(children, parts)]


def bulk(starts, results, depth=None, fill=FANOUT):
    """Bulk-load a tree and return its root and depth."""
    levels = shape(len(starts), depth, fill)
    nodes = leaves_of(starts, results, levels[-1])
    for count in reversed(levels[:-1]):
        nodes = parents_of(nodes, count)
    return nodes[0], len(levels)


def leaf_content(lower, upper, starts, results):
    """Return the keys and results of a leaf covering lower up to upper."""
    first = bisect.bisect_right(starts, lower) - 1
    last = bisect.bisect_left(starts, upper)
    return starts[first + 1:last], [results[first]] + results[first + 1:last]


def touches(spans, lower, upper):
    return any(low < upper and lower <= high for low, high in spans)


def rewrite(node, lower, upper, spans, starts, results):
    """Return the nodes replacing node under the new intervals, or None."""
    if not touches(spans, lower, upper):
        return None
    if node.leaf:
        keys, slots = leaf_content(lower, upper, starts, results)
        if keys == node.keys and slots == node.slots:
            return None
        bounds = [lower] + keys
        if len(slots) <= FANOUT:
            return [Node(True, lower, keys, slots)]
        return [make_leaf(group[0], group, slots[first:first + len(group)])
                for first, group in zip(*offsets(bounds, ceil_div(len(slots), FANOUT)))]
    children = []
    changed = False
    for _, child, low, high in node.bounds(upper):
        replaced = rewrite(child, low, high, spans, starts, results)
        if replaced is None:
            children.append(child)
        else:
            children.extend(replaced)
            changed = True
    if not changed:
        return None
    return parents_of(children, ceil_div(len(children), FANOUT))


def offsets(items, parts):
    groups = split_even(items, parts)
    firsts = []
    position = 0
    for group in groups:
        firsts.append(position)
        position += len(group)
    return firsts, groups


def reachable(root):
    nodes = []
    stack = [root] if root is not None else []
    while stack:
        node = stack.pop()
        nodes.append(node)
        if not node.leaf:
            stack.extend(node.slots)
    return nodes


# Host script


class Script:
    def __init__(self):
        self.lines = []

    def comment(self, text):
        self.lines.append(f"# {text}")

    def node(self, addr, word):
        self.lines.append(f"node {addr:03x} {word:0{WORD_DIGITS}x}")

    def root(self, table, value):
        self.lines.append(f"root {table} {value:08x}")

    def add(self, table, prefix):
        self.lines.append(f"add {table} {prefix.value:032x} {prefix.length} {prefix.hop:04x}")

    def delete(self, table, prefix):
        self.lines.append(f"del {table} {prefix.value:032x} {prefix.length}")

    def set_hop(self, table, prefix):
        self.lines.append(f"set {table} {prefix.value:032x} {prefix.length} {prefix.hop:04x}")

    def default(self, table, hop):
        self.lines.append(f"default {table} {hop:04x}")

    def publish(self):
        self.lines.append("publish")

    def drain(self):
        self.lines.append("drain")

    def free(self, addrs):
        for first in range(0, len(addrs), 16):
            self.lines.append("free " + " ".join(f"{addr:03x}" for addr in addrs[first:first + 16]))

    def stats(self, words, depths):
        self.lines.append(f"stats {words} " + " ".join(str(depth) for depth in depths))

    def expect_slverr(self):
        self.lines.append("expect_slverr")

    def mark(self, name):
        self.lines.append(f"mark {name}")

    def text(self):
        return "\n".join(self.lines) + "\n"


# Node memory


class Memory:
    """Word allocator shared by the eight tables."""

    def __init__(self, words, high_first=False):
        self.words = words
        self.sign = -1 if high_first else 1
        self.heap = [self.sign * addr for addr in range(words)]
        heapq.heapify(self.heap)
        self.used = set()
        self.peak = 0

    def order(self, high_first):
        self.sign = -1 if high_first else 1
        self.heap = [-addr for addr in self.heap]
        heapq.heapify(self.heap)

    def take(self):
        if not self.heap:
            raise NoRoom("node memory full")
        addr = self.sign * heapq.heappop(self.heap)
        self.used.add(addr)
        self.peak = max(self.peak, len(self.used))
        return addr

    def give(self, addrs):
        for addr in addrs:
            self.used.remove(addr)
            heapq.heappush(self.heap, self.sign * addr)

    @property
    def free(self):
        return len(self.heap)


# Reference search and tree walk


class Reference:
    """Longest-prefix match of one table's prefix list."""

    def __init__(self, prefixes=()):
        self.by_length = {}
        for prefix in prefixes:
            self.add(prefix)

    def add(self, prefix):
        self.by_length.setdefault(prefix.length, {})[prefix.value] = prefix.hop
        self.order = sorted(self.by_length, reverse=True)

    def remove(self, prefix):
        del self.by_length[prefix.length][prefix.value]
        if not self.by_length[prefix.length]:
            del self.by_length[prefix.length]
        self.order = sorted(self.by_length, reverse=True)

    def lookup(self, addr):
        """Return the hop of the longest covering prefix, or None."""
        for length in getattr(self, "order", ()):
            hop = self.by_length[length].get(addr & kp.mask(length))
            if hop is not None:
                return hop
        return None

    def prefixes(self):
        return [kp.Prefix(value, length, hop) for length, table in self.by_length.items()
                for value, hop in table.items()]

    def linear(self, addr):
        """Search the prefix list one entry at a time."""
        best = None
        for prefix in self.prefixes():
            if kp.covers(prefix, addr) and (best is None or prefix.length > best.length):
                best = prefix
        return None if best is None else best.hop


class Decoded:
    __slots__ = ("parity_ok", "kind", "count", "keys", "slots", "ordered")

    def __init__(self, word):
        self.parity_ok = all(
            (slice_of(word, index).bit_count() + (word >> (PARITY_LSB + index) & 1)) % 2 == 0
            for index in range(PARITY_SLICES))
        self.kind = word >> KIND_BIT & 1
        self.count = word >> COUNT_LSB & 0x7
        self.keys = [word >> (KEY_BITS * index) & KEY_MASK for index in range(self.count)]
        self.slots = [word >> (SLOTS_LSB + SLOT_BITS * index) & SLOT_MASK
                      for index in range(FANOUT)]
        self.ordered = all(self.keys[index] <= self.keys[index + 1]
                           for index in range(self.count - 1))


class Walker:
    """Walk encoded node words by the branch rule, as a lookup does."""

    def __init__(self, node_words):
        self.node_words = node_words
        self.cache = {}

    def node(self, image, ptr):
        word = image.get(ptr)
        if word is None:
            raise CheckError(f"walk reads word {ptr:03x}, which was never written")
        decoded = self.cache.get(word)
        if decoded is None:
            decoded = self.cache[word] = Decoded(word)
        return decoded

    def walk(self, image, root, addr):
        """Return (hit, next hop, flag, word) for one address.

        word is the address of the node that raised the flag.
        """
        depth = root >> ROOT_DEPTH_LSB & 0x7
        ptr = root >> ROOT_PTR_LSB & POINTER_MASK
        default = root & HOP_MASK
        for level in range(depth):
            node = self.node(image, ptr)
            if not node.parity_ok:
                return 0, default, PARITY, ptr
            if node.kind != (KIND_LEAF if level == depth - 1 else KIND_INTERNAL):
                return 0, default, FORMAT, ptr
            branch = sum(1 for key in node.keys if key <= addr)
            slot = node.slots[branch]
            if node.kind == KIND_LEAF:
                return (1, slot & HOP_MASK, OK, None) if slot & HIT else (0, default, OK, None)
            if slot & POINTER_MASK >= self.node_words:
                return 0, default, FORMAT, ptr
            ptr = slot & POINTER_MASK
        return 0, default, OK, None

    def segments(self, image, root, addrs, begin=0, end=None):
        """Walk ascending addresses at once, splitting them at each node.

        Returns (first, last, hit, next hop, flag, word) for each run of
        addresses that ends at the same slot or error.
        """
        end = len(addrs) if end is None else end
        depth = root >> ROOT_DEPTH_LSB & 0x7
        default = root & HOP_MASK
        if depth == 0:
            return [(begin, end, 0, default, OK, None)]
        runs = []
        stack = [(root >> ROOT_PTR_LSB & POINTER_MASK, 0, begin, end)]
        while stack:
            ptr, level, first, last = stack.pop()
            if first == last:
                continue
            node = self.node(image, ptr)
            if not node.parity_ok:
                runs.append((first, last, 0, default, PARITY, ptr))
                continue
            if node.kind != (KIND_LEAF if level == depth - 1 else KIND_INTERNAL):
                runs.append((first, last, 0, default, FORMAT, ptr))
                continue
            if node.ordered:
                cuts = [first] + [bisect.bisect_left(addrs, key, first, last)
                                  for key in node.keys] + [last]
                pieces = [(branch, cuts[branch], cuts[branch + 1])
                          for branch in range(node.count + 1)]
            else:
                pieces = [(sum(1 for key in node.keys if key <= addrs[position]), position,
                           position + 1) for position in range(first, last)]
            for branch, low, high in pieces:
                if low == high:
                    continue
                slot = node.slots[branch]
                if node.kind == KIND_LEAF:
                    if slot & HIT:
                        runs.append((low, high, 1, slot & HOP_MASK, OK, None))
                    else:
                        runs.append((low, high, 0, default, OK, None))
                elif slot & POINTER_MASK >= self.node_words:
                    runs.append((low, high, 0, default, FORMAT, ptr))
                else:
                    stack.append((slot & POINTER_MASK, level + 1, low, high))
        return runs


def endpoint_addresses(prefixes):
    """Return every endpoint and the address below it."""
    addrs = {0, kp.ALL_ONES}
    for prefix in prefixes:
        low, high = kp.span(prefix)
        addrs.update((low, (low - 1) & kp.ALL_ONES, high, (high + 1) & kp.ALL_ONES))
    return addrs


class TableCheck:
    """Reference results of one table at its test addresses, kept up to date."""

    def __init__(self, table, prefixes, default):
        self.table = table
        self.reference = Reference(prefixes)
        self.default = default
        self.expect = {addr: self.reference.lookup(addr) for addr in endpoint_addresses(prefixes)}
        self.order()

    def order(self):
        self.addrs = sorted(self.expect)
        self.hops = [self.expect[addr] for addr in self.addrs]

    def include(self, addrs):
        fresh = [addr for addr in set(addrs) if addr not in self.expect]
        for addr in fresh:
            self.expect[addr] = self.reference.lookup(addr)
        if len(fresh) > 16:
            self.order()
            return
        for addr in fresh:
            position = bisect.bisect_left(self.addrs, addr)
            self.addrs.insert(position, addr)
            self.hops.insert(position, self.expect[addr])

    def change(self, kind, prefix):
        """Apply one model change and refresh the results it can move."""
        if kind == "default":
            self.default = prefix
            return
        if kind in ("del", "set"):
            hop = self.reference.by_length[prefix.length][prefix.value]
            self.reference.remove(kp.Prefix(prefix.value, prefix.length, hop))
        if kind in ("add", "set"):
            self.reference.add(prefix)
        low, high = kp.span(prefix)
        first = bisect.bisect_left(self.addrs, low)
        last = bisect.bisect_right(self.addrs, high)
        for position in range(first, last):
            self.hops[position] = self.expect[self.addrs[position]] = \
                self.reference.lookup(self.addrs[position])
        self.include(endpoint_addresses([prefix]))

    def expected(self, addr):
        hop = self.expect[addr] if addr in self.expect else self.reference.lookup(addr)
        return (0, self.default) if hop is None else (1, hop)

    def compare(self, walker, image, root, where, lower=0, upper=TOP, allow_errors=False):
        """Walk the test addresses from lower up to upper and compare with the reference."""
        begin = bisect.bisect_left(self.addrs, lower)
        end = bisect.bisect_left(self.addrs, upper)
        if root & HOP_MASK != self.default:
            raise CheckError(f"{where}: table {self.table} root {root:08x} has default "
                             f"{root & HOP_MASK:04x}, the model {self.default:04x}")
        errors = 0
        for first, last, hit, hop, flag, word in walker.segments(image, root, self.addrs,
                                                                 begin, end):
            if flag != OK:
                if allow_errors:
                    errors += last - first
                    continue
                raise CheckError(f"{where}: table {self.table} address "
                                 f"{kp.show(self.addrs[first])} reaches a {flag} error at "
                                 f"word {word:03x}")
            wanted = hop if hit else None
            if self.hops[first:last] != [wanted] * (last - first):
                bad = next(position for position in range(first, last)
                           if self.hops[position] != wanted)
                raise CheckError(f"{where}: table {self.table} address "
                                 f"{kp.show(self.addrs[bad])} walks to {(hit, hop)}, the "
                                 f"prefix list gives {self.expected(self.addrs[bad])}")
        return end - begin, errors


# Builder


class Table:
    def __init__(self, index, default):
        self.index = index
        self.prefixes = {}
        self.default = default
        self.depth = 0
        self.root = None
        self.starts = [0]
        self.results = [0]
        self.lows = []
        self.lengths = {}

    def fill(self, prefixes):
        self.prefixes = {(prefix.value, prefix.length): prefix.hop for prefix in prefixes}
        self.lows = sorted(self.prefixes)
        self.lengths = {}
        for _, length in self.lows:
            self.lengths[length] = self.lengths.get(length, 0) + 1

    def value(self):
        ptr = self.root.addr if self.root is not None else 0
        return root_value(self.depth, ptr, self.default)

    def prefix_list(self):
        return [kp.Prefix(value, length, hop) for (value, length), hop in self.prefixes.items()]


class Plan:
    """One copy-on-write update, built before anything is written."""

    def __init__(self, table, changes):
        self.table = table
        self.changes = changes
        self.prefixes = None
        self.lows = None
        self.lengths = None
        self.default = None
        self.starts = None
        self.results = None
        self.root = None
        self.depth = 0
        self.publish = None
        self.parent = None
        self.index = None
        self.old = None
        self.fresh = []
        self.freed = []
        self.lower = 0
        self.upper = TOP


def default_hop(table):
    return 0xD000 | table


class Builder:
    def __init__(self, node_words=NODE_WORDS, high_first=False, defaults=None):
        self.node_words = node_words
        self.memory = Memory(node_words, high_first)
        self.script = Script()
        self.image = {}
        defaults = defaults or {}
        self.tables = [Table(index, defaults.get(index, default_hop(index)))
                       for index in range(TABLES)]
        self.roots = [0] * TABLES
        self.checks = None
        self.walker = Walker(node_words)
        self.updates = 0
        self.repacks = 0
        self.in_use_range = None
        self.depth_range = None
        self.checked = 0
        self.full_every = 1
        self.checking = True

    # Writes

    def write(self, node):
        if node.addr is None:
            node.addr = self.memory.take()
        word = node.word()
        self.image[node.addr] = word
        self.script.node(node.addr, word)

    def write_raw(self, addr, word):
        """Write a word that the builder did not make, such as a corrupted node."""
        self.image[addr] = word
        self.script.node(addr, word)

    def place(self, root, write_root):
        """Give every new node below root a word, then write them children first."""
        order = []
        stack = [root]
        while stack:
            node = stack.pop()
            if node.addr is not None and node is not root:
                continue
            order.append(node)
            if not node.leaf:
                stack.extend(node.slots)
        for node in order:
            if node.addr is None:
                node.addr = self.memory.take()
        for node in reversed(order):
            if node is not root or write_root:
                self.write(node)

    # Initial load

    def load(self, sets, depths=None, fill=FANOUT, high_first=()):
        """Bulk-load tables from sets (table to prefixes) and publish them all.

        Tables listed in high_first take their words from the top of the node
        memory, the others from the bottom.
        """
        depths = depths or {}
        for table in sorted(sets):
            if (table in high_first) != (self.memory.sign < 0):
                self.memory.order(table in high_first)
            state = self.tables[table]
            state.fill(sets[table])
            if len(state.prefixes) != len(sets[table]):
                raise BuildError(f"table {table}: repeated prefix")
            state.starts, state.results = intervals(sets[table])
            if state.results == [0]:
                continue
            state.root, state.depth = bulk(state.starts, state.results, depths.get(table), fill)
            if depths.get(table) not in (None, state.depth):
                raise BuildError(f"table {table}: depth {state.depth}, not {depths[table]}")
            for node in reachable(state.root):
                node.addr = self.memory.take()
            for node in reachable(state.root):
                self.write(node)
        self.publish_all()

    def adopt(self, tables, memory):
        """Load tables that another builder has already shaped, at the same words."""
        self.tables = tables
        self.memory = memory
        for state in tables:
            for node in sorted(reachable(state.root), key=lambda node: node.addr):
                self.write(node)
        self.publish_all()

    def publish_all(self):
        for state in self.tables:
            for prefix in sorted(state.prefix_list()):
                self.script.add(state.index, prefix)
            self.script.default(state.index, state.default)
            self.script.publish()
            self.roots[state.index] = state.value()
            self.script.root(state.index, self.roots[state.index])
        self.checks = [TableCheck(state.index, state.prefix_list(), state.default)
                       for state in self.tables]
        if self.checking:
            self.check_all("load")
        self.note_stats()

    def snapshot(self):
        return copy.deepcopy((self.tables, self.memory))

    def check_all(self, where, allow_errors=False):
        errors = 0
        for check in self.checks:
            count, bad = check.compare(self.walker, self.image, self.roots[check.table], where,
                                       allow_errors=allow_errors)
            self.checked += count
            errors += bad
        return errors

    def include_keys(self, keys):
        by_table = {}
        for table, addr in keys:
            by_table.setdefault(table, []).append(addr)
        for table, addrs in by_table.items():
            self.checks[table].include(addrs)

    def depths(self):
        return [state.depth for state in self.tables]

    def note_stats(self):
        used = len(self.memory.used)
        depth = max(self.depths())
        if self.in_use_range is None:
            self.in_use_range = [used, used]
            self.depth_range = [depth, depth]
        self.in_use_range = [min(self.in_use_range[0], used), max(self.in_use_range[1], used)]
        self.depth_range = [min(self.depth_range[0], depth), max(self.depth_range[1], depth)]

    def stats(self):
        used = len(self.memory.used)
        if used > self.node_words or max(self.depths()) > MAX_DEPTH:
            raise CheckError(f"{used} words in use, depths {self.depths()}")
        self.script.stats(used, self.depths())
        self.note_stats()

    # Lookups by the walk

    def lookup(self, table, addr):
        return self.walker.walk(self.image, self.roots[table], addr)

    def expect_key(self, table, addr):
        """Return the expectation of one key: ok after a matching walk, or its error flag."""
        hit, hop, flag, _ = self.lookup(table, addr)
        if flag != OK:
            return flag
        wanted = self.checks[table].expected(addr)
        if (hit, hop) != wanted:
            raise CheckError(f"table {table} key {kp.show(addr)} walks to {(hit, hop)}, "
                             f"the prefix list gives {wanted}")
        return OK

    # Updates

    def plan(self, table, changes, form="auto", depth=None):
        """Plan one publish of changes to table, or raise NoRoom.

        form is auto (rewrite the lowest node that takes the change in
        place), root (copy the path up to a new root), rebuild (load the whole
        table afresh, at depth if given) or a level above which the
        in-place rewrite must stay.
        """
        state = self.tables[table]
        plan = Plan(table, changes)
        prefixes = dict(state.prefixes)
        lows = list(state.lows)
        lengths = dict(state.lengths)
        default = state.default
        spans = []
        starts, results = state.starts, state.results
        for kind, prefix in changes:
            if kind == "default":
                default = prefix
                continue
            key = (prefix.value, prefix.length)
            if (kind == "add") == (key in prefixes):
                raise BuildError(f"table {table}: cannot {kind} {kp.show(prefix.value)}"
                                 f"/{prefix.length}")
            if kind == "del":
                del prefixes[key]
                lows.pop(bisect.bisect_left(lows, key))
                lengths[prefix.length] -= 1
                if not lengths[prefix.length]:
                    del lengths[prefix.length]
            else:
                if kind == "add":
                    bisect.insort(lows, key)
                    lengths[prefix.length] = lengths.get(prefix.length, 0) + 1
                prefixes[key] = prefix.hop
            low, high = kp.span(prefix)
            spans.append((low, min(high + 1, kp.ALL_ONES)))
        for kind, prefix in changes:
            if kind != "default":
                starts, results = splice(prefixes, lows, lengths, starts, results, prefix)
        plan.prefixes = prefixes
        plan.lows = lows
        plan.lengths = lengths
        plan.default = default
        plan.starts, plan.results = starts, results
        plan.old = state.root
        plan.depth = state.depth
        if plan.results == [0]:
            plan.root = None
            plan.depth = 0
            plan.publish = "root"
        elif state.root is None or form == "rebuild":
            plan.root, plan.depth = bulk(plan.starts, plan.results, depth)
            plan.publish = "root"
        else:
            replaced = rewrite(state.root, 0, TOP, spans, plan.starts, plan.results)
            if replaced is None:
                plan.root = state.root
                plan.publish = "root"
            elif len(replaced) > 1 or form == "root":
                while len(replaced) > 1:
                    replaced = parents_of(replaced, ceil_div(len(replaced), FANOUT))
                    plan.depth += 1
                if plan.depth > MAX_DEPTH:
                    raise BuildError(f"table {table}: the tree grows past {MAX_DEPTH} levels")
                plan.root = replaced[0]
                plan.publish = "root"
            else:
                self.descend(plan, state.root, replaced[0], None if form == "auto" else form)
        self.account(plan)
        return plan

    def descend(self, plan, old, new, limit):
        """Find the lowest node that takes the whole change and rewrite it in place."""
        parent = None
        index = None
        level = 0
        lower, upper = 0, TOP
        while not new.leaf and (limit is None or level < limit):
            if new.keys != old.keys or len(new.slots) != len(old.slots):
                break
            changed = [slot for slot in range(len(new.slots))
                       if new.slots[slot] is not old.slots[slot]]
            if len(changed) != 1:
                break
            parent, index = old, changed[0]
            _, _, lower, upper = list(old.bounds(upper))[index]
            old, new = old.slots[index], new.slots[index]
            level += 1
        plan.lower, plan.upper = lower, upper
        new.addr = old.addr
        plan.publish = "node"
        plan.parent = parent
        plan.index = index
        plan.old = old
        plan.root = new

    def account(self, plan):
        """List the new nodes and the words that the publish frees."""
        fresh = []
        shared = set()
        stack = [plan.root] if plan.root is not None else []
        while stack:
            node = stack.pop()
            if node.addr is not None and node is not plan.root:
                shared.add(id(node))
                continue
            if node.addr is None:
                fresh.append(node)
            if not node.leaf:
                stack.extend(node.slots)
        freed = []
        stack = []
        if plan.old is not None:
            if plan.publish == "root" and plan.old is not plan.root:
                stack = [plan.old]
            elif plan.publish == "node" and not plan.old.leaf:
                stack = list(plan.old.slots)
        while stack:
            node = stack.pop()
            if id(node) in shared:
                continue
            freed.append(node.addr)
            if not node.leaf:
                stack.extend(node.slots)
        if len(fresh) > self.memory.free:
            raise NoRoom(f"table {plan.table}: update needs {len(fresh)} words, "
                         f"{self.memory.free} free")
        plan.fresh = fresh
        plan.freed = sorted(freed)

    def apply(self, plan, label=None):
        """Write one planned update: new words, publish, drain and reclaim."""
        state = self.tables[plan.table]
        check = self.checks[plan.table]
        script = self.script
        if label:
            script.comment(label)
        for kind, prefix in plan.changes:
            if kind == "add":
                script.add(plan.table, prefix)
            elif kind == "del":
                script.delete(plan.table, prefix)
            elif kind == "set":
                script.set_hop(plan.table, prefix)
            else:
                script.default(plan.table, prefix)
        if plan.publish == "node":
            self.place(plan.root, False)
        elif plan.root is not None and plan.root.addr is None:
            self.place(plan.root, True)
        where = f"update {self.updates}"
        full = self.checking and self.full_every and self.updates % self.full_every == 0
        lower, upper = (0, TOP) if full else (plan.lower, plan.upper)
        if self.checking:
            self.checked += check.compare(self.walker, self.image, self.roots[plan.table],
                                          where + " before publish", lower, upper)[0]
        if self.checking:
            for kind, prefix in plan.changes:
                check.change(kind, prefix)

        state.prefixes = plan.prefixes
        state.lows = plan.lows
        state.lengths = plan.lengths
        state.default = plan.default
        state.starts, state.results = plan.starts, plan.results
        script.publish()
        if plan.publish == "node":
            self.write(plan.root)
            if plan.parent is None:
                state.root = plan.root
            else:
                plan.parent.slots[plan.index] = plan.root
        else:
            state.root = plan.root
            state.depth = plan.depth
            self.roots[plan.table] = state.value()
            script.root(plan.table, self.roots[plan.table])
        script.drain()
        if plan.freed:
            script.free(plan.freed)
            for addr in plan.freed:
                self.image[addr] = POISON
            self.memory.give(plan.freed)
        if self.checking:
            self.checked += check.compare(self.walker, self.image, self.roots[plan.table],
                                          where + " after publish", lower, upper)[0]
        if full:
            self.check_all(where)
            if intervals(state.prefix_list()) != (state.starts, state.results):
                raise CheckError(f"{where}: table {plan.table} intervals drifted")
        self.updates += 1
        self.stats()

    def update(self, table, changes, form="auto", label=None, depth=None):
        plan = self.plan(table, changes, form, depth)
        self.apply(plan, label)
        return plan

    # Repack of sparse leaves

    def find_repack(self, table):
        """Return the parent, first child and content of three sparse sibling leaves."""
        state = self.tables[table]
        if state.depth < 2:
            return None
        best = None
        stack = [(state.root, 0, TOP, None, None, 0)]
        while stack:
            node, lower, upper, parent, index, level = stack.pop()
            if level < state.depth - 2:
                for slot, child, low, high in node.bounds(upper):
                    stack.append((child, low, high, node, slot, level + 1))
                continue
            bounds = list(node.bounds(upper))
            for first in range(len(bounds) - 2):
                low, high = bounds[first][2], bounds[first + 2][3]
                keys, slots = leaf_content(low, high, state.starts, state.results)
                if len(slots) <= 2 * FANOUT and (best is None or len(slots) < len(best[4])):
                    best = (node, parent, index, first, slots, [low] + keys, lower, upper)
        return best

    def repack(self, table):
        """Merge three sibling leaves into two and rewrite their parent in place."""
        found = self.find_repack(table)
        if found is None:
            return False
        node, parent, index, first, slots, bounds, lower, upper = found
        firsts, groups = offsets(bounds, 2)
        leaves = [Node(True, group[0], group[1:], slots[start:start + len(group)])
                  for start, group in zip(firsts, groups)]
        children = node.slots[:first] + leaves + node.slots[first + 3:]
        fresh = make_parent(children)
        fresh.addr = node.addr
        plan = Plan(table, [])
        state = self.tables[table]
        plan.prefixes = state.prefixes
        plan.lows = state.lows
        plan.lengths = state.lengths
        plan.default = state.default
        plan.starts, plan.results = state.starts, state.results
        plan.depth = state.depth
        plan.publish = "node"
        plan.parent = parent
        plan.index = index
        plan.old = node
        plan.root = fresh
        plan.lower, plan.upper = lower, upper
        self.account(plan)
        self.apply(plan, f"repack three leaves under word {node.addr:03x}")
        self.repacks += 1
        return True

    def tidy(self, table, reserve=REPACK_RESERVE):
        """Repack while the free words are below reserve."""
        count = 0
        while self.memory.free < reserve and count < REPACK_LIMIT and self.repack(table):
            count += 1
        return count

    # Node lists for fault injection

    def nodes_at(self, table, level):
        """Return (node, lower, upper) of every node of table at level."""
        state = self.tables[table]
        found = []
        stack = [(state.root, 0, TOP, 0)]
        while stack:
            node, lower, upper, depth = stack.pop()
            if depth == level:
                found.append((node, lower, upper))
                continue
            for _, child, low, high in node.bounds(upper):
                stack.append((child, low, high, depth + 1))
        found.sort(key=lambda item: item[1])
        return found


def read_prefixes(path):
    sets = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0].startswith("#") or len(fields) < 4:
                continue
            table = int(fields[0])
            sets.setdefault(table, []).append(
                kp.make(int(fields[1], 16), int(fields[2]), int(fields[3], 16)))
    return sets


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("prefixes")
    parser.add_argument("--depth", type=int)
    parser.add_argument("--node-words", type=int, default=NODE_WORDS)
    parser.add_argument("--out", default="-")
    args = parser.parse_args()
    sets = read_prefixes(args.prefixes)
    builder = Builder(args.node_words)
    try:
        builder.load(sets, {table: args.depth for table in sets} if args.depth else None)
    except (BuildError, CheckError, NoRoom) as error:
        print(f"FAIL kac_lpm_tables: {error}", file=sys.stderr)
        return 1
    text = builder.script.text()
    if args.out == "-":
        sys.stdout.write(text)
    else:
        with open(args.out, "w") as handle:
            handle.write(text)
    print(f"{len(builder.memory.used)} words, depths {builder.depths()}", file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
