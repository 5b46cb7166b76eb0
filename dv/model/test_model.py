#!/usr/bin/env python3
# =============================================================================
# test_model.py : self-tests of the reference model
# =============================================================================

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ptd_model import crc, decoder, encoder, floatmap, job, qpp, ratematch  # noqa: E402

LTE_FB = 0xD
LTE_FF = 0xB

CODES = [
    (3, 0xD, 0xB),
    (2, 0x7, 0x5),
    (3, 0x9, 0xB),
    (3, 0xF, 0xD),
    (2, 0x5, 0x7),
]


# =============================================================================
# Scalar decoder written straight from the equations
# =============================================================================

def slow_sat(x, bits):
    limit = (1 << (bits - 1)) - 1
    return max(-limit, min(limit, x))


def slow_step(s, u, fb, ff):
    f = [(fb >> i) & 1 for i in range(4)]
    g = [(ff >> i) & 1 for i in range(4)]
    r1, r2, r3 = s & 1, (s >> 1) & 1, (s >> 2) & 1
    a = u ^ (f[1] & r1) ^ (f[2] & r2) ^ (f[3] & r3)
    p = (g[0] & a) ^ (g[1] & r1) ^ (g[2] & r2) ^ (g[3] & r3)
    return p, a + 2 * r1 + 4 * r2


def slow_tail(lt, lq, memory, fb, ff):
    f = [(fb >> i) & 1 for i in range(4)]
    g = [(ff >> i) & 1 for i in range(4)]
    ends = {0, 4} if memory == 2 else {0}
    beta = [0 if s in ends else -256 for s in range(8)]
    for i in range(memory - 1, -1, -1):
        new = []
        for s in range(8):
            r1, r2, r3 = s & 1, (s >> 1) & 1, (s >> 2) & 1
            u = (f[1] & r1) ^ (f[2] & r2) ^ (f[3] & r3)
            p = (g[1] & r1) ^ (g[2] & r2) ^ (g[3] & r3)
            new.append(beta[2 * r1 + 4 * r2] + (lt[i] if u == 0 else 0) + (lq[i] if p == 0 else 0))
        beta = new
    return beta


def slow_window(ls, la, lp, fb, ff, alpha0, beta_ends):
    steps = len(ls)
    lsa = [slow_sat(ls[k] + la[k], 7) for k in range(steps)]
    branches = [(s, u) + slow_step(s, u, fb, ff) for s in range(8) for u in range(2)]

    def gamma(k, u, p):
        return (lsa[k] if u == 0 else 0) + (lp[k] if p == 0 else 0)

    alpha = [list(alpha0)]
    for k in range(steps):
        nxt = [None] * 8
        for s, u, p, t in branches:
            v = alpha[k][s] + gamma(k, u, p)
            nxt[t] = v if nxt[t] is None else max(nxt[t], v)
        alpha.append(nxt)

    beta = [None] * (steps + 1)
    starts = []
    for n in range(len(beta_ends)):
        lo, hi = 32 * n, min(32 * (n + 1), steps)
        beta[hi] = list(beta_ends[n])
        for k in range(hi - 1, lo - 1, -1):
            cur = [None] * 8
            for s, u, p, t in branches:
                v = beta[k + 1][t] + gamma(k, u, p)
                cur[s] = v if cur[s] is None else max(cur[s], v)
            beta[k] = cur
        starts.append(beta[lo])
        if n + 1 < len(beta_ends):
            beta[hi] = None

    lapp = []
    beta_after = []
    for n in range(len(beta_ends)):
        lo, hi = 32 * n, min(32 * (n + 1), steps)
        for k in range(lo, hi):
            beta_after.append(beta_ends[n] if k == hi - 1 else beta[k + 1])
    for k in range(steps):
        best = [None, None]
        for s, u, p, t in branches:
            v = alpha[k][s] + gamma(k, u, p) + beta_after[k][t]
            best[u] = v if best[u] is None else max(best[u], v)
        lapp.append(best[0] - best[1])
    return lapp, lsa, alpha[steps], starts


