#!/usr/bin/env python3
"""Check the model's transform-skip syntax against a second implementation.

The block syntax, the transform-skip groups, the context modelling and the
arithmetic encoder below are written again from the coding specification. The
script reads the tiles that ts_check prints, codes each one and reports every
tile whose substream differs from the model's.
"""

import sys

ROW_START, QP_DELTA, CBF = 308, 309, 306
TS_SIG, TS_GT3, TS_CGF, TS_FLAG = 60, 66, 224, 310
TS_SIGN, TS_GT1, TS_PAR, TS_GT5, TS_GT7, TS_GT9 = 384, 390, 396, 398, 400, 402
GTX = (TS_GT3, TS_GT5, TS_GT7, TS_GT9)


def diagonal(w, h):
    return [(x, d - x) for d in range(w + h - 1) for x in range(w) if 0 <= d - x < h]


class Coder:
    def __init__(self, table):
        self.p0 = [word & 0x7FFF for word in table]
        self.p1 = list(self.p0)
        self.s0 = [(word >> 16) & 15 for word in table]
        self.s1 = [(word >> 20) & 15 for word in table]
        self.low = 0
        self.range = 510
        self.bits_left = 23
        self.buffered = 0
        self.buffered_byte = 0xFF
        self.out = bytearray()
        self.bits = []

    def emit(self, byte):
        for i in range(7, -1, -1):
            self.bits.append((byte >> i) & 1)

    def put_out(self):
        if self.bits_left >= 12:
            return
        lead = self.low >> (24 - self.bits_left)
        self.bits_left += 8
        self.low &= 0xFFFFFFFF >> self.bits_left
        if lead == 0xFF:
            self.buffered += 1
        elif self.buffered > 0:
            carry = lead >> 8
            self.emit((self.buffered_byte + carry) & 0xFF)
            for _ in range(self.buffered - 1):
                self.emit((0xFF + carry) & 0xFF)
            self.buffered = 1
            self.buffered_byte = lead & 0xFF
        else:
            self.buffered = 1
            self.buffered_byte = lead

    def ctx(self, index, b):
        p = (self.p0[index] + self.p1[index]) >> 1
        mps = p >> 14
        q = 32767 - p if mps else p
        rlps = (((self.range >> 5) * (q >> 9)) >> 1) + 4
        self.range -= rlps
        if b != mps:
            n = 0
            while (rlps << n) < 256:
                n += 1
            self.low = (self.low + self.range) << n
            self.range = rlps << n
            self.bits_left -= n
        elif self.range < 256:
            self.low <<= 1
            self.range <<= 1
            self.bits_left -= 1
        self.put_out()
        s0, s1 = self.s0[index], self.s1[index]
        self.p0[index] = self.p0[index] - (self.p0[index] >> s0) + ((32767 >> s0) if b else 0)
        self.p1[index] = self.p1[index] - (self.p1[index] >> s1) + ((32767 >> s1) if b else 0)

    def bypass(self, b):
        self.low <<= 1
        if b:
            self.low += self.range
        self.bits_left -= 1
        self.put_out()

    def bypass_bits(self, value, n):
        for i in range(n - 1, -1, -1):
            self.bypass((value >> i) & 1)

    def term(self, b):
        self.range -= 2
        if b:
            self.low += self.range
            self.low <<= 7
            self.range = 256
            self.bits_left -= 7
        elif self.range < 256:
            self.low <<= 1
            self.range <<= 1
            self.bits_left -= 1
        self.put_out()

    def flush(self):
        if self.low >> (32 - self.bits_left):
            self.emit((self.buffered_byte + 1) & 0xFF)
            for _ in range(self.buffered - 1):
                self.emit(0)
            self.low -= 1 << (32 - self.bits_left)
        else:
            if self.buffered > 0:
                self.emit(self.buffered_byte)
            for _ in range(self.buffered - 1):
                self.emit(0xFF)
        n = 24 - self.bits_left
        value = self.low >> 8
        for i in range(n - 1, -1, -1):
            self.bits.append((value >> i) & 1)
        self.bits.append(1)
        while len(self.bits) % 8:
            self.bits.append(0)
        return bytes(int("".join(map(str, self.bits[i:i + 8])), 2) for i in range(0, len(self.bits), 8))

    def eg(self, value, k):
        while value >= (1 << k):
            self.bypass(1)
            value -= 1 << k
            k += 1
        self.bypass(0)
        self.bypass_bits(value, k)

    def rice(self, value, m):
        if (value >> m) < 6:
            for _ in range(value >> m):
                self.bypass(1)
            self.bypass(0)
            self.bypass_bits(value & ((1 << m) - 1), m)
        else:
            for _ in range(6):
                self.bypass(1)
            self.eg(value - (6 << m), m + 1)


def sign_of(v):
    return (v > 0) - (v < 0)


