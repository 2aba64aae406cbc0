#!/usr/bin/env python3
"""Mutation run: plants each one-line RTL fault of dv/mutants/mutants.txt in a copy of the
repository and runs the test that must catch it.

Default (one build per testbench and configuration): the rows whose tests share a
testbench and configuration are planted together in one copy (build/mutants/<group>),
each as a run-time select: the smallest expression around the changed tokens (bounded by
brackets, an assignment, ';', ',', '?' or ':') becomes
    ((ri_mut_pkg::sel == N) ? (new expression) : (old expression))
with N the row number (M05 -> 5); ri_mut_pkg reads +RI_MUTANT=N (0: no mutant). The copy is
built once; each row's test then runs with +RI_MUTANT=N, and every named test first runs
with no mutant selected on the same build (a test that fails there makes its rows errors).
--textual plants each row's new text literally in a copy of its own and builds it (the
table's fault exactly; slower, for a cross-check of the run-time select).
Every row's old line (compared trimmed, runs of blanks as one) must be found exactly once
in its file: otherwise the run stops before any build and names the rows to redraw.
KILLED: the test fails by its own checks (no final 'RESULT: PASS', with a clean exit of the
simulator or a reported $fatal/$error/assertion). A build failure, a crash or a wall-clock
time-out is an ERROR, never a kill. A survivor is SURVIVED unless its row is marked
EQUIVALENT (its eqy proof is run on a copy with the literal fault and must pass) or
WAIVED. Exit status 1 on any error or unwaived survivor.
--check only checks the table against the tree; --candidates prints the candidate lines
the rows were drawn from; --redraw prints the draw of the table header on the current
tree (see the table header).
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


def find_old(row, root=ROOT):
    """Index of the row's old line in its file, or an error text."""
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        return None, f"file {row['file']} not found"
    lines = open(path).read().split("\n")
    hits = [i for i, l in enumerate(lines) if norm(l) == norm(row["old"])]
    if len(hits) != 1:
        return None, f"old text found {len(hits)} times in {row['file']}"
    if norm(row["new"]) == norm(row["old"]):
        return None, "new text equals old text"
    return hits[0], None


def apply(row, copy):
    """Plants the row's new text literally in the copy."""
    i, err = find_old(row, copy)
    if err:
        return err
    path = os.path.join(copy, row["file"])
    lines = open(path).read().split("\n")
    lines[i] = lines[i][:len(lines[i]) - len(lines[i].lstrip())] + row["new"].strip()
    open(path, "w").write("\n".join(lines))
    return None


# Tokens of one line of RTL: sized and unsized literals, casts' size prefixes, names,
# system names, then operators longest first.
TOKEN = re.compile(r"\s*(\d+\s*'s?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|'[01xXzZ]|\d[\d_]*(\.\d+)?'?|"
                   r"[A-Za-z_$][A-Za-z0-9_$]*'?|<<<=|>>>=|<<<|>>>|===|!==|==\?|!=\?|<<=|"
                   r">>=|==|!=|<=|>=|&&|\|\||<<|>>|~&|~\||~\^|\^~|->|\+\+|--|\+=|-=|::|\S)")
OPEN, CLOSE = {"(": ")", "[": "]", "{": "}"}, {")": "(", "]": "[", "}": "{"}
STOP_KW = {"return", "assign", "begin", "end", "else", "if", "case", "unique", "priority"}


def tokens(code):
    out, pos = [], 0
    while pos < len(code) and code[pos:].strip():
        m = TOKEN.match(code, pos)
        if not m:
            return None
        out.append((m.group(1), m.start(1), m.end(1)))
        pos = m.end()
    return out


def depths(toks):
    """Bracket depth before each token, or None when the brackets do not balance."""
    d, out = 0, []
    for t, _, _ in toks:
        if t in CLOSE:
            d -= 1
        out.append(d)
        if t in OPEN:
            d += 1
        if d < 0:
            return None
    return out if d == 0 else None


