rtl/scrub/uaru_scrub.sv
rtl/scrub/uaru_mem_inject.sv
