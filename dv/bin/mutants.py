#!/usr/bin/env python3
"""make mutants: plants each one-line RTL fault of dv/mutants/mutants.txt in a copy of the
repository and runs the test that must catch it (the table header gives the procedure).

The rows whose tests share a testbench and configuration are planted together in one copy
(build/mutants/<group>), each as a run-time select of the smallest expression around its
change, ((ri_mut_pkg::sel == N) ? (new) : (old)) with N the row number, chosen by
+RI_MUTANT=N. Each copy is built once; every named test first runs with no mutant selected
(a test that fails there makes its rows errors), then each row's test with its mutant.
KILLED: the test fails by its own checks (no final 'RESULT: PASS', with a clean simulator
exit or a $fatal/$error/assertion report). A build failure, a crash or a time-out is an
ERROR. A survivor is SURVIVED unless its row is EQUIVALENT (its eqy script is run on a copy
with the literal fault and must pass) or WAIVED. Exit 1 on an error, an unwaived survivor or
more than two waived rows. --slots N bounds the processes of builds (their compile jobs)
and runs together, for a machine shared with other work.
--check: each row's old text once in its file (trimmed, blanks as one) with an expression
around its change (make lint); --candidates: the candidate lines; --redraw [N]: the table
header's draw on the current tree.
"""
import argparse, concurrent.futures as cf, fcntl, glob, os, re, shutil, subprocess, sys, \
    threading, time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "bin"))
import runtests  # noqa: E402  (VFLAGS, load_tests, known_failures)

TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.txt")
WORK = os.path.join(ROOT, "build", "mutants")
COLS = ["id", "file", "class", "config", "test", "status", "old", "new", "note"]
DRAW = ("python3 dv/bin/mutants.py --candidates | shuf -n 200 --random-source=<(openssl enc "
        "-aes-256-ctr -pass pass:rialto-mutants -nosalt -pbkdf2 </dev/zero 2>/dev/null)")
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


# ---------------------------------------------------------------- table and rows
def load_table():
    rows = []
    for n, line in enumerate(open(TABLE), 1):
        f = line.rstrip("\n").split("\t")
        if not line.strip() or line.startswith("#") or f[0] == "id":
            continue
        r = dict(zip(COLS, f))
        if len(f) != len(COLS) or not re.fullmatch(r"M\d+", r["id"]) or \
                r["status"] not in ("test", "equivalent", "waived") or \
                r["class"] not in ("control", "data") or r["config"] not in ("vision", "sensor"):
            sys.exit(f"{TABLE}:{n}: bad row (9 tab-separated fields, id M<n>, status, class, "
                     f"config)")
        if r["status"] != "test" and not r["note"].strip():
            sys.exit(f"{TABLE}:{n}: an equivalent or waived row needs its reason or proof")
        rows.append(r)
    if len({r["id"] for r in rows}) != len(rows):
        sys.exit(f"{TABLE}: duplicate ids")
    return rows


def norm(text):
    """A line compared by its text: trimmed, runs of blanks as one (reformatting keeps it)."""
    return " ".join(text.split())


def find_old(row, root=ROOT):
    """(lines of the row's file, index of its old line) or (None, error text)."""
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        return None, f"file {row['file']} not found"
    lines = open(path).read().split("\n")
    hits = [i for i, l in enumerate(lines) if norm(l) == norm(row["old"])]
    if len(hits) != 1:
        return None, f"old text found {len(hits)} times in {row['file']}"
    if norm(row["new"]) == norm(row["old"]):
        return None, "new text equals old text"
    return lines, hits[0]


def row_num(row):
    return int(row["id"][1:])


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


def plant(row, copy, literal=False):
    """Plants the row in the copy, as a run-time select or (literal) as its new text;
    returns an error text or None."""
    lines, i = find_old(row, copy)
    if lines is None:
        return i
    indent = lines[i][:len(lines[i]) - len(lines[i].lstrip())]
    new = indent + row["new"].strip() if literal else wrap_line(row, row_num(row), lines[i])
    if new is None:
        return "no expression around the change for the run-time select"
    lines[i] = new
    open(os.path.join(copy, row["file"]), "w").write("\n".join(lines))
    return None


def check_table(rows):
    errs = []
    for r in rows:
        lines, i = find_old(r)
        if lines is None:
            errs.append(f"{r['id']}: {i}: the row must be redrawn (--redraw, table header)")
        elif wrap_line(r, row_num(r), lines[i]) is None:
            errs.append(f"{r['id']}: no expression around the change for the run-time select")
    return errs


