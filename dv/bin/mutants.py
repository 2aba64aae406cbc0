#!/usr/bin/env python3
"""Mutation run: plants each one-line RTL fault of dv/mutants/mutants.txt in a copy of the
repository and runs the test that must catch it.

First every named test runs on an unmutated copy (a test that fails there makes its rows
errors). Then for each row: copy rtl, dv, lint and the Makefile to build/mutants/<id>,
replace the row's old line (compared trimmed, runs of blanks as one; it must be found
exactly once in its file) by its new text, build the catching test's testbench with the
Verilator flags of runtests.py and run that test.
KILLED: the test fails by its own checks (no final 'RESULT: PASS', with a clean exit of the
simulator or a reported $fatal/$error/assertion). A build failure, a crash or a wall-clock
time-out is an ERROR, never a kill. A survivor is SURVIVED unless its row is marked
EQUIVALENT (with an eqy proof, re-run here) or WAIVED. Exit status 1 on any error or
unwaived survivor.
--candidates prints the candidate lines the rows were drawn from (see the table header).
"""
import argparse, concurrent.futures as cf, fcntl, glob, os, re, shutil, subprocess, sys, time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "bin"))
import runtests  # noqa: E402  (VFLAGS, load_tests, known_failures)

TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.txt")
WORK = os.path.join(ROOT, "build", "mutants")
COPY = ["rtl", "dv", "lint", "Makefile"]
COLS = ["id", "file", "class", "config", "test", "status", "old", "new", "note"]

# ---------------------------------------------------------------- candidate lines
DECL = re.compile(r"^(logic|wire|reg|bit|byte|int|integer|shortint|longint|genvar|input|output|"
                  r"inout|localparam|parameter|typedef|import|export|module|endmodule|package|"
                  r"endpackage|function|endfunction|task|endtask|struct|enum|union|"
                  r"[A-Za-z_]\w*_t)\b")
ASSERTION = re.compile(r"\b(assert|assume|cover|property|endproperty|sequence|restrict)\b|"
                       r"\$(error|fatal|warning|info|display)\b|\|->|\|=>|##")
COND = re.compile(r"^(end\s+)?(else\s+)?if\s*\(")
RESET_COND = re.compile(r"^if\s*\(!i_\w*rst_n\)\s*begin$")
GEN_COND = re.compile(r"\bbegin\s*:\s*g_\w*\s*$")
ASSIGN = re.compile(r"^(assign\s+)?(?P<lhs>[^=<>!]*?)\s*(<=|(?<![=!<>])=(?!=))\s*(?P<rhs>.+)$")
CONT = re.compile(r"^(\|\||&&|\||&|\^|\+|-|\*|\?|:|==|!=|<<|>>|~\^)\s")
RHS_FAULTABLE = re.compile(r"[-+*&|^~!<>?%]|==|\d|'|\b[A-Z][A-Z0-9_]*\b")


def code_of(line):
    return line.split("//", 1)[0].strip()


def is_candidate(code):
    if not code or DECL.match(code) or ASSERTION.search(code) or code.startswith("."):
        return False
    if code.startswith("for (genvar") or GEN_COND.search(code):
        return False
    if RESET_COND.match(code):
        return False
    if COND.match(code):
        return True
    if code.startswith("return ") and RHS_FAULTABLE.search(code[7:]):
        return True
    if CONT.match(code):
        return True
    m = ASSIGN.match(code)
    return bool(m and m.group("lhs") and RHS_FAULTABLE.search(m.group("rhs")))


