#!/usr/bin/env python3
"""RS(36,32) decoder vectors for the ECC unit testbench, computed with galois."""

import argparse
import itertools
import sys

import galois
import numpy as np

N = 36
K = 32
NUM_CW = 2
SEED = 36032
CLEAN_LINES = 3000

GF = galois.GF(2**8)
assert int(GF.irreducible_poly) == 0x11D
ALPHA = GF.primitive_element
assert int(ALPHA) == 2

# The shortened code is the length-255 code with the leading 219 message
# symbols fixed at zero, which is what galois does for a 32-symbol message.
RS = galois.ReedSolomon(255, 251, c=0)

# Symbol i is the coefficient of x^(35-i), so its locator is alpha^(35-i)
LOC = GF([int(ALPHA ** (N - 1 - i)) for i in range(N)])
H = GF([[int(ALPHA ** (j * (N - 1 - i))) for i in range(N)] for j in range(4)])

STATUS_CLEAN = 0
STATUS_CORRECTED = 1
STATUS_UNCORRECTABLE = 2

KIND_CLEAN = 0
KIND_SINGLE = 1
KIND_DOUBLE = 2
KIND_TRIPLE = 3
KIND_QUAD = 4
KIND_DIRECTED = 5
KIND_POISON = 6
KIND_RANDOM = 7

PAIRS = np.array(list(itertools.combinations(range(N), 2)))
PAIR_S1 = LOC[PAIRS[:, 0]] + LOC[PAIRS[:, 1]]
PAIR_S2 = LOC[PAIRS[:, 0]] * LOC[PAIRS[:, 1]]
TRIPLES = np.array(list(itertools.combinations(range(N), 3)))
_TX = LOC[TRIPLES[:, 0]]
_TY = LOC[TRIPLES[:, 1]]
_TZ = LOC[TRIPLES[:, 2]]
TRIPLE_S1 = _TX + _TY + _TZ
TRIPLE_S2 = _TX * _TY + _TX * _TZ + _TY * _TZ
TRIPLE_S3 = _TX * _TY * _TZ

# Check symbols alone map onto the syndromes one to one
H_CHECK = H[:, K:]
H_CHECK_INV = np.linalg.inv(H_CHECK)


def syndromes(word):
    return H @ word


def light_patterns(synd):
    """Count error patterns of weight 1, 2 and 3 inside the 36 positions
    with this syndrome, from Newton's identities on every support."""
    s0, s1, s2, s3 = synd
    if not np.any(synd):
        return 0, 0, 0
    w1 = int(np.count_nonzero((s0 != 0) & (s1 == LOC * s0) & (s2 == LOC * s1)
                              & (s3 == LOC * s2)))
    if w1:
        return w1, 0, 0
    w2 = int(np.count_nonzero((s2 + PAIR_S1 * s1 + PAIR_S2 * s0 == 0)
                              & (s3 + PAIR_S1 * s2 + PAIR_S2 * s1 == 0)))
    if w2:
        return 0, w2, 0
    # With nothing lighter, a consistent support has every value nonzero
    w3 = int(np.count_nonzero(s3 + TRIPLE_S1 * s2 + TRIPLE_S2 * s1
                              + TRIPLE_S3 * s0 == 0))
    return 0, 0, w3


def check_error_for(synd):
    """Error pattern on the check symbols that gives this syndrome."""
    err = GF.Zeros(N)
    err[K:] = H_CHECK_INV @ synd
    assert np.array_equal(syndromes(err), synd)
    return err


class Case:
    def __init__(self, kind, received, status, expected):
        self.kind = kind
        self.received = received
        self.status = status
        self.expected = expected
        self.mask = [int(a != b) for a, b in zip(received, expected)]


def decode_all(words):
    """Bounded-distance decoding by galois, cross-checked against the
    syndrome algebra above so that the vectors never rest on one tool."""
    words = GF(np.array(words))
    messages, nerr = RS.decode(words, errors=True)
    results = []
    for word, message, count in zip(words, messages, nerr):
        synd = syndromes(word)
        w1, w2, _ = light_patterns(synd)
        if not np.any(synd):
            assert count == 0
            results.append((STATUS_CLEAN, word.copy()))
        elif count < 0:
            assert w1 == 0 and w2 == 0, "galois failed on a correctable word"
            results.append((STATUS_UNCORRECTABLE, word.copy()))
        else:
            fixed = RS.encode(message)
            distance = int(np.count_nonzero(fixed != word))
            assert not np.any(syndromes(fixed))
            assert 1 <= distance <= 2 and distance == count
            assert (w1 == 1) if distance == 1 else (w2 == 1)
            results.append((STATUS_CORRECTED, fixed))
    return results


def random_codeword(rng):
    return RS.encode(GF(rng.integers(0, 256, K)))


