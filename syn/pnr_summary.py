#!/usr/bin/env python3
# ============================================================================
# pnr_summary.py : block table of a make pnr run
# ============================================================================

import hashlib
import json
import re
import subprocess
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
TIMING = ("wns", "tns", "hold_wns", "hold_tns", "reset_wns", "reset_hold_wns")
KEYS = {"cells", "flops", "cell_area", "macros", "macro_area", "violations",
        "hold_violations", "blackboxes", "io_reference"} | set(TIMING)


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"no {path}")
    return path.read_text()


def number(text, what):
    if not re.fullmatch(r"-?[0-9]+(\.[0-9]+)?", text or ""):
        raise Missing(f"unparsed {what}: {text!r}")
    return float(text)


def figures(path):
    fig = {}
    for line in read(path).splitlines():
        if line.strip():
            key, _, value = line.partition(" ")
            if key not in KEYS or key in fig:
                raise Missing(f"unparsed line in {path}: {line!r}")
            fig[key] = value
    out = {"cells": number(fig.get("cells"), f"cells in {path}"),
           "cell_area": number(fig.get("cell_area"), f"cell_area in {path}")}
    # A cell without a liberty model is not timed
    if fig.get("blackboxes", "").split()[:1] != ["0"]:
        raise Missing(f"unlinked cells in {path}: {fig.get('blackboxes')!r}")
    for key in TIMING:
        value = fig.get(key, "").strip()
        # A block without a reset port has no reset paths
        out[key] = None if key.startswith("reset") and value == "none" else \
            number(value, f"{key} in {path}")
    return out


def metric(path, key):
    data = json.loads(read(path))
    if key not in data:
        raise Missing(f"no {key} in {path}")
    return number(str(data[key]), f"{key} in {path}")


# Signal nets with two or more connections and no routed wire
def unrouted(path):
    text = read(path)
    nets = re.search(r"^NETS \d+ ;(.*?)^END NETS", text, re.S | re.M)
    if not nets:
        raise Missing(f"no NETS section in {path}")
    count = 0
    for net in nets.group(1).split(";"):
        if net.strip() and len(re.findall(r"\(\s*\S+\s+\S+\s*\)", net)) > 1 \
                and not re.search(r"\+ (ROUTED|FIXED|COVER)", net):
            count += 1
    return count


def flow_digest(files, block, read_file):
    text = b"".join(read_file(f) for f in files)
    lines = [t for t in read_file(sys.argv[1]).decode().splitlines()
             if t.split()[:1] == [block]]
    return hashlib.sha256(text + "".join(t + "\n" for t in lines).encode()) \
        .hexdigest()[:16]


# A run made before the flow hash was recorded is compared at its revision
def recorded_flow(run, files, block):
    path = run / "flow_hash"
    if path.is_file():
        return path.read_text().strip()
    revision = read(run / "revision").strip()
    if revision.endswith("-dirty"):
        raise Missing(f"no flow_hash in {run} and revision {revision} is not clean")

    def at_revision(name):
        return subprocess.run(["git", "show", f"{revision}:{name}"], check=True,
                              capture_output=True).stdout
    try:
        return flow_digest(files, block, at_revision)
    except subprocess.CalledProcessError as error:
        raise Missing(f"no flow_hash in {run} and no revision {revision}") from error


def row(block, line, run, flow):
    # A top given as unit.instance is laid out under the block's name
    top = block if "." in line[2] else line[2]
    base = Path("asap7") / top / "base"
    status = read(run / "status").strip()
    if status != "done":
        raise Missing(f"flow status {status}, see {run}/flow.log")
    sources = read(run / "sources").split()
    digest = hashlib.sha256(b"".join(Path(f).read_bytes() for f in sources))
    stale_rtl = digest.hexdigest()[:16] != read(run / "rtl_hash").strip()
    stale_flow = recorded_flow(run, flow, block) != \
        flow_digest(flow, block, lambda f: Path(f).read_bytes())
    stale = stale_rtl or stale_flow
    corner = {c: figures(run / f"sta_{c}" / "figures.txt") for c in CORNERS}
    util = metric(run / "logs" / base / "6_report.json",
                  "finish__design__instance__utilization")
    drc = metric(run / "logs" / base / "5_2_route.json",
                 "detailedroute__route__drc_errors")
    open_nets = unrouted(run / "results" / base / "6_final.def")
    slacks = [v for c in CORNERS for k, v in corner[c].items()
              if k in TIMING and v is not None]
    failed = stale or drc > 0 or open_nets > 0 or min(slacks) < 0
    result = "stale rtl" if stale_rtl else "stale flow" if stale_flow else \
        "fail" if failed else "pass"
    wc, bc = corner["WC"], corner["BC"]
    reset = [corner[c][k] for c in CORNERS for k in ("reset_wns", "reset_hold_wns")]
    reset = "none" if None in reset else f"{min(reset):.0f}"
    cells = f"{wc['cells']:,.0f}"
    print(f"{block:<22} {line[1]:<6} {cells:>8} {wc['cell_area']:>9.0f} {util * 100:>5.1f} "
          + " ".join(f"{c[k]:>7.1f}" for c in (wc, bc) for k in TIMING[:4])
          + f" {reset:>6} {open_nets:>5} {drc:>5.0f} "
          + f"{read(run / 'revision').strip():<12} {result}")
    return not failed


def main():
    blocks = {}
    for text in Path(sys.argv[1]).read_text().splitlines():
        if text.strip() and not text.startswith("#"):
            fields = text.split()
            blocks[fields[0]] = fields
    print(f"{'block':<22} {'build':<6} {'cells':>8} {'um2':>9} {'util':>5} "
          + " ".join(f"{c + ' ' + k:>7}" for c in CORNERS for k in ("wns", "tns", "hwns", "htns"))
          + f" {'reset':>6} {'open':>5} {'drc':>5} {'revision':<12} result")
    ok = True
    flow = sys.argv[3].split()
    for block in sys.argv[4:]:
        try:
            ok &= row(block, blocks[block], Path(sys.argv[2]) / block, flow)
        except (Missing, KeyError, OSError, ValueError, IndexError) as error:
            print(f"{block:<22} failed: {error}")
            ok = False
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