def candidates(root):
    """Logic lines of rtl/<unit>/*.sv and rtl/common/*.sv, in sorted file order."""
    files = sorted(f for f in glob.glob(os.path.join(root, "rtl", "*", "*.sv"))
                   if os.path.basename(os.path.dirname(f)) not in ("pkg", "top"))
    out = []
    for path in files:
        trimmed = [l.strip() for l in open(path).read().splitlines()]
        in_header = in_typedef = block = False
        ifdef = proc = 0  # open `ifdef sections; begin/end depth of an always or function
        for l in trimmed:
            c = code_of(l)
            if l.startswith("/*"):
                block = True
            if block:
                block = "*/" not in l
                continue
            if re.match(r"^`(ifndef|ifdef)\b", c):
                ifdef += 1
            elif c.startswith("`endif"):
                ifdef = max(0, ifdef - 1)
            if ifdef or c.startswith("`"):
                continue  # assertion and formal sections
            if re.match(r"^module\b", c):
                in_header = True
            if in_header:
                in_header = c != ");"
                continue
            if c.startswith("typedef"):
                in_typedef = "{" in c
            if in_typedef or c.startswith("typedef"):
                in_typedef = in_typedef and "}" not in c
                continue
            opened = re.match(r"^(always\w*|initial|final|function|task)\b", c)
            in_proc = proc > 0 or opened
            if opened and c.startswith(("function", "task")):
                proc += 1
            proc += len(re.findall(r"\bbegin\b", c)) - len(re.findall(r"\bend\b", c))
            proc -= len(re.findall(r"\b(endfunction|endtask)\b", c))
            proc = max(0, proc)
            if COND.match(c) and not in_proc:
                continue  # generate condition (elaboration)
            if re.match(r"^(assign\s+)?unused\w*\s*=", c):
                continue  # lint sink of unused bits
            if is_candidate(c) and trimmed.count(l) == 1:
                out.append(f"{os.path.relpath(path, root)}\t{l}")
    return out


# ---------------------------------------------------------------- table
def load_table(table=TABLE):
    rows = []
    for n, line in enumerate(open(table), 1):
        if not line.strip() or line.startswith("#"):
            continue
        f = line.rstrip("\n").split("\t")
        if f[0] == "id":
            continue
        if len(f) != len(COLS):
            sys.exit(f"{table}:{n}: {len(f)} tab-separated fields, expected {len(COLS)}")
        r = dict(zip(COLS, f))
        if r["status"] not in ("test", "equivalent", "waived") or r["class"] not in (
                "control", "data") or r["config"] not in ("vision", "sensor"):
            sys.exit(f"{table}:{n}: bad status, class or config")
        if r["status"] != "test" and not r["note"].strip():
            sys.exit(f"{table}:{n}: an equivalent or waived row needs its reason or proof")
        rows.append(r)
    ids = [r["id"] for r in rows]
    if len(set(ids)) != len(ids):
        sys.exit(f"{table}: duplicate ids")
    return rows


# ---------------------------------------------------------------- one mutant
def norm(text):
    """A line compared by its text: trimmed, runs of blanks as one (reformatting keeps it)."""
    return " ".join(text.split())


def apply(row, copy):
    path = os.path.join(copy, row["file"])
    lines = open(path).read().split("\n")
    hits = [i for i, l in enumerate(lines) if norm(l) == norm(row["old"])]
    if len(hits) != 1:
        return f"old text found {len(hits)} times in {row['file']}"
    i = hits[0]
    if norm(row["new"]) == norm(row["old"]):
        return "new text equals old text"
    lines[i] = lines[i][:len(lines[i]) - len(lines[i].lstrip())] + row["new"].strip()
    open(path, "w").write("\n".join(lines))
    return None


def prove(row, copy, timeout):
    """Equivalent rows name an eqy script (dv/mutants/<id>.eqy); it must pass here. It runs in
    the copy, where rtl/ is the mutant (gate) and gold_rtl/ the unmutated RTL (gold)."""
    m = re.search(r"eqy:(\S+\.eqy)", row["note"])
    if not m:
        return False, "no eqy script named in the note"
    script = os.path.join(copy, m.group(1))
    wd = os.path.join(copy, "build", "eqy")
    try:
        p = subprocess.run(["eqy", "-f", "-d", wd, script], cwd=copy, capture_output=True,
                           text=True, timeout=timeout, env=dict(os.environ, TMPDIR="/tmp"))
    except subprocess.TimeoutExpired:
        return False, "eqy wall-clock time-out"
    open(os.path.join(WORK, row["id"] + ".eqy.log"), "w").write(p.stdout + p.stderr)
    ok = p.returncode == 0 and "DONE (PASS" in p.stdout + p.stderr
    return ok, "eqy PASS" if ok else f"eqy failed (rc {p.returncode})"


def make_copy(name):
    copy = os.path.join(WORK, name)
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for item in COPY:
        src = os.path.join(ROOT, item)
        (shutil.copytree if os.path.isdir(src) else shutil.copy2)(src, os.path.join(copy, item))
    return copy


