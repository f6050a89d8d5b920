rtl/lookup/uaru_trie_pkg.sv
rtl/lookup/uaru_trie_level.sv
rtl/lookup/uaru_trie_root.sv
rtl/lookup/uaru_host_hash.sv
rtl/lookup/uaru_route_result.sv
rtl/lookup/uaru_route_lookup.sv
