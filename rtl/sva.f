-f rtl/sva_common.f
-f rtl/sva_fabric.f
-f rtl/sva_front.f
-f rtl/sva_trie.f
-f rtl/sva_host.f
-f rtl/sva_update.f
-f rtl/sva_acl.f
-f rtl/sva_acl_leaf.f
rtl/sva/uaru_result_path_sva.sv
rtl/sva/uaru_maint_rsp_sva.sv
-f rtl/sva_scrub.f
-f rtl/sva_stats.f
