#!/usr/bin/env python3
"""Builds and runs the self-checking tests listed in every dv/**/tests.list.

Line format: name top filelist config plusargs...  (config: vision | sensor).
top 'python' runs `python3 filelist plusargs...` after all simulations.
A test passes only when its output ends with 'RESULT: PASS'. Tests named in the
README's known-issues list (`test:NAME`) are reported but do not fail the run.
--cov-dir DIR (make test COVERAGE=1): the ri_tb_top builds get Verilator line and user
coverage (assertions stay on) with the exclusions of lint/coverage_waivers.vlt, every
ri_tb_top test writes DIR/<config>/<test>.dat, and DIR/manifest.json records the tests,
their results and a hash of the tree, so that dv/bin/coverage.py --reuse DIR reports from
this run instead of building and running again.
--suite ci (make test, the default) leaves out the tests named in dv/regress.list; --suite
regress (make regress) runs those and the extra test lines of that file; --suite all both.
Compile jobs (verilator -j) are bounded by the cores and by the memory free at build time
(MemAvailable of /proc/meminfo, GB_PER_JOB per job of a top-level build, 1 GB otherwise).
"""
import argparse, concurrent.futures as cf, glob, hashlib, json, os, re, subprocess, sys, \
    threading, time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BUILD = os.path.join(ROOT, "build", "sim")
VFLAGS = ["--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
          "--x-assign", "unique", "--x-initial", "unique", "-O2"]
COV_TOP = "ri_tb_top"
COV_FLAGS = ["--coverage-line", "--coverage-user"]
COV_WAIVERS = "lint/coverage_waivers.vlt"
REGRESS = "dv/regress.list"
GB_PER_JOB = {"vision": 3.5, "sensor": 1.5}  # top-level build, measured with coverage
OUT_GROUPS = 16


def tree_hash():
    """Hash of the files a coverage run depends on (rtl, dv, lint, the Makefile)."""
    h = hashlib.sha1()
    for top in ("rtl", "dv", "lint", "Makefile"):
        path = os.path.join(ROOT, top)
        files = [path] if os.path.isfile(path) else sorted(
            os.path.join(d, f) for d, _, fs in os.walk(path) for f in fs
            if "__pycache__" not in d)
        for f in files:
            h.update(os.path.relpath(f, ROOT).encode() + b"\0" + open(f, "rb").read())
    return h.hexdigest()


def parse(path, names=None):
    """Test lines of a list file; with names, one-word lines (a test name) go there."""
    tests = []
    for n, line in enumerate(open(path), 1):
        line = line.split("#", 1)[0].strip()
        f = line.split()
        if names is not None and len(f) == 1:
            names.append(f[0])
        elif len(f) < 4 or f[3] not in ("vision", "sensor", "-"):
            if f:
                sys.exit(f"{path}:{n}: cannot parse '{line}'")
        else:
            tests.append(dict(name=f[0], top=f[1], flist=f[2], cfg=f[3], args=f[4:]))
    return tests


def load_tests(suite="all"):
    """Tests of every dv/**/tests.list and of dv/regress.list, selected by suite: ci (the
    tests.list tests not named in dv/regress.list), regress (the named ones and the
    file's own test lines) or all."""
    tests = [t for p in sorted(glob.glob(os.path.join(ROOT, "dv", "**", "tests.list"),
                                         recursive=True)) for t in parse(p)]
    names = []
    extra = parse(os.path.join(ROOT, REGRESS), names)
    known = {t["name"] for t in tests}
    if set(names) - known or known & {t["name"] for t in extra}:
        sys.exit(f"{REGRESS}: names no test, or repeats one: "
                 f"{sorted(set(names) - known or known & {t['name'] for t in extra})}")
    if suite == "ci":
        return [t for t in tests if t["name"] not in names]
    if suite == "regress":
        return [t for t in tests if t["name"] in names] + extra
    return tests + extra


def jflags(top, jobs):
    """-j, and for the top level and the accumulator bench 16 C++ files (a few huge ones
    would each need gigabytes)."""
    big = top in (COV_TOP, "ri_tb_acc")
    return ["-j", str(jobs)] + (["--output-groups", str(OUT_GROUPS)] if big else [])


