#!/usr/bin/env python3
"""Kerry-ACL LPM prefix and key generator.

Usage:
  kac_lpm_prefixes.py --prefixes N --keys N --seed S [--tables T]

Prints a random IPv6 prefix set, one '<table> <prefix> <len> <hop>' line per
prefix, followed by keys as '<table> <addr>' lines. The same seed always gives
the same set. Most prefixes lie between /16 and /64, with peaks at /32, /48,
/56 and /64, a few are shorter than /16, some are /128 host routes, and
more-specifics are carved inside earlier prefixes up to eight deep. Half of the
keys are drawn inside a random prefix and half uniformly.
"""

import argparse
import bisect
import ipaddress
import random
import sys
from typing import NamedTuple

ADDR_BITS = 128
ALL_ONES = (1 << ADDR_BITS) - 1
HOP_BITS = 16
MAX_NESTING = 8

# Length mix
LENGTH_WEIGHTS = {8: 2, 10: 1, 12: 2, 14: 1, 15: 1}
LENGTH_WEIGHTS.update({length: 3 for length in range(16, 65)})
LENGTH_WEIGHTS.update({16: 8, 20: 6, 24: 10, 28: 10, 29: 12, 32: 90, 36: 12, 40: 22,
                       44: 18, 46: 8, 47: 8, 48: 160, 52: 14, 56: 60, 60: 14, 62: 8,
                       64: 120})
LENGTH_WEIGHTS.update({72: 2, 80: 2, 96: 4, 112: 3, 120: 3, 124: 2, 126: 3, 127: 3,
                       128: 45})

# Set shape
GLOBAL_UNICAST = 0x2 << 125
GLOBAL_UNICAST_LENGTH = 3
GLOBAL_SHARE = 0.85
CARVE_SHARE = 0.35
CHAIN_LENGTHS = (16, 24, 32, 40, 48, 56, 64, 128)
CHAIN_EVERY = 250


class Prefix(NamedTuple):
    value: int
    length: int
    hop: int


def mask(length):
    """Return the 128-bit mask of the top length bits."""
    return ALL_ONES ^ (ALL_ONES >> length)


def span(prefix):
    """Return the first and last address that prefix covers."""
    low = prefix.value & mask(prefix.length)
    return low, low | (ALL_ONES >> prefix.length)


def covers(prefix, addr):
    return addr & mask(prefix.length) == prefix.value


def parse(text):
    return int(ipaddress.IPv6Address(text))


def show(addr):
    return str(ipaddress.IPv6Address(addr))


def make(address, length, hop):
    """Build a prefix from text or an integer, rejecting bits below length."""
    value = parse(address) if isinstance(address, str) else address
    if not 0 <= length <= ADDR_BITS or value & ~mask(length) & ALL_ONES:
        raise ValueError(f"bad prefix {show(value)}/{length}")
    return Prefix(value, length, hop & 0xFFFF)


def fill(rng, value, length):
    """Return value with random bits below its top length bits."""
    return (value & mask(length)) | (rng.getrandbits(ADDR_BITS) & ~mask(length) & ALL_ONES)


def draw_length(rng, above=-1):
    lengths = [length for length in LENGTH_WEIGHTS if length > above]
    return rng.choices(lengths, weights=[LENGTH_WEIGHTS[length] for length in lengths])[0]


def draw_hop(rng):
    return rng.getrandbits(HOP_BITS)


def chain(rng, lengths=CHAIN_LENGTHS, base=None):
    """Return prefixes nested one inside the next, shortest first."""
    value = fill(rng, GLOBAL_UNICAST if base is None else base, GLOBAL_UNICAST_LENGTH)
    return [make(value & mask(length), length, draw_hop(rng)) for length in lengths]


def nesting(prefixes):
    """Map each prefix to the number of prefixes covering it, itself included."""
    depth = {}
    stack = []
    for prefix in sorted(prefixes, key=lambda item: (item.value, item.length)):
        low, high = span(prefix)
        while stack and stack[-1] < low:
            stack.pop()
        stack.append(high)
        depth[prefix] = len(stack)
    return depth


