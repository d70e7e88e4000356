#!/usr/bin/env python3
"""Cells and flops of a synthesized netlist by unit, and the storage arrays over a size limit.

Flops and macros belong to the unit in whose instance path they lie. A logic
cell belongs to the unit of the nearest flop or macro that it feeds, found by
a search backwards from all of them at once. Logic that feeds only output
ports belongs to the unit of a flop or macro that drives it, and logic that
neither feeds nor is fed by one is counted apart. Arrays are found from the flop names, which carry
the RTL variable and its indexes, and from the macros of the RAM wrappers.
"""
import gzip
import re
import sys
from collections import Counter, defaultdict, deque
from pathlib import Path

FLOP_LIMIT_BITS = 4096
RAM_WRAPPERS = ("avh_ram_1p", "avh_ram_1r1w")

# Units by instance path below each block's top, first match wins. Units
# before the split are listed ahead of the channels, the rest after them.
CHANNEL = re.compile(r"g_channel\[(\d+)\]\.u_channel(?:\.|$)")
BLOCK_UNITS = {
    "avh_hash_join": {
        "top": (
            (r"u_reset_sync\b", "reset synchronizer"),
            (r"u_ingress\.g_hash\[\d+\]\.u_hash_mix\b", "hash mix"),
            (r"u_ingress\b", "ingress"),
            (r"g_predicate\.u_predicate\b", "predicate"),
            (r"g_bloom\.u_bloom\b", "Bloom"),
            (r"u_router\b", "router"),
            (r"u_collector\b", "collector"),
            (r"u_control\b", "control"),
        ),
        "split": 6,
        "channel": (
            (r"u_build\b", "build engine"),
            (r"u_probe\b", "probe engine"),
            (r"u_port_mux\b", "port mux"),
            (r"u_result_(queue|skid)\b", "result queue"),
            (r"g_bucket_ram\[\d+\]\.u_ram\b", "bucket RAM"),
            (r"", "channel glue"),
        ),
    },
    "avh_group_by": {
        "top": (
            (r"u_reset_sync\b", "reset synchronizer"),
            (r"u_ingress\.g_hash\[\d+\]\.u_hash_mix\b", "hash mix"),
            (r"u_ingress\b", "ingress"),
            (r"u_router\b", "router"),
            (r"u_collector\b", "collector"),
            (r"u_control\b", "control"),
            (r"u_csr\b", "registers"),
            (r"u_counters\b", "counters"),
        ),
        "split": 4,
        "channel": (
            (r"u_agg\.u_turn\.u_apply\b", "apply unit"),
            (r"u_agg\.u_turn\b", "aggregation turn"),
            (r"u_agg\.u_lists\b", "aggregation lists"),
            (r"u_agg\.u_writes\b", "aggregation writes"),
            (r"u_agg\b", "aggregation engine"),
            (r"u_scan\b", "scan engine"),
            (r"u_record_queue\b", "record queue"),
            (r"u_port_mux\b", "port mux"),
            (r"g_bucket_ram\[\d+\]\.u_ram\b", "bucket RAM"),
            (r"", "channel glue"),
        ),
    },
}
OUTPUT_PINS = re.compile(r"\bpin\s*\(\s*\"?(\w+)\"?\s*\)\s*\{[^{}]*?\bdirection\s*:\s*\"?(\w+)", re.S)


def fail(message):
    print(f"FAIL unit report: {message}")
    sys.exit(1)


def read_text(path):
    opener = gzip.open if str(path).endswith(".gz") else open
    with opener(path, "rt") as handle:
        return handle.read()


def library_pins(libs):
    """Output pins and flop flag of every library cell."""
    outputs = {}
    flops = set()
    for lib in libs:
        text = read_text(lib)
        starts = [(m.start(), m.group(1)) for m in re.finditer(r"\bcell\s*\(\s*\"?([\w$]+)\"?\s*\)", text)]
        for index, (start, name) in enumerate(starts):
            end = starts[index + 1][0] if index + 1 < len(starts) else len(text)
            body = text[start:end]
            pins = set()
            for pin in re.finditer(r"\bpin\s*\(\s*\"?([\w\[\]]+)\"?\s*\)\s*\{", body):
                direction = re.search(r"\bdirection\s*:\s*\"?(\w+)", body[pin.end():pin.end() + 2000])
                if direction and direction.group(1) == "output":
                    pins.add(pin.group(1))
            for bus in re.finditer(r"\bbus\s*\(\s*\"?(\w+)\"?\s*\)\s*\{", body):
                direction = re.search(r"\bdirection\s*:\s*\"?(\w+)", body[bus.end():bus.end() + 2000])
                if direction and direction.group(1) == "output":
                    pins.add(bus.group(1))
            outputs[name] = pins
            if re.search(r"\b(ff|latch)\s*\(", body):
                flops.add(name)
    return outputs, flops


