#!/usr/bin/env python3
"""Hickory-AXI: make pnr's boundary budgets (called by syn/hk_pnr.sh).

map WORK: from WORK/top.json (the top level of the hierarchical netlist) and
WORK/units_all.txt, write WORK/budget/pins.txt: one line per data pin bit of every unit
instance, "<instance> <pin> <net name>..." (the top-level names of the net, aliases included),
or "<instance> <pin> const" for a pin tied to a constant. The top-level glue (instance "glue",
unit hk_u_glue) takes its pins and their nets from WORK/units/glue_pins.txt
(syn/hk_pnr_glue.tcl).

budget WORK: from WORK/budget/timing.txt (syn/hk_pnr_budget.tcl: per pin its direction seen
from the unit, the worst arrival A at the net's driver and the worst slack S through it, in the
whole configuration's timing with syn/hk_xbar.sdc, whether a top-level port is on the net, the
net) write WORK/budget/<unit>.tcl, one hk_budget line per pin (syn/hk_pnr_unit.sdc). The
boundary time X, the point by which the driving side must deliver, splits the net's slack S
between the two sides in proportion to their delays, each side's delay counted with a wire
allowance D (the pre-placement delays have no wires, input or output buffers, so a side whose
path is only a register would otherwise be left almost nothing): with A the arrival at the
driver, R = W - S - A the receiving side's delay and W the clock period less the setup
uncertainty, X = A + S * (A + D) / (A + R + 2 D). The driving unit gets the output delay W - X,
the receiving unit the input delay X, so the two sides add up to one period (less the
uncertainty). A net that joins one unit pin to a top-level port has no second unit to share
with: the outside's share is the port delay of syn/hk_xbar.sdc, so the unit gets the rest (an
input: X = A, the port's input delay; an output: X = A + S, the required time that the port's
output delay leaves). A unit laid out once for several instances takes, per pin, the largest
delay over its instances. A pin with no arrival (driven by a constant or an untimed start)
gets X = 0; a pin with an arrival and no required time (no timed path to an endpoint) gets
X = W. Both are counted in WORK/budget/summary.txt. An output's line ends in "edge" when a
top-level port is on its net (the port's minimum delay of 0 applies) and "none" otherwise (no
hold requirement: the receiving unit meets hold alone, syn/hk_pnr_unit.sdc); an input's line
ends in its minimum delay, HOLD_CREDIT of the earliest arrival at the boundary (0 from a
top-level port, whose minimum input delay is 0). A pin with no arrival at any of its instances
(driven by a constant in this configuration) ends in "const": no timed path passes it. A pin's
clock is the fabric clock unless a second clock of its instance (instance path, role, pin prefix
and period on the command line; an instance may have several, the glue one for pclk_ and one for
port_) has a prefix of the pin's name.
"""
import json
import sys

# Clock roles of syn/hk_pnr_unit.sdc and the setup uncertainty of syn/hk_xbar.sdc (ps).
FAB_PERIOD = 2000.0
PCLK_PERIOD = 8000.0
SETUP_UNC = 100.0
# Wire allowance per side of a boundary (ps): about an input or output buffer and a wire
# across a unit of about 100 um, with its repeaters, at the slow corner.
WIRE_ALLOWANCE = 150.0
# Share of an input's earliest arrival in the whole design (before placement, fast corner) that
# its minimum input delay takes: the layout can make the driver's cells faster (sizing), so
# not all of it.
HOLD_CREDIT = 0.8
CLOCK_PINS = {"clk_i", "aclk_i", "fab_clk_i", "port_clk_i", "pclk_i"}
# The instance path of the top-level glue in units_all.txt.
GLUE = "glue"


def is_reset(port):
    """A reset input, or a reset output of the glue (a synchronizer's, syn/hk_pnr_glue.tcl):
    not budgeted, a reset's release is timed at the flops it reaches in the assembled design."""
    return port.endswith("rst_ni") or port.endswith("resetn_i") or port.endswith("_rst_no")


def read_units(work):
    units = []
    with open(f"{work}/units_all.txt") as f:
        for line in f:
            name, path = line.split()
            units.append((name, path))
    return units


def bit_names(top):
    names = {}
    for name, net in top["netnames"].items():
        bits = net["bits"]
        offset = net.get("offset", 0)
        upto = net.get("upto", 0)
        for i, b in enumerate(bits):
            if isinstance(b, str):
                continue
            if len(bits) == 1 and offset == 0:
                n = name
            else:
                idx = (offset + len(bits) - 1 - i) if upto else (offset + i)
                n = f"{name}[{idx}]"
            names.setdefault(b, []).append((net.get("hide_name", 0), n))
    return {b: [n for _, n in sorted(v)] for b, v in names.items()}


