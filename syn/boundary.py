#!/usr/bin/env python3
"""Unit boundary check: input-to-output paths of each unit against the listed ones"""

import argparse
import re
import sys

# Ports that never carry a data path: the clock stops at register clock pins, and the reset is
# asserted asynchronously and released by a register of the core
EXEMPT_PORTS = {"clk_i", "rst_ni"}

MODULE = re.compile(r"^\s*module\s+(\w+)\b(.*?)\)\s*;", re.S | re.M)
PORT = re.compile(r"^\s*(input|output)\b.*?(\w+)\s*,?\s*$", re.M)
INSTANCE = re.compile(r"^\s*(ksc_\w+)\s*(?:#\s*\((?:[^()]|\([^()]*\))*\))?\s*(u_\w+)\s*\((.*?)\);", re.S | re.M)
CONNECTION = re.compile(r"\.(\w+)\s*\(([^()]*)\)")
ASSIGN = re.compile(r"^\s*assign\s+([^=]+?)\s*=\s*(.*?);", re.S | re.M)
STATEMENT = re.compile(r"^\s*([a-z][\w.\[\]]*)\s*[|&^]?=\s*(.*?);", re.S | re.M)
COMB_BLOCK = re.compile(r"\balways_comb\s+begin\b")
WORD = re.compile(r"\b(begin|end)\b")
SIGNAL = re.compile(r"\b([a-z][a-z0-9_]*)\b((?:\.[a-z]\w*|\[\w+\])*)")
NUMERIC_SELECT = re.compile(r"^(?:\.[a-z]\w*|\[[0-9]+\])*")
PATH_LINE = re.compile(r"^path (\S+) (\S+) ([0-9]+) (\S+) (\S+)$")
END_LINE = re.compile(r"^end ([0-9]+) paths over ([0-9]+) output bits$")


def fail(message):
    sys.exit(f"boundary: {message}")


