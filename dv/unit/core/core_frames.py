# ----------------------------------------------------------------------------
# core_frames.py : frame files with expected results for the core test
# ----------------------------------------------------------------------------
"""Usage: core_frames.py MODE SEED COUNT > FILE, MODE one of clean, awgn, noise, pbch, small, shorten,
gate.

Each frame holds the code tables, the channel LLRs and, per RNTI index, the result of
core_model.py. Clean frames are also checked against the transmitted payload at metric 0.
Shortened frames (AL 1 and 2) end their walk with a rate-0 node, whose rebasing is the last
metric update.
Gate frames add a line with the gate settings of the frame's aggregation level (enable, AL code,
BASE, SLOPE, CURVE, ORIGIN); frames without it run with the gate disabled.
"""
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "stim"))
import ksc_polar as kp  # noqa: E402
from core_model import Decoder, gate_threshold  # noqa: E402

XPOW = []
st = 1
poly = kp.crc24c_poly()
for k in range(200):
    XPOW.append(st)
    carry = (st >> 23) & 1
    st = ((st << 1) & 0xFFFFFF) ^ (poly if carry else 0)

def small_code(a, n):
    """A code of length 32 or 64, below what DCI sizes select, for the short-tree paths."""
    k = a + 24
    info = np.sort(np.array(list(kp.reliability(n))[-k:], dtype=int))
    return kp.Code(a, k, n, n, "repeat", info, kp.interleaver_pattern(k))


