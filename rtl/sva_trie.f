rtl/sva/uaru_trie_level_sva.sv
rtl/sva/uaru_route_result_sva.sv
rtl/sva/uaru_route_lookup_sva.sv
rtl/sva/uaru_host_table_sva.sv
rtl/sva/uaru_long_prefix_sva.sv
rtl/sva/uaru_long_prefix_array_sva.sv
