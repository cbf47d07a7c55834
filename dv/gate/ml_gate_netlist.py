#!/usr/bin/env python3
import collections
import hashlib
import re
import sys

NAME = r"(?:\\\S+(?= )|[A-Za-z_][A-Za-z0-9_$]*)"
MODULE = re.compile(r"^(?:\(\*[^\n]*\*\)\n)*module (%s) ?\(.*?^endmodule\n" % NAME, re.S | re.M)
INSTANCE = re.compile(r"^  (%s) +(?:%s) *\(" % (NAME, NAME), re.M)


def read_modules(text):
    modules = collections.OrderedDict()
    for match in MODULE.finditer(text):
        modules[match.group(1)] = match.group(0)
    if not modules:
        sys.exit("ml_gate_netlist: no module found")
    for line in MODULE.sub("", text).splitlines():
        if line.strip() and not line.startswith("/*"):
            sys.exit("ml_gate_netlist: text outside the modules: %r" % line[:80])
    return modules


def base_name(name):
    return name.lstrip("\\").split("$")[0]


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: ml_gate_netlist.py NETLIST OUTPUT")
    source, output = sys.argv[1:]
    text = open(source).read()
    if "@" in text:
        sys.exit("ml_gate_netlist: %s holds an @, which the merge uses as a marker" % source)
    modules = read_modules(text)
    children = {
        name: [match.group(1) for match in INSTANCE.finditer(body) if match.group(1) in modules]
        for name, body in modules.items()
    }

    # LEAVES FIRST
    order = []
    state = {}

    def visit(name):
        if state.get(name) == "done":
            return
        if state.get(name) == "open":
            sys.exit("ml_gate_netlist: %s instantiates itself" % name)
        state[name] = "open"
        for child in children[name]:
            visit(child)
        state[name] = "done"
        order.append(name)

    for name in modules:
        visit(name)

    # MERGE
    # Yosys names each copy of a kept module after its instance path. Two copies are the
    # same logic when their text is the same once their children are merged, so a child
    # is first written as the index of its merged module.
    index_of = {}
    first_of = {}
    kept = []
    for name in order:
        body = modules[name]
        for child in set(children[name]):
            body = re.sub(r"^  %s +" % re.escape(child), "  @%d@ " % index_of[child], body,
                          flags=re.M)
        body = re.sub(r"^module %s ?\(" % re.escape(name), "module @@(", body, count=1,
                      flags=re.M)
        key = hashlib.sha256(body.encode()).hexdigest()
        if key not in first_of:
            first_of[key] = len(kept)
            kept.append((base_name(name), body))
        index_of[name] = first_of[key]

    # PLAIN NAMES
    # A module with one merged copy keeps the name of its source module, and one with
    # several gets a number (ml_fe_hist_0, ml_fe_hist_1).
    copies = collections.Counter(base for base, body in kept)
    numbered = collections.Counter()
    plain = []
    for base, body in kept:
        if copies[base] == 1:
            plain.append(base)
        else:
            plain.append("%s_%d" % (base, numbered[base]))
            numbered[base] += 1

    with open(output, "w") as out:
        for index, (base, body) in enumerate(kept):
            body = re.sub(r"@(\d+)@", lambda match: plain[int(match.group(1))], body)
            out.write(body.replace("module @@(", "module %s(" % plain[index], 1))
            out.write("\n")
    print("ml_gate_netlist: %d modules, %d after merging copies of the same text" %
          (len(modules), len(kept)))


if __name__ == "__main__":
    main()
