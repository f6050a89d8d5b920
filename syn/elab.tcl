# Elaboration check of the shipped build: no latch, combinational loop, undriven or multiply driven net.
set flow $::env(FLOW_HOME)
set macro_libs [glob $flow/platforms/asap7/lib/NLDM/fakeram7_*.lib $flow/platforms/asap7/lib/NLDM/fakeregfile_*.lib]
foreach lib $macro_libs {
  yosys read_liberty -lib $lib
}

yosys read_slang -D SYNTHESIS --unroll-limit=1000000 --top uaru_top -f rtl/uaru.f
yosys hierarchy -check -top uaru_top
yosys proc
yosys opt_clean

# Latches
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# Loops, undriven and multiply driven nets
yosys check -assert
yosys tee -o build/elab/stat.txt stat
