import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))
import sq_model_lib  # noqa: E402
import test_fp  # noqa: E402

import softfloatpy as sf  # noqa: E402

PIVOT_THRESH = 0x33800000
LIMIT = 2.0 ** -12


def hermitian_pd(rng, n, cond, scale):
    z = rng.standard_normal((n, n)) + 1j * rng.standard_normal((n, n))
    q, r = np.linalg.qr(z)
    q = q * (np.diag(r) / np.abs(np.diag(r)))
    if n == 1:
        singular = np.array([1.0])
    else:
        singular = np.exp(rng.uniform(0, np.log(cond), n))
        singular[0], singular[-1] = 1.0, cond
    matrix = (q * (scale / singular)) @ q.conj().T
    matrix = (matrix + matrix.conj().T) / 2
    return matrix.astype(np.complex64)


def threshold(matrix):
    ref = max(sq_model_lib.f32_bits(matrix[i, i].real) for i in range(matrix.shape[0]))
    ref2 = test_fp.spec_mul(ref, ref)
    return test_fp.spec_mul(PIVOT_THRESH, ref2)


def python_gj(matrix, thresh):
    """Second rendering of the inversion recipe, on softfloatpy operators."""
    n = matrix.shape[0]
    words = matrix.view(np.uint32).reshape(n, n, 2)
    a = [[(int(words[i, j, 0]), int(words[i, j, 1])) for j in range(n)] for i in range(n)]
    add, sub, mul = test_fp.spec_add, test_fp.spec_sub, test_fp.spec_mul

    def mag2(x):
        return add(mul(x[0], x[0]), mul(x[1], x[1]))

    def cmul(x, y):
        return sub(mul(x[0], y[0]), mul(x[1], y[1])), add(mul(x[0], y[1]), mul(x[1], y[0]))

    def cmsub(c, x, y):
        return (sub(c[0], sub(mul(x[0], y[0]), mul(x[1], y[1]))),
                sub(c[1], add(mul(x[0], y[1]), mul(x[1], y[0]))))

    used, perm = set(), []
    for k in range(n):
        candidates = [(mag2(a[i][k]), i) for i in range(n) if i not in used]
        best = max(value for value, _ in candidates)
        r = min(i for value, i in candidates if value == best)
        perm.append(r)
        used.add(r)
        if test_fp.is_nan(best) is False and sf.f32_le(test_fp.to_sf(test_fp.flush(best)),
                                                        test_fp.to_sf(test_fp.flush(thresh))):
            return 1, None
        rr = test_fp.spec_recip(best)
        inv = (mul(a[r][k][0], rr), mul(a[r][k][1] ^ 0x80000000, rr))
        for j in range(n):
            if j != k:
                a[r][j] = cmul(a[r][j], inv)
        a[r][k] = inv
        for i in range(n):
            if i == r:
                continue
            mult = a[i][k]
            for j in range(n):
                if j != k:
                    a[i][j] = cmsub(a[i][j], mult, a[r][j])
            a[i][k] = cmsub((0, 0), mult, inv)
    step = {row: q for q, row in enumerate(perm)}
    out = np.zeros((n, n, 2), dtype=np.uint32)
    for k in range(n):
        for j in range(n):
            out[k, j] = a[perm[k]][step[j]]
    return 0, out.view(np.complex64).reshape(n, n)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--matrices", type=int, default=200)
    parser.add_argument("--exact", type=int, default=3, help="matrices per n checked bit by bit")
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()

    lib = sq_model_lib.load()
    rng = np.random.default_rng(args.seed)
    passed = failed = 0

    print(f"{'n':>3} {'max resid':>10} {'log2':>6} {'mean err':>10} {'nmse':>10} {'fail':>5}")
    for n in range(1, 17):
        residuals, mean_errors, mse = [], [], []
        failures = 0
        for _ in range(args.matrices):
            cond = rng.uniform(1, 100)
            scale = 2.0 ** rng.uniform(-12, 6)
            g = hermitian_pd(rng, n, cond, scale)
            failed_pivot, x = sq_model_lib.gj(lib, g, threshold(g))
            if failed_pivot:
                failures += 1
                continue
            g64 = g.astype(np.complex128)
            x64 = x.astype(np.complex128)
            residuals.append(np.linalg.norm(x64 @ g64 - np.eye(n)) / np.sqrt(n))
            reference = np.linalg.inv(g64)
            rms = np.sqrt(np.mean(np.abs(reference) ** 2))
            mean_errors.append(np.mean(np.abs(x64 - reference)) / rms)
            mse.append(np.mean(np.abs(x64 - reference) ** 2) / rms ** 2)
        worst = max(residuals) if residuals else float("inf")
        ok = failures == 0 and worst <= LIMIT
        print(f"{n:3d} {worst:10.3e} {np.log2(worst):6.1f} {np.mean(mean_errors):10.3e} "
              f"{np.mean(mse):10.3e} {failures:5d}")
        if ok:
            passed += 1
        else:
            failed += 1
            print(f"FAIL n={n}: residual {worst:.3e} limit {LIMIT:.3e}, {failures} pivot failures")

    # bit-exact agreement with the second rendering, on HPD and general matrices
    for n in range(1, 17):
        for index in range(args.exact):
            if index % 2 == 0:
                g = hermitian_pd(rng, n, rng.uniform(1, 100), 2.0 ** rng.uniform(-8, 4))
            else:
                g = (rng.standard_normal((n, n)) + 1j * rng.standard_normal((n, n))).astype(np.complex64)
            thresh = threshold(g) if index % 2 == 0 else 0x33800000
            model_fail, model_x = sq_model_lib.gj(lib, g, thresh)
            ref_fail, ref_x = python_gj(g, thresh)
            same = model_fail == ref_fail and (model_fail or
                                               np.array_equal(model_x.view(np.uint32), ref_x.view(np.uint32)))
            if same:
                passed += 1
            else:
                failed += 1
                print(f"FAIL exact n={n} matrix {index}: model and second rendering differ")

    # pivot failure on a singular matrix, and its zero result
    g = np.ones((4, 4), dtype=np.complex64)
    model_fail, model_x = sq_model_lib.gj(lib, g, threshold(g))
    if model_fail == 1 and not model_x.view(np.uint32).any():
        passed += 1
    else:
        failed += 1
        print("FAIL rank-one matrix not flagged")

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
