#!/usr/bin/env python3
import argparse
import csv
import fcntl
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
KNOWN = ROOT / "dv" / "tests" / "known_issues.txt"
PROOF_RE = re.compile(r"\s*\[proved on (file|sources) ([0-9a-f]+)\]")
SURVIVED_RE = re.compile(r"\s*\[survived on (file|sources) ([0-9a-f]+)\]")
INSTANCE_RE = re.compile(r"^\s*(awl_\w+)\s*(?:#|\w+\s*\()", re.MULTILINE)
WORK = ROOT / "build" / "mutants"
COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "seed",
           "status", "note"]
UNITS = ["awl_ingress", "awl_tagpipe", "awl_mshr", "awl_data", "awl_part", "awl_stash",
         "awl_axi", "awl_cfg"]
TOTAL = 30

# Shares of the 30 as (control, datapath), fixed at the first draw from the lines of logic then
# in the tree. Later draws take exactly these.
SHARES = {
    "awl_ingress": (3, 3),
    "awl_tagpipe": (3, 3),
    "awl_mshr": (2, 2),
    "awl_data": (3, 3),
    "awl_part": (1, 0),
    "awl_stash": (0, 1),
    "awl_axi": (1, 1),
    "awl_cfg": (2, 2),
}
TESTS = {"awl_data": "dv/run_tests.sh unit/data", "awl_cfg": "dv/run_tests.sh unit/cfg",
         "awl_mshr": "dv/run_tests.sh unit/mshr", "awl_tagpipe": "dv/run_tests.sh unit/tagpipe"}
GONE = ("no build", "line gone")
WAIVED = "waived:"
EQUIVALENT = "equivalent:"
TOP_TESTS = "dv/run_tests.sh"

# Equivalence proofs run at the module's default size unless a row asks for the formal size.
# Registers listed as unmatched are not cut points for eqy, so the proof covers them from reset.
FORMAL_SIZE = {"SETS": 4, "WAYS": 4, "TRACKERS": 4, "WB_ENTRIES": 4}
EQY_SETUP = {"M05": {"formal_size": True, "unmatched": ["p4_valid_r", "p4_changed_r"]}}

# LINES OF LOGIC
DECL_RE = re.compile(
    r"(typedef|logic|wire|reg|bit|int|integer|localparam|parameter|genvar|import|function|task)\b"
    r"|[\w:]+(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*(,\s*\w+)*;$")
KEYWORDS = {"return", "assign", "begin", "end", "else", "default"}
PORT_RE = re.compile(r".*\b(input|output|inout)\s")
STRUCT_WORDS = {"begin", "end", "else", "endcase", "endgenerate", "generate", "endmodule",
                "endfunction", "endtask", ")", ");", "default:"}
STRUCT_RE = re.compile(r"\.[A-Z][A-Z0-9_]*\s*\(|(always_ff|always_comb|always_latch)\b|`"
                       r"|\w+\s*#\($|\w+\s+\w+\s*\($|\)\s*\w+\s*\($")
CONTROL_WORDS = set("""valid ready state count cnt credit credits gnt grant req busy full empty
    pend pending sleep wake done start push pop ptr hold turn issue idle prefer room ok en enable we
    wr rd stall hit miss fire last first ack err sel retry free alloc inflight irq finish walk wait
    apply request take live go status ctrl mode inject any landing release pready pslverr capture
    refuse corr uncorr inexact issued left beat""".split())
DATA_WORDS = set("""data wdata rdata prdata addr row line tag rtag check syndrome be word byte src
    mask idx wb cls slot kind cmd flip lo hi pid way set key entry in head bits poison occ
    weight""".split())
TARGET_RE = re.compile(r"(?:assign\s+)?(\{[^}]*\}|[\w.]+)(?:\s*\[(?:[^\[\]]|\[[^\]]*\])*\])*"
                       r"(?:\.\w+)*\s*(?:<=|\+=|-=|=)(?!=)")
