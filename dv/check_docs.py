#!/usr/bin/env python3
# =============================================================================
# check_docs.py : test names and release of the documents
# =============================================================================
"""Check that the names in the test columns of the documents exist.

Each finding of doc/design_review.rst names in its last column the tests
of dv/tests.list (the tests of make test) or the make targets that cover it,
and a finding that names none fails. A part of that column after a
semicolon may instead state a case that no test checks, ending in "not
checked" and an optional reason in parentheses; such a part names no test.
A finding that no test checks at all says "not checked" and its reason
alone.
A finding that names a test of dv/known_failures.list must say right after
the name, in parentheses beginning with "fails", that the test fails. The README's measured results name
tests in parentheses after their make target. Every such name must be a
test of dv/tests.list or dv/capacity.list, a test that the Makefile
generates, a design that a make target runs, or a make target.

Everywhere else in the README and in doc/*.rst, a word that looks like a test
name must be a test of the lists or one that the Makefile generates. A word
looks like a test name when it begins with top_, contains _unit or a _seed
number, or shares its first two parts with a listed test, unless it is the
name of a unit. The Makefile generates <test>_netlist_<design> for a test of
dv/tests.list (top_smoke_netlist_bw_ecmp) and the designs that make
netlist-unit and make netlist-parts can take, the units of bw_top and the
names of SYNTH_UNITS, PNR_UNITS and PNR_SUBMODULES, an indexed entry under
its run name (bw_lpm_pnr_node_4).

Section 4 of doc/verification.rst has a row for every test of both lists,
and the README's known issues name every test of dv/known_failures.list.

The release named under the titles of the README and the interface
specification, where one is named, must equal the VERSION reset value of
the RTL, the register map and the register header.
"""

import re
import sys
from pathlib import Path

from run_tests import read_known, read_list

ROOT = Path(__file__).resolve().parent.parent

# Designs that <test>_netlist_<design> may name
NETLIST_VARIABLES = ("SYNTH_UNITS", "PNR_UNITS", "PNR_SUBMODULES")

# A lower-case word with underscores, not part of a path or a file name
WORD = re.compile(r"(?<![\w/.$-])[a-z][a-z0-9]*(?:_[a-z0-9]+)+(?![\w/]|\.\w)")


def list_names(path):
    return {entry["name"] for entry in read_list(ROOT / path)}


# -----------------------------------------------------------------------------
# Makefile
# -----------------------------------------------------------------------------


class Makefile:
    """Targets, variables and generated test names of the Makefile, with its
    comments left out."""

    def __init__(self):
        lines = []
        for line in (ROOT / "Makefile").read_text().replace("\\\n", " ").splitlines():
            if line.lstrip().startswith("#"):
                continue
            if not line.startswith("\t"):
                line = line.split("#", 1)[0]
            lines.append(line)
        self.text = "\n".join(lines)
        self.targets = set(re.findall(r"^([A-Za-z][\w-]*):(?!=)", self.text, re.M))
        self.variables = {
            name: value.split()
            for name, value in re.findall(r"^([A-Z][A-Z0-9_]*)\s*[:?+]?=(.*)$", self.text, re.M)
        }
        # tests written into a list by a recipe, as prefix and variable; a
        # prefix may begin with a variable that names a test of dv/tests.list
        self.generators = re.findall(
            r'echo "((?:\$\([A-Z][A-Z0-9_]*\))?[a-z0-9_]*_)\$\(([A-Z][A-Z0-9_]*)\) ', self.text)

    def values(self, *names):
        return {word for name in names for word in self.variables.get(name, [])}

    def designs(self):
        """Design names given as values of variables."""
        return {word for words in self.variables.values() for word in words if re.fullmatch(r"bw_\w+", word)}

    def words(self):
        return self.targets | set(self.variables) | self.designs()


def top_tests():
    """Tests of dv/tests.list that run the bw_top testbench."""
    return {entry["name"] for entry in read_list(ROOT / "dv/tests.list") if entry["top"] == "tb_top"}


def top_units():
    """Modules instantiated in bw_top, less the wrappers of rtl/infra/."""
    infra = set(re.findall(r"^rtl/infra/(\w+)\.sv$", (ROOT / "rtl/bw_top.f").read_text(), re.M))
    text = (ROOT / "rtl/top/bw_top.sv").read_text()
    return set(re.findall(r"^\s*(bw_\w+)\s*(?:#\s*\(|\w+\s*\()", text, re.M)) - infra


# -----------------------------------------------------------------------------
# Test names
# -----------------------------------------------------------------------------


