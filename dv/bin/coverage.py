#!/usr/bin/env python3
"""Code and functional coverage of the RTL from the top-level tests (make coverage).

Builds ri_tb_top (dv/tb/tb.f) for Sensor-hub, then Vision-inference, with the flags of
dv/bin/runtests.py plus --coverage-line (lines and branches) and --coverage-user (the
covergroups of dv/env/ri_coverage.svh and the cover properties of the RTL), with the
exclusions of lint/coverage_waivers.vlt when that file exists. Runs every ri_tb_top test of
dv/tests/tests.list for each configuration, merges the data with verilator_coverage and
reports the lines and branches covered in files under rtl/ (per unit and in total; both
configurations merged) and every cover point with its hit count. Lines are the lcov lines
that verilator_coverage writes for the line and branch points (a line counts as hit when
any point on it was hit); branches are Verilator's branch points (if/else arms, case items),
each counted once over all instances. Verilator puts no point on a continuous assignment.
Exits non-zero when a build or a test fails (tests named in the README's known-issues list
are reported and left out of the merge, as in make test) or when the coverage data cannot
be read. A figure below the 90 % target is reported; it does not fail this script.
Usage: coverage.py [--work DIR] [--configs sensor,vision] [--no-perf] [--jobs N]
(work folder: --work, else $RI_COV_DIR, else build/cov).
"""
import argparse, concurrent.futures as cf, os, subprocess, sys, time
from collections import defaultdict

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from runtests import ROOT, VFLAGS, load_tests, known_failures  # noqa: E402

TOP, FLIST, TARGET = "ri_tb_top", "dv/tb/tb.f", 90.0
WAIVERS = "lint/coverage_waivers.vlt"


def sh(cmd, log, mode="w"):
    with open(log, mode) as f:
        return subprocess.call(cmd, cwd=ROOT, stdout=f, stderr=subprocess.STDOUT) == 0


def run_test(t, mdir, timeout):
    seed = next((a.split("=", 1)[1] for a in t["args"] if a.startswith("+SEED=")), "1")
    dat = os.path.join(mdir, t["name"] + ".dat")
    if os.path.exists(dat):
        os.remove(dat)
    cmd = [os.path.join(mdir, "sim"), *t["args"], "+verilator+rand+reset+2",
           f"+verilator+seed+{seed}", f"+verilator+coverage+file+{dat}"]
    start = time.time()
    try:
        out = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, timeout=timeout)
        text = out.stdout + out.stderr
    except subprocess.TimeoutExpired as e:
        text = (e.stdout or b"").decode(errors="replace") + "\nRESULT: FAIL wall-clock time-out"
    open(os.path.join(mdir, t["name"] + ".log"), "w").write(text)
    res = [l.strip() for l in text.splitlines() if l.startswith("RESULT:")]
    why = res[-1] if res else "no RESULT line"
    if why == "RESULT: PASS" and not os.path.exists(dat):
        why = "no coverage file written"
    return t, why == "RESULT: PASS", why, dat, time.time() - start


def config_flow(cfg, tests, work, jobs, timeout):
    """Builds one configuration and runs its tests; returns (build ok, results)."""
    mdir = os.path.join(work, cfg)
    os.makedirs(mdir, exist_ok=True)
    cmd = ["verilator", *VFLAGS, "--coverage-line", "--coverage-user", "-j", str(jobs),
           "-f", FLIST, "--top-module", TOP, "-Mdir", mdir, "-o", "sim"]
    if os.path.exists(os.path.join(ROOT, WAIVERS)):
        cmd.insert(1, WAIVERS)
    if cfg == "sensor":
        cmd.append("+define+RI_CONFIG_SENSOR")
    start = time.time()
    ok = sh(cmd, os.path.join(mdir, "build.log"))
    print(f"BUILD {'ok    ' if ok else 'FAILED'} {TOP} {cfg} {time.time() - start:6.0f}s"
          f"  ({mdir}/build.log)", flush=True)
    if not ok:
        return False, []
    with cf.ThreadPoolExecutor(max_workers=jobs) as ex:
        return True, list(ex.map(lambda t: run_test(t, mdir, timeout), tests))


