rtl/sva/uaru_buddy_alloc_sva.sv
rtl/sva/uaru_reclaim_queue_sva.sv
rtl/sva/uaru_route_engine_sva.sv
