rtl/acl/uaru_acl_leaf_pkg.sv
rtl/acl/uaru_acl_leaf_lane.sv
rtl/acl/uaru_acl_leaf_select.sv
rtl/acl/uaru_acl_leaf.sv
