module ok_model_probe;
endmodule
