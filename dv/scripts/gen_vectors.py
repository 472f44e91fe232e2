#!/usr/bin/env python3

import argparse
import random
import sys
from pathlib import Path

import galois
import numpy as np

LOG_TILE = 14
LOG_MAX = 28
STEP2_OFFSET = 256 * 1024 // 32  # Step 2 factors, in elements after the twiddle base
SMALL_PRIMES = [2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37, 41, 43, 47]
GOLDILOCKS = (1 << 64) - (1 << 32) + 1


# FIELDS
class Field:
    def __init__(self, p, factors, name):
        self.p = p
        self.name = name
        self.k = p.bit_length()
        self.mu = (1 << (2 * self.k)) // p
        self.factors = sorted(set(factors))
        self.alpha = smallest_primitive_root(p, self.factors)
        # galois.GF(p) factors p - 1 itself, which takes minutes at 256 bits,
        # so the field is built with its own smallest primitive root, which is
        # the element galois picks by default.
        self.gf = galois.GF(p, primitive_element=self.alpha, verify=False)
        self.root_tile = int(self.gf.primitive_root_of_unity(1 << LOG_TILE))
        self.log_top = min(two_adic_log(p), LOG_MAX)
        self.root_top = int(self.gf.primitive_root_of_unity(1 << self.log_top))


def two_adic_log(p):
    return ((p - 1) & -(p - 1)).bit_length() - 1


