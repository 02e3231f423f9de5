module ok_framer_window_sum
  import ok_pkg::*;
#(
    parameter int SUM_W = 40
) (
    input logic clk,
    input logic rst_n,
    input logic active,

    input  logic decided,
    input  logic go,
    input  logic past_hold,
    input  logic lag_due,
    input  logic drained,
    input  logic finish,
    output logic waiting,
    output logic resolved,

    input index_t first_position,
    input index_t last_position,
    input index_t history_start,
    input index_t history_end,

    input logic sum_valid,
    input index_t sum_at,
    input logic signed [SUM_W-1:0] sum_re,
    input logic signed [SUM_W-1:0] sum_im,

    output logic signed [SUM_W-1:0] lag_re,
    output logic signed [SUM_W-1:0] lag_im
);

  localparam int HISTORY_DEPTH = 128;
  localparam int HISTORY_AW = $clog2(HISTORY_DEPTH);
  localparam int SUM_SEGMENT_W = 8;

  typedef enum logic [2:0] {
    R_WAIT,
    R_FIRST,
    R_FIRST_DATA,
    R_LAST,
    R_LAST_DATA,
    R_LIVE,
    R_DONE
  } resolve_e;

  resolve_e resolve;

  assign waiting  = resolve == R_WAIT;
  assign resolved = resolve == R_DONE;

  // history of the sums up to the end of the word that holds c0 + N + 63
  logic [HISTORY_AW-1:0] history_offset;
  logic history_write;
  logic history_read;
  logic [HISTORY_AW-1:0] history_address;
  logic [2*SUM_W-1:0] history_data;

  assign history_offset = HISTORY_AW'(sum_at - history_start);
  assign history_write  = sum_valid && $signed(sum_at - history_end) <= 0;

  ok_ram_2p #(
      .DEPTH(HISTORY_DEPTH),
      .WIDTH(2 * SUM_W)
  ) u_history (
      .clk(clk),
      .wr_en(history_write),
      .wr_addr(history_offset),
      .wr_data({sum_re, sum_im}),
      .rd_en(history_read),
      .rd_addr(history_address),
      .rd_data(history_data)
  );

  // window sums from the history or from the running sum
  logic first_live;
  logic last_live;
  logic signed [SUM_W-1:0] first_re;
  logic signed [SUM_W-1:0] first_im;
  logic signed [SUM_W-1:0] last_re;
  logic signed [SUM_W-1:0] last_im;
  logic [1:0] read_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resolve <= R_WAIT;
    end else if (!active) begin
      resolve <= R_WAIT;
    end else begin
      case (resolve)
        // A rejected or poisoned search needs no history, and it must not wait for the word that
        // holds c0 + N + 63, which its stop leaves unread when that word starts after the search.
        R_WAIT: begin
          if (decided && (!go || past_hold) && !lag_due && drained) begin
            resolve <= go ? R_FIRST : R_DONE;
          end
        end
        R_FIRST: begin
          resolve <= first_live || first_position == history_start - 1'b1 ? R_LAST : R_FIRST_DATA;
        end
        R_FIRST_DATA: begin
          if (read_wait == 2'd2) begin
            resolve <= R_LAST;
          end
        end
        R_LAST: begin
          resolve <= last_live ? R_LIVE : R_LAST_DATA;
        end
        R_LAST_DATA: begin
          if (read_wait == 2'd2) begin
            resolve <= R_LIVE;
          end
        end
        R_LIVE: begin
          if (!first_live && !last_live) begin
            resolve <= R_DONE;
          end
        end
        default: begin
        end
      endcase
    end
  end

  assign history_read = (resolve == R_FIRST && !first_live && first_position != history_start -
                         1'b1) || (resolve == R_LAST && !last_live);
  assign history_address = HISTORY_AW'(resolve == R_FIRST ? first_position - history_start :
                                       last_position - history_start);

  always_ff @(posedge clk) begin
    if (resolve == R_FIRST || resolve == R_LAST) begin
      read_wait <= '0;
    end else if (read_wait != 2'd3) begin
      read_wait <= read_wait + 1'b1;
    end
  end

  index_t first_distance;
  index_t last_distance;

  ok_framer_distance u_first_distance (
      .minuend(first_position),
      .subtrahend(history_end),
      .addend('0),
      .distance(first_distance)
  );

  ok_framer_distance u_last_distance (
      .minuend(last_position),
      .subtrahend(history_end),
      .addend('0),
      .distance(last_distance)
  );

  always_ff @(posedge clk) begin
    if (resolve == R_WAIT) begin
      first_live <= !first_distance[INDEX_W-1] && first_position != history_end;
      last_live  <= !last_distance[INDEX_W-1] && last_position != history_end;
    end else begin
      if (sum_valid && first_live && sum_at == first_position) begin
        first_live <= 1'b0;
      end
      if (sum_valid && last_live && sum_at == last_position) begin
        last_live <= 1'b0;
      end
    end
    if (resolve == R_FIRST && !first_live && first_position == history_start - 1'b1) begin
      first_re <= '0;
      first_im <= '0;
    end else if (resolve == R_FIRST_DATA && read_wait == 2'd2) begin
      {first_re, first_im} <= history_data;
    end else if (sum_valid && first_live && sum_at == first_position) begin
      first_re <= sum_re;
      first_im <= sum_im;
    end
    if (resolve == R_LAST_DATA && read_wait == 2'd2) begin
      {last_re, last_im} <= history_data;
    end else if (sum_valid && last_live && sum_at == last_position) begin
      last_re <= sum_re;
      last_im <= sum_im;
    end
  end

  // difference of the window's last and first sums
  logic [SUM_W-1:0] difference_re;
  logic [SUM_W-1:0] difference_im;

  ok_segmented_adder #(
      .WIDTH(SUM_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_difference_re (
      .a(last_re),
      .b(~first_re),
      .carry_in(1'b1),
      .sum(difference_re)
  );

  ok_segmented_adder #(
      .WIDTH(SUM_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_difference_im (
      .a(last_im),
      .b(~first_im),
      .carry_in(1'b1),
      .sum(difference_im)
  );

  always_ff @(posedge clk) begin
    if (finish) begin
      lag_re <= $signed(difference_re);
      lag_im <= $signed(difference_im);
    end
  end

endmodule
