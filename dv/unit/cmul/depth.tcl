# longest path between flip-flops of ok_cmul after the product stage, in generic gates
yosys -import

set configurations {
  {-G A_W=16 -G B_W=16 -G OUT_W=16 -G SHIFT=15 -G CONJ_B=0}
  {-G A_W=18 -G B_W=16 -G OUT_W=35 -G SHIFT=0 -G CONJ_B=1}
  {-G A_W=16 -G B_W=16 -G OUT_W=33 -G SHIFT=0 -G CONJ_B=1}
  {-G A_W=16 -G B_W=16 -G OUT_W=16 -G SHIFT=14 -G CONJ_B=1}
}

foreach parameters $configurations {
  design -reset
  read_slang rtl/common/ok_pkg.sv rtl/common/ok_fp16_pkg.sv rtl/common/ok_segmented_adder.sv \
    rtl/common/ok_cmul.sv {*}$parameters --top ok_cmul
  hierarchy -top ok_cmul
  yosys proc
  flatten
  # the multipliers are left to the flow, so their outputs become ports here
  delete t:\$mul
  setundef -undriven -expose
  synth -top ok_cmul -flatten
  dffunmap
  log "depth of ok_cmul $parameters"
  ltp -noff
}
