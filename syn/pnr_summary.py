"""Table of layout results, one row per flow variant, from the OpenROAD flow's logs and reports.

usage: pnr_summary.py WORK_HOME BUILD:TOP:STAGE ...
Exits 1 when a row is missing, not at its stage, or fails a check.
"""
import json
import re
import sys
from pathlib import Path

def read_logs(logs):
    seconds = 0.0
    peak = 0
    reached = None
    # the flow numbers its steps, so name order is run order
    for log in sorted(logs.glob("[0-9]_*.log")):
        step = log.stem
        text = log.read_text(errors="replace")
        for m in re.finditer(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB", text):
            hours, minutes, secs, kb = m.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak = max(peak, int(kb))
        if "Elapsed time:" in text:
            reached = step
    return reached, seconds, peak


def read_metrics(logs):
    metrics = {}
    for path in sorted(logs.glob("[0-9]_*.json")):
        metrics.update(json.loads(path.read_text()))
    return metrics


def design(metrics, stage, key):
    return metrics.get(f"{stage}__design__instance__{key}")


def main():
    work = Path(sys.argv[1])
    status = 0
    print(f"{'build':9s} {'top':22s} {'stage':9s} {'cells':>8s} {'area um2':>9s} {'util':>5s} {'setup WC':>9s} "
          f"{'TNS WC':>9s} {'hold BC':>8s} {'DRC':>5s} {'minutes':>7s} {'peak GB':>7s}  result")
    for row in sys.argv[2:]:
        build, top, stage = row.split(":")
        logs = work / "logs/asap7" / f"rdm_{build}" / top
        reports = work / "reports/asap7" / f"rdm_{build}" / top
        reached, seconds, peak = read_logs(logs)
        metrics = read_metrics(logs)
        corners = {}
        if (reports / "corners.txt").exists():
            for line in (reports / "corners.txt").read_text().splitlines():
                name, value = line.split()
                corners[name] = value if name == "stage" else float(value)
        at = "finish" if corners.get("stage") == "route" else "detailedplace"
        if not corners:
            at = "globalplace" if reached and reached.startswith("3_") else "floorplan"
        cells = design(metrics, at, "count__stdcell")
        area = design(metrics, at, "area")
        util = design(metrics, at, "utilization")
        drc = metrics.get("detailedroute__route__drc_errors")
        problems = []
        if corners.get("stage") != ("route" if stage == "finish" else "place"):
            problems.append(f"stopped after {reached or 'nothing'}")
        for name in ("setup_wns_wc", "hold_wns_bc", "setup_wns_bc", "hold_wns_wc"):
            value = corners.get(name)
            if value is None and corners:
                problems.append(f"no {name}")
            elif value is not None and value < 0:
                problems.append(f"{name} {value:.1f}")
        if stage == "finish" and drc != 0:
            problems.append(f"DRC {drc}")
        if stage == "place" and not problems:
            problems.append("not routed")
        elif problems:
            status = 1

        def number(value, form):
            return "-" if value is None else format(value, form)
        print(f"{build:9s} {top:22s} {(reached or '-'):9.9s} {number(cells, '8d')} {number(area, '9.0f')} "
              f"{number(util, '5.2f')} {number(corners.get('setup_wns_wc'), '9.1f')} "
              f"{number(corners.get('setup_tns_wc'), '9.1f')} {number(corners.get('hold_wns_bc'), '8.1f')} "
              f"{number(drc, '5d')} {seconds / 60:7.1f} {peak / 2**20:7.2f}  {'; '.join(problems) or 'pass'}")
    return status


if __name__ == "__main__":
    sys.exit(main())