def is_bound(t, depth):
    """A token that ends an expression: ';', ',', '?', ':', an assignment ('<=' only outside
    brackets, where it is the nonblocking assignment) or a statement keyword."""
    return t in (";", ",", "?", ":", "=", "+=", "-=", "<<=", ">>=") or \
        (t == "<=" and depth == 0) or t in STOP_KW


def context(toks, a, b):
    """Smallest span [lo, hi) of old tokens around the changed tokens [a, b) that is a whole
    expression: bounded by matching brackets or by is_bound tokens at its own depth; a part
    select or replication bracket is left, as its bounds must be constants. None when the
    span reaches the start or end of the line (a continuation line) or the left side of an
    assignment."""
    dep = depths(toks)
    if dep is None:
        return None
    lo, hi = a, b
    base = min(dep[a:b] + [dep[a] if a < len(toks) else 0])
    while True:
        # grow to the left to a bound at depth base, right likewise
        i = lo - 1
        while i >= 0 and not (dep[i] < base or (dep[i] == base and is_bound(toks[i][0], dep[i]))):
            i -= 1
        j = hi
        while j < len(toks) and not (dep[j] < base or
                                     (dep[j] == base and is_bound(toks[j][0], dep[j]))):
            j += 1
        if i < 0 or j >= len(toks):
            return None
        lt, rt = toks[i][0], toks[j][0]
        inner = toks[i + 1:j]
        if lt == "[" or rt == "]":
            # inside an index: a part select (':' at this depth) needs constant bounds
            sel = any(t in (":", "+:", "-:") and dep[i + 1 + k] == base
                      for k, (t, _, _) in enumerate(inner))
            if not sel and lt == "[" and rt == "]":
                return i + 1, j
            lo, hi, base = i, j + 1, base - 1
            while lo > 0 and dep[lo - 1] == base and re.match(r"[A-Za-z_$]", toks[lo - 1][0]):
                lo -= 1
            continue
        if lt == "{" and rt == "{":
            return None  # replication count
        if rt in ("=", "<=", "+=", "-=") and lt not in ("(",):
            return None  # left side of an assignment
        if lt in OPEN and rt != OPEN[lt] and rt not in (";", ",", "?", ":"):
            return None
        return i + 1, j


def wrap_line(row, num, line):
    """The old line with the row's change as a run-time select of mutant num, or None."""
    indent = line[:len(line) - len(line.lstrip())]
    old, new = norm(row["old"]), norm(row["new"])
    ot, nt = tokens(old), tokens(new)
    if not ot or not nt:
        return None
    p = 0
    while p < min(len(ot), len(nt)) and ot[p][0] == nt[p][0]:
        p += 1
    q = 0
    while q < min(len(ot), len(nt)) - p and ot[-1 - q][0] == nt[-1 - q][0]:
        q += 1
    span = context(ot, p, len(ot) - q)
    if span is None:
        return None
    lo, hi = span
    nlo, nhi = lo, hi + len(nt) - len(ot)  # same tokens outside the change
    if nhi < nlo or depths(nt) is None:
        return None
    o_txt = old[ot[lo][1]:ot[hi - 1][2]]
    n_txt = new[nt[nlo][1]:nt[nhi - 1][2]] if nhi > nlo else ""
    if not n_txt or depths([t for t in tokens(n_txt)]) is None:
        return None
    sel = f"((ri_mut_pkg::sel == {num}) ? ({n_txt}) : ({o_txt}))"
    return indent + old[:ot[lo][1]] + sel + old[ot[hi - 1][2]:]


def plant_select(row, copy):
    """Plants the row in the copy as a run-time select; returns an error text or None."""
    i, err = find_old(row, copy)
    if err:
        return err
    path = os.path.join(copy, row["file"])
    lines = open(path).read().split("\n")
    new = wrap_line(row, row_num(row), lines[i])
    if new is None:
        return "no expression around the change (use --textual for this row)"
    lines[i] = new
    open(path, "w").write("\n".join(lines))
    return None


