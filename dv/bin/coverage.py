#!/usr/bin/env python3
"""Code and functional coverage of the RTL from the top-level tests (make coverage).

Builds ri_tb_top (dv/tb/tb.f) for Sensor-hub and Vision-inference as runtests.py does,
with --coverage-line (lines and branches) and --coverage-user (the covergroups of dv/env
and the cover properties of the RTL) and the exclusions of lint/coverage_waivers.vlt, and
runs every ri_tb_top test of make test (runtests.py --suite ci; assertions on). --reuse
DIR takes the data of a `make test COVERAGE=1` run instead (runtests.py --cov-dir DIR:
same builds, same runs), after checking that its manifest is of the current tree and
holds every ri_tb_top test. Merges the data with verilator_coverage and reports the
lines and branches covered in files under rtl/ (per unit and in total; both
configurations merged), every covergroup bin and cover property with its hit count, and
writes the uncovered lines and branch arms per file to <work>/uncovered.txt. Lines are
the lcov lines that verilator_coverage writes for the line and branch points (a line
counts as hit when any point on it was hit);
branches are Verilator's branch points (if/else arms, case items), each counted once over
all instances and parameterizations. Verilator puts no point on a continuous assignment.
The exclusions of the waiver file (coverage_off -file -lines, each under a comment giving
its reason) are applied at build time and again to the data read here.
FAILS (exit 1) when a build or a test fails (tests named in the README's known-issues list
are reported and left out of the merge, as in make test), when the coverage data or a
report section cannot be read, when a waiver has no reason or points past its file, when
lines or branches are below 90 %, when a bin of a test-plan covergroup (dv/env) was
not hit (unless the waiver file excludes it, with its reason), or when an excluded bin
was hit. Cover properties of the RTL are reported; one not hit does not fail the run.
Each build folder (<work>/build_<config>) keeps a stamp of its inputs (the RTL, the
testbench, model, environment and test sources, the waiver file's coverage_off lines, the
flags); a build whose stamp matches the tree is used again, not rebuilt. --build-only
builds and stops (so that a Vision-inference build can run under a lock of its own);
--filter REGEX runs only the matching tests and takes the others' results from the logs
and coverage files of the work folder, as --report-only takes all of them; both fail
unless every configuration's build stamp matches the tree (data of one build only).
Usage: coverage.py [--work DIR] [--reuse DIR | --report-only | --build-only]
[--configs sensor,vision] [--filter REGEX] [--jobs N] [--build-jobs N]
(work folder: --work, else $RI_COV_DIR, else build/cov).
"""
import argparse, concurrent.futures as cf, fnmatch, glob, hashlib, json, os, re, shlex, \
    subprocess, sys, time
from collections import defaultdict

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import runtests  # noqa: E402
from runtests import ROOT  # noqa: E402

TOP, FLIST, TARGET = runtests.COV_TOP, "dv/tb/tb.f", 90.0
WAIVERS = runtests.COV_WAIVERS
PLAN_DIR = "dv/env/"  # covergroups of the test plan


def sh(cmd, log, mode="w"):
    with open(log, mode) as f:
        return subprocess.call(cmd, cwd=ROOT, stdout=f, stderr=subprocess.STDOUT) == 0


BIN_OFF = re.compile(r"^//\s*coverage_bin_off\s+(\S+)\s*:\s*(.*)$")


