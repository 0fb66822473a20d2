#!/usr/bin/env python3
# Coverage report and checks

import argparse
import collections
import pathlib
import re
import subprocess
import sys

FIELD = "\x01"
VALUE = "\x02"
COVER_INSTANCE = "u_cover"


def log(message):
    print(message, flush=True)


def parse_points(path):
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line.startswith("C "):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise SystemExit(f"error: {path}:{number}: unparsed coverage record")
        fields = {}
        for item in match.group(1).split(FIELD)[1:]:
            key, _, value = item.partition(VALUE)
            fields[key] = value
        for key in ("f", "l", "page"):
            if key not in fields:
                raise SystemExit(f"error: {path}:{number}: record without '{key}'")
        points.append((fields, int(match.group(2))))
    return points


def write_points(path, points):
    lines = ["# SystemC::Coverage-3"]
    for fields, count in points:
        key = "".join(f"{FIELD}{k}{VALUE}{v}" for k, v in fields.items())
        lines.append(f"C '{key}' {count}")
    path.write_text("\n".join(lines) + "\n")


def run(command):
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        sys.stdout.write(result.stdout + result.stderr)
        raise SystemExit(f"error: {' '.join(command[:2])} exited {result.returncode}")
    return result.stdout


def read_exclusions(path):
    exclusions = []
    covers = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        where = f"{path}:{number}"
        if text.startswith("cover:"):
            parts = text.split(None, 1)
            if len(parts) < 2:
                raise SystemExit(f"error: {where}: expected 'cover:<name> reason'")
            covers[parts[0][len("cover:"):]] = {"reason": parts[1], "where": where, "hits": 0}
            continue
        parts = text.split(None, 2)
        if len(parts) < 3 or parts[1] not in ("line", "branch", "all"):
            raise SystemExit(f"error: {where}: expected 'file:line[-line] line|branch|all reason'")
        location, kind, reason = parts
        match = re.fullmatch(r"(rtl/\S+):(\d+)(?:-(\d+))?", location)
        if not match:
            raise SystemExit(f"error: {where}: bad location '{location}'")
        first = int(match.group(2))
        last = int(match.group(3) or first)
        exclusions.append({"file": match.group(1), "first": first, "last": last, "kind": kind,
                           "reason": reason, "where": where, "hits": 0})
    return exclusions, covers


