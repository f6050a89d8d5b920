rtl/sva/uaru_maint_arbiter_sva.sv
rtl/sva/uaru_init_engine_sva.sv
rtl/sva/uaru_error_queue_sva.sv
rtl/sva/uaru_maint_order_sva.sv
rtl/sva/uaru_error_log_sva.sv
