`verilator_config
// Only the ports of the top are reached from Python. Keeping the rest private lets the
// simulator model be optimized, so it builds and runs several times faster than with
// every signal public.
public_flat_rw -module "uaru_top" -var "*"
// The one exception is the intake's key number register, which a test loads to start the
// numbering just below 2^32
public_flat_rw -module "uaru_key_intake" -var "slot_s1"
