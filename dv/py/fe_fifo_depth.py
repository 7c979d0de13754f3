#!/usr/bin/env python3
import argparse
import random
import sys

WINDOW = 64
WINDOW_MAX = 9  # samples in any 64 cycles at one per 7
RUN_MAX = 4
SLOT_GAP = 5  # launches at least 6 cycles apart
FILL_TAPS = 9
SPAN = 512  # longest busy period searched
PENDING = range(FILL_TAPS + 1)
GAPS = range(SLOT_GAP + 1)

# The rate word is at most 2^23 in 2^32, so an odd step (0 for the extra output of a
# fast transmitter clock, 2 for a slow one) comes at most once in 512 launches. Every
# search below allows one anywhere in its span.


def schedule(pending, gap, nonempty, step):
    """One cycle of the launch and pop timing of dln_fe."""
    launch = pending == 0 and gap == 0
    pop = nonempty and pending != 0
    if launch:
        return pop, launch, step, SLOT_GAP
    return pop, launch, pending - pop, max(gap - 1, 0)


def steps(launch, odd_used):
    choices = [(1, odd_used)]
    if launch and not odd_used:
        choices += [(0, True), (2, True)]
    return choices


def run(pattern, depth, odd_launch=None):
    """Replays one input pattern from reset. Returns the samples dropped and the entries
    that the fullest accepted push needed."""
    pending, gap = FILL_TAPS, 0
    count = dropped = needed = launches = 0
    for push in pattern:
        step = 0 if launches == odd_launch else 1
        pop, launch, pending, gap = schedule(pending, gap, count > 0, step)
        launches += launch
        accepted = push and count != depth
        dropped += push and not accepted
        if accepted:
            needed = max(needed, count + 1)
        count += accepted - pop
    return dropped, needed


def legal(pattern):
    run_length = 0
    for k, bit in enumerate(pattern):
        run_length = run_length + 1 if bit else 0
        if run_length > RUN_MAX or sum(pattern[max(0, k - WINDOW + 1):k + 1]) > WINDOW_MAX:
            return False
    return True


def fewest_pops():
    """Fewest pops after each cycle of a busy period, over every start and odd step. While
    the FIFO stays non-empty its pops follow from the scheduler alone."""
    best = [SPAN] * (SPAN + 1)
    best[0] = 0
    for pending in PENDING:
        for gap in GAPS:
            states = {(pending, gap, False): 0}
            for k in range(SPAN):
                nxt = {}
                for (p, g, odd), pops in states.items():
                    for step, odd_next in steps(p == 0 and g == 0, odd):
                        pop, _, p_next, g_next = schedule(p, g, k > 0, step)
                        key = (p_next, g_next, odd_next)
                        nxt[key] = min(nxt.get(key, SPAN), pops + pop)
                states = nxt
                best[k + 1] = min(best[k + 1], min(states.values()))
    return best


def most_arrivals(span):
    whole, rest = divmod(span, WINDOW)
    return WINDOW_MAX * whole + min(WINDOW_MAX, rest - rest // (RUN_MAX + 1))


def loose_bound():
    """A push that ends a busy period finds at most the other arrivals of the period less
    its fewest pops. Arrivals before the period are ignored, which only loosens it."""
    pops = fewest_pops()
    margins = [most_arrivals(span) - 1 - pops[span - 1] for span in range(1, SPAN + 1)]
    if max(margins[-WINDOW:]) >= 0:
        sys.exit("FAIL: busy periods may outlast the search span")
    return max(margins) + 1


def window_bound(start_max, windows=2):
    """Entries needed by a push at the end of a few 64-cycle windows, each with at most 9
    arrivals, from any scheduler state holding up to start_max entries. Windows that
    straddle two of them are not checked, which only loosens the bound."""
    states = {(c, p, g, False, 0) for c in range(start_max + 1) for p in PENDING for g in GAPS}
    needed = 0
    for k in range(WINDOW * windows):
        last = k == WINDOW * windows - 1
        if k % WINDOW == 0:
            states = {(c, p, g, odd, 0, 0) for c, p, g, odd, *_ in states}
        nxt = set()
        for count, p, g, odd, used, run_length in states:
            for push in (0, 1):
                if push and (used == WINDOW_MAX or run_length == RUN_MAX):
                    continue
                if push and last:
                    needed = max(needed, count + 1)
                for step, odd_next in steps(p == 0 and g == 0, odd):
                    pop, _, p_next, g_next = schedule(p, g, count > 0, step)
                    nxt.add((count + push - pop, p_next, g_next, odd_next, used + push,
                             run_length + 1 if push else 0))
        states = nxt
    return needed


def two_runs(space, extra=None):
    lead = ([1] + [0] * 7) * 20 + [0] * 70
    burst = [1] * 4 + [0] * (space - 4) + [1] * 4 + [0] * 60
    if extra is not None:
        burst[extra] = 1
    return lead + burst


def random_pattern(rng, length, density):
    pattern = []
    for _ in range(length):
        pattern.append(int(rng.random() < density))
        if pattern[-1] and not legal(pattern[-WINDOW - RUN_MAX:]):
            pattern[-1] = 0
    return pattern


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--depth", type=int, default=7, help="FIFO entries to check")
    parser.add_argument("--random", type=int, default=100, help="random patterns")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    loose = loose_bound()
    # A push finds at most loose - 1 entries, so no cycle ends with more than loose.
    exact = window_bound(loose)
    print(f"busy periods alone: at most {loose} entries; over two windows: at most {exact}")

    witness = 0
    for space in range(5, 13):
        for extra in (None, space + 5, space + 6):
            pattern = two_runs(space, extra)
            if legal(pattern):
                for odd in [None] + list(range(40)):
                    witness = max(witness, run(pattern, SPAN, odd)[1])
    print(f"two runs of 4, one more sample and an extra output need {witness} entries")
    for space in range(5, 13):
        print(f"two runs of 4 spaced {space} cycles drop {run(two_runs(space), 4)[0]} at depth 4")

    rng = random.Random(args.seed)
    drops = needed = 0
    for _ in range(args.random):
        pattern = random_pattern(rng, 20000, rng.choice([0.2, 0.35, 0.5]))
        dropped, high = run(pattern, args.depth, rng.randrange(3000))
        drops += dropped
        needed = max(needed, high)
    print(f"{args.random} random legal patterns need {needed} entries and drop {drops} at depth {args.depth}")

    if witness != exact:
        print(f"FAIL: the bound {exact} is not reached")
        return 1
    if exact > args.depth or drops:
        print(f"FAIL: depth {args.depth} is below {exact}")
        return 1
    print(f"PASS: {exact} entries needed, depth {args.depth}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
