#!/usr/bin/env python3
"""Check the model's integer trellis against a second implementation.

The trellis below is written again from the coding specification for blocks of
any shape with flat weights. It reads the blocks that trellis_check prints and
reports every block whose levels differ.
"""

import sys

QS = [[26214, 23302, 20560, 18396, 16384, 14564], [18396, 16384, 14564, 13107, 11651, 10280]]
AA = [[40, 45, 51, 57, 64, 72], [57, 64, 72, 80, 90, 102]]
COST0 = [5, 5, 6, 6, 7, 7, 8, 8, 9, 9, 10, 10, 11, 12, 12, 13, 13, 14, 14, 15, 16, 16, 17, 18, 18,
         19, 20, 21, 21, 22, 23, 24, 24, 25, 26, 27, 28, 29, 30, 31, 32, 33, 34, 35, 36, 37, 38,
         40, 41, 42, 44, 45, 47, 48, 50, 52, 54, 56, 58, 60, 62, 65, 67, 70]
COST1 = COST0[::-1]
TRANS = [[0, 2], [2, 0], [1, 3], [3, 1]]
GROUP_IDX = [0, 1, 2, 3, 4, 4, 5, 5, 6, 6, 6, 6, 7, 7, 7, 7, 8, 8, 8, 8, 8, 8, 8, 8, 9, 9, 9, 9,
             9, 9, 9, 9]
TEMPLATE = ((1, 0), (2, 0), (0, 1), (0, 2), (1, 1))
SIG, GT1, PAR, GT3, LAST_X, LAST_Y, CGF, CBF = 0, 128, 160, 192, 256, 279, 302, 306


def diagonal(w, h):
    return [(x, d - x) for d in range(w + h - 1) for x in range(w) if 0 <= d - x < h]


def rice_length(value, m):
    if (value >> m) < 6:
        return (value >> m) + 1 + m
    value -= 6 << m
    k = m + 1
    bits = 6
    while value >= (1 << k):
        bits += 1
        value -= 1 << k
        k += 1
    return bits + 1 + k


def rice(v):
    return 0 if v < 7 else 1 if v < 14 else 2 if v < 28 else 3


def partial(a):
    return a if a <= 3 else 4 + (a & 1)