def build(copy, test, bjobs, btimeout, log_name):
    """Builds the test's testbench in the copy as runtests.py does; returns (mdir, error)."""
    mdir = os.path.join(copy, "build", "sim")
    os.makedirs(mdir, exist_ok=True)
    cmd = ["verilator", *runtests.VFLAGS, "-j", str(bjobs), "-f", test["flist"],
           "--top-module", test["top"], "-Mdir", mdir, "-o", "sim"]
    if test["cfg"] == "sensor":
        cmd.append("+define+RI_CONFIG_SENSOR")
    blog = os.path.join(WORK, log_name + ".build.log")
    try:
        with open(blog, "w") as log:
            rc = subprocess.call(cmd, cwd=copy, stdout=log, stderr=subprocess.STDOUT,
                                 timeout=btimeout)
    except subprocess.TimeoutExpired:
        return None, "build wall-clock time-out"
    if rc != 0:
        return None, f"build failed (rc {rc}, {os.path.relpath(blog, ROOT)})"
    return mdir, None


def simulate(copy, mdir, test, rtimeout, log_name):
    """Runs the test as runtests.py does; returns (state, why) with state PASS, FAIL (the
    test's own checks failed) or ERROR (crash, time-out)."""
    seed = next((a.split("=", 1)[1] for a in test["args"] if a.startswith("+SEED=")), "1")
    cmd = [os.path.join(mdir, "sim"), *test["args"], "+verilator+rand+reset+2",
           f"+verilator+seed+{seed}"]
    try:
        p = subprocess.run(cmd, cwd=copy, capture_output=True, text=True, timeout=rtimeout)
    except subprocess.TimeoutExpired:
        return "ERROR", "run wall-clock time-out"
    text = p.stdout + p.stderr
    open(os.path.join(WORK, log_name + ".run.log"), "w").write(text)
    res = [l for l in text.splitlines() if l.startswith("RESULT:")]
    passed = bool(res) and res[-1].strip() == "RESULT: PASS"
    reported = re.search(r"^%(Error|Fatal)\b", text, re.M) and not re.search(
        r"^%Error: .*(Segmentation|signal)", text, re.M)
    if not passed:
        if p.returncode == 0 or reported:
            return "FAIL", res[-1].strip() if res else text.strip().splitlines()[-1]
        return "ERROR", f"simulator ended with rc {p.returncode} and no report"
    if p.returncode != 0:
        return "ERROR", f"RESULT: PASS but rc {p.returncode}"
    return "PASS", "RESULT: PASS"


def run_one(row, test, bjobs, btimeout, rtimeout, keep):
    t0 = time.time()
    rid = row["id"]
    copy = make_copy(rid)

    def done(state, why):
        if not keep:
            shutil.rmtree(copy, ignore_errors=True)
        return row, state, why, time.time() - t0

    if row["status"] == "equivalent":
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(copy, "gold_rtl"))
    err = apply(row, copy)
    if err:
        return done("ERROR", err)
    mdir, err = build(copy, test, bjobs, btimeout, rid)
    if err:
        return done("ERROR", err)
    state, why = simulate(copy, mdir, test, rtimeout, rid)
    if state == "FAIL":
        return done("KILLED", why)
    if state == "ERROR":
        return done("ERROR", why)
    if row["status"] == "equivalent":
        ok, why = prove(row, copy, btimeout)
        return done("EQUIVALENT" if ok else "ERROR", why)
    if row["status"] == "waived":
        return done("WAIVED", row["note"])
    return done("SURVIVED", "RESULT: PASS")


def base_one(key, ts, a):
    """Builds one testbench and configuration unmutated and runs the tests ts on it."""
    top, _, cfg = key
    name = f"base_{top}_{cfg}"
    copy = make_copy(name)
    mdir, err = build(copy, ts[0], a.build_jobs, a.build_timeout, name)
    out = [(t["name"], "ERROR", err) if err else
           (t["name"], *simulate(copy, mdir, t, a.timeout, f"{name}_{t['name']}"))
           for t in ts]
    if not a.keep:
        shutil.rmtree(copy, ignore_errors=True)
    return out


def group(ts):
    keys = {}
    for t in ts:
        if t not in keys.setdefault((t["top"], t["flist"], t["cfg"]), []):
            keys[(t["top"], t["flist"], t["cfg"])].append(t)
    return keys