def code_ts(coder, lw, lh, comp, level, m):
    w, h = 1 << lw, 1 << lh
    c = 1 if comp else 0
    groups = diagonal(w // 4, h // 4)
    inner = diagonal(4, 4)
    rem = (7 * w * h) >> 2
    known = {}
    flag_of = {}
    bypass_mode = False

    def at(x, y):
        return known.get((x, y), 0) if x >= 0 and y >= 0 else 0

    for g, (gx, gy) in enumerate(groups):
        pos = [(4 * gx + dx, 4 * gy + dy) for dx, dy in inner]
        flag = int(any(level[y * w + x] for x, y in pos))
        if g < len(groups) - 1 or any(flag_of.values()):
            coder.ctx(TS_CGF + 3 * c + flag_of.get((gx - 1, gy), 0) + flag_of.get((gx, gy - 1), 0), flag)
        flag_of[(gx, gy)] = flag
        if not flag:
            continue
        pass1 = []
        late = []
        for x, y in pos:
            q = level[y * w + x]
            a = abs(q)
            if bypass_mode or rem < 4:
                bypass_mode = True
                late.append((x, y))
                continue
            u = (at(x - 1, y) != 0) + (at(x, y - 1) != 0)
            coder.ctx(TS_SIG + 3 * c + u, int(a > 0))
            rem -= 1
            if a:
                left, above = sign_of(at(x - 1, y)), sign_of(at(x, y - 1))
                v = 0 if left == -above else (1 if left >= 0 and above >= 0 else 2)
                coder.ctx(TS_SIGN + 3 * c + v, int(q < 0))
                coder.ctx(TS_GT1 + 3 * c + u, int(a > 1))
                rem -= 2
                if a > 1:
                    coder.ctx(TS_PAR + c, (a - 2) & 1)
                    rem -= 1
            known[(x, y)] = q
            pass1.append((x, y))
        flags = {}
        stopped = False
        for x, y in pass1:
            a = abs(level[y * w + x])
            if a < 2:
                continue
            if stopped or rem < 4:
                stopped = True
                flags[(x, y)] = (0, False)
                continue
            j = 0
            b = 1
            while b and j < 4:
                b = int(a > 3 + 2 * j)
                coder.ctx(GTX[j] + c, b)
                rem -= 1
                j += 1
            flags[(x, y)] = (j, not b)
        for x, y in pass1:
            a = abs(level[y * w + x])
            if a < 2 or flags[(x, y)][1]:
                continue
            coder.rice((a - 2 - 2 * flags[(x, y)][0]) >> 1, m)
        for x, y in late:
            q = level[y * w + x]
            coder.rice(abs(q), m)
            if q:
                coder.bypass(int(q < 0))
            known[(x, y)] = q


def lossless_rice(k, qp):
    # Every 6 QP above 4 halves the levels and takes one from k
    return max(1, k - (max(qp, 4) - 4) // 6)


def code_tile(table, start_qp, blocks, k=None):
    coder = Coder(table)
    prev_qp = start_qp
    for lw, lh, comp, row, qp, level in blocks:
        coder.term(0)
        coder.ctx(ROW_START, row)
        coder.bypass_bits(lw - 2, 3)
        coder.bypass_bits(lh - 2, 3)
        coder.bypass_bits(comp, 2)
        delta = qp - prev_qp
        coder.ctx(QP_DELTA, int(delta != 0))
        if delta:
            coder.bypass(int(delta < 0))
            coder.eg(abs(delta) - 1, 0)
        prev_qp = qp
        cbf = int(any(level))
        coder.ctx(CBF + (comp != 0), cbf)
        if cbf and k is None:
            coder.ctx(TS_FLAG + (comp != 0), 1)
            code_ts(coder, lw, lh, comp, level, 1)
        elif cbf:
            code_ts(coder, lw, lh, comp, level, lossless_rice(k, qp))
    coder.term(1)
    return coder.flush()


def main():
    lines = sys.stdin.read().split("\n")
    table = [int(v) for v in lines[0].split()]
    row = 1
    tiles = 0
    differ = 0
    ts_blocks = 0
    while row < len(lines) and lines[row].strip():
        fields = [int(v) for v in lines[row].split()]
        start_qp, count = fields[1], fields[2]
        rice = fields[3] if len(fields) > 3 else None
        blocks = []
        for k in range(count):
            values = [int(v) for v in lines[row + 1 + k].split()]
            blocks.append((values[0], values[1], values[2], values[3], values[4], values[5:]))
            ts_blocks += int(any(values[5:]))
        expected = bytes.fromhex(lines[row + 1 + count].strip())
        got = code_tile(table, start_qp, blocks, rice)
        if got != expected:
            differ += 1
            if differ <= 5:
                first = next((i for i in range(min(len(got), len(expected))) if got[i] != expected[i]),
                             min(len(got), len(expected)))
                print(f"tile {tiles}: model {len(expected)} bytes, check {len(got)} bytes, first difference at byte {first}")
        tiles += 1
        row += count + 2
    print(f"ts_check: {tiles} tiles, {ts_blocks} transform-skip blocks, {differ} differ")
    return 1 if differ or not tiles else 0


if __name__ == "__main__":
    sys.exit(main())
