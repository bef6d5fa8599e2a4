#!/usr/bin/env python3
"""Compare the C reference model's BCH generator and decoder with galois."""
import os

# One numba thread per worker: the JIT decoder runs slower with more, and the
# machine is shared.
os.environ.setdefault("NUMBA_NUM_THREADS", "1")

import argparse
import ctypes
import multiprocessing
import subprocess
import sys
import time

import galois
import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
MODEL_DIR = os.path.join(ROOT, "dv", "model")
SOURCES = ["ilc_model.c", "ilc_nand_model.c", "ilc_sb.c"]
T_LIST = [8, 16, 24, 40, 60, 72]
GF_POLY = 0x4443


def build_library(build_dir):
    lib = os.path.join(build_dir, "libilc_model.so")
    sources = [os.path.join(MODEL_DIR, name) for name in SOURCES
               if os.path.exists(os.path.join(MODEL_DIR, name))]
    if not os.path.exists(lib) or any(os.path.getmtime(s) > os.path.getmtime(lib) for s in sources):
        os.makedirs(build_dir, exist_ok=True)
        subprocess.run(["cc", "-O2", "-shared", "-fPIC", "-DILC_NO_DPI", "-o", lib] + sources,
                       check=True)
    return lib


def load_model(lib_path):
    lib = ctypes.CDLL(lib_path)
    u8p = ctypes.POINTER(ctypes.c_uint8)
    ip = ctypes.POINTER(ctypes.c_int)
    lib.ilc_m_generator.argtypes = [ctypes.c_int, u8p]
    lib.ilc_bch_parity.argtypes = [ctypes.c_int, ctypes.c_int, u8p, u8p]
    lib.ilc_syndromes.argtypes = [ctypes.c_int, ctypes.c_int, u8p, ip]
    lib.ilc_decode.argtypes = [ctypes.c_int, ctypes.c_int, u8p, ip]
    return lib


def u8_ptr(array):
    return array.ctypes.data_as(ctypes.POINTER(ctypes.c_uint8))


def int_ptr(array):
    return array.ctypes.data_as(ctypes.POINTER(ctypes.c_int))


def field():
    gf = galois.GF(2**14, irreducible_poly=GF_POLY)
    if gf(2).multiplicative_order() != 2**14 - 1:
        sys.exit("x is not primitive for 0x4443")
    return gf


def model_generator(lib, t):
    coeff = np.zeros(14 * 72 + 1, dtype=np.uint8)
    degree = lib.ilc_m_generator(t, u8_ptr(coeff))
    return degree, coeff[:degree + 1]


def model_is_codeword(lib, t, s_bytes, bits):
    code = np.packbits(bits.astype(np.uint8))
    synd = np.zeros(72, dtype=np.int32)
    lib.ilc_syndromes(t, s_bytes, u8_ptr(code), int_ptr(synd))
    return not synd[:t].any()


# GENERATOR
def check_generator(lib, gf, t, bch):
    alpha = gf(2)
    expected = galois.lcm(*[(alpha ** j).minimal_poly() for j in range(1, 2 * t, 2)])
    degree, coeff = model_generator(lib, t)
    want_degree = 1001 if t == 72 else 14 * t
    galois_coeff = expected.coeffs[::-1].view(np.ndarray).astype(np.uint8)
    problems = []
    if expected.degree != want_degree:
        problems.append(f"galois degree {expected.degree}, spec {want_degree}")
    if degree != expected.degree or not np.array_equal(coeff, galois_coeff):
        problems.append(f"model generator differs (degree {degree})")
    if bch.generator_poly != expected:
        problems.append("galois.BCH generator differs from the lcm")
    return degree, problems


