ok_detect_fp16_from_fixed.sv
ok_detect_fp16_mul.sv
ok_detect_fp16_add.sv
ok_detect_sums.sv
ok_detect_metric.sv
ok_detect.sv
