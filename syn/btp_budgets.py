#!/usr/bin/env python3
# =============================================================================
# btp_budgets.py : port-delay budgets of the layout units
# =============================================================================

import argparse
import collections
import json
import math
import pathlib
import re
import sys

# Layout units by RTL module
UNITS = {
    "btp_framer":        "framer",
    "btp_history":       "history",
    "btp_readout":       "readout",
    "btp_peak_energy":   "peak",
    "btp_fir_feed":      "fir_feed",
    "btp_fir_engine":    "fir_engine",
    "btp_ingress_front": "ingress_front",
    "btp_ingress_lane":  "ingress_lane",
    "btp_ctrl_apb":      "ctrl_apb",
    "btp_ctrl_regs":     "ctrl_regs",
    "btp_ctrl_tile":     "ctrl_tile",
    "btp_status_regs":   "status_regs",
    "btp_ctrl_windows":  "ctrl_windows",
    "btp_xing_timer":    "xing_timer",
}
TOP = "top"

# Cycle, uncertainty, wire between units and the block's own port delays, ps
PERIOD      = 2272
UNCERTAINTY = 20
WIRE        = 150
TOP_INPUT   = 450
TOP_OUTPUT  = 450

# Arrival levels of unit outputs. A layout grows a path of the synthesized
# netlist by about a tenth plus its buffers, and a level keeps a small
# change in one unit from moving the budgets of the next.
LAYOUT_SCALE  = 1.1
LAYOUT_EXTRA  = 30
LEVEL_STEP    = 100
FIRST_LEVEL   = 300
FLOP_SETUP    = 40
LATCH_SETUP   = 100

# A clock gate takes its clock at the root of its own tree, about 110 ps
# ahead of the register that the port delays are taken from, and needs
# about 66 ps of setup at the slow corner.
GATE_SETUP    = 200

# A path through a unit also passes the unit's input and output port
# buffers, which the synthesized netlist does not have. The tile, the memory
# windows and the APB slave missed their first budgets by 60.5, 14.4 and
# 5.1 ps on such paths.
PORT_BUFFERS = 60


class BudgetError(Exception):
    pass


def bus_name(port):
    return port.replace(".", "_")


# -----------------------------------------------------------------------------
# Connectivity
# -----------------------------------------------------------------------------
def wrapper_map(netlist, unit):
    """(unit port, bit) -> flat port of the unit's layout wrapper"""
    modules = json.loads(pathlib.Path(netlist).read_text())["modules"]
    wrapper = modules["btp_pnr_" + unit]
    alias = {}

    def find(net):
        while alias.get(net, net) != net:
            net = alias[net]
        return net

    for cell in wrapper["cells"].values():
        if cell["type"] in ("$buf", "$pos"):
            source, sink = cell["connections"]["A"], cell["connections"]["Y"]
            for a, y in zip(source, sink):
                if isinstance(a, int) and isinstance(y, int) and find(y) != find(a):
                    alias[find(y)] = find(a)
    flat = {}
    for port, info in wrapper["ports"].items():
        for bit in info["bits"]:
            if isinstance(bit, int):
                flat[find(bit)] = port
    mapping = {}
    units = [c for c in wrapper["cells"].values() if c["type"].split("$")[0] in UNITS]
    if len(units) != 1:
        raise BudgetError(f"btp_pnr_{unit} holds {len(units)} units")
    for port, bits in units[0]["connections"].items():
        for index, bit in enumerate(bits):
            if isinstance(bit, int) and find(bit) in flat:
                mapping[(port, index)] = flat[find(bit)]
    return mapping


def port_use(modules, module_type):
    """Ports of a unit module whose bits reach a cell inside it"""
    module = modules[module_type]
    used = set()
    for cell in module["cells"].values():
        for bits in cell["connections"].values():
            used.update(b for b in bits if isinstance(b, int))
    return {port for port, info in module["ports"].items() if used & set(info["bits"])}


