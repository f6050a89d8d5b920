rtl/sva/uaru_counter_bank_sva.sv