def row_num(row):
    return int(row["id"][1:])


MUT_PKG = """// Mutant select of a make mutants copy (dv/bin/mutants.py); never in the RTL.
package ri_mut_pkg;
  function automatic int unsigned get_sel();
    int unsigned v;
    if (!$value$plusargs("RI_MUTANT=%d", v)) v = 0;
    return v;
  endfunction
  int unsigned sel = get_sel();
endpackage
"""


def prove(row, copy, timeout):
    """Equivalent rows name an eqy script (dv/mutants/<id>.eqy); it must pass here. It runs in
    the copy, where rtl/ is the mutant (gate) and gold_rtl/ the unmutated RTL (gold)."""
    m = re.search(r"eqy:(\S+\.eqy)", row["note"])
    if not m:
        return False, "no eqy script named in the note"
    script = os.path.join(copy, m.group(1))
    wd = os.path.join(copy, "build", "eqy_" + row["id"])
    try:
        p = subprocess.run(["eqy", "-f", "-d", wd, script], cwd=copy, capture_output=True,
                           text=True, timeout=timeout, env=dict(os.environ, TMPDIR="/tmp"))
    except subprocess.TimeoutExpired:
        return False, "eqy wall-clock time-out"
    open(os.path.join(WORK, row["id"] + ".eqy.log"), "w").write(p.stdout + p.stderr)
    ok = p.returncode == 0 and "DONE (PASS" in p.stdout + p.stderr
    return ok, "eqy PASS" if ok else f"eqy failed (rc {p.returncode})"


def gold_flist(copy):
    """build/gold.f in the copy: rtl/ri_npu.f expanded, with gold_rtl/ for rtl/."""
    def expand(f):
        out = []
        for line in open(os.path.join(copy, f)):
            line = line.split("//", 1)[0].strip()
            if line.startswith("-f "):
                out += expand(line[3:].strip())
            elif line:
                out.append(re.sub(r"^(\+incdir\+)?rtl/", r"\1gold_rtl/", line))
        return out
    os.makedirs(os.path.join(copy, "build"), exist_ok=True)
    open(os.path.join(copy, "build", "gold.f"), "w").write("\n".join(expand("rtl/ri_npu.f")) + "\n")


def make_copy(name):
    copy = os.path.join(WORK, name)
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for item in COPY:
        src, dst = os.path.join(ROOT, item), os.path.join(copy, item)
        if os.path.isdir(src):
            shutil.copytree(src, dst, ignore=shutil.ignore_patterns("build", "__pycache__"))
        else:
            shutil.copy2(src, dst)
    return copy


def build(copy, test, bjobs, btimeout, log_name, pre=()):
    """Builds the test's testbench in the copy as runtests.py does (pre: files compiled
    first); returns (mdir, error)."""
    mdir = os.path.join(copy, "build", "sim")
    os.makedirs(mdir, exist_ok=True)
    cmd = ["verilator", *runtests.VFLAGS, "-j", str(bjobs), *pre, "-f", test["flist"],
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


def simulate(copy, mdir, test, rtimeout, log_name, extra=()):
    """Runs the test as runtests.py does; returns (state, why) with state PASS, FAIL (the
    test's own checks failed) or ERROR (crash, time-out)."""
    seed = next((a.split("=", 1)[1] for a in test["args"] if a.startswith("+SEED=")), "1")
    cmd = [os.path.join(mdir, "sim"), *test["args"], "+verilator+rand+reset+2",
           f"+verilator+seed+{seed}", *extra]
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


def verdict(row, state, why, a):
    """Result of a mutant run (state of simulate) with its row's status."""
    if state == "FAIL":
        return "KILLED", why
    if state == "ERROR":
        return "ERROR", why
    if row["status"] == "equivalent":
        copy = make_copy(row["id"] + "_eqy")
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(copy, "gold_rtl"))
        gold_flist(copy)
        err = apply(row, copy)
        ok, why = (False, err) if err else prove(row, copy, a.build_timeout)
        if not a.keep:
            shutil.rmtree(copy, ignore_errors=True)
        return ("EQUIVALENT" if ok else "ERROR"), why
    if row["status"] == "waived":
        return "WAIVED", row["note"]
    return "SURVIVED", "RESULT: PASS"