def read_waivers():
    """coverage_off lines of the waiver file -> ([(file glob, first, last)], {bin glob:
    reason}); exits on a waiver without a reason (a comment line right above it or above
    its group) or a bad line. A covergroup bin that no correct design can reach is
    excluded by a comment line '// coverage_bin_off <group.point.bin>: <reason>' (Verilator
    reads it as a comment; this script applies it)."""
    out, bins, reason, errs = [], {}, False, []
    for n, line in enumerate(open(os.path.join(ROOT, WAIVERS)), 1):
        s = line.strip()
        m = BIN_OFF.match(s)
        if m:
            if not m.group(2).strip():
                errs.append(f"{WAIVERS}:{n}: bin exclusion without a reason")
            bins[m.group(1)] = m.group(2).strip()
            continue
        if s.startswith("//"):
            reason = True
            continue
        if not s or s == "`verilator_config":
            reason = reason and bool(s)
            continue
        w = shlex.split(s)
        if w[0] != "coverage_off" or "-file" not in w or "-lines" not in w:
            errs.append(f"{WAIVERS}:{n}: not a 'coverage_off -file F -lines A-B' line")
            continue
        if not reason:
            errs.append(f"{WAIVERS}:{n}: exclusion without a reason above it")
        glob_, rng = w[w.index("-file") + 1], w[w.index("-lines") + 1]
        a, _, b = rng.partition("-")
        first, last = int(a), int(b or a)
        files = [f for f in rtl_files() if fnmatch.fnmatch(f, glob_)]
        if len(files) != 1:
            errs.append(f"{WAIVERS}:{n}: {glob_} matches {len(files)} RTL files")
        elif last > len(open(os.path.join(ROOT, files[0])).read().splitlines()):
            errs.append(f"{WAIVERS}:{n}: lines {rng} past the end of {files[0]}")
        out.append((glob_, first, last))
    if errs:
        sys.exit("coverage: FAIL\n  " + "\n  ".join(errs))
    return out, bins


def rtl_files():
    return sorted(os.path.relpath(os.path.join(d, f), ROOT)
                  for d, _, fs in os.walk(os.path.join(ROOT, "rtl")) for f in fs
                  if f.endswith(".sv"))


def waived(waivers, name, line):
    return any(fnmatch.fnmatch(name, g) and a <= line <= b for g, a, b in waivers)


BUILD_INPUTS = ("rtl", "dv/tb", "dv/model", "dv/env", "dv/tests")


def build_stamp(cfg):
    """Hash of what a coverage build of cfg reads: the sources under BUILD_INPUTS, the
    coverage_off lines of the waiver file (its comments, bin exclusions among them, are not
    read by Verilator), the flags and the configuration."""
    h = hashlib.sha1(" ".join(runtests.VFLAGS + runtests.COV_FLAGS + [cfg]).encode())
    for top in BUILD_INPUTS:
        for f in sorted(glob.glob(os.path.join(ROOT, top, "**", "*"), recursive=True)):
            if f.endswith((".sv", ".svh", ".f", ".v")) and os.path.isfile(f):
                h.update(os.path.relpath(f, ROOT).encode() + b"\0" + open(f, "rb").read())
    for line in open(os.path.join(ROOT, WAIVERS)):
        if line.strip() and not line.strip().startswith("//"):
            h.update(line.strip().encode())
    return h.hexdigest()


def stamp_ok(work, cfg):
    path = os.path.join(work, "build_" + cfg, "stamp")
    return os.path.exists(path) and open(path).read().strip() == build_stamp(cfg)


def config_build(cfg, work, bjobs, share):
    """The coverage build of cfg (used again when its stamp matches); its folder or None."""
    mdir = os.path.join(work, "build_" + cfg)
    if stamp_ok(work, cfg) and os.path.exists(os.path.join(mdir, "sim")):
        print(f"BUILD reused {TOP} {cfg} (stamp matches the tree)", flush=True)
        return mdir
    stamp = os.path.join(mdir, "stamp")
    if os.path.exists(stamp):
        os.remove(stamp)
    # the data of an earlier build must not be merged with this one's
    for old in glob.glob(os.path.join(work, cfg, "*.dat")):
        os.remove(old)
    start, want = time.time(), build_stamp(cfg)
    m = runtests.build((TOP, FLIST, cfg), bjobs, cov=True, mdir=mdir, share=share)
    print(f"BUILD {'ok    ' if m else 'FAILED'} {TOP} {cfg} {time.time() - start:6.0f}s"
          f"  ({os.path.relpath(mdir, ROOT)}/build.log)", flush=True)
    if m and want == build_stamp(cfg):
        open(stamp, "w").write(want + "\n")
    elif m:
        print(f"coverage: the sources changed during the {cfg} build; no stamp written")
    return m


def config_flow(cfg, tests, work, jobs, timeout, bjobs, share):
    """Builds one configuration with coverage (or uses its build again) and runs its tests;
    returns the results."""
    m = config_build(cfg, work, bjobs, share)
    logs = os.path.join(work, "logs")
    os.makedirs(logs, exist_ok=True)
    with cf.ThreadPoolExecutor(max_workers=jobs) as ex:
        return list(ex.map(lambda t: runtests.run(t, m, timeout, work, logs), tests))


