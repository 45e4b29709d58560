#!/usr/bin/env python3
# =============================================================================
# require_reset.py : fail a passed reset run that missed its port traffic
# =============================================================================
"""Usage: require_reset.py PORTS [first] NAME TEST_DIR

PORTS is a comma-separated list of the ports (dis, axi, ptw, res, ret, bred,
csr) that must carry traffic when the reset during the run is asserted, as
the RESET_TRAFFIC line of the reset checker gives them. With "first", the
RESET_FIRST line must show the start redirect, a control-register request
that is refused, and the dispatch and region-status readies high in the first
cycle after that reset. A run that passed without meeting these tested less than it names, so
its result is turned into a failure.
"""

import pathlib
import re
import sys

# The L2 and walker models keep their ready low in that cycle, so only the
# back end's readies are required high
FIRST = {"bred": "1", "csr_req": "1", "csr_ready": "0", "dis_ready": "1", "rgn_ready": "1"}


def fields(log, tag):
    found = re.search(rf"^{tag} (.*)$", log, re.M)
    if not found:
        return None
    return dict(item.split("=", 1) for item in found.group(1).split())


def check(log, ports, first):
    traffic = fields(log, "RESET_TRAFFIC")
    if traffic is None:
        return "no reset during the run"
    idle = [port for port in ports if traffic.get(port) != "1"]
    if idle:
        return f"reset at cycle {traffic.get('cycle')} with no traffic on {', '.join(idle)}"
    if first:
        seen = fields(log, "RESET_FIRST")
        if seen is None:
            return "no RESET_FIRST line"
        wrong = [f"{name}={seen.get(name)}" for name, value in FIRST.items() if seen.get(name) != value]
        if wrong:
            return f"first cycle after reset has {' '.join(wrong)}"
    return ""


def main():
    name = sys.argv[-2]
    folder = pathlib.Path(sys.argv[-1])
    ports = [port for port in sys.argv[1].split(",") if port]
    first = sys.argv[2] == "first"
    result = folder / "result"
    if not result.read_text().startswith("PASS"):
        return 1
    problem = check((folder / "sim.log").read_text(errors="replace"), ports, first)
    if not problem:
        return 0
    line = f"FAIL {name}: {problem}"
    result.write_text(line + "\n")
    print(line)
    return 1


if __name__ == "__main__":
    sys.exit(main())