class PrefixSet:
    """A growing set of unique prefixes with a bound on nesting."""

    def __init__(self, rng, limit=MAX_NESTING):
        self.rng = rng
        self.limit = limit
        self.hops = {}
        self.lows = []
        self.lengths = set()

    def __len__(self):
        return len(self.hops)

    def prefixes(self):
        return [Prefix(value, length, hop) for (value, length), hop in self.hops.items()]

    def ancestors(self, value, length):
        return sum(1 for other in self.lengths
                   if other < length and (value & mask(other), other) in self.hops)

    def has_inside(self, value, length):
        """Tell whether a longer prefix already lies inside value/length."""
        low, high = value, value | (ALL_ONES >> length)
        position = bisect.bisect_left(self.lows, (low, length + 1))
        return position < len(self.lows) and self.lows[position][0] <= high

    def fits(self, value, length):
        if (value, length) in self.hops or self.has_inside(value, length):
            return False
        return self.ancestors(value, length) + 1 <= self.limit

    def add(self, prefix):
        self.hops[(prefix.value, prefix.length)] = prefix.hop
        bisect.insort(self.lows, (prefix.value, prefix.length))
        self.lengths.add(prefix.length)

    def remove(self, prefix):
        del self.hops[(prefix.value, prefix.length)]
        self.lows.pop(bisect.bisect_left(self.lows, (prefix.value, prefix.length)))
        if not any(length == prefix.length for _, length in self.hops):
            self.lengths.discard(prefix.length)

    def try_add(self, prefix):
        if not self.fits(prefix.value, prefix.length):
            return False
        self.add(prefix)
        return True

    def draw(self):
        """Draw one new prefix that fits, carved inside another one or fresh."""
        rng = self.rng
        while True:
            if self.hops and rng.random() < CARVE_SHARE:
                value, length = rng.choice(self.lows)
                if length >= ADDR_BITS:
                    continue
                longer = draw_length(rng, length)
                candidate = fill(rng, value, length) & mask(longer)
            else:
                longer = draw_length(rng)
                if rng.random() < GLOBAL_SHARE:
                    candidate = fill(rng, GLOBAL_UNICAST, GLOBAL_UNICAST_LENGTH)
                else:
                    candidate = rng.getrandbits(ADDR_BITS)
                candidate &= mask(longer)
            if self.fits(candidate, longer):
                return Prefix(candidate, longer, draw_hop(rng))


def random_set(seed, count, chains=None):
    """Return count random prefixes drawn from seed, nested at most eight deep."""
    rng = random.Random(seed)
    pool = PrefixSet(rng)
    if chains is None:
        chains = min(4, count // CHAIN_EVERY)
    for _ in range(chains):
        for prefix in chain(rng):
            pool.try_add(prefix)
    while len(pool) < count:
        pool.add(pool.draw())
    prefixes = pool.prefixes()
    if max(nesting(prefixes).values(), default=0) > MAX_NESTING:
        raise ValueError(f"{seed}: nesting deeper than {MAX_NESTING}")
    return prefixes


def spread(seed, count, tables):
    """Split one random set of count prefixes evenly over tables."""
    prefixes = random_set(seed, count)
    random.Random(f"{seed}-spread").shuffle(prefixes)
    return {table: prefixes[position::len(tables)] for position, table in enumerate(tables)}


def key_inside(rng, prefix):
    return fill(rng, prefix.value, prefix.length)


def draw_keys(seed, sets, count, share=0.5, tables=None):
    """Return count (table, addr) keys, every other one inside a random prefix.

    sets maps a table to its prefixes. Uniform keys go to any of tables (all
    of sets by default), so empty tables get keys too.
    """
    rng = random.Random(seed)
    tables = sorted(sets) if tables is None else list(tables)
    pool = [(table, prefix) for table in sorted(sets) for prefix in sets[table]]
    keys = []
    inside = 0.0
    for _ in range(count):
        inside += share
        if pool and inside >= 1.0:
            inside -= 1.0
            table, prefix = rng.choice(pool)
            keys.append((table, key_inside(rng, prefix)))
        else:
            keys.append((rng.choice(tables), rng.getrandbits(ADDR_BITS)))
    return keys


def boundary_keys(table, prefixes):
    """Return keys at every endpoint of the prefixes, one below and one above."""
    keys = []
    for prefix in prefixes:
        low, high = span(prefix)
        for addr in (low - 1, low, low + 1, high - 1, high, high + 1):
            keys.append((table, addr & ALL_ONES))
    return keys


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--prefixes", type=int, required=True)
    parser.add_argument("--keys", type=int, default=0)
    parser.add_argument("--seed", default="lpm")
    parser.add_argument("--tables", type=int, default=1)
    args = parser.parse_args()
    sets = spread(args.seed, args.prefixes, range(args.tables))
    for table in sorted(sets):
        for prefix in sorted(sets[table]):
            print(f"{table} {prefix.value:032x} {prefix.length} {prefix.hop:04x}")
    for table, addr in draw_keys(f"{args.seed}-keys", sets, args.keys):
        print(f"{table} {addr:032x}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
