"""Writes the stimulus and the expected records of one top-level test."""

import json
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, HERE)

from hvf_session import Session  # noqa: E402
from scenarios import SCENARIOS  # noqa: E402


def main():
    case_path, outdir = sys.argv[1], sys.argv[2]
    with open(case_path) as f:
        case = json.load(f)
    session = Session(outdir, case.get("build", "hvf"), case["seed"])
    SCENARIOS[case["scenario"]](session, case.get("params", {}))
    session.finish(dram_check=case.get("dram_check", True))
    with open(os.path.join(outdir, "plusargs.txt"), "w") as f:
        f.write("+case_dir=%s +watchdog=%d\n" % (outdir, case.get("watchdog", 3000000)))
    print("generated %s: %d script lines, %d packets, %d expected records"
          % (case["scenario"], len(session.script), len(session.packets_sent),
             len(session.block.expect)))


if __name__ == "__main__":
    main()
