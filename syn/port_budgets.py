#!/usr/bin/env python3
"""Port budgets for the sub-modules of a block that is laid out unit by unit."""

import argparse
import os
import re
import subprocess
import sys

SCRIPT_DIR = os.path.dirname(os.path.abspath(__file__))


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True, help="block whose sub-modules are laid out")
    parser.add_argument("--rtl", required=True, help="RTL file of the block")
    parser.add_argument("--units", nargs="+", required=True, help="sub-modules that get budgets")
    parser.add_argument("--synth", required=True, help="synthesis folder with <unit>/<unit>.v")
    parser.add_argument("--work", required=True, help="folder for the port timing of each unit")
    parser.add_argument("--libs", nargs="+", required=True, help="slow corner Liberty files")
    parser.add_argument("--out", default=os.path.join(SCRIPT_DIR, "budgets"))
    parser.add_argument("--sta", default="sta -no_splash -exit")
    parser.add_argument("--period", type=float, default=2500.0)
    parser.add_argument("--uncertainty", type=float, default=50.0)
    parser.add_argument("--input-max", type=float, default=1000.0)
    parser.add_argument("--output-max", type=float, default=1000.0)
    parser.add_argument("--wire-factor", type=float, default=1.2)
    parser.add_argument("--allowance", type=float, default=250.0)
    parser.add_argument("--share", type=float, default=800.0)
    parser.add_argument("--short", type=float, default=200.0)
    parser.add_argument("--margin", type=float, default=100.0)
    return parser.parse_args()


def block_wiring(rtl, top):
    """Top ports and, per instance, its module and its port-to-net map."""
    text = re.sub(r"//[^\n]*", "", open(rtl).read())
    header = re.search(r"module\s+%s\b.*?\)\s*;" % top, text, re.S)
    if not header:
        sys.exit("budget: no module %s in %s" % (top, rtl))
    top_ports = {}
    for line in header.group(0).split("\n"):
        match = re.match(r"\s*(input|output)\b.*?(\w+)\s*,?\s*$", line)
        if match:
            top_ports[match.group(2)] = match.group(1)
    instances = {}
    pattern = r"\b(ksc_\w+)\s*(?:#\s*\((?:[^()]|\([^()]*\))*\))?\s*(u_\w+)\s*\(((?:[^;])*?)\)\s*;"
    for module, name, body in re.findall(pattern, text, re.S):
        connections = {}
        for port, expression in re.findall(r"\.(\w+)\s*\(((?:[^()]|\([^()]*\))*)\)", body):
            net = connected_net(expression)
            if net:
                connections[port] = net
        instances[name] = (module, connections)
    return top_ports, instances


def connected_net(expression):
    """Net on a port: a name, one element of a per-sub-core array (the same net for each sub-core), or
    the net that a sub-core select passes on (its other choice is a constant)"""
    match = re.match(r"^\s*(\w+)\s*(?:\[\s*\w+\s*\])?\s*$", expression)
    if match:
        return match.group(1)
    match = re.match(r"^\s*\([^()]*\)\s*\?\s*(\w+)\s*:\s*'0\s*$", expression)
    if match:
        return match.group(1)
    return None


def netlist_ports(netlist):
    """Direction and width of every port of a synthesized netlist."""
    ports = {}
    for line in open(netlist):
        match = re.match(r"\s*(input|output)\s*(\[(\d+):(\d+)\])?\s*(\w+)\s*;", line)
        if match:
            ports[match.group(5)] = (match.group(1), match.group(2) is not None)
        elif re.match(r"\s*(wire|assign|[A-Za-z]\w*\s+\S+\s*\()", line) and ports:
            break
    return ports