class TestNames:
    def __init__(self, makefile):
        self.make_test = list_names("dv/tests.list")
        self.capacity = list_names("dv/capacity.list")
        self.tests = self.make_test | self.capacity
        self.families = {"_".join(name.split("_")[:2]) for name in self.tests}
        self.netlist_designs = {name.replace(":", "_") for name in makefile.values(*NETLIST_VARIABLES)} | top_units()
        self.generators = [
            (re.sub(r"^\$\([A-Z][A-Z0-9_]*\)", name, prefix), variable)
            for prefix, variable in makefile.generators
            for name in (sorted(top_tests()) if prefix.startswith("$(") else [""])
        ]
        self.units = {name[3:] for name in self.netlist_designs | makefile.designs() if name.startswith("bw_")}

    def looks_like_test(self, word):
        if word in self.tests:
            return True
        if word in self.units:
            return False
        return (
            word.startswith("top_")
            or re.search(r"_unit(_|$)|_seed\d+(_|$)", word) is not None
            or "_".join(word.split("_")[:2]) in self.families
        )

    def problem(self, word, kinds="a test"):
        """None for a listed or generated test, else what is wrong."""
        if word in self.tests:
            return None
        for prefix, variable in self.generators:
            if word.startswith(prefix):
                design = word[len(prefix):]
                if variable == "NETLIST_UNIT" and design not in self.netlist_designs:
                    return f"{word} names no unit or design of the Makefile ({design})"
                return None
        return f"{word} is not {kinds}"


def prose_errors(names):
    """Test names anywhere in the README and doc/*.rst."""
    errors = []
    checked = 0
    paths = [ROOT / "README.md"] + sorted((ROOT / "doc").glob("*.rst"))
    for path in paths:
        for number, line in enumerate(path.read_text().splitlines(), 1):
            for word in WORD.findall(line):
                if not names.looks_like_test(word):
                    continue
                checked += 1
                problem = names.problem(word)
                if problem:
                    errors.append(f"{path.relative_to(ROOT)} line {number}: {problem}")
    return checked, errors


def section(text, number):
    """Body of a numbered top-level section of a reStructuredText document."""
    match = re.search(rf"^{number}\. [^\n]*\n=+\n(.*?)(?=^\d+\. [^\n]*\n=+\n|\Z)", text, re.M | re.S)
    return match.group(1) if match else ""


def table_first_column(text):
    """First-column entries of the simple tables in text."""
    entries = []
    border = re.compile(r"^=+(?: +=+)+ *$")
    lines = text.splitlines()
    index = 0
    while index < len(lines):
        if not border.match(lines[index]):
            index += 1
            continue
        width = len(lines[index].split(" ", 1)[0])
        index += 1
        # header, its border, then rows up to the closing border
        while index < len(lines) and not border.match(lines[index]):
            index += 1
        index += 1
        while index < len(lines) and not border.match(lines[index]):
            entry = lines[index][:width].strip()
            if entry:
                entries.append(entry)
            index += 1
        index += 1
    return entries


def plan_errors(names):
    """Every test of both lists has a row in the test plan."""
    text = section((ROOT / "doc/verification.rst").read_text(), 4)
    rows = set(table_first_column(text))
    if len(rows) < 10:
        return 0, [f"verification.rst section 4: only {len(rows)} test rows parsed"]
    errors = [f"verification.rst section 4: no row for {name}" for name in sorted(names.tests - rows)]
    return len(names.tests), errors


def known_issue_errors(names):
    """Every known failure is named in the README's known issues."""
    readme = (ROOT / "README.md").read_text()
    issues = readme.split("## Known issues", 1)[1].split("\n## ", 1)[0]
    errors = []
    known = read_known()
    for name in sorted(known):
        if name not in names.make_test:
            errors.append(f"dv/known_failures.list: {name} is not in dv/tests.list")
        if not re.search(rf"(?<![\w-]){re.escape(name)}(?![\w-])", issues):
            errors.append(f"README known issues: no entry for {name} of dv/known_failures.list")
    return len(known), errors


# -----------------------------------------------------------------------------
# Design review and measured results
# -----------------------------------------------------------------------------


def review_names():
    """(finding, cover) pairs of the findings table, and its malformed rows."""
    rows = []
    malformed = []
    text = (ROOT / "doc/design_review.rst").read_text()
    for block in re.split(r"\n   \* - ", text)[1:]:
        items = re.split(r"\n     - ", block)
        if not items[0].strip().isdigit():
            continue
        if len(items) != 5:
            malformed.append(items[0].strip())
            continue
        cover = " ".join(items[4].split())
        cover = re.sub(r"\(``make\s+([\w-]+)``\)", r"make \1", cover)
        rows.append((items[0].strip(), cover))
    return rows, malformed


# A stated gap: "<case>: not checked (<reason>)", after a semicolon
REVIEW_GAP = re.compile(r"^[^;()]*: not checked(?: \([^()]*\))?$")
TEST_WORD = re.compile(r"\b[a-z][a-z0-9]*_[\w]+\b")