def read_lines(path, waivers):
    """lcov file -> {rtl file: {line: count}}, files under rtl/ only, waived lines left out."""
    files, cur, name = {}, None, None
    for line in open(path):
        key, _, val = line.strip().partition(":")
        if key == "SF":
            name = os.path.relpath(os.path.join(ROOT, val), ROOT)
            cur = files.setdefault(name, {}) if name.startswith("rtl/") else None
        elif cur is not None and key == "DA":
            ln, cnt = val.split(",")[:2]
            if not waived(waivers, name, int(ln)):
                cur[int(ln)] = max(cur.get(int(ln), 0), int(cnt))
    return files


def read_points(path, waivers):
    """Verilator coverage file -> ({rtl file: {branch arm: count}}, {(type, name): count},
    unreadable lines). A branch arm (file, line, column, arm) counts once over all instances
    and parameterizations; covergroup bins (of dv/env) and cover properties by name."""
    arms, pts, bad = defaultdict(lambda: defaultdict(int)), defaultdict(int), 0
    for line in open(path, encoding="latin-1"):
        if not line.startswith("C '"):
            continue
        try:
            body, cnt = line[3:].rstrip().rsplit("' ", 1)
            kv = dict(f.split("\x02", 1) for f in body.split("\x01") if "\x02" in f)
            cnt = int(cnt)
        except ValueError:
            bad += 1
            continue
        name = os.path.relpath(os.path.join(ROOT, kv.get("f", "")), ROOT)
        typ = kv.get("t")
        if typ == "branch" and name.startswith("rtl/"):
            if not waived(waivers, name, int(kv.get("l", "0"))):
                arms[name][(kv.get("l"), kv.get("n"), kv.get("o"))] += cnt
        elif typ == "covergroup" and name.startswith(PLAN_DIR):
            pts[("covergroup", kv.get("h", "?").replace("__vlAnonCG_", ""))] += cnt
        elif typ == "user" and name.startswith("rtl/"):
            pts[("user", kv.get("h", "?"))] += cnt
        elif typ is None:
            bad += 1
    return arms, pts, bad


def pct(hit, tot):
    return 100.0 * hit / tot if tot else 100.0


def report(files, arms, pts, work):
    units = defaultdict(lambda: [0, 0, 0, 0])
    rows = []
    with open(os.path.join(work, "uncovered.txt"), "w") as unc:
        unc.write("RTL lines and branch arms not hit (file: lines; arms as line:column:kind)\n")
        for name in sorted(set(files) | set(arms)):
            das, brs = files.get(name, {}), arms.get(name, {})
            st = [sum(c > 0 for c in das.values()), len(das),
                  sum(c > 0 for c in brs.values()), len(brs)]
            rows.append((pct(st[0], st[1]), name, st))
            u = units[name.split("/")[1]]
            for i in range(4):
                u[i] += st[i]
            miss_l = sorted(ln for ln, c in das.items() if c == 0)
            miss_b = sorted((int(k[0]), k) for k, c in brs.items() if c == 0)
            if miss_l or miss_b:
                unc.write(f"{name}: lines {' '.join(map(str, miss_l)) or '-'}; arms "
                          f"{' '.join(f'{k[0]}:{k[1]}:{k[2]}' for _, k in miss_b) or '-'}\n")
    print(f"\n{'unit':<8} {'lines':>16} {'branches':>16}")
    tot = [0, 0, 0, 0]
    for unit, u in sorted(units.items()):
        print(f"{unit:<8} {u[0]:>5}/{u[1]:<5} {pct(u[0], u[1]):5.1f}% "
              f"{u[2]:>5}/{u[3]:<5} {pct(u[2], u[3]):5.1f}%")
        tot = [a + b for a, b in zip(tot, u)]
    print(f"{'total':<8} {tot[0]:>5}/{tot[1]:<5} {pct(tot[0], tot[1]):5.1f}% "
          f"{tot[2]:>5}/{tot[3]:<5} {pct(tot[2], tot[3]):5.1f}%")
    print("\nleast covered files (lines, branches):")
    for p, name, st in sorted(rows)[:15]:
        print(f"  {name:<34} {p:5.1f}%  {pct(st[2], st[3]):5.1f}%  "
              f"({st[1] - st[0]} lines, {st[3] - st[2]} branches not hit)")
    print("\ncover points (hit count per bin, both configurations):")
    groups = defaultdict(list)
    for (typ, name), cnt in sorted(pts.items()):
        if typ == "covergroup":
            grp, _, binname = name.rpartition(".")
            groups[grp].append((binname, cnt))
    missed = []
    for grp, bins in groups.items():
        hit = sum(c > 0 for _, c in bins)
        print(f"  {grp:<22} {hit:>3}/{len(bins):<3} " + " ".join(f"{b}={c}" for b, c in bins))
        missed += [f"{grp}.{b}" for b, c in bins if c == 0]
    props = [(n, c) for (t, n), c in sorted(pts.items()) if t == "user"]
    print(f"\ncover properties of the RTL: {sum(c > 0 for _, c in props)}/{len(props)} hit")
    for name, cnt in props:
        print(f"  {cnt:>9}  {name}")
    return pct(tot[0], tot[1]), pct(tot[2], tot[3]), groups, missed


