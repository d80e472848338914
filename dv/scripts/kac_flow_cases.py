#!/usr/bin/env python3
"""Kerry-ACL flow table test cases.

Usage:
  kac_flow_cases.py --out DIR [CASE ...]

Writes one directory per case under DIR (every case when none is named),
each holding script.txt and, where the case has them, keys.txt and hash.txt.
Seeds are fixed, so every run writes the same files. Buckets come from
zlib.crc32 by the flow table interface specification (section Hash), and
every placement that the rules fix is predicted by a model of the rules in
kac_flow_sets.py. Each case is checked as it is written: forced keys land on
their buckets, every forced move chain has its stated length whatever
candidate order the design's LFSR gives, and the predicted table keeps every
flow once in one of its two buckets. A failed check stops the script with a non-zero exit.

Case format
-----------

Fields are separated by one space and '#' starts a comment line. Tables,
ways, buckets, slots and counts are decimal. Keys are 74 hexadecimal digits,
most significant first, as sent on the key bus or staged in STAGE_KEY0 to
STAGE_KEY9: an IPv4 key may carry noise in the address bits that its table
ignores. Actions and flow IDs are 4 hexadecimal digits.

script.txt holds host operations, run in order:

  buckets B              The case is for a build with B buckets per way.
                         Always the first line.
  table T TYPE DEFAULT   Write TABLE<T> with key type TYPE (ipv4 or ipv6)
                         and default action DEFAULT.
  kick N                 Write KICK_BOUND with N.
  insert T KEY ACTION FLOW STATIC OUTCOME MOVES WAY BUCKET SLOT
                         Run INSERT. OUTCOME is inserted, updated, full or
                         any (inserted or full). MOVES is the moves field of
                         STATUS, and WAY BUCKET SLOT the position in
                         RESULT_POS. A '-' in any of these four fields means
                         that the rules leave it open (a candidate order drawn
                         by the LFSR, or cuckoo moves earlier in the load).
  delete T KEY OUTCOME WAY BUCKET SLOT
                         Run DELETE, outcome deleted or not_found.
  search T KEY OUTCOME WAY BUCKET SLOT
                         Run SEARCH, outcome found or not_found.
  count WAY BUCKET N     The bucket holds N valid slots (read by position).
  flush                  Run FLUSH_ALL.
  snapshot               Read every slot of the table by position.
  unchanged              Read every slot again and compare it with the last
                         snapshot.
  watch T KEY            Send this key again and again, one a cycle with
                         the other watched keys, while the next insert line
                         runs. The list is cleared after that insert.
  mark NAME              A point that the test acts on.

Marks: 'mark chain N' comes before the lines that build a forced chain of N
victims, whose last insert line is the one that moves. 'mark traffic' is
where a test may start its keys while the rest of the script runs.
'mark fill N' starts insert lines that run only until OCCUPANCY reaches N,
the rest of them up to the next mark being skipped. 'mark measure' starts
the delete and insert pairs that the target tests time.

keys.txt holds lookup keys, one a line: 'T KEY EXPECT ACTION FLOW', with
EXPECT hit or miss, ACTION the flow's action or the table's default action,
and FLOW the flow ID or 0000. The expectation holds for the table as it
stands at the first mark among traffic, fill and measure, or at the end of
the script when it has none. A miss key is never the key of any flow of the
case.

hash.txt holds hash vectors, one a line: 'T TYPE KEY WAY0 WAY1', the way-0
and way-1 buckets of the key under that key type, for the case's bucket
count. A TYPE different from the table's current setting asks for a TABLE
write before the key is sent.

Cases
-----

  hash_16, hash_1024     Hash vectors on every table and both key types:
                         empty and full keys, single bits across every
                         field, ignored IPv4 bits, random keys.
  placement              Keys forced onto one way-0 bucket and onto one
                         way-1 bucket, inserted, updated, deleted and
                         searched with every position predicted (16).
  chains                 Forced move chains of every length from 0 to 16 at
                         the default kick bound, and at bounds 1 and 5 (16).
  kick_bound             Chains one longer than the kick bound (16, 5 and
                         1): each insertion is full and leaves the table
                         unchanged (16).
  lookahead              Paths that only the look one bucket ahead finds:
                         one candidate of the first bucket, or of the second,
                         has room in its other bucket (16).
  refresh_path           Two-victim paths through a bucket that holds a bad
                         slot off the path, for refreshes that meet the path
                         (16).
  nine_keys_16, nine_keys_1024
                         Nine keys on one bucket pair. The ninth insertion
                         is full, at kick bounds 16 and 31.
  chain_lookups          Chains of 16 and of 31 victims side by side, each
                         with its flows watched during the move (1024).
  realistic              A realistic flow set loaded, then updated under
                         traffic (1024).
  load90                 6,963 flows (85% of 8,192), a fill to 7,373 (90%),
                         20,000 keys half hitting the first 6,963, then
                         1,500 pairs of a deletion and an insertion (1024).
  capacity_0 to capacity_3
                         8,704 distinct flows each, for the first failed
                         insertion into an empty table (1024). The script
                         prints where a model with random candidate orders
                         first fails, as an estimate.
"""

