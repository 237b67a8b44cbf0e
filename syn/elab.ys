# Whole-design elaboration check: no latch, no combinational loop, no undriven or multiply driven net.
read_slang -D SYNTHESIS -f rtl/lgn_llc.f syn/macros/fakeram7_128x64.sv syn/macros/fakeram7_2048x39.sv syn/macros/fakeram7_256x256.sv syn/macros/fakeram7_256x32.sv syn/macros/fakeram7_256x34.sv syn/macros/fakeram7_64x21.sv syn/macros/fakeram7_64x25.sv syn/macros/fakeram7_64x256.sv syn/macros/fakeram7_64x28.sv syn/macros/fakeregfile_128x64.sv syn/macros/fakeregfile_32x46.sv syn/macros/fakeregfile_64x64.sv --top lgn_llc -G SETS=2048 --unroll-limit=65536
hierarchy -check -top lgn_llc
# read_slang lowers every process itself, so proc would find nothing left to do
select -assert-none p:*
# The check runs on the netlist before opt_clean, so dead logic is checked as well
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
