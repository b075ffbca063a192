# =============================================================================
# conftest.py : known issues marked as expected failures
# =============================================================================

from pathlib import Path

import pytest

KNOWN_ISSUES = Path(__file__).parent / "known_issues.txt"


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
