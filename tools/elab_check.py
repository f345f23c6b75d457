#!/usr/bin/env python3
# =============================================================================
# elab_check.py : elaboration that fails on reads past an array end
# =============================================================================

import subprocess
import sys

# gatesyn reports a read that can pass the end of an array as SV-276, and folds
# repeats into a note of the same code, so either form fails the check.
PAST_END = "[SV-276]"


def main():
    command = sys.argv[1:]
    if not command:
        sys.exit("elab_check: no elaboration command given")
    try:
        run = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                             errors="replace")
    except FileNotFoundError as error:
        sys.exit(f"elab_check: cannot run the elaboration: {error}")

    sys.stdout.write(run.stdout)
    past_end = [line for line in run.stdout.splitlines() if PAST_END in line]

    if run.returncode != 0:
        print(f"elab_check: elaboration exited with {run.returncode}", file=sys.stderr)
        return 1
    if past_end:
        print(f"elab_check: {len(past_end)} reads past an array end (SV-276), see above",
              file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