import argparse
import itertools
import os
import random
import sys
import time
import zlib

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import kac_flow_sets as fs  # noqa: E402

FULL = 1024
SMALL = 16
FLOWS_FULL = fs.WAYS * FULL * fs.SLOTS
LOAD90 = 7373
THROUGHPUT_KEYS = 20000
SURE = 6963
FILL_SPARE = 1200
MEASURE_PAIRS = 1500
CAPACITY_FLOWS = FLOWS_FULL + 512
CHAIN_TRIALS = 64


class CaseError(Exception):
    pass


def hex_key(key):
    return f"{key:0{fs.KEY_DIGITS}x}"


def pos_text(pos):
    if pos is None:
        return "- - -"
    return " ".join("-" if part is None else str(part) for part in pos)


class Script:
    """Lines of script.txt, with the tables in force for masking."""

    def __init__(self, buckets, tables):
        self.buckets = buckets
        self.tables = tables
        self.lines = [f"buckets {buckets}"]
        for table in range(fs.TABLES):
            self.lines.append(f"table {table} {fs.TYPE_NAMES[tables.types[table]]} "
                              f"{tables.defaults[table]:04x}")

    def raw(self, rng, table, key):
        if self.tables.types[table] == fs.IPV4:
            return fs.raw_ipv4(rng, key)
        return key

    def insert(self, rng, flow, outcome, moves, pos):
        self.lines.append(
            f"insert {flow.table} {hex_key(self.raw(rng, flow.table, flow.key))} "
            f"{flow.action:04x} {flow.flow_id:04x} {flow.static} {outcome} "
            f"{'-' if moves is None else moves} {pos_text(pos)}")

    def delete(self, rng, flow, outcome, pos):
        self.lines.append(f"delete {flow.table} {hex_key(self.raw(rng, flow.table, flow.key))} "
                          f"{outcome} {pos_text(pos)}")

    def search(self, rng, flow, outcome, pos):
        self.lines.append(f"search {flow.table} {hex_key(self.raw(rng, flow.table, flow.key))} "
                          f"{outcome} {pos_text(pos)}")

    def watch(self, rng, flow):
        self.lines.append(f"watch {flow.table} {hex_key(self.raw(rng, flow.table, flow.key))}")

    def add(self, line):
        self.lines.append(line)


def write_case(out, name, script, keys=None, hashes=None, detail=""):
    path = os.path.join(out, name)
    os.makedirs(path, exist_ok=True)
    with open(os.path.join(path, "script.txt"), "w") as handle:
        handle.write("\n".join(script.lines) + "\n")
    for file_name, lines in (("keys.txt", keys), ("hash.txt", hashes)):
        target = os.path.join(path, file_name)
        if lines is None:
            if os.path.exists(target):
                os.remove(target)
            continue
        with open(target, "w") as handle:
            handle.write("\n".join(lines) + "\n")
    ops = sum(1 for line in script.lines if line.split()[0] in ("insert", "delete", "search"))
    extra = f", {len(keys)} keys" if keys else ""
    extra += f", {len(hashes)} hash vectors" if hashes else ""
    print(f"  {name}: {ops} commands{extra}{detail}", flush=True)


def key_line(script, rng, table, key, model):
    """Lookup key with its expected result on the model table."""
    pos = model.search(table, key)
    raw = script.raw(rng, table, key)
    if pos is None:
        return f"{table} {hex_key(raw)} miss {script.tables.defaults[table]:04x} 0000"
    flow = model.slots[pos[0]][pos[1]][pos[2]]
    return f"{table} {hex_key(raw)} hit {flow.action:04x} {flow.flow_id:04x}"


def lookup_keys(rng, script, traffic, model, count, avoid=()):
    """Half the keys on installed flows, half near or far misses. A miss is
    never the key of an installed flow or of a flow in avoid."""
    avoid = {(flow.table, flow.key) for flow in avoid}
    installed = list(model.where)
    lines = []
    while len(lines) < count:
        if len(lines) % 2 == 0:
            table, key = rng.choice(installed)
        else:
            kind = rng.random()
            if kind < 0.2:
                table, key = rng.choice(installed)
                key = fs.put(key, fs.SPORT, fs.field(key, fs.SPORT) ^ (1 << rng.randrange(16)))
            elif kind < 0.35:
                table, key = rng.choice(installed)
                table = rng.choice([t for t in range(fs.TABLES) if t != table and
                                    script.tables.types[t] == script.tables.types[table]])
            else:
                table, key = traffic.key()
            if model.search(table, key) is not None or (table, key) in avoid:
                continue
        lines.append(key_line(script, rng, table, key, model))
    return lines


# Hash vectors -----------------------------------------------------------------


