#!/usr/bin/env python3
# =============================================================================
# gen_test.py : writes the stimulus and expectations of one top-level test
# =============================================================================

import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from sgb_model import tests  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test")
    parser.add_argument("--out")
    parser.add_argument("--lanes", type=int, default=16)
    parser.add_argument("--instruments", type=int, default=1024)
    parser.add_argument("--list", action="store_true", help="print the test names")
    args = parser.parse_args()
    if args.list:
        print("\n".join(tests.TESTS))
        return 0
    if not args.test or not args.out:
        parser.error("--test and --out are required")
    scenario = tests.build(args.test, args.lanes, args.instruments)
    scenario.write_files(args.out)
    engine = scenario.engine
    print(f"{args.test}: {len(scenario.frames)} frames, {len(scenario.host)} host lines, "
          f"{sum(len(p) for p in scenario.phases) + len(engine.records)} records")
    return 0


if __name__ == "__main__":
    sys.exit(main())
