# The committed code tables are exactly what their generator writes
import subprocess
import sys
from pathlib import Path

GENERATOR = Path(__file__).resolve().parents[2] / "codes" / "irb_codegen.py"


def test_generator_reproduces_committed_tables():
    # The row-order search runs the planner for every step, so this takes minutes on one core
    result = subprocess.run([sys.executable, str(GENERATOR), "--check"], capture_output=True, text=True)
    assert result.returncode == 0, result.stdout + result.stderr
