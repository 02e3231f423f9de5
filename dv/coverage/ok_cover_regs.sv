module ok_cover_regs
  import ok_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      reject,
    input logic      overrun,
    input logic      burst_close,
    input end_kind_e burst_close_kind,
    input logic      commit_done,
    input logic      commit_passed
);

  // results as the register file sees them
  detection_rejected :
  cover property (@(posedge clk) disable iff (!rst_n) reject);

  overrun_abort :
  cover property (@(posedge clk) disable iff (!rst_n) overrun);

  done_marker_at_packer :
  cover property (@(posedge clk) disable iff (!rst_n) burst_close && burst_close_kind == END_DONE);

  abort_marker_at_packer :
  cover property (@(posedge clk) disable iff (!rst_n) burst_close && burst_close_kind == END_ABORT);

  reject_marker_at_packer :
  cover property (@(posedge clk) disable iff (!rst_n)
      burst_close && burst_close_kind == END_REJECT);

  commit_refused :
  cover property (@(posedge clk) disable iff (!rst_n) commit_done && !commit_passed);

endmodule
