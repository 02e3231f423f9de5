# longest path between flip-flops of the twiddle multipliers in generic gates, with the variable
# products cut out because they are left to the flow
yosys -import

foreach width {19 21 23 25} {
  design -reset
  read_slang rtl/common/ok_fp16_pkg.sv rtl/common/ok_segmented_adder.sv rtl/fft/ok_fft_round.sv \
    rtl/fft/ok_fft_multiply.sv \
    -G A_W=$width -G OUT_W=$width --top ok_fft_multiply
  hierarchy -top ok_fft_multiply
  yosys proc
  flatten
  delete t:\$mul
  setundef -undriven -expose
  synth -top ok_fft_multiply -flatten
  dffunmap
  log "depth of ok_fft_multiply at A_W $width"
  ltp -noff
}

design -reset
read_slang rtl/common/ok_fp16_pkg.sv rtl/common/ok_segmented_adder.sv \
  rtl/fft/ok_fft_round.sv rtl/fft/ok_fft_eighth_multiply.sv -G WIDTH=27 --top ok_fft_eighth_multiply
synth -top ok_fft_eighth_multiply -flatten
dffunmap
log "depth of ok_fft_eighth_multiply at WIDTH 27"
ltp -noff
