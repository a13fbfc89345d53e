"""Flow settings and Yosys runs for the layout checks"""

import os
import subprocess

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
CONFIG = os.path.join(ROOT, "syn", "config.mk")


class FlowError(Exception):
    pass


def make_settings(variables, unit=None):
    """Variables of syn/config.mk as make evaluates them, each split into words.

    variables maps the key of each result to the make variable it reads. A unit
    sets BRY_UNIT, and an empty unit sets it empty.
    """
    rule = "bry_print_settings:\n" + "".join(
        f"\t@echo '{key}=$({name})'\n" for key, name in variables.items())
    where = "" if unit is None else f" for BRY_UNIT={unit}"
    env = {name: value for name, value in os.environ.items()
           if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEFILES")}
    command = ["make", "-s", "--no-print-directory", "-f", CONFIG, "-f", "-"]
    if unit is not None:
        command.append(f"BRY_UNIT={unit}")
    command.append("bry_print_settings")
    try:
        result = subprocess.run(command, input=rule, capture_output=True, text=True,
                                cwd=ROOT, env=env, timeout=60)
    except (OSError, subprocess.TimeoutExpired) as error:
        raise FlowError(f"make on {CONFIG}{where} did not run: {error}")
    if result.returncode != 0:
        raise FlowError(f"make on {CONFIG}{where} exited {result.returncode}: "
                        f"{result.stderr.strip()}")
    settings = {}
    for line in result.stdout.splitlines():
        key, equals, value = line.partition("=")
        if not equals or key not in variables or key in settings:
            raise FlowError(f"unparsed line from make{where}: {line}")
        settings[key] = value.split()
    if len(settings) != len(variables):
        raise FlowError(f"make printed {len(settings)} of {len(variables)} settings{where}")
    return settings


def run_yosys(script, log, timeout, what):
    """Run a Yosys script, and fail with the error lines of its log."""
    try:
        result = subprocess.run(["yosys", "-q", "-l", log, "-p", script], capture_output=True,
                                text=True, cwd=ROOT, env=dict(os.environ, TMPDIR="/tmp"),
                                timeout=timeout)
    except (OSError, subprocess.TimeoutExpired) as error:
        raise FlowError(f"{what} did not run to its end: {error}")
    if result.returncode != 0:
        lines = (result.stdout + result.stderr).splitlines()
        if os.path.exists(log):
            with open(log, errors="replace") as text:
                lines = text.read().splitlines()
        shown = [line for line in lines
                 if ": error:" in line or line.startswith(("ERROR", "Build failed"))] or lines
        shown = "\n".join(shown[-10:])
        raise FlowError(f"{what} exited {result.returncode} (log {log}):\n{shown}")
