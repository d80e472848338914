#!/usr/bin/env python3
"""Kerry-ACL rule-set and key generator.

Usage:
  kac_ruleset.py --kind KIND --rules N --keys N --seed S --out DIR
                 [--table T] [--first-id N] [--lengths N]

KIND is acl4 (ACL-style IPv4), acl6 (ACL-style IPv6), random4 or random6.
Writes DIR/rules.txt, DIR/tables.txt and DIR/keys.txt (reads column FFFF).
Half of the keys are drawn inside a random rule and half at random. With
--lengths N an ACL-style IPv4 set uses exactly N distinct source lengths.
The parameters of each kind are listed in the verification plan.
"""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import kac_tables as kt  # noqa: E402

# ACL-style IPv4 parameters
ACL4_SRC_LENGTHS = {32: 30, 24: 25, 16: 12, 8: 4, 20: 4, 22: 4, 23: 4,
                    26: 3, 27: 3, 28: 5, 29: 3, 30: 3}
ACL4_DST_LENGTHS = {32: 40, 24: 30, 16: 10, 0: 10, 28: 4, 20: 3, 8: 3}
ACL4_SOURCES_PER_RULE = 8
ACL4_SITES = 16
ACL4_SITE_LENGTH = 8
ACL4_WILDCARD_SHARE = 0.10

# ACL-style IPv6 parameters
ACL6_SRC_LENGTHS = {128: 20, 64: 30, 48: 20, 56: 10, 32: 8, 40: 4, 96: 4, 112: 4}
ACL6_DST_LENGTHS = {128: 35, 64: 30, 48: 10, 0: 10, 56: 5, 32: 5, 96: 5}
ACL6_SITES = 8
ACL6_SITE_LENGTH = 24

# Ports and protocols
COMMON_PORTS = [20, 21, 22, 23, 25, 53, 67, 69, 80, 110, 123, 135, 137, 139, 143, 161,
                389, 443, 445, 465, 514, 587, 636, 993, 995, 1433, 1521, 3306, 3389,
                5060, 5432, 8080, 8443]
PROTO_TCP = 6
PROTO_UDP = 17
PROTO_ICMP = 1
SOURCE_ZIPF = 0.8
PRIORITY_NOISE = 12.0


def weighted(rng, table):
    values = list(table)
    return rng.choices(values, weights=[table[value] for value in values])[0]


def fill(rng, prefix, length, width):
    """Return prefix/length with random bits below length."""
    mask = kt.prefix_mask(length, width)
    return (prefix & mask) | (rng.getrandbits(width) & ~mask & ((1 << width) - 1))


def acl_ports(rng):
    """Return (sport_lo, sport_hi, dport_lo, dport_hi, proto, proto_any)."""
    kind = rng.random()
    if kind < 0.55:
        proto, pany = PROTO_TCP, 0
    elif kind < 0.80:
        proto, pany = PROTO_UDP, 0
    elif kind < 0.85:
        return 0, 0xFFFF, 0, 0xFFFF, PROTO_ICMP, 0
    else:
        return 0, 0xFFFF, 0, 0xFFFF, 0, 1
    pick = rng.random()
    if pick < 0.80:
        sport = (0, 0xFFFF)
    elif pick < 0.92:
        sport = (1024, 0xFFFF)
    else:
        port = rng.choice(COMMON_PORTS)
        sport = (port, port)
    pick = rng.random()
    if pick < 0.50:
        port = rng.choice(COMMON_PORTS)
        dport = (port, port)
    elif pick < 0.75:
        dport = (0, 0xFFFF)
    elif pick < 0.90:
        dport = (1024, 0xFFFF)
    else:
        low = rng.choice(COMMON_PORTS)
        dport = (low, low + rng.randint(1, 100))
    return sport[0], sport[1], dport[0], dport[1], proto, pany


def site_address(rng, sites, site_len, length, width):
    """Return a random address, under a random site when length is longer than a site."""
    if length <= site_len:
        return rng.getrandbits(width)
    return fill(rng, rng.choice(sites), site_len, width)