def error_word(rng, positions, values=None):
    if values is None:
        values = rng.integers(1, 256, len(positions))
    err = GF.Zeros(N)
    for p, v in zip(positions, values):
        err[p] = int(v)
    return err


def choose_poison(rng, candidates):
    """Check-symbol pattern whose syndrome has no pattern of weight two or
    less and the fewest of weight three (distance four is not reachable in
    practice for this code)."""
    best = None
    for _ in range(candidates):
        err = GF.Zeros(N)
        err[K:] = GF(rng.integers(1, 256, 4))
        w1, w2, w3 = light_patterns(syndromes(err))
        if w1 or w2:
            continue
        if best is None or w3 < best[0]:
            best = (w3, err)
        if w3 == 0:
            break
    return best


def directed_cases(rng):
    """Syndromes that a decoder without the extra consistency checks gets
    wrong, each placed on a codeword through the check symbols."""
    synd_list = []

    # Single-error test alone passes (S1^2 = S0*S2) but S0*S3 != S1*S2
    synd_list.append(GF([1, 1, 1, 0]))
    while len(synd_list) < 5:
        s0, s1 = GF(rng.integers(1, 256, 2))
        s2 = s1 * s1 / s0
        s3 = GF(int(rng.integers(0, 256)))
        if s0 * s3 != s1 * s2:
            synd_list.append(GF([s0, s1, s2, s3]))

    # Two-error determinant nonzero but sigma2 = 0, and the lone root
    # N1/D is a valid position, so only the degree check catches it
    found = 0
    while found < 6:
        s0, s1, s2 = GF(rng.integers(1, 256, 3))
        s3 = s2 * s2 / s1
        det = s1 * s1 + s0 * s2
        num1 = s1 * s2 + s0 * s3
        if det == 0 or num1 == 0:
            continue
        root = num1 / det
        if int(np.log(root)) < N:
            synd_list.append(GF([s0, s1, s2, s3]))
            found += 1

    # Double root at a valid position (sigma1 = 0)
    for p in rng.choice(N, 3, replace=False):
        x = LOC[p]
        # sigma1 = 0, sigma2 = x^2, pick S0, S1 and derive S2, S3
        s0, s1 = GF(rng.integers(1, 256, 2))
        s2 = x * x * s0
        s3 = x * x * s1
        if s1 * s1 + s0 * s2 != 0:
            synd_list.append(GF([s0, s1, s2, s3]))

    # One or both locators outside the 36 positions of the shortened code
    for far in (40, 100, 200, 254):
        x = ALPHA ** far
        e = GF(int(rng.integers(1, 256)))
        synd_list.append(GF([e, e * x, e * x ** 2, e * x ** 3]))
        y = LOC[int(rng.integers(0, N))]
        f = GF(int(rng.integers(1, 256)))
        synd_list.append(GF([e + f, e * x + f * y, e * x ** 2 + f * y ** 2,
                             e * x ** 3 + f * y ** 3]))

    # S0 = 0 with the rest nonzero, and a lone nonzero syndrome
    synd_list.append(GF([0, 0, 0, 1]))
    synd_list.append(GF([0, 1, 0, 0]))
    synd_list.append(GF([0, 5, 17, 85]))
    synd_list.append(GF([7, 0, 0, 0]))

    words = []
    for synd in synd_list:
        w1, w2, _ = light_patterns(synd)
        assert w1 == 0 and w2 == 0, f"directed syndrome {synd} is correctable"
        words.append(random_codeword(rng) + check_error_for(synd))
    return words


def build_cases(rng, poison, weight3):
    words = []
    kinds = []

    def add(kind, word):
        kinds.append(kind)
        words.append(word)

    for _ in range(64):
        add(KIND_CLEAN, random_codeword(rng))
    add(KIND_CLEAN, GF.Zeros(N))

    # Every position, a fixed set of values and a few random ones
    for pos in range(N):
        for value in (0x01, 0x02, 0x80, 0xFF, 0x5A):
            add(KIND_SINGLE, random_codeword(rng) + error_word(rng, [pos], [value]))
        for _ in range(3):
            add(KIND_SINGLE, random_codeword(rng) + error_word(rng, [pos]))

    # Every position pair with one fixed value pair and two random ones
    for i, j in PAIRS:
        add(KIND_DOUBLE, random_codeword(rng) + error_word(rng, [i, j], [0xFF, 0x01]))
        for _ in range(2):
            add(KIND_DOUBLE, random_codeword(rng) + error_word(rng, [i, j]))

    for kind, weight, count in ((KIND_TRIPLE, 3, 2000), (KIND_QUAD, 4, 2000)):
        for _ in range(count):
            positions = rng.choice(N, weight, replace=False)
            add(kind, random_codeword(rng) + error_word(rng, positions))

    for word in directed_cases(rng):
        add(KIND_DIRECTED, word)

    for _ in range(64):
        add(KIND_POISON, random_codeword(rng) + poison)

    # A poison word with one more symbol error, as from a dead pin
    for pos in range(N):
        for _ in range(2):
            add(KIND_POISON, random_codeword(rng) + poison + error_word(rng, [pos]))

    for _ in range(256):
        add(KIND_RANDOM, GF(rng.integers(0, 256, N)))

    results = decode_all(words)
    cases = []
    for kind, word, (status, fixed) in zip(kinds, words, results):
        if kind == KIND_DIRECTED:
            assert status == STATUS_UNCORRECTABLE, "galois corrected a directed vector"
        if kind == KIND_POISON and weight3 == 0:
            assert status == STATUS_UNCORRECTABLE, "galois corrected a poison word"
        if kind in (KIND_SINGLE, KIND_DOUBLE):
            assert status == STATUS_CORRECTED
        cases.append(Case(kind, word, status, fixed))
    return cases


