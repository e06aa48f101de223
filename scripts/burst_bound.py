#!/usr/bin/env python3
"""Most read bursts that can end in any w DFI cycles, by exhaustive search over RD placements."""
import argparse
import functools

LANES = 8  # beat positions in one DFI cycle
PHASES = 4  # device clocks in one DFI cycle


def most_in_window(cycles, gap_of):
    """Bursts ending in lanes 0 to LANES * cycles - 1, over every read latency phase.

    A RD whose beat 0 sits at device clock u (command time plus RDLAT) covers lanes 2u to
    2u + n - 1. Commands sit in distinct DFI cycles, and gap_of(n) is the least distance in
    device clocks from a burst of n beats to the next RD.
    """
    window = LANES * cycles
    last_start = window // 2
    top = 0
    for latency_phase in range(PHASES):

        def cycle_of(start):
            return (start - latency_phase) // PHASES

        @functools.lru_cache(maxsize=None)
        def after(start, beats):
            best = 0
            for start_next in range(start + gap_of(beats), last_start + 1):
                if cycle_of(start_next) <= cycle_of(start):
                    continue
                for beats_next in range(1, 9):
                    end = 2 * start_next + beats_next - 1
                    best = max(best, (0 <= end < window) + after(start_next, beats_next))
            return best

        for start in range(-PHASES, last_start + 1):
            for beats in range(1, 9):
                end = 2 * start + beats - 1
                top = max(top, (0 <= end < window) + after(start, beats))
    return top


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cycles", type=int, default=6, help="largest window, in DFI cycles")
    parser.add_argument("--trtrs", type=int, default=0)
    parser.add_argument("--tccd", type=int, default=1, help="tCCD_S, the shorter of the two")
    args = parser.parse_args()

    def gap_of(beats):
        clocks = (beats + 1) // 2
        same_rank = max(args.tccd, clocks)
        other_rank = clocks + args.trtrs
        return max(1, min(same_rank, other_rank))

    failed = False
    for cycles in range(1, args.cycles + 1):
        count = most_in_window(cycles, gap_of)
        print(f"{cycles} DFI cycles: at most {count} bursts end")
        failed |= count > cycles + 2
    print("FAIL" if failed else "PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    raise SystemExit(main())