def connections(netlist, wrappers):
    """Driver port buses and their load port buses, from Yosys JSON kept in hierarchy"""
    modules = json.loads(pathlib.Path(netlist).read_text())["modules"]
    alias = {}
    dropped = set()

    def find(net):
        while alias.get(net, net) != net:
            net = alias[net]
        return net

    ends = collections.defaultdict(list)
    glue_edges = collections.defaultdict(set)
    glue_cells = collections.Counter()

    def walk(module, path, bitmap):
        def net(bit):
            return ("const", bit) if isinstance(bit, str) else bitmap.get(bit, (path, bit))

        for name, cell in modules[module]["cells"].items():
            kind = cell["type"].split("$")[0]
            if kind in UNITS:
                unit = UNITS[kind]
                ports = modules[cell["type"]]["ports"]
                used = port_use(modules, cell["type"])
                for port, bits in cell["connections"].items():
                    for index, bit in enumerate(bits):
                        name = port
                        if unit in wrappers:
                            name = wrappers[unit].get((port, index))
                            if name is None:
                                if port in used:
                                    dropped.add((unit, port))
                                continue
                        ends[net(bit)].append((unit, name, ports[port]["direction"]))
            elif cell["type"] in modules:
                ports = modules[cell["type"]]["ports"]
                inner = {}
                for port, bits in cell["connections"].items():
                    for index, bit in enumerate(bits):
                        inner_bit = ports[port]["bits"][index]
                        if not isinstance(inner_bit, str):
                            inner[inner_bit] = net(bit)
                walk(cell["type"], path + "/" + name, inner)
            else:
                directions = cell.get("port_directions", {})
                inputs = [net(b) for p, bits in cell["connections"].items()
                          if directions.get(p) == "input" for b in bits]
                outputs = [net(b) for p, bits in cell["connections"].items()
                           if directions.get(p) == "output" for b in bits]
                if cell["type"] in ("$buf", "$pos"):
                    for source, sink in zip(inputs, outputs):
                        if find(sink) != find(source):
                            alias[find(sink)] = find(source)
                elif cell["type"] != "$scopeinfo":
                    glue_cells[(path, cell["type"])] += 1
                    for sink in outputs:
                        glue_edges[sink].update(inputs)

    top = modules["btp_top"]
    for port, info in top["ports"].items():
        for bit in info["bits"]:
            direction = "output" if info["direction"] == "input" else "input"
            ends[("btp_top", bit)].append((TOP, port, direction))
    walk("btp_top", "btp_top", {})

    merged = collections.defaultdict(set)
    for net_id, items in ends.items():
        merged[find(net_id)].update(items)
    edges = collections.defaultdict(set)
    for sink, sources in glue_edges.items():
        edges[find(sink)].update(find(s) for s in sources if not (isinstance(s[0], str) and s[0] == "const"))

    def drivers(net_id, seen):
        found = {e[:2] for e in merged.get(net_id, ()) if e[2] == "output"}
        for source in edges.get(net_id, ()):
            if source not in seen:
                seen.add(source)
                found |= drivers(source, seen)
        return found

    result = collections.defaultdict(set)
    for net_id, items in merged.items():
        loads = {e[:2] for e in items if e[2] == "input"}
        if not loads:
            continue
        for driver in drivers(net_id, {net_id}):
            result[driver] |= loads
    return result, glue_cells, dropped


# -----------------------------------------------------------------------------
# Delays of the synthesized units
# -----------------------------------------------------------------------------
def unit_delays(folder):
    """Per unit: inputs {bus: (to_flop, to_latch, to_out, to_gate)}, outputs {bus: (from_reg, from_in)},
    through {(input bus, output bus): delay}"""
    delays = {}
    for unit in UNITS.values():
        path = pathlib.Path(folder) / f"{unit}.txt"
        if not path.is_file():
            raise BudgetError(f"no boundary delays for {unit}")
        inputs, outputs, through = {}, {}, {}
        for line in path.read_text().splitlines():
            fields = line.split()
            if fields[0] == "through" and len(fields) == 4:
                through[(fields[1], fields[2])] = float(fields[3])
                continue
            values = [None if v == "-" else float(v) for v in fields[2:]]
            if fields[0] == "in" and len(values) == 4:
                inputs[fields[1]] = values
            elif fields[0] == "out" and len(values) == 2:
                outputs[fields[1]] = values
            else:
                raise BudgetError(f"unparsed line in {path.name}: {line}")
        if not outputs:
            raise BudgetError(f"no outputs in {path.name}")
        delays[unit] = (inputs, outputs, through)
    return delays


