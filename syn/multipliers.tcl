# multiplier cells of one unit after flattening and width reduction
source syn/read_unit.tcl

select t:\$mul
write_rtlil -selected $::env(MULTIPLIER_RTLIL)
