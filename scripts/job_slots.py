#!/usr/bin/env python3
"""Shared CPU slots for the CI targets that run side by side."""

import argparse
import contextlib
import fcntl
import os
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
SLOTS = os.path.join(ROOT, "build", "slots")
# A child started inside a slot runs in its parent's slots and takes none
HELD = "KL_SLOTS_HELD"


def cores():
    return max(1, len(os.sched_getaffinity(0)))


def jobs():
    return int(os.environ.get("KL_JOBS", "0")) or cores()


def held():
    return int(os.environ.get(HELD, "0"))


def child_env(count, env=None):
    return dict(env if env is not None else os.environ, **{HELD: str(count), "KL_JOBS": str(count)})


def compiler_cache_env(env=None):
    """Environment that sends the C++ compiles of a Verilator build through ccache."""
    env = dict(env if env is not None else os.environ)
    if not shutil.which("ccache"):
        return env
    env["OBJCACHE"] = "ccache"
    env.setdefault("CCACHE_DIR", os.path.join(ROOT, "build", "ccache"))
    env.setdefault("CCACHE_BASEDIR", ROOT)
    # Verilator writes its headers just before the compile and includes them
    # through a precompiled header, so the default checks would never hit
    env.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros,include_file_mtime,include_file_ctime")
    return env


def _open(name):
    os.makedirs(SLOTS, exist_ok=True)
    return open(os.path.join(SLOTS, name), "w")


def _try_lock(index):
    handle = _open(f"slot{index}.lock")
    try:
        fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
        return handle
    except OSError:
        handle.close()
        return None


def _first_slot(total, urgent):
    # Waiters line up on the queue lock, so only the first of them polls the
    # slots; an urgent job polls beside it, faster, and usually wins
    queue = None
    if not urgent:
        queue = _open("queue.lock")
        fcntl.flock(queue, fcntl.LOCK_EX)
    try:
        while True:
            for index in range(total):
                handle = _try_lock(index)
                if handle:
                    return handle
            time.sleep(0.02 if urgent else 0.1)
    finally:
        if queue:
            queue.close()


@contextlib.contextmanager
def hold(want=1, urgent=False, together=False):
    """Hold at least one slot and up to want, or all wanted with together, and yield how many."""
    inherited = held()
    if inherited:
        yield max(1, min(want, inherited))
        return

    # Wait for one slot, then take more when they are free now
    total = cores()
    handles = [_first_slot(total, urgent)]
    while True:
        for index in range(total):
            if len(handles) >= want:
                break
            handle = _try_lock(index)
            if handle:
                handles.append(handle)
        if not together or len(handles) >= min(want, total):
            break
        time.sleep(0.02)
    try:
        yield len(handles)
    finally:
        for handle in handles:
            handle.close()


def main():
    parser = argparse.ArgumentParser(description="Run one command in a shared CPU slot.")
    parser.add_argument("--slots", type=int, default=1, help="slots the command would use")
    parser.add_argument("command", nargs=argparse.REMAINDER)
    args = parser.parse_args()
    command = args.command[1:] if args.command[:1] == ["--"] else args.command
    if not command:
        parser.error("no command given")
    with hold(args.slots) as count:
        return subprocess.run(command, env=child_env(count)).returncode


if __name__ == "__main__":
    sys.exit(main())
