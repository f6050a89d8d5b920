rtl/update/uaru_route_pkg.sv
rtl/update/uaru_buddy_alloc.sv
rtl/update/uaru_reclaim_queue.sv
rtl/update/uaru_route_walk.sv
rtl/update/uaru_route_copy.sv
rtl/update/uaru_route_plan.sv
rtl/update/uaru_route_control.sv
rtl/update/uaru_route_dispatch.sv
rtl/update/uaru_route_host.sv
rtl/update/uaru_route_lp.sv
rtl/update/uaru_route_engine.sv