def read_lines(path):
    """lcov file -> {rtl file: {line: count}}, files under rtl/ only."""
    files, cur = {}, None
    for line in open(path):
        key, _, val = line.strip().partition(":")
        if key == "SF":
            name = os.path.relpath(os.path.join(ROOT, val), ROOT)
            cur = files.setdefault(name, {}) if name.startswith("rtl/") else None
        elif cur is not None and key == "DA":
            ln, cnt = val.split(",")[:2]
            cur[int(ln)] = max(cur.get(int(ln), 0), int(cnt))
    return files


def read_points(path):
    """Verilator coverage file -> ({rtl file: {branch arm: count}}, {(type, name): count}).
    A branch arm (file, line, column, arm) counts once over all instances and
    parameterizations; covergroup bins and cover properties are kept by name."""
    arms, pts = defaultdict(lambda: defaultdict(int)), defaultdict(int)
    for line in open(path, encoding="latin-1"):
        if not line.startswith("C '"):
            continue
        body, cnt = line[3:].rstrip().rsplit("' ", 1)
        kv = dict(f.split("\x02", 1) for f in body.split("\x01") if "\x02" in f)
        name = os.path.relpath(os.path.join(ROOT, kv.get("f", "")), ROOT)
        if kv.get("t") == "branch" and name.startswith("rtl/"):
            arms[name][(kv.get("l"), kv.get("n"), kv.get("o"))] += int(cnt)
        elif kv.get("t") in ("covergroup", "user"):
            pts[(kv["t"], kv.get("h", "?").replace("__vlAnonCG_", ""))] += int(cnt)
    return arms, pts


def pct(hit, tot):
    return 100.0 * hit / tot if tot else 100.0