# DECODE
def run_size(lib, bch, t, s_bytes, count, seed):
    rng = np.random.default_rng(seed)
    p_bytes = 14 * t // 8
    n = 8 * (s_bytes + p_bytes)
    pad = 14 * t - bch.generator_poly.degree
    stats = dict(words=count, over=0, agree=0, galois_loose=0, mismatch=0)
    notes = []

    # Codewords from the model, checked against galois encode
    data = rng.integers(0, 256, size=(count, s_bytes), dtype=np.uint8)
    sent = np.zeros((count, s_bytes + p_bytes), dtype=np.uint8)
    for k in range(count):
        sent[k, :s_bytes] = data[k]
        parity = np.zeros(p_bytes, dtype=np.uint8)
        lib.ilc_bch_parity(t, s_bytes, u8_ptr(np.ascontiguousarray(data[k])), u8_ptr(parity))
        sent[k, s_bytes:] = parity
    sent_bits = np.unpackbits(sent, axis=1)
    message = np.concatenate([np.unpackbits(data, axis=1),
                              np.zeros((count, pad), dtype=np.uint8)], axis=1)
    encoded = bch.encode(galois.GF2(message)).view(np.ndarray).astype(np.uint8)
    if not np.array_equal(encoded, sent_bits):
        stats["mismatch"] += count
        notes.append("galois encode differs from the model parity")

    # Error counts: 0 and t first, mostly 0..t, a tenth at t+1..t+3
    errors = []
    received = sent_bits.copy()
    for k in range(count):
        if k == 0:
            e = 0
        elif k == 1:
            e = t
        elif k >= count - count // 10:
            e = t + 1 + k % 3
        else:
            e = int(rng.integers(0, t + 1))
        where = rng.choice(n, size=e, replace=False)
        received[k, where] ^= 1
        errors.append(e)

    decoded, galois_count = bch.decode(galois.GF2(received), output="codeword", errors=True)
    decoded = decoded.view(np.ndarray).astype(np.uint8)

    for k in range(count):
        word = np.packbits(received[k])
        positions = np.zeros(72, dtype=np.int32)
        model_count = lib.ilc_decode(t, s_bytes, u8_ptr(word), int_ptr(positions))
        model_bits = np.unpackbits(word)
        g_ok = galois_count[k] >= 0
        m_ok = model_count >= 0
        e = errors[k]
        if e > t:
            stats["over"] += 1

        if e <= t:
            good = (g_ok and m_ok and model_count == e and galois_count[k] == e
                    and np.array_equal(model_bits, sent_bits[k])
                    and np.array_equal(decoded[k], sent_bits[k]))
        elif g_ok and m_ok:
            good = model_count == galois_count[k] and np.array_equal(model_bits, decoded[k])
        elif not g_ok and not m_ok:
            good = np.array_equal(model_bits, received[k])
        elif g_ok and not model_is_codeword(lib, t, s_bytes, decoded[k]):
            # galois accepts a Chien result without recomputing the
            # syndromes; the model rejects it, as the spec requires
            stats["galois_loose"] += 1
            good = np.array_equal(model_bits, received[k])
            if good:
                stats["agree"] += 1
                continue
        else:
            good = False

        if good:
            stats["agree"] += 1
        else:
            stats["mismatch"] += 1
            if len(notes) < 5:
                notes.append(f"word {k}: {e} errors, galois {galois_count[k]}, model {model_count}")
    return stats, notes


def run_t(args):
    t, count, seed, lib_path = args
    start = time.time()
    lib = load_model(lib_path)
    gf = field()
    bch = galois.BCH(2**14 - 1, d=2 * t + 1, extension_field=gf, alpha=gf(2))
    degree, problems = check_generator(lib, gf, t, bch)
    results = []
    for s_bytes in (512, 1024):
        stats, notes = run_size(lib, bch, t, s_bytes, count, seed * 1000 + t * 2 + s_bytes // 512)
        results.append((s_bytes, stats, notes))
    return t, degree, problems, results, time.time() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=200, help="codewords per t and sector size")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "model"))
    parser.add_argument("--t", type=int, action="append", help="only this t (repeatable)")
    args = parser.parse_args()

    start = time.time()
    lib_path = build_library(args.build)
    t_values = args.t or T_LIST
    tasks = [(t, args.count, args.seed, lib_path) for t in sorted(t_values, reverse=True)]
    failed = 0

    with multiprocessing.Pool(args.jobs) as pool:
        outcomes = sorted(pool.imap_unordered(run_t, tasks))

    for t, degree, problems, results, seconds in outcomes:
        line = [f"t={t:2d} deg(g)={degree:4d}"]
        for s_bytes, stats, notes in results:
            line.append(f"S={s_bytes}: {stats['agree']}/{stats['words']} agree"
                        f" ({stats['over']} over t, {stats['galois_loose']} galois-only accepts)")
            failed += stats["mismatch"]
            for note in notes:
                print(f"  t={t} S={s_bytes} {note}")
        failed += len(problems)
        for problem in problems:
            print(f"  t={t} {problem}")
        print(", ".join(line) + f", {seconds:.0f} s" + ("" if not problems else ", GENERATOR MISMATCH"))

    print(f"elapsed {time.time() - start:.0f} s")
    if failed:
        print(f"{failed} mismatches")
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