LABEL_RE = re.compile(r"(?:end\s+)?(?:else\s+)?(?:[\w']+(?:\s*,\s*[\w']+)*|default)\s*:(?!:)\s*")


def code_of(text):
    return text.split("//", 1)[0].rstrip()


def logic_lines(path):
    """Yield (line number, text, kind) for every line of logic; kind is None if unclassified."""
    in_header = in_typedef = in_block_comment = False
    skip_depth = 0
    carried = None
    for number, text in enumerate(path.read_text().splitlines(), 1):
        code = text.strip()
        if in_block_comment:
            in_block_comment = "*/" not in code
            continue
        if code.startswith("/*"):
            in_block_comment = "*/" not in code
            continue
        code = code_of(code)
        if not code:
            continue
        if code.startswith(("`ifndef SYNTHESIS", "`ifdef FORMAL")) or skip_depth:
            skip_depth += code.startswith("`if") - code.startswith("`endif")
            continue
        if code.startswith("module "):
            in_header = not code.endswith(";")
            continue
        if in_header:
            in_header = not code.endswith(");")
            continue
        if in_typedef or code.startswith("typedef"):
            in_typedef = "{" in code or in_typedef
            in_typedef = in_typedef and "}" not in code
            continue
        first = re.split(r"\W", code, maxsplit=1)[0]
        if (DECL_RE.match(code) and first not in KEYWORDS) or STRUCT_RE.match(code) \
                or all(word in STRUCT_WORDS for word in re.sub(r":\s*\w+$|;", "", code).split()) \
                or PORT_RE.match(code) or re.search(r"\b(assert|assume|cover)\b", code):
            continue
        kind = classify(LABEL_RE.sub("", code, count=1) if ":" in code else code) or carried
        yield number, text, kind
        carried = None if code.endswith((";", "begin")) else kind


def classify(code):
    if re.match(r"(end\s+)?(else\s+)?(if|case|unique|priority|for)\b", code):
        return "control"
    if code.startswith("return"):
        return "datapath"
    port = re.match(r"\.(\w+)\s*\(", code)
    match = TARGET_RE.match(code)
    if not (port or match):
        return None
    words = re.split(r"[_.{},\s]+", (port or match).group(1).lower())
    words = [word for word in words if word not in ("i", "o", "r", "nxt", "")]
    counter = re.match(r"(\w+)\s*<?=\s*\1\s*[+-]", code)
    if counter or (len(words) > 1 and words[0] in ("wr", "rd")):
        return "control"
    for word in reversed(words):
        if word in CONTROL_WORDS:
            return "control"
        if word in DATA_WORDS:
            return "datapath"
    return "datapath"


def unit_files(unit):
    return sorted(p for p in (ROOT / "rtl").glob(unit + "*.sv") if not p.name.endswith("_pkg.sv"))


# FAULT OPERATORS
SIMPLE_OPERATORS = [
    ("== to !=", r"(?<![=!<>])==(?!=)", "!="),
    ("!= to ==", r"!=(?!=)", "=="),
    ("&& to ||", r"&&", "||"),
    ("|| to &&", r"\|\|", "&&"),
    ("< to <=", r"(?<![<=])<(?![<=])", "<="),
    ("> to >=", r"(?<![->=])>(?![>=])", ">="),
    ("+ to -", r"(?<![+])\+(?![+:=])", "-"),
    ("1'b1 to 1'b0", r"1'b1", "1'b0"),
    ("1'b0 to 1'b1", r"1'b0", "1'b1"),
    ("drop a negation", r"!(?!=)", ""),
]


def matching(code, start, opening="(", closing=")"):
    depth = 0
    for index in range(start, len(code)):
        depth += (code[index] == opening) - (code[index] == closing)
        if depth == 0:
            return index
    return None


