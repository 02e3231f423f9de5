# whole-design elaboration check: no latch, loop, undriven or multiply driven net
yosys -import

set sram_dir $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
set elab_dir build/elab
if {[info exists ::env(ELAB_DIR)]} {
  set elab_dir $::env(ELAB_DIR)
}

proc read_design {sram_dir args} {
  foreach macro [glob $sram_dir/RM_IHPSG13_*x*_c*.v] {
    read_verilog -lib -DFUNCTIONAL $macro
  }
  read_slang -D SYNTHESIS -F rtl/ok_ofdm_rx.f --top ok_ofdm_rx {*}$args
  hierarchy -check -top ok_ofdm_rx
  yosys proc
  opt_clean
  check -assert
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
}

# hierarchy kept
# slang ties a module output that nothing drives, such as an interface member of a
# modport, to x, and a flat design drops it when no other unit reads it
read_design $sram_dir --keep-hierarchy
write_rtlil $elab_dir/hierarchy.il
set handle [open $elab_dir/hierarchy.il r]
set module ""
set undriven 0
while {[gets $handle line] >= 0} {
  if {[regexp {^module (\S+)} $line -> name]} {
    set module $name
  } elseif {[regexp {^  connect (\S+) .*[0-9]+'[01]*x} $line -> wire]} {
    puts "undriven: $module $wire"
    incr undriven
  }
}
close $handle
if {$undriven > 0} {
  error "$undriven module outputs or nets are driven by nothing"
}
design -reset

# flattened
read_design $sram_dir
flatten
opt_clean
check -assert
stat
