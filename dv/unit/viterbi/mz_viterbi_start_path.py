#!/usr/bin/env python3
"""Start path of the vit_start test."""

import argparse
import sys

STATES = 16
SUBSETS = 4
BITS = 3
START_METRIC = 16256
FAR = 1 << 30


def branch_metric(y, bits, subset):
    h = 1 << (14 - bits)
    point = (2 * subset + 1 - (1 << (bits + 1))) * h
    q = (y - point + 4 * h) // (8 * h)
    r = y - point - 8 * h * q
    rho = r >> (9 - bits)
    return rho * (rho + 1) // 2


def branches():
    """Predecessor and subset of both branches into each state."""
    table = []
    for state in range(STATES):
        s0, s1, s2, s3 = [(state >> i) & 1 for i in range(4)]
        into = []
        for p2 in (0, 1):
            pred = s3 | (s0 ^ s3) << 1 | p2 << 2 | s2 << 3
            into.append((pred, 2 * (s1 ^ p2) + s3))
        table.append(into)
    return table


def acs(metrics, table, bm):
    return tuple(min(metrics[p] + bm[j] for p, j in table[s]) for s in range(STATES))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--width", type=int, default=1000, help="paths kept per symbol")
    parser.add_argument("--symbols", type=int, default=24)
    args = parser.parse_args()

    # Branch metrics of a slicer input on each subset point
    table = branches()
    forward = {}
    for state, into in enumerate(table):
        for pred, subset in into:
            forward[(pred, subset >> 1)] = (state, subset)
    h = 1 << (14 - BITS)
    on_point = [[branch_metric((2 * t + 1 - (1 << (BITS + 1))) * h, BITS, j)
                 for j in range(SUBSETS)] for t in range(SUBSETS)]

    # Beam over far-end paths from every state but 0, each sent on its subset
    # points, keeping those that every path from state 0 misses by most
    beam = [(s, (0,) + (FAR,) * (STATES - 1), (s,), ()) for s in range(1, STATES)]
    best = []
    for n in range(args.symbols):
        found = {}
        for state, metrics, path, subsets in beam:
            for u in (0, 1):
                nxt, subset = forward[(state, u)]
                after = acs(metrics, table, on_point[subset])
                low = min(after)
                key = (nxt, tuple(min(m - low, 4 * START_METRIC) for m in after))
                if key not in found or min(found[key][1]) < low:
                    found[key] = (nxt, after, path + (u,), subsets + (subset,))
        beam = sorted(found.values(), key=lambda e: -min(e[1]))[:args.width]
        best.append(min(beam[0][1]))
        print(f"symbol {n}: paths from state 0 miss by {best[-1]}", file=sys.stderr)

    # Shortest prefix that reaches the largest miss
    state, metrics, path, subsets = beam[0]
    first = best.index(best[-1])
    print(f"start state {path[0]}, inputs {' '.join(str(u) for u in path[1:])}")
    print(f"subsets of symbols 0 to {first}: {', '.join(str(j) for j in subsets[:first + 1])}")
    print(f"best metric from symbol {first} on: {best[-1]}, start metric {START_METRIC}")
    if best[-1] >= START_METRIC:
        print("a path from another state wins on these symbols")


if __name__ == "__main__":
    main()