def frame_lines(a, al, rntis, rnti_idx, mask, rng, group=1, et_en=0, kind='clean', snr=None, pbch=False,
                n_small=0, gate=None, gate_plan=None):
    if n_small:
        code = small_code(a, n_small)
    else:
        code = kp.build_code(a, 864 if pbch else al * kp.CCE_BITS)
    n = code.n; nlog = n.bit_length() - 1
    payload = rng.integers(0, 2, a)
    c = kp.nrCRCEncode(payload, '24C').ravel().astype(int) if pbch else kp.dci_crc_attach(payload, rntis[rnti_idx])
    x = kp.polar_transform(kp.place_bits(code, c))
    if kind == 'clean':
        llr = np.where(x == 1, -31, 31)
    elif kind == 'awgn':
        y = kp.bpsk_awgn(x, snr, rng)
        llr = np.clip(y, -31, 31)
    elif kind == 'noise':
        llr = np.clip(np.rint(rng.standard_normal(n) * snr), -127, 127).astype(int)
    elif kind == 'big':
        llr = rng.integers(-127, 128, n)
    elif kind == 'zero':
        llr = np.zeros(n, dtype=int)
    _, seedv = kp.crc_matrix(a)
    seed = 0
    for i in range(24):
        seed |= int(seedv[i]) << (23 - i)
    if pbch:
        seed = 0
    frozen = [1] * n
    for p in code.info:
        frozen[int(p)] = 0
    fw = [0] * 4
    for p in range(n):
        if frozen[p]:
            fw[p // 128] |= 1 << (p % 128)
    ent = []
    model_ent = []
    for kk in range(code.k):
        ci = int(code.interleaver[kk])
        if ci < a:
            ent.append((ci << 24) | int(XPOW[a + 23 - ci]))
            model_ent.append((False, int(XPOW[a + 23 - ci]), ci))
        else:
            ent.append((1 << 34) | (ci << 24) | (ci - a))
            model_ent.append((True, ci - a, None))
    # Three 35-bit entries per word: CRC flag, position in c, CRC column or CRC index
    words = []
    for w in range((code.k + 2) // 3):
        v = 0
        for e in range(3):
            if 3 * w + e < code.k:
                v |= ent[3 * w + e] << (35 * e)
        words.append(v)
    al_log = al.bit_length() - 1

    def decode(gate_settings):
        full = None if gate_settings is None else (gate_settings[0], al_log) + tuple(gate_settings[1:])
        d = Decoder([int(v) for v in llr], frozen, model_ent, a, seed, mask, rntis, pbch, et_en, full)
        d.gate_al_log = al_log
        return d, d.run(mask)

    if gate_plan is not None:
        gate = gate_plan(*decode(None))
    dec, (status, res) = decode(gate)
    if gate is not None:
        OUTCOMES[status] = OUTCOMES.get(status, 0) + 1
    if kind == 'clean':
        r = res[rnti_idx]
        assert status == 0 and r is not None and r[1] == 0 and r[2] == [int(b) for b in payload], "model fails clean frame"
    out = []
    out.append(f"frame {nlog} {a} {code.k} {int(pbch)} {mask:x} {seed:x} {group:x} 0 {et_en} {rnti_idx} {len(words)} {status} {dec.cycles}")
    if gate is not None:
        out.append(f"gate {int(gate[0])} {al_log} " + " ".join(str(int(v)) for v in gate[1:]))
    out.append("rnti " + " ".join(f"{r:x}" for r in rntis))
    out.append("frozen " + " ".join(f"{v:x}" for v in fw))
    out.append("info " + " ".join(f"{v:x}" for v in words))
    out.append("llr " + " ".join(f"{int(v) & 0xff:x}" for v in llr))
    for r in range(16):
        if res[r] is None:
            out.append("r 0 0 0 0")
        else:
            pv = 0
            for i, b in enumerate(res[r][2]):
                pv |= b << i
            out.append(f"r 1 {res[r][0]} {res[r][1]} {pv:x}")
    return out

OUTCOMES = {}
PLANNED = {}
# Gate settings (enable, BASE, SLOPE, CURVE, ORIGIN). Any values would do, because each frame
# carries its own.
GATE_DEFAULT = (1, 1500, 512, 8192, 40)
BASE_MAX = 65535


def gate_for_threshold(threshold, dec, slope, curve, origin):
    """Settings with the given SLOPE, CURVE and ORIGIN whose T is exactly threshold, or None.

    T = floor(Q M / 2^30) equals t for t 2^30 <= Q M < (t + 1) 2^30, and the BASE steps of
    2^14 in Q are narrower than that range while M < 2^16."""
    if threshold < 0 or dec.mass == 0:
        return None
    e = 108 << dec.gate_al_log
    k = dec.N - sum(dec.frozen)
    d = max(min(dec.N, e) - k - origin, 0)
    rest = ((slope * d) << 6) + curve * d * d
    first = -(-(threshold << 30) // dec.mass)
    base = max(-(-(first - rest) // (1 << 14)), 0)
    gate = (1, base, slope, curve, origin)
    if base > BASE_MAX or gate_threshold(gate[1:], dec.N, e, k, dec.mass) != threshold:
        return None
    return gate


def gate_shape(dec):
    """SLOPE, CURVE and ORIGIN that keep the curve terms of Q well below the target."""
    e = 108 << dec.gate_al_log
    r = min(dec.N, e) - (dec.N - sum(dec.frozen))
    return 64, 16, max(r - 20, 0)


def gate_for_boundary(marks, dec, at):
    """Gate settings whose first failing check is boundary at: T = B there minus one. Every
    earlier boundary must then have a smaller B."""
    _, metric_here, _ = marks[at]
    if any(m >= metric_here for _, m, _ in marks[:at]):
        return None
    return gate_for_threshold(metric_here - 1, dec, *gate_shape(dec))


def gate_at_last_boundary(margin):
    """Threshold equal to the last boundary's best metric plus margin (0 passes, -1 fails)."""
    def plan(dec, outcome):
        status, _ = outcome
        if status != 0 or not dec.boundaries:
            return GATE_DEFAULT
        _, metric_last, _ = dec.boundaries[-1]
        gate = gate_for_threshold(metric_last + margin, dec, *gate_shape(dec))
        if gate is None:
            return GATE_DEFAULT
        PLANNED['last%+d' % margin] = PLANNED.get('last%+d' % margin, 0) + 1
        return gate
    return plan


def gate_at_early_stop(before):
    """Gate settings whose first failing check falls on the early-termination boundary (before=0)
    or on the boundary ahead of it (before=1). Other frames keep the default settings."""
    def plan(dec, outcome):
        status, _ = outcome
        if status != 1 or len(dec.boundaries) <= before:
            return GATE_DEFAULT
        gate = gate_for_boundary(dec.boundaries, dec, len(dec.boundaries) - 1 - before)
        if gate is None:
            return GATE_DEFAULT
        PLANNED[('tie', 'ahead')[before]] = PLANNED.get(('tie', 'ahead')[before], 0) + 1
        return gate
    return plan


def gate_random(rng):
    """SLOPE, CURVE and ORIGIN drawn over their full ranges, so that Q and T reach their widest
    values, and BASE placing T at a random point below twice the last best metric where it can."""
    shape = (int(rng.integers(0, 65536)), int(rng.integers(0, 65536)), int(rng.integers(0, 512)))
    target = int(rng.integers(0, 1 << 16))

    def plan(dec, outcome):
        if dec.boundaries:
            gate = gate_for_threshold(target % (2 * dec.boundaries[-1][1] + 1), dec, *shape)
            if gate is not None:
                PLANNED['random'] = PLANNED.get('random', 0) + 1
                return gate
        return (1, target) + shape
    return plan


if __name__ == '__main__':
    mode = sys.argv[1]
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    count = int(sys.argv[3]) if len(sys.argv) > 3 else 20
    rng = np.random.default_rng(seed)
    rntis = [int(v) for v in rng.integers(0, 65536, 16)]
    frames = []
    sizes = [(40, 8), (12, 8), (64, 16), (140, 16), (20, 2), (12, 1), (30, 4), (100, 8), (57, 2), (12, 2), (45, 4), (90, 16), (24, 1), (140, 8), (70, 4)]
    for f in range(count):
        a, al = sizes[f % len(sizes)] if mode == 'clean' else sizes[int(rng.integers(0, len(sizes)))]
        idx = int(rng.integers(0, 16))
        mask = 0xffff if rng.random() < 0.5 else (int(rng.integers(1, 65536)) | (1 << idx))
        et = int(rng.random() < 0.5)
        if mode == 'clean':
            frames.append(frame_lines(a, al, rntis, idx, mask, rng, group=f % 64, et_en=0))
        elif mode == 'awgn':
            snr = float(rng.uniform(-3.0, 2.0))
            frames.append(frame_lines(a, al, rntis, idx, mask, rng, group=f % 64, et_en=et, kind='awgn', snr=snr))
        elif mode == 'pbch':
            kind = 'clean' if f % 3 == 0 else 'awgn'
            frames.append(frame_lines(32, 8, rntis, 0, 1, rng, group=f % 64, et_en=et, kind=kind, snr=float(rng.uniform(-4.0, 0.0)), pbch=True))
        elif mode == 'small':
            a, n = [(4, 32), (8, 32), (12, 64), (30, 64)][f % 4]
            kind = 'clean' if f % 3 == 0 else 'awgn'
            frames.append(frame_lines(a, 1, rntis, idx, mask, rng, group=f % 64, et_en=et, kind=kind,
                                      snr=float(rng.uniform(-2.0, 3.0)), n_small=n))
        elif mode == 'shorten':
            a, al = [(24, 1), (40, 1), (57, 1), (84, 1), (71, 2), (100, 2), (140, 2)][f % 7]
            kind = 'clean' if f % 3 == 0 else 'awgn'
            frames.append(frame_lines(a, al, rntis, idx, mask, rng, group=f % 64, et_en=et, kind=kind,
                                      snr=float(rng.uniform(0.0, 3.0))))
        elif mode == 'noise':
            kind = ['noise', 'big', 'zero'][f % 3]
            frames.append(frame_lines(a, al, rntis, idx, mask, rng, group=f % 64, et_en=et, kind=kind, snr=float(rng.uniform(2, 60))))
        elif mode == 'gate':
            case = [0, 1, 2, 3, 4, 2, 3, 5, 6, 7][f % 10]
            kind = ['noise', 'big'][int(rng.integers(0, 2))]
            noise_snr = float(rng.uniform(2, 60))
            common = dict(group=f % 64, kind=kind, snr=noise_snr)
            if case == 0:
                frames.append(frame_lines(a, al, rntis, idx, mask, rng, et_en=et, gate=GATE_DEFAULT, **common))
            elif case == 1:
                common.update(kind='awgn', snr=float(rng.uniform(0.0, 3.0)))
                frames.append(frame_lines(a, al, rntis, idx, mask, rng, et_en=et, gate=GATE_DEFAULT, **common))
            elif case in (2, 3):
                frames.append(frame_lines(a, al, rntis, idx, mask, rng, et_en=1,
                                          gate_plan=gate_at_early_stop(case - 2), **common))
            elif case in (6, 7):
                common.update(kind='awgn', snr=float(rng.uniform(-1.0, 3.0)))
                frames.append(frame_lines(a, al, rntis, idx, mask, rng, et_en=0,
                                          gate_plan=gate_at_last_boundary(6 - case), **common))
            elif case == 4:
                frames.append(frame_lines(a, al, rntis, idx, mask, rng, et_en=et,
                                          gate_plan=gate_random(rng), **common))
            elif f % 20 == 7:
                frames.append(frame_lines(a, al, rntis, idx, mask, rng, et_en=et, gate=(0,) + GATE_DEFAULT[1:],
                                          **common))
            else:
                # threshold 0: a gated PBCH decode would end at its first boundary with a metric
                common.update(kind='awgn', snr=float(rng.uniform(-4.0, 0.0)))
                frames.append(frame_lines(32, 8, rntis, 0, 1, rng, et_en=et, pbch=True, gate=(1, 0, 0, 0, 0), **common))
    if mode == 'gate':
        print("core_frames: outcomes by status (0 done, 1 early, 2 gate):", dict(sorted(OUTCOMES.items())),
              "; placed thresholds:", dict(sorted(PLANNED.items())), file=sys.stderr)
    print(len(frames))
    for fr in frames:
        print("\n".join(fr))
