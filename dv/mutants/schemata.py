#!/usr/bin/env python3
"""
usage: schemata.py TABLE OUT_DIR TEST...   writes OUT_DIR/rtl and OUT_DIR/rows.tsv (id, then schemata or copy)
       schemata.py TABLE --copies           lists the rows that run on their own copies
       schemata.py TABLE --tests            lists the tests with a row in a schemata

The schemata is described in doc/verification.rst, Mutants.
"""
import glob
import os
import re
import shutil
import sys

PORT = re.compile(r"^\s*(input|output|inout)\b\s*(.*?)\s*\b(\w+)\s*((?:\[[^\]]*\]\s*)*),?\s*(//.*)?$")
PARAM = re.compile(r"^\s*parameter\b[^=]*?\b(\w+)\s*(?:\[[^\]]*\]\s*)*=")


def read_rows(table, tests=None):
    rows = []
    with open(table) as handle:
        for text in handle:
            fields = text.rstrip("\n").split("\t")
            if len(fields) < 8 or not re.fullmatch(r"M[0-9]+", fields[0]):
                continue
            if tests is not None and fields[7] not in tests:
                continue
            rows.append({"id": fields[0], "file": fields[2], "line": int(fields[3]),
                         "old": fields[5], "new": fields[6], "test": fields[7]})
    return rows


def module_span(lines, index):
    start = None
    for number in range(index, -1, -1):
        if re.match(r"^\s*endmodule\b", lines[number]) and number != index:
            return None
        match = re.match(r"^\s*module\s+(\w+)", lines[number])
        if match:
            start = number
            name = match.group(1)
            break
    if start is None:
        return None
    for number in range(index, len(lines)):
        if re.match(r"^\s*endmodule\b", lines[number]):
            return name, start, number
    return None


def header_end(lines, start, end):
    for number in range(start, end):
        if re.match(r"^\s*\)\s*;", lines[number]):
            return number
    return None


def instance_names(rtl, module):
    names = set()
    pattern = re.compile(r"^\s*" + module + r"\b\s*(?:#\s*\(.*)?$|^\s*" + module + r"\s+(\w+)\s*\(")
    for path in glob.glob(os.path.join(rtl, "*", "*.sv")):
        with open(path) as handle:
            lines = handle.readlines()
        for number, text in enumerate(lines):
            match = pattern.match(text)
            if not match:
                continue
            if match.group(1):
                names.add(match.group(1))
                continue
            # the instance name follows the closing parenthesis of the parameters
            for later in lines[number + 1:number + 40]:
                found = re.match(r"^\s*\)\s*(\w+)\s*\(", later)
                if found:
                    names.add(found.group(1))
                    break
    return names


def reached_into(module, rtl):
    """A path through an instance of the module, from a testbench, an assertion or the parent, would end in the
    wrapper."""
    names = instance_names(rtl, module)
    if not names:
        return False
    sources = [path for path in glob.glob("dv/**/*.sv*", recursive=True) if not path.startswith("dv/mutants/")]
    sources += glob.glob(os.path.join(rtl, "*", "*.sv"))
    # the parent names its own instance without a leading dot
    pattern = re.compile(r"(?<![\w$])(" + "|".join(sorted(names)) + r")\.[A-Za-z_]")
    for path in sources:
        with open(path) as handle:
            if pattern.search(handle.read()):
                return True
    return False


def output_decl(kind, name, dims, suffix):
    kind = re.sub(r"^(wire|var)\b\s*", "", kind)
    if kind == "" or kind.startswith("[") or kind.startswith("signed"):
        kind = ("logic " + kind).strip()
    return f"  {kind} {name}_{suffix} {dims};".replace(" ;", ";")


