# longest path between flip-flops of the twiddle multipliers in generic gates, products included,
# then the job input cone and the engine advance of the whole unit
yosys -import

foreach width {19 21 23 25} {
  design -reset
  read_slang rtl/common/ok_pkg.sv rtl/common/ok_fp16_pkg.sv rtl/common/ok_segmented_adder.sv \
    rtl/common/ok_booth_rows.sv rtl/fft/ok_fft_pkg.sv rtl/fft/ok_fft_round.sv \
    rtl/fft/ok_fft_multiply.sv -G A_W=$width -G OUT_W=$width --top ok_fft_multiply
  synth -top ok_fft_multiply -flatten
  dffunmap
  log "depth of ok_fft_multiply at A_W $width"
  ltp -noff
}

design -reset
read_slang rtl/common/ok_pkg.sv rtl/common/ok_fp16_pkg.sv rtl/common/ok_segmented_adder.sv \
  rtl/fft/ok_fft_round.sv rtl/fft/ok_fft_eighth_multiply.sv -G WIDTH=27 --top ok_fft_eighth_multiply
synth -top ok_fft_eighth_multiply -flatten
dffunmap
log "depth of ok_fft_eighth_multiply at WIDTH 27"
ltp -noff

# SRAM macros as black boxes
design -reset
foreach macro [glob $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_*x*_c*.v] {
  read_verilog -lib -DFUNCTIONAL $macro
}
read_slang -D SYNTHESIS --allow-toplevel-iface-ports --ignore-assertions -F rtl/common/common.f \
  -F rtl/fft/fft.f --top ok_fft
synth -top ok_fft -flatten
dffunmap
log "depth of ok_fft from the job inputs to the first flip-flops and to job.ready"
ltp -noff i:job* %coe*
log "depth of ok_fft into the engine advance"
ltp -noff w:adv %cie*
