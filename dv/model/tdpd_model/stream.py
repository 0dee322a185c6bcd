# =============================================================================
# stream.py : beat packing and stream file input and output
# =============================================================================

import numpy as np

LANES = 4
ZERO_BEAT = "0" * 32


def _words(data):
    """Four 32-bit sample words per beat, Q in the high half and I in the low half."""
    data = np.asarray(data)
    re = np.real(data).astype(np.int64) & 0xFFFF
    im = np.imag(data).astype(np.int64) & 0xFFFF
    return (im << 16) | re


def beat_hex(data):
    """32 hexadecimal digits of tdata[127:0] for every beat of an L x 4 sample array."""
    words = _words(data).tolist()
    return ["%08x%08x%08x%08x" % (w[3], w[2], w[1], w[0]) for w in words]


def stream_lines(valid, data):
    beats = beat_hex(data)
    return ["%d %s" % (int(v), b) for v, b in zip(np.asarray(valid).tolist(), beats)]


def expect_lines(valid, data, compare):
    """Expected output lines; a beat without tvalid must carry zero data."""
    beats = beat_hex(data)
    lines = []
    for v, b, c in zip(np.asarray(valid).tolist(), beats, np.asarray(compare).tolist()):
        if not c:
            lines.append("X")
        elif v:
            lines.append("1 " + b)
        else:
            lines.append("0 " + ZERO_BEAT)
    return lines


def _signed16(value):
    return ((value + 0x8000) & 0xFFFF) - 0x8000


def parse_lines(lines):
    """valid, L x 4 complex samples and a known flag from V DATA lines (X gives unknown)."""
    count = len(lines)
    valid = np.zeros(count, bool)
    known = np.zeros(count, bool)
    data = np.zeros((count, LANES), np.complex128)
    for index, line in enumerate(lines):
        fields = line.split()
        if not fields or fields[0].upper() == "X":
            continue
        known[index] = True
        valid[index] = fields[0] == "1"
        value = int(fields[1], 16)
        for lane in range(LANES):
            word = (value >> (32 * lane)) & 0xFFFFFFFF
            data[index, lane] = complex(_signed16(word & 0xFFFF), _signed16(word >> 16))
    return valid, data, known


def read_stream(path):
    with open(path) as handle:
        lines = [line.strip() for line in handle if line.strip() and not line.startswith("#")]
    return parse_lines(lines)