def wrapper(name, header, rows):
    ports = []
    params = []
    for text in header[1:]:
        match = PORT.match(text)
        if match:
            if match.group(1) == "inout":
                raise ValueError("inout port")
            ports.append((match.group(1), match.group(2), match.group(3), match.group(4).strip()))
            continue
        match = PARAM.match(text)
        if match:
            params.append(match.group(1))
    if not ports:
        raise ValueError("no ANSI ports")
    # an unchosen copy is quiet only while held in reset
    if not any(port[0] == "input" and port[2] == "rst_ni" for port in ports):
        raise ValueError("no rst_ni")
    copies = ["none"] + [row["id"] for row in rows]
    numbers = ", ".join(str(int(row["id"][1:])) for row in rows)

    body = list(header)
    body.append("\n  int mutant;\n  logic run_none;\n")
    for row in rows:
        body.append(f"  logic run_{row['id']};\n")
    body.append("\n  initial begin\n")
    body.append('    if (!$value$plusargs("mutant=M%d", mutant)) mutant = 0;\n')
    body.append("  end\n\n")
    body.append(f"  assign run_none = !(mutant inside {{{numbers}}});\n")
    for row in rows:
        body.append(f"  assign run_{row['id']} = mutant == {int(row['id'][1:])};\n")
    body.append("\n")
    for copy in copies:
        for direction, kind, port, dims in ports:
            if direction == "output":
                body.append(output_decl(kind, port, dims, copy) + "\n")
    for copy in copies:
        body.append(f"\n  {name}_mutant_{copy}")
        if params:
            body.append(" #(\n" + ",\n".join(f"      .{p}({p})" for p in params) + "\n  )")
        body.append(f" u_{copy} (\n")
        connections = []
        for direction, kind, port, dims in ports:
            if direction == "output":
                connections.append(f"      .{port}({port}_{copy})")
            elif port == "rst_ni":
                connections.append(f"      .{port}({port} && run_{copy})")
            else:
                connections.append(f"      .{port}({port})")
        body.append(",\n".join(connections) + "\n  );\n")
    body.append("\n  always_comb begin\n")
    for direction, kind, port, dims in ports:
        if direction == "output":
            body.append(f"    {port} = {port}_none;\n")
    for row in rows:
        body.append(f"    if (run_{row['id']}) begin\n")
        for direction, kind, port, dims in ports:
            if direction == "output":
                body.append(f"      {port} = {port}_{row['id']};\n")
        body.append("    end\n")
    body.append("  end\n\nendmodule\n")
    return body


STATEMENT = re.compile(r"^(assign\s+)?(\S.*?)\s*(<=|=)\s*(.+);$")
DECLARATION = re.compile(r"^(localparam|parameter|logic|bit|int|integer|wire|reg|var|const|automatic|static)\b")
CONDITION = re.compile(r"^((?:end\s+)?(?:else\s+)?if)\s*\((.*)\)\s*begin$")
CONNECTION = re.compile(r"^\.(\w+)\s*\((.*)\)\s*(,?)$")
PARAMETER_NAME = re.compile(r"^[A-Z][A-Z0-9_]*$")


def line_form(row):
    """The row's line with both texts behind the selector, where the line is a whole statement, an if or a
    named port connection."""
    chosen = f"(mutant == {int(row['id'][1:])})"
    old, new = STATEMENT.match(row["old"]), STATEMENT.match(row["new"])
    if old and new and old.group(1, 2, 3) == new.group(1, 2, 3) and ";" not in old.group(4) + new.group(4) \
            and not DECLARATION.match(old.group(2)):
        return f"{old.group(1) or ''}{old.group(2)} {old.group(3)} {chosen} ? ({new.group(4)}) : ({old.group(4)});"
    old, new = CONDITION.match(row["old"]), CONDITION.match(row["new"])
    if old and new and old.group(1) == new.group(1):
        return f"{old.group(1)} ({chosen} ? ({new.group(2)}) : ({old.group(2)})) begin"
    old, new = CONNECTION.match(row["old"]), CONNECTION.match(row["new"])
    # a parameter override must stay constant, so it cannot take the selector
    if old and new and old.group(1, 3) == new.group(1, 3) and not PARAMETER_NAME.match(old.group(1)):
        return f".{old.group(1)} ({chosen} ? ({new.group(2)}) : ({old.group(2)})){old.group(3)}"
    return None


