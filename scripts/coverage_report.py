#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : coverage figures per unit against the target
# =============================================================================
"""Usage: coverage_report.py <merged.dat> <exclusions.txt>
       coverage_report.py --check <exclusions.txt>"""

import re
import sys
from collections import defaultdict

TARGET = 90.0


def find_span(path, kind, name):
    """First and last line of the one function or task of that name in path."""
    try:
        text = open(path, encoding="utf-8").read()
    except OSError as error:
        return f"{path}: {error.strerror}"

    # Comments blanked, line breaks kept
    text = re.sub(r"/\*.*?\*/", lambda block: "\n" * block[0].count("\n"), text, flags=re.S)
    lines = [re.sub(r"//.*", "", line) for line in text.split("\n")]

    heads = [index for index, line in enumerate(lines)
             if re.search(rf"\b{kind}\b.*\b{name}\s*[(;]", line)]
    if len(heads) != 1:
        return f"{kind} {name} found {len(heads)} times in {path}, not once"
    for index in range(heads[0] + 1, len(lines)):
        if re.search(rf"\bend{kind}\b", lines[index]):
            return heads[0] + 1, index + 1
        if re.search(rf"\b{kind}\b", lines[index]):
            break
    return f"{kind} {name} in {path} has no end{kind}"


def read_exclusions(exclusion_file):
    """Excluded line ranges, known misses and errors of the exclusion file."""
    errors, excluded, known_misses = [], [], {}

    # "<file> function|task <name> <reason>" or "cover <name> <reason>"
    for number, text in enumerate(open(exclusion_file), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        cover = re.fullmatch(r"cover\s+(\S+)\s+(\S.*)", text)
        code = re.fullmatch(r"(rtl/\S+)\s+(function|task)\s+(\w+)\s+(\S.*)", text)
        if cover:
            known_misses[cover[1]] = cover[2]
        elif code:
            span = find_span(code[1], code[2], code[3])
            if isinstance(span, str):
                errors.append(f"{exclusion_file}:{number}: {span}")
            else:
                excluded.append([code[1], span[0], span[1], f"{code[2]} {code[3]}", set()])
        else:
            errors.append(f"{exclusion_file}:{number}: no reason or unparsed: {text}")
    return excluded, known_misses, errors


def main(merged, exclusion_file):
    excluded, known_misses, errors = read_exclusions(exclusion_file)

    # Points, with every instance of a line counted once
    points = defaultdict(int)
    for number, line in enumerate(open(merged, encoding="latin-1"), 1):
        if line.startswith("#") or not line.strip():
            continue
        record = re.fullmatch(r"C '(.*)' (\d+)\n?", line)
        fields = dict(re.findall("\x01([^\x02]*)\x02([^\x01]*)", record[1])) if record else {}
        kind = fields.get("page", "").split("/")[0]
        if kind not in ("v_line", "v_branch", "v_user") or "f" not in fields or "l" not in fields:
            errors.append(f"{merged}:{number}: unparsed line")
            continue
        path = fields["f"]
        if kind == "v_user":
            # Hierarchy below the top module, ending in the cover label
            hier = re.sub(r"^(TOP\.)?(\w+)\.(\2\.)?", "", fields.get("h", ""))
            label = fields.get("o", "")
            name = hier if hier.endswith("." + label) else f"{hier}.{label}"
            points[("cover", name)] += int(record[2])
            continue
        if not path.startswith("rtl/") or path.startswith("rtl/macros/"):
            continue
        line_number = int(fields["l"])
        hits = [entry for entry in excluded if path == entry[0] and entry[1] <= line_number <= entry[2]]
        if hits:
            for entry in hits:
                entry[4].add((kind, fields["l"], fields.get("n", ""), fields.get("o", "")))
            if int(record[2]):
                errors.append(f"excluded point hit: {path}:{fields['l']} {fields.get('o', '')} "
                              f"({int(record[2])} times)")
            continue
        points[(kind, path, fields["l"], fields.get("n", ""), fields.get("o", ""))] += int(record[2])

    # Lines and branches per unit
    totals = defaultdict(lambda: {"v_line": [0, 0], "v_branch": [0, 0]})
    covers = {}
    for key, count in points.items():
        if key[0] == "cover":
            covers[key[1]] = count
            continue
        kind, path = key[0], key[1]
        unit = path.split("/")[1] if path.count("/") > 1 else "pkg"
        for name in (unit, "total"):
            totals[name][kind][0] += 1
            totals[name][kind][1] += count > 0

    def percent(pair):
        return 100.0 * pair[1] / pair[0] if pair[0] else 100.0

    print(f"{'unit':<12} {'line points':>13} {'lines':>7} {'branch points':>15} {'branches':>9}")
    for unit in sorted(u for u in totals if u != "total") + ["total"]:
        lines, branches = totals[unit]["v_line"], totals[unit]["v_branch"]
        verdict = ""
        if percent(lines) < TARGET or percent(branches) < TARGET:
            verdict = "  below target"
            errors.append(f"{unit} below {TARGET:.0f}%")
        print(f"{unit:<12} {lines[1]:>6} of {lines[0]:<3} {percent(lines):6.1f}% "
              f"{branches[1]:>8} of {branches[0]:<3} {percent(branches):8.1f}%{verdict}")

    # Cover points
    print(f"\n{'cover point':<60} {'hits':>8}")
    for name in sorted(covers):
        note = ""
        if covers[name] == 0 and name in known_misses:
            note = f"  known miss: {known_misses[name]}"
        elif covers[name] == 0:
            note = "  NOT HIT"
            errors.append(f"cover point {name} not hit")
        print(f"{name:<60} {covers[name]:>8}{note}")
    for name in sorted(set(known_misses) - set(covers)):
        errors.append(f"known miss {name} names no cover point")
    for name in sorted(set(known_misses) & set(covers)):
        if covers[name]:
            errors.append(f"known miss {name} is hit")
    hit = sum(count > 0 for count in covers.values())
    print(f"cover points: {hit} of {len(covers)} hit, {len(excluded)} exclusions")
    if not covers:
        errors.append("no cover points in the data")

    # Exclusions in force
    print(f"\n{'exclusion':<60} {'lines':>9} {'points':>7}")
    for path, start, stop, name, removed in excluded:
        print(f"{path + ' ' + name:<60} {start:>4}-{stop:<4} {len(removed):>7}")
        if not removed:
            errors.append(f"exclusion {path} {name} excludes no point")

    for error in errors:
        print(f"coverage: {error}")
    print("coverage: FAIL" if errors else "coverage: PASS")
    return 1 if errors else 0


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit(__doc__)
    if sys.argv[1] == "--check":
        problems = read_exclusions(sys.argv[2])[2]
        for message in problems:
            print(f"coverage: {message}")
        sys.exit(1 if problems else 0)
    sys.exit(main(sys.argv[1], sys.argv[2]))
