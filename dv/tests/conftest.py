# Test shards: make runs a long test group as several pytest processes, each taking every N-th test
import os
import re
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
SHARD_DIR = ROOT / "build" / "coverage" / "shards"
SHARD_KEY = pytest.StashKey[tuple]()


def pytest_addoption(parser):
    parser.addoption("--shard", metavar="K/N",
                     help="run only shard K of N: the tests whose place in the sorted selection is K - 1 modulo N")
    parser.addoption("--shard-name", metavar="GROUP",
                     help="with coverage on, record the shard's tests and outcome in build/coverage/shards/GROUP.K-of-N.txt")


def shard_of(text):
    match = re.fullmatch(r"(\d+)/(\d+)", text or "")
    if not match or not 1 <= int(match[1]) <= int(match[2]):
        raise pytest.UsageError(f"--shard takes K/N with 1 <= K <= N, not {text!r}")
    return int(match[1]), int(match[2])


# After -k and -m have deselected, so that the shards split exactly the group's own tests
@pytest.hookimpl(trylast=True)
def pytest_collection_modifyitems(config, items):
    option = config.getoption("--shard")
    if option is None:
        return
    index, count = shard_of(option)
    ordered = sorted(items, key=lambda item: item.nodeid)
    keep = [item for place, item in enumerate(ordered) if place % count == index - 1]
    dropped = [item for item in items if item not in keep]
    if dropped:
        config.hook.pytest_deselected(items=dropped)
    items[:] = keep

    config.stash[SHARD_KEY] = (index, count, len(ordered), [item.nodeid for item in keep])


# With coverage on, a shard records its tests and its outcome when it ends, and the coverage report
# checks that every shard of the group ended and passed

def pytest_sessionfinish(session, exitstatus):
    name = session.config.getoption("--shard-name")
    shard = session.config.stash.get(SHARD_KEY, None)
    if not name or shard is None or os.environ.get("IRB_COVERAGE", "0") in ("", "0"):
        return
    index, count, total, tests = shard
    SHARD_DIR.mkdir(parents=True, exist_ok=True)
    lines = [f"tests {total}", f"status {int(exitstatus)}", *tests]
    (SHARD_DIR / f"{name}.{index}-of-{count}.txt").write_text("\n".join(lines) + "\n")
