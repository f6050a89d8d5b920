from runner import run_top


def test_smoke_small():
    run_top("small", "cocotb_top_traffic", "test_smoke")


def test_line_rate_small():
    run_top("small", "cocotb_top_traffic", "test_line_rate")


def test_route_changes_small():
    run_top("small", "cocotb_top_traffic", "test_route_changes")


def test_line_rate():
    run_top("full", "cocotb_top_traffic", "test_line_rate")


def test_route_changes():
    run_top("full", "cocotb_top_traffic", "test_route_changes")
