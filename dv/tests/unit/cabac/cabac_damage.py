#!/usr/bin/env python3
# ============================================================================
# cabac_damage.py : damaged copies of a stream for the error tests
# ============================================================================
"""cabac_damage.py in.264 out.264 cut|flip seed

Cuts the payload of some slice NAL units short, or flips bits inside their
slice data, and writes the result as a new Annex B stream."""

import random
import sys


def split_nal_units(data):
    units, i, start = [], 0, None
    while i + 3 <= len(data):
        if data[i] == 0 and data[i + 1] == 0 and data[i + 2] == 1:
            if start is not None:
                end = i
                while end > start and data[end - 1] == 0:
                    end -= 1
                units.append(bytearray(data[start:end]))
            start = i + 3
            i += 3
        else:
            i += 1
    if start is not None:
        units.append(bytearray(data[start:]))
    return units


def has_start_code(payload):
    for i in range(len(payload) - 2):
        if payload[i] == 0 and payload[i + 1] == 0 and payload[i + 2] <= 3:
            return True
    return False


def main():
    src, dst, mode, seed = sys.argv[1], sys.argv[2], sys.argv[3], int(sys.argv[4])
    rng = random.Random(seed)
    units = split_nal_units(open(src, "rb").read())
    out = bytearray()
    for nal in units:
        kind = nal[0] & 0x1F
        # Slice headers stay intact: damage starts 24 bytes in
        if kind in (1, 5) and len(nal) > 64 and rng.random() < 0.4:
            if mode == "cut":
                nal = nal[:rng.randrange(24, len(nal) - 1)]
            else:
                for _ in range(rng.randrange(1, 4)):
                    pos = rng.randrange(24, len(nal))
                    old = nal[pos]
                    nal[pos] ^= 1 << rng.randrange(8)
                    if has_start_code(nal[max(0, pos - 3):pos + 3]):
                        nal[pos] = old
        out += b"\x00\x00\x00\x01" + nal
    open(dst, "wb").write(out)


if __name__ == "__main__":
    main()
