from hostlp_runner import run


def test_hostlp_small():
    run("small")


def test_hostlp_full():
    run("full", testcase="lookups_match_model")