def layout(delay):
    return 0.0 if delay is None else delay * LAYOUT_SCALE + LAYOUT_EXTRA


def level_up(arrival):
    return max(FIRST_LEVEL, int(math.ceil(arrival / LEVEL_STEP) * LEVEL_STEP))


def level_down(arrival):
    return int(math.floor(arrival / LEVEL_STEP) * LEVEL_STEP)


def through_delay(delay):
    return layout(delay) + PORT_BUFFERS


def capture_ends(to_flop, to_latch, to_gate):
    """Latest arrival at an input for each kind of element it reaches inside its unit"""
    capture = PERIOD - UNCERTAINTY
    return [(kind, capture - setup - layout(delay))
            for kind, delay, setup in (("to flop", to_flop, FLOP_SETUP),
                                       ("to latch", to_latch, LATCH_SETUP),
                                       ("to clock gate", to_gate, GATE_SETUP))
            if delay is not None]


def drivers(conn):
    drivers_of = collections.defaultdict(set)
    for driver, loads in conn.items():
        for load in loads:
            drivers_of[load].add(driver)
    return drivers_of


# -----------------------------------------------------------------------------
# Budgets
# -----------------------------------------------------------------------------
def settle(step):
    for _ in range(2 * len(UNITS) + 4):
        if not step():
            return
    raise BudgetError("budgets did not settle, a combinational loop through units?")


def estimate(delays, drivers_of, fixed_out=None):
    """Earliest arrival of every port from the synthesized delays, outputs on levels.
    fixed_out gives outputs a floor, which the estimate may only raise."""
    arrival_in, arrival_out = {}, dict(fixed_out or {})

    def step():
        changed = False
        for unit, (inputs, outputs, through) in delays.items():
            for bus in inputs:
                value = max([TOP_INPUT + WIRE] + [arrival_out.get(d, TOP_INPUT) + WIRE
                                                   for d in drivers_of.get((unit, bus), ())
                                                   if d[0] != TOP])
                if arrival_in.get((unit, bus)) != value:
                    arrival_in[(unit, bus)] = value
                    changed = True
            for bus, (from_reg, _) in outputs.items():
                value = level_up(max([layout(from_reg)]
                                     + [arrival_in[(unit, source)] + through_delay(delay)
                                        for (source, target), delay in through.items()
                                        if target == bus]))
                value = max(value, (fixed_out or {}).get((unit, bus), 0))
                if arrival_out.get((unit, bus)) != value:
                    arrival_out[(unit, bus)] = value
                    changed = True
        return changed

    settle(step)
    return arrival_in, arrival_out


def required(delays, loads_of):
    """Latest arrival of every port that still meets the cycle at every receiving flop"""
    required_in, required_out = {}, {}

    def step():
        changed = False
        for unit, (inputs, outputs, through) in delays.items():
            for bus in outputs:
                ends = []
                for load in loads_of.get((unit, bus), ()):
                    if load[0] == TOP:
                        ends.append(PERIOD - TOP_OUTPUT - WIRE)
                    elif load in required_in:
                        ends.append(required_in[load] - WIRE)
                value = min(ends, default=PERIOD - TOP_OUTPUT - WIRE)
                if required_out.get((unit, bus)) != value:
                    required_out[(unit, bus)] = value
                    changed = True
            for bus, (to_flop, to_latch, _, to_gate) in inputs.items():
                ends = [PERIOD - UNCERTAINTY]
                ends += [end for _, end in capture_ends(to_flop, to_latch, to_gate)]
                for (source, target), delay in through.items():
                    if source == bus and (unit, target) in required_out:
                        ends.append(required_out[(unit, target)] - through_delay(delay))
                value = min(ends)
                if required_in.get((unit, bus)) != value:
                    required_in[(unit, bus)] = value
                    changed = True
        return changed

    settle(step)
    return required_in, required_out


