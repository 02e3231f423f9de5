# generic gates of one unit: cells, flip-flops and multipliers (products by a
# constant included), with no buffers
source syn/read_unit.tcl

tee -q -o $::env(GATES_REPORT).products select -count t:\$mul
synth -flatten -top $unit
tee -q -o $::env(GATES_REPORT) stat
