module ok_frontend_power
  import ok_pkg::*;
#(
    parameter int SUM_W = 39
) (
    input  logic             clk,
    input  logic [SUM_W-1:0] block_sum,
    input  logic [      3:0] block_shift,
    output logic [     15:0] level
);

  localparam int MEAN_W = 24;
  localparam int MANTISSA_W = 6;
  localparam int LEAD_W = 5;

  localparam logic [15:0] EXPONENT_TABLE[MEAN_W] = '{
      16'd0,
      16'd1541,
      16'd3083,
      16'd4624,
      16'd6165,
      16'd7706,
      16'd9248,
      16'd10789,
      16'd12330,
      16'd13871,
      16'd15413,
      16'd16954,
      16'd18495,
      16'd20037,
      16'd21578,
      16'd23119,
      16'd24660,
      16'd26202,
      16'd27743,
      16'd29284,
      16'd30825,
      16'd32367,
      16'd33908,
      16'd35449
  };
  localparam logic [15:0] MANTISSA_TABLE[1<<MANTISSA_W] = '{
      16'd0,
      16'd34,
      16'd68,
      16'd102,
      16'd135,
      16'd167,
      16'd199,
      16'd231,
      16'd262,
      16'd293,
      16'd323,
      16'd353,
      16'd382,
      16'd411,
      16'd440,
      16'd468,
      16'd496,
      16'd524,
      16'd551,
      16'd578,
      16'd605,
      16'd631,
      16'd657,
      16'd683,
      16'd708,
      16'd733,
      16'd758,
      16'd783,
      16'd807,
      16'd831,
      16'd855,
      16'd878,
      16'd902,
      16'd925,
      16'd947,
      16'd970,
      16'd992,
      16'd1014,
      16'd1036,
      16'd1058,
      16'd1080,
      16'd1101,
      16'd1122,
      16'd1143,
      16'd1163,
      16'd1184,
      16'd1204,
      16'd1224,
      16'd1244,
      16'd1264,
      16'd1284,
      16'd1303,
      16'd1322,
      16'd1341,
      16'd1360,
      16'd1379,
      16'd1398,
      16'd1416,
      16'd1435,
      16'd1453,
      16'd1471,
      16'd1489,
      16'd1506,
      16'd1524
  };

  logic [SUM_W-1:0] shifted;
  logic [MEAN_W-1:0] mean;
  logic mean_zero;
  logic [LEAD_W-1:0] lead;
  logic [LEAD_W-1:0] lead_q;
  logic [MANTISSA_W-1:0] mantissa;

  // mean over the block, saturated
  assign shifted = block_sum >> block_shift;

  always_ff @(posedge clk) begin
    mean <= |shifted[SUM_W-1:MEAN_W] ? '1 : shifted[MEAN_W-1:0];
  end

  // leading one
  always_comb begin
    lead = '0;
    for (int bit_index = 0; bit_index < MEAN_W; bit_index++) begin
      if (mean[bit_index]) begin
        lead = LEAD_W'(bit_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    lead_q <= lead;
    mantissa <= MANTISSA_W'({mean, MANTISSA_W'(0)} >> lead);
    mean_zero <= mean == '0;
  end

  // table sum, 512 per dB
  always_ff @(posedge clk) begin
    level <= mean_zero ? '0 : EXPONENT_TABLE[lead_q] + MANTISSA_TABLE[mantissa];
  end

endmodule
