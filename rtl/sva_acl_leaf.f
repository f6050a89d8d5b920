rtl/sva/uaru_acl_leaf_sva.sv
