# M40 changes the default of next_edata_s57, which only the read accesses keep, and a read never
# loads the result registers. The operation registers and their stage views are left unmatched,
# so the cone of the result registers holds both copies of the operation pipeline, and PDR proves
# it over the states reachable from reset. The operation registers have no reset and stay
# undefined in gold until the first access loads them. Every other register and net is matched.
# PDR has no depth. The bank is read at 4 words of 4-bit counter halves. Each net is one
# partition, because one partition per bit makes about 1,100 sby runs.
[gold]
read_slang -D UARU_SIZE_SMALL -G Depth=4 -G HalfW=4 gold/rtl/pkg/uaru_pkg.sv gold/rtl/common/uaru_sram_macro_pkg.sv gold/rtl/common/uaru_secded_pkg.sv gold/rtl/common/uaru_sram_2p_tile.sv gold/rtl/common/uaru_sram_row_mux.sv gold/rtl/common/uaru_sram_2p.sv gold/rtl/common/uaru_secded_enc.sv gold/rtl/common/uaru_secded_dec.sv gold/rtl/stats/uaru_ecc_ram_2p.sv gold/rtl/stats/uaru_counter_bank.sv --top uaru_counter_bank
prep -top uaru_counter_bank

[gate]
read_slang -D UARU_SIZE_SMALL -G Depth=4 -G HalfW=4 gate/rtl/pkg/uaru_pkg.sv gate/rtl/common/uaru_sram_macro_pkg.sv gate/rtl/common/uaru_secded_pkg.sv gate/rtl/common/uaru_sram_2p_tile.sv gate/rtl/common/uaru_sram_row_mux.sv gate/rtl/common/uaru_sram_2p.sv gate/rtl/common/uaru_secded_enc.sv gate/rtl/common/uaru_secded_dec.sv gate/rtl/stats/uaru_ecc_ram_2p.sv gate/rtl/stats/uaru_counter_bank.sv --top uaru_counter_bank
prep -top uaru_counter_bank

[match *]
gold-nomatch op_*
gold-nomatch next_edata_s57
gate-nomatch op_*
gate-nomatch next_edata_s57

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