def compile_jobs(jobs, top, cfg, share=1):
    """verilator -j: at most jobs, and what 1/share of the free memory holds (at least 1)."""
    for line in open("/proc/meminfo"):
        if line.startswith("MemAvailable:"):
            free = int(line.split()[1]) / 2**20 / share
            per = GB_PER_JOB.get(cfg, 1.5) if top == COV_TOP else 1.0
            return max(1, min(jobs, int(free // per)))
    sys.exit("runtests: no MemAvailable in /proc/meminfo")


def known_failures():
    text = open(os.path.join(ROOT, "README.md")).read()
    sect = text.split("## Known issues", 1)[1] if "## Known issues" in text else ""
    return set(re.findall(r"test:([A-Za-z0-9_]+)", sect.split("\n## ", 1)[0]))


def call(cmd, log, timeout=None):
    """Runs cmd with its output into file log; returns (exit code or None on a time-out,
    CPU seconds of cmd and its children)."""
    with open(log, "w") as f:
        p = subprocess.Popen(cmd, cwd=ROOT, stdout=f, stderr=subprocess.STDOUT,
                             start_new_session=True)
        expired = threading.Event()
        timer = threading.Timer(timeout or 1e9, lambda: (expired.set(), subprocess.call(
            ["kill", "-9", f"-{p.pid}"], stderr=subprocess.DEVNULL)))
        timer.start()
        _, status, ru = os.wait4(p.pid, 0)
        timer.cancel()
        expired = expired.is_set()
    return (None if expired else os.waitstatus_to_exitcode(status)), ru.ru_utime + ru.ru_stime


def build(key, jobs, cov=False, mdir=None, share=1):
    """Builds one (top, file list, configuration); cov: with coverage (ri_tb_top only)."""
    top, flist, cfg = key
    cov = cov and top == COV_TOP
    tag = hashlib.sha1(f"{top}{flist}{cfg}{'cov' if cov else ''}".encode()).hexdigest()[:8]
    mdir = mdir or os.path.join(BUILD, f"{top}_{cfg}{'_cov' if cov else ''}_{tag}")
    jobs = compile_jobs(jobs, top, cfg, share)
    start = time.time()
    cmd = ["verilator", *VFLAGS, *(COV_FLAGS + [COV_WAIVERS] if cov else []),
           *jflags(top, jobs), "-f", flist, "--top-module", top, "-Mdir", mdir, "-o", "sim"]
    if cfg == "sensor":
        cmd.append("+define+RI_CONFIG_SENSOR")
    os.makedirs(mdir, exist_ok=True)
    rc, cpu = call(cmd, os.path.join(mdir, "build.log"))
    print(f"BUILD {'ok    ' if rc == 0 else 'FAILED'} {top} {cfg} -j {jobs} "
          f"{time.time() - start:6.0f}s wall {cpu:6.0f}s CPU", flush=True)
    return mdir if rc == 0 else None


def cov_file(t, cov_dir):
    """Coverage file of a test in a coverage run, or None."""
    if not cov_dir or t["top"] != COV_TOP:
        return None
    return os.path.join(cov_dir, t["cfg"], t["name"] + ".dat")


def run(t, mdir, timeout, cov_dir=None, log_dir=BUILD):
    log = os.path.join(log_dir, f"{t['name']}.log")
    dat = cov_file(t, cov_dir)
    if dat:
        os.makedirs(os.path.dirname(dat), exist_ok=True)
        if os.path.exists(dat):
            os.remove(dat)
    if t["top"] == "python":
        cmd = [sys.executable, t["flist"], *t["args"]]
    elif mdir is None:
        return t, False, "build failed", 0.0
    else:
        seed = next((a.split("=", 1)[1] for a in t["args"] if a.startswith("+SEED=")), "1")
        cmd = [os.path.join(mdir, "sim"), *t["args"], "+verilator+rand+reset+2",
               f"+verilator+seed+{seed}"]
        if dat:
            cmd.append(f"+verilator+coverage+file+{dat}")
    rc, cpu = call(cmd, log, timeout)
    text = open(log, errors="replace").read()
    if rc is None:
        text += "\nRESULT: FAIL wall-clock time-out"
        open(log, "a").write("\nRESULT: FAIL wall-clock time-out\n")
    res = [l for l in text.splitlines() if l.startswith("RESULT:")]
    ok = bool(res) and res[-1].strip() == "RESULT: PASS"
    why = res[-1] if res else "no RESULT line"
    if ok and dat and not os.path.exists(dat):
        ok, why = False, "no coverage file written"
    return t, ok, why, cpu


def write_manifest(cov_dir, results, known, tree):
    """Records a coverage run: the tree it ran on and every ri_tb_top test's result."""
    tests = {t["name"]: dict(cfg=t["cfg"], ok=ok, known=t["name"] in known, why=why,
                             dat=os.path.relpath(cov_file(t, cov_dir), cov_dir))
             for t, ok, why, _ in results if cov_file(t, cov_dir)}
    with open(os.path.join(cov_dir, "manifest.json"), "w") as f:
        json.dump(dict(tree=tree, flags=VFLAGS + COV_FLAGS, tests=tests), f, indent=1)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--filter", default=".")
    ap.add_argument("--suite", default="ci", choices=("ci", "regress", "all"))
    ap.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    ap.add_argument("--timeout", type=int, default=900)
    ap.add_argument("--cov-dir", default=None,
                    help="build ri_tb_top with coverage and write the data here")
    a = ap.parse_args()
    cov_dir = os.path.join(ROOT, a.cov_dir) if a.cov_dir else None
    tree = tree_hash() if cov_dir else None
    if cov_dir:
        os.makedirs(cov_dir, exist_ok=True)
        if os.path.exists(os.path.join(cov_dir, "manifest.json")):
            os.remove(os.path.join(cov_dir, "manifest.json"))
    tests = [t for t in load_tests(a.suite) if re.search(a.filter, t["name"])]
    if not tests:
        sys.exit("no test selected")
    known = known_failures()
    os.makedirs(BUILD, exist_ok=True)
    # the top-level Vision-inference build is by far the longest: start it first; the tests
    # of a build start when it is done, beside the builds still running
    key = lambda t: (t["top"], t["flist"], t["cfg"])  # noqa: E731
    sims = [t for t in tests if t["top"] != "python"]
    keys = sorted({key(t) for t in sims}, key=lambda k: (k[0] != COV_TOP, k[2] != "vision", k))
    bjobs = max(1, min(4, a.jobs // 2))
    with cf.ThreadPoolExecutor(2) as bex, cf.ThreadPoolExecutor(a.jobs) as rex:
        bfuts = {bex.submit(build, k, bjobs, bool(cov_dir), None, 2): k for k in keys}
        rfuts = [rex.submit(run, t, f.result(), a.timeout, cov_dir)
                 for f in cf.as_completed(bfuts) for t in sims if key(t) == bfuts[f]]
        results = sorted((f.result() for f in rfuts), key=lambda r: sims.index(r[0]))
    results += [run(t, None, a.timeout) for t in tests if t["top"] == "python"]
    npass = nfail = nknown = 0
    for t, ok, why, dt in results:
        if ok:
            npass += 1
            state = "PASS  " if t["name"] not in known else "XPASS "
        elif t["name"] in known:
            nknown += 1
            state = "KNOWN "
        else:
            nfail += 1
            state = "FAIL  "
        print(f"{state} {t['name']:<34} {dt:6.1f}s CPU  {'' if ok else why}", flush=True)
    if nknown:
        print(f"{nknown} known failures, listed in README.md under Known issues")
    if cov_dir:
        write_manifest(cov_dir, results, known, tree)
        print(f"coverage data of the ri_tb_top tests in {os.path.relpath(cov_dir, ROOT)}")
    print(f"{npass} passed, {nfail} failed")
    return 1 if nfail else 0


if __name__ == "__main__":
    sys.exit(main())
