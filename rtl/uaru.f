rtl/pkg/uaru_pkg.sv
-f rtl/common.f
-f rtl/fabric.f
-f rtl/front.f
-f rtl/trie.f
-f rtl/host.f
-f rtl/update.f
-f rtl/acl.f
-f rtl/scrub.f
-f rtl/stats.f
-f rtl/acl_leaf.f
rtl/top/uaru_top.sv
