#!/usr/bin/env python3
"""Ring generator, MISR and low-toggle selector polynomials and sequences against the galois package."""

import os
import random
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
MASK64 = (1 << 64) - 1

RING_SEEDS = [0x1, 0xFFFFFFFFFFFFFFFF, 0x8000000000000000, 0x0123456789ABCDEF, 0xB000000000000001]
RING_STEPS = 1500
JUMP_STEPS = [64, 1000, 123457, 1 << 20]
MISR_RUNS = 4
MISR_STEPS = 1500
TOGGLE_STEPS = 600
# Selector of interval 3 after 0, 1 and 2 steps, as the specification's example gives them
TOGGLE_EXAMPLE = [0x83, 0x1B, 0x36]

failures = []
passes = []


def check(condition, message):
    if condition:
        passes.append(message)
        print(f"ok    {message}")
    else:
        print(f"FAIL  {message}")
        failures.append(message)


def seq_dump_path():
    explicit = os.environ.get("SEQ_DUMP")
    if explicit:
        return Path(explicit)

    # Build the dumper on the fly when run outside make, so the check never
    # depends on a stale binary from an earlier checkout.
    build = Path(os.environ.get("UVL_BUILD", ROOT / "build")) / "model"
    build.mkdir(parents=True, exist_ok=True)
    binary = build / "seq_dump"
    sources = [ROOT / "dv/model/seq_dump.cpp", ROOT / "dv/model/uvl_datapath.cpp"]
    compiler = os.environ.get("CXX", "c++")
    subprocess.run(
        [compiler, "-std=c++17", "-O2", f"-I{ROOT / 'dv/model'}", *map(str, sources), "-o", str(binary)],
        check=True,
    )
    return binary


def run_dump(binary, args, stdin_text=None):
    result = subprocess.run(
        [str(binary), *args], input=stdin_text, capture_output=True, text=True, check=True, timeout=120
    )
    return [int(line, 16) for line in result.stdout.split()]


def main():
    try:
        import galois
    except ImportError as error:
        print(f"FAIL  galois cannot be imported ({error})")
        return 1
    print(f"galois {galois.__version__}")

    ring_poly = galois.Poly.Degrees([64, 63, 61, 60, 0])
    misr_poly = galois.Poly.Degrees([64, 4, 3, 1, 0])
    toggle_poly = galois.Poly.Degrees([8, 4, 3, 2, 0])
    x = galois.Poly.Degrees([1])

    # Polynomials
    check(ring_poly.is_irreducible() and ring_poly.is_primitive(), f"{ring_poly} is primitive")
    check(misr_poly.is_irreducible() and misr_poly.is_primitive(), f"{misr_poly} is primitive")
    check(int(ring_poly) & MASK64 == 0xB000000000000001, "ring feedback constant is p(x) mod x^64")
    check(int(misr_poly) & MASK64 == 0x000000000000001B, "MISR feedback constant is q(x) mod x^64")
    check(toggle_poly.is_irreducible() and toggle_poly.is_primitive(), f"{toggle_poly} is primitive")
    check(int(toggle_poly) & 0xFF == 0x1D, "selector feedback constant is x^8 + x^4 + x^3 + x^2 + 1 mod x^8")
    order = next(n for n in range(1, 256) if pow(x, n, toggle_poly) == galois.Poly.Int(1))
    check(order == 255, f"selector period {order}")

    binary = seq_dump_path()

    # Ring sequence, R_n = x^n * seed mod p(x)
    for seed in RING_SEEDS:
        states = run_dump(binary, ["ring", f"{seed:x}", str(RING_STEPS)])
        expected = galois.Poly.Int(seed) % ring_poly
        mismatch = None
        if len(states) != RING_STEPS + 1:
            mismatch = f"{len(states)} states"
        for n, state in enumerate(states):
            if state != int(expected):
                mismatch = f"step {n}: model {state:016x}, galois {int(expected):016x}"
                break
            expected = (expected * x) % ring_poly
        check(mismatch is None, f"ring sequence from seed {seed:016x}, {RING_STEPS} steps" +
              ("" if mismatch is None else f" ({mismatch})"))

        for steps in JUMP_STEPS:
            state = run_dump(binary, ["jump", f"{seed:x}", str(steps)])
            want = int((galois.Poly.Int(seed) * pow(x, steps, ring_poly)) % ring_poly)
            check(state == [want], f"ring state x^{steps} * {seed:016x} mod p(x)")

    # MISR sequence, M' = x * M + c mod q(x)
    generator = random.Random(20261220)
    for run in range(MISR_RUNS):
        initial = 0 if run == 0 else generator.getrandbits(64)
        inputs = [generator.getrandbits(64) for _ in range(MISR_STEPS)]
        if run == 1:
            inputs = [0] * MISR_STEPS
        states = run_dump(binary, ["misr", f"{initial:x}"], "".join(f"{c:016x}\n" for c in inputs))
        expected = galois.Poly.Int(initial)
        mismatch = None
        if len(states) != MISR_STEPS:
            mismatch = f"{len(states)} states"
        else:
            for n, (c, state) in enumerate(zip(inputs, states)):
                expected = (expected * x + galois.Poly.Int(c)) % misr_poly
                if state != int(expected):
                    mismatch = f"step {n}: model {state:016x}, galois {int(expected):016x}"
                    break
        check(mismatch is None, f"MISR recurrence from {initial:016x}, {MISR_STEPS} inputs" +
              ("" if mismatch is None else f" ({mismatch})"))

    # Low-toggle selector, S_p = x^p * (0x80 | i) mod the selector polynomial
    for interval in range(16):
        states = run_dump(binary, ["toggle", str(interval), str(TOGGLE_STEPS)])
        expected = galois.Poly.Int(0x80 | interval) % toggle_poly
        mismatch = None
        if len(states) != TOGGLE_STEPS + 1:
            mismatch = f"{len(states)} states"
        for p, state in enumerate(states):
            if mismatch is not None:
                break
            if state != int(expected):
                mismatch = f"pattern {p}: model {state:02x}, galois {int(expected):02x}"
            expected = (expected * x) % toggle_poly
        check(mismatch is None, f"selector sequence of interval {interval}, {TOGGLE_STEPS} patterns" +
              ("" if mismatch is None else f" ({mismatch})"))
        if interval == 3:
            first = [int((galois.Poly.Int(0x83) * pow(x, p, toggle_poly)) % toggle_poly) for p in range(3)]
            check(first == TOGGLE_EXAMPLE and states[:3] == TOGGLE_EXAMPLE,
                  f"selector of interval 3 starts {', '.join(f'0x{v:02X}' for v in first)}")

    print(f"{len(passes)} passed, {len(failures)} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