def run_textual(row, test, a):
    """One row planted literally in a copy of its own, built and run."""
    t0 = time.time()
    copy = make_copy(row["id"])
    err = apply(row, copy)
    mdir = None
    if not err:
        mdir, err = build(copy, test, a.build_jobs, a.build_timeout, row["id"])
    st, why = ("ERROR", err) if err else verdict(
        row, *simulate(copy, mdir, test, a.timeout, row["id"]), a)
    if not a.keep:
        shutil.rmtree(copy, ignore_errors=True)
    return row, st, why, time.time() - t0


def group_name(key):
    top, flist, cfg = key
    return f"{top}_{cfg}_{os.path.basename(flist).split('.')[0]}"


def build_group(key, rows, a):
    """Plants the rows of one testbench and configuration as run-time selects in one copy
    and builds it once; returns (copy, mdir, error)."""
    copy = make_copy(group_name(key))
    for r in rows:
        err = plant_select(r, copy)
        if err:
            return copy, None, f"{r['id']}: {err}"
    pkg = os.path.join(copy, "build", "ri_mut_pkg.sv")
    os.makedirs(os.path.dirname(pkg), exist_ok=True)
    open(pkg, "w").write(MUT_PKG)
    test = dict(top=key[0], flist=key[1], cfg=key[2])
    mdir, err = build(copy, test, a.build_jobs, a.build_timeout, group_name(key),
                      pre=[pkg])
    return copy, mdir, err


def run_selects(jobs, a):
    """Default mode: one build per testbench and configuration, then every unmutated test
    and every mutant run on it, in parallel. Yields (row, state, why, seconds) and the
    unmutated results as (None, state, test name, seconds)."""
    groups = {}
    for r, t in jobs:
        groups.setdefault((t["top"], t["flist"], t["cfg"]), []).append((r, t))
    # the top-level builds are the longest: start them first
    order = sorted(groups, key=lambda k: (k[0] != "ri_tb_top", k))
    with cf.ThreadPoolExecutor(max_workers=max(1, a.build_par)) as bex, \
            cf.ThreadPoolExecutor(max_workers=max(1, a.jobs)) as rex:
        t_build = {k: time.time() for k in order}
        bfuts = {bex.submit(build_group, k, [r for r, _ in groups[k]], a): k for k in order}
        rfuts = []
        for f in cf.as_completed(bfuts):
            k = bfuts[f]
            copy, mdir, err = f.result()
            dt = time.time() - t_build[k]
            print(f"build {'ok   ' if not err else 'ERROR'} {group_name(k):<34} {dt:6.0f}s"
                  f"  {err or ''}", flush=True)
            tests = []
            for _, t in groups[k]:
                if t not in tests:
                    tests.append(t)
            for t in tests:
                rfuts.append(rex.submit(lambda t=t, copy=copy, mdir=mdir, err=err: (
                    None, t, *(("ERROR", err) if err else simulate(
                        copy, mdir, t, a.timeout, f"base_{t['name']}")))))
            for r, t in groups[k]:
                rfuts.append(rex.submit(lambda r=r, t=t, copy=copy, mdir=mdir, err=err: (
                    r, t, *(("ERROR", err) if err else simulate(
                        copy, mdir, t, a.timeout, r["id"], [f"+RI_MUTANT={row_num(r)}"])))))
        for f in cf.as_completed(rfuts):
            yield f.result()
    if not a.keep:
        for k in order:
            shutil.rmtree(os.path.join(WORK, group_name(k)), ignore_errors=True)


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


