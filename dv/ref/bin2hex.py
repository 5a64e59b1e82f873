#!/usr/bin/env python3
"""Write a flat binary as 64-bit little-endian words, one hex word a line."""

import sys


def main():
    source, target = sys.argv[1], sys.argv[2]
    with open(source, "rb") as handle:
        image = handle.read()
    image += bytes(-len(image) % 8)
    with open(target, "w") as handle:
        for offset in range(0, len(image), 8):
            handle.write("%016x\n" % int.from_bytes(image[offset:offset + 8], "little"))


if __name__ == "__main__":
    main()
