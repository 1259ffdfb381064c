import pytest

from test_model_helpers import CheckFailure


def pytest_configure(config):
    config.addinivalue_line(
        "markers", "target: measures a figure of the customer's requirements (make target runs)"
    )


# NAMED CHECKS
# The test runner waives a failure only if every failure of the session is
# a named check on the known-issue list, so the total is printed as well.
@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_makereport(item, call):
    outcome = yield
    report = outcome.get_result()
    if report.failed and call.excinfo is not None and isinstance(call.excinfo.value, CheckFailure):
        report.check_id = "%s check=%s" % (item.nodeid, call.excinfo.value.name)


def pytest_terminal_summary(terminalreporter):
    failed = terminalreporter.stats.get("failed", []) + terminalreporter.stats.get("error", [])
    if not failed:
        return
    for report in failed:
        if hasattr(report, "check_id"):
            terminalreporter.write_line("CHECK-FAIL " + report.check_id)
    terminalreporter.write_line("FAILURES %d" % len(failed))
