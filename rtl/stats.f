rtl/stats/uaru_ecc_ram_2p.sv
rtl/stats/uaru_counter_bank.sv
rtl/stats/uaru_stats.sv
rtl/stats/uaru_counter_exec.sv