def hash_vectors(rng, buckets):
    """Vectors in two phases, so that each table changes its key type once."""
    bits = [0, 7, 8, 23, 24, 39, 40, 71, 72, 167, 168, 199, 200, 295]
    phases = []
    for phase in range(2):
        lines = []
        for table in range(fs.TABLES):
            key_type = (table + phase) % 2
            keys = [0, (1 << fs.KEY_BITS) - 1]
            keys += [1 << bit for bit in bits]
            keys += [rng.getrandbits(fs.KEY_BITS) for _ in range(12)]
            keys += [fs.raw_ipv4(rng, rng.getrandbits(fs.KEY_BITS) & fs.IPV4_CLEAR)
                     for _ in range(4)]
            for key in keys:
                masked = fs.mask_key(key, key_type)
                way0, way1 = fs.bucket_pair(table, masked, buckets)
                lines.append(f"{table} {fs.TYPE_NAMES[key_type]} {hex_key(key)} {way0} {way1}")
        rng.shuffle(lines)
        phases += lines
    return phases


def check_known_answer():
    """The message layout of a hand-built IPv4 key, and zlib's check value."""
    key = fs.make_key(0x0A000001, 0xC0A80001, 1234, 80, fs.TCP)
    message = bytes([5]) + key.to_bytes(fs.KEY_BYTES, "big")
    expected = bytes.fromhex("05" + "00" * 12 + "0a000001" + "00" * 12 + "c0a80001" + "04d2"
                             + "0050" + "06")
    if message != expected or fs.crc_of(5, key) != zlib.crc32(expected):
        raise CaseError("hash message layout")
    if zlib.crc32(b"123456789") != 0xCBF43926:
        raise CaseError("zlib check value")

    # A key with only the IPv4 noise bits set masks to the empty key
    noise = (fs.UPPER_MASK << fs.SRC[0]) | (fs.UPPER_MASK << fs.DST[0])
    if fs.mask_key(noise, fs.IPV4) != 0 or fs.mask_key(noise, fs.IPV6) != noise:
        raise CaseError("IPv4 mask")
    if fs.pair_of_crc(0xFFC003FF, FULL) != (1023, 1023):
        raise CaseError("bucket bits")
    if fs.pair_of_crc(0x12345678, SMALL) != (8, 1):
        raise CaseError("bucket bits")


def case_hash(out, buckets):
    rng = random.Random(0x48415348 + buckets)
    tables = fs.TableSet(tuple(t % 2 for t in range(fs.TABLES)),
                         tuple(rng.randrange(1, 1 << 16) for _ in range(fs.TABLES)))
    script = Script(buckets, tables)
    write_case(out, f"hash_{buckets}", script, hashes=hash_vectors(rng, buckets))


# Forced sets --------------------------------------------------------------------


class Forced:
    """Realistic keys forced onto chosen buckets, and the model they go into."""

    def __init__(self, seed, buckets, kick=fs.KICK_DEFAULT):
        self.rng = random.Random(seed)
        self.buckets = buckets
        self.tables = fs.random_tables(self.rng)
        self.traffic = fs.Traffic(self.rng, self.tables)
        self.script = Script(buckets, self.tables)
        self.model = fs.FlowTable(buckets, kick)
        self.next_id = 1
        self.used = [set(), set()]

    def flow(self, way0=None, way1=None):
        table, key = self.traffic.key()
        key = fs.force_crc(self.rng, table, key, self.buckets, way0, way1)
        pair = fs.bucket_pair(table, key, self.buckets)
        if (way0 is not None and pair[0] != way0) or (way1 is not None and pair[1] != way1):
            raise CaseError("forced key off its buckets")
        flow = fs.Flow(table, key, self.rng.getrandbits(16), self.next_id,
                       int(self.rng.random() < 0.1))
        self.next_id += 1
        return flow

    def fresh_buckets(self, way, count):
        free = [b for b in range(self.buckets) if b not in self.used[way]]
        if len(free) < count:
            raise CaseError(f"only {len(free)} buckets left in way {way}")
        chosen = self.rng.sample(free, count)
        self.used[way].update(chosen)
        return chosen

    def place(self, flow):
        """Insert where the rules put the flow without a move, and write the line."""
        want = self.model.direct(flow)
        result = self.model.insert(flow)
        if result.outcome != "inserted" or result.pos != want or result.moves:
            raise CaseError(f"flow {flow.flow_id} needed a move")
        self.script.insert(self.rng, flow, "inserted", 0, result.pos)
        return result.pos

    def reset(self, kick=None):
        self.model = fs.FlowTable(self.buckets, kick or self.model.kick_bound)
        self.used = [set(), set()]
        self.script.add("flush")