def line_fields(cw_list, attr):
    data = [0] * (K * NUM_CW)
    check = [0] * (4 * NUM_CW)
    for c, case in enumerate(cw_list):
        symbols = [int(s) for s in getattr(case, attr)]
        for i in range(K):
            data[K * c + i] = symbols[i]
        for j in range(4):
            check[4 * c + j] = symbols[K + j]
    data_hex = "".join(f"{b:02x}" for b in reversed(data))
    check_hex = "".join(f"{b:02x}" for b in reversed(check))
    return data_hex, check_hex


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-o", "--output", default="dv/tests/cases/rs_vectors.txt")
    parser.add_argument("--poison-candidates", type=int, default=4000)
    args = parser.parse_args()

    rng = np.random.default_rng(SEED)
    weight3, poison = choose_poison(rng, args.poison_candidates)
    poison_symbols = [int(s) for s in poison[K:]]

    cases = build_cases(rng, poison, weight3)

    # Every case sits once in codeword 0 and once in codeword 1
    order = rng.permutation(len(cases))
    lines = [(cases[i], cases[order[i]]) for i in range(len(cases))]

    # Clean lines in between, so that the fast path meets lines still in
    # the correction pipeline
    clean_lines = []
    for _ in range(CLEAN_LINES):
        pair = []
        for _ in range(NUM_CW):
            word = random_codeword(rng)
            assert not np.any(syndromes(word))
            pair.append(Case(KIND_CLEAN, word, STATUS_CLEAN, word))
        clean_lines.append(tuple(pair))
    for pair, slot in zip(clean_lines, rng.integers(0, len(lines) + 1, CLEAN_LINES)):
        lines.insert(int(slot), pair)

    poison_check = 0
    for c in range(NUM_CW):
        for j in range(4):
            poison_check |= poison_symbols[j] << (8 * (4 * c + j))

    counts = {}
    for case in cases:
        key = (case.kind, case.status)
        counts[key] = counts.get(key, 0) + 1
    counts[(KIND_CLEAN, STATUS_CLEAN)] += NUM_CW * CLEAN_LINES

    with open(args.output, "w", encoding="ascii") as out:
        out.write("# Generated by dv/ecc/gen_rs_vectors.py with galois "
                  f"{galois.__version__}, seed {SEED}. Do not edit.\n")
        out.write("# RS(36,32) over GF(2^8) 0x11D, galois ReedSolomon(255, 251, c=0) "
                  "shortened to (36, 32)\n")
        out.write("# P <check pattern of a poison write, 16 hex digits>\n")
        out.write("# V <kind cw0> <kind cw1> <data rx> <check rx> <status cw0> "
                  "<status cw1> <data exp> <check exp> <symbol mask>\n")
        out.write("# kind: 0 clean, 1 one error, 2 two, 3 three, 4 four, "
                  "5 directed, 6 poison, 7 random word\n")
        out.write("# status: 0 clean, 1 corrected, 2 uncorrectable\n")
        out.write(f"# poison syndrome has no pattern of weight <= 2 and "
                  f"{weight3} of weight 3\n")
        for (kind, status), count in sorted(counts.items()):
            out.write(f"# kind {kind} status {status}: {count} codewords\n")
        out.write(f"P {poison_check:016x}\n")
        for pair in lines:
            data_rx, check_rx = line_fields(pair, "received")
            data_exp, check_exp = line_fields(pair, "expected")
            mask = 0
            for c, case in enumerate(pair):
                for i, bit in enumerate(case.mask):
                    mask |= bit << (N * c + i)
            out.write(f"V {pair[0].kind} {pair[1].kind} {data_rx} {check_rx} "
                      f"{pair[0].status} {pair[1].status} {data_exp} {check_exp} "
                      f"{mask:018x}\n")

    print(f"{len(lines)} lines, poison check symbols "
          f"{' '.join(f'{s:02x}' for s in poison_symbols)} "
          f"({weight3} weight-3 patterns)", file=sys.stderr)


if __name__ == "__main__":
    main()
