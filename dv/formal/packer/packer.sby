[tasks]
stream
order
close
reach

[options]
stream: mode prove
order: mode bmc
order: depth 15
close: mode prove
reach: mode cover
reach: depth 20
reach: vcd off

[engines]
stream: abc pdr
order: smtbmc bitwuzla
close: abc pdr
reach: smtbmc bitwuzla

[script]
stream: read_slang -D FORMAL -U SYNTHESIS -D CHECK_STREAM --top ok_packer_formal -F common.f ok_packer.sv ok_packer_stream.sv ok_packer_formal.sv
order: read_slang -D FORMAL -U SYNTHESIS -D CHECK_ORDER --top ok_packer_formal -F common.f ok_packer.sv ok_packer_stream.sv ok_packer_formal.sv
close: read_slang -D FORMAL -U SYNTHESIS -D CHECK_CLOSE --top ok_packer_formal -F common.f ok_packer.sv ok_packer_stream.sv ok_packer_formal.sv
reach: read_slang -D FORMAL -U SYNTHESIS -D CHECK_REACH --top ok_packer_formal -F common.f ok_packer.sv ok_packer_stream.sv ok_packer_formal.sv
prep -top ok_packer_formal
memory_map
opt -fast

[files]
../../../rtl/common/common.f
../../../rtl/common/ok_pkg.sv
../../../rtl/common/ok_sample_if.sv
../../../rtl/common/ok_ring_rd_if.sv
../../../rtl/common/ok_acq_if.sv
../../../rtl/common/ok_phase_if.sv
../../../rtl/common/ok_corr_if.sv
../../../rtl/common/ok_timing_if.sv
../../../rtl/common/ok_tap_if.sv
../../../rtl/common/ok_job_if.sv
../../../rtl/common/ok_bin_if.sv
../../../rtl/common/ok_store_rd_if.sv
../../../rtl/common/ok_pilot_if.sv
../../../rtl/common/ok_symbol_if.sv
../../../rtl/common/ok_llr_if.sv
../../../rtl/common/ok_cfg_if.sv
../../../rtl/common/ok_status_if.sv
../../../rtl/common/ok_ram_sp_macro.sv
../../../rtl/common/ok_ram_2p_macro.sv
../../../rtl/common/ok_ram_sp.sv
../../../rtl/common/ok_ram_2p.sv
../../../rtl/common/ok_cmul.sv
../../../rtl/common/ok_fifo.sv
../../../rtl/common/ok_fp16_pkg.sv
../../../rtl/common/ok_fp16_round_pipe.sv
../../../rtl/common/ok_fp16_add_pipe.sv
../../../rtl/common/ok_fp16_mul_pipe.sv
../../../rtl/common/ok_fp16_from_fixed_pipe.sv
../../../rtl/common/ok_fp16_to_fixed_pipe.sv
../../../rtl/common/ok_fp16_compare_pipe.sv
../../../rtl/common/ok_segmented_adder.sv
../../../rtl/common/ok_booth_rows.sv
../../../rtl/common/ok_cordic_prerotate.sv
../../../rtl/common/ok_cordic_iteration.sv
../../../rtl/common/ok_cordic.sv
../../../rtl/common/ok_sincos.sv
../../../rtl/packer/ok_packer.sv
ok_packer_stream.sv
ok_packer_formal.sv
