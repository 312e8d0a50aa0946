#!/usr/bin/env python3
# Clock tree of the assembled core

import re
import sys

# Balance cell and its delay at the fast corner when it drives another of its
# kind (ASAP7 Liberty, 10.7 ps to 11.9 ps). The first pass sizes the chains
# with it, and later passes with the delay that the assembled core measured.
BALANCE_CELL = 'BUFx2_ASAP7_75t_R'
BALANCE_STEP_PS = 11.0

LATENCY_LINE = re.compile(r'^(\S+): clock latency at \d+ register and macro pins, BC median (-?[0-9.]+) ps')
INSTANCE_LINE = re.compile(r'^\S+: (\S+) clock after (\d+) balance cells at \d+ register and macro pins, '
                           r'BC median (-?[0-9.]+) ps')


def unit_latencies(reports):
    """Return the fast-corner median clock latency of every laid-out unit."""
    latencies = {}
    for path in reports:
        with open(path) as report:
            found = [LATENCY_LINE.match(line) for line in report]
        found = [match for match in found if match]
        if len(found) != 1:
            sys.exit(f"core_clock: {path} has {len(found)} clock latency lines, expected one")
        latencies[found[0].group(1)] = float(found[0].group(2))
    return latencies


def instance_latencies(path):
    """Return the balance cell count and fast-corner median of every unit instance of a core report."""
    found = {}
    with open(path) as report:
        for line in report:
            match = INSTANCE_LINE.match(line)
            if match:
                found[match.group(1)] = (int(match.group(2)), float(match.group(3)))
    if not found:
        sys.exit(f"core_clock: {path} has no unit instance clock lines")
    return found


def chain_lengths(latencies, instances, core_report):
    """Give each unit module its number of balance cells.

    Without a core report every module is brought to the latest module's own
    median at the nominal cell delay. With one, each chain is corrected by the
    median that the core measured behind it, at the cell delay it measured.
    """
    latest = max(latencies.values())
    if core_report is None:
        return {module: round((latest - own) / BALANCE_STEP_PS) for module, own in latencies.items()}

    measured = instance_latencies(core_report)
    cells = {}
    medians = {}
    for name, module in instances.items():
        if name not in measured:
            sys.exit(f"core_clock: {core_report} has no clock line for {name}")
        count, median = measured[name]
        if cells.setdefault(module, count) != count:
            sys.exit(f"core_clock: instances of {module} have different balance chains in {core_report}")
        medians.setdefault(module, []).append(median)
    medians = {module: sum(values) / len(values) for module, values in medians.items()}

    # Take each chain's delay per cell from the core, and size every chain
    # again to reach the latest unit's own median
    steps = {module: (medians[module] - latencies[module]) / cells[module] for module in cells if cells[module] > 0}
    default = sum(steps.values()) / len(steps) if steps else BALANCE_STEP_PS
    if min(list(steps.values()) + [default]) <= 0:
        sys.exit("core_clock: a measured balance cell delay is not positive")
    target = max(latencies.values())
    lengths = {module: round((target - latencies[module]) / steps.get(module, default)) for module in cells}
    spread = max(medians.values()) - min(medians.values())
    cell_delays = ', '.join(f"{module} {step:.1f} ps" for module, step in sorted(steps.items()))
    print(f"core_clock: medians spread over {spread:.1f} ps, measured per balance cell: {cell_delays or 'none'}")
    if lengths == cells:
        print("core_clock: balance unchanged")
    return lengths


def balance_glue(source, target, reports, core_report=None):
    """Rename the unit instances of a flattened core glue and give each a delay chain on its clock.

    Every unit's clock is delayed to the latency of the latest unit, so that the
    registers of every unit see the clock at one latency target.
    """
    latencies = unit_latencies(reports)
    with open(source) as glue:
        lines = glue.read().split('\n')

    # Find the unit instances and their clock connections
    header = re.compile(r'^  (\w+) (\\\S+|\w+)\s*\($')
    chains = []
    current = None
    for number, line in enumerate(lines):
        match = header.match(line)
        if match and match.group(1) in latencies:
            module, name = match.groups()
            name = re.sub(r'^\\g_half\[(\d+)\]\.u_half\.', r'half\1_', name)
            lines[number] = f"  {module} {name} ("
            current = (module, name, [])
            chains.append(current)
        elif current and line.strip() in ('.clk(clk),', '.clk(clk)'):
            current[2].append(number)
        elif current and line.strip() == ');':
            current = None
    if not chains:
        sys.exit(f"core_clock: no unit instance in {source}")
    for module in latencies:
        if not any(chain[0] == module for chain in chains):
            sys.exit(f"core_clock: no instance of {module} in {source}")
    lengths = chain_lengths(latencies, {name: module for module, name, _ in chains}, core_report)

    # Write the chains before the end of the module
    cells = []
    for module, name, hits in chains:
        if len(hits) != 1:
            sys.exit(f"core_clock: instance {name} of {module} has {len(hits)} clock connections to clk")
        length = lengths[module]
        if length:
            lines[hits[0]] = lines[hits[0]].replace('.clk(clk)', f'.clk({name}_clk)')
        nets = ['clk'] + [f"{name}_clk_{stage}" for stage in range(1, length)] + [f"{name}_clk"]
        for stage in range(length):
            cells.append(f"  wire {nets[stage + 1]};")
        for stage in range(length):
            cells.append(f"  {BALANCE_CELL} {name}_clk_buf{stage} (.A({nets[stage]}), .Y({nets[stage + 1]}));")
        print(f"core_clock: {name} ({module}) at {latencies[module]:.1f} ps, {length} balance buffers")
    end = max(number for number, line in enumerate(lines) if line.startswith('endmodule'))
    lines[end:end] = cells
    with open(target, 'w') as glue:
        glue.write('\n'.join(lines))