def generate(conn, delays):
    """Arrival budget of every unit port, in ps after the clock edge

    Each output starts at its estimate, then takes half of the slack left to
    its latest receiving flop, so a connection's margin is shared between the
    unit that drives it and the units behind it. The inputs then follow, and
    any output that a path through its unit pushes out is raised again.
    Returns the budgets and the estimate they started from."""
    loads_of = conn
    drivers_of = drivers(conn)

    earliest_in, earliest_out = estimate(delays, drivers_of)
    _, required_out = required(delays, loads_of)

    shared = {}
    for port, early in earliest_out.items():
        slack = required_out[port] - early
        shared[port] = max(early, level_down(early + slack / 2)) if slack > 0 else early

    # An output that drives block ports only takes the block's whole budget,
    # because no unit waits on it
    for port in shared:
        loads = loads_of.get(port, set())
        if loads and all(load[0] == TOP for load in loads):
            shared[port] = max(shared[port], PERIOD - TOP_OUTPUT - WIRE)

    arrival_in, arrival_out = estimate(delays, drivers_of, shared)
    return arrival_in, arrival_out, earliest_in, earliest_out


def feasibility(delays, arrival_in, arrival_out, conn):
    """Estimated shortfalls of the budgets against the synthesized delays"""
    problems = []
    for unit, (inputs, _, _) in delays.items():
        for bus, (to_flop, to_latch, _, to_gate) in inputs.items():
            start = arrival_in[(unit, bus)]
            for kind, end in capture_ends(to_flop, to_latch, to_gate):
                if start > end:
                    problems.append((unit, bus, kind, start - end))
    for driver, loads in conn.items():
        for load in loads:
            if load[0] == TOP and driver in arrival_out:
                late = arrival_out[driver] + WIRE - (PERIOD - TOP_OUTPUT)
                if late > 0:
                    problems.append((driver[0], driver[1], "to block output " + load[1], late))
    return problems


def write_table(path, arrival_in, arrival_out):
    lines = ["# Generated by syn/btp_budgets.py from the synthesized layout units and",
             "# the RTL connectivity. Arrival budget of each unit port in ps after the",
             "# clock edge: an input is given it as its input delay, and an output must",
             "# reach its port by it.",
             "# unit\tdirection\tport\tarrival"]
    for (unit, bus), value in sorted(arrival_in.items()):
        lines.append(f"{unit}\tin\t{bus}\t{value:.0f}")
    for (unit, bus), value in sorted(arrival_out.items()):
        lines.append(f"{unit}\tout\t{bus}\t{value:.0f}")
    pathlib.Path(path).write_text("\n".join(lines) + "\n")


def read_table(path):
    table = {}
    for line in pathlib.Path(path).read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 4 or fields[1] not in ("in", "out"):
            raise BudgetError(f"unparsed budget line: {line}")
        table[(fields[0], fields[1], fields[2])] = float(fields[3])
    return table


def check(conn, table):
    """Every connection between units fits its wire, every connected port has a budget"""
    failures = []
    checked = 0
    for driver, loads in sorted(conn.items()):
        if driver[0] == TOP:
            start = TOP_INPUT
        else:
            start = table.get((driver[0], "out", driver[1]))
            if start is None:
                failures.append(f"no budget for output {driver[0]}.{driver[1]}")
                continue
        for load in sorted(loads):
            if load[1] == "clk":
                continue
            if load[0] == TOP:
                end = PERIOD - TOP_OUTPUT
            else:
                end = table.get((load[0], "in", load[1]))
                if end is None:
                    failures.append(f"no budget for input {load[0]}.{load[1]}")
                    continue
            checked += 1
            if start + WIRE > end:
                failures.append(f"{driver[0]}.{driver[1]} at {start:.0f} ps + wire {WIRE} ps "
                                f"reaches {load[0]}.{load[1]} after its budget of {end:.0f} ps")
    return checked, failures


