#!/usr/bin/env python3
# =============================================================================
# btp_routed.py : port recordings and replays of the routed units
# =============================================================================

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys

# Instances of each layout unit in the large build, below the design instance,
# and the package parameter that counts a replicated unit's instances. A star
# stands for the generate index.
UNITS = {
    "framer": ("u_framer", None),
    "history": ("u_history", None),
    "readout": ("u_readout", None),
    "peak": ("u_peak", None),
    "fir_feed": ("u_fir.u_feed", None),
    "fir_engine": ("u_fir.g_engine[*].u_engine", "NUM_ENGINES"),
    "ingress_front": ("u_ingress.u_front", None),
    "ingress_lane": ("u_ingress.g_lane[*].u_lane", "CH_PER_BEAT"),
    "ctrl_apb": ("u_control.u_apb", None),
    "ctrl_regs": ("u_control.u_regs", None),
    "ctrl_tile": ("u_control.g_tile[*].u_tile", "NUM_CHANNELS"),
    "status_regs": ("u_control.u_status", None),
    "ctrl_windows": ("u_control.u_windows", None),
    "xing_timer": ("u_control.u_timer", None),
}

# Parents that hold wiring and a few gates around the units, by RTL path
# (the empty path is btp_top itself)
PARENTS = {"": "btp_top", "u_control": "btp_control", "u_ingress": "btp_ingress",
           "u_fir": "btp_fir_array"}

DESIGN = "btp_tb.dut"
WINDOW = "btp_tb.recorder.window"
REPLAY_TOP = "btp_routed_replay_tb"
REPLAY_INSTANCE = "u_unit"
LAYOUT_FILES = ("6_final.v", "6_final.spef", "6_final.sdc")
MANIFEST_FIELDS = ("unit", "figure", "top", "netlist", "spef", "sdc", "count")
CLOCK_PORTS = re.compile(r"^create_clock .*\[get_ports (?:\{([^}]+)\}|([^\]\s]+))\]", re.M)


def fail(text):
    raise SystemExit(f"btp_routed.py: {text}")


def write_if_changed(path, text):
    """Keeps the time of an unchanged file, so that nothing is built again."""
    if os.path.isfile(path):
        with open(path, encoding="utf-8") as handle:
            if handle.read() == text:
                return
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(text)


def path_matcher(pattern):
    """Regular expression of a unit's instance paths, a star for an index."""
    return re.compile("".join(r"\d+" if part == "*" else re.escape(part)
                              for part in re.split(r"(\*)", pattern)) + "$")


def instance_path(unit, index):
    return UNITS[unit][0].replace("*", str(index))


def read_manifest(path):
    units = []
    with open(path, encoding="utf-8") as handle:
        header = handle.readline().rstrip("\n").split("\t")
        if tuple(header) != MANIFEST_FIELDS:
            fail(f"{path}: unexpected header {header}")
        for line in handle:
            fields = line.rstrip("\n").split("\t")
            if len(fields) != len(MANIFEST_FIELDS):
                fail(f"{path}: unparsed line {line!r}")
            units.append(dict(zip(MANIFEST_FIELDS, fields)))
    return units


# -----------------------------------------------------------------------------
# Netlist and wrapper ports
# -----------------------------------------------------------------------------
NETLIST_PORT = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+?)\s*;", re.M)
WRAPPER_PORT = re.compile(r"^(input|output|inout)\s+(.*?)\s*\b(\w+)$", re.S)
INTERFACE = re.compile(r"^\s*(btp_\w+_if)\s*(?:#\s*\(.*?\)\s*)?(\w+)\s*\(\s*\)\s*;", re.S | re.M)
ASSIGN = re.compile(r"^\s*assign\s+(.*?)\s*=\s*(.*?)\s*;", re.S | re.M)
INSTANCE = re.compile(r"^\s*(btp_\w+)\s+(\w+)\s*\((.*?)\)\s*;", re.S | re.M)
CONNECTION = re.compile(r"\.(\w+)\s*\(\s*([^()]*?)\s*\)")


