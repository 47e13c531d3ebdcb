#!/usr/bin/env python3
"""Check that the names in the test columns of the documents exist.

Each finding of doc/design_review.rst names in its last column the tests
of dv/tests.list (the tests of make test) or the make targets that cover it,
and a finding that names none fails. The README's measured results name
tests in parentheses after their make target. Every such name must be a
test of dv/tests.list or dv/capacity.list, a test that the Makefile
generates, a design that a make target runs, or a make target.

The release named under the titles of the README and the interface
specification must equal the VERSION reset value of the RTL, the register
map and the register header.
"""

import re
import sys
from pathlib import Path

from run_tests import read_list

ROOT = Path(__file__).resolve().parent.parent


def list_names(path):
    return {entry["name"] for entry in read_list(ROOT / path)}


def make_targets():
    text = (ROOT / "Makefile").read_text()
    return set(re.findall(r"^([A-Za-z][\w-]*):", text, re.M))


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


# release as text (major.minor) or as the VERSION value (major and minor halves)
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
        if len(found) != 1:
            errors.append(f"{path}: {len(found)} release lines, expected one")
            continue
        releases[path] = tuple(int(part, base) for part in found[0])
    if len(set(releases.values())) > 1:
        named = ", ".join(f"{path} {major}.{minor}" for path, (major, minor) in releases.items())
        errors.append(f"release numbers differ: {named}")
    return errors


def main():
    make_test = list_names("dv/tests.list")
    tests = make_test | list_names("dv/capacity.list")
    targets = make_targets()
    errors = []

    rows, malformed = review_names()
    if len(rows) < 10:
        errors.append(f"design_review.rst: only {len(rows)} finding rows parsed")
    for finding in malformed:
        errors.append(f"finding {finding}: not five columns")
    checked = 0
    for finding, cover in rows:
        if not re.search(r"make [\w-]+|\b[a-z][a-z0-9]*_[\w]+\b", cover):
            errors.append(f"finding {finding}: names no test or make target")
        for target in re.findall(r"make ([\w-]+)", cover):
            checked += 1
            if target not in targets:
                errors.append(f"finding {finding}: no make target {target}")
        cover = re.sub(r"Murphi \w+ model make [\w-]+", "", cover)
        for name in re.findall(r"\b[a-z][a-z0-9]*_[\w]+\b", cover):
            checked += 1
            if name not in make_test:
                errors.append(f"finding {finding}: {name} is not in dv/tests.list")
        cover = re.sub(r"\([^()]*\)", "", cover)
        rest = re.sub(r"\b[a-z][a-z0-9]*_[\w]+\b|make [\w-]+|Murphi \w+ model|\band\b|[,\s]", "", cover)
        if rest:
            errors.append(f"finding {finding}: unparsed text '{rest}'")

    makefile = (ROOT / "Makefile").read_text()
    readme = (ROOT / "README.md").read_text()
    section = readme.split("## Measured results", 1)[1].split("## Known issues", 1)[0]
    for row in section.splitlines():
        if not row.startswith("| ") or row.startswith("| Figure") or row.startswith("|---"):
            continue
        cells = [c.strip() for c in row.strip("|").split("|")]
        by = cells[-1]
        found = re.findall(r"`make ([\w-]+)", by)
        if not found:
            errors.append(f"README row '{cells[0][:40]}': no make target")
        for target in found:
            checked += 1
            if target not in targets:
                errors.append(f"README row '{cells[0][:40]}': no make target {target}")
        for group in re.findall(r"\(([^()]*)\)", by):
            for name in re.findall(r"\b[a-z][a-z0-9]*_[\w]+\b", group):
                checked += 1
                generated = name.startswith("top_smoke_netlist_")
                design = re.search(rf"\b{name}\b", makefile) is not None
                if name not in tests and not generated and not design:
                    errors.append(f"README row '{cells[0][:40]}': {name} is not a test")

    checked += len(RELEASE_SOURCES)
    errors += release_errors()

    for error in errors:
        print(error)
    print(f"document names: {checked} checked, {len(errors)} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