def unescape(name):
    return name[1:] if name.startswith("\\") else name


def parse_netlist(path):
    """Modules with their declared widths, port directions, body and assigns."""
    text = read_text(path)
    modules = {}
    for match in re.finditer(r"^module\s+(\S+?)\s*\((.*?)^endmodule", text, re.M | re.S):
        name = unescape(match.group(1))
        body = match.group(2)
        widths = {}
        directions = {}
        for declaration in re.finditer(r"^\s*(input|output|inout|wire)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|[\w$]+)\s*;",
                                       body, re.M):
            signal = unescape(declaration.group(4))
            if declaration.group(2) is not None:
                widths[signal] = (int(declaration.group(2)), int(declaration.group(3)))
            if declaration.group(1) != "wire":
                directions[signal] = declaration.group(1)
        assigns = re.findall(r"^\s*assign\s+(.*?)\s*=\s*(.*?);", body, re.M)
        modules[name] = (widths, directions, body, assigns)
    return modules


def instances_of(body):
    """Yields (type, name, {pin: expression}) for each instance of a module body."""
    for instance in re.finditer(r"^\s*(\\\S+|[\w$]+)\s+(\\\S+\s|[\w$\[\]\.]+)\s*\((.*?)\);\s*$",
                                body, re.M | re.S):
        kind = unescape(instance.group(1))
        if kind in ("module", "input", "output", "inout", "wire", "assign"):
            continue
        pins = {}
        for pin in re.finditer(r"\.(\w+)\s*\(((?:[^()]|\([^()]*\))*)\)", instance.group(3)):
            pins[pin.group(1)] = pin.group(2)
        yield kind, unescape(instance.group(2).strip()), pins


def bits_of(expression, widths):
    """The one-bit nets of a connection, constants left out."""
    expression = expression.strip()
    if not expression:
        return []
    if expression.startswith("{"):
        parts = []
        depth = 0
        current = ""
        for char in expression[1:-1]:
            if char == "," and depth == 0:
                parts.append(current)
                current = ""
                continue
            depth += char == "{"
            depth -= char == "}"
            current += char
        parts.append(current)
        return [bit for part in parts for bit in bits_of(part, widths)]
    if re.match(r"^\d*'[bhdo]", expression) or re.match(r"^\d+$", expression):
        return []
    if expression.startswith("\\"):
        return [expression[1:].strip()]
    ranged = re.match(r"^([\w$]+)\s*\[(\d+):(\d+)\]$", expression)
    if ranged:
        high, low = int(ranged.group(2)), int(ranged.group(3))
        step = -1 if high >= low else 1
        return [f"{ranged.group(1)}[{index}]" for index in range(high, low + step, step)]
    bit = re.match(r"^([\w$]+)\s*\[(\d+)\]$", expression)
    if bit:
        return [f"{bit.group(1)}[{bit.group(2)}]"]
    if expression in widths:
        high, low = widths[expression]
        step = -1 if high >= low else 1
        return [f"{expression}[{index}]" for index in range(high, low + step, step)]
    return [expression]


def unit_of(path, top_units, channel_units):
    channel = CHANNEL.search(path)
    if channel:
        rest = path[channel.end():]
        for pattern, unit in channel_units:
            if re.match(pattern, rest):
                return ("channel", int(channel.group(1)), unit)
    for pattern, unit in top_units:
        if re.search(r"(^|\.)" + pattern, path):
            return ("top", None, unit)
    return ("top", None, "top glue")


def rtl_instances(filelist):
    """Module type of each instance name, by the module that holds it."""
    holders = defaultdict(dict)
    base = Path(filelist).parent
    for line in read_text(filelist).splitlines():
        line = re.sub(r"(//|#).*$", "", line).strip()
        for word in line.split():
            if word.startswith("+"):
                continue
            text = read_text(base / word)
            text = re.sub(r"//[^\n]*", "", text)
            for module in re.finditer(r"^module\s+(\w+)(.*?)^endmodule", text, re.M | re.S):
                for instance in re.finditer(r"\b(avh_\w+|fake\w+)\s*(?:#\s*\((?:[^()]|\([^()]*\))*\))?\s*(u_\w+)\s*\(",
                                            module.group(2)):
                    holders[module.group(1)][instance.group(2)] = instance.group(1)
    return holders


