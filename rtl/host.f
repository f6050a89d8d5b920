rtl/host/uaru_cmd_parser.sv
rtl/host/uaru_cmd_sequencer.sv
rtl/host/uaru_table_writer.sv
rtl/host/uaru_cpl_stream.sv
rtl/host/uaru_csr_block.sv
rtl/host/uaru_host_if.sv
