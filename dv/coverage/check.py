#!/usr/bin/env python3
"""Line, branch and cover-point figures of a merged Verilator coverage file."""

import argparse
import sys
from collections import defaultdict
from pathlib import Path

TARGET = 90.0
COVER_FILE = "dv/tb/nbf_cover.sv"


class Failure(Exception):
    pass


def read_points(path):
    points = []
    text = Path(path).read_text(errors="replace")
    for number, line in enumerate(text.splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        if not line.startswith("C '"):
            raise Failure(f"{path}:{number}: unparsed line")
        end = line.rfind("'")
        try:
            count = int(line[end + 1:].strip())
        except ValueError:
            raise Failure(f"{path}:{number}: unparsed count") from None
        fields = {}
        for item in line[3:end].split("\x01"):
            if item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        fields["count"] = count
        points.append(fields)
    return points


def read_exclusions(path):
    lines, waivers = [], {}
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        parts = [p.strip() for p in raw.split("|")]
        if len(parts) != 3 or not all(parts):
            raise Failure(f"{path}:{number}: needs three fields, file | text | reason")
        where, text, reason = parts
        if where == "cover":
            waivers[text] = reason
        else:
            lines.append({"file": where, "text": text, "reason": reason, "used": 0})
    return lines, waivers


def relative(name):
    index = name.rfind("rtl/")
    return name[index:] if index >= 0 else name


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("exclusions")
    parser.add_argument("--files", default="rtl/", help="measured sources, a path prefix")
    parser.add_argument("--cover", default=COVER_FILE, help="file of the cover points")
    parser.add_argument("--per-file", action="store_true", help="also print each file's figures")
    args = parser.parse_args()
    points = read_points(args.merged)
    exclusions, waivers = read_exclusions(args.exclusions)
    cover_file = args.cover

    # RTL points, summed over instances
    merged = defaultdict(int)
    for p in points:
        if p.get("t") in ("line", "branch") and relative(p.get("f", "")).startswith(args.files):
            key = (relative(p["f"]), int(p["l"]), p.get("n", ""), p["t"], p.get("o", ""))
            merged[key] += p["count"]
    if not merged:
        raise Failure(f"no line or branch points of {args.files} in the data")

    sources = {}
    kept = {}
    for key, count in merged.items():
        name, line = key[0], key[1]
        if name not in sources:
            if not Path(name).exists():
                raise Failure(f"source {name} not found")
            sources[name] = Path(name).read_text().splitlines()
        text = sources[name][line - 1] if line <= len(sources[name]) else ""
        rule = next((e for e in exclusions if e["file"] == name and e["text"] in text), None)
        if rule:
            rule["used"] += 1
        else:
            kept[key] = count

    for e in exclusions:
        if e["used"] == 0:
            raise Failure(f"exclusion matches nothing: {e['file']} | {e['text']}")

    failed = False
    print(f"excluded points: {sum(e['used'] for e in exclusions)} by {len(exclusions)} rules")
    for kind in ("line", "branch"):
        total = sum(1 for k in kept if k[3] == kind)
        hit = sum(1 for k, c in kept.items() if k[3] == kind and c > 0)
        if total == 0:
            raise Failure(f"no {kind} points left after exclusions")
        share = 100.0 * hit / total
        verdict = "ok" if share >= TARGET else "under target"
        print(f"{kind:6} coverage: {share:5.1f} % ({hit} of {total}), target {TARGET:.0f} %, {verdict}")
        failed |= share < TARGET

    if args.per_file:
        print("by file:")
        for name in sorted({k[0] for k in kept}):
            shares = []
            for kind in ("line", "branch"):
                keys = [k for k in kept if k[0] == name and k[3] == kind]
                hit = sum(1 for k in keys if kept[k] > 0)
                shares.append(f"{kind} {hit}/{len(keys)}")
            print(f"  {name}: {', '.join(shares)}")

    # Uncovered areas, largest first
    by_file = defaultdict(list)
    for key, count in kept.items():
        if count == 0:
            by_file[key[0]].append(key)
    print("uncovered points by file:")
    for name, keys in sorted(by_file.items(), key=lambda item: -len(item[1])):
        lines = sorted({k[1] for k in keys})
        shown = ", ".join(str(n) for n in lines[:12]) + (" ..." if len(lines) > 12 else "")
        print(f"  {len(keys):4} {name}: lines {shown}")

    # Cover points of the test plan
    covers = defaultdict(int)
    for p in points:
        if p.get("t") == "user" and p.get("f", "").endswith(cover_file):
            covers[p.get("o", "")] += p["count"]
    if not covers:
        raise Failure(f"no cover points of {cover_file} in the data")
    for name in waivers:
        if name not in covers:
            raise Failure(f"waiver names an unknown cover point: {name}")
    missed = [n for n, c in sorted(covers.items()) if c == 0]
    hit = len(covers) - len(missed)
    print(f"cover points: {hit} of {len(covers)} hit")
    for name in missed:
        if name in waivers:
            print(f"  missed, waived: {name} ({waivers[name]})")
        else:
            print(f"  missed: {name}")
            failed = True
    for name in sorted(waivers):
        if covers[name] > 0:
            print(f"  note: waived cover point {name} is hit, the waiver can go")

    print("coverage: FAIL" if failed else "coverage: PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (Failure, OSError) as error:
        print(f"coverage: FAIL, {error}")
        sys.exit(1)