def report(files, arms, pts):
    units = defaultdict(lambda: [0, 0, 0, 0])
    rows = []
    for name in sorted(set(files) | set(arms)):
        das, brs = files.get(name, {}).values(), arms.get(name, {}).values()
        st = [sum(c > 0 for c in das), len(das), sum(c > 0 for c in brs), len(brs)]
        rows.append((pct(st[0], st[1]), name, st))
        u = units[name.split("/")[1]]
        for i in range(4):
            u[i] += st[i]
    print(f"\n{'unit':<8} {'lines':>16} {'branches':>16}")
    tot = [0, 0, 0, 0]
    for unit, u in sorted(units.items()):
        print(f"{unit:<8} {u[0]:>5}/{u[1]:<5} {pct(u[0], u[1]):5.1f}% "
              f"{u[2]:>5}/{u[3]:<5} {pct(u[2], u[3]):5.1f}%")
        tot = [a + b for a, b in zip(tot, u)]
    print(f"{'total':<8} {tot[0]:>5}/{tot[1]:<5} {pct(tot[0], tot[1]):5.1f}% "
          f"{tot[2]:>5}/{tot[3]:<5} {pct(tot[2], tot[3]):5.1f}%")
    print("\nleast covered files (lines, branches):")
    for p, name, st in sorted(rows)[:10]:
        print(f"  {name:<34} {p:5.1f}%  {pct(st[2], st[3]):5.1f}%  "
              f"({st[1] - st[0]} lines, {st[3] - st[2]} branches not hit)")
    print("\ncover points (hit count per bin, both configurations):")
    groups = defaultdict(list)
    for (typ, name), cnt in sorted(pts.items()):
        if typ == "covergroup":
            grp, _, binname = name.rpartition(".")
            groups[grp].append((binname, cnt))
    for grp, bins in groups.items():
        hit = sum(c > 0 for _, c in bins)
        print(f"  {grp:<22} {hit:>3}/{len(bins):<3} " + " ".join(f"{b}={c}" for b, c in bins))
    props = [(n, c) for (t, n), c in sorted(pts.items()) if t == "user"]
    print(f"\ncover properties: {sum(c > 0 for _, c in props)}/{len(props)} hit")
    for name, cnt in props:
        print(f"  {cnt:>9}  {name}")
    return pct(tot[0], tot[1]), pct(tot[2], tot[3]), bool(groups)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--work", default=os.environ.get("RI_COV_DIR", "build/cov"))
    ap.add_argument("--configs", default="sensor,vision")
    ap.add_argument("--no-perf", action="store_true", help="leave out the +TEST=perf runs")
    ap.add_argument("--jobs", type=int, default=4)
    ap.add_argument("--timeout", type=int, default=900)
    a = ap.parse_args()
    work = os.path.join(ROOT, a.work)
    cfgs = a.configs.split(",")
    start = time.time()
    known = known_failures()
    plan = {c: [t for t in load_tests() if t["top"] == TOP and t["flist"] == FLIST
                and t["cfg"] == c and not (a.no_perf and "+TEST=perf" in t["args"])]
            for c in cfgs}
    if not all(plan.values()):
        sys.exit("coverage: a configuration has no ri_tb_top test")
    jobs = max(1, a.jobs // len(cfgs))
    # Sensor-hub is listed first so that its build and tests start first
    with cf.ThreadPoolExecutor(max_workers=len(cfgs)) as ex:
        flows = dict(zip(cfgs, ex.map(
            lambda c: config_flow(c, plan[c], work, jobs, a.timeout), cfgs)))
    bad, dats = not all(ok for ok, _ in flows.values()), []
    for cfg in cfgs:
        for t, ok, why, dat, dt in flows[cfg][1]:
            state = "PASS  " if ok else ("KNOWN " if t["name"] in known else "FAIL  ")
            bad |= state == "FAIL  "
            dats += [dat] if ok else []
            print(f"{state} {cfg:<7} {t['name']:<22} {dt:6.1f}s  {'' if ok else why}")
    merged, info = os.path.join(work, "merged.dat"), os.path.join(work, "merged.info")
    only = {t: os.path.join(work, t + ".dat") for t in ("line", "branch")}
    for f in (merged, info, *only.values()):
        if os.path.exists(f):
            os.remove(f)
    # lines: verilator_coverage's lcov lines of the line and branch points (cover
    # properties also carry a line, so they are filtered out first)
    log = os.path.join(work, "merge.log")
    ok = bool(dats) and sh(["verilator_coverage", "--write", merged, *dats], log)
    for t, f in only.items():
        ok = ok and sh(["verilator_coverage", "--filter-type", t, "--write", f, merged], log, "a")
    ok = ok and sh(["verilator_coverage", "--write-info", info, *only.values()], log, "a")
    if not ok:
        sys.exit(f"coverage: FAIL cannot merge the coverage data ({log})")
    annotate = os.path.join(work, "annotate")
    sh(["verilator_coverage", "--annotate", annotate, *only.values()], log, "a")
    files = read_lines(info)
    arms, pts = read_points(merged)
    lines, branches, have_cg = report(files, arms, pts)
    if not files or not arms or not have_cg:
        sys.exit("coverage: FAIL no RTL line, branch or covergroup data in " + merged)
    runs = ", ".join(f"{c} {len(plan[c])} tests" for c in cfgs)
    print(f"\nrun: {runs}{' (perf tests left out)' if a.no_perf else ''}; "
          f"{len(dats)} coverage files merged; {time.time() - start:.0f}s; "
          f"uncovered lines marked in {annotate}")
    print(f"COVERAGE rtl branches={branches:.1f}% target={TARGET:.0f}%")
    print(f"COVERAGE rtl lines={lines:.1f}% target={TARGET:.0f}% (make coverage)")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