# ---------------------------------------------------------------- copies, builds, runs
class Slots:
    """Processes of builds and runs together (--slots): a build takes its compile jobs,
    a run one; without --slots there is no common bound."""

    def __init__(self, n):
        self.n, self.cond = n, threading.Condition()

    def take(self, k):
        if self.n is None:
            return 0
        k = min(k, self.limit)
        with self.cond:
            while self.n < k:
                self.cond.wait()
            self.n -= k
        return k

    def give(self, k):
        if k:
            with self.cond:
                self.n += k
                self.cond.notify_all()


SLOTS = Slots(None)


def make_copy(name):
    copy = os.path.join(WORK, name)
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for item in ("rtl", "dv", "lint", "Makefile"):
        src, dst = os.path.join(ROOT, item), os.path.join(copy, item)
        if os.path.isdir(src):
            shutil.copytree(src, dst, ignore=shutil.ignore_patterns("build", "__pycache__"))
        else:
            shutil.copy2(src, dst)
    return copy


def build(copy, key, a, name):
    """Builds testbench key = (top, file list, config) in the copy as runtests.py does, with
    the mutant select package first; returns (mdir, error)."""
    top, flist, cfg = key
    pkg, mdir = os.path.join(copy, "build", "ri_mut_pkg.sv"), os.path.join(copy, "build", "sim")
    os.makedirs(mdir, exist_ok=True)
    open(pkg, "w").write(MUT_PKG)
    jobs = runtests.compile_jobs(a.build_jobs, top, cfg, a.build_par)
    cmd = ["verilator", *runtests.VFLAGS, *runtests.jflags(top, jobs), pkg, "-f", flist,
           "--top-module", top, "-Mdir", mdir, "-o", "sim"] + (["+define+RI_CONFIG_SENSOR"] if cfg == "sensor"
                                               else [])
    blog = os.path.join(WORK, name + ".build.log")
    held = SLOTS.take(jobs)
    try:
        with open(blog, "w") as log:
            rc = subprocess.call(cmd, cwd=copy, stdout=log, stderr=subprocess.STDOUT,
                                 timeout=a.build_timeout)
    except subprocess.TimeoutExpired:
        return None, "build wall-clock time-out"
    finally:
        SLOTS.give(held)
    return (mdir, None) if rc == 0 else (None, f"build failed ({os.path.relpath(blog, ROOT)})")


def simulate(copy, mdir, test, a, log_name, extra=()):
    """Runs the test as runtests.py does: (PASS | FAIL (its own checks) | ERROR, why)."""
    seed = next((x.split("=", 1)[1] for x in test["args"] if x.startswith("+SEED=")), "1")
    cmd = [os.path.join(mdir, "sim"), *test["args"], "+verilator+rand+reset+2",
           f"+verilator+seed+{seed}", *extra]
    held = SLOTS.take(1)
    try:
        p = subprocess.run(cmd, cwd=copy, capture_output=True, text=True, timeout=a.timeout)
    except subprocess.TimeoutExpired:
        return "ERROR", "run wall-clock time-out"
    finally:
        SLOTS.give(held)
    text = p.stdout + p.stderr
    open(os.path.join(WORK, log_name + ".run.log"), "w").write(text)
    res = [l.strip() for l in text.splitlines() if l.startswith("RESULT:")]
    if res and res[-1] == "RESULT: PASS":
        return ("PASS", res[-1]) if p.returncode == 0 else ("ERROR", f"PASS but rc {p.returncode}")
    reported = re.search(r"^%(Error|Fatal)\b", text, re.M) and not re.search(
        r"^%Error: .*(Segmentation|signal)", text, re.M)
    if p.returncode == 0 or reported:
        return "FAIL", res[-1] if res else text.strip().splitlines()[-1]
    return "ERROR", f"simulator ended with rc {p.returncode} and no report"