def review_errors(names, targets):
    errors = []
    checked = 0
    rows, malformed = review_names()
    known = read_known()
    if len(rows) < 10:
        errors.append(f"design_review.rst: only {len(rows)} finding rows parsed")
    for finding in malformed:
        errors.append(f"finding {finding}: not five columns")
    for finding, cover in rows:
        parts = [part.strip() for part in cover.split(";")]
        cover = parts[0]
        if re.fullmatch(r"not checked(?: \([^()]*\))?", cover):
            checked += 1
            if TEST_WORD.search(cover) or len(parts) > 1:
                errors.append(f"finding {finding}: 'not checked' with a test name or more parts")
            continue
        for gap in parts[1:]:
            checked += 1
            if not REVIEW_GAP.match(gap):
                errors.append(f"finding {finding}: '{gap}' is not '<case>: not checked (<reason>)'")
            elif TEST_WORD.search(gap):
                errors.append(f"finding {finding}: the unchecked case '{gap}' names a test")
        for name in sorted(known):
            if re.search(rf"(?<![\w-]){re.escape(name)}(?![\w-])", cover):
                checked += 1
                if not re.search(rf"(?<![\w-]){re.escape(name)} \(fails\b", cover):
                    errors.append(f"finding {finding}: {name} is a known failure, and the row "
                                  "does not say that it fails")
        if not re.search(r"make [\w-]+|\b[a-z][a-z0-9]*_[\w]+\b", cover):
            errors.append(f"finding {finding}: names no test or make target")
        for target in re.findall(r"make ([\w-]+)", cover):
            checked += 1
            if target not in targets:
                errors.append(f"finding {finding}: no make target {target}")
        cover = re.sub(r"Murphi \w+ model make [\w-]+", "", cover)
        for name in re.findall(r"\b[a-z][a-z0-9]*_[\w]+\b", cover):
            checked += 1
            if name not in names.make_test:
                errors.append(f"finding {finding}: {name} is not in dv/tests.list")
        cover = re.sub(r"\([^()]*\)", "", cover)
        rest = re.sub(r"\b[a-z][a-z0-9]*_[\w]+\b|make [\w-]+|Murphi \w+ model|\band\b|[,\s]", "", cover)
        if rest:
            errors.append(f"finding {finding}: unparsed text '{rest}'")
    return checked, errors


def results_errors(names, makefile):
    errors = []
    checked = 0
    readme = (ROOT / "README.md").read_text()
    make_words = makefile.words()
    results = readme.split("## Measured results", 1)[1].split("## Known issues", 1)[0]
    for row in results.splitlines():
        if not row.startswith("| ") or row.startswith("| Figure") or row.startswith("|---"):
            continue
        cells = [c.strip() for c in row.strip("|").split("|")]
        by = cells[-1]
        label = f"README row '{cells[0][:40]}'"
        found = re.findall(r"`make ([\w-]+)", by)
        if not found:
            errors.append(f"{label}: no make target")
        for target in found:
            checked += 1
            if target not in makefile.targets:
                errors.append(f"{label}: no make target {target}")
        for group in re.findall(r"\(([^()]*)\)", by):
            for name in re.findall(r"\b[a-z][a-z0-9]*_[\w]+\b", group):
                checked += 1
                if name in make_words:
                    continue
                problem = names.problem(name, "a test, make target or design of the Makefile")
                if problem:
                    errors.append(f"{label}: {problem}")
    return checked, errors


# -----------------------------------------------------------------------------
# Release
# -----------------------------------------------------------------------------

# release as text (major.minor) or as the VERSION value (major and minor halves)
# The README and the interface specification name a release only once it is
# made, so a missing line is allowed there.
RELEASE_OPTIONAL = {"README.md", "doc/interface.rst"}
RELEASE_SOURCES = [
    ("README.md", r"^Release (\d+)\.(\d+)$", 10),
    ("doc/interface.rst", r"^:Release: (\d+)\.(\d+)$", 10),
    ("doc/registers.rst", r"^0x004 +VERSION +RO +0x([0-9A-Fa-f]{4})([0-9A-Fa-f]{4}) ", 16),
    ("sw/bw_regs.h", r"^#define BW_VERSION_VALUE +0x([0-9A-Fa-f]{4})([0-9A-Fa-f]{4})u", 16),
    ("rtl/csr_stats/bw_csr_stats.sv", r"VERSION_VALUE = 32'h([0-9A-Fa-f]{4})_([0-9A-Fa-f]{4});", 16),
]


def release_errors():
    releases = {}
    errors = []
    for path, pattern, base in RELEASE_SOURCES:
        found = re.findall(pattern, (ROOT / path).read_text(), re.M)
        if not found and path in RELEASE_OPTIONAL:
            continue
        if len(found) != 1:
            errors.append(f"{path}: {len(found)} release lines, expected one")
            continue
        releases[path] = tuple(int(part, base) for part in found[0])
    if len(set(releases.values())) > 1:
        named = ", ".join(f"{path} {major}.{minor}" for path, (major, minor) in releases.items())
        errors.append(f"release numbers differ: {named}")
    return len(RELEASE_SOURCES), errors


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------


def main():
    makefile = Makefile()
    names = TestNames(makefile)
    if not makefile.generators or not names.netlist_designs:
        print("Makefile: no generated test or netlist design parsed")
        return 1

    checked = 0
    errors = []
    for count, found in (
        review_errors(names, makefile.targets),
        results_errors(names, makefile),
        prose_errors(names),
        plan_errors(names),
        known_issue_errors(names),
        release_errors(),
    ):
        checked += count
        errors += found

    for error in errors:
        print(error)
    print(f"document names: {checked} checked, {len(errors)} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
