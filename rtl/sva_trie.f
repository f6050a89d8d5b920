rtl/sva/uaru_trie_level_sva.sv
rtl/sva/uaru_route_result_sva.sv
rtl/sva/uaru_route_lookup_sva.sv