def prove(row, a):
    """An equivalent row's eqy script (eqy:dv/mutants/<id>.eqy in its note), run in a copy
    where rtl/ holds the literal fault (gate) and gold_rtl/ the RTL (gold, build/gold.f)."""
    m = re.search(r"eqy:(\S+\.eqy)", row["note"])
    if not m:
        return "ERROR", "no eqy script named in the note"
    copy = make_copy(row["id"] + "_eqy")
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(copy, "gold_rtl"))

    def expand(f):
        out = []
        for line in open(os.path.join(copy, f)):
            line = line.split("//", 1)[0].strip()
            out += expand(line[3:].strip()) if line.startswith("-f ") else \
                [re.sub(r"^(\+incdir\+)?rtl/", r"\1gold_rtl/", line)] if line else []
        return out
    os.makedirs(os.path.join(copy, "build"))
    open(os.path.join(copy, "build", "gold.f"), "w").write("\n".join(expand("rtl/ri_npu.f")))
    err = plant(row, copy, literal=True)
    if err:
        return "ERROR", err
    try:
        p = subprocess.run(["eqy", "-f", "-d", os.path.join(copy, "build", "eqy"), m.group(1)],
                           cwd=copy, capture_output=True, text=True, timeout=a.build_timeout)
    except subprocess.TimeoutExpired:
        return "ERROR", "eqy wall-clock time-out"
    open(os.path.join(WORK, row["id"] + ".eqy.log"), "w").write(p.stdout + p.stderr)
    ok = p.returncode == 0 and "DONE (PASS" in p.stdout + p.stderr
    return ("EQUIVALENT", "eqy PASS") if ok else ("ERROR", f"eqy failed (rc {p.returncode})")


def verdict(row, state, why, a):
    if state in ("FAIL", "ERROR"):
        return ("KILLED" if state == "FAIL" else "ERROR"), why
    if row["status"] == "equivalent":
        return prove(row, a)
    return ("WAIVED", row["note"]) if row["status"] == "waived" else ("SURVIVED", why)


def build_group(key, rows, a):
    """One copy with the rows of testbench key as run-time selects, built once."""
    name = f"{key[0]}_{key[2]}_{os.path.basename(key[1]).split('.')[0]}"
    copy = make_copy(name)
    err = next((f"{r['id']}: {e}" for r in rows for e in [plant(r, copy)] if e), None)
    mdir, err = (None, err) if err else build(copy, key, a, name)
    return name, copy, mdir, err


def run_all(jobs, a):
    """Builds the groups (build_par at a time) and runs each group's tests unmutated, then
    its mutants, as its build ends. Yields (row or None, test, state, why)."""
    groups = {}
    for r, t in jobs:
        groups.setdefault((t["top"], t["flist"], t["cfg"]), []).append((r, t))
    order = sorted(groups, key=lambda k: (k[0] != "ri_tb_top", k))  # longest builds first
    with cf.ThreadPoolExecutor(a.build_par) as bex, cf.ThreadPoolExecutor(a.jobs) as rex:
        t0 = time.time()
        bfuts = {bex.submit(build_group, k, [r for r, _ in groups[k]], a): k for k in order}
        rfuts = []
        for f in cf.as_completed(bfuts):
            name, copy, mdir, err = f.result()
            print(f"build {'ok   ' if not err else 'ERROR'} {name:<34} {time.time() - t0:6.0f}s"
                  f"  {err or ''}", flush=True)
            runs = [(None, t) for t in {t["name"]: t for _, t in groups[bfuts[f]]}.values()]
            for r, t in runs + groups[bfuts[f]]:
                extra = [f"+RI_MUTANT={row_num(r)}"] if r else []
                rfuts.append(rex.submit(lambda r=r, t=t, c=copy, m=mdir, e=err, x=extra: (
                    r, t, *(("ERROR", e) if e else simulate(
                        c, m, t, a, r["id"] if r else f"base_{t['name']}", x)))))
        for f in cf.as_completed(rfuts):
            yield f.result()
    for k in order:
        shutil.rmtree(os.path.join(WORK, f"{k[0]}_{k[2]}_{os.path.basename(k[1]).split('.')[0]}"),
                      ignore_errors=True)


