# logic depth of every stage of the pipelined binary16 operators in generic gates
yosys -import


set operators {
  {ok_fp16_add_pipe {} {order_* align_* sum_* u_round.round_* u_round.y}}
  {ok_fp16_mul_pipe {} {unpack_* part_* product* shift_* normal_* u_round.round_* u_round.y}}
  {ok_fp16_from_fixed_pipe {-G IN_W=37} {unpack_* shift_* normal_* u_round.round_* u_round.y}}
  {ok_fp16_from_fixed_pipe {-G IN_W=36} {unpack_* shift_* normal_* u_round.round_* u_round.y}}
  {ok_fp16_to_fixed_pipe {-G OUT_W=36 -G FRAC=24} {place_* round_* y}}
  {ok_fp16_to_fixed_pipe {-G OUT_W=16 -G FRAC=14} {place_* round_* y}}
  {ok_fp16_compare_pipe {} {less|equal|greater|unordered}}
}

foreach operator $operators {
  lassign $operator top parameters stages
  design -reset
  read_slang rtl/common/ok_fp16_pkg.sv rtl/common/ok_fp16_round_pipe.sv rtl/common/$top.sv {*}$parameters --top $top
  synth -top $top -flatten
  # enables and synchronous resets become logic ahead of plain flip-flops
  dffunmap
  foreach stage $stages {
    set names [split $stage |]
    set wires [list w:[lindex $names 0]]
    foreach name [lrange $names 1 end] {
      lappend wires w:$name %u
    }
    log "depth of $top $parameters stage $stage"
    select -set outputs {*}$wires %ci1:+\$_DFF_P_\[Q\]
    select @outputs @outputs %ci*:-\$_DFF_P_\[Q\]
    ltp -noff
    select -clear
  }
  log "depth of $top $parameters whole"
  ltp -noff
}