def assign_priorities(rng, drafts, first_id):
    """Give rule IDs, more specific rules first with noise, wildcards last."""
    scored = []
    for position, draft in enumerate(drafts):
        score = draft["slen"] + draft["dlen"] / 2 + rng.gauss(0, PRIORITY_NOISE)
        if draft["slen"] == 0:
            score -= 100
        scored.append((-score, position))
    scored.sort()
    rules = []
    for rank, (_, position) in enumerate(scored):
        draft = drafts[position]
        rules.append(kt.clean_rule(kt.Rule(rid=first_id + rank, **draft)))
    return rules


def acl_rules(seed, count, table=0, first_id=0, ktype=kt.IPV4, lengths=None):
    """Return an ACL-style rule set of count rules for one table."""
    rng = random.Random(seed)
    width = kt.WIDTH[ktype]
    if ktype == kt.IPV4:
        src_mix, dst_mix, site_count = ACL4_SRC_LENGTHS, ACL4_DST_LENGTHS, ACL4_SITES
        site_len = ACL4_SITE_LENGTH
    else:
        src_mix, dst_mix, site_count = ACL6_SRC_LENGTHS, ACL6_DST_LENGTHS, ACL6_SITES
        site_len = ACL6_SITE_LENGTH
    if lengths is not None:
        src_mix = {length: src_mix.get(length, 2) for length in lengths}
    src_sites = [fill(rng, 0, 0, width) & kt.prefix_mask(site_len, width)
                 for _ in range(site_count)]
    dst_sites = [fill(rng, 0, 0, width) & kt.prefix_mask(site_len, width)
                 for _ in range(2 * site_count)]

    # Draw the source pool
    pool_size = max(16, count // ACL4_SOURCES_PER_RULE)
    pool = set()
    forced = list(src_mix) if lengths is not None else []
    for _ in range(100 * pool_size):
        if len(pool) >= pool_size:
            break
        length = forced.pop() if forced else weighted(rng, src_mix)
        address = site_address(rng, src_sites, site_len, length, width)
        pool.add((address & kt.prefix_mask(length, width), length))
    else:
        raise ValueError(f"{seed}: cannot draw {pool_size} distinct sources")
    pool = sorted(pool)
    rng.shuffle(pool)
    weights = [1 / (rank + 1) ** SOURCE_ZIPF for rank in range(len(pool))]

    # Draw the rules
    drafts = []
    seen = set()
    order = list(range(len(pool)))
    while len(drafts) < count:
        if len(drafts) < len(pool):
            src, slen = pool[order[len(drafts)]]
        elif rng.random() < ACL4_WILDCARD_SHARE:
            src, slen = 0, 0
        else:
            src, slen = rng.choices(pool, weights=weights)[0]
        dlen = weighted(rng, dst_mix)
        dst = site_address(rng, dst_sites, site_len, dlen, width)
        dst &= kt.prefix_mask(dlen, width)
        splo, sphi, dplo, dphi, proto, pany = acl_ports(rng)
        identity = (src, slen, dst, dlen, splo, sphi, dplo, dphi, proto, pany)
        if identity in seen:
            continue
        seen.add(identity)
        drafts.append(dict(table=table, ktype=ktype, src=src, slen=slen, dst=dst, dlen=dlen,
                           splo=splo, sphi=sphi, dplo=dplo, dphi=dphi, proto=proto,
                           pany=pany, action=rng.getrandbits(16)))
    return assign_priorities(rng, drafts, first_id)


def random_rules(seed, count, table=0, first_id=0, ktype=kt.IPV4):
    """Return count rules with uniform lengths, addresses and port ranges."""
    rng = random.Random(seed)
    width = kt.WIDTH[ktype]
    rules = []
    for rank in range(count):
        slen = rng.randint(0, width)
        dlen = rng.randint(0, width)
        ports = []
        for _ in range(2):
            if rng.random() < 0.33:
                ports += [0, 0xFFFF]
            else:
                low, high = sorted((rng.getrandbits(16), rng.getrandbits(16)))
                ports += [low, high]
        pany = 1 if rng.random() < 0.3 else 0
        proto = 0 if pany else rng.choice([PROTO_TCP, PROTO_UDP, PROTO_ICMP, rng.getrandbits(8)])
        rules.append(kt.clean_rule(kt.Rule(
            rid=first_id + rank, table=table, ktype=ktype,
            src=rng.getrandbits(width), slen=slen, dst=rng.getrandbits(width), dlen=dlen,
            splo=ports[0], sphi=ports[1], dplo=ports[2], dphi=ports[3],
            proto=proto, pany=pany, action=rng.getrandbits(16))))
    return rules


def key_in_rule(rng, rule):
    """Return a key drawn inside rule."""
    width = kt.WIDTH[rule.ktype]
    src = fill(rng, rule.src, rule.slen, width)
    dst = fill(rng, rule.dst, rule.dlen, width)
    proto = rule.proto if not rule.pany else rng.choice([PROTO_TCP, PROTO_UDP, PROTO_ICMP])
    return make_key(src, dst, rng.randint(rule.splo, rule.sphi),
                    rng.randint(rule.dplo, rule.dphi), proto)


def random_key(rng, ktype):
    width = kt.WIDTH[ktype]
    dport = rng.choice(COMMON_PORTS) if rng.random() < 0.5 else rng.getrandbits(16)
    proto = rng.choice([PROTO_TCP, PROTO_UDP, PROTO_ICMP, rng.getrandbits(8)])
    return make_key(rng.getrandbits(width), rng.getrandbits(width),
                    rng.getrandbits(16), dport, proto)


def make_key(src, dst, sport, dport, proto):
    return src << 168 | dst << 40 | sport << 24 | dport << 8 | proto


def draw_keys(seed, rules, tables, count, match_share=0.5):
    """Return count (table, key) pairs, match_share of them inside a random rule."""
    rng = random.Random(seed)
    table_ids = sorted(tables)
    keys = []
    for _ in range(count):
        if rules and rng.random() < match_share:
            rule = rng.choice(rules)
            keys.append((rule.table, key_in_rule(rng, rule)))
        else:
            table = rng.choice(table_ids)
            keys.append((table, random_key(rng, tables[table].ktype)))
    return keys


def write_keys(path, keys, reads=None):
    with open(path, "w") as handle:
        handle.write("# table key reads\n")
        for position, (table, key) in enumerate(keys):
            count = 0xFFFF if reads is None else reads[position]
            handle.write(f"{table:x} {key:074x} {count:04x}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--kind", required=True, choices=["acl4", "acl6", "random4", "random6"])
    parser.add_argument("--rules", type=int, required=True)
    parser.add_argument("--keys", type=int, required=True)
    parser.add_argument("--seed", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--table", type=int, default=0)
    parser.add_argument("--first-id", type=int, default=0)
    parser.add_argument("--lengths", type=int)
    args = parser.parse_args()

    ktype = kt.IPV6 if args.kind.endswith("6") else kt.IPV4
    if args.kind.startswith("acl"):
        lengths = None
        if args.lengths:
            lengths = spread_lengths(args.lengths, kt.WIDTH[ktype])
        rules = acl_rules(args.seed, args.rules, args.table, args.first_id, ktype, lengths)
    else:
        rules = random_rules(args.seed, args.rules, args.table, args.first_id, ktype)
    tables = {args.table: kt.TableCfg(args.table, ktype, 0xDEAD, kt.BOUND_MAX)}
    keys = draw_keys(f"{args.seed}-keys", rules, tables, args.keys)
    os.makedirs(args.out, exist_ok=True)
    kt.write_rules(os.path.join(args.out, "rules.txt"), rules)
    kt.write_tables(os.path.join(args.out, "tables.txt"), tables)
    write_keys(os.path.join(args.out, "keys.txt"), keys)
    print(f"kac_ruleset: {len(rules)} rules, {len(keys)} keys in {args.out}")
    return 0


def spread_lengths(count, width):
    """Return count source lengths: the common ACL lengths first, then evenly spread."""
    chosen = [length for length in (32, 24, 16, 8, 28, 20, 22, 23, 26, 27, 29, 30)
              if length <= width][:count]
    for length in range(width, 0, -1):
        if len(chosen) >= count:
            break
        if length not in chosen:
            chosen.append(length)
    return sorted(chosen)


if __name__ == "__main__":
    sys.exit(main())
