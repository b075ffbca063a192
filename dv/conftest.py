# =============================================================================
# conftest.py : shared options and known issues as expected failures
# =============================================================================

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
KNOWN_ISSUES = HERE / "known_issues.txt"

if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

import sim_options  # noqa: E402


def pytest_report_header(config):
    coverage = "on" if sim_options.coverage_enabled() else "off"
    return f"random initial state seed {sim_options.seed()}, coverage {coverage}"


def _load_known_issues():
    issues = {}
    if KNOWN_ISSUES.exists():
        for line in KNOWN_ISSUES.read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            test_id, _, reason = line.partition(" ")
            issues[test_id] = reason.strip() or "known issue"
    return issues


def pytest_collection_modifyitems(config, items):
    issues = _load_known_issues()
    for item in items:
        for test_id, reason in issues.items():
            if item.nodeid.endswith(test_id):
                item.add_marker(pytest.mark.xfail(reason=reason, strict=False))