def read_clock_net(path, clock):
    """Return the SPEF header, the name map and the clock port's net of one unit."""
    header = []
    names = {}
    net = None
    section = 'header'
    with open(path) as spef:
        for line in spef:
            fields = line.split()
            if section == 'header':
                if fields[:1] == ['*NAME_MAP']:
                    section = 'map'
                else:
                    header.append(line)
                continue
            if not fields:
                continue
            if fields[0] == '*D_NET':
                if net is not None:
                    break
                section = 'net'
                if names.get(fields[1]) == clock:
                    net = {'index': fields[1], 'conn': [], 'cap': [], 'res': []}
                continue
            if section == 'map':
                if len(fields) == 2 and re.fullmatch(r'\*\d+', fields[0]):
                    names[fields[0]] = fields[1]
            elif net is not None:
                if fields[0] in ('*CONN', '*CAP', '*RES'):
                    part = fields[0][1:].lower()
                elif fields[0] == '*END':
                    break
                else:
                    net[part].append(fields)
    if net is None:
        sys.exit(f"core_clock: no net {clock} in {path}")
    return header, names, net


def join_spef(output, design, clock, units):
    """Write the clock nets of the core from the units' parasitics.

    Each unit's clock port net joins the core net that reaches its clock pin:
    the core clock port, or the last cell of its balance chain. The chains' first
    cells are loads of the core clock port.
    """
    if not units:
        sys.exit("core_clock: no unit given")
    nets = {}
    header = None
    for number, (instance, path, net_name, driver) in enumerate(units, 1):
        header, names, net = read_clock_net(path, clock)
        internal = net['index'] + ':'
        pins = {entry[1] for entry in net['conn']}
        root = driver.replace('/', ':') if driver else clock
        joined = nets.setdefault(net_name, {'driver': driver, 'loads': [], 'caps': {}, 'res': []})

        # Move a node into the core's name space, with the port node on the driver
        def node(name):
            if name == clock:
                return root
            if name.startswith(internal):
                return f"{net_name}:{number * 1000000 + int(name[len(internal):])}"
            owner, _, pin = name.partition(':')
            return f"{instance}/{names.get(owner, owner)}:{pin}"

        for entry in net['conn']:
            if entry[0] != '*P':
                joined['loads'].append(' '.join(['*I', node(entry[1])] + entry[2:]))

        # Ground coupling capacitance on the clock side, as the reader does by default
        for entry in net['cap']:
            if len(entry) == 3:
                name = entry[1]
            elif entry[1] == clock or entry[1].startswith(internal) or entry[1] in pins:
                name = entry[1]
            else:
                name = entry[2]
            joined['caps'][node(name)] = joined['caps'].get(node(name), 0.0) + float(entry[-1])
        for entry in net['res']:
            joined['res'].append((node(entry[1]), node(entry[2]), entry[3]))

    # Hang the first cell of every chain on the core clock port
    port = nets.setdefault(clock, {'driver': '', 'loads': [], 'caps': {}, 'res': []})
    for net_name, joined in nets.items():
        if net_name != clock:
            first = joined['driver'].rsplit('_clk_buf', 1)[0] + '_clk_buf0:A'
            port['loads'].append(f"*I {first} I *D {BALANCE_CELL}")
            port['res'].append((clock, first, '0.001'))

    with open(output, 'w') as spef:
        for line in header:
            spef.write(f'*DESIGN "{design}"\n' if line.startswith('*DESIGN ') else line)
        for net_name, joined in nets.items():
            total = sum(joined['caps'].values())
            spef.write(f"\n*D_NET {net_name} {total:.6g}\n*CONN\n")
            if joined['driver']:
                spef.write(f"*I {joined['driver'].replace('/', ':')} O *D {BALANCE_CELL}\n")
            else:
                spef.write(f"*P {clock} I\n")
            spef.writelines(f"{load}\n" for load in joined['loads'])
            spef.write("*CAP\n")
            spef.writelines(f"{count} {name} {value:.6g}\n"
                            for count, (name, value) in enumerate(sorted(joined['caps'].items()), 1))
            spef.write("*RES\n")
            spef.writelines(f"{count} {first} {second} {value}\n"
                            for count, (first, second, value) in enumerate(joined['res'], 1))
            spef.write("*END\n")
            print(f"core_clock: {net_name} joined, {len(joined['loads'])} loads, {total * 1000:.2f} fF")


def main():
    command = sys.argv[1:2]
    if command == ['glue'] and len(sys.argv) > 5 and sys.argv[4] == '--core':
        balance_glue(sys.argv[2], sys.argv[3], sys.argv[6:], sys.argv[5])
    elif command == ['glue'] and len(sys.argv) > 4:
        balance_glue(sys.argv[2], sys.argv[3], sys.argv[4:])
    elif command == ['spef'] and len(sys.argv) > 5:
        units = []
        for argument in sys.argv[5:]:
            fields = argument.split('=')
            if len(fields) != 4:
                sys.exit(f"core_clock: unit argument {argument} is not INSTANCE=SPEF=NET=DRIVER")
            units.append(fields)
        join_spef(sys.argv[2], sys.argv[3], sys.argv[4], units)
    else:
        sys.exit("usage: core_clock.py glue GLUE_IN GLUE_OUT [--core CORE_REPORT] UNIT_REPORT...\n"
                 "       core_clock.py spef SPEF_OUT DESIGN CLOCK INSTANCE=SPEF=NET=DRIVER...")


main()