# ---------------------------------------------------------------- redraw and main
def redraw(rows, count):
    """The header's draw on the current tree in drawn order, each line marked with the row
    it already is (or -); the first unmarked line of the replaced row's class is taken."""
    p = subprocess.run(["bash", "-c", DRAW], cwd=ROOT, capture_output=True, text=True)
    if p.returncode != 0 or not p.stdout.strip():
        sys.exit(f"redraw: the draw failed: {p.stderr.strip()}")
    git = lambda *c: subprocess.run(["git", *c], cwd=ROOT, capture_output=True,  # noqa: E731
                                    text=True).stdout.strip()
    head, dirty = git("rev-parse", "HEAD") or "(no git commit)", git("status", "--porcelain", "rtl")
    print(f"draw on commit {head}{' (rtl has uncommitted changes)' if dirty else ''}: "
          f"{len(candidates(ROOT))} candidates; first {count} drawn lines (position, row or -, "
          f"file, line)")
    for pos, line in enumerate(p.stdout.splitlines()[:count], 1):
        f, _, text = line.partition("\t")
        mark = next((r["id"] for r in rows if (r["file"], norm(r["old"])) == (f, norm(text))),
                    "-")
        print(f"{pos:4d} {mark:<4} {f}\t{text}")
    return 0


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--jobs", type=int, default=os.cpu_count() or 2, help="runs at a time")
    ap.add_argument("--build-par", type=int, default=2, help="builds at a time")
    ap.add_argument("--build-jobs", type=int, default=4, help="verilator -j of each build")
    ap.add_argument("--slots", type=int, default=None,
                    help="bound on the processes of builds and runs together")
    ap.add_argument("--only", default=None, help="regex on mutant ids")
    ap.add_argument("--build-timeout", type=int, default=2400)
    ap.add_argument("--timeout", type=int, default=900, help="wall-clock limit of one run")
    ap.add_argument("--candidates", action="store_true", help="print the candidate lines")
    ap.add_argument("--check", action="store_true", help="check the table only (no build)")
    ap.add_argument("--redraw", type=int, nargs="?", const=60, metavar="N",
                    help="print the first N lines of the table's draw on the current tree")
    a = ap.parse_args()
    if a.candidates:
        print("\n".join(candidates(ROOT)))
        return 0
    all_rows = load_table()
    if a.redraw:
        return redraw(all_rows, a.redraw)
    if a.slots is not None:
        SLOTS.n = SLOTS.limit = max(1, a.slots)
    rows = [r for r in all_rows if not a.only or re.search(a.only, r["id"])]
    if not rows:
        sys.exit("no mutant selected")
    errs = check_table(rows)
    for e in errs:
        print(f"mutants: FAIL {e}", flush=True)
    if errs or a.check:
        print(f"mutants: table check: {len(rows)} rows, {len(errs)} errors")
        return 1 if errs else 0
    os.makedirs(WORK, exist_ok=True)
    lock = open(os.path.join(WORK, ".lock"), "w")
    try:
        fcntl.flock(lock, fcntl.LOCK_EX | fcntl.LOCK_NB)
    except OSError:
        sys.exit(f"another mutants run uses {os.path.relpath(WORK, ROOT)}")
    start = time.time()
    tests = {t["name"]: t for t in runtests.load_tests()}
    known = runtests.known_failures()
    jobs, results = [], []
    for r in rows:
        t = tests.get(r["test"])
        why = (f"test {r['test']} is not a simulation in a tests.list" if t is None or
               t["top"] == "python" else f"test {r['test']} runs {t['cfg']}, row says "
               f"{r['config']}" if t["cfg"] != r["config"] else f"test {r['test']} is a known "
               f"failure" if t["name"] in known else None)
        if why:
            results.append((r, "ERROR", why))
            print(f"{r['id']:<5} {'ERROR':<10} {r['test']:<24} {why}", flush=True)
        else:
            jobs.append((r, t))
    base, late = {}, []
    for r, t, st, why in run_all(jobs, a):
        if r is None:
            base[t["name"]] = (st, why)
            print(f"base  {st:<10} {t['name']:<24} {why}", flush=True)
        else:
            late.append((r, st, why))
    for r, st, why in late:
        bst, bwhy = base.get(r["test"], ("ERROR", "the test was not run unmutated"))
        st, why = verdict(r, st, why, a) if bst == "PASS" else (
            "ERROR", f"the test fails unmutated: {bwhy}")
        results.append((r, st, why))
        print(f"{r['id']:<5} {st:<10} {r['test']:<24} {why}", flush=True)
    count = {k: sum(st == k for _, st, _ in results)
             for k in ("KILLED", "SURVIVED", "EQUIVALENT", "WAIVED", "ERROR")}
    waived = sum(r["status"] == "waived" for r in all_rows)
    print(f"mutants: {len(results)}, killed {count['KILLED']}, survived {count['SURVIVED']}, "
          f"equivalent {count['EQUIVALENT']}, waived {count['WAIVED']}, errors "
          f"{count['ERROR']} ({(time.time() - start) / 60:.1f} min)")
    if waived > 2:
        print(f"mutants: FAIL {waived} rows of the table are waived, at most two may be")
    return 1 if count["SURVIVED"] or count["ERROR"] or waived > 2 else 0


if __name__ == "__main__":
    sys.exit(main())
