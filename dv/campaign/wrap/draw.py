#!/usr/bin/env python3
"""Write the fault population of the wrapper campaigns.

One line per fault: index, class, kind number, kind name, address, bit,
partner address, partner bit, trigger, value and cycles, for a wrapper of
1,024 words of 64 data bits and a check bit, with 32 words per row. The
single faults of the six classes come first, then the row faults of class
row, which the detection targets do not count. The draw depends on the seed
alone.
"""

import argparse
import math
import random
from pathlib import Path

WORDS = 1024
WIDTH = 65
ROW_WORDS = 32
TILE_WORDS = 64
ADDR_BITS = 10
RETENTION_MIN = 425
RETENTION_MAX = 42500

CLASSES = ["stuck_at", "transition", "address_decoder", "intra_word", "inter_word", "retention"]
ROW_FAULTS = 64
KINDS = [
    "FaultStuckAt",
    "FaultTransition",
    "FaultAddrNoCell",
    "FaultAddrOtherCell",
    "FaultAddrMultiCell",
    "FaultCouplingInversion",
    "FaultCouplingIdempotent",
    "FaultCouplingState",
    "FaultRetention",
    "FaultRowStuck",
    "FaultRowUnwritable",
]
COUPLING = ["FaultCouplingInversion", "FaultCouplingIdempotent", "FaultCouplingState"]
DECODER = ["FaultAddrNoCell", "FaultAddrOtherCell", "FaultAddrMultiCell"]


def draw_fault(rng, class_name):
    addr = rng.randrange(WORDS)
    bit = rng.randrange(WIDTH)
    fault = dict(kind="", addr=addr, bit=bit, partner_addr=addr, partner_bit=bit,
                 trigger=rng.randrange(2), value=rng.randrange(2), cycles=0)
    if class_name == "stuck_at":
        fault["kind"] = "FaultStuckAt"
    elif class_name == "transition":
        fault["kind"] = "FaultTransition"
    elif class_name == "address_decoder":
        fault["kind"] = rng.choice(DECODER)
        if fault["kind"] != "FaultAddrNoCell":
            fault["partner_addr"] = addr ^ (1 << rng.randrange(ADDR_BITS))
    elif class_name == "intra_word":
        fault["kind"] = rng.choice(COUPLING)
        victims = [b for b in (bit - 1, bit + 1) if 0 <= b < WIDTH]
        fault["partner_bit"] = rng.choice(victims)
    elif class_name == "inter_word":
        # the word beside it in its 64-word tile, or the word above or below it in the folded array
        fault["kind"] = rng.choice(COUPLING)
        tile = addr // TILE_WORDS
        beside = [a for a in (addr - 1, addr + 1) if 0 <= a < WORDS and a // TILE_WORDS == tile]
        stacked = [a for a in (addr - ROW_WORDS, addr + ROW_WORDS) if 0 <= a < WORDS]
        fault["partner_addr"] = rng.choice(beside if rng.randrange(2) else stacked)
    else:
        fault["kind"] = "FaultRetention"
        span = math.log(RETENTION_MAX / RETENTION_MIN)
        fault["cycles"] = int(round(RETENTION_MIN * math.exp(rng.random() * span)))
    return fault


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=20261222)
    parser.add_argument("--count", type=int, default=2000)
    parser.add_argument("--rows", type=int, default=ROW_FAULTS)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    lines = []
    for index in range(args.count):
        class_name = CLASSES[index % len(CLASSES)]
        fault = draw_fault(rng, class_name)
        lines.append(" ".join(str(field) for field in (
            index, class_name, KINDS.index(fault["kind"]), fault["kind"], fault["addr"],
            fault["bit"], fault["partner_addr"], fault["partner_bit"], fault["trigger"],
            fault["value"], fault["cycles"])))
    # row faults after the single faults, outside the population of the detection target
    for index in range(args.count, args.count + args.rows):
        kind = "FaultRowStuck" if index % 2 == 0 else "FaultRowUnwritable"
        addr = rng.randrange(WORDS // ROW_WORDS) * ROW_WORDS
        value = rng.randrange(2) if kind == "FaultRowStuck" else 0
        lines.append(" ".join(str(field) for field in (
            index, "row", KINDS.index(kind), kind, addr, 0, addr, 0, 0, value, 0)))
    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    Path(args.out).write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
