[tasks]
order prove
latency prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 64

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -DFORMAL -U SYNTHESIS --top uaru_result_path_formal uaru_pkg.sv uaru_sram_macro_pkg.sv uaru_sram_2p_tile.sv uaru_sram_2p.sv uaru_crc32.sv uaru_key_intake.sv uaru_result_out.sv uaru_result_path_formal.sv
prep -top uaru_result_path_formal
memory_map -formal
splitcells
opt_clean
opt -fast
select -set latency c:*h_slack c:a_latency c:h_stage54 c:h_stage55
select -assert-count 59 @latency
order: chformal -remove @latency
latency: chformal -assert -assert2assume c:* @latency %d

[files]
../../rtl/pkg/uaru_pkg.sv
../../rtl/common/uaru_sram_macro_pkg.sv
../../rtl/common/uaru_sram_2p_tile.sv
../../rtl/common/uaru_sram_2p.sv
../../rtl/lookup/uaru_crc32.sv
../../rtl/lookup/uaru_key_intake.sv
../../rtl/lookup/uaru_result_out.sv
uaru_result_path_formal.sv