def smallest_primitive_root(p, factors):
    for g in range(2, p):
        if all(pow(g, (p - 1) // q, p) != 1 for q in factors):
            return g
    raise ValueError(f"no primitive root for {p}")


def random_field(rng, bits, name, least=LOG_TILE):
    """p = 2^two_adicity * s * q + 1 with s a small smooth factor and q prime."""
    while True:
        two_adicity = rng.randint(least, min(40, bits - 24))
        s = rng.choice([1, 3, 5, 7, 15, 21, 33, 105])
        q_bits = bits - two_adicity - s.bit_length() + 1
        q = rng.getrandbits(q_bits) | (1 << (q_bits - 1)) | 1
        p = ((q * s) << two_adicity) + 1
        if p.bit_length() != bits:
            continue
        if not galois.is_prime(q) or not galois.is_prime(p):
            continue
        return Field(p, [2, q] + prime_factors_small(s), name)


def field_below_top(rng, least=LOG_TILE):
    """Largest p = 2^two_adicity * 3 * q + 1 below 2^256 with q prime."""
    two_adicity = rng.randint(least, 32)
    step = 3 << two_adicity
    q = ((1 << 256) - 2) // step
    q -= 1 - (q & 1)
    while True:
        p = q * step + 1
        if (all(p % small for small in SMALL_PRIMES) and all(q % small for small in SMALL_PRIMES[1:])
                and galois.is_prime(p) and galois.is_prime(q)):
            return Field(p, [2, 3, q], "below_2_256")
        q -= 2


def prime_factors_small(value):
    found = []
    for small in SMALL_PRIMES:
        while value % small == 0:
            found.append(small)
            value //= small
    assert value == 1
    return found


def bitrev(value, bits):
    out = 0
    for _ in range(bits):
        out = (out << 1) | (value & 1)
        value >>= 1
    return out


# VECTOR SETS
def twiddle_table(field, root_n, n):
    half = n // 2
    bits = max(half.bit_length() - 1, 0)
    return [pow(root_n, bitrev(e, bits), field.p) for e in range(half)]


def tiled(r, c, columns):
    """Element offset of (r, c) in the tiled layout of a matrix with the given columns."""
    return ((r // 128) * (columns // 128) + c // 128) * (1 << 14) + (r % 128) * 128 + c % 128


def step2_factors(p, root, log_n):
    """Factor (j1, k2) = root^(j1 k2), placed at its tiled offset in the n1 x n2 matrix."""
    n1 = 1 << ((log_n + 1) // 2)
    n2 = 1 << (log_n // 2)
    image = [0] * (n1 * n2)
    row_root = 1
    for j1 in range(n1):
        value = 1
        for k2 in range(n2):
            image[tiled(j1, k2, n2)] = value
            value = value * row_root % p
        row_root = row_root * root % p
    return image


def make_set(rng, field, log_n, batch, inverse, coset, fill="random"):
    p = field.p
    gf = field.gf
    size = 1 << log_n
    n = min(size, 1 << LOG_TILE) if log_n <= LOG_TILE else 1 << ((log_n + 1) // 2)
    root = int(gf.primitive_root_of_unity(size))
    root_table = root if not inverse else pow(root, size - 1, p)
    root_n = pow(root_table, size // n, p)
    table = twiddle_table(field, root_n, n)
    step2 = step2_factors(p, root_table, log_n) if log_n > LOG_TILE else []
    n_inv = pow(size, p - 2, p)
    factors = [rng.randrange(1, p) for _ in range(size)] if coset else []
    if fill == "max":
        inputs = [p - 1] * (batch * size)
        factors = [p - 1] * len(factors)
    else:
        inputs = [rng.randrange(p) for _ in range(batch * size)]

    outputs = []
    for row in range(batch):
        x = gf(inputs[row * size:(row + 1) * size])
        # galois.ntt and galois.intt are these two calls on a field they build
        # from the modulus, which is too slow at 256 bits.
        if inverse:
            y = np.fft.ifft(x, n=size, norm="backward")
            if coset:
                y = y * gf(factors)
        else:
            if coset:
                x = x * gf(factors)
            y = np.fft.fft(x, n=size)
        outputs.extend(int(value) for value in y)

    values = [p, field.mu, field.k, log_n, batch, int(inverse), int(coset), n_inv, root]
    values += table + step2 + factors + inputs + outputs
    return values


def check_galois_choice(field):
    """The smallest primitive root must be galois' own choice; checked where galois is fast."""
    reference = galois.GF(field.p)
    assert int(reference.primitive_element) == field.alpha, field.name
    x = [random.Random(field.p).randrange(field.p) for _ in range(64)]
    ours = np.fft.fft(field.gf(x))
    theirs = galois.ntt(x, modulus=field.p)
    assert [int(v) for v in ours] == [int(v) for v in theirs], field.name
    ours = np.fft.ifft(field.gf(x), norm="backward")
    theirs = galois.intt(x, modulus=field.p)
    assert [int(v) for v in ours] == [int(v) for v in theirs], field.name


def plan(rng, fields, quick):
    """(field, log_n, batch, inverse, coset, fill) of every set."""
    sets = []
    top = len(fields) - 1
    for log_n in range(5, LOG_TILE + 1):
        if log_n == LOG_TILE and quick:
            continue
        sets.append((log_n % top, log_n, 1, False, False, "random"))
        sets.append(((log_n + 3) % top, log_n, 1, True, False, "random"))
    for log_n in (5, 8, 11):
        sets.append((rng.randrange(top), log_n, 1, False, True, "random"))
        sets.append((rng.randrange(top), log_n, 1, True, True, "random"))
    sets.append((rng.randrange(top), 5, 4, False, False, "random"))
    sets.append((rng.randrange(top), 6, 3, True, True, "random"))
    sets.append((rng.randrange(top), 9, 2, False, True, "random"))
    sets.append((top, 10, 1, False, False, "max"))
    sets.append((top, 10, 1, True, False, "max"))
    sets.append((top, 12, 1, False, True, "random"))
    return sets


def plan_decomposed(fields):
    """Sets of decomposed sizes; the last field is the one just under 2^256."""
    top = len(fields) - 1
    return [
        (0, 15, 1, False, False, "random"),
        (1, 15, 1, True, False, "random"),
        (2, 15, 1, True, True, "random"),
        (3, 16, 1, False, True, "random"),
        (4, 16, 1, True, False, "random"),
        (top, 15, 1, False, False, "max"),
    ]


# One hex value a line. fields.hex and fields_decomposed.hex: count, then p,
# mu, k, the root of order 2^14, L and the root of order 2^L of each field,
# with L the two-adicity of p up to 28. set_NNN.hex: p, mu, k, log_n, batch,
# inverse, coset, n_inv, root of order N, n/2 table entries, the N Step 2
# factors in their tiled memory order (log_n above 14 only), N coset factors
# (coset sets only), batch*N inputs, batch*N outputs in natural order.
# sets.hex: count of sets.
def write_values(path, values):
    path.write_text("".join(f"{value:x}\n" for value in values))


def write_fields(path, fields):
    values = [len(fields)]
    for field in fields:
        values += [field.p, field.mu, field.k, field.root_tile, field.log_top, field.root_top]
    write_values(path, values)


def main():
    parser = argparse.ArgumentParser(description="Writes galois test vectors for the reference model check.")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default="build/vectors")
    parser.add_argument("--quick", action="store_true", help="leave out the 2^14 and decomposed sets")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    fields = [Field(GOLDILOCKS, [2, 3, 5, 17, 257, 65537], "goldilocks")]
    fields.append(random_field(rng, 64, "random_64"))
    for bits in sorted(rng.sample(range(65, 255), 4)):
        fields.append(random_field(rng, bits, f"random_{bits}"))
    fields.append(random_field(rng, 256, "random_256"))
    fields.append(field_below_top(rng))
    for field in fields[:2]:
        check_galois_choice(field)

    # Decomposed jobs up to 2^18 need that much two-adicity. These fields draw
    # from their own stream so that the on-chip fields and sets stay as they were.
    wide_rng = random.Random(args.seed + 1_000_003)
    wide = [random_field(wide_rng, 64, "wide_64", 18)]
    for bits in sorted(wide_rng.sample(range(65, 255), 3)):
        wide.append(random_field(wide_rng, bits, f"wide_{bits}", 18))
    wide.append(random_field(wide_rng, 256, "wide_256", 18))
    wide.append(field_below_top(wide_rng, 18))

    write_fields(out / "fields.hex", fields)
    write_fields(out / "fields_decomposed.hex", wide)

    sets = [(fields[f], *rest) for f, *rest in plan(rng, fields, args.quick)]
    if not args.quick:
        sets += [(wide[f], *rest) for f, *rest in plan_decomposed(wide)]
    for index, (field, log_n, batch, inverse, coset, fill) in enumerate(sets):
        values = make_set(rng, field, log_n, batch, inverse, coset, fill)
        write_values(out / f"set_{index:03d}.hex", values)
        kind = ("inverse" if inverse else "forward") + (" coset" if coset else "")
        print(f"set {index:3d}: {field.name:<12} {field.k:3d} bits  N = 2^{log_n:<2d} batch {batch} "
              f"{kind} {fill}")
    write_values(out / "sets.hex", [len(sets)])
    print(f"{len(fields)} + {len(wide)} fields, {len(sets)} sets in {out} (seed {args.seed})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
