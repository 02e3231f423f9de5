# logic depth of the APB paths of ok_regs in generic gates, run from the repository root
yosys -import

set ::env(UNIT) ok_regs
source syn/read_unit.tcl
synth -flatten -top ok_regs
# enables and synchronous resets become logic ahead of plain flip-flops
dffunmap

# each cone stops at flip-flops, and the SRAM models are black boxes
foreach port {prdata pready pslverr} {
  log "output cone of $port"
  select -set cone w:$port %ci*:-\$_DFF_P_\[D\]
  ltp -noff @cone
}

log "input cone of paddr, psel and penable"
select -set cone w:paddr w:psel w:penable %co*:-\$_DFF_P_\[Q\]
ltp -noff @cone

foreach register {read_data_q response_q error_response_q error_q wait_target_q} {
  log "input cone of $register"
  select -set cone w:$register %ci1:+\$_DFF_P_\[Q\] %ci1:+\$_DFF_P_\[D\] %ci*:-\$_DFF_P_\[D\]
  ltp -noff @cone
}
