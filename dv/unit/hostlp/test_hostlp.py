from hostlp_runner import run

SMALL = ["lookups_match_model", "maintenance_reads_and_updates", "long_prefix_errors_repaired",
         "long_prefix_repair_waits_for_commit", "host_errors",
         "reset_in_traffic"]


def test_hostlp_small():
    run("small", testcase=SMALL)


def test_hostlp_full():
    run("full", testcase="lookups_match_model")
