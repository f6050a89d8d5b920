[tasks]
prove
bmc30

[options]
timeout 900
prove: mode prove
prove: depth 4
bmc30: mode bmc
bmc30: depth 30

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -DFORMAL -DUARU_ALLOC_PROVE -G Depth=64 -G MaxOrder=3 --top uaru_buddy_alloc uaru_pkg.sv uaru_sram_macro_pkg.sv uaru_sram_1p_tile.sv uaru_sram_1p.sv uaru_buddy_alloc.sv uaru_buddy_alloc_sva.sv
bmc30: read_slang -DFORMAL -G Depth=16 -G MaxOrder=2 --top uaru_buddy_alloc uaru_pkg.sv uaru_sram_macro_pkg.sv uaru_sram_1p_tile.sv uaru_sram_1p.sv uaru_buddy_alloc.sv uaru_buddy_alloc_sva.sv
prep -top uaru_buddy_alloc
techmap t:$shiftx
opt_clean
setundef -undriven -anyseq

[files]
../rtl/pkg/uaru_pkg.sv
../rtl/common/uaru_sram_macro_pkg.sv
../rtl/common/uaru_sram_1p_tile.sv
../rtl/common/uaru_sram_1p.sv
../rtl/update/uaru_buddy_alloc.sv
../rtl/sva/uaru_buddy_alloc_sva.sv
