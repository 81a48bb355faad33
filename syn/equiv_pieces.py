#!/usr/bin/env python3
# Result of a unit proved piece by piece

import argparse
import sys
from pathlib import Path


def main():
    parser = argparse.ArgumentParser(description="Give a unit laid out in parts one result from its pieces' proofs")
    parser.add_argument("unit")
    parser.add_argument("equiv_dir", type=Path)
    parser.add_argument("pieces", nargs="+")
    args = parser.parse_args()

    # Read each piece's result, where its proof left one
    rows = []
    for piece in args.pieces:
        path = args.equiv_dir / f"{args.unit}.{piece}" / "result.tsv"
        status, seconds, verdict = "-", "-", "FAILED, no result"
        if path.is_file():
            _, status, seconds, verdict = path.read_text().rstrip("\n").split("\t")
        rows.append((piece, status, seconds, verdict))

    # The unit is proved only if every piece is
    failed = [piece for piece, status, _, verdict in rows if status != "0" or not verdict.startswith("proved equal")]
    total = sum(int(seconds) for _, _, seconds, _ in rows if seconds.isdigit())
    if failed:
        first = next(status for piece, status, _, _ in rows if piece in failed)
        status = first if first.isdigit() else "1"
        verdict = f"FAILED, {len(failed)} of {len(rows)} pieces not proved ({' '.join(failed)})"
    else:
        status = "0"
        verdict = f"proved equal in {len(rows)} pieces"

    # Write the unit's row and its pieces
    work = args.equiv_dir / args.unit
    work.mkdir(parents=True, exist_ok=True)
    (work / "result.tsv").write_text(f"{args.unit}\t{status}\t{total}\t{verdict}\n")
    (work / "pieces.tsv").write_text("".join("\t".join(row) + "\n" for row in rows))
    for row in rows:
        print(f"equiv {args.unit}.{row[0]}: {row[3]} (exit {row[1]}) in {row[2]} s")
    print(f"equiv {args.unit}: {verdict} in {total} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