def port_timing(args, unit):
    """Slack of each port of a unit with zero port delays, measured by syn/budget_ports.tcl."""
    netlist = os.path.join(args.synth, unit, unit + ".v")
    if not os.path.isfile(netlist):
        sys.exit("budget: no netlist %s, run make synth-unit UNIT=%s" % (netlist, unit))
    out = os.path.join(args.work, unit + ".ports")
    env = dict(os.environ, BUDGET_TOP=unit, BUDGET_NETLIST=netlist, BUDGET_OUT=out,
               BUDGET_PERIOD="%g" % args.period, BUDGET_UNCERTAINTY="%g" % args.uncertainty,
               BUDGET_LIBS=" ".join(args.libs))
    print("budget: port timing of %s" % unit, flush=True)
    log = os.path.join(args.work, unit + ".log")
    with open(log, "w") as handle:
        status = subprocess.call(args.sta.split() + [os.path.join(SCRIPT_DIR, "budget_ports.tcl")],
                                 env=env, stdout=handle, stderr=subprocess.STDOUT)
    lines = open(out).read().split("\n") if os.path.isfile(out) else []
    if status != 0 or "end" not in lines:
        sys.exit("budget: port timing of %s failed, see %s" % (unit, log))
    timing = {"out": {}, "in": {}, "thru": {}}
    for line in lines:
        fields = line.split()
        if fields and fields[0] in ("out", "in"):
            timing[fields[0]][fields[1]] = float(fields[2])
        elif fields and fields[0] == "thru":
            timing["thru"][(fields[1], fields[2])] = float(fields[3])
    return timing


