#!/usr/bin/env python3
"""Verilator build of a simulation binary, with the long test coroutines left unoptimized."""

import os
import subprocess
import sys

import job_slots

# GCC needs about thirteen minutes of CPU time to optimize the coroutine that
# holds every test of kl_tb, and under one minute without optimization, and a
# run spends little of its time there, so a coroutine longer than this many
# lines is compiled without optimization
LONG_COROUTINE = 20000


def long_coroutines(obj):
    """Generated files that hold a coroutine of more than LONG_COROUTINE lines."""
    found = []
    for name in sorted(os.listdir(obj)):
        if not name.endswith(".cpp") or "__Slow" in name:
            continue
        with open(os.path.join(obj, name), encoding="utf-8", errors="replace") as handle:
            start = None
            for number, line in enumerate(handle):
                if line.startswith("VlCoroutine ") and line.rstrip().endswith("{"):
                    start = number
                elif line.startswith("}") and start is not None:
                    if number - start > LONG_COROUTINE:
                        found.append(name[:-len(".cpp")])
                        break
                    start = None
    return found


def option(args, name):
    for index, arg in enumerate(args[:-1]):
        if arg in (name, "-" + name.lstrip("-"), "--" + name.lstrip("-")):
            return args[index + 1]
    return None


def build(args, cwd, env=None):
    """Verilate with args, which name -Mdir, --top-module and -j, then compile; return (code, output)."""
    obj = os.path.join(cwd, option(args, "--Mdir"))
    top = option(args, "--top-module")
    jobs = option(args, "-j") or "1"
    env = job_slots.compiler_cache_env(env)

    # Verilate only, as --binary would, and compile below
    cmd = ["verilator", "--cc", "--exe", "--main", "--timing"] + args
    result = subprocess.run(cmd, cwd=cwd, capture_output=True, text=True, env=env)
    output = result.stdout + result.stderr
    if result.returncode != 0:
        return result.returncode, output

    # Compile the longest test coroutines without optimization
    prefix = "V" + top
    slow = long_coroutines(obj)
    lines = [f"include {prefix}.mk\n"]
    for name in slow:
        lines.append(f"{name}.o: OPT_FAST :=\n")
        # A precompiled header only serves the flags it was built with
        lines.append(f"{name}.o: VK_PCH_I_FAST := -include {prefix}__pch.h\n")
    with open(os.path.join(obj, "kl_build.mk"), "w", encoding="utf-8") as handle:
        handle.writelines(lines)
    if slow:
        output += f"verilator_build: compiling {' '.join(slow)} without optimization\n"
    result = subprocess.run(["make", "-C", obj, "-f", "kl_build.mk", "-j", jobs],
                            cwd=cwd, capture_output=True, text=True, env=env)
    return result.returncode, output + result.stdout + result.stderr


def main():
    if len(sys.argv) < 2:
        print("usage: verilator_build.py VERILATOR_OPTIONS (with -Mdir, --top-module and -j)")
        return 2
    code, output = build(sys.argv[1:], os.getcwd())
    sys.stdout.write(output)
    return code


if __name__ == "__main__":
    sys.exit(main())
