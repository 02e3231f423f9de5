ok_detect_accumulator.sv
ok_detect_sums.sv
ok_detect_metric.sv
ok_detect.sv
