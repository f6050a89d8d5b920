rtl/lookup/uaru_crc32.sv
rtl/lookup/uaru_key_intake.sv
rtl/lookup/uaru_nexthop.sv
rtl/lookup/uaru_result_out.sv
