rtl/sva/uaru_fifo_sva.sv
rtl/sva/uaru_ecc_ram_sva.sv
