import argparse
import os
import sys

from .model import run_file
from .stimulus import ModelError


def main(argv=None):
    parser = argparse.ArgumentParser(prog="mtmodel", description="Mountaintop-CONC reference model")
    parser.add_argument("stimulus", help="stimulus file")
    parser.add_argument("expected", help="expected file to write")
    args = parser.parse_args(argv)

    # Remove any older expected file first, so a refused stimulus never leaves one behind.
    if os.path.exists(args.expected):
        os.remove(args.expected)
    try:
        lines = run_file(args.stimulus)
    except ModelError as error:
        print(f"mtmodel: {args.stimulus}: {error}", file=sys.stderr)
        return 1
    except OSError as error:
        print(f"mtmodel: {error}", file=sys.stderr)
        return 1

    partial = args.expected + ".part"
    with open(partial, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    os.replace(partial, args.expected)
    return 0


if __name__ == "__main__":
    sys.exit(main())
