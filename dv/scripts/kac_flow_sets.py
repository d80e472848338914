#!/usr/bin/env python3
"""Kerry-ACL flow table keys, hash and placement model.

Written from the flow table interface specification (sections Keys and
tables, Hash, Commands, Cuckoo search and moves). The placement model knows
the rules for choosing a bucket and a slot, and runs the cuckoo search with
the candidate order drawn by the caller, since the design's LFSR cannot be
seen.
"""

import random
import zlib
from typing import NamedTuple

KEY_BITS = 296
KEY_BYTES = KEY_BITS // 8
KEY_DIGITS = KEY_BITS // 4
TABLES = 8
WAYS = 2
SLOTS = 4
KICK_DEFAULT = 16
KICK_MAX = 31
IPV4, IPV6 = 0, 1
TYPE_NAMES = {IPV4: "ipv4", IPV6: "ipv6"}

# Key fields: offset and width
SRC = (168, 128)
DST = (40, 128)
SPORT = (24, 16)
DPORT = (8, 16)
PROTO = (0, 8)
IPV4_BITS = 32
UPPER_MASK = ((1 << 128) - 1) ^ ((1 << IPV4_BITS) - 1)
IPV4_CLEAR = ((1 << KEY_BITS) - 1) ^ (UPPER_MASK << SRC[0]) ^ (UPPER_MASK << DST[0])

# Realistic traffic
TCP, UDP = 6, 17
SERVICES = ((TCP, 80), (TCP, 443), (UDP, 53), (TCP, 22), (UDP, 123), (TCP, 25),
            (TCP, 3306), (UDP, 500), (TCP, 8080), (UDP, 4500))
EPHEMERAL = (32768, 60999)
DOC_V6 = 0x20010DB8 << 96


class Flow(NamedTuple):
    table: int
    key: int
    action: int
    flow_id: int
    static: int


def field(key, place):
    offset, width = place
    return (key >> offset) & ((1 << width) - 1)


def put(key, place, value):
    offset, width = place
    mask = ((1 << width) - 1) << offset
    return (key & ~mask) | ((value << offset) & mask)


def make_key(src, dst, sport, dport, proto):
    key = put(0, SRC, src)
    key = put(key, DST, dst)
    key = put(key, SPORT, sport)
    key = put(key, DPORT, dport)
    return put(key, PROTO, proto)


def mask_key(key, key_type):
    return key & IPV4_CLEAR if key_type == IPV4 else key


def crc_of(table, masked):
    return zlib.crc32(bytes([table]) + masked.to_bytes(KEY_BYTES, "big"))


def bucket_bits(buckets):
    bits = buckets.bit_length() - 1
    if buckets != 1 << bits or not 4 <= buckets <= 1024:
        raise ValueError(f"{buckets} buckets per way is not a power of two from 4 to 1024")
    return bits


def pair_of_crc(crc, buckets):
    bits = bucket_bits(buckets)
    return crc & (buckets - 1), crc >> (32 - bits)


def bucket_pair(table, masked, buckets):
    return pair_of_crc(crc_of(table, masked), buckets)


def rand_upper(rng):
    return rng.getrandbits(128) & UPPER_MASK


def raw_ipv4(rng, key):
    """Fill the ignored upper address bits of an IPv4 key with noise."""
    key = put(key, SRC, field(key, SRC) | rand_upper(rng))
    return put(key, DST, field(key, DST) | rand_upper(rng))


# Key forcing ----------------------------------------------------------------


class Forcer:
    """Solve for the 32 key bits at a fixed offset that give a chosen CRC.

    The CRC of messages of one length is affine in the message bits, and 32
    consecutive message bits map one to one onto the 32 CRC bits, so every
    target has exactly one solution.
    """

    def __init__(self, offset):
        self.offset = offset
        zero = crc_of(0, 0)
        self.columns = [crc_of(0, 1 << (offset + bit)) ^ zero for bit in range(32)]
        self.rows = self._invert()

    def _invert(self):
        # Eliminate over GF(2) on pairs of CRC delta and key bit combination
        rows = [(column, 1 << bit) for bit, column in enumerate(self.columns)]
        for pivot in range(32):
            index = next((i for i in range(pivot, 32) if rows[i][0] >> pivot & 1), None)
            if index is None:
                raise RuntimeError(f"key bits at {self.offset} do not reach every CRC bit")
            rows[pivot], rows[index] = rows[index], rows[pivot]
            for i in range(32):
                if i != pivot and rows[i][0] >> pivot & 1:
                    rows[i] = (rows[i][0] ^ rows[pivot][0], rows[i][1] ^ rows[pivot][1])
        return [combo for _, combo in rows]

    def solve(self, table, key, want):
        """Return key with its 32 bits at the offset set so that its CRC is want."""
        base = key & ~(0xFFFFFFFF << self.offset)
        change = crc_of(table, base) ^ want
        bits = 0
        for crc_bit in range(32):
            if change >> crc_bit & 1:
                bits ^= self.rows[crc_bit]
        forced = base | (bits << self.offset)
        if crc_of(table, forced) != want:
            raise RuntimeError("forced key misses its CRC")
        return forced


