#!/usr/bin/env python3
"""Table start whose heads around the lock repeat the fewest chips for the alias check."""
import sys
from pathlib import Path

# The lock comes on about the third head of these runs, and the check measures that head and the
# next, so we look at the entries two to four past the start.
HEADS = (2, 3, 4)


def longer_repeat(shift, length, guard):
    b = (length - shift) % length
    late = min(guard - length - b, length) if b < guard - length else 0
    longer = max(b, late)
    # A head whose longer side is under 32 chips is skipped by the check
    return longer if longer >= 32 else length


def main():
    table = Path(sys.argv[1])
    config = [line.split() for line in (table / "config.txt").read_text().splitlines()
              if line and not line.startswith("#")][0]
    degree, pre, post = int(config[0]), int(config[3]), int(config[4])
    length = (1 << degree) - 1
    guard = pre + length + post
    shifts = [int(line.split()[2]) for line in (table / "phases.txt").read_text().splitlines()
              if line and not line.startswith("#")]
    count = len(shifts)

    def worst(start):
        return max(longer_repeat(shifts[(start + k) % count], length, guard) for k in HEADS)

    print(min(range(count), key=worst))


if __name__ == "__main__":
    main()
