rtl/sva/uaru_scrub_sva.sv
rtl/sva/uaru_scrub_order_sva.sv
rtl/sva/uaru_mem_inject_sva.sv