def main():
    args = parse_args()
    os.makedirs(args.work, exist_ok=True)
    os.makedirs(args.out, exist_ok=True)
    limit = args.period - args.uncertainty

    # Read the wiring of the block
    top_ports, instances = block_wiring(args.rtl, args.top)
    by_module = {module: name for name, (module, _) in instances.items()}
    for unit in args.units:
        if unit not in by_module:
            sys.exit("budget: %s is not instantiated in %s" % (unit, args.top))

    # Drivers and receivers of each net of the block
    ports = {unit: netlist_ports(os.path.join(args.synth, unit, unit + ".v")) for unit in args.units}
    drivers = {}
    receivers = {}
    for name, (module, connections) in instances.items():
        for port, net in connections.items():
            if port in ("clk_i", "rst_ni"):
                continue
            output = port.endswith("_o")
            if module in ports:
                if port not in ports[module]:
                    sys.exit("budget: %s has no port %s" % (module, port))
                output = ports[module][port][0] == "output"
            (drivers if output else receivers).setdefault(net, []).append((module, port))

    # Arrival point of each net from the clock edge: inputs of the block arrive at the core's input
    # budget, outputs of the block are due at the core's output budget, and the ports of sub-modules
    # without budgets have the core's budgets on their side
    timing = {unit: port_timing(args, unit) for unit in args.units}
    scale = args.wire_factor
    fixed_arrival = {}
    fixed_due = {}
    for net, direction in top_ports.items():
        if direction == "input":
            fixed_arrival[net] = args.input_max
        else:
            fixed_due[net] = limit - args.output_max
    neighbour_in = []
    neighbour_out = []
    for net in set(drivers) | set(receivers):
        if net in top_ports:
            continue
        driver_modules = {module for module, _ in drivers.get(net, [])}
        receiver_modules = {module for module, _ in receivers.get(net, [])}
        if not driver_modules <= set(args.units):
            fixed_arrival[net] = args.input_max
            if receiver_modules & set(args.units):
                neighbour_in.append(net)
        if not receiver_modules <= set(args.units):
            fixed_due[net] = limit - args.output_max
            if driver_modules & set(args.units):
                neighbour_out.append(net)

    def net_of(unit, port):
        return instances[by_module[unit]][1][port]

    short_nets = set()

    def solve():
        early = dict(fixed_arrival)
        late = dict(fixed_due)
        changed = True
        while changed:
            changed = False
            for unit in args.units:
                unit_timing = timing[unit]
                for port, slack in unit_timing["out"].items():
                    net = net_of(unit, port)
                    value = (limit - slack) * scale + args.allowance
                    if net not in fixed_arrival and value > early.get(net, 0.0):
                        early[net] = value
                        changed = True
                for port, slack in unit_timing["in"].items():
                    net = net_of(unit, port)
                    if (limit - slack) * scale < args.short:
                        short_nets.add(net)
                    value = limit - (limit - slack) * scale - args.allowance
                    if value < late.get(net, limit):
                        late[net] = value
                        changed = True
                for (port_in, port_out), slack in unit_timing["thru"].items():
                    net_in = net_of(unit, port_in)
                    net_out = net_of(unit, port_out)
                    delay = (limit - slack) * scale + args.allowance
                    if net_out not in fixed_arrival and net_in in early and \
                            early[net_in] + delay > early.get(net_out, 0.0):
                        early[net_out] = early[net_in] + delay
                        changed = True
                    if net_out in late and \
                            late[net_out] - delay < late.get(net_in, limit):
                        late[net_in] = late[net_out] - delay
                        changed = True
        return early, late

    # Give a neighbour's net the budget that composes with the neighbour's core budget wherever the
    # unit's own side leaves the margin for it, outputs first
    composing_out = args.input_max
    composing_in = limit - args.output_max
    early, late = solve()
    for net in sorted(neighbour_out):
        if early.get(net, 0.0) <= composing_out - args.margin:
            fixed_due[net] = composing_out
    early, late = solve()
    for net in sorted(neighbour_in):
        if late.get(net, limit) >= composing_in + args.margin:
            fixed_arrival[net] = composing_in
    early, late = solve()

    # Split each net between two budgeted units at the middle of its slack. A receiver whose port
    # reaches a register or macro within the short limit is first given its share where the net has
    # room, because hold buffers at that port take the whole of its setup time.
    joined = {}
    for net in set(drivers) | set(receivers):
        driver_modules = {module for module, _ in drivers.get(net, [])}
        receiver_modules = {module for module, _ in receivers.get(net, [])}
        if net in fixed_arrival or not driver_modules or not receiver_modules & set(args.units):
            continue
        low = early.get(net, 0.0)
        high = min(late.get(net, limit), fixed_due.get(net, limit))
        if high < low:
            print("budget: net %s is short of %.1f ps, split in the middle" % (net, low - high))
        elif net in short_nets and low <= limit - args.share:
            high = min(high, limit - args.share)
        joined[net] = (low + high) / 2

    def arrival_of(net):
        return joined.get(net, fixed_arrival.get(net))

    def due_of(net):
        return joined.get(net, fixed_due.get(net))

    # Write one table per unit, with the ports whose budget is not the core's
    for unit in args.units:
        rows = []
        loose = []
        for port, (direction, bus) in sorted(ports[unit].items()):
            if port in ("clk_i", "rst_ni"):
                continue
            net = net_of(unit, port)
            if direction == "input":
                delay = arrival_of(net)
                core = args.input_max
                partner = {module for module, _ in drivers.get(net, [])}
            else:
                delay = limit - due_of(net)
                core = args.output_max
                partner = {module for module, _ in receivers.get(net, [])}
            partner_units = sorted(partner - set(args.units))
            if net not in top_ports and partner_units and abs(delay - core) < 0.05:
                loose.append("%s (%s)" % (port, ", ".join(partner_units)))
            if abs(delay - core) >= 0.05:
                rows.append((port, direction, bus, delay))
        path = os.path.join(args.out, unit + ".tcl")
        with open(path, "w") as handle:
            handle.write("# Port budgets of %s in %s, generated by syn/port_budgets.py\n" %
                         (unit, args.top))
            handle.write("# Do not edit. Delays in ps of the largest delay of each port, against "
                         "core_clk_io.\n")
            handle.write("#\n# python3 syn/port_budgets.py --top %s --rtl %s --units %s \\\n"
                         "#   --synth <folder of make synth-unit> --work <folder> --libs <SYN_SLOW_LIBS> "
                         "--wire-factor %g --allowance %g --share %g --short %g --margin %g\n" %
                         (args.top, args.rtl, " ".join(args.units), args.wire_factor, args.allowance,
                          args.share, args.short, args.margin))
            if loose:
                handle.write("#\n# Ports left at the core's budget, which with the same budget on the "
                             "other side do not\n# add up to the clock period:\n")
                for entry in loose:
                    handle.write("#   %s\n" % entry)
            handle.write("\nset port_budgets {\n")
            for port, direction, bus, delay in rows:
                handle.write("  {%s %s %s %.1f}\n" % (port, direction, "bus" if bus else "bit", delay))
            handle.write("}\n\n")
            handle.write("foreach budget $port_budgets {\n"
                         "  lassign $budget port direction width delay\n"
                         "  set pattern [expr {$width eq \"bus\" ? \"$port\\[*\\]\" : $port}]\n"
                         "  if {$direction eq \"input\"} {\n"
                         "    set_input_delay -max $delay -clock core_clk_io [get_ports $pattern]\n"
                         "  } else {\n"
                         "    set_output_delay -max $delay -clock core_clk_io [get_ports $pattern]\n"
                         "  }\n"
                         "}\n")
        print("budget: %d ports of %s in %s, %d left at the core's budget toward other units" %
              (len(rows), unit, path, len(loose)))
        for port, direction, bus, delay in rows:
            print("  %-18s %-6s %7.1f" % (port, direction, delay))


if __name__ == "__main__":
    main()
