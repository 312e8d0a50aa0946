#!/usr/bin/env python3
# Core clock net from unit parasitics

import re
import sys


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
        sys.exit(f"clock_spef: no net {clock} in {path}")
    return header, names, net


def main():
    output, design, clock = sys.argv[1:4]
    units = [argument.split('=', 1) for argument in sys.argv[4:]]
    if not units:
        sys.exit("clock_spef: no unit given")
    loads, caps, resistors = [], {}, []

    for number, (instance, path) in enumerate(units, 1):
        header, names, net = read_clock_net(path, clock)
        internal = net['index'] + ':'
        pins = {entry[1] for entry in net['conn']}

        # Move a node into the core's name space, keeping the port node shared
        def node(name):
            if name == clock:
                return clock
            if name.startswith(internal):
                return f"{clock}:{number * 1000000 + int(name[len(internal):])}"
            owner, _, pin = name.partition(':')
            return f"{instance}/{names.get(owner, owner)}:{pin}"

        # Collect the buffers that the port drives
        for entry in net['conn']:
            if entry[0] != '*P':
                loads.append(' '.join(['*I', node(entry[1])] + entry[2:]))
        # Ground coupling capacitance on the clock side, as the reader does by default
        for entry in net['cap']:
            if len(entry) == 3:
                name = entry[1]
            elif entry[1] == clock or entry[1].startswith(internal) or entry[1] in pins:
                name = entry[1]
            else:
                name = entry[2]
            caps[node(name)] = caps.get(node(name), 0.0) + float(entry[-1])
        for entry in net['res']:
            resistors.append((node(entry[1]), node(entry[2]), entry[3]))

    # Write one net with every unit's tree below the core's clock port
    with open(output, 'w') as spef:
        for line in header:
            spef.write(f'*DESIGN "{design}"\n' if line.startswith('*DESIGN ') else line)
        spef.write(f"\n*D_NET {clock} {sum(caps.values()):.6g}\n*CONN\n*P {clock} I\n")
        spef.writelines(f"{load}\n" for load in loads)
        spef.write("*CAP\n")
        spef.writelines(f"{count} {name} {value:.6g}\n"
                        for count, (name, value) in enumerate(sorted(caps.items()), 1))
        spef.write("*RES\n")
        spef.writelines(f"{count} {first} {second} {value}\n"
                        for count, (first, second, value) in enumerate(resistors, 1))
        spef.write("*END\n")
    print(f"clock_spef: {clock} joined from {len(units)} units, {len(loads)} loads, "
          f"{sum(caps.values()) * 1000:.2f} fF")


main()