def do_map(work):
    with open(f"{work}/top.json") as f:
        mods = json.load(f)["modules"]
    if "hk_xbar" not in mods:
        sys.exit("hk_pnr_budget: top.json has no module hk_xbar")
    top = mods["hk_xbar"]
    names = bit_names(top)
    n = 0
    with open(f"{work}/budget/pins.txt", "w") as out:
        for _, path in read_units(work):
            if path == GLUE:
                with open(f"{work}/units/glue_pins.txt") as f:
                    for line in f:
                        pin, *nets = line.split()
                        port = pin.split("[")[0]
                        if port in CLOCK_PINS or is_reset(port):
                            continue
                        if not nets:
                            sys.exit(f"hk_pnr_budget: glue pin {pin} without a net")
                        out.write(f"{GLUE} {pin} {' '.join(nets)}\n")
                        n += 1
                continue
            if path not in top["cells"]:
                sys.exit(f"hk_pnr_budget: no instance {path} in the top level")
            conns = top["cells"][path]["connections"]
            for port, bits in sorted(conns.items()):
                if port in CLOCK_PINS or is_reset(port):
                    continue
                for i, b in enumerate(bits):
                    pin = port if len(bits) == 1 else f"{port}[{i}]"
                    if isinstance(b, str):
                        out.write(f"{path} {pin} const\n")
                    else:
                        out.write(f"{path} {pin} {' '.join(names.get(b, ['none']))}\n")
                    n += 1
    print(f"hk_pnr_budget: {n} unit pins mapped")


def do_budget(work, port_clocks):
    """port_clocks: instance path -> list of (second-clock role, pin prefix, its period) for
    units with a second clock (the glue has two)."""
    unit_of = {path: name for name, path in read_units(work)}
    budgets = {}
    hold_out = set()
    hold_edge = set()
    hold_in = {}
    no_arrival = set()
    timed = set()
    counts = {"timed": 0, "at a port": 0, "no arrival": 0, "no required time": 0,
              "negative slack": 0}
    rows = []
    with open(f"{work}/budget/timing.txt") as f:
        for line in f:
            fields = line.split()
            if len(fields) != 8:
                sys.exit(f"hk_pnr_budget: timing.txt line not understood: {line.strip()}")
            rows.append(fields)
    # Unit pins per net (the glue between units is not counted: a net through a glue cell is
    # two nets).
    pins_on_net = {}
    for fields in rows:
        if fields[6] != "const":
            pins_on_net[fields[6]] = pins_on_net.get(fields[6], 0) + 1
    for path, pin, direction, arr, slack, on_port, net, amin in rows:
        role, period = "fab", FAB_PERIOD
        for r, prefix, p in port_clocks.get(path, []):
            if pin.startswith(prefix):
                role, period = r, p
                break
        w = period - SETUP_UNC
        if arr == "none":
            x = 0.0
            counts["no arrival"] += 1
        elif slack == "none":
            x = w
            counts["no required time"] += 1
        else:
            a, s = float(arr), float(slack)
            if on_port == "port" and pins_on_net[net] == 1:
                # The port's own constraint: the unit takes the whole slack.
                x = a if direction == "in" else a + s
                counts["at a port"] += 1
            else:
                # R = W - S - A, so A + R + 2 D = W - S + 2 D.
                allow = WIRE_ALLOWANCE
                x = a + s * (a + allow) / max(w - s + 2.0 * allow, 1.0)
                counts["timed"] += 1
            # Rise and fall may differ slightly: X is kept within the period.
            x = min(max(x, 0.0), w)
            if s < 0:
                counts["negative slack"] += 1
        d = x if direction == "in" else w - x
        key = (unit_of[path], pin)
        (no_arrival if arr == "none" else timed).add(key)
        if key not in budgets or d > budgets[key][1]:
            budgets[key] = (role, d)
        # Hold of an input: credit for HOLD_CREDIT of the earliest arrival at the boundary (the
        # driver's clock-to-Q and logic at the fast corner), the smallest over the instances.
        if direction == "in":
            m = HOLD_CREDIT * float(amin) if amin != "none" else 0.0
            m = max(m, 0.0)
            if key not in hold_in or m < hold_in[key]:
                hold_in[key] = m
        # Hold of an output: the port's own minimum delay on a top-level port, none towards
        # another unit (the receiving side meets hold alone).
        if direction == "out":
            if on_port == "port":
                hold_edge.add(key)
            hold_out.add(key)
    per_unit = {}
    for (unit, pin), (role, d) in budgets.items():
        hold = ""
        if (unit, pin) in no_arrival and (unit, pin) not in timed:
            hold = " const"
        elif (unit, pin) in hold_out:
            hold = " edge" if (unit, pin) in hold_edge else " none"
        elif (unit, pin) in hold_in:
            hold = f" {hold_in[(unit, pin)]:.1f}"
        per_unit.setdefault(unit, []).append((pin, role, d, hold))
    for unit, pins in per_unit.items():
        with open(f"{work}/budget/{unit}.tcl", "w") as out:
            out.write(f"# Boundary budget of {unit}, written by syn/hk_pnr_budget.py.\n")
            for pin, role, d, hold in sorted(pins):
                out.write(f"hk_budget {{{pin}}} {role} {d:.1f}{hold}\n")
    with open(f"{work}/budget/summary.txt", "w") as out:
        for k, v in counts.items():
            out.write(f"{k} {v}\n")
    print("hk_pnr_budget: " + ", ".join(f"{k} {v}" for k, v in counts.items()))


def main():
    if len(sys.argv) < 3 or sys.argv[1] not in ("map", "budget"):
        sys.exit("usage: hk_pnr_budget.py map|budget WORK [instance role prefix period ...]")
    if sys.argv[1] == "map":
        do_map(sys.argv[2])
    else:
        rest = sys.argv[3:]
        clocks = {}
        for i in range(0, len(rest), 4):
            clocks.setdefault(rest[i], []).append((rest[i + 1], rest[i + 2],
                                                  float(rest[i + 3])))
        do_budget(sys.argv[2], clocks)


if __name__ == "__main__":
    main()