def summary_figures(text):
    figures = {}
    for kind in ("line", "branch"):
        match = re.search(rf"^\s*{kind}\s*:\s*([\d.]+)%\s*\(\s*(\d+)/\s*(\d+)\)", text, re.M)
        if not match:
            raise SystemExit(f"error: no {kind} figure in the coverage summary")
        figures[kind] = (int(match.group(2)), int(match.group(3)))
    return figures


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--line-min", type=float, required=True)
    parser.add_argument("--branch-min", type=float, required=True)
    parser.add_argument("--known", default="")
    parser.add_argument("--gaps", type=int, default=6)
    args = parser.parse_args()

    build = pathlib.Path(args.build)
    known = set(args.known.split())
    failures = []
    waived = []

    def fail(item, message):
        if item in known:
            waived.append(f"{message} (known issue {item})")
        else:
            failures.append(message)

    # Check every test run
    log("== coverage: test runs")
    data_files = []
    for test in args.tests.split():
        log_file = build / f"{test}.log"
        rc_file = build / f"{test}.rc"
        data_file = build / f"{test}.dat"
        rc = rc_file.read_text().strip() if rc_file.exists() else "missing"
        pattern = r"^\S+ PASSED\s*$" if test.startswith("unit-") else r"^TEST .* PASSED"
        passed = log_file.exists() and re.search(pattern, log_file.read_text(errors="replace"), re.M)
        if data_file.exists():
            data_files.append(str(data_file))
        if rc == "0" and passed and data_file.exists():
            log(f"  PASS {test}")
        elif not data_file.exists():
            fail(test, f"{test}: no coverage data (exit {rc}, see {log_file})")
            log(f"  FAIL {test} (no coverage data)")
        else:
            fail(test, f"{test}: test failed (exit {rc}, see {log_file})")
            log(f"  FAIL {test} (exit {rc}, coverage data kept)")
    if not data_files:
        raise SystemExit("error: no coverage data to merge")

    # Merge the runs
    merged = build / "merged.dat"
    run(["verilator_coverage", "--write", str(merged)] + data_files)
    points = parse_points(merged)
    log(f"== coverage: merged {len(data_files)} runs, {len(points)} points")

    # Fold module variants and instances into one point per source location
    exclusions, cover_exclusions = read_exclusions(pathlib.Path(args.exclusions))
    folded = collections.OrderedDict()
    excluded = []
    instances = []
    for fields, count in points:
        kind = fields["page"].split("/")[0]
        if not fields["f"].startswith("rtl/") or kind not in ("v_line", "v_branch"):
            continue
        instances.append((fields, count))
        module = fields["page"].split("/", 1)[1]
        module = module.split("__", 1)[0]
        norm = dict(fields)
        norm["page"] = f"{kind}/{module}"
        norm["h"] = module
        key = tuple(sorted(norm.items()))
        if key in folded:
            folded[key][1] += count
        else:
            folded[key] = [norm, count]
    kept = []
    for norm, count in folded.values():
        kind = norm["page"].split("/")[0][2:]
        line = int(norm["l"])
        rule = next((e for e in exclusions if e["file"] == norm["f"] and e["first"] <= line <= e["last"]
                     and e["kind"] in (kind, "all")), None)
        if rule:
            rule["hits"] += 1
            excluded.append((norm, count, rule))
        else:
            kept.append((norm, count))

    # Refuse exclusions that match nothing
    for rule in exclusions:
        if rule["hits"] == 0:
            failures.append(f"{rule['where']}: exclusion matches no coverage point")
        else:
            log(f"  excluded {rule['file']}:{rule['first']} {rule['kind']} ({rule['hits']} points): {rule['reason']}")

    # Total with the coverage tool, per variant, before and after exclusions
    everything = build / "rtl_all.dat"
    rtl = build / "rtl.dat"
    per_instance = build / "rtl_instances.dat"
    write_points(per_instance, instances)
    unfolded = summary_figures(run(["verilator_coverage", "--report", "summary", str(per_instance)]))
    write_points(everything, [(n, c) for n, c in folded.values()])
    write_points(rtl, kept)
    before = summary_figures(run(["verilator_coverage", "--report", "summary", str(everything)]))
    after = summary_figures(run(["verilator_coverage", "--report", "summary", str(rtl)]))
    annotated = build / "annotated"
    run(["verilator_coverage", "--annotate", str(annotated), "--annotate-all", str(rtl)])
    run(["verilator_coverage", "--write-info", str(build / "rtl.info"), str(rtl)])

    # Count figures per unit and per file
    units = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    files = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = collections.defaultdict(list)
    for norm, count in kept:
        kind = norm["page"].split("/")[0][2:]
        unit = norm["f"].split("/")[1]
        for table, name in ((units, unit), (files, norm["f"])):
            table[name][kind][1] += 1
            table[name][kind][0] += count > 0
        if count == 0:
            missed[norm["f"]].append((int(norm["l"]), kind, norm.get("o", "")))
    total = {k: [sum(u[k][0] for u in units.values()), sum(u[k][1] for u in units.values())]
             for k in ("line", "branch")}
    for kind in ("line", "branch"):
        if tuple(total[kind]) != after[kind]:
            raise SystemExit(f"error: {kind} points {total[kind]} differ from the tool summary {after[kind]}")

    log("== coverage: lines and branches of rtl/ per unit (instances and parameter variants folded)")
    log(f"  {'unit':<10} {'lines':>16} {'branches':>16}")
    for unit in sorted(units, key=lambda u: percent(*units[u]["line"]) + percent(*units[u]["branch"])):
        line, branch = units[unit]["line"], units[unit]["branch"]
        log(f"  {unit:<10} {percent(*line):6.1f}% {line[0]:4}/{line[1]:<4} "
            f"{percent(*branch):6.1f}% {branch[0]:4}/{branch[1]:<4}")
    log(f"  {'total':<10} {percent(*total['line']):6.1f}% {total['line'][0]:4}/{total['line'][1]:<4} "
        f"{percent(*total['branch']):6.1f}% {total['branch'][0]:4}/{total['branch'][1]:<4}")
    log(f"  without exclusions: lines {percent(*before['line']):.1f}% {before['line'][0]}/{before['line'][1]}, "
        f"branches {percent(*before['branch']):.1f}% {before['branch'][0]}/{before['branch'][1]}")
    log(f"  per module variant as the tool counts them, without exclusions: "
        f"lines {percent(*unfolded['line']):.1f}% {unfolded['line'][0]}/{unfolded['line'][1]}, "
        f"branches {percent(*unfolded['branch']):.1f}% {unfolded['branch'][0]}/{unfolded['branch'][1]}")
    log(f"  {len(excluded)} points excluded by {len(exclusions)} entries of {args.exclusions}")

    # List missed points, worst files first
    gaps = build / "gaps.txt"
    with gaps.open("w") as out:
        for name in sorted(missed, key=lambda f: -len(missed[f])):
            for line, kind, comment in sorted(set(missed[name])):
                out.write(f"{name}:{line} {kind} {comment}\n")
    log(f"== coverage: points missed, worst files first (all in {gaps}, sources in {annotated})")
    for name in sorted(missed, key=lambda f: -len(missed[f]))[:args.gaps]:
        lines = sorted(set(missed[name]))
        shown = ", ".join(f"{line} {kind}" for line, kind, _ in lines[:10])
        more = f" and {len(lines) - 10} more" if len(lines) > 10 else ""
        log(f"  {name}: {shown}{more}")

    # Check the cover points of the test plan
    cover = collections.OrderedDict()
    design = collections.OrderedDict()
    for fields, count in points:
        if not fields["page"].startswith("v_user/"):
            continue
        hier = fields.get("h", "")
        if fields["f"].startswith("dv/coverage/"):
            module = fields["page"].split("/", 1)[1]
            module = module.split("__", 1)[0]
            marker = f".{COVER_INSTANCE}."
            if marker not in hier:
                raise SystemExit(f"error: cover point {hier} is not under an instance named {COVER_INSTANCE}")
            name = f"{module.removeprefix('ksc_cover_')}.{hier.split(marker, 1)[1]}"
            if name in cover_exclusions:
                cover_exclusions[name]["hits"] += 1
                continue
            cover[name] = cover.get(name, 0) + count
        else:
            design[hier] = count
    if not cover:
        failures.append("no test-plan cover points in the coverage data")
    unhit = [name for name, count in cover.items() if count == 0]
    log(f"== coverage: test-plan cover points, {len(cover) - len(unhit)} of {len(cover)} hit")
    for name, rule in cover_exclusions.items():
        if rule["hits"] == 0:
            failures.append(f"{rule['where']}: cover exclusion {name} matches no cover point")
        else:
            log(f"  excluded {name}: {rule['reason']}")
    for name in unhit:
        fail(f"cover:{name}", f"cover point {name} not hit")
        log(f"  MISS {name}{' (known issue)' if f'cover:{name}' in known else ''}")
    (build / "cover_points.txt").write_text("".join(f"{count:10} {name}\n" for name, count in cover.items()))
    design_hit = sum(1 for count in design.values() if count)
    log(f"  design cover points (information only): {design_hit} of {len(design)} hit")
    for name, count in design.items():
        if count == 0:
            log(f"    not hit: {name}")

    # Check the targets
    log("== coverage: targets")
    for kind, minimum in (("line", args.line_min), ("branch", args.branch_min)):
        value = percent(*total[kind])
        if value < minimum:
            fail(kind, f"{kind} coverage {value:.1f}% below {minimum:.0f}%")
            log(f"  {kind}: {value:.1f}% below {minimum:.0f}%")
        else:
            log(f"  {kind}: {value:.1f}% meets {minimum:.0f}%")

    for message in waived:
        log(f"  KNOWN {message}")
    for message in failures:
        log(f"  FAIL {message}")
    if failures:
        log("== coverage: FAILED")
        return 1
    log("== coverage: PASSED" + (" with known issues" if waived else ""))
    return 0


if __name__ == "__main__":
    sys.exit(main())