# ---------------------------------------------------------------- checks and redraw
def check_table(rows):
    """Every row's old text once in its file and, for the run-time select, an expression
    around its change. Returns the error lines."""
    errs = []
    for r in rows:
        i, err = find_old(r)
        if err:
            errs.append(f"{r['id']}: {err}: the row must be redrawn (--redraw, table header)")
            continue
        line = open(os.path.join(ROOT, r["file"])).read().split("\n")[i]
        if wrap_line(r, row_num(r), line) is None:
            errs.append(f"{r['id']}: no expression around the change for the run-time select "
                        f"(run it with --textual)")
    return errs


DRAW = ("python3 dv/bin/mutants.py --candidates | shuf -n 200 --random-source=<(openssl enc "
        "-aes-256-ctr -pass pass:rialto-mutants -nosalt -pbkdf2 </dev/zero 2>/dev/null)")


def redraw(rows, count):
    """The table header's draw on the current tree, in drawn order, with the lines that are
    rows already marked. The person redrawing takes the first line of the replaced row's
    class that is not a row and writes the commit and position into the table."""
    p = subprocess.run(["bash", "-c", DRAW], cwd=ROOT, capture_output=True, text=True)
    if p.returncode != 0 or not p.stdout.strip():
        sys.exit(f"redraw: the draw failed: {p.stderr.strip()}")
    head = subprocess.run(["git", "rev-parse", "HEAD"], cwd=ROOT, capture_output=True,
                          text=True).stdout.strip() or "(no git commit)"
    dirty = subprocess.run(["git", "status", "--porcelain", "rtl"], cwd=ROOT,
                           capture_output=True, text=True).stdout.strip()
    n_cand = len(candidates(ROOT))
    taken = {(r["file"], norm(r["old"])) for r in rows}
    print(f"draw on commit {head}{' (rtl has uncommitted changes)' if dirty else ''}: "
          f"{n_cand} candidates; first {count} drawn lines (position, row or -, file, line)")
    for pos, line in enumerate(p.stdout.splitlines()[:count], 1):
        f, _, text = line.partition("\t")
        mark = next((r["id"] for r in rows if (r["file"], norm(r["old"])) == (f, norm(text))),
                    "-")
        print(f"{pos:4d} {mark:<4} {f}\t{text}")
    return 0


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--jobs", type=int, default=os.cpu_count() or 2,
                    help="mutant runs at a time")
    ap.add_argument("--build-par", type=int, default=2, help="builds at a time")
    ap.add_argument("--build-jobs", type=int, default=4, help="verilator -j of each build")
    ap.add_argument("--only", default=None, help="regex on mutant ids")
    ap.add_argument("--build-timeout", type=int, default=2400)
    ap.add_argument("--timeout", type=int, default=900, help="wall-clock limit of one run")
    ap.add_argument("--keep", action="store_true", help="keep the copies")
    ap.add_argument("--textual", action="store_true",
                    help="plant each row literally in a copy of its own (one build per row)")
    ap.add_argument("--no-baseline", action="store_true",
                    help="--textual: do not run the named tests unmutated first")
    ap.add_argument("--table", default=TABLE, help="another table of the same format")
    ap.add_argument("--work", default=None, help="work folder (default build/mutants)")
    ap.add_argument("--candidates", action="store_true", help="print the candidate lines")
    ap.add_argument("--check", action="store_true",
                    help="check the table against the tree only (no build)")
    ap.add_argument("--redraw", type=int, nargs="?", const=60, metavar="N",
                    help="print the first N lines of the table's draw on the current tree")
    ap.add_argument("--baseline", nargs="+", metavar="TEST",
                    help="run these tests on an unmutated copy instead")
    a = ap.parse_args()
    if a.work:
        global WORK
        WORK = os.path.join(ROOT, a.work)
    if a.candidates:
        print("\n".join(candidates(ROOT)))
        return 0
    all_rows = load_table(a.table)
    if a.redraw:
        return redraw(all_rows, a.redraw)
    rows = [r for r in all_rows if not a.only or re.search(a.only, r["id"])]
    if not rows:
        sys.exit("no mutant selected")
    if any(not re.fullmatch(r"M\d+", r["id"]) for r in rows):
        sys.exit("mutant ids are M<number>")
    errs = check_table(rows) if not a.textual else [
        f"{r['id']}: {e}: the row must be redrawn (--redraw, table header)"
        for r in rows for e in [find_old(r)[1]] if e]
    for e in errs:
        print(f"mutants: FAIL {e}", flush=True)
    if errs or a.check:
        print(f"mutants: table check: {len(rows)} rows, {len(errs)} errors")
        return 1 if errs else 0
    waived = sum(r["status"] == "waived" for r in all_rows)
    os.makedirs(WORK, exist_ok=True)
    lock = open(os.path.join(WORK, ".lock"), "w")
    try:
        fcntl.flock(lock, fcntl.LOCK_EX | fcntl.LOCK_NB)
    except OSError:
        sys.exit(f"another mutants run uses {os.path.relpath(WORK, ROOT)}")
    if a.baseline:
        return baseline(a.baseline, {t["name"]: t for t in runtests.load_tests()}, a)
    start = time.time()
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
    base, late = {}, []
    if a.textual:
        # Every named test is first run unmutated (in the same pool, ahead of the mutants): a
        # test that fails without a fault can kill nothing, so its rows become errors.
        with cf.ThreadPoolExecutor(max_workers=max(1, a.jobs)) as ex:
            bfuts = [] if a.no_baseline else [ex.submit(base_one, k, ts, a)
                                              for k, ts in group(t for _, t in jobs).items()]
            futs = [ex.submit(run_textual, r, t, a) for r, t in jobs]
            for f in bfuts:
                for n, st, why in f.result():
                    base[n] = (st, why)
                    print(f"base  {st:<10} {n:<24} {why}", flush=True)
            late = [f.result() for f in cf.as_completed(futs)]
    else:
        t0 = {r["id"]: time.time() for r, _ in jobs}
        for r, t, st, why in run_selects(jobs, a):
            if r is None:
                base[t["name"]] = (st, why)
                print(f"base  {st:<10} {t['name']:<24} {why}", flush=True)
            else:
                late.append((r, *verdict(r, st, why, a), time.time() - t0[r["id"]]))
    for r, st, why, dt in late:
        bst, bwhy = base.get(r["test"], ("PASS", "")) if not a.no_baseline or not a.textual \
            else ("PASS", "")
        if r["test"] not in base and not (a.textual and a.no_baseline):
            st, why = "ERROR", "the test was not run unmutated"
        elif bst != "PASS":
            st, why = "ERROR", f"the test fails unmutated: {bwhy}"
        results.append((r, st, why, dt))
        print(f"{r['id']:<5} {st:<10} {r['test']:<24} {dt:6.0f}s  {why}", flush=True)
    count = {k: 0 for k in ("KILLED", "SURVIVED", "EQUIVALENT", "WAIVED", "ERROR")}
    for _, st, _, _ in results:
        count[st] += 1
    el = time.time() - start
    print(f"mutants: {len(results)}, killed {count['KILLED']}, survived {count['SURVIVED']}, "
          f"equivalent {count['EQUIVALENT']}, waived {count['WAIVED']}, errors "
          f"{count['ERROR']} ({el / 60:.1f} min, {'textual' if a.textual else 'run-time select'})")
    if waived > 2:
        print(f"mutants: FAIL {waived} rows of the table are waived, at most two may be")
    return 1 if count["SURVIVED"] or count["ERROR"] or waived > 2 else 0


if __name__ == "__main__":
    sys.exit(main())
