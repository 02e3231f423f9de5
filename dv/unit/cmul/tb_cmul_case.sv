module tb_cmul_case #(
    parameter int A_W = 16,
    parameter int B_W = 16,
    parameter int OUT_W = 16,
    parameter int SHIFT = 15,
    parameter bit CONJ_B = 1'b0,
    parameter int CYCLES = 30000
) (
    input  logic clk,
    output logic done
);

  logic                    en;
  logic signed [  A_W-1:0] a_re;
  logic signed [  A_W-1:0] a_im;
  logic signed [  B_W-1:0] b_re;
  logic signed [  B_W-1:0] b_im;
  logic signed [OUT_W-1:0] p_re;
  logic signed [OUT_W-1:0] p_im;

  ok_cmul #(
      .A_W   (A_W),
      .B_W   (B_W),
      .OUT_W (OUT_W),
      .SHIFT (SHIFT),
      .CONJ_B(CONJ_B)
  ) dut (
      .clk (clk),
      .en  (en),
      .a_re(a_re),
      .a_im(a_im),
      .b_re(b_re),
      .b_im(b_im),
      .p_re(p_re),
      .p_im(p_im)
  );

  longint expected_re[$];
  longint expected_im[$];
  int checked;

  function automatic longint finish(longint value);
    longint out_max;
    longint out_min;
    out_max = (longint'(1) <<< (OUT_W - 1)) - 1;
    out_min = -out_max - 1;
    if (SHIFT > 0) begin
      value = (value + (longint'(1) <<< (SHIFT - 1))) >>> SHIFT;
    end
    if (value > out_max) return out_max;
    if (value < out_min) return out_min;
    return value;
  endfunction

  // extreme values often, so that saturation and the most negative input are hit
  function automatic longint operand(int width);
    longint top;
    top = longint'(1) <<< (width - 1);
    case ($urandom % 8)
      0: return -top;
      1: return top - 1;
      default: return longint'($urandom % (2 * top)) - top;
    endcase
  endfunction

  initial begin
    longint ar, ai, br, bi;
    done = 0;
    en = 0;
    checked = 0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (expected_re.size() >= 3) begin
        if (longint'(p_re) != expected_re[expected_re.size()-3] ||
            longint'(p_im) != expected_im[expected_im.size()-3]) begin
          $fatal(1, "FAIL cmul %0d/%0d/%0d/%0d/%0d: got (%0d, %0d) expected (%0d, %0d)", A_W, B_W,
                 OUT_W, SHIFT, CONJ_B, p_re, p_im, expected_re[expected_re.size()-3],
                 expected_im[expected_im.size()-3]);
        end
        checked++;
      end
      if (expected_re.size() > 8) begin
        void'(expected_re.pop_front());
        void'(expected_im.pop_front());
      end
      en   = ($urandom % 4) != 0;
      ar   = operand(A_W);
      ai   = operand(A_W);
      br   = operand(B_W);
      bi   = operand(B_W);
      a_re = A_W'(ar);
      a_im = A_W'(ai);
      b_re = B_W'(br);
      b_im = B_W'(bi);
      if (en) begin
        if (CONJ_B) begin
          expected_re.push_back(finish(ar * br + ai * bi));
          expected_im.push_back(finish(ai * br - ar * bi));
        end else begin
          expected_re.push_back(finish(ar * br - ai * bi));
          expected_im.push_back(finish(ai * br + ar * bi));
        end
      end
    end
    $display("cmul %0d/%0d/%0d/%0d/%0d: %0d cycles checked", A_W, B_W, OUT_W, SHIFT, CONJ_B,
             checked);
    done = 1;
  end

endmodule
