[tasks]
prove
cover

[options]
timeout 300
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -U SYNTHESIS --top uaru_intake_ready_formal uaru_pkg.sv uaru_crc32.sv uaru_key_intake.sv uaru_intake_ready_formal.sv
prep -top uaru_intake_ready_formal

[files]
../../rtl/pkg/uaru_pkg.sv
../../rtl/lookup/uaru_crc32.sv
../../rtl/lookup/uaru_key_intake.sv
uaru_intake_ready_formal.sv
