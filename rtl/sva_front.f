rtl/sva/uaru_key_intake_sva.sv
rtl/sva/uaru_nexthop_sva.sv
rtl/sva/uaru_result_out_sva.sv
