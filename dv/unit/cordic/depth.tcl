# longest path between flip-flops of ok_cordic in generic gates, in the configurations of its users
yosys -import

set configurations {
  {-G IN_W=20 -G ANGLE_W=18 -G ITERATIONS=18}
  {-G IN_W=18 -G ANGLE_W=16 -G ITERATIONS=16}
  {-G IN_W=30 -G ANGLE_W=16 -G ITERATIONS=16}
}

foreach parameters $configurations {
  design -reset
  read_slang rtl/common/ok_fp16_pkg.sv rtl/common/ok_segmented_adder.sv \
    rtl/common/ok_cordic_prerotate.sv rtl/common/ok_cordic_iteration.sv rtl/common/ok_cordic.sv \
    {*}$parameters --top ok_cordic
  synth -top ok_cordic -flatten
  # enables become logic ahead of plain flip-flops
  dffunmap
  log "depth of ok_cordic $parameters"
  ltp -noff
}
