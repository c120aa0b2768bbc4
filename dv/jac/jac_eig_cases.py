#!/usr/bin/env python3
"""Write the matrices of the eigensolver accuracy run for the Jacobi cluster.

The jobs are those of dv/scen/accuracy.py. Each job is one line: M, the
threshold register, the TRACE field, the M x M quantized A that the model's
covariance phase leaves in the store (row-major), and the M eigenvalues of
numpy.linalg.eigh on the same matrix, in descending order.
"""

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scen"))

import accuracy  # noqa: E402
import float_ref  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("out")
    parser.add_argument("--lib", default="build/model/libejmodel.so")
    parser.add_argument("--jobs", type=int, default=200)
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()

    model = float_ref.Model(args.lib)
    lines = []
    for thresh, result in accuracy.seeded_jobs(model, args.jobs, args.seed):
        a_in = result["a_in"].astype(int)
        m = a_in.shape[0]
        words = [m, thresh, int(a_in.trace())]
        words += [int(x) for x in a_in.reshape(-1)]
        lines.append(" ".join(str(w) for w in words) + " " +
                     " ".join(f"{w:.17g}" for w in result["w_float"]))
    with open(args.out, "w", encoding="ascii") as out:
        out.write(f"{len(lines)}\n")
        for line in lines:
            out.write(line + "\n")


if __name__ == "__main__":
    main()
