#!/usr/bin/env python3
"""Cover-point hits of one run, appended to its log; fails on a +require_cover=NAME,NAME not hit.

Usage: mln_tb_cover.py COVERAGE_FILE LOG_FILE [PLUSARG ...]
"""

import sys

USER_PAGE = "v_user"


def fields(key):
    # Keys hold pairs as \x01name\x02value
    result = {}
    for part in key.split("\x01")[1:]:
        name, _, value = part.partition("\x02")
        result[name] = value
    return result


def read_hits(path):
    hits = {}
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, _, count = line[3:].rstrip("\n").rpartition("' ")
            point = fields(key)
            if not point.get("page", "").startswith(USER_PAGE):
                continue
            name = point.get("o", "")
            hits[name] = hits.get(name, 0) + int(count)
    return hits


def main():
    if len(sys.argv) < 3:
        print("usage: mln_tb_cover.py COVERAGE_FILE LOG_FILE [PLUSARG ...]")
        return 2
    data, log = sys.argv[1], sys.argv[2]
    required = []
    for argument in sys.argv[3:]:
        if argument.startswith("+require_cover="):
            required += [name for name in argument.split("=", 1)[1].split(",") if name]

    try:
        hits = read_hits(data)
    except (OSError, ValueError) as error:
        reason = f"cover points not read: {error}"
        with open(log, "a", encoding="utf-8") as handle:
            handle.write(f"mln_tb: {reason}\n")
        print(reason)
        return 1

    missing = []
    with open(log, "a", encoding="utf-8") as handle:
        for name in sorted(hits):
            handle.write(f"mln_tb: cover {name} {hits[name]}\n")
        for name in required:
            if name not in hits:
                missing.append(f"required cover point {name} is not in the design")
            elif hits[name] == 0:
                missing.append(f"required cover point {name} not reached")
        for reason in missing:
            handle.write(f"mln_tb: {reason}\n")
    if missing:
        print(missing[0])
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
