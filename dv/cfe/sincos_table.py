#!/usr/bin/env python3
"""Print the quarter sine table of the nsy_cfe and nsy_cpe derotators.

S[i] = floor(2047 * sin(pi * i / 512) + 0.5) for i = 0 to 255, as the body of
the SINE_TABLE localparam in rtl/nsy_sincos.sv. S[256] = 2047 is supplied by
the lookup logic, so the table stays at 256 entries.
"""
import math

values = [math.floor(2047 * math.sin(math.pi * i / 512) + 0.5) for i in range(256)]
lines = []
for start in range(0, 256, 8):
    chunk = values[start:start + 8]
    lines.append("    " + ", ".join("11'd%d" % v for v in chunk))
print(",\n".join(lines))
