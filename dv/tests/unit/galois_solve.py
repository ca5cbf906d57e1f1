# Codewords by a field-matrix solve over H, run apart from the simulator
import json
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from irbmodel.codes import load_table  # noqa: E402
from irbmodel.gf import gf  # noqa: E402


class Parity:
    """H of a table as a galois matrix, split into its information and parity parts."""

    def __init__(self, table):
        self.field = gf(table.q)
        h = np.zeros((table.m, table.n), dtype=int)
        for row in table.rows:
            for col, coeff in zip(row.cols, row.h):
                h[row.row, col] = coeff
        self.h = self.field(h)
        self.info_part = self.h[:, :table.k]
        self.parity_part = self.h[:, table.k:]

    def codeword(self, info):
        u = self.field(np.array(info, dtype=int))
        parity = np.linalg.solve(self.parity_part, self.info_part @ u)
        return [int(x) for x in u] + [int(x) for x in parity]

    def syndrome_zero(self, codeword):
        return not np.any(self.h @ self.field(np.array(codeword, dtype=int)))


def solve(requests):
    """requests: [{"code": name, "info": [K symbols]}]; answers codeword and H v^T = 0 for each."""
    parities = {}
    answers = []
    for request in requests:
        name = request["code"]
        if name not in parities:
            parities[name] = Parity(load_table(ROOT / "dv" / "codes" / f"{name}.json"))
        parity = parities[name]
        codeword = parity.codeword(request["info"])
        answers.append({"codeword": codeword, "syndrome_zero": parity.syndrome_zero(codeword)})
    return answers


if __name__ == "__main__":
    json.dump(solve(json.load(sys.stdin)), sys.stdout)
