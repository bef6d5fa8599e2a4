#!/usr/bin/env python3
"""Compare the C reference model's BCH generator and decoder with galois."""
import os

# One numba thread per worker: the JIT decoder runs slower with more, and the
# machine is shared.
os.environ.setdefault("NUMBA_NUM_THREADS", "1")

import argparse
import ctypes
import hashlib
import inspect
import multiprocessing
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
MODEL_DIR = os.path.join(ROOT, "dv", "model")
SOURCES = ["ilc_model.c", "ilc_nand_model.c", "ilc_sb.c"]
VECTORS = os.path.join(ROOT, "dv", "tests", "cases", "bch_galois_vectors.txt")
T_LIST = [8, 16, 24, 40, 60, 72]
SIZES = [512, 1024]
COUNT = 200
SEED = 1
GF_POLY = 0x4443


# C MODEL
def build_library(build_dir):
    lib = os.path.join(build_dir, "libilc_model.so")
    os.makedirs(build_dir, exist_ok=True)
    subprocess.run(["cc", "-O2", "-shared", "-fPIC", "-DILC_NO_DPI", "-o", lib]
                   + [os.path.join(MODEL_DIR, name) for name in SOURCES], check=True)
    return lib


class Model:
    def __init__(self, lib_path):
        self.lib = ctypes.CDLL(lib_path)
        self.lib.ilc_m_generator.argtypes = [ctypes.c_int, ctypes.c_char_p]
        self.lib.ilc_bch_parity.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.c_char_p,
                                            ctypes.c_char_p]
        self.lib.ilc_syndromes.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.c_char_p,
                                           ctypes.POINTER(ctypes.c_int)]
        self.lib.ilc_decode.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.c_char_p,
                                        ctypes.POINTER(ctypes.c_int)]

    def generator(self, t):
        coeff = ctypes.create_string_buffer(14 * 72 + 1)
        degree = self.lib.ilc_m_generator(t, coeff)
        return degree, sum(1 << k for k in range(degree + 1) if coeff.raw[k])

    def parity(self, t, s_bytes, data):
        parity = ctypes.create_string_buffer(14 * t // 8)
        self.lib.ilc_bch_parity(t, s_bytes, data, parity)
        return parity.raw

    def is_codeword(self, t, s_bytes, word):
        synd = (ctypes.c_int * 72)()
        self.lib.ilc_syndromes(t, s_bytes, word, synd)
        return not any(synd[:t])

    def decode(self, t, s_bytes, word):
        buffer = ctypes.create_string_buffer(word, len(word))
        positions = (ctypes.c_int * 72)()
        count = self.lib.ilc_decode(t, s_bytes, buffer, positions)
        return count, buffer.raw


def flip(word, bits):
    out = bytearray(word)
    for bit in bits:
        out[bit >> 3] ^= 0x80 >> (bit & 7)
    return bytes(out)


def spec_degree(t):
    return 1001 if t == 72 else 14 * t


# COMPARISON
def compare_generator(model, t, degree, coeff):
    problems = []
    if degree != spec_degree(t):
        problems.append(f"galois degree {degree}, spec {spec_degree(t)}")
    model_degree, model_coeff = model.generator(t)
    if model_degree != degree or model_coeff != coeff:
        problems.append(f"model generator differs (degree {model_degree})")
    return problems


def compare_words(model, t, s_bytes, words):
    """Each word is (received, error bits, galois count, bits galois flipped)."""
    stats = dict(words=len(words), over=0, agree=0, galois_loose=0, mismatch=0)
    notes = []
    for k, (received, errors, galois_count, galois_flips) in enumerate(words):
        sent = flip(received, errors)
        galois_word = flip(received, galois_flips)
        model_count, model_word = model.decode(t, s_bytes, received)
        g_ok = galois_count >= 0
        m_ok = model_count >= 0
        e = len(errors)
        if e > t:
            stats["over"] += 1

        if model.parity(t, s_bytes, sent[:s_bytes]) != sent[s_bytes:]:
            good = False
        elif e <= t:
            good = (g_ok and m_ok and model_count == e and galois_count == e
                    and model_word == sent and galois_word == sent)
        elif g_ok and m_ok:
            good = model_count == galois_count and model_word == galois_word
        elif not g_ok and not m_ok:
            good = model_word == received
        elif g_ok and not model.is_codeword(t, s_bytes, galois_word):
            # galois accepts a Chien result without recomputing the
            # syndromes, and the model rejects it as the spec requires
            stats["galois_loose"] += 1
            good = model_word == received
        else:
            good = False

        if good:
            stats["agree"] += 1
        else:
            stats["mismatch"] += 1
            if len(notes) < 5:
                notes.append(f"word {k}: {e} errors, galois {galois_count}, model {model_count}")
    return stats, notes


# GENERATION
def word_seed(seed, t, s_bytes):
    return seed * 1000 + t * 2 + s_bytes // 512


def galois_field():
    import galois

    gf = galois.GF(2**14, irreducible_poly=GF_POLY)
    if gf(2).multiplicative_order() != 2**14 - 1:
        raise RuntimeError("x is not primitive for 0x4443")
    return gf


def galois_bch(t):
    import galois

    gf = galois_field()
    return gf, galois.BCH(2**14 - 1, d=2 * t + 1, extension_field=gf, alpha=gf(2))


def galois_generator(t):
    import galois

    gf, bch = galois_bch(t)
    alpha = gf(2)
    expected = galois.lcm(*[(alpha ** j).minimal_poly() for j in range(1, 2 * t, 2)])
    if bch.generator_poly != expected:
        raise RuntimeError(f"t={t}: galois.BCH generator differs from the lcm")
    coeff = sum(1 << k for k, c in enumerate(expected.coeffs[::-1]) if int(c))
    return expected.degree, coeff


def galois_words(t, s_bytes, count, seed):
    import galois
    import numpy as np

    gf, bch = galois_bch(t)
    rng = np.random.default_rng(seed)
    p_bytes = 14 * t // 8
    n = 8 * (s_bytes + p_bytes)
    pad = 14 * t - bch.generator_poly.degree

    # Codewords of random sectors
    data = rng.integers(0, 256, size=(count, s_bytes), dtype=np.uint8)
    message = np.concatenate([np.unpackbits(data, axis=1),
                              np.zeros((count, pad), dtype=np.uint8)], axis=1)
    sent_bits = bch.encode(galois.GF2(message)).view(np.ndarray).astype(np.uint8)
    if sent_bits.shape[1] != n or not np.array_equal(sent_bits[:, :8 * s_bytes],
                                                     message[:, :8 * s_bytes]):
        raise RuntimeError(f"t={t} S={s_bytes}: galois codeword is not data then parity")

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
        errors.append(sorted(int(bit) for bit in where))

    decoded, galois_count = bch.decode(galois.GF2(received), output="codeword", errors=True)
    decoded = decoded.view(np.ndarray).astype(np.uint8)

    words = []
    for k in range(count):
        ok = galois_count[k] >= 0
        flips = np.flatnonzero(decoded[k] != received[k]) if ok else []
        words.append((np.packbits(received[k]).tobytes(), errors[k],
                      int(galois_count[k]) if ok else -1, [int(bit) for bit in flips]))
    return words


def format_positions(bits):
    return ",".join(str(bit) for bit in bits) if bits else "-"


def format_generator(t, degree, coeff):
    return f"generator {t} {degree} {coeff:x}"


def format_word(t, s_bytes, k, word):
    received, errors, galois_count, galois_flips = word
    return (f"word {t} {s_bytes} {k} {received.hex()} {format_positions(errors)}"
            f" {galois_count} {format_positions(galois_flips)}")


GENERATION = [word_seed, galois_field, galois_bch, galois_generator, galois_words,
              format_positions, format_generator, format_word]


def galois_version():
    path = os.path.join(MODEL_DIR, "requirements.txt")
    with open(path) as handle:
        for line in handle:
            match = re.fullmatch(r"galois==(\S+)", line.strip())
            if match:
                return match.group(1)
    raise RuntimeError(f"{path} pins no galois version")


def inputs_record():
    source = "".join(inspect.getsource(function) for function in GENERATION)
    return [
        "# Generated by make model-vectors with dv/model/check_galois.py --write.",
        "# Do not edit: make model-check-vectors refuses a file whose inputs or",
        "# digest differ from what the script gives.",
        f"input galois {galois_version()}",
        f"input field 0x{GF_POLY:x}",
        f"input t {' '.join(str(t) for t in T_LIST)}",
        f"input sizes {' '.join(str(s) for s in SIZES)}",
        f"input count {COUNT}",
        f"input seed {SEED}",
        f"input source sha256 {hashlib.sha256(source.encode()).hexdigest()}",
    ]


# FILE
def parse_positions(text, n):
    if text == "-":
        return []
    bits = [int(field) for field in text.split(",")]
    if bits != sorted(set(bits)) or bits[0] < 0 or bits[-1] >= n:
        raise ValueError("positions out of order or range")
    return bits


def read_vectors(path):
    """Generators and words of a vector file, or a list of problems."""
    try:
        with open(path) as handle:
            lines = handle.read().split("\n")
    except OSError as error:
        return None, None, [f"cannot read {path}: {error.strerror}"]
    if lines and lines[-1] == "":
        lines.pop()

    record = inputs_record()
    if lines[:len(record)] != record:
        return None, None, ["inputs record differs from the script (run make model-vectors)"]

    generators = {}
    words = {(t, s): [] for t in T_LIST for s in SIZES}
    problems = []
    digest = hashlib.sha256()
    body = lines[len(record):]
    end = None
    for number, line in enumerate(body, len(record) + 1):
        fields = line.split(" ")
        try:
            if fields[0] == "end" and len(fields) == 4 and end is None:
                end = (int(fields[1]), int(fields[2]), fields[3], number)
                continue
            if end is not None:
                raise ValueError("line after the end line")
            if fields[0] == "generator" and len(fields) == 4:
                t, degree = int(fields[1]), int(fields[2])
                if t not in T_LIST or t in generators:
                    raise ValueError("unexpected or repeated t")
                generators[t] = (degree, int(fields[3], 16))
            elif fields[0] == "word" and len(fields) == 8:
                t, s_bytes, k = int(fields[1]), int(fields[2]), int(fields[3])
                block = words[(t, s_bytes)]
                if k != len(block):
                    raise ValueError(f"word {k} where {len(block)} was due")
                received = bytes.fromhex(fields[4])
                n = 8 * (s_bytes + 14 * t // 8)
                if len(received) * 8 != n:
                    raise ValueError("received word has the wrong length")
                galois_count = int(fields[6])
                galois_flips = parse_positions(fields[7], n)
                if galois_count < -1 or (galois_count == -1 and galois_flips):
                    raise ValueError("galois failed but flipped bits")
                block.append((received, parse_positions(fields[5], n), galois_count, galois_flips))
            else:
                raise ValueError("unknown line")
        except (ValueError, KeyError, IndexError) as error:
            problems.append(f"line {number}: {error}")
            continue
        digest.update(line.encode() + b"\n")

    word_count = sum(len(block) for block in words.values())
    if end is None:
        problems.append("no end line")
    else:
        if (end[0], end[1]) != (len(generators), word_count):
            problems.append(f"line {end[3]}: end line counts differ from the lines read")
        if end[2] != digest.hexdigest():
            problems.append(f"line {end[3]}: digest differs from the lines above it")
    for t in T_LIST:
        if t not in generators:
            problems.append(f"t={t}: no generator")
        for s_bytes in SIZES:
            if len(words[(t, s_bytes)]) != COUNT:
                problems.append(f"t={t} S={s_bytes}: {len(words[(t, s_bytes)])} words, {COUNT} due")
    return generators, words, problems


# TASKS
def galois_task(task):
    start = time.time()
    if task[0] == "generator":
        return task, galois_generator(task[1]), time.time() - start
    _, t, s_bytes = task
    return task, galois_words(t, s_bytes, COUNT, word_seed(SEED, t, s_bytes)), time.time() - start


def run_galois(t_values, jobs):
    tasks = [("generator", t) for t in t_values]
    tasks += [("words", t, s) for t in sorted(t_values, reverse=True) for s in SIZES]
    generators, words, seconds = {}, {}, {}
    with multiprocessing.Pool(jobs) as pool:
        for task, result, elapsed in pool.imap_unordered(galois_task, tasks):
            t = task[1]
            seconds[t] = seconds.get(t, 0.0) + elapsed
            if task[0] == "generator":
                generators[t] = result
            else:
                words[(t, task[2])] = result
    return generators, words, seconds


def write_vectors(path, generators, words):
    digest = hashlib.sha256()
    body = [format_generator(t, *generators[t]) for t in T_LIST]
    body += [format_word(t, s, k, word) for t in T_LIST for s in SIZES
             for k, word in enumerate(words[(t, s)])]
    for line in body:
        digest.update(line.encode() + b"\n")
    body.append(f"end {len(T_LIST)} {len(body) - len(T_LIST)} {digest.hexdigest()}")
    os.makedirs(os.path.dirname(os.path.abspath(path)), exist_ok=True)
    with open(path + ".tmp", "w") as handle:
        handle.write("\n".join(inputs_record() + body) + "\n")
    os.replace(path + ".tmp", path)


def report(model, t_values, generators, words, seconds):
    failed = 0
    for t in t_values:
        problems = compare_generator(model, t, *generators[t])
        line = [f"t={t:2d} deg(g)={generators[t][0]:4d}"]
        for s_bytes in SIZES:
            stats, notes = compare_words(model, t, s_bytes, words[(t, s_bytes)])
            line.append(f"S={s_bytes}: {stats['agree']}/{stats['words']} agree"
                        f" ({stats['over']} over t, {stats['galois_loose']} galois-only accepts)")
            failed += stats["mismatch"]
            for note in notes:
                print(f"  t={t} S={s_bytes} {note}")
        failed += len(problems)
        for problem in problems:
            print(f"  t={t} {problem}")
        timing = f", {seconds[t]:.0f} s" if seconds else ""
        print(", ".join(line) + timing + (", GENERATOR MISMATCH" if problems else ""))
    return failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "model"))
    parser.add_argument("--t", type=int, action="append", help="only this t (repeatable)")
    mode = parser.add_mutually_exclusive_group()
    mode.add_argument("--write", metavar="FILE", nargs="?", const=VECTORS,
                      help="write galois's results to FILE, every t")
    mode.add_argument("--vectors", metavar="FILE", nargs="?", const=VECTORS,
                      help="compare the model with FILE, without galois")
    args = parser.parse_args()
    start = time.time()

    if args.write:
        if args.t:
            sys.exit("--write takes every t")
        import galois
        if galois.__version__ != galois_version():
            sys.exit(f"galois {galois.__version__} is installed, {galois_version()} is pinned")
        generators, words, _ = run_galois(T_LIST, args.jobs)
        write_vectors(args.write, generators, words)
        print(f"wrote {args.write} in {time.time() - start:.0f} s")
        return

    model = Model(build_library(args.build))
    t_values = sorted(args.t or T_LIST)
    if args.vectors:
        generators, words, problems = read_vectors(args.vectors)
        for problem in problems:
            print(f"  {args.vectors}: {problem}")
        failed = len(problems)
        if not problems:
            failed += report(model, t_values, generators, words, {})
        if "galois" in sys.modules:
            print("galois was imported")
            failed += 1
    else:
        generators, words, seconds = run_galois(t_values, args.jobs)
        failed = report(model, t_values, generators, words, seconds)

    print(f"elapsed {time.time() - start:.0f} s")
    if failed:
        print(f"{failed} failures")
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