def faults(code):
    """Every (operator, new code) that one operator makes at one place in the line."""
    found = []
    for name, pattern, replacement in SIMPLE_OPERATORS:
        for match in re.finditer(pattern, code):
            found.append((name, code[:match.start()] + replacement + code[match.end():]))
    for match in re.finditer(r"\bif\s*\(", code):
        close = matching(code, match.end() - 1)
        if close is not None:
            inner = code[match.end():close]
            found.append(("invert a condition",
                          code[:match.end()] + "!(" + inner + ")" + code[close:]))
    if code.count("?") == 1:
        mux = swap_arms(code)
        if mux:
            found.append(("swap a mux arm", mux))
    for match in re.finditer(r"\b(\d+)'([bdh])([0-9a-fA-F_]+)", code):
        width, base, digits = match.groups()
        value = int(digits.replace("_", ""), {"b": 2, "d": 10, "h": 16}[base])
        if width != "1" and value:
            value &= value - 1
            text = {"b": format(value, "0%db" % len(digits)), "d": str(value),
                    "h": format(value, "0%dx" % len(digits))}[base]
            found.append(("drop a bit of a constant",
                          code[:match.start()] + "%s'%s%s" % (width, base, text)
                          + code[match.end():]))
    for match in re.finditer(r"\[([A-Za-z_]\w*|\d+)\]", code):
        index = match.group(1)
        shifted = str(int(index) + 1) if index.isdigit() else index + " + 1"
        found.append(("off-by-one on an index",
                      code[:match.start()] + "[" + shifted + "]" + code[match.end():]))
    return found


