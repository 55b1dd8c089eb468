import re
import sys

# Converts the SAIF of an RTL run into set_power_activity calls on the netlist.
#
# Verilator counts toggles from $dumpvars on but times every net from zero, crediting the time
# before the window to the value the net held when the dump started. That time is cut back out.
# Generate scopes, and the instances of modules that synthesis flattened into their parent, are
# folded into the names below them, because the netlist names a net inside them
# "g_row[0].g_col[0].u_cell" or "u_fp8_mul.product" in the enclosing module.
#
# read_saif of the OpenSTA in use annotates only the ports of the scope instance, so every net is
# written out by its path below the scope, with its toggles per clock period (given in ps) and
# its duty, and power.tcl annotates the pins that drive it.

NET_LINE = re.compile(r"^\s*\((\S+) \(T0 (\d+)\) \(T1 (\d+)\).*\(TC (\d+)\)\)\s*$")
TIMESCALE = {"fs": 1e-15, "ps": 1e-12, "ns": 1e-9, "us": 1e-6}


def trim(t0, t1, start):
    if t1 < start:
        return t0 - start, t1
    if t0 < start:
        return t0, t1 - start
    # a net that could have held either value loses the time in proportion
    cut = start * t0 // (t0 + t1)
    return t0 - cut, t1 - (start - cut)


def main():
    source, target, start, period, scope = sys.argv[1:6]
    start = int(start)
    flattened = set(sys.argv[6:])
    scope_names = scope.split("/")
    path = []
    kinds = []
    unit = 1e-12
    window = 0
    with open(source) as src, open(target, "w") as out:
        for line in src:
            text = line.strip()
            net = NET_LINE.match(line)
            if net:
                if path[:len(scope_names)] != scope_names:
                    continue
                name, t0, t1, toggles = net.groups()
                t0, t1 = trim(int(t0), int(t1), start)
                below = path[len(scope_names):]
                full = "/".join(below + [name.replace("\\", "")]).replace("./", ".")
                duty = t1 / (t0 + t1) if t0 + t1 else 0.0
                per_cycle = int(toggles) * float(period) * 1e-12 / (window * unit)
                out.write(f"activity {{{full}}} {per_cycle:.6g} {duty:.6f}\n")
            elif text.startswith("(TIMESCALE"):
                value = re.match(r"\(TIMESCALE (\d+)\s*(\w+)\)", text)
                unit = int(value.group(1)) * TIMESCALE[value.group(2)]
            elif text.startswith("(DURATION"):
                window = int(text.split()[1].rstrip(")")) - start
            elif text.startswith("(INSTANCE"):
                name = text.split()[1]
                if path and (name.startswith("g_") or name in flattened):
                    kinds.append("fold")
                    path.append(name + ".")
                else:
                    kinds.append("instance")
                    path.append(name)
            elif text == "(NET":
                kinds.append("net")
            elif text == ")" and kinds:
                if kinds.pop() != "net":
                    path.pop()


if __name__ == "__main__":
    main()
