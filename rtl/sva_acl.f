rtl/sva/uaru_acl_walk_level_sva.sv
rtl/sva/uaru_acl_cmd_sva.sv
