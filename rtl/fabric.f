rtl/fabric/uaru_maint_arbiter.sv
rtl/fabric/uaru_init_engine.sv
rtl/fabric/uaru_error_queue.sv
rtl/fabric/uaru_error_log.sv
rtl/fabric/uaru_fabric.sv
