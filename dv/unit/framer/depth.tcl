# longest path between flip-flops of the framer in generic gates, flattened, with the SRAM models
# as black boxes, first whole and then with the multipliers cut out as dv/unit/cmul/depth.tcl does
yosys -import

set ::env(UNIT) ok_framer
source syn/read_unit.tcl
design -save framer

synth -flatten -top ok_framer
dffunmap
log "depth of ok_framer"
ltp -noff

design -load framer
# the multipliers are left to the flow, so their outputs become ports here
delete t:\$mul
setundef -undriven -expose
synth -flatten -top ok_framer
dffunmap
log "depth of ok_framer without its multipliers"
ltp -noff
