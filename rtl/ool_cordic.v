// CORDIC vector rotator

module ool_cordic #(
    parameter integer DATA_W = 16,
    parameter integer TAG_W  = 1
) (
    input  wire              clk,
    input  wire              rst,
    input  wire              s_valid,
    input  wire [DATA_W-1:0] s_i,
    input  wire [DATA_W-1:0] s_q,
    input  wire [      15:0] s_phase,
    input  wire [ TAG_W-1:0] s_tag,
    output wire              m_valid,
    output wire [DATA_W-1:0] m_i,
    output wire [DATA_W-1:0] m_q,
    output wire [ TAG_W-1:0] m_tag
);

  localparam integer ITERATIONS = 14;
  localparam integer GUARD_BITS = 2;
  localparam integer WORK_W = DATA_W + 2 + GUARD_BITS;
  localparam integer ANGLE_W = 20;
  localparam integer GAIN_W = 16;
  localparam [GAIN_W-1:0] GAIN = 16'd19898;
  localparam integer PRODUCT_W = WORK_W + GAIN_W + 1;
  localparam integer ROUND_SHIFT = 15 + GUARD_BITS;

  // Arctangent of 2^-i, 2^20 per turn
  function [ANGLE_W-1:0] arctan;
    input integer index;
    begin
      case (index)
        0: arctan = 20'd131072;
        1: arctan = 20'd77376;
        2: arctan = 20'd40884;
        3: arctan = 20'd20753;
        4: arctan = 20'd10417;
        5: arctan = 20'd5213;
        6: arctan = 20'd2607;
        7: arctan = 20'd1304;
        8: arctan = 20'd652;
        9: arctan = 20'd326;
        10: arctan = 20'd163;
        11: arctan = 20'd81;
        12: arctan = 20'd41;
        default: arctan = 20'd20;
      endcase
    end
  endfunction

  // Quadrant pre-rotation
  reg                       quad_valid_reg;
  reg signed  [ WORK_W-1:0] quad_x_reg;
  reg signed  [ WORK_W-1:0] quad_y_reg;
  reg signed  [ANGLE_W-1:0] quad_angle_reg;
  reg         [  TAG_W-1:0] quad_tag_reg;

  wire signed [ WORK_W-1:0] in_x = {{2{s_i[DATA_W-1]}}, s_i, {GUARD_BITS{1'b0}}};
  wire signed [ WORK_W-1:0] in_y = {{2{s_q[DATA_W-1]}}, s_q, {GUARD_BITS{1'b0}}};

  always @(posedge clk) begin
    if (rst) begin
      quad_valid_reg <= 1'b0;
    end else begin
      quad_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    quad_tag_reg   <= s_tag;
    quad_angle_reg <= {2'd0, s_phase[13:0], 4'd0};
    case (s_phase[15:14])
      2'd0: begin
        quad_x_reg <= in_x;
        quad_y_reg <= in_y;
      end
      2'd1: begin
        quad_x_reg <= -in_y;
        quad_y_reg <= in_x;
      end
      2'd2: begin
        quad_x_reg <= -in_x;
        quad_y_reg <= -in_y;
      end
      default: begin
        quad_x_reg <= in_y;
        quad_y_reg <= -in_x;
      end
    endcase
  end

  // Micro-rotations, one per stage
  reg                      stage_valid_reg[0:ITERATIONS-1];
  reg signed [ WORK_W-1:0] stage_x_reg    [0:ITERATIONS-1];
  reg signed [ WORK_W-1:0] stage_y_reg    [0:ITERATIONS-1];
  reg signed [ANGLE_W-1:0] stage_angle_reg[0:ITERATIONS-1];
  reg        [  TAG_W-1:0] stage_tag_reg  [0:ITERATIONS-1];

  genvar stage;
  generate
    for (stage = 0; stage < ITERATIONS; stage = stage + 1) begin : g_stage
      wire                      prev_valid;
      wire signed [ WORK_W-1:0] prev_x;
      wire signed [ WORK_W-1:0] prev_y;
      wire signed [ANGLE_W-1:0] prev_angle;
      wire        [  TAG_W-1:0] prev_tag;

      if (stage == 0) begin : g_first
        assign prev_valid = quad_valid_reg;
        assign prev_x     = quad_x_reg;
        assign prev_y     = quad_y_reg;
        assign prev_angle = quad_angle_reg;
        assign prev_tag   = quad_tag_reg;
      end else begin : g_next
        assign prev_valid = stage_valid_reg[stage-1];
        assign prev_x     = stage_x_reg[stage-1];
        assign prev_y     = stage_y_reg[stage-1];
        assign prev_angle = stage_angle_reg[stage-1];
        assign prev_tag   = stage_tag_reg[stage-1];
      end

      wire signed [WORK_W-1:0] shifted_x = prev_x >>> stage;
      wire signed [WORK_W-1:0] shifted_y = prev_y >>> stage;

      always @(posedge clk) begin
        if (rst) begin
          stage_valid_reg[stage] <= 1'b0;
        end else begin
          stage_valid_reg[stage] <= prev_valid;
        end
      end

      always @(posedge clk) begin
        stage_tag_reg[stage] <= prev_tag;
        if (prev_angle >= 0) begin
          stage_x_reg[stage]     <= prev_x - shifted_y;
          stage_y_reg[stage]     <= prev_y + shifted_x;
          stage_angle_reg[stage] <= prev_angle - $signed(arctan(stage));
        end else begin
          stage_x_reg[stage]     <= prev_x + shifted_y;
          stage_y_reg[stage]     <= prev_y - shifted_x;
          stage_angle_reg[stage] <= prev_angle + $signed(arctan(stage));
        end
      end
    end
  endgenerate

  // Gain compensation
  reg                        gain_valid_reg;
  reg signed [PRODUCT_W-1:0] gain_x_reg;
  reg signed [PRODUCT_W-1:0] gain_y_reg;
  reg        [    TAG_W-1:0] gain_tag_reg;

  always @(posedge clk) begin
    if (rst) begin
      gain_valid_reg <= 1'b0;
    end else begin
      gain_valid_reg <= stage_valid_reg[ITERATIONS-1];
    end
  end

  always @(posedge clk) begin
    gain_tag_reg <= stage_tag_reg[ITERATIONS-1];
    gain_x_reg   <= stage_x_reg[ITERATIONS-1] * $signed({1'b0, GAIN});
    gain_y_reg   <= stage_y_reg[ITERATIONS-1] * $signed({1'b0, GAIN});
  end

  // Round and saturate
  localparam signed [PRODUCT_W-1:0] OUT_MAX = (1 <<< (DATA_W - 1)) - 1;
  localparam signed [PRODUCT_W-1:0] OUT_MIN = -(1 <<< (DATA_W - 1));
  localparam signed [PRODUCT_W-1:0] HALF = 1 <<< (ROUND_SHIFT - 1);

  wire signed [PRODUCT_W-1:0] round_x = (gain_x_reg + HALF) >>> ROUND_SHIFT;
  wire signed [PRODUCT_W-1:0] round_y = (gain_y_reg + HALF) >>> ROUND_SHIFT;

  reg                         out_valid_reg;
  reg         [   DATA_W-1:0] out_i_reg;
  reg         [   DATA_W-1:0] out_q_reg;
  reg         [    TAG_W-1:0] out_tag_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= gain_valid_reg;
    end
  end

  always @(posedge clk) begin
    out_tag_reg <= gain_tag_reg;
    if (round_x > OUT_MAX) begin
      out_i_reg <= OUT_MAX[DATA_W-1:0];
    end else if (round_x < OUT_MIN) begin
      out_i_reg <= OUT_MIN[DATA_W-1:0];
    end else begin
      out_i_reg <= round_x[DATA_W-1:0];
    end
    if (round_y > OUT_MAX) begin
      out_q_reg <= OUT_MAX[DATA_W-1:0];
    end else if (round_y < OUT_MIN) begin
      out_q_reg <= OUT_MIN[DATA_W-1:0];
    end else begin
      out_q_reg <= round_y[DATA_W-1:0];
    end
  end

  assign m_valid = out_valid_reg;
  assign m_i     = out_i_reg;
  assign m_q     = out_q_reg;
  assign m_tag   = out_tag_reg;

endmodule