FORCE_SRC = Forcer(SRC[0])


def force_crc(rng, table, key, buckets, way0=None, way1=None):
    """Set the low source address bits so that the key lands on the buckets given."""
    bits = bucket_bits(buckets)
    want = rng.getrandbits(32)
    if way0 is not None:
        want = (want & ~(buckets - 1)) | way0
    if way1 is not None:
        want = (want & ((1 << (32 - bits)) - 1)) | (way1 << (32 - bits))
    return FORCE_SRC.solve(table, key, want)


# Realistic flows ---------------------------------------------------------------


class TableSet(NamedTuple):
    types: tuple
    defaults: tuple


def random_tables(rng):
    """Eight tables with a mix of key types, at least two of each."""
    while True:
        types = tuple(rng.choice((IPV4, IPV4, IPV6)) for _ in range(TABLES))
        if 2 <= types.count(IPV6) <= 5:
            break
    defaults = tuple(rng.randrange(1, 1 << 16) for _ in range(TABLES))
    return TableSet(types, defaults)


def client_addr(rng, key_type):
    if key_type == IPV4:
        return rng.choice((0x0A000000 | rng.getrandbits(24), 0xC0A80000 | rng.getrandbits(16),
                           0xAC100000 | rng.getrandbits(20), rng.getrandbits(32)))
    return DOC_V6 | rng.getrandbits(96)


class Traffic:
    """A few servers per table with their services, and many clients."""

    def __init__(self, rng, tables, servers_per_table=4):
        self.rng = rng
        self.tables = tables
        self.servers = []
        for table in range(TABLES):
            key_type = tables.types[table]
            for _ in range(servers_per_table):
                addr = client_addr(rng, key_type)
                services = rng.sample(SERVICES, rng.randint(1, 3))
                self.servers.append((table, addr, services))

    def key(self, table=None):
        """Return (table, masked key) of one connection, most from client to server."""
        rng = self.rng
        choices = self.servers if table is None else [s for s in self.servers if s[0] == table]
        table, server, services = rng.choice(choices)
        key_type = self.tables.types[table]
        proto, port = rng.choice(services)
        client = client_addr(rng, key_type)
        sport = rng.randint(*EPHEMERAL)
        if rng.random() < 0.8:
            key = make_key(client, server, sport, port, proto)
        else:
            key = make_key(server, client, port, sport, proto)
        return table, key

    def raw(self, table, masked):
        """The key as sent, with noise in the ignored bits of an IPv4 key."""
        return raw_ipv4(self.rng, masked) if self.tables.types[table] == IPV4 else masked


def realistic_flows(rng, traffic, count, first_id=1, static_share=0.05):
    """Distinct flows with unique flow IDs from first_id."""
    seen = set()
    flows = []
    while len(flows) < count:
        table, key = traffic.key()
        if (table, key) in seen:
            continue
        seen.add((table, key))
        flows.append(Flow(table, key, rng.getrandbits(16), first_id + len(flows),
                          int(rng.random() < static_share)))
    return flows


# Placement model ---------------------------------------------------------------


class Placement(NamedTuple):
    outcome: str
    moves: int
    pos: tuple
    path: tuple