def swap_arms(code):
    question = code.index("?")
    depth = 0
    colon = end = None
    for index in range(question + 1, len(code)):
        char = code[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
            if depth < 0:
                end = index
                break
        elif depth == 0 and char == ":" and colon is None and code[index + 1:index + 2] != ":":
            colon = index
        elif depth == 0 and char in ";," and colon is not None:
            end = index
            break
    if colon is None or end is None:
        return None
    first, second = code[question + 1:colon].strip(), code[colon + 1:end].strip()
    if not first or not second or first == second:
        return None
    return code[:question + 1] + " " + second + " : " + first + code[end:]


def mutate(text):
    code = code_of(text.strip())
    rest = text.strip()[len(code):]
    if '"' in code:
        return []
    return [(name, new + rest) for name, new in faults(code)]


# TABLE
def read_table(path):
    if not path.exists():
        return []
    with path.open(newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(path, rows):
    path.parent.mkdir(parents=True, exist_ok=True)
    with path.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, COLUMNS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def shuf_pick(items, seed, label):
    """Pick one item with shuf, fed by a byte stream that depends only on the seed and label."""
    WORK.mkdir(parents=True, exist_ok=True)
    source = WORK / "random.bin"
    source.write_bytes(b"".join(hashlib.sha256(("%s/%s/%d" % (seed, label, block)).encode())
                                .digest() for block in range(4096)))
    result = subprocess.run(["shuf", "-n", "1", "--random-source", str(source)],
                            input="".join("%d\n" % index for index in range(len(items))),
                            capture_output=True, text=True, check=True)
    source.unlink()
    return items[int(result.stdout)]


# COMMANDS
def shares(sizes):
    """Largest remainder over the lines of logic, at least one per unit, split half control."""
    total = sum(sizes.values())
    exact = {unit: TOTAL * size / total for unit, size in sizes.items()}
    share = {unit: max(1, int(value)) for unit, value in exact.items()}
    by_remainder = sorted(UNITS, key=lambda unit: share[unit] - exact[unit])
    for index in range(TOTAL - sum(share.values())):
        share[by_remainder[index]] += 1
    split, extra_control = {}, True
    for unit in UNITS:
        half = share[unit] // 2
        odd = share[unit] % 2
        split[unit] = (half + (odd and extra_control), half + (odd and not extra_control))
        extra_control ^= bool(odd)
    return split


def count(_args):
    kinds = {unit: [kind for path in unit_files(unit) for _, _, kind in logic_lines(path)]
             for unit in UNITS}
    split = shares({unit: len(kinds[unit]) for unit in UNITS})
    print("unit         logic  control  datapath  share (control, datapath)")
    for unit in UNITS:
        print("%-12s %5d  %7d  %8d  %s" % (unit, len(kinds[unit]), kinds[unit].count("control"),
                                           kinds[unit].count("datapath"), split[unit]))
    print("total        %5d" % sum(len(k) for k in kinds.values()))


def draw(args):
    rows = read_table(args.table)
    test = args.test or TESTS.get(args.unit)
    if not test:
        sys.exit("no test known for %s: give --test" % args.unit)
    live = [row for row in rows if row["status"] not in GONE]
    taken = {(row["file"], row["line"]) for row in live}
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    candidates = {"control": [], "datapath": []}
    for path in unit_files(args.unit):
        relative = str(path.relative_to(ROOT))
        for number, text, kind in logic_lines(path):
            if kind and (relative, str(number)) not in taken and mutate(text):
                candidates[kind].append((relative, number, text))
    for kind, share in zip(("control", "datapath"), SHARES[args.unit]):
        missing = share - sum(row["unit"] == args.unit and row["kind"] == kind for row in live)
        for _ in range(missing):
            row_id = "M%02d" % next_id
            relative, number, text = shuf_pick(candidates[kind], args.seed, row_id + "/line")
            candidates[kind].remove((relative, number, text))
            options = mutate(text)
            operators = list(dict.fromkeys(name for name, _ in options))
            operator = shuf_pick(operators, args.seed, row_id + "/operator")
            new = shuf_pick([new for name, new in options if name == operator], args.seed,
                            row_id + "/place")
            rows.append(dict(id=row_id, unit=args.unit, file=relative, line=number, kind=kind,
                             operator=operator, old=text.strip(), new=new, test=test,
                             seed=args.seed, status="not run", note=""))
            next_id += 1
            print("%s %s:%d %s: %s" % (row_id, relative, number, operator, new))
    write_table(args.table, rows)


class Tokens:
    """Tokens of a make jobserver, with the one implicit token that a make client holds."""

    def __init__(self, jobs):
        found = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        self.path = None
        if jobs is None and found:
            self.fd = os.open(found.group(1), os.O_RDWR)
            self.makeflags = os.environ["MAKEFLAGS"]
            self.jobs = int((re.search(r"-j(\d+)", self.makeflags) or [0, 1])[1])
        else:
            self.jobs = jobs or len(os.sched_getaffinity(0))
            WORK.mkdir(parents=True, exist_ok=True)
            self.path = WORK / "jobserver"
            self.path.unlink(missing_ok=True)
            os.mkfifo(self.path)
            self.fd = os.open(self.path, os.O_RDWR)
            os.write(self.fd, b"+" * (self.jobs - 1))
            self.makeflags = " -j%d --jobserver-auth=fifo:%s" % (self.jobs, self.path)
        self.spare = True
        self.lock = threading.Lock()

    def acquire(self):
        with self.lock:
            if self.spare:
                self.spare = False
                return None
        return os.read(self.fd, 1)

    def release(self, token):
        if token is None:
            with self.lock:
                self.spare = True
        else:
            os.write(self.fd, token)

    def close(self):
        os.close(self.fd)
        if self.path:
            self.path.unlink()


def wait_timed(process, timeout):
    """Wait for a process started in a session of its own. Return its exit code, or None after a
    time-out, and the CPU seconds of the process and of every process it waited for."""
    expired = threading.Event()

    def stop():
        expired.set()
        os.killpg(process.pid, signal.SIGKILL)

    timer = threading.Timer(timeout, stop)
    timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    return (None if expired.is_set() else process.returncode), cpu


def run_test(tree, test, timeout, makeflags):
    """Run one test in a tree; return 'pass', 'fail', 'no build', 'timed out' or 'error', and the
    CPU seconds it took."""
    if not (tree / test.split()[0]).is_file():
        return "error", 0
    # A row builds as make test does. The top-level build takes the objects of the unchanged
    # generated files from the build of make test (TB_REFERENCE) and compiles the others at -O0.
    # The make below the test joins the jobserver of this script, so every row shares the same
    # cores.
    environment = dict(os.environ, MAKEFLAGS=makeflags, CCACHE_DIR=str(ROOT / "build" / "ccache"),
                       TB_REFERENCE=str(ROOT / "build" / "tb"))
    environment.pop("JOBS", None)
    with (tree / "mutant.log").open("w") as log:
        process = subprocess.Popen(["bash"] + test.split(), cwd=tree, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True,
                                   env=environment)
        code, cpu = wait_timed(process, timeout)
    if code is None:
        return "timed out", cpu
    if test.split()[0] == TOP_TESTS:
        return top_result(tree, tree / "mutant.log", code), cpu
    if code == 0:
        return "pass", cpu
    return ("fail" if unit_built(tree / "build") else "no build"), cpu


def unit_built(folder):
    """Each unit test script logs a Verilator build to <folder>.log and builds into <folder>."""
    builds = [log.with_suffix("") for log in folder.rglob("*.log")]
    if not builds:
        return False
    return all(build.is_dir() and any(entry.name.startswith("V") and entry.is_file()
                                      and os.access(entry, os.X_OK)
                                      for entry in build.iterdir()) for build in builds)


def top_result(tree, log, code):
    """Read the verdict lines of dv/run_tests.sh. A test listed as a known issue still counts."""
    verdicts = [line.split(None, 1) for line in log.read_text(errors="replace").splitlines()
                if line.startswith(("PASS ", "FAIL ", "KNOWN "))]
    failed = [rest for verdict, rest in verdicts if verdict != "PASS"]
    units = {rest.split()[0].split("/")[1] for rest in failed if rest.startswith("unit/")}
    if any("(no build" in rest for rest in failed) \
            or any(not unit_built(tree / "build" / "tb" / "unit" / unit) for unit in units):
        return "no build"
    if any("(time-out after" in rest for rest in failed):
        return "timed out"
    if any("(no result" in rest for rest in failed):
        return "error"
    if failed:
        return "fail"
    return "pass" if verdicts and code == 0 else "error"


def prove_equivalent(tree, row, gold, timeout):
    """Compare the mutated module with its original by eqy; return 'pass', 'fail' or 'error'."""
    top = Path(row["file"]).stem
    mutated = tree / row["file"]
    sources = [line.strip() for line in (tree / "rtl" / "awl.f").read_text().splitlines()
               if line.strip() and not line.startswith(("//", "#"))]
    setup = EQY_SETUP.get(row["id"], {})
    declared = re.findall(r"parameter\s+int\s+(\w+)", mutated.read_text())
    params = " ".join("-G %s=%d" % (name, FORMAL_SIZE[name]) for name in declared
                      if name in FORMAL_SIZE and setup.get("formal_size"))
    work = tree / "eqy"
    sections = []
    for side, own in (("gold", gold), ("gate", mutated)):
        files = " ".join(str(own) if source == row["file"] else str(tree / source)
                         for source in sources)
        sections.append("[%s]\nread_slang --keep-hierarchy -D SYNTHESIS --top %s %s %s\n"
                        "hierarchy -top %s\nblackbox =A:top %%n\nprep -top %s\n"
                        "memory_map\nopt_clean\n" % (side, top, params, files, top, top))
    unmatched = setup.get("unmatched", [])
    if unmatched:
        sections.append("[match %s]\n" % top + "".join(
            "gold-nomatch %s\ngate-nomatch %s\n" % (name, name) for name in unmatched))
    sections.append("[strategy sby]\nuse sby\ndepth 5\nengine smtbmc yices\n")
    config = work / (row["id"] + ".eqy")
    config.write_text("\n".join(sections))
    with (work / "eqy.log").open("w") as log:
        try:
            process = subprocess.Popen(["eqy", "-f", "-j", "2", "-d", str(work / "run"),
                                        str(config)], cwd=work, stdout=log,
                                       stderr=subprocess.STDOUT, start_new_session=True,
                                       env=dict(os.environ, TMPDIR="/tmp"))
        except OSError:
            return "error", 0
        code, cpu = wait_timed(process, timeout)
    text = (work / "eqy.log").read_text(errors="replace")
    if code == 0 and "DONE (PASS" in text:
        return "pass", cpu
    return ("fail" if code is not None and "DONE (FAIL" in text else "error"), cpu


def sources_digest(tree, row):
    """SHA-1 of what settles a recorded proof or survival of a row in a tree: the row's fault and
    eqy set-up, its original file, every package of the file list and the file of every module
    that the original file instantiates (which eqy reads as a black box)."""
    listed = [line.strip() for line in (tree / "rtl" / "awl.f").read_text().splitlines()
              if line.strip() and not line.startswith(("//", "#"))]
    instances = set(INSTANCE_RE.findall((tree / row["file"]).read_text()))
    names = {row["file"]} | {name for name in listed
                             if name.endswith("_pkg.sv") or Path(name).stem in instances}
    digest = hashlib.sha1(repr((row["line"], row["old"], row["new"],
                                EQY_SETUP.get(row["id"], {}))).encode())
    for name in sorted(names):
        digest.update(name.encode() + b"\0" + (tree / name).read_bytes() + b"\0")
    return digest.hexdigest()[:16]


def copy_tree(destination):
    shutil.rmtree(destination, ignore_errors=True)
    shutil.copytree(ROOT, destination, symlinks=True,
                    ignore=shutil.ignore_patterns(".git", "build", "obj_dir"))


def run(args):
    started = time.time()
    rows = read_table(args.table)
    selected = [row for row in rows if row["status"] not in GONE
                and (args.unit is None or row["unit"] == args.unit)
                and (not args.rows or row["id"] in args.rows)]
    if not selected:
        sys.exit("no mutants to run")

    # An equivalent row whose proof, or a waived row whose survival, was recorded on the same
    # sources is not built or run. A run of either could only end killed, equivalent or waived,
    # all of which pass, or fail to run, and the same sources built and ran before.
    def recorded(row):
        path = ROOT / row["file"]
        lines = path.read_text().splitlines()
        number = int(row["line"])
        if number > len(lines) or lines[number - 1].strip() != row["old"]:
            return None
        digest = sources_digest(ROOT, row)
        proof = PROOF_RE.search(row["note"])
        survival = SURVIVED_RE.search(row["note"])
        reason = re.sub(r"\s*\[.*", "", row["note"])
        if args.reuse_proofs and row["status"] == "equivalent" and row["note"].startswith(
                EQUIVALENT) and proof and proof.groups() == ("sources", digest):
            return "reused, sources %s unchanged since the proof; %s" % (digest, reason)
        if args.reuse_waivers and row["status"] == "survived" and row["note"].startswith(
                WAIVED) and survival and survival.groups() == ("sources", digest):
            return "reused, sources %s unchanged since it survived; %s" % (digest, reason)
        return None

    reused = {row["id"]: recorded(row) for row in selected}
    waivers = [row for row in rows if row["note"].startswith(WAIVED)]
    if len(waivers) > 2:
        sys.exit("more than two waivers")

    # The unchanged tree must pass every test first, or a kill means nothing. After a passing
    # make test, which runs every test a row names, the baseline runs can be skipped, as long as
    # no named test is a listed known issue.
    # A known-issue line names a top-level run by test, seed and configuration, or a unit
    # configuration (unit/tagpipe/small), which a row may name whole (unit/tagpipe).
    if args.skip_baseline:
        known = [line.split(":", 1)[0].split() for line in KNOWN.read_text().splitlines()
                 if line.strip() and not line.startswith("#")]
        for row in selected:
            listed = [" ".join(key) for key in known for test in row["test"].split()[1:]
                      if key and (key[0] == test or key[0].startswith(test + "/"))]
            if listed:
                sys.exit("%s names known issues (%s): run its baseline" % (row["id"],
                                                                          ", ".join(listed)))

    # One make jobserver serves every row: that of a calling make when JOBS and --jobs are not
    # given, else one of our own. A row holds one token while it runs, and the builds and runs
    # below it take further tokens as they come free.
    tokens = Tokens(args.jobs)

    def with_token(tree, test):
        token = tokens.acquire()
        (tree / "started").touch()
        try:
            return run_test(tree, test, args.timeout, tokens.makeflags)
        finally:
            tokens.release(token)

    def baseline(test):
        tree = WORK / ("baseline-" + hashlib.sha1(test.encode()).hexdigest()[:8])
        copy_tree(tree)
        return test, tree, with_token(tree, test)[0]

    with ThreadPoolExecutor(max_workers=tokens.jobs) as pool:
        tests = [] if args.skip_baseline else sorted({row["test"] for row in selected
                                                      if not reused[row["id"]]})
        for test, tree, result in pool.map(baseline, tests):
            if result != "pass":
                sys.exit("baseline %s: %s (see %s)" % (test, result, tree / "mutant.log"))

    lock = threading.Lock()
    row_cpu = {}
    dropped = []

    def one(row):
        status_note = ""
        took = cpu = 0
        if reused[row["id"]]:
            with lock:
                row_cpu[row["id"]] = 0
                print("%s %s %s:%s %s (%s)" % (row["id"], row["status"], row["file"],
                                                row["line"], row["operator"], reused[row["id"]]),
                      flush=True)
            return
        tree = WORK / row["id"]
        copy_tree(tree)
        path = tree / row["file"]
        lines = path.read_text().splitlines(keepends=True)
        number = int(row["line"])
        if number > len(lines) or lines[number - 1].strip() != row["old"]:
            status = "line gone"
        else:
            # The original file is kept beside the copy for the equivalence proof.
            digest = sources_digest(tree, row)
            gold = tree / "eqy" / path.name
            gold.parent.mkdir(parents=True, exist_ok=True)
            shutil.copyfile(path, gold)
            text = lines[number - 1]
            lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"] + "\n"
            path.write_text("".join(lines))
            result, cpu = with_token(tree, row["test"])
            took = time.time() - (tree / "started").stat().st_mtime
            status = {"pass": "survived", "fail": "killed"}.get(result, result)
            # A top-level build names the generated files that it compiled afresh at -O0, and
            # the compiles that missed the compiler cache.
            for log in sorted((tree / "build" / "tb").glob("*/build.log")):
                text = log.read_text(errors="replace")
                fresh = re.search(r"^build_top: (\d+) of (\d+) files differ", text, re.MULTILINE)
                missed = re.search(r"^build_top: (\d+) of (\d+) compiles missed", text,
                                   re.MULTILINE)
                if fresh:
                    status_note += ", %s: %s of %s files compiled at -O0" % (
                        log.parent.name, fresh.group(1), fresh.group(2))
                if missed:
                    status_note += ", %s of %s compiles missed the cache" % missed.groups()
            if status == "killed" and row["test"].startswith(TOP_TESTS):
                status_note += ", by " + ", ".join(
                    " ".join(line.split()[1:7]) for line in
                    (tree / "mutant.log").read_text(errors="replace").splitlines()
                    if line.startswith(("FAIL ", "KNOWN ")))
            if status == "survived" and row["note"].startswith(EQUIVALENT):
                # The digest of the sources goes with a passing proof, for --reuse-proofs.
                proof, proof_cpu = prove_equivalent(tree, row, gold, args.timeout)
                cpu += proof_cpu
                status = {"pass": "equivalent", "fail": "survived"}.get(proof, proof)
                if status == "equivalent":
                    row["note"] = PROOF_RE.sub("", row["note"]).rstrip() + \
                        " [proved on sources %s]" % digest
            if row["note"].startswith(WAIVED):
                row["note"] = SURVIVED_RE.sub("", row["note"]).rstrip()
                if status == "survived":
                    row["note"] += " [survived on sources %s]" % digest
        with lock:
            # A live row that leaves the count fails the run until it is re-pointed or replaced.
            if status in GONE:
                dropped.append(row["id"])
            row["status"] = status
            row_cpu[row["id"]] = cpu
            print("%s %s %s:%s %s (%d s, %d CPU s)%s" % (row["id"], status, row["file"],
                                                        row["line"], row["operator"], took, cpu,
                                                        status_note), flush=True)
            write_table(args.table, rows)
        if status in ("killed", "equivalent", "no build", "line gone"):
            shutil.rmtree(tree, ignore_errors=True)

    # Rows with a top-level build go last. Each waits until no build of make test in this tree is
    # running for a configuration that its tests use (a make running both), so that it finds the
    # objects of that build complete.
    test_configs = {}
    for line in (ROOT / "dv" / "tests" / "list.txt").read_text().splitlines():
        fields = line.split()
        if len(fields) >= 3 and not fields[0].startswith("#"):
            test_configs.setdefault(fields[0], set()).add(fields[2])

    def ordered(row):
        if reused[row["id"]]:
            one(row)
            return
        for name in row["test"].split()[1:]:
            for config in sorted(test_configs.get(name, ())):
                lock = ROOT / "build" / "tb" / (config + ".lock")
                if lock.exists():
                    with lock.open() as held:
                        fcntl.flock(held, fcntl.LOCK_SH)
        one(row)

    order = sorted(selected, key=lambda row: not all(name.startswith("unit/")
                                                      for name in row["test"].split()[1:]))
    with ThreadPoolExecutor(max_workers=tokens.jobs) as pool:
        list(pool.map(ordered, order))
    tokens.close()

    counts = {}
    for row in selected:
        counts[row["status"]] = counts.get(row["status"], 0) + 1
    failing = [row for row in selected if row["status"] in ("timed out", "error")
               or (row["status"] == "survived" and not row["note"].startswith(WAIVED))]
    waived = sum(row["status"] == "survived" and row["note"].startswith(WAIVED) for row in selected)
    print("mutants: %d rows, %d of them reused without a run, %s, %d waived, %d failing, "
          "%.1f CPU minutes, %.1f minutes elapsed" % (
              len(selected), sum(bool(reason) for reason in reused.values()),
              ", ".join("%d %s" % (n, s) for s, n in sorted(counts.items())), waived,
              len(failing), sum(row_cpu.values()) / 60, (time.time() - started) / 60))
    if dropped:
        print("mutants: %s left the count (line gone or no build): re-point or replace them"
              % " ".join(sorted(dropped)))
    return 1 if failing or dropped else 0


def main():
    parser = argparse.ArgumentParser(description="One-line RTL faults: draw, count and run.")
    parser.add_argument("--table", type=Path, default=TABLE)
    commands = parser.add_subparsers(dest="command", required=True)
    commands.add_parser("count")
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--unit", choices=UNITS, required=True)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--test")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--unit", choices=UNITS)
    run_parser.add_argument("--timeout", type=int, default=3600)
    run_parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS") or 0) or None,
                            help="default: JOBS, else a calling make's jobs, else one per core")
    run_parser.add_argument("--rows", nargs="+", metavar="ID")
    run_parser.add_argument("--skip-baseline", action="store_true",
                            help="only after a passing make test")
    run_parser.add_argument("--reuse-proofs", action="store_true",
                            help="keep a recorded equivalence proof whose file is unchanged, "
                            "without running the row")
    run_parser.add_argument("--reuse-waivers", action="store_true",
                            help="keep the recorded survival of a waived row whose file is "
                            "unchanged, without running the row")
    args = parser.parse_args()
    args.table = args.table.resolve()
    return {"count": count, "draw": draw, "run": run}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
