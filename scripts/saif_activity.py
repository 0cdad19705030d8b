#!/usr/bin/env python3
"""Write the activity of every signal below one instance of a Verilator SAIF file.

Usage: saif_activity.py IN OUT SCOPE, with SCOPE as a/b/c. Each line of OUT gives a signal
by its path below SCOPE (u_router.g_input[0].u_ibuf.jn_slot[1]), its toggles per clock
cycle and its duty. OpenSTA's read_saif annotates top-level ports only, so syn/power.tcl
sets these figures on the register outputs, whose names keep the RTL signal names.

Verilator's SAIF counts the time before the dump started as low and a toggle at its start. The
duty is therefore taken over the dump window, whose length is twice the high time of clk, and a
signal high over the whole window gets no toggle.
"""
import re
import sys

NET = re.compile(r"^\((\S+) \(T0 (\d+)\) \(T1 (\d+)\).*\(TC (\d+)\)\)$")


def main():
    source, target, scope = sys.argv[1:4]
    wanted = scope.split("/")
    path = []
    signals = []
    cycles = None
    window = None
    in_net = False
    scopes = set()
    with open(source) as handle:
        for line in handle:
            text = line.strip()
            if text.startswith("(INSTANCE "):
                path.append(text.split(None, 1)[1].replace("\\", ""))
                if len(path) <= len(wanted):
                    scopes.add("/".join(path))
            elif text == "(NET":
                in_net = True
            elif text == ")":
                if in_net:
                    in_net = False
                elif path:
                    path.pop()
            elif in_net and path[:len(wanted)] == wanted:
                match = NET.match(text)
                if not match:
                    continue
                name = match.group(1).replace("\\", "")
                low, high, toggles = (int(match.group(index)) for index in (2, 3, 4))
                full = ".".join(path[len(wanted):] + [name])
                if full == "clk":
                    cycles = toggles / 2
                    window = 2 * high
                signals.append((full, toggles, high))
    if not cycles:
        near = sorted(name for name in scopes if name.count("/") == len(wanted) - 1)[:5]
        sys.exit(f"saif_activity: no clk in {scope} of {source} (scopes at that depth: "
                 f"{', '.join(near) or 'none'})")
    with open(target, "w") as out:
        for full, toggles, high in signals:
            duty = min(1.0, high / window)
            if high >= window:
                toggles = 0
            out.write(f"{full} {toggles / cycles:.6g} {duty:.4g}\n")
    print(f"{scope}: {len(signals)} signals over {cycles:.0f} clock cycles")


if __name__ == "__main__":
    main()