def module_path(path, top, holders):
    """(instance path, module type) along an instance path, generate blocks left out."""
    current = top
    levels = [("", top)]
    prefix = []
    for part in path.split("."):
        prefix.append(part)
        name = re.sub(r"\[\d+\]$", "", part)
        if name in holders.get(current, {}):
            current = holders[current][name]
            levels.append((".".join(prefix), current))
    return levels


def main():
    if len(sys.argv) < 5:
        fail("usage: synth_units.py OUTDIR TOP FILELIST LIB..")
    out = Path(sys.argv[1])
    top = sys.argv[2]
    filelist = sys.argv[3]
    libs = sys.argv[4:]
    netlist = out / "netlist.v"
    if not netlist.is_file():
        fail(f"missing {netlist}")
    if top not in BLOCK_UNITS:
        fail(f"no unit table for {top}")
    top_units = BLOCK_UNITS[top]["top"]
    channel_units = BLOCK_UNITS[top]["channel"]
    split = BLOCK_UNITS[top]["split"]

    outputs, flop_cells = library_pins(libs)
    modules = parse_netlist(netlist)
    if top not in modules:
        fail(f"no module {top} in {netlist}")

    # FLATTEN ONE LEVEL OF KEPT MODULES
    # Cells are (type, name, input nets, output nets), nets numbered.
    net_ids = {}

    def nets(bits):
        return tuple(net_ids.setdefault(bit, len(net_ids)) for bit in bits)

    def cell(kind, name, pin_bits):
        if kind not in outputs:
            fail(f"cell {name} of type {kind} has no library")
        ins = []
        outs = []
        for pin, bits in pin_bits.items():
            (outs if pin in outputs[kind] else ins).extend(nets(bits))
        return (kind, name, tuple(ins), tuple(outs))

    widths, directions, body, assigns = modules[top]
    cells = []
    for kind, name, pins in instances_of(body):
        if kind in modules:
            inner_widths, _, inner_body, _ = modules[kind]
            port_map = {pin: bits_of(expression, widths) for pin, expression in pins.items()}
            for inner_kind, inner_name, inner_pins in instances_of(inner_body):
                mapped = {}
                for pin, expression in inner_pins.items():
                    bits = []
                    for bit in bits_of(expression, inner_widths):
                        port = re.match(r"^([\w$]+)(?:\[(\d+)\])?$", bit)
                        if port and port.group(1) in port_map:
                            connected = port_map[port.group(1)]
                            bits.append(connected[-1 - int(port.group(2))] if port.group(2) else connected[0])
                        else:
                            bits.append(f"{name}/{bit}")
                    mapped[pin] = bits
                cells.append(cell(inner_kind, f"{name}.{inner_name}", mapped))
        else:
            cells.append(cell(kind, name, {pin: bits_of(expression, widths) for pin, expression in pins.items()}))
    del body

    macros = {kind for kind in outputs if kind.startswith("fake")}
    drivers = {}
    for index, (_, _, _, outs) in enumerate(cells):
        for net in outs:
            drivers[net] = index
    for left, right in assigns:
        for target, source in zip(bits_of(left, widths), bits_of(right, widths)):
            target_id = net_ids.setdefault(target, len(net_ids))
            source_id = net_ids.get(source)
            if source_id in drivers:
                drivers.setdefault(target_id, drivers[source_id])

    # UNITS OF FLOPS AND MACROS
    label = [None] * len(cells)
    queue = deque()
    for index, (kind, name, _, _) in enumerate(cells):
        if kind in flop_cells or kind in macros:
            label[index] = unit_of(name, top_units, channel_units)
            queue.append(index)

    # LOGIC BY THE NEAREST READER
    while queue:
        index = queue.popleft()
        for net in cells[index][2]:
            driver = drivers.get(net)
            if driver is not None and label[driver] is None:
                label[driver] = label[index]
                queue.append(driver)

    # LOGIC BEFORE OUTPUT PORTS BY ITS DRIVER
    left = [index for index in range(len(cells)) if label[index] is None]
    changed = True
    while left and changed:
        changed = False
        still = []
        for index in left:
            source = None
            for net in cells[index][2]:
                driver = drivers.get(net)
                if driver is not None and label[driver] is not None:
                    source = label[driver]
                    break
            if source:
                label[index] = source
                changed = True
            else:
                still.append(index)
        left = still

    cell_count = Counter()
    flop_count = Counter()
    macro_count = Counter()
    unread = 0
    for index, (kind, name, _, _) in enumerate(cells):
        if label[index] is None:
            unread += 1
            continue
        cell_count[label[index]] += 1
        if kind in flop_cells:
            flop_count[label[index]] += 1
        if kind in macros:
            macro_count[label[index]] += 1

    results = {}
    for line in read_text(out / "results.rpt").splitlines():
        match = re.match(r"^(cells|registers)\s+(\d+)", line)
        if match:
            results[match.group(1)] = int(match.group(2))
    total_flops = sum(flop_count.values())
    total_cells = sum(cell_count.values()) + unread
    if results.get("registers") != total_flops:
        fail(f"{total_flops} flops by unit, {results.get('registers')} in results.rpt")
    if results.get("cells") != total_cells:
        fail(f"{total_cells} cells by unit, {results.get('cells')} in results.rpt")

    # TABLE
    lines = []
    lines.append(f"{'unit':<28}{'cells':>12}{'flops':>12}{'macros':>8}")
    top_names = [unit for _, unit in top_units] + ["top glue"]
    for unit in top_names[:split]:
        key = ("top", None, unit)
        lines.append(f"{unit:<28}{cell_count[key]:>12,}{flop_count[key]:>12,}{macro_count[key]:>8}")
    channels = sorted({key[1] for key in flop_count if key[0] == "channel"})
    for _, unit in channel_units:
        keys = [("channel", channel, unit) for channel in channels]
        cells_total = sum(cell_count[key] for key in keys)
        flops_total = sum(flop_count[key] for key in keys)
        each = {(cell_count[key], flop_count[key]) for key in keys}
        cells_each = sorted(cell_count[key] for key in keys)
        flops_each = sorted(flop_count[key] for key in keys)
        note = ""
        if keys and len(each) == 1:
            note = f"  ({cells_each[0]:,} cells, {flops_each[0]:,} flops each)"
        elif keys:
            note = (f"  ({cells_each[0]:,} to {cells_each[-1]:,} cells, "
                    f"{flops_each[0]:,} to {flops_each[-1]:,} flops each)")
        label_text = f"{len(channels)} x {unit}"
        lines.append(f"{label_text:<28}{cells_total:>12,}{flops_total:>12,}"
                     f"{sum(macro_count[key] for key in keys):>8}{note}")
    for unit in top_names[split:]:
        key = ("top", None, unit)
        lines.append(f"{unit:<28}{cell_count[key]:>12,}{flop_count[key]:>12,}{macro_count[key]:>8}")
    lines.append(f"{'logic apart from any flop':<28}{unread:>12,}{0:>12,}{0:>8}")
    lines.append(f"{'total':<28}{total_cells:>12,}{total_flops:>12,}{sum(macro_count.values()):>8}")

    # ARRAYS OVER THE LIMIT
    # Flops are named by their RTL variable, with the element and bit indexes
    # behind it; a tag of the synthesis follows a dollar sign.
    holders = rtl_instances(filelist)
    variables = Counter()
    for kind, name, _, _ in cells:
        if kind in flop_cells:
            source = re.sub(r"\$[^.\]]*$", "", name)
            variable = re.match(r"^(.*?\.)?([A-Za-z_]\w*)((\[\d+\])*)$", source)
            if variable is None:
                fail(f"flop name not understood: {name}")
            variables[(variable.group(1) or "") + variable.group(2)] += 1
    rams = Counter()
    for kind, name, _, _ in cells:
        if kind in macros:
            levels = module_path(name, top, holders)
            wrapper = next(((path, module) for path, module in reversed(levels) if module in RAM_WRAPPERS),
                           levels[-1])
            rams[(wrapper, kind)] += 1
    lines.append("")
    lines.append(f"storage over {FLOP_LIMIT_BITS:,} bits")
    lines.append(f"{'variable or RAM wrapper':<60}{'module':<22}{'bits':>10}  built from")
    flop_arrays = 0
    for variable, bits in sorted(variables.items()):
        if bits > FLOP_LIMIT_BITS:
            instance = variable.rsplit(".", 1)[0] if "." in variable else ""
            module = module_path(instance, top, holders)[-1][1] if instance else top
            lines.append(f"{variable:<60}{module:<22}{bits:>10,}  flops")
            flop_arrays += 1
    shapes = {}
    for kind in macros:
        shape = re.search(r"(\d+)x(\d+)$", kind)
        shapes[kind] = int(shape.group(1)) * int(shape.group(2)) if shape else 0
    for ((wrapper, module), kind), count in sorted(rams.items()):
        lines.append(f"{wrapper:<60}{module:<22}{count * shapes[kind]:>10,}  {count} x {kind}")
    lines.append(f"variables over {FLOP_LIMIT_BITS:,} bits in flops: {flop_arrays}")

    text = "\n".join(lines) + "\n"
    (out / "units.rpt").write_text(text)
    print(text, end="")


if __name__ == "__main__":
    main()