def baseline(names, tests, a):
    """Runs tests on an unmutated copy (one build per testbench and configuration)."""
    if any(n not in tests for n in names):
        sys.exit(f"unknown test in {names}")
    bad = 0
    with cf.ThreadPoolExecutor(max_workers=max(1, a.jobs)) as ex:
        futs = [ex.submit(base_one, k, ts, a) for k, ts in group(tests[n] for n in names).items()]
        for f in futs:
            for n, st, why in f.result():
                bad += st != "PASS"
                print(f"baseline {n:<24} {st:<6} {why}", flush=True)
    return 1 if bad else 0


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--jobs", type=int, default=2, help="mutants built and run at a time")
    ap.add_argument("--build-jobs", type=int, default=2, help="verilator -j of each build")
    ap.add_argument("--only", default=None, help="regex on mutant ids")
    ap.add_argument("--build-timeout", type=int, default=2400)
    ap.add_argument("--timeout", type=int, default=900, help="wall-clock limit of one run")
    ap.add_argument("--keep", action="store_true", help="keep the copies")
    ap.add_argument("--no-baseline", action="store_true",
                    help="do not run the named tests unmutated first")
    ap.add_argument("--table", default=TABLE, help="another table of the same format")
    ap.add_argument("--candidates", action="store_true", help="print the candidate lines")
    ap.add_argument("--baseline", nargs="+", metavar="TEST",
                    help="run these tests on an unmutated copy instead")
    a = ap.parse_args()
    if a.candidates:
        print("\n".join(candidates(ROOT)))
        return 0
    os.makedirs(WORK, exist_ok=True)
    lock = open(os.path.join(WORK, ".lock"), "w")
    try:
        fcntl.flock(lock, fcntl.LOCK_EX | fcntl.LOCK_NB)
    except OSError:
        sys.exit(f"another mutants run uses {os.path.relpath(WORK, ROOT)}")
    if a.baseline:
        return baseline(a.baseline, {t["name"]: t for t in runtests.load_tests()}, a)
    start = time.time()
    rows = [r for r in load_table(a.table) if not a.only or re.search(a.only, r["id"])]
    if not rows:
        sys.exit("no mutant selected")
    tests = {t["name"]: t for t in runtests.load_tests()}
    known = runtests.known_failures()
    jobs, bad = [], []
    for r in rows:
        t = tests.get(r["test"])
        if t is None or t["top"] == "python":
            bad.append((r, "ERROR", f"test {r['test']} is not a simulation in a tests.list", 0))
        elif t["cfg"] != r["config"]:
            bad.append((r, "ERROR", f"test {r['test']} runs {t['cfg']}, row says {r['config']}",
                        0))
        elif t["name"] in known:
            bad.append((r, "ERROR", f"test {r['test']} is a known failure", 0))
        else:
            jobs.append((r, t))
    results = list(bad)
    for r, st, why, _ in bad:
        print(f"{r['id']:<5} {st:<10} {r['test']:<24} {why}", flush=True)
    # Every named test is first run unmutated (in the same pool, ahead of the mutants): a
    # test that fails without a fault can kill nothing, so its rows become errors.
    base = {}
    with cf.ThreadPoolExecutor(max_workers=max(1, a.jobs)) as ex:
        bfuts = [] if a.no_baseline else [ex.submit(base_one, k, ts, a)
                                          for k, ts in group(t for _, t in jobs).items()]
        futs = [ex.submit(run_one, r, t, a.build_jobs, a.build_timeout, a.timeout, a.keep)
                for r, t in jobs]
        for f in bfuts:
            for n, st, why in f.result():
                base[n] = (st, why)
                print(f"base  {st:<10} {n:<24} {why}", flush=True)
        for f in cf.as_completed(futs):
            r, st, why, dt = f.result()
            bst, bwhy = base.get(r["test"], ("PASS", ""))
            if bst != "PASS":
                st, why = "ERROR", f"the test fails unmutated: {bwhy}"
            results.append((r, st, why, dt))
            print(f"{r['id']:<5} {st:<10} {r['test']:<24} {dt:6.0f}s  {why}", flush=True)
    count = {k: 0 for k in ("KILLED", "SURVIVED", "EQUIVALENT", "WAIVED", "ERROR")}
    for _, st, _, _ in results:
        count[st] += 1
    el = time.time() - start
    print(f"mutants: {len(results)}, killed {count['KILLED']}, survived {count['SURVIVED']}, "
          f"equivalent {count['EQUIVALENT']}, waived {count['WAIVED']}, errors "
          f"{count['ERROR']} ({el / 60:.1f} min)")
    return 1 if count["SURVIVED"] or count["ERROR"] else 0


if __name__ == "__main__":
    sys.exit(main())
