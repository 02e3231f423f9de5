module tb_framer_ring
  import ok_pkg::*;
  import tb_framer_pkg::*;
#(
    parameter int LATENCY = 4
) (
    input logic clk,
    input logic rst_n,
    input index_t written,
    input int gap_percent,
    input int first_pause,
    input logic fault_enable,
    input index_t fault_index,
    ok_ring_rd_if.ring ring
);

  logic busy;
  int delay;
  int pause;
  index_t next;
  int remaining;
  logic [NANT-1:0] antennas;

  // log of the last request, for the start-check model
  index_t request_start;
  index_t request_written;
  int request_count;
  logic [NANT-1:0] request_antennas;
  int requests = 0;
  int overwritten_reads = 0;
  int early_reads = 0;

  assign ring.req_ready = !busy;
  assign ring.wr_index  = written;

  always_ff @(posedge clk) begin
    ring.rsp_valid <= 1'b0;
    ring.rsp_last <= 1'b0;
    ring.rsp_overwritten <= 1'b0;
    if (!rst_n) begin
      busy  <= 1'b0;
      pause <= 0;
    end else if (!busy) begin
      if (ring.req_valid) begin
        busy <= 1'b1;
        delay <= LATENCY;
        pause <= first_pause;
        next <= ring.req_start;
        remaining <= int'(ring.req_count);
        antennas <= ring.req_antennas;
        request_start <= ring.req_start;
        request_written <= written;
        request_count <= int'(ring.req_count);
        request_antennas <= ring.req_antennas;
        requests <= requests + 1;
        if (ring.req_count == '0) begin
          $display("FAIL empty ring request at %0d", ring.req_start);
          $fatal(1);
        end
      end
    end else if (delay > 0) begin
      delay <= delay - 1;
    end else if (pause > 0 && next != request_start) begin
      pause <= pause - 1;
    end else if (($urandom % 100) >= gap_percent) begin
      ring.rsp_valid <= 1'b1;
      ring.rsp_index <= next;
      ring.rsp_last  <= remaining == 1;
      if ($signed(written - next) <= 0) begin
        $display("FAIL read of sample %0d before it arrived (written %0d)", next, written);
        early_reads <= early_reads + 1;
      end
      for (int a = 0; a < NANT; a++) begin
        ring.rsp_sample[a] <= antennas[a] ? stream_sample(next, a) : sample_t'('x);
      end
      if ($signed(
              written - next
          ) > $signed(
              RING_SPAN
          ) || (fault_enable && next == fault_index)) begin
        ring.rsp_overwritten <= 1'b1;
        overwritten_reads <= overwritten_reads + 1;
        for (int a = 0; a < NANT; a++) begin
          ring.rsp_sample[a] <= sample_t'($urandom);
        end
      end
      next <= next + 1'b1;
      remaining <= remaining - 1;
      if (remaining == 1) begin
        busy <= 1'b0;
      end
    end
  end

endmodule