def read(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError as error:
        fail(f"cannot read {path}: {error.strerror}")


def signals(expression, scope=""):
    """Signals an expression reads, each with its field and numeric index selects. A select by a genvar
    or a named constant stands for every element, so the selects stop before it."""
    found = set()
    for name, select in SIGNAL.findall(expression):
        found.add(scope + name + NUMERIC_SELECT.match(select).group(0))
    return found


def overlap(first, second):
    """Whether two signal references can share bits"""
    if first == second:
        return True
    shorter, longer = sorted((first, second), key=len)
    return longer.startswith(shorter) and longer[len(shorter)] in ".["


def comb_blocks(text):
    """Bodies of the always_comb blocks, each to its matching end"""
    bodies = []
    for start in COMB_BLOCK.finditer(text):
        depth = 0
        for word in WORD.finditer(text, start.end() - len("begin")):
            depth += 1 if word.group(1) == "begin" else -1
            if depth == 0:
                bodies.append(text[start.end():word.start()])
                break
    return bodies


def read_module(path):
    """Name, port directions, instances, assignments and combinational statements of one wiring module"""
    text = re.sub(r"//[^\n]*", "", read(path))
    header = MODULE.search(text)
    if not header:
        fail(f"{path}: no module")
    module = header.group(1)
    scope = module + ":"
    directions = {port: direction for direction, port in PORT.findall(header.group(2))}
    if not directions:
        fail(f"{path}: module {module} has no ports")
    instances = {}
    for child, name, body in INSTANCE.findall(text):
        ports = {port: signals(expression, scope) for port, expression in CONNECTION.findall(body)}
        if not ports:
            fail(f"{path}: instance {name} of {child} has no named port connections")
        instances[child] = ports
    assigns = []
    for target, expression in ASSIGN.findall(text):
        assigns.append((signals(target, scope), signals(expression, scope)))
    for body in comb_blocks(text):
        for target, expression in STATEMENT.findall(body):
            assigns.append((signals(target, scope), signals(expression, scope)))
    return module, directions, instances, assigns


def read_core(paths):
    """Unit instances with the signals on each port, and the assignments of the wiring modules. The
    first file is the top, and an instance of another of the files is joined to that module's ports."""
    modules = [read_module(path) for path in paths]
    instances = {}
    assigns = []
    wiring = {module: directions for module, directions, _, _ in modules}
    for module, directions, children, module_assigns in modules:
        assigns.extend(module_assigns)
        for child, ports in children.items():
            if child not in wiring:
                instances[child] = ports
                continue
            for port, connected in ports.items():
                if port not in wiring[child]:
                    fail(f"{module} connects port {port}, which {child} does not have")
                inner = {f"{child}:{port}"}
                if wiring[child][port] == "input":
                    assigns.append((inner, connected))
                else:
                    assigns.append((connected, inner))
    return instances, assigns


def reaches(driven, assigns):
    """Every signal that the given signals drive through the core's own assignments"""
    found = set(driven)
    changed = True
    while changed:
        changed = False
        for targets, sources in assigns:
            if targets <= found:
                continue
            if any(overlap(source, signal) for source in sources for signal in found):
                found |= targets
                changed = True
    return found


def read_paths(path, unit):
    """Paths of one unit from its report, or None where the report is missing or incomplete"""
    try:
        lines = read_lines(path)
    except OSError:
        return None, "no report"
    if not lines or lines[0] != f"unit {unit}":
        return None, "report names another unit"
    paths = {}
    for line in lines[1:]:
        if line.startswith("ports "):
            continue
        match = PATH_LINE.match(line)
        if match:
            source, sink, bits, first_source, first_sink = match.groups()
            paths[(source, sink)] = (int(bits), first_source, first_sink)
            continue
        match = END_LINE.match(line)
        if match and int(match.group(1)) == len(paths) and line == lines[-1]:
            return paths, None
        return None, f"unparsed line: {line}"
    return None, "report ends early"


def read_lines(path):
    with open(path) as handle:
        return [line.rstrip("\n") for line in handle if line.strip()]


def read_table(path, header):
    """Rows of the list-table under the Unit boundaries heading whose header row is the given one"""
    text = read(path)
    section = re.search(r"^Unit boundaries\n-+\n(.*?)(?=^\S[^\n]*\n[-=~]{3,}\n|\Z)", text, re.S | re.M)
    if not section:
        fail(f"{path}: no Unit boundaries section")
    for table in re.split(r"^\.\. list-table::", section.group(1), flags=re.M)[1:]:
        rows = []
        for line in table.splitlines()[1:]:
            if line and not line.startswith(" "):
                break
            item = re.match(r"^   (\*| ) - (.*)$", line)
            if item:
                if item.group(1) == "*":
                    rows.append([])
                rows[-1].append(item.group(2).strip())
            elif line.strip() and rows and not line.strip().startswith(":"):
                rows[-1][-1] += " " + line.strip()
        if rows and rows[0] == header:
            return [[cell.replace("``", "") for cell in row] for row in rows[1:]]
    fail(f"{path}: no table with the columns {', '.join(header)} under Unit boundaries")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--core", nargs="+", required=True, help="the top, then the wiring modules it holds")
    parser.add_argument("--doc", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--units", nargs="+", required=True)
    args = parser.parse_args()

    # Read the core's connections and the listed paths
    print(f"== boundary: paths through each unit against {args.doc}, wiring of {', '.join(args.core)}")
    instances, assigns = read_core(args.core)
    listed = {}
    errors = []
    for row in read_table(args.doc, ["Unit", "Input", "Output", "Reason"]):
        if len(row) != 4 or not row[3]:
            errors.append(f"table row {row} needs a unit, input, output and reason")
            continue
        unit, sources, sinks, reason = row
        if unit not in args.units:
            errors.append(f"table row names {unit}, which is not one of the units checked")
            continue
        sources = [port.strip() for port in sources.split(",")]
        sinks = [port.strip() for port in sinks.split(",")]
        for port in sources + sinks:
            if port not in instances.get(unit, {}):
                errors.append(f"table row names {unit} port {port}, which the core does not connect")
        for source in sources:
            for sink in sinks:
                listed[(unit, source, sink)] = reason

    # Compare each unit's paths with the table
    report = [f"{'unit':<18} {'paths':>5} {'listed':>6} {'unlisted':>8}"]
    found = {}
    reported = set()
    for unit in args.units:
        paths, problem = read_paths(f"{args.build}/{unit}.paths", unit)
        if paths is None:
            errors.append(f"{unit}: {problem}, see {args.build}/{unit}.paths and its synthesis log")
            report.append(f"{unit:<18} failed: {problem}")
            print(report[-1])
            continue
        reported.add(unit)
        unlisted = 0
        for (source, sink), (bits, first_source, first_sink) in sorted(paths.items()):
            if source in EXEMPT_PORTS:
                errors.append(f"{unit}: {source} reaches {sink} through logic ({first_source} to {first_sink})")
                unlisted += 1
                continue
            found[(unit, source, sink)] = bits
            if (unit, source, sink) not in listed:
                unlisted += 1
                errors.append(f"{unit}: {source} -> {sink} is not listed ({bits} bit pairs, for example "
                              f"{first_source} to {first_sink})")
        report.append(f"{unit:<18} {len(paths):>5} {len(paths) - unlisted:>6} {unlisted:>8}")
        print(report[-1])
        for (source, sink), (bits, first_source, first_sink) in sorted(paths.items()):
            report.append(f"    {source} -> {sink}: {bits} bit pairs, for example {first_source} to {first_sink}")

    # Rows whose path synthesis no longer shows
    for key in sorted(listed):
        if key not in found and key[0] in reported:
            report.append(f"note: listed path {key[0]} {key[1]} -> {key[2]} was not found")
            print(report[-1])

    # Two listed paths in a row cross a third boundary
    for (unit, source, sink) in sorted(listed):
        driven = reaches(instances[unit].get(sink, set()), assigns)
        for (next_unit, next_source, next_sink) in sorted(listed):
            inputs = instances[next_unit].get(next_source, set())
            if any(overlap(signal, other) for signal in driven for other in inputs):
                errors.append(f"listed paths chain: {unit} {source} -> {sink} drives {next_unit} "
                              f"{next_source} -> {next_sink}")

    report.extend(errors)
    with open(f"{args.build}/boundary.txt", "w") as handle:
        handle.write("\n".join(report) + "\n")
    for error in errors:
        print(f"  FAIL {error}")
    if errors:
        fail(f"{len(errors)} failures, report in {args.build}/boundary.txt")
    print(f"boundary: every path through a unit is listed, report in {args.build}/boundary.txt")


if __name__ == "__main__":
    main()