def chain_buckets(forced, length):
    """Buckets A0 ... An along the chain, alternating from way 0, and C in way 1."""
    way0 = forced.fresh_buckets(0, length // 2 + 1)
    way1 = forced.fresh_buckets(1, (length + 1) // 2 + 1)
    path = []
    for step in range(length + 1):
        path.append(way0.pop() if step % 2 == 0 else way1.pop())
    return path, way1.pop()


def pair_for(path, step):
    """Bucket pair (way 0, way 1) of a flow in path bucket step whose other
    bucket is the next one."""
    here, there = path[step], path[step + 1]
    return (here, there) if step % 2 == 0 else (there, here)


def chain_lengths(model, flow, trials, rng):
    """Victim counts of the search for flow over many candidate orders, or how it failed."""
    lengths = set()
    for _ in range(trials):
        found = model.cuckoo_path(flow, fs.random_order(rng))
        lengths.add(f"full by {model.end}" if found is None else len(found[0]))
    return lengths


def copy_table(model):
    trial = fs.FlowTable(model.buckets, model.kick_bound)
    trial.slots = [[list(bucket) for bucket in way] for way in model.slots]
    trial.where = dict(model.where)
    trial.bad = set(model.bad)
    return trial


def forced_chain_check(model, flow, path, length):
    """Every slot of each bucket on the chain has the next bucket as its other one."""
    for step in range(min(length, len(path) - 1)):
        way = step % 2
        for slot in model.slots[way][path[step]]:
            if slot is None or model.pair(slot)[1 - way] != path[step + 1]:
                raise CaseError(f"chain bucket {step} is not forced")
    if model.pair(flow)[0] != path[0]:
        raise CaseError("new flow off the chain start")


def build_chain(forced, length, fill_end=True):
    """Load a chain that takes exactly length victims from an empty region.

    The last two buckets share eight flows. Each earlier bucket is filled
    after the bucket that follows it is full, so that its flows have nowhere
    else to go, and the end bucket then gets its free slot by a deletion.
    Returns the new flow, the path buckets and C.
    """
    script = forced.script
    script.add(f"mark chain {length}")
    path, side = chain_buckets(forced, max(length, 1))
    if length == 0:
        for _ in range(fs.SLOTS + 1):
            forced.place(forced.flow(path[0], side))
        return forced.flow(path[0], side), path[:1], side

    # Fill the last pair with eight flows, way 0 first and then alternately
    end_pair = pair_for(path, length - 1)
    for _ in range(2 * fs.SLOTS):
        forced.place(forced.flow(*end_pair))

    # Fill the earlier buckets from the end backwards, then C
    for step in range(length - 2, -1, -1):
        for _ in range(fs.SLOTS):
            forced.place(forced.flow(*pair_for(path, step)))
    for _ in range(fs.SLOTS):
        forced.place(forced.flow(path[0], side))

    # Open a free slot at the end of the chain
    if fill_end:
        end_way = length % 2
        victim = forced.model.slots[end_way][path[length]][forced.rng.randrange(fs.SLOTS)]
        pos = forced.model.delete(victim.table, victim.key)
        forced.script.delete(forced.rng, victim, "deleted", pos)
    return forced.flow(path[0], side), path, side


def run_chain(forced, length, expect_full=False, watch=False):
    """Build a chain and write its insert with the checks that follow."""
    script, model, rng = forced.script, forced.model, forced.rng
    flow, path, side = build_chain(forced, length + (1 if expect_full else 0))
    if length or expect_full:
        forced_chain_check(model, flow, path, length + 1 if expect_full else length)
        lengths = chain_lengths(model, flow, CHAIN_TRIALS, rng)
        expected = {"full by bound"} if expect_full else {length}
        if lengths != expected:
            raise CaseError(f"chain of {length}: search gives {sorted(map(str, lengths))}")
    elif model.direct(flow) is None:
        raise CaseError("chain of 0: no free slot")

    # Watch every flow in the chain's buckets and in C
    if watch:
        for step, bucket in enumerate(path):
            for slot in model.slots[step % 2][bucket]:
                if slot is not None:
                    script.watch(rng, slot)
        for slot in model.slots[1][side]:
            script.watch(rng, slot)

    if expect_full:
        script.add("snapshot")
        script.insert(rng, flow, "full", 0, None)
        script.add("unchanged")
        script.search(rng, flow, "not_found", None)
        return

    # Move on a copy per trial to learn what the moves always leave
    counts = None
    for _ in range(8):
        trial = copy_table(model)
        result = trial.insert(flow, fs.random_order(rng))
        trial.check()
        start = (0, path[0]) if length else model.direct(flow)[:2]
        if result.outcome != "inserted" or result.moves != length or result.pos[:2] != start:
            raise CaseError(f"chain of {length}: trial gives {result}")
        seen = [trial.count(step % 2, bucket) for step, bucket in enumerate(path)]
        if counts not in (None, seen):
            raise CaseError(f"chain of {length}: bucket counts depend on the victims")
        counts = seen
    result = model.insert(flow, fs.random_order(rng))
    model.check()
    if length == 0:
        script.insert(rng, flow, "inserted", 0, result.pos)
    else:
        script.insert(rng, flow, "inserted", length, (0, path[0], None))
    for step, bucket in enumerate(path):
        script.add(f"count {step % 2} {bucket} {counts[step]}")
    script.add(f"count 1 {side} {model.count(1, side)}")
    script.search(rng, flow, "found", (0, path[0], None) if length else result.pos)


def case_chains(out):
    forced = Forced(0x43484149, SMALL)
    for length in range(fs.KICK_DEFAULT + 1):
        run_chain(forced, length)
        forced.reset()
    for bound in (5, 1):
        forced.script.add(f"kick {bound}")
        forced.model.kick_bound = bound
        run_chain(forced, bound)
        forced.reset()
    forced.script.add(f"kick {fs.KICK_DEFAULT}")
    write_case(out, "chains", forced.script, detail=", lengths 0 to 16, 5 and 1")


def case_kick_bound(out):
    forced = Forced(0x4B49434B, SMALL)
    for bound in (fs.KICK_DEFAULT, 5, 1):
        if bound != fs.KICK_DEFAULT:
            forced.script.add(f"kick {bound}")
        forced.model.kick_bound = bound
        run_chain(forced, bound, expect_full=True)
        forced.reset()
    forced.script.add(f"kick {fs.KICK_DEFAULT}")
    write_case(out, "kick_bound", forced.script, detail=", chains of 17, 6 and 2")


def fill_pair(forced, way0, way1):
    """Fill both buckets of a pair with eight flows."""
    for _ in range(2 * fs.SLOTS):
        forced.place(forced.flow(way0, way1))


def open_slot(forced, way, bucket):
    """Delete a random flow of a full bucket and return the slot it leaves."""
    slot = forced.rng.randrange(fs.SLOTS)
    victim = forced.model.slots[way][bucket][slot]
    pos = forced.model.delete(victim.table, victim.key)
    forced.script.delete(forced.rng, victim, "deleted", pos)
    return slot


def every_order(model, flow, steps):
    """Placements of flow for every start slot of the first steps of the search."""
    results = []
    for starts in itertools.product(range(fs.SLOTS), repeat=steps):
        trial = copy_table(model)
        results.append(trial.insert(flow, fs.fixed_order(starts)))
        trial.check()
    return results


def lookahead_round(forced, steps, exit_slot):
    """One bucket of the path holds a single candidate whose other bucket has room.

    With steps 1 it is the new flow's way-0 bucket A, whose other candidates go
    to a full way-1 bucket. With steps 2 every flow of A goes to a full way-1
    bucket B, and B holds the candidate. The path then has exactly steps
    victims whatever the candidate order, and the last victim is the exit flow.
    """
    script, model = forced.script, forced.model
    script.add(f"mark lookahead {steps}")
    way0 = forced.fresh_buckets(0, 3)
    way1 = forced.fresh_buckets(1, 3 + steps - 1)
    if steps == 1:
        start, full_zero, exit_zero = way0
        full_one, exit_one, side = way1
        fill_pair(forced, full_zero, full_one)
        fill_pair(forced, exit_zero, exit_one)
        for slot in range(fs.SLOTS):
            flow = forced.flow(start, exit_one if slot == exit_slot else full_one)
            if slot == exit_slot:
                exit_flow = flow
            if forced.place(flow) != (0, start, slot):
                raise CaseError("lookahead: first bucket out of order")
        exit_way, exit_bucket = 1, exit_one
    else:
        start, full_zero, exit_zero = way0
        middle, full_one, exit_one, side = way1
        fill_pair(forced, full_zero, full_one)
        fill_pair(forced, exit_zero, exit_one)
        for slot in range(fs.SLOTS):
            flow = forced.flow(exit_zero if slot == exit_slot else full_zero, middle)
            if slot == exit_slot:
                exit_flow = flow
            if forced.place(flow) != (1, middle, slot):
                raise CaseError("lookahead: middle bucket out of order")
        for _ in range(fs.SLOTS):
            forced.place(forced.flow(start, middle))
        exit_way, exit_bucket = 0, exit_zero
    for _ in range(fs.SLOTS):
        if forced.place(forced.flow(start, side))[0] != 1:
            raise CaseError("lookahead: side bucket out of order")
    hole = open_slot(forced, exit_way, exit_bucket)
    flow = forced.flow(start, side)

    # Every candidate order must give the same path length and the same exit
    for result in every_order(model, flow, steps):
        if (result.outcome != "inserted" or result.moves != steps or result.pos[:2] != (0, start)
                or result.path[-1][:2] != ((0, start) if steps == 1 else (1, middle))
                or result.path[-1][2] != exit_slot):
            raise CaseError(f"lookahead {steps}: trial gives {result}")
    result = model.insert(flow, fs.random_order(forced.rng))
    model.check()
    if model.search(exit_flow.table, exit_flow.key) != (exit_way, exit_bucket, hole):
        raise CaseError(f"lookahead {steps}: exit flow not in the opened slot")
    # With two steps the first victim, and so the new flow's slot, is the first candidate of A
    new_pos = (0, start, exit_slot if steps == 1 else None)
    script.insert(forced.rng, flow, "inserted", steps, new_pos)
    script.add(f"count {exit_way} {exit_bucket} {fs.SLOTS}")
    script.add(f"count 0 {start} {fs.SLOTS}")
    script.add(f"count 1 {side} {fs.SLOTS}")
    script.search(forced.rng, exit_flow, "found", (exit_way, exit_bucket, hole))
    script.search(forced.rng, flow, "found", new_pos)


def case_lookahead(out):
    forced = Forced(0x4C4F4F41, SMALL)
    for exit_slot in range(fs.SLOTS):
        lookahead_round(forced, 1, exit_slot)
        forced.reset()

    # The look ahead also completes the path at the kick bound
    forced.script.add("kick 1")
    forced.model.kick_bound = 1
    lookahead_round(forced, 1, forced.rng.randrange(fs.SLOTS))
    forced.reset(fs.KICK_DEFAULT)
    forced.script.add(f"kick {fs.KICK_DEFAULT}")
    for exit_slot in range(fs.SLOTS):
        lookahead_round(forced, 2, exit_slot)
        forced.reset()
    forced.script.add("kick 2")
    forced.model.kick_bound = 2
    lookahead_round(forced, 2, forced.rng.randrange(fs.SLOTS))
    forced.reset(fs.KICK_DEFAULT)
    forced.script.add(f"kick {fs.KICK_DEFAULT}")
    write_case(out, "lookahead", forced.script, detail=", paths of 1 and 2 victims")


def refresh_path_round(forced, timing):
    """Path A -> B -> Y, where B holds a bad slot that is not on the path.

    Every flow of the new flow's way-0 bucket A goes to B. B holds the bad flow,
    the exit flow, whose other bucket Y has one free slot, and two flows whose
    other bucket is full. The path is therefore any flow of A, then the exit
    flow, whatever the candidate order. The test makes the exit flow bad once
    the search has read Y, and hits the two other flows of B so that their
    refreshes meet the path. The marks name the flow of the next insert line.
    """
    script, model, rng = forced.script, forced.model, forced.rng
    script.add(f"mark round {timing}")
    start, full_zero, exit_zero = forced.fresh_buckets(0, 3)
    middle, side, full_one, exit_one = forced.fresh_buckets(1, 4)
    fill_pair(forced, full_zero, full_one)
    fill_pair(forced, exit_zero, exit_one)

    # Fill B in a random order of roles
    roles = ["bad", "exit", "refresh", "refresh"]
    rng.shuffle(roles)
    for slot, role in enumerate(roles):
        flow = forced.flow(exit_zero if role == "exit" else full_zero, middle)
        if role == "refresh":
            flow = flow._replace(static=0)
        script.add(f"mark {role}")
        if forced.place(flow) != (1, middle, slot):
            raise CaseError("refresh path: middle bucket out of order")
        if role == "bad":
            bad_flow = flow
        elif role == "exit":
            exit_flow = flow
    for _ in range(fs.SLOTS):
        if forced.place(forced.flow(start, middle))[:2] != (0, start):
            raise CaseError("refresh path: start bucket out of order")
        if forced.place(forced.flow(start, side))[:2] != (1, side):
            raise CaseError("refresh path: side bucket out of order")
    hole = open_slot(forced, 0, exit_zero)
    script.add("mark age")
    model.mark_bad((1, middle, roles.index("bad")))
    flow = forced.flow(start, side)

    # Every candidate order gives the same two victims
    for result in every_order(model, flow, 2):
        if (result.outcome != "inserted" or result.moves != 2 or result.pos[:2] != (0, start)
                or result.path[-1] != (1, middle, roles.index("exit"))):
            raise CaseError(f"refresh path: trial gives {result}")
    result = model.insert(flow, fs.random_order(rng))
    model.check()
    if model.search(exit_flow.table, exit_flow.key) != (0, exit_zero, hole):
        raise CaseError("refresh path: exit flow not in the opened slot")
    if model.search(bad_flow.table, bad_flow.key) is not None:
        raise CaseError("refresh path: bad flow not cleared by the move into its bucket")
    script.add("mark command")
    script.insert(rng, flow, "inserted", 2, (0, start, None))

    # The exit flow is now a bad copy in Y until a write of Y clears it
    model.mark_bad((0, exit_zero, hole))
    script.add(f"count 0 {exit_zero} {fs.SLOTS - 1}")
    script.add(f"count 1 {middle} {fs.SLOTS - 1}")
    script.add(f"count 0 {start} {fs.SLOTS}")
    script.search(rng, exit_flow, "not_found", None)
    script.search(rng, bad_flow, "not_found", None)
    script.add("mark scrub")
    model.delete(exit_flow.table, exit_flow.key)
    script.add(f"count 0 {exit_zero} {fs.SLOTS - 1}")
    script.search(rng, flow, "found", (0, start, None))
    model.check()


def case_refresh_path(out):
    forced = Forced(0x52504154, SMALL)
    rounds = 12
    for index in range(rounds):
        refresh_path_round(forced, index % 3)
        forced.reset()
    write_case(out, "refresh_path", forced.script, detail=f", {rounds} rounds")


def case_chain_lookups(out):
    forced = Forced(0x4C4F4F4B, FULL)
    chains = []
    for _ in range(16):
        run_chain(forced, fs.KICK_DEFAULT, watch=True)
        chains.append(fs.KICK_DEFAULT)
    forced.script.add(f"kick {fs.KICK_MAX}")
    forced.model.kick_bound = fs.KICK_MAX
    for _ in range(6):
        run_chain(forced, fs.KICK_MAX, watch=True)
        chains.append(fs.KICK_MAX)
    forced.script.add(f"kick {fs.KICK_DEFAULT}")
    write_case(out, "chain_lookups", forced.script,
               detail=f", chains of {' '.join(map(str, chains))}, "
               f"{forced.model.occupancy()} flows at the end")


def case_nine_keys(out, buckets):
    forced = Forced(0x4E494E45 + buckets, buckets)
    script, rng = forced.script, forced.rng
    way0, way1 = forced.fresh_buckets(0, 1)[0], forced.fresh_buckets(1, 1)[0]
    flows = [forced.flow(way0, way1) for _ in range(9)]
    for index, flow in enumerate(flows[:8]):
        pos = forced.place(flow)
        if pos != (index % 2, (way0, way1)[index % 2], index // 2):
            raise CaseError(f"nine keys: flow {index} at {pos}")

    # Every slot of the pair ends on the path after eight victims
    for bound in (fs.KICK_DEFAULT, fs.KICK_MAX):
        forced.model.kick_bound = bound
        if chain_lengths(forced.model, flows[8], CHAIN_TRIALS, rng) != {"full by exhausted"}:
            raise CaseError("nine keys: the ninth insertion does not fail by exhausting its pair")
        found = forced.model.cuckoo_path(flows[8], fs.random_order(rng))
        if found is not None:
            raise CaseError("nine keys: a path was found")
        if bound != fs.KICK_DEFAULT:
            script.add(f"kick {bound}")
        script.add("snapshot")
        script.insert(rng, flows[8], "full", 0, None)
        script.add("unchanged")
    script.add(f"kick {fs.KICK_DEFAULT}")
    script.add(f"count 0 {way0} 4")
    script.add(f"count 1 {way1} 4")
    script.search(rng, flows[8], "not_found", None)
    keys = [key_line(script, rng, f.table, f.key, forced.model) for f in flows for _ in range(2)]
    write_case(out, f"nine_keys_{buckets}", script, keys=keys,
               detail=f", pair ({way0}, {way1})")


def case_placement(out):
    """Random commands on keys forced onto one way-0 bucket or one way-1 bucket."""
    forced = Forced(0x504C4143, SMALL)
    script, model, rng = forced.script, forced.model, forced.rng
    shared0 = forced.fresh_buckets(0, 1)[0]
    others1 = forced.fresh_buckets(1, 3)
    shared1 = forced.fresh_buckets(1, 1)[0]
    others0 = forced.fresh_buckets(0, 2)
    pool = [forced.flow(shared0, rng.choice(others1)) for _ in range(24)]
    pool += [forced.flow(rng.choice(others0), shared1) for _ in range(16)]
    gone = []
    commands = 0
    while commands < 240:
        flow = rng.choice(pool)
        pos = model.search(flow.table, flow.key)
        roll = rng.random()
        if pos is None and roll < 0.75:
            if model.direct(flow) is None:
                continue
            forced.place(flow)
        elif pos is not None and roll < 0.25:
            changed = flow._replace(action=rng.getrandbits(16), static=rng.randrange(2))
            result = model.insert(changed)
            if result.outcome != "updated" or result.pos != pos:
                raise CaseError("placement: update moved the flow")
            script.insert(rng, changed, "updated", 0, pos)
            pool[pool.index(flow)] = changed
        elif roll < 0.75:
            pos = model.delete(flow.table, flow.key)
            script.delete(rng, flow, "deleted" if pos else "not_found", pos)
            gone.append(flow)
        else:
            script.search(rng, flow, "found" if pos else "not_found", pos)
        commands += 1
    model.check()
    for bucket in [shared0] + others0:
        script.add(f"count 0 {bucket} {model.count(0, bucket)}")
    for bucket in [shared1] + others1:
        script.add(f"count 1 {bucket} {model.count(1, bucket)}")
    keys = [key_line(script, rng, f.table, f.key, model) for f in pool + gone]
    write_case(out, "placement", script, keys=keys,
               detail=f", {model.occupancy()} flows at the end")


# Realistic sets -----------------------------------------------------------------


def load_realistic(rng, script, model, flows):
    """Insert lines for a load. A flow that needs moves gets open fields."""
    for flow in flows:
        want = model.direct(flow)
        result = model.insert(flow, fs.random_order(rng))
        if result.outcome == "full":
            raise CaseError(f"flow {flow.flow_id} full at {model.occupancy()} flows")

        # After the first move the design's buckets may differ from the model's
        if result.moves:
            model.exact = False
        if getattr(model, "exact", True) and result.pos == want:
            script.insert(rng, flow, "inserted", 0, result.pos)
        else:
            script.insert(rng, flow, "inserted", None, None)
    model.check()


def case_realistic(out):
    rng = random.Random(0x5245414C)
    tables = fs.random_tables(rng)
    traffic = fs.Traffic(rng, tables, servers_per_table=5)
    script = Script(FULL, tables)
    model = fs.FlowTable(FULL)
    flows = fs.realistic_flows(rng, traffic, 3600)
    load_realistic(rng, script, model, flows[:3000])
    keys = lookup_keys(rng, script, traffic, model, 6000)
    script.add("mark traffic")

    # Delete, update, add and search flows under traffic
    spare = flows[3000:]
    installed = list(flows[:3000])
    for step in range(900):
        roll = rng.random()
        if roll < 0.3 and installed:
            flow = installed.pop(rng.randrange(len(installed)))
            model.delete(flow.table, flow.key)
            script.delete(rng, flow, "deleted", None)
        elif roll < 0.5:
            index = rng.randrange(len(installed))
            flow = installed[index]._replace(action=rng.getrandbits(16))
            installed[index] = flow
            model.insert(flow)
            script.insert(rng, flow, "updated", 0, None)
        elif roll < 0.85 and spare:
            flow = spare.pop()
            installed.append(flow)
            load_realistic(rng, script, model, [flow])
        else:
            flow = rng.choice(flows)
            pos = model.search(flow.table, flow.key)
            script.search(rng, flow, "found" if pos else "not_found", None)
    model.check()
    write_case(out, "realistic", script, keys=keys,
               detail=f", {model.occupancy()} flows at the end")


def case_load90(out):
    """Flows up to 85% must go in. Above that an insertion may be full, so the
    fill section runs until 7,373 flows are held, and keys hit only the flows
    of the first part, which stay installed until the measured pairs."""
    rng = random.Random(0x4C4F4144)
    tables = fs.random_tables(rng)
    traffic = fs.Traffic(rng, tables, servers_per_table=6)
    script = Script(FULL, tables)
    model = fs.FlowTable(FULL)
    flows = fs.realistic_flows(rng, traffic, SURE + FILL_SPARE + MEASURE_PAIRS)
    sure, spare, fresh = flows[:SURE], flows[SURE:SURE + FILL_SPARE], flows[SURE + FILL_SPARE:]
    load_realistic(rng, script, model, sure)
    keys = lookup_keys(rng, script, traffic, model, THROUGHPUT_KEYS, avoid=flows)

    # Fill to 90%, where the model may meet a full insertion
    script.add(f"mark fill {LOAD90}")
    used = 0
    for flow in spare:
        script.insert(rng, flow, "any", None, None)
        if model.occupancy() < LOAD90:
            model.insert(flow, fs.random_order(rng))
            used += 1
    if model.occupancy() < LOAD90:
        raise CaseError(f"load90: the model holds {model.occupancy()} flows after the fill")
    script.add("mark measure")

    # Delete a flow of the first part, then insert a new one
    for gone, flow in zip(rng.sample(sure, MEASURE_PAIRS), fresh):
        script.delete(rng, gone, "deleted", None)
        script.insert(rng, flow, "any", None, None)
    write_case(out, "load90", script, keys=keys,
               detail=f", {SURE} flows, fill to {LOAD90} with {used} of {FILL_SPARE} in "
               f"the model, {MEASURE_PAIRS} pairs")


def case_capacity(out, index):
    rng = random.Random(0x43415000 + index)
    tables = fs.random_tables(rng)
    traffic = fs.Traffic(rng, tables, servers_per_table=3 + index)
    script = Script(FULL, tables)
    flows = fs.realistic_flows(rng, traffic, CAPACITY_FLOWS)
    for flow in flows:
        script.insert(rng, flow, "any", None, None)

    # Estimate the first failure with random candidate orders, since the design's LFSR cannot be seen
    model = fs.FlowTable(FULL)
    first = None
    for flow in flows:
        if model.insert(flow, fs.random_order(rng)).outcome == "full":
            first = model.occupancy()
            break
    model.check()
    estimate = "none" if first is None else f"{first} flows ({100.0 * first / FLOWS_FULL:.2f}%)"
    write_case(out, f"capacity_{index}", script, detail=f", model's first failure at {estimate}")


CASES = {
    "hash_16": lambda out: case_hash(out, SMALL),
    "hash_1024": lambda out: case_hash(out, FULL),
    "placement": case_placement,
    "chains": case_chains,
    "kick_bound": case_kick_bound,
    "lookahead": case_lookahead,
    "refresh_path": case_refresh_path,
    "nine_keys_16": lambda out: case_nine_keys(out, SMALL),
    "nine_keys_1024": lambda out: case_nine_keys(out, FULL),
    "chain_lookups": case_chain_lookups,
    "realistic": case_realistic,
    "load90": case_load90,
}
CASES.update({f"capacity_{index}": (lambda out, index=index: case_capacity(out, index))
              for index in range(4)})


def main():
    parser = argparse.ArgumentParser(description="Write the flow table test cases.")
    parser.add_argument("--out", required=True, help="output directory")
    parser.add_argument("cases", nargs="*", help="cases to write (default: all)")
    args = parser.parse_args()
    names = args.cases or list(CASES)
    unknown = [name for name in names if name not in CASES]
    if unknown:
        sys.exit(f"unknown case {' '.join(unknown)}")
    start = time.time()
    print(f"writing {len(names)} flow table cases to {args.out}", flush=True)
    try:
        check_known_answer()
        for name in names:
            CASES[name](args.out)
    except CaseError as error:
        sys.exit(f"FAIL flow case generation: {error}")
    print(f"done in {time.time() - start:.1f} s", flush=True)


if __name__ == "__main__":
    main()
