rtl/acl/uaru_acl_walk_pkg.sv
rtl/acl/uaru_acl_walk_level.sv
rtl/acl/uaru_acl_walk.sv
rtl/acl/uaru_acl_cmd_check.sv
rtl/acl/uaru_acl_cmd.sv
