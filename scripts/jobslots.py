#!/usr/bin/env python3
# ============================================================================
# jobslots.py : job slots shared by the runners of one check
# ============================================================================
"""Job slots shared by every runner that `make check` starts side by side.

JOB_SLOTS names a folder of lock files, one per slot. Each simulation, proof
or compile takes a slot for as long as it runs, so the runners together never
run more jobs than there are slots. Without JOB_SLOTS every call is free and a
runner keeps to its own --jobs.

Run as a program, it makes the folder (`jobslots.py --create FOLDER COUNT`) or
holds one slot while it runs a command (`jobslots.py [--first] COMMAND...`).
"""

import contextlib
import fcntl
import os
import random
import subprocess
import sys
import threading
import time
from pathlib import Path

POLL_SECONDS = 0.1
FIRST_POLL_SECONDS = 0.05


def folder():
    name = os.environ.get("JOB_SLOTS")
    return Path(name) if name else None


def create(path, count):
    """Make a folder of count slots; an older folder is replaced."""
    path = Path(path)
    path.mkdir(parents=True, exist_ok=True)
    for stale in path.iterdir():
        stale.unlink()
    for number in range(count):
        (path / f"slot.{number}").touch()


def _alive(marker):
    """False for the marker of a process that has ended; such a marker is removed."""
    try:
        os.kill(int(marker.name.split(".")[-2]), 0)
        return True
    except (ProcessLookupError, ValueError):
        marker.unlink(missing_ok=True)
        return False
    except PermissionError:
        return True


def _waiting_first(path):
    """True while a runner with precedence waits for a slot."""
    return any(_alive(marker) for marker in path.glob("first.*"))


def _queue(path):
    return sorted(marker.name for marker in path.glob("wait.*") if _alive(marker))


def _try_take(path):
    for slot in sorted(path.glob("slot.*"), key=lambda _: random.random()):
        handle = open(slot, "a")
        try:
            fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
            return handle
        except BlockingIOError:
            handle.close()
    return None


def take(count=1, first=False):
    """Wait for one slot, then take up to count-1 more that nobody waits for.

    Waiters are served in the order they came, so that a runner that gives a
    slot back and asks again at once does not keep it from the others. A
    runner with first set goes ahead of all of them. Returns the held
    handles, or an empty list where no folder is set.
    """
    path = folder()
    if path is None or not path.is_dir():
        return []
    if first:
        marker = path / f"first.{os.getpid()}.{threading.get_ident()}"
    else:
        marker = path / f"wait.{time.time_ns():020d}.{os.getpid()}.{threading.get_ident()}"
    marker.touch()
    try:
        while True:
            if first or (not _waiting_first(path) and _queue(path)[:1] == [marker.name]):
                handle = _try_take(path)
                if handle:
                    break
            time.sleep(FIRST_POLL_SECONDS if first else POLL_SECONDS)
    finally:
        marker.unlink(missing_ok=True)
    held = [handle]
    while len(held) < count and not _waiting_first(path) and not _queue(path):
        handle = _try_take(path)
        if handle is None:
            break
        held.append(handle)
    return held


def give(held):
    for handle in held:
        fcntl.flock(handle, fcntl.LOCK_UN)
        handle.close()


@contextlib.contextmanager
def slots(count=1, first=False):
    """Hold between one and count slots; yields how many were taken (0 when free)."""
    held = take(count, first)
    try:
        yield len(held)
    finally:
        give(held)


def main():
    arguments = sys.argv[1:]
    if arguments[:1] == ["--create"]:
        if len(arguments) != 3 or not arguments[2].isdigit() or int(arguments[2]) < 1:
            sys.exit("jobslots: --create takes a folder and a count of one or more")
        create(arguments[1], int(arguments[2]))
        return 0
    first = bool(arguments) and arguments[0] == "--first"
    if first:
        arguments = arguments[1:]
    if not arguments:
        sys.exit("jobslots: no command")
    with slots(first=first):
        return subprocess.run(arguments).returncode


if __name__ == "__main__":
    sys.exit(main())
