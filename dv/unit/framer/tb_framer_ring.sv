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

  // reads are issued one sample a cycle and answered LATENCY cycles later, and a request can be
  // accepted in the cycle that issues the last read of the one before, as in the front end
  logic issuing;
  logic issue_now;
  int pause;
  index_t next;
  int remaining;
  logic [NANT-1:0] antennas;
  logic pipe_valid[LATENCY];
  index_t pipe_index[LATENCY];
  logic pipe_last[LATENCY];
  logic pipe_overwritten[LATENCY];
  sample_t [NANT-1:0] pipe_sample[LATENCY];
  logic accept;
  logic issue;

  // log of the last request, for the start-check model
  index_t request_start;
  index_t request_written;
  int request_count;
  logic [NANT-1:0] request_antennas;
  int requests = 0;
  int overwritten_reads = 0;
  int early_reads = 0;

  assign issue = issuing && issue_now && !(pause > 0 && next != request_start);
  assign ring.req_ready = rst_n && (!issuing || (issue && remaining == 1));
  assign accept = ring.req_valid && ring.req_ready;
  assign ring.wr_index = written;
  assign ring.rsp_valid = pipe_valid[LATENCY-1];
  assign ring.rsp_index = pipe_index[LATENCY-1];
  assign ring.rsp_last = pipe_last[LATENCY-1];
  assign ring.rsp_overwritten = pipe_overwritten[LATENCY-1];
  assign ring.rsp_sample = pipe_sample[LATENCY-1];

  always_ff @(posedge clk) begin
    issue_now <= ($urandom % 100) >= gap_percent;
    for (int stage = LATENCY - 1; stage > 0; stage--) begin
      pipe_valid[stage] <= pipe_valid[stage-1];
      pipe_index[stage] <= pipe_index[stage-1];
      pipe_last[stage] <= pipe_last[stage-1];
      pipe_overwritten[stage] <= pipe_overwritten[stage-1];
      pipe_sample[stage] <= pipe_sample[stage-1];
    end
    pipe_valid[0] <= 1'b0;
    pipe_last[0] <= 1'b0;
    pipe_overwritten[0] <= 1'b0;
    if (!rst_n) begin
      issuing <= 1'b0;
      pause   <= 0;
      for (int stage = 0; stage < LATENCY; stage++) pipe_valid[stage] <= 1'b0;
    end else begin
      if (issue) begin
        pipe_valid[0] <= 1'b1;
        pipe_index[0] <= next;
        pipe_last[0]  <= remaining == 1;
        if ($signed(written - next) <= 0) begin
          $display("FAIL read of sample %0d before it arrived (written %0d)", next, written);
          early_reads <= early_reads + 1;
        end
        for (int a = 0; a < NANT; a++) begin
          pipe_sample[0][a] <= antennas[a] ? stream_sample(next, a) : sample_t'('x);
        end
        if ($signed(
                written - next
            ) > $signed(
                RING_SPAN
            ) || (fault_enable && next == fault_index)) begin
          pipe_overwritten[0] <= 1'b1;
          overwritten_reads   <= overwritten_reads + 1;
          for (int a = 0; a < NANT; a++) begin
            pipe_sample[0][a] <= sample_t'($urandom);
          end
        end
        next <= next + 1'b1;
        remaining <= remaining - 1;
        if (remaining == 1) begin
          issuing <= 1'b0;
        end
      end else if (pause > 0 && issuing && next != request_start) begin
        pause <= pause - 1;
      end
      if (accept) begin
        issuing <= 1'b1;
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
    end
  end

endmodule
