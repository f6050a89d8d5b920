# M01 changes only cycles in which the one-port RAM leaves rdata undefined, so
# the proof compares rdata where the port defines it, at a small flop size.
[gold]
read_slang gold/rtl/common/uaru_sram_macro_pkg.sv gold/rtl/common/uaru_sram_1p_tile.sv gold/rtl/common/uaru_sram_1p.sv eqy/uaru_sram_1p_contract.sv --top uaru_sram_1p_contract
prep -top uaru_sram_1p_contract
memory_map
opt_clean

[gate]
read_slang gate/rtl/common/uaru_sram_macro_pkg.sv gate/rtl/common/uaru_sram_1p_tile.sv gate/rtl/common/uaru_sram_1p.sv eqy/uaru_sram_1p_contract.sv --top uaru_sram_1p_contract
prep -top uaru_sram_1p_contract
memory_map
opt_clean

[match *]
gold-nomatch *rdata
gate-nomatch *rdata
gold-nomatch read_q
gate-nomatch read_q

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
