`verilator_config
// Only the ports of the top are reached from Python. Keeping the rest private lets the
// simulator model be optimized, so it builds and runs several times faster than with
// every signal public.
public_flat_rw -module "uaru_top" -var "*"
