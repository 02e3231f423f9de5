module ok_tb_ring_poison (
    input logic clk,
    input logic fft_req_valid,
    input logic fft_req_ready,
    input logic corr_req_valid,
    input logic corr_req_ready,
    input logic [15:0] corr_req_count
);

  localparam int RESPONSE_WAIT = 4;
  localparam int WINDOW = 12;

  import "DPI-C" function void tb_poison_applied(input int port);

  export "DPI-C" function tb_poison_read;

  int armed_port = -1;
  int wanted_count = 0;
  int delay = 0;
  int forced_port = -1;
  int countdown = 0;
  int remaining = 0;

  // port 0 is the FFT feeder's, 1 the correlator feeder's; count 0 takes the next request of any length
  function automatic void tb_poison_read(input int port, input int count, input int after);
    armed_port = port;
    wanted_count = count;
    delay = after;
  endfunction

  // rsp_overwritten is forced between falling edges, so the reader samples it high on every response
  // of a window that starts delay cycles after the first response can come
  always @(negedge clk) begin
    if (armed_port == 0 && fft_req_valid && fft_req_ready) begin
      forced_port = 0;
      countdown   = delay + RESPONSE_WAIT;
      armed_port  = -1;
    end
    if (armed_port == 1 && corr_req_valid && corr_req_ready &&
        (wanted_count == 0 || int'(corr_req_count) == wanted_count)) begin
      forced_port = 1;
      countdown   = delay + RESPONSE_WAIT;
      armed_port  = -1;
    end

    if (countdown > 0) begin
      countdown--;
      if (countdown == 0) begin
        remaining = WINDOW;
        if (forced_port == 0) force ok_frontend.fft_ring.rsp_overwritten = 1'b1;
        else force ok_frontend.corr_ring.rsp_overwritten = 1'b1;
        tb_poison_applied(forced_port);
      end
    end else if (remaining > 0) begin
      remaining--;
      if (remaining == 0) begin
        if (forced_port == 0) release ok_frontend.fft_ring.rsp_overwritten;
        else release ok_frontend.corr_ring.rsp_overwritten;
        forced_port = -1;
      end
    end
  end

endmodule

bind ok_frontend ok_tb_ring_poison u_tb_ring_poison (
    .clk(clk),
    .fft_req_valid(fft_ring.req_valid),
    .fft_req_ready(fft_ring.req_ready),
    .corr_req_valid(corr_ring.req_valid),
    .corr_req_ready(corr_ring.req_ready),
    .corr_req_count(16'(corr_ring.req_count))
);
