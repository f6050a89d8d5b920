rtl/sva/uaru_cmd_parser_sva.sv
rtl/sva/uaru_cmd_sequencer_sva.sv
rtl/sva/uaru_table_writer_sva.sv
rtl/sva/uaru_cpl_status_sva.sv
rtl/sva/uaru_cpl_stream_sva.sv
rtl/sva/uaru_csr_block_sva.sv
rtl/sva/uaru_host_if_sva.sv
