rtl/lookup/uaru_trie_pkg.sv
rtl/lookup/uaru_trie_level.sv
rtl/lookup/uaru_trie_root.sv
rtl/lookup/uaru_host_hash.sv
rtl/lookup/uaru_match_delay.sv
rtl/lookup/uaru_host_table.sv
rtl/lookup/uaru_long_prefix_array.sv
rtl/lookup/uaru_long_prefix_select.sv
rtl/lookup/uaru_long_prefix_repair.sv
rtl/lookup/uaru_long_prefix.sv
rtl/lookup/uaru_route_result.sv
rtl/lookup/uaru_route_lookup.sv
