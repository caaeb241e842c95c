#!/usr/bin/env python3
"""Joins the assembled encodings with the expected fields into the testbench's vector file.

Each expect line starts with the instruction's size; the encodings are read from the binary in
that order. The 16-bit/32-bit length rule of the ISA (bits [1:0]) is checked on every encoding,
so a size that the assembler did not honour stops the test here.

Usage: merge_vectors.py CASES_BIN EXPECT_TXT OUT_VECTORS
"""
import sys


def main():
    data = open(sys.argv[1], "rb").read()
    out = []
    pos = 0
    for line in open(sys.argv[2]):
        size, rest = line.split(" ", 1)
        size = int(size)
        word = int.from_bytes(data[pos:pos + size], "little")
        if size == 2 and (word & 3) == 3 or size == 4 and (word & 3) != 3:
            sys.exit("merge_vectors: encoding 0x%x at 0x%x has the wrong length" % (word, pos))
        pos += size
        out.append("%08x %d %s" % (word, 1 if size == 2 else 0, rest))
    if pos != len(data):
        sys.exit("merge_vectors: %d bytes of encodings, %d expected" % (len(data), pos))
    with open(sys.argv[3], "w") as f:
        f.writelines(out)
    print("%d vectors" % len(out))


if __name__ == "__main__":
    main()