def slow_decode(d, k, memory, fb, ff, pi, windows, scale, halves):
    m = memory
    ls = d[:k]
    lp = [[d[k + 2 * m + 2 * i] for i in range(k)], [d[k + 2 * m + 2 * i + 1] for i in range(k)]]
    tails = [slow_tail(d[k:k + m], [d[3 * k + 2 * m + 2 * i] for i in range(m)], m, fb, ff),
             slow_tail(d[k + m:k + 2 * m], [d[3 * k + 2 * m + 2 * i + 1] for i in range(m)], m, fb, ff)]
    steps = k // windows
    subwins = -(-steps // 32)
    ext = [0] * k
    saved = {}
    history = []
    for h in range(halves):
        c, run = h & 1, h >> 1
        addr = list(range(k)) if c == 0 else [int(v) for v in pi]
        new_ext = list(ext)
        lapp_by_addr = [0] * k
        results = []
        for w in range(windows):
            if w == 0:
                alpha0 = [0] + [-256] * 7
            elif run == 0:
                alpha0 = [0] * 8
            else:
                alpha0 = saved[(c, w - 1)][0]
            ends = []
            for n in range(subwins):
                if n < subwins - 1:
                    ends.append([0] * 8 if run == 0 else saved[(c, w)][1][n + 1])
                elif w < windows - 1:
                    ends.append([0] * 8 if run == 0 else saved[(c, w + 1)][1][0])
                else:
                    ends.append(tails[c])
            seg = range(w * steps, (w + 1) * steps)
            results.append(slow_window([ls[addr[j]] for j in seg], [ext[addr[j]] for j in seg],
                                       [lp[c][j] for j in seg], fb, ff, alpha0, ends))
        for w in range(windows):
            lapp, lsa, alpha_end, starts = results[w]
            saved[(c, w)] = (alpha_end, starts)
            for i in range(steps):
                a = addr[w * steps + i]
                le = lapp[i] - lsa[i]
                new_ext[a] = slow_sat((le * scale[h] + 8) >> 4, 7)
                lapp_by_addr[a] = lapp[i]
        ext = new_ext
        history.append(lapp_by_addr)
    return history


# =============================================================================
# Helpers
# =============================================================================

def noisy_input(rng, k, memory, fb, ff, pi, ebn0_db, gain=4.0):
    bits = rng.integers(0, 2, k).astype(np.uint8)
    w = encoder.circular_buffer(bits, k, memory, fb, ff, pi)
    e = ratematch.ncb_of(k, memory)
    sigma = np.sqrt(1.0 / (2.0 * (k / e) * 10.0 ** (ebn0_db / 10.0)))
    y = 1.0 - 2.0 * w + sigma * rng.standard_normal(e)
    lam = 2.0 * y / sigma ** 2
    llr = np.clip(np.round(gain * lam), -128, 127).astype(np.int64)
    return bits, lam, llr


# =============================================================================
# Tests
# =============================================================================

def test_qpp_standard():
    for k, (f1, f2) in qpp.KNOWN_COEFFICIENTS.items():
        assert qpp.qpp_valid(k, f1, f2), k
        assert qpp.is_permutation(qpp.qpp_permutation(k, f1, f2), k), k
    for k in range(40, 6145, 8):
        f1, f2 = qpp.qpp_coefficients(k)
        assert qpp.qpp_valid(k, f1, f2), k
        assert qpp.is_permutation(qpp.qpp_permutation(k, f1, f2), k), k
    assert list(qpp.qpp_permutation(40, 3, 10)[:6]) == [0, 13, 6, 19, 12, 25]


def test_qpp_brute_force():
    rng = np.random.default_rng(7)
    for k in range(40, 137, 8):
        j = np.arange(k, dtype=np.int64)
        for f1 in range(k):
            f2 = np.arange(k, dtype=np.int64)[:, None]
            perm = (f1 * j + f2 * j * j) % k
            counts = np.sort(perm, axis=1)
            brute = np.all(counts == j, axis=1)
            rule = np.array([qpp.qpp_valid(k, f1, int(v)) for v in range(k)])
            assert np.array_equal(brute, rule), (k, f1)
    for k in rng.choice(np.arange(144, 6145, 8), 40, replace=False):
        k = int(k)
        for _ in range(30):
            f1, f2 = int(rng.integers(0, k)), int(rng.integers(0, k))
            if rng.random() < 0.5:
                f2 = qpp.radical(k) * int(rng.integers(0, k // qpp.radical(k)))
            assert qpp.qpp_valid(k, f1, f2) == qpp.is_permutation(qpp.qpp_permutation(k, f1, f2), k)


def test_crc():
    # check values of CRC-16/XMODEM and CRC-24/LTE-A over "123456789"
    message = np.unpackbits(np.frombuffer(b"123456789", dtype=np.uint8))
    assert crc.crc_register(message, 16, 0x1021) == 0x31C3
    assert crc.crc_register(message, 24, 0x864CFB) == 0xCDE703
    rng = np.random.default_rng(3)
    for length, poly in ((24, 0x864CFB), (16, 0x1021), (8, 0x9B), (1, 0x1)):
        payload = list(rng.integers(0, 2, 200))
        word = crc.crc_attach(payload, length, poly)
        assert crc.crc_check(word, length, poly)
        word[int(rng.integers(0, len(word)))] ^= 1
        assert not crc.crc_check(word, length, poly)


def test_rate_matching():
    rng = np.random.default_rng(4)
    for k, m, k0, mask, period, e in ((40, 3, 0, 1, 1, 132), (40, 3, 17, 1, 2, 200),
                                      (64, 3, 150, 0x20, 32, 320), (104, 2, 300, 0x5, 3, 520)):
        ncb = ratematch.ncb_of(k, m)
        order, count = ratematch.visit_order(k, m, k0, mask, period, e)
        slow = []
        q = k0
        while len(slow) < e:
            if q < k + 2 * m or (mask >> ((q - k - 2 * m) % period)) & 1:
                slow.append(q)
            q = (q + 1) % ncb
        assert list(order) == slow

        # saturating accumulation in transmission order
        for in_shift in (-3, -1, 0, 2):
            llrs = rng.integers(-128, 128, e)
            old = rng.integers(-128, 128, ncb)
            acc = ratematch.derate(llrs, k, m, k0, mask, period, in_shift, 2, old)
            ref = [slow_sat(int(v), 8) for v in old]
            for i, q in enumerate(slow):
                x = int(llrs[i])
                if in_shift >= 0:
                    v = slow_sat(x << in_shift, 8)
                else:
                    v = slow_sat((x + (1 << (-in_shift - 1))) >> -in_shift, 8)
                ref[q] = slow_sat(ref[q] + v, 8)
            assert list(acc) == ref
            for t in range(4):
                d = ratematch.dec_input(acc, t)
                assert all(int(d[i]) == slow_sat((ref[i] + ((1 << t) >> 1)) >> t, 6) for i in range(ncb))
    assert int(ratematch.shift_input([-128], 0)[0]) == -127


def test_tail_and_window():
    rng = np.random.default_rng(5)
    for memory, fb, ff in CODES:
        for steps in (10, 32, 33, 64, 100, 104):
            ls = rng.integers(-31, 32, steps)
            la = rng.integers(-63, 64, steps)
            lp = rng.integers(-31, 32, steps)
            alpha0 = rng.integers(-300, 300, 8)
            ends = rng.integers(-300, 300, (-(-steps // 32), 8))
            scale = int(rng.integers(0, 17))
            fast = decoder.siso_window(ls, la, lp, fb, ff, alpha0, ends, scale)
            lapp, lsa, alpha_end, starts = slow_window(list(ls), list(la), list(lp), fb, ff,
                                                       list(alpha0), [list(v) for v in ends])
            assert fast["lapp"] == lapp
            assert fast["alpha_end"] == alpha_end
            assert fast["beta_starts"] == starts
            assert fast["ext"] == [slow_sat(((lapp[i] - lsa[i]) * scale + 8) >> 4, 7) for i in range(steps)]
            assert fast["hd"] == [int(v < 0) for v in lapp]
        lt = rng.integers(-31, 32, memory)
        lq = rng.integers(-31, 32, memory)
        assert decoder.tail_beta(lt, lq, memory, fb, ff) == slow_tail(list(lt), list(lq), memory, fb, ff)


def test_decoder_against_scalar():
    rng = np.random.default_rng(6)
    for k, windows, (memory, fb, ff), halves in ((40, 1, CODES[0], 6), (40, 4, CODES[1], 5),
                                                 (200, 2, CODES[2], 6), (208, 8, CODES[3], 5),
                                                 (104, 0, CODES[4], 4), (136, 1, CODES[0], 4)):
        pi = qpp.qpp_permutation(k, *qpp.qpp_coefficients(k))
        _, _, llr = noisy_input(rng, k, memory, fb, ff, pi, 0.5)
        d = ratematch.dec_input(ratematch.derate(llr, k, memory, 0, 1, 1, 0, 0), 0)
        scale = [int(v) for v in rng.integers(0, 17, 32)]
        history = slow_decode([int(v) for v in d], k, memory, fb, ff, pi,
                              decoder.resolve_windows(k, windows), scale, halves)
        for h in range(halves):
            fast = decoder.decode(d, k, memory, fb, ff, pi, windows, scale, h + 1)
            soft = [slow_sat(v, 8) for v in history[h]]
            assert list(fast["soft"]) == soft, (k, windows, h)
            assert list(fast["hd"]) == [int(v < 0) for v in history[h]]


def test_core_lanes_match_single():
    rng = np.random.default_rng(13)
    for memory, fb, ff in CODES + [(3, 0xD, 0xD)]:
        trellis = decoder.Trellis(fb, ff)
        for steps in (10, 33, 96):
            lanes = 5
            ls = rng.integers(-31, 32, (steps, lanes))
            la = rng.integers(-63, 64, (steps, lanes))
            lp = rng.integers(-31, 32, (steps, lanes))
            alpha0 = rng.integers(-300, 300, (lanes, 8))
            ends = rng.integers(-300, 300, (-(-steps // 32), lanes, 8))
            together = decoder.siso_core(trellis, ls, la, lp, alpha0, ends)
            for lane in range(lanes):
                one = decoder.siso_core(trellis, ls[:, lane:lane + 1], la[:, lane:lane + 1],
                                        lp[:, lane:lane + 1], alpha0[lane:lane + 1], ends[:, lane:lane + 1])
                assert np.array_equal(together[0][:, lane], one[0][:, 0])
                assert np.array_equal(together[1][:, lane], one[1][:, 0])
                assert np.array_equal(together[2][lane], one[2][0])
                assert np.array_equal(together[3][:, lane], one[3][:, 0])


def test_batch_matches_single():
    # frames at several noise levels, so they stop at different half-iterations
    rng = np.random.default_rng(14)
    settings = (
        # k, windows, code, scale, half_limit, min_half, stab_en, crc_len
        (40, 1, CODES[0], [12] * 32, 6, 0, False, 0),
        (104, 0, CODES[1], list(range(8, 16)) + [16] * 24, 8, 2, True, 0),
        (200, 2, CODES[2], [16, 4] * 16, 5, 0, False, 8),
        (512, 4, CODES[4], [8, 9, 10, 11, 12, 13] + [14] * 26, 12, 3, True, 16),
        (1024, 8, CODES[0], [11] * 32, 10, 0, True, 24),
        (6144, 0, CODES[0], [8, 9, 10, 11, 12, 13] + [14] * 26, 3, 0, False, 0),
    )
    polys = {0: 0, 8: 0x9B, 16: 0x1021, 24: 0x864CFB}
    for k, windows, (memory, fb, ff), scale, half_limit, min_half, stab_en, crc_len in settings:
        pi = qpp.qpp_permutation(k, *qpp.qpp_coefficients(k))
        frames = []
        for ebn0_db in (-1.0, 0.0, 0.5, 1.0, 2.0):
            payload = rng.integers(0, 2, k - crc_len)
            bits = np.array(crc.crc_attach(payload, crc_len, polys[crc_len]) if crc_len else payload, dtype=np.uint8)
            w = encoder.circular_buffer(bits, k, memory, fb, ff, pi)
            e = ratematch.ncb_of(k, memory)
            sigma = np.sqrt(1.0 / (2.0 * (k / e) * 10.0 ** (ebn0_db / 10.0)))
            llr = np.clip(np.round(4.0 * 2.0 * (1.0 - 2.0 * w + sigma * rng.standard_normal(e)) / sigma ** 2),
                          -128, 127).astype(np.int64)
            frames.append(ratematch.dec_input(ratematch.derate(llr, k, memory, 0, 1, 1, 0, 0), 0))
        args = (k, memory, fb, ff, pi, windows, scale, half_limit, min_half, stab_en, crc_len, polys[crc_len])
        batch = decoder.decode(np.stack(frames), *args)
        used = set()
        for i, d in enumerate(frames):
            single = decoder.decode(d, *args)
            assert set(single) == set(batch)
            for key, value in single.items():
                assert np.array_equal(batch[key][i], value), (k, windows, i, key)
            used.add(int(single["half_used"]))
        if min_half < half_limit and (stab_en or crc_len):
            assert len(used) > 1, (k, used)


def test_float_batch_matches_single():
    rng = np.random.default_rng(15)
    k = 160
    pi = qpp.qpp_permutation(k, *qpp.qpp_coefficients(k))
    for memory, fb, ff in CODES[:2]:
        lams = np.stack([noisy_input(rng, k, memory, fb, ff, pi, ebn0_db)[1] for ebn0_db in (-1.0, 0.0, 1.0)])
        for options in (dict(), dict(bcjr=False), dict(maxlog=True, scale=[0.75] * 4)):
            batch = floatmap.decode_float(lams, k, memory, fb, ff, pi, 4, **options)
            for i, lam in enumerate(lams):
                assert np.array_equal(batch[i], floatmap.decode_float(lam, k, memory, fb, ff, pi, 4, **options)[0])


def test_round_trip():
    rng = np.random.default_rng(8)
    for k, windows, (memory, fb, ff) in ((40, 1, CODES[0]), (40, 4, CODES[1]), (1024, 8, CODES[0]),
                                         (3080, 0, CODES[2]), (6136, 4, CODES[0]), (512, 2, CODES[4])):
        pi = qpp.qpp_permutation(k, *qpp.qpp_coefficients(k))
        bits = rng.integers(0, 2, k).astype(np.uint8)
        w = encoder.circular_buffer(bits, k, memory, fb, ff, pi)
        for k0, mask, period, e in ((0, 1, 1, ratematch.ncb_of(k, memory)), (5, 0x9, 4, 2 * k + 3 * memory)):
            tx = ratematch.rate_match(w, k, memory, k0, mask, period, e)
            llrs = np.where(tx == 0, 20, -20)
            acc = ratematch.derate(llrs, k, memory, k0, mask, period, 0, 0)
            out = decoder.decode(ratematch.dec_input(acc, 0), k, memory, fb, ff, pi, windows, [12] * 32, 4)
            assert np.array_equal(out["hd"], bits), (k, windows, k0)


def test_encoder_termination():
    rng = np.random.default_rng(9)
    for memory, fb, ff in CODES:
        bits = rng.integers(0, 2, 64).astype(np.uint8)
        parity, tail_sys, tail_par = encoder.constituent(bits, memory, fb, ff)
        state = 0
        for u in list(bits) + list(tail_sys):
            _, state = slow_step(state, int(u), fb, ff)
        assert state in ((0, 4) if memory == 2 else (0,))
        state = 0
        for i, u in enumerate(bits):
            p, state = slow_step(state, int(u), fb, ff)
            assert p == parity[i]


def test_fixed_matches_float():
    rng = np.random.default_rng(10)
    k, memory = 1024, 3
    pi = qpp.qpp_permutation(k, *qpp.qpp_coefficients(k))
    for _ in range(4):
        bits, lam, llr = noisy_input(rng, k, memory, LTE_FB, LTE_FF, pi, 3.0)
        d = ratematch.dec_input(ratematch.derate(llr, k, memory, 0, 1, 1, 0, 0), 0)
        fixed = decoder.decode(d, k, memory, LTE_FB, LTE_FF, pi, 0, [12] * 32, 8)["hd"]
        real = floatmap.decode_float(lam, k, memory, LTE_FB, LTE_FF, pi, 8)[0]
        assert np.array_equal(fixed, real)
        assert np.array_equal(fixed, bits)


def test_bcjr_matches_logmap():
    rng = np.random.default_rng(12)
    k = 512
    pi = qpp.qpp_permutation(k, *qpp.qpp_coefficients(k))
    for memory, fb, ff in CODES[:2]:
        _, lam, _ = noisy_input(rng, k, memory, fb, ff, pi, 0.5)
        inputs = decoder.split_input(lam[None, :], k, memory)
        trellis = decoder.Trellis(fb, ff)
        tail = floatmap._tail(inputs["lt1"], inputs["lq1"], memory, trellis)
        prior = rng.normal(0.0, 4.0, (1, k))
        reference, _ = floatmap.siso_logmap(trellis, inputs["ls"], prior, inputs["lp1"], tail)
        fast, _ = floatmap.siso_bcjr(trellis, inputs["ls"], prior, inputs["lp1"], tail)
        assert np.abs(reference - fast).max() < 1e-9
        for bcjr in (False, True):
            hd = floatmap.decode_float(lam, k, memory, fb, ff, pi, 6, bcjr=bcjr)
            if bcjr:
                assert np.array_equal(hd, previous)
            previous = hd


def test_early_stop():
    rng = np.random.default_rng(11)
    k, memory = 512, 3
    pi = qpp.qpp_permutation(k, *qpp.qpp_coefficients(k))
    payload = rng.integers(0, 2, k - 24)
    bits = np.array(crc.crc_attach(payload, 24, 0x864CFB), dtype=np.uint8)
    w = encoder.circular_buffer(bits, k, memory, LTE_FB, LTE_FF, pi)
    llrs = np.where(w == 0, 20, -20)
    d = ratematch.dec_input(ratematch.derate(llrs, k, memory, 0, 1, 1, 0, 0), 0)
    out = decoder.decode(d, k, memory, LTE_FB, LTE_FF, pi, 0, [12] * 32, 16, 0, False, 24, 0x864CFB)
    assert (out["half_used"], out["stop_reason"], bool(out["crc_pass"])) == (1, decoder.STOP_CRC, True)
    out = decoder.decode(d, k, memory, LTE_FB, LTE_FF, pi, 0, [12] * 32, 16, 5, True, 24, 0x864CFB)
    assert (out["half_used"], out["stop_reason"], out["flips"]) == (5, decoder.STOP_STABLE, 0)
    out = decoder.decode(d, k, memory, LTE_FB, LTE_FF, pi, 0, [12] * 32, 7, 8, True, 24, 0x864CFB)
    assert (out["half_used"], out["stop_reason"]) == (7, decoder.STOP_LIMIT)


def test_descriptor_checks():
    base = dict(tag=1, op=1, k=40, windows=0, memory=3, ilv_mode=0, poly_fb=0xD, poly_ff=0xB,
                harq_mode=0, soft_out=0, in_shift=0, dec_shift=0, f1=3, f2=10, e=132, k0=0,
                punct_mask=1, punct_period=1, half_limit=4, min_half=0, stab_en=0, crc_len=0,
                crc_poly=0, in_addr=0x1000, harq_addr=0, table_addr=0, out_addr=0x2000,
                soft_addr=0, scale=[12] * 32)
    assert job.unpack_descriptor(job.pack_descriptor(base)) == base
    assert job.check_descriptor(base, job.RING_DEC) == (job.ST_OK, 0)
    cases = [
        (dict(op=2), job.ST_BAD_FIELD, job.FLD_OP),
        (dict(k=6152, e=10), job.ST_BAD_FIELD, job.FLD_K),
        (dict(windows=8), job.ST_BAD_FIELD, job.FLD_WINDOWS),
        (dict(memory=1), job.ST_BAD_FIELD, job.FLD_MEMORY),
        (dict(poly_fb=0x5), job.ST_BAD_FIELD, job.FLD_POLY_FB),
        (dict(poly_ff=0x0), job.ST_BAD_FIELD, job.FLD_POLY_FF),
        (dict(f2=4), job.ST_BAD_FIELD, job.FLD_QPP),
        (dict(e=42), job.ST_BAD_FIELD, job.FLD_E),
        (dict(k0=132), job.ST_BAD_FIELD, job.FLD_K0),
        (dict(punct_period=0), job.ST_BAD_FIELD, job.FLD_MASK),
        (dict(harq_mode=3), job.ST_BAD_FIELD, job.FLD_HARQ_MODE),
        (dict(in_shift=-4), job.ST_BAD_FIELD, job.FLD_IN_SHIFT),
        (dict(half_limit=33), job.ST_BAD_FIELD, job.FLD_HALF_LIMIT),
        (dict(min_half=5), job.ST_BAD_FIELD, job.FLD_MIN_HALF),
        (dict(crc_len=8, crc_poly=0x100), job.ST_BAD_FIELD, job.FLD_CRC),
        (dict(scale=[16] * 31 + [17]), job.ST_BAD_FIELD, job.FLD_SCALE),
        (dict(out_addr=1 << 48), job.ST_BAD_FIELD, job.FLD_ADDR),
    ]
    for change, status, code in cases:
        assert job.check_descriptor({**base, **change}, job.RING_DEC) == (status, code), change
    reduced = dict(encoder=False, harq=False, table=False, soft_out=False)
    unsupported = [
        (dict(harq_mode=1), job.RING_DEC, job.FLD_HARQ_MODE),
        (dict(ilv_mode=1), job.RING_DEC, job.FLD_ILV_MODE),
        (dict(soft_out=1), job.RING_DEC, job.FLD_SOFT_OUT),
        (dict(op=2), job.RING_ENC, job.FLD_OP),
    ]
    for change, ring, code in unsupported:
        assert job.check_descriptor({**base, **change}, ring, reduced) == (job.ST_UNSUPPORTED, code), change


def test_table_read_first():
    k, ncb = 40, ratematch.ncb_of(40, 3)
    base = dict(tag=7, op=1, k=k, windows=0, memory=3, ilv_mode=1, poly_fb=0xD, poly_ff=0xB,
                harq_mode=0, soft_out=1, in_shift=0, dec_shift=0, f1=0, f2=0, e=132, k0=0,
                punct_mask=1, punct_period=1, half_limit=4, min_half=0, stab_en=0, crc_len=0,
                crc_poly=0, in_addr=0x1000, harq_addr=0x2000, table_addr=0x3000,
                out_addr=0x4000, soft_addr=0x5000, scale=[12] * 32)
    buffers = dict(input=(0x1000, 132), harq=(0x2000, ncb), table=(0x3000, 2 * k))
    rng = np.random.default_rng(5)
    good = rng.permutation(k)
    repeated = good.copy()
    repeated[9] = repeated[30]
    too_big = good.copy()
    too_big[17] = k
    tables = dict(good=good, repeated=repeated, too_big=too_big)

    def run(harq_mode, table, errors):
        mem = job.Memory()
        mem.write(0x1000, rng.integers(-60, 60, 132).astype(np.int8).view(np.uint8))
        mem.write(0x2000, rng.integers(-60, 60, ncb).astype(np.int8).view(np.uint8))
        mem.write(0x3000, tables[table].astype("<u2").view(np.uint8))
        for name, resp in errors.items():
            lo, length = buffers[name]
            mem.read_errors.append((lo, lo + length, resp))
        return job.decode_job({**base, "harq_mode": harq_mode}, mem, 3)

    # every table fault against every input and HARQ read fault
    slv, dec = job.RESP_SLVERR, job.RESP_DECERR
    read_faults = [{}, dict(input=dec), dict(input=slv), dict(harq=slv), dict(harq=dec),
                   dict(input=dec, harq=slv)]
    table_faults = [("repeated", {}, job.ST_BAD_TABLE, 0),
                    ("too_big", {}, job.ST_BAD_TABLE, 0),
                    ("good", dict(table=slv), job.ST_DMA_ERR, 0x23),
                    ("repeated", dict(table=dec), job.ST_DMA_ERR, 0x33),
                    ("too_big", dict(table=slv), job.ST_DMA_ERR, 0x23)]
    for harq_mode in (0, 1, 2):
        for table, table_error, status, detail in table_faults:
            for reads in read_faults:
                result = run(harq_mode, table, {**reads, **table_error})
                got = (result.status, result.detail, result.harq_state)
                assert got == (status, detail, job.HARQ_UNCHANGED), (harq_mode, table, table_error, reads)
                assert not result.writes and not result.undefined
                assert result.record()[4] == status

    # a good table leaves the read order of input, then HARQ
    expected = {(0, "input"): 0x31, (2, "input"): 0x31, (2, "harq"): 0x22, (1, "harq"): None}
    for (harq_mode, name), detail in expected.items():
        resp = dec if name == "input" else slv
        result = run(harq_mode, "good", {name: resp})
        if detail is None:
            assert result.status == job.ST_OK and result.harq_state == job.HARQ_UPDATED
        else:
            assert (result.status, result.detail, result.harq_state) == (job.ST_DMA_ERR, detail, 0)
            assert not result.writes and not result.undefined
    result = run(2, "good", dict(input=dec, harq=slv))
    assert (result.status, result.detail) == (job.ST_DMA_ERR, 0x31)

    # encode jobs report their input read before the table read
    enc = {**base, "op": 2, "e": 132}
    mem = job.Memory()
    mem.write(0x3000, repeated.astype("<u2").view(np.uint8))
    mem.read_errors += [(0x1000, 0x1000 + k // 8, slv), (0x3000, 0x3000 + 2 * k, dec)]
    result = job.encode_job(enc, mem, 0)
    assert (result.status, result.detail) == (job.ST_DMA_ERR, 0x24)
    mem.read_errors = []
    assert job.encode_job(enc, mem, 0).status == job.ST_BAD_TABLE


def read_hex(path):
    image = {}
    with open(path) as src:
        for line in src:
            addr, data = line.split()
            data = bytes.fromhex(data)
            assert 0 < len(data) <= 64
            for i, byte in enumerate(data):
                image[int(addr, 16) + i] = byte
    return image


def test_case_files():
    import tempfile

    import gen_case

    definition = dict(name="selftest", jobs=[
        dict(k=104, ebn0_db=6.0, half_limit=8),
        dict(k=40, override=dict(e=42)),
        dict(k=40, faults=[dict(on="desc", resp="DECERR")]),
        dict(ring="enc", k=64, e=200, k0=9),
        dict(k=48, harq_mode=1, faults=[dict(on="harq_wr", resp="SLVERR")]),
        dict(k=56, harq_mode=2, faults=[dict(on="in", resp="DECERR")]),
    ])
    with tempfile.TemporaryDirectory() as outdir:
        _, jobs = gen_case.generate(definition, outdir)
        preload = read_hex(os.path.join(outdir, "mem.hex"))
        expect = read_hex(os.path.join(outdir, "expect.hex"))
        with open(os.path.join(outdir, "cpl.txt")) as src:
            records = [line.split() for line in src]
        with open(os.path.join(outdir, "setup.txt")) as src:
            setup = [line.split() for line in src if not line.startswith("#")]

    # decisions of a clean frame equal its information bits
    good = jobs[0]
    hd = job.pack_bits(good["bits"])
    assert bytes(expect[good["fields"]["out_addr"] + i] for i in range(len(hd))) == hd.tobytes()

    # a failed job leaves its output and guards as preloaded
    bad = jobs[1]["fields"]["out_addr"]
    for addr in range(bad - 64, bad + 5 + 64):
        assert expect[addr] == preload[addr]

    # HARQ buffer after a write-back error is not expected, its outputs stay
    harq = jobs[4]["fields"]["harq_addr"]
    assert harq not in expect and harq - 1 in expect
    out = jobs[4]["fields"]["out_addr"]
    for addr in range(out - 64, out + 6 + 64):
        assert expect[addr] == preload[addr]

    # a failed read leaves the outputs and the HARQ buffer as preloaded
    fields = jobs[5]["fields"]
    for start, length in ((fields["out_addr"], 7), (fields["soft_addr"], 56), (fields["harq_addr"], 3 * 56 + 12)):
        for addr in range(start - 64, start + length + 64):
            assert expect[addr] == preload[addr]

    # encoder output is the rate-matched circular buffer
    enc = jobs[3]["fields"]
    pi = qpp.qpp_permutation(64, enc["f1"], enc["f2"])
    w = encoder.circular_buffer(jobs[3]["bits"], 64, 3, LTE_FB, LTE_FF, pi)
    tx = job.pack_bits(ratematch.rate_match(w, 64, 3, 9, 1, 1, 200))
    assert bytes(expect[enc["out_addr"] + i] for i in range(25)) == tx.tobytes()

    # records
    status = [(int(ring), int(rec[8:10], 16), int(rec[10:12], 16)) for ring, rec in records]
    assert status == [(0, job.ST_OK, 0), (0, job.ST_BAD_FIELD, job.FLD_E), (0, job.ST_FETCH_ERR, 0x30),
                      (0, job.ST_DMA_ERR, 0x28), (0, job.ST_DMA_ERR, 0x31), (1, job.ST_OK, 0)]
    assert all(len(rec) == 64 for _, rec in records)
    assert records[2][1][:8] == "00000000"

    # errors are declared before the first doorbell
    kinds = [line[0] for line in setup]
    first_doorbell = next(i for i, line in enumerate(setup) if line[:2] == ["W", "030"])
    assert max(i for i, k in enumerate(kinds) if k.startswith("ERR")) < first_doorbell
    assert setup[-2] == ["WAIT", "6"]


def test_one_bank_table():
    import gen_case

    for k in (512, 6144):
        steps = k // 8
        pi = gen_case.one_bank_table(k, 8)
        assert qpp.is_permutation(pi, k)
        for i in range(0, steps, 2):
            lanes = pi[np.concatenate([np.arange(8) * steps + i, np.arange(8) * steps + i + 1])]
            assert np.unique(lanes // steps).size == 1 and np.unique(lanes % 2).size == 1


def test_conflict_tables():
    import gen_case

    rng = np.random.default_rng(7)
    for k, windows in ((40, 1), (40, 4), (48, 8), (1000, 4), (6128, 8), (6144, 8)):
        steps = k // windows
        for kind in ("bank_sweep", "bank_alternate", "swapped_identity", "reverse"):
            pi = gen_case.make_table(kind, rng, k, {"windows": windows})
            assert qpp.is_permutation(pi, k), (kind, k, windows)

    # at K = 6,144 every step of the sweep puts all windows on one bank and
    # parity, and the alternating table switches bank and parity every step
    k, windows = 6144, 8
    steps = k // windows
    sweep = gen_case.bank_sweep_table(k, windows)
    alternate = gen_case.bank_alternate_table(k, windows)
    for t in range(steps):
        for pi in (sweep, alternate):
            lanes = pi[np.arange(windows) * steps + t]
            assert np.unique(lanes * 8 // k).size == 1 and np.unique(lanes % 2).size == 1
        now = alternate[t] * 8 // k, alternate[t] % 2
        after = alternate[(t + 1) % steps] * 8 // k, alternate[(t + 1) % steps] % 2
        assert now != after
    swapped = gen_case.swapped_identity_table(rng, k, windows)
    assert 0 < np.count_nonzero(swapped != np.arange(k)) <= 12


def test_soak_streams():
    import tempfile

    import gen_case

    seen = set()
    for name in ("selftest_soak_a", "selftest_soak_c", "selftest_soak_d"):
        definition, _ = gen_case.soak_definition(name)
        definition["soak"]["k_max"] = 1024
        with tempfile.TemporaryDirectory() as outdir:
            case, jobs = gen_case.generate(definition, outdir)
            with open(os.path.join(outdir, "setup.txt")) as src:
                setup = [line.split() for line in src if not line.startswith("#")]

        # no ring holds more than size - 1 descriptors between drains
        room = {job.RING_DEC: (1 << case.defn["dec_ring_log2"]) - 1,
                job.RING_ENC: (1 << case.defn["enc_ring_log2"]) - 1}
        queued = {job.RING_DEC: 0, job.RING_ENC: 0}
        for info in jobs:
            queued[info["ring"]] += 1
            assert queued[info["ring"]] <= room[info["ring"]], (name, info["number"])
            if info["spec"].get("wait_after"):
                queued = {job.RING_DEC: 0, job.RING_ENC: 0}

        # every reloaded slot is loaded after a WAIT and before its doorbell
        loads = [i for i, line in enumerate(setup) if line[0] == "LOAD"]
        waits = [i for i, line in enumerate(setup) if line[0] == "WAIT"]
        assert len(loads) == sum(1 for info in jobs if info.get("refill"))
        assert all(any(w < i for w in waits) for i in loads)

        for info in jobs:
            spec, result = info["spec"], info["result"]
            seen.add(("status", result.status))
            seen.add(("ring", info["ring"]))
            seen.add(("refill", bool(info.get("refill"))))
            seen.add(("table", spec.get("table", "none")))
            if spec.get("harq_buffer") and spec.get("harq_mode") == 2 and result.status == job.ST_OK:
                seen.add(("combine", True))
            if info["fields"]["k"] == 40:
                seen.add(("k40", True))
    for item in [("status", code) for code in (0, 1, 3, 4, 5)] + [("refill", True), ("combine", True),
                                                            ("k40", True), ("table", "duplicate")]:
        assert item in seen, item

    # a new descriptor in a slot that no WAIT has drained is refused
    definition = dict(name="selftest_refill", dec_ring_log2=1, jobs=[dict(k=40), dict(k=48), dict(k=56)])
    with tempfile.TemporaryDirectory() as outdir:
        try:
            gen_case.generate(definition, outdir)
        except ValueError:
            pass
        else:
            raise AssertionError("slot reused before a drain")


def test_wide_soak_streams():
    import tempfile

    import gen_case

    seen = set()
    for name in ("selftest_wide_a", "selftest_wide_d", "selftest_wide_f", "selftest_wide_g"):
        definition, _ = gen_case.soak_definition(name, wide=True)
        definition["soak"].update(k_max=256, csr_share=0.3, move_share=0.6)
        with tempfile.TemporaryDirectory() as outdir:
            case, jobs = gen_case.generate(definition, outdir)
            with open(os.path.join(outdir, "setup.txt")) as src:
                setup = [line.split() for line in src if not line.startswith("#")]

        # no ring layout holds more than size - 1 descriptors between drains,
        # and each job's index lies in the layout it was placed in
        log2 = {job.RING_DEC: case.defn["dec_ring_log2"], job.RING_ENC: case.defn["enc_ring_log2"]}
        queued = {job.RING_DEC: 0, job.RING_ENC: 0}
        for info in jobs:
            queued[info["ring"]] += 1
            assert queued[info["ring"]] < 1 << log2[info["ring"]], (name, info["number"])
            assert info["index"] < 1 << log2[info["ring"]], (name, info["number"])
            if info["spec"].get("wait_after"):
                queued = {job.RING_DEC: 0, job.RING_ENC: 0}
            move = info["spec"].get("move")
            if move:
                assert info["spec"].get("wait_after"), (name, info["number"])
                seen.add(("move", move["ring"]))
                if move["ring"] != "cpl":
                    log2[gen_case.ring_code(move["ring"])] = move["log2"]
            if "csr" in info["spec"]:
                seen.add(("csr", info["spec"]["csr"]["kind"]))

        # every register write stays in the register map and the rings are
        # enabled again after each pause and move
        enables = {}
        for line in setup:
            if line[0] == "W":
                offset, value = int(line[1], 16), int(line[2], 16)
                assert offset % 4 == 0 and offset <= 0x094, (name, line)
                if offset in (0x02C, 0x04C):
                    enables[offset] = value & 1
            if line[0] == "WAIT":
                assert all(enables.values()), (name, line)
        assert all(enables.values()), name
    for kind in gen_case.CSR_EVENTS:
        assert ("csr", kind) in seen, kind
    for ring in ("dec", "enc", "cpl"):
        assert ("move", ring) in seen, ring


def test_region_placement():
    import tempfile

    import gen_case

    definition = dict(name="selftest_regions", region_log2=16, defaults=dict(ring="enc", k=504, e=531),
                      jobs=[{} for _ in range(16)])
    with tempfile.TemporaryDirectory() as outdir:
        _, jobs = gen_case.generate(definition, outdir)
    regions = set()
    for info in jobs:
        fields = info["fields"]
        for addr, length in ((fields["in_addr"], 63), (fields["out_addr"], 67)):
            region = addr >> 16
            assert (addr + length + gen_case.GUARD_BYTES - 1) >> 16 == region
            assert addr - gen_case.GUARD_BYTES >= region << 16
            assert region not in regions
            regions.add(region)


def test_soak_free_plusargs():
    import gen_case

    def value(args, key):
        return [int(arg.split("=")[1]) for arg in args if arg.startswith(f"+{key}=")]

    aw_wait = 0
    for n in range(60):
        name = f"selftest_free_{n:02d}"
        for interleave in (True, False):
            plain = gen_case.soak_plusargs(name, interleave=interleave, wide=True)
            free = gen_case.soak_plusargs(name, interleave=interleave, wide=True, free=True)

            # poll, interrupt and AXI4-Lite draws stay as they were
            keep = ("+check_irq", "+poll_gap", "+axi_ready_pct", "+axi_gap_pct", "+irq_ref", "+axil_gap")
            assert [a for a in plain if a.startswith(keep)] == [a for a in free if a.startswith(keep)]

            assert "+axi_reorder=0" not in free
            assert ("+axi_interleave" in free) == interleave
            assert value(free, "axi_stall_permille") == [20] and value(free, "axi_stall_max") == [200]
            for channel in ("rd", "wr"):
                drawn = value(plain, f"axi_{channel}_lat_max")[0]
                assert value(free, f"axi_{channel}_lat") == [1]
                assert value(free, f"axi_{channel}_lat_max") == [max(drawn, 300)]
            aw_wait += "+axi_aw_wait_w" in free
    assert 20 < aw_wait < 60


def main():
    tests = [(name, fn) for name, fn in globals().items() if name.startswith("test_") and callable(fn)]
    for name, fn in tests:
        fn()
        print(f"PASS {name}")
    print(f"{len(tests)} model self-tests passed")


if __name__ == "__main__":
    main()