def place(rows):
    """Sorts the rows of each module into line forms, copies behind a wrapper and rows left to a copy of rtl/."""
    by_module = {}
    for row in rows:
        try:
            with open(row["file"]) as handle:
                lines = handle.readlines()
        except OSError:
            continue
        index = row["line"] - 1
        if index >= len(lines) or lines[index].strip() != row["old"]:
            continue
        span = module_span(lines, index)
        if span is None:
            continue
        by_module.setdefault((row["file"], span), []).append(row)

    # A line form adds no logic, so it is preferred. Two rows on one line cannot both take it.
    placed = {}
    for (path, (name, start, end)), module_rows in by_module.items():
        with open(path) as handle:
            lines = handle.readlines()
        last = header_end(lines, start, end)
        if last is None:
            continue
        taken = set()
        line_rows, other_rows = [], []
        for row in module_rows:
            if row["line"] not in taken and line_form(row):
                taken.add(row["line"])
                line_rows.append(row)
            else:
                other_rows.append(row)
        text = None
        if other_rows and not reached_into(name, "rtl"):
            try:
                text = wrapper(name, lines[start:last + 1], other_rows)
            except ValueError:
                pass
        if text is None:
            other_rows = []
        if line_rows or other_rows:
            placed[(path, name, start, end)] = (line_rows, other_rows, text, last)
    return placed


SELECTOR = ["\n", "  int mutant;\n", "\n", "  initial begin\n",
            '    if (!$value$plusargs("mutant=M%d", mutant)) mutant = 0;\n', "  end\n"]


def write(placed, rows, out):
    rtl = os.path.join(out, "rtl")
    shutil.rmtree(out, ignore_errors=True)
    shutil.copytree("rtl", rtl)
    by_file = {}
    for (path, name, start, end), entry in placed.items():
        by_file.setdefault(path, []).append((start, end, name) + entry)

    for path, modules in by_file.items():
        with open(path) as handle:
            lines = handle.readlines()
        # later modules first, so that the line numbers of earlier ones still hold
        for start, end, name, line_rows, other_rows, text, last in sorted(modules, key=lambda module: -module[0]):
            module = lines[start:end + 1]
            for row in line_rows:
                offset = row["line"] - 1 - start
                indent = re.match(r"^\s*", module[offset]).group(0)
                module[offset] = indent + line_form(row) + "\n"
            inside = last + 1 - start
            if not other_rows:
                lines[start:end + 1] = module[:inside] + SELECTOR + module[inside:]
                continue
            copies = []
            for copy in [None] + other_rows:
                renamed = list(module)
                suffix = "none" if copy is None else copy["id"]
                renamed[0] = re.sub(r"\bmodule\s+" + name + r"\b", f"module {name}_mutant_{suffix}", renamed[0])
                if copy is not None:
                    offset = copy["line"] - 1 - start
                    renamed[offset] = renamed[offset].replace(copy["old"], copy["new"], 1)
                if line_rows:
                    renamed = renamed[:inside] + SELECTOR + renamed[inside:]
                copies.extend(renamed + ["\n"])
            lines[start:end + 1] = copies + text
        with open(os.path.join(out, path), "w") as handle:
            handle.writelines(lines)

    with open(os.path.join(out, "rows.tsv"), "w") as handle:
        for row in rows:
            handle.write(f"{row['id']}\t{'schemata' if row['id'] in schemata_ids(placed) else 'copy'}\n")


def schemata_ids(placed):
    return {row["id"] for line_rows, other_rows, text, last in placed.values() for row in line_rows + other_rows}


def main():
    table = sys.argv[1]
    if sys.argv[2] in ("--copies", "--tests"):
        rows = read_rows(table)
        inside = schemata_ids(place(rows))
        if sys.argv[2] == "--copies":
            print(" ".join(row["id"] for row in rows if row["id"] not in inside))
        else:
            print(" ".join(sorted({row["test"] for row in rows if row["id"] in inside})))
        return
    out = sys.argv[2]
    rows = read_rows(table, set(sys.argv[3:]))
    write(place(rows), rows, out)


if __name__ == "__main__":
    main()