def trellis(lw, lh, chroma, depth, qp, coefs, pq):
    ws, hs = min(lw, 5), min(lh, 5)
    ws, hs = 1 << ws, 1 << hs
    groups = diagonal(ws // 4, hs // 4)
    inner = diagonal(4, 4)
    pos = [(4 * gx + x, 4 * gy + y) for (gx, gy) in groups for (x, y) in inner]
    scan_of = {p: s for s, p in enumerate(pos)}
    c = [coefs[x + ws * y] for (x, y) in pos]
    n_pos = len(pos)

    def bit(ctx, b):
        return (COST1 if b else COST0)[pq[ctx]]

    beta = (lw + lh + 1) // 2
    gamma = 2 * beta - lw - lh
    recip = (131072 + 16) // 32

    # Group flags at the block QP
    p, m = qp // 6, qp % 6
    shift = 41 + p - depth - beta
    threshold = (1 << shift) - (171 << (shift - 9))
    flag = [any(abs(c[16 * g + n]) * recip * QS[gamma][m] >= threshold for n in range(16))
            for g in range(len(groups))]
    if not any(flag):
        return [0] * (ws * hs)
    start = max(g for g in range(len(groups)) if flag[g])

    def flag_at(gx, gy):
        if (gx, gy) not in groups:
            return 0
        return flag[groups.index((gx, gy))]

    cgf_ctx = [CGF + 2 * chroma + (flag_at(gx + 1, gy) | flag_at(gx, gy + 1)) for (gx, gy) in groups]

    # Trellis parameters at QP + 1
    qp1 = qp + 1
    p1, m1 = qp1 // 6, qp1 % 6
    shift1 = 41 + p1 - depth - beta
    b = depth + beta - 4
    e = 2 * p1 + 12 - 2 * b
    a2 = AA[gamma][m1] ** 2
    lam = a2 << e if e >= 0 else (a2 + (1 << (-e - 1))) >> (-e)

    def cost(r):
        return (lam * r) >> 10

    def qa(s, k):
        z = (2 * abs(c[s]) * QS[gamma][m1] * recip) >> shift1
        limit = 32767 if c[s] >= 0 else 32768
        return min((z + k) >> 1, limit - 1)

    def cand(s, k, r):
        a = qa(s, k)
        return a if (a & 1) == r else a + 1

    def dist(s, state, a):
        if a == 0:
            return c[s] ** 2
        qstar = 2 * a - (state >> 1)
        if c[s] < 0:
            qstar = -qstar
        t = (16 * (AA[gamma][m1] << p1) * qstar + ((1 << b) >> 1)) >> b
        t = max(-32768, min(32767, t))
        return (c[s] - t) ** 2

    def step_of(s):
        return (15 - (s & 15)) >> 1

    def sums(lag, s):
        x, y = pos[s]
        total_p = total_z = total_a = 0
        for dx, dy in TEMPLATE:
            t = scan_of.get((x + dx, y + dy))
            if t is None or t >> 4 != s >> 4 or step_of(t) > step_of(s) - 2:
                continue
            a = abs(lag["lev"][t]) if lag else 0
            total_p += partial(a)
            total_z += a > 0
            total_a += min(a, 15)
        return total_p, total_z, total_a

    def rate(s, state, a, last, pass3, sum_p, sum_z, sum_a):
        x, y = pos[s]
        d = x + y
        if pass3:
            mr = rice(sum_a)
            pos0 = (1 if state < 2 else 2) << mr
            value = pos0 if a == 0 else a - 1 if a <= pos0 else a
            return 32 * (rice_length(value, mr) + (a > 0))
        r = 0
        if not last:
            fs = min(3, (1 + sum_p) >> 1)
            t = max(0, state - 1)
            if chroma:
                ctx = SIG + 36 + 8 * t + fs + (4 if d < 2 else 0)
            else:
                ctx = SIG + 12 * t + fs + (8 if d < 2 else 4 if d < 5 else 0)
            r += bit(ctx, a != 0)
        if a == 0:
            return r
        fg = min(4, sum_p - sum_z)
        if last:
            o = 0
        elif chroma:
            o = fg + (6 if d == 0 else 1)
        else:
            o = fg + (16 if d == 0 else 11 if d < 3 else 6 if d < 10 else 1)
        o += 21 if chroma else 0
        r += bit(GT1 + o, a > 1) + 32
        if a > 1:
            r += bit(PAR + o, (a - 2) & 1) + bit(GT3 + o, a > 3)
        if a > 3:
            r += 32 * rice_length((a - 4) >> 1, rice(sum_a - 20))
        return r

    def last_rate(s):
        x, y = pos[s]
        r = 0
        for value, dim, l, base in ((x, ws, lw, LAST_X), (y, hs, lh, LAST_Y)):
            if chroma:
                offset, sh = 20, min(2, l - 2)
            else:
                offset, sh = [0, 3, 6, 10, 15][l - 2], [0, 1, 1, 1, 1][l - 2]
            c_max = GROUP_IDX[dim - 1]
            prefix = GROUP_IDX[value]
            for i in range(prefix):
                r += bit(base + offset + (i >> sh), 1)
            if prefix < c_max:
                r += bit(base + offset + (prefix >> sh), 0)
            if prefix > 3:
                r += 32 * ((prefix >> 1) - 1)
        return r + bit(CBF + chroma, 1)

    def bins(rem, a, last):
        if rem < 4:
            return 0
        return (0 if last else 1) + (a >= 1) + 2 * (a >= 2)

    def choose(s, state, r, sp, pass3):
        if r == 1:
            a = cand(s, state >> 1, 1)
            return a, dist(s, state, a) + cost(rate(s, state, a, False, pass3, *sp))
        a = cand(s, state >> 1, 0)
        zero = dist(s, state, 0) + cost(rate(s, state, 0, False, pass3, *sp))
        if a == 0:
            return 0, zero
        coded = dist(s, state, a) + cost(rate(s, state, a, False, pass3, *sp))
        return (a, coded) if coded < zero else (0, zero)

    def put(path, s, a, last):
        path["rem"] -= bins(path["rem"], a, last)
        path["lev"][s] = a if c[s] >= 0 else -a

    rem0 = (7 * n_pos) >> 2
    zero_path = {"lev": [0] * n_pos, "rem": rem0}
    live = {}
    history = []
    group_start = {}
    uncoded = 0
    for t in range(8 * (start + 1)):
        g = start - t // 8
        sa = 16 * g + 15 - 2 * (t % 8)
        sb = sa - 1
        if t % 8 == 0:
            group_start = dict(live)
        best = {}

        def offer(end, value, path):
            if end not in best or value < best[end][0]:
                best[end] = (value, path)

        for s in range(4):
            if s not in live:
                continue
            metric, path = live[s]
            lag = history[t - 2].get(s) if t >= 2 else None
            lag_path = lag[1] if lag else zero_path
            base = lag_path["rem"] - 8
            group_rate = cost(bit(cgf_ctx[g], 1)) if t % 8 == 0 and g > 0 else 0
            for r1 in (0, 1):
                state_b = TRANS[s][r1]
                la, va = choose(sa, s, r1, sums(lag_path, sa), base < 4)
                for r2 in (0, 1):
                    lb, vb = choose(sb, state_b, r2, sums(lag_path, sb), base - 4 < 4)
                    new = {"lev": list(path["lev"]), "rem": path["rem"]}
                    put(new, sa, la, False)
                    put(new, sb, lb, False)
                    offer(TRANS[state_b][r2], metric + va + vb + group_rate, new)

        for end in range(4):
            r1 = end & 1
            state_b = TRANS[0][r1]
            r2 = 0 if TRANS[state_b][0] == end else 1
            la = cand(sa, 0, r1)
            if la == 0:
                continue
            value = (uncoded + dist(sa, 0, la) + cost(rate(sa, 0, la, True, False, 0, 0, 0)) +
                     cost(last_rate(sa)))
            lb, vb = choose(sb, state_b, r2, sums(zero_path, sb), rem0 - 12 < 4)
            new = {"lev": [0] * n_pos, "rem": rem0}
            put(new, sa, la, True)
            put(new, sb, lb, False)
            offer(end, value + vb, new)

        for end in (0, 2):
            lb = cand(sb, 0, end >> 1)
            if lb == 0:
                continue
            value = (uncoded + c[sa] ** 2 + dist(sb, 0, lb) +
                     cost(rate(sb, 0, lb, True, False, 0, 0, 0)) + cost(last_rate(sb)))
            new = {"lev": [0] * n_pos, "rem": rem0}
            put(new, sb, lb, True)
            offer(end, value, new)

        if t % 8 == 7 and g > 0:
            zeros = sum(c[16 * g + n] ** 2 for n in range(16))
            for end in range(4):
                if end in group_start:
                    metric, path = group_start[end]
                    offer(end, metric + zeros + cost(bit(cgf_ctx[g], 0)),
                          {"lev": list(path["lev"]), "rem": path["rem"]})

        live = dict(best)
        history.append(live)
        uncoded += c[sa] ** 2 + c[sb] ** 2

    winner = None
    for s in range(4):
        if s in live and (winner is None or live[s][0] < live[winner][0]):
            winner = s
    if winner is None or uncoded + cost(bit(CBF + chroma, 0)) < live[winner][0]:
        return [0] * (ws * hs)
    out = [0] * (ws * hs)
    for s, (x, y) in enumerate(pos):
        out[x + ws * y] = live[winner][1]["lev"][s]
    return out


def main():
    lines = sys.stdin.read().split("\n")
    pq = [int(word) for word in lines[0].split()]
    blocks = 0
    differ = 0
    for line in lines[1:]:
        values = [int(word) for word in line.split()]
        if not values:
            continue
        lw, lh, chroma, depth, qp = values[:5]
        stored = (1 << min(lw, 5)) * (1 << min(lh, 5))
        coefs = values[5:5 + stored]
        levels = values[5 + stored:5 + 2 * stored]
        blocks += 1
        expected = trellis(lw, lh, chroma, depth, qp, coefs, pq)
        if expected != levels:
            differ += 1
            if differ <= 3:
                print(f"{1 << lw}x{1 << lh} chroma {chroma} depth {depth} QP {qp}")
                print(f"  first differing raster index "
                      f"{next(i for i in range(stored) if expected[i] != levels[i])}")
    print(f"trellis_check: {blocks} blocks, {differ} differ")
    return 1 if differ or not blocks else 0


if __name__ == "__main__":
    sys.exit(main())