def netlist_ports(path, top):
    """Direction and width of every port of the routed top, in file order."""
    text = open(path, encoding="utf-8").read()
    start = re.search(rf"^module\s+{re.escape(top)}\b", text, re.M)
    if not start:
        fail(f"{path}: no module {top}")
    end = text.index("endmodule", start.end())
    ports = {}
    for direction, high, low, name in NETLIST_PORT.findall(text[start.end():end]):
        if direction == "inout":
            fail(f"{path}: inout port {name}")
        ports[name.lstrip("\\")] = (direction, int(high) - int(low) + 1 if high else 1)
    if not ports:
        fail(f"{path}: {top} without ports")
    return ports, text[start.end():end]


def balanced(text, start):
    """Text inside the parenthesis that opens at start, and the index after it."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return text[start + 1:index], index + 1
    fail("unbalanced parenthesis")


def split_top(text):
    """Comma-separated items outside any bracket or parenthesis."""
    items, depth, current = [], 0, ""
    for char in text:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        if char == "," and depth == 0:
            items.append(current.strip())
            current = ""
        else:
            current += char
    if current.strip():
        items.append(current.strip())
    return items


def read_wrapper(path):
    text = re.sub(r"//[^\n]*", "", open(path, encoding="utf-8").read())
    header = re.search(r"\bmodule\s+\w+\s*(?:import\s+[\w:*]+\s*;)?\s*", text)
    if not header:
        fail(f"{path}: no module header")
    position = header.end()
    if text.startswith("#", position):
        _, position = balanced(text, text.index("(", position))
    port_text, body_start = balanced(text, text.index("(", position))

    ports = {}
    for item in split_top(port_text):
        found = WRAPPER_PORT.match(" ".join(item.split()))
        if not found:
            fail(f"{path}: unparsed port {item!r}")
        ports[found.group(3)] = found.group(1)

    body = text[body_start:]
    interfaces = {name for _, name in INTERFACE.findall(body)}
    assigns = [(" ".join(left.split()), " ".join(right.split()))
               for left, right in ASSIGN.findall(body)]
    units = [found for found in INSTANCE.findall(body) if not found[0].endswith("_if")]
    if len(units) != 1:
        fail(f"{path}: {len(units)} unit instances, expected one")
    _, instance, connection_text = units[0]
    return {"instance": instance, "ports": ports, "interfaces": interfaces, "assigns": assigns,
            "connections": CONNECTION.findall(connection_text)}


def port_map(wrapper_path, ports, clocks):
    """(direction, flat ports, RTL expression) of each recorded signal group.

    Without a wrapper every port of the routed netlist is a port of the RTL
    module under the same name. A wrapper's assigns pair each flat port with
    an interface field of the unit, and the other flat ports pass straight
    through to a port of the unit.
    """
    groups = []
    if wrapper_path is None:
        for name, (direction, _) in ports.items():
            if name not in clocks:
                groups.append((direction, [name], [name]))
        return groups

    wrapper = read_wrapper(wrapper_path)
    renames = {}
    for port, expression in wrapper["connections"]:
        interface = re.fullmatch(r"(\w+)\.(\w+)", expression)
        if interface and interface.group(1) in wrapper["interfaces"]:
            renames[interface.group(1)] = port
        elif expression in wrapper["ports"]:
            if expression not in clocks:
                groups.append((wrapper["ports"][expression], [expression], [port]))
        else:
            fail(f"{wrapper_path}: unsupported connection .{port}({expression})")

    def rtl(expression):
        for old, new in renames.items():
            expression = re.sub(rf"\b{old}\.", f"{new}.", expression)
        inner = re.fullmatch(r"\{(.*)\}", expression)
        return split_top(inner.group(1)) if inner else [expression]

    def flat(expression):
        names = re.findall(r"\b\w+\b", expression)
        if any(name not in wrapper["ports"] for name in names):
            fail(f"{wrapper_path}: {expression} is not made of flat ports")
        return names

    # A field on the left is driven from a flat input, a flat port on the
    # left is an output of the unit
    for left, right in wrapper["assigns"]:
        if re.search(r"\b\w+\.\w+", left):
            groups.append(("input", flat(right), rtl(left)))
        else:
            groups.append(("output", flat(left), rtl(right)))

    covered = [name for _, names, _ in groups for name in names] + list(clocks)
    for name in wrapper["ports"]:
        if covered.count(name) != 1:
            fail(f"{wrapper_path}: flat port {name} mapped {covered.count(name)} times")
        if name not in ports:
            fail(f"{wrapper_path}: flat port {name} missing from the routed netlist")
    for group in groups:
        if any(ports[name][0] != group[0] for name in group[1]):
            fail(f"{wrapper_path}: direction of {group[1]} differs from the routed netlist")
    return groups


# -----------------------------------------------------------------------------
# Recorder and replay sources
# -----------------------------------------------------------------------------
def concat(items):
    return items[0] if len(items) == 1 else "{" + ", ".join(items) + "}"


def recorder_block(unit, count, groups, ports):
    """Recorder of every instance of one unit, at each falling edge."""
    pattern = UNITS[unit][0]
    path = f"{DESIGN}.{pattern.replace('*', 'index')}"
    def rtl(elements):
        return concat([f"{path}.{element}" for element in elements])

    inputs = [rtl(elements) for direction, _, elements in groups if direction == "input"]
    outputs = [rtl(elements) for direction, _, elements in groups if direction == "output"]
    widths = {direction: sum(ports[name][1] for d, names, _ in groups if d == direction
                             for name in names) for direction in ("input", "output")}
    limit = f"btp_pkg::{count}" if count else "1"
    lines = [
        "",
        f"  // {unit}",
        f"  for (genvar index = 0; index < {limit}; index++) begin : g_{unit}",
        "    integer fd = 0;",
        "",
        "    initial begin",
    ]
    for _, names, elements in groups:
        width = sum(ports[name][1] for name in names)
        lines += [
            f"      if ($bits({rtl(elements)}) != {width}) begin",
            f'        $fatal(1, "{unit}: {concat(names)} differs in width from the RTL");',
            "      end",
        ]
    lines += [
        "      if (recording) begin",
        f'        fd = $fopen($sformatf("%s/{unit}.%0d.rec", directory, index), "w");',
        f'        if (fd == 0) $fatal(1, "cannot open the recording of {unit} %0d", index);',
        "      end",
        "    end",
        "",
        "    always @(negedge btp_tb.clk) begin",
        "      if (fd != 0) begin",
        f'        $fwrite(fd, "%0d %0d %h %h\\n", btp_tb.cycle, {WINDOW},',
        f"                {concat(inputs)},",
        f"                {concat(outputs)});",
        "      end",
        "    end",
        "  end",
    ]
    return lines, widths


def recorder_text(blocks):
    lines = [
        "// " + "=" * 77,
        "// btp_routed_recorder.sv : routed unit ports, generated by btp_routed.py",
        "// " + "=" * 77,
        "",
        "// Inputs and outputs of every instance of a routed unit, sampled where",
        "// the port recorder samples the block's ports, one file per instance",
        "module btp_routed_recorder;",
        "",
        "  string directory;",
        "  bit    recording;",
        "",
        '  initial recording = $value$plusargs("routed_record=%s", directory);',
    ]
    for block in blocks:
        lines += block
    lines += ["", "endmodule", "", "bind btp_tb btp_routed_recorder u_routed_recorder ();", ""]
    return "\n".join(lines)


def replay_text(unit, top, ports, clocks, groups, widths, macros):
    """Replay of one instance's recording on the routed netlist, in Icarus."""
    inputs = [concat(names) for direction, names, _ in groups if direction == "input"]
    outputs = [concat(names) for direction, names, _ in groups if direction == "output"]
    lines = [
        "// " + "=" * 77,
        f"// btp_routed_replay_tb.v : replay of {unit}, generated by btp_routed.py",
        "// " + "=" * 77,
        "",
        "`timescale 1ns / 1ps",
        "",
        f"module {REPLAY_TOP};",
        "",
        "  localparam integer MAX_REPORTS = 10;",
        "  localparam real CLK_HALF_NS = 1.136;",
        f"  localparam integer IN_W = {widths['input']};",
        f"  localparam integer OUT_W = {widths['output']};",
        "",
        "  reg clk = 1'b0;",
        "",
        "  always #(CLK_HALF_NS) clk = !clk;",
        "",
        "  // Flat ports",
    ]
    for name, (direction, width) in ports.items():
        if name not in clocks:
            lines.append(f"  wire [{width - 1}:0] {name};")
    lines += [
        "  reg  [IN_W-1:0] inputs;",
        "  wire [OUT_W-1:0] outputs;",
        "",
        f"  assign {concat(inputs)} = inputs;",
        f"  assign outputs = {concat(outputs)};",
        "",
        f"  {top} {REPLAY_INSTANCE} (",
        ",\n".join(f"      .{name}({'clk' if name in clocks else name})" for name in ports),
        "  );",
        "",
        "  // Recorded line",
        "  integer          record_cycle;",
        "  integer          window;",
        "  reg [IN_W-1:0]   next_inputs;",
        "  reg [OUT_W-1:0]  expected;",
        "  reg [OUT_W-1:0]  known;",
        "  integer          fd;",
        "  integer          fields;",
        "  integer          lines = 0;",
        "  integer          errors = 0;",
        "  integer          window_cycles = 0;",
        "  integer          dumping = 0;",
        "  integer          load_cycle = -1;",
        "  integer          unknown_bits = 0;",
        "  integer          bit_index;",
        "  reg [8*512-1:0]  stimulus_file;",
        "  reg [8*512-1:0]  vcd_file;",
        "  reg [8*512-1:0]  image_dir;",
        "",
    ]
    lines += macro_loads(macros)
    lines += [
        "",
        "  // At every falling edge the inputs recorded there are driven, and once",
        "  // they have settled the outputs are compared with the recording. An",
        "  // unknown output bit of the netlist, a flop or RAM word not yet written,",
        "  // is left out of the comparison and counted.",
        "  initial begin",
        '    if (!$value$plusargs("stimulus=%s", stimulus_file)) $fatal(1, "+stimulus=FILE missing");',
        '    if (!$value$plusargs("vcd=%s", vcd_file)) $fatal(1, "+vcd=FILE missing");',
        '    if (!$value$plusargs("images=%s", image_dir)) image_dir = "";',
        '    if (!$value$plusargs("load_cycle=%d", load_cycle)) load_cycle = -1;',
        '    fd = $fopen(stimulus_file, "r");',
        '    if (fd == 0) $fatal(1, "cannot open %0s", stimulus_file);',
        "",
        "    forever begin",
        '      fields = $fscanf(fd, "%d %d %h %h\\n", record_cycle, window, next_inputs, expected);',
        "      if (fields <= 0) begin",
        '        if (!$feof(fd)) $fatal(1, "unparsed stimulus line after cycle %0d", record_cycle);',
        "        break;",
        "      end",
        '      if (fields != 4) $fatal(1, "stimulus line of cycle %0d has %0d fields", record_cycle, fields);',
        "      lines = lines + 1;",
        "      @(negedge clk);",
        "      if (record_cycle == load_cycle) load_images();",
        "      inputs = next_inputs;",
        "      #0.2;",
        "",
        "      known = ~(outputs ^ outputs);",
        "      if ((|((outputs ^ expected) & known)) === 1'b1) begin",
        "        errors = errors + 1;",
        "        if (errors <= MAX_REPORTS) begin",
        '          $display("ERROR cycle %0d: outputs %h, recorded %h", record_cycle, outputs, expected);',
        "        end",
        "      end",
        "",
        "      // Activity window",
        "      if (window && !dumping) begin",
        "        $dumpfile(vcd_file);",
        f"        $dumpvars(0, {REPLAY_INSTANCE});",
        "        dumping = 1;",
        "      end else if (!window && dumping == 1) begin",
        "        $dumpoff;",
        "        dumping = 2;",
        "      end",
        "      if (window) begin",
        "        window_cycles = window_cycles + 1;",
        "        for (bit_index = 0; bit_index < OUT_W; bit_index = bit_index + 1) begin",
        "          if (known[bit_index] !== 1'b1) unknown_bits = unknown_bits + 1;",
        "        end",
        "      end",
        "    end",
        "",
        "    if (errors == 0 && lines > 0 && window_cycles > 0 && dumping == 2) begin",
        f'      $display("PASS replay {unit}: %0d cycles, %0d in the window, %0d of %0d output bits unknown there",',
        "               lines, window_cycles, unknown_bits, window_cycles * OUT_W);",
        "      $finish;",
        "    end",
        f'    $display("FAIL replay {unit}: %0d mismatching cycles of %0d, %0d window cycles", errors,',
        "             lines, window_cycles);",
        "    $fatal(1);",
        "  end",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def macro_loads(macros):
    """Backdoor words of the recording, written into the routed macro models."""
    lines = ["  integer image_fd;", "", "  task load_images;", "    begin"]
    for number, (_, name) in enumerate(macros):
        lines += [
            f'      image_fd = $fopen({{image_dir, "/{number}.hex"}}, "r");',
            "      if (image_fd != 0) begin",
            "        $fclose(image_fd);",
            f'        $readmemh({{image_dir, "/{number}.hex"}}, {REPLAY_INSTANCE}.\\{name} .u_model.mem);',
            "      end",
        ]
    lines += ["    end", "  endtask"]
    return lines


def layout_files(pnr, build, unit):
    base = os.path.join(pnr, unit, "results", "asap7", f"btp_{build}_{unit}", "base")
    files = {name: os.path.join(base, name) for name in LAYOUT_FILES}
    present = [name for name, path in files.items() if os.path.isfile(path)]
    if not present:
        return None
    missing = [name for name in LAYOUT_FILES if name not in present]
    if missing:
        fail(f"{unit}: layout in {base} without {', '.join(missing)}")
    return files


def macros_of(body):
    """Macro cells and instance names of a routed top, unescaped."""
    found = re.findall(r"^\s*(fakeram\w+)\s+(\\\S+|\w+)\s*\(", body, re.M)
    return sorted((cell, name.lstrip("\\")) for cell, name in found)


def prepare(args):
    unknown = [unit for unit in args.units if unit not in UNITS]
    absent = [unit for unit in UNITS if unit not in args.units]
    if unknown or absent:
        fail(f"layout units and power units differ: unknown {unknown}, missing {absent}")
    os.makedirs(args.out, exist_ok=True)

    blocks = []
    manifest = ["\t".join(MANIFEST_FIELDS)]
    for unit in args.units:
        wrapper = os.path.join(args.wrappers, f"btp_pnr_{unit}.sv")
        wrapper = wrapper if os.path.isfile(wrapper) else None
        top = f"btp_pnr_{unit}" if wrapper else f"btp_{unit}"
        files = layout_files(args.pnr, args.build, unit)
        if files is None:
            manifest.append("\t".join((unit, "synthesized", top, "-", "-", "-", "-")))
            continue

        ports, body = netlist_ports(files["6_final.v"], top)
        sdc = open(files["6_final.sdc"], encoding="utf-8").read()
        clocks = {name for braced, bare in CLOCK_PORTS.findall(sdc)
                  for name in (braced or bare).split()}
        if not clocks or any(name not in ports for name in clocks):
            fail(f"{unit}: clock ports {sorted(clocks)} not found on {top}")
        groups = port_map(wrapper, ports, clocks)
        count = UNITS[unit][1]
        block, widths = recorder_block(unit, count, groups, ports)
        blocks.append(block)
        macros = macros_of(body)
        if count and macros:
            fail(f"{unit}: macros in a replicated unit have no backdoor path")

        unit_dir = os.path.join(args.out, unit)
        os.makedirs(unit_dir, exist_ok=True)
        write_if_changed(os.path.join(unit_dir, "btp_routed_replay_tb.v"),
                         replay_text(unit, top, ports, clocks, groups, widths, macros))
        # Routed name of each macro and its path in the RTL unit
        prefix = f"{read_wrapper(wrapper)['instance']}/" if wrapper else ""
        if any(not name.startswith(prefix) for _, name in macros):
            fail(f"{unit}: macros outside the unit instance of {wrapper}")
        write_if_changed(os.path.join(unit_dir, "macros.txt"),
                         "".join(f"{name} {name[len(prefix):].replace('/', '.')}\n"
                                 for _, name in macros))
        manifest.append("\t".join((unit, "routed", top, os.path.abspath(files["6_final.v"]),
                                   os.path.abspath(files["6_final.spef"]),
                                   os.path.abspath(files["6_final.sdc"]), count or "1")))

    write_if_changed(os.path.join(args.out, "btp_routed_recorder.sv"), recorder_text(blocks))
    write_if_changed(os.path.join(args.out, "units.tsv"), "\n".join(manifest) + "\n")
    routed = len(blocks)
    print(f"routed units: {routed} of {len(args.units)}")
    for line in manifest[1:]:
        fields = line.split("\t")
        print(f"  {fields[0]:14} {'routed' if fields[1] == 'routed' else 'no layout'}")
    return 0


# -----------------------------------------------------------------------------
# Replays
# -----------------------------------------------------------------------------
def read_stores(path):
    """Backdoor words by macro path, and the recorded cycle that loads them.

    The words are loaded at the first recorded cycle after the last store, as
    the replay of make power does.
    """
    images = {}
    load_cycle = None
    pending = False
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            fields = text.split()
            if fields and fields[0] == "C" and len(fields) > 2:
                if pending:
                    load_cycle = int(fields[1])
                    pending = False
            elif fields and fields[0] == "M" and len(fields) == 4:
                images.setdefault(fields[1], {})[int(fields[2], 16)] = fields[3]
                pending = True
            elif fields:
                fail(f"{path}:{number}: unparsed line")
    if pending:
        fail(f"{path}: macro words stored after the last recorded cycle")
    return images, load_cycle


def compile_replay(unit, args):
    unit_dir = os.path.join(args.routed, unit["unit"])
    testbench = os.path.join(unit_dir, "btp_routed_replay_tb.v")
    program = os.path.join(unit_dir, "replay.vvp")
    sources = args.cells + args.macros + [unit["netlist"], testbench]
    if os.path.isfile(program) and all(os.path.getmtime(program) > os.path.getmtime(source)
                                       for source in sources):
        return program
    log = os.path.join(unit_dir, "compile.log")
    with open(log, "w", encoding="utf-8") as handle:
        result = subprocess.run(["iverilog", "-g2012", "-s", REPLAY_TOP, "-o", program + ".part"]
                                + sources, stdout=handle, stderr=subprocess.STDOUT, check=False)
    if result.returncode != 0:
        fail(f"{unit['unit']}: replay build failed, see {log}")
    os.replace(program + ".part", program)
    return program


def run_replay(job):
    command, log = job
    with open(log, "w", encoding="utf-8") as handle:
        result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, check=False)
    text = open(log, encoding="utf-8", errors="replace").read()
    passed = [line for line in text.splitlines() if line.startswith("PASS replay")]
    failed = [line for line in text.splitlines() if line.startswith(("FAIL", "ERROR"))]
    return log, result.returncode == 0 and len(passed) == 1, (passed or failed or ["no verdict"])[0]


