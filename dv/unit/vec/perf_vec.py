import re
import sys

TARGET = 0.8

# Operations of the perf case, in issue order, after the ReLU that starts the clock:
# (name, 32-lane vector passes, index of the last operation of the measurement)
MEASURES = [
    ("softmax and expectation, D = 128", 4 * 128 * 64 // 32, 2),
    ("softmax and expectation, D = 256", 4 * 256 * 64 // 32, 4),
    ("LayerNorm, 256 channels", 3 * 256 * 64 // 32, 5),
]


def main():
    cycles = [int(m.group(1)) for m in re.finditer(r"^retire \d+ at cycle (\d+)", open(sys.argv[1]).read(), re.M)]
    if len(cycles) != 6:
        print("perf-vec: expected 6 retirements, found %d" % len(cycles))
        return 1
    failed = 0
    start = 0
    for name, vectors, last in MEASURES:
        span = cycles[last] - cycles[start]
        rate = vectors / span
        ok = rate >= TARGET
        failed += not ok
        print("%-34s %5d vectors in %6d cycles: %.3f per cycle (target %.1f) %s"
              % (name, vectors, span, rate, TARGET, "met" if ok else "MISSED"))
        start = last
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