SDC_DELAY = re.compile(r"^set_(input|output)_delay (-?[0-9.]+) (.*) -(max|min) (.*)\[get_ports \{(.+)\}\]$")


def signoff_sdc(source, unit, table, target):
    """The flow's final SDC with every port's maximum delay taken again from the table"""
    lines = []
    ports = 0
    for line in pathlib.Path(source).read_text().splitlines():
        if line.startswith(("set_input_delay", "set_output_delay")):
            match = SDC_DELAY.match(line)
            if not match:
                raise BudgetError(f"unparsed port delay in {source}: {line}")
            kind, value, middle, bound, rest, port = match.groups()
            if bound == "max":
                bus = re.sub(r"\[[0-9]+\]$", "", port.replace("\\", ""))
                direction = "in" if kind == "input" else "out"
                arrival = table.get((unit, direction, bus))
                if arrival is None:
                    raise BudgetError(f"no port budget for {unit} {direction} {bus}")
                value = f"{arrival if kind == 'input' else PERIOD - arrival:.4f}"
                ports += 1
            line = f"set_{kind}_delay {value} {middle} -{bound} {rest}[get_ports {{{port}}}]"
        lines.append(line)
    if ports == 0:
        raise BudgetError(f"no port delays in {source}")
    pathlib.Path(target).write_text("\n".join(lines) + "\n")
    return ports


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mode", choices=["generate", "check", "sdc"])
    parser.add_argument("--netlist", help="Yosys JSON of btp_top kept in hierarchy")
    parser.add_argument("--budgets", required=True, help="budget table")
    parser.add_argument("--delays", help="folder of boundary delays per unit (generate)")
    parser.add_argument("--wrappers", nargs="*", default=[],
                        help="Yosys JSON of each layout wrapper, named btp_pnr_<unit>.json")
    parser.add_argument("--unit", help="layout unit (sdc)")
    parser.add_argument("--sdc", help="the flow's final SDC of the unit (sdc)")
    parser.add_argument("--out", help="SDC written (sdc)")
    args = parser.parse_args()
    try:
        if args.mode == "sdc":
            if not (args.unit and args.sdc and args.out):
                raise BudgetError("sdc needs --unit, --sdc and --out")
            ports = signoff_sdc(args.sdc, args.unit, read_table(args.budgets), args.out)
            print(f"BUDGET_PORTS {ports} port delays of {args.unit} from {pathlib.Path(args.budgets).name}")
            return 0
        if not args.netlist:
            raise BudgetError(f"{args.mode} needs --netlist")
        wrappers = {}
        for path in args.wrappers:
            unit = pathlib.Path(path).stem.removeprefix("btp_pnr_")
            wrappers[unit] = wrapper_map(path, unit)
        conn, glue, dropped = connections(args.netlist, wrappers)
        for unit, port in sorted(dropped):
            print(f"FAIL the layout wrapper of {unit} leaves out its port {port}")
        for (path, kind), count in sorted(glue.items()):
            print(f"glue outside the units: {path} {kind} x{count}")
        if args.mode == "generate":
            if not args.delays:
                raise BudgetError("generate needs --delays")
            delays = unit_delays(args.delays)
            arrival_in, arrival_out, early_in, early_out = generate(conn, delays)
            write_table(args.budgets, arrival_in, arrival_out)
            for unit, bus, kind, late in feasibility(delays, early_in, early_out, conn):
                print(f"estimate short: {unit}.{bus} {kind} by {late:.0f} ps")
        table = read_table(args.budgets)
        checked, failures = check(conn, table)
        for failure in failures:
            print("FAIL", failure)
        print(f"BUDGET_CONNECTIONS {checked} checked, {len(failures)} failed")
        return 1 if failures or dropped or checked == 0 else 0
    except (BudgetError, OSError, KeyError, ValueError) as error:
        print(f"FAIL {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