def replay(args):
    units = [unit for unit in read_manifest(args.manifest) if unit["figure"] == "routed"]
    images, load_cycle = read_stores(args.ports)
    jobs = []
    edge_checks = []
    for unit in units:
        name = unit["unit"]
        program = compile_replay(unit, args)
        with open(os.path.join(args.routed, name, "macros.txt"), encoding="utf-8") as handle:
            macros = [line.split() for line in handle if line.strip()]
        out_dir = os.path.join(args.run, name)
        os.makedirs(out_dir, exist_ok=True)
        listing = []
        records = sorted(os.listdir(os.path.join(args.run, "record")))
        count = len([record for record in records if re.fullmatch(rf"{name}\.\d+\.rec", record)])
        if count == 0:
            fail(f"{name}: no recording in {args.run}/record")
        for index in range(count):
            record = os.path.join(args.run, "record", f"{name}.{index}.rec")
            if not os.path.isfile(record):
                fail(f"no recording {record}")
            path = instance_path(name, index)
            vcd = os.path.abspath(os.path.join(out_dir, f"{index}.vcd"))
            image_dir = os.path.join(out_dir, f"images_{index}")
            os.makedirs(image_dir, exist_ok=True)

            # Backdoor words of the instance's macros, by their routed names
            prefix = f"{DESIGN}.{path}."
            stored = {key: words for key, words in images.items() if key.startswith(prefix)}
            for number, (_, rtl_name) in enumerate(macros):
                words = stored.pop(prefix + rtl_name, None)
                if words:
                    with open(os.path.join(image_dir, f"{number}.hex"), "w", encoding="utf-8") as out:
                        out.writelines(f"@{address:x} {words[address]}\n" for address in sorted(words))
            if stored:
                fail(f"{name}: stores to {sorted(stored)[0]}, which no routed macro matches")

            command = ["vvp", "-n", program, f"+stimulus={record}", f"+vcd={vcd}",
                       f"+images={image_dir}"]
            if load_cycle is not None:
                command.append(f"+load_cycle={load_cycle}")
            log = os.path.join(out_dir, f"{index}.log")
            jobs.append((command, log))
            if macros:
                edge_checks.append((log, unit["netlist"], unit["top"]))
            listing.append(f"{path} {vcd}")
        write_if_changed(os.path.join(out_dir, "instances.txt"), "\n".join(listing) + "\n")

    failures = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for log, passed, verdict in pool.map(run_replay, jobs):
            if not passed:
                failures.append(f"{log}: {verdict}")
    counts = {}
    for _, log in jobs:
        unit = os.path.basename(os.path.dirname(log))
        counts[unit] = counts.get(unit, 0) + 1
    for unit in units:
        print(f"  {unit['unit']:14} {counts.get(unit['unit'], 0):3} replays")
    for log, netlist, top in edge_checks:
        result = subprocess.run([sys.executable, os.path.join(os.path.dirname(__file__),
                                                              "btp_macro_edges.py"),
                                 "--log", log, "--netlist", netlist, "--top", top], check=False)
        if result.returncode != 0:
            failures.append(f"{log}: macro clock check")
    if failures:
        for failure in failures[:10]:
            print(f"FAIL {failure}")
        fail(f"{len(failures)} of {len(jobs)} replays failed")
    print(f"PASS {len(jobs)} replays")
    return 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    command = commands.add_parser("prepare", help="recorder and replay sources")
    command.add_argument("--pnr", required=True)
    command.add_argument("--build", default="large")
    command.add_argument("--units", nargs="+", required=True)
    command.add_argument("--wrappers", required=True)
    command.add_argument("--out", required=True)
    command = commands.add_parser("replay", help="replay every routed instance of one run")
    command.add_argument("--manifest", required=True)
    command.add_argument("--routed", required=True, help="folder of the prepared sources")
    command.add_argument("--run", required=True, help="folder of the run's recordings")
    command.add_argument("--ports", required=True, help="port recording of the run")
    command.add_argument("--cells", nargs="+", required=True)
    command.add_argument("--macros", nargs="+", required=True)
    command.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()
    if args.command == "prepare":
        return prepare(args)
    return replay(args)


if __name__ == "__main__":
    sys.exit(main())
