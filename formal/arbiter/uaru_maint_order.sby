[tasks]
prove
cover

[options]
timeout 300
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DFORMAL -U SYNTHESIS --top uaru_maint_order_formal uaru_pkg.sv uaru_fifo.sv uaru_maint_arbiter.sv uaru_sram_macro_pkg.sv uaru_secded_pkg.sv uaru_sram_1p_tile.sv uaru_sram_1p.sv uaru_secded_enc.sv uaru_secded_dec.sv uaru_head_copy.sv uaru_ecc_ram.sv uaru_maint_order_formal.sv
prep -top uaru_maint_order_formal
memory_map -formal
opt -fast
setundef -undriven -anyseq

[files]
../../rtl/pkg/uaru_pkg.sv
../../rtl/common/uaru_fifo.sv
../../rtl/fabric/uaru_maint_arbiter.sv
../../rtl/common/uaru_sram_macro_pkg.sv
../../rtl/common/uaru_secded_pkg.sv
../../rtl/common/uaru_sram_1p_tile.sv
../../rtl/common/uaru_sram_1p.sv
../../rtl/common/uaru_secded_enc.sv
../../rtl/common/uaru_secded_dec.sv
../../rtl/common/uaru_head_copy.sv
../../rtl/common/uaru_ecc_ram.sv
uaru_maint_order_formal.sv
