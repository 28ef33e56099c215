#!/usr/bin/env python3
import collections
import json
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

OUT = ROOT / "build" / "cover"
EXCLUSIONS = ROOT / "dv" / "cover" / "exclusions.txt"
LIMIT = 90.0


def fail(message):
    print(f"coverage: {message}")
    print("coverage: FAILED")
    sys.exit(1)


def data_files():
    """Coverage files of every listed test, checked against the sources they were built from."""
    try:
        results = json.loads(run_tests.RESULTS.read_text())
    except (OSError, ValueError):
        fail("no test results, run make test first")
    builds, tests = run_tests.parse_manifests()
    known = run_tests.known_issues()
    files, problems, skipped = [], [], []
    for name, opts in tests:
        res = results["tests"].get(name)
        stale = res and run_tests.test_current(name, opts, res, builds)
        if res is None:
            problems.append(f"{name}: not run")
        elif stale:
            problems.append(f"{name}: stale, {stale}")
        elif res.get("seed") != run_tests.test_seed(name):
            problems.append(f"{name}: run on seed {res.get('seed')}, not its own")
        elif not res.get("coverage") or not (ROOT / res["coverage"]).exists():
            if name in known and not res["ok"]:
                skipped.append(name)
            else:
                problems.append(f"{name}: no coverage data")
        else:
            files.append(ROOT / res["coverage"])
    for line in problems[:20]:
        print(f"coverage: {line}")
    if len(problems) > 20:
        print(f"coverage: ... and {len(problems) - 20} more")
    for name in skipped:
        print(f"coverage: no data from {name} (failed, listed in known issues)")
    if not files:
        fail(f"no fresh data from any of {len(tests)} tests, run make test")
    return files, len(tests), problems


def read_points(path):
    """Points of a Verilator coverage file as (fields, count)."""
    points = []
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        body, _, count = line[3:].rpartition("' ")
        fields = dict(item.split("\x02", 1) for item in body.split("\x01")[1:])
        points.append((fields, int(count)))
    return points


def span(fields):
    """Source lines of a point, from its S field (for example 8-9 or 2,4-5). An implied else has none."""
    lines = set()
    if "S" not in fields:
        return lines
    for part in fields["S"].split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def function_lines(name, functions, where):
    """Lines from the header of each named function to its endfunction."""
    lines = set()
    text = (ROOT / name).read_text().splitlines() if (ROOT / name).exists() else []
    for function in functions:
        start = next((i for i, line in enumerate(text, 1)
                      if re.search(rf"\bfunction\b.*\b{function}\s*\(", line)), None)
        if start is None:
            fail(f"{EXCLUSIONS.name}:{where}: no function {function} in {name}")
        end = next(i for i, line in enumerate(text, 1) if i > start and "endfunction" in line)
        lines.update(range(start, end + 1))
    return lines


def read_exclusions():
    rules = []
    for lineno, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        target, _, reason = line.partition(" ")
        if not reason.strip():
            fail(f"{EXCLUSIONS.name}:{lineno}: exclusion without a reason")
        if target == "assertions":
            rules.append({"kind": "assertions", "where": lineno, "used": 0})
            continue
        if target.startswith("cover:"):
            rules.append({"kind": "cover", "key": target[6:], "where": lineno, "used": 0})
            continue
        match = re.fullmatch(r"(rtl/[\w./]+):function:([\w,]+)", target)
        if match:
            rules.append({"kind": "lines", "file": match.group(1), "where": lineno, "used": 0,
                          "lines": function_lines(match.group(1), match.group(2).split(","), lineno)})
            continue
        match = re.fullmatch(r"(rtl/[\w./]+):(\d+)(?:-(\d+))?", target)
        if not match:
            fail(f"{EXCLUSIONS.name}:{lineno}: cannot parse {target!r}")
        first = int(match.group(2))
        rules.append({"kind": "lines", "file": match.group(1), "where": lineno, "used": 0,
                      "lines": set(range(first, int(match.group(3) or first) + 1))})
    return rules


def checking_lines(name, cache={}):
    """Lines of an RTL file inside `ifndef SYNTHESIS regions, which hold the assertions."""
    if name not in cache:
        lines, depth = set(), 0
        for number, text in enumerate((ROOT / name).read_text().splitlines(), 1):
            word = text.strip().split()[:2]
            if word == ["`ifndef", "SYNTHESIS"] or (depth and word[:1] in (["`ifdef"], ["`ifndef"])):
                depth += 1
            elif depth and word[:1] == ["`endif"]:
                depth -= 1
            if depth:
                lines.add(number)
        cache[name] = lines
    return cache[name]


def declared_covers():
    """Cover labels of the bind files, each with its module, because two modules may share a label."""
    labels = set()
    for bind in sorted((ROOT / "dv" / "cover").glob("*.sv")):
        for module, body in re.findall(r"^module\s+(\w+)(.*?)^endmodule", bind.read_text(), re.M | re.S):
            labels.update(f"{module}.{label}" for label in
                          re.findall(r"^\s*(cov_\w+)\s*:\s*cover\s+property", body, re.M))
    return labels


