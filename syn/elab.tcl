# whole-design elaboration check: no latch, loop, undriven or multiply driven net
yosys -import

set sram_dir $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
foreach macro [glob $sram_dir/RM_IHPSG13_*x*_c*.v] {
  read_verilog -lib -DFUNCTIONAL $macro
}
read_slang -D SYNTHESIS -F rtl/ok_ofdm_rx.f --top ok_ofdm_rx
hierarchy -check -top ok_ofdm_rx
yosys proc
opt_clean
check -assert
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
flatten
opt_clean
check -assert
stat
