"""Command-line entry: write one named case into a folder."""

import argparse
import sys

from . import cases


def main(argv=None):
    keys = "\n".join(f"  {name}: " + ", ".join(f"{k}={v}" for k, v in cases.EXTRA[name].items())
                     for name in sorted(cases.EXTRA))
    common = ", ".join(f"{k}={v}" for k, v in cases.COMMON.items())
    parser = argparse.ArgumentParser(
        prog="dvr_model", formatter_class=argparse.RawDescriptionHelpFormatter,
        description="Write wave.txt, expect.txt and config.txt for a case.",
        epilog=f"keys of every case:\n  {common}\nkeys of one case:\n{keys}")
    parser.add_argument("--case", required=True, choices=sorted(cases.CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--set", action="append", default=[], metavar="KEY=VALUE",
                        help="case option; may be repeated or comma-separated")
    parser.add_argument("--tx-only", action="store_true",
                        help="predict records from the transmitter instead of running the receiver")
    args = parser.parse_args(argv)
    settings = [item for group in args.set for item in group.split(",") if item]
    try:
        case, expected = cases.write_case(args.case, args.seed, args.out, settings,
                                          use_receiver=False if args.tx_only else None)
    except (KeyError, ValueError) as error:
        parser.error(str(error))
    source = expected[0].source if expected else ("receiver" if cases.receiver_available()
                                                  else "transmitter")
    print(f"{args.case}: {case.samples.shape[1]} samples, {len(case.sent)} sent, "
          f"{len(expected)} expected records from the {source}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