class FlowTable:
    """Bucket contents under the specification's placement and cuckoo rules.

    A slot holds a Flow with a masked key or None. A flow can be marked bad,
    as a slot with a parity error is: the search then neither takes it as a
    candidate nor counts it as free, INSERT takes it as a free slot of its own
    pair, and any write of its bucket clears it.
    """

    def __init__(self, buckets, kick_bound=KICK_DEFAULT):
        bucket_bits(buckets)
        self.buckets = buckets
        self.kick_bound = kick_bound
        self.slots = [[[None] * SLOTS for _ in range(buckets)] for _ in range(WAYS)]
        self.where = {}
        self.bad = set()
        self.end = None

    def pair(self, flow):
        return bucket_pair(flow.table, flow.key, self.buckets)

    def free(self, way, bucket):
        return [s for s in range(SLOTS) if self.slots[way][bucket][s] is None]

    def count(self, way, bucket):
        return SLOTS - len(self.free(way, bucket))

    def occupancy(self):
        return len(self.where)

    def put(self, pos, flow):
        way, bucket, slot = pos
        self.slots[way][bucket][slot] = flow
        if flow is not None:
            self.where[(flow.table, flow.key)] = pos

    def search(self, table, key):
        return self.where.get((table, key))

    def mark_bad(self, pos):
        if self.slots[pos[0]][pos[1]][pos[2]] is None:
            raise AssertionError(f"empty slot {pos} marked bad")
        self.bad.add(tuple(pos))

    def scrub(self, way, bucket, keep=()):
        """Clear the bad slots of a written bucket, apart from those in keep, and return
        how many there were."""
        cleared = [pos for pos in self.bad if pos[:2] == (way, bucket) and pos not in keep]
        for pos in cleared:
            flow = self.slots[way][bucket][pos[2]]
            self.where.pop((flow.table, flow.key), None)
            self.slots[way][bucket][pos[2]] = None
            self.bad.discard(pos)
        return len(cleared)

    def direct(self, flow):
        """Position that INSERT takes without a move, or None when both buckets are full."""
        pair = self.pair(flow)
        free = [sorted(set(self.free(way, pair[way])) |
                       {pos[2] for pos in self.bad if pos[:2] == (way, pair[way])})
                for way in range(WAYS)]
        if not free[0] and not free[1]:
            return None
        way = 0 if len(free[0]) >= len(free[1]) else 1
        return (way, pair[way], free[way][0])

    def cuckoo_path(self, flow, order):
        """Victim positions and the final free position, or None for full.

        order(candidates) returns the valid, off-path slots of the current
        bucket in the order that the search takes them. The design rotates the
        slot order from a start drawn by its LFSR, so any rotation can come.
        Each candidate's other bucket is looked at in turn, and the first with
        a free slot ends the path. Otherwise the first candidate is the victim
        of the step. The slots of victims on the path stay valid here, so they
        are never free. A failed search leaves its reason in self.end: "bound"
        when the step that took the kick bound's victim found no room, and
        "exhausted" when a bucket had no candidate left.
        """
        path = []
        way, bucket = 0, self.pair(flow)[0]
        while True:
            candidates = [s for s in range(SLOTS)
                          if self.slots[way][bucket][s] is not None
                          and (way, bucket, s) not in path
                          and (way, bucket, s) not in self.bad]
            if not candidates:
                self.end = "exhausted"
                return None
            ordered = order(candidates)
            other = 1 - way
            for slot in ordered:
                there = self.pair(self.slots[way][bucket][slot])[other]
                free = self.free(other, there)
                if free:
                    path.append((way, bucket, slot))
                    return path, (other, there, free[0])
            path.append((way, bucket, ordered[0]))
            if len(path) >= self.kick_bound:
                self.end = "bound"
                return None
            way, bucket = other, self.pair(self.slots[way][bucket][ordered[0]])[other]

    def insert(self, flow, order=None):
        """Apply INSERT and return its Placement."""
        pos = self.search(flow.table, flow.key)
        if pos is not None:
            self.put(pos, flow)
            return Placement("updated", 0, pos, ())
        pair = self.pair(flow)
        pos = self.direct(flow)
        if pos is not None:
            for way in range(WAYS):
                self.scrub(way, pair[way])
            self.put(pos, flow)
            return Placement("inserted", 0, pos, ())
        if order is None:
            return Placement("full", 0, None, ())
        found = self.cuckoo_path(flow, order)
        if found is None:
            return Placement("full", 0, None, ())
        path, hole = found

        # Move from the end of the path back to its start. Each move writes only the
        # bucket that receives the victim, and leaves the slots of the victims not yet
        # moved as they are, bad or not.
        target = hole
        for step in range(len(path) - 1, -1, -1):
            pos = path[step]
            self.scrub(*target[:2], keep=path[:step + 1])
            self.put(target, self.slots[pos[0]][pos[1]][pos[2]])
            if pos in self.bad:
                self.bad.discard(pos)
                self.bad.add(target)
            target = pos
        self.scrub(*target[:2])
        self.put(target, flow)
        return Placement("inserted", len(path), target, tuple(path))

    def delete(self, table, key):
        """Apply DELETE, which writes both buckets of the key, and return the position."""
        pair = bucket_pair(table, key, self.buckets)
        for way in range(WAYS):
            self.scrub(way, pair[way])
        pos = self.where.pop((table, key), None)
        if pos is not None:
            self.slots[pos[0]][pos[1]][pos[2]] = None
        return pos

    def check(self):
        """Every flow once, in one of its two buckets."""
        seen = 0
        for way in range(WAYS):
            for bucket in range(self.buckets):
                for slot, flow in enumerate(self.slots[way][bucket]):
                    if flow is None:
                        continue
                    seen += 1
                    if self.pair(flow)[way] != bucket:
                        raise AssertionError(f"flow {flow.flow_id} outside its buckets")
                    if self.where.get((flow.table, flow.key)) != (way, bucket, slot):
                        raise AssertionError(f"flow {flow.flow_id} misplaced in the index")
        if seen != len(self.where):
            raise AssertionError(f"{seen} slots held, {len(self.where)} flows indexed")


def rotated(candidates, start):
    """Candidates in slot order from start, wrapping at the last slot."""
    return sorted(candidates, key=lambda slot: (slot - start) % SLOTS)


def random_order(rng):
    """Candidate order of one search step for a start slot drawn at random."""
    def order(candidates):
        return rotated(candidates, rng.randrange(SLOTS))
    return order


def fixed_order(starts):
    """Candidate orders from a list of start slots, one a step, then slot 0."""
    remaining = list(starts)

    def order(candidates):
        return rotated(candidates, remaining.pop(0) if remaining else 0)
    return order
