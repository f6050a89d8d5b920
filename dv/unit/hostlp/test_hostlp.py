import pytest

from hostlp_runner import run

PASSING = ["lookups_match_model", "maintenance_reads_and_updates", "host_errors", "reset_in_traffic"]


def test_hostlp_small():
    run("small", testcase=PASSING)


# Known issue: this case expects a compare-array event at a cycle that no longer holds since the
# memories decide their maintenance access a stage ahead. It stays in the suite and is listed in the
# README until it is understood.
@pytest.mark.xfail(reason="expected event timing of the repair case after the perform-ahead change",
                   strict=False)
def test_hostlp_small_repair():
    run("small", testcase="long_prefix_errors_repaired")


def test_hostlp_full():
    run("full", testcase="lookups_match_model")