def main():
    files, total_tests, problems = data_files()
    OUT.mkdir(parents=True, exist_ok=True)
    merged = OUT / "merged.dat"
    cmd = ["verilator_coverage", "--write", str(merged), *map(str, files)]
    if subprocess.run(cmd, cwd=ROOT).returncode != 0 or not merged.exists():
        fail("verilator_coverage could not merge the data")
    subprocess.run(["verilator_coverage", "--annotate", str(OUT / "annotated"), "--annotate-min", "1",
                    str(merged)], cwd=ROOT, stdout=subprocess.DEVNULL, check=False)

    rules = read_exclusions()
    line_hits = collections.defaultdict(dict)    # file -> line -> hit
    branch_hits = collections.defaultdict(dict)  # file -> (line, column, arm) -> hit
    cover_hits = collections.Counter()           # bind module and path below its instance -> count
    for fields, count in read_points(merged):
        kind = fields.get("t")
        if kind == "user":
            # Verilator names each parameter specialization with a suffix such as __pi2 or __Cz2
            module = re.sub(r"__[A-Za-z]+\d+$", "", fields.get("page", "").split("/", 1)[-1])
            path = fields.get("h", "").split(".u_cover.", 1)[-1]
            path = path.replace("__DOT__", ".").replace("__BRA__", "[").replace("__KET__", "]")
            cover_hits[f"{module}.{path}"] += count
            continue
        name = fields.get("f", "")
        if kind not in ("line", "branch") or not name.startswith("rtl/"):
            continue
        lines = span(fields) or {int(fields["l"])}
        for rule in rules:
            if ((rule["kind"] == "lines" and rule["file"] == name and lines & rule["lines"])
                    or (rule["kind"] == "assertions" and lines <= checking_lines(name))):
                rule["used"] += 1
                break
        else:
            for line in span(fields):
                line_hits[name][line] = line_hits[name].get(line, False) or count > 0
            if kind == "branch":
                key = (fields["l"], fields.get("n", ""), fields.get("o", ""))
                branch_hits[name][key] = branch_hits[name].get(key, False) or count > 0

    # PER-FILE TABLE
    def ratio(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'file':32s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s}")
    totals = [0, 0, 0, 0]
    for name in sorted(set(line_hits) | set(branch_hits)):
        lh, lt = sum(line_hits[name].values()), len(line_hits[name])
        bh, bt = sum(branch_hits[name].values()), len(branch_hits[name])
        totals = [totals[0] + lh, totals[1] + lt, totals[2] + bh, totals[3] + bt]
        print(f"{name:32s} {lh:6d}/{lt:<6d} {ratio(lh, lt):6.1f} {bh:6d}/{bt:<6d} {ratio(bh, bt):6.1f}")
    line_pct, branch_pct = ratio(totals[0], totals[1]), ratio(totals[2], totals[3])
    print(f"{'total':32s} {totals[0]:6d}/{totals[1]:<6d} {line_pct:6.1f} "
          f"{totals[2]:6d}/{totals[3]:<6d} {branch_pct:6.1f}")

    # COVER POINTS
    excluded = {}
    for rule in rules:
        if rule["kind"] == "cover":
            excluded[rule["key"]] = rule
    unhit = []
    for key in sorted(cover_hits):
        if cover_hits[key] == 0:
            rule = excluded.get(key)
            if rule:
                rule["used"] += 1
                print(f"cover {key}: not hit, excluded ({EXCLUSIONS.name}:{rule['where']})")
            else:
                unhit.append(key)
    seen = {f"{key.split('.', 1)[0]}.{key.rsplit('.', 1)[-1]}" for key in cover_hits}
    missing = sorted(declared_covers() - seen)
    hit = sum(1 for count in cover_hits.values() if count)
    print(f"cover points: {hit} of {len(cover_hits)} hit, from {len(files)} of {total_tests} tests")
    for key in unhit:
        print(f"cover {key}: not hit")
    for label in missing:
        print(f"cover {label}: declared in dv/cover but in no build")
    print(f"annotated sources: {(OUT / 'annotated').relative_to(ROOT)}")

    errors = []
    if problems:
        errors.append(f"data missing or stale for {len(problems)} of {total_tests} tests, "
                      "so the figures above cover only the rest")
    for rule in rules:
        if not rule["used"]:
            errors.append(f"{EXCLUSIONS.name}:{rule['where']} matches nothing")
    if line_pct < LIMIT:
        errors.append(f"line coverage {line_pct:.1f}% is below {LIMIT:.0f}%")
    if branch_pct < LIMIT:
        errors.append(f"branch coverage {branch_pct:.1f}% is below {LIMIT:.0f}%")
    if unhit:
        errors.append(f"{len(unhit)} cover points not hit")
    if missing:
        errors.append(f"{len(missing)} cover points in no build")
    for error in errors:
        print(f"coverage: {error}")
    print(f"coverage: lines {line_pct:.1f}%, branches {branch_pct:.1f}%, cover points {hit}/{len(cover_hits)}")
    print("coverage: FAILED" if errors else "coverage: PASSED")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
