# one unit read from the design's file list, flattened and reduced to the widths of its data
yosys -import

set unit $::env(UNIT)
set sram_dir $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
foreach macro [glob $sram_dir/RM_IHPSG13_*x*_c*.v] {
  read_verilog -lib -DFUNCTIONAL $macro
}
read_slang -D SYNTHESIS --allow-toplevel-iface-ports --ignore-assertions -F rtl/ok_ofdm_rx.f \
  --top $unit
hierarchy -check -top $unit
yosys proc
flatten
opt -full
wreduce
opt_clean