def from_manifest(cov_dir, plan, cfgs):
    """Results of a make test COVERAGE=1 run, checked against the tree and the test lists."""
    path = os.path.join(cov_dir, "manifest.json")
    if not os.path.exists(path):
        sys.exit(f"coverage: FAIL no {os.path.relpath(path, ROOT)} (run make test COVERAGE=1)")
    man = json.load(open(path))
    if man.get("tree") != runtests.tree_hash():
        sys.exit("coverage: FAIL the coverage data of make test is from another tree")
    out = []
    for c in cfgs:
        for t in plan[c]:
            r = man["tests"].get(t["name"])
            if r is None:
                sys.exit(f"coverage: FAIL test {t['name']} is not in the make test run")
            out.append((t, r["ok"], r["why"], 0.0))
    return out


def logged(t, work):
    """(passed, reason) of a test from its log and coverage file in the work folder."""
    if not os.path.exists(runtests.cov_file(t, work)):
        return False, "no coverage file"
    for log in (os.path.join(work, "logs", t["name"] + ".log"),
                os.path.join(work, t["cfg"], t["name"] + ".log")):
        if os.path.exists(log):
            res = [l.strip() for l in open(log, errors="replace") if l.startswith("RESULT:")]
            return (bool(res) and res[-1] == "RESULT: PASS"), (res[-1] if res else "no RESULT")
    return False, "no log"


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--work", default=os.environ.get("RI_COV_DIR", "build/cov"))
    ap.add_argument("--reuse", default=None, metavar="DIR",
                    help="report from the data of make test COVERAGE=1 (runtests --cov-dir)")
    ap.add_argument("--report-only", action="store_true",
                    help="report from the coverage files and logs in the work folder "
                         "(no build, no run)")
    ap.add_argument("--build-only", action="store_true",
                    help="build the configurations (or keep builds whose stamp matches) only")
    ap.add_argument("--filter", default=None, metavar="REGEX",
                    help="run only these tests; the others' results from the work folder")
    ap.add_argument("--configs", default="sensor,vision")
    ap.add_argument("--jobs", type=int, default=4)
    ap.add_argument("--build-jobs", type=int, default=None,
                    help="verilator -j of each build (default: jobs per configuration)")
    ap.add_argument("--timeout", type=int, default=900)
    a = ap.parse_args()
    work = os.path.join(ROOT, a.reuse or a.work)
    os.makedirs(work, exist_ok=True)
    cfgs = a.configs.split(",")
    start = time.time()
    waivers, bin_waivers = read_waivers()
    known = runtests.known_failures()
    plan = {c: [t for t in runtests.load_tests("ci") if t["top"] == TOP and t["flist"] == FLIST
                and t["cfg"] == c] for c in cfgs}
    if not all(plan.values()):
        sys.exit("coverage: FAIL a configuration has no ri_tb_top test")
    if a.build_only:
        ok = all([config_build(c, work, a.build_jobs or a.jobs, 1) for c in cfgs])
        print(f"coverage: build only: {'PASS' if ok else 'FAIL'}")
        return 0 if ok else 1
    if (a.report_only or a.filter) and not all(stamp_ok(work, c) for c in cfgs):
        sys.exit("coverage: FAIL a configuration's build in the work folder is not of this "
                 "tree (its stamp differs or is missing): its data cannot be reported")
    if a.reuse:
        results = from_manifest(work, plan, cfgs)
    elif a.report_only:
        print("coverage: report only, from the coverage files present (no build, no run)")
        results = [(t, *logged(t, work), 0.0) for c in cfgs for t in plan[c]]
    elif a.filter:
        sel = {c: [t for t in plan[c] if re.search(a.filter, t["name"])] for c in cfgs}
        print(f"coverage: running {sum(map(len, sel.values()))} tests; the others from the "
              f"work folder")
        ran = {}
        for c in cfgs:
            if sel[c]:
                for r in config_flow(c, sel[c], work, a.jobs, a.timeout, a.build_jobs or
                                     a.jobs, 1):
                    ran[r[0]["name"]] = r
        results = [ran.get(t["name"]) or (t, *logged(t, work), 0.0) for c in cfgs
                   for t in plan[c]]
    else:
        jobs = max(1, a.jobs // len(cfgs))
        # Sensor-hub is listed first so that its build and tests start first
        with cf.ThreadPoolExecutor(max_workers=len(cfgs)) as ex:
            flows = list(ex.map(lambda c: config_flow(c, plan[c], work, jobs, a.timeout,
                                                  a.build_jobs or jobs, len(cfgs)), cfgs))
        results = [r for f in flows for r in f]
    bad, dats = [], []
    for t, ok, why, dt in results:
        state = "PASS  " if ok else ("KNOWN " if t["name"] in known else "FAIL  ")
        if state == "FAIL  ":
            bad.append(f"test {t['name']} failed: {why}")
        if ok:
            dats.append(runtests.cov_file(t, work))
        print(f"{state} {t['cfg']:<7} {t['name']:<26} {dt:6.1f}s CPU  {'' if ok else why}")
    missing = [d for d in dats if not os.path.exists(d)]
    if missing:
        sys.exit(f"coverage: FAIL coverage file missing: {missing[0]}")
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
    annotate = os.path.join(work, "annotate")
    ok = ok and sh(["verilator_coverage", "--annotate", annotate, *only.values()], log, "a")
    if not ok:
        sys.exit(f"coverage: FAIL cannot merge the coverage data ({log})")
    files = read_lines(info, waivers)
    arms, pts, unread = read_points(merged, waivers)
    lines, branches, groups, missed = report(files, arms, pts, work)
    runs = ", ".join(f"{c} {len(plan[c])} tests" for c in cfgs)
    print(f"\nrun: {runs}; {len(dats)} coverage files merged"
          f"{' (from make test)' if a.reuse else ''}; {time.time() - start:.0f}s; "
          f"uncovered lines in {os.path.relpath(work, ROOT)}/uncovered.txt and annotate/")
    if unread:
        bad.append(f"{unread} unreadable lines in {merged}")
    if not files or not arms:
        bad.append("no RTL line or branch data in " + merged)
    if not groups:
        bad.append("no covergroup data in " + merged)
    used = set()
    for name in missed:
        w = next((g for g in bin_waivers if fnmatch.fnmatch(name, g)), None)
        if w:
            used.add(w)
            print(f"coverage: excluded bin {name} ({bin_waivers[w]})")
        else:
            bad.append(f"cover point bin not hit: {name}")
    hit_waived = [g for g in bin_waivers if g not in used and any(
        fnmatch.fnmatch(f"{grp}.{b}", g) for grp, bs in groups.items() for b, c in bs if c)]
    for g in hit_waived:
        bad.append(f"excluded bin {g} was hit: its exclusion is wrong")
    missed = [m for m in missed if not any(fnmatch.fnmatch(m, g) for g in bin_waivers)]
    print(f"COVERAGE rtl branches={branches:.1f}% target={TARGET:.0f}%")
    print(f"COVERAGE rtl lines={lines:.1f}% target={TARGET:.0f}%")
    print(f"COVERAGE covergroup bins not hit={len(missed)}")
    if lines < TARGET:
        bad.append(f"lines {lines:.1f}% below {TARGET:.0f}%")
    if branches < TARGET:
        bad.append(f"branches {branches:.1f}% below {TARGET:.0f}%")
    for b in bad:
        print(f"coverage: FAIL {b}")
    print(f"coverage: {'FAIL' if bad else 'PASS'}")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
